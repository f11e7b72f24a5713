// No fault injector or ring properties, since both name RTL hierarchy
+incdir+../tb
+incdir+../../rtl/common
+define+OND_NETLIST
../../rtl/pkg/ond_pkg.sv
../../rtl/sequencer/ond_seq_pkg.sv
-F ../../rtl/ond_macros.f
../tb/ond_tb_dpi.cpp
../tb/ond_tb_regs_pkg.sv
../tb/ond_tb_pkg.sv
../tb/ond_tb_if.sv
../tb/ond_tb_test_pkg.sv
../tb/ond_tb_axi_mem.sv
../tb/ond_tb_axi_checker.sv
../tb/ond_tb_entropy.sv
../tb/tb_top.sv
ond_nl_controls.sv
