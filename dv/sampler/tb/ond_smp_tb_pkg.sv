// Classes of the sampler's testbench: stream packets, reference model, scoreboard and tests
package ond_smp_tb_pkg;
  import ond_tb_pkg::*;

  localparam int unsigned BeatBits = 64;
  localparam int unsigned MaxLogN = 10;
  localparam u64_t ModulusLimit = u64_t'(1) << 31;

  // REGISTER MAP
  localparam logic [7:0] RegId = 8'h00;
  localparam logic [7:0] RegCtrl = 8'h04;
  localparam logic [7:0] RegConfig = 8'h08;
  localparam logic [7:0] RegModulus = 8'h0C;
  localparam logic [7:0] RegStatus = 8'h10;
  localparam logic [7:0] RegPolyCount = 8'h14;
  localparam logic [7:0] RegErrorCount = 8'h18;
  localparam logic [7:0] RegIrqStatus = 8'h1C;
  localparam logic [7:0] RegIrqEnable = 8'h20;

  localparam logic [31:0] SamplerId = 32'h4F4E_534D;
  localparam logic [31:0] ConfigReset = 32'h0000_0802;
  localparam logic [31:0] ModulusReset = 32'h0000_0D01;

  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] StatusBusy = 32'h1;
  localparam logic [31:0] StatusReady = 32'h2;
  localparam logic [31:0] IrqDone = 32'h1;
  localparam logic [31:0] IrqError = 32'h2;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef enum int unsigned {
    ErrNone   = 0,
    ErrConfig = 1,
    ErrShort  = 2,
    ErrLong   = 3,
    ErrAbort  = 4
  } smp_error_e;

  `include "ond_smp_tb_model.svh"
  `include "ond_smp_tb_scoreboard.svh"
  `include "ond_smp_tb_env.svh"

endpackage
