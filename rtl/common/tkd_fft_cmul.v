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
  localparam [DATA_W-1:0] MAX_VALUE = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam [DATA_W-1:0] MIN_VALUE = {1'b1, {(DATA_W - 1) {1'b0}}};

  wire [SCALED_W-1:0] mul_scaled_re;
  wire [SCALED_W-1:0] mul_scaled_im;
  wire [SCALED_W-DATA_W:0] mul_top_re;
  wire [SCALED_W-DATA_W:0] mul_top_im;
  wire mul_over_re;
  wire mul_over_im;

  generate
    if (DATA_W > 16) begin : g_split
      // data wider than 16 bits is split into a signed upper part and an
      // unsigned lower part of 15 bits, so every multiplier is 16 x 16
      localparam LO_W = 15;
      localparam HI_W = DATA_W - LO_W;
      localparam HI_PROD_W = HI_W + TW_W;
      localparam LO_PROD_W = LO_W + 1 + TW_W;
      localparam HI_SUM_W = HI_PROD_W + 1;
      localparam LO_SUM_W = LO_PROD_W;

      wire signed [HI_W-1:0] x_re_hi = in_re[DATA_W-1:LO_W];
      wire signed [HI_W-1:0] x_im_hi = in_im[DATA_W-1:LO_W];
      wire signed [LO_W:0] x_re_lo = {1'b0, in_re[LO_W-1:0]};
      wire signed [LO_W:0] x_im_lo = {1'b0, in_im[LO_W-1:0]};
      wire signed [TW_W-1:0] w_re_s = w_re;
      wire signed [TW_W-1:0] w_im_s = w_im;

      reg signed [HI_PROD_W-1:0] hi_rr_s1;
      reg signed [HI_PROD_W-1:0] hi_ii_s1;
      reg signed [HI_PROD_W-1:0] hi_ri_s1;
      reg signed [HI_PROD_W-1:0] hi_ir_s1;
      reg signed [LO_PROD_W-1:0] lo_rr_s1;
      reg signed [LO_PROD_W-1:0] lo_ii_s1;
      reg signed [LO_PROD_W-1:0] lo_ri_s1;
      reg signed [LO_PROD_W-1:0] lo_ir_s1;
      reg signed [HI_SUM_W-1:0] hi_re_s2;
      reg signed [HI_SUM_W-1:0] hi_im_s2;
      reg signed [LO_SUM_W-1:0] lo_re_s2;
      reg signed [LO_SUM_W-1:0] lo_im_s2;
      wire signed [SCALED_W-1:0] hi_re_scaled;
      wire signed [SCALED_W-1:0] hi_im_scaled;
      wire signed [SCALED_W-1:0] lo_re_scaled;
      wire signed [SCALED_W-1:0] lo_im_scaled;
      wire unused_fraction;

      // partial products
      always @(posedge clk) begin
        if (en) begin
          hi_rr_s1 <= x_re_hi * w_re_s;
          hi_ii_s1 <= x_im_hi * w_im_s;
          hi_ri_s1 <= x_re_hi * w_im_s;
          hi_ir_s1 <= x_im_hi * w_re_s;
          lo_rr_s1 <= x_re_lo * w_re_s;
          lo_ii_s1 <= x_im_lo * w_im_s;
          lo_ri_s1 <= x_re_lo * w_im_s;
          lo_ir_s1 <= x_im_lo * w_re_s;
        end
      end

      // sums per weight. a lower sum stays inside 32 bits because its data
      // part is positive and below 2^15
      always @(posedge clk) begin
        if (en) begin
          hi_re_s2 <= hi_rr_s1 - hi_ii_s1;
          hi_im_s2 <= hi_ri_s1 + hi_ir_s1;
          lo_re_s2 <= lo_rr_s1 - lo_ii_s1;
          lo_im_s2 <= lo_ri_s1 + lo_ir_s1;
        end
      end

      // rounding adds half an lsb, so bit FRAC_W-1 of the lower sum is the
      // carry in
      assign hi_re_scaled = hi_re_s2 <<< (LO_W - FRAC_W);
      assign hi_im_scaled = hi_im_s2 <<< (LO_W - FRAC_W);
      assign lo_re_scaled = {{(SCALED_W - LO_SUM_W + FRAC_W) {lo_re_s2[LO_SUM_W-1]}}, lo_re_s2[LO_SUM_W-1:FRAC_W]};
      assign lo_im_scaled = {{(SCALED_W - LO_SUM_W + FRAC_W) {lo_im_s2[LO_SUM_W-1]}}, lo_im_s2[LO_SUM_W-1:FRAC_W]};
      assign mul_scaled_re = hi_re_scaled + lo_re_scaled + {{(SCALED_W - 1) {1'b0}}, lo_re_s2[FRAC_W-1]};
      assign mul_scaled_im = hi_im_scaled + lo_im_scaled + {{(SCALED_W - 1) {1'b0}}, lo_im_s2[FRAC_W-1]};
      assign unused_fraction = ^{lo_re_s2[FRAC_W-2:0], lo_im_s2[FRAC_W-2:0]};
    end else begin : g_direct
      localparam LOW_W = FRAC_W + 3;
      localparam [LOW_W-1:0] ROUND = 1 << (FRAC_W - 1);

      wire signed [DATA_W-1:0] x_re = in_re;
      wire signed [DATA_W-1:0] x_im = in_im;
      wire signed [TW_W-1:0] w_re_s = w_re;
      wire signed [TW_W-1:0] w_im_s = w_im;
      reg signed [PROD_W-1:0] rr_s1;
      reg signed [PROD_W-1:0] ii_s1;
      reg signed [PROD_W-1:0] ri_s1;
      reg signed [PROD_W-1:0] ir_s1;
      wire [LOW_W-1:0] low_re;
      wire [LOW_W-1:0] low_im;
      reg [SCALED_W-1:0] high_re_s2;
      reg [SCALED_W-1:0] high_im_s2;
      reg [2:0] carry_re_s2;
      reg [2:0] carry_im_s2;
      wire unused_fraction;

      // products
      always @(posedge clk) begin
        if (en) begin
          rr_s1 <= x_re * w_re_s;
          ii_s1 <= x_im * w_im_s;
          ri_s1 <= x_re * w_im_s;
          ir_s1 <= x_im * w_re_s;
        end
      end

      // sums split at the rounding point, where the low halves leave only a
      // carry of -1 to 2
      assign low_re = {3'b000, rr_s1[FRAC_W-1:0]} - {3'b000, ii_s1[FRAC_W-1:0]} + ROUND;
      assign low_im = {3'b000, ri_s1[FRAC_W-1:0]} + {3'b000, ir_s1[FRAC_W-1:0]} + ROUND;

      always @(posedge clk) begin
        if (en) begin
          high_re_s2  <= rr_s1[PROD_W-1:FRAC_W] - ii_s1[PROD_W-1:FRAC_W];
          high_im_s2  <= ri_s1[PROD_W-1:FRAC_W] + ir_s1[PROD_W-1:FRAC_W];
          carry_re_s2 <= low_re[LOW_W-1:FRAC_W];
          carry_im_s2 <= low_im[LOW_W-1:FRAC_W];
        end
      end

      assign mul_scaled_re = high_re_s2 + {{(SCALED_W - 3) {carry_re_s2[2]}}, carry_re_s2};
      assign mul_scaled_im = high_im_s2 + {{(SCALED_W - 3) {carry_im_s2[2]}}, carry_im_s2};
      assign unused_fraction = ^{low_re[FRAC_W-1:0], low_im[FRAC_W-1:0]};
    end
  endgenerate

  // saturate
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
