// equalizer
localparam CAR_TAPS = 12;
localparam CAR_TAP_W = 32;
localparam CAR_COEF_W = 16;
localparam CAR_PROD_W = 33;
localparam CAR_FIR_W = 37;
localparam CAR_HIST = 43;
localparam CAR_UPD_LAG = 32;
localparam CAR_SHIFT_W = 5;
localparam CAR_TAP_START = 32'h3000_0000;
localparam CAR_TAP_CENTER = 5;
localparam CAR_FIRST_SYMBOL_T = 5;

// delayed corrections, one entry per symbol modulo 16
localparam CAR_DELAY = 16;
localparam CAR_DELAY_W = 4;
localparam CAR_GEN_W = 3;

// lane modes
localparam CAR_MODE_W = 2;
localparam CAR_MODE_ACQ = 2'd0;
localparam CAR_MODE_RUN = 2'd1;
localparam CAR_MODE_HOLD = 2'd2;

// phase loop
localparam CAR_PHASE_W = 32;
localparam CAR_GAIN_W = 16;
localparam CAR_SETTLE_W = 5;
localparam CAR_MEAN_SHIFT = 11;

// slicer
localparam CAR_SLOTS = 32;
localparam CAR_VALUES = 17;
localparam CAR_VIDX_W = 5;
localparam CAR_LABEL_W = 6;
localparam CAR_DIST_W = 35;
localparam CAR_RADIUS_W = 16;

// noise gain of the held taps
localparam CAR_LAG_W = 4;
localparam CAR_NOISE_COEF_W = 16;
localparam CAR_S_W = 36;
localparam CAR_G_W = 58;

// apsk offset estimate
localparam CAR_ANGLE_W = 16;
localparam CAR_CORDIC_W = 18;
localparam CAR_CORDIC_STEPS = 14;
localparam CAR_CORDIC_STAGES = 15;
localparam CAR_ACC_W = 28;
localparam CAR_ACCS = 10;
localparam CAR_LAGS = 5;
localparam CAR_LAG_HIST = 16;
localparam CAR_ACC_WORD_W = CAR_ACCS * 2 * CAR_ACC_W;
localparam CAR_Q_W = 18;
localparam CAR_WINDOW_SUM_W = 26;
localparam CAR_RING_SQ_W = 18;
localparam CAR_GATE_W = 22;
localparam CAR_EST_W = 40;
localparam CAR_RECIP12 = 17'd87381;

// phase and frequency at the decision from y^2, y^4 and y^8 over the block
localparam CAR_POWERS = 3;
localparam CAR_POW_W = 32;
localparam CAR_HALF_SUM_W = 25;
localparam CAR_HALF_LEN = 512;
localparam CAR_HALF_WORD_W = 2 * CAR_POWERS * 2 * CAR_HALF_SUM_W;
localparam CAR_BLOCK_COUNT_W = 14;

// fourth power of the 16APSK and 32APSK inner rings over the last two 1,024-symbol windows
localparam CAR_RINGS = 2;
localparam CAR_INNER_WINDOW_W = 26;
localparam CAR_INNER_RECENT_W = 27;
localparam CAR_INNER_WINDOW_BITS = 10;
localparam CAR_INNER_ENTRY_W = 2 * CAR_INNER_RECENT_W + 2 * CAR_INNER_WINDOW_W;
localparam CAR_INNER_WORD_W = CAR_RINGS * CAR_INNER_ENTRY_W;
localparam CAR_APSK_WORD_W = CAR_ACC_WORD_W + CAR_HALF_WORD_W + CAR_INNER_WORD_W;
localparam CAR_VECTORS = CAR_ACCS + 3 * CAR_POWERS + CAR_RINGS;
localparam CAR_HALF_TURN = 16'h8000;

// start check of an APSK decision, counted in symbols since the decision. the count runs to
// CAR_RUN_LAST and goes on from CAR_LATER_APPLY, so the repeated window and its correction recur
// every 1,024 symbols
localparam CAR_RUN_W = 11;
localparam CAR_START_FROM = 11'd64;
localparam CAR_START_LAST = 11'd215;
localparam CAR_START_APPLY = 11'd256;
localparam CAR_SECOND_FROM = 11'd288;
localparam CAR_SECOND_LAST = 11'd727;
localparam CAR_LATER_APPLY = 11'd768;
localparam CAR_REPEAT_FROM = 11'd800;
localparam CAR_REPEAT_LAST = 11'd1751;
localparam CAR_RUN_LAST = 11'd1791;
localparam CAR_STEPS_W = 3;
// round(2^16 / 3), a third of the 16APSK fine phase
localparam CAR_THIRD = 15'd21845;
// round(2^32 / 12), 30 degrees
localparam CAR_THIRTY_DEGREES = 32'h1555_5555;

// round(2^16 atan(2^-i) / (2 pi)), i = 0 .. 13
localparam [CAR_CORDIC_STEPS*CAR_ANGLE_W-1:0] CAR_ATAN = {
    16'd1, 16'd3, 16'd5, 16'd10, 16'd20, 16'd41, 16'd81,
    16'd163, 16'd326, 16'd651, 16'd1297, 16'd2555, 16'd4836, 16'd8192};
