module tkd_sch_lane_calc (
    clk,
    rst_n,
    bandwidth,
    recip_zero,
    recip_mant,
    recip_exp,
    idx_start,
    idx_fail_seq,
    idx_fails,
    idx_settle,
    idx_cyc_budget,
    idx_spacing,
    idx_cum_budget,
    idx_confirm,
    dcode,
    clen,
    weight,
    recip,
    ncode,
    cap_wr_seq,
    cap_backlog,
    anchor,
    anchor_word,
    burst_trigger,
    burst_open,
    burst_limit,
    reclass_guard,
    ovf_top,
    ovf_bnd_valid,
    ovf_bnd_index,
    tune_dcode,
    recip_value,
    idx_ready,
    anchor_written,
    restart_near,
    restart_late,
    burst_due,
    reclass_start,
    wr_top,
    ovf_beyond,
    ovf_end
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"
  `include "tkd_cap_defs.vh"

  localparam S = TKD_SEQ_W;
  localparam KEY_W = 1 + S + S + SCH_FAIL_W + SCH_SETTLE_W + SCH_CYC_BUDGET_W + SCH_SPACING_W + SCH_CUM_BUDGET_W
      + TKD_DCODE_W + TKD_CLEN_W + SCH_WEIGHT_W + SCH_RECIP_W + SCH_NCODE_W;

  input wire clk;
  input wire rst_n;
  input wire [SCH_BW_W-1:0] bandwidth;
  input wire recip_zero;
  input wire [15:0] recip_mant;
  input wire [5:0] recip_exp;
  input wire [S-1:0] idx_start;
  input wire [S-1:0] idx_fail_seq;
  input wire [SCH_FAIL_W-1:0] idx_fails;
  input wire [SCH_SETTLE_W-1:0] idx_settle;
  input wire [SCH_CYC_BUDGET_W-1:0] idx_cyc_budget;
  input wire [SCH_SPACING_W-1:0] idx_spacing;
  input wire [SCH_CUM_BUDGET_W-1:0] idx_cum_budget;
  input wire idx_confirm;
  input wire [TKD_DCODE_W-1:0] dcode;
  input wire [TKD_CLEN_W-1:0] clen;
  input wire [SCH_WEIGHT_W-1:0] weight;
  input wire [SCH_RECIP_W-1:0] recip;
  input wire [SCH_NCODE_W-1:0] ncode;
  input wire [S-1:0] cap_wr_seq;
  input wire [TKD_CAP_BACKLOG_W-1:0] cap_backlog;
  input wire [S-1:0] anchor;
  input wire [S-1:0] anchor_word;
  input wire [S-1:0] burst_trigger;
  input wire burst_open;
  input wire [S-1:0] burst_limit;
  input wire [S-1:0] reclass_guard;
  input wire [S-1:0] ovf_top;
  input wire ovf_bnd_valid;
  input wire [S-1:0] ovf_bnd_index;
  output reg [TKD_DCODE_W-1:0] tune_dcode;
  output reg [SCH_RECIP_W-1:0] recip_value;
  output wire idx_ready;
  output wire anchor_written;
  output wire restart_near;
  output wire restart_late;
  output wire burst_due;
  output wire [S-1:0] reclass_start;
  output wire [S-1:0] wr_top;
  output wire [S-1:0] ovf_beyond;
  output wire [S-1:0] ovf_end;

  // decimation from the occupied bandwidth
  always @(*) begin
    if (bandwidth <= 13'd8) tune_dcode = 3'd6;
    else if (bandwidth <= 13'd16) tune_dcode = 3'd5;
    else if (bandwidth <= 13'd32) tune_dcode = 3'd4;
    else if (bandwidth <= 13'd64) tune_dcode = 3'd3;
    else if (bandwidth <= 13'd128) tune_dcode = 3'd2;
    else if (bandwidth <= 13'd256) tune_dcode = 3'd1;
    else tune_dcode = 3'd0;
  end

  // 1/W in U1.15 from M and E
  wire [5:0] recip_right;

  assign recip_right = recip_exp - 6'd37;

  always @(*) begin
    if (recip_zero || (recip_exp < 6'd37)) recip_value = 16'hFFFF;
    else recip_value = recip_mant >> recip_right;
  end

  // idx operands change, results are used after a full sweep
  wire [KEY_W-1:0] idx_key;
  reg [KEY_W-1:0] idx_key_last;
  reg [4:0] idx_wait;

  assign idx_key = {idx_confirm, idx_start, idx_fail_seq, idx_fails, idx_settle, idx_cyc_budget, idx_spacing, idx_cum_budget,
                    dcode, clen, weight, recip, ncode};
  assign idx_ready = (idx_wait == 5'd0) && (idx_key == idx_key_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_key_last <= {KEY_W{1'b0}};
      idx_wait <= 5'd0;
    end else begin
      idx_key_last <= idx_key;
      if (idx_key != idx_key_last) idx_wait <= SCH_IDX_WAIT;
      else if (idx_wait != 5'd0) idx_wait <= idx_wait - 1'b1;
    end
  end

  // boundary and restart placement
  tkd_sch_place u_place (
      .cap_wr_seq(cap_wr_seq),
      .cap_backlog(cap_backlog),
      .anchor(anchor),
      .restart_at(idx_start),
      .burst_trigger(burst_trigger),
      .burst_enable(burst_open),
      .burst_limit(burst_limit),
      .reclass_guard(reclass_guard),
      .anchor_written(anchor_written),
      .restart_near(restart_near),
      .restart_late(restart_late),
      .burst_due(burst_due),
      .reclass_start(reclass_start)
  );

  // words of tkd_cap counted from the anchor, registered so that the overflow
  // pulse sees the value of the overflowing write
  wire [S-1:0] wr_from_anchor;
  reg [S-4:0] wr_words;

  assign wr_from_anchor = cap_wr_seq - anchor;
  assign wr_top = anchor_word + {wr_words, 3'b000};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_words <= {(S - 3) {1'b0}};
    end else begin
      wr_words <= wr_from_anchor[S-1:3];
    end
  end

  // end of the overflow burst, the pending boundary if it lies within the written words
  assign ovf_beyond = ovf_top - ovf_bnd_index;
  assign ovf_end = ovf_bnd_valid ? ovf_bnd_index : ovf_top;

  wire calc_unused = ^wr_from_anchor[2:0];

endmodule
