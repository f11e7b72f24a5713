-F tb_smp.f
tb_smp_reduced.sv
