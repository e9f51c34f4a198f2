// Frame builder and speculative path

`include "yl_assert.svh"

module yl_spec_tx
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           tick_i,
    input  global_cfg_t                    cfg_i,
    input  sess_cfg_t                      sess_cfg_i          [NumSessions],
    input  cmd_t                           cmd_i,
    input  sess_status_t                   status_i            [NumSessions],
    input  logic                           strat_valid_i,
    input  strat_req_t                     strat_req_i,
    output logic                           strat_ready_o,
    output logic                           strat_rsp_valid_o,
    output strat_rsp_t                     strat_rsp_o,
    output logic                           strat_disarm_o,
    input  tpl_wr_t                        tpl_wr_i,
    output tpl_rsp_t                       tpl_rsp_o,
    input  kill_t                          kill_i,
    input  kill_t                          ing_claim_i,
    input  logic         [NumSessions-1:0] ing_open_i,
    input  logic         [NumSessions-1:0] rtx_busy_i,
    input  logic         [NumSessions-1:0] unsent_valid_i,
    input  logic         [     FREE_W-1:0] bank_free_i         [NumSessions],
    input  logic         [     RECORD_W:0] rec_free_i          [NumSessions],
    output logic         [NumSessions-1:0] spec_busy_o,
    output logic         [NumSessions-1:0] hdr_valid_o,
    output spec_sched_t                    spec_sched_o,
    input  logic                           prep_valid_i,
    input  tx_desc_t                       prep_desc_i,
    output logic                           prep_ready_o,
    output logic                           prep_done_o,
    output seq_t                           frame_ack_o,
    input  logic                           tx_start_i,
    input  logic                           tx_start_spec_i,
    input  tx_end_t                        tx_end_i,
    input  logic                           spec_on_wire_i,
    output logic                           tx_word_valid_o,
    output tx_word_t                       tx_word_o,
    output late_merge_t                    late_merge_o,
    output logic                           mac_abort_o,
    output logic                           bank_rd_valid_o,
    output bank_rd_t                       bank_rd_o,
    input  logic                           bank_rd_ready_i,
    input  logic                           bank_rd_data_valid_i,
    input  logic         [LINE_DATA_W-1:0] bank_rd_data_i,
    output cap_wr_t                        cap_wr_o,
    output commit_t                        spec_commit_o,
    output evt_t                           evt_o
);

  localparam int unsigned RowW = 256;
  localparam int unsigned RowAddrW = SESSION_W + 1;

  // Per-session inputs of the builder
  logic [15:0] sess_mss[NumSessions];
  seq_t        rcv_nxt [NumSessions];

  for (genvar s = 0; s < NumSessions; s++) begin : g_sess
    assign sess_mss[s] = sess_cfg_i[s].mss;
    assign rcv_nxt[s]  = status_i[s].rcv_nxt;
  end

  // Session header templates
  logic                   tpl_rd_req;
  logic [   RowAddrW-1:0] tpl_rd_addr;
  logic [       RowW-1:0] tpl_rd_data;
  logic [NumSessions-1:0] vlan;

  yl_spec_hdr #(
      .NumSessions(NumSessions)
  ) u_hdr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .local_mac_i(cfg_i.local_mac),
      .ip_ttl_i   (cfg_i.ip_ttl),
      .sess_cfg_i (sess_cfg_i),
      .cmd_i      (cmd_i),
      .rd_req_i   (tpl_rd_req),
      .rd_addr_i  (tpl_rd_addr),
      .rd_data_o  (tpl_rd_data),
      .hdr_valid_o(hdr_valid_o),
      .vlan_o     (vlan)
  );

  // Ordinary frame builder
  yl_spec_build #(
      .NumSessions(NumSessions)
  ) u_build (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rcv_wnd_i           (cfg_i.rcv_wnd),
      .rcv_wscale_i        (cfg_i.rcv_wscale),
      .mss_i               (sess_mss),
      .rcv_nxt_i           (rcv_nxt),
      .vlan_i              (vlan),
      .prep_valid_i        (prep_valid_i),
      .prep_desc_i         (prep_desc_i),
      .prep_ready_o        (prep_ready_o),
      .prep_done_o         (prep_done_o),
      .frame_ack_o         (frame_ack_o),
      .tpl_rd_req_o        (tpl_rd_req),
      .tpl_rd_addr_o       (tpl_rd_addr),
      .tpl_rd_data_i       (tpl_rd_data),
      .tx_start_i          (tx_start_i),
      .tx_word_valid_o     (tx_word_valid_o),
      .tx_word_o           (tx_word_o),
      .bank_rd_valid_o     (bank_rd_valid_o),
      .bank_rd_o           (bank_rd_o),
      .bank_rd_ready_i     (bank_rd_ready_i),
      .bank_rd_data_valid_i(bank_rd_data_valid_i),
      .bank_rd_data_i      (bank_rd_data_i)
  );

  // Arm refusal reason in the check cycle, the staging path is not built yet
  session_t arm_session;
  refuse_e  arm_reason;

  assign arm_session = strat_req_i.session;

  always_comb begin
    if (status_i[arm_session].state != TCP_ESTABLISHED) begin
      arm_reason = REFUSE_NOT_ESTAB;
    end else if (status_i[arm_session].close_pending) begin
      arm_reason = REFUSE_CLOSE_PEND;
    end else if (ing_open_i[arm_session] || (ing_claim_i.valid && ing_claim_i.session == arm_session)) begin
      arm_reason = REFUSE_INGRESS_OPEN;
    end else if (status_i[arm_session].commit_tail != status_i[arm_session].snd_nxt) begin
      arm_reason = REFUSE_UNSENT;
    end else if (rtx_busy_i[arm_session]) begin
      arm_reason = REFUSE_RETRANSMIT;
    end else begin
      arm_reason = REFUSE_TEMPLATE;
    end
  end

  // Strategy answers, delayed to the fixed response slot
  logic                              strat_ready_q;
  logic      [STRAT_RSP_LATENCY-1:0] rsp_valid_q;
  strat_op_e                         rsp_op_q      [STRAT_RSP_LATENCY];
  refuse_e                           rsp_reason_q  [STRAT_RSP_LATENCY];
  session_t                          rsp_session_q [STRAT_RSP_LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strat_ready_q <= 1'b0;
      rsp_valid_q   <= '0;
      for (int i = 0; i < STRAT_RSP_LATENCY; i++) begin
        rsp_op_q[i]      <= STRAT_ARM;
        rsp_reason_q[i]  <= REFUSE_NONE;
        rsp_session_q[i] <= '0;
      end
    end else begin
      strat_ready_q    <= 1'b1;
      rsp_valid_q[0]   <= strat_valid_i && strat_ready_o;
      rsp_op_q[0]      <= strat_req_i.op;
      rsp_reason_q[0]  <= (strat_req_i.op == STRAT_ARM) ? arm_reason : REFUSE_NOT_ARMED;
      rsp_session_q[0] <= arm_session;
      for (int i = 1; i < STRAT_RSP_LATENCY; i++) begin
        rsp_valid_q[i]   <= rsp_valid_q[i-1];
        rsp_op_q[i]      <= rsp_op_q[i-1];
        rsp_reason_q[i]  <= rsp_reason_q[i-1];
        rsp_session_q[i] <= rsp_session_q[i-1];
      end
    end
  end

  // Refuse every request: no template can be valid before the template store exists
  assign strat_ready_o     = strat_ready_q;
  assign strat_rsp_valid_o = rsp_valid_q[STRAT_RSP_LATENCY-1];
  always_comb begin
    strat_rsp_o.op       = rsp_op_q[STRAT_RSP_LATENCY-1];
    strat_rsp_o.accepted = 1'b0;
    strat_rsp_o.reason   = rsp_reason_q[STRAT_RSP_LATENCY-1];
  end

  // Report each refused arm
  always_comb begin
    evt_o         = '0;
    evt_o.valid   = strat_rsp_valid_o && (strat_rsp_o.op == STRAT_ARM);
    evt_o.session = rsp_session_q[STRAT_RSP_LATENCY-1];
    evt_o.code    = EVT_ARM_REFUSED;
    evt_o.reason  = 8'(strat_rsp_o.reason);
  end

  // Template store not built yet: writes are acknowledged and dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tpl_rsp_o <= '0;
    end else begin
      tpl_rsp_o.valid <= tpl_wr_i.valid;
      tpl_rsp_o.err   <= 1'b0;
    end
  end

  // Staging buffer and armed frame not built yet
  assign spec_busy_o   = '0;
  assign strat_disarm_o = 1'b0;
  assign spec_sched_o  = '0;

  // Late-field mux and cancel not built yet
  assign late_merge_o  = '0;
  assign mac_abort_o   = 1'b0;

  // Capture and speculative commit not built yet
  assign cap_wr_o      = '0;
  assign spec_commit_o = '0;

  // Inputs of the speculative path
  logic unused_spec;
  assign unused_spec = ^{tick_i, cfg_i.rto_init, cfg_i.rto_max, cfg_i.retry_limit, cfg_i.time_wait,
                         cfg_i.resv_limit, strat_req_i.template_id, strat_req_i.field,
                         strat_req_i.value, tpl_wr_i.addr, tpl_wr_i.data, kill_i, unsent_valid_i, tx_start_spec_i, tx_end_i,
                         spec_on_wire_i};

  logic [FREE_W+RECORD_W:0] unused_room;
  always_comb begin
    unused_room = '0;
    for (int s = 0; s < NumSessions; s++) begin
      unused_room = unused_room ^ {bank_free_i[s], rec_free_i[s]};
    end
  end

  `YL_ASSERT(a_rsp_latency,
             strat_valid_i && strat_ready_o |-> ##STRAT_RSP_LATENCY strat_rsp_valid_o, clk_i,
             rst_ni)
  `YL_ASSERT(a_tpl_rsp, tpl_wr_i.valid |=> tpl_rsp_o.valid, clk_i, rst_ni)

endmodule
