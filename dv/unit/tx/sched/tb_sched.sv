// Scheduler and MAC directed testbench

module tb_sched;
  import yl_pkg::*;

  localparam int unsigned Sessions = 4;
  localparam int unsigned RowW = 256;
  localparam int unsigned RowAddrW = SESSION_W + 1;
  localparam seq_t SpecAck = 32'h5EED_0A11;
  localparam seq_t SpecSeq = 32'h0001_2000;
  localparam len_t SpecLen = 16'd40;
  localparam int SpecWords = 12;
  localparam int Timeout = 4000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Inputs of the scheduler
  logic                          rst_n;
  global_cfg_t                   cfg;
  cmd_t                          cmd;
  kill_t                         kill;
  sess_status_t                  status       [Sessions];
  logic         [  Sessions-1:0] data_req;
  logic         [  Sessions-1:0] ctl_req;
  ctl_kind_e                     ctl_kind     [Sessions];
  logic         [  Sessions-1:0] rst_answer;
  seq_t                          rst_seq      [Sessions];
  len_t                          unsent_len   [Sessions];
  csum_t                         unsent_sum   [Sessions];
  logic                          rtx_req_valid;
  tx_desc_t                      rtx_req;
  logic                          rtx_req_pop;
  spec_sched_t                   spec;
  logic                          mac_abort;

  // Scheduler, builder and MAC signals
  logic                          prep_valid;
  tx_desc_t                      prep_desc;
  logic                          prep_ready;
  logic                          prep_done;
  seq_t                          build_ack;
  seq_t                          frame_ack;
  logic                          tx_start;
  logic                          tx_start_spec;
  tx_note_t                      tx_note;
  logic         [  Sessions-1:0] in_flight;
  logic                          start_ok_next;
  logic                          spec_on_wire;
  tx_end_t                       tx_end;
  logic                          build_valid;
  tx_word_t                      build_word;
  logic                          word_valid;
  tx_word_t                      word;
  logic                          tpl_rd_req;
  logic         [  RowAddrW-1:0] tpl_rd_addr;
  logic         [      RowW-1:0] tpl_rd_data;
  logic                          bank_rd_valid;
  bank_rd_t                      bank_rd;
  logic                          bank_rd_data_valid;
  logic         [          63:0] txd;
  logic         [           7:0] txc;
  logic         [          15:0] mss          [Sessions];
  seq_t                          rcv_nxt      [Sessions];
  sched_status_t                 sched_status [Sessions];
  seq_t                          sess_iss     [Sessions];
  logic                          prep_withdraw;
  tx_take_t                      take;
  logic                          rtx_withdrawn;
  session_t                      rtx_withdrawn_session;

  for (genvar s = 0; s < Sessions; s++) begin : g_sess
    assign mss[s]          = 16'd1460;
    assign rcv_nxt[s]      = status[s].rcv_nxt;
    assign sched_status[s] = sched_status_view(status[s]);
  end

  yl_tx_sched #(
      .NumSessions(Sessions)
  ) u_sched (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tick_i         (1'b0),
      .cfg_i          (cfg),
      .cmd_i          (cmd),
      .kill_i         (kill),
      .status_i       (sched_status),
      .iss_i          (sess_iss),
      .data_req_i     (data_req),
      .ctl_req_i      (ctl_req),
      .ctl_kind_i     (ctl_kind),
      .rst_answer_i   (rst_answer),
      .rst_seq_i      (rst_seq),
      .unsent_len_i   (unsent_len),
      .unsent_sum_i   (unsent_sum),
      .rtx_req_valid_i(rtx_req_valid),
      .rtx_req_i      (rtx_req),
      .rtx_req_pop_o  (rtx_req_pop),
      .rtx_withdrawn_o(rtx_withdrawn),
      .rtx_withdrawn_session_o(rtx_withdrawn_session),
      .hdr_valid_i    ('1),
      .spec_i         (spec),
      .prep_valid_o   (prep_valid),
      .prep_desc_o    (prep_desc),
      .prep_withdraw_o(prep_withdraw),
      .prep_ready_i   (prep_ready),
      .prep_done_i    (prep_done),
      .frame_ack_i    (frame_ack),
      .start_ok_next_i(start_ok_next),
      .tx_end_i       (tx_end),
      .tx_start_o     (tx_start),
      .tx_start_spec_o(tx_start_spec),
      .tx_note_o      (tx_note),
      .tx_take_o      (take),
      .in_flight_o    (in_flight)
  );

  yl_spec_build #(
      .NumSessions(Sessions)
  ) u_build (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .rcv_wnd_i           (16'd8192),
      .rcv_wscale_i        (4'd0),
      .mss_i               (mss),
      .rcv_nxt_i           (rcv_nxt),
      .vlan_i              ('0),
      .spec_i              (spec),
      .prep_valid_i        (prep_valid),
      .prep_desc_i         (prep_desc),
      .prep_withdraw_i     (prep_withdraw),
      .prep_ready_o        (prep_ready),
      .prep_done_o         (prep_done),
      .frame_ack_o         (build_ack),
      .tpl_rd_req_o        (tpl_rd_req),
      .tpl_rd_addr_o       (tpl_rd_addr),
      .tpl_rd_data_i       (tpl_rd_data),
      .tx_start_i          (tx_start),
      .tx_start_spec_i     (tx_start_spec),
      .tx_word_valid_o     (build_valid),
      .tx_word_o           (build_word),
      .bank_rd_valid_o     (bank_rd_valid),
      .bank_rd_o           (bank_rd),
      .bank_rd_ready_i     (1'b1),
      .bank_rd_data_valid_i(bank_rd_data_valid),
      .bank_rd_data_i      ('0)
  );

  yl_mac_tx u_mac (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tx_start_i     (tx_start),
      .tx_start_spec_i(tx_start_spec),
      .tx_word_valid_i(word_valid),
      .tx_word_i      (word),
      .late_merge_i   ('0),
      .abort_i        (mac_abort),
      .start_ok_next_o(start_ok_next),
      .spec_on_wire_o (spec_on_wire),
      .tx_end_o       (tx_end),
      .xgmii_txd_o    (txd),
      .xgmii_txc_o    (txc)
  );

  // Template rows and bank lines answer in the next cycle, all zero but the row address
  always_ff @(posedge clk) begin
    if (tpl_rd_req) tpl_rd_data <= {{(RowW - RowAddrW) {1'b0}}, tpl_rd_addr} << 32;
    bank_rd_data_valid <= rst_n && bank_rd_valid;
  end

  // Stand-in for the staging buffer: SpecWords words from the speculative start
  int   spec_index_q;
  logic spec_feed_q;
  logic spec_frame_q;
  logic spec_valid;

  assign spec_valid = tx_start_spec || spec_feed_q;
  assign word_valid = spec_valid || build_valid;
  always_comb begin
    word = build_word;
    if (spec_valid) begin
      word.data = {32'h5EC0_0000, 32'(tx_start_spec ? 0 : spec_index_q)};
      word.keep = 8'hFF;
      word.last = !tx_start_spec && spec_index_q == SpecWords - 1;
    end
  end
  assign frame_ack = spec_frame_q ? SpecAck : build_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_index_q <= 0;
      spec_feed_q  <= 1'b0;
      spec_frame_q <= 1'b0;
    end else begin
      if (tx_start) spec_frame_q <= tx_start_spec;
      if (tx_start_spec) begin
        spec_feed_q  <= !mac_abort;
        spec_index_q <= 1;
      end else if (spec_feed_q) begin
        spec_index_q <= spec_index_q + 1;
        if (spec_index_q == SpecWords - 1 || (mac_abort && spec_on_wire)) spec_feed_q <= 1'b0;
      end
    end
  end

  // Record what happens in every cycle
  typedef struct {
    int        cycle;
    logic      spec;
    tx_class_e cls;
    ctl_kind_e kind;
    session_t  session;
  } start_t;

  int          cycle;
  int          errors;
  tx_desc_t    slot_desc;
  start_t      starts      [$];
  tx_desc_t    accepted    [$];
  int          accepted_at [$];
  tx_note_t    notes       [$];
  int          note_at     [$];
  int          sof_at      [$];
  int          pop_at      [$];
  tx_take_t    takes       [$];
  int          take_at     [$];
  session_t    offered     [$];
  int          offered_at  [$];
  int          withdraw_at [$];
  logic [63:0] txd_at      [int];
  logic [ 7:0] txc_at      [int];
  logic        ok_at       [int];
  tx_end_t     end_at      [int];
  logic        reserve_q;
  logic        hold_q = 1'b0;
  int          words_open;
  int          word_count  [$];
  int          term_lane   [$];

  always @(posedge clk) begin
    if (rst_n) begin
      txd_at[cycle] = txd;
      txc_at[cycle] = txc;
      ok_at[cycle]  = start_ok_next;
      end_at[cycle] = tx_end;
      if (prep_valid) begin
        offered.push_back(prep_desc.session);
        offered_at.push_back(cycle);
      end
      if (prep_withdraw) withdraw_at.push_back(cycle);
      if (prep_valid && prep_ready) begin
        slot_desc = prep_desc;
        accepted.push_back(prep_desc);
        accepted_at.push_back(cycle);
      end
      if (tx_start) begin
        starts.push_back('{cycle, tx_start_spec, tx_start_spec ? CLS_SPEC : slot_desc.cls,
                           slot_desc.kind, tx_start_spec ? spec.session : slot_desc.session});
        if (!tx_start_spec && reserve_q) fail("ordinary start after a cycle with reserve high");
        if (!tx_start_spec && spec.armed && slot_desc.session == spec.session &&
            !(slot_desc.cls == CLS_CTRL && slot_desc.kind == CTL_ACK && !hold_q)) begin
          fail("frame of the armed session started");
        end
      end
      if (tx_note.valid) begin
        notes.push_back(tx_note);
        note_at.push_back(cycle);
      end
      if (rtx_req_pop) pop_at.push_back(cycle);

      // No resend here is ever covered by snd_una, so none may be withdrawn
      if (rtx_withdrawn) fail($sformatf("resend of session %0d withdrawn", rtx_withdrawn_session));
      if (take.valid) begin
        takes.push_back(take);
        take_at.push_back(cycle);
      end

      // Words from /S/ through /T/ or /E/, and the lane of the terminate character
      if (txc[0] && txd[7:0] == XGMII_START) begin
        sof_at.push_back(cycle);
        words_open = 1;
      end else if (words_open > 0) begin
        words_open++;
        for (int lane = 0; lane < 8; lane++) begin
          if (txc[lane] && (txd[8*lane+:8] == XGMII_TERM || txd[8*lane+:8] == XGMII_ERROR)) begin
            word_count.push_back(words_open);
            term_lane.push_back(lane);
            words_open = 0;
            break;
          end
        end
      end
      reserve_q = spec.reserve;
      hold_q = spec.ack_hold;
    end
    cycle++;
  end

  function automatic void fail(string msg);
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // Stimulus helpers, driven at the falling edge
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic idle_inputs();
    cmd           = '0;
    kill          = '0;
    data_req      = '0;
    ctl_req       = '0;
    rst_answer    = '0;
    rtx_req_valid = 1'b0;
    rtx_req       = '0;
    spec          = '0;
    mac_abort     = 1'b0;
    for (int s = 0; s < Sessions; s++) begin
      ctl_kind[s]   = CTL_ACK;
      rst_seq[s]    = '0;
      unsent_len[s] = '0;
      unsent_sum[s] = '0;
      status[s]     = '0;
      status[s].state = TCP_ESTABLISHED;
      status[s].snd_una = seq_t'(32'h1000_0000 * (s + 1));
      status[s].snd_nxt = status[s].snd_una;
      status[s].commit_tail = status[s].snd_una;
      status[s].rcv_nxt = seq_t'(32'h0A00_0000 + s);
      sess_iss[s] = status[s].snd_una;
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    cfg   = '0;
    idle_inputs();
    step(4);
    rst_n = 1'b1;
    step(4);
    starts.delete();
    accepted.delete();
    accepted_at.delete();
    notes.delete();
    note_at.delete();
    sof_at.delete();
    pop_at.delete();
    takes.delete();
    take_at.delete();
    offered.delete();
    offered_at.delete();
    withdraw_at.delete();
    word_count.delete();
    term_lane.delete();
    words_open = 0;
  endtask

  // Retire requests once their note is out, as the session state would
  always @(negedge clk) begin
    if (rst_n && note_at.size() > 0 && note_at[$] == cycle - 1) begin
      if (notes[$].cls == CLS_DATA) data_req[notes[$].session] = 1'b0;
      if (notes[$].cls == CLS_CTRL) ctl_req[notes[$].session] = 1'b0;
    end
  end

  task automatic wait_for(string what, ref logic flag, input int limit = Timeout);
    int waited = 0;
    while (!flag) begin
      step();
      if (++waited > limit) begin
        fail($sformatf("timed out waiting for %s", what));
        return;
      end
    end
  endtask

  function automatic int count_starts(int session, int from);
    int n = 0;
    foreach (starts[i]) if (starts[i].session == session && starts[i].cycle >= from) n++;
    return n;
  endfunction

  function automatic int last_start(int session, bit want_spec);
    int at = -1;
    foreach (starts[i]) if (starts[i].session == session && starts[i].spec == want_spec) at = starts[i].cycle;
    return at;
  endfunction

  // Arm, reserve and commit a speculative frame of one session
  task automatic arm(int session, bit reserve);
    spec.armed   = 1'b1;
    spec.reserve = reserve;
    spec.ack_hold = reserve;
    spec.session = session_t'(session);
    spec.seq     = SpecSeq;
    spec.len     = SpecLen;
    spec.sum     = 16'h1234;
  endtask

  task automatic disarm();
    spec.armed   = 1'b0;
    spec.reserve = 1'b0;
    spec.go      = 1'b0;
    spec.ack_hold = 1'b0;
  endtask

  // Wait for the speculative start, then drop go and armed as the staging buffer does
  task automatic commit_and_start(output int commit_cycle, output int start_cycle);
    spec.go = 1'b1;
    spec.ack_hold = 1'b1;
    commit_cycle = cycle;
    start_cycle = -1;
    for (int i = 0; i < Timeout; i++) begin
      step();
      if (tx_start_spec) begin
        start_cycle = cycle;
        disarm();
        return;
      end
    end
    fail("speculative frame never started");
  endtask

  // Reservation blocks other grants, the armed session is never decided, a prepared one is dropped
  task automatic test_armed();
    int reserve_at;
    int arm_at;
    int drop_session;
    int since;
    $display("[armed] reservation against a prepared frame");
    ctl_req[1] = 1'b1;
    for (int i = 0; i < Timeout && !(prep_done && start_ok_next); i++) step();
    arm(2, 1'b1);
    reserve_at = cycle;
    step(60);
    if (count_starts(1, reserve_at + 1) != 0) fail("frame started while the port was reserved");
    if (!prep_done) fail("prepared frame lost its slot under the reservation");
    spec.reserve = 1'b0;
    spec.ack_hold = 1'b0;
    step();
    if (!tx_start || tx_start_spec) fail("prepared frame did not start once the reservation fell");
    $display("[armed] cycle %0d: prepared frame started in the cycle after the reservation fell",
             cycle);
    step(40);
    disarm();
    step(40);

    $display("[armed] armed session is not decided while the port is reserved");
    arm(2, 1'b1);
    step(3);
    ctl_req[2] = 1'b1;
    since = cycle;
    step(80);
    foreach (accepted[i]) begin
      if (accepted_at[i] >= since && accepted[i].session == 2) begin
        fail("armed session handed to the builder");
      end
    end
    if (count_starts(2, cycle - 80) != 0) fail("armed session started an ordinary frame");
    spec.reserve = 1'b0;
    spec.ack_hold = 1'b0;
    since = cycle;
    step(40);
    if (count_starts(2, since) != 1) fail("pure ACK of the armed session not sent after the lapse");
    $display("[armed] cycle %0d: pure ACK of the armed session sent after the lapse", cycle);
    disarm();
    ctl_req[2] = 1'b1;
    since = cycle;
    step(40);
    if (count_starts(2, since) != 1) fail("pure ACK of the disarmed session not sent");
    $display("[armed] cycle %0d: pure ACK sent after the disarm", cycle);

    $display("[armed] prepared pure ACK of the session armed next is dropped");
    step(20);
    data_req[0] = 1'b1;
    unsent_len[0] = 16'd1400;
    step(12);
    drop_session = 3;
    ctl_req[drop_session] = 1'b1;
    for (int i = 0; i < Timeout && !(prep_done && slot_desc.session == drop_session); i++) step();
    if (!in_flight[drop_session]) fail("prepared frame not in flight");
    arm(drop_session, 1'b1);
    arm_at = cycle;
    step(30);
    if (in_flight[drop_session]) fail("in-flight bit of the dropped frame still set");
    if (!prep_ready) fail("prep slot not freed by the drop");
    step(200);
    if (count_starts(drop_session, arm_at) != 0) fail("dropped frame went out");
    disarm();
    since = cycle;
    step(60);
    if (count_starts(drop_session, since) != 1) fail("pure ACK not sent again after the disarm");
    $display("[armed] cycle %0d: dropped ACK decided again and sent after the disarm", cycle);

    $display("[armed] prepared pure ACK of an unreserved armed frame is dropped by the commit");
    drop_session = 1;
    arm(drop_session, 1'b0);
    data_req[0] = 1'b1;
    step(12);
    ctl_req[drop_session] = 1'b1;
    for (int i = 0; i < Timeout && !(prep_done && slot_desc.session == drop_session); i++) step();
    if (slot_desc.session != drop_session || start_ok_next) begin
      fail("pure ACK of the armed session not prepared behind a busy port");
    end
    begin
      int commit_at;
      int start_at;
      commit_and_start(commit_at, start_at);
      step(120);
      if (count_starts(drop_session, commit_at) != 2) fail("pure ACK not sent after the frame");
      foreach (starts[i]) begin
        if (starts[i].session == drop_session && starts[i].cycle >= commit_at &&
            (starts[i].spec ? starts[i].cycle != start_at : starts[i].cycle <= start_at)) begin
          fail("pure ACK started between the commit and the armed frame");
        end
      end
      $display("[armed] commit at cycle %0d, armed frame at %0d, pure ACK after it", commit_at,
               start_at);
    end
  endtask

  // The committed frame goes ahead of a prepared frame, at once on a reserved idle port
  task automatic test_go_first();
    int commit_at;
    int start_at;
    int ordinary_at;
    int since;
    $display("[go_first] commit on a reserved idle port");
    arm(1, 1'b1);
    step(20);
    commit_and_start(commit_at, start_at);
    step(3);
    if (start_at != commit_at + 1) fail("speculative start not in the cycle after the commit");
    if (sof_at.size() == 0 || sof_at[$] != commit_at + 2) fail("/S/ not two cycles after the commit");
    else $display("[go_first] commit to /S/: %0d cycles", sof_at[$] - commit_at);
    step(40);
    if (notes.size() == 0 || notes[$].cls != CLS_SPEC || notes[$].session != 1 ||
        notes[$].seq != SpecSeq || notes[$].len != SpecLen || notes[$].ack != SpecAck ||
        notes[$].aborted) begin
      fail("send note of the speculative frame");
    end
    if (in_flight != '0) fail("in-flight bit left after the speculative frame");

    $display("[go_first] commit ahead of a prepared frame behind a busy port");
    data_req[0] = 1'b1;
    unsent_len[0] = 16'd1000;
    ctl_req[2] = 1'b1;
    since = cycle;
    for (int i = 0; i < Timeout && !(count_starts(0, since) == 1 && prep_done); i++) step();
    if (slot_desc.session != 2) fail("pure ACK not prepared behind the data frame");
    arm(3, 1'b0);
    commit_and_start(commit_at, start_at);
    if (!ok_at.exists(start_at - 1) || !ok_at[start_at-1]) fail("start not in an allowed slot");
    for (int c = commit_at; c < start_at - 1; c++) begin
      if (ok_at.exists(c) && ok_at[c]) fail("committed frame skipped an allowed slot");
    end
    step(60);
    ordinary_at = last_start(2, 1'b0);
    if (ordinary_at < start_at) fail("prepared frame not started after the committed frame");
    else $display("[go_first] speculative start %0d, prepared frame start %0d", start_at, ordinary_at);
  endtask

  // A cancel in the cycle of the speculative start withdraws it
  task automatic test_withdraw();
    int commit_at;
    int start_at;
    int sofs;
    int since;
    $display("[withdraw] cancel in the start cycle");
    arm(1, 1'b1);
    step(10);
    sofs = sof_at.size();
    spec.go = 1'b1;
    commit_at = cycle;
    step();
    if (!tx_start_spec) fail("no speculative start");
    start_at = cycle;
    mac_abort = 1'b1;
    step();
    mac_abort = 1'b0;
    disarm();
    ctl_req[2] = 1'b1;
    step(8);
    if (sof_at.size() != sofs) fail("withdrawn frame placed /S/");
    if (!end_at.exists(start_at + 1) || !end_at[start_at+1].valid || !end_at[start_at+1].aborted) begin
      fail("tx_end of the withdrawn frame");
    end
    if (!ok_at[start_at+1]) fail("start_ok_next not back in the cycle after the withdrawal");
    for (int c = start_at; c < start_at + 6; c++) begin
      if (txc_at[c] != 8'hFF || txd_at[c] != {8{XGMII_IDLE}}) fail("lane not idle after withdrawal");
    end
    if (note_at.size() == 0 || note_at[$] != start_at + 1 || notes[$].cls != CLS_SPEC ||
        !notes[$].aborted || notes[$].session != 1) begin
      fail("send note of the withdrawn frame");
    end
    since = cycle;
    step(40);
    if (in_flight != '0) fail("in-flight bit left after the withdrawal");
    if (count_starts(2, since - 8) != 1) fail("next frame did not follow the withdrawal");
    $display("[withdraw] withdrawn at cycle %0d, next /S/ at cycle %0d", start_at, sof_at[$]);
  endtask

  // A cancel while the transmit register holds the preamble ends the frame with /E/
  task automatic test_abort_preamble();
    int commit_at;
    int start_at;
    logic [63:0] want;
    $display("[abort_preamble] cancel on the preamble word");
    arm(2, 1'b1);
    step(10);
    commit_and_start(commit_at, start_at);
    step();
    mac_abort = 1'b1;
    step();
    mac_abort = 1'b0;
    step(8);

    // Complement of the FCS of no bytes, then /E/ and idle
    want = {{3{XGMII_IDLE}}, XGMII_ERROR, 32'hFFFF_FFFF};
    if (sof_at.size() == 0 || sof_at[$] != start_at + 1) fail("preamble not on the lane");
    else if (txd_at[start_at+2] != want || txc_at[start_at+2] != 8'hF0) begin
      fail($sformatf("abort word %h/%h", txd_at[start_at+2], txc_at[start_at+2]));
    end
    if (!end_at[start_at+2].valid || !end_at[start_at+2].aborted) fail("tx_end of the aborted frame");
    if (notes.size() == 0 || !notes[$].aborted || notes[$].cls != CLS_SPEC) fail("note not aborted");
    $display("[abort_preamble] /S/ at %0d, /E/ at %0d", start_at + 1, start_at + 2);
  endtask

  // Commit while the longest untagged frame is on the wire with the deficit at its limit
  task automatic test_busy_bound();
    int commit_at;
    int start_at;
    int long_start;
    int words;
    int bound;
    int dic;
    $display("[busy_bound] 127-byte frame then a 1514-byte frame back to back");
    unsent_len[0] = 16'd73;
    unsent_len[1] = 16'd1460;
    data_req[0] = 1'b1;
    step(6);
    data_req[1] = 1'b1;
    for (int i = 0; i < Timeout && !(tx_start && slot_desc.session == 1); i++) step();
    long_start = cycle;

    // The deficit is read from the MAC only to confirm the setup
    dic = int'(u_mac.dic_q);
    $display("[busy_bound] deficit %0d when the long frame starts", dic);
    if (dic != 7) fail("setup did not reach the deficit limit");
    if (starts.size() != 1 || !ok_at[long_start-1] || ok_at[long_start-2]) begin
      fail("long frame not started in the first allowed slot");
    end

    arm(2, 1'b0);
    commit_and_start(commit_at, start_at);
    step(40);
    if (word_count.size() != 3 || sof_at.size() != 3) begin
      fail("expected three frames on the lane");
      return;
    end
    words = word_count[1];
    bound = words + 3;
    $display("[busy_bound] long frame %0d words, /T/ in lane %0d, commit to /S/ %0d cycles, bound %0d",
             words, term_lane[1], sof_at[2] - commit_at, bound);
    if (commit_at != long_start) fail("commit not in the cycle of the long frame start");
    if (term_lane[1] != 6) fail("long frame /T/ not in lane 6");
    if (sof_at[2] - commit_at > bound) fail("busy-port bound missed");
  endtask

  // A kill squashes the session's retransmit offer, whatever its timing
  task automatic test_kill();
    int kill_at;
    int offer_at;
    int rst_start;
    int since;
    for (int offset = -1; offset <= 1; offset++) begin
      for (int delay = 0; delay <= 4; delay++) begin
        reset_all();
        $display("[kill] offer %0d cycle(s) from the kill, kill %0d cycles after the ACK note",
                 offset, delay);

        // The pure ACK of session 1 on the wire, so its in-flight bit clears near the kill
        ctl_req[1] = 1'b1;
        for (int i = 0; i < Timeout && note_at.size() == 0; i++) step();
        kill_at = cycle + 1 + delay;
        offer_at = kill_at + offset;

        // The offer is withdrawn in the cycle after the kill, as the retransmit walk stops
        while (cycle <= kill_at || cycle <= offer_at) begin
          rtx_req_valid = (cycle >= offer_at) && (cycle <= kill_at || cycle == offer_at);
          rtx_req = '{cls: CLS_RTX, kind: CTL_ACK, session: 1, seq: status[1].snd_una, len: 16'd200,
                      sum: 16'h0BAD};
          kill.valid = (cycle == kill_at);
          kill.session = 1;
          if (cycle == kill_at) begin
            status[1].state = TCP_CLOSED;
            ctl_req[1] = 1'b1;
            ctl_kind[1] = CTL_RST;
          end
          step();
        end
        rtx_req_valid = 1'b0;
        kill = '0;
        for (int i = 0; i < 200; i++) begin
          step();
          if (pop_at.size() > 0 && pop_at[$] == cycle - 1) rtx_req_valid = 1'b0;
        end

        rst_start = -1;
        foreach (starts[i]) begin
          if (starts[i].session == 1 && starts[i].cls == CLS_CTRL && starts[i].kind == CTL_RST) begin
            rst_start = starts[i].cycle;
          end
        end
        if (rst_start < 0) fail("RST never started");
        foreach (starts[i]) begin
          if (starts[i].session == 1 && starts[i].cycle > rst_start) fail("frame after the RST");
        end
        foreach (accepted[i]) begin
          if (accepted[i].session == 1 && accepted_at[i] >= kill_at + 2 &&
              !(accepted[i].cls == CLS_CTRL && accepted[i].kind == CTL_RST)) begin
            fail("frame of the killed session decided after the kill");
          end
        end
        foreach (pop_at[i]) if (pop_at[i] >= kill_at) fail("retransmit popped after the kill");

        // OPEN releases the session
        status[1].state = TCP_SYN_SENT;
        cmd = '{valid: 1'b1, op: CMD_OPEN, session: 1};
        step();
        cmd = '0;
        ctl_req[1] = 1'b1;
        ctl_kind[1] = CTL_SYN;
        since = cycle;
        step(40);
        if (count_starts(1, since) != 1) fail("session silent after its OPEN");
      end
    end
    $display("[kill] 15 timings: nothing of the session followed its RST");
  endtask

  // SYN_SENT answers and SYN retransmissions of one session, in turn
  task automatic test_answer();
    localparam int Frames = 6;
    seq_t iss;
    seq_t want_seq [Frames];
    ctl_kind_e want_kind [Frames];
    int got;
    iss = 32'hFFFF_FFFF;

    // Session 1 in SYN_SENT with its first SYN sent
    status[1].state = TCP_SYN_SENT;
    status[1].snd_una = iss;
    status[1].snd_nxt = iss + 1;
    status[1].commit_tail = iss + 1;
    sess_iss[1] = iss;
    for (int i = 0; i < Frames; i++) begin
      want_kind[i] = (i % 2 == 0) ? CTL_RST_ANSWER : CTL_SYN;
      want_seq[i]  = (i % 2 == 0) ? seq_t'(32'h2000_0000 + 32'h0101_0101 * i) : iss;
    end

    // Raise each request once the note of the previous frame is back
    for (int i = 0; i < Frames; i++) begin
      $display("[answer] frame %0d: %s", i, want_kind[i].name());
      ctl_req[1]    = 1'b1;
      ctl_kind[1]   = (want_kind[i] == CTL_SYN) ? CTL_SYN : CTL_RST;
      rst_answer[1] = want_kind[i] == CTL_RST_ANSWER;
      rst_seq[1]    = (want_kind[i] == CTL_RST_ANSWER) ? want_seq[i] : seq_t'(32'hDEAD_BEEF);
      got = notes.size();
      for (int t = 0; t < Timeout && notes.size() == got; t++) step();
      if (notes.size() == got) fail("no send note");
      ctl_req[1]    = 1'b0;
      rst_answer[1] = 1'b0;
      step(3);
    end

    // Every descriptor and note as the session asked
    if (accepted.size() != Frames) fail($sformatf("%0d frames decided", accepted.size()));
    foreach (accepted[i]) begin
      if (i >= Frames) break;
      if (accepted[i].cls != CLS_CTRL || accepted[i].kind != want_kind[i])
        fail($sformatf("frame %0d kind %s", i, accepted[i].kind.name()));
      if (accepted[i].seq != want_seq[i])
        fail($sformatf("frame %0d sequence %08x, expected %08x", i, accepted[i].seq, want_seq[i]));
      if (notes[i].kind != want_kind[i] || notes[i].seq != want_seq[i])
        fail($sformatf("note %0d kind or sequence", i));
    end
    if (count_starts(1, 0) != Frames) fail("a frame after an answer did not start");
    $display("[answer] %0d frames: answers at their own sequence, SYNs at snd_una", Frames);
  endtask

  // Decided frames that are no longer valid never start, wherever they wait
  task automatic test_recheck();
    ctl_kind_e kinds[3] = '{CTL_SYN, CTL_FIN, CTL_PROBE};
    seq_t iss;
    int since;
    int found;

    // A control frame no longer owed while the port is reserved
    foreach (kinds[k]) begin
      reset_all();
      $display("[recheck] %s prepared behind a reservation, then no longer owed", kinds[k].name());
      iss = 32'h7FFF_FFF0;
      sess_iss[1] = iss;
      status[1].state = (kinds[k] == CTL_SYN) ? TCP_SYN_SENT : TCP_ESTABLISHED;
      status[1].snd_una = iss;
      status[1].snd_nxt = iss + 1;
      status[1].commit_tail = iss + 1;
      arm(2, 1'b1);
      step(4);
      since = cycle;
      ctl_req[1] = 1'b1;
      ctl_kind[1] = kinds[k];

      // A SYN takes the ISS, even when snd_una has moved before its descriptor is built
      if (kinds[k] == CTL_SYN) begin
        step(2);
        status[1].snd_una = iss + 1;
      end
      for (int i = 0; i < Timeout && !(prep_done && slot_desc.session == 1); i++) step();
      if (!prep_done || slot_desc.kind != kinds[k]) fail("control frame not prepared");
      if (kinds[k] == CTL_SYN && slot_desc.seq != iss) fail("SYN descriptor without the ISS");

      // The peer's segment moves the session on, and only an ACK is owed
      status[1].state = TCP_ESTABLISHED;
      status[1].snd_una = iss + 1;
      ctl_kind[1] = CTL_ACK;
      for (int i = 0; i < 40 && !(prep_done && slot_desc.kind == CTL_ACK); i++) step();
      found = 0;
      foreach (accepted[i]) if (accepted[i].session == 1 && accepted_at[i] >= since) found++;
      if (found != 2 || slot_desc.kind != CTL_ACK || !prep_done) begin
        fail("pure ACK not prepared in place of the withdrawn frame");
      end
      disarm();
      step(80);
      found = 0;
      foreach (starts[i]) begin
        if (starts[i].session != 1 || starts[i].cycle < since) continue;
        found++;
        if (starts[i].cls != CLS_CTRL || starts[i].kind != CTL_ACK)
          fail($sformatf("%s started after it was no longer owed", starts[i].kind.name()));
        else if (slot_desc.seq != iss + 1) fail("pure ACK at a stale sequence");
      end
      if (found != 1) fail($sformatf("%0d frames of the session, expected one pure ACK", found));
      foreach (notes[i]) if (notes[i].session == 1 && notes[i].kind != CTL_ACK) fail("note of a withdrawn frame");
      $display("[recheck] cycle %0d: %s withdrawn, one pure ACK sent", cycle, kinds[k].name());
    end

    // Data whose window closes while the port is reserved
    reset_all();
    $display("[recheck] data prepared behind a reservation, then the window closes");
    arm(2, 1'b1);
    step(4);
    since = cycle;
    data_req[0] = 1'b1;
    unsent_len[0] = 16'd1400;
    for (int i = 0; i < Timeout && !(prep_done && slot_desc.session == 0); i++) step();
    if (!prep_done || slot_desc.cls != CLS_DATA) fail("data frame not prepared");
    data_req[0] = 1'b0;
    step(12);
    if (in_flight[0]) fail("in-flight bit of the withdrawn frame still set");
    if (!prep_ready) fail("prep slot not freed by the withdrawal");
    disarm();
    step(200);
    if (count_starts(0, since) != 0) fail("data started into a closed window");
    data_req[0] = 1'b1;
    step(300);
    if (count_starts(0, since) != 1) fail("data not sent once the window opened");
    if (notes.size() != 1 || notes[0].cls != CLS_DATA) fail("one data note expected");
    $display("[recheck] cycle %0d: data withdrawn, sent once the window opened", cycle);

    // A pure ACK decided around the commit of an unreserved armed frame of its session
    for (int offset = 0; offset <= 12; offset++) begin
      int commit_at;
      int start_at;
      int note_cycle;
      reset_all();
      $display("[recheck] pure ACK owed %0d cycles before the commit of its session", offset);
      arm(1, 1'b0);
      step(6);
      since = cycle;
      ctl_req[1] = 1'b1;
      step(offset);

      // ack_hold follows the commit by a cycle, as the arm unit registers it
      spec.go = 1'b1;
      commit_at = cycle;
      start_at = -1;
      step();
      spec.ack_hold = 1'b1;
      for (int i = 0; i < Timeout && !tx_start_spec; i++) step();
      if (tx_start_spec) start_at = cycle;
      else fail("speculative frame never started");
      disarm();
      step(80);
      note_cycle = -1;
      foreach (notes[i]) if (notes[i].cls == CLS_SPEC) note_cycle = note_at[i];
      if (note_cycle < 0) fail("speculative frame not noted");
      found = 0;
      foreach (starts[i]) begin
        if (starts[i].session != 1 || starts[i].spec || starts[i].cycle < since) continue;
        found++;
        if (starts[i].cycle > start_at) begin
          int taken = -1;
          foreach (takes[t]) if (takes[t].session == 1 && take_at[t] < starts[i].cycle) taken = take_at[t];
          if (taken <= note_cycle)
            fail($sformatf("pure ACK taken at %0d started after the armed frame noted at %0d",
                           taken, note_cycle));
        end
      end
      if (found != 1) fail($sformatf("%0d pure ACKs of the session, expected one", found));
      $display("[recheck] commit %0d, armed frame %0d, noted %0d, pure ACK %0d", commit_at,
               start_at, note_cycle, last_start(1, 1'b0));
    end
  endtask

  function automatic int count_offers(int session, int from);
    int n = 0;
    foreach (offered[i]) if (offered[i] == session_t'(session) && offered_at[i] >= from) n++;
    return n;
  endfunction

  function automatic int first_withdraw(int from);
    foreach (withdraw_at[i]) if (withdraw_at[i] >= from) return withdraw_at[i];
    return -1;
  endfunction

  // Lower a request of session 1 at an offset from the cycle of its decision
  task automatic pick_fall_run(bit data, ctl_kind_e kind, bit blocked, int offset);
    int since;
    int decide_at;
    int fall_at;
    int taken;
    string what;
    what = data ? "data" : kind.name();
    reset_all();
    $display("[pick_fall] %s, %s port, request falls %0d cycle(s) from its decision", what,
             blocked ? "blocked" : "idle", offset);

    // Hold a pure ACK of session 0 in the prep slot behind a reservation, so session 1 is
    // picked in every cycle until the slot is freed
    if (blocked) begin
      arm(3, 1'b1);
      step(4);
      ctl_req[0] = 1'b1;
      for (int i = 0; i < Timeout && !(prep_done && slot_desc.session == 0); i++) step();
      if (!prep_done || slot_desc.session != 0) fail("blocking frame not prepared");
    end

    // Raise the request
    since = cycle;
    if (data) begin
      data_req[1]   = 1'b1;
      unsent_len[1] = 16'd100;
    end else begin
      ctl_req[1]  = 1'b1;
      ctl_kind[1] = kind;
    end

    // The decision is two cycles after the request on an idle port. On a blocked port the
    // blocking frame starts in the cycle after the reservation falls and frees the slot, so the
    // decision is in the cycle after that start.
    if (blocked) begin
      step(6);
      disarm();
    end
    decide_at = cycle + 2;
    fall_at = decide_at + offset;
    while (cycle < fall_at) step();

    // Lower the request, leaving the kind shown when nothing is owed
    data_req[1] = 1'b0;
    ctl_req[1]  = 1'b0;
    ctl_kind[1] = CTL_ACK;
    step(120);

    // Check the takes, offers, withdrawal and starts of session 1
    if (blocked && last_start(0, 1'b0) != decide_at - 1) begin
      fail($sformatf("blocking frame started in cycle %0d, expected %0d", last_start(0, 1'b0),
                     decide_at - 1));
    end
    taken = 0;
    foreach (takes[i]) begin
      if (takes[i].session != 1 || take_at[i] < since) continue;
      taken++;
      if (offset < 0) begin
        fail($sformatf("request lowered before its decision taken in cycle %0d as %s %s",
                       take_at[i], takes[i].cls.name(), takes[i].kind.name()));
      end else if (take_at[i] != decide_at + 1 || takes[i].cls != (data ? CLS_DATA : CLS_CTRL) ||
                   (!data && takes[i].kind != kind)) begin
        fail($sformatf("take in cycle %0d as %s %s, expected %s in cycle %0d", take_at[i],
                       takes[i].cls.name(), takes[i].kind.name(), what, decide_at + 1));
      end
    end
    if (offset < 0 && count_offers(1, since) != 0) begin
      fail($sformatf("%0d cycles of prep_valid for a request lowered before its decision",
                     count_offers(1, since)));
    end
    if (offset >= 0 && taken != 1) fail($sformatf("%0d takes, expected one", taken));
    if (offset >= 0 && first_withdraw(decide_at + 1) < 0) fail("decided frame not withdrawn");
    if (count_starts(1, since) != 0) fail("frame of the lowered request started");
    foreach (notes[i]) if (notes[i].session == 1) fail("note of the lowered request");
    if (in_flight[1]) fail("in-flight bit left set");
    $display("[pick_fall] decision cycle %0d, fall in %0d: %0d take(s), withdrawn in %0d",
             decide_at, fall_at, taken, first_withdraw(decide_at + 1));
  endtask

  // Lower the request of a decided pure ACK a number of cycles after its take
  task automatic ack_fall_run(bit reserved, int delay);
    int since;
    int taken_at;
    int fall_at;
    int start_at;
    int withdrawn;
    reset_all();
    $display("[pick_fall] pure ACK, %s port, request falls %0d cycle(s) after its take",
             reserved ? "reserved" : "idle", delay);
    if (reserved) begin
      arm(3, 1'b1);
      step(4);
    end
    since = cycle;
    ctl_req[1] = 1'b1;
    for (int i = 0; i < Timeout && !(take.valid && take.session == 1); i++) step();
    if (!take.valid || take.cls != CLS_CTRL || take.kind != CTL_ACK) begin
      fail("pure ACK not taken");
      return;
    end
    taken_at = cycle;
    step(delay);
    fall_at = cycle;
    ctl_req[1] = 1'b0;
    step(40);
    if (reserved) disarm();
    step(80);

    // A request lowered in cycle n lets its frame start in n + 2 at the latest
    start_at = last_start(1, 1'b0);
    withdrawn = first_withdraw(taken_at);
    if (count_starts(1, since) > 1) fail("pure ACK started more than once");
    if (reserved && start_at >= 0) fail($sformatf("pure ACK started in cycle %0d", start_at));
    if (start_at > fall_at + 2) begin
      fail($sformatf("pure ACK started in cycle %0d after its request fell in cycle %0d", start_at,
                     fall_at));
    end
    if (start_at < 0 && (withdrawn < 0 || withdrawn > fall_at + 2)) begin
      fail($sformatf("prep_withdraw in cycle %0d, expected by cycle %0d", withdrawn, fall_at + 2));
    end
    if (in_flight[1]) fail("in-flight bit left set");
    $display("[pick_fall] take %0d, fall %0d, start %0d, withdrawn %0d", taken_at, fall_at,
             start_at, withdrawn);
  endtask

  // Requests that fall between pick and decision, and pure ACKs no longer owed before their start
  task automatic test_pick_fall();
    ctl_kind_e kinds[4] = '{CTL_FIN, CTL_SYN, CTL_PROBE, CTL_ACK};
    foreach (kinds[k]) begin
      for (int offset = -1; offset <= 1; offset++) pick_fall_run(1'b0, kinds[k], 1'b0, offset);
      for (int offset = -2; offset <= 1; offset++) pick_fall_run(1'b0, kinds[k], 1'b1, offset);
    end
    for (int offset = -1; offset <= 1; offset++) pick_fall_run(1'b1, CTL_ACK, 1'b0, offset);
    for (int offset = -2; offset <= 1; offset++) pick_fall_run(1'b1, CTL_ACK, 1'b1, offset);
    for (int delay = 0; delay <= 12; delay++) ack_fall_run(1'b1, delay);
    for (int delay = 0; delay <= 8; delay++) ack_fall_run(1'b0, delay);
  endtask

  initial begin
    string name;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", name)) name = "armed";
    $display("test %s", name);
    reset_all();
    case (name)
      "armed": test_armed();
      "go_first": test_go_first();
      "withdraw": test_withdraw();
      "abort_preamble": test_abort_preamble();
      "busy_bound": test_busy_bound();
      "kill": test_kill();
      "answer": test_answer();
      "recheck": test_recheck();
      "pick_fall": test_pick_fall();
      default: fail($sformatf("unknown test %s", name));
    endcase
    step(20);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #10_000_000;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
