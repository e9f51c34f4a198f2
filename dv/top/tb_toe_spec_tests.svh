// Speculative path tests, methods of toe_test

// Run the named test, found is clear when the name is not one of these
task automatic run_spec_test(string name, output bit found);
  found = 1;
  case (name)
    "commit_to_start":            spec_commit_to_start();
    "bind_to_wire":               spec_bind_to_wire();
    "cancel_window":              spec_cancel_window();
    "busy_port_commit":           spec_busy_port_commit();
    "fixup_zero":                 spec_fixup_zero();
    "arm_refusals":               spec_arm_refusals();
    "arm_during_packet":          spec_arm_during_packet();
    "not_armed_requests":         spec_not_armed_requests();
    "unbound_field_abort":        spec_unbound_field_abort();
    "zero_window_during_arm":     spec_zero_window_during_arm();
    "rst_mid_speculation":        spec_rst_mid_speculation();
    "kill_with_armed_frame":      spec_kill_with_armed_frame();
    "close_with_armed_frame":     spec_close_with_armed_frame();
    "cancel_behind_other_frame":  spec_cancel_behind_other_frame();
    "reserve_under_load":         spec_reserve_under_load();
    "template_write_while_armed": spec_template_write_while_armed();
    "ack_beyond_spec_frame":      spec_ack_beyond_spec_frame();
    "spec_random":                spec_random();
    default: found = 0;
  endcase
endtask

// Helpers

task automatic spec_wait_idle(int unsigned limit = 4000);
  longint start;
  start = now_cycle();
  while (env.spec.phase != SPEC_IDLE || env.lane_spec != null || env.strat.pending.num() != 0 ||
         env.strat.waiting.size() != 0) begin
    @(posedge env.misc.clk);
    if (now_cycle() - start > limit) begin
      env.error($sformatf("speculative frame still %s after %0d cycles", env.spec.phase.name(), limit));
      env.finish(env.test_name);
    end
  end
endtask

task automatic spec_wait_start(int unsigned limit = 1000);
  longint start;
  start = now_cycle();
  while (env.lane_spec == null) begin
    @(posedge env.misc.clk);
    #2;
    if (env.spec.phase == SPEC_IDLE && env.lane_spec == null) return;
    if (now_cycle() - start > limit) begin
      env.error($sformatf("speculative frame not started after %0d cycles", limit));
      return;
    end
  end
endtask

// Align to a clock edge and return the cycle that follows it
task automatic spec_edge(output longint cycle);
  @(posedge env.misc.clk);
  #2;
  cycle = now_cycle();
endtask

task automatic spec_arm(toe_session s, int unsigned template_id, output yl_strat_request request,
                        input longint at = -1, input bit strict = 0);
  request = env.strat_send(STRAT_ARM, s.index, template_id, 0, 0, at, strict);
  env.strat_wait(request);
endtask

function bit [63:0] spec_value();
  return {$urandom, $urandom};
endfunction

// Bind every used field from the cycle given, one a cycle
function longint spec_bind_all(int unsigned session, toe_template shape, longint at);
  for (int f = 0; f < NUM_FIELDS; f++) begin
    if (!shape.used[f]) continue;
    void'(env.strat_send(STRAT_BIND, session, 0, f, spec_value(), at));
    at++;
  end
  return at;
endfunction

// Latest cycle a bind of each used field is taken, one request a cycle
function void spec_bind_deadlines(toe_spec_frame frame, ref longint when[NUM_FIELDS]);
  int unsigned order[$];
  longint      next;
  for (int f = 0; f < NUM_FIELDS; f++) if (frame.shape.used[f]) order.push_back(f);
  order.rsort() with (frame.shape.offset[item]);
  next = 64'h7FFF_FFFF_FFFF;
  foreach (order[i]) begin
    longint deadline;
    deadline = env.field_cycle(frame, order[i]) - 2;
    if (deadline >= next) deadline = next - 1;
    when[order[i]] = deadline;
    next = deadline;
  end
endfunction

function toe_template spec_template(int unsigned index, int unsigned length, int unsigned fields);
  return env.random_template(index, length, fields);
endfunction

// Template with one field of the given width ending right before the fixup word
function toe_template spec_template_tail_field(int unsigned index, int unsigned length, int unsigned width);
  toe_template shape;
  shape = new(index);
  shape.length = length;
  foreach (shape.payload[i]) shape.payload[i] = 8'($urandom);
  shape.used[0]   = 1;
  shape.width[0]  = width;
  shape.offset[0] = length - 2 - width;
  return shape;
endfunction

task automatic spec_open(int unsigned count, ref int unsigned picked[$], input bit plain = 0);
  void'(pick_sessions(count, picked));
  foreach (picked[i]) begin
    toe_session s;
    s = env.sessions[picked[i]];
    if (plain) begin
      s.vlan_en  = 0;
      s.mss      = 1460;
      s.peer_mss = 1460;
    end
  end
  open_all(picked);
  env.wait_quiet();
endtask

task automatic spec_write_templates(int unsigned count, int unsigned min_length = 3);
  for (int t = 0; t < count; t++)
    env.write_template(spec_template(t, $urandom_range(TEMPLATE_BYTES, min_length), $urandom_range(NUM_FIELDS)));
endtask

// Orders and peer data on the sessions given, until stop is set
task automatic spec_background(int unsigned picked[$], ref bit stop, input int unsigned order_percent = 50,
                               input int unsigned max_length = 0);
  while (!stop) begin
    toe_session s;
    s = env.sessions[picked[$urandom_range(picked.size() - 1)]];
    if ($urandom_range(99) < order_percent) begin
      int unsigned length;
      length = (max_length != 0) ? max_length : $urandom_range(s.eff_mss, 1);

      // Room must have held for a while, because the model frees it at the ACK's last FCS byte and the engine later
      if (env.order_fits(s, length) && env.orders.pending.num() < 4) begin
        env.wait_cycles(12);
        if (env.order_fits(s, length)) env.queue_order(s.index, length);
      end
    end else if (s.peer_outbox.size() < 2) begin
      peer_data(s, $urandom_range(s.mss, 1));
    end
    env.wait_cycles($urandom_range(60, 5));
  end
endtask

// ROOM register against the model
task automatic spec_check_room(toe_session s);
  bit [31:0] value;
  env.read_reg(s.session_reg(SESS_ROOM), value);
  if (value[12:0] != s.bank_free() || value[21:16] != NUM_RECORDS - (s.segments.size() - env.first_live(s)))
    env.error($sformatf("session %0d ROOM reads %0d bytes and %0d records, model %0d and %0d", s.index, value[12:0],
                        value[21:16], s.bank_free(), NUM_RECORDS - (s.segments.size() - env.first_live(s))));
endtask

function void spec_summary();
  string names[$];
  foreach (env.cover_hits[name]) if (name.substr(0, 4) == "spec ") names.push_back(name);
  env.note($sformatf("%0d speculative corner cases reached", names.size()));
endfunction

// Commit to /S/ with the port reserved, under random traffic on other sessions
task automatic spec_commit_to_start();
  int unsigned picked[$];
  int unsigned others[$];
  toe_session s;
  bit stop;
  int unsigned sent;

  spec_open(5, picked);
  s = env.sessions[picked[0]];
  others = picked[1:$];
  phase("templates");
  spec_write_templates(8);

  phase("commits over random traffic");
  fork
    spec_background(others, stop);
  join_none
  for (int round = 0; round < 240; round++) begin
    yl_strat_request arm;
    int unsigned     index;
    longint          at;
    longint          commit_at;
    index = $urandom_range(7);

    // Now and then the COMMIT follows the ARM at once and the binds come after it
    if ($urandom_range(9) < 2) begin
      spec_edge(at);
      arm = env.strat_send(STRAT_ARM, s.index, index, 0, 0, at + 1);
      void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 2 + $urandom_range(1)));
      void'(spec_bind_all(s.index, env.templates[index], at + 4));
      spec_wait_idle();
      sent++;
      continue;
    end
    spec_arm(s, index, arm);
    if (!arm.accepted) begin
      env.wait_cycles(50);
      continue;
    end
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[index], at + 1);
    commit_at = arm.cycle + 3 + $urandom_range(($urandom_range(1)) ? 4 : 260);
    if (commit_at < at) commit_at = at;
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, commit_at));
    spec_wait_idle();
    sent++;
    if (round % 40 == 39) phase($sformatf("%0d of 240 rounds, %0d frames", round + 1, sent));
  end
  stop = 1;
  env.wait_quiet();
  if (!env.measure_count.exists("commit_to_start") || env.measure_count["commit_to_start"] < 60)
    env.error("fewer than 60 commits measured on an idle reserved port");
  check_registers(picked);
  env.close_counters(counters);
endtask

// Binds at the last cycle they are taken, fields at odd offsets and in the fixup word
task automatic spec_bind_to_wire();
  int unsigned picked[$];
  toe_session s;
  toe_template shapes[$];

  spec_open(2, picked);
  s = env.sessions[picked[0]];

  phase("templates");
  shapes.push_back(spec_template_tail_field(0, 101, 3));
  shapes.push_back(spec_template_tail_field(1, 64, 2));
  shapes.push_back(spec_template_tail_field(2, 77, 5));
  for (int t = 3; t < 8; t++) shapes.push_back(spec_template(t, $urandom_range(255, 20) | 1, NUM_FIELDS));
  foreach (shapes[i]) env.write_template(shapes[i]);

  for (int round = 0; round < 48; round++) begin
    yl_strat_request arm;
    int unsigned index;
    longint at;
    longint when[NUM_FIELDS];
    index = round % shapes.size();
    spec_arm(s, index, arm);
    if (!arm.accepted) begin
      env.error($sformatf("round %0d: ARM of template %0d refused", round, index));
      env.wait_cycles(100);
      continue;
    end

    // Some fields get an early value that the late bind replaces
    spec_edge(at);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if (!env.templates[index].used[f] || $urandom_range(1)) continue;
      void'(env.strat_send(STRAT_BIND, s.index, 0, f, spec_value(), at + 1));
      at++;
    end
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 1));
    spec_wait_start();
    if (env.lane_spec == null) continue;
    spec_bind_deadlines(env.lane_spec, when);
    begin
      int unsigned order[$];
      for (int f = 0; f < NUM_FIELDS; f++) if (env.templates[index].used[f]) order.push_back(f);
      order.sort() with (when[item]);
      foreach (order[i]) void'(env.strat_send(STRAT_BIND, s.index, 0, order[i], spec_value(), when[order[i]]));
    end
    spec_wait_idle();
    if (round % 16 == 15) phase($sformatf("%0d of 48 frames", round + 1));
  end
  env.wait_quiet();
  if (!env.measure_count.exists("bind_to_wire")) env.error("no bind measured two cycles ahead of its word");
  check_registers(picked);
  env.close_counters(counters);
endtask

// Length whose payload ends in the given lane of its last word
function int unsigned spec_length_ending(toe_session s, int unsigned end_lane, int unsigned low, int unsigned high);
  int unsigned header;
  header = 54 + 4 * s.vlan_en;
  for (int unsigned length = low; length <= high; length++)
    if ((header + length) % 8 == end_lane) return length;
  return low;
endfunction

// Cancel at every distance from the last payload word, before /S/ and at /S/
task automatic spec_cancel_window();
  int unsigned picked[$];
  toe_session s;
  int offsets[$];

  spec_open(2, picked);
  s = env.sessions[picked[0]];

  phase("templates, FCS spilling into the next word and not");
  env.write_template(spec_template(0, spec_length_ending(s, 6, 120, 200), 2));
  env.write_template(spec_template(1, spec_length_ending(s, 0, 120, 200), 1));
  env.write_template(spec_template(2, spec_length_ending(s, 3, 120, 200), 3));
  env.write_template(spec_template(3, spec_length_ending(s, 1, 40, 90), 0));

  // Offsets from the last payload word: positive is before it, -100 the cycle before /S/, -101 the /S/ cycle
  offsets = {1, 0, 2, 1, 0, -1, 3, 1, 0, 5, 1, -100, -101, 0, 1, 9, -100, -101};
  for (int round = 0; round < 40; round++) begin
    yl_strat_request arm;
    yl_strat_request cancel;
    int unsigned index;
    longint at;
    longint cancel_at;
    int offset;
    index  = round % 4;
    offset = (round < offsets.size()) ? offsets[round] : $urandom_range(12);
    spec_arm(s, index, arm);
    if (!arm.accepted) begin
      env.error($sformatf("round %0d: ARM refused", round));
      env.wait_cycles(100);
      continue;
    end
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[index], at + 1);
    if (at < arm.cycle + 3) at = arm.cycle + 3;
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
    if (offset == -100 || offset == -101) begin
      cancel = env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + ((offset == -100) ? 1 : 2));
    end else begin
      spec_wait_start();
      if (env.lane_spec == null) continue;
      cancel_at = env.lane_spec.last_word_cycle - offset;
      if (cancel_at <= now_cycle()) cancel_at = now_cycle() + 1;
      cancel = env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, cancel_at);
    end
    env.strat_wait(cancel);
    spec_wait_idle();
    env.wait_cycles($urandom_range(40));
  end
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// Commit while the longest untagged frames leave back to back
task automatic spec_busy_port_commit();
  int unsigned picked[$];
  int unsigned others[$];
  toe_session s;
  bit stop;
  int unsigned deficit_at_limit;

  env.globals.resv_limit = 1;
  env.write_globals();
  spec_open(6, picked, 1);
  s = env.sessions[picked[0]];
  others = picked[1:$];
  env.orders.gap_percent = 0;
  env.write_template(spec_template(0, 200, 2));
  env.write_template(spec_template(1, 60, 1));

  phase("longest frames back to back, commits at their ends");
  fork
    spec_background(others, stop, 100, 1460);
  join_none
  for (int round = 0; round < 30; round++) begin
    yl_strat_request arm;
    longint long_start;
    longint at;

    // Arm and bind, then let the reservation lapse so that other frames flow again
    spec_arm(s, round % 2, arm);
    if (!arm.accepted) begin
      env.wait_cycles(200);
      continue;
    end
    spec_edge(at);
    void'(spec_bind_all(s.index, env.templates[round % 2], at + 1));
    env.wait_cycles(2 * tick_period + 10);

    // Commit in the cycle a longest frame's /T/ is due, when the next frame is already granted
    long_start = -1;
    while (long_start < 0) begin
      spec_edge(at);
      if (env.lane_in_frame && env.lane_start == at - 1) begin
        env.wait_cycles(4);
        if (env.tx.in_frame && env.tx.bytes.size() >= 18 && get16(env.tx.bytes, 16) >= 1400)
          long_start = at - 1;
      end
    end
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, long_start + 190 + (round % 3)));
    if (env.tx.deficit == TX_DEFICIT_MAX) deficit_at_limit++;
    spec_wait_idle(1000);
    env.wait_cycles($urandom_range(300, 100));
  end
  stop = 1;
  env.note($sformatf("%0d commits with the deficit idle count at %0d", deficit_at_limit, TX_DEFICIT_MAX));
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// Fixup results of either zero, a TCP checksum of zero, odd offsets and odd lengths
task automatic spec_fixup_zero();
  int unsigned picked[$];
  toe_session s;

  spec_open(1, picked);
  s = env.sessions[picked[0]];

  for (int round = 0; round < 24; round++) begin
    toe_template shape;
    yl_strat_request arm;
    longint at;
    bit [15:0] fixup;
    bit [15:0] placeholder;
    bit [15:0] bound;
    int unsigned length;
    int unsigned offset;

    // Two-byte field whose value makes the fixup come out as zero
    length = (round % 2) ? $urandom_range(120, 10) | 1 : $urandom_range(120, 10) & ~1;
    offset = $urandom_range(length - 4);
    shape = new(round % 4);
    shape.length = length;
    foreach (shape.payload[i]) shape.payload[i] = 8'($urandom);
    shape.used[0]   = 1;
    shape.width[0]  = 2;
    shape.offset[0] = offset;
    fixup = (round % 4 < 2) ? 16'h0000 : 16'hFFFF;
    if ((length - 2) % 2 == 0) {shape.payload[length-2], shape.payload[length-1]} = fixup;
    else {shape.payload[length-1], shape.payload[length-2]} = fixup;
    placeholder = (offset % 2 == 0) ? {shape.payload[offset], shape.payload[offset+1]} :
                                      {shape.payload[offset+1], shape.payload[offset]};

    // Bound sum equal to fixup plus placeholder leaves zero
    bound = (round % 3 == 0) ? placeholder : csum_add(fixup, placeholder);
    if (offset % 2) bound = {bound[7:0], bound[15:8]};

    // Every fourth round instead drives the frame's TCP checksum to zero through the fixup
    if (round % 4 == 3) begin
      toe_spec_frame trial;
      bytes_t frame_bytes;
      bit zero;
      yl_frame parsed;
      trial = new();
      trial.session = s.index;
      trial.shape = shape;
      trial.seq = s.commit_tail;
      trial.header_bytes = 54 + 4 * s.vlan_en;
      trial.placeholder = shape.bytes();
      if ((length - 2) % 2 == 0) {trial.placeholder[length-2], trial.placeholder[length-1]} = 16'h0000;
      else {trial.placeholder[length-1], trial.placeholder[length-2]} = 16'h0000;
      frame_bytes = env.spec_frame_bytes(trial, s.rcv_nxt, zero);
      parsed = new();
      void'(parsed.unpack(frame_bytes));
      fixup = parsed.tcp_csum;
      if ((length - 2) % 2 == 0) {shape.payload[length-2], shape.payload[length-1]} = fixup;
      else {shape.payload[length-1], shape.payload[length-2]} = fixup;
      bound = (offset % 2 == 0) ? {shape.payload[offset], shape.payload[offset+1]} :
                                  {shape.payload[offset+1], shape.payload[offset]};
    end
    env.write_template(shape);

    spec_arm(s, shape.index, arm);
    if (!arm.accepted) begin
      env.error($sformatf("round %0d: ARM refused", round));
      continue;
    end
    spec_edge(at);
    void'(env.strat_send(STRAT_BIND, s.index, 0, 0, {48'd0, bound}, at + 1));
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 3));
    spec_wait_idle();
    env.wait_quiet();
  end
  if (!env.cover_hits.exists("tx speculative TCP checksum 0x0000"))
    env.error("no speculative frame with a TCP checksum of 0x0000 was sent");
  if (!env.cover_hits.exists("tx speculative fixup of zero")) env.error("no fixup of zero was sent");
  check_registers(picked);
  env.close_counters(counters);
endtask

// Refusal reasons in the order the arm checks apply them
task automatic spec_arm_refusals();
  int unsigned picked[$];
  toe_session a;
  toe_session b;
  toe_session c;
  toe_session closed;
  yl_strat_request arm;
  yl_strat_request other;
  int unsigned seen[refuse_e];

  void'(pick_sessions(4, picked));
  a = env.sessions[picked[0]];
  b = env.sessions[picked[1]];
  c = env.sessions[picked[2]];
  closed = env.sessions[picked[3]];
  c.mss = 200;
  c.peer_shift_option = 0;
  picked = picked[0:2];
  open_all(picked);
  env.wait_quiet();
  env.write_template(spec_template(0, 100, 2));
  env.write_template(spec_template(1, 240, 2));
  env.write_template(spec_template(2, 150, 1));

  phase("REFUSE_SPEC_BUSY before every other reason");
  spec_arm(a, 0, arm);
  if (!arm.accepted) env.error("first ARM refused");
  spec_arm(b, 0, other);
  spec_arm(closed, 5, other);
  spec_arm(a, 0, other);
  void'(env.strat_send(STRAT_CANCEL, a.index));
  spec_wait_idle();

  phase("REFUSE_NOT_ESTAB");
  spec_arm(closed, 0, arm);

  phase("REFUSE_TEMPLATE: never written, and longer than the effective MSS");
  spec_arm(a, 9, arm);
  spec_arm(c, 1, arm);

  phase("REFUSE_WINDOW, window smaller than the template");
  c.peer_window = 120;
  env.peer_send_ack(c);
  env.wait_cycles(100);
  spec_arm(c, 2, arm);
  spec_arm(c, 0, arm);
  void'(env.strat_send(STRAT_CANCEL, c.index));
  spec_wait_idle();

  phase("REFUSE_UNSENT before REFUSE_WINDOW");
  c.peer_window = 0;
  env.peer_send_ack(c);
  env.wait_cycles(100);
  env.queue_order(c.index, 50);
  while (c.queued_bytes != 0) @(posedge env.misc.clk);
  env.wait_cycles(20);
  spec_arm(c, 2, arm);

  phase("REFUSE_CLOSE_PEND before REFUSE_UNSENT");
  env.close_session(c);
  spec_arm(c, 0, arm);
  c.peer_window = 16'hFFFF;
  env.peer_send_ack(c);
  env.wait_quiet();

  phase("REFUSE_INGRESS_OPEN with a slow packet");
  env.orders.gap_percent = 97;
  env.queue_order(a.index, a.eff_mss);
  while (!a.ingress_open) @(posedge env.misc.clk);
  env.wait_cycles(20);
  spec_arm(a, 0, arm, -1, 1);
  env.orders.gap_percent = 30;
  env.wait_quiet();
  spec_arm_meets_packet(a, 0);
  spec_arm_meets_packet(a, 1);

  phase("REFUSE_ROOM with the record ring full");
  spec_check_room(a);
  a.ack_policy = ACK_HELD;
  for (int i = 0; i < NUM_RECORDS; i++) begin
    env.queue_order(a.index, $urandom_range(8, 1));
    while (a.queued_bytes != 0) @(posedge env.misc.clk);
  end
  while (a.next_unsent != a.segments.size()) @(posedge env.misc.clk);
  env.wait_cycles(200);
  spec_check_room(a);
  spec_arm(a, 0, arm);
  a.ack_policy = ACK_AT_ONCE;
  a.ack_due = now_cycle();
  env.wait_quiet();

  phase("REFUSE_RETRANSMIT during a go-back retransmission");
  begin
    int unsigned resent;
    b.ack_policy = ACK_HELD;
    repeat (3) begin
      env.queue_order(b.index, b.eff_mss);
      while (b.queued_bytes != 0) @(posedge env.misc.clk);
    end
    while (b.next_unsent != b.segments.size()) @(posedge env.misc.clk);
    resent = b.rtx_frames;
    while (b.rtx_frames == resent) @(posedge env.misc.clk);
    spec_arm(b, 0, arm);
    if (arm.accepted || arm.reason != REFUSE_RETRANSMIT)
      env.error($sformatf("ARM during a go-back retransmission answered %0s, expected REFUSE_RETRANSMIT",
                          arm.accepted ? "accepted" : refuse_name(arm.reason)));
    if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, b.index));
    b.ack_policy = ACK_AT_ONCE;
    b.ack_due = now_cycle();
    env.wait_quiet();
  end

  phase("accepted again");
  spec_arm(a, 0, arm);
  if (!arm.accepted) env.error("final ARM refused");
  void'(env.strat_send(STRAT_CANCEL, a.index));
  env.wait_quiet();
  foreach (env.cover_hits[name]) if (name.substr(0, 15) == "spec arm refused") env.note($sformatf("%s %0d", name, env.cover_hits[name]));
  check_registers(picked[0:1]);
  env.close_counters(counters);
endtask

// First beat of an order packet offset cycles after an ARM of the same session. At offset 0 the packet
// wins the tie, later ones meet the armed frame and the packet is dropped.
task automatic spec_arm_meets_packet(toe_session s, int offset);
  yl_strat_request arm;
  longint at;
  int unsigned gaps;
  gaps = env.orders.gap_percent;
  env.orders.gap_percent = 0;
  spec_edge(at);
  arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, at + 2, 1);
  while (now_cycle() < at + 2 + offset) @(posedge env.misc.clk);
  env.queue_order(s.index, $urandom_range(300, 9));
  env.strat_wait(arm);
  if (offset == 0 && arm.accepted) env.error("ARM accepted with a first beat in its request cycle");
  if (offset >= 1 && !arm.accepted) env.error($sformatf("ARM refused with the first beat %0d cycles later", offset));
  while (env.orders.busy || env.orders.pending.num() != 0) @(posedge env.misc.clk);
  if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
  env.orders.gap_percent = gaps;
  env.wait_quiet();
endtask

// An ARM meeting the first beat of an order packet of its session
task automatic spec_arm_during_packet();
  int unsigned picked[$];
  toe_session s;

  spec_open(2, picked);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, 80, 1));
  for (int round = 0; round < 16; round++) spec_arm_meets_packet(s, round % 4);
  check_registers(picked);
  env.close_counters(counters);
endtask

// BIND, COMMIT and CANCEL refused for every reason
task automatic spec_not_armed_requests();
  int unsigned picked[$];
  toe_session s;
  yl_strat_request arm;
  yl_strat_request request;
  longint at;
  toe_template shape;

  spec_open(1, picked);
  s = env.sessions[picked[0]];
  shape = spec_template_tail_field(0, 120, 4);
  shape.used[1] = 0;
  env.write_template(shape);

  phase("nothing armed");
  spec_edge(at);
  void'(env.strat_send(STRAT_BIND, s.index, 0, 0, spec_value(), at + 1));
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 2));
  request = env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + 3);
  env.strat_wait(request);

  phase("unused field, second COMMIT, late BIND, late CANCEL");
  spec_arm(s, 0, arm);
  spec_edge(at);
  void'(env.strat_send(STRAT_BIND, s.index, 0, 1, spec_value(), at + 1));
  void'(env.strat_send(STRAT_BIND, s.index, 0, 3, spec_value(), at + 2));
  void'(env.strat_send(STRAT_BIND, s.index, 0, 0, spec_value(), at + 3));
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 4));
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 5));
  spec_wait_start();
  if (env.lane_spec != null) begin
    longint deadline;
    deadline = env.field_cycle(env.lane_spec, 0) - 2;
    void'(env.strat_send(STRAT_BIND, s.index, 0, 0, spec_value(), deadline + 1));
    void'(env.strat_send(STRAT_BIND, s.index, 0, 0, spec_value(), deadline + 2));
    void'(env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, env.lane_spec.last_word_cycle + 1));
  end
  spec_wait_idle();
  spec_edge(at);
  void'(env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + 1));
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 2));
  request = env.strat_send(STRAT_BIND, s.index, 0, 0, spec_value(), at + 3);
  env.strat_wait(request);

  phase("after a CANCEL of an armed frame");
  spec_arm(s, 0, arm);
  spec_edge(at);
  void'(env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + 1));
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 2));
  request = env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + 3);
  env.strat_wait(request);
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// A used field left unbound ends the frame before its word
task automatic spec_unbound_field_abort();
  int unsigned picked[$];
  toe_session s;

  spec_open(2, picked);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, 200, 3));
  env.write_template(spec_template_tail_field(1, 131, 4));
  env.write_template(spec_template(2, 60, 2));

  for (int round = 0; round < 24; round++) begin
    yl_strat_request arm;
    longint at;
    int unsigned index;
    int unsigned skipped;
    int unsigned kind;
    index = round % 3;
    kind  = (round / 3) % 3;
    spec_arm(s, index, arm);
    if (!arm.accepted) begin
      env.error($sformatf("round %0d: ARM refused", round));
      continue;
    end

    // Kind 0 leaves one field unbound, kind 1 binds it one cycle too late, kind 2 binds it early and again too late
    skipped = NUM_FIELDS;
    for (int f = 0; f < NUM_FIELDS; f++) if (env.templates[index].used[f] && skipped == NUM_FIELDS) skipped = f;
    if (skipped == NUM_FIELDS) begin
      void'(env.strat_send(STRAT_CANCEL, s.index));
      spec_wait_idle();
      continue;
    end
    spec_edge(at);
    at++;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if (!env.templates[index].used[f] || f == skipped && kind != 2) continue;
      void'(env.strat_send(STRAT_BIND, s.index, 0, f, spec_value(), at));
      at++;
    end
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
    spec_wait_start();
    if (env.lane_spec != null && kind != 0)
      void'(env.strat_send(STRAT_BIND, s.index, 0, skipped, spec_value(), env.field_cycle(env.lane_spec, skipped) - 1));
    spec_wait_idle();
    env.wait_quiet();
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

function longint spec_fcs_cycle(yl_rx_item item);
  return item.start_cycle + item.fcs_lane / 8 - item.start_lane / 8;
endfunction

// The window opening around the arm's check cycle
task automatic spec_zero_window_during_arm();
  int unsigned picked[$];
  toe_session s;
  int outcome[2][int];
  int first_open[2];

  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  s.peer_shift_option = 0;
  open_all(picked);
  env.wait_quiet();
  env.write_template(spec_template(0, 200, 1));

  for (int pass = 0; pass < 2; pass++) begin
    for (int offset = -3; offset <= 10; offset++) begin
      yl_strat_request arm;
      yl_rx_item item;
      yl_frame f;
      longint fcs;
      int lane;

      // Close the window
      s.peer_window = 0;
      env.peer_send_ack(s);
      env.wait_cycles(80);

      // Open it with a bare update and place the ARM around its last FCS byte
      s.peer_window = 16'hFFFF;
      f = env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt);
      f.payload.delete();
      item = env.send_frame(f, s.index, RX_GOOD, -1, 0, $urandom_range(1));
      while (item.start_cycle < 0) @(posedge env.misc.clk);
      fcs  = spec_fcs_cycle(item);
      lane = int'(item.start_lane % 8) / 4;
      if (fcs + offset <= now_cycle()) begin
        env.error($sformatf("offset %0d: last FCS byte in cycle %0d is too close", offset, fcs));
        continue;
      end
      arm = env.strat_send(STRAT_ARM, s.index, 0, 0, 0, fcs + offset);
      env.strat_wait(arm);
      outcome[lane][offset] = arm.accepted ? 1 : 0;
      if (!arm.accepted && arm.reason != REFUSE_WINDOW)
        env.error($sformatf("offset %0d: ARM refused with %s", offset, refuse_name(arm.reason)));
      if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
      env.wait_cycles(20);
    end
  end

  // Check cycle c + 3 or earlier never sees the update, c + 5 or later always does
  for (int lane = 0; lane < 2; lane++)
    foreach (outcome[lane][offset]) begin
      if (offset + 1 <= 3 && outcome[lane][offset])
        env.error($sformatf("start lane %0d: ARM with its check cycle %0d cycles after the last FCS byte saw the window",
                            4 * lane, offset + 1));
      if (offset + 1 >= 5 && !outcome[lane][offset])
        env.error($sformatf("start lane %0d: ARM with its check cycle %0d cycles after the last FCS byte missed the window",
                            4 * lane, offset + 1));
    end

  // One switch from refused to accepted, per start lane of the update
  for (int lane = 0; lane < 2; lane++) begin
    int last;
    first_open[lane] = 1000;
    last = -1;
    foreach (outcome[lane][offset]) begin
      if (outcome[lane][offset] && offset < first_open[lane]) first_open[lane] = offset;
    end
    foreach (outcome[lane][offset])
      if (offset >= first_open[lane] && !outcome[lane][offset])
        env.error($sformatf("start lane %0d: ARM at offset %0d refused after one at offset %0d was accepted",
                            4 * lane, offset, first_open[lane]));
    if (outcome[lane].size() == 0) continue;
    if (first_open[lane] == 1000) begin
      env.error($sformatf("start lane %0d: no ARM saw the window open", 4 * lane));
    end else begin
      env.note($sformatf("start lane %0d: first ARM to see the window had its check cycle %0d cycles after the last FCS byte",
                         4 * lane, first_open[lane] + 1));
      env.measure($sformatf("window_to_arm_check_lane%0d", 4 * lane), first_open[lane] + 1);
      if (outcome[lane].exists(first_open[lane] - 1) && outcome[lane].exists(first_open[lane] + 1))
        env.hit("spec window opening in the cycle before, of and after the check");
    end
  end
  s.peer_window = 16'hFFFF;
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// Peer RST while armed, on the wire, and around the commit point
task automatic spec_peer_rst(toe_session s);
  yl_frame f;
  yl_rx_item item;
  f = env.peer_frame(s, TCP_RST | TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt);
  item = env.send_frame(f, s.index);
  s.peer_state = PEER_CLOSED;
  s.ack_due = -1;
endtask

task automatic spec_reopen(toe_session s);
  int unsigned one[$];
  env.wait_quiet();
  s.iss = $urandom;
  one.push_back(s.index);
  open_all(one);
  env.wait_quiet();
endtask

task automatic spec_rst_mid_speculation();
  int unsigned picked[$];
  toe_session s;

  spec_open(2, picked);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, 256, 2));

  phase("RST while armed, then a COMMIT");
  for (int round = 0; round < 2; round++) begin
    yl_strat_request arm;
    yl_strat_request commit;
    spec_arm(s, 0, arm);
    spec_peer_rst(s);
    while (s.state != TCP_CLOSED) @(posedge env.misc.clk);
    env.wait_cycles(2);
    while (env.disarm_expects.size() != 0) @(posedge env.misc.clk);
    commit = env.strat_send(STRAT_COMMIT, s.index);
    env.strat_wait(commit);
    spec_reopen(s);
  end

  phase("RST landing on the wire, before and around the commit point");
  for (int round = 0; round < 16; round++) begin
    yl_strat_request arm;
    longint at;
    longint target;
    spec_arm(s, 0, arm);
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[0], at + 1);
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
    spec_wait_start();
    if (env.lane_spec == null) continue;

    // Early rounds land mid-frame, later ones near the last payload word
    target = (round < 6) ? env.lane_spec.start_cycle + 12 : env.lane_spec.last_word_cycle - 12 + round;
    while (now_cycle() + 10 < target) @(posedge env.misc.clk);
    spec_peer_rst(s);
    spec_wait_idle();
    spec_reopen(s);
  end
  check_registers(picked);
  env.close_counters(counters);
endtask

// ABORT and the retry limit while a frame is armed, then a COMMIT
task automatic spec_kill_with_armed_frame();
  int unsigned picked[$];
  toe_session s;
  yl_strat_request arm;
  yl_strat_request commit;

  env.globals.rto_init    = 3;
  env.globals.rto_max     = 6;
  env.globals.retry_limit = 1;
  env.write_globals();
  spec_open(2, picked);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, 90, 2));

  phase("ABORT while armed, COMMIT after strat_disarm_o");
  spec_arm(s, 0, arm);
  env.abort_session(s);
  while (env.disarm_expects.size() != 0) @(posedge env.misc.clk);
  commit = env.strat_send(STRAT_COMMIT, s.index);
  env.strat_wait(commit);
  spec_reopen(s);

  phase("retry limit while armed");
  begin
    int unsigned resent;
    longint start;
    s.ack_policy = ACK_HELD;
    s.peer_silent = 1;
    env.queue_order(s.index, 100);
    while (s.queued_bytes != 0) @(posedge env.misc.clk);
    while (s.next_unsent != s.segments.size()) @(posedge env.misc.clk);
    resent = s.rtx_frames;
    while (s.rtx_frames == resent) @(posedge env.misc.clk);
    env.wait_cycles(60);
    spec_arm(s, 0, arm);
    if (!arm.accepted) env.error("ARM before the retry limit refused");

    // The second expiry resets the session: RST, RESET, disarm
    s.expect_rst = 1;
    s.expect_event(EVT_RESET, 0, now_cycle());
    env.spec_kill(s, now_cycle(), now_cycle() + (env.globals.rto_max + 2) * tick_period);
    start = now_cycle();
    while (s.expect_rst && now_cycle() - start < 20 * tick_period) @(posedge env.misc.clk);
    if (s.expect_rst) env.error("no RST at the retry limit");
    s.state = TCP_CLOSED;
    s.ack_policy = ACK_AT_ONCE;
    s.peer_silent = 0;
    commit = env.strat_send(STRAT_COMMIT, s.index);
    env.strat_wait(commit);
  end
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// CLOSE with a frame armed and its reservation lapsed, then with a frame on the wire
task automatic spec_close_with_armed_frame();
  int unsigned picked[$];
  int unsigned others[$];
  toe_session s;
  yl_strat_request arm;
  yl_strat_request commit;
  longint at;

  env.globals.resv_limit = 1;
  env.write_globals();
  spec_open(3, picked);
  s = env.sessions[picked[0]];
  others = picked[1:$];
  env.write_template(spec_template(0, 150, 2));

  phase("reservation lapses, other frames go out, then CLOSE");
  spec_arm(s, 0, arm);
  env.wait_cycles(3 * tick_period);
  foreach (others[i]) env.queue_order(others[i], $urandom_range(400, 1));
  env.wait_cycles(100);
  env.close_session(s);
  while (env.disarm_expects.size() != 0) @(posedge env.misc.clk);
  commit = env.strat_send(STRAT_COMMIT, s.index);
  env.strat_wait(commit);
  env.wait_quiet();
  spec_reopen(s);

  phase("CLOSE while the frame is on the wire, FIN after it");
  spec_arm(s, 0, arm);
  spec_edge(at);
  at = spec_bind_all(s.index, env.templates[0], at + 1);
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
  spec_wait_start();
  env.close_session(s);
  env.wait_quiet();
  if (s.state != TCP_CLOSED && s.state != TCP_TIME_WAIT)
    env.error($sformatf("session in %s after CLOSE", s.state.name()));
  check_registers(others);
  env.close_counters(counters);
endtask

// CANCEL of a committed frame waiting behind another session's frame
task automatic spec_cancel_behind_other_frame();
  int unsigned picked[$];
  int unsigned others[$];
  toe_session s;
  bit stop;

  spec_open(4, picked, 1);
  s = env.sessions[picked[0]];
  others = picked[1:$];
  env.orders.gap_percent = 0;
  env.write_template(spec_template(0, 120, 1));
  fork
    spec_background(others, stop, 100, 1460);
  join_none

  for (int round = 0; round < 20; round++) begin
    yl_strat_request arm;
    yl_strat_request cancel;
    longint at;
    longint other_start;
    other_start = -1;
    while (other_start < 0) begin
      spec_edge(at);
      if (env.lane_in_frame && env.lane_start == at - 1) other_start = at - 1;
    end
    spec_arm(s, 0, arm);
    if (!arm.accepted) continue;
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[0], at + 1);
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
    cancel = env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + 1 + $urandom_range(60));
    env.strat_wait(cancel);
    if (!cancel.accepted) env.error("CANCEL of a committed frame waiting for the port refused");
    spec_wait_idle();
    env.wait_cycles($urandom_range(200));
  end
  stop = 1;
  env.wait_quiet();
  if (s.spec_frames != 0 || s.spec_aborted != 0)
    env.error($sformatf("%0d withdrawn frames reached the wire", s.spec_frames + s.spec_aborted));
  env.close_counters(counters);
endtask

// ARM in mid-frame under back-to-back traffic, then COMMIT
task automatic spec_reserve_under_load();
  int unsigned picked[$];
  int unsigned others[$];
  toe_session s;
  bit stop;

  spec_open(6, picked, 1);
  s = env.sessions[picked[0]];
  others = picked[1:$];
  env.orders.gap_percent = 0;
  env.write_template(spec_template(0, 180, 2));
  env.write_template(spec_template(1, 40, 1));
  fork
    spec_background(others, stop, 100);
  join_none

  for (int round = 0; round < 40; round++) begin
    yl_strat_request arm;
    longint at;
    env.wait_cycles($urandom_range(400, 1));
    spec_arm(s, round % 2, arm);
    if (!arm.accepted) continue;
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[round % 2], at + 1);
    if (at < arm.cycle + 3 + (round % 5) * 60) at = arm.cycle + 3 + (round % 5) * 60;
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
    spec_wait_idle();
    if (round % 10 == 9) phase($sformatf("%0d of 40 arms", round + 1));
  end
  stop = 1;
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// Template writes refused while armed or on the wire, and the layout rules
task automatic spec_template_write_while_armed();
  int unsigned picked[$];
  toe_session s;
  toe_template shape;
  yl_strat_request arm;
  longint at;

  spec_open(1, picked);
  s = env.sessions[picked[0]];

  phase("layout rules on VALID");
  shape = spec_template(4, 2, 0);
  env.write_template(shape);
  shape = spec_template_tail_field(5, 50, 4);
  shape.width[0] = 0;
  env.write_template(shape);
  shape = spec_template_tail_field(6, 50, 4);
  shape.width[0] = 9;
  shape.offset[0] = 10;
  env.write_template(shape);
  shape = spec_template_tail_field(7, 50, 4);
  shape.offset[0] = 45;
  env.write_template(shape);
  shape = spec_template_tail_field(8, 50, 4);
  shape.used[1] = 1;
  shape.width[1] = 3;
  shape.offset[1] = shape.offset[0] + 3;
  env.write_template(shape);
  shape = spec_template_tail_field(9, 3, 1);
  env.write_template(shape);
  for (int t = 4; t <= 9; t++) begin
    spec_arm(s, t, arm);
    if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
    spec_wait_idle();
  end

  phase("writes while armed");
  env.write_template(spec_template(0, 100, 2));
  env.write_template(spec_template(1, 100, 2));
  spec_arm(s, 0, arm);
  env.write_template(spec_template(0, 60, 1));
  env.write_template(spec_template(1, 70, 1));
  void'(env.strat_send(STRAT_CANCEL, s.index));
  spec_wait_idle();

  phase("writes while committed and on the wire, then the frame as first written");
  env.write_template(spec_template(0, 250, 2));
  spec_arm(s, 0, arm);
  spec_edge(at);
  at = spec_bind_all(s.index, env.templates[0], at + 1);
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at + 600));
  env.write_template(spec_template(0, 30, 1));
  spec_wait_start();
  env.write_reg(env.template_desc(0, TPL_LEN), 20, RESP_SLVERR);
  spec_wait_idle();
  env.write_template(spec_template(0, 44, 1));
  spec_arm(s, 0, arm);
  spec_edge(at);
  at = spec_bind_all(s.index, env.templates[0], at + 1);
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
  spec_wait_idle();
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// Kinds of disturbance on the armed session in spec_random
typedef enum int unsigned {
  SPEC_UPSET_NONE,
  SPEC_UPSET_RST_ARMED,
  SPEC_UPSET_ABORT_ARMED,
  SPEC_UPSET_CLOSE_ARMED,
  SPEC_UPSET_RST_ON_WIRE,
  SPEC_UPSET_RST_AT_COMMIT,
  SPEC_UPSET_ORDER_ARMED,
  SPEC_UPSET_ABORT_ON_WIRE,
  SPEC_UPSET_ABORT_AT_COMMIT
} spec_upset_e;

// Session conditions that a spec_random round sets up before its ARM
typedef enum int unsigned {
  SPEC_SETUP_PLAIN,
  SPEC_SETUP_WINDOW,
  SPEC_SETUP_FIXUP,
  SPEC_SETUP_UNSENT,
  SPEC_SETUP_INGRESS,
  SPEC_SETUP_HELD
} spec_setup_e;

// Rounds of spec_random, and the rounds within which every required case must be reached
localparam int unsigned SPEC_ROUNDS = 120;
localparam int unsigned SPEC_REACH_ROUNDS = SPEC_ROUNDS / 2;

// Percentage of rounds steered to an unreached case while one is left
localparam int unsigned SPEC_STEER_PERCENT = 75;

// Index drawn with the given weights
function int unsigned spec_pick(int unsigned weights[$]);
  int unsigned total;
  int unsigned draw;
  total = 0;
  foreach (weights[i]) total += weights[i];
  draw = $urandom_range(total - 1);
  foreach (weights[i]) begin
    if (draw < weights[i]) return i;
    draw -= weights[i];
  end
  return 0;
endfunction

function bit spec_unreached(string names[$]);
  foreach (names[i]) if (!env.cover_hits.exists(names[i])) return 1;
  return 0;
endfunction

function string spec_upset_name(spec_upset_e upset);
  case (upset)
    SPEC_UPSET_RST_ARMED:       return "spec random RST while armed";
    SPEC_UPSET_ABORT_ARMED:     return "spec random ABORT while armed";
    SPEC_UPSET_CLOSE_ARMED:     return "spec random CLOSE while armed";
    SPEC_UPSET_RST_ON_WIRE:     return "spec random RST on the wire";
    SPEC_UPSET_RST_AT_COMMIT:   return "spec random RST at the commit point";
    SPEC_UPSET_ORDER_ARMED:     return "spec random order queued while armed";
    SPEC_UPSET_ABORT_ON_WIRE:   return "spec random ABORT on the wire";
    SPEC_UPSET_ABORT_AT_COMMIT: return "spec random ABORT at the commit point";
    default:                    return "spec random undisturbed";
  endcase
endfunction

function string spec_setup_name(spec_setup_e setup);
  case (setup)
    SPEC_SETUP_WINDOW:  return "zero window reopened around the ARM check";
    SPEC_SETUP_FIXUP:   return "template with a zero fixup or TCP checksum";
    SPEC_SETUP_UNSENT:  return "order held by a zero window";
    SPEC_SETUP_INGRESS: return "ARM during an order packet";
    SPEC_SETUP_HELD:    return "record ring full, then three duplicate ACKs";
    default:            return "plain";
  endcase
endfunction

function string spec_window_case(int unsigned distance);
  return $sformatf("spec random window update with the ARM check at c + %0d", distance);
endfunction

// Required cases that each disturbance or setup reaches
function void spec_upset_cases(spec_upset_e upset, ref string names[$]);
  names.push_back(spec_upset_name(upset));
  case (upset)
    SPEC_UPSET_RST_ARMED, SPEC_UPSET_ABORT_ARMED: names.push_back("spec kill while SPEC_ARMED");
    SPEC_UPSET_CLOSE_ARMED:   names.push_back("spec close of an armed frame");
    SPEC_UPSET_RST_ON_WIRE:   names.push_back("spec kill while SPEC_ON_WIRE");
    SPEC_UPSET_ORDER_ARMED:   names.push_back($sformatf("order dropped %0d", ODROP_SPEC));
    SPEC_UPSET_ABORT_ON_WIRE: names.push_back("spec random ABORT meets the frame, frame aborted");
    SPEC_UPSET_ABORT_AT_COMMIT: names.push_back("spec random ABORT meets the frame, frame completed");
    default: ;
  endcase
endfunction

function void spec_setup_cases(spec_setup_e setup, ref string names[$]);
  case (setup)
    SPEC_SETUP_WINDOW: begin
      for (int distance = 3; distance <= 5; distance++) names.push_back(spec_window_case(distance));
      names.push_back("spec arm refused REFUSE_WINDOW");
    end
    SPEC_SETUP_FIXUP: begin
      names.push_back("tx speculative fixup sent as 0x0000");
      names.push_back("tx speculative fixup sent as 0xFFFF");
      names.push_back("tx speculative TCP checksum 0x0000");
    end
    SPEC_SETUP_UNSENT: begin
      names.push_back("spec arm refused REFUSE_UNSENT");
      names.push_back("spec arm refused REFUSE_CLOSE_PEND");
    end
    SPEC_SETUP_INGRESS: names.push_back("spec arm refused REFUSE_INGRESS_OPEN");
    SPEC_SETUP_HELD: begin
      names.push_back("spec arm refused REFUSE_ROOM");
      names.push_back("spec arm refused REFUSE_RETRANSMIT");
    end
    default: ;
  endcase
endfunction

// Cases of the plain rounds: stray requests, binds and cancels
function void spec_plain_cases(ref string names[$]);
  names.push_back("spec arm refused REFUSE_SPEC_BUSY");
  names.push_back("spec arm refused REFUSE_NOT_ESTAB");
  names.push_back("spec arm refused REFUSE_TEMPLATE");
  names.push_back("spec STRAT_BIND refused REFUSE_NOT_ARMED");
  names.push_back("spec STRAT_COMMIT refused REFUSE_NOT_ARMED");
  names.push_back("spec STRAT_CANCEL refused REFUSE_NOT_ARMED");
  names.push_back("spec STRAT_BIND refused REFUSE_TOO_LATE");
  names.push_back("spec cancel in the cycle of the last payload word");
  names.push_back("spec cancel one cycle before the last payload word");
  names.push_back("spec cancel in the cycle of the last payload word, FCS in the next word");
  names.push_back("spec cancel one cycle before the last payload word, FCS in the next word");
  names.push_back("spec bind at an odd offset");
  names.push_back("tx speculative frame of odd length");
endfunction

function spec_setup_e spec_pick_setup();
  int unsigned weights[$];
  weights = '{64, 12, 10, 5, 5, 4};
  return spec_setup_e'(spec_pick(weights));
endfunction

function spec_upset_e spec_pick_upset();
  int unsigned weights[$];
  weights = '{64, 4, 4, 4, 4, 5, 5, 4, 5};
  return spec_upset_e'(spec_pick(weights));
endfunction

// Every required case once, in the order of the report
function void spec_required_cases(ref string unique_names[$]);
  string names[$];
  for (int setup = 1; setup <= SPEC_SETUP_HELD; setup++) spec_setup_cases(spec_setup_e'(setup), names);
  for (int upset = 1; upset <= SPEC_UPSET_ABORT_AT_COMMIT; upset++) spec_upset_cases(spec_upset_e'(upset), names);
  spec_plain_cases(names);
  foreach (names[i]) if (!(names[i] inside {unique_names})) unique_names.push_back(names[i]);
endfunction

function bit spec_all_reached();
  string names[$];
  spec_required_cases(names);
  return !spec_unreached(names);
endfunction

// Unreached required case that a round aims at, or an empty string for a round drawn freely
function string spec_pick_goal();
  string names[$];
  string open[$];
  spec_required_cases(names);
  foreach (names[i]) if (!env.cover_hits.exists(names[i])) open.push_back(names[i]);
  if (open.size() == 0 || $urandom_range(99) >= SPEC_STEER_PERCENT) return "";
  return open[$urandom_range(open.size() - 1)];
endfunction

// Setup and disturbance of the round that can reach the goal
function void spec_goal_round(string goal, output spec_setup_e setup, output spec_upset_e upset);
  setup = SPEC_SETUP_PLAIN;
  upset = SPEC_UPSET_NONE;
  for (int kind = 1; kind <= SPEC_SETUP_HELD; kind++) begin
    string names[$];
    spec_setup_cases(spec_setup_e'(kind), names);
    if (goal inside {names}) begin
      setup = spec_setup_e'(kind);
      return;
    end
  end
  for (int kind = 1; kind <= SPEC_UPSET_ABORT_AT_COMMIT; kind++) begin
    string names[$];
    spec_upset_cases(spec_upset_e'(kind), names);
    if (goal inside {names}) begin
      upset = spec_upset_e'(kind);
      return;
    end
  end
endfunction

// Template of a plain round aimed at a goal that needs a frame of a given shape
function int unsigned spec_goal_template(toe_session s, string goal);
  int unsigned fits[$];
  for (int index = 0; index < NUM_TEMPLATES - 2; index++) begin
    toe_template shape;
    int unsigned end_lane;
    bit fields;
    bit odd_field;
    shape = env.templates[index];
    if (!shape.valid || shape.length > s.eff_mss) continue;
    end_lane  = (54 + 4 * s.vlan_en + shape.length) % 8;
    fields    = 0;
    odd_field = 0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      fields |= shape.used[f];
      odd_field |= shape.used[f] && shape.offset[f] % 2;
    end
    if (goal == "spec cancel in the cycle of the last payload word, FCS in the next word" ||
        goal == "spec cancel one cycle before the last payload word, FCS in the next word") begin
      if (end_lane == 0 || end_lane > 4) fits.push_back(index);
    end else if (goal == "spec bind at an odd offset") begin
      if (odd_field) fits.push_back(index);
    end else if (goal == "tx speculative frame of odd length") begin
      if (shape.length % 2) fits.push_back(index);
    end else if (goal == "spec STRAT_BIND refused REFUSE_TOO_LATE") begin
      if (fields) fits.push_back(index);
    end else begin
      fits.push_back(index);
    end
  end
  if (fits.size() == 0) return spec_random_template(s);
  return fits[$urandom_range(fits.size() - 1)];
endfunction

// Valid template that the session can take, from the ones written at the start
function int unsigned spec_random_template(toe_session s);
  int unsigned index;
  for (int attempt = 0; attempt < 50; attempt++) begin
    index = $urandom_range(NUM_TEMPLATES - 3);
    if (env.templates[index].valid && env.templates[index].length <= s.eff_mss) return index;
  end
  return index;
endfunction

// Session that the test never opened
function int unsigned spec_closed_session(int unsigned picked[$]);
  int unsigned index;
  do index = $urandom_range(NUM_SESSIONS - 1); while (index inside {picked});
  return index;
endfunction

// Background traffic of spec_random, members because tasks may not write ref arguments after a delay
bit spec_random_stop;
bit spec_random_running;

task automatic spec_random_background(int unsigned others[$]);
  spec_random_stop = 0;
  spec_random_running = 1;
  fork
    begin
      spec_background(others, spec_random_stop);
      spec_random_running = 0;
    end
  join_none
endtask

// Pause the background traffic, reopen the session and resume
task automatic spec_random_reopen(toe_session s, int unsigned others[$]);
  spec_random_stop = 1;
  while (spec_random_running) @(posedge env.misc.clk);
  spec_reopen(s);
  spec_random_background(others);
endtask

// Wait until nothing of the session is in flight, so no frame races the kill
task automatic spec_random_settle(toe_session s, output bit settled);
  longint start;
  start = now_cycle();
  settled = 0;
  while (!spec_random_session_quiet(s)) begin
    @(posedge env.misc.clk);
    if (now_cycle() - start > 5000) return;
  end
  settled = 1;
endtask

function bit spec_random_session_quiet(toe_session s);
  if (env.rx.pending.num() != 0 || env.rx.lanes.size() != 0) return 0;
  foreach (env.expected_payload[i]) if (env.expected_payload[i].session == s.index) return 0;
  return s.owed.size() == 0 && s.peer_outbox.size() == 0 && s.ack_due < 0 && s.queued_bytes == 0 &&
         s.ack_valid && s.last_ack == s.rcv_nxt && s.snd_una == s.snd_nxt && s.next_unsent == s.segments.size();
endfunction

// Kill or CLOSE of the armed frame, then a COMMIT that must be refused
task automatic spec_random_kill_armed(toe_session s, spec_upset_e upset, int unsigned others[$]);
  yl_strat_request commit;
  yl_strat_request arm;
  case (upset)
    SPEC_UPSET_RST_ARMED: begin
      spec_peer_rst(s);
      while (s.state != TCP_CLOSED) @(posedge env.misc.clk);
      env.wait_cycles(2);
    end
    SPEC_UPSET_ABORT_ARMED: env.abort_session(s);
    default: env.close_session(s);
  endcase
  while (env.disarm_expects.size() != 0) @(posedge env.misc.clk);
  commit = env.strat_send(STRAT_COMMIT, s.index);
  env.strat_wait(commit);

  // Arm the killed session again now and then
  if (upset != SPEC_UPSET_CLOSE_ARMED && $urandom_range(2) == 0) spec_arm(s, spec_random_template(s), arm);
  env.hit(spec_upset_name(upset));
  spec_random_reopen(s, others);
endtask

// Close the window, then reopen it with the ARM's check cycle a drawn distance after the update's
// last FCS byte (cycle c)
task automatic spec_random_window(toe_session s, int unsigned index, output yl_strat_request arm);
  int unsigned weights[$];
  int unsigned distance;
  yl_frame f;
  yl_rx_item item;
  longint fcs;

  // Close the window
  s.peer_window = 0;
  env.peer_send_ack(s);
  env.wait_cycles(60);

  // Draw a distance from 2 to 6, mostly around the cycle the rule leaves open
  weights = '{1, 3, 3, 3, 1};
  for (int d = 3; d <= 5; d++) if (!env.cover_hits.exists(spec_window_case(d))) weights[d-2] *= 3;
  distance = 2 + spec_pick(weights);

  // Reopen with a bare window update
  s.peer_window = 16'hFFFF;
  f = env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt);
  item = env.send_frame(f, s.index, RX_GOOD, -1, 0, $urandom_range(1));
  while (item.start_cycle < 0) @(posedge env.misc.clk);
  fcs = spec_fcs_cycle(item);
  if (fcs + distance - 1 <= now_cycle()) begin
    env.error($sformatf("window update ends in cycle %0d, too close for an ARM check at c + %0d", fcs, distance));
    arm = env.strat_send(STRAT_ARM, s.index, index);
    env.strat_wait(arm);
    return;
  end
  arm = env.strat_send(STRAT_ARM, s.index, index, 0, 0, fcs + distance - 1);
  env.strat_wait(arm);
  env.hit(spec_window_case(distance));
  if (distance == 4) env.hit({spec_window_case(distance), arm.accepted ? ", seen" : ", not seen"});

  // A check at c + 3 or earlier never sees the update, one at c + 5 or later always does
  if (distance <= 3 && (arm.accepted || arm.reason != REFUSE_WINDOW))
    env.error($sformatf("ARM checked at c + %0d answered %s, expected REFUSE_WINDOW", distance,
                        arm.accepted ? "accepted" : refuse_name(arm.reason)));
  if (distance >= 5 && !arm.accepted)
    env.error($sformatf("ARM checked at c + %0d refused with %s after the window opened", distance,
                        refuse_name(arm.reason)));
endtask

// Place a fixup word in the last two payload bytes, weighted as the payload sum weighs them
function void spec_set_fixup(toe_template shape, bit [15:0] value);
  int unsigned last;
  last = shape.length - 1;
  if ((last - 1) % 2 == 0) {shape.payload[last-1], shape.payload[last]} = value;
  else {shape.payload[last], shape.payload[last-1]} = value;
endfunction

// Template whose fixup or TCP checksum computes to zero, sent whole
task automatic spec_random_fixup(toe_session s);
  toe_template shape;
  yl_strat_request arm;
  int unsigned index;
  int unsigned length;
  int unsigned kind;
  int unsigned weights[$];
  bit [15:0] fixup;
  bit [63:0] values[NUM_FIELDS];
  longint at;

  // Field 0 at least two bytes wide, in the spare template
  index = NUM_TEMPLATES - 2;
  do begin
    length = $urandom_range(TEMPLATE_BYTES, 10);
    shape  = spec_template(index, length, $urandom_range(NUM_FIELDS, 1));
  end while (shape.width[0] < 2);

  // Kinds: eight-byte fields of zeros bound with all ones under a zero fixup, fixup 0xFFFF with the
  // placeholders bound again, a random fixup cancelled by field 0, and a TCP checksum of zero
  weights = '{1, 1, 2, 2};
  if (!env.cover_hits.exists("tx speculative fixup sent as 0x0000")) weights[0] *= 3;
  if (!env.cover_hits.exists("tx speculative fixup sent as 0xFFFF")) begin
    weights[1] *= 3;
    weights[2] *= 3;
  end
  if (!env.cover_hits.exists("tx speculative TCP checksum 0x0000")) weights[3] *= 3;
  kind = spec_pick(weights);

  // Every adder input of the fixup is then zero, which the fixup arithmetic sends as 0x0000
  if (kind == 0) begin
    int unsigned count;
    int unsigned slot;
    count = (length - 2) / FIELD_MAX_BYTES;
    count = $urandom_range((count < NUM_FIELDS) ? count : NUM_FIELDS, 1);
    slot  = (length - 2) / count;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      shape.used[f] = f < count;
      if (!shape.used[f]) continue;
      shape.width[f]  = FIELD_MAX_BYTES;
      shape.offset[f] = f * slot + $urandom_range(slot - FIELD_MAX_BYTES);
      for (int i = 0; i < FIELD_MAX_BYTES; i++) shape.payload[shape.offset[f]+i] = 8'h00;
    end
  end

  for (int f = 0; f < NUM_FIELDS; f++) begin
    values[f] = (kind == 0) ? '1 : spec_value();
    if (kind == 1)
      for (int i = 0; i < shape.width[f]; i++) values[f][8*(shape.width[f]-1-i)+:8] = shape.payload[shape.offset[f]+i];
  end
  case (kind)
    0: fixup = 16'h0000;
    1: fixup = 16'hFFFF;
    default: fixup = 16'($urandom);
  endcase
  spec_set_fixup(shape, fixup);

  // Field 0 carries the ones' complement difference of every other byte in its first two bytes
  if (kind == 2) begin
    bit [15:0] target;
    int unsigned first;
    target = fixup;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if (!shape.used[f]) continue;
      for (int i = 0; i < shape.width[f]; i++) begin
        int unsigned offset;
        offset = shape.offset[f] + i;
        target = csum_add(target, env.byte_weight(shape.payload[offset], offset));
        if (f != 0) target = csum_add(target, ~env.byte_weight(values[f][8*(shape.width[f]-1-i)+:8], offset));
      end
    end
    first = shape.offset[0];
    values[0] = 0;
    values[0][8*(shape.width[0]-1)+:8] = (first % 2 == 0) ? target[15:8] : target[7:0];
    values[0][8*(shape.width[0]-2)+:8] = (first % 2 == 0) ? target[7:0] : target[15:8];
  end

  // Fixup equal to the checksum of the frame with a zero fixup, so the sent checksum computes to zero
  if (kind == 3) begin
    toe_spec_frame trial;
    bytes_t frame_bytes;
    bit zero;
    yl_frame parsed;
    spec_set_fixup(shape, 16'h0000);
    trial              = new();
    trial.session      = s.index;
    trial.shape        = shape;
    trial.seq          = s.commit_tail;
    trial.header_bytes = 54 + 4 * s.vlan_en;
    trial.placeholder  = shape.bytes();
    frame_bytes = env.spec_frame_bytes(trial, s.rcv_nxt, zero);
    parsed = new();
    void'(parsed.unpack(frame_bytes));
    spec_set_fixup(shape, parsed.tcp_csum);
  end
  env.write_template(shape);
  env.hit($sformatf("spec random fixup round of kind %0d", kind));

  // Bind every field, commit, and let the frame complete
  spec_arm(s, index, arm);
  if (!arm.accepted) return;
  spec_edge(at);
  at++;
  for (int f = 0; f < NUM_FIELDS; f++) begin
    if (!shape.used[f]) continue;
    void'(env.strat_send(STRAT_BIND, s.index, 0, f, values[f], at));
    at++;
  end
  void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
  spec_wait_start();
  spec_wait_idle();
endtask

// Committed bytes held back by a zero window, then a CLOSE that waits behind them
task automatic spec_random_unsent(toe_session s, int unsigned index, int unsigned others[$]);
  yl_strat_request arm;
  bit closing;

  // Close the window and commit an order behind it
  s.peer_window = 0;
  env.peer_send_ack(s);
  env.wait_cycles(60);
  env.queue_order(s.index, $urandom_range(s.eff_mss, 1));
  while (s.queued_bytes != 0) @(posedge env.misc.clk);
  env.wait_cycles(20);
  spec_arm(s, index, arm);
  if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));

  // Close behind the unsent order in half of the rounds
  closing = $urandom_range(1) || !env.cover_hits.exists("spec arm refused REFUSE_CLOSE_PEND");
  if (closing) begin
    env.close_session(s);
    env.wait_cycles(30);
    spec_arm(s, index, arm);
    if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
  end
  spec_wait_idle();

  // Reopen the window, which lets the order and any FIN go
  s.peer_window = 16'hFFFF;
  env.peer_send_ack(s);
  if (closing) spec_random_reopen(s, others);
endtask

// ARM while an order packet of the session is still being written
task automatic spec_random_ingress(toe_session s, int unsigned index);
  yl_strat_request arm;
  int unsigned gaps;
  int unsigned length;
  int unsigned distance;
  longint start;

  // Draw a packet of at least half the MSS
  length = $urandom_range(s.eff_mss, s.eff_mss / 2);
  if (!env.order_fits(s, length)) return;

  // Slow the order path so that the packet spans many cycles
  gaps = env.orders.gap_percent;
  env.orders.gap_percent = 90;
  env.queue_order(s.index, length);
  start = now_cycle();
  while (!s.ingress_open && now_cycle() - start < 5000) @(posedge env.misc.clk);
  env.wait_cycles($urandom_range(12, 1));
  spec_arm(s, index, arm);
  start = now_cycle();
  while (s.queued_bytes != 0 && now_cycle() - start < 20000) @(posedge env.misc.clk);
  env.orders.gap_percent = gaps;
  if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
  spec_wait_idle();

  // Another ARM a few cycles after the packet's last beat, which must no longer count it
  distance = now_cycle() + 1 - s.ingress_last;
  if (distance < 5) distance = $urandom_range(5, distance);
  arm = env.strat_send(STRAT_ARM, s.index, index, 0, 0, s.ingress_last + distance);
  env.strat_wait(arm);
  env.hit($sformatf("spec random ARM %0d cycles after the last beat of an order packet", distance));
  if (env.trace)
    env.note($sformatf("ARM %0d cycles after the last beat (cycle %0d) of session %0d answered %s", distance,
                       s.ingress_last, s.index, arm.accepted ? "accepted" : refuse_name(arm.reason)));
  if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
  spec_wait_idle();
endtask

// Record ring filled while the peer holds its ACKs, then three duplicate ACKs and an ARM while the head
// segment is resent
task automatic spec_random_held(toe_session s, int unsigned index);
  yl_strat_request arm;
  yl_rx_item item;
  longint fcs;
  longint start;

  // Hold every ACK of the peer
  s.ack_policy = ACK_HELD;
  s.peer_silent = 1;

  // Fill the ring, the head segment a full MSS so that its resend takes a while
  for (int i = 0; i < NUM_RECORDS; i++) env.queue_order(s.index, (i == 0) ? s.eff_mss : $urandom_range(8, 1));
  start = now_cycle();
  while (s.queued_bytes != 0 && now_cycle() - start < 5000) @(posedge env.misc.clk);
  while (s.next_unsent != s.segments.size() && now_cycle() - start < 5000) @(posedge env.misc.clk);
  env.wait_cycles(30);
  spec_arm(s, index, arm);
  if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
  spec_wait_idle();

  // Three duplicate ACKs start a resend of the head segment
  for (int i = 0; i < 3; i++) item = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.snd_una), s.index);
  while (item.start_cycle < 0) @(posedge env.misc.clk);
  fcs = spec_fcs_cycle(item);
  arm = env.strat_send(STRAT_ARM, s.index, index, 0, 0, fcs + $urandom_range(12, 4));
  env.strat_wait(arm);
  if (arm.accepted) void'(env.strat_send(STRAT_CANCEL, s.index));
  spec_wait_idle();

  // Release the ACKs and let the ring drain before the next ARM, because the ROOM seen by an arm check
  // frees one record every 5 cycles after the ACK
  s.ack_policy = ACK_AT_ONCE;
  s.peer_silent = 0;
  s.ack_due = now_cycle();
  begin
    bit settled;
    spec_random_settle(s, settled);
  end
  env.wait_cycles(5 * NUM_RECORDS + 40);
endtask

// Table of the required cases, failing the test on any never reached or reached only in the second half
function void spec_random_report(int reached_round);
  string unique_names[$];
  spec_required_cases(unique_names);
  $display("%-75s %s", "required case", "reached");
  foreach (unique_names[i]) begin
    int unsigned count;
    count = env.cover_hits.exists(unique_names[i]) ? env.cover_hits[unique_names[i]] : 0;
    $display("  %-73s %0d", unique_names[i], count);
    if (count == 0) env.error($sformatf("required case never reached: %s", unique_names[i]));
  end

  // Every case must be reached within the first half of the run
  if (reached_round < 0) begin
    $display("required cases: not every case reached in %0d rounds", SPEC_ROUNDS);
  end else begin
    $display("required cases: every case reached within the first %0d of %0d rounds", reached_round, SPEC_ROUNDS);
    if (reached_round > SPEC_REACH_ROUNDS)
      env.error($sformatf("every required case reached only after %0d rounds, more than %0d", reached_round,
                          SPEC_REACH_ROUNDS));
  end
endfunction

// Random orders, peer data and speculative frames with random binds, commits and cancels
task automatic spec_random();
  int unsigned picked[$];
  int unsigned others[$];
  int reached_round;

  spec_open($urandom_range(6, 3), picked);
  others = picked[1:$];
  env.payload.ready_percent = 70;
  env.event_sink.ready_percent = 60;
  env.axil.ready_percent = 70;
  spec_write_templates(NUM_TEMPLATES - 2);
  spec_random_background(others);
  reached_round = -1;

  for (int round = 0; round < SPEC_ROUNDS; round++) begin
    toe_session s;
    yl_strat_request arm;
    int unsigned index;
    longint at;
    longint when[NUM_FIELDS];
    int unsigned commit_kind;
    int unsigned cancel_kind;
    int unsigned bind_kind[NUM_FIELDS];
    yl_strat_request plan[$];
    spec_setup_e setup;
    spec_upset_e upset;
    string cancel_cases[$];
    string goal;

    if (round != 0 && round % 40 == 0) phase($sformatf("%0d of %0d rounds", round, SPEC_ROUNDS));
    if (reached_round < 0 && spec_all_reached()) begin
      reached_round = round;
      env.note($sformatf("every required case reached within the first %0d rounds", round));
    end
    s = env.sessions[picked[0]];

    // Aim most rounds at a case not yet reached, draw the others freely
    goal = spec_pick_goal();
    if (goal != "") begin
      spec_goal_round(goal, setup, upset);
      env.note($sformatf("round %0d: aimed at %s", round, goal));
    end else begin
      setup = spec_pick_setup();
      upset = (setup == SPEC_SETUP_PLAIN) ? spec_pick_upset() : SPEC_UPSET_NONE;
    end

    // Keep peer data away from a round that kills the session or needs it quiet
    if (setup == SPEC_SETUP_PLAIN && upset inside {SPEC_UPSET_NONE, SPEC_UPSET_ORDER_ARMED}) begin
      if ($urandom_range(9) == 0) peer_data(s, $urandom_range(s.mss, 1));
    end else begin
      bit settled;
      spec_random_settle(s, settled);
      if (!settled) begin
        setup = SPEC_SETUP_PLAIN;
        upset = SPEC_UPSET_NONE;
      end
    end
    if (setup != SPEC_SETUP_PLAIN) env.note($sformatf("round %0d: %s", round, spec_setup_name(setup)));
    if (upset != SPEC_UPSET_NONE) env.note($sformatf("round %0d: %s", round, spec_upset_name(upset)));

    // Rounds that end after their own ARMs
    index = spec_random_template(s);
    case (setup)
      SPEC_SETUP_FIXUP: begin
        spec_random_fixup(s);
        continue;
      end
      SPEC_SETUP_UNSENT: begin
        spec_random_unsent(s, index, others);
        continue;
      end
      SPEC_SETUP_INGRESS: begin
        spec_random_ingress(s, index);
        continue;
      end
      SPEC_SETUP_HELD: begin
        spec_random_held(s, index);
        continue;
      end
      default: ;
    endcase

    // Stray request ahead of the ARM, nothing armed or a session never opened
    if (setup == SPEC_SETUP_PLAIN && upset == SPEC_UPSET_NONE && goal != "") begin
      yl_strat_request stray;
      stray = null;
      if (goal == "spec arm refused REFUSE_NOT_ESTAB")
        stray = env.strat_send(STRAT_ARM, spec_closed_session(picked), index);
      for (int code = STRAT_BIND; code <= STRAT_CANCEL; code++) begin
        strat_op_e op;
        op = strat_op_e'(code);
        if (goal == $sformatf("spec %s refused REFUSE_NOT_ARMED", op.name()))
          stray = env.strat_send(code, s.index, 0, $urandom_range(3), spec_value());
      end
      if (stray != null) env.strat_wait(stray);
    end
    if (setup == SPEC_SETUP_PLAIN && $urandom_range(5) == 0) begin
      yl_strat_request stray;
      if ($urandom_range(3) == 0) stray = env.strat_send(STRAT_ARM, spec_closed_session(picked), index);
      else stray = env.strat_send($urandom_range(3, 1), s.index, 0, $urandom_range(3), spec_value());
      env.strat_wait(stray);
    end

    // Template never written for a refusal, a valid one of the shape a goal needs, or any
    if (setup == SPEC_SETUP_WINDOW) begin
      spec_random_window(s, index, arm);
    end else begin
      if (goal == "spec arm refused REFUSE_TEMPLATE") index = NUM_TEMPLATES - 1;
      else if (goal != "") index = spec_goal_template(s, goal);
      else index = $urandom_range(NUM_TEMPLATES - 1);
      spec_arm(s, index, arm);
    end
    if (!arm.accepted) begin
      env.wait_cycles($urandom_range(200, 20));
      continue;
    end

    // Kill or CLOSE the armed session
    if (upset inside {SPEC_UPSET_RST_ARMED, SPEC_UPSET_ABORT_ARMED, SPEC_UPSET_CLOSE_ARMED}) begin
      spec_random_kill_armed(s, upset, others);
      continue;
    end

    // Send an order while armed and hold the frame until the packet has ended
    if (upset == SPEC_UPSET_ORDER_ARMED) begin
      int unsigned length;
      longint start;
      length = $urandom_range(s.eff_mss, 1);
      if (env.order_fits(s, length)) begin
        env.queue_order(s.index, length);
        env.hit(spec_upset_name(upset));
        start = now_cycle();
        while (s.queued_bytes != 0 && now_cycle() - start < 5000) @(posedge env.misc.clk);
        if (s.queued_bytes != 0) env.error("order sent while armed not taken after 5000 cycles");
      end
    end

    // Bind kinds: below 4 early and again at the deadline, 4 to 9 early only, 10 to 13 at the deadline,
    // 14 early and again one cycle late, 15 one cycle late only, 16 or more never. Commit kind 0 never
    // commits, and the cancel kind picks the cycle.
    commit_kind = $urandom_range(9);
    cancel_kind = $urandom_range(11);
    cancel_cases.delete();
    spec_plain_cases(cancel_cases);
    cancel_cases = cancel_cases[7:10];
    if (goal inside {cancel_cases}) begin
      commit_kind = $urandom_range(9, 1);
      cancel_kind = (goal inside {cancel_cases[1], cancel_cases[3]}) ? 2 : 3;
    end

    // Frames aimed at an odd offset or length are sent whole
    if (goal inside {"spec bind at an odd offset", "tx speculative frame of odd length"}) begin
      commit_kind = $urandom_range(9, 1);
      cancel_kind = $urandom_range(11, 7);
    end

    // Frames meant to meet a kill on the wire bind early, commit and are never cancelled
    if (upset inside {SPEC_UPSET_RST_ON_WIRE, SPEC_UPSET_RST_AT_COMMIT, SPEC_UPSET_ABORT_ON_WIRE,
                      SPEC_UPSET_ABORT_AT_COMMIT}) begin
      commit_kind = $urandom_range(9, 1);
      cancel_kind = $urandom_range(11, 7);
    end
    spec_edge(at);
    at++;

    // Second ARM while this one holds the port
    if ($urandom_range(7) == 0 || goal == "spec arm refused REFUSE_SPEC_BUSY") begin
      void'(env.strat_send(STRAT_ARM, picked[$urandom_range(picked.size() - 1)], spec_random_template(s), 0, 0,
                           at));
      at++;
    end
    for (int f = 0; f < NUM_FIELDS; f++) begin
      bind_kind[f] = $urandom_range(19);
      if (goal == "spec STRAT_BIND refused REFUSE_TOO_LATE") bind_kind[f] = 14;
      if (goal == "spec bind at an odd offset") bind_kind[f] = $urandom_range(3);
      if (goal == "tx speculative frame of odd length") bind_kind[f] = $urandom_range(9);
      if (upset inside {SPEC_UPSET_RST_ON_WIRE, SPEC_UPSET_RST_AT_COMMIT, SPEC_UPSET_ABORT_ON_WIRE,
                        SPEC_UPSET_ABORT_AT_COMMIT})
        bind_kind[f] = $urandom_range(9, 4);
      if (!env.templates[index].used[f] || bind_kind[f] >= 10 && bind_kind[f] != 14) continue;
      void'(env.strat_send(STRAT_BIND, s.index, 0, f, spec_value(), at));
      at++;
    end
    if (commit_kind == 0) begin
      if (cancel_kind < 6) void'(env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + $urandom_range(300)));
      else begin
        env.wait_cycles($urandom_range(300, 50));
        void'(env.strat_send(STRAT_CANCEL, s.index));
      end
      spec_wait_idle();
      continue;
    end
    at = (commit_kind == 1) ? at : at + $urandom_range(($urandom_range(1)) ? 5 : 400);
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
    if (cancel_kind == 0) void'(env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + 1));
    if (cancel_kind == 1) void'(env.strat_send(STRAT_CANCEL, s.index, 0, 0, 0, at + 2));
    spec_wait_start();
    if (env.lane_spec == null) begin
      spec_wait_idle();
      continue;
    end

    // Peer RST or ABORT landing on the frame, sent about 10 or 6 cycles ahead of the target
    if (upset inside {SPEC_UPSET_RST_ON_WIRE, SPEC_UPSET_RST_AT_COMMIT, SPEC_UPSET_ABORT_ON_WIRE,
                      SPEC_UPSET_ABORT_AT_COMMIT}) begin
      longint target;
      longint span;
      int unsigned aborted;
      bit abort;
      bit on_lane;
      abort = upset inside {SPEC_UPSET_ABORT_ON_WIRE, SPEC_UPSET_ABORT_AT_COMMIT};
      span = env.lane_spec.last_word_cycle - env.lane_spec.start_cycle;
      if (upset inside {SPEC_UPSET_RST_AT_COMMIT, SPEC_UPSET_ABORT_AT_COMMIT})
        target = env.lane_spec.last_word_cycle + $urandom_range(8) - 4;
      else target = env.lane_spec.start_cycle + 1 + $urandom_range(span > 6 ? span - 6 : 0);
      while (now_cycle() + (abort ? 6 : 10) < target) @(posedge env.misc.clk);

      // Count the case only when the frame is still on the lane
      on_lane = env.lane_spec != null;
      if (on_lane) env.hit(spec_upset_name(upset));
      aborted = s.spec_aborted;
      if (abort) env.abort_session(s);
      else spec_peer_rst(s);
      spec_wait_idle();
      if (abort && on_lane)
        env.hit((s.spec_aborted != aborted) ? "spec random ABORT meets the frame, frame aborted" :
                                              "spec random ABORT meets the frame, frame completed");
      spec_random_reopen(s, others);
      continue;
    end

    // Late binds and the cancel, in cycle order
    spec_bind_deadlines(env.lane_spec, when);
    for (int f = 0; f < NUM_FIELDS; f++) begin
      yl_strat_request request;
      if (!env.templates[index].used[f]) continue;
      if (bind_kind[f] < 10 && bind_kind[f] >= 4) continue;
      if (bind_kind[f] >= 16) continue;
      request = new();
      request.op = STRAT_BIND;
      request.field = f;
      request.at = when[f] + ((bind_kind[f] >= 14) ? 1 : 0);
      plan.push_back(request);
    end
    if (cancel_kind >= 2 && cancel_kind <= 6) begin
      yl_strat_request request;
      request = new();
      request.op = STRAT_CANCEL;
      case (cancel_kind)
        2: request.at = env.lane_spec.last_word_cycle - 1;
        3: request.at = env.lane_spec.last_word_cycle;
        4: request.at = env.lane_spec.last_word_cycle + 1;
        default: request.at = env.lane_spec.start_cycle + 3 + $urandom_range(env.lane_spec.last_word_cycle -
                                                                             env.lane_spec.start_cycle);
      endcase
      plan.push_back(request);
    end
    plan.sort() with (item.at);
    at = now_cycle() + 1;
    foreach (plan[i]) begin
      longint when_at;
      when_at = (plan[i].at < at) ? at : plan[i].at;
      void'(env.strat_send(plan[i].op, s.index, 0, plan[i].field, spec_value(), when_at));
      at = when_at + 1;
    end
    spec_wait_idle();
  end
  spec_random_stop = 1;
  env.wait_quiet();
  if (reached_round < 0 && spec_all_reached()) reached_round = SPEC_ROUNDS;
  spec_summary();
  spec_random_report(reached_round);
  check_registers(picked);
  env.close_counters(counters);
endtask

// An ACK covering a frame still before its commit point is refused, and a resend carries the bytes sent
task automatic spec_ack_beyond_spec_frame();
  int unsigned picked[$];
  toe_session s;

  env.globals.rto_init = 5;
  env.globals.rto_max  = 20;
  env.write_globals();
  spec_open(2, picked);
  s = env.sessions[picked[0]];
  env.write_template(spec_template(0, 256, 3));
  env.write_template(spec_template(1, 180, 2));

  phase("peer ACKs the frame while it is on the wire");
  for (int round = 0; round < 8; round++) begin
    yl_strat_request arm;
    longint at;
    yl_frame f;
    spec_arm(s, round % 2, arm);
    if (!arm.accepted) begin
      env.error($sformatf("round %0d: ARM refused", round));
      continue;
    end
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[round % 2], at + 1);
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
    spec_wait_start();
    if (env.lane_spec == null) continue;

    // The ACK's last FCS byte lands at least 8 cycles before the last payload word
    f = env.peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.snd_nxt + env.templates[round % 2].length);
    void'(env.send_frame(f, s.index));
    env.hit("spec ACK beyond snd_nxt sent during the frame");
    spec_wait_idle();
    env.wait_quiet();
  end

  phase("the peer stays silent, the speculative segment is resent after the RTO");
  begin
    yl_strat_request arm;
    longint at;
    int unsigned resent;
    s.ack_policy  = ACK_HELD;
    s.peer_silent = 1;
    spec_arm(s, 1, arm);
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[1], at + 1);
    void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
    spec_wait_idle();
    resent = s.rtx_frames;
    at = now_cycle();
    while (s.rtx_frames == resent && now_cycle() - at < 20 * tick_period) @(posedge env.misc.clk);
    if (s.rtx_frames == resent) env.error("the speculative segment was never resent");
    s.peer_silent = 0;
    s.ack_policy  = ACK_AT_ONCE;
    s.ack_due     = now_cycle();
  end
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask
