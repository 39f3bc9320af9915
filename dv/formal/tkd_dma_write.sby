[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -DTKD_BUILD_LANES=2 -DTKD_BUILD_POOL=256 tkd_fifo.v tkd_dma_write.v tkd_dma_write_formal.sv --top tkd_dma_write_formal
prep -top tkd_dma_write_formal
# The bound is counted in bursts, so the moment of each grant is left free. That also covers
# every AXI handshake and beat pipeline that can_issue waits for.
flatten
cutpoint w:u_write.can_issue
opt_clean

[files]
../../rtl/common/tkd_fifo.v
../../rtl/dma/tkd_dma_write.v
../../rtl/include/tkd_defs.vh
../../rtl/include/tkd_regmap.vh
../../rtl/include/tkd_dma_defs.vh
tkd_dma_write_formal.sv
