// Single-port RAM wrapper, synchronous read of one cycle
`include "ond_assert.svh"

module ond_ram_sp #(
  parameter int unsigned Width = 38,
  parameter int unsigned Depth = 1280,
  parameter int unsigned AddrWidth = $clog2(Depth)
) (
  input  logic                 clk_i,
  input  logic                 en_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroAddrWidth = 11;
  localparam int unsigned MaxFlopBits = 4096;

  if (Width * Depth > MaxFlopBits) begin : gen_macro
    localparam int unsigned NumColumns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned PaddedWidth = NumColumns * MacroWidth;
    localparam int unsigned NumEntries = 1 << RowWidth;  // rows rounded up to a power of two
    localparam int unsigned SliceWidth = 8;  // read bits per copy of the row select
    localparam int unsigned NumSlices = (Width + SliceWidth - 1) / SliceWidth;

    logic [PaddedWidth-1:0]                  write_word;
    logic [ NumEntries-1:0][PaddedWidth-1:0] read_words;
    logic [   RowWidth-1:0]                  row;
    logic [  NumSlices-1:0][   RowWidth-1:0] rd_row_copy_q;

    assign write_word = PaddedWidth'(wdata_i);

    // Row of the last read selects the output, as the macros hold their data.
    // Each slice of the read word has its own copy of the row, so the select
    // does not fan out to the whole word from one register.
    if (NumRows > 1) begin : gen_rows
      assign row = RowWidth'(addr_i >> MacroAddrWidth);

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          rd_row_copy_q <= {NumSlices{row}};
        end
      end
    end else begin : gen_one_row
      assign row           = '0;
      assign rd_row_copy_q = '0;
    end

    for (genvar row_index = 0; row_index < NumRows; row_index++) begin : gen_row
      for (genvar column = 0; column < NumColumns; column++) begin : gen_column
        fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i && row == RowWidth'(row_index)),
          .we_in  (we_i),
          .addr_in(MacroAddrWidth'(addr_i)),
          .wd_in  (write_word[column*MacroWidth+:MacroWidth]),
          .rd_out (read_words[row_index][column*MacroWidth+:MacroWidth])
        );
      end
    end

    for (genvar row_index = NumRows; row_index < NumEntries; row_index++) begin : gen_spare_row
      assign read_words[row_index] = '0;
    end

    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice
      localparam int unsigned Low = slice * SliceWidth;
      localparam int unsigned Bits = (Width - Low < SliceWidth) ? Width - Low : SliceWidth;

      assign rdata_o[Low+:Bits] = read_words[rd_row_copy_q[slice]][Low+:Bits];
    end

  end else begin : gen_flops
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checks stay enabled because the wrapper has no reset.
  logic rst_ni;
  assign rst_ni = 1'b1;

  if (Depth < (1 << AddrWidth)) begin : gen_range_check
    `OND_ASSERT(AddressInRange, en_i |-> addr_i < AddrWidth'(Depth))
  end
  `OND_ASSERT_KNOWN(ControlKnown, 1'b1, {en_i, we_i})
`endif

endmodule
