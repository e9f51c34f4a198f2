// ACK path tests, methods of toe_test

task automatic run_ack_test(string name, output bit found);
  found = 1;
  case (name)
    "room_after_fast_retransmit": room_after_fast_retransmit();
    "ack_b2b_window":             ack_b2b_window();
    "ack_b2b_duplicates":         ack_b2b_duplicates();
    "ack_b2b_out_of_order":       ack_b2b_out_of_order();
    "ack_during_send":            ack_during_send();
    "ack_meets_requests":         ack_meets_requests();
    "ack_window_wrap_scale":      ack_window_wrap_scale();
    default: found = 0;
  endcase
endtask

// Helpers

localparam int ACKT_TEMPLATE_BYTES = 256;

// Cycles in which the scheduler's request bit of the watched session was set
int     ackt_watched = -1;
longint ackt_req_set[$];
bit     ackt_monitor_on;

task automatic ackt_start_monitors();
  rtx_start_monitors();
  if (ackt_monitor_on) return;
  ackt_monitor_on = 1;
  fork
    forever begin
      @(posedge env.misc.clk);
      if (ackt_watched >= 0 && env.misc.sched_data_req[ackt_watched]) ackt_req_set.push_back(now_cycle() - 1);
    end
  join_none
endtask

// First cycle from a cycle on in which the watched request bit was set, -1 if none
function longint ackt_req_first(longint from);
  foreach (ackt_req_set[i]) if (ackt_req_set[i] >= from) return ackt_req_set[i];
  return -1;
endfunction

// Open untagged sessions with a full MSS and the peer window scale given
task automatic ackt_open(int unsigned count, ref int unsigned picked[$], input int unsigned shift = 0);
  void'(pick_sessions(count, picked));
  foreach (picked[i]) begin
    toe_session s;
    s = env.sessions[picked[i]];
    s.vlan_en           = 0;
    s.mss               = 1460;
    s.peer_mss          = 1460;
    s.peer_shift_option = 4'(shift);
    s.peer_sends_wscale = 1;
  end
  open_all(picked);
  env.wait_quiet();
endtask

// Pure ACK with a window field of its own
function yl_frame ackt_ack(toe_session s, bit [31:0] ack, bit [15:0] window);
  yl_frame f;
  f        = env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, ack);
  f.window = window;
  return f;
endfunction

// Hand frames to the receive driver in one cycle, so that they follow each other at the smallest gap
function void ackt_send_burst(yl_frame frames[$], int sessions[$], ref yl_rx_item items[$]);
  items.delete();
  foreach (frames[i]) items.push_back(env.send_frame(frames[i], sessions[i]));
endfunction

task automatic ackt_wait_burst(yl_rx_item items[$]);
  foreach (items[i]) rtx_wait_fcs(items[i]);
  for (int i = 1; i < items.size(); i++)
    if (items[i].start_cycle - items[i-1].fcs_cycle > 4)
      env.error($sformatf("frame %0d of the burst started %0d cycles after the FCS of the one before", i,
                          items[i].start_cycle - items[i-1].fcs_cycle));
endtask

// ARM that the model does not decide, answered as the test expects from the interface
function yl_strat_request ackt_arm(toe_session s, longint check, bit accept, refuse_e reason);
  yl_strat_request request;
  request               = new();
  request.op            = STRAT_ARM;
  request.session       = s.index;
  request.template_id   = 0;
  request.at            = check - 1;
  request.expect_accept = accept;
  request.expect_reason = accept ? REFUSE_NONE : reason;
  void'(env.strat.pending.try_put(request));
  if (!accept) s.expect_event(EVT_ARM_REFUSED, 8'(reason), check);
  if (!accept && reason == REFUSE_WINDOW) s.window_refused = 1;
  return request;
endfunction

// Wait for the answers of test ARMs and cancel the one accepted
task automatic ackt_settle_arms(yl_strat_request arms[$], string tag);
  bit armed;
  foreach (arms[i]) begin
    env.strat_wait(arms[i]);
    if (arms[i].accepted != arms[i].expect_accept ||
        !arms[i].accepted && arms[i].reason != arms[i].expect_reason)
      env.error($sformatf("%s: ARM checked in cycle %0d answered %0s, expected %0s", tag, arms[i].cycle + 1,
                          arms[i].accepted ? "accepted" : refuse_name(arms[i].reason),
                          arms[i].expect_accept ? "accepted" : refuse_name(arms[i].expect_reason)));
    if (arms[i].accepted) armed = 1;
  end
  if (armed) begin
    yl_strat_request cancel;
    cancel               = new();
    cancel.op            = STRAT_CANCEL;
    cancel.session       = arms[0].session;
    cancel.expect_accept = 1;
    void'(env.strat.pending.try_put(cancel));
    env.strat_wait(cancel);
  end
endtask

// Wait until the next /S/ on the transmit lane after a cycle, -1 if none within limit cycles
task automatic ackt_next_start(longint after, int unsigned limit, output longint cycle);
  cycle = -1;
  repeat (limit) begin
    @(posedge env.misc.clk);
    if (env.tx.vif.c[0] && env.tx.vif.d[7:0] == XG_START && now_cycle() - 1 > after) begin
      cycle = now_cycle() - 1;
      return;
    end
  end
endtask

// Last payload word of an untagged data frame that starts in cycle start
function longint ackt_last_word(longint start, int unsigned length);
  return start + 1 + (54 + length - 1) / 8;
endfunction

// Hand a frame to the receive driver so that its last FCS byte is in cycle target, on an idle lane
task automatic ackt_send_at(yl_frame f, int session, longint target, output yl_rx_item item);
  longint handed;
  do spec_edge(handed); while (handed < target - bnd_rx_latency);
  item = env.send_frame(f, session);
  rtx_wait_fcs(item);
endtask

// Release the peer and wait until every byte is acknowledged
task automatic ackt_quiet(toe_session s);
  rtx_release_peer(s);
  env.wait_quiet();
endtask

// Record held by a fast retransmit

// ARMs checked offset cycles from the last payload word of a fast retransmit, with every record
// acknowledged while the resend is on the wire. The held head record keeps the room below the template
// and the records behind it leave enough room once it is freed.
task automatic room_held_trial(toe_session s, int offset, output int answer);
  int unsigned     lengths[3];
  yl_rx_item       item;
  yl_strat_request arm;
  longint          start;
  longint          last_word;
  bit [31:0]       head;

  answer  = -1;
  lengths = '{s.eff_mss, 1100, 1300};
  rtx_hold_peer(s);
  foreach (lengths[i]) env.queue_order(s.index, lengths[i]);
  rtx_wait_sent(s);
  env.wait_cycles(20);
  head = s.snd_una;

  // Start the resend of the head segment with three duplicate ACKs
  for (int i = 0; i < 3; i++) item = rtx_peer_ack(s, head);
  rtx_wait_fcs(item);
  ackt_next_start(item.fcs_cycle, 400, start);
  if (start < 0) begin
    env.error("no resend after the third duplicate ACK");
    return;
  end
  last_word = ackt_last_word(start, lengths[0]);

  // Acknowledge every record while the resend is on the wire
  void'(rtx_peer_ack(s, s.commit_tail));
  arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, last_word + offset - 1, 1);
  env.strat_wait(arm);
  answer = arm.accepted ? REFUSE_NONE : arm.reason;
  env.note($sformatf("  check cycle %0d from the resend's last payload word (%0d): %0s", offset, last_word,
                     arm.accepted ? "accepted" : refuse_name(arm.reason)));
  if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
  spec_wait_idle();
  ackt_quiet(s);
endtask

task automatic room_after_fast_retransmit();
  int unsigned picked[$];
  toe_session  s;
  int          answers[int];
  int          last_retransmit;
  int          first_accept;
  int          room;

  ackt_start_monitors();
  rtx_timers(200, 1600, 4);
  ackt_open(1, picked);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, ACKT_TEMPLATE_BYTES, 0));

  for (int offset = -4; offset <= 7; offset++) begin
    phase($sformatf("ARM checked %0d cycles from the last payload word of the resend", offset));
    room_held_trial(s, offset, answers[offset]);
  end

  // Expect REFUSE_RETRANSMIT, then REFUSE_ROOM in at most the next two check cycles, then acceptance
  last_retransmit = -100;
  first_accept    = 100;
  room            = 0;
  foreach (answers[offset]) begin
    if (answers[offset] == REFUSE_RETRANSMIT && offset > last_retransmit) last_retransmit = offset;
    if (answers[offset] == REFUSE_NONE && offset < first_accept) first_accept = offset;
  end
  if (last_retransmit == -100 || first_accept == 100) begin
    env.error("the trials did not reach both REFUSE_RETRANSMIT and an accepted ARM");
  end else begin
    foreach (answers[offset]) begin
      string expected;
      expected = "";
      if (offset <= last_retransmit && answers[offset] != REFUSE_RETRANSMIT) expected = "REFUSE_RETRANSMIT";
      else if (offset > last_retransmit + 2 && answers[offset] != REFUSE_NONE) expected = "acceptance";
      else if (offset > last_retransmit && !(answers[offset] inside {REFUSE_ROOM, REFUSE_NONE}))
        expected = "REFUSE_ROOM or acceptance";
      else if (offset > first_accept && answers[offset] != REFUSE_NONE) expected = "acceptance after an accepted ARM";
      if (answers[offset] == REFUSE_ROOM) room++;
      if (expected != "")
        env.error($sformatf("ARM checked %0d cycles from the last payload word answered %0s, last REFUSE_RETRANSMIT at %0d, expected %0s",
                            offset, (answers[offset] == REFUSE_NONE) ? "accepted" : refuse_name(answers[offset]),
                            last_retransmit, expected));
    end
    env.note($sformatf("last REFUSE_RETRANSMIT %0d cycles from the last payload word, %0d REFUSE_ROOM after it, first acceptance at %0d",
                       last_retransmit, room, first_accept));
    if (last_retransmit + 3 > 7) env.error("the trials end before the third check cycle after the retransmission");
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// Back-to-back ACKs and window updates of one session

// Five segments outstanding under a right edge 200 bytes past snd_nxt. Five back-to-back ACKs, each
// covering one more segment, keep that edge, and the last one moves it so that the usable window is
// final. ARMs checked 5 cycles after each ACK and 3 cycles after the last one see the edge of 200,
// and one checked 5 cycles after the last sees the final window. With an order waiting, the
// scheduler's request bit stays clear until the last ACK and follows it within 6 cycles when it opens.
task automatic ack_window_round(toe_session s, int unsigned final_usable, bit order_waiting, output int latency);
  yl_frame         frames[$];
  int              sessions[$];
  yl_rx_item       items[$];
  yl_strat_request arms[$];
  bit [31:0]       una;
  bit [31:0]       tail;
  bit [31:0]       window_edge;
  int unsigned     order_length;
  int              mark;
  longint          set;
  longint          last;

  latency = -1;
  rtx_hold_peer(s);
  env.peer_send_ack(s);
  env.wait_cycles(40);
  una = s.snd_una;

  // Right window_edge at snd_una + 700, then five segments of 100 bytes
  void'(env.send_frame(ackt_ack(s, una, 700), s.index));
  env.wait_cycles(40);
  repeat (5) env.queue_order(s.index, 100);
  rtx_wait_sent(s);
  env.wait_cycles(20);
  tail = s.snd_nxt;
  window_edge = una + 700;
  order_length = 250;
  if (order_waiting) begin
    env.queue_order(s.index, order_length);
    while (s.queued_bytes != 0) @(posedge env.misc.clk);
    env.wait_cycles(30);
  end

  // Build the burst
  for (int i = 0; i < 5; i++) begin
    bit [31:0] ack;
    ack = una + 100 * (i + 1);
    frames.push_back(ackt_ack(s, ack, 16'((i < 4) ? window_edge - ack : tail + final_usable - ack)));
    sessions.push_back(s.index);
  end
  mark = ackt_req_set.size();
  ackt_watched = s.index;
  ackt_send_burst(frames, sessions, items);
  for (int i = 0; i < 5; i++) begin
    rtx_wait_fcs(items[i]);
    if (!order_waiting) arms.push_back(ackt_arm(s, items[i].fcs_cycle + ((i < 4) ? 5 : 3), 0, REFUSE_WINDOW));
  end
  ackt_wait_burst(items);
  last = items[4].fcs_cycle;
  if (!order_waiting) begin
    // Expect the final window from the fifth cycle after the last ACK
    arms.push_back(ackt_arm(s, last + 5, final_usable >= ACKT_TEMPLATE_BYTES, REFUSE_WINDOW));
    ackt_settle_arms(arms, $sformatf("usable window %0d after the burst", final_usable));
  end else begin
    env.wait_cycles(40);
    set = ackt_req_first(items[0].start_cycle);
    if (set >= 0 && set <= last)
      env.error($sformatf("request bit set in cycle %0d, before the last ACK of cycle %0d opened the window", set,
                          last));
    if (final_usable >= order_length) begin
      if (set < 0) env.error($sformatf("request bit never set after the last ACK of cycle %0d", last));
      else latency = int'(set - last);
      if (latency > 6)
        env.error($sformatf("window seen by the scheduler %0d cycles after the last FCS byte of the burst", latency));
    end else if (set >= 0) begin
      env.error($sformatf("request bit set in cycle %0d with %0d bytes usable for a %0d-byte order", set,
                          final_usable, order_length));
    end
  end
  ackt_watched = -1;
  ackt_quiet(s);
endtask

task automatic ack_b2b_window();
  int unsigned picked[$];
  toe_session  s;
  int          latency;
  int          worst;
  int unsigned finals[4] = '{255, 256, 249, 250};

  if (!env.misc.sched_probe_valid) begin
    env.error("the scheduler request register dut.u_tx_sched.data_req_q is not compiled in");
    return;
  end
  ackt_start_monitors();
  env.throttle_rx = 0;
  ackt_open(1, picked);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, ACKT_TEMPLATE_BYTES, 0));

  worst = -1;
  foreach (finals[i]) begin
    phase($sformatf("five back-to-back ACKs, ARMs against a final usable window of %0d", finals[i]));
    ack_window_round(s, finals[i], 0, latency);
    phase($sformatf("five back-to-back ACKs, a 250-byte order against a final usable window of %0d", finals[i]));
    ack_window_round(s, finals[i], 1, latency);
    if (latency > worst) worst = latency;
  end

  // Window updates alone, back to back, with nothing outstanding
  for (int round = 0; round < 2; round++) begin
    yl_frame         frames[$];
    int              sessions[$];
    yl_rx_item       items[$];
    yl_strat_request arms[$];
    bit [15:0]       windows[5] = '{0, 300, 0, 100, 16'(255 + round)};
    phase($sformatf("five back-to-back window updates, the last leaving %0d usable", 255 + round));
    foreach (windows[i]) begin
      frames.push_back(ackt_ack(s, s.snd_una, windows[i]));
      sessions.push_back(s.index);
    end
    ackt_send_burst(frames, sessions, items);
    ackt_wait_burst(items);
    arms.push_back(ackt_arm(s, items[4].fcs_cycle + 3, 0, REFUSE_WINDOW));
    arms.push_back(ackt_arm(s, items[4].fcs_cycle + 5, round == 1, REFUSE_WINDOW));
    ackt_settle_arms(arms, "window updates");
    s.peer_window = 16'hFFFF;
    env.peer_send_ack(s);
    env.wait_quiet();
  end
  // An older ACK right behind a newer one must not move the window
  for (int round = 0; round < 2; round++) begin
    yl_frame         frames[$];
    int              sessions[$];
    yl_rx_item       items[$];
    yl_strat_request arms[$];
    bit [31:0]       una;
    bit [31:0]       tail;
    phase($sformatf("an ACK of %0d bytes right behind one of 200 with a wider window", 100 * (1 - round)));
    rtx_hold_peer(s);
    una = s.snd_una;
    void'(env.send_frame(ackt_ack(s, una, 700), s.index));
    env.wait_cycles(40);
    repeat (5) env.queue_order(s.index, 100);
    rtx_wait_sent(s);
    env.wait_cycles(20);
    tail = s.snd_nxt;
    frames.push_back(ackt_ack(s, una + 200, 16'(tail + 200 - (una + 200))));
    frames.push_back(ackt_ack(s, una + 100 * (1 - round), 16'd1000));
    sessions = '{s.index, s.index};
    ackt_send_burst(frames, sessions, items);
    ackt_wait_burst(items);
    arms.push_back(ackt_arm(s, items[1].fcs_cycle + 5, 0, REFUSE_WINDOW));
    ackt_settle_arms(arms, "older ACK behind a newer one");
    ackt_quiet(s);
  end
  env.note($sformatf("window opened by the last ACK of a burst seen by the scheduler after at most %0d cycles (limit 6)",
                     worst));
  check_registers(picked);
  env.close_counters(counters);
endtask

// Back-to-back duplicate ACKs

// Resends of the segment at seq that start after cycle from
function int ackt_resends(toe_session s, int mark, bit [31:0] seq, longint from);
  int total;
  total = 0;
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].payload.size() != 0 && wire_frames[i].seq == seq &&
        wire_starts[i] > from)
      total++;
  return total;
endfunction

// Three segments outstanding, then a burst of ACKs whose acknowledgment numbers are given as a segment
// index each (0 acknowledges nothing). Expect resends of the head at the end of the burst.
task automatic ackt_dup_round(toe_session s, int acks[$], int expected, string tag);
  yl_frame     frames[$];
  int          sessions[$];
  yl_rx_item   items[$];
  bit [31:0]   seqs[4];
  bit [31:0]   head;
  int          mark;
  int          events_from;
  int          resends;

  rtx_hold_peer(s);
  seqs[0] = s.commit_tail;
  for (int i = 0; i < 3; i++) begin
    env.queue_order(s.index, 200);
    seqs[i+1] = seqs[i] + 200;
  end
  rtx_wait_sent(s);
  env.wait_cycles(20);
  mark        = wire_frames.size();
  events_from = event_codes.size();
  foreach (acks[i]) begin
    frames.push_back(ackt_ack(s, seqs[acks[i]], s.peer_window));
    sessions.push_back(s.index);
  end
  ackt_send_burst(frames, sessions, items);
  ackt_wait_burst(items);
  head = seqs[acks[$]];
  env.wait_cycles(400);
  resends = ackt_resends(s, mark, head, items[0].start_cycle);
  if (resends != expected)
    env.error($sformatf("%s: %0d resends of the head at %08x, expected %0d", tag, resends, head, expected));
  if (count_events(s.index, EVT_RETRANSMIT, events_from) != expected)
    env.error($sformatf("%s: %0d RETRANSMIT events, expected %0d", tag, count_events(s.index, EVT_RETRANSMIT,
                                                                                    events_from), expected));
  if (expected != 0 && rtx_event_reason(s.index, EVT_RETRANSMIT, events_from) != 8'h02)
    env.error($sformatf("%s: RETRANSMIT reason %02x, expected a fast retransmit", tag,
                        rtx_event_reason(s.index, EVT_RETRANSMIT, events_from)));
  env.note($sformatf("  %s: %0d resends of the head", tag, resends));
  ackt_quiet(s);
endtask

task automatic ack_b2b_duplicates();
  int unsigned picked[$];
  toe_session  s;

  ackt_start_monitors();
  rtx_timers(150, 1600, 4);
  env.throttle_rx = 0;
  ackt_open(1, picked);
  s = env.sessions[picked[0]];

  phase("three duplicate ACKs back to back");
  ackt_dup_round(s, '{0, 0, 0}, 1, "three duplicates");
  phase("an ACK for the first segment, then three duplicates, back to back");
  ackt_dup_round(s, '{1, 1, 1, 1}, 1, "advance and three duplicates");
  phase("two duplicates, an advancing ACK, two duplicates");
  ackt_dup_round(s, '{0, 0, 1, 1, 1}, 0, "count cleared by the advance");
  phase("two duplicates, an advancing ACK, three duplicates");
  ackt_dup_round(s, '{0, 0, 1, 1, 1, 1}, 1, "three duplicates after the advance");
  phase("six duplicates back to back");
  ackt_dup_round(s, '{0, 0, 0, 0, 0, 0}, 1, "six duplicates");
  check_registers(picked);
  env.close_counters(counters);
endtask

// Out-of-order data back to back with in-order data

task automatic ack_b2b_out_of_order();
  int unsigned picked[$];
  toe_session  s;

  ackt_start_monitors();
  env.throttle_rx = 0;
  env.payload.ready_percent = 100;
  ackt_open(1, picked);
  s = env.sessions[picked[0]];

  for (int round = 0; round < 4; round++) begin
    yl_frame   frames[$];
    int        sessions[$];
    yl_rx_item items[$];
    bytes_t    first;
    bytes_t    second;
    bit [31:0] rcv;
    int        mark;
    int        answers;

    phase($sformatf("round %0d: a segment ahead of rcv_nxt, then the missing one and the one ahead again", round));
    rtx_hold_peer(s);
    repeat (2) env.queue_order(s.index, 120);
    rtx_wait_sent(s);
    env.wait_cycles(20);
    rcv    = s.peer_snd_nxt;
    first  = env.random_bytes(48);
    second = env.random_bytes(40);
    mark   = wire_frames.size();

    // The ahead segment acknowledges the first order, the next two the second
    frames.push_back(env.peer_frame(s, TCP_ACK | TCP_PSH, rcv + 48, s.snd_una + 120));
    frames[0].payload = second;
    frames.push_back(env.peer_frame(s, TCP_ACK | TCP_PSH, rcv, s.snd_una + 240));
    frames[1].payload = first;
    frames.push_back(env.peer_frame(s, TCP_ACK | TCP_PSH, rcv + 48, s.snd_una + 240));
    frames[2].payload = second;
    if (round % 2) begin
      // A second copy of the ahead segment right behind the first
      frames.insert(1, env.peer_frame(s, TCP_ACK | TCP_PSH, rcv + 48, s.snd_una + 120));
      frames[1].payload = second;
    end
    repeat (frames.size()) sessions.push_back(s.index);
    s.peer_snd_nxt = rcv + 88;
    ackt_send_burst(frames, sessions, items);
    ackt_wait_burst(items);
    env.wait_cycles(300);

    // Every segment ahead of rcv_nxt is answered by a pure ACK
    answers = 0;
    for (int i = mark; i < wire_frames.size(); i++)
      if (wire_keys[i] == session_key(s) && wire_frames[i].payload.size() == 0 && wire_frames[i].flags == TCP_ACK &&
          wire_starts[i] > items[0].fcs_cycle)
        answers++;
    if (answers == 0) env.error("no ACK answered the segment ahead of rcv_nxt");
    if (s.rcv_nxt != rcv + 88) env.error($sformatf("model rcv_nxt %08x, expected %08x", s.rcv_nxt, rcv + 88));
    env.note($sformatf("  %0d pure ACKs after the burst", answers));
    ackt_quiet(s);
    check_registers(picked);
  end
  env.close_counters(counters);
endtask

// ACK while the session's own frame is on the wire

// An ACK of the session's earlier segment, with a window update, whose last FCS byte is offset cycles
// from the last payload word of the session's next data frame, so that the ACK meets that frame's send
// note. The frame's segment and the order behind it, which waits for the window, must follow.
task automatic ackt_data_frame_trial(toe_session s, int offset);
  yl_rx_item item;
  bit [31:0] una;
  bit [31:0] value;
  longint    start;
  longint    last_word;
  int        mark;
  int        index;

  rtx_hold_peer(s);
  una = s.snd_una;

  // Right window_edge at snd_una + 700: a lone segment of 100 and one of 600 fill it, an order of 300 waits
  void'(env.send_frame(ackt_ack(s, una, 700), s.index));
  env.wait_cycles(40);
  env.queue_order(s.index, 100);
  rtx_wait_sent(s);
  env.wait_cycles(20);
  mark = wire_frames.size();
  env.queue_order(s.index, 600);
  env.queue_order(s.index, 300);
  ackt_next_start(now_cycle(), 600, start);
  if (start < 0) begin
    env.error("the 600-byte segment did not start");
    return;
  end
  last_word = ackt_last_word(start, 600);

  // Acknowledge the lone segment and open the window for the waiting order
  ackt_send_at(ackt_ack(s, una + 100, 16'd1200), s.index, last_word + offset, item);
  rtx_next_data(s, mark + 1, 1500, index);
  if (index < 0) env.error($sformatf("ACK %0d cycles from the last payload word: the waiting order was not sent", offset));
  else if (wire_frames[index].seq != una + 700)
    env.error($sformatf("ACK %0d cycles from the last payload word: %s sent, expected the order at %08x", offset,
                        wire_frames[index].describe(), una + 700));
  env.read_reg(s.session_reg(SESS_SND_UNA), value);
  if (value != una + 100)
    env.error($sformatf("ACK %0d cycles from the last payload word: SND_UNA %08x, expected %08x", offset, value,
                        una + 100));
  env.note($sformatf("  ACK FCS in cycle %0d, last payload word %0d, waiting order started %0d", item.fcs_cycle,
                     last_word, (index < 0) ? -1 : wire_starts[index]));
  ackt_quiet(s);
endtask

// The same against a speculative frame: the ACK covers the data sent before the frame, and the window
// it opens is checked by ARMs after the commit point
task automatic ackt_spec_frame_trial(toe_session s, int offset);
  yl_rx_item       item;
  yl_strat_request arms[$];
  bit [31:0]       una;
  bit [31:0]       value;
  bit [31:0]       tail;
  longint          check;
  bit              placed;
  longint          p;

  rtx_hold_peer(s);
  una = s.snd_una;
  void'(env.send_frame(ackt_ack(s, una, 900), s.index));
  env.wait_cycles(40);
  env.queue_order(s.index, 100);
  rtx_wait_sent(s);
  env.wait_cycles(20);

  // Frame of 256 bytes with its commit point fixed, an ACK of the lone segment around it
  p = now_cycle() + 80;
  bnd_place_frame(s, p, placed);
  if (!placed) return;
  tail = una + 100 + ACKT_TEMPLATE_BYTES;
  ackt_send_at(ackt_ack(s, una + 100, 16'(ACKT_TEMPLATE_BYTES + 2 * ACKT_TEMPLATE_BYTES - 1)), s.index, p + offset,
               item);

  // Expect a usable window of una + 100 + 767 - tail = 511 after both, so a second 256-byte ARM fits
  check = ((item.fcs_cycle + 5 > p + 1) ? item.fcs_cycle + 5 : p + 1) + 10;
  wait_until(check - 3);
  arms.push_back(ackt_arm(s, check, 1, REFUSE_NONE));
  ackt_settle_arms(arms, $sformatf("ACK %0d cycles from the commit point", offset));
  spec_wait_idle();
  env.read_reg(s.session_reg(SESS_SND_UNA), value);
  if (value != una + 100)
    env.error($sformatf("ACK %0d cycles from the commit point: SND_UNA %08x, expected %08x", offset, value, una + 100));
  env.read_reg(s.session_reg(SESS_SND_NXT), value);
  if (value != tail)
    env.error($sformatf("ACK %0d cycles from the commit point: SND_NXT %08x, expected %08x", offset, value, tail));
  env.read_reg(s.session_reg(SESS_SND_WND), value);
  if (value != 767)
    env.error($sformatf("ACK %0d cycles from the commit point: SND_WND %0d, expected 767", offset, value));
  env.note($sformatf("  ACK FCS in cycle %0d, commit point %0d", item.fcs_cycle, p));
  ackt_quiet(s);
endtask

// An ACK that covers the session's data frame itself, offset cycles from its last payload word. Far
// enough before it, the ACK is beyond snd_nxt, refused and answered. Once the frame's send note has
// been applied, it is taken.
task automatic ackt_cover_trial(toe_session s, int offset);
  yl_rx_item item;
  bit [31:0] una;
  bit [31:0] value;
  longint    start;
  longint    last_word;
  int        mark;
  bit        taken;

  rtx_hold_peer(s);
  una  = s.snd_una;
  mark = wire_frames.size();
  env.queue_order(s.index, 600);
  ackt_next_start(now_cycle(), 600, start);
  if (start < 0) begin
    env.error("the 600-byte segment did not start");
    return;
  end
  last_word = ackt_last_word(start, 600);
  ackt_send_at(ackt_ack(s, una + 600, 16'hFFFF), s.index, last_word + offset, item);
  env.wait_cycles(60);
  taken = offset > 0;
  env.read_reg(s.session_reg(SESS_SND_UNA), value);
  if (value != (taken ? una + 600 : una))
    env.error($sformatf("ACK of the frame %0d cycles from its last payload word: SND_UNA %08x, expected %08x", offset,
                        value, taken ? una + 600 : una));
  if (!taken && scale_pure_acks(s, mark) == 0)
    env.error($sformatf("ACK of the frame %0d cycles before its last payload word was not answered", -offset));
  env.note($sformatf("  ACK FCS in cycle %0d, last payload word %0d, %0s", item.fcs_cycle, last_word,
                     taken ? "taken" : "refused"));
  ackt_quiet(s);
endtask

task automatic ack_during_send();
  int unsigned picked[$];
  toe_session  s;
  int          cover_offsets[4] = '{-12, -9, 6, 9};

  ackt_start_monitors();
  rtx_timers(200, 1600, 4);
  ackt_open(1, picked);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, ACKT_TEMPLATE_BYTES, 2));
  phase("calibrate the receive driver");
  bnd_rx_calibrate(s);

  for (int offset = -8; offset <= 2; offset++) begin
    phase($sformatf("ACK %0d cycles from the last payload word of the session's data frame", offset));
    ackt_data_frame_trial(s, offset);
  end
  foreach (cover_offsets[i]) begin
    phase($sformatf("ACK of the data frame itself %0d cycles from its last payload word", cover_offsets[i]));
    ackt_cover_trial(s, cover_offsets[i]);
  end
  for (int offset = -8; offset <= 2; offset++) begin
    phase($sformatf("ACK %0d cycles from the commit point of the session's speculative frame", offset));
    ackt_spec_frame_trial(s, offset);
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// ACK next to another session's ACK, an order write and an ABORT

// Two sessions with an order each waiting at a zero window, opened by ACKs back to back
task automatic ackt_two_sessions(toe_session a, toe_session b, output int worst);
  yl_frame   frames[$];
  int        sessions[$];
  yl_rx_item items[$];
  toe_session both[2];
  longint    set[2];

  both = '{a, b};
  worst = -1;
  foreach (both[i]) begin
    both[i].peer_window = 0;
    env.peer_send_ack(both[i]);
  end
  env.wait_cycles(60);
  foreach (both[i]) env.queue_order(both[i].index, 200);
  while (a.queued_bytes != 0 || b.queued_bytes != 0) @(posedge env.misc.clk);
  env.wait_cycles(40);
  foreach (both[i]) begin
    both[i].peer_window = 16'hFFFF;
    frames.push_back(ackt_ack(both[i], both[i].snd_una, 16'hFFFF));
    sessions.push_back(both[i].index);
  end

  // Record the first cycle of each request bit
  ackt_send_burst(frames, sessions, items);
  set = '{-1, -1};
  while (items[1].fcs_cycle < 0 || now_cycle() < items[1].fcs_cycle + 12) begin
    @(posedge env.misc.clk);
    foreach (both[i]) if (set[i] < 0 && env.misc.sched_data_req[both[i].index]) set[i] = now_cycle() - 1;
  end
  ackt_wait_burst(items);
  foreach (both[i]) begin
    int latency;
    latency = (set[i] < 0) ? -1 : int'(set[i] - items[i].fcs_cycle);
    if (set[i] < 0 || latency > 6 || latency < 0)
      env.error($sformatf("session %0d: request bit in cycle %0d for an ACK whose last FCS byte is in %0d", both[i].index,
                          set[i], items[i].fcs_cycle));
    if (latency > worst) worst = latency;
  end
  env.wait_quiet();
endtask

// An order whose last beat is offset cycles from the last FCS byte of an ACK of the same session
task automatic ackt_order_trial(toe_session s, int offset);
  yl_rx_item item;
  bit [31:0] una;
  bit [31:0] value;
  bit [31:0] seq;
  longint    first;
  longint    last;
  int        mark;
  int        index;

  rtx_hold_peer(s);
  env.queue_order(s.index, 100);
  rtx_wait_sent(s);
  env.wait_cycles(20);
  una  = s.snd_una;
  seq  = s.commit_tail;
  mark = wire_frames.size();
  env.orders.gap_percent = 0;
  env.queue_order(s.index, 1000);
  first = s.ingress_first;
  while (s.ingress_first == first) @(posedge env.misc.clk);
  last = s.ingress_first + (1000 + 7) / 8 - 1;
  ackt_send_at(ackt_ack(s, una + 100, 16'hFFFF), s.index, last - offset, item);
  rtx_next_data(s, mark, 2000, index);
  if (index < 0 || wire_frames[index].seq != seq || wire_frames[index].payload.size() != 1000)
    env.error($sformatf("order with its last beat %0d cycles after the ACK: %0s, expected 1000 bytes at %08x", offset,
                        (index < 0) ? "not sent" : wire_frames[index].describe(), seq));
  env.read_reg(s.session_reg(SESS_SND_UNA), value);
  if (value != una + 100)
    env.error($sformatf("order with its last beat %0d cycles after the ACK: SND_UNA %08x, expected %08x", offset, value,
                        una + 100));
  env.note($sformatf("  ACK FCS in cycle %0d, last beat %0d", item.fcs_cycle, s.ingress_last));
  if (s.ingress_last != last) env.error($sformatf("last beat in cycle %0d, expected %0d", s.ingress_last, last));
  ackt_quiet(s);
endtask

// An ABORT written offset cycles from the last FCS byte of an ACK that covers all outstanding data.
// Returns whether the ACK found the session closed and was dropped as unmatched.
task automatic ackt_abort_trial(toe_session s, int offset, output bit unmatched);
  yl_rx_item item;
  bit [31:0] value;
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  bit [31:0] tail;
  longint    write_at;
  int        mark;
  int        rst;

  rtx_hold_peer(s);
  env.queue_order(s.index, 100);
  rtx_wait_sent(s);
  env.wait_cycles(20);
  tail = s.snd_nxt;
  mark = wire_frames.size();
  env.read_reg(REG_CNT_BASE + 16'(4 * (CNT_RX_DROP_BASE + RXDROP_NO_MATCH)), drops_before);
  item = env.send_frame(ackt_ack(s, tail, 16'hFFFF), s.index);
  while (item.start_cycle < 0) @(posedge env.misc.clk);
  write_at = item.start_cycle + 10 + offset;
  wait_until(write_at);
  env.axil.max_delay = 0;
  env.abort_session(s);
  env.axil.max_delay = 3;
  rtx_wait_kill_rst(s, mark, 2000, rst);
  env.wait_cycles(5);
  if (rst >= 0 && (wire_frames[rst].seq != tail || wire_frames[rst].ack != s.rcv_nxt))
    env.error($sformatf("ABORT %0d cycles after the ACK's start: %s, expected seq %08x ack %08x", offset,
                        wire_frames[rst].describe(), tail, s.rcv_nxt));
  rtx_settle_killed(s);
  read_state(s, value);
  if (value[3:0] != TCP_CLOSED)
    env.error($sformatf("ABORT %0d cycles after the ACK's start: STATE %08x, expected CLOSED", offset, value));

  // Take an ACK that met the closed session as unmatched, as the receive rules give
  env.read_reg(REG_CNT_BASE + 16'(4 * (CNT_RX_DROP_BASE + RXDROP_NO_MATCH)), drops_after);
  unmatched = drops_after != drops_before;
  if (drops_after - drops_before > 1)
    env.error($sformatf("ABORT %0d cycles after the ACK's start: %0d frames dropped as unmatched", offset,
                        drops_after - drops_before));
  if (unmatched) env.rx_drop_expect[RXDROP_NO_MATCH]++;
  env.note($sformatf("  ACK FCS in cycle %0d, ABORT written in %0d%0s", item.fcs_cycle, write_at,
                     unmatched ? ", ACK dropped as unmatched" : ""));
  spec_reopen(s);
endtask

task automatic ack_meets_requests();
  int unsigned picked[$];
  toe_session  a;
  toe_session  b;
  int          worst;
  int          latency;
  int          dropped_at;

  if (!env.misc.sched_probe_valid) begin
    env.error("the scheduler request register dut.u_tx_sched.data_req_q is not compiled in");
    return;
  end
  ackt_start_monitors();
  env.throttle_rx = 0;
  ackt_open(2, picked);
  a = env.sessions[picked[0]];
  b = env.sessions[picked[1]];
  phase("calibrate the receive driver");
  bnd_rx_calibrate(a);

  worst = -1;
  for (int round = 0; round < 6; round++) begin
    phase($sformatf("window ACKs of sessions %0d and %0d back to back", (round % 2) ? b.index : a.index,
                    (round % 2) ? a.index : b.index));
    if (round % 2) ackt_two_sessions(b, a, latency);
    else ackt_two_sessions(a, b, latency);
    if (latency > worst) worst = latency;
  end
  env.note($sformatf("second ACK of a two-session burst seen by the scheduler after at most %0d cycles (limit 6)", worst));

  for (int offset = -2; offset <= 8; offset++) begin
    phase($sformatf("order with its last beat %0d cycles after the last FCS byte of an ACK", offset));
    ackt_order_trial(a, offset);
  end
  // Expect the ACK dropped as unmatched only while the ABORT is early enough
  dropped_at = -100;
  for (int offset = 6; offset >= -6; offset--) begin
    bit unmatched;
    phase($sformatf("ABORT written %0d cycles from an ACK covering everything", offset));
    ackt_abort_trial(a, offset, unmatched);
    if (!unmatched && dropped_at != -100)
      env.error($sformatf("ACK taken with the ABORT written at offset %0d, but dropped with a later one at %0d", offset,
                          dropped_at));
    if (unmatched && dropped_at == -100) dropped_at = offset;
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// Window arithmetic across 2^32 and with window scale

// Outstanding bytes, then an ACK of part of them whose scaled window leaves usable bytes right at a
// 256-byte template. An ARM checked 3 cycles after it still sees less than 128 bytes usable, and one
// checked 5 cycles after it sees the new window.
task automatic ackt_scaled_round(toe_session s, int unsigned outstanding, int unsigned acked, int unsigned units,
                                 output bit wrapped);
  yl_rx_item       item;
  yl_strat_request arms[$];
  bit [31:0]       una;
  bit [31:0]       tail;
  bit [31:0]       window_edge;
  int              usable;
  bit [31:0]       value;

  rtx_hold_peer(s);
  una = s.snd_una;

  // Hold the right edge at snd_una + outstanding with an ACK of the window alone
  void'(env.send_frame(ackt_ack(s, una, 16'((outstanding + (1 << s.peer_shift) - 1) >> s.peer_shift)), s.index));
  env.wait_cycles(40);
  for (int left = int'(outstanding); left > 0; left -= 400) env.queue_order(s.index, (left > 400) ? 400 : left);
  rtx_wait_sent(s);
  env.wait_cycles(20);
  tail = s.snd_nxt;
  window_edge = una + acked + (units << s.peer_shift);
  usable = int'(window_edge - tail);
  wrapped = window_edge < una || tail < una;

  item = env.send_frame(ackt_ack(s, una + acked, 16'(units)), s.index);
  rtx_wait_fcs(item);
  arms.push_back(ackt_arm(s, item.fcs_cycle + 3, 0, REFUSE_WINDOW));
  arms.push_back(ackt_arm(s, item.fcs_cycle + 5, usable >= ACKT_TEMPLATE_BYTES, REFUSE_WINDOW));
  ackt_settle_arms(arms, $sformatf("usable %0d across %08x", usable, window_edge));
  env.read_reg(s.session_reg(SESS_SND_WND), value);
  if (value != units << s.peer_shift)
    env.error($sformatf("SND_WND %0d, expected %0d << %0d", value, units, s.peer_shift));
  env.note($sformatf("  snd_una %08x, snd_nxt %08x, right edge %08x, usable %0d", una + acked, tail, window_edge, usable));
  s.peer_window = 16'hFFFF;
  ackt_quiet(s);
endtask

task automatic ack_window_wrap_scale();
  int unsigned picked[$];
  toe_session  s;
  bit          wrapped;
  int unsigned crossed;

  ackt_start_monitors();
  rtx_timers(200, 1600, 4);
  void'(pick_sessions(1, picked));
  s                   = env.sessions[picked[0]];
  s.vlan_en           = 0;
  s.mss               = 1460;
  s.peer_mss          = 1460;
  s.peer_sends_wscale = 1;
  s.peer_shift_option = 7;
  s.iss               = 32'hFFFF_FD00;
  open_all(picked);
  env.wait_quiet();
  env.write_template(spec_template(0, ACKT_TEMPLATE_BYTES, 0));

  // Usable windows of 256 and 255 around 2^32, with 128-byte window units
  crossed = 0;
  for (int round = 0; round < 8; round++) begin
    int unsigned outstanding;
    int unsigned acked;
    int unsigned units;
    outstanding = 600 + 128 * (round / 2);
    acked       = 200;
    units       = (outstanding - acked + 256 + 127) / 128;
    if (round % 2) outstanding += (units * 128 - (outstanding - acked + 256)) + 1;
    else outstanding += units * 128 - (outstanding - acked + 256);
    phase($sformatf("round %0d: %0d outstanding, %0d acknowledged, window %0d units of 128", round, outstanding, acked,
                    units));
    ackt_scaled_round(s, outstanding, acked, units, wrapped);
    if (wrapped) crossed++;
  end
  if (crossed < 2) env.error($sformatf("%0d rounds had their window or sequence across 2^32, expected 2", crossed));
  check_registers(picked);
  env.close_counters(counters);
endtask
