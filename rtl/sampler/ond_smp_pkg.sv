// Types and constants of the masked sampler
package ond_smp_pkg;

  // STREAM AND COEFFICIENTS
  localparam int unsigned BeatWidth = 64;
  localparam int unsigned CoefWidth = 31;  // every q is below 2^31
  localparam int unsigned OutWidth = 32;
  localparam int unsigned EntropyWidth = 32;
  localparam int unsigned GroupBits = 3;  // a bits and b bits of one coefficient
  localparam int unsigned SumBits = 3;  // y = HW(a) + 3 - HW(b) in [0, 6]
  localparam int unsigned FreshBits = 8;  // fresh bits of one coefficient
  localparam int unsigned NumLanes = 3;  // converter lanes, one per bit of y
  localparam int unsigned MinLogN = 8;
  localparam int unsigned MaxLogN = 10;
  localparam int unsigned IndexWidth = MaxLogN;  // coefficient index within a polynomial
  localparam int unsigned MinModulus = 17;

  // MASK GENERATOR
  localparam int unsigned NumInstances = 4;
  localparam int unsigned KeyWidth = 80;
  localparam int unsigned IvWidth = 80;
  localparam int unsigned SeedWords = 5;  // one key and one IV from the entropy port
  localparam int unsigned StreamWidth = 256;  // all instances, one cycle
  localparam int unsigned CandidateWidth = CoefWidth + 2;  // k + 2 bits at k = 31
  localparam int unsigned CandidatesPerLane = 2;

  // REGISTERS
  localparam int unsigned LiteAddrWidth = 8;
  localparam int unsigned LiteDataWidth = 32;
  localparam logic [LiteDataWidth-1:0] SamplerId = 32'h4F4E_534D;

  typedef enum logic [LiteAddrWidth-1:0] {
    RegId         = 8'h00,
    RegCtrl       = 8'h04,
    RegConfig     = 8'h08,
    RegModulus    = 8'h0C,
    RegStatus     = 8'h10,
    RegPolyCount  = 8'h14,
    RegErrorCount = 8'h18,
    RegIrqStatus  = 8'h1C,
    RegIrqEnable  = 8'h20
  } smp_reg_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'b00,
    AxiRespSlvErr = 2'b10
  } smp_resp_e;

  typedef enum logic [2:0] {
    SmpErrNone   = 3'd0,
    SmpErrConfig = 3'd1,  // ENABLE written with a configuration out of range
    SmpErrShort  = 3'd2,  // in_last_i before the polynomial's last beat
    SmpErrLong   = 3'd3,  // no in_last_i on the polynomial's last beat
    SmpErrAbort  = 3'd4   // polynomial ended by ABORT
  } smp_error_e;

  // CONFIGURATION
  // k and m are derived from q when ENABLE is accepted.
  typedef logic [CoefWidth-1:0] coef_t;

  typedef struct packed {
    logic       eta3;   // eta 3, else eta 2
    logic [1:0] log_n;  // log2 n - 8
    coef_t      q;
    logic [4:0] k;      // bit length of q
    logic [2:0] m;      // floor(2^(k+2) / q), 4 to 7
  } smp_cfg_t;

  // PIPELINE CONTROL
  // Public: travels beside the shares of every coefficient and depends on no share.
  typedef struct packed {
    logic       valid;
    logic       tag;    // polynomial tag, toggles from one polynomial to the next
    logic       last;   // coefficient n - 1, or the closing beat of an aborted polynomial
    smp_error_e error;  // not none: the beat goes out with out_error_o
    logic       zero;   // the beat goes out with zero shares
  } smp_ctrl_t;

  // One share of a coefficient's input bits; the third bits are zero at eta 2
  typedef struct packed {
    logic [GroupBits-1:0] a;
    logic [GroupBits-1:0] b;
  } smp_group_t;

  // Status event from the top to the registers: a beat with out_last_o taken
  typedef struct packed {
    logic       poly_done;
    smp_error_e error;  // error kind of that beat, none if it had no out_error_o
  } smp_event_t;

endpackage
