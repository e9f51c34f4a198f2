// Transmit path testbench classes

package tb_tx_pkg;
  import yl_pkg::*;

  localparam int NS = NUM_SESSIONS;
  localparam int AGE_LIMIT = 4;
  localparam int ELIG_RUN = 6;
  localparam int NUM_CLASSES = 3;
  localparam int STRAT_LAT = STRAT_RSP_LATENCY;
  localparam int BANK_WINDOW = 4000;

  typedef byte unsigned bytes_t[];

  // Ones' complement arithmetic, written independently of the RTL
  function automatic longint unsigned add_words(longint unsigned acc, bytes_t b, int start,
                                                int len);
    for (int i = 0; i < len; i += 2) begin
      int unsigned hi = b[start+i];
      int unsigned lo = (i + 1 < len) ? b[start+i+1] : 0;
      acc += (hi << 8) | lo;
    end
    return acc;
  endfunction

  function automatic logic [15:0] fold(longint unsigned acc);
    while (acc >> 16 != 0) acc = (acc & 'hFFFF) + (acc >> 16);
    return acc[15:0];
  endfunction

  function automatic logic [15:0] payload_sum(bytes_t data);
    return fold(add_words(0, data, 0, data.size()));
  endfunction

  function automatic bit chance(int permille);
    return $urandom_range(999, 0) < permille;
  endfunction

  // Committed segment, with its own copy of the payload
  class segment;
    int           session;
    seq_t         seq;
    int           len;
    csum_t        sum;
    byte unsigned data    [];
    int           busy;
    int           covered_at = -1;
  endclass

  // Transaction-level model of one session
  class session_model;
    sess_cfg_t    cfg;
    seq_t         snd_una;
    seq_t         snd_una_prev;
    seq_t         snd_nxt;
    seq_t         commit_tail;
    seq_t         rcv_nxt;
    segment       unsent       [          $];
    segment       sent         [          $];
    bit           ctl_pending;
    ctl_kind_e    ctl_kind;
    bit           rst_answer;
    seq_t         rst_seq;
    bit           outstanding;
    int           clear_cycle;
    bit           open;
    bit           closing;
    int           open_cycle;
    byte unsigned bank         [ BANK_BYTES];
    int           run          [NUM_CLASSES];
    bit           seen         [NUM_CLASSES] [NS];
  endclass

  // Frame expected on the wire, fixed at the prep handshake
  class exp_frame;
    tx_desc_t     desc;
    seq_t         ack;
    sess_cfg_t    cfg;
    global_cfg_t  gcfg;
    byte unsigned payload  [];
    segment       seg;
    int           hs_cycle;
  endclass

  // Knobs of one test
  class test_cfg;
    string name;
    int    sessions = 4;
    int    frames = 300;
    int    p_commit = 30;
    int    p_ctl = 10;
    int    p_rtx = 5;
    int    p_ack = 20;
    int    p_rcv = 20;
    int    p_refuse = 0;
    int    p_strat = 20;
    int    p_vlan = 500;
    int    p_reopen = 0;
    int    p_cover = 0;
    int    min_len = 1;
    int    max_len = 1460;
    bit    back_to_back = 0;
    bit    csum_zero = 0;
    bit    reset_mid = 0;
    bit    wrap = 0;
    bit    open_late = 0;
    int    max_cycles = 400000;
  endclass

  class tx_env;
    virtual tb_tx_if vif;
    test_cfg         tc;
    session_model    sm               [         NS];
    global_cfg_t     gcfg;
    segment          rtxq             [          $];
    segment          popped           [          $];
    exp_frame        expq             [          $];
    exp_frame        on_wire;
    int              cycle;

    // MAC model
    bit              mac_busy;
    bit              mac_collect;
    int              mac_start;
    int              ok_cycle;
    int              ok_since;
    int              end_cycle;
    byte unsigned    fbytes           [          $];

    // Lane monitor
    bit              lane_in_frame;
    byte unsigned    lane_bytes       [          $];
    byte unsigned    built            [          $] [$];
    int              lane_frames;

    // Bank model
    bit              rd_pending;
    bank_rd_t        rd_req;
    bit              refused_last;

    // Strategy port model
    int              strat_due        [          $];
    strat_op_e       strat_ops        [          $];
    refuse_e         strat_want       [          $];
    session_t        strat_sess       [          $];
    int              tpl_due          [          $];
    bit              tpl_bad;
    bit              strat_hold;
    strat_req_t      strat_cur;

    // Commands
    cmd_t            cmd_next;
    int              open_queue       [          $];
    bit              opened           [         NS];

    // Fairness
    int              class_run        [NUM_CLASSES];
    int              class_wait       [NUM_CLASSES];
    int              max_class_wait   [NUM_CLASSES];
    int              max_rr_gap;

    // Results
    int              frames_done;
    int              class_frames     [          4];
    int              prep_lat_min;
    int              prep_lat_max;
    int              prep_hs_cycle;
    bit              prep_wait;
    int              extra_idle_max;
    int              extra_idle_total;
    int              zero_tcp;
    int              answers;
    int              zero_ip;
    int              refusals;
    int              req_to_start_min;
    int              reopen_count;
    int              commit_cycle     [         NS];
    int              idle_lat_min;
    int              idle_lat_max;
    int              reopen_knob;
    int              early_flight     [         NS];
    int              open_lat_min;
    int              open_lat_max;
    int              withdrawn_rtx;
    int              covered_sent;

    function new(virtual tb_tx_if vif, test_cfg tc);
      this.vif = vif;
      this.tc  = tc;
      for (int s = 0; s < NS; s++) sm[s] = new();
      prep_lat_min = 1 << 30;
      idle_lat_min = 1 << 30;
      open_lat_min = 1 << 30;
      reopen_knob  = tc.p_reopen;
      foreach (commit_cycle[i]) commit_cycle[i] = -1;
      foreach (early_flight[i]) early_flight[i] = -1;
      req_to_start_min = 1 << 30;
      ok_cycle         = 0;
      ok_since         = -1;
    endfunction

    function void fail(string msg);
      $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
      $fatal(1, msg);
    endfunction

    // Configuration generator
    function sess_cfg_t random_cfg(int s);
      sess_cfg_t c;
      c.remote_mac  = {$urandom(), $urandom()};
      c.vlan_en     = chance(tc.p_vlan);
      c.vlan_tci    = $urandom();
      c.local_ip    = $urandom();
      c.remote_ip   = $urandom();
      c.local_port  = $urandom();
      c.remote_port = $urandom();
      c.mss         = 16'($urandom_range(1460, 536));
      c.iss         = tc.wrap ? 32'hFFFF_F000 + $urandom_range(4000, 0) : $urandom();
      if (tc.csum_zero && s == 0) begin
        logic [15:0] total;
        longint unsigned acc;
        c.vlan_en = 0;
        total = 16'(40 + 100);
        acc = 'h4500 + 'h4000 + {gcfg.ip_ttl, 8'h06} + c.local_ip[31:16] + c.local_ip[15:0]
            + c.remote_ip[31:16] + total;
        c.remote_ip[15:0] = ~fold(acc);
      end
      return c;
    endfunction

    function void reset_model();
      foreach (opened[s]) opened[s] = 0;
      rtxq.delete();
      popped.delete();
      expq.delete();
      strat_due.delete();
      strat_ops.delete();
      strat_want.delete();
      strat_sess.delete();
      tpl_due.delete();
      open_queue.delete();
      mac_busy    = 0;
      mac_collect = 0;
      ok_cycle    = 0;
      ok_since    = -1;
      end_cycle   = -1;
      rd_pending  = 0;
      lane_in_frame = 0;
      built.delete();
      strat_hold = 0;
      prep_wait  = 0;
      cmd_next   = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_run[c]  = 0;
        class_wait[c] = 0;
      end
      for (int s = 0; s < NS; s++) begin
        sm[s].open        = 0;
        sm[s].open_cycle  = -1;
        sm[s].closing     = 0;
        sm[s].outstanding = 0;
        sm[s].ctl_pending = 0;
        sm[s].rst_answer  = 0;
        sm[s].unsent.delete();
        sm[s].sent.delete();
        for (int c = 0; c < NUM_CLASSES; c++) begin
          sm[s].run[c] = 0;
          for (int w = 0; w < NS; w++) sm[s].seen[c][w] = 0;
        end
      end
    endfunction

    function void open_session(int s);
      sm[s].cfg          = random_cfg(s);
      sm[s].snd_una      = sm[s].cfg.iss;
      sm[s].snd_una_prev = sm[s].cfg.iss;
      sm[s].snd_nxt      = sm[s].cfg.iss;
      sm[s].commit_tail  = sm[s].cfg.iss;
      sm[s].rcv_nxt      = $urandom();
      sm[s].clear_cycle  = -10;
      open_queue.push_back(s);
    endfunction

    // Traffic generator, one step a cycle
    function void generate_traffic();
      int s;

      // Commit a segment
      s = $urandom_range(tc.sessions - 1, 0);
      if (chance(tc.p_commit) && sm[s].open && !sm[s].closing && sm[s].unsent.size() < 8) begin
        segment seg = new();
        int max = (tc.max_len < sm[s].cfg.mss) ? tc.max_len : sm[s].cfg.mss;
        int len = $urandom_range(max, tc.min_len);
        if (sm[s].unsent.size() == 0 && !sm[s].outstanding) commit_cycle[s] = cycle;
        if (tc.csum_zero && s == 0) len = 100;
        if (int'(sm[s].commit_tail - sm[s].snd_una) + len <= BANK_WINDOW) begin
          seg.session = s;
          seg.seq     = sm[s].commit_tail;
          seg.len     = len;
          seg.data    = new[len];
          foreach (seg.data[i]) seg.data[i] = 8'($urandom());
          if (tc.csum_zero && s == 0) force_zero_csum(seg);
          seg.sum = payload_sum(seg.data);
          foreach (seg.data[i]) sm[s].bank[(seg.seq+i)%BANK_BYTES] = seg.data[i];
          sm[s].commit_tail += len;
          sm[s].unsent.push_back(seg);
        end
      end

      // Raise a control request
      s = $urandom_range(tc.sessions - 1, 0);
      if (chance(
              tc.p_ctl
          ) && sm[s].open && !sm[s].closing && !sm[s].ctl_pending &&
              !(tc.csum_zero && s == 0)) begin
        sm[s].ctl_pending = 1;
        sm[s].ctl_kind    = ctl_kind_e'($urandom_range(4, 0));

        // Make some RSTs the SYN_SENT answer, at a sequence of their own
        sm[s].rst_answer  = sm[s].ctl_kind == CTL_RST && chance(500);
        sm[s].rst_seq     = $urandom();
      end

      // Queue a retransmission
      s = $urandom_range(tc.sessions - 1, 0);
      if (chance(
              tc.p_rtx
          ) && sm[s].open && !sm[s].closing && sm[s].sent.size() > 0 && rtxq.size() < 6) begin
        segment seg = sm[s].sent[$urandom_range(sm[s].sent.size()-1, 0)];
        seg.busy++;
        rtxq.push_back(seg);
      end

      // Acknowledge the oldest sent segment
      s = $urandom_range(tc.sessions - 1, 0);
      if (chance(tc.p_ack) && sm[s].sent.size() > 0 && sm[s].sent[0].busy == 0) begin
        segment seg = sm[s].sent.pop_front();
        sm[s].snd_una = seg.seq + seg.len;
      end

      // Cover a resend that waits in the prep slot with an ACK of its session
      if (tc.p_cover > 0 && expq.size() > 0 && expq[0].desc.cls == CLS_RTX && chance(tc.p_cover))
        ack_past(expq[0].seg);

      // Move the receive side
      s = $urandom_range(tc.sessions - 1, 0);
      if (chance(tc.p_rcv) && !(tc.csum_zero && s == 0)) begin
        sm[s].rcv_nxt += $urandom_range(1500, 1);
      end

      // Close a session, then reopen it with a new configuration once it is idle
      s = $urandom_range(tc.sessions - 1, 0);
      if (chance(tc.p_reopen) && sm[s].open) sm[s].closing = 1;
      for (int c = 0; c < tc.sessions; c++) begin
        if (sm[c].closing && sm[c].unsent.size() == 0 && !sm[c].ctl_pending
            && !sm[c].outstanding && cycle > sm[c].clear_cycle + 2 && !in_rtxq(
                c
            ) && open_queue.size() == 0) begin
          sm[c].open    = 0;
          sm[c].closing = 0;
          sm[c].sent.delete();
          reopen_count++;
          open_session(c);
        end
      end
    endfunction

    // ACK every sent segment of the session up to the end of this one
    function void ack_past(segment seg);
      session_model m = sm[seg.session];
      if (seg.covered_at >= 0) return;
      m.snd_una = seg.seq + seg.len;
      while (m.sent.size() > 0 && int'(m.snd_una - (m.sent[0].seq + m.sent[0].len)) >= 0) begin
        segment done = m.sent.pop_front();
        done.covered_at = cycle + 1;
      end
      if (seg.covered_at < 0) fail("covered resend was not among the sent segments");
    endfunction

    function bit in_rtxq(int s);
      foreach (rtxq[i]) if (rtxq[i].session == s) return 1;
      foreach (popped[i]) if (popped[i].session == s) return 1;
      return 0;
    endfunction

    // Choose the last payload word so that the TCP checksum comes out as 0x0000
    function void force_zero_csum(segment seg);
      session_model           m = sm[seg.session];
      longint unsigned        acc;
      logic            [15:0] word;
      int                     n = seg.len;
      seg.data[n-2] = 0;
      seg.data[n-1] = 0;
      acc = m.cfg.local_ip[31:16] + m.cfg.local_ip[15:0] + m.cfg.remote_ip[31:16]
          + m.cfg.remote_ip[15:0] + 6 + (20 + n);
      acc += m.cfg.local_port + m.cfg.remote_port + seg.seq[31:16] + seg.seq[15:0];
      acc += m.rcv_nxt[31:16] + m.rcv_nxt[15:0] + 'h5018 + gcfg.rcv_wnd;
      acc = add_words(acc, seg.data, 0, n);
      word = ~fold(acc);
      seg.data[n-2] = word[15:8];
      seg.data[n-1] = word[7:0];
    endfunction

    // Drive the inputs of this cycle
    task drive();
      vif.cmd  = cmd_next;
      cmd_next = '0;
      if (open_queue.size() > 0 && cycle % 3 == 0) begin
        int s = open_queue.pop_front();
        vif.sess_cfg[s] = sm[s].cfg;
        cmd_next = '{valid: 1'b1, op: CMD_OPEN, session: session_t'(s)};
        opened[s] = 1;
        sm[s].open = 1;
        sm[s].open_cycle = cycle + 1;
      end
      for (int s = 0; s < NS; s++) begin
        session_model m = sm[s];
        m.snd_una_prev = vif.status[s].snd_una;
        vif.status[s] = '{
            state: m.open ? TCP_ESTABLISHED : TCP_CLOSED,
            close_pending: 1'b0,
            snd_una: m.snd_una,
            snd_nxt: m.snd_nxt,
            commit_tail: m.commit_tail,
            rcv_nxt: m.rcv_nxt,
            snd_wnd: 32'd65535,
            eff_mss: m.cfg.mss,
            peer_wscale: 4'd0
        };
        vif.data_req[s] = m.open && m.unsent.size() > 0;
        vif.unsent_valid[s] = m.unsent.size() > 0;
        vif.unsent_len[s] = m.unsent.size() > 0 ? len_t'(m.unsent[0].len) : '0;
        vif.unsent_sum[s] = m.unsent.size() > 0 ? m.unsent[0].sum : '0;
        vif.ctl_req[s] = m.open && m.ctl_pending;
        vif.ctl_kind[s] = m.ctl_pending ? m.ctl_kind : CTL_ACK;
        vif.rst_answer[s] = m.ctl_pending && m.rst_answer;
        vif.rst_seq[s] = m.rst_seq;
      end
      vif.rtx_req_valid = rtxq.size() > 0;
      vif.rtx_req = '0;
      if (rtxq.size() > 0) begin
        vif.rtx_req = '{
            cls: CLS_RTX,
            kind: CTL_ACK,
            session: session_t'(rtxq[0].session),
            seq: rtxq[0].seq,
            len: len_t'(rtxq[0].len),
            sum: rtxq[0].sum
        };
      end

      // Bank answers, refused at most one cycle in a row
      vif.bank_rd_ready = !(chance(tc.p_refuse) && !refused_last);
      refused_last = !vif.bank_rd_ready;
      vif.bank_rd_data_valid = rd_pending;
      if (rd_pending) begin
        for (int i = 0; i < LINE_BYTES; i++) begin
          vif.bank_rd_data[8*i+:8] = sm[rd_req.session].bank[{rd_req.line, 4'(i)}];
        end
      end else begin
        vif.bank_rd_data = {$urandom(), $urandom(), $urandom(), $urandom()};
      end

      // MAC model
      vif.model_start_ok_next = !mac_busy && cycle >= ok_cycle;
      vif.model_tx_end = '0;
      if (cycle == end_cycle) vif.model_tx_end.valid = 1'b1;

      // Strategy requests, held until taken
      if (!strat_hold && chance(tc.p_strat)) begin
        strat_hold = 1;
        strat_cur = '{
            op: strat_op_e'($urandom_range(3, 0)),
            session: session_t'($urandom()),
            template_id: template_t'($urandom()),
            field: 2'($urandom()),
            value: {$urandom(), $urandom()}
        };
      end
      vif.strat_valid = strat_hold;
      vif.strat_req = strat_cur;
      vif.tpl_wr = '0;
      // One template write at a time, and none sets VALID, so every ARM still finds no template
      if (chance(tc.p_strat) && tpl_due.size() == 0)
        vif.tpl_wr = '{valid: 1'b1, addr: 13'($urandom()), data: $urandom() & ~32'd1};
    endtask

    // Check and account for the outputs of this cycle
    function void sample ();
      if (vif.rtx_withdrawn) withdrawn(vif.rtx_withdrawn_session);
      check_spec_idle();
      check_in_flight();
      check_templates();
      check_strategy();
      sample_bank();
      if (vif.rtx_req_pop) begin
        if (rtxq.size() == 0) fail("retransmit pop with an empty queue");
        popped.push_back(rtxq.pop_front());
      end
      update_runs();
      if (vif.prep_valid && vif.prep_ready) handshake(vif.prep_desc);
      if (prep_wait && vif.prep_done) begin
        int lat = cycle - prep_hs_cycle;
        prep_wait = 0;
        if (lat < prep_lat_min) prep_lat_min = lat;
        if (lat > prep_lat_max) prep_lat_max = lat;
      end
      mac_sample();
      if (vif.use_mac) lane_sample();
      if (vif.tx_note.valid) note(vif.tx_note);
    endfunction

    // A withdrawn resend must be the covered one in the prep slot, and its session is free again
    function void withdrawn(session_t s);
      exp_frame     e;
      session_model m;
      if (expq.size() == 0) fail("resend withdrawn with nothing in the prep slot");
      e = expq[0];
      if (e.desc.cls != CLS_RTX || e.desc.session != s)
        fail($sformatf("withdrawal of session %0d reported for another frame", s));
      if (e.seg.covered_at < 0 || e.seg.covered_at >= cycle)
        fail("resend withdrawn that no ACK covers");
      void'(expq.pop_front());
      e.seg.busy--;
      m = sm[s];
      m.outstanding = 0;
      m.clear_cycle = cycle - 2;
      prep_wait = 0;
      withdrawn_rtx++;
    endfunction

    // Template build time from the OPEN pulse, and no template for a session not opened since reset
    function void check_templates();
      for (int s = 0; s < NS; s++)
        if (vif.hdr_valid[s] && !opened[s]) fail($sformatf("template of session %0d valid without an OPEN", s));
      for (int s = 0; s < tc.sessions; s++) begin
        if (sm[s].open_cycle >= 0 && cycle == sm[s].open_cycle + 1 && vif.hdr_valid[s])
          fail("template still valid after OPEN");
        if (sm[s].open_cycle >= 0 && cycle > sm[s].open_cycle + 1 && vif.hdr_valid[s]) begin
          int lat = cycle - sm[s].open_cycle;
          if (lat < open_lat_min) open_lat_min = lat;
          if (lat > open_lat_max) open_lat_max = lat;
          sm[s].open_cycle = -1;
        end
      end
    endfunction

    // The in-flight bit covers the grant up to two cycles after the note
    function void check_in_flight();
      for (int s = 0; s < tc.sessions; s++) begin
        bit held = sm[s].outstanding || cycle < sm[s].clear_cycle + 2;
        if (held && !vif.in_flight[s]) fail($sformatf("in-flight bit of session %0d low", s));
        if (cycle == sm[s].clear_cycle + 2 && vif.in_flight[s])
          fail($sformatf("in-flight bit of session %0d still high after the note", s));
        if (!held && vif.in_flight[s]) begin
          if (early_flight[s] < 0) early_flight[s] = cycle;
          else if (cycle - early_flight[s] >= 2) fail("in-flight bit set without a grant");
        end else begin
          early_flight[s] = -1;
        end
      end
    endfunction

    function void check_spec_idle();
      if (vif.spec_busy != '0 || vif.cap_wr.valid || vif.spec_commit.valid
          || vif.late_merge.mask != '0 || vif.mac_abort || vif.tx_start_spec
          || vif.spec_sched.armed || vif.spec_sched.go)
        fail("speculative output active");
    endfunction

    // Expected arm refusal while no template can be valid
    function refuse_e arm_reason(session_t s);
      if (vif.status[s].state != TCP_ESTABLISHED) return REFUSE_NOT_ESTAB;
      if (vif.status[s].close_pending) return REFUSE_CLOSE_PEND;
      if (vif.status[s].commit_tail != vif.status[s].snd_nxt) return REFUSE_UNSENT;
      return REFUSE_TEMPLATE;
    endfunction

    function void check_strategy();
      if (vif.strat_valid && vif.strat_ready) begin
        strat_due.push_back(cycle + STRAT_LAT);
        strat_ops.push_back(vif.strat_req.op);
        strat_want.push_back(vif.strat_req.op == STRAT_ARM ? arm_reason(vif.strat_req.session)
                                                           : REFUSE_NOT_ARMED);
        strat_sess.push_back(vif.strat_req.session);
        strat_hold = 0;
      end
      if (vif.strat_rsp_valid) begin
        strat_op_e op;
        refuse_e   want;
        session_t  sess;
        if (strat_due.size() == 0 || strat_due[0] != cycle) fail("strategy response out of slot");
        void'(strat_due.pop_front());
        op   = strat_ops.pop_front();
        want = strat_want.pop_front();
        sess = strat_sess.pop_front();
        if (vif.strat_rsp.op != op || vif.strat_rsp.accepted || vif.strat_rsp.reason != want)
          fail("strategy response fields");
        if (vif.spec_evt.valid != (op == STRAT_ARM))
          fail("arm refusal event presence");
        if (vif.spec_evt.valid && (vif.spec_evt.session != sess || vif.spec_evt.code != EVT_ARM_REFUSED
            || vif.spec_evt.reason != 8'(want)))
          fail("arm refusal event fields");
      end else if (strat_due.size() > 0 && strat_due[0] <= cycle) begin
        fail("strategy response missing");
      end else if (vif.spec_evt.valid) begin
        fail("arm refusal event without a response");
      end
      if (vif.tpl_wr.valid) begin
        tpl_due.push_back(cycle + 64);
        tpl_bad = !vif.tpl_wr.addr[12] && vif.tpl_wr.addr[4:3] == 2'b11;
      end
      if (vif.tpl_rsp.valid) begin
        if (tpl_due.size() == 0 || vif.tpl_rsp.err != tpl_bad)
          fail("template write response");
        void'(tpl_due.pop_front());
      end else if (tpl_due.size() > 0 && tpl_due[0] <= cycle) begin
        fail("template write response missing");
      end
    endfunction

    function void sample_bank();
      rd_pending = vif.bank_rd_valid && vif.bank_rd_ready;
      if (vif.bank_rd_valid && !vif.bank_rd_ready) refusals++;
      if (rd_pending) begin
        rd_req = vif.bank_rd;
        if (!sm[rd_req.session].open) fail("bank read for a closed session");
      end
    endfunction

    // Eligibility as the scheduler should see it
    function bit eligible(int s, int c);
      session_model m = sm[s];
      bit free = m.open && !m.outstanding && cycle >= m.clear_cycle + 2 && vif.hdr_valid[s];
      case (c)
        1: return free && vif.data_req[s];
        2: return free && vif.ctl_req[s];
        default: return 0;
      endcase
    endfunction

    function void update_runs();
      bit any[NUM_CLASSES];
      for (int c = 0; c < NUM_CLASSES; c++) any[c] = 0;
      for (int s = 0; s < tc.sessions; s++) begin
        for (int c = 1; c < NUM_CLASSES; c++) begin
          if (eligible(s, c)) begin
            sm[s].run[c]++;
            any[c] = 1;
          end else begin
            sm[s].run[c] = 0;
          end
        end
      end
      if (rtxq.size() > 0) begin
        session_model m = sm[rtxq[0].session];
        any[0] = !m.outstanding && cycle >= m.clear_cycle + 2 && vif.hdr_valid[rtxq[0].session];
      end
      for (int c = 0; c < NUM_CLASSES; c++) class_run[c] = any[c] ? class_run[c] + 1 : 0;
    endfunction

    // Descriptor against the model, then the fairness accounting
    function void handshake(tx_desc_t d);
      exp_frame     e = new();
      int           s = d.session;
      int           c;
      session_model m;
      if (s >= tc.sessions) fail("descriptor for an unused session");
      m = sm[s];
      if (!m.open || !vif.hdr_valid[s]) fail("descriptor for a session without a template");
      if (m.outstanding || cycle < m.clear_cycle + 2) fail("session granted while in flight");
      if (expq.size() != 0) fail("descriptor accepted while the prep slot holds a frame");
      e.desc = d;
      e.cfg = m.cfg;
      e.gcfg = gcfg;
      e.hs_cycle = cycle;
      case (d.cls)
        CLS_DATA: begin
          segment seg;
          c = 1;
          if (m.unsent.size() == 0) fail("data grant with nothing unsent");
          seg = m.unsent[0];
          if (d.seq != m.snd_nxt || d.seq != seg.seq || d.len != seg.len || d.sum != seg.sum)
            fail("data descriptor does not match the unsent segment");
          e.payload = seg.data;
        end
        CLS_RTX: begin
          segment seg;
          c = 0;
          if (popped.size() == 0) fail("retransmit grant without a pop");
          seg = popped.pop_front();
          if (s != seg.session || d.seq != seg.seq || d.len != seg.len || d.sum != seg.sum)
            fail("retransmit descriptor does not match the popped request");
          e.payload = seg.data;
          e.seg = seg;
        end
        CLS_CTRL: begin
          seq_t want;
          c = 2;
          if (!m.ctl_pending) fail("control grant without a request");
          if (d.kind != (m.rst_answer ? CTL_RST_ANSWER : m.ctl_kind)) fail("control kind");
          case (d.kind)
            CTL_SYN:        want = m.cfg.iss;
            CTL_FIN:        want = vif.status[d.session].commit_tail;
            CTL_PROBE:      want = m.snd_una_prev - 1;
            CTL_RST_ANSWER: want = m.rst_seq;
            default:        want = m.snd_nxt;
          endcase
          if (d.seq != want || d.len != 0) fail("control descriptor sequence or length");
          e.payload = new[0];
        end
        default: fail("speculative class granted");
      endcase
      e.ack = (d.cls == CLS_CTRL && (d.kind == CTL_SYN || d.kind == CTL_RST_ANSWER)) ? '0 :
          m.rcv_nxt;
      m.outstanding = 1;
      expq.push_back(e);
      prep_hs_cycle = cycle;
      prep_wait = 1;

      // Aging: a class waits at most AGE_LIMIT + 2 decisions
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (k == c) class_wait[k] = 0;
        else if (class_run[k] >= ELIG_RUN) class_wait[k]++;
        else class_wait[k] = 0;
        if (class_wait[k] > max_class_wait[k]) max_class_wait[k] = class_wait[k];
        if (class_wait[k] > AGE_LIMIT + 2) fail($sformatf("class %0d passed over too often", k));
      end

      // Round robin: nobody is served twice while another session waits
      if (c != 0) begin
        for (int w = 0; w < tc.sessions; w++) begin
          if (w == s || sm[w].run[c] < ELIG_RUN) begin
            for (int g = 0; g < NS; g++) sm[w].seen[c][g] = 0;
          end else begin
            int n = 0;
            if (sm[w].seen[c][s])
              fail($sformatf("session %0d served twice while %0d waited", s, w));
            sm[w].seen[c][s] = 1;
            for (int g = 0; g < NS; g++) n += sm[w].seen[c][g];
            if (n > max_rr_gap) max_rr_gap = n;
          end
        end
      end
    endfunction

    // MAC model: word collection, frame end, next start
    function void mac_sample();
      if (vif.tx_start) begin
        int extra;
        if (mac_busy) fail("start while a frame is on the wire");
        if (expq.size() == 0) fail("start without a prepared frame");
        on_wire = expq.pop_front();
        extra   = cycle - ok_since - 1;
        if (frames_done >= 4) begin
          if (extra > extra_idle_max) extra_idle_max = extra;
          extra_idle_total += extra;
          if (tc.back_to_back && extra != 0) fail($sformatf("%0d idle cycles before start", extra));
        end
        if (cycle - on_wire.hs_cycle < req_to_start_min)
          req_to_start_min = cycle - on_wire.hs_cycle;
        if (on_wire.desc.cls == CLS_DATA && commit_cycle[on_wire.desc.session] >= 0) begin
          int lat = cycle - commit_cycle[on_wire.desc.session] - 1;
          if (ok_since >= 0 && ok_since <= commit_cycle[on_wire.desc.session]) begin
            if (lat < idle_lat_min) idle_lat_min = lat;
            if (lat > idle_lat_max) idle_lat_max = lat;
          end
        end
        commit_cycle[on_wire.desc.session] = -1;

        // A resend may start only up to two cycles after the ACK that covers it
        if (on_wire.desc.cls == CLS_RTX && on_wire.seg.covered_at >= 0) begin
          if (cycle > on_wire.seg.covered_at + 2)
            fail($sformatf("resend started %0d cycles after an ACK covered it",
                           cycle - on_wire.seg.covered_at));
          covered_sent++;
        end
        mac_busy    = 1;
        mac_collect = 1;
        mac_start   = cycle;
        ok_since    = -1;
        fbytes.delete();
      end else if (vif.start_ok_next && ok_since < 0) begin
        ok_since = cycle;
      end
      if (mac_collect) begin
        int n;
        if (!vif.tx_word_valid) fail("builder missed a word");
        n = 0;
        for (int i = 0; i < 8; i++) begin
          if (vif.tx_word.keep[i]) begin
            if (i != n) fail("keep not contiguous");
            fbytes.push_back(vif.tx_word.data[8*i+:8]);
            n++;
          end
        end
        if (n == 0) fail("empty word");
        if (vif.tx_word.last) begin
          int wire_bytes;
          int tpos;
          mac_collect = 0;
          check_frame(fbytes, on_wire);
          if (vif.use_mac) built.push_back(fbytes);
          wire_bytes = ((fbytes.size() < 60) ? 60 : fbytes.size()) + 4;
          tpos       = 8 * (mac_start + 2) + wire_bytes;
          ok_cycle   = (tpos + 12 + 7) / 8 - 2;
          end_cycle  = cycle + 2;
        end else if (n != 8) begin
          fail("short word before the last");
        end
      end else if (vif.tx_word_valid) begin
        fail("word outside a frame");
      end
    endfunction

    function void note(tx_note_t nt);
      session_model m;
      if (!mac_busy || cycle != end_cycle) fail("note outside the commit point");
      mac_busy = 0;
      if (nt.session != on_wire.desc.session || nt.cls != on_wire.desc.cls || nt.seq != on_wire.desc.seq
          || nt.len != on_wire.desc.len || nt.aborted)
        fail("send note fields");
      if (nt.cls == CLS_CTRL && nt.kind != on_wire.desc.kind) fail("send note kind");
      if (nt.ack != on_wire.ack) fail("send note ack");
      m = sm[nt.session];
      m.outstanding = 0;
      m.clear_cycle = cycle;
      case (nt.cls)
        CLS_DATA: begin
          segment seg = m.unsent.pop_front();
          m.snd_nxt += seg.len;
          m.sent.push_back(seg);
        end
        CLS_CTRL: m.ctl_pending = 0;
        default:  on_wire.seg.busy--;
      endcase
      frames_done++;
      class_frames[nt.cls]++;
    endfunction

    // 25GMII lane monitor: preamble, FCS and padding, then the bytes against the builder words
    function void lane_sample();
      for (int i = 0; i < 8; i++) begin
        byte unsigned d = vif.xgmii_txd[8*i+:8];
        bit           c = vif.xgmii_txc[i];
        if (!lane_in_frame) begin
          if (c && d == XGMII_START) begin
            if (i != 0) fail("start character outside lane 0");
            lane_in_frame = 1;
            lane_bytes.delete();
          end else if (!(c && d == XGMII_IDLE)) begin
            fail($sformatf("unexpected lane byte %02x between frames", d));
          end
        end else if (c) begin
          if (d != XGMII_TERM) fail($sformatf("control %02x inside a frame", d));
          lane_in_frame = 0;
          lane_frame();
        end else begin
          lane_bytes.push_back(d);
        end
      end
    endfunction

    function void lane_frame();
      int                  n = lane_bytes.size();
      logic         [31:0] crc = '1;
      byte unsigned        want                  [$];
      if (n < 7 + 64) fail("frame on the lane shorter than 64 bytes");
      for (int i = 0; i < 7; i++) begin
        if (lane_bytes[i] != ((i == 6) ? ETH_SFD : ETH_PREAMBLE)) fail("preamble");
      end
      for (int i = 7; i < n - 4; i++) begin
        crc ^= lane_bytes[i];
        for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
      crc = ~crc;
      if ({lane_bytes[n-1], lane_bytes[n-2], lane_bytes[n-3], lane_bytes[n-4]} != crc)
        fail("FCS on the lane");
      if (built.size() == 0) fail("frame on the lane that the builder never sent");
      want = built.pop_front();
      while (want.size() < 60) want.push_back(0);
      if (want.size() != n - 11) fail("frame length on the lane");
      foreach (want[i]) if (lane_bytes[7+i] != want[i]) fail($sformatf("lane byte %0d", i));
      lane_frames++;
    endfunction

    // Decode one frame and check every field
    function void check_frame(byte unsigned q[$], exp_frame e);
      byte unsigned           f     [];
      int                     ip;
      int                     tcp;
      int                     thl;
      int                     len;
      bit                     syn;
      tcp_flags_t             flags;
      longint unsigned        acc;
      logic            [15:0] want;
      f = new[q.size()];
      foreach (q[i]) f[i] = q[i];
      syn = e.desc.cls == CLS_CTRL && e.desc.kind == CTL_SYN;
      thl = syn ? 28 : 20;
      len = e.desc.len;
      ip  = e.cfg.vlan_en ? 18 : 14;
      tcp = ip + 20;
      if (f.size() != tcp + thl + len) fail($sformatf("frame length %0d", f.size()));

      // Ethernet and 802.1Q
      if ({f[0], f[1], f[2], f[3], f[4], f[5]} != e.cfg.remote_mac) fail("destination MAC");
      if ({f[6], f[7], f[8], f[9], f[10], f[11]} != e.gcfg.local_mac) fail("source MAC");
      if (e.cfg.vlan_en && {f[12], f[13], f[14], f[15]} != {16'h8100, e.cfg.vlan_tci})
        fail("VLAN tag");
      if ({f[ip-2], f[ip-1]} != 16'h0800) fail("EtherType");

      // IPv4
      if (f[ip] != 8'h45 || f[ip+1] != 0) fail("IPv4 version, IHL or TOS");
      if ({f[ip+2], f[ip+3]} != 16'(20 + thl + len)) fail("IPv4 total length");
      if ({f[ip+4], f[ip+5], f[ip+6], f[ip+7]} != 32'h0000_4000) fail("IPv4 ID or flags");
      if (f[ip+8] != e.gcfg.ip_ttl || f[ip+9] != 8'd6) fail("IPv4 TTL or protocol");
      if ({f[ip+12], f[ip+13], f[ip+14], f[ip+15]} != e.cfg.local_ip) fail("IPv4 source");
      if ({f[ip+16], f[ip+17], f[ip+18], f[ip+19]} != e.cfg.remote_ip) fail("IPv4 destination");
      acc  = add_words(0, f, ip, 10) + add_words(0, f, ip + 12, 8);
      want = ~fold(acc);
      if ({f[ip+10], f[ip+11]} != want) fail("IPv4 header checksum");
      if (fold(add_words(0, f, ip, 20)) != 16'hFFFF) fail("IPv4 header does not verify");
      if (want == 0) zero_ip++;

      // TCP
      flags = f[tcp+13];
      if ({f[tcp], f[tcp+1]} != e.cfg.local_port) fail("TCP source port");
      if ({f[tcp+2], f[tcp+3]} != e.cfg.remote_port) fail("TCP destination port");
      if ({f[tcp+4], f[tcp+5], f[tcp+6], f[tcp+7]} != e.desc.seq) fail("TCP sequence");
      if ({f[tcp+8], f[tcp+9], f[tcp+10], f[tcp+11]} != e.ack) fail("TCP acknowledgment");
      if (f[tcp+12] != 8'(thl / 4 << 4)) fail("TCP data offset");
      if (flags != expected_flags(e.desc)) fail("TCP flags");
      if (e.desc.cls == CLS_CTRL && e.desc.kind == CTL_RST_ANSWER) answers++;
      if ({f[tcp+14], f[tcp+15]} != e.gcfg.rcv_wnd) fail("TCP window");
      if ({f[tcp+18], f[tcp+19]} != 0) fail("TCP urgent pointer");
      if (syn && {f[tcp+20], f[tcp+21], f[tcp+22], f[tcp+23], f[tcp+24], f[tcp+25], f[tcp+26],
                  f[tcp+27]} != {16'h0204, e.cfg.mss, 16'h0103, 8'h03, 4'h0, e.gcfg.rcv_wscale})
        fail("SYN options");
      acc = e.cfg.local_ip[31:16] + e.cfg.local_ip[15:0] + e.cfg.remote_ip[31:16]
          + e.cfg.remote_ip[15:0] + 6 + thl + len;
      acc = add_words(acc, f, tcp, 16);
      acc = add_words(acc, f, tcp + 18, thl - 18 + len);
      want = ~fold(acc);
      if ({f[tcp+16], f[tcp+17]} != want) begin
        fail($sformatf("TCP checksum %04x, expected %04x", {f[tcp+16], f[tcp+17]}, want));
      end
      if (want == 0) zero_tcp++;

      // Payload against the segment copy and the bank model
      for (int i = 0; i < len; i++) begin
        if (f[tcp+thl+i] != e.payload[i]) fail($sformatf("payload byte %0d", i));
        if (f[tcp+thl+i] != sm[e.desc.session].bank[(e.desc.seq+i)%BANK_BYTES])
          fail($sformatf("payload byte %0d differs from the bank", i));
      end
    endfunction

    function tcp_flags_t expected_flags(tx_desc_t d);
      tcp_flags_t fl = '0;
      if (d.cls != CLS_CTRL) begin
        fl.ack = 1;
        fl.psh = 1;
      end else begin
        case (d.kind)
          CTL_SYN: fl.syn = 1;
          CTL_FIN: {fl.fin, fl.ack} = 2'b11;
          CTL_RST: {fl.rst, fl.ack} = 2'b11;
          CTL_RST_ANSWER: fl.rst = 1;
          default: fl.ack = 1;
        endcase
      end
      return fl;
    endfunction

    // Reset checks: every valid and ready output low
    function void check_in_reset();
      if (vif.prep_valid || vif.prep_ready || vif.tx_start || vif.tx_word_valid
          || vif.bank_rd_valid || vif.strat_ready || vif.strat_rsp_valid || vif.tpl_rsp.valid
          || vif.rtx_req_pop || vif.tx_note.valid || vif.hdr_valid != '0 || vif.in_flight != '0)
        fail("output active in reset");
    endfunction

    task cycle_step();
      @(negedge vif.clk);
      cycle++;
      if (cycle > tc.max_cycles) fail("watchdog: cycle bound reached");
      drive();
      #1;
      sample ();
      generate_traffic();
    endtask

    task reset_phase(int cycles);
      vif.rst_n = 0;
      reset_model();
      repeat (cycles) begin
        @(negedge vif.clk);
        cycle++;
        drive();
        vif.model_tx_end = '0;
        vif.bank_rd_data_valid = 0;
        #1;
        check_in_reset();
      end
      rd_pending = 0;
      strat_due.delete();
      strat_ops.delete();
      strat_want.delete();
      strat_sess.delete();
      tpl_due.delete();
      vif.rst_n = 1;
    endtask

    task open_all();
      logic [NS-1:0] others;
      for (int s = tc.open_late ? 1 : 0; s < tc.sessions; s++) open_session(s);

      // Leave the builder idle for a while before session 0 is opened
      if (tc.open_late) begin
        others = sess_mask() & ~NS'(1);
        do
          cycle_step();
        while (open_queue.size() > 0 || (vif.hdr_valid & others) != others);
        repeat (60) cycle_step();
        open_session(0);
      end
      do
        cycle_step();
      while (open_queue.size() > 0 || (vif.hdr_valid & sess_mask()) != sess_mask());
    endtask

    function logic [NS-1:0] sess_mask();
      return (tc.sessions >= NS) ? '1 : ((NS'(1) << tc.sessions) - 1);
    endfunction

    task run();
      gcfg            = '0;
      gcfg.local_mac  = {$urandom(), $urandom()};
      gcfg.rcv_wnd    = $urandom();
      gcfg.rcv_wscale = 4'($urandom_range(14, 0));
      gcfg.ip_ttl     = 8'($urandom_range(255, 1));
      vif.cfg         = gcfg;
      for (int s = 0; s < NS; s++) vif.sess_cfg[s] = '0;
      reset_phase(5);
      $display("[%0d] reset released, opening %0d sessions", cycle, tc.sessions);

      // A command in the first cycle after reset
      open_all();
      $display("[%0d] templates built", cycle);
      while (frames_done < tc.frames) begin
        cycle_step();
        if (cycle % 20000 == 0) $display("[%0d] %0d frames", cycle, frames_done);
        if (tc.reset_mid && frames_done >= tc.frames / 2 && mac_busy) begin
          $display("[%0d] reset in mid-frame", cycle);
          tc.reset_mid = 0;
          reset_phase(4);
          open_all();
          $display("[%0d] templates rebuilt after reset", cycle);
        end
      end
      drain();
      report();
    endtask

    // Let the last frames finish before the final counts
    task drain();
      tc.p_commit = 0;
      tc.p_ctl    = 0;
      tc.p_rtx    = 0;
      tc.p_reopen = 0;
      repeat (400) cycle_step();
    endtask

    function void report();
      $display("frames %0d (rtx %0d, data %0d, control %0d), %0d cycles", frames_done,
               class_frames[CLS_RTX], class_frames[CLS_DATA], class_frames[CLS_CTRL], cycle);
      $display("prep latency %0d..%0d cycles, handshake to start at least %0d cycles",
               prep_lat_min, prep_lat_max, req_to_start_min);
      if (idle_lat_max > 0)
        $display("idle port, data request to start: %0d..%0d cycles", idle_lat_min, idle_lat_max);
      $display("OPEN to template valid: %0d..%0d cycles", open_lat_min, open_lat_max);
      $display("extra idle before start: max %0d, total %0d", extra_idle_max, extra_idle_total);
      $display("longest class wait %0d/%0d/%0d decisions, longest round-robin wait %0d grants",
               max_class_wait[0], max_class_wait[1], max_class_wait[2], max_rr_gap);
      if (vif.use_mac) begin
        $display("frames checked on the lane %0d", lane_frames);
        if (lane_frames + 1 < frames_done) fail("frames missing on the lane");
      end
      $display("bank refusals %0d, reopens %0d, zero checksums tcp %0d ip %0d", refusals,
               reopen_count, zero_tcp, zero_ip);
      $display("SYN_SENT RST answers checked on the lane %0d", answers);
      if (tc.p_cover > 0) begin
        $display("covered resends withdrawn %0d, started within two cycles of their ACK %0d",
                 withdrawn_rtx, covered_sent);
        if (withdrawn_rtx == 0) fail("no covered resend withdrawn");
      end
      if (tc.csum_zero && (zero_tcp == 0 || zero_ip == 0)) fail("zero checksum case not reached");
      if (tc.p_refuse > 0 && refusals == 0) fail("no bank refusal reached");
      if (reopen_knob > 0 && reopen_count == 0) fail("no reopen reached");
      if (class_frames[CLS_DATA] == 0) fail("no data frame sent");
    endfunction
  endclass

endpackage
