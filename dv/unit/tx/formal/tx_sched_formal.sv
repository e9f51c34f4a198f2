// Scheduler proof wrapper

module tx_sched_formal
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = 2,
    parameter int unsigned FrameLenW   = 3
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic          [NumSessions-1:0]      data_req_i,
    input logic          [NumSessions-1:0]      ctl_req_i,
    input logic          [NumSessions-1:0][2:0] ctl_kind_i,
    input sched_status_t [NumSessions-1:0]      status_i,
    input seq_t          [NumSessions-1:0]      iss_i,
    input len_t          [NumSessions-1:0]      unsent_len_i,
    input csum_t         [NumSessions-1:0]      unsent_sum_i,
    input logic                                 rtx_req_valid_i,
    input tx_desc_t                             rtx_req_i,
    input logic                                 prep_delay_i,
    input seq_t                                 frame_ack_i,
    input logic                                 start_ok_next_i,
    input logic          [  FrameLenW-1:0]      frame_len_i,
    input logic                                 spec_armed_i,
    input logic                                 spec_reserve_i,
    input logic                                 spec_go_i,
    input logic                                 spec_ack_hold_i,
    input session_t                             spec_session_i,
    input logic                                 kill_valid_i,
    input session_t                             kill_session_i
);

  localparam int unsigned AgeLimit = 2;
  localparam int unsigned ClassBound = AgeLimit + 2;
  localparam int unsigned SessionBound = NumSessions * ClassBound + NumSessions - 1;
  localparam int unsigned Settle = 4;

  sched_status_t                   status        [NumSessions];
  seq_t                            iss           [NumSessions];
  ctl_kind_e                       ctl_kind      [NumSessions];
  seq_t                            no_answer_seq [NumSessions];
  len_t                            unsent_len    [NumSessions];
  csum_t                           unsent_sum    [NumSessions];
  logic                            rtx_req_pop;
  logic                            rtx_withdrawn;
  session_t                        rtx_withdrawn_session;
  logic                            prep_valid;
  tx_desc_t                        prep_desc;
  logic                            prep_withdraw;
  logic                            prep_ready;
  logic                            prep_done;
  logic                            tx_start;
  logic                            tx_start_spec;
  tx_note_t                        tx_note;
  tx_take_t                        tx_take;
  logic          [NumSessions-1:0] in_flight;
  tx_end_t                         tx_end;
  spec_sched_t                     spec;
  kill_t                           kill;

  assign spec = '{
          armed: spec_armed_i,
          reserve: spec_reserve_i,
          go: spec_go_i,
          ack_hold: spec_ack_hold_i,
          session: spec_session_i,
          seq: '0,
          len: '0,
          sum: '0
      };
  assign kill = '{valid: kill_valid_i, session: kill_session_i};

  for (genvar s = 0; s < NumSessions; s++) begin : g_inputs
    assign status[s]     = status_i[s];
    assign iss[s]        = iss_i[s];
    assign ctl_kind[s]   = ctl_kind_e'(ctl_kind_i[s]);
    assign unsent_len[s] = unsent_len_i[s];
    assign unsent_sum[s] = unsent_sum_i[s];
  end

  // Leave the SYN_SENT answer out, its RST is no kill
  assign no_answer_seq = '{default: '0};

  yl_tx_sched #(
      .NumSessions(NumSessions),
      .AgeLimit   (AgeLimit)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tick_i         (1'b0),
      .cfg_i          ('0),
      .cmd_i          ('0),
      .kill_i         (kill),
      .status_i       (status),
      .iss_i          (iss),
      .data_req_i     (data_req_i),
      .ctl_req_i      (ctl_req_i),
      .ctl_kind_i     (ctl_kind),
      .rst_answer_i   ('0),
      .rst_seq_i      (no_answer_seq),
      .unsent_len_i   (unsent_len),
      .unsent_sum_i   (unsent_sum),
      .rtx_req_valid_i(rtx_req_valid_i),
      .rtx_req_i      (rtx_req_i),
      .rtx_req_pop_o  (rtx_req_pop),
      .rtx_withdrawn_o(rtx_withdrawn),
      .rtx_withdrawn_session_o(rtx_withdrawn_session),
      .hdr_valid_i    ('1),
      .spec_i         (spec),
      .prep_valid_o   (prep_valid),
      .prep_desc_o    (prep_desc),
      .prep_withdraw_o(prep_withdraw),
      .prep_ready_i   (prep_ready),
      .prep_done_i    (prep_done),
      .frame_ack_i    (frame_ack_i),
      .start_ok_next_i(start_ok_next_i),
      .tx_end_i       (tx_end),
      .tx_start_o     (tx_start),
      .tx_start_spec_o(tx_start_spec),
      .tx_note_o      (tx_note),
      .tx_take_o      (tx_take),
      .in_flight_o    (in_flight)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Builder and MAC models, the builder drops a frame of the armed session but a pure ACK
  // decided while ack_hold was low, and a frame the scheduler withdraws
  logic                     slot_busy_q;
  session_t                 slot_session_q;
  logic                     slot_rst_q;
  logic                     slot_ack_q;
  logic                     slot_rtx_q;
  logic                     wire_busy_q;
  logic     [FrameLenW-1:0] wire_left_q;
  logic                     frame_end;
  logic                     past_valid_q;
  logic                     hs;
  logic                     ord_start;
  logic                     drop;

  assign hs = prep_valid && prep_ready;
  assign ord_start = tx_start && !tx_start_spec;
  assign drop       = slot_busy_q && !ord_start && (prep_withdraw || (spec.armed
                   && spec.session == slot_session_q && (spec.ack_hold || !slot_ack_q)));
  assign prep_ready = !slot_busy_q;
  assign prep_done = slot_busy_q && !prep_delay_i && !drop;
  assign frame_end = wire_busy_q && wire_left_q == '0;
  assign tx_end = '{valid: frame_end, aborted: 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q    <= 1'b0;
      slot_session_q <= '0;
      slot_rst_q     <= 1'b0;
      slot_ack_q     <= 1'b0;
      slot_rtx_q     <= 1'b0;
      wire_busy_q    <= 1'b0;
      wire_left_q    <= '0;
      past_valid_q   <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      if (hs) begin
        slot_busy_q    <= 1'b1;
        slot_session_q <= prep_desc.session;
        slot_rst_q     <= prep_desc.cls == CLS_CTRL && prep_desc.kind == CTL_RST;
        slot_ack_q     <= prep_desc.cls == CLS_CTRL && prep_desc.kind == CTL_ACK;
        slot_rtx_q     <= prep_desc.cls == CLS_RTX;
      end else if (ord_start || drop) begin
        slot_busy_q <= 1'b0;
      end

      // End each frame 1 to 2**FrameLenW cycles after its start, the length chosen freely
      if (tx_start) begin
        wire_busy_q <= 1'b1;
        wire_left_q <= frame_len_i;
      end else if (frame_end) begin
        wire_busy_q <= 1'b0;
      end else if (wire_busy_q) begin
        wire_left_q <= wire_left_q - FrameLenW'(1);
      end
    end
  end

  // Requests stay up until served, the retransmit head drops after a pop
  logic     [NumSessions-1:0] data_req_q;
  logic     [NumSessions-1:0] ctl_req_q;
  logic                       rtx_valid_q;
  logic                       rtx_pop_q;
  tx_desc_t                   rtx_req_q;
  logic     [NumSessions-1:0] data_note;
  logic     [NumSessions-1:0] ctl_note;

  for (genvar s = 0; s < NumSessions; s++) begin : g_note
    assign data_note[s] = tx_note.valid && tx_note.session == session_t'(s) && tx_note.cls == CLS_DATA;
    assign ctl_note[s] = tx_note.valid && tx_note.session == session_t'(s) && tx_note.cls == CLS_CTRL;
  end

  // Speculative request history and killed sessions
  logic     [            2:0] armed_q;
  session_t                   armed_session_q[3];
  logic                       reserve_q;
  logic                       go_ok_q;
  logic                       go_q;
  logic     [            2:0] ack_free_q;
  logic     [NumSessions-1:0] killed_q;
  logic     [NumSessions-1:0] killed_old_q;
  logic     [NumSessions-1:0] kill_now;
  logic     [NumSessions-1:0] rst_started_q;
  logic     [NumSessions-1:0] rst_noted_q;
  logic     [NumSessions-1:0] busy_data_q;
  logic                       rtx_offered_q;
  logic                       wire_spec_q;
  logic                       spec_on_q;
  logic     [            2:0] spec_tail_q;
  session_t                   spec_sess_q;

  for (genvar s = 0; s < NumSessions; s++) begin : g_kill
    assign kill_now[s] = kill.valid && kill.session == session_t'(s);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= '0;
      reserve_q     <= 1'b0;
      go_ok_q       <= 1'b0;
      go_q          <= 1'b0;
      ack_free_q    <= '0;
      killed_q      <= '0;
      killed_old_q  <= '0;
      rst_started_q <= '0;
      rst_noted_q   <= '0;
      busy_data_q   <= '0;
      rtx_offered_q <= 1'b0;
      wire_spec_q   <= 1'b0;
      spec_on_q     <= 1'b0;
      spec_tail_q   <= '0;
      spec_sess_q   <= '0;
      for (int i = 0; i < 3; i++) armed_session_q[i] <= '0;
    end else begin
      armed_q            <= {armed_q[1:0], spec.armed};
      armed_session_q[0] <= spec.session;
      armed_session_q[1] <= armed_session_q[0];
      armed_session_q[2] <= armed_session_q[1];
      reserve_q          <= spec.reserve;
      go_ok_q            <= spec.go && start_ok_next_i;
      go_q               <= spec.go;
      ack_free_q         <= {ack_free_q[1:0], !spec.ack_hold};
      killed_q           <= killed_q | kill_now;
      killed_old_q       <= killed_q;
      if (ord_start && slot_rst_q) rst_started_q[slot_session_q] <= 1'b1;
      rtx_offered_q <= rtx_req_valid_i;

      // One speculative frame at a time, from its start to its end
      if (tx_start) wire_spec_q <= tx_start_spec;
      spec_tail_q <= {spec_tail_q[1:0], frame_end && wire_spec_q};
      if (tx_start_spec) begin
        spec_on_q   <= 1'b1;
        spec_sess_q <= spec.session;
      end else if (frame_end && wire_spec_q) begin
        spec_on_q <= 1'b0;
      end
      if (rtx_req_pop) busy_data_q[rtx_req_q.session] <= 1'b1;
      if (hs && prep_desc.cls inside {CLS_DATA, CLS_RTX}) busy_data_q[prep_desc.session] <= 1'b1;
      if (tx_note.valid && tx_note.cls inside {CLS_DATA, CLS_RTX})
        busy_data_q[tx_note.session] <= 1'b0;
      if (rtx_withdrawn) busy_data_q[rtx_withdrawn_session] <= 1'b0;
      if (tx_note.valid && tx_note.cls == CLS_CTRL && tx_note.kind == CTL_RST) begin
        rst_noted_q[tx_note.session] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_req_q  <= '0;
      ctl_req_q   <= '0;
      rtx_valid_q <= 1'b0;
      rtx_pop_q   <= 1'b0;
      rtx_req_q   <= '0;
    end else begin
      data_req_q  <= data_req_i & ~data_note;
      ctl_req_q   <= ctl_req_i & ~ctl_note;
      rtx_valid_q <= rtx_req_valid_i && !rtx_req_pop;
      rtx_pop_q   <= rtx_req_pop;
      rtx_req_q   <= rtx_req_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef WAIT_BOUNDS
      assume ((data_req_i & data_req_q) == data_req_q);
`endif
      assume ((ctl_req_i & ctl_req_q) == ctl_req_q);
      assume (!(rtx_valid_q && !rtx_req_valid_i));
      assume (!(rtx_valid_q && rtx_req_i != rtx_req_q));
      assume (!(rtx_pop_q && rtx_req_valid_i));
      assume (!(start_ok_next_i && wire_busy_q));
      assume (rtx_req_i.session < session_t'(NumSessions));
      assume (spec.session < session_t'(NumSessions));
      assume (kill.session < session_t'(NumSessions));

      // Arms follow the arm checks: a session with data or a retransmission pending is refused,
      // and the check pipeline leaves two cycles between a disarm and the next arm
      if (spec.armed && !armed_q[0]) begin
        assume (!armed_q[1] && !data_req_i[spec.session] && !busy_data_q[spec.session]);
        assume (!spec_on_q);
        assume (!(rtx_req_valid_i && rtx_req_i.session == spec.session));
        assume (!(rtx_offered_q && rtx_req_q.session == spec.session));
      end
      assume (!(spec.armed && data_req_i[spec.session]));
      assume (!(spec.armed && rtx_req_valid_i && rtx_req_i.session == spec.session));

      // The builder keeps the armed session until the frame starts, and a kill disarms it.
      // ack_hold is high while the port is reserved and from the cycle after the commit.
      assume (!(spec.go && !tx_start && !spec.armed));
      assume (!(spec.reserve && !spec.ack_hold));
      assume (!(go_q && spec.go && !spec.ack_hold));
      assume (!((armed_q[0] || go_ok_q) && (spec.armed || spec.go || tx_start_spec)
                && spec.session != armed_session_q[0]));
      assume (!(spec.go && (killed_q[spec.session] || kill_now[spec.session])));

      // Only a killed session owes an RST, and nothing once its RST is sent. The answer kind
      // is made inside the scheduler from rst_answer, which stays low here.
      for (int s = 0; s < NumSessions; s++) begin
        assume (ctl_kind[s] != CTL_RST_ANSWER);
        assume (!(ctl_kind[s] == CTL_RST && !killed_q[s] && !kill_now[s]));
        assume (!(ctl_req_i[s] && (killed_q[s] || kill_now[s]) && ctl_kind[s] != CTL_RST));
        assume (!(ctl_req_i[s] && rst_noted_q[s]));
      end
    end
  end

  // Frames handed to the builder and not yet noted or dropped
  logic [NumSessions-1:0] granted_q;

  for (genvar s = 0; s < NumSessions; s++) begin : g_granted
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_q[s] <= 1'b0;
      end else if (hs && prep_desc.session == session_t'(s)) begin
        granted_q[s] <= 1'b1;
      end else if (tx_note.valid && tx_note.session == session_t'(s) && tx_note.cls != CLS_SPEC) begin
        granted_q[s] <= 1'b0;
      end else if (drop && slot_session_q == session_t'(s)) begin
        granted_q[s] <= 1'b0;
      end
    end

    // Never a second frame for a session before the note of its first
    always_comb begin
      if (rst_ni && past_valid_q) begin
        assert (!(hs && prep_desc.session == session_t'(s) && granted_q[s]));
        assert (!(granted_q[s] && !in_flight[s]));
      end
    end
  end

`ifdef WAIT_BOUNDS
  // Waiting requests, seen at the ports. A request waits while it is up and nothing of its
  // session is held back, granted or on the wire as the armed frame, from its start cycle on. The pure ACK of the armed
  // session waits while ack_hold is low.
  logic      [NumSessions-1:0] armed_now;
  logic      [NumSessions-1:0] spec_here;
  logic      [NumSessions-1:0] killed_here;
  logic      [NumSessions-1:0] data_waiting;
  logic      [NumSessions-1:0] ctl_waiting;
  logic                        rtx_waiting;
  logic      [NumSessions-1:0] data_ready;
  logic      [NumSessions-1:0] ctl_ready;
  logic                        rtx_ready;
  logic      [            2:0] data_run_q   [NumSessions];
  logic      [            2:0] ctl_run_q    [NumSessions];
  logic      [            2:0] rtx_run_q;
  ctl_kind_e                   ctl_kind_q   [NumSessions];
  session_t                    rtx_session;

  for (genvar s = 0; s < NumSessions; s++) begin : g_waiting
    assign armed_now[s] = spec.armed && spec.session == session_t'(s);
    assign spec_here[s] = ((spec_on_q || spec_tail_q != '0) && spec_sess_q == session_t'(s))
                       || (tx_start_spec && spec.session == session_t'(s));
    assign killed_here[s] = killed_q[s] || kill_now[s];
    assign data_waiting[s] = data_req_i[s] && !granted_q[s] && !armed_now[s] && !spec_here[s]
                          && !killed_here[s];
    assign ctl_waiting[s] = ctl_req_i[s] && ctl_kind[s] == ctl_kind_q[s] && !granted_q[s]
                         && !(armed_now[s] && (spec.ack_hold || ctl_kind[s] != CTL_ACK))
                         && !spec_here[s] && !(killed_here[s] && ctl_kind[s] != CTL_RST);
  end

  assign rtx_session = rtx_req_i.session;
  assign rtx_waiting = rtx_req_valid_i && !granted_q[rtx_session] && !armed_now[rtx_session]
                    && !spec_here[rtx_session] && !killed_here[rtx_session];

  // Ready once waiting for Settle cycles in a row, the latency from a request to a pick
  for (genvar s = 0; s < NumSessions; s++) begin : g_ready
    assign data_ready[s] = data_waiting[s] && data_run_q[s] == 3'(Settle);
    assign ctl_ready[s]  = ctl_waiting[s] && ctl_run_q[s] == 3'(Settle);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_run_q[s] <= '0;
        ctl_run_q[s]  <= '0;
        ctl_kind_q[s] <= CTL_ACK;
      end else begin
        ctl_kind_q[s] <= ctl_kind[s];
        if (!data_waiting[s]) data_run_q[s] <= '0;
        else if (data_run_q[s] != 3'(Settle)) data_run_q[s] <= data_run_q[s] + 3'd1;
        if (!ctl_waiting[s]) ctl_run_q[s] <= '0;
        else if (ctl_run_q[s] != 3'(Settle)) ctl_run_q[s] <= ctl_run_q[s] + 3'd1;
      end
    end
  end

  assign rtx_ready = rtx_waiting && rtx_run_q == 3'(Settle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtx_run_q <= '0;
    end else if (!rtx_waiting) begin
      rtx_run_q <= '0;
    end else if (rtx_run_q != 3'(Settle)) begin
      rtx_run_q <= rtx_run_q + 3'd1;
    end
  end

  // Waits counted in decisions. A decision is read from the scheduler by name, and it reaches
  // the builder two cycles later.
  logic           decide;
  logic     [2:0] class_win;
  logic     [2:0] class_has;
  session_t       win_session;
  logic     [2:0] class_ready;
  logic     [2:0] class_wait_q[          3];
  logic     [3:0] data_wait_q [NumSessions];
  logic     [3:0] ctl_wait_q  [NumSessions];

  // A kill drops picks at the decision, and so does a speculative start in the cycle before
  logic pick_dropped;

  assign pick_dropped = kill.valid || (u_dut.class_spec & {u_dut.ctl_pick_q.found,
                                                           u_dut.data_pick_q.found,
                                                           u_dut.rtx_pick_q}) != '0;
  assign decide      = u_dut.decide;
  assign class_win   = u_dut.class_win;
  assign class_has   = u_dut.class_has;
  assign win_session = u_dut.win_session;
  assign class_ready = {ctl_ready != '0, data_ready != '0, rtx_ready};

  // A wait restarts when its request is not ready at a decision, and at a decision that drops
  // a pick of a killed session or of one whose speculative frame has just started, without
  // aging its class
  for (genvar c = 0; c < 3; c++) begin : g_class_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        class_wait_q[c] <= '0;
      end else if (decide) begin
        if (class_win[c] || pick_dropped || !class_ready[c]) class_wait_q[c] <= '0;
        else if (class_wait_q[c] != '1) class_wait_q[c] <= class_wait_q[c] + 3'd1;
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (class_wait_q[c] <= 3'(ClassBound));
      end
    end
  end

  // Record the sessions that won the class during each session's wait
  logic [NumSessions-1:0] data_passed_q[NumSessions];
  logic [NumSessions-1:0] ctl_passed_q [NumSessions];

  for (genvar s = 0; s < NumSessions; s++) begin : g_session_wait
    logic data_won;
    logic ctl_won;

    assign data_won = class_win[1] && win_session == session_t'(s);
    assign ctl_won  = class_win[2] && win_session == session_t'(s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_wait_q[s]   <= '0;
        ctl_wait_q[s]    <= '0;
        data_passed_q[s] <= '0;
        ctl_passed_q[s]  <= '0;
      end else if (decide) begin
        if (data_won || pick_dropped || !data_ready[s]) begin
          data_wait_q[s]   <= '0;
          data_passed_q[s] <= '0;
        end else begin
          if (data_wait_q[s] != '1) data_wait_q[s] <= data_wait_q[s] + 4'd1;
          if (class_win[1]) data_passed_q[s][win_session] <= 1'b1;
        end
        if (ctl_won || pick_dropped || !ctl_ready[s]) begin
          ctl_wait_q[s]   <= '0;
          ctl_passed_q[s] <= '0;
        end else begin
          if (ctl_wait_q[s] != '1) ctl_wait_q[s] <= ctl_wait_q[s] + 4'd1;
          if (class_win[2]) ctl_passed_q[s][win_session] <= 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (data_wait_q[s] <= 4'(SessionBound));
        assert (ctl_wait_q[s] <= 4'(SessionBound));
      end
    end
  end

`ifndef BOUNDS_ONLY
  // Match the scheduler's state to the shadow state, so that the bounds are inductive
  logic drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drop_q <= 1'b0;
    else drop_q <= drop;
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_flight_inv
    logic pending_here;
    logic clearing_here;

    assign pending_here = (u_dut.sel_q.valid && u_dut.sel_q.session == session_t'(s))
                       || (u_dut.prep_valid_q && u_dut.prep_desc_q.session == session_t'(s));
    assign clearing_here = u_dut.clear_valid_q && !u_dut.clear_spec_q
                        && u_dut.clear_session_q == session_t'(s);

    always_comb begin
      if (rst_ni) begin
        assert (!pending_here || (u_dut.in_flight_q[s] && !granted_q[s]));
        assert (!(slot_busy_q && slot_session_q == session_t'(s) && wire_busy_q && !wire_spec_q
                  && u_dut.wire_desc_q.session == session_t'(s)));
        assert (!granted_q[s] || u_dut.in_flight_q[s]);
        assert (granted_q[s] == ((slot_busy_q && slot_session_q == session_t'(s))
                                 || (wire_busy_q && !wire_spec_q
                                     && u_dut.wire_desc_q.session == session_t'(s))));
        assert (!u_dut.in_flight_q[s] || granted_q[s] || pending_here || clearing_here
                || (drop_q && slot_session_q == session_t'(s)));
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (u_dut.killed_q == killed_q);
      assert (u_dut.wire_busy_q == wire_busy_q);
      assert (u_dut.slot_full_q == (slot_busy_q || drop_q));
      assert (!(slot_busy_q || drop_q) || u_dut.held_desc_q.session == slot_session_q);
      assert (!slot_busy_q || granted_q[slot_session_q]);
      assert (!(slot_busy_q && drop_q));
      assert (!u_dut.sel_q.valid || (!u_dut.prep_valid_q && !slot_busy_q));
      assert (!u_dut.prep_valid_q || !slot_busy_q);
      assert (!wire_busy_q || wire_spec_q == (u_dut.wire_desc_q.cls == CLS_SPEC));
      assert (!wire_busy_q || wire_spec_q || granted_q[u_dut.wire_desc_q.session]);
      assert (!u_dut.spec_flight_q || u_dut.tx_start_spec_q
              || ((spec_on_q || spec_tail_q[0]) && spec_sess_q == u_dut.spec_flight_session_q));
      assert (spec_on_q == (wire_busy_q && wire_spec_q));
      assert (!u_dut.sel_q.valid || u_dut.sel_q.cls != CLS_SPEC);
      assert (!u_dut.prep_valid_q || u_dut.prep_desc_q.cls != CLS_SPEC);
      assert (!u_dut.slot_full_q || u_dut.held_desc_q.cls != CLS_SPEC);
      assert (!slot_busy_q || slot_ack_q == (u_dut.held_desc_q.cls == CLS_CTRL
                                            && u_dut.held_desc_q.kind == CTL_ACK));
      assert (!slot_busy_q || slot_rst_q == (u_dut.held_desc_q.cls == CLS_CTRL
                                            && u_dut.held_desc_q.kind == CTL_RST));
      assert (!u_dut.tx_start_q || !wire_busy_q);
      assert (!u_dut.tx_start_spec_q || u_dut.tx_start_q);
      assert (!(u_dut.tx_start_q && !u_dut.tx_start_spec_q) || slot_busy_q);
      assert (spec_sess_q < session_t'(NumSessions));
      assert (slot_session_q < session_t'(NumSessions));
      assert (u_dut.spec_flight_session_q < session_t'(NumSessions));
      assert (u_dut.wire_desc_q.session < session_t'(NumSessions));
      assert (u_dut.held_desc_q.session < session_t'(NumSessions));
      assert (u_dut.sel_q.session < session_t'(NumSessions));
      assert (u_dut.prep_desc_q.session < session_t'(NumSessions));
      assert (u_dut.clear_session_q < session_t'(NumSessions));
      assert (u_dut.data_pick_q.session < session_t'(NumSessions));
      assert (u_dut.ctl_pick_q.session < session_t'(NumSessions));
      assert (u_dut.data_ptr_q <= session_t'(NumSessions));
      assert (u_dut.ctl_ptr_q <= session_t'(NumSessions));
      for (int c = 0; c < 3; c++) assert (u_dut.age_q[c] <= 2'(AgeLimit));
    end
  end

  // Bound each class wait by the scheduler's ages
  logic [1:0] age[3];

  assign age[0] = u_dut.age_q[0];
  assign age[1] = u_dut.age_q[1];
  assign age[2] = u_dut.age_q[2];

  always_comb begin
    if (rst_ni) begin
      assert (class_wait_q[0] <= 3'(age[0]));
      assert (age[1] == 2'(AgeLimit) || class_wait_q[1] <= 3'(age[1]));
      assert (class_wait_q[1] <= 3'(AgeLimit + 1));
      assert (class_wait_q[1] != 3'(AgeLimit + 1) || age[0] == 2'd0
              || (age[0] == 2'd1 && age[2] != 2'(AgeLimit)));
      assert (age[2] == 2'(AgeLimit) || class_wait_q[2] <= 3'(age[2]));
      assert (class_wait_q[2] != 3'(AgeLimit + 1) || age[0] == 2'd0 || age[1] == 2'd0);
      assert (class_wait_q[2] != 3'(AgeLimit + 2)
              || (age[0] != 2'(AgeLimit) && age[1] != 2'(AgeLimit)));
    end
  end

  // Bound each session wait by its class wait and the round-robin order. A session that won the
  // class during a wait comes after the waiting session in the order that starts at the pointer.
  function automatic session_t rr_rank(session_t session, session_t ptr);
    session_t start;
    start = (ptr >= session_t'(NumSessions)) ? '0 : ptr;
    return (session >= start) ? session - start : session + session_t'(NumSessions) - start;
  endfunction

  session_t data_rank     [NumSessions];
  session_t ctl_rank      [NumSessions];
  session_t win_data_rank;
  session_t win_ctl_rank;

  assign win_data_rank = rr_rank(win_session, u_dut.data_ptr_q);
  assign win_ctl_rank  = rr_rank(win_session, u_dut.ctl_ptr_q);

  for (genvar s = 0; s < NumSessions; s++) begin : g_session_inv
    logic [4:0] data_slack;
    logic [4:0] ctl_slack;
    logic       data_passed_by_win;
    logic       ctl_passed_by_win;

    assign data_rank[s] = rr_rank(session_t'(s), u_dut.data_ptr_q);
    assign ctl_rank[s]  = rr_rank(session_t'(s), u_dut.ctl_ptr_q);
    assign data_slack   = 5'($countones(data_passed_q[s])) * 5'(ClassBound + 1);
    assign ctl_slack    = 5'($countones(ctl_passed_q[s])) * 5'(ClassBound + 1);
    assign data_passed_by_win = data_ready[s] && class_win[1] && win_session != session_t'(s);
    assign ctl_passed_by_win  = ctl_ready[s] && class_win[2] && win_session != session_t'(s);

    always_comb begin
      if (rst_ni) begin
        assert (!data_passed_q[s][s] && !ctl_passed_q[s][s]);
        assert (5'(data_wait_q[s]) <= 5'(class_wait_q[1]) + data_slack);
        assert (5'(ctl_wait_q[s]) <= 5'(class_wait_q[2]) + ctl_slack);
        for (int t = 0; t < NumSessions; t++) begin
          assert (!data_passed_q[s][t] || data_rank[t] > data_rank[s]);
          assert (!ctl_passed_q[s][t] || ctl_rank[t] > ctl_rank[s]);
        end
      end
      if (rst_ni && decide && !pick_dropped) begin
        assert (!data_passed_by_win || win_data_rank < data_rank[s]);
        assert (!ctl_passed_by_win || win_ctl_rank < ctl_rank[s]);
      end
    end
  end

  // Check that a ready class has a pick at the decision
  always_comb begin
    if (rst_ni && decide && !pick_dropped) begin
      assert ((class_ready & ~class_has) == '0);
    end
  end
`endif
`endif

  // Armed class and kill
  logic     start_prev_q;
  session_t start_session;

  assign start_session = tx_start_spec ? spec.session : slot_session_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) start_prev_q <= 1'b0;
    else start_prev_q <= tx_start;
  end

`ifndef WAIT_BOUNDS
  // The ISS of a session stays put, and every SYN carries it
  seq_t iss_q[NumSessions];

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSessions; s++) iss_q[s] <= iss[s];
  end

  always_comb begin
    if (started_q) begin
      for (int s = 0; s < NumSessions; s++) assume (iss[s] == iss_q[s]);
    end
    if (rst_ni && tx_note.valid && tx_note.cls == CLS_CTRL && tx_note.kind == CTL_SYN) begin
      assert (tx_note.seq == iss[tx_note.session]);
    end
  end

  // Recheck: a decided frame whose request changed in cycle n, a resend that snd_una covers
  // wholly in n, or a frame whose session started its speculative frame in n, does not start
  // after n + 2
  logic      [NumSessions-1:0] lost_q;

  // Covered resends are judged from registered snd_una and a registered end, so that the
  // scheduler's own registers match them bit for bit and no sum needs an invariant
  seq_t                        una_q      [NumSessions];
  seq_t                        pop_seq_q  [NumSessions];
  len_t                        pop_len_q  [NumSessions];
  seq_t                        pop_end_q  [NumSessions];
  logic      [NumSessions-1:0] covered;
  logic      [NumSessions-1:0] rtx_lost_q;
  logic      [NumSessions-1:0] rtx_lost_late_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSessions; s++) begin
      una_q[s]     <= status[s].snd_una;
      pop_end_q[s] <= pop_seq_q[s] + seq_t'(pop_len_q[s]);
    end
    if (rtx_req_pop) begin
      pop_seq_q[rtx_req_q.session] <= rtx_req_q.seq;
      pop_len_q[rtx_req_q.session] <= rtx_req_q.len;
    end
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_covered
    assign covered[s] = $signed(una_q[s] - pop_end_q[s]) >= 0;
  end

  logic      [NumSessions-1:0] lost_late_q;
  logic      [NumSessions-1:0] lost_old_q;
  tx_class_e                   take_cls_q [NumSessions];
  ctl_kind_e                   take_kind_q[NumSessions];

  for (genvar s = 0; s < NumSessions; s++) begin : g_recheck
    logic      take_here;
    tx_class_e cls;
    ctl_kind_e kind;
    logic      bad;

    assign take_here = tx_take.valid && tx_take.session == session_t'(s);
    assign cls = take_here ? tx_take.cls : take_cls_q[s];
    assign kind = take_here ? tx_take.kind : take_kind_q[s];
    assign bad = (cls == CLS_CTRL && kind inside {CTL_SYN, CTL_FIN, CTL_PROBE}
                  && !(ctl_req_i[s] && ctl_kind[s] == kind))
              || (cls == CLS_DATA && !data_req_i[s])
              || (tx_start_spec && spec.session == session_t'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lost_q[s]      <= 1'b0;
        lost_late_q[s] <= 1'b0;
        lost_old_q[s]  <= 1'b0;
        take_cls_q[s]  <= CLS_CTRL;
        take_kind_q[s] <= CTL_ACK;
      end else if (take_here) begin
        lost_q[s]      <= bad;
        lost_late_q[s] <= 1'b0;
        lost_old_q[s]  <= 1'b0;
        take_cls_q[s]  <= tx_take.cls;
        take_kind_q[s] <= tx_take.kind;
      end else begin
        lost_q[s]      <= lost_q[s] || bad;
        lost_late_q[s] <= lost_q[s];
        lost_old_q[s]  <= lost_late_q[s];
      end
    end

    // The covered bit of cycle n + 1 reflects snd_una of n, and counts from the cycle after the
    // take, when the scheduler's snd_una register belongs to the decided session
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rtx_lost_q[s]      <= 1'b0;
        rtx_lost_late_q[s] <= 1'b0;
      end else if (take_here) begin
        rtx_lost_q[s]      <= 1'b0;
        rtx_lost_late_q[s] <= 1'b0;
      end else begin
        rtx_lost_q[s]      <= rtx_lost_q[s] || (take_cls_q[s] == CLS_RTX && covered[s]);
        rtx_lost_late_q[s] <= rtx_lost_q[s];
      end
    end
  end

  // Every resend that leaves the slot without a start is reported two cycles later, and only a
  // stale one
  logic [1:0] rtx_drop_q;
  session_t   rtx_drop_session_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rtx_drop_q            <= '0;
      rtx_drop_session_q[0] <= '0;
      rtx_drop_session_q[1] <= '0;
    end else begin
      rtx_drop_q            <= {rtx_drop_q[0], drop && slot_rtx_q};
      rtx_drop_session_q[0] <= slot_session_q;
      rtx_drop_session_q[1] <= rtx_drop_session_q[0];
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      assert (rtx_withdrawn == rtx_drop_q[1]);
      assert (!rtx_withdrawn || rtx_withdrawn_session == rtx_drop_session_q[1]);
      assert (!(rtx_withdrawn && !lost_q[rtx_withdrawn_session]
                && !rtx_lost_q[rtx_withdrawn_session]));
      assert (!(ord_start && lost_old_q[slot_session_q]));
      assert (!(ord_start && rtx_lost_late_q[slot_session_q]));
      assert (!(tx_take.valid && (spec_on_q || spec_tail_q[1:0] != '0)
                && tx_take.session == spec_sess_q));
    end
  end

  always_comb begin
    if (rst_ni && past_valid_q) begin
      assert (!(ord_start && reserve_q));
      assert (!(tx_start_spec && !go_ok_q));
      assert (!(go_ok_q && !start_prev_q && !tx_start_spec));
      assert (!(hs && armed_q[2] && armed_session_q[2] == prep_desc.session
                && !(prep_desc.cls == CLS_CTRL && ack_free_q[2])));
      assert (!(hs && killed_old_q[prep_desc.session] &&
                !(prep_desc.cls == CLS_CTRL && prep_desc.kind == CTL_RST)));
      assert (!(tx_start && rst_started_q[start_session]));
    end
  end
`endif

endmodule
