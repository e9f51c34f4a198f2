// Speculative transmit path with the ACK of the frame last started

module yl_spec_tx_started_env
  import yl_pkg::*;
  import yl_spec_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          tick_i,
    input  global_cfg_t                   cfg_i,
    input  build_cfg_t                    sess_cfg_i          [NumSessions],
    input  hdr_cfg_t                      hdr_cfg_i           [NumSessions],
    input  cmd_t                          cmd_i,
    input  arm_status_t                   status_i            [NumSessions],
    input  logic                          strat_valid_i,
    input  strat_req_t                    strat_req_i,
    output logic                          strat_ready_o,
    output logic                          strat_rsp_valid_o,
    output strat_rsp_t                    strat_rsp_o,
    output logic                          strat_disarm_o,
    input  tpl_wr_t                       tpl_wr_i,
    output tpl_rsp_t                      tpl_rsp_o,
    input  kill_t                         kill_i,
    input  kill_t                         ing_claim_i,
    input  logic        [NumSessions-1:0] ing_open_i,
    input  logic        [NumSessions-1:0] rtx_busy_i,
    input  logic        [NumSessions-1:0] unsent_valid_i,
    input  logic        [     FREE_W-1:0] bank_free_i         [NumSessions],
    input  logic        [     RECORD_W:0] rec_free_i          [NumSessions],
    output logic        [NumSessions-1:0] spec_busy_o,
    output logic        [NumSessions-1:0] hdr_valid_o,
    output spec_sched_t                   spec_sched_o,
    input  logic                          prep_valid_i,
    input  tx_desc_t                      prep_desc_i,
    input  logic                          prep_withdraw_i,
    output logic                          prep_ready_o,
    output logic                          prep_done_o,
    output seq_t                          frame_ack_o,
    input  logic                          tx_start_i,
    input  logic                          tx_start_spec_i,
    input  tx_end_t                       tx_end_i,
    input  logic                          spec_on_wire_i,
    output logic                          tx_word_valid_o,
    output tx_word_t                      tx_word_o,
    output late_merge_t                   late_merge_o,
    output logic                          mac_abort_o,
    output logic                          bank_rd_valid_o,
    output bank_rd_t                      bank_rd_o,
    input  logic                          bank_rd_ready_i,
    input  logic                          bank_rd_data_valid_i,
    input  logic        [LINE_DATA_W-1:0] bank_rd_data_i,
    output cap_wr_t                       cap_wr_o,
    output commit_t                       spec_commit_o,
    output refusal_t                      wnd_refusal_o,
    output evt_t                          evt_o
);

  // Track the first start after reset
  logic env_started_q;
  seq_t env_frame_ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_started_q <= 1'b0;
    end else if (tx_start_i) begin
      env_started_q <= 1'b1;
    end
  end

  // Hide the ACK until a frame has started, since it has no defined value before then
  assign frame_ack_o = env_started_q ? env_frame_ack : '0;

  yl_spec_tx #(
      .NumSessions(NumSessions)
  ) u_spec_tx (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tick_i              (tick_i),
      .cfg_i               (cfg_i),
      .sess_cfg_i          (sess_cfg_i),
      .hdr_cfg_i           (hdr_cfg_i),
      .cmd_i               (cmd_i),
      .status_i            (status_i),
      .strat_valid_i       (strat_valid_i),
      .strat_req_i         (strat_req_i),
      .strat_ready_o       (strat_ready_o),
      .strat_rsp_valid_o   (strat_rsp_valid_o),
      .strat_rsp_o         (strat_rsp_o),
      .strat_disarm_o      (strat_disarm_o),
      .tpl_wr_i            (tpl_wr_i),
      .tpl_rsp_o           (tpl_rsp_o),
      .kill_i              (kill_i),
      .ing_claim_i         (ing_claim_i),
      .ing_open_i          (ing_open_i),
      .rtx_busy_i          (rtx_busy_i),
      .unsent_valid_i      (unsent_valid_i),
      .bank_free_i         (bank_free_i),
      .rec_free_i          (rec_free_i),
      .spec_busy_o         (spec_busy_o),
      .hdr_valid_o         (hdr_valid_o),
      .spec_sched_o        (spec_sched_o),
      .prep_valid_i        (prep_valid_i),
      .prep_desc_i         (prep_desc_i),
      .prep_withdraw_i     (prep_withdraw_i),
      .prep_ready_o        (prep_ready_o),
      .prep_done_o         (prep_done_o),
      .frame_ack_o         (env_frame_ack),
      .tx_start_i          (tx_start_i),
      .tx_start_spec_i     (tx_start_spec_i),
      .tx_end_i            (tx_end_i),
      .spec_on_wire_i      (spec_on_wire_i),
      .tx_word_valid_o     (tx_word_valid_o),
      .tx_word_o           (tx_word_o),
      .late_merge_o        (late_merge_o),
      .mac_abort_o         (mac_abort_o),
      .bank_rd_valid_o     (bank_rd_valid_o),
      .bank_rd_o           (bank_rd_o),
      .bank_rd_ready_i     (bank_rd_ready_i),
      .bank_rd_data_valid_i(bank_rd_data_valid_i),
      .bank_rd_data_i      (bank_rd_data_i),
      .cap_wr_o            (cap_wr_o),
      .spec_commit_o       (spec_commit_o),
      .wnd_refusal_o       (wnd_refusal_o),
      .evt_o               (evt_o)
  );

endmodule
