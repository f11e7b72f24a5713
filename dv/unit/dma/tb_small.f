+incdir+../../../rtl/common
../../../rtl/cfg/small/ond_cfg_pkg.sv
../../../rtl/pkg/ond_pkg.sv
../../../rtl/common/ond_fifo.sv
../../../rtl/common/ond_residue.sv
../../../rtl/dma/ond_dma_burst.sv
../../../rtl/dma/ond_dma_unpack.sv
../../../rtl/dma/ond_dma_pack.sv
../../../rtl/dma/ond_dma_read.sv
../../../rtl/dma/ond_dma_write.sv
../../../rtl/dma/ond_dma.sv
tb_dma.sv
