// TCP event compare stage

`include "yl_assert.svh"

module yl_tcp_check
  import yl_pkg::*;
  import yl_tcp_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The verdict bits of the header copy are not final
    input  rx_fetch_t fetch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  seq_t      note_advance_i,
    output rx_check_t check_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the compared fields of the context are read here, and no verdict bit of the header
  evt_fields_t cur;
  rx_event_t   hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t        nxt;

  assign hdr = fetch_i.hdr;
  assign cur = fetch_i.ctx.fields;
  assign nxt = fetch_i.ctx.snd_nxt;

  // Scale the peer window
  logic [31:0] wnd_scaled;

  assign wnd_scaled = {16'd0, hdr.wnd} << cur.peer_wscale;

  // Sequence against rcv_nxt
  seq_t seq_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the top bits tell the side of the limit
  seq_t seq_beyond;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seq_offset = hdr.seq - cur.rcv_nxt;

  // The limit is below 2^30, so an offset below it has its top two bits clear
  // and the offset minus the limit wraps into the top quarter. This replaces
  // a subtract followed by a compare with two sums side by side.
  assign seq_beyond = hdr.seq - cur.rcv_nxt - fetch_i.rcv_limit;

  // ACK against snd_una and snd_nxt
  seq_t ack_offset;
  seq_t nxt_minus_ack;

  assign ack_offset    = hdr.ack - cur.snd_una;
  assign nxt_minus_ack = nxt - hdr.ack;

  // Window update rule
  seq_t wl1_minus_seq;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sign is needed
  seq_t ack_minus_wl2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wl1_minus_seq = cur.snd_wl1 - hdr.seq;
  assign ack_minus_wl2 = hdr.ack - cur.snd_wl2;

  always_comb begin
    check_o                = '0;
    check_o.session        = hdr.session;
    check_o.ctx            = fetch_i.ctx;
    check_o.flags          = hdr.flags;
    check_o.has_payload    = hdr.has_payload;
    check_o.seq            = hdr.seq;
    check_o.ack            = hdr.ack;
    check_o.wnd_scaled     = wnd_scaled;
    check_o.mss_valid      = hdr.mss_valid;
    check_o.mss            = hdr.mss;
    check_o.wscale_valid   = hdr.wscale_valid;
    check_o.wscale         = hdr.wscale;

    check_o.seq_exact      = seq_offset == '0;
    check_o.seq_in_window  = seq_offset[31:30] == 2'b00 && seq_beyond[31:30] == 2'b11;
    check_o.ack_syn_ok     = ack_offset == seq_t'(1);
    check_o.ack_above_una  = !ack_offset[31] && ack_offset != '0;
    check_o.ack_from_una   = !ack_offset[31];
    check_o.ack_beyond_nxt = nxt_minus_ack[31];
    check_o.ack_eq_nxt     = nxt_minus_ack == '0;
    check_o.una_eq_nxt     = cur.snd_una == nxt;
    check_o.wnd_newer      = wl1_minus_seq[31] || (wl1_minus_seq == '0 && !ack_minus_wl2[31]);
    check_o.wnd_same       = wnd_scaled == cur.snd_wnd;

    check_o.rcv_after      = hdr.seq + seq_t'(hdr.payload_len) + seq_t'(hdr.flags.fin);
    check_o.rcv_syn        = hdr.seq + seq_t'(1);

    // Usable window candidates, less the notes of the fetch and write cycles
    check_o.avail_both     = hdr.ack + wnd_scaled - fetch_i.nxt_after - note_advance_i;
    check_o.avail_ack      = hdr.ack + cur.snd_wnd - fetch_i.nxt_after - note_advance_i;
    check_o.avail_keep     = cur.snd_una + cur.snd_wnd - fetch_i.nxt_after - note_advance_i;
  end

  `YL_ASSERT(a_limit_below_quarter, fetch_i.rcv_limit[31:30] == 2'b00, clk_i, rst_ni)

endmodule
