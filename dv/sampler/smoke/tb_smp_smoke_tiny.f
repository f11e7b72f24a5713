-F tb_smp_smoke.f
tb_smp_smoke_tiny.sv
