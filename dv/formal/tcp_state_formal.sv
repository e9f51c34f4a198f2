// Session state proof wrapper, two sessions

module tcp_state_formal
  import yl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input global_cfg_t              cfg_i,
    input seq_t                     iss_0_i,
    input seq_t                     iss_1_i,
    input logic        [      15:0] mss_0_i,
    input logic        [      15:0] mss_1_i,
    input cmd_t                     cmd_i,
    input logic                     rx_hdr_valid_i,
    input rx_event_t                rx_hdr_i,
    input logic                     rx_evt_valid_i,
    input rx_event_t                rx_evt_i,
    input commit_t                  ord_commit_i,
    input commit_t                  spec_commit_i,
    input tx_note_t                 tx_note_i,
    input tx_take_t                 tx_take_i,
    input tmr_evt_t                 tmr_evt_i,
    input logic        [       1:0] unsent_valid_i,
    input len_t                     unsent_len_0_i,
    input len_t                     unsent_len_1_i,
    input logic        [       1:0] spec_busy_i,
    input logic        [       1:0] ing_open_i,
    input logic        [       1:0] rtx_busy_i,
    input logic        [       1:0] back_done_i,
    input refusal_t                 wnd_refusal_i
);

  localparam int unsigned NumSessions = 2;
  localparam int unsigned BankBytes = BANK_BYTES;

  tcp_cfg_t               sess_cfg     [NumSessions];
  len_t                   unsent_len   [NumSessions];
  sess_status_t           status       [NumSessions];
  rx_verdict_t            verdict;
  logic [NumSessions-1:0] data_req;
  logic [NumSessions-1:0] ctl_req;
  ctl_kind_e              ctl_kind     [NumSessions];
  logic [NumSessions-1:0] rst_answer;
  logic [NumSessions-1:0] wnd_refused;
  seq_t                   rst_seq      [NumSessions];
  ack_note_t              ack_note;
  kill_t                  kill;
  evt_t                   evt;

  always_comb begin
    sess_cfg[0]     = '0;
    sess_cfg[1]     = '0;
    sess_cfg[0].iss = iss_0_i;
    sess_cfg[1].iss = iss_1_i;
    sess_cfg[0].mss = mss_0_i;
    sess_cfg[1].mss = mss_1_i;
  end

  assign unsent_len[0] = unsent_len_0_i;
  assign unsent_len[1] = unsent_len_1_i;

  yl_tcp_state #(
      .NumSessions(NumSessions)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .sess_cfg_i    (sess_cfg),
      .cmd_i         (cmd_i),
      .rx_hint_i     ('0),
      .rx_hdr_valid_i(rx_hdr_valid_i),
      .rx_hdr_i      (rx_hdr_i),
      .rx_evt_valid_i(rx_evt_valid_i),
      .rx_evt_i      (rx_evt_i),
      .verdict_o     (verdict),
      .ord_commit_i  (ord_commit_i),
      .spec_commit_i (spec_commit_i),
      .tx_note_i     (tx_note_i),
      .tx_take_i     (tx_take_i),
      .tmr_evt_i     (tmr_evt_i),
      .unsent_valid_i(unsent_valid_i),
      .unsent_len_i  (unsent_len),
      .spec_busy_i   (spec_busy_i),
      .ing_open_i    (ing_open_i),
      .rtx_busy_i    (rtx_busy_i),
      .back_done_i   (back_done_i),
      .wnd_refusal_i (wnd_refusal_i),
      .status_o      (status),
      .data_req_o    (data_req),
      .ctl_req_o     (ctl_req),
      .ctl_kind_o    (ctl_kind),
      .rst_answer_o  (rst_answer),
      .rst_seq_o     (rst_seq),
      .wnd_refused_o (wnd_refused),
      .ack_note_o    (ack_note),
      .kill_o        (kill),
      .evt_o         (evt)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Decode the inputs per session
  logic [NumSessions-1:0] open_now;
  logic [NumSessions-1:0] ord_now;
  logic [NumSessions-1:0] spec_now;
  logic [NumSessions-1:0] note_now;
  logic [NumSessions-1:0] evt_now;
  logic                   note_live;
  logic                   note_data;
  logic                   note_syn;
  logic                   note_fin;

  assign note_live = tx_note_i.valid && !tx_note_i.aborted;
  assign note_data = note_live && tx_note_i.cls == CLS_DATA;
  assign note_syn  = note_live && tx_note_i.cls == CLS_CTRL && tx_note_i.kind == CTL_SYN;
  assign note_fin  = note_live && tx_note_i.cls == CLS_CTRL && tx_note_i.kind == CTL_FIN;

  for (genvar s = 0; s < NumSessions; s++) begin : g_decode
    assign open_now[s] = cmd_i.valid && cmd_i.op == CMD_OPEN && cmd_i.session == session_t'(s);
    assign ord_now[s]  = ord_commit_i.valid && ord_commit_i.session == session_t'(s);
    assign spec_now[s] = spec_commit_i.valid && spec_commit_i.session == session_t'(s);
    assign note_now[s] = tx_note_i.valid && tx_note_i.session == session_t'(s);
    assign evt_now[s]  = rx_evt_valid_i && rx_evt_i.session == session_t'(s);
  end

  // Shadow of the send stream: committed bytes not yet sent, SYN and FIN sent since OPEN
  logic [     FREE_W-1:0] unsent_q     [NumSessions];
  logic [NumSessions-1:0] opened_q;
  seq_t                   open_iss_q   [NumSessions];
  logic [NumSessions-1:0] syn_sent_q;
  logic [NumSessions-1:0] fin_sent_q;
  logic [NumSessions-1:0] synced_q;
  logic [NumSessions-1:0] synced;
  logic                   hdr_pending_q;
  rx_event_t              hdr_q;
  logic                   evt_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opened_q      <= '0;
      syn_sent_q    <= '0;
      fin_sent_q    <= '0;
      synced_q      <= '0;
      hdr_pending_q <= 1'b0;
      hdr_q         <= '0;
      evt_prev_q    <= 1'b0;
      for (int s = 0; s < NumSessions; s++) begin
        unsent_q[s]   <= '0;
        open_iss_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (open_now[s]) begin
          opened_q[s]   <= 1'b1;
          open_iss_q[s] <= sess_cfg[s].iss;
          unsent_q[s]   <= '0;
          syn_sent_q[s] <= 1'b0;
          fin_sent_q[s] <= 1'b0;
          synced_q[s]   <= 1'b0;
        end else begin
          unsent_q[s] <= unsent_q[s] + (ord_now[s] ? FREE_W'(ord_commit_i.len) : '0)
              - (note_data && note_now[s] ? FREE_W'(tx_note_i.len) : '0);
          if (note_syn && note_now[s]) syn_sent_q[s] <= 1'b1;
          if (note_fin && note_now[s]) fin_sent_q[s] <= 1'b1;
          if (synced[s]) synced_q[s] <= 1'b1;
        end
      end
      if (rx_hdr_valid_i) begin
        hdr_pending_q <= 1'b1;
        hdr_q         <= rx_hdr_i;
      end else if (rx_evt_valid_i) begin
        hdr_pending_q <= 1'b0;
      end
      evt_prev_q <= rx_evt_valid_i;
    end
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_synced
    assign synced[s] = synced_q[s] || (opened_q[s] && !(status[s].state inside {TCP_CLOSED,
                                                                                TCP_SYN_SENT}));
  end

  // Neighbours of the unit
  always_comb begin
    if (rst_ni) begin
      assume (!(cmd_i.valid && cmd_i.session >= session_t'(NumSessions)));
      assume (!(rx_hdr_valid_i && rx_hdr_i.session >= session_t'(NumSessions)));
      assume (!(ord_commit_i.valid && ord_commit_i.session >= session_t'(NumSessions)));
      assume (!(spec_commit_i.valid && spec_commit_i.session >= session_t'(NumSessions)));
      assume (!(tx_note_i.valid && tx_note_i.session >= session_t'(NumSessions)));
      assume (!(tx_take_i.valid && tx_take_i.session >= session_t'(NumSessions)));
      assume (!(tmr_evt_i.valid && tmr_evt_i.session >= session_t'(NumSessions)));
      assume (!(wnd_refusal_i.valid && wnd_refusal_i.session >= session_t'(NumSessions)));

      // Every event follows its own header, and events come at least two cycles apart,
      // because the shortest frame takes eight
      assume (!(rx_hdr_valid_i && hdr_pending_q && !rx_evt_valid_i));
      assume (!(rx_evt_valid_i && !hdr_pending_q));
      assume (!(rx_evt_valid_i && evt_prev_q));
      if (rx_evt_valid_i) begin
        assume (rx_evt_i.session == hdr_q.session);
        assume (rx_evt_i.has_payload == hdr_q.has_payload);
        assume (rx_evt_i.flags == hdr_q.flags);
        assume (rx_evt_i.seq == hdr_q.seq);
        assume (rx_evt_i.ack == hdr_q.ack);
        assume (rx_evt_i.wnd == hdr_q.wnd);
        assume (rx_evt_i.payload_len == hdr_q.payload_len);
        assume (rx_evt_i.mss_valid == hdr_q.mss_valid);
        assume (rx_evt_i.mss == hdr_q.mss);
        assume (rx_evt_i.wscale_valid == hdr_q.wscale_valid);
        assume (rx_evt_i.wscale == hdr_q.wscale);
      end

      // One commit per session and cycle
      assume (!(ord_commit_i.valid && spec_commit_i.valid
                && ord_commit_i.session == spec_commit_i.session));

      for (int s = 0; s < NumSessions; s++) begin
        // An OPEN finds the session closed and idle
        if (open_now[s]) begin
          assume (status[s].state == TCP_CLOSED);
          assume (!ord_now[s] && !spec_now[s] && !note_now[s]);
        end

        // Nothing is sent before the first OPEN
        if (!opened_q[s]) assume (!note_now[s]);

        // A commit starts at the tail and fits in the bank, once the session is synchronized
        if (ord_now[s] || spec_now[s]) begin
          assume (synced[s] && syn_sent_q[s] && !fin_sent_q[s]);
        end
        if (ord_now[s]) begin
          assume (ord_commit_i.seq == status[s].commit_tail);
          assume (ord_commit_i.len != '0);
          assume (ord_commit_i.len <= len_t'(BankBytes));
          assume (seq_t'(unsent_q[s]) + seq_t'(ord_commit_i.len) <= seq_t'(BankBytes));
`ifdef ACK_CHECK
          assume (status[s].commit_tail - status[s].snd_una + seq_t'(ord_commit_i.len)
                  <= seq_t'(BankBytes));
`endif
        end

        // The speculative commit comes with its own note and only with nothing unsent
        if (spec_now[s]) begin
          assume (spec_commit_i.seq == status[s].commit_tail);
          assume (spec_commit_i.len != '0);
          assume (spec_commit_i.len <= len_t'(TEMPLATE_BYTES));
          assume (seq_t'(unsent_q[s]) + seq_t'(spec_commit_i.len) <= seq_t'(BankBytes));
`ifdef ACK_CHECK
          assume (status[s].commit_tail - status[s].snd_una + seq_t'(spec_commit_i.len)
                  <= seq_t'(BankBytes));
`endif
          assume (unsent_q[s] == '0);
          assume (note_live && tx_note_i.cls == CLS_SPEC && tx_note_i.session == session_t'(s));
          assume (tx_note_i.seq == spec_commit_i.seq && tx_note_i.len == spec_commit_i.len);
        end

        // Data leaves in order, in whole committed segments
        if (note_data && note_now[s]) begin
          assume (tx_note_i.seq == status[s].snd_nxt);
          assume (tx_note_i.len != '0);
          assume (FREE_W'(tx_note_i.len) <= unsent_q[s]);
          assume (tx_note_i.len <= len_t'(BankBytes));
        end

        // Every SYN carries the ISS, the first one before any data, and the FIN follows all data
        if (note_syn && note_now[s]) begin
          assume (tx_note_i.seq == open_iss_q[s] && (syn_sent_q[s] || !synced[s]));
        end
        if (note_fin && note_now[s]) begin
          assume ((tx_note_i.seq == status[s].snd_nxt && !fin_sent_q[s] && unsent_q[s] == '0
                   && synced[s] && syn_sent_q[s])
                  || (tx_note_i.seq + seq_t'(1) == status[s].snd_nxt && fin_sent_q[s]));
        end
      end
    end
  end

  // Values of the previous cycle
  sess_status_t           status_q     [NumSessions];
  logic [NumSessions-1:0] open_q;
  seq_t                   iss_q        [NumSessions];
  logic [NumSessions-1:0] commit_q;
  seq_t                   commit_len_q [NumSessions];
  logic [NumSessions-1:0] note_move_q;
  seq_t                   note_end_q;
  logic [NumSessions-1:0] beyond_q;
  logic [NumSessions-1:0] beyond_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      commit_q     <= '0;
      note_move_q  <= '0;
      note_end_q   <= '0;
      beyond_q     <= '0;
      beyond_old_q <= '0;
      for (int s = 0; s < NumSessions; s++) begin
        status_q[s]     <= '0;
        iss_q[s]        <= '0;
        commit_len_q[s] <= '0;
      end
    end else begin
      open_q       <= open_now;
      note_end_q   <= tx_note_i.seq + (note_data || tx_note_i.cls == CLS_SPEC ?
          seq_t'(tx_note_i.len) : seq_t'(1));
      beyond_old_q <= beyond_q;
      for (int s = 0; s < NumSessions; s++) begin
        status_q[s]     <= status[s];
        iss_q[s]        <= sess_cfg[s].iss;
        commit_q[s]     <= ord_now[s] || spec_now[s];
        commit_len_q[s] <= seq_t'(ord_now[s] ? ord_commit_i.len : spec_commit_i.len);
        note_move_q[s]  <= note_now[s] && (note_data || (note_syn && !syn_sent_q[s]) ||
            (note_fin && !fin_sent_q[s]) || spec_now[s]);
        beyond_q[s]     <= evt_now[s] && seq_lt(open_now[s] ? sess_cfg[s].iss : status[s].snd_nxt,
                                                rx_evt_i.ack);
      end
    end
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_check
    seq_t tail;
    seq_t tail_q;
    seq_t nxt;

    assign tail   = status[s].commit_tail;
    assign tail_q = status_q[s].commit_tail;
    assign nxt    = status[s].snd_nxt;

    always_comb begin
      if (rst_ni) begin
`ifdef SEQ_SPACE
        // The commit tail moves only on a commit, by its length, or to ISS + 1 on an OPEN
        if (open_q[s]) assert (tail == iss_q[s] + seq_t'(1));
        else if (commit_q[s]) assert (tail == tail_q + commit_len_q[s]);
        else assert (tail == tail_q);

        // snd_nxt moves only on a send note, and never past the commit tail but for the FIN
        if (open_q[s]) assert (nxt == iss_q[s]);
        else if (note_move_q[s]) assert (nxt == note_end_q);
        else assert (nxt == status_q[s].snd_nxt);
        assert (seq_le(nxt, tail + seq_t'(fin_sent_q[s])));
        if (opened_q[s]) begin
          assert (tail + seq_t'(fin_sent_q[s]) - nxt
                  == seq_t'(unsent_q[s]) + seq_t'(!syn_sent_q[s]));
        end

        // The SYN takes the ISS before any data
        if (opened_q[s] && !synced[s]) begin
          assert (nxt == open_iss_q[s] + seq_t'(syn_sent_q[s]));
          assert (tail == open_iss_q[s] + seq_t'(1));
          assert (!fin_sent_q[s] && unsent_q[s] == '0);
        end
`else
        // Take what the sequence space proof shows
        assume (seq_le(nxt, tail + seq_t'(fin_sent_q[s])));
        if (opened_q[s]) begin
          assume (tail + seq_t'(fin_sent_q[s]) - nxt
                  == seq_t'(unsent_q[s]) + seq_t'(!syn_sent_q[s]));
        end
        if (opened_q[s] && !synced[s]) begin
          assume (nxt == open_iss_q[s] + seq_t'(syn_sent_q[s]));
          assume (tail == open_iss_q[s] + seq_t'(1));
          assume (!fin_sent_q[s] && unsent_q[s] == '0);
        end

        // snd_una stays at or below snd_nxt
        assert (seq_le(status[s].snd_una, nxt));

        // An ACK beyond snd_nxt moves neither snd_una nor the window
        if (!open_q[s] && (beyond_q[s] || beyond_old_q[s])) begin
          assert (status[s].snd_una == status_q[s].snd_una);
          assert (status[s].snd_wnd == status_q[s].snd_wnd);
        end

        // The unacknowledged bytes fit the bank, and snd_una sits at the ISS until the SYN-ACK
        if (opened_q[s] && !synced[s]) assert (status[s].snd_una == open_iss_q[s]);
        if (opened_q[s] && synced[s]) assert (syn_sent_q[s]);
        assert (nxt - status[s].snd_una <= seq_t'(BankBytes + 1));
        assert (tail - status[s].snd_una <= seq_t'(BankBytes) || nxt == status[s].snd_una);
`endif
      end
    end
  end

  // Strengthen the induction with the state inside the unit
  seq_t fetch_nxt_minus_ack;

  assign fetch_nxt_minus_ack = u_dut.fetch_q.ctx.snd_nxt - u_dut.fetch_q.hdr.ack;

  always_comb begin
    if (rst_ni) begin
`ifdef ACK_CHECK
      assert (u_dut.hdr_valid_q == hdr_pending_q);
      if (hdr_pending_q) begin
        assert (u_dut.hdr_q == hdr_q);
        assert (u_dut.hdr_sel_q == NumSessions'(1) << hdr_q.session);
      end

      // A fetch waiting for its write holds the current fields of its session
      assert (!(u_dut.pre_valid_q && u_dut.late_valid_q));
      if (u_dut.late_valid_q) assert (evt_prev_q);
      if (beyond_q != '0) assert (evt_prev_q);
      if (beyond_old_q != '0) assert (!evt_prev_q);
      if (u_dut.late_valid_q) begin
        assert (beyond_q[u_dut.fetch_q.hdr.session] == fetch_nxt_minus_ack[31]);
      end
      if (u_dut.pre_valid_q) begin
        assert (hdr_pending_q && u_dut.fetch_q.hdr.session == hdr_q.session);
        assert (u_dut.fetch_q.hdr.ack == hdr_q.ack);
      end
      if (u_dut.pre_valid_q || u_dut.late_valid_q) begin
        assert (u_dut.fetch_q.hdr.session < session_t'(NumSessions));
        assert (u_dut.fetch_sel_q == NumSessions'(1) << u_dut.fetch_q.hdr.session);
        assert (u_dut.fetch_q.ctx.fields == u_dut.fields_q[u_dut.fetch_q.hdr.session]);
        if (u_dut.fetch_q.ctx.fin_sent) assert (u_dut.fin_sent_q[u_dut.fetch_q.hdr.session]);
        assert (u_dut.fetch_q.ctx.snd_nxt - u_dut.fetch_q.ctx.fields.snd_una
                <= u_dut.snd_nxt_q[u_dut.fetch_q.hdr.session] - u_dut.fetch_q.ctx.fields.snd_una);
      end
      assert (u_dut.inj_session_q < session_t'(NumSessions));
      assert (u_dut.rr_q < session_t'(NumSessions));
      if (hdr_pending_q) assert (hdr_q.session < session_t'(NumSessions));
      if (u_dut.inj_valid_q) assert (u_dut.inj_sel_q == NumSessions'(1) << u_dut.inj_session_q);
`endif

      for (int s = 0; s < NumSessions; s++) begin
        assert (u_dut.fin_sent_q[s] == fin_sent_q[s]);
        assert (u_dut.syn_sent_q[s] == syn_sent_q[s]);
        assert (unsent_q[s] <= FREE_W'(BankBytes));
        if (!opened_q[s]) begin
          assert (status[s].commit_tail == '0 && status[s].snd_nxt == '0);
          assert (!syn_sent_q[s] && !synced_q[s]);
        end
`ifdef ACK_CHECK
        assert (status[s].state <= TCP_LAST_ACK);
        if (status[s].state inside {TCP_FIN_WAIT_1, TCP_FIN_WAIT_2, TCP_CLOSING, TCP_TIME_WAIT,
                                    TCP_LAST_ACK}) begin
          assert (fin_sent_q[s]);
        end
        if (synced_q[s]) assert (status[s].state != TCP_SYN_SENT);
        if (!opened_q[s]) assert (u_dut.fields_q[s] == '0);
`endif
      end
    end
  end


  logic unused;
  assign unused = ^{verdict, data_req, ctl_req, rst_answer, wnd_refused, ack_note, kill, evt};

  for (genvar s = 0; s < NumSessions; s++) begin : g_unused
    logic unused_session;
    assign unused_session = ^{ctl_kind[s], rst_seq[s]};
  end

endmodule
