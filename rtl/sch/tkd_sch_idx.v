module tkd_sch_idx (
    clk,
    rst_n,
    cfg_period,
    cfg_backoff_base,
    cfg_backoff_cap,
    lane_start,
    lane_fail_seq,
    lane_dcode,
    lane_clen,
    lane_fails,
    lane_confirm,
    lane_weight,
    lane_settle,
    lane_cyc_budget,
    lane_spacing,
    lane_cum_budget,
    lane_recip,
    lane_ncode,
    idx_anchor,
    idx_next,
    idx_acq_start,
    idx_span,
    idx_reject_gap
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam L = TKD_LANES;
  localparam S = TKD_SEQ_W;
  localparam GAP_W = SCH_BACKOFF_BASE_W + 16;
  localparam [S-1:0] CAPTURE_MIN = TKD_CAPTURE_MIN;

  input wire clk;
  input wire rst_n;
  input wire [SCH_PERIOD_W-1:0] cfg_period;
  input wire [SCH_BACKOFF_BASE_W-1:0] cfg_backoff_base;
  input wire [SCH_BACKOFF_CAP_W-1:0] cfg_backoff_cap;
  input wire [L*S-1:0] lane_start;
  input wire [L*S-1:0] lane_fail_seq;
  input wire [L*TKD_DCODE_W-1:0] lane_dcode;
  input wire [L*TKD_CLEN_W-1:0] lane_clen;
  input wire [L*SCH_FAIL_W-1:0] lane_fails;
  input wire [L-1:0] lane_confirm;
  input wire [L*SCH_WEIGHT_W-1:0] lane_weight;
  input wire [L*SCH_SETTLE_W-1:0] lane_settle;
  input wire [L*SCH_CYC_BUDGET_W-1:0] lane_cyc_budget;
  input wire [L*SCH_SPACING_W-1:0] lane_spacing;
  input wire [L*SCH_CUM_BUDGET_W-1:0] lane_cum_budget;
  input wire [L*SCH_RECIP_W-1:0] lane_recip;
  input wire [L*SCH_NCODE_W-1:0] lane_ncode;
  output reg [L*S-1:0] idx_anchor;
  output reg [L*S-1:0] idx_next;
  output reg [L*S-1:0] idx_acq_start;
  output reg [L*S-1:0] idx_span;
  output reg [L*S-1:0] idx_reject_gap;

  // retry spacing table
  function [SCH_RW_W-1:0] retry_weight;
    input [SCH_WEIGHT_W-1:0] w;
    begin
      case (w)
        4'd1: retry_weight = 17'd65536;
        4'd2: retry_weight = 17'd32768;
        4'd3: retry_weight = 17'd21845;
        4'd4: retry_weight = 17'd16384;
        4'd5: retry_weight = 17'd13107;
        4'd6: retry_weight = 17'd10922;
        4'd7: retry_weight = 17'd9362;
        4'd8: retry_weight = 17'd8192;
        4'd9: retry_weight = 17'd7281;
        4'd10: retry_weight = 17'd6553;
        4'd11: retry_weight = 17'd5957;
        4'd12: retry_weight = 17'd5461;
        4'd13: retry_weight = 17'd5041;
        4'd14: retry_weight = 17'd4681;
        4'd15: retry_weight = 17'd4369;
        default: retry_weight = 17'd0;
      endcase
    end
  endfunction

  // lane sweep
  reg [TKD_LANE_W-1:0] idx_lane_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_lane_s0 <= {TKD_LANE_W{1'b0}};
    end else begin
      idx_lane_s0 <= idx_lane_s0 + 1'b1;
    end
  end

  // stage 1, operands of the lane in turn
  reg [TKD_LANE_W-1:0] idx_lane_s1;
  reg [S-1:0] idx_start_s1;
  reg [S-1:0] idx_fail_s1;
  reg [TKD_DCODE_W-1:0] idx_dcode_s1;
  reg [TKD_CLEN_W-1:0] idx_clen_s1;
  reg [SCH_FAIL_W-1:0] idx_fails_s1;
  reg idx_confirm_s1;
  reg [SCH_RW_W-1:0] idx_rw_s1;
  reg [SCH_SETTLE_W-1:0] idx_settle_s1;
  reg [SCH_CYC_BUDGET_W-1:0] idx_cyc_budget_s1;
  reg [SCH_SPACING_W-1:0] idx_spacing_s1;
  reg [SCH_CUM_BUDGET_W-1:0] idx_cum_budget_s1;
  reg [SCH_RECIP_W-1:0] idx_recip_s1;
  reg [SCH_NCODE_W-1:0] idx_ncode_s1;

  always @(posedge clk) begin
    idx_lane_s1 <= idx_lane_s0;
    idx_start_s1 <= lane_start[idx_lane_s0*S+:S];
    idx_fail_s1 <= lane_fail_seq[idx_lane_s0*S+:S];
    idx_dcode_s1 <= lane_dcode[idx_lane_s0*TKD_DCODE_W+:TKD_DCODE_W];
    idx_clen_s1 <= lane_clen[idx_lane_s0*TKD_CLEN_W+:TKD_CLEN_W];
    idx_fails_s1 <= lane_fails[idx_lane_s0*SCH_FAIL_W+:SCH_FAIL_W];
    idx_confirm_s1 <= lane_confirm[idx_lane_s0];
    idx_rw_s1 <= retry_weight(lane_weight[idx_lane_s0*SCH_WEIGHT_W+:SCH_WEIGHT_W]);
    idx_settle_s1 <= lane_settle[idx_lane_s0*SCH_SETTLE_W+:SCH_SETTLE_W];
    idx_cyc_budget_s1 <= lane_cyc_budget[idx_lane_s0*SCH_CYC_BUDGET_W+:SCH_CYC_BUDGET_W];
    idx_spacing_s1 <= lane_spacing[idx_lane_s0*SCH_SPACING_W+:SCH_SPACING_W];
    idx_cum_budget_s1 <= lane_cum_budget[idx_lane_s0*SCH_CUM_BUDGET_W+:SCH_CUM_BUDGET_W];
    idx_recip_s1 <= lane_recip[idx_lane_s0*SCH_RECIP_W+:SCH_RECIP_W];
    idx_ncode_s1 <= lane_ncode[idx_lane_s0*SCH_NCODE_W+:SCH_NCODE_W];
  end

  // stage 2, products and sums
  wire [SCH_FAIL_W-1:0] idx_fails_less_s1;
  wire [SCH_FAIL_W-1:0] idx_cap_s1;
  wire [SCH_FAIL_W-1:0] idx_shift_s1;
  wire [31:0] idx_dshift_s1;

  assign idx_fails_less_s1 = (idx_fails_s1 == {SCH_FAIL_W{1'b0}}) ? {SCH_FAIL_W{1'b0}} : idx_fails_s1 - 1'b1;
  assign idx_cap_s1 = {1'b0, cfg_backoff_cap};
  assign idx_shift_s1 = (idx_fails_less_s1 < idx_cap_s1) ? idx_fails_less_s1 : idx_cap_s1;
  assign idx_dshift_s1 = (32'd4 << idx_dcode_s1) - 32'd1;

  reg [TKD_LANE_W-1:0] idx_lane_s2;
  reg [S-1:0] idx_start_s2;
  reg [S-1:0] idx_fail_s2;
  reg [TKD_DCODE_W-1:0] idx_dcode_s2;
  reg [TKD_CLEN_W-1:0] idx_clen_s2;
  reg [32:0] idx_prod_lo_s2;
  reg [SCH_PERIOD_W+1:0] idx_prod_hi_s2;
  reg [31:0] idx_settle_prod_s2;
  reg [31:0] idx_wait_s2;
  reg [31:0] idx_reject_s2;
  reg [GAP_W-1:0] idx_backoff_s2;
  reg [S-1:0] idx_span_s2;

  always @(posedge clk) begin
    idx_lane_s2 <= idx_lane_s1;
    idx_start_s2 <= idx_start_s1;
    idx_fail_s2 <= idx_fail_s1;
    idx_dcode_s2 <= idx_dcode_s1;
    idx_clen_s2 <= idx_clen_s1;
    idx_prod_lo_s2 <= {17'd0, cfg_period[15:0]} * {16'd0, idx_rw_s1};
    idx_prod_hi_s2 <= {18'd0, cfg_period[SCH_PERIOD_W-1:16]} * {13'd0, idx_rw_s1};
    idx_settle_prod_s2 <= idx_settle_s1 * idx_recip_s1;
    idx_wait_s2 <= {5'd0, idx_cyc_budget_s1, 3'd0} + {16'd0, idx_spacing_s1} + idx_dshift_s1;
    idx_reject_s2 <= {17'd0, idx_cum_budget_s1, 3'd0} + 32'd512 + idx_dshift_s1;
    // no backoff before a confirming capture
    idx_backoff_s2 <= idx_confirm_s1 ? {GAP_W{1'b0}} : {16'd0, cfg_backoff_base} << idx_shift_s1;
    idx_span_s2 <= ({16'd0, idx_recip_s1} << idx_ncode_s1) >> 3;
  end

  // stage 3, retry spacing and anchor distance
  wire [49:0] idx_prod_s2;

  assign idx_prod_s2 = {17'd0, idx_prod_lo_s2} + {4'd0, idx_prod_hi_s2, 16'd0};

  // log2 D reaches 8 at dcode 6, one bit wider than dcode
  wire [TKD_DCODE_W:0] idx_dlog_s2;

  assign idx_dlog_s2 = {1'b0, idx_dcode_s2} + 4'd2;

  reg [TKD_LANE_W-1:0] idx_lane_s3;
  reg [S-1:0] idx_start_s3;
  reg [S-1:0] idx_fail_s3;
  reg [S-1:0] idx_retry_s3;
  reg [S-1:0] idx_wait_s3;
  reg [S-1:0] idx_reject_s3;
  reg [S-1:0] idx_backoff_s3;
  reg [S-1:0] idx_settle_s3;
  reg [S-1:0] idx_span_s3;
  reg [S-1:0] idx_capture_s3;

  always @(posedge clk) begin
    idx_lane_s3 <= idx_lane_s2;
    idx_start_s3 <= idx_start_s2;
    idx_fail_s3 <= idx_fail_s2;
    idx_retry_s3 <= idx_prod_s2[18+:S] >> idx_dcode_s2;
    idx_wait_s3 <= idx_wait_s2 >> idx_dlog_s2;
    idx_reject_s3 <= idx_reject_s2 >> idx_dlog_s2;
    idx_backoff_s3 <= idx_backoff_s2[2+:S] >> idx_dcode_s2;
    idx_settle_s3 <= {13'd0, idx_settle_prod_s2[31:13]};
    idx_span_s3 <= idx_span_s2 + (idx_span_s2 >> SCH_SPAN_MARGIN_SHIFT) + SCH_SPAN_MARGIN;
    idx_capture_s3 <= CAPTURE_MIN << idx_clen_s2;
  end

  // stage 4, c + R and the anchor distance
  reg [TKD_LANE_W-1:0] idx_lane_s4;
  reg [S-1:0] idx_start_s4;
  reg [S-1:0] idx_fail_s4;
  reg [S-1:0] idx_spaced_s4;
  reg [S-1:0] idx_distance_s4;
  reg [S-1:0] idx_reject_s4;
  reg [S-1:0] idx_backoff_s4;
  reg [S-1:0] idx_settle_s4;
  reg [S-1:0] idx_span_s4;

  always @(posedge clk) begin
    idx_lane_s4 <= idx_lane_s3;
    idx_start_s4 <= idx_start_s3;
    idx_fail_s4 <= idx_fail_s3;
    idx_spaced_s4 <= idx_start_s3 + idx_retry_s3;
    idx_distance_s4 <= idx_capture_s3 + idx_wait_s3;
    idx_reject_s4 <= idx_reject_s3;
    idx_backoff_s4 <= idx_backoff_s3;
    idx_settle_s4 <= idx_settle_s3;
    idx_span_s4 <= idx_span_s3;
  end

  // stage 5, anchor and max(c + R, x), compared modulo 2^32
  wire [S-1:0] idx_order_s4;

  assign idx_order_s4 = idx_fail_s4 - idx_spaced_s4;

  reg [TKD_LANE_W-1:0] idx_lane_s5;
  reg [S-1:0] idx_anchor_s5;
  reg [S-1:0] idx_latest_s5;
  reg [S-1:0] idx_reject_s5;
  reg [S-1:0] idx_backoff_s5;
  reg [S-1:0] idx_settle_s5;
  reg [S-1:0] idx_span_s5;

  always @(posedge clk) begin
    idx_lane_s5 <= idx_lane_s4;
    idx_anchor_s5 <= idx_start_s4 + idx_distance_s4;
    idx_latest_s5 <= idx_order_s4[S-1] ? idx_spaced_s4 : idx_fail_s4;
    idx_reject_s5 <= idx_reject_s4;
    idx_backoff_s5 <= idx_backoff_s4;
    idx_settle_s5 <= idx_settle_s4;
    idx_span_s5 <= idx_span_s4;
  end

  // stage 6, results per lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_anchor <= {L * S{1'b0}};
      idx_next <= {L * S{1'b0}};
      idx_acq_start <= {L * S{1'b0}};
      idx_span <= {L * S{1'b0}};
      idx_reject_gap <= {L * S{1'b0}};
    end else begin
      idx_anchor[idx_lane_s5*S+:S] <= idx_anchor_s5;
      idx_next[idx_lane_s5*S+:S] <= idx_latest_s5 + idx_backoff_s5;
      idx_acq_start[idx_lane_s5*S+:S] <= idx_anchor_s5 + idx_settle_s5;
      idx_span[idx_lane_s5*S+:S] <= idx_span_s5;
      idx_reject_gap[idx_lane_s5*S+:S] <= idx_reject_s5;
    end
  end

  wire idx_unused = ^{idx_settle_prod_s2[12:0], idx_backoff_s2[GAP_W-1:34], idx_backoff_s2[1:0], idx_prod_s2[17:0]};

endmodule
