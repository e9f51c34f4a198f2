// Yellowlegs-TOE top level

`include "yl_assert.svh"

module yl_toe
  import yl_pkg::*;
  import yl_reg_pkg::*;
#(
  parameter int unsigned NumSessions = NUM_SESSIONS
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   tick_i,

  // 25GMII receive
  input  logic [63:0]            xgmii_rxd_i,
  input  logic [7:0]             xgmii_rxc_i,

  // 25GMII transmit
  output logic [63:0]            xgmii_txd_o,
  output logic [7:0]             xgmii_txc_o,

  // Strategy port
  input  logic                   strat_valid_i,
  output logic                   strat_ready_o,
  input  strat_op_e              strat_op_i,
  input  session_t               strat_session_i,
  input  template_t              strat_template_i,
  input  logic [FIELD_W-1:0]     strat_field_i,
  input  logic [63:0]            strat_value_i,
  output logic                   strat_rsp_valid_o,
  output strat_op_e              strat_rsp_op_o,
  output logic                   strat_rsp_accepted_o,
  output refuse_e                strat_rsp_reason_o,
  output logic                   strat_disarm_o,

  // Order path
  input  logic                   s_order_tvalid_i,
  output logic                   s_order_tready_o,
  input  logic [63:0]            s_order_tdata_i,
  input  logic [7:0]             s_order_tkeep_i,
  input  logic                   s_order_tlast_i,
  input  session_t               s_order_tdest_i,

  // Received payload
  output logic                   m_rx_tvalid_o,
  input  logic                   m_rx_tready_i,
  output logic [63:0]            m_rx_tdata_o,
  output logic [7:0]             m_rx_tkeep_o,
  output logic                   m_rx_tlast_o,
  output session_t               m_rx_tdest_o,
  output logic                   m_rx_tuser_o,

  // Event queue
  output logic                   evt_valid_o,
  input  logic                   evt_ready_i,
  output session_t               evt_session_o,
  output evt_code_e              evt_code_o,
  output logic [7:0]             evt_reason_o,
  output logic [EVT_COUNT_W-1:0] evt_count_o,

  // AXI4-Lite register port
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic [2:0]             s_axil_awprot_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  input  logic [31:0]            s_axil_wdata_i,
  input  logic [3:0]             s_axil_wstrb_i,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  output logic [1:0]             s_axil_bresp_o,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  input  logic [2:0]             s_axil_arprot_i,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,
  output logic [31:0]            s_axil_rdata_o,
  output logic [1:0]             s_axil_rresp_o
);

  // Reset release
  logic rst_n;

  yl_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Configuration and commands
  global_cfg_t  cfg;
  sess_cfg_t    sess_cfg       [NumSessions];
  cmd_t         cmd;
  sess_status_t status         [NumSessions];

  // Views for each unit, so unread fields stay off the unit edges
  tcp_cfg_t      tcp_cfg        [NumSessions];
  build_cfg_t    build_cfg      [NumSessions];
  hdr_cfg_t      hdr_cfg        [NumSessions];
  tuple_cfg_t    tuple_cfg      [NumSessions];
  rec_status_t   rec_status     [NumSessions];
  tmr_status_t   tmr_status     [NumSessions];
  arm_status_t   arm_status     [NumSessions];
  sched_status_t sched_status   [NumSessions];
  seq_t          sched_iss      [NumSessions];

  // Receive path
  logic         rx_valid;
  rx_word_t     rx_word;
  rx_hint_t     rx_hint;
  logic         rx_hdr_valid;
  rx_event_t    rx_hdr;
  logic         rx_evt_valid;
  rx_event_t    rx_evt;
  logic         pay_valid;
  rx_pay_t      pay;
  len_t         egr_room;
  logic         egr_resv_valid;
  len_t         egr_resv_len;
  rx_verdict_t  verdict;
  logic         rx_frame;
  logic [NUM_RX_DROPS-1:0] rx_drop;
  logic [NumSessions-1:0]  match_en;

  // Session state outputs
  logic [NumSessions-1:0] data_req;
  logic [NumSessions-1:0] ctl_req;
  ctl_kind_e    ctl_kind       [NumSessions];
  logic [NumSessions-1:0] rst_answer;
  seq_t         rst_seq        [NumSessions];
  ack_note_t    ack_note;
  kill_t        kill;
  refusal_t     wnd_refusal;
  logic [NumSessions-1:0] wnd_refused;
  evt_t         tcp_evt;

  // Buffer and records
  logic         ing_valid;
  ing_wr_t      ing;
  logic         ing_ready;
  commit_t      ord_commit;
  commit_t      spec_commit;
  logic         bank_rd_valid;
  bank_rd_t     bank_rd;
  logic         bank_rd_ready;
  logic         bank_rd_data_valid;
  logic [LINE_DATA_W-1:0] bank_rd_data;
  cap_wr_t      cap_wr;
  logic [NumSessions-1:0] unsent_valid;
  len_t         unsent_len     [NumSessions];
  csum_t        unsent_sum     [NumSessions];
  logic [FREE_W-1:0] bank_free [NumSessions];
  logic [RECORD_W:0] rec_free  [NumSessions];
  logic         rtx_req_valid;
  tx_desc_t     rtx_req;
  logic         rtx_req_pop;
  logic         rtx_withdrawn;
  session_t     rtx_withdrawn_session;
  logic [NumSessions-1:0] rtx_busy;
  logic [NumSessions-1:0] back_done;
  tmr_evt_t     tmr_evt;
  evt_t         rtx_evt;

  // Transmit path
  logic [NumSessions-1:0] spec_busy;
  logic [NumSessions-1:0] hdr_valid;
  logic [NumSessions-1:0] in_flight;
  logic [NumSessions-1:0] ing_open;
  kill_t        ing_claim;
  spec_sched_t  spec_sched;
  logic         prep_valid;
  tx_desc_t     prep_desc;
  logic         prep_withdraw;
  logic         prep_ready;
  logic         prep_done;
  seq_t         frame_ack;
  logic         tx_start;
  logic         tx_start_spec;
  tx_note_t     tx_note;
  tx_take_t     tx_take;
  logic         tx_word_valid;
  tx_word_t     tx_word;
  late_merge_t  late_merge;
  logic         mac_abort;
  logic         start_ok_next;
  logic         spec_on_wire;
  tx_end_t      tx_end;
  evt_t         spec_evt;
  strat_req_t   strat_req;
  strat_rsp_t   strat_rsp;
  tpl_wr_t      tpl_wr;
  tpl_rsp_t     tpl_rsp;
  evt_out_t     evt_out;

  // Split configuration and state by reader
  for (genvar s = 0; s < NumSessions; s++) begin : g_views
    assign tcp_cfg[s]      = tcp_cfg_view(sess_cfg[s]);
    assign build_cfg[s]    = build_cfg_view(sess_cfg[s]);
    assign hdr_cfg[s]      = hdr_cfg_view(sess_cfg[s]);
    assign tuple_cfg[s]    = tuple_cfg_view(sess_cfg[s]);
    assign rec_status[s]   = rec_status_view(status[s]);
    assign tmr_status[s]   = tmr_status_view(status[s]);
    assign arm_status[s]   = arm_status_view(status[s]);
    assign sched_status[s] = sched_status_view(status[s]);
    assign sched_iss[s]    = sess_cfg[s].iss;
  end

  // Tuple match enable for every open session
  for (genvar s = 0; s < NumSessions; s++) begin : g_match_en
    assign match_en[s] = status[s].state != TCP_CLOSED;
  end

  // Strategy port fields
  assign strat_req = '{
    op:          strat_op_i,
    session:     strat_session_i,
    template_id: strat_template_i,
    field:       strat_field_i,
    value:       strat_value_i
  };
  assign strat_rsp_op_o       = strat_rsp.op;
  assign strat_rsp_accepted_o = strat_rsp.accepted;
  assign strat_rsp_reason_o   = strat_rsp.reason;

  // Event stream fields
  assign evt_session_o = evt_out.session;
  assign evt_code_o    = evt_out.code;
  assign evt_reason_o  = evt_out.reason;
  assign evt_count_o   = evt_out.count;

  yl_mac_rx u_mac_rx (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .xgmii_rxd_i(xgmii_rxd_i),
    .xgmii_rxc_i(xgmii_rxc_i),
    .rx_valid_o (rx_valid),
    .rx_word_o  (rx_word)
  );

  yl_rx_parse #(
    .NumSessions(NumSessions)
  ) u_rx_parse (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .sess_cfg_i      (tuple_cfg),
    .match_en_i      (match_en),
    .rx_valid_i      (rx_valid),
    .rx_word_i       (rx_word),
    .rx_hint_o       (rx_hint),
    .rx_hdr_valid_o  (rx_hdr_valid),
    .rx_hdr_o        (rx_hdr),
    .rx_evt_valid_o  (rx_evt_valid),
    .rx_evt_o        (rx_evt),
    .pay_valid_o     (pay_valid),
    .pay_o           (pay),
    .egr_room_i      (egr_room),
    .egr_resv_valid_o(egr_resv_valid),
    .egr_resv_len_o  (egr_resv_len),
    .rx_frame_o      (rx_frame),
    .rx_drop_o       (rx_drop)
  );

  yl_tcp_state #(
    .NumSessions(NumSessions)
  ) u_tcp_state (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .cfg_i         (cfg),
    .sess_cfg_i    (tcp_cfg),
    .cmd_i         (cmd),
    .rx_hint_i     (rx_hint),
    .rx_hdr_valid_i(rx_hdr_valid),
    .rx_hdr_i      (rx_hdr),
    .rx_evt_valid_i(rx_evt_valid),
    .rx_evt_i      (rx_evt),
    .verdict_o     (verdict),
    .ord_commit_i  (ord_commit),
    .spec_commit_i (spec_commit),
    .tx_note_i     (tx_note),
    .tx_take_i     (tx_take),
    .tmr_evt_i     (tmr_evt),
    .unsent_valid_i(unsent_valid),
    .unsent_len_i  (unsent_len),
    .spec_busy_i   (spec_busy),
    .ing_open_i    (ing_open),
    .rtx_busy_i    (rtx_busy),
    .back_done_i   (back_done),
    .wnd_refusal_i (wnd_refusal),
    .status_o      (status),
    .data_req_o    (data_req),
    .ctl_req_o     (ctl_req),
    .ctl_kind_o    (ctl_kind),
    .rst_answer_o  (rst_answer),
    .rst_seq_o     (rst_seq),
    .wnd_refused_o (wnd_refused),
    .ack_note_o    (ack_note),
    .kill_o        (kill),
    .evt_o         (tcp_evt)
  );

  yl_rtx #(
    .NumSessions(NumSessions)
  ) u_rtx (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .tick_i              (tick_i),
    .cfg_i               (cfg),
    .cmd_i               (cmd),
    .rec_status_i        (rec_status),
    .tmr_status_i        (tmr_status),
    .ing_valid_i         (ing_valid),
    .ing_i               (ing),
    .ing_ready_o         (ing_ready),
    .ord_commit_i        (ord_commit),
    .spec_commit_i       (spec_commit),
    .tx_note_i           (tx_note),
    .ack_note_i          (ack_note),
    .wnd_refused_i       (wnd_refused),
    .bank_rd_valid_i     (bank_rd_valid),
    .bank_rd_i           (bank_rd),
    .bank_rd_ready_o     (bank_rd_ready),
    .bank_rd_data_valid_o(bank_rd_data_valid),
    .bank_rd_data_o      (bank_rd_data),
    .cap_wr_i            (cap_wr),
    .unsent_valid_o      (unsent_valid),
    .unsent_len_o        (unsent_len),
    .unsent_sum_o        (unsent_sum),
    .bank_free_o         (bank_free),
    .rec_free_o          (rec_free),
    .rtx_req_valid_o     (rtx_req_valid),
    .rtx_req_o           (rtx_req),
    .rtx_req_pop_i       (rtx_req_pop),
    .rtx_withdrawn_i     (rtx_withdrawn),
    .rtx_withdrawn_session_i(rtx_withdrawn_session),
    .rtx_busy_o          (rtx_busy),
    .back_done_o         (back_done),
    .tmr_evt_o           (tmr_evt),
    .evt_o               (rtx_evt)
  );

  yl_tx_sched #(
    .NumSessions(NumSessions)
  ) u_tx_sched (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .tick_i         (tick_i),
    .cfg_i          (cfg),
    .cmd_i          (cmd),
    .kill_i         (kill),
    .status_i       (sched_status),
    .iss_i          (sched_iss),
    .data_req_i     (data_req),
    .ctl_req_i      (ctl_req),
    .ctl_kind_i     (ctl_kind),
    .rst_answer_i   (rst_answer),
    .rst_seq_i      (rst_seq),
    .unsent_len_i   (unsent_len),
    .unsent_sum_i   (unsent_sum),
    .rtx_req_valid_i(rtx_req_valid),
    .rtx_req_i      (rtx_req),
    .rtx_req_pop_o  (rtx_req_pop),
    .rtx_withdrawn_o(rtx_withdrawn),
    .rtx_withdrawn_session_o(rtx_withdrawn_session),
    .hdr_valid_i    (hdr_valid),
    .spec_i         (spec_sched),
    .prep_valid_o   (prep_valid),
    .prep_desc_o    (prep_desc),
    .prep_withdraw_o(prep_withdraw),
    .prep_ready_i   (prep_ready),
    .prep_done_i    (prep_done),
    .frame_ack_i    (frame_ack),
    .start_ok_next_i(start_ok_next),
    .tx_end_i       (tx_end),
    .tx_start_o     (tx_start),
    .tx_start_spec_o(tx_start_spec),
    .tx_note_o      (tx_note),
    .tx_take_o      (tx_take),
    .in_flight_o    (in_flight)
  );

  yl_spec_tx #(
    .NumSessions(NumSessions)
  ) u_spec_tx (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .tick_i              (tick_i),
    .cfg_i               (cfg),
    .sess_cfg_i          (build_cfg),
    .hdr_cfg_i           (hdr_cfg),
    .cmd_i               (cmd),
    .status_i            (arm_status),
    .strat_valid_i       (strat_valid_i),
    .strat_req_i         (strat_req),
    .strat_ready_o       (strat_ready_o),
    .strat_rsp_valid_o   (strat_rsp_valid_o),
    .strat_rsp_o         (strat_rsp),
    .strat_disarm_o      (strat_disarm_o),
    .tpl_wr_i            (tpl_wr),
    .tpl_rsp_o           (tpl_rsp),
    .kill_i              (kill),
    .ing_claim_i         (ing_claim),
    .ing_open_i          (ing_open),
    .rtx_busy_i          (rtx_busy),
    .unsent_valid_i      (unsent_valid),
    .bank_free_i         (bank_free),
    .rec_free_i          (rec_free),
    .spec_busy_o         (spec_busy),
    .hdr_valid_o         (hdr_valid),
    .spec_sched_o        (spec_sched),
    .prep_valid_i        (prep_valid),
    .prep_desc_i         (prep_desc),
    .prep_withdraw_i     (prep_withdraw),
    .prep_ready_o        (prep_ready),
    .prep_done_o         (prep_done),
    .frame_ack_o         (frame_ack),
    .tx_start_i          (tx_start),
    .tx_start_spec_i     (tx_start_spec),
    .tx_end_i            (tx_end),
    .spec_on_wire_i      (spec_on_wire),
    .tx_word_valid_o     (tx_word_valid),
    .tx_word_o           (tx_word),
    .late_merge_o        (late_merge),
    .mac_abort_o         (mac_abort),
    .bank_rd_valid_o     (bank_rd_valid),
    .bank_rd_o           (bank_rd),
    .bank_rd_ready_i     (bank_rd_ready),
    .bank_rd_data_valid_i(bank_rd_data_valid),
    .bank_rd_data_i      (bank_rd_data),
    .cap_wr_o            (cap_wr),
    .spec_commit_o       (spec_commit),
    .wnd_refusal_o       (wnd_refusal),
    .evt_o               (spec_evt)
  );

  yl_mac_tx u_mac_tx (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .tx_start_i     (tx_start),
    .tx_start_spec_i(tx_start_spec),
    .tx_word_valid_i(tx_word_valid),
    .tx_word_i      (tx_word),
    .late_merge_i   (late_merge),
    .abort_i        (mac_abort),
    .start_ok_next_o(start_ok_next),
    .spec_on_wire_o (spec_on_wire),
    .tx_end_o       (tx_end),
    .xgmii_txd_o    (xgmii_txd_o),
    .xgmii_txc_o    (xgmii_txc_o)
  );

  yl_host #(
    .NumSessions(NumSessions)
  ) u_host (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .s_order_tvalid_i(s_order_tvalid_i),
    .s_order_tready_o(s_order_tready_o),
    .s_order_tdata_i (s_order_tdata_i),
    .s_order_tkeep_i (s_order_tkeep_i),
    .s_order_tlast_i (s_order_tlast_i),
    .s_order_tdest_i (s_order_tdest_i),
    .m_rx_tvalid_o   (m_rx_tvalid_o),
    .m_rx_tready_i   (m_rx_tready_i),
    .m_rx_tdata_o    (m_rx_tdata_o),
    .m_rx_tkeep_o    (m_rx_tkeep_o),
    .m_rx_tlast_o    (m_rx_tlast_o),
    .m_rx_tdest_o    (m_rx_tdest_o),
    .m_rx_tuser_o    (m_rx_tuser_o),
    .evt_valid_o     (evt_valid_o),
    .evt_ready_i     (evt_ready_i),
    .evt_o           (evt_out),
    .cfg_o           (cfg),
    .sess_cfg_o      (sess_cfg),
    .cmd_o           (cmd),
    .status_i        (status),
    .spec_busy_i     (spec_busy),
    .in_flight_i     (in_flight),
    .ctl_req_i       (ctl_req),
    .kill_i          (kill),
    .ing_open_o      (ing_open),
    .ing_claim_o     (ing_claim),
    .ing_valid_o     (ing_valid),
    .ing_o           (ing),
    .ing_ready_i     (ing_ready),
    .ord_commit_o    (ord_commit),
    .bank_free_i     (bank_free),
    .rec_free_i      (rec_free),
    .pay_valid_i     (pay_valid),
    .pay_i           (pay),
    .egr_room_o      (egr_room),
    .egr_resv_valid_i(egr_resv_valid),
    .egr_resv_len_i  (egr_resv_len),
    .verdict_i       (verdict),
    .tpl_wr_o        (tpl_wr),
    .tpl_rsp_i       (tpl_rsp),
    .tcp_evt_i       (tcp_evt),
    .rtx_evt_i       (rtx_evt),
    .spec_evt_i      (spec_evt),
    .rx_frame_i      (rx_frame),
    .rx_drop_i       (rx_drop),
    .tx_frame_i      (tx_end.valid && !tx_end.aborted)
  );

  // AXI protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

`ifndef SYNTHESIS
  // Frame in the builder's prep slot
  tx_class_e prep_cls_q;
  ctl_kind_e prep_kind_q;
  session_t  prep_session_q;

  always_ff @(posedge clk_i) begin
    if (prep_valid && prep_ready) begin
      prep_cls_q     <= prep_desc.cls;
      prep_kind_q    <= prep_desc.kind;
      prep_session_q <= prep_desc.session;
    end
  end

  // Sessions whose kill RST has started since their last OPEN, the SYN_SENT answer excluded
  logic [NumSessions-1:0] rst_started_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rst_started_q <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (cmd.valid && cmd.op == CMD_OPEN && cmd.session == session_t'(s)) begin
          rst_started_q[s] <= 1'b0;
        end else if (tx_start && !tx_start_spec && prep_cls_q == CLS_CTRL && prep_kind_q == CTL_RST &&
                     prep_session_q == session_t'(s)) begin
          rst_started_q[s] <= 1'b1;
        end
      end
    end
  end

  // Frame framing on the transmit lane
  logic lane_open_q;
  logic lane_open_d;
  logic lane_bad;

  always_comb begin
    lane_open_d = lane_open_q;
    lane_bad    = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      if (xgmii_txc_o[lane]) begin
        unique case (xgmii_txd_o[8*lane+:8])
          XGMII_START: begin
            if (lane_open_d || lane != 0) lane_bad = 1'b1;
            lane_open_d = 1'b1;
          end
          XGMII_TERM, XGMII_ERROR: lane_open_d = 1'b0;
          default: if (lane_open_d) lane_bad = 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lane_open_q <= 1'b0;
    end else begin
      lane_open_q <= lane_open_d;
    end
  end

  // Invariant 3: a frame ends with /T/ or /E/ and nothing else interrupts it
  `YL_ASSERT_NEVER(a_inv3_frame_ends, lane_bad, clk_i, rst_n)

  // Invariant 5: one speculative frame on the port
  `YL_ASSERT(a_inv5_one_spec, $onehot0(spec_busy), clk_i, rst_n)
  `YL_ASSERT_NEVER(a_inv5_no_second_start, tx_start_spec && spec_on_wire, clk_i, rst_n)

  for (genvar s = 0; s < NumSessions; s++) begin : g_invariants
    tcp_state_e state;
    seq_t       una;
    seq_t       nxt;
    seq_t       tail;
    seq_t       tail_q;
    logic       commit_hit;
    logic       commit_hit_q;
    logic       open_hit;
    logic [1:0] open_hit_q;
    logic       note_data;
    logic       note_spec;
    logic       note_here;
    logic       note_here_q;
    seq_t       iss;
    seq_t       iss_q;
    seq_t       una_q;
    seq_t       nxt_q;
    logic [31:0] wnd;
    logic [31:0] wnd_q;
    len_t       commit_len;
    len_t       commit_len_q;
    logic       synced;
    logic       ack_beyond;
    logic [1:0] ack_beyond_q;
    logic [FREE_W-1:0] bank_used;
    logic [FREE_W-1:0] una_offset;

    assign state      = status[s].state;
    assign una        = status[s].snd_una;
    assign nxt        = status[s].snd_nxt;
    assign tail       = status[s].commit_tail;
    assign commit_hit = (ord_commit.valid && ord_commit.session == session_t'(s)) ||
                        (spec_commit.valid && spec_commit.session == session_t'(s));
    assign open_hit   = cmd.valid && cmd.op == CMD_OPEN && cmd.session == session_t'(s);
    assign note_data  = tx_note.valid && !tx_note.aborted && tx_note.session == session_t'(s) &&
                        tx_note.cls inside {CLS_DATA, CLS_RTX};
    assign note_spec  = tx_note.valid && !tx_note.aborted && tx_note.session == session_t'(s) &&
                        tx_note.cls == CLS_SPEC;
    assign note_here  = tx_note.valid && tx_note.session == session_t'(s);
    assign iss        = sess_cfg[s].iss;
    assign wnd        = status[s].snd_wnd;
    assign commit_len = (ord_commit.valid && ord_commit.session == session_t'(s)) ?
                        ord_commit.len : spec_commit.len;
    assign synced     = !(state inside {TCP_CLOSED, TCP_SYN_SENT});
    assign ack_beyond = rx_evt_valid && rx_evt.session == session_t'(s) && state != TCP_CLOSED &&
                        seq_lt(nxt, rx_evt.ack);

    // Offsets in the bank, counted from the start of the oldest line still held
    assign bank_used  = FREE_W'(BANK_BYTES) - bank_free[s];
    assign una_offset = una[FREE_W-1:0] - (tail[FREE_W-1:0] - bank_used);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        tail_q       <= '0;
        commit_hit_q <= 1'b0;
        open_hit_q   <= '0;
        note_here_q  <= 1'b0;
        iss_q        <= '0;
        una_q        <= '0;
        nxt_q        <= '0;
        wnd_q        <= '0;
        commit_len_q <= '0;
        ack_beyond_q <= '0;
      end else begin
        tail_q       <= tail;
        commit_hit_q <= commit_hit;
        open_hit_q   <= {open_hit_q[0], open_hit};
        note_here_q  <= note_here;
        iss_q        <= iss;
        una_q        <= una;
        nxt_q        <= nxt;
        wnd_q        <= wnd;
        commit_len_q <= commit_len;
        ack_beyond_q <= {ack_beyond_q[0], ack_beyond};
      end
    end

    // Invariant 1: the commit tail moves only on a commit or an OPEN
    `YL_ASSERT(a_inv1_tail_on_commit, tail != tail_q |-> commit_hit_q || open_hit_q != '0, clk_i,
               rst_n)
    `YL_ASSERT(a_inv1_data_within_tail,
               note_data |-> seq_le(seq_t'(tx_note.seq + seq_t'(tx_note.len)), tail), clk_i, rst_n)
    `YL_ASSERT(a_inv1_spec_with_commit,
               note_spec |-> spec_commit.valid && spec_commit.session == session_t'(s) &&
                   spec_commit.seq == tx_note.seq,
               clk_i, rst_n)

    `YL_ASSERT(a_inv1_tail_by_length, commit_hit_q |-> tail == tail_q + seq_t'(commit_len_q), clk_i,
               rst_n)
    `YL_ASSERT(a_inv1_open_loads_iss,
               open_hit_q[0] |-> tail == iss_q + seq_t'(1) && nxt == iss_q, clk_i, rst_n)
    `YL_ASSERT(a_inv1_nxt_on_note, !note_here_q && !open_hit_q[0] |-> nxt == nxt_q, clk_i, rst_n)

    // The FIN is the only sequence number beyond the commit tail
    `YL_ASSERT(a_inv1_nxt_within_tail, seq_le(nxt, tail) || nxt == tail + seq_t'(1), clk_i, rst_n)

    // Invariant 2: unacknowledged bytes stay in the part of the bank not yet freed
    `YL_ASSERT(a_inv2_bank_not_overrun, synced |-> bank_free[s] <= FREE_W'(BANK_BYTES), clk_i, rst_n)
    `YL_ASSERT(a_inv2_unacked_held, synced && una != tail + seq_t'(1) |-> una_offset <= bank_used,
               clk_i, rst_n)

    // Invariant 4: snd_una never passes snd_nxt
    `YL_ASSERT(a_inv4_una_within_nxt, state != TCP_CLOSED |-> seq_le(una, nxt), clk_i, rst_n)

    // An event is applied in its own cycle or the next, so check both
    `YL_ASSERT(a_inv4_beyond_refused, ack_beyond_q != '0 |-> una == una_q && wnd == wnd_q, clk_i,
               rst_n)

    // After its kill RST starts, a session sends nothing until it is opened again
    `YL_ASSERT_NEVER(a_silent_after_rst,
                     rst_started_q[s] && tx_start &&
                         (tx_start_spec ? spec_sched.session == session_t'(s) :
                                          prep_session_q == session_t'(s)),
                     clk_i, rst_n)
  end

  // Scheduler waits in decisions, counted over consecutive decisions in which the class or the
  // session request stays eligible. A kill in the decision cycle restarts the count, because the
  // pick of the killed session is dropped there without aging its class. The counters read the
  // scheduler's picks by hierarchical name, because no port carries them.
  localparam int unsigned SchedAgeLimit = 4;
  localparam int unsigned ClassWaitBound = SchedAgeLimit + 2;
  localparam int unsigned SessionWaitBound = NumSessions * ClassWaitBound + NumSessions - 1;

  logic [2:0] class_lost_q [3];

  for (genvar c = 0; c < 3; c++) begin : g_class_wait
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        class_lost_q[c] <= '0;
      end else if (u_tx_sched.decide) begin
        if (u_tx_sched.class_win[c] || !u_tx_sched.class_has[c] || kill.valid) begin
          class_lost_q[c] <= '0;
        end else if (class_lost_q[c] != '1) begin
          class_lost_q[c] <= class_lost_q[c] + 3'd1;
        end
      end
    end

    `YL_ASSERT(a_class_wait_bound, class_lost_q[c] <= 3'(ClassWaitBound), clk_i, rst_n)
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_session_wait
    logic       data_elig_q;
    logic       ctl_elig_q;
    logic [7:0] data_lost_q;
    logic [7:0] ctl_lost_q;
    logic       data_won;
    logic       ctl_won;

    assign data_won = u_tx_sched.class_win[1] && u_tx_sched.win_session == session_t'(s);
    assign ctl_won  = u_tx_sched.class_win[2] && u_tx_sched.win_session == session_t'(s);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        data_elig_q <= 1'b0;
        ctl_elig_q  <= 1'b0;
        data_lost_q <= '0;
        ctl_lost_q  <= '0;
      end else begin
        data_elig_q <= u_tx_sched.data_elig[s];
        ctl_elig_q  <= u_tx_sched.ctl_elig[s];
        if (u_tx_sched.decide) begin
          if (data_won || !data_elig_q || kill.valid) data_lost_q <= '0;
          else if (data_lost_q != '1) data_lost_q <= data_lost_q + 8'd1;
          if (ctl_won || !ctl_elig_q || kill.valid) ctl_lost_q <= '0;
          else if (ctl_lost_q != '1) ctl_lost_q <= ctl_lost_q + 8'd1;
        end
      end
    end

    `YL_ASSERT(a_data_wait_bound, data_lost_q <= 8'(SessionWaitBound), clk_i, rst_n)
    `YL_ASSERT(a_ctl_wait_bound, ctl_lost_q <= 8'(SessionWaitBound), clk_i, rst_n)
  end
`endif

endmodule
