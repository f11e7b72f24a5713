+incdir+../../../../rtl/common
../../../../rtl/common/ond_fifo.sv
../../../../rtl/sampler/ond_smp_pkg.sv
../../../../rtl/sampler/ond_smp_trivium.sv
../../../../rtl/sampler/ond_smp_prng.sv
../../../../rtl/sampler/ond_smp_uniform.sv
-F ../common/ond_smp_unit.f
tb_uniform.sv
