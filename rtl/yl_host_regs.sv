// Host register file

`include "yl_assert.svh"

module yl_host_regs
  import yl_pkg::*;
  import yl_reg_pkg::*;
#(
    parameter int unsigned NumSessions = NUM_SESSIONS
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite register port
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [           31:0] s_axil_wdata_i,
    input  logic [            3:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [           31:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // Configuration and commands
    output global_cfg_t                   cfg_o,
    output sess_cfg_t                     sess_cfg_o [NumSessions],
    output cmd_t                          cmd_o,
    input  reg_status_t                   status_i   [NumSessions],
    input  logic        [NumSessions-1:0] spec_busy_i,
    input  logic        [NumSessions-1:0] in_flight_i,
    input  logic        [NumSessions-1:0] ctl_req_i,
    input  logic        [     FREE_W-1:0] bank_free_i[NumSessions],
    input  logic        [     RECORD_W:0] rec_free_i [NumSessions],

    // State of the other host blocks
    input logic [NumSessions-1:0] ing_open_i,
    input logic [NumSessions-1:0] evt_pend_i,
    input logic [NumSessions-1:0] evt_final_pend_i,
    input logic                   egr_busy_i,

    // Templates
    output tpl_wr_t  tpl_wr_o,
    input  tpl_rsp_t tpl_rsp_i,

    // Counter increments
    input logic                    rx_frame_i,
    input logic                    tx_frame_i,
    input logic [NUM_RX_DROPS-1:0] rx_drop_i,
    input evt_t                    order_drop_i[2],
    input evt_t                    unit_evt_i  [3]
);

  localparam int unsigned NumOrderDrops = 4;
  localparam int unsigned CounterW = 32;

  // Check that every register field holds the value behind it
  localparam int unsigned StateW = $bits(tcp_state_e);
  localparam int unsigned CmdW = $bits(cmd_op_e);
  localparam int unsigned RefuseW = $bits(refuse_e);
  localparam bit FieldsFit = ROOM_BYTES_W == FREE_W && ROOM_RECORDS_W == RECORD_W + 1 &&
      STATE_CONN_W == StateW && CMD_W == CmdW && NUM_ARM_REFUSALS < 2 ** RefuseW &&
      int'(REG_REFUSED_BASE) >= int'(REG_CNT_BASE) + 4 * NUM_COUNTERS;

  if (!FieldsFit) begin : g_bad_field
    $error("register field narrower than its value, or counter blocks overlap");
  end

  // Address decode
  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_GLOBAL,
    AREA_COUNTER,
    AREA_REFUSED,
    AREA_SESSION,
    AREA_TPL_DESC,
    AREA_TPL_DATA
  } area_e;

  typedef struct packed {
    area_e    area;
    logic [5:0] word;
    session_t session;
  } decode_t;

  // Global word indices
  localparam int unsigned GW_ID = int'(REG_ID) / 4;
  localparam int unsigned GW_STATUS = int'(REG_STATUS) / 4;
  localparam int unsigned GW_MAC_LO = int'(REG_LOCAL_MAC_LO) / 4;
  localparam int unsigned GW_MAC_HI = int'(REG_LOCAL_MAC_HI) / 4;
  localparam int unsigned GW_RCV_WND = int'(REG_RCV_WND) / 4;
  localparam int unsigned GW_IP_TTL = int'(REG_IP_TTL) / 4;
  localparam int unsigned GW_RTO_INIT = int'(REG_RTO_INIT) / 4;
  localparam int unsigned GW_RTO_MAX = int'(REG_RTO_MAX) / 4;
  localparam int unsigned GW_RETRY = int'(REG_RETRY_LIMIT) / 4;
  localparam int unsigned GW_TIME_WAIT = int'(REG_TIME_WAIT) / 4;
  localparam int unsigned GW_RESV = int'(REG_RESV_LIMIT) / 4;

  // Session word indices
  localparam int unsigned SW_MAC_LO = int'(SESS_REMOTE_MAC_LO) / 4;
  localparam int unsigned SW_MAC_HI = int'(SESS_REMOTE_MAC_HI) / 4;
  localparam int unsigned SW_LOCAL_IP = int'(SESS_LOCAL_IP) / 4;
  localparam int unsigned SW_REMOTE_IP = int'(SESS_REMOTE_IP) / 4;
  localparam int unsigned SW_PORTS = int'(SESS_PORTS) / 4;
  localparam int unsigned SW_VLAN = int'(SESS_VLAN) / 4;
  localparam int unsigned SW_MSS = int'(SESS_MSS) / 4;
  localparam int unsigned SW_ISS = int'(SESS_ISS) / 4;
  localparam int unsigned SW_CMD = int'(SESS_CMD) / 4;
  localparam int unsigned SW_STATE = int'(SESS_STATE) / 4;
  localparam int unsigned SW_ROOM = int'(SESS_ROOM) / 4;
  localparam int unsigned SW_SND_UNA = int'(SESS_SND_UNA) / 4;
  localparam int unsigned SW_SND_NXT = int'(SESS_SND_NXT) / 4;
  localparam int unsigned SW_RCV_NXT = int'(SESS_RCV_NXT) / 4;
  localparam int unsigned SW_SND_WND = int'(SESS_SND_WND) / 4;
  localparam int unsigned SW_PEER = int'(SESS_PEER) / 4;

  localparam int unsigned RefusedEnd = int'(REG_REFUSED_BASE) + 4 * NUM_ARM_REFUSALS;
  localparam int unsigned RefusedWord = int'(REG_REFUSED_BASE[7:2]);
  localparam int unsigned SessEnd = int'(SESS_BASE) + NumSessions * SESS_STRIDE;
  localparam int unsigned DescEnd = int'(TPL_DESC_BASE) + NUM_TEMPLATES * TPL_DESC_STRIDE;
  localparam int unsigned DataEnd = int'(TPL_DATA_BASE) + NUM_TEMPLATES * TPL_DATA_STRIDE;

  function automatic decode_t decode(logic [AXIL_ADDR_W-1:0] addr);
    decode_t result;
    int unsigned a;
    a = int'(addr);
    result.area    = AREA_NONE;
    result.word    = addr[7:2];
    result.session = addr[10:6];
    if (a < int'(REG_CNT_BASE)) begin
      if (int'(addr[7:2]) <= GW_RESV) begin
        result.area = AREA_GLOBAL;
      end
    end else if (a < int'(REG_CNT_BASE) + 4 * NUM_COUNTERS) begin
      result.area = AREA_COUNTER;
    end else if (a >= int'(REG_REFUSED_BASE) && a < RefusedEnd) begin
      result.area = AREA_REFUSED;
    end else if (a >= int'(SESS_BASE) && a < SessEnd) begin
      result.area = AREA_SESSION;
      result.word = {2'b00, addr[5:2]};
    end else if (a >= int'(TPL_DESC_BASE) && a < DescEnd) begin
      if (int'(addr[4:2]) < TPL_DESC_WORDS) begin
        result.area = AREA_TPL_DESC;
      end
    end else if (a >= int'(TPL_DATA_BASE) && a < DataEnd) begin
      result.area = AREA_TPL_DATA;
    end
    return result;
  endfunction

  // Ports come up one cycle after reset so nothing is taken while it is asserted
  logic en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
    end else begin
      en_q <= 1'b1;
    end
  end

  // Configuration
  logic [           47:0] local_mac_q;
  logic [           15:0] rcv_wnd_q;
  logic [            3:0] rcv_wscale_q;
  logic [            7:0] ip_ttl_q;
  logic [           15:0] rto_init_q;
  logic [           15:0] rto_max_q;
  logic [            3:0] retry_limit_q;
  logic [           15:0] time_wait_q;
  logic [           15:0] resv_limit_q;

  logic [           47:0] remote_mac_q  [ NumSessions];
  logic                   vlan_en_q     [ NumSessions];
  logic [           15:0] vlan_tci_q    [ NumSessions];
  logic [           31:0] local_ip_q    [ NumSessions];
  logic [           31:0] remote_ip_q   [ NumSessions];
  logic [           15:0] local_port_q  [ NumSessions];
  logic [           15:0] remote_port_q [ NumSessions];
  logic [           15:0] mss_q         [ NumSessions];
  logic [           31:0] iss_q         [ NumSessions];

  logic [NumSessions-1:0] open_pend_q;
  logic [   CounterW-1:0] count_q       [NUM_COUNTERS];

  // Write channel
  typedef enum logic [1:0] {
    WR_IDLE,
    WR_TPL,
    WR_RESP
  } wr_state_e;

  wr_state_e                    wr_state_q;
  logic                         aw_valid_q;
  logic       [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                         w_valid_q;
  logic       [           31:0] w_data_q;
  logic       [            3:0] w_strb_q;
  logic                         bvalid_q;
  logic       [            1:0] bresp_q;
  tpl_wr_t                      tpl_wr_q;
  cmd_t                         cmd_q;

  decode_t                      wr_dec;
  logic                         wr_go;
  logic                         wr_full;
  tcp_state_e                   wr_state;
  logic                         wr_closed;
  logic                         wr_cfg_ok;
  logic                         wr_cmd_ok;
  logic                         wr_ok;
  logic                         wr_cfg;
  logic                         wr_global;
  logic                         wr_cmd;
  logic                         wr_tpl;
  cmd_op_e                      wr_op;

  assign s_axil_awready_o = en_q && !aw_valid_q;
  assign s_axil_wready_o = en_q && !w_valid_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;

  assign wr_dec = decode(aw_addr_q);
  assign wr_go = wr_state_q == WR_IDLE && aw_valid_q && w_valid_q;
  assign wr_full = w_strb_q == 4'hF;
  assign wr_op = cmd_op_e'(w_data_q[1:0]);

  // Session checks for configuration and commands
  always_comb begin
    wr_state = status_i[0].state;
    for (int s = 0; s < NumSessions; s++) begin
      if (int'(wr_dec.session) == s) begin
        wr_state = status_i[s].state;
      end
    end
    wr_closed = wr_state == TCP_CLOSED && !open_pend_q[wr_dec.session];
    wr_cfg_ok = wr_closed;
    unique case (wr_op)
      CMD_OPEN: begin
        wr_cmd_ok = wr_closed && !spec_busy_i[wr_dec.session] &&
            !in_flight_i[wr_dec.session] && !ing_open_i[wr_dec.session] &&
            !ctl_req_i[wr_dec.session] && !evt_final_pend_i[wr_dec.session];
      end
      CMD_CLOSE: begin
        wr_cmd_ok = wr_state == TCP_ESTABLISHED || wr_state == TCP_CLOSE_WAIT;
      end
      CMD_ABORT: wr_cmd_ok = wr_state != TCP_CLOSED;
      default:   wr_cmd_ok = 1'b0;
    endcase
  end

  // Classify the write
  always_comb begin
    wr_global = 1'b0;
    wr_cfg    = 1'b0;
    wr_cmd    = 1'b0;
    wr_tpl    = 1'b0;
    unique case (wr_dec.area)
      AREA_GLOBAL: wr_global = int'(wr_dec.word) >= GW_MAC_LO;
      AREA_SESSION: begin
        wr_cfg = int'(wr_dec.word) <= SW_ISS && wr_cfg_ok;
        wr_cmd = int'(wr_dec.word) == SW_CMD && wr_cmd_ok;
      end
      AREA_TPL_DESC, AREA_TPL_DATA: wr_tpl = 1'b1;
      default: ;
    endcase
    wr_ok = wr_full && (wr_global || wr_cfg || wr_cmd || wr_tpl);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_q <= WR_IDLE;
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      bvalid_q   <= 1'b0;
      bresp_q    <= RESP_OKAY;
      tpl_wr_q   <= '0;
      cmd_q      <= '0;
    end else begin
      tpl_wr_q.valid <= 1'b0;
      cmd_q.valid    <= 1'b0;

      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= s_axil_awaddr_i;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_valid_q <= 1'b1;
        w_data_q  <= s_axil_wdata_i;
        w_strb_q  <= s_axil_wstrb_i;
      end

      unique case (wr_state_q)
        WR_IDLE: begin
          if (wr_go) begin
            if (wr_ok && wr_tpl) begin
              tpl_wr_q.valid <= 1'b1;
              tpl_wr_q.addr  <= {wr_dec.area == AREA_TPL_DATA, aw_addr_q[11:2], 2'b00};
              tpl_wr_q.data  <= w_data_q;
              wr_state_q     <= WR_TPL;
            end else begin
              if (wr_ok && wr_cmd) begin
                cmd_q.valid   <= 1'b1;
                cmd_q.op      <= wr_op;
                cmd_q.session <= wr_dec.session;
              end
              bvalid_q   <= 1'b1;
              bresp_q    <= wr_ok ? RESP_OKAY : RESP_SLVERR;
              wr_state_q <= WR_RESP;
            end
          end
        end
        WR_TPL: begin
          if (tpl_rsp_i.valid) begin
            bvalid_q   <= 1'b1;
            bresp_q    <= tpl_rsp_i.err ? RESP_SLVERR : RESP_OKAY;
            wr_state_q <= WR_RESP;
          end
        end
        default: begin
          if (s_axil_bready_i) begin
            bvalid_q   <= 1'b0;
            aw_valid_q <= 1'b0;
            w_valid_q  <= 1'b0;
            wr_state_q <= WR_IDLE;
          end
        end
      endcase
    end
  end

  assign tpl_wr_o = tpl_wr_q;
  assign cmd_o    = cmd_q;

  // Global configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_mac_q   <= '0;
      rcv_wnd_q     <= RESET_RCV_WND;
      rcv_wscale_q  <= RESET_RCV_WSCALE;
      ip_ttl_q      <= RESET_IP_TTL;
      rto_init_q    <= RESET_RTO_INIT;
      rto_max_q     <= RESET_RTO_MAX;
      retry_limit_q <= RESET_RETRY_LIMIT;
      time_wait_q   <= RESET_TIME_WAIT;
      resv_limit_q  <= RESET_RESV_LIMIT;
    end else if (wr_go && wr_ok && wr_global) begin
      unique case (int'(wr_dec.word))
        GW_MAC_LO:    local_mac_q[31:0] <= w_data_q;
        GW_MAC_HI:    local_mac_q[47:32] <= w_data_q[15:0];
        GW_RCV_WND: begin
          rcv_wnd_q    <= w_data_q[15:0];
          rcv_wscale_q <= w_data_q[RCV_WND_SCALE_LSB+:4];
        end
        GW_IP_TTL:    ip_ttl_q <= w_data_q[7:0];
        GW_RTO_INIT:  rto_init_q <= w_data_q[15:0];
        GW_RTO_MAX:   rto_max_q <= w_data_q[15:0];
        GW_RETRY:     retry_limit_q <= w_data_q[3:0];
        GW_TIME_WAIT: time_wait_q <= w_data_q[15:0];
        GW_RESV:      resv_limit_q <= w_data_q[15:0];
        default:      ;
      endcase
    end
  end

  assign cfg_o = '{
          local_mac: local_mac_q,
          rcv_wnd: rcv_wnd_q,
          rcv_wscale: rcv_wscale_q,
          ip_ttl: ip_ttl_q,
          rto_init: rto_init_q,
          rto_max: rto_max_q,
          retry_limit: retry_limit_q,
          time_wait: time_wait_q,
          resv_limit: resv_limit_q
      };

  // Own window scale of each session, sent instead of the global one when enabled
  logic [    NumSessions-1:0] wscale_en_q;
  logic [RCV_WND_SCALE_W-1:0] wscale_q    [NumSessions];

  // Session configuration, one array per field
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSessions; s++) begin
        remote_mac_q[s]  <= '0;
        vlan_en_q[s]     <= 1'b0;
        vlan_tci_q[s]    <= '0;
        local_ip_q[s]    <= '0;
        remote_ip_q[s]   <= '0;
        local_port_q[s]  <= '0;
        remote_port_q[s] <= '0;
        mss_q[s]         <= RESET_SESS_MSS;
        iss_q[s]         <= '0;
        wscale_en_q[s]   <= 1'b0;
        wscale_q[s]      <= '0;
      end
    end else if (wr_go && wr_ok && wr_cfg) begin
      unique case (int'(wr_dec.word))
        SW_MAC_LO:    remote_mac_q[wr_dec.session][31:0] <= w_data_q;
        SW_MAC_HI:    remote_mac_q[wr_dec.session][47:32] <= w_data_q[15:0];
        SW_LOCAL_IP:  local_ip_q[wr_dec.session] <= w_data_q;
        SW_REMOTE_IP: remote_ip_q[wr_dec.session] <= w_data_q;
        SW_PORTS: begin
          local_port_q[wr_dec.session]  <= w_data_q[15:0];
          remote_port_q[wr_dec.session] <= w_data_q[PORTS_REMOTE_LSB+:16];
        end
        SW_VLAN: begin
          vlan_tci_q[wr_dec.session] <= w_data_q[15:0];
          vlan_en_q[wr_dec.session]  <= w_data_q[VLAN_EN_BIT];
        end
        SW_MSS: begin
          mss_q[wr_dec.session]       <= w_data_q[15:0];
          wscale_q[wr_dec.session]    <= w_data_q[MSS_WSCALE_LSB+:RCV_WND_SCALE_W];
          wscale_en_q[wr_dec.session] <= w_data_q[MSS_WSCALE_EN_BIT];
        end
        SW_ISS:       iss_q[wr_dec.session] <= w_data_q;
        default:      ;
      endcase
    end
  end

  for (genvar s = 0; s < NumSessions; s++) begin : g_sess_cfg
    assign sess_cfg_o[s] = '{
            remote_mac: remote_mac_q[s],
            vlan_en: vlan_en_q[s],
            vlan_tci: vlan_tci_q[s],
            local_ip: local_ip_q[s],
            remote_ip: remote_ip_q[s],
            local_port: local_port_q[s],
            remote_port: remote_port_q[s],
            mss: mss_q[s],
            iss: iss_q[s],
            wscale_en: wscale_en_q[s],
            rcv_wscale: wscale_q[s]
        };
  end

  // An OPEN stays pending until the session is seen out of CLOSED
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_pend_q <= '0;
    end else begin
      for (int s = 0; s < NumSessions; s++) begin
        if (status_i[s].state != TCP_CLOSED) begin
          open_pend_q[s] <= 1'b0;
        end else if (cmd_q.valid && cmd_q.op == CMD_OPEN && int'(cmd_q.session) == s) begin
          open_pend_q[s] <= 1'b1;
        end
      end
    end
  end

  // Sort ARM_REFUSED events by reason, counter r holds reason r + 1
  logic [1:0] refused_d[NUM_ARM_REFUSALS];
  logic [1:0] refused_q[NUM_ARM_REFUSALS];
  logic [CounterW-1:0] refused_count_q[NUM_ARM_REFUSALS];

  always_comb begin
    for (int r = 0; r < NUM_ARM_REFUSALS; r++) begin
      refused_d[r] = '0;
      for (int i = 0; i < 3; i++) begin
        if (unit_evt_i[i].valid && unit_evt_i[i].code == EVT_ARM_REFUSED &&
            int'(unit_evt_i[i].reason) == r + 1) begin
          refused_d[r] = refused_d[r] + 2'd1;
        end
      end
    end
  end

  // Count refusals, the sort is registered to keep its compare off the adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NUM_ARM_REFUSALS; r++) begin
        refused_q[r]       <= '0;
        refused_count_q[r] <= '0;
      end
    end else begin
      refused_q <= refused_d;
      for (int r = 0; r < NUM_ARM_REFUSALS; r++) begin
        refused_count_q[r] <= refused_count_q[r] + CounterW'(refused_q[r]);
      end
    end
  end

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      count_q[CNT_RX_FRAMES] <= count_q[CNT_RX_FRAMES] + CounterW'(rx_frame_i);
      count_q[CNT_TX_FRAMES] <= count_q[CNT_TX_FRAMES] + CounterW'(tx_frame_i);
      for (int i = 0; i < NUM_RX_DROPS; i++) begin
        count_q[CNT_RX_DROP_BASE+i] <= count_q[CNT_RX_DROP_BASE+i] + CounterW'(rx_drop_i[i]);
      end
      for (int i = 0; i < NumOrderDrops; i++) begin
        count_q[CNT_ORDER_DROP_BASE+i] <= count_q[CNT_ORDER_DROP_BASE+i] +
            CounterW'(order_drop_i[0].valid && order_drop_i[0].reason[i]) +
            CounterW'(order_drop_i[1].valid && order_drop_i[1].reason[i]);
      end
    end
  end

  // Read channel
  typedef enum logic [1:0] {
    RD_IDLE,
    RD_DATA,
    RD_RESP
  } rd_state_e;

  rd_state_e                     rd_state_q;
  logic                          ar_valid_q;
  logic        [AXIL_ADDR_W-1:0] ar_addr_q;
  decode_t                       rd_dec_q;
  logic                          rvalid_q;
  logic        [           31:0] rdata_q;
  logic        [            1:0] rresp_q;

  logic        [           31:0] rd_data;
  logic                          rd_ok;
  reg_status_t                   rd_status;
  logic        [           31:0] rd_global;
  logic        [           31:0] rd_session;
  logic        [           31:0] rd_counter;
  logic        [           31:0] rd_refused;

  assign s_axil_arready_o = en_q && !ar_valid_q;
  assign s_axil_rvalid_o  = rvalid_q;
  assign s_axil_rdata_o   = rdata_q;
  assign s_axil_rresp_o   = rresp_q;

  // Global words
  always_comb begin
    rd_global = '0;
    unique case (int'(rd_dec_q.word))
      GW_ID:        rd_global = ID_VALUE;
      GW_STATUS: begin
        rd_global[STATUS_EVT_PEND_BIT] = |evt_pend_i;
        rd_global[STATUS_ING_OPEN_BIT] = |ing_open_i;
        rd_global[STATUS_EGR_BUSY_BIT] = egr_busy_i;
      end
      GW_MAC_LO:    rd_global = local_mac_q[31:0];
      GW_MAC_HI:    rd_global[15:0] = local_mac_q[47:32];
      GW_RCV_WND: begin
        rd_global[15:0] = rcv_wnd_q;
        rd_global[RCV_WND_SCALE_LSB+:4] = rcv_wscale_q;
      end
      GW_IP_TTL:    rd_global[7:0] = ip_ttl_q;
      GW_RTO_INIT:  rd_global[15:0] = rto_init_q;
      GW_RTO_MAX:   rd_global[15:0] = rto_max_q;
      GW_RETRY:     rd_global[3:0] = retry_limit_q;
      GW_TIME_WAIT: rd_global[15:0] = time_wait_q;
      GW_RESV:      rd_global[15:0] = resv_limit_q;
      default:      ;
    endcase
  end

  // Counter words
  always_comb begin
    rd_counter = '0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (int'(rd_dec_q.word) == i) begin
        rd_counter = count_q[i];
      end
    end
  end

  always_comb begin
    rd_refused = '0;
    for (int r = 0; r < NUM_ARM_REFUSALS; r++) begin
      if (int'(rd_dec_q.word) == RefusedWord + r) begin
        rd_refused = refused_count_q[r];
      end
    end
  end

  // Session words
  always_comb begin
    int unsigned s;
    s          = int'(rd_dec_q.session);
    rd_status  = status_i[0];
    rd_session = '0;
    for (int i = 0; i < NumSessions; i++) begin
      if (s == i) begin
        rd_status = status_i[i];
      end
    end
    if (s < NumSessions) begin
      unique case (int'(rd_dec_q.word))
        SW_MAC_LO:    rd_session = remote_mac_q[s][31:0];
        SW_MAC_HI:    rd_session[15:0] = remote_mac_q[s][47:32];
        SW_LOCAL_IP:  rd_session = local_ip_q[s];
        SW_REMOTE_IP: rd_session = remote_ip_q[s];
        SW_PORTS: begin
          rd_session[15:0] = local_port_q[s];
          rd_session[PORTS_REMOTE_LSB+:16] = remote_port_q[s];
        end
        SW_VLAN: begin
          rd_session[15:0] = vlan_tci_q[s];
          rd_session[VLAN_EN_BIT] = vlan_en_q[s];
        end
        SW_MSS: begin
          rd_session[15:0] = mss_q[s];
          rd_session[MSS_WSCALE_LSB+:RCV_WND_SCALE_W] = wscale_q[s];
          rd_session[MSS_WSCALE_EN_BIT] = wscale_en_q[s];
        end
        SW_ISS: rd_session = iss_q[s];
        SW_STATE: begin
          rd_session[3:0] = rd_status.state;
          rd_session[STATE_ARMED_BIT] = spec_busy_i[s];
          rd_session[STATE_IN_FLIGHT_BIT] = in_flight_i[s];
          rd_session[STATE_INGRESS_OPEN_BIT] = ing_open_i[s];
          rd_session[STATE_CLOSE_PEND_BIT] = rd_status.close_pending;
          rd_session[STATE_EVT_PEND_BIT] = evt_pend_i[s];
          rd_session[STATE_OPEN_PEND_BIT] = open_pend_q[s];
        end
        SW_ROOM: begin
          rd_session[FREE_W-1:0] = bank_free_i[s];
          rd_session[ROOM_RECORDS_LSB+:RECORD_W+1] = rec_free_i[s];
        end
        SW_SND_UNA: rd_session = rd_status.snd_una;
        SW_SND_NXT: rd_session = rd_status.snd_nxt;
        SW_RCV_NXT: rd_session = rd_status.rcv_nxt;
        SW_SND_WND: rd_session = rd_status.snd_wnd;
        SW_PEER: begin
          rd_session[15:0] = rd_status.eff_mss;
          rd_session[PEER_WSCALE_LSB+:4] = rd_status.peer_wscale;
        end
        default: ;
      endcase
    end
  end

  // Pick the area, the command word and templates are write only
  always_comb begin
    rd_ok   = 1'b0;
    rd_data = '0;
    unique case (rd_dec_q.area)
      AREA_GLOBAL: begin
        rd_ok   = 1'b1;
        rd_data = rd_global;
      end
      AREA_COUNTER: begin
        rd_ok   = 1'b1;
        rd_data = rd_counter;
      end
      AREA_REFUSED: begin
        rd_ok   = 1'b1;
        rd_data = rd_refused;
      end
      AREA_SESSION: begin
        rd_ok   = int'(rd_dec_q.word) != SW_CMD;
        rd_data = rd_ok ? rd_session : '0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_IDLE;
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      rd_dec_q   <= '0;
      rvalid_q   <= 1'b0;
      rdata_q    <= '0;
      rresp_q    <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= s_axil_araddr_i;
      end
      unique case (rd_state_q)
        RD_IDLE: begin
          if (ar_valid_q) begin
            rd_dec_q   <= decode(ar_addr_q);
            rd_state_q <= RD_DATA;
          end
        end
        RD_DATA: begin
          rvalid_q   <= 1'b1;
          rdata_q    <= rd_data;
          rresp_q    <= rd_ok ? RESP_OKAY : RESP_SLVERR;
          rd_state_q <= RD_RESP;
        end
        default: begin
          if (s_axil_rready_i) begin
            rvalid_q   <= 1'b0;
            ar_valid_q <= 1'b0;
            rd_state_q <= RD_IDLE;
          end
        end
      endcase
    end
  end

  // Handshake rules
  `YL_ASSERT(a_b_stable, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                         (s_axil_bresp_o), clk_i, rst_ni)
  `YL_ASSERT(a_r_stable, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                         ({s_axil_rdata_o, s_axil_rresp_o}), clk_i, rst_ni)
  `YL_ASSERT(a_tpl_rsp_expected, tpl_rsp_i.valid |-> wr_state_q == WR_TPL, clk_i, rst_ni)
  `YL_ASSERT(a_cmd_pulse, cmd_o.valid |=> !cmd_o.valid, clk_i, rst_ni)
  `YL_ASSERT(a_tpl_pulse, tpl_wr_o.valid |=> !tpl_wr_o.valid, clk_i, rst_ni)
  `YL_ASSERT_KNOWN(a_ready_known, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o,
                                   s_axil_bvalid_o, s_axil_rvalid_o}, clk_i, rst_ni)

endmodule
