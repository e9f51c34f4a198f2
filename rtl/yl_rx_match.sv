// Receive 4-tuple match

`include "yl_assert.svh"

module yl_rx_match
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  tuple_cfg_t                        sess_cfg_i   [     NumSessions],
    input  logic       [     NumSessions-1:0] match_en_i,
    input  logic       [NUM_TUPLE_HALVES-1:0] half_valid_i,
    input  logic       [                15:0] half_i       [NUM_TUPLE_HALVES],
    input  logic                              lookup_i,
    input  logic                              qualify_i,
    output logic                              hit_o,
    output session_t                          session_o,
    output logic                              hit_now_o,
    output session_t                          session_now_o,
    output rx_hint_t                          hint_o
);

  localparam int unsigned TreeLevels = (NumSessions > 1) ? $clog2(NumSessions) : 1;
  localparam int unsigned TreeWidth = 2 ** TreeLevels;

  logic     [NumSessions-1:0] half_eq_q [NUM_TUPLE_HALVES];
  logic     [NumSessions-1:0] tuple_eq;
  logic                       any_hit;
  session_t                   first_hit;

  // Session half of each tuple field
  function automatic logic [15:0] cfg_half(logic [31:0] local_ip, logic [31:0] remote_ip,
                                           logic [15:0] local_port, logic [15:0] remote_port,
                                           tuple_half_e half);
    unique case (half)
      HALF_SRC_IP_HI: return remote_ip[31:16];
      HALF_SRC_IP_LO: return remote_ip[15:0];
      HALF_DST_IP_HI: return local_ip[31:16];
      HALF_DST_IP_LO: return local_ip[15:0];
      HALF_SRC_PORT:  return remote_port;
      default:        return local_port;
    endcase
  endfunction

  // Compare each half in the cycle its word is at the input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NUM_TUPLE_HALVES; h++) begin
        half_eq_q[h] <= '0;
      end
    end else begin
      for (int h = 0; h < NUM_TUPLE_HALVES; h++) begin
        if (half_valid_i[h]) begin
          for (int s = 0; s < NumSessions; s++) begin
            half_eq_q[h][s] <= half_i[h] == cfg_half(
                sess_cfg_i[s].local_ip,
                sess_cfg_i[s].remote_ip,
                sess_cfg_i[s].local_port,
                sess_cfg_i[s].remote_port,
                tuple_half_e'(h)
            );
          end
        end
      end
    end
  end

  // Combine the registered halves
  always_comb begin
    tuple_eq = match_en_i;
    for (int h = 0; h < NUM_TUPLE_HALVES; h++) begin
      tuple_eq = tuple_eq & half_eq_q[h];
    end
  end

  // Pick the lowest session on a duplicate tuple, in a tree of two-way steps
  always_comb begin
    logic     [TreeWidth-1:0] node_hit[TreeLevels+1];
    session_t                 node_idx[TreeLevels+1] [TreeWidth];
    for (int n = 0; n < TreeWidth; n++) begin
      node_hit[0][n] = (n < NumSessions) ? tuple_eq[n] : 1'b0;
      node_idx[0][n] = session_t'(n);
    end
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int n = 0; n < TreeWidth; n++) begin
        node_hit[level][n] = 1'b0;
        node_idx[level][n] = '0;
        if (n < (TreeWidth >> level)) begin
          node_hit[level][n] = node_hit[level-1][2*n] || node_hit[level-1][2*n+1];
          node_idx[level][n] = node_hit[level-1][2*n] ? node_idx[level-1][2*n]
                                                      : node_idx[level-1][2*n+1];
        end
      end
    end
    any_hit   = node_hit[TreeLevels][0];
    first_hit = node_idx[TreeLevels][0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o     <= 1'b0;
      session_o <= '0;
    end else if (lookup_i) begin
      hit_o     <= any_hit;
      session_o <= first_hit;
    end
  end

  // Result as seen by the end of this cycle
  assign hit_now_o     = lookup_i ? any_hit : hit_o;
  assign session_now_o = lookup_i ? first_hit : session_o;

  // Hint in the lookup cycle, registered by the parser
  assign hint_o        = '{valid: lookup_i && qualify_i && any_hit, session: first_hit};

  `YL_ASSERT_KNOWN(a_lookup_known, lookup_i, clk_i, rst_ni)
  `YL_ASSERT(a_hint_is_hit, hint_o.valid |=> hit_o, clk_i, rst_ni)

endmodule
