-F ../../../rtl/ond_sampler.f
tb_smp_smoke.sv
