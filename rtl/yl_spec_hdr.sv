// Session header templates

`include "yl_assert.svh"

module yl_spec_hdr
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS,
    localparam int unsigned RowW = 256,
    localparam int unsigned RowAddrW = SESSION_W + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic     [           47:0] local_mac_i,
    input  logic     [            7:0] ip_ttl_i,
    input  hdr_cfg_t                   sess_cfg_i     [NumSessions],
    input  cmd_t                       cmd_i,
    input  logic                       rd_req_i,
    input  logic     [   RowAddrW-1:0] rd_addr_i,
    output logic     [       RowW-1:0] rd_data_o,
    input  logic                       stage_rd_req_i,
    input  logic     [   RowAddrW-1:0] stage_rd_addr_i,
    output logic     [       RowW-1:0] stage_rd_data_o,
    output logic     [NumSessions-1:0] hdr_valid_o,
    output logic     [NumSessions-1:0] vlan_o
);

  localparam int unsigned NumSteps = 7;
  localparam int unsigned StepW = $clog2(NumSteps);

  typedef enum logic [2:0] {
    BuildIdle,
    BuildLoad,
    BuildSum,
    BuildWriteHigh,
    BuildWriteLow
  } build_state_e;

  // Write a big-endian field at a byte position of the frame image
  function automatic logic [2*RowW-1:0] put_bytes(logic [2*RowW-1:0] image, int unsigned pos,
                                                  int unsigned len, logic [47:0] value);
    for (int i = 0; i < len; i++) begin
      image[8*(pos+i)+:8] = value[8*(len-1-i)+:8];
    end
    return image;
  endfunction

  // Lay out the static header bytes
  function automatic logic [2*RowW-1:0] frame_image(hdr_cfg_t hdr, logic [47:0] local_mac,
                                                    logic [7:0] ttl);
    logic        [2*RowW-1:0] image;
    int unsigned              ip_base;
    tuple_cfg_t               sess;
    sess    = hdr.tuple;
    image   = '0;
    image   = put_bytes(image, 0, 6, hdr.remote_mac);
    image   = put_bytes(image, 6, 6, local_mac);
    ip_base = 14;
    if (hdr.vlan_en) begin
      image   = put_bytes(image, 12, 2, 48'(ETHERTYPE_VLAN));
      image   = put_bytes(image, 14, 2, 48'(hdr.vlan_tci));
      ip_base = 18;
    end
    image = put_bytes(image, ip_base - 2, 2, 48'(ETHERTYPE_IPV4));
    image = put_bytes(image, ip_base, 2, 48'h4500);
    image = put_bytes(image, ip_base + 6, 2, 48'h4000);
    image = put_bytes(image, ip_base + 8, 1, 48'(ttl));
    image = put_bytes(image, ip_base + 9, 1, 48'(IP_PROTO_TCP));
    image = put_bytes(image, ip_base + 12, 4, 48'(sess.local_ip));
    image = put_bytes(image, ip_base + 16, 4, 48'(sess.remote_ip));
    image = put_bytes(image, ip_base + 20, 2, 48'(sess.local_port));
    image = put_bytes(image, ip_base + 22, 2, 48'(sess.remote_port));
    return image;
  endfunction

  // Queue OPENs
  logic     [NumSessions-1:0] pending_q;
  logic     [NumSessions-1:0] hdr_valid_q;
  logic     [NumSessions-1:0] vlan_q;
  logic                       open;
  logic                       pick_found;
  session_t                   pick_session;

  assign open = cmd_i.valid && (cmd_i.op == CMD_OPEN);

  always_comb begin
    pick_found   = 1'b0;
    pick_session = '0;
    for (int s = NumSessions - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        pick_found   = 1'b1;
        pick_session = session_t'(s);
      end
    end
  end

  // Build sequencer
  build_state_e              state_q;
  session_t                  session_q;
  hdr_cfg_t                  sess_q;
  logic         [      47:0] local_mac_q;
  logic         [       7:0] ttl_q;
  logic         [ StepW-1:0] step_q;
  csum_t                     ip_sum_q;
  csum_t                     tcp_sum_q;
  csum_t                     ip_term;
  csum_t                     tcp_term;
  logic         [2*RowW-1:0] image;
  logic                      write_go;

  always_comb begin
    ip_term  = '0;
    tcp_term = '0;
    unique case (step_q)
      3'd0: begin
        ip_term  = 16'h4500;
        tcp_term = sess_q.tuple.local_ip[31:16];
      end
      3'd1: begin
        ip_term  = 16'h4000;
        tcp_term = sess_q.tuple.local_ip[15:0];
      end
      3'd2: begin
        ip_term  = {ttl_q, IP_PROTO_TCP};
        tcp_term = sess_q.tuple.remote_ip[31:16];
      end
      3'd3: begin
        ip_term  = sess_q.tuple.local_ip[31:16];
        tcp_term = sess_q.tuple.remote_ip[15:0];
      end
      3'd4: begin
        ip_term  = sess_q.tuple.local_ip[15:0];
        tcp_term = {8'd0, IP_PROTO_TCP};
      end
      3'd5: begin
        ip_term  = sess_q.tuple.remote_ip[31:16];
        tcp_term = sess_q.tuple.local_port;
      end
      3'd6: begin
        ip_term  = sess_q.tuple.remote_ip[15:0];
        tcp_term = sess_q.tuple.remote_port;
      end
      default: begin
        ip_term  = '0;
        tcp_term = '0;
      end
    endcase
  end

  // Partial sums ride in the last four bytes of the high row, past every header
  always_comb begin
    image = frame_image(sess_q, local_mac_q, ttl_q);
    image[2*RowW-1-:32] = {tcp_sum_q, ip_sum_q};
  end

  // Reads of either copy own the ports, template writes take cycles free on both
  assign write_go = !rd_req_i && !stage_rd_req_i &&
      ((state_q == BuildWriteHigh) || (state_q == BuildWriteLow));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= BuildIdle;
      session_q   <= '0;
      step_q      <= '0;
      ip_sum_q    <= '0;
      tcp_sum_q   <= '0;
      pending_q   <= '0;
      hdr_valid_q <= '0;
      vlan_q      <= '0;
    end else begin
      unique case (state_q)
        BuildIdle: begin
          if (pick_found) begin
            session_q               <= pick_session;
            pending_q[pick_session] <= 1'b0;
            state_q                 <= BuildLoad;
          end
        end
        BuildLoad: begin
          step_q    <= '0;
          ip_sum_q  <= '0;
          tcp_sum_q <= '0;
          state_q   <= BuildSum;
        end
        BuildSum: begin
          ip_sum_q  <= csum_add(ip_sum_q, ip_term);
          tcp_sum_q <= csum_add(tcp_sum_q, tcp_term);
          step_q    <= step_q + StepW'(1);
          if (step_q == StepW'(NumSteps - 1)) begin
            state_q <= BuildWriteHigh;
          end
        end
        BuildWriteHigh: begin
          if (write_go) begin
            state_q <= BuildWriteLow;
          end
        end
        BuildWriteLow: begin
          if (write_go) begin
            state_q <= BuildIdle;
            if (!pending_q[session_q]) begin
              hdr_valid_q[session_q] <= 1'b1;
              vlan_q[session_q]      <= sess_q.vlan_en;
            end
          end
        end
        default: state_q <= BuildIdle;
      endcase
      if (open) begin
        pending_q[cmd_i.session]   <= 1'b1;
        hdr_valid_q[cmd_i.session] <= 1'b0;
      end
    end
  end

  // Configuration captured at the build start
  always_ff @(posedge clk_i) begin
    if (state_q == BuildIdle && pick_found) begin
      sess_q <= sess_cfg_i[pick_session];
      local_mac_q <= local_mac_i;
      ttl_q <= ip_ttl_i;
    end
  end

  // Template RAM, two rows a session
  logic                ram_req;
  logic                ram_we;
  logic [RowAddrW-1:0] ram_addr;
  logic [    RowW-1:0] ram_wdata;

  assign ram_req   = rd_req_i || write_go;
  assign ram_we    = write_go;
  assign ram_addr  = rd_req_i ? rd_addr_i : {session_q, state_q == BuildWriteHigh};
  assign ram_wdata = (state_q == BuildWriteHigh) ? image[RowW+:RowW] : image[0+:RowW];

  yl_ram_sp #(
      .Depth(2 ** RowAddrW),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rd_data_o)
  );

  // Copy for the staging path, so an arm never waits behind the builder
  yl_ram_sp #(
      .Depth(2 ** RowAddrW),
      .Width(RowW)
  ) u_stage_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (stage_rd_req_i || write_go),
      .we_i   (write_go),
      .addr_i (stage_rd_req_i ? stage_rd_addr_i : {session_q, state_q == BuildWriteHigh}),
      .wdata_i(ram_wdata),
      .rdata_o(stage_rd_data_o)
  );

  assign hdr_valid_o = hdr_valid_q;
  assign vlan_o      = vlan_q;

  `YL_ASSERT(a_read_valid_template, rd_req_i |-> hdr_valid_q[rd_addr_i[RowAddrW-1:1]], clk_i,
             rst_ni)
  `YL_ASSERT(a_stage_read_valid, stage_rd_req_i |-> hdr_valid_q[stage_rd_addr_i[RowAddrW-1:1]],
             clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

endmodule
