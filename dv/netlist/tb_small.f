../../rtl/cfg/small/ond_cfg_pkg.sv
-F tb_common.f
