rtl/tnx_dma.v
