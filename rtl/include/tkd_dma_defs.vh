// record fields from tkd_sch (sch_dma_rec)
localparam TKD_DR_TIME_LSB = 0;
localparam TKD_DR_FIRST_SEQ_LSB = 64;
localparam TKD_DR_SAMPLES_LSB = 96;
localparam TKD_DR_RATE_LSB = 128;
localparam TKD_DR_OFFSET_LSB = 160;
localparam TKD_DR_BURST_LSB = 192;
localparam TKD_DR_CLS_LSB = 208;
localparam TKD_DR_DCODE_LSB = 212;
localparam TKD_DR_LANE_LSB = 215;
localparam TKD_DR_EPOCH_LSB = TKD_DR_LANE_LSB + TKD_LANE_W;
localparam TKD_DR_TOKEN = TKD_DR_EPOCH_LSB + TKD_EPOCH_W;
localparam TKD_DR_ACQ = TKD_DR_TOKEN + 1;
localparam TKD_DR_REJECT = TKD_DR_TOKEN + 2;
localparam TKD_DR_ERROR = TKD_DR_TOKEN + 3;
localparam TKD_DR_W = TKD_DR_TOKEN + 4;

// output fifo per lane, in beats
localparam TKD_DMA_FIFO_AW = 6;
localparam TKD_DMA_FIFO_PTR_W = 7;
localparam TKD_DMA_FIFO_DEPTH = 64;

// held descriptors and record entries per lane
localparam TKD_DMA_SLOTS = 4;
localparam TKD_DMA_SLOT_W = 2;
localparam TKD_DMA_HELD_W = 3;
localparam TKD_DMA_REC_BEATS = 3;

// record fields and tokens waiting for the join, per lane, the record rate rule and the
// longest delay from a record's fields to its token
localparam TKD_DMA_JOIN_LOG2 = 2;
localparam TKD_DMA_JOIN_RECORDS = 3;
localparam TKD_DMA_JOIN_DRAIN = 256;
localparam TKD_DMA_JOIN_DELAY = 222;

// record burst part, {final, first beat}
localparam TKD_DMA_PART_W = 3;

// buffer length and position in beats, ring index
localparam TKD_DMA_LEN_W = 20;
localparam TKD_DMA_INDEX_W = 12;
localparam TKD_DMA_LOG2_W = 4;
localparam TKD_DMA_WEIGHT_W = 4;
localparam TKD_DMA_PAGE_BEATS_W = 8;

// write bursts
localparam TKD_DMA_BURST_MAX = 16;
localparam TKD_DMA_BEATS_W = 5;
localparam TKD_DMA_OUTSTANDING = 8;
localparam TKD_DMA_OUT_W = 4;
localparam TKD_DMA_KIND_W = 2;
localparam TKD_DMA_KIND_DATA = 2'd0;
localparam TKD_DMA_KIND_RECORD = 2'd1;
localparam TKD_DMA_KIND_DONE = 2'd2;

// axi constants
localparam TKD_AXI_SIZE_16 = 3'b100;
localparam TKD_AXI_BURST_INCR = 2'b01;
localparam TKD_AXI_CACHE_NORMAL = 4'b0010;
localparam TKD_AXI_RESP_W = 2;
