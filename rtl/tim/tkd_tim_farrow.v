module tkd_tim_farrow (
    clk,
    far_valid_s5,
    far_first_s5,
    far_lane_s5,
    far_re_s5,
    far_im_s5,
    far_count_s5,
    far_res_a_s5,
    far_res_b_s5,
    far_index_s5,
    far_recip_s5,
    far_count_s14,
    far_index_s14,
    far_a_re_s14,
    far_a_im_s14,
    far_b_re_s14,
    far_b_im_s14
);

  `include "tkd_defs.vh"
  `include "tkd_tim_defs.vh"

  localparam D_W = TKD_SMP_W + 4;

  input wire clk;
  input wire far_valid_s5;
  input wire far_first_s5;
  input wire [TKD_LANE_W-1:0] far_lane_s5;
  input wire [TKD_SMP_W-1:0] far_re_s5;
  input wire [TKD_SMP_W-1:0] far_im_s5;
  input wire [1:0] far_count_s5;
  input wire [TIM_RECIP_W-1:0] far_res_a_s5;
  input wire [TIM_RECIP_W-2:0] far_res_b_s5;
  input wire [1:0] far_index_s5;
  input wire [TIM_RECIP_W-1:0] far_recip_s5;
  output wire [1:0] far_count_s14;
  output wire [1:0] far_index_s14;
  output wire [TKD_SMP_W-1:0] far_a_re_s14;
  output wire [TKD_SMP_W-1:0] far_a_im_s14;
  output wire [TKD_SMP_W-1:0] far_b_re_s14;
  output wire [TKD_SMP_W-1:0] far_b_im_s14;

  integer stage;

  // history x(n-3), x(n-2), x(n-1) per lane, read and written in s5
  reg [TKD_CPX_W-1:0] far_hist0[0:TKD_LANES-1];
  reg [TKD_CPX_W-1:0] far_hist1[0:TKD_LANES-1];
  reg [TKD_CPX_W-1:0] far_hist2[0:TKD_LANES-1];
  wire [TKD_CPX_W-1:0] far_x0_s5;
  wire [TKD_CPX_W-1:0] far_x1_s5;
  wire [TKD_CPX_W-1:0] far_x2_s5;
  wire [TKD_CPX_W-1:0] far_x3_s5;

  assign far_x0_s5 = far_first_s5 ? {TKD_CPX_W{1'b0}} : far_hist0[far_lane_s5];
  assign far_x1_s5 = far_first_s5 ? {TKD_CPX_W{1'b0}} : far_hist1[far_lane_s5];
  assign far_x2_s5 = far_first_s5 ? {TKD_CPX_W{1'b0}} : far_hist2[far_lane_s5];
  assign far_x3_s5 = {far_im_s5, far_re_s5};

  always @(posedge clk) begin
    if (far_valid_s5) begin
      far_hist0[far_lane_s5] <= far_x1_s5;
      far_hist1[far_lane_s5] <= far_x2_s5;
      far_hist2[far_lane_s5] <= far_x3_s5;
    end
  end

  // twice the keys coefficients, d1 = x2 - x0, d2 = 2 x0 - 5 x1 + 4 x2 - x3 and
  // d3 = x3 - x0 + 3 (x1 - x2), are summed over two stages so that no sum has more than
  // three terms. s5 forms the partial sums below with the 4 of rnd(d, 3) added, and s6
  // forms d2 = p2 - 4 t - x1 and d3 = p3 + 3 t.
  localparam signed [D_W-1:0] ROUND_HALF = 4;

  function automatic [4*D_W-1:0] partials;
    input [TKD_SMP_W-1:0] x0;
    input [TKD_SMP_W-1:0] x1;
    input [TKD_SMP_W-1:0] x2;
    input [TKD_SMP_W-1:0] x3;
    reg signed [D_W-1:0] e0;
    reg signed [D_W-1:0] e1;
    reg signed [D_W-1:0] e2;
    reg signed [D_W-1:0] e3;
    reg signed [D_W-1:0] p1;
    reg signed [D_W-1:0] p2;
    reg signed [D_W-1:0] p3;
    reg signed [D_W-1:0] t;
    begin
      e0 = $signed({{4{x0[TKD_SMP_W-1]}}, x0});
      e1 = $signed({{4{x1[TKD_SMP_W-1]}}, x1});
      e2 = $signed({{4{x2[TKD_SMP_W-1]}}, x2});
      e3 = $signed({{4{x3[TKD_SMP_W-1]}}, x3});
      p1 = e2 - e0 + ROUND_HALF;
      p2 = (e0 <<< 1) - e3 + ROUND_HALF;
      p3 = e3 - e0 + ROUND_HALF;
      t = e1 - e2;
      partials = {t, p3, p2, p1};
    end
  endfunction

  // sat(rnd(d, 3), 16) from d + 4
  function automatic [TKD_SMP_W-1:0] coef;
    input [D_W-1:3] d;
    reg signed [D_W-4:0] rounded;
    begin
      rounded = d;
      if (rounded > 17'sd32767) begin
        coef = 16'h7fff;
      end else if (rounded < -17'sd32768) begin
        coef = 16'h8000;
      end else begin
        coef = rounded[TKD_SMP_W-1:0];
      end
    end
  endfunction

  reg [4*D_W-1:0] far_part_re_s6;
  reg [4*D_W-1:0] far_part_im_s6;
  reg [TKD_CPX_W-1:0] far_x1_s6;
  reg [TIM_MU_PART_W-1:0] far_mlow_a_s6;
  reg [TIM_MU_PART_W-1:0] far_mhigh_a_s6;
  reg [TIM_MU_PART_W-1:0] far_mlow_b_s6;
  reg [TIM_MU_PART_W-1:0] far_mhigh_b_s6;

  // trn(r, 15) recip as two products with the halves of recip, summed in s6
  always @(posedge clk) begin
    far_part_re_s6 <= partials(
        far_x0_s5[TKD_SMP_W-1:0],
        far_x1_s5[TKD_SMP_W-1:0],
        far_x2_s5[TKD_SMP_W-1:0],
        far_x3_s5[TKD_SMP_W-1:0]
    );
    far_part_im_s6 <= partials(
        far_x0_s5[TKD_CPX_W-1:TKD_SMP_W],
        far_x1_s5[TKD_CPX_W-1:TKD_SMP_W],
        far_x2_s5[TKD_CPX_W-1:TKD_SMP_W],
        far_x3_s5[TKD_CPX_W-1:TKD_SMP_W]
    );
    far_x1_s6 <= far_x1_s5;
    far_mlow_a_s6 <= far_res_a_s5 * far_recip_s5[TIM_RECIP_HALF-1:0];
    far_mhigh_a_s6 <= far_res_a_s5 * far_recip_s5[TIM_RECIP_W-1:TIM_RECIP_HALF];
    far_mlow_b_s6 <= {1'b0, far_res_b_s5} * far_recip_s5[TIM_RECIP_HALF-1:0];
    far_mhigh_b_s6 <= {1'b0, far_res_b_s5} * far_recip_s5[TIM_RECIP_W-1:TIM_RECIP_HALF];
  end

  // d2 and d3 from the partial sums
  reg signed [D_W-1:0] far_d2_re_s6;
  reg signed [D_W-1:0] far_d3_re_s6;
  reg signed [D_W-1:0] far_d2_im_s6;
  reg signed [D_W-1:0] far_d3_im_s6;

  always @(*) begin
    far_d2_re_s6 = far_part_re_s6[D_W+:D_W] - (far_part_re_s6[3*D_W+:D_W] <<< 2)
        - {{4{far_x1_s6[TKD_SMP_W-1]}}, far_x1_s6[TKD_SMP_W-1:0]};
    far_d3_re_s6 = far_part_re_s6[2*D_W+:D_W] + far_part_re_s6[3*D_W+:D_W]
        + (far_part_re_s6[3*D_W+:D_W] <<< 1);
    far_d2_im_s6 = far_part_im_s6[D_W+:D_W] - (far_part_im_s6[3*D_W+:D_W] <<< 2)
        - {{4{far_x1_s6[TKD_CPX_W-1]}}, far_x1_s6[TKD_CPX_W-1:TKD_SMP_W]};
    far_d3_im_s6 = far_part_im_s6[2*D_W+:D_W] + far_part_im_s6[3*D_W+:D_W]
        + (far_part_im_s6[3*D_W+:D_W] <<< 1);
  end

  wire far_unused_fraction;

  // mu = clamp(32768 - m, 0, 32767). With p = low + 2^8 high, 32768 - trn(p, 15) equals
  // trn(2^30 + 2^15 - 1 - p, 15), so the two products and the constant form one sum.
  localparam MU_SUM_W = 2 * TIM_RECIP_W + 2;
  localparam signed [MU_SUM_W-1:0] MU_BIAS = (34'sd1 <<< 30) + (34'sd1 <<< 15) - 34'sd1;

  function automatic signed [MU_SUM_W-1:0] mu_sum;
    input [TIM_MU_PART_W-1:0] low;
    input [TIM_MU_PART_W-1:0] high;
    begin
      mu_sum = MU_BIAS - $signed({{MU_SUM_W - TIM_MU_PART_W{1'b0}}, low})
          - $signed({{MU_SUM_W - TIM_MU_PART_W - TIM_RECIP_HALF{1'b0}}, high, {TIM_RECIP_HALF{1'b0}}});
    end
  endfunction

  function automatic [TIM_MU_W-1:0] mu_clamp;
    input signed [MU_SUM_W-1:15] value;
    begin
      if (value < 0) begin
        mu_clamp = {TIM_MU_W{1'b0}};
      end else if (value > 19'sd32767) begin
        mu_clamp = 16'd32767;
      end else begin
        mu_clamp = value[TIM_MU_W-1+15:15];
      end
    end
  endfunction

  wire signed [MU_SUM_W-1:0] far_mu_sum_a_s6 = mu_sum(far_mlow_a_s6, far_mhigh_a_s6);
  wire signed [MU_SUM_W-1:0] far_mu_sum_b_s6 = mu_sum(far_mlow_b_s6, far_mhigh_b_s6);

  assign far_unused_fraction = ^{far_mu_sum_a_s6[14:0], far_mu_sum_b_s6[14:0], far_part_re_s6[2:0],
                                 far_part_im_s6[2:0], far_d2_re_s6[2:0], far_d3_re_s6[2:0],
                                 far_d2_im_s6[2:0], far_d3_im_s6[2:0]};

  reg [TKD_SMP_W-1:0] far_c1_re_s7;
  reg [TKD_SMP_W-1:0] far_c2_re_s7;
  reg [TKD_SMP_W-1:0] far_c3_re_s7;
  reg [TKD_SMP_W-1:0] far_c1_im_s7;
  reg [TKD_SMP_W-1:0] far_c2_im_s7;
  reg [TKD_SMP_W-1:0] far_c3_im_s7;
  reg [TKD_CPX_W-1:0] far_x1_s7;
  reg [ TIM_MU_W-1:0] far_mu_a_s7;
  reg [ TIM_MU_W-1:0] far_mu_b_s7;

  always @(posedge clk) begin
    far_c1_re_s7 <= coef(far_part_re_s6[D_W-1:3]);
    far_c2_re_s7 <= coef(far_d2_re_s6[D_W-1:3]);
    far_c3_re_s7 <= coef(far_d3_re_s6[D_W-1:3]);
    far_c1_im_s7 <= coef(far_part_im_s6[D_W-1:3]);
    far_c2_im_s7 <= coef(far_d2_im_s6[D_W-1:3]);
    far_c3_im_s7 <= coef(far_d3_im_s6[D_W-1:3]);
    far_x1_s7 <= far_x1_s6;
    far_mu_a_s7 <= mu_clamp(far_mu_sum_a_s6[MU_SUM_W-1:15]);
    far_mu_b_s7 <= mu_clamp(far_mu_sum_b_s6[MU_SUM_W-1:15]);
  end

  // two horner chains per part
  tkd_tim_horner u_a_re (
      .clk(clk),
      .horner_c1_s7(far_c1_re_s7),
      .horner_c2_s7(far_c2_re_s7),
      .horner_c3_s7(far_c3_re_s7),
      .horner_x1_s7(far_x1_s7[TKD_SMP_W-1:0]),
      .horner_mu_s7(far_mu_a_s7),
      .horner_u_s14(far_a_re_s14)
  );

  tkd_tim_horner u_a_im (
      .clk(clk),
      .horner_c1_s7(far_c1_im_s7),
      .horner_c2_s7(far_c2_im_s7),
      .horner_c3_s7(far_c3_im_s7),
      .horner_x1_s7(far_x1_s7[TKD_CPX_W-1:TKD_SMP_W]),
      .horner_mu_s7(far_mu_a_s7),
      .horner_u_s14(far_a_im_s14)
  );

  tkd_tim_horner u_b_re (
      .clk(clk),
      .horner_c1_s7(far_c1_re_s7),
      .horner_c2_s7(far_c2_re_s7),
      .horner_c3_s7(far_c3_re_s7),
      .horner_x1_s7(far_x1_s7[TKD_SMP_W-1:0]),
      .horner_mu_s7(far_mu_b_s7),
      .horner_u_s14(far_b_re_s14)
  );

  tkd_tim_horner u_b_im (
      .clk(clk),
      .horner_c1_s7(far_c1_im_s7),
      .horner_c2_s7(far_c2_im_s7),
      .horner_c3_s7(far_c3_im_s7),
      .horner_x1_s7(far_x1_s7[TKD_CPX_W-1:TKD_SMP_W]),
      .horner_mu_s7(far_mu_b_s7),
      .horner_u_s14(far_b_im_s14)
  );

  // instant count and output index
  reg [1:0] far_count_delay[6:14];
  reg [1:0] far_index_delay[6:14];

  always @(posedge clk) begin
    far_count_delay[6] <= far_valid_s5 ? far_count_s5 : 2'd0;
    far_index_delay[6] <= far_index_s5;
    for (stage = 7; stage <= 14; stage = stage + 1) begin
      far_count_delay[stage] <= far_count_delay[stage-1];
      far_index_delay[stage] <= far_index_delay[stage-1];
    end
  end

  assign far_count_s14 = far_count_delay[14];
  assign far_index_s14 = far_index_delay[14];

endmodule
