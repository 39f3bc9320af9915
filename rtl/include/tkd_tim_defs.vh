// pipeline
localparam TIM_TAG_STAGES = 25;

// rotator
localparam TIM_COS_W = 15;

// timing nco, U2.30 step
localparam TIM_ACC_W = 30;
localparam TIM_STEP_W = 32;
localparam TIM_RECIP_W = 16;
localparam TIM_WEFF_MIN = 32'h2000_0000;
localparam TIM_WEFF_MAX = 32'h7fff_ffff;

// correction queue, indexed by symbol count
localparam TIM_QUEUE_DEPTH = 32;
localparam TIM_QUEUE_W = 5;
localparam TIM_CORR_W = 32;
localparam TIM_DUE_W = 8;
localparam TIM_DELAY_SYMBOLS = 16;

// farrow, mu from two products with the halves of recip
localparam TIM_MU_W = 16;
localparam TIM_RECIP_HALF = 8;
localparam TIM_MU_PART_W = TIM_RECIP_W + TIM_RECIP_HALF;

// matched filter
localparam TIM_TAPS = 65;
localparam TIM_HALF_TAPS = 33;
localparam TIM_LINE = 64;
localparam TIM_PRE_W = 17;
localparam TIM_PROD_W = 33;
localparam TIM_SUM_W = 40;

// level shift, measured over z(32) .. z(287) and applied from z(320)
localparam TIM_COUNT_W = 9;
localparam TIM_WINDOW_FIRST = 9'd32;
localparam TIM_WINDOW_LAST = 9'd287;
localparam TIM_SHIFT_FROM = 9'd320;
localparam TIM_POWER_W = 24;
localparam TIM_LEVEL_W = 32;
localparam TIM_LEVEL_TARGET = 27;
localparam TIM_SHIFT_MIN = -1;
localparam TIM_SHIFT_MAX = 7;

// gardner loop
localparam TIM_GAIN_W = 17;
localparam TIM_INT_W = 32;
