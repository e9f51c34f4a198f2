// Strategy requests and speculative frame control

`include "yl_assert.svh"

module yl_spec_arm
  import yl_pkg::*;
  import yl_spec_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          tick_i,
    input  logic        [           15:0] resv_limit_i,
    input  cmd_t                          cmd_i,
    input  kill_t                         kill_i,
    input  arm_status_t                   status_i         [  NumSessions],
    input  logic                          strat_valid_i,
    input  strat_req_t                    strat_req_i,
    output logic                          strat_ready_o,
    output logic                          strat_rsp_valid_o,
    output strat_rsp_t                    strat_rsp_o,
    output logic                          strat_disarm_o,
    output evt_t                          evt_o,
    input  kill_t                         ing_claim_i,
    input  logic        [NumSessions-1:0] ing_open_i,
    input  logic        [NumSessions-1:0] rtx_busy_i,
    input  logic        [NumSessions-1:0] unsent_valid_i,
    input  logic        [     FREE_W-1:0] bank_free_i      [  NumSessions],
    input  logic        [     RECORD_W:0] rec_free_i       [  NumSessions],
    input  logic        [NumSessions-1:0] hdr_valid_i,
    input  tpl_desc_t                     tpl_desc_i       [NUM_TEMPLATES],
    input  csum_t                         tpl_sum_i        [NUM_TEMPLATES],
    input  logic                          tx_start_spec_i,
    input  tx_end_t                       tx_end_i,
    input  logic                          spec_on_wire_i,
    input  logic        [ NUM_FIELDS-1:0] open_i,
    input  logic        [ NUM_FIELDS-1:0] first_now_i,
    input  logic                          abortable_i,
    output logic                          init_o,
    output session_t                      cand_session_o,
    output template_t                     cand_tpl_o,
    output tpl_desc_t                     cand_desc_o,
    output logic                          arm_accept_o,
    output logic                          live_o,
    output session_t                      session_o,
    output template_t                     tpl_o,
    output tpl_desc_t                     desc_o,
    output seq_t                          seq_o,
    output seq_t                          ack_o,
    output csum_t                         sum_o,
    output logic        [ NUM_FIELDS-1:0] bound_o,
    output logic                          bind_o,
    output logic                          stop_o,
    output logic                          mac_abort_o,
    output logic                          tpl_hold_o,
    output logic        [NumSessions-1:0] spec_busy_o,
    output spec_sched_t                   spec_sched_o,
    output commit_t                       spec_commit_o,
    output refusal_t                      wnd_refusal_o
);

  localparam int unsigned AgeW = 2;

  // Request in its cycle
  logic      req_valid;
  strat_op_e req_op;
  logic      req_arm;
  logic      req_bind;
  logic      req_commit;
  logic      req_cancel;
  logic      strat_ready_q;

  assign req_valid  = strat_valid_i && strat_ready_o;
  assign req_op     = strat_req_i.op;
  assign req_arm    = req_valid && (req_op == STRAT_ARM);
  assign req_bind   = req_valid && (req_op == STRAT_BIND);
  assign req_commit = req_valid && (req_op == STRAT_COMMIT);
  assign req_cancel = req_valid && (req_op == STRAT_CANCEL);

  // Frame state
  logic                        live_q;
  logic                        started_q;
  logic                        committed_q;
  logic                        cancelled_q;
  logic                        reserve_q;
  logic                        tail_q;
  logic      [       AgeW-1:0] age_q;
  logic      [           15:0] ticks_q;
  logic      [ NUM_FIELDS-1:0] bound_q;
  logic      [NumSessions-1:0] busy_q;
  logic      [NumSessions-1:0] closing_q;
  session_t                    session_q;
  template_t                   tpl_q;
  tpl_desc_t                   desc_q;
  seq_t                        seq_q;
  seq_t                        ack_q;
  csum_t                       sum_q;
  logic                        staged;

  assign staged = live_q && (age_q != '0);

  // Arm in its check cycle
  logic        chk_q;
  session_t    cand_session_q;
  template_t   cand_tpl_q;
  arm_status_t cand_status;
  tpl_desc_t   cand_desc;
  refuse_e     arm_reason;
  logic        arm_accept;
  logic        cand;

  assign cand_status = status_i[cand_session_q];
  assign cand_desc   = tpl_desc_i[cand_tpl_q];
  assign cand        = chk_q && !live_q;

  // Window left for the template, as one carry-save step and one add
  seq_t win_sum;
  seq_t win_carry;
  seq_t win_sum2;
  seq_t win_carry2;
  seq_t win_left;

  always_comb begin
    seq_t len_neg;
    seq_t nxt_neg;
    logic [30:0] carry;
    len_neg = ~seq_t'(cand_desc.len);
    nxt_neg = ~cand_status.snd_nxt;
    win_sum = cand_status.snd_una ^ cand_status.snd_wnd ^ nxt_neg;
    carry      = 31'((cand_status.snd_una & cand_status.snd_wnd) |
                     (cand_status.snd_una & nxt_neg) | (cand_status.snd_wnd & nxt_neg));
    win_carry = {carry, 1'b1};
    win_sum2 = win_sum ^ win_carry ^ len_neg;
    carry = 31'((win_sum & win_carry) | (win_sum & len_neg) | (win_carry & len_neg));
    win_carry2 = {carry, 1'b1};
    win_left = win_sum2 + win_carry2;
  end

  // Refuse with the first reason that applies
  always_comb begin
    if (live_q) begin
      arm_reason = REFUSE_SPEC_BUSY;
    end else if (cand_status.state != TCP_ESTABLISHED ||
                 (kill_i.valid && kill_i.session == cand_session_q)) begin
      arm_reason = REFUSE_NOT_ESTAB;
    end else if (cand_status.close_pending || closing_q[cand_session_q] ||
                 (cmd_i.valid && cmd_i.op == CMD_CLOSE && cmd_i.session == cand_session_q)) begin
      arm_reason = REFUSE_CLOSE_PEND;
    end else if (ing_open_i[cand_session_q] ||
                 (ing_claim_i.valid && ing_claim_i.session == cand_session_q)) begin
      arm_reason = REFUSE_INGRESS_OPEN;
    end else if (cand_status.commit_tail != cand_status.snd_nxt ||
                 unsent_valid_i[cand_session_q]) begin
      arm_reason = REFUSE_UNSENT;
    end else if (rtx_busy_i[cand_session_q]) begin
      arm_reason = REFUSE_RETRANSMIT;
    end else if (!cand_desc.valid || 16'(cand_desc.len) > cand_status.eff_mss) begin
      arm_reason = REFUSE_TEMPLATE;
    end else if (win_left[31]) begin
      arm_reason = REFUSE_WINDOW;
    end else if (bank_free_i[cand_session_q] < FREE_W'(cand_desc.len) ||
                 rec_free_i[cand_session_q] == '0) begin
      arm_reason = REFUSE_ROOM;
    end else begin
      arm_reason = REFUSE_NONE;
    end
  end

  assign arm_accept = chk_q && (arm_reason == REFUSE_NONE);

  // Field and session of the frame a request acts on
  logic target_used;
  logic estab;
  logic kill_frame;
  logic close_frame;

  assign target_used  = cand ? cand_desc.field[strat_req_i.field].used :
      desc_q.field[strat_req_i.field].used;
  assign estab = status_i[session_q].state == TCP_ESTABLISHED;
  assign kill_frame = live_q && kill_i.valid && (kill_i.session == session_q);
  assign close_frame  = live_q && cmd_i.valid && (cmd_i.op == CMD_CLOSE) &&
      (cmd_i.session == session_q);

  // BIND
  refuse_e bind_reason;
  logic    bind_ok;

  always_comb begin
    if (!(cand || (live_q && !cancelled_q))) begin
      bind_reason = REFUSE_NOT_ARMED;
    end else if (!target_used) begin
      bind_reason = REFUSE_BAD_FIELD;
    end else if (!cand && !open_i[strat_req_i.field]) begin
      bind_reason = REFUSE_TOO_LATE;
    end else begin
      bind_reason = REFUSE_NONE;
    end
  end

  assign bind_ok = req_bind && (bind_reason == REFUSE_NONE);

  // COMMIT
  logic    commit_ready;
  logic    commit_live;
  refuse_e commit_reason;

  assign commit_ready = live_q && !started_q && !committed_q && !cancelled_q && !close_frame;
  assign commit_live  = req_commit && commit_ready && estab;

  always_comb begin
    if (cand) begin
      commit_reason = REFUSE_NONE;
    end else if (!commit_ready) begin
      commit_reason = REFUSE_NOT_ARMED;
    end else if (!estab) begin
      commit_reason = REFUSE_NOT_ESTAB;
    end else begin
      commit_reason = REFUSE_NONE;
    end
  end

  // CANCEL
  logic    cancel_disarm;
  logic    cancel_abort;
  refuse_e cancel_reason;

  assign cancel_disarm = req_cancel && live_q && !started_q && !tx_start_spec_i;
  assign cancel_abort  = req_cancel && live_q && !cancelled_q &&
      (tx_start_spec_i || (started_q && abortable_i));

  always_comb begin
    if (cand || cancel_disarm || cancel_abort) begin
      cancel_reason = REFUSE_NONE;
    end else if ((live_q && started_q && !cancelled_q) || (!live_q && tail_q)) begin
      cancel_reason = REFUSE_TOO_LATE;
    end else begin
      cancel_reason = REFUSE_NOT_ARMED;
    end
  end

  // Disarm, withdraw or abort made by the block
  logic    abort_window;
  logic    block_disarm;
  logic    block_abort;
  logic    unbound_abort;
  logic    disarm_event;
  refuse_e disarm_reason;

  assign abort_window  = live_q && !cancelled_q && !cancel_abort &&
      (tx_start_spec_i || (started_q && abortable_i));
  assign block_disarm  = (kill_frame || close_frame) && !started_q && !tx_start_spec_i &&
      !cancel_disarm;
  assign block_abort = kill_frame && abort_window;
  assign unbound_abort = abort_window && !block_abort && started_q &&
      |(first_now_i & ~bound_q & ~({NUM_FIELDS{bind_ok}} &
                                   (NUM_FIELDS'(1) << strat_req_i.field)));
  assign disarm_event = block_disarm || block_abort || unbound_abort;

  always_comb begin
    if (kill_frame) begin
      disarm_reason = REFUSE_NOT_ESTAB;
    end else if (close_frame) begin
      disarm_reason = REFUSE_CLOSE_PEND;
    end else begin
      disarm_reason = REFUSE_TOO_LATE;
    end
  end

  // Fast outputs from the strategy request
  logic go;
  logic frame_end;
  logic commit_now;
  logic lapse;

  assign mac_abort_o = cancel_abort || block_abort || unbound_abort;
  assign stop_o = mac_abort_o;
  assign go = staged && !started_q && !tx_start_spec_i && (committed_q || commit_live) &&
      !req_cancel && !kill_frame && !close_frame;

  assign frame_end = cancel_disarm || block_disarm || (started_q && tx_end_i.valid);

  // A kill at the commit point still commits, so the RST follows the frame
  assign commit_now = live_q && started_q && tx_end_i.valid && !tx_end_i.aborted;

  // The reservation lapses at the limit-th tick after the response, at once for a limit of 0
  assign lapse = reserve_q && (((age_q == AgeW'(1)) && (resv_limit_i == '0)) ||
                               ((age_q == AgeW'(2)) && tick_i &&
                                (ticks_q + 16'd1 >= resv_limit_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strat_ready_q <= 1'b0;
      chk_q         <= 1'b0;
      live_q        <= 1'b0;
      started_q     <= 1'b0;
      committed_q   <= 1'b0;
      cancelled_q   <= 1'b0;
      reserve_q     <= 1'b0;
      tail_q        <= 1'b0;
      age_q         <= '0;
      ticks_q       <= '0;
      bound_q       <= '0;
      busy_q        <= '0;
      closing_q     <= '0;
      session_q     <= '0;
      tpl_q         <= '0;
    end else begin
      strat_ready_q <= 1'b1;
      chk_q         <= req_arm;

      // Close commands not yet visible in the status
      if (cmd_i.valid && cmd_i.op == CMD_CLOSE) closing_q[cmd_i.session] <= 1'b1;
      if (cmd_i.valid && cmd_i.op == CMD_OPEN) closing_q[cmd_i.session] <= 1'b0;

      // Take the candidate as the frame while nothing is live
      if (cand) begin
        session_q <= cand_session_q;
        tpl_q     <= cand_tpl_q;
      end

      if (arm_accept) begin
        live_q      <= !req_cancel;
        busy_q      <= req_cancel ? '0 : NumSessions'(1) << cand_session_q;
        reserve_q   <= !req_cancel;
        committed_q <= req_commit;
        started_q   <= 1'b0;
        cancelled_q <= 1'b0;
        age_q       <= '0;
        ticks_q     <= '0;
      end else if (live_q) begin
        if (frame_end) begin
          live_q    <= 1'b0;
          busy_q    <= '0;
          reserve_q <= 1'b0;
        end
        if (commit_live) committed_q <= 1'b1;
        if (tx_start_spec_i) started_q <= 1'b1;
        if (mac_abort_o) cancelled_q <= 1'b1;
        if (tx_start_spec_i || req_cancel || block_disarm || lapse) reserve_q <= 1'b0;
        if (age_q < AgeW'(2)) age_q <= age_q + AgeW'(1);
        if (age_q == AgeW'(2) && tick_i) ticks_q <= ticks_q + 16'd1;
      end

      if (cand) begin
        bound_q <= bind_ok ? NUM_FIELDS'(1) << strat_req_i.field : '0;
      end else if (bind_ok) begin
        bound_q[strat_req_i.field] <= 1'b1;
      end

      tail_q <= commit_now || (tail_q && spec_on_wire_i);
    end
  end

  // Candidate, reset so that the check logic is never unknown
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_session_q <= '0;
      cand_tpl_q     <= '0;
    end else if (req_arm) begin
      cand_session_q <= strat_req_i.session;
      cand_tpl_q     <= strat_req_i.template_id;
    end
  end

  // Frame values
  always_ff @(posedge clk_i) begin
    if (cand) begin
      desc_q <= cand_desc;
      seq_q  <= cand_status.commit_tail;
      ack_q  <= cand_status.rcv_nxt;
      sum_q  <= tpl_sum_i[cand_tpl_q];
    end
  end

  // Responses, decided in order and delayed to the fixed slot
  typedef struct packed {
    logic      valid;
    strat_op_e op;
    refuse_e   reason;
    session_t  session;
  } rsp_entry_t;

  rsp_entry_t rsp1_q;
  rsp_entry_t rsp2_q;
  rsp_entry_t rsp3_q;
  rsp_entry_t rsp1_final;
  logic       rsp1_cand_q;
  logic       arm_acc_q;
  refuse_e    req_reason;

  always_comb begin
    unique case (req_op)
      STRAT_BIND:   req_reason = bind_reason;
      STRAT_COMMIT: req_reason = commit_reason;
      STRAT_CANCEL: req_reason = cancel_reason;
      default:      req_reason = REFUSE_NONE;
    endcase
  end

  // A request on the candidate counts only if its arm was accepted
  always_comb begin
    rsp1_final = rsp1_q;
    if (rsp1_q.op == STRAT_ARM) begin
      rsp1_final.reason = arm_reason;
    end else if (rsp1_cand_q && !arm_acc_q) begin
      rsp1_final.reason = REFUSE_NOT_ARMED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp1_q    <= '0;
      rsp1_cand_q <= 1'b0;
      rsp2_q    <= '0;
      rsp3_q    <= '0;
      arm_acc_q <= 1'b0;
    end else begin
      rsp1_q <= '{
          valid: req_valid,
          op: req_op,
          reason: req_reason,
          session: strat_req_i.session
      };
      rsp1_cand_q <= cand;
      rsp2_q <= rsp1_final;
      rsp3_q <= rsp2_q;
      arm_acc_q <= arm_accept;
    end
  end

  assign strat_ready_o = strat_ready_q;
  assign strat_rsp_valid_o = rsp3_q.valid;
  assign strat_rsp_o = '{
          op: rsp3_q.op,
          accepted: rsp3_q.reason == REFUSE_NONE,
          reason: rsp3_q.reason
      };

  // Report a disarm in the cycle of its strat_disarm_o pulse. A refused ARM that meets it is held
  // for one cycle and goes ahead of the next refusal. Each disarm comes after the accepted ARM of
  // its frame, whose response slot carries no event, so one held refusal is enough.
  logic     disarm_q;
  session_t disarm_session_q;
  refuse_e  disarm_reason_q;
  logic     held_q;
  session_t held_session_q;
  refuse_e  held_reason_q;
  logic     refuse_evt;

  assign refuse_evt = rsp3_q.valid && rsp3_q.op == STRAT_ARM && rsp3_q.reason != REFUSE_NONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disarm_q         <= 1'b0;
      disarm_session_q <= '0;
      disarm_reason_q  <= REFUSE_NONE;
      held_q           <= 1'b0;
      held_session_q   <= '0;
      held_reason_q    <= REFUSE_NONE;
    end else begin
      disarm_q <= disarm_event;
      if (disarm_event) begin
        disarm_session_q <= session_q;
        disarm_reason_q  <= disarm_reason;
      end

      // Keep the held refusal behind a disarm, otherwise replace it by the refusal of this cycle
      held_q <= disarm_q ? (held_q || refuse_evt) : (held_q && refuse_evt);
      if (!(disarm_q && held_q)) begin
        held_session_q <= rsp3_q.session;
        held_reason_q  <= rsp3_q.reason;
      end
    end
  end

  always_comb begin
    evt_o      = '0;
    evt_o.code = EVT_ARM_REFUSED;
    if (disarm_q) begin
      evt_o.valid   = 1'b1;
      evt_o.session = disarm_session_q;
      evt_o.reason  = 8'(disarm_reason_q);
    end else if (held_q) begin
      evt_o.valid   = 1'b1;
      evt_o.session = held_session_q;
      evt_o.reason  = 8'(held_reason_q);
    end else if (refuse_evt) begin
      evt_o.valid   = 1'b1;
      evt_o.session = rsp3_q.session;
      evt_o.reason  = 8'(rsp3_q.reason);
    end
  end

  assign strat_disarm_o = disarm_q;

  // Towards the scheduler, the commit ports and the staging path
  always_comb begin
    spec_sched_o          = '0;
    spec_sched_o.armed    = live_q && !started_q;
    spec_sched_o.reserve  = reserve_q;
    spec_sched_o.go       = go;
    spec_sched_o.ack_hold = reserve_q || committed_q;
    spec_sched_o.session  = session_q;
    spec_sched_o.seq      = seq_q;
    spec_sched_o.len      = len_t'(desc_q.len);
    spec_sched_o.sum      = sum_q;
  end

  always_comb begin
    spec_commit_o         = '0;
    spec_commit_o.valid   = commit_now;
    spec_commit_o.session = session_q;
    spec_commit_o.seq     = seq_q;
    spec_commit_o.len     = len_t'(desc_q.len);
    spec_commit_o.sum     = sum_q;
  end

  // Report a window refusal to the probe timer owner
  refusal_t wnd_refusal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wnd_refusal_q <= '0;
    end else begin
      wnd_refusal_q.valid   <= chk_q && (arm_reason == REFUSE_WINDOW);
      wnd_refusal_q.session <= cand_session_q;
    end
  end

  assign wnd_refusal_o  = wnd_refusal_q;
  assign spec_busy_o    = busy_q;
  assign init_o         = cand;
  assign cand_session_o = cand_session_q;
  assign cand_tpl_o     = cand_tpl_q;
  assign cand_desc_o    = cand_desc;
  assign arm_accept_o   = arm_accept && !req_cancel;
  assign live_o         = live_q;
  assign session_o      = session_q;
  assign tpl_o          = tpl_q;
  assign desc_o         = desc_q;
  assign seq_o          = seq_q;
  assign ack_o          = ack_q;
  assign sum_o          = sum_q;
  assign bound_o        = bound_q;
  assign bind_o         = bind_ok;
  assign tpl_hold_o     = req_arm || chk_q;

  logic unused_arm;
  assign unused_arm = ^{strat_req_i.value, win_left[30:0]};

  `YL_ASSERT(a_rsp_latency,
             strat_valid_i && strat_ready_o |-> ##STRAT_RSP_LATENCY strat_rsp_valid_o, clk_i,
             rst_ni)
  `YL_ASSERT(a_one_frame, $onehot0(busy_q), clk_i, rst_ni)
  `YL_ASSERT(a_busy_live, (busy_q != '0) == live_q, clk_i, rst_ni)
  `YL_ASSERT(a_go_staged, go |-> staged && !started_q, clk_i, rst_ni)
  `YL_ASSERT(a_start_committed, tx_start_spec_i |-> live_q && !started_q && committed_q && staged,
             clk_i, rst_ni)
  `YL_ASSERT(a_cancel_honored,
             tx_end_i.valid && live_q && started_q && cancelled_q |-> tx_end_i.aborted, clk_i,
             rst_ni)
  `YL_ASSERT(a_kill_aborts_or_commits,
             kill_frame && started_q && !cancelled_q |-> mac_abort_o || commit_now, clk_i, rst_ni)
  `YL_ASSERT(a_header_built, arm_accept |-> hdr_valid_i[cand_session_q], clk_i, rst_ni)
  `YL_ASSERT_NEVER(a_one_held, disarm_q && held_q && refuse_evt, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_go_known, go, clk_i, rst_ni)

endmodule
