-F ../../../rtl/ond_small.f
tb_param_gen.sv
