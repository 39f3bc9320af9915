module tkd_car_apsk (
    clk,
    rst_n,
    in_y,
    in_valid,
    in_lane,
    in_symbol,
    in_index,
    in_hold,
    in_enter,
    in_first,
    in_end,
    in_ring12,
    in_ring16,
    est_ready,
    est_omega12,
    est_omega16,
    est_theta
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  localparam HIST_ENTRY_W = CAR_ANGLE_W + 2;
  localparam ADDR_W = 3;
  localparam ST_IDLE = 3'd0;
  localparam ST_READ = 3'd1;
  localparam ST_WAIT = 3'd2;
  localparam ST_ISSUE = 3'd3;
  localparam ST_ANGLE = 3'd4;
  localparam ST_CHAIN = 3'd5;
  localparam ST_STORE = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire [TKD_CPX_W-1:0] in_y;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_symbol;
  input wire [7:0] in_index;
  input wire in_hold;
  input wire in_enter;
  input wire in_first;
  input wire in_end;
  input wire [CAR_RING_SQ_W-1:0] in_ring12;
  input wire [CAR_RING_SQ_W-1:0] in_ring16;
  output reg [TKD_LANES-1:0] est_ready;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_omega12;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_omega16;
  output wire [TKD_LANES*CAR_POWERS*CAR_ANGLE_W-1:0] est_theta;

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

  always @(*) begin
    pow_sum = {1'b0, pow_re2} + {1'b0, pow_im2} + (1 << 13);
  end

  wire apsk_power_unused = ^{pow_sum[2*TKD_SMP_W:CAR_Q_W+14], pow_sum[13:0]};

  always @(posedge clk) begin
    pow_re2 <= $signed(in_y[TKD_SMP_W-1:0]) * $signed(in_y[TKD_SMP_W-1:0]);
    pow_im2 <= $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]) * $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]);
    pow_q[15] <= pow_sum[CAR_Q_W+13:14];
    for (i = 16; i <= 29; i = i + 1) begin
      pow_q[i] <= pow_q[i-1];
    end
    sym_angle[29] <= sym_angle_s28;
    sym_angle[30] <= sym_angle[29];
    sym_angle[31] <= sym_angle[30];
  end

  // y^2, y^4 and y^8, each complex product rounded by 15 bits and saturated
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
  reg [TKD_CPX_W-1:0] pw_y2[15:31];
  reg [TKD_CPX_W-1:0] pw_y4[17:31];
  reg [TKD_CPX_W-1:0] pw_y8[19:31];

  always @(posedge clk) begin
    pw_rr[0] <= $signed(in_y[TKD_SMP_W-1:0]) * $signed(in_y[TKD_SMP_W-1:0]);
    pw_ii[0] <= $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]) * $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]);
    pw_ri[0] <= $signed(in_y[TKD_SMP_W-1:0]) * $signed(in_y[TKD_CPX_W-1:TKD_SMP_W]);
    pw_y2[15] <= round_pair({pw_rr[0][2*TKD_SMP_W-1], pw_rr[0]} - {pw_ii[0][2*TKD_SMP_W-1], pw_ii[0]},
                            {pw_ri[0], 1'b0});
    pw_rr[1] <= $signed(pw_y2[15][TKD_SMP_W-1:0]) * $signed(pw_y2[15][TKD_SMP_W-1:0]);
    pw_ii[1] <= $signed(pw_y2[15][TKD_CPX_W-1:TKD_SMP_W]) * $signed(pw_y2[15][TKD_CPX_W-1:TKD_SMP_W]);
    pw_ri[1] <= $signed(pw_y2[15][TKD_SMP_W-1:0]) * $signed(pw_y2[15][TKD_CPX_W-1:TKD_SMP_W]);
    pw_y4[17] <= round_pair({pw_rr[1][2*TKD_SMP_W-1], pw_rr[1]} - {pw_ii[1][2*TKD_SMP_W-1], pw_ii[1]},
                            {pw_ri[1], 1'b0});
    pw_rr[2] <= $signed(pw_y4[17][TKD_SMP_W-1:0]) * $signed(pw_y4[17][TKD_SMP_W-1:0]);
    pw_ii[2] <= $signed(pw_y4[17][TKD_CPX_W-1:TKD_SMP_W]) * $signed(pw_y4[17][TKD_CPX_W-1:TKD_SMP_W]);
    pw_ri[2] <= $signed(pw_y4[17][TKD_SMP_W-1:0]) * $signed(pw_y4[17][TKD_CPX_W-1:TKD_SMP_W]);
    pw_y8[19] <= round_pair({pw_rr[2][2*TKD_SMP_W-1], pw_rr[2]} - {pw_ii[2][2*TKD_SMP_W-1], pw_ii[2]},
                            {pw_ri[2], 1'b0});
    for (i = 16; i <= 31; i = i + 1) begin
      pw_y2[i] <= pw_y2[i-1];
    end
    for (i = 18; i <= 31; i = i + 1) begin
      pw_y4[i] <= pw_y4[i-1];
    end
    for (i = 20; i <= 31; i = i + 1) begin
      pw_y8[i] <= pw_y8[i-1];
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
  reg [CAR_Q_W-1:0] h2_q;
  reg [CAR_Q_W-1:0] h2_power;
  reg [CAR_RING_SQ_W-1:0] h2_ring12;
  reg [CAR_RING_SQ_W-1:0] h2_ring16;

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
    h2_q <= pow_q[29];
    h2_power <= h1_power;
    h2_ring12 <= in_ring12;
    h2_ring16 <= in_ring16;
  end

  // h2: gate products P rnd((ra + rb)^2, 16)
  reg h3_valid;
  reg [TKD_LANE_W-1:0] h3_lane;
  reg h3_symbol;
  reg h3_hold;
  reg h3_enter;
  reg h3_first;
  reg h3_end;
  reg [CAR_Q_W-1:0] h3_q;
  reg [CAR_Q_W+CAR_RING_SQ_W-1:0] h3_gate12;
  reg [CAR_Q_W+CAR_RING_SQ_W-1:0] h3_gate16;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h3_valid <= 1'b0;
    end else begin
      h3_valid <= h2_valid;
    end
  end

  always @(posedge clk) begin
    h3_lane <= h2_lane;
    h3_symbol <= h2_symbol;
    h3_hold <= h2_hold;
    h3_enter <= h2_enter;
    h3_first <= h2_first;
    h3_end <= h2_end;
    h3_q <= h2_q;
    h3_gate12 <= h2_power * h2_ring12;
    h3_gate16 <= h2_power * h2_ring16;
  end

  // h3: thresholds, gates, lag history and lagged angle differences
  reg [CAR_GATE_W-1:0] gate_thr12[0:TKD_LANES-1];
  reg [CAR_GATE_W-1:0] gate_thr16[0:TKD_LANES-1];
  reg [4:0] lag_count[0:TKD_LANES-1];
  reg [CAR_LAG_HIST*HIST_ENTRY_W-1:0] lag_hist[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] acc_used;

  reg [CAR_GATE_W-1:0] h3_thr12;
  reg [CAR_GATE_W-1:0] h3_thr16;
  reg [4:0] h3_count;
  reg [CAR_LAG_HIST*HIST_ENTRY_W-1:0] h3_hist;
  reg h3_accumulate;
  reg h3_g12;
  reg h3_g16;
  reg [CAR_ACCS-1:0] h3_pair;
  reg [CAR_ACCS*CAR_ANGLE_W-1:0] h3_phase;
  reg [CAR_ANGLE_W-1:0] lag_angle;
  reg [CAR_ANGLE_W-1:0] lag_diff;
  reg lag_g12;
  reg lag_g16;
  reg [CAR_Q_W+CAR_RING_SQ_W:0] thr_sum12;
  reg [CAR_Q_W+CAR_RING_SQ_W:0] thr_sum16;

  always @(*) begin
    thr_sum12 = {1'b0, h3_gate12} + (1 << 13);
    thr_sum16 = {1'b0, h3_gate16} + (1 << 13);
    h3_thr12 = h3_enter ? thr_sum12[CAR_Q_W+CAR_RING_SQ_W-1:14] : gate_thr12[h3_lane];
    h3_thr16 = h3_enter ? thr_sum16[CAR_Q_W+CAR_RING_SQ_W-1:14] : gate_thr16[h3_lane];
    h3_count = h3_enter ? 5'd0 : lag_count[h3_lane];
    h3_hist = lag_hist[h3_lane];
    h3_accumulate = h3_valid && h3_symbol && h3_hold;
    h3_g12 = {4'd0, h3_q} >= h3_thr12;
    h3_g16 = {4'd0, h3_q} >= h3_thr16;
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
      h3_pair[m] = (h3_count >= (5'd1 << m)) && h3_g12 && lag_g12;
      h3_pair[CAR_LAGS+m] = (h3_count >= (5'd1 << m)) && h3_g16 && lag_g16;
      h3_phase[CAR_ANGLE_W*m+:CAR_ANGLE_W] = (lag_diff << 3) + (lag_diff << 2);
      h3_phase[CAR_ANGLE_W*(CAR_LAGS+m)+:CAR_ANGLE_W] = lag_diff << 4;
    end
  end

  wire apsk_thr_unused = ^{thr_sum12[CAR_Q_W+CAR_RING_SQ_W], thr_sum12[13:0], thr_sum16[CAR_Q_W+CAR_RING_SQ_W],
                           thr_sum16[13:0]};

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
      lag_count[h3_lane] <= h3_count;
      if (h3_accumulate) begin
        lag_hist[h3_lane] <= {h3_hist[0+:(CAR_LAG_HIST-1)*HIST_ENTRY_W], h3_g16, h3_g12, sym_angle[31]};
        if (h3_count != 5'd16) begin
          lag_count[h3_lane] <= h3_count + 5'd1;
        end
      end
    end
  end

  // block sums of y^2, y^4 and y^8, restarted by the first block symbol
  integer p;
  reg [2*CAR_POWERS*CAR_POW_W-1:0] pow_acc[0:TKD_LANES-1];
  reg [2*CAR_POWERS*CAR_POW_W-1:0] h3_pow_base;
  reg [2*CAR_POWERS*CAR_POW_W-1:0] h3_pow_next;
  reg [CAR_POWERS*TKD_CPX_W-1:0] h3_pow_terms;

  always @(*) begin
    h3_pow_base = (h3_count == 5'd0) ? {2 * CAR_POWERS * CAR_POW_W{1'b0}} : pow_acc[h3_lane];
    h3_pow_terms = {pw_y8[31], pw_y4[31], pw_y2[31]};
    for (p = 0; p < 2 * CAR_POWERS; p = p + 1) begin
      h3_pow_next[CAR_POW_W*p+:CAR_POW_W] = h3_pow_base[CAR_POW_W*p+:CAR_POW_W]
          + {{CAR_POW_W - TKD_SMP_W{h3_pow_terms[TKD_SMP_W*p+TKD_SMP_W-1]}}, h3_pow_terms[TKD_SMP_W*p+:TKD_SMP_W]};
    end
  end

  always @(posedge clk) begin
    if (h3_accumulate) begin
      pow_acc[h3_lane] <= h3_pow_next;
    end
  end

  // accumulator word, read at h3 and written at h5
  reg h4_valid;
  reg [TKD_LANE_W-1:0] h4_lane;
  reg h4_accumulate;
  reg h4_start;
  reg h4_end;
  reg [CAR_ACCS-1:0] h4_pair;
  reg [CAR_ACCS*CAR_ANGLE_W-1:0] h4_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h4_valid <= 1'b0;
    end else begin
      h4_valid <= h3_valid;
    end
  end

  always @(posedge clk) begin
    h4_lane <= h3_lane;
    h4_accumulate <= h3_accumulate;
    h4_start <= h3_count == 5'd0;
    h4_end <= h3_end;
    h4_pair <= h3_pair;
    h4_phase <= h3_phase;
  end

  // h4: unit vectors from the rotator table at phase b << 16
  wire [14:0] unit_direct[0:CAR_ACCS-1];
  wire [14:0] unit_mirror[0:CAR_ACCS-1];

  genvar r;
  generate
    for (r = 0; r < CAR_ACCS; r = r + 1) begin : g_unit
      tkd_cos_rom u_direct (
          .index(h4_phase[CAR_ANGLE_W*r+4+:10]),
          .value(unit_direct[r])
      );
      tkd_cos_rom u_mirror (
          .index(~h4_phase[CAR_ANGLE_W*r+4+:10]),
          .value(unit_mirror[r])
      );
      wire apsk_unit_unused = ^h4_phase[CAR_ANGLE_W*r+:4];
    end
  endgenerate

  reg signed [TKD_SMP_W-1:0] unit_cos[0:CAR_ACCS-1];
  reg signed [TKD_SMP_W-1:0] unit_sin[0:CAR_ACCS-1];
  reg signed [TKD_SMP_W-5:0] h5_cos[0:CAR_ACCS-1];
  reg signed [TKD_SMP_W-5:0] h5_sin[0:CAR_ACCS-1];

  always @(*) begin
    for (m = 0; m < CAR_ACCS; m = m + 1) begin
      case (h4_phase[CAR_ANGLE_W*m+14+:2])
        2'd0: begin
          unit_cos[m] = {1'b0, unit_direct[m]};
          unit_sin[m] = {1'b0, unit_mirror[m]};
        end
        2'd1: begin
          unit_cos[m] = -$signed({1'b0, unit_mirror[m]});
          unit_sin[m] = {1'b0, unit_direct[m]};
        end
        2'd2: begin
          unit_cos[m] = -$signed({1'b0, unit_direct[m]});
          unit_sin[m] = -$signed({1'b0, unit_mirror[m]});
        end
        default: begin
          unit_cos[m] = {1'b0, unit_mirror[m]};
          unit_sin[m] = -$signed({1'b0, unit_direct[m]});
        end
      endcase
    end
  end

  // c >> 4 and s >> 4
  always @(posedge clk) begin
    for (m = 0; m < CAR_ACCS; m = m + 1) begin
      if (h4_pair[m]) begin
        h5_cos[m] <= unit_cos[m][TKD_SMP_W-1:4];
        h5_sin[m] <= unit_sin[m][TKD_SMP_W-1:4];
      end else begin
        h5_cos[m] <= {TKD_SMP_W - 4{1'b0}};
        h5_sin[m] <= {TKD_SMP_W - 4{1'b0}};
      end
    end
  end

  reg h5_valid;
  reg [TKD_LANE_W-1:0] h5_lane;
  reg h5_accumulate;
  reg h5_start;
  reg h5_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h5_valid <= 1'b0;
    end else begin
      h5_valid <= h4_valid;
    end
  end

  always @(posedge clk) begin
    h5_lane <= h4_lane;
    h5_accumulate <= h4_accumulate;
    h5_start <= h4_start;
    h5_end <= h4_end;
  end

  // h5: accumulate and write back
  // A read misses the write made in its own cycle, so a word of the same lane
  // written two cycles earlier is taken from the bypass register.
  wire ram_re;
  wire [ADDR_W-1:0] ram_raddr;
  wire [CAR_APSK_WORD_W-1:0] ram_rdata;
  reg [CAR_APSK_WORD_W-1:0] acc_base;
  reg [CAR_APSK_WORD_W-1:0] acc_next;
  reg bypass_valid_d1;
  reg bypass_valid_d2;
  reg [TKD_LANE_W-1:0] bypass_lane_d1;
  reg [TKD_LANE_W-1:0] bypass_lane_d2;
  reg [CAR_APSK_WORD_W-1:0] bypass_word_d1;
  reg [CAR_APSK_WORD_W-1:0] bypass_word_d2;
  wire acc_write = h5_valid && h5_accumulate;

  always @(*) begin
    if (h5_start) begin
      acc_base = {CAR_APSK_WORD_W{1'b0}};
    end else if (bypass_valid_d2 && bypass_lane_d2 == h5_lane) begin
      acc_base = bypass_word_d2;
    end else begin
      acc_base = ram_rdata;
    end
    for (m = 0; m < CAR_ACCS; m = m + 1) begin
      acc_next[2*CAR_ACC_W*m+:CAR_ACC_W] = acc_base[2*CAR_ACC_W*m+:CAR_ACC_W]
          + {{CAR_ACC_W - TKD_SMP_W + 4{h5_cos[m][TKD_SMP_W-5]}}, h5_cos[m]};
      acc_next[2*CAR_ACC_W*m+CAR_ACC_W+:CAR_ACC_W] = acc_base[2*CAR_ACC_W*m+CAR_ACC_W+:CAR_ACC_W]
          + {{CAR_ACC_W - TKD_SMP_W + 4{h5_sin[m][TKD_SMP_W-5]}}, h5_sin[m]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid_d1 <= 1'b0;
      bypass_valid_d2 <= 1'b0;
    end else begin
      bypass_valid_d1 <= acc_write;
      bypass_valid_d2 <= bypass_valid_d1;
    end
  end

  always @(posedge clk) begin
    bypass_lane_d1 <= h5_lane;
    bypass_word_d1 <= acc_next;
    bypass_lane_d2 <= bypass_lane_d1;
    bypass_word_d2 <= bypass_word_d1;
  end

  // final estimate, one lane at a time, lowest lane first
  reg [2:0] est_state;
  reg [TKD_LANES-1:0] est_pending;
  reg [TKD_LANE_W-1:0] est_lane;
  reg [1:0] est_wait;
  reg [3:0] est_issue;
  reg [4:0] est_angle_wait;
  reg [CAR_APSK_WORD_W-1:0] est_word;
  reg [CAR_ANGLE_W-1:0] est_v[0:CAR_VECTORS-1];
  reg [2*CAR_POWERS*CAR_POW_W-1:0] est_pow;
  reg [CAR_POWERS*CAR_ANGLE_W-1:0] est_out_phase[0:TKD_LANES-1];
  reg [3:0] est_collect;
  reg [2:0] est_step;
  reg [1:0] est_phase;
  reg signed [CAR_EST_W-1:0] est_w12;
  reg signed [CAR_EST_W-1:0] est_w16;
  reg [CAR_PHASE_W-1:0] est_out12[0:TKD_LANES-1];
  reg [CAR_PHASE_W-1:0] est_out16[0:TKD_LANES-1];
  reg [TKD_LANE_W-1:0] est_next;
  wire est_read = (est_state == ST_READ) && !h3_accumulate;

  always @(*) begin
    est_next = {TKD_LANE_W{1'b0}};
    for (i = TKD_LANES - 1; i >= 0; i = i - 1) begin
      if (est_pending[i]) begin
        est_next = i[TKD_LANE_W-1:0];
      end
    end
  end

  assign ram_re = h3_accumulate || est_read;
  assign ram_raddr = h3_accumulate ? h3_lane : est_lane;

  tkd_ram_1r1w #(
      .WIDTH(CAR_APSK_WORD_W),
      .DEPTH(TKD_LANES)
  ) u_acc_ram (
      .clk(clk),
      .we(acc_write),
      .waddr(h5_lane),
      .wdata(acc_next),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // normalized vector est_issue: ten APSK accumulators, then the three power sums
  reg signed [CAR_POW_W-1:0] norm_re;
  reg signed [CAR_POW_W-1:0] norm_im;
  reg [4:0] norm_shift;
  reg signed [CAR_POW_W-1:0] norm_re_shifted;
  reg signed [CAR_POW_W-1:0] norm_im_shifted;
  reg [TKD_CPX_W-1:0] norm_vector;
  reg [3:0] norm_power;

  always @(*) begin
    norm_power = est_issue - CAR_ACCS[3:0];
    if (est_issue < CAR_ACCS) begin
      norm_re = {{CAR_POW_W - CAR_ACC_W{est_word[2*CAR_ACC_W*est_issue+CAR_ACC_W-1]}},
                 est_word[2*CAR_ACC_W*est_issue+:CAR_ACC_W]};
      norm_im = {{CAR_POW_W - CAR_ACC_W{est_word[2*CAR_ACC_W*est_issue+2*CAR_ACC_W-1]}},
                 est_word[2*CAR_ACC_W*est_issue+CAR_ACC_W+:CAR_ACC_W]};
    end else begin
      norm_re = est_pow[2*CAR_POW_W*norm_power+:CAR_POW_W];
      norm_im = est_pow[2*CAR_POW_W*norm_power+CAR_POW_W+:CAR_POW_W];
    end
    norm_shift = 5'd0;
    for (i = CAR_POW_W - 2; i >= TKD_SMP_W - 1; i = i - 1) begin
      if (norm_shift == 5'd0 && (norm_re[i] != norm_re[CAR_POW_W-1] || norm_im[i] != norm_im[CAR_POW_W-1])) begin
        norm_shift = i[4:0] - 5'd14;
      end
    end
    norm_re_shifted = norm_re >>> norm_shift;
    norm_im_shifted = norm_im >>> norm_shift;
    norm_vector = {norm_im_shifted[TKD_SMP_W-1:0], norm_re_shifted[TKD_SMP_W-1:0]};
  end

  wire apsk_norm_unused = ^{norm_re_shifted[CAR_POW_W-1:TKD_SMP_W], norm_im_shifted[CAR_POW_W-1:TKD_SMP_W]};

  reg [TKD_CPX_W-1:0] est_vector;
  wire [CAR_ANGLE_W-1:0] est_angle;

  always @(posedge clk) begin
    est_vector <= norm_vector;
  end

  tkd_car_cordic u_est_cordic (
      .clk(clk),
      .in_x(est_vector),
      .out_angle(est_angle)
  );

  // lag chains of both orders, three cycles per lag
  reg signed [CAR_EST_W+9:0] chain_p12;
  reg signed [CAR_EST_W+9:0] chain_p16;
  reg signed [CAR_ANGLE_W-1:0] chain_d16;
  reg signed [CAR_ANGLE_W+17:0] chain_inc12;
  reg signed [CAR_EST_W-1:0] chain_wide12;
  reg signed [CAR_EST_W-1:0] chain_round12;
  reg signed [CAR_EST_W+9:0] chain_w12_wide;
  reg signed [CAR_EST_W+9:0] chain_w16_wide;

  always @(*) begin
    chain_w12_wide = {{10{est_w12[CAR_EST_W-1]}}, est_w12};
    chain_w16_wide = {{10{est_w16[CAR_EST_W-1]}}, est_w16};
    chain_wide12 = {{CAR_EST_W - CAR_ANGLE_W - 18{chain_inc12[CAR_ANGLE_W+17]}}, chain_inc12};
    if (est_step == 3'd0) begin
      chain_round12 = chain_wide12;
    end else begin
      chain_round12 = (chain_wide12 + $signed({{CAR_EST_W - 1{1'b0}}, 1'b1} << (est_step - 3'd1))) >>> est_step;
    end
  end

  function [CAR_PHASE_W-1:0] sat32;
    input signed [CAR_EST_W-1:0] value;
    begin
      if (value > $signed({{CAR_EST_W - CAR_PHASE_W + 1{1'b0}}, {CAR_PHASE_W - 1{1'b1}}})) begin
        sat32 = {1'b0, {CAR_PHASE_W - 1{1'b1}}};
      end else if (value < -$signed({{CAR_EST_W - CAR_PHASE_W{1'b0}}, 1'b1, {CAR_PHASE_W - 1{1'b0}}})) begin
        sat32 = {1'b1, {CAR_PHASE_W - 1{1'b0}}};
      end else begin
        sat32 = value[CAR_PHASE_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_state <= ST_IDLE;
      est_pending <= {TKD_LANES{1'b0}};
      est_ready <= {TKD_LANES{1'b0}};
      est_lane <= {TKD_LANE_W{1'b0}};
      est_wait <= 2'd0;
      est_issue <= 4'd0;
      est_angle_wait <= 5'd0;
      est_collect <= 4'd0;
      est_step <= 3'd0;
      est_phase <= 2'd0;
    end else begin
      case (est_state)
        ST_IDLE: begin
          if (|est_pending) begin
            est_lane <= est_next;
            est_state <= ST_READ;
          end
        end
        ST_READ: begin
          if (est_read) begin
            est_pending[est_lane] <= 1'b0;
            est_wait <= 2'd2;
            est_state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          est_wait <= est_wait - 2'd1;
          if (est_wait == 2'd1) begin
            est_issue <= 4'd0;
            est_state <= ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          est_issue <= est_issue + 4'd1;
          if (est_issue == CAR_VECTORS - 1) begin
            est_angle_wait <= CAR_CORDIC_STAGES[4:0] + 5'd1 - CAR_VECTORS[4:0];
            est_collect <= 4'd0;
            est_state <= ST_ANGLE;
          end
        end
        ST_ANGLE: begin
          if (est_angle_wait != 5'd0) begin
            est_angle_wait <= est_angle_wait - 5'd1;
          end else begin
            est_collect <= est_collect + 4'd1;
            if (est_collect == CAR_VECTORS - 1) begin
              est_step <= 3'd0;
              est_phase <= 2'd0;
              est_state <= ST_CHAIN;
            end
          end
        end
        ST_CHAIN: begin
          est_phase <= (est_phase == 2'd2) ? 2'd0 : est_phase + 2'd1;
          if (est_phase == 2'd2) begin
            est_step <= est_step + 3'd1;
            if (est_step == CAR_LAGS - 1) begin
              est_state <= ST_STORE;
            end
          end
        end
        default: begin
          est_ready[est_lane] <= 1'b1;
          est_state <= ST_IDLE;
        end
      endcase
      if (h5_valid && h5_end) begin
        est_pending[h5_lane] <= 1'b1;
      end
      if (h3_valid && (h3_enter || h3_first)) begin
        est_ready[h3_lane] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (est_state == ST_WAIT && est_wait == 2'd1) begin
      est_word <= acc_used[est_lane] ? ram_rdata : {CAR_APSK_WORD_W{1'b0}};
      est_pow <= acc_used[est_lane] ? pow_acc[est_lane] : {2 * CAR_POWERS * CAR_POW_W{1'b0}};
    end
    if (est_state == ST_ANGLE && est_angle_wait == 5'd0) begin
      est_v[est_collect] <= est_angle;
    end
    if (est_state == ST_ANGLE) begin
      est_w12 <= {CAR_EST_W{1'b0}};
      est_w16 <= {CAR_EST_W{1'b0}};
    end
    if (est_state == ST_CHAIN) begin
      case (est_phase)
        2'd0: begin
          // M L w with M L = 12 << l or 16 << l
          chain_p12 <= (chain_w12_wide <<< ({1'b0, est_step} + 4'd3)) + (chain_w12_wide <<< ({1'b0, est_step} + 4'd2));
          chain_p16 <= chain_w16_wide <<< ({1'b0, est_step} + 4'd4);
        end
        2'd1: begin
          chain_d16 <= est_v[CAR_LAGS+{1'b0, est_step}] - chain_p16[35:20];
          chain_inc12 <= $signed(est_v[{1'b0, est_step}] - chain_p12[35:20]) * $signed({1'b0, CAR_RECIP12});
        end
        default: begin
          est_w12 <= est_w12 + chain_round12;
          est_w16 <= est_w16 + ($signed({{CAR_EST_W - CAR_ANGLE_W{chain_d16[CAR_ANGLE_W-1]}}, chain_d16})
                               <<< (5'd16 - {2'd0, est_step}));
        end
      endcase
    end
    if (est_state == ST_STORE) begin
      est_out12[est_lane] <= sat32(est_w12);
      est_out16[est_lane] <= sat32(est_w16);
      est_out_phase[est_lane] <= {est_v[CAR_ACCS+2], est_v[CAR_ACCS+1] - CAR_HALF_TURN, est_v[CAR_ACCS]};
    end
  end

  wire apsk_chain_unused = ^{chain_p12[CAR_EST_W+9:36], chain_p12[19:0], chain_p16[CAR_EST_W+9:36],
                             chain_p16[19:0]};

  genvar l;
  generate
    for (l = 0; l < TKD_LANES; l = l + 1) begin : g_est
      assign est_omega12[CAR_PHASE_W*l+:CAR_PHASE_W] = est_out12[l];
      assign est_omega16[CAR_PHASE_W*l+:CAR_PHASE_W] = est_out16[l];
      assign est_theta[CAR_POWERS*CAR_ANGLE_W*l+:CAR_POWERS*CAR_ANGLE_W] = est_out_phase[l];
    end
  endgenerate

endmodule
