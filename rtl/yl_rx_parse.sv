// Receive frame parser

`include "yl_assert.svh"

module yl_rx_parse
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the local MAC address is used here
    input  global_cfg_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tuple_cfg_t                     sess_cfg_i      [NumSessions],
    input  logic        [ NumSessions-1:0] match_en_i,
    input  logic                           rx_valid_i,
    input  rx_word_t                       rx_word_i,
    output rx_hint_t                       rx_hint_o,
    output logic                           rx_hdr_valid_o,
    output rx_event_t                      rx_hdr_o,
    output logic                           rx_evt_valid_o,
    output rx_event_t                      rx_evt_o,
    output logic                           pay_valid_o,
    output rx_pay_t                        pay_o,
    input  len_t                           egr_room_i,
    output logic                           egr_resv_valid_o,
    output len_t                           egr_resv_len_o,
    output logic                           rx_frame_o,
    output logic        [NUM_RX_DROPS-1:0] rx_drop_o
);

  localparam int unsigned WordIdxW = 8;
  localparam int unsigned OffW = 17;
  localparam int unsigned OptLenW = 6;
  localparam int unsigned EvtDepth = 16;
  localparam int unsigned EvtPtrW = $clog2(EvtDepth);
  localparam int unsigned EvtCountW = $clog2(EvtDepth + 1);

  localparam logic [OffW-1:0] L2Plain = OffW'(14);
  localparam logic [OffW-1:0] L2Tagged = OffW'(18);
  localparam logic [3:0] MinIhl = 4'd5;
  localparam logic [3:0] MinDataOffset = 4'd5;
  localparam logic [3:0] IpVersion4 = 4'd4;
  localparam logic [LEN_W-1:0] TcpHeaderBytes = LEN_W'(20);
  localparam int unsigned TcpKeptBytes = 11;

  // Masks of the pseudo-header bytes (total length, protocol, addresses) in words 2 to 4
  localparam logic [7:0] PseudoPlainW2 = 8'b1000_0011;
  localparam logic [7:0] PseudoPlainW3 = 8'b1111_1100;
  localparam logic [7:0] PseudoPlainW4 = 8'b0000_0011;
  localparam logic [7:0] PseudoTaggedW2 = 8'b0011_0000;
  localparam logic [7:0] PseudoTaggedW3 = 8'b1100_1000;
  localparam logic [7:0] PseudoTaggedW4 = 8'b0011_1111;

  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef logic [OffW-1:0] offset_t;

  // TCP header byte held in each capture register, bytes 4 to 15 without the data offset
  function automatic int unsigned kept_byte(int unsigned index);
    return (index < 8) ? index + 4 : index + 5;
  endfunction

  // Big-endian 16-bit field starting at a lane
  function automatic logic [15:0] be16(logic [63:0] data, int unsigned lane);
    return {data[8*lane+:8], data[8*(lane+1)+:8]};
  endfunction

  // Lanes of word w at or beyond a byte offset
  function automatic logic [7:0] lanes_from(word_idx_t w, offset_t bound);
    logic [OffW-4:0] bound_word;
    bound_word = bound[OffW-1:3];
    if ((OffW - 3)'(w) > bound_word) begin
      return 8'hFF;
    end else if ((OffW - 3)'(w) == bound_word) begin
      return 8'hFF << bound[2:0];
    end
    return 8'h00;
  endfunction

  // Masked 16-bit pair of a word
  function automatic csum_t pair_value(logic [63:0] data, logic [7:0] mask, int unsigned pair);
    logic [7:0] hi;
    logic [7:0] lo;
    hi = mask[2*pair] ? data[16*pair+:8] : 8'h00;
    lo = mask[2*pair+1] ? data[16*pair+8+:8] : 8'h00;
    return {hi, lo};
  endfunction

  // Carry-save step modulo 0xFFFF, the carry wraps from bit 15 to bit 0
  function automatic logic [31:0] csa3(csum_t a, csum_t b, csum_t c);
    csum_t sum;
    csum_t carry;
    sum   = a ^ b ^ c;
    carry = (a & b) | (a & c) | (b & c);
    return {carry[14:0], carry[15], sum};
  endfunction

  function automatic logic csum_is_zero(csum_t sum);
    return (sum == 16'hFFFF) || (sum == 16'h0000);
  endfunction

  // Input word
  logic                             acc;
  logic                             sof;
  logic                             eof;
  logic                             single_word;
  word_idx_t                        widx;
  logic      [                63:0] data;
  logic                             in_frame_q;
  word_idx_t                        widx_q;

  // Ethernet and IPv4 fields
  logic                             tag_now;
  logic                             mac_ok_q;
  logic                             vlan_q;
  logic                             etype_ok_q;
  logic      [                 7:0] ver_ihl_q;
  logic                             ihl_seen_q;
  logic      [                15:0] total_len_q;
  logic                             frag_q;
  logic      [                 7:0] proto_q;
  offset_t                          l2_off;
  logic      [                 3:0] ihl;

  // Offsets derived from the header
  offset_t                          t_q;
  logic                             t_valid_q;
  offset_t                          pend_q;
  offset_t                          pend_fcs_q;
  word_idx_t                        pend_last_w_q;
  len_t                             tcp_len_q;
  logic                             ip_len_ok_q;
  logic                             tcp_len_ok_q;
  logic      [            OffW-4:0] t_word;
  logic                             t_phase;
  logic                             tcp_region;
  word_idx_t                        rel;

  // TCP header
  logic      [                 7:0] tcp_hdr_q       [    TcpKeptBytes];
  logic      [                 7:0] tcp_hdr_d       [    TcpKeptBytes];
  logic                             ports_word;
  logic                             do_word;
  logic      [                 3:0] do_in;
  logic                             syn_in;
  logic                             lookup_q;
  logic                             hdr_ready_q;
  offset_t                          p_q;
  len_t                             pay_len_q;
  logic                             do_ok_q;
  logic                             syn_q;
  logic                             opts_q;
  logic      [         OptLenW-1:0] opt_len_q;
  len_t                             pay_len_in;
  logic                             do_borrow;
  logic                             do_ok_in;
  logic                             walk_in;

  // Egress room, sampled at the data offset
  logic      [             LEN_W:0] slack_q;
  logic                             fits_in;
  logic                             fits_q;
  logic                             has_pay_in;
  logic                             has_pay_q;
  logic      [                 2:0] resv_age_q;

  // Match
  logic      [NUM_TUPLE_HALVES-1:0] half_valid;
  logic      [                15:0] half            [NUM_TUPLE_HALVES];
  logic                             qualify;
  logic                             hit;
  session_t                         hit_session;
  logic                             hit_now;
  session_t                         session_now;

  // Decision after the data offset
  logic                             decide;
  logic                             decided_q;
  logic                             evt_go_q;
  logic                             claimed_q;
  logic                             lost_q;
  logic                             struct_ok;
  logic                             go;
  logic                             needs_walk;
  logic                             claim;
  logic                             evt_go;
  logic                             lost;
  logic                             claimed;

  // Option walker
  logic                             walker_busy;
  logic                             walker_done;
  logic                             walker_release;
  logic                             mss_valid;
  logic      [                15:0] mss;
  logic                             wscale_valid;
  logic      [                 3:0] wscale;

  // Checksums
  csum_t                            ip_acc_q;
  csum_t                            tcp_acc_q;
  logic      [                 7:0] ip_pairs;
  logic      [                 7:0] tcp_bytes;
  csum_t                            ip_acc_next;
  csum_t                            tcp_acc_next;
  csum_t                            tcp_final;
  csum_t                            tcp_inject;
  logic                             ip_ok;
  logic                             tcp_csum_ok;

  // Payload
  logic                             pay_started_q;
  logic                             pay_done_q;
  logic      [                47:0] pend_data_q;
  logic      [                 5:0] pend_keep_q;
  logic                             flush_q;
  logic                             flush_shift6_q;
  session_t                         flush_session_q;
  logic                             pay_active;
  logic                             shift6;
  logic      [                 7:0] lo_mask;
  logic      [                 7:0] hi_mask;
  logic      [                 7:0] cur_pay;
  logic      [                 5:0] lo_keep;
  logic      [                 7:0] new_pend;
  logic      [                 7:0] normal_keep;
  logic                             end_here;
  logic                             emit_normal;
  logic                             emit_direct;
  logic                             emit_empty;
  logic                             emit_last;
  logic                             flush_next;
  logic      [                47:0] beat_hi_data;
  logic      [                 5:0] beat_hi_keep;
  logic      [                47:0] beat_lo_data;
  logic      [                 5:0] beat_lo_keep;
  logic      [                63:0] beat_data;
  logic      [                 7:0] beat_keep;

  // Frame end
  offset_t                          frame_end;
  logic                             truncated;
  logic                             frame_ok;
  logic      [    NUM_RX_DROPS-1:0] drop;

  // Header of the frame being received
  rx_event_t                        cur_view;
  logic                             frame_open;
  logic                             early_hdr;
  logic                             early_go_q;
  logic                             cur_go;
  logic                             cur_hdr_want;
  logic                             hdr_sent_q;
  logic                             head_hdr;
  logic                             head_opts_ok;
  logic                             head_hdr_issue;
  logic                             cur_hdr_issue;
  logic                             hdr_issue;
  logic                             q_empty;
  logic                             hdr_open_q;
  rx_event_t                        hdr_out;

  // Event queue
  logic                             new_evt;
  logic                             new_wait;
  rx_event_t                        evt_new;
  rx_event_t                        evt_fifo_q      [        EvtDepth];
  logic      [        EvtDepth-1:0] evt_wait_q;
  logic      [        EvtDepth-1:0] evt_hdr_q;
  logic      [         EvtPtrW-1:0] evt_wr_q;
  logic      [         EvtPtrW-1:0] evt_rd_q;
  logic      [       EvtCountW-1:0] evt_count_q;
  rx_event_t                        evt_head;
  logic                             head_wait;
  logic                             head_ready;
  logic                             direct_ready;
  logic                             head_wants;
  logic                             direct_wants;
  session_t                         next_session;
  logic                             hint_ok;
  logic                             replay;
  rx_hint_t                         match_hint;
  logic                             hint_seen_q;
  session_t                         hint_last_q;
  logic                             evt_push;
  logic                             evt_pop;
  logic                             out_load;
  logic                             out_wait;
  rx_event_t                        out_evt;

  // Qualify the input word
  assign data        = rx_word_i.data;
  assign acc         = rx_valid_i && (rx_word_i.sof || in_frame_q);
  assign sof         = acc && rx_word_i.sof;
  assign eof         = acc && rx_word_i.eof;
  assign single_word = sof && eof;
  assign widx        = rx_word_i.sof ? '0 : widx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      widx_q     <= '0;
    end else if (acc) begin
      in_frame_q <= !rx_word_i.eof;
      widx_q     <= (widx == '1) ? widx : widx + 1'b1;
    end
  end

  // Capture Ethernet and IPv4 fields
  assign tag_now = (widx == word_idx_t'(1)) && (be16(data, 4) == ETHERTYPE_VLAN);
  assign l2_off  = vlan_q ? L2Tagged : L2Plain;
  assign ihl     = ver_ihl_q[3:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_ok_q    <= 1'b0;
      vlan_q      <= 1'b0;
      etype_ok_q  <= 1'b0;
      ver_ihl_q   <= '0;
      ihl_seen_q  <= 1'b0;
      total_len_q <= '0;
      frag_q      <= 1'b0;
      proto_q     <= '0;
    end else if (acc) begin
      if (sof) begin
        mac_ok_q   <= {data[7:0], data[15:8], data[23:16], data[31:24], data[39:32], data[47:40]}
                      == cfg_i.local_mac;
        vlan_q <= 1'b0;
        etype_ok_q <= 1'b0;
        ihl_seen_q <= 1'b0;
      end

      if (widx == word_idx_t'(1)) begin
        vlan_q <= tag_now;
        if (!tag_now) begin
          etype_ok_q <= be16(data, 4) == ETHERTYPE_IPV4;
          ver_ihl_q  <= data[55:48];
          ihl_seen_q <= 1'b1;
        end
      end

      if (widx == word_idx_t'(2)) begin
        if (vlan_q) begin
          etype_ok_q  <= be16(data, 0) == ETHERTYPE_IPV4;
          ver_ihl_q   <= data[23:16];
          ihl_seen_q  <= 1'b1;
          total_len_q <= be16(data, 4);
        end else begin
          total_len_q <= be16(data, 0);
          frag_q      <= data[37] || (be16(data, 4) & 16'h1FFF) != '0;
          proto_q     <= data[63:56];
        end
      end

      if ((widx == word_idx_t'(3)) && vlan_q) begin
        frag_q  <= data[5] || (be16(data, 0) & 16'h1FFF) != '0;
        proto_q <= data[31:24];
      end
    end
  end

  // Derive the segment offsets, one add each
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_q           <= '0;
      t_valid_q     <= 1'b0;
      pend_q        <= '0;
      pend_fcs_q    <= '0;
      pend_last_w_q <= '0;
      tcp_len_q     <= '0;
      ip_len_ok_q   <= 1'b0;
      tcp_len_ok_q  <= 1'b0;
    end else begin
      logic [ LEN_W:0] tcp_len_full;
      logic [OffW-4:0] pend_last_word;
      t_q        <= l2_off + offset_t'({ihl, 2'b00});
      t_valid_q  <= ihl_seen_q && !sof;
      pend_q     <= l2_off + offset_t'(total_len_q);
      pend_fcs_q <= l2_off + offset_t'(4) + offset_t'(total_len_q);
      pend_last_word = (OffW - 3)'((l2_off - offset_t'(1) + offset_t'(total_len_q)) >> 3);
      pend_last_w_q <= (pend_last_word > (OffW - 3)'(word_idx_t'('1))) ? '1
                       : word_idx_t'(pend_last_word);
      tcp_len_full = {1'b0, total_len_q} - (LEN_W + 1)'({ihl, 2'b00});
      tcp_len_q    <= tcp_len_full[LEN_W-1:0];
      ip_len_ok_q  <= !tcp_len_full[LEN_W];
      tcp_len_ok_q <= tcp_len_q >= TcpHeaderBytes;
    end
  end

  // Locate the TCP header
  assign t_word = t_q[OffW-1:3];
  assign t_phase = t_q[2];
  assign tcp_region = t_valid_q && !sof && ((OffW - 3)'(widx) >= t_word);
  assign rel = widx - word_idx_t'(t_word);
  assign ports_word = acc && tcp_region && (rel == word_idx_t'(t_phase));
  assign do_word = acc && tcp_region && (rel == (t_phase ? word_idx_t'(2) : word_idx_t'(1)));
  assign do_in = t_phase ? data[23:20] : data[55:52];
  assign syn_in = t_phase ? data[25] : data[57];
  assign {do_borrow, pay_len_in} = {1'b0, tcp_len_q} - (LEN_W + 1)'({do_in, 2'b00});
  assign do_ok_in = (do_in >= MinDataOffset) && !do_borrow;
  assign walk_in = syn_in && (do_in > MinDataOffset);

  // Take the header bytes of this word
  always_comb begin
    for (int r = 0; r < TcpKeptBytes; r++) begin
      tcp_hdr_d[r] = tcp_hdr_q[r];
      if (acc && tcp_region && !t_phase && (rel == word_idx_t'((kept_byte(r) + 2) / 8))) begin
        tcp_hdr_d[r] = data[8*((kept_byte(r)+2)%8)+:8];
      end
      if (acc && tcp_region && t_phase && (rel == word_idx_t'((kept_byte(r) + 6) / 8))) begin
        tcp_hdr_d[r] = data[8*((kept_byte(r)+6)%8)+:8];
      end
    end
  end

  // Check the payload against the egress room
  // The room is compared as tcp_len - room <= 4 * data offset, so the data offset word needs no
  // add ahead of the compare. The difference is registered from the room one cycle earlier.
  assign fits_in = slack_q[LEN_W] || (slack_q[LEN_W-1:0] <= LEN_W'({do_in, 2'b00}));
  assign has_pay_in = tcp_len_q != LEN_W'({do_in, 2'b00});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slack_q    <= '0;
      resv_age_q <= '0;
    end else begin
      slack_q <= {1'b0, tcp_len_q} - {1'b0, egr_room_i};
      if (egr_resv_valid_o) begin
        resv_age_q <= '0;
      end else if (resv_age_q != '1) begin
        resv_age_q <= resv_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < TcpKeptBytes; r++) begin
        tcp_hdr_q[r] <= '0;
      end
      lookup_q    <= 1'b0;
      hdr_ready_q <= 1'b0;
      p_q         <= '0;
      pay_len_q   <= '0;
      do_ok_q     <= 1'b0;
      syn_q       <= 1'b0;
      opts_q      <= 1'b0;
      opt_len_q   <= '0;
      fits_q      <= 1'b0;
      has_pay_q   <= 1'b0;
    end else begin
      lookup_q <= ports_word;
      for (int r = 0; r < TcpKeptBytes; r++) begin
        tcp_hdr_q[r] <= tcp_hdr_d[r];
      end

      if (sof) begin
        hdr_ready_q <= 1'b0;
      end

      if (do_word) begin
        hdr_ready_q <= 1'b1;
        p_q         <= t_q + offset_t'({do_in, 2'b00});
        pay_len_q   <= pay_len_in;
        do_ok_q     <= do_ok_in;
        syn_q       <= syn_in;
        opts_q      <= do_in > MinDataOffset;
        opt_len_q   <= OptLenW'({do_in, 2'b00} - 6'd20);
        fits_q      <= fits_in;
        has_pay_q   <= has_pay_in && fits_in;
      end
    end
  end

  // Present the tuple halves of this word
  always_comb begin
    half_valid = '0;
    for (int h = 0; h < NUM_TUPLE_HALVES; h++) begin
      half[h] = '0;
    end

    if (acc && (widx == word_idx_t'(3))) begin
      if (vlan_q) begin
        half_valid[HALF_SRC_IP_HI] = 1'b1;
        half[HALF_SRC_IP_HI]       = be16(data, 6);
      end else begin
        half_valid[HALF_SRC_IP_HI] = 1'b1;
        half_valid[HALF_SRC_IP_LO] = 1'b1;
        half_valid[HALF_DST_IP_HI] = 1'b1;
        half[HALF_SRC_IP_HI]       = be16(data, 2);
        half[HALF_SRC_IP_LO]       = be16(data, 4);
        half[HALF_DST_IP_HI]       = be16(data, 6);
      end
    end

    if (acc && (widx == word_idx_t'(4))) begin
      if (vlan_q) begin
        half_valid[HALF_SRC_IP_LO] = 1'b1;
        half_valid[HALF_DST_IP_HI] = 1'b1;
        half_valid[HALF_DST_IP_LO] = 1'b1;
        half[HALF_SRC_IP_LO]       = be16(data, 0);
        half[HALF_DST_IP_HI]       = be16(data, 2);
        half[HALF_DST_IP_LO]       = be16(data, 4);
      end else begin
        half_valid[HALF_DST_IP_LO] = 1'b1;
        half[HALF_DST_IP_LO]       = be16(data, 0);
      end
    end

    if (acc && tcp_region && (rel == word_idx_t'(0))) begin
      half_valid[HALF_SRC_PORT] = 1'b1;
      half[HALF_SRC_PORT]       = t_phase ? be16(data, 6) : be16(data, 2);
      if (!t_phase) begin
        half_valid[HALF_DST_PORT] = 1'b1;
        half[HALF_DST_PORT]       = be16(data, 4);
      end
    end

    if (acc && tcp_region && t_phase && (rel == word_idx_t'(1))) begin
      half_valid[HALF_DST_PORT] = 1'b1;
      half[HALF_DST_PORT]       = be16(data, 0);
    end
  end

  // Match the 4-tuple in the word after the ports
  assign qualify = mac_ok_q && etype_ok_q && (ver_ihl_q[7:4] == IpVersion4) && (ihl >= MinIhl)
                && !frag_q && (proto_q == IP_PROTO_TCP);

  yl_rx_match #(
      .NumSessions(NumSessions)
  ) u_match (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sess_cfg_i   (sess_cfg_i),
      .match_en_i   (match_en_i),
      .half_valid_i (half_valid),
      .half_i       (half),
      .lookup_i     (lookup_q),
      .qualify_i    (qualify),
      .hit_o        (hit),
      .session_o    (hit_session),
      .hit_now_o    (hit_now),
      .session_now_o(session_now),
      .hint_o       (match_hint)
  );

  // Decide on the first word after the data offset
  assign decide     = acc && !sof && hdr_ready_q && !decided_q;
  assign struct_ok  = qualify && ip_len_ok_q && tcp_len_ok_q && do_ok_q;
  assign go         = struct_ok && hit;
  assign needs_walk = syn_q && opts_q;
  assign claim      = decide && go && needs_walk && !walker_busy;
  assign evt_go     = decided_q ? evt_go_q : (decide && go && !(needs_walk && walker_busy));
  assign lost       = decided_q ? lost_q : (decide && go && needs_walk && walker_busy);
  assign claimed    = claimed_q || claim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= 1'b0;
      evt_go_q  <= 1'b0;
      claimed_q <= 1'b0;
      lost_q    <= 1'b0;
    end else if (sof) begin
      decided_q <= 1'b0;
      evt_go_q  <= 1'b0;
      claimed_q <= 1'b0;
      lost_q    <= 1'b0;
    end else if (decide) begin
      decided_q <= 1'b1;
      evt_go_q  <= evt_go;
      claimed_q <= claim;
      lost_q    <= lost;
    end
  end

  // Reserve egress room for the payload once the event is certain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      egr_resv_valid_o <= 1'b0;
      egr_resv_len_o   <= '0;
    end else begin
      egr_resv_valid_o <= decide && evt_go && has_pay_q;
      if (decide) begin
        egr_resv_len_o <= pay_len_q;
      end
    end
  end

  yl_rx_options u_options (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .claim_i       (claim),
      .phase_i       (t_phase),
      .opt_len_i     (opt_len_q),
      .word_valid_i  (acc && !sof),
      .word_i        (data),
      .rel_i         (rel),
      .frame_end_i   (eof),
      .release_i     (walker_release),
      .busy_o        (walker_busy),
      .done_o        (walker_done),
      .mss_valid_o   (mss_valid),
      .mss_o         (mss),
      .wscale_valid_o(wscale_valid),
      .wscale_o      (wscale)
  );

  // Select the checksum bytes of this word
  always_comb begin
    ip_pairs  = '0;
    tcp_bytes = '0;
    unique case (widx)
      word_idx_t'(0): begin
        ip_pairs  = '0;
        tcp_bytes = '0;
      end
      word_idx_t'(1): begin
        ip_pairs  = tag_now ? 8'h00 : 8'hC0;
        tcp_bytes = '0;
      end
      word_idx_t'(2): begin
        ip_pairs  = vlan_q ? 8'hFC : 8'hFF;
        tcp_bytes = vlan_q ? PseudoTaggedW2 : PseudoPlainW2;
      end
      word_idx_t'(3): begin
        ip_pairs  = 8'hFF;
        tcp_bytes = vlan_q ? PseudoTaggedW3 : PseudoPlainW3;
      end
      default: begin
        ip_pairs  = ~lanes_from(widx, t_q);
        tcp_bytes = lanes_from(widx, t_q) & ~lanes_from(widx, pend_q);
        if (widx == word_idx_t'(4)) begin
          tcp_bytes = tcp_bytes | (vlan_q ? PseudoTaggedW4 : PseudoPlainW4);
        end
      end
    endcase
  end

  // Fold the word into the running sums
  assign tcp_inject = (widx == word_idx_t'(4)) ? ~csum_t'({ihl, 2'b00}) : 16'h0000;

  always_comb begin
    logic [31:0] s1;
    logic [31:0] s2;
    logic [31:0] s3;
    logic [31:0] s4;
    s1           = csa3(ip_acc_q, pair_value(data, ip_pairs, 0), pair_value(data, ip_pairs, 1));
    s2           = csa3(pair_value(data, ip_pairs, 2), pair_value(data, ip_pairs, 3), s1[31:16]);
    s3           = csa3(s1[15:0], s2[15:0], s2[31:16]);
    ip_acc_next  = csum_add(s3[15:0], s3[31:16]);

    s1           = csa3(tcp_acc_q, pair_value(data, tcp_bytes, 0), pair_value(data, tcp_bytes, 1));
    s2           = csa3(pair_value(data, tcp_bytes, 2), pair_value(data, tcp_bytes, 3), tcp_inject);
    s3           = csa3(s1[15:0], s1[31:16], s2[15:0]);
    s4           = csa3(s3[15:0], s3[31:16], s2[31:16]);
    tcp_acc_next = csum_add(s4[15:0], s4[31:16]);

    // The last word only holds segment bytes in its first two pairs
    s1           = csa3(tcp_acc_q, pair_value(data, tcp_bytes, 0), pair_value(data, tcp_bytes, 1));
    tcp_final    = csum_add(s1[15:0], s1[31:16]);
  end

  assign ip_ok       = csum_is_zero(ip_acc_q);
  assign tcp_csum_ok = csum_is_zero(tcp_final);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ip_acc_q  <= '0;
      tcp_acc_q <= '0;
    end else if (acc) begin
      ip_acc_q  <= sof ? '0 : ip_acc_next;
      tcp_acc_q <= sof ? '0 : tcp_acc_next;
    end
  end

  // Realign the payload to lane 0
  assign pay_active = acc && !sof && evt_go && has_pay_q && !pay_done_q;
  assign shift6 = p_q[2];
  assign lo_mask = shift6 ? 8'h3F : 8'h03;
  assign hi_mask = ~lo_mask;
  assign cur_pay = lanes_from(
      widx, p_q
  ) & ~lanes_from(
      widx, pend_q
  ) & (rx_word_i.eof ? rx_word_i.keep : 8'hFF);
  assign lo_keep = cur_pay[5:0] & lo_mask[5:0];
  assign new_pend = cur_pay & hi_mask;
  assign normal_keep = shift6 ? {lo_keep, pend_keep_q[5:4]} : {lo_keep[1:0], pend_keep_q};
  assign end_here = rx_word_i.eof || (widx >= pend_last_w_q);

  always_comb begin
    emit_normal = pay_active && (normal_keep != '0);
    emit_direct = pay_active && end_here && (normal_keep == '0) && (new_pend != '0);
    emit_empty  = pay_active && end_here && !pay_started_q && (normal_keep == '0)
               && (new_pend == '0);
    flush_next = emit_normal && end_here && (new_pend != '0);
    emit_last = pay_active && end_here && !flush_next;

    // Lanes 2 to 7 of the older word and lanes 0 to 5 of the newer one
    beat_hi_data = pend_data_q;
    beat_hi_keep = pend_keep_q;
    beat_lo_data = data[47:0];
    beat_lo_keep = lo_keep;
    if (flush_q) begin
      beat_lo_data = '0;
      beat_lo_keep = '0;
    end else if (emit_direct) begin
      beat_hi_data = data[63:16];
      beat_hi_keep = new_pend[7:2];
      beat_lo_data = '0;
      beat_lo_keep = '0;
    end

    if (flush_q ? flush_shift6_q : shift6) begin
      beat_data = {beat_lo_data, beat_hi_data[47:32]};
      beat_keep = {beat_lo_keep, beat_hi_keep[5:4]};
    end else begin
      beat_data = {beat_lo_data[15:0], beat_hi_data};
      beat_keep = {beat_lo_keep[1:0], beat_hi_keep};
    end

    // A reserved segment cut short ahead of its payload still ends with one byte
    if (emit_empty) begin
      beat_data = '0;
      beat_keep = 8'h01;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_started_q   <= 1'b0;
      pay_done_q      <= 1'b0;
      pend_data_q     <= '0;
      pend_keep_q     <= '0;
      flush_q         <= 1'b0;
      flush_shift6_q  <= 1'b0;
      flush_session_q <= '0;
      pay_valid_o     <= 1'b0;
      pay_o           <= '0;
    end else begin
      flush_q     <= flush_next;
      pay_valid_o <= flush_q || emit_normal || emit_direct || emit_empty;
      if (flush_q) begin
        pay_o <= '{
            session: flush_session_q,
            first: 1'b0,
            last: 1'b1,
            keep: beat_keep,
            data: beat_data
        };
      end else if (emit_normal || emit_direct || emit_empty) begin
        pay_o <= '{
            session: hit_session,
            first: !pay_started_q,
            last: emit_last,
            keep: beat_keep,
            data: beat_data
        };
      end

      if (flush_next) begin
        flush_shift6_q  <= shift6;
        flush_session_q <= hit_session;
      end

      if (sof) begin
        pay_started_q <= 1'b0;
        pay_done_q    <= 1'b0;
        pend_keep_q   <= '0;
      end else if (pay_active) begin
        pend_data_q <= data[63:16];
        pend_keep_q <= new_pend[7:2];
        if (emit_normal || emit_direct || emit_empty) begin
          pay_started_q <= 1'b1;
        end
        if (end_here) begin
          pay_done_q <= 1'b1;
        end
      end
    end
  end

  // Close the frame
  always_comb begin
    offset_t count;
    count = '0;
    for (int i = 0; i < 8; i++) begin
      if (rx_word_i.keep[i]) begin
        count = offset_t'(i + 1);
      end
    end
    frame_end = offset_t'({widx, 3'b000}) + count;
  end

  assign truncated = pend_fcs_q > frame_end;
  assign frame_ok = !(rx_word_i.fcs_bad || rx_word_i.error || rx_word_i.runt || rx_word_i.too_long);

  // Pick one drop reason, first match wins
  always_comb begin
    drop = '0;
    if (rx_word_i.error) begin
      drop[RXDROP_ERROR] = 1'b1;
    end else if (rx_word_i.runt) begin
      drop[RXDROP_RUNT] = 1'b1;
    end else if (rx_word_i.too_long) begin
      drop[RXDROP_LONG] = 1'b1;
    end else if (rx_word_i.fcs_bad) begin
      drop[RXDROP_FCS] = 1'b1;
    end else if (single_word) begin
      drop[RXDROP_MALFORM] = 1'b1;
    end else if (!mac_ok_q) begin
      drop[RXDROP_MAC] = 1'b1;
    end else if (!etype_ok_q || (ver_ihl_q[7:4] != IpVersion4)) begin
      drop[RXDROP_NOT_IPV4] = 1'b1;
    end else if ((ihl < MinIhl) || !ip_len_ok_q || truncated) begin
      drop[RXDROP_MALFORM] = 1'b1;
    end else if (frag_q) begin
      drop[RXDROP_FRAGMENT] = 1'b1;
    end else if (proto_q != IP_PROTO_TCP) begin
      drop[RXDROP_NOT_TCP] = 1'b1;
    end else if (!tcp_len_ok_q || !(decided_q || decide) || !do_ok_q) begin
      drop[RXDROP_MALFORM] = 1'b1;
    end else if (!ip_ok) begin
      drop[RXDROP_IP_CSUM] = 1'b1;
    end else if (!hit) begin
      drop[RXDROP_NO_MATCH] = 1'b1;
    end else if (lost) begin
      drop[RXDROP_MALFORM] = 1'b1;
    end else if (!tcp_csum_ok) begin
      drop[RXDROP_TCP_CSUM] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_frame_o <= 1'b0;
      rx_drop_o  <= '0;
    end else begin
      rx_frame_o <= eof;
      rx_drop_o  <= eof ? drop : '0;
    end
  end

  // View the header of the frame being received
  always_comb begin
    cur_view             = '0;
    cur_view.session     = session_now;
    cur_view.egress_ok   = do_word ? fits_in : fits_q;
    cur_view.has_payload = do_word ? (has_pay_in && fits_in) : has_pay_q;
    cur_view.seq         = {tcp_hdr_d[0], tcp_hdr_d[1], tcp_hdr_d[2], tcp_hdr_d[3]};
    cur_view.ack         = {tcp_hdr_d[4], tcp_hdr_d[5], tcp_hdr_d[6], tcp_hdr_d[7]};
    cur_view.flags       = tcp_hdr_d[8];
    cur_view.wnd         = {tcp_hdr_d[9], tcp_hdr_d[10]};
    cur_view.payload_len = do_word ? pay_len_in : pay_len_q;
  end

  // Form the event
  assign new_evt  = eof && !single_word && evt_go;
  assign new_wait = claimed;

  always_comb begin
    evt_new          = cur_view;
    evt_new.frame_ok = frame_ok;
    evt_new.ip_ok    = ip_ok;
    evt_new.tcp_ok   = tcp_csum_ok && !truncated;
  end

  // Decide the header ahead of the event
  // With the TCP header in lane 6, the word after the data offset can be the last word, so the
  // event of a frame without SYN options is predicted from the data offset word. It uses the
  // same terms that the decision registers one word later, and an assertion compares the two.
  assign early_hdr = do_word && t_phase && !eof && qualify && hit_now && ip_len_ok_q
                  && tcp_len_ok_q && do_ok_in && !walk_in;
  assign frame_open = (acc && !sof) || in_frame_q;
  assign cur_go = early_hdr || (decided_q ? evt_go_q : (decide && evt_go));
  assign cur_hdr_want = frame_open && !hdr_sent_q && cur_go && (!claimed || walker_done);

  assign q_empty = evt_count_q == '0;
  assign evt_head = evt_fifo_q[evt_rd_q];
  assign head_wait = evt_wait_q[evt_rd_q];
  assign head_hdr = evt_hdr_q[evt_rd_q];
  assign head_opts_ok = !head_wait || walker_done;

  // Only the oldest pending event may send its header, after the event ahead of it has left
  assign head_hdr_issue = !q_empty && !head_hdr && head_opts_ok;
  assign cur_hdr_issue = q_empty && cur_hdr_want;
  assign hdr_issue = head_hdr_issue || cur_hdr_issue;

  always_comb begin
    hdr_out = head_hdr_issue ? evt_head : cur_view;
    if (head_hdr_issue ? head_wait : claimed) begin
      hdr_out.mss_valid    = mss_valid;
      hdr_out.mss          = mss;
      hdr_out.wscale_valid = wscale_valid;
      hdr_out.wscale       = wscale;
    end
    hdr_out.frame_ok = 1'b0;
    hdr_out.ip_ok    = 1'b0;
    hdr_out.tcp_ok   = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_sent_q     <= 1'b0;
      early_go_q     <= 1'b0;
      rx_hdr_valid_o <= 1'b0;
      rx_hdr_o       <= '0;
    end else begin
      if (sof) begin
        hdr_sent_q <= 1'b0;
        early_go_q <= 1'b0;
      end else begin
        if (cur_hdr_issue) begin
          hdr_sent_q <= 1'b1;
        end
        if (early_hdr) begin
          early_go_q <= 1'b1;
        end
      end
      rx_hdr_valid_o <= hdr_issue;
      if (hdr_issue) begin
        rx_hdr_o <= hdr_out;
      end
    end
  end

  // Send an event only after its header, and after a hint for its own session
  // A queued event can find a later frame's hint in front of it, so its hint is repeated first.
  assign head_wants     = !q_empty && head_hdr && head_opts_ok;
  assign direct_wants   = q_empty && new_evt && hdr_sent_q && (!new_wait || walker_done);

  assign next_session   = !q_empty ? evt_head.session : evt_new.session;
  assign hint_ok        = hint_seen_q && (hint_last_q == next_session);
  assign replay         = (head_wants || direct_wants || head_hdr_issue) && !hint_ok;
  assign head_ready     = head_wants && hint_ok;
  assign direct_ready   = direct_wants && hint_ok;
  assign evt_pop        = head_ready;
  assign evt_push       = new_evt && !direct_ready;
  assign out_load       = head_ready || direct_ready;
  assign out_wait       = head_ready ? head_wait : new_wait;
  assign walker_release = out_load && out_wait;

  always_comb begin
    out_evt = head_ready ? evt_head : evt_new;
    if (out_wait) begin
      out_evt.mss_valid    = mss_valid;
      out_evt.mss          = mss;
      out_evt.wscale_valid = wscale_valid;
      out_evt.wscale       = wscale;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_push) begin
      evt_fifo_q[evt_wr_q] <= evt_new;
      evt_wait_q[evt_wr_q] <= new_wait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_hdr_q      <= '0;
      evt_wr_q       <= '0;
      evt_rd_q       <= '0;
      evt_count_q    <= '0;
      rx_evt_valid_o <= 1'b0;
      rx_evt_o       <= '0;
    end else begin
      if (evt_push) begin
        evt_hdr_q[evt_wr_q] <= hdr_sent_q || cur_hdr_issue;
        evt_wr_q            <= evt_wr_q + 1'b1;
      end
      if (head_hdr_issue) begin
        evt_hdr_q[evt_rd_q] <= 1'b1;
      end
      if (evt_pop) begin
        evt_rd_q <= evt_rd_q + 1'b1;
      end
      evt_count_q    <= evt_count_q + EvtCountW'(evt_push) - EvtCountW'(evt_pop);
      rx_evt_valid_o <= out_load;
      if (out_load) begin
        rx_evt_o <= out_evt;
      end
    end
  end

  // Drive the hint, a repeat takes the slot of a new one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_hint_o   <= '0;
      hint_seen_q <= 1'b0;
      hint_last_q <= '0;
    end else begin
      rx_hint_o <= replay ? '{valid: 1'b1, session: next_session} : match_hint;
      if (replay || match_hint.valid) begin
        hint_seen_q <= 1'b1;
        hint_last_q <= replay ? next_session : match_hint.session;
      end
    end
  end

  // Track the open header for the checks below
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_open_q <= 1'b0;
    end else if (rx_hdr_valid_o) begin
      hdr_open_q <= 1'b1;
    end else if (rx_evt_valid_o) begin
      hdr_open_q <= 1'b0;
    end
  end

  `YL_ASSERT(a_sof_outside_frame, rx_valid_i && rx_word_i.sof |-> !in_frame_q, clk_i, rst_ni)
  `YL_ASSERT(
      a_eof_keep_contiguous,
      rx_valid_i && rx_word_i.eof |-> rx_word_i.keep != '0 && ((rx_word_i.keep & (rx_word_i.keep + 8'd1)) == '0),
      clk_i, rst_ni)
  `YL_ASSERT(a_evt_fifo_room, evt_push |-> (evt_count_q < EvtCountW'(EvtDepth)) || evt_pop, clk_i,
             rst_ni)
  `YL_ASSERT(a_one_drop, $onehot0(rx_drop_o), clk_i, rst_ni)
  `YL_ASSERT(a_event_after_hint, out_load |-> hint_seen_q && (hint_last_q == out_evt.session),
             clk_i, rst_ni)
  `YL_ASSERT(a_drop_has_frame, (rx_drop_o != '0) |-> rx_frame_o, clk_i, rst_ni)
  `YL_ASSERT(a_pay_keep_contiguous,
             pay_valid_o |-> pay_o.keep != '0 && ((pay_o.keep & (pay_o.keep + 8'd1)) == '0), clk_i,
             rst_ni)
  `YL_ASSERT(a_pay_middle_full, pay_valid_o && !pay_o.last |-> pay_o.keep == 8'hFF, clk_i, rst_ni)
  `YL_ASSERT(a_flush_alone, flush_q |-> !(emit_normal || emit_direct), clk_i, rst_ni)
  `YL_ASSERT(a_claim_decides, claim |-> decide, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_evt_valid_known, rx_evt_valid_o, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_pay_valid_known, pay_valid_o, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_drop_known, rx_drop_o, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_hdr_valid_known, {rx_hdr_valid_o, egr_resv_valid_o}, clk_i, rst_ni)
  `YL_ASSERT(a_hdr_then_event, rx_evt_valid_o |-> hdr_open_q && !rx_hdr_valid_o, clk_i, rst_ni)
  `YL_ASSERT(a_one_open_header, rx_hdr_valid_o |-> !hdr_open_q, clk_i, rst_ni)
  `YL_ASSERT(a_early_predicts, decide && t_phase && !needs_walk |-> early_go_q == evt_go, clk_i,
             rst_ni)
  `YL_ASSERT(a_payload_reported,
             new_evt |-> has_pay_q == (pay_started_q || emit_normal || emit_direct || emit_empty),
             clk_i, rst_ni)
  `YL_ASSERT(a_room_current, do_word |-> !egr_resv_valid_o && (resv_age_q >= 3'd2), clk_i, rst_ni)

endmodule
