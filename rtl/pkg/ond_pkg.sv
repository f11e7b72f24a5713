// Types, formats and address functions shared by every unit
package ond_pkg;

  // BUILD PARAMETERS
  localparam int unsigned NumLanes = ond_cfg_pkg::NumLanes;
  localparam int unsigned LogNumLanes = ond_cfg_pkg::LogNumLanes;
  localparam int unsigned MaxLogN = ond_cfg_pkg::MaxLogN;
  localparam int unsigned CoefWidth = ond_cfg_pkg::CoefWidth;
  localparam int unsigned AxiDataWidth = ond_cfg_pkg::AxiDataWidth;
  localparam int unsigned NumSlots = ond_cfg_pkg::NumSlots;
  localparam int unsigned LogBanksPerSlot = ond_cfg_pkg::LogBanksPerSlot;
  localparam bit LargeBankMap = ond_cfg_pkg::LargeBankMap;

  // SIZES
  localparam int unsigned MinLogN = 8;
  localparam int unsigned MaxN = 1 << MaxLogN;
  localparam int unsigned PosWidth = MaxLogN;
  localparam int unsigned LogNWidth = 4;
  localparam int unsigned BanksPerSlot = 1 << LogBanksPerSlot;
  localparam int unsigned BankDepth = 128;
  localparam int unsigned BankAddrWidth = 7;
  localparam int unsigned SlotIdWidth = 3;
  localparam int unsigned NumSets = 2;
  localparam int unsigned NumRings = 4;
  localparam int unsigned RingIdWidth = 2;
  localparam int unsigned MaxCommands = 7;
  localparam int unsigned ResidueWidth = 7;
  localparam int unsigned ResidueModulus = 127;
  localparam int unsigned RawWidth = 32;

  // SECDED over a coefficient: Hamming check bits plus one overall parity bit
  function automatic int unsigned ecc_width(int unsigned data_width);
    int unsigned check_bits;
    check_bits = 1;
    while ((1 << check_bits) < data_width + check_bits + 1) begin
      check_bits++;
    end
    return check_bits + 1;
  endfunction

  // Hamming position of data bit index, skipping the powers of two
  function automatic int unsigned secded_position(int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 2;
    count = 0;
    while (count <= index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        count++;
      end
    end
    return position;
  endfunction

  localparam int unsigned EccWidth = ecc_width(CoefWidth);
  localparam int unsigned SlotWordWidth = CoefWidth + EccWidth;

  // Constant table of one parameter set: F (n), W (n/2), P (n)
  localparam int unsigned TableEntries = MaxN * 5 / 2;
  localparam int unsigned TableIndexWidth = $clog2(TableEntries);
  localparam int unsigned TwiddleBankDepth = NumSets * TableEntries / NumLanes;
  localparam int unsigned TwiddleAddrWidth = $clog2(TwiddleBankDepth);

  // PORT WIDTHS
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned LiteAddrWidth = 12;
  localparam int unsigned LiteDataWidth = 32;
  localparam int unsigned EntropyWidth = 32;
  localparam int unsigned AxiMaxOutstanding = 4;  // reads, and writes, in flight
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;
  localparam int unsigned DescriptorBytes = 128;
  localparam int unsigned RecordBytes = 16;

  // PIPELINE TIMING
  // A request presented in cycle k to the scratchpad or the twiddle store
  // yields lane-order operands in cycle k + ReadLatency. The butterfly array
  // registers its outputs LaneLatency cycles after its operands. Write
  // requests for an issue of cycle k are presented in cycle k + WriteDelay
  // and reach the banks at the end of cycle k + IssueToCommit.
  localparam int unsigned ReadLatency = 4;
  localparam int unsigned LaneLatency = 10;
  localparam int unsigned WriteDelay = ReadLatency + LaneLatency;
  localparam int unsigned IssueToCommit = WriteDelay + 1;
  localparam int unsigned MulLatency = 8;
  localparam int unsigned StoreFifoDepth = 32;

  // STORE STAGING
  // One polynomial of the largest n at 32 bits, plus a partial end beat for
  // every command of a job
  localparam int unsigned LogBeatBytes = $clog2(AxiStrbWidth);
  localparam int unsigned StagingBeats = MaxN * RawWidth / AxiDataWidth + MaxCommands;
  localparam int unsigned StagingAddrWidth = $clog2(StagingBeats + 1);
  localparam int unsigned ProgressLimitReset = 1024;  // WATCHDOG.LIMIT after reset

  // SCALAR TYPES
  typedef logic [CoefWidth-1:0] coef_t;
  typedef logic [ResidueWidth-1:0] residue_t;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [SlotIdWidth-1:0] slot_id_t;
  typedef logic [LogNWidth-1:0] log_n_t;
  typedef logic [TableIndexWidth-1:0] table_index_t;
  typedef logic [AxiAddrWidth-1:0] addr_t;
  typedef logic [RawWidth-1:0] raw_t;
  localparam int unsigned LaneIdWidth = (LogNumLanes > 0) ? LogNumLanes : 1;
  typedef logic [LaneIdWidth-1:0] lane_id_t;

  // MULTIPLIER OPERANDS
  // A multiplier operand is registered once for each of the four 16-bit
  // partial products it feeds, so that no register drives all of them
  localparam int unsigned MulLowWidth = 16;
  localparam int unsigned MulHighWidth = CoefWidth - MulLowWidth;

  typedef struct packed {
    logic [MulLowWidth-1:0]  low_low;
    logic [MulLowWidth-1:0]  low_high;
    logic [MulHighWidth-1:0] high_low;
    logic [MulHighWidth-1:0] high_high;
  } mul_operand_t;

  function automatic mul_operand_t mul_operand(coef_t value);
    mul_operand_t copies;
    copies.low_low   = value[MulLowWidth-1:0];
    copies.low_high  = value[MulLowWidth-1:0];
    copies.high_low  = value[CoefWidth-1:MulLowWidth];
    copies.high_high = value[CoefWidth-1:MulLowWidth];
    return copies;
  endfunction

  // The value as the low-low and high-low products see it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic coef_t mul_value(mul_operand_t copies);
    return {copies.high_low, copies.low_low};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Every coefficient on an internal path carries its residue mod 127 and a
  // poison bit set by any detector that touched it
  typedef struct packed {
    coef_t    value;
    residue_t residue;
    logic     poison;
  } operand_t;

  // COMMAND FORMAT
  typedef enum logic [3:0] {
    OpInvalid = 4'h0,
    OpLoad    = 4'h1,
    OpStore   = 4'h2,
    OpNtt     = 4'h3,
    OpIntt    = 4'h4,
    OpPmul    = 4'h5,
    OpPmac    = 4'h6,
    OpAdd     = 4'h7,
    OpSub     = 4'h8,
    OpParam   = 4'h9
  } opcode_e;

  typedef enum logic {
    DomainCoef = 1'b0,
    DomainNtt  = 1'b1
  } domain_e;

  typedef enum logic {
    OrderNatural  = 1'b0,
    OrderReversed = 1'b1
  } order_e;

  // One command: 16 bytes, word 0 in the low bits
  typedef struct packed {
    addr_t       addr;         // words 2 and 3
    logic [31:0] reserved_w1;  // word 1
    logic [2:0]  reserved_c;   // 31:29
    logic        set;          // 28, PARAM target set
    logic [1:0]  reserved_b;   // 27:26
    order_e      order;        // 25
    domain_e     domain;       // 24
    logic [1:0]  reserved_a;   // 23:22
    logic [5:0]  width;        // 21:16, bits per coefficient, 12 to 32
    logic        reserved_9;   // 15
    slot_id_t    src_b;        // 14:12
    logic        reserved_8;   // 11
    slot_id_t    src_a;        // 10:8
    logic        reserved_7;   // 7
    slot_id_t    dst;          // 6:4
    opcode_e     opcode;       // 3:0
  } command_t;

  // Job header: 16 bytes at the start of a descriptor
  typedef struct packed {
    logic [95:0] reserved_w1;  // words 1 to 3
    logic [10:0] reserved_b;   // 31:21
    logic        set;          // 20, parameter set of the job
    logic        reserved_a;   // 19
    logic [2:0]  count;        // 18:16, commands, 1 to 7
    logic [15:0] tag;          // 15:0
  } job_header_t;

  // Descriptor: 128 bytes, header at byte 0, command c at byte 16 + 16c
  typedef struct packed {
    command_t [MaxCommands-1:0] commands;
    job_header_t header;
  } descriptor_t;

  // PARAM block in memory: p, psi (normal form), log2 n, -p^-1 mod R
  typedef struct packed {
    raw_t p_inv_neg;
    raw_t log_n;
    raw_t psi;
    raw_t p;
  } param_block_t;

  // ERROR AND DETECTOR CODES
  typedef enum logic [7:0] {
    ErrNone        = 8'h00,
    ErrDescriptor  = 8'h01,
    ErrSlot        = 8'h02,
    ErrDomain      = 8'h03,
    ErrSetInvalid  = 8'h04,
    ErrOperand     = 8'h05,
    ErrPermission  = 8'h06,
    ErrSlvErr      = 8'h07,
    ErrDecErr      = 8'h08,
    ErrFault       = 8'h09,
    ErrFetchSlvErr = 8'h0a,
    ErrFetchDecErr = 8'h0b,
    ErrParamCheck  = 8'h0c,
    ErrFetchFault  = 8'h0d
  } error_e;

  typedef enum logic [3:0] {
    DetNone       = 4'h0,
    DetScratchEcc = 4'h1,
    DetTwiddleEcc = 4'h2,
    DetResidue    = 4'h3,
    DetCounter    = 4'h4,
    DetParity     = 4'h5,
    DetDma        = 4'h6,
    DetCheck      = 4'h7,
    DetProgress   = 4'h8
  } detector_e;

  // JOB INTERFACE (ring manager to sequencer)
  typedef struct packed {
    descriptor_t            descriptor;
    logic [RingIdWidth-1:0] ring;
    logic [15:0]            index;
    logic                   attempt;
    logic [7:0]             slot_mask;
    logic [NumSets-1:0]     set_mask;
  } job_t;

  typedef struct packed {
    error_e             error;
    detector_e          detector;
    logic [2:0]         command;
    logic               partial;
    logic [7:0]         slots_invalidated;
    logic [NumSets-1:0] sets_invalidated;
    logic               retry_allowed;
    logic [15:0]        ecc_corrected;
    logic [31:0]        cycles;
  } job_result_t;

  // Completion record: 16 bytes, word 0 in the low bits
  typedef struct packed {
    logic [31:0] cycles;             // word 3
    logic [15:0] ecc_corrected;      // word 2, 31:16
    logic [5:0]  reserved_c;         // word 2, 15:10
    logic [1:0]  sets_invalidated;   // word 2, 9:8
    logic [7:0]  slots_invalidated;  // word 2, 7:0
    logic [15:0] tag;                // word 1, 31:16
    logic [15:0] index;              // word 1, 15:0
    logic [12:0] reserved_a;         // word 0, 31:19
    logic        attempt;            // 18
    logic [1:0]  ring;               // 17:16
    logic        partial;            // 15
    logic [2:0]  command;            // 14:12
    detector_e   detector;           // 11:8
    error_e      error;              // 7:0
  } record_t;

  // LANE CONTROL
  typedef enum logic [2:0] {
    LaneCt  = 3'd0,
    LaneGs  = 3'd1,
    LaneMul = 3'd2,
    LaneMac = 3'd3,
    LaneAdd = 3'd4,
    LaneSub = 3'd5
  } lane_mode_e;

  typedef enum logic [2:0] {
    SrcGroupX    = 3'd0,
    SrcGroupY    = 3'd1,
    SrcGroupW    = 3'd2,
    SrcTwiddle   = 3'd3,
    SrcImmediate = 3'd4
  } operand_src_e;

  typedef struct packed {
    logic         valid;
    lane_mode_e   mode;
    operand_src_e x_src;
    operand_src_e y_src;
    operand_src_e w_src;
  } lane_ctrl_t;

  // SCRATCHPAD AND TWIDDLE REQUESTS
  // One access group: up to B positions of one slot in one cycle. Used for
  // the read groups X, Y, W and the write groups of lane outputs 0 and 1.
  typedef struct packed {
    logic                valid;
    slot_id_t            slot;
    logic                reverse;  // bit-reverse positions over log_n bits
    log_n_t              log_n;
    logic [NumLanes-1:0] lane_en;
    pos_t [NumLanes-1:0] pos;
  } sp_req_t;

  // Table index: F at [0, n), W at [n, 1.5n), P at [1.5n, 2.5n)
  typedef struct packed {
    logic                        valid;
    logic                        set;
    logic [NumLanes-1:0]         lane_en;
    table_index_t [NumLanes-1:0] index;
  } tw_req_t;

  typedef struct packed {
    logic         valid;
    logic         set;
    table_index_t index;
    coef_t        value;
  } tw_wr_t;

  // Constants of a parameter set, all Montgomery constants for R = 2^W
  typedef struct packed {
    coef_t  p;
    coef_t  p_inv_neg;  // -p^-1 mod R
    coef_t  r2;         // R^2 mod p
    coef_t  n_inv;      // n^-1 in Montgomery form
    log_n_t log_n;
  } param_const_t;

  // DMA TRANSFERS (sequencer side)
  typedef enum logic [1:0] {
    XferLoad  = 2'd0,
    XferStore = 2'd1,
    XferParam = 2'd2
  } xfer_kind_e;

  typedef struct packed {
    xfer_kind_e        kind;
    logic [2:0]        command;  // index of the command in its job
    addr_t             addr;
    logic [5:0]        width;    // bits per coefficient, 32 for PARAM
    logic [PosWidth:0] count;    // coefficients, n or 4
    coef_t             p;        // loads stop at a coefficient not below p
  } xfer_req_t;

  typedef enum logic [2:0] {
    XferOk       = 3'd0,
    XferSlvErr   = 3'd1,
    XferDecErr   = 3'd2,
    XferRange    = 3'd3,
    XferMismatch = 3'd4,
    XferAborted  = 3'd5
  } xfer_status_e;

  // FAULT CHECKER COMMANDS (sequencer to checker)
  typedef enum logic [3:0] {
    ChkStart          = 4'd0,   // draw t and read r for the job's set
    ChkEval           = 4'd1,   // shadow[a] = value at r of a COEF stream on port
    ChkCapture        = 4'd2,   // shadow[a] = position brv(t) of an NTT stream on port
    ChkCopy           = 4'd3,   // shadow[dst] = shadow[a]
    ChkMul            = 4'd4,   // shadow[dst] = shadow[a] * shadow[b]
    ChkMac            = 4'd5,   // shadow[dst] = shadow[dst] + shadow[a] * shadow[b]
    ChkAdd            = 4'd6,   // shadow[dst] = shadow[a] + shadow[b]
    ChkSub            = 4'd7,   // shadow[dst] = shadow[a] - shadow[b]
    ChkCompareEval    = 4'd8,   // value at r of a COEF stream on port == shadow[a]
    ChkCompareCapture = 4'd9,   // position brv(t) of an NTT stream on port == shadow[a]
    ChkEnd            = 4'd10,  // job over, forget every shadow
    ChkStoreEval      = 4'd11,  // value at r of a converted COEF stream == shadow[a] * R^-1
    ChkStoreCapture   = 4'd12   // position brv(t) of a converted NTT stream == shadow[a] * R^-1
  } chk_op_e;

  typedef enum logic {
    TapPortRead  = 1'b0,  // lane inputs x and y, ReadLatency after issue
    TapPortWrite = 1'b1   // lane outputs 0 and 1, WriteDelay after issue
  } tap_port_e;

  // A stream command takes the halves of its port set in halves: bit 0 is
  // data 0 (group X or output 0), bit 1 is data 1 (group Y or output 1)
  typedef struct packed {
    chk_op_e op;
    tap_port_e port;
    logic [1:0] halves;
    slot_id_t dst;
    slot_id_t a;
    slot_id_t b;
  } chk_cmd_t;

  // Control of one tapped cycle; the data are the lane inputs x and y (read
  // port) or the lane outputs 0 and 1 (write port) of the same cycle
  typedef enum logic [1:0] {
    TapNone    = 2'd0,
    TapNatural = 2'd1,  // B coefficients in natural order on data 0
    TapLayer   = 2'd2,  // first forward layer: data 0 at j, data 1 at j + n/2
    TapCapture = 2'd3   // data 0 and 1 at pos0 and pos1, capture brv(t)
  } tap_kind_e;

  typedef struct packed {
    tap_kind_e           kind;
    logic                last;     // final cycle of the stream
    logic [NumLanes-1:0] lane_en;
    pos_t [NumLanes-1:0] pos0;
    pos_t [NumLanes-1:0] pos1;
  } chk_tap_t;

  // Staging beats of one STORE of n coefficients at width bits from a byte
  // offset within a beat
  function automatic logic [StagingAddrWidth-1:0] store_beats(logic [LogBeatBytes-1:0] offset,
                                                              logic [5:0] width, log_n_t log_n);
    logic [PosWidth+6:0] bytes;
    bytes = (PosWidth + 7)'(width) << (log_n - log_n_t'(3));
    return StagingAddrWidth'((bytes + (PosWidth + 7)'(offset) + (PosWidth + 7)'(AxiStrbWidth - 1))
                             >> LogBeatBytes);
  endfunction

  // ADDRESS FUNCTIONS
  function automatic pos_t bit_reverse(pos_t pos, log_n_t log_n);
    pos_t reversed;
    reversed = '0;
    for (int unsigned bit_index = 0; bit_index < PosWidth; bit_index++) begin
      if (bit_index < log_n) begin
        reversed[int'(log_n)-1-int'(bit_index)] = pos[bit_index];
      end
    end
    return reversed;
  endfunction

  // Reverse over log_n - 1 bits, as used by the W segment
  function automatic pos_t bit_reverse_short(pos_t pos, log_n_t log_n);
    return bit_reverse(pos, log_n - log_n_t'(1));
  endfunction

  // Conflict-free bank of position i. Large build: bank[0] = i[0] ^ parity of
  // the odd bits from 3 up, bank[1] = i[1], bank[2] = i[2] ^ parity of the
  // bits from 3 up. Small build: parities of the even and the odd bits.
  function automatic logic [LogBanksPerSlot-1:0] bank_of(pos_t pos);
    logic [LogBanksPerSlot-1:0] bank;
    bank = '0;
    if (LargeBankMap) begin
      bank[0] = pos[0];
      for (int unsigned bit_index = 3; bit_index < PosWidth; bit_index += 2) begin
        bank[0] ^= pos[bit_index];
      end
      bank[1%LogBanksPerSlot] ^= pos[1];
      bank[2%LogBanksPerSlot] ^= pos[2];
      for (int unsigned bit_index = 3; bit_index < PosWidth; bit_index++) begin
        bank[2%LogBanksPerSlot] ^= pos[bit_index];
      end
    end else begin
      for (int unsigned bit_index = 0; bit_index < PosWidth; bit_index++) begin
        bank[bit_index%LogBanksPerSlot] ^= pos[bit_index];
      end
    end
    return bank;
  endfunction

  function automatic logic [BankAddrWidth-1:0] word_of(pos_t pos);
    return BankAddrWidth'(pos >> LogBanksPerSlot);
  endfunction

  // Bank of a table entry and its word within a bank of one set
  function automatic lane_id_t table_bank_of(table_index_t index);
    return lane_id_t'(index & table_index_t'(NumLanes - 1));
  endfunction

  function automatic logic [TwiddleAddrWidth-1:0] table_word_of(logic set, table_index_t index);
    return TwiddleAddrWidth'(set) * TwiddleAddrWidth'(TableEntries / NumLanes)
        + TwiddleAddrWidth'(index >> LogNumLanes);
  endfunction

  // JOB HAND-OVER PARITY
  // Even parity of every 32-bit descriptor word as fetched, and of the ring's
  // slot and set masks, carried beside job_t to the sequencer's held words
  localparam int unsigned DescriptorWords = DescriptorBytes / 4;

  typedef struct packed {
    logic [DescriptorWords-1:0] words;
    logic                       masks;
  } job_parity_t;

endpackage
