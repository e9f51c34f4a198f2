// Transmit path unit testbench

module tb_tx;
  import yl_pkg::*;
  import tb_tx_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  tb_tx_if vif (.clk(clk));

  // Each unit's view of the session configuration and state
  build_cfg_t    build_cfg   [NUM_SESSIONS];
  hdr_cfg_t      hdr_cfg     [NUM_SESSIONS];
  arm_status_t   arm_status  [NUM_SESSIONS];
  sched_status_t sched_status[NUM_SESSIONS];
  seq_t          iss         [NUM_SESSIONS];

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_views
    assign build_cfg[s]    = build_cfg_view(vif.sess_cfg[s]);
    assign hdr_cfg[s]      = hdr_cfg_view(vif.sess_cfg[s]);
    assign arm_status[s]   = arm_status_view(vif.status[s]);
    assign sched_status[s] = sched_status_view(vif.status[s]);
    assign iss[s]          = vif.sess_cfg[s].iss;
  end

  logic prep_withdraw;

  yl_tx_sched #(
      .NumSessions(NUM_SESSIONS)
  ) u_tx_sched (
      .clk_i                  (clk),
      .rst_ni                 (vif.rst_n),
      .tick_i                 (1'b0),
      .cfg_i                  (vif.cfg),
      .cmd_i                  (vif.cmd),
      .kill_i                 ('0),
      .status_i               (sched_status),
      .iss_i                  (iss),
      .data_req_i             (vif.data_req),
      .ctl_req_i              (vif.ctl_req),
      .ctl_kind_i             (vif.ctl_kind),
      .rst_answer_i           (vif.rst_answer),
      .rst_seq_i              (vif.rst_seq),
      .unsent_len_i           (vif.unsent_len),
      .unsent_sum_i           (vif.unsent_sum),
      .rtx_req_valid_i        (vif.rtx_req_valid),
      .rtx_req_i              (vif.rtx_req),
      .rtx_req_pop_o          (vif.rtx_req_pop),
      .rtx_withdrawn_o        (vif.rtx_withdrawn),
      .rtx_withdrawn_session_o(vif.rtx_withdrawn_session),
      .hdr_valid_i            (vif.hdr_valid),
      .spec_i                 (vif.spec_sched),
      .prep_valid_o           (vif.prep_valid),
      .prep_desc_o            (vif.prep_desc),
      .prep_withdraw_o        (prep_withdraw),
      .prep_ready_i           (vif.prep_ready),
      .prep_done_i            (vif.prep_done),
      .frame_ack_i            (vif.frame_ack),
      .start_ok_next_i        (vif.start_ok_next),
      .tx_end_i               (vif.tx_end),
      .tx_start_o             (vif.tx_start),
      .tx_start_spec_o        (vif.tx_start_spec),
      .tx_note_o              (vif.tx_note),
      .tx_take_o              (),
      .in_flight_o            (vif.in_flight)
  );

  // MAC in the loop, or its model when +mac=0
  logic    mac_start_ok_next;
  tx_end_t mac_tx_end;
  logic    mac_spec_on_wire;

  yl_mac_tx u_mac_tx (
      .clk_i          (clk),
      .rst_ni         (vif.rst_n),
      .tx_start_i     (vif.tx_start),
      .tx_start_spec_i(vif.tx_start_spec),
      .tx_word_valid_i(vif.tx_word_valid),
      .tx_word_i      (vif.tx_word),
      .late_merge_i   (vif.late_merge),
      .abort_i        (vif.mac_abort),
      .start_ok_next_o(mac_start_ok_next),
      .spec_on_wire_o (mac_spec_on_wire),
      .tx_end_o       (mac_tx_end),
      .xgmii_txd_o    (vif.xgmii_txd),
      .xgmii_txc_o    (vif.xgmii_txc)
  );

  assign vif.start_ok_next = vif.use_mac ? mac_start_ok_next : vif.model_start_ok_next;
  assign vif.tx_end        = vif.use_mac ? mac_tx_end : vif.model_tx_end;
  assign vif.spec_on_wire  = vif.use_mac ? mac_spec_on_wire : 1'b0;

  logic [FREE_W-1:0] bank_free[NUM_SESSIONS];
  logic [RECORD_W:0] rec_free [NUM_SESSIONS];

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_room
    assign bank_free[s] = FREE_W'(BANK_BYTES);
    assign rec_free[s]  = (RECORD_W + 1)'(NUM_RECORDS);
  end

  yl_spec_tx #(
      .NumSessions(NUM_SESSIONS)
  ) u_spec_tx (
      .clk_i               (clk),
      .rst_ni              (vif.rst_n),
      .tick_i              (1'b0),
      .cfg_i               (vif.cfg),
      .sess_cfg_i          (build_cfg),
      .hdr_cfg_i           (hdr_cfg),
      .cmd_i               (vif.cmd),
      .status_i            (arm_status),
      .strat_valid_i       (vif.strat_valid),
      .strat_req_i         (vif.strat_req),
      .strat_ready_o       (vif.strat_ready),
      .strat_rsp_valid_o   (vif.strat_rsp_valid),
      .strat_rsp_o         (vif.strat_rsp),
      .tpl_wr_i            (vif.tpl_wr),
      .tpl_rsp_o           (vif.tpl_rsp),
      .kill_i              ('0),
      .ing_claim_i         ('0),
      .ing_open_i          ('0),
      .rtx_busy_i          ('0),
      .unsent_valid_i      (vif.unsent_valid),
      .bank_free_i         (bank_free),
      .rec_free_i          (rec_free),
      .spec_busy_o         (vif.spec_busy),
      .hdr_valid_o         (vif.hdr_valid),
      .spec_sched_o        (vif.spec_sched),
      .prep_valid_i        (vif.prep_valid),
      .prep_desc_i         (vif.prep_desc),
      .prep_withdraw_i     (prep_withdraw),
      .prep_ready_o        (vif.prep_ready),
      .prep_done_o         (vif.prep_done),
      .frame_ack_o         (vif.frame_ack),
      .tx_start_i          (vif.tx_start),
      .tx_start_spec_i     (vif.tx_start_spec),
      .tx_end_i            (vif.tx_end),
      .spec_on_wire_i      (vif.spec_on_wire),
      .tx_word_valid_o     (vif.tx_word_valid),
      .tx_word_o           (vif.tx_word),
      .late_merge_o        (vif.late_merge),
      .mac_abort_o         (vif.mac_abort),
      .bank_rd_valid_o     (vif.bank_rd_valid),
      .bank_rd_o           (vif.bank_rd),
      .bank_rd_ready_i     (vif.bank_rd_ready),
      .bank_rd_data_valid_i(vif.bank_rd_data_valid),
      .bank_rd_data_i      (vif.bank_rd_data),
      .cap_wr_o            (vif.cap_wr),
      .spec_commit_o       (vif.spec_commit),
      .evt_o               (vif.spec_evt)
  );

  // Select the test from the plusargs
  function automatic test_cfg make_test(string name);
    test_cfg tc = new();
    tc.name = name;
    case (name)
      "basic": ;
      "light": begin
        tc.sessions = 4;
        tc.frames   = 150;
        tc.p_commit = 3;
        tc.p_ctl    = 1;
        tc.p_rtx    = 1;
      end
      "random": begin
        tc.sessions = 32;
        tc.frames   = 1500;
        tc.p_commit = 300;
        tc.p_ctl    = 60;
        tc.p_rtx    = 40;
        tc.p_ack    = 300;
        tc.p_rcv    = 100;
        tc.p_refuse = 250;
        tc.p_reopen = 3;
      end
      "back_to_back": begin
        tc.sessions     = 8;
        tc.frames       = 1000;
        tc.p_commit     = 800;
        tc.p_ctl        = 0;
        tc.p_rtx        = 0;
        tc.p_ack        = 800;
        tc.p_refuse     = 200;
        tc.back_to_back = 1;
      end
      "back_to_back_short": begin
        tc.sessions     = 8;
        tc.frames       = 1500;
        tc.p_commit     = 900;
        tc.p_ctl        = 0;
        tc.p_rtx        = 0;
        tc.p_ack        = 900;
        tc.max_len      = 24;
        tc.p_refuse     = 200;
        tc.back_to_back = 1;
      end
      "aging": begin
        tc.sessions = 8;
        tc.frames   = 1200;
        tc.p_commit = 800;
        tc.p_ctl    = 500;
        tc.p_rtx    = 800;
        tc.p_ack    = 300;
      end
      "csum_zero": begin
        tc.sessions = 2;
        tc.frames   = 300;
        tc.p_commit = 100;
        tc.p_rtx    = 20;
        tc.csum_zero = 1;
      end
      "wrap": begin
        tc.sessions = 4;
        tc.frames   = 600;
        tc.p_commit = 200;
        tc.wrap     = 1;
      end
      "open_late": begin
        tc.sessions  = 4;
        tc.frames    = 150;
        tc.open_late = 1;
      end
      "rtx_covered": begin
        tc.sessions = 4;
        tc.frames   = 600;
        tc.p_commit = 300;
        tc.p_rtx    = 150;
        tc.p_ack    = 100;
        tc.p_cover  = 10;
        tc.wrap     = 1;
      end
      "reset": begin
        tc.sessions  = 8;
        tc.frames    = 600;
        tc.p_commit  = 200;
        tc.p_refuse  = 100;
        tc.reset_mid = 1;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $fatal(1);
      end
    endcase
    return tc;
  endfunction

  initial begin
    string   name;
    int      seed;
    int      use_mac;
    test_cfg tc;
    tx_env   env;
    if (!$value$plusargs("test=%s", name)) name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mac=%d", use_mac)) use_mac = 1;
    vif.use_mac = use_mac[0];
    void'($urandom(seed));
    $display("test %s, seed %0d, %s", name, seed, use_mac ? "yl_mac_tx in the loop" : "MAC model");
    tc  = make_test(name);
    env = new(vif, tc);
    env.run();
    $display("TEST PASSED");
    $finish;
  end

  // Wall-clock watchdog on top of the cycle bound
  initial begin
    #50_000_000;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
