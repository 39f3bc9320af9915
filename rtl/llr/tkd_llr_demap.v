module tkd_llr_demap (
    clk,
    rst_n,
    in_valid,
    in_side,
    in_cls,
    in_re,
    in_im,
    in_label,
    in_r1,
    in_r2,
    in_r3,
    q_valid,
    q_side,
    q_value,
    q_square,
    err_valid,
    err_side,
    err_value,
    err_near,
    ahead_valid,
    ahead_side,
    out_valid,
    out_side,
    out_d16
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_llr_defs.vh"

  parameter SIDE_W = 8;

  localparam STAGES = 15;
  localparam TREE_LEVELS = 5;
  localparam TREES = 2 * LLR_BITS_MAX;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [SIDE_W-1:0] in_side;
  input wire [TKD_CLS_W-1:0] in_cls;
  input wire [TKD_SY_DATA_W-1:0] in_re;
  input wire [TKD_SY_DATA_W-1:0] in_im;
  input wire [TKD_SY_DEC_W-1:0] in_label;
  input wire [LLR_RADIUS_W-1:0] in_r1;
  input wire [LLR_RADIUS_W-1:0] in_r2;
  input wire [LLR_RADIUS_W-1:0] in_r3;
  output wire q_valid;
  output wire [SIDE_W-1:0] q_side;
  output wire [LLR_Q_W-1:0] q_value;
  output wire [2*LLR_Q_W-1:0] q_square;
  output wire err_valid;
  output wire [SIDE_W-1:0] err_side;
  output wire [LLR_MON_ERR_W-1:0] err_value;
  output wire err_near;
  output wire ahead_valid;
  output wire [SIDE_W-1:0] ahead_side;
  output wire out_valid;
  output wire [SIDE_W-1:0] out_side;
  output wire [LLR_BITS_MAX*LLR_D16_W-1:0] out_d16;

  integer k;
  integer slot;
  integer tree;

  // valid and side data along the stages
  reg [STAGES:1] demap_valid;
  reg [SIDE_W-1:0] demap_side[1:STAGES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_valid <= {STAGES{1'b0}};
    end else begin
      demap_valid <= {demap_valid[STAGES-1:1], in_valid};
    end
  end

  always @(posedge clk) begin
    demap_side[1] <= in_side;
    for (k = 2; k <= STAGES; k = k + 1) begin
      demap_side[k] <= demap_side[k-1];
    end
  end

  // s1: symbol power
  reg [TKD_CLS_W-1:0] demap_cls_s1;
  reg signed [TKD_SY_DATA_W-1:0] demap_re_s1;
  reg signed [TKD_SY_DATA_W-1:0] demap_im_s1;
  reg [TKD_SY_DEC_W-1:0] demap_label_s1;
  reg [2*TKD_SY_DATA_W-1:0] demap_re2_s1;
  reg [2*TKD_SY_DATA_W-1:0] demap_im2_s1;

  always @(posedge clk) begin
    demap_cls_s1 <= in_cls;
    demap_re_s1 <= in_re;
    demap_im_s1 <= in_im;
    demap_label_s1 <= in_label;
    demap_re2_s1 <= $signed(in_re) * $signed(in_re);
    demap_im2_s1 <= $signed(in_im) * $signed(in_im);
  end

  // s2: coordinate values of the class
  wire [LLR_VALUES*TKD_SY_DATA_W-1:0] demap_values_s2;

  tkd_point_values #(
      .VALUES  (LLR_VALUES),
      .RADIUS_W(LLR_RADIUS_W),
      .VALUE_W (TKD_SY_DATA_W)
  ) u_values (
      .clk   (clk),
      .cls   (in_cls),
      .r1    (in_r1),
      .r2    (in_r2),
      .r3    (in_r3),
      .values(demap_values_s2)
  );

  reg signed [TKD_SY_DATA_W-1:0] demap_value_s2[0:LLR_VALUES-1];

  always @(*) begin
    for (k = 0; k < LLR_VALUES; k = k + 1) begin
      demap_value_s2[k] = demap_values_s2[TKD_SY_DATA_W*k+:TKD_SY_DATA_W];
    end
  end

  reg signed [TKD_SY_DATA_W-1:0] demap_re_s2;
  reg signed [TKD_SY_DATA_W-1:0] demap_im_s2;
  reg [TKD_CLS_W-1:0] demap_cls_s2;
  reg [LLR_VIDX_W-1:0] demap_dec_re_s2;
  reg [LLR_VIDX_W-1:0] demap_dec_im_s2;
  reg [LLR_Q_W-1:0] demap_q_s2;
  reg [2*TKD_SY_DATA_W:0] demap_power;
  reg [2*TKD_SY_DATA_W+2:0] demap_err_sum;
  wire demap_unused = ^{demap_power[13:0], demap_err_sum[13:0]};

  always @(*) begin
    demap_power = {1'b0, demap_re2_s1} + {1'b0, demap_im2_s1} + (1 << 13);
  end

  wire [LLR_VIDX_W-1:0] demap_dec_re;
  wire [LLR_VIDX_W-1:0] demap_dec_im;

  tkd_llr_decision_rom u_decision_rom (
      .cls(demap_cls_s1),
      .label(demap_label_s1),
      .index_re(demap_dec_re),
      .index_im(demap_dec_im)
  );

  always @(posedge clk) begin
    demap_re_s2 <= demap_re_s1;
    demap_im_s2 <= demap_im_s1;
    demap_cls_s2 <= demap_cls_s1;
    demap_dec_re_s2 <= demap_dec_re;
    demap_dec_im_s2 <= demap_dec_im;
    demap_q_s2 <= (|demap_power[2*TKD_SY_DATA_W:30]) ? {LLR_Q_W{1'b1}} : demap_power[29:14];
  end

  // s3: products with the two bytes of every value, decision error
  localparam PART_HIGH_W = TKD_SY_DATA_W + LLR_VALUE_BYTE;
  localparam PART_LOW_W = PART_HIGH_W + 1;

  reg signed [PART_HIGH_W-1:0] demap_pre_high_s3[0:LLR_VALUES-1];
  reg signed [PART_LOW_W-1:0] demap_pre_low_s3[0:LLR_VALUES-1];
  reg signed [PART_HIGH_W-1:0] demap_pim_high_s3[0:LLR_VALUES-1];
  reg signed [PART_LOW_W-1:0] demap_pim_low_s3[0:LLR_VALUES-1];
  reg signed [PART_HIGH_W-1:0] demap_sq_high_s3[0:LLR_VALUES-1];
  reg signed [PART_LOW_W-1:0] demap_sq_low_s3[0:LLR_VALUES-1];
  reg signed [LLR_VALUE_BYTE-1:0] demap_value_high[0:LLR_VALUES-1];
  reg signed [LLR_VALUE_BYTE:0] demap_value_low[0:LLR_VALUES-1];
  reg [TKD_CLS_W-1:0] demap_cls_s3;
  reg signed [TKD_SY_DATA_W:0] demap_dre_s3;
  reg signed [TKD_SY_DATA_W:0] demap_dim_s3;
  reg [LLR_Q_W-1:0] demap_q_s3;
  reg [2*LLR_Q_W-1:0] demap_q2_s3;
  reg [LLR_VIDX_W-1:0] demap_dec_re_s3;
  reg [LLR_VIDX_W-1:0] demap_dec_im_s3;

  always @(*) begin
    for (k = 0; k < LLR_VALUES; k = k + 1) begin
      demap_value_high[k] = demap_value_s2[k][TKD_SY_DATA_W-1:LLR_VALUE_BYTE];
      demap_value_low[k]  = {1'b0, demap_value_s2[k][LLR_VALUE_BYTE-1:0]};
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LLR_VALUES; k = k + 1) begin
      demap_pre_high_s3[k] <= demap_re_s2 * demap_value_high[k];
      demap_pre_low_s3[k]  <= demap_re_s2 * demap_value_low[k];
      demap_pim_high_s3[k] <= demap_im_s2 * demap_value_high[k];
      demap_pim_low_s3[k]  <= demap_im_s2 * demap_value_low[k];
      demap_sq_high_s3[k]  <= demap_value_s2[k] * demap_value_high[k];
      demap_sq_low_s3[k]   <= demap_value_s2[k] * demap_value_low[k];
    end
    demap_cls_s3 <= demap_cls_s2;
    demap_dre_s3 <= demap_re_s2 - demap_value_s2[demap_dec_re_s2];
    demap_dim_s3 <= demap_im_s2 - demap_value_s2[demap_dec_im_s2];
    demap_q_s3 <= demap_q_s2;
    demap_q2_s3 <= demap_q_s2 * demap_q_s2;
    demap_dec_re_s3 <= demap_dec_re_s2;
    demap_dec_im_s3 <= demap_dec_im_s2;
  end

  assign q_valid  = demap_valid[3];
  assign q_side   = demap_side[3];
  assign q_value  = demap_q_s3;
  assign q_square = demap_q2_s3;

  // s4: whole products, those of every slot, and the error magnitudes
  wire [  LLR_SLOTS*LLR_VIDX_W-1:0] demap_index_re;
  wire [  LLR_SLOTS*LLR_VIDX_W-1:0] demap_index_im;
  wire [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_set;
  wire [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_clear;

  tkd_llr_point_rom u_point_rom (
      .cls(demap_cls_s3),
      .index_re(demap_index_re),
      .index_im(demap_index_im),
      .mask_set(demap_mask_set),
      .mask_clear(demap_mask_clear)
  );

  reg signed [LLR_PROD_W-1:0] demap_sq_re_s4[0:LLR_SLOTS-1];
  reg signed [LLR_PROD_W-1:0] demap_sq_im_s4[0:LLR_SLOTS-1];
  reg signed [LLR_PROD_W-1:0] demap_pre_s4[0:LLR_SLOTS-1];
  reg signed [LLR_PROD_W-1:0] demap_pim_s4[0:LLR_SLOTS-1];
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_set_s4;
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_clear_s4;
  reg [TKD_SY_DATA_W-1:0] demap_dre_abs_s4;
  reg [TKD_SY_DATA_W-1:0] demap_dim_abs_s4;
  reg signed [LLR_PROD_W-1:0] demap_dot_re_s4;
  reg signed [LLR_PROD_W-1:0] demap_dot_im_s4;
  reg signed [LLR_PROD_W-1:0] demap_cross_re_s4;
  reg signed [LLR_PROD_W-1:0] demap_cross_im_s4;

  reg signed [LLR_PROD_W-1:0] demap_pre_s3[0:LLR_VALUES-1];
  reg signed [LLR_PROD_W-1:0] demap_pim_s3[0:LLR_VALUES-1];
  reg signed [LLR_PROD_W-1:0] demap_sq_s3[0:LLR_VALUES-1];

  function automatic signed [LLR_PROD_W-1:0] whole;
    input signed [PART_HIGH_W-1:0] high;
    input signed [PART_LOW_W-1:0] low;
    begin
      whole = $signed({high, {LLR_VALUE_BYTE{1'b0}}}) +
          $signed({{LLR_PROD_W - PART_LOW_W{low[PART_LOW_W-1]}}, low});
    end
  endfunction

  always @(*) begin
    for (k = 0; k < LLR_VALUES; k = k + 1) begin
      demap_pre_s3[k] = whole(demap_pre_high_s3[k], demap_pre_low_s3[k]);
      demap_pim_s3[k] = whole(demap_pim_high_s3[k], demap_pim_low_s3[k]);
      demap_sq_s3[k]  = whole(demap_sq_high_s3[k], demap_sq_low_s3[k]);
    end
  end

  // the differences lie within +-65535, so their magnitudes square in a 16 x 16 multiply
  always @(posedge clk) begin
    for (slot = 0; slot < LLR_SLOTS; slot = slot + 1) begin
      demap_sq_re_s4[slot] <= demap_sq_s3[demap_index_re[slot*LLR_VIDX_W+:LLR_VIDX_W]];
      demap_sq_im_s4[slot] <= demap_sq_s3[demap_index_im[slot*LLR_VIDX_W+:LLR_VIDX_W]];
      demap_pre_s4[slot]   <= demap_pre_s3[demap_index_re[slot*LLR_VIDX_W+:LLR_VIDX_W]];
      demap_pim_s4[slot]   <= demap_pim_s3[demap_index_im[slot*LLR_VIDX_W+:LLR_VIDX_W]];
    end
    demap_mask_set_s4 <= demap_mask_set;
    demap_mask_clear_s4 <= demap_mask_clear;
    demap_dre_abs_s4    <= demap_dre_s3[TKD_SY_DATA_W] ? -demap_dre_s3[TKD_SY_DATA_W-1:0]
        : demap_dre_s3[TKD_SY_DATA_W-1:0];
    demap_dim_abs_s4    <= demap_dim_s3[TKD_SY_DATA_W] ? -demap_dim_s3[TKD_SY_DATA_W-1:0]
        : demap_dim_s3[TKD_SY_DATA_W-1:0];
    demap_dot_re_s4 <= demap_pre_s3[demap_dec_re_s3];
    demap_dot_im_s4 <= demap_pim_s3[demap_dec_im_s3];
    demap_cross_re_s4 <= demap_pim_s3[demap_dec_re_s3];
    demap_cross_im_s4 <= demap_pre_s3[demap_dec_im_s3];
  end

  // s5: energy and correlation of every slot, squared errors
  reg signed [LLR_PROD_W:0] demap_energy_s5[0:LLR_SLOTS-1];
  reg signed [LLR_PROD_W:0] demap_corr_s5[0:LLR_SLOTS-1];
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_set_s5;
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_clear_s5;
  reg [2*TKD_SY_DATA_W-1:0] demap_dre2_s5;
  reg [2*TKD_SY_DATA_W-1:0] demap_dim2_s5;
  reg signed [LLR_PROD_W:0] demap_dot_s5;
  reg signed [LLR_PROD_W:0] demap_cross_s5;

  always @(posedge clk) begin
    for (slot = 0; slot < LLR_SLOTS; slot = slot + 1) begin
      demap_energy_s5[slot] <= demap_sq_re_s4[slot] + demap_sq_im_s4[slot];
      demap_corr_s5[slot]   <= demap_pre_s4[slot] + demap_pim_s4[slot];
    end
    demap_mask_set_s5   <= demap_mask_set_s4;
    demap_mask_clear_s5 <= demap_mask_clear_s4;
    demap_dre2_s5       <= demap_dre_abs_s4 * demap_dre_abs_s4;
    demap_dim2_s5       <= demap_dim_abs_s4 * demap_dim_abs_s4;
    demap_dot_s5        <= demap_dot_re_s4 + demap_dot_im_s4;
    demap_cross_s5      <= demap_cross_re_s4 - demap_cross_im_s4;
  end

  // s6: low part of the distances
  localparam DIST_LO_W = 18;
  localparam DIST_HI_W = LLR_DIST_W - DIST_LO_W;
  localparam DELTA_HI_W = LLR_DELTA_W - DIST_LO_W;
  localparam [DIST_LO_W-1:0] DIST_MAX_LO = {DIST_LO_W{1'b1}};
  localparam [DIST_HI_W-1:0] DIST_MAX_HI = {1'b0, {DIST_HI_W - 1{1'b1}}};

  reg [DIST_LO_W-1:0] demap_dist_lo_s6[0:LLR_SLOTS-1];
  reg demap_borrow_s6[0:LLR_SLOTS-1];
  reg signed [DIST_HI_W-1:0] demap_energy_hi_s6[0:LLR_SLOTS-1];
  reg signed [DIST_HI_W-1:0] demap_corr_hi_s6[0:LLR_SLOTS-1];
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_set_s6;
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_clear_s6;
  reg [LLR_MON_ERR_W-1:0] demap_err_s6;
  reg demap_near_s6;
  reg signed [LLR_PROD_W+3:0] demap_near_above;
  reg signed [LLR_PROD_W+3:0] demap_near_below;
  reg [DIST_LO_W:0] demap_dist_lo[0:LLR_SLOTS-1];
  reg signed [LLR_DIST_W-1:0] demap_energy_wide[0:LLR_SLOTS-1];
  reg signed [LLR_DIST_W-1:0] demap_corr_twice[0:LLR_SLOTS-1];

  // D = energy - 2 corr is 35 bits wide, so it is subtracted in two halves split at bit 18
  always @(*) begin
    demap_err_sum = {3'b000, demap_dre2_s5} + {3'b000, demap_dim2_s5} + (1 << 13);
    demap_near_above = {demap_cross_s5, 3'b000} - {{3{demap_dot_s5[LLR_PROD_W]}}, demap_dot_s5};
    demap_near_below = {demap_cross_s5, 3'b000} + {{3{demap_dot_s5[LLR_PROD_W]}}, demap_dot_s5};
    for (slot = 0; slot < LLR_SLOTS; slot = slot + 1) begin
      demap_energy_wide[slot] = {{2{demap_energy_s5[slot][LLR_PROD_W]}}, demap_energy_s5[slot]};
      demap_corr_twice[slot] = {demap_corr_s5[slot][LLR_PROD_W], demap_corr_s5[slot], 1'b0};
      demap_dist_lo[slot] = {1'b0, demap_energy_wide[slot][DIST_LO_W-1:0]}
          - {1'b0, demap_corr_twice[slot][DIST_LO_W-1:0]};
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < LLR_SLOTS; slot = slot + 1) begin
      demap_dist_lo_s6[slot] <= demap_dist_lo[slot][DIST_LO_W-1:0];
      demap_borrow_s6[slot] <= demap_dist_lo[slot][DIST_LO_W];
      demap_energy_hi_s6[slot] <= demap_energy_wide[slot][LLR_DIST_W-1:DIST_LO_W];
      demap_corr_hi_s6[slot] <= demap_corr_twice[slot][LLR_DIST_W-1:DIST_LO_W];
    end
    demap_mask_set_s6 <= demap_mask_set_s5;
    demap_mask_clear_s6 <= demap_mask_clear_s5;
    demap_err_s6 <= demap_err_sum[14+:LLR_MON_ERR_W];
    demap_near_s6       <= demap_near_above[LLR_PROD_W+3] && !demap_near_below[LLR_PROD_W+3]
        && (|demap_near_below);
  end

  assign err_valid = demap_valid[6];
  assign err_side  = demap_side[6];
  assign err_value = demap_err_s6;
  assign err_near  = demap_near_s6;

  // s7: high part of the distances
  reg [DIST_LO_W-1:0] demap_dist_lo_s7[0:LLR_SLOTS-1];
  reg signed [DIST_HI_W-1:0] demap_dist_hi_s7[0:LLR_SLOTS-1];
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_set_s7;
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_clear_s7;

  always @(posedge clk) begin
    for (slot = 0; slot < LLR_SLOTS; slot = slot + 1) begin
      demap_dist_lo_s7[slot] <= demap_dist_lo_s6[slot];
      demap_dist_hi_s7[slot] <= demap_energy_hi_s6[slot] - demap_corr_hi_s6[slot] - $signed(
          {{DIST_HI_W - 1{1'b0}}, demap_borrow_s6[slot]}
      );
    end
    demap_mask_set_s7   <= demap_mask_set_s6;
    demap_mask_clear_s7 <= demap_mask_clear_s6;
  end

  // s8: distances again, and the halves of the first compares
  reg [DIST_LO_W-1:0] demap_dist_lo_s8[0:LLR_SLOTS-1];
  reg signed [DIST_HI_W-1:0] demap_dist_hi_s8[0:LLR_SLOTS-1];
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_set_s8;
  reg [LLR_BITS_MAX*LLR_SLOTS-1:0] demap_mask_clear_s8;

  always @(posedge clk) begin
    for (slot = 0; slot < LLR_SLOTS; slot = slot + 1) begin
      demap_dist_lo_s8[slot] <= demap_dist_lo_s7[slot];
      demap_dist_hi_s8[slot] <= demap_dist_hi_s7[slot];
    end
    demap_mask_set_s8   <= demap_mask_set_s7;
    demap_mask_clear_s8 <= demap_mask_clear_s7;
  end

  // s8 to s13: minimum per bit and polarity, tree t = 2 bit + set. A stage compares
  // the high and low halves of a level's pairs apart, and the next stage joins the
  // two results, selects, and compares the halves of the level above.
  reg [DIST_LO_W-1:0] demap_leaf_lo[0:TREES-1][0:LLR_SLOTS-1];
  reg signed [DIST_HI_W-1:0] demap_leaf_hi[0:TREES-1][0:LLR_SLOTS-1];
  reg [DIST_LO_W-1:0] demap_pick_lo[0:TREES-1][1:TREE_LEVELS][0:LLR_SLOTS/2-1];
  reg signed [DIST_HI_W-1:0] demap_pick_hi[0:TREES-1][1:TREE_LEVELS][0:LLR_SLOTS/2-1];
  reg [DIST_LO_W-1:0] demap_node_lo[0:TREES-1][1:TREE_LEVELS-1][0:LLR_SLOTS/2-1];
  reg signed [DIST_HI_W-1:0] demap_node_hi[0:TREES-1][1:TREE_LEVELS-1][0:LLR_SLOTS/2-1];
  reg demap_lo_less[0:TREES-1][1:TREE_LEVELS][0:LLR_SLOTS/2-1];
  reg demap_hi_less[0:TREES-1][1:TREE_LEVELS][0:LLR_SLOTS/2-1];
  reg demap_hi_equal[0:TREES-1][1:TREE_LEVELS][0:LLR_SLOTS/2-1];
  reg demap_member;
  reg demap_take_odd;
  integer level;
  integer node;

  // leaves from the s7 distances for the first compares, picks from the s8 copies
  always @(*) begin
    for (tree = 0; tree < TREES; tree = tree + 1) begin
      for (slot = 0; slot < LLR_SLOTS; slot = slot + 1) begin
        demap_member = (tree % 2 == 1) ? demap_mask_set_s7[(tree/2)*LLR_SLOTS+slot]
            : demap_mask_clear_s7[(tree/2)*LLR_SLOTS+slot];
        demap_leaf_lo[tree][slot] = demap_member ? demap_dist_lo_s7[slot] : DIST_MAX_LO;
        demap_leaf_hi[tree][slot] = demap_member ? demap_dist_hi_s7[slot] : DIST_MAX_HI;
      end
      for (node = 0; node < LLR_SLOTS / 2; node = node + 1) begin
        demap_take_odd = demap_hi_less[tree][1][node]
            || (demap_hi_equal[tree][1][node] && demap_lo_less[tree][1][node]);
        demap_member = (tree % 2 == 1)
            ? demap_mask_set_s8[(tree/2)*LLR_SLOTS+2*node+demap_take_odd]
            : demap_mask_clear_s8[(tree/2)*LLR_SLOTS+2*node+demap_take_odd];
        demap_pick_lo[tree][1][node] = demap_member
            ? demap_dist_lo_s8[2*node+demap_take_odd] : DIST_MAX_LO;
        demap_pick_hi[tree][1][node] = demap_member
            ? demap_dist_hi_s8[2*node+demap_take_odd] : DIST_MAX_HI;
      end
      for (level = 2; level <= TREE_LEVELS; level = level + 1) begin
        for (node = 0; node < (LLR_SLOTS >> level); node = node + 1) begin
          demap_take_odd = demap_hi_less[tree][level][node]
              || (demap_hi_equal[tree][level][node] && demap_lo_less[tree][level][node]);
          demap_pick_lo[tree][level][node] = demap_take_odd
              ? demap_node_lo[tree][level-1][2*node+1] : demap_node_lo[tree][level-1][2*node];
          demap_pick_hi[tree][level][node] = demap_take_odd
              ? demap_node_hi[tree][level-1][2*node+1] : demap_node_hi[tree][level-1][2*node];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (tree = 0; tree < TREES; tree = tree + 1) begin
      for (node = 0; node < LLR_SLOTS / 2; node = node + 1) begin
        demap_lo_less[tree][1][node] <= demap_leaf_lo[tree][2*node+1] < demap_leaf_lo[tree][2*node];
        demap_hi_less[tree][1][node] <= demap_leaf_hi[tree][2*node+1] < demap_leaf_hi[tree][2*node];
        demap_hi_equal[tree][1][node] <= demap_leaf_hi[tree][2*node+1] == demap_leaf_hi[tree][2*node];
      end
      for (level = 1; level < TREE_LEVELS; level = level + 1) begin
        for (node = 0; node < (LLR_SLOTS >> level); node = node + 1) begin
          demap_node_lo[tree][level][node] <= demap_pick_lo[tree][level][node];
          demap_node_hi[tree][level][node] <= demap_pick_hi[tree][level][node];
        end
        for (node = 0; node < (LLR_SLOTS >> (level + 1)); node = node + 1) begin
          demap_lo_less[tree][level+1][node] <=
              demap_pick_lo[tree][level][2*node+1] < demap_pick_lo[tree][level][2*node];
          demap_hi_less[tree][level+1][node] <=
              demap_pick_hi[tree][level][2*node+1] < demap_pick_hi[tree][level][2*node];
          demap_hi_equal[tree][level+1][node] <=
              demap_pick_hi[tree][level][2*node+1] == demap_pick_hi[tree][level][2*node];
        end
      end
    end
  end

  // s13: low half of the bit metric, the two minima taken from the last picks
  reg [DIST_LO_W-1:0] demap_delta_lo_s13[0:LLR_BITS_MAX-1];
  reg demap_borrow_s13[0:LLR_BITS_MAX-1];
  reg signed [DIST_HI_W-1:0] demap_set_hi_s13[0:LLR_BITS_MAX-1];
  reg signed [DIST_HI_W-1:0] demap_clear_hi_s13[0:LLR_BITS_MAX-1];
  reg [DIST_LO_W:0] demap_delta_lo[0:LLR_BITS_MAX-1];
  reg [DELTA_HI_W-1:0] demap_delta_hi[0:LLR_BITS_MAX-1];

  always @(*) begin
    for (k = 0; k < LLR_BITS_MAX; k = k + 1) begin
      demap_delta_lo[k] = {1'b0, demap_pick_lo[2*k+1][TREE_LEVELS][0]}
          - {1'b0, demap_pick_lo[2*k][TREE_LEVELS][0]};
      demap_delta_hi[k] = {demap_set_hi_s13[k][DIST_HI_W-1], demap_set_hi_s13[k]}
          - {demap_clear_hi_s13[k][DIST_HI_W-1], demap_clear_hi_s13[k]}
          - {{DELTA_HI_W - 1{1'b0}}, demap_borrow_s13[k]};
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LLR_BITS_MAX; k = k + 1) begin
      demap_delta_lo_s13[k] <= demap_delta_lo[k][DIST_LO_W-1:0];
      demap_borrow_s13[k]   <= demap_delta_lo[k][DIST_LO_W];
      demap_set_hi_s13[k]   <= demap_pick_hi[2*k+1][TREE_LEVELS][0];
      demap_clear_hi_s13[k] <= demap_pick_hi[2*k][TREE_LEVELS][0];
    end
  end

  // s14: high half of the bit metric
  reg signed [LLR_DELTA_W-1:0] demap_delta_s14[0:LLR_BITS_MAX-1];

  always @(posedge clk) begin
    for (k = 0; k < LLR_BITS_MAX; k = k + 1) begin
      demap_delta_s14[k] <= {demap_delta_hi[k], demap_delta_lo_s13[k]};
    end
  end

  // s15: round to q4.12 and saturate
  reg [LLR_BITS_MAX*LLR_D16_W-1:0] demap_d16_s15;
  reg [LLR_BITS_MAX*LLR_D16_W-1:0] demap_d16;
  reg signed [LLR_DELTA_W-1:0] demap_rounded;

  always @(*) begin
    for (k = 0; k < LLR_BITS_MAX; k = k + 1) begin
      demap_rounded = (demap_delta_s14[k] + (1 << 15)) >>> 16;
      if (demap_rounded > 32767) begin
        demap_d16[k*LLR_D16_W+:LLR_D16_W] = 16'h7fff;
      end else if (demap_rounded < -32768) begin
        demap_d16[k*LLR_D16_W+:LLR_D16_W] = 16'h8000;
      end else begin
        demap_d16[k*LLR_D16_W+:LLR_D16_W] = demap_rounded[LLR_D16_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    demap_d16_s15 <= demap_d16;
  end

  assign ahead_valid = demap_valid[STAGES-1];
  assign ahead_side = demap_side[STAGES-1];
  assign out_valid = demap_valid[STAGES];
  assign out_side = demap_side[STAGES];
  assign out_d16 = demap_d16_s15;

endmodule
