// lane states, STATUS.STATE codes
localparam SCH_STATE_W = 4;
localparam [3:0] SCH_OFF = 4'd0;
localparam [3:0] SCH_TUNE = 4'd1;
localparam [3:0] SCH_CAPTURE = 4'd2;
localparam [3:0] SCH_ANALYSE = 4'd3;
localparam [3:0] SCH_ADMIT = 4'd4;
localparam [3:0] SCH_ACQUIRE = 4'd5;
localparam [3:0] SCH_DECIDE = 4'd6;
localparam [3:0] SCH_RUN = 4'd7;
localparam [3:0] SCH_RECLASS = 4'd8;
localparam [3:0] SCH_BACKOFF = 4'd9;
localparam [3:0] SCH_DRAIN = 4'd10;
localparam [3:0] SCH_RESET = 4'd11;

// register field widths as tkd_reg drives them
localparam SCH_CENTRE_W = 32;
localparam SCH_BW_W = 13;
localparam SCH_BASE_W = 5;
localparam SCH_QUOTA_W = 6;
localparam SCH_WEIGHT_W = 4;
localparam SCH_NCODE_W = 2;
localparam SCH_GAIN_W = 16;
localparam SCH_CYC_QUANTUM_W = 24;
localparam SCH_CUM_QUANTUM_W = 16;
localparam SCH_CYC_BUDGET_W = 24;
localparam SCH_CUM_BUDGET_W = 12;
localparam SCH_BACKOFF_BASE_W = 24;
localparam SCH_BACKOFF_CAP_W = 4;
localparam SCH_SPACING_W = 16;
localparam SCH_PERIOD_W = 28;
localparam SCH_HANDOVER_W = 12;
localparam SCH_MAX_BURST_W = 16;
localparam SCH_SETTLE_W = 16;
// block span margin, 1/512 of the span plus 8 lane samples
localparam SCH_SPAN_MARGIN_SHIFT = 9;
localparam SCH_SPAN_MARGIN = 8;
localparam SCH_FCODE_W = 3;
localparam SCH_DATA_W = 32;
localparam SCH_SNR_W = 16;
localparam SCH_EVENT_W = 7;
localparam SCH_CLAIM_W = 4;
localparam SCH_TREE_BANKS = 2;

// tkd_psd table fields
localparam SCH_DET_COUNT_W = 5;
localparam SCH_DET_CENTRE_W = 12;
localparam SCH_DET_WIDTH_W = 13;
localparam SCH_DET_POWER_W = 12;
localparam SCH_FLOOR_W = 12;
localparam SCH_DET_IDX_W = 4;

// per-lane settings of the downstream units
localparam SCH_DDC_GAIN_W = 16;
localparam SCH_CAR_GAIN_W = 16;
localparam SCH_NOISE_W = 22;
localparam SCH_RECIP_W = 16;
localparam SCH_RATE_W = 32;
localparam SCH_OFFSET_W = 32;

// reciprocal port
localparam SCH_RECIP_IN_W = 24;
localparam SCH_RECIP_TAG_W = TKD_LANE_W;

// rate confirmation below the confirm level, CYC_THRESHOLD.RATE plus 54 (0.84 octave, 288 at the reset
// threshold), the second rate must lie within r1 >> 11 of the first
localparam SCH_CONFIRM_SHIFT = 11;
localparam SCH_RATE_TH_W = 16;
localparam SCH_CONFIRM_W = SCH_RATE_TH_W + 1;
localparam [SCH_CONFIRM_W-1:0] SCH_CONFIRM_STEP = 17'd54;

// auto lane gain, GAIN shifted by the nearest octave of (SCH_AUTO_LEVEL - DET_POWER) / 128. A band power of
// SCH_AUTO_LEVEL (Q6.6) puts the lane at RMS 0.25 of full scale with unity gain.
localparam SCH_AUTO_SHIFT_W = 6;
localparam [SCH_DET_POWER_W:0] SCH_AUTO_LEVEL = 13'd1829;

// STATUS.ANALYSIS codes, 1 to 3 and 7 are the tkd_cyc status codes
localparam SCH_ANALYSIS_W = 3;
localparam SCH_ANALYSIS_LSB = 28;
localparam [2:0] SCH_AN_NONE = 3'd0;
localparam [2:0] SCH_AN_CANDIDATE = 3'd4;
localparam [2:0] SCH_AN_CONFIRMED = 3'd5;
localparam [2:0] SCH_AN_MISMATCH = 3'd6;
localparam [2:0] SCH_AN_ABORT = 3'd7;

// event bits on sch_reg_event
localparam SCH_EV_LOCK = 0;
localparam SCH_EV_RESTART = 1;
localparam SCH_EV_CLASS = 2;
localparam SCH_EV_RECLASS = 3;
localparam SCH_EV_RETRY = 4;
localparam SCH_EV_REFUSE = 5;
localparam SCH_EV_EXPIRE = 6;

// item costs in engine cycles
localparam SCH_COST_W = 16;
localparam [15:0] SCH_CYC_COST = 16'd12400;
localparam [15:0] SCH_CUM_COST = 16'd480;

// index arithmetic, refreshed for each lane once per eight cycles
localparam SCH_IDX_WAIT = 5'd20;
localparam SCH_FAIL_W = 5;

// retry spacing table, floor(65536 / w)
localparam SCH_RW_W = 17;

// boundary lead in lane samples
localparam [31:0] SCH_BURST_LEAD = 32'd64;
localparam [31:0] SCH_RECLASS_GUARD = 32'd512;
localparam [31:0] SCH_RESTART_LEAD = 32'd64;

// lane samples in a ring word of tkd_cap
localparam [31:0] SCH_CAP_WORD = 32'd8;

// step of the attempt control when the demodulated stream ends
localparam [2:0] SCH_NEXT_TUNE = 3'd0;
localparam [2:0] SCH_NEXT_OFF = 3'd1;
localparam [2:0] SCH_NEXT_BACKOFF = 3'd2;
localparam [2:0] SCH_NEXT_FAIL = 3'd3;
localparam [2:0] SCH_NEXT_FAIL_END = 3'd4;

// bounded waits, DRAIN and HALT in cycles, RING in refusals
localparam SCH_DRAIN_LIMIT_W = 22;
localparam SCH_RING_TRIES_W = 10;
// wait for the record token after the close of an expired DRAIN, 2^(W-1) cycles
localparam SCH_CLOSE_WAIT_W = 10;

// calendar
localparam SCH_SLOTS_W = 7;
