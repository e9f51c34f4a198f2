// Timers with the inputs that follow an OPEN

module yl_rtx_timers_open_env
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

  // OPEN of the two previous cycles
  logic     [1:0] env_open_q;
  session_t       env_session_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_open_q       <= '0;
      env_session_q[0] <= '0;
      env_session_q[1] <= '0;
    end else begin
      env_open_q       <= {env_open_q[0], cmd_i.valid && (cmd_i.op == CMD_OPEN)};
      env_session_q[0] <= cmd_i.session;
      env_session_q[1] <= env_session_q[0];
    end
  end

  // Show an opened session as the state owner does for two cycles, closed or in SYN_SENT, with
  // nothing outstanding and no ACK
  tmr_status_t env_status   [NumSessions];
  ack_note_t   env_ack_note;
  logic        env_ack_hit;

  always_comb begin
    env_ack_hit = 1'b0;
    for (int s = 0; s < NumSessions; s++) begin
      env_status[s] = status_i[s];
      for (int k = 0; k < 2; k++) begin
        if (env_open_q[k] && (env_session_q[k] == session_t'(s))) begin
          if (status_i[s].state != TCP_CLOSED) begin
            env_status[s].state = TCP_SYN_SENT;
          end
          env_status[s].snd_nxt = status_i[s].snd_una;
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (env_open_q[k] && (ack_note_i.session == env_session_q[k])) begin
        env_ack_hit = 1'b1;
      end
    end
    env_ack_note = ack_note_i;
    if (env_ack_hit) begin
      env_ack_note.valid = 1'b0;
    end
  end

  yl_rtx_timers #(
      .NumSessions(NumSessions)
  ) u_timers (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .tick_i                 (tick_i),
      .cfg_i                  (cfg_i),
      .cmd_i                  (cmd_i),
      .status_i               (env_status),
      .ack_note_i             (env_ack_note),
      .tx_note_i              (tx_note_i),
      .head_i                 (head_i),
      .sent_i                 (sent_i),
      .unsent_valid_i         (unsent_valid_i),
      .unsent_len_i           (unsent_len_i),
      .wnd_refused_i          (wnd_refused_i),
      .walk_fetch_o           (walk_fetch_o),
      .walk_session_o         (walk_session_o),
      .walk_index_o           (walk_index_o),
      .walk_record_i          (walk_record_i),
      .rtx_req_valid_o        (rtx_req_valid_o),
      .rtx_req_o              (rtx_req_o),
      .rtx_req_pop_i          (rtx_req_pop_i),
      .rtx_withdrawn_i        (rtx_withdrawn_i),
      .rtx_withdrawn_session_i(rtx_withdrawn_session_i),
      .rtx_busy_o             (rtx_busy_o),
      .back_done_o            (back_done_o),
      .reclaim_hold_o         (reclaim_hold_o),
      .tmr_evt_o              (tmr_evt_o),
      .evt_o                  (evt_o)
  );

endmodule
