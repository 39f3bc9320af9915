module tkd_ddc_droop (
    clk,
    rst_n,
    clear,
    coef,
    in_valid,
    in_data,
    out_valid,
    out_data
);
  `include "tkd_ddc_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [TKD_DDC_DROOP_TAPS*TKD_DDC_COEF_W-1:0] coef;
  input wire in_valid;
  input wire [TKD_DDC_CHANNELS*TKD_DDC_DATA_W-1:0] in_data;
  output wire out_valid;
  output wire [TKD_DDC_CHANNELS*TKD_DDC_DATA_W-1:0] out_data;

  localparam PROD_W = TKD_DDC_DATA_W + TKD_DDC_COEF_W;
  localparam PAD_W = (TKD_DDC_TREE_TERMS - TKD_DDC_DROOP_TAPS) * TKD_DDC_ACC_W;
  localparam STAGES = TKD_DDC_TREE_LATENCY + 3;

  reg [STAGES:1] ddc_droop_stage_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_droop_stage_valid <= {STAGES{1'b0}};
    end else if (clear) begin
      ddc_droop_stage_valid <= {STAGES{1'b0}};
    end else begin
      ddc_droop_stage_valid <= {ddc_droop_stage_valid[STAGES-1:1], in_valid};
    end
  end

  assign out_valid = ddc_droop_stage_valid[STAGES];

  genvar c;
  genvar g;
  generate
    for (c = 0; c < TKD_DDC_CHANNELS; c = c + 1) begin : g_channel
      reg [TKD_DDC_DATA_W-1:0] ddc_droop_line[0:TKD_DDC_DROOP_TAPS-1];
      wire [TKD_DDC_TREE_TERMS*TKD_DDC_ACC_W-1:0] ddc_droop_terms;
      wire [TKD_DDC_ACC_W-1:0] ddc_droop_tree_sum;
      integer k;

      // delay line
      always @(posedge clk) begin
        if (clear) begin
          for (k = 0; k < TKD_DDC_DROOP_TAPS; k = k + 1) begin
            ddc_droop_line[k] <= {TKD_DDC_DATA_W{1'b0}};
          end
        end else if (in_valid) begin
          ddc_droop_line[0] <= in_data[c*TKD_DDC_DATA_W+:TKD_DDC_DATA_W];
          for (k = 1; k < TKD_DDC_DROOP_TAPS; k = k + 1) begin
            ddc_droop_line[k] <= ddc_droop_line[k-1];
          end
        end
      end

      // products, read the cycle after the shift
      for (g = 0; g < TKD_DDC_DROOP_TAPS; g = g + 1) begin : g_tap
        wire signed [PROD_W-1:0] ddc_droop_product = $signed(
            ddc_droop_line[g]
        ) * $signed(
            coef[g*TKD_DDC_COEF_W+:TKD_DDC_COEF_W]
        );
        reg [TKD_DDC_ACC_W-1:0] ddc_droop_term;
        always @(posedge clk) begin
          ddc_droop_term <= ddc_droop_product[TKD_DDC_ACC_W-1:0];
        end
        assign ddc_droop_terms[g*TKD_DDC_ACC_W+:TKD_DDC_ACC_W] = ddc_droop_term;
      end

      assign ddc_droop_terms[TKD_DDC_TREE_TERMS*TKD_DDC_ACC_W-1-:PAD_W] = {PAD_W{1'b0}};

      tkd_ddc_sum8 u_tree (
          .clk(clk),
          .in_terms(ddc_droop_terms),
          .out_sum(ddc_droop_tree_sum)
      );

      tkd_ddc_round_sat #(
          .SHIFT(TKD_DDC_DROOP_SHIFT)
      ) u_round (
          .clk(clk),
          .in_sum(ddc_droop_tree_sum),
          .out_data(out_data[c*TKD_DDC_DATA_W+:TKD_DDC_DATA_W])
      );
    end
  endgenerate

endmodule
