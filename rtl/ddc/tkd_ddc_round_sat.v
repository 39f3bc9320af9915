module tkd_ddc_round_sat (
    clk,
    in_sum,
    out_data
);
  `include "tkd_ddc_defs.vh"
  parameter SHIFT = 15;
  input wire clk;
  // bits below the rounding bit never affect the result
  // verilator lint_off UNUSEDSIGNAL
  input wire [TKD_DDC_ACC_W-1:0] in_sum;
  // verilator lint_on UNUSEDSIGNAL
  output reg [TKD_DDC_DATA_W-1:0] out_data;

  localparam KEEP_W = TKD_DDC_ACC_W - SHIFT;
  localparam ROUND_W = KEEP_W + 1;
  localparam UPPER_W = ROUND_W - TKD_DDC_DATA_W + 1;
  localparam [TKD_DDC_DATA_W-1:0] DATA_MAX = {1'b0, {(TKD_DDC_DATA_W - 1) {1'b1}}};
  localparam [TKD_DDC_DATA_W-1:0] DATA_MIN = {1'b1, {(TKD_DDC_DATA_W - 1) {1'b0}}};

  // round half up as floor(v / 2^s) plus bit s-1 of v
  wire [KEEP_W-1:0] ddc_round_keep = in_sum[TKD_DDC_ACC_W-1:SHIFT];
  wire [ROUND_W-1:0] ddc_round_rounded =
      {ddc_round_keep[KEEP_W-1], ddc_round_keep} + {{KEEP_W{1'b0}}, in_sum[SHIFT-1]};
  wire [UPPER_W-1:0] ddc_round_upper = ddc_round_rounded[ROUND_W-1:TKD_DDC_DATA_W-1];
  wire ddc_round_fits =
      (ddc_round_upper == {UPPER_W{1'b0}}) || (ddc_round_upper == {UPPER_W{1'b1}});

  always @(posedge clk) begin
    if (ddc_round_fits) begin
      out_data <= ddc_round_rounded[TKD_DDC_DATA_W-1:0];
    end else begin
      out_data <= ddc_round_rounded[ROUND_W-1] ? DATA_MIN : DATA_MAX;
    end
  end

endmodule
