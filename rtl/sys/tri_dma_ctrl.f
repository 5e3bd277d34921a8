+incdir+rtl/include
rtl/sys/tri_dma_ctrl.v
