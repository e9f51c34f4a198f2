// Directed and random tests of the speculative path

// Find and remove one ARM_REFUSED event
task automatic expect_event(int s, refuse_e reason);
  idle(6);
  foreach (evt_log[i]) begin
    if (evt_log[i].code == EVT_ARM_REFUSED && int'(evt_log[i].session) == s &&
        evt_log[i].reason == 8'(reason)) begin
      evt_log.delete(i);
      evt_cycle.delete(i);
      return;
    end
  end
  fail($sformatf("no ARM_REFUSED event for session %0d with %s", s, reason.name()));
endtask

task automatic expect_no_events();
  idle(6);
  if (evt_log.size() != 0) begin
    fail($sformatf("%0d unexpected events, first reason %0d", evt_log.size(), evt_log[0].reason));
    evt_log.delete();
    evt_cycle.delete();
  end
endtask

// Frame geometry the testbench expects
function automatic int payload_byte(int s);
  return sess_cfg[s].vlan_en ? 58 : 54;
endfunction

function automatic int last_word(int s, int t);
  return (payload_byte(s) + tpls[t].len - 1) / 8;
endfunction

function automatic int first_word(int s, int t, int f);
  return (payload_byte(s) + tpls[t].off[f]) / 8;
endfunction

task automatic wait_cycle(int target);
  while (cyc < target) @(negedge clk);
  if (cyc != target) fail($sformatf("missed cycle %0d", target));
endtask

int tb_start;

task automatic wait_start();
  int waited = 0;
  while (!tx_start) begin
    @(negedge clk);
    if (++waited > 200) begin
      fail("frame never started");
      return;
    end
  end
  tb_start = cyc;
endtask

task automatic advance(int s, int t);
  status[s].commit_tail += tpls[t].len;
  status[s].snd_nxt += tpls[t].len;
endtask

task automatic fixed_template(int t, int len, int o0, int w0, int o1, int w1);
  int off[4] = '{o0, o1, 0, 0};
  int wid[4] = '{w0, w1, 0, 0};
  bit used[4] = '{w0 != 0, w1 != 0, 1'b0, 1'b0};
  load_template(t, len, off, wid, used, 1'b1);
endtask

// Template store, stored sums and SLVERR rules
task automatic test_tpl();
  int          off[4] = '{0, 0, 0, 0};
  int          wid[4] = '{0, 0, 0, 0};
  bit          used[4] = '{0, 0, 0, 0};
  logic [31:0] word;
  $display("[tb] template sums on odd, short and full lengths");
  foreach (tpls[t]) tpls[t] = '{default: '0};
  random_template(0, 37);
  random_template(1, 3);
  random_template(2, 256);
  random_template(3, 2 * 17);
  for (int t = 0; t < 4; t++) send_frame(t * 3, t);

  $display("[tb] VALID refused for bad layouts");
  tpl_write(13'(32 * 5), 32'd2, 1'b0);
  tpl_write(13'(32 * 5 + 8'h14), 32'd1, 1'b1);
  tpl_write(13'(32 * 5), 32'd10, 1'b0);
  tpl_write(13'(32 * 5 + 4), field_word(7, 2, 1), 1'b0);
  tpl_write(13'(32 * 5 + 8'h14), 32'd1, 1'b1);
  tpl_write(13'(32 * 5 + 4), field_word(6, 2, 1), 1'b0);
  tpl_write(13'(32 * 5 + 8), field_word(7, 1, 1), 1'b0);
  tpl_write(13'(32 * 5 + 8'h14), 32'd1, 1'b1);
  tpl_write(13'(32 * 5 + 8), field_word(0, 0, 1), 1'b0);
  tpl_write(13'(32 * 5 + 8'h14), 32'd1, 1'b1);
  tpl_write(13'(32 * 5 + 8), field_word(0, 9, 1), 1'b0);
  tpl_write(13'(32 * 5 + 8'h14), 32'd1, 1'b1);
  tpl_write(13'(32 * 5 + 8'h18), 32'd1, 1'b1);
  tpl_write(13'(32 * 5 + 8'h1C), 32'd1, 1'b1);
  arm(0, 5, 1'b0, REFUSE_TEMPLATE);
  expect_event(0, REFUSE_TEMPLATE);
  tpl_write(13'(32 * 5 + 8), field_word(0, 5, 1), 1'b0);
  tpl_write(13'(32 * 5 + 8'h14), 32'd1, 1'b0);
  tpl_write(13'(32 * 5 + 8), field_word(2, 5, 1), 1'b1);

  $display("[tb] writes to the armed template refused");
  arm(1, 0, 1'b1, REFUSE_NONE);
  idle(3);
  tpl_write(13'h1000 + 13'(256 * 0 + 4), 32'h1234_5678, 1'b1);
  tpl_write(13'(32 * 0 + 8'h14), 32'd0, 1'b1);
  tpl_write(13'h1000 + 13'(256 * 1), 32'h0, 1'b0);
  tpls[1].data[0:3] = '{0, 0, 0, 0};
  request(STRAT_CANCEL, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
  idle(3);

  $display("[tb] payload rewrite of a valid template");
  for (int b = 0; b < 4; b++) tpls[0].data[32+b] = 8'($urandom);
  for (int b = 0; b < 4; b++) word[8*b+:8] = tpls[0].data[32+b];
  tpl_write(13'h1000 + 13'(32), word, 1'b0);
  send_frame(1, 0);
  send_frame(2, 1);
  expect_no_events();
endtask

// Every arm refusal, in order, with its event
task automatic test_refuse();
  int s = 4;
  random_template(0, 100);
  random_template(1, 40);
  tpl_write(13'(32 * 2 + 8'h14), 32'd0, 1'b0);

  $display("[tb] requests with nothing armed");
  request(STRAT_BIND, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ARMED);
  request(STRAT_COMMIT, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ARMED);
  request(STRAT_CANCEL, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ARMED);

  $display("[tb] refusal reasons");
  arm(s, 0, 1'b1, REFUSE_NONE);
  arm(s + 1, 1, 1'b0, REFUSE_SPEC_BUSY);
  request(STRAT_CANCEL, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
  expect_event(s + 1, REFUSE_SPEC_BUSY);

  status[s].state = TCP_CLOSE_WAIT;
  rtx_busy[s] = 1'b1;
  arm(s, 0, 1'b0, REFUSE_NOT_ESTAB);
  expect_event(s, REFUSE_NOT_ESTAB);
  status[s].state = TCP_ESTABLISHED;
  status[s].close_pending = 1'b1;
  arm(s, 0, 1'b0, REFUSE_CLOSE_PEND);
  expect_event(s, REFUSE_CLOSE_PEND);
  status[s].close_pending = 1'b0;
  ing_open[s] = 1'b1;
  arm(s, 0, 1'b0, REFUSE_INGRESS_OPEN);
  expect_event(s, REFUSE_INGRESS_OPEN);
  ing_open[s] = 1'b0;

  // An order packet whose first beat is taken in the check cycle
  arm(s, 0, 1'b0, REFUSE_INGRESS_OPEN);
  ing_claim  = '{valid: 1'b1, session: session_t'(s)};
  @(negedge clk);
  ing_claim  = '0;
  expect_event(s, REFUSE_INGRESS_OPEN);

  status[s].commit_tail = status[s].snd_nxt + 10;
  arm(s, 0, 1'b0, REFUSE_UNSENT);
  expect_event(s, REFUSE_UNSENT);
  status[s].commit_tail = status[s].snd_nxt;
  unsent_valid[s] = 1'b1;
  arm(s, 0, 1'b0, REFUSE_UNSENT);
  expect_event(s, REFUSE_UNSENT);
  unsent_valid[s] = 1'b0;
  arm(s, 0, 1'b0, REFUSE_RETRANSMIT);
  expect_event(s, REFUSE_RETRANSMIT);
  rtx_busy[s] = 1'b0;
  arm(s, 2, 1'b0, REFUSE_TEMPLATE);
  expect_event(s, REFUSE_TEMPLATE);
  status[s].eff_mss = 16'd99;
  arm(s, 0, 1'b0, REFUSE_TEMPLATE);
  expect_event(s, REFUSE_TEMPLATE);
  status[s].eff_mss = 16'd100;

  // Window exactly the template length, then one byte short, across the wrap
  status[s].snd_una = 32'hFFFF_FFC0;
  status[s].snd_nxt = 32'h0000_0010;
  status[s].commit_tail = 32'h0000_0010;
  status[s].snd_wnd = 32'd80 + 32'd100;
  send_frame(s, 0);
  status[s].snd_wnd = 32'd80 + 32'd100 + 32'd99;
  arm(s, 0, 1'b0, REFUSE_WINDOW);
  expect_event(s, REFUSE_WINDOW);
  status[s].snd_wnd = 32'd0;
  arm(s, 0, 1'b0, REFUSE_WINDOW);
  expect_event(s, REFUSE_WINDOW);
  status[s].snd_wnd = 32'd65535;
  bank_free[s] = 13'd99;
  arm(s, 0, 1'b0, REFUSE_ROOM);
  expect_event(s, REFUSE_ROOM);
  bank_free[s] = 13'd100;
  rec_free[s] = '0;
  arm(s, 0, 1'b0, REFUSE_ROOM);
  expect_event(s, REFUSE_ROOM);
  rec_free[s] = 6'd1;
  send_frame(s, 0);

  $display("[tb] bind, commit and cancel refusals");
  arm(s, 1, 1'b1, REFUSE_NONE);
  for (int f = 0; f < 4; f++) begin
    if (!tpls[1].used[f]) request(STRAT_BIND, 0, 0, f, '0, 1'b0, REFUSE_BAD_FIELD);
  end
  bind_all();
  status[s].state = TCP_CLOSE_WAIT;
  request(STRAT_COMMIT, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ESTAB);
  status[s].state = TCP_ESTABLISHED;
  hold_port = 1;
  request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
  request(STRAT_COMMIT, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ARMED);
  hold_port = 0;
  wait_end();
  advance(s, 1);

  $display("[tb] COMMIT in the cycle after the ARM starts the frame at r + 4");
  arm(s, 1, 1'b1, REFUSE_NONE);
  request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
  bind_all();
  wait_end();
  if (start_cycle != fr.arm_cycle + 4) fail($sformatf("start at r + %0d", start_cycle - fr.arm_cycle));
  advance(s, 1);
  expect_no_events();
endtask

// Random frames over every session and template shape
task automatic test_frame();
  for (int t = 0; t < 8; t++) random_template(t, $urandom_range(3, 256));
  for (int i = 0; i < 40; i++) begin
    int s = $urandom_range(0, NS - 1);
    int t = $urandom_range(0, 7);
    send_frame(s, t, $urandom_range(0, 2));
    if (i % 10 == 9) random_template($urandom_range(0, 7), $urandom_range(3, 256));
  end
  expect_no_events();
endtask

// Fixup results of zero, odd lengths and offsets, checksum of 0x0000
task automatic test_fixup();
  int          s;
  logic [15:0] base;
  logic [15:0] want;
  longint unsigned acc;
  int          layouts[6][5] = '{'{20, 4, 2, 9, 3}, '{21, 5, 2, 10, 4}, '{11, 1, 8, 0, 0},
                                 '{12, 0, 8, 9, 1}, '{3, 0, 1, 0, 0}, '{64, 30, 7, 41, 8}};
  $display("[tb] fixup reaching zero");
  for (int i = 0; i < 6; i++) begin
    for (int rep = 0; rep < 2; rep++) begin
      s = (i * 2 + rep) % NS;
      fixed_template(0, layouts[i][0], layouts[i][1], layouts[i][2], layouts[i][3],
                     layouts[i][4]);
      arm(s, 0, 1'b1, REFUSE_NONE);

      // Bind field 1 at random, then pick field 0 so that the fixup comes to zero
      if (tpls[0].used[1]) request(STRAT_BIND, 0, 0, 1, {$urandom, $urandom}, 1'b1, REFUSE_NONE);
      begin
        byte unsigned image[256];
        image = tpls[0].data;
        for (int f = 1; f < 2; f++) begin
          if (tpls[0].used[f]) begin
            for (int j = 0; j < tpls[0].wid[f]; j++) begin
              image[tpls[0].off[f]+j] = fr.value[f][8*(tpls[0].wid[f]-1-j)+:8];
            end
          end
        end
        for (int j = 0; j < tpls[0].wid[0]; j++) image[tpls[0].off[0]+j] = 0;
        image[tpls[0].len-2] = 0;
        image[tpls[0].len-1] = 0;

        // Field 0 carries S - rest, the fixup then has nothing left to make up
        want = ~fold(sum_bytes(image, 0, tpls[0].len) + longint'(~tpl_sum(0) & 16'hFFFF));
        fr.zero_fixup = tpls[0].wid[0] >= 2;
        begin
          logic [63:0] value = '0;
          int last = tpls[0].off[0] + tpls[0].wid[0] - 1;
          if (last % 2 == 1) value[15:0] = want;
          else value[15:0] = {want[7:0], want[15:8]};
          request(STRAT_BIND, 0, 0, 0, value, 1'b1, REFUSE_NONE);
        end
      end
      while (cyc < fr.arm_cycle + 3) @(negedge clk);
      request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
      wait_end();
      advance(s, 0);
      idle(2);
    end
  end

  $display("[tb] all-zero payload");
  begin
    int off[4] = '{2, 6, 0, 0};
    int wid[4] = '{4, 2, 0, 0};
    bit used[4] = '{1, 1, 0, 0};
    for (int j = 0; j < 256; j++) tpls[1].data[j] = 0;
    load_template(1, 16, off, wid, used, 1'b0);
    send_frame(3, 1);
    send_frame(4, 1);

    // Base of zero less a value of all ones, the adder's positive zero
    wid = '{8, 0, 0, 0};
    off = '{0, 0, 0, 0};
    used = '{1, 0, 0, 0};
    load_template(3, 12, off, wid, used, 1'b0);
    arm(5, 3, 1'b1, REFUSE_NONE);
    fr.zero_fixup = 1;
    request(STRAT_BIND, 0, 0, 0, '1, 1'b1, REFUSE_NONE);
    while (cyc < fr.arm_cycle + 3) @(negedge clk);
    request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
    wait_end();
    advance(5, 3);
  end

  $display("[tb] TCP checksum of 0x0000");
  for (int v = 0; v < 2; v++) begin
    int off[4] = '{0, 0, 0, 0};
    int wid[4] = '{2, 0, 0, 0};
    bit used[4] = '{1, 0, 0, 0};
    sess_cfg_t sc;
    s  = v == 0 ? 6 : 7;
    sc = sess_cfg[s];
    for (int j = 0; j < 24; j++) tpls[2].data[j] = 8'($urandom);
    tpls[2].data[4] = 0;
    tpls[2].data[5] = 0;
    acc = longint'(sc.local_ip[31:16]) + sc.local_ip[15:0] + sc.remote_ip[31:16] +
        sc.remote_ip[15:0] + 6 + 24 + 20 + sc.local_port + sc.remote_port +
        status[s].commit_tail[31:16] + status[s].commit_tail[15:0] + status[s].rcv_nxt[31:16] +
        status[s].rcv_nxt[15:0] + 16'h5018 + cfg.rcv_wnd + sum_bytes(tpls[2].data, 0, 24);
    want = ~fold(acc);
    tpls[2].data[4] = want[15:8];
    tpls[2].data[5] = want[7:0];
    load_template(2, 24, off, wid, used, 1'b0);
    send_frame(s, 2);
  end
  expect_no_events();
endtask

// Bind straight into the presented word, too late, unbound field
task automatic test_late();
  int          s;
  int          fw;
  logic [63:0] value;
  $display("[tb] bind in the cycle its word is presented");
  for (int i = 0; i < 16; i++) begin
    s = i % NS;
    fixed_template(0, $urandom_range(24, 60), $urandom_range(0, 3), $urandom_range(1, 8),
                   14, $urandom_range(1, 8));
    arm(s, 0, 1'b1, REFUSE_NONE);
    request(STRAT_BIND, 0, 0, 1, {$urandom, $urandom}, 1'b1, REFUSE_NONE);
    while (cyc < fr.arm_cycle + 3) @(negedge clk);
    request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
    wait_start();
    fw = first_word(s, 0, 0);
    if (i % 2 == 1) begin
      // An early value, replaced in the last cycle allowed
      request(STRAT_BIND, 0, 0, 0, {$urandom, $urandom}, 1'b1, REFUSE_NONE);
    end
    wait_cycle(tb_start + fw);
    value = {$urandom, $urandom};
    request(STRAT_BIND, 0, 0, 0, value, 1'b1, REFUSE_NONE);
    request(STRAT_BIND, 0, 0, 0, ~value, 1'b0, REFUSE_TOO_LATE);
    wait_end();
    advance(s, 0);
  end

  $display("[tb] field and fixup in one word");
  for (int i = 0; i < 8; i++) begin
    s = 3 * i % NS;
    fixed_template(0, 10 + (i % 2), 4, 4 + (i % 2), 0, 0);
    arm(s, 0, 1'b1, REFUSE_NONE);
    while (cyc < fr.arm_cycle + 3) @(negedge clk);
    request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
    wait_start();
    wait_cycle(tb_start + first_word(s, 0, 0));
    request(STRAT_BIND, 0, 0, 0, {$urandom, $urandom}, 1'b1, REFUSE_NONE);
    wait_end();
    advance(s, 0);
  end

  $display("[tb] unbound field ends the frame");
  fixed_template(0, 48, 3, 4, 30, 2);
  for (int i = 0; i < 2; i++) begin
    int commits_before;
    s = 10 + i;
    arm(s, 0, 1'b1, REFUSE_NONE);
    request(STRAT_BIND, 0, 0, 0, {$urandom, $urandom}, 1'b1, REFUSE_NONE);
    while (cyc < fr.arm_cycle + 3) @(negedge clk);
    request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
    commits_before = commit_count;
    wait_start();
    fw = first_word(s, 0, 1);
    wait_cycle(tb_start + fw);
    #1;
    if (!mac_abort) fail("no abort in the cycle the unbound field's word is presented");
    @(negedge clk);
    request(STRAT_BIND, 0, 0, 1, '0, 1'b0, REFUSE_NOT_ARMED);
    idle(4);
    if (commit_count != commits_before) fail("aborted frame committed");
    expect_event(s, REFUSE_TOO_LATE);
    request(STRAT_COMMIT, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ARMED);
  end
  expect_no_events();
endtask

// CANCEL in each phase of the frame
task automatic test_cancel();
  int s = 9;
  int commits_before;
  random_template(0, 90);
  for (int phase = 0; phase < 6; phase++) begin
    $display("[tb] cancel phase %0d", phase);
    arm(s, 0, 1'b1, REFUSE_NONE);
    bind_all();
    commits_before = commit_count;
    while (cyc < fr.arm_cycle + 3) @(negedge clk);
    case (phase)
      0: begin
        request(STRAT_CANCEL, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        idle(2);
        if (spec_busy != '0 || spec_sched.reserve || spec_sched.armed) fail("still armed");
      end
      1: begin
        hold_port = 1;
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        idle(3);
        if (!spec_sched.go) fail("go low while committed");
        strat_valid            = 1'b1;
        strat_req.op           = STRAT_CANCEL;
        rsp_q.push_back('{due: cyc + 3, op: STRAT_CANCEL, accepted: 1'b1, reason: REFUSE_NONE});
        #1;
        if (spec_sched.go) fail("go high in the cancel cycle");
        @(negedge clk);
        strat_valid  = 1'b0;
        hold_port = 0;
        idle(4);
        if (start_count != 0 && tx_start) fail("cancelled frame started");
      end
      2: begin
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        wait_start();
        request(STRAT_CANCEL, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        idle(3);
      end
      3: begin
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        wait_start();
        wait_cycle(tb_start + 5);
        request(STRAT_CANCEL, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        idle(3);
      end
      4: begin
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        wait_start();
        wait_cycle(tb_start + last_word(s, 0) + 1);
        request(STRAT_CANCEL, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        idle(3);
      end
      default: begin
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        wait_start();
        wait_cycle(tb_start + last_word(s, 0) + 2);
        request(STRAT_CANCEL, 0, 0, 0, '0, 1'b0, REFUSE_TOO_LATE);
        idle(3);
        advance(s, 0);
      end
    endcase
    if (commit_count != commits_before + (phase == 5 ? 1 : 0)) fail("commit count after cancel");
    if (spec_busy != '0) fail("spec_busy after the frame");
    request(STRAT_CANCEL, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ARMED);
    idle(4);
  end
  expect_no_events();
endtask

// Reservation from r + 2 and its lapse
task automatic test_resv();
  int s = 12;
  int ticks;
  random_template(0, 50);
  for (int limit = 0; limit < 4; limit++) begin
    $display("[tb] reservation limit %0d", limit);
    cfg.resv_limit = 16'(limit);
    arm(s, 0, 1'b1, REFUSE_NONE);
    ticks = 0;
    wait_cycle(fr.arm_cycle + 2);
    #1;
    if (!spec_sched.reserve || !spec_sched.armed || !spec_busy[s]) fail("no reservation at r + 2");
    @(negedge clk);
    #1;
    if (!spec_sched.reserve) fail("no reservation at r + 3");
    @(negedge clk);
    for (int i = 0; i < 40; i++) begin
      #1;
      if (spec_sched.reserve != (ticks < limit)) begin
        fail($sformatf("reserve %0d after %0d ticks, limit %0d", spec_sched.reserve, ticks, limit));
      end
      if (!spec_sched.armed) fail("lapse disarmed the frame");
      tick = (i % 7 == 3);
      if (tick) ticks++;
      @(negedge clk);
      tick = 1'b0;
    end
    bind_all();
    request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
    wait_end();
    advance(s, 0);
  end
  cfg.resv_limit = 16'd1000;
  expect_no_events();
endtask

// Kill and CLOSE of the armed session in each phase
task automatic kill_now(int s, bit close);
  if (close) begin
    cmd  = '{valid: 1'b1, op: CMD_CLOSE, session: session_t'(s)};
  end else begin
    kill  = '{valid: 1'b1, session: session_t'(s)};
    status[s].state = TCP_CLOSED;
  end
  @(negedge clk);
  cmd   = '0;
  kill  = '0;
endtask

task automatic reopen(int s);
  status[s] = '0;
  status[s].state = TCP_ESTABLISHED;
  status[s].snd_una = $urandom;
  status[s].snd_nxt = status[s].snd_una;
  status[s].commit_tail = status[s].snd_una;
  status[s].rcv_nxt = $urandom;
  status[s].snd_wnd = 32'd65535;
  status[s].eff_mss = 16'd1460;
  cmd  = '{valid: 1'b1, op: CMD_OPEN, session: session_t'(s)};
  @(negedge clk);
  cmd  = '0;
  while (!hdr_valid[s]) @(negedge clk);
endtask

task automatic test_disarm();
  int s;
  int commits_before;
  int disarms;
  int aborts;
  random_template(0, 70);
  for (int phase = 0; phase < 9; phase++) begin
    bit close = phase == 1 || phase == 6;
    bit completes = phase == 5 || phase == 6 || phase == 8;
    s = 20 + phase;
    $display("[tb] %s in phase %0d", close ? "CLOSE" : "kill", phase);
    arm(s, 0, 1'b1, REFUSE_NONE);
    bind_all();
    commits_before  = commit_count;
    disarms = disarm_count;
    aborts = abort_count;
    while (cyc < fr.arm_cycle + 3) @(negedge clk);
    case (phase)
      0, 1: kill_now(s, close);
      2: begin
        hold_port = 1;
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        idle(2);
        kill_now(s, 0);
        hold_port = 0;
      end
      3: begin
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        wait_start();
        kill_now(s, 0);
      end
      4: begin
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        wait_start();
        wait_cycle(tb_start + 7);
        kill_now(s, 0);
      end
      // Kill one cycle before, at and one cycle after the commit point
      5, 7, 8: begin
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        wait_start();
        wait_cycle(tb_start + last_word(s, 0) + (phase == 7 ? 1 : phase == 8 ? 3 : 2));
        kill_now(s, 0);
      end
      default: begin
        request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
        wait_start();
        wait_cycle(tb_start + 4);
        kill_now(s, 1);
        wait_end();
      end
    endcase
    idle(4);
    if (completes) begin
      if (disarm_count != disarms) fail("disarm reported for a completed frame");
      if (abort_count != aborts) fail("completed frame aborted");
      if (commit_count != commits_before + 1) fail("completed frame not committed");
      if (fr.live) fail("completed frame still live");
    end else begin
      if (disarm_count != disarms + 1) fail("no disarm pulse");
      if (commit_count != commits_before) fail("disarmed frame committed");
      if (phase == 7 && abort_count != aborts + 1) fail("frame not aborted one cycle before its commit point");
      expect_event(s, close ? REFUSE_CLOSE_PEND : REFUSE_NOT_ESTAB);
    end
    if (spec_busy != '0) fail("spec_busy after disarm");
    request(STRAT_COMMIT, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ARMED);
    idle(3);
    reopen(s);
  end

  $display("[tb] COMMIT in the kill cycle");
  s = 30;
  arm(s, 0, 1'b1, REFUSE_NONE);
  bind_all();
  while (cyc < fr.arm_cycle + 3) @(negedge clk);
  kill  = '{valid: 1'b1, session: session_t'(s)};
  status[s].state = TCP_CLOSED;
  request(STRAT_COMMIT, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ESTAB);
  kill  = '0;
  expect_event(s, REFUSE_NOT_ESTAB);
  reopen(s);
  expect_no_events();
endtask

// A kill while ARMs of another session are refused in every cycle
task automatic test_disarm_flood();
  int a = 12;
  int b = 13;
  int kill_cycle;
  int refusals;
  int last_refusal;
  random_template(0, 70);
  idle(6);
  evt_log.delete();
  evt_cycle.delete();
  status[b].state = TCP_CLOSED;
  arm(a, 0, 1'b1, REFUSE_NONE);
  bind_all();
  kill_cycle = -1;
  for (int i = 0; i < 40; i++) begin
    if (i == 20) begin
      kill = '{valid: 1'b1, session: session_t'(a)};
      status[a].state = TCP_CLOSED;
      kill_cycle = cyc;
    end
    arm(b, 0, 1'b0, (i < 20) ? REFUSE_SPEC_BUSY : REFUSE_NOT_ESTAB);
    kill = '0;
  end
  idle(8);

  // Check the disarm report against the strat_disarm pulse, then every refusal in order
  refusals = 0;
  last_refusal = -1;
  foreach (evt_log[i]) begin
    if (int'(evt_log[i].session) == a) begin
      if (evt_log[i].reason != 8'(REFUSE_NOT_ESTAB)) fail("disarm reported with the wrong reason");
      if (evt_cycle[i] != disarm_cycle) begin
        fail($sformatf("disarm reported at cycle %0d, strat_disarm at %0d", evt_cycle[i],
                       disarm_cycle));
      end
      $display("[tb] kill at cycle %0d, disarm reported at cycle %0d with %0d refusals around it",
               kill_cycle, evt_cycle[i], refusals);
    end else begin
      if (evt_log[i].reason != 8'((refusals < 20) ? REFUSE_SPEC_BUSY : REFUSE_NOT_ESTAB)) begin
        fail($sformatf("refusal %0d has reason %0d", refusals, evt_log[i].reason));
      end
      if (last_refusal >= 0 && evt_cycle[i] > last_refusal + 2) fail("refusal events spread out");
      last_refusal = evt_cycle[i];
      refusals++;
    end
  end
  if (refusals != 40) fail($sformatf("%0d refusal events for 40 refused ARMs", refusals));
  if (evt_log.size() != 41) fail($sformatf("%0d events, expected 41", evt_log.size()));
  evt_log.delete();
  evt_cycle.delete();
  reopen(a);
  reopen(b);
  expect_no_events();
endtask

// Reset in mid-frame, quiet outputs in reset, a request in the first cycle after
task automatic test_reset();
  int s;
  random_template(0, 120);
  for (int i = 0; i < 3; i++) begin
    s = 2 * i + 1;
    $display("[tb] reset %0d cycles into the frame", 4 + 5 * i);
    arm(s, 0, 1'b1, REFUSE_NONE);
    bind_all();
    request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
    wait_start();
    wait_cycle(tb_start + 4 + 5 * i);
    rst_n = 1'b0;
    rsp_q.delete();
    evt_log.delete();
    fr.live  = 0;
    in_frame = 0;
    port_busy = 0;
    cap_on   = 0;
    tx_start = 1'b0;
    tx_start_spec = 1'b0;
    tx_end   = '0;
    spec_on_wire = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (strat_ready || strat_rsp_valid || tx_word_valid || mac_abort || cap_wr.valid ||
          spec_commit.valid || spec_busy != '0 || spec_sched.go || spec_sched.reserve ||
          spec_sched.armed || tpl_rsp.valid || evt.valid || strat_disarm || hdr_valid != '0 ||
          late_merge.mask != '0) begin
        fail("output active in reset");
      end
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (!strat_ready) fail("strat_ready low in the first cycle after reset");
    request(STRAT_BIND, 0, 0, 0, '0, 1'b0, REFUSE_NOT_ARMED);
    arm(s, 0, 1'b0, REFUSE_TEMPLATE);
    expect_event(s, REFUSE_TEMPLATE);
    setup_sessions();
    random_template(0, 120);
    send_frame(s, 0);
  end
  expect_no_events();
endtask

task automatic run_test(string name);
  case (name)
    "tpl":    test_tpl();
    "refuse": test_refuse();
    "frame":  test_frame();
    "fixup":  test_fixup();
    "late":   test_late();
    "cancel": test_cancel();
    "resv":   test_resv();
    "disarm": test_disarm();
    "disarm_flood": test_disarm_flood();
    "reset":  test_reset();
    default:  fail($sformatf("unknown test %s", name));
  endcase
endtask
