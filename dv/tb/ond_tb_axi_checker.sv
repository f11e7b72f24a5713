// Protocol checks on the DUT's AXI4 manager port
module ond_tb_axi_checker
  import ond_tb_pkg::*;
#(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned IdWidth = 4,
    parameter int unsigned MaxOutstanding = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   enable_i,
    input logic [    IdWidth-1:0] awid_i,
    input logic [           63:0] awaddr_i,
    input logic [            7:0] awlen_i,
    input logic [            2:0] awsize_i,
    input logic [            1:0] awburst_i,
    input logic [            3:0] awcache_i,
    input logic [            2:0] awprot_i,
    input logic                   awvalid_i,
    input logic                   awready_i,
    input logic [  DataWidth-1:0] wdata_i,
    input logic [DataWidth/8-1:0] wstrb_i,
    input logic                   wlast_i,
    input logic                   wvalid_i,
    input logic                   wready_i,
    input logic                   bvalid_i,
    input logic                   bready_i,
    input logic [    IdWidth-1:0] arid_i,
    input logic [           63:0] araddr_i,
    input logic [            7:0] arlen_i,
    input logic [            2:0] arsize_i,
    input logic [            1:0] arburst_i,
    input logic [            3:0] arcache_i,
    input logic [            2:0] arprot_i,
    input logic                   arvalid_i,
    input logic                   arready_i,
    input logic                   rlast_i,
    input logic                   rvalid_i,
    input logic                   rready_i
);

  localparam int unsigned Bytes = DataWidth / 8;
  localparam logic [2:0] FullSize = 3'($clog2(Bytes));

  `define TB_AXI_CHECK(name, prop) \
    name : assert property (@(posedge clk_i) disable iff (!rst_ni || !enable_i) (prop)) \
      else begin \
        ond_tb_report::failed++; \
        ond_tb_report::protocol_failures++; \
        $display("FAIL: AXI4 manager check %s at %0t", `"name`", $time); \
      end

  function automatic bit crosses_4k(logic [63:0] addr, logic [7:0] length);
    logic [63:0] first = addr & ~64'(Bytes - 1);
    logic [63:0] last = first + 64'(Bytes) * (64'(length) + 1) - 1;
    return first[63:12] != last[63:12];
  endfunction

  // STABILITY
  `TB_AXI_CHECK(aw_stable, awvalid_i && !awready_i |=> awvalid_i && $stable
                           ({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i}))
  `TB_AXI_CHECK(w_stable, wvalid_i && !wready_i |=> wvalid_i && $stable({wdata_i, wstrb_i, wlast_i}
                                                                           ))
  `TB_AXI_CHECK(ar_stable, arvalid_i && !arready_i |=> arvalid_i && $stable
                           ({arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i}))

  // BURST SHAPE
  `TB_AXI_CHECK(aw_length, awvalid_i |-> awlen_i < 8'd16)
  `TB_AXI_CHECK(aw_incr, awvalid_i |-> awburst_i == 2'b01)
  `TB_AXI_CHECK(aw_full_size, awvalid_i |-> awsize_i == FullSize)
  `TB_AXI_CHECK(aw_4k, awvalid_i |-> !crosses_4k(awaddr_i, awlen_i))
  `TB_AXI_CHECK(aw_attributes,
                awvalid_i |-> awid_i == '0 && awcache_i == 4'b0011 && awprot_i == 3'b000)
  `TB_AXI_CHECK(ar_length, arvalid_i |-> arlen_i < 8'd16)
  `TB_AXI_CHECK(ar_incr, arvalid_i |-> arburst_i == 2'b01)
  `TB_AXI_CHECK(ar_full_size, arvalid_i |-> arsize_i == FullSize)
  `TB_AXI_CHECK(ar_4k, arvalid_i |-> !crosses_4k(araddr_i, arlen_i))
  `TB_AXI_CHECK(ar_attributes,
                arvalid_i |-> arid_i == '0 && arcache_i == 4'b0011 && arprot_i == 3'b000)

  // KNOWN CONTROLS
  `TB_AXI_CHECK(controls_known, !$isunknown({awvalid_i, wvalid_i, bready_i, arvalid_i, rready_i}))

  // OUTSTANDING TRANSACTIONS
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_outstanding  <= 0;
      writes_outstanding <= 0;
    end else begin
      reads_outstanding <= reads_outstanding + int'(arvalid_i && arready_i)
                           - int'(rvalid_i && rready_i && rlast_i);
      writes_outstanding <= writes_outstanding + int'(awvalid_i && awready_i)
                            - int'(bvalid_i && bready_i);
    end
  end

  `TB_AXI_CHECK(reads_limit, reads_outstanding <= MaxOutstanding)
  `TB_AXI_CHECK(writes_limit, writes_outstanding <= MaxOutstanding)

  // QUIET IN RESET
  reset_quiet :
  assert property (@(posedge clk_i) disable iff (!enable_i)
                                 !rst_ni |-> !awvalid_i && !wvalid_i && !arvalid_i && !bready_i && !rready_i)
  else begin
    ond_tb_report::failed++;
    ond_tb_report::protocol_failures++;
    $display("FAIL: AXI4 manager valid or ready high in reset at %0t", $time);
  end

  `undef TB_AXI_CHECK

endmodule
