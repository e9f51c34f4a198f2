// Segment record rings and reclaim

`include "yl_assert.svh"

module yl_rtx_records
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS,
    parameter int unsigned MarkW = 6,
    localparam int unsigned IndexW = RECORD_W + 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cmd_t                          cmd_i,
    input  rec_status_t                   status_i      [NumSessions],
    input  commit_t                       ord_commit_i,
    input  commit_t                       spec_commit_i,
    input  tx_note_t                      tx_note_i,
    input  logic        [      MarkW-1:0] ing_mark_i,
    input  logic        [      MarkW-1:0] ing_done_i,
    output logic                          ing_allow_o,
    input  logic        [NumSessions-1:0] hold_i,
    output logic        [NumSessions-1:0] unsent_valid_o,
    output len_t                          unsent_len_o  [NumSessions],
    output csum_t                         unsent_sum_o  [NumSessions],
    output logic        [     FREE_W-1:0] bank_free_o   [NumSessions],
    output logic        [     RECORD_W:0] rec_free_o    [NumSessions],
    output logic        [     RECORD_W:0] head_o        [NumSessions],
    output logic        [     RECORD_W:0] sent_o        [NumSessions],
    input  logic                          walk_fetch_i,
    input  session_t                      walk_session_i,
    input  logic        [   RECORD_W-1:0] walk_index_i,
    output logic        [           63:0] walk_record_o
);

  localparam int unsigned PerRamW = 2;
  localparam int unsigned PerRam = 1 << PerRamW;
  localparam int unsigned NumRams = (NumSessions + PerRam - 1) / PerRam;
  localparam int unsigned RamDepth = PerRam * NUM_RECORDS;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned RecordBits = 64;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned SessionIdxW = (NumSessions > 1) ? $clog2(NumSessions) : 1;
  localparam int unsigned PickW = 3;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [FREE_W-1:0] offset_t;

  // Ring indices: head <= sent <= ready <= tail
  index_t                     head_q         [NumSessions];
  index_t                     sent_q         [NumSessions];
  index_t                     ready_q        [NumSessions];
  index_t                     tail_q         [NumSessions];
  offset_t                    tail_off_q     [NumSessions];
  offset_t                    base_off_q     [NumSessions];
  logic     [NumSessions-1:0] sync_q;
  logic     [NumSessions-1:0] opened_q;

  // Cached records
  logic     [NumSessions-1:0] unsent_valid_q;
  len_t                       unsent_len_q   [NumSessions];
  csum_t                      unsent_sum_q   [NumSessions];
  logic     [NumSessions-1:0] head_valid_q;
  seq_t                       head_end_q     [NumSessions];
  logic     [NumSessions-1:0] acked_q;

  // Published room
  logic     [     FREE_W-1:0] bank_free_q    [NumSessions];
  logic     [     RECORD_W:0] rec_free_q     [NumSessions];

  // Decoded inputs
  logic     [NumSessions-1:0] open_hit;
  logic     [NumSessions-1:0] ord_hit;
  logic     [NumSessions-1:0] spec_hit;
  logic     [NumSessions-1:0] note_hit;

  // Speculative record, written the cycle after its commit
  logic                       spec_valid_q;
  session_t                   spec_session_q;
  index_t                     spec_index_q;
  seq_t                       spec_seq_q;
  len_t                       spec_len_q;
  csum_t                      spec_sum_q;
  logic     [NumSessions-1:0] spec_write;

  // Ordinary commits wait here until their bytes are in the bank
  logic                       cq_live_q      [ QueueDepth];
  session_t                   cq_session_q   [ QueueDepth];
  index_t                     cq_index_q     [ QueueDepth];
  seq_t                       cq_seq_q       [ QueueDepth];
  len_t                       cq_len_q       [ QueueDepth];
  csum_t                      cq_sum_q       [ QueueDepth];
  logic     [      MarkW-1:0] cq_mark_q      [ QueueDepth];
  logic     [       QueueW:0] cq_wr_q;
  logic     [       QueueW:0] cq_rd_q;
  logic     [       QueueW:0] cq_used;
  logic     [     QueueW-1:0] cq_head;
  logic                       cq_flushed;
  logic                       cq_blocked;
  logic                       cq_pop;
  logic                       cq_release;
  logic     [NumSessions-1:0] cq_write;
  logic     [      MarkW-1:0] cq_lag;

  // Reclaim
  logic     [NumSessions-1:0] reclaim_req;
  logic     [NumSessions-1:0] reclaim_pick;
  logic     [NumSessions-1:0] pop_q;
  logic     [SessionIdxW-1:0] reclaim_ptr_q;

  // Record RAM ports
  logic                       ram_we         [    NumRams];
  logic     [   RamAddrW-1:0] ram_waddr      [    NumRams];
  logic     [ RecordBits-1:0] ram_wdata      [    NumRams];
  logic                       ram_re         [    NumRams];
  logic     [   RamAddrW-1:0] ram_raddr      [    NumRams];
  logic     [ RecordBits-1:0] ram_rdata      [    NumRams];
  logic     [NumSessions-1:0] unsent_fetch;
  logic     [NumSessions-1:0] head_fetch;
  logic     [NumSessions-1:0] unsent_fetch_q;
  logic     [NumSessions-1:0] head_fetch_q;

  function automatic logic [RamAddrW-1:0] ram_addr(input logic [PerRamW-1:0] slot,
                                                   input logic [RECORD_W-1:0] index);
    return {slot, index};
  endfunction

  function automatic logic [RecordBits-1:0] pack_record(input seq_t seq, input len_t len,
                                                        input csum_t sum);
    return {seq, len, sum};
  endfunction

  // Decode the inputs for every session
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      open_hit[s] = cmd_i.valid && (cmd_i.op == CMD_OPEN) && (cmd_i.session == session_t'(s));
      ord_hit[s] = ord_commit_i.valid && (ord_commit_i.session == session_t'(s));
      spec_hit[s] = spec_commit_i.valid && (spec_commit_i.session == session_t'(s));
      note_hit[s] = tx_note_i.valid && !tx_note_i.aborted && (tx_note_i.cls == CLS_DATA) &&
                    (tx_note_i.session == session_t'(s));
    end
  end

  // Hold the speculative record for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_valid_q <= 1'b0;
    end else begin
      spec_valid_q <= spec_commit_i.valid && !open_hit[spec_commit_i.session];
    end
  end

  always_ff @(posedge clk_i) begin
    spec_session_q <= spec_commit_i.session;
    spec_index_q   <= tail_q[spec_commit_i.session];
    spec_seq_q     <= spec_commit_i.seq;
    spec_len_q     <= spec_commit_i.len;
    spec_sum_q     <= spec_commit_i.sum;
  end

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      spec_write[s] = spec_valid_q && (spec_session_q == session_t'(s));
    end
  end

  // Queue ordinary commits behind their bank writes
  assign cq_used = cq_wr_q - cq_rd_q;
  assign cq_head = cq_rd_q[QueueW-1:0];
  assign ing_allow_o = cq_used <= (QueueW + 1)'(QueueDepth - 3);
  assign cq_lag = ing_done_i - cq_mark_q[cq_head];
  assign cq_flushed = !cq_lag[MarkW-1];
  assign cq_blocked = spec_valid_q &&
                      (spec_session_q[SESSION_W-1:PerRamW] == cq_session_q[cq_head][SESSION_W-1:PerRamW]);
  assign cq_pop = (cq_used != '0) && (!cq_live_q[cq_head] || (cq_flushed && !cq_blocked));
  assign cq_release = cq_pop && cq_live_q[cq_head];

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      cq_write[s] = cq_release && (cq_session_q[cq_head] == session_t'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_wr_q <= '0;
      cq_rd_q <= '0;
      for (int e = 0; e < QueueDepth; e++) begin
        cq_live_q[e] <= 1'b0;
      end
    end else begin
      cq_rd_q <= cq_rd_q + (QueueW + 1)'(cq_pop);
      for (int e = 0; e < QueueDepth; e++) begin
        if (cmd_i.valid && (cmd_i.op == CMD_OPEN) && (cq_session_q[e] == cmd_i.session)) begin
          cq_live_q[e] <= 1'b0;
        end
      end
      if (ord_commit_i.valid) begin
        cq_wr_q <= cq_wr_q + 1'b1;
        cq_live_q[cq_wr_q[QueueW-1:0]] <= !open_hit[ord_commit_i.session];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ord_commit_i.valid) begin
      cq_session_q[cq_wr_q[QueueW-1:0]] <= ord_commit_i.session;
      cq_index_q[cq_wr_q[QueueW-1:0]]   <= tail_q[ord_commit_i.session];
      cq_seq_q[cq_wr_q[QueueW-1:0]]     <= ord_commit_i.seq;
      cq_len_q[cq_wr_q[QueueW-1:0]]     <= ord_commit_i.len;
      cq_sum_q[cq_wr_q[QueueW-1:0]]     <= ord_commit_i.sum;
      cq_mark_q[cq_wr_q[QueueW-1:0]]    <= ing_mark_i;
    end
  end

  // Write records, speculative first
  always_comb begin
    for (int r = 0; r < NumRams; r++) begin
      ram_we[r] = 1'b0;
      ram_waddr[r] =
          ram_addr(cq_session_q[cq_head][PerRamW-1:0], cq_index_q[cq_head][RECORD_W-1:0]);
      ram_wdata[r] = pack_record(cq_seq_q[cq_head], cq_len_q[cq_head], cq_sum_q[cq_head]);
      if (spec_valid_q && (spec_session_q[SESSION_W-1:PerRamW] == (SESSION_W - PerRamW)'(r))) begin
        ram_we[r]    = 1'b1;
        ram_waddr[r] = ram_addr(spec_session_q[PerRamW-1:0], spec_index_q[RECORD_W-1:0]);
        ram_wdata[r] = pack_record(spec_seq_q, spec_len_q, spec_sum_q);
      end else if (cq_release && (cq_session_q[cq_head][SESSION_W-1:PerRamW] == (SESSION_W - PerRamW)'(r))) begin
        ram_we[r] = 1'b1;
      end
    end
  end

  // Fetch the next unsent and the head record, rotating among the sessions of a RAM
  for (genvar r = 0; r < NumRams; r++) begin : g_fetch
    localparam int unsigned First = r * PerRam;
    localparam int unsigned Last = ((First + PerRam) < NumSessions) ? (First + PerRam) :
                                   NumSessions;
    localparam int unsigned Slots = 2 * PerRam;

    logic [Slots-1:0] want;
    logic [Slots-1:0] masked;
    logic [Slots-1:0] chosen;
    logic [Slots-1:0] grant;
    logic [PickW-1:0] ptr_q;

    logic walk_hit;

    // A retransmission fetch takes the read port for its cycle
    assign walk_hit = walk_fetch_i && (walk_session_i[SESSION_W-1:PerRamW] ==
                                       (SESSION_W - PerRamW)'(r));

    always_comb begin
      want = '0;
      for (int unsigned s = First; s < Last; s++) begin
        want[2*(s-First)]   = !unsent_valid_q[s] && !unsent_fetch_q[s] && !opened_q[s] &&
                              (sent_q[s] != ready_q[s]);
        want[2*(s-First)+1] = !head_valid_q[s] && !head_fetch_q[s] && !pop_q[s] &&
                              !opened_q[s] && (head_q[s] != ready_q[s]);
      end
      masked = want & ~((Slots'(1) << ptr_q) - Slots'(1));
      chosen = (masked != '0) ? masked : want;
      grant  = walk_hit ? '0 : (chosen & (~chosen + Slots'(1)));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr_q <= '0;
      end else if (want != '0) begin
        ptr_q <= ptr_q + 1'b1;
      end
    end

    always_comb begin
      ram_re[r]    = (want != '0) || walk_hit;
      ram_raddr[r] = ram_addr(walk_session_i[PerRamW-1:0], walk_index_i);
      for (int unsigned s = First; s < Last; s++) begin
        unsent_fetch[s] = grant[2*(s-First)];
        head_fetch[s]   = grant[2*(s-First)+1];
        if (unsent_fetch[s]) begin
          ram_raddr[r] = ram_addr(PerRamW'(s), sent_q[s][RECORD_W-1:0]);
        end
        if (head_fetch[s]) begin
          ram_raddr[r] = ram_addr(PerRamW'(s), head_q[s][RECORD_W-1:0]);
        end
      end
    end

    yl_ram_1r1w #(
        .Depth(RamDepth),
        .Width(RecordBits)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (ram_re[r]),
        .raddr_i(ram_raddr[r]),
        .rdata_o(ram_rdata[r]),
        .we_i   (ram_we[r]),
        .waddr_i(ram_waddr[r]),
        .wdata_i(ram_wdata[r])
    );

    `YL_ASSERT(a_grant_onehot, $onehot0(grant), clk_i, rst_ni)
  end

  // Pick one fully acknowledged head a cycle
  always_comb begin
    logic [NumSessions-1:0] masked;
    logic [NumSessions-1:0] chosen;
    reclaim_req = acked_q & ~pop_q & ~hold_i;
    masked = reclaim_req & ~((NumSessions'(1) << reclaim_ptr_q) - NumSessions'(1));
    chosen = (masked != '0) ? masked : reclaim_req;
    reclaim_pick = chosen & (~chosen + NumSessions'(1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q         <= '0;
      reclaim_ptr_q <= '0;
    end else begin
      pop_q <= reclaim_pick & ~open_hit;
      if (reclaim_req != '0) begin
        reclaim_ptr_q <= reclaim_ptr_q + 1'b1;
      end
    end
  end

  // Per-session ring state
  for (genvar s = 0; s < NumSessions; s++) begin : g_session
    localparam int unsigned Ram = s >> PerRamW;

    index_t                   tail_d;
    index_t                   head_d;
    offset_t                  tail_off_d;
    offset_t                  base_off_d;
    logic    [RecordBits-1:0] record;

    assign record = ram_rdata[Ram];

    always_comb begin
      tail_d = tail_q[s] + index_t'(ord_hit[s]) + index_t'(spec_hit[s]);
      head_d = head_q[s] + index_t'(pop_q[s]);

      tail_off_d = tail_off_q[s];
      if (ord_hit[s]) begin
        tail_off_d = ord_commit_i.seq[FREE_W-1:0] + ord_commit_i.len[FREE_W-1:0];
      end else if (spec_hit[s]) begin
        tail_off_d = spec_commit_i.seq[FREE_W-1:0] + spec_commit_i.len[FREE_W-1:0];
      end else if (sync_q[s]) begin
        tail_off_d = status_i[s].commit_tail[FREE_W-1:0];
      end

      base_off_d = base_off_q[s];
      if (sync_q[s]) begin
        base_off_d = status_i[s].commit_tail[FREE_W-1:0];
      end else if (pop_q[s]) begin
        base_off_d = head_end_q[s][FREE_W-1:0];
      end
    end

    // Indices and room
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[s]      <= '0;
        sent_q[s]      <= '0;
        ready_q[s]     <= '0;
        tail_q[s]      <= '0;
        tail_off_q[s]  <= '0;
        base_off_q[s]  <= '0;
        sync_q[s]      <= 1'b0;
        opened_q[s]    <= 1'b0;
        bank_free_q[s] <= '0;
        rec_free_q[s]  <= '0;
      end else if (open_hit[s]) begin
        head_q[s]      <= '0;
        sent_q[s]      <= '0;
        ready_q[s]     <= '0;
        tail_q[s]      <= '0;
        sync_q[s]      <= 1'b1;
        opened_q[s]    <= 1'b1;
        bank_free_q[s] <= '0;
        rec_free_q[s]  <= (RECORD_W + 1)'(NUM_RECORDS);
      end else begin
        head_q[s]      <= head_d;
        sent_q[s]      <= sent_q[s] + index_t'(note_hit[s]) + index_t'(spec_write[s]);
        ready_q[s]     <= ready_q[s] + index_t'(cq_write[s]) + index_t'(spec_write[s]);
        tail_q[s]      <= tail_d;
        tail_off_q[s]  <= tail_off_d;
        base_off_q[s]  <= base_off_d;
        sync_q[s]      <= 1'b0;
        opened_q[s]    <= 1'b0;
        bank_free_q[s] <= offset_t'(BANK_BYTES) + {base_off_d[FREE_W-1:4], 4'd0} - tail_off_d;
        rec_free_q[s]  <= (RECORD_W + 1)'(NUM_RECORDS) - (tail_d - head_d);
      end
    end

    // Next unsent record
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        unsent_valid_q[s] <= 1'b0;
        unsent_fetch_q[s] <= 1'b0;
      end else begin
        unsent_fetch_q[s] <= unsent_fetch[s];
        if (open_hit[s] || note_hit[s]) begin
          unsent_valid_q[s] <= 1'b0;
        end else if (unsent_fetch_q[s] && !opened_q[s]) begin
          unsent_valid_q[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (unsent_fetch_q[s]) begin
        unsent_len_q[s] <= record[31:16];
        unsent_sum_q[s] <= record[15:0];
      end
    end

    // Head record and its acknowledgement
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[s] <= 1'b0;
        head_fetch_q[s] <= 1'b0;
        acked_q[s]      <= 1'b0;
      end else begin
        head_fetch_q[s] <= head_fetch[s];
        if (open_hit[s] || pop_q[s]) begin
          head_valid_q[s] <= 1'b0;
        end else if (head_fetch_q[s] && !opened_q[s]) begin
          head_valid_q[s] <= 1'b1;
        end
        acked_q[s] <= head_valid_q[s] && !pop_q[s] && !open_hit[s] && ($signed(
            status_i[s].snd_una - head_end_q[s]
        ) >= 0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_fetch_q[s]) begin
        head_end_q[s] <= record[63:32] + seq_t'(record[31:16]);
      end
    end

    `YL_ASSERT(a_one_commit, !(ord_hit[s] && spec_hit[s]), clk_i, rst_ni)
    `YL_ASSERT(a_ring_room, (ord_hit[s] || spec_hit[s]) |-> (rec_free_q[s] != '0), clk_i, rst_ni)
    `YL_ASSERT(a_commit_contiguous,
               (ord_hit[s] && !sync_q[s]) |-> (ord_commit_i.seq[FREE_W-1:0] == tail_off_q[s]),
               clk_i, rst_ni)
    `YL_ASSERT(a_spec_contiguous,
               (spec_hit[s] && !sync_q[s]) |-> (spec_commit_i.seq[FREE_W-1:0] == tail_off_q[s]),
               clk_i, rst_ni)
    `YL_ASSERT(a_spec_all_sent, spec_write[s] |-> (sent_q[s] == ready_q[s]), clk_i, rst_ni)
    `YL_ASSERT(a_note_cached,
               note_hit[s] |-> (unsent_valid_q[s] && (tx_note_i.len == unsent_len_q[s])), clk_i,
               rst_ni)
    `YL_ASSERT(a_order,
               ((sent_q[s] - head_q[s]) <= (ready_q[s] - head_q[s])) &&
               ((ready_q[s] - head_q[s]) <= (tail_q[s] - head_q[s])) &&
               ((tail_q[s] - head_q[s]) <= index_t'(NUM_RECORDS)),
               clk_i, rst_ni)
  end

  logic unused_note;
  assign unused_note = ^{tx_note_i.kind, tx_note_i.seq, tx_note_i.ack};

  // Return the retransmission fetch from its RAM
  logic [SESSION_W-PerRamW-1:0] walk_ram_q;

  always_ff @(posedge clk_i) begin
    walk_ram_q <= walk_session_i[SESSION_W-1:PerRamW];
  end

  assign walk_record_o  = ram_rdata[walk_ram_q];
  assign head_o         = head_q;
  assign sent_o         = sent_q;

  assign unsent_valid_o = unsent_valid_q;
  assign unsent_len_o   = unsent_len_q;
  assign unsent_sum_o   = unsent_sum_q;
  assign bank_free_o    = bank_free_q;
  assign rec_free_o     = rec_free_q;

  `YL_ASSERT(a_queue_room, ord_commit_i.valid |-> (cq_used < (QueueW + 1)'(QueueDepth)), clk_i,
             rst_ni)
  `YL_ASSERT(a_release_in_order,
             cq_release |-> (cq_index_q[cq_head] == ready_q[cq_session_q[cq_head]]), clk_i, rst_ni)
  `YL_ASSERT(a_spec_in_order, spec_valid_q |-> (spec_index_q == ready_q[spec_session_q]), clk_i,
             rst_ni)

endmodule
