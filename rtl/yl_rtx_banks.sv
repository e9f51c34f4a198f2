// Retransmit payload banks

`include "yl_assert.svh"

module yl_rtx_banks
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS,
    parameter int unsigned QueueDepth = 16,
    localparam int unsigned CountW = $clog2(QueueDepth) + 3
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       ing_valid_i,
    input  ing_wr_t                    ing_i,
    input  logic                       ing_allow_i,
    output logic                       ing_ready_o,
    input  cap_wr_t                    cap_wr_i,
    input  logic                       bank_rd_valid_i,
    input  bank_rd_t                   bank_rd_i,
    output logic                       bank_rd_ready_o,
    output logic                       bank_rd_data_valid_o,
    output logic     [LINE_DATA_W-1:0] bank_rd_data_o,
    output logic     [     CountW-1:0] ing_mark_o,
    output logic     [     CountW-1:0] ing_done_o
);

  localparam int unsigned CaptureDepth = 8;
  localparam int unsigned CaptureCountW = $clog2(CaptureDepth) + 3;

  // Registered capture beat
  cap_wr_t                      cap_q;
  logic                         cap_prev_q;

  // Writer operations
  logic                         cap_op_valid;
  logic                         cap_op_write;
  session_t                     cap_op_session;
  logic     [       LINE_W-1:0] cap_op_line;
  logic     [  LINE_DATA_W-1:0] cap_op_data;
  logic                         cap_room;
  logic                         cap_idle;
  logic                         cap_pending;
  logic     [CaptureCountW-1:0] cap_mark;
  logic     [CaptureCountW-1:0] cap_done;
  session_t                     cap_last_session_q;

  logic                         ing_op_valid;
  logic                         ing_op_write;
  session_t                     ing_op_session;
  logic     [       LINE_W-1:0] ing_op_line;
  logic     [  LINE_DATA_W-1:0] ing_op_data;
  logic                         ing_op_ready;
  logic                         ing_room;
  logic                         ing_idle;
  session_t                     ing_last_session_q;

  // Transmit read
  logic                         rd_accept;
  logic                         rd_valid_q;
  session_t                     rd_session_q;

  // Bank ports
  logic                         ram_req            [NumSessions];
  logic                         ram_we             [NumSessions];
  logic     [       LINE_W-1:0] ram_addr           [NumSessions];
  logic     [  LINE_DATA_W-1:0] ram_wdata          [NumSessions];
  logic     [  LINE_DATA_W-1:0] ram_rdata          [NumSessions];

  // Register the capture beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q      <= '0;
      cap_prev_q <= 1'b0;
    end else begin
      cap_q      <= cap_wr_i;
      cap_prev_q <= cap_q.valid;
    end
  end

  // A gap in the capture beats ends the stream
  yl_rtx_writer #(
      .NumSessions(NumSessions),
      .Depth      (CaptureDepth),
      .Reuse      (1'b0)
  ) u_cap_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (cap_q.valid),
      .beat_first_i  (!cap_prev_q),
      .beat_last_i   (1'b0),
      .beat_session_i(cap_q.session),
      .beat_offset_i (cap_q.offset),
      .beat_keep_i   (cap_q.keep),
      .beat_data_i   (cap_q.data),
      .flush_i       (!cap_q.valid),
      .forget_i      (1'b0),
      .room_o        (cap_room),
      .op_valid_o    (cap_op_valid),
      .op_write_o    (cap_op_write),
      .op_session_o  (cap_op_session),
      .op_line_o     (cap_op_line),
      .op_data_o     (cap_op_data),
      .op_ready_i    (1'b1),
      .old_data_i    (ram_rdata[cap_last_session_q]),
      .mark_o        (cap_mark),
      .done_o        (cap_done),
      .idle_o        (cap_idle)
  );

  yl_rtx_writer #(
      .NumSessions(NumSessions),
      .Depth      (QueueDepth),
      .Reuse      (1'b1)
  ) u_ing_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (ing_valid_i && ing_ready_o),
      .beat_first_i  (ing_i.first),
      .beat_last_i   (ing_i.last),
      .beat_session_i(ing_i.session),
      .beat_offset_i (ing_i.offset),
      .beat_keep_i   (ing_i.keep),
      .beat_data_i   (ing_i.data),
      .flush_i       (1'b0),
      .forget_i      (cap_pending),
      .room_o        (ing_room),
      .op_valid_o    (ing_op_valid),
      .op_write_o    (ing_op_write),
      .op_session_o  (ing_op_session),
      .op_line_o     (ing_op_line),
      .op_data_o     (ing_op_data),
      .op_ready_i    (ing_op_ready),
      .old_data_i    (ram_rdata[ing_last_session_q]),
      .mark_o        (ing_mark_o),
      .done_o        (ing_done_o),
      .idle_o        (ing_idle)
  );

  // Hold both ports closed while in reset
  assign ing_ready_o = rst_ni && ing_room && ing_allow_i;

  // Keep ingress off a bank until the capture of that session has written its last line, because
  // an ingress read of the shared line could otherwise overtake the capture flush.
  assign cap_pending = cap_q.valid || !cap_idle;

  // Arbitrate each bank: capture, transmit read, ingress
  assign bank_rd_ready_o = rst_ni && !(cap_op_valid && (cap_op_session == bank_rd_i.session));
  assign rd_accept = bank_rd_valid_i && bank_rd_ready_o;
  assign ing_op_ready = !(cap_op_valid && (cap_op_session == ing_op_session)) &&
                        !(rd_accept && (bank_rd_i.session == ing_op_session)) &&
                        !(cap_pending && (cap_q.session == ing_op_session));

  for (genvar s = 0; s < NumSessions; s++) begin : g_bank
    logic cap_hit;
    logic rd_hit;
    logic ing_hit;

    assign cap_hit = cap_op_valid && (cap_op_session == session_t'(s));
    assign rd_hit = rd_accept && (bank_rd_i.session == session_t'(s));
    assign ing_hit = ing_op_valid && ing_op_ready && (ing_op_session == session_t'(s));

    assign ram_req[s] = cap_hit || rd_hit || ing_hit;
    assign ram_we[s] = cap_hit ? cap_op_write : (ing_hit && ing_op_write);
    assign ram_addr[s] = cap_hit ? cap_op_line : (rd_hit ? bank_rd_i.line : ing_op_line);
    assign ram_wdata[s] = cap_hit ? cap_op_data : ing_op_data;

    yl_ram_sp #(
        .Depth(BANK_LINES),
        .Width(LINE_DATA_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[s]),
        .we_i   (ram_we[s]),
        .addr_i (ram_addr[s]),
        .wdata_i(ram_wdata[s]),
        .rdata_o(ram_rdata[s])
    );

    `YL_ASSERT(a_one_user, $onehot0({cap_hit, rd_hit, ing_hit}), clk_i, rst_ni)
  end

  // Return read data the cycle after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_session_q       <= bank_rd_i.session;
    cap_last_session_q <= cap_op_session;
    ing_last_session_q <= ing_op_session;
  end

  assign bank_rd_data_valid_o = rd_valid_q;
  assign bank_rd_data_o = ram_rdata[rd_session_q];

  // Capture stream shape
  logic     [BANK_OFFSET_W-1:0] cap_next_offset_q;
  session_t                     cap_prev_session_q;

  always_ff @(posedge clk_i) begin
    cap_next_offset_q  <= cap_q.offset + BANK_OFFSET_W'(8);
    cap_prev_session_q <= cap_q.session;
  end

  // Ingress packet shape
  logic                         ing_open_q;
  logic     [BANK_OFFSET_W-1:0] ing_next_offset_q;
  session_t                     ing_prev_session_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ing_open_q <= 1'b0;
    end else if (ing_valid_i && ing_ready_o) begin
      ing_open_q <= !ing_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ing_valid_i && ing_ready_o) begin
      ing_next_offset_q  <= ing_i.offset + BANK_OFFSET_W'(8);
      ing_prev_session_q <= ing_i.session;
    end
  end

  logic unused_count;
  assign unused_count = ^{cap_mark, cap_done, ing_idle};

  `YL_ASSERT(a_cap_room, cap_q.valid |-> cap_room, clk_i, rst_ni)
  `YL_ASSERT(
      a_cap_contiguous,
      (cap_q.valid && cap_prev_q) |-> ((cap_q.session == cap_prev_session_q) && (cap_q.offset == cap_next_offset_q)),
      clk_i, rst_ni)
  `YL_ASSERT(a_cap_known, cap_q.valid |-> !$isunknown({cap_q.session, cap_q.offset, cap_q.keep}),
             clk_i, rst_ni)
  `YL_ASSERT(
      a_ing_keep,
      (ing_valid_i && ing_ready_o) |-> (ing_i.keep[0] && ((ing_i.keep & (ing_i.keep + 8'd1)) == '0)),
      clk_i, rst_ni)
  `YL_ASSERT(a_ing_first, (ing_valid_i && ing_ready_o) |-> (ing_i.first == !ing_open_q), clk_i,
             rst_ni)
  `YL_ASSERT(
      a_ing_contiguous,
      (ing_valid_i && ing_ready_o && ing_open_q) |-> ((ing_i.session == ing_prev_session_q) && (ing_i.offset == ing_next_offset_q)),
      clk_i, rst_ni)
  `YL_ASSERT(a_rd_data, rd_accept |=> bank_rd_data_valid_o, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_rd_known, {bank_rd_valid_i, ing_valid_i}, clk_i, rst_ni)
  `YL_ASSERT(a_stable, (ing_valid_i && !ing_ready_o) |=> ing_valid_i, clk_i, rst_ni)

endmodule
