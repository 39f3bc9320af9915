// frame and bins
localparam PSD_LOG2N = 12;
localparam PSD_N = 4096;
localparam PSD_BIN_W = 12;
localparam PSD_HALF_BIN = 12'd2048;
localparam PSD_LAST_BIN = 12'd4095;

// window, unsigned q1.15, quarter-period rom of t[0..1024]
localparam PSD_WIN_W = 16;
localparam PSD_WIN_ONE = 16'd32768;
localparam PSD_WIN_ADDR_W = 11;
localparam PSD_WIN_QUARTER = 12'd1024;
localparam PSD_WIN_ROUND = 1024;
localparam PSD_WIN_SHIFT = 11;
localparam PSD_WIN_PROD_W = 29;

// fft core
localparam PSD_FFT_IN_W = 16;
localparam PSD_FFT_OUT_W = 24;
localparam PSD_FFT_TW_W = 16;
localparam PSD_FFT_SHIFT_MASK = 32'h0000_0F00;

// bin power, p = (re^2 + im^2 + 2^13) >> 14, 12-bit partial products
localparam PSD_PART_W = 12;
localparam PSD_SQ_W = 24;
localparam PSD_PWR_SHIFT = 14;
localparam PSD_PWR_ROUND = 8192;
localparam PSD_PWR_W = 32;

// welch accumulator, two banks, add split in halves
localparam PSD_ACC_W = 40;
localparam PSD_ACC_LO_W = 20;

// frames per period, 2 << fcode
localparam PSD_FCODE_W = 3;
localparam PSD_FRAME_CNT_W = 9;

// log2 power, unsigned q6.6
localparam PSD_LOG_W = 12;
localparam PSD_LOG_FRAC = 6;
localparam PSD_MANT_W = 6;
localparam PSD_EXP_W = 6;

// thresholds and dip depth, unsigned q4.6 log2
localparam PSD_TH_W = 10;

// centred moving average of 16 bins for the dip decisions
localparam PSD_SMOOTH_LOG2 = 4;
localparam PSD_SMOOTH_BINS = 16;
localparam PSD_SMOOTH_HALF = 8;
localparam PSD_SMOOTH_W = 16;

// signed detector levels
localparam PSD_LVL_W = 14;

// band sums over a pass, carry split in halves
localparam PSD_CSUM_W = 52;
localparam PSD_CSUM_LO_W = 26;

// carrier width in bins, 1 to 4096
localparam PSD_WIDTH_W = 13;

// floor histogram, 1/8 octave bins, 25th percentile
localparam PSD_HIST_BINS = 256;
localparam PSD_HIST_IDX_W = 8;
localparam PSD_HIST_SHIFT = 3;
localparam PSD_HIST_CNT_W = 13;
localparam PSD_FLOOR_RANK = 13'd1024;
localparam PSD_HIST_HALF_STEP = 4;

// floor smoothing, unsigned q6.10 state, gain 1/4
localparam PSD_FLOOR_XFRAC = 4;
localparam PSD_FLOOR_X_W = 16;
localparam PSD_FLOOR_ALPHA = 2;

// detection table
localparam PSD_DET_CNT_W = 5;
localparam PSD_DET_CENTER_W = 12;
localparam PSD_DET_WIDTH_W = 13;
localparam PSD_DET_POWER_W = 12;
