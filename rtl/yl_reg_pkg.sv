// Yellowlegs-TOE register map

package yl_reg_pkg;

  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;

  // Identifier, block code "YL" and release 1.0
  localparam int unsigned ID_MINOR_W   = 8;
  localparam int unsigned ID_MAJOR_W   = 8;
  localparam int unsigned ID_BLOCK_W   = 16;
  localparam int unsigned ID_MAJOR_LSB = 8;
  localparam int unsigned ID_BLOCK_LSB = 16;
  localparam logic [ID_BLOCK_W-1:0] ID_BLOCK = 16'h594C;
  localparam logic [ID_MAJOR_W-1:0] ID_MAJOR = 8'd1;
  localparam logic [ID_MINOR_W-1:0] ID_MINOR = 8'd0;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};

  // Global registers
  localparam logic [15:0] REG_ID            = 16'h0000;
  localparam logic [15:0] REG_STATUS        = 16'h0004;
  localparam logic [15:0] REG_LOCAL_MAC_LO  = 16'h0008;
  localparam logic [15:0] REG_LOCAL_MAC_HI  = 16'h000C;
  localparam logic [15:0] REG_RCV_WND       = 16'h0010;
  localparam logic [15:0] REG_IP_TTL        = 16'h0014;
  localparam logic [15:0] REG_RTO_INIT      = 16'h0018;
  localparam logic [15:0] REG_RTO_MAX       = 16'h001C;
  localparam logic [15:0] REG_RETRY_LIMIT   = 16'h0020;
  localparam logic [15:0] REG_TIME_WAIT     = 16'h0024;
  localparam logic [15:0] REG_RESV_LIMIT    = 16'h0028;

  // Counters, read only, wrap at 2^32
  localparam logic [15:0] REG_CNT_BASE      = 16'h0100;
  localparam int unsigned CNT_RX_FRAMES     = 0;
  localparam int unsigned CNT_TX_FRAMES     = 1;
  localparam int unsigned CNT_RX_DROP_BASE  = 2;
  localparam int unsigned CNT_ORDER_DROP_BASE = 14;
  localparam int unsigned NUM_COUNTERS      = 18;

  // ARM_REFUSED counters, read only, one for each nonzero refusal reason
  localparam logic [15:0] REG_REFUSED_BASE  = 16'h0180;
  localparam int unsigned NUM_ARM_REFUSALS  = 12;

  // Session registers, one block of 64 bytes a session
  localparam logic [15:0] SESS_BASE         = 16'h1000;
  localparam int unsigned SESS_STRIDE       = 64;
  localparam logic [5:0] SESS_REMOTE_MAC_LO = 6'h00;
  localparam logic [5:0] SESS_REMOTE_MAC_HI = 6'h04;
  localparam logic [5:0] SESS_LOCAL_IP      = 6'h08;
  localparam logic [5:0] SESS_REMOTE_IP     = 6'h0C;
  localparam logic [5:0] SESS_PORTS         = 6'h10;
  localparam logic [5:0] SESS_VLAN          = 6'h14;
  localparam logic [5:0] SESS_MSS           = 6'h18;
  localparam logic [5:0] SESS_ISS           = 6'h1C;
  localparam logic [5:0] SESS_CMD           = 6'h20;
  localparam logic [5:0] SESS_STATE         = 6'h24;
  localparam logic [5:0] SESS_ROOM          = 6'h28;
  localparam logic [5:0] SESS_SND_UNA       = 6'h2C;
  localparam logic [5:0] SESS_SND_NXT       = 6'h30;
  localparam logic [5:0] SESS_RCV_NXT       = 6'h34;
  localparam logic [5:0] SESS_SND_WND       = 6'h38;
  localparam logic [5:0] SESS_PEER          = 6'h3C;

  // Template descriptors, 32 bytes a template
  localparam logic [15:0] TPL_DESC_BASE     = 16'h3000;
  localparam int unsigned TPL_DESC_STRIDE   = 32;
  localparam logic [4:0] TPL_LEN            = 5'h00;
  localparam logic [4:0] TPL_FIELD0         = 5'h04;
  localparam logic [4:0] TPL_VALID          = 5'h14;

  // Template payload, 256 bytes a template, write only
  localparam logic [15:0] TPL_DATA_BASE     = 16'h4000;
  localparam int unsigned TPL_DATA_STRIDE   = 256;

  // Field layouts
  localparam int unsigned RCV_WND_SCALE_LSB = 16;
  localparam int unsigned VLAN_EN_BIT       = 16;
  localparam int unsigned PORTS_REMOTE_LSB  = 16;
  localparam int unsigned FIELD_OFFSET_LSB  = 0;
  localparam int unsigned FIELD_WIDTH_LSB   = 8;
  localparam int unsigned FIELD_EN_BIT      = 15;

  // Session state register bits
  localparam int unsigned STATE_ARMED_BIT        = 8;
  localparam int unsigned STATE_IN_FLIGHT_BIT    = 9;
  localparam int unsigned STATE_INGRESS_OPEN_BIT = 10;
  localparam int unsigned STATE_CLOSE_PEND_BIT   = 11;
  localparam int unsigned STATE_EVT_PEND_BIT     = 12;

  // Session room register
  localparam int unsigned ROOM_RECORDS_LSB  = 16;

  // Session MSS register, the window scale is used only with its enable bit set
  localparam int unsigned MSS_WSCALE_LSB    = 16;
  localparam int unsigned MSS_WSCALE_EN_BIT = 20;

  // Session peer register
  localparam int unsigned PEER_WSCALE_LSB   = 16;

  // RETRANSMIT event reason bits
  localparam int unsigned EVT_RTX_TIMEOUT_BIT = 0;
  localparam int unsigned EVT_RTX_FAST_BIT  = 1;

  // Command values
  localparam logic [1:0] CMD_VALUE_OPEN     = 2'd1;
  localparam logic [1:0] CMD_VALUE_CLOSE    = 2'd2;
  localparam logic [1:0] CMD_VALUE_ABORT    = 2'd3;

  // Global status register bits
  localparam int unsigned STATUS_EVT_PEND_BIT    = 0;
  localparam int unsigned STATUS_ING_OPEN_BIT    = 1;
  localparam int unsigned STATUS_EGR_BUSY_BIT    = 2;

  // Session state register, OPEN issued and session still CLOSED
  localparam int unsigned STATE_OPEN_PEND_BIT    = 13;

  // Template descriptor words and the byte address passed to the builder
  localparam int unsigned TPL_FIELD_STRIDE  = 4;
  localparam int unsigned TPL_DESC_WORDS    = 6;
  localparam int unsigned TPL_WR_DATA_BIT   = 12;

  // Field widths, each field starts at bit 0 or at its LSB above
  localparam int unsigned MAC_HI_W          = 16;
  localparam int unsigned RCV_WND_W         = 16;
  localparam int unsigned RCV_WND_SCALE_W   = 4;
  localparam int unsigned IP_TTL_W          = 8;
  localparam int unsigned TIMER_W           = 16;
  localparam int unsigned RETRY_LIMIT_W     = 4;
  localparam int unsigned PORT_W            = 16;
  localparam int unsigned VLAN_TCI_W        = 16;
  localparam int unsigned MSS_W             = 16;
  localparam int unsigned CMD_W             = 2;
  localparam int unsigned STATE_CONN_W      = 4;
  localparam int unsigned ROOM_BYTES_W      = 13;
  localparam int unsigned ROOM_RECORDS_W    = 6;
  localparam int unsigned PEER_MSS_W        = 16;
  localparam int unsigned PEER_WSCALE_W     = 4;
  localparam int unsigned DESC_LEN_W        = 9;
  localparam int unsigned FIELD_OFFSET_W    = 8;
  localparam int unsigned FIELD_WIDTH_W     = 4;

  // Reset values
  localparam logic [15:0] RESET_RCV_WND     = 16'd65535;
  localparam logic [3:0]  RESET_RCV_WSCALE  = 4'd0;
  localparam logic [7:0]  RESET_IP_TTL      = 8'd64;
  localparam logic [15:0] RESET_RTO_INIT    = 16'd1000;
  localparam logic [15:0] RESET_RTO_MAX     = 16'd60000;
  localparam logic [3:0]  RESET_RETRY_LIMIT = 4'd6;
  localparam logic [15:0] RESET_TIME_WAIT   = 16'd60000;
  localparam logic [15:0] RESET_RESV_LIMIT  = 16'd1;
  localparam logic [15:0] RESET_SESS_MSS    = 16'd1460;

  // AXI4-Lite responses
  localparam logic [1:0] RESP_OKAY          = 2'b00;
  localparam logic [1:0] RESP_SLVERR        = 2'b10;

endpackage
