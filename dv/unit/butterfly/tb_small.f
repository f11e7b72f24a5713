+incdir+../../../rtl/common
../../../rtl/cfg/small/ond_cfg_pkg.sv
../../../rtl/pkg/ond_pkg.sv
../../../rtl/common/ond_residue.sv
../../../rtl/common/ond_prefix_add.sv
../../../rtl/common/ond_mod_add.sv
../../../rtl/common/ond_mont_mul.sv
../../../rtl/butterfly/ond_bfly_predict.sv
../../../rtl/butterfly/ond_bfly_lane.sv
../../../rtl/butterfly/ond_bfly_array.sv
tb_ond_mont_mul.sv
tb_ond_bfly_array.sv
