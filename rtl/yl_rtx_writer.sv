// Bank line writer

`include "yl_assert.svh"

module yl_rtx_writer
  import yl_pkg::*;
#(
    parameter  int unsigned NumSessions = NUM_SESSIONS,
    parameter  int unsigned Depth       = 8,
    parameter  bit          Reuse       = 1'b0,
    localparam int unsigned IndexW      = $clog2(Depth),
    localparam int unsigned CountW      = IndexW + 3
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         beat_valid_i,
    input  logic                         beat_first_i,
    input  logic                         beat_last_i,
    input  session_t                     beat_session_i,
    input  logic     [BANK_OFFSET_W-1:0] beat_offset_i,
    input  logic     [              7:0] beat_keep_i,
    input  logic     [             63:0] beat_data_i,
    input  logic                         flush_i,
    input  logic                         forget_i,
    output logic                         room_o,
    output logic                         op_valid_o,
    output logic                         op_write_o,
    output session_t                     op_session_o,
    output logic     [       LINE_W-1:0] op_line_o,
    output logic     [  LINE_DATA_W-1:0] op_data_o,
    input  logic                         op_ready_i,
    input  logic     [  LINE_DATA_W-1:0] old_data_i,
    output logic     [       CountW-1:0] mark_o,
    output logic     [       CountW-1:0] done_o,
    output logic                         idle_o
);

  localparam int unsigned MaxPush = 3;
  localparam int unsigned Copies = 4;
  localparam int unsigned CopyW = $clog2(Copies);

  // Held line
  logic     [  LINE_BYTES-1:0] buf_mask_q;
  logic     [  LINE_BYTES-1:0] buf_mask_d;
  logic                        buf_merge_q;
  logic                        buf_merge_d;
  logic                        buf_reuse_q;
  logic                        buf_reuse_d;
  logic     [       CopyW-1:0] buf_source_q;
  logic     [       CopyW-1:0] buf_source_d;
  logic     [      LINE_W-1:0] buf_line_q;
  logic     [      LINE_W-1:0] buf_line_d;
  session_t                    buf_session_q;
  session_t                    buf_session_d;
  logic     [ LINE_DATA_W-1:0] buf_data_q;
  logic     [ LINE_DATA_W-1:0] buf_data_d;

  // Operation queue
  logic                        fifo_write_q  [      Depth];
  logic                        fifo_merge_q  [      Depth];
  session_t                    fifo_session_q[      Depth];
  logic     [      LINE_W-1:0] fifo_line_q   [      Depth];
  logic     [  LINE_BYTES-1:0] fifo_mask_q   [      Depth];
  logic     [ LINE_DATA_W-1:0] fifo_data_q   [      Depth];
  logic                        fifo_reuse_q  [      Depth];
  logic     [       CopyW-1:0] fifo_source_q [      Depth];
  logic                        fifo_keep_q   [      Depth];
  logic     [       CopyW-1:0] fifo_copy_q   [      Depth];
  logic     [      CountW-1:0] wr_count_q;
  logic     [      CountW-1:0] wr_count_d;
  logic     [      CountW-1:0] rd_count_q;
  logic     [      CountW-1:0] used;

  // Old line for the first line of a stream
  logic                        old_wait_q;
  logic                        old_ok_q;
  logic     [ LINE_DATA_W-1:0] old_q;
  logic     [ LINE_DATA_W-1:0] old_line;

  // Copies of the last line of recent streams, and the copy each session can start from
  logic     [ LINE_DATA_W-1:0] copy_q        [     Copies];
  logic     [       CopyW-1:0] copy_next_q;
  logic                        copy_take;
  logic                        copy_new;
  logic                        tag_valid_q   [NumSessions];
  logic     [      LINE_W-1:0] tag_line_q    [NumSessions];
  logic     [       CopyW-1:0] tag_copy_q    [NumSessions];
  logic                        reuse;

  // Beat spread over its two lines
  logic     [             3:0] shift;
  logic     [      LINE_W-1:0] line_a;
  logic     [      LINE_W-1:0] line_b;
  logic     [  LINE_BYTES+7:0] spread_mask;
  logic     [LINE_DATA_W+63:0] spread_data;
  logic     [  LINE_BYTES-1:0] low_mask;
  logic     [             7:0] high_mask;
  logic     [ LINE_DATA_W-1:0] low_data;
  logic     [ LINE_DATA_W-1:0] high_data;

  // Line A after the beat
  logic                        start;
  logic                        held;
  logic                        merge_a;
  logic                        merge_b;
  logic     [  LINE_BYTES-1:0] a_mask;
  logic     [ LINE_DATA_W-1:0] a_data;
  logic                        a_merge;
  logic                        a_reuse;
  logic     [       CopyW-1:0] a_source;
  logic                        a_done;

  // Pushes of this cycle, in order
  logic                        push_valid    [    MaxPush];
  logic                        push_write    [    MaxPush];
  logic                        push_merge    [    MaxPush];
  logic     [      LINE_W-1:0] push_line     [    MaxPush];
  logic     [  LINE_BYTES-1:0] push_mask     [    MaxPush];
  logic     [ LINE_DATA_W-1:0] push_data     [    MaxPush];
  logic                        push_reuse    [    MaxPush];
  logic     [       CopyW-1:0] push_source   [    MaxPush];
  logic     [      IndexW-1:0] push_index    [    MaxPush];
  logic     [             1:0] push_count;
  session_t                    push_session;

  logic     [      IndexW-1:0] head;
  logic                        head_blocked;
  logic                        pop;

  // Tail entry that line A can be folded into
  logic     [      IndexW-1:0] tail;
  logic                        tail_match;
  logic                        a_stays;
  logic                        fold_done;
  logic                        fold_last;
  logic                        fold;

  assign used = wr_count_q - rd_count_q;
  assign room_o = used <= CountW'(Depth - MaxPush);
  assign head = rd_count_q[IndexW-1:0];

  // Place the beat bytes at their line positions
  assign shift = beat_offset_i[3:0];
  assign line_a = beat_offset_i[BANK_OFFSET_W-1:4];
  assign line_b = line_a + 1'b1;
  assign spread_mask = {16'd0, beat_keep_i} << shift;
  assign spread_data = {128'd0, beat_data_i} << {shift, 3'd0};
  assign low_mask = spread_mask[LINE_BYTES-1:0];
  assign high_mask = spread_mask[LINE_BYTES+7:LINE_BYTES];
  assign low_data = spread_data[LINE_DATA_W-1:0];
  assign high_data = {64'd0, spread_data[LINE_DATA_W+63:LINE_DATA_W]};

  // Merge the beat into the held line
  assign start = beat_valid_i && beat_first_i;
  assign held = !start && (buf_mask_q != '0);
  assign merge_a = start && (low_mask != '0) && !low_mask[0];
  assign merge_b = start && (low_mask == '0) && !high_mask[0];
  assign a_mask = (held ? buf_mask_q : '0) | low_mask;
  assign a_merge = (held && buf_merge_q) || merge_a;
  assign a_reuse = held ? buf_reuse_q : reuse;
  assign a_source = held ? buf_source_q : tag_copy_q[beat_session_i];

  // Take the old line from a copy when the previous stream of the session ended in it
  assign reuse = Reuse && merge_a && tag_valid_q[beat_session_i] &&
                 (tag_line_q[beat_session_i] == line_a);
  assign a_done = beat_valid_i && (a_mask != '0) && ((high_mask != '0) || low_mask[LINE_BYTES-1]);
  assign a_stays = (high_mask == '0) && !low_mask[LINE_BYTES-1];

  // A line A that starts from the copy kept by the tail entry is written into that entry instead
  // of behind it. Short packets that share a line then cost one bank write between them. The
  // head entry is left alone because it may be popped in this cycle.
  assign tail = IndexW'(wr_count_q - 1'b1);
  assign tail_match = Reuse && beat_valid_i && a_reuse && (used > CountW'(1)) &&
                      fifo_write_q[tail] && fifo_keep_q[tail] &&
                      (fifo_session_q[tail] == beat_session_i) && (fifo_copy_q[tail] == a_source);

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      a_data[b*8+:8] = low_mask[b] ? low_data[b*8+:8] : buf_data_q[b*8+:8];
    end
  end

  // Choose the next held line and the pushes
  always_comb begin
    buf_mask_d    = buf_mask_q;
    buf_merge_d   = buf_merge_q;
    buf_reuse_d   = buf_reuse_q;
    buf_source_d  = buf_source_q;
    buf_line_d    = buf_line_q;
    buf_session_d = buf_session_q;
    buf_data_d    = buf_data_q;
    push_session  = beat_valid_i ? beat_session_i : buf_session_q;

    for (int p = 0; p < MaxPush; p++) begin
      push_valid[p]  = 1'b0;
      push_write[p]  = 1'b1;
      push_merge[p]  = 1'b0;
      push_line[p]   = line_a;
      push_mask[p]   = a_mask;
      push_data[p]   = a_data;
      push_reuse[p]  = a_reuse;
      push_source[p] = a_source;
    end

    if (beat_valid_i) begin
      buf_session_d = beat_session_i;

      // Read the line in front of a mid-line start
      push_valid[0] = (merge_a || merge_b) && !reuse;
      push_write[0] = 1'b0;
      push_line[0]  = merge_a ? line_a : line_b;

      // Retire line A once the stream has left it
      push_valid[1] = a_done;
      push_merge[1] = a_merge;

      if (high_mask != '0) begin
        buf_mask_d  = {8'd0, high_mask};
        buf_merge_d = merge_b;
        buf_reuse_d = 1'b0;
        buf_line_d  = line_b;
        buf_data_d  = high_data;
      end else if (low_mask[LINE_BYTES-1]) begin
        buf_mask_d  = '0;
        buf_merge_d = 1'b0;
        buf_reuse_d = 1'b0;
        buf_line_d  = line_b;
      end else begin
        buf_mask_d   = a_mask;
        buf_merge_d  = a_merge;
        buf_reuse_d  = a_reuse;
        buf_source_d = a_source;
        buf_line_d   = line_a;
        buf_data_d   = a_data;
      end
    end

    // Fold line A into the tail entry
    fold_done = push_valid[1] && tail_match;
    push_valid[1] = push_valid[1] && !fold_done;

    // Write the last partial line whole
    fold_last = 1'b0;
    if ((beat_valid_i && beat_last_i) || (!beat_valid_i && flush_i)) begin
      push_valid[2]  = buf_mask_d != '0;
      push_merge[2]  = buf_merge_d;
      push_reuse[2]  = buf_reuse_d;
      push_source[2] = buf_source_d;
      push_line[2]   = buf_line_d;
      push_mask[2]   = buf_mask_d;
      push_data[2]   = buf_data_d;
      fold_last      = push_valid[2] && beat_valid_i && a_stays && tail_match;
      buf_mask_d     = '0;
      buf_merge_d    = 1'b0;
      buf_reuse_d    = 1'b0;
    end
  end

  // Keep a copy of the last partial line of every stream, in a new slot unless it was folded
  assign fold = fold_done || fold_last;
  assign copy_take = Reuse && push_valid[2] && beat_valid_i;
  assign copy_new = copy_take && !fold_last;

  // Pack the pushes behind the tail
  always_comb begin
    logic [IndexW-1:0] slot;
    slot = wr_count_q[IndexW-1:0];
    push_count = '0;
    for (int p = 0; p < MaxPush; p++) begin
      push_index[p] = slot;
      if (push_valid[p] && !(p == 2 && fold_last)) begin
        slot = slot + 1'b1;
        push_count = push_count + 1'b1;
      end
    end
  end

  assign wr_count_d = wr_count_q + CountW'(push_count);

  // Hold a merge write until the old line is in
  assign head_blocked = fifo_write_q[head] && fifo_merge_q[head] && !fifo_reuse_q[head] && !old_ok_q;
  assign op_valid_o = (used != '0) && !head_blocked;
  assign op_write_o = fifo_write_q[head];
  assign op_session_o = fifo_session_q[head];
  assign op_line_o = fifo_line_q[head];
  assign pop = op_valid_o && op_ready_i;

  assign old_line = fifo_reuse_q[head] ? copy_q[fifo_source_q[head]] : old_q;

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      op_data_o[b*8+:8] = (fifo_merge_q[head] && !fifo_mask_q[head][b]) ? old_line[b*8+:8]
                                                                       : fifo_data_q[head][b*8+:8];
    end
  end

  assign mark_o = wr_count_d;
  assign done_o = rd_count_q;
  assign idle_o = (used == '0) && (buf_mask_q == '0);

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_count_q  <= '0;
      rd_count_q  <= '0;
      buf_mask_q  <= '0;
      buf_merge_q <= 1'b0;
      buf_reuse_q <= 1'b0;
      old_wait_q  <= 1'b0;
      old_ok_q    <= 1'b0;
      copy_next_q <= '0;
      for (int s = 0; s < NumSessions; s++) begin
        tag_valid_q[s] <= 1'b0;
      end
    end else begin
      wr_count_q  <= wr_count_d;
      rd_count_q  <= rd_count_q + CountW'(pop);
      buf_mask_q  <= buf_mask_d;
      buf_merge_q <= buf_merge_d;
      buf_reuse_q <= buf_reuse_d;
      old_wait_q  <= pop && !op_write_o;
      if (old_wait_q) begin
        old_ok_q <= 1'b1;
      end else if (pop && op_write_o && fifo_merge_q[head] && !fifo_reuse_q[head]) begin
        old_ok_q <= 1'b0;
      end

      // Point the session at its new copy, and drop the session that held that copy before
      copy_next_q <= copy_next_q + CopyW'(copy_new);
      for (int s = 0; s < NumSessions; s++) begin
        if (forget_i || (copy_new && (tag_copy_q[s] == copy_next_q))) begin
          tag_valid_q[s] <= 1'b0;
        end
      end
      if (beat_valid_i && beat_last_i) begin
        tag_valid_q[beat_session_i] <= copy_take && !forget_i;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    buf_source_q  <= buf_source_d;
    buf_line_q    <= buf_line_d;
    buf_session_q <= buf_session_d;
    buf_data_q    <= buf_data_d;
    if (old_wait_q) begin
      old_q <= old_data_i;
    end
    if (pop && fifo_keep_q[head]) begin
      copy_q[fifo_copy_q[head]] <= op_data_o;
    end
    if (copy_new) begin
      tag_line_q[beat_session_i] <= buf_line_d;
      tag_copy_q[beat_session_i] <= copy_next_q;
    end
    if (fold) begin
      fifo_mask_q[tail] <= fifo_mask_q[tail] | a_mask;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (a_mask[b]) fifo_data_q[tail][b*8+:8] <= a_data[b*8+:8];
      end
    end
    for (int p = 0; p < MaxPush; p++) begin
      if (push_valid[p] && !(p == 2 && fold_last)) begin
        fifo_write_q[push_index[p]]   <= push_write[p];
        fifo_merge_q[push_index[p]]   <= push_merge[p];
        fifo_session_q[push_index[p]] <= push_session;
        fifo_line_q[push_index[p]]    <= push_line[p];
        fifo_mask_q[push_index[p]]    <= push_mask[p];
        fifo_data_q[push_index[p]]    <= push_data[p];
        fifo_reuse_q[push_index[p]]   <= push_merge[p] && push_reuse[p];
        fifo_source_q[push_index[p]]  <= push_source[p];
        fifo_keep_q[push_index[p]]    <= (p == 2) && copy_take;
        fifo_copy_q[push_index[p]]    <= copy_next_q;
      end
    end
  end

`ifndef SYNTHESIS
  // Line held by each copy
  session_t              copy_session_q[Copies];
  logic     [LINE_W-1:0] copy_line_q   [Copies];

  always_ff @(posedge clk_i) begin
    if (pop && fifo_keep_q[head]) begin
      copy_session_q[fifo_copy_q[head]] <= op_session_o;
      copy_line_q[fifo_copy_q[head]]    <= op_line_o;
    end
  end

  `YL_ASSERT(
      a_copy_matches,
      (pop && op_write_o && fifo_merge_q[head] && fifo_reuse_q[head]) |-> ((copy_session_q[fifo_source_q[head]] == op_session_o) && (copy_line_q[fifo_source_q[head]] == op_line_o)),
      clk_i, rst_ni)
`endif

  `YL_ASSERT(a_no_overflow, (beat_valid_i || flush_i) |-> room_o, clk_i, rst_ni)
  `YL_ASSERT(a_keep_nonzero, beat_valid_i |-> (beat_keep_i != '0), clk_i, rst_ni)
  `YL_ASSERT(a_same_line, (beat_valid_i && held) |-> (buf_line_q == line_a), clk_i, rst_ni)
  `YL_ASSERT(a_same_session, (beat_valid_i && held) |-> (buf_session_q == beat_session_i), clk_i,
             rst_ni)
  `YL_ASSERT(a_start_clean, start |-> (buf_mask_q == '0), clk_i, rst_ni)
  `YL_ASSERT(a_old_once, old_wait_q |-> !old_ok_q, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_op_known, {op_valid_o, used}, clk_i, rst_ni)
  `YL_COVER(c_fold, fold, clk_i, rst_ni)

endmodule
