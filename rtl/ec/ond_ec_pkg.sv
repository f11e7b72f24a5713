// Types, codes, formats and residue functions of the elliptic-curve engine
package ond_ec_pkg;

  // SIZES
  localparam int unsigned WordWidth = 32;
  localparam int unsigned RowWidth = 128;
  localparam int unsigned WordsPerRow = RowWidth / WordWidth;
  localparam int unsigned MaxWords = 12;
  localparam int unsigned MaxRows = MaxWords / WordsPerRow;
  localparam int unsigned ElemWidth = MaxWords * WordWidth;
  localparam int unsigned NumElements = 42;
  localparam int unsigned ElemIdWidth = 6;
  localparam int unsigned RowIdWidth = 2;
  localparam int unsigned NumRows = NumElements * MaxRows;
  localparam int unsigned RowAddrWidth = 7;
  localparam int unsigned NumPes = 13;
  localparam int unsigned NumMulSlots = 4;
  localparam int unsigned MaxScalarBits = 384;
  localparam int unsigned BitIndexWidth = 9;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [ElemWidth-1:0] elem_value_t;
  typedef logic [ElemIdWidth-1:0] elem_t;
  typedef logic [RowIdWidth-1:0] row_id_t;
  typedef logic [RowAddrWidth-1:0] row_addr_t;

  // FIXED ELEMENTS
  // Element e holds rows 3e to 3e + 2. Only the first five are reached by the host.
  localparam elem_t ElemScalar = 6'd0;
  localparam elem_t ElemPointX = 6'd1;
  localparam elem_t ElemPointY = 6'd2;
  localparam elem_t ElemResultX = 6'd3;
  localparam elem_t ElemResultY = 6'd4;
  localparam elem_t ElemFirstWorking = 6'd5;
  localparam elem_t ElemFlags = 6'd63;  // scoreboard entry of the compare flags
  localparam int unsigned NumHostElements = 5;

  function automatic row_addr_t row_address(elem_t elem, row_id_t row);
    return RowAddrWidth'(elem) * RowAddrWidth'(MaxRows) + RowAddrWidth'(row);
  endfunction

  function automatic logic is_operand(elem_t elem);
    return elem <= ElemPointY;
  endfunction

  function automatic logic is_result(elem_t elem);
    return elem == ElemResultX || elem == ElemResultY;
  endfunction

  // ROW CODE
  // SECDED over {row address, data}; the address is not stored, so a read of
  // the wrong row shows as an error in the address bits.
  localparam int unsigned RowCodedWidth = RowWidth + RowAddrWidth;
  localparam int unsigned RowCheckWidth = ond_ecc_pkg::ecc_width(RowCodedWidth);
  localparam int unsigned RowCodeWidth = RowWidth + RowCheckWidth;

  typedef logic [RowCodeWidth-1:0] row_code_t;  // {check bits, data}

  // RESIDUES
  // Residue of a value mod M = 2^17 - 1. Word i has weight 2^(32i mod 17),
  // so the residue of an element is the sum of its words rotated by that much.
  localparam int unsigned ResidueWidth = 17;
  localparam logic [ResidueWidth-1:0] ResidueModulus = 17'h1FFFF;

  typedef logic [ResidueWidth-1:0] residue_t;

  function automatic int unsigned word_rotation(int unsigned index);
    return (WordWidth * index) % ResidueWidth;
  endfunction

  // Sum mod M with the end-around carry; the all-ones value stands for zero
  // and is folded by residue_norm.
  function automatic residue_t residue_add(residue_t a, residue_t b);
    logic [ResidueWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    sum = {1'b0, sum[ResidueWidth-1:0]} + (ResidueWidth + 1)'(sum[ResidueWidth]);
    return sum[ResidueWidth-1:0];
  endfunction

  function automatic residue_t residue_neg(residue_t a);
    return ~a;
  endfunction

  function automatic residue_t residue_norm(residue_t a);
    return (a == ResidueModulus) ? '0 : a;
  endfunction

  function automatic residue_t residue_rotate(residue_t a, int unsigned amount);
    logic [2*ResidueWidth-1:0] doubled;
    doubled = {a, a} << (amount % ResidueWidth);
    return doubled[2*ResidueWidth-1:ResidueWidth];
  endfunction

  // Residue of word index of an element
  function automatic residue_t residue_of_word(word_t word, int unsigned index);
    residue_t folded;
    folded = residue_add(word[ResidueWidth-1:0], residue_t'(word[WordWidth-1:ResidueWidth]));
    return residue_rotate(folded, word_rotation(index));
  endfunction

  // Residue of row index of an element, words at their element positions
  function automatic residue_t residue_of_row(row_t data, row_id_t row);
    residue_t sum;
    sum = '0;
    for (int unsigned word = 0; word < WordsPerRow; word++) begin
      sum = residue_add(sum, residue_of_word(data[word*WordWidth+:WordWidth],
                                             int'(row) * WordsPerRow + word));
    end
    return sum;
  endfunction

  // Product mod M, for constants and models; the units pipeline their own
  function automatic residue_t residue_mul(residue_t a, residue_t b);
    logic [2*ResidueWidth-1:0] product;
    product = (2 * ResidueWidth)'(a) * (2 * ResidueWidth)'(b);
    return residue_add(product[ResidueWidth-1:0], product[2*ResidueWidth-1:ResidueWidth]);
  endfunction

  // CURVES
  typedef enum logic [1:0] {
    CurveP256   = 2'd0,
    CurveP384   = 2'd1,
    CurveX25519 = 2'd2
  } curve_e;

  typedef enum logic {
    OpKeygen = 1'b0,
    OpEcdh   = 1'b1
  } ec_op_e;

  typedef struct packed {
    curve_e curve;
    ec_op_e op;
  } command_t;

  // Field constants every datapath unit needs; the rest are in the constant
  // table of the sequencer
  typedef struct packed {
    elem_value_t p;            // field prime
    word_t       p_inv;        // -p^-1 mod 2^32
    residue_t    p_residue;    // p mod M
    residue_t    r_residue;    // R mod M, R = 2^(32s)
    logic [3:0]  words;        // s
    logic [1:0]  rows;         // s / 4
  } field_t;

  localparam elem_value_t PrimeP256 =
      384'hffffffff00000001000000000000000000000000ffffffffffffffffffffffff;
  localparam elem_value_t PrimeP384 =
      384'hfffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffeffffffff0000000000000000ffffffff;
  localparam elem_value_t PrimeX25519 =
      384'h7fffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffed;

  function automatic field_t field_of(curve_e curve);
    field_t field;
    unique case (curve)
      CurveP384: begin
        field = '{p: PrimeP384, p_inv: 32'h00000001, p_residue: 17'd31231,
                  r_residue: 17'd1024, words: 4'd12, rows: 2'd3};
      end
      CurveX25519: begin
        field = '{p: PrimeX25519, p_inv: 32'h286bca1b, p_residue: 17'd131053,
                  r_residue: 17'd2, words: 4'd8, rows: 2'd2};
      end
      default: begin
        field = '{p: PrimeP256, p_inv: 32'h00000001, p_residue: 17'd2073,
                  r_residue: 17'd2, words: 4'd8, rows: 2'd2};
      end
    endcase
    return field;
  endfunction

  // OUTCOMES
  typedef enum logic [3:0] {
    ErrNone       = 4'd0,
    ErrBadCommand = 4'd1,
    ErrBadScalar  = 4'd2,
    ErrBadPoint   = 4'd3,
    ErrZeroResult = 4'd4,
    ErrFault      = 4'd5,
    ErrAborted    = 4'd6
  } ec_error_e;

  // Detector classes, FAULT_CAUSE and bit positions of the detection vector
  typedef enum logic [3:0] {
    CauseNone       = 4'd0,
    CauseMulResidue = 4'd1,   // product residue identity
    CauseAddResidue = 4'd2,   // adder residue identity
    CauseLoad       = 4'd3,   // operand words against their stored residue
    CauseEcc        = 4'd4,   // double error or wrong row on a read
    CauseWriteAddr  = 4'd5,   // write address copies differ
    CauseSequencer  = 4'd6,   // sequencer copies differ
    CauseScalar     = 4'd7,   // used-scalar record against the scalar
    CauseCoherence  = 4'd8,   // ladder state against the input point
    CauseInverse    = 4'd9,   // Z times its inverse is not one
    CauseOutput     = 4'd10,  // output on the curve, u times Z0 against X0
    CauseConversion = 4'd11,  // input point converted back and compared
    CauseReadback   = 4'd12,  // result slots read back before RELEASE
    CauseWatchdog   = 4'd13,
    CauseEntropy    = 4'd14   // entropy unit state check
  } ec_cause_e;

  localparam int unsigned NumCauses = 15;
  typedef logic [NumCauses-1:0] detect_t;  // bit c: class c fired this cycle

  // INSTRUCTIONS
  typedef enum logic [4:0] {
    InsnNop         = 5'd0,
    InsnMul         = 5'd1,   // dst = a * b / R mod p
    InsnAdd         = 5'd2,   // dst = a + b mod p
    InsnSub         = 5'd3,   // dst = a - b mod p
    InsnReduce      = 5'd4,   // dst = a mod p, a below 2p; X25519 clears bit 255 first
    InsnClamp       = 5'd5,   // dst = a clamped as an X25519 scalar
    InsnCopy        = 5'd6,   // dst = a
    InsnCswap       = 5'd7,   // swap a and b in place when the swap bit is set
    InsnCmp         = 5'd8,   // flags: lt = a < b, eq = a == b, as integers
    InsnZero        = 5'd9,   // flags: lt = 0, eq = a == 0
    InsnConst       = 5'd10,  // dst = constant imm of the curve
    InsnRand        = 5'd11,  // dst = lambda from the entropy unit
    InsnScalarLoad  = 5'd12,  // scalar register = a; bit counter = imm
    InsnScalarCheck = 5'd13,  // used-scalar record against a
    InsnBit         = 5'd14,  // take the next scalar bit and form the swap bit
    InsnBitFinal    = 5'd15,  // swap bit = last scalar bit, for the closing swap
    InsnLoop        = 5'd16,  // loop counter = imm, body starts at the next address
    InsnEndLoop     = 5'd17,  // count down and go back to the body while not zero
    InsnJump        = 5'd18,  // go to address imm
    InsnCheck       = 5'd19,  // end the operation unless the flags meet imm
    InsnRelease     = 5'd20   // wait for every write-back, then succeed
  } insn_op_e;

  localparam int unsigned ImmWidth = 11;
  localparam int unsigned ProgAddrWidth = 11;

  typedef logic [ImmWidth-1:0] imm_t;
  typedef logic [ProgAddrWidth-1:0] prog_addr_t;

  typedef struct packed {
    insn_op_e op;
    elem_t    dst;
    elem_t    src_a;
    elem_t    src_b;
    imm_t     imm;
  } insn_t;

  // CHECK immediate: a failed condition ends the operation with the error
  // code, or with FAULT and the cause when fault is set
  typedef enum logic [1:0] {
    CondLt = 2'd0,  // lt set
    CondEq = 2'd1,  // eq set
    CondNe = 2'd2   // eq clear
  } check_cond_e;

  typedef struct packed {
    check_cond_e cond;
    logic [ImmWidth-8:0] reserved;
    logic        fault;
    logic [3:0]  code;  // ec_error_e, or ec_cause_e when fault is set
  } check_imm_t;

  // Constant table indices (InsnConst imm)
  typedef enum logic [3:0] {
    ConstOne     = 4'd0,   // 1
    ConstR2      = 4'd1,   // R^2 mod p
    ConstP       = 4'd2,   // p
    ConstN       = 4'd3,   // group order n (NIST)
    ConstB       = 4'd4,   // b R mod p (NIST), a24 R mod p (X25519)
    ConstB3      = 4'd5,   // 3b R mod p (NIST), A R mod p (X25519)
    ConstBaseX   = 4'd6,   // generator x (NIST), u = 9 (X25519)
    ConstBaseY   = 4'd7,   // generator y (NIST)
    ConstOneMont = 4'd8,   // R mod p
    ConstZero    = 4'd9    // 0
  } const_e;

  localparam int unsigned NumConsts = 10;

  // UNIT INTERFACES
  typedef enum logic [1:0] {
    TargetMul = 2'd0,
    TargetAdd = 2'd1,
    TargetSeq = 2'd2
  } rd_target_e;

  // Read of one row of each source, from the sequencer's issue
  typedef struct packed {
    logic       valid;
    rd_target_e target;
    logic       en_a;
    logic       en_b;
    elem_t      elem_a;
    elem_t      elem_b;
    row_id_t    row;
    logic       last;    // last row of the operands
  } rd_req_t;

  // One corrected row on a read port, in request order
  typedef struct packed {
    logic       valid;
    rd_target_e target;
    row_id_t    row;
    logic       last;
    row_t       data;
    residue_t   residue;  // stored residue of the element at the curve's s
  } rd_rsp_t;

  // One row to the write port, check bits formed by the producer over
  // {row_address(elem, row), data}
  typedef struct packed {
    logic      valid;
    elem_t     elem;
    elem_t     elem_copy;  // second copy, compared at the write port
    row_id_t   row;
    logic      last;       // last row of the element: residue valid
    row_code_t code;
    residue_t  residue;
  } wr_req_t;

  // Element written whole (the last row taken by the write port)
  typedef struct packed {
    logic  valid;
    elem_t elem;
  } wb_t;

  typedef struct packed {
    logic  valid;
    elem_t dst;
    elem_t dst_copy;  // from the second sequencer copy
  } mul_issue_t;

  typedef enum logic [2:0] {
    AddOpAdd    = 3'd0,
    AddOpSub    = 3'd1,
    AddOpReduce = 3'd2,
    AddOpClamp  = 3'd3,
    AddOpCopy   = 3'd4,
    AddOpCswap  = 3'd5,
    AddOpCmp    = 3'd6,
    AddOpZero   = 3'd7
  } add_op_e;

  typedef struct packed {
    logic    valid;
    add_op_e op;
    elem_t   dst;        // CSWAP: element a
    elem_t   dst_copy;
    elem_t   dst_b;      // CSWAP: element b
    elem_t   dst_b_copy;
    logic    swap;       // CSWAP: swap when set
  } add_issue_t;

  typedef struct packed {
    logic valid;
    logic lt;
    logic eq;
  } flags_t;

  typedef struct packed {
    logic  valid;
    elem_t dst;
    elem_t dst_copy;
  } rng_issue_t;

  // Host word access to one of the five host elements
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [2:0]  elem;
    logic [3:0]  word;
    word_t       wdata;
    logic [3:0]  wstrb;
  } host_req_t;

  typedef struct packed {
    logic  valid;
    word_t rdata;
    logic  error;  // double error: SLVERR and zero data
  } host_rsp_t;

  // Groups the register file scrubs to zero
  typedef struct packed {
    logic valid;
    logic operands;  // elements 0 to 2
    logic results;   // elements 3 and 4
    logic working;   // elements 5 and up
  } scrub_req_t;

  // Program end seen by the sequencer
  typedef struct packed {
    logic      valid;
    logic      release_ok;  // RELEASE reached with nothing outstanding
    logic      fault;       // a CHECK failed with a fault cause
    logic [3:0] code;       // ec_error_e, or ec_cause_e when fault is set
  } seq_end_t;

  // Operation state from the checker to the registers
  typedef struct packed {
    logic       busy;         // operation or CLEAR running
    logic       ready;        // register file cleared after reset, windows reachable
    logic       end_valid;    // pulse: operation ended (after its clearing)
    ec_error_e  error;        // with end_valid
    logic [1:0] attempt;      // 1 first attempt, 2 retry
    ec_cause_e  first_cause;  // first detection of the operation, none at START
    detect_t    seen;         // classes detected in the operation
    logic       fault_event;  // pulse: an attempt ended by a detection
  } ec_status_t;

  // REGISTER MAP
  localparam int unsigned LiteAddrWidth = 12;
  localparam int unsigned LiteDataWidth = 32;
  localparam logic [31:0] EcId = 32'h4543_0101;  // "EC", release 1.1

  localparam logic [LiteAddrWidth-1:0] AddrId = 12'h000;
  localparam logic [LiteAddrWidth-1:0] AddrCtrl = 12'h004;
  localparam logic [LiteAddrWidth-1:0] AddrCommand = 12'h008;
  localparam logic [LiteAddrWidth-1:0] AddrStatus = 12'h00C;
  localparam logic [LiteAddrWidth-1:0] AddrFaultCause = 12'h010;
  localparam logic [LiteAddrWidth-1:0] AddrOpCount = 12'h014;
  localparam logic [LiteAddrWidth-1:0] AddrFaultCount = 12'h018;
  localparam logic [LiteAddrWidth-1:0] AddrIrqStatus = 12'h01C;
  localparam logic [LiteAddrWidth-1:0] AddrIrqEnable = 12'h020;
  localparam logic [LiteAddrWidth-1:0] AddrWindowBase = 12'h100;  // window w at 0x100 + 0x40 w
  localparam int unsigned WindowStride = 'h40;

  // WATCHDOG AND RECOVERY
  localparam int unsigned WatchdogLimit = 1024;  // counted cycles without progress
  localparam int unsigned AbortBound = 500;

endpackage
