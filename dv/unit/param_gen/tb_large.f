-F ../../../rtl/ond_large.f
tb_param_gen.sv
