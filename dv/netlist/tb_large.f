../../rtl/cfg/large/ond_cfg_pkg.sv
-F tb_common.f
