[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -DTKD_BUILD_LANES=2 -DTKD_BUILD_POOL=256 tkd_dma_read.v tkd_dma_read_formal.sv --top tkd_dma_read_formal
prep -top tkd_dma_read_formal

[files]
../../rtl/dma/tkd_dma_read.v
../../rtl/include/tkd_defs.vh
../../rtl/include/tkd_dma_defs.vh
tkd_dma_read_formal.sv
