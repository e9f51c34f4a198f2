// AXI4-Lite master

class yl_axil_master;
  virtual yl_axil_if vif;
  int unsigned max_delay = 3;
  int unsigned ready_percent = 70;
  // Far above any response time of the register file, so only a hung port trips it
  int unsigned handshake_limit = 20000;
  semaphore lock;
  int unsigned writes;
  int unsigned reads;

  function new(virtual yl_axil_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 0;
    vif.awaddr  <= 0;
    vif.awprot  <= 0;
    vif.wvalid  <= 0;
    vif.wdata   <= 0;
    vif.wstrb   <= 0;
    vif.bready  <= 0;
    vif.arvalid <= 0;
    vif.araddr  <= 0;
    vif.arprot  <= 0;
    vif.rready  <= 0;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Stop the test when a handshake has waited past the limit
  function void check_wait(ref int unsigned waited, input string what);
    waited++;
    if (waited > handshake_limit) begin
      $display("TEST FAILED: no AXI4-Lite %s in %0d cycles", what, handshake_limit);
      $fatal(1, "TEST FAILED: AXI4-Lite handshake time-out");
    end
  endfunction

  task automatic write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    int unsigned waited_aw = 0;
    int unsigned waited_w = 0;
    int unsigned waited_b = 0;
    lock.get();

    // Send address and data in random order
    fork
      begin
        wait_cycles($urandom_range(max_delay));
        vif.awvalid <= 1;
        vif.awaddr  <= addr;
        vif.awprot  <= 3'($urandom);
        do begin
          @(posedge vif.clk);
          check_wait(waited_aw, "awready");
        end while (!vif.awready);
        vif.awvalid <= 0;
      end
      begin
        wait_cycles($urandom_range(max_delay));
        vif.wvalid <= 1;
        vif.wdata  <= data;
        vif.wstrb  <= 4'hF;
        do begin
          @(posedge vif.clk);
          check_wait(waited_w, "wready");
        end while (!vif.wready);
        vif.wvalid <= 0;
      end
    join

    // Take the response with random backpressure
    forever begin
      vif.bready <= ($urandom_range(99) < ready_percent);
      @(posedge vif.clk);
      if (vif.bvalid && vif.bready) break;
      check_wait(waited_b, "bvalid");
    end
    resp = vif.bresp;
    vif.bready <= 0;
    writes++;
    lock.put();
  endtask

  task automatic read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int unsigned waited_ar = 0;
    int unsigned waited_r = 0;
    lock.get();
    wait_cycles($urandom_range(max_delay));
    vif.arvalid <= 1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'($urandom);
    do begin
      @(posedge vif.clk);
      check_wait(waited_ar, "arready");
    end while (!vif.arready);
    vif.arvalid <= 0;
    forever begin
      vif.rready <= ($urandom_range(99) < ready_percent);
      @(posedge vif.clk);
      if (vif.rvalid && vif.rready) break;
      check_wait(waited_r, "rvalid");
    end
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    reads++;
    lock.put();
  endtask
endclass
