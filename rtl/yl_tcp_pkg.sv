// Session state types

package yl_tcp_pkg;

  import yl_pkg::*;

  localparam logic [15:0] DEFAULT_PEER_MSS = 16'd536;

  // Work injected into the event pipeline, drained in this order within a session
  typedef enum logic [2:0] {
    INJ_ABORT     = 3'd0,
    INJ_LIMIT     = 3'd1,
    INJ_CLOSE     = 3'd2,
    INJ_FIN_SENT  = 3'd3,
    INJ_TIME_WAIT = 3'd4,
    INJ_RTO       = 3'd5,
    INJ_PROBE     = 3'd6
  } inj_kind_e;

  localparam int unsigned NUM_INJ = 7;

  // Fields written only by the event pipeline
  typedef struct packed {
    tcp_state_e  state;
    logic        close_pending;
    seq_t        snd_una;
    logic [31:0] snd_wnd;
    seq_t        snd_wl1;
    seq_t        snd_wl2;
    logic [1:0]  dup_count;
    seq_t        rcv_nxt;
    logic [15:0] peer_mss;
    logic [3:0]  peer_wscale;
    logic        wscale_ok;
    logic        rst_answer;
  } evt_fields_t;

  // What the execute stage reads of one session
  typedef struct packed {
    evt_fields_t fields;
    seq_t        snd_nxt;
    logic        fin_sent;
  } tcp_ctx_t;

  // What the fetch stage reads for one receive event
  typedef struct packed {
    rx_event_t   hdr;
    tcp_ctx_t    ctx;
    logic [31:0] rcv_limit;
    seq_t        nxt_after;
  } rx_fetch_t;

  // Compare results for one receive event
  typedef struct packed {
    session_t    session;
    tcp_ctx_t    ctx;
    tcp_flags_t  flags;
    logic        has_payload;
    seq_t        seq;
    seq_t        ack;
    logic [31:0] wnd_scaled;
    logic        mss_valid;
    logic [15:0] mss;
    logic        wscale_valid;
    logic [3:0]  wscale;
    logic        seq_exact;
    logic        seq_in_window;
    logic        ack_syn_ok;
    logic        ack_above_una;
    logic        ack_from_una;
    logic        ack_beyond_nxt;
    logic        ack_eq_nxt;
    logic        una_eq_nxt;
    logic        wnd_newer;
    logic        wnd_same;
    seq_t        rcv_after;
    seq_t        rcv_syn;
    seq_t        avail_both;
    seq_t        avail_ack;
    seq_t        avail_keep;
  } rx_check_t;

  // Control frame requests, one toggle per kind
  typedef struct packed {
    logic rst;
    logic syn;
    logic fin;
    logic probe;
    logic ack;
  } ctl_flags_t;

  // Execute stage outcome for one event
  typedef struct packed {
    evt_fields_t fields;
    ctl_flags_t  raise;
    logic        kill;
    logic        evt_valid;
    evt_code_e   evt_code;
    ctl_flags_t  lower;
    logic        advanced;
    logic        dup3;
    logic        wait_restart;
    logic        accepted;
    logic        wnd_changed;
  } evt_result_t;

  function automatic logic is_synchronized(tcp_state_e state);
    return state != TCP_CLOSED && state != TCP_SYN_SENT;
  endfunction

  function automatic logic is_data_state(tcp_state_e state);
    return state == TCP_ESTABLISHED || state == TCP_CLOSE_WAIT;
  endfunction

  // State once a sent FIN is taken into account
  function automatic tcp_state_e effective_state(tcp_state_e state, logic fin_sent);
    if (fin_sent && state == TCP_ESTABLISHED) return TCP_FIN_WAIT_1;
    if (fin_sent && state == TCP_CLOSE_WAIT) return TCP_LAST_ACK;
    return state;
  endfunction

  // Our FIN sent and not yet acknowledged
  function automatic logic fin_unacked(tcp_state_e state, logic fin_sent);
    tcp_state_e current;
    current = effective_state(state, fin_sent);
    return fin_sent && (current == TCP_FIN_WAIT_1 || current == TCP_CLOSING ||
                        current == TCP_LAST_ACK);
  endfunction

  // Request toggle that a control frame of this kind answers
  function automatic ctl_flags_t kind_flags(ctl_kind_e kind);
    ctl_flags_t flags;
    flags = '0;
    unique case (kind)
      CTL_RST, CTL_RST_ANSWER: flags.rst = 1'b1;
      CTL_SYN:                 flags.syn = 1'b1;
      CTL_FIN:                 flags.fin = 1'b1;
      CTL_PROBE:               flags.probe = 1'b1;
      default:                 flags.ack = 1'b1;
    endcase
    return flags;
  endfunction

endpackage
