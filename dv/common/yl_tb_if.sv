// Testbench port bundles

interface yl_axil_if (
  input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [2:0]  arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
endinterface

interface yl_axis_if (
  input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [7:0]  tkeep;
  logic        tlast;
  logic [4:0]  tdest;
  logic        tuser;
endinterface

interface yl_xgmii_if (
  input logic clk
);
  logic [63:0] d;
  logic [7:0]  c;
endinterface

interface yl_strat_if (
  input logic clk
);
  logic        valid;
  logic        ready;
  logic [1:0]  op;
  logic [4:0]  session;
  logic [3:0]  template_id;
  logic [1:0]  field;
  logic [63:0] value;
  logic        rsp_valid;
  logic [1:0]  rsp_op;
  logic        rsp_accepted;
  logic [3:0]  rsp_reason;
  logic        disarm;
endinterface

interface yl_evt_if (
  input logic clk
);
  logic       valid;
  logic       ready;
  logic [4:0] session;
  logic [2:0] code;
  logic [7:0] reason;
  logic [7:0] count;
endinterface

interface yl_misc_if (
  input logic clk
);
  logic        rst_n;
  logic        tick;
  logic [31:0] sched_data_req;
  logic        sched_probe_valid;
endinterface
