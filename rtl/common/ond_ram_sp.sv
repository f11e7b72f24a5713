// Single-port RAM wrapper, synchronous read of one cycle
module ond_ram_sp #(
  parameter int unsigned Width = 38,
  parameter int unsigned Depth = 1280,
  parameter int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);
endmodule
