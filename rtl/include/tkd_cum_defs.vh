// lane settings
localparam CUM_FLOOR_W = 12;
localparam CUM_FCODE_W = 3;
localparam CUM_GAIN_W = 16;
localparam CUM_RATE_W = 32;
localparam CUM_NCODE_W = 2;
localparam CUM_COUNT_W = 14;

// block shift from the symbol peak of the last 256 to 511 symbols
localparam CUM_SHIFT_W = 3;
localparam CUM_SHIFT_MAX = 7;
localparam CUM_PEAK_W = 15;
localparam CUM_PEAK_COUNT_W = 8;

// symbol powers and sums
localparam CUM_TERMS = 15;
localparam CUM_TERM_W = 16;
localparam CUM_HALF_W = 16;
localparam CUM_PROD_W = 32;
localparam CUM_SUM_W = 33;

// term order in the accumulators
localparam CUM_T_P2_RE = 0;
localparam CUM_T_P2_IM = 1;
localparam CUM_T_Q = 2;
localparam CUM_T_P4_RE = 3;
localparam CUM_T_P4_IM = 4;
localparam CUM_T_M41_RE = 5;
localparam CUM_T_M41_IM = 6;
localparam CUM_T_Q2 = 7;
localparam CUM_T_P6_RE = 8;
localparam CUM_T_P6_IM = 9;
localparam CUM_T_Q3 = 10;
localparam CUM_T_P8_RE = 11;
localparam CUM_T_P8_IM = 12;
localparam CUM_T_L2 = 13;
localparam CUM_T_L4 = 14;

// lag terms: each symbol against the four before it in its block
localparam CUM_LAGS = 4;
localparam CUM_LAG_SUM_W = 18;
localparam CUM_LAG_TERM_W = 19;
localparam CUM_LAG_HIGH_W = CUM_LAG_TERM_W - CUM_TERM_W;
localparam CUM_LAG_L2_SHIFT = 13;
localparam CUM_LAG_L4_SHIFT = 12;

// block floating point
localparam CUM_MANT_W = 16;
localparam CUM_EXP_W = 8;
localparam CUM_VAL_W = 24;
localparam CUM_XEXP_W = 10;
localparam CUM_RAW_W = 34;

// register file and program
localparam CUM_REG_W = 6;
localparam CUM_REGS = 64;
localparam CUM_PC_W = 7;
localparam CUM_OP_W = 3;
localparam CUM_INSTR_W = 21;
localparam CUM_OP_END = 3'd0;
localparam CUM_OP_MUL = 3'd1;
localparam CUM_OP_ADD = 3'd2;
localparam CUM_OP_SUB = 3'd3;
localparam CUM_OP_RAW = 3'd4;
localparam CUM_OP_CHK = 3'd5;
localparam CUM_OP_RQ = 3'd6;
localparam CUM_OP_RR = 3'd7;

// raw sources beyond the fifteen sums
localparam CUM_SRC_NOISE = 5'd16;
localparam CUM_SRC_RATE = 5'd17;
localparam CUM_SRC_EQG = 5'd18;

// noise constants, Q.10 log2
localparam CUM_K0 = 3497;
localparam CUM_LD = 6144;
localparam CUM_LS_W = 19;

// reciprocal request
localparam CUM_RECIP_IN_W = 24;
localparam CUM_RECIP_EXP_W = 6;

// tree walk
localparam CUM_WALK_MAX = 32;
localparam CUM_NODE_ADDR_W = 6;
