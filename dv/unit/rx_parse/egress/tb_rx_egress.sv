// Receive parser and egress testbench

module tb_rx_egress;
  import yl_pkg::*;
  import tb_rx_parse_pkg::*;

  localparam int StoreBeats = 256;
  localparam int ReadAhead = 3;
  localparam int MaxSegments = 32;
  localparam int VerdictDelay = 2;
  localparam longint WatchdogCycles = 2_000_000;

  logic clk = 1'b0;
  always #5 clk = !clk;

  tb_rx_parse_if vif (.clk(clk));

  always_ff @(posedge clk) begin
    vif.cycle <= vif.cycle + 1;
  end

  len_t                           room;
  rx_verdict_t                    verdict;
  logic        [VerdictDelay-1:0] verdict_valid_q;
  logic        [VerdictDelay-1:0] verdict_good_q;
  logic                           tvalid;
  logic                           tready;
  logic        [            63:0] tdata;
  logic        [             7:0] tkeep;
  logic                           tlast;
  session_t                       tdest;
  logic                           tuser;
  logic                           busy;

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
      .egr_room_i      (room),
      .egr_resv_valid_o(vif.egr_resv_valid),
      .egr_resv_len_o  (vif.egr_resv_len),
      .rx_frame_o      (vif.rx_frame),
      .rx_drop_o       (vif.rx_drop)
  );

  yl_host_egress u_egress (
      .clk_i           (clk),
      .rst_ni          (vif.rst_n),
      .pay_valid_i     (vif.pay_valid),
      .pay_i           (vif.pay),
      .egr_room_o      (room),
      .egr_resv_valid_i(vif.egr_resv_valid),
      .egr_resv_len_i  (vif.egr_resv_len),
      .verdict_i       (verdict),
      .m_rx_tvalid_o   (tvalid),
      .m_rx_tready_i   (tready),
      .m_rx_tdata_o    (tdata),
      .m_rx_tkeep_o    (tkeep),
      .m_rx_tlast_o    (tlast),
      .m_rx_tdest_o    (tdest),
      .m_rx_tuser_o    (tuser),
      .busy_o          (busy)
  );

  // Answer every event with payload two cycles later, in order
  always_ff @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      verdict_valid_q <= '0;
      verdict_good_q  <= '0;
    end else begin
      verdict_valid_q <= {
        verdict_valid_q[VerdictDelay-2:0], vif.rx_evt_valid && vif.rx_evt.has_payload
      };
      verdict_good_q <= {
        verdict_good_q[VerdictDelay-2:0],
        vif.rx_evt.frame_ok && vif.rx_evt.ip_ok && vif.rx_evt.tcp_ok && vif.rx_evt.egress_ok
      };
    end
  end
  assign verdict = '{
          valid: verdict_valid_q[VerdictDelay-1],
          good: verdict_good_q[VerdictDelay-1]
      };

  // Collect delivered segments
  typedef struct {
    session_t session;
    bytes_t   data;
    bit       good;
  } segment_t;

  segment_t delivered     [$];
  bytes_t   out_bytes;
  int       out_beats = 0;

  always @(posedge clk) begin
    if (vif.rst_n && tvalid && tready) begin
      out_beats++;
      for (int i = 0; i < 8; i++) begin
        if (tkeep[i]) out_bytes.push_back(tdata[8*i+:8]);
      end
      if (tlast) begin
        delivered.push_back('{session: tdest, data: out_bytes, good: tuser});
        out_bytes.delete();
      end
    end
  end

  // Stop a hung run
  initial begin
    wait (vif.cycle > WatchdogCycles);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  frame_gen  gen;
  rx_driver  drv;
  rx_monitor mon;
  segment_t  expected     [$];
  int        errors = 0;
  int        refused = 0;
  int        accepted = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("MISMATCH: %s", msg);
  endfunction

  // One ACK segment with a payload of the given size
  function automatic rx_frame make_segment(int bytes, output segment_t seg);
    frame_spec f;
    int s;
    do s = gen.pick_session(); while (!gen.match_en[s] || s == 25 || s == 30);
    f          = gen.good_spec(s);
    f.flags    = 8'h18;
    f.tcp_opts = {};
    f.payload  = gen.random_bytes(bytes);
    seg        = '{session: session_t'(s), data: f.payload, good: 1'b1};
    return gen.build(f, "segment");
  endfunction

  // Send a segment and note whether it must be taken
  task automatic send_segment(int bytes, int gap, bit fits);
    segment_t seg;
    rx_frame  fr;
    int       evt_index;
    fr        = make_segment(bytes, seg);
    evt_index = mon.evts.size();
    drv.send(fr, gap);
    if (fits && bytes != 0) expected.push_back(seg);
    fork
      begin
        automatic int index = evt_index;
        automatic bit want = fits;
        automatic int size = bytes;
        repeat (20) @(negedge clk);
        if (index >= mon.evts.size()) begin
          fail($sformatf("event of a %0d-byte segment missing", size));
        end else if (mon.evts[index].evt.egress_ok != want
                     || mon.evts[index].evt.has_payload != (want && size != 0)) begin
          fail($sformatf(
               "%0d-byte segment: egress_ok %0b has_payload %0b, expected %0b",
               size,
               mon.evts[index].evt.egress_ok,
               mon.evts[index].evt.has_payload,
               want
               ));
        end
      end
    join_none
    if (fits) accepted++;
    else refused++;
  endtask

  // Release the consumer and wait until the egress is empty
  task automatic drain();
    int quiet = 0;
    tready = 1'b1;
    while (quiet < 60) begin
      @(negedge clk);
      quiet = (tvalid || busy || vif.pay_valid || vif.rx_valid) ? 0 : quiet + 1;
    end
  endtask

  // Every taken segment once, whole, in order and good, and nothing else
  task automatic check_delivered(string name);
    if (delivered.size() != expected.size()) begin
      fail($sformatf(
           "%s: %0d segments delivered, %0d expected", name, delivered.size(), expected.size()));
    end
    foreach (expected[i]) begin
      if (i >= delivered.size()) break;
      if (delivered[i].session != expected[i].session || delivered[i].data != expected[i].data
          || !delivered[i].good) begin
        fail($sformatf(
             "%s: segment %0d delivered as s%0d, %0d bytes, tuser %0b, expected s%0d, %0d bytes",
             name,
             i,
             delivered[i].session,
             delivered[i].data.size(),
             delivered[i].good,
             expected[i].session,
             expected[i].data.size()
             ));
      end
    end
    $display("%s: %0d segments delivered, %0d refused so far", name, delivered.size(), refused);
    delivered.delete();
    expected.delete();
  endtask

  // Stall the consumer, fill the store to leave free_beats, then send the target
  task automatic room_case(string name, int free_beats, int target_bytes, int target_gap);
    int fill;
    $display("case %s: %0d free beats, %0d-byte target", name, free_beats, target_bytes);
    tready = 1'b0;
    fill   = StoreBeats + ReadAhead - free_beats;
    while (fill > 0) begin
      int beats = (fill > 150) ? 150 : fill;
      send_segment(8 * beats, 2, 1'b1);
      fill -= beats;
    end
    send_segment(target_bytes, target_gap, target_bytes <= 8 * free_beats);
    repeat (30) @(negedge clk);
    drain();
    send_segment(50, 2, 1'b1);
    drain();
    check_delivered(name);
  endtask

  // Hold every record, then one segment more
  task automatic record_case();
    $display("case record queue: %0d two-beat segments held", MaxSegments);
    tready = 1'b0;
    for (int i = 0; i < MaxSegments; i++) send_segment(16, 2, 1'b1);
    send_segment(16, 2, 1'b0);
    repeat (30) @(negedge clk);
    drain();
    check_delivered("record queue");
  endtask

  // Random sizes and a random consumer, taken segments judged by their events
  task automatic random_case(int count);
    segment_t sent[$];
    int first_evt;
    int taken = 0;
    int left_out = 0;
    bit done = 0;
    $display("case random: %0d segments, random consumer", count);
    first_evt = mon.evts.size();
    fork
      begin
        for (int i = 0; i < count; i++) begin
          segment_t seg;
          rx_frame fr;
          int bytes = chance(20) ? 0 : (chance(30) ? draw(1000, 1460) : draw(1, 400));
          fr = make_segment(bytes, seg);
          drv.send(fr, draw(0, 3));
          sent.push_back(seg);
        end
        done = 1;
      end
      begin
        while (!done) begin
          @(negedge clk);
          tready = chance(10) ? 1'b0 : chance(60);
          if (chance(1)) begin
            tready = 1'b0;
            repeat (draw(50, 400)) @(negedge clk);
          end
        end
      end
    join
    drain();
    if (mon.evts.size() - first_evt != sent.size()) begin
      fail($sformatf("random: %0d events for %0d segments", mon.evts.size() - first_evt, sent.size()
           ));
    end
    foreach (sent[i]) begin
      rx_event_t ev;
      if (first_evt + i >= mon.evts.size()) break;
      ev = mon.evts[first_evt+i].evt;
      if (ev.egress_ok && sent[i].data.size() != 0) begin
        expected.push_back(sent[i]);
        taken++;
      end else if (!ev.egress_ok) begin
        left_out++;
      end
      if (ev.has_payload != (ev.egress_ok && sent[i].data.size() != 0)) begin
        fail($sformatf(
             "random: segment %0d has_payload %0b egress_ok %0b with %0d bytes",
             i,
             ev.has_payload,
             ev.egress_ok,
             sent[i].data.size()
             ));
      end
    end
    refused += left_out;
    accepted += taken;
    $display("random: %0d taken, %0d refused for room", taken, left_out);
    if (left_out == 0 || taken == 0) fail("random: room never ran out, or nothing was taken");
    check_delivered("random");
  endtask

  initial begin
    int seed;
    string mode;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    void'($urandom(seed));
    $display("tb_rx_egress: seed %0d", seed);

    gen               = new("good");
    drv               = new(vif, 0);
    mon               = new(vif);

    vif.rst_n         = 1'b0;
    vif.rx_valid      = 1'b0;
    vif.rx_word       = '0;
    vif.egr_room      = '0;
    vif.cfg           = '0;
    vif.cfg.local_mac = gen.local_mac;
    vif.sess_cfg      = gen.sess;
    vif.match_en      = gen.match_en;
    tready            = 1'b1;

    fork
      mon.run();
    join_none

    repeat (5) @(negedge clk);
    vif.rst_n = 1'b1;
    repeat (5) @(negedge clk);

    if (mode == "random") begin
      random_case(600);
    end else begin
      room_case("full ahead of the header", 0, 40, 3);
      room_case("filled by the segment ahead after the frame starts", 0, 40, 0);
      room_case("short by the last beat", 20, 8 * 20 + 5, 3);
      room_case("short by the last beat, back to back", 7, 8 * 7 + 1, 0);
      room_case("exact fit", 20, 8 * 20, 3);
      room_case("exact fit, back to back", 1, 8, 0);
      room_case("empty segment with no room", 0, 0, 3);
      record_case();
    end

    if (mon.hdrs.size() != mon.evts.size()) begin
      fail($sformatf("%0d headers for %0d events", mon.hdrs.size(), mon.evts.size()));
    end
    $display("tb_rx_egress: %0d segments taken, %0d refused, %0d beats out", accepted, refused,
             out_beats);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1, "mismatch");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
