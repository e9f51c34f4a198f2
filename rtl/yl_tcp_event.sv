// TCP event apply stage

`include "yl_assert.svh"

module yl_tcp_event
  import yl_pkg::*;
  import yl_tcp_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        rx_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The session was resolved by the caller
    input  rx_check_t   check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        verdict_ok_i,
    input  inj_kind_e   inj_kind_i,
    input  tcp_ctx_t    inj_ctx_i,
    input  logic        inj_probe_ok_i,
    output evt_result_t rx_result_o,
    output evt_result_t inj_result_o,
    output seq_t        avail_o
);

  // Leave a closed session with its kill, event and cleared CLOSE
  function automatic evt_result_t close_out(evt_result_t res, tcp_state_e entry_state,
                                            tcp_state_e state_out, logic reset_exit);
    evt_result_t out;
    tcp_state_e  state;
    out   = res;
    state = state_out;
    if (reset_exit) begin
      state         = TCP_CLOSED;
      out.evt_valid = 1'b1;
      out.evt_code  = EVT_RESET;
    end
    out.kill = entry_state != TCP_CLOSED && state == TCP_CLOSED;
    if (state == TCP_CLOSED) out.fields.close_pending = 1'b0;
    out.fields.state = state;
    return out;
  endfunction

  // Context of the receive event
  evt_fields_t cur;
  tcp_state_e  rx_state;
  logic        fin_sent;

  assign cur = check_i.ctx.fields;
  assign fin_sent = check_i.ctx.fin_sent;
  assign rx_state = effective_state(cur.state, fin_sent);

  // Decode the segment
  logic has_data;
  logic seq_acceptable;
  logic ack_of_syn;
  logic in_data_state;

  assign has_data = check_i.has_payload;
  assign seq_acceptable = (has_data || check_i.flags.fin) ? check_i.seq_exact :
      (check_i.seq_exact || check_i.seq_in_window);
  assign ack_of_syn = check_i.flags.ack && check_i.ack_syn_ok && !check_i.una_eq_nxt;
  assign in_data_state  = rx_state == TCP_ESTABLISHED || rx_state == TCP_FIN_WAIT_1 ||
      rx_state == TCP_FIN_WAIT_2;

  // Apply the receive event with good verdict bits
  evt_result_t res;
  tcp_state_e  state_out;
  logic        reset_exit;
  logic        fin_acked;
  logic        dup_candidate;
  logic        ack_update;
  logic        wnd_update;

  always_comb begin
    res           = '0;
    res.fields    = cur;
    res.evt_code  = EVT_ESTABLISHED;
    state_out     = rx_state;
    reset_exit    = 1'b0;
    fin_acked     = 1'b0;
    dup_candidate = 1'b0;
    ack_update    = 1'b0;
    wnd_update    = 1'b0;

    if (rx_state == TCP_CLOSED) begin
      // late event of a closed session
    end else if (rx_state == TCP_SYN_SENT) begin
      if (check_i.flags.rst) begin
        reset_exit = ack_of_syn;
      end else if (check_i.flags.ack && !check_i.ack_syn_ok) begin
        // Answer an unacceptable ACK with an RST at its value
        res.raise.rst         = 1'b1;
        res.fields.rst_answer = 1'b1;
        res.fields.snd_wl2    = check_i.ack;
      end else if (check_i.flags.syn && ack_of_syn) begin
        wnd_update = 1'b1;
        ack_update = 1'b1;
        res.advanced = 1'b1;
        res.fields.snd_una = check_i.ack;
        res.fields.snd_wnd = check_i.wnd_scaled;
        res.fields.snd_wl1 = check_i.seq;
        res.fields.snd_wl2 = check_i.ack;
        res.fields.dup_count = '0;
        res.fields.rcv_nxt = check_i.rcv_syn;
        res.fields.peer_mss = check_i.mss_valid ? check_i.mss : DEFAULT_PEER_MSS;
        res.fields.wscale_ok = check_i.wscale_valid;
        res.fields.peer_wscale = check_i.wscale_valid ? wscale_cap(check_i.wscale) : 4'd0;
        res.fields.rst_answer = 1'b0;
        res.lower.rst = cur.rst_answer;
        state_out = TCP_ESTABLISHED;
        res.evt_valid = 1'b1;
        res.evt_code = EVT_ESTABLISHED;
      end
    end else if (check_i.flags.rst) begin
      // Reset only on an exact match, challenge one inside the window
      if (rx_state == TCP_TIME_WAIT) begin
        // dropped
      end else if (check_i.seq_exact) begin
        reset_exit = 1'b1;
      end else begin
        res.raise.ack = check_i.seq_in_window;
      end
    end else if (check_i.flags.syn) begin
      res.raise.ack = 1'b1;
    end else if (!check_i.flags.ack) begin
      // no ACK bit, drop
    end else if (!seq_acceptable) begin
      res.raise.ack = 1'b1;
      res.wait_restart = rx_state == TCP_TIME_WAIT && check_i.flags.fin;
    end else if (check_i.ack_beyond_nxt) begin
      res.raise.ack = 1'b1;
    end else begin
      // Window and acknowledgment
      if (check_i.ack_from_una) begin
        if (check_i.wnd_newer) begin
          wnd_update         = 1'b1;
          res.fields.snd_wnd = check_i.wnd_scaled;
          res.fields.snd_wl1 = check_i.seq;
          res.fields.snd_wl2 = check_i.ack;
        end
        if (check_i.ack_above_una) begin
          ack_update           = 1'b1;
          res.advanced         = 1'b1;
          res.fields.snd_una   = check_i.ack;
          res.fields.dup_count = '0;
        end else begin
          dup_candidate = !has_data && !check_i.flags.fin && check_i.wnd_same && !check_i.una_eq_nxt;
          if (dup_candidate && cur.dup_count != 2'd3) begin
            res.fields.dup_count = cur.dup_count + 2'd1;
            res.dup3             = cur.dup_count == 2'd2;
          end
        end
      end

      // Our FIN acknowledged
      fin_acked = fin_sent && (ack_update ? check_i.ack_eq_nxt : check_i.una_eq_nxt);
      res.lower.fin = fin_acked;
      if (fin_acked) begin
        unique case (rx_state)
          TCP_FIN_WAIT_1: state_out = TCP_FIN_WAIT_2;
          TCP_CLOSING:    state_out = TCP_TIME_WAIT;
          TCP_LAST_ACK: begin
            state_out     = TCP_CLOSED;
            res.evt_valid = 1'b1;
            res.evt_code  = EVT_CLOSED;
          end
          default:        ;
        endcase
      end

      // Payload, whole and in order
      if (has_data && state_out != TCP_CLOSED) begin
        res.accepted  = in_data_state;
        res.raise.ack = !in_data_state;
      end

      // Peer FIN, already taken outside the data states
      if (check_i.flags.fin && in_data_state && state_out != TCP_CLOSED) begin
        res.evt_valid = 1'b1;
        res.evt_code  = EVT_PEER_CLOSED;
        unique case (state_out)
          TCP_ESTABLISHED: state_out = TCP_CLOSE_WAIT;
          TCP_FIN_WAIT_1:  state_out = TCP_CLOSING;
          default:         state_out = TCP_TIME_WAIT;
        endcase
      end

      if (in_data_state && state_out != TCP_CLOSED && (has_data || check_i.flags.fin)) begin
        res.fields.rcv_nxt = check_i.rcv_after;
      end
    end

    res             = close_out(res, rx_state, state_out, reset_exit);
    res.wnd_changed = wnd_update && !check_i.wnd_same;
  end

  // Drop a segment with a bad verdict, answered with an ACK once synchronized
  evt_result_t dropped;

  always_comb begin
    dropped           = '0;
    dropped.fields    = cur;
    dropped.evt_code  = EVT_ESTABLISHED;
    dropped.raise.ack = rx_state != TCP_CLOSED && rx_state != TCP_SYN_SENT;
    dropped           = close_out(dropped, rx_state, rx_state, 1'b0);
  end

  // Select the verdict last, because its bits arrive late in the cycle
  assign rx_result_o = verdict_ok_i ? res : dropped;

  // Usable window, the note of this cycle already taken off
  always_comb begin
    if (!verdict_ok_i) avail_o = check_i.avail_keep;
    else if (wnd_update) avail_o = check_i.avail_both;
    else if (ack_update) avail_o = check_i.avail_ack;
    else avail_o = check_i.avail_keep;
  end

  // Context of the injected work
  evt_fields_t inj_cur;
  logic        inj_fin_sent;
  tcp_state_e  state_in;
  logic        inj_sync;
  logic        inj_una_eq_nxt;

  assign inj_cur = inj_ctx_i.fields;
  assign inj_fin_sent = inj_ctx_i.fin_sent;
  assign state_in = effective_state(inj_cur.state, inj_fin_sent);
  assign inj_sync = is_synchronized(state_in);
  assign inj_una_eq_nxt = inj_cur.snd_una == inj_ctx_i.snd_nxt;

  // Apply the injected work
  evt_result_t inj;
  tcp_state_e  inj_state_out;
  logic        inj_reset_exit;

  always_comb begin
    inj            = '0;
    inj.fields     = inj_cur;
    inj.evt_code   = EVT_ESTABLISHED;
    inj_state_out  = state_in;
    inj_reset_exit = 1'b0;

    unique case (inj_kind_i)
      INJ_ABORT, INJ_LIMIT: begin
        if (state_in == TCP_TIME_WAIT) begin
          inj_state_out = TCP_CLOSED;
          inj.evt_valid = 1'b1;
          inj.evt_code  = EVT_CLOSED;
        end else if (state_in != TCP_CLOSED) begin
          inj.raise.rst = inj_sync;
          if (inj_sync) inj.fields.rst_answer = 1'b0;
          inj_reset_exit = 1'b1;
        end
      end
      INJ_CLOSE: begin
        if (state_in == TCP_SYN_SENT) begin
          inj_state_out = TCP_CLOSED;
          inj.evt_valid = 1'b1;
          inj.evt_code  = EVT_CLOSED;
        end else if (is_data_state(state_in)) begin
          inj.fields.close_pending = 1'b1;
        end
      end
      INJ_TIME_WAIT: begin
        if (state_in == TCP_TIME_WAIT) begin
          inj_state_out = TCP_CLOSED;
          inj.evt_valid = 1'b1;
          inj.evt_code  = EVT_CLOSED;
        end
      end
      INJ_RTO: begin
        inj.fields.dup_count = '0;
        inj.raise.syn = state_in == TCP_SYN_SENT && !inj_una_eq_nxt;
      end
      INJ_PROBE: inj.raise.probe = is_data_state(state_in) && inj_probe_ok_i;
      default:   ;
    endcase

    inj = close_out(inj, state_in, inj_state_out, inj_reset_exit);
  end

  assign inj_result_o = inj;

  `YL_ASSERT(a_ack_within_sent, rx_valid_i && verdict_ok_i && ack_update |-> seq_le(
                                check_i.ack, check_i.ctx.snd_nxt), clk_i, rst_ni)

endmodule
