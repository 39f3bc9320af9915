// nco and sine table
localparam TKD_DDC_PHASE_W = 32;
localparam TKD_DDC_PHASE_USED = 12;
localparam TKD_DDC_SINE_ADDR_W = 10;
localparam TKD_DDC_FOLD_ADDR_W = 9;
localparam TKD_DDC_SINE_W = 15;
localparam TKD_DDC_TRIG_W = 16;

// mixer
localparam TKD_DDC_PROD_W = 28;
localparam TKD_DDC_MIX_SUM_W = 29;
localparam TKD_DDC_MIX_SHIFT = 12;

// samples between stages
localparam TKD_DDC_DATA_W = 16;

// cic, order 4, registers split into two carry-pipelined halves
localparam TKD_DDC_CIC_ORDER = 4;
localparam TKD_DDC_CIC_W = 40;
localparam TKD_DDC_CIC_HALF_W = 20;
localparam TKD_DDC_RATIO_W = 6;

// filters
localparam TKD_DDC_COEF_W = 16;
localparam TKD_DDC_ACC_W = 32;
localparam TKD_DDC_HB_SHIFT = 15;
localparam TKD_DDC_HB_CENTRE_SHIFT = 14;
localparam TKD_DDC_DROOP_TAPS = 7;
localparam TKD_DDC_DROOP_SHIFT = 14;
localparam TKD_DDC_TREE_TERMS = 8;

// lane gain, unsigned with 8 fractional bits
localparam TKD_DDC_GAIN_W = 16;
localparam TKD_DDC_GAIN_SHIFT = 8;

// adc beat count, two carry-pipelined halves
localparam TKD_DDC_COUNT_HALF_W = 32;

// i and q share control, data buses pack {q, i}
localparam TKD_DDC_CHANNELS = 2;
localparam TKD_DDC_TREE_LATENCY = 3;
