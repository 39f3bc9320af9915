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

  // feature selector of a visited node, bit 3 selects the constant zero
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

  c_cum_feature_zero :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature[3]);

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

bind tkd_cum_engine tkd_cum_cover_chk u_tkd_cum_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .walk_step(state == ST_WALK_STEP),
    .feature(node_feature),
    .leaf(walk_leaf),
    .limit(walk_limit),
    .leaf_class(walk_class)
);
