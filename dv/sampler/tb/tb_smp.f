+incdir+.
+incdir+../../tb
-F ../../../rtl/ond_sampler.f
../../../rtl/cfg/small/ond_cfg_pkg.sv
../../tb/ond_tb_pkg.sv
../../tb/ond_tb_entropy.sv
ond_smp_tb_if.sv
ond_smp_tb_pkg.sv
tb_smp.sv
