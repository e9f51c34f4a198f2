// 25GMII receive driver and transmit monitor

localparam bit [7:0] XG_IDLE  = 8'h07;
localparam bit [7:0] XG_START = 8'hFB;
localparam bit [7:0] XG_TERM  = 8'hFD;
localparam bit [7:0] XG_ERROR = 8'hFE;

// Transmit deficit idle count bound of the eight-lane grid (clause 81.3.1.4)
localparam int TX_DEFICIT_MAX = 7;

typedef enum int {
  RX_GOOD,
  RX_BAD_FCS,
  RX_ERROR_CHAR,
  RX_RUNT,
  RX_IP_CSUM,
  RX_TCP_CSUM,
  RX_NO_MATCH,
  RX_NOT_TCP,
  RX_NOT_IPV4,
  RX_WRONG_MAC
} rx_fault_e;

class yl_rx_item;
  bytes_t      frame;
  bytes_t      on_lane;
  rx_fault_e   fault = RX_GOOD;
  int          error_at = -1;
  bit          no_pad;
  int unsigned extra_idle;
  int          session = -1;
  yl_frame     tcp;
  longint      start_lane;
  longint      fcs_lane;
  longint      start_cycle = -1;
  longint      fcs_cycle = -1;
endclass

// Builds the lane stream with the clause 46 deficit idle count, /S/ on a 4-lane boundary
class yl_xgmii_rx_driver;
  virtual yl_xgmii_if vif;
  mailbox #(yl_rx_item) pending;
  mailbox #(yl_rx_item) sent;
  bit [8:0]  lanes[$];
  yl_rx_item on_wire[$];
  longint    lane_count;
  longint    last_term = -1;
  int        deficit;
  int unsigned frames;

  function new(virtual yl_xgmii_if vif);
    this.vif = vif;
    pending  = new();
    sent     = new();
  endfunction

  function void idle();
    vif.d <= {8{XG_IDLE}};
    vif.c <= 8'hFF;
  endfunction

  function void queue_frame(yl_rx_item item);
    bytes_t lane_bytes;
    longint start;
    longint first;
    int     gap;

    lane_bytes = item.frame;
    if (!item.no_pad) while (lane_bytes.size() < 60) lane_bytes.push_back(8'd0);
    append_fcs(lane_bytes);
    if (item.fault == RX_BAD_FCS) lane_bytes[lane_bytes.size()-1] ^= 8'h5A;
    item.on_lane = lane_bytes;

    // Place /S/ at the earliest legal 4-lane boundary
    first = lane_count + lanes.size();
    if (last_term < 0) begin
      start = (first + 3) / 4 * 4;
    end else begin
      longint candidate;
      int     below;
      candidate = last_term + 12;
      below = int'(candidate % 4);
      if (deficit + below <= 3) start = candidate - below;
      else start = candidate + (4 - below) % 4;
      start += 4 * item.extra_idle;
      while (start < first) start += 4;
    end
    gap = (last_term < 0) ? 12 : int'(start - last_term);
    deficit = (deficit + 12 - gap > 0) ? deficit + 12 - gap : 0;
    while (lane_count + lanes.size() < start) lanes.push_back({1'b1, XG_IDLE});

    item.start_lane = start;
    lanes.push_back({1'b1, XG_START});
    repeat (6) lanes.push_back({1'b0, 8'h55});
    lanes.push_back({1'b0, 8'hD5});
    item.fcs_lane = -1;
    foreach (lane_bytes[i]) begin
      if (i == item.error_at) begin
        lanes.push_back({1'b1, XG_ERROR});
        item.fcs_lane = lane_count + lanes.size() - 1;
      end else begin
        lanes.push_back({1'b0, lane_bytes[i]});
      end
    end

    // Stamp the frame's end at its /E/, where the receiver ends it, else at the last FCS byte
    if (item.fcs_lane < 0) item.fcs_lane = lane_count + lanes.size() - 1;
    last_term = lane_count + lanes.size();
    lanes.push_back({1'b1, XG_TERM});
    on_wire.push_back(item);
    frames++;
  endfunction

  task automatic run();
    forever begin
      bit [63:0] data;
      bit [7:0]  ctrl;
      yl_rx_item item;

      @(posedge vif.clk);
      while (lanes.size() < 8 && pending.try_get(item)) queue_frame(item);
      for (int lane = 0; lane < 8; lane++) begin
        bit [8:0] entry;
        entry = (lanes.size() != 0) ? lanes.pop_front() : {1'b1, XG_IDLE};
        ctrl[lane] = entry[8];
        data[8*lane+:8] = entry[7:0];
      end
      vif.d <= data;
      vif.c <= ctrl;

      // Stamp the cycles of /S/ and of the last FCS byte
      foreach (on_wire[i]) begin
        if (on_wire[i].start_cycle < 0 && on_wire[i].start_lane < lane_count + 8)
          on_wire[i].start_cycle = now_cycle();
        if (on_wire[i].fcs_cycle < 0 && on_wire[i].fcs_lane < lane_count + 8)
          on_wire[i].fcs_cycle = now_cycle();
      end
      while (on_wire.size() != 0 && on_wire[0].fcs_cycle >= 0) sent.put(on_wire.pop_front());
      lane_count += 8;
    end
  endtask
endclass

class yl_tx_item;
  bytes_t frame;
  bytes_t lane_bytes;
  bit     fcs_ok;
  bit     aborted;
  bit     abort_ok;
  longint start_cycle;
  longint end_cycle;
  int     gap;
  int     extra_gap;
  int     words;
endclass

class yl_xgmii_tx_monitor;
  virtual yl_xgmii_if vif;
  virtual yl_misc_if  misc;
  mailbox #(yl_tx_item) frames;
  string     errors[$];
  longint    lane_count;
  longint    last_term = -1;
  int        deficit;
  bit        in_frame;
  int        preamble_lane;
  bytes_t    bytes;
  longint    start_cycle;
  int        start_gap;
  int        start_extra;
  bit        reset_seen_error;
  int unsigned count;
  int unsigned aborted;
  int unsigned reset_cycles;
  int          reset_hold;

  function new(virtual yl_xgmii_if vif, virtual yl_misc_if misc);
    this.vif  = vif;
    this.misc = misc;
    frames    = new();
  endfunction

  function void error(string text);
    if (errors.size() < 50) errors.push_back($sformatf("cycle %0d: %s", now_cycle() - 1, text));
  endfunction

  // Smallest legal gap that lands /S/ in lane 0
  function int min_gap(longint term, int debt);
    int gap;
    gap = 12 - TX_DEFICIT_MAX + debt;
    while ((term + gap) % 8 != 0) gap++;
    return gap;
  endfunction

  function void finish_frame(bit was_aborted);
    yl_tx_item item;
    bit [31:0] fcs;
    bit [31:0] seen;
    int        size;

    item             = new();
    item.aborted     = was_aborted;
    item.start_cycle = start_cycle;
    item.end_cycle   = now_cycle() - 1;
    item.gap         = start_gap;
    item.extra_gap   = start_extra;
    item.words       = int'(item.end_cycle - item.start_cycle + 1);
    size = bytes.size();
    if (size < 4) begin
      error($sformatf("frame of %0d bytes", size));
      return;
    end
    fcs  = crc32(bytes, 0, size - 4);
    seen = {bytes[size-1], bytes[size-2], bytes[size-3], bytes[size-4]};
    item.fcs_ok   = (fcs == seen);
    item.abort_ok = was_aborted && (seen == ~fcs);
    item.lane_bytes     = bytes;
    for (int i = 0; i < size - 4; i++) item.frame.push_back(bytes[i]);
    if (!was_aborted) begin
      if (!item.fcs_ok) error($sformatf("FCS %08x, expected %08x", seen, fcs));
      if (size < 64) error($sformatf("frame of %0d bytes with FCS, below 64", size));
      if (size > 1522) error($sformatf("frame of %0d bytes with FCS, above 1522", size));
    end else begin
      aborted++;
      if (!item.abort_ok) error($sformatf("aborted frame ends with %08x, expected %08x", seen, ~fcs));
    end
    count++;
    void'(frames.try_put(item));
  endfunction

  task automatic run();
    forever begin
      bit [63:0] data;
      bit [7:0]  ctrl;

      @(posedge vif.clk);
      data = vif.d;
      ctrl = vif.c;

      // Reset shows /E/ in every lane up to the third edge that samples rst_ni high
      if (!misc.rst_n) reset_hold = RESET_RELEASE_EDGES;
      if (reset_hold != 0) begin
        reset_hold--;
        reset_cycles++;
        if (ctrl != 8'hFF || data != {8{XG_ERROR}}) begin
          if (!reset_seen_error) error($sformatf("lane %016x/%02x in reset, expected /E/", data, ctrl));
          reset_seen_error = 1;
        end
        in_frame   = 0;
        last_term  = -1;
        deficit    = 0;
        lane_count += 8;
        continue;
      end

      for (int lane = 0; lane < 8; lane++) begin
        bit [7:0] value;
        bit       control;
        longint   position;
        value    = data[8*lane+:8];
        control  = ctrl[lane];
        position = lane_count + lane;
        if (preamble_lane > 0) begin
          if (control || value != ((preamble_lane == 7) ? 8'hD5 : 8'h55))
            error($sformatf("preamble lane %0d holds %02x/%0b", preamble_lane, value, control));
          preamble_lane = (preamble_lane == 7) ? 0 : preamble_lane + 1;
          if (preamble_lane == 0) in_frame = 1;
        end else if (in_frame) begin
          if (!control) begin
            bytes.push_back(value);
          end else if (value == XG_TERM) begin
            in_frame  = 0;
            last_term = position;
            finish_frame(0);
          end else if (value == XG_ERROR) begin
            in_frame  = 0;
            last_term = position;
            finish_frame(1);
          end else begin
            error($sformatf("control %02x inside a frame", value));
          end
        end else if (control && value == XG_START) begin
          if (lane != 0) error($sformatf("/S/ in lane %0d", lane));
          start_cycle   = now_cycle() - 1;
          preamble_lane = 1;
          bytes.delete();
          if (last_term >= 0) begin
            int gap;
            start_gap   = int'(position - last_term);
            start_extra = start_gap - min_gap(last_term, deficit);
            gap = start_gap;
            if (deficit + 12 - gap > TX_DEFICIT_MAX)
              error($sformatf("gap of %0d lanes with a deficit of %0d", gap, deficit));
            deficit = (deficit + 12 - gap > 0) ? deficit + 12 - gap : 0;
            if (deficit > TX_DEFICIT_MAX) deficit = TX_DEFICIT_MAX;
          end else begin
            start_gap   = -1;
            start_extra = 0;
          end
        end else if (!(control && value == XG_IDLE)) begin
          error($sformatf("word %016x/%02x holds more than idle between frames", data, ctrl));
          break;
        end
      end
      lane_count += 8;
    end
  endtask
endclass
