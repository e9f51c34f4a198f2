// Top-level tests

package tb_toe_test_pkg;
  import yl_pkg::*;
  import yl_reg_pkg::*;
  import yl_tb_pkg::*;
  import tb_toe_model_pkg::*;
  import tb_toe_env_pkg::*;

  class toe_test;
    toe_env env;
    int unsigned counters[NUM_COUNTERS];

    function new(toe_env env);
      this.env = env;
    endfunction

    function void phase(string text);
      env.note({"-- ", text});
    endfunction

    task automatic run(string name);
      env.test_name = name;
      bring_up();
      case (name)
        "e2e_basic":                   e2e_basic();
        "e2e_random":                  e2e_random();
        "ack_latency":                 ack_latency();
        "rx_b2b":                      rx_b2b();
        "tx_b2b":                      tx_b2b();
        "bad_frames":                  bad_frames();
        "order_drops":                 order_drops();
        "single_order_sent_once":      single_order_sent_once();
        "order_path_never_blocked":    order_path_never_blocked();
        "ack_covers_data_during_send": ack_covers_data_during_send();
        "zero_window_probe_reopens":   zero_window_probe_reopens();
        "reopen_after_time_wait":      reopen_after_time_wait();
        "peer_isn_high_single_ack":    peer_isn_high_single_ack();
        "sequence_wrap":               sequence_wrap();
        "reset_mid_traffic":           reset_mid_traffic();
        "register_access_rules":       register_access_rules();
        default: begin
          bit found;
          run_spec_test(name, found);
          if (!found) run_review_test(name, found);
          if (!found) run_rtx_test(name, found);
          if (!found) run_peer_test(name, found);
          if (!found) run_reset_test(name, found);
          if (!found) run_boundary_test(name, found);
          if (!found) run_ack_test(name, found);
          if (!found) run_hold_test(name, found);
          if (!found) run_send_test(name, found);
          if (!found) run_fin_test(name, found);
          if (!found) env.error({"unknown test ", name});
        end
      endcase
      env.finish(name);
    endtask

    // Reset, start the agents, program the globals
    task automatic bring_up();
      env.misc.rst_n <= 0;
      env.wait_cycles(8);
      env.misc.rst_n <= 1;
      env.wait_cycles(4);
      env.start();
      phase("global registers");
      env.write_globals();
      env.snapshot_counters(counters);
    endtask

    function int unsigned pick_sessions(int unsigned count, ref int unsigned picked[$]);
      int unsigned all[$];
      for (int i = 0; i < NUM_SESSIONS; i++) all.push_back(i);
      all.shuffle();
      picked.delete();
      for (int i = 0; i < count; i++) picked.push_back(all[i]);
      return count;
    endfunction

    task automatic open_all(int unsigned picked[$]);
      foreach (picked[i]) env.open_session(env.sessions[picked[i]]);
      foreach (picked[i]) env.wait_until_established(env.sessions[picked[i]]);
      foreach (picked[i]) begin
        toe_session s;
        s = env.sessions[picked[i]];
        env.note($sformatf("session %0d established: ISS %08x, peer ISN %08x, MSS %0d/%0d, effective %0d, VLAN %0b",
                           s.index, s.iss, s.peer_iss, s.mss, s.peer_mss, s.eff_mss, s.vlan_en));
      end
    endtask

    // Queue an order when it fits, otherwise wait for ACKs to make room
    task automatic order_when_room(toe_session s, int unsigned length, int unsigned limit = 20000);
      longint start;
      start = now_cycle();
      while (!env.order_fits(s, length)) begin
        @(posedge env.misc.clk);
        if (now_cycle() - start > limit) begin
          env.error($sformatf("session %0d: no room for a %0d-byte order after %0d cycles", s.index,
                              length, limit));
          return;
        end
      end
      env.queue_order(s.index, length);
    endtask

    function void peer_data(toe_session s, int unsigned length);
      s.peer_outbox.push_back(env.random_bytes(length));
    endfunction

    task automatic close_and_wait(int unsigned picked[$]);
      foreach (picked[i]) begin
        toe_session s;
        s = env.sessions[picked[i]];
        if ($urandom_range(1)) begin
          env.close_session(s);
        end else begin
          s.peer_fin_queued = 1;
        end
      end

      // Close the sessions whose peer went first
      foreach (picked[i]) begin
        toe_session s;
        longint start;
        s = env.sessions[picked[i]];
        if (s.close_pending) continue;
        start = now_cycle();
        while (s.state != TCP_CLOSE_WAIT && now_cycle() - start < 20000) @(posedge env.misc.clk);
        if (s.state != TCP_CLOSE_WAIT) env.error($sformatf("session %0d never reached CLOSE_WAIT", s.index));
        env.close_session(s);
      end
      env.wait_quiet();
      foreach (picked[i])
        if (env.sessions[picked[i]].state != TCP_CLOSED)
          env.error($sformatf("session %0d in %s after closing", picked[i],
                              env.sessions[picked[i]].state.name()));
    endtask

    task automatic check_registers(int unsigned picked[$]);
      foreach (picked[i]) env.check_session_registers(env.sessions[picked[i]]);
    endtask

    // Random orders and peer data over the given sessions
    task automatic random_traffic(int unsigned picked[$], int unsigned steps);
      for (int step = 0; step < steps; step++) begin
        toe_session s;
        int unsigned choice;
        s = env.sessions[picked[$urandom_range(picked.size() - 1)]];
        choice = $urandom_range(99);
        if (choice < 55) begin
          order_when_room(s, $urandom_range(s.eff_mss, 1));
        end else if (choice < 90) begin
          peer_data(s, $urandom_range(s.mss, 1));
        end else if (choice < 95) begin
          env.queue_unarmed_request(s.index);
        end else begin
          int unsigned closed;
          closed = $urandom_range(NUM_SESSIONS - 1);
          if (env.sessions[closed].state == TCP_CLOSED)
            env.queue_strat(STRAT_ARM, closed, $urandom_range(NUM_TEMPLATES - 1), 0, REFUSE_NOT_ESTAB);
        end
        env.wait_cycles($urandom_range(40));
        if (step % 50 == 49) phase($sformatf("traffic step %0d of %0d", step + 1, steps));
      end
    endtask

    // One session, every path once
    task automatic e2e_basic();
      int unsigned picked[$];
      toe_session s;
      void'(pick_sessions(1, picked));
      s = env.sessions[picked[0]];

      phase($sformatf("open session %0d", s.index));
      open_all(picked);

      phase("strategy requests with nothing armed");
      env.queue_unarmed_request(s.index);
      env.queue_strat(STRAT_ARM, (s.index + 1) % NUM_SESSIONS, 0, 0, REFUSE_NOT_ESTAB);
      env.queue_strat(STRAT_ARM, s.index, 0, 0, REFUSE_TEMPLATE);
      env.wait_quiet();

      phase("order out through the MAC");
      env.queue_order(s.index, $urandom_range(s.eff_mss, 1));
      env.wait_quiet();
      if (s.data_frames != 1) env.error($sformatf("%0d data frames for one order", s.data_frames));

      phase("peer data in order");
      repeat (3) peer_data(s, $urandom_range(s.mss, 1));
      env.wait_quiet();

      phase("registers");
      check_registers(picked);

      phase("close");
      close_and_wait(picked);
      check_registers(picked);
      env.close_counters(counters);
    endtask

    task automatic e2e_random();
      int unsigned picked[$];
      void'(pick_sessions($urandom_range(8, 4), picked));
      env.payload.ready_percent    = 60;
      env.event_sink.ready_percent = 50;
      env.orders.gap_percent       = 30;
      env.axil.ready_percent       = 60;
      foreach (picked[i]) begin
        toe_session s;
        s = env.sessions[picked[i]];
        s.ack_policy    = ack_policy_e'($urandom_range(2));
        s.ack_delay_max = $urandom_range(200, 10);
        s.peer_mss      = 16'($urandom_range(1460, 536));
        s.peer_shift_option = 4'($urandom_range(7));
      end

      phase($sformatf("open %0d sessions", picked.size()));
      open_all(picked);

      phase("random orders and peer data");
      random_traffic(picked, 300);
      env.wait_quiet();
      check_registers(picked);

      phase("close");
      close_and_wait(picked);
      env.close_counters(counters);
    endtask

    // Last FCS byte of a window update to the session's bit in data_req_q
    task automatic ack_latency();
      int unsigned picked[$];
      int unsigned others[$];
      toe_session s;
      int unsigned worst;
      int unsigned best;
      int unsigned samples;

      if (!env.misc.sched_probe_valid) begin
        env.error("the scheduler request register dut.u_tx_sched.data_req_q is not compiled in");
        return;
      end
      void'(pick_sessions(4, picked));
      s = env.sessions[picked[0]];
      s.peer_shift_option = 0;
      others = picked[1:$];
      open_all(picked);
      best = '1;

      phase("window updates under random traffic");
      fork
        random_traffic(others, 400);
      join_none
      for (int round = 0; round < 20; round++) begin
        yl_frame   f;
        yl_rx_item item;
        int        latency;

        // Close the window, then queue an order that cannot go
        s.peer_window = 0;
        env.peer_send_ack(s);
        env.wait_cycles(60);
        env.queue_order(s.index, $urandom_range(s.eff_mss, 64));
        while (s.queued_bytes != 0) @(posedge env.misc.clk);
        env.wait_cycles(40);
        if (env.misc.sched_data_req[s.index])
          env.error($sformatf("round %0d: data_req_q set for session %0d with a zero window", round, s.index));

        // Open it and time the request bit
        s.peer_window = 16'hFFFF;
        f = env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt);
        item = env.send_frame(f, s.index, RX_GOOD, -1, 0, $urandom_range(3));
        while (item.fcs_cycle < 0) @(posedge env.misc.clk);
        latency = -1;
        for (int wait_cycle = 0; wait_cycle < 64; wait_cycle++) begin
          @(posedge env.misc.clk);
          if (env.misc.sched_data_req[s.index]) begin
            latency = int'(now_cycle() - 1 - item.fcs_cycle);
            break;
          end
        end
        if (latency < 0) begin
          env.error($sformatf("round %0d: data_req_q never set for session %0d after the window opened",
                              round, s.index));
        end else begin
          samples++;
          if (latency > worst) worst = latency;
          if (latency < best) best = latency;
          if (latency > 6)
            env.error($sformatf("round %0d: window seen by the scheduler %0d cycles after the last FCS byte",
                                round, latency));
        end
        env.wait_cycles($urandom_range(200, 50));
        while (s.next_unsent != s.segments.size() || s.snd_una != s.snd_nxt) @(posedge env.misc.clk);
      end
      env.note($sformatf("ACK to scheduler latency over %0d updates: min %0d, max %0d cycles (limit 6)",
                         samples, samples ? best : 0, worst));
      env.wait_quiet();
      env.close_counters(counters);
    endtask

    // Minimum-size frames at line rate
    task automatic rx_b2b();
      int unsigned picked[$];
      int unsigned acks;
      int unsigned data;
      yl_rx_item first;
      yl_rx_item last;

      void'(pick_sessions(4, picked));
      open_all(picked);
      env.wait_quiet();
      env.throttle_rx = 0;
      env.payload.ready_percent = 100;

      phase("burst of 256 minimum-size frames");
      for (int i = 0; i < 256; i++) begin
        toe_session s;
        yl_frame f;
        s = env.sessions[picked[$urandom_range(picked.size() - 1)]];
        if ($urandom_range(1)) begin
          f = env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt);
          acks++;
        end else begin
          f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, s.peer_rcv_nxt);
          f.payload = env.random_bytes($urandom_range(6, 1));
          s.peer_snd_nxt += f.payload.size();
          data++;
        end
        last = env.send_frame(f, s.index);
        if (i == 0) first = last;
      end
      env.wait_quiet();
      env.note($sformatf("%0d pure ACKs and %0d small segments in %0d cycles, one frame every %0.2f cycles",
                         acks, data, last.fcs_cycle - first.start_cycle + 1,
                         real'(last.fcs_cycle - first.start_cycle + 1) / 256.0));
      check_registers(picked);
      env.close_counters(counters);
    endtask

    // Frames queued on many sessions leave with no idle word beyond the gap
    task automatic tx_b2b();
      int unsigned picked[$];
      int unsigned queued;
      longint start;
      longint stop;
      int unsigned words;
      int unsigned frames_before;

      void'(pick_sessions(8, picked));
      open_all(picked);
      env.wait_quiet();
      env.orders.gap_percent = 0;

      phase("orders on 8 sessions, kept queued");
      env.check_gaps = 1;
      frames_before = env.tx.count;
      start = now_cycle();
      while (queued < 120) begin
        toe_session s;
        s = env.sessions[picked[queued % picked.size()]];
        if (env.orders.pending.num() < 4 && env.order_fits(s, s.eff_mss)) begin
          env.queue_order(s.index, $urandom_range(s.eff_mss, 1));
          queued++;
        end else begin
          @(posedge env.misc.clk);
        end
      end
      env.wait_quiet();
      env.check_gaps = 0;
      stop = now_cycle();
      env.note($sformatf("%0d frames, %0d gaps with data waiting, %0d idle lanes beyond the minimum, %0d gaps too long",
                         env.tx.count - frames_before, env.busy_gaps, env.busy_extra_lanes,
                         env.busy_gap_failures));
      if (env.busy_gaps < 60)
        env.error($sformatf("only %0d gaps were measured with data waiting", env.busy_gaps));
      env.close_counters(counters);
    endtask

    function void bad_frame(toe_session s, rx_fault_e fault);
      yl_frame f;
      int      error_at;
      int      session;
      bit      no_pad;

      f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, s.peer_rcv_nxt);
      f.payload = env.random_bytes($urandom_range(200, 16));
      session   = s.index;
      error_at  = -1;
      no_pad    = 0;
      case (fault)
        // Keep /E/ in the payload, because one in the addresses or ports unmatches the frame and no ACK is owed
        RX_ERROR_CHAR: error_at = $urandom_range(69, 60);
        RX_RUNT: begin
          f.flags = TCP_ACK;
          f.payload.delete();
          no_pad = 1;
        end
        RX_NO_MATCH: begin
          f.dport   = s.local_port + 1;
          session   = -1;
        end
        RX_NOT_TCP: begin
          f.ip_proto = 8'd17;
          session    = -1;
        end
        RX_NOT_IPV4: begin
          f.ethertype = 16'h88B5;
          session     = -1;
        end
        RX_WRONG_MAC: begin
          f.dst_mac = env.globals.local_mac ^ 48'h0000_0000_0100;
          session   = -1;
        end
        default: ;
      endcase
      void'(env.send_frame(f, session, fault, error_at, no_pad, $urandom_range(4)));
      case (fault)
        RX_BAD_FCS:    env.rx_drop_expect[RXDROP_FCS]++;
        RX_ERROR_CHAR: env.rx_drop_expect[RXDROP_ERROR]++;
        RX_RUNT:       env.rx_drop_expect[RXDROP_RUNT]++;
        RX_IP_CSUM:    env.rx_drop_expect[RXDROP_IP_CSUM]++;
        RX_TCP_CSUM:   env.rx_drop_expect[RXDROP_TCP_CSUM]++;
        RX_NO_MATCH:   env.rx_drop_expect[RXDROP_NO_MATCH]++;
        RX_NOT_TCP:    env.rx_drop_expect[RXDROP_NOT_TCP]++;
        RX_NOT_IPV4:   env.rx_drop_expect[RXDROP_NOT_IPV4]++;
        RX_WRONG_MAC:  env.rx_drop_expect[RXDROP_MAC]++;
        default: ;
      endcase
    endfunction

    // One fault per frame, between good segments
    task automatic bad_frames();
      int unsigned picked[$];
      rx_fault_e faults[$];
      int unsigned sent[rx_fault_e];

      void'(pick_sessions(3, picked));
      open_all(picked);
      env.wait_quiet();
      env.payload.ready_percent = 80;

      phase("bad frames between good ones");
      for (int i = RX_BAD_FCS; i <= RX_WRONG_MAC; i++) repeat (3) faults.push_back(rx_fault_e'(i));
      faults.shuffle();
      foreach (faults[i]) begin
        toe_session s;
        s = env.sessions[picked[$urandom_range(picked.size() - 1)]];
        if ($urandom_range(1)) peer_data(s, $urandom_range(s.mss, 1));
        while (s.peer_outbox.size() != 0) @(posedge env.misc.clk);
        bad_frame(s, faults[i]);
        sent[faults[i]]++;
        if ($urandom_range(3) == 0) order_when_room(s, $urandom_range(s.eff_mss, 1));
        env.wait_cycles($urandom_range(30));
      end
      env.wait_quiet();
      foreach (sent[fault]) env.note($sformatf("%0d frames with %s", sent[fault], fault.name()));
      check_registers(picked);
      env.close_counters(counters);
    endtask

    // Orders that cannot be taken are drained whole and reported
    task automatic order_drops();
      int unsigned picked[$];
      toe_session a;
      toe_session b;
      toe_session closed;
      int unsigned drops_before;

      void'(pick_sessions(3, picked));
      a      = env.sessions[picked[0]];
      b      = env.sessions[picked[1]];
      closed = env.sessions[picked[2]];
      picked = picked[0:1];
      b.mss  = 1000;
      open_all(picked);
      env.wait_quiet();

      phase("orders for a CLOSED session, over the MSS, with a broken tkeep");
      for (int i = 0; i < 12; i++) begin
        case (i % 4)
          0: env.queue_order(closed.index, $urandom_range(300, 1));
          1: env.queue_order(a.index, a.eff_mss + $urandom_range(200, 1));
          2: order_when_room(b, $urandom_range(b.eff_mss, 1));
          default: env.queue_order(a.index, $urandom_range(a.eff_mss, 24), i == 7);
        endcase
      end
      env.wait_quiet();

      phase("fill session B's bank while the peer holds its ACKs");
      b.ack_policy = ACK_HELD;
      drops_before = b.orders_dropped;
      for (int i = 0; i < 8; i++) begin
        env.queue_order(b.index, b.eff_mss);
        order_when_room(a, $urandom_range(a.eff_mss, 1));
      end
      while (env.orders.pending.num() != 0) @(posedge env.misc.clk);
      env.wait_cycles(200);
      if (b.orders_dropped == drops_before) env.error("session B never ran out of room");
      b.ack_policy = ACK_AT_ONCE;
      b.ack_due = now_cycle();
      env.wait_quiet();
      check_registers(picked);
      env.note($sformatf("orders taken A %0d B %0d, dropped A %0d B %0d closed %0d; longest tready stall %0d cycles",
                         a.orders_taken, b.orders_taken, a.orders_dropped, b.orders_dropped,
                         closed.orders_dropped, env.orders.longest_stall));
      env.close_counters(counters);
    endtask

    // A lone order on a quiet session is sent exactly once
    task automatic single_order_sent_once();
      int unsigned picked[$];
      void'(pick_sessions(8, picked));
      open_all(picked);
      env.wait_quiet();

      phase("60 lone orders");
      for (int i = 0; i < 60; i++) begin
        toe_session s;
        longint start;
        s = env.sessions[picked[$urandom_range(picked.size() - 1)]];
        env.queue_order(s.index, $urandom_range(s.eff_mss, 1));
        while (s.queued_bytes != 0) @(posedge env.misc.clk);
        start = now_cycle();
        while (s.snd_una != s.commit_tail && now_cycle() - start < 5000) @(posedge env.misc.clk);
        env.wait_cycles($urandom_range(30));
      end
      env.wait_quiet();
      foreach (picked[i]) begin
        toe_session s;
        s = env.sessions[picked[i]];
        if (s.data_frames != s.orders_taken || s.rtx_frames != 0)
          env.error($sformatf("session %0d: %0d orders, %0d first sends, %0d resends", s.index,
                              s.orders_taken, s.data_frames, s.rtx_frames));
      end
      check_registers(picked);
      env.close_counters(counters);
    endtask

    // Dropped packets of one session never hold the stream
    task automatic order_path_never_blocked();
      int unsigned picked[$];
      toe_session open;
      toe_session closed;
      yl_order seen[$];
      int unsigned stalled;

      void'(pick_sessions(2, picked));
      open   = env.sessions[picked[0]];
      closed = env.sessions[picked[1]];
      picked = picked[0:0];
      open_all(picked);
      env.wait_quiet();
      env.orders.gap_percent = 0;

      phase("packets for a closed session between open ones");
      for (int i = 0; i < 60; i++) begin
        if (i % 2) env.queue_order(closed.index, $urandom_range(1460, 8));
        else order_when_room(open, $urandom_range(open.eff_mss, 1));
      end
      env.wait_quiet();
      if (closed.orders_dropped != 30) env.error($sformatf("%0d of 30 packets dropped", closed.orders_dropped));
      if (open.orders_taken != 30) env.error($sformatf("%0d of 30 packets taken", open.orders_taken));
      env.note($sformatf("longest tready stall %0d cycles, %0d stall cycles over %0d beats",
                         env.orders.longest_stall, env.orders.stall_cycles, env.orders.beats));
      env.close_counters(counters);
    endtask

    // Peer data landing while a long frame is on the wire is still acknowledged
    task automatic ack_covers_data_during_send();
      int unsigned picked[$];
      toe_session s;
      void'(pick_sessions(1, picked));
      s = env.sessions[picked[0]];
      s.peer_mss = 1460;
      s.mss = 1460;
      open_all(picked);
      env.wait_quiet();

      phase("peer data during long data frames");
      for (int i = 0; i < 20; i++) begin
        env.queue_order(s.index, s.eff_mss);
        while (s.queued_bytes != 0) @(posedge env.misc.clk);
        env.wait_cycles($urandom_range(60, 4));
        peer_data(s, 80);
        env.wait_quiet(3000);
      end
      check_registers(picked);
      env.close_counters(counters);
    endtask

    // Probes at zero window, reopened by the answer and by a bare window update
    task automatic zero_window_probe_reopens();
      int unsigned picked[$];
      toe_session s;
      longint start;
      void'(pick_sessions(1, picked));
      s = env.sessions[picked[0]];
      s.peer_window = 0;
      open_all(picked);
      env.wait_quiet();

      phase("short RTO");
      env.globals.rto_init = 3;
      env.globals.rto_max  = 6;
      env.write_reg(REG_RTO_INIT, 3);
      env.write_reg(REG_RTO_MAX, 6);

      phase("order at zero window, two probes answered with zero");
      env.queue_order(s.index, $urandom_range(s.eff_mss, 1));
      start = now_cycle();
      while (s.probes < 2 && now_cycle() - start < 20 * tick_period) @(posedge env.misc.clk);
      if (s.probes < 2) env.error($sformatf("%0d window probes in %0d cycles", s.probes, 20 * tick_period));
      s.peer_window = 16'hFFFF;
      env.wait_quiet(30 * tick_period);

      phase("zero window again, opened by an unsolicited update");
      s.peer_window = 0;
      env.peer_send_ack(s);
      env.wait_cycles(50);
      s.answer_probes = 0;
      env.queue_order(s.index, $urandom_range(s.eff_mss, 1));
      env.wait_cycles(5 * tick_period);
      s.peer_window = 16'hFFFF;
      env.peer_send_ack(s);
      env.wait_quiet(30 * tick_period);
      env.note($sformatf("%0d probes, %0d data frames, %0d resends, %0d RETRANSMIT events", s.probes,
                         s.data_frames, s.rtx_frames, s.rtx_events));
      if (s.rtx_frames != 0) env.error("data resent while the window was closed");
      check_registers(picked);
      env.close_counters(counters);
    endtask

    // A session reopened after TIME_WAIT starts from its new ISS
    task automatic reopen_after_time_wait();
      int unsigned picked[$];
      toe_session s;
      void'(pick_sessions(1, picked));
      s = env.sessions[picked[0]];

      for (int round = 0; round < 3; round++) begin
        phase($sformatf("connection %0d", round + 1));
        if (round != 0) s.iss = $urandom;
        open_all(picked);
        repeat (4) order_when_room(s, $urandom_range(s.eff_mss, 1));
        repeat (2) peer_data(s, $urandom_range(s.mss, 1));
        env.wait_quiet();
        if (s.segments.size() != 0 && s.segments[0].seq != s.iss + 1)
          env.error($sformatf("first segment at %08x, ISS %08x", s.segments[0].seq, s.iss));
        check_registers(picked);
        close_and_wait(picked);
        check_registers(picked);
      end
      env.close_counters(counters);
    endtask

    // Peer ISN above 2^31 must not start an ACK storm
    task automatic peer_isn_high_single_ack();
      int unsigned picked[$];
      toe_session s;
      void'(pick_sessions(1, picked));
      s = env.sessions[picked[0]];
      s.peer_iss_fixed = 1;
      s.peer_iss = 32'h9000_0000;
      open_all(picked);

      phase("idle after the handshake");
      env.wait_cycles(3000);
      if (s.pure_acks != 1) env.error($sformatf("%0d pure ACKs after the handshake, expected 1", s.pure_acks));

      phase("traffic");
      repeat (10) begin
        order_when_room(s, $urandom_range(s.eff_mss, 1));
        peer_data(s, $urandom_range(s.mss, 1));
      end
      env.wait_quiet();
      check_registers(picked);
      env.close_counters(counters);
    endtask

    // Both sequence spaces cross 2^32
    task automatic sequence_wrap();
      int unsigned picked[$];
      toe_session s;
      void'(pick_sessions(1, picked));
      s = env.sessions[picked[0]];
      s.iss = 32'hFFFF_F800 + $urandom_range(255);
      s.peer_iss_fixed = 1;
      s.peer_iss = 32'hFFFF_FC00 + $urandom_range(255);
      open_all(picked);

      phase("traffic across the wrap");
      for (int i = 0; i < 12; i++) begin
        order_when_room(s, $urandom_range(s.eff_mss, 200));
        peer_data(s, $urandom_range(s.mss, 200));
      end
      env.wait_quiet();
      if (s.snd_nxt > s.iss) env.error("the send sequence did not wrap");
      if (s.rcv_nxt > s.peer_iss) env.error("the receive sequence did not wrap");
      check_registers(picked);
      close_and_wait(picked);
      env.close_counters(counters);
    endtask

    // SLVERR cases, refused commands and ABORT
    task automatic register_access_rules();
      int unsigned picked[$];
      toe_session s;
      bit [31:0] value;
      void'(pick_sessions(2, picked));
      s = env.sessions[picked[0]];

      phase("unmapped and read-only addresses");
      env.read_reg(16'h0800, value, RESP_SLVERR);
      if (value != 0) env.error($sformatf("unmapped read returned %08x", value));
      env.write_reg(16'h0800, 32'h1234_5678, RESP_SLVERR);
      env.write_reg(REG_ID, 0, RESP_SLVERR);
      env.write_reg(REG_CNT_BASE, 0, RESP_SLVERR);
      env.write_reg(s.session_reg(SESS_STATE), 0, RESP_SLVERR);
      env.write_reg(16'h002C, 32'h1234_5678, RESP_SLVERR);
      env.read_reg(REG_ID, value);
      if (value != ID_VALUE) env.error($sformatf("ID reads %08x", value));

      phase("write-only spaces read back as SLVERR");
      env.read_reg(s.session_reg(SESS_CMD), value, RESP_SLVERR);
      if (value != 0) env.error($sformatf("CMD read returned %08x", value));
      env.read_reg(TPL_DESC_BASE, value, RESP_SLVERR);
      if (value != 0) env.error($sformatf("template descriptor read returned %08x", value));
      env.read_reg(TPL_DATA_BASE, value, RESP_SLVERR);
      if (value != 0) env.error($sformatf("template payload read returned %08x", value));

      phase("reset values of a CLOSED session");
      env.read_reg(s.session_reg(SESS_ROOM), value);
      if (value[12:0] != 13'd4096 || value[21:16] != 6'd32)
        env.error($sformatf("ROOM reads %0d bytes and %0d records, expected 4096 and 32", value[12:0],
                            value[21:16]));
      env.read_reg(s.session_reg(SESS_MSS), value);
      if (value != 32'(RESET_SESS_MSS)) env.error($sformatf("MSS resets to %0d", value));

      phase("commands refused in CLOSED");
      env.write_reg(s.session_reg(SESS_CMD), 32'd0, RESP_SLVERR);
      env.write_session(s);
      env.write_reg(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_CLOSE}, RESP_SLVERR);
      env.write_reg(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_ABORT}, RESP_SLVERR);

      phase("configuration and OPEN refused while open");
      open_all(picked[0:0]);
      env.write_reg(s.session_reg(SESS_MSS), 32'd600, RESP_SLVERR);
      env.write_reg(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_OPEN}, RESP_SLVERR);
      repeat (3) order_when_room(s, $urandom_range(s.eff_mss, 1));
      env.wait_quiet();
      check_registers(picked[0:0]);

      phase("ABORT sends an RST and reports RESET");
      env.abort_session(s);
      env.wait_quiet();
      check_registers(picked[0:0]);

      phase("reopen after the abort");
      s.iss = $urandom;
      open_all(picked[0:0]);
      repeat (2) order_when_room(s, $urandom_range(s.eff_mss, 1));
      env.wait_quiet();
      check_registers(picked[0:0]);
      env.close_counters(counters);
    endtask

    // Reset in mid-traffic, then requests held over the release
    task automatic reset_mid_traffic();
      int unsigned picked[$];
      bit [31:0] id;
      bit [1:0] resp;
      int unsigned after[NUM_COUNTERS];

      void'(pick_sessions(3, picked));
      open_all(picked);
      phase("traffic");
      fork
        random_traffic(picked, 40);
      join
      while (env.orders.pending.num() != 0 || env.orders.busy) @(posedge env.misc.clk);

      // Wait for a frame on each lane
      repeat (2000) begin
        @(posedge env.misc.clk);
        if (env.tx.in_frame && env.rx.lanes.size() > 16) break;
      end
      phase($sformatf("reset with transmit %0s and receive %0s", env.tx.in_frame ? "in a frame" : "idle",
                      env.rx.lanes.size() > 8 ? "in a frame" : "idle"));
      env.misc.rst_n <= 0;
      for (int i = 0; i < 6; i++) begin
        @(posedge env.misc.clk);
        check_quiet_outputs(i);
      end
      env.reset_model();
      env.misc.rst_n <= 1;

      // Check that outputs stay quiet up to the third edge with rst_ni high
      @(posedge env.misc.clk);
      check_quiet_outputs(6);
      env.queue_strat(STRAT_COMMIT, 0, 0, 0, REFUSE_NOT_ARMED);
      @(posedge env.misc.clk);
      check_quiet_outputs(7);

      // Present a read and a strategy request in the last cycle in reset
      phase("requests waiting for the first cycle out of reset");
      env.axil.max_delay = 0;
      fork
        env.read_reg(REG_ID, id);
        begin
          @(posedge env.misc.clk);
          check_quiet_outputs(8);
        end
      join
      env.axil.max_delay = 3;
      if (id != ID_VALUE) env.error($sformatf("ID reads %08x after reset", id));
      env.read_counters(after);
      foreach (after[i]) if (after[i] != 0) env.error($sformatf("counter %0d holds %0d after reset", i, after[i]));

      phase("sessions again");
      env.write_globals();
      env.snapshot_counters(counters);
      open_all(picked);
      random_traffic(picked, 60);
      env.wait_quiet();
      check_registers(picked);
      env.close_counters(counters);
    endtask

    task automatic check_quiet_outputs(int cycle);
      string bad;
      bad = "";
      if (env.axil.vif.awready || env.axil.vif.wready || env.axil.vif.arready || env.axil.vif.bvalid ||
          env.axil.vif.rvalid)
        bad = {bad, " AXI4-Lite"};
      if (env.orders.vif.tready) bad = {bad, " s_order_tready_o"};
      if (env.payload.vif.tvalid) bad = {bad, " m_rx_tvalid_o"};
      if (env.event_sink.vif.valid) bad = {bad, " evt_valid_o"};
      if (env.strat.vif.ready || env.strat.vif.rsp_valid) bad = {bad, " strategy port"};
      if (bad != "") env.error($sformatf("reset cycle %0d: active%s", cycle, bad));
    endtask

    // Speculative path tests
    `include "tb_toe_spec_tests.svh"

    // Review case tests
    `include "tb_toe_review_tests.svh"

    // Retransmission and timer tests
    `include "tb_toe_rtx_tests.svh"

    // Lossy peer tests
    `include "tb_toe_peer_tests.svh"

    // Reset and host periphery tests
    `include "tb_toe_reset_tests.svh"

    // Interface boundary tests
    `include "tb_toe_boundary_tests.svh"

    // ACK path tests
    `include "tb_toe_ack_tests.svh"

    // Held-back send tests
    `include "tb_toe_hold_tests.svh"

    // Send port tests
    `include "tb_toe_send_tests.svh"

    // FIN and window probe order tests
    `include "tb_toe_fin_tests.svh"
  endclass
endpackage
