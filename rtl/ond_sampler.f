+incdir+common
common/ond_fifo.sv
common/ond_prefix_add.sv
sampler/ond_smp_pkg.sv
sampler/ond_smp_regs.sv
sampler/ond_smp_trivium.sv
sampler/ond_smp_prng.sv
sampler/ond_smp_uniform.sv
sampler/ond_smp_unpack.sv
sampler/ond_smp_and.sv
sampler/ond_smp_popcount.sv
sampler/ond_smp_b2a.sv
sampler/ond_smp_top.sv
