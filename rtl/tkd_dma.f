-F common.f
dma/tkd_dma_input.v
dma/tkd_dma_lane.v
dma/tkd_dma_join.v
dma/tkd_dma_write.v
dma/tkd_dma_read.v
dma/tkd_dma.v
