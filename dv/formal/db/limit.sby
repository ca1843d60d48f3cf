[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 30

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D FORMAL tnx_ram_sp.v tnx_fifo.v tnx_dma_split.v tnx_dma_reader.v tnx_db_limit.v tnx_db_limit_formal.sv --top tnx_db_limit_formal
prep -top tnx_db_limit_formal
memory_map
opt -fast

[files]
rtl/tnx_defs.vh
rtl/tnx_ram_sp.v
rtl/tnx_fifo.v
rtl/tnx_dma_split.v
rtl/tnx_dma_reader.v
rtl/tnx_db_limit.v
dv/formal/db/tnx_db_limit_formal.sv
