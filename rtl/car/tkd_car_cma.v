module tkd_car_cma (
    clk,
    in_y,
    out_err
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  input wire clk;
  input wire [TKD_CPX_W-1:0] in_y;
  output reg [TKD_CPX_W-1:0] out_err;

  // squares
  reg [2*TKD_SMP_W-1:0] cma_re2_s1;
  reg [2*TKD_SMP_W-1:0] cma_im2_s1;
  reg [TKD_CPX_W-1:0] cma_y_s1;

  always @(posedge clk) begin
    cma_re2_s1 <= $signed(in_y[TKD_SMP_W-1:0]) * $signed(in_y[TKD_SMP_W-1:0]);
    cma_im2_s1 <= $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]) * $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]);
    cma_y_s1 <= in_y;
  end

  // q = rnd(|y|^2, 14)
  reg [2*TKD_SMP_W:0] cma_power;
  reg [2*TKD_SMP_W-14:0] cma_q_s2;
  reg [TKD_CPX_W-1:0] cma_y_s2;

  always @(*) begin
    cma_power = {1'b0, cma_re2_s1} + {1'b0, cma_im2_s1} + (1 << 13);
  end

  wire cma_unused = ^cma_power[13:0];

  always @(posedge clk) begin
    cma_q_s2 <= cma_power[2*TKD_SMP_W:14];
    cma_y_s2 <= cma_y_s1;
  end

  // w = sat(16384 - q, 16)
  reg signed [2*TKD_SMP_W-12:0] cma_diff;
  reg signed [TKD_SMP_W-1:0] cma_w_s3;
  reg [TKD_CPX_W-1:0] cma_y_s3;

  always @(*) begin
    cma_diff = 16384 - $signed({2'b00, cma_q_s2});
  end

  always @(posedge clk) begin
    if (cma_diff < -32768) begin
      cma_w_s3 <= 16'sh8000;
    end else begin
      cma_w_s3 <= cma_diff[TKD_SMP_W-1:0];
    end
    cma_y_s3 <= cma_y_s2;
  end

  // y w
  reg signed [2*TKD_SMP_W-1:0] cma_re_s4;
  reg signed [2*TKD_SMP_W-1:0] cma_im_s4;

  always @(posedge clk) begin
    cma_re_s4 <= $signed(cma_y_s3[TKD_SMP_W-1:0]) * cma_w_s3;
    cma_im_s4 <= $signed(cma_y_s3[TKD_CPX_W-1:TKD_SMP_W]) * cma_w_s3;
  end

  // err = sat(rnd(y w, 14), 16)
  function [TKD_SMP_W-1:0] round14;
    input signed [2*TKD_SMP_W-1:0] product;
    reg signed [2*TKD_SMP_W-14:0] shifted;
    begin
      shifted = {product[2*TKD_SMP_W-1], product[2*TKD_SMP_W-1:14]} + {{2*TKD_SMP_W-14{1'b0}}, product[13]};
      if (shifted > 32767) begin
        round14 = 16'h7fff;
      end else if (shifted < -32768) begin
        round14 = 16'h8000;
      end else begin
        round14 = shifted[TKD_SMP_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    out_err <= {round14(cma_im_s4), round14(cma_re_s4)};
  end

endmodule
