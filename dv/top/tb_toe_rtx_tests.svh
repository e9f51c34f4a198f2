// Retransmission and timer tests

task automatic run_rtx_test(string name, output bit found);
  found = 1;
  case (name)
    "rto_during_speculation":        rto_during_speculation();
    "sequence_wrap_edges":           sequence_wrap_edges();
    "retry_limit_while_armed":       retry_limit_while_armed();
    "reopen_after_retry_limit":      reopen_after_retry_limit();
    "probe_answer_at_snd_una":       probe_answer_at_snd_una();
    "room_limit_partial_ack":        room_limit_partial_ack();
    "lost_rst_after_abort":          lost_rst_after_abort();
    "rto_backoff":                   rto_backoff();
    "rto_register_change":           rto_register_change();
    "fast_retransmit_once":          fast_retransmit_once();
    "session_window_scale":          session_window_scale();
    "retry_limit_committed_waiting": retry_limit_committed_waiting();
    "retry_limit_on_wire":           retry_limit_on_wire();
    "no_probe_after_fin":            no_probe_after_fin();
    "fin_after_go_back":             fin_after_go_back();
    "fin_after_go_back_random":      fin_after_go_back_random();
    default: found = 0;
  endcase
endtask

// Monitors

// Events with their reasons, and strat_disarm_o pulses
int unsigned rtx_event_sessions[$];
int unsigned rtx_event_codes[$];
bit [7:0]    rtx_event_reasons[$];
int unsigned rtx_event_counts[$];
longint      rtx_disarm_cycles[$];
bit          rtx_monitors_on;

task automatic rtx_start_monitors();
  start_wire_monitor();
  if (rtx_monitors_on) return;
  rtx_monitors_on = 1;
  fork
    rtx_port_monitor();
  join_none
endtask

task automatic rtx_port_monitor();
  forever begin
    @(posedge env.misc.clk);
    if (env.event_sink.vif.valid && env.event_sink.vif.ready) begin
      rtx_event_sessions.push_back(env.event_sink.vif.session);
      rtx_event_codes.push_back(env.event_sink.vif.code);
      rtx_event_reasons.push_back(env.event_sink.vif.reason);
      rtx_event_counts.push_back(env.event_sink.vif.count);
    end
    if (env.misc.rst_n && env.strat.vif.disarm) rtx_disarm_cycles.push_back(now_cycle() - 1);
  end
endtask

// OR of the reasons of one code and session from an index on
function bit [7:0] rtx_event_reason(int unsigned session, int unsigned code, int from);
  bit [7:0] reason;
  reason = 0;
  for (int i = from; i < rtx_event_codes.size(); i++)
    if (rtx_event_sessions[i] == session && rtx_event_codes[i] == code) reason |= rtx_event_reasons[i];
  return reason;
endfunction

// Helpers

task automatic rtx_timers(int unsigned rto_init, int unsigned rto_max, int unsigned retry_limit);
  env.globals.rto_init    = 16'(rto_init);
  env.globals.rto_max     = 16'(rto_max);
  env.globals.retry_limit = 4'(retry_limit);
  env.write_reg(REG_RTO_INIT, rto_init);
  env.write_reg(REG_RTO_MAX, rto_max);
  env.write_reg(REG_RETRY_LIMIT, retry_limit);
endtask

function void rtx_hold_peer(toe_session s);
  s.ack_policy  = ACK_HELD;
  s.peer_silent = 1;
  s.ack_due     = -1;
endfunction

// The peer acknowledges everything it took in order
function void rtx_release_peer(toe_session s);
  s.peer_silent = 0;
  s.ack_policy  = ACK_AT_ONCE;
  env.peer_send_ack(s);
endfunction

function yl_rx_item rtx_peer_ack(toe_session s, bit [31:0] ack);
  return env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, ack), s.index);
endfunction

task automatic rtx_wait_sent(toe_session s, int unsigned limit = 5000);
  longint start;
  start = now_cycle();
  while ((s.queued_bytes != 0 || s.next_unsent != s.segments.size()) && now_cycle() - start < limit)
    @(posedge env.misc.clk);
  if (s.queued_bytes != 0 || s.next_unsent != s.segments.size())
    env.error($sformatf("session %0d: committed data not sent after %0d cycles", s.index, limit));
endtask

task automatic rtx_wait_fcs(yl_rx_item item);
  while (item.fcs_cycle < 0) @(posedge env.misc.clk);
endtask

// Index of the next data frame of the session, -1 when none within limit cycles
task automatic rtx_next_data(toe_session s, int from, int unsigned limit, output int index);
  longint start;
  start = now_cycle();
  forever begin
    int remaining;
    remaining = int'(limit) - int'(now_cycle() - start);
    if (remaining < 0) remaining = 0;
    next_wire_frame(s, from, remaining, index);
    if (index < 0) return;
    if (wire_frames[index].payload.size() != 0) return;
    from = index + 1;
  end
endtask

// One order sent at a fixed phase after a tick, so that its expiry tick repeats from trial to trial
task automatic rtx_send_lone(toe_session s, int unsigned length, output int index);
  bit [31:0] seq;
  int        mark;
  wait_until(tick_after(now_cycle(), 1) + 20);
  seq  = s.commit_tail;
  mark = wire_frames.size();
  env.queue_order(s.index, length);
  rtx_next_data(s, mark, 2000, index);
  if (index < 0) begin
    env.error($sformatf("session %0d did not send its order", s.index));
    return;
  end
  if (wire_frames[index].seq != seq || wire_frames[index].payload.size() != length)
    env.error($sformatf("session %0d sent %s, expected %0d bytes at %08x", s.index,
                        wire_frames[index].describe(), length, seq));
endtask

// Ticks from the one after a cycle up to the expiry tick that a frame start follows
function int rtx_tick_number(longint after, longint start);
  return int'((tick_at_or_before(start) - tick_after(after, 1)) / tick_period) + 1;
endfunction

// Wait for the RST of a retry-limit kill and bring the model along
task automatic rtx_wait_kill_rst(toe_session s, int from, int unsigned limit, output int index);
  string  key;
  longint start;
  key   = session_key(s);
  start = now_cycle();
  index = -1;
  while (index < 0 && now_cycle() - start < limit) begin
    for (int i = from; i < wire_frames.size(); i++)
      if (wire_keys[i] == key && wire_frames[i].flags[2]) index = i;
    if (index < 0) @(posedge env.misc.clk);
  end
  if (index < 0) env.error($sformatf("session %0d: no RST within %0d cycles", s.index, limit));
endtask

// Model state after a retry-limit kill
task automatic rtx_settle_killed(toe_session s);
  longint start;
  s.state       = TCP_CLOSED;
  s.expect_rst  = 0;
  s.peer_silent = 0;
  s.ack_policy  = ACK_AT_ONCE;
  s.ack_due     = -1;
  start = now_cycle();
  while (s.events.size() != 0 && now_cycle() - start < 3000) @(posedge env.misc.clk);
  env.wait_cycles(50);
endtask

function int rtx_count_frames(toe_session s, int from, bit [31:0] seq, int unsigned length,
                              longint first, longint last);
  int total;
  total = 0;
  for (int i = from; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].seq == seq &&
        wire_frames[i].payload.size() == length && wire_starts[i] >= first && wire_starts[i] < last)
      total++;
  return total;
endfunction

// RTO while the speculative frame of the session is on the wire

// Ticks from the segment's end to its first expiry, measured once on a lone segment
int rtx_expiry_tick;

task automatic rto_spec_calibrate(toe_session s);
  int index;
  int resend;
  rtx_hold_peer(s);
  rtx_send_lone(s, 64, index);
  if (index < 0) return;
  rtx_next_data(s, index + 1, (env.globals.rto_init + 3) * tick_period, resend);
  if (resend < 0) begin
    env.error($sformatf("session %0d: lone segment not resent", s.index));
    rtx_expiry_tick = env.globals.rto_init;
  end else begin
    rtx_expiry_tick = rtx_tick_number(wire_ends[index], wire_starts[resend]);
    if (rtx_expiry_tick != env.globals.rto_init && rtx_expiry_tick != env.globals.rto_init + 1)
      env.error($sformatf("session %0d: resent after tick %0d from the first send, RTO_INIT %0d", s.index,
                          rtx_expiry_tick, env.globals.rto_init));
  end
  env.note($sformatf("  lone segment expires on tick %0d after it was sent", rtx_expiry_tick));
  rtx_release_peer(s);
  env.wait_quiet();
endtask

// One trial with the expiry tick target cycles after the frame's last payload word. The expiry is
// taken to be the cycle in which tick_i is high. Returns the offset reached and whether the first
// go-back resent the frame.
task automatic rto_spec_trial(toe_session s, int target, output int reached, output int included);
  yl_strat_request arm;
  int          index;
  int          mark;
  int          events_from;
  int          first_resend;
  int          words;
  int          others;
  longint      expiry;
  longint      first_tick;
  longint      second_tick;
  longint      last_word;
  longint      frame_start;
  longint      commit_at;
  longint      arm_at;
  bit [31:0]   a_seq;
  bit [31:0]   f_seq;
  int unsigned f_len;
  int          counts[4];

  reached  = 999;
  included = -1;
  f_len    = env.templates[0].length;
  rtx_hold_peer(s);
  events_from = event_codes.size();
  a_seq = s.commit_tail;
  f_seq = a_seq + 64;
  rtx_send_lone(s, 64, index);
  if (index < 0) return;
  mark   = index + 1;
  expiry = tick_after(wire_ends[index], rtx_expiry_tick);

  // Place the last payload word target cycles before the expiry tick
  words     = (54 + 4 * s.vlan_en + f_len - 1) / 8;
  last_word = expiry - target;
  commit_at = last_word - 1 - words - 2;
  arm_at    = commit_at - 12;
  if (arm_at < now_cycle() + 4) begin
    env.error($sformatf("target %0d cannot be placed, the ARM would be due at cycle %0d", target, arm_at));
    rtx_release_peer(s);
    env.wait_quiet();
    return;
  end
  // Send the binds after the ARM's response, because the model may only decide the ARM there
  arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, arm_at);
  void'(spec_bind_all(s.index, env.templates[0], arm_at + STRAT_RSP_LATENCY + 1));
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, commit_at));
  env.strat_wait(arm);
  if (!arm.accepted) begin
    env.error($sformatf("target %0d: ARM refused with reason %0d", target, arm.reason));
    spec_wait_idle();
    rtx_release_peer(s);
    env.wait_quiet();
    return;
  end
  spec_wait_start();
  if (env.lane_spec == null) begin
    env.error($sformatf("target %0d: the speculative frame did not start", target));
    return;
  end
  frame_start = env.lane_spec.start_cycle;
  last_word   = env.lane_spec.last_word_cycle;
  spec_wait_idle();

  // Wait past the second expiry
  rtx_next_data(s, mark, 2000, first_resend);
  while (first_resend >= 0 && wire_starts[first_resend] == frame_start)
    rtx_next_data(s, first_resend + 1, 2000, first_resend);
  if (first_resend < 0) begin
    env.error($sformatf("target %0d: no resend after the expiry", target));
    rtx_release_peer(s);
    env.wait_quiet();
    return;
  end
  first_tick  = tick_at_or_before(wire_starts[first_resend]);
  second_tick = first_tick + 2 * env.globals.rto_init * tick_period;
  wait_until(second_tick + 2 * tick_period);
  reached = int'(first_tick - last_word);

  // Sort the resends by expiry
  counts[0] = rtx_count_frames(s, mark, a_seq, 64, first_tick, second_tick);
  counts[1] = rtx_count_frames(s, mark, f_seq, f_len, first_tick, second_tick);
  counts[2] = rtx_count_frames(s, mark, a_seq, 64, second_tick, second_tick + 2 * tick_period);
  counts[3] = rtx_count_frames(s, mark, f_seq, f_len, second_tick, second_tick + 2 * tick_period);
  others = 0;
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].payload.size() != 0 && wire_starts[i] != frame_start &&
        !(wire_frames[i].seq inside {a_seq, f_seq}))
      others++;
  included = counts[1];
  env.note($sformatf("  tick %0d cycles after the last payload word (aimed at %0d): go-backs %0d+%0d, then %0d+%0d",
                     reached, target, counts[0], counts[1], counts[2], counts[3]));
  if (counts[0] != 1)
    env.error($sformatf("offset %0d: the first expiry resent the head segment %0d times", reached, counts[0]));
  if (counts[1] > 1)
    env.error($sformatf("offset %0d: the first expiry resent the speculative segment %0d times", reached, counts[1]));
  if (reached <= 0 && counts[1] != 0)
    env.error($sformatf("offset %0d: the frame was before its commit point at the expiry and was in the go-back",
                        reached));
  if (reached >= 1 && counts[1] != 1)
    env.error($sformatf("offset %0d: the frame was committed before the expiry and was not resent by its go-back",
                        reached));
  if (counts[2] != 1 || counts[3] != 1)
    env.error($sformatf("offset %0d: the second expiry resent %0d head and %0d speculative segments, expected one each",
                        reached, counts[2], counts[3]));
  if (others != 0) env.error($sformatf("offset %0d: %0d other data frames of the session", reached, others));

  // Count one RETRANSMIT per expiry
  rtx_release_peer(s);
  env.wait_quiet();
  if (count_events(s.index, EVT_RETRANSMIT, events_from) != 2)
    env.error($sformatf("offset %0d: %0d RETRANSMIT events for two expiries", reached,
                        count_events(s.index, EVT_RETRANSMIT, events_from)));
endtask

task automatic rto_during_speculation();
  int unsigned picked[$];
  toe_session  s;
  int          targets[16] = '{-34, -24, -12, -6, -4, -3, -2, -1, 0, 1, 2, 3, 4, 6, 12, 24};
  int          offsets[$];
  int          verdicts[$];
  int          boundary_low;
  int          boundary_high;
  string       line;

  rtx_start_monitors();
  rtx_timers(3, 12, 4);
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, 256, 2));

  phase("calibrate the expiry of a lone segment");
  rto_spec_calibrate(s);

  phase("expiry placed around the speculative frame's commit point");
  foreach (targets[t]) begin
    int reached;
    int included;
    rto_spec_trial(s, targets[t], reached, included);
    if (included >= 0) begin
      offsets.push_back(reached);
      verdicts.push_back(included);
    end
  end

  // Check that a later expiry never leaves the frame out again
  boundary_low  = -999;
  boundary_high = 999;
  line = "";
  foreach (offsets[i]) begin
    line = {line, $sformatf(" %0d:%0s", offsets[i], verdicts[i] ? "in" : "out")};
    if (verdicts[i] && offsets[i] < boundary_high) boundary_high = offsets[i];
    if (!verdicts[i] && offsets[i] > boundary_low) boundary_low = offsets[i];
  end
  env.note($sformatf("go-back per offset of the expiry tick from the last payload word:%s", line));
  if (boundary_low >= boundary_high)
    env.error($sformatf("the frame was left out at offset %0d and taken at offset %0d", boundary_low, boundary_high));
  if (offsets.size() < 12) env.error($sformatf("only %0d of 16 trials were placed", offsets.size()));
  check_registers(picked);
  env.close_counters(counters);
endtask

// Sequence wrap at 2^32

task automatic sequence_wrap_edges();
  int unsigned picked[$];
  toe_session  s;
  bit [31:0]   value;
  bit [31:0]   edge_seq;
  yl_frame     f;
  yl_rx_item   item;
  int unsigned resent;
  int unsigned window;
  int unsigned length;
  longint      start;

  rtx_timers(4, 16, 6);
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  s.mss      = 1460;
  s.peer_mss = 1460;
  s.peer_shift_option = 0;
  s.iss = 32'hFFFF_FDFF + $urandom_range(15);
  phase($sformatf("open session %0d at ISS %08x", s.index, s.iss));
  open_all(picked);
  env.wait_quiet();

  phase("ACK beyond snd_nxt across the wrap is refused");
  rtx_hold_peer(s);
  env.queue_order(s.index, 200);
  rtx_wait_sent(s);
  f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, s.snd_nxt + 32'h200);
  f.payload = env.random_bytes(40);
  if (32'(s.snd_nxt + 32'h200) > s.snd_nxt) env.error("the bad ACK value does not wrap");
  item = env.send_frame(f, s.index);
  rtx_wait_fcs(item);
  item = rtx_peer_ack(s, s.snd_nxt + 32'h10);
  rtx_wait_fcs(item);
  env.wait_cycles(60);
  env.read_reg(s.session_reg(SESS_SND_UNA), value);
  if (value != s.iss + 1)
    env.error($sformatf("SND_UNA %08x after ACKs beyond snd_nxt, expected %08x", value, s.iss + 1));
  rtx_release_peer(s);
  env.wait_quiet();
  check_registers(picked);

  phase("peer window edge across the wrap");
  window = 32'h0 - s.snd_nxt + 32'h40 + $urandom_range(64);
  length = window + 1;
  rtx_hold_peer(s);
  s.peer_window = 16'(window);
  env.peer_send_ack(s);
  env.wait_cycles(60);
  env.read_reg(s.session_reg(SESS_SND_WND), value);
  if (value != window) env.error($sformatf("SND_WND reads %0d, expected %0d", value, window));
  env.queue_order(s.index, length);
  env.wait_cycles(150);
  if (s.next_unsent == s.segments.size()) env.error("a segment one byte past the window edge was sent");

  // Open the window by one byte so that the segment ends at the edge
  s.peer_window = 16'(length);
  item = rtx_peer_ack(s, s.snd_una);
  edge_seq = s.snd_una + length;
  rtx_wait_sent(s);
  if (s.snd_nxt != edge_seq) env.error($sformatf("snd_nxt %08x, expected the window edge %08x", s.snd_nxt, edge_seq));
  if (!env.cover_hits.exists("tx segment across 2^32")) env.error("no segment crossed 2^32");

  phase("go-back across the wrap, then a partial ACK past 2^32");
  resent = s.rtx_frames;
  start = now_cycle();
  while (s.rtx_frames == resent && now_cycle() - start < 8 * tick_period) @(posedge env.misc.clk);
  if (s.rtx_frames == resent) env.error("the segment across 2^32 was not resent");
  s.peer_window = 16'hFFFF;
  item = rtx_peer_ack(s, 32'h10);
  rtx_wait_fcs(item);
  env.wait_cycles(60);
  env.read_reg(s.session_reg(SESS_SND_UNA), value);
  if (value != 32'h10) env.error($sformatf("SND_UNA %08x after a partial ACK to 00000010", value));
  spec_check_room(s);

  // Send an old ACK from before the wrap, its payload is still taken
  f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, 32'hFFFF_FFF0);
  f.payload = env.random_bytes(30);
  item = env.send_frame(f, s.index);
  s.peer_snd_nxt += 30;
  rtx_wait_fcs(item);

  // Wait for the head record to be resent whole
  resent = s.rtx_frames;
  start = now_cycle();
  while (s.rtx_frames == resent && now_cycle() - start < 8 * tick_period) @(posedge env.misc.clk);
  if (s.rtx_frames == resent) env.error("the partly acknowledged segment was not resent");
  rtx_release_peer(s);
  env.wait_quiet();
  check_registers(picked);
  spec_check_room(s);

  phase("traffic after the wrap");
  s.peer_window = 16'hFFFF;
  repeat (6) begin
    order_when_room(s, $urandom_range(s.eff_mss, 1));
    peer_data(s, $urandom_range(s.mss, 1));
  end
  env.wait_quiet();
  check_registers(picked);
  close_and_wait(picked);
  env.close_counters(counters);
endtask

// Retry limit reached while the session's frame is armed

task automatic retry_limit_while_armed();
  int unsigned picked[$];
  toe_session  s;
  int unsigned limits[3] = '{1, 0, 2};

  rtx_start_monitors();
  rtx_timers(2, 4, limits[0]);
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, 120, 2));

  foreach (limits[t]) begin
    yl_strat_request arm;
    yl_strat_request late[3];
    int          index;
    int          mark;
    int          scan;
    int          rst;
    int          events_from;
    int          disarms_from;
    int          resends;
    longint      last_resend;
    longint      disarm;
    bit [31:0]   value;

    // Write the timers before the OPEN, so that the trial does not depend on when a new RTO_INIT
    // reaches an open session
    if (t != 0) begin
      env.wait_quiet();
      rtx_timers(2, 4, limits[t]);
      env.globals.resv_limit = (t == 1) ? 16'd1 : 16'd64;
      env.write_reg(REG_RESV_LIMIT, env.globals.resv_limit);
      spec_reopen(s);
    end
    phase($sformatf("RETRY_LIMIT %0d, reservation %0s", limits[t], (t == 1) ? "lapsed" : "held"));

    // Send one segment and let it be resent up to the limit
    rtx_hold_peer(s);
    events_from  = event_codes.size();
    disarms_from = rtx_disarm_cycles.size();
    rtx_send_lone(s, 100, index);
    if (index < 0) return;
    mark = index + 1;
    scan = mark;
    last_resend = wire_starts[index];
    for (resends = 0; resends < limits[t]; resends++) begin
      int resend;
      rtx_next_data(s, scan, 8 * tick_period, resend);
      if (resend < 0) begin
        env.error($sformatf("resend %0d of %0d missing", resends + 1, limits[t]));
        break;
      end
      last_resend = wire_starts[resend];
      scan = resend + 1;
    end
    env.wait_cycles(60);

    // Arm and bind before the expiry that resets the session
    spec_arm(s, 0, arm);
    if (!arm.accepted) begin
      env.error($sformatf("ARM before the retry limit refused with reason %0d", arm.reason));
      continue;
    end
    void'(spec_bind_all(s.index, env.templates[0], now_cycle() + 1));
    while (env.strat.waiting.size() != 0 || env.strat.pending.num() != 0) @(posedge env.misc.clk);
    env.wait_cycles(2);
    s.expect_rst = 1;
    s.expect_event(EVT_RESET, 0, now_cycle());
    env.spec_kill(s, now_cycle(), now_cycle() + (env.globals.rto_max + 2) * tick_period);
    rtx_wait_kill_rst(s, scan, (env.globals.rto_max + 3) * tick_period, rst);
    if (rst < 0) continue;
    while (env.disarm_expects.size() != 0) @(posedge env.misc.clk);
    env.wait_cycles(10);

    // Check the disarm against the expiry tick of the kill
    if (rtx_disarm_cycles.size() != disarms_from + 1) begin
      env.error($sformatf("%0d strat_disarm_o pulses for one kill", rtx_disarm_cycles.size() - disarms_from));
    end else begin
      disarm = rtx_disarm_cycles[disarms_from];
      if (disarm < tick_at_or_before(wire_starts[rst]) || disarm <= last_resend || disarm > wire_starts[rst] + 20)
        env.error($sformatf("strat_disarm_o at cycle %0d, last resend %0d, RST %0d, expiry tick %0d", disarm,
                            last_resend, wire_starts[rst], tick_at_or_before(wire_starts[rst])));
      env.note($sformatf("  last resend at %0d, disarm at %0d, RST at %0d", last_resend, disarm, wire_starts[rst]));
    end
    if (wire_frames[rst].ack != s.rcv_nxt || wire_frames[rst].flags != (TCP_RST | TCP_ACK))
      env.error($sformatf("retry-limit RST %s, expected RST/ACK with ACK %08x", wire_frames[rst].describe(),
                          s.rcv_nxt));
    late[0] = env.strat_send(STRAT_COMMIT, s.index);
    late[1] = env.strat_send(STRAT_BIND, s.index, 0, 0, spec_value());
    late[2] = env.strat_send(STRAT_CANCEL, s.index);
    foreach (late[i]) begin
      env.strat_wait(late[i]);
      if (late[i].accepted || late[i].reason != REFUSE_NOT_ARMED)
        env.error($sformatf("request op %0d after the kill answered accepted %0b reason %0d", late[i].op,
                            late[i].accepted, late[i].reason));
    end
    read_state(s, value);
    if (value[3:0] != TCP_CLOSED || value[STATE_ARMED_BIT])
      env.error($sformatf("state register %08x after the retry limit", value));

    // Check the wire and the events
    env.wait_cycles(4 * tick_period);
    for (int i = mark; i < wire_frames.size(); i++)
      if (wire_keys[i] == session_key(s) && wire_frames[i].payload.size() == env.templates[0].length)
        env.error($sformatf("frame %s of the disarmed template sent at cycle %0d", wire_frames[i].describe(),
                            wire_starts[i]));
    rtx_settle_killed(s);
    if (count_events(s.index, EVT_RETRANSMIT, events_from) != limits[t] ||
        count_events(s.index, EVT_RESET, events_from) != 1 || count_events(s.index, EVT_CLOSED, events_from) != 0)
      env.error($sformatf("events RETRANSMIT %0d RESET %0d CLOSED %0d, expected %0d, 1 and 0",
                          count_events(s.index, EVT_RETRANSMIT, events_from),
                          count_events(s.index, EVT_RESET, events_from),
                          count_events(s.index, EVT_CLOSED, events_from), limits[t]));
    s.rtx_allowance = s.rtx_events;
  end
  env.wait_quiet();
  env.close_counters(counters);
endtask

// Reopen after a retry-limit reset

// Resends of one lone segment up to the RST, with the tick of every expiry checked against backoff
task automatic rtx_backoff_run(toe_session s, int unsigned length, output int rst);
  int        index;
  int        scan;
  int        expected;
  int        number;
  longint    previous;
  longint    ticks[$];
  string     line;

  rst = -1;
  rtx_send_lone(s, length, index);
  if (index < 0) return;
  previous = wire_ends[index];
  scan = index + 1;
  s.expect_rst = 1;
  s.expect_event(EVT_RESET, 0, now_cycle());

  // Follow every expiry up to the RST
  line = "";
  for (int k = 0; k <= env.globals.retry_limit; k++) begin
    int next;
    next_wire_frame(s, scan, (env.globals.rto_max + 3) * tick_period, next);
    if (next < 0) begin
      env.error($sformatf("expiry %0d of session %0d: no frame", k + 1, s.index));
      return;
    end
    scan = next + 1;
    expected = env.globals.rto_init << k;
    if (expected > env.globals.rto_max) expected = env.globals.rto_max;
    number = rtx_tick_number(previous, wire_starts[next]);
    line = {line, $sformatf(" %0d", number)};
    if (number != expected && number != expected + 1)
      env.error($sformatf("expiry %0d of session %0d on tick %0d after the previous one, timeout %0d", k + 1,
                          s.index, number, expected));
    previous = tick_at_or_before(wire_starts[next]);
    if (k == env.globals.retry_limit) begin
      if (!wire_frames[next].flags[2]) env.error($sformatf("frame %s at the retry limit, expected the RST",
                                                           wire_frames[next].describe()));
      rst = next;
    end else if (wire_frames[next].payload.size() != length || wire_frames[next].flags[2]) begin
      env.error($sformatf("expiry %0d of session %0d sent %s", k + 1, s.index, wire_frames[next].describe()));
    end
  end
  env.note($sformatf("  session %0d: ticks between expiries%s (RTO_INIT %0d, RTO_MAX %0d, RETRY_LIMIT %0d)", s.index,
                     line, env.globals.rto_init, env.globals.rto_max, env.globals.retry_limit));
endtask

// One connection with the test as the peer: a 120-byte order, then CLOSE, and the FIN is never
// acknowledged. Every expiry resends what is outstanding up to the FIN, and the retry limit sends
// the RST at commit tail + 1.
task automatic rtx_fin_retry_limit(toe_session s, bit data_acked);
  int        mark;
  int        index;
  int        rst;
  int        fins;
  int        resends;
  bit [31:0] fin_seq;

  s.iss = $urandom;
  own_open(s);
  mark = wire_frames.size();
  env.queue_order(s.index, 120);
  rtx_next_data(s, mark, 2000, index);
  if (index < 0 || wire_frames[index].seq != s.iss + 1)
    env.error($sformatf("first data frame %s, ISS %08x", (index < 0) ? "missing" : wire_frames[index].describe(),
                        s.iss));
  fin_seq = s.iss + 1 + 120;
  if (data_acked) begin
    yl_rx_item item;
    item = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_iss + 1, fin_seq), s.index);
    rtx_wait_fcs(item);
    env.wait_cycles(20);
  end

  // Close and follow the FIN up to the RST
  s.expect_event(EVT_RESET, 0, now_cycle());
  env.close_session(s);
  rtx_wait_kill_rst(s, mark, 20 * tick_period, rst);
  fins = 0;
  resends = 0;
  for (int i = index + 1; i < wire_frames.size(); i++) begin
    if (wire_keys[i] != session_key(s)) continue;
    if (wire_frames[i].flags[0]) begin
      fins++;
      if (wire_frames[i].seq != fin_seq || wire_frames[i].payload.size() != 0)
        env.error($sformatf("FIN %s, expected sequence %08x", wire_frames[i].describe(), fin_seq));
    end else if (wire_frames[i].payload.size() != 0) begin
      resends++;
      if (data_acked) env.error($sformatf("acknowledged data resent: %s", wire_frames[i].describe()));
    end
  end
  if (fins != env.globals.retry_limit + 1 || (!data_acked && resends != env.globals.retry_limit))
    env.error($sformatf("FIN sent %0d times and data resent %0d times, RETRY_LIMIT %0d", fins, resends,
                        env.globals.retry_limit));
  if (rst >= 0 && (wire_frames[rst].flags != (TCP_RST | TCP_ACK) || wire_frames[rst].seq != fin_seq + 1 ||
                   wire_frames[rst].ack != s.peer_iss + 1))
    env.error($sformatf("RST %s, expected RST/ACK %08x/%08x", wire_frames[rst].describe(), fin_seq + 1,
                        s.peer_iss + 1));
  env.own_checks[s.index] = 0;
  rtx_settle_killed(s);
  s.rtx_allowance = s.rtx_events;
endtask

// One connection with the test as the peer, killed by ABORT in FIN_WAIT_1 before the FIN's expiry
task automatic rtx_abort_after_fin(toe_session s);
  int        mark;
  int        index;
  int        fin;
  int        rst;
  bit [31:0] fin_seq;
  yl_rx_item item;

  s.iss = $urandom;
  own_open(s);
  mark = wire_frames.size();
  env.queue_order(s.index, 120);
  rtx_next_data(s, mark, 2000, index);
  fin_seq = s.iss + 1 + 120;
  item = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_iss + 1, fin_seq), s.index);
  rtx_wait_fcs(item);
  env.wait_cycles(20);
  env.close_session(s);
  next_wire_frame(s, mark, 1000, fin);
  while (fin >= 0 && !wire_frames[fin].flags[0]) next_wire_frame(s, fin + 1, 1000, fin);
  if (fin < 0 || wire_frames[fin].seq != fin_seq) begin
    env.error($sformatf("no FIN at %08x after CLOSE", fin_seq));
    return;
  end
  env.abort_session(s);
  rtx_wait_kill_rst(s, fin + 1, 1000, rst);
  if (rst >= 0 && (wire_frames[rst].flags != (TCP_RST | TCP_ACK) || wire_frames[rst].seq != fin_seq + 1))
    env.error($sformatf("RST %s after ABORT in FIN_WAIT_1, expected sequence %08x", wire_frames[rst].describe(),
                        fin_seq + 1));
  env.own_checks[s.index] = 0;
  rtx_settle_killed(s);
endtask

task automatic reopen_after_retry_limit();
  int unsigned picked[$];
  toe_session  s;
  int          rst;
  int          mark;
  int          events_from;
  bit [31:0]   value;

  rtx_start_monitors();
  rtx_timers(2, 4, 2);
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  s.mss      = 1460;
  s.peer_mss = 1460;

  phase("connection 1: two segments reach the retry limit behind an acknowledged one");
  open_all(picked);
  order_when_room(s, 200);
  env.wait_quiet();
  rtx_hold_peer(s);
  mark = wire_frames.size();
  events_from = event_codes.size();
  repeat (2) env.queue_order(s.index, 150);
  rtx_wait_sent(s);
  s.expect_rst = 1;
  s.expect_event(EVT_RESET, 0, now_cycle());
  rtx_wait_kill_rst(s, mark, 20 * tick_period, rst);
  rtx_settle_killed(s);
  if (count_events(s.index, EVT_RETRANSMIT, events_from) != 2)
    env.error($sformatf("%0d RETRANSMIT events before the reset, RETRY_LIMIT 2",
                        count_events(s.index, EVT_RETRANSMIT, events_from)));
  s.rtx_allowance = s.rtx_events;

  phase("connection 2: new ISS, the first order at ISS + 1");
  s.iss = $urandom;
  open_all(picked);
  check_registers(picked);
  spec_check_room(s);
  order_when_room(s, 300);
  env.wait_quiet();
  if (s.segments.size() != 1 || s.segments[0].seq != s.iss + 1 || s.segments[0].sends != 1)
    env.error($sformatf("first order of the new connection: %0d segments, first at %08x sent %0d times, ISS %08x",
                        s.segments.size(), s.segments.size() ? s.segments[0].seq : 0,
                        s.segments.size() ? s.segments[0].sends : 0, s.iss));
  check_registers(picked);
  spec_check_room(s);

  phase("connection 2: backoff starts again from RTO_INIT");
  rtx_hold_peer(s);
  rtx_backoff_run(s, 100, rst);
  rtx_settle_killed(s);
  s.rtx_allowance = s.rtx_events;

  phase("connection 3: ABORT with the FIN unacknowledged");
  rtx_abort_after_fin(s);

  phase("connection 4: orders, then CLOSE through TIME_WAIT");
  s.iss = $urandom;
  open_all(picked);
  repeat (3) order_when_room(s, $urandom_range(s.eff_mss, 1));
  peer_data(s, 100);
  env.wait_quiet();
  if (s.segments.size() == 0 || s.segments[0].seq != s.iss + 1)
    env.error($sformatf("connection 4: first segment not at ISS + 1 (%08x)", s.iss + 1));
  check_registers(picked);
  close_and_wait(picked);
  read_state(s, value);
  if (value[3:0] != TCP_CLOSED) env.error($sformatf("state register %08x after closing", value));

  // Run these cases last, so that an assertion stop in a go-back leaves the earlier checks reported
  phase("connection 5: data acknowledged, the FIN never");
  rtx_fin_retry_limit(s, 1);
  phase("connection 6: data and FIN both unacknowledged");
  rtx_fin_retry_limit(s, 0);
  env.close_counters(counters);
endtask

// Probe answered by an ACK at snd_una

task automatic probe_answer_at_snd_una();
  int unsigned picked[$];
  int unsigned both[$];
  toe_session  s;
  int          mark;
  int          events_from;
  int unsigned probes_before;
  int unsigned frames_before;
  int unsigned resent_before;
  longint      probe_ticks[$];
  longint      start;
  string       line;
  bit [15:0]   windows[6] = '{16'h4000, 16'h3000, 16'h5000, 16'h6000, 16'h6000, 16'h6000};

  rtx_start_monitors();
  rtx_timers(3, 12, 4);
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  open_all(picked);
  env.wait_quiet();
  events_from = event_codes.size();

  phase("zero window, probes answered with the same zero-window ACK");
  s.peer_window = 0;
  env.peer_send_ack(s);
  env.wait_cycles(60);
  mark = wire_frames.size();
  probes_before = s.probes;
  frames_before = s.data_frames;
  env.queue_order(s.index, 200);
  start = now_cycle();
  while (s.probes - probes_before < 4 && now_cycle() - start < 60 * tick_period) @(posedge env.misc.clk);
  if (s.probes - probes_before < 4) env.error($sformatf("%0d probes in 60 ticks", s.probes - probes_before));
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && probe_frame(s, wire_frames[i]))
      probe_ticks.push_back(tick_at_or_before(wire_starts[i]));

  // Check the probe intervals
  line = "";
  for (int i = 1; i < probe_ticks.size(); i++) begin
    int expected;
    int ticks;
    expected = env.globals.rto_init << i;
    if (expected > env.globals.rto_max) expected = env.globals.rto_max;
    ticks = int'((probe_ticks[i] - probe_ticks[i-1]) / tick_period);
    line = {line, $sformatf(" %0d", ticks)};
    if (ticks != expected && ticks != expected + 1)
      env.error($sformatf("probe %0d came %0d ticks after probe %0d, timeout %0d", i + 1, ticks, i, expected));
  end
  env.note($sformatf("  %0d probes, ticks between them%s (RTO_INIT %0d, RTO_MAX %0d)", probe_ticks.size(), line,
                     env.globals.rto_init, env.globals.rto_max));
  if (s.data_frames != frames_before) env.error("data sent at zero window");

  phase("the answer to the next probe opens the window");
  s.peer_window = 16'hFFFF;
  start = now_cycle();
  while (s.data_frames == frames_before && now_cycle() - start < 20 * tick_period) @(posedge env.misc.clk);
  if (s.data_frames == frames_before) env.error("no data after the probe answer opened the window");
  env.wait_quiet();

  // Use a second session opened with a long RTO
  phase("data outstanding, ACKs at snd_una that change the window");
  rtx_timers(150, 1600, 4);
  void'(pick_sessions(2, both));
  if (both[0] == s.index) both[0] = both[1];
  picked.push_back(both[0]);
  s = env.sessions[both[0]];
  open_all(picked[1:1]);
  env.wait_quiet();
  rtx_hold_peer(s);
  resent_before = s.rtx_frames;
  repeat (2) env.queue_order(s.index, 300);
  rtx_wait_sent(s);
  foreach (windows[i]) begin
    yl_rx_item item;
    s.peer_window = windows[i];
    item = rtx_peer_ack(s, s.snd_una);
    rtx_wait_fcs(item);
    env.wait_cycles(40);
  end
  env.wait_cycles(400);
  if (s.rtx_frames != resent_before)
    env.error($sformatf("%0d segments resent after window updates and two duplicate ACKs",
                        s.rtx_frames - resent_before));
  s.peer_window = 16'hFFFF;
  rtx_release_peer(s);
  env.wait_quiet();

  phase("data flows");
  frames_before = s.data_frames;
  repeat (4) order_when_room(s, $urandom_range(s.eff_mss, 1));
  env.wait_quiet();
  if (s.data_frames != frames_before + 4) env.error($sformatf("%0d of 4 orders sent", s.data_frames - frames_before));
  foreach (picked[i])
    if (env.sessions[picked[i]].rtx_frames != 0 || count_events(picked[i], EVT_RETRANSMIT, events_from) != 0)
      env.error($sformatf("session %0d: %0d resends and %0d RETRANSMIT events", picked[i],
                          env.sessions[picked[i]].rtx_frames, count_events(picked[i], EVT_RETRANSMIT, events_from)));
  check_registers(picked);
  env.close_counters(counters);
endtask

// Order ending at the free-space limit with a partial ACK

// Acknowledged orders until the commit tail sits at a bank offset
task automatic room_move_tail(toe_session s, int unsigned offset);
  while (s.commit_tail[11:0] != offset[11:0]) begin
    int unsigned length;
    length = (offset - s.commit_tail) % 4096;
    if (length > s.eff_mss) length = s.eff_mss;
    order_when_room(s, length);
    env.wait_quiet();
  end
endtask

// Unacknowledged orders from the commit tail until the room is free bytes, then a partial ACK into the head
task automatic room_fill(toe_session s, int unsigned free, output bit [31:0] head);
  int unsigned total;
  yl_rx_item   item;
  bit [31:0]   value;
  head  = s.commit_tail;
  total = 4096 - free - head[3:0];
  rtx_hold_peer(s);
  while (total != 0) begin
    int unsigned length;
    length = (total > s.eff_mss) ? s.eff_mss : total;
    env.queue_order(s.index, length);
    total -= length;
  end
  rtx_wait_sent(s);
  item = rtx_peer_ack(s, head + 100);
  rtx_wait_fcs(item);
  env.wait_cycles(40);
  env.read_reg(s.session_reg(SESS_ROOM), value);
  env.note($sformatf("  head at bank offset %03x, snd_una %0d bytes into it, ROOM %0d bytes", head[11:0], 100,
                     value[12:0]));
  if (value[12:0] != free || s.bank_free() != free)
    env.error($sformatf("ROOM reads %0d with %0d bytes from the head line, model %0d, expected %0d", value[12:0],
                        s.commit_tail - (head & ~32'd15), s.bank_free(), free));
endtask

// Every segment resent once more after an expiry, with its bytes checked by the scoreboard
task automatic room_go_back(toe_session s);
  int unsigned resent;
  int unsigned live;
  longint      start;
  live   = s.segments.size() - env.first_live(s);
  resent = s.rtx_frames;
  start  = now_cycle();
  while (s.rtx_frames < resent + live && now_cycle() - start < 12 * tick_period) @(posedge env.misc.clk);
  if (s.rtx_frames < resent + live)
    env.error($sformatf("go-back resent %0d of %0d segments", s.rtx_frames - resent, live));
  rtx_release_peer(s);
  env.wait_quiet();
endtask

task automatic room_limit_partial_ack();
  int unsigned picked[$];
  toe_session  s;
  bit [31:0]   head;
  bit [31:0]   start;
  int unsigned dropped;
  int unsigned taken;

  rtx_timers(6, 24, 6);
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  s.mss      = 600;
  s.peer_mss = 1460;
  open_all(picked);
  env.wait_quiet();

  phase("room 8 bytes short of an MSS, the snd_una line would leave enough");
  room_move_tail(s, 12'hF08);
  room_fill(s, s.eff_mss - 8, head);
  dropped = s.orders_dropped;
  env.queue_order(s.index, s.eff_mss);
  while (s.queued_bytes != 0) @(posedge env.misc.clk);
  if (s.orders_dropped != dropped + 1) env.error("order admitted with the head line 8 bytes short of an MSS");
  room_go_back(s);

  phase("order ending at the free-space limit across the bank wrap");
  room_move_tail(s, 12'h108);
  room_fill(s, s.eff_mss, head);
  taken = s.orders_taken;
  start = s.commit_tail;
  env.queue_order(s.index, s.eff_mss);
  rtx_wait_sent(s);
  if (s.orders_taken != taken + 1) env.error("order refused with room for exactly one MSS");
  if (s.commit_tail[11:0] != (head[11:0] & 12'hFF0) || {20'd0, start[11:0]} + s.eff_mss <= 4096)
    env.error($sformatf("the order runs from bank offset %03x to %03x, the head line starts at %03x", start[11:0],
                        s.commit_tail[11:0], head[11:0] & 12'hFF0));
  spec_check_room(s);

  // Reread the head segment next to the new bytes
  room_go_back(s);
  check_registers(picked);
  spec_check_room(s);
  env.close_counters(counters);
endtask

// ABORT with data outstanding, the RST lost

task automatic lost_rst_after_abort();
  int unsigned picked[$];
  toe_session  s;
  int          mark;
  int          rsts;
  bit [31:0]   old_seq;
  bit [31:0]   old_ack;
  bit [31:0]   value;
  yl_frame     f;
  yl_rx_item   item;
  int          index;

  rtx_start_monitors();
  rtx_timers(3, 12, 4);
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  open_all(picked);
  repeat (2) order_when_room(s, $urandom_range(s.eff_mss, 1));
  env.wait_quiet();

  phase("data outstanding, then the peer closes");
  rtx_hold_peer(s);
  env.queue_order(s.index, 300);
  rtx_wait_sent(s);
  f = env.peer_frame(s, TCP_FIN | TCP_ACK, s.peer_snd_nxt, s.snd_una);
  void'(env.send_frame(f, s.index));
  s.peer_snd_nxt += 1;
  s.peer_state = PEER_FIN_SENT;
  while (s.state != TCP_CLOSE_WAIT) @(posedge env.misc.clk);
  while (s.last_ack != s.rcv_nxt) @(posedge env.misc.clk);

  phase("ABORT in CLOSE_WAIT, the peer never sees the RST");
  mark = wire_frames.size();
  env.abort_session(s);
  while (s.expect_rst) @(posedge env.misc.clk);
  old_seq = s.peer_snd_nxt;
  old_ack = s.peer_rcv_nxt;
  env.wait_cycles(20);
  read_state(s, value);
  if (value[3:0] != TCP_CLOSED) env.error($sformatf("state register %08x after ABORT", value));

  // Send what the peer sends while it still holds the connection
  for (int i = 0; i < 4; i++) begin
    if (i % 2) f = env.peer_frame(s, TCP_FIN | TCP_ACK, old_seq - 1, old_ack);
    else f = env.peer_frame(s, TCP_ACK, old_seq, old_ack);
    item = env.send_frame(f, -1, RX_NO_MATCH);
    env.rx_drop_expect[RXDROP_NO_MATCH]++;
    env.wait_cycles(2 * tick_period);
  end
  env.wait_cycles(8 * tick_period);
  rsts = 0;
  for (int i = mark; i < wire_frames.size(); i++) begin
    if (wire_keys[i] != session_key(s)) continue;
    if (wire_frames[i].flags == (TCP_RST | TCP_ACK)) rsts++;
    else env.error($sformatf("session %0d sent %s after its ABORT", s.index, wire_frames[i].describe()));
  end
  if (rsts != 1) env.error($sformatf("%0d RSTs for one ABORT", rsts));

  phase("OPEN on the same 4-tuple, cleared through the peer's challenge ACK");
  env.own_checks[s.index] = 1;
  s.rtx_allowance++;
  s.iss = $urandom;
  if (s.iss + 1 == old_ack) s.iss += 2;
  mark = wire_frames.size();
  env.open_session(s);
  next_wire_frame(s, mark, 3000, index);
  if (index < 0) begin
    env.error("no SYN after the OPEN");
    return;
  end
  if (wire_frames[index].flags != TCP_SYN || wire_frames[index].seq != s.iss)
    env.error($sformatf("first frame after the OPEN %s, expected a SYN at %08x", wire_frames[index].describe(), s.iss));
  void'(env.send_frame(env.peer_frame(s, TCP_ACK, old_seq, old_ack), s.index));
  next_wire_frame(s, index + 1, 3000, index);
  if (index < 0) begin
    env.error("no answer to the challenge ACK");
    return;
  end
  if (wire_frames[index].flags != TCP_RST || wire_frames[index].seq != old_ack)
    env.error($sformatf("answer to the challenge ACK %s, expected an RST at %08x without ACK",
                        wire_frames[index].describe(), old_ack));

  // Answer the SYN sent again
  next_wire_frame(s, index + 1, (env.globals.rto_init + 3) * tick_period, index);
  if (index < 0 || wire_frames[index].flags != TCP_SYN || wire_frames[index].seq != s.iss) begin
    env.error($sformatf("after the RST, %s, expected the SYN again", (index < 0) ? "nothing" :
                        wire_frames[index].describe()));
    return;
  end
  s.snd_nxt      = s.iss + 1;
  s.peer_rcv_nxt = s.iss + 1;
  s.peer_snd_nxt = s.peer_iss + 1;
  s.peer_snd_una = s.peer_iss;
  s.expect_event(EVT_ESTABLISHED, 0, now_cycle());
  env.peer_send_syn_ack(s);
  next_wire_frame(s, index + 1, 3000, index);
  if (index < 0 || wire_frames[index].flags != TCP_ACK || wire_frames[index].ack != s.peer_iss + 1) begin
    env.error($sformatf("answer to the SYN-ACK %s", (index < 0) ? "missing" : wire_frames[index].describe()));
    return;
  end

  // Hand the session back to the scoreboard
  s.state      = TCP_ESTABLISHED;
  s.rcv_nxt    = s.peer_iss + 1;
  s.snd_una    = s.iss + 1;
  s.right_edge = s.iss + 1 + s.peer_window;
  s.eff_mss    = (s.peer_mss < s.mss) ? s.peer_mss : s.mss;
  s.peer_shift = s.peer_sends_wscale ? ((s.peer_shift_option > 14) ? 14 : s.peer_shift_option) : 0;
  s.ack_valid  = 1;
  s.last_ack   = s.rcv_nxt;
  s.peer_state = PEER_OPEN;
  s.peer_silent = 0;
  s.ack_policy = ACK_AT_ONCE;
  while (env.has_event(s, EVT_ESTABLISHED)) @(posedge env.misc.clk);
  env.own_checks[s.index] = 0;

  phase("orders on the new connection");
  repeat (3) order_when_room(s, $urandom_range(s.eff_mss, 1));
  peer_data(s, 64);
  env.wait_quiet();
  if (s.segments.size() == 0 || s.segments[0].seq != s.iss + 1)
    env.error($sformatf("first segment of the new connection not at ISS + 1 (%08x)", s.iss + 1));
  check_registers(picked);
  close_and_wait(picked);
  env.close_counters(counters);
endtask

// Exponential backoff up to RTO_MAX and the retry limit

task automatic rto_backoff();
  int unsigned picked[$];
  toe_session  s;
  int          rst;
  int          events_from;
  int unsigned limits[2] = '{5, 3};
  int unsigned maxima[2] = '{6, 16};

  rtx_start_monitors();
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  foreach (limits[t]) begin
    rtx_timers(2, maxima[t], limits[t]);
    phase($sformatf("RTO_INIT 2, RTO_MAX %0d, RETRY_LIMIT %0d", maxima[t], limits[t]));
    s.iss = $urandom;
    open_all(picked);
    env.wait_quiet();
    rtx_hold_peer(s);
    events_from = event_codes.size();
    rtx_backoff_run(s, 80, rst);
    rtx_settle_killed(s);
    if (count_events(s.index, EVT_RETRANSMIT, events_from) != limits[t] ||
        count_events(s.index, EVT_RESET, events_from) != 1)
      env.error($sformatf("RETRANSMIT %0d and RESET %0d events, expected %0d and 1",
                          count_events(s.index, EVT_RETRANSMIT, events_from),
                          count_events(s.index, EVT_RESET, events_from), limits[t]));
    if ((rtx_event_reason(s.index, EVT_RETRANSMIT, events_from) & 8'h03) != 8'h01)
      env.error($sformatf("RETRANSMIT reason %02x after timeouts only", rtx_event_reason(s.index, EVT_RETRANSMIT,
                                                                                         events_from)));
    s.rtx_allowance = s.rtx_events;
  end
  env.close_counters(counters);
endtask

// RTO_INIT written while the session is open

// Expiry tick of a lone segment that the peer never acknowledges, checked against RTO_INIT
task automatic rto_lone_expiry(toe_session s, string when);
  int index;
  int resend;
  int number;
  rtx_hold_peer(s);
  rtx_send_lone(s, 64, index);
  if (index < 0) return;
  rtx_next_data(s, index + 1, (env.globals.rto_max + 4) * tick_period, resend);
  if (resend < 0) begin
    env.error($sformatf("%s: no resend", when));
  end else begin
    number = rtx_tick_number(wire_ends[index], wire_starts[resend]);
    env.note($sformatf("  %s: resent after tick %0d, RTO_INIT %0d", when, number, env.globals.rto_init));
    if (number != env.globals.rto_init && number != env.globals.rto_init + 1)
      env.error($sformatf("%s: resent after tick %0d from the first send, RTO_INIT %0d", when, number,
                          env.globals.rto_init));
  end
  rtx_release_peer(s);
  env.wait_quiet();
endtask

task automatic rto_register_change();
  int unsigned picked[$];
  toe_session  s;

  rtx_start_monitors();
  rtx_timers(30, 60, 4);
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  open_all(picked);
  env.wait_quiet();

  phase("RTO_INIT from 30 to 2 ticks with the session open and idle");
  rtx_timers(2, 60, 4);
  env.wait_cycles(300);
  rto_lone_expiry(s, "first segment after the write");

  phase("the next segment, after an ACK has advanced snd_una");
  rto_lone_expiry(s, "segment after an acknowledged one");

  phase("RTO_INIT back to 30 ticks");
  rtx_timers(30, 60, 4);
  env.wait_cycles(300);
  rto_lone_expiry(s, "first segment after the second write");
  rto_lone_expiry(s, "segment after an acknowledged one");
  check_registers(picked);
  env.close_counters(counters);
endtask

// Fast retransmit on the third duplicate ACK, once

task automatic fast_retransmit_once();
  int unsigned picked[$];
  toe_session  s;
  int          events_from;
  int          mark;
  bit [31:0]   seqs[3];
  int unsigned lengths[3];

  rtx_start_monitors();
  rtx_timers(150, 1600, 4);
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  open_all(picked);
  env.wait_quiet();

  rtx_hold_peer(s);
  events_from = event_codes.size();
  foreach (lengths[i]) lengths[i] = $urandom_range(s.eff_mss, 16);
  seqs[0] = s.commit_tail;
  seqs[1] = seqs[0] + lengths[0];
  seqs[2] = seqs[1] + lengths[1];
  mark = wire_frames.size();
  foreach (lengths[i]) env.queue_order(s.index, lengths[i]);
  rtx_wait_sent(s);

  // Acknowledge the first segment, then the second
  for (int round = 0; round < 2; round++) begin
    yl_rx_item item;
    longint    third;
    int        from;
    int        resends;
    bit [31:0] una;
    una = seqs[round + 1];
    phase($sformatf("ACK to %08x, then six duplicates", una));
    from = wire_frames.size();
    item = rtx_peer_ack(s, una);
    rtx_wait_fcs(item);
    env.wait_cycles(30);
    for (int dup = 0; dup < 6; dup++) begin
      item = rtx_peer_ack(s, una);
      rtx_wait_fcs(item);
      if (dup == 1) begin
        env.wait_cycles(60);
        if (rtx_count_frames(s, from, una, lengths[round + 1], 0, now_cycle()) != 0)
          env.error("segment resent after two duplicate ACKs");
      end
      if (dup == 2) third = item.fcs_cycle;
      env.wait_cycles(40);
    end
    env.wait_cycles(300);
    resends = 0;
    for (int i = from; i < wire_frames.size(); i++) begin
      if (wire_keys[i] != session_key(s) || wire_frames[i].payload.size() == 0) continue;
      if (wire_frames[i].seq != una || wire_starts[i] <= third)
        env.error($sformatf("%s resent at cycle %0d, third duplicate ACK at %0d, head %08x",
                            wire_frames[i].describe(), wire_starts[i], third, una));
      resends++;
    end
    if (resends != 1) env.error($sformatf("round %0d: %0d resends for six duplicate ACKs", round, resends));
  end

  phase("duplicates with nothing outstanding");
  rtx_release_peer(s);
  env.wait_quiet();
  mark = wire_frames.size();
  repeat (4) begin
    yl_rx_item item;
    item = rtx_peer_ack(s, s.snd_una);
    rtx_wait_fcs(item);
    env.wait_cycles(30);
  end
  env.wait_cycles(300);
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s))
      env.error($sformatf("session %0d sent %s with nothing outstanding", s.index, wire_frames[i].describe()));
  if (count_events(s.index, EVT_RETRANSMIT, events_from) != 2)
    env.error($sformatf("%0d RETRANSMIT events for two fast retransmits",
                        count_events(s.index, EVT_RETRANSMIT, events_from)));
  if ((rtx_event_reason(s.index, EVT_RETRANSMIT, events_from) & 8'h03) != 8'h02)
    env.error($sformatf("RETRANSMIT reason %02x after fast retransmits only",
                        rtx_event_reason(s.index, EVT_RETRANSMIT, events_from)));
  check_registers(picked);
  env.close_counters(counters);
endtask

// Per-session window scale

// Shift the engine must send in the SYN of a session, from the register values written
function bit [3:0] scale_expected_shift(toe_session s);
  bit [3:0] shift;
  shift = s.wscale_en ? s.wscale : env.globals.rcv_shift;
  return (shift > 14) ? 4'd14 : shift;
endfunction

// Receive window the peer reads from the RCV_WND field
function bit [31:0] scale_expected_window(toe_session s);
  if (!s.peer_sends_wscale) return {16'd0, env.globals.rcv_wnd};
  return {16'd0, env.globals.rcv_wnd} << scale_expected_shift(s);
endfunction

// ACK-only frames of the session from a wire index on
function int scale_pure_acks(toe_session s, int from);
  int total;
  total = 0;
  for (int i = from; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].flags == TCP_ACK && wire_frames[i].payload.size() == 0)
      total++;
  return total;
endfunction

// Segment without payload at a distance from rcv_nxt, and whether the session answered it with an ACK
task automatic scale_segment(toe_session s, bit [7:0] flags, bit [31:0] distance, output bit answered);
  yl_frame   f;
  yl_rx_item item;
  int        mark;
  mark = wire_frames.size();
  f = env.peer_frame(s, flags, s.rcv_nxt + distance, s.snd_una);
  f.window = 16'hFFFF;
  item = env.send_frame(f, s.index);
  rtx_wait_fcs(item);
  env.wait_cycles(300);
  answered = scale_pure_acks(s, mark) != 0;
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].flags == TCP_ACK &&
        (wire_frames[i].seq != s.snd_nxt || wire_frames[i].ack != s.rcv_nxt))
      env.error($sformatf("session %0d answered with %s, expected ACK %08x/%08x", s.index,
                          wire_frames[i].describe(), s.snd_nxt, s.rcv_nxt));
endtask

task automatic scale_read_window(toe_session s, bit [31:0] expected, string when);
  bit [31:0] value;
  env.read_reg(s.session_reg(SESS_SND_WND), value);
  if (value != expected)
    env.error($sformatf("session %0d SND_WND %08x %s, expected %08x", s.index, value, when, expected));
endtask

// Both edges of the receive window, for segments without payload, RSTs and payload
task automatic scale_edges(toe_session s);
  bit [31:0] window;
  bit [31:0] narrow;
  bit [31:0] value;
  bit [31:0] rcv_before;
  bit        answered;
  yl_frame   f;
  yl_rx_item item;
  int        mark;
  int        length;

  window = scale_expected_window(s);
  env.note($sformatf("  session %0d: WSCALE_EN %0b WSCALE %0d, peer option %0s, shift %0d, receive window %0d",
                     s.index, s.wscale_en, s.wscale, s.peer_sends_wscale ? "sent" : "absent",
                     scale_expected_shift(s), window));

  // Narrow the peer window, so that an accepted segment shows in SND_WND
  s.peer_window = 16'h0400;
  env.peer_send_ack(s);
  env.wait_cycles(100);
  narrow = 32'h0400 << s.peer_shift;
  scale_read_window(s, narrow, "after a window update");

  // Send a segment one past the right edge, which is dropped and answered
  scale_segment(s, TCP_ACK, window, answered);
  if (!answered) env.error($sformatf("session %0d: no ACK for a segment at rcv_nxt + %0d", s.index, window));
  scale_read_window(s, narrow, "after a segment past the window");

  // Send RSTs past the edge and on the last byte of the window
  scale_segment(s, TCP_RST | TCP_ACK, window, answered);
  if (answered) env.error($sformatf("session %0d: challenge ACK for an RST at rcv_nxt + %0d", s.index, window));
  scale_segment(s, TCP_RST | TCP_ACK, window - 1, answered);
  if (!answered) env.error($sformatf("session %0d: no challenge ACK for an RST at rcv_nxt + %0d", s.index, window - 1));

  // Send a segment on the last byte, which is taken without an answer
  scale_segment(s, TCP_ACK, window - 1, answered);
  if (answered)
    env.error($sformatf("session %0d: ACK for an acceptable segment at rcv_nxt + %0d", s.index, window - 1));
  s.peer_window = 16'hFFFF;
  scale_read_window(s, 32'hFFFF << s.peer_shift, "after a segment on the last byte of the window");
  read_state(s, value);
  if (value[3:0] != TCP_ESTABLISHED)
    env.error($sformatf("session %0d state %08x after the edge segments", s.index, value));

  // Send payload one byte ahead of rcv_nxt, dropped with a duplicate ACK
  rcv_before = s.rcv_nxt;
  mark = wire_frames.size();
  f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.rcv_nxt + 1, s.snd_una);
  f.payload = env.random_bytes(40);
  item = env.send_frame(f, s.index);
  rtx_wait_fcs(item);
  env.wait_cycles(300);
  if (scale_pure_acks(s, mark) == 0) env.error($sformatf("session %0d: no ACK for out-of-order payload", s.index));
  env.read_reg(s.session_reg(SESS_RCV_NXT), value);
  if (value != rcv_before) env.error($sformatf("session %0d RCV_NXT %08x after out-of-order payload", s.index, value));

  // Send payload at rcv_nxt longer than the unscaled RCV_WND, which is taken whole
  length = env.globals.rcv_wnd + 200 + $urandom_range(300);
  peer_data(s, length);
  env.wait_quiet();
  env.read_reg(s.session_reg(SESS_RCV_NXT), value);
  if (value != rcv_before + length)
    env.error($sformatf("session %0d RCV_NXT %08x after %0d bytes at %08x", s.index, value, length, rcv_before));
endtask

task automatic session_window_scale();
  int unsigned picked[$];
  bit          enables[8] = '{0, 0, 1, 1, 1, 1, 1, 1};
  bit [3:0]    scales[8]  = '{0, 9, 0, 3, 7, 14, 15, 7};
  bit          options[8] = '{1, 1, 1, 1, 1, 1, 1, 0};
  int          mark;
  int          syns[NUM_SESSIONS];

  start_wire_monitor();
  phase("global window and shift");
  env.globals.rcv_wnd   = 16'($urandom_range(700, 300));
  env.globals.rcv_shift = 4'd5;
  env.write_reg(REG_RCV_WND, {12'd0, env.globals.rcv_shift, env.globals.rcv_wnd});

  // Configure each session with its own scale setting
  void'(pick_sessions(8, picked));
  foreach (picked[i]) begin
    toe_session s;
    s = env.sessions[picked[i]];
    s.wscale_en         = enables[i];
    s.wscale            = scales[i];
    s.peer_sends_wscale = options[i];
    s.peer_shift_option = 4'($urandom_range(14));
    s.mss               = 1460;
    s.peer_mss          = 1460;
  end

  phase("open every session at once");
  mark = wire_frames.size();
  open_all(picked);
  env.wait_quiet();

  // Check the SYN options and the registers of each session
  foreach (picked[i]) begin
    toe_session s;
    bit [31:0]  value;
    bytes_t     want;
    int         found;
    s = env.sessions[picked[i]];
    want = {8'd2, 8'd4, s.mss[15:8], s.mss[7:0], 8'd1, 8'd3, 8'd3, 8'(scale_expected_shift(s))};
    found = 0;
    for (int k = mark; k < wire_frames.size(); k++) begin
      if (wire_keys[k] != session_key(s) || wire_frames[k].flags != TCP_SYN) continue;
      found++;
      if (wire_frames[k].tcp_options != want || wire_frames[k].window != env.globals.rcv_wnd)
        env.error($sformatf("session %0d SYN options %p window %0d, expected %p and %0d", s.index,
                            wire_frames[k].tcp_options, wire_frames[k].window, want, env.globals.rcv_wnd));
    end
    if (found == 0) env.error($sformatf("session %0d: no SYN seen", s.index));
    syns[s.index] = found;
    env.read_reg(s.session_reg(SESS_MSS), value);
    if (value != {11'd0, s.wscale_en, s.wscale, s.mss})
      env.error($sformatf("session %0d MSS register reads %08x", s.index, value));
    env.read_reg(s.session_reg(SESS_PEER), value);
    if (value[19:16] != s.peer_shift || value[15:0] != s.eff_mss)
      env.error($sformatf("session %0d PEER register reads %08x, expected shift %0d and MSS %0d", s.index, value,
                          s.peer_shift, s.eff_mss));
  end

  phase("orders and peer data on every session");
  repeat (3) begin
    foreach (picked[i]) begin
      order_when_room(env.sessions[picked[i]], $urandom_range(1460, 1));
      peer_data(env.sessions[picked[i]], $urandom_range(1460, 1));
    end
  end
  env.wait_quiet();

  phase("receive window edges, session by session");
  foreach (picked[i]) scale_edges(env.sessions[picked[i]]);

  phase("close");
  check_registers(picked);
  close_and_wait(picked);

  // Check the window field of every frame the sessions sent
  foreach (picked[i]) begin
    toe_session s;
    int         frames;
    s = env.sessions[picked[i]];
    frames = 0;
    for (int k = mark; k < wire_frames.size(); k++) begin
      if (wire_keys[k] != session_key(s)) continue;
      frames++;
      if (wire_frames[k].window != env.globals.rcv_wnd)
        env.error($sformatf("session %0d frame %s carries window %0d, expected %0d", s.index,
                            wire_frames[k].describe(), wire_frames[k].window, env.globals.rcv_wnd));
    end
    env.note($sformatf("  session %0d: %0d frames, %0d SYN, window field %0d on each", s.index, frames,
                       syns[s.index], env.globals.rcv_wnd));
  end
  env.close_counters(counters);
endtask

// Retry limit while the speculative frame waits behind another frame, or is on the wire

// Cycles after the expiry tick within which the kill is taken to act, with the event pipeline idle
localparam int DR7_KILL_REACH = 24;

// Tick on which a lone segment's timer expires, from the RST of a retry-limit kill with nothing armed
task automatic dr7_calibrate(toe_session s, output int ticks);
  int index;
  int rst;
  ticks = env.globals.rto_init;
  rtx_hold_peer(s);
  rtx_send_lone(s, 64, index);
  if (index < 0) return;
  s.expect_rst = 1;
  s.expect_event(EVT_RESET, 0, now_cycle());
  rtx_wait_kill_rst(s, index + 1, (env.globals.rto_init + 3) * tick_period, rst);
  if (rst >= 0) begin
    ticks = rtx_tick_number(wire_ends[index], wire_starts[rst]);
    if (ticks != env.globals.rto_init && ticks != env.globals.rto_init + 1)
      env.error($sformatf("retry-limit RST after tick %0d from the send, RTO_INIT %0d", ticks, env.globals.rto_init));
  end
  env.note($sformatf("  lone segment is killed on tick %0d after it was sent", ticks));
  rtx_settle_killed(s);
  spec_reopen(s);
endtask

// Outcome of the kill at the ports, against the sequence values from before the frame. A frame that
// passed its commit point before the kill is completed, and only then moves snd_nxt.
task automatic dr7_check_kill(toe_session s, int mark, int events_from, int disarms_from, bit [31:0] una,
                              bit [31:0] nxt, bit [31:0] rcv, longint expiry, longint latest,
                              input bit completed = 0);
  yl_strat_request late[3];
  bit [31:0]       value;
  bit [31:0]       rst_seq;
  int              rst;
  int              whole;

  // Wait for the RST and check its sequence number
  rst_seq = completed ? nxt + env.templates[0].length : nxt;
  rtx_wait_kill_rst(s, mark, 4000, rst);
  if (rst >= 0 && (wire_frames[rst].flags != (TCP_RST | TCP_ACK) || wire_frames[rst].seq != rst_seq ||
                   wire_frames[rst].ack != rcv))
    env.error($sformatf("retry-limit RST %s, expected RST/ACK %08x/%08x", wire_frames[rst].describe(), rst_seq,
                        rcv));
  while (env.disarm_expects.size() != 0) @(posedge env.misc.clk);
  env.wait_cycles(10);

  // Check the strat_disarm_o pulse after the expiry, none for a completed frame
  if (rtx_disarm_cycles.size() != disarms_from + (completed ? 0 : 1))
    env.error($sformatf("%0d strat_disarm_o pulses for one kill, frame %0s", rtx_disarm_cycles.size() - disarms_from,
                        completed ? "completed" : "cut"));
  else if (!completed && (rtx_disarm_cycles[disarms_from] < expiry || rtx_disarm_cycles[disarms_from] > latest))
    env.error($sformatf("strat_disarm_o in cycle %0d, expiry tick %0d, expected by %0d",
                        rtx_disarm_cycles[disarms_from], expiry, latest));
  else if (!completed)
    env.note($sformatf("  expiry tick %0d, strat_disarm_o %0d, RST at %0d", expiry, rtx_disarm_cycles[disarms_from],
                       (rst >= 0) ? wire_starts[rst] : -1));

  // Send requests after the kill, each refused as not armed
  late[0] = env.strat_send(STRAT_COMMIT, s.index);
  late[1] = env.strat_send(STRAT_BIND, s.index, 0, 0, spec_value());
  late[2] = env.strat_send(STRAT_CANCEL, s.index);
  foreach (late[i]) begin
    env.strat_wait(late[i]);
    if (late[i].accepted || late[i].reason != REFUSE_NOT_ARMED)
      env.error($sformatf("request op %0d after the kill answered accepted %0b reason %0d", late[i].op,
                          late[i].accepted, late[i].reason));
  end

  // Read the state and sequence registers
  read_state(s, value);
  if (value[3:0] != TCP_CLOSED || value[STATE_ARMED_BIT])
    env.error($sformatf("state register %08x after the retry limit", value));
  env.read_reg(s.session_reg(SESS_SND_NXT), value);
  if (value != rst_seq) env.error($sformatf("SND_NXT %08x after the kill, expected %08x", value, rst_seq));
  env.read_reg(s.session_reg(SESS_SND_UNA), value);
  if (value != una) env.error($sformatf("SND_UNA %08x after the kill, %08x before the frame", value, una));

  // Count the whole frames of the template
  env.wait_cycles(2 * tick_period);
  whole = 0;
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].payload.size() == env.templates[0].length) whole++;
  if (whole != (completed ? 1 : 0))
    env.error($sformatf("%0d whole frames of the speculative template, frame %0s", whole,
                        completed ? "completed" : "cut"));

  // Check the events once the model has taken them
  rtx_settle_killed(s);
  if (count_events(s.index, EVT_RESET, events_from) != 1 || count_events(s.index, EVT_RETRANSMIT, events_from) != 0 ||
      count_events(s.index, EVT_ARM_REFUSED, events_from) != (completed ? 0 : 1) ||
      !completed && rtx_event_reason(s.index, EVT_ARM_REFUSED, events_from) != REFUSE_NOT_ESTAB)
    env.error($sformatf("events RESET %0d RETRANSMIT %0d ARM_REFUSED %0d (reason %0d), frame %0s",
                        count_events(s.index, EVT_RESET, events_from),
                        count_events(s.index, EVT_RETRANSMIT, events_from),
                        count_events(s.index, EVT_ARM_REFUSED, events_from),
                        rtx_event_reason(s.index, EVT_ARM_REFUSED, events_from), completed ? "completed" : "cut"));
endtask

// Full-size order of another session, held back by a small peer window
task automatic dr7_hold_other(toe_session other);
  other.peer_window = 16'd64;
  env.peer_send_ack(other);
  env.wait_cycles(60);
  env.queue_order(other.index, 1460);
endtask

// Kill with the frame committed and waiting behind a frame of another session that started lead
// cycles before the expiry tick
task automatic dr7_waiting_round(toe_session s, toe_session other, int ticks, int lead);
  yl_strat_request arm;
  yl_strat_request commit;
  int              index;
  int              mark;
  int              events_from;
  int              disarms_from;
  int              aborted_from;
  int              other_frame;
  longint          expiry;
  longint          other_start;
  longint          arm_at;
  longint          at;
  bit [31:0]       una;
  bit [31:0]       nxt;
  bit [31:0]       rcv;

  rtx_hold_peer(s);
  dr7_hold_other(other);
  mark         = wire_frames.size();
  events_from  = event_codes.size();
  disarms_from = rtx_disarm_cycles.size();
  aborted_from = env.tx.aborted;
  rtx_send_lone(s, 64, index);
  if (index < 0) return;
  una    = s.snd_una;
  nxt    = s.commit_tail;
  rcv    = s.rcv_nxt;
  expiry = tick_after(wire_ends[index], ticks);
  s.expect_rst = 1;
  s.expect_event(EVT_RESET, 0, expiry);

  // Open the other window so that its frame starts about lead cycles before the expiry
  wait_until(expiry - lead - 24);
  other.peer_window = 16'hFFFF;
  env.peer_send_ack(other);
  other_start = -1;
  while (other_start < 0 && now_cycle() < expiry - 24) begin
    spec_edge(at);
    if (env.lane_in_frame && env.lane_start == at - 1) other_start = at - 1;
  end
  if (other_start < 0) begin
    env.error($sformatf("lead %0d: no frame started before the expiry tick %0d", lead, expiry));
    dr7_check_kill(s, mark, events_from, disarms_from, una, nxt, rcv, expiry, expiry + DR7_KILL_REACH);
    env.wait_quiet();
    spec_reopen(s);
    return;
  end

  // Arm, bind and commit behind it
  arm_at = other_start + 2;
  arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, arm_at);
  at = spec_bind_all(s.index, env.templates[0], arm_at + STRAT_RSP_LATENCY + 1);
  commit = env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at);
  env.strat_wait(commit);
  if (!arm.accepted || !commit.accepted)
    env.error($sformatf("lead %0d: ARM answered %0b/%0d, COMMIT %0b/%0d", lead, arm.accepted, arm.reason,
                        commit.accepted, commit.reason));
  if (at + 1 >= expiry)
    env.error($sformatf("lead %0d: COMMIT in cycle %0d, not before the expiry %0d", lead, at, expiry));
  env.spec_kill(s, expiry, expiry + DR7_KILL_REACH);
  dr7_check_kill(s, mark, events_from, disarms_from, una, nxt, rcv, expiry, expiry + DR7_KILL_REACH);

  // Check the placement: the other frame was still on the wire after the kill
  other_frame = -1;
  for (int i = mark; i < wire_frames.size(); i++) if (wire_starts[i] == other_start) other_frame = i;
  if (other_frame < 0 || wire_keys[other_frame] != session_key(other) ||
      wire_frames[other_frame].payload.size() != 1460)
    env.error($sformatf("lead %0d: the frame at cycle %0d is not the held order of session %0d", lead, other_start,
                        other.index));
  else if (wire_ends[other_frame] <= expiry + DR7_KILL_REACH)
    env.error($sformatf("lead %0d: the frame in front ended at %0d, before the kill could land", lead,
                        wire_ends[other_frame]));
  else
    env.note($sformatf("  lead %0d: frame in front %0d to %0d, COMMIT %0d, expiry %0d", lead, other_start,
                       wire_ends[other_frame], at, expiry));
  if (env.tx.aborted != aborted_from)
    env.error($sformatf("lead %0d: %0d frames aborted, the waiting frame must be withdrawn unsent", lead,
                        env.tx.aborted - aborted_from));
  if (s.spec_frames != 0 || s.spec_aborted != 0)
    env.error($sformatf("lead %0d: the withdrawn frame reached the lane", lead));
  env.wait_quiet();
  spec_reopen(s);
endtask

task automatic retry_limit_committed_waiting();
  int unsigned picked[$];
  toe_session  s;
  toe_session  other;
  int          ticks;
  int          leads[4] = '{150, 110, 70, 40};

  rtx_start_monitors();
  rtx_timers(3, 12, 0);
  spec_open(2, picked, 1);
  s     = env.sessions[picked[0]];
  other = env.sessions[picked[1]];
  env.write_template(spec_template(0, 200, 2));

  phase("calibrate the expiry of a lone segment at RETRY_LIMIT 0");
  dr7_calibrate(s, ticks);

  foreach (leads[i]) begin
    phase($sformatf("retry limit with the frame committed behind another, lead %0d", leads[i]));
    dr7_waiting_round(s, other, ticks, leads[i]);
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// Kill with the frame on the wire, its /S/ offset cycles from the expiry tick
task automatic dr7_wire_round(toe_session s, int ticks, int offset);
  yl_strat_request arm;
  yl_strat_request commit;
  int              index;
  int              mark;
  int              events_from;
  int              disarms_from;
  int              aborted_from;
  longint          expiry;
  longint          commit_at;
  longint          arm_at;
  longint          frame_start;
  longint          last_word;
  longint          frame_end;
  bit [31:0]       una;
  bit [31:0]       nxt;
  bit [31:0]       rcv;
  bit              completed;

  rtx_hold_peer(s);
  mark         = wire_frames.size();
  events_from  = event_codes.size();
  disarms_from = rtx_disarm_cycles.size();
  aborted_from = env.tx.aborted;
  rtx_send_lone(s, 64, index);
  if (index < 0) return;
  una    = s.snd_una;
  nxt    = s.commit_tail;
  rcv    = s.rcv_nxt;
  expiry = tick_after(wire_ends[index], ticks);
  s.expect_rst = 1;
  s.expect_event(EVT_RESET, 0, expiry);
  completed = offset + 1 + int'((54 + 4 * s.vlan_en + env.templates[0].length - 1) / 8) < 0;

  // Commit so that /S/ lands offset cycles from the expiry on the reserved idle port
  commit_at = expiry + offset - 2;
  arm_at    = commit_at - 12;
  arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, arm_at);
  void'(spec_bind_all(s.index, env.templates[0], arm_at + STRAT_RSP_LATENCY + 1));
  commit = env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, commit_at);
  env.strat_wait(commit);
  if (!arm.accepted || !commit.accepted)
    env.error($sformatf("offset %0d: ARM answered %0b/%0d, COMMIT %0b/%0d", offset, arm.accepted, arm.reason,
                        commit.accepted, commit.reason));
  if (!completed) env.spec_kill(s, expiry, expiry + DR7_KILL_REACH);
  spec_wait_start();
  if (env.lane_spec == null) begin
    env.error($sformatf("offset %0d: the speculative frame did not start", offset));
  end else begin
    frame_start = env.lane_spec.start_cycle;
    last_word   = frame_start + 1 + (54 + 4 * s.vlan_en + env.templates[0].length - 1) / 8;
    while (env.lane_spec != null) @(posedge env.misc.clk);
    frame_end = env.spec_end_cycle;
    env.note($sformatf("  offset %0d: /S/ %0d, expiry %0d, frame ends %0d, last payload word due %0d", offset,
                       frame_start, expiry, frame_end, last_word));
    if (frame_start >= expiry) env.error($sformatf("offset %0d: /S/ in cycle %0d, not before the expiry", offset,
                                                   frame_start));

    // Check that a frame past its commit point completed, and that any other ended with /E/ in time
    if (completed) begin
      if (env.tx.aborted != aborted_from)
        env.error($sformatf("offset %0d: the frame passed its commit point before the expiry and was aborted",
                            offset));
    end else if (env.tx.aborted != aborted_from + 1) begin
      env.error($sformatf("offset %0d: the frame on the wire was not aborted with /E/", offset));
    end else if (frame_end <= expiry || frame_end > last_word || frame_end > expiry + DR7_KILL_REACH + 1) begin
      env.error($sformatf("offset %0d: abort word in cycle %0d, expiry %0d, last payload word %0d", offset,
                          frame_end, expiry, last_word));
    end
  end
  dr7_check_kill(s, mark, events_from, disarms_from, una, nxt, rcv, expiry, expiry + DR7_KILL_REACH + 4,
                 completed);
  env.wait_quiet();
  spec_reopen(s);
endtask

task automatic retry_limit_on_wire();
  int unsigned picked[$];
  toe_session  s;
  int          ticks;
  int          offsets[5] = '{-2, -6, -10, -16, -50};

  rtx_start_monitors();
  rtx_timers(3, 12, 0);
  spec_open(2, picked, 1);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, 256, 2));

  phase("calibrate the expiry of a lone segment at RETRY_LIMIT 0");
  dr7_calibrate(s, ticks);

  foreach (offsets[i]) begin
    phase($sformatf("retry limit with the frame on the wire, /S/ %0d cycles from the expiry tick", offsets[i]));
    dr7_wire_round(s, ticks, offsets[i]);
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// Window probe after the FIN

// Peer window of the probing session, the template its ARM is refused for, the order of the other
// session that keeps the port busy, and the peer's in-order segment
localparam int FIN_PROBE_WINDOW = 128;
localparam int FIN_PROBE_TEMPLATE = 200;
localparam int FIN_PROBE_ORDER = 1460;
localparam int FIN_PROBE_DATA = 600;

// At RTO_MAX 2 the probe period is shorter than the time from the decision of a full-size frame to the
// FIN behind it, so an expiry always falls in between and leaves a probe owed at the FIN. A shorter order
// lets the probe ahead of its frame leave first, and the next expiry can then come after the FIN with no
// probe owed.
localparam int FIN_PROBE_SHORT_ORDER = 1000;

// A probe expiry on tick n reaches the session state in n + 2 and is applied in n + 4 at the earliest,
// or after the event of a header of its session that waits by then. The FIN's note comes with its
// tx_end, 7 cycles after its /S/, and is applied in the next cycle. The header of the peer's segment is
// passed on 72 cycles before the segment's last FCS byte, and its event 4 cycles after that byte.
// The expiry that matters is the first one after the last probe sent ahead of the FIN. A probe it
// raised before the CLOSE and that has not started is withdrawn once the FIN takes the control kind,
// so it is still owed at the FIN's note. A trial reaches the case when, with FIN_PROBE_MARGIN cycles
// to spare at each step, that expiry is applied before the header, and the header waits at the note.
localparam int FIN_PROBE_APPLIED = 4;
localparam int FIN_PROBE_NOTE = 8;
localparam int FIN_PROBE_HEADER = 72;
localparam int FIN_PROBE_EVENT = 4;
localparam int FIN_PROBE_MARGIN = 4;

// Trials of the sweep that must reach the case, and that must have no probe owed before an expiry
// after the FIN
localparam int FIN_PROBE_MIN_REACHED = 40;
localparam int FIN_PROBE_MIN_AFTER = 16;

// One trial on session s, ESTABLISHED with nothing outstanding. An ARM refused for the window starts the
// probes, which the peer answers with the same window. The order of length bytes of session other is
// queued so that its frame starts order_delay cycles later and is on the wire at a probe expiry tick,
// and s closes once that frame has started, so that its FIN waits behind it. fin_delay is the estimate
// of the FIN's /S/ from the /S/ of the long frame. The expiry tick is aimed at lead cycles from the
// FIN's /S/, and the peer's segment ends offset cycles from it. No probe of s may start after its FIN.
// The delays measured are returned, with the aimed tick, the expiry that matters and the segment's end
// counted from the FIN, reached set when the trial reached the case, and after_close when that expiry
// also came after the CLOSE.
task automatic fin_probe_trial(toe_session s, toe_session other, int unsigned length, int lead, int offset,
                               int latency, int order_delay, int fin_delay, output int measured_order,
                               output int measured_fin, output int aimed_lead, output int pending_lead,
                               output int achieved_offset, output bit reached, output bit after_close,
                               output int late_probes);
  yl_strat_request arm;
  yl_rx_item       item;
  yl_frame         f;
  longint          probes[$];
  longint          period;
  longint          expiry;
  longint          queued;
  longint          long_start;
  longint          closed;
  longint          handed;
  longint          fin_start;
  longint          c;
  longint          from;
  longint          last_early;
  longint          pending;
  bit [31:0]       una;
  bit [31:0]       fin_seq;
  string           key;
  string           tag;
  string           seen;
  int              mark;
  int              scan;
  int              fin;
  int              early;

  measured_order  = -1;
  measured_fin    = -1;
  aimed_lead      = 0;
  pending_lead    = 0;
  achieved_offset = 0;
  reached         = 0;
  after_close     = 0;
  late_probes     = 0;
  key       = session_key(s);
  una       = s.snd_una;
  fin_seq   = s.commit_tail;
  mark      = wire_frames.size();
  if (s.snd_una != s.snd_nxt || s.commit_tail != s.snd_nxt) begin
    send_fail($sformatf("session %0d has data outstanding or unsent before the trial", s.index));
    return;
  end

  // Refuse an ARM for the window and take two probes
  spec_arm(s, 0, arm);
  if (arm.accepted || arm.reason != REFUSE_WINDOW) begin
    send_fail($sformatf("session %0d: ARM of a %0d-byte template at a %0d-byte window %0s, expected REFUSE_WINDOW",
                        s.index, FIN_PROBE_TEMPLATE, FIN_PROBE_WINDOW,
                        arm.accepted ? "accepted" : refuse_name(arm.reason)));
    return;
  end
  scan = mark;
  while (probes.size() < 2) begin
    int index;
    next_wire_frame(s, scan, (env.globals.rto_max + 2) * tick_period, index);
    if (index < 0) begin
      send_fail($sformatf("session %0d: %0d window probes after the ARM refusal", s.index, probes.size()));
      return;
    end
    scan = index + 1;
    if (probe_frame(s, wire_frames[index])) probes.push_back(wire_starts[index]);
  end
  period = tick_at_or_before(probes[1]) - tick_at_or_before(probes[0]);
  if (period != env.globals.rto_max * tick_period) begin
    send_fail($sformatf("session %0d: probes at cycles %0d and %0d are %0d cycles of ticks apart, RTO_MAX %0d",
                        s.index, probes[0], probes[1], period, env.globals.rto_max));
    return;
  end

  // Aim a probe expiry tick at lead cycles from the FIN and queue the long order
  expiry = tick_at_or_before(probes[1]) + period;
  while (expiry - lead - fin_delay - order_delay < now_cycle() + 2) expiry += period;
  wait_until(expiry - lead - fin_delay - order_delay);
  queued = now_cycle();
  env.queue_order(other.index, length);
  send_next_long_start(3000, long_start);
  if (long_start < 0) begin
    send_fail($sformatf("session %0d: no frame of session %0d's order", s.index, other.index));
    return;
  end
  measured_order = int'(long_start - queued);

  // Close behind the long frame, and send the peer's segment
  env.close_session(s);
  closed = now_cycle();
  do spec_edge(handed); while (handed < long_start + fin_delay + offset - latency);
  item = hold_peer_data(s, FIN_PROBE_DATA);

  // Wait for the FIN
  fin  = -1;
  from = now_cycle();
  while (fin < 0 && now_cycle() - from < 3000) begin
    for (int i = mark; i < wire_frames.size() && fin < 0; i++)
      if (wire_keys[i] == key && wire_frames[i].flags[0]) fin = i;
    if (fin < 0) @(posedge env.misc.clk);
  end
  rtx_wait_fcs(item);
  c = item.fcs_cycle;
  if (fin < 0) begin
    send_fail($sformatf("session %0d: no FIN within 3000 cycles of the CLOSE", s.index));
    return;
  end
  f = wire_frames[fin];
  fin_start       = wire_starts[fin];
  measured_fin    = int'(fin_start - long_start);
  aimed_lead      = int'(expiry - fin_start);
  achieved_offset = int'(c - fin_start);
  tag = $sformatf("session %0d, aimed expiry tick FIN %s %0d, peer segment ends FIN %s %0d (FIN /S/ %0d)", s.index,
                  (aimed_lead < 0) ? "-" : "+", (aimed_lead < 0) ? -aimed_lead : aimed_lead,
                  (achieved_offset < 0) ? "-" : "+", (achieved_offset < 0) ? -achieved_offset : achieved_offset,
                  fin_start);
  if (f.flags != (TCP_FIN | TCP_ACK) || f.seq != fin_seq || f.payload.size() != 0)
    send_fail($sformatf("%s: %s as the FIN, expected FIN and ACK at the commit tail %08x", tag, f.describe(),
                        fin_seq));

  // Let the session close, then walk its frames since the ARM
  env.wait_quiet();
  early      = 0;
  last_early = probes[1];
  seen       = "";
  for (int i = mark; i < wire_frames.size(); i++) begin
    yl_frame g;
    if (wire_keys[i] != key) continue;
    g = wire_frames[i];
    if (!probe_below(g, una)) continue;
    seen = {seen, $sformatf(" %0d", wire_starts[i])};
    if (wire_starts[i] > fin_start) begin
      late_probes++;
      send_fail($sformatf("%s: window probe %s with /S/ in cycle %0d, %0d cycles after the FIN", tag, g.describe(),
                          wire_starts[i], wire_starts[i] - fin_start));
    end else begin
      early++;
      last_early = wire_starts[i];
      if ((expiry - tick_at_or_before(wire_starts[i])) % period != 0)
        send_fail($sformatf("%s: window probe with /S/ in cycle %0d follows no expiry tick of the period from %0d",
                            tag, wire_starts[i], expiry));
    end
  end

  // Place the trial against the case
  pending      = tick_at_or_before(last_early) + period;
  pending_lead = int'(pending - fin_start);
  reached      = pending + FIN_PROBE_APPLIED + FIN_PROBE_MARGIN <= c - FIN_PROBE_HEADER &&
                 c - FIN_PROBE_HEADER + FIN_PROBE_MARGIN <= fin_start + FIN_PROBE_NOTE &&
                 fin_start + FIN_PROBE_NOTE + FIN_PROBE_MARGIN <= c + FIN_PROBE_EVENT;
  after_close  = reached && closed + FIN_PROBE_MARGIN <= pending;
  env.note($sformatf("  %s: CLOSE answered in %0d, first expiry after the last probe in %0d (FIN %s %0d), %0d probes before the FIN, %0d after it%s, %s",
                     tag, closed, pending, (pending_lead < 0) ? "-" : "+",
                     (pending_lead < 0) ? -pending_lead : pending_lead, early, late_probes,
                     (seen == "") ? string'("") : {" (/S/", seen, ")"},
                     !reached ? string'("case not reached") :
                     after_close ? string'("case reached, expiry after the CLOSE") : string'("case reached")));
endtask

task automatic no_probe_after_fin();
  int unsigned picked[$];
  toe_session  s;
  toe_session  other;
  yl_rx_item   item;
  longint      handed;
  int          latency;
  int          length;
  int          order_delay;
  int          fin_delay;
  int          measured_order;
  int          measured_fin;
  int          aimed_lead;
  int          pending_lead;
  int          achieved_offset;
  int          late_probes;
  bit          reached;
  bit          after_close;
  int          trials;
  int          reached_count;
  int          after_close_count;
  int          failing;
  int          reached_failing;
  int          aimed_after;
  int          pending_after;
  int          before_fin;
  int          row_lengths[11] = '{FIN_PROBE_ORDER, FIN_PROBE_ORDER, FIN_PROBE_ORDER, FIN_PROBE_ORDER, FIN_PROBE_ORDER,
                                   FIN_PROBE_ORDER, FIN_PROBE_ORDER, FIN_PROBE_ORDER, FIN_PROBE_SHORT_ORDER,
                                   FIN_PROBE_SHORT_ORDER, FIN_PROBE_SHORT_ORDER};
  int          row_leads[11] = '{-150, -110, -70, -40, -20, -8, 4, 24, -60, 12, 40};
  int          offsets[16] = '{-24, -8, 0, 6, 10, 14, 20, 28, 36, 44, 52, 60, 68, 74, 80, 90};
  string       failed_at;

  rtx_start_monitors();
  env.throttle_rx           = 0;
  env.payload.ready_percent = 100;
  env.orders.gap_percent    = 0;
  rtx_timers(2, 2, 4);
  env.globals.time_wait = 2;
  env.write_reg(REG_TIME_WAIT, 2);
  picked = '{0, 1};
  s      = env.sessions[0];
  other  = env.sessions[1];
  s.peer_window = FIN_PROBE_WINDOW;
  phase($sformatf("open sessions %0d and %0d, session %0d's peer offers a %0d-byte window", s.index, other.index,
                  s.index, FIN_PROBE_WINDOW));
  send_open(picked);
  env.write_template(spec_template(0, FIN_PROBE_TEMPLATE, 1));

  phase("calibrate the receive driver for the peer's segment");
  spec_edge(handed);
  item = hold_peer_data(s, FIN_PROBE_DATA);
  hold_rx_latency(item, handed, latency);
  env.wait_quiet();

  // Sweep the expiry tick and the end of the peer's segment around the FIN
  trials            = 0;
  reached_count     = 0;
  after_close_count = 0;
  failing           = 0;
  reached_failing   = 0;
  aimed_after       = 0;
  pending_after     = 0;
  before_fin        = 0;
  failed_at         = "";
  length            = 0;
  foreach (row_leads[i]) begin

    // Measure where the long frame and the FIN start, with the segment ending ahead of the FIN
    if (row_lengths[i] != length) begin
      length = row_lengths[i];
      phase($sformatf("calibration trial with a %0d-byte order", length));
      if (trials != 0) spec_reopen(s);
      order_delay = length / 8 + 20;
      fin_delay   = (length + 70) / 8;
      fin_probe_trial(s, other, length, -90, -40, latency, order_delay, fin_delay, measured_order, measured_fin,
                      aimed_lead, pending_lead, achieved_offset, reached, after_close, late_probes);
      if (measured_order < 0 || measured_fin < 0) return;
      order_delay = measured_order;
      fin_delay   = measured_fin;
      env.note($sformatf("  the frame of the %0d-byte order starts %0d cycles after the order is queued, and the FIN %0d cycles after it",
                         length, order_delay, fin_delay));
    end

    foreach (offsets[j]) begin
      spec_reopen(s);
      trials++;
      phase($sformatf("trial %0d of %0d: %0d-byte order, expiry tick aimed %0d cycles and end of the peer's segment %0d cycles from the FIN",
                      trials, $size(row_leads) * $size(offsets), length, row_leads[i], offsets[j]));
      fin_probe_trial(s, other, length, row_leads[i], offsets[j], latency, order_delay, fin_delay, measured_order,
                      measured_fin, aimed_lead, pending_lead, achieved_offset, reached, after_close, late_probes);
      if (measured_fin < 0) continue;
      if (reached) reached_count++;
      if (after_close) after_close_count++;
      if (aimed_lead > 0) aimed_after++;
      if (pending_lead > 0) pending_after++;
      if (achieved_offset < 0) before_fin++;
      if (late_probes != 0) begin
        failing++;
        if (reached) reached_failing++;
        failed_at = {failed_at, $sformatf(" (%0d, %0d, %0d)", length, pending_lead, achieved_offset)};
      end
    end
  end

  // Report the sweep, which must reach the case often enough and have expiries after the FIN
  env.note($sformatf("%0d trials, %0d with the aimed expiry tick after the FIN's /S/, %0d with the expiry that matters after it (at least %0d required), %0d with the peer's segment ending before it",
                     trials, aimed_after, pending_after, FIN_PROBE_MIN_AFTER, before_fin));
  env.note($sformatf("%0d trials reached the case (expiry applied before the FIN's note, note held back by the peer's segment), at least %0d required, %0d of them with the expiry after the CLOSE",
                     reached_count, FIN_PROBE_MIN_REACHED, after_close_count));
  env.note($sformatf("%0d trials sent a window probe after the FIN, %0d of them reached the case%s", failing,
                     reached_failing, (failed_at == "") ? string'("") :
                     {"; (order bytes, expiry that matters, segment end) from the FIN:", failed_at}));
  if (reached_count < FIN_PROBE_MIN_REACHED)
    send_fail($sformatf("only %0d trials reached the case, at least %0d required", reached_count,
                        FIN_PROBE_MIN_REACHED));
  if (pending_after < FIN_PROBE_MIN_AFTER)
    send_fail($sformatf("only %0d trials had the expiry that matters after the FIN, at least %0d required",
                        pending_after, FIN_PROBE_MIN_AFTER));
  check_registers(picked);
  env.close_counters(counters);
endtask

// FIN resent behind the segments of its go-back

// An expiry's RETRANSMIT event leaves an idle event port within this many cycles of its tick
localparam int RTX_EVENT_REACH = 16;

// A FIN that started this many cycles before an expiry tick has been sent for that expiry. One that
// started closer to the tick may or may not be in the go-back.
localparam int RTX_FIN_SENT_LEAD = 64;

// Ticks within which the go-backs of two sessions with up to 4 KiB outstanding each have ended
localparam int RTX_GO_BACK_TICKS = 24;

// First beat of the directed case's first packet, in cycles after a tick, and its packets in order
localparam int RTX_CASE_FIRST_BEAT = 52;
localparam int RTX_CASE_SESSIONS[4] = '{1, 0, 1, 0};
localparam int RTX_CASE_LENGTHS[4] = '{1460, 786, 1460, 922};

// Trials of the random variant
localparam int RTX_FIN_TRIALS = 60;

// First beats taken on the order port, with their sessions
longint      rtx_first_beats[$];
int unsigned rtx_first_beat_sessions[$];
bit          rtx_beat_monitor_on;

task automatic rtx_start_beat_monitor();
  if (rtx_beat_monitor_on) return;
  rtx_beat_monitor_on = 1;
  fork
    rtx_beat_monitor();
  join_none
endtask

task automatic rtx_beat_monitor();
  bit in_packet;
  in_packet = 0;
  forever begin
    @(posedge env.misc.clk);
    if (env.orders.vif.tvalid && env.orders.vif.tready) begin
      if (!in_packet) begin
        rtx_first_beats.push_back(now_cycle() - 1);
        rtx_first_beat_sessions.push_back(env.orders.vif.tdest);
      end
      in_packet = !env.orders.vif.tlast;
    end
  end
endtask

// Open a session with the test as its peer, which then stays silent
task automatic rtx_open_silent(toe_session s, int unsigned mss);
  s.vlan_en  = 0;
  s.mss      = 16'(mss);
  s.peer_mss = 1460;
  s.iss      = $urandom;
  own_open(s);
endtask

// ABORT a session opened by rtx_open_silent and hand it back to the environment model
task automatic rtx_abort_silent(toe_session s);
  int     rst;
  int     mark;
  longint start;
  mark = wire_frames.size();
  env.abort_session(s);
  rtx_wait_kill_rst(s, mark, 2000, rst);

  // Keep the model off the RST until its own transmit monitor has passed it
  start = now_cycle();
  while (rst >= 0 && env.lane_end < wire_starts[rst] && now_cycle() - start < 100) @(posedge env.misc.clk);
  env.own_checks[s.index] = 0;
  rtx_settle_killed(s);
  s.rtx_allowance = s.rtx_events;
endtask

// Take one frame of a session as a first send: the next committed segment, whole, or the FIN once every
// segment has been sent
function void rtx_first_send(toe_session s, int index, bit closed, string tag, inout int sent,
                             inout longint fin_first);
  yl_frame f;
  f = wire_frames[index];
  if (f.flags == (TCP_ACK | TCP_PSH) && sent < s.segments.size() && f.seq == s.segments[sent].seq &&
      f.payload == s.segments[sent].data) begin
    sent++;
  end else if (closed && f.flags == (TCP_FIN | TCP_ACK) && f.payload.size() == 0 && f.seq == s.commit_tail &&
               fin_first < 0 && sent == s.segments.size()) begin
    fin_first = wire_starts[index];
  end else begin
    env.error($sformatf("%s: %s at cycle %0d is neither a resend of the running go-back nor a first send (%0d of %0d segments sent, FIN %s)",
                        tag, f.describe(), wire_starts[index], sent, s.segments.size(),
                        !closed ? string'("not due") : (fin_first < 0) ? string'("not sent") :
                        $sformatf("sent at %0d", fin_first)));
  end
endfunction

// Frames of a session from wire index from up to cycle stop_cycle, split into go-backs at the expiry ticks
// of its RETRANSMIT events. A go-back resends the segments sent before its expiry, whole and in order,
// followed by the FIN once if the FIN had been sent. A FIN resend ahead of any of those segments is an
// error, and so is a missing FIN where the FIN started RTX_FIN_SENT_LEAD cycles or more before the
// expiry. A go-back whose expiry is less than settle cycles before stop_cycle may still run and is checked
// only up to stop_cycle. Returns the go-backs, those that owed the FIN, and those whose FIN left early.
function void rtx_check_go_backs(toe_session s, int from, int events_from, bit closed, longint stop_cycle,
                                 longint settle, string tag, bit show, output int backs, output int owed,
                                 output int early);
  string  key;
  longint expiries[$];
  int     frames[$];
  int     next;
  int     sent;
  longint fin_first;

  key   = session_key(s);
  backs = 0;
  owed  = 0;
  early = 0;

  // Expiry ticks of the RETRANSMIT events
  for (int i = events_from; i < event_codes.size(); i++) begin
    longint tick;
    if (event_sessions[i] != s.index || event_codes[i] != EVT_RETRANSMIT) continue;
    tick = tick_at_or_before(event_cycles[i]);
    if (event_counts[i] != 1 || event_cycles[i] - tick > RTX_EVENT_REACH)
      env.error($sformatf("%s: RETRANSMIT event with count %0d at cycle %0d, %0d cycles after the tick at %0d", tag,
                          event_counts[i], event_cycles[i], event_cycles[i] - tick, tick));
    if (tick < stop_cycle) expiries.push_back(tick);
  end
  backs = expiries.size();

  // Frames of the session, each with the right ACK field
  for (int i = from; i < wire_frames.size(); i++) begin
    if (wire_keys[i] != key || wire_starts[i] >= stop_cycle) continue;
    frames.push_back(i);
    if (wire_frames[i].ack != s.rcv_nxt)
      env.error($sformatf("%s: %s at cycle %0d, expected ACK %08x", tag, wire_frames[i].describe(), wire_starts[i],
                          s.rcv_nxt));
  end

  // Take the first sends up to the first expiry
  next      = 0;
  sent      = 0;
  fin_first = -1;
  while (next < frames.size() && (expiries.size() == 0 || wire_starts[frames[next]] < expiries[0])) begin
    rtx_first_send(s, frames[next], closed, tag, sent, fin_first);
    next++;
  end
  if (show)
    env.note($sformatf("  %s: %0d segments and %0s sent before the first expiry, FIN at %08x", tag, sent,
                       (fin_first < 0) ? string'("no FIN") : $sformatf("the FIN at %0d", fin_first), s.commit_tail));

  // Check each go-back up to the next expiry
  foreach (expiries[e]) begin
    longint stop;
    int     outstanding;
    int     resent;
    bit     fin_owed;
    bit     fin_done;
    bit     fin_early;
    bit     whole;
    string  seen;

    stop        = (e + 1 < expiries.size()) ? expiries[e+1] : stop_cycle;
    outstanding = sent;
    fin_owed    = closed && fin_first >= 0 && fin_first + RTX_FIN_SENT_LEAD <= expiries[e];
    resent      = 0;
    fin_done    = 0;
    fin_early   = 0;
    seen        = "";
    for (; next < frames.size() && wire_starts[frames[next]] < stop; next++) begin
      yl_frame f;
      int      w;
      w = frames[next];
      f = wire_frames[w];
      if (f.flags == (TCP_ACK | TCP_PSH) && resent < outstanding && f.seq == s.segments[resent].seq &&
          f.payload == s.segments[resent].data) begin
        seen = {seen, $sformatf(" %08x@%0d", f.seq, wire_starts[w])};
        resent++;
      end else if (closed && f.flags == (TCP_FIN | TCP_ACK) && f.payload.size() == 0 && f.seq == s.commit_tail &&
                   fin_first >= 0) begin
        seen = {seen, $sformatf(" FIN@%0d", wire_starts[w])};
        if (resent < outstanding && !fin_early) begin
          fin_early = 1;
          env.error($sformatf("%s: go-back of the expiry tick %0d resent the FIN at cycle %0d after only %0d of its %0d segments (next %08x)",
                              tag, expiries[e], wire_starts[w], resent, outstanding, s.segments[resent].seq));
        end
        if (fin_done)
          env.error($sformatf("%s: go-back of the expiry tick %0d resent the FIN again at cycle %0d", tag, expiries[e],
                              wire_starts[w]));
        fin_done = 1;
      end else begin
        rtx_first_send(s, w, closed, tag, sent, fin_first);
      end
    end

    // Check the go-back's end unless stop_cycle cut it short
    whole = e + 1 < expiries.size() || expiries[e] + settle <= stop_cycle;
    if (whole && resent != outstanding)
      env.error($sformatf("%s: go-back of the expiry tick %0d resent %0d of its %0d segments", tag, expiries[e], resent,
                          outstanding));
    if (whole && fin_owed && !fin_done)
      env.error($sformatf("%s: go-back of the expiry tick %0d did not resend the FIN sent at cycle %0d", tag,
                          expiries[e], fin_first));
    if (fin_owed && whole) owed++;
    if (fin_early) early++;
    if (show)
      env.note($sformatf("  %s: expiry tick %0d, resends%s%s", tag, expiries[e], (seen == "") ? string'(" none") : seen,
                         whole ? string'("") : string'(" (cut short)")));
  end
endfunction

// Sessions 1 and 0 send interleaved packets to a silent peer, and session 0 closes behind its second.
// Session 1 expires a tick or two ahead of session 0, so the go-back of session 0 waits behind that of
// session 1 at each of three expiries.
task automatic fin_after_go_back();
  toe_session closing;
  toe_session other;
  int         mark;
  int         events_from;
  int         beats_from;
  int         backs[2];
  int         owed[2];
  int         early[2];
  longint     base_tick;
  longint     limit;
  longint     close_done;
  longint     stop_cycle;
  string      line;

  rtx_start_monitors();
  rtx_start_beat_monitor();
  if (tick_period != 64) env.error($sformatf("the case is set for a tick every 64 cycles, not %0d", tick_period));
  env.orders.gap_percent = 0;
  rtx_timers(30, 60, 10);
  closing = env.sessions[0];
  other   = env.sessions[1];

  phase("open sessions 0 and 1 with an effective MSS of 1460, the test as their peer");
  rtx_open_silent(other, 1460);
  rtx_open_silent(closing, 1460);
  env.wait_cycles(2 * tick_period);

  // Queue the four packets back to back, the first beat RTX_CASE_FIRST_BEAT cycles after a tick
  phase("packets of sessions 1 and 0 interleaved to a silent peer, CLOSE of session 0 after its second");
  base_tick = tick_after(now_cycle(), 1);
  wait_until(base_tick + RTX_CASE_FIRST_BEAT);
  mark        = wire_frames.size();
  events_from = event_codes.size();
  beats_from  = rtx_first_beats.size();
  for (int i = 0; i < $size(RTX_CASE_LENGTHS); i++) env.queue_order(RTX_CASE_SESSIONS[i], RTX_CASE_LENGTHS[i]);
  while (closing.queued_bytes != 0) @(posedge env.misc.clk);
  env.axil.max_delay     = 0;
  env.axil.ready_percent = 100;
  env.close_session(closing);
  close_done = now_cycle();
  line = "";
  for (int i = beats_from; i < rtx_first_beats.size(); i++)
    line = {line, $sformatf(" session %0d at +%0d,", rtx_first_beat_sessions[i], rtx_first_beats[i] - base_tick)};
  env.note($sformatf("  tick at %0d, first beats:%s CLOSE answered at +%0d", base_tick, line, close_done - base_tick));
  if (closing.segments.size() != 2 || other.segments.size() != 2)
    env.error($sformatf("sessions 0 and 1 committed %0d and %0d packets, expected 2 each", closing.segments.size(),
                        other.segments.size()));

  // Let session 0 expire three times, with the go-back of session 1 ahead of each
  phase("expiries of both sessions");
  limit = now_cycle() + (env.globals.rto_init + 2 * env.globals.rto_max + 8) * tick_period;
  while (count_events(closing.index, EVT_RETRANSMIT, events_from) < 3 && now_cycle() < limit)
    @(posedge env.misc.clk);
  wait_until(now_cycle() + RTX_GO_BACK_TICKS * tick_period);
  stop_cycle = now_cycle();
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] inside {session_key(closing), session_key(other)})
      env.note($sformatf("  +%0d %s", wire_starts[i] - base_tick, wire_frames[i].describe()));
  rtx_check_go_backs(other, mark, events_from, 0, stop_cycle, RTX_GO_BACK_TICKS * tick_period, "session 1", 1,
                     backs[1], owed[1], early[1]);
  rtx_check_go_backs(closing, mark, events_from, 1, stop_cycle, RTX_GO_BACK_TICKS * tick_period, "session 0", 1,
                     backs[0], owed[0], early[0]);
  env.note($sformatf("session 0: %0d go-backs, %0d owed the FIN, %0d resent it early; session 1: %0d go-backs", backs[0],
                     owed[0], early[0], backs[1]));
  if (owed[0] < 3 || backs[1] < 3)
    env.error($sformatf("%0d go-backs of session 0 owed the FIN and session 1 had %0d, expected 3 each", owed[0],
                        backs[1]));

  phase("abort both sessions");
  rtx_abort_silent(closing);
  rtx_abort_silent(other);
  env.wait_quiet();
  env.close_counters(counters);
endtask

// Expiry tick of a session's first RETRANSMIT event from index events_from on, and the start of its last
// frame from wire index from on that starts after that tick and before stop_cycle, each -1 where there is none
function void rtx_first_go_back(toe_session s, int from, int events_from, longint stop_cycle, output longint tick,
                                output longint last);
  longint raised;
  raised = first_event_cycle(s.index, EVT_RETRANSMIT, events_from);
  tick   = (raised < 0) ? -1 : tick_at_or_before(raised);
  last   = -1;
  if (tick < 0) return;
  for (int i = from; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_starts[i] >= tick && wire_starts[i] < stop_cycle) last = wire_starts[i];
endfunction

// Lengths of count packets of at most an MSS that a bank takes one after another with nothing
// acknowledged. Before each packet the bank must still hold a whole MSS past the 16-byte line of the head.
function void rtx_fin_lengths(int unsigned count, int unsigned mss, output int unsigned lengths[$]);
  int unsigned budget;
  budget = 4096 - 16 - mss;
  lengths.delete();
  for (int i = 0; i < count; i++) begin
    int unsigned most;
    most = mss;
    if (i + 1 < count && budget / (count - 1 - i) < most) most = budget / (count - 1 - i);
    lengths.push_back($urandom_range(most, (most < 64) ? most : 64));
    if (i + 1 < count) budget -= lengths[i];
  end
endfunction

// One trial with two silent sessions. Session a commits 4 to 6 packets and session b 1 to 4, interleaved
// with random gaps from a random tick phase on. Session a closes some cycles after its last packet, and
// session b does in a third of the trials. Both are left to expire, and their go-backs are checked.
// Returns the go-backs that owed a FIN, those that resent it early, and whether either session expired
// while the other's first go-back ran.
task automatic rtx_fin_trial(int trial, output int owed, output int early, output bit overlap);
  int unsigned picked[$];
  toe_session  a;
  toe_session  b;
  int unsigned a_lengths[$];
  int unsigned b_lengths[$];
  int unsigned owners[$];
  int unsigned lengths[$];
  int unsigned a_close;
  int unsigned b_close;
  bit          b_closes;
  bit          a_queued;
  bit          b_queued;
  int          a_last;
  int          b_last;
  int          mark;
  int          events_from;
  int          backs[2];
  int          counts[2];
  int          late[2];
  longint      limit;
  longint      both_seen;
  longint      stop_cycle;
  longint      ticks[2];
  longint      lasts[2];
  string       tags[2];

  void'(pick_sessions(2, picked));
  a = env.sessions[picked[0]];
  b = env.sessions[picked[1]];
  rtx_open_silent(a, $urandom_range(1460, 536));
  rtx_open_silent(b, 1460);
  rtx_fin_lengths($urandom_range(6, 4), a.eff_mss, a_lengths);
  rtx_fin_lengths($urandom_range(4, 1), b.eff_mss, b_lengths);

  // Interleave the packets, a random draw at each step
  begin
    int next_a;
    int next_b;
    next_a = 0;
    next_b = 0;
    while (next_a < a_lengths.size() || next_b < b_lengths.size()) begin
      if (next_b == b_lengths.size() ||
          next_a < a_lengths.size() && $urandom_range(a_lengths.size() + b_lengths.size() - 1) < a_lengths.size()) begin
        owners.push_back(a.index);
        lengths.push_back(a_lengths[next_a++]);
      end else begin
        owners.push_back(b.index);
        lengths.push_back(b_lengths[next_b++]);
      end
    end
  end
  foreach (owners[i]) begin
    if (owners[i] == a.index) a_last = i;
    else b_last = i;
  end
  a_close  = $urandom_range(300);
  b_close  = $urandom_range(300);
  b_closes = $urandom_range(2) == 0;
  tags[0]  = $sformatf("trial %0d, session %0d", trial, a.index);
  tags[1]  = $sformatf("trial %0d, session %0d", trial, b.index);
  phase($sformatf("trial %0d: session %0d sends %0d packets (MSS %0d) and closes %0d cycles after the last, session %0d sends %0d%s",
                  trial, a.index, a_lengths.size(), a.eff_mss, a_close, b.index, b_lengths.size(),
                  b_closes ? $sformatf(" and closes %0d cycles after the last", b_close) : string'("")));

  // Send the packets from a random tick phase, and close alongside
  wait_until(tick_after(now_cycle(), 1) + $urandom_range(tick_period - 1));
  mark        = wire_frames.size();
  events_from = event_codes.size();
  a_queued    = 0;
  b_queued    = 0;
  fork
    begin
      foreach (owners[i]) begin
        env.wait_cycles(($urandom_range(3) == 0) ? $urandom_range(3 * tick_period) : $urandom_range(40));
        env.queue_order(owners[i], lengths[i]);
        while (env.orders.pending.num() != 0 || env.orders.busy) @(posedge env.misc.clk);
        if (i == a_last) a_queued = 1;
        if (i == b_last) b_queued = 1;
      end
    end
    begin
      while (!a_queued || a.queued_bytes != 0) @(posedge env.misc.clk);
      env.wait_cycles(a_close);
      env.close_session(a);
    end
    begin
      while (!b_queued || b.queued_bytes != 0) @(posedge env.misc.clk);
      env.wait_cycles(b_close);
      if (b_closes) env.close_session(b);
    end
  join
  if (a.segments.size() != a_lengths.size() || b.segments.size() != b_lengths.size())
    env.error($sformatf("trial %0d: %0d and %0d packets committed, %0d and %0d sent", trial, a.segments.size(),
                        b.segments.size(), a_lengths.size(), b_lengths.size()));

  // Wait for the first expiry of each session and the go-backs after the later one
  limit = now_cycle() + (env.globals.rto_init + 8) * tick_period;
  while ((first_event_cycle(a.index, EVT_RETRANSMIT, events_from) < 0 ||
          first_event_cycle(b.index, EVT_RETRANSMIT, events_from) < 0) && now_cycle() < limit)
    @(posedge env.misc.clk);
  both_seen = now_cycle();
  if (first_event_cycle(a.index, EVT_RETRANSMIT, events_from) < 0 ||
      first_event_cycle(b.index, EVT_RETRANSMIT, events_from) < 0)
    env.error($sformatf("trial %0d: no expiry of both sessions by cycle %0d", trial, limit));
  wait_until(tick_at_or_before(both_seen) + RTX_GO_BACK_TICKS * tick_period);
  stop_cycle = now_cycle();
  rtx_check_go_backs(a, mark, events_from, 1, stop_cycle, RTX_GO_BACK_TICKS * tick_period, tags[0], 1, backs[0],
                     counts[0], late[0]);
  rtx_check_go_backs(b, mark, events_from, b_closes, stop_cycle, RTX_GO_BACK_TICKS * tick_period, tags[1], 1,
                     backs[1], counts[1], late[1]);
  owed  = counts[0] + counts[1];
  early = late[0] + late[1];

  // Tell whether one session expired while the other's go-back ran
  rtx_first_go_back(a, mark, events_from, stop_cycle, ticks[0], lasts[0]);
  rtx_first_go_back(b, mark, events_from, stop_cycle, ticks[1], lasts[1]);
  overlap = ticks[0] >= 0 && ticks[1] >= 0 && (ticks[0] >= ticks[1] && ticks[0] < lasts[1] ||
                                               ticks[1] >= ticks[0] && ticks[1] < lasts[0]);
  if (overlap) env.note($sformatf("  trial %0d: one session expired while the other's go-back ran", trial));
  rtx_abort_silent(a);
  rtx_abort_silent(b);
  env.wait_quiet();
endtask

task automatic fin_after_go_back_random();
  int owed_trials;
  int early_trials;
  int owed_total;
  int overlaps;

  rtx_start_monitors();
  env.orders.gap_percent = 0;
  rtx_timers(30, 60, 10);
  owed_trials  = 0;
  early_trials = 0;
  owed_total   = 0;
  overlaps     = 0;
  for (int trial = 0; trial < RTX_FIN_TRIALS; trial++) begin
    int owed;
    int early;
    bit overlap;
    rtx_fin_trial(trial, owed, early, overlap);
    owed_total += owed;
    if (overlap) overlaps++;
    if (owed != 0) owed_trials++;
    if (early != 0) early_trials++;
  end
  env.note($sformatf("%0d of %0d trials had a go-back that owed the FIN (%0d go-backs in all), %0d resent a FIN early",
                     owed_trials, RTX_FIN_TRIALS, owed_total, early_trials));
  env.note($sformatf("%0d of %0d trials had one session expire while the other's go-back ran", overlaps,
                     RTX_FIN_TRIALS));
  if (owed_trials * 10 < RTX_FIN_TRIALS * 9)
    env.error($sformatf("only %0d of %0d trials had a go-back that owed the FIN", owed_trials, RTX_FIN_TRIALS));
  if (overlaps * 3 < RTX_FIN_TRIALS)
    env.error($sformatf("only %0d of %0d trials had one session expire while the other's go-back ran", overlaps,
                        RTX_FIN_TRIALS));
  env.close_counters(counters);
endtask
