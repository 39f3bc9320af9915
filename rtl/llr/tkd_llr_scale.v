module tkd_llr_scale (
    clk,
    rst_n,
    init_noise,
    lane_gain,
    recip_valid,
    recip_tag,
    recip_zero,
    recip_mant,
    recip_exp,
    job_match,
    job_lane,
    job_parity,
    job_scale,
    job_snr,
    sc_lane,
    sc_due,
    sc_parity,
    sc_scale,
    sc_snr,
    sc_short,
    sc_ready
);

  `include "tkd_defs.vh"
  `include "tkd_llr_defs.vh"

  localparam RECIP_TAG_W = 1 + TKD_LANE_W;
  localparam INIT_SNR_DELAY = 10;
  localparam INIT_WRITE_DELAY = 2;

  input wire clk;
  input wire rst_n;
  input wire [LLR_NOISE_W-1:0] init_noise;
  input wire [TKD_LANES*LLR_GAIN_W-1:0] lane_gain;
  input wire recip_valid;
  input wire [RECIP_TAG_W-1:0] recip_tag;
  input wire recip_zero;
  input wire [15:0] recip_mant;
  input wire [5:0] recip_exp;
  input wire job_match;
  input wire [TKD_LANE_W-1:0] job_lane;
  input wire job_parity;
  input wire [LLR_SCALE_W-1:0] job_scale;
  input wire [LLR_SNR_W-1:0] job_snr;
  input wire [TKD_LANE_W-1:0] sc_lane;
  input wire sc_due;
  input wire sc_parity;
  output reg [LLR_SCALE_W-1:0] sc_scale;
  output reg [LLR_SNR_W-1:0] sc_snr;
  output reg sc_short;
  output wire sc_ready;

  integer lane;
  integer slot;

  // burst start scale, S = usat(trn(gain M, E + exp - 32), 16)
  reg init_valid_i1;
  reg [TKD_LANE_W-1:0] init_lane_i1;
  reg [LLR_GAIN_W+15:0] init_product_i1;
  reg signed [7:0] init_shift_i1;
  reg init_zero_i1;
  reg [LLR_NOISE_EXP_W-1:0] init_exp_delay[0:9];
  reg [LLR_SCALE_W-1:0] init_scale;
  reg [LLR_GAIN_W+15:0] init_right;
  reg [LLR_GAIN_W+15:0] init_left;
  reg init_overflow;
  integer bit_index;
  integer stage;

  always @(posedge clk) begin
    init_exp_delay[0] <= init_noise[LLR_NOISE_MANT_W+:LLR_NOISE_EXP_W];
    for (stage = 1; stage < 10; stage = stage + 1) begin
      init_exp_delay[stage] <= init_exp_delay[stage-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_valid_i1 <= 1'b0;
    end else begin
      init_valid_i1 <= recip_valid && recip_tag[TKD_LANE_W];
    end
  end

  always @(posedge clk) begin
    init_lane_i1 <= recip_tag[TKD_LANE_W-1:0];
    init_product_i1 <= lane_gain[recip_tag[TKD_LANE_W-1:0]*LLR_GAIN_W+:LLR_GAIN_W] * recip_mant;
    init_shift_i1 <= $signed({2'b00, recip_exp}) + $signed({2'b00, init_exp_delay[9]}) - 8'sd32;
    init_zero_i1 <= recip_zero;
  end

  always @(*) begin
    init_right = init_product_i1 >> init_shift_i1;
    init_left = init_product_i1 << (-init_shift_i1);
    init_overflow = init_zero_i1;
    for (bit_index = 0; bit_index < LLR_GAIN_W + 16; bit_index = bit_index + 1) begin
      if (init_product_i1[bit_index] && (bit_index - $signed(
              {{24{init_shift_i1[7]}}, init_shift_i1}
          ) >= LLR_SCALE_W)) begin
        init_overflow = 1'b1;
      end
    end
    if (init_overflow) begin
      init_scale = {LLR_SCALE_W{1'b1}};
    end else if (init_shift_i1 >= 0) begin
      init_scale = init_right[LLR_SCALE_W-1:0];
    end else begin
      init_scale = init_left[LLR_SCALE_W-1:0];
    end
  end

  // the write waits two more cycles, so that the last symbol of the previous burst,
  // which reads its scale a stage before the demapper output, still sees the old value
  reg [INIT_WRITE_DELAY:1] init_valid_delay;
  reg [TKD_LANE_W-1:0] init_lane_delay[1:INIT_WRITE_DELAY];
  reg [LLR_SCALE_W-1:0] init_scale_delay[1:INIT_WRITE_DELAY];
  wire init_valid_write = init_valid_delay[INIT_WRITE_DELAY];
  wire [TKD_LANE_W-1:0] init_lane_write = init_lane_delay[INIT_WRITE_DELAY];
  wire [LLR_SCALE_W-1:0] init_scale_write = init_scale_delay[INIT_WRITE_DELAY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_valid_delay <= {INIT_WRITE_DELAY{1'b0}};
    end else begin
      init_valid_delay <= {init_valid_delay[INIT_WRITE_DELAY-1:1], init_valid_i1};
    end
  end

  always @(posedge clk) begin
    init_lane_delay[1]  <= init_lane_i1;
    init_scale_delay[1] <= init_scale;
    for (stage = 2; stage <= INIT_WRITE_DELAY; stage = stage + 1) begin
      init_lane_delay[stage]  <= init_lane_delay[stage-1];
      init_scale_delay[stage] <= init_scale_delay[stage-1];
    end
  end

  // burst start snr, rnd((2048 - L(mant) - 64 exp) 771, 6)
  reg [4:0] init_msb_l1;
  reg [LLR_LOG_FRAC-1:0] init_mant_l1;
  reg init_mant_zero_l1;
  reg [LLR_NOISE_EXP_W-1:0] init_exp_l1;
  reg signed [LLR_LOG_W+1:0] init_log_l2;
  reg signed [LLR_LOG_W+11:0] init_snr_l3;
  reg [LLR_SNR_W-1:0] init_snr_delay[0:INIT_SNR_DELAY-1];
  wire [LLR_LOG_FRAC-1:0] init_frac;
  reg [4:0] init_msb;
  reg [LLR_LOG_FRAC-1:0] init_mant;
  reg signed [LLR_LOG_W+11:0] init_snr_rounded;
  integer position;

  always @(*) begin
    init_msb  = 5'd0;
    init_mant = {LLR_LOG_FRAC{1'b0}};
    for (position = 0; position < LLR_NOISE_MANT_W; position = position + 1) begin
      if (init_noise[position]) begin
        init_msb = position[4:0];
        for (bit_index = 0; bit_index < LLR_LOG_FRAC; bit_index = bit_index + 1) begin
          init_mant[LLR_LOG_FRAC-1-bit_index] =
              (position - 1 - bit_index >= 0) ? init_noise[position-1-bit_index] : 1'b0;
        end
      end
    end
    init_snr_rounded = (init_snr_l3 + 24'sd32) >>> 6;
  end

  tkd_log2_rom #(
      .MANT_W(LLR_LOG_FRAC),
      .FRAC_W(LLR_LOG_FRAC)
  ) u_init_log (
      .mant(init_mant_l1),
      .frac(init_frac)
  );

  always @(posedge clk) begin
    init_msb_l1 <= init_msb;
    init_mant_l1 <= init_mant;
    init_mant_zero_l1 <= (init_noise[0+:LLR_NOISE_MANT_W] == {LLR_NOISE_MANT_W{1'b0}});
    init_exp_l1 <= init_noise[LLR_NOISE_MANT_W+:LLR_NOISE_EXP_W];
    init_log_l2 <= LLR_SNR_BASE - (init_mant_zero_l1 ? 14'sd0 : $signed(
        {3'b000, init_msb_l1, init_frac}
    )) - $signed(
        {2'b00, init_exp_l1, 6'd0}
    );
    init_snr_l3 <= init_log_l2 * $signed({1'b0, LLR_SNR_DB});
    init_snr_delay[0] <= init_snr_rounded[LLR_SNR_W-1:0];
    for (stage = 1; stage < INIT_SNR_DELAY; stage = stage + 1) begin
      init_snr_delay[stage] <= init_snr_delay[stage-1];
    end
  end

  // scale state per lane, results held by window parity
  reg [LLR_SCALE_W-1:0] scale_current[0:TKD_LANES-1];
  reg [LLR_SNR_W-1:0] snr_current[0:TKD_LANES-1];
  reg [LLR_SCALE_W-1:0] scale_pending[0:2*TKD_LANES-1];
  reg [LLR_SNR_W-1:0] snr_pending[0:2*TKD_LANES-1];
  reg [2*TKD_LANES-1:0] scale_pending_valid;
  reg [TKD_LANES-1:0] snr_short;

  // a result of window w waits in slot w mod 2 until window w + 2 starts
  wire [TKD_LANE_W:0] sc_slot = {sc_lane, sc_parity};
  wire [TKD_LANE_W:0] job_slot = {job_lane, job_parity};
  wire sc_apply = sc_due && scale_pending_valid[sc_slot];

  assign sc_ready = scale_pending_valid[sc_slot];

  always @(*) begin
    sc_scale = sc_apply ? scale_pending[sc_slot] : scale_current[sc_lane];
    sc_snr   = sc_apply ? snr_pending[sc_slot] : snr_current[sc_lane];
    sc_short = !sc_apply && snr_short[sc_lane];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_pending_valid <= {2 * TKD_LANES{1'b0}};
      snr_short <= {TKD_LANES{1'b0}};
    end else begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        if (init_valid_write && init_lane_write == lane[TKD_LANE_W-1:0]) begin
          snr_short[lane] <= 1'b1;
        end else if (sc_apply && sc_lane == lane[TKD_LANE_W-1:0]) begin
          snr_short[lane] <= 1'b0;
        end
      end
      for (slot = 0; slot < 2 * TKD_LANES; slot = slot + 1) begin
        if (init_valid_write && init_lane_write == slot[TKD_LANE_W:1]) begin
          scale_pending_valid[slot] <= 1'b0;
        end else if (job_match && job_slot == slot[TKD_LANE_W:0]) begin
          scale_pending_valid[slot] <= 1'b1;
        end else if (sc_apply && sc_slot == slot[TKD_LANE_W:0]) begin
          scale_pending_valid[slot] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
      if (init_valid_write && init_lane_write == lane[TKD_LANE_W-1:0]) begin
        scale_current[lane] <= init_scale_write;
        snr_current[lane]   <= init_snr_delay[INIT_SNR_DELAY-1];
      end else if (sc_apply && sc_lane == lane[TKD_LANE_W-1:0]) begin
        scale_current[lane] <= scale_pending[sc_slot];
        snr_current[lane]   <= snr_pending[sc_slot];
      end
    end
    if (job_match) begin
      scale_pending[job_slot] <= job_scale;
      snr_pending[job_slot]   <= job_snr;
    end
  end

  wire scale_unused = ^{init_right[LLR_GAIN_W+15:LLR_SCALE_W], init_left[LLR_GAIN_W+15:LLR_SCALE_W],
                       init_snr_rounded[LLR_LOG_W+11:LLR_SNR_W]};

endmodule
