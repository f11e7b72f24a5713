cfg/small/ond_cfg_pkg.sv
-F ond_common.f
