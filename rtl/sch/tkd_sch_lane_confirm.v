module tkd_sch_lane_confirm (
    clk,
    rst_n,
    lane_id,
    epoch_cur,
    cyc_result_valid,
    cyc_result,
    cyc_confirm_level,
    result_take,
    confirming,
    cyc_mine,
    cyc_status,
    cyc_certain,
    rate_agrees,
    second_rate,
    second_offset,
    second_bank,
    second_hint
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TKD_LANE_W-1:0] lane_id;
  input wire [TKD_EPOCH_W-1:0] epoch_cur;
  input wire cyc_result_valid;
  input wire [TKD_CYR_W-1:0] cyc_result;
  input wire [SCH_CONFIRM_W-1:0] cyc_confirm_level;
  input wire result_take;
  input wire confirming;
  output wire cyc_mine;
  output wire [TKD_CYR_STATUS_W-1:0] cyc_status;
  output wire cyc_certain;
  output wire rate_agrees;
  output reg [SCH_RATE_W-1:0] second_rate;
  output reg [SCH_OFFSET_W-1:0] second_offset;
  output reg [TKD_BANK_W-1:0] second_bank;
  output reg [TKD_HINT_W-1:0] second_hint;

  // rate candidate of the first capture and the result of the confirming one
  reg [SCH_RATE_W-1:0] confirm_low;
  reg [SCH_RATE_W:0] confirm_high;
  wire [SCH_RATE_W-1:0] cyc_rate;
  wire [SCH_RATE_W-1:0] cyc_rate_margin;
  wire [TKD_CYR_QUAL_W-1:0] cyc_quality;

  assign cyc_rate = cyc_result[TKD_CYR_RATE_LSB+:TKD_CYR_RATE_W];
  assign cyc_rate_margin = cyc_rate >> SCH_CONFIRM_SHIFT;
  assign cyc_quality = cyc_result[TKD_CYR_QUAL_LSB+:TKD_CYR_QUAL_W];
  assign cyc_certain = !cyc_quality[TKD_CYR_QUAL_W-1] && ({1'b0, cyc_quality} >= cyc_confirm_level);
  assign rate_agrees = (second_rate >= confirm_low) && ({1'b0, second_rate} <= confirm_high);

  // cyclic results of this lane and epoch
  assign cyc_mine = cyc_result_valid && (cyc_result[TKD_CYR_LANE_LSB+:TKD_LANE_W] == lane_id)
                    && (cyc_result[TKD_CYR_EPOCH_LSB+:TKD_EPOCH_W] == epoch_cur);
  assign cyc_status = cyc_result[TKD_CYR_STATUS_LSB+:TKD_CYR_STATUS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_low   <= {SCH_RATE_W{1'b0}};
      confirm_high  <= {SCH_RATE_W + 1{1'b0}};
      second_rate   <= {SCH_RATE_W{1'b0}};
      second_offset <= {SCH_OFFSET_W{1'b0}};
      second_bank   <= {TKD_BANK_W{1'b0}};
      second_hint   <= {TKD_HINT_W{1'b0}};
    end else if (result_take) begin
      if (!confirming && !cyc_certain) begin
        // first rate below the confirm level, kept for the confirming capture
        confirm_low  <= cyc_rate - cyc_rate_margin;
        confirm_high <= {1'b0, cyc_rate} + {1'b0, cyc_rate_margin};
      end else begin
        // a first rate at or above the confirm level opens the window fully, so it is taken at once
        if (!confirming) begin
          confirm_low  <= {SCH_RATE_W{1'b0}};
          confirm_high <= {1'b0, {SCH_RATE_W{1'b1}}};
        end
        second_rate   <= cyc_rate;
        second_offset <= cyc_result[TKD_CYR_OFFSET_LSB+:TKD_CYR_OFFSET_W];
        second_bank   <= cyc_result[TKD_CYR_BANK_LSB+:TKD_CYR_BANK_W];
        second_hint   <= cyc_result[TKD_CYR_HINT_LSB+:TKD_HINT_W];
      end
    end
  end

  wire confirm_unused = cyc_result[TKD_CYR_SRC_LSB];

endmodule
