// demapper point table
localparam LLR_SLOTS = 32;
localparam LLR_VALUES = 17;
localparam LLR_VALUE_BYTE = 8;
localparam LLR_VIDX_W = 5;
localparam LLR_BITS_MAX = 6;
localparam LLR_PROD_W = 32;
localparam LLR_DIST_W = 35;
localparam LLR_DELTA_W = 36;
localparam LLR_D16_W = 16;
localparam LLR_SCALE_W = 16;
localparam LLR_MAX = 31;

// lane settings latched at a burst start
localparam LLR_GAIN_W = 8;
localparam LLR_NOISE_W = 22;
localparam LLR_NOISE_MANT_W = 16;
localparam LLR_NOISE_EXP_W = 6;
localparam LLR_K_W = 16;
localparam LLR_TE_W = 8;
localparam LLR_SNR_W = 16;
localparam LLR_RADIUS_W = 16;
localparam LLR_K_PSK = 16'd16384;
localparam LLR_K_16QAM = 16'd24824;
localparam LLR_K_64QAM = 16'd26469;

// m2m4 windows
localparam LLR_WIN_LOG2 = 10;
localparam LLR_Q_W = 16;
localparam LLR_M2_W = 26;
localparam LLR_M4_W = 42;
localparam LLR_M4_LO_W = 32;
localparam LLR_S2_W = 56;
localparam LLR_ROOT_W = 28;
localparam LLR_SNR_DB = 10'd771;
localparam LLR_SNR_BASE = 2048;

// q.6 log2
localparam LLR_LOG_W = 12;
localparam LLR_LOG_FRAC = 6;

// quality monitor
localparam LLR_MON_LOG2 = 8;
localparam LLR_MON_ERR_W = 21;
localparam LLR_MON_SUM_W = 30;
localparam LLR_MON_THR_W = 30;
localparam [15:0] LLR_MON_N0_MIN = 16'd32;
localparam LLR_CNT_W = 9;
localparam LLR_CNT_LABELS = 8;
// apsk lock rule over blocks of eight windows, fractions in 1/64
localparam LLR_LOCK_LOG2 = 3;
localparam LLR_LOCK_BLOCK = 8;
localparam LLR_LOCK_CNT_W = 12;
localparam LLR_LOCK_WIN_W = 5;
localparam [LLR_LOCK_WIN_W-1:0] LLR_LOCK_WIN_LAST = 5'd31;
localparam [5:0] LLR_LOCK_FRACTION_16 = 6'd38;
localparam [5:0] LLR_LOCK_FRACTION_32 = 6'd45;

// output items, a group of three beats or one record beat
localparam LLR_GROUP_W = 384;
localparam LLR_FILL_W = 6;
localparam LLR_ITEM_ROWS_LOG2 = 4;
localparam LLR_RECORD_W = 110;
