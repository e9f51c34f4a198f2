// Frame builder and speculative path

`include "yl_assert.svh"

module yl_spec_tx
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

  localparam int unsigned RowW = 256;
  localparam int unsigned RowAddrW = SESSION_W + 1;

  // Per-session inputs of the builder
  logic [15:0] sess_mss[NumSessions];
  seq_t        rcv_nxt [NumSessions];
  logic [ 3:0] wscale  [NumSessions];

  for (genvar s = 0; s < NumSessions; s++) begin : g_sess
    assign sess_mss[s] = sess_cfg_i[s].mss;
    assign rcv_nxt[s]  = status_i[s].rcv_nxt;
    assign wscale[s]   = session_wscale(sess_cfg_i[s].wscale_en, sess_cfg_i[s].rcv_wscale,
                                       cfg_i.rcv_wscale);
  end

  // Session header templates
  logic                   tpl_rd_req;
  logic [   RowAddrW-1:0] tpl_rd_addr;
  logic [       RowW-1:0] tpl_rd_data;
  logic                   stage_hdr_req;
  logic [   RowAddrW-1:0] stage_hdr_addr;
  logic [       RowW-1:0] stage_hdr_data;
  logic [NumSessions-1:0] vlan;

  yl_spec_hdr #(
      .NumSessions(NumSessions)
  ) u_hdr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .local_mac_i    (cfg_i.local_mac),
      .ip_ttl_i       (cfg_i.ip_ttl),
      .sess_cfg_i     (hdr_cfg_i),
      .cmd_i          (cmd_i),
      .rd_req_i       (tpl_rd_req),
      .rd_addr_i      (tpl_rd_addr),
      .rd_data_o      (tpl_rd_data),
      .stage_rd_req_i (stage_hdr_req),
      .stage_rd_addr_i(stage_hdr_addr),
      .stage_rd_data_o(stage_hdr_data),
      .hdr_valid_o    (hdr_valid_o),
      .vlan_o         (vlan)
  );

  // Ordinary frame builder
  logic     build_word_valid;
  tx_word_t build_word;
  seq_t     build_ack;

  yl_spec_build #(
      .NumSessions(NumSessions)
  ) u_build (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rcv_wnd_i           (cfg_i.rcv_wnd),
      .rcv_wscale_i        (wscale[prep_desc_i.session]),
      .mss_i               (sess_mss),
      .rcv_nxt_i           (rcv_nxt),
      .vlan_i              (vlan),
      .spec_i              (spec_sched_o),
      .prep_valid_i        (prep_valid_i),
      .prep_desc_i         (prep_desc_i),
      .prep_withdraw_i     (prep_withdraw_i),
      .prep_ready_o        (prep_ready_o),
      .prep_done_o         (prep_done_o),
      .frame_ack_o         (build_ack),
      .tpl_rd_req_o        (tpl_rd_req),
      .tpl_rd_addr_o       (tpl_rd_addr),
      .tpl_rd_data_i       (tpl_rd_data),
      .tx_start_i          (tx_start_i),
      .tx_start_spec_i     (tx_start_spec_i),
      .tx_word_valid_o     (build_word_valid),
      .tx_word_o           (build_word),
      .bank_rd_valid_o     (bank_rd_valid_o),
      .bank_rd_o           (bank_rd_o),
      .bank_rd_ready_i     (bank_rd_ready_i),
      .bank_rd_data_valid_i(bank_rd_data_valid_i),
      .bank_rd_data_i      (bank_rd_data_i)
  );

  // Order templates
  logic                        hold;
  logic                        live;
  template_t                   frame_tpl;
  logic                        stage_tpl_req;
  logic      [ TPL_ADDR_W-1:0] stage_tpl_addr;
  logic      [LINE_DATA_W-1:0] stage_tpl_data;
  tpl_desc_t                   tpl_desc       [NUM_TEMPLATES];
  csum_t                       tpl_sum        [NUM_TEMPLATES];
  csum_t                       tpl_base       [NUM_TEMPLATES];

  yl_spec_tpl u_tpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tpl_wr_i    (tpl_wr_i),
      .tpl_rsp_o   (tpl_rsp_o),
      .hold_i      (hold),
      .lock_valid_i(live),
      .lock_tpl_i  (frame_tpl),
      .rd_req_i    (stage_tpl_req),
      .rd_addr_i   (stage_tpl_addr),
      .rd_data_o   (stage_tpl_data),
      .desc_o      (tpl_desc),
      .sum_o       (tpl_sum),
      .base_o      (tpl_base)
  );

  // Strategy requests and frame control
  logic                       init;
  session_t                   cand_session;
  template_t                  cand_tpl;
  tpl_desc_t                  cand_desc;
  logic                       arm_accept;
  session_t                   frame_session;
  tpl_desc_t                  frame_desc;
  seq_t                       frame_seq;
  seq_t                       frame_ack;
  csum_t                      frame_sum;
  logic      [NUM_FIELDS-1:0] bound;
  logic                       bind_take;
  logic                       stop;
  logic      [NUM_FIELDS-1:0] field_open;
  logic      [NUM_FIELDS-1:0] first_now;
  logic                       abortable;

  yl_spec_arm #(
      .NumSessions(NumSessions)
  ) u_arm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tick_i           (tick_i),
      .resv_limit_i     (cfg_i.resv_limit),
      .cmd_i            (cmd_i),
      .kill_i           (kill_i),
      .status_i         (status_i),
      .strat_valid_i    (strat_valid_i),
      .strat_req_i      (strat_req_i),
      .strat_ready_o    (strat_ready_o),
      .strat_rsp_valid_o(strat_rsp_valid_o),
      .strat_rsp_o      (strat_rsp_o),
      .strat_disarm_o   (strat_disarm_o),
      .evt_o            (evt_o),
      .ing_claim_i      (ing_claim_i),
      .ing_open_i       (ing_open_i),
      .rtx_busy_i       (rtx_busy_i),
      .unsent_valid_i   (unsent_valid_i),
      .bank_free_i      (bank_free_i),
      .rec_free_i       (rec_free_i),
      .hdr_valid_i      (hdr_valid_o),
      .tpl_desc_i       (tpl_desc),
      .tpl_sum_i        (tpl_sum),
      .tx_start_spec_i  (tx_start_spec_i),
      .tx_end_i         (tx_end_i),
      .spec_on_wire_i   (spec_on_wire_i),
      .open_i           (field_open),
      .first_now_i      (first_now),
      .abortable_i      (abortable),
      .init_o           (init),
      .cand_session_o   (cand_session),
      .cand_tpl_o       (cand_tpl),
      .cand_desc_o      (cand_desc),
      .arm_accept_o     (arm_accept),
      .live_o           (live),
      .session_o        (frame_session),
      .tpl_o            (frame_tpl),
      .desc_o           (frame_desc),
      .seq_o            (frame_seq),
      .ack_o            (frame_ack),
      .sum_o            (frame_sum),
      .bound_o          (bound),
      .bind_o           (bind_take),
      .stop_o           (stop),
      .mac_abort_o      (mac_abort_o),
      .tpl_hold_o       (hold),
      .spec_busy_o      (spec_busy_o),
      .spec_sched_o     (spec_sched_o),
      .spec_commit_o    (spec_commit_o),
      .wnd_refusal_o    (wnd_refusal_o)
  );

  // Staging, late fields and capture
  logic     spec_word_valid;
  tx_word_t spec_word;

  yl_spec_late #(
      .NumSessions(NumSessions)
  ) u_late (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rcv_wnd_i      (cfg_i.rcv_wnd),
      .vlan_i         (vlan),
      .hdr_valid_i    (hdr_valid_o),
      .init_i         (init),
      .cand_session_i (cand_session),
      .cand_tpl_i     (cand_tpl),
      .cand_desc_i    (cand_desc),
      .tpl_base_i     (tpl_base),
      .arm_accept_i   (arm_accept),
      .live_i         (live),
      .session_i      (frame_session),
      .tpl_i          (frame_tpl),
      .desc_i         (frame_desc),
      .seq_i          (frame_seq),
      .ack_i          (frame_ack),
      .sum_i          (frame_sum),
      .bound_i        (bound),
      .bind_i         (bind_take),
      .bind_field_i   (strat_req_i.field),
      .bind_value_i   (strat_req_i.value),
      .stop_i         (stop),
      .tx_start_spec_i(tx_start_spec_i),
      .hdr_rd_req_o   (stage_hdr_req),
      .hdr_rd_addr_o  (stage_hdr_addr),
      .hdr_rd_data_i  (stage_hdr_data),
      .tpl_rd_req_o   (stage_tpl_req),
      .tpl_rd_addr_o  (stage_tpl_addr),
      .tpl_rd_data_i  (stage_tpl_data),
      .open_o         (field_open),
      .first_now_o    (first_now),
      .abortable_o    (abortable),
      .word_valid_o   (spec_word_valid),
      .word_o         (spec_word),
      .late_merge_o   (late_merge_o),
      .cap_wr_o       (cap_wr_o)
  );

  // Words and ACK of the frame last started
  logic spec_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_frame_q <= 1'b0;
    end else if (tx_start_i) begin
      spec_frame_q <= tx_start_spec_i;
    end
  end

  assign tx_word_valid_o = spec_word_valid || build_word_valid;
  assign tx_word_o       = spec_word_valid ? spec_word : build_word;
  assign frame_ack_o     = spec_frame_q ? frame_ack : build_ack;

  // Unused configuration
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.rto_init, cfg_i.rto_max, cfg_i.retry_limit, cfg_i.time_wait};

  `YL_ASSERT(a_one_word_source, !(spec_word_valid && build_word_valid), clk_i, rst_ni)
  `YL_ASSERT(a_spec_start_granted, tx_start_spec_i |-> tx_start_i, clk_i, rst_ni)
  `YL_ASSERT(a_capture_in_frame, cap_wr_o.valid |-> cap_wr_o.session == frame_session, clk_i,
             rst_ni)

endmodule
