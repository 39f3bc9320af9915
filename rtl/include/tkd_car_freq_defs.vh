// lag frequency of the block, lags 1, 4, 16, 64, 256 and 512
localparam CAR_FREQ_LAGS = 6;
localparam [4*CAR_FREQ_LAGS-1:0] CAR_FREQ_LAG_BITS = {4'd9, 4'd8, 4'd6, 4'd4, 4'd2, 4'd0};
localparam CAR_FREQ_VECTORS = 2 * CAR_FREQ_LAGS;
localparam CAR_FREQ_POW_W = 16;
localparam CAR_FREQ_SUM_W = 30;
localparam CAR_FREQ_VECTOR_W = 2 * CAR_FREQ_SUM_W;
localparam CAR_FREQ_WORD_W = CAR_FREQ_LAGS * CAR_FREQ_VECTOR_W;
localparam CAR_FREQ_COUNT_W = 14;
localparam CAR_FREQ_CHAIN_W = 36;
localparam CAR_FREQ_HIST = 4;

// far flags per lane, one per start value of h
localparam CAR_FREQ_FAR_W = 3;
localparam CAR_FREQ_FAR_BPSK = 0;
localparam CAR_FREQ_FAR_SQUARE = 1;
localparam CAR_FREQ_FAR_8PSK = 2;

// half the range of h, in 2^-36 cycles per symbol
localparam [CAR_FREQ_CHAIN_W-1:0] CAR_FREQ_LIMIT_BPSK = 36'h0_0100_0000;
localparam [CAR_FREQ_CHAIN_W-1:0] CAR_FREQ_LIMIT_SQUARE = 36'h0_0080_0000;
localparam [CAR_FREQ_CHAIN_W-1:0] CAR_FREQ_LIMIT_8PSK = 36'h0_0040_0000;

// start phase of a lane loaded with a far lag frequency, counted in symbols since the decision. both
// errors stay discarded up to CAR_OPEN_RUN, whose update is that of the first symbol after the correction
localparam CAR_OPEN_FROM = 11'd16;
localparam CAR_OPEN_LAST = 11'd223;
localparam CAR_OPEN_RUN = 11'd272;
localparam CAR_OPEN_SUM_W = 24;
localparam CAR_OPEN_SHIFT_W = 4;
localparam [1:0] CAR_OPEN_POWER2 = 2'd0;
localparam [1:0] CAR_OPEN_POWER4 = 2'd1;
localparam [1:0] CAR_OPEN_POWER8 = 2'd2;
