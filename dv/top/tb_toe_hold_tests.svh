// Held-back send tests, methods of toe_test

task automatic run_hold_test(string name, output bit found);
  found = 1;
  case (name)
    "pure_ack_around_commit":       pure_ack_around_commit();
    "window_closed_in_reservation": window_closed_in_reservation();
    "covered_resend_in_reservation": covered_resend_in_reservation();
    "no_ack_after_close":           no_ack_after_close();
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

// Where the first pure ACK of a case left
localparam int HOLD_BRANCH_NONE = 0;
localparam int HOLD_BRANCH_AHEAD = 1;
localparam int HOLD_BRANCH_AFTER = 2;

function string hold_branch_name(int branch);
  case (branch)
    HOLD_BRANCH_AHEAD: return "pure ACK ahead of the speculative frame";
    HOLD_BRANCH_AFTER: return "pure ACK after the commit point";
    default:           return "no pure ACK, the speculative frame acknowledges";
  endcase
endfunction

// One case: the peer's in-order segment ends in cycle c, ARM in c + a, BIND in c + a + 1, COMMIT in
// c + k. A BIND that would meet the COMMIT goes in the cycle after it.
task automatic hold_ack_trial(toe_session s, int a, int k, int latency, output bit failed, output int branch);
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
  int              first_ack;
  int unsigned     longest;
  int unsigned     errors_before;
  bit [31:0]       pre;
  bit [31:0]       rcv_after;
  bit [31:0]       peer_rcv;
  bit [31:0]       window;

  failed        = 0;
  branch        = HOLD_BRANCH_NONE;
  errors_before = env.error_count;
  mark          = wire_frames.size();
  key           = session_key(s);
  longest       = env.longest_frame();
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
  acked_by  = -1;
  first_ack = -1;
  seen      = "";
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
      if (first_ack < 0) first_ack = i;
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

  // A pure ACK granted before the COMMIT goes first, and the armed frame follows within the busy-port bound
  if (first_ack < 0) begin
    branch = HOLD_BRANCH_NONE;
  end else if (wire_starts[first_ack] < spec_start) begin
    branch = HOLD_BRANCH_AHEAD;
    if (wire_frames[first_ack].seq != pre)
      env.error($sformatf("%s: pure ACK ahead of the speculative frame with /S/ in %0d carries %08x, expected %08x",
                          tag, wire_starts[first_ack], wire_frames[first_ack].seq, pre));
    if (spec_start > ready + longest + 3)
      env.error($sformatf("%s: speculative /S/ in cycle %0d behind the pure ACK of cycle %0d, limit max(COMMIT, ARM + 3) = %0d plus %0d words + 3",
                          tag, spec_start, wire_starts[first_ack], ready, longest));
  end else begin
    branch = HOLD_BRANCH_AFTER;
  end
  failed = env.error_count != errors_before;
  env.note($sformatf("  %s: %0s, %0s, frames:%s", tag, failed ? "FAILED" : "ok", hold_branch_name(branch), seen));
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
  int          ran[3];
  int          failed_in[3];
  int          late[8] = '{15, 16, 17, 18, 20, 22, 25, 30};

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

  // The case of the report first, then every pair, the ARM from c - 4 to c + 6 and the COMMIT from c + 4 to c + 10,
  // then early ARMs with the COMMIT 15 to 30 cycles after c, after the pure ACK has been granted
  cases.push_back(0);
  cases.push_back(7);
  for (int a = -4; a <= 6; a++)
    for (int k = 4; k <= 10; k++)
      if (k > a && !(a == 0 && k == 7)) begin
        cases.push_back(a);
        cases.push_back(k);
      end
  for (int a = -4; a <= 2; a += 2)
    foreach (late[i]) begin
      cases.push_back(a);
      cases.push_back(late[i]);
    end
  total = cases.size() / 2;
  for (int i = 0; i < cases.size(); i += 2) begin
    bit failed;
    int branch;
    phase($sformatf("case %0d of %0d: ARM in c %0s %0d, COMMIT in c + %0d", i / 2 + 1, total,
                    (cases[i] < 0) ? "-" : "+", (cases[i] < 0) ? -cases[i] : cases[i], cases[i+1]));
    hold_ack_trial(s, cases[i], cases[i+1], latency, failed, branch);
    ran[branch]++;
    if (failed) begin
      failures.push_back(cases[i]);
      failures.push_back(cases[i+1]);
      failed_in[branch]++;
    end
  end
  begin
    string list;
    list = "";
    for (int i = 0; i < failures.size(); i += 2) list = {list, $sformatf(" (%0d,%0d)", failures[i], failures[i+1])};
    for (int b = HOLD_BRANCH_NONE; b <= HOLD_BRANCH_AFTER; b++)
      env.note($sformatf("%s: %0d cases, %0d failed", hold_branch_name(b), ran[b], failed_in[b]));
    if (ran[HOLD_BRANCH_AHEAD] == 0) env.error("no case sent the pure ACK ahead of the speculative frame");
    if (ran[HOLD_BRANCH_AFTER] == 0) env.error("no case sent the pure ACK after the commit point");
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
  limit      = lapse + (env.globals.rto_init + 3) * tick_period;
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

// Resend covered by an ACK while it waits behind another session's reservation

localparam int HOLD_RESEND_BYTES = 120;
localparam int HOLD_RESEND_RECORDS = 3;

// A request that changes in cycle n withdraws its frame unless the frame's tx_start is in n + 2 or earlier,
// and an ACK reaches the scheduler's request register within 6 cycles of its last FCS byte, so the last
// tx_start of a covered resend is c + 8 and its last /S/ c + 9
localparam int HOLD_ACK_TO_REQUEST = 6;
localparam int HOLD_WITHDRAW_REACH = 2;
localparam int HOLD_LAST_COVERED_START = HOLD_ACK_TO_REQUEST + HOLD_WITHDRAW_REACH + 1;

// The arm checks see the ACK from c + 5, and the go-back then ends within 3 cycles per remaining record
localparam int HOLD_ARM_SEES_ACK = 5;
localparam int HOLD_GOBACK_END = HOLD_ARM_SEES_ACK + 3 * HOLD_RESEND_RECORDS;

// Expiry tick counted from the end of the first send, measured once
int hold_resend_tick;

// Orders queued at a fixed phase after a tick while the peer holds its ACKs, so that their expiry tick
// repeats from round to round. Returns the index of the first send.
task automatic hold_resend_orders(toe_session s, output int first, output bit [31:0] una);
  string key;
  int    mark;
  rtx_hold_peer(s);
  wait_until(tick_after(now_cycle(), 1) + 20);
  una  = s.commit_tail;
  mark = wire_frames.size();
  repeat (HOLD_RESEND_RECORDS) env.queue_order(s.index, HOLD_RESEND_BYTES);
  rtx_wait_sent(s);
  env.wait_cycles(4);
  key   = session_key(s);
  first = -1;
  for (int i = mark; i < wire_frames.size() && first < 0; i++)
    if (wire_keys[i] == key && wire_frames[i].seq == una && wire_frames[i].payload.size() == HOLD_RESEND_BYTES)
      first = i;
  if (first < 0) env.error($sformatf("session %0d: first send of the order at %08x not seen", s.index, una));
endtask

// Measure the expiry tick and the receive latency of a pure ACK once, with nothing reserved
task automatic hold_resend_calibrate(toe_session s, output int latency);
  yl_rx_item item;
  longint    handed;
  int        first;
  int        resend;
  bit [31:0] una;

  latency = 0;
  hold_resend_orders(s, first, una);
  if (first < 0) return;
  resend = first;
  do rtx_next_data(s, resend + 1, (env.globals.rto_init + 3) * tick_period, resend);
  while (resend >= 0 && wire_frames[resend].seq != una);
  if (resend < 0) begin
    env.error($sformatf("session %0d: the order at %08x was not resent", s.index, una));
    hold_resend_tick = env.globals.rto_init;
  end else begin
    hold_resend_tick = rtx_tick_number(wire_ends[first], wire_starts[resend]);
    if (hold_resend_tick != env.globals.rto_init && hold_resend_tick != env.globals.rto_init + 1)
      env.error($sformatf("session %0d: resent after tick %0d from the first send, RTO_INIT %0d", s.index,
                          hold_resend_tick, env.globals.rto_init));
  end
  env.note($sformatf("  first send ends in cycle %0d, go-back resend with /S/ in %0d, expiry on tick %0d after it",
                     wire_ends[first], (resend < 0) ? -1 : wire_starts[resend], hold_resend_tick));

  // Acknowledge everything with a pure ACK on the idle receive lane and time it
  env.wait_cycles(400);
  spec_edge(handed);
  item = rtx_peer_ack(s, s.peer_rcv_nxt);
  s.peer_silent = 0;
  s.ack_policy  = ACK_AT_ONCE;
  hold_rx_latency(item, handed, latency);
  env.wait_quiet();
endtask

// One case: session s has its orders outstanding, their go-back starts with the expiry tick in cycle n, the
// other session is armed in n + 1 and never committed, so the first resend waits in the prep slot until the
// lapse L, and the peer's ACK of every outstanding byte has its last FCS byte in c = n + offset
task automatic hold_resend_trial(toe_session s, toe_session other, int offset, int latency, output bit failed,
                                 output int resends, output int kind);
  yl_strat_request arm;
  yl_strat_request cancel;
  yl_strat_request own_arm;
  yl_strat_request commit;
  yl_rx_item       item;
  yl_frame         f;
  string           key;
  string           tag;
  string           seen;
  longint          n;
  longint          r;
  longint          c;
  longint          lapse;
  longint          event_at;
  longint          last_point;
  longint          bound;
  longint          own_at;
  longint          at;
  int              mark;
  int              events_from;
  int              reasons_from;
  int              first;
  int              index;
  int              first_resend;
  int unsigned     errors_before;
  bit              may_start;
  bit              must_start;
  bit [31:0]       una;
  bit [31:0]       ack;
  bit [31:0]       order_seq;

  failed        = 0;
  resends       = 0;
  kind          = 0;
  errors_before = env.error_count;
  mark          = wire_frames.size();
  events_from   = event_codes.size();
  reasons_from  = rtx_event_codes.size();
  key           = session_key(s);

  // Outstanding orders and the expiry they lead to
  hold_resend_orders(s, first, una);
  if (first < 0) begin
    failed = 1;
    rtx_release_peer(s);
    env.wait_quiet();
    return;
  end
  ack   = s.commit_tail;
  n     = tick_after(wire_ends[first], hold_resend_tick);
  r     = n + 1;
  lapse = tick_after(r + STRAT_RSP_LATENCY, env.globals.resv_limit);
  c     = n + offset;
  tag   = $sformatf("expiry tick n = %0d, ARM of session %0d in n + 1, lapse L = n + %0d, ACK of %08x..%08x ending in c = n + %0d = L %0s %0d",
                    n, other.index, lapse - n, una, ack, offset, (c < lapse) ? "-" : "+",
                    (c < lapse) ? lapse - c : c - lapse);
  may_start  = c + HOLD_ACK_TO_REQUEST + HOLD_WITHDRAW_REACH >= lapse + 2;
  must_start = c >= lapse + 2;
  kind       = must_start ? 2 : may_start ? 1 : 0;
  if (r <= now_cycle() + 2 || c - latency <= now_cycle() + 2) begin
    env.error($sformatf("%s: cannot be placed, the orders were sent by cycle %0d", tag, now_cycle()));
    failed = 1;
    rtx_release_peer(s);
    env.wait_quiet();
    return;
  end

  // ARM of the other session right after the expiry, then the ACK
  arm = env.strat_send(STRAT_ARM, other.index, 0, 0, 0, r);
  wait_until(c - latency);
  #2;
  item = rtx_peer_ack(s, ack);
  env.strat_wait(arm);
  rtx_wait_fcs(item);
  hold_check_fcs(item, c, tag);
  if (!arm.accepted) env.error($sformatf("%s: ARM of session %0d answered %0s, expected accepted", tag, other.index,
                                         refuse_name(arm.reason)));

  // The go-back must have started at tick n
  event_at = first_event_cycle(s.index, EVT_RETRANSMIT, events_from);
  if (event_at <= n || event_at >= n + tick_period)
    env.error($sformatf("%s: RETRANSMIT event of session %0d in cycle %0d, expected between the expiry tick and the next",
                        tag, s.index, event_at));

  // A resend granted in L + 1 starts in L + 2 and ends at its commit point, and the retransmission is in progress up to there
  last_point = lapse + 3 + 1 + (54 + 4 * s.vlan_en + HOLD_RESEND_BYTES - 1) / 8;
  bound      = c + HOLD_GOBACK_END + 1;
  if (may_start && last_point + 1 > bound) bound = last_point + 1;
  own_at = bound - 1;
  if (own_at < lapse + 2) own_at = lapse + 2;

  // CANCEL the other frame, then ARM session s with its check cycle on the bound
  wait_until(own_at - 8);
  cancel  = env.strat_send(STRAT_CANCEL, other.index, 0, 0, 0, own_at - 1);
  own_arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, own_at);
  env.strat_wait(cancel);
  env.strat_wait(own_arm);

  // Let the peer acknowledge again once a resend granted before the ACK has ended
  s.peer_silent = 0;
  s.ack_policy  = ACK_AT_ONCE;
  if (!cancel.accepted)
    env.error($sformatf("%s: CANCEL of session %0d in cycle %0d answered %0s", tag, other.index, own_at - 1,
                        refuse_name(cancel.reason)));
  if (!own_arm.accepted) begin
    env.error($sformatf("%s: ARM of session %0d in cycle %0d (check cycle %0d) answered %0s, expected accepted from check cycle %0d (every byte acknowledged at c, go-back ends by c + %0d%0s)",
                        tag, s.index, own_at, own_at + 1, refuse_name(own_arm.reason), bound, HOLD_GOBACK_END,
                        may_start ? $sformatf(", a resend granted in L + 1 passes its commit point in %0d", last_point) : ""));

    // Drop the frame the model armed for the expected acceptance, so that the sweep goes on
    if (env.spec.phase != SPEC_IDLE && env.spec.session == s.index) env.spec = new();
  end else begin
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[0], at + 1);
    commit = env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at);
    env.strat_wait(commit);
    if (!commit.accepted)
      env.error($sformatf("%s: COMMIT of session %0d answered %0s", tag, s.index, refuse_name(commit.reason)));
  end
  spec_wait_idle();

  // A new order follows
  order_seq = s.commit_tail;
  env.queue_order(s.index, 200);
  rtx_next_data(s, wire_frames.size(), 2000, index);
  while (index >= 0 && wire_frames[index].seq != order_seq) rtx_next_data(s, index + 1, 2000, index);
  if (index < 0 || wire_frames[index].payload.size() != 200)
    env.error($sformatf("%s: the order of 200 bytes at %08x queued afterwards was not sent", tag, order_seq));
  env.wait_quiet();

  // Walk the session's data frames: a resend of a covered segment may start only up to c + 9
  seen         = "";
  first_resend = -1;
  for (int i = mark; i < wire_frames.size(); i++) begin
    if (wire_keys[i] == session_key(other)) begin
      f = wire_frames[i];
      env.error($sformatf("%s: session %0d sent %s with /S/ in cycle %0d", tag, other.index, f.describe(),
                          wire_starts[i]));
      continue;
    end
    if (wire_keys[i] != key) continue;
    f = wire_frames[i];
    if (f.payload.size() == 0 || !seq_before(f.seq, ack) || seq_before(f.seq, una)) continue;
    if (wire_starts[i] < n) continue;
    resends++;
    seen = {seen, $sformatf(" [/S/ %0d seq %08x len %0d]", wire_starts[i], f.seq, f.payload.size())};
    if (first_resend < 0) first_resend = i;
    if (wire_starts[i] > c + HOLD_LAST_COVERED_START)
      env.error($sformatf("%s: resend of %0d bytes at %08x, wholly covered by the ACK, with /S/ in cycle %0d = c + %0d, expected none after c + %0d (ACK in the request register by c + %0d, withdrawn unless granted 2 cycles later)",
                          tag, f.payload.size(), f.seq, wire_starts[i], wire_starts[i] - c, HOLD_LAST_COVERED_START,
                          HOLD_ACK_TO_REQUEST));
    if (wire_starts[i] < lapse + 3)
      env.error($sformatf("%s: resend at %08x with /S/ in cycle %0d, before L + 3 = %0d while session %0d reserves the port",
                          tag, f.seq, wire_starts[i], lapse + 3, other.index));
  end

  // One RTO expiry, so one RETRANSMIT event, whether or not a resend left
  if (count_events(s.index, EVT_RETRANSMIT, events_from) != 1 ||
      rtx_event_reason(s.index, EVT_RETRANSMIT, reasons_from) != 8'h01)
    env.error($sformatf("%s: %0d RETRANSMIT events of session %0d, expected one with reason RTO", tag,
                        count_events(s.index, EVT_RETRANSMIT, events_from), s.index));
  s.rtx_allowance = s.rtx_events;

  // Granted in L + 1 with tx_start in L + 2 before the ACK arrived, the first resend must leave in L + 3
  if (must_start && (first_resend < 0 || wire_starts[first_resend] != lapse + 3 || wire_frames[first_resend].seq != una))
    env.error($sformatf("%s: the first resend, prepared before the lapse and granted before the ACK, not seen with /S/ in L + 3 = %0d at %08x, resends seen:%s",
                        tag, lapse + 3, una, (seen == "") ? " none" : seen));
  failed = env.error_count != errors_before;
  env.note($sformatf("  %s: %0s, ARM of session %0d checked in %0d (bound %0d), resends:%s", tag,
                     failed ? "FAILED" : "ok", s.index, own_at + 1, bound, (seen == "") ? " none" : seen));
endtask

task automatic covered_resend_in_reservation();
  int unsigned picked[$];
  toe_session  s;
  toe_session  other;
  int          latency;
  int          offsets[$];
  int          failures[$];
  int          cases[3];
  int          resends[3];

  rtx_start_monitors();
  env.globals.resv_limit = 2;
  env.write_reg(REG_RESV_LIMIT, 2);
  env.orders.gap_percent = 0;
  spec_open(2, picked, 1);
  rtx_timers(3, 24, 4);
  s     = env.sessions[picked[0]];
  other = env.sessions[picked[1]];
  env.write_template(spec_template(0, 60, 1));

  phase("calibrate the expiry tick and the receive latency of a pure ACK");
  hold_resend_calibrate(s, latency);

  // The reservation lasts from n + 5 to L = n + 200, the waiting resend has its tx_start in L + 2 at the
  // earliest, and a covered resend may still start when c + 8 >= L + 2
  offsets = '{100, 16, 20, 30, 45, 60, 80, 120, 140, 160, 175, 185, 188, 190, 191, 192, 193, 194, 196, 198, 200, 201,
              202, 203};
  foreach (offsets[i]) begin
    bit failed;
    int count;
    int kind;
    phase($sformatf("case %0d of %0d: ACK of every outstanding byte ending %0d cycles after the expiry tick",
                    i + 1, offsets.size(), offsets[i]));
    hold_resend_trial(s, other, offsets[i], latency, failed, count, kind);
    cases[kind]++;
    resends[kind] += count;
    if (failed) failures.push_back(offsets[i]);
  end
  begin
    string list;
    list = "";
    foreach (failures[i]) list = {list, $sformatf(" %0d", failures[i])};
    env.note($sformatf("ACK up to L - 7, no resend allowed: %0d cases, %0d resends", cases[0], resends[0]));
    env.note($sformatf("ACK from L - 6 to L + 1, a resend may start: %0d cases, %0d resends", cases[1], resends[1]));
    env.note($sformatf("ACK from L + 2, after the first resend started, the resend required: %0d cases, %0d resends",
                       cases[2], resends[2]));
    if (cases[0] == 0 || cases[2] == 0) env.error("the sweep missed the ACK up to L - 7 or from L + 2");
    env.note($sformatf("%0d of %0d cases failed%s%s", failures.size(), offsets.size(),
                       (list == "") ? "" : ", ACK ending n +", list));
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// Pure ACK of a session that closes while the ACK waits for the port

localparam int HOLD_CLOSE_LONG = 1460;
localparam int HOLD_CLOSE_SHORT = 1000;
localparam int HOLD_CLOSE_DATA = 40;

// The segment that calls for the ACK is handed over this many cycles after the last beat of the short
// order, so that the short order's frame is decided before the ACK is requested
localparam int HOLD_CLOSE_TRIGGER_AFTER = 20;

// An accepted RST with its last FCS byte in cycle c kills the session in c + 4 or c + 5, and the ACK of the
// FIN in LAST_ACK takes the same receive path. The closed session owes no RST, so its control request falls
// in the kill cycle n, and a decided pure ACK is withdrawn unless its tx_start is in n + 2 or earlier. With
// /S/ one cycle after tx_start, a pure ACK with /S/ by c + 7 must leave, and one with /S/ in c + 9 or later
// must not.
localparam int HOLD_KILL_FIRST = 4;
localparam int HOLD_KILL_LAST = 5;
localparam int HOLD_CLOSE_KEPT = 7;
localparam int HOLD_CLOSE_WITHDRAWN = 9;

localparam int HOLD_CLOSE_RST = 0;
localparam int HOLD_CLOSE_LAST_ACK = 1;

// Where the closing segment lands against the pure ACK
localparam int HOLD_WHEN_UNPLACED = 0;
localparam int HOLD_WHEN_BEFORE = 1;
localparam int HOLD_WHEN_AT = 2;
localparam int HOLD_WHEN_WAITING = 3;
localparam int HOLD_WHEN_STARTING = 4;
localparam int HOLD_WHEN_STARTED = 5;

localparam int HOLD_NO_ACK = -1000000;

function string hold_close_kind(int kind);
  return (kind == HOLD_CLOSE_RST) ? "RST in ESTABLISHED" : "ACK of the FIN in LAST_ACK";
endfunction

function string hold_when_name(int when);
  case (when)
    HOLD_WHEN_BEFORE:   return "killed before the ACK's decision";
    HOLD_WHEN_AT:       return "kill and decision in either order";
    HOLD_WHEN_WAITING:  return $sformatf("ACK decided, no /S/ possible before c + %0d", HOLD_CLOSE_WITHDRAWN);
    HOLD_WHEN_STARTING: return "killed as the ACK starts";
    HOLD_WHEN_STARTED:  return $sformatf("ACK starts by c + %0d", HOLD_CLOSE_KEPT);
    default:            return "not placed";
  endcase
endfunction

// Index of the data frame of a session at a sequence number from wire index from, -1 when none
function int hold_find_data(toe_session s, bit [31:0] seq, int from);
  for (int i = from; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].seq == seq && wire_frames[i].payload.size() != 0) return i;
  return -1;
endfunction

// One case. Session y sends a long order and z a shorter one behind it, both left unacknowledged, so that
// z's frame is decided while y's is on the wire. Session s then receives a segment that calls for a pure
// ACK, which is decided in the cycle z's frame starts and waits behind it. The closing segment of s (an RST
// in ESTABLISHED, or the ACK of its FIN in LAST_ACK) ends in c, offset cycles from the decision as lead
// predicts it from the /S/ of y's frame, or well after z's frame with late set.
task automatic hold_close_trial(toe_session s, toe_session y, toe_session z, int kind, int offset, bit late, int lead,
                                output int when, output int sent_at, output int measured_lead,
                                output int measured_span);
  yl_frame     f;
  yl_frame     g;
  yl_rx_item   trigger;
  yl_rx_item   closing;
  yl_rx_beat   beat;
  bytes_t      data;
  bytes_t      group;
  string       key;
  string       tag;
  string       seen;
  longint      from;
  longint      first_start;
  longint      z_last;
  longint      a;
  longint      c;
  longint      target;
  longint      decision;
  longint      z_end;
  int          mark;
  int          fin;
  int          first;
  int          second;
  int          ack_index;
  int          good;
  int          bad;
  int unsigned errors_before;
  bit          placed;
  bit          owed;
  bit          busy;
  bit [31:0]   value;
  bit [31:0]   want_seq;
  bit [31:0]   want_ack;
  bit [31:0]   y_seq;
  bit [31:0]   z_seq;

  when          = HOLD_WHEN_UNPLACED;
  sent_at       = HOLD_NO_ACK;
  measured_lead = -1;
  measured_span = -1;
  errors_before = env.error_count;
  key           = session_key(s);

  // Take session s to CLOSE_WAIT through the peer's FIN
  if (kind == HOLD_CLOSE_LAST_ACK) begin
    s.peer_fin_queued = 1;
    from = now_cycle();
    while (s.state != TCP_CLOSE_WAIT && now_cycle() - from < 5000) @(posedge env.misc.clk);
    if (s.state != TCP_CLOSE_WAIT) begin
      env.error($sformatf("session %0d not in CLOSE_WAIT 5000 cycles after the peer's FIN was queued", s.index));
      return;
    end
    env.wait_quiet();
  end

  // Check session s in the test from here on
  while (env.own_rx.try_get(beat)) ;
  env.own_checks[s.index] = 1;
  mark = wire_frames.size();

  // Close, and leave the engine's FIN unacknowledged for now
  if (kind == HOLD_CLOSE_LAST_ACK) begin
    send_close_fin(s, mark, 3000, fin);
    if (fin < 0) begin
      env.own_checks[s.index] = 0;
      return;
    end
    mark = fin + 1;
  end
  want_seq = s.snd_nxt;

  // Queue the long order of y, then the short one of z
  rtx_hold_peer(y);
  rtx_hold_peer(z);
  y_seq = y.commit_tail;
  z_seq = z.commit_tail;
  from  = now_cycle();
  env.queue_order(y.index, HOLD_CLOSE_LONG);
  env.queue_order(z.index, HOLD_CLOSE_SHORT);
  ackt_next_start(from, 3000, first_start);
  while (z.queued_bytes != 0 && now_cycle() - from < 3000) @(posedge env.misc.clk);
  if (first_start < 0 || z.queued_bytes != 0 || z.segments.size() == 0 || z.segments[$].seq != z_seq) begin
    env.error($sformatf("session %0d: orders of sessions %0d and %0d not taken and started", s.index, y.index,
                        z.index));
    env.own_checks[s.index] = 0;
    return;
  end
  z_last = z.segments[$].committed;

  // Call for the pure ACK with in-order data, or with the peer's FIN once more, which is out of order
  wait_until(z_last + HOLD_CLOSE_TRIGGER_AFTER);
  if (kind == HOLD_CLOSE_RST) begin
    f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, s.snd_nxt);
    data = env.random_bytes(HOLD_CLOSE_DATA);
    f.payload = data;
    s.peer_snd_nxt += HOLD_CLOSE_DATA;
    s.rcv_nxt      += HOLD_CLOSE_DATA;
  end else begin
    f = env.peer_frame(s, TCP_FIN | TCP_ACK, s.peer_snd_nxt - 1, s.snd_una);
  end
  want_ack = s.rcv_nxt;
  trigger  = env.send_frame(f, s.index);
  rtx_wait_fcs(trigger);
  a = trigger.fcs_cycle;

  // Close the session with an RST or the ACK of its FIN
  if (kind == HOLD_CLOSE_RST) f = env.peer_frame(s, TCP_RST | TCP_ACK, s.peer_snd_nxt, s.snd_nxt);
  else f = env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.commit_tail + 1);
  if (late) begin
    from = now_cycle();
    while (hold_find_data(z, z_seq, mark) < 0 && now_cycle() - from < 3000) @(posedge env.misc.clk);
    target = now_cycle() + 60;
  end else begin
    target = first_start + lead + offset;
  end
  ackt_send_at(f, s.index, target, closing);
  c = closing.fcs_cycle;
  s.state      = TCP_CLOSED;
  s.peer_state = PEER_CLOSED;
  s.ack_due    = -1;
  if (kind == HOLD_CLOSE_RST) begin
    s.expect_event(EVT_RESET, 0, c);
  end else begin
    s.snd_una = s.commit_tail + 1;
    s.expect_event(EVT_CLOSED, 0, c);
  end

  // Let z's frame and anything behind it end, then release the other peers
  from = now_cycle();
  while (hold_find_data(z, z_seq, mark) < 0 && now_cycle() - from < 3000) @(posedge env.misc.clk);
  env.wait_cycles(100);
  rtx_release_peer(y);
  rtx_release_peer(z);
  env.wait_cycles(200);

  first  = hold_find_data(y, y_seq, mark);
  second = hold_find_data(z, z_seq, mark);
  tag = $sformatf("%s of session %0d ending in c = %0d, pure ACK requested by the segment ending in %0d",
                  hold_close_kind(kind), s.index, c, a);
  if (first < 0 || second < 0) begin
    env.error($sformatf("%s: the order of session %0d or %0d was not sent", tag, y.index, z.index));
    env.own_checks[s.index] = 0;
    return;
  end
  decision      = wire_starts[second];
  z_end         = wire_ends[second];
  measured_lead = int'(decision - first_start);
  measured_span = int'(z_end - decision);
  tag = $sformatf("%s, z's frame /S/ D = %0d (c = D %s %0d)", tag, decision, (c < decision) ? "-" : "+",
                  (c < decision) ? decision - c : c - decision);

  // Walk every frame of session s since the case began
  ack_index = -1;
  seen      = "";
  for (int i = mark; i < wire_frames.size(); i++) begin
    if (wire_keys[i] != key) continue;
    g = wire_frames[i];
    seen = {seen, $sformatf(" [%s, /S/ c %s %0d]", g.describe(), (wire_starts[i] < c) ? "-" : "+",
                            (wire_starts[i] < c) ? c - wire_starts[i] : wire_starts[i] - c)};
    if (g.flags != TCP_ACK || g.payload.size() != 0 || g.seq != want_seq || g.ack != want_ack) begin
      env.error($sformatf("%s: session %0d sent %s with /S/ in cycle %0d, expected at most a pure ACK %08x/%08x", tag,
                          s.index, g.describe(), wire_starts[i], want_seq, want_ack));
      continue;
    end
    if (ack_index >= 0) begin
      env.error($sformatf("%s: second pure ACK of session %0d with /S/ in cycle %0d, one was owed", tag, s.index,
                          wire_starts[i]));
      continue;
    end
    ack_index = i;
    sent_at   = int'(wire_starts[i] - c);

    // Withdrawn by the recheck once the closed session requests no control frame
    if (wire_starts[i] >= c + HOLD_CLOSE_WITHDRAWN)
      env.error($sformatf("%s: pure ACK of the closed session %0d with /S/ in cycle %0d = c + %0d, expected it withdrawn from /S/ in c + %0d on",
                          tag, s.index, wire_starts[i], sent_at, HOLD_CLOSE_WITHDRAWN));

    // A frame is decided no earlier than the /S/ of the frame before it, and a killed session has no decision
    if (wire_starts[i] > c && i > 0 && wire_starts[i-1] >= c + HOLD_KILL_LAST)
      env.error($sformatf("%s: pure ACK of session %0d with /S/ in cycle %0d behind a frame that started in %0d, so decided after the kill in c + %0d at the latest",
                          tag, s.index, wire_starts[i], wire_starts[i-1], HOLD_KILL_LAST));
  end

  // Place the case, with z's frame right behind y's and the ACK requested before z's frame starts
  placed = second == first + 1 && wire_starts[first] == first_start &&
           decision <= wire_ends[first] + FIRST_START_AFTER_END &&
           a + ACK_RAISE_LAST + ANSWER_SEEN < decision && a > z_last;
  owed = a + ACK_RAISE_LAST <= c && (ack_index < 0 || wire_starts[ack_index] > c);
  busy = c >= wire_starts[first] && c <= z_end;
  if (!placed) when = HOLD_WHEN_UNPLACED;
  else if (c + HOLD_KILL_LAST <= decision) when = HOLD_WHEN_BEFORE;
  else if (c + HOLD_KILL_FIRST <= decision) when = HOLD_WHEN_AT;
  else if (z_end + 1 >= c + HOLD_CLOSE_WITHDRAWN) when = HOLD_WHEN_WAITING;
  else if (z_end + FIRST_START_AFTER_END > c + HOLD_CLOSE_KEPT) when = HOLD_WHEN_STARTING;
  else when = HOLD_WHEN_STARTED;
  if (when inside {HOLD_WHEN_BEFORE, HOLD_WHEN_AT, HOLD_WHEN_WAITING} && !(owed && busy)) when = HOLD_WHEN_UNPLACED;
  if (late && (!placed || c <= z_end))
    env.error($sformatf("%s: the calibration case was not placed behind z's frame ending in %0d", tag, z_end));

  // Require the ACK decided in D to leave once z's frame has ended, unless the kill can withdraw it
  if (late || when == HOLD_WHEN_STARTED) begin
    if (ack_index < 0 || wire_starts[ack_index] > z_end + FIRST_START_AFTER_END)
      env.error($sformatf("%s: the pure ACK owed since the segment of cycle %0d did not start by %0d, %0d cycles after z's frame ended, frames seen:%s",
                          tag, a, z_end + FIRST_START_AFTER_END, FIRST_START_AFTER_END, (seen == "") ? " none" : seen));
  end

  // Check the payload of the in-order segment
  good = 0;
  bad  = 0;
  while (env.own_rx.try_get(beat)) begin
    for (int lane = 0; lane < 8; lane++) if (beat.keep[lane]) group.push_back(beat.data[8*lane+:8]);
    if (!beat.last) continue;
    if (beat.good && group == data) good++;
    else bad++;
    group.delete();
  end
  if (good != ((kind == HOLD_CLOSE_RST) ? 1 : 0) || bad != 0)
    env.error($sformatf("%s: m_rx delivered %0d good segments equal to the peer's data and %0d others, expected %0d and 0",
                        tag, good, bad, (kind == HOLD_CLOSE_RST) ? 1 : 0));

  read_state(s, value);
  if (value[3:0] != TCP_CLOSED) env.error($sformatf("%s: STATE %08x, expected CLOSED", tag, value));
  env.own_checks[s.index] = 0;
  env.note($sformatf("  %s: %s, %s, %s", tag, (env.error_count != errors_before) ? "FAILED" : "ok",
                     hold_when_name(when), (ack_index < 0) ? "no pure ACK" :
                     $sformatf("pure ACK with /S/ in c %s %0d", (sent_at < 0) ? "-" : "+",
                               (sent_at < 0) ? -sent_at : sent_at)));
endtask

task automatic no_ack_after_close();
  int unsigned picked[$];
  toe_session  s;
  toe_session  y;
  toe_session  z;
  int          lead;
  int          span;
  int          measured_lead;
  int          measured_span;
  int          when;
  int          sent_at;
  int          offsets[$];
  int          counts[2][6];
  int          withdrawn[2];
  int          starting_sent[2];
  int          total;
  int          index;

  rtx_start_monitors();
  env.throttle_rx           = 0;
  env.payload.ready_percent = 100;
  env.orders.gap_percent    = 0;
  rtx_timers(1000, 4000, 4);
  ackt_open(3, picked);
  s = env.sessions[picked[0]];
  y = env.sessions[picked[1]];
  z = env.sessions[picked[2]];
  phase("calibrate the receive driver");
  bnd_rx_calibrate(s);

  phase("calibration case: RST well after the pure ACK has left");
  hold_close_trial(s, y, z, HOLD_CLOSE_RST, 0, 1, 0, when, sent_at, lead, span);
  if (lead < 0 || span < 0) return;
  env.note($sformatf("  z's frame starts %0d cycles after y's and ends %0d cycles after its own /S/", lead, span));
  spec_reopen(s);

  // Sweep the closing segment from well before the ACK's decision D to after the ACK's start
  offsets = '{-30, -16, -8, -6, -5, -4, -3, -2, -1, 0, 1, 2, 4, 8, 16, 32, 64};
  offsets.push_back(span - 16);
  offsets.push_back(span - 12);
  for (int k = span - 11; k <= span - 3; k++) offsets.push_back(k);
  offsets.push_back(span);
  offsets.push_back(span + 4);
  offsets.push_back(span + 12);
  total = 2 * offsets.size();
  index = 0;
  foreach (offsets[i]) begin
    for (int kind = HOLD_CLOSE_RST; kind <= HOLD_CLOSE_LAST_ACK; kind++) begin
      index++;
      phase($sformatf("case %0d of %0d: %s of session %0d ending %0d cycles from the pure ACK's decision", index,
                      total, hold_close_kind(kind), s.index, offsets[i]));
      hold_close_trial(s, y, z, kind, offsets[i], 0, lead, when, sent_at, measured_lead, measured_span);
      counts[kind][when]++;
      if (when == HOLD_WHEN_WAITING && sent_at == HOLD_NO_ACK) withdrawn[kind]++;
      if (when == HOLD_WHEN_STARTING && sent_at != HOLD_NO_ACK) starting_sent[kind]++;
      spec_reopen(s);
    end
  end

  // Report the placed cases, which must cover each side of the kill
  for (int kind = HOLD_CLOSE_RST; kind <= HOLD_CLOSE_LAST_ACK; kind++) begin
    for (int w = HOLD_WHEN_UNPLACED; w <= HOLD_WHEN_STARTED; w++)
      env.note($sformatf("%s, %s: %0d cases", hold_close_kind(kind), hold_when_name(w), counts[kind][w]));
    env.note($sformatf("%s: the decided pure ACK was withdrawn in %0d of %0d cases that allow no /S/ before c + %0d, and left in %0d of %0d cases killed as it starts",
                       hold_close_kind(kind), withdrawn[kind], counts[kind][HOLD_WHEN_WAITING], HOLD_CLOSE_WITHDRAWN,
                       starting_sent[kind], counts[kind][HOLD_WHEN_STARTING]));
    if (counts[kind][HOLD_WHEN_WAITING] < 10)
      env.error($sformatf("%s: only %0d cases closed the session with the pure ACK owed, decided and waiting behind z's frame",
                          hold_close_kind(kind), counts[kind][HOLD_WHEN_WAITING]));
    if (counts[kind][HOLD_WHEN_BEFORE] < 3 || counts[kind][HOLD_WHEN_STARTED] < 3)
      env.error($sformatf("%s: %0d cases killed before the decision and %0d with the ACK started, expected 3 of each",
                          hold_close_kind(kind), counts[kind][HOLD_WHEN_BEFORE], counts[kind][HOLD_WHEN_STARTED]));
  end
  check_registers(picked);
  env.close_counters(counters);
endtask
