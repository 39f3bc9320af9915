// frame and passes
localparam CYC_PAIRS = 4096;
localparam CYC_POS_W = 13;
localparam CYC_BIN_W = 13;
localparam CYC_HALF_W = 12;
localparam CYC_FILTER_LEAD = 6;
localparam CYC_CORE_LAT = 4138;
localparam CYC_LEVEL_PAIRS = 16;
localparam CYC_LEVEL_LEAD = CYC_LEVEL_PAIRS + 2;
localparam CYC_FLUSH_PAIRS = CYC_FILTER_LEAD + CYC_LEVEL_LEAD + CYC_CORE_LAT;
localparam CYC_NEXT_LEAD = 4;
localparam CYC_FIFO_LOG2 = 3;

// pass tags carried with each pair
localparam CYC_TAG_W = 2;
localparam [1:0] CYC_TAG_NONE = 2'd0;
localparam [1:0] CYC_TAG_PASS1 = 2'd1;
localparam [1:0] CYC_TAG_PASS2 = 2'd2;
localparam [1:0] CYC_TAG_FLUSH = 2'd3;

// datapath widths
localparam CYC_SMP_W = 16;
localparam CYC_FFT_W = 24;
localparam CYC_POW_W = 48;
localparam CYC_SUM_W = 61;
localparam CYC_P_W = 28;
localparam CYC_R1_W = 46;
localparam CYC_LOG_W = 12;
localparam CYC_Q_W = 16;
localparam CYC_K_W = 3;
localparam CYC_IDX_W = 18;
localparam CYC_KDELAY = 8;

// fft cores
localparam CYC_SHIFT_MASK = 'h1F00;

// half-band taps h(0), h(2) .. h(10) and the centre h(11)
localparam signed [15:0] CYC_H0 = -16'sd238;
localparam signed [15:0] CYC_H2 = 16'sd451;
localparam signed [15:0] CYC_H4 = -16'sd871;
localparam signed [15:0] CYC_H6 = 16'sd1610;
localparam signed [15:0] CYC_H8 = -16'sd3195;
localparam signed [15:0] CYC_H10 = 16'sd10435;
localparam CYC_HC_SHIFT = 14;

// search windows
localparam CYC_K_MIN = 2;
localparam CYC_K_MAX = 4094;
localparam CYC_WIN_LO = 43691;
localparam CYC_WIN_HI = 3449;
localparam CYC_WIN_HALF = 21845;
localparam [12:0] CYC_WIDTH_MARGIN = 13'd4;
localparam [31:0] CYC_RATE_MIN = 32'd19088744;
localparam CYC_H_MAX = 4095;
// bins at which the tilt of the rate search steps up by one octave, from tkd_float_cyc.py tilt
localparam CYC_TILT_W = 3;
localparam CYC_TILT_MAX = 6;
localparam [11:0] CYC_TILT_BIN1 = 12'd2028;
localparam [11:0] CYC_TILT_BIN2 = 12'd2952;
localparam [11:0] CYC_TILT_BIN3 = 12'd3416;
localparam [11:0] CYC_TILT_BIN4 = 12'd3664;
localparam [11:0] CYC_TILT_BIN5 = 12'd3828;
localparam [11:0] CYC_TILT_BIN6 = 12'd3964;
localparam CYC_BG_NEAR = 4;
localparam CYC_BG_FAR = 64;

// padding correction G as block floating point
localparam [15:0] CYC_G8K_MANT = 16'd16384;
localparam [15:0] CYC_G4K_MANT = 16'd20356;
localparam [15:0] CYC_G2K_MANT = 16'd29082;
localparam [7:0] CYC_G8K_EXP = -8'sd14;
localparam [7:0] CYC_G4K_EXP = -8'sd13;
localparam [7:0] CYC_G2K_EXP = -8'sd13;
localparam CYC_FRAC_SHIFT = 19;
localparam CYC_FRAC_MAX = 1 << 18;

// line stores, hold-back of the x^8 writes
localparam CYC_NEAR_DELAY = 12;

// reciprocal port
localparam CYC_RECIP_IN_W = 24;
localparam CYC_RECIP_TAG_W = 8;

// roll-off banks
localparam CYC_BANK_RULES = 6;
