+incdir+../../../rtl/common
../../../rtl/cfg/small/ond_cfg_pkg.sv
../../../rtl/pkg/ond_pkg.sv
../../../rtl/common/ond_prefix_add.sv
../../../rtl/common/ond_mod_add.sv
../../../rtl/common/ond_mont_mul.sv
../../../rtl/checker/ond_chk_horner.sv
../../../rtl/checker/ond_chk_group.sv
../../../rtl/checker/ond_chk_combine.sv
../../../rtl/checker/ond_chk_setup.sv
../../../rtl/checker/ond_chk_shadow.sv
../../../rtl/checker/ond_chk_bind.sv
../../../rtl/checker/ond_checker.sv
tb_checker.sv
