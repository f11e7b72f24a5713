// Register offsets and fields for the testbench, taken from the register header
package ond_tb_regs_pkg;

  import "DPI-C" function int ond_reg_offset(input string name);
  import "DPI-C" function int ond_ring_reg_offset(
    input string name,
    input int    ring
  );
  import "DPI-C" function int ond_reg_constant(input string name);

  function automatic logic [11:0] reg_addr(string name);
    int offset = ond_reg_offset(name);
    if (offset < 0) $fatal(1, "unknown register %s", name);
    return offset[11:0];
  endfunction

  function automatic logic [11:0] ring_reg_addr(string name, int ring);
    int offset = ond_ring_reg_offset(name, ring);
    if (offset < 0) $fatal(1, "unknown ring register %s", name);
    return offset[11:0];
  endfunction

  function automatic int unsigned reg_constant(string name);
    int value = ond_reg_constant(name);
    if (value == -1) $fatal(1, "unknown register constant %s", name);
    return value;
  endfunction

endpackage
