// One-read one-write RAM wrapper, synchronous read of one cycle
`include "ond_assert.svh"

module ond_ram_1r1w #(
  parameter int unsigned Width     = 38,
  parameter int unsigned Depth     = 128,
  parameter int unsigned AddrWidth = $clog2(Depth),
  parameter bit          UseMacro  = 1'b0
) (
  input  logic                 clk_i,
  input  logic                 rd_en_i,
  input  logic [AddrWidth-1:0] rd_addr_i,
  output logic [    Width-1:0] rd_data_o,
  input  logic                 wr_en_i,
  input  logic [AddrWidth-1:0] wr_addr_i,
  input  logic [    Width-1:0] wr_data_i
);

  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroAddrWidth = 7;
  localparam int unsigned MaxFlopBits = 4096;

  if (UseMacro || Width * Depth > MaxFlopBits) begin : gen_macro
    localparam int unsigned NumColumns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (NumRows > 1) ? $clog2(NumRows) : 1;
    localparam int unsigned PaddedWidth = NumColumns * MacroWidth;
    localparam int unsigned NumEntries = 1 << RowWidth;  // rows rounded up to a power of two

    logic [PaddedWidth-1:0]                  write_word;
    logic [ NumEntries-1:0][PaddedWidth-1:0] read_words;
    logic [   RowWidth-1:0]                  rd_row;
    logic [   RowWidth-1:0]                  wr_row;
    logic [   RowWidth-1:0]                  rd_row_q;

    assign write_word = PaddedWidth'(wr_data_i);

    // Row of the last read selects the output, as the macros hold their data.
    if (NumRows > 1) begin : gen_rows
      assign rd_row = RowWidth'(rd_addr_i >> MacroAddrWidth);
      assign wr_row = RowWidth'(wr_addr_i >> MacroAddrWidth);

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end
    end else begin : gen_one_row
      assign rd_row   = '0;
      assign wr_row   = '0;
      assign rd_row_q = '0;
    end

    for (genvar row = 0; row < NumRows; row++) begin : gen_row
      for (genvar column = 0; column < NumColumns; column++) begin : gen_column
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i && rd_row == RowWidth'(row)),
          .raddr_in (MacroAddrWidth'(rd_addr_i)),
          .rdata_out(read_words[row][column*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i && wr_row == RowWidth'(row)),
          .waddr_in (MacroAddrWidth'(wr_addr_i)),
          .wdata_in (write_word[column*MacroWidth+:MacroWidth]),
          .wmask_in ('1)
        );
      end
    end

    for (genvar row = NumRows; row < NumEntries; row++) begin : gen_spare_row
      assign read_words[row] = '0;
    end

    assign rd_data_o = Width'(read_words[rd_row_q]);

  end else begin : gen_flops
    logic [Width-1:0] memory_q  [Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        memory_q[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= memory_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checks stay enabled because the wrapper has no reset.
  logic rst_ni;
  assign rst_ni = 1'b1;

  if (Depth < (1 << AddrWidth)) begin : gen_range_check
    `OND_ASSERT(ReadAddressInRange, rd_en_i |-> rd_addr_i < AddrWidth'(Depth))
    `OND_ASSERT(WriteAddressInRange, wr_en_i |-> wr_addr_i < AddrWidth'(Depth))
  end
  `OND_ASSERT_KNOWN(ReadControlKnown, 1'b1, rd_en_i)
  `OND_ASSERT_KNOWN(WriteControlKnown, 1'b1, wr_en_i)
`endif

endmodule
