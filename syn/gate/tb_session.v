// One session through the top

`timescale 1ns / 1ps

module tb_session;

  localparam CYCLE_LIMIT = 20000;
  localparam FRAME_WAIT = 600;
  localparam MAX_BYTES = 1600;

  localparam [1:0] STRAT_ARM = 2'd0;
  localparam [1:0] STRAT_BIND = 2'd1;
  localparam [1:0] STRAT_COMMIT = 2'd2;
  localparam [1:0] STRAT_CANCEL = 2'd3;

  localparam [7:0] TCP_SYN = 8'h02;
  localparam [7:0] TCP_ACK = 8'h10;

  localparam [15:0] REG_ID = 16'h0000;
  localparam [15:0] REG_LOCAL_MAC_LO = 16'h0008;
  localparam [15:0] REG_LOCAL_MAC_HI = 16'h000C;
  localparam [15:0] REG_TX_FRAMES = 16'h0104;
  localparam [15:0] SESS = 16'h1000;
  localparam [15:0] SESS_CMD = 16'h1020;
  localparam [15:0] SESS_STATE = 16'h1024;
  localparam [15:0] SESS_SND_UNA = 16'h102C;
  localparam [15:0] SESS_SND_NXT = 16'h1030;
  localparam [15:0] TPL_DESC = 16'h3000;
  localparam [15:0] TPL_DATA = 16'h4000;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  reg released = 1'b0;

  reg [63:0] rxd = {8{8'h07}};
  reg [7:0] rxc = 8'hFF;

  reg strat_valid = 1'b0;
  reg [1:0] strat_op = 2'd0;
  reg [3:0] strat_template = 4'd0;
  reg [1:0] strat_field = 2'd0;
  reg [63:0] strat_value = 64'd0;

  reg order_tvalid = 1'b0;
  reg [63:0] order_tdata = 64'd0;
  reg [7:0] order_tkeep = 8'd0;
  reg order_tlast = 1'b0;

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

  // Session setup from plusargs
  reg [47:0] local_mac;
  reg [47:0] remote_mac;
  reg [31:0] local_ip;
  reg [31:0] remote_ip;
  reg [15:0] local_port;
  reg [15:0] remote_port;
  reg [31:0] iss;
  reg [31:0] peer_iss;
  reg [63:0] bind_first;
  reg [63:0] bind_second;
  integer order_len;
  integer tpl_len;
  integer field_offset;
  integer field_width;
  reg [7:0] order_bytes[0:255];
  reg [7:0] tpl_bytes[0:255];

  integer cycle = 0;
  integer errors = 0;
  integer unknown_cycles = 0;
  integer tx_fd;
  integer rx_fd;

  // Transmit capture
  reg in_frame = 1'b0;
  reg [7:0] cur_frame[0:MAX_BYTES-1];
  integer cur_len = 0;
  reg [7:0] last_frame[0:MAX_BYTES-1];
  integer last_len = 0;
  integer tx_count = 0;
  integer start_count = 0;
  integer aborted_count = 0;

  // Responses and events seen
  integer rsp_count = 0;
  reg [1:0] rsp_op[0:15];
  reg rsp_accepted[0:15];
  reg [3:0] rsp_reason[0:15];
  integer established_events = 0;
  integer other_events = 0;
  integer disarms = 0;
  integer rx_beats = 0;

  reg [7:0] rx_frame[0:MAX_BYTES-1];
  integer rx_len;
  reg [31:0] read_value;
  reg [1:0] read_resp;
  reg [31:0] syn_seq;
  reg [31:0] data_seq;
  reg [31:0] spec_seq;
  integer lane;
  integer index;

`ifdef YL_RTL_SESSIONS
  yl_toe #(
    .NumSessions(`YL_RTL_SESSIONS)
  ) dut (
`else
  yl_toe dut (
`endif
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .tick_i              (1'b0),
    .xgmii_rxd_i         (rxd),
    .xgmii_rxc_i         (rxc),
    .xgmii_txd_o         (txd),
    .xgmii_txc_o         (txc),
    .strat_valid_i       (strat_valid),
    .strat_ready_o       (strat_ready),
    .strat_op_i          (strat_op),
    .strat_session_i     (5'd0),
    .strat_template_i    (strat_template),
    .strat_field_i       (strat_field),
    .strat_value_i       (strat_value),
    .strat_rsp_valid_o   (strat_rsp_valid),
    .strat_rsp_op_o      (strat_rsp_op),
    .strat_rsp_accepted_o(strat_rsp_accepted),
    .strat_rsp_reason_o  (strat_rsp_reason),
    .strat_disarm_o      (strat_disarm),
    .s_order_tvalid_i    (order_tvalid),
    .s_order_tready_o    (order_tready),
    .s_order_tdata_i     (order_tdata),
    .s_order_tkeep_i     (order_tkeep),
    .s_order_tlast_i     (order_tlast),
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

  task fail(input [8*96-1:0] text);
    begin
      $display("ERROR: cycle %0d: %0s", cycle, text);
      errors = errors + 1;
    end
  endtask

  // Check every control output known once out of reset
  wire [12:0] control = {strat_ready, strat_rsp_valid, strat_disarm, order_tready, rx_tvalid,
                         evt_valid, awready, wready, bvalid, arready, rvalid, txc[1:0]};
  wire [7:0] beat_fields = {strat_rsp_valid ? {strat_rsp_op, strat_rsp_accepted} : 3'd0,
                            bvalid ? bresp : 2'd0, rvalid ? rresp : 2'd0, evt_valid ? evt_code[0] : 1'b0};

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (released && (^{control, txc, txd, beat_fields} === 1'bx)) begin
      unknown_cycles = unknown_cycles + 1;
      if (unknown_cycles == 1) begin
        $display("ERROR: cycle %0d: unknown output, control %b txc %h txd %h", cycle, control, txc,
                 txd);
        errors = errors + 1;
      end
    end
    if (rvalid === 1'b1 && (^rdata === 1'bx)) fail("unknown read data");
    if (cycle > CYCLE_LIMIT) begin
      $display("ERROR: cycle limit of %0d reached", CYCLE_LIMIT);
      $display("gate session: %0d errors", errors + 1);
      $finish;
    end
  end

  // Write one finished transmit frame
  task finish_frame(input aborted);
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < cur_len; byte_index = byte_index + 1)
        last_frame[byte_index] = cur_frame[byte_index];
      last_len = cur_len;
      $fwrite(tx_fd, "%0d %0d ", cycle, aborted);
      for (byte_index = 0; byte_index < cur_len; byte_index = byte_index + 1)
        $fwrite(tx_fd, "%h", cur_frame[byte_index]);
      $fwrite(tx_fd, "\n");
      $fflush(tx_fd);
      $display("gate session: cycle %0d frame %0d out, %0d bytes%0s", cycle, tx_count, cur_len,
               aborted ? ", ended with /E/" : "");
      if (aborted) aborted_count = aborted_count + 1;
      tx_count = tx_count + 1;
      in_frame = 1'b0;
    end
  endtask

  // Collect the transmit lane from /S/ to /T/ or /E/
  always @(negedge clk) begin
    if (released) begin
      if (in_frame) begin
        for (lane = 0; lane < 8; lane = lane + 1) begin
          if (in_frame) begin
            if (txc[lane]) begin
              if (txd[8*lane+:8] == 8'hFD) finish_frame(1'b0);
              else if (txd[8*lane+:8] == 8'hFE) finish_frame(1'b1);
              else begin
                fail("control character inside a frame");
                finish_frame(1'b1);
              end
            end else if (cur_len < MAX_BYTES) begin
              cur_frame[cur_len] = txd[8*lane+:8];
              cur_len = cur_len + 1;
            end
          end
        end
      end else if (txc[0] === 1'b1 && txd[7:0] === 8'hFB) begin
        if (txc[7:1] !== 7'd0 || txd[63:8] !== 56'hD5555555555555) fail("bad preamble");
        in_frame = 1'b1;
        cur_len = 0;
        start_count = start_count + 1;
      end
    end
  end

  // Record responses, events and received payload
  always @(posedge clk) begin
    if (released) begin
      if (strat_rsp_valid === 1'b1) begin
        if (rsp_count < 16) begin
          rsp_op[rsp_count] = strat_rsp_op;
          rsp_accepted[rsp_count] = strat_rsp_accepted;
          rsp_reason[rsp_count] = strat_rsp_reason;
        end
        $display("gate session: cycle %0d response op %0d accepted %b reason %0d", cycle,
                 strat_rsp_op, strat_rsp_accepted, strat_rsp_reason);
        rsp_count = rsp_count + 1;
      end
      if (evt_valid === 1'b1) begin
        $display("gate session: cycle %0d event session %0d code %0d reason %h count %0d", cycle,
                 evt_session, evt_code, evt_reason, evt_count);
        if (evt_session == 5'd0 && evt_code == 3'd0) established_events = established_events + 1;
        else other_events = other_events + 1;
      end
      if (strat_disarm === 1'b1) disarms = disarms + 1;
      if (rx_tvalid === 1'b1) rx_beats = rx_beats + 1;
    end
  end

  // Register access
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
        $display("ERROR: cycle %0d: write of %h to %h ended with response %b", cycle, value, address,
                 bresp);
        errors = errors + 1;
      end
      @(posedge clk);
      #0.2 bready = 1'b0;
    end
  endtask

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

  task expect_read(input [15:0] address, input [31:0] expected, input [31:0] mask);
    begin
      axil_read(address, read_value);
      $display("gate session: read %h from %h, expected %h under mask %h", read_value, address,
               expected, mask);
      if (((read_value ^ expected) & mask) !== 32'd0 || read_resp !== 2'b00) begin
        $display("ERROR: cycle %0d: read of %h gave %h with response %b", cycle, address,
                 read_value, read_resp);
        errors = errors + 1;
      end
    end
  endtask

  // Strategy request, one cycle
  task strat_request(input [1:0] op, input [3:0] template, input [1:0] field, input [63:0] value);
    begin
      @(posedge clk);
      #0.2;
      strat_valid = 1'b1;
      strat_op = op;
      strat_template = template;
      strat_field = field;
      strat_value = value;
      @(posedge clk);
      #0.2 strat_valid = 1'b0;
    end
  endtask

  task wait_frames(input integer count);
    integer waited;
    begin
      waited = 0;
      while (tx_count < count && waited < FRAME_WAIT) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (tx_count < count) begin
        $display("ERROR: cycle %0d: frame %0d not sent within %0d cycles", cycle, count - 1,
                 FRAME_WAIT);
        errors = errors + 1;
      end
    end
  endtask

  task wait_cycles(input integer count);
    begin
      repeat (count) @(posedge clk);
    end
  endtask

  function [31:0] frame_word(input integer at);
    frame_word = {last_frame[at], last_frame[at+1], last_frame[at+2], last_frame[at+3]};
  endfunction

  // Ones' complement sum of the peer frame bytes
  function [31:0] add_words(input [31:0] sum, input integer from, input integer count);
    integer at;
    reg [31:0] total;
    begin
      total = sum;
      for (at = from; at < from + count; at = at + 2) begin
        if (at + 1 < from + count) total = total + {rx_frame[at], rx_frame[at+1]};
        else total = total + {rx_frame[at], 8'd0};
      end
      add_words = total;
    end
  endfunction

  function [15:0] fold(input [31:0] sum);
    reg [31:0] total;
    begin
      total = sum;
      while (total[31:16] != 16'd0) total = total[15:0] + total[31:16];
      fold = ~total[15:0];
    end
  endfunction

  function [31:0] crc32(input integer count);
    integer at;
    integer bit_index;
    reg [31:0] crc;
    begin
      crc = 32'hFFFFFFFF;
      for (at = 0; at < count; at = at + 1) begin
        crc = crc ^ {24'd0, rx_frame[at]};
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1)
          crc = crc[0] ? (crc >> 1) ^ 32'hEDB88320 : crc >> 1;
      end
      crc32 = ~crc;
    end
  endfunction

  task put16(input integer at, input [15:0] value);
    begin
      rx_frame[at] = value[15:8];
      rx_frame[at+1] = value[7:0];
    end
  endtask

  task put32(input integer at, input [31:0] value);
    begin
      put16(at, value[31:16]);
      put16(at + 2, value[15:0]);
    end
  endtask

  // Build a peer segment with its checksums and FCS
  task build_segment(input [7:0] flags, input [31:0] seq, input [31:0] ack, input mss_option);
    integer tcp_len;
    integer ip_len;
    reg [31:0] crc;
    begin
      tcp_len = mss_option ? 24 : 20;
      ip_len = 20 + tcp_len;
      for (index = 0; index < 64; index = index + 1) rx_frame[index] = 8'd0;
      put16(0, local_mac[47:32]);
      put32(2, local_mac[31:0]);
      put16(6, remote_mac[47:32]);
      put32(8, remote_mac[31:0]);
      put16(12, 16'h0800);
      put16(14, 16'h4500);
      put16(16, ip_len[15:0]);
      put16(18, 16'h2C51);
      put16(20, 16'h4000);
      put16(22, 16'h4006);
      put32(26, remote_ip);
      put32(30, local_ip);
      put16(24, fold(add_words(32'd0, 14, 20)));
      put16(34, remote_port);
      put16(36, local_port);
      put32(38, seq);
      put32(42, ack);
      rx_frame[46] = mss_option ? 8'h60 : 8'h50;
      rx_frame[47] = flags;
      put16(48, 16'hFFFF);
      if (mss_option) put32(54, 32'h020405B4);
      put16(50, fold(add_words(32'd6 + tcp_len, 26, 8) + add_words(32'd0, 34, tcp_len)));
      rx_len = 14 + ip_len;
      if (rx_len < 60) rx_len = 60;
      crc = crc32(rx_len);
      put32(rx_len, {crc[7:0], crc[15:8], crc[23:16], crc[31:24]});
      rx_len = rx_len + 4;
    end
  endtask

  // Send the peer segment on the receive lane
  task send_segment;
    integer word_at;
    reg [63:0] word_data;
    reg [7:0] word_control;
    reg ended;
    begin
      $fwrite(rx_fd, "%0d 0 ", cycle);
      for (index = 0; index < rx_len; index = index + 1) $fwrite(rx_fd, "%h", rx_frame[index]);
      $fwrite(rx_fd, "\n");
      $fflush(rx_fd);
      @(posedge clk);
      #0.2;
      rxd = 64'hD5555555555555FB;
      rxc = 8'h01;
      word_at = 0;
      ended = 1'b0;
      while (!ended) begin
        for (lane = 0; lane < 8; lane = lane + 1) begin
          if (word_at + lane < rx_len) begin
            word_data[8*lane+:8] = rx_frame[word_at+lane];
            word_control[lane] = 1'b0;
          end else if (word_at + lane == rx_len) begin
            word_data[8*lane+:8] = 8'hFD;
            word_control[lane] = 1'b1;
            ended = 1'b1;
          end else begin
            word_data[8*lane+:8] = 8'h07;
            word_control[lane] = 1'b1;
          end
        end
        @(posedge clk);
        #0.2;
        rxd = word_data;
        rxc = word_control;
        word_at = word_at + 8;
      end
      @(posedge clk);
      #0.2;
      rxd = {8{8'h07}};
      rxc = 8'hFF;
      wait_cycles(2);
    end
  endtask

  // Check a captured frame's TCP sequence, ACK and flags
  task expect_segment(input [31:0] seq, input [31:0] ack, input [7:0] flags, input integer payload);
    integer tcp_at;
    integer header_len;
    integer ip_len;
    begin
      tcp_at = 34;
      header_len = 4 * last_frame[tcp_at+12][7:4];
      ip_len = {last_frame[16], last_frame[17]};
      $display("gate session: segment seq %h ack %h flags %h payload %0d bytes", frame_word(tcp_at + 4),
               frame_word(tcp_at + 8), last_frame[tcp_at+13], ip_len - 20 - header_len);
      if (frame_word(tcp_at + 4) !== seq) fail("sequence number");
      if (frame_word(tcp_at + 8) !== ack) fail("ACK number");
      if (last_frame[tcp_at+13] !== flags) fail("TCP flags");
      if (ip_len - 20 - header_len != payload) fail("payload length");
    end
  endtask

  // Send one order packet
  task send_order;
    integer beat;
    integer beat_lane;
    begin
      @(posedge clk);
      #0.2;
      for (beat = 0; beat < order_len; beat = beat + 8) begin
        order_tvalid = 1'b1;
        order_tdata = 64'd0;
        order_tkeep = 8'd0;
        for (beat_lane = 0; beat_lane < 8; beat_lane = beat_lane + 1) begin
          if (beat + beat_lane < order_len) begin
            order_tdata[8*beat_lane+:8] = order_bytes[beat+beat_lane];
            order_tkeep[beat_lane] = 1'b1;
          end
        end
        order_tlast = beat + 8 >= order_len;
        @(posedge clk);
        while (order_tready !== 1'b1) @(posedge clk);
        #0.2;
      end
      order_tvalid = 1'b0;
      order_tlast = 1'b0;
    end
  endtask

  task write_template;
    reg [31:0] word;
    begin
      axil_write(TPL_DESC + 16'h00, tpl_len);
      axil_write(TPL_DESC + 16'h04, 32'h8000 | (field_width << 8) | field_offset);
      for (index = 0; index < tpl_len; index = index + 4) begin
        word = {tpl_bytes[index+3], tpl_bytes[index+2], tpl_bytes[index+1], tpl_bytes[index]};
        axil_write(TPL_DATA + index, word);
      end
      axil_write(TPL_DESC + 16'h14, 32'd1);
    end
  endtask

  task expect_response(input integer number, input [1:0] op);
    begin
      if (number >= rsp_count) fail("strategy response missing");
      else if (rsp_op[number] !== op || rsp_accepted[number] !== 1'b1) begin
        $display("ERROR: response %0d is op %0d accepted %b reason %0d, expected op %0d accepted",
                 number, rsp_op[number], rsp_accepted[number], rsp_reason[number], op);
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("local_mac=%h", local_mac) || !$value$plusargs("remote_mac=%h", remote_mac)
        || !$value$plusargs("local_ip=%h", local_ip) || !$value$plusargs("remote_ip=%h", remote_ip)
        || !$value$plusargs("local_port=%h", local_port)
        || !$value$plusargs("remote_port=%h", remote_port) || !$value$plusargs("iss=%h", iss)
        || !$value$plusargs("peer_iss=%h", peer_iss) || !$value$plusargs("bind_first=%h", bind_first)
        || !$value$plusargs("bind_second=%h", bind_second)
        || !$value$plusargs("order_len=%d", order_len) || !$value$plusargs("tpl_len=%d", tpl_len)
        || !$value$plusargs("field_offset=%d", field_offset)
        || !$value$plusargs("field_width=%d", field_width))
    begin
      $display("ERROR: missing plusargs");
      $display("gate session: 1 errors");
      $finish;
    end
    $readmemh("order.hex", order_bytes);
    $readmemh("template.hex", tpl_bytes);
    tx_fd = $fopen("tx_frames.txt", "w");
    rx_fd = $fopen("rx_frames.txt", "w");

    // Start from unknown state, then reset
    // The RTL's assertions are held off until reset ends, because the random state before the
    // first reset breaks them.
    $display("gate session: clocking from unknown state, then reset for 8 cycles");
`ifdef YL_RTL_SESSIONS
    $assertoff;
`endif
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b0;
    repeat (8) @(posedge clk);
    #0.2 rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #0.2 released = 1'b1;
`ifdef YL_RTL_SESSIONS
    $asserton;
`endif
    repeat (4) @(posedge clk);

    // Set up the block and session 0
    $display("gate session: register setup");
    expect_read(REG_ID, 32'h594C0100, 32'hFFFFFFFF);
    axil_write(REG_LOCAL_MAC_LO, local_mac[31:0]);
    axil_write(REG_LOCAL_MAC_HI, {16'd0, local_mac[47:32]});
    axil_write(SESS + 16'h00, remote_mac[31:0]);
    axil_write(SESS + 16'h04, {16'd0, remote_mac[47:32]});
    axil_write(SESS + 16'h08, local_ip);
    axil_write(SESS + 16'h0C, remote_ip);
    axil_write(SESS + 16'h10, {remote_port, local_port});
    axil_write(SESS + 16'h18, 32'd1460);
    axil_write(SESS + 16'h1C, iss);
    write_template;

    // Active open
    $display("gate session: active open");
    axil_write(SESS_CMD, 32'd1);
    wait_frames(1);
    expect_segment(iss, 32'd0, TCP_SYN, 0);
    build_segment(TCP_SYN | TCP_ACK, peer_iss, iss + 1, 1'b1);
    send_segment;
    wait_frames(2);
    expect_segment(iss + 1, peer_iss + 1, TCP_ACK, 0);
    expect_read(SESS_STATE, 32'd2, 32'h0000000F);

    // Ordinary order out and acknowledged
    $display("gate session: ordinary order");
    send_order;
    wait_frames(3);
    data_seq = iss + 1;
    expect_segment(data_seq, peer_iss + 1, 8'h18, order_len);
    build_segment(TCP_ACK, peer_iss + 1, data_seq + order_len, 1'b0);
    send_segment;
    wait_cycles(12);
    expect_read(SESS_SND_UNA, data_seq + order_len, 32'hFFFFFFFF);

    // Armed frame with a bind, committed and acknowledged
    $display("gate session: armed frame, bind and commit");
    spec_seq = data_seq + order_len;
    strat_request(STRAT_ARM, 4'd0, 2'd0, 64'd0);
    strat_request(STRAT_BIND, 4'd0, 2'd0, bind_first);
    strat_request(STRAT_COMMIT, 4'd0, 2'd0, 64'd0);
    wait_frames(4);
    expect_segment(spec_seq, peer_iss + 1, 8'h18, tpl_len);
    build_segment(TCP_ACK, peer_iss + 1, spec_seq + tpl_len, 1'b0);
    send_segment;
    wait_cycles(12);
    expect_read(SESS_SND_UNA, spec_seq + tpl_len, 32'hFFFFFFFF);
    expect_response(0, STRAT_ARM);
    expect_response(1, STRAT_BIND);
    expect_response(2, STRAT_COMMIT);

    // Armed frame cancelled on the wire
    // The CANCEL is taken in the eighth cycle after /S/, so the abort word follows the
    // bound field and comes ahead of the last payload word.
    $display("gate session: armed frame cancelled on the wire");
    strat_request(STRAT_ARM, 4'd0, 2'd0, 64'd0);
    strat_request(STRAT_BIND, 4'd0, 2'd0, bind_second);
    strat_request(STRAT_COMMIT, 4'd0, 2'd0, 64'd0);
    while (start_count < 5) @(posedge clk);
    wait_cycles(6);
    strat_request(STRAT_CANCEL, 4'd0, 2'd0, 64'd0);
    wait_frames(5);
    if (aborted_count != 1) fail("the cancelled frame did not end with /E/");
    wait_cycles(8);
    expect_response(3, STRAT_ARM);
    expect_response(4, STRAT_BIND);
    expect_response(5, STRAT_COMMIT);
    expect_response(6, STRAT_CANCEL);
    expect_read(SESS_SND_NXT, spec_seq + tpl_len, 32'hFFFFFFFF);
    expect_read(SESS_STATE, 32'd2, 32'h0000030F);

    // Totals
    wait_cycles(20);
    if (rsp_count != 7) fail("strategy response count");
    if (established_events != 1) fail("ESTABLISHED event count");
    if (other_events != 0) fail("unexpected event");
    if (disarms != 0) fail("disarm pulse");
    if (rx_beats != 0) fail("received payload");
    if (tx_count != 5) fail("transmit frame count");
    $display("gate session: %0d frames out, %0d cycles with unknown outputs", tx_count,
             unknown_cycles);
    $fclose(tx_fd);
    $fclose(rx_fd);
    $display("gate session: %0d errors", errors);
    $finish;
  end

endmodule
