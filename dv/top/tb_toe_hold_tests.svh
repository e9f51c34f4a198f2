// Held-back send tests, methods of toe_test

task automatic run_hold_test(string name, output bit found);
  found = 1;
  case (name)
    "pure_ack_around_commit":       pure_ack_around_commit();
    "window_closed_in_reservation": window_closed_in_reservation();
    default: found = 0;
  endcase
endtask

// Helpers

// Cycles from handing a frame to the receive driver on an idle lane to its last FCS byte
task automatic hold_rx_latency(yl_rx_item item, longint handed, output int latency);
  rtx_wait_fcs(item);
  latency = int'(item.fcs_cycle - handed);
  env.note($sformatf("  a %0d-byte peer segment handed over in cycle %0d has its last FCS byte in %0d",
                     item.tcp.payload.size(), handed, item.fcs_cycle));
endtask

function void hold_check_fcs(yl_rx_item item, longint want, string tag);
  if (item.fcs_cycle != want)
    env.error($sformatf("%s: peer segment placed with its last FCS byte in cycle %0d, planned for %0d", tag,
                        item.fcs_cycle, want));
endfunction

// In-order data from the exchange peer, as peer_send_data sends it
function yl_rx_item hold_peer_data(toe_session s, int unsigned length);
  yl_frame f;
  f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, s.peer_rcv_nxt);
  f.payload = env.random_bytes(length);
  s.peer_snd_nxt += length;
  s.ack_due = -1;
  s.unacked_segments = 0;
  return env.send_frame(f, s.index);
endfunction

// Receive window of the exchange peer, as it advertises it to the engine
function bit [31:0] hold_peer_window(toe_session s);
  return s.peer_sends_wscale ? {16'd0, s.peer_window} << s.peer_shift_option : {16'd0, s.peer_window};
endfunction

// Pure ACK around a COMMIT

localparam int HOLD_ACK_DATA = 85;
localparam int HOLD_ACK_TEMPLATE = 60;

// One case: the peer's in-order segment ends in cycle c, ARM in c + a, BIND in c + a + 1, COMMIT in
// c + k. A BIND that would meet the COMMIT goes in the cycle after it.
task automatic hold_ack_trial(toe_session s, int a, int k, int latency, output bit failed);
  yl_strat_request arm;
  yl_strat_request binding;
  yl_strat_request commit;
  yl_rx_item       item;
  yl_frame         f;
  string           key;
  string           tag;
  string           seen;
  longint          handed;
  longint          c;
  longint          bind_at;
  longint          ready;
  longint          spec_start;
  longint          spec_point;
  longint          previous_end;
  int              mark;
  int              spec_index;
  int              between;
  int              acked_by;
  int unsigned     errors_before;
  bit [31:0]       pre;
  bit [31:0]       rcv_after;
  bit [31:0]       peer_rcv;
  bit [31:0]       window;

  failed        = 0;
  errors_before = env.error_count;
  mark          = wire_frames.size();
  key           = session_key(s);
  pre           = s.snd_nxt;
  peer_rcv      = s.peer_rcv_nxt;
  window        = hold_peer_window(s);
  if (s.snd_una != s.snd_nxt || s.commit_tail != s.snd_nxt || peer_rcv != pre || s.rcv_nxt != s.peer_snd_nxt)
    env.error($sformatf("session %0d not quiet before the case: snd_una %08x snd_nxt %08x commit tail %08x", s.index,
                        s.snd_una, s.snd_nxt, s.commit_tail));

  // Hand the segment over and place the requests around its last FCS byte
  spec_edge(handed);
  c       = handed + latency;
  bind_at = (k == a + 1) ? c + k + 1 : c + a + 1;
  tag     = $sformatf("ARM in c%s%0d, COMMIT in c + %0d (c = %0d, snd_nxt %08x)", (a < 0) ? " - " : " + ",
                      (a < 0) ? -a : a, k, c, pre);
  item      = hold_peer_data(s, HOLD_ACK_DATA);
  rcv_after = s.peer_snd_nxt;
  arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, c + a);
  if (bind_at < c + k) begin
    binding = env.strat_send(STRAT_BIND, s.index, 0, hold_field(), spec_value(), bind_at);
    commit = env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, c + k);
  end else begin
    commit = env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, c + k);
    binding = env.strat_send(STRAT_BIND, s.index, 0, hold_field(), spec_value(), bind_at);
  end
  env.strat_wait(arm);
  env.strat_wait(commit);
  env.strat_wait(binding);
  rtx_wait_fcs(item);
  hold_check_fcs(item, c, tag);
  if (!arm.accepted || !commit.accepted || !binding.accepted) begin
    env.error($sformatf("%s: ARM answered %0s, BIND %0s, COMMIT %0s, expected all accepted", tag,
                        arm.accepted ? "accepted" : refuse_name(arm.reason),
                        binding.accepted ? "accepted" : refuse_name(binding.reason),
                        commit.accepted ? "accepted" : refuse_name(commit.reason)));
    failed = 1;
    spec_wait_idle();
    env.wait_quiet();
    return;
  end
  spec_wait_start();
  while (env.lane_spec != null) @(posedge env.misc.clk);
  env.wait_quiet();

  // Find the speculative frame and what was on the lane before it
  spec_index = -1;
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == key && wire_frames[i].payload.size() == HOLD_ACK_TEMPLATE && spec_index < 0) spec_index = i;
  if (spec_index < 0) begin
    env.error($sformatf("%s: no speculative frame on the lane", tag));
    failed = 1;
    return;
  end
  spec_start = wire_starts[spec_index];
  spec_point = spec_start + 1 + (54 + 4 * s.vlan_en + HOLD_ACK_TEMPLATE - 1) / 8;
  ready      = (c + k > c + a + 3) ? c + k : c + a + 3;
  previous_end = -1;
  between      = 0;
  for (int i = mark; i < spec_index; i++) begin
    if (wire_ends[i] > previous_end) previous_end = wire_ends[i];
    if (wire_starts[i] >= ready) between++;
  end

  // An idle port at max(t, r + 3) starts the frame two cycles later, a busy one takes one frame first
  if (previous_end <= ready - 1 && between == 0) begin
    if (spec_start != ready + 2)
      env.error($sformatf("%s: speculative /S/ in cycle %0d, expected %0d on an idle port", tag, spec_start,
                          ready + 2));
  end else if (between > 1) begin
    env.error($sformatf("%s: %0d frames started between max(COMMIT, ARM + 3) = %0d and the speculative /S/ in %0d",
                        tag, between, ready, spec_start));
  end

  // Walk the session's frames as the peer takes them (RFC 9293, section 3.10.7.4)
  acked_by = -1;
  seen     = "";
  for (int i = mark; i < wire_frames.size(); i++) begin
    bit [31:0] want;
    bit        acceptable;
    string     when;
    if (wire_keys[i] != key) continue;
    f = wire_frames[i];
    seen = {seen, $sformatf(" [/S/ %0d seq %08x ack %08x len %0d]", wire_starts[i], f.seq, f.ack, f.payload.size())};
    if (i == spec_index) begin
      if (f.seq != pre)
        env.error($sformatf("%s: speculative frame at %08x, expected snd_nxt %08x", tag, f.seq, pre));
      acceptable = f.seq == peer_rcv;
      if (acceptable) peer_rcv += f.payload.size();
    end else begin
      if (f.flags != TCP_ACK || f.payload.size() != 0) begin
        env.error($sformatf("%s: unexpected frame %s at cycle %0d", tag, f.describe(), wire_starts[i]));
        continue;
      end

      // snd_nxt at the start of a pure ACK, as the commit point moves it
      want = (wire_starts[i] > spec_point) ? pre + HOLD_ACK_TEMPLATE : pre;
      when = (wire_starts[i] > spec_point) ? "after the commit point" : "ahead of the speculative frame";
      if (f.seq != want)
        env.error($sformatf("%s: pure ACK with /S/ in cycle %0d %s carries sequence %08x, expected snd_nxt %08x (speculative /S/ %0d, commit point %0d)",
                            tag, wire_starts[i], when, f.seq, want, spec_start, spec_point));
      acceptable = (window == 0) ? f.seq == peer_rcv : seq_not_after(peer_rcv, f.seq) && seq_before(f.seq, peer_rcv + window);
    end
    if (!acceptable) begin
      env.error($sformatf("%s: the peer drops %s with /S/ in cycle %0d, its rcv_nxt being %08x", tag, f.describe(),
                          wire_starts[i], peer_rcv));
      continue;
    end
    if (acked_by < 0 && seq_not_after(rcv_after, f.ack)) acked_by = i;
  end
  if (acked_by < 0)
    env.error($sformatf("%s: no frame the peer accepts acknowledges the %0d bytes up to %08x, frames seen:%s", tag,
                        HOLD_ACK_DATA, rcv_after, seen));
  failed = env.error_count != errors_before;
  env.note($sformatf("  %s: %0s, frames:%s", tag, failed ? "FAILED" : "ok", seen));
endtask

// Used field of template 0
function int unsigned hold_field();
  for (int f = 0; f < NUM_FIELDS; f++) if (env.templates[0].used[f]) return f;
  return 0;
endfunction

task automatic pure_ack_around_commit();
  int unsigned picked[$];
  toe_session  s;
  toe_template shape;
  yl_rx_item   item;
  longint      handed;
  int          latency;
  int          cases[$];
  int          failures[$];
  int          total;

  rtx_start_monitors();
  env.globals.resv_limit = 0;
  env.write_reg(REG_RESV_LIMIT, 0);
  spec_open(1, picked, 1);
  s = env.sessions[picked[0]];

  phase("60-byte template with one 4-byte field");
  shape = new(0);
  shape.length = HOLD_ACK_TEMPLATE;
  foreach (shape.payload[i]) shape.payload[i] = 8'($urandom);
  shape.used[0]   = 1;
  shape.width[0]  = 4;
  shape.offset[0] = $urandom_range(HOLD_ACK_TEMPLATE - 2 - 4);
  env.write_template(shape);

  phase("time an 85-byte peer segment on the idle receive lane");
  spec_edge(handed);
  item = hold_peer_data(s, HOLD_ACK_DATA);
  hold_rx_latency(item, handed, latency);
  if (latency < 8) env.error($sformatf("receive latency %0d too short to place an ARM in c - 4", latency));
  env.wait_quiet();

  // The case of the report first, then every pair, the ARM from c - 4 to c + 6 and the COMMIT from c + 4 to c + 10
  cases.push_back(0);
  cases.push_back(7);
  for (int a = -4; a <= 6; a++)
    for (int k = 4; k <= 10; k++)
      if (k > a && !(a == 0 && k == 7)) begin
        cases.push_back(a);
        cases.push_back(k);
      end
  total = cases.size() / 2;
  for (int i = 0; i < cases.size(); i += 2) begin
    bit failed;
    phase($sformatf("case %0d of %0d: ARM in c %0s %0d, COMMIT in c + %0d", i / 2 + 1, total,
                    (cases[i] < 0) ? "-" : "+", (cases[i] < 0) ? -cases[i] : cases[i], cases[i+1]));
    hold_ack_trial(s, cases[i], cases[i+1], latency, failed);
    if (failed) begin
      failures.push_back(cases[i]);
      failures.push_back(cases[i+1]);
    end
  end
  begin
    string list;
    list = "";
    for (int i = 0; i < failures.size(); i += 2) list = {list, $sformatf(" (%0d,%0d)", failures[i], failures[i+1])};
    env.note($sformatf("%0d of %0d cases failed%s%s", failures.size() / 2, total, (list == "") ? "" : ", (a,k):", list));
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// Data held through another session's reservation while the window closes

localparam int HOLD_ORDER_BYTES = 397;

// First tick after the ARM's response, counted from the ARM
localparam int HOLD_FIRST_TICK = 34;

// One case: ARM of the armed session in cycle r, never committed, an order of the data session with its
// first beat in r + 4, and the data session's peer closing its window with an ACK that ends in r + d
task automatic hold_window_trial(toe_session s, toe_session armed, int d, int latency, output bit failed);
  yl_strat_request arm;
  yl_strat_request cancel;
  yl_rx_item       item;
  yl_rx_item       reopen;
  yl_frame         f;
  toe_segment      segment;
  string           key;
  string           tag;
  longint          r;
  longint          c;
  longint          lapse;
  longint          limit;
  longint          probe_at;
  longint          handed;
  int              mark;
  int              index;
  int              data_index;
  int unsigned     errors_before;
  bit [31:0]       una;

  failed        = 0;
  errors_before = env.error_count;
  mark          = wire_frames.size();
  key           = session_key(s);
  una           = s.snd_una;
  if (s.snd_una != s.snd_nxt || s.commit_tail != s.snd_nxt || s.peer_rcv_nxt != s.snd_nxt)
    env.error($sformatf("session %0d not quiet before the case", s.index));

  // Place the ARM so that the reservation lapses at the second tick after its response
  r     = tick_after(now_cycle() + 60, 1) - HOLD_FIRST_TICK;
  lapse = tick_after(r + STRAT_RSP_LATENCY, 2);
  c     = r + d;
  tag   = $sformatf("ARM of session %0d in r = %0d, order of %0d bytes for session %0d from r + 4, zero-window ACK ending in r + %0d",
                    armed.index, r, HOLD_ORDER_BYTES, s.index, d);
  if (d - latency <= 5) env.error($sformatf("%s: the ACK cannot be placed %0d cycles after the ARM", tag, d));
  arm = env.strat_send(STRAT_ARM, armed.index, 0, 0, 0, r);

  // Order with its first beat in r + 4
  wait_until(r + 4);
  #1;
  env.queue_order(s.index, HOLD_ORDER_BYTES);

  // ACK = snd_una with window 0, last FCS byte in r + d
  wait_until(c - latency);
  #2;
  s.peer_window = 0;
  item = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, una), s.index);
  env.strat_wait(arm);
  rtx_wait_fcs(item);
  hold_check_fcs(item, c, tag);
  if (!arm.accepted) begin
    env.error($sformatf("%s: ARM answered %0s, expected accepted", tag, refuse_name(arm.reason)));
    failed = 1;
  end
  limit = now_cycle() + 2000;
  while ((s.segments.size() == 0 || s.segments[$].seq != una) && now_cycle() < limit) @(posedge env.misc.clk);
  if (s.segments.size() == 0 || s.segments[$].seq != una) begin
    env.error($sformatf("%s: the order was not committed", tag));
    failed = 1;
    return;
  end
  segment = s.segments[$];
  if (s.ingress_first != r + 4)
    env.error($sformatf("%s: order first beat taken in cycle %0d, planned for %0d", tag, s.ingress_first, r + 4));
  env.note($sformatf("  order first beat in cycle %0d, last in %0d, ACK ends in %0d, reservation lapses in %0d",
                     s.ingress_first, segment.committed, item.fcs_cycle, lapse));

  // No data before the window opens: wait for the first window probe, or a data frame in its place
  probe_at   = -1;
  data_index = -1;
  index      = mark;
  limit      = lapse + (env.globals.rto_init + 3) * TICK_CYCLES;
  while (probe_at < 0 && data_index < 0 && now_cycle() < limit) begin
    for (; index < wire_frames.size(); index++) begin
      if (wire_keys[index] != key) continue;
      f = wire_frames[index];
      if (f.payload.size() != 0 && data_index < 0) data_index = index;
      if (f.payload.size() == 0 && f.seq == una - 1 && probe_at < 0) probe_at = wire_starts[index];
    end
    @(posedge env.misc.clk);
  end
  if (data_index >= 0) begin
    f = wire_frames[data_index];
    if (wire_starts[data_index] > c + EDGE_SLACK)
      env.error($sformatf("%s: %0d data bytes at %08x sent with /S/ in cycle %0d, %0d cycles after the ACK that set the window to 0 (edge snd_una + 0 = %08x), reservation lapse in %0d. Expected the segment to wait for the window, with the probe timer running",
                          tag, f.payload.size(), f.seq, wire_starts[data_index], wire_starts[data_index] - c, una,
                          lapse));
  end else if (probe_at < 0) begin
    env.error($sformatf("%s: neither a window probe nor the data by cycle %0d", tag, limit));
  end else begin
    env.note($sformatf("  window probe with /S/ in cycle %0d, no data sent into the closed window", probe_at));
  end

  // Open the window and expect the whole segment after it
  s.peer_window = 16'hFFFF;
  spec_edge(handed);
  reopen = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt), s.index);
  rtx_wait_fcs(reopen);
  if (data_index < 0) begin
    rtx_next_data(s, mark, 400, data_index);
    if (data_index < 0) begin
      env.error($sformatf("%s: no data within 400 cycles of the window update ending in cycle %0d", tag,
                          reopen.fcs_cycle));
    end else begin
      f = wire_frames[data_index];
      if (wire_starts[data_index] <= reopen.fcs_cycle || f.seq != una || f.payload.size() != HOLD_ORDER_BYTES)
        env.error($sformatf("%s: after the window update ending in cycle %0d, %s with /S/ in %0d, expected %0d bytes at %08x after it",
                            tag, reopen.fcs_cycle, f.describe(), wire_starts[data_index], HOLD_ORDER_BYTES, una));
      else
        env.note($sformatf("  window update ends in cycle %0d, %0d bytes sent with /S/ in %0d", reopen.fcs_cycle,
                           f.payload.size(), wire_starts[data_index]));
    end
  end
  cancel = env.strat_send(STRAT_CANCEL, armed.index);
  env.strat_wait(cancel);
  env.wait_quiet();

  // The peer holds the whole order once
  if (s.peer_rcv_nxt != una + HOLD_ORDER_BYTES || s.peer_received.size() < HOLD_ORDER_BYTES ||
      s.peer_received[s.peer_received.size() - HOLD_ORDER_BYTES:$] != segment.data)
    env.error($sformatf("%s: the peer's stream ends at %08x, expected the %0d bytes of the order up to %08x", tag,
                        s.peer_rcv_nxt, HOLD_ORDER_BYTES, una + HOLD_ORDER_BYTES));
  failed = failed || env.error_count != errors_before;
  env.note($sformatf("  %s: %0s", tag, failed ? "FAILED" : "ok"));
endtask

task automatic window_closed_in_reservation();
  int unsigned picked[$];
  toe_session  s;
  toe_session  armed;
  yl_rx_item   item;
  longint      handed;
  int          latency;
  int          ends[$];
  int          failures[$];

  rtx_start_monitors();
  env.globals.resv_limit = 2;
  env.write_reg(REG_RESV_LIMIT, 2);
  env.orders.gap_percent = 0;
  spec_open(2, picked, 1);
  rtx_timers(2, 8, 4);
  s     = env.sessions[picked[0]];
  armed = env.sessions[picked[1]];
  env.write_template(spec_template(0, 60, 1));

  phase("time a peer ACK on the idle receive lane");
  spec_edge(handed);
  item = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt), s.index);
  hold_rx_latency(item, handed, latency);
  env.wait_quiet();

  // The case of the report first, then ACK ends from r + 44 to r + 120
  ends = '{66, 44, 50, 56, 60, 62, 64, 65, 67, 68, 70, 74, 80, 90, 100, 110, 120};
  foreach (ends[i]) begin
    bit failed;
    phase($sformatf("case %0d of %0d: zero-window ACK ending in r + %0d", i + 1, ends.size(), ends[i]));
    failed = 0;
    hold_window_trial(s, armed, ends[i], latency, failed);
    if (failed) failures.push_back(ends[i]);
  end
  begin
    string list;
    list = "";
    foreach (failures[i]) list = {list, $sformatf(" %0d", failures[i])};
    env.note($sformatf("%0d of %0d cases failed%s%s", failures.size(), ends.size(),
                       (list == "") ? "" : ", zero-window ACK ending in r +", list));
  end
  check_registers(picked);
  env.close_counters(counters);
endtask
