// Transmit path testbench signals

interface tb_tx_if (
    input logic clk
);
  import yl_pkg::*;

  logic                            rst_n;

  // Configuration and session state
  global_cfg_t                     cfg;
  sess_cfg_t                       sess_cfg              [NUM_SESSIONS];
  cmd_t                            cmd;
  sess_status_t                    status                [NUM_SESSIONS];
  logic         [NUM_SESSIONS-1:0] data_req;
  logic         [NUM_SESSIONS-1:0] ctl_req;
  ctl_kind_e                       ctl_kind              [NUM_SESSIONS];
  logic         [NUM_SESSIONS-1:0] rst_answer;
  seq_t                            rst_seq               [NUM_SESSIONS];
  logic         [NUM_SESSIONS-1:0] unsent_valid;
  len_t                            unsent_len            [NUM_SESSIONS];
  csum_t                           unsent_sum            [NUM_SESSIONS];
  logic                            rtx_req_valid;
  tx_desc_t                        rtx_req;
  logic                            rtx_req_pop;
  logic                            rtx_withdrawn;
  session_t                        rtx_withdrawn_session;

  // Scheduler to builder
  logic         [NUM_SESSIONS-1:0] hdr_valid;
  logic         [NUM_SESSIONS-1:0] in_flight;
  spec_sched_t                     spec_sched;
  logic                            prep_valid;
  tx_desc_t                        prep_desc;
  logic                            prep_ready;
  logic                            prep_done;
  seq_t                            frame_ack;
  logic                            tx_start;
  logic                            tx_start_spec;
  tx_note_t                        tx_note;

  // MAC side, from the MAC or from the model
  logic                            use_mac;
  logic                            start_ok_next;
  tx_end_t                         tx_end;
  logic                            model_start_ok_next;
  tx_end_t                         model_tx_end;
  logic         [            63:0] xgmii_txd;
  logic         [             7:0] xgmii_txc;
  logic                            spec_on_wire;
  logic                            tx_word_valid;
  tx_word_t                        tx_word;
  late_merge_t                     late_merge;
  logic                            mac_abort;

  // Bank reads
  logic                            bank_rd_valid;
  bank_rd_t                        bank_rd;
  logic                            bank_rd_ready;
  logic                            bank_rd_data_valid;
  logic         [ LINE_DATA_W-1:0] bank_rd_data;

  // Strategy port and templates
  logic                            strat_valid;
  strat_req_t                      strat_req;
  logic                            strat_ready;
  logic                            strat_rsp_valid;
  strat_rsp_t                      strat_rsp;
  tpl_wr_t                         tpl_wr;
  tpl_rsp_t                        tpl_rsp;

  // Speculative outputs
  logic         [NUM_SESSIONS-1:0] spec_busy;
  cap_wr_t                         cap_wr;
  commit_t                         spec_commit;
  evt_t                            spec_evt;

endinterface
