module tkd_car_lag_est (
    clk,
    rst_n,
    end_valid,
    end_lane,
    read_lane,
    read_e4,
    read_e8,
    read_count,
    est_f4,
    est_f8,
    est_far,
    est_ready
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"
  `include "tkd_car_freq_defs.vh"

  localparam STEP_W = 5;
  localparam FIRST_ANGLE = 17;
  localparam LAST_STEP = 30;
  localparam SHIFT_MAX = CAR_FREQ_SUM_W - TKD_SMP_W;

  input wire clk;
  input wire rst_n;
  input wire end_valid;
  input wire [TKD_LANE_W-1:0] end_lane;
  output wire [TKD_LANE_W-1:0] read_lane;
  input wire [CAR_FREQ_WORD_W-1:0] read_e4;
  input wire [CAR_FREQ_WORD_W-1:0] read_e8;
  input wire [CAR_FREQ_COUNT_W-1:0] read_count;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_f4;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_f8;
  output wire [TKD_LANES*CAR_FREQ_FAR_W-1:0] est_far;
  output reg [TKD_LANES-1:0] est_ready;

  integer i;

  // one lane at a time, lowest lane first
  reg est_busy;
  reg [TKD_LANES-1:0] est_pending;
  reg [TKD_LANE_W-1:0] est_lane;
  reg [STEP_W-1:0] est_step;
  reg [TKD_LANES-1:0] est_pick;
  reg [TKD_LANE_W-1:0] est_pick_lane;

  always @(*) begin
    est_pick = {TKD_LANES{1'b0}};
    est_pick_lane = {TKD_LANE_W{1'b0}};
    for (i = TKD_LANES - 1; i >= 0; i = i - 1) begin
      if (est_pending[i]) begin
        est_pick = {TKD_LANES{1'b0}};
        est_pick[i] = 1'b1;
        est_pick_lane = i[TKD_LANE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_busy <= 1'b0;
      est_pending <= {TKD_LANES{1'b0}};
      est_lane <= {TKD_LANE_W{1'b0}};
      est_step <= {STEP_W{1'b0}};
    end else begin
      if (!est_busy && est_pending != {TKD_LANES{1'b0}}) begin
        est_busy <= 1'b1;
        est_lane <= est_pick_lane;
        est_step <= {STEP_W{1'b0}};
        est_pending <= (est_pending & ~est_pick) | ({{TKD_LANES - 1{1'b0}}, end_valid} << end_lane);
      end else begin
        est_pending <= est_pending | ({{TKD_LANES - 1{1'b0}}, end_valid} << end_lane);
        if (est_busy) begin
          est_step <= est_step + 5'd1;
          if (est_step == LAST_STEP[STEP_W-1:0]) begin
            est_busy <= 1'b0;
          end
        end
      end
    end
  end

  assign read_lane = est_lane;

  // vector select, fourth and eighth power of one lag in turn
  wire [3:0] issue_lag = (est_step[4:1] < CAR_FREQ_LAGS) ? est_step[4:1] : 4'd0;
  reg [CAR_FREQ_VECTOR_W-1:0] norm_vec_s1;

  always @(posedge clk) begin
    if (est_step[0]) begin
      norm_vec_s1 <= read_e8[issue_lag*CAR_FREQ_VECTOR_W+:CAR_FREQ_VECTOR_W];
    end else begin
      norm_vec_s1 <= read_e4[issue_lag*CAR_FREQ_VECTOR_W+:CAR_FREQ_VECTOR_W];
    end
  end

  // least shift that puts both parts in 16 bits
  wire signed [CAR_FREQ_SUM_W-1:0] norm_re = norm_vec_s1[0+:CAR_FREQ_SUM_W];
  wire signed [CAR_FREQ_SUM_W-1:0] norm_im = norm_vec_s1[CAR_FREQ_SUM_W+:CAR_FREQ_SUM_W];
  reg [4:0] norm_shift;
  reg signed [CAR_FREQ_SUM_W-1:0] norm_re_shifted;
  reg signed [CAR_FREQ_SUM_W-1:0] norm_im_shifted;
  reg [TKD_CPX_W-1:0] norm_x_s2;

  always @(*) begin
    norm_shift = SHIFT_MAX[4:0];
    for (i = SHIFT_MAX; i >= 0; i = i - 1) begin
      if ((norm_re >>> i) >= -32768 && (norm_re >>> i) <= 32767
          && (norm_im >>> i) >= -32768 && (norm_im >>> i) <= 32767) begin
        norm_shift = i[4:0];
      end
    end
    norm_re_shifted = norm_re >>> norm_shift;
    norm_im_shifted = norm_im >>> norm_shift;
  end

  always @(posedge clk) begin
    norm_x_s2 <= {norm_im_shifted[TKD_SMP_W-1:0], norm_re_shifted[TKD_SMP_W-1:0]};
  end

  wire [CAR_ANGLE_W-1:0] angle;

  tkd_car_cordic u_cordic (
      .clk(clk),
      .in_x(norm_x_s2),
      .out_angle(angle)
  );

  // lag chains, the angle of vector n leaves the cordic at step n + 17
  wire chain_on = est_busy && est_step >= FIRST_ANGLE[STEP_W-1:0];
  wire chain_odd = est_step[0];
  reg [2:0] chain_l4;
  reg [2:0] chain_l8;
  reg signed [CAR_FREQ_CHAIN_W-1:0] chain_w4;
  reg signed [CAR_FREQ_CHAIN_W-1:0] chain_w8;
  reg [CAR_ANGLE_W-1:0] chain_d4;
  reg [CAR_ANGLE_W-1:0] chain_d8;
  wire [4:0] shift4 = 5'd18 - {1'b0, CAR_FREQ_LAG_BITS[4*chain_l4+:4]};
  wire [4:0] shift8 = 5'd17 - {1'b0, CAR_FREQ_LAG_BITS[4*chain_l8+:4]};
  wire signed [CAR_FREQ_CHAIN_W-1:0] predict4 = chain_w4 >>> shift4;
  wire signed [CAR_FREQ_CHAIN_W-1:0] predict8 = chain_w8 >>> shift8;
  wire signed [CAR_FREQ_CHAIN_W-1:0] step4 = {{CAR_FREQ_CHAIN_W - CAR_ANGLE_W{chain_d4[CAR_ANGLE_W-1]}}, chain_d4} <<< shift4;
  wire signed [CAR_FREQ_CHAIN_W-1:0] step8 = {{CAR_FREQ_CHAIN_W - CAR_ANGLE_W{chain_d8[CAR_ANGLE_W-1]}}, chain_d8} <<< shift8;

  always @(posedge clk) begin
    if (!est_busy || est_step == {STEP_W{1'b0}}) begin
      chain_w4 <= {CAR_FREQ_CHAIN_W{1'b0}};
      chain_w8 <= {CAR_FREQ_CHAIN_W{1'b0}};
      chain_l4 <= 3'd0;
      chain_l8 <= 3'd0;
    end else if (chain_on) begin
      if (chain_odd) begin
        if (chain_l4 < CAR_FREQ_LAGS) begin
          chain_d4 <= angle - predict4[CAR_ANGLE_W-1:0];
        end
        if (est_step > FIRST_ANGLE[STEP_W-1:0] && chain_l8 < CAR_FREQ_LAGS) begin
          chain_w8 <= chain_w8 + step8;
          chain_l8 <= chain_l8 + 3'd1;
        end
      end else begin
        if (chain_l4 < CAR_FREQ_LAGS) begin
          chain_w4 <= chain_w4 + step4;
          chain_l4 <= chain_l4 + 3'd1;
        end
        if (chain_l8 < CAR_FREQ_LAGS) begin
          chain_d8 <= angle - predict8[CAR_ANGLE_W-1:0];
        end
      end
    end
  end

  // results of the lane, far when beyond half the range of h on a block of 4,096 symbols or more
  reg [CAR_PHASE_W-1:0] out_f4[0:TKD_LANES-1];
  reg [CAR_PHASE_W-1:0] out_f8[0:TKD_LANES-1];
  reg [CAR_FREQ_FAR_W-1:0] out_far[0:TKD_LANES-1];
  wire chain_done = est_busy && est_step == LAST_STEP[STEP_W-1:0];
  wire long_block = read_count[CAR_FREQ_COUNT_W-1:12] != 2'b00;

  function [CAR_PHASE_W-1:0] chain_sat;
    input signed [CAR_FREQ_CHAIN_W-1:0] value;
    begin
      if (value > $signed({{CAR_FREQ_CHAIN_W - CAR_PHASE_W + 1{1'b0}}, {CAR_PHASE_W - 1{1'b1}}})) begin
        chain_sat = {1'b0, {CAR_PHASE_W - 1{1'b1}}};
      end else if (value < $signed({{CAR_FREQ_CHAIN_W - CAR_PHASE_W + 1{1'b1}}, {CAR_PHASE_W - 1{1'b0}}})) begin
        chain_sat = {1'b1, {CAR_PHASE_W - 1{1'b0}}};
      end else begin
        chain_sat = value[CAR_PHASE_W-1:0];
      end
    end
  endfunction

  function chain_far;
    input signed [CAR_FREQ_CHAIN_W-1:0] value;
    input [CAR_FREQ_CHAIN_W-1:0] limit;
    begin
      chain_far = (value >= $signed(limit)) || (value <= -$signed(limit));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < TKD_LANES; i = i + 1) begin
        out_far[i] <= {CAR_FREQ_FAR_W{1'b0}};
      end
    end else if (chain_done) begin
      out_far[est_lane][CAR_FREQ_FAR_BPSK]   <= long_block && chain_far(chain_w4, CAR_FREQ_LIMIT_BPSK);
      out_far[est_lane][CAR_FREQ_FAR_SQUARE] <= long_block && chain_far(chain_w4, CAR_FREQ_LIMIT_SQUARE);
      out_far[est_lane][CAR_FREQ_FAR_8PSK]   <= long_block && chain_far(chain_w8, CAR_FREQ_LIMIT_8PSK);
    end
  end

  // a lane is ready from its results to the end of its next block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_ready <= {TKD_LANES{1'b0}};
    end else begin
      for (i = 0; i < TKD_LANES; i = i + 1) begin
        if (end_valid && end_lane == i[TKD_LANE_W-1:0]) begin
          est_ready[i] <= 1'b0;
        end else if (chain_done && est_lane == i[TKD_LANE_W-1:0] && !est_pending[i]) begin
          est_ready[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (chain_done) begin
      out_f4[est_lane] <= chain_sat(chain_w4);
      out_f8[est_lane] <= chain_sat(chain_w8);
    end
  end

  wire est_unused = ^{read_count[11:0], norm_re_shifted[CAR_FREQ_SUM_W-1:TKD_SMP_W], norm_im_shifted[CAR_FREQ_SUM_W-1:TKD_SMP_W],
                      predict4[CAR_FREQ_CHAIN_W-1:CAR_ANGLE_W], predict8[CAR_FREQ_CHAIN_W-1:CAR_ANGLE_W]};

  genvar g;
  generate
    for (g = 0; g < TKD_LANES; g = g + 1) begin : g_out
      assign est_f4[g*CAR_PHASE_W+:CAR_PHASE_W] = out_f4[g];
      assign est_f8[g*CAR_PHASE_W+:CAR_PHASE_W] = out_f8[g];
      assign est_far[g*CAR_FREQ_FAR_W+:CAR_FREQ_FAR_W] = out_far[g];
    end
  endgenerate

endmodule
