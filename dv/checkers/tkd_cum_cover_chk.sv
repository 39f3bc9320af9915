module tkd_cum_cover_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       walk_step,
    input logic [3:0] feature,
    input logic       leaf,
    input logic       limit,
    input logic [3:0] leaf_class
);

  localparam int CLASSES = 7;

  // feature selector of a visited node, codes above 8 compare the value 0
  c_cum_feature_0 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd0);
  c_cum_feature_1 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd1);
  c_cum_feature_2 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd2);
  c_cum_feature_3 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd3);
  c_cum_feature_4 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd4);
  c_cum_feature_5 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd5);
  c_cum_feature_6 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd6);
  c_cum_feature_7 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd7);

  c_cum_feature_8 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == 4'd8);

  c_cum_feature_zero :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature > 4'd8);

  // class of the leaf reached, a leaf outside the classes rejects
  c_cum_leaf_1 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && leaf && leaf_class == 4'd1);
  c_cum_leaf_2 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && leaf && leaf_class == 4'd2);
  c_cum_leaf_3 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && leaf && leaf_class == 4'd3);
  c_cum_leaf_4 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && leaf && leaf_class == 4'd4);
  c_cum_leaf_5 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && leaf && leaf_class == 4'd5);
  c_cum_leaf_6 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && leaf && leaf_class == 4'd6);
  c_cum_leaf_7 :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && leaf && leaf_class == 4'd7);

  c_cum_leaf_reject :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_step && leaf && (leaf_class == 4'd0 || leaf_class > 4'(CLASSES)));

  c_cum_walk_limit :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && !leaf && limit);

endmodule

module tkd_cum_block_cover_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       block_start,
    input logic [2:0] shift
);

  // shift latched at a block start
  c_cum_shift_0 :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && shift == 3'd0);
  c_cum_shift_1 :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && shift == 3'd1);
  c_cum_shift_2 :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && shift == 3'd2);
  c_cum_shift_3 :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && shift == 3'd3);
  c_cum_shift_4 :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && shift == 3'd4);
  c_cum_shift_5 :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && shift == 3'd5);
  c_cum_shift_6 :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && shift == 3'd6);
  c_cum_shift_7 :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && shift == 3'd7);

endmodule

bind tkd_cum_engine tkd_cum_cover_chk u_tkd_cum_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .walk_step(state == ST_WALK_STEP),
    .feature(node_feature),
    .leaf(walk_leaf),
    .limit(walk_limit),
    .leaf_class(walk_class)
);

bind tkd_cum_block tkd_cum_block_cover_chk u_tkd_cum_block_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .block_start(ctx_block),
    .shift(ctx_block_shift)
);
