// Build parameters of the large build
package ond_cfg_pkg;

  localparam int unsigned NumLanes = 4;
  localparam int unsigned LogNumLanes = 2;
  localparam int unsigned MaxLogN = 10;
  localparam int unsigned CoefWidth = 31;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned LogBanksPerSlot = 3;
  localparam bit LargeBankMap = 1'b1;

endpackage
