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
    input  tx_take_t                       tx_take_i,
    input  tmr_evt_t                       tmr_evt_i,
    input  logic         [NumSessions-1:0] unsent_valid_i,
    input  len_t                           unsent_len_i  [NumSessions],
    input  logic         [NumSessions-1:0] spec_busy_i,
    input  logic         [NumSessions-1:0] ing_open_i,
    input  logic         [NumSessions-1:0] rtx_busy_i,
    input  logic         [NumSessions-1:0] back_done_i,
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
  ctl_flags_t                    again_q          [NumSessions];
  ctl_flags_t                    again_d          [NumSessions];

  // Send port fields
  seq_t                          snd_nxt_q        [NumSessions];
  seq_t                          snd_nxt_d        [NumSessions];
  logic        [NumSessions-1:0] syn_sent_q;
  logic        [NumSessions-1:0] syn_sent_d;
  logic        [NumSessions-1:0] fin_sent_q;
  logic        [NumSessions-1:0] fin_sent_d;
  seq_t                          ack_sent_q       [NumSessions];
  seq_t                          ack_sent_d       [NumSessions];
  logic        [NumSessions-1:0] ack_sent_valid_q;
  logic        [NumSessions-1:0] ack_sent_valid_d;
  ctl_flags_t                    done_q           [NumSessions];
  ctl_flags_t                    done_d           [NumSessions];
  ctl_flags_t                    fin_again        [NumSessions];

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

  // Fields of a session that an OPEN starts from its ISS
  function automatic evt_fields_t opened_fields(seq_t iss);
    evt_fields_t fields;
    fields          = '0;
    fields.state    = TCP_SYN_SENT;
    fields.snd_una  = iss;
    fields.peer_mss = DEFAULT_PEER_MSS;
    return fields;
  endfunction

  for (genvar s = 0; s < NumSessions; s++) begin : g_open
    assign open_hit[s] = open_valid && cmd_i.session == session_t'(s);
    assign open_fields[s] = opened_fields(sess_cfg_i[s].iss);
  end

  // Decode the send note
  session_t                   note_session;
  logic     [NumSessions-1:0] note_sel;
  logic     [NumSessions-1:0] note_hit;
  logic     [NumSessions-1:0] note_step;
  logic     [NumSessions-1:0] note_move;
  logic                       note_valid;
  logic                       note_data;
  logic                       note_syn;
  logic                       note_fin;
  logic                       note_moves;
  logic                       note_carries_ack;
  len_t                       note_advance;
  seq_t                       note_end;

  assign note_session = tx_note_i.session;
  // A speculative note counts only beside the commit of its frame
  assign note_valid = tx_note_i.valid && !tx_note_i.aborted && (tx_note_i.cls != CLS_SPEC ||
      (spec_commit_i.valid && spec_commit_i.session == tx_note_i.session));
  assign note_data = note_valid && (tx_note_i.cls == CLS_DATA || tx_note_i.cls == CLS_SPEC);
  assign note_syn = note_valid && tx_note_i.cls == CLS_CTRL && tx_note_i.kind == CTL_SYN;
  assign note_fin = note_valid && tx_note_i.cls == CLS_CTRL && tx_note_i.kind == CTL_FIN;

  assign note_moves = note_data || note_syn || note_fin;
  assign note_advance = note_data ? tx_note_i.len : len_t'(1);
  assign note_end = tx_note_i.seq + seq_t'(note_advance);

  assign note_carries_ack = note_valid && !(tx_note_i.cls == CLS_CTRL &&
      (tx_note_i.kind == CTL_SYN || tx_note_i.kind == CTL_RST ||
       tx_note_i.kind == CTL_RST_ANSWER));

  // Decode the take of a control frame
  ctl_flags_t                   note_flags;
  ctl_flags_t                   take_flags;
  logic       [NumSessions-1:0] take_hit;

  assign note_flags = kind_flags(tx_note_i.kind);
  assign take_flags = kind_flags(tx_take_i.kind);

  for (genvar s = 0; s < NumSessions; s++) begin : g_take
    assign take_hit[s] = tx_take_i.valid && tx_take_i.cls == CLS_CTRL &&
        tx_take_i.session == session_t'(s);
  end

  // Compare and subtract in every session, so the noted session selects only the result
  logic [NumSessions-1:0] note_ack_later;
  seq_t                   note_avail     [NumSessions];

  for (genvar s = 0; s < NumSessions; s++) begin : g_note
    seq_t take;

    // Only the first SYN and the first FIN since OPEN move snd_nxt
    assign note_sel[s] = note_session == session_t'(s);
    assign note_hit[s] = note_valid && note_sel[s];
    assign note_step[s] = tx_note_i.kind == CTL_SYN ? !syn_sent_q[s] : !fin_sent_q[s];
    assign note_move[s] = note_data || ((note_syn || note_fin) && note_step[s]);
    assign take = note_data ? seq_t'(tx_note_i.len) : seq_t'(note_step[s]);
    assign note_avail[s] = avail_q[s] - take;
    assign note_ack_later[s] = !ack_sent_valid_q[s] || seq_lt(ack_sent_q[s], tx_note_i.ack);
  end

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

  // Pending header of the next receive event, with its session one-hot
  logic                   hdr_valid_q;
  logic                   hdr_valid_d;
  rx_event_t              hdr_q;
  rx_event_t              hdr_d;
  logic [NumSessions-1:0] hdr_sel_q;
  logic [NumSessions-1:0] hdr_sel_d;
  logic [NumSessions-1:0] hdr_in_sel;
  logic [NumSessions-1:0] evt_in_sel;

  for (genvar s = 0; s < NumSessions; s++) begin : g_rx_sel
    assign hdr_in_sel[s] = rx_hdr_i.session == session_t'(s);
    assign evt_in_sel[s] = rx_evt_i.session == session_t'(s);
  end

  always_comb begin
    hdr_valid_d = hdr_valid_q && !rx_evt_valid_i;
    hdr_d       = hdr_q;
    hdr_sel_d   = hdr_sel_q;
    if (rx_hdr_valid_i) begin
      hdr_valid_d = 1'b1;
      hdr_d       = rx_hdr_i;
      hdr_sel_d   = hdr_in_sel;
    end
  end

  // Fetched session state and the event it belongs to
  rx_fetch_t              fetch_q;
  rx_fetch_t              fetch_d;
  logic [NumSessions-1:0] fetch_sel_q;
  logic                   pre_valid_q;
  logic                   pre_valid_d;
  logic                   late_valid_q;
  logic                   late_valid_d;
  logic                   late_ok_q;
  logic                   late_ok_d;

  // Select the write of this cycle
  logic                   write_late;
  logic                   write_direct;
  logic                   rx_write;
  logic                   rx_verdict_ok;
  logic                   late_now;
  session_t               write_session;

  assign write_late = late_valid_q;
  assign write_direct = rx_evt_valid_i && pre_valid_q;
  assign rx_write = write_late || write_direct;
  assign write_session = fetch_q.hdr.session;
  assign rx_verdict_ok = write_late ? late_ok_q : (rx_evt_i.frame_ok && rx_evt_i.ip_ok &&
                                                   rx_evt_i.tcp_ok && rx_evt_i.egress_ok);

  // An event whose fetch is not ready takes the fetch stage now
  assign late_now = rx_evt_valid_i && !pre_valid_q;

  // Select the header to fetch
  logic                   fetch_valid;
  logic                   fetch_header;
  logic [NumSessions-1:0] fetch_sel;
  logic                   fetch_stale;

  always_comb begin
    fetch_header = !late_now && (rx_hdr_valid_i || (hdr_valid_q && !rx_evt_valid_i));
    fetch_valid  = late_now || fetch_header;
    if (late_now) begin
      fetch_d.hdr = rx_evt_i;
      fetch_sel   = evt_in_sel;
    end else if (rx_hdr_valid_i) begin
      fetch_d.hdr = rx_hdr_i;
      fetch_sel   = hdr_in_sel;
    end else begin
      fetch_d.hdr = hdr_q;
      fetch_sel   = hdr_sel_q;
    end
  end

  // A write of the same session lands after this read, so the header is
  // fetched again in the next cycle
  assign fetch_stale = rx_write && (fetch_sel_q & fetch_sel) != '0;

  // Read the session through its one-hot select, an OPEN of this cycle in place of it
  always_comb begin
    tcp_ctx_t    ctx;
    logic [31:0] limit_scaled;
    seq_t        iss;
    logic        opened;
    logic        note_same;

    ctx          = '0;
    limit_scaled = '0;
    iss          = '0;
    for (int s = 0; s < NumSessions; s++) begin
      tcp_ctx_t session_ctx;
      session_ctx.fields   = fields_q[s];
      session_ctx.snd_nxt  = snd_nxt_q[s];
      session_ctx.fin_sent = fin_sent_q[s];
      ctx                  = ctx | (session_ctx & {$bits(tcp_ctx_t){fetch_sel[s]}});
      limit_scaled         = limit_scaled | (limit_scaled_q[s] & {32{fetch_sel[s]}});
      iss                  = iss | (sess_cfg_i[s].iss & {32{fetch_sel[s]}});
    end

    opened = (open_hit & fetch_sel) != '0;
    if (opened) begin
      ctx         = '0;
      ctx.fields  = opened_fields(iss);
      ctx.snd_nxt = iss;
    end

    // A send note of this cycle counts after the event, in the usable window only
    note_same = (note_sel & note_move & fetch_sel) != '0;

    fetch_d.ctx       = ctx;
    fetch_d.rcv_limit = ctx.fields.wscale_ok ? limit_scaled : limit_plain_q;
    fetch_d.nxt_after = note_same ? note_end : ctx.snd_nxt;
  end

  assign pre_valid_d = fetch_header && !fetch_stale;
  assign late_valid_d = late_now;
  assign late_ok_d = rx_evt_i.frame_ok && rx_evt_i.ip_ok && rx_evt_i.tcp_ok && rx_evt_i.egress_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q  <= 1'b0;
      hdr_q        <= '0;
      hdr_sel_q    <= '0;
      pre_valid_q  <= 1'b0;
      late_valid_q <= 1'b0;
      late_ok_q    <= 1'b0;
      fetch_q      <= '0;
      fetch_sel_q  <= '0;
    end else begin
      hdr_valid_q  <= hdr_valid_d;
      hdr_q        <= hdr_d;
      hdr_sel_q    <= hdr_sel_d;
      pre_valid_q  <= pre_valid_d;
      late_valid_q <= late_valid_d;
      late_ok_q    <= late_ok_d;
      if (fetch_valid) begin
        fetch_q     <= fetch_d;
        fetch_sel_q <= fetch_sel;
      end
    end
  end

  // Hold back injected work of a session with a receive event on its way
  logic [NumSessions-1:0] rx_busy;
  logic                   inj_blocked;

  assign rx_busy = (hdr_valid_q ? hdr_sel_q : '0) | (rx_hdr_valid_i ? hdr_in_sel : '0) |
      (late_now ? evt_in_sel : '0) | (late_valid_q ? fetch_sel_q : '0);

  // Select the event of the apply stage
  logic                          exec_inj;
  logic                          exec_write;
  logic                          exec_any;
  logic                          exec_open;
  session_t                      exec_session;
  logic        [NumSessions-1:0] exec_sel;
  logic        [NumSessions-1:0] exec_hit;
  evt_result_t                   exec_result;
  evt_result_t                   rx_result;
  evt_result_t                   inj_result;
  seq_t                          exec_avail;
  logic                          exec_note_same;
  logic                          write_syn_sent;
  logic                          write_fin_sent;
  seq_t                          exec_note_advance;
  logic                          inj_probe_ok;
  rx_check_t                     check;

  session_t                      inj_session_q;
  session_t                      inj_session_d;
  logic        [NumSessions-1:0] inj_sel_q;
  logic        [NumSessions-1:0] inj_sel_d;
  logic                          inj_valid_q;
  logic                          inj_valid_d;
  inj_kind_e                     inj_kind_q;
  inj_kind_e                     inj_kind_d;
  tcp_ctx_t                      inj_ctx;
  logic        [NumSessions-1:0] probe_cond;

  assign inj_blocked = (rx_busy & inj_sel_q) != '0;
  assign exec_inj = !rx_write && inj_valid_q && !inj_blocked;
  assign exec_any = rx_write || exec_inj;
  assign exec_session = rx_write ? write_session : inj_session_q;
  assign exec_sel = rx_write ? fetch_sel_q : inj_sel_q;

  // An OPEN of the same session wins over the event
  assign exec_open = (open_hit & exec_sel) != '0;
  assign exec_write = exec_any && !exec_open;
  assign exec_hit = exec_write ? exec_sel : '0;

  // A repeated SYN or FIN moves nothing
  assign write_syn_sent = (syn_sent_q & fetch_sel_q) != '0;
  assign write_fin_sent = (fin_sent_q & fetch_sel_q) != '0;
  assign exec_note_same = (note_sel & fetch_sel_q) != '0 && (note_data ||
      (note_syn && !write_syn_sent) || (note_fin && !write_fin_sent));
  assign exec_note_advance = exec_note_same ? seq_t'(note_advance) : '0;

  yl_tcp_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fetch_i       (fetch_q),
      .note_advance_i(exec_note_advance),
      .check_o       (check)
  );

  // Read the injected session through its one-hot select
  always_comb begin
    inj_ctx      = '0;
    inj_probe_ok = 1'b0;
    for (int s = 0; s < NumSessions; s++) begin
      tcp_ctx_t session_ctx;
      session_ctx.fields   = fields_q[s];
      session_ctx.snd_nxt  = snd_nxt_q[s];
      session_ctx.fin_sent = fin_sent_q[s];
      inj_ctx              = inj_ctx | (session_ctx & {$bits(tcp_ctx_t){inj_sel_q[s]}});
      inj_probe_ok         = inj_probe_ok | (probe_cond[s] & inj_sel_q[s]);
    end
  end

  yl_tcp_event u_event (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rx_valid_i    (rx_write),
      .check_i       (check),
      .verdict_ok_i  (rx_verdict_ok),
      .inj_kind_i    (inj_kind_q),
      .inj_ctx_i     (inj_ctx),
      .inj_probe_ok_i(inj_probe_ok),
      .rx_result_o   (rx_result),
      .inj_result_o  (inj_result),
      .avail_o       (exec_avail)
  );

  assign exec_result = rx_write ? rx_result : inj_result;

  // The peer MSS changes only with an accepted SYN-ACK, so its minimum is taken ahead
  logic        [15:0] fetch_mss;
  logic        [15:0] fetch_cfg_mss;
  logic        [15:0] fetch_eff_mss;
  logic               mss_taken;

  always_comb begin
    fetch_cfg_mss = '0;
    for (int s = 0; s < NumSessions; s++) begin
      fetch_cfg_mss = fetch_cfg_mss | (sess_cfg_i[s].mss & {16{fetch_sel_q[s]}});
    end
  end

  assign fetch_mss = fetch_q.hdr.mss_valid ? fetch_q.hdr.mss : DEFAULT_PEER_MSS;
  assign fetch_eff_mss = fetch_mss < fetch_cfg_mss ? fetch_mss : fetch_cfg_mss;
  assign mss_taken = rx_write && rx_result.evt_valid && rx_result.evt_code == EVT_ESTABLISHED;

  // Next session fields, one writer per field
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      logic        exec_here;
      logic        note_here;
      logic [15:0] peer_mss;
      exec_here   = exec_hit[s];
      note_here   = note_hit[s];

      // Event pipeline
      fields_d[s] = fields_q[s];
      if (open_hit[s]) fields_d[s] = open_fields[s];
      else if (exec_here) fields_d[s] = exec_result.fields;

      // Send port
      snd_nxt_d[s]        = snd_nxt_q[s];
      syn_sent_d[s]       = syn_sent_q[s];
      fin_sent_d[s]       = fin_sent_q[s];
      ack_sent_d[s]       = ack_sent_q[s];
      ack_sent_valid_d[s] = ack_sent_valid_q[s];
      done_d[s]           = done_q[s];
      if (open_hit[s]) begin
        snd_nxt_d[s]        = sess_cfg_i[s].iss;
        syn_sent_d[s]       = 1'b0;
        fin_sent_d[s]       = 1'b0;
        ack_sent_valid_d[s] = 1'b0;
        done_d[s]           = '0;
      end else if (note_here) begin
        if (note_move[s]) snd_nxt_d[s] = note_end;
        if (note_syn) syn_sent_d[s] = 1'b1;
        if (note_fin) fin_sent_d[s] = 1'b1;
        if (note_carries_ack && note_ack_later[s]) begin
          ack_sent_d[s]       = tx_note_i.ack;
          ack_sent_valid_d[s] = 1'b1;
        end
        // Mark done what was owed at the take, and keep owed what was raised after it
        if (tx_note_i.cls == CLS_CTRL) begin
          done_d[s] = (done_q[s] & ~note_flags) | ((req_q[s] ^ again_q[s]) & note_flags);
        end
      end

      // Resend the FIN after a go-back that reached its end
      fin_again[s] = '0;
      fin_again[s].fin = back_done_i[s] && fin_unacked(fields_q[s].state, fin_sent_q[s]);

      // Requests raised by the event win over a note of the same edge
      req_d[s] = req_q[s];
      if (open_hit[s]) begin
        req_d[s]     = '0;
        req_d[s].syn = 1'b1;
      end else begin
        if (fin_again[s].fin) req_d[s].fin = !done_d[s].fin;
        if (exec_here) begin
          if (exec_result.raise.rst) req_d[s].rst = !done_d[s].rst;
          if (exec_result.raise.syn) req_d[s].syn = !done_d[s].syn;
          if (exec_result.raise.probe) req_d[s].probe = !done_d[s].probe;
          if (exec_result.raise.ack) req_d[s].ack = !done_d[s].ack;
          if (exec_result.lower.rst) req_d[s].rst = done_d[s].rst;
          if (exec_result.lower.fin) req_d[s].fin = done_d[s].fin;
        end
        // Withdraw a probe once a segment or the FIN is out
        if (snd_nxt_q[s] != fields_q[s].snd_una) req_d[s].probe = done_d[s].probe;
      end

      // Requests raised since the take of a frame of their kind
      again_d[s] = again_q[s];
      if (take_hit[s]) again_d[s] = again_d[s] & ~take_flags;
      if (open_hit[s]) again_d[s] = '0;
      else begin
        again_d[s] = again_d[s] | fin_again[s];
        if (exec_here) again_d[s] = (again_d[s] | exec_result.raise) & ~exec_result.lower;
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
      else if (note_here && note_moves) avail_d[s] = note_avail[s];

      // Effective MSS
      peer_mss = open_hit[s] ? DEFAULT_PEER_MSS : fields_q[s].peer_mss;
      eff_mss_d[s] = peer_mss < sess_cfg_i[s].mss ? peer_mss : sess_cfg_i[s].mss;
      if (!open_hit[s] && exec_here && mss_taken) eff_mss_d[s] = fetch_eff_mss;
    end
  end

  // Pending work
  logic      [NUM_INJ-1:0] pend_set    [NumSessions];
  logic      [NUM_INJ-1:0] pend_clear  [NumSessions];
  logic      [NUM_INJ-1:0] pend_live   [NumSessions];
  logic      [NUM_INJ-1:0] ack_discard [NumSessions];
  logic      [NUM_INJ-1:0] wait_discard[NumSessions];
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
      if (note_fin && note_sel[s]) pend_set[s][INJ_FIN_SENT] = 1'b1;
      if (exec_inj && inj_sel_q[s]) pend_clear[s][inj_kind_q] = 1'b1;

      // Drop a TIME_WAIT expiry met by a repeated FIN. The timer unit sees the restart a
      // cycle later, so an expiry it hands over in that cycle is dropped here as well.
      wait_discard[s] = '0;
      if (ack_note_q.valid && ack_note_q.session == session_t'(s) && !ack_note_q.advanced &&
          !ack_note_q.dup3) begin
        wait_discard[s][INJ_TIME_WAIT] = 1'b1;
      end

      // An ACK that moves snd_una restarts the timer, so drop its expiries
      ack_discard[s] = wait_discard[s];
      if (exec_hit[s] && exec_result.advanced) begin
        ack_discard[s][INJ_RTO]   = 1'b1;
        ack_discard[s][INJ_LIMIT] = 1'b1;
      end
      if (exec_hit[s] && exec_result.wait_restart) ack_discard[s][INJ_TIME_WAIT] = 1'b1;

      // A repeated request merges with the one being retired
      pend_live[s] = pend_q[s] & ~pend_clear[s] & ~ack_discard[s];
      pend_d[s]    = open_hit[s] ? '0 : (pend_live[s] | pend_set[s]) & ~ack_discard[s];
    end
  end

  // Pick the next injection round-robin over sessions
  // Only a receive event discards pending work in its own cycle, and its session is held, so
  // the pick reads the registered bits. It is made twice, with and without the work being
  // retired, and the retirement selects one late.
  session_t                    rr_q;
  session_t                    rr_d;
  logic                        pick_found  [2];
  session_t                    pick_session[2];
  inj_kind_e                   pick_kind   [2];

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      logic     [NUM_INJ-1:0] pend_pick[NumSessions];
      logic                   found_upper;
      session_t               upper_session;
      logic                   found_any;
      session_t               any_session;
      found_upper   = 1'b0;
      upper_session = '0;
      found_any     = 1'b0;
      any_session   = '0;
      for (int s = NumSessions - 1; s >= 0; s--) begin
        pend_pick[s] = pend_q[s] & ~wait_discard[s];
        if (v == 1 && inj_valid_q && inj_sel_q[s]) pend_pick[s][inj_kind_q] = 1'b0;
        if (pend_pick[s] != '0 && !rx_busy[s]) begin
          found_any   = 1'b1;
          any_session = session_t'(s);
          if (session_t'(s) >= rr_q) begin
            found_upper   = 1'b1;
            upper_session = session_t'(s);
          end
        end
      end
      pick_found[v]   = found_any;
      pick_session[v] = found_upper ? upper_session : any_session;
      pick_kind[v]    = INJ_PROBE;
      for (int k = NUM_INJ - 1; k >= 0; k--) begin
        if (pend_pick[pick_session[v]][k]) pick_kind[v] = inj_kind_e'(k);
      end
    end
  end

  // Load the next injection
  always_comb begin
    logic     retry;
    logic     found;
    session_t session;

    // Retry an injection that a receive event displaced
    retry = inj_valid_q && !exec_inj && !inj_blocked && (open_hit & inj_sel_q) == '0 &&
        !wait_discard[inj_session_q][inj_kind_q];
    found   = exec_inj ? pick_found[1] : pick_found[0];
    session = exec_inj ? pick_session[1] : pick_session[0];
    if (retry) begin
      inj_session_d = inj_session_q;
      inj_kind_d    = inj_kind_q;
      inj_valid_d   = 1'b1;
      rr_d          = rr_q;
    end else begin
      inj_session_d = session;
      inj_kind_d    = exec_inj ? pick_kind[1] : pick_kind[0];
      inj_valid_d   = found && !open_hit[session];
      rr_d          = rr_q;
      if (found) begin
        rr_d = (int'(session) + 1 >= NumSessions) ? '0 : session + session_t'(1);
      end
    end
    for (int s = 0; s < NumSessions; s++) begin
      inj_sel_d[s] = inj_session_d == session_t'(s);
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
      if (open_hit[s] || (wnd_moved && exec_sel[s])) wnd_refused_d[s] = 1'b0;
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
        again_q[s]    <= '0;
        snd_nxt_q[s]  <= '0;
        ack_sent_q[s] <= '0;
        done_q[s]     <= '0;
        tail_q[s]     <= '0;
        avail_q[s]    <= '0;
        eff_mss_q[s]  <= '0;
        pend_q[s]     <= '0;
      end
      syn_sent_q       <= '0;
      fin_sent_q       <= '0;
      ack_sent_valid_q <= '0;
    end else begin
      fields_q         <= fields_d;
      req_q            <= req_d;
      again_q          <= again_d;
      snd_nxt_q        <= snd_nxt_d;
      ack_sent_q       <= ack_sent_d;
      done_q           <= done_d;
      tail_q           <= tail_d;
      avail_q          <= avail_d;
      eff_mss_q        <= eff_mss_d;
      pend_q           <= pend_d;
      syn_sent_q       <= syn_sent_d;
      fin_sent_q       <= fin_sent_d;
      ack_sent_valid_q <= ack_sent_valid_d;
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_valid_q   <= 1'b0;
      inj_session_q <= '0;
      inj_sel_q     <= '0;
      inj_kind_q    <= INJ_ABORT;
      rr_q          <= '0;
    end else begin
      inj_valid_q   <= inj_valid_d;
      inj_session_q <= inj_session_d;
      inj_sel_q     <= inj_sel_d;
      inj_kind_q    <= inj_kind_d;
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
      verdict_q.valid <= rx_write && fetch_q.hdr.has_payload;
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
    // A resent FIN follows the segments of its go-back
    assign fin_owed = (fields_q[s].close_pending && data_state &&
        snd_nxt_q[s] == tail_q[s] && !spec_busy_i[s] && !ing_open_i[s]) ||
        (fin_unacked(fields_q[s].state, fin_sent_q[s]) && req_q[s].fin != done_q[s].fin &&
         !rtx_busy_i[s]);
    // The FIN's note ends probing before its injection moves the state
    assign probe_owed = data_state && snd_nxt_q[s] == fields_q[s].snd_una &&
        req_q[s].probe != done_q[s].probe;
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
  `YL_ASSERT(a_fetch_current,
             rx_write |-> fetch_q.ctx.fields == fields_q[write_session] || open_hit[write_session],
             clk_i, rst_ni)
  `YL_ASSERT(
      a_fin_note_in_place,
      note_fin |-> tx_note_i.seq + seq_t'(fin_sent_q[note_session]) == snd_nxt_q[note_session],
      clk_i, rst_ni)
  `YL_ASSERT(
      a_syn_note_iss,
      note_syn && fields_q[note_session].state != TCP_CLOSED |-> tx_note_i.seq == sess_cfg_i[note_session].iss,
      clk_i, rst_ni)

`ifndef SYNTHESIS
  // Sessions with a control frame taken and not yet noted
  logic [NumSessions-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (tx_note_i.valid && tx_note_i.cls == CLS_CTRL && note_sel[s]) taken_q[s] <= 1'b0;
        if (take_hit[s]) taken_q[s] <= 1'b1;
      end
    end
  end

  `YL_ASSERT(a_control_note_taken,
             tx_note_i.valid && tx_note_i.cls == CLS_CTRL |-> taken_q[note_session], clk_i, rst_ni)
`endif

  `YL_ASSERT(a_header_select, hdr_valid_q |-> hdr_sel_q == NumSessions'(1) << hdr_q.session, clk_i,
             rst_ni)
  `YL_ASSERT(a_fetch_select, pre_valid_q || late_valid_q |-> fetch_sel_q == NumSessions'(1) << write_session,
             clk_i, rst_ni)
  `YL_ASSERT(a_inj_select, inj_valid_q |-> inj_sel_q == NumSessions'(1) << inj_session_q, clk_i,
             rst_ni)
  `YL_ASSERT_KNOWN(a_event_known, {verdict_o.valid, ack_note_o.valid, kill_o.valid, evt_o.valid},
                   clk_i, rst_ni)

endmodule
