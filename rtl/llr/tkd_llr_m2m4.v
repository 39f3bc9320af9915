module tkd_llr_m2m4 (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_restart,
    in_add,
    in_window_end,
    in_tag,
    in_q,
    in_q2,
    lane_k,
    lane_gain,
    recip_req,
    recip_x,
    recip_ack,
    recip_valid,
    recip_zero,
    recip_mant,
    recip_exp,
    out_valid,
    out_lane,
    out_tag,
    out_scale,
    out_snr,
    m2m4_overrun
);

  `include "tkd_defs.vh"
  `include "tkd_llr_defs.vh"

  localparam TAG_W = TKD_EPOCH_W + TKD_BURST_W + 1;
  localparam SERIAL_CYCLES = 54;
  localparam M4_HI_W = LLR_M4_W - LLR_M4_LO_W;
  localparam SQ_W = LLR_M2_W + 1;
  localparam SHIFT_W = 7;

  localparam [3:0] JOB_IDLE = 4'd0;
  localparam [3:0] JOB_SERIAL = 4'd1;
  localparam [3:0] JOB_ROOT = 4'd2;
  localparam [3:0] JOB_NOISE = 4'd3;
  localparam [3:0] JOB_NORM = 4'd4;
  localparam [3:0] JOB_SHIFT = 4'd5;
  localparam [3:0] JOB_RECIP = 4'd6;
  localparam [3:0] JOB_WAIT = 4'd7;
  localparam [3:0] JOB_GAIN = 4'd8;
  localparam [3:0] JOB_SCALE = 4'd9;
  localparam [3:0] JOB_LOG = 4'd10;
  localparam [3:0] JOB_SNR = 4'd11;
  localparam [3:0] JOB_DONE = 4'd12;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_restart;
  input wire in_add;
  input wire in_window_end;
  input wire [TAG_W-1:0] in_tag;
  input wire [LLR_Q_W-1:0] in_q;
  input wire [2*LLR_Q_W-1:0] in_q2;
  input wire [TKD_LANES*LLR_K_W-1:0] lane_k;
  input wire [TKD_LANES*LLR_GAIN_W-1:0] lane_gain;
  output reg recip_req;
  output reg [LLR_NOISE_MANT_W-1:0] recip_x;
  input wire recip_ack;
  input wire recip_valid;
  input wire recip_zero;
  input wire [15:0] recip_mant;
  input wire [5:0] recip_exp;
  output reg out_valid;
  output reg [TKD_LANE_W-1:0] out_lane;
  output reg [TAG_W-1:0] out_tag;
  output reg [LLR_SCALE_W-1:0] out_scale;
  output reg [LLR_SNR_W-1:0] out_snr;
  output wire m2m4_overrun;

  integer lane;

  // window sums per lane, the high part of m4 takes its carry one update late
  reg [LLR_M2_W-1:0] acc_m2[0:TKD_LANES-1];
  reg [LLR_M4_LO_W-1:0] acc_m4_lo[0:TKD_LANES-1];
  reg [M4_HI_W-1:0] acc_m4_hi[0:TKD_LANES-1];
  reg acc_carry[0:TKD_LANES-1];

  reg [LLR_M2_W-1:0] acc_m2_base;
  reg [LLR_M4_LO_W-1:0] acc_lo_base;
  reg [M4_HI_W-1:0] acc_hi_base;
  reg acc_carry_base;
  reg [LLR_M2_W-1:0] acc_m2_next;
  reg [LLR_M4_LO_W:0] acc_lo_next;
  reg [M4_HI_W-1:0] acc_hi_next;

  always @(*) begin
    acc_m2_base = in_restart ? {LLR_M2_W{1'b0}} : acc_m2[in_lane];
    acc_lo_base = in_restart ? {LLR_M4_LO_W{1'b0}} : acc_m4_lo[in_lane];
    acc_hi_base = in_restart ? {M4_HI_W{1'b0}} : acc_m4_hi[in_lane];
    acc_carry_base = in_restart ? 1'b0 : acc_carry[in_lane];
    acc_m2_next = acc_m2_base + (in_add ? {{LLR_M2_W - LLR_Q_W{1'b0}}, in_q} : {LLR_M2_W{1'b0}});
    acc_lo_next = {1'b0, acc_lo_base} + (in_add ? {1'b0, in_q2} : {LLR_M4_LO_W + 1{1'b0}});
    acc_hi_next = acc_hi_base + {{M4_HI_W - 1{1'b0}}, acc_carry_base};
  end

  always @(posedge clk) begin
    if (in_valid) begin
      if (in_window_end) begin
        acc_m2[in_lane] <= {LLR_M2_W{1'b0}};
        acc_m4_lo[in_lane] <= {LLR_M4_LO_W{1'b0}};
        acc_m4_hi[in_lane] <= {M4_HI_W{1'b0}};
        acc_carry[in_lane] <= 1'b0;
      end else begin
        acc_m2[in_lane] <= acc_m2_next;
        acc_m4_lo[in_lane] <= acc_lo_next[LLR_M4_LO_W-1:0];
        acc_m4_hi[in_lane] <= acc_hi_next;
        acc_carry[in_lane] <= acc_lo_next[LLR_M4_LO_W];
      end
    end
  end

  // window snapshots waiting for the job engine
  reg [LLR_M2_W-1:0] snap_m2[0:TKD_LANES-1];
  reg [LLR_M4_W-1:0] snap_m4[0:TKD_LANES-1];
  reg [TAG_W-1:0] snap_tag[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] snap_pending;
  reg [TKD_LANES-1:0] snap_take;
  wire snap_store = in_valid && in_window_end;

  always @(posedge clk) begin
    if (snap_store) begin
      snap_m2[in_lane] <= acc_m2_next;
      snap_m4[in_lane] <= {
        acc_hi_next + {{M4_HI_W - 1{1'b0}}, acc_lo_next[LLR_M4_LO_W]}, acc_lo_next[LLR_M4_LO_W-1:0]
      };
      snap_tag[in_lane] <= in_tag;
    end
  end

  assign m2m4_overrun = snap_store && snap_pending[in_lane] && !snap_take[in_lane];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_pending <= {TKD_LANES{1'b0}};
    end else begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        if (snap_store && in_lane == lane[TKD_LANE_W-1:0]) begin
          snap_pending[lane] <= 1'b1;
        end else if (snap_take[lane]) begin
          snap_pending[lane] <= 1'b0;
        end
      end
    end
  end

  // job engine, lowest pending lane first
  reg [3:0] job_state;
  reg [5:0] job_count;
  reg [TKD_LANE_W-1:0] job_lane;
  reg [TKD_LANE_W-1:0] job_pick;
  reg job_pick_valid;
  reg [TAG_W-1:0] job_tag;
  reg [LLR_M2_W-1:0] job_m2;
  reg [LLR_K_W-1:0] job_k;
  reg [LLR_GAIN_W-1:0] job_gain;

  always @(*) begin
    job_pick = {TKD_LANE_W{1'b0}};
    job_pick_valid = 1'b0;
    for (lane = TKD_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (snap_pending[lane]) begin
        job_pick = lane[TKD_LANE_W-1:0];
        job_pick_valid = 1'b1;
      end
    end
    snap_take = {TKD_LANES{1'b0}};
    if (job_state == JOB_IDLE && job_pick_valid) begin
      snap_take[job_pick] = 1'b1;
    end
  end

  // serial square, m2m4 difference and product with k, least significant bit first
  reg [SQ_W-1:0] sq_high;
  reg [LLR_M2_W-1:0] sq_multiplier;
  reg sq_bit;
  reg [LLR_M4_W+9:0] sub_m4;
  reg sub_borrow;
  reg [LLR_K_W-1:0] mul_high;
  reg [SERIAL_CYCLES-1:0] mul_low;
  reg mul_negative;

  reg [SQ_W:0] sq_sum;
  reg sq_out;
  reg sub_a;
  reg sub_b;
  reg sub_d;
  reg sub_borrow_next;
  reg [LLR_K_W:0] mul_sum;

  always @(*) begin
    sq_sum = {1'b0, sq_high} + ((sq_multiplier[0] && job_count < LLR_M2_W)
        ? {2'b00, job_m2} : {SQ_W + 1{1'b0}});
    sq_out = sq_sum[0];
    sub_a = sq_bit;
    sub_b = sub_m4[0];
    sub_d = sub_a ^ sub_b ^ sub_borrow;
    sub_borrow_next = (!sub_a && sub_b) || (!(sub_a ^ sub_b) && sub_borrow);
    mul_sum = {1'b0, mul_high} + (sub_d ? {1'b0, job_k} : {LLR_K_W + 1{1'b0}});
  end

  // digit by digit square root, two radicand bits per cycle
  reg [  LLR_S2_W-1:0] root_radicand;
  reg [LLR_ROOT_W+1:0] root_rem;
  reg [LLR_ROOT_W-1:0] root_value;
  reg [LLR_ROOT_W+3:0] root_partial;
  reg [LLR_ROOT_W+3:0] root_trial;

  always @(*) begin
    root_partial = {root_rem, root_radicand[LLR_S2_W-1:LLR_S2_W-2]};
    root_trial   = {2'b00, root_value, 2'b01};
  end

  // noise, normalization and scale
  reg [LLR_ROOT_W-1:0] noise_value;
  reg [4:0] noise_msb;
  reg [4:0] root_msb;
  reg signed [SHIFT_W-1:0] scale_shift;
  reg [LLR_GAIN_W+15:0] scale_product;
  reg [LLR_SCALE_W-1:0] scale_value;
  reg signed [LLR_ROOT_W:0] noise_diff;

  function [4:0] msb_index;
    input [LLR_ROOT_W-1:0] value;
    integer position;
    begin
      msb_index = 5'd0;
      for (position = 0; position < LLR_ROOT_W; position = position + 1) begin
        if (value[position]) begin
          msb_index = position[4:0];
        end
      end
    end
  endfunction

  always @(*) begin
    noise_diff = $signed({3'b000, job_m2}) - $signed({1'b0, root_value});
  end

  // log2 of root and noise
  reg [LLR_LOG_FRAC-1:0] log_root_mant;
  reg [LLR_LOG_FRAC-1:0] log_noise_mant;
  wire [LLR_LOG_FRAC-1:0] log_root_frac;
  wire [LLR_LOG_FRAC-1:0] log_noise_frac;
  reg signed [LLR_LOG_W:0] log_diff;
  reg signed [LLR_LOG_W+11:0] snr_product;
  reg signed [LLR_LOG_W+11:0] snr_rounded;

  tkd_log2_rom #(
      .MANT_W(LLR_LOG_FRAC),
      .FRAC_W(LLR_LOG_FRAC)
  ) u_root_log (
      .mant(log_root_mant),
      .frac(log_root_frac)
  );

  tkd_log2_rom #(
      .MANT_W(LLR_LOG_FRAC),
      .FRAC_W(LLR_LOG_FRAC)
  ) u_noise_log (
      .mant(log_noise_mant),
      .frac(log_noise_frac)
  );

  // six bits below the leading one
  function [LLR_LOG_FRAC-1:0] log_mantissa;
    input [LLR_ROOT_W-1:0] value;
    input [4:0] msb;
    integer position;
    integer offset;
    begin
      log_mantissa = {LLR_LOG_FRAC{1'b0}};
      for (position = 1; position < LLR_ROOT_W; position = position + 1) begin
        if (msb == position[4:0]) begin
          for (offset = 0; offset < LLR_LOG_FRAC; offset = offset + 1) begin
            if (position - 1 - offset >= 0) begin
              log_mantissa[LLR_LOG_FRAC-1-offset] = value[position-1-offset];
            end
          end
        end
      end
    end
  endfunction

  function [LLR_LOG_W-1:0] log_value;
    input [4:0] msb;
    input [LLR_LOG_FRAC-1:0] frac;
    input zero;
    begin
      log_value = zero ? {LLR_LOG_W{1'b0}} : {1'b0, msb, frac};
    end
  endfunction

  reg root_zero;

  // recip result held for the gain step
  reg recip_zero_hold;
  reg [15:0] recip_mant_hold;

  always @(posedge clk) begin
    if (job_state == JOB_WAIT && recip_valid) begin
      recip_zero_hold <= recip_zero;
      recip_mant_hold <= recip_mant;
    end
  end

  // usat(trn(x, s), 16), a left shift when s is negative
  reg [LLR_GAIN_W+15:0] scale_right;
  reg [LLR_GAIN_W+15:0] scale_left;
  reg scale_overflow;
  reg [LLR_SCALE_W-1:0] scale_next;
  integer bit_index;

  always @(*) begin
    scale_right = scale_product >> scale_shift;
    scale_left = scale_product << (-scale_shift);
    scale_overflow = 1'b0;
    for (bit_index = 0; bit_index < LLR_GAIN_W + 16; bit_index = bit_index + 1) begin
      if (scale_product[bit_index] && (bit_index - $signed(
              {{32 - SHIFT_W{scale_shift[SHIFT_W-1]}}, scale_shift}
          ) >= LLR_SCALE_W)) begin
        scale_overflow = 1'b1;
      end
    end
    if (scale_overflow) begin
      scale_next = {LLR_SCALE_W{1'b1}};
    end else if (scale_shift >= 0) begin
      scale_next = scale_right[LLR_SCALE_W-1:0];
    end else begin
      scale_next = scale_left[LLR_SCALE_W-1:0];
    end
  end

  wire m2m4_unused = ^{scale_right[LLR_GAIN_W+15:LLR_SCALE_W],
                       scale_left[LLR_GAIN_W+15:LLR_SCALE_W],
                       snr_rounded[LLR_LOG_W+11:LLR_SNR_W], mul_low[0]};


  always @(*) begin
    snr_rounded = (snr_product + (1 <<< 5)) >>> 6;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state <= JOB_IDLE;
      job_count <= 6'd0;
      recip_req <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= 1'b0;
      case (job_state)
        JOB_IDLE: begin
          if (job_pick_valid) begin
            job_state <= JOB_SERIAL;
            job_count <= 6'd0;
          end
        end
        JOB_SERIAL: begin
          job_count <= job_count + 1'b1;
          if (job_count == SERIAL_CYCLES - 1) begin
            job_state <= JOB_ROOT;
            job_count <= 6'd0;
          end
        end
        JOB_ROOT: begin
          job_count <= job_count + 1'b1;
          if (job_count == LLR_ROOT_W) begin
            job_state <= JOB_NOISE;
          end
        end
        JOB_NOISE: job_state <= JOB_NORM;
        JOB_NORM:  job_state <= JOB_SHIFT;
        JOB_SHIFT: begin
          job_state <= JOB_RECIP;
          recip_req <= 1'b1;
        end
        JOB_RECIP: begin
          if (recip_ack) begin
            recip_req <= 1'b0;
            job_state <= JOB_WAIT;
          end
        end
        JOB_WAIT: begin
          if (recip_valid) begin
            job_state <= JOB_GAIN;
          end
        end
        JOB_GAIN:  job_state <= JOB_SCALE;
        JOB_SCALE: job_state <= JOB_LOG;
        JOB_LOG:   job_state <= JOB_SNR;
        JOB_SNR:   job_state <= JOB_DONE;
        JOB_DONE: begin
          out_valid <= 1'b1;
          job_state <= JOB_IDLE;
        end
        default:   job_state <= JOB_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    case (job_state)
      JOB_IDLE: begin
        job_lane <= job_pick;
        job_tag <= snap_tag[job_pick];
        job_m2 <= snap_m2[job_pick];
        job_k <= lane_k[job_pick*LLR_K_W+:LLR_K_W];
        job_gain <= lane_gain[job_pick*LLR_GAIN_W+:LLR_GAIN_W];
        sq_high <= {SQ_W{1'b0}};
        sq_multiplier <= snap_m2[job_pick];
        sq_bit <= 1'b0;
        sub_m4 <= {snap_m4[job_pick], 10'd0};
        sub_borrow <= 1'b0;
        mul_high <= {LLR_K_W{1'b0}};
      end
      JOB_SERIAL: begin
        sq_high <= sq_sum[SQ_W:1];
        sq_multiplier <= sq_multiplier >> 1;
        sq_bit <= sq_out;
        sub_m4 <= sub_m4 >> 1;
        sub_borrow <= sub_borrow_next;
        mul_high <= mul_sum[LLR_K_W:1];
        mul_low <= {mul_sum[0], mul_low[SERIAL_CYCLES-1:1]};
        mul_negative <= sub_d;
      end
      default: ;
    endcase

    // the product is {mul_high, mul_low}, and trn(., 14) drops 14 bits of it
    if (job_state == JOB_SERIAL && job_count == SERIAL_CYCLES - 1) begin
      root_rem   <= {LLR_ROOT_W + 2{1'b0}};
      root_value <= {LLR_ROOT_W{1'b0}};
    end
    if (job_state == JOB_ROOT && job_count == 6'd0) begin
      root_radicand <= mul_negative ? {LLR_S2_W{1'b0}} : {mul_high, mul_low[SERIAL_CYCLES-1:14]};
    end
    if (job_state == JOB_ROOT) begin
      if (job_count != 6'd0) begin
        root_radicand <= root_radicand << 2;
        if (root_partial >= root_trial) begin
          root_rem   <= root_partial[LLR_ROOT_W+1:0] - root_trial[LLR_ROOT_W+1:0];
          root_value <= {root_value[LLR_ROOT_W-2:0], 1'b1};
        end else begin
          root_rem   <= root_partial[LLR_ROOT_W+1:0];
          root_value <= {root_value[LLR_ROOT_W-2:0], 1'b0};
        end
      end
    end

    if (job_state == JOB_NOISE) begin
      noise_value <= (noise_diff < 1) ? {{LLR_ROOT_W - 1{1'b0}}, 1'b1} : noise_diff[LLR_ROOT_W-1:0];
    end
    if (job_state == JOB_NORM) begin
      noise_msb <= msb_index(noise_value);
      root_msb  <= msb_index(root_value);
      root_zero <= (root_value == {LLR_ROOT_W{1'b0}});
    end
    if (job_state == JOB_SHIFT) begin
      recip_x <= (noise_msb >= 5'd15) ? noise_value[noise_msb-:LLR_NOISE_MANT_W]
          : (noise_value[LLR_NOISE_MANT_W-1:0] << (5'd15 - noise_msb));
      log_root_mant <= log_mantissa(root_value, root_msb);
      log_noise_mant <= log_mantissa(noise_value, noise_msb);
    end
    if (job_state == JOB_WAIT && recip_valid) begin
      scale_shift <= $signed({1'b0, recip_exp}) + $signed({2'b00, noise_msb}) - 7'sd39;
    end
    if (job_state == JOB_GAIN) begin
      scale_product <= recip_zero_hold ? {LLR_GAIN_W + 16{1'b1}} : job_gain * recip_mant_hold;
    end
    if (job_state == JOB_SCALE) begin
      scale_value <= scale_next;
    end
    if (job_state == JOB_LOG) begin
      log_diff <= $signed({1'b0, log_value(root_msb, log_root_frac, root_zero)}) -
          $signed({1'b0, log_value(noise_msb, log_noise_frac, 1'b0)});
    end
    if (job_state == JOB_SNR) begin
      snr_product <= log_diff * $signed({1'b0, LLR_SNR_DB});
    end
    if (job_state == JOB_DONE) begin
      out_lane  <= job_lane;
      out_tag   <= job_tag;
      out_scale <= scale_value;
      out_snr   <= snr_rounded[LLR_SNR_W-1:0];
    end
  end

endmodule
