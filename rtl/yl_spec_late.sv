// Speculative frame staging, late fields and capture

`include "yl_assert.svh"

module yl_spec_late
  import yl_pkg::*;
  import yl_spec_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS,
    localparam int unsigned RowW = 256,
    localparam int unsigned RowAddrW = SESSION_W + 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [           15:0] rcv_wnd_i,
    input  logic        [NumSessions-1:0] vlan_i,
    input  logic        [NumSessions-1:0] hdr_valid_i,
    input  logic                          init_i,
    input  session_t                      cand_session_i,
    input  template_t                     cand_tpl_i,
    input  tpl_desc_t                     cand_desc_i,
    input  csum_t                         tpl_base_i     [NUM_TEMPLATES],
    input  logic                          arm_accept_i,
    input  logic                          live_i,
    input  session_t                      session_i,
    input  template_t                     tpl_i,
    input  tpl_desc_t                     desc_i,
    input  seq_t                          seq_i,
    input  seq_t                          ack_i,
    input  csum_t                         sum_i,
    input  logic        [ NUM_FIELDS-1:0] bound_i,
    input  logic                          bind_i,
    input  logic        [    FIELD_W-1:0] bind_field_i,
    input  logic        [           63:0] bind_value_i,
    input  logic                          stop_i,
    input  logic                          tx_start_spec_i,
    output logic                          hdr_rd_req_o,
    output logic        [   RowAddrW-1:0] hdr_rd_addr_o,
    input  logic        [       RowW-1:0] hdr_rd_data_i,
    output logic                          tpl_rd_req_o,
    output logic        [ TPL_ADDR_W-1:0] tpl_rd_addr_o,
    input  logic        [LINE_DATA_W-1:0] tpl_rd_data_i,
    output logic        [ NUM_FIELDS-1:0] open_o,
    output logic        [ NUM_FIELDS-1:0] first_now_o,
    output logic                          abortable_o,
    output logic                          word_valid_o,
    output tx_word_t                      word_o,
    output late_merge_t                   late_merge_o,
    output cap_wr_t                       cap_wr_o
);

  localparam int unsigned HdrWords = 8;
  localparam int unsigned RingRows = 4;
  localparam logic [15:0] FlagWord = 16'h5018;

  // The staged header is the low part of a frame header
  typedef logic [HdrWords-1:0][63:0] hdr_t;

  // Value bytes that a field of this width keeps
  function automatic logic [63:0] width_mask(logic [3:0] width);
    logic [7:0][7:0] mask;
    foreach (mask[i]) mask[i] = (4'(i) < width) ? 8'hFF : 8'h00;
    return mask;
  endfunction

  // Arm pipeline, stage 0 is the cycle after the check
  logic [3:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[2:0], arm_accept_i};
    end
  end

  // Read both header rows and the first two payload rows
  assign hdr_rd_req_o  = (init_i && hdr_valid_i[cand_session_i]) || stage_q[0];
  assign hdr_rd_addr_o = stage_q[0] ? {session_i, 1'b0} : {cand_session_i, 1'b1};

  // Frame geometry
  logic       vlan;
  logic [9:0] pay_byte;
  logic [9:0] last_byte;
  logic [9:0] fix_byte;

  assign vlan      = vlan_i[session_i];
  assign pay_byte  = vlan ? 10'(PAYLOAD_BYTE + VLAN_TAG_BYTES) : 10'(PAYLOAD_BYTE);
  assign last_byte = pay_byte + 10'(desc_i.len) - 10'd1;
  assign fix_byte  = pay_byte + 10'(desc_i.len) - 10'd2;

  logic                          vlan_q;
  word_idx_t                     k0_q;
  logic      [              2:0] rot_q;
  logic      [              7:0] mask0_q;
  word_idx_t                     last_k_q;
  logic      [              7:0] last_keep_q;
  logic      [    TPL_ROW_W-1:0] last_row_q;
  word_idx_t                     fix_k_q;
  logic      [              2:0] fix_lane_q;
  logic                          fix_swap_q;
  word_idx_t                     field_k_q   [NUM_FIELDS];
  logic      [              7:0] field_m1_q  [NUM_FIELDS];
  logic      [              7:0] field_m2_q  [NUM_FIELDS];
  logic      [              2:0] field_end_q [NUM_FIELDS];
  logic      [BANK_OFFSET_W-1:0] cap_base_q;

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      vlan_q      <= vlan;
      k0_q        <= word_idx_t'(pay_byte >> 3);
      rot_q       <= vlan ? 3'd6 : 3'd2;
      mask0_q     <= 8'hFF << pay_byte[2:0];
      last_k_q    <= word_idx_t'(last_byte >> 3);
      last_keep_q <= 8'hFF >> (3'd7 - last_byte[2:0]);
      last_row_q  <= TPL_ROW_W'((desc_i.len - tpl_len_t'(1)) >> 4);
      fix_k_q     <= word_idx_t'(fix_byte >> 3);
      fix_lane_q  <= fix_byte[2:0];
      fix_swap_q  <= desc_i.len[0];
      cap_base_q  <= seq_i[BANK_OFFSET_W-1:0] - BANK_OFFSET_W'(pay_byte[2:0]);
      foreach (field_k_q[f]) begin
        logic [9:0] first;
        logic [9:0] last;
        first = pay_byte + 10'(desc_i.field[f].offset);
        last  = first + 10'(desc_i.field[f].width) - 10'd1;
        field_k_q[f]   <= word_idx_t'(first >> 3);
        field_end_q[f] <= last[2:0];
        if (last[9:3] == first[9:3]) begin
          field_m1_q[f] <= (8'hFF << first[2:0]) & (8'hFF >> (3'd7 - last[2:0]));
          field_m2_q[f] <= '0;
        end else begin
          field_m1_q[f] <= 8'hFF << first[2:0];
          field_m2_q[f] <= 8'hFF >> (3'd7 - last[2:0]);
        end
      end
    end
  end

  // Checksums, summed as wide integers and folded twice like the builder
  logic  [    17:0] sum_a_q;
  logic  [    17:0] sum_b_q;
  logic  [    17:0] sum_c_q;
  logic  [    16:0] ip_sum_q;
  logic  [    19:0] sum_abc_q;
  logic  [    16:0] fold_q;
  csum_t            ip_csum_q;
  logic  [    15:0] ip_len;
  logic  [    15:0] tcp_len;
  logic  [    15:0] ip_folded;
  logic  [    15:0] tcp_folded;
  logic  [RowW-1:0] row_high_q;

  assign ip_len     = 16'(desc_i.len) + 16'(IP_HDR_BYTES + TCP_HDR_BYTES);
  assign tcp_len    = 16'(desc_i.len) + 16'(TCP_HDR_BYTES);
  assign ip_folded  = ip_sum_q[15:0] + 16'(ip_sum_q[16]);
  assign tcp_folded = fold_q[15:0] + 16'(fold_q[16]);

  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      row_high_q <= hdr_rd_data_i;
      sum_a_q    <= 18'(seq_i[31:16]) + 18'(seq_i[15:0]) + 18'(ack_i[31:16]);
      sum_b_q    <= 18'(ack_i[15:0]) + 18'(tcp_len) + 18'(FlagWord);
      sum_c_q    <= 18'(rcv_wnd_i) + 18'(sum_i) + 18'(hdr_rd_data_i[RowW-1-:16]);
      ip_sum_q   <= 17'(ip_len) + 17'(hdr_rd_data_i[RowW-17-:16]);
    end
    if (stage_q[1]) begin
      sum_abc_q <= 20'(sum_a_q) + 20'(sum_b_q) + 20'(sum_c_q);
      ip_csum_q <= ~ip_folded;
    end
    if (stage_q[2]) begin
      fold_q <= 17'(sum_abc_q[15:0]) + 17'(sum_abc_q[19:16]);
    end
  end

  // Staged header, the checksums are dropped in once they are ready
  hdr_t        hdr_q;
  hdr_t        rows;
  int unsigned ip_base;
  hdr_fields_t fields;

  assign rows    = {row_high_q, hdr_rd_data_i};
  assign ip_base = vlan_q ? ETH_HDR_BYTES + VLAN_TAG_BYTES : ETH_HDR_BYTES;

  // The IPv4 checksum is dropped in a cycle later
  always_comb begin
    fields           = '0;
    fields.ip_len    = ip_len;
    fields.seq       = seq_i;
    fields.ack       = ack_i;
    fields.flag_word = FlagWord;
    fields.wnd       = rcv_wnd_i;
  end

  // Place the fields, then each checksum. A folded TCP sum of 0xFFFF goes out as 0x0000.
  always_ff @(posedge clk_i) begin
    foreach (hdr_q[w]) begin
      if (stage_q[1]) hdr_q[w] <= place_fields(rows[w], w, ip_base, fields);
      if (stage_q[2]) hdr_q[w] <= put16(hdr_q[w], w, ip_base + OFF_IP_CSUM, ip_csum_q);
      if (stage_q[3]) hdr_q[w] <= put16(hdr_q[w], w, ip_base + OFF_TCP_CSUM, ~tcp_folded);
    end
  end

  // Presented word and stream state
  logic                        out_valid_q;
  tx_word_t                    out_q;
  word_idx_t                   cur_k_q;
  logic      [            7:0] cur_mask_q  [NUM_FIELDS];
  logic      [ NUM_FIELDS-1:0] first_now_q;
  logic      [ NUM_FIELDS-1:0] open_q;
  logic                        last_q;
  logic      [LINE_DATA_W-1:0] ring_q      [  RingRows];
  logic                        pres_valid;
  word_idx_t                   pres_k;
  word_idx_t                   next_k;
  logic                        next_go;

  assign pres_valid = tx_start_spec_i || out_valid_q;
  assign pres_k     = tx_start_spec_i ? '0 : cur_k_q;
  assign next_k     = pres_k + word_idx_t'(1);
  assign next_go    = pres_valid && !(out_valid_q && out_q.last) && !stop_i;

  // Bound values
  logic     [ 63:0]      value_q   [NUM_FIELDS];

  // Build the next word from the header, the payload rows and the bound values
  logic     [  2:0]      half_low;
  logic     [  2:0]      half_high;
  logic     [127:0]      half_pair;
  logic     [  7:0][7:0] pay_word;
  logic     [  7:0][7:0] hdr_word;
  logic     [  7:0]      pay_lanes;
  logic     [  7:0]      keep;
  logic     [  7:0]      next_mask [NUM_FIELDS];
  logic     [  7:0][7:0] next_data;
  tx_word_t              next_word;

  assign half_low = 3'(next_k - k0_q - word_idx_t'(1));
  assign half_high = 3'(next_k - k0_q);
  assign half_pair = {
    ring_q[half_high[2:1]][64*half_high[0]+:64], ring_q[half_low[2:1]][64*half_low[0]+:64]
  };
  assign pay_word = half_pair[8*rot_q+:64];
  assign pay_lanes = (next_k > k0_q) ? 8'hFF : (next_k == k0_q) ? mask0_q : 8'h00;
  assign keep = (next_k == last_k_q) ? last_keep_q : 8'hFF;

  always_comb begin
    hdr_word = '0;
    foreach (hdr_q[w]) begin
      if (next_k == word_idx_t'(w)) hdr_word = hdr_q[w];
    end
    foreach (next_data[i]) next_data[i] = pay_lanes[i] ? pay_word[i] : hdr_word[i];
    foreach (next_mask[f]) begin
      logic            taken;
      logic [7:0][7:0] value;
      taken = bind_i && (bind_field_i == FIELD_W'(f));
      value = taken ? bind_value_i : value_q[f];
      next_mask[f] = '0;
      if (desc_i.field[f].used) begin
        if (next_k == field_k_q[f]) next_mask[f] = field_m1_q[f];
        if (next_k == field_k_q[f] + word_idx_t'(1)) next_mask[f] = field_m2_q[f];
      end
      foreach (next_data[i]) begin
        if (next_mask[f][i] && (bound_i[f] || taken)) next_data[i] = value[field_end_q[f]-3'(i)];
      end
    end
    foreach (next_data[i]) begin
      if (!keep[i]) next_data[i] = 8'h00;
    end
    next_word = '{last: next_k == last_k_q, keep: keep, data: next_data};
  end

  // Hold bound values for the words after the bind
  always_ff @(posedge clk_i) begin
    foreach (value_q[f]) begin
      if (bind_i && bind_field_i == FIELD_W'(f)) value_q[f] <= bind_value_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
      cur_k_q     <= '0;
      first_now_q <= '0;
      open_q      <= '1;
      last_q      <= 1'b0;
      cur_mask_q  <= '{default: '0};
    end else begin
      out_valid_q <= next_go;
      last_q      <= pres_valid && !stop_i && out_valid_q && out_q.last;
      if (next_go) begin
        out_q   <= next_word;
        cur_k_q <= next_k;
      end
      foreach (cur_mask_q[f]) begin
        cur_mask_q[f]  <= next_go ? next_mask[f] : '0;
        first_now_q[f] <= next_go && desc_i.field[f].used && (next_k == field_k_q[f]);
        if (init_i || arm_accept_i) begin
          open_q[f] <= 1'b1;
        end else if (pres_valid && (pres_k >= field_k_q[f])) begin
          open_q[f] <= 1'b0;
        end
      end
    end
  end

  // Refill the ring a row ahead of its first use
  logic            refill;
  logic [WORD_W:0] refill_row;
  logic            tpl_pend_q;
  logic [     1:0] tpl_pend_row_q;

  assign refill_row = ({1'b0, pres_k} - {1'b0, k0_q} + (WORD_W + 1)'(3)) >> 1;
  assign refill = live_i && pres_valid && (pres_k > k0_q) && (pres_k[0] ^ k0_q[0]) &&
      (refill_row <= (WORD_W + 1)'(last_row_q));

  assign tpl_rd_req_o = init_i || stage_q[0] || refill;
  assign tpl_rd_addr_o = init_i ? {cand_tpl_i, TPL_ROW_W'(0)} :
      stage_q[0] ? {tpl_i, TPL_ROW_W'(1)} : {tpl_i, refill_row[TPL_ROW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tpl_pend_q <= 1'b0;
    end else begin
      tpl_pend_q <= refill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refill) tpl_pend_row_q <= refill_row[1:0];
    if (stage_q[0]) ring_q[0] <= tpl_rd_data_i;
    if (stage_q[1]) ring_q[1] <= tpl_rd_data_i;
    if (tpl_pend_q) ring_q[tpl_pend_row_q] <= tpl_rd_data_i;
  end

  // Word on the builder output, a bind in this cycle goes straight into its lanes
  tx_word_t            word;
  logic     [7:0][7:0] word_data;
  logic     [7:0][7:0] bind_bytes;

  assign bind_bytes = bind_value_i;

  always_comb begin
    word      = tx_start_spec_i ? '{last: 1'b0, keep: 8'hFF, data: hdr_q[0]} : out_q;
    word_data = word.data;
    foreach (word_data[i]) begin
      if (bind_i && cur_mask_q[bind_field_i][i] && !tx_start_spec_i) begin
        word_data[i] = bind_bytes[field_end_q[bind_field_i]-3'(i)];
      end
    end
    word.data = word_data;
  end

  assign word_valid_o = pres_valid;
  assign word_o       = word;
  assign open_o       = open_q;
  assign first_now_o  = first_now_q & {NUM_FIELDS{out_valid_q}};
  assign abortable_o  = out_valid_q || last_q;

  // Fixup sums, one register for every set of fields whose bound value is not yet taken out
  csum_t            fix_q     [NUM_SUBSETS];
  csum_t            fix_src   [NUM_SUBSETS];
  csum_t            fix_d     [NUM_SUBSETS];
  logic      [31:0] field_csa [ NUM_FIELDS];
  logic      [31:0] bind_csa;
  tpl_desc_t        bind_desc;

  // Reduce the value once for every field, so that the field of the request only selects a
  // result. Its decode and width mask would otherwise follow the input delay.
  assign bind_desc = init_i ? cand_desc_i : desc_i;

  always_comb begin
    foreach (field_csa[f]) begin
      logic [ 3:0][15:0] words;
      logic [ 3:0][15:0] neg_words;
      logic              swap;
      logic [31:0]       csa_one;
      words = bind_value_i & width_mask(bind_desc.field[f].width);

      // The value's last byte at an even payload offset is a high byte, so the words are swapped
      swap  = bind_desc.field[f].offset[0] ^ bind_desc.field[f].width[0];
      foreach (neg_words[j]) neg_words[j] = swap ? ~swap16(words[j]) : ~words[j];
      csa_one = eac_csa(neg_words[0], neg_words[1], neg_words[2]);
      field_csa[f] = eac_csa(csa_one[31:16], csa_one[15:0], neg_words[3]);
    end
    bind_csa = field_csa[bind_field_i];

    fix_src  = fix_q;
    if (init_i) fix_src = '{default: tpl_base_i[cand_tpl_i]};
    foreach (fix_d[s]) begin
      logic [NUM_FIELDS-1:0] kept;
      logic [          31:0] csa_three;
      kept = NUM_FIELDS'(s) | (NUM_FIELDS'(1) << bind_field_i);
      csa_three = eac_csa(fix_src[kept], bind_csa[31:16], bind_csa[15:0]);
      fix_d[s] = (bind_i && (kept != NUM_FIELDS'(s))) ?
          csum_add(csa_three[31:16], csa_three[15:0]) : fix_src[s];
    end
  end

  always_ff @(posedge clk_i) begin
    fix_q <= fix_d;
  end

  // Fixup word into its lanes of the word in M1
  logic             pres_valid_q;
  word_idx_t        pres_k_q;
  logic      [ 7:0] pres_keep_q;
  logic      [63:0] pres_data_q;
  csum_t            fixup;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pres_valid_q <= 1'b0;
      pres_k_q     <= '0;
      pres_keep_q  <= '0;
      pres_data_q  <= '0;
    end else begin
      pres_valid_q <= pres_valid && !stop_i;
      pres_k_q     <= pres_k;
      pres_keep_q  <= word.keep;
      pres_data_q  <= word.data;
    end
  end

  assign fixup = fix_swap_q ? swap16(fix_q[0]) : fix_q[0];

  always_comb begin
    late_merge_o = '0;
    if (pres_valid_q && pres_k_q == fix_k_q) begin
      late_merge_o.data = 64'({fixup[7:0], fixup[15:8]}) << (8 * fix_lane_q);
      late_merge_o.mask = (fix_lane_q == 3'd7) ? 8'h80 : 8'h03 << fix_lane_q;
    end else if (pres_valid_q && fix_lane_q == 3'd7 && pres_k_q == fix_k_q + word_idx_t'(1)) begin
      late_merge_o.data = {56'd0, fixup[7:0]};
      late_merge_o.mask = 8'h01;
    end
  end

  // Capture the payload as sent, after the merge
  cap_wr_t            cap_q;
  logic    [7:0][7:0] merge_bytes;
  logic    [7:0][7:0] pres_bytes;
  logic    [7:0][7:0] merged;

  assign merge_bytes = late_merge_o.data;
  assign pres_bytes  = pres_data_q;

  always_comb begin
    foreach (merged[i]) merged[i] = late_merge_o.mask[i] ? merge_bytes[i] : pres_bytes[i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q <= '0;
    end else begin
      cap_q.valid   <= pres_valid_q && (pres_k_q >= k0_q);
      cap_q.session <= session_i;
      cap_q.offset  <= cap_base_q + BANK_OFFSET_W'({pres_k_q - k0_q, 3'b000});
      cap_q.keep    <= pres_keep_q & ((pres_k_q == k0_q) ? mask0_q : 8'hFF);
      cap_q.data    <= merged;
    end
  end

  assign cap_wr_o = cap_q;

  logic unused_late;
  assign unused_late = ^{bind_desc.valid, bind_desc.len, desc_i.valid};

  `YL_ASSERT(a_stream_live, pres_valid |-> live_i, clk_i, rst_ni)
  `YL_ASSERT(a_start_staged, tx_start_spec_i |-> !out_valid_q, clk_i, rst_ni)
  `YL_ASSERT(a_no_capture_outside, cap_q.valid |-> live_i || $past(live_i), clk_i, rst_ni)
  `YL_ASSERT(a_ring_free, !(tpl_pend_q && (stage_q[0] || stage_q[1])), clk_i, rst_ni)

endmodule
