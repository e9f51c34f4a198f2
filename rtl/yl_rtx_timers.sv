// Retransmission timers and go-back queue

`include "yl_assert.svh"

module yl_rtx_timers
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS,
    localparam int unsigned IndexW = RECORD_W + 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          tick_i,
    input  global_cfg_t                   cfg_i,
    input  cmd_t                          cmd_i,
    input  tmr_status_t                   status_i               [NumSessions],
    input  ack_note_t                     ack_note_i,
    input  tx_note_t                      tx_note_i,
    input  logic        [     IndexW-1:0] head_i                 [NumSessions],
    input  logic        [     IndexW-1:0] sent_i                 [NumSessions],
    input  logic        [NumSessions-1:0] unsent_valid_i,
    input  len_t                          unsent_len_i           [NumSessions],
    input  logic        [NumSessions-1:0] wnd_refused_i,
    output logic                          walk_fetch_o,
    output session_t                      walk_session_o,
    output logic        [   RECORD_W-1:0] walk_index_o,
    input  logic        [           63:0] walk_record_i,
    output logic                          rtx_req_valid_o,
    output tx_desc_t                      rtx_req_o,
    input  logic                          rtx_req_pop_i,
    input  logic                          rtx_withdrawn_i,
    input  session_t                      rtx_withdrawn_session_i,
    output logic        [NumSessions-1:0] rtx_busy_o,
    output logic        [NumSessions-1:0] back_done_o,
    output logic        [NumSessions-1:0] reclaim_hold_o,
    output tmr_evt_t                      tmr_evt_o,
    output evt_t                          evt_o
);

  localparam int unsigned SessionIdxW = (NumSessions > 1) ? $clog2(NumSessions) : 1;
  localparam int unsigned TimeW = 16;

  // Retransmit walk states
  localparam logic [2:0] WalkIdle = 3'd0;
  localparam logic [2:0] WalkFetch = 3'd1;
  localparam logic [2:0] WalkLatch = 3'd2;
  localparam logic [2:0] WalkCheck = 3'd3;
  localparam logic [2:0] WalkOffer = 3'd4;

  // Timer steps
  localparam logic [2:0] StepStop = 3'd0;
  localparam logic [2:0] StepWaitStart = 3'd1;
  localparam logic [2:0] StepWait = 3'd2;
  localparam logic [2:0] StepRestart = 3'd3;
  localparam logic [2:0] StepStart = 3'd4;
  localparam logic [2:0] StepRun = 3'd5;
  localparam logic [2:0] StepProbe = 3'd6;

  // Event reason bits
  localparam int unsigned ReasonTimeout = 0;
  localparam int unsigned ReasonFast = 1;

  typedef logic [TimeW-1:0] time_t;

  // Per-session timer
  logic     [NumSessions-1:0] run_q;
  logic     [NumSessions-1:0] wait_q;
  logic     [NumSessions-1:0] probe_q;
  time_t                      probe_rto_q    [NumSessions];
  logic     [NumSessions-1:0] limit_q;
  logic     [NumSessions-1:0] in_wait_q;
  time_t                      count_q        [NumSessions];
  time_t                      rto_q          [NumSessions];
  logic     [            3:0] backoff_q      [NumSessions];

  // Work waiting per session
  logic     [NumSessions-1:0] rto_pend_q;
  logic     [NumSessions-1:0] probe_pend_q;
  logic     [NumSessions-1:0] limit_pend_q;
  logic     [NumSessions-1:0] wait_pend_q;
  logic     [NumSessions-1:0] timeout_evt_q;
  logic     [NumSessions-1:0] fast_evt_q;
  logic     [NumSessions-1:0] back_pend_q;
  logic     [NumSessions-1:0] fast_pend_q;
  logic     [NumSessions-1:0] on_wire_q;
  logic     [NumSessions-1:0] back_skip;
  logic     [NumSessions-1:0] back_done;
  logic     [NumSessions-1:0] back_done_q;

  // Decoded inputs
  logic     [NumSessions-1:0] open_hit;
  logic     [NumSessions-1:0] ack_hit;
  logic     [NumSessions-1:0] dup_hit;
  logic     [NumSessions-1:0] wait_hit;
  logic     [NumSessions-1:0] note_hit;
  logic     [NumSessions-1:0] done_hit;
  logic     [NumSessions-1:0] expire;
  logic     [NumSessions-1:0] start;

  // Event drains
  logic     [NumSessions-1:0] tmr_pick;
  logic     [NumSessions-1:0] evt_pick;
  logic     [SessionIdxW-1:0] tmr_ptr_q;
  logic     [SessionIdxW-1:0] evt_ptr_q;
  tmr_evt_t                   tmr_evt_q;
  evt_t                       evt_q;

  // Walk
  logic     [            2:0] walk_q;
  session_t                   walk_session_q;
  logic     [     IndexW-1:0] walk_index_q;
  logic     [     IndexW-1:0] walk_end_q;
  logic                       walk_fast_q;
  logic     [           63:0] walk_record_q;
  logic     [SessionIdxW-1:0] walk_ptr_q;
  logic     [NumSessions-1:0] walk_pick;
  logic     [NumSessions-1:0] walk_start;
  logic     [NumSessions-1:0] walk_mask;
  seq_t                       walk_end_seq_q;
  tx_desc_t                   desc_q;
  logic                       withdraw;
  logic                       walk_sent_q;
  logic                       walk_granted_q;
  logic                       walk_void;
  logic                       wire_own_q;
  logic     [     IndexW-1:0] wire_index_q;

  function automatic logic [NumSessions-1:0] rr_pick(input logic [NumSessions-1:0] req,
                                                     input logic [SessionIdxW-1:0] ptr);
    logic [NumSessions-1:0] masked;
    logic [NumSessions-1:0] chosen;
    masked = req & ~((NumSessions'(1) << ptr) - NumSessions'(1));
    chosen = (masked != '0) ? masked : req;
    return chosen & (~chosen + NumSessions'(1));
  endfunction

  // Timeout for a timer started at this backoff count, from the current register values
  function automatic time_t backoff_rto(input time_t init, input time_t limit,
                                        input logic [3:0] backoff);
    logic [TimeW+15:0] wide;
    wide = {16'd0, init} << backoff;
    return (wide > {16'd0, limit}) ? limit : wide[TimeW-1:0];
  endfunction

  function automatic time_t double_rto(input time_t value, input time_t limit);
    logic [TimeW:0] twice;
    twice = {value, 1'b0};
    return (twice > {1'b0, limit}) ? limit : twice[TimeW-1:0];
  endfunction

  // Decode the inputs for every session
  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      open_hit[s] = cmd_i.valid && (cmd_i.op == CMD_OPEN) && (cmd_i.session == session_t'(s));
      ack_hit[s] = ack_note_i.valid && ack_note_i.advanced && (ack_note_i.session == session_t'(s));
      dup_hit[s] = ack_note_i.valid && ack_note_i.dup3 && (ack_note_i.session == session_t'(s));
      wait_hit[s] = ack_note_i.valid && !ack_note_i.advanced && !ack_note_i.dup3 &&
                    (ack_note_i.session == session_t'(s));
      note_hit[s] = tx_note_i.valid && (tx_note_i.cls == CLS_RTX) &&
                    (tx_note_i.session == session_t'(s));
      done_hit[s] = note_hit[s] || (rtx_withdrawn_i && (rtx_withdrawn_session_i == session_t'(s)));
      expire[s] = run_q[s] && tick_i && (count_q[s] <= time_t'(1));
    end
  end

  // Timeout of the sessions whose timers start in this cycle. At the top only the send port
  // starts a timer, so one session starts a cycle. Sessions that start together must share
  // their backoff count, which a_start_backoff checks.
  logic  [3:0] start_backoff;
  time_t       start_rto;

  always_comb begin
    start_backoff = '0;
    for (int s = 0; s < NumSessions; s++) begin
      start_backoff |= start[s] ? backoff_q[s] : '0;
    end
  end

  assign start_rto = backoff_rto(cfg_i.rto_init, cfg_i.rto_max, start_backoff);

  // Timer of every session
  for (genvar s = 0; s < NumSessions; s++) begin : g_timer
    logic outstanding;
    logic synced;
    logic in_wait;
    logic starved;

    assign in_wait = status_i[s].state == TCP_TIME_WAIT;
    assign synced = (status_i[s].state != TCP_CLOSED) && (status_i[s].state != TCP_SYN_SENT);
    assign outstanding = (status_i[s].snd_una != status_i[s].snd_nxt) &&
                         (status_i[s].state != TCP_CLOSED) && !in_wait;

    // Nothing in flight, and the next segment or a refused ARM does not fit the peer window
    assign starved = ((status_i[s].state == TCP_ESTABLISHED) ||
                      (status_i[s].state == TCP_CLOSE_WAIT)) &&
                     (status_i[s].snd_una == status_i[s].snd_nxt) &&
                     ((unsent_valid_i[s] && ({16'd0, unsent_len_i[s]} > status_i[s].snd_wnd)) ||
                      wnd_refused_i[s]);

    // Pick the timer step, highest priority first
    logic [2:0] step;

    always_comb begin
      if (in_wait && (!in_wait_q[s] || wait_hit[s])) begin
        step = StepWaitStart;
      end else if (wait_q[s]) begin
        step = StepWait;
      end else if (ack_hit[s]) begin
        step = StepRestart;
      end else if (outstanding && !limit_q[s]) begin
        step = (!run_q[s] || probe_q[s]) ? StepStart : StepRun;
      end else if (starved && !limit_q[s]) begin
        step = StepProbe;
      end else begin
        step = StepStop;
      end
    end

    assign start[s] = !open_hit[s] && (step == StepStart);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q[s]       <= 1'b0;
        wait_q[s]      <= 1'b0;
        probe_q[s]     <= 1'b0;
        limit_q[s]     <= 1'b0;
        in_wait_q[s]   <= 1'b0;
        count_q[s]     <= '0;
        rto_q[s]       <= '0;
        probe_rto_q[s] <= '0;
        backoff_q[s]   <= '0;
      end else if (open_hit[s]) begin
        run_q[s]       <= 1'b0;
        wait_q[s]      <= 1'b0;
        probe_q[s]     <= 1'b0;
        limit_q[s]     <= 1'b0;
        in_wait_q[s]   <= 1'b0;
        rto_q[s]       <= cfg_i.rto_init;
        probe_rto_q[s] <= cfg_i.rto_init;
        backoff_q[s]   <= '0;
      end else begin
        in_wait_q[s] <= in_wait;

        unique case (step)
          // Start TIME_WAIT on entry or a repeated FIN
          StepWaitStart: begin
            run_q[s]   <= 1'b1;
            wait_q[s]  <= 1'b1;
            probe_q[s] <= 1'b0;
            count_q[s] <= cfg_i.time_wait;
          end

          // Count down TIME_WAIT
          StepWait: begin
            if (expire[s] || !in_wait) begin
              run_q[s]  <= 1'b0;
              wait_q[s] <= 1'b0;
            end else if (tick_i) begin
              count_q[s] <= count_q[s] - 1'b1;
            end
          end

          // Restart on an ACK that moves snd_una
          StepRestart: begin
            run_q[s]     <= !limit_q[s];
            probe_q[s]   <= 1'b0;
            count_q[s]   <= cfg_i.rto_init;
            rto_q[s]     <= cfg_i.rto_init;
            backoff_q[s] <= '0;
          end

          // Start on outstanding data
          StepStart: begin
            run_q[s]       <= 1'b1;
            probe_q[s]     <= 1'b0;
            rto_q[s]       <= start_rto;
            count_q[s]     <= start_rto;
            probe_rto_q[s] <= cfg_i.rto_init;
          end

          // Back off, or give up at the retry limit
          StepRun: begin
            probe_rto_q[s] <= cfg_i.rto_init;
            if (expire[s]) begin
              if (backoff_q[s] == cfg_i.retry_limit) begin
                run_q[s]   <= 1'b0;
                limit_q[s] <= 1'b1;
              end else begin
                backoff_q[s] <= backoff_q[s] + 1'b1;
                rto_q[s]     <= double_rto(rto_q[s], cfg_i.rto_max);
                count_q[s]   <= double_rto(rto_q[s], cfg_i.rto_max);
              end
            end else if (tick_i) begin
              count_q[s] <= count_q[s] - 1'b1;
            end
          end

          // Probe a window that cannot take the next segment
          StepProbe: begin
            if (!run_q[s] || !probe_q[s]) begin
              run_q[s]   <= 1'b1;
              probe_q[s] <= 1'b1;
              count_q[s] <= probe_rto_q[s];
            end else if (expire[s]) begin
              probe_rto_q[s] <= double_rto(probe_rto_q[s], cfg_i.rto_max);
              count_q[s]     <= double_rto(probe_rto_q[s], cfg_i.rto_max);
            end else if (tick_i) begin
              count_q[s] <= count_q[s] - 1'b1;
            end
          end

          // Stop with nothing to time
          default: begin
            run_q[s]       <= 1'b0;
            probe_q[s]     <= 1'b0;
            probe_rto_q[s] <= cfg_i.rto_init;
          end
        endcase
      end
    end

    // Pending expiries, events and walks
    logic rto_fire;
    logic limit_fire;
    logic probe_fire;

    assign rto_fire   = expire[s] && (step == StepRun) && (backoff_q[s] != cfg_i.retry_limit);
    assign limit_fire = expire[s] && (step == StepRun) && (backoff_q[s] == cfg_i.retry_limit);
    assign probe_fire = expire[s] && (step == StepProbe) && probe_q[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rto_pend_q[s]    <= 1'b0;
        probe_pend_q[s]  <= 1'b0;
        limit_pend_q[s]  <= 1'b0;
        wait_pend_q[s]   <= 1'b0;
        timeout_evt_q[s] <= 1'b0;
        fast_evt_q[s]    <= 1'b0;
        back_pend_q[s]   <= 1'b0;
        fast_pend_q[s]   <= 1'b0;
        on_wire_q[s]     <= 1'b0;
      end else if (open_hit[s]) begin
        rto_pend_q[s]    <= 1'b0;
        probe_pend_q[s]  <= 1'b0;
        limit_pend_q[s]  <= 1'b0;
        wait_pend_q[s]   <= 1'b0;
        timeout_evt_q[s] <= 1'b0;
        fast_evt_q[s]    <= 1'b0;
        back_pend_q[s]   <= 1'b0;
        fast_pend_q[s]   <= 1'b0;
        on_wire_q[s]     <= 1'b0;
      end else begin
        limit_pend_q[s] <= (limit_pend_q[s] && !tmr_pick[s]) || limit_fire;
        rto_pend_q[s] <= (rto_pend_q[s] && !(tmr_pick[s] && !limit_pend_q[s])) || rto_fire;
        probe_pend_q[s] <= (probe_pend_q[s] &&
                            !(tmr_pick[s] && !limit_pend_q[s] && !rto_pend_q[s])) || probe_fire;
        wait_pend_q[s]  <= ((wait_pend_q[s] && !(tmr_pick[s] && !limit_pend_q[s] &&
                                                 !rto_pend_q[s] && !probe_pend_q[s])) ||
                            (expire[s] && wait_q[s] && in_wait)) && !wait_hit[s];
        timeout_evt_q[s] <= (timeout_evt_q[s] && !evt_pick[s]) || rto_fire;
        fast_evt_q[s] <= (fast_evt_q[s] && !evt_pick[s]) || (dup_hit[s] && synced);
        back_pend_q[s] <= ((back_pend_q[s] && !walk_start[s] && !back_skip[s]) ||
                           (rto_fire && synced)) && synced;
        fast_pend_q[s] <= ((fast_pend_q[s] && !walk_start[s]) || dup_hit[s]) && synced;
        if ((walk_q == WalkOffer) && rtx_req_pop_i && (walk_session_q == session_t'(s))) begin
          on_wire_q[s] <= 1'b1;
        end else if (done_hit[s]) begin
          on_wire_q[s] <= 1'b0;
        end
      end
    end

    assign rtx_busy_o[s] = back_pend_q[s] || fast_pend_q[s] || on_wire_q[s] ||
                           ((walk_q != WalkIdle) && (walk_session_q == session_t'(s)));

    // End at once a go-back with no sent record, so a lone FIN waits for no other walk
    assign back_skip[s] = back_pend_q[s] && (head_i[s] == sent_i[s]) &&
                          !((walk_q != WalkIdle) && (walk_session_q == session_t'(s)));

    `YL_ASSERT(a_start_backoff, start[s] |-> (backoff_q[s] == start_backoff), clk_i, rst_ni)
  end

  // Drain timer expiries, retry limit first. A repeated FIN in this cycle takes back the
  // TIME_WAIT expiry of its session.
  assign tmr_pick = rr_pick(
      rto_pend_q | probe_pend_q | limit_pend_q | (wait_pend_q & ~wait_hit), tmr_ptr_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_ptr_q <= '0;
      tmr_evt_q <= '0;
      evt_ptr_q <= '0;
      evt_q     <= '0;
    end else begin
      tmr_evt_q <= '0;
      evt_q     <= '0;
      for (int s = 0; s < NumSessions; s++) begin
        if (tmr_pick[s]) begin
          tmr_ptr_q <= SessionIdxW'(s + 1);
          tmr_evt_q.valid <= 1'b1;
          tmr_evt_q.session <= session_t'(s);
          tmr_evt_q.kind    <= limit_pend_q[s] ? TMR_RETRY_LIMIT :
                               rto_pend_q[s] ? TMR_RTO :
                               probe_pend_q[s] ? TMR_PROBE : TMR_TIME_WAIT;
        end
        if (evt_pick[s]) begin
          evt_ptr_q                   <= SessionIdxW'(s + 1);
          evt_q.valid                 <= 1'b1;
          evt_q.session               <= session_t'(s);
          evt_q.code                  <= EVT_RETRANSMIT;
          evt_q.reason                <= '0;
          evt_q.reason[ReasonTimeout] <= timeout_evt_q[s];
          evt_q.reason[ReasonFast]    <= fast_evt_q[s];
        end
      end
    end
  end

  // Raise RETRANSMIT once per pick, with the causes merged
  assign evt_pick = rr_pick(timeout_evt_q | fast_evt_q, evt_ptr_q);

  assign tmr_evt_o = tmr_evt_q;
  assign evt_o = evt_q;

  // Walk one session at a time from its head record to its sent index
  logic walk_stop;
  logic walk_acked;
  logic walk_last;

  assign walk_mask = back_pend_q | fast_pend_q;
  assign walk_pick = rr_pick(walk_mask, walk_ptr_q);
  assign walk_start = (walk_q == WalkIdle) ? walk_pick : '0;
  assign walk_stop = open_hit[walk_session_q] ||
                     (status_i[walk_session_q].state == TCP_CLOSED) ||
                     (status_i[walk_session_q].state == TCP_SYN_SENT);
  assign walk_acked = $signed(status_i[walk_session_q].snd_una - walk_end_seq_q) >= 0;
  assign walk_last = (walk_index_q + 1'b1) == walk_end_q;

  // Withdraw an offer that an ACK covered while it waited. A walk with nothing granted yet ends
  // there, because that ACK restarted the timer.
  assign withdraw = (walk_q == WalkOffer) && !rtx_req_pop_i && !walk_stop && walk_acked;

  // End the walk as well when the scheduler withdraws its resend under an ACK and no resend of
  // the walk has been sent yet
  assign walk_void = (walk_q != WalkIdle) && walk_sent_q && !walk_granted_q && rtx_withdrawn_i &&
                     (rtx_withdrawn_session_i == walk_session_q);

  // Report a go-back that passed its last record, so its FIN is resent after the segments. A
  // go-back that an ACK ended early or that a close stopped resends no FIN.
  logic walk_done;

  assign walk_done = !walk_fast_q && !walk_stop && !walk_void && walk_last &&
                     (((walk_q == WalkCheck) && walk_acked) ||
                      ((walk_q == WalkOffer) && (rtx_req_pop_i || (withdraw && walk_sent_q))));

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      back_done[s] = back_skip[s] || (walk_done && (walk_session_q == session_t'(s)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_done_q <= '0;
    end else begin
      back_done_q <= back_done & ~open_hit;
    end
  end

  assign back_done_o = back_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q         <= WalkIdle;
      walk_ptr_q     <= '0;
      walk_sent_q    <= 1'b0;
      walk_granted_q <= 1'b0;
    end else begin
      if (walk_q == WalkIdle) begin
        walk_sent_q <= 1'b0;
      end else if ((walk_q == WalkOffer) && rtx_req_pop_i) begin
        walk_sent_q <= 1'b1;
      end
      if (walk_q == WalkIdle) begin
        walk_granted_q <= 1'b0;
      end else if (walk_sent_q && tx_note_i.valid && (tx_note_i.cls == CLS_RTX) &&
                   (tx_note_i.session == walk_session_q)) begin
        walk_granted_q <= 1'b1;
      end
      unique case (walk_q)
        WalkIdle: begin
          for (int s = 0; s < NumSessions; s++) begin
            if (walk_pick[s]) begin
              walk_ptr_q <= SessionIdxW'(s + 1);
              if (head_i[s] != sent_i[s]) begin
                walk_q <= WalkFetch;
              end
            end
          end
        end
        WalkFetch: walk_q <= walk_stop ? WalkIdle : WalkLatch;
        WalkLatch: walk_q <= walk_stop ? WalkIdle : WalkCheck;
        WalkCheck: begin
          if (walk_stop || (walk_acked && walk_last)) begin
            walk_q <= WalkIdle;
          end else if (walk_acked) begin
            walk_q <= WalkFetch;
          end else begin
            walk_q <= WalkOffer;
          end
        end
        WalkOffer: begin
          if (rtx_req_pop_i) begin
            walk_q <= (walk_fast_q || walk_last) ? WalkIdle : WalkFetch;
          end else if (withdraw) begin
            walk_q <= (walk_fast_q || walk_last || !walk_sent_q) ? WalkIdle : WalkFetch;
          end else if (walk_stop) begin
            walk_q <= WalkIdle;
          end
        end
        default:   walk_q <= WalkIdle;
      endcase
      if (walk_void) begin
        walk_q <= WalkIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (walk_q)
      WalkIdle: begin
        for (int s = 0; s < NumSessions; s++) begin
          if (walk_pick[s]) begin
            walk_session_q <= session_t'(s);
            walk_index_q   <= head_i[s];
            walk_end_q     <= sent_i[s];
            walk_fast_q    <= !back_pend_q[s];
          end
        end
      end
      WalkLatch: begin
        walk_record_q  <= walk_record_i;
        walk_end_seq_q <= walk_record_i[63:32] + seq_t'(walk_record_i[31:16]);
      end
      WalkCheck: begin
        if (walk_acked) begin
          walk_index_q <= walk_index_q + 1'b1;
        end
        desc_q <= '{
            cls: CLS_RTX,
            kind: CTL_ACK,
            session: walk_session_q,
            seq: walk_record_q[63:32],
            len: walk_record_q[31:16],
            sum: walk_record_q[15:0]
        };
      end
      WalkOffer: begin
        if (rtx_req_pop_i || withdraw) begin
          walk_index_q <= walk_index_q + 1'b1;
        end
      end
      default: ;
    endcase
  end

  // Hold the reclaim of records that a go-back still needs. The walk's own frame on the wire is
  // known by its index, and a frame left from an earlier walk holds its whole session.
  logic [IndexW-1:0] walk_head;
  logic [IndexW-1:0] walk_lead;
  logic [IndexW-1:0] wire_lead;
  logic              head_passed;
  logic              head_on_wire;

  assign walk_head = head_i[walk_session_q];
  assign walk_lead = walk_index_q - walk_head;
  assign wire_lead = wire_index_q - walk_head;
  assign head_passed = (walk_lead != '0) && (walk_lead <= IndexW'(NUM_RECORDS));
  assign head_on_wire = (wire_lead == '0) || (wire_lead > IndexW'(NUM_RECORDS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_own_q <= 1'b0;
    end else if ((walk_q == WalkOffer) && rtx_req_pop_i) begin
      wire_own_q <= 1'b1;
    end else if ((walk_q == WalkIdle) && (walk_pick != '0)) begin
      wire_own_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((walk_q == WalkOffer) && rtx_req_pop_i) begin
      wire_index_q <= walk_index_q;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSessions; s++) begin
      if (walk_session_q == session_t'(s)) begin
        reclaim_hold_o[s] = ((walk_q != WalkIdle) && !head_passed) ||
                            (on_wire_q[s] && (!wire_own_q || head_on_wire));
      end else begin
        reclaim_hold_o[s] = on_wire_q[s];
      end
    end
  end

  assign walk_fetch_o    = walk_q == WalkFetch;
  assign walk_session_o  = walk_session_q;
  assign walk_index_o    = walk_index_q[RECORD_W-1:0];
  assign rtx_req_valid_o = walk_q == WalkOffer;
  assign rtx_req_o       = desc_q;

  logic unused_fields;
  assign unused_fields = ^{tx_note_i.kind, tx_note_i.seq, tx_note_i.len,
                           tx_note_i.ack, tx_note_i.aborted, cfg_i.local_mac, cfg_i.rcv_wnd,
                           cfg_i.rcv_wscale, cfg_i.ip_ttl, cfg_i.resv_limit};

  `YL_ASSERT(a_pop_offered, rtx_req_pop_i |-> rtx_req_valid_o, clk_i, rst_ni)
  `YL_ASSERT(a_void_no_pop, walk_void |-> !rtx_req_pop_i, clk_i, rst_ni)
  `YL_ASSERT(
      a_one_on_wire,
      (rtx_req_pop_i && rtx_req_valid_o) |-> (!on_wire_q[walk_session_q] || done_hit[walk_session_q]),
      clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_out_known, {rtx_req_valid_o, rtx_busy_o, tmr_evt_o.valid, evt_o.valid}, clk_i,
                   rst_ni)

endmodule
