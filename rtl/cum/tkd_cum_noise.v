module tkd_cum_noise (
    clk,
    floor_value,
    fcode,
    gain,
    dcode,
    rate,
    level_value,
    level_exp,
    step_value
);

  `include "tkd_defs.vh"
  `include "tkd_cum_defs.vh"

  localparam LW = CUM_LS_W;

  input wire clk;
  input wire [CUM_FLOOR_W-1:0] floor_value;
  input wire [CUM_FCODE_W-1:0] fcode;
  input wire [CUM_GAIN_W-1:0] gain;
  input wire [TKD_DCODE_W-1:0] dcode;
  input wire [CUM_RATE_W-1:15] rate;
  output reg [CUM_MANT_W-1:0] level_value;
  output reg [CUM_XEXP_W-1:0] level_exp;
  output reg [CUM_MANT_W:0] step_value;

  integer bit_index;

  // K0 plus the percentile correction B(fcode)
  reg [LW-1:0] noise_kb;

  always @(*) begin
    case (fcode)
      3'd0: noise_kb = CUM_K0 + 1082;
      3'd1: noise_kb = CUM_K0 + 674;
      3'd2: noise_kb = CUM_K0 + 436;
      3'd3: noise_kb = CUM_K0 + 290;
      3'd4: noise_kb = CUM_K0 + 196;
      3'd5: noise_kb = CUM_K0 + 134;
      3'd6: noise_kb = CUM_K0 + 93;
      default: noise_kb = CUM_K0 + 65;
    endcase
  end

  // leading one of the lane gain
  reg [3:0] gain_top;
  reg [CUM_GAIN_W+5:0] gain_scaled;
  wire noise_unused_gain = ^gain_scaled[CUM_GAIN_W+5:6];

  always @(*) begin
    gain_top = 4'd0;
    for (bit_index = 0; bit_index < CUM_GAIN_W; bit_index = bit_index + 1) begin
      if (gain[bit_index]) begin
        gain_top = bit_index[3:0];
      end
    end
    gain_scaled = {gain, 6'd0} >> gain_top;
  end

  // s1: floor, window and percentile terms
  reg [LW-1:0] s1_sum;
  reg s1_gain_zero;
  reg [3:0] s1_gain_top;
  reg [5:0] s1_gain_mant;
  reg [TKD_DCODE_W-1:0] s1_dcode;

  always @(posedge clk) begin
    s1_sum <= {3'd0, floor_value, 4'd0} + noise_kb;
    s1_gain_zero <= gain == {CUM_GAIN_W{1'b0}};
    s1_gain_top <= gain_top;
    s1_gain_mant <= gain_scaled[5:0];
    s1_dcode <= dcode;
  end

  // s2: ddc gain, density per lane sample, full scale and the unity gain offset
  wire [5:0] gain_frac;

  tkd_log2_rom u_log2 (
      .mant(s1_gain_mant),
      .frac(gain_frac)
  );

  reg [LW-1:0] s2_sum;
  reg [9:0] s2_gain_log;

  always @(posedge clk) begin
    s2_sum <= s1_sum + CUM_LD - 19'sd16384 - 19'sd32768 - {6'd0, s1_dcode, 10'd0};
    s2_gain_log <= s1_gain_zero ? 10'd0 : {s1_gain_top, gain_frac};
  end

  // s3: lane gain squared
  reg [LW-1:0] s3_level;

  always @(posedge clk) begin
    s3_level <= s2_sum + {4'd0, s2_gain_log, 5'd0};
  end

  // s4: mantissa from the fraction, exponent from the integer part
  wire [CUM_MANT_W-1:0] exp_value;

  tkd_cum_exp_rom u_exp (
      .addr(s3_level[9:2]),
      .data(exp_value)
  );

  always @(posedge clk) begin
    level_value <= exp_value;
    level_exp <= {{CUM_XEXP_W - 9{s3_level[LW-1]}}, s3_level[LW-1:10]} - 10'sd15;
    step_value <= rate[CUM_RATE_W-1:16] + {16'd0, rate[15]};
  end

endmodule
