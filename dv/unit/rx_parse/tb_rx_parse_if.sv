// Receive parser testbench interface

interface tb_rx_parse_if
  import yl_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input logic clk
);

  logic                           rst_n;
  longint                         cycle = 0;
  global_cfg_t                    cfg;
  sess_cfg_t                      sess_cfg       [NumSessions];
  logic        [ NumSessions-1:0] match_en;
  logic                           rx_valid;
  rx_word_t                       rx_word;
  rx_hint_t                       rx_hint;
  logic                           rx_hdr_valid;
  rx_event_t                      rx_hdr;
  logic                           rx_evt_valid;
  rx_event_t                      rx_evt;
  logic                           pay_valid;
  rx_pay_t                        pay;
  len_t                           egr_room;
  logic                           egr_resv_valid;
  len_t                           egr_resv_len;
  logic                           rx_frame;
  logic        [NUM_RX_DROPS-1:0] rx_drop;

  // The parser's view of the session configuration
  tuple_cfg_t                     tuple_cfg      [NumSessions];

  for (genvar s = 0; s < NumSessions; s++) begin : g_tuple
    assign tuple_cfg[s] = tuple_cfg_view(sess_cfg[s]);
  end

endinterface
