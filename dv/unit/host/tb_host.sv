// Host unit testbench

module tb_host;
  import yl_pkg::*;
  import yl_reg_pkg::*;
  import host_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;

  logic clk = 1'b0;
  always #5 clk = !clk;

  host_if vif (.clk(clk));

  yl_host #(
      .NumSessions(NS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (vif.rst_n),
      .s_axil_awvalid_i(vif.awvalid),
      .s_axil_awready_o(vif.awready),
      .s_axil_awaddr_i (vif.awaddr),
      .s_axil_wvalid_i (vif.wvalid),
      .s_axil_wready_o (vif.wready),
      .s_axil_wdata_i  (vif.wdata),
      .s_axil_wstrb_i  (vif.wstrb),
      .s_axil_bvalid_o (vif.bvalid),
      .s_axil_bready_i (vif.bready),
      .s_axil_bresp_o  (vif.bresp),
      .s_axil_arvalid_i(vif.arvalid),
      .s_axil_arready_o(vif.arready),
      .s_axil_araddr_i (vif.araddr),
      .s_axil_rvalid_o (vif.rvalid),
      .s_axil_rready_i (vif.rready),
      .s_axil_rdata_o  (vif.rdata),
      .s_axil_rresp_o  (vif.rresp),
      .s_order_tvalid_i(vif.o_tvalid),
      .s_order_tready_o(vif.o_tready),
      .s_order_tdata_i (vif.o_tdata),
      .s_order_tkeep_i (vif.o_tkeep),
      .s_order_tlast_i (vif.o_tlast),
      .s_order_tdest_i (vif.o_tdest),
      .m_rx_tvalid_o   (vif.rx_tvalid),
      .m_rx_tready_i   (vif.rx_tready),
      .m_rx_tdata_o    (vif.rx_tdata),
      .m_rx_tkeep_o    (vif.rx_tkeep),
      .m_rx_tlast_o    (vif.rx_tlast),
      .m_rx_tdest_o    (vif.rx_tdest),
      .m_rx_tuser_o    (vif.rx_tuser),
      .evt_valid_o     (vif.evt_valid),
      .evt_ready_i     (vif.evt_ready),
      .evt_o           (vif.evt),
      .cfg_o           (vif.cfg),
      .sess_cfg_o      (vif.sess_cfg),
      .cmd_o           (vif.cmd),
      .status_i        (vif.status),
      .spec_busy_i     (vif.spec_busy),
      .in_flight_i     (vif.in_flight),
      .ctl_req_i       ('0),
      .kill_i          (vif.kill),
      .ing_open_o      (vif.ing_open),
      .ing_claim_o     (vif.ing_claim),
      .ing_valid_o     (vif.ing_valid),
      .ing_o           (vif.ing),
      .ing_ready_i     (vif.ing_ready),
      .ord_commit_o    (vif.ord_commit),
      .bank_free_i     (vif.bank_free),
      .rec_free_i      (vif.rec_free),
      .pay_valid_i     (vif.pay_valid),
      .pay_i           (vif.pay),
      .egr_room_o      (vif.egr_room),
      .egr_resv_valid_i(vif.egr_resv_valid),
      .egr_resv_len_i  (vif.egr_resv_len),
      .verdict_i       (vif.verdict),
      .tpl_wr_o        (vif.tpl_wr),
      .tpl_rsp_i       (vif.tpl_rsp),
      .tcp_evt_i       (vif.tcp_evt),
      .rtx_evt_i       (vif.rtx_evt),
      .spec_evt_i      (vif.spec_evt),
      .rx_frame_i      (vif.rx_frame),
      .rx_drop_i       (vif.rx_drop),
      .tx_frame_i      (vif.tx_frame)
  );

  unit_stub         stub;
  axil_driver       axil;
  reg_model         regs;
  event_monitor     events;
  order_driver      orders;
  ingress_model     ingress;
  payload_driver    payload;
  egress_scoreboard egress;
  event_model       evmodel;

  bit               evmodel_on = 0;
  bit               traffic_mode = 0;
  bit               tie_armed = 0;
  session_t         tie_session;
  bit               tie_seen = 0;
  int unsigned      reset_checks = 0;
  int unsigned      ready_checks = 0;

  // Stop a hung run
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Sample every block at the rising edge
  always @(posedge clk) begin
    if (stub != null) begin
      cycle++;
      stub.sample();
      stub.count_injected();
      events.sample();
      egress.sample();
      if (evmodel_on) begin
        evmodel.step(vif);
      end
      check_cycle();
    end
  end

  // Drive the stand-ins at the falling edge
  always @(negedge clk) begin
    if (stub != null) begin
      // An arm accepted in the cycle before the claim shows
      if (tie_armed && vif.ing_claim.valid && vif.ing_claim.session == tie_session) begin
        stub.spec_busy[tie_session] = 1'b1;
        tie_armed = 0;
        tie_seen = 1;
      end
      stub.drive();
      events.drive();
      egress.drive();
      payload.drive();
    end
  end

  // Per-cycle rules
  task automatic check_cycle();
    if (!vif.rst_n) begin
      reset_checks++;
      if (vif.awready || vif.wready || vif.arready || vif.bvalid || vif.rvalid ||
          vif.o_tready || vif.rx_tvalid || vif.evt_valid || vif.ing_valid || vif.cmd.valid ||
          vif.tpl_wr.valid || vif.ord_commit.valid) begin
        fail("a port is active while reset is asserted");
      end
      return;
    end

    // Kill a marked packet once its first beat reaches the buffer
    if (vif.ing_valid && vif.ing_ready && vif.ing.first && !vif.ing.last &&
        orders.kill_armed[vif.ing.session] && vif.ing.data == orders.kill_tag[vif.ing.session])
    begin
      stub.kill(vif.ing.session);
      orders.kill_armed[vif.ing.session] = 1'b0;
    end

    if (vif.ord_commit.valid && !vif.ing_open[vif.ord_commit.session]) begin
      fail("commit without the ingress-open bit");
    end
    if (vif.ing_valid && !vif.ing_open[vif.ing.session]) begin
      fail("bank write without the ingress-open bit");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Helpers

  task automatic clear_inputs();
    vif.awvalid = 1'b0;
    vif.wvalid = 1'b0;
    vif.bready = 1'b0;
    vif.arvalid = 1'b0;
    vif.rready = 1'b0;
    vif.awaddr = '0;
    vif.wdata = '0;
    vif.wstrb = '0;
    vif.araddr = '0;
    vif.o_tvalid = 1'b0;
    vif.o_tdata = '0;
    vif.o_tkeep = '0;
    vif.o_tlast = 1'b0;
    vif.o_tdest = '0;
    vif.pay_valid = 1'b0;
    vif.egr_resv_valid = 1'b0;
    vif.egr_resv_len = '0;
    vif.pay = '0;
  endtask

  task automatic apply_reset(int unsigned cycles);
    // Drop the parser stand-in at once, because a killed driver can leave its pulse high
    vif.egr_resv_valid = 1'b0;
    vif.pay_valid = 1'b0;
    @(negedge clk);
    vif.rst_n = 1'b0;
    clear_inputs();
    stub.clear();
    events.clear();
    regs.reset();
    evmodel.clear();
    payload.verdict_due.delete();
    payload.verdict_good.delete();
    egress = new(vif);
    orders.kill_armed = '0;
    repeat (cycles) @(negedge clk);
    vif.rst_n = 1'b1;
  endtask

  task automatic expect_write(logic [15:0] addr, logic [31:0] data, logic [1:0] want, string what);
    logic [1:0] resp;
    axil.write(addr, data, 4'hF, resp);
    if (resp != want) begin
      fail($sformatf("%s: write 0x%04h response %0d, expected %0d", what, addr, resp, want));
    end
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] want, logic [31:0] mask, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil.read(addr, data, resp);
    if (resp != RESP_OKAY || ((data ^ want) & mask) != 0) begin
      fail($sformatf(
           "%s: read 0x%04h gave %08h resp %0d, expected %08h", what, addr, data, resp, want));
    end
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Wait until the ingress has finished every packet
  task automatic wait_ingress_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      if (!vif.ing_valid && vif.ing_open == '0 && !vif.ord_commit.valid && !vif.o_tvalid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // Wait until the event queue has drained
  task automatic drain_events();
    int unsigned quiet;
    events.stalled = 1'b0;
    quiet = 0;
    while (quiet < 60) begin
      @(negedge clk);
      quiet = (vif.evt_valid || vif.tcp_evt.valid || stub.inject_tcp.size() != 0) ? 0 : quiet + 1;
    end
  endtask

  function automatic logic [15:0] sess_addr(int s, logic [5:0] reg_offset);
    return SESS_BASE + 16'(s * SESS_STRIDE) + 16'(reg_offset);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register test

  function automatic logic [15:0] random_address();
    int pick;
    pick = rnd(0, 99);
    if (pick < 15) return 16'(4 * rnd(0, 12));
    if (pick < 22) return REG_CNT_BASE + 16'(4 * rnd(0, NUM_COUNTERS));
    if (pick < 25) return REG_REFUSED_BASE + 16'(4 * rnd(0, NUM_ARM_REFUSALS));
    if (pick < 70) return sess_addr(rnd(0, NS - 1), 6'(4 * rnd(0, 15)));
    if (pick < 78) return TPL_DESC_BASE + 16'(32 * rnd(0, 15) + 4 * rnd(0, 7));
    if (pick < 86) return TPL_DATA_BASE + 16'(4 * rnd(0, 1023));
    if (pick < 95) return 16'(rnd(0, 65535)) & 16'hFFFC;
    return 16'(rnd(0, 65535));
  endfunction

  function automatic void randomize_sessions(bit all_closed_ok);
    for (int s = 0; s < NS; s++) begin
      int pick;
      pick = rnd(0, 99);
      stub.status[s].state = pick < 40 ? TCP_CLOSED : tcp_state_e'(rnd(1, 8));
      stub.status[s].close_pending = chance(20);
      stub.status[s].snd_una = $urandom;
      stub.status[s].snd_nxt = $urandom;
      stub.status[s].commit_tail = $urandom;
      stub.status[s].rcv_nxt = $urandom;
      stub.status[s].snd_wnd = $urandom;
      stub.status[s].eff_mss = 16'(rnd(1, 1460));
      stub.status[s].peer_wscale = 4'(rnd(0, 14));
      stub.bank_free[s] = 13'(rnd(0, 4096));
      stub.rec_free[s] = 6'(rnd(0, 32));
      stub.spec_busy[s] = all_closed_ok ? 1'b0 : chance(15);
      stub.in_flight[s] = all_closed_ok ? 1'b0 : chance(15);
    end
  endfunction

  task automatic register_access();
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp_a;
    logic [1:0] resp_b;
    logic [1:0] resp;
    reg_model::wkind_e kind_a;
    reg_model::wkind_e kind_b;
    logic [12:0] tpl_a;
    logic [12:0] tpl_b;
    int cmds_before;
    int tpl_before;
    bit [NS-1:0] final_pend;

    addr = random_address();
    if (traffic_mode && addr >= SESS_BASE && addr < SESS_BASE + 16'(NS * SESS_STRIDE) &&
        addr[5:0] < SESS_STATE) begin
      addr[5:0] = SESS_MSS;
    end
    if (chance(
            50
        ) || (traffic_mode &&
              (addr == REG_STATUS || (addr >= SESS_BASE && addr < SESS_BASE +
                                      16'(NS * SESS_STRIDE) && addr[5:0] >= SESS_STATE)))) begin
      logic [31:0] want_a;
      logic [31:0] want_b;
      logic [31:0] got;
      regs.predict_read(addr, event_pending(), '0, 1'b0, want_a, resp_a);
      axil.read(addr, got, resp);
      regs.predict_read(addr, event_pending(), '0, 1'b0, want_b, resp_b);
      if (traffic_mode && (addr[15:2] == REG_STATUS[15:2] || (addr >= SESS_BASE &&
          addr < SESS_BASE + 16'(NS * SESS_STRIDE)) || (addr >= REG_REFUSED_BASE &&
          addr < REG_REFUSED_BASE + 16'(4 * NUM_ARM_REFUSALS)))) begin
        want_a = got;
        want_b = got;
      end
      if (!((resp == resp_a && (resp != RESP_OKAY || got == want_a)) ||
            (resp == resp_b && (resp != RESP_OKAY || got == want_b)))) begin
        fail($sformatf(
             "read 0x%04h gave %08h resp %0d, model %08h resp %0d", addr, got, resp, want_a, resp_a
             ));
      end
      return;
    end

    data = $urandom;
    if (addr >= SESS_BASE && addr < SESS_BASE + 16'(NS * SESS_STRIDE) &&
        addr[5:0] == SESS_CMD) begin
      data[1:0] = 2'(rnd(0, 3));
    end
    strb = chance(8) ? 4'($urandom) : 4'hF;
    final_pend = final_pending();
    regs.predict_write(addr, data, strb, final_pend, '0, resp_a, kind_a, tpl_a);
    cmds_before = stub.cmds.size();
    tpl_before  = stub.tpl_seen.size();
    axil.write(addr, data, strb, resp);
    final_pend = final_pending();
    regs.predict_write(addr, data, strb, final_pend, '0, resp_b, kind_b, tpl_b);

    if (kind_a == reg_model::W_TPL && kind_b == reg_model::W_TPL) begin
      if (stub.tpl_seen.size() != tpl_before + 1 || stub.tpl_seen[$].addr != tpl_a ||
          stub.tpl_seen[$].data != data) begin
        fail($sformatf("template write 0x%04h not forwarded as 0x%04h", addr, tpl_a));
      end else if (resp != (stub.tpl_err_seen[$] ? RESP_SLVERR : RESP_OKAY)) begin
        fail($sformatf(
             "template write 0x%04h response %0d, builder said err %0d",
             addr,
             resp,
             stub.tpl_err_seen[$]
             ));
      end
      return;
    end
    if (stub.tpl_seen.size() != tpl_before) begin
      fail($sformatf("write 0x%04h forwarded to the templates", addr));
    end
    if (resp == resp_a) begin
      regs.apply_write(addr, data, kind_a);
    end else if (resp == resp_b) begin
      regs.apply_write(addr, data, kind_b);
    end else begin
      fail($sformatf(
           "write 0x%04h data %08h strb %h response %0d, model %0d", addr, data, strb, resp, resp_a
           ));
    end
    if ((resp == RESP_OKAY && (kind_a == reg_model::W_CMD || kind_b == reg_model::W_CMD)) !=
        (stub.cmds.size() == cmds_before + 1)) begin
      fail($sformatf("command write 0x%04h: %0d pulses", addr, stub.cmds.size() - cmds_before));
    end else if (stub.cmds.size() == cmds_before + 1) begin
      if (stub.cmds[$].op != cmd_op_e'(data[1:0]) ||
          stub.cmds[$].session != session_t'((addr - SESS_BASE) >> 6)) begin
        fail("command pulse carries the wrong op or session");
      end
    end
    regs.check_outputs();
  endtask

  function automatic bit [NS-1:0] event_pending();
    bit [NS-1:0] pend;
    for (int s = 0; s < NS; s++) begin
      pend[s] = 1'b0;
      for (int c = 0; c < NUM_EVT_CODES; c++) begin
        if (stub.injected[s][c] > events.got[s][c]) begin
          pend[s] = 1'b1;
        end
      end
    end
    return pend;
  endfunction

  function automatic bit [NS-1:0] final_pending();
    bit [NS-1:0] pend;
    for (int s = 0; s < NS; s++) begin
      pend[s] = regs.final_pending(s, events.got[s][EVT_CLOSED], events.got[s][EVT_RESET]);
    end
    return pend;
  endfunction

  // Keep open-pending in the model in step with the stand-in
  always @(negedge clk) begin
    if (regs != null) begin
      for (int s = 0; s < NS; s++) begin
        if (stub.status[s].state != TCP_CLOSED) begin
          regs.open_pend[s] = 1'b0;
        end
      end
    end
  end

  task automatic test_registers();
    int s;
    $display("registers: reset values");
    for (int w = 0; w <= 10; w++) begin
      expect_read(16'(4 * w), regs.global_word[w], w == 1 ? 32'h0 : 32'hFFFF_FFFF, "reset value");
    end
    regs.check_outputs();

    $display("registers: random accesses with a stalled event consumer");
    randomize_sessions(0);
    events.stalled = 1'b1;
    stub.counters_run = 1'b1;
    for (int i = 0; i < 40; i++) begin
      stub.inject(rnd(0, 2), session_t'(rnd(0, NS - 1)), evt_code_e'(rnd(0, 6)), 8'($urandom));
      stub.inject(2, session_t'(rnd(0, NS - 1)), EVT_ARM_REFUSED, 8'(rnd(0, 14)));
    end
    wait_cycles(30);
    for (int i = 0; i < 1500; i++) begin
      register_access();
      if (i % 500 == 499) begin
        $display("registers: %0d accesses", i + 1);
      end
    end

    $display("registers: counters");
    stub.counters_run = 1'b0;
    wait_cycles(4);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      expect_read(REG_CNT_BASE + 16'(4 * i), i >= CNT_ORDER_DROP_BASE ? 0 : stub.counter_model[i],
                  32'hFFFF_FFFF, "counter");
    end
    check_refusal_counters("registers");

    $display("registers: OPEN refused while CLOSED or RESET is undrained");
    randomize_sessions(1);
    s = 5;
    stub.status[s].state = TCP_CLOSED;
    stub.inject(0, session_t'(s), EVT_ESTABLISHED, 8'h0);
    stub.inject(0, session_t'(s), EVT_RESET, 8'h2);
    wait_cycles(4);
    expect_write(sess_addr(s, SESS_CMD), CMD_VALUE_OPEN, RESP_SLVERR, "OPEN with RESET pending");
    drain_events();
    expect_write(sess_addr(s, SESS_CMD), CMD_VALUE_OPEN, RESP_OKAY, "OPEN after drain");

    $display("registers: OPEN pending until the session leaves CLOSED");
    expect_read(sess_addr(s, SESS_STATE), 32'(1) << STATE_OPEN_PEND_BIT,
                32'(1) << STATE_OPEN_PEND_BIT, "open pending bit");
    expect_write(sess_addr(s, SESS_CMD), CMD_VALUE_OPEN, RESP_SLVERR, "second OPEN");
    expect_write(sess_addr(s, SESS_MSS), 32'd536, RESP_SLVERR, "config while opening");
    expect_write(sess_addr(s, SESS_CMD), CMD_VALUE_ABORT, RESP_SLVERR, "ABORT while opening");
    wait_cycles(stub.open_delay + 5);
    expect_write(sess_addr(s, SESS_MSS), 32'd536, RESP_SLVERR, "config in SYN_SENT");
    expect_write(sess_addr(s, SESS_CMD), CMD_VALUE_CLOSE, RESP_SLVERR, "CLOSE in SYN_SENT");
    expect_write(sess_addr(s, SESS_CMD), CMD_VALUE_ABORT, RESP_OKAY, "ABORT in SYN_SENT");

    $display("registers: template writes refused by the builder");
    stub.tpl_force_err = 1'b1;
    expect_write(TPL_DATA_BASE + 16'h0104, 32'h1234_5678, RESP_SLVERR, "armed template");
    stub.tpl_force_err = 1'b0;
    expect_write(TPL_DESC_BASE + 16'h0018, 32'h1, RESP_SLVERR, "unmapped descriptor word");
    expect_write(16'h0004, 32'h1, RESP_SLVERR, "read-only status");
    expect_write(16'h0100, 32'h1, RESP_SLVERR, "read-only counter");
    expect_write(16'h2000, 32'h1, RESP_SLVERR, "unmapped");
    regs.check_outputs();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Ingress test

  function automatic void set_conditions(int s, conditions_t c);
    ingress.cond[s] = c;
    stub.status[s].state = c.state;
    stub.status[s].close_pending = c.close_pending;
    stub.status[s].commit_tail = c.tail;
    stub.status[s].eff_mss = 16'(c.mss);
    stub.spec_busy[s] = c.spec_busy;
    stub.bank_free[s] = 13'(c.bank_free);
    stub.rec_free[s] = 6'(c.rec_free);
  endfunction

  function automatic conditions_t random_conditions(bit admissible);
    conditions_t c;
    int pick;
    pick = rnd(0, 99);
    c.state = TCP_ESTABLISHED;
    c.close_pending = 0;
    c.spec_busy = 0;
    c.mss = chance(30) ? rnd(9, 64) : (chance(50) ? 1460 : rnd(9, 1460));
    c.bank_free = 4096;
    c.rec_free = 32;
    c.tail = chance(20) ? 32'hFFFF_FF00 + 32'(rnd(0, 255)) : $urandom;
    if (!admissible) begin
      if (pick < 8) c.state = tcp_state_e'(chance(50) ? TCP_CLOSED : rnd(3, 8));
      else if (pick < 14) c.close_pending = 1;
      else if (pick < 22) c.spec_busy = 1;
      else if (pick < 28) c.bank_free = rnd(0, c.mss - 1);
      else if (pick < 32) c.rec_free = 0;
      else if (pick < 45) c.bank_free = rnd(c.mss, c.mss + 3000);
      else if (pick < 50) c.rec_free = rnd(1, 3);
    end
    return c;
  endfunction

  function automatic order_packet make_packet(int s, bit clean);
    order_packet p;
    int len;
    int mss;
    p = new();
    p.session = session_t'(s);
    mss = ingress.cond[s].mss;
    len = chance(10) ? mss : rnd(1, mss);
    if (!clean && chance(8)) begin
      len = mss + rnd(1, 24);
    end
    for (int i = 0; i < len; i++) begin
      p.data.push_back(8'($urandom));
    end
    if (!clean && chance(4)) begin
      p.bad_beat = rnd(0, p.beats() - 1);
      if (p.bad_beat == p.beats() - 1) begin
        p.bad_keep = chance(50) ? 8'h00 : 8'b0000_0101;
      end else begin
        p.bad_keep = 8'h7F;
      end
    end
    return p;
  endfunction

  int unsigned drop_total [NS] [4];
  int unsigned reset_total[NS];

  // Compare commits, written packets, events and counters with the model
  task automatic check_ingress(string label, int unsigned before_reset[NS]);
    int unsigned first_beats[NS];
    if (stub.commits.size() != ingress.expected.size()) begin
      fail($sformatf(
           "%s: %0d commits, model expects %0d", label, stub.commits.size(), ingress.expected.size()
           ));
    end
    for (int i = 0; i < stub.commits.size() && i < ingress.expected.size(); i++) begin
      commit_t got;
      commit_t want;
      got  = stub.commits[i].commit;
      want = ingress.expected[i];
      if (got != want) begin
        fail($sformatf(
             "%s commit %0d: s%0d seq %08h len %0d sum %04h, model s%0d seq %08h len %0d sum %04h",
             label,
             i,
             got.session,
             got.seq,
             got.len,
             got.sum,
             want.session,
             want.seq,
             want.len,
             want.sum
             ));
      end else if (stub.commits[i].data != ingress.expected_packet[i].data) begin
        fail($sformatf("%s commit %0d: bank bytes differ from the packet", label, i));
      end
    end
    for (int s = 0; s < NS; s++) begin
      first_beats[s] = 0;
    end
    foreach (stub.beats[i]) begin
      if (stub.beats[i].beat.first) begin
        first_beats[stub.beats[i].beat.session]++;
      end
    end
    for (int s = 0; s < NS; s++) begin
      if (first_beats[s] != ingress.admitted[s]) begin
        fail($sformatf(
             "%s session %0d: %0d packets written, model admits %0d",
             label,
             s,
             first_beats[s],
             ingress.admitted[s]
             ));
      end
    end

    // Events and counters
    drain_events();
    for (int s = 0; s < NS; s++) begin
      int unsigned want;
      logic [7:0] reasons;
      want = 0;
      reasons = '0;
      for (int r = 0; r < 4; r++) begin
        want += ingress.drops[s][r];
        drop_total[s][r] += ingress.drops[s][r];
        regs.order_drops[r] += ingress.drops[s][r];
        if (ingress.drops[s][r] != 0) begin
          reasons[r] = 1'b1;
        end
      end
      if (events.got[s][EVT_ORDER_DROPPED] != want) begin
        fail($sformatf(
             "%s session %0d: %0d ORDER_DROPPED, model %0d",
             label,
             s,
             events.got[s][EVT_ORDER_DROPPED],
             want
             ));
      end
      if ((events.got_reason[s][EVT_ORDER_DROPPED] & 8'h0F) != reasons) begin
        fail($sformatf(
             "%s session %0d: drop reasons %h, model %h",
             label,
             s,
             events.got_reason[s][EVT_ORDER_DROPPED],
             reasons
             ));
      end
      if (events.got[s][EVT_RESET] - before_reset[s] != stub.kill_count[s]) begin
        fail($sformatf("%s session %0d: RESET events lost", label, s));
      end
      events.got[s][EVT_ORDER_DROPPED] = 0;
      events.got_reason[s][EVT_ORDER_DROPPED] = '0;
      stub.kill_count[s] = 0;
    end
    for (int r = 0; r < 4; r++) begin
      expect_read(REG_CNT_BASE + 16'(4 * (CNT_ORDER_DROP_BASE + r)), regs.order_drops[r],
                  32'hFFFF_FFFF, "order drop counter");
    end
  endtask

  task automatic run_epoch(int index, int unsigned packets, bit kills);
    int group;
    int kill_session;
    int unsigned sent_kills;
    int unsigned before_reset[NS];

    for (int s = 0; s < NS; s++) begin
      set_conditions(s, random_conditions(chance(50)));
      before_reset[s] = events.got[s][EVT_RESET];
    end
    stub.commits.delete();
    stub.beats.delete();
    ingress.packets.delete();
    stub.ready_percent = chance(30) ? 100 : rnd(20, 90);
    orders.gap_percent = chance(30) ? 0 : rnd(5, 50);
    orders.stall_cycles = rnd(0, 40);
    events.ready_percent = rnd(10, 100);
    group = chance(40) ? rnd(1, 3) : NS;

    kill_session = -1;
    if (kills) begin
      kill_session = rnd(0, group - 1);
      set_conditions(kill_session, random_conditions(1));
      ingress.cond[kill_session].mss = rnd(16, 1460);
      stub.status[kill_session].eff_mss = 16'(ingress.cond[kill_session].mss);
    end

    for (int i = 0; i < packets; i++) begin
      order_packet p;
      int s;
      s = rnd(0, group - 1);
      p = make_packet(s, s == kill_session);
      if (s == kill_session && i >= packets / 3 && kill_session >= 0) begin
        while (p.data.size() < 9) begin
          p.data.push_back(8'($urandom));
        end
        p.kill_target = 1;
        kill_session  = -2;
      end
      ingress.packets.push_back(p);
    end

    foreach (ingress.packets[i]) begin
      orders.send(ingress.packets[i]);
    end
    wait_ingress_idle();

    // Compare with the model
    ingress.evaluate(stub.kill_count);
    sent_kills = 0;
    for (int s = 0; s < NS; s++) begin
      sent_kills += stub.kill_count[s];
    end
    check_ingress($sformatf("epoch %0d", index), before_reset);
    $display("ingress: epoch %0d, %0d packets, %0d commits, %0d kills, sessions %0d", index,
             packets, stub.commits.size(), sent_kills, group);
  endtask

  // Measure the bubbles between packets
  task automatic throughput(bit same_session, output int unsigned bubbles, output int unsigned n);
    order_packet list  [$];
    int unsigned beats;
    for (int s = 0; s < 4; s++) begin
      conditions_t c;
      c = random_conditions(1);
      c.mss = 1460;
      set_conditions(s, c);
    end
    stub.ready_percent = 100;
    orders.gap_percent = 0;
    stub.commits.delete();
    beats = 0;
    n = 24;
    for (int i = 0; i < n; i++) begin
      order_packet p;
      p = new();
      p.session = session_t'(same_session ? 2 : i % 4);
      for (int b = 0; b < 64; b++) begin
        p.data.push_back(8'($urandom));
      end
      beats += p.beats();
      list.push_back(p);
    end
    foreach (list[i]) begin
      orders.send(list[i]);
    end
    bubbles = list[$].last_at - list[0].first_at + 1 - beats;
    wait_ingress_idle();
    if (stub.commits.size() != n) begin
      fail($sformatf("throughput run committed %0d of %0d packets", stub.commits.size(), n));
    end
  endtask

  task automatic test_ingress();
    int unsigned bubbles;
    int unsigned n;
    int s;

    events.stalled = 1'b0;
    for (int e = 0; e < 10; e++) begin
      run_epoch(e, rnd(40, 90), e % 2 == 1);
    end

    $display("ingress: throughput");
    throughput(0, bubbles, n);
    $display("ingress: %0d packets over four sessions, %0d idle cycles", n, bubbles);
    if (bubbles != 0) begin
      fail("ingress does not take one beat a cycle across sessions");
    end
    throughput(1, bubbles, n);
    $display("ingress: %0d packets on one session, %0d idle cycles", n, bubbles);
    if (bubbles != 0) begin
      fail("ingress does not take one beat a cycle on one session");
    end

    $display("ingress: packet that wins a tie with an arm");
    s = 9;
    begin
      conditions_t c;
      order_packet p;
      c = random_conditions(1);
      set_conditions(s, c);
      stub.commits.delete();
      p = make_packet(s, 1);
      tie_session = session_t'(s);
      tie_armed = 1;
      orders.send(p);
      wait_ingress_idle();
      drain_events();
      if (!tie_seen || stub.commits.size() != 0 || events.got[s][EVT_ORDER_DROPPED] != 1 ||
          events.got_reason[s][EVT_ORDER_DROPPED] != 8'(1) << ODROP_SPEC) begin
        fail($sformatf(
             "arm accepted before the claim did not drop the packet (%0d %0d %0d %h)",
             tie_seen,
             stub.commits.size(),
             events.got[s][EVT_ORDER_DROPPED],
             events.got_reason[s][EVT_ORDER_DROPPED]
             ));
      end
      regs.order_drops[ODROP_SPEC]++;
      events.got[s][EVT_ORDER_DROPPED] = 0;
      events.got_reason[s][EVT_ORDER_DROPPED] = '0;
      stub.spec_busy[s] = 1'b0;
    end

    $display("ingress: kill while the order stream is stalled");
    s = 12;
    begin
      conditions_t c;
      order_packet p;
      c = random_conditions(1);
      c.mss = 1460;
      set_conditions(s, c);
      stub.commits.delete();
      stub.ready_percent = 100;
      p = make_packet(s, 1);
      while (p.data.size() < 40) p.data.push_back(8'($urandom));
      p.kill_target = 1;
      orders.stall_cycles = 300;
      fork
        orders.send(p);
        begin
          while (stub.kill_count[s] == 0) @(negedge clk);
          drain_events();
          expect_read(sess_addr(s, SESS_STATE), 32'(1) << STATE_INGRESS_OPEN_BIT,
                      32'(1) << STATE_INGRESS_OPEN_BIT, "ingress open during the stall");
          expect_write(sess_addr(s, SESS_CMD), CMD_VALUE_OPEN, RESP_SLVERR,
                       "OPEN while a killed packet is open");
        end
      join
      wait_ingress_idle();
      drain_events();
      if (stub.commits.size() != 0 || events.got[s][EVT_ORDER_DROPPED] != 1 ||
          events.got_reason[s][EVT_ORDER_DROPPED] != 8'(1) << ODROP_STATE) begin
        fail("killed packet was committed or not reported");
      end
      regs.order_drops[ODROP_STATE]++;
      events.got[s][EVT_ORDER_DROPPED] = 0;
      events.got_reason[s][EVT_ORDER_DROPPED] = '0;
      stub.kill_count[s] = 0;
      expect_write(sess_addr(s, SESS_CMD), CMD_VALUE_OPEN, RESP_OKAY, "OPEN after the packet");
      orders.stall_cycles = 0;
    end

    for (int r = 0; r < 4; r++) begin
      expect_read(REG_CNT_BASE + 16'(4 * (CNT_ORDER_DROP_BASE + r)), regs.order_drops[r],
                  32'hFFFF_FFFF, "order drop counter");
    end
  endtask

  // Packets of given lengths, the bad keep placed on one beat when bad_beat is not negative
  function automatic order_packet fixed_packet(int s, int len, int bad_beat, logic [7:0] bad_keep);
    order_packet p;
    p = new();
    p.session = session_t'(s);
    for (int i = 0; i < len; i++) begin
      p.data.push_back(8'($urandom));
    end
    p.bad_beat = bad_beat;
    p.bad_keep = bad_keep;
    return p;
  endfunction

  // Send a dropped packet, an oversized or malformed one and an admissible one
  task automatic mss_sequence(string label, int unsigned mss, order_packet middle,
                              int unsigned ready_percent);
    conditions_t c;
    int unsigned before_reset[NS];
    int unsigned streams;
    int closed_session;
    int s;

    closed_session = 5;
    s = int'(middle.session);
    for (int i = 0; i < NS; i++) begin
      before_reset[i] = events.got[i][EVT_RESET];
    end
    c = random_conditions(1);
    c.state = TCP_CLOSED;
    set_conditions(closed_session, c);
    c = random_conditions(1);
    c.mss = mss;
    set_conditions(s, c);
    stub.commits.delete();
    stub.beats.delete();
    ingress.packets.delete();
    stub.ready_percent = ready_percent;
    orders.gap_percent = 0;
    streams = stub.streams;

    ingress.packets.push_back(fixed_packet(closed_session, 212, -1, 8'h00));
    ingress.packets.push_back(middle);
    ingress.packets.push_back(fixed_packet(s, 125, -1, 8'h00));
    foreach (ingress.packets[i]) begin
      orders.send(ingress.packets[i]);
    end
    wait_ingress_idle();

    ingress.evaluate(stub.kill_count);
    check_ingress(label, before_reset);
    if (stub.stream_open) begin
      fail($sformatf("%s: a bank stream was left open", label));
    end
    $display("ingress_mss: %s, %0d bank streams closed, %0d commits", label,
             stub.streams - streams, stub.commits.size());
  endtask

  task automatic test_ingress_mss();
    events.stalled = 1'b0;
    mss_sequence("905 bytes over an MSS of 803", 803, fixed_packet(6, 905, -1, 8'h00), 100);
    mss_sequence("905 bytes over 803 with backpressure", 803, fixed_packet(6, 905, -1, 8'h00), 40);
    mss_sequence("801 bytes over an MSS of 800", 800, fixed_packet(7, 801, -1, 8'h00), 100);
    mss_sequence("808 bytes over an MSS of 800", 800, fixed_packet(7, 808, -1, 8'h00), 70);
    mss_sequence("800 bytes at an MSS of 800", 800, fixed_packet(7, 800, -1, 8'h00), 100);
    mss_sequence("bad keep on beat 20", 1460, fixed_packet(8, 400, 20, 8'h7F), 100);
    mss_sequence("bad keep on the last beat", 1460, fixed_packet(8, 403, 50, 8'b0000_0101), 60);
    mss_sequence("first beat fills an MSS of 8", 8, fixed_packet(9, 9, -1, 8'h00), 100);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Egress test

  task automatic send_frames(int unsigned count, int unsigned max_len, int unsigned good_percent);
    for (int i = 0; i < count; i++) begin
      rx_frame f;
      int len;
      f = new();
      f.session = session_t'(rnd(0, NS - 1));
      len = chance(20) ? max_len : rnd(1, max_len);
      for (int b = 0; b < len; b++) begin
        f.data.push_back(8'($urandom));
      end
      f.good = chance(good_percent);
      egress.add(f);
      payload.send(f);
    end
  endtask

  task automatic wait_egress_idle();
    int unsigned quiet;
    egress.ready_hold = 1'b0;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      quiet = (vif.rx_tvalid || vif.pay_valid || payload.verdict_due.size() != 0) ? 0 : quiet + 1;
    end
  endtask

  task automatic check_egress_done(string phase);
    foreach (egress.sent[i]) begin
      if (!egress.sent[i].overflowed) begin
        fail($sformatf("%s: a frame was never delivered", phase));
        break;
      end
    end
    $display("egress: %s, %0d delivered, %0d truncated, %0d dropped, %0d refused for room", phase,
             egress.matched, egress.truncated, egress.absent + egress.sent.size(),
             payload.refused);
    if (egress.truncated != 0) begin
      fail($sformatf("%s: a frame was delivered in part", phase));
    end
  endtask

  task automatic test_egress();
    $display("egress: consumer always ready");
    egress.ready_percent = 100;
    send_frames(120, 1460, 80);
    wait_egress_idle();
    check_egress_done("always ready");
    if (payload.refused != 0) begin
      fail("egress overflowed with a consumer that is always ready");
    end

    $display("egress: consumer with random backpressure");
    egress.ready_percent = 70;
    send_frames(80, 1460, 70);
    wait_egress_idle();
    check_egress_done("random backpressure");

    $display("egress: consumer stalled for long periods");
    egress.ready_percent = 60;
    fork
      send_frames(120, 1460, 70);
      repeat (6) begin
        egress.ready_hold = 1'b1;
        wait_cycles(rnd(300, 900));
        egress.ready_hold = 1'b0;
        wait_cycles(rnd(50, 300));
      end
    join
    wait_egress_idle();
    check_egress_done("long stalls");
    if (payload.refused == 0) begin
      fail("long stalls never overflowed the egress FIFO");
    end

    $display("egress: many short frames while stalled");
    payload.gap_min   = 4;
    payload.gap_max   = 6;
    egress.ready_hold = 1'b1;
    fork
      send_frames(60, 16, 80);
    join
    wait_egress_idle();
    check_egress_done("short frames");
    payload.gap_min = 4;
    payload.gap_max = 12;
  endtask

  // Frames whose verdict comes before their last beat
  task automatic send_lead_frames(int unsigned count, int unsigned min_len, int unsigned max_len,
                                  int lead);
    for (int i = 0; i < count; i++) begin
      rx_frame f;
      int len;
      f = new();
      f.session = session_t'(rnd(0, NS - 1));
      len = rnd(min_len, max_len);
      for (int b = 0; b < len; b++) begin
        f.data.push_back(8'($urandom));
      end
      f.good = chance(70);
      f.lead = lead >= 0 ? lead : rnd(0, 2);
      egress.add(f);
      payload.send(f);
    end
  endtask

  // Fill the stalled FIFO so that a 409-byte frame lacks room for its last beats
  task automatic overflow_at_end(int unsigned lost_beats);
    rx_frame target;
    int unsigned truncated;
    int unsigned capacity;
    int unsigned filler;

    // The beat store holds 256 beats and the prefetch and output stages three more
    capacity = 259;
    truncated = egress.truncated;
    egress.ready_hold = 1'b1;
    filler = capacity - (52 - lost_beats);
    while (filler != 0) begin
      rx_frame f;
      int unsigned beats;
      f = new();
      f.session = session_t'(rnd(0, NS - 1));
      beats = filler > 60 ? 52 : filler;
      for (int b = 0; b < 8 * beats; b++) begin
        f.data.push_back(8'($urandom));
      end
      f.good = 1;
      egress.add(f);
      payload.send(f);
      filler -= beats;
    end

    target = new();
    target.session = session_t'(3);
    for (int b = 0; b < 409; b++) begin
      target.data.push_back(8'($urandom));
    end
    target.good = 1;
    target.lead = 2;
    egress.add(target);
    payload.send(target);
    wait_cycles(30);
    wait_egress_idle();
    check_egress_done($sformatf("%0d of 52 beats lost", lost_beats));
    if (!target.overflowed || egress.truncated != truncated) begin
      fail($sformatf("target frame short of %0d beats was not refused whole", lost_beats));
    end
  endtask

  task automatic test_egress_early();
    payload.gap_min = 4;
    payload.gap_max = 12;
    egress.ready_percent = 100;

    $display("egress_early: 409-byte frames, verdict one cycle before the last beat");
    send_lead_frames(30, 409, 409, 1);
    wait_egress_idle();
    check_egress_done("lead 1");

    $display("egress_early: 409-byte frames, verdict two cycles before the last beat");
    send_lead_frames(30, 409, 409, 2);
    wait_egress_idle();
    check_egress_done("lead 2");

    $display("egress_early: verdict with the last beat, one and two cycles early, backpressure");
    egress.ready_percent = 60;
    send_lead_frames(150, 17, 1460, -1);
    wait_egress_idle();
    check_egress_done("mixed leads");
    $display("egress_early: verdict leads 0/1/2 = %0d/%0d/%0d, %0d after the last beat",
             egress.lead_count[0], egress.lead_count[1], egress.lead_count[2],
             egress.late_verdicts);
    if (egress.lead_count[1] < 40 || egress.lead_count[2] < 40 || egress.lead_count[0] == 0) begin
      fail("verdict leads of 0, 1 and 2 cycles were not all reached");
    end

    $display("egress_early: early good verdict, then a frame without room for its last beats");
    overflow_at_end(1);
    overflow_at_end(2);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Event queue test

  task automatic inject_random(int unsigned cycles, int unsigned percent, int sessions);
    repeat (cycles) begin
      @(negedge clk);
      for (int port = 0; port < 3; port++) begin
        if (chance(percent)) begin
          stub.inject(port, session_t'(rnd(0, sessions - 1)), evt_code_e'(rnd(0, 6)), 8'(1) << rnd(
                      0, 7));
        end
      end
    end
  endtask

  task automatic check_conservation(string phase);
    for (int s = 0; s < NS; s++) begin
      for (int c = 0; c < NUM_EVT_CODES; c++) begin
        if (stub.injected[s][c] != events.got[s][c]) begin
          fail($sformatf(
               "%s: session %0d code %0d injected %0d, delivered %0d",
               phase,
               s,
               c,
               stub.injected[s][c],
               events.got[s][c]
               ));
        end
      end
    end
  endtask

  // Offer three events a cycle, each session keeping to one code, so most counts pass 255
  task automatic inject_heavy(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      for (int port = 0; port < 3; port++) begin
        int s;
        s = rnd(0, NS - 1);
        stub.inject(port, session_t'(s), evt_code_e'(s % 5), 8'(1) << (s % 8));
      end
    end
  endtask

  // Read every refusal counter and compare it with the ARM_REFUSED events offered
  task automatic check_refusal_counters(string phase);
    wait_cycles(4);
    for (int r = 0; r < NUM_ARM_REFUSALS; r++) begin
      expect_read(REG_REFUSED_BASE + 16'(4 * r), stub.refused_model[r], 32'hFFFF_FFFF, $sformatf(
                  "%s: refusal counter of reason %0d", phase, r + 1));
    end
  endtask

  // Make a session CLOSED and idle in the stand-in
  function automatic void close_session(int s);
    stub.status[s].state = TCP_CLOSED;
    stub.status[s].close_pending = 1'b0;
    stub.spec_busy[s] = 1'b0;
    stub.in_flight[s] = 1'b0;
  endfunction

  task automatic test_events();
    int unsigned saturated;
    int session;
    evmodel.clear();
    evmodel_on = 1;

    $display("events: consumer stalled for 4000 cycles under events from every session");
    events.stalled = 1'b1;
    inject_random(4000, 60, NS);
    $display("events: %0d pending in the model", evmodel.pending());
    events.stalled = 1'b0;
    events.ready_percent = 40;
    inject_random(1500, 30, NS);
    drain_events();
    check_conservation("stall and drain");
    if (evmodel.pending() != 0) begin
      fail("events left in the model after the drain");
    end
    $display("events: %0d beats checked", evmodel.beats);
    check_refusal_counters("stall and drain");

    $display("events: counts saturate in every session with the consumer stalled");
    saturated = 0;
    foreach (events.saturated_of[c]) saturated -= events.saturated_of[c];
    events.stalled = 1'b1;
    inject_heavy(3000);
    $display("events: %0d pending in the model", evmodel.pending());
    events.stalled = 1'b0;
    events.ready_percent = 50;
    drain_events();
    foreach (events.saturated_of[c]) saturated += events.saturated_of[c];
    if (evmodel.pending() != 0) begin
      fail("events left in the model after the saturating drain");
    end
    if (saturated < NS / 2) begin
      fail($sformatf("only %0d of %0d sessions reached a count of 255", saturated, NS));
    end
    $display("events: %0d saturated beats, %0d beats checked", saturated, evmodel.beats);
    check_refusal_counters("saturation");

    // Forget the events that saturation merged away
    for (int i = 0; i < NS; i++) begin
      for (int c = 0; c < NUM_EVT_CODES; c++) begin
        stub.injected[i][c] = events.got[i][c];
      end
    end

    $display("events: life-cycle order with the consumer stalled");
    events.stalled = 1'b1;
    stub.inject(0, session_t'(31), EVT_CLOSED, 8'h0);
    wait_cycles(5);
    for (int s = 0; s < 4; s++) begin
      stub.inject(0, session_t'(s), EVT_RESET, 8'h1);
      stub.inject(1, session_t'(s), EVT_RETRANSMIT, 8'h0);
      stub.inject(2, session_t'(s), EVT_ARM_REFUSED, 8'h4);
      stub.inject(0, session_t'(s), EVT_ESTABLISHED, 8'h0);
      wait_cycles(1);
    end
    wait_cycles(5);
    events.log.delete();
    drain_events();
    for (int s = 0; s < 4; s++) begin
      evt_code_e order[$];
      foreach (events.log[i]) begin
        if (events.log[i].session == s) begin
          order.push_back(events.log[i].code);
        end
      end
      if (order.size() != 4 || order[0] != EVT_ESTABLISHED || order[1] != EVT_RETRANSMIT ||
          order[2] != EVT_ARM_REFUSED || order[3] != EVT_RESET) begin
        fail($sformatf("session %0d drained out of life-cycle order", s));
      end
    end

    $display("events: saturating count");
    events.stalled = 1'b1;
    stub.inject(0, session_t'(31), EVT_CLOSED, 8'h0);
    wait_cycles(5);
    for (int i = 0; i < 300; i++) begin
      stub.inject(i % 3, session_t'(3), EVT_RETRANSMIT, 8'h0);
    end
    wait_cycles(120);
    events.log.delete();
    drain_events();
    if (events.log.size() != 2 || events.log[1].count != 8'd255) begin
      fail("300 merged events did not saturate at 255");
    end

    $display("events: OPEN refused while a RESET waits behind earlier codes");
    session = 10;
    close_session(session);
    events.stalled = 1'b1;
    stub.inject(0, session_t'(session), EVT_ESTABLISHED, 8'h0);
    stub.inject(1, session_t'(session), EVT_RETRANSMIT, 8'h0);
    stub.inject(0, session_t'(session), EVT_RESET, 8'h1);
    wait_cycles(5);
    expect_write(sess_addr(session, SESS_CMD), CMD_VALUE_OPEN, RESP_SLVERR,
                 "OPEN with RESET pending");
    events.stalled = 1'b0;
    events.ready_percent = 100;
    while (!(vif.evt_valid && vif.evt.session == session && vif.evt.code == EVT_RETRANSMIT)) begin
      @(negedge clk);
    end
    events.stalled = 1'b1;
    expect_write(sess_addr(session, SESS_CMD), CMD_VALUE_OPEN, RESP_SLVERR,
                 "OPEN with RESET behind RETRANSMIT");

    $display("events: OPEN refused while CLOSED waits in the output register");
    session = 9;
    close_session(session);
    drain_events();
    events.stalled = 1'b1;
    stub.inject(0, session_t'(session), EVT_CLOSED, 8'h0);
    wait_cycles(5);
    if (!vif.evt_valid || vif.evt.session != session || vif.evt.code != EVT_CLOSED) begin
      fail("CLOSED is not held on the event port");
    end
    expect_write(sess_addr(session, SESS_CMD), CMD_VALUE_OPEN, RESP_SLVERR,
                 "OPEN with CLOSED on the event port");
    drain_events();
    expect_write(sess_addr(session, SESS_CMD), CMD_VALUE_OPEN, RESP_OKAY,
                 "OPEN after CLOSED was read");
    expect_write(sess_addr(10, SESS_CMD), CMD_VALUE_OPEN, RESP_OKAY, "OPEN after RESET was read");
    wait_cycles(stub.open_delay + 5);
    expect_write(sess_addr(session, SESS_CMD), CMD_VALUE_ABORT, RESP_OKAY,
                 "ABORT of the opened session");
    expect_write(sess_addr(10, SESS_CMD), CMD_VALUE_ABORT, RESP_OKAY,
                 "ABORT of the opened session");
    wait_cycles(stub.open_delay + 5);
    drain_events();
    if (evmodel.pending() != 0) begin
      fail("events left in the model at the end");
    end
    check_refusal_counters("end");
    for (int c = 0; c < NUM_EVT_CODES; c++) begin
      if (events.merged_of[c] == 0) begin
        fail($sformatf("no merged event of code %0d was delivered", c));
      end
    end
    evmodel_on = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset in mid-traffic

  task automatic first_cycle_access();
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit b_done;
    bit r_done;
    logic [1:0] bresp;
    logic [31:0] rdata;
    int unsigned guard;

    // Check that every ready is low until the first edge that sees the reset released
    if (vif.awready || vif.wready || vif.arready || vif.o_tready) begin
      fail("a ready is high before the first edge out of reset");
    end

    // Offer a write and a read in the first cycle after reset
    vif.awvalid = 1'b1;
    vif.awaddr = REG_IP_TTL;
    vif.wvalid = 1'b1;
    vif.wdata = 32'h0000_0033;
    vif.wstrb = 4'hF;
    vif.arvalid = 1'b1;
    vif.araddr = REG_ID;
    vif.bready = 1'b1;
    vif.rready = 1'b1;
    aw_done = 0;
    w_done = 0;
    ar_done = 0;
    b_done = 0;
    r_done = 0;
    bresp = 2'b11;
    rdata = '0;
    guard = 0;
    while (!(aw_done && w_done && ar_done && vif.bready == 0 && vif.rready == 0)) begin
      @(posedge clk);
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if (vif.arvalid && vif.arready) ar_done = 1;
      if (vif.bvalid && vif.bready) begin
        bresp  = vif.bresp;
        b_done = 1;
      end
      if (vif.rvalid && vif.rready) begin
        rdata  = vif.rdata;
        r_done = 1;
      end
      @(negedge clk);
      if (guard == 0) begin
        if (!vif.awready || !vif.wready || !vif.arready || !vif.o_tready) begin
          fail("a ready is still low in the first cycle out of reset");
        end
        ready_checks++;
      end
      if (b_done) vif.bready = 1'b0;
      if (r_done) vif.rready = 1'b0;
      if (aw_done) vif.awvalid = 1'b0;
      if (w_done) vif.wvalid = 1'b0;
      if (ar_done) vif.arvalid = 1'b0;
      if (++guard > 50) begin
        fail("access in the first cycle after reset did not complete");
        break;
      end
    end
    if (bresp != RESP_OKAY || rdata != ID_VALUE) begin
      fail($sformatf("first access after reset: bresp %0d, ID %08h", bresp, rdata));
    end

    // Check the ID against block "YL" release 1.0
    if (rdata[31:16] != 16'h594C || rdata[15:8] != 8'd1 || rdata[7:0] != 8'd0) begin
      fail($sformatf("ID %08h is not block 0x594C release 1.0", rdata));
    end
    regs.global_word[REG_IP_TTL/4] = 32'h33;
    expect_read(REG_IP_TTL, 32'h33, 32'hFFFF_FFFF, "write in the first cycle after reset");
  endtask

  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      int unsigned when;
      when = rnd(200, 1500);
      $display("reset: round %0d, traffic for %0d cycles", round, when);
      for (int s = 0; s < NS; s++) begin
        set_conditions(s, random_conditions(1));
      end
      stub.ready_percent = 70;
      egress.ready_percent = 70;
      events.ready_percent = 50;
      traffic_mode = 1;
      fork
        begin
          fork
            forever begin
              order_packet p;
              p = make_packet(rnd(0, 7), 1);
              orders.send(p);
            end
            send_frames(1000, 1460, 80);
            forever register_access();
            inject_random(100000, 20, NS);
          join_any
        end
        wait_cycles(when);
      join_any
      disable fork;
      traffic_mode = 0;

      apply_reset(rnd(1, 4));
      $display("reset: released after %0d checked cycles in reset", reset_checks);
      first_cycle_access();

      $display("reset: registers back to their reset values");
      for (int w = 0; w <= 10; w++) begin
        expect_read(16'(4 * w), regs.global_word[w], w == 1 ? 32'h0 : 32'hFFFF_FFFF,
                    "value after reset");
      end
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        expect_read(REG_CNT_BASE + 16'(4 * i), 32'h0, 32'hFFFF_FFFF, "counter after reset");
      end
      for (int r = 0; r < NUM_ARM_REFUSALS; r++) begin
        expect_read(REG_REFUSED_BASE + 16'(4 * r), 32'h0, 32'hFFFF_FFFF,
                    "refusal counter after reset");
      end
      regs.check_outputs();

      $display("reset: traffic after reset");
      run_epoch(100 + round, 30, 0);
      send_frames(20, 1460, 80);
      wait_egress_idle();
      check_egress_done("after reset");
    end
    if (reset_checks == 0 || ready_checks != 3) begin
      fail("no cycle was checked in reset, or the readies after release were not checked");
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Order path rate

  // Send packets back to back with tready high and compare the beats taken per cycle with 1.0
  task automatic rate_burst(string label, int session_list[$], int min_len, int max_len,
                            int unsigned count, bit in_turn, int bank_free, int rec_free);
    order_packet list[$];
    int unsigned beats;
    int unsigned span;
    int unsigned before_reset[NS];

    foreach (session_list[i]) begin
      conditions_t c;
      c = random_conditions(1);
      c.mss = 1460;
      c.bank_free = bank_free;
      c.rec_free = rec_free;
      set_conditions(session_list[i], c);
    end
    for (int s = 0; s < NS; s++) begin
      before_reset[s] = events.got[s][EVT_RESET];
    end
    stub.ready_percent  = 100;
    orders.gap_percent  = 0;
    orders.stall_cycles = 0;
    stub.commits.delete();
    stub.beats.delete();
    ingress.packets.delete();

    // Build the burst
    beats = 0;
    for (int i = 0; i < int'(count); i++) begin
      order_packet p;
      int len;
      p = new();
      if (in_turn) begin
        p.session = session_t'(session_list[i%session_list.size()]);
      end else begin
        p.session = session_t'(session_list[rnd(0, session_list.size()-1)]);
      end
      len = rnd(min_len, max_len);
      for (int b = 0; b < len; b++) begin
        p.data.push_back(8'($urandom));
      end
      beats += p.beats();
      list.push_back(p);
      ingress.packets.push_back(p);
    end

    // Send it and measure
    foreach (list[i]) begin
      orders.send(list[i]);
    end
    span = list[$].last_at - list[0].first_at + 1;
    wait_ingress_idle();
    $display("rate: %s, %0d packets, %0d beats in %0d cycles, %.3f beats a cycle, %0d commits",
             label, count, beats, span, real'(beats) / real'(span), stub.commits.size());
    if (span != beats) begin
      fail($sformatf("%s: %0d beats took %0d cycles", label, beats, span));
    end

    // Check every decision against the model
    ingress.evaluate(stub.kill_count);
    check_ingress(label, before_reset);
  endtask

  task automatic test_ingress_rate();
    events.stalled = 1'b0;

    // Room for every packet
    rate_burst("one session, 64 bytes", '{5}, 64, 64, 24, 1, 4096, 32);
    rate_burst("one session, one beat", '{5}, 1, 8, 30, 1, 4096, 32);
    rate_burst("one session, 1 to 40 bytes", '{6}, 1, 40, 30, 1, 4096, 32);
    rate_burst("two sessions in turn, one beat", '{3, 17}, 1, 8, 40, 1, 4096, 32);
    rate_burst("two sessions in turn, 64 bytes", '{3, 17}, 64, 64, 40, 1, 4096, 32);
    rate_burst("three sessions at random, 1 to 24 bytes", '{0, 1, 31}, 1, 24, 60, 0, 4096, 32);
    rate_burst("one session, full MSS", '{8}, 1460, 1460, 2, 1, 4096, 32);

    // Room runs out inside the burst, drops are taken at full rate as well
    rate_burst("one session, bytes run out", '{9}, 8, 8, 20, 1, 1460 + 44, 32);
    rate_burst("one session, records run out", '{10}, 1, 8, 20, 1, 4096, 5);
    rate_burst("two sessions in turn, room runs out", '{11, 12}, 1, 16, 40, 1, 1460 + 60, 9);
    rate_burst("two sessions at random, room runs out", '{13, 14}, 1, 24, 60, 0, 1460 + 90, 12);
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    $display("tb_host: test %s, seed %0d", test, seed);

    // Assert reset with an edge so the asynchronous reset takes effect at once
    vif.rst_n = 1'b1;
    clear_inputs();
    #1 vif.rst_n = 1'b0;
    stub = new(vif);
    axil = new(vif, stub);
    regs = new(vif, stub);
    events = new(vif);
    orders = new(vif);
    ingress = new();
    payload = new(vif);
    egress = new(vif);
    evmodel = new();
    for (int s = 0; s < NS; s++) begin
      for (int r = 0; r < 4; r++) drop_total[s][r] = 0;
      reset_total[s] = 0;
    end

    repeat (5) @(negedge clk);
    vif.rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test == "registers" || test == "all") test_registers();
    if (test == "ingress" || test == "all") test_ingress();
    if (test == "egress" || test == "all") test_egress();
    if (test == "ingress_mss" || test == "all") test_ingress_mss();
    if (test == "ingress_rate" || test == "all") test_ingress_rate();
    if (test == "egress_early" || test == "all") test_egress_early();
    if (test == "events" || test == "all") test_events();
    if (test == "reset" || test == "all") test_reset();

    wait_cycles(20);
    events.report_covers();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("tb_host: %0d cycles", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
