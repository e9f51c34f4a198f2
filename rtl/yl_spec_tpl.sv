// Order template store

`include "yl_assert.svh"

module yl_spec_tpl
  import yl_pkg::*;
  import yl_spec_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  tpl_wr_t                     tpl_wr_i,
    output tpl_rsp_t                    tpl_rsp_o,
    input  logic                        hold_i,
    input  logic                        lock_valid_i,
    input  template_t                   lock_tpl_i,
    input  logic                        rd_req_i,
    input  logic      [ TPL_ADDR_W-1:0] rd_addr_i,
    output logic      [LINE_DATA_W-1:0] rd_data_o,
    output tpl_desc_t                   desc_o      [NUM_TEMPLATES],
    output csum_t                       sum_o       [NUM_TEMPLATES],
    output csum_t                       base_o      [NUM_TEMPLATES]
);

  localparam int unsigned RegLen = 0;
  localparam int unsigned RegField = 1;
  localparam int unsigned RegValid = 5;
  localparam int unsigned MinLen = 3;
  localparam int unsigned AccW = 24;
  localparam int unsigned CountW = TPL_ROW_W + 1;

  typedef enum logic [2:0] {
    TplIdle,
    TplCheck,
    TplScan,
    TplFold,
    TplCommit
  } tpl_state_e;

  // Layout rule for a template that is or becomes valid
  function automatic logic layout_ok(tpl_len_t len, tpl_field_t [NUM_FIELDS-1:0] field);
    logic ok;
    ok = (len >= tpl_len_t'(MinLen)) && (len <= tpl_len_t'(TEMPLATE_BYTES));
    for (int f = 0; f < NUM_FIELDS; f++) begin
      if (field[f].used) begin
        if (field[f].width == 4'd0 || field[f].width > 4'(FIELD_MAX_BYTES)) ok = 1'b0;
        if (10'(field[f].offset) + 10'(field[f].width) + 10'd2 > 10'(len)) ok = 1'b0;
        for (int g = f + 1; g < NUM_FIELDS; g++) begin
          if (field[g].used && (10'(field[f].offset) + 10'(field[f].width) > 10'(field[g].offset)) &&
              (10'(field[g].offset) + 10'(field[g].width) > 10'(field[f].offset))) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // Stored descriptors and sums
  tpl_desc_t                    desc_q        [NUM_TEMPLATES];
  csum_t                        sum_q         [NUM_TEMPLATES];
  csum_t                        base_q        [NUM_TEMPLATES];

  // Write pipeline
  tpl_state_e                   state_q;
  logic                         w_payload_q;
  template_t                    w_tpl_q;
  logic       [            2:0] w_reg_q;
  logic       [  TPL_ROW_W-1:0] w_row_q;
  logic       [            1:0] w_word_q;
  logic       [           31:0] w_data_q;
  tpl_desc_t                    nd_q;
  tpl_desc_t                    nd;
  logic       [     CountW-1:0] req_row_q;
  logic       [     CountW-1:0] done_rows_q;
  logic                         rd_pend_q;
  logic       [  TPL_ROW_W-1:0] rd_pend_row_q;
  logic                         row_valid_q;
  logic       [LINE_DATA_W-1:0] row_q;
  logic       [LINE_DATA_W-1:0] merged_q;
  logic                         part_valid_q;
  logic       [           18:0] part_sum_q;
  logic       [           18:0] part_base_q;
  logic       [       AccW-1:0] acc_sum_q;
  logic       [       AccW-1:0] acc_base_q;
  csum_t                        fold_sum_q;
  csum_t                        fold_base_q;
  logic                         scan_rd;
  logic                         commit_go;
  logic                         locked;
  tpl_rsp_t                     rsp_q;

  // Descriptor after the write
  always_comb begin
    nd = desc_q[tpl_wr_i.addr[8:5]];
    unique case (tpl_wr_i.addr[4:2])
      3'(RegLen): nd.len = tpl_wr_i.data[TPL_LEN_W-1:0];
      3'(RegValid): nd.valid = tpl_wr_i.data[0];
      3'd1, 3'd2, 3'd3, 3'd4: begin
        nd.field[tpl_wr_i.addr[3:2]-2'(RegField)] = '{
            used: tpl_wr_i.data[15],
            width: tpl_wr_i.data[11:8],
            offset: tpl_wr_i.data[7:0]
        };
      end
      default: ;
    endcase
  end

  // Read the template rows in free port cycles
  assign scan_rd   = (state_q == TplScan) && (req_row_q < CountW'(TPL_ROWS)) && !rd_req_i;
  assign locked    = lock_valid_i && (lock_tpl_i == w_tpl_q);
  assign commit_go = (state_q == TplCommit) && !hold_i && !(w_payload_q && !locked && rd_req_i);

  // Byte masks of the arriving row: inside LEN, and inside a field or the fixup word
  logic [LINE_BYTES-1:0] in_len;
  logic [LINE_BYTES-1:0] in_base;
  logic [LINE_BYTES-1:0] in_len_q;
  logic [LINE_BYTES-1:0] in_base_q;

  always_comb begin
    for (int j = 0; j < LINE_BYTES; j++) begin
      logic [9:0] offset;
      offset     = 10'({rd_pend_row_q, 4'(j)});
      in_len[j]  = offset < 10'(nd_q.len);
      in_base[j] = in_len[j] && (offset + 10'd2 >= 10'(nd_q.len));
      for (int f = 0; f < NUM_FIELDS; f++) begin
        if (nd_q.field[f].used && (offset >= 10'(nd_q.field[f].offset)) &&
            (offset < 10'(nd_q.field[f].offset) + 10'(nd_q.field[f].width))) begin
          in_base[j] = 1'b1;
        end
      end
    end
  end

  // Sum the eight words of a row as a tree of adds
  localparam int unsigned RowWords = LINE_BYTES / 2;

  logic [15:0] len_word [RowWords];
  logic [15:0] base_word[RowWords];
  logic [18:0] row_sum;
  logic [18:0] row_base;

  always_comb begin
    logic [16:0] len_pair [RowWords/2];
    logic [16:0] base_pair[RowWords/2];
    for (int i = 0; i < RowWords; i++) begin
      len_word[i] = {
        in_len_q[2*i] ? row_q[16*i+:8] : 8'h00, in_len_q[2*i+1] ? row_q[16*i+8+:8] : 8'h00
      };
      base_word[i] = {
        in_base_q[2*i] ? row_q[16*i+:8] : 8'h00, in_base_q[2*i+1] ? row_q[16*i+8+:8] : 8'h00
      };
    end
    for (int i = 0; i < RowWords / 2; i++) begin
      len_pair[i]  = 17'(len_word[2*i]) + 17'(len_word[2*i+1]);
      base_pair[i] = 17'(base_word[2*i]) + 17'(base_word[2*i+1]);
    end
    row_sum  = (19'(len_pair[0]) + 19'(len_pair[1])) + (19'(len_pair[2]) + 19'(len_pair[3]));
    row_base = (19'(base_pair[0]) + 19'(base_pair[1])) + (19'(base_pair[2]) + 19'(base_pair[3]));
  end

  // Merge the written bytes into the row as it passes
  logic [LINE_DATA_W-1:0] row_in;

  always_comb begin
    row_in = rd_data_o;
    if (w_payload_q && rd_pend_row_q == w_row_q) begin
      row_in[32*w_word_q+:32] = w_data_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= TplIdle;
      req_row_q    <= '0;
      done_rows_q  <= '0;
      rd_pend_q    <= 1'b0;
      row_valid_q  <= 1'b0;
      part_valid_q <= 1'b0;
      rsp_q        <= '0;
      for (int t = 0; t < NUM_TEMPLATES; t++) begin
        desc_q[t] <= '0;
        sum_q[t]  <= '0;
        base_q[t] <= '0;
      end
    end else begin
      rsp_q        <= '0;
      rd_pend_q    <= scan_rd;
      row_valid_q  <= rd_pend_q;
      part_valid_q <= row_valid_q;
      unique case (state_q)
        TplIdle: begin
          if (tpl_wr_i.valid) state_q <= TplCheck;
        end
        TplCheck: begin
          if (!w_payload_q && (w_reg_q > 3'(RegValid) || (nd_q.valid && !layout_ok(
                  nd_q.len, nd_q.field
              )))) begin
            rsp_q   <= '{valid: 1'b1, err: 1'b1};
            state_q <= TplIdle;
          end else begin
            state_q <= TplScan;
          end
          req_row_q   <= '0;
          done_rows_q <= '0;
        end
        TplScan: begin
          if (scan_rd) req_row_q <= req_row_q + CountW'(1);
          if (part_valid_q) done_rows_q <= done_rows_q + CountW'(1);
          if (done_rows_q == CountW'(TPL_ROWS)) state_q <= TplFold;
        end
        TplFold: state_q <= TplCommit;
        TplCommit: begin
          if (commit_go) begin
            rsp_q   <= '{valid: 1'b1, err: locked};
            state_q <= TplIdle;
            if (!locked) begin
              desc_q[w_tpl_q] <= nd_q;
              sum_q[w_tpl_q]  <= fold_sum_q;
              base_q[w_tpl_q] <= fold_base_q;
            end
          end
        end
        default: state_q <= TplIdle;
      endcase
    end
  end

  // Latch the write, then accumulate the row sums as wide integers
  always_ff @(posedge clk_i) begin
    if (state_q == TplIdle && tpl_wr_i.valid) begin
      w_payload_q <= tpl_wr_i.addr[12];
      w_tpl_q     <= tpl_wr_i.addr[12] ? tpl_wr_i.addr[11:8] : tpl_wr_i.addr[8:5];
      w_reg_q     <= tpl_wr_i.addr[4:2];
      w_row_q     <= tpl_wr_i.addr[7:4];
      w_word_q    <= tpl_wr_i.addr[3:2];
      w_data_q    <= tpl_wr_i.data;
      nd_q        <= tpl_wr_i.addr[12] ? desc_q[tpl_wr_i.addr[11:8]] : nd;
    end
    if (scan_rd) rd_pend_row_q <= req_row_q[TPL_ROW_W-1:0];
    if (rd_pend_q) begin
      row_q     <= row_in;
      in_len_q  <= in_len;
      in_base_q <= in_base;
      if (rd_pend_row_q == w_row_q) merged_q <= row_in;
    end
    if (row_valid_q) begin
      part_sum_q  <= row_sum;
      part_base_q <= row_base;
    end
    if (state_q == TplCheck) begin
      acc_sum_q  <= '0;
      acc_base_q <= '0;
    end else if (part_valid_q) begin
      acc_sum_q  <= acc_sum_q + AccW'(part_sum_q);
      acc_base_q <= acc_base_q + AccW'(part_base_q);
    end
    if (state_q == TplFold) begin
      fold_sum_q  <= csum_fold(32'(acc_sum_q));
      fold_base_q <= csum_fold(32'(acc_base_q));
    end
  end

  // Template payload RAM, staging reads first
  logic                  ram_req;
  logic                  ram_we;
  logic [TPL_ADDR_W-1:0] ram_addr;

  assign ram_we   = commit_go && w_payload_q && !locked;
  assign ram_req  = rd_req_i || scan_rd || ram_we;
  assign ram_addr = rd_req_i ? rd_addr_i : {w_tpl_q, ram_we ? w_row_q : req_row_q[TPL_ROW_W-1:0]};

  yl_ram_sp #(
      .Depth(NUM_TEMPLATES * TPL_ROWS),
      .Width(LINE_DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(merged_q),
      .rdata_o(rd_data_o)
  );

  assign tpl_rsp_o = rsp_q;
  assign desc_o    = desc_q;
  assign sum_o     = sum_q;
  assign base_o    = base_q;

  `YL_ASSERT(a_one_write, tpl_wr_i.valid |-> state_q == TplIdle, clk_i, rst_ni)
  `YL_ASSERT(a_port_shared, !(rd_req_i && ram_we), clk_i, rst_ni)
  `YL_ASSERT(a_no_locked_write, ram_we |-> !(lock_valid_i && lock_tpl_i == w_tpl_q), clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)

endmodule
