module tkd_fft_cmul #(
    parameter DATA_W = 16,
    parameter TW_W   = 16
) (
    input  wire              clk,
    input  wire              en,
    input  wire [DATA_W-1:0] in_re,
    input  wire [DATA_W-1:0] in_im,
    input  wire [  TW_W-1:0] w_re,
    input  wire [  TW_W-1:0] w_im,
    output reg  [DATA_W-1:0] out_re,
    output reg  [DATA_W-1:0] out_im
);

  localparam PROD_W = DATA_W + TW_W;
  localparam FRAC_W = TW_W - 2;
  localparam SCALED_W = PROD_W - FRAC_W;
  localparam LOW_W = FRAC_W + 3;
  localparam [LOW_W-1:0] ROUND = 1 << (FRAC_W - 1);
  localparam [DATA_W-1:0] MAX_VALUE = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam [DATA_W-1:0] MIN_VALUE = {1'b1, {(DATA_W - 1) {1'b0}}};

  wire signed [       DATA_W-1:0] mul_x_re;
  wire signed [       DATA_W-1:0] mul_x_im;
  wire signed [         TW_W-1:0] mul_w_re;
  wire signed [         TW_W-1:0] mul_w_im;
  reg signed  [       PROD_W-1:0] mul_rr_s1;
  reg signed  [       PROD_W-1:0] mul_ii_s1;
  reg signed  [       PROD_W-1:0] mul_ri_s1;
  reg signed  [       PROD_W-1:0] mul_ir_s1;
  wire        [        LOW_W-1:0] mul_low_re;
  wire        [        LOW_W-1:0] mul_low_im;
  reg         [     SCALED_W-1:0] mul_high_re_s2;
  reg         [     SCALED_W-1:0] mul_high_im_s2;
  reg         [              2:0] mul_carry_re_s2;
  reg         [              2:0] mul_carry_im_s2;
  wire        [     SCALED_W-1:0] mul_scaled_re;
  wire        [     SCALED_W-1:0] mul_scaled_im;
  wire        [SCALED_W-DATA_W:0] mul_top_re;
  wire        [SCALED_W-DATA_W:0] mul_top_im;
  wire                            mul_unused_fraction;
  wire                            mul_over_re;
  wire                            mul_over_im;

  assign mul_x_re = in_re;
  assign mul_x_im = in_im;
  assign mul_w_re = w_re;
  assign mul_w_im = w_im;

  // products
  always @(posedge clk) begin
    if (en) begin
      mul_rr_s1 <= mul_x_re * mul_w_re;
      mul_ii_s1 <= mul_x_im * mul_w_im;
      mul_ri_s1 <= mul_x_re * mul_w_im;
      mul_ir_s1 <= mul_x_im * mul_w_re;
    end
  end

  // sums with the rounding constant, split at the rounding point to keep the
  // adders short, where the low halves leave only a carry of -1 to 2
  assign mul_low_re = {3'b000, mul_rr_s1[FRAC_W-1:0]} - {3'b000, mul_ii_s1[FRAC_W-1:0]} + ROUND;
  assign mul_low_im = {3'b000, mul_ri_s1[FRAC_W-1:0]} + {3'b000, mul_ir_s1[FRAC_W-1:0]} + ROUND;

  always @(posedge clk) begin
    if (en) begin
      mul_high_re_s2  <= mul_rr_s1[PROD_W-1:FRAC_W] - mul_ii_s1[PROD_W-1:FRAC_W];
      mul_high_im_s2  <= mul_ri_s1[PROD_W-1:FRAC_W] + mul_ir_s1[PROD_W-1:FRAC_W];
      mul_carry_re_s2 <= mul_low_re[LOW_W-1:FRAC_W];
      mul_carry_im_s2 <= mul_low_im[LOW_W-1:FRAC_W];
    end
  end

  assign mul_unused_fraction = ^{mul_low_re[FRAC_W-1:0], mul_low_im[FRAC_W-1:0]};

  // carry in and saturate
  assign mul_scaled_re = mul_high_re_s2 + {{(SCALED_W - 3) {mul_carry_re_s2[2]}}, mul_carry_re_s2};
  assign mul_scaled_im = mul_high_im_s2 + {{(SCALED_W - 3) {mul_carry_im_s2[2]}}, mul_carry_im_s2};
  assign mul_top_re = mul_scaled_re[SCALED_W-1:DATA_W-1];
  assign mul_top_im = mul_scaled_im[SCALED_W-1:DATA_W-1];
  assign mul_over_re = (|mul_top_re) && !(&mul_top_re);
  assign mul_over_im = (|mul_top_im) && !(&mul_top_im);

  always @(posedge clk) begin
    if (en) begin
      if (mul_over_re) begin
        out_re <= mul_scaled_re[SCALED_W-1] ? MIN_VALUE : MAX_VALUE;
      end else begin
        out_re <= mul_scaled_re[DATA_W-1:0];
      end
      if (mul_over_im) begin
        out_im <= mul_scaled_im[SCALED_W-1] ? MIN_VALUE : MAX_VALUE;
      end else begin
        out_im <= mul_scaled_im[DATA_W-1:0];
      end
    end
  end

endmodule
