+incdir+../../../../rtl/common
../../../../rtl/sampler/ond_smp_pkg.sv
../../../../rtl/sampler/ond_smp_regs.sv
tb_regs.sv
