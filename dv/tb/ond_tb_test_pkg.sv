// Test environment and tests of the top-level testbench
package ond_tb_test_pkg;
  import ond_tb_pkg::*;
  import ond_tb_regs_pkg::*;

  `include "ond_tb_env.svh"

endpackage
