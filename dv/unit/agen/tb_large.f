+incdir+../../../rtl/common
../../../rtl/cfg/large/ond_cfg_pkg.sv
../../../rtl/pkg/ond_pkg.sv
../../../rtl/sequencer/ond_seq_pkg.sv
../../../rtl/sequencer/ond_seq_agen.sv
tb_agen.sv
