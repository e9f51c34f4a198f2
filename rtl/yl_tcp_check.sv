// TCP event compare stage

`include "yl_assert.svh"

module yl_tcp_check
  import yl_pkg::*;
  import yl_tcp_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic      [31:0] rcv_limit_plain_i,
    input  logic      [31:0] rcv_limit_scaled_i,
    input  tcp_ctx_t         ctx_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The verdict bits are not final in a header
    input  rx_event_t        hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             note_same_i,
    input  seq_t             note_seq_i,
    input  len_t             note_advance_i,
    output rx_check_t        check_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the compared fields of the context are read here
  evt_fields_t cur;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t        nxt;

  assign cur = ctx_i.fields;
  assign nxt = ctx_i.snd_nxt;

  // Scale the peer window
  logic [31:0] wnd_scaled;

  assign wnd_scaled = {16'd0, hdr_i.wnd} << cur.peer_wscale;

  // Sequence against rcv_nxt
  logic [31:0] rcv_limit;
  seq_t        seq_offset;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the top bits tell the side of the limit
  seq_t        seq_beyond;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rcv_limit  = cur.wscale_ok ? rcv_limit_scaled_i : rcv_limit_plain_i;
  assign seq_offset = hdr_i.seq - cur.rcv_nxt;

  // The limit is below 2^30, so an offset below it has its top two bits clear
  // and the offset minus the limit wraps into the top quarter. This replaces
  // a subtract followed by a compare with two sums side by side.
  assign seq_beyond = hdr_i.seq - cur.rcv_nxt - rcv_limit;

  // ACK against snd_una and snd_nxt
  seq_t ack_offset;
  seq_t nxt_minus_ack;

  assign ack_offset    = hdr_i.ack - cur.snd_una;
  assign nxt_minus_ack = nxt - hdr_i.ack;

  // Window update rule
  seq_t wl1_minus_seq;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sign is needed
  seq_t ack_minus_wl2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wl1_minus_seq = cur.snd_wl1 - hdr_i.seq;
  assign ack_minus_wl2 = hdr_i.ack - cur.snd_wl2;

  // Usable window candidates, with a send note of this cycle already counted
  seq_t nxt_base;
  seq_t nxt_extra;

  assign nxt_base  = note_same_i ? note_seq_i : nxt;
  assign nxt_extra = note_same_i ? seq_t'(note_advance_i) : '0;

  always_comb begin
    check_o                = '0;
    check_o.session        = hdr_i.session;
    check_o.ctx            = ctx_i;
    check_o.flags          = hdr_i.flags;
    check_o.has_payload    = hdr_i.has_payload;
    check_o.seq            = hdr_i.seq;
    check_o.ack            = hdr_i.ack;
    check_o.wnd_scaled     = wnd_scaled;
    check_o.mss_valid      = hdr_i.mss_valid;
    check_o.mss            = hdr_i.mss;
    check_o.wscale_valid   = hdr_i.wscale_valid;
    check_o.wscale         = hdr_i.wscale;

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

    check_o.rcv_after      = hdr_i.seq + seq_t'(hdr_i.payload_len) + seq_t'(hdr_i.flags.fin);
    check_o.rcv_syn        = hdr_i.seq + seq_t'(1);
    check_o.avail_both     = hdr_i.ack + wnd_scaled - nxt_base - nxt_extra;
    check_o.avail_ack      = hdr_i.ack + cur.snd_wnd - nxt_base - nxt_extra;
    check_o.avail_keep     = cur.snd_una + cur.snd_wnd - nxt_base - nxt_extra;
  end

  `YL_ASSERT(a_limit_below_quarter, rcv_limit[31:30] == 2'b00, clk_i, rst_ni)

endmodule
