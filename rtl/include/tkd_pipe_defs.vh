// T/2 sample token, tkd_tim to tkd_car
localparam TKD_HS_I_LSB = 0;
localparam TKD_HS_Q_LSB = 16;
localparam TKD_HS_SEQ_LSB = 32;
localparam TKD_HS_EPOCH_LSB = 64;
localparam TKD_HS_LANE_LSB = 68;
localparam TKD_HS_FLAG_LSB = TKD_HS_LANE_LSB + TKD_LANE_W;
localparam TKD_HS_FLAG_W = 4;
localparam TKD_HS_SHIFT_LSB = TKD_HS_FLAG_LSB + TKD_HS_FLAG_W;
localparam TKD_HS_SHIFT_W = 4;
localparam TKD_HS_W = TKD_HS_SHIFT_LSB + TKD_HS_SHIFT_W;
localparam TKD_HS_DATA_W = 16;
localparam TKD_HS_FRAC = 15;

// symbol token, tkd_car to tkd_llr and tkd_cum
localparam TKD_SY_I_LSB = 0;
localparam TKD_SY_Q_LSB = 16;
localparam TKD_SY_DEC_LSB = 32;
localparam TKD_SY_DEC_W = 6;
localparam TKD_SY_CLS_LSB = 38;
localparam TKD_SY_SEQ_LSB = 42;
localparam TKD_SY_EPOCH_LSB = 74;
localparam TKD_SY_LANE_LSB = 78;
localparam TKD_SY_FLAG_LSB = TKD_SY_LANE_LSB + TKD_LANE_W;
localparam TKD_SY_FLAG_W = 4;
localparam TKD_SY_W = TKD_SY_FLAG_LSB + TKD_SY_FLAG_W;
localparam TKD_SY_DATA_W = 16;
localparam TKD_SY_FRAC = 14;

// flag bits shared by the T/2 sample and symbol tokens
localparam TKD_PF_STROBE = 0;
localparam TKD_PF_BOUNDARY = 1;
localparam TKD_PF_BLOCK = 2;
localparam TKD_PF_MARK = 3;

// symbol token flag 0 means acquisition (no llrs) instead of strobe
localparam TKD_PF_ACQ = 0;

// equalizer noise gain, tkd_car to tkd_cum, at the block start
localparam TKD_EQG_MANT_W = 16;
localparam TKD_EQG_EXP_W = 6;

// llr beat token, tkd_llr to tkd_dma
localparam TKD_LB_DATA_LSB = 0;
localparam TKD_LB_BEAT_LSB = 128;
localparam TKD_LB_BEAT_W = 2;
localparam TKD_LB_KIND_LSB = 130;
localparam TKD_LB_EPOCH_LSB = 131;
localparam TKD_LB_LANE_LSB = 135;
localparam TKD_LB_W = TKD_LB_LANE_LSB + TKD_LANE_W;
localparam TKD_LB_KIND_DATA = 1'b0;
localparam TKD_LB_KIND_RECORD = 1'b1;

// record token, in the data field of a record beat
localparam TKD_RT_BURST_LSB = 0;
localparam TKD_RT_FIRST_LSB = 16;
localparam TKD_RT_COUNT_LSB = 48;
localparam TKD_RT_COUNT_W = 32;
localparam TKD_RT_SNR_LSB = 80;
localparam TKD_RT_SNR_W = 16;
localparam TKD_RT_CLS_LSB = 96;
localparam TKD_RT_PAD_LSB = 100;
localparam TKD_RT_PAD_W = 6;
localparam TKD_RT_FLAG_LSB = 106;
localparam TKD_RT_FLAG_W = 4;
localparam TKD_RT_FLAG_ACQ = 0;
localparam TKD_RT_FLAG_SNR_LOW = 1;
localparam TKD_RT_FLAG_RECLASS = 2;
localparam TKD_RT_FLAG_SHORT = 3;

// reclassification request, tkd_llr to tkd_sch
localparam TKD_RQ_SEQ_LSB = 0;
localparam TKD_RQ_EPOCH_LSB = 32;
localparam TKD_RQ_LANE_LSB = 36;
localparam TKD_RQ_REASON_LSB = TKD_RQ_LANE_LSB + TKD_LANE_W;
localparam TKD_RQ_REASON_W = 2;
localparam TKD_RQ_W = TKD_RQ_REASON_LSB + TKD_RQ_REASON_W;
localparam TKD_RQ_REASON_ERROR = 2'd1;
localparam TKD_RQ_REASON_POINTS = 2'd2;

// cyclic result, tkd_cyc to tkd_sch
localparam TKD_CYR_RATE_LSB = 0;
localparam TKD_CYR_RATE_W = 32;
localparam TKD_CYR_OFFSET_LSB = 32;
localparam TKD_CYR_OFFSET_W = 32;
localparam TKD_CYR_QUAL_LSB = 64;
localparam TKD_CYR_QUAL_W = 16;
localparam TKD_CYR_HINT_LSB = 80;
localparam TKD_CYR_BANK_LSB = 82;
localparam TKD_CYR_BANK_W = 3;
localparam TKD_CYR_STATUS_LSB = 85;
localparam TKD_CYR_STATUS_W = 3;
localparam TKD_CYR_SRC_LSB = 88;
localparam TKD_CYR_EPOCH_LSB = 89;
localparam TKD_CYR_LANE_LSB = 93;
localparam TKD_CYR_W = TKD_CYR_LANE_LSB + TKD_LANE_W;

// cyclic result status
localparam TKD_CYS_OK = 3'd0;
localparam TKD_CYS_LOW_QUALITY = 3'd1;
localparam TKD_CYS_BANDWIDTH = 3'd2;
localparam TKD_CYS_LOW_SPS = 3'd3;
localparam TKD_CYS_ABORT = 3'd7;

// offset source
localparam TKD_CYO_LINE = 1'b0;
localparam TKD_CYO_CENTROID = 1'b1;

// roll-off banks, alpha = 0.05 * (bank + 1)
localparam TKD_BANK_W = 3;
localparam TKD_BANK_COUNT = 7;

// cumulant result, tkd_cum to tkd_sch
localparam TKD_CMR_CLS_LSB = 0;
localparam TKD_CMR_NOISE_MANT_LSB = 4;
localparam TKD_CMR_NOISE_MANT_W = 16;
localparam TKD_CMR_NOISE_EXP_LSB = 20;
localparam TKD_CMR_NOISE_EXP_W = 6;
localparam TKD_CMR_GAIN_LSB = 26;
localparam TKD_CMR_GAIN_W = 16;
localparam TKD_CMR_LEAF_LSB = 42;
localparam TKD_CMR_LEAF_W = 5;
localparam TKD_CMR_STATUS_LSB = 47;
localparam TKD_CMR_STATUS_W = 2;
localparam TKD_CMR_EPOCH_LSB = 49;
localparam TKD_CMR_LANE_LSB = 53;
localparam TKD_CMR_W = TKD_CMR_LANE_LSB + TKD_LANE_W;
localparam TKD_CMS_OK = 2'd0;
localparam TKD_CMS_REJECT = 2'd1;
localparam TKD_CMS_SHORT = 2'd2;
localparam TKD_CMS_ABORT = 2'd3;

// decision tree node
localparam TKD_NODE_COUNT = 32;
localparam TKD_NODE_IDX_W = 5;
localparam TKD_NODE_THR_LSB = 0;
localparam TKD_NODE_THR_W = 16;
localparam TKD_NODE_FEAT_LSB = 16;
localparam TKD_NODE_FEAT_W = 4;
localparam TKD_NODE_LO_LSB = 20;
localparam TKD_NODE_HI_LSB = 26;
localparam TKD_NODE_CHILD_W = 6;
localparam TKD_NODE_W = 32;
localparam TKD_NODE_LEAF_BIT = 5;

// cumulant features
localparam TKD_FEAT_W = 16;
localparam TKD_FEAT_FRAC = 12;
localparam TKD_FEAT_C20 = 4'd0;
localparam TKD_FEAT_C40 = 4'd1;
localparam TKD_FEAT_C41 = 4'd2;
localparam TKD_FEAT_C42 = 4'd3;
localparam TKD_FEAT_C60 = 4'd4;
localparam TKD_FEAT_C63 = 4'd5;
localparam TKD_FEAT_C80 = 4'd6;
localparam TKD_FEAT_NSR = 4'd7;
localparam TKD_FEAT_RATIO = 4'd8;
localparam TKD_FEAT_L20 = 4'd9;
localparam TKD_FEAT_L40 = 4'd10;
localparam TKD_FEAT_COUNT = 11;

// cyclic job word, tkd_sch to tkd_cyc
localparam TKD_CYJ_LANE_LSB = 0;
localparam TKD_CYJ_EPOCH_LSB = TKD_CYJ_LANE_LSB + TKD_LANE_W;
localparam TKD_CYJ_CLEN_LSB = TKD_CYJ_EPOCH_LSB + TKD_EPOCH_W;
localparam TKD_CYJ_DCODE_LSB = TKD_CYJ_CLEN_LSB + TKD_CLEN_W;
localparam TKD_CYJ_BW_LSB = TKD_CYJ_DCODE_LSB + TKD_DCODE_W;
localparam TKD_CYJ_BW_W = 13;
localparam TKD_CYJ_W = TKD_CYJ_BW_LSB + TKD_CYJ_BW_W;

// cumulant job word, tkd_sch to tkd_cum
localparam TKD_CUJ_LANE_LSB = 0;
localparam TKD_CUJ_EPOCH_LSB = TKD_CUJ_LANE_LSB + TKD_LANE_W;
localparam TKD_CUJ_BANK_LSB = TKD_CUJ_EPOCH_LSB + TKD_EPOCH_W;
localparam TKD_CUJ_W = TKD_CUJ_BANK_LSB + 1;
