// One-read one-write RAM wrapper, synchronous read of one cycle
module ond_ram_1r1w #(
  parameter int unsigned Width = 38,
  parameter int unsigned Depth = 128,
  parameter int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [Width-1:0]     rd_data_o,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [Width-1:0]     wr_data_i
);
endmodule
