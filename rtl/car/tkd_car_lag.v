module tkd_car_lag (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_symbol,
    in_hold,
    in_enter,
    in_end,
    in_y,
    out_r2,
    out_r4,
    est_f4,
    est_f8,
    est_far,
    est_ready
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"
  `include "tkd_car_freq_defs.vh"

  localparam POW2_W = 2 * CAR_FREQ_POW_W;
  localparam EXACT_W = POW2_W + 1;
  localparam HIST_W = CAR_FREQ_HIST * POW2_W;
  localparam LAST = 31;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_symbol;
  input wire in_hold;
  input wire in_enter;
  input wire in_end;
  input wire [TKD_CPX_W-1:0] in_y;
  output wire [2*CAR_FREQ_POW_W-1:0] out_r2;
  output wire [2*CAR_FREQ_POW_W-1:0] out_r4;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_f4;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_f8;
  output wire [TKD_LANES*CAR_FREQ_FAR_W-1:0] est_far;
  output wire [TKD_LANES-1:0] est_ready;

  integer i;
  integer l;
  genvar g;

  function [CAR_FREQ_POW_W-1:0] lag_round;
    input signed [EXACT_W-1:0] value;
    input integer shift;
    reg signed [EXACT_W:0] sum;
    begin
      sum = ($signed({value[EXACT_W-1], value}) + $signed({{EXACT_W{1'b0}}, 1'b1} << (shift - 1))) >>> shift;
      if (sum > $signed({{EXACT_W - CAR_FREQ_POW_W + 2{1'b0}}, {CAR_FREQ_POW_W - 1{1'b1}}})) begin
        lag_round = {1'b0, {CAR_FREQ_POW_W - 1{1'b1}}};
      end else if (sum < $signed({{EXACT_W - CAR_FREQ_POW_W + 2{1'b1}}, {CAR_FREQ_POW_W - 1{1'b0}}})) begin
        lag_round = {1'b1, {CAR_FREQ_POW_W - 1{1'b0}}};
      end else begin
        lag_round = sum[CAR_FREQ_POW_W-1:0];
      end
    end
  endfunction

  // block count, t + 18
  reg [CAR_FREQ_COUNT_W-1:0] lag_count[0:TKD_LANES-1];
  wire [CAR_FREQ_COUNT_W-1:0] lag_base = in_enter ? {CAR_FREQ_COUNT_W{1'b0}} : lag_count[in_lane];
  wire lag_take = in_valid && in_symbol && in_hold;
  wire lag_open = lag_base != {CAR_FREQ_COUNT_W{1'b1}};
  reg [CAR_FREQ_LAGS-1:0] lag_pair;

  always @(*) begin
    for (l = 0; l < CAR_FREQ_LAGS; l = l + 1) begin
      lag_pair[l] = lag_take && lag_open && (lag_base >= (14'd1 << CAR_FREQ_LAG_BITS[4*l+:4]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < TKD_LANES; i = i + 1) begin
        lag_count[i] <= {CAR_FREQ_COUNT_W{1'b0}};
      end
    end else if (in_valid) begin
      lag_count[in_lane] <= (lag_take && lag_open) ? lag_base + 14'd1 : lag_base;
    end
  end

  // side data
  reg [LAST:19] pipe_take;
  reg [LAST:19] pipe_enter;
  reg [LAST:19] pipe_end;
  reg [TKD_LANE_W-1:0] pipe_lane[19:LAST];
  reg [CAR_FREQ_COUNT_W-1:0] pipe_index[19:24];
  reg [CAR_FREQ_LAGS-1:0] pipe_pair[19:LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_take  <= {LAST - 18{1'b0}};
      pipe_enter <= {LAST - 18{1'b0}};
      pipe_end   <= {LAST - 18{1'b0}};
    end else begin
      pipe_take  <= {pipe_take[LAST-1:19], lag_take};
      pipe_enter <= {pipe_enter[LAST-1:19], in_valid && in_enter};
      pipe_end   <= {pipe_end[LAST-1:19], in_valid && in_end};
    end
  end

  always @(posedge clk) begin
    pipe_lane[19]  <= in_lane;
    pipe_index[19] <= lag_base;
    pipe_pair[19]  <= lag_pair;
    for (i = 20; i <= LAST; i = i + 1) begin
      pipe_lane[i] <= pipe_lane[i-1];
      pipe_pair[i] <= pipe_pair[i-1];
    end
    for (i = 20; i <= 24; i = i + 1) begin
      pipe_index[i] <= pipe_index[i-1];
    end
  end

  // fourth power of y'
  wire signed [CAR_FREQ_POW_W-1:0] y_re = in_y[0+:TKD_SMP_W];
  wire signed [CAR_FREQ_POW_W-1:0] y_im = in_y[TKD_SMP_W+:TKD_SMP_W];
  reg signed [POW2_W-1:0] sq_re_s19;
  reg signed [POW2_W-1:0] sq_im_s19;
  reg signed [POW2_W-1:0] sq_cross_s19;
  reg signed [EXACT_W-1:0] r2_re_s20;
  reg signed [EXACT_W-1:0] r2_im_s20;
  reg signed [CAR_FREQ_POW_W-1:0] r2_re_s21;
  reg signed [CAR_FREQ_POW_W-1:0] r2_im_s21;
  reg signed [POW2_W-1:0] quad_re_s22;
  reg signed [POW2_W-1:0] quad_im_s22;
  reg signed [POW2_W-1:0] quad_cross_s22;
  reg signed [EXACT_W-1:0] r4_re_s23;
  reg signed [EXACT_W-1:0] r4_im_s23;
  reg [POW2_W-1:0] r4_s24;

  always @(posedge clk) begin
    sq_re_s19 <= y_re * y_re;
    sq_im_s19 <= y_im * y_im;
    sq_cross_s19 <= y_re * y_im;
    r2_re_s20 <= {sq_re_s19[POW2_W-1], sq_re_s19} - {sq_im_s19[POW2_W-1], sq_im_s19};
    r2_im_s20 <= {sq_cross_s19, 1'b0};
    r2_re_s21 <= lag_round(r2_re_s20, 16);
    r2_im_s21 <= lag_round(r2_im_s20, 16);
    quad_re_s22 <= r2_re_s21 * r2_re_s21;
    quad_im_s22 <= r2_im_s21 * r2_im_s21;
    quad_cross_s22 <= r2_re_s21 * r2_im_s21;
    r4_re_s23 <= {quad_re_s22[POW2_W-1], quad_re_s22} - {quad_im_s22[POW2_W-1], quad_im_s22};
    r4_im_s23 <= {quad_cross_s22, 1'b0};
    r4_s24 <= {lag_round(r4_im_s23, 14), lag_round(r4_re_s23, 14)};
  end

  assign out_r2 = {r2_im_s21, r2_re_s21};
  assign out_r4 = r4_s24;

  // lag history, lags 1 and 4 in flip-flops, longer lags in one ram each
  reg [HIST_W-1:0] lag_hist[0:TKD_LANES-1];
  wire [HIST_W-1:0] hist_s24 = lag_hist[pipe_lane[24]];
  wire [CAR_FREQ_LAGS*POW2_W-1:0] old_s24;

  always @(posedge clk) begin
    if (pipe_take[24]) begin
      lag_hist[pipe_lane[24]] <= {hist_s24[0+:HIST_W-POW2_W], r4_s24};
    end
  end

  assign old_s24[0+:POW2_W] = hist_s24[0+:POW2_W];
  assign old_s24[POW2_W+:POW2_W] = hist_s24[(CAR_FREQ_HIST-1)*POW2_W+:POW2_W];

  generate
    for (g = 2; g < CAR_FREQ_LAGS; g = g + 1) begin : g_ram
      localparam SLOT_W = CAR_FREQ_LAG_BITS[4*g+:4];

      tkd_ram_1r1w #(
          .WIDTH(POW2_W),
          .DEPTH(TKD_LANES << SLOT_W)
      ) u_hist_ram (
          .clk(clk),
          .we(pipe_take[24]),
          .waddr({pipe_lane[24], pipe_index[24][SLOT_W-1:0]}),
          .wdata(r4_s24),
          .re(pipe_take[22]),
          .raddr({pipe_lane[22], pipe_index[22][SLOT_W-1:0]}),
          .rdata(old_s24[g*POW2_W+:POW2_W])
      );
    end
  endgenerate

  // lag products of the fourth and eighth power
  wire signed [CAR_FREQ_POW_W-1:0] cur_re_s24 = r4_s24[0+:CAR_FREQ_POW_W];
  wire signed [CAR_FREQ_POW_W-1:0] cur_im_s24 = r4_s24[CAR_FREQ_POW_W+:CAR_FREQ_POW_W];
  wire [CAR_FREQ_LAGS*POW2_W-1:0] d4_s28;
  wire [CAR_FREQ_LAGS*POW2_W-1:0] d8_s31;

  generate
    for (g = 0; g < CAR_FREQ_LAGS; g = g + 1) begin : g_lag
      wire signed [CAR_FREQ_POW_W-1:0] old_re_s24 = old_s24[g*POW2_W+:CAR_FREQ_POW_W];
      wire signed [CAR_FREQ_POW_W-1:0] old_im_s24 = old_s24[g*POW2_W+CAR_FREQ_POW_W+:CAR_FREQ_POW_W];
      reg signed [POW2_W-1:0] ac_s25;
      reg signed [POW2_W-1:0] bd_s25;
      reg signed [POW2_W-1:0] bc_s25;
      reg signed [POW2_W-1:0] ad_s25;
      reg signed [EXACT_W-1:0] d4_re_s26;
      reg signed [EXACT_W-1:0] d4_im_s26;
      reg signed [CAR_FREQ_POW_W-1:0] d4_re_s27;
      reg signed [CAR_FREQ_POW_W-1:0] d4_im_s27;
      reg [POW2_W-1:0] d4_s28_lag;
      reg signed [POW2_W-1:0] re2_s28;
      reg signed [POW2_W-1:0] im2_s28;
      reg signed [POW2_W-1:0] cross_s28;
      reg signed [EXACT_W-1:0] d8_re_s29;
      reg signed [EXACT_W-1:0] d8_im_s29;
      reg [POW2_W-1:0] d8_s30;
      reg [POW2_W-1:0] d8_s31_lag;

      always @(posedge clk) begin
        ac_s25 <= cur_re_s24 * old_re_s24;
        bd_s25 <= cur_im_s24 * old_im_s24;
        bc_s25 <= cur_im_s24 * old_re_s24;
        ad_s25 <= cur_re_s24 * old_im_s24;
        d4_re_s26 <= {ac_s25[POW2_W-1], ac_s25} + {bd_s25[POW2_W-1], bd_s25};
        d4_im_s26 <= {bc_s25[POW2_W-1], bc_s25} - {ad_s25[POW2_W-1], ad_s25};
        d4_re_s27 <= lag_round(d4_re_s26, 12);
        d4_im_s27 <= lag_round(d4_im_s26, 12);
        d4_s28_lag <= {d4_im_s27, d4_re_s27};
        re2_s28 <= d4_re_s27 * d4_re_s27;
        im2_s28 <= d4_im_s27 * d4_im_s27;
        cross_s28 <= d4_re_s27 * d4_im_s27;
        d8_re_s29 <= {re2_s28[POW2_W-1], re2_s28} - {im2_s28[POW2_W-1], im2_s28};
        d8_im_s29 <= {cross_s28, 1'b0};
        d8_s30 <= {lag_round(d8_im_s29, 8), lag_round(d8_re_s29, 8)};
        d8_s31_lag <= d8_s30;
      end

      assign d4_s28[g*POW2_W+:POW2_W] = d4_s28_lag;
      assign d8_s31[g*POW2_W+:POW2_W] = d8_s31_lag;
    end
  endgenerate

  // lag sums, cleared by the token that enters the block
  reg [CAR_FREQ_WORD_W-1:0] lag_e4[0:TKD_LANES-1];
  reg [CAR_FREQ_WORD_W-1:0] lag_e8[0:TKD_LANES-1];
  wire [TKD_LANE_W-1:0] e4_lane = pipe_lane[28];
  wire [TKD_LANE_W-1:0] e8_lane = pipe_lane[LAST];

  always @(posedge clk) begin
    if (pipe_enter[28]) begin
      lag_e4[e4_lane] <= {CAR_FREQ_WORD_W{1'b0}};
    end else if (pipe_take[28]) begin
      for (l = 0; l < CAR_FREQ_LAGS; l = l + 1) begin
        if (pipe_pair[28][l]) begin
          lag_e4[e4_lane][l*CAR_FREQ_VECTOR_W+:CAR_FREQ_SUM_W] <=
              lag_e4[e4_lane][l*CAR_FREQ_VECTOR_W+:CAR_FREQ_SUM_W]
              + {{CAR_FREQ_SUM_W - CAR_FREQ_POW_W{d4_s28[l*POW2_W+CAR_FREQ_POW_W-1]}}, d4_s28[l*POW2_W+:CAR_FREQ_POW_W]};
          lag_e4[e4_lane][l*CAR_FREQ_VECTOR_W+CAR_FREQ_SUM_W+:CAR_FREQ_SUM_W] <=
              lag_e4[e4_lane][l*CAR_FREQ_VECTOR_W+CAR_FREQ_SUM_W+:CAR_FREQ_SUM_W]
              + {{CAR_FREQ_SUM_W - CAR_FREQ_POW_W{d4_s28[l*POW2_W+POW2_W-1]}}, d4_s28[l*POW2_W+CAR_FREQ_POW_W+:CAR_FREQ_POW_W]};
        end
      end
    end
    if (pipe_enter[LAST]) begin
      lag_e8[e8_lane] <= {CAR_FREQ_WORD_W{1'b0}};
    end else if (pipe_take[LAST]) begin
      for (l = 0; l < CAR_FREQ_LAGS; l = l + 1) begin
        if (pipe_pair[LAST][l]) begin
          lag_e8[e8_lane][l*CAR_FREQ_VECTOR_W+:CAR_FREQ_SUM_W] <=
              lag_e8[e8_lane][l*CAR_FREQ_VECTOR_W+:CAR_FREQ_SUM_W]
              + {{CAR_FREQ_SUM_W - CAR_FREQ_POW_W{d8_s31[l*POW2_W+CAR_FREQ_POW_W-1]}}, d8_s31[l*POW2_W+:CAR_FREQ_POW_W]};
          lag_e8[e8_lane][l*CAR_FREQ_VECTOR_W+CAR_FREQ_SUM_W+:CAR_FREQ_SUM_W] <=
              lag_e8[e8_lane][l*CAR_FREQ_VECTOR_W+CAR_FREQ_SUM_W+:CAR_FREQ_SUM_W]
              + {{CAR_FREQ_SUM_W - CAR_FREQ_POW_W{d8_s31[l*POW2_W+POW2_W-1]}}, d8_s31[l*POW2_W+CAR_FREQ_POW_W+:CAR_FREQ_POW_W]};
        end
      end
    end
  end

  // lag chains after the boundary that ends the block
  wire [TKD_LANE_W-1:0] read_lane;

  tkd_car_lag_est u_est (
      .clk(clk),
      .rst_n(rst_n),
      .end_valid(pipe_end[LAST]),
      .end_lane(pipe_lane[LAST]),
      .read_lane(read_lane),
      .read_e4(lag_e4[read_lane]),
      .read_e8(lag_e8[read_lane]),
      .read_count(lag_count[read_lane]),
      .est_f4(est_f4),
      .est_f8(est_f8),
      .est_far(est_far),
      .est_ready(est_ready)
  );

endmodule
