// Testbench side of the sampler's ports, apart from the entropy port
interface ond_smp_tb_if (
    input logic clk
);
  logic        rst_n;
  logic        checks_en;

  logic [ 7:0] s_axil_awaddr;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [ 7:0] s_axil_araddr;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready;

  logic        in_valid;
  logic        in_ready;
  logic [63:0] in_share0;
  logic [63:0] in_share1;
  logic        in_last;

  logic        out_valid;
  logic        out_ready;
  logic [31:0] out_share0;
  logic [31:0] out_share1;
  logic        out_last;
  logic        out_error;

  // observed only
  logic        entropy_valid;
  logic        entropy_ready;

  logic        irq;
endinterface
