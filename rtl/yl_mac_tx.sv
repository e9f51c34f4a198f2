// 25GMII transmit MAC

`include "yl_assert.svh"

module yl_mac_tx
  import yl_pkg::*;
  import yl_crc32_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               tx_start_i,
    input  logic               tx_start_spec_i,
    input  logic               tx_word_valid_i,
    input  tx_word_t           tx_word_i,
    input  late_merge_t        late_merge_i,
    input  logic               abort_i,
    output logic               start_ok_next_o,
    output logic               spec_on_wire_o,
    output tx_end_t            tx_end_o,
    output logic        [63:0] xgmii_txd_o,
    output logic        [ 7:0] xgmii_txc_o
);

  localparam int unsigned LANES = 8;
  localparam int unsigned FCS_BYTES = 4;
  localparam int unsigned DIC_MAX = 7;

  // A frame shorter than 60 bytes ends in word 7 with 4 bytes before its FCS
  localparam int unsigned PAD_WORD = 7;
  localparam int unsigned PAD_WORD_BYTES = 4;

  localparam logic [63:0] PREAMBLE_WORD = {ETH_SFD, {6{ETH_PREAMBLE}}, XGMII_START};
  localparam logic [63:0] IDLE_WORD = {LANES{XGMII_IDLE}};
  localparam logic [63:0] ERROR_WORD = {LANES{XGMII_ERROR}};

  typedef logic [3:0] count_t;
  typedef logic [2:0] dic_t;

  // Frame-word register M1
  logic           m1_valid_q;
  logic    [63:0] m1_data_q;
  logic    [ 7:0] m1_keep_q;
  count_t         m1_bytes_q;
  logic           m1_final_q;
  logic           m1_last_q;

  logic           m1_valid_d;
  logic    [63:0] m1_data_d;
  logic    [ 7:0] m1_keep_d;
  count_t         m1_bytes_d;
  logic           m1_final_d;
  logic           m1_last_d;

  // Frame progress
  logic           feed_q;
  logic           feed_d;
  logic           pad_q;
  logic           pad_d;
  count_t         word_count_q;
  count_t         word_count_d;
  count_t         word_index;
  count_t         builder_bytes;
  logic           frame_spec_q;

  // Running CRC and FCS tail
  crc_t           crc_q;
  crc_t           crc_d;
  crc_t           crc_by_bytes  [LANES];
  crc_t           crc_next;
  crc_t           fcs;
  crc_t           fcs_tail;
  logic           tail_q;
  count_t         tail_bytes_q;

  // Transmit register M2
  logic    [63:0] txd_q;
  logic    [ 7:0] txc_q;
  logic    [63:0] txd_d;
  logic    [ 7:0] txc_d;
  logic    [63:0] merged;
  logic    [63:0] frame_txd;
  logic    [ 7:0] frame_txc;
  logic    [63:0] tail_txd;
  logic    [ 7:0] tail_txc;
  logic    [63:0] abort_txd;
  logic    [ 7:0] abort_txc;

  // Abort and frame end
  logic           open_q;
  logic           spec_q;
  logic           abort_take;
  logic           withdraw;
  tx_end_t        tx_end_q;

  // Gap and deficit idle count
  logic           start_ok_q;
  logic           start_ok_d;
  logic           wait_q;
  logic           wait_d;
  logic           offered_q;
  logic           end_decide;
  logic           early;
  dic_t           dic_q;
  dic_t           dic_d;
  logic    [ 4:0] dic_sum;
  logic    [ 4:0] dic_pay;

  // Count the bytes of a builder word, keep is contiguous from lane 0
  always_comb begin
    builder_bytes = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (tx_word_i.keep[lane]) builder_bytes = count_t'(lane + 1);
    end
  end

  // Take an abort only before the commit point of the speculative frame
  assign abort_take = abort_i && spec_q && open_q;

  // Withdraw a speculative start cancelled in its own cycle, before any of it is sent
  assign withdraw = abort_i && tx_start_i && tx_start_spec_i;

  // Load M1 from the builder, then with padding
  always_comb begin
    m1_valid_d = 1'b0;
    m1_data_d  = '0;
    m1_keep_d  = '0;
    m1_bytes_d = count_t'(LANES);
    m1_final_d = 1'b0;
    m1_last_d  = 1'b0;
    feed_d     = feed_q;
    pad_d      = pad_q;
    word_index = tx_start_i ? '0 : word_count_q;

    if (abort_take || withdraw) begin
      feed_d = 1'b0;
      pad_d  = 1'b0;
    end else if (tx_start_i || feed_q) begin
      m1_valid_d = 1'b1;
      m1_keep_d  = tx_word_i.keep;
      m1_last_d  = tx_word_i.last;
      feed_d     = !tx_word_i.last;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        m1_data_d[8*lane+:8] = tx_word_i.keep[lane] ? tx_word_i.data[8*lane+:8] : 8'h00;
      end
      if (tx_word_i.last) begin
        if (word_index > count_t'(PAD_WORD) ||
            (word_index == count_t'(PAD_WORD) && builder_bytes >= count_t'(PAD_WORD_BYTES))) begin
          m1_final_d = 1'b1;
          m1_bytes_d = builder_bytes;
        end else if (word_index == count_t'(PAD_WORD)) begin
          m1_final_d = 1'b1;
          m1_bytes_d = count_t'(PAD_WORD_BYTES);
        end else begin
          pad_d = 1'b1;
        end
      end
    end else if (pad_q) begin
      m1_valid_d = 1'b1;
      if (word_index == count_t'(PAD_WORD)) begin
        m1_final_d = 1'b1;
        m1_bytes_d = count_t'(PAD_WORD_BYTES);
        pad_d      = 1'b0;
      end
    end

    word_count_d = word_count_q;
    if (m1_valid_d) begin
      word_count_d = (word_index == count_t'(LANES)) ? word_index : word_index + 1'b1;
    end
  end

  // Merge late bytes ahead of the CRC
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      merged[8*lane+:8] = late_merge_i.mask[lane] ? late_merge_i.data[8*lane+:8]
                                                   : m1_data_q[8*lane+:8];
    end
  end

  // Update the CRC for every possible byte count
  for (genvar n = 1; n <= LANES; n++) begin : g_crc
    assign crc_by_bytes[n-1] = crc32_update(crc_q, merged, n);
  end

  // Pick the update for the bytes the word holds
  always_comb begin
    crc_next = crc_by_bytes[LANES-1];
    for (int unsigned n = 1; n < LANES; n++) begin
      if (m1_bytes_q == count_t'(n)) crc_next = crc_by_bytes[n-1];
    end
  end

  assign fcs      = ~crc_next;
  assign fcs_tail = ~crc_q;

  // Place FCS, /T/ and idle after the last bytes of the final word
  always_comb begin
    frame_txd = merged;
    frame_txc = '0;
    if (m1_final_q) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned n = 1; n <= LANES; n++) begin
          if (m1_bytes_q == count_t'(n)) begin
            if (lane == n + FCS_BYTES) begin
              frame_txd[8*lane+:8] = XGMII_TERM;
              frame_txc[lane]      = 1'b1;
            end else if (lane > n + FCS_BYTES) begin
              frame_txd[8*lane+:8] = XGMII_IDLE;
              frame_txc[lane]      = 1'b1;
            end
            for (int unsigned j = 0; j < FCS_BYTES; j++) begin
              if (lane == n + j) frame_txd[8*lane+:8] = fcs[8*j+:8];
            end
          end
        end
      end
    end
  end

  // Finish the FCS and place /T/ in the word after
  always_comb begin
    tail_txd = IDLE_WORD;
    tail_txc = '1;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned n = FCS_BYTES; n <= LANES; n++) begin
        if (tail_bytes_q == count_t'(n)) begin
          if (lane + LANES == n + FCS_BYTES) begin
            tail_txd[8*lane+:8] = XGMII_TERM;
          end
          for (int unsigned j = 0; j < FCS_BYTES; j++) begin
            if (lane + LANES == n + j) begin
              tail_txd[8*lane+:8] = fcs_tail[8*j+:8];
              tail_txc[lane]      = 1'b0;
            end
          end
        end
      end
    end
  end

  // End an aborted frame with the complemented FCS, which is the raw CRC state
  assign abort_txd = {{3{XGMII_IDLE}}, XGMII_ERROR, crc_q};
  assign abort_txc = 8'b1111_0000;

  // Select the next transmit word
  always_comb begin
    if (abort_take) begin
      txd_d = abort_txd;
      txc_d = abort_txc;
    end else if (tx_start_i && !withdraw) begin
      txd_d = PREAMBLE_WORD;
      txc_d = 8'h01;
    end else if (m1_valid_q) begin
      txd_d = frame_txd;
      txc_d = frame_txc;
    end else if (tail_q) begin
      txd_d = tail_txd;
      txc_d = tail_txc;
    end else begin
      txd_d = IDLE_WORD;
      txc_d = '1;
    end
  end

  assign crc_d      = tx_start_i ? CRC32_INIT : (m1_valid_q ? crc_next : crc_q);

  // Choose the gap after the final word
  assign end_decide = m1_valid_q && m1_final_q && !abort_take;
  assign dic_sum    = {2'b00, dic_q} + {1'b0, m1_bytes_q};
  assign dic_pay    = 5'(LANES) - {1'b0, m1_bytes_q};
  assign early      = (m1_bytes_q != count_t'(LANES)) && (dic_sum <= 5'(DIC_MAX));

  always_comb begin
    start_ok_d = start_ok_q;
    wait_d     = wait_q;
    dic_d      = dic_q;
    if (abort_take || withdraw) begin
      start_ok_d = 1'b1;
      wait_d     = 1'b0;
    end else if (tx_start_i) begin
      start_ok_d = 1'b0;
      wait_d     = 1'b0;
    end else if (end_decide) begin
      start_ok_d = early;
      wait_d     = !early;
      if (early) begin
        dic_d = dic_t'(dic_sum);
      end else if ({2'b00, dic_q} > dic_pay) begin
        dic_d = dic_t'({2'b00, dic_q} - dic_pay);
      end else begin
        dic_d = '0;
      end
    end else if (wait_q) begin
      start_ok_d = 1'b1;
      wait_d     = 1'b0;
    end

    // Clear the deficit once an allowed start slot goes unused, as a withdrawn start leaves it
    if (offered_q && (!tx_start_i || withdraw)) dic_d = '0;
  end

  // Register control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q   <= 1'b0;
      m1_keep_q    <= '0;
      m1_bytes_q   <= count_t'(LANES);
      m1_final_q   <= 1'b0;
      m1_last_q    <= 1'b0;
      feed_q       <= 1'b0;
      pad_q        <= 1'b0;
      word_count_q <= '0;
      frame_spec_q <= 1'b0;
      tail_q       <= 1'b0;
      tail_bytes_q <= count_t'(LANES);
      txd_q        <= ERROR_WORD;
      txc_q        <= '1;
      open_q       <= 1'b0;
      spec_q       <= 1'b0;
      tx_end_q     <= '0;
      start_ok_q   <= 1'b0;
      wait_q       <= 1'b1;
      offered_q    <= 1'b0;
      dic_q        <= '0;
    end else begin
      m1_valid_q   <= m1_valid_d;
      m1_keep_q    <= m1_keep_d;
      m1_bytes_q   <= m1_bytes_d;
      m1_final_q   <= m1_final_d;
      m1_last_q    <= m1_last_d;
      feed_q       <= feed_d;
      pad_q        <= pad_d;
      word_count_q <= word_count_d;
      tail_q       <= end_decide && (m1_bytes_q >= count_t'(FCS_BYTES));
      tail_bytes_q <= m1_bytes_q;
      txd_q        <= txd_d;
      txc_q        <= txc_d;
      start_ok_q   <= start_ok_d;
      wait_q       <= wait_d;
      offered_q    <= start_ok_next_o;
      dic_q        <= dic_d;

      if (tx_start_i) frame_spec_q <= tx_start_spec_i;

      // Track the frame held in M2
      if (abort_take) begin
        spec_q <= 1'b1;
        open_q <= 1'b0;
      end else if (tx_start_i && !withdraw) begin
        spec_q <= tx_start_spec_i;
        open_q <= 1'b1;
      end else if (m1_valid_q || tail_q) begin
        spec_q <= frame_spec_q;
        if (m1_valid_q && m1_last_q) open_q <= 1'b0;
      end else begin
        spec_q <= 1'b0;
      end

      tx_end_q.valid   <= abort_take || withdraw || (m1_valid_q && m1_last_q);
      tx_end_q.aborted <= abort_take || withdraw;
    end
  end

  // Register the datapath, written before it is read
  always_ff @(posedge clk_i) begin
    m1_data_q <= m1_data_d;
    crc_q     <= crc_d;
  end

  assign start_ok_next_o = start_ok_q && !tx_start_i;
  assign spec_on_wire_o  = spec_q;
  assign tx_end_o        = tx_end_q;
  assign xgmii_txd_o     = txd_q;
  assign xgmii_txc_o     = txc_q;

  // Builder handshake
  `YL_ASSERT(a_start_allowed, tx_start_i |-> offered_q, clk_i, rst_ni)
  `YL_ASSERT(a_start_word, tx_start_i |-> tx_word_valid_i, clk_i, rst_ni)
  `YL_ASSERT(a_start_idle, tx_start_i |-> !feed_q && !pad_q && !m1_valid_q && !tail_q, clk_i,
             rst_ni)
  `YL_ASSERT(a_no_gap, feed_q && !abort_take |-> tx_word_valid_i, clk_i, rst_ni)
  `YL_ASSERT(a_no_stray_word, tx_word_valid_i |-> tx_start_i || feed_q, clk_i, rst_ni)
  `YL_ASSERT(a_full_word, tx_word_valid_i && !tx_word_i.last |-> tx_word_i.keep == 8'hFF, clk_i,
             rst_ni)
  `YL_ASSERT(
      a_last_keep,
      tx_word_valid_i && tx_word_i.last |-> tx_word_i.keep != 8'h00 && ((tx_word_i.keep + 8'd1) & tx_word_i.keep) == 8'h00,
      clk_i, rst_ni)
  `YL_ASSERT(a_spec_with_start, tx_start_spec_i |-> tx_start_i, clk_i, rst_ni)
  `YL_ASSERT(a_withdraw_end,
             withdraw |=> tx_end_q.valid && tx_end_q.aborted && txc_q == 8'hFF && !spec_q,
             clk_i, rst_ni)

  // Late bytes land only on builder bytes held in M1
  `YL_ASSERT(
      a_merge_in_word,
      (late_merge_i.mask & ~m1_keep_q) == 8'h00 && (m1_valid_q || late_merge_i.mask == 8'h00),
      clk_i, rst_ni)

  // Gap invariants
  `YL_ASSERT(a_no_start_in_frame, (feed_q || pad_q || m1_valid_q) |-> !start_ok_q, clk_i, rst_ni)
  `YL_ASSERT(a_end_once, tx_end_q.valid |=> !tx_end_q.valid, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_txd_known, {xgmii_txc_o, xgmii_txd_o}, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_ctl_known, {start_ok_next_o, spec_on_wire_o, tx_end_o}, clk_i, rst_ni)

endmodule
