// Lossy peer tests

task automatic run_peer_test(string name, output bit found);
  found = 1;
  case (name)
    "peer_lossy_a": peer_lossy(0);
    "peer_lossy_b": peer_lossy(1);
    "peer_lossy_c": peer_lossy(2);
    default: found = 0;
  endcase
endtask

// Link and peer settings of one profile
function void peer_link_profile(int unsigned profile);
  toe_lossy_channel links[2];
  links[0] = env.to_peer;
  links[1] = env.to_engine;
  foreach (links[i]) begin
    case (profile)
      0: begin
        links[i].loss_percent      = 4;
        links[i].duplicate_percent = 3;
        links[i].reorder_percent   = 4;
        links[i].delay_percent     = 30;
      end
      1: begin
        links[i].loss_percent      = 9;
        links[i].duplicate_percent = 5;
        links[i].reorder_percent   = 8;
        links[i].delay_percent     = 40;
      end
      default: begin
        links[i].loss_percent      = 3;
        links[i].duplicate_percent = 2;
        links[i].reorder_percent   = 3;
        links[i].delay_percent     = 20;
        links[i].delay_max         = 300;
      end
    endcase
  end
  env.to_engine.corrupt_percent = 2;
endfunction

function toe_peer_link peer_new_link(toe_session s, int unsigned profile);
  toe_peer_link link;
  link           = new();
  link.rto_base  = 1500;
  link.rto_max   = 12000;
  link.read_rate = 64;
  case (profile)
    0: begin
      link.buffer_size   = $urandom_range(8000, 3 * s.eff_mss);
      link.ack_every     = $urandom_range(3, 2);
      link.ack_delay     = $urandom_range(200, 40);
      link.stall_percent = 2;
      link.stall_max     = 2000;
    end
    1: begin
      link.buffer_size   = $urandom_range(6000, 2 * s.eff_mss);
      link.ack_every     = $urandom_range(2, 1);
      link.ack_delay     = $urandom_range(100, 20);
      link.stall_percent = 2;
      link.stall_max     = 1500;
    end
    default: begin
      link.buffer_size   = $urandom_range(3 * s.eff_mss, 2 * s.eff_mss);
      link.ack_every     = $urandom_range(4, 2);
      link.ack_delay     = $urandom_range(400, 100);
      link.read_rate     = 8;
      link.stall_percent = 10;
      link.stall_max     = 3000;
    end
  endcase
  return link;
endfunction

// Room must hold for a few cycles, because the model frees it at the ACK's last FCS byte and the engine later
task automatic peer_room(toe_session s, int unsigned length, output bit fits);
  fits = 0;
  if (!env.order_fits(s, length) || env.orders.pending.num() >= 4) return;
  env.wait_cycles(12);
  fits = env.order_fits(s, length) && env.orders.pending.num() < 4;
endtask

// Wait until the order fits the bank, while ACKs come back slowly over the link
task automatic peer_order(toe_session s, int unsigned length);
  longint start;
  bit     fits;
  start = now_cycle();
  forever begin
    peer_room(s, length, fits);
    if (fits) break;
    @(posedge env.misc.clk);
    if (now_cycle() - start > 200000) begin
      env.error($sformatf("session %0d: no room for a %0d-byte order after 200000 cycles", s.index, length));
      return;
    end
  end
  env.queue_order(s.index, length);
endtask

function bit peer_session_quiet(toe_session s);
  return s.queued_bytes == 0 && s.next_unsent == s.segments.size() && s.snd_una == s.snd_nxt &&
         env.spec.phase == SPEC_IDLE && env.lane_spec == null && env.strat.pending.num() == 0 &&
         env.strat.waiting.size() == 0;
endfunction

// Arm a template on a quiet session, bind every used field and commit
task automatic peer_spec_order(toe_session s, int unsigned templates, ref int unsigned committed);
  yl_strat_request arm;
  yl_strat_request commit;
  int unsigned     index;
  toe_template     shape;
  int unsigned     segments_before;

  index = $urandom_range(templates - 1);
  shape = env.templates[index];
  spec_arm(s, index, arm);
  if (!arm.accepted) return;
  for (int f = 0; f < NUM_FIELDS; f++)
    if (shape.used[f]) void'(env.strat_send(STRAT_BIND, s.index, 0, f, spec_value()));
  segments_before = s.segments.size();
  commit = env.strat_send(STRAT_COMMIT, s.index);
  env.strat_wait(commit);
  spec_wait_idle();
  if (s.segments.size() == segments_before + 1) committed++;
endtask

// Stop the application, fill the window to zero and let the engine probe it
task automatic peer_close_window(toe_session s);
  longint start;
  int unsigned probes;
  int unsigned zeros;

  // Let the queued segments go first, since a segment longer than the window is never split
  start = now_cycle();
  while ((s.queued_bytes != 0 || s.next_unsent != s.segments.size()) && now_cycle() - start < 3000)
    @(posedge env.misc.clk);

  s.link.stall_hold = 1;
  probes = s.link.probes_answered;
  zeros  = s.link.zero_windows;
  start  = now_cycle();
  while ((s.link.probes_answered < probes + 2 || s.link.zero_windows == zeros) && now_cycle() - start < 20000)
  begin
    bit fits;
    bit waiting;
    int peer_space;
    peer_space = int'(s.link.right_edge - s.snd_nxt);

    // Let the application read while the peer's window is open but too short for the waiting segment
    waiting = s.queued_bytes != 0 || s.next_unsent != s.segments.size();
    s.link.stall_hold = !(s.next_unsent < s.segments.size() && peer_space > 0 &&
                          peer_space < int'(s.segments[s.next_unsent].data.size()));

    fits = 0;
    if (env.orders.pending.num() == 0 && !waiting) begin
      peer_room(s, s.eff_mss, fits);
      peer_space = int'(s.link.right_edge - s.snd_nxt);
    end
    if (fits && peer_space <= 0) begin
      // A closed window with an order waiting makes the engine probe
      env.queue_order(s.index, $urandom_range(s.eff_mss, 1));
    end else if (fits && s.peer_rcv_nxt == s.snd_nxt && s.link.ack_due < 0) begin
      int length;

      // Fill the peer's window exactly, from the edge of its last ACK. The peer rounds a scaled
      // window up, so an edge taken while bytes are in flight or unacknowledged moves on, and so
      // does an edge that a shorter order leaves partly open. An engine that still sees a smaller
      // window holds the segment and probes for the window.
      length = (peer_space > int'(s.eff_mss)) ? s.eff_mss : peer_space;
      env.queue_order(s.index, length);
    end
    @(posedge env.misc.clk);
  end
  env.note($sformatf("session %0d: window closed, %0d zero windows advertised and %0d probes answered while the application stalled",
                     s.index, s.link.zero_windows - zeros, s.link.probes_answered - probes));
  s.link.stall_hold = 0;
endtask

// Lose one data segment to the peer, so that the segments behind it draw three duplicate ACKs
task automatic peer_fast_retransmit(toe_session s);
  longint      start;
  int unsigned fast;
  int          room;
  int unsigned length;

  // Settle the session over a clean link, with the peer's buffer read
  env.to_peer.quiet();
  env.to_engine.quiet();
  s.link.stall_percent = 0;
  s.link.stall_hold    = 0;
  s.link.stall_until   = -1;
  start = now_cycle();
  forever begin
    room = int'(s.right_edge - s.snd_nxt);
    if (int'(s.link.right_edge - s.snd_nxt) < room) room = int'(s.link.right_edge - s.snd_nxt);
    if (peer_session_quiet(s) && env.link_idle() && env.orders.pending.num() == 0 && !env.orders.busy &&
        s.peer_outbox.size() == 0 && s.link.unacked.size() == 0 && s.link.unread == 0 && s.link.ack_due < 0 &&
        room >= 5)
      break;
    if (now_cycle() - start > 100000) begin
      env.error($sformatf("session %0d: not settled for a fast retransmission after 100000 cycles", s.index));
      return;
    end
    @(posedge env.misc.clk);
  end

  // Five segments inside the window, the first of them lost
  fast   = s.fast_rtx_frames;
  length = room / 5;
  if (length > 200) length = 200;
  env.to_peer.drop_data[s.index] = 1;
  repeat (5) peer_order(s, length);

  start = now_cycle();
  while (s.fast_rtx_frames == fast && now_cycle() - start < 20000) @(posedge env.misc.clk);
  env.to_peer.drop_data[s.index] = 0;
  env.note($sformatf("session %0d: %0d fast retransmissions after one of five %0d-byte segments was lost",
                     s.index, s.fast_rtx_frames - fast, length));
endtask

// Drain: no more loss, every retransmission completes and both streams are whole
task automatic peer_drain(int unsigned picked[$]);
  longint start;
  string  reason;
  env.to_peer.quiet();
  env.to_engine.quiet();
  foreach (picked[i]) begin
    toe_session s;
    s = env.sessions[picked[i]];
    s.link.stall_percent = 0;
    s.link.stall_hold    = 0;
    s.link.stall_until   = -1;
  end
  start = now_cycle();
  forever begin
    reason = "";
    if (!env.link_idle()) reason = "frames still on the link";
    if (env.orders.pending.num() != 0 || env.orders.busy) reason = "orders still queued";
    foreach (picked[i]) begin
      toe_session s;
      s = env.sessions[picked[i]];
      if (s.peer_outbox.size() != 0 || s.link.unacked.size() != 0)
        reason = $sformatf("session %0d: peer data unacknowledged", s.index);
      else if (s.next_unsent != s.segments.size() || s.snd_una != s.commit_tail)
        reason = $sformatf("session %0d: orders unacknowledged (snd_una %08x, commit tail %08x)", s.index,
                           s.snd_una, s.commit_tail);
      else if (s.peer_rcv_nxt != s.commit_tail)
        reason = $sformatf("session %0d: peer rcv_nxt %08x, commit tail %08x", s.index, s.peer_rcv_nxt,
                           s.commit_tail);
      else if (s.link.ack_due >= 0) reason = $sformatf("session %0d: peer ACK due", s.index);
    end
    if (reason == "") break;
    if (now_cycle() - start > 100000) begin
      env.error($sformatf("not drained after 100000 cycles: %s", reason));
      env.finish(env.test_name);
    end
    @(posedge env.misc.clk);
  end
  env.note($sformatf("drained in %0d cycles", now_cycle() - start));
endtask

// Both byte streams of every session, whole, once and in order
function void peer_check_streams(int unsigned picked[$], int unsigned rx_base[NUM_SESSIONS]);
  foreach (picked[i]) begin
    toe_session s;
    bytes_t     committed;
    bytes_t     delivered;
    s = env.sessions[picked[i]];
    foreach (s.segments[k]) foreach (s.segments[k].data[b]) committed.push_back(s.segments[k].data[b]);
    if (s.peer_received != committed)
      env.error($sformatf("session %0d: the peer application took %0d bytes, %0d were committed", s.index,
                          s.peer_received.size(), committed.size()));
    for (int b = rx_base[s.index]; b < env.rx_good[s.index].size(); b++) delivered.push_back(env.rx_good[s.index][b]);
    if (delivered != s.link.sent_stream)
      env.error($sformatf("session %0d: %0d bytes on m_rx with tuser high, the peer sent %0d", s.index,
                          delivered.size(), s.link.sent_stream.size()));
  end
endfunction

task automatic peer_check_sequence(int unsigned picked[$]);
  foreach (picked[i]) begin
    toe_session s;
    bit [31:0]  una;
    bit [31:0]  nxt;
    bit [31:0]  rcv;
    s = env.sessions[picked[i]];
    env.read_reg(s.session_reg(SESS_SND_UNA), una);
    env.read_reg(s.session_reg(SESS_SND_NXT), nxt);
    env.read_reg(s.session_reg(SESS_RCV_NXT), rcv);
    if (una != nxt) env.error($sformatf("session %0d: SND_UNA %08x, SND_NXT %08x after the drain", s.index, una, nxt));
    if (rcv != s.peer_snd_nxt)
      env.error($sformatf("session %0d: RCV_NXT %08x, the peer sent up to %08x", s.index, rcv, s.peer_snd_nxt));
  end
endtask

function int unsigned order_total(int unsigned picked[$], int unsigned order_bytes[NUM_SESSIONS]);
  int unsigned total;
  total = 0;
  foreach (picked[i]) total += order_bytes[picked[i]];
  return total;
endfunction

function int unsigned peer_total_zero_windows(int unsigned picked[$]);
  int unsigned total;
  total = 0;
  foreach (picked[i]) total += env.sessions[picked[i]].link.zero_windows;
  return total;
endfunction

function int unsigned peer_total_fast_resends(int unsigned picked[$]);
  int unsigned total;
  total = 0;
  foreach (picked[i]) total += env.sessions[picked[i]].fast_rtx_frames;
  return total;
endfunction

// Orders, speculative frames and peer data over a link that loses, duplicates, reorders and delays
task automatic peer_lossy(int unsigned profile);
  int unsigned picked[$];
  int unsigned order_bytes[NUM_SESSIONS];
  int unsigned peer_bytes[NUM_SESSIONS];
  int unsigned rx_base[NUM_SESSIONS];
  int unsigned target;
  int unsigned templates;
  int unsigned spec_committed;
  int unsigned closed_windows;
  int unsigned totals[string];
  bit          busy;
  string       names[$];
  longint      next_report;

  case (profile)
    0: begin
      void'(pick_sessions(5, picked));
      target = 6000;
    end
    1: begin
      void'(pick_sessions(7, picked));
      target = 5000;
    end
    default: begin
      void'(pick_sessions(4, picked));
      target = 5000;
    end
  endcase

  phase("short RTO and a high retry limit");
  env.globals.rto_init    = 8;
  env.globals.rto_max     = 64;
  env.globals.retry_limit = 15;
  env.write_reg(REG_RTO_INIT, 8);
  env.write_reg(REG_RTO_MAX, 64);
  env.write_reg(REG_RETRY_LIMIT, 15);
  foreach (picked[i]) begin
    toe_session s;
    s = env.sessions[picked[i]];
    s.peer_mss          = 16'($urandom_range(1460, 536));
    s.peer_shift_option = 4'($urandom_range(3));
  end

  phase($sformatf("open %0d sessions", picked.size()));
  open_all(picked);
  env.wait_quiet();
  templates = 4;
  for (int t = 0; t < templates; t++)
    env.write_template(env.random_template(t, $urandom_range(200, 24), $urandom_range(NUM_FIELDS)));

  phase("hand the sessions to the lossy link");
  env.payload.ready_percent = 90;
  peer_link_profile(profile);
  foreach (picked[i]) begin
    toe_session s;
    s = env.sessions[picked[i]];
    env.link_start(s, peer_new_link(s, profile));
    rx_base[s.index] = env.rx_good[s.index].size();
    env.note($sformatf("session %0d: peer buffer %0d, ACK every %0d segments or %0d cycles, shift %0d",
                       s.index, s.link.buffer_size, s.link.ack_every, s.link.ack_delay, s.link.shift));
  end

  phase($sformatf("traffic, %0d bytes each way per session", target));
  busy = 1;
  next_report = now_cycle() + 5000;
  while (busy) begin
    toe_session s;
    int unsigned choice;
    busy = 0;
    foreach (picked[i])
      if (order_bytes[picked[i]] < target || peer_bytes[picked[i]] < target) busy = 1;
    if (!busy) break;
    s = env.sessions[picked[$urandom_range(picked.size() - 1)]];
    choice = $urandom_range(99);
    if (choice < 45 && order_bytes[s.index] < target) begin
      // Bursts of orders give the duplicate ACKs of a fast retransmit
      repeat ($urandom_range(5, 1)) begin
        int unsigned length;
        length = ($urandom_range(1)) ? $urandom_range(200, 1) : $urandom_range(s.eff_mss, 1);
        peer_order(s, length);
        order_bytes[s.index] += length;
      end
    end else if (choice < 85 && peer_bytes[s.index] < target) begin
      // Short segments in a burst give the duplicate ACKs of a fast retransmit
      if (s.peer_outbox.size() < 6)
        repeat ($urandom_range(5, 1)) begin
          int unsigned length;
          length = ($urandom_range(1)) ? $urandom_range(160, 1) : $urandom_range(s.mss, 1);
          peer_data(s, length);
          peer_bytes[s.index] += length;
        end
    end else if (choice < 92 && order_bytes[s.index] < target && peer_session_quiet(s)) begin
      int unsigned committed_before;
      committed_before = s.commit_tail - s.iss;
      peer_spec_order(s, templates, spec_committed);
      order_bytes[s.index] += (s.commit_tail - s.iss) - committed_before;
    end

    // Close a window at a third and at two thirds of the orders
    if (closed_windows < 2 && order_total(picked, order_bytes) >= (closed_windows + 1) * target * picked.size() / 3)
    begin
      closed_windows++;
      peer_close_window(s);
    end
    env.wait_cycles($urandom_range(80, 5));
    if (now_cycle() >= next_report) begin
      int unsigned sent_bytes;
      int unsigned acked_bytes;
      next_report = now_cycle() + 5000;
      sent_bytes  = 0;
      acked_bytes = 0;
      foreach (picked[i]) begin
        sent_bytes  += env.sessions[picked[i]].commit_tail - env.sessions[picked[i]].iss - 1;
        acked_bytes += env.sessions[picked[i]].snd_una - env.sessions[picked[i]].iss - 1;
      end
      env.note($sformatf("orders %0d bytes committed, %0d acknowledged; link lost %0d/%0d, resends %0d",
                         sent_bytes, acked_bytes, env.to_peer.lost, env.to_engine.lost,
                         env.cover_hits.exists("tx data resent") ? env.cover_hits["tx data resent"] : 0));
    end
  end

  // Drive a zero window and a fast retransmission where the random traffic gave none
  if (peer_total_zero_windows(picked) == 0) begin
    phase("close a window, since none was advertised");
    peer_close_window(env.sessions[picked[0]]);
  end
  if (peer_total_fast_resends(picked) == 0) begin
    phase("lose a segment ahead of four, since the engine made no fast retransmission");
    peer_fast_retransmit(env.sessions[picked[0]]);
  end

  phase("drain with a clean link");
  peer_drain(picked);
  env.wait_quiet(100000);
  check_registers(picked);
  peer_check_sequence(picked);
  peer_check_streams(picked, rx_base);

  // Counts
  names = '{"engine resends", "engine fast resends", "engine probes", "RETRANSMIT events", "peer timeouts",
            "peer fast resends", "peer resends", "probes answered", "zero windows", "window updates",
            "peer duplicate ACKs", "segments kept early", "bytes to the peer", "bytes from the peer"};
  foreach (names[i]) totals[names[i]] = 0;
  foreach (picked[i]) begin
    toe_session   s;
    toe_peer_link link;
    s    = env.sessions[picked[i]];
    link = s.link;
    env.note($sformatf("session %0d: orders %0d bytes in %0d segments, peer data %0d bytes; engine resent %0d (fast %0d), RETRANSMIT %0d, probes %0d; peer timeouts %0d, fast %0d, resent %0d, probes answered %0d, zero windows %0d",
                       s.index, s.commit_tail - s.iss - 1, s.segments.size(), link.sent_stream.size(),
                       s.rtx_frames, s.fast_rtx_frames, s.rtx_events, s.probes, link.timeouts, link.fast_resends,
                       link.resent_segments, link.probes_answered, link.zero_windows));
    totals["engine resends"]        += s.rtx_frames;
    totals["engine fast resends"]   += s.fast_rtx_frames;
    totals["engine probes"]         += s.probes;
    totals["RETRANSMIT events"]     += s.rtx_events;
    totals["peer timeouts"]         += link.timeouts;
    totals["peer fast resends"]     += link.fast_resends;
    totals["peer resends"]          += link.resent_segments;
    totals["probes answered"]       += link.probes_answered;
    totals["zero windows"]          += link.zero_windows;
    totals["window updates"]        += link.window_updates;
    totals["peer duplicate ACKs"]   += link.dup_acks_sent;
    totals["segments kept early"]   += link.segments_early;
    totals["bytes to the peer"]     += s.peer_received.size();
    totals["bytes from the peer"]   += link.sent_stream.size();
  end
  totals["frames lost"]       = env.to_peer.lost + env.to_engine.lost;
  totals["frames duplicated"] = env.to_peer.duplicated + env.to_engine.duplicated;
  totals["frames reordered"]  = env.to_peer.reordered + env.to_engine.reordered;
  totals["frames delayed"]    = env.to_peer.delayed + env.to_engine.delayed;
  totals["frames corrupted"]  = env.to_engine.corrupted;
  totals["speculative frames"] = spec_committed;
  env.note($sformatf("link to the peer: %0d frames, %0d lost, %0d duplicated, %0d reordered, %0d delayed",
                     env.to_peer.frames, env.to_peer.lost, env.to_peer.duplicated, env.to_peer.reordered,
                     env.to_peer.delayed));
  env.note($sformatf("link to the engine: %0d frames, %0d lost, %0d duplicated, %0d reordered, %0d delayed, %0d bad FCS",
                     env.to_engine.frames, env.to_engine.lost, env.to_engine.duplicated, env.to_engine.reordered,
                     env.to_engine.delayed, env.to_engine.corrupted));
  foreach (totals[name]) env.note($sformatf("total %-22s %0d", name, totals[name]));

  // A disturbance that never happened checks nothing
  names = '{"frames lost", "frames duplicated", "frames reordered", "frames delayed", "engine resends",
            "engine fast resends", "engine probes", "peer timeouts", "peer fast resends", "probes answered",
            "zero windows", "speculative frames"};
  foreach (names[i])
    if (totals[names[i]] == 0) env.error($sformatf("%s never happened", names[i]));

  phase("close over a clean link");
  foreach (picked[i]) env.sessions[picked[i]].link = null;
  close_and_wait(picked);
  env.close_counters(counters);
endtask
