+incdir+../../../../rtl/common
../../../../rtl/sampler/ond_smp_pkg.sv
../../../../rtl/sampler/ond_smp_trivium.sv
../../../../rtl/sampler/ond_smp_prng.sv
-F ../common/ond_smp_unit.f
tb_prng.sv
