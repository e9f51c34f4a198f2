// yl_tcp_state unit testbench

interface tcp_state_if;
  import yl_pkg::*;

  localparam int unsigned NS = NUM_SESSIONS;

  logic                  clk;
  logic                  rst_n;
  global_cfg_t           cfg;
  tcp_cfg_t              sess_cfg     [NS];
  cmd_t                  cmd;
  rx_hint_t              rx_hint;
  logic                  rx_hdr_valid;
  rx_event_t             rx_hdr;
  logic                  rx_evt_valid;
  rx_event_t             rx_evt;
  rx_verdict_t           verdict;
  commit_t               ord_commit;
  commit_t               spec_commit;
  tx_note_t              tx_note;
  tx_take_t              tx_take;
  tmr_evt_t              tmr_evt;
  logic         [NS-1:0] unsent_valid;
  len_t                  unsent_len   [NS];
  logic         [NS-1:0] spec_busy;
  logic         [NS-1:0] ing_open;
  logic         [NS-1:0] rtx_busy;
  logic         [NS-1:0] back_done;
  refusal_t              wnd_refusal;
  sess_status_t          status       [NS];
  logic         [NS-1:0] data_req;
  logic         [NS-1:0] ctl_req;
  ctl_kind_e             ctl_kind     [NS];
  logic         [NS-1:0] rst_answer;
  seq_t                  rst_seq      [NS];
  logic         [NS-1:0] wnd_refused;
  ack_note_t             ack_note;
  kill_t                 kill;
  evt_t                  evt;

endinterface

module tb_tcp_state;
  import yl_pkg::*;

  localparam int unsigned NS = NUM_SESSIONS;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  // Inputs of one cycle
  typedef struct {
    cmd_t      cmd;
    rx_hint_t  hint;
    logic      hdr_valid;
    rx_event_t hdr;
    logic      rx_valid;
    rx_event_t rx;
    commit_t   ord_commit;
    commit_t   spec_commit;
    tx_note_t  note;
    tx_take_t  take;
    tmr_evt_t  tmr;
    refusal_t  refusal;
    logic [NS-1:0] back_done;
  } cycle_in_t;

  // Expected output with the last cycle it may appear in
  typedef struct {
    int        due;
    logic      exact;
    evt_code_e code;
  } exp_evt_t;

  typedef struct {
    int   due;
    logic exact;
    logic advanced;
    logic dup3;
    seq_t snd_una;
  } exp_ack_t;

  typedef struct {
    int   due;
    logic exact;
  } exp_kill_t;

  typedef struct {
    int   due;
    logic good;
  } exp_verdict_t;

  tcp_state_if ifc ();

  yl_tcp_state #(
      .NumSessions(NS)
  ) dut (
      .clk_i         (ifc.clk),
      .rst_ni        (ifc.rst_n),
      .cfg_i         (ifc.cfg),
      .sess_cfg_i    (ifc.sess_cfg),
      .cmd_i         (ifc.cmd),
      .rx_hint_i     (ifc.rx_hint),
      .rx_hdr_valid_i(ifc.rx_hdr_valid),
      .rx_hdr_i      (ifc.rx_hdr),
      .rx_evt_valid_i(ifc.rx_evt_valid),
      .rx_evt_i      (ifc.rx_evt),
      .verdict_o     (ifc.verdict),
      .ord_commit_i  (ifc.ord_commit),
      .spec_commit_i (ifc.spec_commit),
      .tx_note_i     (ifc.tx_note),
      .tx_take_i     (ifc.tx_take),
      .tmr_evt_i     (ifc.tmr_evt),
      .unsent_valid_i(ifc.unsent_valid),
      .unsent_len_i  (ifc.unsent_len),
      .spec_busy_i   (ifc.spec_busy),
      .ing_open_i    (ifc.ing_open),
      .rtx_busy_i    (ifc.rtx_busy),
      .back_done_i   (ifc.back_done),
      .wnd_refusal_i (ifc.wnd_refusal),
      .status_o      (ifc.status),
      .data_req_o    (ifc.data_req),
      .ctl_req_o     (ifc.ctl_req),
      .ctl_kind_o    (ifc.ctl_kind),
      .rst_answer_o  (ifc.rst_answer),
      .rst_seq_o     (ifc.rst_seq),
      .wnd_refused_o (ifc.wnd_refused),
      .ack_note_o    (ifc.ack_note),
      .kill_o        (ifc.kill),
      .evt_o         (ifc.evt)
  );

  initial ifc.clk = 1'b0;
  always #5 ifc.clk = !ifc.clk;

  // Reference of one session, written from the TCP subset rules
  class sess_model;
    tcp_state_e        state;
    logic              close_pending;
    seq_t              una;
    seq_t              nxt;
    seq_t              tail;
    seq_t              rcv;
    logic       [31:0] wnd;
    seq_t              wl1;
    seq_t              wl2;
    int                dup;
    logic       [15:0] peer_mss;
    logic       [ 3:0] peer_shift;
    logic              scaling;
    logic              fin_sent;
    seq_t              ack_sent;
    logic              ack_sent_valid;
    logic              owe_rst;
    logic              owe_syn;
    logic              owe_fin;
    logic              owe_probe;
    logic              owe_ack;
    logic       [ 4:0] raised;
    logic       [ 4:0] raised_next;
    logic       [ 4:0] again;
    logic              syn_sent;
    logic              rst_answer;
    seq_t              rst_seq;
    int                note_cycle;
    seq_t              nxt_before;
    logic              fin_before;
    int                wait_restart_at;
    logic              wnd_refused;
    int                wnd_moved_at;

    function new();
      state          = TCP_CLOSED;
      close_pending  = 0;
      wait_restart_at = -10;
      wnd_refused    = 0;
      wnd_moved_at   = -10;
      una            = 0;
      nxt            = 0;
      tail           = 0;
      rcv            = 0;
      wnd            = 0;
      wl1            = 0;
      wl2            = 0;
      dup            = 0;
      peer_mss       = 0;
      peer_shift     = 0;
      scaling        = 0;
      fin_sent       = 0;
      ack_sent       = 0;
      ack_sent_valid = 0;
      owe_rst        = 0;
      owe_syn        = 0;
      owe_fin        = 0;
      owe_probe      = 0;
      owe_ack        = 0;
      raised         = 0;
      raised_next    = 0;
      again          = 0;
      syn_sent       = 0;
      rst_answer     = 0;
      rst_seq        = 0;
      note_cycle     = -10;
      nxt_before     = 0;
      fin_before     = 0;
    endfunction
  endclass

  class tcp_model;
    sess_model    sess            [NS];
    exp_evt_t     evq             [NS] [$];
    exp_ack_t     ackq            [NS] [$];
    exp_kill_t    killq           [NS] [$];
    exp_verdict_t verdictq        [ $];
    int           count_rx;
    int           count_accepted;
    int           count_challenge;
    int           count_refused;
    int           count_dup3;
    int           count_rst_answer;
    int           count_note_before;
    int           count_wait_restart;
    int           count_kept;
    int           count_fin_held;
    int           count_probe_at_fin;
    int           count_probe_at_data;
    int           count_back_done;
    int           count_fin_again;
    int           count_beside_fin_ack;
    int           count_beside_fin_note;

    function new();
      for (int i = 0; i < NS; i++) sess[i] = new();
    endfunction

    static function logic seq_before(seq_t a, seq_t b);
      return $signed(a - b) < 0;
    endfunction

    function void push_evt(int s, evt_code_e code, int due, logic exact);
      exp_evt_t e;
      e.due   = due;
      e.exact = exact;
      e.code  = code;
      evq[s].push_back(e);
    endfunction

    function void push_kill(int s, int due, logic exact);
      exp_kill_t k;
      k.due   = due;
      k.exact = exact;
      killq[s].push_back(k);
    endfunction

    function void push_ack(int s, logic advanced, logic dup3, int due);
      exp_ack_t a;
      a.due      = due;
      a.exact    = 1;
      a.advanced = advanced;
      a.dup3     = dup3;
      a.snd_una  = sess[s].una;
      ackq[s].push_back(a);
    endfunction

    // Toggle index of a control kind: RST, SYN, FIN, probe, ACK
    static function int kind_index(ctl_kind_e kind);
      case (kind)
        CTL_RST, CTL_RST_ANSWER: return 0;
        CTL_SYN: return 1;
        CTL_FIN: return 2;
        CTL_PROBE: return 3;
        default: return 4;
      endcase
    endfunction

    function void owe(int s, int kind);
      sess[s].raised[kind] = 1;
      sess[s].again[kind]  = 1;
      case (kind)
        0: sess[s].owe_rst = 1;
        1: sess[s].owe_syn = 1;
        2: sess[s].owe_fin = 1;
        3: sess[s].owe_probe = 1;
        default: sess[s].owe_ack = 1;
      endcase
    endfunction

    function void open(int s, seq_t iss);
      sess_model m = new();
      m.state    = TCP_SYN_SENT;
      m.una      = iss;
      m.nxt      = iss;
      m.tail     = iss + 1;
      m.peer_mss = 536;
      m.owe_syn  = 1;
      sess[s]    = m;
    endfunction

    function void go_closed(int s);
      sess[s].state         = TCP_CLOSED;
      sess[s].close_pending = 0;
    endfunction

    // State once our FIN is out
    function tcp_state_e current(int s);
      if (sess[s].fin_sent && sess[s].state == TCP_ESTABLISHED) return TCP_FIN_WAIT_1;
      if (sess[s].fin_sent && sess[s].state == TCP_CLOSE_WAIT) return TCP_LAST_ACK;
      return sess[s].state;
    endfunction

    // Our FIN sent and not yet acknowledged
    function logic fin_unacked(int s);
      tcp_state_e st = current(s);
      return sess[s].fin_sent && (st == TCP_FIN_WAIT_1 || st == TCP_CLOSING ||
                                  st == TCP_LAST_ACK);
    endfunction

    function void reset_exit(int s, int due, logic exact);
      go_closed(s);
      push_evt(s, EVT_RESET, due, exact);
      push_kill(s, due, exact);
    endfunction

    // Apply one receive event, as of the cycle it is presented
    // A send note in the cycle before a fresh event counts after it
    function void rx(rx_event_t e, logic [15:0] rcv_wnd, logic [3:0] rcv_shift, int now,
                     logic fresh);
      int                s;
      sess_model         m;
      tcp_state_e        st;
      logic              all_ok;
      logic              hdr_ok;
      logic              data_ok;
      logic              fin_ok;
      longint            offset;
      longint            window;
      logic       [31:0] new_wnd;
      seq_t              distance;
      logic       [31:0] old_wnd;
      seq_t              nxt;
      logic              fin;
      int                due;
      s               = int'(e.session);
      m               = sess[s];
      nxt             = m.nxt;
      fin             = m.fin_sent;
      if (fresh && m.note_cycle == now - 1) begin
        nxt = m.nxt_before;
        fin = m.fin_before;
        count_note_before++;
      end
      due             = fresh ? now + 1 : now + 2;
      st              = m.state;
      if (fin && st == TCP_ESTABLISHED) st = TCP_FIN_WAIT_1;
      if (fin && st == TCP_CLOSE_WAIT) st = TCP_LAST_ACK;
      m.state         = st;
      all_ok          = e.frame_ok && e.ip_ok && e.tcp_ok && e.egress_ok;
      hdr_ok          = e.frame_ok && e.ip_ok && e.tcp_ok;
      data_ok         = 0;
      count_rx++;

      if (st == TCP_CLOSED) begin
        // nothing
      end else if (st == TCP_SYN_SENT) begin
        logic acks_syn;
        acks_syn = e.flags.ack && nxt == m.una + 1 && e.ack == nxt;
        if (!all_ok) begin
          // dropped
        end else if (e.flags.rst) begin
          if (acks_syn) reset_exit(s, due, 1);
        end else if (e.flags.ack && e.ack != m.una + 1) begin
          // RFC 9293, section 3.10.7.3
          owe(s, 0);
          m.rst_answer = 1;
          m.rst_seq    = e.ack;
          count_rst_answer++;
        end else if (e.flags.syn && acks_syn) begin
          m.una        = e.ack;
          m.rcv        = e.seq + 1;
          if (m.wnd != {16'd0, e.wnd}) window_moved(s, due - 1);
          m.wnd        = {16'd0, e.wnd};
          m.wl1        = e.seq;
          m.wl2        = e.ack;
          m.dup        = 0;
          m.peer_mss   = e.mss_valid ? e.mss : 16'd536;
          m.scaling    = e.wscale_valid;
          m.peer_shift = e.wscale_valid ? (e.wscale > 14 ? 4'd14 : e.wscale) : 4'd0;
          m.state      = TCP_ESTABLISHED;
          if (m.rst_answer) begin
            m.owe_rst  = 0;
            m.again[0] = 0;
          end
          m.rst_answer = 0;
          push_evt(s, EVT_ESTABLISHED, due, 1);
          push_ack(s, 1, 0, due);
        end
      end else begin
        logic receiving;
        receiving = st == TCP_ESTABLISHED || st == TCP_FIN_WAIT_1 || st == TCP_FIN_WAIT_2;
        // Receive window test (RFC 9293, section 3.10.7.4)
        distance = e.seq - m.rcv;
        offset = longint'(distance);
        window = longint'(rcv_wnd) << (m.scaling ? (rcv_shift > 14 ? 4'd14 : rcv_shift) : 4'd0);
        if (!all_ok) begin
          owe(s, 4);
        end else if (e.flags.rst) begin
          if (st == TCP_TIME_WAIT) begin
            // RFC 1337
          end else if (e.seq == m.rcv) reset_exit(s, due, 1);
          else if (offset < window) begin
            owe(s, 4);
            count_challenge++;
          end
        end else if (e.flags.syn) begin
          owe(s, 4);
          count_challenge++;
        end else if (!e.flags.ack) begin
          // dropped
        end else if ((e.has_payload || e.flags.fin) ? e.seq != m.rcv :
                     !(e.seq == m.rcv || offset < window)) begin
          owe(s, 4);
          if (st == TCP_TIME_WAIT && e.flags.fin) begin
            push_ack(s, 0, 0, due);
            count_wait_restart++;
            m.wait_restart_at = fresh ? now : now + 1;
          end
        end else if (seq_before(nxt, e.ack)) begin
          owe(s, 4);
          count_refused++;
        end else begin
          new_wnd = {16'd0, e.wnd} << m.peer_shift;
          old_wnd = m.wnd;
          if (!seq_before(e.ack, m.una)) begin
            if (seq_before(m.wl1, e.seq) || (m.wl1 == e.seq && !seq_before(e.ack, m.wl2))) begin
              if (new_wnd != m.wnd) window_moved(s, due - 1);
              m.wnd = new_wnd;
              m.wl1 = e.seq;
              m.wl2 = e.ack;
            end
            if (seq_before(m.una, e.ack)) begin
              m.una = e.ack;
              m.dup = 0;
              push_ack(s, 1, 0, due);
            end else if (!e.has_payload && !e.flags.fin && new_wnd == old_wnd && m.una != nxt &&
                         m.dup < 3) begin
              m.dup++;
              if (m.dup == 3) begin
                push_ack(s, 0, 1, due);
                count_dup3++;
              end
            end
          end
          if (fin && m.una == nxt) begin
            m.owe_fin  = 0;
            m.again[2] = 0;
            if (m.state == TCP_FIN_WAIT_1) m.state = TCP_FIN_WAIT_2;
            else if (m.state == TCP_CLOSING) m.state = TCP_TIME_WAIT;
            else if (m.state == TCP_LAST_ACK) begin
              go_closed(s);
              push_evt(s, EVT_CLOSED, due, 1);
              push_kill(s, due, 1);
            end
          end
          if (e.has_payload && m.state != TCP_CLOSED) begin
            if (receiving) begin
              data_ok = 1;
              count_accepted++;
            end else owe(s, 4);
          end
          fin_ok = 0;
          if (e.flags.fin && receiving) begin
            fin_ok = 1;
            push_evt(s, EVT_PEER_CLOSED, due, 1);
            if (m.state == TCP_ESTABLISHED) m.state = TCP_CLOSE_WAIT;
            else if (m.state == TCP_FIN_WAIT_1) m.state = TCP_CLOSING;
            else m.state = TCP_TIME_WAIT;
          end
          if (data_ok || fin_ok) m.rcv = e.seq + seq_t'(e.payload_len) + seq_t'(fin_ok);
        end
      end
      if (e.has_payload) begin
        exp_verdict_t v;
        v.due  = due;
        v.good = all_ok && data_ok;
        verdictq.push_back(v);
      end
    endfunction

    // Work that the unit takes through its pending bits
    function void timer(int s, tmr_kind_e kind, int due, logic unsent_valid, len_t unsent_len);
      tcp_state_e st;
      seq_t       room;
      logic       shut;
      logic       short_segment;
      st = current(s);
      sess[s].state = st;
      case (kind)
        TMR_RETRY_LIMIT: abort(s, due);
        TMR_TIME_WAIT: begin
          if (st == TCP_TIME_WAIT) begin
            go_closed(s);
            push_evt(s, EVT_CLOSED, due, 0);
            push_kill(s, due, 0);
          end
        end
        TMR_RTO: begin
          sess[s].dup = 0;
          if (st == TCP_SYN_SENT && sess[s].nxt != sess[s].una) owe(s, 1);
        end
        default: begin
          // Probe only while nothing is outstanding and the window holds data back
          room = sess[s].una + sess[s].wnd - sess[s].nxt;
          shut = room[31] || room == 0;
          short_segment = unsent_valid && (room[31] || seq_t'(unsent_len) > room);
          if ((st == TCP_ESTABLISHED || st == TCP_CLOSE_WAIT) && sess[s].una == sess[s].nxt &&
              !sess[s].fin_sent && (shut || short_segment || sess[s].wnd_refused))
            owe(s, 3);
        end
      endcase
    endfunction

    // A go-back that passed its last record resends the FIN, as of the FIN sent before this cycle
    function void go_back_done(int s);
      count_back_done++;
      if (fin_unacked(s)) begin
        owe(s, 2);
        count_fin_again++;
      end
    endfunction

    // The event that changes snd_wnd is applied in cycle at
    function void window_moved(int s, int at);
      sess[s].wnd_refused  = 0;
      sess[s].wnd_moved_at = at;
    endfunction

    // A refusal decided on a window that changed at its edge, or changes in its own or the next
    // cycle, leaves the session as the change does
    function void window_refused(int s, int now);
      if (sess[s].wnd_moved_at < now - 1) sess[s].wnd_refused = 1;
    endfunction

    function void abort(int s, int due);
      tcp_state_e st;
      st = current(s);
      if (st == TCP_CLOSED) return;
      go_closed(s);
      push_kill(s, due, 0);
      if (st == TCP_TIME_WAIT) begin
        push_evt(s, EVT_CLOSED, due, 0);
        return;
      end
      if (st != TCP_SYN_SENT) begin
        owe(s, 0);
        sess[s].rst_answer = 0;
      end
      push_evt(s, EVT_RESET, due, 0);
    endfunction

    function void close(int s, int due);
      tcp_state_e st;
      st = current(s);
      if (st == TCP_SYN_SENT) begin
        go_closed(s);
        push_evt(s, EVT_CLOSED, due, 0);
        push_kill(s, due, 0);
      end else if (st == TCP_ESTABLISHED || st == TCP_CLOSE_WAIT) begin
        sess[s].close_pending = 1;
      end
    endfunction

    // Send port
    function void note(tx_note_t n, logic spec_commit, int now);
      int        s;
      sess_model m;
      if (!n.valid || n.aborted) return;
      if (n.cls == CLS_SPEC && !spec_commit) return;
      s = int'(n.session);
      m = sess[s];
      if (m.note_cycle != now) begin
        m.nxt_before = m.nxt;
        m.fin_before = m.fin_sent;
        m.note_cycle = now;
      end
      if (n.cls == CLS_DATA || n.cls == CLS_SPEC) begin
        if (m.owe_probe) count_probe_at_data++;
        m.nxt = n.seq + seq_t'(n.len);
      end

      // Only the first SYN and the first FIN take a sequence number
      if (n.cls == CLS_CTRL && n.kind == CTL_SYN && !m.syn_sent) m.nxt = n.seq + 1;
      if (n.cls == CLS_CTRL && n.kind == CTL_FIN && !m.fin_sent) m.nxt = n.seq + 1;
      if (n.cls == CLS_CTRL && n.kind == CTL_SYN) m.syn_sent = 1;
      if (n.cls == CLS_CTRL && n.kind == CTL_FIN) begin
        if (m.owe_probe) count_probe_at_fin++;
        m.fin_sent = 1;
      end
      if (!(n.cls == CLS_CTRL &&
            (n.kind == CTL_SYN || n.kind == CTL_RST || n.kind == CTL_RST_ANSWER))) begin
        if (!m.ack_sent_valid || seq_before(m.ack_sent, n.ack)) begin
          m.ack_sent       = n.ack;
          m.ack_sent_valid = 1;
        end
      end
      // A control frame answers what was owed when it was taken
      if (n.cls == CLS_CTRL && m.again[kind_index(n.kind)]) count_kept++;
      if (n.cls == CLS_CTRL) begin
        case (n.kind)
          CTL_RST, CTL_RST_ANSWER: if (!m.again[0]) m.owe_rst = 0;
          CTL_SYN:   if (!m.again[1]) m.owe_syn = 0;
          CTL_FIN:   if (!m.again[2]) m.owe_fin = 0;
          CTL_PROBE: if (!m.again[3]) m.owe_probe = 0;
          default:   if (!m.again[4]) m.owe_ack = 0;
        endcase
      end

      // Withdraw a probe once anything is outstanding
      if (m.nxt != m.una) m.owe_probe = 0;
    endfunction

    // A take starts a new count of raises, with a raise of its own cycle counted after it
    function void take(tx_take_t t);
      int k;
      if (!t.valid || t.cls != CLS_CTRL) return;
      k = kind_index(t.kind);
      sess[int'(t.session)].again[k] = sess[int'(t.session)].raised[k];
    endfunction

    // Requests as the scheduler must see them
    function logic data_request(int s, logic valid, len_t len);
      sess_model m;
      seq_t      room;
      m    = sess[s];
      room = m.una + m.wnd - m.nxt;
      return (m.state == TCP_ESTABLISHED || m.state == TCP_CLOSE_WAIT) && !m.fin_sent && valid &&
          !room[31] && room >= seq_t'(len);
    endfunction

    // A FIN resend waits while a retransmission of the session is pending or under way
    function logic control_request(int s, logic busy, logic open_packet, logic rtx_busy,
                                   output ctl_kind_e kind);
      sess_model m;
      logic      sync;
      logic      fin_now;
      m = sess[s];
      sync = m.state != TCP_CLOSED && m.state != TCP_SYN_SENT;
      fin_now = m.close_pending && (m.state == TCP_ESTABLISHED || m.state == TCP_CLOSE_WAIT) &&
          !m.fin_sent && m.nxt == m.tail && !busy && !open_packet;
      kind = CTL_ACK;
      if (m.owe_rst) kind = CTL_RST;
      else if (m.state == TCP_SYN_SENT && m.owe_syn) kind = CTL_SYN;
      else if (fin_now || (fin_unacked(s) && m.owe_fin && !rtx_busy)) kind = CTL_FIN;
      else if ((current(s) == TCP_ESTABLISHED || current(s) == TCP_CLOSE_WAIT) && m.owe_probe &&
               m.una == m.nxt)
        kind = CTL_PROBE;
      else if (sync && (!m.ack_sent_valid || m.ack_sent != m.rcv || m.owe_ack)) kind = CTL_ACK;
      else return 0;
      return 1;
    endfunction
  endclass

  // Frame granted by the scheduler, noted at its commit point
  typedef struct {
    logic     valid;
    int       due;
    tx_note_t note;
  } flight_t;

  // Stand-in for the record ring, the host and the scheduler
  class environment;
    tcp_model        model;
    int              num_sessions;
    len_t            unsent        [NS] [$];
    flight_t         flight        [NS];
    int              settle_until  [NS];
    int              packet_end    [NS];
    len_t            packet_len    [NS];
    logic            packet_drop   [NS];
    int              spec_end      [NS];
    len_t            spec_len      [NS];
    seq_t            spec_ack      [NS];
    logic            spec_drop     [NS];
    logic     [15:0] peer_raw_wnd  [NS];
    session_t        hint_session;
    logic            hdr_valid;
    int              hdr_cycle;
    rx_event_t       hdr;
    int              settle_cycles;
    int              count_notes;
    int              count_grants;
    int              count_opens;
    int              count_late;
    int              count_wait_dropped;
    int              now;
    int              mask_until    [NS];
    int              rtx_busy_until[NS];
    int              back_done_at  [NS];

    function new(tcp_model model, int num_sessions);
      this.model        = model;
      this.num_sessions = num_sessions;
      hint_session      = '0;
      hdr_valid         = 0;
      hdr_cycle         = 0;
      hdr               = '0;
      settle_cycles     = 4 * num_sessions + 16;
      for (int s = 0; s < NS; s++) begin
        flight[s]       = '{valid: 0, due: 0, note: '0};
        settle_until[s] = 0;
        mask_until[s]   = 0;
        rtx_busy_until[s] = -1;
        back_done_at[s] = -1;
        packet_end[s]   = -1;
        spec_end[s]     = -1;
        packet_drop[s]  = 0;
        spec_drop[s]    = 0;
        peer_raw_wnd[s] = 16'hffff;
      end
    endfunction

    function logic settled(int s);
      return now >= settle_until[s];
    endfunction

    function void settle(int s);
      settle_until[s] = now + settle_cycles;
    endfunction
  endclass

  // Driver, monitor and directed cases around the reference
  class testbench;
    virtual tcp_state_if vif;
    int cycle_count;

    function void fail(string msg);
      $display("TEST FAILED: cycle %0d: %s", cycle_count, msg);
      $fatal(1, msg);
    endfunction

    tcp_model            model;
    environment          env;

    // A directed test that sets this applies expiries and commands to the reference itself
    logic                hold_work = 1'b0;

    // Header and write timing of receive events
    logic                hdr_pending;
    int                  hdr_cycle;
    int                  late_at          [int];
    int                  write_at         [int];

    // Inputs held for the current cycle
    logic       [NS-1:0] cur_unsent_valid;
    len_t                cur_unsent_len   [NS];
    logic       [NS-1:0] cur_spec_busy;
    logic       [NS-1:0] cur_ing_open;
    logic       [NS-1:0] cur_rtx_busy;

    function void refresh_unsent();
      for (int s = 0; s < NS; s++) begin
        cur_unsent_valid[s] = env.unsent[s].size() != 0;
        cur_unsent_len[s]   = env.unsent[s].size() != 0 ? env.unsent[s][0] : '0;
      end
    endfunction

    // Compare the unit with the reference
    function void check_outputs();
      int now = cycle_count;

      if (vif.verdict.valid) begin
        if (model.verdictq.size() == 0) fail("unexpected verdict");
        if (model.verdictq[0].due != now) fail("verdict at the wrong cycle");
        if (vif.verdict.good !== model.verdictq[0].good)
          fail($sformatf("verdict good %0b, expected %0b", vif.verdict.good, model.verdictq[0].good
               ));
        void'(model.verdictq.pop_front());
      end
      if (model.verdictq.size() != 0 && model.verdictq[0].due <= now) fail("verdict missing");

      if (vif.evt.valid) begin
        int s = int'(vif.evt.session);
        if (model.evq[s].size() == 0)
          fail($sformatf("unexpected event %s on %0d", vif.evt.code.name(), s));
        if (model.evq[s][0].code != vif.evt.code)
          fail($sformatf(
               "event %s on %0d, expected %s", vif.evt.code.name(), s, model.evq[s][0].code.name()
               ));
        if (model.evq[s][0].exact && model.evq[s][0].due != now) fail("event at the wrong cycle");
        void'(model.evq[s].pop_front());
      end
      if (vif.kill.valid) begin
        int s = int'(vif.kill.session);
        if (model.killq[s].size() == 0) fail($sformatf("unexpected kill on %0d", s));
        if (model.killq[s][0].exact && model.killq[s][0].due != now)
          fail("kill at the wrong cycle");
        void'(model.killq[s].pop_front());
      end
      if (vif.ack_note.valid) begin
        int s = int'(vif.ack_note.session);
        if (model.ackq[s].size() == 0) fail($sformatf("unexpected ACK note on %0d", s));
        if (model.ackq[s][0].due != now) fail("ACK note at the wrong cycle");
        if (vif.ack_note.advanced !== model.ackq[s][0].advanced || vif.ack_note.dup3 !== model.ackq[s][0].dup3)
          fail($sformatf(
               "ACK note on %0d adv %0b dup3 %0b, expected %0b %0b",
               s,
               vif.ack_note.advanced,
               vif.ack_note.dup3,
               model.ackq[s][0].advanced,
               model.ackq[s][0].dup3
               ));
        void'(model.ackq[s].pop_front());
      end

      for (int s = 0; s < env.num_sessions; s++) begin
        if (model.evq[s].size() != 0 && model.evq[s][0].due < now) fail("event missing");
        if (model.killq[s].size() != 0 && model.killq[s][0].due < now) fail("kill missing");
        if (model.ackq[s].size() != 0 && model.ackq[s][0].due < now)
          fail($sformatf(
               "ACK note missing on %0d (adv %0b dup3 %0b)",
               s,
               model.ackq[s][0].advanced,
               model.ackq[s][0].dup3
               ));
        check_requests(s);
        if (env.settled(s)) check_session(s);
      end
    endfunction

    // Checked in every cycle, also while the session is not compared in full
    function void check_requests(int s);
      if (!vif.ctl_req[s]) return;
      if (vif.ctl_kind[s] == CTL_PROBE && vif.status[s].snd_nxt != vif.status[s].snd_una)
        fail($sformatf("session %0d probe requested with snd_nxt %h beyond snd_una %h", s,
                       vif.status[s].snd_nxt, vif.status[s].snd_una));
      if (!model.sess[s].fin_sent) return;
      if (vif.ctl_kind[s] == CTL_PROBE)
        fail($sformatf("session %0d probe requested after its FIN was sent", s));
      if (vif.ctl_kind[s] == CTL_FIN && vif.rtx_busy[s])
        fail($sformatf("session %0d FIN resend requested while rtx_busy is set", s));
    endfunction

    function void check_session(int s);
      sess_model        m = model.sess[s];
      ctl_kind_e        kind;
      logic             req;
      logic      [15:0] mss;
      string            where;
      where = $sformatf("session %0d", s);
      if (vif.status[s].state != model.current(s))
        fail($sformatf(
             "%s state %s, expected %s", where, vif.status[s].state.name(), model.current(s).name()
             ));
      if (m.state == TCP_CLOSED) begin
        req = model.control_request(s, vif.spec_busy[s], vif.ing_open[s], vif.rtx_busy[s], kind);
        if (vif.ctl_req[s] !== req) fail($sformatf("%s closed ctl_req %0b", where, vif.ctl_req[s]));
        if (vif.data_req[s]) fail($sformatf("%s data_req while closed", where));
        return;
      end
      if (vif.status[s].close_pending !== m.close_pending) fail({where, " close_pending"});
      if (vif.wnd_refused[s] !== m.wnd_refused)
        fail($sformatf("%s window refusal %0b, expected %0b", where, vif.wnd_refused[s],
                       m.wnd_refused));
      if (vif.status[s].snd_una !== m.una)
        fail($sformatf("%s snd_una %h, expected %h", where, vif.status[s].snd_una, m.una));
      if (vif.status[s].snd_nxt !== m.nxt)
        fail($sformatf("%s snd_nxt %h, expected %h", where, vif.status[s].snd_nxt, m.nxt));
      if (vif.status[s].commit_tail !== m.tail) fail({where, " commit tail"});
      if (m.state != TCP_SYN_SENT) begin
        if (vif.status[s].rcv_nxt !== m.rcv)
          fail($sformatf("%s rcv_nxt %h, expected %h", where, vif.status[s].rcv_nxt, m.rcv));
        if (vif.status[s].snd_wnd !== m.wnd)
          fail($sformatf("%s snd_wnd %h, expected %h", where, vif.status[s].snd_wnd, m.wnd));
        if (vif.status[s].peer_wscale !== m.peer_shift) fail({where, " peer window scale"});
        mss = m.peer_mss < vif.sess_cfg[s].mss ? m.peer_mss : vif.sess_cfg[s].mss;
        if (vif.status[s].eff_mss !== mss) fail({where, " effective MSS"});
      end
      req = model.data_request(s, vif.unsent_valid[s], vif.unsent_len[s]);
      if (vif.data_req[s] !== req)
        fail($sformatf("%s data_req %0b, expected %0b", where, vif.data_req[s], req));
      req = model.control_request(s, vif.spec_busy[s], vif.ing_open[s], vif.rtx_busy[s], kind);
      if (vif.rtx_busy[s] && model.fin_unacked(s) && m.owe_fin) model.count_fin_held++;
      if (vif.ctl_req[s] !== req)
        fail($sformatf("%s ctl_req %0b (%s), expected %0b (%s)", where, vif.ctl_req[s],
                       vif.ctl_kind[s].name(), req, kind.name()));
      if (req && vif.ctl_kind[s] != kind)
        fail($sformatf("%s ctl_kind %s, expected %s", where, vif.ctl_kind[s].name(), kind.name()));
    endfunction

    // Print one cycle of inputs
    function void trace(cycle_in_t in);
      if (in.rx_valid)
        $display(
            "%0d rx s%0d flags %b seq %h ack %h wnd %0d len %0d ok %b%b%b%b",
            cycle_count,
            in.rx.session,
            in.rx.flags,
            in.rx.seq,
            in.rx.ack,
            in.rx.wnd,
            in.rx.payload_len,
            in.rx.frame_ok,
            in.rx.ip_ok,
            in.rx.tcp_ok,
            in.rx.egress_ok
        );
      if (in.hdr_valid)
        $display("%0d hdr s%0d seq %h ack %h", cycle_count, in.hdr.session, in.hdr.seq, in.hdr.ack);
      if (in.note.valid)
        $display(
            "%0d note s%0d %s %s seq %h len %0d ack %h ab %b",
            cycle_count,
            in.note.session,
            in.note.cls.name(),
            in.note.kind.name(),
            in.note.seq,
            in.note.len,
            in.note.ack,
            in.note.aborted
        );
      if (in.cmd.valid) $display("%0d cmd s%0d %s", cycle_count, in.cmd.session, in.cmd.op.name());
      if (in.tmr.valid)
        $display("%0d tmr s%0d %s", cycle_count, in.tmr.session, in.tmr.kind.name());
      if (in.refusal.valid) $display("%0d refusal s%0d", cycle_count, in.refusal.session);
      if (in.back_done != '0) $display("%0d back_done %h", cycle_count, in.back_done);
      if (in.ord_commit.valid)
        $display(
            "%0d commit s%0d seq %h len %0d",
            cycle_count,
            in.ord_commit.session,
            in.ord_commit.seq,
            in.ord_commit.len
        );
      if (in.spec_commit.valid)
        $display(
            "%0d spec commit s%0d seq %h len %0d",
            cycle_count,
            in.spec_commit.session,
            in.spec_commit.seq,
            in.spec_commit.len
        );
    endfunction

    // Apply one cycle of inputs to the reference and drive them
    function void apply(ref cycle_in_t in);
      int   now = cycle_count;
      logic fin_was_unacked = 0;
      for (int s = 0; s < NS; s++) begin
        model.sess[s].raised      = model.sess[s].raised_next;
        model.sess[s].raised_next = '0;
      end

      if (verbose) trace(in);
      if (in.rx_valid) fin_was_unacked = model.fin_unacked(int'(in.rx.session));
      if (in.rx_valid) begin
        int   s = int'(in.rx.session);
        logic fresh;

        // Fresh when the header was checked in the cycle before, undisturbed
        fresh = hdr_pending && hdr_cycle <= now - 1 && !late_at.exists(now - 1) &&
            !(write_at.exists(now - 1) && write_at[now-1] == s);
        if (late_at.exists(now - 1) && late_at[now-1] == s)
          fail("event right behind a late event of the same session");
        if (fresh) write_at[now] = s;
        else begin
          late_at[now]      = s;
          write_at[now+1]   = s;
          env.count_late++;
          if (env.settle_until[s] < now + 2) env.settle_until[s] = now + 2;
        end
        hdr_pending = 0;
        model.rx(in.rx, vif.cfg.rcv_wnd, vif.cfg.rcv_wscale, now, fresh);
        if (!fresh) model.sess[s].raised_next = model.sess[s].raised;
      end
      // A go-back end reads the state after an event of its cycle and before a note of it
      for (int s = 0; s < NS; s++) begin
        if (in.back_done[s]) begin
          if (in.note.valid && int'(in.note.session) == s && in.note.cls == CLS_CTRL &&
              in.note.kind == CTL_FIN)
            model.count_beside_fin_note++;
          if (in.rx_valid && int'(in.rx.session) == s && fin_was_unacked && !model.fin_unacked(s))
            model.count_beside_fin_ack++;
          model.go_back_done(s);
        end
      end

      if (in.hdr_valid) begin
        if (hdr_pending) fail("second header before its event");
        hdr_pending = 1;
        hdr_cycle   = now;
      end
      if (in.take.valid) model.take(in.take);
      if (in.note.valid) begin
        env.mask_until[in.note.session] = now + 2;
        model.note(in.note, in.spec_commit.valid && in.spec_commit.session == in.note.session, now);
        if (in.note.cls == CLS_DATA && !in.note.aborted)
          void'(env.unsent[in.note.session].pop_front());
        if (in.note.cls == CLS_CTRL && in.note.kind == CTL_FIN) env.settle(int'(in.note.session));
        env.count_notes++;
      end
      if (in.ord_commit.valid) begin
        model.sess[in.ord_commit.session].tail = in.ord_commit.seq + seq_t'(in.ord_commit.len);
        env.unsent[in.ord_commit.session].push_back(in.ord_commit.len);
      end
      if (in.spec_commit.valid)
        model.sess[in.spec_commit.session].tail = in.spec_commit.seq + seq_t'(in.spec_commit.len);
      // A TIME_WAIT expiry in the write cycle of a repeated FIN or the cycle after is dropped
      if (in.tmr.valid && in.tmr.kind == TMR_TIME_WAIT &&
          model.sess[in.tmr.session].wait_restart_at >= now - 1 &&
          model.sess[in.tmr.session].wait_restart_at <= now) begin
        env.count_wait_dropped++;
      end else if (in.tmr.valid && !hold_work) begin
        model.timer(int'(in.tmr.session), in.tmr.kind, now + env.settle_cycles, cur_unsent_valid[in.tmr.session],
                    cur_unsent_len[in.tmr.session]);
        env.settle(int'(in.tmr.session));
      end
      if (in.refusal.valid) model.window_refused(int'(in.refusal.session), now);
      if (in.cmd.valid && !(hold_work && in.cmd.op != CMD_OPEN)) begin
        int s = int'(in.cmd.session);
        case (in.cmd.op)
          CMD_OPEN: begin
            model.open(s, vif.sess_cfg[s].iss);
            env.unsent[s].delete();
            env.count_opens++;
          end
          CMD_CLOSE: begin
            model.close(s, now + env.settle_cycles);
            env.settle(s);
          end
          default: begin
            model.abort(s, now + env.settle_cycles);
            env.settle(s);
          end
        endcase
      end
      if (in.hint.valid) env.hint_session = in.hint.session;

      vif.cmd          = in.cmd;
      vif.rx_hint      = in.hint;
      vif.rx_hdr_valid = in.hdr_valid;
      vif.rx_hdr       = in.hdr;
      vif.rx_evt_valid = in.rx_valid;
      vif.rx_evt       = in.rx;
      vif.ord_commit   = in.ord_commit;
      vif.spec_commit  = in.spec_commit;
      vif.tx_note      = in.note;
      vif.tx_take      = in.take;
      vif.tmr_evt      = in.tmr;
      vif.wnd_refusal  = in.refusal;
      vif.back_done    = in.back_done;
    endfunction

    // One clock cycle: check, apply, drive
    task step(cycle_in_t in);
      @(negedge vif.clk);
      cycle_count++;
      env.now = cycle_count;
      if (cycle_count > WATCHDOG_CYCLES) fail("watchdog");
      check_outputs();
      apply(in);
      refresh_unsent();
      vif.unsent_valid = cur_unsent_valid;
      vif.unsent_len   = cur_unsent_len;
      vif.spec_busy    = cur_spec_busy;
      vif.ing_open     = cur_ing_open;
      vif.rtx_busy     = cur_rtx_busy;
      #1;
    endtask

    function cycle_in_t idle_in();
      cycle_in_t in;
      in.cmd         = '0;
      in.hint        = '0;
      in.hdr_valid   = 0;
      in.hdr         = '0;
      in.rx_valid    = 0;
      in.rx          = '0;
      in.ord_commit  = '0;
      in.spec_commit = '0;
      in.note        = '0;
      in.take        = '0;
      in.tmr         = '0;
      in.refusal     = '0;
      in.back_done   = '0;
      return in;
    endfunction

    task idle(int cycles);
      repeat (cycles) step(idle_in());
    endtask

    // Segment from the peer, good unless changed
    function rx_event_t segment(int s, tcp_flags_t flags, seq_t seq, seq_t ack, logic [15:0] wnd,
                                int len);
      rx_event_t e;
      e             = '0;
      e.session     = session_t'(s);
      e.frame_ok    = 1;
      e.ip_ok       = 1;
      e.tcp_ok      = 1;
      e.egress_ok   = 1;
      e.has_payload = len != 0;
      e.flags       = flags;
      e.seq         = seq;
      e.ack         = ack;
      e.wnd         = wnd;
      e.payload_len = len_t'(len);
      return e;
    endfunction

    function tcp_flags_t flags_of(logic ack, logic syn, logic fin, logic rst);
      tcp_flags_t f;
      f     = '0;
      f.ack = ack;
      f.syn = syn;
      f.fin = fin;
      f.rst = rst;
      return f;
    endfunction

    // Present a receive event, with its hint a cycle ahead when needed
    // Header copy, with verdict bits that must not matter yet
    function rx_event_t header_of(rx_event_t e);
      rx_event_t h = e;
      h.frame_ok  = $urandom_range(0, 1);
      h.ip_ok     = $urandom_range(0, 1);
      h.tcp_ok    = $urandom_range(0, 1);
      h.egress_ok = $urandom_range(0, 1);
      return h;
    endfunction

    // Present a receive event with its header the given number of cycles ahead
    task send_rx_ahead(rx_event_t e, int ahead, logic back_done = 0);
      cycle_in_t in;
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      step(in);
      if (ahead > 1) idle(ahead - 1);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      in.back_done[e.session] = back_done;
      step(in);
    endtask

    task send_rx(rx_event_t e);
      send_rx_ahead(e, 1);
    endtask

    // Present a receive event in the cycle its session's go-back ends
    task send_rx_beside_back_done(rx_event_t e);
      send_rx_ahead(e, 1, 1);
    endtask

    // Present a receive event without a header
    task send_rx_alone(rx_event_t e);
      cycle_in_t in;
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      step(in);
    endtask

    task send_cmd(int s, cmd_op_e op);
      cycle_in_t in = idle_in();
      in.cmd = '{valid: 1, op: op, session: session_t'(s)};
      step(in);
    endtask

    task send_timer(int s, tmr_kind_e kind);
      cycle_in_t in = idle_in();
      in.tmr = '{valid: 1, kind: kind, session: session_t'(s)};
      step(in);
    endtask

    task send_back_done(int s);
      cycle_in_t in = idle_in();
      in.back_done[s] = 1;
      step(in);
    endtask

    // Expire the timer and end the go-back it starts
    task go_back(int s);
      send_timer(s, TMR_RTO);
      idle(env.settle_cycles);
      send_back_done(s);
    endtask

    // Expire the timer and present the later inputs offset cycles on, beside it at offset 0
    task send_timer_then(int s, tmr_kind_e kind, cycle_in_t later, int offset);
      cycle_in_t in;
      for (int k = 0; k <= offset; k++) begin
        in = k == offset ? later : idle_in();
        if (k == 0) in.tmr = '{valid: 1, kind: kind, session: session_t'(s)};
        step(in);
      end
    endtask

    function tx_note_t make_note(int s, tx_class_e cls, ctl_kind_e kind, seq_t seq, len_t len,
                                 seq_t ack);
      tx_note_t n;
      n         = '0;
      n.valid   = 1;
      n.cls     = cls;
      n.kind    = kind;
      n.session = session_t'(s);
      n.seq     = seq;
      n.len     = len;
      n.ack     = ack;
      return n;
    endfunction

    function tx_take_t take_of(tx_note_t n);
      return '{valid: 1, cls: n.cls, kind: n.kind, session: n.session};
    endfunction

    // Note a frame taken earlier
    task send_taken_note(tx_note_t n, logic back_done = 0);
      cycle_in_t in = idle_in();
      in.note = n;
      in.back_done[n.session] = back_done;
      step(in);
    endtask

    // Take a frame, then note it in the next cycle
    task send_take(tx_note_t n);
      cycle_in_t in = idle_in();
      in.take = take_of(n);
      step(in);
    endtask

    task send_note(tx_note_t n);
      send_take(n);
      send_taken_note(n);
    endtask

    // Take a frame, then note it in the cycle its session's go-back ends
    task send_note_beside_back_done(tx_note_t n);
      send_take(n);
      send_taken_note(n, 1);
    endtask

    // Raise a taken frame's kind again before its note, and expect exactly one more frame of
    // that kind owed. A FIN is raised by the end of a go-back, other kinds by the expiry.
    task expect_again_after_take(int s, tx_note_t n, tmr_kind_e expiry, string what);
      send_take(n);
      if (n.kind == CTL_FIN) go_back(s);
      else send_timer(s, expiry);
      idle(env.settle_cycles);
      send_taken_note(n);
      idle(1);
      send_owed(s, n.kind, {"second ", what, " owed"}, {"second ", what, " sent"});
    endtask

    // Send what the unit asks for, as the scheduler would
    task serve(int s);
      sess_model m = model.sess[s];
      if (vif.data_req[s]) begin
        send_note(
            make_note(
            s, CLS_DATA, CTL_ACK, vif.status[s].snd_nxt, cur_unsent_len[s], vif.status[s].rcv_nxt));
      end else if (vif.ctl_req[s]) begin
        case (vif.ctl_kind[s])
          CTL_SYN: send_note(make_note(s, CLS_CTRL, CTL_SYN, vif.status[s].snd_una, '0, '0));
          CTL_FIN:
          send_note(make_note(
                    s, CLS_CTRL, CTL_FIN, vif.status[s].commit_tail, '0, vif.status[s].rcv_nxt));
          CTL_RST:
          if (vif.rst_answer[s])
            send_note(make_note(s, CLS_CTRL, CTL_RST_ANSWER, vif.rst_seq[s], '0, '0));
          else send_note(make_note(s, CLS_CTRL, CTL_RST, vif.status[s].snd_nxt, '0, '0));
          CTL_PROBE:
          send_note(make_note(
                    s, CLS_CTRL, CTL_PROBE, vif.status[s].snd_una - 1, '0, vif.status[s].rcv_nxt));
          default:
          send_note(make_note(s, CLS_CTRL, CTL_ACK, vif.status[s].snd_nxt, '0, vif.status[s].rcv_nxt
                    ));
        endcase
      end
    endtask

    task commit(int s, int len);
      cycle_in_t in = idle_in();
      cur_ing_open[s] = 0;
      in.ord_commit = '{
          valid: 1,
          session: session_t'(s),
          seq: model.sess[s].tail,
          len: len_t'(len),
          sum: '0
      };
      step(in);
    endtask

    task expect_true(logic cond, string what);
      if (!cond) fail(what);
    endtask

    function logic requested(int s, ctl_kind_e kind);
      return vif.ctl_req[s] && vif.ctl_kind[s] == kind;
    endfunction

    // Send the owed frame of a kind, and expect nothing owed after it
    task send_owed(int s, ctl_kind_e kind, string owed, string sent);
      expect_true(requested(s, kind), owed);
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], sent);
    endtask

    // Expect no control request in any of the next cycles
    task expect_quiet(int s, int cycles, string what);
      for (int i = 0; i < cycles; i++) begin
        idle(1);
        expect_true(!vif.ctl_req[s], $sformatf("%s, cycle %0d", what, i + 1));
      end
    endtask

    // Expect no request of one kind in any of the next cycles
    task expect_withheld(int s, ctl_kind_e kind, int cycles, string what);
      for (int i = 0; i < cycles; i++) begin
        idle(1);
        expect_true(!requested(s, kind), $sformatf("%s, cycle %0d", what, i + 1));
      end
    endtask

    // Bring a session to ESTABLISHED
    task establish(int s, seq_t peer_isn, logic [15:0] wnd, logic scale, logic [3:0] shift);
      rx_event_t e;
      send_cmd(s, CMD_OPEN);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_SYN, "SYN requested after OPEN");
      serve(s);
      idle(1);
      e              = segment(s, flags_of(1, 1, 0, 0), peer_isn, model.sess[s].nxt, wnd, 0);
      e.mss_valid    = 1;
      e.mss          = 16'd1400;
      e.wscale_valid = scale;
      e.wscale       = shift;
      send_rx(e);
      idle(1);
      expect_true(vif.status[s].state == TCP_ESTABLISHED, "established");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "nothing owed after the handshake ACK");
    endtask

    // Send data and then the FIN, which leaves the session in FIN_WAIT_1
    task close_after_data(int s, seq_t peer_isn, int len);
      establish(s, peer_isn, 16'd8000, 0, 0);
      commit(s, len);
      serve(s);
      idle(1);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      expect_true(requested(s, CTL_FIN), "first FIN owed");
      serve(s);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_FIN_WAIT_1 && !vif.ctl_req[s],
                  "FIN_WAIT_1, nothing owed");
    endtask

    // Bring a session to ESTABLISHED with its window refused and a probe owed
    task refuse_and_probe(int s, seq_t peer_isn, logic [15:0] wnd);
      establish(s, peer_isn, wnd, 0, 0);
      refuse_window(s);
      idle(1);
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(requested(s, CTL_PROBE), "probe owed after the refusal");
    endtask

    // Random stream
    function rx_event_t random_segment(int s);
      sess_model         m = model.sess[s];
      rx_event_t         e;
      tcp_flags_t        f;
      int                pick = $urandom_range(0, 99);
      seq_t              seq;
      seq_t              ack;
      int                len;
      logic       [15:0] wnd;
      tcp_state_e        st = model.current(s);

      wnd = env.peer_raw_wnd[s];
      if (st == TCP_SYN_SENT) begin
        seq_t isn;
        case ($urandom_range(
            0, 3
        ))
          0: isn = 32'h9000_0000;
          1: isn = 32'hffff_ffff - $urandom_range(0, 3000);
          default: isn = $urandom;
        endcase
        ack = m.nxt;
        if (pick < 10) ack = m.nxt + 1;
        wnd = 16'($urandom_range(0, 65535));
        if (pick < 70) begin
          e                   = segment(s, flags_of(1, 1, 0, 0), isn, ack, wnd, 0);
          e.mss_valid         = $urandom_range(0, 3) != 0;
          e.mss               = 16'($urandom_range(200, 9000));
          e.wscale_valid      = $urandom_range(0, 1);
          e.wscale            = 4'($urandom_range(0, 15));
          env.peer_raw_wnd[s] = wnd;
        end else if (pick < 80) begin
          e = segment(s, flags_of(1, 0, 0, 1), isn, ack, wnd, 0);
        end else begin
          e = segment(s, flags_of(1, 0, 0, 0), isn, ack, wnd, 0);
        end
        return e;
      end

      // Sequence number: mostly in order
      seq = m.rcv;
      case ($urandom_range(
          0, 19
      ))
        0: seq = m.rcv + $urandom_range(1, 3000);
        1: seq = m.rcv - $urandom_range(1, 3000);
        2: seq = m.rcv + $urandom;
        default: ;
      endcase

      // Acknowledgment: mostly inside what was sent
      ack = m.una + seq_t'($urandom_range(0, 32'(m.nxt - m.una)));
      case ($urandom_range(
          0, 19
      ))
        0: ack = m.nxt + $urandom_range(1, 2000);
        1: ack = m.una - $urandom_range(1, 2000);
        2: ack = m.una;
        default: ;
      endcase

      len = 0;
      if ($urandom_range(0, 1)) len = $urandom_range(1, 1460);
      if ($urandom_range(0, 9) == 0) begin
        wnd = 16'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 65535));
        env.peer_raw_wnd[s] = wnd;
      end

      f = flags_of(1, 0, 0, 0);
      if (pick < 3) f = flags_of($urandom_range(0, 1), 0, 0, 1);
      else if (pick < 5) f = flags_of(1, 1, 0, 0);
      else if (pick < 9) f = flags_of(1, 0, 1, 0);
      else if (pick < 10) f = flags_of(0, 0, 0, 0);
      else if (pick < 22) begin
        // Duplicate ACK shape
        ack = m.una;
        len = 0;
      end
      if (pick < 3) begin
        len = 0;
        case ($urandom_range(
            0, 2
        ))
          0: seq = m.rcv;
          1: seq = m.rcv + $urandom_range(1, 100);
          default: seq = m.rcv + 32'h4000_0000;
        endcase
      end
      e = segment(s, f, seq, ack, wnd, len);
      if ($urandom_range(0, 19) == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: e.frame_ok = 0;
          1: e.ip_ok = 0;
          2: e.tcp_ok = 0;
          default: e.egress_ok = 0;
        endcase
      end
      return e;
    endfunction

    task random_run(int cycles);
      int n = env.num_sessions;
      int last = 0;
      $display("random: %0d sessions, %0d cycles", n, cycles);
      for (int c = 0; c < cycles; c++) begin
        cycle_in_t in = idle_in();
        int s;
        int now = cycle_count + 1;

        // Receive event for the pending header
        if (env.hdr_valid && env.hdr_cycle < now && !(late_at.exists(now - 1) &&
            late_at[now-1] == int'(env.hdr.session)) && $urandom_range(0, 99) < 40) begin
          in.rx_valid   = 1;
          in.rx         = env.hdr;
          env.hdr_valid = 0;
        end

        // Next header, sometimes in the cycle of the previous event, or an event without one
        if (!env.hdr_valid && $urandom_range(0, 99) < 30) begin
          last = $urandom_range(0, 2) == 0 ? last : $urandom_range(0, n - 1);
          s = last;
          if (env.settled(s) && model.sess[s].state != TCP_CLOSED &&
              !(in.rx_valid && int'(in.rx.session) == s && $urandom_range(0, 3) != 0)) begin
            rx_event_t e = random_segment(s);
            if (!in.rx_valid && $urandom_range(0, 9) == 0) begin
              if (!(late_at.exists(now - 1) && late_at[now-1] == s)) begin
                in.rx_valid = 1;
                in.rx       = e;
              end
            end else begin
              env.hdr_valid = 1;
              env.hdr_cycle = now;
              env.hdr       = e;
              in.hdr_valid  = 1;
              in.hdr        = header_of(e);
            end
          end
        end

        // Commit points and notes
        for (int k = 0; k < n; k++) begin
          if (env.packet_end[k] == now) begin
            env.packet_end[k] = -1;
            cur_ing_open[k]   = 0;
            if (!env.packet_drop[k] && !in.ord_commit.valid) begin
              in.ord_commit = '{
                  valid: 1,
                  session: session_t'(k),
                  seq: model.sess[k].tail,
                  len: env.packet_len[k],
                  sum: '0
              };
            end else if (!env.packet_drop[k]) begin
              env.packet_end[k] = now + 1;
              cur_ing_open[k]   = 1;
            end
          end
        end
        for (int k = 0; k < n; k++) begin
          if (env.spec_end[k] == now && !in.note.valid) begin
            env.spec_end[k] = -1;
            cur_spec_busy[k] = 0;
            env.flight[k].valid = 0;
            in.note = make_note(k, CLS_SPEC, CTL_ACK, model.sess[k].nxt, env.spec_len[k],
                                env.spec_ack[k]);
            in.note.aborted = env.spec_drop[k];
            if (!env.spec_drop[k]) begin
              in.spec_commit = '{
                  valid: 1,
                  session: session_t'(k),
                  seq: model.sess[k].tail,
                  len: env.spec_len[k],
                  sum: '0
              };
            end
          end else if (env.spec_end[k] == now) begin
            env.spec_end[k] = now + 1;
          end
        end
        if (!in.note.valid) begin
          for (int k = 0; k < n; k++) begin
            if (!in.note.valid && env.flight[k].valid && env.flight[k].due <= now &&
                env.spec_end[k] < 0 && env.settled(
                    k
                ) && !(in.rx_valid && $urandom_range(
                    0, 1
                ))) begin
              in.note = env.flight[k].note;
              if (in.note.cls == CLS_DATA) in.note.len = cur_unsent_len[k];
              env.flight[k].valid = 0;
            end
          end
        end

        // Grant one request
        s = $urandom_range(0, n - 1);
        // A session stays masked until its last note is visible
        if (env.settled(
                s
            ) && !env.flight[s].valid && env.spec_end[s] < 0 && env.mask_until[s] < now &&
                !(in.note.valid && int'(in.note.session) == s) && $urandom_range(
                0, 99
            ) < 50) begin
          sess_model m = model.sess[s];
          tx_note_t note;
          logic ok = 1;
          if (vif.data_req[s])
            note = make_note(
                s,
                CLS_DATA,
                CTL_ACK,
                vif.status[s].snd_nxt,
                cur_unsent_len[s],
                vif.status[s].rcv_nxt
            );
          else if (vif.ctl_req[s]) begin
            case (vif.ctl_kind[s])
              CTL_SYN: note = make_note(s, CLS_CTRL, CTL_SYN, vif.status[s].snd_una, '0, '0);
              CTL_FIN:
              note = make_note(s, CLS_CTRL, CTL_FIN, vif.status[s].commit_tail, '0,
                               vif.status[s].rcv_nxt);
              CTL_RST:
              if (vif.rst_answer[s])
                note = make_note(s, CLS_CTRL, CTL_RST_ANSWER, vif.rst_seq[s], '0, '0);
              else note = make_note(s, CLS_CTRL, CTL_RST, vif.status[s].snd_nxt, '0, '0);
              CTL_PROBE:
              note = make_note(s, CLS_CTRL, CTL_PROBE, vif.status[s].snd_una - 1, '0,
                               vif.status[s].rcv_nxt);
              default:
              note =
                  make_note(s, CLS_CTRL, CTL_ACK, vif.status[s].snd_nxt, '0, vif.status[s].rcv_nxt);
            endcase
          end else ok = 0;

          // Leave most probes waiting, so that a CLOSE or a segment can come in between
          if (!vif.data_req[s] && vif.ctl_kind[s] == CTL_PROBE && $urandom_range(0, 15) != 0)
            ok = 0;
          if (ok) begin
            env.flight[s] = '{valid: 1, due: now + $urandom_range(1, 8), note: note};
            in.take = take_of(note);
            env.count_grants++;
          end
        end

        // Host and timers on settled sessions
        s = $urandom_range(0, n - 1);
        if (env.settled(
                s
            ) && !in.cmd.valid && !(in.rx_valid && int'(in.rx.session) == s) &&
                !(env.hdr_valid && int'(env.hdr.session) == s) &&
                !(late_at.exists(now - 1) && late_at[now-1] == s) &&
                !(in.note.valid && int'(in.note.session) == s) && !env.flight[s].valid &&
                env.packet_end[s] < 0 && env.spec_end[s] < 0 &&
                !(in.ord_commit.valid && int'(in.ord_commit.session) == s) &&
                !(in.spec_commit.valid && int'(in.spec_commit.session) == s)) begin
          sess_model m = model.sess[s];
          int r = $urandom_range(0, 999);
          seq_t room = m.una + 32'd4096 - m.tail;
          logic probe_owed = vif.ctl_req[s] && vif.ctl_kind[s] == CTL_PROBE;
          if (m.state == TCP_CLOSED && cur_spec_busy[s] == 0 && r < 60) begin
            in.cmd = '{valid: 1, op: CMD_OPEN, session: session_t'(s)};
            env.peer_raw_wnd[s] = 16'hffff;
          end else if (r < 6 || (r < 30 && probe_owed)) begin
            in.cmd = '{valid: 1, op: CMD_CLOSE, session: session_t'(s)};
          end else if (r < 8) begin
            in.cmd = '{valid: 1, op: CMD_ABORT, session: session_t'(s)};
          end else if (r < 20) begin
            in.tmr = '{
                valid: 1,
                kind: tmr_kind_e'($urandom_range(0, 3)),
                session: session_t'(s)
            };
            if (in.tmr.kind == TMR_RETRY_LIMIT && $urandom_range(0, 3) != 0) in.tmr.kind = TMR_RTO;

            // Start a go-back with most expiries, and end most of them while their last resend is
            // still on the wire. Others end near the expiry, as one with nothing to resend does.
            if (in.tmr.kind == TMR_RTO && $urandom_range(0, 3) != 0 &&
                env.rtx_busy_until[s] < now + 100) begin
              env.rtx_busy_until[s] = now + $urandom_range(1, 100);
              if ($urandom_range(0, 4) != 0) begin
                env.back_done_at[s] = env.rtx_busy_until[s] - $urandom_range(0, 8);
                if (env.back_done_at[s] <= now) env.back_done_at[s] = now + 1;
              end
            end else if (in.tmr.kind == TMR_RTO && $urandom_range(0, 1) == 0) begin
              env.back_done_at[s] = now + $urandom_range(1, 8);
            end
          end else if (r < 40 && vif.wnd_refused[s]) begin
            in.tmr = '{valid: 1, kind: TMR_PROBE, session: session_t'(s)};
          end else if ((r < 200 || (r < 500 && probe_owed)) && m.state == TCP_ESTABLISHED &&
                       !m.close_pending && !m.fin_sent && room > 1460) begin
            env.packet_len[s]  = len_t'($urandom_range(1, 1460));
            env.packet_end[s]  = now + $urandom_range(1, 12);
            env.packet_drop[s] = 0;
            cur_ing_open[s]    = 1;
          end else if (r < 240 && m.state == TCP_ESTABLISHED && !m.close_pending && !m.fin_sent &&
                       m.nxt == m.tail && room > 256) begin
            seq_t avail = m.una + m.wnd - m.nxt;
            len_t len = len_t'($urandom_range(1, 256));
            if (!avail[31] && avail >= seq_t'(len)) begin
              env.spec_len[s] = len;
              env.spec_end[s] = now + $urandom_range(1, 20);
              env.spec_ack[s] = m.rcv;
              env.spec_drop[s] = $urandom_range(0, 7) == 0;
              cur_spec_busy[s] = 1;
              env.flight[s].valid = 0;
            end
          end
        end

        // Raise rtx_busy now and then on its own, as a fast retransmit or a late walk does
        if ($urandom_range(0, 199) == 0) begin
          s = $urandom_range(0, n - 1);
          if (env.rtx_busy_until[s] < now) env.rtx_busy_until[s] = now + $urandom_range(1, 60);
        end
        for (int k = 0; k < n; k++) cur_rtx_busy[k] = now < env.rtx_busy_until[k];

        // End go-backs, now and then on their own or beside an event or a FIN note
        for (int k = 0; k < n; k++) begin
          if (env.back_done_at[k] == now) begin
            in.back_done[k] = 1;
            env.back_done_at[k] = -1;
          end
        end
        if ($urandom_range(0, 149) == 0) in.back_done[$urandom_range(0, n - 1)] = 1;
        if (in.rx_valid && model.fin_unacked(int'(in.rx.session)) && $urandom_range(0, 3) == 0)
          in.back_done[in.rx.session] = 1;
        if (in.note.valid && in.note.cls == CLS_CTRL && in.note.kind == CTL_FIN &&
            $urandom_range(0, 2) == 0)
          in.back_done[in.note.session] = 1;

        // Refuse an ARM for the window now and then. The reference applies an expiry at once and
        // the unit some cycles later, so a refusal waits until its session is settled.
        if ($urandom_range(0, 63) == 0) begin
          s = $urandom_range(0, n - 1);
          if (env.settled(s) && !(in.tmr.valid && int'(in.tmr.session) == s) &&
              !(in.cmd.valid && int'(in.cmd.session) == s)) begin
            in.refusal = '{valid: 1, session: session_t'(s)};
          end
        end

        // A vif.kill drops the open packet and aborts the speculative frame
        step(in);
        if (vif.kill.valid) begin
          int k = int'(vif.kill.session);
          if (env.packet_end[k] >= 0) env.packet_drop[k] = 1;
          if (env.spec_end[k] >= 0) env.spec_drop[k] = 1;
        end
        for (int k = 0; k < n; k++) begin
          if (model.sess[k].state == TCP_CLOSED) begin
            if (env.packet_end[k] >= 0) env.packet_drop[k] = 1;
            if (env.spec_end[k] >= 0) env.spec_drop[k] = 1;
          end
        end
      end
    endtask

    // Let every pending request and frame finish, then compare once more
    task drain();
      cur_rtx_busy = '0;
      if (env.hdr_valid) begin
        cycle_in_t in = idle_in();
        in.rx_valid   = 1;
        in.rx         = env.hdr;
        env.hdr_valid = 0;
        step(in);
      end
      for (int k = 0; k < NS; k++) begin
        if (env.packet_end[k] >= 0) begin
          env.packet_end[k] = -1;
          cur_ing_open[k]   = 0;
        end
      end
      idle(env.settle_cycles + 4);
      for (int k = 0; k < env.num_sessions; k++) begin
        if (env.flight[k].valid) begin
          tx_note_t n = env.flight[k].note;
          if (n.cls == CLS_DATA) n.len = cur_unsent_len[k];
          env.flight[k].valid = 0;
          send_taken_note(n);
        end
        if (env.spec_end[k] >= 0) begin
          cycle_in_t in = idle_in();
          env.spec_end[k] = -1;
          cur_spec_busy[k] = 0;
          in.note = make_note(k, CLS_SPEC, CTL_ACK, model.sess[k].nxt, env.spec_len[k], '0);
          in.note.aborted = 1;
          step(in);
        end
      end
      idle(env.settle_cycles + 4);
      for (int k = 0; k < NS; k++) begin
        if (model.evq[k].size() != 0 || model.killq[k].size() != 0 || model.ackq[k].size() != 0)
          fail($sformatf("session %0d has expected outputs left over", k));
      end
      if (model.verdictq.size() != 0) fail("verdicts left over");
    endtask

    // Directed cases
    task test_wrap();
      int s = 1;
      $display("wrap: ISS and peer ISN a few bytes below 2^32");
      vif.sess_cfg[s].iss = 32'hffff_fff0;
      establish(s, 32'hffff_fffa, 16'd8000, 0, 0);
      for (int i = 0; i < 6; i++) begin
        commit(s, 7);
        serve(s);
        idle(1);
        send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 5
                ));
        idle(1);
        serve(s);
        idle(1);
      end
      expect_true(vif.status[s].snd_una == 32'hffff_fff0 + 1 + 42, "snd_una wrapped past zero");
      expect_true(vif.status[s].rcv_nxt == 32'hffff_fffa + 1 + 30, "rcv_nxt wrapped past zero");
      expect_true(!vif.ctl_req[s], "nothing owed after the wrap");
    endtask

    task test_rfc5961();
      int   s = 2;
      seq_t rcv;
      $display("rfc5961: reset outside, inside and on the window edge, SYN while synchronized");
      establish(s, 32'h1234_0000, 16'd8000, 1, 4'd2);
      rcv = model.sess[s].rcv;

      send_rx(segment(s, flags_of(0, 0, 0, 1), rcv + 32'h1000_0000, 0, 0, 0));
      idle(1);
      expect_true(!vif.ctl_req[s] && vif.status[s].state == TCP_ESTABLISHED,
                  "out-of-window RST ignored");

      send_rx(segment(s, flags_of(0, 0, 0, 1), rcv + 100, 0, 0, 0));
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "in-window RST challenged");
      expect_true(vif.status[s].state == TCP_ESTABLISHED, "in-window RST keeps the session");
      serve(s);
      idle(1);

      // Window end with scaling (8000 << 3)
      send_rx(segment(s, flags_of(0, 0, 0, 1), rcv + 32'd63999, 0, 0, 0));
      idle(1);
      expect_true(vif.ctl_req[s], "RST on the last window byte challenged");
      serve(s);
      send_rx(segment(s, flags_of(0, 0, 0, 1), rcv + 32'd64000, 0, 0, 0));
      idle(1);
      expect_true(!vif.ctl_req[s], "RST one past the window ignored");

      send_rx(segment(s, flags_of(1, 1, 0, 0), rcv - 5, model.sess[s].nxt, 16'd100, 0));
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "SYN challenged");
      expect_true(vif.status[s].snd_wnd == 32'd8000, "SYN does not move the window");
      serve(s);

      send_rx(segment(s, flags_of(0, 0, 0, 1), rcv, 0, 0, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_CLOSED, "exact RST closes");
      idle(4);
    endtask

    task test_probe();
      int s = 3;
      $display("probe: zero window, TMR_PROBE, answer with ack == snd_una opens the window");
      establish(s, 32'h0000_1000, 16'd0, 0, 0);
      commit(s, 300);
      idle(1);
      expect_true(!vif.data_req[s], "zero window holds the segment");
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_PROBE, "probe requested");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "probe satisfied");
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd200, 0));
      idle(1);
      expect_true(vif.status[s].snd_wnd == 32'd200 && !vif.data_req[s], "window 200 still short");
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd400, 0));
      idle(1);
      expect_true(vif.data_req[s], "window update reopens the session");
      expect_true(model.count_dup3 == 0, "window updates are not duplicate ACKs");
    endtask

    task test_dr4();
      int   s = 4;
      seq_t stale;
      $display("dr4: speculative frame carries an older ACK than rcv_nxt");
      establish(s, 32'h7000_0000, 16'd8000, 0, 0);
      stale = model.sess[s].rcv;
      send_rx(segment(s, flags_of(1, 0, 0, 0), stale, model.sess[s].una, 16'd8000, 80));
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "ACK owed for new data");
      begin
        cycle_in_t in = idle_in();
        in.spec_commit = '{
            valid: 1,
            session: session_t'(s),
            seq: model.sess[s].tail,
            len: 64,
            sum: '0
        };
        in.note = make_note(s, CLS_SPEC, CTL_ACK, model.sess[s].nxt, 64, stale);
        step(in);
      end
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK,
                  "pure ACK still owed after the old ACK");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "ACK sent");
    endtask

    task test_case5();
      int s = 5;
      $display("case5: peer ISN 0x90000000, first ACK loads ack_sent whatever its value");
      establish(s, 32'h9000_0000, 16'd8000, 0, 0);
      expect_true(vif.status[s].rcv_nxt == 32'h9000_0001, "rcv_nxt from the SYN-ACK");
      idle(3);
      expect_true(!vif.ctl_req[s], "no repeated pure ACK");
    endtask

    task test_ack_beyond();
      int   s = 6;
      seq_t una;
      $display("ack_beyond: ACK past snd_nxt, as for a speculative frame still on the wire");
      establish(s, 32'h0100_0000, 16'd8000, 0, 0);
      commit(s, 100);
      serve(s);
      idle(1);
      una = vif.status[s].snd_una;
      send_rx(segment(
              s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt + 64, 16'd8000, 20));
      idle(1);
      expect_true(vif.status[s].snd_una == una, "ACK beyond snd_nxt refused");
      expect_true(
          vif.status[s].rcv_nxt == model.sess[s].rcv && vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK,
          "segment dropped and answered");
      serve(s);
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].snd_una == model.sess[s].nxt, "ACK of snd_nxt accepted");
    endtask

    task test_timing();
      int s = 7;
      cycle_in_t in;
      rx_event_t e;
      int event_cycle;
      $display("timing: header in cycle 3, ACK in cycle 4, window and data_req in cycle 5");
      establish(s, 32'h0200_0000, 16'd0, 0, 0);
      commit(s, 500);
      idle(2);
      expect_true(!vif.data_req[s], "held by the zero window");
      e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd1000, 0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      step(in);
      event_cycle = cycle_count;
      @(negedge vif.clk);
      expect_true(vif.data_req[s] && vif.status[s].snd_wnd == 32'd1000, $sformatf(
                  "window seen %0d cycle after the event", cycle_count + 1 - event_cycle));
      idle(1);

      // Without a header the event takes one more cycle
      $display("timing: event without a header, window in the second cycle");
      e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd0, 0);
      send_rx_alone(e);
      idle(1);
      expect_true(vif.status[s].snd_wnd == 32'd1000, "not yet written one cycle after");
      idle(1);
      expect_true(vif.status[s].snd_wnd == 32'd0 && !vif.data_req[s], "written two cycles after");

      // Events of one session with each header in the cycle of the previous event
      $display("timing: back-to-back events, each header beside the previous event");
      e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd0, 0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      step(in);
      for (int i = 0; i < 3; i++) begin
        rx_event_t next;
        next = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una,
                       16'(2000 * (i + 1)), 0);
        in = idle_in();
        in.rx_valid = 1;
        in.rx = e;
        in.hdr_valid = 1;
        in.hdr = header_of(next);
        step(in);
        idle(1);
        e = next;
      end
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      step(in);
      idle(2);
      expect_true(vif.status[s].snd_wnd == 32'd6000, "last of four events wins");

      // Header far ahead of its event, with the state changed in between
      $display("timing: header 40 cycles ahead, a send note in between");
      commit(s, 100);
      serve(s);
      idle(1);
      e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd3000, 0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      step(in);
      idle(39);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      step(in);
      idle(1);
      expect_true(vif.status[s].snd_una == model.sess[s].nxt, "ACK of the newest data accepted");
    endtask

    // Hazards of the fetch register and of injected work read from the session registers
    task test_fetch_hazards();
      int        s = 3;
      int        t = 4;
      cycle_in_t in;
      rx_event_t first;
      rx_event_t second;
      seq_t      nxt;

      $display("fetch_hazards: events of one session in consecutive cycles, a data note between");
      establish(s, 32'h0c00_0000, 16'd8000, 0, 0);
      commit(s, 300);
      serve(s);
      commit(s, 200);
      idle(1);
      nxt    = vif.status[s].snd_nxt;
      first  = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, nxt, 16'd1000, 0);
      second = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, nxt + 200, 16'd2000, 0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(first);
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = first;
      in.hdr_valid = 1;
      in.hdr = header_of(second);
      in.note = make_note(s, CLS_DATA, CTL_ACK, nxt, 200, model.sess[s].rcv);
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = second;
      step(in);
      expect_true(late_at.exists(cycle_count) && late_at[cycle_count] == s,
                  "second event late behind a write of its session");
      idle(1);
      expect_true(vif.status[s].snd_una == nxt && vif.status[s].snd_wnd == 32'd1000,
                  "first event written alone");
      idle(1);
      expect_true(vif.status[s].snd_una == nxt + 200 && vif.status[s].snd_wnd == 32'd2000,
                  "second event fetched after the note and the first write");

      $display("fetch_hazards: data notes in the fetch cycle and in the write cycle");
      commit(s, 100);
      commit(s, 50);
      idle(1);
      nxt   = vif.status[s].snd_nxt;
      first = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, nxt, 16'd400, 0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(first);
      in.note = make_note(s, CLS_DATA, CTL_ACK, nxt, 100, model.sess[s].rcv);
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = first;
      in.note = make_note(s, CLS_DATA, CTL_ACK, nxt + 100, 50, model.sess[s].rcv);
      step(in);
      idle(1);
      expect_true(vif.status[s].snd_una == nxt && vif.status[s].snd_nxt == nxt + 150,
                  "both notes count after the event");
      commit(s, 260);
      idle(1);
      expect_true(!vif.data_req[s], "260 bytes do not fit the window less both notes");

      $display("fetch_hazards: header in the cycle of an OPEN of its session");
      send_cmd(t, CMD_ABORT);
      idle(env.settle_cycles);
      first = segment(t, flags_of(1, 0, 0, 0), 32'h1234_0000, vif.sess_cfg[t].iss + 7, 16'd100, 0);
      in = idle_in();
      in.cmd = '{valid: 1, op: CMD_OPEN, session: session_t'(t)};
      in.hdr_valid = 1;
      in.hdr = header_of(first);
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = first;
      step(in);
      idle(1);
      expect_true(vif.rst_answer[t] && vif.ctl_req[t] && vif.ctl_kind[t] == CTL_RST,
                  "event applied in SYN_SENT, answered with an RST");
      serve(t);
      idle(1);

      $display("fetch_hazards: RTO expiry with the SYN note in its pick cycle");
      hold_work = 1;
      send_cmd(t, CMD_ABORT);
      model.abort(t, cycle_count + env.settle_cycles);
      env.settle(t);
      idle(env.settle_cycles);
      send_cmd(t, CMD_OPEN);
      idle(1);
      in = idle_in();
      in.tmr = '{valid: 1, kind: TMR_RTO, session: session_t'(t)};
      in.take = '{valid: 1, cls: CLS_CTRL, kind: CTL_SYN, session: session_t'(t)};
      step(in);
      env.settle(t);
      send_taken_note(make_note(t, CLS_CTRL, CTL_SYN, vif.sess_cfg[t].iss, '0, '0));
      idle(1);
      model.timer(t, TMR_RTO, cycle_count + env.settle_cycles, 0, '0);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[t] && vif.ctl_kind[t] == CTL_SYN, "SYN requested again");
      serve(t);
      idle(1);

      $display("fetch_hazards: RTO expiry displaced by an event, the FIN note in between");
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, vif.status[s].snd_nxt,
                      16'd8000, 0));
      idle(1);
      serve(s);
      idle(1);
      send_cmd(s, CMD_CLOSE);
      model.close(s, cycle_count + env.settle_cycles);
      env.settle(s);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN, "FIN requested");
      first = segment(t, flags_of(0, 0, 0, 0), 32'h1234_0000, '0, 16'd100, 0);
      send_timer(s, TMR_RTO);
      env.settle(s);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(first);
      in.take = '{valid: 1, cls: CLS_CTRL, kind: CTL_FIN, session: session_t'(s)};
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = first;
      in.note = make_note(s, CLS_CTRL, CTL_FIN, vif.status[s].commit_tail, '0,
                          vif.status[s].rcv_nxt);
      step(in);
      step(idle_in());
      model.timer(s, TMR_RTO, cycle_count + env.settle_cycles, 0, '0);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_FIN_WAIT_1 &&
                  !(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN), "no FIN resend from the expiry");
      send_back_done(s);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN, "FIN requested again");
      serve(s);
      idle(1);

      $display("fetch_hazards: ABORT between a header and its event waits for the event");
      send_cmd(t, CMD_ABORT);
      model.abort(t, cycle_count + env.settle_cycles);
      env.settle(t);
      idle(env.settle_cycles);
      serve(t);
      idle(1);
      hold_work = 0;
      establish(t, 32'h0d00_0000, 16'd8000, 0, 0);
      commit(t, 64);
      serve(t);
      idle(1);
      hold_work = 1;
      nxt = vif.status[t].snd_nxt;
      first = segment(t, flags_of(1, 0, 0, 0), model.sess[t].rcv, nxt, 16'd8000, 0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(first);
      step(in);
      send_cmd(t, CMD_ABORT);
      env.settle(t);
      idle(3);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = first;
      step(in);
      model.abort(t, cycle_count + env.settle_cycles);
      idle(env.settle_cycles);
      expect_true(vif.status[t].state == TCP_CLOSED && vif.status[t].snd_una == nxt,
                  "ACK applied, then the ABORT");
      serve(t);
      idle(1);
      hold_work = 0;
    endtask

    // Counterexamples of the pipeline model
    task test_close_in_syn_sent();
      int s = 8;
      $display("model: CLOSE in SYN_SENT withdraws the SYN request");
      send_cmd(s, CMD_OPEN);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_SYN, "SYN requested");
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_CLOSED && !vif.ctl_req[s],
                  "no SYN from a closed session");
    endtask

    task test_syn_retransmit();
      int s = 9;
      rx_event_t e;
      $display("model: a repeated SYN note does not shrink the window");
      send_cmd(s, CMD_OPEN);
      idle(1);
      serve(s);
      send_timer(s, TMR_RTO);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_SYN, "SYN requested again");
      e = segment(s, flags_of(1, 1, 0, 0), 32'h5555_0000, model.sess[s].nxt, 16'd100, 0);
      send_rx(e);
      idle(1);
      send_note(make_note(s, CLS_CTRL, CTL_SYN, vif.sess_cfg[s].iss, '0, '0));
      idle(1);
      expect_true(vif.status[s].snd_nxt == vif.sess_cfg[s].iss + 1, "snd_nxt stays at ISS+1");
      commit(s, 100);
      idle(1);
      expect_true(vif.data_req[s], "all 100 bytes of the window are usable");
    endtask

    task test_fin_hold();
      int s = 10;
      $display("fin_hold: CLOSE while an order packet is open");
      establish(s, 32'h0300_0000, 16'd8000, 0, 0);
      cur_ing_open[s] = 1;
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      expect_true(vif.status[s].close_pending && !(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN),
                  "FIN held while the packet is open");
      commit(s, 200);
      idle(1);
      expect_true(vif.data_req[s] && !(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN),
                  "data goes first");
      serve(s);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN,
                  "FIN once every committed byte is sent");
      serve(s);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_FIN_WAIT_1, "FIN_WAIT_1");
      send_rx(segment(s, flags_of(1, 0, 1, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_TIME_WAIT, "FIN and its ACK together reach TIME_WAIT");
      serve(s);
      send_timer(s, TMR_TIME_WAIT);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_CLOSED, "TIME_WAIT ends");
    endtask

    task test_abort();
      int s = 11;
      $display("abort: ABORT sends RST, closes and kills");
      establish(s, 32'h0400_0000, 16'd8000, 0, 0);
      send_cmd(s, CMD_ABORT);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_CLOSED && vif.ctl_req[s] && vif.ctl_kind[s] == CTL_RST,
                  "RST requested from CLOSED");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "RST sent once");
    endtask


    // Protocol rules added with the header pipeline
    task test_syn_sent_answer();
      int   s = 1;
      seq_t iss;
      $display("syn_sent_answer: an unacceptable ACK in SYN_SENT gets an RST at its value");
      send_cmd(s, CMD_OPEN);
      idle(1);
      serve(s);
      idle(1);
      iss = vif.sess_cfg[s].iss;
      send_rx(segment(s, flags_of(1, 0, 0, 0), 32'h1111_0000, iss + 100, 16'd500, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_SYN_SENT, "session stays in SYN_SENT");
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_RST, "RST answer requested");
      expect_true(vif.rst_answer[s] && vif.rst_seq[s] == iss + 100, "RST at the ACK value");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "one RST answer");

      // An RST with a wrong ACK is dropped without an answer
      send_rx(segment(s, flags_of(1, 0, 0, 1), 32'h1111_0000, iss + 7, 16'd500, 0));
      idle(1);
      expect_true(!vif.ctl_req[s] && vif.status[s].state == TCP_SYN_SENT, "bad RST dropped");

      // A pure ACK of the SYN is dropped, a SYN-ACK with a wrong ACK is answered
      send_rx(segment(s, flags_of(1, 0, 0, 0), 32'h1111_0000, iss + 1, 16'd500, 0));
      idle(1);
      expect_true(!vif.ctl_req[s], "ACK of the SYN alone dropped");
      send_rx(segment(s, flags_of(1, 1, 0, 0), 32'h1111_0000, iss + 2, 16'd500, 0));
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_RST && vif.rst_seq[s] == iss + 2,
                  "SYN-ACK with a wrong ACK answered");

      // The SYN-ACK accepted while the answer waits withdraws it
      send_rx(segment(s, flags_of(1, 1, 0, 0), 32'h1111_0000, iss + 1, 16'd500, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_ESTABLISHED && !vif.rst_answer[s],
                  "established, answer withdrawn");
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "only the ACK is owed");
      serve(s);
      idle(1);

      // ABORT in SYN_SENT keeps an answer owed, so OPEN must wait for it
      s = 2;
      send_cmd(s, CMD_OPEN);
      idle(1);
      serve(s);
      idle(1);
      iss = vif.sess_cfg[s].iss;
      send_rx(segment(s, flags_of(1, 0, 0, 0), 32'h2222_0000, iss - 50, 16'd500, 0));
      send_cmd(s, CMD_ABORT);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_CLOSED && vif.ctl_req[s] && vif.ctl_kind[s] == CTL_RST,
                  "closed with the answer still owed");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "OPEN allowed once the RST is out");
    endtask

    task test_time_wait_fin();
      int s = 3;
      $display("time_wait_fin: a repeated FIN in TIME_WAIT is acknowledged and restarts the timer");
      establish(s, 32'h0500_0000, 16'd8000, 0, 0);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      serve(s);
      idle(env.settle_cycles);
      send_rx(segment(s, flags_of(1, 0, 1, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_TIME_WAIT, "TIME_WAIT");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "FIN acknowledged");
      send_rx(segment(s, flags_of(1, 0, 1, 0), model.sess[s].rcv - 1, model.sess[s].nxt, 16'd8000,
                      0));
      idle(1);
      expect_true(vif.ack_note.valid && !vif.ack_note.advanced && !vif.ack_note.dup3,
                  "TIME_WAIT restart raised");
      expect_true(vif.status[s].state == TCP_TIME_WAIT, "still in TIME_WAIT");
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "repeated FIN acknowledged again");
      serve(s);
      idle(env.settle_cycles);

      // An expiry in the write cycle of a repeated FIN, or the cycle after, loses to the FIN
      for (int delay = 0; delay <= 1; delay++) begin
        cycle_in_t in;
        rx_event_t e;
        e = segment(s, flags_of(1, 0, 1, 0), model.sess[s].rcv - 1, model.sess[s].nxt, 16'd8000, 0);
        in = idle_in();
        in.hdr_valid = 1;
        in.hdr = header_of(e);
        step(in);
        in = idle_in();
        in.rx_valid = 1;
        in.rx = e;
        if (delay == 0) in.tmr = '{valid: 1, kind: TMR_TIME_WAIT, session: session_t'(s)};
        step(in);
        if (delay == 1) send_timer(s, TMR_TIME_WAIT);
        idle(env.settle_cycles);
        expect_true(vif.status[s].state == TCP_TIME_WAIT,
                    $sformatf("expiry %0d cycle(s) after the repeated FIN dropped", delay));
        serve(s);
        idle(env.settle_cycles);
      end

      // A later expiry ends TIME_WAIT
      send_timer(s, TMR_TIME_WAIT);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_CLOSED, "TIME_WAIT ends");
    endtask

    task test_probe_recheck();
      int s = 4;
      $display("probe_recheck: a probe expiry requests a probe only while the window holds data back");
      establish(s, 32'h0600_0000, 16'd1000, 0, 0);
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(!vif.ctl_req[s], "no probe with an open window and nothing waiting");
      commit(s, 400);
      idle(1);
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(!vif.ctl_req[s], "no probe while the segment fits");
      serve(s);
      idle(1);
      commit(s, 700);
      idle(1);
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(!vif.ctl_req[s], "no probe while data is outstanding");
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd0, 0));
      idle(1);
      expect_true(!vif.data_req[s], "zero window");
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_PROBE, "probe at zero window with data");
      serve(s);
      idle(1);
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd900, 0));
      idle(1);
      expect_true(vif.data_req[s], "window reopened");
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(!(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_PROBE), "late probe expiry dropped");
    endtask

    task refuse_window(int s);
      cycle_in_t in = idle_in();
      in.refusal = '{valid: 1, session: session_t'(s)};
      step(in);
    endtask

    task test_probe_refused();
      int          s = 6;
      cycle_in_t   in;
      rx_event_t   e;
      logic [15:0] wnd;
      $display("probe_refused: an ARM refused for the window is probed until snd_wnd changes");
      establish(s, 32'h0a00_0000, 16'd100, 0, 0);
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(!vif.ctl_req[s], "no probe with an open window before a refusal");

      refuse_window(s);
      idle(1);
      expect_true(vif.wnd_refused[s], "refusal recorded");
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_PROBE, "probe after the refusal");
      serve(s);
      idle(1);

      // Check that an answer with the same window keeps the refusal
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd100, 0));
      idle(1);
      expect_true(vif.wnd_refused[s], "same window keeps the refusal");
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_PROBE, "probing goes on");
      serve(s);
      idle(1);

      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd300, 0));
      idle(1);
      expect_true(!vif.wnd_refused[s], "window change clears the refusal");
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(!vif.ctl_req[s], "no probe once the window changed");

      // Place the refusal from one cycle before to two cycles after the change is applied
      for (int offset = -1; offset <= 2; offset++) begin
        wnd = 16'(600 + 100 * offset);
        e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, wnd, 0);
        in = idle_in();
        in.hdr_valid = 1;
        in.hdr = header_of(e);
        if (offset == -1) in.refusal = '{valid: 1, session: session_t'(s)};
        step(in);
        in = idle_in();
        in.rx_valid = 1;
        in.rx = e;
        if (offset == 0) in.refusal = '{valid: 1, session: session_t'(s)};
        step(in);
        for (int k = 1; k <= 2; k++) begin
          in = idle_in();
          if (offset == k) in.refusal = '{valid: 1, session: session_t'(s)};
          step(in);
        end
        idle(2);
        expect_true(vif.wnd_refused[s] == (offset == 2),
                    $sformatf("refusal %0d cycles after the window change", offset));
      end

      // Check that a new connection starts without the refusal
      send_cmd(s, CMD_ABORT);
      idle(env.settle_cycles);
      serve(s);
      idle(env.settle_cycles);
      establish(s, 32'h0b00_0000, 16'd100, 0, 0);
      expect_true(!vif.wnd_refused[s], "OPEN clears the refusal");
    endtask

    task test_spec_hooks();
      int        s = 5;
      cycle_in_t in;
      seq_t      nxt;
      $display("spec_hooks: speculative note and commit, ACK of a frame before its commit point");
      establish(s, 32'h0700_0000, 16'd8000, 0, 0);
      nxt = vif.status[s].snd_nxt;

      // A speculative note alone changes nothing
      in = idle_in();
      in.note = make_note(s, CLS_SPEC, CTL_ACK, nxt, 64, model.sess[s].rcv + 5);
      step(in);
      idle(1);
      expect_true(vif.status[s].snd_nxt == nxt && !vif.ctl_req[s], "note without commit ignored");

      // An ACK covering the frame on the wire is refused
      cur_spec_busy[s] = 1;
      idle(1);
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, nxt + 64, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].snd_una == model.sess[s].una && vif.ctl_req[s] &&
                  vif.ctl_kind[s] == CTL_ACK, "ACK beyond snd_nxt refused");
      serve(s);

      // CLOSE waits for the frame to pass its commit point
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      expect_true(vif.status[s].close_pending && !vif.ctl_req[s], "FIN held while the frame is out");

      // Commit point: note and commit in one cycle
      in = idle_in();
      in.spec_commit = '{valid: 1, session: session_t'(s), seq: nxt, len: 64, sum: '0};
      in.note = make_note(s, CLS_SPEC, CTL_ACK, nxt, 64, model.sess[s].rcv);
      cur_spec_busy[s] = 0;
      step(in);
      idle(1);
      expect_true(vif.status[s].snd_nxt == nxt + 64 && vif.status[s].commit_tail == nxt + 64,
                  "snd_nxt and commit tail move together");
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN, "FIN after the commit point");
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, nxt + 64, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].snd_una == nxt + 64, "the same ACK accepted after the commit point");
    endtask

    task test_note_before_event();
      int        s = 6;
      cycle_in_t in;
      rx_event_t e;
      seq_t      nxt;
      $display("note_before_event: a send note in the cycle before an event counts after it");
      establish(s, 32'h0800_0000, 16'd8000, 0, 0);
      commit(s, 200);
      idle(1);
      nxt = vif.status[s].snd_nxt;
      e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, nxt + 200, 16'd8000, 0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      in.note = make_note(s, CLS_DATA, CTL_ACK, nxt, 200, model.sess[s].rcv);
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      step(in);
      idle(1);
      expect_true(vif.status[s].snd_una == nxt && vif.status[s].snd_nxt == nxt + 200,
                  "ACK checked against snd_nxt before the note");
      expect_true(model.count_refused == 1, "counted as refused");
      send_rx(e);
      idle(1);
      expect_true(vif.status[s].snd_una == nxt + 200, "accepted two cycles after the note");
    endtask

    task test_kills();
      int s;
      $display("kills: every exit to CLOSED raises kill");
      s = 8;
      establish(s, 32'h0900_0000, 16'd8000, 0, 0);
      send_rx(segment(s, flags_of(0, 0, 0, 1), model.sess[s].rcv, 0, 0, 0));
      idle(2);
      expect_true(vif.status[s].state == TCP_CLOSED, "RST accepted");
      s = 9;
      establish(s, 32'h0a00_0000, 16'd8000, 0, 0);
      send_cmd(s, CMD_ABORT);
      idle(env.settle_cycles);
      serve(s);
      s = 10;
      establish(s, 32'h0b00_0000, 16'd8000, 0, 0);
      commit(s, 100);
      serve(s);
      idle(1);
      send_timer(s, TMR_RETRY_LIMIT);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_CLOSED && vif.ctl_kind[s] == CTL_RST,
                  "retry limit closes and sends RST");
      serve(s);
      idle(1);
    endtask


    // Counterexample of the restructured pipeline model
    task test_syn_note_beside_synack();
      int        s = 11;
      cycle_in_t in;
      rx_event_t e;
      $display("syn_note_beside_synack: a repeated SYN note in the write cycle of the SYN-ACK");
      send_cmd(s, CMD_OPEN);
      idle(1);
      serve(s);
      send_timer(s, TMR_RTO);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_SYN, "SYN requested again");
      e = segment(s, flags_of(1, 1, 0, 0), 32'h6666_0000, model.sess[s].nxt, 16'd100, 0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      in.take = '{valid: 1, cls: CLS_CTRL, kind: CTL_SYN, session: session_t'(s)};
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      in.note = make_note(s, CLS_CTRL, CTL_SYN, vif.sess_cfg[s].iss, '0, '0);
      step(in);
      idle(1);
      expect_true(vif.status[s].state == TCP_ESTABLISHED, "established");
      commit(s, 100);
      idle(1);
      expect_true(vif.data_req[s], "all 100 bytes of the window are usable");
    endtask

    // Requests raised after the take of a control frame
    task test_ack_after_take();
      int        s = 2;
      cycle_in_t in;
      rx_event_t e;
      rx_event_t copy;
      tx_note_t  n;
      $display(
          "ack_after_take: an old copy answered after the pure ACK for the new data was taken");
      establish(s, 32'h0e00_0000, 16'd8000, 0, 0);
      copy = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 40);
      send_rx(copy);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "ACK owed for the new data");
      n = make_note(s, CLS_CTRL, CTL_ACK, vif.status[s].snd_nxt, '0, vif.status[s].rcv_nxt);
      send_take(n);
      idle(12);
      send_rx(copy);
      idle(2);
      send_taken_note(n);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "duplicate ACK still owed");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "duplicate ACK sent");

      $display("ack_after_take: a challenge owed at the take, a SYN answered after it");
      send_rx(segment(s, flags_of(0, 0, 0, 1), model.sess[s].rcv + 100, 0, 0, 0));
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "challenge owed");
      n = make_note(s, CLS_CTRL, CTL_ACK, vif.status[s].snd_nxt, '0, vif.status[s].rcv_nxt);
      send_take(n);
      send_rx(segment(s, flags_of(1, 1, 0, 0), model.sess[s].rcv - 9, model.sess[s].nxt, 16'd8000, 0
              ));
      send_rx(segment(s, flags_of(1, 1, 0, 0), model.sess[s].rcv - 5, model.sess[s].nxt, 16'd8000, 0
              ));
      idle(1);
      send_taken_note(n);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "one more ACK for the SYNs");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "two SYNs after the take answered by one ACK");

      $display("ack_after_take: an answer raised in the cycle of the take");
      e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv + 500, model.sess[s].nxt, 16'd8000,
                  10);
      send_rx(segment(
              s, flags_of(1, 0, 0, 0), model.sess[s].rcv + 300, model.sess[s].nxt, 16'd8000, 10));
      idle(1);
      n = make_note(s, CLS_CTRL, CTL_ACK, vif.status[s].snd_nxt, '0, vif.status[s].rcv_nxt);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      in.take = take_of(n);
      step(in);
      idle(3);
      send_taken_note(n);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_ACK, "answer of the take cycle owed");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "answered");

      $display("ack_after_take: an answer raised before the take is sent once");
      send_rx(segment(
              s, flags_of(1, 0, 0, 0), model.sess[s].rcv + 700, model.sess[s].nxt, 16'd8000, 10));
      n = make_note(s, CLS_CTRL, CTL_ACK, vif.status[s].snd_nxt, '0, vif.status[s].rcv_nxt);
      send_take(n);
      idle(3);
      send_taken_note(n);
      idle(1);
      expect_true(!vif.ctl_req[s], "nothing owed after the one ACK");
    endtask

    task test_control_after_take();
      int       s = 3;
      seq_t     iss;
      tx_note_t n;
      $display("control_after_take: an RST answer owed after one was taken");
      send_cmd(s, CMD_OPEN);
      idle(1);
      serve(s);
      idle(1);
      iss = vif.sess_cfg[s].iss;
      send_rx(segment(s, flags_of(1, 0, 0, 0), 32'h3333_0000, iss + 100, 16'd500, 0));
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_RST && vif.rst_answer[s],
                  "RST answer owed");
      n = make_note(s, CLS_CTRL, CTL_RST_ANSWER, vif.rst_seq[s], '0, '0);
      send_take(n);
      send_rx(segment(s, flags_of(1, 0, 0, 0), 32'h3333_0000, iss + 200, 16'd500, 0));
      idle(2);
      send_taken_note(n);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_RST && vif.rst_seq[s] == iss + 200,
                  "second answer owed at the second ACK value");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "second answer sent");

      $display("control_after_take: a SYN resend owed after one was taken");
      send_timer(s, TMR_RTO);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_SYN, "SYN resend owed");
      n = make_note(s, CLS_CTRL, CTL_SYN, iss, '0, '0);
      expect_again_after_take(s, n, TMR_RTO, "SYN resend");
      expect_true(vif.status[s].snd_nxt == iss + 1, "resends leave snd_nxt");

      $display("control_after_take: a FIN resend owed after one was taken");
      s = 4;
      establish(s, 32'h0f00_0000, 16'd8000, 0, 0);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      serve(s);
      idle(env.settle_cycles);
      go_back(s);
      idle(1);
      expect_true(
          vif.status[s].state == TCP_FIN_WAIT_1 && vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN,
          "FIN resend owed");
      n = make_note(s, CLS_CTRL, CTL_FIN, vif.status[s].commit_tail, '0, vif.status[s].rcv_nxt);
      expect_again_after_take(s, n, TMR_RTO, "FIN resend");

      $display("control_after_take: a probe owed after one was taken");
      s = 5;
      establish(s, 32'h1000_0000, 16'd0, 0, 0);
      commit(s, 300);
      idle(1);
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_PROBE, "probe owed");
      n = make_note(s, CLS_CTRL, CTL_PROBE, vif.status[s].snd_una - 1, '0, vif.status[s].rcv_nxt);
      expect_again_after_take(s, n, TMR_PROBE, "probe");
    endtask

    // A FIN resend is owed only while the FIN is unacknowledged
    task test_fin_acked();
      int       s = 6;
      tx_note_t n;
      $display("fin_acked: the ACK of the FIN withdraws an owed resend");
      establish(s, 32'h1100_0000, 16'd8000, 0, 0);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      serve(s);
      idle(env.settle_cycles);
      go_back(s);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN, "FIN resend owed");
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_FIN_WAIT_2 && !vif.ctl_req[s],
                  "no FIN resend in FIN_WAIT_2");
      send_rx(segment(s, flags_of(1, 0, 1, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_TIME_WAIT && vif.ctl_kind[s] == CTL_ACK,
                  "only the ACK of the peer FIN owed in TIME_WAIT");
      serve(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "nothing owed in TIME_WAIT");

      $display("fin_acked: a resend taken before the ACK of the FIN is noted after it");
      s = 7;
      establish(s, 32'h1200_0000, 16'd8000, 0, 0);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      serve(s);
      idle(env.settle_cycles);
      go_back(s);
      idle(1);
      n = make_note(s, CLS_CTRL, CTL_FIN, vif.status[s].commit_tail, '0, vif.status[s].rcv_nxt);
      send_take(n);
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(2);
      send_taken_note(n);
      idle(1);
      expect_true(
          vif.status[s].state == TCP_FIN_WAIT_2 && !vif.ctl_req[s] &&
                  vif.status[s].snd_nxt == vif.status[s].commit_tail + 1,
          "late FIN note in FIN_WAIT_2 changes nothing");

      $display("fin_acked: CLOSING to TIME_WAIT withdraws an owed resend");
      s = 8;
      establish(s, 32'h1300_0000, 16'd8000, 0, 0);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      serve(s);
      idle(env.settle_cycles);
      send_rx(segment(s, flags_of(1, 0, 1, 0), model.sess[s].rcv, model.sess[s].una, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_CLOSING, "CLOSING");
      serve(s);
      idle(1);
      go_back(s);
      idle(1);
      expect_true(vif.ctl_req[s] && vif.ctl_kind[s] == CTL_FIN, "FIN resend owed in CLOSING");
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_TIME_WAIT && !vif.ctl_req[s],
                  "no FIN resend in TIME_WAIT");
    endtask

    // A SYN note after the handshake moves nothing
    task test_syn_after_data();
      int        s = 9;
      cycle_in_t in;
      rx_event_t e;
      seq_t      iss;
      seq_t      nxt;
      tx_note_t  n;
      $display("syn_after_data: a SYN note at the ISS once data was sent");
      establish(s, 32'h1400_0000, 16'd8000, 0, 0);
      iss = vif.sess_cfg[s].iss;
      commit(s, 33);
      serve(s);
      idle(1);
      nxt = vif.status[s].snd_nxt;
      expect_true(nxt == iss + 34, "33 bytes sent");
      send_note(make_note(s, CLS_CTRL, CTL_SYN, iss, '0, '0));
      idle(1);
      expect_true(vif.status[s].snd_nxt == nxt, "snd_nxt left in place");

      $display("syn_after_data: a SYN note beside the ACK of the data");
      commit(s, 300);
      e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, nxt, 16'd334, 0);
      n = make_note(s, CLS_CTRL, CTL_SYN, iss, '0, '0);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      in.take = take_of(n);
      step(in);
      in = idle_in();
      in.rx_valid = 1;
      in.rx = e;
      in.note = n;
      step(in);
      idle(1);
      expect_true(vif.status[s].snd_una == nxt && vif.status[s].snd_nxt == nxt,
                  "ACK accepted, snd_nxt left in place");
      expect_true(vif.data_req[s], "the whole window of 334 takes the 300 bytes");
    endtask

    // A FIN resend waits for the retransmission of its session
    task test_fin_resend_held_by_rtx();
      int       s = 5;
      tx_note_t n;
      $display("fin_resend_held_by_rtx: a go-back ending while rtx_busy is high holds the FIN");
      close_after_data(s, 32'h1500_0000, 300);

      // Expire the timer with its go-back pending, then end the go-back while rtx_busy stays high
      cur_rtx_busy[s] = 1;
      go_back(s);
      expect_withheld(s, CTL_FIN, 40, "no FIN resend while rtx_busy after the go-back");
      cur_rtx_busy[s] = 0;
      idle(1);
      expect_true(requested(s, CTL_FIN), "FIN resend once rtx_busy falls");

      $display("fin_resend_held_by_rtx: rtx_busy rising again takes back the owed resend");
      cur_rtx_busy[s] = 1;
      idle(1);
      expect_true(!requested(s, CTL_FIN), "resend held again");
      idle(5);
      expect_true(!requested(s, CTL_FIN), "resend still held");
      cur_rtx_busy[s] = 0;
      idle(1);
      send_owed(s, CTL_FIN, "resend owed again", "FIN resent once");

      $display("fin_resend_held_by_rtx: a resend raised after the take of another waits as well");
      send_back_done(s);
      idle(1);
      expect_true(requested(s, CTL_FIN), "FIN resend owed");
      n = make_note(s, CLS_CTRL, CTL_FIN, vif.status[s].commit_tail, '0, vif.status[s].rcv_nxt);
      send_take(n);
      cur_rtx_busy[s] = 1;
      go_back(s);
      idle(env.settle_cycles);
      send_taken_note(n);
      expect_withheld(s, CTL_FIN, 20, "second resend held while rtx_busy");
      cur_rtx_busy[s] = 0;
      idle(1);
      send_owed(s, CTL_FIN, "second resend after rtx_busy", "second resend sent");

      $display("fin_resend_held_by_rtx: the ACK of the FIN drops a held resend");
      cur_rtx_busy[s] = 1;
      go_back(s);
      idle(env.settle_cycles);
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(1);
      cur_rtx_busy[s] = 0;
      idle(1);
      expect_true(vif.status[s].state == TCP_FIN_WAIT_2 && !vif.ctl_req[s],
                  "no resend in FIN_WAIT_2 once rtx_busy falls");
    endtask

    // A FIN is resent when its go-back passed its last segment, never by the expiry itself
    task test_fin_resend_after_back_done();
      int        s = 10;
      cycle_in_t later;
      tx_note_t  n;
      $display("fin_resend_after_back_done: an RTO expiry alone resends no FIN");
      close_after_data(s, 32'h1800_0000, 200);
      send_timer(s, TMR_RTO);
      expect_quiet(s, env.settle_cycles + 20,
                   "no FIN resend after the expiry, before the go-back ends");

      $display("fin_resend_after_back_done: the end of the go-back resends the FIN once");
      send_back_done(s);
      idle(1);
      send_owed(s, CTL_FIN, "FIN resend after back_done", "FIN resent once");
      idle(env.settle_cycles);
      expect_true(!vif.ctl_req[s], "no second FIN resend");

      $display("fin_resend_after_back_done: a go-back end beside the ACK of the data resends the FIN");
      send_rx_beside_back_done(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv,
                                       model.sess[s].nxt - 1, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].snd_una == vif.status[s].snd_nxt - 1 &&
                  vif.status[s].state == TCP_FIN_WAIT_1, "data acknowledged, FIN not");
      send_owed(s, CTL_FIN, "FIN resend owed", "FIN resent");

      $display("fin_resend_after_back_done: a go-back end beside the ACK of the FIN resends nothing");
      send_rx_beside_back_done(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv,
                                       model.sess[s].nxt, 16'd8000, 0));
      idle(1);
      expect_true(vif.status[s].state == TCP_FIN_WAIT_2 && !vif.ctl_req[s],
                  "FIN_WAIT_2, no FIN resend");
      send_back_done(s);
      idle(env.settle_cycles);
      expect_true(!vif.ctl_req[s], "no FIN resend in FIN_WAIT_2");

      $display("fin_resend_after_back_done: a go-back end before the first FIN or beside its note");
      s = 11;
      establish(s, 32'h1900_0000, 16'd8000, 0, 0);
      commit(s, 100);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      send_back_done(s);
      idle(1);
      expect_true(vif.data_req[s] && vif.status[s].close_pending, "data ahead of the FIN");
      serve(s);
      idle(1);
      expect_true(requested(s, CTL_FIN), "first FIN owed");
      n = make_note(s, CLS_CTRL, CTL_FIN, vif.status[s].commit_tail, '0, vif.status[s].rcv_nxt);
      send_note_beside_back_done(n);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_FIN_WAIT_1 && !vif.ctl_req[s],
                  "no FIN resend after the first FIN");

      $display("fin_resend_after_back_done: a go-back end beside a resend's note raises one more");
      send_back_done(s);
      idle(1);
      expect_true(requested(s, CTL_FIN), "FIN resend owed");
      send_note_beside_back_done(n);
      idle(1);
      send_owed(s, CTL_FIN, "one more FIN resend owed", "FIN resent");

      // Place the go-back end from the cycle of the expiry on, across the RTO injection
      $display("fin_resend_after_back_done: a go-back end around the RTO injection resends the FIN");
      later = idle_in();
      later.back_done[s] = 1;
      for (int offset = 0; offset <= 6; offset++) begin
        send_timer_then(s, TMR_RTO, later, offset);
        idle(env.settle_cycles);
        send_owed(s, CTL_FIN,
                  $sformatf("FIN resend owed, back_done %0d cycles after the expiry", offset),
                  "FIN resent");
      end

      $display("fin_resend_after_back_done: a go-back end in LAST_ACK resends the FIN");
      s = 9;
      establish(s, 32'h1a00_0000, 16'd8000, 0, 0);
      send_rx(segment(s, flags_of(1, 0, 1, 0), model.sess[s].rcv, model.sess[s].una, 16'd8000, 0));
      idle(1);
      serve(s);
      idle(1);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      serve(s);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_LAST_ACK && !vif.ctl_req[s], "LAST_ACK");
      send_back_done(s);
      idle(1);
      expect_true(requested(s, CTL_FIN), "FIN resend owed in LAST_ACK");
      serve(s);
      idle(1);
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd8000, 0));
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_CLOSED && !vif.ctl_req[s], "closed");
      send_back_done(s);
      idle(1);
      expect_true(!vif.ctl_req[s], "nothing owed after a go-back end once closed");
    endtask

    // A segment sent while a probe is owed withdraws it for good
    task test_probe_dropped_by_data();
      int        s = 8;
      cycle_in_t later;
      tx_note_t  n;
      $display("probe_dropped_by_data: a segment sent while a probe is owed withdraws the probe");
      refuse_and_probe(s, 32'h1b00_0000, 16'd2000);
      commit(s, 300);
      idle(1);
      expect_true(vif.data_req[s] && requested(s, CTL_PROBE), "segment and probe both owed");
      serve(s);
      expect_quiet(s, 8, "no probe after the segment");
      send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd2000, 0));
      idle(1);
      expect_true(vif.status[s].snd_una == vif.status[s].snd_nxt && vif.wnd_refused[s],
                  "segment acknowledged, the refusal kept");
      expect_quiet(s, env.settle_cycles, "the withdrawn probe does not come back");
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      send_owed(s, CTL_PROBE, "a new expiry probes again", "probe sent");

      // Place the segment's note from the cycle of the expiry on, across the probe injection
      $display("probe_dropped_by_data: a segment noted around the probe injection");
      for (int offset = 0; offset <= 6; offset++) begin
        commit(s, 100 + offset);
        idle(1);
        n = make_note(s, CLS_DATA, CTL_ACK, vif.status[s].snd_nxt, cur_unsent_len[s],
                      vif.status[s].rcv_nxt);
        send_take(n);
        later = idle_in();
        later.note = n;
        send_timer_then(s, TMR_PROBE, later, offset);
        expect_quiet(s, env.settle_cycles,
                     $sformatf("no probe while outstanding, noted %0d cycles after the expiry",
                               offset));
        send_rx(segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].nxt, 16'd2000,
                        0));
        expect_quiet(s, env.settle_cycles,
                     $sformatf("no probe once acknowledged, noted %0d cycles after the expiry",
                               offset));
      end
    endtask

    // No probe leaves after the FIN, even while the FIN's injection waits
    task test_probe_after_fin_note();
      int        s = 6;
      cycle_in_t in;
      rx_event_t e;
      tx_note_t  n;
      $display("probe_after_fin_note: a probe owed when the FIN is noted is dropped at the note");
      refuse_and_probe(s, 32'h1600_0000, 16'd128);
      send_cmd(s, CMD_CLOSE);
      idle(env.settle_cycles);
      expect_true(requested(s, CTL_FIN), "FIN requested ahead of the probe");

      // Note the FIN while a header of the session waits, which holds the FIN's injection
      e = segment(s, flags_of(1, 0, 0, 0), model.sess[s].rcv, model.sess[s].una, 16'd128, 600);
      n = make_note(s, CLS_CTRL, CTL_FIN, vif.status[s].commit_tail, '0, vif.status[s].rcv_nxt);
      send_take(n);
      in = idle_in();
      in.hdr_valid = 1;
      in.hdr = header_of(e);
      in.note = n;
      step(in);
      for (int i = 0; i < 8; i++) begin
        idle(1);
        expect_true(vif.status[s].state == TCP_ESTABLISHED, "FIN injection held by the header");
        expect_true(!requested(s, CTL_PROBE), $sformatf("no probe %0d cycles after the FIN's note",
                                                        i + 1));
      end
      send_rx_alone(e);
      idle(env.settle_cycles);
      expect_true(vif.status[s].state == TCP_FIN_WAIT_1, "FIN_WAIT_1 after the segment");
      send_owed(s, CTL_ACK, "only the ACK of the data owed",
                "nothing owed once the data is acknowledged");
      send_timer(s, TMR_PROBE);
      idle(env.settle_cycles);
      expect_true(!vif.ctl_req[s], "no probe from an expiry after the FIN");

      $display("probe_after_fin_note: a new connection starts without the dropped probe");
      send_cmd(s, CMD_ABORT);
      idle(env.settle_cycles);
      serve(s);
      idle(env.settle_cycles);
      establish(s, 32'h1700_0000, 16'd128, 0, 0);
      expect_true(!vif.ctl_req[s], "nothing owed after OPEN");
    endtask


    string test_name;
    bit    verbose;
    int    seed;
    int    sessions;
    int    cycles;

    task run();
      if (!$value$plusargs("test=%s", test_name)) test_name = "random";
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      verbose = $test$plusargs("verbose");
      if (!$value$plusargs("sessions=%d", sessions)) sessions = 8;
      if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
      if (sessions < 2 || sessions > int'(NS)) sessions = 8;
      void'($urandom(seed));
      $display("test %s seed %0d", test_name, seed);

      model              = new();
      env                = new(model, sessions);
      cycle_count        = 0;
      hdr_pending        = 0;
      hdr_cycle          = 0;

      vif.cfg            = '0;
      vif.cfg.rcv_wnd    = 16'd8000;
      vif.cfg.rcv_wscale = 4'd3;
      for (int s = 0; s < NS; s++) begin
        vif.sess_cfg[s]     = '0;
        vif.sess_cfg[s].mss = 16'd1460 - 16'(s);
        vif.sess_cfg[s].iss = $urandom;
        if (s % 4 == 3) vif.sess_cfg[s].iss = 32'hffff_ffff - $urandom_range(0, 5000);
        cur_unsent_len[s] = '0;
      end
      cur_unsent_valid = '0;
      cur_spec_busy    = '0;
      cur_ing_open     = '0;
      cur_rtx_busy     = '0;
      vif.cmd          = '0;
      vif.rx_hint      = '0;
      vif.rx_hdr_valid = 0;
      vif.rx_hdr       = '0;
      vif.rx_evt_valid = 0;
      vif.rx_evt       = '0;
      vif.ord_commit   = '0;
      vif.spec_commit  = '0;
      vif.tx_note      = '0;
      vif.tx_take      = '0;
      vif.tmr_evt      = '0;
      vif.wnd_refusal  = '0;
      vif.unsent_valid = '0;
      vif.unsent_len   = cur_unsent_len;
      vif.spec_busy    = '0;
      vif.ing_open     = '0;
      vif.rtx_busy     = '0;
      vif.back_done    = '0;

      vif.rst_n        = 0;
      repeat (4) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1;
      $display("reset released");

      case (test_name)
        "random": begin
          random_run(cycles);
          $display("draining");
          drain();
        end
        default: begin
          env.num_sessions = 12;
          case (test_name)
            "wrap": test_wrap();
            "rfc5961": test_rfc5961();
            "probe": test_probe();
            "dr4": test_dr4();
            "case5": test_case5();
            "ack_beyond": test_ack_beyond();
            "timing": test_timing();
            "close_in_syn_sent": test_close_in_syn_sent();
            "syn_retransmit": test_syn_retransmit();
            "fin_hold": test_fin_hold();
            "abort": test_abort();
            "syn_sent_answer": test_syn_sent_answer();
            "time_wait_fin": test_time_wait_fin();
            "probe_recheck": test_probe_recheck();
            "spec_hooks": test_spec_hooks();
            "probe_refused": test_probe_refused();
            "note_before_event": test_note_before_event();
            "kills": test_kills();
            "syn_note_beside_synack": test_syn_note_beside_synack();
            "fetch_hazards": test_fetch_hazards();
            "ack_after_take": test_ack_after_take();
            "control_after_take": test_control_after_take();
            "fin_acked": test_fin_acked();
            "syn_after_data": test_syn_after_data();
            "fin_resend_held_by_rtx": test_fin_resend_held_by_rtx();
            "probe_after_fin_note": test_probe_after_fin_note();
            "fin_resend_after_back_done": test_fin_resend_after_back_done();
            "probe_dropped_by_data": test_probe_dropped_by_data();
            default: fail({"unknown test ", test_name});
          endcase
          $display("draining");
          drain();
        end
      endcase

      $display("events %0d, accepted %0d, challenges %0d, refused ACKs %0d, dup3 %0d",
               model.count_rx, model.count_accepted, model.count_challenge, model.count_refused,
               model.count_dup3);
      $display("grants %0d, notes %0d, opens %0d", env.count_grants, env.count_notes,
               env.count_opens);
      $display("late events %0d, notes just before an event %0d, RST answers %0d, TIME_WAIT restarts %0d",
               env.count_late, model.count_note_before, model.count_rst_answer,
               model.count_wait_restart);
      $display("TIME_WAIT expiries dropped beside a repeated FIN %0d", env.count_wait_dropped);
      $display("control notes that left a request raised after their take %0d", model.count_kept);
      $display("back_done pulses %0d, FIN resends raised by them %0d", model.count_back_done,
               model.count_fin_again);
      $display("back_done beside the ACK of the FIN %0d, beside a FIN note %0d",
               model.count_beside_fin_ack, model.count_beside_fin_note);
      $display("cycles with a FIN resend held by rtx_busy %0d", model.count_fin_held);
      $display("probes withdrawn by a FIN note %0d, by a data note %0d", model.count_probe_at_fin,
               model.count_probe_at_data);
      $display("TEST PASSED");
      $finish;

    endtask
  endclass

  initial begin
    testbench tb = new();
    tb.vif = ifc;
    tb.run();
  end

endmodule
