// Order, payload, event and strategy port agents

class yl_order;
  int unsigned session;
  bytes_t      data;
  bit          bad_keep;
  int          verdict = -1;
  int unsigned stalls;
  longint      first_cycle = -1;
  longint      last_cycle = -1;
endclass

class yl_order_driver;
  virtual yl_axis_if vif;
  mailbox #(yl_order) pending;
  mailbox #(yl_order) started;
  mailbox #(yl_order) done;
  int unsigned gap_percent = 30;
  int unsigned beats;
  int unsigned stall_cycles;
  int unsigned longest_stall;
  bit          busy;

  function new(virtual yl_axis_if vif);
    this.vif = vif;
    pending  = new();
    started  = new();
    done     = new();
  endfunction

  function void idle();
    vif.tvalid <= 0;
    vif.tdata  <= 0;
    vif.tkeep  <= 0;
    vif.tlast  <= 0;
    vif.tdest  <= 0;
    vif.tuser  <= 0;
  endfunction

  task automatic run();
    yl_order order;
    forever begin
      pending.get(order);
      busy = 1;
      send(order);
      busy = 0;
    end
  endtask

  function bit last_beat_has_lane(yl_order order, int lane);
    return (order.data.size() - 1) % 8 >= lane;
  endfunction

  task automatic send(yl_order order);
    int count;
    int stall;
    count = (order.data.size() + 7) / 8;
    for (int beat = 0; beat < count; beat++) begin
      bit [63:0] data;
      bit [7:0]  keep;
      data = 0;
      keep = 0;
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * beat + lane < order.data.size()) begin
          data[8*lane+:8] = order.data[8*beat+lane];
          keep[lane] = 1;
        end
      end

      // Leave a hole in the keep on request. A last beat of one or two bytes would still be
      // contiguous without lane 1, so the hole then goes into the beat before it.
      if (order.bad_keep) begin
        if (keep[2] && beat == count - 1) keep[1] = 0;
        if (!last_beat_has_lane(order, 2) && count > 1 && beat == count - 2) keep[3] = 0;
      end

      while ($urandom_range(99) < gap_percent) begin
        vif.tvalid <= 0;
        @(posedge vif.clk);
      end
      vif.tvalid <= 1;
      vif.tdata  <= data;
      vif.tkeep  <= keep;
      vif.tlast  <= (beat == count - 1);
      vif.tdest  <= 5'(order.session);
      stall = 0;
      do begin
        @(posedge vif.clk);
        if (!vif.tready) stall++;
      end while (!vif.tready);
      if (stall > longest_stall) longest_stall = stall;
      stall_cycles += stall;
      if (beat != 0) order.stalls += stall;
      beats++;
      if (beat == 0) begin
        order.first_cycle = now_cycle() - 1;
        started.put(order);
      end
    end
    order.last_cycle = now_cycle() - 1;
    vif.tvalid <= 0;
    vif.tlast  <= 0;
    done.put(order);
  endtask
endclass

class yl_rx_beat;
  int unsigned session;
  bit [63:0]   data;
  bit [7:0]    keep;
  bit          last;
  bit          good;
  longint      cycle;
endclass

class yl_payload_sink;
  virtual yl_axis_if vif;
  mailbox #(yl_rx_beat) beats;
  int unsigned ready_percent = 100;
  int unsigned count;

  function new(virtual yl_axis_if vif);
    this.vif = vif;
    beats = new();
  endfunction

  task automatic run();
    vif.tready <= 0;
    forever begin
      @(posedge vif.clk);
      if (vif.tvalid && vif.tready) begin
        yl_rx_beat beat;
        beat         = new();
        beat.session = vif.tdest;
        beat.data    = vif.tdata;
        beat.keep    = vif.tkeep;
        beat.last    = vif.tlast;
        beat.good    = vif.tuser;
        beat.cycle   = now_cycle() - 1;
        count++;
        beats.put(beat);
      end
      vif.tready <= ($urandom_range(99) < ready_percent);
    end
  endtask
endclass

class yl_event;
  int unsigned session;
  int unsigned code;
  bit [7:0]    reason;
  int unsigned count;
  longint      cycle;
endclass

class yl_event_sink;
  virtual yl_evt_if vif;
  mailbox #(yl_event) events;
  int unsigned ready_percent = 100;

  function new(virtual yl_evt_if vif);
    this.vif = vif;
    events = new();
  endfunction

  task automatic run();
    vif.ready <= 0;
    forever begin
      @(posedge vif.clk);
      if (vif.valid && vif.ready) begin
        yl_event item;
        item         = new();
        item.session = vif.session;
        item.code    = vif.code;
        item.reason  = vif.reason;
        item.count   = vif.count;
        item.cycle   = now_cycle() - 1;
        events.put(item);
      end
      vif.ready <= ($urandom_range(99) < ready_percent);
    end
  endtask
endclass

class yl_strat_request;
  int unsigned op;
  int unsigned session;
  int unsigned template_id;
  int unsigned field;
  bit [63:0]   value;
  bit          expect_accept;
  int unsigned expect_reason;
  longint      cycle;
  bit          answered;
  bit          accepted;
  int unsigned reason;

  // Presented in cycle at, or as soon as possible when negative
  longint      at = -1;

  // The environment model decides and checks the answer, allowed holds one bit per reason
  bit          model_checked;
  bit          strict = 1;
  bit [15:0]   allowed;
  bit          decided;
endclass

// Every request must be answered a fixed number of cycles later, in order
class yl_strat_driver;
  virtual yl_strat_if vif;
  virtual yl_misc_if misc;
  mailbox #(yl_strat_request) pending;
  yl_strat_request waiting[$];
  int unsigned latency;
  int unsigned requests;
  int unsigned responses;
  string       errors[$];

  function new(virtual yl_strat_if vif, virtual yl_misc_if misc, int unsigned latency);
    this.vif     = vif;
    this.misc    = misc;
    this.latency = latency;
    pending      = new();
  endfunction

  function void idle();
    vif.valid       <= 0;
    vif.op          <= 0;
    vif.session     <= 0;
    vif.template_id <= 0;
    vif.field       <= 0;
    vif.value       <= 0;
  endfunction

  task automatic run();
    yl_strat_request request;
    int reset_hold;
    forever begin
      @(posedge vif.clk);
      if (!misc.rst_n) reset_hold = RESET_RELEASE_EDGES;
      else if (reset_hold != 0) reset_hold--;
      if (reset_hold != 0 && vif.ready)
        errors.push_back($sformatf("cycle %0d: strat_ready_o high in reset", now_cycle() - 1));

      // Check the response of this cycle
      if (reset_hold == 0) begin
        longint cycle;
        cycle = now_cycle() - 1;
        if (vif.valid && !vif.ready) errors.push_back($sformatf("cycle %0d: strat_ready_o low", cycle));
        if (vif.rsp_valid) begin
          if (waiting.size() == 0) begin
            errors.push_back($sformatf("cycle %0d: response without a request", cycle));
          end else begin
            yl_strat_request head;
            head = waiting.pop_front();
            responses++;
            head.answered = 1;
            head.accepted = vif.rsp_accepted;
            head.reason   = vif.rsp_reason;
            if (cycle != head.cycle + latency)
              errors.push_back($sformatf("cycle %0d: response to the request of cycle %0d, latency %0d",
                                         cycle, head.cycle, cycle - head.cycle));
            if (vif.rsp_op != head.op[1:0])
              errors.push_back($sformatf("cycle %0d: response op %0d for a request op %0d", cycle,
                                         vif.rsp_op, head.op));
            if (!head.model_checked && (vif.rsp_accepted != head.expect_accept || (!head.expect_accept &&
                vif.rsp_reason != head.expect_reason[3:0])))
              errors.push_back($sformatf(
                  "cycle %0d: op %0d session %0d answered accepted %0b reason %0d, expected %0b reason %0d",
                  cycle, head.op, head.session, vif.rsp_accepted, vif.rsp_reason,
                  head.expect_accept, head.expect_reason));
          end
        end
        if (waiting.size() != 0 && cycle > waiting[0].cycle + latency)
          errors.push_back($sformatf("request of cycle %0d was never answered", waiting.pop_front().cycle));
        if (vif.valid && vif.ready) waiting.push_back(request);
      end

      // Hold a request that was not taken, and drop it when reset is asserted
      if (vif.valid && !vif.ready && misc.rst_n) begin
        request.cycle = now_cycle();
        continue;
      end

      // Present the next request, from the last cycle in reset on
      vif.valid <= 0;
      if (reset_hold <= 2 && pending.try_peek(request) && request.at <= now_cycle()) begin
        void'(pending.try_get(request));
        if (request.at >= 0 && request.at != now_cycle())
          errors.push_back($sformatf("request for cycle %0d presented in cycle %0d", request.at, now_cycle()));
        request.cycle = now_cycle();
        requests++;
        vif.valid       <= 1;
        vif.op          <= 2'(request.op);
        vif.session     <= 5'(request.session);
        vif.template_id <= 4'(request.template_id);
        vif.field       <= 2'(request.field);
        vif.value       <= request.value;
      end
    end
  endtask
endclass
