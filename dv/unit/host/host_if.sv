// Host unit testbench port bundle

interface host_if
  import yl_pkg::*;
(
    input logic clk
);
  logic                            rst_n;

  logic                            awvalid;
  logic                            awready;
  logic         [            15:0] awaddr;
  logic                            wvalid;
  logic                            wready;
  logic         [            31:0] wdata;
  logic         [             3:0] wstrb;
  logic                            bvalid;
  logic                            bready;
  logic         [             1:0] bresp;
  logic                            arvalid;
  logic                            arready;
  logic         [            15:0] araddr;
  logic                            rvalid;
  logic                            rready;
  logic         [            31:0] rdata;
  logic         [             1:0] rresp;

  logic                            o_tvalid;
  logic                            o_tready;
  logic         [            63:0] o_tdata;
  logic         [             7:0] o_tkeep;
  logic                            o_tlast;
  session_t                        o_tdest;

  logic                            rx_tvalid;
  logic                            rx_tready;
  logic         [            63:0] rx_tdata;
  logic         [             7:0] rx_tkeep;
  logic                            rx_tlast;
  session_t                        rx_tdest;
  logic                            rx_tuser;

  logic                            evt_valid;
  logic                            evt_ready;
  evt_out_t                        evt;

  global_cfg_t                     cfg;
  sess_cfg_t                       sess_cfg     [NUM_SESSIONS];
  cmd_t                            cmd;
  sess_status_t                    status       [NUM_SESSIONS];
  logic         [NUM_SESSIONS-1:0] spec_busy;
  logic         [NUM_SESSIONS-1:0] in_flight;
  kill_t                           kill;

  logic         [NUM_SESSIONS-1:0] ing_open;
  kill_t                           ing_claim;
  logic                            ing_valid;
  ing_wr_t                         ing;
  logic                            ing_ready;
  commit_t                         ord_commit;
  logic         [      FREE_W-1:0] bank_free    [NUM_SESSIONS];
  logic         [      RECORD_W:0] rec_free     [NUM_SESSIONS];

  logic                            pay_valid;
  rx_pay_t                         pay;
  len_t                            egr_room;
  logic                            egr_resv_valid;
  len_t                            egr_resv_len;
  rx_verdict_t                     verdict;

  tpl_wr_t                         tpl_wr;
  tpl_rsp_t                        tpl_rsp;
  evt_t                            tcp_evt;
  evt_t                            rtx_evt;
  evt_t                            spec_evt;
  logic                            rx_frame;
  logic         [NUM_RX_DROPS-1:0] rx_drop;
  logic                            tx_frame;
endinterface
