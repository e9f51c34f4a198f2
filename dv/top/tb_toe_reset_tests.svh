// Reset and host periphery tests, methods of toe_test

task automatic run_reset_test(string name, output bit found);
  found = 1;
  case (name)
    "reset_mid_tx_frame":        reset_mid_tx_frame();
    "reset_mid_rx_frame":        reset_mid_rx_frame();
    "reset_mid_order_packet":    reset_mid_order_packet();
    "reset_mid_payload":         reset_mid_payload();
    "reset_mid_axil":            reset_mid_axil();
    "reset_with_armed_frame":    reset_mid_speculation(0);
    "reset_spec_frame_on_wire":  reset_mid_speculation(1);
    "first_cycle_after_reset":   first_cycle_after_reset();
    "event_stall_many_sessions": event_stall_many_sessions();
    "register_map_readback":     register_map_readback();
    default: found = 0;
  endcase
endtask

// Reset pulse

// Expected register values that differ from the reset values, by address
bit [31:0] reset_overrides[bit [15:0]];

function void reset_forget();
  env.reset_model();
  foreach (env.templates[i]) env.templates[i] = new(i);
  foreach (env.own_checks[i]) env.own_checks[i] = 0;
  env.disarm_expects.delete();
endfunction

// Cycles in reset so far, counted from the assertion
int reset_cycle_index;

task automatic reset_check_cycle();
  bit [63:0] data;
  bit [7:0]  ctrl;
  data = env.tx.vif.d;
  ctrl = env.tx.vif.c;
  check_quiet_outputs(reset_cycle_index);
  if (ctrl !== 8'hFF || data !== 64'hFEFE_FEFE_FEFE_FEFE)
    env.error($sformatf("reset cycle %0d: transmit lane %016x/%02x, expected /E/ in every lane", reset_cycle_index,
                        data, ctrl));
  reset_cycle_index++;
endtask

// Assert rst_ni for low_cycles cycles. With align clear the caller is already at a clock edge.
task automatic reset_assert(int unsigned low_cycles, bit align = 1, bit keep_rx = 0);
  bit [8:0]  lanes[$];
  yl_rx_item on_wire[$];
  longint    last_term;
  int        deficit;
  if (align) @(posedge env.misc.clk);
  env.misc.rst_n <= 0;
  reset_cycle_index = 0;
  env.note($sformatf("reset asserted for %0d cycles", low_cycles));

  // Forget the model after every agent has taken the transfers of this edge
  #1;

  // Keep a receive frame going through the reset on request
  lanes     = env.rx.lanes;
  on_wire   = env.rx.on_wire;
  last_term = env.rx.last_term;
  deficit   = env.rx.deficit;
  reset_forget();
  if (keep_rx) begin
    foreach (on_wire[i]) on_wire[i].session = -1;
    env.rx.lanes     = lanes;
    env.rx.on_wire   = on_wire;
    env.rx.last_term = last_term;
    env.rx.deficit   = deficit;
  end

  for (int i = 0; i < low_cycles; i++) begin
    @(posedge env.misc.clk);
    reset_check_cycle();
  end
endtask

// Release rst_ni and return at the edge that starts the last cycle in reset
task automatic reset_release_to_last();
  env.misc.rst_n <= 1;
  for (int i = 0; i < 2; i++) begin
    @(posedge env.misc.clk);
    reset_check_cycle();
  end
endtask

// Check the last cycle in reset, return at the edge that starts the first cycle out of it
task automatic reset_last_cycle();
  @(posedge env.misc.clk);
  reset_check_cycle();
endtask

// Check the first cycle out of reset, return at the edge that ends it
task automatic reset_first_cycle();
  string bad;
  @(posedge env.misc.clk);
  bad = "";
  if (env.tx.vif.c !== 8'hFF || env.tx.vif.d !== 64'h0707_0707_0707_0707)
    bad = {bad, $sformatf(" transmit lane %016x/%02x", env.tx.vif.d, env.tx.vif.c)};
  if (env.axil.vif.awready !== 1 || env.axil.vif.wready !== 1 || env.axil.vif.arready !== 1)
    bad = {bad, " AXI4-Lite ready low"};
  if (env.axil.vif.bvalid !== 0 || env.axil.vif.rvalid !== 0) bad = {bad, " AXI4-Lite response"};
  if (env.strat.vif.ready !== 1) bad = {bad, " strat_ready_o low"};
  if (env.strat.vif.rsp_valid !== 0) bad = {bad, " strat_rsp_valid_o high"};
  if (env.orders.vif.tready !== 1) bad = {bad, " s_order_tready_o low"};
  if (env.payload.vif.tvalid !== 0) bad = {bad, " m_rx_tvalid_o high"};
  if (env.event_sink.vif.valid !== 0) bad = {bad, " evt_valid_o high"};
  if (bad != "") env.error({"first cycle out of reset:", bad});
endtask

// Whole pulse with every check, return at the edge that ends the first cycle out of reset
task automatic reset_pulse(int unsigned low_cycles, bit align = 1, bit keep_rx = 0);
  reset_assert(low_cycles, align, keep_rx);
  reset_release_to_last();
  reset_last_cycle();
  reset_first_cycle();
endtask

// Nothing presented and the lane idle for a while after the reset
task automatic reset_check_idle(int unsigned cycles);
  bit reported;
  for (int i = 0; i < cycles; i++) begin
    @(posedge env.misc.clk);
    if (reported) continue;
    if (env.event_sink.vif.valid) begin
      env.error($sformatf("evt_valid_o high %0d cycles after the reset, session %0d code %s", i,
                          env.event_sink.vif.session, code_name(env.event_sink.vif.code)));
      reported = 1;
    end
    if (env.payload.vif.tvalid) begin
      env.error($sformatf("m_rx_tvalid_o high %0d cycles after the reset", i));
      reported = 1;
    end
    if (env.tx.vif.c !== 8'hFF || env.tx.vif.d !== 64'h0707_0707_0707_0707) begin
      env.error($sformatf("transmit lane %016x/%02x %0d cycles after the reset, expected idle", env.tx.vif.d,
                          env.tx.vif.c, i));
      reported = 1;
    end
  end
endtask

task automatic reset_expect(bit [15:0] addr, bit [31:0] value, string name);
  bit [31:0] seen;
  if (reset_overrides.exists(addr)) value = reset_overrides[addr];
  env.read_reg(addr, seen);
  if (seen !== value) env.error($sformatf("%s (0x%04x) reads 0x%08x, expected 0x%08x", name, addr, seen, value));
endtask

// Every register against its reset value
task automatic reset_check_values();
  bit [31:0] seen;
  phase("registers at their reset values");
  reset_expect(REG_ID, 32'h594C_0100, "ID");
  reset_expect(REG_STATUS, 0, "STATUS");
  reset_expect(REG_LOCAL_MAC_LO, 0, "LOCAL_MAC_LO");
  reset_expect(REG_LOCAL_MAC_HI, 0, "LOCAL_MAC_HI");
  reset_expect(REG_RCV_WND, 32'd65535, "RCV_WND");
  reset_expect(REG_IP_TTL, 32'd64, "IP_TTL");
  reset_expect(REG_RTO_INIT, 32'd1000, "RTO_INIT");
  reset_expect(REG_RTO_MAX, 32'd60000, "RTO_MAX");
  reset_expect(REG_RETRY_LIMIT, 32'd6, "RETRY_LIMIT");
  reset_expect(REG_TIME_WAIT, 32'd60000, "TIME_WAIT");
  reset_expect(REG_RESV_LIMIT, 32'd1, "RESV_LIMIT");
  for (int i = 0; i < NUM_COUNTERS; i++) reset_expect(REG_CNT_BASE + 16'(4 * i), 0, $sformatf("counter %0d", i));
  for (int r = 1; r <= NUM_ARM_REFUSALS; r++)
    reset_expect(REG_REFUSED_BASE + 16'(4 * (r - 1)), 0, $sformatf("ARM_REFUSED counter %s", refuse_name(r)));
  foreach (env.sessions[i]) begin
    toe_session s;
    s = env.sessions[i];
    for (int offset = 0; offset < 'h40; offset += 4) begin
      bit [31:0] value;
      if (offset == SESS_CMD) continue;
      value = 0;
      if (offset == SESS_MSS) value = 32'd1460;
      if (offset == SESS_ROOM) value = {10'd0, 6'd32, 3'd0, 13'd4096};
      reset_expect(s.session_reg(6'(offset)), value, $sformatf("session %0d offset 0x%02x", i, offset));
    end
  end
  env.read_reg(env.sessions[0].session_reg(SESS_CMD), seen, RESP_SLVERR);
  if (seen != 0) env.error($sformatf("CMD read returned 0x%08x", seen));
endtask

// The block takes sessions, orders and peer data again
task automatic reset_recover(int unsigned picked[$], bit templates = 0);
  toe_session s;
  phase("sessions, orders and peer data after the reset");
  reset_overrides.delete();
  env.payload.ready_percent    = 100;
  env.event_sink.ready_percent = 100;
  env.write_globals();
  env.snapshot_counters(counters);
  open_all(picked);
  s = env.sessions[picked[0]];

  // Templates are gone, so the first ARM is refused for its template
  if (templates) begin
    yl_strat_request arm;
    longint at;
    spec_arm(s, 0, arm, -1, 1);
    if (arm.accepted || arm.reason != REFUSE_TEMPLATE)
      env.error($sformatf("ARM of a template written before the reset answered %0b/%s, expected REFUSE_TEMPLATE",
                          arm.accepted, refuse_name(arm.reason)));
    env.write_template(spec_template(0, $urandom_range(200, 24), 2));
    spec_arm(s, 0, arm);
    if (!arm.accepted) env.error($sformatf("ARM after the reset refused with %s", refuse_name(arm.reason)));
    if (arm.accepted) begin
      spec_edge(at);
      at = spec_bind_all(s.index, env.templates[0], at + 1);
      void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
      spec_wait_idle();
    end
  end

  foreach (picked[i]) begin
    toe_session other;
    other = env.sessions[picked[i]];
    repeat (2) order_when_room(other, $urandom_range(other.eff_mss, 1));
    repeat (2) peer_data(other, $urandom_range(other.mss, 1));
  end
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask

// Open the sessions of a reset test and let them settle
task automatic reset_setup(int unsigned count, ref int unsigned picked[$]);
  void'(pick_sessions(count, picked));
  foreach (picked[i]) begin
    env.sessions[picked[i]].mss      = 1460;
    env.sessions[picked[i]].peer_mss = 1460;
  end
  open_all(picked);
  env.wait_quiet();
endtask

// Checks shared by every trial once the reset has ended
task automatic reset_after(int unsigned picked[$], bit templates = 0);
  reset_check_idle(40);
  reset_check_values();
  reset_recover(picked, templates);
endtask

// Reset in a frame on each lane

task automatic reset_mid_tx_frame();
  int unsigned picked[$];
  toe_session s;
  bit [15:0] rto_init;
  bit [15:0] rto_max;
  reset_setup(2, picked);
  s = env.sessions[picked[0]];
  for (int trial = 0; trial < 3; trial++) begin
    longint start;
    int unsigned into;
    phase($sformatf("trial %0d: reset inside a transmitted frame", trial));
    env.queue_order(s.index, s.eff_mss);
    while (s.queued_bytes != 0) @(posedge env.misc.clk);
    start = now_cycle();
    while (!env.tx.in_frame && now_cycle() - start < 2000) @(posedge env.misc.clk);
    if (!env.tx.in_frame) begin
      env.error("the order never reached the transmit lane");
      return;
    end

    // Early, middle and last words of the frame
    into = (trial == 0) ? 1 : (trial == 1) ? $urandom_range(120, 20) : 180;
    env.wait_cycles(into);
    if (!env.tx.in_frame) env.error($sformatf("trial %0d: the frame ended before the reset", trial));
    reset_pulse((trial == 1) ? 1 : $urandom_range(6, 2));
    reset_after(picked);
  end

  // Nothing of an unacknowledged segment or of an ABORT survives
  phase("reset with data unacknowledged under a short RTO and the RST of an ABORT waiting");
  rto_init = env.globals.rto_init;
  rto_max  = env.globals.rto_max;
  env.globals.rto_init = 3;
  env.globals.rto_max  = 6;
  env.write_reg(REG_RTO_INIT, 3);
  env.write_reg(REG_RTO_MAX, 6);
  s.ack_policy = ACK_HELD;
  order_when_room(s, $urandom_range(200, 1));
  while (s.queued_bytes != 0) @(posedge env.misc.clk);
  while (s.next_unsent != s.segments.size() || env.tx.in_frame) @(posedge env.misc.clk);
  env.abort_session(s);
  reset_pulse($urandom_range(6, 1));
  s.ack_policy = ACK_AT_ONCE;

  // A timer left from before the reset would fire within ten ticks
  reset_check_idle(10 * tick_period);
  env.globals.rto_init = rto_init;
  env.globals.rto_max  = rto_max;
  reset_after(picked);
endtask

task automatic reset_mid_rx_frame();
  int unsigned picked[$];
  toe_session s;
  reset_setup(2, picked);
  s = env.sessions[picked[0]];
  for (int trial = 0; trial < 2; trial++) begin
    longint start;
    bit reached;
    phase(trial == 0 ? "reset inside a received frame, the lane goes idle" :
                       "reset of two cycles inside a received frame that goes on after the release");
    peer_data(s, 1400);
    start = now_cycle();
    reached = 0;
    while (!reached && now_cycle() - start < 3000) begin
      @(posedge env.misc.clk);
      foreach (env.rx.on_wire[i])
        if (env.rx.on_wire[i].start_cycle >= 0 && env.rx.on_wire[i].fcs_cycle < 0 &&
            now_cycle() - env.rx.on_wire[i].start_cycle > 40)
          reached = 1;
    end
    if (!reached) begin
      env.error("the peer segment never reached the receive lane");
      return;
    end
    reset_pulse((trial == 0) ? $urandom_range(6, 1) : 2, 1, trial == 1);

    // The tail of the frame is not counted
    while (env.rx.on_wire.size() != 0 || env.rx.lanes.size() != 0) @(posedge env.misc.clk);
    reset_after(picked);
  end
endtask

// Reset inside an order packet, with the rest of it presented after the release

task automatic order_beat(toe_session s, bytes_t data, int beat, bit last);
  bit [63:0] word;
  for (int lane = 0; lane < 8; lane++) word[8*lane+:8] = data[8*beat+lane];
  env.orders.vif.tvalid <= 1;
  env.orders.vif.tdata  <= word;
  env.orders.vif.tkeep  <= 8'hFF;
  env.orders.vif.tlast  <= last;
  env.orders.vif.tdest  <= 5'(s.index);
endtask

task automatic order_wait_taken();
  longint start;
  start = now_cycle();
  do begin
    @(posedge env.misc.clk);
    if (now_cycle() - start > 200) begin
      env.error("order beat not taken in 200 cycles");
      return;
    end
  end while (!env.orders.vif.tready);
endtask

task automatic reset_mid_order_packet();
  int unsigned picked[$];
  toe_session s;
  reset_setup(2, picked);
  s = env.sessions[picked[0]];
  for (int trial = 0; trial < 2; trial++) begin
    bytes_t data;
    longint first;
    bit [31:0] value;
    phase(trial == 0 ? "reset after three beats of a six-beat order, valid dropped" :
                       "reset after three beats of a six-beat order, the rest presented after the release");
    data = env.random_bytes(48);
    for (int beat = 0; beat < 3; beat++) begin
      order_beat(s, data, beat, 0);
      order_wait_taken();
    end
    env.orders.vif.tvalid <= 0;

    // The open packet shows in STATUS and in the session's STATE
    env.read_reg(REG_STATUS, value);
    if (!value[STATUS_ING_OPEN_BIT]) env.error($sformatf("STATUS 0x%08x with an order packet open", value));
    env.read_reg(s.session_reg(SESS_STATE), value);
    if (!value[STATE_INGRESS_OPEN_BIT])
      env.error($sformatf("session %0d STATE 0x%08x with its order packet open", s.index, value));

    // Reset in the edge that offers the fourth beat
    if (trial == 0) begin
      reset_pulse($urandom_range(6, 1), 0);
    end else begin
      order_beat(s, data, 3, 0);
      reset_assert($urandom_range(6, 1), 0);
      reset_release_to_last();
      reset_last_cycle();
      first = now_cycle();
      reset_first_cycle();

      // The rest is a packet of its own for a session that is CLOSED now
      if (!env.orders.vif.tready) order_wait_taken();
      order_beat(s, data, 4, 0);
      order_wait_taken();
      order_beat(s, data, 5, 1);
      order_wait_taken();
      env.orders.vif.tvalid <= 0;
      env.orders.vif.tlast  <= 0;
      s.expect_event(EVT_ORDER_DROPPED, 8'(1 << ODROP_STATE), first + 12);
      reset_overrides[REG_CNT_BASE + 16'(4 * (CNT_ORDER_DROP_BASE + ODROP_STATE))] = 1;
      env.wait_cycles(40);
      if (env.has_event(s, EVT_ORDER_DROPPED))
        env.error("no ORDER_DROPPED event for the rest of the packet cut by the reset");
      reset_check_values();
      reset_recover(picked);
      continue;
    end
    reset_after(picked);
  end
endtask

// Reset while m_rx holds a segment, consumer stalled and consumer taking beats

task automatic reset_mid_payload();
  int unsigned picked[$];
  toe_session s;
  reset_setup(2, picked);
  s = env.sessions[picked[0]];
  for (int trial = 0; trial < 2; trial++) begin
    longint start;
    bit reached;
    bit [31:0] value;
    start = now_cycle();
    reached = 0;
    if (trial == 0) begin
      phase("reset while m_rx_tvalid_o waits with m_rx_tready_i low");
      env.payload.ready_percent = 0;
      peer_data(s, 900);
      while (!reached && now_cycle() - start < 4000) begin
        @(posedge env.misc.clk);
        if (env.payload.vif.tvalid && env.rx.on_wire.size() == 0 && env.rx.pending.num() == 0) reached = 1;
      end
      env.wait_cycles(20);
      if (reached && !env.payload.vif.tvalid) env.error("m_rx_tvalid_o dropped without a transfer");
      env.read_reg(REG_STATUS, value);
      if (!value[STATUS_EGR_BUSY_BIT]) env.error($sformatf("STATUS 0x%08x with payload waiting on m_rx", value));
    end else begin
      phase("reset between two beats of a segment taken with m_rx_tready_i high");
      env.payload.ready_percent = 100;
      peer_data(s, 1400);
      while (!reached && now_cycle() - start < 4000) begin
        @(posedge env.misc.clk);
        if (env.payload.vif.tvalid && env.payload.vif.tready && !env.payload.vif.tlast) reached = 1;
      end
    end
    if (!reached) begin
      env.error("the segment never reached m_rx");
      return;
    end
    reset_pulse($urandom_range(6, 1), 0);
    env.payload.ready_percent = 100;
    reset_after(picked);
  end
endtask

// Reset inside AXI4-Lite accesses

task automatic axil_present_address(bit [15:0] addr);
  env.axil.vif.awvalid <= 1;
  env.axil.vif.awaddr  <= addr;
  env.axil.vif.awprot  <= 0;
endtask

task automatic axil_present_data(bit [31:0] data, bit [3:0] strobe = 4'hF);
  env.axil.vif.wvalid <= 1;
  env.axil.vif.wdata  <= data;
  env.axil.vif.wstrb  <= strobe;
endtask

// Wait for the handshake of one channel, presented or made ready from the current edge on
task automatic axil_wait(int channel, int unsigned limit = 200);
  longint start;
  start = now_cycle();
  forever begin
    bit done;
    @(posedge env.misc.clk);
    case (channel)
      0: done = env.axil.vif.awready;
      1: done = env.axil.vif.wready;
      2: done = env.axil.vif.arready;
      3: done = env.axil.vif.bvalid;
      default: done = env.axil.vif.rvalid;
    endcase
    if (done) break;
    if (now_cycle() - start > limit) begin
      env.error($sformatf("AXI4-Lite channel %0d: no handshake in %0d cycles", channel, limit));
      return;
    end
  end
  case (channel)
    0: env.axil.vif.awvalid <= 0;
    1: env.axil.vif.wvalid <= 0;
    2: env.axil.vif.arvalid <= 0;
    default: ;
  endcase
endtask

// No response for a number of cycles with both response readies high
task automatic axil_no_response(int unsigned cycles, string text);
  env.axil.vif.bready <= 1;
  env.axil.vif.rready <= 1;
  repeat (cycles) begin
    @(posedge env.misc.clk);
    if (env.axil.vif.bvalid || env.axil.vif.rvalid) begin
      env.error($sformatf("%s: AXI4-Lite response in cycle %0d (bvalid %0b rvalid %0b)", text, now_cycle() - 1,
                          env.axil.vif.bvalid, env.axil.vif.rvalid));
      break;
    end
  end
  env.axil.vif.bready <= 0;
  env.axil.vif.rready <= 0;
endtask

task automatic axil_take_write_response(output bit [1:0] resp);
  env.axil.vif.bready <= 1;
  resp = 2'b11;
  axil_wait(3);
  if (env.axil.vif.bvalid) resp = env.axil.vif.bresp;
  env.axil.vif.bready <= 0;
endtask

task automatic reset_mid_axil();
  int unsigned picked[$];
  reset_setup(1, picked);
  for (int trial = 0; trial < 4; trial++) begin
    bit [1:0] resp;
    bit [31:0] value;
    env.axil.lock.get();
    env.axil.vif.bready <= 0;
    env.axil.vif.rready <= 0;
    case (trial)
      0: begin
        phase("reset with a write address taken and its data not yet");
        axil_present_address(REG_IP_TTL);
        axil_wait(0);
        env.wait_cycles(2);
        reset_pulse($urandom_range(6, 1));
        axil_no_response(30, "write address cut by the reset");

        // Data alone must wait for a new address
        axil_present_data(32'h33);
        axil_wait(1);
        axil_no_response(30, "write data without an address after the reset");
        axil_present_address(REG_RTO_INIT);
        axil_wait(0);
        axil_take_write_response(resp);
        if (resp != RESP_OKAY) env.error($sformatf("write after the reset answered %0d", resp));
        reset_overrides[REG_RTO_INIT] = 32'h33;
      end
      1: begin
        phase("reset with write data taken and its address not yet");
        axil_present_data(32'h2A);
        axil_wait(1);
        env.wait_cycles(2);
        reset_pulse($urandom_range(6, 1));
        axil_no_response(30, "write data cut by the reset");

        // An address alone must wait for new data
        axil_present_address(REG_IP_TTL);
        axil_wait(0);
        axil_no_response(30, "write address without data after the reset");
        axil_present_data(32'h44);
        axil_wait(1);
        axil_take_write_response(resp);
        if (resp != RESP_OKAY) env.error($sformatf("write after the reset answered %0d", resp));
        reset_overrides[REG_IP_TTL] = 32'h44;
      end
      2: begin
        phase("reset while a template write waits for the frame builder");
        axil_present_address(TPL_DATA_BASE + 16'(4 * $urandom_range(63)));
        axil_present_data($urandom);
        fork
          axil_wait(0);
          axil_wait(1);
        join
        env.wait_cycles($urandom_range(6, 1));
        reset_pulse($urandom_range(6, 1));
        axil_no_response(60, "template write cut by the reset");
      end
      default: begin
        phase("reset with a read address taken and its data not yet taken");
        env.axil.vif.arvalid <= 1;
        env.axil.vif.araddr  <= REG_ID;
        env.axil.vif.arprot  <= 0;
        axil_wait(2);
        env.wait_cycles($urandom_range(6));
        reset_pulse($urandom_range(6, 1));
        axil_no_response(40, "read cut by the reset");
      end
    endcase
    env.axil.vif.bready <= 0;
    env.axil.vif.rready <= 0;
    env.axil.lock.put();
    reset_after(picked, trial == 2);
  end
endtask

// Reset with a speculative frame armed, and with it on the wire

task automatic reset_mid_speculation(bit on_wire);
  int unsigned picked[$];
  toe_session s;
  reset_setup(2, picked);
  s = env.sessions[picked[0]];
  for (int trial = 0; trial < 2; trial++) begin
    yl_strat_request arm;
    yl_strat_request late;
    longint at;
    phase($sformatf("trial %0d: reset with a speculative frame %0s", trial, on_wire ? "on the wire" : "armed"));
    env.write_template(spec_template(0, on_wire ? 256 : $urandom_range(200, 16), 2));
    spec_arm(s, 0, arm);
    if (!arm.accepted) begin
      env.error($sformatf("ARM refused with %s", refuse_name(arm.reason)));
      return;
    end
    spec_edge(at);
    at = spec_bind_all(s.index, env.templates[0], at + 1);
    if (on_wire) begin
      void'(env.strat_send(STRAT_COMMIT, s.index, 0, 0, 0, at));
      spec_wait_start();
      if (env.lane_spec == null) begin
        env.error("the committed frame never started");
        return;
      end
      begin
        longint cut;
        cut = env.lane_spec.start_cycle + ((trial == 0) ? 4 : 20);
        while (now_cycle() < cut) @(posedge env.misc.clk);
      end
    end else begin
      while (env.strat.pending.num() != 0 || env.strat.waiting.size() != 0) @(posedge env.misc.clk);
      env.wait_cycles($urandom_range(20, 1));
    end
    reset_assert($urandom_range(6, 1));

    // A COMMIT waiting over the release finds nothing armed
    late = env.strat_send(STRAT_COMMIT, s.index);
    reset_release_to_last();
    reset_last_cycle();
    reset_first_cycle();
    env.strat_wait(late);
    if (late.accepted || late.reason != REFUSE_NOT_ARMED)
      env.error($sformatf("COMMIT after the reset answered %0b/%s, expected REFUSE_NOT_ARMED", late.accepted,
                          refuse_name(late.reason)));
    reset_after(picked, 1);
  end
endtask

// A transfer on every input in the last cycle in reset, taken in the first cycle out of it

task automatic first_cycle_after_reset();
  int unsigned picked[$];
  toe_session s;
  reset_setup(2, picked);
  s = env.sessions[picked[0]];
  for (int trial = 0; trial < 2; trial++) begin
    yl_strat_request commit;
    yl_rx_item item;
    yl_frame frame;
    longint first;
    bit [1:0] bresp;
    bit [1:0] rresp;
    bit [31:0] rdata;
    bit [63:0] word;
    bit ready_aw;
    bit ready_w;
    bit ready_ar;
    bit ready_beat;
    int unsigned refused;

    phase($sformatf("trial %0d: events waiting in the queue when the reset comes", trial));
    env.event_sink.ready_percent = 0;
    refused = 0;
    for (int i = 0; i < NUM_SESSIONS && refused < 3; i++) begin
      if (env.sessions[i].state != TCP_CLOSED) continue;
      env.queue_strat(STRAT_ARM, i, 0, 0, REFUSE_NOT_ESTAB);
      refused++;
    end
    while (!env.event_sink.vif.valid) @(posedge env.misc.clk);
    env.wait_cycles(10);

    phase($sformatf("trial %0d: transfers waiting for the first cycle out of reset", trial));
    reset_assert((trial == 0) ? 1 : $urandom_range(8, 2));
    env.event_sink.ready_percent = 100;
    commit = env.strat_send(STRAT_COMMIT, s.index);
    reset_release_to_last();

    // Present a write, a read, an order beat and a receive frame in the last cycle in reset
    env.axil.lock.get();
    axil_present_address(REG_IP_TTL);
    axil_present_data(32'h5A);
    env.axil.vif.arvalid <= 1;
    env.axil.vif.araddr  <= REG_RTO_INIT;
    env.axil.vif.arprot  <= 0;
    env.axil.vif.bready  <= 1;
    env.axil.vif.rready  <= 1;
    word = {$urandom, $urandom};
    env.orders.vif.tvalid <= 1;
    env.orders.vif.tdata  <= word;
    env.orders.vif.tkeep  <= 8'h0F;
    env.orders.vif.tlast  <= 1;
    env.orders.vif.tdest  <= 5'(s.index);
    frame = env.peer_frame(s, TCP_ACK | TCP_PSH, 32'h1000, 32'h2000);
    frame.dst_mac = 0;
    frame.payload = env.random_bytes(40);

    // The receive driver places /S/ in lane 0 of the next cycle it fills
    #1;
    item = env.send_frame(frame, -1);
    reset_last_cycle();
    first = now_cycle();
    reset_first_cycle();
    ready_aw   = env.axil.vif.awready;
    ready_w    = env.axil.vif.wready;
    ready_ar   = env.axil.vif.arready;
    ready_beat = env.orders.vif.tready;
    if (ready_aw) env.axil.vif.awvalid <= 0;
    if (ready_w) env.axil.vif.wvalid <= 0;
    if (ready_ar) env.axil.vif.arvalid <= 0;
    if (ready_beat) begin
      env.orders.vif.tvalid <= 0;
      env.orders.vif.tlast  <= 0;
    end
    fork
      if (!ready_aw) axil_wait(0);
      if (!ready_w) axil_wait(1);
      if (!ready_ar) axil_wait(2);
      if (!ready_beat) begin
        order_wait_taken();
        env.orders.vif.tvalid <= 0;
        env.orders.vif.tlast  <= 0;
      end
    join

    // Both responses
    fork
      begin
        axil_wait(3, 100);
        bresp = env.axil.vif.bresp;
        env.axil.vif.bready <= 0;
      end
      begin
        axil_wait(4, 100);
        rresp = env.axil.vif.rresp;
        rdata = env.axil.vif.rdata;
        env.axil.vif.rready <= 0;
      end
    join
    env.axil.lock.put();
    if (bresp != RESP_OKAY) env.error($sformatf("write taken in the first cycle answered %0d", bresp));
    if (rresp != RESP_OKAY || rdata != 32'd1000)
      env.error($sformatf("read taken in the first cycle answered %0d with 0x%08x, expected RTO_INIT 1000", rresp,
                          rdata));

    // Strategy request, answered NOT_ARMED
    env.strat_wait(commit);
    if (commit.cycle != first)
      env.error($sformatf("COMMIT taken in cycle %0d, the first cycle out of reset is %0d", commit.cycle, first));
    if (commit.accepted || commit.reason != REFUSE_NOT_ARMED)
      env.error($sformatf("COMMIT in the first cycle answered %0b/%s", commit.accepted, refuse_name(commit.reason)));

    // The order is dropped for its CLOSED session and the frame counted as unmatched
    s.expect_event(EVT_ORDER_DROPPED, 8'(1 << ODROP_STATE), first + 8);
    while (item.fcs_cycle < 0) @(posedge env.misc.clk);
    if (item.start_cycle != first)
      env.error($sformatf("receive frame started in cycle %0d, not %0d", item.start_cycle, first));
    env.wait_cycles(60);
    if (env.has_event(s, EVT_ORDER_DROPPED)) env.error("no ORDER_DROPPED event for the beat of the first cycle");
    reset_overrides[REG_IP_TTL] = 32'h5A;
    reset_overrides[REG_CNT_BASE + 16'(4 * CNT_RX_FRAMES)] = 1;
    reset_overrides[REG_CNT_BASE + 16'(4 * (CNT_RX_DROP_BASE + RXDROP_NO_MATCH))] = 1;
    reset_overrides[REG_CNT_BASE + 16'(4 * (CNT_ORDER_DROP_BASE + ODROP_STATE))] = 1;
    reset_check_values();
    reset_recover(picked);
  end
endtask

// Event queue held by the consumer over many sessions

yl_event stall_beats[$];
bit      stall_recording;

task automatic stall_record();
  forever begin
    @(posedge env.misc.clk);
    if (stall_recording && env.event_sink.vif.valid && env.event_sink.vif.ready) begin
      yl_event item;
      item         = new();
      item.session = env.event_sink.vif.session;
      item.code    = env.event_sink.vif.code;
      item.reason  = env.event_sink.vif.reason;
      item.count   = env.event_sink.vif.count;
      item.cycle   = now_cycle() - 1;
      stall_beats.push_back(item);
    end
  end
endtask

// Wait until every order, frame and TCP exchange is done, whatever events wait
task automatic stall_settle(int unsigned limit = 40000);
  longint start;
  string  reason;
  start = now_cycle();
  forever begin
    reason = env.pending_work(0);
    if (reason == "") break;
    if (now_cycle() - start > limit) begin
      env.error($sformatf("not settled after %0d cycles: %s", limit, reason));
      env.finish(env.test_name);
    end
    @(posedge env.misc.clk);
  end
  env.wait_cycles(100);
endtask

task automatic stall_wait_state(toe_session s, tcp_state_e state, int unsigned limit = 20000);
  longint start;
  start = now_cycle();
  while (!(s.state == state && (state != TCP_ESTABLISHED || s.ack_valid))) begin
    @(posedge env.misc.clk);
    if (now_cycle() - start > limit) begin
      env.error($sformatf("session %0d not in %s after %0d cycles (model %s)", s.index, state.name(), limit,
                          s.state.name()));
      env.finish(env.test_name);
    end
  end
endtask

// Keep only the merges that the saturating count can carry
function void stall_trim(toe_session s, int unsigned code);
  int unsigned kept;
  kept = 0;
  for (int i = 0; i < s.events.size(); ) begin
    if (s.events[i].code == code) begin
      kept++;
      if (kept > 255) begin
        s.events.delete(i);
        continue;
      end
    end
    i++;
  end
endfunction

task automatic event_stall_many_sessions();
  int unsigned picked[$];
  toe_session  holder;
  toe_session  burst;
  toe_session  silent[$];
  toe_session  peer_first[$];
  toe_session  host_first[$];
  toe_session  aborted[$];
  toe_session  peer_reset[$];
  toe_session  staying[$];
  toe_session  opened[$];
  toe_session  closed[$];
  int unsigned expect_count[NUM_SESSIONS][NUM_EVT_CODES];
  bit [7:0]    expect_reason[NUM_SESSIONS][NUM_EVT_CODES];
  int unsigned seen_count[NUM_SESSIONS][NUM_EVT_CODES];
  int unsigned seen_beats[NUM_SESSIONS][NUM_EVT_CODES];
  bit [7:0]    seen_reason[NUM_SESSIONS][NUM_EVT_CODES];
  int          positions[NUM_SESSIONS][$];
  bit [31:0]   value;
  longint      start;
  int unsigned retries;
  int unsigned reopen[$];
  int unsigned refused_before[NUM_ARM_REFUSALS];
  int unsigned refused_raised[NUM_ARM_REFUSALS];

  void'(pick_sessions(19, picked));
  holder = env.sessions[picked[0]];
  burst  = env.sessions[picked[1]];
  for (int i = 2; i < 4; i++) silent.push_back(env.sessions[picked[i]]);
  for (int i = 4; i < 8; i++) peer_first.push_back(env.sessions[picked[i]]);
  for (int i = 8; i < 11; i++) host_first.push_back(env.sessions[picked[i]]);
  for (int i = 11; i < 14; i++) aborted.push_back(env.sessions[picked[i]]);
  for (int i = 14; i < 16; i++) peer_reset.push_back(env.sessions[picked[i]]);
  for (int i = 16; i < 19; i++) staying.push_back(env.sessions[picked[i]]);
  opened = {peer_first, host_first, aborted, peer_reset, staying};
  closed = {peer_first, host_first, aborted, peer_reset};

  // Short timers so that an unanswered SYN reaches the retry limit soon
  phase("short retransmission timeout and retry limit");
  retries = 2;
  env.globals.rto_init    = 8;
  env.globals.rto_max     = 16;
  env.globals.retry_limit = 4'(retries);
  env.write_reg(REG_RTO_INIT, 8);
  env.write_reg(REG_RTO_MAX, 16);
  env.write_reg(REG_RETRY_LIMIT, retries);
  register_read_refusals(refused_before);

  env.event_sink.ready_percent = 0;
  fork
    stall_record();
  join_none
  env.wait_cycles(4);

  phase($sformatf("first event of the stall, held in the output register (session %0d)", holder.index));
  env.queue_strat(STRAT_ARM, holder.index, 0, 0, REFUSE_NOT_ESTAB);
  start = now_cycle();
  while (!env.event_sink.vif.valid && now_cycle() - start < 100) @(posedge env.misc.clk);
  env.wait_cycles(1);
  if (!env.event_sink.vif.valid || env.event_sink.vif.session != holder.index ||
      env.event_sink.vif.code != EVT_ARM_REFUSED || env.event_sink.vif.count != 1 ||
      env.event_sink.vif.reason != 8'(REFUSE_NOT_ESTAB))
    env.error($sformatf("event output holds valid %0b session %0d code %0d count %0d reason %02x",
                        env.event_sink.vif.valid, env.event_sink.vif.session, env.event_sink.vif.code,
                        env.event_sink.vif.count, env.event_sink.vif.reason));

  phase($sformatf("open %0d sessions and 2 whose SYN is never answered", opened.size()));
  foreach (opened[i]) env.open_session(opened[i]);
  foreach (silent[i]) begin
    env.own_checks[silent[i].index] = 1;
    env.write_session(silent[i]);
    env.write_reg(silent[i].session_reg(SESS_CMD), {30'd0, CMD_VALUE_OPEN});
    silent[i].rtx_allowance += retries;
    silent[i].expect_event(EVT_RESET, 0, now_cycle());
  end
  foreach (opened[i]) stall_wait_state(opened[i], TCP_ESTABLISHED);

  phase("orders, peer data, orders over the MSS and refused ARMs");
  foreach (opened[i]) begin
    toe_session s;
    yl_strat_request arm;
    s = opened[i];
    env.queue_order(s.index, $urandom_range(64, 1));
    peer_data(s, $urandom_range(300, 1));
    if ($urandom_range(3) != 0) env.queue_order(s.index, s.eff_mss + $urandom_range(40, 1));
    if ($urandom_range(3) != 0) spec_arm(s, 9, arm);
  end
  foreach (staying[i]) env.queue_order(staying[i].index, staying[i].eff_mss + 8);
  stall_settle();

  phase("closes from either side, aborts and peer resets");
  foreach (peer_first[i]) peer_first[i].peer_fin_queued = 1;
  foreach (host_first[i]) env.close_session(host_first[i]);
  foreach (aborted[i]) env.abort_session(aborted[i]);
  foreach (peer_reset[i]) spec_peer_rst(peer_reset[i]);
  foreach (peer_first[i]) begin
    stall_wait_state(peer_first[i], TCP_CLOSE_WAIT);
    env.close_session(peer_first[i]);
  end
  stall_settle();

  phase("drops and refusals on the closed sessions");
  foreach (closed[i]) begin
    if ($urandom_range(1)) env.queue_order(closed[i].index, $urandom_range(64, 1));
    if ($urandom_range(1)) env.queue_strat(STRAT_ARM, closed[i].index, 0, 0, REFUSE_NOT_ESTAB);
  end

  phase($sformatf("300 refused ARMs and 300 dropped orders of session %0d", burst.index));
  env.orders.gap_percent = 0;
  repeat (300) env.queue_strat(STRAT_ARM, burst.index, $urandom_range(NUM_TEMPLATES - 1), 0, REFUSE_NOT_ESTAB);
  repeat (300) env.queue_order(burst.index, $urandom_range(8, 1));
  while (env.strat.pending.num() != 0 || env.strat.waiting.size() != 0) @(posedge env.misc.clk);
  stall_settle();

  phase("unanswered SYNs reach the retry limit");
  foreach (silent[i]) begin
    start = now_cycle();
    forever begin
      env.read_reg(silent[i].session_reg(SESS_STATE), value);
      if (value[3:0] == TCP_CLOSED) break;
      if (now_cycle() - start > 10000) begin
        env.error($sformatf("session %0d still in state %0d with its SYN unanswered", silent[i].index,
                            value[3:0]));
        break;
      end
      env.wait_cycles(100);
    end
  end
  env.wait_cycles(50);

  phase("OPEN refused while a CLOSED or RESET event waits");
  begin
    toe_session waiting[$];
    waiting = {closed, silent};
    foreach (waiting[i]) begin
      toe_session s;
      s = waiting[i];
      env.read_reg(s.session_reg(SESS_STATE), value);
      if (value[3:0] != TCP_CLOSED || !value[STATE_EVT_PEND_BIT] || value[STATE_OPEN_PEND_BIT])
        env.error($sformatf("session %0d STATE 0x%08x, expected CLOSED with an event pending", s.index, value));
      env.write_reg(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_OPEN}, RESP_SLVERR);
      env.read_reg(s.session_reg(SESS_STATE), value);
      if (value[STATE_OPEN_PEND_BIT] || value[3:0] != TCP_CLOSED)
        env.error($sformatf("session %0d STATE 0x%08x after a refused OPEN", s.index, value));
    end
  end
  foreach (staying[i]) begin
    env.read_reg(staying[i].session_reg(SESS_STATE), value);
    if (!value[STATE_EVT_PEND_BIT])
      env.error($sformatf("session %0d STATE 0x%08x, no event pending", staying[i].index, value));
  end
  env.read_reg(REG_STATUS, value);
  if (!value[STATUS_EVT_PEND_BIT]) env.error($sformatf("STATUS 0x%08x with events waiting", value));

  phase($sformatf("OPEN of session %0d taken while only other codes wait", burst.index));
  env.open_session(burst);
  stall_wait_state(burst, TCP_ESTABLISHED);
  stall_settle();

  // Refusal counters count every event before the merge
  for (int i = 0; i < NUM_SESSIONS; i++) begin
    toe_session t;
    t = env.sessions[i];
    for (int k = 0; k < t.events.size(); k++)
      if (t.events[k].code == EVT_ARM_REFUSED) refused_raised[t.events[k].reason - 1]++;
  end
  register_check_refusals(refused_before, refused_raised);

  // Expected beats, one per session and code, the count saturating at 255
  stall_trim(burst, EVT_ARM_REFUSED);
  stall_trim(burst, EVT_ORDER_DROPPED);
  for (int i = 0; i < NUM_SESSIONS; i++) begin
    toe_session t;
    t = env.sessions[i];
    for (int k = 0; k < t.events.size(); k++) begin
      expect_count[i][t.events[k].code]++;
      expect_reason[i][t.events[k].code] |= t.events[k].reason;
    end
  end
  foreach (silent[i]) begin
    expect_count[silent[i].index][EVT_RETRANSMIT]  = retries;
    expect_reason[silent[i].index][EVT_RETRANSMIT] = 8'h01;
  end
  begin
    int unsigned total;
    total = 0;
    foreach (expect_count[i, c]) if (expect_count[i][c] != 0) total++;
    env.note($sformatf("%0d session and code pairs waiting, %0d merges of ARM_REFUSED for session %0d", total,
                       expect_count[burst.index][EVT_ARM_REFUSED], burst.index));
  end

  phase("drain the event queue");
  stall_beats.delete();
  stall_recording = 1;
  env.event_sink.ready_percent = 70;
  start = now_cycle();
  forever begin
    bit left;
    left = env.event_sink.vif.valid;
    foreach (env.sessions[i]) if (env.sessions[i].events.size() != 0) left = 1;
    if (!left) break;
    if (now_cycle() - start > 20000) begin
      env.error("events still waiting 20000 cycles after the consumer started");
      break;
    end
    @(posedge env.misc.clk);
  end
  env.wait_cycles(200);
  stall_recording = 0;
  env.note($sformatf("%0d beats drained in %0d cycles", stall_beats.size(), now_cycle() - start));

  // Output register first, then life-cycle order, merges and round robin
  if (stall_beats.size() == 0 || stall_beats[0].session != holder.index || stall_beats[0].code != EVT_ARM_REFUSED)
    env.error("the event held in the output register was not the first beat delivered");
  foreach (stall_beats[b]) begin
    yl_event e;
    e = stall_beats[b];
    if (positions[e.session].size() != 0 && stall_beats[positions[e.session][$]].code >= e.code)
      env.error($sformatf("session %0d: %s delivered after %s", e.session, code_name(e.code),
                          code_name(stall_beats[positions[e.session][$]].code)));
    positions[e.session].push_back(b);
    seen_count[e.session][e.code] += e.count;
    seen_beats[e.session][e.code]++;
    seen_reason[e.session][e.code] |= e.reason;
  end
  foreach (expect_count[i, c]) begin
    int unsigned want;
    want = (expect_count[i][c] > 255) ? 255 : expect_count[i][c];
    if (c == EVT_RETRANSMIT && expect_count[i][c] == 0 && env.sessions[i].rtx_frames != 0) continue;
    if (want == 0 && seen_beats[i][c] == 0) continue;
    if (seen_beats[i][c] != 1 || seen_count[i][c] != want || seen_reason[i][c] != expect_reason[i][c])
      env.error($sformatf("session %0d %s: %0d beats, count %0d reason %02x, expected 1 beat, count %0d reason %02x",
                          i, code_name(c), seen_beats[i][c], seen_count[i][c], seen_reason[i][c], want,
                          expect_reason[i][c]));
  end

  // Each beat comes from the first session after the last one served that still has a beat waiting
  begin
    int unsigned misordered;
    misordered = 0;
    for (int k = 1; k < stall_beats.size(); k++) begin
      int unsigned want;
      want = stall_beats[k].session;
      for (int step = 1; step <= NUM_SESSIONS; step++) begin
        int unsigned candidate;
        candidate = (stall_beats[k-1].session + step) % NUM_SESSIONS;
        if (positions[candidate].size() != 0 && positions[candidate][$] >= k) begin
          want = candidate;
          break;
        end
      end
      if (want != stall_beats[k].session) begin
        misordered++;
        if (misordered <= 4)
          env.error($sformatf("beat %0d from session %0d after session %0d, round robin gives session %0d", k,
                              stall_beats[k].session, stall_beats[k-1].session, want));
      end
    end
  end

  env.read_reg(REG_STATUS, value);
  if (value[STATUS_EVT_PEND_BIT]) env.error($sformatf("STATUS 0x%08x after the drain", value));
  foreach (picked[i]) begin
    env.read_reg(env.sessions[picked[i]].session_reg(SESS_STATE), value);
    if (value[STATE_EVT_PEND_BIT])
      env.error($sformatf("session %0d STATE 0x%08x after the drain", picked[i], value));
  end

  // RESET held in the output register also refuses OPEN
  begin
    toe_session s;
    s = staying[0];
    phase($sformatf("OPEN refused while RESET of session %0d waits in the output register", s.index));
    env.event_sink.ready_percent = 0;
    env.wait_cycles(4);
    env.abort_session(s);
    start = now_cycle();
    while (!(env.event_sink.vif.valid && env.event_sink.vif.session == s.index) && now_cycle() - start < 2000)
      @(posedge env.misc.clk);
    if (env.event_sink.vif.code != EVT_RESET)
      env.error($sformatf("event output holds session %0d code %0d, expected RESET of session %0d",
                          env.event_sink.vif.session, env.event_sink.vif.code, s.index));
    stall_settle();
    env.write_reg(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_OPEN}, RESP_SLVERR);
    env.read_reg(s.session_reg(SESS_STATE), value);
    if (value[3:0] != TCP_CLOSED || !value[STATE_EVT_PEND_BIT] || value[STATE_OPEN_PEND_BIT])
      env.error($sformatf("session %0d STATE 0x%08x with its RESET in the output register", s.index, value));
    env.event_sink.ready_percent = 100;
    while (env.has_event(s, EVT_RESET)) @(posedge env.misc.clk);
  end

  phase("sessions opened again once their events are read");
  env.event_sink.ready_percent = 100;
  foreach (silent[i]) env.own_checks[silent[i].index] = 0;
  reopen.push_back(peer_first[0].index);
  reopen.push_back(host_first[0].index);
  reopen.push_back(aborted[0].index);
  reopen.push_back(peer_reset[0].index);
  reopen.push_back(silent[0].index);
  reopen.push_back(silent[1].index);
  reopen.push_back(staying[0].index);
  foreach (reopen[i]) env.sessions[reopen[i]].iss = $urandom;
  open_all(reopen);
  foreach (reopen[i]) begin
    toe_session s;
    s = env.sessions[reopen[i]];
    order_when_room(s, $urandom_range(s.eff_mss, 1));
    peer_data(s, $urandom_range(s.mss, 1));
  end
  env.wait_quiet();
  check_registers(reopen);
  env.close_counters(counters);
endtask

// Register map

task automatic register_map_check(bit [15:0] addr, bit [31:0] mask, string name);
  bit [31:0] pattern[3];
  bit [31:0] seen;
  pattern = '{$urandom, 32'hFFFF_FFFF, 32'h0};
  foreach (pattern[i]) begin
    env.write_reg(addr, pattern[i]);
    env.read_reg(addr, seen);
    if (seen !== (pattern[i] & mask))
      env.error($sformatf("%s (0x%04x): wrote 0x%08x, read 0x%08x, expected 0x%08x", name, addr, pattern[i], seen,
                          pattern[i] & mask));
  end
endtask

task automatic register_write_strobe(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe, output bit [1:0] resp);
  env.axil.lock.get();
  env.axil.vif.bready <= 0;
  axil_present_address(addr);
  axil_present_data(data, strobe);
  fork
    axil_wait(0);
    axil_wait(1);
  join
  axil_take_write_response(resp);
  env.axil.vif.wstrb <= 4'hF;
  env.axil.lock.put();
endtask

// An /E/ in the payload, so that the frame still matches its session and owes an ACK. The bad segment
// may end on m_rx before the frame does, so its payload is expected before it is sent. The ACK is
// owed from the cycle of the /E/, where the receiver ends the frame.
function void register_error_frame(toe_session s);
  yl_frame   f;
  yl_rx_item item;
  int        header;
  f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, s.peer_rcv_nxt);
  f.payload = env.random_bytes($urandom_range(200, 32));
  header = 54 + 4 * s.vlan_en;
  env.expect_payload(s, f, 0, 1, 1, "/E/ in the payload");
  item = env.send_frame(f, -1, RX_ERROR_CHAR, header + $urandom_range(f.payload.size() - 1), 0,
                        $urandom_range(4));
  fork
    begin
      wait (item.fcs_cycle >= 0);
      env.owe_ack(s, item);
    end
  join_none
  env.rx_drop_expect[RXDROP_ERROR]++;
endfunction

task automatic register_read_refusals(output int unsigned values[NUM_ARM_REFUSALS]);
  for (int r = 1; r <= NUM_ARM_REFUSALS; r++) begin
    bit [31:0] word;
    env.read_reg(REG_REFUSED_BASE + 16'(4 * (r - 1)), word);
    values[r-1] = word;
  end
endtask

task automatic register_check_refusals(int unsigned previous[NUM_ARM_REFUSALS], int unsigned raised[NUM_ARM_REFUSALS]);
  int unsigned now_values[NUM_ARM_REFUSALS];
  register_read_refusals(now_values);
  for (int r = 1; r <= NUM_ARM_REFUSALS; r++)
    if (now_values[r-1] - previous[r-1] != raised[r-1])
      env.error($sformatf("ARM_REFUSED counter %s went up by %0d, %0d refusals raised", refuse_name(r),
                          now_values[r-1] - previous[r-1], raised[r-1]));
endtask

// Counter of one reason before and after a stimulus
task automatic register_counter_delta(int unsigned index, int unsigned previous, int unsigned want, string name);
  bit [31:0] after;
  env.read_reg(REG_CNT_BASE + 16'(4 * index), after);
  if (after - previous != want)
    env.error($sformatf("counter %0d (%s) went up by %0d, expected %0d", index, name, after - previous, want));
endtask

task automatic register_map_readback();
  int unsigned picked[$];
  toe_session s;
  toe_session other;
  bit [31:0] value;
  bit [1:0] resp;
  bit [15:0] unmapped[$];
  bit [15:0] read_only[$];

  phase("reset alone");
  reset_pulse($urandom_range(6, 1));
  reset_check_idle(20);

  // A second assertion inside the release window starts the count again
  phase("reset asserted again before the block has left the first one");
  reset_assert(2);
  env.misc.rst_n <= 1;
  repeat ($urandom_range(2, 1)) begin
    @(posedge env.misc.clk);
    reset_check_cycle();
  end
  reset_pulse($urandom_range(3, 1), 0);
  reset_check_idle(20);
  reset_check_values();

  phase("every RW field written and read back");
  register_map_check(REG_LOCAL_MAC_LO, 32'hFFFF_FFFF, "LOCAL_MAC_LO");
  register_map_check(REG_LOCAL_MAC_HI, 32'h0000_FFFF, "LOCAL_MAC_HI");
  register_map_check(REG_RCV_WND, 32'h000F_FFFF, "RCV_WND");
  register_map_check(REG_IP_TTL, 32'h0000_00FF, "IP_TTL");
  register_map_check(REG_RTO_INIT, 32'h0000_FFFF, "RTO_INIT");
  register_map_check(REG_RTO_MAX, 32'h0000_FFFF, "RTO_MAX");
  register_map_check(REG_RETRY_LIMIT, 32'h0000_000F, "RETRY_LIMIT");
  register_map_check(REG_TIME_WAIT, 32'h0000_FFFF, "TIME_WAIT");
  register_map_check(REG_RESV_LIMIT, 32'h0000_FFFF, "RESV_LIMIT");
  foreach (env.sessions[i]) begin
    toe_session t;
    t = env.sessions[i];
    register_map_check(t.session_reg(SESS_REMOTE_MAC_LO), 32'hFFFF_FFFF, $sformatf("session %0d REMOTE_MAC_LO", i));
    register_map_check(t.session_reg(SESS_REMOTE_MAC_HI), 32'h0000_FFFF, $sformatf("session %0d REMOTE_MAC_HI", i));
    register_map_check(t.session_reg(SESS_LOCAL_IP), 32'hFFFF_FFFF, $sformatf("session %0d LOCAL_IP", i));
    register_map_check(t.session_reg(SESS_REMOTE_IP), 32'hFFFF_FFFF, $sformatf("session %0d REMOTE_IP", i));
    register_map_check(t.session_reg(SESS_PORTS), 32'hFFFF_FFFF, $sformatf("session %0d PORTS", i));
    register_map_check(t.session_reg(SESS_VLAN), 32'h0001_FFFF, $sformatf("session %0d VLAN", i));
    register_map_check(t.session_reg(SESS_MSS), 32'h001F_FFFF, $sformatf("session %0d MSS", i));
    register_map_check(t.session_reg(SESS_ISS), 32'hFFFF_FFFF, $sformatf("session %0d ISS", i));
  end

  phase("low address bits ignored");
  env.write_reg(REG_IP_TTL | 16'h3, 32'h77);
  env.read_reg(REG_IP_TTL | 16'h2, value);
  if (value != 32'h77) env.error($sformatf("IP_TTL through address 0x0016 reads 0x%08x", value));
  env.read_reg(REG_ID | 16'h1, value);
  if (value != 32'h594C_0100) env.error($sformatf("ID through address 0x0001 reads 0x%08x", value));

  phase("SLVERR and zero data on unmapped addresses");
  unmapped = {16'h002C, 16'h0030, 16'h00FC, 16'h0148, 16'h017C, 16'h01B0, 16'h0800, 16'h0FFC, 16'h1800,
              16'h2FFC, 16'h3018, 16'h301C, 16'h31F8, 16'h3200, 16'h3FFC, 16'h5000, 16'hA000, 16'hFFFC};
  foreach (unmapped[i]) begin
    env.read_reg(unmapped[i], value, RESP_SLVERR);
    if (value != 0) env.error($sformatf("unmapped read of 0x%04x returned 0x%08x", unmapped[i], value));
    env.write_reg(unmapped[i], $urandom, RESP_SLVERR);
  end

  phase("SLVERR and no effect on writes to read-only registers");
  read_only = {REG_ID, REG_STATUS};
  for (int i = 0; i < NUM_COUNTERS; i++) read_only.push_back(REG_CNT_BASE + 16'(4 * i));
  for (int r = 0; r < NUM_ARM_REFUSALS; r++) read_only.push_back(REG_REFUSED_BASE + 16'(4 * r));
  for (int offset = SESS_STATE; offset < 'h40; offset += 4)
    read_only.push_back(env.sessions[5].session_reg(6'(offset)));
  foreach (read_only[i]) begin
    bit [31:0] previous;
    env.read_reg(read_only[i], previous);
    env.write_reg(read_only[i], ~previous, RESP_SLVERR);
    env.read_reg(read_only[i], value);
    if (value != previous)
      env.error($sformatf("read-only 0x%04x changed from 0x%08x to 0x%08x by a write", read_only[i], previous, value));
  end

  phase("write-only spaces read as SLVERR with zero data");
  foreach (env.sessions[i]) begin
    if (i % 8 != 3) continue;
    env.read_reg(env.sessions[i].session_reg(SESS_CMD), value, RESP_SLVERR);
    if (value != 0) env.error($sformatf("session %0d CMD read returned 0x%08x", i, value));
  end
  for (int t = 0; t < NUM_TEMPLATES; t += 5) begin
    env.read_reg(env.template_desc(t, TPL_LEN), value, RESP_SLVERR);
    if (value != 0) env.error($sformatf("template %0d LEN read returned 0x%08x", t, value));
    env.read_reg(TPL_DATA_BASE + 16'(TPL_DATA_STRIDE * t + 4 * $urandom_range(63)), value, RESP_SLVERR);
    if (value != 0) env.error($sformatf("template %0d payload read returned 0x%08x", t, value));
  end

  phase("writes with a byte strobe clear");
  env.write_reg(REG_IP_TTL, 32'h21);
  for (int strobe = 0; strobe < 15; strobe += 3) begin
    register_write_strobe(REG_IP_TTL, 32'h99, 4'(strobe), resp);
    if (resp != RESP_SLVERR) env.error($sformatf("write with WSTRB %04b answered %0d", strobe, resp));
  end
  env.read_reg(REG_IP_TTL, value);
  if (value != 32'h21) env.error($sformatf("IP_TTL reads 0x%08x after writes with strobes clear", value));

  phase("one write and one read at a time");
  env.axil.lock.get();
  axil_present_address(REG_RTO_MAX);
  axil_present_data(32'd500);
  fork
    axil_wait(0);
    axil_wait(1);
  join
  axil_present_address(REG_TIME_WAIT);
  axil_present_data(32'd600);
  env.axil.vif.arvalid <= 1;
  env.axil.vif.araddr  <= REG_IP_TTL;
  env.axil.vif.arprot  <= 0;
  axil_wait(2);
  repeat (12) begin
    @(posedge env.misc.clk);
    if (env.axil.vif.awready || env.axil.vif.wready)
      env.error("AWREADY or WREADY high while a write response waits");
    if (env.axil.vif.arready) env.error("ARREADY high while read data waits");
  end
  axil_take_write_response(resp);
  if (resp != RESP_OKAY) env.error($sformatf("first write answered %0d", resp));
  fork
    axil_wait(0);
    axil_wait(1);
  join
  axil_take_write_response(resp);
  if (resp != RESP_OKAY) env.error($sformatf("second write answered %0d", resp));
  env.axil.vif.rready <= 1;
  axil_wait(4);
  if (env.axil.vif.rdata != 32'h21 || env.axil.vif.rresp != RESP_OKAY)
    env.error($sformatf("read of IP_TTL answered %0d with 0x%08x, expected 0x21", env.axil.vif.rresp,
                        env.axil.vif.rdata));
  env.axil.vif.rready <= 0;

  // A read and a write of one register together may return either value
  axil_present_address(REG_RTO_MAX);
  axil_present_data(32'd700);
  env.axil.vif.arvalid <= 1;
  env.axil.vif.araddr  <= REG_RTO_MAX;
  env.axil.vif.bready  <= 1;
  env.axil.vif.rready  <= 1;
  fork
    axil_wait(0);
    axil_wait(1);
    axil_wait(2);
    axil_wait(3);
    begin
      axil_wait(4);
      value = env.axil.vif.rdata;
    end
  join
  env.axil.vif.bready <= 0;
  env.axil.vif.rready <= 0;
  env.axil.lock.put();
  if (value != 32'd500 && value != 32'd700)
    env.error($sformatf("read of RTO_MAX during its write returned 0x%08x, expected 500 or 700", value));
  env.read_reg(REG_RTO_MAX, value);
  if (value != 32'd700) env.error($sformatf("RTO_MAX reads %0d after the write", value));
  env.read_reg(REG_TIME_WAIT, value);
  if (value != 32'd600) env.error($sformatf("TIME_WAIT reads %0d after the write", value));

  phase("commands refused in CLOSED and command value 0");
  env.write_reg(env.sessions[7].session_reg(SESS_CMD), 32'd0, RESP_SLVERR);
  env.write_reg(env.sessions[7].session_reg(SESS_CMD), {30'd0, CMD_VALUE_CLOSE}, RESP_SLVERR);
  env.write_reg(env.sessions[7].session_reg(SESS_CMD), {30'd0, CMD_VALUE_ABORT}, RESP_SLVERR);

  phase("template VALID refused for a bad layout");
  env.write_reg(env.template_desc(2, TPL_LEN), 32'd2);
  env.write_reg(env.template_desc(2, TPL_VALID), 32'd1, RESP_SLVERR);
  env.write_reg(env.template_desc(2, TPL_LEN), 32'd40);
  env.write_reg(env.template_desc(2, TPL_FIELD0), {16'd0, 1'b1, 3'd0, 4'd4, 8'd10});
  env.write_reg(env.template_desc(2, TPL_FIELD0 + 5'(TPL_FIELD_STRIDE)), {16'd0, 1'b1, 3'd0, 4'd4, 8'd12});
  env.write_reg(env.template_desc(2, TPL_VALID), 32'd1, RESP_SLVERR);
  env.write_reg(env.template_desc(2, TPL_FIELD0 + 5'(TPL_FIELD_STRIDE)), {16'd0, 1'b1, 3'd0, 4'd9, 8'd20});
  env.write_reg(env.template_desc(2, TPL_VALID), 32'd1, RESP_SLVERR);
  env.write_reg(env.template_desc(2, TPL_FIELD0 + 5'(TPL_FIELD_STRIDE)), {16'd0, 1'b1, 3'd0, 4'd4, 8'd36});
  env.write_reg(env.template_desc(2, TPL_VALID), 32'd1, RESP_SLVERR);
  env.write_reg(env.template_desc(2, TPL_FIELD0 + 5'(TPL_FIELD_STRIDE)), {16'd0, 1'b1, 3'd0, 4'd4, 8'd20});
  env.write_reg(env.template_desc(2, TPL_VALID), 32'd1);

  // Everything back to the testbench values
  phase("sessions for the counters");
  env.write_globals();
  env.snapshot_counters(counters);
  void'(pick_sessions(3, picked));
  s     = env.sessions[picked[0]];
  other = env.sessions[picked[1]];
  s.mss     = 1000;
  other.mss = 1460;
  open_all(picked[0:1]);
  env.wait_quiet();

  phase("configuration writes refused while the session is open");
  env.write_reg(s.session_reg(SESS_LOCAL_IP), 32'h0A0B_0C0D, RESP_SLVERR);
  env.write_reg(s.session_reg(SESS_PORTS), 32'h1234_5678, RESP_SLVERR);
  env.read_reg(s.session_reg(SESS_LOCAL_IP), value);
  if (value != s.local_ip) env.error($sformatf("LOCAL_IP of an open session changed to 0x%08x", value));

  phase("receive drop counters by reason");
  for (int fault = RX_BAD_FCS; fault <= RX_WRONG_MAC; fault++) begin
    int unsigned index;
    int unsigned previous;
    int unsigned frames_before;
    bit [31:0]   word;
    case (rx_fault_e'(fault))
      RX_BAD_FCS:    index = RXDROP_FCS;
      RX_ERROR_CHAR: index = RXDROP_ERROR;
      RX_RUNT:       index = RXDROP_RUNT;
      RX_IP_CSUM:    index = RXDROP_IP_CSUM;
      RX_TCP_CSUM:   index = RXDROP_TCP_CSUM;
      RX_NO_MATCH:   index = RXDROP_NO_MATCH;
      RX_NOT_TCP:    index = RXDROP_NOT_TCP;
      RX_NOT_IPV4:   index = RXDROP_NOT_IPV4;
      default:       index = RXDROP_MAC;
    endcase
    env.read_reg(REG_CNT_BASE + 16'(4 * (CNT_RX_DROP_BASE + index)), word);
    previous = word;
    env.read_reg(REG_CNT_BASE + 16'(4 * CNT_RX_FRAMES), word);
    frames_before = word;
    repeat (2) begin
      if (rx_fault_e'(fault) == RX_ERROR_CHAR) register_error_frame(s);
      else bad_frame(s, rx_fault_e'(fault));
      env.wait_cycles(40);
    end
    env.wait_quiet();
    register_counter_delta(CNT_RX_DROP_BASE + index, previous, 2, rx_drop_name(index));
    register_counter_delta(CNT_RX_FRAMES, frames_before, 2, "RX_FRAMES");
  end

  // A fragment never reaches the 4-tuple match, so it pushes no payload
  begin
    yl_frame f;
    int unsigned previous;
    bit [31:0] word;
    env.read_reg(REG_CNT_BASE + 16'(4 * (CNT_RX_DROP_BASE + RXDROP_FRAGMENT)), word);
    previous = word;
    f = env.peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, s.peer_rcv_nxt);
    f.payload = env.random_bytes(64);
    f.ip_frag = 16'h2000;
    void'(env.send_frame(f, -1));
    env.rx_drop_expect[RXDROP_FRAGMENT]++;
    env.wait_quiet();
    register_counter_delta(CNT_RX_DROP_BASE + RXDROP_FRAGMENT, previous, 1, "FRAGMENT");
  end

  phase("order drop counters by reason");
  for (int reason = ODROP_STATE; reason <= ODROP_OVERMSS; reason++) begin
    int unsigned previous;
    int unsigned dropped;
    bit [31:0] word;
    yl_strat_request arm;
    env.read_reg(REG_CNT_BASE + 16'(4 * (CNT_ORDER_DROP_BASE + reason)), word);
    previous  = word;
    dropped = 0;
    case (order_drop_e'(reason))
      ODROP_STATE: begin
        env.queue_order(picked[2], $urandom_range(200, 1));
        dropped = 1;
      end
      ODROP_SPEC: begin
        env.write_template(spec_template(1, 64, 1));
        spec_arm(s, 1, arm);
        if (!arm.accepted) env.error($sformatf("ARM refused with %s", refuse_name(arm.reason)));
        env.queue_order(s.index, $urandom_range(64, 1));
        while (s.queued_bytes != 0) @(posedge env.misc.clk);
        void'(env.strat_send(STRAT_CANCEL, s.index));
        spec_wait_idle();
        dropped = 1;
      end
      ODROP_ROOM: begin
        int unsigned drops_before;
        other.ack_policy = ACK_HELD;
        drops_before = other.orders_dropped;
        for (int i = 0; i < 6; i++) begin
          env.queue_order(other.index, other.eff_mss);
          while (other.queued_bytes != 0) @(posedge env.misc.clk);
          env.wait_cycles(20);
        end
        dropped = other.orders_dropped - drops_before;
        if (dropped == 0) env.error("no order was dropped for room");
        other.ack_policy = ACK_AT_ONCE;
        other.ack_due = now_cycle();
      end
      default: begin
        env.queue_order(s.index, s.eff_mss + $urandom_range(100, 1));
        dropped = 1;
      end
    endcase
    env.wait_quiet();
    register_counter_delta(CNT_ORDER_DROP_BASE + reason, previous, dropped, order_drop_name(reason));
  end

  phase("ARM_REFUSED counters by reason");
  begin
    int unsigned previous[NUM_ARM_REFUSALS];
    int unsigned raised[NUM_ARM_REFUSALS];
    yl_strat_request arm;
    yl_strat_request refused[$];
    register_read_refusals(previous);
    env.write_template(spec_template(3, 64, 1));
    spec_arm(env.sessions[picked[2]], 3, arm, -1, 1);
    refused.push_back(arm);
    spec_arm(s, 9, arm, -1, 1);
    refused.push_back(arm);
    spec_arm(s, 3, arm, -1, 1);
    if (!arm.accepted) env.error($sformatf("ARM refused with %s", refuse_name(arm.reason)));
    spec_arm(other, 3, arm, -1, 1);
    refused.push_back(arm);
    void'(env.strat_send(STRAT_CANCEL, s.index));
    spec_wait_idle();
    foreach (refused[i]) begin
      if (refused[i].accepted) env.error($sformatf("ARM %0d of the refusal set was accepted", i));
      else raised[refused[i].reason - 1]++;
    end
    if (raised[REFUSE_NOT_ESTAB - 1] != 1 || raised[REFUSE_TEMPLATE - 1] != 1 || raised[REFUSE_SPEC_BUSY - 1] != 1)
      env.error("the ARMs were not refused for NOT_ESTAB, TEMPLATE and SPEC_BUSY");
    env.wait_quiet();
    register_check_refusals(previous, raised);
  end
  check_registers(picked[0:1]);
  env.close_counters(counters);
endtask
