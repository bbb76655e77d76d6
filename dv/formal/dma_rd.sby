[tasks]
safety
progress
drain
cover

[options]
safety: mode prove
safety: depth 3
progress: mode prove
progress: depth 6
drain: mode prove
drain: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
safety: read_slang --top cit_dma_rd_formal cit_pkg.sv cit_dma_pkg.sv cit_fifo.sv cit_dma_freelist.sv cit_dma_rd.sv cit_dma_rd_formal.sv
progress: read_slang --top cit_dma_rd_formal -D FORMAL_PROGRESS cit_pkg.sv cit_dma_pkg.sv cit_fifo.sv cit_dma_freelist.sv cit_dma_rd.sv cit_dma_rd_formal.sv
drain: read_slang --top cit_dma_rd_formal -D FORMAL_DRAIN cit_pkg.sv cit_dma_pkg.sv cit_fifo.sv cit_dma_freelist.sv cit_dma_rd.sv cit_dma_rd_formal.sv
cover: read_slang --top cit_dma_rd_formal -D FORMAL_COVER cit_pkg.sv cit_dma_pkg.sv cit_fifo.sv cit_dma_freelist.sv cit_dma_rd.sv cit_dma_rd_formal.sv
prep -top cit_dma_rd_formal

[files]
cit_pkg.sv
cit_dma_pkg.sv
cit_fifo.sv
cit_dma_freelist.sv
cit_dma_rd.sv
cit_dma_rd_formal.sv
