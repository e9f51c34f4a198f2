// Frame word builder

`include "yl_assert.svh"

module yl_spec_build
  import yl_pkg::*;
  import yl_spec_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS,
    localparam int unsigned RowW = 256,
    localparam int unsigned RowAddrW = SESSION_W + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic     [           15:0] rcv_wnd_i,
    input  logic     [            3:0] rcv_wscale_i,
    input  logic     [           15:0] mss_i               [NumSessions],
    input  seq_t                       rcv_nxt_i           [NumSessions],
    input  logic     [NumSessions-1:0] vlan_i,
    input  spec_sched_t                spec_i,
    input  logic                       prep_valid_i,
    input  tx_desc_t                   prep_desc_i,
    input  logic                       prep_withdraw_i,
    output logic                       prep_ready_o,
    output logic                       prep_done_o,
    output seq_t                       frame_ack_o,
    output logic                       tpl_rd_req_o,
    output logic     [   RowAddrW-1:0] tpl_rd_addr_o,
    input  logic     [       RowW-1:0] tpl_rd_data_i,
    input  logic                       tx_start_i,
    input  logic                       tx_start_spec_i,
    output logic                       tx_word_valid_o,
    output tx_word_t                   tx_word_o,
    output logic                       bank_rd_valid_o,
    output bank_rd_t                   bank_rd_o,
    input  logic                       bank_rd_ready_i,
    input  logic                       bank_rd_data_valid_i,
    input  logic     [LINE_DATA_W-1:0] bank_rd_data_i
);

  localparam int unsigned RingLines = 4;
  localparam int unsigned PreLines = 2;
  localparam int unsigned WordIdxW = 11;
  localparam int unsigned HalfIdxW = 9;
  localparam int unsigned LineCntW = 8;

  function automatic tcp_flags_t frame_flags(tx_class_e cls, ctl_kind_e kind);
    tcp_flags_t flags;
    flags = '0;
    if (cls != CLS_CTRL) begin
      flags.ack = 1'b1;
      flags.psh = 1'b1;
    end else begin
      unique case (kind)
        CTL_SYN: flags.syn = 1'b1;
        CTL_FIN: begin
          flags.fin = 1'b1;
          flags.ack = 1'b1;
        end
        CTL_RST: begin
          flags.rst = 1'b1;
          flags.ack = 1'b1;
        end
        CTL_RST_ANSWER: flags.rst = 1'b1;
        default: flags.ack = 1'b1;
      endcase
    end
    return flags;
  endfunction

  // Accept a descriptor into the prep slot
  logic ready_q;
  logic slot_busy_q;
  logic accept;
  logic start;
  logic prep_syn;
  logic prep_no_ack;
  len_t prep_thl;

  // The speculative frame comes from the staging buffer, so the prep slot keeps its frame
  assign start = tx_start_i && !tx_start_spec_i;

  assign prep_ready_o = ready_q && !slot_busy_q;
  assign accept       = prep_valid_i && prep_ready_o;
  assign prep_syn     = (prep_desc_i.cls == CLS_CTRL) && (prep_desc_i.kind == CTL_SYN);
  assign prep_thl     = len_t'(TCP_HDR_BYTES) + (prep_syn ? len_t'(SYN_OPT_BYTES) : '0);

  // Frames without the ACK flag carry zero in the ACK field
  assign prep_no_ack = prep_syn ||
      ((prep_desc_i.cls == CLS_CTRL) && (prep_desc_i.kind == CTL_RST_ANSWER));

  session_t          p_session_q;
  logic              p_pure_ack_q;
  len_t              p_len_q;
  csum_t             p_sum_q;
  hdr_fields_t       p_fields_q;
  logic              p_vlan_q;
  len_t              p_tcp_len_q;
  len_t              p_pay_end_q;
  logic        [4:0] stage_q;
  logic              hdr_done_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      p_session_q <= prep_desc_i.session;
      p_pure_ack_q <= (prep_desc_i.cls == CLS_CTRL) && (prep_desc_i.kind == CTL_ACK);
      p_len_q <= prep_desc_i.len;
      p_sum_q <= prep_desc_i.sum;
      p_vlan_q <= vlan_i[prep_desc_i.session];
      p_tcp_len_q <= prep_desc_i.len + prep_thl;
      p_pay_end_q <= len_t'(prep_desc_i.seq[3:0]) + prep_desc_i.len;
      p_fields_q.ip_len <= prep_desc_i.len + prep_thl + len_t'(IP_HDR_BYTES);
      p_fields_q.ip_csum <= '0;
      p_fields_q.seq <= prep_desc_i.seq;
      p_fields_q.ack <= prep_no_ack ? '0 : rcv_nxt_i[prep_desc_i.session];
      p_fields_q.flag_word <= {
        prep_syn ? 4'd7 : 4'd5, 4'd0, frame_flags(prep_desc_i.cls, prep_desc_i.kind)
      };
      p_fields_q.wnd <= rcv_wnd_i;
      p_fields_q.syn <= prep_syn;
      p_fields_q.mss <= prep_syn ? mss_i[prep_desc_i.session] : '0;
      p_fields_q.wscale <= prep_syn ? rcv_wscale_i : '0;
    end
  end

  // Fetch the template, high row first for its partial sums
  logic [RowW-1:0] row_high_q;
  logic [RowW-1:0] row_low_q;

  assign tpl_rd_req_o  = accept || stage_q[0];
  assign tpl_rd_addr_o = accept ? {prep_desc_i.session, 1'b1} : {p_session_q, 1'b0};

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) row_high_q <= tpl_rd_data_i;
    if (stage_q[1]) row_low_q <= tpl_rd_data_i;
  end

  // Sum the TCP checksum terms as wide integers, fold at the end
  logic  [17:0] sum_a_q;
  logic  [17:0] sum_b_q;
  logic  [17:0] sum_c_q;
  logic  [16:0] sum_d_q;
  logic  [16:0] ip_sum_q;
  logic  [19:0] sum_abc_q;
  logic  [16:0] sum_dd_q;
  logic  [20:0] sum_all_q;
  logic  [16:0] fold_q;
  csum_t        ip_csum_q;
  csum_t        tcp_csum;
  logic  [15:0] opt_term;
  csum_t        tpl_ip_sum;
  csum_t        tpl_tcp_sum;
  logic  [15:0] ip_folded;
  logic  [15:0] tcp_folded;

  assign tpl_tcp_sum = tpl_rd_data_i[RowW-1-:16];
  assign tpl_ip_sum  = tpl_rd_data_i[RowW-17-:16];
  assign opt_term    = p_fields_q.syn ? 16'h0607 + 16'(p_fields_q.wscale) : '0;
  assign ip_folded   = ip_sum_q[15:0] + 16'(ip_sum_q[16]);
  assign tcp_folded  = fold_q[15:0] + 16'(fold_q[16]);

  // A folded sum of 0xFFFF goes out as 0x0000, never swapped for 0xFFFF
  assign tcp_csum = ~tcp_folded;

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      sum_a_q  <= 18'(p_fields_q.seq[31:16]) + 18'(p_fields_q.seq[15:0])
                + 18'(p_fields_q.ack[31:16]);
      sum_b_q <= 18'(p_fields_q.ack[15:0]) + 18'(p_tcp_len_q) + 18'(p_fields_q.flag_word);
      sum_c_q <= 18'(p_fields_q.wnd) + 18'(p_fields_q.mss) + 18'(opt_term);
      sum_d_q <= 17'(p_sum_q) + 17'(tpl_tcp_sum);
      ip_sum_q <= 17'(p_fields_q.ip_len) + 17'(tpl_ip_sum);
    end
    if (stage_q[1]) begin
      sum_abc_q <= 20'(sum_a_q) + 20'(sum_b_q) + 20'(sum_c_q);
      sum_dd_q  <= sum_d_q;
      ip_csum_q <= ~ip_folded;
    end
    if (stage_q[2]) begin
      sum_all_q <= 21'(sum_abc_q) + 21'(sum_dd_q);
    end
    if (stage_q[3]) begin
      fold_q <= 17'(sum_all_q[15:0]) + 17'(sum_all_q[20:16]);
    end
  end

  // Lay out the header, then drop the TCP checksum into it
  frame_hdr_t  p_hdr_q;
  frame_hdr_t  p_rows;
  hdr_fields_t fields;
  int unsigned p_ip_base;

  assign p_rows    = frame_hdr_t'({row_high_q, row_low_q});
  assign p_ip_base = p_vlan_q ? ETH_HDR_BYTES + VLAN_TAG_BYTES : ETH_HDR_BYTES;

  always_comb begin
    fields         = p_fields_q;
    fields.ip_csum = ip_csum_q;
  end

  always_ff @(posedge clk_i) begin
    foreach (p_hdr_q[w]) begin
      if (stage_q[2]) p_hdr_q[w] <= place_fields(p_rows[w], w, p_ip_base, fields);
      if (stage_q[4]) p_hdr_q[w] <= put16(p_hdr_q[w], w, p_ip_base + OFF_TCP_CSUM, tcp_csum);
    end
  end

  // Frame geometry, registered well ahead of the start
  len_t                p_hdr_len;
  len_t                p_hdr_last;
  logic [         1:0] p_pre_need;
  logic [         2:0] p_pay_lane;
  len_t                g_last_byte_q;
  logic [         7:0] g_last_keep_q;
  logic [WordIdxW-1:0] g_last_k_q;
  logic [WordIdxW-1:0] g_k0_q;
  logic [         7:0] g_pay_mask_q;
  logic [         2:0] g_rotate_q;
  logic [HalfIdxW-1:0] g_half0_q;
  logic [LineCntW-1:0] g_lines_q;

  assign p_hdr_len  = len_t'(PAYLOAD_BYTE) + (p_vlan_q ? len_t'(VLAN_TAG_BYTES) : '0)
                    + (p_fields_q.syn ? len_t'(SYN_OPT_BYTES) : '0);
  assign p_hdr_last = p_hdr_len - len_t'(1);
  assign p_pre_need = (p_len_q == '0) ? 2'd0 : (p_pay_end_q > len_t'(16)) ? 2'd2 : 2'd1;
  assign p_pay_lane = p_vlan_q ? 3'(PAYLOAD_BYTE + VLAN_TAG_BYTES) : 3'(PAYLOAD_BYTE);

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      g_last_byte_q <= p_hdr_last + p_len_q;
      g_k0_q <= WordIdxW'(p_hdr_len >> 3);
      g_pay_mask_q <= 8'hFF << p_hdr_len[2:0];
      g_rotate_q <= p_fields_q.seq[2:0] - p_pay_lane;
      g_lines_q <= (p_len_q == '0) ? '0 : LineCntW'((p_pay_end_q + len_t'(15)) >> 4);

      // Lower half-line of the first payload word, biased by eight so it never goes negative
      g_half0_q <= HalfIdxW'(8) + HalfIdxW'(p_fields_q.seq[3])
                 - HalfIdxW'(p_fields_q.seq[2:0] < p_pay_lane);
    end
    if (stage_q[1]) begin
      g_last_k_q    <= WordIdxW'(g_last_byte_q >> 3);
      g_last_keep_q <= 8'hFF >> (3'd7 - g_last_byte_q[2:0]);
    end
  end

  // Bank read tags
  logic                   rd_pending_q;
  logic                   rd_tag_stream_q;
  logic [            1:0] rd_tag_slot_q;
  logic                   rd_fire;

  // Prefetch the first payload lines
  logic [LINE_DATA_W-1:0] pre_line_q      [PreLines];
  logic [            1:0] pre_req_q;
  logic [            1:0] pre_rx_q;
  logic                   pre_want;

  assign pre_want = slot_busy_q && (pre_req_q < p_pre_need);

  // Drop a frame of the armed session, which would carry a stale sequence after the armed frame.
  // A pure ACK is kept until the frame is committed or the port reserved, because until then it
  // can only start ahead of the armed frame, at the same sequence. Drop a frame the scheduler
  // withdraws as well.
  logic drop_q;
  logic drop_now;
  logic drop_armed;
  logic prepared;

  assign drop_armed = spec_i.armed && (p_session_q == spec_i.session) &&
                      (spec_i.ack_hold || !p_pure_ack_q);
  assign drop_now = slot_busy_q && !start && (drop_armed || prep_withdraw_i);
  assign prepared = hdr_done_q && (pre_rx_q == p_pre_need);

  // Prep slot control, a dropped frame finishes its reads before the slot is freed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      slot_busy_q <= 1'b0;
      stage_q     <= '0;
      hdr_done_q  <= 1'b0;
      drop_q      <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      stage_q <= {stage_q[3:0], accept};
      if (accept) begin
        slot_busy_q <= 1'b1;
        hdr_done_q  <= 1'b0;
        drop_q      <= 1'b0;
      end else if (start || ((drop_q || drop_now) && prepared)) begin
        slot_busy_q <= 1'b0;
        hdr_done_q  <= 1'b0;
        drop_q      <= 1'b0;
      end else begin
        if (stage_q[4]) hdr_done_q <= 1'b1;
        if (drop_now) drop_q <= 1'b1;
      end
    end
  end

  assign prep_done_o = slot_busy_q && prepared && !drop_q && !drop_now;

  logic unused_spec;
  assign unused_spec = ^{spec_i.reserve, spec_i.go, spec_i.seq, spec_i.len, spec_i.sum};

  // Stream state, loaded at the start
  frame_hdr_t                   st_hdr_q;
  logic                         out_valid_q;
  tx_word_t                     out_q;
  logic       [   WordIdxW-1:0] st_k_q;
  logic       [   WordIdxW-1:0] st_last_k_q;
  logic       [            7:0] st_last_keep_q;
  logic       [   WordIdxW-1:0] st_k0_q;
  logic       [            7:0] st_pay_mask_q;
  logic       [            2:0] st_rotate_q;
  logic       [   HalfIdxW-1:0] st_half_q;
  logic       [   LineCntW-1:0] st_lines_q;
  logic       [   LineCntW-1:0] st_req_q;
  logic       [   LineCntW-1:0] st_rx_q;
  logic       [     LINE_W-1:0] st_line_base_q;
  session_t                     st_session_q;
  seq_t                         st_ack_q;
  logic       [LINE_DATA_W-1:0] ring_q         [RingLines];

  // Compute the next word
  logic       [   WordIdxW-1:0] k;
  logic       [           63:0] hdr_word;
  logic       [           63:0] half_low;
  logic       [           63:0] half_high;
  logic       [          127:0] half_pair;
  logic       [           63:0] pay_word;
  logic       [            7:0] pay_lanes;
  logic       [            7:0] keep;
  logic       [           63:0] pay_bits;
  logic       [           63:0] keep_bits;
  logic       [   HalfIdxW-1:0] half_next;
  tx_word_t                     next_word;

  assign k         = st_k_q;
  assign half_next = st_half_q + HalfIdxW'(1);
  assign half_low  = ring_q[st_half_q[2:1]][64*st_half_q[0]+:64];
  assign half_high = ring_q[half_next[2:1]][64*half_next[0]+:64];
  assign half_pair = {half_high, half_low};
  assign pay_word  = half_pair[8*st_rotate_q+:64];
  assign pay_lanes = (k > st_k0_q) ? 8'hFF : (k == st_k0_q) ? st_pay_mask_q : 8'h00;
  assign keep      = (k == st_last_k_q) ? st_last_keep_q : 8'hFF;

  always_comb begin
    hdr_word = '0;
    foreach (st_hdr_q[w]) begin
      if (k == WordIdxW'(w)) hdr_word = st_hdr_q[w];
    end
    for (int i = 0; i < 8; i++) begin
      pay_bits[8*i+:8]  = {8{pay_lanes[i]}};
      keep_bits[8*i+:8] = {8{keep[i]}};
    end
    next_word.last = (k == st_last_k_q);
    next_word.keep = keep;
    next_word.data = ((pay_word & pay_bits) | (hdr_word & ~pay_bits)) & keep_bits;
  end

  // Stream line reads, refill a ring slot once both its halves are consumed
  logic stream_want;

  assign stream_want = out_valid_q && (st_req_q < st_lines_q)
                    && (st_req_q < LineCntW'(st_half_q >> 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
      st_ack_q    <= '0;
    end else begin
      if (start) begin
        out_valid_q <= 1'b1;
        out_q       <= '{last: 1'b0, keep: 8'hFF, data: p_hdr_q[1]};
        st_ack_q    <= p_fields_q.ack;
      end else if (out_valid_q && !out_q.last) begin
        out_q <= next_word;
      end else begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      st_hdr_q       <= p_hdr_q;
      st_k_q         <= WordIdxW'(2);
      st_last_k_q    <= g_last_k_q;
      st_last_keep_q <= g_last_keep_q;
      st_k0_q        <= g_k0_q;
      st_pay_mask_q  <= g_pay_mask_q;
      st_rotate_q    <= g_rotate_q;
      st_half_q      <= g_half0_q;
      st_lines_q     <= g_lines_q;
      st_req_q       <= LineCntW'(p_pre_need);
      st_rx_q        <= LineCntW'(p_pre_need);
      st_line_base_q <= p_fields_q.seq[BANK_OFFSET_W-1:4];
      st_session_q   <= p_session_q;
    end else if (out_valid_q && !out_q.last) begin
      st_k_q <= k + WordIdxW'(1);
      if (k >= st_k0_q) begin
        st_half_q <= half_next;
      end
    end
    if (!start) begin
      if (stream_want && bank_rd_ready_i) begin
        st_req_q <= st_req_q + LineCntW'(1);
      end
      if (bank_rd_data_valid_i && rd_tag_stream_q) begin
        st_rx_q <= st_rx_q + LineCntW'(1);
      end
    end
  end

  // Bank read port, stream first
  assign bank_rd_valid_o = stream_want || pre_want;
  assign rd_fire         = bank_rd_valid_o && bank_rd_ready_i;

  always_comb begin
    bank_rd_o = '0;
    if (stream_want) begin
      bank_rd_o.session = st_session_q;
      bank_rd_o.line    = st_line_base_q + LINE_W'(st_req_q);
    end else begin
      bank_rd_o.session = p_session_q;
      bank_rd_o.line    = p_fields_q.seq[BANK_OFFSET_W-1:4] + LINE_W'(pre_req_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q    <= 1'b0;
      rd_tag_stream_q <= 1'b0;
      rd_tag_slot_q   <= '0;
      pre_req_q       <= '0;
      pre_rx_q        <= '0;
    end else begin
      rd_pending_q <= rd_fire;
      if (rd_fire) begin
        rd_tag_stream_q <= stream_want;
        rd_tag_slot_q   <= stream_want ? st_req_q[1:0] : pre_req_q;
      end
      if (accept) begin
        pre_req_q <= '0;
        pre_rx_q  <= '0;
      end else begin
        if (rd_fire && !stream_want) begin
          pre_req_q <= pre_req_q + 2'd1;
        end
        if (bank_rd_data_valid_i && !rd_tag_stream_q) begin
          pre_rx_q <= pre_rx_q + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bank_rd_data_valid_i && !rd_tag_stream_q) begin
      pre_line_q[rd_tag_slot_q[0]] <= bank_rd_data_i;
    end
    if (start) begin
      ring_q[0] <= pre_line_q[0];
      ring_q[1] <= pre_line_q[1];
    end else if (bank_rd_data_valid_i && rd_tag_stream_q) begin
      ring_q[rd_tag_slot_q] <= bank_rd_data_i;
    end
  end

  // Word 0 goes out straight from the prep slot in the start cycle
  assign tx_word_valid_o = start || out_valid_q;
  assign tx_word_o       = start ? '{last: 1'b0, keep: 8'hFF, data: p_hdr_q[0]} : out_q;
  assign frame_ack_o     = st_ack_q;

`ifndef SYNTHESIS
  // Line holding the upper half of the word being built
  logic [HalfIdxW-1:0] need_line;

  assign need_line = (half_next - HalfIdxW'(8)) >> 1;
`endif

  `YL_ASSERT(a_start_prepared, start |-> prep_done_o, clk_i, rst_ni)
  `YL_ASSERT(a_start_idle, start |-> !out_valid_q, clk_i, rst_ni)
  `YL_ASSERT(a_data_returns, rd_pending_q == bank_rd_data_valid_i, clk_i, rst_ni)
  `YL_ASSERT(
      a_line_present,
      out_valid_q && !out_q.last && (k >= st_k0_q) && (need_line < HalfIdxW'(st_lines_q)) |-> need_line < HalfIdxW'(st_rx_q),
      clk_i, rst_ni)
  `YL_ASSERT(a_stream_lines_done, out_valid_q && out_q.last |-> st_req_q == st_lines_q, clk_i,
             rst_ni)
  `YL_ASSERT(a_prep_slot_free, prep_valid_i && prep_ready_o |-> !start, clk_i, rst_ni)
  `YL_ASSERT(a_no_start_dropped, start |-> !drop_q && !drop_now, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_word_known, tx_word_valid_o, clk_i, rst_ni)
  `YL_ASSERT(a_word_data_known, tx_word_valid_o |-> !$isunknown(tx_word_o), clk_i, rst_ni)

endmodule
