// Order ingress

`include "yl_assert.svh"

module yl_host_ingress
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input logic clk_i,
    input logic rst_ni,

    // Order path
    input  logic            s_order_tvalid_i,
    output logic            s_order_tready_o,
    input  logic     [63:0] s_order_tdata_i,
    input  logic     [ 7:0] s_order_tkeep_i,
    input  logic            s_order_tlast_i,
    input  session_t        s_order_tdest_i,

    // Session state
    input ing_status_t                   status_i   [NumSessions],
    input logic        [NumSessions-1:0] spec_busy_i,
    input logic        [     FREE_W-1:0] bank_free_i[NumSessions],
    input logic        [     RECORD_W:0] rec_free_i [NumSessions],
    input kill_t                         kill_i,

    // Bank writes and commits
    output logic    [NumSessions-1:0] ing_open_o,
    output kill_t                     ing_claim_o,
    output logic                      ing_valid_o,
    output ing_wr_t                   ing_o,
    input  logic                      ing_ready_i,
    output commit_t                   ord_commit_o,

    // Dropped packets, at most one from each source a cycle
    output evt_t drop_o[2]
);

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    session_t    dest;
  } beat_t;

  typedef struct packed {
    ing_wr_t wr;
    seq_t    seq;
    len_t    len;
    logic    killed;
    logic    cut;
  } out_t;

  typedef struct packed {
    session_t session;
    logic     first;
    logic     last;
    seq_t     seq;
    len_t     len;
    logic     killed;
    logic     cut;
  } meta_t;

  localparam int unsigned OpenW = 3;

  typedef logic signed [LEN_W+2:0] margin_t;
  typedef logic signed [RECORD_W+1:0] rec_margin_t;

  // Byte count of a keep that is contiguous from lane 0
  function automatic logic [3:0] keep_bytes(logic [7:0] keep);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < 8; i++) begin
      if (keep[i]) begin
        count = 4'(i + 1);
      end
    end
    return count;
  endfunction

  function automatic logic keep_contiguous(logic [7:0] keep);
    return keep[0] && ((keep & (keep + 8'd1)) == 8'd0);
  endfunction

  function automatic logic [7:0] bytes_keep(len_t count);
    return (count >= len_t'(8)) ? 8'hFF : 8'((9'd1 << count[2:0]) - 9'd1);
  endfunction

  function automatic logic kill_hit(kill_t kill, session_t session);
    return kill.valid && kill.session == session;
  endfunction

  // Enable the port one cycle after reset
  logic en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
    end else begin
      en_q <= 1'b1;
    end
  end

  // Input register with skid
  logic  in_valid_q;
  logic  in_first_q;
  beat_t in_q;
  logic  skid_valid_q;
  beat_t skid_q;
  logic  next_first_q;
  kill_t claim_q;

  logic  port_fire;
  beat_t port_beat;
  logic  pop;
  logic  in_load;
  logic  in_valid_d;
  beat_t in_d;

  assign s_order_tready_o = en_q && !skid_valid_q;
  assign port_fire = s_order_tvalid_i && s_order_tready_o;
  assign port_beat = '{
          data: s_order_tdata_i,
          keep: s_order_tkeep_i,
          last: s_order_tlast_i,
          dest: s_order_tdest_i
      };
  assign in_load = !in_valid_q || pop;

  always_comb begin
    in_valid_d = in_valid_q;
    in_d       = in_q;
    if (in_load) begin
      in_valid_d = skid_valid_q || port_fire;
      in_d       = skid_valid_q ? skid_q : port_beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      in_first_q   <= 1'b1;
      skid_valid_q <= 1'b0;
      next_first_q <= 1'b1;
      claim_q      <= '0;
    end else begin
      in_valid_q <= in_valid_d;
      if (in_load && in_valid_d) begin
        in_first_q   <= next_first_q;
        next_first_q <= in_d.last;
      end
      if (skid_valid_q) begin
        skid_valid_q <= !in_load;
      end else begin
        skid_valid_q <= port_fire && !in_load;
      end
      claim_q.valid   <= in_valid_d && (in_load ? next_first_q : in_first_q);
      claim_q.session <= in_d.dest;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_load) begin
      in_q <= in_d;
    end
    if (!skid_valid_q && port_fire && !in_load) begin
      skid_q <= port_beat;
    end
  end

  assign ing_claim_o = claim_q;

  // Registered session views
  logic  [NumSessions-1:0] spec_busy_q;
  kill_t                   kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_busy_q <= '0;
      kill_q      <= '0;
    end else begin
      spec_busy_q <= spec_busy_i;
      kill_q      <= kill_i;
    end
  end

  // Packets taken whose commit is not yet in the session state
  logic        [ OpenW-1:0] open_count_q     [NumSessions];
  seq_t                     own_tail_q       [NumSessions];
  logic        [FREE_W-1:0] used_q           [NumSessions];
  logic        [RECORD_W:0] records_q        [NumSessions];
  margin_t                  byte_margin_q    [NumSessions];
  rec_margin_t              rec_margin_q     [NumSessions];

  // Packet ended in the previous cycle
  logic                     end_valid_q;
  logic                     end_counted_q;
  session_t                 end_session_q;
  seq_t                     end_seq_q;
  len_t                     end_len_q;

  // Packet finished at the commit stage
  logic                     finish_counted_q;
  logic        [FREE_W-1:0] finish_len_q;
  kill_t                    finish_q;

  // Session of the head beat
  logic                     sel_state_ok;
  logic                     sel_spec_ok;
  logic                     sel_open;
  seq_t                     sel_status_tail;
  seq_t                     sel_own_tail;
  margin_t                  sel_byte_margin;
  rec_margin_t              sel_rec_margin;
  len_t                     sel_mss;

  always_comb begin
    sel_state_ok    = 1'b0;
    sel_spec_ok     = 1'b0;
    sel_open        = 1'b0;
    sel_status_tail = '0;
    sel_own_tail    = '0;
    sel_byte_margin = '0;
    sel_rec_margin  = '0;
    sel_mss         = '0;
    for (int s = 0; s < NumSessions; s++) begin
      if (int'(in_q.dest) == s) begin
        sel_state_ok    = status_i[s].state == TCP_ESTABLISHED && !status_i[s].close_pending;
        sel_spec_ok     = !spec_busy_i[s] && !spec_busy_q[s];
        sel_open        = open_count_q[s] != '0;
        sel_status_tail = status_i[s].commit_tail;
        sel_own_tail    = own_tail_q[s];
        sel_byte_margin = byte_margin_q[s];
        sel_rec_margin  = rec_margin_q[s];
        sel_mss         = status_i[s].eff_mss;
      end
    end
  end

  // Bypass the packets of the session that are not yet committed
  logic    follow;
  logic    follow_counted;
  seq_t    head_tail;
  margin_t recent_len;
  logic    room_ok;

  always_comb begin
    follow         = end_valid_q && end_session_q == in_q.dest;
    follow_counted = follow && end_counted_q;
    if (follow) begin
      head_tail = end_seq_q;
    end else if (sel_open) begin
      head_tail = sel_own_tail;
    end else begin
      head_tail = sel_status_tail;
    end
    recent_len = follow_counted ? margin_t'(end_len_q) : '0;
    room_ok    = sel_byte_margin >= recent_len &&
                 sel_rec_margin > (follow_counted ? rec_margin_t'(1) : rec_margin_t'(0));
  end

  // Packet in progress
  logic     pkt_admit_q;
  session_t pkt_session_q;
  seq_t     pkt_seq_q;
  seq_t     pkt_next_q;
  len_t     pkt_len_q;
  len_t     pkt_rem_q;
  logic     pkt_killed_q;

  // Out register towards the banks
  logic     out_valid_q;
  out_t     out_q;
  logic     out_free;
  logic     accept;

  assign accept   = out_valid_q && ing_ready_i;
  assign out_free = !out_valid_q || ing_ready_i;

  // Decide the head beat
  logic        [3:0] bytes;
  logic              keep_ok;
  logic              state_ok;
  logic              admit;
  logic              fits;
  logic              cut;
  logic              forward;
  logic              take;
  logic              drop_here;
  logic              discard;
  order_drop_e       reason;
  seq_t              next_seq;
  out_t              out_d;

  always_comb begin
    bytes = keep_bytes(in_q.keep);
    keep_ok = in_q.last ? keep_contiguous(in_q.keep) : in_q.keep == 8'hFF;
    state_ok = sel_state_ok && !kill_hit(kill_i, in_q.dest) && !kill_hit(kill_q, in_q.dest) &&
        int'(in_q.dest) < NumSessions;
    admit    = state_ok && sel_spec_ok && room_ok && keep_ok &&
        ({{(LEN_W - 4) {1'b0}}, bytes} < sel_mss ||
         ({{(LEN_W - 4) {1'b0}}, bytes} == sel_mss && in_q.last));
    // Close a packet that breaks the MSS or the keep rule with a last beat trimmed to the room
    // left, because the bank writer needs every stream closed and no byte may land past the room.
    // A non-last beat that fills the MSS exactly is cut as well, since a further beat must follow.
    fits = keep_ok && ({{(LEN_W - 4) {1'b0}}, bytes} < pkt_rem_q ||
                       ({{(LEN_W - 4) {1'b0}}, bytes} == pkt_rem_q && in_q.last));
    cut = !in_first_q && !fits;

    if (!state_ok) begin
      reason = ODROP_STATE;
    end else if (!sel_spec_ok) begin
      reason = ODROP_SPEC;
    end else if (!room_ok) begin
      reason = ODROP_ROOM;
    end else begin
      reason = ODROP_OVERMSS;
    end

    forward   = 1'b0;
    drop_here = 1'b0;
    discard   = 1'b0;
    if (in_valid_q) begin
      if (in_first_q) begin
        forward   = admit;
        drop_here = !admit;
      end else if (pkt_admit_q) begin
        forward = 1'b1;
      end else begin
        discard = 1'b1;
      end
    end
    take             = forward && out_free;
    pop              = take || drop_here || discard;
    next_seq         = (in_first_q ? head_tail : pkt_next_q) + seq_t'(bytes);

    out_d.wr.session = in_first_q ? in_q.dest : pkt_session_q;
    out_d.wr.first   = in_first_q;
    out_d.wr.last    = in_q.last || cut;
    out_d.wr.offset  = in_first_q ? head_tail[BANK_OFFSET_W-1:0] : pkt_next_q[BANK_OFFSET_W-1:0];
    out_d.wr.keep    = cut ? bytes_keep(pkt_rem_q) : in_q.keep;
    out_d.wr.data    = in_q.data;
    out_d.seq        = in_first_q ? head_tail : pkt_seq_q;
    out_d.len        = (in_first_q ? '0 : pkt_len_q) + {{(LEN_W - 4) {1'b0}}, bytes};
    out_d.killed     = !in_first_q && (pkt_killed_q || kill_hit(kill_i, pkt_session_q));
    out_d.cut        = cut;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_admit_q   <= 1'b0;
      pkt_session_q <= '0;
      pkt_seq_q     <= '0;
      pkt_next_q    <= '0;
      pkt_len_q     <= '0;
      pkt_rem_q     <= '0;
      pkt_killed_q  <= 1'b0;
    end else begin
      if (pkt_admit_q && kill_hit(kill_i, pkt_session_q)) begin
        pkt_killed_q <= 1'b1;
      end
      if (pop) begin
        if (in_first_q) begin
          pkt_admit_q   <= forward && !in_q.last;
          pkt_session_q <= in_q.dest;
          pkt_seq_q     <= head_tail;
          pkt_next_q    <= next_seq;
          pkt_len_q     <= out_d.len;
          pkt_rem_q     <= sel_mss - {{(LEN_W - 4) {1'b0}}, bytes};
          pkt_killed_q  <= 1'b0;
        end else if (forward) begin
          pkt_admit_q <= !in_q.last && !cut;
          pkt_next_q  <= next_seq;
          pkt_len_q   <= out_d.len;
          pkt_rem_q   <= pkt_rem_q - {{(LEN_W - 4) {1'b0}}, bytes};
        end else begin
          pkt_admit_q <= 1'b0;
        end
      end
    end
  end

  // Note the end of every packet taken, a cut packet keeps the tail where it was
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q   <= 1'b0;
      end_counted_q <= 1'b0;
      end_session_q <= '0;
      end_seq_q     <= '0;
      end_len_q     <= '0;
    end else begin
      end_valid_q   <= take && out_d.wr.last;
      end_counted_q <= !cut;
      end_session_q <= out_d.wr.session;
      end_seq_q     <= cut ? pkt_seq_q : next_seq;
      end_len_q     <= out_d.len;
    end
  end

  // Track each session's own tail, bytes and records until the commit shows in its state.
  // The margins are registered from bank_free and rec_free with the packet that ended in the
  // previous cycle left out, and the decision takes that one off, so no stage holds two adds.
  for (genvar s = 0; s < NumSessions; s++) begin : g_session
    logic              started;
    logic              ended;
    logic              counted;
    logic              finished;
    logic              released;
    logic [FREE_W-1:0] added;
    logic [FREE_W-1:0] removed;

    assign started  = take && in_first_q && int'(in_q.dest) == s;
    assign ended    = end_valid_q && int'(end_session_q) == s;
    assign counted  = ended && end_counted_q;
    assign finished = finish_q.valid && int'(finish_q.session) == s;
    assign released = finished && finish_counted_q;
    assign added    = counted ? FREE_W'(end_len_q) : '0;
    assign removed  = released ? finish_len_q : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_count_q[s]  <= '0;
        own_tail_q[s]    <= '0;
        used_q[s]        <= '0;
        records_q[s]     <= '0;
        byte_margin_q[s] <= '0;
        rec_margin_q[s]  <= '0;
      end else begin
        open_count_q[s] <= open_count_q[s] + OpenW'(started) - OpenW'(finished);
        if (ended) begin
          own_tail_q[s] <= end_seq_q;
        end
        used_q[s] <= used_q[s] + added - removed;
        records_q[s] <= records_q[s] + (RECORD_W + 1)'(counted) - (RECORD_W + 1)'(released);
        byte_margin_q[s] <= margin_t'(bank_free_i[s]) - margin_t'(status_i[s].eff_mss) -
                            margin_t'(used_q[s]) - margin_t'(added);
        rec_margin_q[s]  <= rec_margin_t'(rec_free_i[s]) - rec_margin_t'(records_q[s]) -
                            rec_margin_t'(counted);
      end
    end

    `YL_ASSERT(a_open_count, !(started && open_count_q[s] == '1), clk_i, rst_ni)
    `YL_ASSERT(a_finish_open, finished |-> open_count_q[s] != '0, clk_i, rst_ni)
    `YL_ASSERT(a_idle_empty, open_count_q[s] == '0 |-> used_q[s] == '0 && records_q[s] == '0, clk_i,
               rst_ni)
  end

  // Out register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      if (forward && out_free) begin
        out_valid_q <= 1'b1;
        out_q       <= out_d;
      end else begin
        if (ing_ready_i) begin
          out_valid_q <= 1'b0;
        end
        if (kill_hit(kill_i, out_q.wr.session)) begin
          out_q.killed <= 1'b1;
        end
      end
    end
  end

  assign ing_valid_o = out_valid_q;
  assign ing_o       = out_q.wr;

  // Sum pipeline from the accepted beats
  logic         k1_valid_q;
  meta_t        k1_q;
  logic  [16:0] k1_sum_lo_q;
  logic  [16:0] k1_sum_hi_q;
  logic         k2_valid_q;
  meta_t        k2_q;
  logic  [31:0] acc_q;
  logic  [15:0] word        [4];

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      word[j][15:8] = out_q.wr.keep[2*j] ? out_q.wr.data[16*j+:8] : 8'h00;
      word[j][7:0]  = out_q.wr.keep[2*j+1] ? out_q.wr.data[16*j+8+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k1_valid_q <= 1'b0;
      k2_valid_q <= 1'b0;
    end else begin
      k1_valid_q <= accept;
      k2_valid_q <= k1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      k1_q.session <= out_q.wr.session;
      k1_q.first   <= out_q.wr.first;
      k1_q.last    <= out_q.wr.last;
      k1_q.seq     <= out_q.seq;
      k1_q.len     <= out_q.len;
      k1_q.killed  <= out_q.killed || kill_hit(kill_i, out_q.wr.session);
      k1_q.cut     <= out_q.cut;
      k1_sum_lo_q  <= {1'b0, word[0]} + {1'b0, word[1]};
      k1_sum_hi_q  <= {1'b0, word[2]} + {1'b0, word[3]};
    end
    if (k1_valid_q) begin
      k2_q        <= k1_q;
      k2_q.killed <= k1_q.killed || kill_hit(kill_i, k1_q.session);
      acc_q       <= (k1_q.first ? 32'd0 : acc_q) + {15'd0, k1_sum_lo_q} + {15'd0, k1_sum_hi_q};
    end
  end

  // Commit, or drop a packet whose session was killed
  commit_t commit_q;
  evt_t    drop_a_q;
  evt_t    drop_b_q;
  logic    finish;
  logic    killed_now;

  assign finish = k2_valid_q && k2_q.last;

  logic unused_k2_first;
  assign unused_k2_first = k2_q.first;
  assign killed_now = k2_q.killed || kill_hit(kill_i, k2_q.session);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q         <= '0;
      finish_q         <= '0;
      finish_counted_q <= 1'b0;
      finish_len_q     <= '0;
      drop_a_q         <= '0;
      drop_b_q         <= '0;
    end else begin
      commit_q <= '{
          valid: finish && !killed_now && !k2_q.cut,
          session: k2_q.session,
          seq: k2_q.seq,
          len: k2_q.len,
          sum: csum_fold(acc_q)
      };
      finish_q.valid <= finish;
      finish_q.session <= k2_q.session;
      finish_counted_q <= !k2_q.cut;
      finish_len_q <= k2_q.len[FREE_W-1:0];

      drop_a_q.valid <= drop_here;
      drop_a_q.session <= in_q.dest;
      drop_a_q.code <= EVT_ORDER_DROPPED;
      drop_a_q.reason <= 8'(1) << reason;

      drop_b_q.valid <= finish && (killed_now || k2_q.cut);
      drop_b_q.session <= k2_q.session;
      drop_b_q.code <= EVT_ORDER_DROPPED;
      drop_b_q.reason <= 8'(1) << (killed_now ? ODROP_STATE : ODROP_OVERMSS);
    end
  end

  assign ord_commit_o = commit_q;
  assign drop_o[0]    = drop_a_q;
  assign drop_o[1]    = drop_b_q;

  // Track the stream towards the banks
  logic stream_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q <= 1'b0;
    end else if (accept) begin
      stream_open_q <= !out_q.wr.last;
    end
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_open
    assign ing_open_o[s] = open_count_q[s] != '0;
  end

  // Handshakes and ownership
  `YL_ASSERT(a_ing_stable, ing_valid_o && !ing_ready_i |=> ing_valid_o && $stable(ing_o), clk_i,
             rst_ni)
  `YL_ASSERT(a_ing_open, ing_valid_o |-> ing_open_o[ing_o.session], clk_i, rst_ni)
  `YL_ASSERT(a_commit_open, ord_commit_o.valid |-> ing_open_o[ord_commit_o.session], clk_i, rst_ni)
  `YL_ASSERT(a_commit_len, ord_commit_o.valid |-> ord_commit_o.len != '0, clk_i, rst_ni)
  `YL_ASSERT(a_order_stable,
             s_order_tvalid_i && !s_order_tready_o |=> s_order_tvalid_i && $stable
             ({s_order_tdata_i, s_order_tkeep_i, s_order_tlast_i, s_order_tdest_i}), clk_i, rst_ni)
  `YL_ASSERT(a_stream_pairs, accept |-> out_q.wr.first == !stream_open_q, clk_i, rst_ni)
  `YL_ASSERT(a_cut_in_room, forward && cut |-> pkt_rem_q != '0, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_ready_known, {s_order_tready_o, ing_valid_o, ord_commit_o.valid}, clk_i,
                   rst_ni)

endmodule
