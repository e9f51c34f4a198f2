// Transmit scheduler

`include "yl_assert.svh"

module yl_tx_sched
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS,
    parameter int unsigned AgeLimit = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            tick_i,
    input  global_cfg_t                     cfg_i,
    input  cmd_t                            cmd_i,
    input  kill_t                           kill_i,
    input  sched_status_t                   status_i               [NumSessions],
    input  seq_t                            iss_i                  [NumSessions],
    input  logic          [NumSessions-1:0] data_req_i,
    input  logic          [NumSessions-1:0] ctl_req_i,
    input  ctl_kind_e                       ctl_kind_i             [NumSessions],
    input  logic          [NumSessions-1:0] rst_answer_i,
    input  seq_t                            rst_seq_i              [NumSessions],
    input  len_t                            unsent_len_i           [NumSessions],
    input  csum_t                           unsent_sum_i           [NumSessions],
    input  logic                            rtx_req_valid_i,
    input  tx_desc_t                        rtx_req_i,
    output logic                            rtx_req_pop_o,
    output logic                            rtx_withdrawn_o,
    output session_t                        rtx_withdrawn_session_o,
    input  logic          [NumSessions-1:0] hdr_valid_i,
    input  spec_sched_t                     spec_i,
    output logic                            prep_valid_o,
    output tx_desc_t                        prep_desc_o,
    output logic                            prep_withdraw_o,
    input  logic                            prep_ready_i,
    input  logic                            prep_done_i,
    input  seq_t                            frame_ack_i,
    input  logic                            start_ok_next_i,
    input  tx_end_t                         tx_end_i,
    output logic                            tx_start_o,
    output logic                            tx_start_spec_o,
    output tx_note_t                        tx_note_o,
    output tx_take_t                        tx_take_o,
    output logic          [NumSessions-1:0] in_flight_o
);

  localparam int unsigned AgeW = $clog2(AgeLimit + 1);
  localparam int unsigned RtxHoldCycles = 2;

  // Below 2, control can starve while retransmit and data age in turn
  if (AgeLimit < 2) begin : g_bad_age_limit
    $error("AgeLimit must be at least 2");
  end

  // Class slots for aging, in priority order
  localparam int unsigned NumClasses = 3;
  localparam int unsigned SlotRtx = 0;
  localparam int unsigned SlotData = 1;
  localparam int unsigned SlotCtrl = 2;

  typedef struct packed {
    logic     found;
    session_t session;
  } pick_t;

  typedef struct packed {
    tx_class_e cls;
    ctl_kind_e kind;
    session_t  session;
    seq_t      seq;
    len_t      len;
  } frame_t;

  typedef struct packed {
    logic      valid;
    tx_class_e cls;
    ctl_kind_e kind;
    session_t  session;
    seq_t      answer_seq;
    tx_desc_t  rtx_desc;
  } sel_t;

  // Lowest requesting session at or above the pointer, else the lowest overall
  function automatic pick_t rr_pick(logic [NumSessions-1:0] req, session_t ptr);
    pick_t pick;
    pick = '0;
    for (int i = NumSessions - 1; i >= 0; i--) begin
      if (req[i]) begin
        pick.found   = 1'b1;
        pick.session = session_t'(i);
      end
    end
    for (int i = NumSessions - 1; i >= 0; i--) begin
      if (req[i] && session_t'(i) >= ptr) begin
        pick.session = session_t'(i);
      end
    end
    return pick;
  endfunction

  // Request registers
  logic      [NumSessions-1:0] data_req_q;
  logic      [NumSessions-1:0] ctl_req_q;
  ctl_kind_e                   ctl_kind_q      [NumSessions];
  logic                        rtx_req_valid_q;
  tx_desc_t                    rtx_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_req_q      <= '0;
      ctl_req_q       <= '0;
      rtx_req_valid_q <= 1'b0;
      rtx_req_q       <= '0;
      for (int s = 0; s < NumSessions; s++) begin
        ctl_kind_q[s] <= CTL_ACK;
      end
    end else begin
      data_req_q      <= data_req_i;
      ctl_req_q       <= ctl_req_i;
      rtx_req_valid_q <= rtx_req_valid_i;
      rtx_req_q       <= rtx_req_i;

      // Mark the SYN_SENT answer, which leaves without ACK and is no kill
      for (int s = 0; s < NumSessions; s++) begin
        ctl_kind_q[s] <= (ctl_kind_i[s] == CTL_RST && rst_answer_i[s]) ? CTL_RST_ANSWER :
            ctl_kind_i[s];
      end
    end
  end

  // Sessions held back: killed ones until their next OPEN, the armed one while it is staged
  logic [NumSessions-1:0] killed_q;
  logic [NumSessions-1:0] kill_now;
  logic [NumSessions-1:0] killed;
  logic [NumSessions-1:0] armed_mask;
  logic [NumSessions-1:0] ctl_armed_mask;
  logic [NumSessions-1:0] ctl_rst;
  logic [NumSessions-1:0] open_now;

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      kill_now[s]   = kill_i.valid && (kill_i.session == session_t'(s));
      armed_mask[s] = spec_i.armed && (spec_i.session == session_t'(s));
      ctl_armed_mask[s] = armed_mask[s] && (spec_i.ack_hold || ctl_kind_q[s] != CTL_ACK);
      ctl_rst[s]    = ctl_kind_q[s] == CTL_RST || ctl_kind_q[s] == CTL_RST_ANSWER;
      open_now[s]   = cmd_i.valid && (cmd_i.op == CMD_OPEN) && (cmd_i.session == session_t'(s));
    end
  end

  assign killed = killed_q | kill_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= '0;
    end else begin
      killed_q <= (killed_q & ~open_now) | kill_now;
    end
  end

  // Eligibility
  logic                         spec_flight_q;
  session_t                     spec_flight_session_q;
  logic     [  NumSessions-1:0] in_flight_q;
  logic     [  NumSessions-1:0] spec_flight_mask;
  logic     [  NumSessions-1:0] busy;
  logic     [RtxHoldCycles-1:0] rtx_hold_q;
  logic     [  NumSessions-1:0] data_elig;
  logic     [  NumSessions-1:0] ctl_elig;
  logic                         rtx_elig;

  assign busy = in_flight_q | spec_flight_mask;
  assign data_elig = data_req_q & ~busy & hdr_valid_i & ~killed & ~armed_mask;
  assign ctl_elig = ctl_req_q & ~busy & hdr_valid_i & ~(killed & ~ctl_rst) & ~ctl_armed_mask;
  assign rtx_elig  = rtx_req_valid_q && (rtx_hold_q == '0)
                  && !busy[rtx_req_q.session] && hdr_valid_i[rtx_req_q.session]
                  && !killed[rtx_req_q.session] && !armed_mask[rtx_req_q.session];

  // Pick one session per class
  session_t data_ptr_q;
  session_t ctl_ptr_q;
  pick_t    data_pick;
  pick_t    ctl_pick;
  pick_t    data_pick_q;
  pick_t    ctl_pick_q;
  logic     rtx_pick_q;
  seq_t     answer_seq_q;

  assign data_pick = rr_pick(data_elig, data_ptr_q);
  assign ctl_pick  = rr_pick(ctl_elig, ctl_ptr_q);

  // Take the answer sequence from the same cycle as the kind. A SYN-ACK overwrites it with
  // ISS + 1, which must never go out in an RST without ACK.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_pick_q  <= '0;
      ctl_pick_q   <= '0;
      rtx_pick_q   <= 1'b0;
      answer_seq_q <= '0;
    end else begin
      data_pick_q  <= data_pick;
      ctl_pick_q   <= ctl_pick;
      rtx_pick_q   <= rtx_elig;
      answer_seq_q <= rst_seq_i[ctl_pick.session];
    end
  end

  // Choose the class, aged classes first. A class keeps its age while it has no eligible
  // request, because a session's own frame masks its other requests between two decisions.
  logic     [      AgeW-1:0] age_q          [NumClasses];
  logic     [NumClasses-1:0] class_has;
  logic     [NumClasses-1:0] class_aged;
  logic     [NumClasses-1:0] class_win;
  session_t                  class_session  [NumClasses];
  session_t                  win_session;
  logic                      win_open_clash;
  logic                      sel_busy;
  logic                      decide;
  sel_t                      sel_q;
  tx_desc_t                  prep_desc_q;
  logic                      prep_valid_q;

  // Drop picks made before a kill of their session became visible. A pick made the cycle before
  // an arm still wins, because masking it here could keep a class from ever winning, and the
  // builder drops that frame.
  // Take a pick only while its request is still raised, because a request can fall between the
  // pick and the decision: a retransmission covered by an ACK is withdrawn and its record
  // reclaimed, a control request falls when nothing is owed any more (the kind then reads as a
  // pure ACK), and data falls when the window no longer takes it.
  // Drop picks of the session whose speculative frame started in the cycle before. The compare
  // reads registered sessions only, so it stays off the kill path.
  logic [NumClasses-1:0] class_spec;

  assign class_session[SlotRtx]  = rtx_req_q.session;
  assign class_session[SlotData] = data_pick_q.session;
  assign class_session[SlotCtrl] = ctl_pick_q.session;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      class_spec[c] = spec_flight_q && (spec_flight_session_q == class_session[c]);
    end
  end

  assign class_has[SlotRtx] = rtx_pick_q && rtx_req_valid_i && !killed[rtx_req_q.session]
                           && !class_spec[SlotRtx];
  assign class_has[SlotData] = data_pick_q.found && data_req_q[data_pick_q.session]
                            && !killed[data_pick_q.session] && !class_spec[SlotData];
  assign class_has[SlotCtrl] = ctl_pick_q.found && ctl_req_q[ctl_pick_q.session]
                            && !(killed[ctl_pick_q.session] && !ctl_rst[ctl_pick_q.session])
                            && !class_spec[SlotCtrl];

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      class_aged[c] = class_has[c] && (age_q[c] == AgeW'(AgeLimit));
    end
    class_win = '0;
    if (class_aged != '0) begin
      for (int c = NumClasses - 1; c >= 0; c--) begin
        if (class_aged[c]) class_win = NumClasses'(1) << c;
      end
    end else begin
      for (int c = NumClasses - 1; c >= 0; c--) begin
        if (class_has[c]) class_win = NumClasses'(1) << c;
      end
    end
    win_session = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (class_win[c]) win_session = class_session[c];
    end
  end

  // An OPEN in this cycle rebuilds the template, so that session waits
  assign win_open_clash = cmd_i.valid && (cmd_i.op == CMD_OPEN) && (cmd_i.session == win_session);

  assign sel_busy = sel_q.valid || prep_valid_q;
  assign decide = !sel_busy && prep_ready_i && (class_win != '0)
               && hdr_valid_i[win_session] && !win_open_clash;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q      <= '0;
      data_ptr_q <= '0;
      ctl_ptr_q  <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        age_q[c] <= '0;
      end
    end else begin
      sel_q.valid <= decide;
      if (decide) begin
        sel_q.session  <= win_session;
        sel_q.rtx_desc <= rtx_req_q;
        if (class_win[SlotRtx]) begin
          sel_q.cls  <= CLS_RTX;
          sel_q.kind <= rtx_req_q.kind;
        end else if (class_win[SlotData]) begin
          sel_q.cls  <= CLS_DATA;
          sel_q.kind <= CTL_ACK;
          data_ptr_q <= win_session + session_t'(1);
        end else begin
          sel_q.cls        <= CLS_CTRL;
          sel_q.kind       <= ctl_kind_q[ctl_pick_q.session];
          sel_q.answer_seq <= answer_seq_q;
          ctl_ptr_q        <= win_session + session_t'(1);
        end
        for (int c = 0; c < NumClasses; c++) begin
          if (class_win[c]) begin
            age_q[c] <= '0;
          end else if (class_has[c] && age_q[c] != AgeW'(AgeLimit)) begin
            age_q[c] <= age_q[c] + AgeW'(1);
          end
        end
      end
    end
  end

  // Retransmit queue pop
  assign rtx_req_pop_o = decide && class_win[SlotRtx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtx_hold_q <= '0;
    end else begin
      rtx_hold_q <= {rtx_hold_q[RtxHoldCycles-2:0], rtx_req_pop_o};
    end
  end

  // Report the taken frame to the state unit
  assign tx_take_o = '{valid: sel_q.valid, cls: sel_q.cls, kind: sel_q.kind, session: sel_q.session};

  // Build the descriptor
  tx_desc_t desc;
  seq_t     sel_snd_nxt;
  seq_t     sel_snd_una;
  seq_t     sel_tail;

  assign sel_snd_nxt = status_i[sel_q.session].snd_nxt;
  assign sel_snd_una = status_i[sel_q.session].snd_una;
  assign sel_tail    = status_i[sel_q.session].commit_tail;

  always_comb begin
    desc         = '0;
    desc.cls     = sel_q.cls;
    desc.kind    = sel_q.kind;
    desc.session = sel_q.session;
    unique case (sel_q.cls)
      CLS_RTX: begin
        desc         = sel_q.rtx_desc;
        desc.cls     = CLS_RTX;
        desc.session = sel_q.session;
      end
      CLS_DATA: begin
        desc.seq = sel_snd_nxt;
        desc.len = unsent_len_i[sel_q.session];
        desc.sum = unsent_sum_i[sel_q.session];
      end
      default: begin
        unique case (sel_q.kind)
          CTL_SYN:        desc.seq = iss_i[sel_q.session];
          CTL_FIN:        desc.seq = sel_tail;
          CTL_PROBE:      desc.seq = sel_snd_una - seq_t'(1);
          CTL_RST_ANSWER: desc.seq = sel_q.answer_seq;
          default:        desc.seq = sel_snd_nxt;
        endcase
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
      prep_desc_q  <= '0;
    end else if (sel_q.valid) begin
      prep_valid_q <= 1'b1;
      prep_desc_q  <= desc;
    end else if (prep_ready_i) begin
      prep_valid_q <= 1'b0;
    end
  end

  assign prep_valid_o = prep_valid_q;
  assign prep_desc_o  = prep_desc_q;

  // Grant register, the committed speculative frame first
  logic   tx_start_q;
  logic   tx_start_spec_q;
  logic   spec_grant;
  logic   ord_grant;
  logic   slot_full_q;
  logic   slot_drop;
  logic   wire_busy_q;
  frame_t held_desc_q;
  frame_t wire_desc_q;

  assign spec_grant = spec_i.go && start_ok_next_i && !tx_start_q;
  assign ord_grant  = start_ok_next_i && prep_done_i && !tx_start_q && !spec_i.go
                   && !spec_i.reserve;

  // The builder frees its slot without a start only when it drops or withdraws a frame
  assign slot_drop = slot_full_q && prep_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_start_q      <= 1'b0;
      tx_start_spec_q <= 1'b0;
      slot_full_q     <= 1'b0;
      wire_busy_q     <= 1'b0;
      held_desc_q     <= '0;
      wire_desc_q     <= '0;
    end else begin
      tx_start_q      <= spec_grant || ord_grant;
      tx_start_spec_q <= spec_grant;
      if (prep_valid_q && prep_ready_i) begin
        slot_full_q <= 1'b1;
        held_desc_q <= '{
            cls: prep_desc_q.cls,
            kind: prep_desc_q.kind,
            session: prep_desc_q.session,
            seq: prep_desc_q.seq,
            len: prep_desc_q.len
        };
      end else if ((tx_start_q && !tx_start_spec_q) || slot_drop) begin
        slot_full_q <= 1'b0;
      end
      if (tx_start_q) begin
        wire_desc_q <= tx_start_spec_q ? frame_t'{
            cls: CLS_SPEC,
            kind: CTL_ACK,
            session: spec_i.session,
            seq: spec_i.seq,
            len: spec_i.len
        } : held_desc_q;
      end
      if (tx_start_q) begin
        wire_busy_q <= 1'b1;
      end else if (tx_end_i.valid) begin
        wire_busy_q <= 1'b0;
      end
    end
  end

  assign tx_start_o      = tx_start_q;
  assign tx_start_spec_o = tx_start_spec_q;

  // Send note at the commit point
  always_comb begin
    tx_note_o         = '0;
    tx_note_o.valid   = tx_end_i.valid;
    tx_note_o.cls     = wire_desc_q.cls;
    tx_note_o.kind    = wire_desc_q.kind;
    tx_note_o.session = wire_desc_q.session;
    tx_note_o.seq     = wire_desc_q.seq;
    tx_note_o.len     = wire_desc_q.len;
    tx_note_o.ack     = frame_ack_i;
    tx_note_o.aborted = tx_end_i.aborted;
  end

  // In-flight bits, cleared once the note reaches the request registers
  logic     clear_valid_q;
  logic     clear_spec_q;
  session_t clear_session_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q     <= '0;
      clear_valid_q   <= 1'b0;
      clear_session_q <= '0;
    end else begin
      clear_valid_q   <= tx_end_i.valid;
      clear_session_q <= wire_desc_q.session;
      if (clear_valid_q && !clear_spec_q) begin
        in_flight_q[clear_session_q] <= 1'b0;
      end

      // A dropped frame changed nothing, so its session is free at once
      if (slot_drop) begin
        in_flight_q[held_desc_q.session] <= 1'b0;
      end
      if (decide) begin
        in_flight_q[win_session] <= 1'b1;
      end
    end
  end

  // Keep the speculative frame apart, so an ordinary note of its session cannot clear it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_spec_q          <= 1'b0;
      spec_flight_q         <= 1'b0;
      spec_flight_session_q <= '0;
    end else begin
      clear_spec_q <= wire_desc_q.cls == CLS_SPEC;
      if (spec_grant) begin
        spec_flight_q         <= 1'b1;
        spec_flight_session_q <= spec_i.session;
      end else if (clear_valid_q && clear_spec_q) begin
        spec_flight_q <= 1'b0;
      end
    end
  end

  always_comb begin
    spec_flight_mask = '0;
    spec_flight_mask[spec_flight_session_q] = spec_flight_q;
  end

  assign in_flight_o = in_flight_q | spec_flight_mask;

  // Recheck the decided frame until it starts. sel_q names it from the decision to its start or
  // drop, because no other frame is decided meanwhile.
  logic      pending;
  logic      stale;
  logic      recheck_kind;
  logic      ctl_req_now;
  ctl_kind_e ctl_kind_now;
  logic      withdraw_q;
  seq_t      sel_una_q;
  seq_t      sel_end_q;
  logic      rtx_covered;

  assign pending      = sel_q.valid || prep_valid_q || slot_full_q;
  assign ctl_req_now  = ctl_req_q[sel_q.session];
  assign ctl_kind_now = ctl_kind_q[sel_q.session];
  assign recheck_kind = sel_q.kind == CTL_SYN || sel_q.kind == CTL_FIN || sel_q.kind == CTL_PROBE;

  // Register snd_una and the end of the resend, so the compare runs between flops. Both belong
  // to the decided frame from the second cycle after its decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_una_q <= '0;
      sel_end_q <= '0;
    end else begin
      sel_una_q <= sel_snd_una;
      sel_end_q <= sel_q.rtx_desc.seq + seq_t'(sel_q.rtx_desc.len);
    end
  end

  assign rtx_covered = sel_q.cls == CLS_RTX && !sel_q.valid && $signed(sel_una_q - sel_end_q) >= 0;

  // Withdraw a control frame no longer owed, data the window no longer takes, a resend that an
  // ACK covers wholly, and every frame whose session has started its speculative frame since
  // the decision. A pure ACK is no longer owed once its session requests no control frame.
  always_comb begin
    stale = 1'b0;
    if (sel_q.cls == CLS_CTRL && recheck_kind) begin
      stale = !ctl_req_now || ctl_kind_now != sel_q.kind;
    end
    if (sel_q.cls == CLS_CTRL && sel_q.kind == CTL_ACK) begin
      stale = !ctl_req_now;
    end
    if (sel_q.cls == CLS_DATA) begin
      stale = !data_req_q[sel_q.session];
    end
    if (rtx_covered) begin
      stale = 1'b1;
    end
    if (spec_flight_q && spec_flight_session_q == sel_q.session) begin
      stale = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdraw_q <= 1'b0;
    end else if (decide || (tx_start_q && !tx_start_spec_q) || slot_drop) begin
      withdraw_q <= 1'b0;
    end else if (pending && stale) begin
      withdraw_q <= 1'b1;
    end
  end

  assign prep_withdraw_o = withdraw_q;

  // Report a withdrawn resend to yl_rtx, which then treats it as noted
  logic     rtx_withdrawn_q;
  session_t rtx_withdrawn_session_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtx_withdrawn_q         <= 1'b0;
      rtx_withdrawn_session_q <= '0;
    end else begin
      rtx_withdrawn_q         <= slot_drop && held_desc_q.cls == CLS_RTX;
      rtx_withdrawn_session_q <= held_desc_q.session;
    end
  end

  assign rtx_withdrawn_o         = rtx_withdrawn_q;
  assign rtx_withdrawn_session_o = rtx_withdrawn_session_q;

  // Killed sessions whose kill RST has started since their last OPEN
  logic     [NumSessions-1:0] rst_started_q;
  session_t                   start_session;

  assign start_session = tx_start_spec_q ? spec_i.session : held_desc_q.session;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_started_q <= '0;
    end else begin
      rst_started_q <= rst_started_q & ~open_now;
      if (tx_start_q && !tx_start_spec_q && held_desc_q.cls == CLS_CTRL
          && held_desc_q.kind == CTL_RST && killed_q[held_desc_q.session]) begin
        rst_started_q[held_desc_q.session] <= 1'b1;
      end
    end
  end

  // Reservation limit and configuration are applied by the builder
  logic unused_cfg;
  assign unused_cfg = ^{tick_i, cfg_i, spec_i.sum};

  `YL_ASSERT(a_grant_once, tx_start_q |=> !tx_start_q, clk_i, rst_ni)
  `YL_ASSERT(a_grant_prepared,
             tx_start_q && !tx_start_spec_q |-> $past(prep_done_i && start_ok_next_i), clk_i,
             rst_ni)
  `YL_ASSERT(a_grant_idle_wire, tx_start_q |-> !wire_busy_q || tx_end_i.valid, clk_i, rst_ni)
  `YL_ASSERT(a_end_on_wire, tx_end_i.valid |-> wire_busy_q, clk_i, rst_ni)
  `YL_ASSERT(a_decide_not_in_flight, decide |-> !busy[win_session], clk_i, rst_ni)
  `YL_ASSERT(a_prep_hold, prep_valid_q && !prep_ready_i |=> prep_valid_q && $stable(prep_desc_q),
             clk_i, rst_ni)
  `YL_ASSERT(a_pop_valid, rtx_req_pop_o |-> rtx_req_valid_q, clk_i, rst_ni)
  `YL_ASSERT(a_slot_one_frame, prep_valid_q && prep_ready_i |-> !slot_full_q, clk_i, rst_ni)

  // Armed class
  `YL_ASSERT(a_spec_grant, tx_start_spec_q |-> tx_start_q && $past(spec_i.go && start_ok_next_i),
             clk_i, rst_ni)
  `YL_ASSERT(a_go_first, spec_grant |=> tx_start_spec_q, clk_i, rst_ni)
  `YL_ASSERT(a_go_armed, spec_i.go && !tx_start_q |-> spec_i.armed, clk_i, rst_ni)
  `YL_ASSERT(a_reserve_blocks, tx_start_q && !tx_start_spec_q |-> !$past(spec_i.reserve), clk_i,
             rst_ni)
  `YL_ASSERT(a_no_decide_armed,
             decide |-> !$past(spec_i.armed) || $past(spec_i.session) != win_session ||
                        ($past(!spec_i.ack_hold) && class_win[SlotCtrl]),
             clk_i, rst_ni)
  `YL_ASSERT(a_armed_not_granted,
             ord_grant |-> !(spec_i.armed && held_desc_q.session == spec_i.session) ||
                           (!spec_i.ack_hold && held_desc_q.cls == CLS_CTRL &&
                            held_desc_q.kind == CTL_ACK),
             clk_i, rst_ni)

  // Arms are refused while a retransmission is pending, so a resend leaves the slot without a
  // start only when an ACK covers it
  `YL_ASSERT(a_rtx_stale_covered, pending && stale && sel_q.cls == CLS_RTX |-> rtx_covered, clk_i,
             rst_ni)
  `YL_ASSERT(a_rtx_drop_withdrawn, slot_drop && held_desc_q.cls == CLS_RTX |-> withdraw_q, clk_i,
             rst_ni)
  `YL_ASSERT(a_withdraw_pending, withdraw_q |-> pending, clk_i, rst_ni)
  `YL_ASSERT(a_syn_iss,
             tx_start_q && !tx_start_spec_q && held_desc_q.cls == CLS_CTRL &&
             held_desc_q.kind == CTL_SYN |-> held_desc_q.seq == iss_i[held_desc_q.session],
             clk_i, rst_ni)
  `YL_ASSERT(a_no_start_behind_spec,
             tx_start_q && !tx_start_spec_q |-> !(spec_flight_q &&
                                                  spec_flight_session_q == held_desc_q.session),
             clk_i, rst_ni)

  // Kill: nothing of the session follows its kill RST until the next OPEN
  `YL_ASSERT(a_killed_rst_only,
             decide && killed_q[win_session] |-> class_win[SlotCtrl] && ctl_rst[win_session],
             clk_i, rst_ni)
  `YL_ASSERT_NEVER(a_silent_after_rst, tx_start_q && rst_started_q[start_session], clk_i, rst_ni)

  `YL_ASSERT_KNOWN(a_out_known,
                   {prep_valid_o, tx_start_o, tx_start_spec_o, rtx_req_pop_o, rtx_withdrawn_o,
                    tx_note_o.valid},
                   clk_i, rst_ni)

endmodule
