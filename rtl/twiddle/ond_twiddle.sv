// Two resident parameter sets: the 2.5n table in B banks and the constants
`include "ond_assert.svh"

module ond_twiddle
  import ond_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  // table reads of the compute path, data ReadLatency cycles later
  input  tw_req_t                        rd_i,
  input  tw_req_t                        rd_check_i,
  output operand_t     [   NumLanes-1:0] rd_data_o,
  // single reads of the fault checker, served when rd_i is idle
  input  logic                           chk_rd_valid_i,
  output logic                           chk_rd_ready_o,
  input  logic                           chk_rd_set_i,
  input  table_index_t                   chk_rd_index_i,
  output logic                           chk_rd_data_valid_o,
  output operand_t                       chk_rd_data_o,
  // table and constant writes of the parameter generator
  input  tw_wr_t                         wr_i,
  input  logic                           const_wr_valid_i,
  input  logic                           const_wr_set_i,
  input  param_const_t                   const_wr_i,
  input  logic         [    NumSets-1:0] set_validate_i,
  input  logic         [    NumSets-1:0] set_invalidate_i,
  // constants and state of both sets
  output param_const_t [    NumSets-1:0] const_o,
  output logic         [    NumSets-1:0] set_valid_o,
  // detectors
  input  logic                           stop_reports_i,  // from the job's first error
  output logic                           err_ecc_o,
  output logic         [    NumSets-1:0] err_ecc_sets_o,
  output logic                           err_counter_o,
  output logic         [LogNumLanes+1:0] ecc_corrected_o
);

  localparam int unsigned NumBanks = NumLanes;
  localparam int unsigned BankEntries = 1 << LaneIdWidth;  // one spare in the small build
  localparam int unsigned NumCopies = 2;  // primary, check
  localparam int unsigned CountWidth = LogNumLanes + 2;
  localparam int unsigned NumCoefConsts = 4;  // p, -p^-1, R^2, n^-1
  localparam int unsigned LogNCodeWidth = LogNWidth + ecc_width(LogNWidth);
  localparam int unsigned ConstSingles = NumSets * (NumCoefConsts + 1);
  localparam int unsigned SumWidth = CountWidth + 3;  // holds NumBanks + ConstSingles

  typedef logic [TwiddleAddrWidth-1:0] word_t;
  typedef logic [SlotWordWidth-1:0] code_t;
  typedef logic [LogNCodeWidth-1:0] log_n_code_t;

  typedef struct packed {
    logic                    set;
    logic [NumLanes-1:0]     lane_en;
    lane_id_t [NumLanes-1:0] bank;
    word_t [NumLanes-1:0]    word;
  } lane_map_t;

  typedef struct packed {
    logic                    set;
    logic [NumLanes-1:0]     lane_en;
    lane_id_t [NumLanes-1:0] bank;
  } lane_select_t;

  typedef struct packed {
    logic     valid;
    logic     set;
    lane_id_t bank;
  } single_select_t;

  typedef struct packed {
    coef_t    value;
    residue_t residue;
    logic     corrected;
    logic     uncorrectable;
  } decoded_t;

  function automatic lane_map_t map_request(tw_req_t request);
    lane_map_t map;
    map.set     = request.set;
    map.lane_en = request.valid ? request.lane_en : '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      map.bank[lane] = table_bank_of(request.index[lane]);
      map.word[lane] = table_word_of(request.set, request.index[lane]);
    end
    return map;
  endfunction

  // BANKS
  logic  bank_en   [NumBanks];
  logic  bank_we   [NumBanks];
  word_t bank_addr [NumBanks];
  code_t bank_wdata[NumBanks];
  code_t bank_rdata[NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    ond_ram_sp #(
      .Width    (SlotWordWidth),
      .Depth    (TwiddleBankDepth),
      .AddrWidth(TwiddleAddrWidth)
    ) u_bank (
      .clk_i  (clk_i),
      .en_i   (bank_en[bank]),
      .we_i   (bank_we[bank]),
      .addr_i (bank_addr[bank]),
      .wdata_i(bank_wdata[bank]),
      .rdata_o(bank_rdata[bank])
    );
  end

  // STAGE 1: MAP, CHECKER READ AND WRITE
  lane_map_t      rd_map_q   [NumCopies];
  single_select_t chk_1_q;
  word_t          chk_word_q;
  logic           wr_valid_q;
  lane_id_t       wr_bank_q;
  word_t          wr_word_q;
  code_t          wr_code;
  code_t          wr_code_q;
  logic           chk_accept;

  assign chk_rd_ready_o = !rd_i.valid && !wr_i.valid;
  assign chk_accept     = chk_rd_valid_i && chk_rd_ready_o;

  ond_secded_enc #(
    .DataWidth(CoefWidth),
    .CodeWidth(SlotWordWidth)
  ) u_table_encode (
    .data_i(wr_i.value),
    .code_o(wr_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_map_q[0] <= '0;
      rd_map_q[1] <= '0;
      chk_1_q     <= '0;
      wr_valid_q  <= 1'b0;
    end else begin
      rd_map_q[0]   <= map_request(rd_i);
      rd_map_q[1]   <= map_request(rd_check_i);
      chk_1_q.valid <= chk_accept;
      chk_1_q.set   <= chk_rd_set_i;
      chk_1_q.bank  <= table_bank_of(chk_rd_index_i);
      wr_valid_q    <= wr_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    chk_word_q <= table_word_of(chk_rd_set_i, chk_rd_index_i);
    wr_bank_q  <= table_bank_of(wr_i.index);
    wr_word_q  <= table_word_of(wr_i.set, wr_i.index);
    wr_code_q  <= wr_code;
  end

  // STAGE 2: PORT COMPARE AND BANK ACCESS
  logic  port_en   [NumCopies][NumBanks];
  word_t port_word [NumCopies][NumBanks];
  logic  port_mismatch;
  logic  [NumBanks-1:0] bank_read;

  always_comb begin
    for (int unsigned copy = 0; copy < NumCopies; copy++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        port_en[copy][bank]   = 1'b0;
        port_word[copy][bank] = '0;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (rd_map_q[copy].lane_en[lane] && rd_map_q[copy].bank[lane] == lane_id_t'(bank)) begin
            port_en[copy][bank] = 1'b1;
            port_word[copy][bank] |= rd_map_q[copy].word[lane];
          end
        end
      end
    end
  end

  // Lanes are compared as well as ports, because a broadcast merges the
  // words of several lanes into one address.
  always_comb begin
    port_mismatch = rd_map_q[0].lane_en != rd_map_q[1].lane_en
        || (rd_map_q[0].lane_en != '0 && rd_map_q[0].set != rd_map_q[1].set);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (rd_map_q[0].lane_en[lane] && (rd_map_q[0].bank[lane] != rd_map_q[1].bank[lane]
          || rd_map_q[0].word[lane] != rd_map_q[1].word[lane])) begin
        port_mismatch = 1'b1;
      end
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      port_mismatch |= port_en[0][bank] != port_en[1][bank]
          || port_word[0][bank] != port_word[1][bank];
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bank_wdata[bank] = wr_code_q;
      if (wr_valid_q && wr_bank_q == lane_id_t'(bank)) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = wr_word_q;
        bank_read[bank] = 1'b0;
      end else if (chk_1_q.valid && chk_1_q.bank == lane_id_t'(bank)) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b0;
        bank_addr[bank] = chk_word_q;
        bank_read[bank] = 1'b1;
      end else begin
        bank_en[bank]   = port_en[0][bank];
        bank_we[bank]   = 1'b0;
        bank_addr[bank] = port_word[0][bank];
        bank_read[bank] = port_en[0][bank];
      end
    end
  end

  lane_select_t                  rd_select_2_q [NumCopies];
  single_select_t                chk_2_q;
  logic                          poison_2_q;
  logic           [NumBanks-1:0] bank_read_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_select_2_q[0] <= '0;
      rd_select_2_q[1] <= '0;
      chk_2_q          <= '0;
      poison_2_q       <= 1'b0;
      bank_read_2_q    <= '0;
    end else begin
      for (int unsigned copy = 0; copy < NumCopies; copy++) begin
        rd_select_2_q[copy].set     <= rd_map_q[copy].set;
        rd_select_2_q[copy].lane_en <= rd_map_q[copy].lane_en;
        rd_select_2_q[copy].bank    <= rd_map_q[copy].bank;
      end
      chk_2_q       <= chk_1_q;
      poison_2_q    <= port_mismatch;
      bank_read_2_q <= bank_read;
    end
  end

  // STAGE 3: DECODE AND RESIDUE
  decoded_t decoded[BankEntries];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_decode
    coef_t    value;
    residue_t residue;
    logic     corrected;
    logic     uncorrectable;

    ond_secded_dec #(
      .DataWidth(CoefWidth),
      .CodeWidth(SlotWordWidth)
    ) u_decode (
      .code_i  (bank_rdata[bank]),
      .data_o  (value),
      .single_o(corrected),
      .double_o(uncorrectable)
    );

    ond_residue #(
      .Width(CoefWidth)
    ) u_residue (
      .value_i  (value),
      .residue_o(residue)
    );

    assign decoded[bank] = '{
            value: value,
            residue: residue,
            corrected: corrected,
            uncorrectable: uncorrectable
        };
  end

  for (genvar bank = NumBanks; bank < BankEntries; bank++) begin : gen_spare_bank
    assign decoded[bank] = '0;
  end

  lane_select_t                  rd_select_3_q [  NumCopies];
  single_select_t                chk_3_q;
  logic                          poison_3_q;
  logic           [NumBanks-1:0] bank_read_3_q;
  decoded_t                      decoded_3_q   [BankEntries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_select_3_q[0] <= '0;
      rd_select_3_q[1] <= '0;
      chk_3_q          <= '0;
      poison_3_q       <= 1'b0;
      bank_read_3_q    <= '0;
    end else begin
      rd_select_3_q <= rd_select_2_q;
      chk_3_q       <= chk_2_q;
      poison_3_q    <= poison_2_q || rd_select_2_q[0].set != rd_select_2_q[1].set;
      bank_read_3_q <= bank_read_2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    decoded_3_q <= decoded;
  end

  // STAGE 4: BANK TO LANE CROSSBAR
  operand_t [  NumLanes-1:0] lane_d;
  operand_t [  NumLanes-1:0] lane_q;
  operand_t                  chk_d;
  operand_t                  chk_q;
  logic                      chk_valid_q;
  logic                      select_mismatch;
  logic                      table_double;
  logic     [   NumSets-1:0] table_double_sets;
  logic     [CountWidth-1:0] table_corrected;

  always_comb begin
    select_mismatch = rd_select_3_q[0].lane_en != rd_select_3_q[1].lane_en
        || rd_select_3_q[0].bank != rd_select_3_q[1].bank;
    table_double = 1'b0;
    table_double_sets = '0;
    table_corrected = '0;

    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_id_t bank;
      bank         = rd_select_3_q[0].bank[lane];
      lane_d[lane] = '0;
      if (rd_select_3_q[0].lane_en[lane]) begin
        lane_d[lane].value   = decoded_3_q[bank].value;
        lane_d[lane].residue = decoded_3_q[bank].residue;
        lane_d[lane].poison  = decoded_3_q[bank].uncorrectable;
        if (decoded_3_q[bank].uncorrectable) begin
          table_double = 1'b1;
          table_double_sets[rd_select_3_q[0].set] = 1'b1;
        end
      end
      if (poison_3_q || select_mismatch) begin
        lane_d[lane].poison = 1'b1;
      end
    end

    chk_d = '{
        value: decoded_3_q[chk_3_q.bank].value,
        residue: decoded_3_q[chk_3_q.bank].residue,
        poison: decoded_3_q[chk_3_q.bank].uncorrectable
    };
    if (chk_3_q.valid && decoded_3_q[chk_3_q.bank].uncorrectable) begin
      table_double = 1'b1;
      table_double_sets[chk_3_q.set] = 1'b1;
    end

    // Each bank read counts once, and a broadcast word is one correction.
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (bank_read_3_q[bank] && decoded_3_q[bank].corrected) begin
        table_corrected += CountWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q      <= '0;
      chk_q       <= '0;
      chk_valid_q <= 1'b0;
    end else begin
      lane_q      <= lane_d;
      chk_q       <= chk_d;
      chk_valid_q <= chk_3_q.valid;
    end
  end

  assign rd_data_o           = lane_q;
  assign chk_rd_data_o       = chk_q;
  assign chk_rd_data_valid_o = chk_valid_q;

  // CONSTANTS
  code_t       [NumCoefConsts-1:0] const_code;
  log_n_code_t                     log_n_code;
  code_t       [NumCoefConsts-1:0] const_code_q[NumSets];
  log_n_code_t                     log_n_code_q[NumSets];

  for (genvar index = 0; index < NumCoefConsts; index++) begin : gen_const_encode
    coef_t value;

    always_comb begin
      case (index)
        0: value = const_wr_i.p;
        1: value = const_wr_i.p_inv_neg;
        2: value = const_wr_i.r2;
        default: value = const_wr_i.n_inv;
      endcase
    end

    ond_secded_enc #(
      .DataWidth(CoefWidth),
      .CodeWidth(SlotWordWidth)
    ) u_encode (
      .data_i(value),
      .code_o(const_code[index])
    );
  end

  ond_secded_enc #(
    .DataWidth(LogNWidth),
    .CodeWidth(LogNCodeWidth)
  ) u_log_n_encode (
    .data_i(const_wr_i.log_n),
    .code_o(log_n_code)
  );

  // The code of zero is all zeros and decodes cleanly after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        const_code_q[set] <= '0;
        log_n_code_q[set] <= '0;
      end
    end else if (const_wr_valid_i) begin
      const_code_q[const_wr_set_i] <= const_code;
      log_n_code_q[const_wr_set_i] <= log_n_code;
    end
  end

  param_const_t [     NumSets-1:0] const_d;
  logic         [     NumSets-1:0] const_double;
  logic         [ConstSingles-1:0] const_single;
  logic         [ConstSingles-1:0] const_single_q;

  for (genvar set = 0; set < NumSets; set++) begin : gen_const_set
    coef_t  [NumCoefConsts-1:0] value;
    log_n_t                     log_n;
    logic   [  NumCoefConsts:0] corrected;
    logic   [  NumCoefConsts:0] uncorrectable;

    for (genvar index = 0; index < NumCoefConsts; index++) begin : gen_const_decode
      ond_secded_dec #(
        .DataWidth(CoefWidth),
        .CodeWidth(SlotWordWidth)
      ) u_decode (
        .code_i  (const_code_q[set][index]),
        .data_o  (value[index]),
        .single_o(corrected[index]),
        .double_o(uncorrectable[index])
      );
    end

    ond_secded_dec #(
      .DataWidth(LogNWidth),
      .CodeWidth(LogNCodeWidth)
    ) u_log_n_decode (
      .code_i  (log_n_code_q[set]),
      .data_o  (log_n),
      .single_o(corrected[NumCoefConsts]),
      .double_o(uncorrectable[NumCoefConsts])
    );

    assign const_d[set] = '{
            p: value[0],
            p_inv_neg: value[1],
            r2: value[2],
            n_inv: value[3],
            log_n: log_n
        };
    assign const_double[set] = |uncorrectable;
    assign const_single[set*(NumCoefConsts+1)+:NumCoefConsts+1] = corrected;
  end

  // Constants are decoded again every cycle. A single error is counted only
  // in the cycle it appears.
  logic [SumWidth-1:0] corrected_sum;

  always_comb begin
    corrected_sum = SumWidth'(table_corrected);
    for (int unsigned index = 0; index < ConstSingles; index++) begin
      if (const_single[index] && !const_single_q[index]) begin
        corrected_sum += SumWidth'(1);
      end
    end
  end

  logic [NumSets-1:0] set_valid_q;
  logic [NumSets-1:0] const_double_q;
  logic [NumSets-1:0] table_double_sets_q;
  logic [CountWidth-1:0] ecc_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      const_o             <= '0;
      const_single_q      <= '0;
      const_double_q      <= '0;
      table_double_sets_q <= '0;
      set_valid_q         <= '0;
      err_ecc_o           <= 1'b0;
      err_counter_o       <= 1'b0;
      ecc_corrected_q     <= '0;
    end else begin
      const_o <= const_d;
      const_single_q <= const_single;
      const_double_q <= const_double;
      table_double_sets_q <= table_double_sets;
      set_valid_q <= (set_valid_q | set_validate_i) & ~set_invalidate_i;
      err_ecc_o <= table_double;
      err_counter_o       <= port_mismatch || (rd_select_2_q[0].set != rd_select_2_q[1].set)
          || select_mismatch;
      ecc_corrected_q     <= (corrected_sum > SumWidth'({CountWidth{1'b1}})) ? '1 :
          CountWidth'(corrected_sum);
    end
  end

  // ECC REPORTS
  // Reports stop once the job has its first error, because a read whose
  // request was hit can return a word of a row that the request never named.
  // The double-error detector itself is never gated.
  assign err_ecc_sets_o  = stop_reports_i ? '0 : (const_double_q | table_double_sets_q);
  assign ecc_corrected_o = stop_reports_i ? '0 : ecc_corrected_q;
  assign set_valid_o    = set_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic bank_clash;

  // Lanes on one bank must name the same entry, as only broadcasts share a bank.
  always_comb begin
    bank_clash = 1'b0;
    for (int unsigned first = 0; first < NumLanes; first++) begin
      for (int unsigned second = first + 1; second < NumLanes; second++) begin
        if (rd_i.valid && rd_i.lane_en[first] && rd_i.lane_en[second] && table_bank_of(
                rd_i.index[first]
            ) == table_bank_of(
                rd_i.index[second]
            ) && rd_i.index[first] != rd_i.index[second]) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  `OND_ASSERT(DistinctBanks, !bank_clash)
  `OND_ASSERT(WriteWithoutRead, !(wr_i.valid && rd_i.valid))
  `OND_ASSERT(WriteIndexInRange, wr_i.valid |-> wr_i.index < table_index_t'(TableEntries))
  `OND_ASSERT(ReadIndexInRange, rd_i.valid |-> rd_i.index[0] < table_index_t'(TableEntries))
  `OND_ASSERT(CheckerPortIdle, chk_1_q.valid |-> !(rd_map_q[0].lane_en != '0) && !wr_valid_q)
  `OND_ASSERT_HANDSHAKE(CheckerRead, chk_rd_valid_i, chk_rd_ready_o, {chk_rd_set_i, chk_rd_index_i})
  `OND_ASSERT_KNOWN(ReadValidKnown, 1'b1, {rd_i.valid, rd_check_i.valid, chk_rd_valid_i})
  `OND_ASSERT_KNOWN(WriteValidKnown, 1'b1, {wr_i.valid, const_wr_valid_i})
  `OND_ASSERT_KNOWN(SetControlKnown, 1'b1, {set_validate_i, set_invalidate_i})
  `OND_ASSERT_KNOWN(WriteIndexKnown, wr_i.valid, wr_i.index)
`endif

endmodule
