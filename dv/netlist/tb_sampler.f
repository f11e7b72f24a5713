// The sampler's testbench around its synthesized netlist, which is given on the command line
+incdir+../sampler/tb
+incdir+../tb
+define+OND_NETLIST
../../rtl/sampler/ond_smp_pkg.sv
../../rtl/cfg/small/ond_cfg_pkg.sv
../tb/ond_tb_pkg.sv
../tb/ond_tb_entropy.sv
../sampler/tb/ond_smp_tb_if.sv
../sampler/tb/ond_smp_tb_pkg.sv
../sampler/tb/tb_smp.sv
// The engine's bind in ond_nl_controls.sv finds no tb_top here and is skipped
ond_nl_controls.sv
ond_nl_smp_controls.sv
