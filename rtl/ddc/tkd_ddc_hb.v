module tkd_ddc_hb (
    clk,
    rst_n,
    clear,
    in_valid,
    in_data,
    out_valid,
    out_data
);
  `include "tkd_ddc_defs.vh"
  parameter PAIRS = 3;
  parameter [PAIRS*TKD_DDC_COEF_W-1:0] COEF = {PAIRS * TKD_DDC_COEF_W{1'b0}};
  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire [TKD_DDC_CHANNELS*TKD_DDC_DATA_W-1:0] in_data;
  output wire out_valid;
  output wire [TKD_DDC_CHANNELS*TKD_DDC_DATA_W-1:0] out_data;

  localparam TAPS = 4 * PAIRS - 1;
  localparam CENTRE = 2 * PAIRS - 1;
  localparam PRE_W = TKD_DDC_DATA_W + 1;
  localparam SIGN_W = TKD_DDC_ACC_W - TKD_DDC_DATA_W - TKD_DDC_HB_CENTRE_SHIFT;
  localparam PAD_W = (TKD_DDC_TREE_TERMS - PAIRS - 1) * TKD_DDC_ACC_W;
  localparam STAGES = TKD_DDC_TREE_LATENCY + 4;

  // valid tags from the odd input to the output register
  reg ddc_hb_odd;
  reg [STAGES:1] ddc_hb_stage_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_hb_odd         <= 1'b0;
      ddc_hb_stage_valid <= {STAGES{1'b0}};
    end else if (clear) begin
      ddc_hb_odd         <= 1'b0;
      ddc_hb_stage_valid <= {STAGES{1'b0}};
    end else begin
      if (in_valid) begin
        ddc_hb_odd <= ~ddc_hb_odd;
      end
      ddc_hb_stage_valid <= {ddc_hb_stage_valid[STAGES-1:1], in_valid && ddc_hb_odd};
    end
  end

  assign out_valid = ddc_hb_stage_valid[STAGES];

  genvar c;
  genvar g;
  generate
    for (c = 0; c < TKD_DDC_CHANNELS; c = c + 1) begin : g_channel
      reg [TKD_DDC_DATA_W-1:0] ddc_hb_line[0:TAPS-1];
      reg signed [PRE_W-1:0] ddc_hb_pre_sum[0:PAIRS-1];
      reg [TKD_DDC_DATA_W-1:0] ddc_hb_centre;
      reg [TKD_DDC_ACC_W-1:0] ddc_hb_centre_term;
      wire [TKD_DDC_TREE_TERMS*TKD_DDC_ACC_W-1:0] ddc_hb_terms;
      wire [TKD_DDC_ACC_W-1:0] ddc_hb_tree_sum;
      integer k;

      // delay line
      always @(posedge clk) begin
        if (clear) begin
          for (k = 0; k < TAPS; k = k + 1) begin
            ddc_hb_line[k] <= {TKD_DDC_DATA_W{1'b0}};
          end
        end else if (in_valid) begin
          ddc_hb_line[0] <= in_data[c*TKD_DDC_DATA_W+:TKD_DDC_DATA_W];
          for (k = 1; k < TAPS; k = k + 1) begin
            ddc_hb_line[k] <= ddc_hb_line[k-1];
          end
        end
      end

      // symmetric pre-add, read the cycle after the odd input shifts in
      always @(posedge clk) begin
        for (k = 0; k < PAIRS; k = k + 1) begin
          ddc_hb_pre_sum[k] <= $signed(ddc_hb_line[2*k]) + $signed(ddc_hb_line[TAPS-1-2*k]);
        end
        ddc_hb_centre <= ddc_hb_line[CENTRE];
      end

      // constant products, the centre tap is a shift
      for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
        wire signed [TKD_DDC_ACC_W-1:0] ddc_hb_product = ddc_hb_pre_sum[g] * $signed(
            COEF[g*TKD_DDC_COEF_W+:TKD_DDC_COEF_W]
        );
        reg [TKD_DDC_ACC_W-1:0] ddc_hb_term;
        always @(posedge clk) begin
          ddc_hb_term <= ddc_hb_product;
        end
        assign ddc_hb_terms[g*TKD_DDC_ACC_W+:TKD_DDC_ACC_W] = ddc_hb_term;
      end

      always @(posedge clk) begin
        ddc_hb_centre_term <= {
          {SIGN_W{ddc_hb_centre[TKD_DDC_DATA_W-1]}}, ddc_hb_centre, {TKD_DDC_HB_CENTRE_SHIFT{1'b0}}
        };
      end

      assign ddc_hb_terms[PAIRS*TKD_DDC_ACC_W+:TKD_DDC_ACC_W] = ddc_hb_centre_term;
      assign ddc_hb_terms[TKD_DDC_TREE_TERMS*TKD_DDC_ACC_W-1-:PAD_W] = {PAD_W{1'b0}};

      tkd_ddc_sum8 u_tree (
          .clk(clk),
          .in_terms(ddc_hb_terms),
          .out_sum(ddc_hb_tree_sum)
      );

      tkd_ddc_round_sat #(
          .SHIFT(TKD_DDC_HB_SHIFT)
      ) u_round (
          .clk(clk),
          .in_sum(ddc_hb_tree_sum),
          .out_data(out_data[c*TKD_DDC_DATA_W+:TKD_DDC_DATA_W])
      );
    end
  endgenerate

endmodule
