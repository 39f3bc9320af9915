module tkd_car_slicer (
    clk,
    in_cls,
    in_y,
    in_values,
    in_squares,
    out_label,
    out_point
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_car_defs.vh"

  localparam NODE_W = 1 + CAR_DIST_W + CAR_LABEL_W + 2 * CAR_VIDX_W;
  localparam STAGES = 9;

  input wire clk;
  input wire [TKD_CLS_W-1:0] in_cls;
  input wire [TKD_CPX_W-1:0] in_y;
  input wire [CAR_VALUES*TKD_SMP_W-1:0] in_values;
  input wire [CAR_VALUES*2*TKD_SMP_W-1:0] in_squares;
  output reg [TKD_SY_DEC_W-1:0] out_label;
  output reg [TKD_CPX_W-1:0] out_point;

  integer k;

  // values travel with the symbol up to the final selection
  reg [CAR_VALUES*TKD_SMP_W-1:0] slc_values[1:STAGES-1];
  reg [TKD_CLS_W-1:0] slc_cls[1:STAGES-1];

  always @(posedge clk) begin
    slc_values[1] <= in_values;
    slc_cls[1] <= in_cls;
    for (k = 2; k < STAGES; k = k + 1) begin
      slc_values[k] <= slc_values[k-1];
      slc_cls[k] <= slc_cls[k-1];
    end
  end

  // products with every coordinate value, slot tables
  wire [CAR_SLOTS*CAR_VIDX_W-1:0] rom_index_re;
  wire [CAR_SLOTS*CAR_VIDX_W-1:0] rom_index_im;
  wire [CAR_SLOTS*CAR_LABEL_W-1:0] rom_label;
  wire [CAR_SLOTS-1:0] rom_used;

  tkd_car_point_rom u_point_rom (
      .cls(in_cls),
      .index_re(rom_index_re),
      .index_im(rom_index_im),
      .label(rom_label),
      .used(rom_used)
  );

  reg signed [2*TKD_SMP_W-1:0] slc_prod_re_s1[0:CAR_VALUES-1];
  reg signed [2*TKD_SMP_W-1:0] slc_prod_im_s1[0:CAR_VALUES-1];
  reg [2*TKD_SMP_W-1:0] slc_square_s1[0:CAR_VALUES-1];
  reg [CAR_SLOTS*CAR_VIDX_W-1:0] slc_index_re_s1;
  reg [CAR_SLOTS*CAR_VIDX_W-1:0] slc_index_im_s1;
  reg [CAR_SLOTS*CAR_LABEL_W-1:0] slc_label_s1;
  reg [CAR_SLOTS-1:0] slc_used_s1;

  always @(posedge clk) begin
    for (k = 0; k < CAR_VALUES; k = k + 1) begin
      slc_prod_re_s1[k] <= $signed(in_y[TKD_SMP_W-1:0]) * $signed(in_values[TKD_SMP_W*k+:TKD_SMP_W]);
      slc_prod_im_s1[k] <= $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]) * $signed(in_values[TKD_SMP_W*k+:TKD_SMP_W]);
      slc_square_s1[k] <= in_squares[2*TKD_SMP_W*k+:2*TKD_SMP_W];
    end
    slc_index_re_s1 <= rom_index_re;
    slc_index_im_s1 <= rom_index_im;
    slc_label_s1 <= rom_label;
    slc_used_s1 <= rom_used;
  end

  // energy and correlation per slot
  reg signed [2*TKD_SMP_W:0] slc_corr_s2[0:CAR_SLOTS-1];
  reg [2*TKD_SMP_W:0] slc_energy_s2[0:CAR_SLOTS-1];
  reg [CAR_SLOTS*CAR_VIDX_W-1:0] slc_index_re_s2;
  reg [CAR_SLOTS*CAR_VIDX_W-1:0] slc_index_im_s2;
  reg [CAR_SLOTS*CAR_LABEL_W-1:0] slc_label_s2;
  reg [CAR_SLOTS-1:0] slc_used_s2;
  reg [CAR_VIDX_W-1:0] slot_re[0:CAR_SLOTS-1];
  reg [CAR_VIDX_W-1:0] slot_im[0:CAR_SLOTS-1];

  always @(*) begin
    for (k = 0; k < CAR_SLOTS; k = k + 1) begin
      slot_re[k] = slc_index_re_s1[CAR_VIDX_W*k+:CAR_VIDX_W];
      slot_im[k] = slc_index_im_s1[CAR_VIDX_W*k+:CAR_VIDX_W];
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < CAR_SLOTS; k = k + 1) begin
      slc_corr_s2[k] <= {slc_prod_re_s1[slot_re[k]][2*TKD_SMP_W-1], slc_prod_re_s1[slot_re[k]]}
                      + {slc_prod_im_s1[slot_im[k]][2*TKD_SMP_W-1], slc_prod_im_s1[slot_im[k]]};
      slc_energy_s2[k] <= {1'b0, slc_square_s1[slot_re[k]]} + {1'b0, slc_square_s1[slot_im[k]]};
    end
    slc_index_re_s2 <= slc_index_re_s1;
    slc_index_im_s2 <= slc_index_im_s1;
    slc_label_s2 <= slc_label_s1;
    slc_used_s2 <= slc_used_s1;
  end

  // distances as tree leaves
  reg [NODE_W-1:0] slc_leaf_s3[0:CAR_SLOTS-1];
  reg signed [CAR_DIST_W-1:0] distance[0:CAR_SLOTS-1];

  always @(*) begin
    for (k = 0; k < CAR_SLOTS; k = k + 1) begin
      distance[k] = $signed({2'b00, slc_energy_s2[k]})
                  - $signed({slc_corr_s2[k][2*TKD_SMP_W], slc_corr_s2[k], 1'b0});
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < CAR_SLOTS; k = k + 1) begin
      slc_leaf_s3[k] <= {slc_used_s2[k], distance[k],
                         slc_label_s2[CAR_LABEL_W*k+:CAR_LABEL_W],
                         slc_index_re_s2[CAR_VIDX_W*k+:CAR_VIDX_W],
                         slc_index_im_s2[CAR_VIDX_W*k+:CAR_VIDX_W]};
    end
  end

  // least distance, ties to the lower label
  function [NODE_W-1:0] pick;
    input [NODE_W-1:0] left;
    input [NODE_W-1:0] right;
    reg left_used;
    reg right_used;
    reg signed [CAR_DIST_W-1:0] left_dist;
    reg signed [CAR_DIST_W-1:0] right_dist;
    reg [CAR_LABEL_W-1:0] left_label;
    reg [CAR_LABEL_W-1:0] right_label;
    begin
      left_used = left[NODE_W-1];
      right_used = right[NODE_W-1];
      left_dist = left[NODE_W-2-:CAR_DIST_W];
      right_dist = right[NODE_W-2-:CAR_DIST_W];
      left_label = left[2*CAR_VIDX_W+:CAR_LABEL_W];
      right_label = right[2*CAR_VIDX_W+:CAR_LABEL_W];
      if (!left_used) begin
        pick = right;
      end else if (!right_used) begin
        pick = left;
      end else if (right_dist < left_dist || (right_dist == left_dist && right_label < left_label)) begin
        pick = right;
      end else begin
        pick = left;
      end
    end
  endfunction

  reg [NODE_W-1:0] slc_tree_s4[0:15];
  reg [NODE_W-1:0] slc_tree_s5[0:7];
  reg [NODE_W-1:0] slc_tree_s6[0:3];
  reg [NODE_W-1:0] slc_tree_s7[0:1];
  reg [NODE_W-1:0] slc_tree_s8;
  reg [NODE_W-1:0] slc_axis_s7[0:1];
  reg [NODE_W-1:0] slc_axis_s8[0:1];

  always @(posedge clk) begin
    for (k = 0; k < 16; k = k + 1) begin
      slc_tree_s4[k] <= pick(slc_leaf_s3[2*k], slc_leaf_s3[2*k+1]);
    end
    for (k = 0; k < 8; k = k + 1) begin
      slc_tree_s5[k] <= pick(slc_tree_s4[2*k], slc_tree_s4[2*k+1]);
    end
    for (k = 0; k < 4; k = k + 1) begin
      slc_tree_s6[k] <= pick(slc_tree_s5[2*k], slc_tree_s5[2*k+1]);
    end
    for (k = 0; k < 2; k = k + 1) begin
      slc_tree_s7[k] <= pick(slc_tree_s6[2*k], slc_tree_s6[2*k+1]);
      slc_axis_s7[k] <= slc_tree_s6[k];
    end
    slc_tree_s8 <= pick(slc_tree_s7[0], slc_tree_s7[1]);
    slc_axis_s8[0] <= slc_axis_s7[0];
    slc_axis_s8[1] <= slc_axis_s7[1];
  end

  wire slicer_unused = ^slc_tree_s8[NODE_W-1:2*CAR_VIDX_W+CAR_LABEL_W];

  // label and point
  // 64QAM takes its I level from slots 0-7 and its Q level from slots 8-15.
  reg [CAR_VIDX_W-1:0] final_re;
  reg [CAR_VIDX_W-1:0] final_im;
  reg [CAR_LABEL_W-1:0] final_label;

  always @(*) begin
    if (slc_cls[STAGES-1] == TKD_CLS_64QAM) begin
      final_re = slc_axis_s8[0][CAR_VIDX_W+:CAR_VIDX_W];
      final_im = slc_axis_s8[1][0+:CAR_VIDX_W];
      final_label = {slc_axis_s8[0][2*CAR_VIDX_W+:3], slc_axis_s8[1][2*CAR_VIDX_W+:3]};
    end else begin
      final_re = slc_tree_s8[CAR_VIDX_W+:CAR_VIDX_W];
      final_im = slc_tree_s8[0+:CAR_VIDX_W];
      final_label = slc_tree_s8[2*CAR_VIDX_W+:CAR_LABEL_W];
    end
  end

  always @(posedge clk) begin
    out_label <= final_label;
    out_point <= {slc_values[STAGES-1][TKD_SMP_W*final_im+:TKD_SMP_W],
                  slc_values[STAGES-1][TKD_SMP_W*final_re+:TKD_SMP_W]};
  end

endmodule
