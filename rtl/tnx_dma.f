rtl/tnx_dma_writer.v
rtl/tnx_dma_credit.v
rtl/tnx_dma_split.v
rtl/tnx_dma_reader.v
rtl/tnx_dma.v
