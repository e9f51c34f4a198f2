// Yellowlegs-TOE shared types

package yl_pkg;

  // Block sizes
  localparam int unsigned NUM_SESSIONS = 32;
  localparam int unsigned SESSION_W = 5;
  localparam int unsigned NUM_TEMPLATES = 16;
  localparam int unsigned TEMPLATE_W = 4;
  localparam int unsigned TEMPLATE_BYTES = 256;
  localparam int unsigned NUM_FIELDS = 4;
  localparam int unsigned FIELD_W = 2;
  localparam int unsigned FIELD_MAX_BYTES = 8;

  // Largest window scale shift (RFC 7323)
  localparam logic [3:0] MAX_WSCALE = 4'd14;

  // Retransmit buffer geometry
  localparam int unsigned BANK_BYTES = 4096;
  localparam int unsigned BANK_OFFSET_W = 12;
  localparam int unsigned LINE_BYTES = 16;
  localparam int unsigned LINE_DATA_W = 128;
  localparam int unsigned BANK_LINES = 256;
  localparam int unsigned LINE_W = 8;
  localparam int unsigned NUM_RECORDS = 32;
  localparam int unsigned RECORD_W = 5;
  localparam int unsigned FREE_W = 13;

  // Lengths in bytes
  localparam int unsigned LEN_W = 16;
  localparam int unsigned MAX_FRAME_BYTES = 1522;

  // Strategy response delay, request cycle to response cycle
  localparam int unsigned STRAT_RSP_LATENCY = 3;

  // Event detail saturates here
  localparam int unsigned EVT_COUNT_W = 8;

  // 25GMII control characters
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERM = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] ETH_PREAMBLE = 8'h55;
  localparam logic [7:0] ETH_SFD = 8'hD5;

  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] IP_PROTO_TCP = 8'd6;

  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [TEMPLATE_W-1:0] template_t;
  typedef logic [31:0] seq_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [15:0] csum_t;

  // Connection states
  typedef enum logic [3:0] {
    TCP_CLOSED      = 4'd0,
    TCP_SYN_SENT    = 4'd1,
    TCP_ESTABLISHED = 4'd2,
    TCP_FIN_WAIT_1  = 4'd3,
    TCP_FIN_WAIT_2  = 4'd4,
    TCP_CLOSING     = 4'd5,
    TCP_TIME_WAIT   = 4'd6,
    TCP_CLOSE_WAIT  = 4'd7,
    TCP_LAST_ACK    = 4'd8
  } tcp_state_e;

  // TCP flag byte, wire order
  typedef struct packed {
    logic cwr;
    logic ece;
    logic urg;
    logic ack;
    logic psh;
    logic rst;
    logic syn;
    logic fin;
  } tcp_flags_t;

  // Host commands
  typedef enum logic [1:0] {
    CMD_NONE  = 2'd0,
    CMD_OPEN  = 2'd1,
    CMD_CLOSE = 2'd2,
    CMD_ABORT = 2'd3
  } cmd_op_e;

  typedef struct packed {
    logic     valid;
    cmd_op_e  op;
    session_t session;
  } cmd_t;

  // Event codes, numbered in the order they drain within a session
  typedef enum logic [2:0] {
    EVT_ESTABLISHED   = 3'd0,
    EVT_PEER_CLOSED   = 3'd1,
    EVT_RETRANSMIT    = 3'd2,
    EVT_ARM_REFUSED   = 3'd3,
    EVT_ORDER_DROPPED = 3'd4,
    EVT_CLOSED        = 3'd5,
    EVT_RESET         = 3'd6
  } evt_code_e;

  localparam int unsigned NUM_EVT_CODES = 7;

  // One event raised by a unit
  typedef struct packed {
    logic       valid;
    session_t   session;
    evt_code_e  code;
    logic [7:0] reason;
  } evt_t;

  // Event stream beat, reason bits are the OR of every merged event
  typedef struct packed {
    session_t session;
    evt_code_e code;
    logic [7:0] reason;
    logic [EVT_COUNT_W-1:0] count;
  } evt_out_t;

  // Strategy port
  typedef enum logic [1:0] {
    STRAT_ARM    = 2'd0,
    STRAT_BIND   = 2'd1,
    STRAT_COMMIT = 2'd2,
    STRAT_CANCEL = 2'd3
  } strat_op_e;

  typedef struct packed {
    strat_op_e          op;
    session_t           session;
    template_t          template_id;
    logic [FIELD_W-1:0] field;
    logic [63:0]        value;
  } strat_req_t;

  // Refusal reasons, also the ARM_REFUSED event reason
  typedef enum logic [3:0] {
    REFUSE_NONE         = 4'd0,
    REFUSE_NOT_ESTAB    = 4'd1,
    REFUSE_CLOSE_PEND   = 4'd2,
    REFUSE_SPEC_BUSY    = 4'd3,
    REFUSE_UNSENT       = 4'd4,
    REFUSE_INGRESS_OPEN = 4'd5,
    REFUSE_TEMPLATE     = 4'd6,
    REFUSE_WINDOW       = 4'd7,
    REFUSE_ROOM         = 4'd8,
    REFUSE_RETRANSMIT   = 4'd9,
    REFUSE_NOT_ARMED    = 4'd10,
    REFUSE_TOO_LATE     = 4'd11,
    REFUSE_BAD_FIELD    = 4'd12
  } refuse_e;

  typedef struct packed {
    strat_op_e op;
    logic      accepted;
    refuse_e   reason;
  } strat_rsp_t;

  // Order drop reasons, one bit each in the ORDER_DROPPED reason
  typedef enum logic [1:0] {
    ODROP_STATE   = 2'd0,
    ODROP_SPEC    = 2'd1,
    ODROP_ROOM    = 2'd2,
    ODROP_OVERMSS = 2'd3
  } order_drop_e;

  // Receive drop reasons, one counter each
  typedef enum logic [3:0] {
    RXDROP_FCS      = 4'd0,
    RXDROP_ERROR    = 4'd1,
    RXDROP_RUNT     = 4'd2,
    RXDROP_LONG     = 4'd3,
    RXDROP_MAC      = 4'd4,
    RXDROP_NOT_IPV4 = 4'd5,
    RXDROP_IP_CSUM  = 4'd6,
    RXDROP_FRAGMENT = 4'd7,
    RXDROP_NOT_TCP  = 4'd8,
    RXDROP_NO_MATCH = 4'd9,
    RXDROP_TCP_CSUM = 4'd10,
    RXDROP_MALFORM  = 4'd11
  } rx_drop_e;

  localparam int unsigned NUM_RX_DROPS = 12;

  // Configuration from the register file
  typedef struct packed {
    logic [47:0] local_mac;
    logic [15:0] rcv_wnd;
    logic [3:0]  rcv_wscale;
    logic [7:0]  ip_ttl;
    logic [15:0] rto_init;
    logic [15:0] rto_max;
    logic [3:0]  retry_limit;
    logic [15:0] time_wait;
    logic [15:0] resv_limit;
  } global_cfg_t;

  typedef struct packed {
    logic [47:0] remote_mac;
    logic        vlan_en;
    logic [15:0] vlan_tci;
    logic [31:0] local_ip;
    logic [31:0] remote_ip;
    logic [15:0] local_port;
    logic [15:0] remote_port;
    logic [15:0] mss;
    seq_t        iss;
    logic        wscale_en;
    logic [3:0]  rcv_wscale;
  } sess_cfg_t;

  // Views of the session configuration, one for each unit that reads it
  typedef struct packed {
    seq_t        iss;
    logic [15:0] mss;
    logic        wscale_en;
    logic [3:0]  rcv_wscale;
  } tcp_cfg_t;

  typedef struct packed {
    logic [15:0] mss;
    logic        wscale_en;
    logic [3:0]  rcv_wscale;
  } build_cfg_t;

  typedef struct packed {
    logic [31:0] local_ip;
    logic [31:0] remote_ip;
    logic [15:0] local_port;
    logic [15:0] remote_port;
  } tuple_cfg_t;

  typedef struct packed {
    logic [47:0] remote_mac;
    logic        vlan_en;
    logic [15:0] vlan_tci;
    tuple_cfg_t  tuple;
  } hdr_cfg_t;

  // Limit a window scale shift to MAX_WSCALE
  function automatic logic [3:0] wscale_cap(logic [3:0] shift);
    return (shift > MAX_WSCALE) ? MAX_WSCALE : shift;
  endfunction

  // Receive window shift of a session, its own when enabled
  function automatic logic [3:0] session_wscale(logic wscale_en, logic [3:0] own,
                                                logic [3:0] global_shift);
    return wscale_cap(wscale_en ? own : global_shift);
  endfunction

  // Per-session state published by yl_tcp_state
  typedef struct packed {
    tcp_state_e  state;
    logic        close_pending;
    seq_t        snd_una;
    seq_t        snd_nxt;
    seq_t        commit_tail;
    seq_t        rcv_nxt;
    logic [31:0] snd_wnd;
    logic [15:0] eff_mss;
    logic [3:0]  peer_wscale;
  } sess_status_t;

  // Views of the session state, one for each unit that reads it
  typedef struct packed {
    tcp_state_e  state;
    logic        close_pending;
    seq_t        snd_una;
    seq_t        snd_nxt;
    seq_t        rcv_nxt;
    logic [31:0] snd_wnd;
    logic [15:0] eff_mss;
    logic [3:0]  peer_wscale;
  } reg_status_t;

  typedef struct packed {
    tcp_state_e  state;
    logic        close_pending;
    seq_t        commit_tail;
    logic [15:0] eff_mss;
  } ing_status_t;

  typedef struct packed {
    seq_t snd_una;
    seq_t commit_tail;
  } rec_status_t;

  typedef struct packed {
    tcp_state_e  state;
    seq_t        snd_una;
    seq_t        snd_nxt;
    logic [31:0] snd_wnd;
  } tmr_status_t;

  typedef struct packed {
    tcp_state_e  state;
    logic        close_pending;
    seq_t        snd_una;
    seq_t        snd_nxt;
    seq_t        commit_tail;
    seq_t        rcv_nxt;
    logic [31:0] snd_wnd;
    logic [15:0] eff_mss;
  } arm_status_t;

  typedef struct packed {
    seq_t snd_una;
    seq_t snd_nxt;
    seq_t commit_tail;
  } sched_status_t;

  // Take each unit's view from the full configuration and state
  function automatic tcp_cfg_t tcp_cfg_view(sess_cfg_t cfg);
    tcp_cfg_t view;
    view.iss        = cfg.iss;
    view.mss        = cfg.mss;
    view.wscale_en  = cfg.wscale_en;
    view.rcv_wscale = cfg.rcv_wscale;
    return view;
  endfunction

  function automatic build_cfg_t build_cfg_view(sess_cfg_t cfg);
    build_cfg_t view;
    view.mss        = cfg.mss;
    view.wscale_en  = cfg.wscale_en;
    view.rcv_wscale = cfg.rcv_wscale;
    return view;
  endfunction

  function automatic tuple_cfg_t tuple_cfg_view(sess_cfg_t cfg);
    tuple_cfg_t view;
    view.local_ip    = cfg.local_ip;
    view.remote_ip   = cfg.remote_ip;
    view.local_port  = cfg.local_port;
    view.remote_port = cfg.remote_port;
    return view;
  endfunction

  function automatic hdr_cfg_t hdr_cfg_view(sess_cfg_t cfg);
    hdr_cfg_t view;
    view.remote_mac = cfg.remote_mac;
    view.vlan_en    = cfg.vlan_en;
    view.vlan_tci   = cfg.vlan_tci;
    view.tuple      = tuple_cfg_view(cfg);
    return view;
  endfunction

  function automatic reg_status_t reg_status_view(sess_status_t status);
    reg_status_t view;
    view.state         = status.state;
    view.close_pending = status.close_pending;
    view.snd_una       = status.snd_una;
    view.snd_nxt       = status.snd_nxt;
    view.rcv_nxt       = status.rcv_nxt;
    view.snd_wnd       = status.snd_wnd;
    view.eff_mss       = status.eff_mss;
    view.peer_wscale   = status.peer_wscale;
    return view;
  endfunction

  function automatic ing_status_t ing_status_view(sess_status_t status);
    ing_status_t view;
    view.state         = status.state;
    view.close_pending = status.close_pending;
    view.commit_tail   = status.commit_tail;
    view.eff_mss       = status.eff_mss;
    return view;
  endfunction

  function automatic rec_status_t rec_status_view(sess_status_t status);
    rec_status_t view;
    view.snd_una     = status.snd_una;
    view.commit_tail = status.commit_tail;
    return view;
  endfunction

  function automatic tmr_status_t tmr_status_view(sess_status_t status);
    tmr_status_t view;
    view.state   = status.state;
    view.snd_una = status.snd_una;
    view.snd_nxt = status.snd_nxt;
    view.snd_wnd = status.snd_wnd;
    return view;
  endfunction

  function automatic arm_status_t arm_status_view(sess_status_t status);
    arm_status_t view;
    view.state         = status.state;
    view.close_pending = status.close_pending;
    view.snd_una       = status.snd_una;
    view.snd_nxt       = status.snd_nxt;
    view.commit_tail   = status.commit_tail;
    view.rcv_nxt       = status.rcv_nxt;
    view.snd_wnd       = status.snd_wnd;
    view.eff_mss       = status.eff_mss;
    return view;
  endfunction

  function automatic sched_status_t sched_status_view(sess_status_t status);
    sched_status_t view;
    view.snd_una     = status.snd_una;
    view.snd_nxt     = status.snd_nxt;
    view.commit_tail = status.commit_tail;
    return view;
  endfunction

  // 25GMII receive words, realigned so that frame byte 0 is in lane 0
  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [7:0]  keep;
    logic [63:0] data;
    logic        fcs_bad;
    logic        error;
    logic        runt;
    logic        too_long;
  } rx_word_t;

  // 16-bit halves of the receive 4-tuple, compared as their words arrive
  typedef enum logic [2:0] {
    HALF_SRC_IP_HI = 3'd0,
    HALF_SRC_IP_LO = 3'd1,
    HALF_DST_IP_HI = 3'd2,
    HALF_DST_IP_LO = 3'd3,
    HALF_SRC_PORT  = 3'd4,
    HALF_DST_PORT  = 3'd5
  } tuple_half_e;

  localparam int unsigned NUM_TUPLE_HALVES = 6;

  // Early session notice from the 4-tuple match
  typedef struct packed {
    logic     valid;
    session_t session;
  } rx_hint_t;

  // One receive event per matched TCP frame
  typedef struct packed {
    session_t    session;
    logic        frame_ok;
    logic        ip_ok;
    logic        tcp_ok;
    logic        egress_ok;
    logic        has_payload;
    tcp_flags_t  flags;
    seq_t        seq;
    seq_t        ack;
    logic [15:0] wnd;
    len_t        payload_len;
    logic        mss_valid;
    logic [15:0] mss;
    logic        wscale_valid;
    logic [3:0]  wscale;
  } rx_event_t;

  // Received payload towards the egress FIFO
  typedef struct packed {
    session_t    session;
    logic        first;
    logic        last;
    logic [7:0]  keep;
    logic [63:0] data;
  } rx_pay_t;

  typedef struct packed {
    logic valid;
    logic good;
  } rx_verdict_t;

  // Order ingress beat into a bank, offset of lane 0
  typedef struct packed {
    session_t                 session;
    logic                     first;
    logic                     last;
    logic [BANK_OFFSET_W-1:0] offset;
    logic [7:0]               keep;
    logic [63:0]              data;
  } ing_wr_t;

  // Commit of a segment to the send stream
  typedef struct packed {
    logic     valid;
    session_t session;
    seq_t     seq;
    len_t     len;
    csum_t    sum;
  } commit_t;

  // Bank read for transmit
  typedef struct packed {
    session_t          session;
    logic [LINE_W-1:0] line;
  } bank_rd_t;

  // Speculative capture into a bank
  typedef struct packed {
    logic                     valid;
    session_t                 session;
    logic [BANK_OFFSET_W-1:0] offset;
    logic [7:0]               keep;
    logic [63:0]              data;
  } cap_wr_t;

  // Frame classes in priority order
  typedef enum logic [1:0] {
    CLS_SPEC = 2'd0,
    CLS_RTX  = 2'd1,
    CLS_DATA = 2'd2,
    CLS_CTRL = 2'd3
  } tx_class_e;

  // An RST answer is the SYN_SENT reply to a bad ACK, sent without ACK and not a kill
  typedef enum logic [2:0] {
    CTL_ACK        = 3'd0,
    CTL_SYN        = 3'd1,
    CTL_FIN        = 3'd2,
    CTL_RST        = 3'd3,
    CTL_PROBE      = 3'd4,
    CTL_RST_ANSWER = 3'd5
  } ctl_kind_e;

  // Frame descriptor from the scheduler to the builder
  typedef struct packed {
    tx_class_e cls;
    ctl_kind_e kind;
    session_t  session;
    seq_t      seq;
    len_t      len;
    csum_t     sum;
  } tx_desc_t;

  // Ordinary frame taken by the scheduler, one cycle after its decision
  typedef struct packed {
    logic      valid;
    tx_class_e cls;
    ctl_kind_e kind;
    session_t  session;
  } tx_take_t;

  // Builder word into the MAC frame-word register
  typedef struct packed {
    logic        last;
    logic [7:0]  keep;
    logic [63:0] data;
  } tx_word_t;

  // Late bytes merged into the word held in M1
  typedef struct packed {
    logic [7:0]  mask;
    logic [63:0] data;
  } late_merge_t;

  // Frame end reported by the MAC, in the cycle the last builder word is in M2
  typedef struct packed {
    logic valid;
    logic aborted;
  } tx_end_t;

  // Send note, issued at a frame's commit point
  typedef struct packed {
    logic      valid;
    tx_class_e cls;
    ctl_kind_e kind;
    session_t  session;
    seq_t      seq;
    len_t      len;
    seq_t      ack;
    logic      aborted;
  } tx_note_t;

  // Timer expiries from yl_rtx
  typedef enum logic [2:0] {
    TMR_RTO         = 3'd0,
    TMR_RETRY_LIMIT = 3'd1,
    TMR_PROBE       = 3'd2,
    TMR_TIME_WAIT   = 3'd3
  } tmr_kind_e;

  typedef struct packed {
    logic      valid;
    tmr_kind_e kind;
    session_t  session;
  } tmr_evt_t;

  // ACK outcome from the event pipeline, for reclaim and timers
  typedef struct packed {
    logic     valid;
    session_t session;
    logic     advanced;
    logic     dup3;
  } ack_note_t;

  // Exit from ESTABLISHED, disarms or aborts the speculative frame
  typedef struct packed {
    logic     valid;
    session_t session;
  } kill_t;

  // Session whose ARM was refused because the peer window could not take the template
  typedef struct packed {
    logic     valid;
    session_t session;
  } refusal_t;

  // Template register write, byte address inside the template space
  typedef struct packed {
    logic        valid;
    logic [12:0] addr;
    logic [31:0] data;
  } tpl_wr_t;

  typedef struct packed {
    logic valid;
    logic err;
  } tpl_rsp_t;

  // Speculative frame towards the scheduler
  typedef struct packed {
    logic     armed;
    logic     reserve;
    logic     go;
    logic     ack_hold;
    session_t session;
    seq_t     seq;
    len_t     len;
    csum_t    sum;
  } spec_sched_t;

  // Ones' complement 16-bit add, end-around carry by carry select
  function automatic csum_t csum_add(csum_t a, csum_t b);
    logic  [16:0] plain;
    csum_t        plus_one;
    plain    = {1'b0, a} + {1'b0, b};
    plus_one = a + b + 16'd1;
    return plain[16] ? plus_one : plain[15:0];
  endfunction

  // Fold an integer sum of up to 32 bits to 16
  function automatic csum_t csum_fold(logic [31:0] value);
    return csum_add(value[31:16], value[15:0]);
  endfunction

  // Wrapping sequence compare, a before b
  function automatic logic seq_lt(seq_t a, seq_t b);
    return $signed(seq_t'(a - b)) < 0;
  endfunction

  function automatic logic seq_le(seq_t a, seq_t b);
    return !seq_lt(b, a);
  endfunction

endpackage
