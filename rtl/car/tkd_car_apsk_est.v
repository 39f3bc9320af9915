module tkd_car_apsk_est (
    clk,
    rst_n,
    end_valid,
    end_lane,
    clear_valid,
    clear_lane,
    dump_request,
    dump_lane,
    dump_grant,
    dump_word,
    dump_used,
    dump_powers,
    est_ready,
    est_omega12,
    est_omega16,
    est_theta,
    est_delta,
    est_inner
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  localparam ST_IDLE = 3'd0;
  localparam ST_READ = 3'd1;
  localparam ST_WAIT = 3'd2;
  localparam ST_ISSUE = 3'd3;
  localparam ST_ANGLE = 3'd4;
  localparam ST_CHAIN = 3'd5;
  localparam ST_STORE = 3'd6;
  localparam CHAIN_W = 36;
  localparam CHAIN_LAST = 3'd4;
  localparam INNER_BASE = CAR_ACC_WORD_W + CAR_HALF_WORD_W;
  localparam INNER_ISSUE = CAR_ACCS + 3 * CAR_POWERS;
  localparam NORM_STAGES = 2;
  localparam ISSUE_DEPTH = CAR_CORDIC_STAGES + NORM_STAGES;

  input wire clk;
  input wire rst_n;
  input wire end_valid;
  input wire [TKD_LANE_W-1:0] end_lane;
  input wire clear_valid;
  input wire [TKD_LANE_W-1:0] clear_lane;
  output wire dump_request;
  output wire [TKD_LANE_W-1:0] dump_lane;
  input wire dump_grant;
  input wire [CAR_APSK_WORD_W-1:0] dump_word;
  input wire dump_used;
  input wire [2*CAR_POWERS*CAR_POW_W-1:0] dump_powers;
  output reg [TKD_LANES-1:0] est_ready;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_omega12;
  output wire [TKD_LANES*CAR_PHASE_W-1:0] est_omega16;
  output wire [TKD_LANES*CAR_POWERS*CAR_ANGLE_W-1:0] est_theta;
  output wire [TKD_LANES*CAR_POWERS*CAR_ANGLE_W-1:0] est_delta;
  output wire [TKD_LANES*CAR_RINGS*CAR_ANGLE_W-1:0] est_inner;

  integer i;

  // final estimate, one lane at a time, lowest lane first
  reg [2:0] est_state;
  reg [TKD_LANES-1:0] est_pending;
  reg [TKD_LANE_W-1:0] est_lane;
  reg [1:0] est_wait;
  reg [4:0] est_issue;
  reg [ISSUE_DEPTH:0] est_issued;
  reg [CAR_APSK_WORD_W-1:0] est_word;
  reg [CAR_ANGLE_W-1:0] est_v[0:CAR_VECTORS-1];
  reg [2*CAR_POWERS*CAR_POW_W-1:0] est_pow;
  reg [CAR_POWERS*CAR_ANGLE_W-1:0] est_out_phase[0:TKD_LANES-1];
  reg [CAR_POWERS*CAR_ANGLE_W-1:0] est_out_delta[0:TKD_LANES-1];
  reg [CAR_RINGS*CAR_ANGLE_W-1:0] est_out_inner[0:TKD_LANES-1];
  reg [4:0] est_collect;
  reg [2:0] est_step;
  reg [2:0] est_phase;
  reg signed [CAR_EST_W-1:0] est_w12;
  reg signed [CAR_EST_W-1:0] est_w16;
  reg [CAR_PHASE_W-1:0] est_out12[0:TKD_LANES-1];
  reg [CAR_PHASE_W-1:0] est_out16[0:TKD_LANES-1];
  reg [TKD_LANE_W-1:0] est_next;
  wire est_read = dump_grant;

  assign dump_request = (est_state == ST_READ);
  assign dump_lane = est_lane;

  always @(*) begin
    est_next = {TKD_LANE_W{1'b0}};
    for (i = TKD_LANES - 1; i >= 0; i = i - 1) begin
      if (est_pending[i]) begin
        est_next = i[TKD_LANE_W-1:0];
      end
    end
  end


  // normalized vector est_issue: ten APSK accumulators, the three recent sums, the three
  // first-half and the three second-half sums of the powers, then the two inner ring sums
  reg signed [CAR_POW_W-1:0] norm_re;
  reg signed [CAR_POW_W-1:0] norm_im;
  reg [4:0] norm_shift;
  reg signed [CAR_POW_W-1:0] norm_re_shifted;
  reg signed [CAR_POW_W-1:0] norm_im_shifted;
  reg [TKD_CPX_W-1:0] norm_vector;
  reg [4:0] norm_power;
  reg [4:0] norm_half;
  reg [4:0] norm_ring;

  always @(*) begin
    norm_power = est_issue - CAR_ACCS[4:0];
    norm_half = est_issue - CAR_ACCS[4:0] - CAR_POWERS[4:0];
    norm_ring = est_issue - INNER_ISSUE[4:0];
    if (est_issue < CAR_ACCS) begin
      norm_re = {{CAR_POW_W - CAR_ACC_W{est_word[2*CAR_ACC_W*est_issue+CAR_ACC_W-1]}},
                 est_word[2*CAR_ACC_W*est_issue+:CAR_ACC_W]};
      norm_im = {{CAR_POW_W - CAR_ACC_W{est_word[2*CAR_ACC_W*est_issue+2*CAR_ACC_W-1]}},
                 est_word[2*CAR_ACC_W*est_issue+CAR_ACC_W+:CAR_ACC_W]};
    end else if (est_issue < CAR_ACCS + CAR_POWERS) begin
      norm_re = est_pow[2*CAR_POW_W*norm_power+:CAR_POW_W];
      norm_im = est_pow[2*CAR_POW_W*norm_power+CAR_POW_W+:CAR_POW_W];
    end else if (est_issue >= INNER_ISSUE) begin
      norm_re = {{CAR_POW_W - CAR_INNER_RECENT_W{est_word[INNER_BASE+CAR_INNER_ENTRY_W*norm_ring+CAR_INNER_RECENT_W-1]}},
                 est_word[INNER_BASE+CAR_INNER_ENTRY_W*norm_ring+:CAR_INNER_RECENT_W]};
      norm_im = {{CAR_POW_W - CAR_INNER_RECENT_W{est_word[INNER_BASE+CAR_INNER_ENTRY_W*norm_ring+2*CAR_INNER_RECENT_W-1]}},
                 est_word[INNER_BASE+CAR_INNER_ENTRY_W*norm_ring+CAR_INNER_RECENT_W+:CAR_INNER_RECENT_W]};
    end else begin
      norm_re = {{CAR_POW_W - CAR_HALF_SUM_W{est_word[CAR_ACC_WORD_W+2*CAR_HALF_SUM_W*norm_half+CAR_HALF_SUM_W-1]}},
                 est_word[CAR_ACC_WORD_W+2*CAR_HALF_SUM_W*norm_half+:CAR_HALF_SUM_W]};
      norm_im = {{CAR_POW_W - CAR_HALF_SUM_W{est_word[CAR_ACC_WORD_W+2*CAR_HALF_SUM_W*norm_half+2*CAR_HALF_SUM_W-1]}},
                 est_word[CAR_ACC_WORD_W+2*CAR_HALF_SUM_W*norm_half+CAR_HALF_SUM_W+:CAR_HALF_SUM_W]};
    end
  end

  // the vector is selected, its shift found and the shift applied in three stages
  reg signed [CAR_POW_W-1:0] norm_re_s1;
  reg signed [CAR_POW_W-1:0] norm_im_s1;
  reg signed [CAR_POW_W-1:0] norm_re_s2;
  reg signed [CAR_POW_W-1:0] norm_im_s2;
  reg [4:0] norm_shift_s2;
  reg [TKD_CPX_W-1:0] est_vector;
  wire [CAR_ANGLE_W-1:0] est_angle;

  always @(*) begin
    norm_shift = 5'd0;
    for (i = CAR_POW_W - 2; i >= TKD_SMP_W - 1; i = i - 1) begin
      if (norm_shift == 5'd0 && (norm_re_s1[i] != norm_re_s1[CAR_POW_W-1]
                                 || norm_im_s1[i] != norm_im_s1[CAR_POW_W-1])) begin
        norm_shift = i[4:0] - 5'd14;
      end
    end
    norm_re_shifted = norm_re_s2 >>> norm_shift_s2;
    norm_im_shifted = norm_im_s2 >>> norm_shift_s2;
    norm_vector = {norm_im_shifted[TKD_SMP_W-1:0], norm_re_shifted[TKD_SMP_W-1:0]};
  end

  wire apsk_norm_unused = ^{norm_re_shifted[CAR_POW_W-1:TKD_SMP_W], norm_im_shifted[CAR_POW_W-1:TKD_SMP_W]};

  always @(posedge clk) begin
    norm_re_s1 <= norm_re;
    norm_im_s1 <= norm_im;
    norm_re_s2 <= norm_re_s1;
    norm_im_s2 <= norm_im_s1;
    norm_shift_s2 <= norm_shift;
    est_vector <= norm_vector;
  end

  tkd_car_cordic u_est_cordic (
      .clk(clk),
      .in_x(est_vector),
      .out_angle(est_angle)
  );

  // frequency of each power as the angle of the second half sum less that of the first, and the
  // angle of the recent sum taken forward by delta 542 / 1024 to the phase loop start
  reg [CAR_POWERS*CAR_ANGLE_W-1:0] est_delta_v;
  reg [CAR_POWERS*CAR_ANGLE_W-1:0] est_ext;
  reg signed [31:0] ext_product;
  reg [CAR_ANGLE_W:0] ext_round;
  localparam [CAR_ANGLE_W-2:0] CARRY_SPAN = 15'd542;

  always @(*) begin
    for (i = 0; i < CAR_POWERS; i = i + 1) begin
      est_delta_v[CAR_ANGLE_W*i+:CAR_ANGLE_W] = est_v[CAR_ACCS+2*CAR_POWERS+i] - est_v[CAR_ACCS+CAR_POWERS+i];
    end
  end

  wire apsk_ext_unused = ^{ext_product[31:26], ext_product[8:0], ext_round[0]};

  // lag chains of both orders, five cycles per lag
  // only bits 35:20 of M L w are used, so the products are kept modulo 2^36
  reg [CHAIN_W-1:0] chain_w3;
  reg [CHAIN_W-1:0] chain_p16;
  reg [CAR_ANGLE_W-1:0] chain_d12;
  reg [CAR_ANGLE_W-1:0] chain_d16;
  reg signed [CAR_ANGLE_W+17:0] chain_prod12;
  reg signed [CAR_ANGLE_W+17:0] chain_q12;
  reg signed [CAR_EST_W-1:0] chain_add16;
  wire [CHAIN_W-1:0] chain_w12_low = est_w12[CHAIN_W-1:0];
  wire [CHAIN_W-1:0] chain_w16_low = est_w16[CHAIN_W-1:0];
  wire [CHAIN_W-1:0] chain_p12 = chain_w3 << ({1'b0, est_step} + 4'd2);
  wire signed [CAR_EST_W-1:0] chain_wide12 = {{CAR_EST_W - CAR_ANGLE_W - 18{chain_q12[CAR_ANGLE_W+17]}}, chain_q12};

  // rnd(d 87381, l) = ((d 87381 >> (l - 1)) + 1) >> 1 for l > 0, so the rounding
  // bit enters the accumulation as its carry
  wire signed [CAR_EST_W-1:0] chain_inc12 = (est_step == 3'd0) ? chain_wide12 : (chain_wide12 >>> 1);
  wire chain_carry12 = (est_step != 3'd0) && chain_q12[0];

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
      est_issue <= 5'd0;
      est_issued <= {ISSUE_DEPTH + 1{1'b0}};
      est_collect <= 5'd0;
      est_step <= 3'd0;
      est_phase <= 3'd0;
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
            est_issue <= 5'd0;
            est_collect <= 5'd0;
            est_state <= ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          est_issue <= est_issue + 5'd1;
          if (est_issue == CAR_VECTORS - 1) begin
            est_state <= ST_ANGLE;
          end
        end
        ST_ANGLE: begin
          if (est_issued[ISSUE_DEPTH] && est_collect == CAR_VECTORS - 1) begin
            est_step <= 3'd0;
            est_phase <= 3'd0;
            est_state <= ST_CHAIN;
          end
        end
        ST_CHAIN: begin
          est_phase <= (est_phase == CHAIN_LAST) ? 3'd0 : est_phase + 3'd1;
          if (est_phase == CHAIN_LAST) begin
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
      est_issued <= {est_issued[ISSUE_DEPTH-1:0], est_state == ST_ISSUE};
      if (est_issued[ISSUE_DEPTH]) begin
        est_collect <= est_collect + 5'd1;
      end
      if (end_valid) begin
        est_pending[end_lane] <= 1'b1;
      end
      if (clear_valid) begin
        est_ready[clear_lane] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (est_state == ST_WAIT && est_wait == 2'd1) begin
      est_word <= dump_used ? dump_word : {CAR_APSK_WORD_W{1'b0}};
      est_pow <= dump_used ? dump_powers : {2 * CAR_POWERS * CAR_POW_W{1'b0}};
    end
    if (est_issued[ISSUE_DEPTH]) begin
      est_v[est_collect] <= est_angle;
    end
    if (est_state == ST_ANGLE) begin
      est_w12 <= {CAR_EST_W{1'b0}};
      est_w16 <= {CAR_EST_W{1'b0}};
    end
    if (est_state == ST_CHAIN && est_step < CAR_POWERS) begin
      case (est_phase)
        3'd0: begin
          ext_product <= $signed(est_delta_v[CAR_ANGLE_W*est_step+:CAR_ANGLE_W]) * $signed({1'b0, CARRY_SPAN});
        end
        3'd1: begin
          ext_round <= ext_product[25:9] + 17'd1;
        end
        3'd2: begin
          est_ext[CAR_ANGLE_W*est_step+:CAR_ANGLE_W] <= est_v[CAR_ACCS+{2'b00, est_step}] + ext_round[16:1];
        end
        default: begin
        end
      endcase
    end
    if (est_state == ST_CHAIN) begin
      case (est_phase)
        3'd0: begin
          // M L w with M L = 3 << (l + 2) or 16 << l
          chain_w3 <= chain_w12_low + (chain_w12_low << 1);
          chain_p16 <= chain_w16_low << ({1'b0, est_step} + 4'd4);
        end
        3'd1: begin
          chain_d12 <= est_v[{2'b00, est_step}] - chain_p12[35:20];
          chain_d16 <= est_v[CAR_LAGS+{2'b00, est_step}] - chain_p16[35:20];
        end
        3'd2: begin
          chain_prod12 <= $signed(chain_d12) * $signed({1'b0, CAR_RECIP12});
          chain_add16 <= $signed({{CAR_EST_W - CAR_ANGLE_W{chain_d16[CAR_ANGLE_W-1]}}, chain_d16})
                       <<< (5'd16 - {2'd0, est_step});
        end
        3'd3: begin
          chain_q12 <= (est_step == 3'd0) ? chain_prod12 : (chain_prod12 >>> (est_step - 3'd1));
        end
        default: begin
          est_w12 <= est_w12 + chain_inc12 + {{CAR_EST_W - 1{1'b0}}, chain_carry12};
          est_w16 <= est_w16 + chain_add16;
        end
      endcase
    end
    if (est_state == ST_STORE) begin
      est_out12[est_lane] <= sat32(est_w12);
      est_out16[est_lane] <= sat32(est_w16);
      est_out_phase[est_lane] <= {est_ext[2*CAR_ANGLE_W+:CAR_ANGLE_W],
                                  est_ext[CAR_ANGLE_W+:CAR_ANGLE_W] - CAR_HALF_TURN,
                                  est_ext[0+:CAR_ANGLE_W]};
      est_out_delta[est_lane] <= est_delta_v;
      est_out_inner[est_lane] <= {est_v[INNER_ISSUE+1] - CAR_HALF_TURN, est_v[INNER_ISSUE] - CAR_HALF_TURN};
    end
  end

  wire apsk_chain_unused = ^{chain_p12[19:0], chain_p16[19:0]};


  genvar l;
  generate
    for (l = 0; l < TKD_LANES; l = l + 1) begin : g_est
      assign est_omega12[CAR_PHASE_W*l+:CAR_PHASE_W] = est_out12[l];
      assign est_omega16[CAR_PHASE_W*l+:CAR_PHASE_W] = est_out16[l];
      assign est_theta[CAR_POWERS*CAR_ANGLE_W*l+:CAR_POWERS*CAR_ANGLE_W] = est_out_phase[l];
      assign est_delta[CAR_POWERS*CAR_ANGLE_W*l+:CAR_POWERS*CAR_ANGLE_W] = est_out_delta[l];
      assign est_inner[CAR_RINGS*CAR_ANGLE_W*l+:CAR_RINGS*CAR_ANGLE_W] = est_out_inner[l];
    end
  endgenerate

endmodule
