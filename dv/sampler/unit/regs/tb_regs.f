+incdir+../../../../rtl/common
../../../../rtl/sampler/ond_smp_pkg.sv
../../../../rtl/sampler/ond_smp_regs.sv
-F ../common/ond_smp_unit.f
tb_regs.sv
