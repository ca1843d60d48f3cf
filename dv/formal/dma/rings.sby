[tasks]
credit
order
drain

[options]
mode prove
credit: depth 6
order: depth 6
drain: depth 26

[engines]
smtbmc yices

[script]
credit: read_slang --single-unit -D CREDIT -D INVARIANTS tnx_dma_formal.vh tnx_fifo.v tnx_ram_sp.v tnx_dma_writer.v tnx_dma_credit.v tnx_dma_split.v tnx_dma_reader.v tnx_dma.v tnx_dma_formal.sv --top tnx_dma_formal
order:  read_slang --single-unit -D ORDER -D INVARIANTS tnx_dma_formal.vh tnx_fifo.v tnx_ram_sp.v tnx_dma_writer.v tnx_dma_credit.v tnx_dma_split.v tnx_dma_reader.v tnx_dma.v tnx_dma_formal.sv --top tnx_dma_formal
drain:  read_slang --single-unit -D DRAIN -D CREDIT -D INVARIANTS tnx_dma_formal.vh tnx_fifo.v tnx_ram_sp.v tnx_dma_writer.v tnx_dma_credit.v tnx_dma_split.v tnx_dma_reader.v tnx_dma.v tnx_dma_formal.sv --top tnx_dma_formal
prep -top tnx_dma_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_fifo.v
rtl/tnx_ram_sp.v
rtl/tnx_dma_writer.v
rtl/tnx_dma_credit.v
rtl/tnx_dma_split.v
rtl/tnx_dma_reader.v
rtl/tnx_dma.v
dv/formal/dma/tnx_dma_formal.vh
dv/formal/dma/tnx_dma_formal.sv
