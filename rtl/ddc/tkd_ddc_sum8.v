module tkd_ddc_sum8 (
    clk,
    in_terms,
    out_sum
);
  `include "tkd_ddc_defs.vh"
  input wire clk;
  input wire [TKD_DDC_TREE_TERMS*TKD_DDC_ACC_W-1:0] in_terms;
  output reg [TKD_DDC_ACC_W-1:0] out_sum;

  localparam W = TKD_DDC_ACC_W;
  localparam PAIRS_S1 = TKD_DDC_TREE_TERMS / 2;
  localparam PAIRS_S2 = TKD_DDC_TREE_TERMS / 4;

  reg [PAIRS_S1*W-1:0] ddc_tree_sum_s1;
  reg [PAIRS_S2*W-1:0] ddc_tree_sum_s2;
  integer k;

  // sums wrap at the accumulator width, the final value always fits
  always @(posedge clk) begin
    for (k = 0; k < PAIRS_S1; k = k + 1) begin
      ddc_tree_sum_s1[k*W+:W] <= in_terms[2*k*W+:W] + in_terms[(2*k+1)*W+:W];
    end
    for (k = 0; k < PAIRS_S2; k = k + 1) begin
      ddc_tree_sum_s2[k*W+:W] <= ddc_tree_sum_s1[2*k*W+:W] + ddc_tree_sum_s1[(2*k+1)*W+:W];
    end
    out_sum <= ddc_tree_sum_s2[0+:W] + ddc_tree_sum_s2[W+:W];
  end

endmodule
