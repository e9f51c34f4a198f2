// Top netlist testbench

`timescale 1ns / 1ps

module tb_toe;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  reg awvalid = 1'b0;
  reg [15:0] awaddr = 16'd0;
  reg wvalid = 1'b0;
  reg [31:0] wdata = 32'd0;
  reg bready = 1'b0;
  reg arvalid = 1'b0;
  reg [15:0] araddr = 16'd0;
  reg rready = 1'b0;

  wire [63:0] txd;
  wire [7:0] txc;
  wire strat_ready;
  wire strat_rsp_valid;
  wire [1:0] strat_rsp_op;
  wire strat_rsp_accepted;
  wire [3:0] strat_rsp_reason;
  wire strat_disarm;
  wire order_tready;
  wire rx_tvalid;
  wire [63:0] rx_tdata;
  wire [7:0] rx_tkeep;
  wire rx_tlast;
  wire [4:0] rx_tdest;
  wire rx_tuser;
  wire evt_valid;
  wire [4:0] evt_session;
  wire [2:0] evt_code;
  wire [7:0] evt_reason;
  wire [7:0] evt_count;
  wire awready;
  wire wready;
  wire bvalid;
  wire [1:0] bresp;
  wire arready;
  wire rvalid;
  wire [31:0] rdata;
  wire [1:0] rresp;

  integer cycle = 0;
  integer errors = 0;
  reg [31:0] read_value;
  reg [1:0] read_resp;

  yl_toe dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .tick_i              (1'b0),
    .xgmii_rxd_i         ({8{8'h07}}),
    .xgmii_rxc_i         (8'hFF),
    .xgmii_txd_o         (txd),
    .xgmii_txc_o         (txc),
    .strat_valid_i       (1'b0),
    .strat_ready_o       (strat_ready),
    .strat_op_i          (2'd0),
    .strat_session_i     (5'd0),
    .strat_template_i    (4'd0),
    .strat_field_i       (2'd0),
    .strat_value_i       (64'd0),
    .strat_rsp_valid_o   (strat_rsp_valid),
    .strat_rsp_op_o      (strat_rsp_op),
    .strat_rsp_accepted_o(strat_rsp_accepted),
    .strat_rsp_reason_o  (strat_rsp_reason),
    .strat_disarm_o      (strat_disarm),
    .s_order_tvalid_i    (1'b0),
    .s_order_tready_o    (order_tready),
    .s_order_tdata_i     (64'd0),
    .s_order_tkeep_i     (8'd0),
    .s_order_tlast_i     (1'b0),
    .s_order_tdest_i     (5'd0),
    .m_rx_tvalid_o       (rx_tvalid),
    .m_rx_tready_i       (1'b1),
    .m_rx_tdata_o        (rx_tdata),
    .m_rx_tkeep_o        (rx_tkeep),
    .m_rx_tlast_o        (rx_tlast),
    .m_rx_tdest_o        (rx_tdest),
    .m_rx_tuser_o        (rx_tuser),
    .evt_valid_o         (evt_valid),
    .evt_ready_i         (1'b1),
    .evt_session_o       (evt_session),
    .evt_code_o          (evt_code),
    .evt_reason_o        (evt_reason),
    .evt_count_o         (evt_count),
    .s_axil_awvalid_i    (awvalid),
    .s_axil_awready_o    (awready),
    .s_axil_awaddr_i     (awaddr),
    .s_axil_awprot_i     (3'd0),
    .s_axil_wvalid_i     (wvalid),
    .s_axil_wready_o     (wready),
    .s_axil_wdata_i      (wdata),
    .s_axil_wstrb_i      (4'hF),
    .s_axil_bvalid_o     (bvalid),
    .s_axil_bready_i     (bready),
    .s_axil_bresp_o      (bresp),
    .s_axil_arvalid_i    (arvalid),
    .s_axil_arready_o    (arready),
    .s_axil_araddr_i     (araddr),
    .s_axil_arprot_i     (3'd0),
    .s_axil_rvalid_o     (rvalid),
    .s_axil_rready_i     (rready),
    .s_axil_rdata_o      (rdata),
    .s_axil_rresp_o      (rresp)
  );

  always #1.1765 clk = ~clk;

  // Record the control outputs once a cycle
  always @(negedge clk) begin
    $display("cycle %0d rst_n %b control %b %b%b%b%b%b%b%b%b %b%b%b%b%b%b txc %h txd %h", cycle,
             rst_n, strat_ready, strat_rsp_valid, strat_disarm, order_tready, rx_tvalid,
             rx_tlast, evt_valid, awready, wready, bvalid, arready, rvalid, bresp, rresp,
             rx_tuser, txc, txd);
    cycle = cycle + 1;
  end

  // Write one register
  task axil_write(input [15:0] address, input [31:0] value);
    begin
      @(posedge clk);
      #0.2;
      awvalid = 1'b1;
      awaddr = address;
      wvalid = 1'b1;
      wdata = value;
      bready = 1'b1;
      while (awvalid || wvalid) begin
        @(posedge clk);
        if (awready === 1'b1) awvalid <= 1'b0;
        if (wready === 1'b1) wvalid <= 1'b0;
        #0.2;
      end
      while (bvalid !== 1'b1) begin
        @(posedge clk);
        #0.2;
      end
      if (bresp !== 2'b00) begin
        $display("ERROR: write of %h to %h ended with response %b", value, address, bresp);
        errors = errors + 1;
      end
      @(posedge clk);
      #0.2 bready = 1'b0;
    end
  endtask

  // Read one register
  task axil_read(input [15:0] address, output [31:0] value);
    begin
      @(posedge clk);
      #0.2;
      arvalid = 1'b1;
      araddr = address;
      rready = 1'b1;
      while (arvalid) begin
        @(posedge clk);
        if (arready === 1'b1) arvalid <= 1'b0;
        #0.2;
      end
      while (rvalid !== 1'b1) begin
        @(posedge clk);
        #0.2;
      end
      value = rdata;
      read_resp = rresp;
      @(posedge clk);
      #0.2 rready = 1'b0;
    end
  endtask

  // Check one register value
  task expect_read(input [15:0] address, input [31:0] expected);
    begin
      axil_read(address, read_value);
      $display("gate yl_toe: read %h from %h, expected %h", read_value, address, expected);
      if (read_value !== expected || read_resp !== 2'b00) begin
        $display("ERROR: read of %h gave %h with response %b", address, read_value, read_resp);
        errors = errors + 1;
      end
    end
  endtask

  // Reset from unknown state, then access the register port
  initial begin
    $display("gate yl_toe: clocking from unknown state, then reset for 8 cycles");
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b0;
    repeat (8) @(posedge clk);
    #0.2 rst_n = 1'b1;
    repeat (8) @(posedge clk);

    $display("gate yl_toe: register access");
    expect_read(16'h0000, 32'h594C0100);
    axil_write(16'h0008, 32'hA5C3_0F96);
    expect_read(16'h0008, 32'hA5C3_0F96);
    axil_write(16'h0008, 32'h5A3C_F069);
    expect_read(16'h0008, 32'h5A3C_F069);
    repeat (8) @(posedge clk);

    $display("gate yl_toe: %0d errors", errors);
    $finish;
  end

endmodule
