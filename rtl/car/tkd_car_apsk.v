module tkd_car_apsk (
    clk,
    rst_n,
    in_y,
    in_yd,
    in_theta,
    in_valid,
    in_lane,
    in_symbol,
    in_index,
    in_hold,
    in_enter,
    in_first,
    in_end,
    in_check,
    in_check_first,
    in_check_last,
    in_check_ring,
    in_check_repeat,
    in_r16,
    in_r32,
    est_ready,
    est_omega12,
    est_omega16,
    est_theta,
    est_delta,
    est_inner,
    est_start
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  localparam HIST_ENTRY_W = CAR_ANGLE_W + 2;

  input wire clk;
  input wire rst_n;
  input wire [TKD_CPX_W-1:0] in_y;
  input wire [TKD_CPX_W-1:0] in_yd;
  input wire [CAR_PHASE_W-1:0] in_theta;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_symbol;
  input wire [7:0] in_index;
  input wire in_hold;
  input wire in_enter;
  input wire in_first;
  input wire in_end;
  input wire in_check;
  input wire in_check_first;
  input wire in_check_last;
  input wire in_check_ring;
  input wire in_check_repeat;
  input wire [2*CAR_RADIUS_W-1:0] in_r16;
  input wire [3*CAR_RADIUS_W-1:0] in_r32;
  output wire [TKD_LANES-1:0] est_ready;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_omega12;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_omega16;
  output wire [TKD_LANES*CAR_POWERS*CAR_ANGLE_W-1:0] est_theta;
  output wire [TKD_LANES*CAR_POWERS*CAR_ANGLE_W-1:0] est_delta;
  output wire [TKD_LANES*CAR_RINGS*CAR_ANGLE_W-1:0] est_inner;
  output wire [TKD_LANES*CAR_STEPS_W-1:0] est_start;

  integer i;
  integer m;

  // angle and power of y, aligned with the side data at h1
  wire [CAR_ANGLE_W-1:0] sym_angle_s28;

  tkd_car_cordic u_cordic (
      .clk(clk),
      .in_x(in_y),
      .out_angle(sym_angle_s28)
  );

  reg [2*TKD_SMP_W-1:0] pow_re2;
  reg [2*TKD_SMP_W-1:0] pow_im2;
  reg [CAR_Q_W-1:0] pow_q[15:29];
  reg [2*TKD_SMP_W:0] pow_sum;
  reg [CAR_ANGLE_W-1:0] sym_angle[29:31];
  reg [CAR_ANGLE_W-1:0] theta_angle[14:31];
  reg [CAR_PHASE_W-CAR_ANGLE_W+1:0] theta_round;

  always @(*) begin
    pow_sum = {1'b0, pow_re2} + {1'b0, pow_im2} + (1 << 13);
    theta_round = {1'b0, in_theta[CAR_PHASE_W-1:CAR_ANGLE_W-1]} + 1'b1;
  end

  wire apsk_power_unused = ^{pow_sum[2*TKD_SMP_W:CAR_Q_W+14], pow_sum[13:0], in_theta[CAR_ANGLE_W-2:0],
                           theta_round[CAR_PHASE_W-CAR_ANGLE_W+1], theta_round[0]};

  always @(posedge clk) begin
    pow_re2 <= $signed(in_y[TKD_SMP_W-1:0]) * $signed(in_y[TKD_SMP_W-1:0]);
    pow_im2 <= $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]) * $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]);
    pow_q[15] <= pow_sum[CAR_Q_W+13:14];
    for (i = 16; i <= 29; i = i + 1) begin
      pow_q[i] <= pow_q[i-1];
    end
    theta_angle[14] <= theta_round[CAR_PHASE_W-CAR_ANGLE_W:1];
    for (i = 15; i <= 31; i = i + 1) begin
      theta_angle[i] <= theta_angle[i-1];
    end
    sym_angle[29] <= sym_angle_s28;
    sym_angle[30] <= sym_angle[29];
    sym_angle[31] <= sym_angle[30];
  end

  // y'^2, y'^4 and y'^8 of the derotated symbol, each complex product rounded by 15 bits and saturated
  function [TKD_CPX_W-1:0] round_pair;
    input signed [2*TKD_SMP_W:0] product_re;
    input signed [2*TKD_SMP_W:0] product_im;
    reg signed [TKD_SMP_W+2:0] shift_re;
    reg signed [TKD_SMP_W+2:0] shift_im;
    begin
      shift_re = $signed({product_re[2*TKD_SMP_W], product_re[2*TKD_SMP_W:15]})
               + $signed({{TKD_SMP_W + 2{1'b0}}, product_re[14]});
      shift_im = $signed({product_im[2*TKD_SMP_W], product_im[2*TKD_SMP_W:15]})
               + $signed({{TKD_SMP_W + 2{1'b0}}, product_im[14]});
      round_pair[TKD_SMP_W-1:0] = (shift_re > 32767) ? 16'h7fff : (shift_re < -32768) ? 16'h8000
                                : shift_re[TKD_SMP_W-1:0];
      round_pair[TKD_CPX_W-1:TKD_SMP_W] = (shift_im > 32767) ? 16'h7fff : (shift_im < -32768) ? 16'h8000
                                        : shift_im[TKD_SMP_W-1:0];
    end
  endfunction

  reg signed [2*TKD_SMP_W-1:0] pw_rr[0:2];
  reg signed [2*TKD_SMP_W-1:0] pw_ii[0:2];
  reg signed [2*TKD_SMP_W-1:0] pw_ri[0:2];
  reg [TKD_CPX_W-1:0] pw_y2[20:31];
  reg [TKD_CPX_W-1:0] pw_y4[22:31];
  reg [TKD_CPX_W-1:0] pw_y8[24:31];

  always @(posedge clk) begin
    pw_rr[0] <= $signed(in_yd[TKD_SMP_W-1:0]) * $signed(in_yd[TKD_SMP_W-1:0]);
    pw_ii[0] <= $signed(in_yd[TKD_CPX_W-1:TKD_SMP_W]) * $signed(in_yd[TKD_CPX_W-1:TKD_SMP_W]);
    pw_ri[0] <= $signed(in_yd[TKD_SMP_W-1:0]) * $signed(in_yd[TKD_CPX_W-1:TKD_SMP_W]);
    pw_y2[20] <= round_pair({pw_rr[0][2*TKD_SMP_W-1], pw_rr[0]} - {pw_ii[0][2*TKD_SMP_W-1], pw_ii[0]},
                            {pw_ri[0], 1'b0});
    pw_rr[1] <= $signed(pw_y2[20][TKD_SMP_W-1:0]) * $signed(pw_y2[20][TKD_SMP_W-1:0]);
    pw_ii[1] <= $signed(pw_y2[20][TKD_CPX_W-1:TKD_SMP_W]) * $signed(pw_y2[20][TKD_CPX_W-1:TKD_SMP_W]);
    pw_ri[1] <= $signed(pw_y2[20][TKD_SMP_W-1:0]) * $signed(pw_y2[20][TKD_CPX_W-1:TKD_SMP_W]);
    pw_y4[22] <= round_pair({pw_rr[1][2*TKD_SMP_W-1], pw_rr[1]} - {pw_ii[1][2*TKD_SMP_W-1], pw_ii[1]},
                            {pw_ri[1], 1'b0});
    pw_rr[2] <= $signed(pw_y4[22][TKD_SMP_W-1:0]) * $signed(pw_y4[22][TKD_SMP_W-1:0]);
    pw_ii[2] <= $signed(pw_y4[22][TKD_CPX_W-1:TKD_SMP_W]) * $signed(pw_y4[22][TKD_CPX_W-1:TKD_SMP_W]);
    pw_ri[2] <= $signed(pw_y4[22][TKD_SMP_W-1:0]) * $signed(pw_y4[22][TKD_CPX_W-1:TKD_SMP_W]);
    pw_y8[24] <= round_pair({pw_rr[2][2*TKD_SMP_W-1], pw_rr[2]} - {pw_ii[2][2*TKD_SMP_W-1], pw_ii[2]},
                            {pw_ri[2], 1'b0});
    for (i = 21; i <= 31; i = i + 1) begin
      pw_y2[i] <= pw_y2[i-1];
    end
    for (i = 23; i <= 31; i = i + 1) begin
      pw_y4[i] <= pw_y4[i-1];
    end
    for (i = 25; i <= 31; i = i + 1) begin
      pw_y8[i] <= pw_y8[i-1];
    end
  end

  // gate radii rnd((r1 + r2)^2, 16) of 16APSK, rnd((r2 + r3)^2, 16) and rnd((r1 + r2)^2, 16)
  // of 32APSK, from c1
  reg [3*CAR_RING_SQ_W-1:0] ring_pipe[4:29];
  reg [CAR_RADIUS_W:0] ring_sum12_s2;
  reg [CAR_RADIUS_W:0] ring_sum16_s2;
  reg [CAR_RADIUS_W:0] ring_sum4_s2;
  reg [2*CAR_RADIUS_W+1:0] ring_square12_s3;
  reg [2*CAR_RADIUS_W+1:0] ring_square16_s3;
  reg [2*CAR_RADIUS_W+1:0] ring_square4_s3;
  reg [2*CAR_RADIUS_W+2:0] ring_round12;
  reg [2*CAR_RADIUS_W+2:0] ring_round16;
  reg [2*CAR_RADIUS_W+2:0] ring_round4;

  always @(*) begin
    ring_round12 = {1'b0, ring_square12_s3} + (1 << 15);
    ring_round16 = {1'b0, ring_square16_s3} + (1 << 15);
    ring_round4 = {1'b0, ring_square4_s3} + (1 << 15);
  end

  wire ring_unused = ^{ring_round12[2*CAR_RADIUS_W+2], ring_round12[15:0], ring_round16[2*CAR_RADIUS_W+2],
                       ring_round16[15:0], ring_round4[2*CAR_RADIUS_W+2], ring_round4[15:0]};

  always @(posedge clk) begin
    ring_sum12_s2 <= {1'b0, in_r16[0+:CAR_RADIUS_W]} + {1'b0, in_r16[CAR_RADIUS_W+:CAR_RADIUS_W]};
    ring_sum16_s2 <= {1'b0, in_r32[CAR_RADIUS_W+:CAR_RADIUS_W]} + {1'b0, in_r32[2*CAR_RADIUS_W+:CAR_RADIUS_W]};
    ring_sum4_s2 <= {1'b0, in_r32[0+:CAR_RADIUS_W]} + {1'b0, in_r32[CAR_RADIUS_W+:CAR_RADIUS_W]};
    ring_square12_s3 <= ring_sum12_s2 * ring_sum12_s2;
    ring_square16_s3 <= ring_sum16_s2 * ring_sum16_s2;
    ring_square4_s3 <= ring_sum4_s2 * ring_sum4_s2;
    ring_pipe[4] <= {ring_round4[2*CAR_RADIUS_W+1:16], ring_round16[2*CAR_RADIUS_W+1:16],
                     ring_round12[2*CAR_RADIUS_W+1:16]};
    for (i = 5; i <= 29; i = i + 1) begin
      ring_pipe[i] <= ring_pipe[i-1];
    end
  end

  // h1: window power, P of the block
  reg [CAR_WINDOW_SUM_W-1:0] win_sum[0:TKD_LANES-1];
  reg [CAR_Q_W-1:0] win_power[0:TKD_LANES-1];
  reg [CAR_WINDOW_SUM_W-1:0] h1_sum;
  reg [CAR_Q_W-1:0] h1_power;
  reg [CAR_WINDOW_SUM_W-1:0] h1_next;

  always @(*) begin
    h1_sum = in_first ? {CAR_WINDOW_SUM_W{1'b0}} : win_sum[in_lane];
    h1_power = in_first ? {CAR_Q_W{1'b0}} : win_power[in_lane];
    h1_next = ((in_index == 8'd0) ? {CAR_WINDOW_SUM_W{1'b0}} : h1_sum)
            + {{CAR_WINDOW_SUM_W - CAR_Q_W{1'b0}}, pow_q[29]};
  end

  wire apsk_window_unused = ^h1_next[7:0];

  always @(posedge clk) begin
    if (in_valid) begin
      win_sum[in_lane] <= in_symbol ? h1_next : h1_sum;
      win_power[in_lane] <= (in_symbol && in_index == 8'hff) ? h1_next[CAR_WINDOW_SUM_W-1:8] : h1_power;
    end
  end

  reg h2_valid;
  reg [TKD_LANE_W-1:0] h2_lane;
  reg h2_symbol;
  reg h2_hold;
  reg h2_enter;
  reg h2_first;
  reg h2_end;
  reg h2_check;
  reg h2_check_first;
  reg h2_check_last;
  reg h2_check_ring;
  reg h2_check_repeat;
  reg [CAR_Q_W-1:0] h2_q;
  reg [CAR_Q_W-1:0] h2_power;
  reg [CAR_RING_SQ_W-1:0] h2_ring12;
  reg [CAR_RING_SQ_W-1:0] h2_ring16;
  reg [CAR_RING_SQ_W-1:0] h2_ring4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2_valid <= 1'b0;
    end else begin
      h2_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    h2_lane <= in_lane;
    h2_symbol <= in_symbol;
    h2_hold <= in_hold;
    h2_enter <= in_enter;
    h2_first <= in_first;
    h2_end <= in_end;
    h2_check <= in_check;
    h2_check_first <= in_check_first;
    h2_check_last <= in_check_last;
    h2_check_ring <= in_check_ring;
    h2_check_repeat <= in_check_repeat;
    h2_q <= pow_q[29];
    h2_power <= h1_power;
    h2_ring12 <= ring_pipe[29][0+:CAR_RING_SQ_W];
    h2_ring16 <= ring_pipe[29][CAR_RING_SQ_W+:CAR_RING_SQ_W];
    h2_ring4 <= ring_pipe[29][2*CAR_RING_SQ_W+:CAR_RING_SQ_W];
  end

  // h2: gate products P rnd((ra + rb)^2, 16)
  reg h3_valid;
  reg [TKD_LANE_W-1:0] h3_lane;
  reg h3_symbol;
  reg h3_hold;
  reg h3_enter;
  reg h3_first;
  reg h3_end;
  reg h3_check;
  reg h3_check_first;
  reg h3_check_last;
  reg h3_check_ring;
  reg h3_check_repeat;
  reg [CAR_RING_SQ_W-1:0] h3_unit12;
  reg [CAR_RING_SQ_W-1:0] h3_unit16;
  reg [CAR_RING_SQ_W-1:0] h3_unit4;
  reg [CAR_Q_W-1:0] h3_q;
  reg [CAR_Q_W+CAR_RING_SQ_W-1:0] h3_gate12;
  reg [CAR_Q_W+CAR_RING_SQ_W-1:0] h3_gate16;
  reg [CAR_Q_W+CAR_RING_SQ_W-1:0] h3_gate4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h3_valid <= 1'b0;
    end else begin
      h3_valid <= h2_valid;
    end
  end

  // the accumulator RAM address takes its own copy of the lane, loaded only
  // with a symbol so that synthesis keeps it apart, because h3_lane selects
  // every lane array here and its buffer tree made the RAM read miss the clock
  reg [TKD_LANE_W-1:0] h3_acc_lane;

  always @(posedge clk) begin
    if (h2_valid) begin
      h3_acc_lane <= h2_lane;
    end
  end

  always @(posedge clk) begin
    h3_lane <= h2_lane;
    h3_symbol <= h2_symbol;
    h3_hold <= h2_hold;
    h3_enter <= h2_enter;
    h3_first <= h2_first;
    h3_end <= h2_end;
    h3_check <= h2_check;
    h3_check_first <= h2_check_first;
    h3_check_last <= h2_check_last;
    h3_check_ring <= h2_check_ring;
    h3_check_repeat <= h2_check_repeat;
    h3_unit12 <= h2_ring12;
    h3_unit16 <= h2_ring16;
    h3_unit4 <= h2_ring4;
    h3_q <= h2_q;
    h3_gate12 <= h2_power * h2_ring12;
    h3_gate16 <= h2_power * h2_ring16;
    h3_gate4 <= h2_power * h2_ring4;
  end

  // h3: thresholds, gates, lag history and lagged angle differences
  reg [CAR_GATE_W-1:0] gate_thr12[0:TKD_LANES-1];
  reg [CAR_GATE_W-1:0] gate_thr16[0:TKD_LANES-1];
  reg [CAR_GATE_W-1:0] gate_thr4[0:TKD_LANES-1];
  reg [CAR_BLOCK_COUNT_W-1:0] block_count[0:TKD_LANES-1];
  reg [CAR_LAG_HIST*HIST_ENTRY_W-1:0] lag_hist[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] acc_used;

  reg [CAR_GATE_W-1:0] h3_thr12;
  reg [CAR_GATE_W-1:0] h3_thr16;
  reg [CAR_GATE_W-1:0] h3_thr4;
  reg [CAR_BLOCK_COUNT_W-1:0] h3_count;
  reg [1:0] h3_half;
  reg [CAR_LAG_HIST*HIST_ENTRY_W-1:0] h3_hist;
  reg h3_accumulate;
  reg h3_checking;
  reg [CAR_ACCS-1:0] h3_check_pair;
  reg [CAR_ACCS*CAR_ANGLE_W-1:0] h3_check_phase;
  reg [CAR_ANGLE_W-1:0] check_angle;
  reg h3_g12;
  reg h3_g16;
  reg [CAR_RINGS-1:0] h3_inner;
  reg h3_roll;
  reg [CAR_ACCS-1:0] h3_pair;
  reg [CAR_ACCS*CAR_ANGLE_W-1:0] h3_phase;
  reg [CAR_ANGLE_W-1:0] lag_angle;
  reg [CAR_ANGLE_W-1:0] lag_diff;
  reg lag_g12;
  reg lag_g16;
  reg [CAR_Q_W+CAR_RING_SQ_W:0] thr_sum12;
  reg [CAR_Q_W+CAR_RING_SQ_W:0] thr_sum16;
  reg [CAR_Q_W+CAR_RING_SQ_W:0] thr_sum4;

  always @(*) begin
    thr_sum12 = {1'b0, h3_gate12} + (1 << 13);
    thr_sum16 = {1'b0, h3_gate16} + (1 << 13);
    thr_sum4 = {1'b0, h3_gate4} + (1 << 13);
    h3_thr12 = h3_enter ? thr_sum12[CAR_Q_W+CAR_RING_SQ_W-1:14] : gate_thr12[h3_lane];
    h3_thr16 = h3_enter ? thr_sum16[CAR_Q_W+CAR_RING_SQ_W-1:14] : gate_thr16[h3_lane];
    h3_thr4 = h3_enter ? thr_sum4[CAR_Q_W+CAR_RING_SQ_W-1:14] : gate_thr4[h3_lane];
    h3_count = h3_enter ? {CAR_BLOCK_COUNT_W{1'b0}} : block_count[h3_lane];
    h3_half[0] = h3_count < CAR_HALF_LEN;
    h3_half[1] = h3_count >= CAR_HALF_LEN && h3_count < 2 * CAR_HALF_LEN;
    h3_hist = lag_hist[h3_lane];
    h3_accumulate = h3_valid && h3_symbol && h3_hold;
    h3_checking = h3_valid && h3_check;
    check_angle = sym_angle[31] - theta_angle[31];
    h3_check_pair = {CAR_ACCS{1'b0}};
    h3_check_phase = {CAR_ACCS * CAR_ANGLE_W{1'b0}};
    h3_check_phase[0+:CAR_ANGLE_W] = check_angle << 2;
    h3_check_phase[CAR_ANGLE_W+:CAR_ANGLE_W] = (check_angle << 3) + (check_angle << 2);
    if (h3_check_ring) begin
      h3_check_phase[2*CAR_ANGLE_W+:CAR_ANGLE_W] = check_angle << 4;
      if (h3_q < h3_unit4) begin
        h3_check_pair[0] = 1'b1;
      end else if (h3_q < h3_unit16) begin
        h3_check_pair[1] = 1'b1;
      end else begin
        h3_check_pair[2] = 1'b1;
      end
    end else begin
      h3_check_phase[2*CAR_ANGLE_W+:CAR_ANGLE_W] = (check_angle << 3) + (check_angle << 2);
      if (h3_q < h3_unit12) begin
        h3_check_pair[0] = 1'b1;
      end else begin
        h3_check_pair[2] = 1'b1;
      end
    end
    h3_g12 = {4'd0, h3_q} >= h3_thr12;
    h3_g16 = {4'd0, h3_q} >= h3_thr16;
    h3_inner = {{4'd0, h3_q} < h3_thr4, !h3_g12};
    h3_roll = h3_count[CAR_INNER_WINDOW_BITS-1:0] == {CAR_INNER_WINDOW_BITS{1'b0}}
            && h3_count[CAR_BLOCK_COUNT_W-1:CAR_INNER_WINDOW_BITS] != {CAR_BLOCK_COUNT_W - CAR_INNER_WINDOW_BITS{1'b0}};
    h3_pair = {CAR_ACCS{1'b0}};
    h3_phase = {CAR_ACCS * CAR_ANGLE_W{1'b0}};
    lag_angle = {CAR_ANGLE_W{1'b0}};
    lag_diff = {CAR_ANGLE_W{1'b0}};
    lag_g12 = 1'b0;
    lag_g16 = 1'b0;
    for (m = 0; m < CAR_LAGS; m = m + 1) begin
      lag_angle = h3_hist[HIST_ENTRY_W*((1 << m) - 1)+:CAR_ANGLE_W];
      lag_g12 = h3_hist[HIST_ENTRY_W*((1 << m) - 1)+CAR_ANGLE_W];
      lag_g16 = h3_hist[HIST_ENTRY_W*((1 << m) - 1)+CAR_ANGLE_W+1];
      lag_diff = sym_angle[31] - lag_angle;
      h3_pair[m] = (h3_count >= (1 << m)) && h3_g12 && lag_g12;
      h3_pair[CAR_LAGS+m] = (h3_count >= (1 << m)) && h3_g16 && lag_g16;
      h3_phase[CAR_ANGLE_W*m+:CAR_ANGLE_W] = (lag_diff << 3) + (lag_diff << 2);
      h3_phase[CAR_ANGLE_W*(CAR_LAGS+m)+:CAR_ANGLE_W] = lag_diff << 4;
    end
  end

  wire apsk_thr_unused = ^{thr_sum12[CAR_Q_W+CAR_RING_SQ_W], thr_sum12[13:0], thr_sum16[CAR_Q_W+CAR_RING_SQ_W],
                           thr_sum16[13:0], thr_sum4[CAR_Q_W+CAR_RING_SQ_W], thr_sum4[13:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_used <= {TKD_LANES{1'b0}};
    end else if (h3_valid) begin
      if (h3_enter || h3_first) begin
        acc_used[h3_lane] <= 1'b0;
      end
      if (h3_accumulate) begin
        acc_used[h3_lane] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (h3_valid) begin
      gate_thr12[h3_lane] <= h3_thr12;
      gate_thr16[h3_lane] <= h3_thr16;
      gate_thr4[h3_lane] <= h3_thr4;
      block_count[h3_lane] <= h3_count;
      if (h3_accumulate) begin
        lag_hist[h3_lane] <= {h3_hist[0+:(CAR_LAG_HIST-1)*HIST_ENTRY_W], h3_g16, h3_g12, sym_angle[31]};
        if (h3_count != {CAR_BLOCK_COUNT_W{1'b1}}) begin
          block_count[h3_lane] <= h3_count + 1'b1;
        end
      end
    end
  end

  // recent sums of y^2, y^4 and y^8 with a leak of 2^-8 per symbol, restarted by the first block
  // symbol, and the sums over block symbols 0 to 511 and 512 to 1023 in the accumulator word
  // A recent sum stays within the signed 24-bit range, so 24-bit adds keep it exact.
  localparam RECENT_W = 24;
  localparam RECENT_SHIFT = 8;
  integer p;
  reg [2*CAR_POWERS*RECENT_W-1:0] pow_acc[0:TKD_LANES-1];
  reg [2*CAR_POWERS*RECENT_W-1:0] h3_pow_base;
  reg [2*CAR_POWERS*RECENT_W-1:0] h3_pow_next;
  reg [CAR_POWERS*TKD_CPX_W-1:0] h3_pow_terms;
  reg signed [RECENT_W-1:0] h3_pow_part;
  reg signed [RECENT_W-1:0] h3_pow_leak;

  always @(*) begin
    h3_pow_base = (h3_count == {CAR_BLOCK_COUNT_W{1'b0}}) ? {2 * CAR_POWERS * RECENT_W{1'b0}} : pow_acc[h3_lane];
    h3_pow_terms = {pw_y8[31], pw_y4[31], pw_y2[31]};
    for (p = 0; p < 2 * CAR_POWERS; p = p + 1) begin
      h3_pow_part = h3_pow_base[RECENT_W*p+:RECENT_W];
      h3_pow_leak = h3_pow_part >>> RECENT_SHIFT;
      h3_pow_next[RECENT_W*p+:RECENT_W] = h3_pow_part - h3_pow_leak
          + {{RECENT_W - TKD_SMP_W{h3_pow_terms[TKD_SMP_W*p+TKD_SMP_W-1]}}, h3_pow_terms[TKD_SMP_W*p+:TKD_SMP_W]};
    end
  end

  always @(posedge clk) begin
    if (h3_accumulate) begin
      pow_acc[h3_lane] <= h3_pow_next;
    end
  end

  // unit vectors and accumulators
  wire acc_end_valid;
  wire [TKD_LANE_W-1:0] acc_end_lane;
  wire dump_request;
  wire [TKD_LANE_W-1:0] dump_lane;
  wire dump_grant;
  wire [CAR_APSK_WORD_W-1:0] dump_word;

  // the start check window of a lane in RUN uses the accumulator word of its block, with one ring
  // sum in each of the first three unit vector accumulators and gates at unit energy, because the
  // taps carry the decision gain
  wire start_write;
  wire [TKD_LANE_W-1:0] start_lane;
  wire [CAR_STEPS_W-1:0] start_steps;
  reg [CAR_STEPS_W-1:0] start_store[0:TKD_LANES-1];

  tkd_car_apsk_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(h3_valid),
      .in_lane(h3_acc_lane),
      .in_accumulate(h3_accumulate || h3_checking),
      .in_start(h3_checking ? h3_check_first : h3_count == {CAR_BLOCK_COUNT_W{1'b0}}),
      .in_end(h3_end),
      .in_pair(h3_checking ? h3_check_pair : h3_pair),
      .in_phase(h3_checking ? h3_check_phase : h3_phase),
      .in_half(h3_checking ? 2'b00 : h3_half),
      .in_inner(h3_checking ? {CAR_RINGS{1'b0}} : h3_inner),
      .in_roll(h3_roll && !h3_checking),
      .in_terms(h3_pow_terms),
      .in_check_last(h3_checking && h3_check_last),
      .in_check_ring(h3_check_ring),
      .in_check_repeat(h3_check_repeat),
      .end_valid(acc_end_valid),
      .end_lane(acc_end_lane),
      .start_valid(start_write),
      .start_lane(start_lane),
      .start_steps(start_steps),
      .dump_request(dump_request),
      .dump_lane(dump_lane),
      .dump_grant(dump_grant),
      .dump_word(dump_word)
  );

  always @(posedge clk) begin
    if (start_write) begin
      start_store[start_lane] <= start_steps;
    end
  end

  genvar l;
  generate
    for (l = 0; l < TKD_LANES; l = l + 1) begin : g_start
      assign est_start[CAR_STEPS_W*l+:CAR_STEPS_W] = start_store[l];
    end
  endgenerate

  wire [2*CAR_POWERS*RECENT_W-1:0] dump_recent = pow_acc[dump_lane];
  wire [2*CAR_POWERS*CAR_POW_W-1:0] dump_powers;

  genvar r;
  generate
    for (r = 0; r < 2 * CAR_POWERS; r = r + 1) begin : g_recent
      assign dump_powers[CAR_POW_W*r+:CAR_POW_W] = {{CAR_POW_W - RECENT_W{dump_recent[RECENT_W*r+RECENT_W-1]}},
                                                     dump_recent[RECENT_W*r+:RECENT_W]};
    end
  endgenerate

  // final estimates
  tkd_car_apsk_est u_est (
      .clk(clk),
      .rst_n(rst_n),
      .end_valid(acc_end_valid),
      .end_lane(acc_end_lane),
      .clear_valid(h3_valid && (h3_enter || h3_first)),
      .clear_lane(h3_lane),
      .dump_request(dump_request),
      .dump_lane(dump_lane),
      .dump_grant(dump_grant),
      .dump_word(dump_word),
      .dump_used(acc_used[dump_lane]),
      .dump_powers(dump_powers),
      .est_ready(est_ready),
      .est_omega12(est_omega12),
      .est_omega16(est_omega16),
      .est_theta(est_theta),
      .est_delta(est_delta),
      .est_inner(est_inner)
  );

endmodule
