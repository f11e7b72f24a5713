+incdir+../../../../rtl/common
../../../../rtl/sampler/ond_smp_pkg.sv
../../../../rtl/sampler/ond_smp_trivium.sv
../../../../rtl/sampler/ond_smp_prng.sv
tb_prng.sv
