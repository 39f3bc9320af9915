module tkd_car (
    clk,
    rst_n,
    tim_car_valid,
    tim_car_token,
    sch_car_epoch,
    sch_car_cls,
    sch_car_gain,
    sch_car_bank,
    reg_car_cma_shift,
    reg_car_lms_shift,
    reg_car_kpc,
    reg_car_kic,
    reg_car_r16,
    reg_car_r32,
    car_sym_valid,
    car_sym_token,
    car_cum_eqg_valid,
    car_cum_eqg_lane,
    car_cum_eqg_epoch,
    car_cum_eqg_mant,
    car_cum_eqg_exp
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_car_defs.vh"
  `include "tkd_car_freq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tim_car_valid;
  input wire [TKD_HS_W-1:0] tim_car_token;
  input wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_car_epoch;
  input wire [TKD_LANES*TKD_CLS_W-1:0] sch_car_cls;
  input wire [TKD_LANES*CAR_GAIN_W-1:0] sch_car_gain;
  input wire [TKD_LANES*TKD_BANK_W-1:0] sch_car_bank;
  input wire [CAR_SHIFT_W-1:0] reg_car_cma_shift;
  input wire [CAR_SHIFT_W-1:0] reg_car_lms_shift;
  input wire [CAR_GAIN_W-1:0] reg_car_kpc;
  input wire [CAR_GAIN_W-1:0] reg_car_kic;
  input wire [TKD_LANES*2*CAR_RADIUS_W-1:0] reg_car_r16;
  input wire [TKD_LANES*3*CAR_RADIUS_W-1:0] reg_car_r32;
  output wire car_sym_valid;
  output wire [TKD_SY_W-1:0] car_sym_token;
  output wire car_cum_eqg_valid;
  output wire [TKD_LANE_W-1:0] car_cum_eqg_lane;
  output wire [TKD_EPOCH_W-1:0] car_cum_eqg_epoch;
  output wire [TKD_EQG_MANT_W-1:0] car_cum_eqg_mant;
  output wire [TKD_EQG_EXP_W-1:0] car_cum_eqg_exp;

  localparam HIST_W = CAR_HIST * TKD_CPX_W;
  localparam COEF_W = CAR_TAPS * 2 * CAR_COEF_W;
  localparam WINDOW_W = CAR_TAPS * TKD_CPX_W;
  localparam SYM_W = 8;
  localparam RADII_W = 3 * CAR_RADIUS_W;

  // side data carried with every token
  localparam SD_LANE = 0;
  localparam SD_EPOCH = SD_LANE + TKD_LANE_W;
  localparam SD_SEQ = SD_EPOCH + TKD_EPOCH_W;
  localparam SD_BOUNDARY = SD_SEQ + TKD_SEQ_W;
  localparam SD_BLOCK = SD_BOUNDARY + 1;
  localparam SD_EMIT = SD_BLOCK + 1;
  localparam SD_SYMBOL = SD_EMIT + 1;
  localparam SD_ACQ = SD_SYMBOL + 1;
  localparam SD_CLS = SD_ACQ + 1;
  localparam SD_INDEX = SD_CLS + TKD_CLS_W;
  localparam SD_MODE = SD_INDEX + SYM_W;
  localparam SD_GEN = SD_MODE + CAR_MODE_W;
  localparam SD_FRESH = SD_GEN + CAR_GEN_W;
  localparam SD_FIRST = SD_FRESH + 1;
  localparam SD_DECIDE = SD_FIRST + 1;
  localparam SD_HOLD = SD_DECIDE + 1;
  localparam SD_APPLY = SD_HOLD + 1;
  localparam SD_PHASE = SD_APPLY + 1;
  localparam SD_CHECK = SD_PHASE + 1;
  localparam SD_CHECK_FIRST = SD_CHECK + 1;
  localparam SD_CHECK_LAST = SD_CHECK_FIRST + 1;
  localparam SD_CHECK_RING = SD_CHECK_LAST + 1;
  localparam SD_CHECK_REPEAT = SD_CHECK_RING + 1;
  localparam SD_CORRECT = SD_CHECK_REPEAT + 1;
  localparam SD_OPEN = SD_CORRECT + 1;
  localparam SD_OPEN_FIRST = SD_OPEN + 1;
  localparam SD_OPEN_LAST = SD_OPEN_FIRST + 1;
  localparam SD_OPEN_CORRECT = SD_OPEN_LAST + 1;
  localparam SIDE_W = SD_OPEN_CORRECT + 1;
  localparam LAST = 30;

  integer i;

  // port stage, epoch check and settings of the token's lane
  wire [TKD_LANE_W-1:0] port_lane = tim_car_token[TKD_HS_LANE_LSB+:TKD_LANE_W];
  wire [TKD_EPOCH_W-1:0] port_epoch = tim_car_token[TKD_HS_EPOCH_LSB+:TKD_EPOCH_W];
  wire port_keep = tim_car_valid && (port_epoch == sch_car_epoch[TKD_EPOCH_W*port_lane+:TKD_EPOCH_W]);

  reg in_valid_s1;
  reg [TKD_HS_W-1:0] in_token_s1;
  reg [TKD_CLS_W-1:0] in_cls_s1;
  reg [CAR_GAIN_W-1:0] in_gain_s1;
  reg [TKD_BANK_W-1:0] in_bank_s1;
  reg [CAR_SHIFT_W-1:0] in_cma_s1;
  reg [CAR_SHIFT_W-1:0] in_lms_s1;
  reg [CAR_GAIN_W-1:0] in_kpc_s1;
  reg [CAR_GAIN_W-1:0] in_kic_s1;
  reg [2*CAR_RADIUS_W-1:0] in_r16_s1;
  reg [3*CAR_RADIUS_W-1:0] in_r32_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= port_keep;
    end
  end

  always @(posedge clk) begin
    in_token_s1 <= tim_car_token;
    in_cls_s1 <= sch_car_cls[TKD_CLS_W*port_lane+:TKD_CLS_W];
    in_gain_s1 <= sch_car_gain[CAR_GAIN_W*port_lane+:CAR_GAIN_W];
    in_bank_s1 <= sch_car_bank[TKD_BANK_W*port_lane+:TKD_BANK_W];
    in_cma_s1 <= reg_car_cma_shift;
    in_lms_s1 <= reg_car_lms_shift;
    in_kpc_s1 <= reg_car_kpc;
    in_kic_s1 <= reg_car_kic;
    in_r16_s1 <= reg_car_r16[2*CAR_RADIUS_W*port_lane+:2*CAR_RADIUS_W];
    in_r32_s1 <= reg_car_r32[3*CAR_RADIUS_W*port_lane+:3*CAR_RADIUS_W];
  end

  // far flags of the lag frequency, read at a decision
  wire [TKD_LANES*CAR_FREQ_FAR_W-1:0] lag_far;

  // lane contexts
  reg [TKD_LANES-1:0] ctx_live;
  reg [TKD_EPOCH_W-1:0] ctx_epoch[0:TKD_LANES-1];
  reg [CAR_MODE_W-1:0] ctx_mode[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] ctx_hold_acq;
  reg [TKD_LANES-1:0] ctx_decide;
  reg [TKD_LANES-1:0] ctx_latch;
  reg [TKD_LANES-1:0] ctx_fresh;
  reg [TKD_LANES-1:0] ctx_odd;
  reg [2:0] ctx_early[0:TKD_LANES-1];
  reg [SYM_W-1:0] ctx_symbol[0:TKD_LANES-1];
  reg [CAR_RUN_W-1:0] ctx_run[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] ctx_open;
  reg [CAR_GEN_W-1:0] ctx_gen[0:TKD_LANES-1];
  reg [TKD_CLS_W-1:0] ctx_cls[0:TKD_LANES-1];
  reg [CAR_SHIFT_W-1:0] ctx_cma[0:TKD_LANES-1];
  reg [CAR_SHIFT_W-1:0] ctx_lms[0:TKD_LANES-1];
  reg [CAR_GAIN_W-1:0] ctx_kpc[0:TKD_LANES-1];
  reg [CAR_GAIN_W-1:0] ctx_kic[0:TKD_LANES-1];
  reg [TKD_BANK_W-1:0] ctx_bank[0:TKD_LANES-1];
  reg [2*CAR_RADIUS_W-1:0] ctx_r16[0:TKD_LANES-1];
  reg [3*CAR_RADIUS_W-1:0] ctx_r32[0:TKD_LANES-1];
  reg [HIST_W-1:0] ctx_hist[0:TKD_LANES-1];

  // correction queue, entry k mod 16 holds the errors of symbol k
  reg [TKD_CPX_W-1:0] queue_err[0:TKD_LANES*CAR_DELAY-1];
  reg [TKD_SMP_W-1:0] queue_phase[0:TKD_LANES*CAR_DELAY-1];
  reg [CAR_GEN_W-1:0] queue_gen[0:TKD_LANES*CAR_DELAY-1];
  reg [TKD_LANES*CAR_DELAY-1:0] queue_valid;
  wire queue_write;
  wire [TKD_LANE_W+CAR_DELAY_W-1:0] queue_slot;
  wire queue_write_valid;

  // c1: context step
  wire [TKD_LANE_W-1:0] c1_lane = in_token_s1[TKD_HS_LANE_LSB+:TKD_LANE_W];
  wire [TKD_EPOCH_W-1:0] c1_epoch = in_token_s1[TKD_HS_EPOCH_LSB+:TKD_EPOCH_W];
  wire [TKD_HS_FLAG_W-1:0] c1_flags = in_token_s1[TKD_HS_FLAG_LSB+:TKD_HS_FLAG_W];
  wire [TKD_CPX_W-1:0] c1_sample = in_token_s1[TKD_CPX_W-1:0];

  reg c1_first;
  reg c1_latch;
  reg c1_decide;
  reg c1_sample_valid;
  reg c1_symbol;
  reg c1_enter_hold;
  reg [TKD_CLS_W-1:0] c1_cls;
  reg [CAR_SHIFT_W-1:0] c1_cma;
  reg [CAR_SHIFT_W-1:0] c1_lms;
  reg [CAR_GAIN_W-1:0] c1_kpc;
  reg [CAR_GAIN_W-1:0] c1_kic;
  reg [TKD_BANK_W-1:0] c1_bank;
  reg [2*CAR_RADIUS_W-1:0] c1_r16;
  reg [3*CAR_RADIUS_W-1:0] c1_r32;
  reg [CAR_MODE_W-1:0] c1_mode;
  reg c1_hold_acq;
  reg c1_fresh;
  reg c1_odd;
  reg [2:0] c1_early;
  reg [SYM_W-1:0] c1_index;
  reg [CAR_GEN_W-1:0] c1_gen;
  reg [HIST_W-1:0] c1_hist;
  reg [TKD_LANE_W+CAR_DELAY_W-1:0] c1_slot;
  reg c1_entry_ok;
  reg c1_apply;
  reg c1_acq;
  reg c1_phase_on;
  reg [RADII_W-1:0] c1_radii;
  reg [CAR_RUN_W-1:0] c1_run;
  reg c1_check_on;
  reg c1_check_ring;
  reg c1_window_narrow;
  reg c1_window_repeat;
  reg c1_check;
  reg c1_check_first;
  reg c1_check_last;
  reg c1_correct;
  reg c1_open;
  reg c1_open_run;
  reg c1_open_take;
  reg c1_open_correct;
  reg [CAR_FREQ_FAR_W-1:0] c1_far;

  always @(*) begin
    c1_first = !ctx_live[c1_lane] || (ctx_epoch[c1_lane] != c1_epoch);
    c1_latch = c1_first || ctx_latch[c1_lane];
    c1_decide = !c1_first && ctx_decide[c1_lane];
    c1_sample_valid = !c1_flags[TKD_PF_MARK];

    // settings
    c1_cls = c1_first ? TKD_CLS_NONE : (c1_latch ? in_cls_s1 : ctx_cls[c1_lane]);
    c1_cma = c1_latch ? in_cma_s1 : ctx_cma[c1_lane];
    c1_lms = c1_latch ? in_lms_s1 : ctx_lms[c1_lane];
    c1_kpc = c1_latch ? in_kpc_s1 : ctx_kpc[c1_lane];
    c1_kic = c1_latch ? in_kic_s1 : ctx_kic[c1_lane];
    c1_bank = c1_latch ? in_bank_s1 : ctx_bank[c1_lane];

    // mode
    c1_mode = c1_first ? CAR_MODE_ACQ : ctx_mode[c1_lane];
    c1_hold_acq = c1_first ? 1'b0 : ctx_hold_acq[c1_lane];
    c1_gen = c1_first ? {CAR_GEN_W{1'b0}} : ctx_gen[c1_lane];
    c1_fresh = c1_first ? 1'b0 : ctx_fresh[c1_lane];
    if (c1_decide) begin
      c1_mode = (c1_cls >= TKD_CLS_BPSK && c1_cls <= TKD_CLS_64QAM) ? CAR_MODE_RUN : CAR_MODE_ACQ;
      c1_fresh = 1'b1;
    end
    c1_enter_hold = c1_flags[TKD_PF_BLOCK] && (c1_mode != CAR_MODE_HOLD);
    if (c1_enter_hold) begin
      c1_hold_acq = (c1_mode == CAR_MODE_ACQ);
      c1_mode = CAR_MODE_HOLD;
      c1_gen = c1_gen + {{CAR_GEN_W - 1{1'b0}}, 1'b1};
    end
    c1_r16 = (c1_first || c1_enter_hold) ? in_r16_s1 : ctx_r16[c1_lane];
    c1_r32 = (c1_first || c1_enter_hold) ? in_r32_s1 : ctx_r32[c1_lane];
    c1_acq = (c1_mode == CAR_MODE_ACQ) || (c1_mode == CAR_MODE_HOLD && c1_hold_acq);
    c1_phase_on = (c1_mode == CAR_MODE_RUN) || (c1_mode == CAR_MODE_HOLD && !c1_hold_acq);

    // sample position, z(t) with t odd and at least 5 completes symbol (t - 5) / 2
    c1_odd = c1_first ? 1'b0 : ctx_odd[c1_lane];
    c1_early = c1_first ? 3'd0 : ctx_early[c1_lane];
    c1_index = c1_first ? {SYM_W{1'b0}} : ctx_symbol[c1_lane];
    c1_symbol = c1_sample_valid && c1_odd && (c1_early >= CAR_FIRST_SYMBOL_T);
    c1_hist = c1_first ? {HIST_W{1'b0}} : ctx_hist[c1_lane];

    // a lane loaded with a far lag frequency runs its loop open until the start correction
    c1_run = (c1_first || c1_decide) ? {CAR_RUN_W{1'b0}} : ctx_run[c1_lane];
    c1_far = lag_far[CAR_FREQ_FAR_W*c1_lane+:CAR_FREQ_FAR_W];
    c1_open = !c1_first && ctx_open[c1_lane];
    if (c1_decide) begin
      case (c1_cls)
        TKD_CLS_BPSK: c1_open = c1_far[CAR_FREQ_FAR_BPSK];
        TKD_CLS_QPSK, TKD_CLS_16QAM, TKD_CLS_64QAM: c1_open = c1_far[CAR_FREQ_FAR_SQUARE];
        TKD_CLS_8PSK: c1_open = c1_far[CAR_FREQ_FAR_8PSK];
        default: c1_open = 1'b0;
      endcase
    end
    c1_open_run = c1_open && (c1_mode == CAR_MODE_RUN);
    c1_open_take = c1_symbol && c1_open_run && (c1_run >= CAR_OPEN_FROM) && (c1_run <= CAR_OPEN_LAST);
    c1_open_correct = c1_symbol && c1_open_run && (c1_run == CAR_START_APPLY);

    // update of symbol k - 16
    c1_slot = {c1_lane, c1_index[CAR_DELAY_W-1:0]};
    c1_entry_ok = !c1_first && queue_valid[c1_slot] && (queue_gen[c1_slot] == c1_gen)
                && (c1_mode != CAR_MODE_HOLD) && !(c1_open_run && c1_run < CAR_OPEN_RUN);
    c1_apply = c1_symbol && c1_entry_ok;

    // start check of an APSK lane, counted in symbols since the decision
    c1_check_ring = (c1_cls == TKD_CLS_32APSK);
    c1_check_on = c1_symbol && (c1_mode == CAR_MODE_RUN) && (c1_cls == TKD_CLS_16APSK || c1_check_ring);
    c1_window_narrow = (c1_run >= CAR_START_FROM) && (c1_run <= CAR_SECOND_LAST)
                   && !(c1_run > CAR_START_LAST && c1_run < CAR_SECOND_FROM);
    c1_window_repeat = (c1_run >= CAR_REPEAT_FROM) && (c1_run <= CAR_REPEAT_LAST);
    c1_check = c1_check_on && (c1_window_narrow || c1_window_repeat);
    c1_check_first = (c1_run == CAR_START_FROM) || (c1_run == CAR_SECOND_FROM) || (c1_run == CAR_REPEAT_FROM);
    c1_check_last = (c1_run == CAR_START_LAST) || (c1_run == CAR_SECOND_LAST) || (c1_run == CAR_REPEAT_LAST);
    c1_correct = c1_check_on && ((c1_run == CAR_START_APPLY) || (c1_run == CAR_LATER_APPLY));

    case (c1_cls)
      TKD_CLS_16APSK: c1_radii = {16'd0, c1_r16};
      TKD_CLS_32APSK: c1_radii = c1_r32;
      default: c1_radii = {RADII_W{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_live <= {TKD_LANES{1'b0}};
      ctx_hold_acq <= {TKD_LANES{1'b0}};
      ctx_decide <= {TKD_LANES{1'b0}};
      ctx_latch <= {TKD_LANES{1'b0}};
      ctx_fresh <= {TKD_LANES{1'b0}};
      ctx_odd <= {TKD_LANES{1'b0}};
      queue_valid <= {TKD_LANES * CAR_DELAY{1'b0}};
      for (i = 0; i < TKD_LANES; i = i + 1) begin
        ctx_epoch[i] <= {TKD_EPOCH_W{1'b0}};
        ctx_mode[i] <= CAR_MODE_ACQ;
        ctx_early[i] <= 3'd0;
        ctx_symbol[i] <= {SYM_W{1'b0}};
        ctx_run[i] <= {CAR_RUN_W{1'b0}};
        ctx_open[i] <= 1'b0;
        ctx_gen[i] <= {CAR_GEN_W{1'b0}};
      end
    end else begin
      if (in_valid_s1) begin
        ctx_live[c1_lane] <= 1'b1;
        ctx_epoch[c1_lane] <= c1_epoch;
        ctx_mode[c1_lane] <= c1_mode;
        ctx_hold_acq[c1_lane] <= c1_hold_acq;
        ctx_gen[c1_lane] <= c1_gen;
        ctx_open[c1_lane] <= c1_open;
        ctx_latch[c1_lane] <= c1_flags[TKD_PF_BOUNDARY];
        ctx_decide[c1_lane] <= c1_flags[TKD_PF_BOUNDARY] && (c1_mode == CAR_MODE_HOLD);
        ctx_fresh[c1_lane] <= c1_fresh && !c1_symbol;
        if (c1_sample_valid) begin
          ctx_odd[c1_lane] <= !c1_odd;
          ctx_early[c1_lane] <= (c1_early == 3'd7) ? 3'd7 : c1_early + 3'd1;
        end else begin
          ctx_odd[c1_lane] <= c1_odd;
          ctx_early[c1_lane] <= c1_early;
        end
        if (c1_symbol) begin
          ctx_symbol[c1_lane] <= c1_index + {{SYM_W - 1{1'b0}}, 1'b1};
        end else begin
          ctx_symbol[c1_lane] <= c1_index;
        end
        if (c1_symbol && c1_run == CAR_RUN_LAST) begin
          ctx_run[c1_lane] <= CAR_LATER_APPLY;
        end else if (c1_symbol) begin
          ctx_run[c1_lane] <= c1_run + {{CAR_RUN_W - 1{1'b0}}, 1'b1};
        end else begin
          ctx_run[c1_lane] <= c1_run;
        end
        if (c1_first) begin
          for (i = 0; i < CAR_DELAY; i = i + 1) begin
            queue_valid[{c1_lane, i[CAR_DELAY_W-1:0]}] <= 1'b0;
          end
        end
      end
      if (queue_write) begin
        queue_valid[queue_slot] <= queue_write_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid_s1) begin
      ctx_cls[c1_lane] <= c1_cls;
      ctx_cma[c1_lane] <= c1_cma;
      ctx_lms[c1_lane] <= c1_lms;
      ctx_kpc[c1_lane] <= c1_kpc;
      ctx_kic[c1_lane] <= c1_kic;
      ctx_bank[c1_lane] <= c1_bank;
      ctx_r16[c1_lane] <= c1_r16;
      ctx_r32[c1_lane] <= c1_r32;
      if (c1_sample_valid) begin
        ctx_hist[c1_lane] <= {c1_hist[HIST_W-TKD_CPX_W-1:0], c1_sample};
      end else begin
        ctx_hist[c1_lane] <= c1_hist;
      end
    end
  end

  // side data pipeline
  reg [LAST:2] pipe_valid;
  reg [SIDE_W-1:0] pipe_side[2:LAST];
  reg [SIDE_W-1:0] c1_side;

  always @(*) begin
    c1_side = {SIDE_W{1'b0}};
    c1_side[SD_LANE+:TKD_LANE_W] = c1_lane;
    c1_side[SD_EPOCH+:TKD_EPOCH_W] = c1_epoch;
    c1_side[SD_SEQ+:TKD_SEQ_W] = in_token_s1[TKD_HS_SEQ_LSB+:TKD_SEQ_W];
    c1_side[SD_BOUNDARY] = c1_flags[TKD_PF_BOUNDARY];
    c1_side[SD_BLOCK] = c1_flags[TKD_PF_BLOCK];
    c1_side[SD_EMIT] = c1_symbol || c1_flags[TKD_PF_BOUNDARY] || c1_flags[TKD_PF_BLOCK];
    c1_side[SD_SYMBOL] = c1_symbol;
    c1_side[SD_ACQ] = c1_acq;
    c1_side[SD_CLS+:TKD_CLS_W] = c1_cls;
    c1_side[SD_INDEX+:SYM_W] = c1_index;
    c1_side[SD_MODE+:CAR_MODE_W] = c1_mode;
    c1_side[SD_GEN+:CAR_GEN_W] = c1_gen;
    c1_side[SD_FRESH] = c1_fresh;
    c1_side[SD_FIRST] = c1_first;
    c1_side[SD_DECIDE] = c1_decide;
    c1_side[SD_HOLD] = c1_enter_hold;
    c1_side[SD_APPLY] = c1_apply;
    c1_side[SD_PHASE] = c1_phase_on;
    c1_side[SD_CHECK] = c1_check;
    c1_side[SD_CHECK_FIRST] = c1_check_first;
    c1_side[SD_CHECK_LAST] = c1_check_last;
    c1_side[SD_CHECK_RING] = c1_check_ring;
    c1_side[SD_CHECK_REPEAT] = c1_window_repeat;
    c1_side[SD_CORRECT] = c1_correct;
    c1_side[SD_OPEN] = c1_open_take;
    c1_side[SD_OPEN_FIRST] = c1_run == CAR_OPEN_FROM;
    c1_side[SD_OPEN_LAST] = c1_run == CAR_OPEN_LAST;
    c1_side[SD_OPEN_CORRECT] = c1_open_correct;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {LAST - 1{1'b0}};
    end else begin
      pipe_valid <= {pipe_valid[LAST-1:2], in_valid_s1};
    end
  end

  always @(posedge clk) begin
    pipe_side[2] <= c1_side;
    for (i = 3; i <= LAST; i = i + 1) begin
      pipe_side[i] <= pipe_side[i-1];
    end
  end

  // c1 outputs for the update, the phase loop and the slicer points
  reg [TKD_CPX_W-1:0] c2_err;
  reg [WINDOW_W-1:0] c2_update_window;
  reg [CAR_SHIFT_W-1:0] c2_shift;
  reg signed [TKD_SMP_W-1:0] c2_phase_err;
  reg [CAR_GAIN_W-1:0] c2_kpc;
  reg [CAR_GAIN_W-1:0] c2_kic;
  reg [WINDOW_W-1:0] fir_window[2:5];
  reg [CAR_GAIN_W-1:0] gain_pipe[2:4];
  reg [RADII_W-1:0] radii_pipe[2:15];

  always @(posedge clk) begin
    c2_err <= queue_err[c1_slot];
    c2_update_window <= c1_hist[(CAR_UPD_LAG-1)*TKD_CPX_W+:WINDOW_W];
    c2_shift <= (c1_mode == CAR_MODE_ACQ) ? c1_cma : c1_lms;
    c2_phase_err <= (c1_symbol && c1_entry_ok) ? queue_phase[c1_slot] : {TKD_SMP_W{1'b0}};
    c2_kpc <= c1_kpc;
    c2_kic <= c1_kic;
    fir_window[2] <= {c1_hist[0+:WINDOW_W-TKD_CPX_W], c1_sample};
    gain_pipe[2] <= in_gain_s1;
    radii_pipe[2] <= c1_radii;
    for (i = 3; i <= 5; i = i + 1) begin
      fir_window[i] <= fir_window[i-1];
    end
    for (i = 3; i <= 4; i = i + 1) begin
      gain_pipe[i] <= gain_pipe[i-1];
    end
    for (i = 3; i <= 15; i = i + 1) begin
      radii_pipe[i] <= radii_pipe[i-1];
    end
  end

  // c2 to c4: tap update of symbol k - 16
  wire [CAR_TAPS*2*CAR_PROD_W-1:0] c5_delta;

  tkd_car_update u_update (
      .clk(clk),
      .in_err(c2_err),
      .in_sample(c2_update_window),
      .in_shift(c2_shift),
      .out_delta(c5_delta)
  );

  // start correction of the check window, a multiple of the outer point spacing
  wire [TKD_LANES*CAR_STEPS_W-1:0] apsk_start;
  wire [CAR_STEPS_W-1:0] c2_steps = apsk_start[CAR_STEPS_W*pipe_side[2][SD_LANE+:TKD_LANE_W]+:CAR_STEPS_W];
  reg [CAR_PHASE_W-1:0] c2_correction;

  always @(*) begin
    if (pipe_side[2][SD_CHECK_RING]) begin
      c2_correction = {{CAR_PHASE_W - 28 - CAR_STEPS_W{c2_steps[CAR_STEPS_W-1]}}, c2_steps, 28'd0};
    end else if (c2_steps == 3'b001) begin
      c2_correction = CAR_THIRTY_DEGREES;
    end else if (c2_steps == 3'b111) begin
      c2_correction = -CAR_THIRTY_DEGREES;
    end else begin
      c2_correction = {CAR_PHASE_W{1'b0}};
    end
  end

  // start correction of a lane loaded with a far lag frequency, the angle of y'^M over M
  wire [TKD_LANES*CAR_ANGLE_W-1:0] open_angle;
  wire [TKD_CLS_W-1:0] c2_open_cls = pipe_side[2][SD_CLS+:TKD_CLS_W];
  wire [CAR_ANGLE_W-1:0] c2_open_angle = open_angle[CAR_ANGLE_W*pipe_side[2][SD_LANE+:TKD_LANE_W]+:CAR_ANGLE_W];
  wire c2_open_correct = pipe_side[2][SD_OPEN_CORRECT];
  wire [CAR_PHASE_W-1:0] c2_open_shift = (c2_open_cls == TKD_CLS_BPSK) ? {c2_open_angle[CAR_ANGLE_W-1], c2_open_angle, 15'd0}
                                       : (c2_open_cls == TKD_CLS_8PSK) ? {{3{c2_open_angle[CAR_ANGLE_W-1]}}, c2_open_angle, 13'd0}
                                       : {{2{c2_open_angle[CAR_ANGLE_W-1]}}, c2_open_angle, 14'd0};

  // c2 and c3: phase loop, theta(k) = phi(k - 15)
  wire [SIDE_W-1:0] c3_side = pipe_side[3];
  wire [TKD_LANE_W-1:0] c3_lane = c3_side[SD_LANE+:TKD_LANE_W];
  reg [CAR_PHASE_W-1:0] c3_apsk_omega;
  reg [CAR_PHASE_W-1:0] c3_start_phi;
  reg c3_carry;
  reg c3_add_rate;
  wire [CAR_PHASE_W-1:0] c4_theta;

  tkd_car_phase u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .in_phase_err(c2_phase_err),
      .in_kpc(c2_kpc),
      .in_kic(c2_kic),
      .early_lane(pipe_side[2][SD_LANE+:TKD_LANE_W]),
      .early_hold(pipe_side[2][SD_MODE+:CAR_MODE_W] == CAR_MODE_HOLD),
      .step_valid(pipe_valid[3]),
      .step_lane(c3_lane),
      .step_first(c3_side[SD_FIRST]),
      .step_decide(c3_side[SD_DECIDE]),
      .step_carry(c3_carry),
      .step_add_rate(c3_add_rate),
      .step_symbol(c3_side[SD_SYMBOL]),
      .step_on(c3_side[SD_PHASE]),
      .step_hold(c3_side[SD_MODE+:CAR_MODE_W] == CAR_MODE_HOLD),
      .step_omega(c3_apsk_omega),
      .step_phi(c3_start_phi),
      .early_correct(pipe_side[2][SD_CORRECT] || c2_open_correct),
      .early_shift(c2_open_correct ? c2_open_shift : c2_correction),
      .out_theta(c4_theta)
  );

  reg [CAR_PHASE_W-1:0] theta_pipe[5:13];

  always @(posedge clk) begin
    theta_pipe[5] <= c4_theta;
    for (i = 6; i <= 13; i = i + 1) begin
      theta_pipe[i] <= theta_pipe[i-1];
    end
  end

  // c4 and c5: tap store, gain scaling and tap write
  wire [TKD_LANE_W-1:0] c4_lane = pipe_side[4][SD_LANE+:TKD_LANE_W];
  wire [SIDE_W-1:0] c5_side = pipe_side[5];
  wire [TKD_LANE_W-1:0] c5_lane = c5_side[SD_LANE+:TKD_LANE_W];
  wire [COEF_W-1:0] c6_coef;
  wire [TKD_LANE_W-1:0] noise_tap_lane;
  wire [COEF_W-1:0] noise_coef;

  tkd_car_taps u_taps (
      .clk(clk),
      .scale_lane(c4_lane),
      .scale_gain(gain_pipe[4]),
      .write_valid(pipe_valid[5]),
      .write_lane(c5_lane),
      .write_first(c5_side[SD_FIRST]),
      .write_decide(c5_side[SD_DECIDE]),
      .write_apply(c5_side[SD_APPLY]),
      .write_delta(c5_delta),
      .out_coef(c6_coef),
      .noise_lane(noise_tap_lane),
      .noise_coef(noise_coef)
  );

  reg c6_valid;
  reg [WINDOW_W-1:0] c6_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c6_valid <= 1'b0;
    end else begin
      c6_valid <= pipe_valid[5] && c5_side[SD_SYMBOL];
    end
  end

  always @(posedge clk) begin
    c6_window <= fir_window[5];
  end

  // c6 to c12: equalizer
  wire c13_valid;
  wire [TKD_CPX_W-1:0] c13_y;

  tkd_car_fir u_fir (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(c6_valid),
      .in_coef(c6_coef),
      .in_sample(c6_window),
      .out_valid(c13_valid),
      .out_y(c13_y)
  );

  // c13 to c17: derotator, CMA error and slicer points
  wire c18_valid;
  wire [TKD_CPX_W-1:0] c18_y;
  wire [TKD_SMP_W-1:0] c18_cos;
  wire [TKD_SMP_W-1:0] c18_sin;
  wire [TKD_CPX_W-1:0] c18_cma;
  wire [CAR_VALUES*TKD_SMP_W-1:0] c18_values;
  wire [CAR_VALUES*2*TKD_SMP_W-1:0] c18_squares;

  tkd_car_rotate u_rotate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(c13_valid),
      .in_phase(theta_pipe[13]),
      .in_x(c13_y),
      .out_valid(c18_valid),
      .out_x(c18_y),
      .out_cos(c18_cos),
      .out_sin(c18_sin)
  );

  tkd_car_cma u_cma (
      .clk(clk),
      .in_y(c13_y),
      .out_err(c18_cma)
  );

  tkd_car_points u_points (
      .clk(clk),
      .in_cls(pipe_side[15][SD_CLS+:TKD_CLS_W]),
      .in_r1(radii_pipe[15][0+:CAR_RADIUS_W]),
      .in_r2(radii_pipe[15][CAR_RADIUS_W+:CAR_RADIUS_W]),
      .in_r3(radii_pipe[15][2*CAR_RADIUS_W+:CAR_RADIUS_W]),
      .out_values(c18_values),
      .out_squares(c18_squares)
  );

  // c18 to c26: slicer
  wire [TKD_SY_DEC_W-1:0] c27_label;
  wire [TKD_CPX_W-1:0] c27_point;

  tkd_car_slicer u_slicer (
      .clk(clk),
      .in_cls(pipe_side[18][SD_CLS+:TKD_CLS_W]),
      .in_y(c18_y),
      .in_values(c18_values),
      .in_squares(c18_squares),
      .out_label(c27_label),
      .out_point(c27_point)
  );

  reg [TKD_CPX_W-1:0] y_pipe[19:27];
  reg [2*TKD_SMP_W-1:0] trig_pipe[19:27];
  reg [TKD_CPX_W-1:0] cma_pipe[19:30];

  always @(posedge clk) begin
    y_pipe[19] <= c18_y;
    trig_pipe[19] <= {c18_sin, c18_cos};
    cma_pipe[19] <= c18_cma;
    for (i = 20; i <= 27; i = i + 1) begin
      y_pipe[i] <= y_pipe[i-1];
      trig_pipe[i] <= trig_pipe[i-1];
    end
    for (i = 20; i <= 30; i = i + 1) begin
      cma_pipe[i] <= cma_pipe[i-1];
    end
  end

  // symbol token
  wire [SIDE_W-1:0] c27_side = pipe_side[27];
  wire c27_symbol = c27_side[SD_SYMBOL];
  reg [TKD_SY_W-1:0] out_token;

  always @(*) begin
    out_token = {TKD_SY_W{1'b0}};
    if (c27_symbol) begin
      out_token[TKD_SY_I_LSB+:TKD_CPX_W] = y_pipe[27];
      if (!c27_side[SD_ACQ]) begin
        out_token[TKD_SY_DEC_LSB+:TKD_SY_DEC_W] = c27_label;
      end
    end
    out_token[TKD_SY_CLS_LSB+:TKD_CLS_W] = c27_side[SD_CLS+:TKD_CLS_W];
    out_token[TKD_SY_SEQ_LSB+:TKD_SEQ_W] = c27_side[SD_SEQ+:TKD_SEQ_W];
    out_token[TKD_SY_EPOCH_LSB+:TKD_EPOCH_W] = c27_side[SD_EPOCH+:TKD_EPOCH_W];
    out_token[TKD_SY_LANE_LSB+:TKD_LANE_W] = c27_side[SD_LANE+:TKD_LANE_W];
    out_token[TKD_SY_FLAG_LSB+TKD_PF_ACQ] = c27_side[SD_ACQ];
    out_token[TKD_SY_FLAG_LSB+TKD_PF_BOUNDARY] = c27_side[SD_BOUNDARY];
    out_token[TKD_SY_FLAG_LSB+TKD_PF_BLOCK] = c27_side[SD_BLOCK];
    out_token[TKD_SY_FLAG_LSB+TKD_PF_MARK] = !c27_symbol;
  end

  assign car_sym_valid = pipe_valid[27] && c27_side[SD_EMIT];
  assign car_sym_token = out_token;

  // c27 to c30: decision-directed errors
  wire [TKD_SMP_W-1:0] c30_phase_err;
  wire [TKD_CPX_W-1:0] c30_lms_err;

  tkd_car_error u_error (
      .clk(clk),
      .in_y(y_pipe[27]),
      .in_point(c27_point),
      .in_cos(trig_pipe[27][0+:TKD_SMP_W]),
      .in_sin(trig_pipe[27][TKD_SMP_W+:TKD_SMP_W]),
      .out_phase_err(c30_phase_err),
      .out_lms_err(c30_lms_err)
  );

  // c30: queue write, only for the epoch still in the context
  wire [SIDE_W-1:0] c30_side = pipe_side[LAST];
  wire [TKD_LANE_W-1:0] c30_lane = c30_side[SD_LANE+:TKD_LANE_W];
  wire [CAR_MODE_W-1:0] c30_mode = c30_side[SD_MODE+:CAR_MODE_W];
  // a write in the cycle the lane starts a new epoch would undo the queue clear
  assign queue_write = pipe_valid[LAST] && c30_side[SD_SYMBOL] && ctx_live[c30_lane]
                     && (ctx_epoch[c30_lane] == c30_side[SD_EPOCH+:TKD_EPOCH_W])
                     && !(in_valid_s1 && c1_first && c1_lane == c30_lane);
  assign queue_slot = {c30_lane, c30_side[SD_INDEX+:CAR_DELAY_W]};
  assign queue_write_valid = (c30_mode != CAR_MODE_HOLD);

  always @(posedge clk) begin
    if (queue_write) begin
      queue_err[queue_slot] <= (c30_mode == CAR_MODE_ACQ) ? cma_pipe[30] : c30_lms_err;
      queue_phase[queue_slot] <= (c30_mode == CAR_MODE_RUN && !c30_side[SD_FRESH])
                               ? c30_phase_err : {TKD_SMP_W{1'b0}};
      queue_gen[queue_slot] <= c30_side[SD_GEN+:CAR_GEN_W];
    end
  end

  // noise gain of the held taps, requested when a block token has passed the tap write
  wire noise_request = pipe_valid[6] && pipe_side[6][SD_HOLD];
  reg [TKD_BANK_W-1:0] bank_pipe[2:6];
  reg [TKD_HS_SHIFT_W-1:0] shift_pipe[2:6];

  always @(posedge clk) begin
    bank_pipe[2] <= c1_bank;
    shift_pipe[2] <= in_token_s1[TKD_HS_SHIFT_LSB+:TKD_HS_SHIFT_W];
    for (i = 3; i <= 6; i = i + 1) begin
      bank_pipe[i] <= bank_pipe[i-1];
      shift_pipe[i] <= shift_pipe[i-1];
    end
  end

  tkd_car_noise u_noise (
      .clk(clk),
      .rst_n(rst_n),
      .req_set(noise_request),
      .req_lane(pipe_side[6][SD_LANE+:TKD_LANE_W]),
      .req_epoch(pipe_side[6][SD_EPOCH+:TKD_EPOCH_W]),
      .req_bank(bank_pipe[6]),
      .req_shift(shift_pipe[6]),
      .tap_lane(noise_tap_lane),
      .tap_coef(noise_coef),
      .out_valid(car_cum_eqg_valid),
      .out_lane(car_cum_eqg_lane),
      .out_epoch(car_cum_eqg_epoch),
      .out_mant(car_cum_eqg_mant),
      .out_exp(car_cum_eqg_exp)
  );

  // apsk offset estimate and phase of the block
  wire [SIDE_W-1:0] c29_side = pipe_side[29];
  wire [TKD_LANES-1:0] apsk_ready;
  wire [TKD_LANES*CAR_PHASE_W-1:0] apsk_omega12;
  wire [TKD_LANES*CAR_PHASE_W-1:0] apsk_omega16;
  wire [TKD_LANES*CAR_POWERS*CAR_ANGLE_W-1:0] apsk_theta;
  wire [TKD_LANES*CAR_POWERS*CAR_ANGLE_W-1:0] apsk_delta;
  wire [TKD_LANES*CAR_RINGS*CAR_ANGLE_W-1:0] apsk_inner;

  tkd_car_apsk u_apsk (
      .clk(clk),
      .rst_n(rst_n),
      .in_y(c13_y),
      .in_yd(c18_y),
      .in_theta(theta_pipe[13]),
      .in_valid(pipe_valid[29]),
      .in_lane(c29_side[SD_LANE+:TKD_LANE_W]),
      .in_symbol(c29_side[SD_SYMBOL]),
      .in_index(c29_side[SD_INDEX+:SYM_W]),
      .in_hold(c29_side[SD_MODE+:CAR_MODE_W] == CAR_MODE_HOLD),
      .in_enter(c29_side[SD_HOLD]),
      .in_first(c29_side[SD_FIRST]),
      .in_end(c29_side[SD_BOUNDARY] && c29_side[SD_MODE+:CAR_MODE_W] == CAR_MODE_HOLD),
      .in_check(c29_side[SD_CHECK]),
      .in_check_first(c29_side[SD_CHECK_FIRST]),
      .in_check_last(c29_side[SD_CHECK_LAST]),
      .in_check_ring(c29_side[SD_CHECK_RING]),
      .in_check_repeat(c29_side[SD_CHECK_REPEAT]),
      .in_r16(c1_r16),
      .in_r32(c1_r32),
      .est_ready(apsk_ready),
      .est_omega12(apsk_omega12),
      .est_omega16(apsk_omega16),
      .est_theta(apsk_theta),
      .est_delta(apsk_delta),
      .est_inner(apsk_inner),
      .est_start(apsk_start)
  );

  wire car_unused = ^{c18_valid, apsk_ready};

  // lag frequency of the fourth and eighth power
  wire [TKD_LANES*CAR_PHASE_W-1:0] lag_f4;
  wire [TKD_LANES*CAR_PHASE_W-1:0] lag_f8;
  wire [TKD_LANES-1:0] lag_ready;
  wire [2*TKD_SMP_W-1:0] lag_r2;
  wire [2*TKD_SMP_W-1:0] lag_r4;
  wire [SIDE_W-1:0] c18_side = pipe_side[18];

  tkd_car_lag u_lag (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pipe_valid[18]),
      .in_lane(c18_side[SD_LANE+:TKD_LANE_W]),
      .in_symbol(c18_side[SD_SYMBOL]),
      .in_hold(c18_side[SD_MODE+:CAR_MODE_W] == CAR_MODE_HOLD),
      .in_enter(c18_side[SD_HOLD]),
      .in_end(c18_side[SD_BOUNDARY] && c18_side[SD_MODE+:CAR_MODE_W] == CAR_MODE_HOLD),
      .in_y(c18_y),
      .out_r2(lag_r2),
      .out_r4(lag_r4),
      .est_f4(lag_f4),
      .est_f8(lag_f8),
      .est_far(lag_far),
      .est_ready(lag_ready)
  );

  wire lag_unused = ^lag_ready;

  tkd_car_lag_phase u_lag_phase (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pipe_valid[18]),
      .in_lane(c18_side[SD_LANE+:TKD_LANE_W]),
      .in_take(c18_side[SD_OPEN]),
      .in_first(c18_side[SD_OPEN_FIRST]),
      .in_last(c18_side[SD_OPEN_LAST]),
      .in_power((c18_side[SD_CLS+:TKD_CLS_W] == TKD_CLS_BPSK) ? CAR_OPEN_POWER2
                : (c18_side[SD_CLS+:TKD_CLS_W] == TKD_CLS_8PSK) ? CAR_OPEN_POWER8 : CAR_OPEN_POWER4),
      .in_r2(lag_r2),
      .in_r4(lag_r4),
      .est_angle(open_angle)
  );

  // start values of a decision, selected a stage ahead of the loop step
  wire [TKD_LANE_W-1:0] c2_lane = pipe_side[2][SD_LANE+:TKD_LANE_W];
  wire [TKD_CLS_W-1:0] c2_cls = pipe_side[2][SD_CLS+:TKD_CLS_W];
  wire [CAR_POWERS*CAR_ANGLE_W-1:0] c2_delta_lane = apsk_delta[CAR_POWERS*CAR_ANGLE_W*c2_lane+:CAR_POWERS*CAR_ANGLE_W];
  wire [CAR_ANGLE_W-1:0] c2_delta2 = c2_delta_lane[0+:CAR_ANGLE_W];
  wire [CAR_ANGLE_W-1:0] c2_delta4 = c2_delta_lane[CAR_ANGLE_W+:CAR_ANGLE_W];
  wire [CAR_ANGLE_W-1:0] c2_delta8 = c2_delta_lane[2*CAR_ANGLE_W+:CAR_ANGLE_W];
  wire [CAR_POWERS*CAR_ANGLE_W-1:0] c2_theta_lane = apsk_theta[CAR_POWERS*CAR_ANGLE_W*c2_lane+:CAR_POWERS*CAR_ANGLE_W];
  wire [CAR_RINGS*CAR_ANGLE_W-1:0] c2_inner_lane = apsk_inner[CAR_RINGS*CAR_ANGLE_W*c2_lane+:CAR_RINGS*CAR_ANGLE_W];
  wire c2_square = (c2_cls == TKD_CLS_QPSK) || (c2_cls == TKD_CLS_16QAM) || (c2_cls == TKD_CLS_64QAM);
  wire [CAR_FREQ_FAR_W-1:0] c2_far = lag_far[CAR_FREQ_FAR_W*c2_lane+:CAR_FREQ_FAR_W];
  wire [CAR_PHASE_W-1:0] c2_lag4 = lag_f4[CAR_PHASE_W*c2_lane+:CAR_PHASE_W];
  wire [CAR_PHASE_W-1:0] c2_lag8 = lag_f8[CAR_PHASE_W*c2_lane+:CAR_PHASE_W];
  wire [CAR_PHASE_W-1:0] c2_rate2 = c2_far[CAR_FREQ_FAR_BPSK] ? c2_lag4 : {{6{c2_delta2[CAR_ANGLE_W-1]}}, c2_delta2, 10'd0};
  wire [CAR_PHASE_W-1:0] c2_rate4 = c2_far[CAR_FREQ_FAR_SQUARE] ? c2_lag4 : {{7{c2_delta4[CAR_ANGLE_W-1]}}, c2_delta4, 9'd0};
  wire [CAR_PHASE_W-1:0] c2_rate8 = c2_far[CAR_FREQ_FAR_8PSK] ? c2_lag8 : {{8{c2_delta8[CAR_ANGLE_W-1]}}, c2_delta8, 8'd0};

  always @(posedge clk) begin
    // omega from the estimate of the committed class, the lag frequency beyond the range of h
    c3_apsk_omega <= (c2_cls == TKD_CLS_16APSK) ? apsk_omega12[CAR_PHASE_W*c2_lane+:CAR_PHASE_W]
                   : (c2_cls == TKD_CLS_32APSK) ? apsk_omega16[CAR_PHASE_W*c2_lane+:CAR_PHASE_W]
                   : (c2_cls == TKD_CLS_BPSK) ? c2_rate2
                   : (c2_cls == TKD_CLS_8PSK) ? c2_rate8
                   : c2_square ? c2_rate4
                   : {CAR_PHASE_W{1'b0}};

    // phase of y'^M over the block divided by M, for APSK that of the inner ring's fourth power
    c3_start_phi <= (c2_cls == TKD_CLS_BPSK) ? {1'b0, c2_theta_lane[0+:CAR_ANGLE_W], 15'd0}
                  : (c2_cls == TKD_CLS_8PSK) ? {3'b000, c2_theta_lane[2*CAR_ANGLE_W+:CAR_ANGLE_W], 13'd0}
                  : c2_square ? {2'b00, c2_theta_lane[CAR_ANGLE_W+:CAR_ANGLE_W], 14'd0}
                  : (c2_cls == TKD_CLS_16APSK) ? {2'b00, c2_inner_lane[0+:CAR_ANGLE_W], 14'd0}
                  : (c2_cls == TKD_CLS_32APSK) ? {2'b00, c2_inner_lane[CAR_ANGLE_W+:CAR_ANGLE_W], 14'd0}
                  : {CAR_PHASE_W{1'b0}};

    // classes whose decision adds the phase of the block to the held loop, and those that also add its frequency
    c3_add_rate <= (c2_cls == TKD_CLS_BPSK) || (c2_cls == TKD_CLS_8PSK) || c2_square;
    c3_carry <= (c2_cls == TKD_CLS_BPSK) || (c2_cls == TKD_CLS_8PSK) || c2_square || (c2_cls == TKD_CLS_16APSK)
              || (c2_cls == TKD_CLS_32APSK);
  end

endmodule
