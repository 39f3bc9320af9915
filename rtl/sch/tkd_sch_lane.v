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
    floor_ready,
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
    close_expire,
    close_grant,
    events,
    claim_want,
    claim_grant,
    claim_centre,
    claim_width,
    claim_power,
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
    cap_backlog,
    cyc_req,
    cyc_grant,
    cyc_cancel,
    cyc_result_valid,
    cyc_result,
    cyc_confirm_level,
    cum_block_done,
    cum_req,
    cum_grant,
    cum_cancel,
    cum_result_valid,
    cum_result,
    job_busy,
    recip_req,
    recip_req_next,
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
    idx_confirm,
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
    analysis,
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
  input wire floor_ready;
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
  output wire take;
  output wire reset_done;
  output wire close_request;
  output wire close_expire;
  input wire close_grant;
  output wire [SCH_EVENT_W-1:0] events;
  output wire claim_want;
  input wire claim_grant;
  input wire [SCH_DET_CENTRE_W-1:0] claim_centre;
  input wire [SCH_DET_WIDTH_W-1:0] claim_width;
  input wire [SCH_DET_POWER_W-1:0] claim_power;
  output wire claimed;
  output wire [SCH_DET_CENTRE_W-1:0] claimed_centre;
  output wire ddc_commit;
  output wire ddc_enable;
  output wire [TKD_NCO_W-1:0] ddc_nco;
  output wire [TKD_DCODE_W-1:0] ddc_dcode;
  output wire [SCH_DDC_GAIN_W-1:0] ddc_gain;
  output wire cmd_req;
  output wire [TKD_CAP_OP_W-1:0] cmd_op;
  output wire [S-1:0] cmd_index;
  output wire [S-1:0] cmd_anchor;
  output wire [TKD_CAP_KIND_W-1:0] cmd_kind;
  output wire [TKD_EPOCH_W-1:0] cmd_epoch;
  output wire [TKD_EPOCH_W-1:0] cmd_tune_epoch;
  output wire [TKD_CLEN_W-1:0] cmd_clen;
  output wire [SCH_BASE_W-1:0] cmd_base;
  output wire [SCH_QUOTA_W-1:0] cmd_quota;
  input wire cmd_ack;
  input wire ans_valid;
  input wire ans_accept;
  input wire [TKD_EPOCH_W-1:0] cap_epoch;
  input wire cap_capture_done;
  input wire cap_boundary;
  input wire cap_overflow;
  input wire cap_drained;
  input wire [S-1:0] cap_wr_seq;
  input wire [TKD_CAP_BACKLOG_W-1:0] cap_backlog;
  output wire cyc_req;
  input wire cyc_grant;
  output wire cyc_cancel;
  input wire cyc_result_valid;
  input wire [TKD_CYR_W-1:0] cyc_result;
  input wire [SCH_CONFIRM_W-1:0] cyc_confirm_level;
  input wire cum_block_done;
  output wire cum_req;
  input wire cum_grant;
  output wire cum_cancel;
  input wire cum_result_valid;
  input wire [TKD_CMR_W-1:0] cum_result;
  input wire job_busy;
  output wire recip_req;
  output wire recip_req_next;
  output wire [SCH_RECIP_IN_W-1:0] recip_x;
  input wire recip_ack;
  input wire recip_valid;
  input wire recip_zero;
  input wire [15:0] recip_mant;
  input wire [5:0] recip_exp;
  output wire alloc_req;
  output wire alloc_release;
  input wire alloc_grant;
  input wire alloc_granted;
  input wire llr_req_valid;
  input wire [S-1:0] llr_req_seq;
  input wire llr_record_seen;
  input wire [SCH_SNR_W-1:0] llr_record_snr;
  input wire dma_idle;
  input wire dma_error;
  output wire rec_req;
  input wire rec_ack;
  output wire [TKD_DR_W-1:0] rec_fields;
  output wire [S-1:0] idx_start;
  output wire [S-1:0] idx_fail_seq;
  output wire [SCH_FAIL_W-1:0] idx_fails;
  output wire [SCH_SETTLE_W-1:0] idx_settle;
  output wire [SCH_CYC_BUDGET_W-1:0] idx_cyc_budget;
  output wire [SCH_SPACING_W-1:0] idx_spacing;
  output wire [SCH_CUM_BUDGET_W-1:0] idx_cum_budget;
  output wire idx_confirm;
  input wire [S-1:0] idx_anchor;
  input wire [S-1:0] idx_next;
  input wire [S-1:0] idx_acq_start;
  input wire [S-1:0] idx_span;
  input wire [S-1:0] idx_reject_gap;
  output wire [SCH_STATE_W-1:0] state;
  output wire [TKD_EPOCH_W-1:0] epoch_cur;
  output wire [TKD_EPOCH_W-1:0] epoch_dem;
  output wire [TKD_EPOCH_W-1:0] ddc_epoch;
  output wire [TKD_DCODE_W-1:0] dcode;
  output wire [TKD_CLEN_W-1:0] clen;
  output wire [SCH_WEIGHT_W-1:0] weight;
  output wire [SCH_NCODE_W-1:0] ncode;
  output wire [SCH_BW_W-1:0] bandwidth;
  output wire [SCH_GAIN_W-1:0] gain;
  output wire [SCH_FLOOR_W-1:0] floor_level;
  output wire [SCH_FCODE_W-1:0] fcode;
  output wire [SCH_RATE_W-1:0] rate;
  output wire [SCH_OFFSET_W-1:0] offset;
  output wire [TKD_BANK_W-1:0] bank;
  output wire [TKD_HINT_W-1:0] hint;
  output wire [SCH_ANALYSIS_W-1:0] analysis;
  output wire [SCH_RECIP_W-1:0] recip;
  output wire [TKD_CLS_W-1:0] cls;
  output wire [SCH_CAR_GAIN_W-1:0] cls_gain;
  output wire [SCH_NOISE_W-1:0] noise;
  output wire [SCH_SNR_W-1:0] snr;
  output wire tree_bank;
  output wire tree_held;

  // control of the attempt up to the grant and after the stream
  wire reset_start;
  wire pending_seen;
  wire [SCH_EVENT_W-1:0] ctl_events;
  wire ctl_cmd_req;
  wire [TKD_CAP_OP_W-1:0] ctl_cmd_op;
  wire [S-1:0] ctl_cmd_index;
  wire [TKD_CAP_KIND_W-1:0] ctl_cmd_kind;
  wire pulse_boundary;
  wire pulse_overflow;
  wire pulse_drained;
  wire [SCH_RECIP_W-1:0] recip_value;
  wire idx_ready;
  wire anchor_written;
  wire restart_near;
  wire restart_late;
  wire [TKD_DCODE_W-1:0] tune_dcode;
  wire act_enable;
  wire [S-1:0] capture_start;
  wire [S-1:0] anchor;
  wire [S-1:0] anchor_word;
  wire [TKD_TS_W-1:0] time_zero;
  wire bnd_out;
  wire go;
  wire tune_now;
  wire tune_claim;
  wire tune_take;
  wire act_auto;
  wire [SCH_GAIN_W-1:0] act_gain;
  wire [SCH_CENTRE_W-1:0] tune_centre;
  wire ring_step;
  wire ring_known;
  wire ring_idle;
  wire ring_exhausted;
  wire ring_answer;
  wire ring_drop;
  wire [SCH_BASE_W-1:0] act_base;
  wire [SCH_QUOTA_W-1:0] act_quota;
  wire cyc_mine;
  wire [TKD_CYR_STATUS_W-1:0] cyc_status;
  wire cyc_certain;
  wire rate_agrees;
  wire [SCH_RATE_W-1:0] second_rate;
  wire [SCH_OFFSET_W-1:0] second_offset;
  wire [TKD_BANK_W-1:0] second_bank;
  wire [TKD_HINT_W-1:0] second_hint;
  wire result_take;
  wire fail_record;
  wire reset_end;
  wire [SCH_STATE_W-1:0] run_code;
  wire run_done;
  wire [2:0] run_next;
  wire run_take;
  wire run_centre;
  wire run_epoch_next;
  wire run_epoch_meet;
  wire run_req_clear;
  wire run_release;
  wire run_ring_drop;
  wire run_cmd_epoch_set;
  wire run_fail_set;
  wire [S-1:0] run_fail_seq;
  wire run_fail_error;
  wire run_fails_clear;
  wire [TKD_CLEN_W-1:0] act_clen;
  wire retune_seen;
  wire take_lock;
  wire take_step;
  wire centre_pend;
  wire centre_run;
  wire analysis_set;
  wire [SCH_ANALYSIS_W-1:0] analysis_code;
  wire rate_take;
  wire recip_take;

  tkd_sch_lane_ctl u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_cyc_budget(cfg_cyc_budget),
      .cfg_cum_budget(cfg_cum_budget),
      .cfg_spacing(cfg_spacing),
      .cfg_settle(cfg_settle),
      .floor_ready(floor_ready),
      .reg_reset(reg_reset),
      .reg_pending(reg_pending),
      .reg_retune(reg_retune),
      .pend_enable(pend_enable),
      .pend_auto(pend_auto),
      .take(take),
      .reset_done(reset_done),
      .reset_start(reset_start),
      .pending_seen(pending_seen),
      .events(ctl_events),
      .claim_want(claim_want),
      .claim_grant(claim_grant),
      .claimed(claimed),
      .ddc_commit(ddc_commit),
      .ddc_enable(ddc_enable),
      .cmd_req(ctl_cmd_req),
      .cmd_op(ctl_cmd_op),
      .cmd_index(ctl_cmd_index),
      .cmd_anchor(cmd_anchor),
      .cmd_kind(ctl_cmd_kind),
      .cmd_epoch(cmd_epoch),
      .cmd_tune_epoch(cmd_tune_epoch),
      .cmd_clen(cmd_clen),
      .cmd_base(cmd_base),
      .cmd_quota(cmd_quota),
      .cmd_ack(cmd_ack),
      .ans_valid(ans_valid),
      .ans_accept(ans_accept),
      .cap_epoch(cap_epoch),
      .cap_capture_done(cap_capture_done),
      .cap_boundary(cap_boundary),
      .cap_overflow(cap_overflow),
      .cap_drained(cap_drained),
      .cap_wr_seq(cap_wr_seq),
      .pulse_boundary(pulse_boundary),
      .pulse_overflow(pulse_overflow),
      .pulse_drained(pulse_drained),
      .cyc_req(cyc_req),
      .cyc_grant(cyc_grant),
      .cyc_cancel(cyc_cancel),
      .cyc_mine(cyc_mine),
      .cyc_status(cyc_status),
      .cyc_certain(cyc_certain),
      .rate_agrees(rate_agrees),
      .result_take(result_take),
      .job_busy(job_busy),
      .recip_req(recip_req),
      .recip_req_next(recip_req_next),
      .recip_ack(recip_ack),
      .recip_valid(recip_valid),
      .alloc_req(alloc_req),
      .alloc_release(alloc_release),
      .alloc_grant(alloc_grant),
      .alloc_granted(alloc_granted),
      .dma_idle(dma_idle),
      .dma_error(dma_error),
      .idx_start(idx_start),
      .idx_fail_seq(idx_fail_seq),
      .idx_fails(idx_fails),
      .idx_settle(idx_settle),
      .idx_cyc_budget(idx_cyc_budget),
      .idx_spacing(idx_spacing),
      .idx_cum_budget(idx_cum_budget),
      .idx_confirm(idx_confirm),
      .idx_anchor(idx_anchor),
      .idx_next(idx_next),
      .idx_ready(idx_ready),
      .anchor_written(anchor_written),
      .restart_near(restart_near),
      .restart_late(restart_late),
      .state(state),
      .epoch_cur(epoch_cur),
      .epoch_dem(epoch_dem),
      .ddc_epoch(ddc_epoch),
      .clen(clen),
      .act_enable(act_enable),
      .capture_start(capture_start),
      .anchor(anchor),
      .anchor_word(anchor_word),
      .bnd_out(bnd_out),
      .go(go),
      .tune_now(tune_now),
      .tune_claim(tune_claim),
      .tune_take(tune_take),
      .act_auto(act_auto),
      .ring_step(ring_step),
      .ring_known(ring_known),
      .ring_idle(ring_idle),
      .ring_exhausted(ring_exhausted),
      .ring_answer(ring_answer),
      .ring_drop(ring_drop),
      .fail_record(fail_record),
      .reset_end(reset_end),
      .run_code(run_code),
      .run_done(run_done),
      .run_next(run_next),
      .run_take(run_take),
      .run_centre(run_centre),
      .run_epoch_next(run_epoch_next),
      .run_epoch_meet(run_epoch_meet),
      .run_req_clear(run_req_clear),
      .run_release(run_release),
      .run_ring_drop(run_ring_drop),
      .run_cmd_epoch_set(run_cmd_epoch_set),
      .run_fail_set(run_fail_set),
      .run_fail_seq(run_fail_seq),
      .run_fail_error(run_fail_error),
      .run_fails_clear(run_fails_clear),
      .act_clen(act_clen),
      .act_base(act_base),
      .act_quota(act_quota),
      .retune_seen(retune_seen),
      .take_lock(take_lock),
      .take_step(take_step),
      .centre_pend(centre_pend),
      .centre_run(centre_run),
      .analysis_set(analysis_set),
      .analysis_code(analysis_code),
      .rate_take(rate_take),
      .recip_take(recip_take)
  );

  // bank in force and the centre of the next tuning
  tkd_sch_lane_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .pend_enable(pend_enable),
      .pend_auto(pend_auto),
      .pend_clen(pend_clen),
      .pend_centre(pend_centre),
      .pend_bandwidth(pend_bandwidth),
      .pend_base(pend_base),
      .pend_quota(pend_quota),
      .pend_weight(pend_weight),
      .pend_ncode(pend_ncode),
      .pend_gain(pend_gain),
      .take_lock(take_lock),
      .take_step(take_step),
      .claim_take(tune_claim),
      .claim_centre(claim_centre),
      .claim_width(claim_width),
      .centre_pend(centre_pend),
      .centre_run(centre_run),
      .retune_seen(retune_seen),
      .reset_end(reset_end),
      .take(take),
      .act_enable(act_enable),
      .act_auto(act_auto),
      .act_clen(act_clen),
      .act_base(act_base),
      .act_quota(act_quota),
      .act_gain(act_gain),
      .bandwidth(bandwidth),
      .weight(weight),
      .ncode(ncode),
      .tune_centre(tune_centre),
      .claimed_centre(claimed_centre)
  );

  // rate, analysis outcome and 1/rate of the attempt
  tkd_sch_lane_outcome u_outcome (
      .clk(clk),
      .rst_n(rst_n),
      .outcome_clear(tune_take || reset_end),
      .analysis_set(analysis_set),
      .analysis_code(analysis_code),
      .rate_take(rate_take),
      .second_rate(second_rate),
      .second_offset(second_offset),
      .second_bank(second_bank),
      .second_hint(second_hint),
      .recip_take(recip_take),
      .recip_value(recip_value),
      .rate(rate),
      .offset(offset),
      .bank(bank),
      .hint(hint),
      .analysis(analysis),
      .recip(recip)
  );

  // settings latched at the tuning
  tkd_sch_lane_tune u_tune (
      .clk(clk),
      .rst_n(rst_n),
      .claim_take(tune_claim),
      .claim_power(claim_power),
      .tune_take(tune_take),
      .reset_end(reset_end),
      .tune_centre(tune_centre),
      .tune_dcode(tune_dcode),
      .act_auto(act_auto),
      .act_gain(act_gain),
      .psd_floor(psd_floor),
      .psd_fcode(psd_fcode),
      .ddc_adc_count(ddc_adc_count),
      .ddc_commit(ddc_commit),
      .ddc_enable(ddc_enable),
      .ddc_nco(ddc_nco),
      .ddc_dcode(ddc_dcode),
      .ddc_gain(ddc_gain),
      .gain(gain),
      .dcode(dcode),
      .floor_level(floor_level),
      .fcode(fcode),
      .time_zero(time_zero)
  );

  // cyclic results and the rate confirmation
  tkd_sch_lane_confirm u_confirm (
      .clk(clk),
      .rst_n(rst_n),
      .lane_id(lane_id),
      .epoch_cur(epoch_cur),
      .cyc_result_valid(cyc_result_valid),
      .cyc_result(cyc_result),
      .cyc_confirm_level(cyc_confirm_level),
      .result_take(result_take),
      .confirming(idx_confirm),
      .cyc_mine(cyc_mine),
      .cyc_status(cyc_status),
      .cyc_certain(cyc_certain),
      .rate_agrees(rate_agrees),
      .second_rate(second_rate),
      .second_offset(second_offset),
      .second_bank(second_bank),
      .second_hint(second_hint)
  );

  // capture ring known to tkd_cap
  tkd_sch_lane_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .in_ring(ring_step),
      .ring_answer(ring_answer),
      .ans_accept(ans_accept),
      .ring_drop(ring_drop),
      .act_base(act_base),
      .act_quota(act_quota),
      .ring_known(ring_known),
      .ring_idle(ring_idle),
      .ring_exhausted(ring_exhausted)
  );

  // acquisition block, decision, run and drain with the burst records
  wire run_active;
  wire [SCH_EVENT_W-1:0] run_events;
  wire run_cmd_req;
  wire [TKD_CAP_OP_W-1:0] run_cmd_op;
  wire [S-1:0] run_cmd_index;
  wire [TKD_CAP_KIND_W-1:0] run_cmd_kind;
  wire [S-1:0] burst_trigger;
  wire burst_open;
  wire [S-1:0] reclass_guard;
  wire [S-1:0] ovf_top;
  wire ovf_bnd_valid;
  wire [S-1:0] ovf_bnd_index;
  wire burst_due;
  wire [S-1:0] reclass_start;
  wire [S-1:0] wr_top;
  wire [S-1:0] ovf_beyond;
  wire [S-1:0] ovf_end;
  wire [S-1:0] burst_first;
  wire [S-1:0] burst_limit;
  wire [S-1:0] block_end;
  wire [S-1:0] bnd_out_index;
  wire demod_start;
  wire class_take;
  wire commit_lock;
  wire overflow_move;

  tkd_sch_lane_run u_run (
      .clk(clk),
      .rst_n(rst_n),
      .lane_id(lane_id),
      .cfg_tree_select(cfg_tree_select),
      .go(go),
      .reset_start(reset_start),
      .tune_now(tune_now),
      .fail_record(fail_record),
      .pending_seen(pending_seen),
      .reg_retune(reg_retune),
      .pend_enable(pend_enable),
      .act_enable(act_enable),
      .capture_start(capture_start),
      .anchor(anchor),
      .epoch_dem(epoch_dem),
      .time_zero(time_zero),
      .rate(rate),
      .offset(offset),
      .dcode(dcode),
      .cmd_ack(cmd_ack),
      .ans_valid(ans_valid),
      .ans_accept(ans_accept),
      .cap_wr_seq(cap_wr_seq),
      .pulse_boundary(pulse_boundary),
      .pulse_overflow(pulse_overflow),
      .pulse_drained(pulse_drained),
      .cum_block_done(cum_block_done),
      .cum_grant(cum_grant),
      .cum_result_valid(cum_result_valid),
      .cum_result(cum_result),
      .llr_req_valid(llr_req_valid),
      .llr_req_seq(llr_req_seq),
      .llr_record_seen(llr_record_seen),
      .dma_error(dma_error),
      .rec_ack(rec_ack),
      .idx_ready(idx_ready),
      .idx_acq_start(idx_acq_start),
      .idx_span(idx_span),
      .idx_reject_gap(idx_reject_gap),
      .anchor_written(anchor_written),
      .burst_due(burst_due),
      .reclass_start(reclass_start),
      .wr_top(wr_top),
      .ovf_beyond(ovf_beyond),
      .ovf_end(ovf_end),
      .active(run_active),
      .code(run_code),
      .done(run_done),
      .done_next(run_next),
      .take(run_take),
      .centre(run_centre),
      .epoch_next(run_epoch_next),
      .epoch_meet(run_epoch_meet),
      .req_clear(run_req_clear),
      .free_slots(run_release),
      .ring_drop(run_ring_drop),
      .cmd_epoch_set(run_cmd_epoch_set),
      .fail_set(run_fail_set),
      .fail_seq(run_fail_seq),
      .fail_error(run_fail_error),
      .fails_clear(run_fails_clear),
      .cmd_req(run_cmd_req),
      .cmd_op(run_cmd_op),
      .cmd_index(run_cmd_index),
      .cmd_kind(run_cmd_kind),
      .rec_req(rec_req),
      .rec_fields(rec_fields),
      .cum_req(cum_req),
      .cum_cancel(cum_cancel),
      .events(run_events),
      .tree_bank(tree_bank),
      .tree_held(tree_held),
      .bnd_out(bnd_out),
      .reclass_guard(reclass_guard),
      .ovf_top(ovf_top),
      .ovf_bnd_valid(ovf_bnd_valid),
      .ovf_bnd_index(ovf_bnd_index),
      .close_req(close_expire),
      .close_grant(close_grant),
      .cls(cls),
      .burst_first(burst_first),
      .burst_limit(burst_limit),
      .burst_open(burst_open),
      .block_end(block_end),
      .bnd_out_index(bnd_out_index),
      .demod_start(demod_start),
      .class_take(class_take),
      .commit_lock(commit_lock),
      .overflow_move(overflow_move)
  );

  // class, carrier gain, noise and SNR in force
  tkd_sch_lane_class u_class (
      .clk(clk),
      .rst_n(rst_n),
      .class_clear(tune_now || reset_end || run_release),
      .class_take(class_take),
      .cum_result(cum_result),
      .llr_record_seen(llr_record_seen),
      .llr_record_snr(llr_record_snr),
      .reset_end(reset_end),
      .cls(cls),
      .cls_gain(cls_gain),
      .noise(noise),
      .snr(snr)
  );

  // first sample and maximum-length boundary of the open burst
  tkd_sch_lane_burst u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_max_burst(cfg_max_burst),
      .demod_start(demod_start),
      .capture_start(capture_start),
      .decide_open(class_take),
      .block_end(block_end),
      .commit_open(commit_lock),
      .bnd_out_index(bnd_out_index),
      .overflow_move(overflow_move),
      .ovf_end(ovf_end),
      .burst_first(burst_first),
      .burst_limit(burst_limit),
      .burst_open(burst_open),
      .burst_trigger(burst_trigger)
  );

  // lane arithmetic and index placement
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
      .idx_confirm(idx_confirm),
      .dcode(dcode),
      .clen(clen),
      .weight(weight),
      .recip(recip),
      .ncode(ncode),
      .cap_wr_seq(cap_wr_seq),
      .cap_backlog(cap_backlog),
      .anchor(anchor),
      .anchor_word(anchor_word),
      .burst_trigger(burst_trigger),
      .burst_open(burst_open),
      .burst_limit(burst_limit),
      .reclass_guard(reclass_guard),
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

  // the stream owns the command port from the grant to the end of its drain
  assign cmd_req = run_active ? run_cmd_req : ctl_cmd_req;
  assign cmd_op = run_active ? run_cmd_op : ctl_cmd_op;
  assign cmd_index = run_active ? run_cmd_index : ctl_cmd_index;
  assign cmd_kind = run_active ? run_cmd_kind : ctl_cmd_kind;

  assign events = ctl_events | run_events;
  assign close_request = reset_start;
  assign recip_x = rate[SCH_RATE_W-1:8];

  wire lane_unused = ^rate[7:0];

endmodule
