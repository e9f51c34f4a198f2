// Top-level environment and scoreboard

package tb_toe_env_pkg;
  import yl_pkg::*;
  import yl_reg_pkg::*;
  import yl_tb_pkg::*;
  import tb_toe_model_pkg::*;

  localparam int ORDER_TAKEN = -1;
  localparam int ORDER_DROP_ANY = -2;
  localparam int RX_IN_TRANSIT_LIMIT = 1400;

  // Cycles of session state an ARM check may have seen, and the reach of a received RST
  localparam int ARM_HISTORY = 9;

  // Cycles past L + 5 in which a taken packet may still refuse an ARM, for a buffer that held beats back
  localparam int INGRESS_HOLD_SLACK = 8;
  localparam int KILL_SLACK = 10;

  // Cycles after an ACK in which a frame may still follow the window it replaced
  localparam int EDGE_SLACK = 16;
  localparam int PROBE_SLACK = 256;

  // A segment that calls for an answer sets ack_now 4 cycles after its last FCS byte, or 5 when its
  // receive event is late. A frame that started in lane 4 and ends in lanes 0 to 3 leaves the MAC a
  // cycle earlier, so its answer may be set 3 cycles after. A pure ACK answers every reason set up to
  // its decision cycle, one cycle before its take.
  localparam int ACK_RAISE_FIRST = 4;
  localparam int ACK_RAISE_EARLY = 3;
  localparam int ACK_RAISE_LAST = 5;

  // A decided frame reaches /S/ 10 cycles later when nothing holds it, and the first /S/ allowed after
  // a frame is at most 3 cycles after its /T/
  localparam int DECIDE_TO_START = 10;
  localparam int FIRST_START_AFTER_END = 3;

  // An owed answer reaches the scheduler's request register 2 cycles after it is set, and a session is
  // eligible again at most 4 cycles after the /T/ of its previous frame. Cycles beyond the decision
  // and the start that a free port may take before an owed pure ACK must start (a withdrawn frame can
  // delay the decision).
  localparam int ANSWER_SEEN = 2;
  localparam int ELIGIBLE_AFTER_END = 4;
  localparam int ANSWER_SLACK = 4;

  function automatic string refuse_name(int unsigned reason);
    refuse_e value;
    value = refuse_e'(reason);
    return value.name();
  endfunction

  function automatic string code_name(int unsigned code);
    evt_code_e value;
    value = evt_code_e'(code);
    return value.name();
  endfunction

  function automatic string rx_drop_name(int unsigned code);
    rx_drop_e value;
    value = rx_drop_e'(code);
    return value.name();
  endfunction

  function automatic string order_drop_name(int unsigned code);
    order_drop_e value;
    value = order_drop_e'(code);
    return value.name();
  endfunction

  class toe_env;
    virtual yl_misc_if  misc;
    yl_axil_master      axil;
    yl_order_driver     orders;
    yl_payload_sink     payload;
    yl_event_sink       event_sink;
    yl_strat_driver     strat;
    yl_xgmii_rx_driver  rx;
    yl_xgmii_tx_monitor tx;
    yl_pcap_writer      tx_pcap;
    yl_pcap_writer      rx_pcap;
    int                 rx_notes;
    string              outdir;
    string              test_name;
    bit                 trace;

    toe_globals globals;
    toe_session sessions[NUM_SESSIONS];

    string errors[$];
    int unsigned error_count;
    int unsigned cover_hits[string];
    toe_expected_payload expected_payload[$];
    yl_rx_beat group[$];
    int unsigned rx_in_transit;
    int unsigned payload_groups;
    int unsigned payload_bytes;
    int unsigned order_drop_expect[4];
    int unsigned order_drop_any;
    int unsigned rx_drop_expect[NUM_RX_DROPS];
    int unsigned rx_frames_sent;
    int unsigned tx_frames_seen;
    int unsigned pure_acks_total;
    bit          throttle_rx = 1;
    bit          check_gaps;
    int unsigned busy_gaps;
    int unsigned busy_extra_lanes;
    int unsigned busy_gap_failures;
    longint      last_tx_end = -1;
    int          last_tx_session = -1;

    // Lane history for the decision cycle of a pure ACK: the last frame, the last frame that went
    // through the prep slot, and the cycles in which an armed or speculative frame may hold the port
    longint      lane_end = -1;
    longint      lane_ordinary_start = -1;
    longint      held_from[$];
    longint      held_to[$];
    longint      port_free_from;
    longint      session_frame_end[NUM_SESSIONS];
    toe_segment  tx_note_queue[$];

    // Sessions whose TCP behaviour a test checks itself, with their m_rx beats
    bit          own_checks[NUM_SESSIONS];
    mailbox #(yl_rx_beat) own_rx = new();

    function new(virtual yl_axil_if axil_vif, virtual yl_axis_if order_vif,
                 virtual yl_axis_if rx_vif, virtual yl_evt_if evt_vif,
                 virtual yl_strat_if strat_vif, virtual yl_xgmii_if rxd_vif,
                 virtual yl_xgmii_if txd_vif, virtual yl_misc_if misc);
      this.misc  = misc;
      axil       = new(axil_vif);
      orders     = new(order_vif);
      payload    = new(rx_vif);
      event_sink = new(evt_vif);
      strat      = new(strat_vif, misc, STRAT_RSP_LATENCY);
      rx         = new(rxd_vif);
      tx         = new(txd_vif, misc);
      globals    = new();
      foreach (sessions[i]) begin
        sessions[i] = new(i);
        make_session_config(sessions[i]);
      end
      if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
      trace = $test$plusargs("trace");
      tx_pcap  = new({outdir, "/tx.pcap"});
      rx_pcap  = new({outdir, "/rx.pcap"});
      rx_notes = $fopen({outdir, "/rx_faults.txt"}, "w");
      tx_abort_notes = $fopen({outdir, "/tx_aborted.txt"}, "w");
      spec = new();
      foreach (templates[i]) templates[i] = new(i);
    endfunction

    function void make_session_config(toe_session s);
      s.remote_mac  = {40'h02_E5_C0_00_10, 8'(s.index)};
      s.vlan_en     = $urandom_range(3) == 0;
      s.vlan_tci    = 16'($urandom_range(4095, 1));
      s.local_ip    = 32'h0A00_0001;
      s.remote_ip   = 32'h0A00_0100 + s.index + 1;
      s.local_port  = 16'(40000 + 7 * s.index);
      s.remote_port = 16'(9000 + s.index % 4);
      s.mss         = 16'($urandom_range(1460, 536));
      s.iss         = $urandom;
    endfunction

    function void error(string text);
      error_count++;
      if (errors.size() < 200) errors.push_back(text);
      if (error_count <= 20) $display("[%0d] ERROR: %s", now_cycle(), text);
    endfunction

    function void hit(string name);
      if (cover_hits.exists(name)) cover_hits[name]++;
      else cover_hits[name] = 1;
    endfunction

    function void note(string text);
      $display("[%0d] %s", now_cycle(), text);
    endfunction

    // Agents

    function void idle_ports();
      axil.idle();
      orders.idle();
      strat.idle();
      rx.idle();
    endfunction

    task automatic start();
      fork
        orders.run();
        payload.run();
        event_sink.run();
        strat.run();
        rx.run();
        tx.run();
        watch_tx();
        watch_rx();
        watch_orders_started();
        watch_orders_done();
        watch_payload();
        watch_events();
        peer_loop();
        link_loop();
        spec_watch();
      join_none
    endtask

    // Register access

    task automatic write_reg(bit [15:0] addr, bit [31:0] data, bit [1:0] expect_resp = RESP_OKAY);
      bit [1:0] resp;
      axil.write(addr, data, resp);
      if (resp != expect_resp)
        error($sformatf("write 0x%04x = 0x%08x answered %0d, expected %0d", addr, data, resp,
                        expect_resp));
    endtask

    task automatic read_reg(bit [15:0] addr, output bit [31:0] data,
                            input bit [1:0] expect_resp = RESP_OKAY);
      bit [1:0] resp;
      axil.read(addr, data, resp);
      if (resp != expect_resp)
        error($sformatf("read 0x%04x answered %0d, expected %0d", addr, resp, expect_resp));
    endtask

    task automatic write_globals();
      bit [31:0] id;
      read_reg(REG_ID, id);
      if (id != ID_VALUE) error($sformatf("ID reads 0x%08x, expected 0x%08x", id, ID_VALUE));
      write_reg(REG_LOCAL_MAC_LO, globals.local_mac[31:0]);
      write_reg(REG_LOCAL_MAC_HI, {16'd0, globals.local_mac[47:32]});
      write_reg(REG_RCV_WND, {12'd0, globals.rcv_shift, globals.rcv_wnd});
      write_reg(REG_IP_TTL, {24'd0, globals.ttl});
      write_reg(REG_RTO_INIT, {16'd0, globals.rto_init});
      write_reg(REG_RTO_MAX, {16'd0, globals.rto_max});
      write_reg(REG_RETRY_LIMIT, {28'd0, globals.retry_limit});
      write_reg(REG_TIME_WAIT, {16'd0, globals.time_wait});
      write_reg(REG_RESV_LIMIT, {16'd0, globals.resv_limit});
    endtask

    task automatic write_session(toe_session s);
      write_reg(s.session_reg(SESS_REMOTE_MAC_LO), s.remote_mac[31:0]);
      write_reg(s.session_reg(SESS_REMOTE_MAC_HI), {16'd0, s.remote_mac[47:32]});
      write_reg(s.session_reg(SESS_LOCAL_IP), s.local_ip);
      write_reg(s.session_reg(SESS_REMOTE_IP), s.remote_ip);
      write_reg(s.session_reg(SESS_PORTS), {s.remote_port, s.local_port});
      write_reg(s.session_reg(SESS_VLAN), {15'd0, s.vlan_en, s.vlan_tci});
      write_reg(s.session_reg(SESS_MSS), {11'd0, s.wscale_en, s.wscale, s.mss});
      write_reg(s.session_reg(SESS_ISS), s.iss);
    endtask

    task automatic read_counters(output int unsigned values[NUM_COUNTERS]);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        bit [31:0] data;
        read_reg(REG_CNT_BASE + 16'(4 * i), data);
        values[i] = data;
      end
    endtask

    // Session commands

    task automatic open_session(toe_session s);
      write_session(s);
      s.state         = TCP_SYN_SENT;
      s.close_pending = 0;
      s.fin_sent      = 0;
      s.snd_una       = s.iss;
      s.snd_nxt       = s.iss;
      s.commit_tail   = s.iss + 1;
      s.ack_valid     = 0;
      s.owed.delete();
      s.ack_credit    = 0;
      s.segments.delete();
      s.next_unsent   = 0;
      s.syn_frames    = 0;
      s.expect_rst    = 0;
      s.rst_seq_alt_valid = 0;
      s.killed_whole_valid = 0;
      s.fast_rtx_allowed = 0;
      s.fast_rtx_head = -1;
      s.fast_rtx_done = -1;
      s.fast_rtx_start = -1;
      s.fast_rtx_last_word = -1;
      s.fast_rtx_last_view = -1;
      s.fast_rtx_from = -1;
      s.fast_rtx_clears.delete();
      s.goback_next   = -1;
      s.peer_state    = PEER_LISTEN;
      s.peer_received.delete();
      s.peer_outbox.delete();
      s.ack_due       = -1;
      s.peer_fin_queued = 0;
      s.window_refused = 0;
      s.peer_silent = 0;
      if (!s.peer_iss_fixed) begin
        s.peer_iss = $urandom;
        if ($urandom_range(1)) s.peer_iss[31] = 1;
      end
      write_reg(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_OPEN});
    endtask

    task automatic close_session(toe_session s);
      s.close_pending = 1;
      spec_close(s, now_cycle(), now_cycle() + 60);
      write_reg(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_CLOSE});
    endtask

    task automatic abort_session(toe_session s);
      if (s.synchronized() && s.state != TCP_TIME_WAIT) begin
        s.expect_rst = 1;
        s.expect_event(EVT_RESET, 0, now_cycle());
      end else if (s.state == TCP_TIME_WAIT) begin
        s.expect_event(EVT_CLOSED, 0, now_cycle());
      end else if (s.state == TCP_SYN_SENT) begin
        s.expect_event(EVT_RESET, 0, now_cycle());
      end
      s.state = TCP_CLOSED;
      spec_kill(s, now_cycle(), now_cycle() + 60);
      write_reg(s.session_reg(SESS_CMD), {30'd0, CMD_VALUE_ABORT});
    endtask

    task automatic wait_until_established(toe_session s, int unsigned limit = 20000);
      longint start;
      start = now_cycle();
      while (!(s.state == TCP_ESTABLISHED && s.ack_valid && !has_event(s, EVT_ESTABLISHED))) begin
        @(posedge misc.clk);
        if (now_cycle() - start > limit) begin
          error($sformatf("session %0d not established after %0d cycles (model state %s, SYNs %0d)",
                          s.index, limit, s.state.name(), s.syn_frames));
          finish(test_name);
        end
      end
    endtask

    function bit has_event(toe_session s, int unsigned code);
      foreach (s.events[i]) if (s.events[i].code == code) return 1;
      return 0;
    endfunction

    task automatic wait_cycles(int unsigned count);
      repeat (count) @(posedge misc.clk);
    endtask

    // Orders

    function bytes_t random_bytes(int unsigned length);
      bytes_t data;
      repeat (length) data.push_back(8'($urandom));
      return data;
    endfunction

    function void queue_order(int unsigned session, int unsigned length, bit bad_keep = 0);
      yl_order order;
      order          = new();
      order.session  = session;
      order.data     = random_bytes(length);
      order.bad_keep = bad_keep;
      sessions[session].queued_bytes += length;
      void'(orders.pending.try_put(order));
    endfunction

    // Room for another order, counting the ones still queued, away from the admission limit
    function bit order_fits(toe_session s, int unsigned length);
      return s.state == TCP_ESTABLISHED && !s.close_pending && length <= s.eff_mss &&
             int'(s.bank_free()) - int'(s.queued_bytes) >= int'(s.eff_mss) + 16 &&
             s.segments.size() - first_live(s) < 24;
    endfunction

    function int unsigned first_live(toe_session s);
      foreach (s.segments[i])
        if (seq_before(s.snd_una, s.segments[i].seq + s.segments[i].data.size())) return i;
      return s.segments.size();
    endfunction

    // The drop may be reported at the first or the last beat
    function longint drop_report_cycle(yl_order order);
      return now_cycle() + (order.data.size() + 7) / 8 + 8;
    endfunction

    task automatic watch_orders_started();
      yl_order order;
      forever begin
        toe_session s;
        orders.started.get(order);

        // Decide after the strategy model has checked an ARM of the cycle before
        #2;
        s = sessions[order.session];
        if (!(s.state == TCP_ESTABLISHED && !s.close_pending)) order.verdict = ODROP_STATE;
        else if (spec.phase != SPEC_IDLE && spec.session == order.session &&
                 order.first_cycle >= spec.arm_cycle + 1)
          order.verdict = ODROP_SPEC;
        else if (order.bad_keep) order.verdict = ORDER_DROP_ANY;
        else if (order.data.size() > s.eff_mss) order.verdict = ODROP_OVERMSS;
        else if (s.bank_free() < s.eff_mss || s.segments.size() - first_live(s) >= NUM_RECORDS)
          order.verdict = ODROP_ROOM;
        else order.verdict = ORDER_TAKEN;
        hit(order.verdict == ORDER_TAKEN ? "order taken" : $sformatf("order dropped %0d", order.verdict));
        if (trace)
          note($sformatf("order for session %0d, %0d bytes, tkeep hole %0b, first beat at cycle %0d, verdict %0d, room %0d, records %0d",
                         order.session, order.data.size(), order.bad_keep, order.first_cycle, order.verdict,
                         s.bank_free(), s.segments.size() - first_live(s)));
        if (order.verdict != ORDER_TAKEN) begin
          s.orders_dropped++;
          if (order.verdict == ORDER_DROP_ANY) begin
            order_drop_any++;
            s.expect_event(EVT_ORDER_DROPPED, 8'hFF, drop_report_cycle(order));
          end else begin
            order_drop_expect[order.verdict]++;
            s.expect_event(EVT_ORDER_DROPPED, 8'(1 << order.verdict), drop_report_cycle(order));
          end
        end
      end
    endtask

    task automatic watch_orders_done();
      yl_order order;
      forever begin
        orders.done.get(order);

        // Commit after the verdict of a packet whose first beat is also its last
        #3;
        sessions[order.session].queued_bytes -= order.data.size();
        if (order.verdict != ORDER_TAKEN && order.stalls != 0)
          error($sformatf("dropped order of session %0d held tready low for %0d cycles after its first beat",
                          order.session, order.stalls));
        if (order.verdict == ORDER_TAKEN) begin
          toe_session s;
          toe_segment segment;
          s            = sessions[order.session];
          segment      = new();
          segment.seq  = s.commit_tail;
          segment.data = order.data;
          segment.committed = order.last_cycle;
          s.segments.push_back(segment);
          s.commit_tail += order.data.size();
          s.orders_taken++;
        end
      end
    endtask

    // Peer frames towards the engine

    function yl_frame peer_frame(toe_session s, bit [7:0] flags, bit [31:0] seq, bit [31:0] ack);
      yl_frame f;
      f          = new();
      f.dst_mac  = globals.local_mac;
      f.src_mac  = s.remote_mac;
      f.vlan_en  = s.vlan_en;
      f.vlan_tci = s.vlan_tci;
      f.ip_id    = 16'($urandom);
      f.ip_ttl   = 8'd60;
      f.ip_src   = s.remote_ip;
      f.ip_dst   = s.local_ip;
      f.sport    = s.remote_port;
      f.dport    = s.local_port;
      f.seq      = seq;
      f.ack      = ack;
      f.flags    = flags;
      f.window   = s.peer_window;
      return f;
    endfunction

    function yl_rx_item send_frame(yl_frame f, int session, rx_fault_e fault = RX_GOOD,
                                   int error_at = -1, bit no_pad = 0, int unsigned extra_idle = 0);
      yl_rx_item item;
      item            = new();
      item.tcp        = f;
      item.session    = session;
      item.fault      = fault;
      item.error_at   = error_at;
      item.no_pad     = no_pad;
      item.extra_idle = extra_idle;
      if (fault == RX_IP_CSUM) f.bad_ip_csum = 1;
      if (fault == RX_TCP_CSUM) f.bad_tcp_csum = 1;
      item.frame = f.pack();
      if (no_pad) while (item.frame.size() > 14 + f.ip_total_len + 4 * f.vlan_en) void'(item.frame.pop_back());
      if (throttle_rx && session >= 0) rx_in_transit += f.payload.size();
      void'(rx.pending.try_put(item));
      return item;
    endfunction

    function void peer_send_ack(toe_session s);
      yl_frame f;
      f = peer_frame(s, TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt);
      void'(send_frame(f, s.index));
      s.ack_due = -1;
      s.unacked_segments = 0;
    endfunction

    function void peer_send_syn_ack(toe_session s);
      yl_frame f;
      f = peer_frame(s, TCP_SYN | TCP_ACK, s.peer_iss, s.peer_rcv_nxt);
      f.tcp_options = {8'd2, 8'd4, s.peer_mss[15:8], s.peer_mss[7:0]};
      if (s.peer_sends_wscale) f.tcp_options = {f.tcp_options, 8'd1, 8'd3, 8'd3, 8'(s.peer_shift_option)};
      void'(send_frame(f, s.index));
    endfunction

    function void peer_send_data(toe_session s, bytes_t data);
      yl_frame f;
      f = peer_frame(s, TCP_ACK | TCP_PSH, s.peer_snd_nxt, s.peer_rcv_nxt);
      f.payload = data;
      void'(send_frame(f, s.index));
      s.peer_snd_nxt += data.size();
      s.ack_due = -1;
      s.unacked_segments = 0;
    endfunction

    function void peer_send_fin(toe_session s);
      yl_frame f;
      f = peer_frame(s, TCP_FIN | TCP_ACK, s.peer_snd_nxt, s.peer_rcv_nxt);
      void'(send_frame(f, s.index));
      s.peer_snd_nxt += 1;
      s.peer_state = PEER_FIN_SENT;
      s.ack_due = -1;
    endfunction

    function void schedule_ack(toe_session s);
      longint due;
      case (s.ack_policy)
        ACK_AT_ONCE: due = now_cycle();
        ACK_DELAYED: due = now_cycle() + $urandom_range(s.ack_delay_max);
        ACK_STRETCHED: begin
          s.unacked_segments++;
          due = (s.unacked_segments >= 2) ? now_cycle() : now_cycle() + s.ack_delay_max;
        end
        default: due = -1;
      endcase
      if (due >= 0 && (s.ack_due < 0 || due < s.ack_due)) s.ack_due = due;
    endfunction

    task automatic peer_loop();
      forever begin
        @(posedge misc.clk);
        if (!misc.rst_n) continue;
        foreach (sessions[i]) begin
          toe_session s;
          s = sessions[i];
          if (s.peer_state == PEER_LISTEN || s.peer_state == PEER_CLOSED || s.link != null) continue;
          if (s.ack_due >= 0 && now_cycle() >= s.ack_due) peer_send_ack(s);
          if (s.peer_state == PEER_OPEN && s.peer_outbox.size() != 0 && rx.pending.num() < 4) begin
            if (!throttle_rx || rx_in_transit == 0 ||
                rx_in_transit + s.peer_outbox[0].size() <= RX_IN_TRANSIT_LIMIT)
              peer_send_data(s, s.peer_outbox.pop_front());
          end
          if (s.peer_state == PEER_OPEN && s.peer_outbox.size() == 0 && s.peer_fin_queued)
            peer_send_fin(s);
        end
      end
    endtask

    // Lossy link and the exchange peer behind it

    toe_lossy_channel to_peer = new();
    toe_lossy_channel to_engine = new();
    bytes_t           rx_good[NUM_SESSIONS];
    toe_wire_frame    link_out[$];

    // Hand a synchronized session over to the peer behind the link
    function void link_start(toe_session s, toe_peer_link link);
      link.shift       = s.peer_sends_wscale ? ((s.peer_shift_option > 14) ? 14 : s.peer_shift_option) : 0;
      link.right_edge        = s.peer_rcv_nxt;
      link.engine_edge = s.peer_snd_nxt + engine_window(s, globals.rcv_wnd);
      link.rto_cycles  = link.rto_base;
      s.peer_snd_una   = s.peer_snd_nxt;
      s.link           = link;
      link_window(s);
    endfunction

    function bit [31:0] engine_window(toe_session s, bit [15:0] field);
      return s.peer_sends_wscale ? {16'd0, field} << engine_shift(s) : {16'd0, field};
    endfunction

    // Window scale the engine sends in the SYN of a session
    function bit [3:0] engine_shift(toe_session s);
      bit [3:0] shift;
      shift = s.wscale_en ? s.wscale : globals.rcv_shift;
      return (shift > 14) ? 4'd14 : shift;
    endfunction

    function bit link_idle();
      return to_peer.queue.size() == 0 && to_engine.queue.size() == 0;
    endfunction

    // Advertised window, whose right edge never moves left and moves right only by a useful step
    // (RFC 1122, section 4.2.3.3), which also keeps it steady across duplicate ACKs
    function void link_window(toe_session s);
      toe_peer_link link;
      bit [31:0]    limit;
      bit [31:0]    window;
      link = s.link;
      limit = s.peer_rcv_nxt + ((link.buffer_size > link.unread) ? link.buffer_size - link.unread : 0);
      if (seq_before(link.right_edge, limit) && limit - link.right_edge >= window_step(s)) link.right_edge = limit;
      window = link.right_edge - s.peer_rcv_nxt;
      window = (window + (32'd1 << link.shift) - 1) >> link.shift;
      if (window > 32'hFFFF) window = 32'hFFFF;
      s.peer_window = 16'(window);
      link.right_edge = s.peer_rcv_nxt + (window << link.shift);
    endfunction

    function int unsigned window_step(toe_session s);
      return (s.link.buffer_size / 2 < s.eff_mss) ? s.link.buffer_size / 2 : s.eff_mss;
    endfunction

    function void link_send(toe_session s, bit [7:0] flags, bit [31:0] seq, bytes_t data);
      yl_frame f;
      link_window(s);
      f = peer_frame(s, flags, seq, s.peer_rcv_nxt);
      f.payload = data;
      if (s.peer_window == 0) s.link.zero_windows++;
      s.link.ack_due = -1;
      s.link.segments_unacked = 0;
      to_engine.push(f, s.index, now_cycle());
    endfunction

    function void link_ack(toe_session s);
      bytes_t none;
      s.link.acks_sent++;
      link_send(s, TCP_ACK, s.peer_snd_nxt, none);
    endfunction

    // Room in the egress FIFO, counting the payload still on the link
    function bit link_fits(int unsigned size);
      int unsigned in_transit;
      in_transit = rx_in_transit + to_engine.payload_held;
      return in_transit == 0 || in_transit + size <= RX_IN_TRANSIT_LIMIT;
    endfunction

    function void link_take_ack(toe_session s, yl_frame f);
      toe_peer_link link;
      bit [31:0]    limit;
      link = s.link;
      limit = f.ack + engine_window(s, f.window);
      if (seq_before(s.peer_snd_una, f.ack) && seq_not_after(f.ack, s.peer_snd_nxt)) begin
        s.peer_snd_una = f.ack;

        // Drop what is covered, trim a segment covered in part
        while (link.unacked.size() != 0) begin
          toe_segment head;
          head = link.unacked[0];
          if (seq_not_after(head.seq + head.data.size(), f.ack)) begin
            void'(link.unacked.pop_front());
            if (link.resend_next > 0) link.resend_next--;
            continue;
          end
          if (seq_before(head.seq, f.ack)) begin
            head.data = head.data[f.ack - head.seq:$];
            head.seq  = f.ack;
          end
          break;
        end
        link.dup_acks    = 0;
        link.resend_head = 0;
        link.rto_cycles  = link.rto_base;
        link.rto_due     = (link.unacked.size() != 0) ? now_cycle() + link.rto_cycles : -1;
      end else if (f.ack == s.peer_snd_una && f.payload.size() == 0 && (f.flags & (TCP_SYN | TCP_FIN)) == 0 &&
                   link.unacked.size() != 0 && limit == link.engine_edge) begin
        link.dup_acks_seen++;
        link.dup_acks++;
        if (link.dup_acks == 3) begin
          link.fast_resends++;
          link.resend_head = 1;
        end
      end
      if (seq_not_after(s.peer_snd_una, f.ack)) link.engine_edge = limit;
    endfunction

    // Segment from the engine as a TCP receiver takes it (RFC 9293, section 3.10.7.4)
    function void link_receive(toe_session s, yl_frame f);
      toe_peer_link link;
      bit [31:0]    seq;
      int unsigned  skip;
      int unsigned  taken;
      bit           filled;
      link = s.link;
      if (f.flags & TCP_ACK) link_take_ack(s, f);
      if (f.flags & (TCP_SYN | TCP_FIN | TCP_RST)) return;

      // Zero-length segment, answered when it is not acceptable, as a window probe is
      if (f.payload.size() == 0) begin
        bit acceptable;
        if (link.right_edge == s.peer_rcv_nxt) acceptable = f.seq == s.peer_rcv_nxt;
        else acceptable = seq_not_after(s.peer_rcv_nxt, f.seq) && seq_before(f.seq, link.right_edge);
        if (!acceptable) begin
          if (f.seq == s.peer_rcv_nxt - 1) link.probes_answered++;
          link_ack(s);
        end
        return;
      end

      // Trim bytes already taken
      seq  = f.seq;
      skip = 0;
      if (seq_before(seq, s.peer_rcv_nxt)) begin
        if (seq_not_after(seq + f.payload.size(), s.peer_rcv_nxt)) begin
          link.segments_old++;
          link.dup_acks_sent++;
          link_ack(s);
          return;
        end
        skip = s.peer_rcv_nxt - seq;
        seq  = s.peer_rcv_nxt;
        link.segments_trimmed++;
      end

      // Keep bytes ahead of a hole that fall inside the window
      if (seq != s.peer_rcv_nxt) begin
        link.segments_early++;
        for (int i = skip; i < f.payload.size(); i++)
          if (seq_before(f.seq + i, link.right_edge)) link.early[f.seq+i] = f.payload[i];
        link.dup_acks_sent++;
        link_ack(s);
        return;
      end

      // Take in-order bytes up to the right edge
      taken = 0;
      for (int i = skip; i < f.payload.size() && seq_before(s.peer_rcv_nxt, link.right_edge); i++) begin
        if (link.early.exists(s.peer_rcv_nxt)) link.early.delete(s.peer_rcv_nxt);
        s.peer_received.push_back(f.payload[i]);
        s.peer_rcv_nxt++;
        taken++;
      end
      if (taken == 0) begin
        link.segments_refused++;
        link_ack(s);
        return;
      end
      link.segments_taken++;
      link.unread += taken;

      // Bytes kept beyond a hole follow at once
      filled = 0;
      while (link.early.exists(s.peer_rcv_nxt) && seq_before(s.peer_rcv_nxt, link.right_edge)) begin
        s.peer_received.push_back(link.early[s.peer_rcv_nxt]);
        link.early.delete(s.peer_rcv_nxt);
        s.peer_rcv_nxt++;
        link.unread++;
        filled = 1;
      end

      // ACK a hole or a cut segment at once, otherwise every ack_every segments or after the delay
      if (filled || link.early.size() != 0 || skip + taken < f.payload.size()) begin
        link_ack(s);
      end else begin
        link.segments_unacked++;
        if (link.segments_unacked >= link.ack_every) link_ack(s);
        else if (link.ack_due < 0) link.ack_due = now_cycle() + $urandom_range(link.ack_delay, 1);
      end

      // Let the application stall now and then
      if (link.stall_percent != 0 && now_cycle() >= link.stall_until &&
          $urandom_range(99) < link.stall_percent) begin
        link.stalls++;
        link.stall_until = now_cycle() + $urandom_range(link.stall_max, link.stall_max / 4);
      end
    endfunction

    function void link_resend(toe_session s, toe_segment segment);
      s.link.resent_segments++;
      link_send(s, TCP_ACK | TCP_PSH, segment.seq, segment.data);
    endfunction

    // One cycle of the peer: application, timers, then at most one data segment
    function void link_step(toe_session s);
      toe_peer_link link;
      longint       now;
      link = s.link;
      now  = now_cycle();

      // Read the buffer, and send a window update once the window can double
      if (!link.stall_hold && now >= link.stall_until && link.unread != 0) begin
        bit [31:0] window;
        bit [31:0] could_open;
        link.unread -= (link.unread < link.read_rate) ? link.unread : link.read_rate;
        window = link.right_edge - s.peer_rcv_nxt;
        could_open = link.buffer_size - link.unread;
        if (could_open >= 2 * window && could_open - window >= window_step(s)) begin
          link.window_updates++;
          link_ack(s);
        end
      end

      if (link.ack_due >= 0 && now >= link.ack_due) link_ack(s);

      // Go back to the oldest segment on a timeout
      if (link.rto_due >= 0 && now >= link.rto_due && link.unacked.size() != 0) begin
        link.timeouts++;
        link.resend_next = 0;
        link.resend_head = 0;
        link.dup_acks    = 0;
        link.rto_cycles  = (2 * link.rto_cycles > link.rto_max) ? link.rto_max : 2 * link.rto_cycles;
        link.rto_due     = now + link.rto_cycles;
      end

      if (rx.pending.num() >= 4) return;
      if (link.resend_head) begin
        if (link.unacked.size() == 0) begin
          link.resend_head = 0;
        end else if (link_fits(link.unacked[0].data.size())) begin
          link.resend_head = 0;
          link_resend(s, link.unacked[0]);
        end
        return;
      end
      if (link.resend_next >= 0) begin
        if (link.resend_next >= link.unacked.size()) begin
          link.resend_next = -1;
        end else begin
          if (link_fits(link.unacked[link.resend_next].data.size())) begin
            link_resend(s, link.unacked[link.resend_next]);
            link.resend_next++;
          end
          return;
        end
      end

      // New data inside the engine's window
      if (s.peer_outbox.size() != 0 && link_fits(s.peer_outbox[0].size()) &&
          seq_not_after(s.peer_snd_nxt + s.peer_outbox[0].size(), link.engine_edge)) begin
        toe_segment segment;
        segment      = new();
        segment.seq  = s.peer_snd_nxt;
        segment.data = s.peer_outbox.pop_front();
        link.unacked.push_back(segment);
        foreach (segment.data[i]) link.sent_stream.push_back(segment.data[i]);
        s.peer_snd_nxt += segment.data.size();
        if (link.rto_due < 0) link.rto_due = now + link.rto_cycles;
        link_send(s, TCP_ACK | TCP_PSH, segment.seq, segment.data);
      end
    endfunction

    // Good frames of a linked session enter the link
    function void link_capture(yl_tx_item item);
      yl_frame    f;
      toe_session s;
      if (item.aborted || !item.fcs_ok) return;
      f = new();
      if (!f.unpack(item.frame) || !f.ip_csum_ok || !f.tcp_csum_ok) return;
      s = find_session(f);
      if (s == null || s.link == null) return;
      to_peer.push(f, s.index, now_cycle());
    endfunction

    task automatic link_loop();
      forever begin
        @(posedge misc.clk);
        if (!misc.rst_n) continue;

        // Deliver what the link lets through
        link_out.delete();
        to_peer.deliver(now_cycle(), link_out);
        foreach (link_out[i])
          if (sessions[link_out[i].session].link != null)
            link_receive(sessions[link_out[i].session], link_out[i].frame);
        link_out.delete();
        to_engine.deliver(now_cycle(), link_out);
        foreach (link_out[i]) begin
          if (link_out[i].fault == RX_BAD_FCS) rx_drop_expect[RXDROP_FCS]++;
          void'(send_frame(link_out[i].frame, link_out[i].session, link_out[i].fault));
        end

        foreach (sessions[i]) if (sessions[i].link != null) link_step(sessions[i]);
      end
    endtask

    // Engine model, applied when a peer frame has left the lane

    task automatic watch_rx();
      yl_rx_item item;
      forever begin
        rx.sent.get(item);
        rx_pcap.write(item.on_lane, item.start_cycle);
        $fwrite(rx_notes, "%0d %s\n", rx_frames_sent, item.fault.name());
        rx_frames_sent++;
        hit($sformatf("rx start lane %0d", item.start_lane % 8));
        hit($sformatf("rx fault %s", item.fault.name()));
        if (item.tcp != null && item.tcp.vlan_en) hit("rx VLAN tag");
        if (trace)
          note($sformatf("rx %s session %0d fcs cycle %0d: %s", item.fault.name(), item.session,
                         item.fcs_cycle, item.tcp.describe()));
        apply_rx(item);
      end
    endtask

    // Frames ended by /E/ are given the early bound whenever they start in lane 4
    function void owe_ack(toe_session s, yl_rx_item item);
      bit early;
      early = item.start_lane % 8 == 4 && (item.fcs_lane % 8 < 4 || item.error_at >= 0);
      s.owed.push_back('{end_cycle: item.fcs_cycle,
                         first: item.fcs_cycle + (early ? ACK_RAISE_EARLY : ACK_RAISE_FIRST),
                         last: item.fcs_cycle + ACK_RAISE_LAST});
    endfunction

    function void expect_payload(toe_session s, yl_frame f, bit good, bit optional, bit partial,
                                 string origin);
      toe_expected_payload item;
      if (f.payload.size() == 0) return;
      if (good) good_payload_expected = 1;
      item          = new();
      item.session  = s.index;
      item.data     = f.payload;
      item.good     = good;
      item.optional = optional;
      item.partial  = partial;
      item.origin   = origin;
      expected_payload.push_back(item);
    endfunction

    bit good_payload_expected;

    function void apply_rx(yl_rx_item item);
      good_payload_expected = 0;
      apply_rx_segment(item);
      if (throttle_rx && item.session >= 0 && !good_payload_expected)
        rx_in_transit -= item.tcp.payload.size();
    endfunction

    function void apply_rx_segment(yl_rx_item item);
      toe_session s;
      yl_frame    f;
      bit [31:0]  window;
      longint     cycle;
      int unsigned rcv_window;

      cycle = item.fcs_cycle;
      if (item.session < 0) return;
      if (own_checks[item.session]) return;
      s = sessions[item.session];
      f = item.tcp;
      if (s.state == TCP_CLOSED) return;

      // Verdict
      if (item.fault != RX_GOOD) begin
        expect_payload(s, f, 0, 1, item.fault == RX_ERROR_CHAR, item.fault.name());
        if (s.synchronized()) owe_ack(s, item);
        return;
      end

      // Handshake
      if (s.state == TCP_SYN_SENT) begin
        if (f.flags[1] && f.flags[4] && f.ack == s.iss + 1 && !f.flags[2]) begin
          s.state       = TCP_ESTABLISHED;
          s.rcv_nxt     = f.seq + 1;
          s.snd_una     = s.iss + 1;
          s.right_edge  = s.iss + 1 + f.window;
          s.snd_wl1     = f.seq;
          s.snd_wl2     = f.ack;
          s.eff_mss     = (s.peer_mss < s.mss) ? s.peer_mss : s.mss;
          s.peer_shift  = s.peer_sends_wscale ? ((s.peer_shift_option > 14) ? 14 : s.peer_shift_option) : 0;
          s.established_cycle = cycle;
          hit(f.seq[31] ? "rx SYN-ACK with ISN above 2^31" : "rx SYN-ACK with ISN below 2^31");
          if (f.window == 0) hit("rx SYN-ACK with zero window");
          s.expect_event(EVT_ESTABLISHED, 0, cycle);
          expect_payload(s, f, 0, 0, 0, "payload on a SYN-ACK");
        end
        return;
      end

      // RST
      if (f.flags[2]) begin
        if (s.state != TCP_TIME_WAIT && f.seq == s.rcv_nxt) begin
          s.state = TCP_CLOSED;
          s.expect_event(EVT_RESET, 0, cycle);
          spec_kill(s, cycle + 1, cycle + KILL_SLACK);
        end else if (s.state != TCP_TIME_WAIT && seq_before(s.rcv_nxt, f.seq) &&
                   seq_before(f.seq, s.rcv_nxt + receive_window(s))) begin
          owe_ack(s, item);
        end
        expect_payload(s, f, 0, 0, 0, "payload on an RST");
        return;
      end

      // SYN
      if (f.flags[1]) begin
        owe_ack(s, item);
        expect_payload(s, f, 0, 0, 0, "payload on a SYN");
        return;
      end

      if (!f.flags[4]) begin
        expect_payload(s, f, 0, 0, 0, "payload without ACK");
        return;
      end

      // Sequence
      rcv_window = receive_window(s);
      if (f.payload.size() != 0 || f.flags[0]) begin
        if (f.seq != s.rcv_nxt) begin
          owe_ack(s, item);
          expect_payload(s, f, 0, 0, 0, "out of order");
          return;
        end
      end else if (!(seq_not_after(s.rcv_nxt, f.seq) && seq_before(f.seq, s.rcv_nxt + rcv_window))) begin
        owe_ack(s, item);
        return;
      end

      // ACK value
      if (seq_before(s.snd_nxt, f.ack)) begin
        owe_ack(s, item);
        expect_payload(s, f, 0, 0, 0, "ACK beyond snd_nxt");
        return;
      end
      if (seq_not_after(s.snd_una, f.ack)) begin
        window = {16'd0, f.window} << s.peer_shift;
        if (f.payload.size() == 0 && !f.flags[0] && f.ack == s.snd_una && s.snd_una != s.snd_nxt &&
            f.ack + window == s.right_edge) begin
          s.dup_acks_sent++;
          if (s.dup_acks_sent == 3) begin
            s.fast_rtx_allowed     = 1;
            s.fast_rtx_head        = first_live(s);
            s.fast_rtx_from        = cycle + 5;
            s.fast_rtx_start       = -1;
            s.fast_rtx_clears.delete();
            s.rtx_allowance++;
          end
        end else if (f.ack != s.snd_una) begin
          s.dup_acks_sent = 0;
        end
        // The right edge is snd_una + snd_wnd, so it follows snd_una when the window is not updated
        if (seq_before(s.snd_una, f.ack)) begin
          s.right_edge += f.ack - s.snd_una;
          s.snd_una     = f.ack;
        end

        // Window update by the snd_wl1 and snd_wl2 rule
        if (seq_before(s.snd_wl1, f.seq) || s.snd_wl1 == f.seq && seq_not_after(s.snd_wl2, f.ack)) begin
          if (f.ack + window != s.right_edge) begin
            s.edge_before = s.right_edge;
            s.edge_moved  = cycle;
          end
          s.right_edge = f.ack + window;
          s.snd_wl1    = f.seq;
          s.snd_wl2    = f.ack;
        end
        if (s.fin_sent && f.ack == s.commit_tail + 1) begin
          case (s.state)
            TCP_FIN_WAIT_1: s.state = TCP_FIN_WAIT_2;
            TCP_CLOSING: enter_time_wait(s, cycle);
            TCP_LAST_ACK: begin
              s.state = TCP_CLOSED;
              s.expect_event(EVT_CLOSED, 0, cycle);
            end
            default: ;
          endcase
        end
      end

      // Payload
      if (f.payload.size() != 0) begin
        if (s.state inside {TCP_ESTABLISHED, TCP_FIN_WAIT_1, TCP_FIN_WAIT_2}) begin
          if (32'(s.rcv_nxt + f.payload.size()) < s.rcv_nxt) hit("rx segment across 2^32");
          s.rcv_nxt += f.payload.size();
          expect_payload(s, f, 1, 0, 0, "in order");
        end else begin
          owe_ack(s, item);
          expect_payload(s, f, 0, 0, 0, $sformatf("payload in %s", s.state.name()));
        end
      end

      // FIN
      if (f.flags[0] && s.state inside {TCP_ESTABLISHED, TCP_FIN_WAIT_1, TCP_FIN_WAIT_2}) begin
        s.rcv_nxt += 1;
        s.expect_event(EVT_PEER_CLOSED, 0, cycle);
        hit($sformatf("rx FIN in %s", s.state.name()));
        case (s.state)
          TCP_ESTABLISHED: s.state = TCP_CLOSE_WAIT;
          TCP_FIN_WAIT_1: begin
            if (f.ack == s.commit_tail + 1) enter_time_wait(s, cycle);
            else s.state = TCP_CLOSING;
          end
          default: enter_time_wait(s, cycle);
        endcase
      end
    endfunction

    function int unsigned receive_window(toe_session s);
      return engine_window(s, globals.rcv_wnd);
    endfunction

    function void enter_time_wait(toe_session s, longint cycle);
      s.state = TCP_TIME_WAIT;
      s.time_wait_entry = cycle;
      s.expect_event(EVT_CLOSED, 0, cycle + (globals.time_wait + 1) * tick_period);
    endfunction

    // Transmit scoreboard

    function toe_session find_session(yl_frame f);
      foreach (sessions[i]) begin
        toe_session s;
        s = sessions[i];
        if (f.ip_src == s.local_ip && f.ip_dst == s.remote_ip && f.sport == s.local_port &&
            f.dport == s.remote_port)
          return s;
      end
      return null;
    endfunction

    task automatic watch_tx();
      yl_tx_item item;
      bit        speculative;
      forever begin
        tx.frames.get(item);
        if (item.aborted) $fwrite(tx_abort_notes, "%0d\n", tx_pcap.records);
        tx_pcap.write(item.lane_bytes, item.start_cycle);
        tx_frames_seen++;
        speculative = spec_on_lane.size() != 0 && spec_on_lane[0].start_cycle == item.start_cycle;
        check_tx(item);
        link_capture(item);
        lane_end = item.end_cycle;
        if (!speculative) lane_ordinary_start = item.start_cycle;
        while (held_to.size() != 0 && held_to[0] < lane_ordinary_start) begin
          void'(held_from.pop_front());
          void'(held_to.pop_front());
        end
      end
    endtask

    function void check_headers(toe_session s, yl_frame f, string tag);
      if (f.dst_mac != s.remote_mac) error($sformatf("%s: destination MAC %012x", tag, f.dst_mac));
      if (f.src_mac != globals.local_mac) error($sformatf("%s: source MAC %012x", tag, f.src_mac));
      if (f.vlan_en != s.vlan_en || (s.vlan_en && f.vlan_tci != s.vlan_tci))
        error($sformatf("%s: VLAN %0b/%04x, expected %0b/%04x", tag, f.vlan_en, f.vlan_tci,
                        s.vlan_en, s.vlan_tci));
      if (f.ip_options.size() != 0) error($sformatf("%s: IPv4 options present", tag));
      if (f.ip_tos != 0) error($sformatf("%s: DSCP/ECN %02x", tag, f.ip_tos));
      if (f.ip_id != 0) error($sformatf("%s: identification %04x", tag, f.ip_id));
      if (f.ip_frag != 16'h4000) error($sformatf("%s: flags/fragment %04x", tag, f.ip_frag));
      if (f.ip_ttl != globals.ttl) error($sformatf("%s: TTL %0d", tag, f.ip_ttl));
      if (!f.ip_csum_ok)
        error($sformatf("%s: IPv4 checksum %04x, expected %04x", tag, f.ip_csum, f.ip_csum_expected));
      if (!f.tcp_csum_ok)
        error($sformatf("%s: TCP checksum %04x, expected %04x", tag, f.tcp_csum, f.tcp_csum_expected));
      if (f.window != globals.rcv_wnd) error($sformatf("%s: window %0d", tag, f.window));
      if (f.urgent != 0) error($sformatf("%s: urgent pointer %0d", tag, f.urgent));
    endfunction

    function void check_ack_field(toe_session s, yl_frame f, string tag);
      if (s.ack_valid && seq_before(f.ack, s.last_ack))
        error($sformatf("%s: ACK %08x goes back from %08x", tag, f.ack, s.last_ack));
      if (seq_before(s.rcv_nxt, f.ack))
        error($sformatf("%s: ACK %08x beyond the data delivered (%08x)", tag, f.ack, s.rcv_nxt));
      if (!s.ack_valid || seq_before(s.last_ack, f.ack)) s.last_ack = f.ack;
      s.ack_valid = 1;
    endfunction

    function void check_tx(yl_tx_item item);
      yl_frame    f;
      toe_session s;
      string      tag;

      if (spec_on_lane.size() != 0 && spec_on_lane[0].start_cycle == item.start_cycle) begin
        toe_spec_frame frame;
        frame = spec_on_lane.pop_front();
        hit($sformatf("tx frame of %0d words", (item.words < 10) ? item.words : 10 * (item.words / 10)));
        last_tx_end = item.end_cycle;
        last_tx_session = frame.session;
        check_spec_tx(item, frame);
        return;
      end
      if (item.aborted) begin
        error($sformatf("frame aborted with /E/ at cycle %0d, no speculative frame exists",
                        item.end_cycle));
        return;
      end
      f = new();
      if (!f.unpack(item.frame)) begin
        error($sformatf("transmitted frame at cycle %0d is not IPv4 TCP: %s", item.start_cycle,
                        f.parse_error));
        return;
      end
      s = find_session(f);
      if (s == null) begin
        error($sformatf("transmitted frame matches no session: %s", f.describe()));
        return;
      end
      session_frame_end[s.index] = item.end_cycle;
      tag = $sformatf("session %0d frame at cycle %0d (%s)", s.index, item.start_cycle, f.describe());
      if (trace) note($sformatf("tx %s, ends %0d, gap %0d", tag, item.end_cycle, item.gap));
      check_headers(s, f, tag);
      track_gap(item, s);
      hit($sformatf("tx frame of %0d words", (item.words < 10) ? item.words : 10 * (item.words / 10)));
      hit($sformatf("tx FCS ends in lane %0d", (item.lane_bytes.size() + 7) % 8));
      if (f.vlan_en) hit("tx VLAN tag");
      if (f.tcp_csum == 0) hit("tx TCP checksum 0x0000");
      if (own_checks[s.index]) return;

      if (f.flags == TCP_SYN) begin
        check_syn(s, f, item, tag);
      end else if (f.flags == (TCP_RST | TCP_ACK)) begin
        check_ack_field(s, f, tag);
        if (!s.expect_rst) error({tag, ": RST without ABORT or retry limit"});
        if (s.rst_seq_alt_valid && f.seq == s.rst_seq_alt) hit("tx RST after a killed frame's commit point");
        else if (f.seq != s.snd_nxt) error($sformatf("%s: RST sequence, expected %08x", tag, s.snd_nxt));
        else if (s.rst_seq_alt_valid) hit("tx RST before a killed frame's commit point");
        peer_take_rst(s, f, tag);
        s.rst_seq_alt_valid = 0;
        s.expect_rst = 0;
        s.peer_state = PEER_CLOSED;
      end else if (f.flags == (TCP_FIN | TCP_ACK) && f.payload.size() == 0) begin
        check_ack_field(s, f, tag);
        check_fin(s, f, tag);
      end else if (f.flags == (TCP_ACK | TCP_PSH) && f.payload.size() != 0) begin
        check_ack_field(s, f, tag);
        check_data(s, f, item, tag);
      end else if (f.flags == TCP_ACK && f.payload.size() == 0) begin
        check_pure_ack(s, f, item, tag);
      end else begin
        error({tag, ": unexpected flags or payload"});
      end
    endfunction

    // RFC 5961 peer: an RST resets the connection only at rcv_nxt, so a killed frame the peer took whole
    // must have been committed, and the RST must follow it
    function void peer_take_rst(toe_session s, yl_frame f, string tag);
      if (s.link != null || s.peer_state == PEER_CLOSED) return;
      if (f.seq != s.peer_rcv_nxt) begin
        error($sformatf("%s: the peer's rcv_nxt is %08x, so it drops this RST and keeps the connection open%s", tag,
                        s.peer_rcv_nxt, s.killed_whole_valid ?
                        $sformatf(" (it took the whole speculative frame at %08x)", s.killed_whole_seq) : ""));
        s.killed_whole_valid = 0;
        return;
      end
      hit("tx RST accepted by the peer");
      if (!s.killed_whole_valid) return;

      // The frame was committed in the kill cycle
      begin
        toe_segment segment;
        segment            = new();
        segment.seq        = s.killed_whole_seq;
        segment.data       = s.killed_whole_data;
        segment.committed  = now_cycle();
        segment.first_sent = now_cycle();
        s.segments.push_back(segment);
        s.next_unsent = s.segments.size();
        s.commit_tail = s.killed_whole_seq + s.killed_whole_data.size();
        s.snd_nxt     = s.commit_tail;
        s.killed_whole_valid = 0;
        hit("tx RST after a whole killed frame, accepted by the peer");
      end
    endfunction

    function void check_syn(toe_session s, yl_frame f, yl_tx_item item, string tag);
      bytes_t want;
      bit [3:0] shift;
      shift = engine_shift(s);
      want = {8'd2, 8'd4, s.mss[15:8], s.mss[7:0], 8'd1, 8'd3, 8'd3, 8'(shift)};
      if (s.state != TCP_SYN_SENT) error({tag, $sformatf(": SYN in %s", s.state.name())});
      if (f.seq != s.iss) error($sformatf("%s: SYN sequence, expected ISS %08x", tag, s.iss));
      if (f.ack != 0) error({tag, ": SYN with a nonzero ACK field"});
      if (f.data_offset != 7 || f.tcp_options != want)
        error($sformatf("%s: SYN options %p, expected %p", tag, f.tcp_options, want));
      if (f.payload.size() != 0) error({tag, ": SYN with payload"});
      s.syn_frames++;
      if (s.syn_frames > 1) begin
        s.rtx_frames++;
        s.rtx_allowance++;
      end
      s.snd_nxt = s.iss + 1;

      // Peer answers the SYN, again for a repeated one
      if (s.peer_state == PEER_LISTEN) begin
        s.peer_rcv_nxt = f.seq + 1;
        s.peer_snd_nxt = s.peer_iss + 1;
        s.peer_snd_una = s.peer_iss;
        s.peer_state   = PEER_SYN_RCVD;
      end
      if (s.peer_state == PEER_SYN_RCVD) peer_send_syn_ack(s);
    endfunction

    function void check_fin(toe_session s, yl_frame f, string tag);
      if (!s.fin_sent && (spec.phase != SPEC_IDLE && spec.session == s.index ||
                          lane_spec != null && lane_spec.session == s.index))
        error({tag, ": FIN while a speculative frame of the session is armed or on the wire"});
      if (f.seq != s.commit_tail)
        error($sformatf("%s: FIN sequence, expected commit tail %08x", tag, s.commit_tail));
      if (!s.fin_sent) begin
        if (!s.close_pending || !(s.state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT}))
          error({tag, $sformatf(": FIN in %s without CLOSE", s.state.name())});
        if (s.next_unsent != s.segments.size())
          error($sformatf("%s: FIN with %0d committed segments unsent", tag,
                          s.segments.size() - s.next_unsent));
        s.fin_sent = 1;
        s.snd_nxt  = s.commit_tail + 1;
        if (s.state == TCP_ESTABLISHED) s.state = TCP_FIN_WAIT_1;
        else if (s.state == TCP_CLOSE_WAIT) s.state = TCP_LAST_ACK;
      end else begin
        s.rtx_frames++;
      end

      // Peer takes the FIN and closes its side
      if (s.link != null) return;
      if (f.seq == s.peer_rcv_nxt) begin
        s.peer_rcv_nxt += 1;
        if (s.peer_state == PEER_OPEN && s.peer_outbox.size() == 0 && $urandom_range(1)) begin
          peer_send_fin(s);
        end else begin
          peer_send_ack(s);
          if (s.peer_state == PEER_OPEN) s.peer_fin_queued = 1;
        end
      end else begin
        peer_send_ack(s);
      end
    endfunction

    function void check_data(toe_session s, yl_frame f, yl_tx_item item, string tag);
      int index;
      toe_segment segment;

      if (f.payload.size() > s.eff_mss)
        error($sformatf("%s: %0d bytes above the effective MSS %0d", tag, f.payload.size(), s.eff_mss));
      if (!(s.state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT, TCP_FIN_WAIT_1, TCP_LAST_ACK, TCP_CLOSING,
                            TCP_FIN_WAIT_2}))
        error({tag, $sformatf(": data in %s", s.state.name())});

      // Find the committed segment
      index = -1;
      foreach (s.segments[i]) if (s.segments[i].seq == f.seq) index = i;
      if (index < 0) begin
        error($sformatf("%s: no committed segment starts at %08x (snd_nxt %08x, commit tail %08x)",
                        tag, f.seq, s.snd_nxt, s.commit_tail));
        return;
      end
      segment = s.segments[index];
      if (segment.data != f.payload)
        error($sformatf("%s: payload differs from the committed order of %0d bytes", tag,
                        segment.data.size()));

      if (index == s.next_unsent) begin
        if (f.seq != s.snd_nxt) error($sformatf("%s: new data, expected snd_nxt %08x", tag, s.snd_nxt));
        if (seq_before(s.right_edge, f.seq + f.payload.size()) &&
            !(item.start_cycle <= s.edge_moved + EDGE_SLACK && seq_not_after(f.seq + f.payload.size(), s.edge_before)))
          error($sformatf("%s: ends beyond the peer window edge %08x", tag, s.right_edge));
        s.next_unsent++;
        if (32'(f.seq + f.payload.size()) < f.seq) hit("tx segment across 2^32");
        s.snd_nxt = f.seq + f.payload.size();
        segment.first_sent = item.start_cycle;
        s.data_frames++;
      end else if (index < s.next_unsent) begin
        longint oldest;
        int     live;
        bit     continuing;

        // A go-back may carry on across an ACK, so only its first resend is timed
        live       = first_live(s);
        oldest     = s.segments[(live < index) ? live : index].first_sent;
        continuing = goback_running(s, item.start_cycle, index);
        s.rtx_frames++;
        hit("tx data resent");
        if (index < live) hit("tx data resent after its ACK");
        if (!s.fast_rtx_allowed && !continuing &&
            item.start_cycle - oldest < (globals.rto_init - 1) * tick_period)
          error($sformatf("%s: resent %0d cycles after the first send, before any RTO or third duplicate ACK",
                          tag, item.start_cycle - segment.first_sent));

        // The model sees a frame at its end, so a go-back frame may end after a third duplicate ACK
        if (s.fast_rtx_allowed && !continuing) begin
          s.fast_rtx_allowed   = 0;
          s.fast_rtx_done      = item.end_cycle;
          s.fast_rtx_start     = item.start_cycle;
          s.fast_rtx_last_word = item.start_cycle + 1 + (54 + 4 * s.vlan_en + f.payload.size() - 1) / 8;
          s.fast_rtx_last_view = s.fast_rtx_last_word;
          s.fast_rtx_frames++;
          s.goback_next = -1;
        end else begin
          s.rtx_allowance++;
          s.goback_next  = (index + 1 < s.next_unsent) ? index + 1 : -1;
          s.goback_cycle = item.start_cycle;
        end
      end else begin
        error($sformatf("%s: segment %0d sent before segment %0d", tag, index, s.next_unsent));
      end
      segment.sends++;
      if (s.link != null) return;

      // Peer takes in-order data
      if (f.seq == s.peer_rcv_nxt) begin
        foreach (f.payload[i]) s.peer_received.push_back(f.payload[i]);
        s.peer_rcv_nxt += f.payload.size();
        schedule_ack(s);
      end else if (!s.peer_silent) begin
        peer_send_ack(s);
      end
    endfunction

    // A go-back resends in order and may let new data in between, so a later segment soon after continues it
    function bit goback_running(toe_session s, longint cycle, int index);
      return s.goback_next >= 0 && index >= s.goback_next &&
             cycle - s.goback_cycle < (globals.rto_init - 1) * tick_period;
    endfunction

    function void check_pure_ack(toe_session s, yl_frame f, yl_tx_item item, string tag);
      bit repeat_value;
      if (!s.synchronized()) error({tag, $sformatf(": ACK in %s", s.state.name())});

      // Window probe
      if (f.seq == s.snd_una - 1 && s.snd_una == s.snd_nxt) begin
        s.probes++;
        hit("tx window probe");
        check_ack_field(s, f, tag);
        if (s.next_unsent >= s.segments.size()) begin
          if (!s.window_refused) error({tag, ": window probe with no data waiting"});
        end
        else if (!seq_before(s.right_edge, s.snd_nxt + s.segments[s.next_unsent].data.size()) &&
                 !(s.link != null && item.start_cycle <= s.edge_moved + PROBE_SLACK))
          error({tag, ": window probe while the segment fits the window"});
        if (s.answer_probes && s.link == null) peer_send_ack(s);
        return;
      end

      if (f.seq != s.snd_nxt) error($sformatf("%s: pure ACK sequence, expected snd_nxt %08x", tag, s.snd_nxt));
      repeat_value = s.ack_valid && f.ack == s.last_ack;
      check_ack_field(s, f, tag);
      s.pure_acks++;
      pure_acks_total++;
      s.last_pure_ack_end = item.end_cycle;

      hit(repeat_value ? "tx duplicate or challenge ACK" : "tx pure ACK");
      answer_triggers(s, item, repeat_value, tag);
      if (s.link != null) return;
      if (s.peer_state == PEER_SYN_RCVD && f.ack == s.peer_snd_nxt) s.peer_state = PEER_OPEN;
      if (seq_before(s.peer_snd_una, f.ack)) s.peer_snd_una = f.ack;
    endfunction

    // Whether an armed or speculative frame may have held the port in any cycle from first to last
    function bit port_held(longint first, longint last);
      foreach (held_from[i]) if (held_from[i] <= last && held_to[i] >= first) return 1;
      return 0;
    endfunction

    // Earliest decision cycle of an ordinary frame whose /S/ is in cycle start. A frame that could have
    // started earlier was decided DECIDE_TO_START cycles before its /S/. One that waited behind the frame
    // before it, or while an armed frame held the port, was decided after the prep slot was freed, at the
    // earliest in the cycle of the /S/ of the previous frame that went through the slot.
    function longint earliest_decision(longint start);
      if (port_held(lane_ordinary_start, start - 1) || lane_end >= 0 && start <= lane_end + FIRST_START_AFTER_END)
        return (lane_ordinary_start >= 0) ? lane_ordinary_start : 0;
      return start - DECIDE_TO_START;
    endfunction

    // Triggers a pure ACK answers. A trigger whose ack_now was set by the earliest decision cycle is
    // answered, and one set after the latest stays owed. One set in between may or may not have been
    // answered, so it leaves a credit for one more repeated ACK, which every later ACK answers in turn.
    // A repeated value needs a trigger set by the latest decision cycle or that credit.
    function void answer_triggers(toe_session s, yl_tx_item item, bit repeat_value, string tag);
      longint earliest;
      longint latest;
      owed_ack_t kept    [$];
      bit     reason;
      bit     unsure;

      latest   = item.start_cycle - DECIDE_TO_START;
      earliest = earliest_decision(item.start_cycle);
      reason   = s.ack_credit;
      unsure   = 0;
      foreach (s.owed[i]) begin
        if (s.owed[i].first <= latest) reason = 1;
        if (s.owed[i].first > latest) kept.push_back(s.owed[i]);
        else if (s.owed[i].last > earliest) unsure = 1;
      end
      if (repeat_value && !reason)
        error($sformatf("%s: pure ACK repeats the last ACK with nothing owed (decided in cycles %0d to %0d%s)", tag,
                        earliest, latest, (kept.size() == 0) ? "" :
                        $sformatf(", first segment owed ends in %0d", kept[0].end_cycle)));
      s.owed       = kept;
      s.ack_credit = unsure;
    endfunction

    // Gap accounting while other sessions have data waiting
    function void track_gap(yl_tx_item item, toe_session s);
      if (check_gaps && last_tx_end >= 0 && item.gap >= 0 && other_session_waiting(last_tx_session)) begin
        busy_gaps++;
        if (item.extra_gap > 0) busy_extra_lanes += item.extra_gap;
        if (item.extra_gap > 0) begin
          busy_gap_failures++;
          error($sformatf("frame at cycle %0d follows a gap of %0d lanes, %0d beyond the minimum, while data waited",
                          item.start_cycle, item.gap, item.extra_gap));
        end
      end
      last_tx_end = item.end_cycle;
      last_tx_session = s.index;
    endfunction

    function bit other_session_waiting(int except);
      foreach (sessions[i]) begin
        toe_session s;
        s = sessions[i];
        if (i == except || s.state != TCP_ESTABLISHED || s.next_unsent >= s.segments.size()) continue;
        if (!seq_before(s.right_edge, s.snd_nxt + s.segments[s.next_unsent].data.size()) &&
            s.segments[s.next_unsent].committed + 40 < last_tx_end)
          return 1;
      end
      return 0;
    endfunction

    // Received payload

    task automatic watch_payload();
      yl_rx_beat beat;
      forever begin
        payload.beats.get(beat);
        if (own_checks[beat.session]) begin
          void'(own_rx.try_put(beat));
          continue;
        end
        if (group.size() != 0 && beat.session != group[0].session)
          error($sformatf("m_rx beat for session %0d inside a segment of session %0d", beat.session,
                          group[0].session));
        if (!beat.last && beat.keep != 8'hFF)
          error($sformatf("m_rx tkeep %02x on a beat before the last", beat.keep));
        if (beat.last && (beat.keep == 0 || (beat.keep & (beat.keep + 8'd1)) != 0))
          error($sformatf("m_rx last tkeep %02x is not contiguous from lane 0", beat.keep));
        group.push_back(beat);
        if (beat.last) begin
          check_payload_group();
          group.delete();
        end
      end
    endtask

    function void check_payload_group();
      bytes_t data;
      toe_expected_payload head;
      int unsigned session;
      bit good;

      session = group[0].session;
      good    = group[$].good;
      foreach (group[i])
        for (int lane = 0; lane < 8; lane++) if (group[i].keep[lane]) data.push_back(group[i].data[8*lane+:8]);
      payload_groups++;
      payload_bytes += data.size();
      if (good) foreach (data[i]) rx_good[session].push_back(data[i]);

      // Skip optional entries that pushed nothing
      while (expected_payload.size() != 0 && expected_payload[0].optional &&
             (expected_payload[0].session != session || expected_payload[0].data.size() < data.size()))
        void'(expected_payload.pop_front());
      if (expected_payload.size() == 0) begin
        error($sformatf("m_rx segment of %0d bytes for session %0d, tuser %0b, none expected",
                        data.size(), session, good));
        return;
      end
      head = expected_payload.pop_front();
      if (throttle_rx && head.good) rx_in_transit -= head.data.size();
      if (head.session != session)
        error($sformatf("m_rx segment for session %0d, expected session %0d (%s)", session,
                        head.session, head.origin));
      if (good != head.good)
        error($sformatf("m_rx segment of session %0d with tuser %0b, expected %0b (%s)", session, good,
                        head.good, head.origin));
      if (head.partial ? data.size() > head.data.size() : data != head.data)
        error($sformatf("m_rx segment of session %0d: %0d bytes differ from the %0d expected (%s)",
                        session, data.size(), head.data.size(), head.origin));
    endfunction

    // Events

    task automatic watch_events();
      yl_event item;
      forever begin
        event_sink.events.get(item);
        check_event(item);
      end
    endtask

    function void check_event(yl_event item);
      toe_session s;
      int unsigned found;
      bit [7:0] reason;
      bit any;
      string name;

      s = sessions[item.session];
      name = code_name(item.code);
      if (item.count == 0) error($sformatf("event %s of session %0d with count 0", name, item.session));
      hit({"event ", name});
      if (item.count > 1) hit({"event merged ", name});
      if (item.code == EVT_RETRANSMIT) begin
        s.rtx_events += item.count;
        return;
      end

      // Life-cycle order inside the session
      foreach (s.events[i])
        if (s.events[i].code < item.code && s.events[i].raised + EVENT_SLACK < item.cycle)
          error($sformatf("event %s of session %0d delivered while %s, raised at cycle %0d, waited",
                          name, item.session, code_name(s.events[i].code), s.events[i].raised));

      // Take the merged expectations
      found  = 0;
      reason = 0;
      any    = 0;
      for (int i = 0; i < s.events.size() && found < item.count; ) begin
        if (s.events[i].code == item.code) begin
          if (s.events[i].reason == 8'hFF && item.code == EVT_ORDER_DROPPED) any = 1;
          else reason |= s.events[i].reason;
          if (item.code == EVT_CLOSED && s.state == TCP_TIME_WAIT) begin
            if (item.cycle < s.time_wait_entry + (globals.time_wait - 1) * tick_period)
              error($sformatf("session %0d left TIME_WAIT after %0d cycles", s.index,
                              item.cycle - s.time_wait_entry));
            s.state = TCP_CLOSED;
          end
          s.events.delete(i);
          found++;
        end else begin
          i++;
        end
      end
      if (found < item.count) begin
        error($sformatf("event %s of session %0d count %0d reason %02x, only %0d expected", name, item.session,
                        item.count, item.reason, found));
      end else if (!any && item.reason != reason) begin
        error($sformatf("event %s of session %0d reason %02x, expected %02x", name, item.session,
                        item.reason, reason));
      end else if (any && (item.reason & ~reason) == 0) begin
        error($sformatf("event %s of session %0d reason %02x, a drop reason bit was expected", name,
                        item.session, item.reason));
      end
    endfunction

    // Strategy requests that the model can answer without a built speculative path

    function void queue_strat(int unsigned op, int unsigned session, int unsigned template_id,
                              bit expect_accept, int unsigned expect_reason);
      yl_strat_request request;
      request               = new();
      request.op            = op;
      request.session       = session;
      request.template_id   = template_id;
      request.field         = $urandom_range(3);
      request.value         = {$urandom, $urandom};
      request.expect_accept = expect_accept;
      request.expect_reason = expect_reason;
      void'(strat.pending.try_put(request));
      if (op == STRAT_ARM && !expect_accept)
        sessions[session].expect_event(EVT_ARM_REFUSED, 8'(expect_reason), now_cycle());
    endfunction

    function void queue_unarmed_request(int unsigned session);
      int unsigned op;
      op = $urandom_range(3, 1);
      queue_strat(op, session, 0, 0, REFUSE_NOT_ARMED);
    endfunction

    // Speculative path model

    toe_template      templates[NUM_TEMPLATES];
    toe_spec_frame    spec;
    toe_spec_frame    lane_spec;
    toe_spec_frame    spec_on_lane[$];
    toe_disarm_expect disarm_expects[$];
    arm_view_t        arm_views[NUM_SESSIONS][$];
    yl_strat_request  strat_decided[longint];
    yl_strat_request  arm_check;
    yl_strat_request  arm_deferred;
    bit               held_room_ignored;
    bit               arm_room_held[longint];
    bit               lane_in_frame;
    longint           lane_start = -1;
    longint           last_frame_end = -1;
    longint           spec_end_cycle = -1000;
    bit               order_in_packet;
    int               spec_reset_hold;
    int               tx_abort_notes;
    int               measure_min[string];
    int               measure_max[string];
    int unsigned      measure_count[string];

    function void measure(string name, int value);
      if (!measure_count.exists(name)) begin
        measure_min[name]   = value;
        measure_max[name]   = value;
        measure_count[name] = 0;
      end
      if (value < measure_min[name]) measure_min[name] = value;
      if (value > measure_max[name]) measure_max[name] = value;
      measure_count[name]++;
    endfunction

    // Words on the lane from the /S/ word through the /T/ word
    function int unsigned frame_words(int unsigned bytes);
      int unsigned on_lane;
      on_lane = ((bytes < 60) ? 60 : bytes) + 4;
      return 1 + (on_lane + 1 + 7) / 8;
    endfunction

    function int unsigned longest_frame();
      int unsigned longest;
      longest = 0;
      foreach (sessions[i]) begin
        toe_session s;
        int unsigned payload;
        s = sessions[i];
        if (s.state == TCP_CLOSED) continue;
        payload = (s.state == TCP_SYN_SENT || s.eff_mss == 0) ? s.mss : s.eff_mss;
        if (frame_words(54 + 4 * s.vlan_en + payload) > longest)
          longest = frame_words(54 + 4 * s.vlan_en + payload);
      end
      return longest;
    endfunction

    // Template programming

    function bit [15:0] template_desc(int unsigned index, bit [4:0] offset);
      return TPL_DESC_BASE + 16'(TPL_DESC_STRIDE * index) + {11'd0, offset};
    endfunction

    function bit template_locked(int unsigned index);
      return spec.phase != SPEC_IDLE && spec.template_id == index ||
             lane_spec != null && lane_spec.template_id == index;
    endfunction

    function toe_template random_template(int unsigned index, int unsigned length, int unsigned fields);
      toe_template shape;
      shape = new(index);
      shape.length = length;
      foreach (shape.payload[i]) shape.payload[i] = 8'($urandom);
      for (int f = 0; f < fields && f < NUM_FIELDS; f++) begin
        int unsigned width;
        bit clash;
        width = $urandom_range(FIELD_MAX_BYTES, 1);
        if (width + 2 > length) width = length - 2;
        shape.width[f]  = width;
        shape.offset[f] = $urandom_range(length - 2 - width);
        clash = 0;
        for (int g = 0; g < f; g++)
          if (shape.used[g] && shape.offset[f] < shape.offset[g] + shape.width[g] &&
              shape.offset[g] < shape.offset[f] + width)
            clash = 1;
        shape.used[f] = !clash;
      end
      return shape;
    endfunction

    // Write descriptor and payload, then VALID, each answered as the layout rules say
    task automatic write_template(toe_template shape);
      bit       locked;
      bit [1:0] want;
      int unsigned index;
      index  = shape.index;
      locked = template_locked(index);
      want   = locked ? RESP_SLVERR : RESP_OKAY;
      write_reg(template_desc(index, TPL_VALID), 0, want);
      write_reg(template_desc(index, TPL_LEN), shape.length, want);
      for (int f = 0; f < NUM_FIELDS; f++)
        write_reg(template_desc(index, TPL_FIELD0 + 5'(TPL_FIELD_STRIDE * f)), shape.field_word(f), want);
      for (int i = 0; i < (shape.length + 3) / 4; i++)
        write_reg(TPL_DATA_BASE + 16'(TPL_DATA_STRIDE * index + 4 * i),
                  {shape.payload[4*i+3], shape.payload[4*i+2], shape.payload[4*i+1], shape.payload[4*i]},
                  want);
      write_reg(template_desc(index, TPL_VALID), 1, (locked || !shape.layout_ok()) ? RESP_SLVERR : RESP_OKAY);
      if (locked) return;
      shape.valid = shape.layout_ok();
      templates[index] = shape;
    endtask

    // Expected frame

    function bit [15:0] byte_weight(bit [7:0] value, int unsigned offset);
      return offset[0] ? {8'd0, value} : {value, 8'd0};
    endfunction

    // Bound fields over the placeholder, fixup kept so that the payload sum does not change
    function bytes_t spec_payload(toe_spec_frame frame, output bit fixup_zero);
      bytes_t      data;
      bit [31:0]   acc;
      bit [15:0]   fixup;
      int unsigned last;
      data = frame.placeholder;
      last = data.size() - 1;
      acc  = byte_weight(data[last-1], last - 1) + byte_weight(data[last], last);
      for (int f = 0; f < NUM_FIELDS; f++) begin
        if (!frame.shape.used[f] || !frame.bound[f]) continue;
        for (int i = 0; i < frame.shape.width[f]; i++) begin
          int unsigned at;
          bit [7:0]    value;
          at    = frame.shape.offset[f] + i;
          value = frame.value[f][8*(frame.shape.width[f]-1-i)+:8];
          acc  += byte_weight(data[at], at);
          acc  += {16'd0, ~byte_weight(value, at)};
          data[at] = value;
        end
      end
      fixup = fold16(acc);
      fixup_zero = (fixup == 16'h0000 || fixup == 16'hFFFF);
      if (last[0]) begin
        data[last-1] = fixup[15:8];
        data[last]   = fixup[7:0];
      end else begin
        data[last-1] = fixup[7:0];
        data[last]   = fixup[15:8];
      end
      return data;
    endfunction

    function bytes_t spec_frame_bytes(toe_spec_frame frame, bit [31:0] ack, output bit fixup_zero);
      toe_session s;
      yl_frame    f;
      s          = sessions[frame.session];
      f          = new();
      f.dst_mac  = s.remote_mac;
      f.src_mac  = globals.local_mac;
      f.vlan_en  = s.vlan_en;
      f.vlan_tci = s.vlan_tci;
      f.ip_ttl   = globals.ttl;
      f.ip_src   = s.local_ip;
      f.ip_dst   = s.remote_ip;
      f.sport    = s.local_port;
      f.dport    = s.remote_port;
      f.seq      = frame.seq;
      f.ack      = ack;
      f.flags    = TCP_ACK | TCP_PSH;
      f.window   = globals.rcv_wnd;
      f.payload  = spec_payload(frame, fixup_zero);
      return f.pack();
    endfunction

    // Cycle in which frame byte at is on the lane
    function longint lane_cycle(toe_spec_frame frame, int unsigned at);
      return frame.start_cycle + 1 + at / 8;
    endfunction

    function longint field_cycle(toe_spec_frame frame, int unsigned field);
      return lane_cycle(frame, frame.header_bytes + frame.shape.offset[field]);
    endfunction

    // Arm checks

    function arm_view_t make_view(toe_session s, longint cycle);
      arm_view_t view;
      int unsigned live;
      bit fast_busy;
      view.cycle            = cycle;
      view.spec_busy        = spec.phase != SPEC_IDLE;
      view.spec_busy_unsure = spec.phase == SPEC_TAIL || spec.phase == SPEC_IDLE && cycle <= spec_end_cycle + 2;
      view.state            = s.state;
      view.close_pending    = s.close_pending;

      // A packet whose first beat is in the check cycle loses to the ARM
      view.ingress_open     = s.ingress_open && s.ingress_first != cycle;
      view.ingress_ending   = view.ingress_open && s.ingress_last == cycle;

      // A taken packet stays open to the check until check cycle L + 5, later only if the buffer held beats back
      if (!view.ingress_open && s.ingress_last >= 0 && s.segments.size() != 0 &&
          s.segments[$].committed == s.ingress_last) begin
        if (cycle > s.ingress_last && cycle <= s.ingress_last + 5) view.ingress_open = 1;
        else if (cycle > s.ingress_last + 5 && cycle <= s.ingress_last + 5 + INGRESS_HOLD_SLACK)
          view.ingress_late = 1;
      end
      view.eff_mss          = s.eff_mss;
      view.commit_tail      = s.commit_tail;
      view.rcv_nxt          = s.rcv_nxt;
      if (s.state == TCP_CLOSED) return view;
      view.unsent        = s.next_unsent != s.segments.size();

      // The model moves snd_nxt when the frame has ended, the engine at its last payload word
      view.unsent_unsure = view.unsent && (lane_in_frame || cycle <= last_frame_end + 2);
      live = first_live(s);

      // A retransmission is in progress up to the commit point of its last resend
      fast_busy = s.fast_rtx_allowed || cycle <= s.fast_rtx_last_word;
      view.rtx_possible = fast_busy || goback_running(s, cycle, s.goback_next) || live < s.segments.size() &&
                          s.segments[live].first_sent >= 0 &&
                          cycle - s.segments[live].first_sent >= (globals.rto_init - 1) * tick_period;
      view.window       = int'(s.right_edge - s.snd_nxt);
      view.bank_free    = s.bank_free();
      view.records_full = s.segments.size() - live >= NUM_RECORDS;

      // A fast retransmit holds its record until two check cycles after the last one that may still see it
      // in progress, even once the record is acknowledged
      if (fast_busy) s.fast_rtx_last_view = cycle;
      if (s.fast_rtx_head >= 0 && s.fast_rtx_head < live && (fast_busy || cycle <= s.fast_rtx_last_view + 2)) begin
        view.room_held      = 1;
        view.records_held   = s.segments.size() - s.fast_rtx_head >= NUM_RECORDS;
        view.bank_free_held = 4096 - ((s.commit_tail - (s.segments[s.fast_rtx_head].seq & ~32'd15)) & 32'hFFFF);
      end
      return view;
    endfunction

    function refuse_e arm_reason(arm_view_t view, toe_template shape, bit busy, bit ingress, bit unsent,
                                 bit retransmit, bit room);
      if (busy) return REFUSE_SPEC_BUSY;
      if (view.state != TCP_ESTABLISHED) return REFUSE_NOT_ESTAB;
      if (view.close_pending) return REFUSE_CLOSE_PEND;
      if (ingress) return REFUSE_INGRESS_OPEN;
      if (unsent) return REFUSE_UNSENT;
      if (retransmit) return REFUSE_RETRANSMIT;
      if (!shape.valid || shape.length > view.eff_mss) return REFUSE_TEMPLATE;
      if (view.window < int'(shape.length)) return REFUSE_WINDOW;
      if (view.records_full || view.bank_free < shape.length || room) return REFUSE_ROOM;
      return REFUSE_NONE;
    endfunction

    // Every reason the view allows, trying both values of each condition that is not sure
    function bit [15:0] arm_allowed(arm_view_t view, toe_template shape);
      bit [15:0] allowed;
      allowed = 0;
      for (int combo = 0; combo < 64; combo++) begin
        bit busy;
        bit ingress;
        bit unsent;
        bit retransmit;
        bit room;
        busy       = view.spec_busy;
        ingress    = view.ingress_open;
        unsent     = view.unsent;
        retransmit = 0;
        room       = 0;
        if (combo[0]) begin
          if (!view.spec_busy_unsure) continue;
          busy = !busy;
        end
        if (combo[1]) begin
          if (!view.ingress_ending) continue;
          ingress = 0;
          unsent  = 1;
        end
        if (combo[2]) begin
          if (!view.unsent_unsure) continue;
          unsent = !unsent;
        end
        if (combo[3]) begin
          if (!view.rtx_possible) continue;
          retransmit = 1;
        end
        if (combo[4]) begin
          if (!view.ingress_late) continue;
          ingress = 1;
        end
        if (combo[5]) begin
          if (!view.room_held || held_room_ignored) continue;
          room = view.records_held || view.bank_free_held < shape.length;
        end
        allowed[arm_reason(view, shape, busy, ingress, unsent, retransmit, room)] = 1;
      end
      return allowed;
    endfunction

    function bit view_at(int unsigned session, longint cycle, output arm_view_t view);
      for (int i = 0; i < arm_views[session].size(); i++) begin
        if (arm_views[session][i].cycle == cycle) begin
          view = arm_views[session][i];
          return 1;
        end
      end
      return 0;
    endfunction

    function bit holds(const ref bit [31:0] values[$], input bit [31:0] value);
      foreach (values[i]) if (values[i] == value) return 1;
      return 0;
    endfunction

    function string allowed_text(bit [15:0] allowed);
      string text;
      text = "";
      for (int i = 0; i < 16; i++) begin
        refuse_e reason;
        reason = refuse_e'(i);
        if (allowed[i]) text = {text, (text == "") ? "" : "/", (i == 0) ? "accepted" : reason.name()};
      end
      return text;
    endfunction

    function void arm_frame(yl_strat_request request, longint check);
      toe_session s;
      arm_view_t  view;
      s = sessions[request.session];
      spec              = new();
      spec.phase        = SPEC_ARMED;
      spec.session      = request.session;
      spec.template_id  = request.template_id;
      spec.shape        = templates[request.template_id];
      spec.placeholder  = spec.shape.bytes();
      spec.arm_cycle    = request.cycle;
      spec.reserved     = 1;
      spec.header_bytes = 54 + 4 * s.vlan_en;

      // A zero limit ends the reservation at the response
      if (globals.resv_limit == 0) begin
        spec.reserved    = 0;
        spec.lapse_cycle = request.cycle + 2;
      end
      void'(view_at(request.session, check, view));
      spec.seq = view.commit_tail;
      for (longint cycle = check - ARM_HISTORY; cycle <= check; cycle++)
        if (view_at(request.session, cycle, view) && !holds(spec.acks, view.rcv_nxt))
          spec.acks.push_back(view.rcv_nxt);
      hit("spec arm accepted");
      if (trace) note($sformatf("ARM of cycle %0d accepted: session %0d template %0d, seq %08x", request.cycle,
                                request.session, request.template_id, spec.seq));
    endfunction

    // Allowed answers of an ARM, and whether a REFUSE_ROOM among them rests on a record held by a resend
    function void decide_arm(yl_strat_request request, longint check);
      bit [15:0] allowed;
      bit [15:0] unheld;
      allowed           = arm_answers(request, check);
      held_room_ignored = 1;
      unheld            = arm_answers(request, check);
      held_room_ignored = 0;
      if (allowed[REFUSE_ROOM] && !unheld[REFUSE_ROOM]) arm_room_held[request.cycle] = 1;
      request.allowed = allowed;
      request.decided = 1;
      strat_decided[request.cycle] = request;
      if ($countones(allowed) > 1) begin
        arm_deferred = request;
        hit("spec arm at a state change");
      end else if (allowed[0]) begin
        arm_frame(request, check);
      end
    endfunction

    function bit [15:0] arm_answers(yl_strat_request request, longint check);
      toe_template shape;
      bit [15:0]   allowed;
      arm_view_t   view;
      shape = templates[request.template_id];
      allowed = 0;
      if (request.strict) begin
        void'(view_at(request.session, check, view));
        allowed = arm_allowed(view, shape);
      end else begin
        arm_view_t now_view;
        void'(view_at(request.session, check, now_view));

        // Port-side conditions are exact, so only session state is taken from the cycles before
        for (longint cycle = check - ARM_HISTORY; cycle <= check; cycle++) begin
          if (!view_at(request.session, cycle, view)) continue;
          view.spec_busy        = now_view.spec_busy;
          view.spec_busy_unsure = now_view.spec_busy_unsure;
          view.ingress_open     = now_view.ingress_open;
          view.ingress_ending   = now_view.ingress_ending;
          view.ingress_late     = now_view.ingress_late;
          view.room_held        = now_view.room_held;
          view.records_held     = now_view.records_held;
          view.bank_free_held   = now_view.bank_free_held;
          allowed |= arm_allowed(view, shape);
        end
      end
      return allowed;
    endfunction

    function void decide_request(yl_strat_request request, longint cycle);
      bit [15:0] allowed;
      bit recent;
      allowed = 0;
      recent  = spec.phase == SPEC_IDLE && cycle <= spec_end_cycle + 1;
      case (request.op)
        STRAT_BIND: begin
          if (spec.phase == SPEC_IDLE) begin
            allowed[REFUSE_NOT_ARMED] = 1;
            if (recent) allowed[REFUSE_TOO_LATE] = 1;
            if (recent) allowed[REFUSE_BAD_FIELD] = 1;
          end else if (!spec.shape.used[request.field]) begin
            allowed[REFUSE_BAD_FIELD] = 1;
          end else if (spec.start_cycle >= 0 && cycle > field_cycle(spec, request.field) - 2) begin
            allowed[REFUSE_TOO_LATE] = 1;
          end else begin
            allowed[REFUSE_NONE] = 1;
            spec.bound[request.field]      = 1;
            spec.value[request.field]      = request.value;
            spec.bind_cycle[request.field] = cycle;
            hit("spec bind accepted");
          end
        end
        STRAT_COMMIT: begin
          if (spec.phase != SPEC_ARMED) begin
            allowed[REFUSE_NOT_ARMED] = 1;
          end else if (sessions[spec.session].state != TCP_ESTABLISHED) begin
            allowed[REFUSE_NOT_ESTAB] = 1;
          end else begin
            allowed[REFUSE_NONE] = 1;
            spec.phase         = SPEC_COMMITTED;
            spec.commit_cycle  = cycle;
            spec.longest_words = longest_frame();
            hit(spec.reserved ? "spec commit, port reserved" : "spec commit, reservation lapsed");
          end
        end
        STRAT_CANCEL: begin
          case (spec.phase)
            SPEC_IDLE: begin
              allowed[REFUSE_NOT_ARMED] = 1;
              if (recent) allowed[REFUSE_TOO_LATE] = 1;
            end
            SPEC_ARMED, SPEC_COMMITTED: begin
              allowed[REFUSE_NONE] = 1;
              hit(spec.phase == SPEC_ARMED ? "spec cancel of an armed frame" : "spec cancel before /S/");
              spec = new();
            end
            SPEC_ON_WIRE: begin
              if (spec.abort_cycle >= 0) begin
                allowed = 16'hFFFF;
              end else if (cycle < spec.last_word_cycle) begin
                allowed[REFUSE_NONE] = 1;
                spec.abort_cycle  = cycle + 1;
                spec.abort_reason = REFUSE_NONE;
                measure("cancel_honored_before_last_word", int'(spec.last_word_cycle - cycle));
                if (spec.last_word_cycle - cycle == 1) hit("spec cancel one cycle before the last payload word");
                else if (cycle == spec.start_cycle) hit("spec cancel in the /S/ cycle");
                else hit("spec cancel on the wire");
                if (spec.last_word_cycle - cycle == 1 && fcs_spills(spec))
                  hit("spec cancel one cycle before the last payload word, FCS in the next word");
                spec_end_cycle = cycle + 1;
                spec = new();
              end else begin
                allowed[REFUSE_TOO_LATE] = 1;
                measure("cancel_refused_at_last_word", int'(cycle - spec.last_word_cycle));
                hit("spec cancel in the cycle of the last payload word");
                if (fcs_spills(spec)) hit("spec cancel in the cycle of the last payload word, FCS in the next word");
              end
            end
            default: allowed[REFUSE_TOO_LATE] = 1;
          endcase
        end
        default: allowed = 16'hFFFF;
      endcase
      request.allowed = allowed;
      request.decided = 1;
      strat_decided[cycle] = request;
    endfunction

    function bit fcs_spills(toe_spec_frame frame);
      int unsigned end_lane;
      end_lane = (frame.header_bytes + frame.shape.length) % 8;
      return end_lane == 0 || end_lane > 4;
    endfunction

    // Requests from tests

    function yl_strat_request strat_send(int unsigned op, int unsigned session = 0, int unsigned template_id = 0,
                                         int unsigned field = 0, bit [63:0] value = 0, longint at = -1,
                                         bit strict = 0);
      yl_strat_request request;
      request               = new();
      request.op            = op;
      request.session       = session;
      request.template_id   = template_id;
      request.field         = field;
      request.value         = value;
      request.at            = at;
      request.model_checked = 1;
      request.strict        = strict;
      void'(strat.pending.try_put(request));
      return request;
    endfunction

    task automatic strat_wait(yl_strat_request request);
      longint start;
      start = now_cycle();
      while (!request.answered) begin
        @(posedge misc.clk);
        if (now_cycle() - start > 2000 && (request.at < 0 || now_cycle() > request.at + 2000)) begin
          error($sformatf("strategy request op %0d never answered", request.op));
          return;
        end
      end
      #2;
    endtask

    // Block-made disarms

    function void expect_disarm(int unsigned session, longint from, longint to, string cause);
      toe_disarm_expect item;
      item         = new();
      item.session = session;
      item.from    = from;
      item.to      = to;
      item.cause   = cause;
      disarm_expects.push_back(item);
    endfunction

    // An exit from ESTABLISHED between from and to, as the ports can place it
    function void spec_kill(toe_session s, longint from, longint to);
      if (spec.phase == SPEC_IDLE || spec.session != s.index) return;
      hit($sformatf("spec kill while %s", spec.phase.name()));
      if (spec.phase == SPEC_ARMED) begin
        expect_disarm(s.index, from, to + 3, "kill of an armed frame");
        s.expect_event(EVT_ARM_REFUSED, REFUSE_NOT_ESTAB, to);
        spec = new();
        return;
      end
      spec.killed    = 1;
      spec.kill_from = from;
      spec.kill_to   = to;
    endfunction

    function void spec_close(toe_session s, longint from, longint to);
      if (spec.phase != SPEC_ARMED || spec.session != s.index) return;
      hit("spec close of an armed frame");
      expect_disarm(s.index, from, to + 3, "CLOSE of an armed frame");
      s.expect_event(EVT_ARM_REFUSED, REFUSE_CLOSE_PEND, to);
      spec = new();
    endfunction

    // Lane events of the speculative frame

    function void spec_started(longint cycle);
      longint ready;
      if (lane_spec != null) error($sformatf("cycle %0d: second speculative frame on the lane", cycle));
      lane_spec = spec;
      spec.start_cycle     = cycle;
      spec.phase           = SPEC_ON_WIRE;
      spec.last_word_cycle = cycle + 1 + (spec.header_bytes + spec.shape.length - 1) / 8;
      spec_on_lane.push_back(spec);
      if (trace)
        note($sformatf("speculative /S/ in cycle %0d, session %0d, last payload word in cycle %0d", cycle,
                       spec.session, spec.last_word_cycle));
      ready = (spec.commit_cycle > spec.arm_cycle + 3) ? spec.commit_cycle : spec.arm_cycle + 3;
      if (spec.killed) return;
      if (spec.reserved && last_frame_end <= ready - 1) begin
        if (cycle != ready + 2)
          error($sformatf("cycle %0d: /S/ of the speculative frame, expected %0d (ARM %0d, COMMIT %0d, idle port)",
                          cycle, ready + 2, spec.arm_cycle, spec.commit_cycle));
        if (spec.commit_cycle >= spec.arm_cycle + 3) measure("commit_to_start", int'(cycle - spec.commit_cycle));
        else hit("spec commit before the frame could start");
      end else begin
        measure("commit_to_start_busy", int'(cycle - ready));
        measure("commit_to_start_busy_limit", int'(spec.longest_words + 3));
        hit("spec commit on a busy port");
        if (cycle - ready > spec.longest_words + 3)
          error($sformatf("cycle %0d: /S/ of the speculative frame %0d cycles after max(COMMIT %0d, ARM %0d + 3), limit %0d words + 3",
                          cycle, cycle - ready, spec.commit_cycle, spec.arm_cycle, spec.longest_words));
      end
    endfunction

    function void spec_lane_word(longint cycle, bit [63:0] data, bit [7:0] ctrl);
      int unsigned word;
      bit          zero;
      bytes_t      payload;
      if (lane_spec == null || cycle <= lane_spec.start_cycle || cycle > lane_spec.last_word_cycle) return;
      if (cycle == lane_spec.abort_cycle) return;

      // An abort word carries no frame bytes, whatever cut the frame
      for (int lane = 0; lane < 8; lane++) if (ctrl[lane] && data[8*lane+:8] == XG_ERROR) return;
      word    = cycle - lane_spec.start_cycle - 1;
      payload = spec_payload(lane_spec, zero);
      for (int lane = 0; lane < 8; lane++) begin
        int at;
        at = 8 * word + lane - lane_spec.header_bytes;
        if (at < 0 || at >= lane_spec.shape.length) continue;
        for (int f = 0; f < NUM_FIELDS; f++) begin
          if (!lane_spec.shape.used[f] || at < lane_spec.shape.offset[f] ||
              at >= lane_spec.shape.offset[f] + lane_spec.shape.width[f])
            continue;
          if (!lane_spec.bound[f]) begin
            error($sformatf("cycle %0d: placeholder byte %0d of unbound field %0d on the lane", cycle, at, f));
          end else if (data[8*lane+:8] != payload[at] || ctrl[lane]) begin
            error($sformatf("cycle %0d: field %0d byte %0d is %02x, bound %02x by the BIND of cycle %0d", cycle, f,
                            at, data[8*lane+:8], payload[at], lane_spec.bind_cycle[f]));
          end else if (cycle - lane_spec.bind_cycle[f] <= 2) begin
            measure("bind_to_wire", int'(cycle - lane_spec.bind_cycle[f]));
            if (8 * word + 7 - lane_spec.header_bytes >= lane_spec.shape.length - 2)
              hit("spec bind two cycles before its word, fixup in the same word");
            if (lane_spec.shape.offset[f] % 2) hit("spec bind at an odd offset");
          end
        end
        if (at >= lane_spec.shape.length - 2) begin
          bit [7:0] want;
          want = payload[at];
          if (!(data[8*lane+:8] == want || zero && data[8*lane+:8] inside {8'h00, 8'hFF}))
            error($sformatf("cycle %0d: fixup byte %0d is %02x, expected %02x", cycle, at, data[8*lane+:8], want));
        end
      end
    endfunction

    function void spec_ended(longint cycle, bit aborted, bit [63:0] data, bit [7:0] ctrl);
      toe_spec_frame frame;
      toe_session    s;
      frame = lane_spec;
      lane_spec = null;
      s = sessions[frame.session];
      if (trace) note($sformatf("speculative frame ends in cycle %0d, aborted %0b", cycle, aborted));
      frame.end_cycle = cycle;
      spec_end_cycle  = cycle;

      // A frame whose /T/ shares the last payload word keeps its commit point in this cycle
      if (spec == frame && (aborted || frame.phase != SPEC_ON_WIRE)) spec = new();
      if (!aborted) begin
        if (frame.abort_cycle >= 0)
          error($sformatf("cycle %0d: speculative frame completed, an abort was due in cycle %0d", cycle,
                          frame.abort_cycle));
        return;
      end
      s.spec_aborted++;
      if (ctrl != 8'hF0 || data[63:32] != 32'h0707_07FE)
        error($sformatf("cycle %0d: abort word %016x/%02x, expected /E/ in lane 4 and idle after it", cycle, data,
                        ctrl));
      if (cycle == frame.abort_cycle) begin
        hit(frame.abort_reason == REFUSE_TOO_LATE ? "spec abort of an unbound field" : "spec abort by CANCEL");
      end else if (frame.killed && cycle >= frame.kill_from + 1 && cycle <= frame.kill_to + 1 &&
                   cycle <= frame.last_word_cycle) begin
        hit("spec abort by a kill");
        expect_disarm(frame.session, frame.kill_from, cycle + 3, "kill of a frame on the wire");
        s.expect_event(EVT_ARM_REFUSED, REFUSE_NOT_ESTAB, cycle);
      end else begin
        error($sformatf("cycle %0d: speculative frame aborted with no CANCEL, kill or unbound field", cycle));
      end
    endfunction

    // Commit point: the payload as sent joins the session's stream
    function void spec_commit_point(longint cycle);
      toe_session s;
      toe_segment segment;
      bit         zero;
      s = sessions[spec.session];
      spec.phase = SPEC_TAIL;
      if (spec.killed) begin
        if (spec.kill_to + 1 < cycle)
          error($sformatf("cycle %0d: speculative frame reached its commit point after a kill in cycles %0d to %0d",
                          cycle, spec.kill_from, spec.kill_to));
        hit("spec frame completed after a kill");

        // A kill in this cycle or later commits the frame first, so its RST follows the frame
        if (s.expect_rst && spec.kill_to >= cycle) begin
          s.rst_seq_alt_valid = 1;
          s.rst_seq_alt       = s.snd_nxt + spec.shape.length;
        end
        return;
      end
      segment            = new();
      segment.seq        = spec.seq;
      segment.data       = spec_payload(spec, zero);
      segment.committed  = cycle;
      segment.first_sent = spec.start_cycle;
      spec.segment       = segment;
      s.segments.push_back(segment);
      s.next_unsent  = s.segments.size();
      s.commit_tail += spec.shape.length;
      s.snd_nxt      = s.commit_tail;
      s.spec_frames++;
      hit("spec commit point");
      if (trace) note($sformatf("commit point of session %0d in cycle %0d, snd_nxt %08x", s.index, cycle, s.snd_nxt));
    endfunction

    // Per-cycle model of the strategy port and the speculative frame on the lane
    task automatic spec_watch();
      forever begin
        bit [63:0] data;
        bit [7:0]  ctrl;
        bit        taken;
        bit        rsp_valid;
        bit        rsp_accepted;
        bit [3:0]  rsp_reason;
        bit        disarm;
        bit        tick;
        bit        beat;
        bit        beat_last;
        bit [4:0]  beat_session;
        longint    cycle;
        yl_strat_request request;

        @(posedge misc.clk);
        data         = tx.vif.d;
        ctrl         = tx.vif.c;
        taken        = strat.vif.valid && strat.vif.ready;
        rsp_valid    = strat.vif.rsp_valid;
        rsp_accepted = strat.vif.rsp_accepted;
        rsp_reason   = strat.vif.rsp_reason;
        disarm       = strat.vif.disarm;
        tick         = misc.tick;
        beat         = orders.vif.tvalid && orders.vif.tready;
        beat_last    = orders.vif.tlast;
        beat_session = orders.vif.tdest;
        cycle        = now_cycle() - 1;
        #1;

        // Forget everything in reset
        if (!misc.rst_n) spec_reset_hold = RESET_RELEASE_EDGES;
        if (spec_reset_hold != 0) begin
          spec_reset_hold--;
          spec_reset();
          port_free_from = cycle + 1;
          continue;
        end

        // Ingress packets
        if (beat) begin
          toe_session s;
          s = sessions[beat_session];
          if (!order_in_packet) begin
            s.ingress_open  = 1;
            s.ingress_first = cycle;
          end
          order_in_packet = !beat_last;
          if (beat_last) s.ingress_last = cycle;
        end

        // Frames on the lane
        begin
          bit start;
          int ending;
          start  = ctrl[0] && data[7:0] == XG_START;
          ending = 0;
          if (lane_in_frame && cycle > lane_start) begin
            for (int lane = 0; lane < 8; lane++) begin
              if (ctrl[lane] && data[8*lane+:8] == XG_TERM) begin
                ending = 1;
                break;
              end
              if (ctrl[lane] && data[8*lane+:8] == XG_ERROR) begin
                ending = 2;
                break;
              end
            end
          end
          if (lane_spec != null && cycle == lane_spec.abort_cycle && ending != 2)
            error($sformatf("cycle %0d: no abort word for the speculative frame (%s)", cycle,
                            lane_spec.abort_reason == REFUSE_TOO_LATE ? "unbound field" : "CANCEL"));
          if (start && !lane_in_frame) begin
            lane_in_frame = 1;
            lane_start    = cycle;
            if (spec.phase == SPEC_COMMITTED && cycle >= spec.commit_cycle + 2) begin
              spec_started(cycle);
            end else if (spec.phase inside {SPEC_ARMED, SPEC_COMMITTED} && !spec.killed &&
                         cycle >= spec.arm_cycle + 4 && (spec.reserved || cycle <= spec.lapse_cycle + 1)) begin
              error($sformatf("cycle %0d: another frame starts while the ARM of cycle %0d holds the port", cycle,
                              spec.arm_cycle));
            end
          end else begin
            spec_lane_word(cycle, data, ctrl);
          end
          if (ending != 0) begin
            if (lane_spec != null && lane_spec.start_cycle == lane_start) spec_ended(cycle, ending == 2, data, ctrl);
            lane_in_frame  = 0;
            last_frame_end = cycle;
          end
          if (lane_in_frame || ending != 0 || spec.phase != SPEC_IDLE || lane_spec != null) port_free_from = cycle + 1;
        end

        // Session views for the arm checks
        foreach (sessions[i]) begin
          arm_views[i].push_back(make_view(sessions[i], cycle));
          if (arm_views[i].size() > ARM_HISTORY + 4) void'(arm_views[i].pop_front());
        end

        // Responses
        if (rsp_valid) begin
          if (strat_decided.exists(cycle - STRAT_RSP_LATENCY)) begin
            request = strat_decided[cycle - STRAT_RSP_LATENCY];
            strat_decided.delete(cycle - STRAT_RSP_LATENCY);
            check_response(request, rsp_accepted, rsp_reason, cycle);
          end
        end
        if (arm_deferred != null && cycle > arm_deferred.cycle + STRAT_RSP_LATENCY) begin
          error($sformatf("ARM of cycle %0d was never answered", arm_deferred.cycle));
          arm_deferred = null;
        end

        // ARM check of the request taken in the cycle before
        if (arm_check != null) begin
          decide_arm(arm_check, cycle);
          arm_check = null;
        end

        // Request of this cycle
        request = null;
        if (taken) foreach (strat.waiting[i]) if (strat.waiting[i].cycle == cycle) request = strat.waiting[i];
        if (request != null && request.model_checked) begin
          if (arm_deferred != null)
            error($sformatf("cycle %0d: request behind the undecided ARM of cycle %0d", cycle, arm_deferred.cycle));
          if (request.op == STRAT_ARM) arm_check = request;
          else decide_request(request, cycle);
        end

        // An answer still owed while the port stays free must start within a decision and a start
        foreach (sessions[i]) begin
          toe_session s;
          longint     ready;
          s = sessions[i];
          if (s.owed.size() == 0 || own_checks[i] || !s.synchronized()) continue;
          ready = s.owed[0].last + ANSWER_SEEN;
          foreach (s.owed[k]) if (s.owed[k].last + ANSWER_SEEN < ready) ready = s.owed[k].last + ANSWER_SEEN;
          if (session_frame_end[i] + ELIGIBLE_AFTER_END > ready) ready = session_frame_end[i] + ELIGIBLE_AFTER_END;
          if (port_free_from > ready) ready = port_free_from;
          if (cycle > ready + DECIDE_TO_START + ANSWER_SLACK) begin
            error($sformatf("session %0d: no pure ACK answers the segment that ended in cycle %0d, though the port has been free since cycle %0d",
                            i, s.owed[0].end_cycle, port_free_from));
            s.owed.delete();
            s.ack_credit = 0;
          end
        end

        // Record the cycles in which an armed or speculative frame may hold the port
        if (spec.phase != SPEC_IDLE || lane_spec != null) begin
          if (held_to.size() != 0 && held_to[$] == cycle - 1) begin
            held_to[$] = cycle;
          end else begin
            held_from.push_back(cycle);
            held_to.push_back(cycle);
          end
        end

        // Commit point, unbound fields, kills and the reservation limit
        if (spec.phase == SPEC_ON_WIRE && spec.abort_cycle < 0 && cycle == spec.last_word_cycle)
          spec_commit_point(cycle);
        if (spec.phase == SPEC_ON_WIRE && spec.abort_cycle < 0 && !spec.killed) begin
          for (int f = 0; f < NUM_FIELDS; f++) begin
            if (spec.shape.used[f] && !spec.bound[f] && cycle == field_cycle(spec, f) - 2) begin
              spec.abort_cycle  = cycle + 1;
              spec.abort_reason = REFUSE_TOO_LATE;
              expect_disarm(spec.session, cycle - 1, cycle + 4, "unbound field");
              sessions[spec.session].expect_event(EVT_ARM_REFUSED, REFUSE_TOO_LATE, cycle);
              break;
            end
          end
        end
        if (spec.phase == SPEC_TAIL && spec.end_cycle >= 0) spec = new();
        if (spec.phase == SPEC_ON_WIRE && spec.abort_cycle == cycle) begin
          spec_end_cycle = cycle;
          spec = new();
        end
        if (spec.phase == SPEC_COMMITTED && spec.killed && cycle > spec.kill_to + 1) begin
          hit("spec withdrawn by a kill");
          expect_disarm(spec.session, spec.kill_from, cycle + 3, "kill of a committed frame");
          sessions[spec.session].expect_event(EVT_ARM_REFUSED, REFUSE_NOT_ESTAB, cycle);
          spec = new();
        end
        if (spec.phase == SPEC_COMMITTED && !spec.killed &&
            cycle > spec.commit_cycle + spec.longest_words + ((spec.arm_cycle + 3 > spec.commit_cycle) ?
                                                              spec.arm_cycle + 3 - spec.commit_cycle : 0) + 4) begin
          error($sformatf("cycle %0d: the frame committed in cycle %0d has not started", cycle, spec.commit_cycle));
          spec = new();
        end
        if (tick && spec.reserved && spec.phase inside {SPEC_ARMED, SPEC_COMMITTED} &&
            cycle > spec.arm_cycle + STRAT_RSP_LATENCY) begin
          spec.ticks_after_arm++;
          if (spec.ticks_after_arm >= globals.resv_limit) begin
            spec.reserved    = 0;
            spec.lapse_cycle = cycle;
            hit("spec reservation lapsed");
          end
        end

        // Block-made disarms
        if (disarm) begin
          int found;
          found = -1;
          foreach (disarm_expects[i])
            if (found < 0 && disarm_expects[i].from <= cycle && cycle <= disarm_expects[i].to) found = i;
          if (found < 0 && spec.phase == SPEC_COMMITTED && spec.killed && cycle >= spec.kill_from &&
              cycle <= spec.kill_to + 1) begin
            // Take a withdrawal by a kill at its strat_disarm_o pulse, which can come before the kill window closes
            hit("spec withdrawn by a kill");
            sessions[spec.session].expect_event(EVT_ARM_REFUSED, REFUSE_NOT_ESTAB, cycle);
            spec = new();
          end else if (found < 0) begin
            error($sformatf("cycle %0d: strat_disarm_o with no disarm due", cycle));
          end else begin
            disarm_expects.delete(found);
          end
        end
        for (int i = 0; i < disarm_expects.size(); ) begin
          if (disarm_expects[i].to < cycle) begin
            error($sformatf("no strat_disarm_o in cycles %0d to %0d for the %s of session %0d",
                            disarm_expects[i].from, disarm_expects[i].to, disarm_expects[i].cause,
                            disarm_expects[i].session));
            disarm_expects.delete(i);
          end else begin
            i++;
          end
        end

        // Packet ends after its last beat
        if (beat && beat_last) sessions[beat_session].ingress_open = 0;
      end
    endtask

    function void check_response(yl_strat_request request, bit accepted, bit [3:0] reason, longint cycle);
      strat_op_e op;
      op = strat_op_e'(request.op);
      if (accepted ? !request.allowed[0] : !request.allowed[reason])
        error($sformatf("cycle %0d: %s of cycle %0d (session %0d template %0d field %0d) answered %s, expected %s",
                        cycle, op.name(), request.cycle, request.session, request.template_id, request.field,
                        accepted ? "accepted" : refuse_name(reason), allowed_text(request.allowed)));
      if (request.op == STRAT_ARM) check_held_room(request, accepted, reason);
      if (request.op == STRAT_ARM && !accepted && reason != REFUSE_NONE) begin
        sessions[request.session].expect_event(EVT_ARM_REFUSED, 8'(reason), cycle);
        if (reason == REFUSE_WINDOW) sessions[request.session].window_refused = 1;
        hit($sformatf("spec arm refused %s", refuse_name(reason)));
      end
      if (!accepted) hit($sformatf("spec %s refused %s", op.name(), refuse_name(reason)));
      if (request == arm_deferred) begin
        arm_deferred = null;
        if (accepted && request.allowed[0]) arm_frame(request, request.cycle + 1);
      end
    endfunction

    // A record held by a fast retransmit can refuse an ARM with REFUSE_ROOM only in the two check cycles
    // after the last one that sees the retransmission in progress. An answer ranked after REFUSE_RETRANSMIT
    // shows that the retransmission was not in progress in its check cycle. The interface gives no cycle
    // for the start of a fast retransmit, so only answers from the resend's /S/ on count against it.
    function void check_held_room(yl_strat_request request, bit accepted, bit [3:0] reason);
      toe_session s;
      longint     check;
      bit         held;
      s     = sessions[request.session];
      check = request.cycle + 1;
      held  = arm_room_held.exists(request.cycle);
      arm_room_held.delete(request.cycle);
      if (s.fast_rtx_head < 0 || s.fast_rtx_from < 0 || check < s.fast_rtx_from) return;
      if (!accepted && !(reason inside {REFUSE_TEMPLATE, REFUSE_WINDOW, REFUSE_ROOM})) return;
      if (!accepted && reason == REFUSE_ROOM && held) begin
        hit("spec arm refused REFUSE_ROOM by a record held for its resend");
        foreach (s.fast_rtx_clears[i])
          if (s.fast_rtx_start >= 0 && s.fast_rtx_clears[i] >= s.fast_rtx_start && s.fast_rtx_clears[i] <= check - 3)
            error($sformatf("ARM of cycle %0d refused REFUSE_ROOM for a record held by the fast retransmit, whose ARM of check cycle %0d already saw it ended, more than 2 check cycles before",
                            request.cycle, s.fast_rtx_clears[i]));
      end
      s.fast_rtx_clears.push_back(check);
    endfunction

    function void spec_reset();
      spec      = new();
      lane_spec = null;
      spec_on_lane.delete();
      disarm_expects.delete();
      strat_decided.delete();
      arm_check    = null;
      arm_deferred = null;
      arm_room_held.delete();
      lane_in_frame   = 0;
      last_frame_end  = -1;
      order_in_packet = 0;
      foreach (sessions[i]) begin
        sessions[i].ingress_open = 0;
        arm_views[i].delete();
      end
    endfunction

    // Scoreboard of a speculative frame, whole or aborted
    function void check_spec_tx(yl_tx_item item, toe_spec_frame frame);
      toe_session s;
      bytes_t     expected;
      bit         zero;
      bit [31:0]  ack;
      int         tcp_at;
      int         fixup_at;
      int         count;
      string      tag;
      yl_frame    f;

      s      = sessions[frame.session];
      tcp_at = 14 + 4 * s.vlan_en + 20;
      tag    = $sformatf("session %0d speculative frame at cycle %0d", s.index, item.start_cycle);
      ack    = frame.acks.size() ? frame.acks[$] : s.rcv_nxt;
      if (item.frame.size() >= tcp_at + 12) begin
        ack = get32(item.frame, tcp_at + 8);
        if (!holds(frame.acks, ack))
          error($sformatf("%s: ACK %08x, rcv_nxt around the arm check was %p", tag, ack, frame.acks));
      end
      expected = spec_frame_bytes(frame, ack, zero);
      fixup_at = frame.header_bytes + frame.shape.length - 2;

      // The model's own fixup must keep the payload sum of the template
      begin
        bytes_t model_payload;
        bit     unused;
        model_payload = spec_payload(frame, unused);
        if (fold16(sum16(model_payload, 0, model_payload.size())) % 16'hFFFF !=
            fold16(sum16(frame.placeholder, 0, frame.placeholder.size())) % 16'hFFFF)
          error($sformatf("%s: the model's fixup changes the payload sum", tag));
      end
      if (item.aborted) begin
        count = 8 * int'(item.end_cycle - item.start_cycle - 1);
        if (item.frame.size() != count)
          error($sformatf("%s: %0d bytes before the abort word, expected %0d", tag, item.frame.size(), count));
        if (count > expected.size()) count = expected.size();
        if (count > fixup_at) hit("spec abort after the fixup word");
      end else begin
        count = expected.size();
        if (item.frame.size() != count)
          error($sformatf("%s: %0d bytes, expected %0d", tag, item.frame.size(), count));
      end
      if (count > item.frame.size()) count = item.frame.size();
      for (int i = 0; i < count; i++) begin
        if (zero && (i == fixup_at || i == fixup_at + 1)) begin
          if (item.frame[fixup_at] != item.frame[fixup_at+1] && i == fixup_at + 1 ||
              !(item.frame[i] inside {8'h00, 8'hFF}))
            error($sformatf("%s: fixup word %02x%02x, expected zero", tag, item.frame[fixup_at],
                            item.frame[fixup_at+1]));
        end else if (item.frame[i] != expected[i]) begin
          error($sformatf("%s: byte %0d is %02x, expected %02x", tag, i, item.frame[i], expected[i]));
          break;
        end
      end
      if (item.aborted) begin
        hit($sformatf("tx speculative frame aborted after %0d words", (count + 7) / 8));
        return;
      end

      // Whole frame: the usual header checks, then the peer takes it
      f = new();
      if (!f.unpack(item.frame)) begin
        error($sformatf("%s: not IPv4 TCP: %s", tag, f.parse_error));
        return;
      end
      check_headers(s, f, tag);
      hit("tx speculative frame");
      if (zero) hit("tx speculative fixup of zero");
      if (zero && item.frame[fixup_at] == 8'h00) hit("tx speculative fixup sent as 0x0000");
      if (zero && item.frame[fixup_at] == 8'hFF) hit("tx speculative fixup sent as 0xFFFF");
      if (f.tcp_csum == 0) hit("tx speculative TCP checksum 0x0000");
      if (f.tcp_csum == 0) hit("tx TCP checksum 0x0000");
      if (frame.shape.length % 2) hit("tx speculative frame of odd length");
      if (frame.segment != null) frame.segment.data = f.payload;
      if (frame.killed || s.state == TCP_CLOSED) begin
        // The peer cannot tell a killed frame from any other, so it takes it when it is in order
        if (frame.segment == null && s.link == null && s.peer_state != PEER_CLOSED &&
            f.seq == s.peer_rcv_nxt) begin
          foreach (f.payload[i]) s.peer_received.push_back(f.payload[i]);
          s.peer_rcv_nxt       += f.payload.size();
          s.killed_whole_valid  = 1;
          s.killed_whole_seq    = f.seq;
          s.killed_whole_data   = f.payload;
          hit("tx whole speculative frame of a killed session");
        end
        return;
      end
      if (!s.ack_valid || seq_before(s.last_ack, f.ack)) s.last_ack = f.ack;
      s.ack_valid = 1;
      if (s.link != null) return;
      if (f.seq == s.peer_rcv_nxt) begin
        foreach (f.payload[i]) s.peer_received.push_back(f.payload[i]);
        s.peer_rcv_nxt += f.payload.size();
        schedule_ack(s);
      end else begin
        peer_send_ack(s);
      end
    endfunction

    // Quiet state: every order sent and acknowledged, every peer byte acknowledged

    function string pending_work(bit include_events = 1);
      if (orders.pending.num() != 0 || orders.busy || orders.started.num() != 0 || orders.done.num() != 0)
        return "orders still queued";
      if (rx.pending.num() != 0 || rx.lanes.size() != 0) return "receive lane busy";
      if (strat.pending.num() != 0 || strat.waiting.size() != 0) return "strategy requests open";
      if (spec.phase != SPEC_IDLE || lane_spec != null) return "speculative frame armed or on the wire";
      if (disarm_expects.size() != 0) return "strat_disarm_o pulse due";
      foreach (expected_payload[i])
        if (!expected_payload[i].optional)
          return $sformatf("m_rx segment of session %0d (%s) not delivered", expected_payload[i].session,
                           expected_payload[i].origin);
      foreach (sessions[i]) begin
        toe_session s;
        s = sessions[i];
        if (s.state == TCP_CLOSED && (s.events.size() == 0 || !include_events) && !s.expect_rst) continue;
        if (s.expect_rst) return $sformatf("session %0d RST not sent", i);
        if (s.events.size() != 0 && include_events)
          return $sformatf("session %0d event %s not delivered", i, code_name(s.events[0].code));
        if (s.state == TCP_CLOSED) continue;
        if (s.state == TCP_SYN_SENT) return $sformatf("session %0d in SYN_SENT", i);
        if (s.close_pending && !s.fin_sent) return $sformatf("session %0d FIN not sent", i);
        if (s.state inside {TCP_FIN_WAIT_1, TCP_FIN_WAIT_2, TCP_CLOSING, TCP_LAST_ACK})
          return $sformatf("session %0d in %s", i, s.state.name());
        if (s.state == TCP_TIME_WAIT && now_cycle() < s.time_wait_entry + (globals.time_wait + 2) * tick_period)
          return $sformatf("session %0d in TIME_WAIT", i);
        if (s.next_unsent != s.segments.size())
          return $sformatf("session %0d has %0d segments unsent", i, s.segments.size() - s.next_unsent);
        if (s.snd_una != s.snd_nxt) return $sformatf("session %0d has data unacknowledged", i);
        if (s.peer_outbox.size() != 0 || s.ack_due >= 0) return $sformatf("session %0d peer busy", i);
        if (!s.ack_valid || s.last_ack != s.rcv_nxt)
          return $sformatf("session %0d: last ACK %08x, rcv_nxt %08x", i, s.last_ack, s.rcv_nxt);
        if (s.owed.size() != 0)
          return $sformatf("session %0d owes an ACK for a segment at cycle %0d", i, s.owed[0]);
      end
      return "";
    endfunction

    task automatic wait_quiet(int unsigned limit = 50000);
      longint start;
      string  reason;
      start = now_cycle();
      forever begin
        reason = pending_work(0);
        if (reason == "") break;
        if (now_cycle() - start > limit) begin
          error($sformatf("not quiet after %0d cycles: %s", limit, reason));
          finish(test_name);
        end
        @(posedge misc.clk);
      end

      // Missing events are reported without stopping the test
      start = now_cycle();
      forever begin
        reason = pending_work(1);
        if (reason == "") break;
        if (now_cycle() - start > 2000) begin
          error(reason);
          foreach (sessions[i]) sessions[i].events.delete();
          break;
        end
        @(posedge misc.clk);
      end

      // Let stray frames show up
      wait_cycles(300);
    endtask

    // Register views against the model
    task automatic check_session_registers(toe_session s);
      bit [31:0] value;
      read_reg(s.session_reg(SESS_STATE), value);
      if (value[3:0] != s.state)
        error($sformatf("session %0d state register %0d, model %s", s.index, value[3:0], s.state.name()));
      if (s.state == TCP_CLOSED) return;
      read_reg(s.session_reg(SESS_SND_UNA), value);
      if (value != s.snd_una) error($sformatf("session %0d SND_UNA %08x, model %08x", s.index, value, s.snd_una));
      read_reg(s.session_reg(SESS_SND_NXT), value);
      if (value != s.snd_nxt) error($sformatf("session %0d SND_NXT %08x, model %08x", s.index, value, s.snd_nxt));
      read_reg(s.session_reg(SESS_RCV_NXT), value);
      if (value != s.rcv_nxt) error($sformatf("session %0d RCV_NXT %08x, model %08x", s.index, value, s.rcv_nxt));
    endtask

    task automatic check_counters(int unsigned baseline[NUM_COUNTERS]);
      int unsigned after[NUM_COUNTERS];
      read_counters(after);
      if (after[CNT_TX_FRAMES] - baseline[CNT_TX_FRAMES] != tx_count_since)
        error($sformatf("TX_FRAMES counted %0d, %0d seen on the lane", after[CNT_TX_FRAMES] -
                        baseline[CNT_TX_FRAMES], tx_count_since));
      if (after[CNT_RX_FRAMES] - baseline[CNT_RX_FRAMES] != rx_count_since)
        error($sformatf("RX_FRAMES counted %0d, %0d sent", after[CNT_RX_FRAMES] - baseline[CNT_RX_FRAMES],
                        rx_count_since));
      for (int i = 0; i < NUM_RX_DROPS; i++)
        if (after[CNT_RX_DROP_BASE+i] - baseline[CNT_RX_DROP_BASE+i] != rx_drop_expect[i])
          error($sformatf("receive drop counter %s counted %0d, expected %0d", rx_drop_name(i),
                          after[CNT_RX_DROP_BASE+i] - baseline[CNT_RX_DROP_BASE+i], rx_drop_expect[i]));
      begin
        int unsigned dropped;
        dropped = 0;
        for (int i = 0; i < 4; i++) begin
          int unsigned delta;
          delta = after[CNT_ORDER_DROP_BASE+i] - baseline[CNT_ORDER_DROP_BASE+i];
          dropped += delta;
          if (delta < order_drop_expect[i] || (order_drop_any == 0 && delta != order_drop_expect[i]))
            error($sformatf("order drop counter %s counted %0d, expected %0d", order_drop_name(i),
                            delta, order_drop_expect[i]));
        end
        if (dropped != order_drop_expect[0] + order_drop_expect[1] + order_drop_expect[2] +
            order_drop_expect[3] + order_drop_any)
          error($sformatf("order drop counters add up to %0d", dropped));
      end
    endtask

    int unsigned tx_count_since;
    int unsigned rx_count_since;
    int unsigned tx_count_base;
    int unsigned rx_count_base;

    task automatic snapshot_counters(output int unsigned values[NUM_COUNTERS]);
      read_counters(values);
      tx_count_base = tx.count - tx.aborted;
      rx_count_base = rx.frames;
      foreach (rx_drop_expect[i]) rx_drop_expect[i] = 0;
      foreach (order_drop_expect[i]) order_drop_expect[i] = 0;
      order_drop_any = 0;
    endtask

    task automatic close_counters(int unsigned baseline[NUM_COUNTERS]);
      tx_count_since = tx.count - tx.aborted - tx_count_base;
      rx_count_since = rx.frames - rx_count_base;
      check_counters(baseline);
    endtask

    // Forget everything the engine held before a reset
    function void reset_model();
      yl_rx_item item;
      yl_rx_beat beat;
      yl_event   event_item;
      foreach (sessions[i]) begin
        toe_session s;
        s = sessions[i];
        s.state = TCP_CLOSED;
        s.events.delete();
        s.segments.delete();
        s.next_unsent = 0;
        s.expect_rst = 0;
        s.owed.delete();
        s.ack_credit = 0;
        s.peer_state = PEER_LISTEN;
        s.peer_outbox.delete();
        s.peer_received.delete();
        s.ack_due = -1;
        s.queued_bytes = 0;
      end
      expected_payload.delete();
      group.delete();
      rx_in_transit = 0;
      while (rx.pending.try_get(item)) ;
      while (payload.beats.try_get(beat)) ;
      while (event_sink.events.try_get(event_item)) ;
      rx.lanes.delete();
      rx.on_wire.delete();
      rx.last_term = -1;
      rx.deficit = 0;
      strat.waiting.delete();
      last_tx_end = -1;
    endfunction

    // End of test

    function void final_checks();
      foreach (sessions[i]) begin
        toe_session s;
        bytes_t     expected;
        s = sessions[i];
        foreach (s.segments[k]) foreach (s.segments[k].data[b]) expected.push_back(s.segments[k].data[b]);
        if (s.peer_received.size() > expected.size()) begin
          error($sformatf("session %0d: the peer took %0d bytes, %0d were committed", i,
                          s.peer_received.size(), expected.size()));
        end else begin
          foreach (s.peer_received[b]) begin
            if (s.peer_received[b] != expected[b]) begin
              error($sformatf("session %0d: byte %0d of the peer's stream differs from the committed orders",
                              i, b));
              break;
            end
          end
        end
        if (s.rtx_events > s.rtx_allowance + 1)
          error($sformatf("session %0d: %0d RETRANSMIT events for %0d retransmission episodes", i,
                          s.rtx_events, s.rtx_allowance));
        if (s.rtx_allowance != 0 && s.rtx_events == 0)
          error($sformatf("session %0d: retransmissions without a RETRANSMIT event", i));
      end
      foreach (tx.errors[i]) error({"25GMII transmit: ", tx.errors[i]});
      foreach (disarm_expects[i])
        error($sformatf("no strat_disarm_o for the %s of session %0d", disarm_expects[i].cause,
                        disarm_expects[i].session));
      foreach (strat.errors[i]) error({"strategy port: ", strat.errors[i]});
    endfunction

    function void finish(string test);
      final_checks();
      tx_pcap.close();
      rx_pcap.close();
      $fclose(rx_notes);
      $fclose(tx_abort_notes);
      foreach (measure_count[name])
        $display("measure %s min %0d max %0d count %0d", name, measure_min[name], measure_max[name],
                 measure_count[name]);
      foreach (cover_hits[name]) $display("  cover %-40s %0d", name, cover_hits[name]);
      note($sformatf("%s: %0d frames sent, %0d received, %0d m_rx segments (%0d bytes), %0d pure ACKs",
                     test, tx.count, rx.frames, payload_groups, payload_bytes, pure_acks_total));
      if (error_count != 0) begin
        string shown[$];
        $display("%0d errors, distinct ones:", error_count);
        foreach (errors[i]) begin
          string key;

          // Group messages that differ only in their numbers
          key = "";
          for (int c = 0; c < errors[i].len() && key.len() < 40; c++)
            if (!(errors[i][c] inside {["0":"9"]})) key = {key, string'(errors[i][c])};
          if (shown.size() < 12 && !(key inside {shown})) begin
            shown.push_back(key);
            $display("  %s", errors[i]);
          end
        end
        $display("TEST FAILED: %s: %0d errors, first: %s", test, error_count, errors[0]);
        $fatal(1, "TEST FAILED");
      end
      $display("TEST PASSED");
      $finish;
    endfunction
  endclass
endpackage
