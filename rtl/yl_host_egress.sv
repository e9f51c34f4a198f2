// Received-payload egress FIFO

`include "yl_assert.svh"

module yl_host_egress
  import yl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Payload, reservations and verdicts from the receive path
    input  logic        pay_valid_i,
    input  rx_pay_t     pay_i,
    output len_t        egr_room_o,
    input  logic        egr_resv_valid_i,
    input  len_t        egr_resv_len_i,
    input  rx_verdict_t verdict_i,

    // Received payload
    output logic            m_rx_tvalid_o,
    input  logic            m_rx_tready_i,
    output logic     [63:0] m_rx_tdata_o,
    output logic     [ 7:0] m_rx_tkeep_o,
    output logic            m_rx_tlast_o,
    output session_t        m_rx_tdest_o,
    output logic            m_rx_tuser_o,

    output logic busy_o
);

  localparam int unsigned Depth = 256;
  localparam int unsigned PtrW = 8;
  localparam int unsigned HalfDepth = Depth / 2;
  localparam int unsigned RecDepth = 32;
  localparam int unsigned RecW = 5;
  localparam int unsigned PrefetchDepth = 2;

  function automatic logic [2:0] last_bytes(logic [7:0] keep);
    logic [2:0] code;
    code = '0;
    for (int i = 1; i < 8; i++) begin
      if (keep[i]) begin
        code = 3'(i);
      end
    end
    return code;
  endfunction

  function automatic logic [7:0] code_keep(logic [2:0] code);
    return 8'((9'd2 << code) - 9'd1);
  endfunction

  // Beat store pointers, one extra bit for full
  logic     [      PtrW:0] wr_ptr_q;
  logic     [      PtrW:0] rd_ptr_q;
  logic     [      PtrW:0] ram_count;
  logic     [   Depth-1:0] last_q;

  // Room held for the segment being written
  logic     [      PtrW:0] resv_q;
  logic     [      PtrW:0] resv_beats;
  logic     [      PtrW:0] free_beats;
  logic                    rec_full;
  len_t                    room_q;

  // Segment records, one per reservation
  logic     [      RecW:0] rec_wr_q;
  logic     [      RecW:0] rec_rd_q;
  logic     [      RecW:0] rec_vptr_q;
  logic     [    RecW-1:0] cur_rec;
  session_t                rec_session_q[RecDepth];
  logic     [         2:0] rec_bytes_q  [RecDepth];
  logic     [RecDepth-1:0] rec_known_q;
  logic     [RecDepth-1:0] rec_good_q;

  logic                    in_frame_q;
  logic                    store;

  assign ram_count = wr_ptr_q - rd_ptr_q;
  assign rec_full = (rec_wr_q - rec_rd_q) == (RecW + 1)'(RecDepth);
  assign resv_beats = (PtrW + 1)'(egr_resv_len_i[LEN_W-1:3])
                    + (PtrW + 1)'(egr_resv_len_i[2:0] != '0);
  assign free_beats = (PtrW + 1)'(Depth) - ram_count - resv_q;
  assign store = pay_valid_i;

  // A beat of a segment reserved in this same cycle goes to the new record
  assign cur_rec = egr_resv_valid_i ? rec_wr_q[RecW-1:0] : rec_wr_q[RecW-1:0] - 1'b1;

  // Count the room
  // The room is taken from the registers of the cycle before, so it lags a reservation by two
  // cycles. Stores only move beats from the reservation into the store and reads only add room.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
      room_q <= '0;
    end else begin
      if (store && pay_i.last) begin
        resv_q <= '0;
      end else if (egr_resv_valid_i) begin
        resv_q <= resv_beats - (PtrW + 1)'(store);
      end else if (store) begin
        resv_q <= resv_q - 1'b1;
      end
      room_q <= rec_full ? '0 : len_t'({free_beats, 3'b000});
    end
  end

  assign egr_room_o = room_q;

  // Write the beats of a reserved segment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rec_wr_q   <= '0;
      in_frame_q <= 1'b0;
      last_q     <= '0;
    end else begin
      if (store) begin
        wr_ptr_q                   <= wr_ptr_q + 1'b1;
        last_q[wr_ptr_q[PtrW-1:0]] <= pay_i.last;
        in_frame_q                 <= !pay_i.last;
      end
      if (egr_resv_valid_i) begin
        rec_wr_q <= rec_wr_q + 1'b1;
      end
    end
  end

  // Record contents, the verdicts pair with the records in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_known_q <= '0;
      rec_good_q  <= '0;
      rec_vptr_q  <= '0;
    end else begin
      if (egr_resv_valid_i) begin
        rec_known_q[rec_wr_q[RecW-1:0]] <= 1'b0;
      end
      if (verdict_i.valid) begin
        rec_known_q[rec_vptr_q[RecW-1:0]] <= 1'b1;
        rec_good_q[rec_vptr_q[RecW-1:0]]  <= verdict_i.good;
        rec_vptr_q                        <= rec_vptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store && pay_i.first) begin
      rec_session_q[cur_rec] <= pay_i.session;
    end
    if (store && pay_i.last) begin
      rec_bytes_q[cur_rec] <= last_bytes(pay_i.keep);
    end
  end

  // Beat store, two register files split by the top pointer bit
  logic            ram_re;
  logic [PtrW-1:0] ram_raddr;
  logic [    63:0] rdata_lo;
  logic [    63:0] rdata_hi;
  logic            inflight_q;
  logic            inflight_hi_q;
  logic            inflight_last_q;

  yl_ram_1r1w #(
      .Depth(HalfDepth),
      .Width(64)
  ) u_ram_lo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re && !ram_raddr[PtrW-1]),
      .raddr_i(ram_raddr[PtrW-2:0]),
      .rdata_o(rdata_lo),
      .we_i   (store && !wr_ptr_q[PtrW-1]),
      .waddr_i(wr_ptr_q[PtrW-2:0]),
      .wdata_i(pay_i.data)
  );

  yl_ram_1r1w #(
      .Depth(HalfDepth),
      .Width(64)
  ) u_ram_hi (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re && ram_raddr[PtrW-1]),
      .raddr_i(ram_raddr[PtrW-2:0]),
      .rdata_o(rdata_hi),
      .we_i   (store && wr_ptr_q[PtrW-1]),
      .waddr_i(wr_ptr_q[PtrW-2:0]),
      .wdata_i(pay_i.data)
  );

  // Prefetch buffer behind the register files
  logic                               pf_pop;
  logic [                       64:0] pf_head;
  logic                               pf_empty;
  logic                               pf_full;
  logic [$clog2(PrefetchDepth+1)-1:0] pf_count;
  logic [                        2:0] pf_after;

  assign ram_raddr = rd_ptr_q[PtrW-1:0];
  assign pf_after  = {1'b0, pf_count} + {2'b00, inflight_q} - {2'b00, pf_pop};
  assign ram_re    = ram_count != '0 && pf_after < 3'(PrefetchDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q        <= '0;
      inflight_q      <= 1'b0;
      inflight_hi_q   <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      inflight_q <= ram_re;
      if (ram_re) begin
        rd_ptr_q        <= rd_ptr_q + 1'b1;
        inflight_hi_q   <= ram_raddr[PtrW-1];
        inflight_last_q <= last_q[ram_raddr];
      end
    end
  end

  yl_fifo #(
      .Width(65),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (inflight_q),
      .data_i ({inflight_last_q, inflight_hi_q ? rdata_hi : rdata_lo}),
      .pop_i  (pf_pop),
      .data_o (pf_head),
      .empty_o(pf_empty),
      .full_o (pf_full),
      .count_o(pf_count)
  );

  // Output register, a last beat waits for its verdict
  logic                m_valid_q;
  logic     [    63:0] m_data_q;
  logic     [     7:0] m_keep_q;
  logic                m_last_q;
  session_t            m_dest_q;
  logic                m_user_q;
  logic                head_last;
  logic     [RecW-1:0] head_rec;

  assign head_last = pf_head[64];
  assign head_rec = rec_rd_q[RecW-1:0];
  assign pf_pop    = !pf_empty && (!head_last || rec_known_q[head_rec]) &&
      (!m_valid_q || m_rx_tready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      m_data_q  <= '0;
      m_keep_q  <= '0;
      m_last_q  <= 1'b0;
      m_dest_q  <= '0;
      m_user_q  <= 1'b0;
      rec_rd_q  <= '0;
    end else if (pf_pop) begin
      m_valid_q <= 1'b1;
      m_data_q  <= pf_head[63:0];
      m_keep_q  <= head_last ? code_keep(rec_bytes_q[head_rec]) : 8'hFF;
      m_last_q  <= head_last;
      m_dest_q  <= rec_session_q[head_rec];
      m_user_q  <= head_last && rec_good_q[head_rec];
      if (head_last) begin
        rec_rd_q <= rec_rd_q + 1'b1;
      end
    end else if (m_rx_tready_i) begin
      m_valid_q <= 1'b0;
    end
  end

  assign m_rx_tvalid_o = m_valid_q;
  assign m_rx_tdata_o = m_data_q;
  assign m_rx_tkeep_o = m_keep_q;
  assign m_rx_tlast_o = m_last_q;
  assign m_rx_tdest_o = m_dest_q;
  assign m_rx_tuser_o = m_user_q;

  assign busy_o = ram_count != '0 || inflight_q || !pf_empty || m_valid_q || rec_wr_q != rec_rd_q;

  logic unused_full;
  assign unused_full = pf_full;

  // Input contract and output handshake
  `YL_ASSERT(a_first_outside, pay_valid_i |-> pay_i.first == !in_frame_q, clk_i, rst_ni)
  `YL_ASSERT(a_store_reserved, store |-> (resv_q != '0) || egr_resv_valid_i, clk_i, rst_ni)
  `YL_ASSERT(a_resv_after_last, egr_resv_valid_i |-> !in_frame_q && (resv_q == '0), clk_i, rst_ni)
  `YL_ASSERT(a_resv_fits,
             egr_resv_valid_i |-> !rec_full && ((PtrW + 1)'(Depth) - ram_count >= resv_beats),
             clk_i, rst_ni)
  `YL_ASSERT(a_first_has_record,
             store && pay_i.first |-> (rec_wr_q != rec_rd_q) || egr_resv_valid_i, clk_i, rst_ni)
  `YL_ASSERT(a_verdict_has_record, verdict_i.valid |-> rec_vptr_q != rec_wr_q, clk_i, rst_ni)
  `YL_ASSERT(a_full_beats, pay_valid_i && !pay_i.last |-> pay_i.keep == 8'hFF, clk_i, rst_ni)
  `YL_ASSERT(
      a_last_keep,
      pay_valid_i && pay_i.last |-> pay_i.keep[0] && (pay_i.keep & (pay_i.keep + 8'd1)) == 8'd0,
      clk_i, rst_ni)
  `YL_ASSERT(a_rx_stable, m_rx_tvalid_o && !m_rx_tready_i |=> m_rx_tvalid_o && $stable
                          ({m_rx_tdata_o, m_rx_tkeep_o, m_rx_tlast_o, m_rx_tdest_o, m_rx_tuser_o}),
             clk_i, rst_ni)
  `YL_ASSERT(a_count_range, ram_count <= (PtrW + 1)'(Depth), clk_i, rst_ni)
  `YL_ASSERT(a_vptr_behind, (rec_vptr_q - rec_rd_q) <= (rec_wr_q - rec_rd_q), clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_out_known, {m_rx_tvalid_o, egr_resv_valid_i}, clk_i, rst_ni)

endmodule
