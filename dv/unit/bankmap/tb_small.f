../../../rtl/cfg/small/ond_cfg_pkg.sv
../../../rtl/pkg/ond_pkg.sv
tb_bankmap.sv
