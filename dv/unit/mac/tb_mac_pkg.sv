// MAC unit testbench classes

package tb_mac_pkg;
  import yl_pkg::*;

  localparam int unsigned LANES = 8;
  localparam int unsigned MIN_GAP = 5;
  localparam int unsigned DIC_LIMIT = 7;
  localparam int unsigned IDEAL_GAP = 12;
  localparam int unsigned MAX_RX_LATENCY = 3;
  localparam int unsigned MIN_PAYLOAD = 60;
  localparam int unsigned MIN_FRAME = 64;
  localparam int unsigned MAX_FRAME = 1522;
  localparam int unsigned MAX_BUILDER_BYTES = 1514;

  typedef byte unsigned bytes_t[$];

  // Report a failure and stop
  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic string show(rx_word_t word);
    return $sformatf(
        "sof %0b eof %0b keep %02h data %016h fcs_bad %0b error %0b runt %0b long %0b",
        word.sof,
        word.eof,
        word.keep,
        word.data,
        word.fcs_bad,
        word.error,
        word.runt,
        word.too_long
    );
  endfunction

  // Table-driven CRC-32, kept apart from the parallel trees of the RTL
  class crc_ref;
    static bit [31:0] table_q[256];
    static bit        ready;

    static function void build();
      bit [31:0] value;
      for (int i = 0; i < 256; i++) begin
        value = i;
        for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hEDB8_8320 : value >> 1;
        table_q[i] = value;
      end
      ready = 1'b1;
    endfunction

    // Return the FCS of the first count bytes
    static function bit [31:0] fcs(bytes_t data, int unsigned count);
      bit [31:0] value;
      if (!ready) build();
      value = '1;
      for (int unsigned i = 0; i < count; i++) begin
        value = table_q[(value[7:0]^data[i])] ^ (value >> 8);
      end
      return ~value;
    endfunction

    static function void append_fcs(ref bytes_t data, input bit [31:0] value);
      for (int i = 0; i < 4; i++) data.push_back(value[8*i+:8]);
    endfunction
  endclass

  // Expected receive output of one frame
  class rx_expect;
    int       id;
    rx_word_t words           [$];
    bit       measure;
    longint   last_byte_cycle;

    // Build the words yl_mac_rx must give for the bytes before the end character
    function new(int id, bytes_t bytes, bit pre_bad, bit term);
      int unsigned        length;
      int unsigned        passed;
      bit                 cut;
      rx_word_t           word;
      bit          [31:0] fcs;
      this.id = id;
      length = bytes.size();
      cut = length > MAX_FRAME;
      passed = cut ? MAX_FRAME : length;
      measure = !cut && length > 0;
      last_byte_cycle = -1;
      for (int unsigned base = 0; base < passed; base += LANES) begin
        word = '0;
        word.sof = base == 0;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (base + lane < passed) begin
            word.keep[lane] = 1'b1;
            word.data[8*lane+:8] = bytes[base+lane];
          end
        end
        if (base + LANES >= passed) begin
          word.eof = 1'b1;
          if (cut) begin
            word.fcs_bad  = 1'b1;
            word.error    = pre_bad;
            word.too_long = 1'b1;
          end else begin
            word.error = pre_bad || !term;
            word.runt  = length < MIN_FRAME;
            if (length < 4) begin
              word.fcs_bad = 1'b1;
            end else begin
              fcs = crc_ref::fcs(bytes, length - 4);
              word.fcs_bad = {bytes[length-1], bytes[length-2], bytes[length-3],
                              bytes[length-4]} != fcs;
            end
          end
        end
        words.push_back(word);
      end
    endfunction
  endclass

  // Compare one receiver against its expected frames
  class rx_monitor;
    string    name;
    rx_expect expected    [$];
    int       frames;
    int       words;
    int       max_latency;
    int       bad_frames;

    function new(string name);
      this.name   = name;
      max_latency = 0;
    endfunction

    function void check(longint cycle, logic valid, rx_word_t word);
      rx_expect front;
      rx_word_t want;
      int       latency;
      if (!valid) return;
      if (expected.size() == 0)
        fail($sformatf("%s: unexpected word %s at cycle %0d", name, show(word), cycle));
      front = expected[0];
      want  = front.words.pop_front();
      if (word !== want) begin
        fail($sformatf(
             "%s: frame %0d word mismatch at cycle %0d\n  got  %p\n  want %p",
             name,
             front.id,
             cycle,
             show(
                 word
             ),
             show(
                 want
             )
             ));
      end
      words++;
      if (word.eof) begin
        if (front.measure) begin
          if (front.last_byte_cycle < 0)
            fail($sformatf("%s: frame %0d end unseen", name, front.id));
          latency = int'(cycle - front.last_byte_cycle);
          if (latency > max_latency) max_latency = latency;
          if (latency > MAX_RX_LATENCY) begin
            fail($sformatf(
                 "%s: frame %0d eof %0d cycles after its last FCS byte", name, front.id, latency));
          end
        end
        if (word.fcs_bad || word.error || word.runt || word.too_long) bad_frames++;
        frames++;
        void'(expected.pop_front());
      end
    endfunction

    function void flush();
      expected.delete();
    endfunction

    function void finish();
      if (expected.size() != 0)
        fail($sformatf("%s: %0d frames never arrived", name, expected.size()));
      if (frames == 0) return;
      $display(
          "[%s] %0d frames, %0d words, %0d flagged bad, worst eof latency %0d cycles (limit %0d)",
          name, frames, words, bad_frames, max_latency, MAX_RX_LATENCY);
    endfunction
  endclass

  // Settings of one test
  class test_cfg;
    string       name;
    int unsigned tx_frames;
    int unsigned tx_short_pct;
    int unsigned tx_spec_pct;
    int unsigned tx_abort_pct;
    int unsigned tx_merge_pct;
    int unsigned tx_delay_pct;
    int unsigned rx_frames;
    int unsigned rx_min_len;
    int unsigned rx_max_len;
    int unsigned rx_long_pct;
    int unsigned rx_runt_pct;
    int unsigned rx_fcs_pct;
    int unsigned rx_error_pct;
    int unsigned rx_preamble_pct;
    int unsigned rx_void_pct;
    int unsigned rx_lane4_pct;
    int unsigned rx_min_gap;
    int unsigned rx_max_gap;
    int unsigned resets;
    longint      max_cycles;

    function new(string name);
      this.name = name;
      tx_frames = 300;
      tx_short_pct = 30;
      tx_spec_pct = 0;
      tx_abort_pct = 0;
      tx_merge_pct = 30;
      tx_delay_pct = 0;
      rx_frames = 300;
      rx_min_len = 64;
      rx_max_len = 1518;
      rx_long_pct = 0;
      rx_runt_pct = 0;
      rx_fcs_pct = 0;
      rx_error_pct = 0;
      rx_preamble_pct = 0;
      rx_void_pct = 0;
      rx_lane4_pct = 50;
      rx_min_gap = MIN_GAP;
      rx_max_gap = 16;
      resets = 0;
      max_cycles = 400000;
      case (name)
        "tx_b2b": begin
          tx_frames = 800;
          rx_frames = 0;
        end
        "tx_spec": begin
          tx_frames = 600;
          tx_spec_pct = 70;
          tx_abort_pct = 70;
          tx_merge_pct = 50;
          tx_delay_pct = 30;
          rx_frames = 0;
        end
        "rx_mix": begin
          tx_frames = 0;
          rx_frames = 1500;
          rx_min_len = 20;
          rx_fcs_pct = 15;
          rx_error_pct = 10;
          rx_preamble_pct = 5;
          rx_runt_pct = 10;
          rx_long_pct = 3;
          rx_min_gap = 1;
          rx_void_pct = 3;
        end
        "rx_line": begin
          tx_frames  = 0;
          rx_frames  = 3000;
          rx_max_len = 64;
          rx_max_gap = IDEAL_GAP;
        end
        "rx_long": begin
          tx_frames   = 0;
          rx_frames   = 400;
          rx_long_pct = 40;
          rx_runt_pct = 30;
          rx_min_len  = 1;
          rx_void_pct = 3;
        end
        "loop": begin
          tx_frames = 800;
          tx_spec_pct = 40;
          tx_abort_pct = 40;
          tx_merge_pct = 40;
          tx_delay_pct = 20;
          rx_frames = 800;
          rx_fcs_pct = 10;
          rx_error_pct = 5;
          rx_runt_pct = 5;
          rx_long_pct = 2;
        end
        "reset": begin
          tx_frames = 400;
          tx_spec_pct = 40;
          tx_abort_pct = 30;
          rx_frames = 400;
          rx_fcs_pct = 10;
          resets = 6;
        end
        default: fail($sformatf("unknown test %s", name));
      endcase
    endfunction
  endclass

  // One frame handed to yl_mac_tx
  class tx_frame;
    int            id;
    bytes_t        data;
    bytes_t        merged;
    bit     [ 7:0] merge_mask[int];
    bit     [63:0] merge_data[int];
    bit            spec;
    int            abort_offset;
    longint        start_cycle;
    bit            earliest;
    bit            aborted;
    int            sent_words;

    function int last_word();
      return (data.size() - 1) / LANES;
    endfunction

    function bit abort_honored();
      return spec && abort_offset >= 1 && abort_offset <= last_word() + 1;
    endfunction

    // A cancel in the start cycle withdraws the frame before its preamble
    function bit withdrawn();
      return spec && abort_offset == 0;
    endfunction
  endclass

  // Draw builder frames
  class tx_generator;
    test_cfg cfg;
    int      next_id;

    function new(test_cfg cfg);
      this.cfg = cfg;
    endfunction

    function tx_frame make();
      tx_frame           frame;
      int unsigned       length;
      int unsigned       words;
      int unsigned       merges;
      int                word;
      bit          [7:0] keep;
      frame = new();
      frame.id = next_id++;
      if (chance(cfg.tx_short_pct)) length = pick(1, 72);
      else if (chance(80)) length = pick(73, 600);
      else length = pick(601, MAX_BUILDER_BYTES);
      for (int unsigned i = 0; i < length; i++) frame.data.push_back(8'($urandom));
      frame.merged = frame.data;
      words = (length + LANES - 1) / LANES;

      // Late bytes replace placeholders inside builder bytes only
      if (chance(cfg.tx_merge_pct)) begin
        merges = pick(1, 3);
        for (int unsigned m = 0; m < merges; m++) begin
          word = int'(pick(0, words - 1));
          if (frame.merge_mask.exists(word)) continue;
          keep = '0;
          for (int unsigned lane = 0; lane < LANES; lane++)
          keep[lane] = word * LANES + lane < length;
          frame.merge_mask[word] = 8'($urandom) & keep;
          frame.merge_data[word] = {$urandom, $urandom};
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (frame.merge_mask[word][lane]) begin
              frame.merged[word*LANES+lane] = frame.merge_data[word][8*lane+:8];
            end
          end
        end
      end

      // Pick the abort cycle, honored or not
      frame.spec = chance(cfg.tx_spec_pct);
      frame.abort_offset = -1;
      if (chance(cfg.tx_abort_pct)) begin
        case (pick(
            0, 5
        ))
          0: frame.abort_offset = 0;
          1: frame.abort_offset = 1;
          2: frame.abort_offset = frame.last_word() + 1;
          3: frame.abort_offset = frame.last_word() + 2;
          default: frame.abort_offset = int'(pick(1, frame.last_word() + 2));
        endcase
      end
      return frame;
    endfunction
  endclass

  typedef struct {
    longint cycle;
    bit     aborted;
  } tx_end_expect_t;

  // Builder model driving yl_mac_tx
  class tx_driver;
    virtual mac_if  vif;
    test_cfg        cfg;
    tx_frame        pending              [$];
    tx_frame        started              [$];
    tx_frame        current;
    tx_end_expect_t ends                 [$];
    bit             ok_prev;
    bit             ok_prev2;
    int             delay;
    int             frames_started;
    int             withdrawals;
    bit             after_withdraw;
    int             abort_counts[string];

    function new(virtual mac_if vif, test_cfg cfg);
      this.vif = vif;
      this.cfg = cfg;
    endfunction

    function void quiet();
      vif.tx_start = 1'b0;
      vif.tx_start_spec = 1'b0;
      vif.tx_word_valid = 1'b0;
      vif.tx_word = '0;
      vif.late_merge = '0;
      vif.abort = 1'b0;
    endfunction

    // Drop the frame in progress when reset cuts it
    function void flush();
      current = null;
      started.delete();
      ends.delete();
      ok_prev  = 1'b0;
      ok_prev2 = 1'b0;
      after_withdraw = 1'b0;
    endfunction

    function void present(int word, bit start);
      tx_word_t value;
      value = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (word * LANES + lane < current.data.size()) begin
          value.keep[lane] = 1'b1;
          value.data[8*lane+:8] = current.data[word*LANES+lane];
        end
      end
      value.last = word == current.last_word();
      vif.tx_word_valid = 1'b1;
      vif.tx_word = value;
      vif.tx_start = start;
      vif.tx_start_spec = start && current.spec;
    endfunction

    function void step(longint cycle);
      int offset;
      int merge_word;
      quiet();

      // Act on the frame already started
      if (current != null) begin
        offset = int'(cycle - current.start_cycle);
        if (offset == current.abort_offset) vif.abort = 1'b1;
        merge_word = offset - 1;
        if (current.merge_mask.exists(
                merge_word
            ) && !(current.aborted && offset > current.abort_offset)) begin
          vif.late_merge.mask = current.merge_mask[merge_word];
          vif.late_merge.data = current.merge_data[merge_word];
        end
        if (offset <= current.last_word() && !(current.aborted && offset > current.abort_offset)) begin
          present(offset, 1'b0);
        end
      end

      // Start the next frame once the MAC allows it
      if (delay > 0) delay--;
      if (ok_prev && pending.size() > 0 && delay == 0) begin
        current = pending.pop_front();
        current.start_cycle = cycle;

        // The slot of a withdrawn start goes unused, so the next gap is longer and the deficit clears
        current.earliest = !ok_prev2 && !after_withdraw;
        after_withdraw = current.withdrawn();
        current.aborted = current.abort_honored() || current.withdrawn();
        current.sent_words = current.aborted ? current.abort_offset - 1 : current.last_word() + 1;
        if (current.aborted) ends.push_back('{cycle + current.abort_offset + 1, 1'b1});
        else ends.push_back('{cycle + current.last_word() + 2, 1'b0});
        if (current.withdrawn()) withdrawals++;
        else started.push_back(current);
        frames_started++;
        if (current.abort_offset >= 0) begin
          if (!current.spec) abort_counts["ignored, not speculative"]++;
          else if (current.abort_offset == 0) abort_counts["withdrawn in the start cycle"]++;
          else if (current.abort_offset == 1) abort_counts["on the preamble"]++;
          else if (current.abort_offset == current.last_word() + 1) abort_counts["last chance"]++;
          else if (current.abort_offset == current.last_word() + 2) abort_counts["too late"]++;
          else abort_counts["mid-frame"]++;
        end
        present(0, 1'b1);
        if (current.abort_offset == 0) vif.abort = 1'b1;
        if (chance(cfg.tx_delay_pct)) delay = int'(pick(1, 12));
      end
    endfunction

    function void observe();
      ok_prev2 = ok_prev;
      ok_prev  = vif.start_ok_next;
    endfunction
  endclass

  // Decode the transmit lane and check every frame and gap
  class tx_monitor;
    virtual mac_if vif;
    tx_driver      driver;
    rx_monitor     loop;
    bit            in_frame;
    tx_frame       frame;
    bytes_t        bytes;
    bytes_t        want;
    rx_expect      loop_item;
    bit            have_gap;
    int            gap;
    int            end_lane;
    int            dic;
    longint        frames;
    longint        aborted;
    longint        padded;
    longint        earliest_gaps;
    longint        earliest_gap_bytes;
    longint        idle_words_seen;
    longint        idle_words_needed;
    longint        min_gap_seen;
    longint        run_ahead;
    longint        runs;
    longint        last_byte_cycle;

    function new(virtual mac_if vif, tx_driver driver, rx_monitor loop);
      this.vif = vif;
      this.driver = driver;
      this.loop = loop;
      min_gap_seen = 1000;
      flush();
    endfunction

    function void flush();
      in_frame = 1'b0;
      have_gap = 1'b0;
      dic = 0;
      run_ahead = 0;
      bytes.delete();
    endfunction

    // Shortest gap the deficit idle count allows after /T/ in lane end
    function int expected_gap(int end_at, output int next_dic);
      for (int g = MIN_GAP; g < MIN_GAP + 2 * LANES + IDEAL_GAP; g++) begin
        if ((end_at + g) % LANES == 0) begin
          if (g < IDEAL_GAP) begin
            if (dic + IDEAL_GAP - g <= DIC_LIMIT) begin
              next_dic = dic + IDEAL_GAP - g;
              return g;
            end
          end else begin
            next_dic = (dic > g - IDEAL_GAP) ? dic - (g - IDEAL_GAP) : 0;
            return g;
          end
        end
      end
      fail("no legal gap");
      return 0;
    endfunction

    function void check_gap(tx_frame next);
      int want;
      int next_dic;
      if (!have_gap) begin
        runs++;
        return;
      end
      want = expected_gap(end_lane, next_dic);
      if (gap < MIN_GAP) fail($sformatf("gap of %0d bytes before frame %0d", gap, next.id));
      if (gap < min_gap_seen) min_gap_seen = gap;
      if (next.earliest) begin
        if (gap != want) begin
          fail($sformatf(
               "frame %0d started at once but gap is %0d bytes, deficit count gives %0d",
               next.id,
               gap,
               want
               ));
        end
        earliest_gaps++;
        earliest_gap_bytes += gap;
        idle_words_seen += (gap - (LANES - end_lane)) / LANES;
        idle_words_needed += (want - (LANES - end_lane)) / LANES;
        run_ahead += IDEAL_GAP - gap;
        if (run_ahead > DIC_LIMIT)
          fail($sformatf("gaps run %0d bytes short of 12 each", run_ahead));
        dic = next_dic;
      end else begin
        if (gap < want + int'(LANES)) begin
          fail($sformatf("frame %0d started late yet gap is only %0d bytes", next.id, gap));
        end
        run_ahead = 0;
        runs++;
        dic = 0;
      end
    endfunction

    // Bytes the frame must carry on the wire, FCS included
    function bytes_t wire_bytes(tx_frame frame);
      bytes_t want;
      if (frame.aborted) begin
        for (int i = 0; i < frame.sent_words * int'(LANES); i++) want.push_back(frame.merged[i]);
        crc_ref::append_fcs(want, ~crc_ref::fcs(want, want.size()));
      end else begin
        want = frame.merged;
        while (want.size() < MIN_PAYLOAD) want.push_back(8'h00);
        crc_ref::append_fcs(want, crc_ref::fcs(want, want.size()));
      end
      return want;
    endfunction

    // Expect the frame at the looped receiver from its /S/ on
    function void begin_frame();
      want = wire_bytes(frame);
      loop_item = new(frame.id, want, 1'b0, !frame.aborted);
      loop.expected.push_back(loop_item);
    endfunction

    // Compare a finished frame with the builder bytes
    function void finish_frame(bit error_end);
      if (frame.aborted != error_end) begin
        fail($sformatf("frame %0d ended with %s", frame.id, error_end ? "/E/" : "/T/"));
      end
      if (bytes != want) begin
        fail($sformatf(
             "frame %0d: %0d bytes on the wire, %0d expected, or content differs",
             frame.id,
             bytes.size(),
             want.size()
             ));
      end
      if (frame.aborted) aborted++;
      else if (frame.merged.size() < MIN_PAYLOAD) padded++;
      frames++;
      loop_item.last_byte_cycle = last_byte_cycle;
      bytes.delete();
    endfunction

    function void step(longint cycle);
      bit                   word_in_spec;
      logic           [7:0] value;
      logic                 control;
      tx_end_expect_t       end_want;

      // Frame end report
      if (driver.ends.size() > 0 && driver.ends[0].cycle < cycle) begin
        fail($sformatf("tx_end missing at cycle %0d", driver.ends[0].cycle));
      end
      if (vif.tx_end.valid) begin
        if (driver.ends.size() == 0) fail($sformatf("stray tx_end at cycle %0d", cycle));
        end_want = driver.ends.pop_front();
        if (end_want.cycle != cycle || end_want.aborted != vif.tx_end.aborted) begin
          fail($sformatf(
               "tx_end at cycle %0d aborted %0b, expected cycle %0d aborted %0b",
               cycle,
               vif.tx_end.aborted,
               end_want.cycle,
               end_want.aborted
               ));
        end
      end

      word_in_spec = in_frame && frame.spec;
      for (int lane = 0; lane < int'(LANES); lane++) begin
        value   = vif.txd[8*lane+:8];
        control = vif.txc[lane];
        if (!in_frame) begin
          if (control && value == XGMII_IDLE) begin
            gap++;
          end else if (lane == 0 && control && value == XGMII_START) begin
            if (vif.txd[63:8] != {ETH_SFD, {6{ETH_PREAMBLE}}} || vif.txc[7:1] != 7'h00) begin
              fail($sformatf("bad preamble word %h/%h at cycle %0d", vif.txd, vif.txc, cycle));
            end
            if (driver.started.size() == 0) fail($sformatf("stray /S/ at cycle %0d", cycle));
            frame = driver.started.pop_front();
            check_gap(frame);
            begin_frame();
            in_frame = 1'b1;
            word_in_spec = frame.spec;
            break;
          end else begin
            fail($sformatf(
                 "lane %0d holds %h/%0b between frames at cycle %0d", lane, value, control, cycle));
          end
        end else if (!control) begin
          bytes.push_back(value);
          last_byte_cycle = cycle;
        end else if (value == XGMII_TERM || value == XGMII_ERROR) begin
          in_frame = 1'b0;
          have_gap = 1'b1;
          gap = 1;
          end_lane = lane;
          finish_frame(value == XGMII_ERROR);
        end else begin
          fail($sformatf("control %h in lane %0d inside frame at cycle %0d", value, lane, cycle));
        end
      end

      if (vif.spec_on_wire !== word_in_spec) begin
        fail($sformatf(
             "spec_on_wire %0b at cycle %0d, expected %0b", vif.spec_on_wire, cycle, word_in_spec));
      end
    endfunction

    function void finish();
      real average;
      real floor;
      if (driver.frames_started == 0) return;
      if (in_frame || driver.started.size() != 0) fail("transmit frames left unfinished");
      if (driver.ends.size() != 0) fail("tx_end reports missing");
      average = earliest_gaps > 0 ? real'(earliest_gap_bytes) / real'(earliest_gaps) : 0.0;
      $display("[tx] %0d frames on the wire, %0d aborted, %0d padded", frames, aborted, padded);
      $display("[tx] %0d back-to-back gaps: idle words %0d, minimum the gap needs %0d",
               earliest_gaps, idle_words_seen, idle_words_needed);
      $display("[tx] back-to-back gap average %0.3f bytes, shortest gap %0d bytes (floor %0d)",
               average, min_gap_seen, MIN_GAP);
      if (idle_words_seen != idle_words_needed) fail("idle words beyond the gap");
      // Each run of back-to-back frames may end at most DIC_LIMIT bytes ahead
      floor = earliest_gaps > 0 ?
          real'(IDEAL_GAP) - real'(DIC_LIMIT * runs) / real'(earliest_gaps) : 0.0;
      $display("[tx] %0d runs of back-to-back frames, average floor %0.3f", runs, floor);
      if (earliest_gaps >= 200 && (average < floor || average > 12.25)) begin
        fail($sformatf("gap average %0.3f is not 12", average));
      end
    endfunction
  endclass

  typedef struct {
    bit           control;
    byte unsigned value;
    int           mark;
  } lane_t;

  // Build the receive lane from random frames
  class rx_driver;
    virtual mac_if vif;
    test_cfg       cfg;
    rx_monitor     monitor;
    lane_t         line         [$];
    rx_expect      by_id[int];
    int            since_end;
    longint        lane_count;
    int            made;
    int            lane4_starts;
    int            lane0_starts;
    int            short_gaps;
    int            voids;

    function new(virtual mac_if vif, test_cfg cfg, rx_monitor monitor);
      this.vif = vif;
      this.cfg = cfg;
      this.monitor = monitor;
      since_end = 100;
    endfunction

    function void push(bit control, byte unsigned value, int mark = -1);
      line.push_back('{control, value, mark});
      lane_count++;
      since_end++;
    endfunction

    function void flush();
      line.delete();
      by_id.delete();
      since_end  = 100;
      lane_count = 0;
    endfunction

    function void add_frame();
      int unsigned length;
      int unsigned min_gap;
      bit          lane0;
      bit          pre_bad;
      bit          term;
      bit          voided;
      int          void_at;
      int unsigned cut_at;
      bytes_t      bytes;
      bytes_t      seen;
      rx_expect    item;
      int          position;

      // Gap and start lane
      min_gap = pick(cfg.rx_min_gap, cfg.rx_max_gap);
      if (chance(3)) min_gap = pick(20, 80);
      lane0 = !chance(cfg.rx_lane4_pct);
      while (since_end < int'(min_gap) || lane_count % 4 != 0 || (lane0 && lane_count % LANES != 0)) begin
        push(1'b1, XGMII_IDLE);
      end
      if (lane_count % LANES == 0) lane0_starts++;
      else lane4_starts++;
      if (since_end < int'(MIN_GAP)) short_gaps++;

      // Preamble
      pre_bad  = chance(cfg.rx_preamble_pct);
      position = int'(pick(0, 6));
      voided   = chance(cfg.rx_void_pct);
      void_at  = (voided && chance(50)) ? int'(pick(0, 6)) : -1;
      push(1'b1, XGMII_START);
      for (int i = 0; i < 7; i++) begin
        if (i == void_at) push(1'b1, XGMII_ERROR);
        else
          push(1'b0,
               (i == 6 ? ETH_SFD : ETH_PREAMBLE) ^ ((pre_bad && i == position) ? 8'h10 : 8'h00));
      end

      // A control in the preamble drops the start, and an empty frame gives nothing
      if (voided) begin
        if (void_at >= 0) for (int i = 0; i < 20; i++) push(1'b0, 8'($urandom));
        push(1'b1, XGMII_TERM);
        since_end = 1;
        voids++;
        made++;
        return;
      end

      // Frame bytes with FCS
      if (chance(cfg.rx_long_pct)) length = pick(MAX_FRAME - 2, MAX_FRAME + 80);
      else if (chance(cfg.rx_runt_pct)) length = pick(cfg.rx_min_len, MIN_FRAME);
      else length = pick(cfg.rx_min_len > MIN_FRAME ? cfg.rx_min_len : MIN_FRAME, cfg.rx_max_len);
      for (int unsigned i = 0; i + 4 < length; i++) bytes.push_back(8'($urandom));
      if (length >= 4) crc_ref::append_fcs(bytes, crc_ref::fcs(bytes, bytes.size()));
      else for (int unsigned i = 0; i < length; i++) bytes.push_back(8'($urandom));
      if (chance(cfg.rx_fcs_pct)) begin
        position = int'(pick(0, bytes.size() - 1));
        bytes[position] ^= 8'(1 << pick(0, 7));
      end

      // An error character ends the frame early
      term   = 1'b1;
      cut_at = bytes.size();
      if (chance(cfg.rx_error_pct) && bytes.size() > 1) begin
        term   = 1'b0;
        cut_at = pick(1, bytes.size() - 1);
      end
      for (int unsigned i = 0; i < cut_at; i++) seen.push_back(bytes[i]);
      item = new(made, seen, pre_bad, term);
      monitor.expected.push_back(item);
      by_id[made] = item;

      for (int unsigned i = 0; i < bytes.size(); i++) begin
        if (i == cut_at) push(1'b1, XGMII_ERROR);
        else push(1'b0, bytes[i], (i + 1 == cut_at) ? made : -1);
      end
      push(1'b1, XGMII_TERM);
      since_end = 1;
      made++;
    endfunction

    function void step(longint cycle);
      lane_t item;
      while (line.size() < int'(LANES)) begin
        if (made < int'(cfg.rx_frames)) add_frame();
        else push(1'b1, XGMII_IDLE);
      end
      for (int lane = 0; lane < int'(LANES); lane++) begin
        item = line.pop_front();
        vif.rxc[lane] = item.control;
        vif.rxd[8*lane+:8] = item.value;
        if (item.mark >= 0 && by_id.exists(item.mark)) by_id[item.mark].last_byte_cycle = cycle;
      end
    endfunction

    function void quiet();
      vif.rxc = '1;
      vif.rxd = {LANES{XGMII_IDLE}};
    endfunction
  endclass

  // Run one test
  class mac_env;
    virtual mac_if vif;
    test_cfg       cfg;
    tx_generator   generator;
    tx_driver      tx_drv;
    tx_monitor     tx_mon;
    rx_driver      rx_drv;
    rx_monitor     rx_mon;
    rx_monitor     loop_mon;
    longint        cycle;
    longint        reset_at  [$];

    function new(virtual mac_if vif, test_cfg cfg);
      this.vif = vif;
      this.cfg = cfg;
      generator = new(cfg);
      tx_drv = new(vif, cfg);
      rx_mon = new("rx");
      loop_mon = new("loop");
      tx_mon = new(vif, tx_drv, loop_mon);
      rx_drv = new(vif, cfg, rx_mon);
      for (int unsigned i = 0; i < cfg.tx_frames; i++) tx_drv.pending.push_back(generator.make());
    endfunction

    function bit done();
      return tx_drv.pending.size() == 0 && tx_drv.started.size() == 0 && tx_drv.ends.size() == 0 &&
          rx_drv.made >= int'(cfg.rx_frames) && rx_mon.expected.size() == 0 &&
          loop_mon.expected.size() == 0 && !tx_mon.in_frame;
    endfunction

    // Hold reset, checking /E/ on the lane and nothing from the receivers
    task hold_reset(int cycles);
      vif.rst_n = 1'b0;
      tx_drv.quiet();
      rx_drv.quiet();
      for (int i = 0; i < cycles + 1; i++) begin
        #1;
        if (vif.txd !== {LANES{XGMII_ERROR}} || vif.txc !== 8'hFF) fail("lane not /E/ in reset");
        if (vif.rx_valid || vif.loop_valid || vif.start_ok_next || vif.tx_end.valid) begin
          fail("output active in reset");
        end
        if (i == cycles) break;
        @(negedge vif.clk);
        cycle++;
      end
      vif.rst_n = 1'b1;
      tx_drv.flush();
      tx_mon.flush();
      rx_drv.flush();
      rx_mon.flush();
      loop_mon.flush();
    endtask

    task run();
      longint next_reset;
      int     resets_done;
      $display("[env] test %s: %0d transmit frames, %0d receive frames", cfg.name, cfg.tx_frames,
               cfg.rx_frames);
      vif.rst_n = 1'b0;
      tx_drv.quiet();
      rx_drv.quiet();
      repeat (3) @(negedge vif.clk);
      hold_reset(2);
      next_reset = cfg.resets > 0 ? longint'(pick(500, 3000)) : -1;

      while (!done()) begin
        @(negedge vif.clk);
        cycle++;
        if (cycle > cfg.max_cycles)
          fail($sformatf("watchdog: test still running at cycle %0d", cycle));

        // Reset in mid-traffic, then start both lanes in the first cycle after it
        if (cycle == next_reset) begin
          $display("[env] cycle %0d: reset %0d in mid-traffic", cycle, resets_done + 1);
          hold_reset(int'(pick(1, 5)));
          resets_done++;
          next_reset = resets_done < int'(cfg.resets) ? cycle + longint'(pick(800, 3000)) : -1;
          rx_drv.since_end = 100;
          rx_drv.step(cycle);
          tx_drv.step(cycle);
          #1;
          if (vif.txd !== {LANES{XGMII_ERROR}}) fail("lane left /E/ before the first clock");
          tx_drv.observe();
          rx_mon.check(cycle, vif.rx_valid, vif.rx_word);
          loop_mon.check(cycle, vif.loop_valid, vif.loop_word);
          continue;
        end

        tx_drv.step(cycle);
        rx_drv.step(cycle);
        #1;
        tx_mon.step(cycle);
        tx_drv.observe();
        rx_mon.check(cycle, vif.rx_valid, vif.rx_word);
        loop_mon.check(cycle, vif.loop_valid, vif.loop_word);
        if (cycle % 20000 == 0) begin
          $display("[env] cycle %0d: %0d frames sent, %0d received, %0d looped back", cycle,
                   tx_mon.frames, rx_mon.frames, loop_mon.frames);
        end
      end

      // Let the lanes settle, nothing more may appear
      repeat (20) begin
        @(negedge vif.clk);
        cycle++;
        tx_drv.step(cycle);
        rx_drv.step(cycle);
        #1;
        tx_mon.step(cycle);
        tx_drv.observe();
        rx_mon.check(cycle, vif.rx_valid, vif.rx_word);
        loop_mon.check(cycle, vif.loop_valid, vif.loop_word);
      end

      $display("[env] finished after %0d cycles, %0d resets", cycle, resets_done);
      if (cfg.rx_frames > 0) begin
        $display("[rx] %0d starts in lane 0, %0d in lane 4, %0d after a gap under %0d bytes",
                 rx_drv.lane0_starts, rx_drv.lane4_starts, rx_drv.short_gaps, MIN_GAP);
        $display("[rx] %0d starts dropped in the preamble or empty", rx_drv.voids);
        if (rx_drv.lane0_starts == 0 || rx_drv.lane4_starts == 0) begin
          fail("receive starts did not cover both lanes");
        end
      end
      foreach (tx_drv.abort_counts[kind]) begin
        $display("[tx] aborts %s: %0d", kind, tx_drv.abort_counts[kind]);
      end
      if (cfg.name == "tx_spec" && (!tx_drv.abort_counts.exists("withdrawn in the start cycle") ||
                                    !tx_drv.abort_counts.exists("on the preamble"))) begin
        fail("no withdrawn start or no abort on the preamble");
      end
      tx_mon.finish();
      rx_mon.finish();
      loop_mon.finish();
      if (cfg.resets != 0 && resets_done != int'(cfg.resets)) fail("resets not all applied");
    endtask
  endclass

endpackage
