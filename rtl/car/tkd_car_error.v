module tkd_car_error (
    clk,
    in_y,
    in_point,
    in_cos,
    in_sin,
    out_phase_err,
    out_lms_err
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  input wire clk;
  input wire [TKD_CPX_W-1:0] in_y;
  input wire [TKD_CPX_W-1:0] in_point;
  input wire [TKD_SMP_W-1:0] in_cos;
  input wire [TKD_SMP_W-1:0] in_sin;
  output reg [TKD_SMP_W-1:0] out_phase_err;
  output wire [TKD_CPX_W-1:0] out_lms_err;

  wire signed [TKD_SMP_W-1:0] y_re = in_y[TKD_SMP_W-1:0];
  wire signed [TKD_SMP_W-1:0] y_im = in_y[TKD_CPX_W-1:TKD_SMP_W];
  wire signed [TKD_SMP_W-1:0] d_re = in_point[TKD_SMP_W-1:0];
  wire signed [TKD_SMP_W-1:0] d_im = in_point[TKD_CPX_W-1:TKD_SMP_W];

  function signed [TKD_SMP_W-1:0] sat17;
    input signed [TKD_SMP_W:0] value;
    begin
      if (value > 32767) begin
        sat17 = 16'sh7fff;
      end else if (value < -32768) begin
        sat17 = 16'sh8000;
      end else begin
        sat17 = value[TKD_SMP_W-1:0];
      end
    end
  endfunction

  // d - y' and the phase detector products
  reg signed [TKD_SMP_W-1:0] err_diff_re_s1;
  reg signed [TKD_SMP_W-1:0] err_diff_im_s1;
  reg signed [2*TKD_SMP_W+1:0] err_im_dre_s1;
  reg signed [2*TKD_SMP_W+1:0] err_re_dim_s1;
  reg signed [TKD_SMP_W-1:0] err_cos_s1;
  reg signed [TKD_SMP_W-1:0] err_sin_s1;

  always @(posedge clk) begin
    err_diff_re_s1 <= sat17({d_re[TKD_SMP_W-1], d_re} - {y_re[TKD_SMP_W-1], y_re});
    err_diff_im_s1 <= sat17({d_im[TKD_SMP_W-1], d_im} - {y_im[TKD_SMP_W-1], y_im});
    err_im_dre_s1 <= y_im * d_re;
    err_re_dim_s1 <= y_re * d_im;
    err_cos_s1 <= in_cos;
    err_sin_s1 <= in_sin;
  end

  // rotation products, phase error sum
  reg signed [2*TKD_SMP_W+1:0] err_re_cos_s2;
  reg signed [2*TKD_SMP_W+1:0] err_im_sin_s2;
  reg signed [2*TKD_SMP_W+1:0] err_im_cos_s2;
  reg signed [2*TKD_SMP_W+1:0] err_re_sin_s2;
  reg signed [2*TKD_SMP_W+1:0] err_phase_s2;

  always @(posedge clk) begin
    err_re_cos_s2 <= err_diff_re_s1 * err_cos_s1;
    err_im_sin_s2 <= err_diff_im_s1 * err_sin_s1;
    err_im_cos_s2 <= err_diff_im_s1 * err_cos_s1;
    err_re_sin_s2 <= err_diff_re_s1 * err_sin_s1;
    err_phase_s2 <= err_im_dre_s1 - err_re_dim_s1 + (1 << 13);
  end

  // rotation by +theta, phase error rounding
  reg signed [2*TKD_SMP_W+1:0] err_lms_re_s3;
  reg signed [2*TKD_SMP_W+1:0] err_lms_im_s3;
  reg signed [2*TKD_SMP_W-13:0] phase_shifted;

  always @(*) begin
    phase_shifted = err_phase_s2[2*TKD_SMP_W+1:14];
  end

  always @(posedge clk) begin
    err_lms_re_s3 <= err_re_cos_s2 - err_im_sin_s2 + (1 << 14);
    err_lms_im_s3 <= err_im_cos_s2 + err_re_sin_s2 + (1 << 14);
    if (phase_shifted > 32767) begin
      out_phase_err <= 16'h7fff;
    end else if (phase_shifted < -32768) begin
      out_phase_err <= 16'h8000;
    end else begin
      out_phase_err <= phase_shifted[TKD_SMP_W-1:0];
    end
  end

  // shift and saturate, used by the queue write in the same cycle
  function [TKD_SMP_W-1:0] sat_shift15;
    input signed [2*TKD_SMP_W+1:15] sum;
    reg signed [2*TKD_SMP_W-14:0] shifted;
    begin
      shifted = sum;
      if (shifted > 32767) begin
        sat_shift15 = 16'h7fff;
      end else if (shifted < -32768) begin
        sat_shift15 = 16'h8000;
      end else begin
        sat_shift15 = shifted[TKD_SMP_W-1:0];
      end
    end
  endfunction

  wire error_unused = ^{err_phase_s2[13:0], err_lms_re_s3[14:0], err_lms_im_s3[14:0]};

  assign out_lms_err = {sat_shift15(err_lms_im_s3[2*TKD_SMP_W+1:15]), sat_shift15(err_lms_re_s3[2*TKD_SMP_W+1:15])};

endmodule
