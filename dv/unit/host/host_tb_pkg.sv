// Host unit testbench classes

package host_tb_pkg;
  import yl_pkg::*;
  import yl_reg_pkg::*;

  localparam int unsigned NS = NUM_SESSIONS;

  int unsigned cycle = 0;
  int errors = 0;

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: %s", cycle, what);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Ones' complement sum of a byte string, byte 0 high
  function automatic csum_t payload_sum(byte unsigned data[$]);
    csum_t sum;
    sum = '0;
    for (int i = 0; i < data.size(); i += 2) begin
      logic [15:0] w;
      w[15:8] = data[i];
      w[7:0]  = (i + 1 < data.size()) ? data[i+1] : 8'h00;
      sum     = csum_add(sum, w);
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stand-in for the units around yl_host
  class unit_stub;
    virtual host_if vif;

    sess_status_t status[NS];
    logic [FREE_W-1:0] bank_free[NS];
    logic [RECORD_W:0] rec_free[NS];
    logic [NS-1:0] spec_busy;
    logic [NS-1:0] in_flight;

    // Bank contents written by the ingress
    byte unsigned bank[NS][BANK_BYTES];

    int unsigned ready_percent = 100;
    bit ready_hold = 0;

    // Commits seen, with a copy of the committed bytes
    typedef struct {
      commit_t commit;
      byte unsigned data[$];
      int unsigned at;
    } seen_commit_t;
    seen_commit_t commits[$];

    // Beats accepted by the fake buffer
    typedef struct {
      ing_wr_t beat;
      int unsigned at;
    } seen_beat_t;
    seen_beat_t beats[$];

    // Stream shape seen by the fake buffer
    bit stream_open = 0;
    session_t stream_session;
    int unsigned stream_next;
    int unsigned stream_bytes;
    int unsigned streams = 0;

    // Pending effects, applied at the next falling edge
    commit_t apply_commit[$];
    kill_t kill_now;
    session_t kill_state[$];
    int unsigned kill_count[NS];

    // Commands and their delayed effects
    cmd_t cmds[$];
    int unsigned open_delay = 40;
    typedef struct {
      int unsigned due;
      session_t session;
      cmd_op_e op;
    } reaction_t;
    reaction_t reactions[$];
    bit [NS-1:0] transition_pending;

    // Template writes and their responses
    tpl_wr_t tpl_seen[$];
    bit tpl_err_seen[$];
    int unsigned tpl_due[$];
    bit tpl_err_plan[$];
    bit tpl_force_err = 0;

    // Event injection queues
    evt_t inject_tcp[$];
    evt_t inject_rtx[$];
    evt_t inject_spec[$];
    int unsigned injected[NS][NUM_EVT_CODES];
    logic [7:0] injected_reason[NS][NUM_EVT_CODES];

    // Counter inputs
    bit counters_run = 0;
    bit counters_pause = 0;
    int unsigned counter_model[NUM_COUNTERS];
    int unsigned refused_model[NUM_ARM_REFUSALS];

    function new(virtual host_if vif);
      this.vif = vif;
      clear();
    endfunction

    function void clear();
      for (int s = 0; s < NS; s++) begin
        status[s] = '0;
        status[s].state = TCP_CLOSED;
        status[s].eff_mss = 16'd1460;
        bank_free[s] = 13'd4096;
        rec_free[s] = 6'd32;
        kill_count[s] = 0;
        for (int c = 0; c < NUM_EVT_CODES; c++) begin
          injected[s][c] = 0;
          injected_reason[s][c] = '0;
        end
      end
      spec_busy = '0;
      in_flight = '0;
      kill_now  = '0;
      commits.delete();
      beats.delete();
      stream_open = 0;
      apply_commit.delete();
      kill_state.delete();
      cmds.delete();
      reactions.delete();
      transition_pending = '0;
      tpl_seen.delete();
      tpl_err_seen.delete();
      tpl_due.delete();
      tpl_err_plan.delete();
      inject_tcp.delete();
      inject_rtx.delete();
      inject_spec.delete();
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        counter_model[i] = 0;
      end
      foreach (refused_model[r]) begin
        refused_model[r] = 0;
      end
    endfunction

    function void kill(session_t session);
      kill_now = '{valid: 1'b1, session: session};
    endfunction

    function void inject(int port, session_t session, evt_code_e code, logic [7:0] reason);
      evt_t e;
      e = '{valid: 1'b1, session: session, code: code, reason: reason};
      case (port)
        0: inject_tcp.push_back(e);
        1: inject_rtx.push_back(e);
        default: inject_spec.push_back(e);
      endcase
    endfunction

    // Sample the outputs of the cycle that is ending
    function void sample ();
      if (!vif.rst_n) begin
        return;
      end
      if (vif.ing_valid && vif.ing_ready) begin
        check_stream(vif.ing);
        for (int i = 0; i < 8; i++) begin
          if (vif.ing.keep[i]) begin
            bank[vif.ing.session][(int'(vif.ing.offset)+i)%BANK_BYTES] = vif.ing.data[8*i+:8];
          end
        end
        beats.push_back('{beat: vif.ing, at: cycle});
      end
      if (vif.ord_commit.valid) begin
        seen_commit_t seen;
        seen.commit = vif.ord_commit;
        seen.at = cycle;
        for (int i = 0; i < int'(vif.ord_commit.len); i++) begin
          seen.data.push_back(
              bank[vif.ord_commit.session][(int'(vif.ord_commit.seq[11:0])+i)%BANK_BYTES]);
        end
        commits.push_back(seen);
        apply_commit.push_back(vif.ord_commit);
      end
      if (vif.cmd.valid) begin
        cmds.push_back(vif.cmd);
        reactions.push_back('{due: cycle + open_delay, session: vif.cmd.session, op: vif.cmd.op
                            });
        transition_pending[vif.cmd.session] = 1'b1;
      end
      if (vif.tpl_wr.valid) begin
        tpl_seen.push_back(vif.tpl_wr);
        tpl_due.push_back(cycle + rnd(1, 8));
        tpl_err_plan.push_back(tpl_force_err || chance(20));
      end
      if (vif.tpl_rsp.valid) begin
        tpl_err_seen.push_back(vif.tpl_rsp.err);
      end
      if (counters_run) begin
        counter_model[CNT_RX_FRAMES] += vif.rx_frame;
        counter_model[CNT_TX_FRAMES] += vif.tx_frame;
        for (int i = 0; i < NUM_RX_DROPS; i++) begin
          counter_model[CNT_RX_DROP_BASE+i] += vif.rx_drop[i];
        end
      end
    endfunction

    // Check first and last pairing, contiguous offsets and the room of every bank stream
    function void check_stream(ing_wr_t beat);
      int unsigned count;
      if (beat.first == stream_open) begin
        fail($sformatf(
             "bank stream: first %0d while a stream is %s",
             beat.first,
             stream_open ? string'("open") : string'("closed")
             ));
      end
      if (!beat.first && (beat.session != stream_session || int'(beat.offset) != stream_next)) begin
        fail("bank stream: beat does not continue its stream");
      end
      if (!beat.keep[0] || ((beat.keep & (beat.keep + 8'd1)) != 0)) begin
        fail($sformatf("bank stream: keep %02h is not contiguous from lane 0", beat.keep));
      end
      count = $countones(beat.keep);
      stream_bytes = beat.first ? count : stream_bytes + count;
      if (stream_bytes > int'(status[beat.session].eff_mss)) begin
        fail($sformatf(
             "bank stream: %0d bytes written past an MSS of %0d",
             stream_bytes,
             status[beat.session].eff_mss
             ));
      end
      stream_session = beat.session;
      stream_next = (int'(beat.offset) + 8) % BANK_BYTES;
      stream_open = !beat.last;
      if (beat.last) begin
        streams++;
      end
    endfunction

    // Drive the inputs of the cycle that is starting
    function void drive();
      evt_t none;
      none = '0;

      while (apply_commit.size() != 0) begin
        commit_t c;
        c = apply_commit.pop_front();
        status[c.session].commit_tail += c.len;
        bank_free[c.session] -= FREE_W'(c.len);
        rec_free[c.session] -= 1'b1;
      end

      while (kill_state.size() != 0) begin
        session_t s;
        s = kill_state.pop_front();
        status[s].state = TCP_CLOSED;
        status[s].close_pending = 1'b0;
      end
      vif.kill <= kill_now;
      if (kill_now.valid) begin
        kill_state.push_back(kill_now.session);
        kill_count[kill_now.session]++;
        inject_tcp.push_front('{valid: 1'b1, session: kill_now.session, code: EVT_RESET,
                              reason: 8'h01});
      end
      kill_now = '0;

      for (int i = reactions.size() - 1; i >= 0; i--) begin
        if (reactions[i].due <= cycle) begin
          session_t s;
          s = reactions[i].session;
          case (reactions[i].op)
            CMD_OPEN:  status[s].state = TCP_SYN_SENT;
            CMD_CLOSE: status[s].close_pending = 1'b1;
            CMD_ABORT: begin
              status[s].state = TCP_CLOSED;
              status[s].close_pending = 1'b0;
            end
            default:   ;
          endcase
          transition_pending[s] = 1'b0;
          reactions.delete(i);
        end
      end

      vif.tpl_rsp <= '0;
      if (tpl_due.size() != 0 && tpl_due[0] <= cycle) begin
        vif.tpl_rsp <= '{valid: 1'b1, err: tpl_err_plan[0]};
        void'(tpl_due.pop_front());
        void'(tpl_err_plan.pop_front());
      end

      for (int s = 0; s < NS; s++) begin
        vif.status[s]    <= status[s];
        vif.bank_free[s] <= bank_free[s];
        vif.rec_free[s]  <= rec_free[s];
      end
      vif.spec_busy <= spec_busy;
      vif.in_flight <= in_flight;
      vif.ing_ready <= ready_hold ? 1'b0 : chance(ready_percent);

      vif.tcp_evt   <= inject_tcp.size() != 0 ? inject_tcp.pop_front() : none;
      vif.rtx_evt   <= inject_rtx.size() != 0 ? inject_rtx.pop_front() : none;
      vif.spec_evt  <= inject_spec.size() != 0 ? inject_spec.pop_front() : none;

      if (counters_run && !counters_pause) begin
        vif.rx_frame <= chance(30);
        vif.tx_frame <= chance(30);
        for (int i = 0; i < NUM_RX_DROPS; i++) begin
          vif.rx_drop[i] <= chance(5);
        end
      end else begin
        vif.rx_frame <= 1'b0;
        vif.tx_frame <= 1'b0;
        vif.rx_drop  <= '0;
      end
    endfunction

    // Count events offered to the queue, sampled with the inputs of the ending cycle
    function void count_injected();
      evt_t e[3];
      if (!vif.rst_n) begin
        return;
      end
      e[0] = vif.tcp_evt;
      e[1] = vif.rtx_evt;
      e[2] = vif.spec_evt;
      for (int i = 0; i < 3; i++) begin
        if (e[i].valid) begin
          injected[e[i].session][e[i].code]++;
          injected_reason[e[i].session][e[i].code] |= e[i].reason;
        end

        // Count refusals by reason, whatever the run state of the other counters
        if (e[i].valid && e[i].code == EVT_ARM_REFUSED && e[i].reason >= 1 &&
            e[i].reason <= NUM_ARM_REFUSALS) begin
          refused_model[e[i].reason-1]++;
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // AXI4-Lite driver, address and data in random order, random response backpressure
  class axil_driver;
    virtual host_if vif;
    unit_stub stub;
    int unsigned max_delay = 3;
    int unsigned ready_percent = 60;
    int unsigned last_write_start;

    function new(virtual host_if vif, unit_stub stub);
      this.vif  = vif;
      this.stub = stub;
    endfunction

    task automatic write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                         output logic [1:0] resp);
      int unsigned aw_delay;
      int unsigned w_delay;
      aw_delay = rnd(0, max_delay);
      w_delay = rnd(0, max_delay);
      last_write_start = cycle;
      fork
        begin
          repeat (aw_delay) @(negedge vif.clk);
          vif.awvalid = 1'b1;
          vif.awaddr  = addr;
          do @(posedge vif.clk); while (!vif.awready);
          @(negedge vif.clk);
          vif.awvalid = 1'b0;
          vif.awaddr  = 16'(rnd(0, 65535));
        end
        begin
          repeat (w_delay) @(negedge vif.clk);
          vif.wvalid = 1'b1;
          vif.wdata  = data;
          vif.wstrb  = strb;
          do @(posedge vif.clk); while (!vif.wready);
          @(negedge vif.clk);
          vif.wvalid = 1'b0;
          vif.wdata  = $urandom;
        end
      join
      forever begin
        vif.bready = chance(ready_percent);
        @(posedge vif.clk);
        if (vif.bvalid && vif.bready) begin
          resp = vif.bresp;
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.bready = 1'b0;
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      stub.counters_pause = 1'b1;
      @(negedge vif.clk);
      repeat (rnd(0, max_delay)) @(negedge vif.clk);
      vif.arvalid = 1'b1;
      vif.araddr  = addr;
      do @(posedge vif.clk); while (!vif.arready);
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      vif.araddr  = 16'(rnd(0, 65535));
      forever begin
        vif.rready = chance(ready_percent);
        @(posedge vif.clk);
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.rready = 1'b0;
      stub.counters_pause = 1'b0;
    endtask
  endclass

  // ---------------------------------------------------------------------------------------------
  // Register file model
  class reg_model;
    unit_stub stub;
    virtual host_if vif;

    logic [31:0] global_word[11];
    logic [31:0] sess_word[NS][8];
    bit [NS-1:0] open_pend;
    int unsigned order_drops[4];

    function new(virtual host_if vif, unit_stub stub);
      this.vif  = vif;
      this.stub = stub;
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < 11; i++) begin
        global_word[i] = '0;
      end
      global_word[0] = ID_VALUE;
      global_word[REG_RCV_WND/4] = {12'd0, RESET_RCV_WSCALE, RESET_RCV_WND};
      global_word[REG_IP_TTL/4] = {24'd0, RESET_IP_TTL};
      global_word[REG_RTO_INIT/4] = {16'd0, RESET_RTO_INIT};
      global_word[REG_RTO_MAX/4] = {16'd0, RESET_RTO_MAX};
      global_word[REG_RETRY_LIMIT/4] = {28'd0, RESET_RETRY_LIMIT};
      global_word[REG_TIME_WAIT/4] = {16'd0, RESET_TIME_WAIT};
      global_word[REG_RESV_LIMIT/4] = {16'd0, RESET_RESV_LIMIT};
      for (int s = 0; s < NS; s++) begin
        for (int w = 0; w < 8; w++) begin
          sess_word[s][w] = '0;
        end
        sess_word[s][SESS_MSS/4] = {16'd0, RESET_SESS_MSS};
      end
      open_pend = '0;
      for (int i = 0; i < 4; i++) begin
        order_drops[i] = 0;
      end
    endfunction

    // Writable bits of each global and session word
    function logic [31:0] global_mask(int word);
      case (word)
        2: return 32'hFFFF_FFFF;
        3: return 32'h0000_FFFF;
        4: return 32'h000F_FFFF;
        5: return 32'h0000_00FF;
        8: return 32'h0000_000F;
        6, 7, 9, 10: return 32'h0000_FFFF;
        default: return 32'h0;
      endcase
    endfunction

    function logic [31:0] sess_mask(int word);
      case (word)
        1: return 32'h0000_FFFF;
        5: return 32'h0001_FFFF;
        6: return 32'h001F_FFFF;
        default: return 32'hFFFF_FFFF;
      endcase
    endfunction

    function bit closed_now(int s);
      return stub.status[s].state == TCP_CLOSED && !open_pend[s];
    endfunction

    function bit final_pending(int s, int unsigned consumed_closed, int unsigned consumed_reset);
      return stub.injected[s][EVT_CLOSED] > consumed_closed ||
          stub.injected[s][EVT_RESET] > consumed_reset;
    endfunction

    // Expected response of a write; kind tells what side effect it has
    typedef enum {
      W_NONE,
      W_GLOBAL,
      W_SESSION,
      W_CMD,
      W_TPL
    } wkind_e;

    function void predict_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                bit [NS-1:0] final_pend, bit [NS-1:0] ing_open,
                                output logic [1:0] resp, output wkind_e kind,
                                output logic [12:0] tpl_addr);
      int a;
      int s;
      int w;
      a = int'(addr) & 32'hFFFC;
      resp = RESP_SLVERR;
      kind = W_NONE;
      tpl_addr = '0;
      if (a >= 'h8 && a <= 'h28) begin
        kind = W_GLOBAL;
      end else if (a >= int'(SESS_BASE) && a < int'(SESS_BASE) + NS * 64) begin
        s = (a - int'(SESS_BASE)) / 64;
        w = (a % 64) / 4;
        if (w < 8 && closed_now(s)) begin
          kind = W_SESSION;
        end else if (w == 8) begin
          case (data[1:0])
            CMD_VALUE_OPEN:
            if (closed_now(
                    s
                ) && !stub.spec_busy[s] && !stub.in_flight[s] && !ing_open[s] &&
                    !final_pend[s]) begin
              kind = W_CMD;
            end
            CMD_VALUE_CLOSE:
            if (stub.status[s].state == TCP_ESTABLISHED ||
                stub.status[s].state == TCP_CLOSE_WAIT) begin
              kind = W_CMD;
            end
            CMD_VALUE_ABORT: if (stub.status[s].state != TCP_CLOSED) kind = W_CMD;
            default: ;
          endcase
        end
      end else if (a >= int'(TPL_DESC_BASE) && a < int'(TPL_DESC_BASE) + 16 * 32) begin
        if ((a % 32) <= int'(TPL_VALID)) begin
          kind = W_TPL;
          tpl_addr = 13'(a - int'(TPL_DESC_BASE));
        end
      end else if (a >= int'(TPL_DATA_BASE) && a < int'(TPL_DATA_BASE) + 16 * 256) begin
        kind = W_TPL;
        tpl_addr = 13'(a - int'(TPL_DATA_BASE) + 'h1000);
      end
      if (strb != 4'hF) begin
        kind = W_NONE;
      end
      if (kind != W_NONE) begin
        resp = RESP_OKAY;
      end
    endfunction

    function void apply_write(logic [15:0] addr, logic [31:0] data, wkind_e kind);
      int a;
      a = int'(addr) & 32'hFFFC;
      case (kind)
        W_GLOBAL: global_word[a/4] = data & global_mask(a / 4);
        W_SESSION: begin
          int s;
          int w;
          s = (a - int'(SESS_BASE)) / 64;
          w = (a % 64) / 4;
          sess_word[s][w] = data & sess_mask(w);
        end
        W_CMD: begin
          int s;
          s = (a - int'(SESS_BASE)) / 64;
          if (data[1:0] == CMD_VALUE_OPEN) begin
            open_pend[s] = 1'b1;
          end
        end
        default:  ;
      endcase
    endfunction

    // Expected read, from the model and the stand-in state
    function void predict_read(logic [15:0] addr, bit [NS-1:0] evt_pend, bit [NS-1:0] ing_open,
                               bit egr_busy, output logic [31:0] data, output logic [1:0] resp);
      int a;
      a = int'(addr) & 32'hFFFC;
      data = '0;
      resp = RESP_OKAY;
      if (a <= 'h28) begin
        data = global_word[a/4];
        if (a == int'(REG_STATUS)) begin
          data[STATUS_EVT_PEND_BIT] = |evt_pend;
          data[STATUS_ING_OPEN_BIT] = |ing_open;
          data[STATUS_EGR_BUSY_BIT] = egr_busy;
        end
      end else if (a >= int'(REG_CNT_BASE) && a < int'(REG_CNT_BASE) + 4 * NUM_COUNTERS) begin
        int i;
        i = (a - int'(REG_CNT_BASE)) / 4;
        if (i >= int'(CNT_ORDER_DROP_BASE)) begin
          data = order_drops[i-int'(CNT_ORDER_DROP_BASE)];
        end else begin
          data = stub.counter_model[i];
        end
      end else if (a >= int'(REG_REFUSED_BASE) && a < int'(REG_REFUSED_BASE) + 4 * NUM_ARM_REFUSALS)
      begin
        data = stub.refused_model[(a-int'(REG_REFUSED_BASE))/4];
      end else if (a >= int'(SESS_BASE) && a < int'(SESS_BASE) + NS * 64) begin
        int s;
        int w;
        sess_status_t st;
        s  = (a - int'(SESS_BASE)) / 64;
        w  = (a % 64) / 4;
        st = stub.status[s];
        case (w)
          0, 1, 2, 3, 4, 5, 6, 7: data = sess_word[s][w];
          8: resp = RESP_SLVERR;
          9: begin
            data[3:0] = st.state;
            data[STATE_ARMED_BIT] = stub.spec_busy[s];
            data[STATE_IN_FLIGHT_BIT] = stub.in_flight[s];
            data[STATE_INGRESS_OPEN_BIT] = ing_open[s];
            data[STATE_CLOSE_PEND_BIT] = st.close_pending;
            data[STATE_EVT_PEND_BIT] = evt_pend[s];
            data[STATE_OPEN_PEND_BIT] = open_pend[s];
          end
          10: data = {10'd0, stub.rec_free[s], 3'd0, stub.bank_free[s]};
          11: data = st.snd_una;
          12: data = st.snd_nxt;
          13: data = st.rcv_nxt;
          14: data = st.snd_wnd;
          default: data = {12'd0, st.peer_wscale, st.eff_mss};
        endcase
      end else begin
        resp = RESP_SLVERR;
      end
    endfunction

    // Configuration outputs against the model
    function void check_outputs();
      global_cfg_t cfg;
      cfg = vif.cfg;
      if (cfg.local_mac != {global_word[3][15:0], global_word[2]} ||
          cfg.rcv_wnd != global_word[4][15:0] || cfg.rcv_wscale != global_word[4][19:16] ||
          cfg.ip_ttl != global_word[5][7:0] || cfg.rto_init != global_word[6][15:0] ||
          cfg.rto_max != global_word[7][15:0] || cfg.retry_limit != global_word[8][3:0] ||
          cfg.time_wait != global_word[9][15:0] || cfg.resv_limit != global_word[10][15:0]) begin
        fail("cfg_o differs from the register model");
      end
      for (int s = 0; s < NS; s++) begin
        sess_cfg_t c;
        c = vif.sess_cfg[s];
        if (c.remote_mac != {sess_word[s][1][15:0], sess_word[s][0]} ||
            c.local_ip != sess_word[s][2] || c.remote_ip != sess_word[s][3] ||
            c.local_port != sess_word[s][4][15:0] || c.remote_port != sess_word[s][4][31:16] ||
            c.vlan_tci != sess_word[s][5][15:0] || c.vlan_en != sess_word[s][5][16] ||
            c.mss != sess_word[s][6][15:0] || c.iss != sess_word[s][7] ||
            c.rcv_wscale != sess_word[s][6][MSS_WSCALE_LSB+:4] ||
            c.wscale_en != sess_word[s][6][MSS_WSCALE_EN_BIT]) begin
          fail($sformatf("sess_cfg_o[%0d] differs from the register model", s));
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // Event stream consumer
  class event_monitor;
    virtual host_if vif;
    int unsigned ready_percent = 100;
    bit stalled = 0;
    int unsigned got[NS][NUM_EVT_CODES];
    logic [7:0] got_reason[NS][NUM_EVT_CODES];
    evt_out_t log[$];
    int unsigned beats_of[NUM_EVT_CODES];
    int unsigned merged_of[NUM_EVT_CODES];
    int unsigned saturated_of[NUM_EVT_CODES];

    function new(virtual host_if vif);
      this.vif = vif;
      foreach (beats_of[c]) begin
        beats_of[c] = 0;
        merged_of[c] = 0;
        saturated_of[c] = 0;
      end
      clear();
    endfunction

    // Print the cover counts of every code
    function void report_covers();
      for (int c = 0; c < NUM_EVT_CODES; c++) begin
        evt_code_e code;
        code = evt_code_e'(c);
        $display("  cover event %s %0d", code.name(), beats_of[c]);
        $display("  cover event merged %s %0d", code.name(), merged_of[c]);
      end
    endfunction

    function void clear();
      for (int s = 0; s < NS; s++) begin
        for (int c = 0; c < NUM_EVT_CODES; c++) begin
          got[s][c] = 0;
          got_reason[s][c] = '0;
        end
      end
      log.delete();
    endfunction

    function void drive();
      vif.evt_ready <= !stalled && chance(ready_percent);
    endfunction

    function void sample ();
      if (vif.rst_n && vif.evt_valid && vif.evt_ready) begin
        got[vif.evt.session][vif.evt.code] += vif.evt.count;
        got_reason[vif.evt.session][vif.evt.code] |= vif.evt.reason;
        log.push_back(vif.evt);
        beats_of[vif.evt.code]++;
        if (vif.evt.count > 1) begin
          merged_of[vif.evt.code]++;
        end
        if (vif.evt.count == '1) begin
          saturated_of[vif.evt.code]++;
        end
      end
    endfunction

    function int unsigned consumed(int s, evt_code_e code);
      return got[s][code];
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // Order packets
  class order_packet;
    session_t session;
    byte unsigned data[$];
    int bad_beat = -1;
    logic [7:0] bad_keep;
    bit kill_target = 0;
    logic [63:0] tag;
    int unsigned first_at;
    int unsigned last_at;

    function int beats();
      return (data.size() + 7) / 8;
    endfunction

    function logic [7:0] keep(int beat);
      int left;
      if (beat == bad_beat) begin
        return bad_keep;
      end
      left = data.size() - 8 * beat;
      return left >= 8 ? 8'hFF : 8'((9'd1 << left) - 9'd1);
    endfunction

    function logic [63:0] word(int beat);
      logic [63:0] w;
      w = {$urandom, $urandom};
      for (int i = 0; i < 8; i++) begin
        if (8 * beat + i < data.size()) begin
          w[8*i+:8] = data[8*beat+i];
        end
      end
      return w;
    endfunction
  endclass

  class order_driver;
    virtual host_if vif;
    int unsigned gap_percent = 20;
    int unsigned stall_cycles = 0;
    bit [NS-1:0] kill_armed;
    logic [63:0] kill_tag[NS];

    function new(virtual host_if vif);
      this.vif   = vif;
      kill_armed = '0;
    endfunction

    task automatic send(order_packet p);
      for (int b = 0; b < p.beats(); b++) begin
        while (chance(
            gap_percent
        )) begin
          @(negedge vif.clk);
        end
        if (b == 1 && p.kill_target) begin
          repeat (stall_cycles) @(negedge vif.clk);
        end
        vif.o_tvalid = 1'b1;
        vif.o_tdata  = p.word(b);
        vif.o_tkeep  = p.keep(b);
        vif.o_tlast  = b == p.beats() - 1;
        vif.o_tdest  = p.session;
        do @(posedge vif.clk); while (!vif.o_tready);
        if (b == 0) begin
          p.first_at = cycle;
          if (p.kill_target) begin
            kill_armed[p.session] = 1'b1;
            kill_tag[p.session]   = p.word(0);
          end
        end
        p.last_at = cycle;
        @(negedge vif.clk);
        vif.o_tvalid = 1'b0;
        vif.o_tdata  = {$urandom, $urandom};
        vif.o_tkeep  = 8'($urandom);
        vif.o_tlast  = 1'($urandom);
        vif.o_tdest  = 5'($urandom);
      end
    endtask
  endclass

  // Conditions of every session for one run of packets
  typedef struct {
    tcp_state_e state;
    bit close_pending;
    bit spec_busy;
    int unsigned bank_free;
    int unsigned rec_free;
    int unsigned mss;
    seq_t tail;
  } conditions_t;

  // Ingress decisions and commits, in port order
  class ingress_model;
    conditions_t cond[NS];
    order_packet packets[$];
    commit_t expected[$];
    order_packet expected_packet[$];
    int unsigned drops[NS][4];
    int unsigned admitted[NS];

    function void evaluate(int unsigned kills[NS]);
      int unsigned free_bytes[NS];
      int unsigned free_records[NS];
      seq_t tail[NS];
      bit killed[NS];
      expected.delete();
      expected_packet.delete();
      for (int s = 0; s < NS; s++) begin
        free_bytes[s] = cond[s].bank_free;
        free_records[s] = cond[s].rec_free;
        tail[s] = cond[s].tail;
        killed[s] = 0;
        admitted[s] = 0;
        for (int r = 0; r < 4; r++) begin
          drops[s][r] = 0;
        end
      end
      foreach (packets[i]) begin
        order_packet p;
        int s;
        bit format_ok;
        p = packets[i];
        s = p.session;
        format_ok = p.bad_beat < 0 && p.data.size() <= int'(cond[s].mss);
        if (killed[s]) begin
          drops[s][ODROP_STATE]++;
        end else if (cond[s].state != TCP_ESTABLISHED || cond[s].close_pending) begin
          drops[s][ODROP_STATE]++;
        end else if (cond[s].spec_busy) begin
          drops[s][ODROP_SPEC]++;
        end else if (free_bytes[s] < cond[s].mss || free_records[s] == 0) begin
          drops[s][ODROP_ROOM]++;
        end else begin
          bit first_ok;
          int unsigned first_bytes;
          first_bytes = p.data.size() >= 8 ? 8 : p.data.size();
          first_ok = p.bad_beat != 0 &&
              (first_bytes < cond[s].mss || (first_bytes == cond[s].mss && p.beats() == 1));
          if (first_ok) begin
            admitted[s]++;
          end
          if (p.kill_target && kills[s] != 0) begin
            drops[s][ODROP_STATE]++;
            killed[s] = 1;
          end else if (!format_ok) begin
            drops[s][ODROP_OVERMSS]++;
          end else begin
            commit_t c;
            c = '{
                valid: 1'b1,
                session: session_t'(s),
                seq: tail[s],
                len: len_t'(p.data.size()),
                sum: payload_sum(p.data)
            };
            expected.push_back(c);
            expected_packet.push_back(p);
            tail[s] += p.data.size();
            free_bytes[s] -= p.data.size();
            free_records[s]--;
          end
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // Received-payload frames
  class rx_frame;
    session_t session;
    byte unsigned data[$];
    bit good;
    bit overflowed = 0;
    int overflow_beat = -1;
    int lead = -1;
    int unsigned last_at;
  endclass

  class payload_driver;
    virtual host_if vif;
    int unsigned gap_min = 4;
    int unsigned gap_max = 12;
    int unsigned verdict_max = 20;
    int unsigned verdict_due[$];
    bit verdict_good[$];
    int unsigned last_due = 0;
    int unsigned refused = 0;

    function new(virtual host_if vif);
      this.vif = vif;
    endfunction

    task automatic send(rx_frame f);
      int beats;
      beats = (f.data.size() + 7) / 8;
      repeat (rnd(gap_min, gap_max)) @(negedge vif.clk);

      // Reserve the whole frame a cycle ahead of its first beat, or drop it untouched
      if (f.data.size() > vif.egr_room) begin
        f.overflowed = 1;
        refused++;
        return;
      end
      vif.egr_resv_valid = 1'b1;
      vif.egr_resv_len = len_t'(f.data.size());
      @(negedge vif.clk);
      vif.egr_resv_valid = 1'b0;

      // Schedule a verdict that comes lead cycles before the last beat
      if (f.lead >= 0) begin
        last_due = (cycle + beats - f.lead - 1 > last_due) ? cycle + beats - f.lead - 1 :
            last_due + 1;
        verdict_due.push_back(last_due);
        verdict_good.push_back(f.good);
      end
      for (int b = 0; b < beats; b++) begin
        rx_pay_t p;
        int left;
        left = f.data.size() - 8 * b;
        p.session = f.session;
        p.first = b == 0;
        p.last = b == beats - 1;
        p.keep = left >= 8 ? 8'hFF : 8'((9'd1 << left) - 9'd1);
        p.data = {$urandom, $urandom};
        for (int i = 0; i < 8 && i < left; i++) begin
          p.data[8*i+:8] = f.data[8*b+i];
        end
        vif.pay_valid = 1'b1;
        vif.pay = p;
        @(negedge vif.clk);
      end

      // Fill the beat with noise while it is not valid, which the egress must ignore
      vif.pay_valid = 1'b0;
      vif.pay = rx_pay_t'({$urandom, $urandom, $urandom});
      f.last_at = cycle;
      if (f.lead < 0) begin
        last_due = (cycle + rnd(1, verdict_max) > last_due) ? cycle + rnd(1, verdict_max) :
            last_due + 1;
        verdict_due.push_back(last_due);
        verdict_good.push_back(f.good);
      end
    endtask

    function void drive();
      vif.verdict <= '0;
      if (verdict_due.size() != 0 && verdict_due[0] <= cycle) begin
        vif.verdict <= '{valid: 1'b1, good: verdict_good[0]};
        void'(verdict_due.pop_front());
        void'(verdict_good.pop_front());
      end
    endfunction
  endclass

  // Output frames against the input frames, and the overflow rule
  class egress_scoreboard;
    virtual host_if vif;
    rx_frame to_write[$];
    rx_frame sent[$];
    rx_frame current;
    byte unsigned out_data[$];
    bit out_active = 0;
    session_t out_dest;
    int unsigned out_frames = 0;
    int unsigned overflows = 0;
    int unsigned matched = 0;
    int unsigned truncated = 0;
    int unsigned absent = 0;
    int unsigned stored_beats = 0;
    int unsigned out_beats = 0;
    int unsigned open_frames = 0;
    int unsigned ready_percent = 100;
    bit ready_hold = 0;
    bit prev_beat = 0;
    bit prev_first = 0;
    int unsigned prev_out = 0;
    int unsigned prev_stored = 0;
    int unsigned prev_open = 0;
    int current_beat = 0;

    // Cycle of every verdict and last beat, paired in order to measure the lead
    int unsigned verdict_at[$];
    int unsigned last_beat_at[$];
    int unsigned late_verdicts = 0;
    int unsigned lead_count[3];

    function new(virtual host_if vif);
      this.vif = vif;
      foreach (lead_count[i]) lead_count[i] = 0;
    endfunction

    function void add(rx_frame f);
      to_write.push_back(f);
      sent.push_back(f);
    endfunction

    function void drive();
      vif.rx_tready <= !ready_hold && chance(ready_percent);
    endfunction

    // Called at each rising edge with the values of the ending cycle
    function void sample ();
      if (!vif.rst_n) begin
        return;
      end

      prev_beat = 0;
      prev_out  = out_beats;
      prev_open = open_frames;

      if (vif.pay_valid) begin
        if (vif.pay.first) begin
          do current = to_write.pop_front(); while (current.overflowed && to_write.size() != 0);
          current_beat = 0;
        end
        current_beat++;
        if (vif.pay.last) begin
          last_beat_at.push_back(cycle);
        end
        prev_stored = stored_beats;
        prev_beat   = 1;
        prev_first  = vif.pay.first;
        if (!current.overflowed) begin
          stored_beats++;
          if (vif.pay.first) begin
            open_frames++;
          end
        end
      end

      if (vif.verdict.valid) begin
        verdict_at.push_back(cycle);
      end
      while (verdict_at.size() != 0 && last_beat_at.size() != 0) begin
        int unsigned v;
        int unsigned l;
        v = verdict_at.pop_front();
        l = last_beat_at.pop_front();
        if (v > l) begin
          late_verdicts++;
        end else begin
          lead_count[(l-v>2)?2 : l-v]++;
        end
      end

      if (vif.rx_tvalid && vif.rx_tready) begin
        out_beats++;
        if (!out_active) begin
          out_active = 1;
          out_dest   = vif.rx_tdest;
          out_data.delete();
        end else if (vif.rx_tdest != out_dest) begin
          fail("tdest changed inside a frame");
        end
        for (int i = 0; i < 8; i++) begin
          if (vif.rx_tkeep[i]) begin
            out_data.push_back(vif.rx_tdata[8*i+:8]);
          end
        end
        if (!vif.rx_tlast && vif.rx_tkeep != 8'hFF) begin
          fail("partial keep before the last beat");
        end
        if (vif.rx_tlast) begin
          out_active = 0;
          open_frames--;
          check_frame(vif.rx_tuser);
        end
      end
    endfunction

    function bit prefix_of(rx_frame f);
      if (out_dest != f.session || out_data.size() > f.data.size()) begin
        return 0;
      end
      foreach (out_data[i]) begin
        if (out_data[i] != f.data[i]) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // Frames before the output one may be missing only if they overflowed
    function void check_frame(bit tuser);
      out_frames++;
      while (sent.size() != 0) begin
        rx_frame f;
        f = sent.pop_front();
        if (!f.overflowed) begin
          if (!prefix_of(f) || out_data.size() != f.data.size()) begin
            fail($sformatf("egress frame %0d differs from the one sent", out_frames));
          end else if (tuser != f.good) begin
            fail($sformatf("egress frame %0d tuser %0d, verdict %0d", out_frames, tuser, f.good));
          end
          matched++;
          return;
        end
        if (prefix_of(f)) begin
          if (tuser || out_data.size() == f.data.size() || out_data.size() % 8 != 0) begin
            fail("overflowed frame delivered whole or marked good");
          end
          truncated++;
          return;
        end
        absent++;
      end
      fail("egress frame with no frame sent");
    endfunction

    // Frames sent but neither delivered nor dropped
    function int unsigned outstanding();
      return sent.size();
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // Exact model of the event queue for the injected ports
  class event_model;
    int unsigned count[NS][NUM_EVT_CODES];
    logic [7:0] reason[NS][NUM_EVT_CODES];
    evt_t held[$];
    int last = NS - 1;
    int unsigned beats = 0;
    bit prev_valid = 0;
    bit prev_ready = 0;

    function void clear();
      for (int s = 0; s < NS; s++) begin
        for (int c = 0; c < NUM_EVT_CODES; c++) begin
          count[s][c]  = 0;
          reason[s][c] = '0;
        end
      end
      held.delete();
      last = NS - 1;
      prev_valid = 0;
      prev_ready = 0;
    endfunction

    function void step(virtual host_if vif);
      evt_t e[3];

      // A beat loaded in the previous cycle came from the table before its arrivals
      if (vif.evt_valid && (!prev_valid || prev_ready)) begin
        check_pop(vif.evt);
      end
      prev_valid = vif.evt_valid;
      prev_ready = vif.evt_ready;

      foreach (held[i]) begin
        count[held[i].session][held[i].code]++;
        reason[held[i].session][held[i].code] |= held[i].reason;
      end
      held.delete();
      e[0] = vif.tcp_evt;
      e[1] = vif.rtx_evt;
      e[2] = vif.spec_evt;
      for (int i = 0; i < 3; i++) begin
        if (e[i].valid) begin
          held.push_back(e[i]);
        end
      end
    endfunction

    function void check_pop(evt_out_t beat);
      int s;
      int c;
      s = -1;
      for (int k = 1; k <= NS && s < 0; k++) begin
        int cand;
        cand = (last + k) % NS;
        for (int code = 0; code < NUM_EVT_CODES; code++) begin
          if (count[cand][code] != 0) begin
            s = cand;
            break;
          end
        end
      end
      beats++;
      if (s < 0) begin
        fail("event beat with nothing pending in the model");
        return;
      end
      c = 0;
      while (count[s][c] == 0) begin
        c++;
      end
      if (beat.session != s || beat.code != c) begin
        fail($sformatf(
             "event beat session %0d code %0d, model expects %0d code %0d",
             beat.session,
             beat.code,
             s,
             c
             ));
      end
      if (beat.count != (count[s][c] > 255 ? 255 : count[s][c]) || beat.reason != reason[s][c])
      begin
        fail($sformatf(
             "event beat session %0d code %0d count %0d reason %h, model %0d %h",
             s,
             c,
             beat.count,
             beat.reason,
             count[s][c],
             reason[s][c]
             ));
      end
      count[beat.session][beat.code] = 0;
      reason[beat.session][beat.code] = '0;
      last = beat.session;
    endfunction

    function int unsigned pending();
      int unsigned total;
      total = held.size();
      for (int s = 0; s < NS; s++) begin
        for (int c = 0; c < NUM_EVT_CODES; c++) begin
          total += count[s][c];
        end
      end
      return total;
    endfunction
  endclass

endpackage
