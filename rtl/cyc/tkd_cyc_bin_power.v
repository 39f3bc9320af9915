module tkd_cyc_bin_power (
    clk,
    in_re,
    in_im,
    out_power
);

  `include "tkd_cyc_defs.vh"

  localparam HALF_W = CYC_FFT_W / 2;
  localparam PART_W = 2 * HALF_W + 1;
  localparam LOW_W = CYC_FFT_W;
  localparam UP_W = CYC_POW_W - LOW_W;

  input wire clk;
  input wire [CYC_FFT_W-1:0] in_re;
  input wire [CYC_FFT_W-1:0] in_im;
  output wire [CYC_POW_W-1:0] out_power;

  // magnitudes
  reg [CYC_FFT_W-1:0] abs_re_s1;
  reg [CYC_FFT_W-1:0] abs_im_s1;

  always @(posedge clk) begin
    abs_re_s1 <= in_re[CYC_FFT_W-1] ? -in_re : in_re;
    abs_im_s1 <= in_im[CYC_FFT_W-1] ? -in_im : in_im;
  end

  // 12 x 12 partial products
  reg [2*HALF_W-1:0] hh_re_s2;
  reg [2*HALF_W-1:0] hl_re_s2;
  reg [2*HALF_W-1:0] ll_re_s2;
  reg [2*HALF_W-1:0] hh_im_s2;
  reg [2*HALF_W-1:0] hl_im_s2;
  reg [2*HALF_W-1:0] ll_im_s2;

  always @(posedge clk) begin
    hh_re_s2 <= abs_re_s1[CYC_FFT_W-1:HALF_W] * abs_re_s1[CYC_FFT_W-1:HALF_W];
    hl_re_s2 <= abs_re_s1[CYC_FFT_W-1:HALF_W] * abs_re_s1[HALF_W-1:0];
    ll_re_s2 <= abs_re_s1[HALF_W-1:0] * abs_re_s1[HALF_W-1:0];
    hh_im_s2 <= abs_im_s1[CYC_FFT_W-1:HALF_W] * abs_im_s1[CYC_FFT_W-1:HALF_W];
    hl_im_s2 <= abs_im_s1[CYC_FFT_W-1:HALF_W] * abs_im_s1[HALF_W-1:0];
    ll_im_s2 <= abs_im_s1[HALF_W-1:0] * abs_im_s1[HALF_W-1:0];
  end

  // re and im terms added per weight, P = hh 2^24 + hl 2^13 + ll
  reg [UP_W-1:0] hh_s3;
  reg [PART_W-1:0] hl_s3;
  reg [PART_W-1:0] ll_s3;

  always @(posedge clk) begin
    hh_s3 <= hh_re_s2 + hh_im_s2;
    hl_s3 <= {1'b0, hl_re_s2} + {1'b0, hl_im_s2};
    ll_s3 <= {1'b0, ll_re_s2} + {1'b0, ll_im_s2};
  end

  reg [LOW_W+1:0] low_s4;
  reg [UP_W-1:0] up_s4;

  always @(posedge clk) begin
    low_s4 <= {1'b0, ll_s3} + {1'b0, hl_s3[HALF_W-2:0], {(HALF_W + 1) {1'b0}}};
    up_s4  <= hh_s3 + {{(UP_W - PART_W + HALF_W - 1) {1'b0}}, hl_s3[PART_W-1:HALF_W-1]};
  end

  reg [LOW_W-1:0] low_s5;
  reg [UP_W-1:0] up_s5;

  always @(posedge clk) begin
    low_s5 <= low_s4[LOW_W-1:0];
    up_s5  <= up_s4 + {{(UP_W - 2) {1'b0}}, low_s4[LOW_W+1:LOW_W]};
  end

  assign out_power = {up_s5, low_s5};

endmodule
