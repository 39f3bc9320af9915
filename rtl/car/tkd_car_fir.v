module tkd_car_fir (
    clk,
    rst_n,
    in_valid,
    in_coef,
    in_sample,
    out_valid,
    out_y
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  localparam TERMS = 2 * CAR_TAPS;
  localparam STAGES = 7;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [CAR_TAPS*2*CAR_COEF_W-1:0] in_coef;
  input wire [CAR_TAPS*TKD_CPX_W-1:0] in_sample;
  output wire out_valid;
  output reg [TKD_CPX_W-1:0] out_y;

  integer n;

  reg [STAGES:1] fir_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_valid <= {STAGES{1'b0}};
    end else begin
      fir_valid <= {fir_valid[STAGES-1:1], in_valid};
    end
  end

  assign out_valid = fir_valid[STAGES];

  // products
  reg signed [CAR_PROD_W-1:0] fir_re_s1[0:TERMS-1];
  reg signed [CAR_PROD_W-1:0] fir_im_s1[0:TERMS-1];
  reg signed [CAR_COEF_W-1:0] coef_re[0:CAR_TAPS-1];
  reg signed [CAR_COEF_W-1:0] coef_im[0:CAR_TAPS-1];
  reg signed [TKD_SMP_W-1:0] sample_re[0:CAR_TAPS-1];
  reg signed [TKD_SMP_W-1:0] sample_im[0:CAR_TAPS-1];

  always @(*) begin
    for (n = 0; n < CAR_TAPS; n = n + 1) begin
      coef_re[n] = in_coef[2*CAR_COEF_W*n+:CAR_COEF_W];
      coef_im[n] = in_coef[2*CAR_COEF_W*n+CAR_COEF_W+:CAR_COEF_W];
      sample_re[n] = in_sample[TKD_CPX_W*n+:TKD_SMP_W];
      sample_im[n] = in_sample[TKD_CPX_W*n+TKD_SMP_W+:TKD_SMP_W];
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < CAR_TAPS; n = n + 1) begin
      fir_re_s1[2*n] <= coef_re[n] * sample_re[n];
      fir_re_s1[2*n+1] <= -(coef_im[n] * sample_im[n]);
      fir_im_s1[2*n] <= coef_re[n] * sample_im[n];
      fir_im_s1[2*n+1] <= coef_im[n] * sample_re[n];
    end
  end

  // adder tree, 24 to 12 to 6 to 3 to 2 to 1
  reg signed [CAR_FIR_W-1:0] fir_re_s2[0:11];
  reg signed [CAR_FIR_W-1:0] fir_im_s2[0:11];
  reg signed [CAR_FIR_W-1:0] fir_re_s3[0:5];
  reg signed [CAR_FIR_W-1:0] fir_im_s3[0:5];
  reg signed [CAR_FIR_W-1:0] fir_re_s4[0:2];
  reg signed [CAR_FIR_W-1:0] fir_im_s4[0:2];
  reg signed [CAR_FIR_W-1:0] fir_re_s5[0:1];
  reg signed [CAR_FIR_W-1:0] fir_im_s5[0:1];
  reg signed [CAR_FIR_W-1:0] fir_re_s6;
  reg signed [CAR_FIR_W-1:0] fir_im_s6;

  always @(posedge clk) begin
    for (n = 0; n < 12; n = n + 1) begin
      fir_re_s2[n] <= {{4{fir_re_s1[2*n][CAR_PROD_W-1]}}, fir_re_s1[2*n]}
                    + {{4{fir_re_s1[2*n+1][CAR_PROD_W-1]}}, fir_re_s1[2*n+1]};
      fir_im_s2[n] <= {{4{fir_im_s1[2*n][CAR_PROD_W-1]}}, fir_im_s1[2*n]}
                    + {{4{fir_im_s1[2*n+1][CAR_PROD_W-1]}}, fir_im_s1[2*n+1]};
    end
    for (n = 0; n < 6; n = n + 1) begin
      fir_re_s3[n] <= fir_re_s2[2*n] + fir_re_s2[2*n+1];
      fir_im_s3[n] <= fir_im_s2[2*n] + fir_im_s2[2*n+1];
    end
    for (n = 0; n < 3; n = n + 1) begin
      fir_re_s4[n] <= fir_re_s3[2*n] + fir_re_s3[2*n+1];
      fir_im_s4[n] <= fir_im_s3[2*n] + fir_im_s3[2*n+1];
    end
    fir_re_s5[0] <= fir_re_s4[0] + fir_re_s4[1];
    fir_im_s5[0] <= fir_im_s4[0] + fir_im_s4[1];
    fir_re_s5[1] <= fir_re_s4[2];
    fir_im_s5[1] <= fir_im_s4[2];
    fir_re_s6 <= fir_re_s5[0] + fir_re_s5[1];
    fir_im_s6 <= fir_im_s5[0] + fir_im_s5[1];
  end

  // rounding, sat(rnd(acc, 13), 16)
  function [TKD_SMP_W-1:0] round13;
    input signed [CAR_FIR_W-1:0] acc;
    reg signed [CAR_FIR_W-13:0] shifted;
    begin
      shifted = ({acc[CAR_FIR_W-1], acc[CAR_FIR_W-1:13]}) + {{CAR_FIR_W - 13{1'b0}}, acc[12]};
      if (shifted > 32767) begin
        round13 = 16'h7fff;
      end else if (shifted < -32768) begin
        round13 = 16'h8000;
      end else begin
        round13 = shifted[TKD_SMP_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    out_y <= {round13(fir_im_s6), round13(fir_re_s6)};
  end

endmodule
