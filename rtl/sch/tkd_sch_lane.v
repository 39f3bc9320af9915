module tkd_sch_lane (
    clk,
    rst_n,
    lane_id,
    cfg_cyc_budget,
    cfg_cum_budget,
    cfg_spacing,
    cfg_settle,
    cfg_max_burst,
    cfg_tree_select,
    psd_floor,
    psd_fcode,
    ddc_adc_count,
    reg_reset,
    reg_pending,
    reg_retune,
    pend_enable,
    pend_auto,
    pend_clen,
    pend_centre,
    pend_bandwidth,
    pend_base,
    pend_quota,
    pend_weight,
    pend_ncode,
    pend_gain,
    take,
    reset_done,
    close_request,
    events,
    claim_want,
    claim_grant,
    claim_centre,
    claim_width,
    claimed,
    claimed_centre,
    ddc_commit,
    ddc_enable,
    ddc_nco,
    ddc_dcode,
    ddc_gain,
    cmd_req,
    cmd_op,
    cmd_index,
    cmd_anchor,
    cmd_kind,
    cmd_epoch,
    cmd_tune_epoch,
    cmd_clen,
    cmd_base,
    cmd_quota,
    cmd_ack,
    ans_valid,
    ans_accept,
    cap_epoch,
    cap_capture_done,
    cap_boundary,
    cap_overflow,
    cap_drained,
    cap_wr_seq,
    cyc_req,
    cyc_grant,
    cyc_cancel,
    cyc_result_valid,
    cyc_result,
    cum_block_done,
    cum_req,
    cum_grant,
    cum_cancel,
    cum_result_valid,
    cum_result,
    job_busy,
    recip_req,
    recip_x,
    recip_ack,
    recip_valid,
    recip_zero,
    recip_mant,
    recip_exp,
    alloc_req,
    alloc_release,
    alloc_grant,
    alloc_granted,
    llr_req_valid,
    llr_req_seq,
    llr_record_seen,
    llr_record_snr,
    dma_idle,
    dma_error,
    rec_req,
    rec_ack,
    rec_fields,
    idx_start,
    idx_fail_seq,
    idx_fails,
    idx_settle,
    idx_cyc_budget,
    idx_spacing,
    idx_cum_budget,
    idx_anchor,
    idx_next,
    idx_acq_start,
    idx_span,
    idx_reject_gap,
    state,
    epoch_cur,
    epoch_dem,
    ddc_epoch,
    dcode,
    clen,
    weight,
    ncode,
    bandwidth,
    gain,
    floor_level,
    fcode,
    rate,
    offset,
    bank,
    hint,
    recip,
    cls,
    cls_gain,
    noise,
    snr,
    tree_bank,
    tree_held
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cap_defs.vh"
  `include "tkd_dma_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam S = TKD_SEQ_W;

  // internal steps
  localparam STEP_W = 5;
  localparam [4:0] ST_OFF = 5'd0;
  localparam [4:0] ST_TUNE = 5'd1;
  localparam [4:0] ST_TUNING = 5'd2;
  localparam [4:0] ST_RING = 5'd3;
  localparam [4:0] ST_START = 5'd4;
  localparam [4:0] ST_CAPTURE = 5'd5;
  localparam [4:0] ST_ANALYSE = 5'd6;
  localparam [4:0] ST_RECIP = 5'd7;
  localparam [4:0] ST_ADMIT = 5'd8;
  localparam [4:0] ST_ANCHOR = 5'd9;
  localparam [4:0] ST_ACQ_BLOCK = 5'd10;
  localparam [4:0] ST_ACQ_BND = 5'd11;
  localparam [4:0] ST_ACQ_DEMOD = 5'd12;
  localparam [4:0] ST_ACQUIRE = 5'd13;
  localparam [4:0] ST_DECIDE = 5'd14;
  localparam [4:0] ST_RUN = 5'd15;
  localparam [4:0] ST_RECLASS = 5'd16;
  localparam [4:0] ST_FAIL_END = 5'd17;
  localparam [4:0] ST_FAIL = 5'd18;
  localparam [4:0] ST_BACKOFF = 5'd19;
  localparam [4:0] ST_DRAIN = 5'd20;
  localparam [4:0] ST_HALT = 5'd21;
  localparam [4:0] ST_RESET = 5'd22;
  localparam [4:0] ST_STOP = 5'd23;
  localparam [4:0] ST_OFF_RESET = 5'd24;
  localparam [4:0] ST_EXPIRE = 5'd25;

  // what follows a stop
  localparam [1:0] AFTER_TUNE = 2'd0;
  localparam [1:0] AFTER_OFF = 2'd1;
  localparam [1:0] AFTER_FAIL = 2'd2;

  // command sub-steps
  localparam [1:0] CS_IDLE = 2'd0;
  localparam [1:0] CS_SEND = 2'd1;
  localparam [1:0] CS_WAIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [TKD_LANE_W-1:0] lane_id;
  input wire [SCH_CYC_BUDGET_W-1:0] cfg_cyc_budget;
  input wire [SCH_CUM_BUDGET_W-1:0] cfg_cum_budget;
  input wire [SCH_SPACING_W-1:0] cfg_spacing;
  input wire [SCH_SETTLE_W-1:0] cfg_settle;
  input wire [SCH_MAX_BURST_W-1:0] cfg_max_burst;
  input wire cfg_tree_select;
  input wire [SCH_FLOOR_W-1:0] psd_floor;
  input wire [SCH_FCODE_W-1:0] psd_fcode;
  input wire [TKD_TS_W-1:0] ddc_adc_count;
  input wire reg_reset;
  input wire reg_pending;
  input wire reg_retune;
  input wire pend_enable;
  input wire pend_auto;
  input wire [TKD_CLEN_W-1:0] pend_clen;
  input wire [SCH_CENTRE_W-1:0] pend_centre;
  input wire [SCH_BW_W-1:0] pend_bandwidth;
  input wire [SCH_BASE_W-1:0] pend_base;
  input wire [SCH_QUOTA_W-1:0] pend_quota;
  input wire [SCH_WEIGHT_W-1:0] pend_weight;
  input wire [SCH_NCODE_W-1:0] pend_ncode;
  input wire [SCH_GAIN_W-1:0] pend_gain;
  output reg take;
  output reg reset_done;
  output wire close_request;
  output reg [SCH_EVENT_W-1:0] events;
  output wire claim_want;
  input wire claim_grant;
  input wire [SCH_DET_CENTRE_W-1:0] claim_centre;
  input wire [SCH_DET_WIDTH_W-1:0] claim_width;
  output wire claimed;
  output reg [SCH_DET_CENTRE_W-1:0] claimed_centre;
  output reg ddc_commit;
  output reg ddc_enable;
  output reg [TKD_NCO_W-1:0] ddc_nco;
  output reg [TKD_DCODE_W-1:0] ddc_dcode;
  output reg [SCH_DDC_GAIN_W-1:0] ddc_gain;
  output reg cmd_req;
  output reg [TKD_CAP_OP_W-1:0] cmd_op;
  output reg [S-1:0] cmd_index;
  output reg [S-1:0] cmd_anchor;
  output reg [TKD_CAP_KIND_W-1:0] cmd_kind;
  output reg [TKD_EPOCH_W-1:0] cmd_epoch;
  output reg [TKD_EPOCH_W-1:0] cmd_tune_epoch;
  output reg [TKD_CLEN_W-1:0] cmd_clen;
  output reg [SCH_BASE_W-1:0] cmd_base;
  output reg [SCH_QUOTA_W-1:0] cmd_quota;
  input wire cmd_ack;
  input wire ans_valid;
  input wire ans_accept;
  input wire [TKD_EPOCH_W-1:0] cap_epoch;
  input wire cap_capture_done;
  input wire cap_boundary;
  input wire cap_overflow;
  input wire cap_drained;
  input wire [S-1:0] cap_wr_seq;
  output reg cyc_req;
  input wire cyc_grant;
  output reg cyc_cancel;
  input wire cyc_result_valid;
  input wire [TKD_CYR_W-1:0] cyc_result;
  input wire cum_block_done;
  output reg cum_req;
  input wire cum_grant;
  output reg cum_cancel;
  input wire cum_result_valid;
  input wire [TKD_CMR_W-1:0] cum_result;
  input wire job_busy;
  output reg recip_req;
  output wire [SCH_RECIP_IN_W-1:0] recip_x;
  input wire recip_ack;
  input wire recip_valid;
  input wire recip_zero;
  input wire [15:0] recip_mant;
  input wire [5:0] recip_exp;
  output reg alloc_req;
  output reg alloc_release;
  input wire alloc_grant;
  input wire alloc_granted;
  input wire llr_req_valid;
  input wire [S-1:0] llr_req_seq;
  input wire llr_record_seen;
  input wire [SCH_SNR_W-1:0] llr_record_snr;
  input wire dma_idle;
  input wire dma_error;
  output reg rec_req;
  input wire rec_ack;
  output reg [TKD_DR_W-1:0] rec_fields;
  output reg [S-1:0] idx_start;
  output reg [S-1:0] idx_fail_seq;
  output reg [SCH_FAIL_W-1:0] idx_fails;
  output reg [SCH_SETTLE_W-1:0] idx_settle;
  output reg [SCH_CYC_BUDGET_W-1:0] idx_cyc_budget;
  output reg [SCH_SPACING_W-1:0] idx_spacing;
  output reg [SCH_CUM_BUDGET_W-1:0] idx_cum_budget;
  input wire [S-1:0] idx_anchor;
  input wire [S-1:0] idx_next;
  input wire [S-1:0] idx_acq_start;
  input wire [S-1:0] idx_span;
  input wire [S-1:0] idx_reject_gap;
  output reg [SCH_STATE_W-1:0] state;
  output reg [TKD_EPOCH_W-1:0] epoch_cur;
  output reg [TKD_EPOCH_W-1:0] epoch_dem;
  output reg [TKD_EPOCH_W-1:0] ddc_epoch;
  output reg [TKD_DCODE_W-1:0] dcode;
  output reg [TKD_CLEN_W-1:0] clen;
  output reg [SCH_WEIGHT_W-1:0] weight;
  output reg [SCH_NCODE_W-1:0] ncode;
  output reg [SCH_BW_W-1:0] bandwidth;
  output reg [SCH_GAIN_W-1:0] gain;
  output reg [SCH_FLOOR_W-1:0] floor_level;
  output reg [SCH_FCODE_W-1:0] fcode;
  output reg [SCH_RATE_W-1:0] rate;
  output reg [SCH_OFFSET_W-1:0] offset;
  output reg [TKD_BANK_W-1:0] bank;
  output reg [TKD_HINT_W-1:0] hint;
  output reg [SCH_RECIP_W-1:0] recip;
  output reg [TKD_CLS_W-1:0] cls;
  output reg [SCH_CAR_GAIN_W-1:0] cls_gain;
  output reg [SCH_NOISE_W-1:0] noise;
  output reg [SCH_SNR_W-1:0] snr;
  output reg tree_bank;
  output reg tree_held;

  // bank in force
  reg act_enable;
  reg act_auto;
  reg [SCH_CENTRE_W-1:0] act_centre;
  reg [SCH_BASE_W-1:0] act_base;
  reg [SCH_QUOTA_W-1:0] act_quota;
  reg [TKD_CLEN_W-1:0] act_clen;

  // ring known to tkd_cap
  reg ring_valid;
  reg ring_sent;
  reg [SCH_BASE_W-1:0] ring_base;
  reg [SCH_QUOTA_W-1:0] ring_quota;

  // step and sequence state
  reg [STEP_W-1:0] step;
  reg [1:0] cmd_step;
  reg [1:0] after_stop;
  reg [4:0] retry_wait;
  reg reset_seen;
  reg retune_due;
  reg error_due;
  reg demod_on;
  reg drained;
  reg bnd_out;
  reg [TKD_CAP_KIND_W-1:0] bnd_out_kind;
  reg [S-1:0] bnd_out_index;
  reg [2:0] owed;
  reg acq_burst;
  reg first_lock;
  reg tuned_fresh;
  reg [S-1:0] capture_start;
  reg [S-1:0] anchor;
  reg [S-1:0] block_start;
  reg [S-1:0] block_end;
  reg [S-1:0] burst_first;
  reg [S-1:0] burst_limit;
  reg burst_open;
  reg [TKD_BURST_W-1:0] burst;
  reg [TKD_TS_W-1:0] time_zero;
  reg time_zero_due;
  reg block_placed;
  reg reclass_wait;
  reg resume_due;
  reg [9:0] pause_count;
  reg [S-1:0] reclass_guard;
  reg [S-1:0] burst_trigger;
  reg [S-1:0] bnd_after;
  reg [SCH_CENTRE_W-1:0] tune_centre;

  // bursts of an overflow, recorded at the locks of the drain
  reg [S-1:0] anchor_word;
  reg ovf_open;
  reg ovf_check;
  reg ovf_recorded;
  reg ovf_acq;
  reg ovf_bnd_valid;
  reg [S-1:0] ovf_bnd_index;
  reg [S-1:0] ovf_top;

  // bounded waits
  reg [SCH_DRAIN_LIMIT_W-1:0] drain_count;
  reg [SCH_RING_TRIES_W-1:0] ring_refusals;

  // lane pulses of the epoch shown by tkd_cap
  wire cap_current;
  wire pulse_capture;
  wire pulse_boundary;
  wire pulse_overflow;
  wire pulse_drained;

  assign cap_current = (cap_epoch == epoch_dem);
  assign pulse_capture = cap_capture_done && cap_current;
  assign pulse_boundary = cap_boundary && cap_current;
  assign pulse_overflow = cap_overflow && cap_current;
  assign pulse_drained = cap_drained && cap_current;

  // results of this lane and epoch
  wire cyc_mine;
  wire cum_mine;
  wire [TKD_CYR_STATUS_W-1:0] cyc_status;
  wire [TKD_CMR_STATUS_W-1:0] cum_status;

  assign cyc_mine = cyc_result_valid && (cyc_result[TKD_CYR_LANE_LSB+:TKD_LANE_W] == lane_id)
                    && (cyc_result[TKD_CYR_EPOCH_LSB+:TKD_EPOCH_W] == epoch_cur);
  assign cum_mine = cum_result_valid && (cum_result[TKD_CMR_LANE_LSB+:TKD_LANE_W] == lane_id)
                    && (cum_result[TKD_CMR_EPOCH_LSB+:TKD_EPOCH_W] == epoch_dem);
  assign cyc_status = cyc_result[TKD_CYR_STATUS_LSB+:TKD_CYR_STATUS_W];
  assign cum_status = cum_result[TKD_CMR_STATUS_LSB+:TKD_CMR_STATUS_W];

  // lane arithmetic and index placement
  wire [TKD_DCODE_W-1:0] tune_dcode;
  wire [SCH_RECIP_W-1:0] recip_value;
  wire idx_ready;
  wire anchor_written;
  wire restart_near;
  wire restart_late;
  wire burst_due;
  wire [S-1:0] reclass_start;
  wire [S-1:0] wr_top;
  wire [S-1:0] ovf_beyond;
  wire [S-1:0] ovf_end;

  tkd_sch_lane_calc u_calc (
      .clk(clk),
      .rst_n(rst_n),
      .bandwidth(bandwidth),
      .recip_zero(recip_zero),
      .recip_mant(recip_mant),
      .recip_exp(recip_exp),
      .idx_start(idx_start),
      .idx_fail_seq(idx_fail_seq),
      .idx_fails(idx_fails),
      .idx_settle(idx_settle),
      .idx_cyc_budget(idx_cyc_budget),
      .idx_spacing(idx_spacing),
      .idx_cum_budget(idx_cum_budget),
      .dcode(dcode),
      .clen(clen),
      .weight(weight),
      .recip(recip),
      .ncode(ncode),
      .cap_wr_seq(cap_wr_seq),
      .anchor(anchor),
      .anchor_word(anchor_word),
      .burst_trigger(burst_trigger),
      .burst_open(burst_open),
      .reclass_guard(reclass_guard),
      .bnd_out(bnd_out),
      .bnd_after(bnd_after),
      .ovf_top(ovf_top),
      .ovf_bnd_valid(ovf_bnd_valid),
      .ovf_bnd_index(ovf_bnd_index),
      .tune_dcode(tune_dcode),
      .recip_value(recip_value),
      .idx_ready(idx_ready),
      .anchor_written(anchor_written),
      .restart_near(restart_near),
      .restart_late(restart_late),
      .burst_due(burst_due),
      .reclass_start(reclass_start),
      .wr_top(wr_top),
      .ovf_beyond(ovf_beyond),
      .ovf_end(ovf_end)
  );

  wire drain_expired;

  assign drain_expired = &drain_count;
  assign recip_x = rate[SCH_RATE_W-1:8];

  // the take shows in tkd_reg a cycle later, so a bank is never taken twice
  wire pending_seen;

  assign pending_seen = reg_pending && !take;

  // reset request edge
  wire reset_start;

  assign reset_start = reg_reset && !reset_seen;
  assign close_request = reset_start;

  assign claim_want = (step == ST_TUNE) && !reg_reset;
  assign claimed = act_enable && act_auto && (step != ST_OFF) && (step != ST_TUNE) && (step != ST_RESET);

  // record word
  task build_record;
    input [S-1:0] first;
    input [S-1:0] count;
    input token;
    input acq;
    input reject;
    input error;
    begin
      rec_fields <= {TKD_DR_W{1'b0}};
      rec_fields[TKD_DR_TIME_LSB+:TKD_TS_W] <= time_zero;
      rec_fields[TKD_DR_FIRST_SEQ_LSB+:S] <= first;
      rec_fields[TKD_DR_SAMPLES_LSB+:S] <= count;
      rec_fields[TKD_DR_RATE_LSB+:SCH_RATE_W] <= rate;
      rec_fields[TKD_DR_OFFSET_LSB+:SCH_OFFSET_W] <= offset;
      rec_fields[TKD_DR_BURST_LSB+:TKD_BURST_W] <= burst;
      rec_fields[TKD_DR_CLS_LSB+:TKD_CLS_W] <= cls;
      rec_fields[TKD_DR_DCODE_LSB+:TKD_DCODE_W] <= dcode;
      rec_fields[TKD_DR_LANE_LSB+:TKD_LANE_W] <= lane_id;
      rec_fields[TKD_DR_EPOCH_LSB+:TKD_EPOCH_W] <= epoch_dem;
      rec_fields[TKD_DR_TOKEN] <= token;
      rec_fields[TKD_DR_ACQ] <= acq;
      rec_fields[TKD_DR_REJECT] <= reject;
      rec_fields[TKD_DR_ERROR] <= error;
      rec_req <= 1'b1;
      burst <= burst + 1'b1;
    end
  endtask

  // command to tkd_cap
  task send_cmd;
    input [TKD_CAP_OP_W-1:0] op;
    input [S-1:0] index;
    input [TKD_CAP_KIND_W-1:0] kind;
    begin
      cmd_req <= 1'b1;
      cmd_op <= op;
      cmd_index <= index;
      cmd_kind <= kind;
      cmd_step <= CS_SEND;
    end
  endtask

  // stop of the attempt before the demod reader runs
  task fail_early;
    input [S-1:0] fail_at;
    input end_needed;
    begin
      idx_fail_seq <= fail_at;
      cyc_req <= 1'b0;
      cyc_cancel <= 1'b1;
      alloc_req <= 1'b0;
      alloc_release <= 1'b1;
      step <= end_needed ? ST_FAIL_END : ST_FAIL;
      cmd_step <= CS_IDLE;
    end
  endtask

  // end of the demodulated stream, the epoch of new work moves on at once
  task start_drain;
    input [1:0] next;
    begin
      reclass_wait <= 1'b0;
      resume_due <= 1'b0;
      after_stop <= next;
      epoch_cur <= epoch_cur + 1'b1;
      cum_req <= 1'b0;
      cum_cancel <= 1'b1;
      alloc_req <= 1'b0;
      tree_held <= 1'b0;
      step <= ST_DRAIN;
      cmd_step <= CS_IDLE;
    end
  endtask

  // tkd_cap ends the burst at the pending boundary or at wr_top, the first
  // sample of the overflowing word, which is the word below wr_seq of the
  // overflowing write
  task start_overflow;
    input acq;
    begin
      ovf_open <= 1'b1;
      ovf_check <= 1'b1;
      ovf_recorded <= 1'b0;
      ovf_acq <= acq;
      ovf_bnd_valid <= bnd_out;
      ovf_bnd_index <= bnd_out_index;
      ovf_top <= wr_top;
      idx_fail_seq <= cap_wr_seq;
      start_drain(AFTER_FAIL);
    end
  endtask

  // latch the pending bank
  task take_bank;
    begin
      take <= 1'b1;
      act_enable <= pend_enable;
      act_auto <= pend_auto;
      act_centre <= pend_centre;
      act_base <= pend_base;
      act_quota <= pend_quota;
      act_clen <= pend_clen;
      bandwidth <= pend_bandwidth;
      weight <= pend_weight;
      ncode <= pend_ncode;
      gain <= pend_gain;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SCH_OFF;
      step <= ST_OFF;
      cmd_step <= CS_IDLE;
      after_stop <= AFTER_OFF;
      take <= 1'b0;
      reset_done <= 1'b0;
      reset_seen <= 1'b0;
      events <= {SCH_EVENT_W{1'b0}};
      claimed_centre <= {SCH_DET_CENTRE_W{1'b0}};
      ddc_commit <= 1'b0;
      ddc_enable <= 1'b0;
      ddc_nco <= {TKD_NCO_W{1'b0}};
      ddc_dcode <= {TKD_DCODE_W{1'b0}};
      ddc_gain <= {SCH_DDC_GAIN_W{1'b0}};
      cmd_req <= 1'b0;
      cmd_op <= TKD_CAP_OP_RESTART;
      cmd_index <= {S{1'b0}};
      cmd_anchor <= {S{1'b0}};
      cmd_kind <= TKD_CAP_KIND_COMMIT;
      cmd_epoch <= {TKD_EPOCH_W{1'b0}};
      cmd_tune_epoch <= {TKD_EPOCH_W{1'b0}};
      cmd_clen <= {TKD_CLEN_W{1'b0}};
      cmd_base <= {SCH_BASE_W{1'b0}};
      cmd_quota <= {SCH_QUOTA_W{1'b0}};
      cyc_req <= 1'b0;
      cyc_cancel <= 1'b0;
      cum_req <= 1'b0;
      cum_cancel <= 1'b0;
      recip_req <= 1'b0;
      alloc_req <= 1'b0;
      alloc_release <= 1'b0;
      rec_req <= 1'b0;
      rec_fields <= {TKD_DR_W{1'b0}};
      idx_start <= {S{1'b0}};
      idx_fail_seq <= {S{1'b0}};
      idx_fails <= {SCH_FAIL_W{1'b0}};
      idx_settle <= {SCH_SETTLE_W{1'b0}};
      idx_cyc_budget <= {SCH_CYC_BUDGET_W{1'b0}};
      idx_spacing <= {SCH_SPACING_W{1'b0}};
      idx_cum_budget <= {SCH_CUM_BUDGET_W{1'b0}};
      epoch_cur <= {TKD_EPOCH_W{1'b0}};
      epoch_dem <= {TKD_EPOCH_W{1'b0}};
      ddc_epoch <= {TKD_EPOCH_W{1'b0}};
      dcode <= {TKD_DCODE_W{1'b0}};
      clen <= {TKD_CLEN_W{1'b0}};
      weight <= {SCH_WEIGHT_W{1'b0}};
      ncode <= {SCH_NCODE_W{1'b0}};
      bandwidth <= {SCH_BW_W{1'b0}};
      gain <= {SCH_GAIN_W{1'b0}};
      floor_level <= {SCH_FLOOR_W{1'b0}};
      fcode <= {SCH_FCODE_W{1'b0}};
      rate <= {SCH_RATE_W{1'b0}};
      offset <= {SCH_OFFSET_W{1'b0}};
      bank <= {TKD_BANK_W{1'b0}};
      hint <= {TKD_HINT_W{1'b0}};
      recip <= {SCH_RECIP_W{1'b0}};
      cls <= TKD_CLS_NONE;
      cls_gain <= {SCH_CAR_GAIN_W{1'b0}};
      noise <= {SCH_NOISE_W{1'b0}};
      snr <= {SCH_SNR_W{1'b0}};
      tree_bank <= 1'b0;
      tree_held <= 1'b0;
      act_enable <= 1'b0;
      act_auto <= 1'b0;
      act_centre <= {SCH_CENTRE_W{1'b0}};
      act_base <= {SCH_BASE_W{1'b0}};
      act_quota <= {SCH_QUOTA_W{1'b0}};
      act_clen <= {TKD_CLEN_W{1'b0}};
      ring_valid <= 1'b0;
      ring_sent <= 1'b0;
      ring_base <= {SCH_BASE_W{1'b0}};
      ring_quota <= {SCH_QUOTA_W{1'b0}};
      retry_wait <= 5'd0;
      retune_due <= 1'b0;
      error_due <= 1'b0;
      demod_on <= 1'b0;
      drained <= 1'b0;
      bnd_out <= 1'b0;
      bnd_out_kind <= TKD_CAP_KIND_COMMIT;
      bnd_out_index <= {S{1'b0}};
      owed <= 3'd0;
      acq_burst <= 1'b0;
      first_lock <= 1'b0;
      tuned_fresh <= 1'b0;
      capture_start <= {S{1'b0}};
      anchor <= {S{1'b0}};
      block_start <= {S{1'b0}};
      block_end <= {S{1'b0}};
      burst_first <= {S{1'b0}};
      burst_limit <= {S{1'b0}};
      burst_open <= 1'b0;
      burst <= {TKD_BURST_W{1'b0}};
      time_zero <= {TKD_TS_W{1'b0}};
      time_zero_due <= 1'b0;
      block_placed <= 1'b0;
      reclass_wait <= 1'b0;
      resume_due <= 1'b0;
      pause_count <= 10'd0;
      reclass_guard <= {S{1'b0}};
      burst_trigger <= {S{1'b0}};
      bnd_after <= {S{1'b0}};
      tune_centre <= {SCH_CENTRE_W{1'b0}};
      anchor_word <= {S{1'b0}};
      ovf_open <= 1'b0;
      ovf_check <= 1'b0;
      ovf_recorded <= 1'b0;
      ovf_acq <= 1'b0;
      ovf_bnd_valid <= 1'b0;
      ovf_bnd_index <= {S{1'b0}};
      ovf_top <= {S{1'b0}};
      drain_count <= {SCH_DRAIN_LIMIT_W{1'b0}};
      ring_refusals <= {SCH_RING_TRIES_W{1'b0}};
    end else begin
      take <= 1'b0;
      reset_done <= 1'b0;
      events <= {SCH_EVENT_W{1'b0}};
      ddc_commit <= 1'b0;
      cyc_cancel <= 1'b0;
      cum_cancel <= 1'b0;
      alloc_release <= 1'b0;

      // handshakes that run beside the steps
      if (cmd_req && cmd_ack) begin
        cmd_req <= 1'b0;
      end
      if (rec_req && rec_ack) begin
        rec_req <= 1'b0;
      end
      if (recip_req && recip_ack) begin
        recip_req <= 1'b0;
      end
      if (cyc_grant) begin
        cyc_req <= 1'b0;
      end
      if (cum_grant) begin
        cum_req <= 1'b0;
      end
      time_zero_due <= ddc_commit && ddc_enable;
      if (time_zero_due) begin
        time_zero <= ddc_adc_count;
      end
      if (retry_wait != 5'd0) begin
        retry_wait <= retry_wait - 1'b1;
      end
      if (pulse_drained) begin
        drained <= 1'b1;
      end
      if (dma_error && demod_on) begin
        error_due <= 1'b1;
      end
      if ((step == ST_DRAIN) || (step == ST_HALT)) begin
        if (!drain_expired) drain_count <= drain_count + 1'b1;
      end else begin
        drain_count <= {SCH_DRAIN_LIMIT_W{1'b0}};
      end
      if (step != ST_RING) begin
        ring_refusals <= {SCH_RING_TRIES_W{1'b0}};
      end

      // record tokens of the demodulator epoch leaving tkd_llr
      if (llr_record_seen) begin
        snr <= llr_record_snr;
        if (owed != 3'd0) owed <= owed - 1'b1;
      end

      // boundary lock
      if (pulse_boundary) begin
        owed <= owed + (llr_record_seen && (owed != 3'd0) ? 3'd0 : 3'd1);
      end
      if (pulse_boundary && bnd_out && (bnd_out_kind == TKD_CAP_KIND_PAUSE)) begin
        pause_count <= 10'd0;
      end else if (!pause_count[9]) begin
        pause_count <= pause_count + 1'b1;
      end
      if (pulse_boundary && bnd_out) begin
        bnd_out <= 1'b0;
        if (pending_seen) begin
          take_bank;
          if (reg_retune) retune_due <= 1'b1;
        end
      end

      if (reset_start) begin
        // lane soft reset, wins over everything else
        reset_seen <= 1'b1;
        step <= ST_RESET;
        state <= SCH_RESET;
        epoch_cur <= epoch_cur + 1'b1;
        epoch_dem <= epoch_cur + 1'b1;
        cyc_req <= 1'b0;
        cyc_cancel <= 1'b1;
        cum_req <= 1'b0;
        cum_cancel <= 1'b1;
        alloc_req <= 1'b0;
        alloc_release <= 1'b1;
        recip_req <= 1'b0;
        tree_held <= 1'b0;
        ddc_enable <= 1'b0;
        idx_fails <= {SCH_FAIL_W{1'b0}};
        burst <= {TKD_BURST_W{1'b0}};
        owed <= 3'd0;
        bnd_out <= 1'b0;
        demod_on <= 1'b0;
        retune_due <= 1'b0;
        error_due <= 1'b0;
        ovf_open <= 1'b0;
        ring_valid <= 1'b0;
        cmd_req <= 1'b1;
        cmd_op <= TKD_CAP_OP_RESET;
        cmd_epoch <= epoch_cur + 1'b1;
        cmd_step <= CS_SEND;
      end else begin
        // a reset written in the cycle the last one ends keeps the level high
        if (!reg_reset || reset_done) reset_seen <= 1'b0;

        case (step)
          ST_OFF: begin
            state <= SCH_OFF;
            if (pending_seen) begin
              take_bank;
              if (pend_enable) step <= pend_auto ? ST_TUNE : ST_TUNING;
              tune_centre <= pend_centre;
            end
          end

          ST_TUNE: begin
            state <= SCH_TUNE;
            if (pending_seen) begin
              take_bank;
              if (reg_retune) begin
                after_stop <= pend_enable ? AFTER_TUNE : AFTER_OFF;
                step <= pend_enable ? (pend_auto ? ST_TUNE : ST_TUNING) : ST_OFF_RESET;
                tune_centre <= pend_centre;
              end
            end else if (claim_grant) begin
              claimed_centre <= claim_centre;
              tune_centre <= {claim_centre, 20'd0};
              bandwidth <= claim_width;
              step <= ST_TUNING;
            end
          end

          ST_TUNING: begin
            // new epoch and lane sequence in tkd_ddc
            state <= SCH_CAPTURE;
            epoch_cur <= epoch_cur + 1'b1;
            epoch_dem <= epoch_cur + 1'b1;
            ddc_epoch <= epoch_cur + 1'b1;
            ddc_commit <= 1'b1;
            ddc_enable <= 1'b1;
            ddc_nco <= tune_centre;
            ddc_dcode <= tune_dcode;
            ddc_gain <= gain;
            dcode <= tune_dcode;
            floor_level <= psd_floor;
            fcode <= psd_fcode;
            idx_start <= {S{1'b0}};
            idx_fails <= {SCH_FAIL_W{1'b0}};
            burst <= {TKD_BURST_W{1'b0}};
            cls <= TKD_CLS_NONE;
            tuned_fresh <= 1'b1;
            step <= ST_RING;
            cmd_step <= CS_IDLE;
          end

          ST_RING: begin
            state <= SCH_CAPTURE;
            if (ring_valid && (ring_base == act_base) && (ring_quota == act_quota)) begin
              step <= ST_START;
            end else begin
              case (cmd_step)
                CS_IDLE: begin
                  if (retry_wait == 5'd0) begin
                    cmd_base <= act_base;
                    cmd_quota <= act_quota;
                    send_cmd(TKD_CAP_OP_RING, {S{1'b0}}, TKD_CAP_KIND_COMMIT);
                  end
                end
                CS_SEND: begin
                  if (cmd_ack) cmd_step <= CS_WAIT;
                end
                default: begin
                  if (ans_valid) begin
                    cmd_step <= CS_IDLE;
                    if (ans_accept) begin
                      ring_sent <= 1'b1;
                      ring_valid <= 1'b1;
                      ring_base <= act_base;
                      ring_quota <= act_quota;
                      step <= ST_START;
                    end else if (&ring_refusals) begin
                      // a ring that tkd_cap keeps refusing ends the attempt, and BACKOFF takes a new bank
                      epoch_cur <= epoch_cur + 1'b1;
                      epoch_dem <= epoch_cur + 1'b1;
                      idx_fails <= (idx_fails == {SCH_FAIL_W{1'b1}}) ? idx_fails : idx_fails + 1'b1;
                      idx_fail_seq <= idx_start;
                      events[SCH_EV_RETRY] <= 1'b1;
                      step <= ST_BACKOFF;
                    end else begin
                      ring_refusals <= ring_refusals + 1'b1;
                      retry_wait <= 5'd31;
                    end
                  end
                end
              endcase
            end
          end

          ST_START: begin
            // settings of the capture, then RESTART once the anchor is known
            state <= SCH_CAPTURE;
            case (cmd_step)
              CS_IDLE: begin
                idx_cyc_budget <= cfg_cyc_budget;
                idx_spacing <= cfg_spacing;
                idx_cum_budget <= cfg_cum_budget;
                idx_settle <= cfg_settle;
                clen <= act_clen;
                if (idx_ready && (idx_cyc_budget == cfg_cyc_budget) && (idx_spacing == cfg_spacing)
                    && (idx_cum_budget == cfg_cum_budget) && (idx_settle == cfg_settle) && (clen == act_clen)) begin
                  capture_start <= idx_start;
                  anchor <= idx_anchor;
                  anchor_word <= idx_anchor - SCH_CAP_WORD;
                  cmd_anchor <= idx_anchor;
                  cmd_epoch <= epoch_dem;
                  cmd_tune_epoch <= ddc_epoch;
                  cmd_clen <= clen;
                  send_cmd(TKD_CAP_OP_RESTART, idx_start, TKD_CAP_KIND_COMMIT);
                end
              end
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  drained <= 1'b0;
                  demod_on <= 1'b0;
                  owed <= 3'd0;
                  acq_burst <= 1'b1;
                  step <= ST_CAPTURE;
                  first_lock <= 1'b1;
                  tuned_fresh <= 1'b0;
                  events[SCH_EV_RESTART] <= !tuned_fresh;
                end
              end
            endcase
          end

          ST_CAPTURE: begin
            state <= SCH_CAPTURE;
            if (pending_seen) begin
              take_bank;
              if (reg_retune) begin
                after_stop <= pend_enable ? AFTER_TUNE : AFTER_OFF;
                tune_centre <= pend_centre;
                step <= ST_STOP;
                cmd_step <= CS_IDLE;
              end
            end else if (pulse_overflow) begin
              fail_early(cap_wr_seq, 1'b0);
            end else if (pulse_capture) begin
              cyc_req <= 1'b1;
              step <= ST_ANALYSE;
            end
          end

          ST_ANALYSE: begin
            state <= SCH_ANALYSE;
            if (pending_seen && reg_retune) begin
              take_bank;
              after_stop <= pend_enable ? AFTER_TUNE : AFTER_OFF;
              tune_centre <= pend_centre;
              cyc_req <= 1'b0;
              cyc_cancel <= 1'b1;
              step <= ST_STOP;
              cmd_step <= CS_IDLE;
            end else begin
              if (pending_seen) take_bank;
              if (pulse_overflow) begin
                fail_early(cap_wr_seq, 1'b0);
              end else if (cyc_mine) begin
                if (cyc_status != TKD_CYS_OK) begin
                  fail_early(anchor, 1'b1);
                end else if (anchor_written) begin
                  fail_early(cap_wr_seq, 1'b1);
                end else begin
                  rate <= cyc_result[TKD_CYR_RATE_LSB+:TKD_CYR_RATE_W];
                  offset <= cyc_result[TKD_CYR_OFFSET_LSB+:TKD_CYR_OFFSET_W];
                  bank <= cyc_result[TKD_CYR_BANK_LSB+:TKD_CYR_BANK_W];
                  hint <= cyc_result[TKD_CYR_HINT_LSB+:TKD_HINT_W];
                  recip_req <= 1'b1;
                  step <= ST_RECIP;
                end
              end
            end
          end

          ST_RECIP: begin
            state <= SCH_ADMIT;
            if (pending_seen && !reg_retune) take_bank;
            if (pulse_overflow) begin
              fail_early(cap_wr_seq, 1'b0);
            end else if (recip_valid && !recip_req) begin
              recip <= recip_value;
              alloc_req <= 1'b1;
              step <= ST_ADMIT;
            end
          end

          ST_ADMIT: begin
            state <= SCH_ADMIT;
            if (pending_seen && reg_retune) begin
              take_bank;
              after_stop <= pend_enable ? AFTER_TUNE : AFTER_OFF;
              tune_centre <= pend_centre;
              alloc_req <= 1'b0;
              alloc_release <= 1'b1;
              step <= ST_STOP;
              cmd_step <= CS_IDLE;
            end else begin
              if (pending_seen) take_bank;
              if (pulse_overflow) begin
                fail_early(cap_wr_seq, 1'b0);
              end else if (alloc_grant) begin
                step <= ST_ANCHOR;
              end
            end
          end

          ST_ANCHOR: begin
            // the block and its end go to tkd_cap once the lane is in run
            state <= SCH_ADMIT;
            if (pending_seen) take_bank;
            if (pulse_overflow) begin
              fail_early(cap_wr_seq, 1'b0);
            end else if (idx_ready && anchor_written) begin
              block_start <= idx_acq_start;
              block_end <= idx_acq_start + idx_span;
              tree_bank <= cfg_tree_select;
              tree_held <= 1'b1;
              step <= ST_ACQ_BLOCK;
              cmd_step <= CS_IDLE;
            end
          end

          ST_ACQ_BLOCK: begin
            state <= SCH_ACQUIRE;
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_BLOCK, block_start, TKD_CAP_KIND_COMMIT);
              CS_SEND: if (cmd_ack) cmd_step <= CS_WAIT;
              default: begin
                if (ans_valid) begin
                  cmd_step <= CS_IDLE;
                  if (ans_accept) begin
                    step <= ST_ACQ_BND;
                  end else begin
                    tree_held <= 1'b0;
                    fail_early(cap_wr_seq, 1'b1);
                  end
                end
              end
            endcase
          end

          ST_ACQ_BND: begin
            state <= SCH_ACQUIRE;
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_BND, block_end, TKD_CAP_KIND_PAUSE);
              CS_SEND: if (cmd_ack) cmd_step <= CS_WAIT;
              default: begin
                if (ans_valid) begin
                  cmd_step <= CS_IDLE;
                  if (ans_accept) begin
                    bnd_out <= 1'b1;
                    bnd_out_kind <= TKD_CAP_KIND_PAUSE;
                    bnd_out_index <= block_end;
                    bnd_after <= block_end + 1'b1;
                    step <= ST_ACQ_DEMOD;
                  end else begin
                    tree_held <= 1'b0;
                    fail_early(cap_wr_seq, 1'b1);
                  end
                end
              end
            endcase
          end

          ST_ACQ_DEMOD: begin
            state <= SCH_ACQUIRE;
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_DEMOD, anchor, TKD_CAP_KIND_COMMIT);
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  demod_on <= 1'b1;
                  burst_first <= capture_start;
                  step <= ST_ACQUIRE;
                end
              end
            endcase
          end

          ST_ACQUIRE: begin
            state <= SCH_ACQUIRE;
            if (pulse_overflow) begin
              start_overflow(acq_burst);
            end else if (pulse_boundary && bnd_out) begin
              step <= ST_DECIDE;
            end
          end

          ST_RECLASS: begin
            state <= SCH_RECLASS;
            if ((cmd_step == CS_SEND) && cmd_ack) begin
              cmd_step <= CS_WAIT;
            end
            if ((cmd_step == CS_WAIT) && ans_valid) begin
              cmd_step <= CS_IDLE;
              if (!block_placed) begin
                block_placed <= ans_accept;
              end else if (ans_accept) begin
                bnd_out <= 1'b1;
                bnd_out_kind <= TKD_CAP_KIND_PAUSE;
                bnd_out_index <= block_end;
                bnd_after <= block_end + 1'b1;
              end else begin
                error_due <= 1'b1;
              end
              if (!ans_accept) begin
                tree_held <= 1'b0;
                step <= ST_RUN;
              end
            end
            if (pulse_overflow) begin
              start_overflow(1'b0);
            end else if (pulse_boundary && bnd_out) begin
              if (bnd_out_kind == TKD_CAP_KIND_PAUSE) begin
                step <= ST_DECIDE;
              end else begin
                build_record(burst_first, bnd_out_index - burst_first, 1'b1, 1'b0, 1'b0, 1'b0);
                burst_first <= bnd_out_index;
                burst_limit <= bnd_out_index + {6'd0, cfg_max_burst, 10'd0};
                burst_open <= cfg_max_burst != {SCH_MAX_BURST_W{1'b0}};
                burst_trigger <= bnd_out_index + {6'd0, cfg_max_burst, 10'd0} - SCH_BURST_LEAD;
              end
            end else if ((cmd_step == CS_IDLE) && !cmd_req && block_placed && !bnd_out) begin
              // the block end follows a boundary that was still pending
              send_cmd(TKD_CAP_OP_BND, block_end, TKD_CAP_KIND_PAUSE);
            end
          end

          ST_DECIDE: begin
            state <= SCH_DECIDE;
            if (cum_block_done) begin
              cum_req <= 1'b1;
            end
            if (pulse_overflow) begin
              build_record(burst_first, block_end - burst_first, 1'b1, acq_burst, 1'b0, 1'b1);
              idx_fail_seq <= cap_wr_seq;
              start_drain(AFTER_FAIL);
            end else if (retune_due || error_due || (pending_seen && reg_retune)) begin
              if (pending_seen) take_bank;
              build_record(burst_first, block_end - burst_first, 1'b1, acq_burst, 1'b0, error_due);
              idx_fail_seq <= cap_wr_seq;
              tune_centre <= (pending_seen && reg_retune) ? pend_centre : act_centre;
              retune_due <= 1'b0;
              error_due <= 1'b0;
              start_drain(error_due ? AFTER_FAIL :
                          ((pending_seen && reg_retune) ? (pend_enable ? AFTER_TUNE : AFTER_OFF)
                                                       : (act_enable ? AFTER_TUNE : AFTER_OFF)));
              step <= ST_HALT;
            end else if (cum_mine) begin
              tree_held <= 1'b0;
              if (cum_status == TKD_CMS_OK) begin
                build_record(burst_first, block_end - burst_first, 1'b1, acq_burst, 1'b0, 1'b0);
                cls <= cum_result[TKD_CMR_CLS_LSB+:TKD_CLS_W];
                cls_gain <= cum_result[TKD_CMR_GAIN_LSB+:TKD_CMR_GAIN_W];
                noise <= {cum_result[TKD_CMR_NOISE_EXP_LSB+:TKD_CMR_NOISE_EXP_W],
                          cum_result[TKD_CMR_NOISE_MANT_LSB+:TKD_CMR_NOISE_MANT_W]};
                idx_fails <= {SCH_FAIL_W{1'b0}};
                events[SCH_EV_CLASS] <= 1'b1;
                events[SCH_EV_LOCK] <= first_lock;
                first_lock <= 1'b0;
                acq_burst <= 1'b0;
                burst_first <= block_end;
                burst_limit <= block_end + {6'd0, cfg_max_burst, 10'd0};
                burst_open <= cfg_max_burst != {SCH_MAX_BURST_W{1'b0}};
                burst_trigger <= block_end + {6'd0, cfg_max_burst, 10'd0} - SCH_BURST_LEAD;
                resume_due <= 1'b1;
                step <= ST_RUN;
              end else begin
                // reject, short block or abort ends the attempt at the pause
                build_record(burst_first, block_end - burst_first, 1'b1, acq_burst, cum_status != TKD_CMS_ABORT,
                             cum_status == TKD_CMS_ABORT);
                idx_fail_seq <= (cum_status == TKD_CMS_ABORT) ? anchor : block_end + idx_reject_gap;
                start_drain(AFTER_FAIL);
                step <= ST_HALT;
              end
            end
          end

          ST_RUN: begin
            state <= SCH_RUN;
            if (llr_req_valid) begin
              reclass_wait <= 1'b1;
              reclass_guard <= llr_req_seq + SCH_RECLASS_GUARD;
            end
            if ((cmd_step == CS_SEND) && cmd_ack) begin
              cmd_step <= (cmd_op == TKD_CAP_OP_BND) ? CS_WAIT : CS_IDLE;
            end
            if ((cmd_step == CS_WAIT) && ans_valid) begin
              cmd_step <= CS_IDLE;
              if (ans_accept) bnd_out <= 1'b1;
            end
            if (pulse_overflow && resume_due) begin
              // a lane still paused at the block end has no token for this burst
              build_record(burst_first, {S{1'b0}}, 1'b0, 1'b0, 1'b0, 1'b1);
              idx_fail_seq <= cap_wr_seq;
              start_drain(AFTER_FAIL);
            end else if (pulse_overflow) begin
              start_overflow(1'b0);
            end else if (pulse_boundary && bnd_out) begin
              // lock of a boundary placed in this state
              if (bnd_out_kind == TKD_CAP_KIND_END) begin
                build_record(burst_first, bnd_out_index - burst_first, 1'b1, 1'b0, 1'b0, error_due);
                idx_fail_seq <= cap_wr_seq;
                tune_centre <= (pending_seen && reg_retune) ? pend_centre : act_centre;
                retune_due <= 1'b0;
                error_due <= 1'b0;
                start_drain(error_due ? AFTER_FAIL :
                            ((pending_seen && reg_retune) ? (pend_enable ? AFTER_TUNE : AFTER_OFF)
                                                         : (act_enable ? AFTER_TUNE : AFTER_OFF)));
              end else begin
                build_record(burst_first, bnd_out_index - burst_first, 1'b1, 1'b0, 1'b0, 1'b0);
                burst_first <= bnd_out_index;
                burst_limit <= bnd_out_index + {6'd0, cfg_max_burst, 10'd0};
                burst_open <= cfg_max_burst != {SCH_MAX_BURST_W{1'b0}};
                burst_trigger <= bnd_out_index + {6'd0, cfg_max_burst, 10'd0} - SCH_BURST_LEAD;
              end
            end else if ((cmd_step != CS_IDLE) || cmd_req) begin
              // one command of the lane at a time
            end else if (resume_due) begin
              // tkd_car needs 512 cycles after the block end before the next sample of the lane
              if (pause_count[9]) begin
                resume_due <= 1'b0;
                send_cmd(TKD_CAP_OP_RESUME, block_end, TKD_CAP_KIND_COMMIT);
              end
            end else if (!bnd_out && (retune_due || error_due || (pending_seen && reg_retune))) begin
              bnd_out_kind <= TKD_CAP_KIND_END;
              bnd_out_index <= cap_wr_seq + 1'b1;
              bnd_after <= cap_wr_seq + 1'b1 + 1'b1;
              send_cmd(TKD_CAP_OP_BND, cap_wr_seq + 1'b1, TKD_CAP_KIND_END);
            end else if (reclass_wait && idx_ready && !retune_due && !error_due && !(pending_seen && reg_retune)
                         && !(bnd_out && (bnd_out_kind == TKD_CAP_KIND_END))) begin
              // reclassification block after the guard and after a pending boundary
              block_start <= reclass_start;
              block_end <= reclass_start + idx_span;
              block_placed <= 1'b0;
              tree_bank <= cfg_tree_select;
              tree_held <= 1'b1;
              events[SCH_EV_RECLASS] <= 1'b1;
              reclass_wait <= 1'b0;
              step <= ST_RECLASS;
              send_cmd(TKD_CAP_OP_BLOCK, reclass_start, TKD_CAP_KIND_COMMIT);
            end else if (!bnd_out && burst_due) begin
              bnd_out_kind <= TKD_CAP_KIND_COMMIT;
              bnd_out_index <= burst_limit;
              bnd_after <= burst_limit + 1'b1;
              send_cmd(TKD_CAP_OP_BND, burst_limit, TKD_CAP_KIND_COMMIT);
            end
          end

          ST_STOP: begin
            // retune before the demod reader runs
            state <= SCH_DRAIN;
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_END, capture_start, TKD_CAP_KIND_END);
              CS_SEND: if (cmd_ack) cmd_step <= CS_WAIT;
              default: begin
                if (drained || pulse_drained) begin
                  cmd_step <= CS_IDLE;
                  alloc_req <= 1'b0;
                  alloc_release <= 1'b1;
                  if (after_stop == AFTER_TUNE) begin
                    step <= act_auto ? ST_TUNE : ST_TUNING;
                  end else begin
                    ddc_enable <= 1'b0;
                    ddc_commit <= 1'b1;
                    step <= ST_OFF_RESET;
                  end
                end
              end
            endcase
          end

          ST_FAIL_END: begin
            state <= SCH_BACKOFF;
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_END, capture_start, TKD_CAP_KIND_END);
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  step <= ST_FAIL;
                end
              end
            endcase
          end

          ST_FAIL: begin
            // record without token, both views move on, then c' is formed
            state <= SCH_BACKOFF;
            if (drained || pulse_drained) begin
              build_record(capture_start, {S{1'b0}}, 1'b0, 1'b1, 1'b0, 1'b1);
              burst <= {TKD_BURST_W{1'b0}};
              epoch_cur <= epoch_cur + 1'b1;
              epoch_dem <= epoch_cur + 1'b1;
              idx_fails <= (idx_fails == {SCH_FAIL_W{1'b1}}) ? idx_fails : idx_fails + 1'b1;
              events[SCH_EV_RETRY] <= 1'b1;
              step <= ST_BACKOFF;
              cmd_step <= CS_IDLE;
            end
          end

          ST_BACKOFF: begin
            state <= SCH_BACKOFF;
            if (pending_seen) begin
              take_bank;
              if (reg_retune) begin
                tune_centre <= pend_centre;
                step <= pend_enable ? (pend_auto ? ST_TUNE : ST_TUNING) : ST_OFF_RESET;
                ddc_enable <= pend_enable;
                ddc_commit <= !pend_enable;
                cmd_step <= CS_IDLE;
              end
            end else begin
              case (cmd_step)
                CS_IDLE: begin
                  if (idx_ready) begin
                    idx_start <= idx_next;
                    cmd_step <= CS_WAIT;
                  end
                end
                default: begin
                  if (idx_ready && tuned_fresh) begin
                    // no capture of this tuning yet, so cap_sch_wr_seq still counts the old sequence
                    cmd_step <= CS_IDLE;
                    step <= ST_RING;
                  end else if (idx_ready && restart_late) begin
                    idx_start <= cap_wr_seq + SCH_RESTART_LEAD;
                  end else if (idx_ready && restart_near) begin
                    cmd_step <= CS_IDLE;
                    step <= ST_RING;
                  end
                end
              endcase
            end
          end

          ST_DRAIN: begin
            state <= SCH_DRAIN;
            if (ovf_check) begin
              ovf_check <= 1'b0;
              if (ovf_beyond[S-1]) ovf_bnd_valid <= 1'b0;
            end
            if (ovf_open && pulse_boundary) begin
              // a pending commit boundary already read is locked first, wr_top follows
              build_record(burst_first, ovf_end - burst_first, 1'b1, ovf_acq, 1'b0, 1'b1);
              burst_first <= ovf_end;
              ovf_acq <= 1'b0;
              ovf_recorded <= 1'b1;
              ovf_bnd_valid <= 1'b0;
              if (!ovf_bnd_valid) ovf_open <= 1'b0;
            end else if (ovf_open && drained) begin
              if (!ovf_recorded) build_record(burst_first, {S{1'b0}}, 1'b0, ovf_acq, 1'b0, 1'b1);
              ovf_open <= 1'b0;
            end else if (drain_expired) begin
              ovf_open <= 1'b0;
              step <= ST_EXPIRE;
              cmd_step <= CS_IDLE;
            end else if (drained && !ovf_open && (owed == 3'd0) && !llr_record_seen) begin
              alloc_release <= 1'b1;
              epoch_dem <= epoch_cur;
              burst <= {TKD_BURST_W{1'b0}};
              demod_on <= 1'b0;
              case (after_stop)
                AFTER_TUNE: begin
                  step <= act_auto ? ST_TUNE : ST_TUNING;
                end
                AFTER_OFF: begin
                  ddc_enable <= 1'b0;
                  ddc_commit <= 1'b1;
                  step <= ST_OFF_RESET;
                end
                default: begin
                  idx_fails <= (idx_fails == {SCH_FAIL_W{1'b1}}) ? idx_fails : idx_fails + 1'b1;
                  events[SCH_EV_RETRY] <= 1'b1;
                  step <= ST_BACKOFF;
                  cmd_step <= CS_IDLE;
                end
              endcase
            end
          end

          ST_HALT: begin
            // paused lane, tkd_cap is reset once the block end token has left
            state <= SCH_DRAIN;
            case (cmd_step)
              CS_IDLE: begin
                if (drain_expired) begin
                  step <= ST_EXPIRE;
                end else if (owed == 3'd0 && !llr_record_seen) begin
                  cmd_epoch <= epoch_cur;
                  drained <= 1'b0;
                  send_cmd(TKD_CAP_OP_RESET, capture_start, TKD_CAP_KIND_END);
                end
              end
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  epoch_dem <= epoch_cur;
                  burst <= {TKD_BURST_W{1'b0}};
                  ring_valid <= 1'b0;
                  step <= ST_DRAIN;
                end
              end
            endcase
          end

          ST_EXPIRE: begin
            // no token or drain in time, tkd_cap is reset and the lane goes on as after the drain
            state <= SCH_DRAIN;
            case (cmd_step)
              CS_IDLE: begin
                cmd_epoch <= epoch_cur;
                send_cmd(TKD_CAP_OP_RESET, capture_start, TKD_CAP_KIND_END);
              end
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  alloc_release <= 1'b1;
                  epoch_dem <= epoch_cur;
                  burst <= {TKD_BURST_W{1'b0}};
                  owed <= 3'd0;
                  demod_on <= 1'b0;
                  drained <= 1'b0;
                  ring_valid <= 1'b0;
                  events[SCH_EV_RETRY] <= 1'b1;
                  case (after_stop)
                    AFTER_TUNE: begin
                      step <= act_auto ? ST_TUNE : ST_TUNING;
                    end
                    AFTER_OFF: begin
                      ddc_enable <= 1'b0;
                      ddc_commit <= 1'b1;
                      step <= ST_OFF_RESET;
                    end
                    default: begin
                      idx_fails <= (idx_fails == {SCH_FAIL_W{1'b1}}) ? idx_fails : idx_fails + 1'b1;
                      step <= ST_BACKOFF;
                    end
                  endcase
                end
              end
            endcase
          end

          ST_OFF_RESET: begin
            // tkd_cap frees the ring of a disabled lane only at RESET
            state <= SCH_OFF;
            case (cmd_step)
              CS_IDLE: begin
                cmd_epoch <= epoch_cur + 1'b1;
                send_cmd(TKD_CAP_OP_RESET, capture_start, TKD_CAP_KIND_END);
              end
              CS_SEND: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  epoch_cur <= epoch_cur + 1'b1;
                  epoch_dem <= epoch_cur + 1'b1;
                  ring_valid <= 1'b0;
                  step <= ST_OFF;
                end
              end
              default: cmd_step <= CS_IDLE;
            endcase
          end

          ST_RESET: begin
            state <= SCH_RESET;
            if (cmd_step == CS_SEND) begin
              if (cmd_ack) cmd_step <= CS_IDLE;
            end else if (dma_idle && !job_busy) begin
              reset_done <= 1'b1;
              step <= ST_OFF;
              state <= SCH_OFF;
              act_enable <= 1'b0;
              act_auto <= 1'b0;
              cls <= TKD_CLS_NONE;
              rate <= {SCH_RATE_W{1'b0}};
              offset <= {SCH_OFFSET_W{1'b0}};
              hint <= {TKD_HINT_W{1'b0}};
              dcode <= {TKD_DCODE_W{1'b0}};
              snr <= {SCH_SNR_W{1'b0}};
            end
          end

          default: begin
            step <= ST_OFF;
          end
        endcase

      end
    end
  end

  wire lane_unused = ^{ring_sent, block_start[0], alloc_granted, cyc_result[TKD_CYR_SRC_LSB],
                      cyc_result[TKD_CYR_QUAL_LSB+:TKD_CYR_QUAL_W], cum_result[TKD_CMR_LEAF_LSB+:TKD_CMR_LEAF_W]};

endmodule
