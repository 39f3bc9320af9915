module tkd_llr_monitor (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_restart,
    in_active,
    in_cls,
    in_label,
    in_err,
    in_near,
    in_seq,
    in_epoch,
    in_noise,
    in_te,
    llr_sch_req_valid,
    llr_sch_req
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_llr_defs.vh"

  localparam CNT_ALL_W = LLR_CNT_LABELS * LLR_CNT_W;
  localparam [LLR_MON_LOG2-1:0] WINDOW_LAST = {LLR_MON_LOG2{1'b1}};
  localparam [3:0] USED_QPSK = 4'd2;
  localparam [3:0] USED_8PSK = 4'd4;
  localparam [LLR_CNT_W-1:0] HITS_QPSK = 9'd32;
  localparam [LLR_CNT_W-1:0] HITS_8PSK = 9'd16;
  localparam [LLR_LOCK_WIN_W-1:0] WINDOWS_WRAP = LLR_LOCK_WIN_LAST - LLR_LOCK_BLOCK + 1;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_restart;
  input wire in_active;
  input wire [TKD_CLS_W-1:0] in_cls;
  input wire [TKD_SY_DEC_W-1:0] in_label;
  input wire [LLR_MON_ERR_W-1:0] in_err;
  input wire in_near;
  input wire [TKD_SEQ_W-1:0] in_seq;
  input wire [TKD_EPOCH_W-1:0] in_epoch;
  input wire [LLR_NOISE_W-1:0] in_noise;
  input wire [LLR_TE_W-1:0] in_te;
  output reg llr_sch_req_valid;
  output reg [TKD_RQ_W-1:0] llr_sch_req;

  integer lane;
  integer label;

  // window state per lane
  reg [LLR_MON_SUM_W-1:0] mon_sum[0:TKD_LANES-1];
  reg [CNT_ALL_W-1:0] mon_count[0:TKD_LANES-1];
  reg [LLR_MON_LOG2-1:0] mon_position[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] mon_open;
  reg [TKD_LANES-1:0] mon_skip;
  reg [LLR_LOCK_CNT_W-1:0] lock_outer[0:TKD_LANES-1];
  reg [LLR_LOCK_CNT_W-1:0] lock_near[0:TKD_LANES-1];
  reg [LLR_LOCK_WIN_W-1:0] mon_windows[0:TKD_LANES-1];

  reg [LLR_MON_SUM_W-1:0] mon_sum_next;
  reg [CNT_ALL_W-1:0] mon_count_next;
  reg [LLR_MON_LOG2-1:0] mon_position_base;
  reg mon_open_base;
  reg mon_skip_base;
  reg mon_update;
  reg mon_window_end;
  reg mon_judged;
  reg [LLR_LOCK_CNT_W-1:0] lock_outer_next;
  reg [LLR_LOCK_CNT_W-1:0] lock_near_next;
  reg [LLR_LOCK_WIN_W-1:0] mon_windows_base;
  reg lock_outer_symbol;
  reg lock_block_end;
  reg lock_judged;

  always @(*) begin
    mon_sum_next = in_restart ? {LLR_MON_SUM_W{1'b0}} : mon_sum[in_lane];
    mon_count_next = in_restart ? {CNT_ALL_W{1'b0}} : mon_count[in_lane];
    mon_position_base = in_restart ? {LLR_MON_LOG2{1'b0}} : mon_position[in_lane];
    mon_open_base = !in_restart && mon_open[in_lane];
    mon_skip_base = !in_restart && mon_skip[in_lane];
    mon_update = in_valid && in_active;
    mon_window_end = mon_update && (mon_position_base == WINDOW_LAST);
    mon_judged = mon_window_end && !mon_skip_base && mon_open_base;
    mon_windows_base = in_restart ? {LLR_LOCK_WIN_W{1'b0}} : mon_windows[in_lane];
    lock_block_end = mon_window_end && (&mon_windows_base[LLR_LOCK_LOG2-1:0]);
    lock_judged = mon_windows_base[LLR_LOCK_WIN_W-1];

    // outer ring of the apsk classes
    lock_outer_symbol = (in_cls == TKD_CLS_32APSK && !in_label[4])
        || (in_cls == TKD_CLS_16APSK && in_label[3:2] != 2'b11);
    lock_outer_next = in_restart ? {LLR_LOCK_CNT_W{1'b0}} : lock_outer[in_lane];
    lock_near_next = in_restart ? {LLR_LOCK_CNT_W{1'b0}} : lock_near[in_lane];
    if (lock_outer_symbol) begin
      lock_outer_next = lock_outer_next + 1'b1;
      lock_near_next  = lock_near_next + {{LLR_LOCK_CNT_W - 1{1'b0}}, in_near};
    end
    mon_sum_next = mon_sum_next + {{LLR_MON_SUM_W - LLR_MON_ERR_W{1'b0}}, in_err};
    for (label = 0; label < LLR_CNT_LABELS; label = label + 1) begin
      if (in_label == label[TKD_SY_DEC_W-1:0]) begin
        mon_count_next[label*LLR_CNT_W+:LLR_CNT_W] =
            mon_count_next[label*LLR_CNT_W+:LLR_CNT_W] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid && (in_restart || mon_update)) begin
      mon_sum[in_lane] <= (mon_update && !mon_window_end) ? mon_sum_next : {LLR_MON_SUM_W{1'b0}};
      mon_count[in_lane] <= (mon_update && !mon_window_end) ? mon_count_next : {CNT_ALL_W{1'b0}};
      lock_outer[in_lane] <= (mon_update && !lock_block_end) ? lock_outer_next : {LLR_LOCK_CNT_W{1'b0}};
      lock_near[in_lane] <= (mon_update && !lock_block_end) ? lock_near_next : {LLR_LOCK_CNT_W{1'b0}};
    end
  end

  // the request comes two cycles after its window end, long before the next window of its lane ends.
  // it wins over a token write of the same lane, and a stale skip after a restart only lands on the
  // first window, which is never judged.
  wire judge_request;
  wire [TKD_LANE_W-1:0] judge_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        mon_position[lane] <= {LLR_MON_LOG2{1'b0}};
        mon_windows[lane]  <= {LLR_LOCK_WIN_W{1'b0}};
      end
      mon_open <= {TKD_LANES{1'b0}};
      mon_skip <= {TKD_LANES{1'b0}};
    end else begin
      if (in_valid && (in_restart || mon_update)) begin
        mon_position[in_lane] <= mon_position_base + {{LLR_MON_LOG2 - 1{1'b0}}, mon_update};
        mon_open[in_lane] <= mon_open_base || mon_window_end;
        mon_skip[in_lane] <= mon_skip_base && !mon_window_end;
        if (!mon_window_end) begin
          mon_windows[in_lane] <= mon_windows_base;
        end else if (mon_windows_base == LLR_LOCK_WIN_LAST) begin
          mon_windows[in_lane] <= WINDOWS_WRAP;
        end else begin
          mon_windows[in_lane] <= mon_windows_base + 1'b1;
        end
      end
      if (judge_request) begin
        mon_skip[judge_lane] <= 1'b1;
      end
    end
  end

  // judge stage 1: window totals and noise in q.14
  reg judge_valid_j1;
  reg [TKD_LANE_W-1:0] judge_lane_j1;
  reg [LLR_MON_SUM_W-1:0] judge_sum_j1;
  reg [CNT_ALL_W-1:0] judge_count_j1;
  reg [TKD_CLS_W-1:0] judge_cls_j1;
  reg [TKD_SEQ_W-1:0] judge_seq_j1;
  reg [TKD_EPOCH_W-1:0] judge_epoch_j1;
  reg [LLR_NOISE_MANT_W-1:0] judge_noise_j1;
  reg [LLR_TE_W-1:0] judge_te_j1;
  reg judge_lock_j1;
  reg [LLR_LOCK_CNT_W-1:0] judge_outer_j1;
  reg [LLR_LOCK_CNT_W-1:0] judge_near_j1;

  reg [LLR_NOISE_MANT_W-1:0] noise_mant;
  reg [LLR_NOISE_EXP_W-1:0] noise_exp;
  reg [LLR_NOISE_MANT_W+LLR_NOISE_EXP_W+18:0] noise_wide;
  reg [LLR_NOISE_MANT_W-1:0] noise_q14;

  // n0q = usat(trn(mant, 18 - exp), 16), a left shift when exp is above 18
  always @(*) begin
    noise_mant = in_noise[0+:LLR_NOISE_MANT_W];
    noise_exp = in_noise[LLR_NOISE_MANT_W+:LLR_NOISE_EXP_W];
    noise_wide = {{LLR_NOISE_EXP_W + 19{1'b0}}, noise_mant} << noise_exp;
    noise_q14 = (|noise_wide[LLR_NOISE_MANT_W+LLR_NOISE_EXP_W+18:LLR_NOISE_MANT_W+18])
        ? {LLR_NOISE_MANT_W{1'b1}} : noise_wide[LLR_NOISE_MANT_W+17:18];

    // floor the noise term, because at high snr the error of a steady carrier comes from the
    // implementation and not from the latched decision noise
    if (noise_q14 < LLR_MON_N0_MIN) begin
      noise_q14 = LLR_MON_N0_MIN;
    end
  end

  wire monitor_unused = ^noise_wide[17:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid_j1 <= 1'b0;
    end else begin
      judge_valid_j1 <= mon_judged;
    end
  end

  always @(posedge clk) begin
    judge_lane_j1 <= in_lane;
    judge_sum_j1 <= mon_sum_next;
    judge_count_j1 <= mon_count_next;
    judge_cls_j1 <= in_cls;
    judge_seq_j1 <= in_seq;
    judge_epoch_j1 <= in_epoch;
    judge_noise_j1 <= noise_q14;
    judge_te_j1 <= in_te;
    judge_lock_j1 <= lock_block_end && lock_judged
        && (in_cls == TKD_CLS_16APSK || in_cls == TKD_CLS_32APSK);
    judge_outer_j1 <= lock_outer_next;
    judge_near_j1 <= lock_near_next;
  end

  // judge stage 2: threshold 16 n0f te, and points in use
  reg judge_valid_j2;
  reg [TKD_LANE_W-1:0] judge_lane_j2;
  reg [LLR_MON_SUM_W-1:0] judge_sum_j2;
  reg [LLR_MON_THR_W-1:0] judge_threshold_j2;
  reg judge_points_j2;
  reg [TKD_SEQ_W-1:0] judge_seq_j2;
  reg [TKD_EPOCH_W-1:0] judge_epoch_j2;

  reg [3:0] points_used;
  reg points_low;
  reg [LLR_NOISE_MANT_W+LLR_TE_W-1:0] judge_product;
  reg [5:0] lock_fraction;
  reg [LLR_LOCK_CNT_W+5:0] lock_needed;
  reg lock_low;

  always @(*) begin
    points_used = 4'd0;
    for (label = 0; label < LLR_CNT_LABELS; label = label + 1) begin
      if (judge_cls_j1 == TKD_CLS_QPSK && label < 4
          && judge_count_j1[label*LLR_CNT_W+:LLR_CNT_W] >= HITS_QPSK) begin
        points_used = points_used + 1'b1;
      end
      if (judge_cls_j1 == TKD_CLS_8PSK
          && judge_count_j1[label*LLR_CNT_W+:LLR_CNT_W] >= HITS_8PSK) begin
        points_used = points_used + 1'b1;
      end
    end
    judge_product = judge_noise_j1 * judge_te_j1;
    lock_fraction = (judge_cls_j1 == TKD_CLS_16APSK) ? LLR_LOCK_FRACTION_16 : LLR_LOCK_FRACTION_32;
    lock_needed = {6'd0, judge_outer_j1} * {{LLR_LOCK_CNT_W{1'b0}}, lock_fraction};
    lock_low = judge_lock_j1 && ({judge_near_j1, 6'd0} < lock_needed);
    points_low = (judge_cls_j1 == TKD_CLS_QPSK && points_used <= USED_QPSK)
        || (judge_cls_j1 == TKD_CLS_8PSK && points_used <= USED_8PSK) || lock_low;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid_j2 <= 1'b0;
    end else begin
      judge_valid_j2 <= judge_valid_j1;
    end
  end

  always @(posedge clk) begin
    judge_lane_j2 <= judge_lane_j1;
    judge_sum_j2 <= judge_sum_j1;
    judge_threshold_j2 <= {2'b00, judge_product, 4'd0};
    judge_points_j2 <= points_low;
    judge_seq_j2 <= judge_seq_j1;
    judge_epoch_j2 <= judge_epoch_j1;
  end

  // judge stage 3: request
  wire judge_error = judge_sum_j2 > judge_threshold_j2;
  assign judge_request = judge_valid_j2 && (judge_error || judge_points_j2);
  assign judge_lane = judge_lane_j2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_sch_req_valid <= 1'b0;
    end else begin
      llr_sch_req_valid <= judge_request;
    end
  end

  always @(posedge clk) begin
    llr_sch_req[TKD_RQ_SEQ_LSB+:TKD_SEQ_W] <= judge_seq_j2;
    llr_sch_req[TKD_RQ_EPOCH_LSB+:TKD_EPOCH_W] <= judge_epoch_j2;
    llr_sch_req[TKD_RQ_LANE_LSB+:TKD_LANE_W] <= judge_lane_j2;
    llr_sch_req[TKD_RQ_REASON_LSB+:TKD_RQ_REASON_W] <= judge_error ? TKD_RQ_REASON_ERROR
        : TKD_RQ_REASON_POINTS;
  end

endmodule
