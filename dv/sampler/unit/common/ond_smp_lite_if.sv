// AXI4-Lite manager of a sampler unit testbench
interface ond_smp_lite_if (
    input logic clk
);
  import ond_smp_pkg::*;
  import ond_smp_unit_pkg::*;

  logic [LiteAddrWidth-1:0] awaddr;
  logic                     awvalid;
  logic                     awready;
  logic [LiteDataWidth-1:0] wdata;
  logic [              3:0] wstrb;
  logic                     wvalid;
  logic                     wready;
  logic [              1:0] bresp;
  logic                     bvalid;
  logic                     bready;
  logic [LiteAddrWidth-1:0] araddr;
  logic                     arvalid;
  logic                     arready;
  logic [LiteDataWidth-1:0] rdata;
  logic [              1:0] rresp;
  logic                     rvalid;
  logic                     rready;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    araddr  = '0;
    wdata   = '0;
    wstrb   = '0;
  end

  // WRITE
  // The order of the address and data channels is drawn per write, and so is
  // the delay before the response is taken.
  task automatic write(logic [7:0] address, logic [31:0] data, logic [3:0] strobes,
                       output logic [1:0] response);
    int unsigned order;
    bit aw_done;
    bit w_done;
    bit aw_fire;
    bit w_fire;
    order = $urandom_range(2);
    @(negedge clk);
    awaddr  = address;
    wdata   = data;
    wstrb   = strobes;
    awvalid = (order != 2);
    wvalid  = (order != 1);
    bready  = 1'b0;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!aw_done || !w_done) begin
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      @(posedge clk);
      #1;
      if (aw_fire) begin
        awvalid = 1'b0;
        aw_done = 1'b1;
      end
      if (w_fire) begin
        wvalid = 1'b0;
        w_done = 1'b1;
      end
      wvalid  = wvalid || (aw_done && !w_done);
      awvalid = awvalid || (w_done && !aw_done);
    end
    repeat ($urandom_range(2)) @(posedge clk);
    #1;
    bready = 1'b1;
    while (!bvalid) begin
      @(posedge clk);
      #1;
    end
    response = bresp;
    @(posedge clk);
    #1;
    bready = 1'b0;
  endtask

  task automatic expect_write(logic [7:0] address, logic [31:0] data, logic [1:0] expected,
                              string what);
    logic [1:0] response;
    write(address, data, 4'hF, response);
    check(response === expected, $sformatf("%s: response %0d expected %0d", what, response, expected
          ));
  endtask

  // READ
  task automatic read(logic [7:0] address, output logic [31:0] data);
    @(negedge clk);
    araddr  = address;
    arvalid = 1'b1;
    rready  = 1'b0;
    @(posedge clk);
    while (!arready) begin
      @(posedge clk);
    end
    #1;
    arvalid = 1'b0;
    repeat ($urandom_range(2)) @(posedge clk);
    #1;
    rready = 1'b1;
    while (!rvalid) begin
      @(posedge clk);
      #1;
    end
    data = rdata;
    check(rresp == 2'b00, "read OKAY");
    @(posedge clk);
    #1;
    rready = 1'b0;
  endtask

  task automatic expect_read(logic [7:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    read(address, data);
    check(data === expected, $sformatf("%s: read %h expected %h", what, data, expected));
  endtask

endinterface
