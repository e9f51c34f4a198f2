// Receive parser unit testbench

module tb_rx_parse;
  import yl_pkg::*;
  import tb_rx_parse_pkg::*;

  localparam longint WatchdogCycles = 3_000_000;
  localparam int DrainCycles = 200;

  logic clk = 1'b0;
  always #5 clk = !clk;

  tb_rx_parse_if vif (.clk(clk));

  always_ff @(posedge clk) begin
    vif.cycle <= vif.cycle + 1;
  end

  yl_rx_parse #(
      .NumSessions(NUM_SESSIONS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (vif.rst_n),
      .cfg_i           (vif.cfg),
      .sess_cfg_i      (vif.tuple_cfg),
      .match_en_i      (vif.match_en),
      .rx_valid_i      (vif.rx_valid),
      .rx_word_i       (vif.rx_word),
      .rx_hint_o       (vif.rx_hint),
      .rx_hdr_valid_o  (vif.rx_hdr_valid),
      .rx_hdr_o        (vif.rx_hdr),
      .rx_evt_valid_o  (vif.rx_evt_valid),
      .rx_evt_o        (vif.rx_evt),
      .pay_valid_o     (vif.pay_valid),
      .pay_o           (vif.pay),
      .egr_room_i      (vif.egr_room),
      .egr_resv_valid_o(vif.egr_resv_valid),
      .egr_resv_len_o  (vif.egr_resv_len),
      .rx_frame_o      (vif.rx_frame),
      .rx_drop_o       (vif.rx_drop)
  );

  // Stop a hung run
  initial begin
    wait (vif.cycle > WatchdogCycles);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // Track the deepest event backlog behind a SYN
  int max_backlog = 0;
  always_ff @(posedge clk) begin
    if (vif.rst_n && int'(dut.evt_count_q) > max_backlog) max_backlog <= int'(dut.evt_count_q);
  end

  frame_gen  gen;
  ref_model  model;
  rx_driver  drv;
  rx_monitor mon;
  scoreboard sb;

  // Send frames with random gaps, then wait for the outputs to drain
  task automatic run_frames(int count, int first_gap, ref rx_frame sent[$]);
    for (int i = 0; i < count; i++) begin
      rx_frame fr = gen.next();
      drv.send(fr, (i == 0) ? first_gap : draw(0, drv.max_gap));
      sent.push_back(fr);
      if ((i + 1) % 1000 == 0) $display("  sent %0d frames, cycle %0d", i + 1, vif.cycle);
    end
    drv.idle(DrainCycles);
  endtask

  function automatic void report_phase(string name);
    $display("%s: %0d frames, %0d events, %0d beats, %0d errors", name, sb.checked_frames,
             sb.events, sb.beats, sb.errors);
    $display("  %0d SYN walks, %0d lost SYNs, SYN event up to %0d cycles after eof", sb.walked,
             sb.lost_syns, sb.max_syn_delay);
    $display("  %0d of %0d last beats in the second cycle after eof, event backlog up to %0d",
             sb.spills, sb.with_payload, max_backlog);
    $display("  %0d hints repeated ahead of queued events", sb.repeats);
    $display("  %0d headers, %0d ahead of a direct event, %0d segments refused for room",
             sb.headers, sb.early_headers, sb.refused);
    $display("  %0d reserved segments cut ahead of their payload", sb.cut_empty);
  endfunction

  initial begin
    int seed;
    int frames;
    int max_gap;
    string mode;
    rx_frame sent[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 1000;
    if (!$value$plusargs("gap=%d", max_gap)) max_gap = 3;
    if (!$value$plusargs("mode=%s", mode)) mode = "mix";
    void'($urandom(seed));
    $display("tb_rx_parse: mode %s, %0d frames, gap 0 to %0d, seed %0d", mode, frames, max_gap,
             seed);

    gen               = new(mode);
    model             = new();
    model.local_mac   = gen.local_mac;
    model.sess        = gen.sess;
    model.match_en    = gen.match_en;
    drv               = new(vif, max_gap);
    mon               = new(vif);
    sb                = new(model);

    vif.rst_n         = 1'b0;
    vif.rx_valid      = 1'b0;
    vif.rx_word       = '0;
    vif.egr_room      = len_t'(2048);
    vif.cfg           = '0;
    vif.cfg.local_mac = gen.local_mac;
    vif.sess_cfg      = gen.sess;
    vif.match_en      = gen.match_en;

    fork
      mon.run();
    join_none

    repeat (5) @(negedge clk);
    vif.rst_n = 1'b1;

    // Traffic
    $display("phase traffic");
    run_frames(frames, draw(0, max_gap), sent);
    sb.check(sent, mon);
    report_phase("traffic");

    // Reset in mid-frame, then a frame in the first cycle after release
    if ($test$plusargs("reset")) begin
      rx_frame after[$];
      $display("phase reset");
      for (int round = 0; round < 20; round++) begin
        rx_frame fr;
        int stop_at;
        fr      = gen.next();
        stop_at = draw(1, fr.words());
        mon.clear();
        fork
          begin
            fork
              drv.send(fr, 0);
              repeat (stop_at) @(negedge clk);
            join_any
            disable fork;
          end
        join
        vif.rst_n    = 1'b0;
        vif.rx_valid = 1'b0;
        repeat (draw(1, 4)) @(negedge clk);
        mon.clear();
        vif.rst_n = 1'b1;
        after.delete();
        run_frames(draw(1, 10), 0, after);
        sb.check(after, mon);
      end
      if (mon.reset_errors != 0) sb.fail($sformatf("%0d outputs during reset", mon.reset_errors));
      report_phase("reset");
    end

    if (sb.errors != 0) begin
      $display("TEST FAILED: %0d mismatches", sb.errors);
      $fatal(1, "mismatch");
    end
    for (int d = 0; d < NUM_RX_DROPS; d++) begin
      $display("  drop %-16s %0d", rx_drop_e'(d), sb.drop_count[d]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
