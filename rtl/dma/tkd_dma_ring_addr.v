module tkd_dma_ring_addr (
    base,
    index,
    addr
);
  `include "tkd_defs.vh"
  `include "tkd_dma_defs.vh"
  localparam AW = TKD_AXI_ADDR_W;
  localparam IW = TKD_DMA_INDEX_W;

  input wire [AW-1:4] base;
  input wire [IW-1:0] index;
  output wire [AW-1:0] addr;

  // base + 16 x index, the upper part only takes the carry
  wire [IW:0] low = {1'b0, base[4+:IW]} + {1'b0, index};
  wire [AW-1:IW+4] high = low[IW] ? base[AW-1:IW+4] + 1'b1 : base[AW-1:IW+4];

  assign addr = {high, low[IW-1:0], 4'b0000};

endmodule
