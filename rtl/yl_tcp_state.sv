// Per-session TCP state

`include "yl_assert.svh"

module yl_tcp_state
  import yl_pkg::*;
  import yl_tcp_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the receive window settings are used here
    input  global_cfg_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tcp_cfg_t                       sess_cfg_i    [NumSessions],
    input  cmd_t                           cmd_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The early header copy carries the session as well
    input  rx_hint_t                       rx_hint_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           rx_hdr_valid_i,
    input  rx_event_t                      rx_hdr_i,
    input  logic                           rx_evt_valid_i,
    input  rx_event_t                      rx_evt_i,
    output rx_verdict_t                    verdict_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The payload sum is kept by the record ring
    input  commit_t                        ord_commit_i,
    input  commit_t                        spec_commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tx_note_t                       tx_note_i,
    input  tmr_evt_t                       tmr_evt_i,
    input  logic         [NumSessions-1:0] unsent_valid_i,
    input  len_t                           unsent_len_i  [NumSessions],
    input  logic         [NumSessions-1:0] spec_busy_i,
    input  logic         [NumSessions-1:0] ing_open_i,
    input  refusal_t                       wnd_refusal_i,
    output sess_status_t                   status_o      [NumSessions],
    output logic         [NumSessions-1:0] data_req_o,
    output logic         [NumSessions-1:0] ctl_req_o,
    output ctl_kind_e                      ctl_kind_o    [NumSessions],
    output logic         [NumSessions-1:0] rst_answer_o,
    output seq_t                           rst_seq_o     [NumSessions],
    output logic         [NumSessions-1:0] wnd_refused_o,
    output ack_note_t                      ack_note_o,
    output kill_t                          kill_o,
    output evt_t                           evt_o
);

  // Event pipeline fields
  evt_fields_t                   fields_q         [NumSessions];
  evt_fields_t                   fields_d         [NumSessions];
  ctl_flags_t                    req_q            [NumSessions];
  ctl_flags_t                    req_d            [NumSessions];

  // Send port fields
  seq_t                          snd_nxt_q        [NumSessions];
  seq_t                          snd_nxt_d        [NumSessions];
  logic        [NumSessions-1:0] fin_sent_q;
  logic        [NumSessions-1:0] fin_sent_d;
  seq_t                          ack_sent_q       [NumSessions];
  seq_t                          ack_sent_d       [NumSessions];
  logic        [NumSessions-1:0] ack_sent_valid_q;
  logic        [NumSessions-1:0] ack_sent_valid_d;
  ctl_flags_t                    done_q           [NumSessions];
  ctl_flags_t                    done_d           [NumSessions];

  // Commit port field
  seq_t                          tail_q           [NumSessions];
  seq_t                          tail_d           [NumSessions];

  // Derived per-session registers
  seq_t                          avail_q          [NumSessions];
  seq_t                          avail_d          [NumSessions];
  logic        [           15:0] eff_mss_q        [NumSessions];
  logic        [           15:0] eff_mss_d        [NumSessions];
  logic        [    NUM_INJ-1:0] pend_q           [NumSessions];
  logic        [    NUM_INJ-1:0] pend_d           [NumSessions];

  // Decode the host command
  logic                          open_valid;
  logic        [NumSessions-1:0] open_hit;
  evt_fields_t                   open_fields      [NumSessions];

  assign open_valid = cmd_i.valid && cmd_i.op == CMD_OPEN;

  for (genvar s = 0; s < NumSessions; s++) begin : g_open
    assign open_hit[s] = open_valid && cmd_i.session == session_t'(s);
    always_comb begin
      open_fields[s]          = '0;
      open_fields[s].state    = TCP_SYN_SENT;
      open_fields[s].snd_una  = sess_cfg_i[s].iss;
      open_fields[s].peer_mss = DEFAULT_PEER_MSS;
    end
  end

  // Decode the send note
  session_t note_session;
  logic     note_valid;
  logic     note_data;
  logic     note_syn;
  logic     note_fin;
  logic     note_moves;
  logic     note_carries_ack;
  logic     note_ack_later;
  len_t     note_advance;
  seq_t     note_end;
  seq_t     note_avail;

  assign note_session = tx_note_i.session;
  // A speculative note counts only beside the commit of its frame
  assign note_valid = tx_note_i.valid && !tx_note_i.aborted && (tx_note_i.cls != CLS_SPEC ||
      (spec_commit_i.valid && spec_commit_i.session == tx_note_i.session));
  assign note_data = note_valid && (tx_note_i.cls == CLS_DATA || tx_note_i.cls == CLS_SPEC);
  assign note_syn = note_valid && tx_note_i.cls == CLS_CTRL && tx_note_i.kind == CTL_SYN;
  assign note_fin = note_valid && tx_note_i.cls == CLS_CTRL && tx_note_i.kind == CTL_FIN;

  // A repeated SYN or FIN sits one below snd_nxt, so seq + 1 leaves it in place
  assign note_moves = note_data || note_syn || note_fin;
  assign note_advance = note_data ? tx_note_i.len : len_t'(1);
  assign note_end = tx_note_i.seq + seq_t'(note_advance);
  assign note_avail = avail_q[note_session] + snd_nxt_q[note_session] - tx_note_i.seq -
      seq_t'(note_advance);

  assign note_carries_ack = note_valid && !(tx_note_i.cls == CLS_CTRL &&
      (tx_note_i.kind == CTL_SYN || tx_note_i.kind == CTL_RST ||
       tx_note_i.kind == CTL_RST_ANSWER));
  assign note_ack_later = !ack_sent_valid_q[note_session] || seq_lt(
      ack_sent_q[note_session], tx_note_i.ack
  );

  // Receive window limits for the sequence check, the shift is the session's own when enabled
  logic [31:0] limit_plain_q;
  logic [31:0] limit_scaled_q[NumSessions];
  logic [ 3:0] rcv_shift     [NumSessions];

  for (genvar s = 0; s < NumSessions; s++) begin : g_rcv_shift
    assign rcv_shift[s] = session_wscale(sess_cfg_i[s].wscale_en, sess_cfg_i[s].rcv_wscale,
                                         cfg_i.rcv_wscale);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_plain_q <= '0;
      for (int s = 0; s < NumSessions; s++) begin
        limit_scaled_q[s] <= '0;
      end
    end else begin
      limit_plain_q <= {16'd0, cfg_i.rcv_wnd};
      for (int s = 0; s < NumSessions; s++) begin
        limit_scaled_q[s] <= {16'd0, cfg_i.rcv_wnd} << rcv_shift[s];
      end
    end
  end

  // Pending header of the next receive event
  logic      hdr_valid_q;
  logic      hdr_valid_d;
  rx_event_t hdr_q;
  rx_event_t hdr_d;

  always_comb begin
    hdr_valid_d = hdr_valid_q && !rx_evt_valid_i;
    hdr_d       = hdr_q;
    if (rx_hdr_valid_i) begin
      hdr_valid_d = 1'b1;
      hdr_d       = rx_hdr_i;
    end
  end

  // Registered compare results and the event they belong to
  rx_check_t check_q;
  rx_check_t check_d;
  logic      pre_valid_q;
  logic      pre_valid_d;
  logic      late_valid_q;
  logic      late_valid_d;
  logic      late_ok_q;
  logic      late_ok_d;

  // Select the write of this cycle
  logic      write_late;
  logic      write_direct;
  logic      rx_write;
  logic      rx_verdict_ok;
  logic      late_now;
  session_t  write_session;

  assign write_late = late_valid_q;
  assign write_direct = rx_evt_valid_i && pre_valid_q;
  assign rx_write = write_late || write_direct;
  assign write_session = check_q.session;
  assign rx_verdict_ok = write_late ? late_ok_q : (rx_evt_i.frame_ok && rx_evt_i.ip_ok &&
                                                   rx_evt_i.tcp_ok && rx_evt_i.egress_ok);

  // An event whose compare is not ready takes the compare stage now
  assign late_now = rx_evt_valid_i && !pre_valid_q;

  // Select the compare of this cycle
  logic      check_valid;
  logic      check_header;
  rx_event_t check_source;
  session_t  check_session;
  logic      check_stale;
  tcp_ctx_t  check_ctx;
  logic      check_note_same;

  always_comb begin
    check_header = !late_now && (rx_hdr_valid_i || (hdr_valid_q && !rx_evt_valid_i));
    check_valid  = late_now || check_header;
    if (late_now) check_source = rx_evt_i;
    else if (rx_hdr_valid_i) check_source = rx_hdr_i;
    else check_source = hdr_q;
    check_session = check_source.session;
  end

  // A write of the same session lands after this read, so the header is
  // checked again in the next cycle
  assign check_stale = rx_write && write_session == check_session;

  always_comb begin
    check_ctx.fields   = fields_q[check_session];
    check_ctx.snd_nxt  = snd_nxt_q[check_session];
    check_ctx.fin_sent = fin_sent_q[check_session];
    if (open_hit[check_session]) begin
      check_ctx.fields   = open_fields[check_session];
      check_ctx.snd_nxt  = sess_cfg_i[check_session].iss;
      check_ctx.fin_sent = 1'b0;
    end
  end

  assign check_note_same = note_moves && note_session == check_session;

  yl_tcp_check u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rcv_limit_plain_i (limit_plain_q),
      .rcv_limit_scaled_i(limit_scaled_q[check_session]),
      .ctx_i             (check_ctx),
      .hdr_i             (check_source),
      .note_same_i       (check_note_same),
      .note_seq_i        (tx_note_i.seq),
      .note_advance_i    (note_advance),
      .check_o           (check_d)
  );

  assign pre_valid_d = check_header && !check_stale;
  assign late_valid_d = late_now;
  assign late_ok_d = rx_evt_i.frame_ok && rx_evt_i.ip_ok && rx_evt_i.tcp_ok && rx_evt_i.egress_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q  <= 1'b0;
      hdr_q        <= '0;
      pre_valid_q  <= 1'b0;
      late_valid_q <= 1'b0;
      late_ok_q    <= 1'b0;
      check_q      <= '0;
    end else begin
      hdr_valid_q  <= hdr_valid_d;
      hdr_q        <= hdr_d;
      pre_valid_q  <= pre_valid_d;
      late_valid_q <= late_valid_d;
      late_ok_q    <= late_ok_d;
      if (check_valid) check_q <= check_d;
    end
  end

  // Hold back injected work of a session with a receive event on its way
  logic [NumSessions-1:0] rx_busy;
  logic                   inj_blocked;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      rx_busy[s] = (hdr_valid_q && hdr_q.session == session_t'(s)) ||
          (rx_hdr_valid_i && rx_hdr_i.session == session_t'(s)) ||
          (late_now && rx_evt_i.session == session_t'(s)) ||
          (late_valid_q && check_q.session == session_t'(s));
    end
  end

  // Select the event of the apply stage
  logic                          exec_inj;
  logic                          exec_write;
  logic                          exec_any;
  session_t                      exec_session;
  evt_result_t                   exec_result;
  seq_t                          exec_avail;
  logic                          exec_note_same;
  seq_t                          exec_note_advance;
  logic                          inj_probe_ok;

  session_t                      inj_session_q;
  session_t                      inj_session_d;
  logic                          inj_valid_q;
  logic                          inj_valid_d;
  inj_kind_e                     inj_kind_q;
  inj_kind_e                     inj_kind_d;
  tcp_ctx_t                      inj_ctx_q;
  tcp_ctx_t                      inj_ctx_d;
  logic        [NumSessions-1:0] probe_cond;

  assign inj_blocked = rx_busy[inj_session_q];
  assign exec_inj = !rx_write && inj_valid_q && !inj_blocked;
  assign exec_any = rx_write || exec_inj;
  assign exec_session = rx_write ? write_session : inj_session_q;

  // An OPEN of the same session wins over the event
  assign exec_write = exec_any && !open_hit[exec_session];

  // A repeated SYN or FIN moves nothing, and it shares no low bit with snd_nxt
  assign exec_note_same    = rx_write && note_session == write_session &&
      (note_data || ((note_syn || note_fin) && tx_note_i.seq[0] == snd_nxt_q[note_session][0]));
  assign exec_note_advance = exec_note_same ? seq_t'(note_advance) : '0;
  assign inj_probe_ok = probe_cond[inj_session_q];

  yl_tcp_event u_event (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rx_valid_i    (rx_write),
      .check_i       (check_q),
      .verdict_ok_i  (rx_verdict_ok),
      .inj_valid_i   (exec_inj),
      .inj_kind_i    (inj_kind_q),
      .inj_ctx_i     (inj_ctx_q),
      .inj_probe_ok_i(inj_probe_ok),
      .note_advance_i(exec_note_advance),
      .result_o      (exec_result),
      .avail_o       (exec_avail)
  );

  // Next session fields, one writer per field
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      logic exec_here;
      logic note_here;
      exec_here   = exec_write && exec_session == session_t'(s);
      note_here   = note_valid && note_session == session_t'(s);

      // Event pipeline
      fields_d[s] = fields_q[s];
      if (open_hit[s]) fields_d[s] = open_fields[s];
      else if (exec_here) fields_d[s] = exec_result.fields;

      // Send port
      snd_nxt_d[s]        = snd_nxt_q[s];
      fin_sent_d[s]       = fin_sent_q[s];
      ack_sent_d[s]       = ack_sent_q[s];
      ack_sent_valid_d[s] = ack_sent_valid_q[s];
      done_d[s]           = done_q[s];
      if (open_hit[s]) begin
        snd_nxt_d[s]        = sess_cfg_i[s].iss;
        fin_sent_d[s]       = 1'b0;
        ack_sent_valid_d[s] = 1'b0;
        done_d[s]           = '0;
      end else if (note_here) begin
        if (note_moves) snd_nxt_d[s] = note_end;
        if (note_fin) fin_sent_d[s] = 1'b1;
        if (note_carries_ack && note_ack_later) begin
          ack_sent_d[s]       = tx_note_i.ack;
          ack_sent_valid_d[s] = 1'b1;
        end
        if (tx_note_i.cls == CLS_CTRL) begin
          unique case (tx_note_i.kind)
            CTL_RST, CTL_RST_ANSWER: done_d[s].rst = req_q[s].rst;
            CTL_SYN:                 done_d[s].syn = req_q[s].syn;
            CTL_FIN:                 done_d[s].fin = req_q[s].fin;
            CTL_PROBE:               done_d[s].probe = req_q[s].probe;
            default:                 done_d[s].ack = req_q[s].ack;
          endcase
        end
      end

      // Requests raised by the event win over a note of the same edge
      req_d[s] = req_q[s];
      if (open_hit[s]) begin
        req_d[s]     = '0;
        req_d[s].syn = 1'b1;
      end else if (exec_here) begin
        if (exec_result.raise.rst) req_d[s].rst = !done_d[s].rst;
        if (exec_result.raise.syn) req_d[s].syn = !done_d[s].syn;
        if (exec_result.raise.fin) req_d[s].fin = !done_d[s].fin;
        if (exec_result.raise.probe) req_d[s].probe = !done_d[s].probe;
        if (exec_result.raise.ack) req_d[s].ack = !done_d[s].ack;
        if (exec_result.lower.rst) req_d[s].rst = done_d[s].rst;
      end

      // Commit port
      tail_d[s] = tail_q[s];
      if (open_hit[s]) tail_d[s] = sess_cfg_i[s].iss + 32'd1;
      else if (ord_commit_i.valid && ord_commit_i.session == session_t'(s))
        tail_d[s] = ord_commit_i.seq + seq_t'(ord_commit_i.len);
      else if (spec_commit_i.valid && spec_commit_i.session == session_t'(s))
        tail_d[s] = spec_commit_i.seq + seq_t'(spec_commit_i.len);

      // Available peer window
      avail_d[s] = avail_q[s];
      if (open_hit[s]) avail_d[s] = '0;
      else if (exec_here && rx_write) avail_d[s] = exec_avail;
      else if (note_here && note_moves) avail_d[s] = note_avail;

      eff_mss_d[s] = fields_d[s].peer_mss < sess_cfg_i[s].mss ?
          fields_d[s].peer_mss : sess_cfg_i[s].mss;
    end
  end

  // Pending work
  logic      [NUM_INJ-1:0] pend_set   [NumSessions];
  logic      [NUM_INJ-1:0] pend_clear [NumSessions];
  logic      [NUM_INJ-1:0] pend_live  [NumSessions];
  logic      [NUM_INJ-1:0] ack_discard[NumSessions];
  ack_note_t               ack_note_q;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      pend_set[s]   = '0;
      pend_clear[s] = '0;
      if (tmr_evt_i.valid && tmr_evt_i.session == session_t'(s)) begin
        unique case (tmr_evt_i.kind)
          TMR_RTO:         pend_set[s][INJ_RTO] = 1'b1;
          TMR_RETRY_LIMIT: pend_set[s][INJ_LIMIT] = 1'b1;
          TMR_PROBE:       pend_set[s][INJ_PROBE] = 1'b1;
          default:         pend_set[s][INJ_TIME_WAIT] = 1'b1;
        endcase
      end
      if (cmd_i.valid && cmd_i.session == session_t'(s)) begin
        pend_set[s][INJ_CLOSE] = cmd_i.op == CMD_CLOSE;
        pend_set[s][INJ_ABORT] = cmd_i.op == CMD_ABORT;
      end
      if (note_fin && note_session == session_t'(s)) pend_set[s][INJ_FIN_SENT] = 1'b1;
      if (exec_inj && inj_session_q == session_t'(s)) pend_clear[s][inj_kind_q] = 1'b1;

      // An ACK that moves snd_una restarts the timer, so drop its expiries
      ack_discard[s] = '0;
      if (exec_write && exec_session == session_t'(s) && exec_result.advanced) begin
        ack_discard[s][INJ_RTO]   = 1'b1;
        ack_discard[s][INJ_LIMIT] = 1'b1;
      end

      // Drop a TIME_WAIT expiry met by a repeated FIN. The timer unit sees the restart a
      // cycle later, so an expiry it hands over in that cycle is dropped here as well.
      if ((exec_write && exec_session == session_t'(s) && exec_result.wait_restart) ||
          (ack_note_q.valid && ack_note_q.session == session_t'(s) && !ack_note_q.advanced &&
           !ack_note_q.dup3)) begin
        ack_discard[s][INJ_TIME_WAIT] = 1'b1;
      end

      // A repeated request merges with the one being retired
      pend_live[s] = pend_q[s] & ~pend_clear[s] & ~ack_discard[s];
      pend_d[s]    = open_hit[s] ? '0 : (pend_live[s] | pend_set[s]) & ~ack_discard[s];
    end
  end

  // Pick the next injection round-robin over sessions
  session_t                    rr_q;
  session_t                    rr_d;
  logic      [NumSessions-1:0] pend_any;
  logic                        pick_found;
  session_t                    pick_session;
  inj_kind_e                   pick_kind;

  always_comb begin
    logic found_upper;
    session_t upper_session;
    logic found_any;
    session_t any_session;
    found_upper   = 1'b0;
    upper_session = '0;
    found_any     = 1'b0;
    any_session   = '0;
    for (int s = NumSessions - 1; s >= 0; s--) begin
      pend_any[s] = |pend_live[s] && !rx_busy[s];
      if (pend_any[s]) begin
        found_any   = 1'b1;
        any_session = session_t'(s);
        if (session_t'(s) >= rr_q) begin
          found_upper   = 1'b1;
          upper_session = session_t'(s);
        end
      end
    end
    pick_found   = found_any;
    pick_session = found_upper ? upper_session : any_session;
    pick_kind    = INJ_PROBE;
    for (int k = NUM_INJ - 1; k >= 0; k--) begin
      if (pend_live[pick_session][k]) pick_kind = inj_kind_e'(k);
    end
  end

  // Load the injection context, forwarded from the writes of this edge
  always_comb begin
    logic retry;

    // Retry an injection that a receive event displaced
    retry = inj_valid_q && !exec_inj && !inj_blocked && !open_hit[inj_session_q] &&
        !ack_discard[inj_session_q][inj_kind_q];
    if (retry) begin
      inj_session_d = inj_session_q;
      inj_kind_d    = inj_kind_q;
      inj_valid_d   = 1'b1;
      rr_d          = rr_q;
    end else begin
      inj_session_d = pick_session;
      inj_kind_d    = pick_kind;
      inj_valid_d   = pick_found && !open_hit[pick_session];
      rr_d          = rr_q;
      if (pick_found) begin
        rr_d = (int'(pick_session) + 1 >= NumSessions) ? '0 : pick_session + session_t'(1);
      end
    end

    inj_ctx_d.fields   = fields_q[inj_session_d];
    inj_ctx_d.snd_nxt  = snd_nxt_q[inj_session_d];
    inj_ctx_d.fin_sent = fin_sent_q[inj_session_d];
    if (exec_write && exec_session == inj_session_d) inj_ctx_d.fields = exec_result.fields;
    if (note_valid && note_session == inj_session_d) begin
      if (note_moves) inj_ctx_d.snd_nxt = note_end;
      if (note_fin) inj_ctx_d.fin_sent = 1'b1;
    end
  end

  // ARM refused for the window since snd_wnd last changed
  logic     [NumSessions-1:0] wnd_refused_q;
  logic     [NumSessions-1:0] wnd_refused_d;
  logic                       wnd_moved;
  logic                       wnd_moved_q;
  session_t                   wnd_moved_session_q;

  assign wnd_moved = exec_write && exec_result.wnd_changed;

  // A refusal arrives a cycle after its check read the status. Drop it if the window changed
  // at that edge, because the check then saw the old window.
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      logic stale;
      stale = wnd_moved_q && wnd_moved_session_q == session_t'(s);
      wnd_refused_d[s] = wnd_refused_q[s];
      if (wnd_refusal_i.valid && wnd_refusal_i.session == session_t'(s) && !stale) begin
        wnd_refused_d[s] = 1'b1;
      end
      if (open_hit[s] || (wnd_moved && exec_session == session_t'(s))) wnd_refused_d[s] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wnd_refused_q       <= '0;
      wnd_moved_q         <= 1'b0;
      wnd_moved_session_q <= '0;
    end else begin
      wnd_refused_q       <= wnd_refused_d;
      wnd_moved_q         <= wnd_moved;
      wnd_moved_session_q <= exec_session;
    end
  end

  assign wnd_refused_o = wnd_refused_q;

  // Probe condition, checked again when the expiry is applied
  for (genvar s = 0; s < NumSessions; s++) begin : g_probe
    logic window_shut;
    logic segment_short;

    assign window_shut = avail_q[s][31] || avail_q[s] == '0;
    assign segment_short = unsent_valid_i[s] && (avail_q[s][31] ||
        (avail_q[s][30:16] == '0 && unsent_len_i[s] > avail_q[s][15:0]));
    assign probe_cond[s] = fields_q[s].snd_una == snd_nxt_q[s] && !fin_sent_q[s] &&
        (window_shut || segment_short || wnd_refused_q[s]);
  end

  // Session registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        fields_q[s]   <= '0;
        req_q[s]      <= '0;
        snd_nxt_q[s]  <= '0;
        ack_sent_q[s] <= '0;
        done_q[s]     <= '0;
        tail_q[s]     <= '0;
        avail_q[s]    <= '0;
        eff_mss_q[s]  <= '0;
        pend_q[s]     <= '0;
      end
      fin_sent_q       <= '0;
      ack_sent_valid_q <= '0;
    end else begin
      fields_q         <= fields_d;
      req_q            <= req_d;
      snd_nxt_q        <= snd_nxt_d;
      ack_sent_q       <= ack_sent_d;
      done_q           <= done_d;
      tail_q           <= tail_d;
      avail_q          <= avail_d;
      eff_mss_q        <= eff_mss_d;
      pend_q           <= pend_d;
      fin_sent_q       <= fin_sent_d;
      ack_sent_valid_q <= ack_sent_valid_d;
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_valid_q   <= 1'b0;
      inj_session_q <= '0;
      inj_kind_q    <= INJ_ABORT;
      inj_ctx_q     <= '0;
      rr_q          <= '0;
    end else begin
      inj_valid_q   <= inj_valid_d;
      inj_session_q <= inj_session_d;
      inj_kind_q    <= inj_kind_d;
      inj_ctx_q     <= inj_ctx_d;
      rr_q          <= rr_d;
    end
  end

  // Event outputs
  rx_verdict_t verdict_q;
  kill_t       kill_q;
  evt_t        evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q  <= '0;
      ack_note_q <= '0;
      kill_q     <= '0;
      evt_q      <= '0;
    end else begin
      verdict_q.valid <= rx_write && check_q.has_payload;
      verdict_q.good <= rx_write && exec_result.accepted && rx_verdict_ok;

      // Neither bit set restarts the TIME_WAIT timer
      ack_note_q.valid <= exec_write &&
          (exec_result.advanced || exec_result.dup3 || exec_result.wait_restart);
      ack_note_q.session <= exec_session;
      ack_note_q.advanced <= exec_result.advanced;
      ack_note_q.dup3 <= exec_result.dup3;

      kill_q.valid <= exec_write && exec_result.kill;
      kill_q.session <= exec_session;

      evt_q.valid <= exec_write && exec_result.evt_valid;
      evt_q.session <= exec_session;
      evt_q.code <= exec_result.evt_code;
      evt_q.reason <= '0;
    end
  end

  assign verdict_o  = verdict_q;
  assign ack_note_o = ack_note_q;
  assign kill_o     = kill_q;
  assign evt_o      = evt_q;

  // Published state and requests
  for (genvar s = 0; s < NumSessions; s++) begin : g_publish
    logic data_state;
    logic window_fits;
    logic rst_owed;
    logic syn_owed;
    logic fin_owed;
    logic probe_owed;
    logic ack_owed;

    assign status_o[s] = '{
            state: fields_q[s].state,
            close_pending: fields_q[s].close_pending,
            snd_una: fields_q[s].snd_una,
            snd_nxt: snd_nxt_q[s],
            commit_tail: tail_q[s],
            rcv_nxt: fields_q[s].rcv_nxt,
            snd_wnd: fields_q[s].snd_wnd,
            eff_mss: eff_mss_q[s],
            peer_wscale: fields_q[s].peer_wscale
        };

    // A negative available window means the peer shrank it
    assign data_state = is_data_state(fields_q[s].state) && !fin_sent_q[s];
    assign window_fits = !avail_q[s][31] &&
        (avail_q[s][30:16] != '0 || unsent_len_i[s] <= avail_q[s][15:0]);
    assign data_req_o[s] = data_state && unsent_valid_i[s] && window_fits;

    assign rst_owed = req_q[s].rst != done_q[s].rst;
    assign syn_owed = fields_q[s].state == TCP_SYN_SENT && req_q[s].syn != done_q[s].syn;
    assign fin_owed = (fields_q[s].close_pending && data_state &&
        snd_nxt_q[s] == tail_q[s] && !spec_busy_i[s] && !ing_open_i[s]) ||
        (is_synchronized(
        fields_q[s].state
    ) && req_q[s].fin != done_q[s].fin);
    assign probe_owed = is_data_state(fields_q[s].state) && req_q[s].probe != done_q[s].probe;
    assign ack_owed = is_synchronized(
        fields_q[s].state
    ) && (!ack_sent_valid_q[s] || ack_sent_q[s] != fields_q[s].rcv_nxt ||
          req_q[s].ack != done_q[s].ack);

    assign ctl_req_o[s] = rst_owed || syn_owed || fin_owed || probe_owed || ack_owed;

    // The SYN_SENT answer keeps its sequence in snd_wl2, unused until the SYN-ACK
    assign rst_answer_o[s] = fields_q[s].rst_answer;
    assign rst_seq_o[s] = fields_q[s].snd_wl2;
    always_comb begin
      if (rst_owed) ctl_kind_o[s] = CTL_RST;
      else if (syn_owed) ctl_kind_o[s] = CTL_SYN;
      else if (fin_owed) ctl_kind_o[s] = CTL_FIN;
      else if (probe_owed) ctl_kind_o[s] = CTL_PROBE;
      else ctl_kind_o[s] = CTL_ACK;
    end

    `YL_ASSERT(a_una_within_nxt,
               fields_q[s].state != TCP_CLOSED |-> seq_le(fields_q[s].snd_una, snd_nxt_q[s]), clk_i,
               rst_ni)
    `YL_ASSERT(
        a_nxt_within_tail,
        fields_q[s].state != TCP_CLOSED |-> seq_le(snd_nxt_q[s], tail_q[s] + seq_t'(fin_sent_q[s])),
        clk_i, rst_ni)
    `YL_ASSERT(a_avail_tracks_window,
               is_data_state(
                   fields_q[s].state
               ) |-> avail_q[s] == fields_q[s].snd_una + fields_q[s].snd_wnd - snd_nxt_q[s],
               clk_i, rst_ni)
  end

  `YL_ASSERT(a_injected_work_pending, exec_inj |-> pend_q[inj_session_q][inj_kind_q], clk_i, rst_ni)
  `YL_ASSERT(a_ord_commit_in_order,
             ord_commit_i.valid |-> ord_commit_i.seq == tail_q[ord_commit_i.session], clk_i, rst_ni)
  `YL_ASSERT(a_spec_commit_in_order,
             spec_commit_i.valid |-> spec_commit_i.seq == tail_q[spec_commit_i.session], clk_i,
             rst_ni)
  `YL_ASSERT_NEVER(
      a_commits_collide,
      ord_commit_i.valid && spec_commit_i.valid && ord_commit_i.session == spec_commit_i.session,
      clk_i, rst_ni)
  `YL_ASSERT(a_data_note_in_order, note_data |-> tx_note_i.seq == snd_nxt_q[note_session], clk_i,
             rst_ni)
  `YL_ASSERT(a_header_alternates, rx_hdr_valid_i |-> !hdr_valid_q || rx_evt_valid_i, clk_i, rst_ni)
  `YL_ASSERT(
      a_event_matches_header,
      rx_evt_valid_i && hdr_valid_q |-> rx_evt_i.session == hdr_q.session && rx_evt_i.flags == hdr_q.flags && rx_evt_i.seq == hdr_q.seq && rx_evt_i.ack == hdr_q.ack && rx_evt_i.wnd == hdr_q.wnd && rx_evt_i.payload_len == hdr_q.payload_len,
      clk_i, rst_ni)
  `YL_ASSERT_NEVER(a_late_event_collides,
                   late_now && write_late && write_session == rx_evt_i.session, clk_i, rst_ni)
  `YL_ASSERT(a_check_current,
             rx_write |-> check_q.ctx.fields == fields_q[write_session] || open_hit[write_session],
             clk_i, rst_ni)
  `YL_ASSERT(
      a_control_note_in_place,
      note_syn || note_fin |-> tx_note_i.seq == snd_nxt_q[note_session] || tx_note_i.seq + seq_t'(1) == snd_nxt_q[note_session],
      clk_i, rst_ni)
  `YL_ASSERT(
      a_inj_context_current,
      inj_valid_q |-> inj_ctx_q.fields == fields_q[inj_session_q] && inj_ctx_q.snd_nxt == snd_nxt_q[inj_session_q] && inj_ctx_q.fin_sent == fin_sent_q[inj_session_q],
      clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_event_known, {verdict_o.valid, ack_note_o.valid, kill_o.valid, evt_o.valid},
                   clk_i, rst_ni)

endmodule
