// Build parameters of the small build
package ond_cfg_pkg;

  localparam int unsigned NumLanes = 1;
  localparam int unsigned LogNumLanes = 0;
  localparam int unsigned MaxLogN = 9;
  localparam int unsigned CoefWidth = 24;
  localparam int unsigned AxiDataWidth = 64;
  localparam int unsigned NumSlots = 6;
  localparam int unsigned LogBanksPerSlot = 2;
  localparam bit LargeBankMap = 1'b0;

endpackage
