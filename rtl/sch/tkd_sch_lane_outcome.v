module tkd_sch_lane_outcome (
    clk,
    rst_n,
    outcome_clear,
    analysis_set,
    analysis_code,
    rate_take,
    second_rate,
    second_offset,
    second_bank,
    second_hint,
    recip_take,
    recip_value,
    rate,
    offset,
    bank,
    hint,
    analysis,
    recip
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire outcome_clear;
  input wire analysis_set;
  input wire [SCH_ANALYSIS_W-1:0] analysis_code;
  input wire rate_take;
  input wire [SCH_RATE_W-1:0] second_rate;
  input wire [SCH_OFFSET_W-1:0] second_offset;
  input wire [TKD_BANK_W-1:0] second_bank;
  input wire [TKD_HINT_W-1:0] second_hint;
  input wire recip_take;
  input wire [SCH_RECIP_W-1:0] recip_value;
  output reg [SCH_RATE_W-1:0] rate;
  output reg [SCH_OFFSET_W-1:0] offset;
  output reg [TKD_BANK_W-1:0] bank;
  output reg [TKD_HINT_W-1:0] hint;
  output reg [SCH_ANALYSIS_W-1:0] analysis;
  output reg [SCH_RECIP_W-1:0] recip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate <= {SCH_RATE_W{1'b0}};
      offset <= {SCH_OFFSET_W{1'b0}};
      bank <= {TKD_BANK_W{1'b0}};
      hint <= {TKD_HINT_W{1'b0}};
      analysis <= SCH_AN_NONE;
      recip <= {SCH_RECIP_W{1'b0}};
    end else begin
      // a tuning and the end of a lane reset clear the outcome, the bank of the last rate stays
      if (outcome_clear) begin
        rate <= {SCH_RATE_W{1'b0}};
        offset <= {SCH_OFFSET_W{1'b0}};
        hint <= {TKD_HINT_W{1'b0}};
        analysis <= SCH_AN_NONE;
      end
      if (analysis_set) begin
        analysis <= analysis_code;
      end
      if (rate_take) begin
        rate <= second_rate;
        offset <= second_offset;
        bank <= second_bank;
        hint <= second_hint;
      end
      if (recip_take) begin
        recip <= recip_value;
      end
    end
  end

endmodule
