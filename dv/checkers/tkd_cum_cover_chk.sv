module tkd_cum_cover_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       walk_step,
    input logic [3:0] feature,
    input logic       leaf,
    input logic       limit,
    input logic [3:0] leaf_class
);

  localparam int FEATURES = 8;
  localparam int CLASSES = 7;

  // feature selector of a visited node, bit 3 selects the constant zero
  genvar f;
  generate
    for (f = 0; f < FEATURES; f = f + 1) begin : g_feature
      c_cum_feature :
      cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature == f);
    end
  endgenerate

  c_cum_feature_zero :
  cover property (@(posedge clk) disable iff (!rst_n) walk_step && feature[3]);

  // class of the leaf reached, a leaf outside the classes rejects
  genvar c;
  generate
    for (c = 1; c <= CLASSES; c = c + 1) begin : g_leaf
      c_cum_leaf :
      cover property (@(posedge clk) disable iff (!rst_n) walk_step && leaf && leaf_class == c);
    end
  endgenerate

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
