// Retransmit buffer, segment records and timers

`include "yl_assert.svh"

module yl_rtx
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          tick_i,
    input  global_cfg_t                   cfg_i,
    input  cmd_t                          cmd_i,
    input  rec_status_t                   rec_status_i           [NumSessions],
    input  tmr_status_t                   tmr_status_i           [NumSessions],
    input  logic                          ing_valid_i,
    input  ing_wr_t                       ing_i,
    output logic                          ing_ready_o,
    input  commit_t                       ord_commit_i,
    input  commit_t                       spec_commit_i,
    input  tx_note_t                      tx_note_i,
    input  ack_note_t                     ack_note_i,
    input  logic        [NumSessions-1:0] wnd_refused_i,
    input  logic                          bank_rd_valid_i,
    input  bank_rd_t                      bank_rd_i,
    output logic                          bank_rd_ready_o,
    output logic                          bank_rd_data_valid_o,
    output logic        [LINE_DATA_W-1:0] bank_rd_data_o,
    input  cap_wr_t                       cap_wr_i,
    output logic        [NumSessions-1:0] unsent_valid_o,
    output len_t                          unsent_len_o           [NumSessions],
    output csum_t                         unsent_sum_o           [NumSessions],
    output logic        [     FREE_W-1:0] bank_free_o            [NumSessions],
    output logic        [     RECORD_W:0] rec_free_o             [NumSessions],
    output logic                          rtx_req_valid_o,
    output tx_desc_t                      rtx_req_o,
    input  logic                          rtx_req_pop_i,
    input  logic                          rtx_withdrawn_i,
    input  session_t                      rtx_withdrawn_session_i,
    output logic        [NumSessions-1:0] rtx_busy_o,
    output logic        [NumSessions-1:0] back_done_o,
    output tmr_evt_t                      tmr_evt_o,
    output evt_t                          evt_o
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned MarkW = $clog2(QueueDepth) + 3;

  logic     [   MarkW-1:0] ing_mark;
  logic     [   MarkW-1:0] ing_done;
  logic                    ing_allow;
  logic     [  RECORD_W:0] rec_head     [NumSessions];
  logic     [  RECORD_W:0] rec_sent     [NumSessions];
  logic                    walk_fetch;
  session_t                walk_session;
  logic     [RECORD_W-1:0] walk_index;
  logic     [        63:0] walk_record;

  yl_rtx_banks #(
      .NumSessions(NumSessions),
      .QueueDepth (QueueDepth)
  ) u_banks (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ing_valid_i         (ing_valid_i),
      .ing_i               (ing_i),
      .ing_allow_i         (ing_allow),
      .ing_ready_o         (ing_ready_o),
      .cap_wr_i            (cap_wr_i),
      .bank_rd_valid_i     (bank_rd_valid_i),
      .bank_rd_i           (bank_rd_i),
      .bank_rd_ready_o     (bank_rd_ready_o),
      .bank_rd_data_valid_o(bank_rd_data_valid_o),
      .bank_rd_data_o      (bank_rd_data_o),
      .ing_mark_o          (ing_mark),
      .ing_done_o          (ing_done)
  );

  logic [NumSessions-1:0] reclaim_hold;

  yl_rtx_records #(
      .NumSessions(NumSessions),
      .MarkW      (MarkW)
  ) u_records (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_i         (cmd_i),
      .status_i      (rec_status_i),
      .ord_commit_i  (ord_commit_i),
      .spec_commit_i (spec_commit_i),
      .tx_note_i     (tx_note_i),
      .ing_mark_i    (ing_mark),
      .ing_done_i    (ing_done),
      .ing_allow_o   (ing_allow),
      .hold_i        (reclaim_hold),
      .unsent_valid_o(unsent_valid_o),
      .unsent_len_o  (unsent_len_o),
      .unsent_sum_o  (unsent_sum_o),
      .bank_free_o   (bank_free_o),
      .rec_free_o    (rec_free_o),
      .head_o        (rec_head),
      .sent_o        (rec_sent),
      .walk_fetch_i  (walk_fetch),
      .walk_session_i(walk_session),
      .walk_index_i  (walk_index),
      .walk_record_o (walk_record)
  );

  yl_rtx_timers #(
      .NumSessions(NumSessions)
  ) u_timers (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .tick_i                 (tick_i),
      .cfg_i                  (cfg_i),
      .cmd_i                  (cmd_i),
      .status_i               (tmr_status_i),
      .ack_note_i             (ack_note_i),
      .tx_note_i              (tx_note_i),
      .head_i                 (rec_head),
      .sent_i                 (rec_sent),
      .unsent_valid_i         (unsent_valid_o),
      .unsent_len_i           (unsent_len_o),
      .wnd_refused_i          (wnd_refused_i),
      .walk_fetch_o           (walk_fetch),
      .walk_session_o         (walk_session),
      .walk_index_o           (walk_index),
      .walk_record_i          (walk_record),
      .rtx_req_valid_o        (rtx_req_valid_o),
      .rtx_req_o              (rtx_req_o),
      .rtx_req_pop_i          (rtx_req_pop_i),
      .rtx_withdrawn_i        (rtx_withdrawn_i),
      .rtx_withdrawn_session_i(rtx_withdrawn_session_i),
      .rtx_busy_o             (rtx_busy_o),
      .back_done_o            (back_done_o),
      .reclaim_hold_o         (reclaim_hold),
      .tmr_evt_o              (tmr_evt_o),
      .evt_o                  (evt_o)
  );

endmodule
