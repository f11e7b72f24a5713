+incdir+../../../tb
-F ../../../../rtl/ond_sampler.f
../../../../rtl/cfg/small/ond_cfg_pkg.sv
../../../tb/ond_tb_pkg.sv
-F ../common/ond_smp_unit.f
tb_popcount.sv
