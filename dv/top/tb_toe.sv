// Top-level testbench

module tb_toe;
  import yl_pkg::*;
  import yl_reg_pkg::*;
  import yl_tb_pkg::*;
  import tb_toe_model_pkg::*;
  import tb_toe_env_pkg::*;
  import tb_toe_test_pkg::*;

  logic clk = 0;
  longint unsigned max_cycles;
  int unsigned tick_count;

  always #(CLK_PERIOD / 2) clk = ~clk;

  yl_axil_if  axil_if (.clk(clk));
  yl_axis_if  order_if (.clk(clk));
  yl_axis_if  rx_if (.clk(clk));
  yl_evt_if   evt_if (.clk(clk));
  yl_strat_if strat_if (.clk(clk));
  yl_xgmii_if rxd_if (.clk(clk));
  yl_xgmii_if txd_if (.clk(clk));
  yl_misc_if  misc_if (.clk(clk));

  yl_toe dut (
    .clk_i               (clk),
    .rst_ni              (misc_if.rst_n),
    .tick_i              (misc_if.tick),
    .xgmii_rxd_i         (rxd_if.d),
    .xgmii_rxc_i         (rxd_if.c),
    .xgmii_txd_o         (txd_if.d),
    .xgmii_txc_o         (txd_if.c),
    .strat_valid_i       (strat_if.valid),
    .strat_ready_o       (strat_if.ready),
    .strat_op_i          (strat_op_e'(strat_if.op)),
    .strat_session_i     (strat_if.session),
    .strat_template_i    (strat_if.template_id),
    .strat_field_i       (strat_if.field),
    .strat_value_i       (strat_if.value),
    .strat_rsp_valid_o   (strat_if.rsp_valid),
    .strat_rsp_op_o      (strat_if.rsp_op),
    .strat_rsp_accepted_o(strat_if.rsp_accepted),
    .strat_rsp_reason_o  (strat_if.rsp_reason),
    .strat_disarm_o      (strat_if.disarm),
    .s_order_tvalid_i    (order_if.tvalid),
    .s_order_tready_o    (order_if.tready),
    .s_order_tdata_i     (order_if.tdata),
    .s_order_tkeep_i     (order_if.tkeep),
    .s_order_tlast_i     (order_if.tlast),
    .s_order_tdest_i     (order_if.tdest),
    .m_rx_tvalid_o       (rx_if.tvalid),
    .m_rx_tready_i       (rx_if.tready),
    .m_rx_tdata_o        (rx_if.tdata),
    .m_rx_tkeep_o        (rx_if.tkeep),
    .m_rx_tlast_o        (rx_if.tlast),
    .m_rx_tdest_o        (rx_if.tdest),
    .m_rx_tuser_o        (rx_if.tuser),
    .evt_valid_o         (evt_if.valid),
    .evt_ready_i         (evt_if.ready),
    .evt_session_o       (evt_if.session),
    .evt_code_o          (evt_if.code),
    .evt_reason_o        (evt_if.reason),
    .evt_count_o         (evt_if.count),
    .s_axil_awvalid_i    (axil_if.awvalid),
    .s_axil_awready_o    (axil_if.awready),
    .s_axil_awaddr_i     (axil_if.awaddr),
    .s_axil_awprot_i     (axil_if.awprot),
    .s_axil_wvalid_i     (axil_if.wvalid),
    .s_axil_wready_o     (axil_if.wready),
    .s_axil_wdata_i      (axil_if.wdata),
    .s_axil_wstrb_i      (axil_if.wstrb),
    .s_axil_bvalid_o     (axil_if.bvalid),
    .s_axil_bready_i     (axil_if.bready),
    .s_axil_bresp_o      (axil_if.bresp),
    .s_axil_arvalid_i    (axil_if.arvalid),
    .s_axil_arready_o    (axil_if.arready),
    .s_axil_araddr_i     (axil_if.araddr),
    .s_axil_arprot_i     (axil_if.arprot),
    .s_axil_rvalid_o     (axil_if.rvalid),
    .s_axil_rready_i     (axil_if.rready),
    .s_axil_rdata_o      (axil_if.rdata),
    .s_axil_rresp_o      (axil_if.rresp)
  );

  // Scheduler request register, the one internal signal the tests read
  assign misc_if.sched_data_req    = 32'(dut.u_tx_sched.data_req_q);
  assign misc_if.sched_probe_valid = 1'b1;

  // Timer tick every tick_period
  always_ff @(posedge clk) begin
    if (!misc_if.rst_n) begin
      tick_count   <= 0;
      misc_if.tick <= 0;
    end else begin
      tick_count   <= (tick_count == tick_period - 1) ? 0 : tick_count + 1;
      misc_if.tick <= (tick_count == tick_period - 1);
    end
  end

  // Lane dump for debugging
  bit trace_lanes;
  initial trace_lanes = $test$plusargs("trace_lanes");
  always @(posedge clk)
    if (trace_lanes && (txd_if.c != 8'hFF || txd_if.d != 64'h0707070707070707))
      $display("[%0d] txd %016x txc %02x", $time / CLK_PERIOD - 1, txd_if.d, txd_if.c);

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
    $fatal(1, "TEST FAILED: watchdog");
  end

  initial begin
    toe_env  env;
    toe_test test;
    string   name;
    int      seed;
    int      offset;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("seed_offset=%d", offset)) seed += offset;
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", name)) name = "e2e_basic";
    void'($value$plusargs("tick_cycles=%d", tick_period));
    $display("[0] test %s, seed %0d, a tick every %0d cycles", name, seed, tick_period);

    // Drop the reset before the first edge so that every flop sees its asynchronous clear
    misc_if.rst_n = 1;
    #1 misc_if.rst_n = 0;
    env = new(axil_if, order_if, rx_if, evt_if, strat_if, rxd_if, txd_if, misc_if);
    env.idle_ports();
    test = new(env);
    test.run(name);
  end
endmodule
