module tkd_sch_lane_bank (
    clk,
    rst_n,
    pend_enable,
    pend_auto,
    pend_clen,
    pend_centre,
    pend_bandwidth,
    pend_base,
    pend_quota,
    pend_weight,
    pend_ncode,
    pend_gain,
    take_lock,
    take_step,
    claim_take,
    claim_centre,
    claim_width,
    centre_pend,
    centre_run,
    retune_seen,
    reset_end,
    take,
    act_enable,
    act_auto,
    act_clen,
    act_base,
    act_quota,
    act_gain,
    bandwidth,
    weight,
    ncode,
    tune_centre,
    claimed_centre
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire pend_enable;
  input wire pend_auto;
  input wire [TKD_CLEN_W-1:0] pend_clen;
  input wire [SCH_CENTRE_W-1:0] pend_centre;
  input wire [SCH_BW_W-1:0] pend_bandwidth;
  input wire [SCH_BASE_W-1:0] pend_base;
  input wire [SCH_QUOTA_W-1:0] pend_quota;
  input wire [SCH_WEIGHT_W-1:0] pend_weight;
  input wire [SCH_NCODE_W-1:0] pend_ncode;
  input wire [SCH_GAIN_W-1:0] pend_gain;
  input wire take_lock;
  input wire take_step;
  input wire claim_take;
  input wire [SCH_DET_CENTRE_W-1:0] claim_centre;
  input wire [SCH_DET_WIDTH_W-1:0] claim_width;
  input wire centre_pend;
  input wire centre_run;
  input wire retune_seen;
  input wire reset_end;
  output reg take;
  output reg act_enable;
  output reg act_auto;
  output reg [TKD_CLEN_W-1:0] act_clen;
  output reg [SCH_BASE_W-1:0] act_base;
  output reg [SCH_QUOTA_W-1:0] act_quota;
  output reg [SCH_GAIN_W-1:0] act_gain;
  output reg [SCH_BW_W-1:0] bandwidth;
  output reg [SCH_WEIGHT_W-1:0] weight;
  output reg [SCH_NCODE_W-1:0] ncode;
  output reg [SCH_CENTRE_W-1:0] tune_centre;
  output reg [SCH_DET_CENTRE_W-1:0] claimed_centre;

  reg [SCH_CENTRE_W-1:0] act_centre;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take <= 1'b0;
      act_enable <= 1'b0;
      act_auto <= 1'b0;
      act_centre <= {SCH_CENTRE_W{1'b0}};
      act_clen <= {TKD_CLEN_W{1'b0}};
      act_base <= {SCH_BASE_W{1'b0}};
      act_quota <= {SCH_QUOTA_W{1'b0}};
      act_gain <= {SCH_GAIN_W{1'b0}};
      bandwidth <= {SCH_BW_W{1'b0}};
      weight <= {SCH_WEIGHT_W{1'b0}};
      ncode <= {SCH_NCODE_W{1'b0}};
      tune_centre <= {SCH_CENTRE_W{1'b0}};
      claimed_centre <= {SCH_DET_CENTRE_W{1'b0}};
    end else begin
      take <= 1'b0;

      // pending bank
      if (take_lock || take_step) begin
        take <= 1'b1;
        act_enable <= pend_enable;
        act_auto <= pend_auto;
        act_centre <= pend_centre;
        act_base <= pend_base;
        act_quota <= pend_quota;
        act_clen <= pend_clen;
        bandwidth <= pend_bandwidth;
        weight <= pend_weight;
        ncode <= pend_ncode;
        act_gain <= pend_gain;
      end

      // claimed table entry of an auto lane
      if (claim_take) begin
        claimed_centre <= claim_centre;
        tune_centre <= {claim_centre, 20'd0};
        bandwidth <= claim_width;
      end

      // centre of the next tuning
      if (centre_pend) begin
        tune_centre <= pend_centre;
      end else if (centre_run) begin
        tune_centre <= retune_seen ? pend_centre : act_centre;
      end

      if (reset_end) begin
        act_enable <= 1'b0;
        act_auto <= 1'b0;
      end
    end
  end

endmodule
