// FIN and window probe order tests, methods of toe_test

task automatic run_fin_test(string name, output bit found);
  found = 1;
  case (name)
    "fin_after_waiting_go_back":      fin_after_waiting_go_back();
    "fin_after_partial_ack_go_back":  fin_after_partial_ack_go_back();
    "fin_not_ahead_after_early_end":  fin_not_ahead_after_early_end();
    "no_probe_with_data_outstanding": no_probe_with_data_outstanding();
    "fin_only_resend_not_stalled":    fin_only_resend_not_stalled();
    default: found = 0;
  endcase
endtask

// Helpers

// Segments of the closing session, and of each busy session whose go-back runs ahead of its own. Three
// busy segments fill the 4 KiB bank while each order still finds room for a full MSS.
localparam int unsigned FIN_LENGTHS[2] = '{786, 922};
localparam int unsigned FIN_BUSY_LENGTH = 1300;

// Cycles after a tick at which a trial queues its orders, so that every trial sees the same phase
localparam int FIN_QUEUE_PHASE = 20;

// Labels of the frames of a go-back besides the segment indices
localparam int FIN_RESENT = 100;
localparam int FIN_OTHER = -1;

// Cycles from its last FCS byte by which an ACK has been applied to the session state
localparam int FIN_ACK_APPLIED = ACK_RAISE_LAST + 1;

// Sessions the trials close, each opened again when its turn comes round
toe_session fin_pool[$];
int         fin_pool_next;

// Trial outcomes by name, for the closing notes
int         fin_tally[string];

function void fin_count(string name);
  fin_tally[name] = fin_tally.exists(name) ? fin_tally[name] + 1 : 1;
endfunction

function int fin_counted(string name);
  return fin_tally.exists(name) ? fin_tally[name] : 0;
endfunction

function void fin_report(string title);
  string text;
  text = "";
  foreach (fin_tally[name]) text = {text, $sformatf("\n    %4d  %s", fin_tally[name], name)};
  env.note({title, ":", text});
endfunction

task automatic fin_next_session(output toe_session f);
  f = fin_pool[fin_pool_next % fin_pool.size()];
  fin_pool_next++;
  send_open_one(f);
endtask

function string fin_labels_text(int labels[$]);
  string text;
  text = "";
  foreach (labels[i]) begin
    if (i != 0) text = {text, ", "};
    if (labels[i] == FIN_RESENT) text = {text, "FIN"};
    else if (labels[i] == FIN_OTHER) text = {text, "other"};
    else text = {text, $sformatf("S%0d (%0d bytes)", labels[i], FIN_LENGTHS[labels[i]])};
  end
  return (text == "") ? "nothing" : text;
endfunction

// Whether the labels are the segments from first to the last, in order, followed by the FIN when fin
// is set
function bit fin_is_tail(int labels[$], int first, int count, bit fin);
  int want[$];
  for (int k = first; k < count; k++) want.push_back(k);
  if (fin) want.push_back(FIN_RESENT);
  if (labels.size() != want.size()) return 0;
  foreach (want[i]) if (labels[i] != want[i]) return 0;
  return 1;
endfunction

// Label a frame of the closing session: the index of the segment it resends among the trial's segments
// from base, FIN_RESENT for a FIN at the commit tail, FIN_OTHER for anything else, which is reported
function int fin_label(toe_session f, int base, yl_frame g, longint start, string tag);
  if (g.flags == (TCP_FIN | TCP_ACK) && g.payload.size() == 0 && g.seq == f.commit_tail && g.ack == f.rcv_nxt)
    return FIN_RESENT;
  if (g.flags == (TCP_ACK | TCP_PSH) && g.ack == f.rcv_nxt)
    for (int k = base; k < f.segments.size(); k++)
      if (f.segments[k].seq == g.seq && f.segments[k].data == g.payload) return k - base;
  send_fail($sformatf("%s: unexpected frame %s at cycle %0d", tag, g.describe(), start));
  return FIN_OTHER;
endfunction

// Label the frames of the closing session from wire index from on, and give their wire indexes
function void fin_session_labels(toe_session f, int base, int from, string tag, ref int labels[$],
                                 ref int indexes[$]);
  string key;
  key = session_key(f);
  labels.delete();
  indexes.delete();
  for (int w = from; w < wire_frames.size(); w++) begin
    if (wire_keys[w] != key) continue;
    labels.push_back(fin_label(f, base, wire_frames[w], wire_starts[w], tag));
    indexes.push_back(w);
  end
endfunction

// Earliest cycle in which the scheduler can have decided the frame at a wire index: the frame was
// decided DECIDE_TO_START cycles before its /S/, or after the frame ahead of it left the prep slot
function longint fin_decided_from(int w);
  longint from;
  from = wire_starts[w] - DECIDE_TO_START;
  if (w > 0 && wire_starts[w-1] < from) from = wire_starts[w-1];
  return from;
endfunction

// Wire indexes of the resends of the other sessions from index from on, a resend being a data frame
// whose sequence number its session has already sent since from
function void fin_other_resends(toe_session others[$], int from, ref int resends[$]);
  bit seen[string];
  resends.delete();
  for (int w = from; w < wire_frames.size(); w++) begin
    string id;
    bit    other;
    other = 0;
    foreach (others[i]) if (wire_keys[w] == session_key(others[i])) other = 1;
    if (!other || wire_frames[w].payload.size() == 0) continue;
    id = $sformatf("%s %08x", wire_keys[w], wire_frames[w].seq);
    if (seen.exists(id)) resends.push_back(w);
    seen[id] = 1;
  end
endfunction

// Close the peer's side of a session whose FIN is outstanding and let it run through TIME_WAIT, then
// hand it back to the environment
task automatic fin_finish(toe_session f, int events_from);
  yl_rx_item item;
  send_peer_close(f, item);
  env.wait_quiet();
  f.rtx_allowance += count_events(f.index, EVT_RETRANSMIT, events_from);
  env.own_checks[f.index] = 0;
endtask

task automatic fin_setup(int unsigned rto_init, int unsigned rto_max, int unsigned count,
                         ref int unsigned picked[$]);
  ackt_start_monitors();
  env.throttle_rx        = 0;
  env.orders.gap_percent = 0;
  rtx_timers(rto_init, rto_max, 10);
  void'(pick_sessions(count, picked));
  fin_pool.delete();
  fin_pool_next = 0;
  fin_tally.delete();
endtask

// FIN first sent while its go-back waits

// Cycles from the expiry on which a trial stops watching the closing session, before the next expiry of
// any session in the trial
localparam int FIN_WAIT_WATCH = 2600;

// The FIN session commits two segments between the busy sessions' segments, and every peer holds its
// ACKs, so its expiry falls while a busy session's go-back walks and its own go-back waits. CLOSE is
// written offset cycles from the expiry tick. From the expiry on the session must resend both segments
// in order and then its FIN, when the FIN passed its commit point before the go-back can have started.
// The trial sorts itself by where the first FIN landed, and a FIN first sent once the go-back may have
// started is only held to the order of the resends.
task automatic fin_waiting_trial(toe_session f, toe_session busy[$], int offset);
  int        base;
  int        mark;
  int        own_mark;
  int        first;
  int        fin;
  int        first_resend;
  int        events_from;
  int        labels[$];
  int        indexes[$];
  int        resends[$];
  longint    expiry;
  longint    taken;
  longint    walk_from;
  string     place;
  string     tag;
  bit        passed;

  base        = f.segments.size();
  events_from = event_codes.size();
  mark        = wire_frames.size();
  rtx_hold_peer(f);
  foreach (busy[i]) rtx_hold_peer(busy[i]);

  // Interleave the orders so that the busy sessions expire first
  wait_until(tick_after(now_cycle(), 1) + FIN_QUEUE_PHASE);
  for (int k = 0; k < 3; k++) begin
    foreach (busy[i]) env.queue_order(busy[i].index, FIN_BUSY_LENGTH);
    if (k < 2) env.queue_order(f.index, FIN_LENGTHS[k]);
  end
  foreach (busy[i]) rtx_wait_sent(busy[i]);
  rtx_wait_sent(f);
  env.own_checks[f.index] = 1;
  own_mark = wire_frames.size();
  rtx_next_data(f, mark, 0, first);
  if (first < 0 || f.segments.size() != base + 2) begin
    send_fail($sformatf("session %0d: orders not committed and sent", f.index));
    return;
  end
  expiry = tick_after(wire_ends[first], env.globals.rto_init);

  // Close around the expiry
  tag = $sformatf("session %0d, CLOSE %0d cycles from the expiry tick %0d", f.index, offset, expiry);
  phase(tag);
  if (expiry + offset <= now_cycle()) begin
    send_fail($sformatf("%s: the orders were sent too late to place the CLOSE", tag));
    return;
  end
  wait_until(expiry + offset);
  env.close_session(f);
  wait_until(expiry + FIN_WAIT_WATCH);
  foreach (busy[i]) rtx_release_peer(busy[i]);

  // First FIN and the resends that follow it
  fin_session_labels(f, base, own_mark, tag, labels, indexes);
  fin = -1;
  for (int i = 0; i < labels.size() && fin < 0; i++) begin
    if (labels[i] != FIN_RESENT) continue;
    fin = indexes[i];
    labels.delete(i);
    indexes.delete(i);
  end
  if (fin < 0) begin
    send_fail($sformatf("%s: no FIN after the CLOSE", tag));
    fin_count("trials without a FIN");
    return;
  end
  send_fin_left(f);

  // Expiry and the earliest start of the go-back's walk
  taken = first_event_cycle(f.index, EVT_RETRANSMIT, events_from);
  taken = (taken < 0) ? expiry : tick_at_or_before(taken);
  first_resend = -1;
  foreach (labels[i]) if (first_resend < 0 && labels[i] != FIN_RESENT) first_resend = indexes[i];
  fin_other_resends(busy, mark, resends);
  walk_from = taken;
  foreach (resends[i])
    if ((first_resend < 0 || resends[i] < first_resend) && fin_decided_from(resends[i]) > walk_from)
      walk_from = fin_decided_from(resends[i]);

  // Both segments again, then the FIN unless it was first sent after the walk may have started
  if (wire_ends[fin] < taken) begin
    place  = "FIN sent before the expiry";
    passed = fin_is_tail(labels, 0, 2, 1);
  end else if (wire_ends[fin] < walk_from) begin
    place  = "FIN sent after the expiry while the go-back waited";
    passed = fin_is_tail(labels, 0, 2, 1);
  end else begin
    place  = "FIN sent once the go-back may have started";
    passed = fin_is_tail(labels, 0, 2, 1) || fin_is_tail(labels, 0, 2, 0);
  end
  fin_count(place);
  env.note($sformatf("  %s: RETRANSMIT on the tick at %0d, first FIN %0d to %0d, walk from %0d at the earliest, resent %s",
                     tag, taken, wire_starts[fin], wire_ends[fin], walk_from, fin_labels_text(labels)));
  if (!passed) begin
    fin_count({place, ", failed"});
    send_fail($sformatf("%s: %s at cycle %0d (walk from %0d), the go-back resent %s, expected both segments in order%s",
                        tag, place, wire_starts[fin], walk_from, fin_labels_text(labels),
                        (place == "FIN sent once the go-back may have started") ?
                          string'(" with or without the FIN after them") : string'(" and then the FIN")));
  end
  fin_finish(f, events_from);
endtask

task automatic fin_after_waiting_go_back();
  int unsigned picked[$];
  toe_session  busy[$];
  int          trials;
  int          waited;

  fin_setup(15, 60, NUM_SESSIONS, picked);
  for (int i = 0; i < 2; i++) busy.push_back(env.sessions[picked[i]]);
  for (int i = 2; i < NUM_SESSIONS; i++) fin_pool.push_back(env.sessions[picked[i]]);
  send_open(picked[0:1]);

  trials = 0;
  for (int offset = -300; offset <= 700; offset += 40) begin
    toe_session f;
    fin_next_session(f);
    fin_waiting_trial(f, busy, offset);
    trials++;
  end
  fin_report($sformatf("%0d trials", trials));
  waited = fin_counted("FIN sent after the expiry while the go-back waited");
  if (waited < 3)
    send_fail($sformatf("only %0d of %0d trials sent the first FIN while the go-back waited, expected at least 3",
                        waited, trials));
  check_registers(picked[0:1]);
  env.close_counters(counters);
endtask

// Partial ACK around the expiry

// The closing session commits two segments and its FIN, and its peer holds its ACKs. With busy set,
// one busy session commits three long segments around them and expires a tick earlier, so the closing
// session's go-back waits behind its walk. An ACK of the first segment ends offset cycles from the
// expiry tick. Each go-back must resend the outstanding segments from the first one it resends, in order,
// and then the FIN, or nothing at all when the ACK ended it before its first resend. A go-back that
// still waits when the ACK is applied starts later with the second segment. The expiry after the ACK
// resends the second segment and the FIN.
task automatic fin_partial_trial(toe_session f, toe_session busy, int offset);
  toe_session others[$];
  int         base;
  int         mark;
  int         first;
  int         fin;
  int         events_from;
  int         labels[$];
  int         indexes[$];
  int         first_labels[$];
  int         next_labels[$];
  int         resends[$];
  longint     expiry;
  longint     taken;
  longint     split;
  longint     applied;
  longint     c;
  longint     walk_from;
  longint     granted_from;
  yl_frame    ack;
  yl_rx_item  item;
  string      place;
  string      tag;
  bit         passed;
  bit         first_taken;
  int         expiries;

  base        = f.segments.size();
  events_from = event_codes.size();
  mark        = wire_frames.size();
  rtx_hold_peer(f);
  if (busy != null) begin
    others.push_back(busy);
    rtx_hold_peer(busy);
  end

  // Orders, the busy session's first by a tick
  wait_until(tick_after(now_cycle(), 1) + FIN_QUEUE_PHASE);
  for (int k = 0; k < 3; k++) begin
    if (busy != null) env.queue_order(busy.index, FIN_BUSY_LENGTH);
    if (k < 2) env.queue_order(f.index, FIN_LENGTHS[k]);
  end
  if (busy != null) rtx_wait_sent(busy);
  rtx_wait_sent(f);
  rtx_next_data(f, mark, 0, first);
  if (first < 0 || f.segments.size() != base + 2) begin
    send_fail($sformatf("session %0d: orders not committed and sent", f.index));
    return;
  end
  expiry = tick_after(wire_ends[first], env.globals.rto_init);

  // Close and lose the FIN
  env.own_checks[f.index] = 1;
  send_close_fin(f, wire_frames.size(), 3000, fin);
  if (fin < 0) return;
  if (wire_starts[fin] >= expiry) begin
    send_fail($sformatf("session %0d: FIN first sent at cycle %0d, after the expiry tick %0d", f.index,
                        wire_starts[fin], expiry));
    return;
  end

  // ACK of the first segment offset cycles from the expiry tick
  tag = $sformatf("session %0d, %s port, ACK of S0 %0d cycles from the expiry tick %0d", f.index,
                  (busy != null) ? "busy" : "idle", offset, expiry);
  phase(tag);
  if (expiry + offset - bnd_rx_latency <= now_cycle() + 1) begin
    send_fail($sformatf("%s: the FIN left too late to place the ACK", tag));
    return;
  end
  ack = env.peer_frame(f, TCP_ACK, f.peer_snd_nxt, f.segments[base+1].seq);
  ackt_send_at(ack, f.index, expiry + offset, item);
  c         = item.fcs_cycle;
  applied   = c + FIN_ACK_APPLIED;
  f.snd_una = f.segments[base+1].seq;
  tag = $sformatf("session %0d, %s port, ACK of S0 ends %0d cycles from the expiry tick %0d", f.index,
                  (busy != null) ? "busy" : "idle", c - expiry, expiry);

  // The timer that the ACK restarted expires no earlier than RTO_INIT - 1 ticks after it
  split = c + (env.globals.rto_init - 1) * tick_period;
  wait_until(split - tick_period);
  if (busy != null) rtx_release_peer(busy);
  wait_until(c + (env.globals.rto_init + 2) * tick_period + 600);

  // Resends before and after the split
  fin_session_labels(f, base, fin + 1, tag, labels, indexes);
  foreach (labels[i]) begin
    if (wire_starts[indexes[i]] < split) first_labels.push_back(labels[i]);
    else next_labels.push_back(labels[i]);
  end

  // Expiries seen on the event port
  expiries    = count_events(f.index, EVT_RETRANSMIT, events_from);
  taken       = first_event_cycle(f.index, EVT_RETRANSMIT, events_from);
  first_taken = taken >= 0 && taken < split;
  if (expiries != (first_taken ? 2 : 1))
    send_fail($sformatf("%s: %0d RETRANSMIT events, expected %0d", tag, expiries, first_taken ? 2 : 1));
  if (first_taken && tick_at_or_before(taken) != expiry)
    env.note($sformatf("  %s: the first expiry came on the tick at %0d", tag, tick_at_or_before(taken)));

  // Phases of the busy walk ahead of the go-back. The go-back's walk starts after the busy walk has
  // popped its last record, and its first resend can be decided only once that record has started.
  walk_from    = -1;
  granted_from = -1;
  if (busy != null) begin
    fin_other_resends(others, mark, resends);
    while (resends.size() != 0 && wire_starts[resends[$]] >= split) void'(resends.pop_back());
    if (resends.size() == 3) begin
      walk_from    = fin_decided_from(resends[2]);
      granted_from = wire_starts[resends[2]];
    end else begin
      send_fail($sformatf("%s: %0d resends of the busy session ahead of the go-back, expected 3", tag,
                          resends.size()));
    end
  end

  // First go-back against the place of the ACK
  if (!first_taken) begin
    place  = "expiry discarded, nothing resent";
    passed = first_labels.size() == 0;
  end else if (first_labels.size() != 0 && first_labels[0] == 0) begin
    place  = "ACK after the first resend started";
    passed = fin_is_tail(first_labels, 0, 2, 1);
  end else if (walk_from >= 0 && applied < walk_from) begin
    place  = "ACK while the go-back waited";
    passed = fin_is_tail(first_labels, 1, 2, 1);
  end else begin
    if (busy == null) place = "ACK between the expiry and the first resend";
    else if (applied < granted_from) place = "ACK before the last busy resend started";
    else place = "ACK while the last busy resend was on the wire";
    passed = first_labels.size() == 0 || fin_is_tail(first_labels, 1, 2, 1);
    fin_count({place, (first_labels.size() == 0) ? string'(", go-back ended") : string'(", go-back went on")});
  end
  fin_count(place);
  env.note($sformatf("  %s: %s, first go-back %s, next %s%s", tag, place, fin_labels_text(first_labels),
                     fin_labels_text(next_labels), (walk_from < 0) ? "" :
                       $sformatf(" (ACK applied by %0d, walk from %0d, last busy resend from %0d)", applied,
                                 walk_from, granted_from)));
  if (!passed) begin
    fin_count({place, ", failed"});
    send_fail($sformatf("%s: %s, the go-back resent %s", tag, place, fin_labels_text(first_labels)));
  end
  if (!fin_is_tail(next_labels, 1, 2, 1))
    send_fail($sformatf("%s: the expiry after the ACK resent %s, expected S1 and then the FIN", tag,
                        fin_labels_text(next_labels)));
  fin_finish(f, events_from);
endtask

// Calibrate the receive lane with the ACK of new data, because tshark flags a repeated ACK
task automatic fin_calibrate(toe_session s);
  rtx_hold_peer(s);
  env.queue_order(s.index, 60);
  rtx_wait_sent(s);
  env.wait_cycles(50);
  bnd_rx_calibrate(s);
  s.peer_silent = 0;
  s.ack_policy  = ACK_AT_ONCE;
  env.wait_quiet();
endtask

task automatic fin_after_partial_ack_go_back();
  int unsigned picked[$];
  int          trials;
  int          reached;

  fin_setup(12, 48, NUM_SESSIONS, picked);
  for (int i = 1; i < NUM_SESSIONS; i++) fin_pool.push_back(env.sessions[picked[i]]);
  send_open(picked[0:0]);
  fin_calibrate(env.sessions[picked[0]]);

  trials = 0;
  for (int offset = -12; offset <= 10; offset++) begin
    toe_session f;
    fin_next_session(f);
    fin_partial_trial(f, null, offset);
    trials++;
  end
  fin_report($sformatf("%0d trials on an idle port", trials));
  reached = fin_counted("ACK between the expiry and the first resend");
  if (reached < 6)
    send_fail($sformatf("only %0d of %0d trials applied the ACK between the expiry and the first resend, expected at least 6",
                        reached, trials));
  env.close_counters(counters);
endtask

task automatic fin_not_ahead_after_early_end();
  int unsigned picked[$];
  toe_session  busy;
  int          trials;
  int          offered;
  int          decided;

  fin_setup(12, 48, NUM_SESSIONS, picked);
  busy = env.sessions[picked[0]];
  for (int i = 1; i < NUM_SESSIONS; i++) fin_pool.push_back(env.sessions[picked[i]]);
  send_open(picked[0:0]);
  fin_calibrate(busy);

  trials = 0;
  for (int offset = -10; offset <= 440; offset += 12) begin
    toe_session f;
    fin_next_session(f);
    fin_partial_trial(f, busy, offset);
    trials++;
  end
  fin_report($sformatf("%0d trials behind a busy walk", trials));
  offered = fin_counted("ACK before the last busy resend started");
  decided = fin_counted("ACK while the last busy resend was on the wire");
  if (offered < 3 || decided < 3)
    send_fail($sformatf("%0d trials applied the ACK after the go-back's walk could start and before the last busy resend started, and %0d while it was on the wire, expected at least 3 each",
                        offered, decided));
  check_registers(picked[0:0]);
  env.close_counters(counters);
endtask

// Window probe with data outstanding

// Cycles after the data segment's last word at which the peer sends its ACK, early enough that the
// segment's own expiry, two ticks after its send, comes after the ACK
localparam int PROBE_HOLD = 60;

// Each trial takes the next window probe to time the expiry after it, and queues a 64-byte order,
// which fits the window, offset cycles from that expiry. No probe may start after the segment's /S/
// until its ACK is applied. A trial reaches the case when the expiry tick falls between the latest
// decision of the segment and its last word.
task automatic probe_data_trial(toe_session s, int offset, output bit reached);
  int        mark;
  int        probe;
  int        data;
  longint    expiry;
  longint    released;
  string     key;
  string     tag;
  yl_rx_item item;

  reached = 0;
  key     = session_key(s);

  // Next probe, which times the next expiry
  mark  = wire_frames.size();
  probe = -1;
  while (probe < 0) begin
    next_wire_frame(s, mark, 20 * tick_period, probe);
    if (probe < 0) break;
    if (!probe_frame(s, wire_frames[probe])) begin
      mark  = probe + 1;
      probe = -1;
    end
  end
  if (probe < 0) begin
    send_fail($sformatf("session %0d: no window probe within %0d cycles", s.index, 20 * tick_period));
    return;
  end
  expiry = tick_at_or_before(wire_starts[probe]) + env.globals.rto_max * tick_period;
  tag    = $sformatf("session %0d, order %0d cycles from the probe expiry at %0d", s.index, offset, expiry);

  // Order that fits the window, held unacknowledged
  wait_until(expiry + offset);
  mark = wire_frames.size();
  rtx_hold_peer(s);
  env.queue_order(s.index, 64);
  rtx_next_data(s, mark, 1000, data);
  if (data < 0) begin
    send_fail($sformatf("%s: the order was not sent", tag));
    rtx_release_peer(s);
    return;
  end
  wait_until(wire_ends[data] + PROBE_HOLD);
  s.peer_silent = 0;
  s.ack_policy  = ACK_AT_ONCE;
  item = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt), s.index);
  rtx_wait_fcs(item);
  released = item.fcs_cycle + FIN_ACK_APPLIED;

  // No probe from the segment's /S/ until its ACK is applied
  for (int w = data + 1; w < wire_frames.size(); w++) begin
    yl_frame g;
    if (wire_keys[w] != key || wire_starts[w] > released) continue;
    g = wire_frames[w];
    if (probe_below(g, wire_frames[data].seq))
      send_fail($sformatf("%s: window probe at cycle %0d after the data segment at %0d (%0d bytes at %08x), whose ACK was applied from %0d",
                          tag, wire_starts[w], wire_starts[data], wire_frames[data].payload.size(),
                          wire_frames[data].seq, released));
  end
  reached = expiry >= wire_starts[data] - DECIDE_TO_START - 10 && expiry <= wire_ends[data];
  env.note($sformatf("  %s: data %0d to %0d%s", tag, wire_starts[data], wire_ends[data],
                     reached ? ", expiry during its decision or send" : ""));
  env.wait_cycles(3 * tick_period);
endtask

task automatic no_probe_with_data_outstanding();
  int unsigned     picked[$];
  toe_session      s;
  yl_strat_request arm;
  int              trials;
  int              reached;

  ackt_start_monitors();
  env.orders.gap_percent = 0;
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  s.peer_shift_option = 0;
  open_all(picked);
  env.wait_quiet();
  rtx_timers(2, 2, 10);
  env.write_template(spec_template(0, FIN_PROBE_TEMPLATE, 1));

  // Refused ARM, so that the session probes with nothing waiting
  phase($sformatf("session %0d: window of %0d bytes, ARM of a %0d-byte template", s.index, FIN_PROBE_WINDOW,
                  FIN_PROBE_TEMPLATE));
  s.peer_window = FIN_PROBE_WINDOW;
  env.peer_send_ack(s);
  env.wait_cycles(100);
  spec_arm(s, 0, arm);
  if (arm.accepted || arm.reason != REFUSE_WINDOW) begin
    send_fail($sformatf("ARM %s, expected REFUSE_WINDOW", arm.accepted ? "accepted" : refuse_name(arm.reason)));
    env.close_counters(counters);
    return;
  end

  // Orders a cycle apart up to 15 cycles before the probe expiry. A later order is decided after the
  // probe request rises, so the probe leaves ahead of the segment.
  trials  = 0;
  reached = 0;
  for (int offset = -75; offset <= -15; offset++) begin
    bit hit;
    phase($sformatf("trial %0d: order %0d cycles from the probe expiry", trials + 1, offset));
    probe_data_trial(s, offset, hit);
    trials++;
    if (hit) reached++;
  end
  env.note($sformatf("%0d of %0d trials had the probe expiry during the data segment's decision or send", reached,
                     trials));
  if (reached < 10)
    send_fail($sformatf("only %0d of %0d trials had the probe expiry during the data segment's decision or send, expected at least 10",
                        reached, trials));

  // Open the window, which ends probing
  s.peer_window = 16'hFFFF;
  env.peer_send_ack(s);
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// FIN resend beside a stalled go-back

// Cycles from the expiry to the CANCEL that ends the stall. A FIN resend on an idle port starts
// within one tick period of its expiry tick, well inside the stall.
localparam int FIN_STALL = 1500;

// The armed session holds an unacknowledged order, so its go-back waits while its frame stays armed and
// the walk engine has nothing else to serve. The closing session sends its FIN offset cycles after the
// armed session's order is queued, and only the FIN is outstanding at its expiry. Its go-back has no
// segment to walk, so the FIN resend must start within one tick period of the expiry tick. A trial
// reaches the case when the expiry falls after the armed session's own.
task automatic fin_only_trial(toe_session armed, toe_session f, int offset, output bit reached);
  yl_strat_request arm;
  int        mark;
  int        data;
  int        fin;
  int        resend;
  int        events_from;
  int        armed_resend;
  int        labels[$];
  int        indexes[$];
  longint    start;
  longint    armed_expiry;
  longint    expiry;
  longint    cancel;
  string     tag;

  reached     = 0;
  events_from = event_codes.size();
  mark        = wire_frames.size();
  rtx_hold_peer(armed);
  rtx_hold_peer(f);
  env.own_checks[f.index] = 1;

  // Order of the armed session and FIN of the closing one, offset cycles apart
  start = tick_after(now_cycle(), 1) + FIN_QUEUE_PHASE;
  tag   = $sformatf("session %0d FIN %0d cycles after the order of armed session %0d", f.index, offset,
                    armed.index);
  phase(tag);
  fin = -1;
  if (offset < 0) begin
    wait_until(start);
    send_close_fin(f, mark, 2000, fin);
    wait_until(start - offset);
    env.queue_order(armed.index, 500);
  end else begin
    wait_until(start);
    env.queue_order(armed.index, 500);
    wait_until(start + offset);
    send_close_fin(f, mark, 2000, fin);
  end
  rtx_wait_sent(armed);
  rtx_next_data(armed, mark, 0, data);
  if (fin < 0 || data < 0) begin
    send_fail($sformatf("%s: the order or the FIN was not sent", tag));
    return;
  end

  // Arm once both have left
  wait_until(((wire_ends[fin] > wire_ends[data]) ? wire_ends[fin] : wire_ends[data]) + 20);
  spec_arm(armed, 0, arm);
  if (!arm.accepted) begin
    send_fail($sformatf("%s: ARM refused with %s", tag, refuse_name(arm.reason)));
    return;
  end

  // Expiries of both, and the FIN resend
  armed_expiry = tick_after(wire_ends[data], env.globals.rto_init);
  expiry       = tick_after(wire_ends[fin], env.globals.rto_init);
  wait_until(((armed_expiry > expiry) ? armed_expiry : expiry) + FIN_STALL);
  if (first_event_cycle(f.index, EVT_RETRANSMIT, events_from) >= 0)
    expiry = tick_at_or_before(first_event_cycle(f.index, EVT_RETRANSMIT, events_from));
  if (first_event_cycle(armed.index, EVT_RETRANSMIT, events_from) >= 0)
    armed_expiry = tick_at_or_before(first_event_cycle(armed.index, EVT_RETRANSMIT, events_from));
  cancel = now_cycle();
  void'(env.strat_send(STRAT_CANCEL, armed.index));
  next_wire_frame(armed, data + 1, 2000, armed_resend);
  if (armed_resend >= 0) wait_until(wire_ends[armed_resend] + 20);
  rtx_release_peer(armed);

  // Exactly one FIN resend, soon after the expiry
  fin_session_labels(f, f.segments.size(), fin + 1, tag, labels, indexes);
  resend = -1;
  foreach (labels[i]) begin
    if (labels[i] != FIN_RESENT) continue;
    if (resend >= 0)
      send_fail($sformatf("%s: FIN resent again at cycle %0d after the one at %0d", tag, wire_starts[indexes[i]],
                          wire_starts[resend]));
    else resend = indexes[i];
  end
  reached = expiry > armed_expiry && armed_resend >= 0 && wire_starts[armed_resend] > cancel;
  env.note($sformatf("  %s: expiry on the tick at %0d, armed session's at %0d, its resend at %0d after the CANCEL at %0d, FIN resent at %0d",
                     tag, expiry, armed_expiry, (armed_resend < 0) ? -1 : wire_starts[armed_resend], cancel,
                     (resend < 0) ? -1 : wire_starts[resend]));
  if (resend < 0)
    send_fail($sformatf("%s: no FIN resend after the expiry on the tick at %0d", tag, expiry));
  else if (wire_starts[resend] < expiry || wire_starts[resend] > expiry + tick_period)
    send_fail($sformatf("%s: FIN resent at cycle %0d, %0d cycles after the expiry tick %0d (limit %0d)%s", tag,
                        wire_starts[resend], wire_starts[resend] - expiry, expiry, tick_period,
                        (wire_starts[resend] > cancel) ? ", after the CANCEL that let the armed session's go-back go on" : ""));
  fin_finish(f, events_from);
endtask

task automatic fin_only_resend_not_stalled();
  int unsigned picked[$];
  toe_session  armed;
  int          offsets[$];
  int          trials;
  int          reached;

  fin_setup(15, 60, 12, picked);
  env.globals.resv_limit = 2;
  env.write_reg(REG_RESV_LIMIT, 2);
  armed = env.sessions[picked[0]];
  for (int i = 1; i < picked.size(); i++) fin_pool.push_back(env.sessions[picked[i]]);
  send_open(picked[0:0]);
  env.write_template(spec_template(0, 100, 1));

  offsets = '{-400, -200, -100, 100, 200, 300, 400, 500, 700, 900, 1100};
  trials  = 0;
  reached = 0;
  foreach (offsets[i]) begin
    toe_session f;
    bit         hit;
    fin_next_session(f);
    fin_only_trial(armed, f, offsets[i], hit);
    trials++;
    if (hit) reached++;
  end
  env.note($sformatf("%0d of %0d trials had the FIN expire while the armed session's go-back waited", reached,
                     trials));
  if (reached < 4)
    send_fail($sformatf("only %0d of %0d trials had the FIN expire while the armed session's go-back waited, expected at least 4",
                        reached, trials));
  env.wait_quiet();
  check_registers(picked[0:0]);
  env.close_counters(counters);
endtask
