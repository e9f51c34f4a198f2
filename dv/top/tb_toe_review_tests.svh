// Review case tests, methods of toe_test

// Run the named test, found is clear when the name is not one of these
task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "egress_room_stall_header":      egress_room_stall(0);
    "egress_room_stall_payload":     egress_room_stall(1);
    "egress_room_stall_last":        egress_room_stall(2);
    "rst_after_kill_rto_same_cycle": rst_after_kill_rto(0);
    "rst_after_kill_rto_apart":      rst_after_kill_rto(1);
    "syn_sent_bad_ack_rst":          syn_sent_bad_ack_rst();
    "syn_retransmit_iss":            syn_retransmit_iss();
    "time_wait_repeated_fin":        time_wait_repeated_fin();
    "probe_recheck":                 probe_recheck();
    "open_refused_rst_pending":      open_refused_rst_pending();
    "order_throughput_same_session": order_throughput(0);
    "order_throughput_alternating":  order_throughput(1);
    "probe_after_window_refusal":    probe_after_window_refusal();
    default: found = 0;
  endcase
endtask

// Wire monitor

// Every TCP frame on the transmit lane, in start order
yl_frame     wire_frames[$];
longint      wire_starts[$];
longint      wire_ends[$];
string       wire_keys[$];

// Start of the last RST of each 4-tuple that has not been followed by a SYN
longint      wire_rst_start[string];
bit          wire_monitor_on;

// Ticks and events seen on the ports
longint      tick_cycles[$];
int unsigned event_sessions[$];
int unsigned event_codes[$];
int unsigned event_counts[$];
longint      event_cycles[$];

function string session_key(toe_session s);
  return $sformatf("%08x:%0d>%08x:%0d", s.local_ip, s.local_port, s.remote_ip, s.remote_port);
endfunction

function string frame_key(yl_frame f);
  return $sformatf("%08x:%0d>%08x:%0d", f.ip_src, f.sport, f.ip_dst, f.dport);
endfunction

// Start the wire, tick and event monitors. Any test can call this once after bring_up. From then
// on, a frame of a 4-tuple that starts after an RST with ACK of that 4-tuple and is not a SYN is an
// error, because a kill RST must be the last frame of its connection.
task automatic start_wire_monitor();
  if (wire_monitor_on) return;
  wire_monitor_on = 1;
  fork
    wire_monitor();
    tick_monitor();
    event_monitor();
  join_none
  while (tick_cycles.size() == 0) @(posedge env.misc.clk);
endtask

task automatic wire_monitor();
  bytes_t bytes;
  bit     in_frame;
  int     preamble;
  longint start;
  forever begin
    bit [63:0] data;
    bit [7:0]  ctrl;
    @(posedge env.misc.clk);
    data = env.tx.vif.d;
    ctrl = env.tx.vif.c;
    if (!env.misc.rst_n) begin
      in_frame = 0;
      preamble = 0;
      wire_rst_start.delete();
      continue;
    end
    for (int lane = 0; lane < 8; lane++) begin
      bit [7:0] value;
      bit       control;
      value   = data[8*lane+:8];
      control = ctrl[lane];
      if (preamble > 0) begin
        preamble = (preamble == 7) ? 0 : preamble + 1;
        if (preamble == 0) in_frame = 1;
      end else if (in_frame) begin
        if (!control) begin
          bytes.push_back(value);
        end else begin
          in_frame = 0;
          wire_frame_done(bytes, start, now_cycle() - 1);
        end
      end else if (control && value == XG_START) begin
        start    = now_cycle() - 1;
        preamble = 1;
        bytes.delete();
      end
    end
  end
endtask

function void wire_frame_done(bytes_t bytes, longint start, longint stop);
  yl_frame f;
  bytes_t  frame;
  string   key;
  bit [7:0] flags;

  // Frames cut short by /E/ still carry their 4-tuple, so they are checked but not logged
  if (bytes.size() < 4) return;
  for (int i = 0; i < bytes.size() - 4; i++) frame.push_back(bytes[i]);
  f = new();
  if (f.unpack(frame)) begin
    key   = frame_key(f);
    flags = f.flags;
  end else if (!wire_tuple(frame, key, flags)) begin
    return;
  end

  // Nothing but a SYN may follow a kill RST
  if (wire_rst_start.exists(key)) begin
    if (flags[1]) wire_rst_start.delete(key);
    else
      env.error($sformatf("frame %s starts at cycle %0d after the RST of its connection at cycle %0d",
                          f.is_tcp ? f.describe() : key, start, wire_rst_start[key]));
  end
  if (flags[2] && flags[4]) wire_rst_start[key] = start;
  if (!f.is_tcp) return;

  wire_frames.push_back(f);
  wire_starts.push_back(start);
  wire_ends.push_back(stop);
  wire_keys.push_back(key);
endfunction

// 4-tuple and flags from the first bytes of an IPv4 TCP frame
function bit wire_tuple(bytes_t frame, output string key, output bit [7:0] flags);
  int ip;
  int tcp;
  ip = (frame.size() >= 14 && get16(frame, 12) == 16'h8100) ? 18 : 14;
  flags = 0;
  key = "";
  if (frame.size() < ip + 20 || get16(frame, ip - 2) != 16'h0800 || frame[ip+9] != 8'd6) return 0;
  tcp = ip + 4 * frame[ip][3:0];
  if (frame.size() < tcp + 4) return 0;
  if (frame.size() > tcp + 13) flags = frame[tcp+13];
  key = $sformatf("%08x:%0d>%08x:%0d", get32(frame, ip + 12), get16(frame, tcp), get32(frame, ip + 16),
                  get16(frame, tcp + 2));
  return 1;
endfunction

task automatic tick_monitor();
  forever begin
    @(posedge env.misc.clk);
    if (env.misc.rst_n && env.misc.tick) tick_cycles.push_back(now_cycle() - 1);
  end
endtask

task automatic event_monitor();
  forever begin
    @(posedge env.misc.clk);
    if (env.event_sink.vif.valid && env.event_sink.vif.ready) begin
      event_sessions.push_back(env.event_sink.vif.session);
      event_codes.push_back(env.event_sink.vif.code);
      event_counts.push_back(env.event_sink.vif.count);
      event_cycles.push_back(now_cycle() - 1);
    end
  end
endtask

// The n-th tick strictly after a cycle, from the tick phase seen so far
function longint tick_after(longint cycle, int unsigned n);
  longint phase;
  longint first;
  phase = tick_cycles[0] % tick_period;
  first = cycle + 1 + ((phase - (cycle + 1) % tick_period) + tick_period) % tick_period;
  return first + longint'(n - 1) * tick_period;
endfunction

// Last tick at or before a cycle
function longint tick_at_or_before(longint cycle);
  return tick_after(cycle - tick_period, 1);
endfunction

// Index of the next wire frame of the session from index from, -1 when none within limit cycles
task automatic next_wire_frame(toe_session s, int from, int unsigned limit, output int index);
  string  key;
  longint start;
  key   = session_key(s);
  start = now_cycle();
  index = -1;
  forever begin
    for (int i = from; i < wire_frames.size(); i++) begin
      if (wire_keys[i] == key) begin
        index = i;
        return;
      end
    end
    if (now_cycle() - start >= limit) return;
    @(posedge env.misc.clk);
  end
endtask

function int count_events(int unsigned session, int unsigned code, int from);
  int total;
  total = 0;
  for (int i = from; i < event_codes.size(); i++)
    if (event_sessions[i] == session && event_codes[i] == code) total += event_counts[i];
  return total;
endfunction

function longint first_event_cycle(int unsigned session, int unsigned code, int from);
  for (int i = from; i < event_codes.size(); i++)
    if (event_sessions[i] == session && event_codes[i] == code) return event_cycles[i];
  return -1;
endfunction

task automatic wait_until(longint cycle);
  while (now_cycle() < cycle) @(posedge env.misc.clk);
endtask

task automatic read_state(toe_session s, output bit [31:0] value);
  env.read_reg(s.session_reg(SESS_STATE), value);
endtask

// Sessions checked by the test instead of the environment model

// OPEN and handshake with the test acting as the peer
task automatic own_open(toe_session s, bit [15:0] window = 16'hFFFF);
  int      mark;
  int      index;
  yl_frame f;

  env.own_checks[s.index] = 1;
  s.peer_window = window;
  mark = wire_frames.size();
  env.open_session(s);
  next_wire_frame(s, mark, 3000, index);
  if (index < 0) begin
    env.error($sformatf("session %0d sent no SYN after OPEN", s.index));
    return;
  end
  f = wire_frames[index];
  if (f.flags != TCP_SYN || f.seq != s.iss)
    env.error($sformatf("session %0d: first frame after OPEN is %s, expected a SYN at %08x", s.index,
                        f.describe(), s.iss));

  // Answer with a SYN-ACK and take the engine's ACK
  s.snd_nxt      = s.iss + 1;
  s.peer_rcv_nxt = s.iss + 1;
  s.peer_snd_nxt = s.peer_iss + 1;
  s.peer_snd_una = s.peer_iss;
  mark = wire_frames.size();
  s.expect_event(EVT_ESTABLISHED, 0, now_cycle());
  env.peer_send_syn_ack(s);
  next_wire_frame(s, mark, 3000, index);
  if (index < 0) begin
    env.error($sformatf("session %0d sent no ACK for the SYN-ACK", s.index));
    return;
  end
  f = wire_frames[index];
  if (f.flags != TCP_ACK || f.seq != s.iss + 1 || f.ack != s.peer_iss + 1)
    env.error($sformatf("session %0d: answer to the SYN-ACK is %s, expected an ACK %08x/%08x", s.index,
                        f.describe(), s.iss + 1, s.peer_iss + 1));

  // Bring the model along so that orders are judged correctly
  s.state      = TCP_ESTABLISHED;
  s.rcv_nxt    = s.peer_iss + 1;
  s.snd_una    = s.iss + 1;
  s.right_edge = s.iss + 1 + window;
  s.eff_mss    = (s.peer_mss < s.mss) ? s.peer_mss : s.mss;
  s.peer_shift = s.peer_sends_wscale ? ((s.peer_shift_option > 14) ? 14 : s.peer_shift_option) : 0;
  s.ack_valid  = 1;
  s.last_ack   = s.rcv_nxt;
  while (env.has_event(s, EVT_ESTABLISHED)) @(posedge env.misc.clk);
endtask

// Received payload with the consumer stalled

// Peer stream of the session under test and what became of each segment sent
toe_session  egress_session;
bit [31:0]   egress_base;
bytes_t      egress_stream;
bit [31:0]   egress_peer_una;
yl_rx_item   egress_sent[$];
int          egress_result[$];
int          egress_match_from;
yl_rx_beat   egress_group[$];
longint      egress_pop_cycles[$];
longint      egress_popped[$];
longint      egress_pushed;
longint      egress_pushed_beats;
longint      egress_pushed_segments;
longint      egress_segment_pops[$];
bit [31:0]   egress_good_pos;
bit [31:0]   egress_good_seq[$];
int unsigned egress_good_len[$];
longint      egress_good_arrival[$];
bit [31:0]   egress_acks[$];
longint      egress_ack_cycles[$];
int          egress_wire_from;
bit [31:0]   egress_holes[$];
int unsigned egress_counts[3];
int unsigned egress_excess;
longint      egress_excess_bytes;

localparam int EGRESS_MAX_BEATS = 182;
localparam int EGRESS_BYTES = 2048;
localparam int EGRESS_SEGMENTS = 32;

// The header of a segment is on the lane by word 9 of its frame. Its fit is decided no later than
// 16 cycles after /S/, which leaves 7 cycles for the parser.
localparam int EGRESS_HEADER_WINDOW = 16;

function bit [31:0] egress_peer_nxt();
  return egress_base + egress_stream.size();
endfunction

task automatic egress_start(toe_session s);
  egress_session    = s;
  egress_base       = s.peer_iss + 1;
  egress_stream.delete();
  egress_peer_una   = egress_base;
  egress_sent.delete();
  egress_result.delete();
  egress_match_from = 0;
  egress_group.delete();
  egress_good_pos   = egress_base;
  egress_good_seq.delete();
  egress_good_len.delete();
  egress_good_arrival.delete();
  egress_holes.delete();
  egress_pop_cycles.delete();
  egress_popped.delete();
  egress_pushed = 0;
  egress_pushed_beats = 0;
  egress_pushed_segments = 0;
  egress_segment_pops.delete();
  egress_excess = 0;
  egress_excess_bytes = 0;
  egress_acks.delete();
  egress_ack_cycles.delete();
  egress_wire_from  = wire_frames.size();
endtask

// Send stream bytes from seq on, new bytes are drawn when seq is the end of the stream
function yl_rx_item egress_send(toe_session s, bit [31:0] seq, int unsigned length);
  yl_frame   f;
  yl_rx_item item;
  int unsigned offset;
  offset = seq - egress_base;
  while (egress_stream.size() < offset + length) egress_stream.push_back(8'($urandom));
  f = env.peer_frame(s, TCP_ACK | TCP_PSH, seq, s.iss + 1);
  for (int i = 0; i < length; i++) f.payload.push_back(egress_stream[offset+i]);
  item = env.send_frame(f, s.index);
  egress_sent.push_back(item);
  egress_result.push_back(-1);
  return item;
endfunction

function yl_rx_item egress_send_new(toe_session s, int unsigned length);
  return egress_send(s, egress_peer_nxt(), length);
endfunction

// Engine frames of the session: pure ACKs only, each value logged
task automatic egress_watch_acks();
  forever begin
    @(posedge env.misc.clk);
    while (egress_wire_from < wire_frames.size()) begin
      yl_frame    f;
      toe_session s;
      string      key;
      int         i;
      s   = egress_session;
      key = session_key(s);
      i   = egress_wire_from++;
      if (wire_keys[i] != key) continue;
      f = wire_frames[i];
      if (f.flags != TCP_ACK || f.payload.size() != 0 || f.seq != s.iss + 1) begin
        env.error($sformatf("session %0d sent %s while it only had ACKs to send", s.index, f.describe()));
        continue;
      end
      if (egress_acks.size() != 0 && seq_before(f.ack, egress_acks[$]))
        env.error($sformatf("session %0d ACK %08x goes back from %08x", s.index, f.ack, egress_acks[$]));
      egress_acks.push_back(f.ack);
      egress_ack_cycles.push_back(wire_starts[i]);
      if (seq_before(egress_peer_una, f.ack)) egress_peer_una = f.ack;
    end
  end
endtask

task automatic egress_watch_payload();
  yl_rx_beat  beat;
  toe_session s;
  forever begin
    env.own_rx.get(beat);
    s = egress_session;
    if (beat.session != s.index) begin
      env.error($sformatf("m_rx beat of session %0d, only session %0d receives", beat.session, s.index));
      continue;
    end
    if (!beat.last && beat.keep != 8'hFF)
      env.error($sformatf("m_rx tkeep %02x on a beat before the last", beat.keep));
    egress_group.push_back(beat);
    egress_pop_cycles.push_back(beat.cycle);
    egress_popped.push_back(((egress_popped.size() != 0) ? egress_popped[$] : 0) + $countones(beat.keep));
    if (beat.last) begin
      egress_segment_pops.push_back(beat.cycle);
      egress_group_done(s);
      egress_group.delete();
    end
  end
endtask

// The beats before the last appear in the segment in order, at whole-beat offsets
function bit egress_beats_inside(bytes_t data);
  int at;
  at = 0;
  for (int i = 0; i + 1 < egress_group.size(); i++) begin
    bit found;
    found = 0;
    while (!found && at + 8 <= data.size()) begin
      bit [63:0] word;
      for (int b = 0; b < 8; b++) word[8*b+:8] = data[at+b];
      found = (word == egress_group[i].data);
      at += 8;
    end
    if (!found) return 0;
  end
  return 1;
endfunction

function void egress_group_done(toe_session s);
  bytes_t data;
  bit     good;
  good = egress_group[$].good;
  foreach (egress_group[i])
    for (int lane = 0; lane < 8; lane++)
      if (egress_group[i].keep[lane]) data.push_back(egress_group[i].data[8*lane+:8]);

  // Pair with the earliest segment that can have pushed it, the ones skipped pushed nothing. A
  // resend carries the same bytes as its original, so an original that cannot have fitted is passed
  // over when a later copy matches too.
  for (int k = egress_match_from; k < egress_sent.size(); k++) begin
    bit fits;
    bit misses;
    if (!(good ? (data == egress_sent[k].tcp.payload) : egress_beats_inside(egress_sent[k].tcp.payload))) continue;
    egress_fit(k, fits, misses);
    if (misses) begin
      bit later;
      later = 0;
      for (int m = k + 1; m < egress_sent.size(); m++)
        if (egress_sent[m].tcp.seq == egress_sent[k].tcp.seq && egress_sent[m].tcp.payload == egress_sent[k].tcp.payload)
          later = 1;
      if (later) continue;
    end
    for (int j = egress_match_from; j < k; j++) egress_resolve(s, j, 0);
    egress_resolve(s, k, good ? 2 : 1);
    egress_match_from = k + 1;
    return;
  end
  env.error($sformatf("m_rx segment of %0d bytes, tuser %0b, matches no segment the peer sent", data.size(),
                      good));
endfunction

// Bytes and beats taken from m_rx up to and including a cycle
function void egress_popped_by(longint cycle, output longint bytes, output longint beats);
  int i;
  i = egress_pop_cycles.size() - 1;
  while (i >= 0 && egress_pop_cycles[i] > cycle) i--;
  beats = i + 1;
  bytes = (i >= 0) ? egress_popped[i] : 0;
endfunction

// Segments whose last beat has left m_rx up to and including a cycle
function longint egress_segments_popped_by(longint cycle);
  int i;
  i = egress_segment_pops.size() - 1;
  while (i >= 0 && egress_segment_pops[i] > cycle) i--;
  return i + 1;
endfunction

// Whether segment k surely fits or surely misses when its header is taken, with the segments
// resolved so far. Room is counted in bytes, in whole beats and in segments, and only a fit that
// all agree on is decided. The segment on the m_rx output register may or may not count, so the
// segment limit is taken one lower for a fit and one higher for a miss.
function void egress_fit(int k, output bit fits, output bit misses);
  longint      bytes_early;
  longint      beats_early;
  longint      bytes_late;
  longint      beats_late;
  int unsigned length;
  int unsigned beats;
  length = egress_sent[k].tcp.payload.size();
  beats  = (length + 7) / 8;
  egress_popped_by(egress_sent[k].start_cycle - 1, bytes_early, beats_early);
  egress_popped_by(egress_sent[k].start_cycle + EGRESS_HEADER_WINDOW, bytes_late, beats_late);
  fits   = egress_pushed - bytes_early + length <= EGRESS_BYTES &&
           8 * (egress_pushed_beats - beats_early + beats) <= EGRESS_BYTES &&
           egress_pushed_segments - egress_segments_popped_by(egress_sent[k].start_cycle - 1) + 1 <
               EGRESS_SEGMENTS;
  misses = (egress_pushed - bytes_late + length > EGRESS_BYTES &&
            8 * (egress_pushed_beats - beats_late + beats) > EGRESS_BYTES) ||
           egress_pushed_segments -
               egress_segments_popped_by(egress_sent[k].start_cycle + EGRESS_HEADER_WINDOW) + 1 >
               EGRESS_SEGMENTS + 1;
endfunction

function void egress_room_range(longint start, output longint least, output longint most);
  longint bytes;
  longint beats;
  egress_popped_by(start - 1, bytes, beats);
  least = EGRESS_BYTES - (egress_pushed - bytes);
  egress_popped_by(start + EGRESS_HEADER_WINDOW, bytes, beats);
  most = EGRESS_BYTES - (egress_pushed - bytes);
endfunction

// Result 2 is delivered with tuser high, 1 with tuser low, 0 pushed nothing. A segment that fits
// the FIFO when its header arrives must be pushed, and one that does not must be left out whole.
function void egress_resolve(toe_session s, int k, int result);
  yl_rx_item   item;
  bit [31:0]   seq;
  int unsigned length;
  int unsigned beats;
  longint      free_most;
  longint      free_least;
  bit          fits;
  bit          misses;

  item   = egress_sent[k];
  seq    = item.tcp.seq;
  length = item.tcp.payload.size();
  beats  = (length + 7) / 8;
  egress_result[k] = result;
  egress_counts[result]++;

  egress_fit(k, fits, misses);
  egress_room_range(item.start_cycle, free_least, free_most);
  if (fits && result == 0)
    env.error($sformatf("segment %08x+%0d starting at cycle %0d was left out with at least %0d bytes free",
                        seq, length, item.start_cycle, free_least));

  // Taking a segment beyond the 2048-byte count is reported, not failed, because the
  // specification does not say whether the output register counts
  if (misses && result != 0) begin
    if (egress_excess == 0)
      env.note($sformatf("segment %08x+%0d starting at cycle %0d was taken with at most %0d bytes free",
                         seq, length, item.start_cycle, free_most));
    egress_excess++;
    if (length - free_most > egress_excess_bytes) egress_excess_bytes = length - free_most;
  end
  if (result == 1 && seq == egress_good_pos)
    env.error($sformatf("in-order segment %08x+%0d starting at cycle %0d ended with tuser low", seq, length,
                        item.start_cycle));
  if (result != 0) begin
    egress_pushed += length;
    egress_pushed_beats += beats;
    egress_pushed_segments++;
  end

  if (result == 2) begin
    if (seq_before(seq, egress_good_pos)) begin
      env.error($sformatf("segment %08x+%0d delivered with tuser high again, %08x was next in the stream",
                          seq, length, egress_good_pos));
    end else begin

      // Report a hole once and go on from the segment, so that one loss gives one error
      if (seq != egress_good_pos) begin
        env.error($sformatf("bytes %08x to %08x never delivered with tuser high, next segment %08x+%0d was",
                            egress_good_pos, seq, seq, length));
        egress_holes.push_back(egress_good_pos);
      end
      egress_good_pos = seq + length;
      egress_good_seq.push_back(seq);
      egress_good_len.push_back(length);
      egress_good_arrival.push_back(item.fcs_cycle);
    end
  end
endfunction

// Wait until the lane, the peer and m_rx have been quiet for a while
task automatic egress_settle(int unsigned quiet = 80);
  longint start;
  start = now_cycle();
  forever begin
    @(posedge env.misc.clk);
    if (env.rx.pending.num() != 0 || env.rx.lanes.size() != 0 || env.payload.vif.tvalid ||
        egress_group.size() != 0)
      start = now_cycle();
    if (egress_ack_cycles.size() != 0 && egress_ack_cycles[$] > start) start = egress_ack_cycles[$];
    if (now_cycle() - start >= quiet) break;
  end
endtask

// Release the consumer and resend from the last ACK until the stream is acknowledged
task automatic egress_complete(toe_session s);
  env.payload.ready_percent = 100;
  for (int round = 0; round < 6; round++) begin
    bit [31:0] seq;
    egress_settle();
    if (egress_peer_una == egress_peer_nxt()) break;
    seq = egress_peer_una;
    while (seq != egress_peer_nxt()) begin
      int unsigned length;
      length = egress_peer_nxt() - seq;
      if (length > 8 * EGRESS_MAX_BEATS) length = 8 * EGRESS_MAX_BEATS;
      void'(egress_send(s, seq, length));
      seq += length;
    end
  end
  egress_settle();
  if (egress_peer_una != egress_peer_nxt())
    env.error($sformatf("stream of session %0d not acknowledged after six resends: ACK %08x, end %08x",
                        s.index, egress_peer_una, egress_peer_nxt()));
endtask

// Every ACK sent must cover only bytes that arrived before it and were delivered with tuser high
function void egress_check_acks(toe_session s);
  int checked;
  checked = 0;
  for (int k = egress_match_from; k < egress_sent.size(); k++) egress_resolve(s, k, 0);
  egress_match_from = egress_sent.size();
  foreach (egress_acks[i]) begin
    bit [31:0] ack;
    ack = egress_acks[i];
    if (ack == egress_base) continue;
    checked++;
    while (egress_holes.size() != 0 && seq_before(egress_holes[0], ack)) begin
      env.error($sformatf("ACK %08x sent at cycle %0d covers byte %08x, which was never delivered with tuser high",
                          ack, egress_ack_cycles[i], egress_holes[0]));
      void'(egress_holes.pop_front());
    end
    if (seq_before(egress_good_pos, ack)) begin
      env.error($sformatf("ACK %08x sent at cycle %0d covers bytes never delivered with tuser high (delivered up to %08x)",
                          ack, egress_ack_cycles[i], egress_good_pos));
      continue;
    end
    foreach (egress_good_seq[g]) begin
      if (seq_not_after(egress_good_seq[g], ack - 1) && seq_before(ack - 1, egress_good_seq[g] + egress_good_len[g])) begin
        if (egress_good_arrival[g] >= egress_ack_cycles[i])
          env.error($sformatf("ACK %08x sent at cycle %0d before its last byte arrived at cycle %0d", ack,
                              egress_ack_cycles[i], egress_good_arrival[g]));
        break;
      end
    end
  end
  if (egress_excess != 0)
    env.note($sformatf("%0d segments taken beyond the 2048-byte count, by up to %0d bytes", egress_excess,
                       egress_excess_bytes));
  if (egress_good_pos != egress_peer_nxt())
    env.error($sformatf("session %0d: %0d of %0d stream bytes delivered with tuser high", s.index,
                        egress_good_pos - egress_base, egress_stream.size()));
  env.note($sformatf("session %0d: %0d stream bytes, %0d segments sent, %0d delivered, %0d with tuser low, %0d pushed nothing, %0d ACK values checked",
                     s.index, egress_stream.size(), egress_sent.size(), egress_counts[2], egress_counts[1],
                     egress_counts[0], checked));
endfunction

// Many small segments into a stalled consumer, far below the byte capacity
task automatic egress_small_segments(toe_session s, int unsigned count);
  yl_rx_item last;
  egress_settle();
  env.payload.ready_percent = 0;
  env.wait_cycles(2);
  repeat (count) last = egress_send_new(s, 8);
  while (last.fcs_cycle < 0) @(posedge env.misc.clk);
  env.wait_cycles(60);
  egress_complete(s);
  env.note($sformatf("%0d segments of 8 bytes with the consumer stalled", count));
endtask

// Fill to leave room bytes, send the probe, optionally let the consumer take some beats near the probe
task automatic egress_trial(toe_session s, string tag, int room, int unsigned probe_bytes, int pop_offset = 0,
                            int unsigned pop_beats = 0, bit pop_at_end = 0);
  int        fill;
  yl_rx_item filler;
  yl_rx_item probe;
  int        probe_index;
  longint    predicted;
  longint    pop_cycle;
  int unsigned header;

  egress_settle();
  env.payload.ready_percent = 0;
  env.wait_cycles(2);

  // Fill with whole beats, so that room in bytes and in beats agree
  fill = EGRESS_BYTES - room;
  filler = null;
  while (fill > 0) begin
    int length;
    length = (fill > 8 * EGRESS_MAX_BEATS) ? 8 * EGRESS_MAX_BEATS : fill;
    filler = egress_send_new(s, length);
    fill -= length;
  end
  probe = egress_send_new(s, probe_bytes);
  probe_index = egress_sent.size() - 1;

  // Let the consumer take pop_beats beats around the probe's start or end
  header = s.vlan_en ? 58 : 54;
  pop_cycle = -1;
  if (pop_beats != 0 && filler != null) begin
    while (filler.start_cycle < 0) @(posedge env.misc.clk);
    predicted = filler.start_cycle + (8 + header + filler.tcp.payload.size() + 4 + 7) / 8 + 1;
    if (pop_at_end) predicted += (8 + header + probe_bytes + 4 + 7) / 8 - 1;
    wait_until(predicted + pop_offset - 1);
    env.payload.ready_percent = 100;
    pop_cycle = now_cycle() + 1;
    env.wait_cycles(pop_beats);
    env.payload.ready_percent = 0;
  end
  while (probe.fcs_cycle < 0) @(posedge env.misc.clk);
  env.wait_cycles(40);
  egress_complete(s);
  if (pop_cycle >= 0)
    env.note($sformatf("%s: room %0d bytes, probe %0d bytes, consumer took %0d beats from cycle %0d, %0d cycles after the probe's %s, probe %s",
                       tag, room, probe_bytes, pop_beats, pop_cycle,
                       pop_cycle - (pop_at_end ? probe.fcs_cycle : probe.start_cycle),
                       pop_at_end ? "last FCS byte" : "/S/", egress_result_name(egress_result[probe_index])));
  else
    env.note($sformatf("%s: room %0d bytes, probe %0d bytes, probe %s", tag, room, probe_bytes,
                       egress_result_name(egress_result[probe_index])));
endtask

function string egress_result_name(int result);
  case (result)
    2: return "delivered";
    1: return "tuser low";
    0: return "pushed nothing";
    default: return "pending";
  endcase
endfunction

task automatic egress_room_stall(int unsigned point);
  int unsigned picked[$];
  toe_session  s;
  toe_session  tag_session;
  int unsigned tag_lengths[2] = '{185, 186};

  start_wire_monitor();
  void'(pick_sessions(2, picked));
  s = env.sessions[picked[0]];
  tag_session = env.sessions[picked[1]];
  s.vlan_en      = 0;
  tag_session.vlan_en = 1;
  s.mss = 1460;
  tag_session.mss = 1460;

  phase($sformatf("open session %0d, the test is the peer", s.index));
  own_open(s);
  egress_start(s);
  fork
    egress_watch_acks();
    egress_watch_payload();
  join_none

  case (point)
    0: begin
      phase("room runs out before the header");
      egress_trial(s, "static", 0, 192);
      egress_trial(s, "static", 184, 192);
      egress_trial(s, "static", 192, 192);
      egress_trial(s, "static", 200, 192);
      for (int offset = -8; offset <= 12; offset++) egress_trial(s, "pop", 184, 192, offset, 1);
      phase("many small segments");
      egress_small_segments(s, 40);
    end
    1: begin
      phase("room runs out between the header and the first payload word");
      egress_trial(s, "static", 192, 192);
      egress_trial(s, "static", 192, 185);
      for (int offset = 4; offset <= 14; offset++) egress_trial(s, "pop", 184, 192, offset, 1);
      for (int offset = 4; offset <= 14; offset += 2) egress_trial(s, "pop", 176, 192, offset, 2);
    end
    default: begin
      phase("room runs out on the last word");
      egress_trial(s, "static", 184, 192);
      egress_trial(s, "static", 192, 192);
      egress_trial(s, "static", 200, 192);
      egress_trial(s, "static", 176, 178);
      egress_trial(s, "static", 184, 178);
      for (int offset = -4; offset <= 3; offset++) egress_trial(s, "pop at end", 184, 192, offset, 1, 1);
    end
  endcase
  egress_check_acks(s);

  // A tagged session puts the last beat two cycles after the FCS word for lengths 1 and 2 modulo 8
  if (point == 2) begin
    phase($sformatf("same on tagged session %0d", tag_session.index));
    env.payload.ready_percent = 100;
    egress_settle();
    env.own_checks[s.index] = 0;
    own_open(tag_session);
    egress_start(tag_session);
    egress_counts = '{0, 0, 0};
    foreach (tag_lengths[i]) begin
      egress_trial(tag_session, "static", 184, tag_lengths[i]);
      egress_trial(tag_session, "static", 192, tag_lengths[i]);
    end
    for (int offset = -4; offset <= 3; offset++) egress_trial(tag_session, "pop at end", 184, 185, offset, 1, 1);
    egress_check_acks(tag_session);
  end
  env.payload.ready_percent = 100;
endtask

// Kill meeting an RTO expiry

localparam int KILL_NONE = 0;
localparam int KILL_ABORT = 1;
localparam int KILL_RST = 2;

int unsigned kill_expiry_tick;
longint      kill_reached;
int          kill_trials;
string       kill_offsets;

function string kill_name(int kind);
  case (kind)
    KILL_ABORT: return "ABORT";
    KILL_RST:   return "peer RST";
    default:    return "no kill";
  endcase
endfunction

// One connection with one unacknowledged segment, killed at offset cycles from the expiry tick.
// Returns whether the expiry acted before the kill.
task automatic kill_trial(toe_session s, int kind, int offset, output bit expiry_first);
  int        mark;
  int        events_from;
  int        index;
  longint    data_end;
  longint    expiry;
  longint    kill_cycle;
  longint    reset_cycle;
  bit [1:0]  resp;
  int        rsts;
  int        resends;
  int        others;
  int        retransmits;
  int unsigned length;
  yl_frame   f;
  string     line;

  expiry_first = 0;
  s.iss = $urandom;
  own_open(s);
  events_from = event_codes.size();
  s.expect_event(EVT_RESET, 0, now_cycle());

  // Commit one segment at a fixed phase from a tick, the peer never acknowledges it
  length = 64;
  wait_until(tick_after(now_cycle(), 1) + 20);
  mark = wire_frames.size();
  env.queue_order(s.index, length);
  next_wire_frame(s, mark, 2000, index);
  if (index < 0) begin
    env.error($sformatf("session %0d did not send its segment", s.index));
    return;
  end
  f = wire_frames[index];
  if (f.payload.size() != length || f.seq != s.iss + 1)
    env.error($sformatf("session %0d sent %s, expected %0d bytes at %08x", s.index, f.describe(), length,
                        s.iss + 1));
  data_end = wire_ends[index];
  s.snd_nxt = s.iss + 1 + length;
  s.next_unsent = 1;
  mark = index + 1;

  // Place the kill, a peer RST is queued so that its last FCS byte lands on the target
  kill_cycle = -1;
  resp = RESP_OKAY;
  if (kind == KILL_NONE) begin
    expiry = -1;
    next_wire_frame(s, mark, (env.globals.rto_init + 3) * tick_period, index);
    if (index < 0) env.error($sformatf("session %0d: no frame after the RTO", s.index));
    env.wait_cycles(50);
    if (env.globals.retry_limit != 0) env.axil.write(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_ABORT}, resp);
    env.wait_cycles(6 * tick_period);
  end else begin
    expiry = tick_after(data_end, kill_expiry_tick);
    if (kind == KILL_ABORT) begin
      env.axil.max_delay = 0;
      wait_until(expiry + offset);
      kill_cycle = now_cycle();
      env.axil.write(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_ABORT}, resp);
      env.axil.max_delay = 3;
    end else begin
      yl_rx_item item;
      wait_until(expiry + offset - 9);
      item = env.send_frame(env.peer_frame(s, TCP_RST | TCP_ACK, s.peer_iss + 1, s.iss + 1), s.index);
      while (item.fcs_cycle < 0) @(posedge env.misc.clk);
      kill_cycle = item.fcs_cycle;
    end
  end

  // Watch well past a second, backed-off expiry
  if (kind != KILL_NONE) wait_until(expiry + 6 * tick_period);

  // Sort what the session sent after its segment
  reset_cycle = first_event_cycle(s.index, EVT_RESET, events_from);
  retransmits = count_events(s.index, EVT_RETRANSMIT, events_from);
  rsts = 0;
  resends = 0;
  others = 0;
  for (int i = mark; i < wire_frames.size(); i++) begin
    if (wire_keys[i] != session_key(s)) continue;
    f = wire_frames[i];
    if (f.flags[2]) begin
      rsts++;
      if (f.flags != (TCP_RST | TCP_ACK) || f.seq != s.iss + 1 + length || f.ack != s.peer_iss + 1)
        env.error($sformatf("RST %s, expected RST/ACK seq %08x ack %08x", f.describe(), s.iss + 1 + length,
                            s.peer_iss + 1));
    end else if (f.payload.size() != 0) begin
      resends++;
      if (reset_cycle >= 0 && wire_starts[i] > reset_cycle)
        env.error($sformatf("segment resent at cycle %0d after RESET was delivered at cycle %0d",
                            wire_starts[i], reset_cycle));
    end else begin
      others++;
      env.error($sformatf("session %0d sent %s at cycle %0d around its kill", s.index, f.describe(),
                          wire_starts[i]));
    end
  end

  // One RESET, one RST when the session sends one, at most one expiry before the kill
  if (reset_cycle < 0) env.error($sformatf("session %0d: no RESET event", s.index));
  if (retransmits > 1 || resends > 1)
    env.error($sformatf("session %0d: %0d RETRANSMIT events and %0d resends for one expiry", s.index,
                        retransmits, resends));
  if (env.globals.retry_limit == 0 && (retransmits != 0 || resends != 0))
    env.error($sformatf("session %0d: resent with RETRY_LIMIT 0", s.index));
  expiry_first = retransmits != 0 || resends != 0;
  case ((kind == KILL_NONE && env.globals.retry_limit != 0) ? KILL_ABORT : kind)
    KILL_ABORT: begin
      if (resp == RESP_SLVERR) begin
        expiry_first = 1;
        if (env.globals.retry_limit != 0)
          env.error($sformatf("ABORT of synchronized session %0d refused", s.index));
      end
      if (rsts != 1) env.error($sformatf("session %0d sent %0d RSTs for one kill", s.index, rsts));
    end
    KILL_RST: begin
      if (rsts > 1 || (rsts == 1 && env.globals.retry_limit != 0))
        env.error($sformatf("session %0d sent %0d RSTs after a peer RST", s.index, rsts));
      if (rsts == 1) expiry_first = 1;
    end
    default: begin
      if (env.globals.retry_limit == 0 && rsts != 1)
        env.error($sformatf("session %0d sent %0d RSTs at the retry limit", s.index, rsts));
    end
  endcase

  line = $sformatf("%s, RETRY_LIMIT %0d", kill_name(kind), env.globals.retry_limit);
  if (kind != KILL_NONE)
    line = {line, $sformatf(", offset %0d from the expiry tick (kill cycle %0d)", kill_cycle - expiry,
                            kill_cycle)};
  if (kind == KILL_ABORT) line = {line, (resp == RESP_OKAY) ? ", ABORT taken" : ", ABORT refused"};
  env.note($sformatf("  %s: %0d RST, %0d resends, %0d RETRANSMIT, expiry %s", line, rsts, resends, retransmits,
                     expiry_first ? "first" : "not first"));
  if (kind != KILL_NONE) begin
    kill_reached = kill_cycle - expiry;
    kill_trials++;
    kill_offsets = {kill_offsets, $sformatf(" %0d", kill_cycle - expiry)};
  end

  // Calibration run: find the tick that expired from the first frame after the segment
  if (kind == KILL_NONE) begin
    for (int i = mark; i < wire_frames.size(); i++) begin
      if (wire_keys[i] != session_key(s)) continue;
      kill_expiry_tick = (tick_at_or_before(wire_starts[i]) - tick_after(data_end, 1)) / tick_period + 1;
      env.note($sformatf("  expiry at tick %0d after the segment, first frame %0d cycles after that tick",
                         kill_expiry_tick, wire_starts[i] - tick_at_or_before(wire_starts[i])));
      break;
    end
  end

  // Settle the model before the next OPEN
  s.state = TCP_CLOSED;
  s.expect_rst = 0;
  s.rtx_allowance = s.rtx_events;
  begin
    longint start;
    start = now_cycle();
    while (s.events.size() != 0 && now_cycle() - start < 2000) @(posedge env.misc.clk);
  end
  env.wait_cycles(50);
endtask

// Find the offset from which the expiry acts first, coarse then fine
task automatic kill_boundary(toe_session s, int kind, output int boundary);
  bit     first;
  int     low;
  longint reached;
  low = -99;
  boundary = 99;
  for (int offset = -24; offset <= 24; offset += 6) begin
    kill_trial(s, kind, offset, first);
    if (first) begin
      boundary = offset;
      reached = kill_reached;
      break;
    end
    low = offset;
  end
  if (boundary == 99 || low == -99) begin
    env.note($sformatf("  %s: no change of order between offsets -24 and 24", kill_name(kind)));
    boundary = 0;
    return;
  end
  for (int offset = low + 1; offset < boundary; offset++) begin
    kill_trial(s, kind, offset, first);
    if (first) begin
      boundary = offset;
      reached = kill_reached;
      break;
    end
  end
  env.note($sformatf("  %s: the expiry acts first from offset %0d", kill_name(kind), reached));
endtask

task automatic rst_after_kill_rto(bit apart);
  int unsigned picked[$];
  toe_session s;
  int unsigned limits[2] = '{0, 2};

  start_wire_monitor();
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  env.globals.rto_init = 2;
  env.globals.rto_max  = 8;
  env.write_reg(REG_RTO_INIT, 2);
  env.write_reg(REG_RTO_MAX, 8);

  foreach (limits[l]) begin
    env.globals.retry_limit = 4'(limits[l]);
    env.write_reg(REG_RETRY_LIMIT, limits[l]);
    phase($sformatf("RETRY_LIMIT %0d: expiry without a kill", limits[l]));
    begin
      bit first;
      kill_trial(s, KILL_NONE, 0, first);
    end
    for (int kind = KILL_ABORT; kind <= KILL_RST; kind++) begin
      int boundary;
      bit first;
      phase($sformatf("RETRY_LIMIT %0d: %s swept across the expiry", limits[l], kill_name(kind)));
      kill_boundary(s, kind, boundary);
      if (!apart) begin
        for (int offset = boundary - 2; offset <= boundary + 1; offset++) kill_trial(s, kind, offset, first);
      end else begin
        int spread[4] = '{-4, -3, 2, 3};
        foreach (spread[i]) kill_trial(s, kind, boundary + spread[i], first);
      end
    end
  end
  env.note($sformatf("%0d kills placed at offsets%s", kill_trials, kill_offsets));
endtask

// Bad ACK in SYN_SENT

// Send one segment in SYN_SENT, answered by an RST at its ACK value or not at all
task automatic syn_sent_segment(toe_session s, string what, bit [7:0] flags, bit [31:0] ack, bit answer);
  int        mark;
  int        index;
  yl_frame   f;
  yl_rx_item item;
  bit [31:0] state;

  mark = wire_frames.size();
  f = env.peer_frame(s, flags, $urandom, ack);
  item = env.send_frame(f, s.index);
  while (item.fcs_cycle < 0) @(posedge env.misc.clk);
  next_wire_frame(s, mark, 400, index);
  if (answer) begin
    if (index < 0) begin
      env.error($sformatf("%s in SYN_SENT (ACK %08x, ISS %08x) was not answered", what, ack, s.iss));
    end else begin
      f = wire_frames[index];
      if (f.flags != TCP_RST || f.seq != ack || f.payload.size() != 0)
        env.error($sformatf("%s in SYN_SENT answered with %s, expected an RST without ACK at %08x", what,
                            f.describe(), ack));
      else env.note($sformatf("  %s, ACK %08x: RST at %08x, %0d cycles after the last FCS byte", what, ack, f.seq,
                              wire_starts[index] - item.fcs_cycle));
    end
  end else begin
    if (index >= 0)
      env.error($sformatf("%s in SYN_SENT (ACK %08x) answered with %s, expected no answer", what, ack,
                          wire_frames[index].describe()));
    else env.note($sformatf("  %s, ACK %08x: no answer", what, ack));
  end
  read_state(s, state);
  if (state[3:0] != TCP_SYN_SENT)
    env.error($sformatf("session %0d in state %0d after %s in SYN_SENT", s.index, state[3:0], what));
endtask

task automatic syn_sent_bad_ack_rst();
  int unsigned picked[$];
  toe_session  s;
  int          mark;
  int          index;

  start_wire_monitor();
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];

  phase($sformatf("OPEN session %0d, the test answers the SYN", s.index));
  env.own_checks[s.index] = 1;
  mark = wire_frames.size();
  env.open_session(s);
  next_wire_frame(s, mark, 2000, index);
  if (index < 0 || wire_frames[index].flags != TCP_SYN) begin
    env.error($sformatf("session %0d sent no SYN", s.index));
    return;
  end

  phase("unacceptable ACKs are answered with an RST");
  syn_sent_segment(s, "ACK one past", TCP_ACK, s.iss + 2, 1);
  syn_sent_segment(s, "ACK of the ISS", TCP_ACK, s.iss, 1);
  syn_sent_segment(s, "ACK far ahead", TCP_ACK, s.iss + 32'h0001_2345, 1);
  syn_sent_segment(s, "ACK half the space away", TCP_ACK, s.iss + 32'h8000_0001, 1);
  syn_sent_segment(s, "SYN-ACK with a bad ACK", TCP_SYN | TCP_ACK, s.iss + 5, 1);
  syn_sent_segment(s, "challenge ACK with PSH", TCP_ACK | TCP_PSH, s.iss - 100, 1);

  phase("segments dropped without an answer");
  syn_sent_segment(s, "RST/ACK with a bad ACK", TCP_RST | TCP_ACK, s.iss + 9, 0);
  syn_sent_segment(s, "RST without ACK", TCP_RST, s.iss + 1, 0);
  syn_sent_segment(s, "ACK of ISS + 1 without SYN", TCP_ACK, s.iss + 1, 0);
  syn_sent_segment(s, "SYN without ACK", TCP_SYN, 0, 0);
  syn_sent_segment(s, "no SYN, RST or ACK", TCP_PSH, s.iss + 1, 0);

  // Hand the session back to the model for a correct SYN-ACK and a full connection
  phase("correct SYN-ACK, then traffic and close");
  env.own_checks[s.index] = 0;
  s.syn_frames   = 1;
  s.snd_nxt      = s.iss + 1;
  s.peer_rcv_nxt = s.iss + 1;
  s.peer_snd_nxt = s.peer_iss + 1;
  s.peer_snd_una = s.peer_iss;
  s.peer_state   = PEER_SYN_RCVD;
  env.peer_send_syn_ack(s);
  env.wait_until_established(s);
  repeat (3) order_when_room(s, $urandom_range(s.eff_mss, 1));
  repeat (2) peer_data(s, $urandom_range(s.mss, 1));
  env.wait_quiet();
  check_registers(picked);
  close_and_wait(picked);

  // A peer holding an old connection: challenge ACK, RST, then the SYN retransmission opens
  phase("challenge ACK answered with an RST, the retransmitted SYN opens");
  env.globals.rto_init = 3;
  env.write_reg(REG_RTO_INIT, 3);
  s.iss = $urandom;
  env.own_checks[s.index] = 1;
  mark = wire_frames.size();
  env.open_session(s);
  next_wire_frame(s, mark, 2000, index);
  if (index < 0 || wire_frames[index].flags != TCP_SYN) begin
    env.error($sformatf("session %0d sent no SYN", s.index));
    return;
  end
  syn_sent_segment(s, "challenge ACK of an old connection", TCP_ACK, s.iss - 32'h0004_0000, 1);
  env.own_checks[s.index] = 0;
  s.syn_frames = 1;
  s.snd_nxt    = s.iss + 1;
  env.wait_until_established(s, 20 * tick_period);
  if (s.syn_frames < 2) env.error("the connection opened without a SYN retransmission");
  repeat (2) order_when_room(s, $urandom_range(s.eff_mss, 1));
  env.wait_quiet();
  close_and_wait(picked);
  env.close_counters(counters);
endtask

// SYN resent by the RTO, on a first and on a reopened connection
task automatic syn_retransmit_iss();
  int unsigned picked[$];
  toe_session  s;

  start_wire_monitor();
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  env.globals.rto_init = 3;
  env.write_reg(REG_RTO_INIT, 3);

  for (int round = 0; round < 2; round++) begin
    int mark;
    int index;

    phase($sformatf("connection %0d: the first SYN is not answered", round + 1));
    if (round != 0) s.iss = $urandom;
    env.own_checks[s.index] = 1;
    mark = wire_frames.size();
    env.open_session(s);
    next_wire_frame(s, mark, 2000, index);
    if (index < 0 || wire_frames[index].flags != TCP_SYN || wire_frames[index].seq != s.iss) begin
      env.error($sformatf("session %0d: no SYN at ISS %08x after OPEN", s.index, s.iss));
      return;
    end
    next_wire_frame(s, index + 1, (env.globals.rto_init + 3) * tick_period, index);
    if (index < 0) begin
      env.error($sformatf("session %0d: SYN not resent", s.index));
      return;
    end
    if (wire_frames[index].flags != TCP_SYN || wire_frames[index].seq != s.iss)
      env.error($sformatf("session %0d resent %s, expected a SYN at ISS %08x", s.index,
                          wire_frames[index].describe(), s.iss));
    else env.note($sformatf("SYN resent at cycle %0d with sequence %08x", wire_starts[index], s.iss));

    // Answer the resent SYN through the model and run the connection
    env.own_checks[s.index] = 0;
    s.syn_frames    = 2;
    s.rtx_frames++;
    s.rtx_allowance++;
    s.snd_nxt      = s.iss + 1;
    s.peer_rcv_nxt = s.iss + 1;
    s.peer_snd_nxt = s.peer_iss + 1;
    s.peer_snd_una = s.peer_iss;
    s.peer_state   = PEER_SYN_RCVD;
    env.peer_send_syn_ack(s);
    env.wait_until_established(s);
    repeat (2) order_when_room(s, $urandom_range(s.eff_mss, 1));
    env.wait_quiet();
    close_and_wait(picked);
  end
  env.close_counters(counters);
endtask

// Repeated FIN in TIME_WAIT

task automatic time_wait_repeated_fin();
  int unsigned picked[$];
  toe_session  s;
  int unsigned length;

  start_wire_monitor();
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  length = 6;
  env.globals.time_wait = 16'(length);
  env.write_reg(REG_TIME_WAIT, length);

  for (int repeats = 0; repeats <= 2; repeats++) begin
    longint last_fin;
    longint lower;
    longint upper;
    longint closed_read;
    longint closed_event;
    int     events_from;

    phase($sformatf("connection %0d, %0d repeated FINs in TIME_WAIT", repeats + 1, repeats));
    if (repeats != 0) s.iss = $urandom;
    open_all(picked);
    order_when_room(s, $urandom_range(s.eff_mss, 1));
    peer_data(s, $urandom_range(s.mss, 1));
    env.wait_quiet();
    events_from = event_codes.size();
    env.close_session(s);
    begin
      longint start;
      start = now_cycle();
      while (s.state != TCP_TIME_WAIT && now_cycle() - start < 5000) @(posedge env.misc.clk);
    end
    if (s.state != TCP_TIME_WAIT) begin
      env.error($sformatf("session %0d never reached TIME_WAIT", s.index));
      return;
    end
    last_fin = s.time_wait_entry;
    env.note($sformatf("TIME_WAIT entered by the FIN ending at cycle %0d", last_fin));

    // Repeat the FIN well before the timer would expire
    for (int r = 0; r < repeats; r++) begin
      yl_rx_item item;
      int unsigned acks;
      bit [31:0] state;
      wait_until(last_fin + (length - 2) * tick_period + tick_period / 2 - 20);
      read_state(s, state);
      if (state[3:0] != TCP_TIME_WAIT) begin
        env.error($sformatf("session %0d left TIME_WAIT before the repeated FIN %0d", s.index, r + 1));
        break;
      end
      acks = s.pure_acks;
      item = env.send_frame(env.peer_frame(s, TCP_FIN | TCP_ACK, s.peer_snd_nxt - 1, s.peer_rcv_nxt), s.index);
      while (item.fcs_cycle < 0) @(posedge env.misc.clk);
      last_fin = item.fcs_cycle;
      s.time_wait_entry = last_fin;
      foreach (s.events[i])
        if (s.events[i].code == EVT_CLOSED) s.events[i].raised = last_fin + (length + 1) * tick_period;
      env.wait_cycles(300);
      if (s.pure_acks == acks) env.error($sformatf("repeated FIN ending at cycle %0d was not acknowledged", last_fin));
      else env.note($sformatf("repeated FIN ending at cycle %0d acknowledged", last_fin));
    end

    // The timer counts from the last FIN, so the exit lies between these ticks
    lower = tick_after(last_fin, length);
    upper = tick_after(last_fin + 10, length + 1) + 20;
    closed_read = -1;
    while (now_cycle() < upper + 200) begin
      bit [31:0] state;
      longint    issued;
      issued = now_cycle();
      read_state(s, state);
      if (state[3:0] == TCP_CLOSED) begin
        closed_read = now_cycle();
        if (closed_read < lower)
          env.error($sformatf("session %0d read CLOSED at cycle %0d, before tick %0d after the last FIN (cycle %0d)",
                              s.index, closed_read, length, lower));
        break;
      end
      if (state[3:0] != TCP_TIME_WAIT)
        env.error($sformatf("session %0d in state %0d during TIME_WAIT", s.index, state[3:0]));
      if (issued > upper)
        env.error($sformatf("session %0d still in TIME_WAIT at cycle %0d, after tick %0d after the last FIN",
                            s.index, issued, length + 1));
      env.wait_cycles(8);
    end
    closed_event = first_event_cycle(s.index, EVT_CLOSED, events_from);
    if (closed_read < 0 || closed_event < 0) begin
      env.error($sformatf("session %0d did not leave TIME_WAIT", s.index));
    end else begin
      if (closed_event < lower || closed_event > upper + 20)
        env.error($sformatf("CLOSED event at cycle %0d, expected between cycles %0d and %0d", closed_event, lower,
                            upper + 20));
      env.note($sformatf("measure time_wait_exit %0d cycles after the last FIN (ticks %0d and %0d are at %0d and %0d)",
                         closed_event - last_fin, length, length + 1, lower - last_fin,
                         tick_after(last_fin, length + 1) - last_fin));
    end
    while (s.events.size() != 0) @(posedge env.misc.clk);
    env.wait_cycles(20);
  end
  env.close_counters(counters);
endtask

// Probe expiry meeting a window update

task automatic probe_recheck();
  int unsigned picked[$];
  toe_session  s;
  int          spread[17] = '{-30, -20, -12, -8, -6, -4, -3, -2, -1, 0, 1, 2, 3, 4, 6, 8, 12};
  int unsigned length;
  string       reached;

  reached = "";
  start_wire_monitor();
  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  env.globals.rto_init = 3;
  env.globals.rto_max  = 3;
  env.write_reg(REG_RTO_INIT, 3);
  env.write_reg(REG_RTO_MAX, 3);

  phase($sformatf("open session %0d at zero window, the test is the peer", s.index));
  own_open(s, 16'h0000);
  length = 100;

  foreach (spread[t]) begin
    longint    probes[$];
    longint    expiry;
    longint    window_fcs;
    longint    data_start;
    bit [31:0] probe_seq;
    int        mark;
    int        scan;
    yl_rx_item item;

    // Commit a segment that cannot go and take two probes
    probes.delete();
    probe_seq = s.snd_una - 1;
    mark = wire_frames.size();
    env.queue_order(s.index, length);
    while (s.queued_bytes != 0) @(posedge env.misc.clk);
    scan = mark;
    while (probes.size() < 2) begin
      int index;
      next_wire_frame(s, scan, 12 * tick_period, index);
      if (index < 0) begin
        env.error($sformatf("session %0d: %0d window probes at zero window", s.index, probes.size()));
        return;
      end
      if (!probe_frame(s, wire_frames[index])) begin
        env.error($sformatf("session %0d sent %s at zero window", s.index, wire_frames[index].describe()));
        return;
      end
      probes.push_back(wire_starts[index]);
      scan = index + 1;
    end

    // Aim the window update at the next expiry tick
    expiry = tick_at_or_before(probes[1]) + (probes[1] - probes[0]);
    wait_until(expiry + spread[t] - 9);
    s.peer_window = 16'hFFFF;
    item = env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_iss + 1, s.snd_una), s.index);
    while (item.fcs_cycle < 0) @(posedge env.misc.clk);
    window_fcs = item.fcs_cycle;
    s.right_edge = s.snd_una + 32'hFFFF;

    // With the update ahead of the expiry tick, a probe may only start while the update is on its
    // way: its window is in the scheduler 6 cycles after the last FCS byte, and a frame granted
    // before that starts within 3 more cycles.
    data_start = -1;
    while (data_start < 0) begin
      int index;
      next_wire_frame(s, scan, 800, index);
      if (index < 0) break;
      scan = index + 1;
      if (probe_frame(s, wire_frames[index])) begin
        probes.push_back(wire_starts[index]);
        if (wire_starts[index] > window_fcs + 9 && window_fcs < expiry)
          env.error($sformatf("window probe at cycle %0d, %0d cycles after the window update ended ahead of the expiry tick",
                              wire_starts[index], wire_starts[index] - window_fcs));
      end else if (wire_frames[index].payload.size() != 0) begin
        data_start = wire_starts[index];
        check_own_data(s, wire_frames[index]);
      end else begin
        env.error($sformatf("session %0d sent %s after the window opened", s.index, wire_frames[index].describe()));
      end
    end
    if (data_start < 0) begin
      env.error($sformatf("session %0d sent no data within 800 cycles of the window update", s.index));
      return;
    end
    env.note($sformatf("  update ends %0d cycles from the expiry tick: %0d probes after it%s, data %0d cycles after it",
                       window_fcs - expiry, probes.size() - 2,
                       (probes.size() > 2) ? $sformatf(" (the last %0d cycles after it)", probes[$] - window_fcs) : "",
                       data_start - window_fcs));
    reached = {reached, $sformatf(" %0d", window_fcs - expiry)};

    // Acknowledge with a zero window, then nothing may follow
    s.peer_window = 0;
    void'(env.send_frame(env.peer_frame(s, TCP_ACK, s.peer_iss + 1, s.snd_nxt), s.index));
    s.snd_una = s.snd_nxt;
    s.right_edge = s.snd_una;
    mark = scan;
    env.wait_cycles(8 * tick_period);
    for (int i = mark; i < wire_frames.size(); i++) begin
      if (wire_keys[i] != session_key(s)) continue;
      if (wire_frames[i].flags == TCP_ACK && wire_frames[i].seq == probe_seq)
        env.error($sformatf("window probe %s at cycle %0d, %0d cycles after the window update ended, with the data sent",
                            wire_frames[i].describe(), wire_starts[i], wire_starts[i] - window_fcs));
      else
        env.error($sformatf("session %0d sent %s at cycle %0d with nothing to send", s.index,
                            wire_frames[i].describe(), wire_starts[i]));
    end
  end
  env.note($sformatf("window updates placed at offsets%s from the probe expiry tick", reached));
endtask

function bit probe_frame(toe_session s, yl_frame f);
  return probe_below(f, s.snd_una);
endfunction

// Whether a frame is a window probe of a session whose snd_una was una
function bit probe_below(yl_frame f, bit [31:0] una);
  return f.flags == TCP_ACK && f.payload.size() == 0 && f.seq == una - 1;
endfunction

// Next unsent segment of an own session, checked against the committed order
function void check_own_data(toe_session s, yl_frame f);
  toe_segment segment;
  if (s.next_unsent >= s.segments.size()) begin
    env.error($sformatf("session %0d sent %s with no committed segment waiting", s.index, f.describe()));
    return;
  end
  segment = s.segments[s.next_unsent];
  if (f.flags != (TCP_ACK | TCP_PSH) || f.seq != segment.seq || f.seq != s.snd_nxt || f.payload != segment.data ||
      f.ack != s.rcv_nxt)
    env.error($sformatf("session %0d sent %s, expected segment %08x of %0d bytes with ACK %08x", s.index,
                        f.describe(), segment.seq, segment.data.size(), s.rcv_nxt));
  s.next_unsent++;
  s.snd_nxt = segment.seq + segment.data.size();
endfunction

// OPEN while the RST of an ABORT waits

bit feeding;

task automatic feed_orders(int unsigned busy[$]);
  while (feeding) begin
    foreach (busy[i]) begin
      toe_session b;
      b = env.sessions[busy[i]];
      if (env.orders.pending.num() < 3 && env.order_fits(b, b.eff_mss)) env.queue_order(b.index, b.eff_mss);
    end
    @(posedge env.misc.clk);
  end
endtask

function longint rst_start_since(toe_session s, int mark);
  for (int i = mark; i < wire_frames.size(); i++)
    if (wire_keys[i] == session_key(s) && wire_frames[i].flags[2]) return wire_starts[i];
  return -1;
endfunction

task automatic check_open_changed_nothing(toe_session s, string when);
  bit [31:0] value;
  read_state(s, value);
  if (value[3:0] != TCP_CLOSED || value[STATE_OPEN_PEND_BIT])
    env.error($sformatf("session %0d state %08x after the OPEN refused %s", s.index, value, when));
  env.read_reg(s.session_reg(SESS_ISS), value);
  if (value != s.iss) env.error($sformatf("session %0d ISS %08x after the OPEN refused %s", s.index, value, when));
endtask

task automatic open_refused_rst_pending();
  int unsigned picked[$];
  int unsigned busy[$];
  toe_session  s;
  int          clean;

  clean = 0;
  start_wire_monitor();
  void'(pick_sessions(4, picked));
  s = env.sessions[picked[0]];
  busy = picked[1:$];
  foreach (busy[i]) begin
    env.sessions[busy[i]].mss = 1460;
    env.sessions[busy[i]].peer_mss = 1460;
  end
  open_all(picked);
  env.wait_quiet();
  env.orders.gap_percent = 0;

  for (int trial = 0; trial < 6; trial++) begin
    bit        hold_events;
    int        mark;
    int        events_from;
    longint    written;
    longint    rst_start;
    bit [1:0]  resp;

    hold_events = (trial % 2) == 1;
    phase($sformatf("trial %0d: ABORT on a busy port%s", trial, hold_events ? ", events held" : ""));
    feeding = 1;
    fork
      feed_orders(busy);
    join_none

    // Abort just after a long frame has started, so the RST has to wait for it
    env.wait_cycles(300);
    do @(posedge env.misc.clk); while (!(env.tx.vif.c[0] && env.tx.vif.d[7:0] == XG_START));
    env.wait_cycles(10);
    if (hold_events) env.event_sink.ready_percent = 0;
    mark = wire_frames.size();
    events_from = event_codes.size();
    env.abort_session(s);

    // OPEN before the RST leaves, after RESET has drained unless events are held
    if (!hold_events) while (first_event_cycle(s.index, EVT_RESET, events_from) < 0) @(posedge env.misc.clk);
    env.axil.write(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_OPEN}, resp);
    written = now_cycle();
    rst_start = rst_start_since(s, mark);
    if (rst_start >= 0 && rst_start <= written) begin
      env.note($sformatf("  RST started at cycle %0d, before the OPEN ended at %0d, trial not counted", rst_start,
                         written));
    end else begin
      clean++;
      if (resp != RESP_SLVERR)
        env.error($sformatf("OPEN of session %0d answered %0d while its RST was waiting", s.index, resp));
      else env.note($sformatf("  OPEN refused at cycle %0d with the RST still waiting", written));
    end
    check_open_changed_nothing(s, "with the RST waiting");

    // After the RST, an OPEN is still refused while RESET waits in the queue
    while (rst_start_since(s, mark) < 0) @(posedge env.misc.clk);
    feeding = 0;
    if (hold_events) begin
      env.wait_cycles(50);
      env.axil.write(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_OPEN}, resp);
      if (resp != RESP_SLVERR)
        env.error($sformatf("OPEN of session %0d answered %0d with RESET undrained", s.index, resp));
      check_open_changed_nothing(s, "with RESET undrained");
      env.event_sink.ready_percent = 100;
    end
    while (s.events.size() != 0) @(posedge env.misc.clk);
    while (env.orders.pending.num() != 0 || env.orders.busy) @(posedge env.misc.clk);
    env.wait_cycles(100);

    // Only the RST went out, now the OPEN is taken
    for (int i = mark; i < wire_frames.size(); i++)
      if (wire_keys[i] == session_key(s) && !wire_frames[i].flags[2])
        env.error($sformatf("session %0d sent %s after its ABORT", s.index, wire_frames[i].describe()));
    s.iss = $urandom;
    open_all(picked[0:0]);
    order_when_room(s, $urandom_range(s.eff_mss, 1));
    env.wait_quiet();
  end
  if (clean < 3) env.error($sformatf("only %0d trials had the OPEN before the RST", clean));
  check_registers(picked);
  env.close_counters(counters);
endtask

// Order path throughput

task automatic order_throughput(bit alternating);
  int unsigned picked[$];
  longint      beats;
  longint      cycles;
  longint      gaps;

  beats = 0;
  cycles = 0;
  gaps = 0;
  void'(pick_sessions(alternating ? 3 : 1, picked));
  foreach (picked[i]) begin
    env.sessions[picked[i]].mss = 1460;
    env.sessions[picked[i]].peer_mss = 1460;
  end
  open_all(picked);
  env.wait_quiet();
  env.orders.gap_percent = 0;

  for (int burst = 0; burst < 6; burst++) begin
    int unsigned lengths[$];
    int unsigned expected;
    longint      burst_beats;
    longint      burst_cycles;
    bit          first_beat;
    int unsigned first_stalls;
    int unsigned later_stalls;

    lengths.delete();
    expected = 0;

    // Runs of one-beat packets between longer ones, at most 1500 bytes and 20 packets a session
    for (int i = 0; i < 20 * picked.size(); i++) begin
      if ((i / 6) % 2 == 0) lengths.push_back($urandom_range(8, 1));
      else lengths.push_back($urandom_range(120, 9));
    end
    foreach (lengths[i]) begin
      env.queue_order(picked[i % picked.size()], lengths[i]);
      expected += (lengths[i] + 7) / 8;
    end

    // Count from the first valid beat to the last handshake, and where tready was low
    do @(posedge env.misc.clk); while (!env.orders.vif.tvalid);
    burst_beats = 0;
    burst_cycles = 0;
    first_beat = 1;
    first_stalls = 0;
    later_stalls = 0;
    while (burst_beats < expected) begin
      if (env.orders.vif.tvalid) begin
        burst_cycles++;
        if (env.orders.vif.tready) begin
          burst_beats++;
          first_beat = env.orders.vif.tlast;
        end else if (first_beat) begin
          first_stalls++;
        end else begin
          later_stalls++;
        end
      end else begin
        gaps++;
      end
      if (burst_beats < expected) @(posedge env.misc.clk);
    end
    env.note($sformatf("burst %0d: %0d packets, %0d beats in %0d cycles, tready low %0d cycles at first beats and %0d at later beats",
                       burst, lengths.size(), burst_beats, burst_cycles, first_stalls, later_stalls));
    beats += burst_beats;
    cycles += burst_cycles;
    env.wait_quiet();
  end
  if (gaps != 0) env.error($sformatf("the order driver left %0d cycles without tvalid inside a burst", gaps));
  $display("measure order_beats_per_cycle %0.3f beats %0d cycles %0d", real'(beats) / real'(cycles), beats, cycles);
  if (beats != cycles)
    env.error($sformatf("order path took %0d beats in %0d cycles with tvalid high", beats, cycles));
  check_registers(picked);
  env.close_counters(counters);
endtask

// An ARM refused for the window starts window probes with nothing waiting, and a new window stops
// them
task automatic probe_after_window_refusal();
  int unsigned     picked[$];
  toe_session      s;
  yl_strat_request arm;
  longint          start;
  int unsigned     probes;

  void'(pick_sessions(1, picked));
  s = env.sessions[picked[0]];
  s.peer_shift_option = 0;
  open_all(picked);
  env.wait_quiet();
  env.globals.rto_init = 3;
  env.globals.rto_max  = 6;
  env.write_reg(REG_RTO_INIT, 3);
  env.write_reg(REG_RTO_MAX, 6);
  env.write_template(spec_template(0, 150, 1));

  phase($sformatf("session %0d: window of 120 bytes, ARM of a 150-byte template", s.index));
  s.peer_window = 120;
  env.peer_send_ack(s);
  env.wait_cycles(100);
  probes = s.probes;
  spec_arm(s, 0, arm);
  if (arm.accepted || arm.reason != REFUSE_WINDOW)
    env.error($sformatf("ARM %s with reason %0d, expected REFUSE_WINDOW",
                        arm.accepted ? "accepted" : "refused", arm.reason));

  phase("probes with nothing waiting, answered with the same window");
  start = now_cycle();
  while (s.probes < probes + 3 && now_cycle() - start < 30 * tick_period) @(posedge env.misc.clk);
  if (s.probes < probes + 3)
    env.error($sformatf("%0d window probes in %0d cycles after the refusal", s.probes - probes,
                        now_cycle() - start));
  env.note($sformatf("  %0d probes in %0d cycles after the refusal", s.probes - probes,
                     now_cycle() - start));

  phase("new window, probes stop and the ARM is taken");
  s.peer_window = 16'hFFFF;
  env.peer_send_ack(s);
  env.wait_cycles(2 * tick_period);
  probes = s.probes;
  env.wait_cycles(20 * tick_period);
  if (s.probes != probes)
    env.error($sformatf("%0d window probes after the window changed", s.probes - probes));
  spec_arm(s, 0, arm);
  if (!arm.accepted) env.error($sformatf("ARM refused with reason %0d after the window opened", arm.reason));
  void'(env.strat_send(STRAT_CANCEL, s.index));
  spec_wait_idle();
  env.wait_quiet();
  check_registers(picked);
  env.close_counters(counters);
endtask
