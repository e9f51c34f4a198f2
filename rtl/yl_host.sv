// Host interfaces, register file and event queue

`include "yl_assert.svh"

module yl_host
  import yl_pkg::*;
  import yl_reg_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite register port
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [           31:0] s_axil_wdata_i,
    input  logic [            3:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [           31:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // Order ingress
    input  logic            s_order_tvalid_i,
    output logic            s_order_tready_o,
    input  logic     [63:0] s_order_tdata_i,
    input  logic     [ 7:0] s_order_tkeep_i,
    input  logic            s_order_tlast_i,
    input  session_t        s_order_tdest_i,

    // Received payload
    output logic            m_rx_tvalid_o,
    input  logic            m_rx_tready_i,
    output logic     [63:0] m_rx_tdata_o,
    output logic     [ 7:0] m_rx_tkeep_o,
    output logic            m_rx_tlast_o,
    output session_t        m_rx_tdest_o,
    output logic            m_rx_tuser_o,

    // Event stream
    output logic     evt_valid_o,
    input  logic     evt_ready_i,
    output evt_out_t evt_o,

    // Configuration and commands
    output global_cfg_t                    cfg_o,
    output sess_cfg_t                      sess_cfg_o [NumSessions],
    output cmd_t                           cmd_o,
    input  sess_status_t                   status_i   [NumSessions],
    input  logic         [NumSessions-1:0] spec_busy_i,
    input  logic         [NumSessions-1:0] in_flight_i,
    input  logic         [NumSessions-1:0] ctl_req_i,
    input  kill_t                          kill_i,

    // Ingress into the banks
    output logic    [NumSessions-1:0] ing_open_o,
    output kill_t                     ing_claim_o,
    output logic                      ing_valid_o,
    output ing_wr_t                   ing_o,
    input  logic                      ing_ready_i,
    output commit_t                   ord_commit_o,
    input  logic    [     FREE_W-1:0] bank_free_i [NumSessions],
    input  logic    [     RECORD_W:0] rec_free_i  [NumSessions],

    // Egress from the parser
    input  logic        pay_valid_i,
    input  rx_pay_t     pay_i,
    output len_t        egr_room_o,
    input  logic        egr_resv_valid_i,
    input  len_t        egr_resv_len_i,
    input  rx_verdict_t verdict_i,

    // Templates
    output tpl_wr_t  tpl_wr_o,
    input  tpl_rsp_t tpl_rsp_i,

    // Events and counters from the units
    input evt_t                    tcp_evt_i,
    input evt_t                    rtx_evt_i,
    input evt_t                    spec_evt_i,
    input logic                    rx_frame_i,
    input logic [NUM_RX_DROPS-1:0] rx_drop_i,
    input logic                    tx_frame_i
);

  logic        [NumSessions-1:0] evt_pend;
  logic        [NumSessions-1:0] evt_final_pend;
  logic                          egr_busy;
  evt_t                          order_drop     [          2];
  evt_t                          unit_evt       [          3];
  evt_t                          evt_in         [          5];

  // Session state seen by the register file and the ingress
  reg_status_t                   reg_status     [NumSessions];
  ing_status_t                   ing_status     [NumSessions];

  for (genvar s = 0; s < NumSessions; s++) begin : g_status
    assign reg_status[s] = reg_status_view(status_i[s]);
    assign ing_status[s] = ing_status_view(status_i[s]);
  end

  yl_host_regs #(
      .NumSessions(NumSessions)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .cfg_o           (cfg_o),
      .sess_cfg_o      (sess_cfg_o),
      .cmd_o           (cmd_o),
      .status_i        (reg_status),
      .spec_busy_i     (spec_busy_i),
      .in_flight_i     (in_flight_i),
      .ctl_req_i       (ctl_req_i),
      .bank_free_i     (bank_free_i),
      .rec_free_i      (rec_free_i),
      .ing_open_i      (ing_open_o),
      .evt_pend_i      (evt_pend),
      .evt_final_pend_i(evt_final_pend),
      .egr_busy_i      (egr_busy),
      .tpl_wr_o        (tpl_wr_o),
      .tpl_rsp_i       (tpl_rsp_i),
      .rx_frame_i      (rx_frame_i),
      .tx_frame_i      (tx_frame_i),
      .rx_drop_i       (rx_drop_i),
      .order_drop_i    (order_drop),
      .unit_evt_i      (unit_evt)
  );

  yl_host_ingress #(
      .NumSessions(NumSessions)
  ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_order_tvalid_i(s_order_tvalid_i),
      .s_order_tready_o(s_order_tready_o),
      .s_order_tdata_i (s_order_tdata_i),
      .s_order_tkeep_i (s_order_tkeep_i),
      .s_order_tlast_i (s_order_tlast_i),
      .s_order_tdest_i (s_order_tdest_i),
      .status_i        (ing_status),
      .spec_busy_i     (spec_busy_i),
      .bank_free_i     (bank_free_i),
      .rec_free_i      (rec_free_i),
      .kill_i          (kill_i),
      .ing_open_o      (ing_open_o),
      .ing_claim_o     (ing_claim_o),
      .ing_valid_o     (ing_valid_o),
      .ing_o           (ing_o),
      .ing_ready_i     (ing_ready_i),
      .ord_commit_o    (ord_commit_o),
      .drop_o          (order_drop)
  );

  yl_host_egress u_egress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pay_valid_i     (pay_valid_i),
      .pay_i           (pay_i),
      .egr_room_o      (egr_room_o),
      .egr_resv_valid_i(egr_resv_valid_i),
      .egr_resv_len_i  (egr_resv_len_i),
      .verdict_i       (verdict_i),
      .m_rx_tvalid_o   (m_rx_tvalid_o),
      .m_rx_tready_i   (m_rx_tready_i),
      .m_rx_tdata_o    (m_rx_tdata_o),
      .m_rx_tkeep_o    (m_rx_tkeep_o),
      .m_rx_tlast_o    (m_rx_tlast_o),
      .m_rx_tdest_o    (m_rx_tdest_o),
      .m_rx_tuser_o    (m_rx_tuser_o),
      .busy_o          (egr_busy)
  );

  // Event sources, any of them may fire in the same cycle
  assign unit_evt[0] = tcp_evt_i;
  assign unit_evt[1] = rtx_evt_i;
  assign unit_evt[2] = spec_evt_i;
  assign evt_in[0]   = tcp_evt_i;
  assign evt_in[1]   = rtx_evt_i;
  assign evt_in[2]   = spec_evt_i;
  assign evt_in[3]   = order_drop[0];
  assign evt_in[4]   = order_drop[1];

  yl_host_events #(
      .NumSessions(NumSessions),
      .NumInputs  (5)
  ) u_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .evt_i       (evt_in),
      .evt_valid_o (evt_valid_o),
      .evt_ready_i (evt_ready_i),
      .evt_o       (evt_o),
      .pend_o      (evt_pend),
      .final_pend_o(evt_final_pend)
  );

  `YL_ASSERT_KNOWN(a_outputs_known, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o,
                                     s_order_tready_o, m_rx_tvalid_o, evt_valid_o, ing_valid_o,
                                     cmd_o.valid, tpl_wr_o.valid, ord_commit_o.valid}, clk_i,
                   rst_ni)

endmodule
