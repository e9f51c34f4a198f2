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
    input  sess_cfg_t                      sess_cfg_i    [NumSessions],
    input  cmd_t                           cmd_i,
    input  rx_hint_t                       rx_hint_i,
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
    output sess_status_t                   status_o      [NumSessions],
    output logic         [NumSessions-1:0] data_req_o,
    output logic         [NumSessions-1:0] ctl_req_o,
    output ctl_kind_e                      ctl_kind_o    [NumSessions],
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
  logic     note_first;
  logic     note_moves;
  logic     note_carries_ack;
  logic     note_ack_later;
  len_t     note_advance;
  seq_t     note_end;
  seq_t     note_avail;

  assign note_session = tx_note_i.session;
  assign note_valid = tx_note_i.valid && !tx_note_i.aborted;
  assign note_data = note_valid && (tx_note_i.cls == CLS_DATA || tx_note_i.cls == CLS_SPEC);
  assign note_syn = note_valid && tx_note_i.cls == CLS_CTRL && tx_note_i.kind == CTL_SYN;
  assign note_fin = note_valid && tx_note_i.cls == CLS_CTRL && tx_note_i.kind == CTL_FIN;

  // A repeated SYN or FIN carries a sequence number already counted in snd_nxt
  assign note_first = tx_note_i.seq == snd_nxt_q[note_session];
  assign note_moves = note_data || ((note_syn || note_fin) && note_first);
  assign note_advance = note_data ? tx_note_i.len : len_t'(1);
  assign note_end = tx_note_i.seq + seq_t'(note_advance);
  assign note_avail = avail_q[note_session] - seq_t'(note_advance);

  assign note_carries_ack = note_valid && !(tx_note_i.cls == CLS_CTRL &&
      (tx_note_i.kind == CTL_SYN || tx_note_i.kind == CTL_RST));
  assign note_ack_later = !ack_sent_valid_q[note_session] || seq_lt(
      ack_sent_q[note_session], tx_note_i.ack
  );

  // Select the event of the execute stage
  logic        exec_rx;
  logic        exec_inj;
  logic        exec_write;
  session_t    exec_session;
  tcp_ctx_t    exec_ctx;
  logic        note_same;
  evt_result_t exec_result;
  seq_t        exec_avail;

  session_t    rx_session_q;
  session_t    rx_session_d;
  tcp_ctx_t    rx_ctx_q;
  tcp_ctx_t    rx_ctx_d;
  logic        inj_valid_q;
  logic        inj_valid_d;
  session_t    inj_session_q;
  session_t    inj_session_d;
  inj_kind_e   inj_kind_q;
  inj_kind_e   inj_kind_d;
  tcp_ctx_t    inj_ctx_q;
  tcp_ctx_t    inj_ctx_d;

  assign exec_rx      = rx_evt_valid_i;
  assign exec_inj     = !rx_evt_valid_i && inj_valid_q;
  assign exec_session = exec_rx ? rx_session_q : inj_session_q;
  assign exec_ctx     = exec_rx ? rx_ctx_q : inj_ctx_q;
  assign note_same    = note_moves && note_session == exec_session;

  // An OPEN of the same session wins over the event
  assign exec_write   = (exec_rx || exec_inj) && !open_hit[exec_session];

  yl_tcp_event u_event (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rcv_wnd_i     (cfg_i.rcv_wnd),
      .rcv_wscale_i  (cfg_i.rcv_wscale),
      .ctx_i         (exec_ctx),
      .rx_valid_i    (exec_rx),
      .rx_i          (rx_evt_i),
      .inj_valid_i   (exec_inj),
      .inj_kind_i    (inj_kind_q),
      .note_same_i   (note_same),
      .note_seq_i    (tx_note_i.seq),
      .note_advance_i(note_advance),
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
            CTL_RST:   done_d[s].rst = req_q[s].rst;
            CTL_SYN:   done_d[s].syn = req_q[s].syn;
            CTL_FIN:   done_d[s].fin = req_q[s].fin;
            CTL_PROBE: done_d[s].probe = req_q[s].probe;
            default:   done_d[s].ack = req_q[s].ack;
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
      else if (exec_here) avail_d[s] = exec_avail;
      else if (note_here && note_moves) avail_d[s] = note_avail;

      eff_mss_d[s] = fields_d[s].peer_mss < sess_cfg_i[s].mss ?
          fields_d[s].peer_mss : sess_cfg_i[s].mss;
    end
  end

  // Pending work
  logic [NUM_INJ-1:0] pend_set   [NumSessions];
  logic [NUM_INJ-1:0] pend_clear [NumSessions];
  logic [NUM_INJ-1:0] pend_live  [NumSessions];
  logic [NUM_INJ-1:0] ack_discard [NumSessions];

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
      pend_any[s] = |pend_live[s];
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

  // Load a context, forwarded from the writes of this edge
  function automatic tcp_ctx_t load_ctx(
      session_t sel, logic exec_wr, session_t exec_sess, evt_fields_t exec_fields, logic note_wr,
      session_t note_sess, seq_t note_nxt, logic note_fin_set, evt_fields_t stored_fields,
      seq_t stored_nxt, logic stored_fin);
    tcp_ctx_t ctx;
    ctx.fields   = (exec_wr && exec_sess == sel) ? exec_fields : stored_fields;
    ctx.snd_nxt  = stored_nxt;
    ctx.fin_sent = stored_fin;
    if (note_wr && note_sess == sel) begin
      ctx.snd_nxt  = note_nxt;
      ctx.fin_sent = stored_fin || note_fin_set;
    end
    return ctx;
  endfunction

  always_comb begin
    rx_session_d = rx_hint_i.valid ? rx_hint_i.session : rx_session_q;
    rx_ctx_d = load_ctx(
      rx_session_d,
      exec_write,
      exec_session,
      exec_result.fields,
      note_moves,
      note_session,
      note_end,
      note_fin,
      fields_q[rx_session_d],
      snd_nxt_q[rx_session_d],
      fin_sent_q[rx_session_d]
    );
    if (open_hit[rx_session_d]) begin
      rx_ctx_d.fields   = open_fields[rx_session_d];
      rx_ctx_d.snd_nxt  = sess_cfg_i[rx_session_d].iss;
      rx_ctx_d.fin_sent = 1'b0;
    end

    // Keep an injection that a receive event displaced
    if (inj_valid_q && exec_rx) begin
      inj_session_d = inj_session_q;
      inj_kind_d    = inj_kind_q;
      inj_valid_d   = !open_hit[inj_session_q] && !ack_discard[inj_session_q][inj_kind_q];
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
    inj_ctx_d = load_ctx(
      inj_session_d,
      exec_write,
      exec_session,
      exec_result.fields,
      note_moves,
      note_session,
      note_end,
      note_fin,
      fields_q[inj_session_d],
      snd_nxt_q[inj_session_d],
      fin_sent_q[inj_session_d]
    );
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
      rx_session_q  <= '0;
      rx_ctx_q      <= '0;
      inj_valid_q   <= 1'b0;
      inj_session_q <= '0;
      inj_kind_q    <= INJ_ABORT;
      inj_ctx_q     <= '0;
      rr_q          <= '0;
    end else begin
      rx_session_q  <= rx_session_d;
      rx_ctx_q      <= rx_ctx_d;
      inj_valid_q   <= inj_valid_d;
      inj_session_q <= inj_session_d;
      inj_kind_q    <= inj_kind_d;
      inj_ctx_q     <= inj_ctx_d;
      rr_q          <= rr_d;
    end
  end

  // Event outputs
  rx_verdict_t verdict_q;
  ack_note_t   ack_note_q;
  kill_t       kill_q;
  evt_t        evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_q  <= '0;
      ack_note_q <= '0;
      kill_q     <= '0;
      evt_q      <= '0;
    end else begin
      verdict_q.valid <= exec_rx && rx_evt_i.has_payload;
      verdict_q.good  <= exec_rx && exec_result.accepted && rx_evt_i.frame_ok &&
          rx_evt_i.ip_ok && rx_evt_i.tcp_ok && rx_evt_i.egress_ok;

      ack_note_q.valid <= exec_write && (exec_result.advanced || exec_result.dup3);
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
    always_comb begin
      if (rst_owed) ctl_kind_o[s] = CTL_RST;
      else if (syn_owed) ctl_kind_o[s] = CTL_SYN;
      else if (fin_owed) ctl_kind_o[s] = CTL_FIN;
      else if (probe_owed) ctl_kind_o[s] = CTL_PROBE;
      else ctl_kind_o[s] = CTL_ACK;
    end

    // Early header copy not used yet
  logic unused_hdr;
  assign unused_hdr = ^{rx_hdr_valid_i, rx_hdr_i};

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

  `YL_ASSERT(a_hint_ahead_of_event, rx_evt_valid_i |-> rx_evt_i.session == rx_session_q, clk_i,
             rst_ni)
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
  `YL_ASSERT(
      a_rx_context_current,
      rx_ctx_q.fields == fields_q[rx_session_q] && rx_ctx_q.snd_nxt == snd_nxt_q[rx_session_q] && rx_ctx_q.fin_sent == fin_sent_q[rx_session_q],
      clk_i, rst_ni)
  `YL_ASSERT(
      a_inj_context_current,
      inj_valid_q |-> inj_ctx_q.fields == fields_q[inj_session_q] && inj_ctx_q.snd_nxt == snd_nxt_q[inj_session_q] && inj_ctx_q.fin_sent == fin_sent_q[inj_session_q],
      clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_event_known, {verdict_o.valid, ack_note_o.valid, kill_o.valid, evt_o.valid},
                   clk_i, rst_ni)

endmodule
