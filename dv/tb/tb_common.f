+incdir+.
ond_tb_dpi.cpp
ond_tb_regs_pkg.sv
ond_tb_pkg.sv
ond_tb_if.sv
ond_tb_test_pkg.sv
ond_tb_axi_mem.sv
ond_tb_axi_checker.sv
ond_tb_entropy.sv
ond_tb_fault_inject.sv
-F ../../formal/ring/ring_props.f
tb_top.sv
