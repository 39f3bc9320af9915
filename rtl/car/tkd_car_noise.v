module tkd_car_noise (
    clk,
    rst_n,
    req_set,
    req_lane,
    req_epoch,
    req_bank,
    req_shift,
    tap_lane,
    tap_coef,
    out_valid,
    out_lane,
    out_epoch,
    out_mant,
    out_exp
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_car_defs.vh"

  localparam STATE_IDLE = 2'd0;
  localparam STATE_LOAD = 2'd1;
  localparam STATE_RUN = 2'd2;
  localparam STATE_DRAIN = 2'd3;
  localparam DRAIN_CYCLES = 4'd11;
  localparam HALF_W = 18;
  localparam GAIN_LOW_W = 29;

  input wire clk;
  input wire rst_n;
  input wire req_set;
  input wire [TKD_LANE_W-1:0] req_lane;
  input wire [TKD_EPOCH_W-1:0] req_epoch;
  input wire [TKD_BANK_W-1:0] req_bank;
  input wire [TKD_HS_SHIFT_W-1:0] req_shift;
  output wire [TKD_LANE_W-1:0] tap_lane;
  input wire [CAR_TAPS*2*CAR_COEF_W-1:0] tap_coef;
  output reg out_valid;
  output reg [TKD_LANE_W-1:0] out_lane;
  output reg [TKD_EPOCH_W-1:0] out_epoch;
  output reg [TKD_EQG_MANT_W-1:0] out_mant;
  output reg [TKD_EQG_EXP_W-1:0] out_exp;

  integer i;

  // requests, served lowest lane first
  reg [TKD_LANES-1:0] noise_pending;
  reg [TKD_EPOCH_W-1:0] noise_req_epoch[0:TKD_LANES-1];
  reg [TKD_BANK_W-1:0] noise_req_bank[0:TKD_LANES-1];
  reg [TKD_HS_SHIFT_W-1:0] noise_req_shift[0:TKD_LANES-1];
  reg [1:0] noise_state;
  reg [TKD_LANE_W-1:0] noise_lane;
  reg [TKD_EPOCH_W-1:0] noise_epoch;
  reg [TKD_BANK_W-1:0] noise_bank;
  reg [TKD_HS_SHIFT_W-1:0] noise_shift;
  reg [TKD_LANE_W-1:0] noise_next;
  reg noise_any;
  reg [3:0] noise_drain;

  always @(*) begin
    noise_any = |noise_pending;
    noise_next = {TKD_LANE_W{1'b0}};
    for (i = TKD_LANES - 1; i >= 0; i = i - 1) begin
      if (noise_pending[i]) begin
        noise_next = i[TKD_LANE_W-1:0];
      end
    end
  end

  assign tap_lane = noise_lane;

  // pair sequencer over lag l and first index m
  reg [CAR_LAG_W-1:0] seq_lag;
  reg [CAR_LAG_W-1:0] seq_index;
  wire [CAR_LAG_W-1:0] seq_span = 4'd11 - seq_lag;
  wire seq_second = (seq_index + 4'd1) <= seq_span;
  wire seq_lag_end = (seq_index + 4'd2) > seq_span;
  wire seq_done = seq_lag_end && (seq_lag == 4'd11);
  reg [CAR_TAPS*2*CAR_COEF_W-1:0] noise_taps;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_state <= STATE_IDLE;
      noise_pending <= {TKD_LANES{1'b0}};
      noise_lane <= {TKD_LANE_W{1'b0}};
      seq_lag <= {CAR_LAG_W{1'b0}};
      seq_index <= {CAR_LAG_W{1'b0}};
      noise_drain <= 4'd0;
    end else begin
      case (noise_state)
        STATE_IDLE: begin
          if (noise_any) begin
            noise_lane <= noise_next;
            noise_state <= STATE_LOAD;
          end
        end
        STATE_LOAD: begin
          noise_pending[noise_lane] <= 1'b0;
          seq_lag <= {CAR_LAG_W{1'b0}};
          seq_index <= {CAR_LAG_W{1'b0}};
          noise_state <= STATE_RUN;
        end
        STATE_RUN: begin
          if (seq_done) begin
            noise_drain <= DRAIN_CYCLES;
            noise_state <= STATE_DRAIN;
          end else if (seq_lag_end) begin
            seq_lag <= seq_lag + 4'd1;
            seq_index <= {CAR_LAG_W{1'b0}};
          end else begin
            seq_index <= seq_index + 4'd2;
          end
        end
        default: begin
          noise_drain <= noise_drain - 4'd1;
          if (noise_drain == 4'd1) begin
            noise_state <= STATE_IDLE;
          end
        end
      endcase
      if (req_set) begin
        noise_pending[req_lane] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (req_set) begin
      noise_req_epoch[req_lane] <= req_epoch;
      noise_req_bank[req_lane] <= req_bank;
      noise_req_shift[req_lane] <= req_shift;
    end
    if (noise_state == STATE_LOAD) begin
      noise_taps <= tap_coef;
      noise_epoch <= noise_req_epoch[noise_lane];
      noise_bank <= noise_req_bank[noise_lane];
      noise_shift <= noise_req_shift[noise_lane];
    end
  end

  // coefficient pairs
  function signed [CAR_COEF_W-1:0] coef;
    input [CAR_TAPS*2*CAR_COEF_W-1:0] taps;
    input [CAR_LAG_W:0] index;
    input imag;
    begin
      coef = taps[2*CAR_COEF_W*index+CAR_COEF_W*imag+:CAR_COEF_W];
    end
  endfunction

  // coefficients of the pairs, selected a stage ahead of their products
  reg nz_valid_s0;
  reg nz_last_s0;
  reg nz_end_s0;
  reg [CAR_LAG_W-1:0] nz_lag_s0;
  reg signed [CAR_COEF_W-1:0] nz_coef_s0[0:7];
  wire [CAR_LAG_W:0] pair_a = {1'b0, seq_index};
  wire [CAR_LAG_W:0] pair_b = {1'b0, seq_index} + {1'b0, seq_lag};
  wire [CAR_LAG_W:0] pair_c = {1'b0, seq_index} + 5'd1;
  wire [CAR_LAG_W:0] pair_d = {1'b0, seq_index} + {1'b0, seq_lag} + 5'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_valid_s0 <= 1'b0;
    end else begin
      nz_valid_s0 <= (noise_state == STATE_RUN);
    end
  end

  always @(posedge clk) begin
    nz_last_s0 <= seq_lag_end;
    nz_end_s0 <= seq_done;
    nz_lag_s0 <= seq_lag;
    nz_coef_s0[0] <= coef(noise_taps, pair_a, 1'b0);
    nz_coef_s0[1] <= coef(noise_taps, pair_b, 1'b0);
    nz_coef_s0[2] <= coef(noise_taps, pair_a, 1'b1);
    nz_coef_s0[3] <= coef(noise_taps, pair_b, 1'b1);
    if (seq_second) begin
      nz_coef_s0[4] <= coef(noise_taps, pair_c, 1'b0);
      nz_coef_s0[5] <= coef(noise_taps, pair_d, 1'b0);
      nz_coef_s0[6] <= coef(noise_taps, pair_c, 1'b1);
      nz_coef_s0[7] <= coef(noise_taps, pair_d, 1'b1);
    end else begin
      for (i = 4; i < 8; i = i + 1) begin
        nz_coef_s0[i] <= {CAR_COEF_W{1'b0}};
      end
    end
  end

  reg nz_valid_s1;
  reg nz_last_s1;
  reg nz_end_s1;
  reg [CAR_LAG_W-1:0] nz_lag_s1;
  reg signed [2*CAR_COEF_W+1:0] nz_prod_s1[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_valid_s1 <= 1'b0;
    end else begin
      nz_valid_s1 <= nz_valid_s0;
    end
  end

  always @(posedge clk) begin
    nz_last_s1 <= nz_last_s0;
    nz_end_s1 <= nz_end_s0;
    nz_lag_s1 <= nz_lag_s0;
    for (i = 0; i < 4; i = i + 1) begin
      nz_prod_s1[i] <= nz_coef_s0[2*i] * nz_coef_s0[2*i+1];
    end
  end

  // pair sums, then their sum
  reg nz_valid_s2;
  reg nz_last_s2;
  reg nz_end_s2;
  reg [CAR_LAG_W-1:0] nz_lag_s2;
  reg signed [2*CAR_COEF_W+2:0] nz_pair_s2[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_valid_s2 <= 1'b0;
    end else begin
      nz_valid_s2 <= nz_valid_s1;
    end
  end

  always @(posedge clk) begin
    nz_last_s2 <= nz_last_s1;
    nz_end_s2 <= nz_end_s1;
    nz_lag_s2 <= nz_lag_s1;
    nz_pair_s2[0] <= {nz_prod_s1[0][2*CAR_COEF_W+1], nz_prod_s1[0]} + {nz_prod_s1[1][2*CAR_COEF_W+1], nz_prod_s1[1]};
    nz_pair_s2[1] <= {nz_prod_s1[2][2*CAR_COEF_W+1], nz_prod_s1[2]} + {nz_prod_s1[3][2*CAR_COEF_W+1], nz_prod_s1[3]};
  end

  reg nz_valid_s3;
  reg nz_last_s3;
  reg nz_end_s3;
  reg [CAR_LAG_W-1:0] nz_lag_s3;
  reg signed [CAR_S_W-1:0] nz_sum_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_valid_s3 <= 1'b0;
    end else begin
      nz_valid_s3 <= nz_valid_s2;
    end
  end

  always @(posedge clk) begin
    nz_last_s3 <= nz_last_s2;
    nz_end_s3 <= nz_end_s2;
    nz_lag_s3 <= nz_lag_s2;
    nz_sum_s3 <= {nz_pair_s2[0][2*CAR_COEF_W+2], nz_pair_s2[0]} + {nz_pair_s2[1][2*CAR_COEF_W+2], nz_pair_s2[1]};
  end

  // S(l) accumulation
  reg signed [CAR_S_W-1:0] nz_acc;
  reg nz_valid_s4;
  reg nz_end_s4;
  reg [CAR_LAG_W-1:0] nz_lag_s4;
  reg signed [CAR_S_W-1:0] nz_s_s4;
  wire signed [CAR_S_W-1:0] nz_acc_next = nz_acc + nz_sum_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_valid_s4 <= 1'b0;
    end else begin
      nz_valid_s4 <= nz_valid_s3 && nz_last_s3;
    end
  end

  always @(posedge clk) begin
    if (noise_state == STATE_LOAD) begin
      nz_acc <= {CAR_S_W{1'b0}};
    end else if (nz_valid_s3) begin
      nz_acc <= nz_last_s3 ? {CAR_S_W{1'b0}} : nz_acc_next;
    end
    nz_s_s4 <= nz_acc_next;
    nz_lag_s4 <= nz_lag_s3;
    nz_end_s4 <= nz_end_s3;
  end

  // A(l) S(l) as two partial products
  wire signed [CAR_NOISE_COEF_W-1:0] noise_coef;

  tkd_car_noise_rom u_noise_rom (
      .bank(noise_bank),
      .lag(nz_lag_s4),
      .value(noise_coef)
  );

  reg nz_valid_s5;
  reg nz_end_s5;
  reg nz_double_s5;
  reg signed [CAR_NOISE_COEF_W+HALF_W:0] nz_low_s5;
  reg signed [CAR_NOISE_COEF_W+HALF_W-1:0] nz_high_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_valid_s5 <= 1'b0;
    end else begin
      nz_valid_s5 <= nz_valid_s4;
    end
  end

  always @(posedge clk) begin
    nz_low_s5 <= noise_coef * $signed({1'b0, nz_s_s4[HALF_W-1:0]});
    nz_high_s5 <= noise_coef * $signed(nz_s_s4[CAR_S_W-1:HALF_W]);
    nz_double_s5 <= (nz_lag_s4 != {CAR_LAG_W{1'b0}});
    nz_end_s5 <= nz_end_s4;
  end

  // A(l) S(l), doubled for l > 0, with the low half of S passed through
  reg nz_valid_s6;
  reg nz_end_s6;
  reg signed [CAR_G_W-1:0] nz_term_s6;
  reg signed [CAR_NOISE_COEF_W+HALF_W:0] nz_upper;
  reg signed [CAR_G_W-1:0] nz_term;

  always @(*) begin
    nz_upper = {nz_high_s5[CAR_NOISE_COEF_W+HALF_W-1], nz_high_s5}
             + {{HALF_W{nz_low_s5[CAR_NOISE_COEF_W+HALF_W]}}, nz_low_s5[CAR_NOISE_COEF_W+HALF_W:HALF_W]};
    nz_term = {{CAR_G_W - CAR_NOISE_COEF_W - 2 * HALF_W - 1{nz_upper[CAR_NOISE_COEF_W+HALF_W]}}, nz_upper,
               nz_low_s5[HALF_W-1:0]};
    if (nz_double_s5) begin
      nz_term = nz_term <<< 1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_valid_s6 <= 1'b0;
    end else begin
      nz_valid_s6 <= nz_valid_s5;
    end
  end

  always @(posedge clk) begin
    nz_term_s6 <= nz_term;
    nz_end_s6 <= nz_end_s5;
  end

  // G accumulation in two halves, the carry of the low half enters the high half a cycle later
  reg [GAIN_LOW_W-1:0] nz_gain_low;
  reg [CAR_G_W-GAIN_LOW_W-1:0] nz_gain_high;
  reg [GAIN_LOW_W:0] nz_low_sum;
  reg nz_valid_s7;
  reg nz_end_s7;
  reg nz_carry_s7;
  reg [CAR_G_W-GAIN_LOW_W-1:0] nz_term_high_s7;
  reg nz_done_s8;
  wire signed [CAR_G_W-1:0] nz_gain = {nz_gain_high, nz_gain_low};

  always @(*) begin
    nz_low_sum = {1'b0, nz_gain_low} + {1'b0, nz_term_s6[GAIN_LOW_W-1:0]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_valid_s7 <= 1'b0;
      nz_done_s8 <= 1'b0;
    end else begin
      nz_valid_s7 <= nz_valid_s6;
      nz_done_s8 <= nz_valid_s7 && nz_end_s7;
    end
  end

  always @(posedge clk) begin
    nz_end_s7 <= nz_end_s6;
    nz_carry_s7 <= nz_low_sum[GAIN_LOW_W];
    nz_term_high_s7 <= nz_term_s6[CAR_G_W-1:GAIN_LOW_W];
    if (noise_state == STATE_LOAD) begin
      nz_gain_low <= {GAIN_LOW_W{1'b0}};
    end else if (nz_valid_s6) begin
      nz_gain_low <= nz_low_sum[GAIN_LOW_W-1:0];
    end
    if (noise_state == STATE_LOAD) begin
      nz_gain_high <= {CAR_G_W - GAIN_LOW_W{1'b0}};
    end else if (nz_valid_s7) begin
      nz_gain_high <= nz_gain_high + nz_term_high_s7 + {{CAR_G_W - GAIN_LOW_W - 1{1'b0}}, nz_carry_s7};
    end
  end

  // exponent, then mantissa, zero for a negative G
  reg [TKD_EQG_EXP_W-1:0] nz_shift;

  always @(*) begin
    nz_shift = {TKD_EQG_EXP_W{1'b0}};
    for (i = 16; i < CAR_G_W; i = i + 1) begin
      if (nz_gain[i]) begin
        nz_shift = i[TKD_EQG_EXP_W-1:0] - 6'd15;
      end
    end
  end

  // exponent with the level shift of tkd_tim, 4^s
  localparam LEVEL_W = TKD_EQG_EXP_W + 2;
  wire signed [LEVEL_W-1:0] nz_level = $signed({2'b00, nz_shift})
      + $signed({{LEVEL_W - TKD_HS_SHIFT_W - 1{noise_shift[TKD_HS_SHIFT_W-1]}}, noise_shift, 1'b0});

  reg nz_done_s9;
  reg nz_negative_s9;
  reg [TKD_EQG_EXP_W-1:0] nz_shift_s9;
  reg signed [LEVEL_W-1:0] nz_level_s9;
  reg [CAR_G_W-2:0] nz_gain_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_done_s9 <= 1'b0;
    end else begin
      nz_done_s9 <= nz_done_s8;
    end
  end

  always @(posedge clk) begin
    nz_negative_s9 <= nz_gain[CAR_G_W-1];
    nz_shift_s9 <= nz_shift;
    nz_level_s9 <= nz_level;
    nz_gain_s9 <= nz_gain[CAR_G_W-2:0];
  end

  reg [CAR_G_W-2:0] nz_shifted;
  reg [TKD_EQG_EXP_W-1:0] nz_exp;

  // a negative exponent is taken from the mantissa
  always @(*) begin
    nz_shifted = nz_gain_s9 >> nz_shift_s9;
    nz_exp = nz_level_s9[TKD_EQG_EXP_W-1:0];
    if (nz_level_s9 < 0) begin
      nz_shifted = nz_shifted >> (-nz_level_s9);
      nz_exp = {TKD_EQG_EXP_W{1'b0}};
    end
  end

  wire noise_unused = ^nz_shifted[CAR_G_W-2:TKD_EQG_MANT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= nz_done_s9;
    end
  end

  always @(posedge clk) begin
    out_lane <= noise_lane;
    out_epoch <= noise_epoch;
    if (nz_negative_s9) begin
      out_mant <= {TKD_EQG_MANT_W{1'b0}};
      out_exp <= {TKD_EQG_EXP_W{1'b0}};
    end else begin
      out_mant <= nz_shifted[TKD_EQG_MANT_W-1:0];
      out_exp <= nz_exp;
    end
  end

endmodule
