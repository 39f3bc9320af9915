module tkd_cyc_square (
    clk,
    in_re,
    in_im,
    out_re,
    out_im
);

  `include "tkd_cyc_defs.vh"

  parameter SHIFT = 13;

  localparam PROD_W = 2 * CYC_SMP_W;
  localparam WIDE_W = PROD_W + 1;

  input wire clk;
  input wire [CYC_SMP_W-1:0] in_re;
  input wire [CYC_SMP_W-1:0] in_im;
  output reg [CYC_SMP_W-1:0] out_re;
  output reg [CYC_SMP_W-1:0] out_im;

  reg signed [PROD_W-1:0] square_rr_s1;
  reg signed [PROD_W-1:0] square_ii_s1;
  reg signed [PROD_W-1:0] square_ri_s1;
  reg signed [WIDE_W-1:0] square_re_s2;
  reg signed [WIDE_W-1:0] square_im_s2;

  wire signed [WIDE_W-1:0] square_re_rnd = (square_re_s2 + (1 <<< (SHIFT - 1))) >>> SHIFT;
  wire signed [WIDE_W-1:0] square_im_rnd = (square_im_s2 + (1 <<< (SHIFT - 1))) >>> SHIFT;

  function [CYC_SMP_W-1:0] sat16;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > 32767) begin
        sat16 = 16'h7fff;
      end else if (value < -32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[CYC_SMP_W-1:0];
      end
    end
  endfunction

  // products
  always @(posedge clk) begin
    square_rr_s1 <= $signed(in_re) * $signed(in_re);
    square_ii_s1 <= $signed(in_im) * $signed(in_im);
    square_ri_s1 <= $signed(in_re) * $signed(in_im);
  end

  // re^2 - im^2 and 2 re im
  always @(posedge clk) begin
    square_re_s2 <= {square_rr_s1[PROD_W-1], square_rr_s1} - {square_ii_s1[PROD_W-1], square_ii_s1};
    square_im_s2 <= {square_ri_s1, 1'b0};
  end

  // round and saturate
  always @(posedge clk) begin
    out_re <= sat16(square_re_rnd);
    out_im <= sat16(square_im_rnd);
  end

endmodule
