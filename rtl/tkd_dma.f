-F common.f
dma/tkd_dma_input.v
dma/tkd_dma_ring_addr.v
dma/tkd_dma_fetch.v
dma/tkd_dma_store.v
dma/tkd_dma_complete.v
dma/tkd_dma_stop.v
dma/tkd_dma_slots.v
dma/tkd_dma_lane.v
dma/tkd_dma_join.v
dma/tkd_dma_write.v
dma/tkd_dma_read.v
dma/tkd_dma.v
