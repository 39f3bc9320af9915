module tkd_car_update (
    clk,
    in_err,
    in_sample,
    in_shift,
    out_delta
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  input wire clk;
  input wire [TKD_CPX_W-1:0] in_err;
  input wire [CAR_TAPS*TKD_CPX_W-1:0] in_sample;
  input wire [CAR_SHIFT_W-1:0] in_shift;
  output wire [CAR_TAPS*2*CAR_PROD_W-1:0] out_delta;

  integer n;

  wire signed [TKD_SMP_W-1:0] err_re = in_err[TKD_SMP_W-1:0];
  wire signed [TKD_SMP_W-1:0] err_im = in_err[TKD_CPX_W-1:TKD_SMP_W];

  // err conj(z)
  reg signed [2*TKD_SMP_W-1:0] upd_rr_s1[0:CAR_TAPS-1];
  reg signed [2*TKD_SMP_W-1:0] upd_ii_s1[0:CAR_TAPS-1];
  reg signed [2*TKD_SMP_W-1:0] upd_ir_s1[0:CAR_TAPS-1];
  reg signed [2*TKD_SMP_W-1:0] upd_ri_s1[0:CAR_TAPS-1];
  reg [CAR_SHIFT_W-1:0] upd_shift_s1;
  reg signed [TKD_SMP_W-1:0] sample_re[0:CAR_TAPS-1];
  reg signed [TKD_SMP_W-1:0] sample_im[0:CAR_TAPS-1];

  always @(*) begin
    for (n = 0; n < CAR_TAPS; n = n + 1) begin
      sample_re[n] = in_sample[TKD_CPX_W*n+:TKD_SMP_W];
      sample_im[n] = in_sample[TKD_CPX_W*n+TKD_SMP_W+:TKD_SMP_W];
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < CAR_TAPS; n = n + 1) begin
      upd_rr_s1[n] <= err_re * sample_re[n];
      upd_ii_s1[n] <= err_im * sample_im[n];
      upd_ir_s1[n] <= err_im * sample_re[n];
      upd_ri_s1[n] <= err_re * sample_im[n];
    end
    upd_shift_s1 <= in_shift;
  end

  // p(n) + 2^s, Q3.29, so that rnd(p, s + 1) is a shift alone in the next stage
  reg signed [CAR_PROD_W:0] upd_re_s2[0:CAR_TAPS-1];
  reg signed [CAR_PROD_W:0] upd_im_s2[0:CAR_TAPS-1];
  reg [CAR_SHIFT_W:0] upd_shift_s2;
  wire signed [CAR_PROD_W:0] upd_half = {{CAR_PROD_W{1'b0}}, 1'b1} << upd_shift_s1;

  always @(posedge clk) begin
    for (n = 0; n < CAR_TAPS; n = n + 1) begin
      upd_re_s2[n] <= {{2{upd_rr_s1[n][2*TKD_SMP_W-1]}}, upd_rr_s1[n]}
                    + {{2{upd_ii_s1[n][2*TKD_SMP_W-1]}}, upd_ii_s1[n]} + upd_half;
      upd_im_s2[n] <= {{2{upd_ir_s1[n][2*TKD_SMP_W-1]}}, upd_ir_s1[n]}
                    - {{2{upd_ri_s1[n][2*TKD_SMP_W-1]}}, upd_ri_s1[n]} + upd_half;
    end
    upd_shift_s2 <= {1'b0, upd_shift_s1} + {{CAR_SHIFT_W{1'b0}}, 1'b1};
  end

  reg signed [CAR_PROD_W:0] upd_re_s3[0:CAR_TAPS-1];
  reg signed [CAR_PROD_W:0] upd_im_s3[0:CAR_TAPS-1];

  always @(posedge clk) begin
    for (n = 0; n < CAR_TAPS; n = n + 1) begin
      upd_re_s3[n] <= upd_re_s2[n] >>> upd_shift_s2;
      upd_im_s3[n] <= upd_im_s2[n] >>> upd_shift_s2;
    end
  end

  // the shift is at least one, so the top bit repeats the sign
  genvar t;
  generate
    for (t = 0; t < CAR_TAPS; t = t + 1) begin : g_delta
      wire update_unused = upd_re_s3[t][CAR_PROD_W] ^ upd_im_s3[t][CAR_PROD_W];
      assign out_delta[2*CAR_PROD_W*t+:CAR_PROD_W] = upd_re_s3[t][CAR_PROD_W-1:0];
      assign out_delta[2*CAR_PROD_W*t+CAR_PROD_W+:CAR_PROD_W] = upd_im_s3[t][CAR_PROD_W-1:0];
    end
  endgenerate

endmodule
