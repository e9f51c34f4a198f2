// Retransmit buffer testbench interface

interface tb_rtx_if (
    input logic clk
);
  import yl_pkg::*;

  logic                            rst_n;
  logic                            tick;
  global_cfg_t                     cfg;
  cmd_t                            cmd;
  sess_status_t                    status                [NUM_SESSIONS];
  logic                            ing_valid;
  ing_wr_t                         ing;
  logic                            ing_ready;
  commit_t                         ord_commit;
  commit_t                         spec_commit;
  tx_note_t                        tx_note;
  ack_note_t                       ack_note;
  logic         [NUM_SESSIONS-1:0] wnd_refused;
  logic                            bank_rd_valid;
  bank_rd_t                        bank_rd;
  logic                            bank_rd_ready;
  logic                            bank_rd_data_valid;
  logic         [ LINE_DATA_W-1:0] bank_rd_data;
  cap_wr_t                         cap_wr;
  logic         [NUM_SESSIONS-1:0] unsent_valid;
  len_t                            unsent_len            [NUM_SESSIONS];
  csum_t                           unsent_sum            [NUM_SESSIONS];
  logic         [      FREE_W-1:0] bank_free             [NUM_SESSIONS];
  logic         [      RECORD_W:0] rec_free              [NUM_SESSIONS];
  logic                            rtx_req_valid;
  tx_desc_t                        rtx_req;
  logic                            rtx_req_pop;
  logic                            rtx_withdrawn;
  session_t                        rtx_withdrawn_session;
  logic         [NUM_SESSIONS-1:0] rtx_busy;
  logic         [NUM_SESSIONS-1:0] back_done;
  tmr_evt_t                        tmr_evt;
  evt_t                            evt;

  // The records' and timers' views of the session state
  rec_status_t                     rec_status            [NUM_SESSIONS];
  tmr_status_t                     tmr_status            [NUM_SESSIONS];

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_views
    assign rec_status[s] = rec_status_view(status[s]);
    assign tmr_status[s] = tmr_status_view(status[s]);
  end

endinterface
