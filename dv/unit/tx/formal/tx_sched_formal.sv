// Scheduler proof wrapper, two sessions

module tx_sched_formal
  import yl_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic         [1:0] data_req_i,
    input logic         [1:0] ctl_req_i,
    input ctl_kind_e          ctl_kind_0_i,
    input ctl_kind_e          ctl_kind_1_i,
    input sched_status_t      status_0_i,
    input sched_status_t      status_1_i,
    input len_t               unsent_len_0_i,
    input len_t               unsent_len_1_i,
    input csum_t              unsent_sum_0_i,
    input csum_t              unsent_sum_1_i,
    input logic               rtx_req_valid_i,
    input tx_desc_t           rtx_req_i,
    input logic               prep_delay_i,
    input seq_t               frame_ack_i,
    input logic               start_ok_next_i,
    input logic               tx_end_i,
    input logic               spec_armed_i,
    input logic               spec_reserve_i,
    input logic               spec_go_i,
    input logic               spec_ack_hold_i,
    input logic               spec_session_i,
    input logic               kill_valid_i,
    input logic               kill_session_i
);

  localparam int unsigned NumSessions = 2;
  localparam int unsigned AgeLimit = 2;
  localparam int unsigned ClassBound = AgeLimit + 2;
  localparam int unsigned SessionBound = 2 * ClassBound + 1;
  localparam int unsigned Settle = 4;

  sched_status_t                  status        [NumSessions];
  ctl_kind_e                      ctl_kind      [NumSessions];
  seq_t                           no_answer_seq [NumSessions];
  len_t                           unsent_len    [NumSessions];
  csum_t                          unsent_sum    [NumSessions];
  logic                           rtx_req_pop;
  logic                           prep_valid;
  tx_desc_t                       prep_desc;
  logic                           prep_ready;
  logic                           prep_done;
  logic                           tx_start;
  logic                           tx_start_spec;
  tx_note_t                       tx_note;
  logic         [NumSessions-1:0] in_flight;
  tx_end_t                        tx_end;
  spec_sched_t                    spec;
  kill_t                          kill;

  assign spec = '{
          armed: spec_armed_i,
          reserve: spec_reserve_i,
          go: spec_go_i,
          ack_hold: spec_ack_hold_i,
          session: session_t'(spec_session_i),
          seq: '0,
          len: '0,
          sum: '0
      };
  assign kill = '{valid: kill_valid_i, session: session_t'(kill_session_i)};

  assign status[0]     = status_0_i;
  assign status[1]     = status_1_i;
  assign ctl_kind[0]   = ctl_kind_0_i;
  assign ctl_kind[1]   = ctl_kind_1_i;

  // Leave the SYN_SENT answer out, its RST is no kill
  assign no_answer_seq = '{default: '0};

  assign unsent_len[0] = unsent_len_0_i;
  assign unsent_len[1] = unsent_len_1_i;
  assign unsent_sum[0] = unsent_sum_0_i;
  assign unsent_sum[1] = unsent_sum_1_i;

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
      .hdr_valid_i    ('1),
      .spec_i         (spec),
      .prep_valid_o   (prep_valid),
      .prep_desc_o    (prep_desc),
      .prep_ready_i   (prep_ready),
      .prep_done_i    (prep_done),
      .frame_ack_i    (frame_ack_i),
      .start_ok_next_i(start_ok_next_i),
      .tx_end_i       (tx_end),
      .tx_start_o     (tx_start),
      .tx_start_spec_o(tx_start_spec),
      .tx_note_o      (tx_note),
      .in_flight_o    (in_flight)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Builder and MAC models, the builder drops a frame of the armed session but a pure ACK
  // decided while ack_hold was low
  logic     slot_busy_q;
  session_t slot_session_q;
  logic     slot_rst_q;
  logic     slot_ack_q;
  logic     wire_busy_q;
  logic     past_valid_q;
  logic     hs;
  logic     ord_start;
  logic     drop;

  assign hs         = prep_valid && prep_ready;
  assign ord_start  = tx_start && !tx_start_spec;
  assign drop       = slot_busy_q && spec.armed && spec.session == slot_session_q && !ord_start
                   && (spec.ack_hold || !slot_ack_q);
  assign prep_ready = !slot_busy_q;
  assign prep_done  = slot_busy_q && !prep_delay_i && !drop;
  assign tx_end     = '{valid: tx_end_i, aborted: 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q    <= 1'b0;
      slot_session_q <= '0;
      slot_rst_q     <= 1'b0;
      slot_ack_q     <= 1'b0;
      wire_busy_q    <= 1'b0;
      past_valid_q   <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      if (hs) begin
        slot_busy_q    <= 1'b1;
        slot_session_q <= prep_desc.session;
        slot_rst_q     <= prep_desc.cls == CLS_CTRL && prep_desc.kind == CTL_RST;
        slot_ack_q     <= prep_desc.cls == CLS_CTRL && prep_desc.kind == CTL_ACK;
      end else if (ord_start || drop) begin
        slot_busy_q <= 1'b0;
      end
      if (tx_start) wire_busy_q <= 1'b1;
      else if (tx_end_i) wire_busy_q <= 1'b0;
    end
  end

  // Requests stay up until served, the retransmit head drops after a pop
  logic     [1:0] data_req_q;
  logic     [1:0] ctl_req_q;
  logic           rtx_valid_q;
  logic           rtx_pop_q;
  tx_desc_t       rtx_req_q;
  logic     [1:0] data_note;
  logic     [1:0] ctl_note;

  for (genvar s = 0; s < NumSessions; s++) begin : g_note
    assign data_note[s] = tx_note.valid && tx_note.session == session_t'(s) && tx_note.cls == CLS_DATA;
    assign ctl_note[s] = tx_note.valid && tx_note.session == session_t'(s) && tx_note.cls == CLS_CTRL;
  end

  // Speculative request history and killed sessions
  logic     [2:0] armed_q;
  session_t       armed_session_q[3];
  logic           reserve_q;
  logic           go_ok_q;
  logic           go_q;
  logic     [2:0] ack_free_q;
  logic     [1:0] killed_q;
  logic     [1:0] killed_old_q;
  logic     [1:0] kill_now;
  logic     [1:0] rst_started_q;
  logic     [1:0] rst_noted_q;
  logic     [1:0] busy_data_q;
  logic           rtx_offered_q;
  logic           wire_spec_q;
  logic           spec_on_q;
  logic     [2:0] spec_tail_q;
  session_t       spec_sess_q;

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
      spec_tail_q <= {spec_tail_q[1:0], tx_end_i && wire_spec_q};
      if (tx_start_spec) begin
        spec_on_q   <= 1'b1;
        spec_sess_q <= spec.session;
      end else if (tx_end_i && wire_spec_q) begin
        spec_on_q <= 1'b0;
      end
      if (rtx_req_pop) busy_data_q[rtx_req_q.session] <= 1'b1;
      if (hs && prep_desc.cls inside {CLS_DATA, CLS_RTX}) busy_data_q[prep_desc.session] <= 1'b1;
      if (tx_note.valid && tx_note.cls inside {CLS_DATA, CLS_RTX}) busy_data_q[tx_note.session] <= 1'b0;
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
      assume ((data_req_i & data_req_q) == data_req_q);
      assume ((ctl_req_i & ctl_req_q) == ctl_req_q);
      assume (!(rtx_valid_q && !rtx_req_valid_i));
      assume (!(rtx_valid_q && rtx_req_i != rtx_req_q));
      assume (!(rtx_pop_q && rtx_req_valid_i));
      assume (!(start_ok_next_i && wire_busy_q));
      assume (!(tx_end_i && (!wire_busy_q || tx_start)));
      assume (rtx_req_i.session < session_t'(NumSessions));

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

  // Shadow state: frames granted and not yet ended, waits counted in decisions
  logic [1:0] granted_q;
  logic [3:0] data_run_q        [NumSessions];
  logic [3:0] ctl_run_q         [NumSessions];
  logic [4:0] data_wait_q       [NumSessions];
  logic [4:0] ctl_wait_q        [NumSessions];
  logic [1:0] data_ready;
  logic [1:0] ctl_ready;
  logic       hs_data;
  logic       hs_ctl;
  logic [4:0] data_class_wait_q;
  logic [4:0] ctl_class_wait_q;

  assign hs_data = hs && prep_desc.cls == CLS_DATA;
  assign hs_ctl  = hs && prep_desc.cls == CLS_CTRL;

  for (genvar s = 0; s < NumSessions; s++) begin : g_shadow
    logic data_waiting;
    logic ctl_waiting;
    logic served;

    logic armed_here;
    logic killed_here;

    // Requests of the armed session and of a killed one, other than its RST, do not wait.
    // Nor do those of a session whose speculative frame is in flight.
    assign armed_here   = (spec.armed && spec.session == session_t'(s))
                       || ((spec_on_q || spec_tail_q != '0) && spec_sess_q == session_t'(s));
    assign killed_here  = killed_q[s] || kill_now[s];
    assign data_waiting = data_req_i[s] && !granted_q[s] && !armed_here && !killed_here;
    assign ctl_waiting  = ctl_req_i[s] && !granted_q[s] && !armed_here
                       && !(killed_here && ctl_kind[s] != CTL_RST);
    assign served        = hs && prep_desc.session == session_t'(s);
    assign data_ready[s] = data_run_q[s] >= 4'(Settle);
    assign ctl_ready[s]  = ctl_run_q[s] >= 4'(Settle);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        granted_q[s]   <= 1'b0;
        data_run_q[s]  <= '0;
        ctl_run_q[s]   <= '0;
        data_wait_q[s] <= '0;
        ctl_wait_q[s]  <= '0;
      end else begin
        if (served) granted_q[s] <= 1'b1;
        else if (tx_note.valid && tx_note.session == session_t'(s) && tx_note.cls != CLS_SPEC)
          granted_q[s] <= 1'b0;
        else if (drop && slot_session_q == session_t'(s)) granted_q[s] <= 1'b0;

        data_run_q[s] <= !data_waiting ? '0 : data_ready[s] ? data_run_q[s] : data_run_q[s] + 4'd1;
        ctl_run_q[s]  <= !ctl_waiting ? '0 : ctl_ready[s] ? ctl_run_q[s] : ctl_run_q[s] + 4'd1;

        // A wait ends only with a frame of the same class for the session
        if (served && hs_data) data_wait_q[s] <= '0;
        else if (hs && data_ready[s] && data_wait_q[s] != 5'd31)
          data_wait_q[s] <= data_wait_q[s] + 5'd1;
        if (served && hs_ctl) ctl_wait_q[s] <= '0;
        else if (hs && ctl_ready[s] && ctl_wait_q[s] != 5'd31)
          ctl_wait_q[s] <= ctl_wait_q[s] + 5'd1;
      end
    end

    // Never a second grant before the note, and a bounded wait for every request
    always_comb begin
      if (rst_ni && past_valid_q) begin
`ifdef WAIT_BOUNDS
        assert (data_wait_q[s] <= 5'(SessionBound));
        assert (ctl_wait_q[s] <= 5'(SessionBound));
`else
        assert (!(served && granted_q[s]));
        assert (!(granted_q[s] && !in_flight[s]));
`endif
      end
    end
  end

  // Class waits, counted while the class has a request ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_class_wait_q <= '0;
      ctl_class_wait_q  <= '0;
    end else begin
      if (hs_data) data_class_wait_q <= '0;
      else if (hs && data_ready != '0) data_class_wait_q <= data_class_wait_q + 5'd1;
      if (hs_ctl) ctl_class_wait_q <= '0;
      else if (hs && ctl_ready != '0) ctl_class_wait_q <= ctl_class_wait_q + 5'd1;
    end
  end

`ifdef WAIT_BOUNDS
  always_comb begin
    if (rst_ni && past_valid_q) begin
      assert (data_class_wait_q <= 5'(ClassBound));
      assert (ctl_class_wait_q <= 5'(ClassBound));
    end
  end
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
