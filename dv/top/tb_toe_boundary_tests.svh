// Interface boundary tests, methods of toe_test

task automatic run_boundary_test(string name, output bit found);
  found = 1;
  case (name)
    "kill_commit_point_abort":       kill_commit_point_abort();
    "kill_commit_point_retry_limit": kill_commit_point_retry_limit();
    "rst_commit_point_boundary":     rst_commit_point_boundary();
    "commit_at_reservation_lapse":   commit_at_reservation_lapse();
    "cancel_in_kill_cycle":          cancel_in_kill_cycle();
    "rto_tick_commit_point":         rto_tick_commit_point();
    "order_room_during_go_back":     order_room_during_go_back();
    default: found = 0;
  endcase
endtask

// Helpers

localparam int BND_TEMPLATE_BYTES = 256;

// Offsets reached by the trials of a test, each required once
int          bnd_reached[int];
int          bnd_want[$];

function void bnd_require(int wanted[$], string what);
  string missing;
  missing = "";
  foreach (wanted[i]) if (!bnd_reached.exists(wanted[i])) missing = {missing, $sformatf(" %0d", wanted[i])};
  if (missing != "") env.error($sformatf("%s never placed at offsets%s", what, missing));
  bnd_reached.delete();
endfunction

// Words from the /S/ word to the last payload word of the template on an untagged session
function int unsigned bnd_last_word(toe_session s);
  return 1 + (54 + 4 * s.vlan_en + env.templates[0].length - 1) / 8;
endfunction

// ARM, binds and COMMIT so that the last payload word is on the lane in cycle last_word, on an idle
// reserved port, where /S/ follows the COMMIT by 2 cycles
task automatic bnd_place_frame(toe_session s, longint last_word, output bit placed);
  yl_strat_request arm;
  yl_strat_request commit;
  longint          commit_at;
  longint          arm_at;
  commit_at = last_word - bnd_last_word(s) - 2;
  arm_at    = commit_at - 12;
  placed    = 0;
  if (arm_at < now_cycle() + 2) begin
    env.error($sformatf("the ARM for a last payload word in cycle %0d would be due in the past", last_word));
    return;
  end
  arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, arm_at);
  void'(spec_bind_all(s.index, env.templates[0], arm_at + STRAT_RSP_LATENCY + 1));
  commit = env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, commit_at);
  env.strat_wait(commit);
  if (!arm.accepted || !commit.accepted) begin
    env.error($sformatf("ARM answered %0b/%0d, COMMIT %0b/%0d", arm.accepted, arm.reason, commit.accepted,
                        commit.reason));
    return;
  end
  spec_wait_start();
  if (env.lane_spec == null) begin
    env.error("the speculative frame did not start");
    return;
  end
  if (env.lane_spec.last_word_cycle != last_word)
    env.error($sformatf("last payload word in cycle %0d, placed for %0d", env.lane_spec.last_word_cycle,
                        last_word));
  placed = 1;
endtask

// Wait for the end of the speculative frame on the lane, and tell whether it ended with /E/
task automatic bnd_frame_end(int unsigned aborted_from, output bit aborted, output longint end_cycle);
  while (env.lane_spec != null) @(posedge env.misc.clk);
  env.wait_cycles(2);
  aborted   = env.tx.aborted != aborted_from;
  end_cycle = env.spec_end_cycle;
endtask

// Wait until the model has taken every event of the session
task automatic bnd_settle_events(toe_session s);
  longint start;
  start = now_cycle();
  while (s.events.size() != 0 && now_cycle() - start < 3000) @(posedge env.misc.clk);
  env.wait_cycles(50);
endtask

// ARM of the killed session with its check cycle right after the commit point of a frame that
// completes. The check reads the session as ESTABLISHED only before the kill cycle, so an ARM checked
// in cycles p + 1 to k - 1 is accepted and then disarmed by the kill with strat_disarm_o in k + 1, and
// one checked in k or later is refused with REFUSE_NOT_ESTAB. The model does not decide it.
function yl_strat_request bnd_probe_arm(toe_session s, longint p, longint k, output longint disarm_at);
  yl_strat_request request;
  longint          check;
  check                 = p + 1;
  request               = new();
  request.op            = STRAT_ARM;
  request.session       = s.index;
  request.template_id   = 0;
  request.at            = check - 1;
  request.expect_accept = check < k;
  request.expect_reason = (check < k) ? REFUSE_NONE : REFUSE_NOT_ESTAB;
  disarm_at             = (check < k) ? k + 1 : -1;
  void'(env.strat.pending.try_put(request));
  s.expect_event(EVT_ARM_REFUSED, REFUSE_NOT_ESTAB, check);
  if (check < k) env.expect_disarm(s.index, k + 1, k + 1, "kill of the probe ARM");
  return request;
endfunction

// Check the outcome of a kill against the interface. The kill cycle is one of k_low to k_high, the
// last payload word is in cycle p, and the frame of length bytes starts at sequence pre. A frame on
// the lane is aborted with its abort word in k + 1 when p is k + 1 or later, and otherwise completes
// and is committed. An RST of the engine follows what was committed, so the peer accepts it.
task automatic bnd_check_kill(toe_session s, string tag, longint k_low, longint k_high, longint p, bit [31:0] pre,
                              bit engine_rst, bit aborted, longint end_cycle, int mark, int events_from,
                              int disarms_from, output bit whole, input bit probed = 0,
                              input longint probe_disarm = -1);
  int unsigned length;
  int          rst;
  bit [31:0]   rst_seq;
  bit [31:0]   value;
  int          disarms;

  length = env.templates[0].length;
  whole  = !aborted;
  if (aborted) begin
    if (k_low + 1 > p)
      env.error($sformatf("%s: frame ended with /E/ in cycle %0d, its commit point %0d is not after the kill (%0d to %0d)",
                          tag, end_cycle, p, k_low, k_high));
    else if (end_cycle < k_low + 1 || end_cycle > k_high + 1 || end_cycle > p)
      env.error($sformatf("%s: abort word in cycle %0d, expected k + 1 with k in %0d to %0d, at or before %0d",
                          tag, end_cycle, k_low, k_high, p));
  end else if (k_high < p) begin
    env.error($sformatf("%s: frame completed, its commit point %0d is after the kill cycle (%0d to %0d)", tag, p,
                        k_low, k_high));
  end

  // Check the engine's RST against the frame's fate
  rst_seq = aborted ? pre : pre + length;
  if (engine_rst) begin
    rtx_wait_kill_rst(s, mark, 4000, rst);
    env.wait_cycles(5);
    if (rst >= 0) begin
      if (wire_frames[rst].flags != (TCP_RST | TCP_ACK))
        env.error($sformatf("%s: kill RST %s, expected RST/ACK", tag, wire_frames[rst].describe()));
      if (wire_frames[rst].seq != rst_seq) begin
        if (!aborted && wire_frames[rst].seq == pre)
          env.error($sformatf("%s: frame completed with a good FCS but was not committed, RST at %08x below the peer's rcv_nxt %08x, so the peer drops it",
                              tag, pre, pre + length));
        else
          env.error($sformatf("%s: RST at %08x, the peer expects %08x after a frame that was %0s", tag,
                              wire_frames[rst].seq, rst_seq, aborted ? "aborted" : "completed"));
      end
    end
  end else begin
    for (int i = mark; i < wire_frames.size(); i++)
      if (wire_keys[i] == session_key(s) && wire_frames[i].flags[2])
        env.error($sformatf("%s: RST sent after the peer's RST: %s", tag, wire_frames[i].describe()));
  end
  while (env.disarm_expects.size() != 0) @(posedge env.misc.clk);
  bnd_settle_events(s);

  // Check strat_disarm_o and the events, a probe ARM adding one refusal or one disarm by the kill
  disarms = rtx_disarm_cycles.size() - disarms_from;
  if (disarms != ((aborted || probe_disarm >= 0) ? 1 : 0))
    env.error($sformatf("%s: %0d strat_disarm_o pulses, frame %0s%0s", tag, disarms, aborted ? "aborted" : "completed",
                        (probe_disarm >= 0) ? ", probe ARM disarmed by the kill" : ""));
  else if (aborted && rtx_disarm_cycles[disarms_from] != end_cycle)
    env.error($sformatf("%s: strat_disarm_o in cycle %0d, abort word in %0d", tag, rtx_disarm_cycles[disarms_from],
                        end_cycle));
  else if (probe_disarm >= 0 && rtx_disarm_cycles[disarms_from] != probe_disarm)
    env.error($sformatf("%s: strat_disarm_o for the probe ARM in cycle %0d, expected k + 1 = %0d", tag,
                        rtx_disarm_cycles[disarms_from], probe_disarm));
  if (count_events(s.index, EVT_RESET, events_from) != 1 ||
      count_events(s.index, EVT_ARM_REFUSED, events_from) != ((aborted || probed) ? 1 : 0) ||
      (aborted || probed) && rtx_event_reason(s.index, EVT_ARM_REFUSED, events_from) != REFUSE_NOT_ESTAB)
    env.error($sformatf("%s: RESET %0d, ARM_REFUSED %0d with reason %0d, frame %0s", tag,
                        count_events(s.index, EVT_RESET, events_from),
                        count_events(s.index, EVT_ARM_REFUSED, events_from),
                        rtx_event_reason(s.index, EVT_ARM_REFUSED, events_from), aborted ? "aborted" : "completed"));

  // Read the sequence the session was left with
  read_state(s, value);
  if (value[3:0] != TCP_CLOSED || value[STATE_ARMED_BIT])
    env.error($sformatf("%s: state register %08x after the kill", tag, value));
  env.read_reg(s.session_reg(SESS_SND_NXT), value);
  if (value != rst_seq)
    env.error($sformatf("%s: SND_NXT %08x after the kill, expected %08x for a frame that was %0s", tag, value, rst_seq,
                        aborted ? "aborted" : "completed"));
endtask

// Kill at the commit point by ABORT

// Cycles from the ABORT write to its kill cycle, measured on frames the ABORT cuts
int bnd_abort_latency;
int bnd_abort_measured;

// One frame killed by an ABORT whose kill cycle is offset cycles from the commit point. With
// calibrate set, the offset is far before it and the latency is measured from the abort word. A frame
// that the ABORT should not cut gets a probe ARM checked right after its commit point, which places the
// kill in that run: exactly, from the probe's disarm, when the kill is two or more cycles after the
// commit point, and within the commit point or the cycle after it otherwise.
task automatic bnd_abort_trial(toe_session s, int offset, bit calibrate);
  yl_strat_request probe;
  longint          probe_disarm;
  int          mark;
  int          events_from;
  int          disarms_from;
  int unsigned aborted_from;
  longint      p;
  longint      write_at;
  longint      end_cycle;
  bit          placed;
  bit          aborted;
  bit          whole;
  bit [31:0]   pre;
  string       tag;

  mark         = wire_frames.size();
  events_from  = event_codes.size();
  disarms_from = rtx_disarm_cycles.size();
  aborted_from = env.tx.aborted;
  pre          = s.snd_nxt;
  p            = now_cycle() + 80;
  bnd_place_frame(s, p, placed);
  if (!placed) return;

  // Write the ABORT so that its kill cycle lands offset cycles from the commit point
  write_at     = p + offset - bnd_abort_latency;
  probe        = null;
  probe_disarm = -1;
  if (!calibrate && offset >= 0) probe = bnd_probe_arm(s, p, p + offset, probe_disarm);
  wait_until(write_at);
  env.axil.max_delay = 0;
  env.abort_session(s);
  env.axil.max_delay = 3;
  bnd_frame_end(aborted_from, aborted, end_cycle);

  // Measure the kill cycle on a frame the ABORT cuts, the abort word follows it
  if (calibrate) begin
    if (!aborted) begin
      env.error($sformatf("ABORT written %0d cycles before the commit point did not cut the frame", p - write_at));
    end else begin
      int measured;
      measured = int'(end_cycle - 1 - write_at);
      env.note($sformatf("  ABORT written in cycle %0d, abort word in %0d: kill cycle %0d cycles after the write",
                         write_at, end_cycle, measured));
      if (bnd_abort_measured >= 0 && measured != bnd_abort_measured)
        env.error($sformatf("ABORT kill latency %0d, %0d in the trial before", measured, bnd_abort_measured));
      bnd_abort_measured = measured;
      bnd_abort_latency  = measured;
    end
    tag = $sformatf("ABORT written %0d cycles before the commit point", p - write_at);
    bnd_check_kill(s, tag, write_at, write_at + 20, p, pre, 1, aborted, end_cycle, mark, events_from, disarms_from,
                   whole);
  end else begin
    tag = $sformatf("ABORT with kill cycle %0d from the commit point", offset);
    if (probe != null) begin
      env.strat_wait(probe);
      if (probe.accepted != probe.expect_accept || !probe.accepted && probe.reason != REFUSE_NOT_ESTAB)
        env.error($sformatf("%s: probe ARM checked in cycle %0d answered %0s, the kill in cycle %0d should %0s it",
                            tag, p + 1, probe.accepted ? "accepted" : refuse_name(probe.reason), p + offset,
                            probe.expect_accept ? "come after" : "refuse"));
      else
        env.note($sformatf("  probe ARM checked in cycle %0d %0s", p + 1,
                           probe.accepted ? $sformatf("accepted, disarmed in %0d", probe_disarm) :
                                            "refused with REFUSE_NOT_ESTAB"));
    end
    bnd_check_kill(s, tag, p + offset, p + offset, p, pre, 1, aborted, end_cycle, mark, events_from, disarms_from,
                   whole, probe != null, probe_disarm);
    bnd_reached[offset] = 1;
  end
  env.note($sformatf("  %s: write %0d, commit point %0d, frame %0s%0s", tag, write_at, p,
                     whole ? "completed" : "aborted at ", whole ? "" : $sformatf("%0d", end_cycle)));
  spec_reopen(s);
endtask

task automatic kill_commit_point_abort();
  int unsigned picked[$];
  toe_session  s;
  int          offsets[6] = '{-1, 0, 1, -2, 2, 3};

  rtx_start_monitors();
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, BND_TEMPLATE_BYTES, 2));

  phase("measure the ABORT's kill cycle on frames it cuts");
  bnd_abort_latency  = 3;
  bnd_abort_measured = -1;
  bnd_abort_trial(s, -14, 1);
  bnd_abort_trial(s, -9, 1);

  foreach (offsets[i]) begin
    phase($sformatf("ABORT with its kill cycle %0d cycles from the commit point", offsets[i]));
    bnd_abort_trial(s, offsets[i], 0);
  end
  bnd_want = '{-2, -1, 0, 1, 2, 3};
  bnd_require(bnd_want, "ABORT kill");
  check_registers(picked);
  env.close_counters(counters);
endtask

// Kill at the commit point by the retry limit

// One frame whose last payload word is distance cycles after the expiry tick of a retry-limit kill.
// The kill cycle is the expiry tick plus 5. A frame that completes gets the probe ARM, so an expiry
// on another tick or a kill off n + 5 by two cycles or more fails the trial.
task automatic bnd_retry_trial(toe_session s, int ticks, int distance);
  yl_strat_request probe;
  longint          probe_disarm;
  int          index;
  int          mark;
  int          events_from;
  int          disarms_from;
  int unsigned aborted_from;
  longint      n;
  longint      p;
  longint      end_cycle;
  bit          placed;
  bit          aborted;
  bit          whole;
  bit [31:0]   pre;
  string       tag;

  rtx_hold_peer(s);
  mark         = wire_frames.size();
  events_from  = event_codes.size();
  disarms_from = rtx_disarm_cycles.size();
  aborted_from = env.tx.aborted;
  rtx_send_lone(s, 64, index);
  if (index < 0) return;
  pre = s.commit_tail;
  n   = tick_after(wire_ends[index], ticks);
  p   = n + distance;
  s.expect_rst = 1;
  s.expect_event(EVT_RESET, 0, n);
  bnd_place_frame(s, p, placed);
  if (placed) begin
    probe        = null;
    probe_disarm = -1;
    if (p <= n + 5) probe = bnd_probe_arm(s, p, n + 5, probe_disarm);
    env.spec_kill(s, n + 5, n + 5);
    bnd_frame_end(aborted_from, aborted, end_cycle);
    tag = $sformatf("retry limit, commit point %0d cycles after the expiry tick", distance);
    if (probe != null) begin
      env.strat_wait(probe);
      if (probe.accepted != probe.expect_accept || !probe.accepted && probe.reason != REFUSE_NOT_ESTAB)
        env.error($sformatf("%s: probe ARM checked in cycle %0d answered %0s, the kill in n + 5 = %0d should %0s it",
                            tag, p + 1, probe.accepted ? "accepted" : refuse_name(probe.reason), n + 5,
                            probe.expect_accept ? "come after" : "refuse"));
      else
        env.note($sformatf("  probe ARM checked in cycle %0d %0s", p + 1,
                           probe.accepted ? $sformatf("accepted, disarmed in %0d", probe_disarm) :
                                            "refused with REFUSE_NOT_ESTAB"));
    end
    bnd_check_kill(s, tag, n + 5, n + 5, p, pre, 1, aborted, end_cycle, mark, events_from, disarms_from, whole,
                   probe != null, probe_disarm);
    env.note($sformatf("  %s: tick %0d, commit point %0d, frame %0s%0s", tag, n, p, whole ? "completed" : "aborted at ",
                       whole ? "" : $sformatf("%0d", end_cycle)));
    bnd_reached[distance] = 1;
  end
  rtx_settle_killed(s);
  s.rtx_allowance = s.rtx_events;
  spec_reopen(s);
endtask

task automatic kill_commit_point_retry_limit();
  int unsigned picked[$];
  toe_session  s;
  int          ticks;
  int          distances[6] = '{6, 5, 4, 7, 3, 2};

  rtx_start_monitors();
  rtx_timers(3, 12, 0);
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, BND_TEMPLATE_BYTES, 2));

  phase("calibrate the expiry of a lone segment at RETRY_LIMIT 0");
  dr7_calibrate(s, ticks);

  foreach (distances[i]) begin
    phase($sformatf("retry limit, commit point %0d cycles after the expiry tick (kill cycle %0d from it)",
                    distances[i], 5 - distances[i]));
    bnd_retry_trial(s, ticks, distances[i]);
  end
  bnd_want = '{2, 3, 4, 5, 6, 7};
  bnd_require(bnd_want, "retry-limit kill");
  check_registers(picked);
  env.close_counters(counters);
endtask

// Kill by a received RST around the commit point

// Cycles from handing an untagged 64-byte frame to the receive driver to its last FCS byte, idle lane
int bnd_rx_latency;

task automatic bnd_rx_calibrate(toe_session s);
  yl_rx_item item;
  longint    handed;
  spec_edge(handed);
  item = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt), s.index);
  rtx_wait_fcs(item);
  bnd_rx_latency = int'(item.fcs_cycle - handed);
  env.note($sformatf("  a 64-byte frame handed over in cycle %0d has its last FCS byte in %0d", handed,
                     item.fcs_cycle));
  env.wait_cycles(100);
endtask

// One frame whose last payload word is distance cycles after the last FCS byte of a peer RST
task automatic bnd_rst_trial(toe_session s, int distance);
  int          mark;
  int          events_from;
  int          disarms_from;
  int unsigned aborted_from;
  longint      p;
  longint      c;
  longint      handed;
  longint      end_cycle;
  bit          placed;
  bit          aborted;
  bit          whole;
  bit [31:0]   pre;
  yl_rx_item   item;
  string       tag;

  mark         = wire_frames.size();
  events_from  = event_codes.size();
  disarms_from = rtx_disarm_cycles.size();
  aborted_from = env.tx.aborted;
  pre          = s.snd_nxt;
  p            = now_cycle() + 90;
  bnd_place_frame(s, p, placed);
  if (!placed) return;

  // Hand the RST over so that its last FCS byte is distance cycles before the commit point
  do spec_edge(handed); while (handed < p - distance - bnd_rx_latency);
  item = env.send_frame(env.peer_frame(s, TCP_RST | TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt), s.index);
  s.peer_state = PEER_CLOSED;
  s.ack_due    = -1;
  rtx_wait_fcs(item);
  c = item.fcs_cycle;
  bnd_frame_end(aborted_from, aborted, end_cycle);
  tag = $sformatf("peer RST, commit point %0d cycles after its last FCS byte", p - c);
  bnd_check_kill(s, tag, c + 4, c + 5, p, pre, 0, aborted, end_cycle, mark, events_from, disarms_from, whole);
  env.note($sformatf("  %s: last FCS byte %0d, commit point %0d, frame %0s%0s", tag, c, p,
                     whole ? "completed" : "aborted at ", whole ? "" : $sformatf("%0d", end_cycle)));
  bnd_reached[int'(p - c)] = 1;
  spec_reopen(s);
endtask

task automatic rst_commit_point_boundary();
  int unsigned picked[$];
  toe_session  s;
  int          distances[5] = '{4, 5, 6, 3, 7};

  rtx_start_monitors();
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, BND_TEMPLATE_BYTES, 2));

  phase("calibrate the receive driver");
  bnd_rx_calibrate(s);

  foreach (distances[i]) begin
    phase($sformatf("peer RST with the commit point %0d cycles after its last FCS byte", distances[i]));
    bnd_rst_trial(s, distances[i]);
  end
  bnd_want = '{3, 4, 5, 6, 7};
  bnd_require(bnd_want, "peer RST");
  check_registers(picked);
  env.close_counters(counters);
endtask

// COMMIT at the reservation lapse

// ARM in cycle r, the lapse on the first tick after its response, an order of another session
// waiting behind the reservation, and the COMMIT offset cycles from the lapse
task automatic bnd_lapse_trial(toe_session s, toe_session other, int offset);
  yl_strat_request arm;
  yl_strat_request commit;
  longint          lapse;
  longint          r;
  longint          t;
  longint          spec_start;
  longint          other_start;
  int              mark;
  int              index;
  string           tag;

  env.wait_quiet();
  lapse = tick_after(now_cycle() + 100, 1);
  r     = lapse - 70;
  t     = lapse + offset;
  tag   = $sformatf("COMMIT %0d cycles from the lapse", offset);
  if (tick_after(r + STRAT_RSP_LATENCY, 1) != lapse)
    env.error($sformatf("%s: tick after the response in %0d, lapse placed at %0d", tag,
                        tick_after(r + STRAT_RSP_LATENCY, 1), lapse));
  mark = wire_frames.size();
  arm  = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, r);
  void'(spec_bind_all(s.index, env.templates[0], r + STRAT_RSP_LATENCY + 1));
  commit = env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, t);

  // Queue the other session's order once the reservation holds
  wait_until(r + 8);
  env.queue_order(other.index, 200);
  env.strat_wait(commit);
  if (!arm.accepted || !commit.accepted) begin
    env.error($sformatf("%s: ARM answered %0b/%0d, COMMIT %0b/%0d", tag, arm.accepted, arm.reason, commit.accepted,
                        commit.reason));
    return;
  end
  spec_wait_start();
  if (env.lane_spec == null) begin
    env.error($sformatf("%s: the speculative frame did not start", tag));
    return;
  end
  spec_start = env.lane_spec.start_cycle;
  next_wire_frame(other, mark, 2000, index);
  if (index < 0) begin
    env.error($sformatf("%s: the order of session %0d was not sent", tag, other.index));
    return;
  end
  other_start = wire_starts[index];
  env.note($sformatf("  %s: ARM %0d, lapse %0d, COMMIT %0d, speculative /S/ %0d, other /S/ %0d", tag, r, lapse, t,
                     spec_start, other_start));

  // No other frame before L + 3
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_starts[i] != spec_start && wire_starts[i] >= r + 4 && wire_starts[i] < lapse + 3)
      env.error($sformatf("%s: frame %s starts in cycle %0d while the ARM of cycle %0d holds the port", tag,
                          wire_frames[i].describe(), wire_starts[i], r));

  // A COMMIT up to L + 1 wins over the grant, a later one lets a frame granted before it go first
  if (offset <= 1) begin
    if (spec_start != t + 2)
      env.error($sformatf("%s: speculative /S/ in cycle %0d, expected %0d on the reserved idle port", tag, spec_start,
                          t + 2));
    if (other_start < spec_start)
      env.error($sformatf("%s: the other session's frame went first", tag));
  end else begin
    if (other_start > spec_start && spec_start != t + 2)
      env.error($sformatf("%s: speculative frame first with /S/ in cycle %0d, expected %0d", tag, spec_start, t + 2));
    if (other_start < spec_start && other_start - 2 >= t)
      env.error($sformatf("%s: the other frame, granted in cycle %0d, went ahead of the COMMIT", tag,
                          other_start - 2));
    if (other_start < spec_start) env.hit("boundary other frame first after a COMMIT past L + 1");
  end
  bnd_reached[offset] = 1;
  env.wait_quiet();
endtask

task automatic commit_at_reservation_lapse();
  int unsigned picked[$];
  toe_session  s;
  toe_session  other;
  int          offsets[5] = '{-1, 0, 1, 2, 3};

  rtx_start_monitors();
  env.globals.resv_limit = 1;
  env.write_reg(REG_RESV_LIMIT, 1);
  spec_open(2, picked, 1);
  s     = env.sessions[picked[0]];
  other = env.sessions[picked[1]];
  env.write_template(spec_template(0, 120, 2));

  foreach (offsets[i]) begin
    phase($sformatf("COMMIT %0d cycles from the reservation lapse, an order waiting", offsets[i]));
    bnd_lapse_trial(s, other, offsets[i]);
  end
  bnd_want = '{-1, 0, 1, 2, 3};
  bnd_require(bnd_want, "COMMIT");
  if (!env.cover_hits.exists("boundary other frame first after a COMMIT past L + 1"))
    env.error("the waiting frame never went ahead of a COMMIT in L + 2 or later");
  check_registers(picked);
  env.close_counters(counters);
endtask

// CANCEL in the kill cycle

// CANCEL offset cycles from the kill cycle of a retry-limit kill, with the frame armed or on the wire
task automatic bnd_cancel_trial(toe_session s, int ticks, bit on_wire, int offset);
  yl_strat_request arm;
  yl_strat_request commit;
  yl_strat_request cancel;
  int              index;
  int              mark;
  int              events_from;
  int              disarms_from;
  int unsigned     aborted_from;
  int              rst;
  longint          n;
  longint          k;
  longint          t;
  longint          arm_at;
  longint          commit_at;
  longint          end_cycle;
  bit              aborted;
  bit [31:0]       pre;
  string           tag;
  int              disarms;

  rtx_hold_peer(s);
  mark         = wire_frames.size();
  events_from  = event_codes.size();
  disarms_from = rtx_disarm_cycles.size();
  aborted_from = env.tx.aborted;
  rtx_send_lone(s, 64, index);
  if (index < 0) return;
  pre = s.commit_tail;
  n   = tick_after(wire_ends[index], ticks);
  k   = n + 5;
  t   = k + offset;
  tag = $sformatf("CANCEL %0d cycles from the kill cycle, frame %0s", offset, on_wire ? "on the wire" : "armed");
  s.expect_rst = 1;
  s.expect_event(EVT_RESET, 0, n);

  // Arm, and for a frame on the wire commit so that /S/ is 10 cycles before the kill
  commit_at = k - 12;
  arm_at    = on_wire ? commit_at - 12 : k - 40;
  arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, arm_at);
  void'(spec_bind_all(s.index, env.templates[0], arm_at + STRAT_RSP_LATENCY + 1));
  if (on_wire) commit = env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, commit_at);

  // The CANCEL is checked here, against the outcome the interface gives
  cancel               = new();
  cancel.op            = STRAT_CANCEL;
  cancel.session       = s.index;
  cancel.at            = t;
  cancel.expect_accept = offset <= 0;
  cancel.expect_reason = (offset <= 0) ? REFUSE_NONE : REFUSE_NOT_ARMED;
  void'(env.strat.pending.try_put(cancel));
  env.strat_wait(arm);
  if (on_wire) begin
    env.strat_wait(commit);
    spec_wait_start();
  end
  if (!arm.accepted || on_wire && (!commit.accepted || env.lane_spec == null)) begin
    env.error($sformatf("%s: ARM or COMMIT refused, or the frame did not start", tag));
    rtx_settle_killed(s);
    spec_reopen(s);
    return;
  end

  // Bring the model along: a kill ahead of the CANCEL, or the CANCEL alone
  if (offset > 0) begin
    wait_until(arm_at + STRAT_RSP_LATENCY + 6);
    env.spec_kill(s, k, k);
  end else begin
    wait_until(t + 1);
    #2;
    if (on_wire) begin
      env.spec.abort_cycle  = t + 1;
      env.spec.abort_reason = REFUSE_NONE;
    end else begin
      env.spec = new();
      env.spec_end_cycle = t;
    end
  end
  if (on_wire) bnd_frame_end(aborted_from, aborted, end_cycle);
  env.strat_wait(cancel);
  rtx_wait_kill_rst(s, mark, 4000, rst);

  // Let the scoreboard take the RST before the model is settled
  env.wait_cycles(5);
  if (rst >= 0 && (wire_frames[rst].seq != pre || wire_frames[rst].flags != (TCP_RST | TCP_ACK)))
    env.error($sformatf("%s: kill RST %s, expected RST/ACK at %08x", tag, wire_frames[rst].describe(), pre));
  while (env.disarm_expects.size() != 0) @(posedge env.misc.clk);
  rtx_settle_killed(s);

  // Check the answer, the lane, strat_disarm_o and the events
  if (!cancel.answered || cancel.accepted != (offset <= 0) ||
      offset > 0 && cancel.reason != REFUSE_NOT_ARMED)
    env.error($sformatf("%s: answered accepted %0b reason %0d", tag, cancel.accepted, cancel.reason));
  if (on_wire) begin
    if (!aborted) env.error($sformatf("%s: the frame was not aborted", tag));
    else if (end_cycle != ((offset <= 0) ? t + 1 : k + 1))
      env.error($sformatf("%s: abort word in cycle %0d, expected %0d", tag, end_cycle,
                          (offset <= 0) ? t + 1 : k + 1));
  end
  disarms = rtx_disarm_cycles.size() - disarms_from;
  if (offset <= 0) begin
    if (disarms != 0)
      env.error($sformatf("%s: %0d strat_disarm_o pulses, the kill found the frame cancelled", tag, disarms));
    if (count_events(s.index, EVT_ARM_REFUSED, events_from) != 0)
      env.error($sformatf("%s: ARM_REFUSED reported although the CANCEL was taken", tag));
  end else begin
    if (disarms != 1 || rtx_disarm_cycles[disarms_from] != k + 1)
      env.error($sformatf("%s: %0d strat_disarm_o pulses, first in cycle %0d, expected one in %0d", tag, disarms,
                          (disarms != 0) ? rtx_disarm_cycles[disarms_from] : -1, k + 1));
    if (count_events(s.index, EVT_ARM_REFUSED, events_from) != 1 ||
        rtx_event_reason(s.index, EVT_ARM_REFUSED, events_from) != REFUSE_NOT_ESTAB)
      env.error($sformatf("%s: ARM_REFUSED %0d with reason %0d, expected one with REFUSE_NOT_ESTAB", tag,
                          count_events(s.index, EVT_ARM_REFUSED, events_from),
                          rtx_event_reason(s.index, EVT_ARM_REFUSED, events_from)));
  end
  if (count_events(s.index, EVT_RESET, events_from) != 1)
    env.error($sformatf("%s: %0d RESET events", tag, count_events(s.index, EVT_RESET, events_from)));
  env.note($sformatf("  %s: tick %0d, kill %0d, CANCEL %0d answered %0b/%0d, %0d disarm pulses%0s", tag, n, k, t,
                     cancel.accepted, cancel.reason, disarms, on_wire ? $sformatf(", abort word %0d", end_cycle) : ""));
  bnd_reached[offset + (on_wire ? 10 : 0)] = 1;
  s.rtx_allowance = s.rtx_events;
  spec_reopen(s);
endtask

task automatic cancel_in_kill_cycle();
  int unsigned picked[$];
  toe_session  s;
  int          ticks;
  int          offsets[3] = '{-1, 0, 1};

  rtx_start_monitors();
  rtx_timers(3, 12, 0);
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, BND_TEMPLATE_BYTES, 2));

  phase("calibrate the expiry of a lone segment at RETRY_LIMIT 0");
  dr7_calibrate(s, ticks);

  for (int on_wire = 0; on_wire < 2; on_wire++) begin
    foreach (offsets[i]) begin
      phase($sformatf("CANCEL %0d cycles from the retry-limit kill cycle, frame %0s", offsets[i],
                      on_wire ? "on the wire" : "armed"));
      bnd_cancel_trial(s, ticks, on_wire, offsets[i]);
    end
  end
  bnd_want = '{-1, 0, 1, 9, 10, 11};
  bnd_require(bnd_want, "CANCEL (frame on the wire at 10 + offset)");
  check_registers(picked);
  env.close_counters(counters);
endtask

// RTO tick against the commit point

task automatic rto_tick_commit_point();
  int unsigned picked[$];
  toe_session  s;
  int          targets[4] = '{0, 1, -1, 2};

  rtx_start_monitors();
  rtx_timers(3, 12, 4);
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, BND_TEMPLATE_BYTES, 2));

  phase("calibrate the expiry of a lone segment");
  rto_spec_calibrate(s);

  foreach (targets[i]) begin
    int reached;
    int included;
    phase($sformatf("expiry tick %0d cycles after the commit point", targets[i]));
    rto_spec_trial(s, targets[i], reached, included);
    if (reached != targets[i])
      env.error($sformatf("expiry tick placed %0d cycles after the commit point, aimed at %0d", reached, targets[i]));
    else bnd_reached[reached] = 1;
  end
  bnd_want = '{-1, 0, 1, 2};
  bnd_require(bnd_want, "RTO tick");
  check_registers(picked);
  env.close_counters(counters);
endtask

// Order room during a go-back

// Three unacknowledged orders fill the bank, a go-back resends them, and an ACK of the records
// already resent frees room while the go-back goes on. An order sent then is taken.
task automatic bnd_room_round(toe_session s, int unsigned covered);
  toe_segment sent[$];
  int         mark;
  int         events_from;
  int         index;
  int         resend;
  int         next;
  longint     queued_at;
  bit [31:0]  order_seq;
  yl_rx_item  item;

  rtx_hold_peer(s);
  mark        = wire_frames.size();
  events_from = event_codes.size();
  repeat (3) env.queue_order(s.index, 1000);
  rtx_wait_sent(s);
  for (int i = s.segments.size() - 3; i < s.segments.size(); i++) sent.push_back(s.segments[i]);

  // Skip the first sends
  next = mark;
  for (int i = 0; i < 3; i++) begin
    next_wire_frame(s, next, 2000, index);
    while (index >= 0 && wire_frames[index].seq != sent[i].seq) next_wire_frame(s, index + 1, 2000, index);
    if (index < 0) begin
      env.error($sformatf("first send of record %0d not seen", i));
      return;
    end
    next = index + 1;
  end

  // Check that the bank is too full for another order
  if (s.bank_free() >= s.eff_mss)
    env.error($sformatf("bank holds %0d free bytes with three orders out, an MSS is %0d", s.bank_free(), s.eff_mss));
  env.queue_order(s.index, 100);
  while (s.queued_bytes != 0) @(posedge env.misc.clk);

  // Wait for the go-back to resend the covered records
  for (int i = 0; i < int'(covered); i++) begin
    resend = -1;
    while (resend < 0) begin
      rtx_next_data(s, next, (env.globals.rto_init + 3) * tick_period, index);
      if (index < 0) break;
      next = index + 1;
      if (wire_frames[index].seq == sent[i].seq) resend = index;
    end
    if (resend < 0) begin
      env.error($sformatf("record %0d was not resent by a go-back", i));
      rtx_release_peer(s);
      env.wait_quiet();
      return;
    end
  end

  // Acknowledge the records resent, the next one is on the wire
  item = rtx_peer_ack(s, sent[covered].seq);
  rtx_wait_fcs(item);
  env.wait_cycles(16);
  spec_check_room(s);
  queued_at = now_cycle();
  order_seq = s.commit_tail;
  env.queue_order(s.index, 200);
  while (s.queued_bytes != 0) @(posedge env.misc.clk);

  // Check that the go-back was still on the wire when the order came
  next_wire_frame(s, next, 2000, index);
  if (index < 0 || wire_frames[index].seq != sent[covered].seq || wire_ends[index] < queued_at)
    env.error($sformatf("no resend of record %0d on the wire when the order was queued in cycle %0d", covered,
                        queued_at));
  else
    env.note($sformatf("  ACK of %0d records, order queued in cycle %0d while record %0d was resent from %0d to %0d",
                       covered, queued_at, covered, wire_starts[index], wire_ends[index]));

  // Check that the order was taken and sent
  rtx_release_peer(s);
  env.wait_quiet();
  if (count_events(s.index, EVT_ORDER_DROPPED, events_from) != 1)
    env.error($sformatf("%0d orders dropped, only the one sent before the ACK was short of room",
                        count_events(s.index, EVT_ORDER_DROPPED, events_from)));
  index = -1;
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].seq == order_seq && wire_frames[i].payload.size() == 200)
      index = i;
  if (index < 0) env.error($sformatf("the order queued after the ACK was never sent at %08x", order_seq));
  bnd_reached[covered] = 1;
endtask

task automatic order_room_during_go_back();
  int unsigned picked[$];
  toe_session  s;

  rtx_start_monitors();
  rtx_timers(10, 40, 4);
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];
  for (int covered = 1; covered <= 2; covered++) begin
    phase($sformatf("ACK of %0d resent records during a go-back, then an order", covered));
    bnd_room_round(s, covered);
  end
  bnd_want = '{1, 2};
  bnd_require(bnd_want, "go-back ACK");
  check_registers(picked);
  env.close_counters(counters);
endtask
