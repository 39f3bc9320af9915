module tkd_sch (
    clk,
    rst_n,
    reg_sch_lane_reset,
    reg_sch_pending,
    reg_sch_retune,
    reg_sch_pend_enable,
    reg_sch_pend_auto,
    reg_sch_pend_clen,
    reg_sch_pend_centre,
    reg_sch_pend_bandwidth,
    reg_sch_pend_ring_base,
    reg_sch_pend_ring_quota,
    reg_sch_pend_weight,
    reg_sch_pend_ncode,
    reg_sch_pend_gain,
    reg_sch_cfg_cyc_quantum,
    reg_sch_cfg_cum_quantum,
    reg_sch_cfg_cyc_budget,
    reg_sch_cfg_cum_budget,
    reg_sch_cfg_backoff_base,
    reg_sch_cfg_backoff_cap,
    reg_sch_cfg_anchor_spacing,
    reg_sch_cfg_retry_period,
    reg_sch_cfg_handover,
    reg_sch_cfg_max_burst,
    reg_sch_cfg_settle,
    reg_sch_cfg_tree_select,
    reg_sch_cfg_rate_threshold,
    reg_psd_fcode,
    reg_psd_enable,
    sch_reg_take,
    sch_reg_status,
    sch_reg_rate,
    sch_reg_offset,
    sch_reg_snr,
    sch_reg_event,
    sch_reg_claim,
    sch_reg_reset_done,
    sch_reg_tree_busy,
    psd_det_pulse,
    psd_det_count,
    psd_det_overflow,
    psd_det_center,
    psd_det_width,
    psd_det_power,
    psd_floor,
    psd_floor_valid,
    sch_ddc_commit,
    sch_ddc_enable,
    sch_ddc_nco_word,
    sch_ddc_dcode,
    sch_ddc_gain,
    sch_ddc_epoch,
    ddc_sch_adc_count,
    sch_cap_cmd_valid,
    sch_cap_cmd_op,
    sch_cap_cmd_lane,
    sch_cap_cmd_epoch,
    sch_cap_cmd_tune_epoch,
    sch_cap_cmd_index,
    sch_cap_cmd_anchor,
    sch_cap_cmd_clen,
    sch_cap_cmd_kind,
    sch_cap_cmd_base,
    sch_cap_cmd_quota,
    cap_sch_cmd_done,
    cap_sch_cmd_accept,
    sch_cap_ana_start,
    sch_cap_ana_lane,
    sch_cap_ana_abort,
    cap_sch_ana_busy,
    cap_sch_epoch,
    cap_sch_capture_done,
    cap_sch_boundary,
    cap_sch_overflow,
    cap_sch_wr_seq,
    cap_sch_drained,
    cap_sch_backlog,
    sch_cyc_job_valid,
    cyc_sch_job_ready,
    sch_cyc_job,
    sch_cyc_abort,
    cyc_sch_valid,
    cyc_sch_result,
    sch_cum_epoch,
    sch_cum_floor,
    sch_cum_fcode,
    sch_cum_gain,
    sch_cum_dcode,
    sch_cum_rate,
    sch_cum_ncode,
    cum_sch_block_done,
    sch_cum_job_valid,
    cum_sch_job_ready,
    sch_cum_job,
    sch_cum_abort,
    cum_sch_valid,
    cum_sch_result,
    sch_tim_cal_we,
    sch_tim_cal_slot,
    sch_tim_cal_valid,
    sch_tim_cal_lane,
    sch_tim_replay,
    sch_tim_epoch,
    sch_tim_rot,
    sch_tim_rate,
    sch_tim_recip,
    sch_tim_bank,
    sch_car_epoch,
    sch_car_cls,
    sch_car_gain,
    sch_car_bank,
    sch_llr_epoch,
    sch_llr_noise,
    sch_llr_close_valid,
    sch_llr_close_lane,
    llr_sch_req_valid,
    llr_sch_req,
    llr_dma_valid,
    llr_dma_beat,
    sch_dma_epoch,
    sch_dma_rec_valid,
    sch_dma_rec,
    dma_sch_idle,
    dma_sch_error,
    dma_sch_error_epoch,
    sch_recip_req,
    sch_recip_x,
    sch_recip_tag,
    recip_sch_ack,
    recip_sch_valid,
    recip_sch_tag,
    recip_sch_zero,
    recip_sch_mant,
    recip_sch_exp
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cap_defs.vh"
  `include "tkd_dma_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam L = TKD_LANES;
  localparam S = TKD_SEQ_W;
  localparam E = TKD_EPOCH_W;
  localparam D = TKD_DET_MAX;

  input wire clk;
  input wire rst_n;
  input wire [L-1:0] reg_sch_lane_reset;
  input wire [L-1:0] reg_sch_pending;
  input wire [L-1:0] reg_sch_retune;
  input wire [L-1:0] reg_sch_pend_enable;
  input wire [L-1:0] reg_sch_pend_auto;
  input wire [L*TKD_CLEN_W-1:0] reg_sch_pend_clen;
  input wire [L*SCH_CENTRE_W-1:0] reg_sch_pend_centre;
  input wire [L*SCH_BW_W-1:0] reg_sch_pend_bandwidth;
  input wire [L*SCH_BASE_W-1:0] reg_sch_pend_ring_base;
  input wire [L*SCH_QUOTA_W-1:0] reg_sch_pend_ring_quota;
  input wire [L*SCH_WEIGHT_W-1:0] reg_sch_pend_weight;
  input wire [L*SCH_NCODE_W-1:0] reg_sch_pend_ncode;
  input wire [L*SCH_GAIN_W-1:0] reg_sch_pend_gain;
  input wire [SCH_CYC_QUANTUM_W-1:0] reg_sch_cfg_cyc_quantum;
  input wire [SCH_CUM_QUANTUM_W-1:0] reg_sch_cfg_cum_quantum;
  input wire [SCH_CYC_BUDGET_W-1:0] reg_sch_cfg_cyc_budget;
  input wire [SCH_CUM_BUDGET_W-1:0] reg_sch_cfg_cum_budget;
  input wire [SCH_BACKOFF_BASE_W-1:0] reg_sch_cfg_backoff_base;
  input wire [SCH_BACKOFF_CAP_W-1:0] reg_sch_cfg_backoff_cap;
  input wire [SCH_SPACING_W-1:0] reg_sch_cfg_anchor_spacing;
  input wire [SCH_PERIOD_W-1:0] reg_sch_cfg_retry_period;
  input wire [SCH_HANDOVER_W-1:0] reg_sch_cfg_handover;
  input wire [SCH_MAX_BURST_W-1:0] reg_sch_cfg_max_burst;
  input wire [SCH_SETTLE_W-1:0] reg_sch_cfg_settle;
  input wire reg_sch_cfg_tree_select;
  input wire [SCH_RATE_TH_W-1:0] reg_sch_cfg_rate_threshold;
  input wire [SCH_FCODE_W-1:0] reg_psd_fcode;
  input wire reg_psd_enable;
  output wire [L-1:0] sch_reg_take;
  output reg [L*SCH_DATA_W-1:0] sch_reg_status;
  output wire [L*SCH_DATA_W-1:0] sch_reg_rate;
  output wire [L*SCH_DATA_W-1:0] sch_reg_offset;
  output wire [L*SCH_SNR_W-1:0] sch_reg_snr;
  output wire [L*SCH_EVENT_W-1:0] sch_reg_event;
  output wire [D*SCH_CLAIM_W-1:0] sch_reg_claim;
  output wire [L-1:0] sch_reg_reset_done;
  output reg [SCH_TREE_BANKS-1:0] sch_reg_tree_busy;
  input wire psd_det_pulse;
  input wire [SCH_DET_COUNT_W-1:0] psd_det_count;
  input wire psd_det_overflow;
  input wire [D*SCH_DET_CENTRE_W-1:0] psd_det_center;
  input wire [D*SCH_DET_WIDTH_W-1:0] psd_det_width;
  input wire [D*SCH_DET_POWER_W-1:0] psd_det_power;
  input wire [SCH_FLOOR_W-1:0] psd_floor;
  input wire psd_floor_valid;
  output wire [L-1:0] sch_ddc_commit;
  output wire [L-1:0] sch_ddc_enable;
  output wire [L*TKD_NCO_W-1:0] sch_ddc_nco_word;
  output wire [L*TKD_DCODE_W-1:0] sch_ddc_dcode;
  output wire [L*SCH_DDC_GAIN_W-1:0] sch_ddc_gain;
  output wire [L*E-1:0] sch_ddc_epoch;
  input wire [TKD_TS_W-1:0] ddc_sch_adc_count;
  output reg sch_cap_cmd_valid;
  output reg [TKD_CAP_OP_W-1:0] sch_cap_cmd_op;
  output reg [TKD_LANE_W-1:0] sch_cap_cmd_lane;
  output reg [E-1:0] sch_cap_cmd_epoch;
  output reg [E-1:0] sch_cap_cmd_tune_epoch;
  output reg [S-1:0] sch_cap_cmd_index;
  output reg [S-1:0] sch_cap_cmd_anchor;
  output reg [TKD_CLEN_W-1:0] sch_cap_cmd_clen;
  output reg [TKD_CAP_KIND_W-1:0] sch_cap_cmd_kind;
  output reg [SCH_BASE_W-1:0] sch_cap_cmd_base;
  output reg [SCH_QUOTA_W-1:0] sch_cap_cmd_quota;
  input wire cap_sch_cmd_done;
  input wire cap_sch_cmd_accept;
  output wire sch_cap_ana_start;
  output wire [TKD_LANE_W-1:0] sch_cap_ana_lane;
  output wire sch_cap_ana_abort;
  input wire cap_sch_ana_busy;
  input wire [L*E-1:0] cap_sch_epoch;
  input wire [L-1:0] cap_sch_capture_done;
  input wire [L-1:0] cap_sch_boundary;
  input wire [L-1:0] cap_sch_overflow;
  input wire [L*S-1:0] cap_sch_wr_seq;
  input wire [L-1:0] cap_sch_drained;
  input wire [L*TKD_CAP_BACKLOG_W-1:0] cap_sch_backlog;
  output wire sch_cyc_job_valid;
  input wire cyc_sch_job_ready;
  output wire [TKD_CYJ_W-1:0] sch_cyc_job;
  output wire sch_cyc_abort;
  input wire cyc_sch_valid;
  input wire [TKD_CYR_W-1:0] cyc_sch_result;
  output wire [L*E-1:0] sch_cum_epoch;
  output wire [L*SCH_FLOOR_W-1:0] sch_cum_floor;
  output wire [L*SCH_FCODE_W-1:0] sch_cum_fcode;
  output wire [L*SCH_GAIN_W-1:0] sch_cum_gain;
  output wire [L*TKD_DCODE_W-1:0] sch_cum_dcode;
  output wire [L*SCH_RATE_W-1:0] sch_cum_rate;
  output wire [L*SCH_NCODE_W-1:0] sch_cum_ncode;
  input wire [L-1:0] cum_sch_block_done;
  output wire sch_cum_job_valid;
  input wire cum_sch_job_ready;
  output wire [TKD_CUJ_W-1:0] sch_cum_job;
  output wire sch_cum_abort;
  input wire cum_sch_valid;
  input wire [TKD_CMR_W-1:0] cum_sch_result;
  output wire sch_tim_cal_we;
  output wire [TKD_SLOT_W-1:0] sch_tim_cal_slot;
  output wire sch_tim_cal_valid;
  output wire [TKD_LANE_W-1:0] sch_tim_cal_lane;
  output reg [L-1:0] sch_tim_replay;
  output wire [L*E-1:0] sch_tim_epoch;
  output wire [L*TKD_NCO_W-1:0] sch_tim_rot;
  output wire [L*SCH_RATE_W-1:0] sch_tim_rate;
  output wire [L*SCH_RECIP_W-1:0] sch_tim_recip;
  output wire [L*TKD_BANK_W-1:0] sch_tim_bank;
  output wire [L*E-1:0] sch_car_epoch;
  output wire [L*TKD_CLS_W-1:0] sch_car_cls;
  output wire [L*SCH_CAR_GAIN_W-1:0] sch_car_gain;
  output wire [L*TKD_BANK_W-1:0] sch_car_bank;
  output wire [L*E-1:0] sch_llr_epoch;
  output wire [L*SCH_NOISE_W-1:0] sch_llr_noise;
  output wire sch_llr_close_valid;
  output reg [TKD_LANE_W-1:0] sch_llr_close_lane;
  input wire llr_sch_req_valid;
  input wire [TKD_RQ_W-1:0] llr_sch_req;
  input wire llr_dma_valid;
  input wire [TKD_LB_W-1:0] llr_dma_beat;
  output wire [L*E-1:0] sch_dma_epoch;
  output wire sch_dma_rec_valid;
  output wire [TKD_DR_W-1:0] sch_dma_rec;
  input wire [L-1:0] dma_sch_idle;
  input wire [L-1:0] dma_sch_error;
  input wire [L*E-1:0] dma_sch_error_epoch;
  output wire sch_recip_req;
  output reg [SCH_RECIP_IN_W-1:0] sch_recip_x;
  output reg [SCH_RECIP_TAG_W-1:0] sch_recip_tag;
  input wire recip_sch_ack;
  input wire recip_sch_valid;
  input wire [SCH_RECIP_TAG_W-1:0] recip_sch_tag;
  input wire recip_sch_zero;
  input wire [15:0] recip_sch_mant;
  input wire [5:0] recip_sch_exp;

  // lane views
  wire [L-1:0] lane_close;
  wire [L-1:0] lane_close_expire;
  wire [L-1:0] lane_close_grant;
  wire [L*SCH_EVENT_W-1:0] lane_events;
  wire [L-1:0] lane_claim_want;
  wire [L-1:0] lane_claim_grant;
  wire [L-1:0] lane_claimed;
  wire [L*SCH_DET_CENTRE_W-1:0] lane_claimed_centre;
  wire [L-1:0] lane_cmd_req;
  wire [L*TKD_CAP_OP_W-1:0] lane_cmd_op;
  wire [L*S-1:0] lane_cmd_index;
  wire [L*S-1:0] lane_cmd_anchor;
  wire [L*TKD_CAP_KIND_W-1:0] lane_cmd_kind;
  wire [L*E-1:0] lane_cmd_epoch;
  wire [L*E-1:0] lane_cmd_tune_epoch;
  wire [L*TKD_CLEN_W-1:0] lane_cmd_clen;
  wire [L*SCH_BASE_W-1:0] lane_cmd_base;
  wire [L*SCH_QUOTA_W-1:0] lane_cmd_quota;
  reg [L-1:0] lane_cmd_ack;
  reg [L-1:0] lane_ans_valid;
  wire [L-1:0] lane_cyc_req;
  wire [L-1:0] lane_cyc_grant;
  wire [L-1:0] lane_cyc_cancel;
  wire [L-1:0] lane_cyc_active;
  wire [L-1:0] lane_cyc_start;
  wire [L-1:0] lane_cum_req;
  wire [L-1:0] lane_cum_grant;
  wire [L-1:0] lane_cum_cancel;
  wire [L-1:0] lane_cum_active;
  wire [L-1:0] lane_cum_start;
  wire [L-1:0] lane_recip_req;
  wire [L-1:0] lane_recip_req_next;
  wire [L*SCH_RECIP_IN_W-1:0] lane_recip_x;
  reg [L-1:0] lane_recip_ack;
  wire [L-1:0] lane_recip_valid;
  wire [L-1:0] lane_alloc_req;
  wire [L-1:0] lane_alloc_release;
  wire [L-1:0] lane_alloc_grant;
  wire [L-1:0] lane_alloc_refuse;
  wire [L-1:0] lane_alloc_granted;
  wire [L-1:0] lane_llr_req;
  wire [L-1:0] lane_record_seen;
  wire [L-1:0] lane_dma_error;
  wire [L-1:0] lane_rec_req;
  wire [L-1:0] lane_rec_ack;
  wire [L*TKD_DR_W-1:0] lane_rec_fields;
  wire [L*S-1:0] lane_idx_start;
  wire [L*S-1:0] lane_idx_fail_seq;
  wire [L*SCH_FAIL_W-1:0] lane_idx_fails;
  wire [L-1:0] lane_idx_confirm;
  wire [L*SCH_SETTLE_W-1:0] lane_idx_settle;
  wire [L*SCH_CYC_BUDGET_W-1:0] lane_idx_cyc_budget;
  wire [L*SCH_SPACING_W-1:0] lane_idx_spacing;
  wire [L*SCH_CUM_BUDGET_W-1:0] lane_idx_cum_budget;
  wire [L*S-1:0] idx_anchor;
  wire [L*S-1:0] idx_next;
  wire [L*S-1:0] idx_acq_start;
  wire [L*S-1:0] idx_span;
  wire [L*S-1:0] idx_reject_gap;
  wire [L*SCH_STATE_W-1:0] lane_state;
  wire [L*E-1:0] lane_epoch_cur;
  wire [L*E-1:0] lane_epoch_dem;
  wire [L*TKD_DCODE_W-1:0] lane_dcode;
  wire [L*TKD_CLEN_W-1:0] lane_clen;
  wire [L*SCH_WEIGHT_W-1:0] lane_weight;
  wire [L*SCH_NCODE_W-1:0] lane_ncode;
  wire [L*SCH_BW_W-1:0] lane_bandwidth;
  wire [L*SCH_RECIP_W-1:0] lane_recip;
  wire [L*TKD_HINT_W-1:0] lane_hint;
  wire [L*SCH_ANALYSIS_W-1:0] lane_analysis;
  wire [L*TKD_CLS_W-1:0] lane_cls;
  wire [L-1:0] lane_tree_bank;
  wire [L-1:0] lane_tree_held;
  wire [L*TKD_CYJ_W-1:0] lane_cyc_job;
  wire [L*TKD_CUJ_W-1:0] lane_cum_job;
  wire [SCH_DET_CENTRE_W-1:0] claim_centre;
  wire [SCH_DET_WIDTH_W-1:0] claim_width;
  wire [SCH_DET_POWER_W-1:0] claim_power;
  reg [SCH_CONFIRM_W-1:0] cyc_confirm_level;

  // requests of tkd_llr and record tokens, by lane and demodulator epoch
  wire [TKD_LANE_W-1:0] llr_req_lane;
  wire [E-1:0] llr_req_epoch;
  wire [TKD_LANE_W-1:0] beat_lane;
  wire [E-1:0] beat_epoch;
  wire beat_record;

  assign llr_req_lane = llr_sch_req[TKD_RQ_LANE_LSB+:TKD_LANE_W];
  assign llr_req_epoch = llr_sch_req[TKD_RQ_EPOCH_LSB+:E];
  assign beat_lane = llr_dma_beat[TKD_LB_LANE_LSB+:TKD_LANE_W];
  assign beat_epoch = llr_dma_beat[TKD_LB_EPOCH_LSB+:E];
  // a fixed lane waits for the first floor only while tkd_psd runs, so that a lane without tkd_psd tunes at once
  wire floor_ready = psd_floor_valid || !reg_psd_enable;

  assign beat_record = llr_dma_valid && (llr_dma_beat[TKD_LB_KIND_LSB] == TKD_LB_KIND_RECORD)
                       && (llr_dma_beat[TKD_LB_BEAT_LSB+:TKD_LB_BEAT_W] == {TKD_LB_BEAT_W{1'b0}});

  genvar l;
  generate
    for (l = 0; l < L; l = l + 1) begin : g_lane
      localparam [TKD_LANE_W-1:0] ID = l;

      assign lane_llr_req[l] = llr_sch_req_valid && (llr_req_lane == ID)
                               && (llr_req_epoch == lane_epoch_dem[l*E+:E]);
      assign lane_record_seen[l] = beat_record && (beat_lane == ID) && (beat_epoch == lane_epoch_dem[l*E+:E]);
      // an error of another epoch belongs to a stream that has already ended
      assign lane_dma_error[l] = dma_sch_error[l] && (dma_sch_error_epoch[l*E+:E] == lane_epoch_dem[l*E+:E]);
      assign lane_recip_valid[l] = recip_sch_valid && (recip_sch_tag == ID);
      assign lane_cyc_job[l*TKD_CYJ_W+:TKD_CYJ_W] = {lane_bandwidth[l*SCH_BW_W+:SCH_BW_W],
                                                     lane_dcode[l*TKD_DCODE_W+:TKD_DCODE_W],
                                                     lane_clen[l*TKD_CLEN_W+:TKD_CLEN_W],
                                                     lane_epoch_cur[l*E+:E], ID};
      assign lane_cum_job[l*TKD_CUJ_W+:TKD_CUJ_W] = {lane_tree_bank[l], lane_epoch_dem[l*E+:E], ID};

      tkd_sch_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_id(ID),
          .cfg_cyc_budget(reg_sch_cfg_cyc_budget),
          .cfg_cum_budget(reg_sch_cfg_cum_budget),
          .cfg_spacing(reg_sch_cfg_anchor_spacing),
          .cfg_settle(reg_sch_cfg_settle),
          .cfg_max_burst(reg_sch_cfg_max_burst),
          .cfg_tree_select(reg_sch_cfg_tree_select),
          .psd_floor(psd_floor),
          .floor_ready(floor_ready),
          .psd_fcode(reg_psd_fcode),
          .ddc_adc_count(ddc_sch_adc_count),
          .reg_reset(reg_sch_lane_reset[l]),
          .reg_pending(reg_sch_pending[l]),
          .reg_retune(reg_sch_retune[l]),
          .pend_enable(reg_sch_pend_enable[l]),
          .pend_auto(reg_sch_pend_auto[l]),
          .pend_clen(reg_sch_pend_clen[l*TKD_CLEN_W+:TKD_CLEN_W]),
          .pend_centre(reg_sch_pend_centre[l*SCH_CENTRE_W+:SCH_CENTRE_W]),
          .pend_bandwidth(reg_sch_pend_bandwidth[l*SCH_BW_W+:SCH_BW_W]),
          .pend_base(reg_sch_pend_ring_base[l*SCH_BASE_W+:SCH_BASE_W]),
          .pend_quota(reg_sch_pend_ring_quota[l*SCH_QUOTA_W+:SCH_QUOTA_W]),
          .pend_weight(reg_sch_pend_weight[l*SCH_WEIGHT_W+:SCH_WEIGHT_W]),
          .pend_ncode(reg_sch_pend_ncode[l*SCH_NCODE_W+:SCH_NCODE_W]),
          .pend_gain(reg_sch_pend_gain[l*SCH_GAIN_W+:SCH_GAIN_W]),
          .take(sch_reg_take[l]),
          .reset_done(sch_reg_reset_done[l]),
          .close_request(lane_close[l]),
          .close_expire(lane_close_expire[l]),
          .close_grant(lane_close_grant[l]),
          .events(lane_events[l*SCH_EVENT_W+:SCH_EVENT_W]),
          .claim_want(lane_claim_want[l]),
          .claim_grant(lane_claim_grant[l]),
          .claim_centre(claim_centre),
          .claim_width(claim_width),
          .claim_power(claim_power),
          .claimed(lane_claimed[l]),
          .claimed_centre(lane_claimed_centre[l*SCH_DET_CENTRE_W+:SCH_DET_CENTRE_W]),
          .ddc_commit(sch_ddc_commit[l]),
          .ddc_enable(sch_ddc_enable[l]),
          .ddc_nco(sch_ddc_nco_word[l*TKD_NCO_W+:TKD_NCO_W]),
          .ddc_dcode(sch_ddc_dcode[l*TKD_DCODE_W+:TKD_DCODE_W]),
          .ddc_gain(sch_ddc_gain[l*SCH_DDC_GAIN_W+:SCH_DDC_GAIN_W]),
          .cmd_req(lane_cmd_req[l]),
          .cmd_op(lane_cmd_op[l*TKD_CAP_OP_W+:TKD_CAP_OP_W]),
          .cmd_index(lane_cmd_index[l*S+:S]),
          .cmd_anchor(lane_cmd_anchor[l*S+:S]),
          .cmd_kind(lane_cmd_kind[l*TKD_CAP_KIND_W+:TKD_CAP_KIND_W]),
          .cmd_epoch(lane_cmd_epoch[l*E+:E]),
          .cmd_tune_epoch(lane_cmd_tune_epoch[l*E+:E]),
          .cmd_clen(lane_cmd_clen[l*TKD_CLEN_W+:TKD_CLEN_W]),
          .cmd_base(lane_cmd_base[l*SCH_BASE_W+:SCH_BASE_W]),
          .cmd_quota(lane_cmd_quota[l*SCH_QUOTA_W+:SCH_QUOTA_W]),
          .cmd_ack(lane_cmd_ack[l]),
          .ans_valid(lane_ans_valid[l]),
          .ans_accept(cap_sch_cmd_accept),
          .cap_epoch(cap_sch_epoch[l*E+:E]),
          .cap_capture_done(cap_sch_capture_done[l]),
          .cap_boundary(cap_sch_boundary[l]),
          .cap_overflow(cap_sch_overflow[l]),
          .cap_drained(cap_sch_drained[l]),
          .cap_wr_seq(cap_sch_wr_seq[l*S+:S]),
          .cap_backlog(cap_sch_backlog[l*TKD_CAP_BACKLOG_W+:TKD_CAP_BACKLOG_W]),
          .cyc_req(lane_cyc_req[l]),
          .cyc_grant(lane_cyc_grant[l]),
          .cyc_cancel(lane_cyc_cancel[l]),
          .cyc_result_valid(cyc_sch_valid),
          .cyc_result(cyc_sch_result),
          .cyc_confirm_level(cyc_confirm_level),
          .cum_block_done(cum_sch_block_done[l]),
          .cum_req(lane_cum_req[l]),
          .cum_grant(lane_cum_grant[l]),
          .cum_cancel(lane_cum_cancel[l]),
          .cum_result_valid(cum_sch_valid),
          .cum_result(cum_sch_result),
          .job_busy(lane_cyc_active[l] || lane_cum_active[l]),
          .recip_req(lane_recip_req[l]),
          .recip_req_next(lane_recip_req_next[l]),
          .recip_x(lane_recip_x[l*SCH_RECIP_IN_W+:SCH_RECIP_IN_W]),
          .recip_ack(lane_recip_ack[l]),
          .recip_valid(lane_recip_valid[l]),
          .recip_zero(recip_sch_zero),
          .recip_mant(recip_sch_mant),
          .recip_exp(recip_sch_exp),
          .alloc_req(lane_alloc_req[l]),
          .alloc_release(lane_alloc_release[l]),
          .alloc_grant(lane_alloc_grant[l]),
          .alloc_granted(lane_alloc_granted[l]),
          .llr_req_valid(lane_llr_req[l]),
          .llr_req_seq(llr_sch_req[TKD_RQ_SEQ_LSB+:S]),
          .llr_record_seen(lane_record_seen[l]),
          .llr_record_snr(llr_dma_beat[TKD_LB_DATA_LSB+TKD_RT_SNR_LSB+:TKD_RT_SNR_W]),
          .dma_idle(dma_sch_idle[l]),
          .dma_error(lane_dma_error[l]),
          .rec_req(lane_rec_req[l]),
          .rec_ack(lane_rec_ack[l]),
          .rec_fields(lane_rec_fields[l*TKD_DR_W+:TKD_DR_W]),
          .idx_start(lane_idx_start[l*S+:S]),
          .idx_fail_seq(lane_idx_fail_seq[l*S+:S]),
          .idx_fails(lane_idx_fails[l*SCH_FAIL_W+:SCH_FAIL_W]),
          .idx_settle(lane_idx_settle[l*SCH_SETTLE_W+:SCH_SETTLE_W]),
          .idx_cyc_budget(lane_idx_cyc_budget[l*SCH_CYC_BUDGET_W+:SCH_CYC_BUDGET_W]),
          .idx_spacing(lane_idx_spacing[l*SCH_SPACING_W+:SCH_SPACING_W]),
          .idx_cum_budget(lane_idx_cum_budget[l*SCH_CUM_BUDGET_W+:SCH_CUM_BUDGET_W]),
          .idx_confirm(lane_idx_confirm[l]),
          .idx_anchor(idx_anchor[l*S+:S]),
          .idx_next(idx_next[l*S+:S]),
          .idx_acq_start(idx_acq_start[l*S+:S]),
          .idx_span(idx_span[l*S+:S]),
          .idx_reject_gap(idx_reject_gap[l*S+:S]),
          .state(lane_state[l*SCH_STATE_W+:SCH_STATE_W]),
          .epoch_cur(lane_epoch_cur[l*E+:E]),
          .epoch_dem(lane_epoch_dem[l*E+:E]),
          .ddc_epoch(sch_ddc_epoch[l*E+:E]),
          .dcode(lane_dcode[l*TKD_DCODE_W+:TKD_DCODE_W]),
          .clen(lane_clen[l*TKD_CLEN_W+:TKD_CLEN_W]),
          .weight(lane_weight[l*SCH_WEIGHT_W+:SCH_WEIGHT_W]),
          .ncode(lane_ncode[l*SCH_NCODE_W+:SCH_NCODE_W]),
          .bandwidth(lane_bandwidth[l*SCH_BW_W+:SCH_BW_W]),
          .gain(sch_cum_gain[l*SCH_GAIN_W+:SCH_GAIN_W]),
          .floor_level(sch_cum_floor[l*SCH_FLOOR_W+:SCH_FLOOR_W]),
          .fcode(sch_cum_fcode[l*SCH_FCODE_W+:SCH_FCODE_W]),
          .rate(sch_tim_rate[l*SCH_RATE_W+:SCH_RATE_W]),
          .offset(sch_tim_rot[l*SCH_OFFSET_W+:SCH_OFFSET_W]),
          .bank(sch_tim_bank[l*TKD_BANK_W+:TKD_BANK_W]),
          .hint(lane_hint[l*TKD_HINT_W+:TKD_HINT_W]),
          .analysis(lane_analysis[l*SCH_ANALYSIS_W+:SCH_ANALYSIS_W]),
          .recip(lane_recip[l*SCH_RECIP_W+:SCH_RECIP_W]),
          .cls(lane_cls[l*TKD_CLS_W+:TKD_CLS_W]),
          .cls_gain(sch_car_gain[l*SCH_CAR_GAIN_W+:SCH_CAR_GAIN_W]),
          .noise(sch_llr_noise[l*SCH_NOISE_W+:SCH_NOISE_W]),
          .snr(sch_reg_snr[l*SCH_SNR_W+:SCH_SNR_W]),
          .tree_bank(lane_tree_bank[l]),
          .tree_held(lane_tree_held[l])
      );

      assign sch_reg_event[l*SCH_EVENT_W+:SCH_EVENT_W] = lane_events[l*SCH_EVENT_W+:SCH_EVENT_W]
                                                         | ({{(SCH_EVENT_W - 1) {1'b0}}, lane_alloc_refuse[l]}
                                                            << SCH_EV_REFUSE);
    end
  endgenerate

  // settings views
  assign sch_tim_epoch = lane_epoch_dem;
  assign sch_tim_recip = lane_recip;
  assign sch_car_epoch = lane_epoch_dem;
  assign sch_car_cls = lane_cls;
  assign sch_car_bank = sch_tim_bank;
  assign sch_cum_epoch = lane_epoch_dem;
  assign sch_cum_dcode = lane_dcode;
  assign sch_cum_rate = sch_tim_rate;
  assign sch_cum_ncode = lane_ncode;
  assign sch_llr_epoch = lane_epoch_dem;
  assign sch_dma_epoch = lane_epoch_dem;
  assign sch_reg_rate = sch_tim_rate;
  assign sch_reg_offset = sch_tim_rot;

  // status words and replay
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_status <= {L * SCH_DATA_W{1'b0}};
      sch_tim_replay <= {L{1'b0}};
      sch_reg_tree_busy <= {SCH_TREE_BANKS{1'b0}};
    end else begin
      sch_reg_tree_busy <= {SCH_TREE_BANKS{1'b0}};
      for (t = 0; t < L; t = t + 1) begin
        sch_reg_status[t*SCH_DATA_W+:SCH_DATA_W] <= {1'b0, lane_analysis[t*SCH_ANALYSIS_W+:SCH_ANALYSIS_W],
                                                      lane_epoch_cur[t*E+:E], 1'b0,
                                                      lane_dcode[t*TKD_DCODE_W+:TKD_DCODE_W], 4'd0, 2'd0,
                                                      lane_hint[t*TKD_HINT_W+:TKD_HINT_W], 1'b0,
                                                      lane_alloc_granted[t], sch_tim_replay[t],
                                                      (lane_state[t*SCH_STATE_W+:SCH_STATE_W] == SCH_RUN)
                                                      || (lane_state[t*SCH_STATE_W+:SCH_STATE_W] == SCH_RECLASS),
                                                      lane_cls[t*TKD_CLS_W+:TKD_CLS_W],
                                                      lane_state[t*SCH_STATE_W+:SCH_STATE_W]};
        sch_tim_replay[t] <= lane_alloc_granted[t]
                             && (cap_sch_backlog[t*TKD_CAP_BACKLOG_W+:TKD_CAP_BACKLOG_W] > {4'd0, reg_sch_cfg_handover});
        if (lane_tree_held[t]) sch_reg_tree_busy[lane_tree_bank[t]] <= 1'b1;
      end
    end
  end

  // close token of a lane reset, or of an expired drain in a cycle without one, lowest lane first
  integer u;

  assign lane_close_grant = (|lane_close) ? {L{1'b0}} : (lane_close_expire & (~lane_close_expire + 1'b1));
  assign sch_llr_close_valid = (|lane_close) || (|lane_close_expire);

  always @(*) begin
    sch_llr_close_lane = {TKD_LANE_W{1'b0}};
    for (u = L - 1; u >= 0; u = u - 1) begin
      if (lane_close[u] || lane_close_grant[u]) sch_llr_close_lane = u[TKD_LANE_W-1:0];
    end
  end

  // index arithmetic shared by the lanes
  tkd_sch_idx u_idx (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_period(reg_sch_cfg_retry_period),
      .cfg_backoff_base(reg_sch_cfg_backoff_base),
      .cfg_backoff_cap(reg_sch_cfg_backoff_cap),
      .lane_start(lane_idx_start),
      .lane_fail_seq(lane_idx_fail_seq),
      .lane_dcode(lane_dcode),
      .lane_clen(lane_clen),
      .lane_fails(lane_idx_fails),
      .lane_confirm(lane_idx_confirm),
      .lane_weight(lane_weight),
      .lane_settle(lane_idx_settle),
      .lane_cyc_budget(lane_idx_cyc_budget),
      .lane_spacing(lane_idx_spacing),
      .lane_cum_budget(lane_idx_cum_budget),
      .lane_recip(lane_recip),
      .lane_ncode(lane_ncode),
      .idx_anchor(idx_anchor),
      .idx_next(idx_next),
      .idx_acq_start(idx_acq_start),
      .idx_span(idx_span),
      .idx_reject_gap(idx_reject_gap)
  );

  // analysis jobs
  wire cyc_job_abort;

  tkd_sch_job #(
      .COST(SCH_CYC_COST),
      .BASE_W(SCH_CYC_QUANTUM_W),
      .BUDGET_W(SCH_CYC_BUDGET_W),
      .JOB_W(TKD_CYJ_W)
  ) u_cyc_job (
      .clk(clk),
      .rst_n(rst_n),
      .lane_req(lane_cyc_req),
      .lane_cancel(lane_cyc_cancel),
      .lane_weight(lane_weight),
      .lane_budget(lane_idx_cyc_budget),
      .lane_job(lane_cyc_job),
      .cfg_base(reg_sch_cfg_cyc_quantum),
      .job_hold(cap_sch_ana_busy),
      .job_grant(lane_cyc_grant),
      .job_start(lane_cyc_start),
      .job_active(lane_cyc_active),
      .job_valid(sch_cyc_job_valid),
      .job_ready(cyc_sch_job_ready),
      .job_word(sch_cyc_job),
      .job_abort(cyc_job_abort),
      .job_result_valid(cyc_sch_valid)
  );

  assign sch_cyc_abort = cyc_job_abort;

  // confirm level of the running job, from the rate threshold that tkd_cyc takes at the same handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_confirm_level <= {SCH_CONFIRM_W{1'b0}};
    end else if (sch_cyc_job_valid && cyc_sch_job_ready) begin
      cyc_confirm_level <= {1'b0, reg_sch_cfg_rate_threshold} + SCH_CONFIRM_STEP;
    end
  end

  tkd_sch_job #(
      .COST(SCH_CUM_COST),
      .BASE_W(SCH_CUM_QUANTUM_W),
      .BUDGET_W(SCH_CUM_BUDGET_W),
      .JOB_W(TKD_CUJ_W)
  ) u_cum_job (
      .clk(clk),
      .rst_n(rst_n),
      .lane_req(lane_cum_req),
      .lane_cancel(lane_cum_cancel),
      .lane_weight(lane_weight),
      .lane_budget(lane_idx_cum_budget),
      .lane_job(lane_cum_job),
      .cfg_base(reg_sch_cfg_cum_quantum),
      .job_hold(1'b0),
      .job_grant(lane_cum_grant),
      .job_start(lane_cum_start),
      .job_active(lane_cum_active),
      .job_valid(sch_cum_job_valid),
      .job_ready(cum_sch_job_ready),
      .job_word(sch_cum_job),
      .job_abort(sch_cum_abort),
      .job_result_valid(cum_sch_valid)
  );

  // capture stream starts with the cyclic job handshake
  assign sch_cap_ana_start = |lane_cyc_start;
  assign sch_cap_ana_lane = sch_cyc_job[TKD_CYJ_LANE_LSB+:TKD_LANE_W];
  assign sch_cap_ana_abort = cyc_job_abort;

  // slot allocator and calendar
  wire [SCH_SLOTS_W-1:0] alloc_total;

  tkd_sch_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .lane_req(lane_alloc_req),
      .lane_dcode(lane_dcode),
      .lane_release(lane_alloc_release),
      .alloc_grant(lane_alloc_grant),
      .alloc_refuse(lane_alloc_refuse),
      .alloc_granted(lane_alloc_granted),
      .alloc_total(alloc_total),
      .sch_tim_cal_we(sch_tim_cal_we),
      .sch_tim_cal_slot(sch_tim_cal_slot),
      .sch_tim_cal_valid(sch_tim_cal_valid),
      .sch_tim_cal_lane(sch_tim_cal_lane)
  );

  // commands to tkd_cap, lowest lane first, one a cycle
  reg [TKD_LANE_W-1:0] cmd_pick;
  reg [TKD_LANE_W-1:0] cmd_answer_lane;
  integer w;

  always @(*) begin
    cmd_pick = {TKD_LANE_W{1'b0}};
    lane_cmd_ack = {L{1'b0}};
    for (w = L - 1; w >= 0; w = w - 1) begin
      if (lane_cmd_req[w]) cmd_pick = w[TKD_LANE_W-1:0];
    end
    if (|lane_cmd_req) lane_cmd_ack[cmd_pick] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_cap_cmd_valid <= 1'b0;
      sch_cap_cmd_op <= TKD_CAP_OP_RESTART;
      sch_cap_cmd_lane <= {TKD_LANE_W{1'b0}};
      sch_cap_cmd_epoch <= {E{1'b0}};
      sch_cap_cmd_tune_epoch <= {E{1'b0}};
      sch_cap_cmd_index <= {S{1'b0}};
      sch_cap_cmd_anchor <= {S{1'b0}};
      sch_cap_cmd_clen <= {TKD_CLEN_W{1'b0}};
      sch_cap_cmd_kind <= TKD_CAP_KIND_COMMIT;
      sch_cap_cmd_base <= {SCH_BASE_W{1'b0}};
      sch_cap_cmd_quota <= {SCH_QUOTA_W{1'b0}};
      cmd_answer_lane <= {TKD_LANE_W{1'b0}};
    end else begin
      sch_cap_cmd_valid <= |lane_cmd_req;
      sch_cap_cmd_op <= lane_cmd_op[cmd_pick*TKD_CAP_OP_W+:TKD_CAP_OP_W];
      sch_cap_cmd_lane <= cmd_pick;
      sch_cap_cmd_epoch <= lane_cmd_epoch[cmd_pick*E+:E];
      sch_cap_cmd_tune_epoch <= lane_cmd_tune_epoch[cmd_pick*E+:E];
      sch_cap_cmd_index <= lane_cmd_index[cmd_pick*S+:S];
      sch_cap_cmd_anchor <= lane_cmd_anchor[cmd_pick*S+:S];
      sch_cap_cmd_clen <= lane_cmd_clen[cmd_pick*TKD_CLEN_W+:TKD_CLEN_W];
      sch_cap_cmd_kind <= lane_cmd_kind[cmd_pick*TKD_CAP_KIND_W+:TKD_CAP_KIND_W];
      sch_cap_cmd_base <= lane_cmd_base[cmd_pick*SCH_BASE_W+:SCH_BASE_W];
      sch_cap_cmd_quota <= lane_cmd_quota[cmd_pick*SCH_QUOTA_W+:SCH_QUOTA_W];
      cmd_answer_lane <= sch_cap_cmd_lane;
    end
  end

  always @(*) begin
    lane_ans_valid = {L{1'b0}};
    lane_ans_valid[cmd_answer_lane] = cap_sch_cmd_done;
  end

  // reciprocal requests, lowest lane first. The port has its own flip-flop, equal to the OR of the lane
  // requests, because its output delay leaves too little of the period for a gate after the clock tree
  reg [TKD_LANE_W-1:0] recip_pick;
  reg recip_req_any;
  integer x;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_req_any <= 1'b0;
    end else begin
      recip_req_any <= |lane_recip_req_next;
    end
  end

  assign sch_recip_req = recip_req_any;

  always @(*) begin
    recip_pick = {TKD_LANE_W{1'b0}};
    for (x = L - 1; x >= 0; x = x - 1) begin
      if (lane_recip_req[x]) recip_pick = x[TKD_LANE_W-1:0];
    end
    sch_recip_x = lane_recip_x[recip_pick*SCH_RECIP_IN_W+:SCH_RECIP_IN_W];
    sch_recip_tag = recip_pick;
    lane_recip_ack = {L{1'b0}};
    lane_recip_ack[recip_pick] = recip_sch_ack && sch_recip_req;
  end

  // record fields
  tkd_sch_rec u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .lane_rec_req(lane_rec_req),
      .lane_rec_fields(lane_rec_fields),
      .lane_rec_ack(lane_rec_ack),
      .sch_dma_rec_valid(sch_dma_rec_valid),
      .sch_dma_rec(sch_dma_rec)
  );

  // detection claims
  tkd_sch_claim u_claim (
      .clk(clk),
      .rst_n(rst_n),
      .psd_det_pulse(psd_det_pulse),
      .psd_det_count(psd_det_count),
      .psd_det_center(psd_det_center),
      .psd_det_width(psd_det_width),
      .psd_det_power(psd_det_power),
      .lane_claim_want(lane_claim_want),
      .lane_claimed(lane_claimed),
      .lane_claimed_centre(lane_claimed_centre),
      .lane_claim_grant(lane_claim_grant),
      .claim_centre(claim_centre),
      .claim_width(claim_width),
      .claim_power(claim_power),
      .sch_reg_claim(sch_reg_claim)
  );

  wire sch_unused = ^{alloc_total, llr_sch_req[TKD_RQ_REASON_LSB+:TKD_RQ_REASON_W], psd_det_overflow, lane_cum_start};

endmodule
