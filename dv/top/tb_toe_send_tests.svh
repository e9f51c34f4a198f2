// Send port tests, methods of toe_test

task automatic run_send_test(string name, output bit found);
  found = 1;
  case (name)
    "syn_ack_at_rto_tick":      syn_ack_at_rto_tick();
    "answers_while_ack_waits":  answers_while_ack_waits();
    "fin_acked_during_go_back": fin_acked_during_go_back();
    "fin_acked_at_decision":    fin_acked_at_decision();
    default: found = 0;
  endcase
endtask

// Helpers

// Report an error, and show it in the log beyond the environment's first 20
function void send_fail(string text);
  env.error(text);
  if (env.error_count > 20) env.note({"ERROR: ", text});
endfunction

// A segment is seen by the session state from 4 cycles after its last FCS byte at the earliest, and a
// decision reaches the lane 10 cycles after it is made. A pure ACK that starts fewer than 12 cycles
// after a segment's last FCS byte was therefore decided without it.
localparam int SEND_ANSWER_MIN = 12;

// Cycles after a tick at which a trial writes its OPEN, so that every SYN ends at the same phase
localparam int SEND_OPEN_PHASE = 65;

// An ACK with its last FCS byte in cycle c changes the scheduler's request register by c + 7 (c + 6, one
// cycle later for a late receive event). A decided frame whose request changed in cycle n has its
// tx_start in n + 2 at the latest, and its /S/ follows one cycle later, so no FIN that the ACK withdraws
// starts after c + 10.
localparam int SEND_FIN_WITHDRAWN = 10;

// A decided pure ACK is withdrawn once its session's control request falls, unless its tx_start is at
// most 2 cycles later, and its /S/ follows tx_start by one cycle. The request falls at TIME_WAIT's end,
// which is no later than the CLOSED event on evt_*, so no ACK of the session may start more than 3
// cycles after that event. The end itself can be as early as the TIME_WAIT-th tick after the peer's
// FIN, so an ACK that starts up to 3 cycles after that tick is never withdrawn. Between the two bounds
// the ports do not show when the request falls, and either outcome is taken.
localparam int SEND_CLOSED_MARGIN = 3;

// Trials with the peer's FIN in which the ACK of it must both leave and be withdrawn at least this often
localparam int SEND_MIN_OUTCOME = 3;

// Sessions whose go-backs keep the retransmit class busy, and the lengths of the segments each holds
// unacknowledged, as many long segments as the 4 KiB bank takes
localparam int SEND_BUSY = 9;
localparam int SEND_BUSY_LENGTHS[3] = '{1400, 1400, 1200};

// Wait for the next frame on the transmit lane that still runs 12 cycles after its /S/, which only
// a frame with payload does. Returns its /S/ cycle 12 cycles later, or -1 after limit cycles.
task automatic send_next_long_start(int unsigned limit, output longint start);
  longint began;
  longint from;
  bit     running;
  start   = -1;
  running = 0;
  from    = now_cycle();
  while (now_cycle() - from < limit) begin
    bit [63:0] data;
    bit [7:0]  ctrl;
    bit        ended;
    @(posedge env.misc.clk);
    data = env.tx.vif.d;
    ctrl = env.tx.vif.c;
    if (ctrl[0] && data[7:0] == XG_START) begin
      began   = now_cycle() - 1;
      running = 1;
      continue;
    end
    if (!running) continue;
    ended = 0;
    for (int lane = 0; lane < 8; lane++)
      if (ctrl[lane] && data[8*lane+:8] inside {XG_TERM, XG_ERROR}) ended = 1;
    if (ended) begin
      running = 0;
    end else if (now_cycle() - 1 - began >= 12) begin
      start = began;
      return;
    end
  end
endtask

// Pure ACKs of a session from wire index mark on. Each must carry snd_nxt and the ACK value given,
// and each trigger (the last FCS byte of a segment that calls for an answer) needs a pure ACK that
// starts SEND_ANSWER_MIN to limit cycles after it. With distinct set, each trigger takes an ACK of its
// own in order, otherwise one ACK may answer every segment it follows.
function void send_check_answers(toe_session s, int mark, longint triggers[$], string names[$], bit [31:0] value,
                                 bit distinct, longint limit, string tag);
  longint starts[$];
  bit     used[$];
  string  key;
  string  seen;
  key  = session_key(s);
  seen = "";
  for (int i = mark; i < wire_frames.size(); i++) begin
    yl_frame f;
    if (wire_keys[i] != key) continue;
    f = wire_frames[i];
    if (f.flags != TCP_ACK || f.payload.size() != 0) begin
      send_fail($sformatf("%s: session %0d sent %s at cycle %0d, expected pure ACKs only", tag, s.index,
                          f.describe(), wire_starts[i]));
      continue;
    end
    if (f.seq != s.snd_nxt || f.ack != value)
      send_fail($sformatf("%s: pure ACK at cycle %0d carries %08x/%08x, expected snd_nxt %08x and ACK %08x", tag,
                          wire_starts[i], f.seq, f.ack, s.snd_nxt, value));
    starts.push_back(wire_starts[i]);
    used.push_back(0);
    seen = {seen, $sformatf(" %0d", wire_starts[i])};
  end
  if (seen == "") seen = " none";
  if (starts.size() > triggers.size())
    send_fail($sformatf("%s: %0d pure ACKs for %0d segments that call for one (starts%s)", tag, starts.size(),
                        triggers.size(), seen));
  foreach (triggers[t]) begin
    int found;
    found = -1;
    foreach (starts[a]) begin
      if (distinct && used[a]) continue;
      if (starts[a] >= triggers[t] + SEND_ANSWER_MIN && starts[a] <= triggers[t] + limit) begin
        found = a;
        break;
      end
    end
    if (found < 0)
      send_fail($sformatf("%s: %s with its last FCS byte at cycle %0d got no pure ACK %08x of its own starting %0d to %0d cycles after it; pure ACK starts:%s",
                          tag, names[t], triggers[t], value, SEND_ANSWER_MIN, limit, seen));
    else used[found] = 1;
  end
endfunction

// Stale SYN after the SYN-ACK

// SYN-ACK of the test's peer with the MSS option, and window scale when the session's peer sends it
function yl_frame send_syn_ack(toe_session s);
  yl_frame f;
  f = env.peer_frame(s, TCP_SYN | TCP_ACK, s.peer_iss, s.iss + 1);
  f.tcp_options = {8'd2, 8'd4, s.peer_mss[15:8], s.peer_mss[7:0]};
  if (s.peer_sends_wscale) f.tcp_options = {f.tcp_options, 8'd1, 8'd3, 8'd3, 8'(s.peer_shift_option)};
  return f;
endfunction

// OPEN at a fixed phase after a tick, with the test as the peer, and wait for the SYN
task automatic send_open_syn(toe_session s, output int index);
  int mark;
  env.own_checks[s.index] = 1;
  s.vlan_en     = 0;
  s.peer_window = 16'hFFFF;
  wait_until(tick_after(now_cycle(), 1) + SEND_OPEN_PHASE);
  mark = wire_frames.size();
  env.open_session(s);
  next_wire_frame(s, mark, 2000, index);
  if (index < 0) begin
    send_fail($sformatf("session %0d sent no SYN after OPEN", s.index));
    return;
  end
  if (wire_frames[index].flags != TCP_SYN || wire_frames[index].seq != s.iss) begin
    send_fail($sformatf("session %0d: first frame after OPEN is %s, expected a SYN at ISS %08x", s.index,
                        wire_frames[index].describe(), s.iss));
    index = -1;
  end
endtask

// Hand a session the test has opened over to the environment model
function void send_hand_over(toe_session s, int unsigned syns, longint established);
  s.state             = TCP_ESTABLISHED;
  s.rcv_nxt           = s.peer_iss + 1;
  s.snd_una           = s.iss + 1;
  s.snd_nxt           = s.iss + 1;
  s.right_edge        = s.iss + 1 + s.peer_window;
  s.snd_wl1           = s.peer_iss;
  s.snd_wl2           = s.iss + 1;
  s.eff_mss           = (s.peer_mss < s.mss) ? s.peer_mss : s.mss;
  s.peer_shift        = s.peer_sends_wscale ? ((s.peer_shift_option > 14) ? 14 : s.peer_shift_option) : 0;
  s.ack_valid         = 1;
  s.last_ack          = s.rcv_nxt;
  s.established_cycle = established;
  s.peer_rcv_nxt      = s.iss + 1;
  s.peer_snd_nxt      = s.peer_iss + 1;
  s.peer_snd_una      = s.peer_iss + 1;
  s.peer_state        = PEER_OPEN;
  s.syn_frames        = syns;
  if (syns > 1) begin
    s.rtx_frames    += syns - 1;
    s.rtx_allowance += syns - 1;
  end
  env.own_checks[s.index] = 0;
endfunction

// Frames of a session after its SYN, up to a cycle: SYNs at ISS only, and a first pure ACK at ISS + 1
task automatic send_watch_handshake(toe_session s, int syn, longint stop_at, longint syn_ack_end, string tag,
                                    output int unsigned syns);
  string key;
  bit    acked;
  wait_until(stop_at);
  key   = session_key(s);
  syns  = 1;
  acked = 0;
  for (int i = syn + 1; i < wire_frames.size(); i++) begin
    yl_frame f;
    if (wire_keys[i] != key) continue;
    f = wire_frames[i];
    if (f.flags == TCP_SYN) begin
      syns++;
      if (f.seq != s.iss || f.ack != 0)
        send_fail($sformatf("%s: SYN at cycle %0d (%0d cycles after the SYN-ACK) carries sequence %08x, expected ISS %08x",
                            tag, wire_starts[i], wire_starts[i] - syn_ack_end, f.seq, s.iss));
      else if (wire_starts[i] > syn_ack_end)
        env.note($sformatf("  %s: SYN at ISS starts %0d cycles after the SYN-ACK", tag, wire_starts[i] - syn_ack_end));
      if (acked)
        send_fail($sformatf("%s: SYN at cycle %0d after the session's ACK of the SYN-ACK", tag, wire_starts[i]));
    end else if (f.flags == TCP_ACK && f.payload.size() == 0) begin
      if (!acked && (f.seq != s.iss + 1 || f.ack != s.peer_iss + 1))
        send_fail($sformatf("%s: first pure ACK at cycle %0d is %08x/%08x, expected ISS + 1 %08x and %08x", tag,
                            wire_starts[i], f.seq, f.ack, s.iss + 1, s.peer_iss + 1));
      else if (acked)
        send_fail($sformatf("%s: second pure ACK at cycle %0d (%08x/%08x) with nothing owed", tag, wire_starts[i],
                            f.seq, f.ack));
      acked = 1;
    end else begin
      send_fail($sformatf("%s: unexpected frame %s at cycle %0d", tag, f.describe(), wire_starts[i]));
    end
  end
  if (!acked) send_fail($sformatf("%s: no pure ACK of the SYN-ACK by cycle %0d", tag, stop_at));
endtask

// RTO_INIT 2. Each trial opens a session at the same tick phase and answers its SYN with a SYN-ACK
// whose last FCS byte is offset cycles before the tick on which the SYN's timer expires (after it for
// a negative offset). A SYN that leaves after the SYN-ACK must carry the ISS, the first pure ACK ISS + 1,
// and the order sent afterwards ISS + 1.
task automatic syn_ack_at_rto_tick();
  int unsigned picked[$];
  int unsigned used[$];
  int          placed[int];
  toe_session  s;
  int          syn;
  int          resend;
  int          expiry_tick;
  int          phase_ref;
  int          latency;
  int          next;
  int          wanted[$];
  longint      handed;
  yl_rx_item   item;
  int unsigned syns;

  ackt_start_monitors();
  rtx_timers(2, 16, 4);
  void'(pick_sessions(NUM_SESSIONS, picked));
  next = 0;

  // Calibrate the expiry tick with a SYN that is not answered
  s = env.sessions[picked[next++]];
  used.push_back(s.index);
  phase("expiry tick of an unanswered SYN");
  send_open_syn(s, syn);
  if (syn < 0) return;
  next_wire_frame(s, syn + 1, (env.globals.rto_init + 3) * tick_period, resend);
  if (resend < 0 || wire_frames[resend].flags != TCP_SYN || wire_frames[resend].seq != s.iss) begin
    send_fail($sformatf("session %0d: SYN not resent at ISS %08x after RTO_INIT %0d ticks", s.index, s.iss,
                        env.globals.rto_init));
    return;
  end
  expiry_tick = rtx_tick_number(wire_ends[syn], wire_starts[resend]);
  phase_ref   = int'(wire_ends[syn] - tick_at_or_before(wire_ends[syn]));
  env.note($sformatf("SYN ends %0d cycles after a tick, resent after tick %0d from its end", phase_ref, expiry_tick));
  if (phase_ref < 15 || phase_ref > tick_period - 15)
    send_fail($sformatf("SYN ends %0d cycles after a tick, too close to a tick to count its expiry", phase_ref));
  if (expiry_tick != env.globals.rto_init && expiry_tick != env.globals.rto_init + 1)
    send_fail($sformatf("SYN resent after tick %0d, RTO_INIT %0d", expiry_tick, env.globals.rto_init));
  spec_edge(handed);
  item = env.send_frame(send_syn_ack(s), s.index);
  s.expect_event(EVT_ESTABLISHED, 0, now_cycle());
  rtx_wait_fcs(item);
  latency = int'(item.fcs_cycle - handed);
  send_watch_handshake(s, resend, item.fcs_cycle + 4 * tick_period, item.fcs_cycle, "calibration", syns);
  send_hand_over(s, syns + 1, item.fcs_cycle);
  order_when_room(s, $urandom_range(s.eff_mss, 1));

  // Offsets of the SYN-ACK's end before the expiry tick, then any that the lane phase skipped
  for (int offset = -6; offset <= 20; offset++) wanted.push_back(offset);
  while (wanted.size() != 0 && next < NUM_SESSIONS) begin
    int     offset;
    int     achieved;
    int     phase_now;
    longint tick;
    string  tag;

    offset = wanted.pop_front();
    rtx_wait_sent(s);
    env.wait_cycles(100);
    s = env.sessions[picked[next++]];
    used.push_back(s.index);
    send_open_syn(s, syn);
    if (syn < 0) return;
    phase_now = int'(wire_ends[syn] - tick_at_or_before(wire_ends[syn]));
    if (phase_now < 15 || phase_now > tick_period - 15)
      send_fail($sformatf("session %0d: SYN ends %0d cycles after a tick, too close to a tick to count its expiry",
                          s.index, phase_now));
    tick = tick_after(wire_ends[syn], expiry_tick);

    // Place the SYN-ACK's last FCS byte offset cycles before the expiry tick
    do spec_edge(handed); while (handed < tick - offset - latency);
    item = env.send_frame(send_syn_ack(s), s.index);
    s.expect_event(EVT_ESTABLISHED, 0, now_cycle());
    rtx_wait_fcs(item);
    latency  = int'(item.fcs_cycle - handed);
    achieved = int'(tick - item.fcs_cycle);
    tag = $sformatf("session %0d, SYN ends %0d cycles after a tick, SYN-ACK ends %0d cycles before the expiry tick %0d",
                    s.index, phase_now, achieved, tick);
    phase(tag);
    placed[achieved] = placed.exists(achieved) ? placed[achieved] + 1 : 1;
    send_watch_handshake(s, syn, item.fcs_cycle + 4 * tick_period, item.fcs_cycle, tag, syns);
    send_hand_over(s, syns, item.fcs_cycle);
    order_when_room(s, $urandom_range(s.eff_mss, 1));

    // Try the offsets that were not placed once more
    if (wanted.size() == 0) begin
      for (int missing = -2; missing <= 16; missing++) begin
        int tries;
        tries = 0;
        foreach (wanted[w]) if (wanted[w] == missing) tries++;
        if (!placed.exists(missing) && tries == 0 && next < NUM_SESSIONS - 1) wanted.push_back(missing);
      end
      if (wanted.size() != 0) env.note($sformatf("offsets %p not placed yet, trying again", wanted));
    end
  end
  for (int offset = -2; offset <= 16; offset++)
    if (!placed.exists(offset)) send_fail($sformatf("no SYN-ACK ended %0d cycles before the expiry tick", offset));
  begin
    string text;
    text = "";
    foreach (placed[offset]) text = {text, $sformatf(" %0d", offset)};
    env.note($sformatf("SYN-ACKs ended before the expiry tick by:%s cycles", text));
  end

  phase("orders sent, registers, close");
  env.wait_quiet();
  check_registers(used);
  close_and_wait(used);
  env.close_counters(counters);
endtask

// Answers owed while a pure ACK is built or waits

// An in-order 40-byte segment, then an old copy of it or a segment beyond a 40-byte hole, gap cycles
// later. Each calls for a pure ACK of its own unless the first ACK starts late enough to answer both.
task automatic send_pair_trial(toe_session s, bit ahead, int gap, string tag);
  yl_frame   first;
  yl_frame   second;
  yl_rx_item one;
  yl_rx_item two;
  longint    handed;
  longint    later;
  bytes_t    data;
  bit [31:0] seq;
  int        mark;
  longint    triggers[$];
  string     names[$];

  env.wait_cycles(60);
  mark  = wire_frames.size();
  seq   = s.peer_snd_nxt;
  data  = env.random_bytes(40);
  first = env.peer_frame(s, TCP_ACK | TCP_PSH, seq, s.snd_una);
  first.payload = data;
  second = env.peer_frame(s, TCP_ACK | TCP_PSH, ahead ? seq + 80 : seq, s.snd_una);
  second.payload = ahead ? env.random_bytes(40) : data;
  spec_edge(handed);
  one = env.send_frame(first, s.index);
  s.peer_snd_nxt += 40;
  do spec_edge(later); while (later < handed + gap);
  two = env.send_frame(second, s.index);
  rtx_wait_fcs(two);
  env.wait_cycles(400);
  triggers = '{one.fcs_cycle, two.fcs_cycle};
  names    = '{"the new segment", ahead ? string'("the segment beyond the hole") : string'("the old copy")};
  send_check_answers(s, mark, triggers, names, seq + 40, 0, 250,
                     $sformatf("%s, second segment %0d cycles after the first", tag, two.fcs_cycle - one.fcs_cycle));
endtask

// Keep 1460-byte orders of a session queued until send_feed_stop is set
bit send_feed_stop;

task automatic send_feed(toe_session s);
  while (!send_feed_stop) begin
    order_when_room(s, 1460);
    @(posedge env.misc.clk);
  end
endtask

// While another session sends long frames back to back, an in-order segment early in one of them makes
// the session's pure ACK wait behind it, and an out-of-order segment arrives offset cycles after the
// start of that frame and of the next two. Each out-of-order segment arrives after the answer to the
// one before was decided, so it needs a duplicate ACK of its own, and the peer sees its third one.
// The test checks the session itself, because the model takes a pure ACK that starts well after a
// segment as its answer even when it was decided before the segment.
task automatic send_long_frame_round(toe_session x, toe_session y, int offset, output bit placed);
  longint    start;
  longint    handed;
  longint    triggers[$];
  string     names[$];
  bit [31:0] seq;
  int        mark;
  yl_frame   f;
  yl_rx_item item;
  int        latency;
  longint    first_at;
  string     tag;
  bytes_t    in_order;
  bytes_t    group;
  yl_rx_beat beat;
  int        good;
  int        bad;

  placed = 0;
  tag = $sformatf("out-of-order segments %0d cycles into long frames", offset);
  rtx_hold_peer(x);
  env.own_checks[x.index] = 1;
  while (env.own_rx.try_get(beat)) ;
  send_feed_stop = 0;
  fork
    send_feed(y);
  join_none
  send_next_long_start(5000, start);
  if (start < 0) begin
    send_fail($sformatf("%s: no long frame of session %0d", tag, y.index));
    send_feed_stop = 1;
    return;
  end
  mark = wire_frames.size();
  seq  = x.peer_snd_nxt;

  // In-order segment early in the first long frame
  f = env.peer_frame(x, TCP_ACK | TCP_PSH, seq, x.snd_una);
  f.payload = env.random_bytes(40);
  in_order  = f.payload;
  spec_edge(handed);
  item = env.send_frame(f, x.index);
  x.peer_snd_nxt += 40;
  rtx_wait_fcs(item);
  latency = int'(item.fcs_cycle - handed);
  triggers.push_back(item.fcs_cycle);
  names.push_back("the in-order segment");
  first_at = (item.fcs_cycle + 24 > start + offset) ? item.fcs_cycle + 24 : start + offset;

  // One segment beyond a 40-byte hole in each of three long frames
  for (int k = 0; k < 3; k++) begin
    if (k != 0) begin
      send_next_long_start(2000, start);
      if (start < 0) begin
        send_fail($sformatf("%s: no long frame %0d of session %0d", tag, k, y.index));
        send_feed_stop = 1;
        return;
      end
    end
    f = env.peer_frame(x, TCP_ACK | TCP_PSH, seq + 80 + 40 * k, x.snd_una);
    f.payload = env.random_bytes(40);
    do spec_edge(handed); while (handed < ((k == 0) ? first_at : start + offset) - latency);
    item = env.send_frame(f, x.index);
    rtx_wait_fcs(item);
    triggers.push_back(item.fcs_cycle);
    names.push_back($sformatf("out-of-order segment %0d, %0d cycles into a long frame", k + 1,
                              item.fcs_cycle - start));
    env.note($sformatf("  out-of-order segment %0d ends %0d cycles after the long frame's /S/ at %0d", k + 1,
                       item.fcs_cycle - start, start));
  end
  send_feed_stop = 1;
  env.wait_cycles(1000);
  x.rcv_nxt = seq + 40;
  send_check_answers(x, mark, triggers, names, seq + 40, 1, 800, tag);

  // Received payload: the in-order segment good, the three others bad
  good = 0;
  bad  = 0;
  while (env.own_rx.try_get(beat)) begin
    for (int lane = 0; lane < 8; lane++) if (beat.keep[lane]) group.push_back(beat.data[8*lane+:8]);
    if (!beat.last) continue;
    if (beat.good) begin
      good++;
      if (group != in_order) send_fail($sformatf("%s: m_rx segment of %0d bytes differs from the in-order segment", tag,
                                                 group.size()));
    end else begin
      bad++;
    end
    group.delete();
  end
  if (good != 1 || bad != 3)
    send_fail($sformatf("%s: m_rx delivered %0d good and %0d bad segments, expected 1 and 3", tag, good, bad));

  // Bring the model along
  x.last_ack  = x.rcv_nxt;
  x.ack_valid = 1;
  x.owed.delete();
  env.own_checks[x.index] = 0;
  placed = 1;
endtask

task automatic answers_while_ack_waits();
  int unsigned picked[$];
  toe_session  x;
  toe_session  y;
  int unsigned in_flight[3] = '{0, 200, 1400};
  int          offsets[4] = '{25, 70, 120, 165};

  ackt_start_monitors();
  rtx_timers(1000, 4000, 4);
  env.throttle_rx = 0;
  env.payload.ready_percent = 100;
  ackt_open(2, picked);
  x = env.sessions[picked[0]];
  y = env.sessions[picked[1]];

  // Idle port, a second segment at each gap behind an in-order one
  foreach (in_flight[i]) begin
    rtx_hold_peer(x);
    if (in_flight[i] != 0) begin
      env.queue_order(x.index, in_flight[i]);
      rtx_wait_sent(x);
    end
    for (int ahead = 0; ahead < 2; ahead++) begin
      phase($sformatf("%0d bytes in flight, an in-order segment and %s", in_flight[i],
                      ahead ? string'("one beyond a hole") : string'("its old copy")));
      for (int gap = 14; gap <= 45; gap++)
        send_pair_trial(x, ahead[0], gap, $sformatf("%0d bytes in flight, %s", in_flight[i],
                                                    ahead ? string'("segment beyond a hole") : string'("old copy")));
    end
    ackt_quiet(x);
  end

  // Duplicate ACKs owed while pure ACKs wait behind long frames
  foreach (offsets[i]) begin
    bit placed;
    phase($sformatf("three out-of-order segments %0d cycles into long frames of session %0d", offsets[i], y.index));
    env.queue_order(x.index, 200);
    rtx_wait_sent(x);
    send_long_frame_round(x, y, offsets[i], placed);
    ackt_quiet(x);
    if (!placed) break;
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// FIN resent after its ACK

// Open sessions with a full MSS, as ackt_open does
task automatic send_open(int unsigned picked[$]);
  foreach (picked[i]) begin
    toe_session s;
    s = env.sessions[picked[i]];
    s.vlan_en           = 0;
    s.mss               = 1460;
    s.peer_mss          = 1460;
    s.peer_shift_option = 0;
    s.peer_sends_wscale = 1;
  end
  open_all(picked);
  env.wait_quiet();
endtask

task automatic send_open_one(toe_session s);
  int unsigned one[$];
  one.push_back(s.index);
  send_open(one);
endtask

// Close a session, check that its next frame from wire index from is the FIN at commit_tail carrying
// rcv_nxt, and move the model past it. fin is -1 when the check failed.
task automatic send_close_fin(toe_session s, int from, int unsigned limit, output int fin);
  env.close_session(s);
  next_wire_frame(s, from, limit, fin);
  if (fin < 0 || wire_frames[fin].flags != (TCP_FIN | TCP_ACK) || wire_frames[fin].seq != s.commit_tail ||
      wire_frames[fin].ack != s.rcv_nxt) begin
    send_fail($sformatf("session %0d: no FIN at %08x/%08x after CLOSE%s", s.index, s.commit_tail, s.rcv_nxt,
                        (fin < 0) ? "" : {", sent ", wire_frames[fin].describe()}));
    fin = -1;
    return;
  end
  send_fin_left(s);
endtask

// Send the peer's FIN with the ACK of a session's FIN, and move the model into TIME_WAIT
task automatic send_peer_close(toe_session f, output yl_rx_item item);
  yl_frame ack;
  ack  = env.peer_frame(f, TCP_FIN | TCP_ACK, f.peer_snd_nxt, f.commit_tail + 1);
  item = env.send_frame(ack, f.index);
  rtx_wait_fcs(item);
  f.snd_una       = f.commit_tail + 1;
  f.peer_snd_nxt += 1;
  f.rcv_nxt      += 1;
  f.ack_valid     = 1;
  f.last_ack      = f.rcv_nxt;
  f.expect_event(EVT_PEER_CLOSED, 0, item.fcs_cycle);
  env.enter_time_wait(f, item.fcs_cycle);
endtask

// Move the model of a closed session past its first FIN
function void send_fin_left(toe_session s);
  s.fin_sent = 1;
  s.snd_nxt  = s.commit_tail + 1;
  s.state    = (s.state == TCP_CLOSE_WAIT) ? TCP_LAST_ACK : TCP_FIN_WAIT_1;
endfunction

// First cycle by which a pure ACK owed for a segment ending in cycle fcs must have started on a free
// port, by the environment's rule for every session, or -1 when the port was never free that long
// before cycle limit. Frames of the session from index from that start before limit delay its
// eligibility.
function longint send_free_port_deadline(toe_session s, int from, longint fcs, longint limit);
  string  key;
  longint ready;
  longint free_from;
  longint free_to;
  longint due;

  // Session eligible and its answer seen
  key   = session_key(s);
  ready = fcs + ACK_RAISE_LAST + ANSWER_SEEN;
  for (int w = from; w < wire_frames.size(); w++)
    if (wire_keys[w] == key && wire_starts[w] < limit && wire_ends[w] + ELIGIBLE_AFTER_END > ready)
      ready = wire_ends[w] + ELIGIBLE_AFTER_END;

  // Scan the idle stretches of the lane up to cycle limit
  free_from = wire_ends[from] + 1;
  for (int w = from + 1; w <= wire_frames.size() && free_from < limit; w++) begin
    free_to = (w < wire_frames.size()) ? wire_starts[w] - 1 : now_cycle() - 1;
    if (free_to >= limit) free_to = limit - 1;
    if (free_to >= ready) begin
      due = ((free_from > ready) ? free_from : ready) + DECIDE_TO_START + ANSWER_SLACK + 1;
      if (free_to >= due) return due;
    end
    if (w < wire_frames.size()) free_from = wire_ends[w] + 1;
  end
  return -1;
endfunction

// The busy sessions each commit three long segments that their peers leave unacknowledged, so with
// RTO_MAX equal to RTO_INIT their go-backs keep the retransmit class busy. The FIN session is opened,
// and closed once the first go-back has started. Its FIN is lost, and its expiry, seen as its
// RETRANSMIT event, falls among the go-backs, where the FIN resend waits as a control frame behind
// long frames. The ACK of the FIN (with the peer's FIN when to_time_wait is set) ends delay cycles
// after the expiry tick, while the resend still waits. No FIN of the session may start more than
// SEND_FIN_WITHDRAWN cycles after the ACK's last FCS byte. The peer's FIN is answered by one pure ACK,
// or by none when TIME_WAIT ends before that ACK can start, and answered is set or cleared to tell.
task automatic send_fin_trial(toe_session f, toe_session busy[$], int delay, bit to_time_wait,
                              output bit exercised, output int achieved, output int answered);
  int        mark;
  int        events_from;
  int        fin;
  int        answers;
  int        resends;
  longint    from;
  longint    expiry_event;
  longint    tick;
  longint    c;
  longint    peer_fin;
  longint    answer_start;
  longint    earliest_end;
  longint    closed;
  longint    forced;
  yl_frame   ack;
  yl_rx_item item;
  string     key;
  string     tag;
  string     state;

  exercised = 0;
  achieved  = -1;
  answered  = -1;
  send_open_one(f);
  key         = session_key(f);
  mark        = wire_frames.size();
  events_from = event_codes.size();
  foreach (busy[i]) rtx_hold_peer(busy[i]);
  foreach (busy[i])
    for (int k = 0; k < $size(SEND_BUSY_LENGTHS); k++) env.queue_order(busy[i].index, SEND_BUSY_LENGTHS[k]);

  // Close once the first go-back of a busy session has started
  from = now_cycle();
  forever begin
    int started;
    started = 0;
    foreach (busy[i]) if (first_event_cycle(busy[i].index, EVT_RETRANSMIT, events_from) >= 0) started++;
    if (started != 0) break;
    if (now_cycle() - from > (env.globals.rto_init + 30) * tick_period) begin
      send_fail("no busy session started a go-back");
      return;
    end
    @(posedge env.misc.clk);
  end
  env.own_checks[f.index] = 1;
  send_close_fin(f, mark, 4000, fin);
  if (fin < 0) return;

  // Expiry of the lost FIN, handled once its RETRANSMIT event is out
  from = now_cycle();
  while (first_event_cycle(f.index, EVT_RETRANSMIT, events_from) < 0 &&
         now_cycle() - from < (env.globals.rto_init + 3) * tick_period)
    @(posedge env.misc.clk);
  expiry_event = first_event_cycle(f.index, EVT_RETRANSMIT, events_from);
  if (expiry_event < 0) begin
    send_fail($sformatf("session %0d: no RETRANSMIT event for the lost FIN", f.index));
    return;
  end
  tick = tick_at_or_before(expiry_event);
  if (tick < tick_after(wire_starts[fin], env.globals.rto_init) ||
      tick > tick_after(wire_ends[fin], env.globals.rto_init + 1))
    send_fail($sformatf("session %0d: FIN sent at cycle %0d expired on the tick at %0d, RTO_INIT %0d", f.index,
                        wire_starts[fin], tick, env.globals.rto_init));

  // ACK of the FIN, delay cycles after the expiry tick
  ack = env.peer_frame(f, to_time_wait ? (TCP_FIN | TCP_ACK) : TCP_ACK, f.peer_snd_nxt, f.commit_tail + 1);
  ackt_send_at(ack, f.index, tick + delay, item);
  c        = item.fcs_cycle;
  achieved = int'(c - tick);
  state    = to_time_wait ? "TIME_WAIT" : "FIN_WAIT_2";
  tag = $sformatf("session %0d, ACK%s of the FIN ends %0d cycles after the expiry tick %0d (RETRANSMIT event in %0d)",
                  f.index, to_time_wait ? string'(" and FIN") : string'(""), achieved, tick, expiry_event);
  phase(tag);
  if (achieved < delay || achieved > delay + 10)
    send_fail($sformatf("%s: wanted %0d cycles after the expiry tick", tag, delay));
  f.snd_una = f.commit_tail + 1;
  peer_fin = c;
  if (to_time_wait) begin
    f.peer_snd_nxt += 1;
    f.rcv_nxt      += 1;
    f.expect_event(EVT_PEER_CLOSED, 0, c);
    env.enter_time_wait(f, c);
  end else begin
    f.state = TCP_FIN_WAIT_2;
  end

  // Keep the go-backs running long after the resend would have won a decision, then close the peer's side
  wait_until(c + 4000);
  foreach (busy[i]) rtx_release_peer(busy[i]);
  if (!to_time_wait) begin
    ack = env.peer_frame(f, TCP_FIN | TCP_ACK, f.peer_snd_nxt, f.commit_tail + 1);
    item = env.send_frame(ack, f.index);
    rtx_wait_fcs(item);
    f.peer_snd_nxt += 1;
    f.rcv_nxt      += 1;
    f.expect_event(EVT_PEER_CLOSED, 0, item.fcs_cycle);
    env.enter_time_wait(f, item.fcs_cycle);
    peer_fin = item.fcs_cycle;
  end
  f.ack_valid     = 1;
  f.last_ack      = f.rcv_nxt;
  f.rtx_allowance = 1;
  env.wait_quiet();

  // Wait for the CLOSED event of TIME_WAIT's end
  earliest_end = tick_after(peer_fin, env.globals.time_wait);
  while (first_event_cycle(f.index, EVT_CLOSED, events_from) < 0 &&
         now_cycle() < peer_fin + (env.globals.time_wait + 3) * tick_period)
    @(posedge env.misc.clk);
  closed = first_event_cycle(f.index, EVT_CLOSED, events_from);
  if (closed < 0) begin
    send_fail($sformatf("%s: no CLOSED event after TIME_WAIT", tag));
    return;
  end
  if (closed < earliest_end)
    send_fail($sformatf("%s: CLOSED event at cycle %0d, before tick %0d after the peer's FIN at %0d", tag, closed,
                        env.globals.time_wait, earliest_end));

  // Every frame of the session up to CLOSED
  answers      = 0;
  answer_start = -1;
  resends      = 0;
  exercised    = 1;
  for (int w = fin + 1; w < wire_frames.size(); w++) begin
    yl_frame g;
    if (wire_keys[w] != key) continue;
    g = wire_frames[w];
    if (g.flags[0]) begin
      resends++;
      if (g.seq != f.commit_tail)
        send_fail($sformatf("%s: FIN resent at cycle %0d with sequence %08x, expected the commit tail %08x", tag,
                            wire_starts[w], g.seq, f.commit_tail));
      if (wire_starts[w] <= c + SEND_FIN_WITHDRAWN) begin
        exercised = 0;
        f.rtx_frames++;
      end else begin
        send_fail($sformatf("%s: FIN resent in %s at cycle %0d, %0d cycles after the last FCS byte of its ACK (limit %0d)",
                            tag, state, wire_starts[w], wire_starts[w] - c, SEND_FIN_WITHDRAWN));
      end
    end else if (g.flags == TCP_ACK && g.payload.size() == 0 && wire_starts[w] > c) begin
      answers++;
      if (answers == 1) answer_start = wire_starts[w];
      if (g.seq != f.commit_tail + 1 || g.ack != f.rcv_nxt || answers > 1)
        send_fail($sformatf("%s: pure ACK %08x/%08x at cycle %0d, expected only one, at %08x/%08x, for the peer's FIN",
                            tag, g.seq, g.ack, wire_starts[w], f.commit_tail + 1, f.rcv_nxt));
    end else begin
      send_fail($sformatf("%s: unexpected frame %s at cycle %0d", tag, g.describe(), wire_starts[w]));
    end
  end

  // Check the ACK of the peer's FIN against TIME_WAIT's end
  forced = send_free_port_deadline(f, fin, peer_fin, (answer_start < 0) ? now_cycle() : answer_start);
  if (answer_start > closed + SEND_CLOSED_MARGIN)
    send_fail($sformatf("%s: ACK of the peer's FIN started at cycle %0d from CLOSED, %0d cycles after the CLOSED event at %0d (limit %0d)",
                        tag, answer_start, answer_start - closed, closed, SEND_CLOSED_MARGIN));
  if (forced >= 0 && forced <= earliest_end + SEND_CLOSED_MARGIN && (answer_start < 0 || answer_start > forced))
    send_fail($sformatf("%s: the peer's FIN ending at cycle %0d was not acknowledged by cycle %0d on a free port, while TIME_WAIT lasted at least up to tick %0d (ACK %s)",
                        tag, peer_fin, forced, earliest_end,
                        (answer_start < 0) ? string'("never sent") : $sformatf("at %0d", answer_start)));
  answered = (answers != 0);
  env.note($sformatf("  %s: peer's FIN ends at %0d, TIME_WAIT ends from tick %0d, CLOSED event at %0d, ACK of the FIN %s%s",
                     tag, peer_fin, earliest_end, closed,
                     (answer_start < 0) ? string'("withdrawn at TIME_WAIT's end") :
                     (answer_start > earliest_end + SEND_CLOSED_MARGIN) ?
                       $sformatf("starts at %0d, where the ports leave the order free", answer_start) :
                       $sformatf("starts at %0d", answer_start),
                     (forced < 0) ? string'("") : $sformatf(", a free port owed it by %0d", forced)));
  env.note($sformatf("  %s: %0d FIN resends, %s", tag, resends, exercised ?
                     string'("none started before the ACK's limit, so the resend waited while the ACK was applied") :
                     string'("the resend started before the ACK's limit")));
  env.own_checks[f.index] = 0;
endtask

task automatic fin_acked_during_go_back();
  int unsigned picked[$];
  toe_session  busy[$];
  int          exercised;
  int          trials;
  int          next;
  int          outcomes[2][2];
  string       placed;

  ackt_start_monitors();
  env.throttle_rx = 0;
  rtx_timers(30, 30, 8);
  void'(pick_sessions(SEND_BUSY + 2 * 11, picked));
  for (int i = 0; i < SEND_BUSY; i++) busy.push_back(env.sessions[picked[i]]);
  send_open(picked[0:SEND_BUSY-1]);
  bnd_rx_calibrate(busy[0]);

  exercised = 0;
  trials    = 0;
  next      = SEND_BUSY;
  placed    = "";
  outcomes  = '{default: 0};
  for (int delay = 20; delay <= 170; delay += 15) begin
    for (int to_time_wait = 0; to_time_wait < 2; to_time_wait++) begin
      toe_session f;
      bit         counted;
      int         achieved;
      int         answered;
      f = env.sessions[picked[next++]];
      phase($sformatf("session %0d closes behind the go-backs of %0d sessions, ACK%s of its FIN %0d cycles after the expiry",
                      f.index, SEND_BUSY, to_time_wait ? string'(" and FIN") : string'(""), delay));
      send_fin_trial(f, busy, delay, to_time_wait[0], counted, achieved, answered);
      trials++;
      if (counted) exercised++;
      if (answered >= 0) outcomes[to_time_wait][answered]++;
      placed = {placed, $sformatf(" %0d", achieved)};
    end
  end
  env.note($sformatf("ACKs of the FIN ended after the expiry tick by:%s cycles", placed));
  env.note($sformatf("%0d of %0d trials had the FIN resend still waiting when its ACK was applied", exercised, trials));
  if (exercised * 4 < trials * 3)
    send_fail($sformatf("only %0d of %0d trials had the FIN resend still waiting when its ACK was applied", exercised,
                        trials));

  // Both outcomes of TIME_WAIT's end against the waiting ACK
  env.note($sformatf("trials with the peer's FIN on the ACK of ours: ACK sent in %0d, withdrawn at TIME_WAIT's end in %0d",
                     outcomes[1][1], outcomes[1][0]));
  env.note($sformatf("trials with the peer's FIN later: ACK sent in %0d, withdrawn at TIME_WAIT's end in %0d",
                     outcomes[0][1], outcomes[0][0]));
  if (outcomes[1][1] < SEND_MIN_OUTCOME || outcomes[1][0] < SEND_MIN_OUTCOME)
    send_fail($sformatf("trials with the peer's FIN on the ACK of ours sent the ACK in %0d and withdrew it in %0d, expected at least %0d each",
                        outcomes[1][1], outcomes[1][0], SEND_MIN_OUTCOME));
  check_registers(picked[0:SEND_BUSY-1]);
  env.close_counters(counters);
endtask

// FIN resend lowered at its decision

// Cycles after a tick at which a trial closes its session, and before the FIN's expiry tick at which
// the busy sessions' orders are queued, so that the long frame is on the wire at the expiry
localparam int SEND_CLOSE_PHASE = 30;
localparam int SEND_ORDER_LEAD  = 250;

// Cycles from the /S/ of the first short frame to that of the third, at 17.25 cycles a frame
localparam int SEND_SHORT_SPAN = 35;

// Busy sessions send one 1400-byte order and three 60-byte orders, and their peers hold their ACKs
// meanwhile. The lost FIN expires while the long frame is on the wire, and its resend loses to the
// data class until the last short frame starts and frees the prep slot, where it is decided. The ACK
// of the FIN ends offset cycles from that frame's /S/. The FIN carried rcv_nxt and the ACK calls for
// no answer, so no pure ACK is owed, and once the FIN is acknowledged no resend is owed either. From
// the lost FIN up to the peer's FIN the session may therefore send nothing but a FIN resend that
// starts no later than SEND_FIN_WITHDRAWN cycles after the ACK's last FCS byte.
task automatic send_pick_trial(toe_session f, toe_session busy[$], int offset, output bit pending,
                               output int achieved);
  int        mark;
  int        events_from;
  int        fin;
  int        last;
  int        resends;
  longint    expiry;
  longint    expiry_event;
  longint    long_start;
  longint    short_start;
  longint    c;
  longint    triggers[$];
  string     names[$];
  yl_frame   ack;
  yl_rx_item item;
  string     key;
  string     tag;

  pending  = 0;
  achieved = 0;
  send_open_one(f);
  key         = session_key(f);
  events_from = event_codes.size();

  // Close at a fixed phase and lose the FIN
  wait_until(tick_after(now_cycle(), 1) + SEND_CLOSE_PHASE);
  mark = wire_frames.size();
  env.own_checks[f.index] = 1;
  send_close_fin(f, mark, 2000, fin);
  if (fin < 0) return;
  expiry     = tick_after(wire_starts[fin], env.globals.rto_init);

  // Long frame across the expiry tick, short frames behind it
  wait_until(expiry - SEND_ORDER_LEAD);
  foreach (busy[i]) rtx_hold_peer(busy[i]);
  mark = wire_frames.size();
  env.queue_order(busy[0].index, 1400);
  for (int i = 1; i < busy.size(); i++) env.queue_order(busy[i].index, 60);
  ackt_next_start(now_cycle(), 2000, long_start);
  ackt_next_start(long_start, 2000, short_start);
  if (short_start < 0) begin
    send_fail($sformatf("session %0d: the busy sessions sent no frames", f.index));
    return;
  end

  // ACK of the FIN around the start of the last short frame
  ack = env.peer_frame(f, TCP_ACK, f.peer_snd_nxt, f.commit_tail + 1);
  ackt_send_at(ack, f.index, short_start + SEND_SHORT_SPAN + offset, item);
  c         = item.fcs_cycle;
  f.snd_una = f.commit_tail + 1;
  f.state   = TCP_FIN_WAIT_2;

  // Last of the busy frames, which the round robin orders
  wait_until(c + 100);
  foreach (busy[i]) rtx_release_peer(busy[i]);
  last = -1;
  for (int w = mark; w < wire_frames.size(); w++)
    foreach (busy[i]) if (wire_keys[w] == session_key(busy[i])) last = w;
  if (last < 0) begin
    send_fail($sformatf("session %0d: no frames of the busy sessions", f.index));
    return;
  end
  achieved     = int'(c - wire_starts[last]);
  expiry_event = first_event_cycle(f.index, EVT_RETRANSMIT, events_from);
  tag = $sformatf("session %0d, ACK of the FIN ends %0d cycles from the last short frame's /S/ at %0d", f.index,
                  achieved, wire_starts[last]);
  if (expiry_event < expiry || expiry_event > short_start)
    send_fail($sformatf("%s: RETRANSMIT event of the lost FIN at cycle %0d, expected from the tick at %0d to the second busy frame at %0d",
                        tag, expiry_event, expiry, short_start));

  // Nothing owed from the lost FIN on
  wait_until(c + 400);
  resends = 0;
  for (int w = fin + 1; w < wire_frames.size(); w++) begin
    yl_frame g;
    if (wire_keys[w] != key) continue;
    g = wire_frames[w];
    if (g.flags == (TCP_FIN | TCP_ACK) && g.seq == f.commit_tail && g.ack == f.rcv_nxt &&
        wire_starts[w] <= c + SEND_FIN_WITHDRAWN) begin
      resends++;
      f.rtx_frames++;
    end else begin
      send_fail($sformatf("%s: %s at cycle %0d, %0d cycles after the ACK of its FIN, with nothing owed", tag,
                          g.describe(), wire_starts[w], wire_starts[w] - c));
    end
  end
  pending = expiry_event >= 0 && expiry_event < short_start && resends == 0;
  env.note($sformatf("  %s: RETRANSMIT at %0d, long frame from %0d, %0d FIN resends, %s", tag, expiry_event,
                     long_start, resends, pending ? string'("resend still owed at the ACK") : string'("not placed")));

  // Close the peer's side, which the session answers once
  mark = wire_frames.size();
  send_peer_close(f, item);
  env.wait_quiet();
  triggers.push_back(item.fcs_cycle);
  names.push_back("the peer's FIN");
  send_check_answers(f, mark, triggers, names, f.rcv_nxt, 1, 200, tag);
  env.own_checks[f.index] = 0;
endtask

task automatic fin_acked_at_decision();
  int unsigned picked[$];
  toe_session  busy[$];
  int          placed[int];
  int          trials;
  int          owed;
  string       text;

  ackt_start_monitors();
  env.throttle_rx = 0;
  env.orders.gap_percent = 0;
  rtx_timers(6, 48, 10);
  void'(pick_sessions(25, picked));
  for (int i = 0; i < 4; i++) busy.push_back(env.sessions[picked[i]]);
  send_open(picked[0:3]);

  // Calibrate the receive lane with the ACK of new data, because tshark flags a repeated ACK
  rtx_hold_peer(busy[0]);
  env.queue_order(busy[0].index, 60);
  rtx_wait_sent(busy[0]);
  env.wait_cycles(50);
  bnd_rx_calibrate(busy[0]);
  busy[0].peer_silent = 0;
  busy[0].ack_policy  = ACK_AT_ONCE;

  // One trial per offset, each with a session of its own
  trials = 0;
  owed   = 0;
  for (int offset = -16; offset <= 4; offset++) begin
    bit pending;
    int achieved;
    phase($sformatf("trial %0d: session %0d closes, ACK of its FIN %0d cycles from the last busy frame", trials + 1,
                    picked[4 + trials], offset));
    send_pick_trial(env.sessions[picked[4 + trials]], busy, offset, pending, achieved);
    trials++;
    if (!pending) continue;
    owed++;
    placed[achieved] = placed.exists(achieved) ? placed[achieved] + 1 : 1;
  end

  // An ACK changes the request register 6 or 7 cycles after its last FCS byte, so offsets from -12 to 0
  // move the FIN request in every cycle around the decision
  text = "";
  foreach (placed[offset]) text = {text, $sformatf(" %0d", offset)};
  env.note($sformatf("%0d of %0d trials had the FIN resend owed at its ACK, which ended at offsets:%s", owed, trials,
                     text));
  for (int offset = -12; offset <= 0; offset++)
    if (!placed.exists(offset))
      send_fail($sformatf("no ACK of a FIN whose resend was owed ended %0d cycles from the last busy frame", offset));
  check_registers(picked[0:3]);
  env.close_counters(counters);
endtask
