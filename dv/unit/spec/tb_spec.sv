// Speculative path unit testbench

module tb_spec;
  import yl_pkg::*;

  localparam int NS = NUM_SESSIONS;
  localparam time ClockPeriod = 10ns;
  localparam int TimeLimit = 400_000;

  logic clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  // DUT inputs
  logic              rst_n;
  logic              tick;
  global_cfg_t       cfg;
  sess_cfg_t         sess_cfg     [NS];
  cmd_t              cmd;
  sess_status_t      status       [NS];
  logic              strat_valid;
  strat_req_t        strat_req;
  tpl_wr_t           tpl_wr;
  kill_t             kill;
  kill_t             ing_claim;
  logic     [NS-1:0] ing_open;
  logic     [NS-1:0] rtx_busy;
  logic     [NS-1:0] unsent_valid;
  logic [FREE_W-1:0] bank_free    [NS];
  logic [RECORD_W:0] rec_free     [NS];
  logic              tx_start;
  logic              tx_start_spec;
  tx_end_t           tx_end;
  logic              spec_on_wire;

  // DUT outputs
  logic              strat_ready;
  logic              strat_rsp_valid;
  strat_rsp_t        strat_rsp;
  logic              strat_disarm;
  tpl_rsp_t          tpl_rsp;
  logic     [NS-1:0] spec_busy;
  logic     [NS-1:0] hdr_valid;
  spec_sched_t       spec_sched;
  logic              prep_ready;
  logic              prep_done;
  seq_t              frame_ack;
  logic              tx_word_valid;
  tx_word_t          tx_word;
  late_merge_t       late_merge;
  logic              mac_abort;
  logic              bank_rd_valid;
  bank_rd_t          bank_rd;
  cap_wr_t           cap_wr;
  commit_t           spec_commit;
  evt_t              evt;

  // The builder's views of the session configuration and state
  build_cfg_t        build_cfg    [NS];
  hdr_cfg_t          hdr_cfg      [NS];
  arm_status_t       arm_status   [NS];

  for (genvar s = 0; s < NS; s++) begin : g_views
    assign build_cfg[s]  = build_cfg_view(sess_cfg[s]);
    assign hdr_cfg[s]    = hdr_cfg_view(sess_cfg[s]);
    assign arm_status[s] = arm_status_view(status[s]);
  end

  yl_spec_tx #(
      .NumSessions(NS)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tick_i              (tick),
      .cfg_i               (cfg),
      .sess_cfg_i          (build_cfg),
      .hdr_cfg_i           (hdr_cfg),
      .cmd_i               (cmd),
      .status_i            (arm_status),
      .strat_valid_i       (strat_valid),
      .strat_req_i         (strat_req),
      .strat_ready_o       (strat_ready),
      .strat_rsp_valid_o   (strat_rsp_valid),
      .strat_rsp_o         (strat_rsp),
      .strat_disarm_o      (strat_disarm),
      .tpl_wr_i            (tpl_wr),
      .tpl_rsp_o           (tpl_rsp),
      .kill_i              (kill),
      .ing_claim_i         (ing_claim),
      .ing_open_i          (ing_open),
      .rtx_busy_i          (rtx_busy),
      .unsent_valid_i      (unsent_valid),
      .bank_free_i         (bank_free),
      .rec_free_i          (rec_free),
      .spec_busy_o         (spec_busy),
      .hdr_valid_o         (hdr_valid),
      .spec_sched_o        (spec_sched),
      .prep_valid_i        (1'b0),
      .prep_desc_i         ('0),
      .prep_withdraw_i     (1'b0),
      .prep_ready_o        (prep_ready),
      .prep_done_o         (prep_done),
      .frame_ack_o         (frame_ack),
      .tx_start_i          (tx_start),
      .tx_start_spec_i     (tx_start_spec),
      .tx_end_i            (tx_end),
      .spec_on_wire_i      (spec_on_wire),
      .tx_word_valid_o     (tx_word_valid),
      .tx_word_o           (tx_word),
      .late_merge_o        (late_merge),
      .mac_abort_o         (mac_abort),
      .bank_rd_valid_o     (bank_rd_valid),
      .bank_rd_o           (bank_rd),
      .bank_rd_ready_i     (1'b1),
      .bank_rd_data_valid_i(1'b0),
      .bank_rd_data_i      ('0),
      .cap_wr_o            (cap_wr),
      .spec_commit_o       (spec_commit),
      .evt_o               (evt)
  );

  // Failures and progress
  int errors = 0;
  int cyc = 0;
  int frames_checked = 0;

  function automatic void fail(string msg);
    $display("[%0d] ERROR: %s", cyc, msg);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  // Reference arithmetic, written apart from the RTL
  function automatic logic [15:0] fold(longint unsigned acc);
    while (acc >> 16 != 0) acc = (acc & 16'hFFFF) + (acc >> 16);
    return 16'(acc);
  endfunction

  function automatic longint unsigned sum_bytes(byte unsigned data[], int first, int count);
    longint unsigned acc = 0;
    for (int i = 0; i < count; i++) begin
      acc += (i % 2 == 0) ? (longint'(data[first+i]) << 8) : longint'(data[first+i]);
    end
    return acc;
  endfunction

  // Same value modulo 0xFFFF, so 0x0000 and 0xFFFF are equal
  function automatic bit ones_equal(logic [15:0] a, logic [15:0] b);
    return (a == b) || ((a == 16'h0000 || a == 16'hFFFF) && (b == 16'h0000 || b == 16'hFFFF));
  endfunction

  // Templates as the testbench wrote them
  typedef struct {
    int  len;
    bit  valid;
    int  off[4];
    int  wid[4];
    bit  used[4];
    byte unsigned data[256];
  } tpl_t;

  tpl_t tpls[NUM_TEMPLATES];

  function automatic logic [15:0] tpl_sum(int t);
    return fold(sum_bytes(tpls[t].data, 0, tpls[t].len));
  endfunction

  // Frame expected on the lane
  typedef struct {
    bit              live;
    int              session;
    int              tpl;
    seq_t            seq;
    seq_t            ack;
    int              arm_cycle;
    bit              bound[4];
    logic [63:0]     value[4];
    bit              zero_fixup;
  } frame_t;

  frame_t fr;

  // Strategy requests and their expected responses
  typedef struct {
    int        due;
    strat_op_e op;
    bit        accepted;
    refuse_e   reason;
  } rsp_t;

  rsp_t rsp_q[$];

  task automatic request(strat_op_e op, int session, int tpl, int field, logic [63:0] value,
                         bit accepted, refuse_e reason);
    strat_valid            = 1'b1;
    strat_req.op           = op;
    strat_req.session      = session_t'(session);
    strat_req.template_id  = template_t'(tpl);
    strat_req.field        = FIELD_W'(field);
    strat_req.value        = value;
    rsp_q.push_back('{due: cyc + STRAT_RSP_LATENCY, op: op, accepted: accepted, reason: reason});
    if (op == STRAT_BIND && accepted) begin
      fr.bound[field] = 1'b1;
      fr.value[field] = value;
    end
    @(negedge clk);
    strat_valid  = 1'b0;
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  // Register writes into the template space
  int tpl_wait_max = 0;

  task automatic tpl_write(logic [12:0] addr, logic [31:0] data, bit expect_err);
    int waited = 0;
    tpl_wr  = '{valid: 1'b1, addr: addr, data: data};
    @(negedge clk);
    tpl_wr.valid  = 1'b0;
    while (!tpl_rsp.valid) begin
      @(negedge clk);
      waited++;
      if (waited > 200) begin
        fail("template write never answered");
        return;
      end
    end
    if (waited + 1 > tpl_wait_max) tpl_wait_max = waited + 1;
    if (tpl_rsp.err != expect_err) begin
      fail($sformatf("template write %h: err %0d, expected %0d", addr, tpl_rsp.err, expect_err));
    end
    @(negedge clk);
  endtask

  function automatic logic [31:0] field_word(int off, int wid, bit used);
    return {16'd0, used, 3'd0, 4'(wid), 8'(off)};
  endfunction

  // Write a whole template and mark it valid
  task automatic load_template(int t, int len, int off[4], int wid[4], bit used[4], bit rand_data);
    tpls[t].len = len;
    for (int f = 0; f < 4; f++) begin
      tpls[t].off[f]  = off[f];
      tpls[t].wid[f]  = wid[f];
      tpls[t].used[f] = used[f];
    end
    tpl_write(13'(32 * t + 8'h14), 32'd0, 1'b0);
    tpls[t].valid = 0;
    tpl_write(13'(32 * t), 32'(len), 1'b0);
    for (int f = 0; f < 4; f++) tpl_write(13'(32 * t + 4 + 4 * f), field_word(off[f], wid[f], used[f]), 1'b0);
    for (int w = 0; w < 64; w++) begin
      logic [31:0] word;
      if (rand_data) begin
        for (int b = 0; b < 4; b++) tpls[t].data[4*w+b] = 8'($urandom);
      end
      for (int b = 0; b < 4; b++) word[8*b+:8] = tpls[t].data[4*w+b];
      if (4 * w < len + 3) tpl_write(13'h1000 + 13'(256 * t + 4 * w), word, 1'b0);
    end
    tpl_write(13'(32 * t + 8'h14), 32'd1, 1'b0);
    tpls[t].valid = 1;
    $display("[tb] template %0d loaded, length %0d, cycle %0d", t, len, cyc);
  endtask

  // Random layout that passes the VALID rule
  task automatic random_template(int t, int len);
    int off[4];
    int wid[4];
    bit used[4];
    int pos = $urandom_range(0, 3);
    for (int f = 0; f < 4; f++) begin
      wid[f]  = $urandom_range(1, 8);
      off[f]  = pos;
      used[f] = (pos + wid[f] + 2 <= len) && ($urandom_range(0, 4) != 0);
      if (used[f]) pos += wid[f] + $urandom_range(0, 9);
      if (!used[f]) begin
        off[f] = 0;
        wid[f] = 0;
      end
    end
    load_template(t, len, off, wid, used, 1'b1);
  endtask

  // Sessions, all ESTABLISHED with room and window
  task automatic setup_sessions();
    for (int s = 0; s < NS; s++) begin
      sess_cfg[s] = '{
          remote_mac: {16'h0200, 32'($urandom)},
          vlan_en: s % 3 == 1,
          vlan_tci: 16'($urandom),
          local_ip: $urandom,
          remote_ip: $urandom,
          local_port: 16'($urandom),
          remote_port: 16'($urandom),
          mss: 16'd1460,
          iss: $urandom,
          wscale_en: 1'b0,
          rcv_wscale: 4'd0
      };
      status[s] = '0;
      status[s].state = TCP_ESTABLISHED;
      status[s].snd_una = $urandom;
      status[s].snd_nxt = status[s].snd_una;
      status[s].commit_tail = status[s].snd_una;
      status[s].rcv_nxt = $urandom;
      status[s].snd_wnd = 32'd65535;
      status[s].eff_mss = 16'd1460;
      bank_free[s] = FREE_W'(BANK_BYTES);
      rec_free[s] = (RECORD_W + 1)'(NUM_RECORDS);
    end
    for (int s = 0; s < NS; s++) begin
      cmd  = '{valid: 1'b1, op: CMD_OPEN, session: session_t'(s)};
      @(negedge clk);
      cmd  = '0;
    end
    while (hdr_valid != '1) @(negedge clk);
    $display("[tb] %0d sessions open at cycle %0d", NS, cyc);
  endtask

  // Arm expectations
  task automatic arm(int s, int t, bit accepted, refuse_e reason);
    if (accepted) begin
      fr = '{default: '0};
      fr.live = 1;
      fr.session = s;
      fr.tpl = t;
      fr.seq = status[s].commit_tail;
      fr.ack = status[s].rcv_nxt;
      fr.arm_cycle = cyc;
    end
    request(STRAT_ARM, s, t, 0, '0, accepted, reason);
  endtask

  // Scheduler and MAC model
  bit          port_busy = 0;
  bit          in_frame = 0;
  int          start_cycle;
  int          last_cycle;
  int          words_seen;
  bit          ended;
  logic [63:0] frame_words[64];
  logic [ 7:0] frame_keep [64];
  int          go_cycle;
  int          start_count = 0;
  int          abort_count = 0;
  int          commit_count = 0;
  int          disarm_count = 0;
  bit          hold_port = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      // Grant a go with the port free
      tx_start      <= 1'b0;
      tx_start_spec <= 1'b0;
      tx_end        <= '0;
      if (spec_sched.go && !port_busy && !hold_port && !tx_start) begin
        tx_start      <= 1'b1;
        tx_start_spec <= 1'b1;
        port_busy     = 1;
        go_cycle      = cyc;
        if (!spec_sched.reserve && !spec_sched.armed) fail("go without an armed frame");
      end

      // Words from the builder
      if (tx_start) begin
        in_frame    = 1;
        ended       = 0;
        start_cycle = cyc;
        last_cycle  = -1;
        words_seen  = 0;
        start_count++;
        if (!tx_word_valid) fail("no word 0 in the start cycle");
      end
      if (tx_word_valid) begin
        if (!in_frame || ended) fail("word outside a frame");
        else if (cyc - start_cycle != words_seen) fail("word gap");
        else begin
          frame_words[words_seen] = tx_word.data;
          frame_keep[words_seen]  = tx_word.keep;
          if (tx_word.last) last_cycle = cyc;
          words_seen++;
        end
      end else if (in_frame && !ended && last_cycle < 0 && words_seen > 0) begin
        fail("word missing");
      end

      // Late merge into the word in M1
      if (late_merge.mask != '0) begin
        int k;
        k = cyc - start_cycle - 1;
        if (!in_frame || k < 0 || k >= words_seen) begin
          fail($sformatf("late merge outside the frame, word %0d of %0d, mask %h", k, words_seen,
                         late_merge.mask));
        end
        else begin
          for (int i = 0; i < 8; i++) begin
            if (late_merge.mask[i]) begin
              if (!frame_keep[k][i]) fail("late merge on a byte not supplied");
              frame_words[k][8*i+:8] = late_merge.data[8*i+:8];
            end
          end
        end
      end

      // Abort honored up to the cycle before the last word is on the lane
      if (mac_abort && in_frame && !ended && (last_cycle < 0 || cyc <= last_cycle + 1)) begin
        ended       = 1;
        tx_end      <= '{valid: 1'b1, aborted: 1'b1};
        abort_count++;
      end else if (in_frame && !ended && last_cycle >= 0 && cyc == last_cycle + 1) begin
        ended  = 1;
        tx_end <= '{valid: 1'b1, aborted: 1'b0};
        check_frame();
      end
      if (tx_end.valid) begin
        in_frame  = 0;
        port_busy = 0;
      end
      spec_on_wire <= in_frame && !(tx_end.valid);
    end
  end

  // Capture beats into a bank image
  byte unsigned bank[NS][4096];
  int           cap_next;
  bit           cap_on = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cap_wr.valid) begin
        if (cap_on && int'(cap_wr.offset) != cap_next) fail("capture beats not consecutive");
        cap_next = (int'(cap_wr.offset) + 8) % 4096;
        for (int i = 0; i < 8; i++) begin
          if (cap_wr.keep[i]) bank[cap_wr.session][(int'(cap_wr.offset) + i) % 4096] = cap_wr.data[8*i+:8];
        end
      end
      cap_on = cap_wr.valid;
      if (spec_commit.valid) begin
        commit_count++;
        if (!(tx_end.valid && !tx_end.aborted)) fail("spec_commit outside the commit point");
        if (frame_ack != fr.ack) fail("frame_ack is not the ACK staged at the arm");
        if (int'(spec_commit.session) != fr.session || spec_commit.seq != fr.seq ||
            int'(spec_commit.len) != tpls[fr.tpl].len) begin
          fail("spec_commit session, sequence or length");
        end
        if (!ones_equal(spec_commit.sum, tpl_sum(fr.tpl))) begin
          fail($sformatf("spec_commit sum %h, template sum %h", spec_commit.sum, tpl_sum(fr.tpl)));
        end
        for (int j = 0; j < tpls[fr.tpl].len; j++) begin
          if (bank[fr.session][(int'(fr.seq % 4096) + j) % 4096] != sent_payload[j]) begin
            fail($sformatf("captured byte %0d", j));
            break;
          end
        end
        fr.live = 0;
      end
      if (strat_disarm) disarm_count++;
    end
  end

  // Responses at the fixed latency, in order
  bit was_out = 0;

  always @(posedge clk) was_out <= rst_n;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_q.size() > 0 && rsp_q[0].due == cyc) begin
        if (!strat_rsp_valid) fail("response missing");
        else if (strat_rsp.op != rsp_q[0].op || strat_rsp.accepted != rsp_q[0].accepted ||
                 (!rsp_q[0].accepted && strat_rsp.reason != rsp_q[0].reason)) begin
          fail($sformatf("%s response %0d/%s, expected %0d/%s", rsp_q[0].op.name(),
                         strat_rsp.accepted, strat_rsp.reason.name(), rsp_q[0].accepted,
                         rsp_q[0].reason.name()));
        end
        void'(rsp_q.pop_front());
      end else if (strat_rsp_valid) begin
        fail("unexpected response");
      end
      if (!strat_ready && was_out) fail("strat_ready low");
      cyc <= cyc + 1;
    end
  end

  // Events raised by the unit
  evt_t evt_log[$];
  int   evt_cycle[$];
  int   disarm_cycle = -1;

  always @(posedge clk) begin
    if (rst_n && evt.valid) begin
      evt_log.push_back(evt);
      evt_cycle.push_back(cyc);
    end
    if (rst_n && strat_disarm) disarm_cycle = cyc;
  end

  // Decode and check a frame that ended normally
  byte unsigned sent_payload[256];

  function automatic void check_frame();
    byte unsigned bytes[];
    int           n = 0;
    int           h;
    int           ip;
    int           len;
    sess_cfg_t    sc;
    tpl_t         tp;
    logic [15:0]  csum;
    longint unsigned acc;
    sc  = sess_cfg[fr.session];
    tp  = tpls[fr.tpl];
    len = tp.len;
    h   = sc.vlan_en ? 58 : 54;
    ip  = sc.vlan_en ? 18 : 14;
    bytes = new[words_seen * 8];
    for (int k = 0; k < words_seen; k++) begin
      for (int i = 0; i < 8; i++) begin
        if (frame_keep[k][i]) bytes[n++] = frame_words[k][8*i+:8];
      end
    end
    frames_checked++;
    if (n != h + len) begin
      fail($sformatf("frame length %0d, expected %0d", n, h + len));
      return;
    end

    // Ethernet and IPv4
    for (int i = 0; i < 6; i++) begin
      if (bytes[i] != sc.remote_mac[8*(5-i)+:8]) fail("destination MAC");
      if (bytes[6+i] != cfg.local_mac[8*(5-i)+:8]) fail("source MAC");
    end
    if (sc.vlan_en && {bytes[12], bytes[13], bytes[14], bytes[15]} != {16'h8100, sc.vlan_tci}) fail("VLAN tag");
    if ({bytes[ip-2], bytes[ip-1]} != 16'h0800) fail("EtherType");
    if ({bytes[ip], bytes[ip+1]} != 16'h4500) fail("IPv4 version");
    if ({bytes[ip+2], bytes[ip+3]} != 16'(len + 40)) fail("IPv4 total length");
    if ({bytes[ip+6], bytes[ip+7]} != 16'h4000 || bytes[ip+8] != cfg.ip_ttl || bytes[ip+9] != 6) fail("IPv4 flags, TTL or protocol");
    if ({bytes[ip+12], bytes[ip+13], bytes[ip+14], bytes[ip+15]} != sc.local_ip ||
        {bytes[ip+16], bytes[ip+17], bytes[ip+18], bytes[ip+19]} != sc.remote_ip) fail("IPv4 addresses");
    if (fold(sum_bytes(bytes, ip, 20)) != 16'hFFFF) fail("IPv4 header checksum");

    // TCP header
    if ({bytes[ip+20], bytes[ip+21]} != sc.local_port || {bytes[ip+22], bytes[ip+23]} != sc.remote_port) fail("TCP ports");
    if ({bytes[ip+24], bytes[ip+25], bytes[ip+26], bytes[ip+27]} != fr.seq) fail("TCP sequence");
    if ({bytes[ip+28], bytes[ip+29], bytes[ip+30], bytes[ip+31]} != fr.ack) fail("TCP ACK");
    if ({bytes[ip+32], bytes[ip+33]} != 16'h5018) fail("TCP offset and flags");
    if ({bytes[ip+34], bytes[ip+35]} != cfg.rcv_wnd) fail("TCP window");
    csum = {bytes[ip+36], bytes[ip+37]};
    if (csum == 16'hFFFF) fail("TCP checksum sent as 0xFFFF");
    if (csum == 16'h0000) $display("[%0d] frame with TCP checksum 0x0000", cyc);
    acc = sum_bytes(bytes, ip + 12, 8) + 6 + longint'(len + 20) + sum_bytes(bytes, ip + 20, 20 + len);
    if (fold(acc) != 16'hFFFF) fail($sformatf("TCP checksum does not verify (%h)", fold(acc)));

    // Payload: template bytes, bound values most significant first, and the fixup
    for (int j = 0; j < len; j++) sent_payload[j] = bytes[h+j];
    for (int j = 0; j < len - 2; j++) begin
      byte unsigned want = tp.data[j];
      for (int f = 0; f < 4; f++) begin
        if (tp.used[f] && j >= tp.off[f] && j < tp.off[f] + tp.wid[f]) begin
          want = fr.value[f][8*(tp.wid[f]-1-(j-tp.off[f]))+:8];
        end
      end
      if (bytes[h+j] != want) fail($sformatf("payload byte %0d is %h, expected %h", j, bytes[h+j], want));
    end
    if (!ones_equal(fold(sum_bytes(bytes, h, len)), tpl_sum(fr.tpl))) begin
      fail("payload sum differs from the template sum");
    end
    if (fr.zero_fixup && !ones_equal({bytes[h+len-2], bytes[h+len-1]}, 16'h0000)) begin
      fail("fixup not zero");
    end
    $display("[%0d] frame checked: session %0d template %0d len %0d vlan %0d fixup %02h%02h", cyc,
             fr.session, fr.tpl, len, sc.vlan_en, bytes[h+len-2], bytes[h+len-1]);
  endfunction

  // Wait for the commit point of the frame on the wire
  task automatic wait_end();
    int waited = 0;
    while (!(tx_end.valid)) begin
      @(negedge clk);
      if (++waited > 400) begin
        fail("frame never ended");
        return;
      end
    end
    @(negedge clk);
  endtask

  // Bind every used field before the commit
  task automatic bind_all();
    for (int f = 0; f < 4; f++) begin
      if (tpls[fr.tpl].used[f]) begin
        request(STRAT_BIND, 0, 0, f, {$urandom, $urandom}, 1'b1, REFUSE_NONE);
      end
    end
  endtask

  // One whole frame, arm to commit point, with the COMMIT in r + 1, r + 2 or after the binds
  task automatic send_frame(int s, int t, int early = 0);
    arm(s, t, 1'b1, REFUSE_NONE);
    if (early == 2) request(STRAT_BIND, 0, 0, 3, '0, tpls[t].used[3], REFUSE_BAD_FIELD);
    if (early != 0) request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
    bind_all();

    // Data arriving after the check cycle must not change the staged ACK
    while (cyc < fr.arm_cycle + 2) @(negedge clk);
    status[s].rcv_nxt += 32'd17;
    if (early == 0) begin
      while (cyc < fr.arm_cycle + 3) @(negedge clk);
      request(STRAT_COMMIT, 0, 0, 0, '0, 1'b1, REFUSE_NONE);
    end
    wait_end();
    if (early != 0 && start_cycle != fr.arm_cycle + 4) begin
      fail($sformatf("early COMMIT started at r + %0d", start_cycle - fr.arm_cycle));
    end
    idle(3);
    status[s].commit_tail += tpls[t].len;
    status[s].snd_nxt += tpls[t].len;
  endtask

  `include "tb_spec_tests.svh"

  initial begin
    string name;
    int    seed;
    int    variant;
    if (!$value$plusargs("test=%s", name)) name = "frame";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("variant=%d", variant)) variant = 0;
    void'($urandom(seed + 7919 * variant));
    $display("[tb] test %s, seed %0d, variant %0d", name, seed, variant);
    rst_n       = 1'b0;
    tick        = 1'b0;
    strat_valid = 1'b0;
    strat_req   = '0;
    tpl_wr      = '0;
    kill        = '0;
    ing_claim   = '0;
    ing_open    = '0;
    rtx_busy    = '0;
    unsent_valid = '0;
    cmd         = '0;
    tx_start    = 1'b0;
    tx_start_spec = 1'b0;
    tx_end      = '0;
    spec_on_wire = 1'b0;
    cfg         = '0;
    cfg.local_mac = 48'h02AA_BBCC_DDEE;
    cfg.rcv_wnd = 16'hFAF0;
    cfg.ip_ttl  = 8'd64;
    cfg.resv_limit = 16'd1000;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    setup_sessions();
    run_test(name);
    idle(10);
    if (rsp_q.size() != 0) fail("responses outstanding");
    $display("[tb] %0d frames checked, %0d starts, %0d aborts, %0d commits, %0d disarms",
             frames_checked, start_count, abort_count, commit_count, disarm_count);
    $display("[tb] longest template write answer %0d cycles", tpl_wait_max);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(ClockPeriod * TimeLimit);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
