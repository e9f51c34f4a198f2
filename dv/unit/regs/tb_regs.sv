// Register header comparison

module tb_regs;
  import yl_pkg::*;
  import yl_reg_pkg::*;

  import "DPI-C" function int yl_hdr_count();
  import "DPI-C" function string yl_hdr_name(input int index);
  import "DPI-C" function longint unsigned yl_hdr_value(input int index);
  import "DPI-C" function int unsigned yl_hdr_cnt_reg(input int unsigned index);
  import "DPI-C" function int unsigned yl_hdr_refused_reg(input int unsigned reason);
  import "DPI-C" function int unsigned yl_hdr_sess_reg(
    input int unsigned session,
    input int unsigned reg_offset
  );
  import "DPI-C" function int unsigned yl_hdr_tpl_desc_reg(
    input int unsigned tpl,
    input int unsigned reg_offset
  );
  import "DPI-C" function int unsigned yl_hdr_tpl_data_reg(
    input int unsigned tpl,
    input int unsigned byte_offset
  );

  localparam string HeaderPath = "sw/yl_toe_regs.h";
  localparam string PackagePath = "rtl/yl_reg_pkg.sv";
  localparam int unsigned WatchdogCycles = 10000;

  logic clk = 1'b0;
  int unsigned cycles = 0;

  always #5 clk = !clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  class header_checker;
    longint unsigned value[string];
    bit checked[string];
    int errors;
    int compared;

    // Load the table the C side built from the header
    function void load();
      for (int i = 0; i < yl_hdr_count(); i++) begin
        value[yl_hdr_name(i)] = yl_hdr_value(i);
      end
      $display("regs: %0d constants from the header", value.num());
    endfunction

    function void error(string what);
      $display("regs: %s", what);
      errors++;
    endfunction

    function void check(string name, longint unsigned expected);
      compared++;
      if (!value.exists(name)) begin
        error($sformatf("%s missing from the header", name));
      end else if (value[name] != expected) begin
        error($sformatf("%s is 0x%0h in the header, 0x%0h in the package", name, value[name],
                        expected));
      end
      checked[name] = 1'b1;
    endfunction

    function void check_value(string what, longint unsigned got, longint unsigned expected);
      compared++;
      if (got != expected) begin
        error($sformatf("%s gives 0x%0h, package gives 0x%0h", what, got, expected));
      end
    endfunction

    // Every constant of the header must have been compared
    function void check_coverage();
      foreach (value[name]) begin
        if (!checked.exists(name)) begin
          error($sformatf("%s is in the header but not compared", name));
        end
      end
    endfunction

    // Every plain define in the header file must be in the C table
    function void check_file();
      int fd;
      string line;
      int defines;
      fd = $fopen(HeaderPath, "r");
      if (fd == 0) begin
        error($sformatf("cannot open %s", HeaderPath));
        return;
      end
      defines = 0;
      while ($fgets(
          line, fd
      )) begin
        string name;
        int stop;
        if (line.len() < 12 || line.substr(0, 10) != "#define YL_") begin
          continue;
        end
        stop = 8;
        while (stop < line.len() && line[stop] != " " && line[stop] != "(" && line[stop] != "\n")
        begin
          stop++;
        end
        name = line.substr(8, stop - 1);
        if (stop < line.len() && line[stop] == "(") begin
          continue;
        end
        if (name == "YL_TOE_REGS_H") begin
          continue;
        end
        defines++;
        if (!value.exists(name)) begin
          error($sformatf("%s is defined in the header but not in the table", name));
        end
      end
      $fclose(fd);
      $display("regs: %0d plain defines in %s", defines, HeaderPath);
    endfunction

    // Every constant of the register package must have been compared under its header name
    function void check_package();
      int fd;
      string line;
      int constants;
      fd = $fopen(PackagePath, "r");
      if (fd == 0) begin
        error($sformatf("cannot open %s", PackagePath));
        return;
      end
      constants = 0;
      while ($fgets(
          line, fd
      )) begin
        string name;
        string header_name;
        int equals;
        int stop;
        int start;
        if (line.len() < 14 || line.substr(0, 11) != "  localparam") begin
          continue;
        end
        equals = 0;
        while (equals < line.len() && line[equals] != "=") begin
          equals++;
        end
        stop = equals - 1;
        while (stop > 0 && line[stop] == " ") begin
          stop--;
        end
        start = stop;
        while (start > 0 && line[start-1] != " ") begin
          start--;
        end
        name = line.substr(start, stop);
        constants++;

        // Keep the builder-side address bit out, software never sees it
        if (name == "TPL_WR_DATA_BIT") begin
          continue;
        end
        header_name = {"YL_", name};
        if (name.len() > 10 && name.substr(0, 9) == "CMD_VALUE_") begin
          header_name = {"YL_CMD_", name.substr(10, name.len() - 1)};
        end
        if (!checked.exists(header_name)) begin
          error($sformatf("%s of the package has no compared header constant %s", name,
                          header_name));
        end
      end
      $fclose(fd);
      $display("regs: %0d constants in %s", constants, PackagePath);
    endfunction
  endclass

  // Walk every value of one enum and compare it with YL_<name> of the header
  class enum_walker #(
      type E = evt_code_e
  );
    static function void walk(header_checker header, string label, string skip = "");
      E item;
      int n;
      item = item.first();
      n = 0;
      forever begin
        if (item.name() != skip) begin
          header.check({"YL_", item.name()}, longint'(item));
          n++;
        end
        if (item == item.last()) begin
          break;
        end
        item = item.next();
      end
      $display("regs: %0d values of %s", n, label);
    endfunction
  endclass

  // Fields of one register must fit in 32 bits and must not overlap
  class field_checker;
    logic [63:0] used;
    string register;
    header_checker header;

    function new(header_checker header, string register);
      this.header = header;
      this.register = register;
      used = '0;
    endfunction

    function void add(string field, int unsigned lsb, int unsigned width);
      logic [63:0] bits;
      bits = ((64'd1 << width) - 64'd1) << lsb;
      header.compared++;
      if (width == 0 || lsb + width > 32) begin
        header.error($sformatf("%s.%s at [%0d +: %0d] leaves the word", register, field, lsb,
                               width));
      end else if ((bits & used) != 0) begin
        header.error($sformatf("%s.%s at [%0d +: %0d] overlaps another field", register, field,
                               lsb, width));
      end
      used |= bits;
    endfunction
  endclass

  header_checker header;

  task automatic check_layouts();
    field_checker f;
    f = new(header, "ID");
    f.add("minor", 0, ID_MINOR_W);
    f.add("major", ID_MAJOR_LSB, ID_MAJOR_W);
    f.add("block", ID_BLOCK_LSB, ID_BLOCK_W);
    f = new(header, "RCV_WND");
    f.add("window", 0, RCV_WND_W);
    f.add("scale", RCV_WND_SCALE_LSB, RCV_WND_SCALE_W);
    f = new(header, "STATUS");
    f.add("evt_pend", STATUS_EVT_PEND_BIT, 1);
    f.add("ing_open", STATUS_ING_OPEN_BIT, 1);
    f.add("egr_busy", STATUS_EGR_BUSY_BIT, 1);
    f = new(header, "PORTS");
    f.add("local", 0, PORT_W);
    f.add("remote", PORTS_REMOTE_LSB, PORT_W);
    f = new(header, "VLAN");
    f.add("tci", 0, VLAN_TCI_W);
    f.add("enable", VLAN_EN_BIT, 1);
    f = new(header, "MSS");
    f.add("mss", 0, MSS_W);
    f.add("wscale", MSS_WSCALE_LSB, RCV_WND_SCALE_W);
    f.add("wscale_en", MSS_WSCALE_EN_BIT, 1);
    f = new(header, "STATE");
    f.add("state", 0, STATE_CONN_W);
    f.add("armed", STATE_ARMED_BIT, 1);
    f.add("in_flight", STATE_IN_FLIGHT_BIT, 1);
    f.add("ingress_open", STATE_INGRESS_OPEN_BIT, 1);
    f.add("close_pending", STATE_CLOSE_PEND_BIT, 1);
    f.add("evt_pending", STATE_EVT_PEND_BIT, 1);
    f.add("open_pending", STATE_OPEN_PEND_BIT, 1);
    f = new(header, "ROOM");
    f.add("bytes", 0, ROOM_BYTES_W);
    f.add("records", ROOM_RECORDS_LSB, ROOM_RECORDS_W);
    f = new(header, "PEER");
    f.add("mss", 0, PEER_MSS_W);
    f.add("wscale", PEER_WSCALE_LSB, PEER_WSCALE_W);
    f = new(header, "FIELD");
    f.add("offset", FIELD_OFFSET_LSB, FIELD_OFFSET_W);
    f.add("width", FIELD_WIDTH_LSB, FIELD_WIDTH_W);
    f.add("enable", FIELD_EN_BIT, 1);

    // Check that each field holds the largest value it reports
    header.check_value("ROOM bytes holds BANK_BYTES", BANK_BYTES >> ROOM_BYTES_W, 0);
    header.check_value("ROOM records holds NUM_RECORDS", NUM_RECORDS >> ROOM_RECORDS_W, 0);
    header.check_value("STATE holds every connection state", $bits(tcp_state_e), STATE_CONN_W);
    header.check_value("CMD holds every command", $bits(cmd_op_e), CMD_W);
    header.check_value("LEN holds TEMPLATE_BYTES", TEMPLATE_BYTES >> DESC_LEN_W, 0);
    header.check_value("FIELD width holds FIELD_MAX_BYTES", FIELD_MAX_BYTES >> FIELD_WIDTH_W, 0);
    header.check_value("FIELD offset reaches every payload byte",
                       (TEMPLATE_BYTES - 1) >> FIELD_OFFSET_W, 0);
    header.check_value("arm refusal counters hold every nonzero reason", NUM_ARM_REFUSALS,
                       REFUSE_BAD_FIELD);
  endtask

  // Compare the header's ID with release 1.0 of block "YL"
  task automatic check_release();
    longint unsigned block;
    longint unsigned major;
    longint unsigned minor;
    longint unsigned word;
    block = header.value["YL_ID_BLOCK"];
    major = header.value["YL_ID_MAJOR"];
    minor = header.value["YL_ID_MINOR"];
    word  = (block << header.value["YL_ID_BLOCK_LSB"]) | (major << header.value["YL_ID_MAJOR_LSB"])
        | minor;
    header.compared += 3;
    if (block != 64'h594C) begin
      header.error($sformatf("YL_ID_BLOCK is 0x%0h, expected 0x594C", block));
    end
    if (major != 1 || minor != 0) begin
      header.error($sformatf("the header gives release %0d.%0d, expected 1.0", major, minor));
    end
    if (word != header.value["YL_ID_VALUE"]) begin
      header.error($sformatf("YL_ID_VALUE is 0x%0h, its fields give 0x%0h",
                             header.value["YL_ID_VALUE"], word));
    end
    $display("regs: ID 0x%08h, block 0x%04h, release %0d.%0d", word, block, major, minor);
  endtask

  initial begin
    header = new();
    repeat (2) @(posedge clk);
    header.load();
    header.check_file();

    $display("regs: global registers");
    header.check("YL_ID_VALUE", ID_VALUE);
    header.check("YL_ID_BLOCK", ID_BLOCK);
    header.check("YL_ID_MAJOR", ID_MAJOR);
    header.check("YL_ID_MINOR", ID_MINOR);
    header.check("YL_ID_MAJOR_LSB", ID_MAJOR_LSB);
    header.check("YL_ID_BLOCK_LSB", ID_BLOCK_LSB);
    header.check("YL_ID_MINOR_W", ID_MINOR_W);
    header.check("YL_ID_MAJOR_W", ID_MAJOR_W);
    header.check("YL_ID_BLOCK_W", ID_BLOCK_W);
    header.check("YL_AXIL_ADDR_W", AXIL_ADDR_W);
    header.check("YL_AXIL_DATA_W", AXIL_DATA_W);
    header.check("YL_REG_ID", REG_ID);
    header.check("YL_REG_STATUS", REG_STATUS);
    header.check("YL_REG_LOCAL_MAC_LO", REG_LOCAL_MAC_LO);
    header.check("YL_REG_LOCAL_MAC_HI", REG_LOCAL_MAC_HI);
    header.check("YL_REG_RCV_WND", REG_RCV_WND);
    header.check("YL_REG_IP_TTL", REG_IP_TTL);
    header.check("YL_REG_RTO_INIT", REG_RTO_INIT);
    header.check("YL_REG_RTO_MAX", REG_RTO_MAX);
    header.check("YL_REG_RETRY_LIMIT", REG_RETRY_LIMIT);
    header.check("YL_REG_TIME_WAIT", REG_TIME_WAIT);
    header.check("YL_REG_RESV_LIMIT", REG_RESV_LIMIT);
    header.check("YL_STATUS_EVT_PEND_BIT", STATUS_EVT_PEND_BIT);
    header.check("YL_STATUS_ING_OPEN_BIT", STATUS_ING_OPEN_BIT);
    header.check("YL_STATUS_EGR_BUSY_BIT", STATUS_EGR_BUSY_BIT);
    header.check("YL_RCV_WND_SCALE_LSB", RCV_WND_SCALE_LSB);

    $display("regs: counters");
    header.check("YL_REG_CNT_BASE", REG_CNT_BASE);
    header.check("YL_CNT_RX_FRAMES", CNT_RX_FRAMES);
    header.check("YL_CNT_TX_FRAMES", CNT_TX_FRAMES);
    header.check("YL_CNT_RX_DROP_BASE", CNT_RX_DROP_BASE);
    header.check("YL_CNT_ORDER_DROP_BASE", CNT_ORDER_DROP_BASE);
    header.check("YL_NUM_COUNTERS", NUM_COUNTERS);
    header.check("YL_REG_REFUSED_BASE", REG_REFUSED_BASE);
    header.check("YL_NUM_ARM_REFUSALS", NUM_ARM_REFUSALS);
    header.check("YL_NUM_RX_DROPS", NUM_RX_DROPS);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      header.check_value($sformatf("YL_REG_CNT(%0d)", i), yl_hdr_cnt_reg(i), REG_CNT_BASE + 4 * i);
    end
    for (int r = 1; r <= NUM_ARM_REFUSALS; r++) begin
      header.check_value($sformatf("YL_REG_REFUSED(%0d)", r), yl_hdr_refused_reg(r),
                         REG_REFUSED_BASE + 4 * (r - 1));
    end

    $display("regs: enums");
    enum_walker#(rx_drop_e)::walk(header, "rx_drop_e");
    enum_walker#(order_drop_e)::walk(header, "order_drop_e");
    enum_walker#(refuse_e)::walk(header, "refuse_e");
    enum_walker#(tcp_state_e)::walk(header, "tcp_state_e");
    enum_walker#(evt_code_e)::walk(header, "evt_code_e");
    enum_walker#(cmd_op_e)::walk(header, "cmd_op_e", "CMD_NONE");
    header.check("YL_CMD_OPEN", CMD_VALUE_OPEN);
    header.check("YL_CMD_CLOSE", CMD_VALUE_CLOSE);
    header.check("YL_CMD_ABORT", CMD_VALUE_ABORT);
    header.check("YL_EVT_RTX_TIMEOUT_BIT", EVT_RTX_TIMEOUT_BIT);
    header.check("YL_EVT_RTX_FAST_BIT", EVT_RTX_FAST_BIT);

    $display("regs: session registers");
    header.check("YL_NUM_SESSIONS", NUM_SESSIONS);
    header.check("YL_SESS_BASE", SESS_BASE);
    header.check("YL_SESS_STRIDE", SESS_STRIDE);
    header.check("YL_SESS_REMOTE_MAC_LO", SESS_REMOTE_MAC_LO);
    header.check("YL_SESS_REMOTE_MAC_HI", SESS_REMOTE_MAC_HI);
    header.check("YL_SESS_LOCAL_IP", SESS_LOCAL_IP);
    header.check("YL_SESS_REMOTE_IP", SESS_REMOTE_IP);
    header.check("YL_SESS_PORTS", SESS_PORTS);
    header.check("YL_SESS_VLAN", SESS_VLAN);
    header.check("YL_SESS_MSS", SESS_MSS);
    header.check("YL_SESS_ISS", SESS_ISS);
    header.check("YL_SESS_CMD", SESS_CMD);
    header.check("YL_SESS_STATE", SESS_STATE);
    header.check("YL_SESS_ROOM", SESS_ROOM);
    header.check("YL_SESS_SND_UNA", SESS_SND_UNA);
    header.check("YL_SESS_SND_NXT", SESS_SND_NXT);
    header.check("YL_SESS_RCV_NXT", SESS_RCV_NXT);
    header.check("YL_SESS_SND_WND", SESS_SND_WND);
    header.check("YL_SESS_PEER", SESS_PEER);
    header.check("YL_PORTS_REMOTE_LSB", PORTS_REMOTE_LSB);
    header.check("YL_VLAN_EN_BIT", VLAN_EN_BIT);
    header.check("YL_ROOM_RECORDS_LSB", ROOM_RECORDS_LSB);
    header.check("YL_PEER_WSCALE_LSB", PEER_WSCALE_LSB);
    header.check("YL_MSS_WSCALE_LSB", MSS_WSCALE_LSB);
    header.check("YL_MSS_WSCALE_EN_BIT", MSS_WSCALE_EN_BIT);
    header.check("YL_STATE_ARMED_BIT", STATE_ARMED_BIT);
    header.check("YL_STATE_IN_FLIGHT_BIT", STATE_IN_FLIGHT_BIT);
    header.check("YL_STATE_INGRESS_OPEN_BIT", STATE_INGRESS_OPEN_BIT);
    header.check("YL_STATE_CLOSE_PEND_BIT", STATE_CLOSE_PEND_BIT);
    header.check("YL_STATE_EVT_PEND_BIT", STATE_EVT_PEND_BIT);
    header.check("YL_STATE_OPEN_PEND_BIT", STATE_OPEN_PEND_BIT);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      for (int r = 0; r < SESS_STRIDE; r += 4) begin
        header.check_value($sformatf("YL_SESS_REG(%0d, 0x%0h)", s, r), yl_hdr_sess_reg(s, r),
                           SESS_BASE + SESS_STRIDE * s + r);
      end
    end

    $display("regs: templates");
    header.check("YL_NUM_TEMPLATES", NUM_TEMPLATES);
    header.check("YL_TPL_DESC_BASE", TPL_DESC_BASE);
    header.check("YL_TPL_DESC_STRIDE", TPL_DESC_STRIDE);
    header.check("YL_TPL_DESC_WORDS", TPL_DESC_WORDS);
    header.check("YL_TPL_LEN", TPL_LEN);
    header.check("YL_TPL_FIELD0", TPL_FIELD0);
    header.check("YL_TPL_FIELD_STRIDE", TPL_FIELD_STRIDE);
    header.check("YL_TPL_VALID", TPL_VALID);
    header.check("YL_TPL_DATA_BASE", TPL_DATA_BASE);
    header.check("YL_TPL_DATA_STRIDE", TPL_DATA_STRIDE);
    header.check("YL_FIELD_OFFSET_LSB", FIELD_OFFSET_LSB);
    header.check("YL_FIELD_WIDTH_LSB", FIELD_WIDTH_LSB);
    header.check("YL_FIELD_EN_BIT", FIELD_EN_BIT);
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int r = 0; r < TPL_DESC_STRIDE; r += 4) begin
        header.check_value($sformatf("YL_TPL_DESC_REG(%0d, 0x%0h)", t, r), yl_hdr_tpl_desc_reg(
                           t, r), TPL_DESC_BASE + TPL_DESC_STRIDE * t + r);
      end
      for (int b = 0; b < TPL_DATA_STRIDE; b += 4) begin
        header.check_value($sformatf("YL_TPL_DATA_REG(%0d, %0d)", t, b), yl_hdr_tpl_data_reg(t, b),
                           TPL_DATA_BASE + TPL_DATA_STRIDE * t + b);
      end
    end

    $display("regs: field widths");
    header.check("YL_MAC_HI_W", MAC_HI_W);
    header.check("YL_RCV_WND_W", RCV_WND_W);
    header.check("YL_RCV_WND_SCALE_W", RCV_WND_SCALE_W);
    header.check("YL_IP_TTL_W", IP_TTL_W);
    header.check("YL_TIMER_W", TIMER_W);
    header.check("YL_RETRY_LIMIT_W", RETRY_LIMIT_W);
    header.check("YL_PORT_W", PORT_W);
    header.check("YL_VLAN_TCI_W", VLAN_TCI_W);
    header.check("YL_MSS_W", MSS_W);
    header.check("YL_CMD_W", CMD_W);
    header.check("YL_STATE_CONN_W", STATE_CONN_W);
    header.check("YL_ROOM_BYTES_W", ROOM_BYTES_W);
    header.check("YL_ROOM_RECORDS_W", ROOM_RECORDS_W);
    header.check("YL_PEER_MSS_W", PEER_MSS_W);
    header.check("YL_PEER_WSCALE_W", PEER_WSCALE_W);
    header.check("YL_DESC_LEN_W", DESC_LEN_W);
    header.check("YL_FIELD_OFFSET_W", FIELD_OFFSET_W);
    header.check("YL_FIELD_WIDTH_W", FIELD_WIDTH_W);
    check_layouts();

    $display("regs: reset values and responses");
    header.check("YL_RESET_RCV_WND", RESET_RCV_WND);
    header.check("YL_RESET_RCV_WSCALE", RESET_RCV_WSCALE);
    header.check("YL_RESET_IP_TTL", RESET_IP_TTL);
    header.check("YL_RESET_RTO_INIT", RESET_RTO_INIT);
    header.check("YL_RESET_RTO_MAX", RESET_RTO_MAX);
    header.check("YL_RESET_RETRY_LIMIT", RESET_RETRY_LIMIT);
    header.check("YL_RESET_TIME_WAIT", RESET_TIME_WAIT);
    header.check("YL_RESET_RESV_LIMIT", RESET_RESV_LIMIT);
    header.check("YL_RESET_SESS_MSS", RESET_SESS_MSS);
    header.check("YL_RESP_OKAY", RESP_OKAY);
    header.check("YL_RESP_SLVERR", RESP_SLVERR);

    $display("regs: release");
    check_release();

    header.check_coverage();
    header.check_package();
    $display("regs: %0d comparisons, %0d errors", header.compared, header.errors);
    if (header.errors != 0) begin
      $display("TEST FAILED: %0d header constants disagree with the package", header.errors);
      $fatal(1, "header mismatch");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
