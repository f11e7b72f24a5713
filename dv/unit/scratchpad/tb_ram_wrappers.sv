module tb_ram_wrappers #(
  parameter int unsigned Seed = 1
) (
  input  logic        clk_i,
  input  logic        run_i,
  output int unsigned passed_o,
  output int unsigned failed_o
);

  localparam int unsigned NumRams = 4;
  localparam int unsigned MaxDepth = 2560;
  localparam int unsigned MaxWidth = 70;

  // Width and depth of each case: flop 1R1W, macro 1R1W over 2x2 tiles,
  // flop single port, macro single port over two tiles in depth
  localparam int unsigned Widths[NumRams] = '{30, 70, 30, 38};
  localparam int unsigned Depths[NumRams] = '{64, 256, 64, 2560};

  typedef logic [MaxWidth-1:0] word_t;

  logic        rd_en  [NumRams];
  int unsigned rd_addr[NumRams];
  word_t       rd_data[NumRams];
  logic        wr_en  [NumRams];
  int unsigned wr_addr[NumRams];
  word_t       wr_data[NumRams];

  ond_ram_1r1w #(
    .Width(30),
    .Depth(64)
  ) u_flop_1r1w (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en[0]),
    .rd_addr_i(6'(rd_addr[0])),
    .rd_data_o(rd_data[0][29:0]),
    .wr_en_i  (wr_en[0]),
    .wr_addr_i(6'(wr_addr[0])),
    .wr_data_i(wr_data[0][29:0])
  );

  ond_ram_1r1w #(
    .Width(70),
    .Depth(256)
  ) u_macro_1r1w (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en[1]),
    .rd_addr_i(8'(rd_addr[1])),
    .rd_data_o(rd_data[1][69:0]),
    .wr_en_i  (wr_en[1]),
    .wr_addr_i(8'(wr_addr[1])),
    .wr_data_i(wr_data[1][69:0])
  );

  ond_ram_sp #(
    .Width(30),
    .Depth(64)
  ) u_flop_sp (
    .clk_i  (clk_i),
    .en_i   (rd_en[2] || wr_en[2]),
    .we_i   (wr_en[2]),
    .addr_i (6'(wr_en[2] ? wr_addr[2] : rd_addr[2])),
    .wdata_i(wr_data[2][29:0]),
    .rdata_o(rd_data[2][29:0])
  );

  ond_ram_sp #(
    .Width(38),
    .Depth(2560)
  ) u_macro_sp (
    .clk_i  (clk_i),
    .en_i   (rd_en[3] || wr_en[3]),
    .we_i   (wr_en[3]),
    .addr_i (12'(wr_en[3] ? wr_addr[3] : rd_addr[3])),
    .wdata_i(wr_data[3][37:0]),
    .rdata_o(rd_data[3][37:0])
  );

  int unsigned random_state;

  function automatic int unsigned random_word();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic word_t random_data(int unsigned width);
    word_t value;
    value = {random_word(), random_word(), random_word()};
    return value & ((word_t'(1) << width) - 1);
  endfunction

  word_t model  [NumRams][MaxDepth];
  bit    written[NumRams][MaxDepth];
  bit    expect_valid[NumRams];
  word_t expect_data [NumRams];

  initial begin
    random_state = 32'h27d4eb2f ^ Seed;
    passed_o = 0;
    failed_o = 0;
    for (int unsigned ram = 0; ram < NumRams; ram++) begin
      rd_en[ram] = 1'b0;
      wr_en[ram] = 1'b0;
      rd_addr[ram] = 0;
      wr_addr[ram] = 0;
      wr_data[ram] = '0;
      expect_valid[ram] = 1'b0;
      issued_valid[ram] = 1'b0;
      for (int unsigned address = 0; address < MaxDepth; address++) begin
        written[ram][address] = 1'b0;
      end
    end
  end

  // Inputs change just after the clock edge and data are checked at the
  // falling edge, while the next request is already on the ports. Reads of an
  // address written in the same cycle are left out, as the macros do not
  // define them.
  bit    issued_valid[NumRams];
  word_t issued_data [NumRams];

  always @(negedge clk_i) begin
    for (int unsigned ram = 0; ram < NumRams; ram++) begin
      word_t mask;
      mask = (word_t'(1) << Widths[ram]) - 1;
      if (expect_valid[ram]) begin
        if ((rd_data[ram] & mask) === expect_data[ram]) begin
          passed_o++;
        end else begin
          failed_o++;
          $display("FAIL RAM case %0d read %h, expected %h", ram, rd_data[ram] & mask,
                   expect_data[ram]);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    #1;
    for (int unsigned ram = 0; ram < NumRams; ram++) begin
      expect_valid[ram] = issued_valid[ram];
      expect_data[ram] = issued_data[ram];
      issued_valid[ram] = 1'b0;
      rd_en[ram] = 1'b0;
      wr_en[ram] = 1'b0;
      if (run_i) begin
        rd_addr[ram] = random_word() % Depths[ram];
        wr_addr[ram] = random_word() % Depths[ram];
        wr_data[ram] = random_data(Widths[ram]);
        rd_en[ram]   = random_word() % 2 == 0;
        wr_en[ram]   = random_word() % 2 == 0;
        if (ram >= 2 && rd_en[ram]) wr_en[ram] = 1'b0;
        if (wr_en[ram] && rd_addr[ram] == wr_addr[ram]) rd_en[ram] = 1'b0;
        if (rd_en[ram] && written[ram][rd_addr[ram]]) begin
          issued_valid[ram] = 1'b1;
          issued_data[ram]  = model[ram][rd_addr[ram]];
        end
        if (wr_en[ram]) begin
          model[ram][wr_addr[ram]]   = wr_data[ram];
          written[ram][wr_addr[ram]] = 1'b1;
        end
      end
    end
  end

endmodule
