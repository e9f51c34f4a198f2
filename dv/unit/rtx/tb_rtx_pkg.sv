// Retransmit buffer testbench classes

package tb_rtx_pkg;
  import yl_pkg::*;

  // A record counts as reclaimed once it has been acknowledged this long
  localparam longint RECLAIM_BOUND = 1500;
  localparam longint WATCHDOG = 400000;

  class tb_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned n);
      return next() % n;
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Steps of the reference retransmit walk
  typedef enum int {
    WALK_IDLE,
    WALK_FETCH,
    WALK_LATCH,
    WALK_CHECK,
    WALK_OFFER
  } walk_step_e;

  // How a walk or a waiting go-back ended, the first four with a report on back_done_o
  typedef enum int {
    END_SKIP,
    END_LAST_POP,
    END_LAST_ACKED,
    END_LAST_WITHDRAWN,
    END_EARLY,
    END_VOID,
    END_STOP,
    END_FAST,
    END_KINDS
  } walk_end_e;

  class tb_record;
    seq_t        seq;
    int unsigned len;
    csum_t       sum;
    bit          sent;
    longint      acked_at;
    int          index;

    function new(seq_t seq, int unsigned len, csum_t sum, bit sent, int index);
      this.seq = seq;
      this.len = len;
      this.sum = sum;
      this.sent = sent;
      this.acked_at = -1;
      this.index = index;
    endfunction

    function seq_t end_seq();
      return seq + seq_t'(len);
    endfunction

    function bit holds(seq_t offset);
      seq_t gap;
      gap = (offset - seq) & 32'hFFF;
      return gap < len;
    endfunction
  endclass

  // Byte-exact bank contents and the segment list of every session
  class tb_model;
    byte unsigned        mem  [NUM_SESSIONS] [BANK_BYTES];
    bit                  known[NUM_SESSIONS] [BANK_BYTES];
    tb_record            recs [NUM_SESSIONS] [         $];
    seq_t                tail [NUM_SESSIONS];
    seq_t                una  [NUM_SESSIONS];
    seq_t                nxt  [NUM_SESSIONS];
    tcp_state_e          state[NUM_SESSIONS];
    logic         [31:0] wnd  [NUM_SESSIONS];
    int                  count[NUM_SESSIONS];

    function new();
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        for (int a = 0; a < BANK_BYTES; a++) known[s][a] = 1'b0;
        tail[s]  = '0;
        una[s]   = '0;
        nxt[s]   = '0;
        state[s] = TCP_ESTABLISHED;
        wnd[s]   = '1;
        count[s] = 0;
      end
    endfunction

    function void open(int s, seq_t start);
      recs[s].delete();
      tail[s]  = start;
      una[s]   = start;
      nxt[s]   = start;
      count[s] = 0;
    endfunction

    function void put(int s, seq_t seq, byte unsigned value);
      mem[s][seq[11:0]]   = value;
      known[s][seq[11:0]] = 1'b1;
    endfunction

    // The rest of the line after a stream end is written with stale bytes
    function void close_stream(int s, seq_t end_seq);
      seq_t pos;
      pos = end_seq;
      while (pos[3:0] != 4'd0) begin
        known[s][pos[11:0]] = 1'b0;
        pos++;
      end
    endfunction

    function tb_record commit(int s, int unsigned len, csum_t sum, bit sent);
      tb_record rec;
      rec = new(tail[s], len, sum, sent, count[s]);
      count[s]++;
      recs[s].push_back(rec);
      tail[s] += seq_t'(len);
      if (sent) nxt[s] = tail[s];
      return rec;
    endfunction

    function tb_record first_unsent(int s);
      foreach (recs[s][i]) begin
        if (!recs[s][i].sent) return recs[s][i];
      end
      return null;
    endfunction

    function int unsent_count(int s);
      int count;
      count = 0;
      foreach (recs[s][i]) if (!recs[s][i].sent) count++;
      return count;
    endfunction

    function void ack(int s, seq_t value, longint now);
      una[s] = value;
      foreach (recs[s][i]) begin
        if (recs[s][i].acked_at < 0 && $signed(value - recs[s][i].end_seq()) >= 0) begin
          recs[s][i].acked_at = now;
        end
      end
    endfunction

    // Record by its ring index counted from the OPEN
    function tb_record at_index(int s, int index);
      foreach (recs[s][i]) begin
        if (recs[s][i].index == index) return recs[s][i];
      end
      return null;
    endfunction

    // Bytes that a retransmission may still need, or the segment being sent
    function bit needed(int s, seq_t offset, tb_record sending);
      foreach (recs[s][i]) begin
        tb_record rec;
        rec = recs[s][i];
        if (rec.acked_at >= 0 && rec != sending) continue;
        if (!rec.sent && rec != sending) continue;
        if (rec.holds(offset)) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  class tb_env;
    virtual tb_rtx_if vif;
    tb_rng            rng;
    tb_model          model;
    string            test;
    longint           now;
    longint           run_cycles;
    int               checks;

    // Ingress state
    bit               ing_random;
    int unsigned      ing_rate;
    int unsigned      ing_bubble;
    int unsigned      len_min;
    int unsigned      len_max;
    int               ing_job_session     [           $];
    int unsigned      ing_job_len         [           $];
    bit               pkt_active;
    int               pkt_session;
    byte unsigned     pkt_bytes           [           $];
    int unsigned      pkt_pos;
    seq_t             pkt_seq;
    bit               pkt_presented;
    longint           ing_stall;
    longint           ing_stall_max;
    longint           ing_beats;
    longint           ing_bytes;
    longint           ing_first_cycle;
    longint           ing_last_cycle;
    int               last_commit_session;

    // Capture state
    bit               cap_random;
    int unsigned      cap_rate;
    int               cap_job_session     [           $];
    int unsigned      cap_job_len         [           $];
    bit               cap_active;
    int               cap_session;
    byte unsigned     cap_bytes           [           $];
    int unsigned      cap_pos;
    seq_t             cap_seq;
    int unsigned      cap_lane;
    int               cap_stop_at;
    int               cap_wait;
    int               cap_gap;
    bit               cap_commit_due;
    longint           cap_streams;
    longint           cap_aborts;
    int               cap_force_stop;
    bit               cap_note;
    bit               spec_note_due;
    bit               tick_once;
    bit               tick_at_commit;
    longint           spec_commit_at;
    bit               spec_commit_busy;

    // Transmit state
    bit               tx_auto;
    bit               rtx_random;
    int               tx_session;
    tb_record         tx_rec;
    int unsigned      tx_line;
    int unsigned      tx_lines;
    bit               tx_note_due;
    int               tx_dropped_session;
    longint           tx_frames;
    longint           rd_count;
    longint           rd_collisions;
    longint           rd_stall;
    bit               rd_sent;
    bit               rd_is_tx;
    bit               rd_is_rtx;
    longint           rd_stall_max;
    bit               rd_wait;
    byte unsigned     rd_expect           [  LINE_BYTES];
    bit               rd_check            [  LINE_BYTES];
    int               rd_session;
    int unsigned      rd_line;
    int               load_session;
    int unsigned      load_pos;

    // Timers and the retransmit port
    bit               timers_on;
    int unsigned      tick_period;
    longint           ticks;
    bit               dup_random;
    bit               withdraw_random;
    bit               t_run               [NUM_SESSIONS];
    bit               t_wait              [NUM_SESSIONS];
    bit               t_probe             [NUM_SESSIONS];
    int unsigned      t_probe_rto         [NUM_SESSIONS];
    bit               t_limit             [NUM_SESSIONS];
    bit               t_in_wait           [NUM_SESSIONS];
    int unsigned      t_count             [NUM_SESSIONS];
    int unsigned      t_rto               [NUM_SESSIONS];
    int unsigned      t_backoff           [NUM_SESSIONS];
    longint           exp_tmr             [NUM_SESSIONS] [4];
    longint           exp_cause           [NUM_SESSIONS] [2];
    longint           late_tmr            [NUM_SESSIONS] [4];
    longint           late_cause          [NUM_SESSIONS] [2];
    longint           late_at             [NUM_SESSIONS];
    longint           last_busy           [NUM_SESSIONS];
    longint           fired_at            [NUM_SESSIONS];
    int               walks_due           [NUM_SESSIONS];
    bit               ack_advanced        [NUM_SESSIONS];
    bit               dup_now             [NUM_SESSIONS];
    bit               wait_now            [NUM_SESSIONS];
    bit               refused             [NUM_SESSIONS];
    bit               rtx_hold;
    bit               rtx_note_hold;
    bit               rtx_pop_now;
    longint           withdrawn_at;
    tb_record         guard_rec           [NUM_SESSIONS];
    longint           guard_until         [NUM_SESSIONS];
    tx_desc_t         rtx_offer_prev;
    bit               rtx_offer_seen;
    int               rtx_session;
    tb_record         rtx_rec;
    int unsigned      rtx_line;
    int unsigned      rtx_lines;
    bit               rtx_note_due;
    bit               rtx_withdraw_due;
    int               rtx_wait;
    tx_desc_t         rtx_log             [           $];
    longint           pop_log             [           $];
    longint           rtx_frames;
    longint           tmr_events;
    longint           rtx_events;

    // Reference walk engine and its end reports
    bit               w_back              [NUM_SESSIONS];
    bit               w_fast              [NUM_SESSIONS];
    bit               w_wire              [NUM_SESSIONS];
    bit               w_done              [NUM_SESSIONS];
    int               w_head              [NUM_SESSIONS];
    int               w_sent              [NUM_SESSIONS];
    bit               fire_now            [NUM_SESSIONS];
    int               w_spec_session;
    walk_step_e       w_step;
    int               w_session;
    int               w_index;
    int               w_end;
    bit               w_fast_walk;
    bit               w_popped;
    bit               w_granted;
    int               w_ptr;
    tb_record         w_rec;
    longint           end_count           [   END_KINDS];
    longint           pulses              [NUM_SESSIONS];
    longint           pulse_log           [NUM_SESSIONS] [$];
    longint           report_base         [NUM_SESSIONS];
    longint           ack_at              [NUM_SESSIONS];
    bit               in_drive;
    int               open_due_session;

    // Acknowledgements and OPEN
    int               note_session        [           $];
    seq_t             note_value          [           $];
    bit               note_dup            [           $];
    bit               note_wait           [           $];
    bit               ack_random;
    int unsigned      ack_rate;
    bit               open_random;
    int               opened_session;
    longint           opened_at           [NUM_SESSIONS];
    bit               synced              [NUM_SESSIONS];
    int               last_cap_session;
    longint           opens;

    function new(virtual tb_rtx_if vif);
      int unsigned seed;
      this.vif = vif;
      vif.wnd_refused = '0;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test)) test = "random";
      if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
      rng = new(seed);
      model = new();
      now = 0;
      checks = 0;
      pkt_active = 0;
      cap_active = 0;
      cap_commit_due = 0;
      tx_session = -1;
      tx_note_due = 0;
      tx_dropped_session = -1;
      rd_sent = 0;
      rd_wait = 0;
      rd_is_tx = 0;
      rd_stall_max = 0;
      load_session = -1;
      load_pos = 0;
      cap_gap = 0;
      opened_session = -1;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        opened_at[s] = -100;
        synced[s] = 1'b0;
      end
      last_cap_session = -1;
      timers_on = 0;
      tick_period = 0;
      ticks = 0;
      dup_random = 0;
      withdraw_random = 0;
      rtx_offer_seen = 0;
      rtx_hold = 0;
      rtx_note_hold = 0;
      rtx_pop_now = 0;
      withdrawn_at = -1;
      rtx_session = -1;
      rtx_note_due = 0;
      rtx_withdraw_due = 0;
      rtx_wait = 0;
      rtx_frames = 0;
      tmr_events = 0;
      rtx_events = 0;
      w_spec_session = -1;
      w_step = WALK_IDLE;
      w_session = 0;
      w_index = 0;
      w_end = 0;
      w_fast_walk = 0;
      w_popped = 0;
      w_granted = 0;
      w_ptr = 0;
      w_rec = null;
      in_drive = 0;
      open_due_session = -1;
      for (int k = 0; k < END_KINDS; k++) end_count[k] = 0;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        w_back[s]      = 0;
        w_fast[s]      = 0;
        w_wire[s]      = 0;
        w_done[s]      = 0;
        w_head[s]      = 0;
        w_sent[s]      = 0;
        fire_now[s]    = 0;
        pulses[s]      = 0;
        report_base[s] = 0;
        ack_at[s]      = -1;
        fired_at[s]    = -1;
        late_at[s]     = -1;
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        timer_clear(s);
        last_busy[s] = -1;
        walks_due[s] = 0;
        guard_rec[s] = null;
        guard_until[s] = -1;
        ack_advanced[s] = 0;
        dup_now[s] = 0;
        wait_now[s] = 0;
      end
      last_commit_session = -1;
      ing_random = 0;
      cap_random = 0;
      tx_auto = 1;
      rtx_random = 0;
      ack_random = 0;
      open_random = 0;
      ing_rate = 30;
      ing_bubble = 10;
      cap_rate = 2;
      ack_rate = 5;
      len_min = 1;
      len_max = 400;
      ing_stall = 0;
      ing_stall_max = 0;
      ing_beats = 0;
      ing_bytes = 0;
      ing_first_cycle = -1;
      ing_last_cycle = 0;
      cap_streams = 0;
      cap_aborts = 0;
      cap_force_stop = -1;
      cap_note = 0;
      spec_note_due = 0;
      tick_once = 0;
      tick_at_commit = 0;
      spec_commit_at = -1;
      spec_commit_busy = 0;
      tx_frames = 0;
      rd_count = 0;
      rd_collisions = 0;
      rd_stall = 0;
      opens = 0;
      $display("[%0t] tb_rtx: test %s, seed %0d", $time, test, seed);
    endfunction

    function void fail(string msg);
      $display("TEST FAILED: %s (cycle %0d)", msg, now);
      $fatal(1, "tb_rtx: %s", msg);
    endfunction

    // Put every input at rest
    function void idle_inputs();
      vif.tick = 1'b0;
      vif.cmd = '0;
      vif.ord_commit = '0;
      vif.spec_commit = '0;
      vif.tx_note = '0;
      vif.ack_note = '0;
      vif.bank_rd_valid = 1'b0;
      vif.bank_rd = '0;
      vif.cap_wr = '0;
      vif.rtx_req_pop = 1'b0;
      vif.rtx_withdrawn = 1'b0;
      vif.rtx_withdrawn_session = '0;
    endfunction

    function void drive_status();
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        sess_status_t st;
        st = '0;
        st.state = model.state[s];
        st.snd_una = model.una[s];
        st.snd_wnd = model.wnd[s];
        st.snd_nxt = model.nxt[s];
        st.commit_tail = model.tail[s];
        st.eff_mss = 16'd1460;
        vif.status[s] = st;
        vif.wnd_refused[s] = refused[s];
      end
    endfunction

    task automatic reset();
      vif.rst_n = 1'b0;
      vif.ing_valid = 1'b0;
      vif.ing = '0;
      idle_inputs();
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        model.open(s, rng.next());
      end
      drive_status();
      repeat (5) @(negedge vif.clk);
      if (vif.ing_ready !== 1'b0 || vif.bank_rd_ready !== 1'b0) fail("ready high in reset");
      vif.rst_n = 1'b1;
      @(negedge vif.clk);

      open_all();
      $display("[%0t] reset done, %0d sessions opened", $time, NUM_SESSIONS);
    endtask

    // Open every session so the free space follows the chosen tails
    task automatic open_all();
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (!synced[s]) begin
          cycle();
          if (!session_busy(s)) open_session(s, rng.next());
          else s--;
        end
      end
      repeat (3) cycle();
    endtask

    // Check published state against the model
    function void observe();
      // Read data returns the cycle after the request
      if (vif.bank_rd_data_valid !== rd_wait) fail("bank read data valid out of step");
      if (rd_wait) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (rd_check[b] && vif.bank_rd_data[b*8+:8] !== rd_expect[b]) begin
            fail($sformatf(
                 "session %0d line %0d byte %0d read %02x expected %02x",
                 rd_session,
                 rd_line,
                 b,
                 vif.bank_rd_data[b*8+:8],
                 rd_expect[b]
                 ));
          end
        end
        checks++;
      end
      rd_wait = 0;

      // The cached segment drops the cycle after its note
      if (tx_dropped_session >= 0 && vif.unsent_valid[tx_dropped_session]) begin
        fail($sformatf("session %0d unsent still valid after note", tx_dropped_session));
      end
      tx_dropped_session = -1;

      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (vif.unsent_valid[s]) begin
          tb_record rec;
          rec = model.first_unsent(s);
          if (rec == null) fail($sformatf("session %0d shows an unsent segment it has not", s));
          if (vif.unsent_len[s] != len_t'(rec.len) || vif.unsent_sum[s] != rec.sum) begin
            fail($sformatf(
                 "session %0d unsent len %0d sum %04x expected %0d %04x",
                 s,
                 vif.unsent_len[s],
                 vif.unsent_sum[s],
                 rec.len,
                 rec.sum
                 ));
          end
        end
      end

      // Room is zero for the cycle after OPEN, then exact
      if (opened_session >= 0) begin
        int s;
        s = opened_session;
        if (vif.rec_free[s] != (RECORD_W + 1)'(NUM_RECORDS) || vif.bank_free[s] != '0 ||
            vif.unsent_valid[s]) begin
          fail($sformatf("session %0d not cleared by OPEN", s));
        end
      end

      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (s != opened_session && synced[s]) check_room(s);
      end
      opened_session = -1;

      observe_timers();
      observe_walk();
    endfunction

    function void timer_clear(int s);
      t_run[s] = 0;
      t_wait[s] = 0;
      t_probe[s] = 0;
      t_probe_rto[s] = vif.cfg.rto_init;
      t_limit[s] = 0;
      t_in_wait[s] = 0;
      t_count[s] = 0;
      t_rto[s] = vif.cfg.rto_init;
      t_backoff[s] = 0;
      for (int k = 0; k < 4; k++) exp_tmr[s][k] = -1;
      exp_cause[s][0] = -1;
      exp_cause[s][1] = -1;
    endfunction

    // Timer events, RETRANSMIT events and the hold on reclaim
    function void observe_timers();
      if (vif.tmr_evt.valid) begin
        int s;
        int k;
        s = vif.tmr_evt.session;
        k = vif.tmr_evt.kind;
        if (late_at[s] == now && late_tmr[s][k] >= 0) begin
          late_tmr[s][k] = -1;
        end else if (!timers_on || exp_tmr[s][k] < 0) begin
          fail($sformatf("unexpected timer event %s for session %0d", vif.tmr_evt.kind.name(), s));
        end
        exp_tmr[s][k] = -1;
        tmr_events++;
      end
      // A cause is reported by the first event picked two cycles after it
      if (vif.evt.valid) begin
        int s;
        bit [7:0] reason;
        s = vif.evt.session;
        reason = '0;
        for (int b = 0; b < 2; b++) begin
          if (exp_cause[s][b] >= 0 && exp_cause[s][b] <= now - 2) reason[b] = 1'b1;
        end
        if (reason == '0 && late_at[s] == now) begin
          for (int b = 0; b < 2; b++) begin
            if (late_cause[s][b] >= 0 && late_cause[s][b] <= now - 2) reason[b] = 1'b1;
          end
        end
        if (!timers_on || reason == '0 || vif.evt.code != EVT_RETRANSMIT) begin
          fail($sformatf("unexpected event %s for session %0d", vif.evt.code.name(), s));
        end
        if (vif.evt.reason != reason) begin
          fail($sformatf(
               "session %0d RETRANSMIT reason %02x expected %02x", s, vif.evt.reason, reason));
        end
        for (int b = 0; b < 2; b++) if (reason[b]) exp_cause[s][b] = -1;
        rtx_events++;
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        for (int k = 0; k < 4; k++) begin
          if (exp_tmr[s][k] >= 0 && now - exp_tmr[s][k] > 80) begin
            fail($sformatf("timer event %0d of session %0d missing", k, s));
          end
        end
        for (int b = 0; b < 2; b++) begin
          if (exp_cause[s][b] >= 0 && now - exp_cause[s][b] > 80) begin
            fail($sformatf("RETRANSMIT event of session %0d missing", s));
          end
        end

        // A resent record stays held from its pop until its pop could follow the note
        if (guard_until[s] >= 0 && now > guard_until[s]) guard_rec[s] = null;
        if (guard_rec[s] != null) begin
          int held;
          held = -1;
          foreach (model.recs[s][i]) begin
            if (model.recs[s][i] == guard_rec[s]) held = model.recs[s].size() - i;
          end
          if (held > 0 && now - opened_at[s] > 2 &&
              vif.rec_free[s] > (RECORD_W + 1)'(NUM_RECORDS - held)) begin
            fail($sformatf("session %0d reclaimed a record while its retransmission was out", s));
          end
        end
        if (vif.rtx_busy[s]) last_busy[s] = now;
      end
      if (!timers_on && (vif.rtx_req_valid !== 1'b0 || vif.rtx_busy !== '0 ||
                         vif.back_done !== '0)) begin
        fail("retransmission without a timer");
      end
    endfunction

    // Retransmit port, busy bits and end reports against the reference walk
    function void observe_walk();
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        // The head index follows from the record room and the commits so far
        w_head[s] = model.count[s] - (NUM_RECORDS - int'(vif.rec_free[s]));
        if (vif.back_done[s] === 1'b1) begin
          pulses[s]++;
          pulse_log[s].push_back(now);
        end
      end
      if (!timers_on) return;

      if (vif.rtx_req_valid !== (w_step == WALK_OFFER)) begin
        fail($sformatf("rtx_req_valid_o %0b, the reference walk of session %0d is in %s",
                       vif.rtx_req_valid, w_session, w_step.name()));
      end
      if (w_step == WALK_OFFER && (vif.rtx_req.cls != CLS_RTX || vif.rtx_req.kind != CTL_ACK ||
                                   vif.rtx_req.session != session_t'(w_session) ||
                                   vif.rtx_req.seq != w_rec.seq ||
                                   vif.rtx_req.len != len_t'(w_rec.len) ||
                                   vif.rtx_req.sum != w_rec.sum)) begin
        fail($sformatf("session %0d offered seq %08x len %0d, expected record %0d seq %08x len %0d",
                       vif.rtx_req.session, vif.rtx_req.seq, vif.rtx_req.len, w_index, w_rec.seq,
                       w_rec.len));
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        bit busy;
        busy = w_back[s] || w_fast[s] || w_wire[s] || (w_step != WALK_IDLE && w_session == s);
        if (vif.rtx_busy[s] !== busy) begin
          fail($sformatf("session %0d rtx_busy_o %0b, expected %0b", s, vif.rtx_busy[s], busy));
        end
        if (vif.back_done[s] !== w_done[s]) begin
          fail($sformatf("session %0d back_done_o %0b, expected %0b", s, vif.back_done[s],
                         w_done[s]));
        end
      end
    endfunction

    // Reference walk engine, applied to the inputs of this cycle
    function void step_walk(bit open_now[NUM_SESSIONS]);
      bit         synced_now   [NUM_SESSIONS];
      bit         dup_hit      [NUM_SESSIONS];
      bit         skip         [NUM_SESSIONS];
      bit         start        [NUM_SESSIONS];
      bit         pop;
      bit         note_rtx;
      bit         stop;
      bit         acked;
      bit         last;
      bit         withdraw;
      bit         void_now;
      bit         done;
      bit         popped_next;
      bit         granted_next;
      int         pick;
      int         ws;
      walk_step_e next;

      ws = w_session;
      pop = vif.rtx_req_pop;
      note_rtx = vif.tx_note.valid && vif.tx_note.cls == CLS_RTX;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        synced_now[s] = model.state[s] != TCP_CLOSED && model.state[s] != TCP_SYN_SENT;
        dup_hit[s] = vif.ack_note.valid && vif.ack_note.dup3 && vif.ack_note.session == session_t'(s);
        skip[s] = w_back[s] && w_head[s] == w_sent[s] && !(w_step != WALK_IDLE && ws == s);
      end

      // Pick the next session round robin, from the one after the last pick
      pick = -1;
      for (int k = 0; k < NUM_SESSIONS; k++) begin
        int s;
        s = (w_ptr + k) % NUM_SESSIONS;
        if (w_back[s] || w_fast[s]) begin
          pick = s;
          break;
        end
      end
      for (int s = 0; s < NUM_SESSIONS; s++) start[s] = w_step == WALK_IDLE && pick == s;

      // Decide how the running walk goes on
      stop  = 0;
      acked = 0;
      last  = 0;
      if (w_step != WALK_IDLE) begin
        stop  = open_now[ws] || model.state[ws] == TCP_CLOSED || model.state[ws] == TCP_SYN_SENT;
        acked = w_rec != null && $signed(model.una[ws] - w_rec.end_seq()) >= 0;
        last  = w_index + 1 == w_end;
      end
      if (pop && w_step != WALK_OFFER) fail("a resend was popped that is not offered");
      withdraw = w_step == WALK_OFFER && !pop && !stop && acked;
      void_now = w_step != WALK_IDLE && w_popped && !w_granted && vif.rtx_withdrawn &&
                 vif.rtx_withdrawn_session == session_t'(ws);
      done = !w_fast_walk && !stop && !void_now && last &&
             ((w_step == WALK_CHECK && acked) ||
              (w_step == WALK_OFFER && (pop || (withdraw && w_popped))));

      popped_next = (w_step != WALK_IDLE) && (w_popped || (w_step == WALK_OFFER && pop));
      granted_next = (w_step != WALK_IDLE) &&
                     (w_granted || (w_popped && note_rtx && vif.tx_note.session == session_t'(ws)));
      next = w_step;
      case (w_step)
        WALK_IDLE: begin
          if (pick >= 0) begin
            w_ptr = (pick + 1) % NUM_SESSIONS;
            w_session = pick;
            w_index = w_head[pick];
            w_end = w_sent[pick];
            w_fast_walk = !w_back[pick];
            if (w_head[pick] != w_sent[pick]) next = WALK_FETCH;
          end
        end
        WALK_FETCH: next = stop ? WALK_IDLE : WALK_LATCH;
        WALK_LATCH: begin
          next = stop ? WALK_IDLE : WALK_CHECK;
          if (!stop) begin
            w_rec = model.at_index(ws, w_index);
            if (w_rec == null || !w_rec.sent) begin
              fail($sformatf("session %0d walk reached record %0d, which is not a sent record", ws,
                             w_index));
            end
          end
        end
        WALK_CHECK: begin
          if (stop || (acked && last)) next = WALK_IDLE;
          else if (acked) next = WALK_FETCH;
          else next = WALK_OFFER;
          if (acked) w_index++;
        end
        default: begin
          if (pop) next = (w_fast_walk || last) ? WALK_IDLE : WALK_FETCH;
          else if (withdraw) next = (w_fast_walk || last || !w_popped) ? WALK_IDLE : WALK_FETCH;
          else if (stop) next = WALK_IDLE;
          if (pop || withdraw) w_index++;
        end
      endcase
      if (void_now) next = WALK_IDLE;

      // Count how each walk ended
      if (w_step != WALK_IDLE && next == WALK_IDLE) begin
        if (done && w_step == WALK_CHECK) end_count[END_LAST_ACKED]++;
        else if (done && pop) end_count[END_LAST_POP]++;
        else if (done) end_count[END_LAST_WITHDRAWN]++;
        else if (void_now) end_count[END_VOID]++;
        else if (stop) end_count[END_STOP]++;
        else if (w_fast_walk) end_count[END_FAST]++;
        else end_count[END_EARLY]++;
      end
      w_step = next;
      w_popped = popped_next;
      w_granted = granted_next;

      // Reports, waiting work and the resend on the wire of every session
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        w_done[s] = (skip[s] || (done && ws == s)) && !open_now[s];
        if (skip[s] && !open_now[s]) end_count[END_SKIP]++;
        if (open_now[s]) begin
          w_back[s] = 0;
          w_fast[s] = 0;
          w_wire[s] = 0;
          w_sent[s] = 0;
          continue;
        end
        w_back[s] = ((w_back[s] && !start[s] && !skip[s]) || fire_now[s]) && synced_now[s];
        w_fast[s] = ((w_fast[s] && !start[s]) || dup_hit[s]) && synced_now[s];
        if (pop && ws == s) begin
          w_wire[s] = 1;
        end else if ((note_rtx && vif.tx_note.session == session_t'(s)) ||
                     (vif.rtx_withdrawn && vif.rtx_withdrawn_session == session_t'(s))) begin
          w_wire[s] = 0;
        end
        if (vif.tx_note.valid && !vif.tx_note.aborted && vif.tx_note.cls == CLS_DATA &&
            vif.tx_note.session == session_t'(s)) begin
          w_sent[s]++;
        end
        if (w_spec_session == s) w_sent[s]++;
      end
      w_spec_session = (vif.spec_commit.valid && !open_now[vif.spec_commit.session]) ?
          int'(vif.spec_commit.session) : -1;
    endfunction

    // Reference timer of every session, applied to the inputs of this cycle
    function void step_timers(bit open_now[NUM_SESSIONS]);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        bit outstanding;
        bit in_wait;
        bit expire;
        bit synced_state;
        bit starved;
        in_wait = model.state[s] == TCP_TIME_WAIT;
        starved = (model.state[s] == TCP_ESTABLISHED || model.state[s] == TCP_CLOSE_WAIT) &&
                  model.una[s] == model.nxt[s] &&
                  ((vif.unsent_valid[s] && 32'(vif.unsent_len[s]) > model.wnd[s]) || refused[s]);
        synced_state = model.state[s] != TCP_CLOSED && model.state[s] != TCP_SYN_SENT;
        outstanding = model.una[s] != model.nxt[s] && model.state[s] != TCP_CLOSED && !in_wait;
        expire = t_run[s] && vif.tick && t_count[s] <= 1;
        fire_now[s] = 0;
        if (open_now[s]) begin
          // An expiry picked in the cycle of the OPEN still leaves in the next cycle
          late_at[s] = now + 1;
          for (int k = 0; k < 4; k++) late_tmr[s][k] = exp_tmr[s][k];
          for (int b = 0; b < 2; b++) late_cause[s][b] = exp_cause[s][b];
          timer_clear(s);
          continue;
        end
        // A repeated FIN withdraws an expiry of its own cycle or the cycle before
        if (in_wait && wait_now[s] && exp_tmr[s][TMR_TIME_WAIT] >= now - 1) begin
          exp_tmr[s][TMR_TIME_WAIT] = -1;
        end
        if (in_wait && (!t_in_wait[s] || wait_now[s])) begin
          t_run[s]   = 1;
          t_wait[s]  = 1;
          t_probe[s] = 0;
          t_count[s] = vif.cfg.time_wait;
        end else if (t_wait[s]) begin
          if (expire || !in_wait) begin
            t_run[s]  = 0;
            t_wait[s] = 0;
            if (expire && in_wait) exp_tmr[s][TMR_TIME_WAIT] = now;
          end else if (vif.tick) begin
            t_count[s]--;
          end
        end else if (ack_advanced[s]) begin
          t_run[s] = !t_limit[s];
          t_probe[s] = 0;
          t_count[s] = vif.cfg.rto_init;
          t_rto[s] = vif.cfg.rto_init;
          t_backoff[s] = 0;
        end else if (outstanding && !t_limit[s]) begin
          if (!t_run[s] || t_probe[s]) begin
            // A timer starts from the registers as they are now
            longint start;
            start = longint'(vif.cfg.rto_init) << t_backoff[s];
            if (start > longint'(vif.cfg.rto_max)) start = longint'(vif.cfg.rto_max);
            t_run[s]   = 1;
            t_probe[s] = 0;
            t_rto[s]   = 32'(start);
            t_count[s] = t_rto[s];
          end else if (expire) begin
            if (t_backoff[s] == vif.cfg.retry_limit) begin
              t_run[s] = 0;
              t_limit[s] = 1;
              exp_tmr[s][TMR_RETRY_LIMIT] = now;
            end else begin
              t_backoff[s]++;
              t_rto[s] = (2 * t_rto[s] > vif.cfg.rto_max) ? vif.cfg.rto_max : 2 * t_rto[s];
              t_count[s] = t_rto[s];
              exp_tmr[s][TMR_RTO] = now;
              fired_at[s] = now;
              fire_now[s] = 1;
              if (exp_cause[s][0] < 0) exp_cause[s][0] = now;
              if (synced_state) walks_due[s]++;
            end
          end else if (vif.tick) begin
            t_count[s]--;
          end
          t_probe_rto[s] = vif.cfg.rto_init;
        end else if (starved && !t_limit[s]) begin
          if (!t_run[s] || !t_probe[s]) begin
            t_run[s]   = 1;
            t_probe[s] = 1;
            t_count[s] = t_probe_rto[s];
          end else if (expire) begin
            t_probe_rto[s] = (2 * t_probe_rto[s] > vif.cfg.rto_max) ? vif.cfg.rto_max :
                             2 * t_probe_rto[s];
            t_count[s] = t_probe_rto[s];
            exp_tmr[s][TMR_PROBE] = now;
          end else if (vif.tick) begin
            t_count[s]--;
          end
        end else begin
          t_run[s] = 0;
          t_probe[s] = 0;
          t_probe_rto[s] = vif.cfg.rto_init;
        end
        t_in_wait[s] = in_wait;
        if (dup_now[s] && synced_state) begin
          if (exp_cause[s][1] < 0) exp_cause[s][1] = now;
          walks_due[s]++;
        end
        ack_advanced[s] = 0;
        dup_now[s] = 0;
        wait_now[s] = 0;
      end
    endfunction

    // Scheduler side of the retransmit port: pop offers, read the segment, note it
    function void drive_rtx();
      vif.rtx_req_pop = 1'b0;

      // Withdraw at random a resend that an ACK covered before its note
      if (withdraw_random && rtx_session >= 0 && !rtx_withdraw_due &&
          $signed(model.una[rtx_session] - rtx_rec.end_seq()) >= 0 && rng.chance(50)) begin
        rtx_withdraw_due = 1;
      end

      // The scheduler withdraws the resend in its prep slot instead of sending it
      if (rtx_withdraw_due) begin
        if (rtx_session < 0) fail("withdrawal without a resend out");
        vif.rtx_withdrawn = 1'b1;
        vif.rtx_withdrawn_session = session_t'(rtx_session);
        withdrawn_at = now;
        rtx_withdraw_due = 0;
        rtx_note_due = 0;
        guard_until[rtx_session] = now + 2;
        rtx_session = -1;
      end
      if (rtx_note_due && !rtx_note_hold) begin
        if (rtx_wait > 0) begin
          rtx_wait--;
        end else begin
          vif.tx_note = '{
              valid: 1'b1,
              cls: CLS_RTX,
              kind: CTL_ACK,
              session: session_t'(rtx_session),
              seq: rtx_rec.seq,
              len: len_t'(rtx_rec.len),
              ack: '0,
              aborted: 1'b0
          };
          rtx_note_due = 0;
          guard_until[rtx_session] = now + 2;
          rtx_session = -1;
          rtx_frames++;
        end
      end
      if (rtx_session < 0 && vif.rtx_req_valid && rtx_offer_seen && !vif.rtx_withdrawn &&
          (rtx_pop_now || (!rtx_hold && rng.chance(70)))) begin
        tx_desc_t desc;
        desc = vif.rtx_req;
        vif.rtx_req_pop = 1'b1;
        if (desc.cls != CLS_RTX) fail("retransmission offered with the wrong class");
        rtx_rec = null;
        foreach (model.recs[desc.session][i]) begin
          if (model.recs[desc.session][i].seq == desc.seq) rtx_rec = model.recs[desc.session][i];
        end
        if (rtx_rec == null || rtx_rec.len != desc.len || rtx_rec.sum != desc.sum ||
            !rtx_rec.sent) begin
          fail($sformatf(
               "session %0d retransmission of seq %08x len %0d is no sent segment",
               desc.session,
               desc.seq,
               desc.len
               ));
        end
        rtx_log.push_back(desc);
        pop_log.push_back(now);
        rtx_pop_now = 0;
        rtx_session = desc.session;
        guard_rec[rtx_session] = rtx_rec;
        guard_until[rtx_session] = -1;
        rtx_line = 0;
        rtx_lines = (int'(rtx_rec.seq[3:0]) + rtx_rec.len + 15) / 16;
        if (walks_due[rtx_session] == 0) fail("retransmission without an expiry");
      end
      rtx_offer_seen = vif.rtx_req_valid && !vif.rtx_req_pop;
    endfunction

    // Clear the resend log and count end reports from here
    function void clear_rtx_log();
      rtx_log.delete();
      pop_log.delete();
      mark_reports();
    endfunction


    // Some reclaim point between the ideal and the bounded one must explain both counts
    function void check_room(int s);
      int lo;
      int hi;
      int n;
      bit found;
      n  = model.recs[s].size();
      lo = 0;
      hi = 0;
      while (hi < n && model.recs[s][hi].acked_at >= 0) hi++;
      while (lo < n && model.recs[s][lo].acked_at >= 0 &&
             now - model.recs[s][lo].acked_at > RECLAIM_BOUND &&
             now - last_busy[s] > RECLAIM_BOUND) begin
        lo++;
      end
      found = 0;
      for (int r = lo; r <= hi; r++) begin
        seq_t base;
        int unsigned bank_free;
        int unsigned rec_free;
        base = (r < n) ? model.recs[s][r].seq : model.tail[s];
        bank_free = BANK_BYTES - int'(model.tail[s] - (base & ~32'hF));
        rec_free = NUM_RECORDS - (n - r);
        if (vif.bank_free[s] == FREE_W'(bank_free) &&
            vif.rec_free[s] == (RECORD_W + 1)'(rec_free)) begin
          found = 1;
        end
      end
      if (!found) begin
        fail($sformatf(
             "session %0d room %0d bytes %0d records, model tail %08x, %0d records, %0d..%0d reclaimed",
             s,
             vif.bank_free[s],
             vif.rec_free[s],
             model.tail[s],
             n,
             lo,
             hi
             ));
      end
      while (lo > 0) begin
        void'(model.recs[s].pop_front());
        lo--;
      end
      checks++;
    endfunction

    // Exact room once reclaim has settled
    function void check_settled(int s);
      int n;
      seq_t base;
      int unsigned bank_free;
      n = model.recs[s].size();
      base = model.tail[s];
      foreach (model.recs[s][i]) begin
        if (model.recs[s][i].acked_at < 0) begin
          base = model.recs[s][i].seq;
          break;
        end
      end
      bank_free = BANK_BYTES - int'(model.tail[s] - (base & ~32'hF));
      if (vif.bank_free[s] != FREE_W'(bank_free)) begin
        fail($sformatf("session %0d settled room %0d expected %0d", s, vif.bank_free[s], bank_free
             ));
      end
    endfunction

    function bit session_busy(int s);
      return (now - opened_at[s] < 4) || (pkt_active && pkt_session == s) || rtx_session == s ||
             vif.rtx_busy[s] || ((cap_active || cap_commit_due) && cap_session == s) ||
             (tx_session == s);
    endfunction

    // Start or continue an order packet
    function void drive_ingress();
      vif.ing_valid = 1'b0;
      if (!pkt_active) begin
        int s;
        int unsigned len;
        s = -1;
        if (ing_job_session.size() != 0) begin
          s   = ing_job_session[0];
          len = ing_job_len[0];
        end else if (ing_random && rng.chance(ing_rate)) begin
          s = (last_cap_session >= 0 && rng.chance(30)) ? last_cap_session :
              int'(rng.below(NUM_SESSIONS));
          if (rng.chance(30)) len = rng.range(1, 24);
          else len = rng.range(len_min, len_max);
        end
        if (s < 0) return;
        if (now - opened_at[s] < 4 || !synced[s]) return;
        if ((cap_active || cap_commit_due) && cap_session == s) return;
        if (vif.bank_free[s] < FREE_W'(len) || vif.rec_free[s] == '0) return;
        if (ing_job_session.size() != 0 && ing_job_session[0] == s) begin
          void'(ing_job_session.pop_front());
          void'(ing_job_len.pop_front());
        end
        pkt_active = 1;
        pkt_session = s;
        pkt_seq = model.tail[s];
        pkt_pos = 0;
        pkt_presented = 0;
        pkt_bytes.delete();
        for (int i = 0; i < int'(len); i++) pkt_bytes.push_back(8'(rng.next()));
      end

      if (!pkt_presented && rng.chance(ing_bubble)) return;
      begin
        int unsigned count;
        ing_wr_t beat;
        seq_t pos;
        count = pkt_bytes.size() - pkt_pos;
        if (count > 8) count = 8;
        pos = pkt_seq + seq_t'(pkt_pos);
        beat = '0;
        beat.session = session_t'(pkt_session);
        beat.first = pkt_pos == 0;
        beat.last = pkt_pos + count == pkt_bytes.size();
        beat.offset = pos[11:0];
        beat.keep = 8'((16'd1 << count) - 1);
        for (int i = 0; i < 8; i++) begin
          beat.data[i*8+:8] = (i < int'(count)) ? pkt_bytes[pkt_pos+i] : 8'(rng.next());
        end
        vif.ing_valid = 1'b1;
        vif.ing = beat;
        pkt_presented = 1;
        if (!vif.ing_ready) begin
          ing_stall++;
          if (ing_stall > ing_stall_max) ing_stall_max = ing_stall;
          if (ing_stall > 400) fail("ingress stalled past its bound");
          return;
        end
        ing_stall = 0;

        // The beat is taken at the coming edge
        if (ing_first_cycle < 0) ing_first_cycle = now;
        ing_last_cycle = now;
        ing_beats++;
        ing_bytes += count;
        for (int i = 0; i < int'(count); i++) begin
          model.put(pkt_session, pos + seq_t'(i), pkt_bytes[pkt_pos+i]);
        end
        pkt_pos += count;
        pkt_presented = 0;
        if (beat.last) begin
          csum_t sum;
          sum = csum_t'(rng.next());
          model.close_stream(pkt_session, pos + seq_t'(count));
          vif.ord_commit = '{
              valid: 1'b1,
              session: session_t'(pkt_session),
              seq: pkt_seq,
              len: len_t'(pkt_bytes.size()),
              sum: sum
          };
          void'(model.commit(pkt_session, pkt_bytes.size(), sum, 1'b0));
          last_commit_session = pkt_session;
          pkt_active = 0;
        end
      end
    endfunction

    // Speculative capture, a beat every cycle from the payload lane on
    function void drive_capture();
      if (cap_commit_due) begin
        if (cap_wait > 0) begin
          cap_wait--;
          return;
        end
        begin
          csum_t sum;
          sum = csum_t'(rng.next());
          vif.spec_commit = '{
              valid: 1'b1,
              session: session_t'(cap_session),
              seq: cap_seq,
              len: len_t'(cap_bytes.size()),
              sum: sum
          };
          void'(model.commit(cap_session, cap_bytes.size(), sum, 1'b1));
          spec_commit_at   = now;
          spec_commit_busy = vif.rtx_busy[cap_session];
          if (cap_note) begin
            vif.tx_note = '{
                valid: 1'b1,
                cls: CLS_SPEC,
                kind: CTL_ACK,
                session: session_t'(cap_session),
                seq: cap_seq,
                len: len_t'(cap_bytes.size()),
                ack: '0,
                aborted: 1'b0
            };
          end
          cap_commit_due = 0;
          last_cap_session = cap_session;
          cap_gap = rng.range(8, 20);
        end
        return;
      end

      if (!cap_active && cap_gap > 0) begin
        cap_gap--;
        return;
      end

      if (!cap_active) begin
        int s;
        int unsigned len;
        s = -1;
        if (cap_job_session.size() != 0) begin
          s   = cap_job_session[0];
          len = cap_job_len[0];
        end else if (cap_random && rng.chance(cap_rate)) begin
          s   = rng.below(NUM_SESSIONS);
          len = rng.range(2, 256);
        end
        if (s < 0) return;
        if ((pkt_active && pkt_session == s) || tx_session == s || now - opened_at[s] < 4 ||
            !synced[s]) begin
          return;
        end
        if (model.unsent_count(s) != 0) return;
        if (vif.bank_free[s] < FREE_W'(len) || vif.rec_free[s] == '0) return;
        if (cap_job_session.size() != 0 && cap_job_session[0] == s) begin
          void'(cap_job_session.pop_front());
          void'(cap_job_len.pop_front());
        end
        cap_active = 1;
        cap_session = s;
        cap_seq = model.tail[s];
        cap_pos = 0;
        cap_lane = rng.chance(50) ? 6 : (rng.chance(50) ? 2 : rng.below(8));
        cap_bytes.delete();
        for (int i = 0; i < int'(len); i++) cap_bytes.push_back(8'(rng.next()));
        cap_stop_at = (cap_job_session.size() == 0 && rng.chance(15)) ? int'(rng.below(len)) + 1 :
            int'(len);
        if (cap_force_stop >= 0) begin
          cap_stop_at = (cap_force_stop == 0) ? int'(len) : cap_force_stop;
          cap_force_stop = -1;
        end
        cap_streams++;
      end

      begin
        cap_wr_t beat;
        int unsigned lane;
        seq_t start;
        lane = (cap_pos == 0) ? cap_lane : 0;
        start = cap_seq + seq_t'(cap_pos) - seq_t'(lane);
        beat = '0;
        beat.valid = 1'b1;
        beat.session = session_t'(cap_session);
        beat.offset = start[11:0];
        for (int i = 0; i < 8; i++) begin
          beat.data[i*8+:8] = 8'(rng.next());
          if (i >= int'(lane) && cap_pos < int'(cap_stop_at)) begin
            beat.keep[i] = 1'b1;
            beat.data[i*8+:8] = cap_bytes[cap_pos];
            model.put(cap_session, cap_seq + seq_t'(cap_pos), cap_bytes[cap_pos]);
            cap_pos++;
          end
        end
        vif.cap_wr = beat;
        if (cap_pos == cap_stop_at) begin
          model.close_stream(cap_session, cap_seq + seq_t'(cap_pos));
          cap_active = 0;
          if (cap_pos == cap_bytes.size()) begin
            cap_commit_due = 1;
            cap_wait = rng.below(3);
          end else begin
            cap_aborts++;
            cap_gap = rng.range(8, 20);
          end
        end
      end
    endfunction

    // Expected bytes of one line at the moment of the read
    function void expect_line(int s, int unsigned line, tb_record sending);
      rd_session = s;
      rd_line = line;
      for (int b = 0; b < LINE_BYTES; b++) begin
        seq_t offset;
        offset = seq_t'(line * LINE_BYTES + b);
        rd_check[b] = model.needed(s, offset, sending);
        rd_expect[b] = model.mem[s][offset[11:0]];
        if (rd_check[b] && !model.known[s][offset[11:0]]) begin
          fail($sformatf("session %0d byte %0d is needed but was overwritten", s, offset[11:0]));
        end
      end
    endfunction

    // Send unsent segments, and read sent ones as a retransmission would
    function void drive_transmit();
      if (tx_note_due && !vif.tx_note.valid) begin
        vif.tx_note = '{
            valid: 1'b1,
            cls: CLS_DATA,
            kind: CTL_ACK,
            session: session_t'(tx_session),
            seq: tx_rec.seq,
            len: len_t'(tx_rec.len),
            ack: '0,
            aborted: 1'b0
        };
        tx_rec.sent = 1;
        model.nxt[tx_session] = tx_rec.end_seq();
        tx_dropped_session = tx_session;
        tx_note_due = 0;
        tx_session = -1;
        tx_frames++;
      end

      if (tx_session < 0 && tx_auto) begin
        int start;
        start = rng.below(NUM_SESSIONS);
        for (int k = 0; k < NUM_SESSIONS; k++) begin
          int s;
          s = (start + k) % NUM_SESSIONS;
          if (vif.unsent_valid[s] && tx_dropped_session != s && opened_at[s] != now) begin
            tx_session = s;
            tx_rec = model.first_unsent(s);
            tx_line = 0;
            tx_lines = (int'(tx_rec.seq[3:0]) + tx_rec.len + 15) / 16;
            break;
          end
        end
      end

      rd_sent   = 0;
      rd_is_tx  = 0;
      rd_is_rtx = 0;
      if (rtx_session >= 0 && !rtx_note_due && rng.chance(80)) begin
        seq_t offset;
        offset = rtx_rec.seq + seq_t'(rtx_line * LINE_BYTES);
        vif.bank_rd_valid = 1'b1;
        vif.bank_rd = '{session: session_t'(rtx_session), line: offset[11:4]};
        expect_line(rtx_session, offset[11:4], rtx_rec);
        rd_sent   = 1;
        rd_is_rtx = 1;
      end else if (tx_session >= 0 && !tx_note_due && rng.chance(80)) begin
        seq_t offset;
        offset = tx_rec.seq + seq_t'(tx_line * LINE_BYTES);
        vif.bank_rd_valid = 1'b1;
        vif.bank_rd = '{session: session_t'(tx_session), line: offset[11:4]};
        expect_line(tx_session, offset[11:4], tx_rec);
        rd_sent  = 1;
        rd_is_tx = 1;
      end else if (load_session >= 0 && now % 2 == 0 && model.nxt[load_session] != model.una[load_session]) begin
        // Read the sent bytes one line every other cycle, as a frame's payload would
        seq_t offset;
        offset = model.una[load_session] +
            seq_t'(load_pos % int'(model.nxt[load_session] - model.una[load_session]));
        load_pos += LINE_BYTES;
        vif.bank_rd_valid = 1'b1;
        vif.bank_rd = '{session: session_t'(load_session), line: offset[11:4]};
        expect_line(load_session, offset[11:4], null);
        rd_sent = 1;
      end else if (rtx_random && rng.chance(60)) begin
        int s;
        tb_record pick;
        pick = null;
        s = (cap_active && rng.chance(50)) ? cap_session :
            ((pkt_active && rng.chance(50)) ? pkt_session : int'(rng.below(NUM_SESSIONS)));
        foreach (model.recs[s][i]) begin
          if (model.recs[s][i].sent && model.recs[s][i].acked_at < 0 && rng.chance(50)) begin
            pick = model.recs[s][i];
          end
        end
        // Leave a fresh speculative record alone until its capture lines are in the bank
        if (s == last_cap_session && now - spec_commit_at < 8) pick = null;
        if (pick != null) begin
          seq_t offset;
          offset = pick.seq + seq_t'(rng.below(pick.len));
          vif.bank_rd_valid = 1'b1;
          vif.bank_rd = '{session: session_t'(s), line: offset[11:4]};
          expect_line(s, offset[11:4], null);
          rd_sent = 1;
        end
      end
    endfunction

    function void accept_read();
      if (!rd_sent) begin
        rd_stall = 0;
        return;
      end
      if (!vif.bank_rd_ready) begin
        rd_collisions++;
        rd_stall++;
        if (rd_stall > rd_stall_max) rd_stall_max = rd_stall;
        if (rd_stall > 6) fail("bank read held off past its bound");
        return;
      end
      rd_stall = 0;
      rd_count++;
      rd_wait = 1;
      if (rd_is_tx) begin
        tx_line++;
        if (tx_line == tx_lines) tx_note_due = 1;
      end
      if (rd_is_rtx) begin
        rtx_line++;
        if (rtx_line == rtx_lines) begin
          rtx_note_due = 1;
          rtx_wait = rng.below(4);
        end
      end
    endfunction

    // Directed notes go out in the drive phase of the next cycle
    function void ack_to(int s, seq_t value);
      note_session.push_back(s);
      note_value.push_back(value);
      note_dup.push_back(1'b0);
      note_wait.push_back(1'b0);
    endfunction

    function void dup_ack(int s);
      note_session.push_back(s);
      note_value.push_back(model.una[s]);
      note_dup.push_back(1'b1);
      note_wait.push_back(1'b0);
    endfunction

    // A repeated FIN in TIME_WAIT, neither bit of the note set
    function void fin_again(int s);
      note_session.push_back(s);
      note_value.push_back(model.una[s]);
      note_dup.push_back(1'b0);
      note_wait.push_back(1'b1);
    endfunction

    function void drive_ack();
      if (note_session.size() != 0) begin
        int   s;
        seq_t value;
        bit   dup;
        bit   again;
        s = note_session.pop_front();
        value = note_value.pop_front();
        dup = note_dup.pop_front();
        again = note_wait.pop_front();
        if (again) begin
          wait_now[s] = 1;
          vif.ack_note = '{valid: 1'b1, session: session_t'(s), advanced: 1'b0, dup3: 1'b0};
          return;
        end
        if (!dup) begin
          model.ack(s, value, now);
          ack_advanced[s] = 1;
          ack_at[s] = now;
        end else begin
          dup_now[s] = 1;
        end
        vif.ack_note = '{
            valid: 1'b1,
            session: session_t'(s),
            advanced: !dup,
            dup3: dup
        };
        return;
      end
      if (!ack_random || !rng.chance(ack_rate)) return;
      begin
        int   s;
        seq_t gap;
        s   = rng.below(NUM_SESSIONS);
        gap = model.nxt[s] - model.una[s];
        if (gap == 0) return;
        if (timers_on && dup_random && rng.chance(20)) begin
          vif.ack_note = '{
              valid: 1'b1,
              session: session_t'(s),
              advanced: 1'b0,
              dup3: 1'b1
          };
          dup_now[s] = 1;
        end else begin
          if (rng.chance(40)) begin
            model.ack(s, model.nxt[s], now);
          end else begin
            model.ack(s, model.una[s] + seq_t'(rng.range(1, int'(gap))), now);
          end
          vif.ack_note = '{
              valid: 1'b1,
              session: session_t'(s),
              advanced: 1'b1,
              dup3: 1'b0
          };
          ack_advanced[s] = 1;
        end
      end
    endfunction

    function void drive_open();
      if (open_due_session >= 0) begin
        open_session(open_due_session, rng.next());
        open_due_session = -1;
        return;
      end
      if (!open_random || !rng.chance(1) || rng.chance(70)) return;
      begin
        int s;
        s = rng.chance(50) && last_commit_session >= 0 ? last_commit_session :
            int'(rng.below(NUM_SESSIONS));
        if (session_busy(s) || (rd_sent && vif.bank_rd.session == session_t'(s))) return;
        open_session(s, rng.next());
      end
    endfunction

    function void open_session(int s, seq_t start);
      // The reference walk takes an OPEN of a session with retransmit work only in the drive phase
      if (timers_on && !in_drive &&
          (w_back[s] || w_fast[s] || w_wire[s] || (w_step != WALK_IDLE && w_session == s))) begin
        fail($sformatf("OPEN of session %0d with retransmit work outside the drive phase", s));
      end
      w_sent[s] = 0;
      if (w_spec_session == s) w_spec_session = -1;
      vif.cmd = '{valid: 1'b1, op: CMD_OPEN, session: session_t'(s)};
      model.open(s, start);
      walks_due[s] = 0;
      guard_rec[s] = null;
      opened_session = s;
      opened_at[s] = now;
      synced[s] = 1'b1;
      opens++;
    endfunction

    task automatic cycle();
      @(negedge vif.clk);
      now++;
      if (now > WATCHDOG) fail("watchdog");
      observe();
      idle_inputs();
      in_drive = 1;
      drive_open();
      drive_ingress();
      drive_capture();
      drive_rtx();
      drive_transmit();
      drive_ack();
      drive_status();
      if (spec_note_due && !vif.tx_note.valid) begin
        vif.tx_note = '{
            valid: 1'b1,
            cls: CLS_SPEC,
            kind: CTL_ACK,
            session: session_t'(cap_session),
            seq: model.tail[cap_session],
            len: len_t'(cap_bytes.size()),
            ack: '0,
            aborted: 1'b0
        };
        spec_note_due = 0;
      end
      if ((tick_period != 0 && now % tick_period == 0) || tick_once ||
          (tick_at_commit && vif.spec_commit.valid)) begin
        if (tick_at_commit && vif.spec_commit.valid) tick_at_commit = 0;
        vif.tick  = 1'b1;
        tick_once = 0;
        ticks++;
      end
      begin
        bit open_now[NUM_SESSIONS];
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          open_now[s] = vif.cmd.valid && vif.cmd.op == CMD_OPEN && vif.cmd.session == session_t'(s);
        end
        if (timers_on) begin
          step_timers(open_now);
          step_walk(open_now);
        end
        in_drive = 0;
      end
      #1;
      accept_read();
    endtask

    task automatic run_for(longint count);
      repeat (count) cycle();
    endtask

    // Let every job, frame and reclaim finish
    task automatic drain();
      longint start;
      start = now;
      while (pkt_active || cap_active || cap_commit_due || tx_session >= 0 ||
             ing_job_session.size() != 0 || cap_job_session.size() != 0 ||
             unsent_total() != 0 || rtx_session >= 0 || vif.rtx_busy != '0) begin
        cycle();
        if (now - start > 50000) fail("drain did not finish");
      end
    endtask

    function int unsent_total();
      int total;
      total = 0;
      for (int s = 0; s < NUM_SESSIONS; s++) total += model.unsent_count(s);
      return total;
    endfunction

    task automatic ack_all_and_settle();
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (model.una[s] != model.nxt[s]) begin
          cycle();
          ack_to(s, model.nxt[s]);
        end
      end
      run_for(RECLAIM_BOUND + 10);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        check_settled(s);
        if (vif.rec_free[s] != (RECORD_W + 1)'(NUM_RECORDS)) begin
          fail($sformatf("session %0d holds records after full acknowledgement", s));
        end
      end
    endtask

    task automatic wait_for(string what, longint limit);
      longint start;
      start = now;
      while (pkt_active || cap_active || cap_commit_due || tx_session >= 0 ||
             ing_job_session.size() != 0 || cap_job_session.size() != 0) begin
        cycle();
        if (now - start > limit) fail({"timed out waiting for ", what});
      end
    endtask

    // Random traffic on every engine
    task automatic test_random(bit short_packets);
      ing_random  = 1;
      cap_random  = 1;
      rtx_random  = 1;
      ack_random  = 1;
      open_random = 1;
      if (short_packets) begin
        len_min = 1;
        len_max = 48;
        ing_bubble = 2;
        ing_rate = 80;
      end
      for (longint phase = 0; phase < run_cycles; phase += 5000) begin
        run_for(5000);
        $display(
            "[%0t] cycle %0d: %0d beats in, %0d frames, %0d captures (%0d aborted), %0d reads (%0d held off), %0d opens, %0d checks",
            $time, now, ing_beats, tx_frames, cap_streams, cap_aborts, rd_count, rd_collisions,
            opens, checks);
      end
      ing_random  = 0;
      cap_random  = 0;
      open_random = 0;
      ack_random  = 0;
      drain();
      $display("[%0t] traffic drained, longest ingress stall %0d cycles, longest read hold-off %0d",
               $time, ing_stall_max, rd_stall_max);
      ack_all_and_settle();
      $display("[%0t] room exact on every session after settling", $time);
    endtask

    // Partial ACK of the head segment must keep its bytes
    task automatic test_partial_ack();
      int   s;
      seq_t base;
      s = 3;
      base = 32'h1000_0000;
      open_session(s, base);
      cycle();
      cycle();
      ing_job_session = '{s, s};
      ing_job_len = '{1460, 1460};
      drain();
      $display("[%0t] A and B committed and sent", $time);
      model.ack(s, base + 1000, now);
      run_for(200);
      if (vif.bank_free[s] != FREE_W'(1176)) begin
        fail($sformatf("room after partial ACK %0d, expected 1176", vif.bank_free[s]));
      end
      if (vif.rec_free[s] != (RECORD_W + 1)'(30)) fail("records after partial ACK");
      $display("[%0t] partial ACK to 1000 leaves 1176 bytes, so a 1460-byte order is refused",
               $time);

      // Fill the bank to its last byte and reread A
      ing_job_session = '{s};
      ing_job_len = '{1176};
      wait_for("segment C", 5000);
      cycle();
      if (vif.bank_free[s] != '0) fail("room after C is not zero");
      for (int unsigned line = 0; line < (1460 + 15) / 16; line++) begin
        do begin
          @(negedge vif.clk);
          now++;
          observe();
          idle_inputs();
          drive_status();
          vif.bank_rd_valid = 1'b1;
          vif.bank_rd = '{session: session_t'(s), line: 8'(line)};
          expect_line(s, line, null);
          rd_sent = 1;
          #1;
          accept_read();
        end while (!vif.bank_rd_ready);
      end
      cycle();
      $display("[%0t] A reread intact after C filled the bank", $time);
      drain();
      model.ack(s, model.nxt[s], now);
      run_for(300);
      check_settled(s);
      if (vif.rec_free[s] != (RECORD_W + 1)'(NUM_RECORDS)) fail("records after full ACK");
    endtask

    // Fill one ring with 32 records, then reclaim them
    task automatic test_ring_full();
      int s;
      longint start;
      s = 5;
      open_session(s, rng.next());
      cycle();
      cycle();
      tx_auto = 0;
      for (int k = 0; k < NUM_RECORDS; k++) begin
        ing_job_session.push_back(s);
        ing_job_len.push_back(rng.range(1, 100));
      end
      wait_for("32 records", 20000);
      cycle();
      if (vif.rec_free[s] != '0) fail("ring not full after 32 commits");
      ing_job_session = '{s};
      ing_job_len = '{10};
      run_for(100);
      if (ing_job_session.size() != 1 || model.recs[s].size() != NUM_RECORDS) begin
        fail("a packet was admitted into a full ring");
      end
      ing_job_session.delete();
      ing_job_len.delete();
      $display("[%0t] ring full, rec_free 0, next packet held", $time);

      tx_auto = 1;
      drain();
      model.ack(s, model.nxt[s], now);
      start = now;
      while (vif.rec_free[s] != (RECORD_W + 1)'(NUM_RECORDS)) begin
        cycle();
        if (now - start > 400) fail("reclaim of 32 records too slow");
      end
      $display("[%0t] 32 records reclaimed in %0d cycles", $time, now - start);
      check_settled(s);
    endtask

    // OPEN right behind a commit drops the old ring
    task automatic test_open();
      int s;
      s = 7;
      tx_auto = 0;
      ing_job_session = '{s, s, s};
      ing_job_len = '{100, 37, 1200};
      wait_for("three packets", 5000);
      cycle();
      open_session(s, 32'hFFFF_FFF5);
      cycle();
      cycle();
      if (vif.bank_free[s] != FREE_W'(BANK_BYTES - 5)) begin
        fail($sformatf("room after OPEN %0d", vif.bank_free[s]));
      end
      run_for(50);
      if (vif.unsent_valid[s]) fail("old segment survived OPEN");
      $display("[%0t] OPEN cleared session %0d", $time, s);

      // The new connection wraps the sequence space at once
      tx_auto = 1;
      ing_job_session = '{s, s};
      ing_job_len = '{40, 700};
      wait_for("new connection", 5000);
      drain();
      model.ack(s, model.nxt[s], now);
      run_for(300);
      check_settled(s);
    endtask

    // Back-to-back full-size packets with nothing else on the banks
    task automatic test_throughput(int unsigned len, int unsigned packets);
      real beats_per_cycle;
      longint cycles;
      tx_auto = 0;
      ing_bubble = 0;
      for (int unsigned p = 0; p < packets; p++) begin
        ing_job_session.push_back(p % NUM_SESSIONS);
        ing_job_len.push_back(len);
      end
      ing_beats = 0;
      ing_first_cycle = -1;
      wait_for("throughput packets", 100000);
      cycles = ing_last_cycle - ing_first_cycle + 1;
      beats_per_cycle = real'(ing_beats) / real'(cycles);
      $display("[%0t] %0d packets of %0d bytes: %0d beats in %0d cycles, %0.3f beats a cycle",
               $time, packets, len, ing_beats, cycles, beats_per_cycle);
      if (cycles > ing_beats + 2 * packets) fail("ingress below 8 bytes a cycle");
      tx_auto = 1;
      drain();
    endtask

    // Ingress to one session while its bank is read every other cycle
    task automatic test_read_load(int unsigned rounds);
      int s;
      longint cycles;
      longint total_beats;
      longint total_cycles;
      longint reads_before;
      s = 7;
      total_beats = 0;
      total_cycles = 0;
      ing_bubble = 0;
      for (int unsigned round = 0; round < rounds; round++) begin
        // Send three segments so that the session has lines to read
        ing_job_session = '{s, s, s};
        ing_job_len = '{rng.range(200, 600), rng.range(200, 600), rng.range(1, 100)};
        drain();

        // Queue runs of one-beat packets between longer ones
        tx_auto = 0;
        load_session = s;
        load_pos = rng.below(64) * LINE_BYTES;
        for (int i = 0; i < 20; i++) begin
          ing_job_session.push_back(s);
          ing_job_len.push_back(((i / 6) % 2 == 0) ? rng.range(1, 8) : rng.range(9, 120));
        end
        ing_beats = 0;
        ing_first_cycle = -1;
        reads_before = rd_count;
        wait_for("packets under read load", 10000);
        load_session = -1;
        cycles = ing_last_cycle - ing_first_cycle + 1;
        total_beats += ing_beats;
        total_cycles += cycles;
        $display("[%0t] round %0d: %0d beats in %0d cycles, %0d reads of the same bank", $time,
                 round, ing_beats, cycles, rd_count - reads_before);

        // Send the packets, then acknowledge everything
        tx_auto = 1;
        drain();
        cycle();
        ack_to(s, model.nxt[s]);
        run_for(300);
        check_settled(s);
      end
      $display("measure ingress_beats_per_cycle_read_load %0.3f beats %0d cycles %0d",
               real'(total_beats) / real'(total_cycles), total_beats, total_cycles);
      if (total_beats != total_cycles) fail("ingress fell below one beat a cycle under read load");
      ack_all_and_settle();
    endtask

    // Cycles from each event to the published outputs, on an idle unit
    task automatic test_latency();
      int s;
      longint mark;
      int unsigned free_before;
      s = 9;
      tx_auto = 0;
      ing_job_session = '{s};
      ing_job_len = '{40};
      wait_for("a packet", 2000);
      mark = now;
      while (!vif.unsent_valid[s]) begin
        cycle();
        if (now - mark > 50) fail("committed segment never published");
      end
      $display("[%0t] latency: last beat and commit to unsent_valid %0d cycles", $time, now - mark);
      ing_job_session = '{s};
      ing_job_len = '{30};
      wait_for("a second packet", 2000);
      run_for(20);

      tx_auto = 1;
      while (tx_frames == 0) cycle();
      tx_auto = 0;
      mark = now;
      cycle();
      if (vif.unsent_valid[s]) fail("unsent_valid still high the cycle after the note");
      while (!vif.unsent_valid[s]) begin
        cycle();
        if (now - mark > 50) fail("next segment never published");
      end
      $display("[%0t] latency: tx_note to next unsent_valid %0d cycles", $time, now - mark);

      tx_auto = 1;
      drain();
      run_for(10);
      free_before = vif.bank_free[s];
      model.ack(s, model.recs[s][0].end_seq(), now + 1);
      cycle();
      mark = now;
      while (vif.bank_free[s] == FREE_W'(free_before)) begin
        cycle();
        if (now - mark > 50) fail("ACK never freed the bank");
      end
      $display("[%0t] latency: snd_una covering the head record to bank_free %0d cycles", $time,
               now - mark);
      model.ack(s, model.nxt[s], now + 1);
      cycle();
      mark = now;
      while (vif.rec_free[s] != (RECORD_W + 1)'(NUM_RECORDS)) begin
        cycle();
        if (now - mark > 50) fail("ACK never freed the record");
      end
      $display("[%0t] latency: snd_una covering the next record to rec_free %0d cycles", $time,
               now - mark);
    endtask

    // Reset in the middle of traffic, then use every port in the first cycle after it
    task automatic test_reset();
      ing_random = 1;
      cap_random = 1;
      rtx_random = 1;
      ack_random = 1;
      run_for(4000);
      $display("[%0t] cycle %0d: %0d beats in, %0d frames, %0d captures, reset now", $time, now,
               ing_beats, tx_frames, cap_streams);
      #3;
      vif.rst_n = 1'b0;
      pkt_active = 0;
      cap_active = 0;
      cap_commit_due = 0;
      tx_session = -1;
      tx_note_due = 0;
      tx_dropped_session = -1;
      rd_wait = 0;
      rd_sent = 0;
      ing_job_session.delete();
      ing_job_len.delete();
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        model.open(s, model.tail[s]);
        synced[s] = 1'b0;
        for (int a = 0; a < BANK_BYTES; a++) model.known[s][a] = 1'b0;
      end
      vif.ing_valid = 1'b1;
      vif.bank_rd_valid = 1'b1;
      for (int k = 0; k < 3; k++) begin
        @(negedge vif.clk);
        now++;
        if (vif.ing_ready !== 1'b0 || vif.bank_rd_ready !== 1'b0 || vif.unsent_valid !== '0 ||
            vif.bank_rd_data_valid !== 1'b0) begin
          fail("a port is live during reset");
        end
      end
      vif.ing_valid = 1'b0;
      vif.bank_rd_valid = 1'b0;
      vif.rst_n = 1'b1;

      // First cycle out of reset: OPEN and a read at once
      idle_inputs();
      open_session(0, model.tail[0]);
      vif.bank_rd_valid = 1'b1;
      vif.bank_rd = '{session: session_t'(1), line: 8'd0};
      #1;
      if (!vif.bank_rd_ready || !vif.ing_ready) begin
        fail("ports not ready in the first cycle after reset");
      end
      @(negedge vif.clk);
      now++;
      if (!vif.bank_rd_data_valid) fail("read in the first cycle after reset returned nothing");
      idle_inputs();
      opened_session = -1;
      $display("[%0t] ports closed in reset and open in the first cycle after it", $time);
      open_all();
      run_for(4000);
      ing_random = 0;
      cap_random = 0;
      ack_random = 0;
      drain();
      ack_all_and_settle();
      $display("[%0t] %0d beats in, %0d frames after reset, room exact", $time, ing_beats,
               tx_frames);
    endtask

    // Wait for a timer event of one session, return the tick it came on
    task automatic wait_tmr(int s, tmr_kind_e kind, longint limit, output longint at_tick);
      longint start;
      start = now;
      forever begin
        cycle();
        if (vif.tmr_evt.valid && vif.tmr_evt.session == session_t'(s)) begin
          if (vif.tmr_evt.kind != kind) begin
            fail($sformatf(
                 "session %0d timer event %s, expected %s", s, vif.tmr_evt.kind.name(), kind.name()
                 ));
          end
          at_tick = ticks;
          return;
        end
        if (now - start > limit) fail($sformatf("no %s on session %0d", kind.name(), s));
      end
    endtask

    // Go-back, backoff, retry limit, fast retransmit, TIME_WAIT and SYN_SENT
    task automatic test_timers();
      int s;
      longint at_tick;
      longint last_tick;
      timers_on = 1;
      tick_period = 10;

      // Go-back from the head record after a partial ACK
      s = 2;
      ing_job_session = '{s, s, s};
      ing_job_len = '{300, 200, 100};
      drain();
      cycle();
      ack_to(s, model.una[s] + 150);
      clear_rtx_log();
      wait_tmr(s, TMR_RTO, 1000, at_tick);
      $display("[%0t] latency: expiry to tmr_evt_o and evt_o %0d cycles", $time, now - fired_at[s]);
      while (!vif.rtx_req_valid) cycle();
      $display("[%0t] latency: expiry to the first rtx_req_valid_o %0d cycles", $time,
               now - fired_at[s]);
      while (rtx_log.size() < 3 || rtx_session >= 0) begin
        cycle();
        if (rtx_log.size() > 3) fail("go-back sent too many segments");
      end
      for (int i = 0; i < 3; i++) begin
        if (rtx_log[i].seq != model.recs[s][i].seq || rtx_log[i].session != session_t'(s)) begin
          fail($sformatf("go-back segment %0d has seq %08x", i, rtx_log[i].seq));
        end
      end
      $display("[%0t] RTO after a partial ACK resent the 3 segments from the head, bytes intact",
               $time);

      // The hold keeps the head while a retransmission is out
      clear_rtx_log();
      while (vif.rtx_req_valid == 1'b0) cycle();
      ack_to(s, model.nxt[s]);
      run_for(300);
      if (vif.rec_free[s] != (RECORD_W + 1)'(NUM_RECORDS) || vif.rtx_busy[s]) begin
        fail("records not reclaimed after the retransmission ended");
      end
      $display("[%0t] ACK during a go-back held reclaim until its frames were noted", $time);

      // Back off to the retry limit
      s = 6;
      ing_job_session = '{s};
      ing_job_len = '{64};
      drain();
      last_tick = ticks;
      for (int k = 0; k < 3; k++) begin
        wait_tmr(s, TMR_RTO, 2000, at_tick);
        $display("[%0t] session %0d RTO %0d after %0d ticks", $time, s, k + 1, at_tick - last_tick);
        last_tick = at_tick;
      end
      wait_tmr(s, TMR_RETRY_LIMIT, 2000, at_tick);
      $display("[%0t] session %0d retry limit after %0d ticks", $time, s, at_tick - last_tick);
      run_for(500);
      model.state[s] = TCP_CLOSED;
      cycle();
      open_session(s, rng.next());
      model.state[s] = TCP_ESTABLISHED;
      run_for(10);

      // Third duplicate ACK resends the head segment once, with the ticks held off
      tick_period = 0;
      s = 8;
      ing_job_session = '{s, s};
      ing_job_len = '{80, 90};
      drain();
      clear_rtx_log();
      dup_ack(s);
      run_for(100);
      if (rtx_log.size() != 1 || rtx_log[0].seq != model.recs[s][0].seq) begin
        fail($sformatf("fast retransmit resent %0d segments instead of the head one", rtx_log.size()
             ));
      end
      $display("[%0t] three duplicate ACKs resent the head segment once", $time);
      cycle();
      ack_to(s, model.nxt[s]);
      run_for(50);
      tick_period = 10;

      // TIME_WAIT expiry
      s = 10;
      model.state[s] = TCP_TIME_WAIT;
      last_tick = ticks;
      wait_tmr(s, TMR_TIME_WAIT, 1000, at_tick);
      $display("[%0t] TIME_WAIT ended after %0d ticks", $time, at_tick - last_tick);
      model.state[s] = TCP_CLOSED;

      // TIME_WAIT expiry of session 0, the session that an idle ACK note names
      s = 0;
      model.state[s] = TCP_TIME_WAIT;
      last_tick = ticks;
      wait_tmr(s, TMR_TIME_WAIT, 1000, at_tick);
      $display("[%0t] TIME_WAIT of session 0 ended after %0d ticks", $time, at_tick - last_tick);
      model.state[s] = TCP_CLOSED;

      // Restart TIME_WAIT on a repeated FIN, mid-way and beside the expiry
      s = 11;
      for (int offset = -1; offset <= 1; offset++) begin
        test_wait_restart(s, offset);
      end

      // A window too small for the next segment is probed with backoff until it opens
      s = 14;
      model.wnd[s] = 32'd10;
      tx_auto = 0;
      ing_job_session = '{s};
      ing_job_len = '{100};
      wait_for("a packet", 1000);
      last_tick = ticks;
      for (int k = 0; k < 4; k++) begin
        wait_tmr(s, TMR_PROBE, 3000, at_tick);
        $display("[%0t] session %0d probe %0d after %0d ticks", $time, s, k + 1,
                 at_tick - last_tick);
        last_tick = at_tick;
      end
      model.wnd[s] = 32'd1000;
      run_for(400);
      tx_auto = 1;
      drain();
      cycle();
      ack_to(s, model.nxt[s]);
      run_for(10);
      $display("[%0t] window opened, probes stopped", $time);

      // An ARM refused for the window is probed with nothing waiting, until the refusal ends
      s = 15;
      model.wnd[s] = 32'd4000;
      run_for(10);
      if (model.una[s] != model.nxt[s] || vif.unsent_valid[s]) fail("session 15 not at rest");
      refused[s] = 1;
      last_tick = ticks;
      for (int k = 0; k < 3; k++) begin
        wait_tmr(s, TMR_PROBE, 3000, at_tick);
        $display("[%0t] session %0d probe %0d after a refused ARM, %0d ticks", $time, s, k + 1,
                 at_tick - last_tick);
        last_tick = at_tick;
      end
      refused[s] = 0;
      run_for(400);
      $display("[%0t] refusal withdrawn, probes stopped", $time);

      // A new RTO_INIT applies at the next timer start, without an ACK in between
      s = 17;
      vif.cfg.rto_init = 16'd8;
      run_for(20);
      ing_job_session = '{s};
      ing_job_len = '{50};
      last_tick = ticks;
      wait_tmr(s, TMR_RTO, 3000, at_tick);
      $display("[%0t] session %0d RTO after %0d ticks with RTO_INIT changed to 8", $time, s,
               at_tick - last_tick);
      // Count from the queued order, which is sent up to two ticks later
      if (at_tick - last_tick < 8 || at_tick - last_tick > 11) begin
        fail("timer did not start from RTO_INIT");
      end
      vif.cfg.rto_init = 16'd3;
      cycle();
      ack_to(s, model.nxt[s]);
      run_for(100);

      // An ACK that covers the offered record withdraws it and ends the go-back
      s = 13;
      ing_job_session = '{s, s, s};
      ing_job_len = '{100, 120, 140};
      drain();
      cycle();
      rtx_hold = 1;
      clear_rtx_log();
      wait_tmr(s, TMR_RTO, 1000, at_tick);
      while (!vif.rtx_req_valid) cycle();
      run_for(5);
      ack_to(s, model.nxt[s]);
      run_for(10);
      rtx_hold = 0;
      run_for(60);
      if (rtx_log.size() != 0) begin
        fail($sformatf("go-back resent %0d records acknowledged while offered", rtx_log.size()));
      end
      if (vif.rtx_busy[s] || vif.rtx_req_valid) begin
        fail("go-back still busy with everything acknowledged");
      end
      $display("[%0t] ACK during an offer withdrew the go-back, nothing resent", $time);

      // SYN_SENT: the expiry is reported but nothing is walked
      s = 12;
      cycle();
      open_session(s, 32'h7000_0000);
      model.state[s] = TCP_SYN_SENT;
      model.nxt[s]   = model.una[s] + 1;
      clear_rtx_log();
      wait_tmr(s, TMR_RTO, 1000, at_tick);
      run_for(50);
      foreach (rtx_log[i]) begin
        if (rtx_log[i].session == session_t'(s)) fail("a SYN_SENT expiry walked the records");
      end
      ack_to(s, model.nxt[s]);
      model.state[s] = TCP_ESTABLISHED;
      run_for(50);
      $display("[%0t] SYN_SENT expiry raised TMR_RTO only", $time);
      drain();
      ack_all_and_settle();
    endtask

    // Repeated FIN two ticks before the expiry (offset -1), in its cycle (0) or a cycle later (1)
    task automatic test_wait_restart(int s, int offset);
      longint at_tick;
      longint restart_tick;
      model.state[s] = TCP_TIME_WAIT;
      cycle();
      if (offset < 0) begin
        while (t_count[s] > 2) cycle();
        fin_again(s);
      end else begin
        while (!(t_wait[s] && t_count[s] <= 1 && (now + 1) % tick_period == 0)) cycle();
        if (offset == 0) fin_again(s);
        cycle();
        if (offset == 1) fin_again(s);
      end
      cycle();
      restart_tick = ticks;
      if (!t_wait[s] || t_count[s] != vif.cfg.time_wait) fail("reference did not restart");
      wait_tmr(s, TMR_TIME_WAIT, 1000, at_tick);
      $display("[%0t] repeated FIN at offset %0d: TIME_WAIT ended %0d ticks after the restart",
               $time, offset, at_tick - restart_tick);
      if (at_tick - restart_tick < vif.cfg.time_wait ||
          at_tick - restart_tick > vif.cfg.time_wait + 1)
        fail($sformatf("TIME_WAIT ended %0d ticks after the restart", at_tick - restart_tick));
      model.state[s] = TCP_CLOSED;
      run_for(20);
    endtask

    // Wait for the retransmissions of one session to end
    task automatic wait_rtx_idle(int s, longint limit);
      longint start;
      start = now;
      while (cap_active || cap_commit_due || vif.rtx_busy[s] || rtx_session >= 0 ||
             vif.rtx_req_valid) begin
        cycle();
        if (now - start > limit) fail($sformatf("session %0d retransmission did not end", s));
      end
    endtask

    function void expect_resent(int s, int count, string what);
      if (rtx_log.size() != count) begin
        fail($sformatf("%s: %0d segments resent, expected %0d", what, rtx_log.size(), count));
      end
      for (int i = 0; i < count && i < rtx_log.size(); i++) begin
        if (rtx_log[i].session != session_t'(s) || rtx_log[i].seq != model.recs[s][i].seq) begin
          fail($sformatf("%s: segment %0d has seq %08x", what, i, rtx_log[i].seq));
        end
      end
    endfunction

    // Speculative frames against the records and the retransmission timer
    task automatic test_spec();
      int s;
      longint at_tick;
      logic [FREE_W-1:0] bank_before;
      logic [RECORD_W:0] rec_before;
      timers_on = 1;
      tick_period = 0;
      cap_note = 1;

      // An aborted capture and a lone CLS_SPEC note change nothing
      s = 3;
      bank_before = vif.bank_free[s];
      rec_before = vif.rec_free[s];
      cap_force_stop = 50;
      cap_job_session = '{s};
      cap_job_len = '{120};
      while (cap_job_session.size() != 0 || cap_active) cycle();
      run_for(4);
      spec_note_due = 1;
      run_for(20);
      if (vif.bank_free[s] != bank_before || vif.rec_free[s] != rec_before ||
          vif.unsent_valid[s] || vif.rtx_busy[s] || model.recs[s].size() != 0) begin
        fail("an aborted capture or a lone CLS_SPEC note changed the session");
      end
      ing_job_session = '{s};
      ing_job_len = '{40};
      drain();
      if (model.recs[s].size() != 1 || model.recs[s][0].seq != model.una[s]) begin
        fail("the packet after an aborted capture did not take the old tail");
      end
      cycle();
      ack_to(s, model.nxt[s]);
      run_for(20);
      $display("[%0t] aborted capture and lone CLS_SPEC note left records and room alone", $time);

      // RTO while the frame is on the wire, its record is pushed during the go-back
      s = 4;
      ing_job_session = '{s, s, s};
      ing_job_len = '{100, 120, 150};
      drain();
      repeat (2) begin
        tick_once = 1;
        run_for(5);
      end
      cap_force_stop = 0;
      cap_job_session = '{s};
      cap_job_len = '{256};
      while (!(cap_active && cap_session == s && cap_pos >= 40)) cycle();
      clear_rtx_log();
      tick_once = 1;
      cycle();
      if (fired_at[s] != now || !cap_active) fail("the RTO did not fire while the frame was sent");
      wait_rtx_idle(s, 2000);
      expect_resent(s, 3, "RTO on the wire");
      if (!spec_commit_busy) fail("the speculative record was not pushed during the go-back");
      $display("[%0t] RTO on the wire resent the 3 older segments, the frame became a record %0d cycles after the expiry",
               $time, spec_commit_at - fired_at[s]);

      // The next expiry resends the frame as captured
      clear_rtx_log();
      tick_period = 10;
      wait_tmr(s, TMR_RTO, 2000, at_tick);
      run_for(3);
      wait_rtx_idle(s, 2000);
      expect_resent(s, 4, "next RTO");
      $display("[%0t] next RTO resent 4 segments, the captured frame last", $time);
      tick_period = 0;
      cycle();
      ack_to(s, model.nxt[s]);
      run_for(50);

      // RTO in the cycle of the commit point
      s = 5;
      ing_job_session = '{s, s};
      ing_job_len = '{70, 80};
      drain();
      repeat (2) begin
        tick_once = 1;
        run_for(5);
      end
      clear_rtx_log();
      cap_force_stop = 0;
      cap_job_session = '{s};
      cap_job_len = '{64};
      tick_at_commit = 1;
      while (tick_at_commit) cycle();
      if (fired_at[s] != spec_commit_at) fail("the RTO did not fire at the commit point");
      run_for(3);
      wait_rtx_idle(s, 2000);
      expect_resent(s, 2, "RTO at the commit point");
      $display("[%0t] RTO at the commit point resent the 2 older segments only", $time);
      cycle();
      ack_to(s, model.nxt[s]);
      run_for(50);

      tick_period = 10;
      drain();
      ack_all_and_settle();
    endtask


    // Room from record first of the session, as the ideal reclaim would leave it
    function bit room_from(int s, int first);
      seq_t base;
      int unsigned bank_free;
      int unsigned rec_free;
      base = model.recs[s][first].seq;
      bank_free = BANK_BYTES - int'(model.tail[s] - (base & ~32'hF));
      rec_free = NUM_RECORDS - (model.recs[s].size() - first);
      return vif.bank_free[s] == FREE_W'(bank_free) && vif.rec_free[s] == (RECORD_W + 1)'(rec_free);
    endfunction

    task automatic wait_room(int s, int first, longint limit, string what);
      longint start;
      start = now;
      while (!room_from(s, first)) begin
        cycle();
        if (now - start > limit) begin
          fail($sformatf("%s: room %0d bytes %0d records, expected from record %0d", what,
                         vif.bank_free[s], vif.rec_free[s], first));
        end
      end
      $display("[%0t] %s: room follows record %0d after %0d cycles", $time, what, first,
               now - start);
    endtask

    // Room follows the ACKs while a go-back is under way
    task automatic test_goback_room();
      int s;
      longint at_tick;
      longint start;
      timers_on = 1;
      tick_period = 0;
      s = 9;
      ing_job_session = '{s, s, s, s, s, s};
      ing_job_len = '{500, 500, 500, 500, 500, 500};
      drain();
      if (vif.bank_free[s] >= FREE_W'(1460)) fail("six segments leave room for a full MSS");

      // Start the go-back and let its first segment out and back
      rtx_hold = 1;
      tick_period = 10;
      wait_tmr(s, TMR_RTO, 1000, at_tick);
      tick_period = 0;
      clear_rtx_log();
      while (!vif.rtx_req_valid) cycle();
      rtx_hold = 0;
      while (rtx_session != s) cycle();
      rtx_hold = 1;
      while (rtx_session >= 0) cycle();
      run_for(10);
      expect_resent(s, 1, "first resend");

      // Acknowledge three records while the second is offered
      ack_to(s, model.recs[s][2].end_seq());
      cycle();
      wait_room(s, 3, 100, "ACK of 3 records during the go-back");
      if (!vif.rtx_busy[s] || !vif.rtx_req_valid) fail("the go-back ended with 3 records to go");

      // A full MSS order fits the freed room and is taken while the go-back goes on
      ing_job_session = '{s};
      ing_job_len = '{1460};
      start = now;
      while (ing_job_session.size() != 0 || pkt_active) begin
        cycle();
        if (now - start > 1000) fail("the order after the ACK was not taken");
      end
      if (!vif.rtx_busy[s]) fail("the go-back ended before the order was taken");
      $display("[%0t] 1460-byte order taken during the go-back", $time);

      // The record on the wire stays held when an ACK covers it, until its note
      rtx_note_hold = 1;
      rtx_hold = 0;
      while (rtx_session != s) cycle();
      rtx_hold = 1;
      if (rtx_rec != model.recs[s][3]) fail("the go-back did not resume at the fourth record");
      ack_to(s, model.recs[s][4].end_seq());
      run_for(80);
      if (!room_from(s, 3)) fail("a record was reclaimed while its resend was out");
      rtx_note_hold = 0;
      wait_room(s, 5, 100, "note of the resend under an ACK");
      if (!vif.rtx_busy[s]) fail("the go-back ended with its last record to go");
      if (rtx_log.size() != 2 || rtx_log[1].seq != model.recs[s][3].seq) begin
        fail("the second resend is not the fourth record");
      end

      // End the go-back
      cycle();
      ack_to(s, model.nxt[s]);
      rtx_hold = 0;
      wait_rtx_idle(s, 1000);
      if (rtx_log.size() != 2) fail("a record was resent after the full ACK");
      drain();
      ack_all_and_settle();
    endtask

    // A resend withdrawn under an ACK counts as noted for the busy bit and the hold, and ends a
    // go-back that has sent nothing yet
    task automatic test_goback_withdrawn();
      int s;
      longint at_tick;
      longint start;
      seq_t third;
      seq_t fourth;
      timers_on = 1;
      tick_period = 0;

      // A go-back of two records whose first resend is withdrawn after an ACK of both
      s = 11;
      ing_job_session = '{s, s};
      ing_job_len = '{300, 400};
      drain();
      start_goback(s, 1);
      ack_to(s, model.nxt[s]);
      run_for(80);
      if (vif.rec_free[s] != (RECORD_W + 1)'(NUM_RECORDS - 2)) begin
        fail("a record was reclaimed while its resend waited");
      end
      if (!vif.rtx_busy[s] || vif.rtx_req_valid) begin
        fail("the go-back did not end at the ACK with its resend still out");
      end
      rtx_withdraw_due = 1;
      cycle();
      start = now;
      while (vif.rtx_busy[s] || vif.rec_free[s] != (RECORD_W + 1)'(NUM_RECORDS)) begin
        cycle();
        if (now - start > 100) begin
          fail($sformatf("withdrawn resend left rtx_busy %0d and %0d records", vif.rtx_busy[s],
                         vif.rec_free[s]));
        end
      end
      $display("[%0t] withdrawn resend: rtx_busy low and both records reclaimed after %0d cycles",
               $time, now - start);
      check_settled(s);
      rtx_note_hold = 0;
      rtx_hold = 0;
      run_for(20);
      if (rtx_log.size() != 1) fail("a record was resent after the withdrawal");

      // A go-back whose first resend is withdrawn under an ACK of two records ends there,
      // because that ACK restarted the timer, and the next expiry resends the other two
      s = 12;
      ing_job_session = '{s, s, s, s};
      ing_job_len = '{200, 300, 400, 500};
      drain();
      third = model.recs[s][2].seq;
      fourth = model.recs[s][3].seq;
      start_goback(s, 1);
      ack_to(s, model.recs[s][1].end_seq());
      run_for(40);
      if (!room_from(s, 0)) fail("a record was reclaimed while its resend waited");
      rtx_withdraw_due = 1;
      cycle();
      wait_room(s, 2, 100, "withdrawn first resend of a go-back");
      rtx_note_hold = 0;
      rtx_hold = 0;
      start = now;
      while (vif.rtx_busy[s] || vif.rtx_req_valid) begin
        cycle();
        if (now - start > 20) fail("the go-back went on after its only resend was withdrawn");
      end
      run_for(40);
      if (rtx_log.size() != 1) fail("a record was resent after the withdrawn first resend");
      tick_period = 10;
      wait_tmr(s, TMR_RTO, 1000, at_tick);
      tick_period = 0;
      wait_rtx_idle(s, 1000);
      if (rtx_log.size() != 3 || rtx_log[1].seq != third || rtx_log[2].seq != fourth) begin
        fail("the next expiry did not resend the third and fourth records");
      end
      $display("[%0t] go-back ended at its withdrawn first resend, the next RTO resent 2 records",
               $time);
      cycle();
      ack_to(s, model.nxt[s]);
      run_for(50);

      // A go-back whose first resend went out goes on past a withdrawn second one
      s = 13;
      ing_job_session = '{s, s, s, s};
      ing_job_len = '{200, 300, 400, 500};
      drain();
      third = model.recs[s][2].seq;
      fourth = model.recs[s][3].seq;
      start_goback(s, 0);
      while (rtx_session >= 0) cycle();
      rtx_note_hold = 1;
      rtx_hold = 0;
      while (rtx_session != s) cycle();
      rtx_hold = 1;
      if (rtx_log.size() != 2) fail("the second resend was not popped");
      ack_to(s, model.recs[s][1].end_seq());
      run_for(40);
      rtx_withdraw_due = 1;
      cycle();
      wait_room(s, 2, 100, "withdrawn second resend of a go-back");
      if (!vif.rtx_busy[s]) fail("the go-back ended with two records to go");
      rtx_note_hold = 0;
      rtx_hold = 0;
      wait_rtx_idle(s, 1000);
      if (rtx_log.size() != 4 || rtx_log[2].seq != third || rtx_log[3].seq != fourth) begin
        fail("the go-back did not resend the third and fourth records after the withdrawal");
      end
      $display("[%0t] go-back with its first resend out resent records 3 and 4 after a withdrawal",
               $time);
      cycle();
      ack_to(s, model.nxt[s]);
      drain();
      ack_all_and_settle();
    endtask

    // Expire the timer of one session and let the first resend of its go-back be popped, with
    // its note held when asked and no further pop
    task automatic start_goback(int s, bit hold_note);
      longint at_tick;
      rtx_hold = 1;
      rtx_note_hold = hold_note;
      tick_period = 10;
      wait_tmr(s, TMR_RTO, 1000, at_tick);
      tick_period = 0;
      clear_rtx_log();
      while (!vif.rtx_req_valid) cycle();
      rtx_hold = 0;
      while (rtx_session != s) cycle();
      rtx_hold = 1;
    endtask

    // Tick every timer once
    task automatic tick();
      tick_once = 1;
      cycle();
    endtask

    // Tick until the retransmission timer of one session fires
    task automatic expire(int s);
      int count;
      count = 0;
      do begin
        tick();
        count++;
        if (count > 40) fail($sformatf("the timer of session %0d did not fire", s));
      end while (fired_at[s] != now);
    endtask

    // Commit and send segments of one session, with nothing else waiting for the port
    task automatic send_segments(int s, int unsigned lens[$]);
      longint start;
      foreach (lens[i]) begin
        ing_job_session.push_back(s);
        ing_job_len.push_back(lens[i]);
      end
      start = now;
      while (ing_job_session.size() != 0 || pkt_active || tx_session >= 0 ||
             model.unsent_count(s) != 0) begin
        cycle();
        if (now - start > 5000) fail($sformatf("segments of session %0d were not sent", s));
      end
      run_for(5);
    endtask

    // Send segments of two sessions one tick apart, so that their timers expire apart
    task automatic send_staggered(int first, int unsigned first_lens[$], int second,
                                  int unsigned second_lens[$]);
      send_segments(first, first_lens);
      tick();
      send_segments(second, second_lens);
    endtask

    // Put a lone FIN of one session on the wire, with no record outstanding
    task automatic send_fin(int s);
      if (model.una[s] != model.nxt[s]) fail($sformatf("session %0d has data outstanding", s));
      model.nxt[s] = model.una[s] + 1;
      cycle();
    endtask

    // Acknowledge everything of one session and wait for its retransmissions to end
    task automatic settle(int s);
      cycle();
      ack_to(s, model.nxt[s]);
      wait_rtx_idle(s, 2000);
      run_for(10);
    endtask

    // Wait for an offer of one session
    task automatic wait_offer(int s, longint limit);
      longint start;
      start = now;
      while (!(vif.rtx_req_valid && vif.rtx_req.session == session_t'(s))) begin
        cycle();
        if (now - start > limit) fail($sformatf("no offer of session %0d", s));
      end
    endtask

    // Wait for an offer of one session and check that it is the given record
    task automatic wait_offer_of(int s, int index, string what);
      wait_offer(s, 100);
      if (vif.rtx_req.seq != model.at_index(s, index).seq) begin
        fail($sformatf("%s: the offer is not record %0d", what, index));
      end
    endtask

    // Expire the timer of one session and hold its go-back at the first offer
    task automatic hold_first_offer(int s, bit hold_notes);
      rtx_hold = 1;
      rtx_note_hold = hold_notes;
      clear_rtx_log();
      expire(s);
      wait_offer(s, 100);
    endtask

    // Let exactly one more resend of one session be popped, then hold the others
    task automatic pop_one(int s);
      longint start;
      int base;
      base = rtx_log.size();
      start = now;
      rtx_hold = 0;
      while (rtx_log.size() == base) begin
        cycle();
        if (now - start > 200) fail($sformatf("no resend of session %0d was popped", s));
      end
      rtx_hold = 1;
      if (rtx_log[$].session != session_t'(s)) fail("a resend of another session was popped");
    endtask

    // Open a session in the next cycle, which leaves it in SYN_SENT
    task automatic open_next(int s);
      open_due_session = s;
      cycle();
      model.state[s] = TCP_SYN_SENT;
    endtask

    // Check that one logged resend is the given record of a session
    function void expect_logged(int position, int s, int index, string what);
      tb_record rec;
      rec = model.at_index(s, index);
      if (position >= rtx_log.size() || rec == null || rtx_log[position].session != session_t'(s)
          || rtx_log[position].seq != rec.seq) begin
        fail($sformatf("%s: resend %0d is not record %0d of session %0d", what, position, index, s));
      end
    endfunction

    // Count end reports from this cycle on
    function void mark_reports();
      for (int s = 0; s < NUM_SESSIONS; s++) report_base[s] = pulses[s];
    endfunction

    // Check the number of end reports of one session since the last mark
    function void expect_reports(int s, int count, string what);
      if (pulses[s] - report_base[s] != count) begin
        fail($sformatf("%s: %0d end reports of session %0d, expected %0d", what,
                       pulses[s] - report_base[s], s, count));
      end
    endfunction

    // Check for the report of a go-back that ended at the pop of its last record
    function void expect_report_after_pop(int s, int position, string what);
      bit found;
      found = 0;
      foreach (pulse_log[s][i]) found |= pulse_log[s][i] == pop_log[position] + 1;
      if (!found) begin
        fail($sformatf("%s: no end report in the cycle after the pop of resend %0d", what,
                       position));
      end
    endfunction

    // Check the resends of a go-back in record order and its report after the last pop
    function void expect_goback(int position, int s, int first, int count, string what);
      for (int i = 0; i < count; i++) expect_logged(position + i, s, first + i, what);
      expect_report_after_pop(s, position + count - 1, what);
    endfunction

    // Check that a go-back ended with no report and left nothing behind but its popped resends
    function void expect_walk_gone(int s, int resends, string what);
      expect_reports(s, 0, what);
      if (vif.rtx_busy[s] || vif.rtx_req_valid || rtx_log.size() != resends) begin
        fail($sformatf("%s: the go-back went on", what));
      end
    endfunction

    // Expire a lone FIN of one session and check its report 2 cycles after the expiry
    task automatic expire_lone_fin(int s, longint cycles, string what);
      mark_reports();
      expire(s);
      run_for(cycles);
      expect_reports(s, 1, what);
      if (pulse_log[s][$] != fired_at[s] + 2) begin
        fail($sformatf("%s: report not 2 cycles after the expiry", what));
      end
    endtask

    // Resend the head of one session on a third duplicate ACK, with no report
    task automatic fast_retransmit_once(int s, int unsigned lens[$], string what);
      send_segments(s, lens);
      clear_rtx_log();
      dup_ack(s);
      run_for(80);
      if (rtx_log.size() != 1) fail($sformatf("%s: not one resend", what));
      expect_logged(0, s, 0, what);
      expect_reports(s, 0, what);
      $display("[%0t] %s: no report", $time, what);
      settle(s);
    endtask

    // Expire the timer of one session and check the go-back that follows, with nothing held
    task automatic run_goback(int s, int first, int count, string what);
      expire(s);
      run_for(2);
      wait_rtx_idle(s, 1000);
      if (rtx_log.size() != count) fail($sformatf("%s: not %0d resends", what, count));
      expect_goback(0, s, first, count, what);
      expect_reports(s, 1, what);
    endtask

    // Release the held walk and check that the go-backs of two sessions with 2 records each
    // followed one another, each with its report
    task automatic release_pair(int first, int second, string what);
      rtx_hold = 0;
      wait_rtx_idle(first, 2000);
      wait_rtx_idle(second, 2000);
      if (rtx_log.size() != 4) fail($sformatf("%s: not 4 resends", what));
      expect_goback(0, first, 0, 2, "first walk");
      expect_goback(2, second, 0, 2, what);
      expect_reports(first, 1, "first walk");
      expect_reports(second, 1, what);
    endtask

    // Acknowledge every record of one session at the first offer of its go-back
    task automatic ack_first_offer(int s, int unsigned lens[$], longint cycles, string what);
      send_segments(s, lens);
      hold_first_offer(s, 0);
      ack_to(s, model.nxt[s]);
      run_for(cycles);
      expect_walk_gone(s, 0, what);
      rtx_hold = 0;
      $display("[%0t] %s: no report", $time, what);
      run_for(10);
    endtask

    // Go-backs that report their end on back_done_o
    task automatic test_goback_done();
      int s;
      int t;
      timers_on = 1;
      tick_period = 0;

      // A go-back on an idle engine reports in the cycle after the pop of its last record
      s = 2;
      send_segments(s, '{100, 200, 300});
      clear_rtx_log();
      run_goback(s, 0, 3, "go-back");
      $display("[%0t] go-back of 3 records reported its end 1 cycle after its last pop", $time);
      settle(s);

      // A second expiry during the walk queues a second go-back with its own report
      s = 3;
      send_segments(s, '{120, 140, 160});
      hold_first_offer(s, 0);
      expire(s);
      run_for(20);
      expect_reports(s, 0, "walk held at its first offer");
      rtx_hold = 0;
      wait_rtx_idle(s, 2000);
      if (rtx_log.size() != 6) fail($sformatf("two go-backs: %0d resends", rtx_log.size()));
      expect_goback(0, s, 0, 3, "first of two go-backs");
      expect_goback(3, s, 0, 3, "second of two go-backs");
      expect_reports(s, 2, "two go-backs");
      $display("[%0t] an expiry during the walk gave a second go-back and a second report", $time);
      settle(s);

      // The records after the first resend are acknowledged before the walk checks them
      s = 4;
      send_segments(s, '{200, 200, 200});
      hold_first_offer(s, 1);
      pop_one(s);
      ack_to(s, model.nxt[s]);
      run_for(30);
      expect_reports(s, 1, "last record acknowledged");
      if (rtx_log.size() != 1) fail("last record acknowledged: a covered record was resent");
      if (pulse_log[s][$] <= pop_log[0] + 1) fail("last record acknowledged: report at the first pop");
      if (!vif.rtx_busy[s]) fail("last record acknowledged: rtx_busy_o low with a resend out");
      rtx_note_hold = 0;
      rtx_hold = 0;
      wait_rtx_idle(s, 200);
      $display("[%0t] go-back whose last records were acknowledged during the walk reported %0d cycles after its pop",
               $time, pulse_log[s][$] - pop_log[0]);
      settle(s);

      // The last offer is withdrawn under an ACK after two resends went out
      s = 5;
      send_segments(s, '{300, 300, 300});
      hold_first_offer(s, 0);
      pop_one(s);
      pop_one(s);
      cycle();
      wait_offer_of(s, 2, "last offer");
      ack_to(s, model.nxt[s]);
      run_for(20);
      expect_reports(s, 1, "last offer withdrawn");
      if (pulse_log[s][$] != ack_at[s] + 1) fail("last offer withdrawn: report not in the next cycle");
      rtx_hold = 0;
      wait_rtx_idle(s, 200);
      if (rtx_log.size() != 2) fail("last offer withdrawn: the covered record was resent");
      $display("[%0t] go-back whose last offer was withdrawn after 2 resends reported its end",
               $time);
      run_for(10);

      // A go-back that waits behind another session's walk reports after its own last pop
      t = 6;
      s = 7;
      send_staggered(t, '{300, 300}, s, '{400, 500});
      hold_first_offer(t, 0);
      expire(s);
      run_for(60);
      expect_reports(s, 0, "go-back behind another walk");
      if (!vif.rtx_busy[s]) fail("go-back behind another walk: rtx_busy_o low");
      release_pair(t, s, "go-back behind another walk");
      $display("[%0t] go-back behind another session's walk reported after its own last pop",
               $time);
      settle(t);
      settle(s);

      // A third duplicate ACK waiting behind another walk merges into a later go-back
      t = 8;
      s = 9;
      send_staggered(t, '{300, 300}, s, '{250, 350});
      hold_first_offer(t, 0);
      dup_ack(s);
      run_for(10);
      expire(s);
      run_for(10);
      release_pair(t, s, "merged go-back");
      $display("[%0t] a waiting fast retransmit merged into the go-back, which reported its end",
               $time);
      settle(t);
      settle(s);

      // A go-back queued during the walk of its session waits for that walk to end, also when
      // reclaim empties the ring under the walk
      t = 10;
      s = 11;
      send_staggered(t, '{200}, s, '{300});
      model.nxt[s] = model.tail[s] + 1;
      hold_first_offer(t, 0);
      expire(s);
      run_for(10);
      vif.cfg.rto_init = 16'd1;
      ack_to(s, model.at_index(s, 0).end_seq());
      rtx_pop_now = 1;
      cycle();
      tick();
      if (pop_log.size() != 1 || pop_log[0] != ack_at[s]) fail("walk under reclaim: no pop");
      if (fired_at[s] != now) fail("walk under reclaim: no expiry in the cycle after the ACK");
      run_for(20);
      vif.cfg.rto_init = 16'd3;
      expect_reports(s, 2, "walk under reclaim");
      if (pulse_log[s][$-1] != ack_at[s] + 5 || pulse_log[s][$] <= pulse_log[s][$-1]) begin
        fail($sformatf("walk under reclaim: reports %0d and %0d cycles after the ACK",
                       pulse_log[s][$-1] - ack_at[s], pulse_log[s][$] - ack_at[s]));
      end
      $display("[%0t] a go-back queued during its own walk reported after it, %0d and %0d cycles after the ACK",
               $time, pulse_log[s][$-1] - ack_at[s], pulse_log[s][$] - ack_at[s]);
      rtx_hold = 0;
      settle(t);
      settle(s);

      drain();
      ack_all_and_settle();
    endtask

    // Walks that end without a report on back_done_o
    task automatic test_goback_none();
      int s;
      timers_on = 1;
      tick_period = 0;

      // An ACK of every record withdraws the first offer
      ack_first_offer(10, '{100, 150, 200}, 40, "go-back ended by an ACK at its first offer");

      // An ACK of the first record ends the go-back, and the next expiry resends the rest
      s = 11;
      send_segments(s, '{100, 150, 200});
      hold_first_offer(s, 0);
      ack_to(s, model.at_index(s, 0).end_seq());
      run_for(40);
      expect_walk_gone(s, 0, "offer withdrawn under a partial ACK");
      rtx_hold = 0;
      run_goback(s, 1, 2, "next go-back");
      $display("[%0t] go-back ended by a partial ACK: no report, the next one reported", $time);
      settle(s);

      // The only popped resend is withdrawn while a later record is offered
      s = 12;
      send_segments(s, '{200, 300, 400, 500});
      hold_first_offer(s, 1);
      pop_one(s);
      ack_to(s, model.at_index(s, 1).end_seq());
      run_for(2);
      wait_offer_of(s, 2, "void walk");
      rtx_withdraw_due = 1;
      run_for(40);
      expect_walk_gone(s, 1, "withdrawn resend");
      rtx_note_hold = 0;
      rtx_hold = 0;
      $display("[%0t] go-back voided by the withdrawal of its only resend: no report", $time);
      settle(s);

      // CLOSED, SYN_SENT and OPEN stop a walk at its offer
      for (int kind = 0; kind < 3; kind++) begin
        string cause;
        s = 13 + kind;
        send_segments(s, '{100, 100});
        hold_first_offer(s, 0);
        if (kind == 0) begin
          cause = "CLOSED";
          model.state[s] = TCP_CLOSED;
        end else if (kind == 1) begin
          cause = "SYN_SENT";
          model.state[s] = TCP_SYN_SENT;
        end else begin
          cause = "OPEN";
          open_next(s);
        end
        run_for(30);
        expect_walk_gone(s, 0, "stopped walk");
        rtx_hold = 0;
        if (kind != 2) open_next(s);
        model.state[s] = TCP_ESTABLISHED;
        run_for(10);
        $display("[%0t] walk stopped by %s: no report", $time, cause);
      end

      // An ACK withdraws the only offer of a one-record go-back
      ack_first_offer(23, '{300}, 30, "one-record go-back ended by an ACK at its offer");

      // The popped resend is withdrawn in the cycle an ACK withdraws the last offer
      s = 24;
      send_segments(s, '{200, 300});
      hold_first_offer(s, 1);
      pop_one(s);
      cycle();
      wait_offer_of(s, 1, "void at the last offer");
      ack_to(s, model.nxt[s]);
      rtx_withdraw_due = 1;
      run_for(30);
      if (ack_at[s] != withdrawn_at) begin
        fail("void at the last offer: the ACK and the withdrawal are not in one cycle");
      end
      expect_walk_gone(s, 1, "void at the last offer");
      rtx_note_hold = 0;
      rtx_hold = 0;
      $display("[%0t] last offer withdrawn in the cycle its only resend was withdrawn: no report",
               $time);
      run_for(10);

      // CLOSED in the cycle the last record is popped
      s = 25;
      send_segments(s, '{150, 250});
      hold_first_offer(s, 0);
      pop_one(s);
      while (rtx_session >= 0) cycle();
      wait_offer_of(s, 1, "CLOSED at the last pop");
      model.state[s] = TCP_CLOSED;
      rtx_pop_now = 1;
      cycle();
      if (rtx_log.size() != 2 || pop_log[1] != now) fail("CLOSED at the last pop: no pop");
      wait_rtx_idle(s, 500);
      expect_reports(s, 0, "CLOSED at the last pop");
      rtx_hold = 0;
      open_next(s);
      model.state[s] = TCP_ESTABLISHED;
      run_for(10);
      $display("[%0t] CLOSED in the cycle of the last pop: no report", $time);

      // Fast retransmits of the only record and of the head record
      fast_retransmit_once(26, '{400}, "fast retransmit of the only record");
      fast_retransmit_once(16, '{100, 200}, "fast retransmit of the head record");

      drain();
      ack_all_and_settle();
    endtask

    // A go-back with no sent record ends at once, whatever another session's walk does
    task automatic test_goback_fin();
      int s;
      int t;
      timers_on = 1;
      tick_period = 0;

      // Idle engine
      s = 17;
      send_fin(s);
      clear_rtx_log();
      expire_lone_fin(s, 5, "lone FIN");
      if (rtx_log.size() != 0 || vif.rtx_busy[s]) fail("lone FIN: a resend was offered");
      $display("[%0t] lone FIN on an idle engine reported %0d cycles after the expiry", $time,
               pulse_log[s][$] - fired_at[s]);
      settle(s);

      // Another session's walk stalled at its offer
      t = 18;
      s = 19;
      send_segments(t, '{300, 300});
      hold_first_offer(t, 0);
      send_fin(s);
      expire_lone_fin(s, 2, "lone FIN behind a stalled walk");
      if (!vif.rtx_req_valid || vif.rtx_req.session != session_t'(t)) begin
        fail("lone FIN behind a stalled walk: the other offer did not wait");
      end
      run_for(5);
      if (vif.rtx_busy[s]) fail("lone FIN behind a stalled walk: rtx_busy_o still high");
      rtx_hold = 0;
      wait_rtx_idle(t, 1000);
      $display("[%0t] lone FIN reported 2 cycles after its expiry while another walk stalled",
               $time);
      settle(t);
      settle(s);

      // Another session's walk running
      t = 20;
      s = 21;
      send_segments(t, '{100, 100, 100, 100, 100, 100});
      clear_rtx_log();
      expire(t);
      while (rtx_log.size() == 0) cycle();
      send_fin(s);
      expire_lone_fin(s, 2, "lone FIN beside a running walk");
      if (!vif.rtx_busy[t] || rtx_log.size() >= 6) fail("lone FIN: the other walk was not running");
      wait_rtx_idle(t, 2000);
      if (rtx_log.size() != 6) fail("the running walk did not resend its 6 records");
      expect_goback(0, t, 0, 6, "running walk");
      $display("[%0t] lone FIN reported 2 cycles after its expiry while another walk ran", $time);
      settle(t);
      settle(s);

      // An OPEN in the cycle the lone FIN's go-back ends withholds the report
      s = 22;
      send_fin(s);
      mark_reports();
      expire(s);
      open_next(s);
      run_for(10);
      expect_reports(s, 0, "OPEN with the lone FIN's go-back");
      model.state[s] = TCP_ESTABLISHED;
      $display("[%0t] OPEN in the cycle the lone FIN's go-back ended: no report", $time);
      run_for(10);

      drain();
      ack_all_and_settle();
    endtask

    task automatic run();
      if (test == "timers" || test == "timers_random" || test == "spec" || test == "goback_room" ||
          test == "goback_withdrawn" || test == "goback_done" || test == "goback_none" ||
          test == "goback_fin")
      begin
        vif.cfg = '0;
        vif.cfg.rto_init = (test == "timers_random") ? 16'd20 : 16'd3;
        vif.cfg.rto_max = (test == "timers_random") ? 16'd160 : 16'd12;
        vif.cfg.retry_limit = (test == "timers_random") ? 4'd15 : 4'd3;
        vif.cfg.time_wait = 16'd5;
        reset();
        for (int s = 0; s < NUM_SESSIONS; s++) timer_clear(s);
      end else begin
        reset();
      end
      case (test)
        "random":      test_random(0);
        "short":       test_random(1);
        "partial_ack": test_partial_ack();
        "ring_full":   test_ring_full();
        "open":        test_open();
        "latency":     test_latency();
        "reset":       test_reset();
        "timers":      test_timers();
        "spec":        test_spec();
        "goback_room": test_goback_room();
        "goback_withdrawn": test_goback_withdrawn();
        "goback_done": test_goback_done();
        "goback_none": test_goback_none();
        "goback_fin":  test_goback_fin();
        "timers_random": begin
          timers_on = 1;
          for (int s = 0; s < NUM_SESSIONS; s++) begin
            model.wnd[s] = rng.chance(30) ? 32'd0 : (rng.chance(50) ? rng.range(0, 1500) : '1);
          end
          if (!$value$plusargs("tick_period=%d", tick_period)) tick_period = 16;
          dup_random  = 1;
          withdraw_random = 1;
          test_random(0);
        end
        "read_load":   test_read_load(12);
        "throughput": begin
          test_throughput(1460, 64);
          test_throughput(64, 256);
        end
        default:       fail({"unknown test ", test});
      endcase
      $display("[%0t] %0d checks", $time, checks);
      if (timers_on) begin
        $display(
            "[%0t] %0d ticks, %0d timer events, %0d RETRANSMIT events, %0d retransmitted frames",
            $time, ticks, tmr_events, rtx_events, rtx_frames);
        $display(
            "[%0t] go-back ends reported: %0d with no sent record, %0d at the last pop, %0d last acknowledged, %0d last withdrawn",
            $time, end_count[END_SKIP], end_count[END_LAST_POP], end_count[END_LAST_ACKED],
            end_count[END_LAST_WITHDRAWN]);
        $display(
            "[%0t] walk ends not reported: %0d early under an ACK, %0d void, %0d stopped, %0d fast",
            $time, end_count[END_EARLY], end_count[END_VOID], end_count[END_STOP],
            end_count[END_FAST]);
      end
      $display("TEST PASSED");
      $finish;
    endtask
  endclass

endpackage
