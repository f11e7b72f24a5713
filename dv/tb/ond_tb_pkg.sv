// Classes of the top-level testbench: memory, jobs, reference model and scoreboard
package ond_tb_pkg;

  // BUILD
  localparam int unsigned NumLanes = ond_cfg_pkg::NumLanes;
  localparam int unsigned MaxLogN = ond_cfg_pkg::MaxLogN;
  localparam int unsigned ModulusBits = ond_cfg_pkg::CoefWidth;
  localparam int unsigned NumSlots = ond_cfg_pkg::NumSlots;
  localparam int unsigned AxiBytes = ond_cfg_pkg::AxiDataWidth / 8;
  localparam int unsigned MinLogN = 8;
  localparam int unsigned NumSets = 2;
  localparam int unsigned NumRings = 4;
  localparam int unsigned DescriptorBytes = 128;
  localparam int unsigned RecordBytes = 16;
  localparam int unsigned MaxCommands = 7;

  typedef longint unsigned u64_t;
  typedef u64_t coef_array_t[];

  typedef enum int unsigned {
    OpLoad  = 1,
    OpStore = 2,
    OpNtt   = 3,
    OpIntt  = 4,
    OpPmul  = 5,
    OpPmac  = 6,
    OpAdd   = 7,
    OpSub   = 8,
    OpParam = 9
  } opcode_e;

  typedef enum int unsigned {
    ErrOk          = 'h00,
    ErrDescriptor  = 'h01,
    ErrSlot        = 'h02,
    ErrDomain      = 'h03,
    ErrSetInvalid  = 'h04,
    ErrOperand     = 'h05,
    ErrPermission  = 'h06,
    ErrSlverr      = 'h07,
    ErrDecerr      = 'h08,
    ErrFault       = 'h09,
    ErrFetchSlverr = 'h0A,
    ErrFetchDecerr = 'h0B,
    ErrParamCheck  = 'h0C,
    ErrFetchFault  = 'h0D
  } error_e;

  typedef enum int unsigned {
    DomainCoef = 0,
    DomainNtt  = 1
  } domain_e;

  localparam int unsigned RespOkay = 0;
  localparam int unsigned RespSlverr = 2;
  localparam int unsigned RespDecerr = 3;

  `include "ond_tb_util.svh"
  `include "ond_tb_mem.svh"
  `include "ond_tb_job.svh"
  `include "ond_tb_model.svh"
  `include "ond_tb_scoreboard.svh"

endpackage
