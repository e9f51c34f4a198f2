// Session model, exchange peer and scoreboard

package tb_toe_model_pkg;
  import yl_pkg::*;
  import yl_reg_pkg::*;
  import yl_tb_pkg::*;

  // Cycles between timer ticks, which tb_toe may take from +tick_cycles before the first tick
  int tick_period = 100;

  localparam int EVENT_SLACK = 64;

  typedef enum int {
    PEER_LISTEN,
    PEER_SYN_RCVD,
    PEER_OPEN,
    PEER_FIN_SENT,
    PEER_CLOSED
  } peer_state_e;

  typedef enum int {
    ACK_AT_ONCE,
    ACK_DELAYED,
    ACK_STRETCHED,
    ACK_HELD
  } ack_policy_e;

  // Segment owed an answer, with the first and last cycle in which it may set ack_now
  typedef struct packed {
    longint end_cycle;
    longint first;
    longint last;
  } owed_ack_t;

  typedef class toe_peer_link;

  class toe_segment;
    bit [31:0] seq;
    bytes_t    data;
    longint    committed;
    longint    first_sent = -1;
    int        sends;
  endclass

  class toe_expected_payload;
    int unsigned session;
    bytes_t      data;
    bit          good;
    bit          optional;
    bit          partial;
    string       origin;
  endclass

  class toe_expected_event;
    int unsigned code;
    bit [7:0]    reason;
    longint      raised;
  endclass

  class toe_globals;
    bit [47:0] local_mac = 48'h02_1E_7C_00_00_01;
    bit [15:0] rcv_wnd = 16'hFFFF;
    bit [3:0]  rcv_shift = 4'd2;
    bit [7:0]  ttl = 8'd64;
    bit [15:0] rto_init = 16'd200;
    bit [15:0] rto_max = 16'd1600;
    bit [3:0]  retry_limit = 4'd4;
    bit [15:0] time_wait = 16'd4;
    bit [15:0] resv_limit = 16'd64;
  endclass

  class toe_session;
    int unsigned index;

    // Session registers
    bit [47:0] remote_mac;
    bit        vlan_en;
    bit [15:0] vlan_tci;
    bit [31:0] local_ip;
    bit [31:0] remote_ip;
    bit [15:0] local_port;
    bit [15:0] remote_port;
    bit [15:0] mss;
    bit [31:0] iss;
    bit        wscale_en;
    bit [3:0]  wscale;

    // Expected engine state
    tcp_state_e state = TCP_CLOSED;
    bit         close_pending;
    bit         fin_sent;
    bit [31:0]  snd_una;
    bit [31:0]  snd_nxt;
    bit [31:0]  commit_tail;
    bit [31:0]  rcv_nxt;
    bit [31:0]  right_edge;
    bit [31:0]  snd_wl1;
    bit [31:0]  snd_wl2;
    bit [31:0]  edge_before;
    longint     edge_moved = -1;
    bit [31:0]  last_ack;
    bit         ack_valid;
    owed_ack_t  owed[$];
    bit         ack_credit;
    longint     last_pure_ack_end = -1;
    int unsigned eff_mss;
    int unsigned peer_shift;
    toe_segment segments[$];
    int unsigned next_unsent;
    bit         expect_rst;
    longint     established_cycle = -1;
    longint     time_wait_entry = -1;
    int         dup_acks_sent;
    bit         fast_rtx_allowed;
    int         fast_rtx_head = -1;
    longint     fast_rtx_done = -1;

    // Start and last payload word of the resend, last check cycle that may see the fast retransmit in
    // progress, first check cycle that may see it start, and the checks answered as if it had ended
    longint     fast_rtx_start = -1;
    longint     fast_rtx_last_word = -1;
    longint     fast_rtx_last_view = -1;
    longint     fast_rtx_from = -1;
    longint     fast_rtx_clears[$];
    int unsigned rtx_allowance;
    int unsigned rtx_events;

    // Statistics
    int unsigned syn_frames;
    int unsigned data_frames;
    int unsigned rtx_frames;
    int unsigned fast_rtx_frames;
    int          goback_next = -1;
    longint      goback_cycle = -1;
    int unsigned pure_acks;
    int unsigned probes;
    int unsigned orders_taken;
    int unsigned queued_bytes;
    int unsigned orders_dropped;

    // Exchange peer
    peer_state_e peer_state = PEER_LISTEN;
    ack_policy_e ack_policy = ACK_AT_ONCE;
    int unsigned ack_delay_max = 40;
    bit [31:0]  peer_iss;
    bit         peer_iss_fixed;
    bit [15:0]  peer_mss = 16'd1460;
    bit [3:0]   peer_shift_option = 4'd3;
    bit         peer_sends_wscale = 1;
    bit [15:0]  peer_window = 16'hFFFF;
    bit [31:0]  peer_snd_nxt;
    bit [31:0]  peer_snd_una;
    bit [31:0]  peer_rcv_nxt;
    bytes_t     peer_received;
    bytes_t     peer_outbox[$];
    longint     ack_due = -1;
    int         unacked_segments;
    bit         peer_fin_queued;
    bit         peer_fin_with_ack;
    bit         answer_probes = 1;
    bit         peer_silent;
    toe_peer_link link;

    // Expected events and payload
    toe_expected_event events[$];

    // Speculative path
    bit         ingress_open;
    longint     ingress_first = -1;
    longint     ingress_last = -1;
    bit         window_refused;
    int unsigned spec_frames;
    int unsigned spec_aborted;

    // RST sequence after a frame that passed its commit point, if the kill came later
    bit         rst_seq_alt_valid;
    bit [31:0]  rst_seq_alt;

    // Whole speculative frame of a killed session that the peer took, committed once the RST follows it
    bit         killed_whole_valid;
    bit [31:0]  killed_whole_seq;
    bytes_t     killed_whole_data;

    function new(int unsigned index);
      this.index = index;
    endfunction

    function bit [15:0] session_reg(bit [5:0] offset);
      return SESS_BASE + 16'(index * SESS_STRIDE) + {10'd0, offset};
    endfunction

    function void expect_event(int unsigned code, bit [7:0] reason, longint raised);
      toe_expected_event item;
      item        = new();
      item.code   = code;
      item.reason = reason;
      item.raised = raised;
      events.push_back(item);
    endfunction

    function int unsigned outstanding_bytes();
      return commit_tail - snd_una;
    endfunction

    // Bank space counted from the line of the oldest unacknowledged record
    function int unsigned bank_free();
      bit [31:0] head;
      head = commit_tail;
      foreach (segments[i]) begin
        if (seq_before(snd_una, segments[i].seq + segments[i].data.size())) begin
          head = segments[i].seq;
          break;
        end
      end
      return 4096 - ((commit_tail - (head & ~32'd15)) & 32'hFFFF);
    endfunction

    function int unsigned unsent_records();
      return segments.size() - next_unsent;
    endfunction

    function bit synchronized();
      return state inside {TCP_ESTABLISHED, TCP_FIN_WAIT_1, TCP_FIN_WAIT_2, TCP_CLOSING,
                           TCP_TIME_WAIT, TCP_CLOSE_WAIT, TCP_LAST_ACK};
    endfunction
  endclass

  // Order template as written over the register port
  class toe_template;
    int unsigned index;
    int unsigned length;
    bit [7:0]    payload[TEMPLATE_BYTES];
    int unsigned offset[NUM_FIELDS];
    int unsigned width[NUM_FIELDS];
    bit          used[NUM_FIELDS];
    bit          valid;

    function new(int unsigned index);
      this.index = index;
    endfunction

    // Layout rules for setting VALID
    function bit layout_ok();
      if (length < 3 || length > TEMPLATE_BYTES) return 0;
      for (int f = 0; f < NUM_FIELDS; f++) begin
        if (!used[f]) continue;
        if (width[f] == 0 || width[f] > FIELD_MAX_BYTES) return 0;
        if (offset[f] + width[f] > length - 2) return 0;
        for (int g = 0; g < f; g++)
          if (used[g] && offset[f] < offset[g] + width[g] && offset[g] < offset[f] + width[f]) return 0;
      end
      return 1;
    endfunction

    function bit [31:0] field_word(int unsigned f);
      return {16'd0, used[f], 3'd0, 4'(width[f]), 8'(offset[f])};
    endfunction

    function bytes_t bytes();
      bytes_t data;
      for (int i = 0; i < length; i++) data.push_back(payload[i]);
      return data;
    endfunction
  endclass

  typedef enum int {
    SPEC_IDLE,
    SPEC_ARMED,
    SPEC_COMMITTED,
    SPEC_ON_WIRE,
    SPEC_TAIL
  } spec_phase_e;

  // The one speculative frame of the port
  class toe_spec_frame;
    spec_phase_e phase = SPEC_IDLE;
    int unsigned session;
    int unsigned template_id;
    toe_template shape;
    longint      arm_cycle;
    bit [31:0]   seq;
    bytes_t      placeholder;
    bit          bound[NUM_FIELDS];
    bit [63:0]   value[NUM_FIELDS];
    longint      bind_cycle[NUM_FIELDS];
    bit          reserved;
    int unsigned ticks_after_arm;
    longint      commit_cycle = -1;
    longint      start_cycle = -1;
    longint      last_word_cycle = -1;
    longint      end_cycle = -1;
    longint      abort_cycle = -1;
    refuse_e     abort_reason;
    bit          killed;
    longint      kill_from = -1;
    longint      kill_to = -1;
    longint      lapse_cycle = -1;
    int unsigned longest_words;
    int unsigned header_bytes;
    bit [31:0]   acks[$];
    toe_segment  segment;
  endclass

  // Session state as an ARM check would read it in one cycle
  typedef struct {
    longint      cycle;
    bit          spec_busy;
    bit          spec_busy_unsure;
    tcp_state_e  state;
    bit          close_pending;
    bit          ingress_open;
    bit          ingress_ending;
    bit          ingress_late;
    bit          unsent;
    bit          unsent_unsure;
    bit          rtx_possible;
    int          window;
    int unsigned bank_free;
    bit          records_full;
    bit          room_held;
    bit          records_held;
    int unsigned bank_free_held;
    int unsigned eff_mss;
    bit [31:0]   commit_tail;
    bit [31:0]   rcv_nxt;
  } arm_view_t;

  // Pulse on strat_disarm_o expected inside a window
  class toe_disarm_expect;
    int unsigned session;
    longint      from;
    longint      to;
    string       cause;
  endclass

  // Frame travelling on one direction of the lossy link
  class toe_wire_frame;
    yl_frame     frame;
    int unsigned session;
    longint      due;
    bit          held;
    int unsigned overtaken;
    rx_fault_e   fault = RX_GOOD;
  endclass

  // One direction of the link between the engine and the exchange peer
  class toe_lossy_channel;
    int unsigned loss_percent;
    int unsigned duplicate_percent;
    int unsigned reorder_percent;
    int unsigned delay_percent;
    int unsigned corrupt_percent;
    int unsigned delay_max = 120;
    int unsigned hold_max = 800;
    toe_wire_frame queue[$];
    longint      last_due[NUM_SESSIONS];
    int unsigned payload_held;
    int unsigned drop_data[NUM_SESSIONS];

    // Statistics
    int unsigned frames;
    int unsigned lost;
    int unsigned duplicated;
    int unsigned reordered;
    int unsigned delayed;
    int unsigned corrupted;

    function void quiet();
      loss_percent      = 0;
      duplicate_percent = 0;
      reorder_percent   = 0;
      delay_percent     = 0;
      corrupt_percent   = 0;
    endfunction

    function void enqueue(toe_wire_frame item);
      queue.push_back(item);
      payload_held += item.frame.payload.size();
    endfunction

    function void push(yl_frame frame, int unsigned session, longint now);
      toe_wire_frame item;
      frames++;

      // Lose the next data frames of a session on request, ahead of the random draws
      if (drop_data[session] != 0 && frame.payload.size() != 0) begin
        drop_data[session]--;
        lost++;
        return;
      end
      if ($urandom_range(99) < loss_percent) begin
        lost++;
        return;
      end
      item         = new();
      item.frame   = frame;
      item.session = session;
      item.due     = now;
      if ($urandom_range(99) < delay_percent) begin
        delayed++;
        item.due += $urandom_range(delay_max, 1);
      end

      // Jitter keeps the order, only a held frame is overtaken
      if (item.due < last_due[session]) item.due = last_due[session];
      if ($urandom_range(99) < corrupt_percent) begin
        corrupted++;
        item.fault = RX_BAD_FCS;
      end
      if ($urandom_range(99) < reorder_percent) begin
        reordered++;
        item.held      = 1;
        item.overtaken = $urandom_range(3, 1);
        item.due       = now + hold_max;
      end else begin
        last_due[session] = item.due;
      end
      enqueue(item);

      // Second copy right behind the first
      if ($urandom_range(99) < duplicate_percent) begin
        toe_wire_frame copy;
        duplicated++;
        copy         = new();
        copy.frame   = frame;
        copy.session = session;
        copy.due     = item.due + $urandom_range(30, 1);
        if (!item.held) last_due[session] = copy.due;
        enqueue(copy);
      end
    endfunction

    // Take every frame due in this cycle, in link order
    function void deliver(longint now, ref toe_wire_frame out[$]);
      for (int i = 0; i < queue.size(); ) begin
        toe_wire_frame item;
        item = queue[i];
        if (now < item.due) begin
          i++;
          continue;
        end
        queue.delete(i);
        payload_held -= item.frame.payload.size();
        out.push_back(item);
        if (item.held) continue;

        // Frames held before this one count it as passed
        for (int k = 0; k < i; k++) begin
          if (!queue[k].held || queue[k].session != item.session || queue[k].overtaken == 0) continue;
          queue[k].overtaken--;
          if (queue[k].overtaken == 0) queue[k].due = now + 1;
        end
      end
    endfunction
  endclass

  // Exchange peer state behind the lossy link
  class toe_peer_link;
    // Receiver and its application
    int unsigned buffer_size;
    int unsigned unread;
    bit [7:0]    early[bit [31:0]];
    bit [31:0]   right_edge;
    int unsigned shift;
    int unsigned read_rate;
    int unsigned stall_percent;
    int unsigned stall_max;
    longint      stall_until = -1;
    bit          stall_hold;
    int unsigned ack_every;
    int unsigned ack_delay;
    int unsigned segments_unacked;
    longint      ack_due = -1;

    // Sender
    bytes_t      sent_stream;
    toe_segment  unacked[$];
    int          resend_next = -1;
    bit          resend_head;
    int unsigned rto_base;
    int unsigned rto_max;
    int unsigned rto_cycles;
    longint      rto_due = -1;
    int unsigned dup_acks;
    bit [31:0]   engine_edge;

    // Statistics
    int unsigned segments_taken;
    int unsigned segments_trimmed;
    int unsigned segments_early;
    int unsigned segments_old;
    int unsigned segments_refused;
    int unsigned probes_answered;
    int unsigned acks_sent;
    int unsigned dup_acks_sent;
    int unsigned zero_windows;
    int unsigned window_updates;
    int unsigned dup_acks_seen;
    int unsigned timeouts;
    int unsigned fast_resends;
    int unsigned resent_segments;
    int unsigned stalls;
  endclass
endpackage
