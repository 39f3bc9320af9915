module m032_wrap (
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
    close_lane_seen,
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
  output wire [L*SCH_DATA_W-1:0] sch_reg_status;
  output wire [L*SCH_DATA_W-1:0] sch_reg_rate;
  output wire [L*SCH_DATA_W-1:0] sch_reg_offset;
  output wire [L*SCH_SNR_W-1:0] sch_reg_snr;
  output wire [L*SCH_EVENT_W-1:0] sch_reg_event;
  output wire [D*SCH_CLAIM_W-1:0] sch_reg_claim;
  output wire [L-1:0] sch_reg_reset_done;
  output wire [SCH_TREE_BANKS-1:0] sch_reg_tree_busy;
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
  output wire sch_cap_cmd_valid;
  output wire [TKD_CAP_OP_W-1:0] sch_cap_cmd_op;
  output wire [TKD_LANE_W-1:0] sch_cap_cmd_lane;
  output wire [E-1:0] sch_cap_cmd_epoch;
  output wire [E-1:0] sch_cap_cmd_tune_epoch;
  output wire [S-1:0] sch_cap_cmd_index;
  output wire [S-1:0] sch_cap_cmd_anchor;
  output wire [TKD_CLEN_W-1:0] sch_cap_cmd_clen;
  output wire [TKD_CAP_KIND_W-1:0] sch_cap_cmd_kind;
  output wire [SCH_BASE_W-1:0] sch_cap_cmd_base;
  output wire [SCH_QUOTA_W-1:0] sch_cap_cmd_quota;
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
  output wire [L-1:0] sch_tim_replay;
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
  output wire [TKD_LANE_W-1:0] close_lane_seen;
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
  output wire [SCH_RECIP_IN_W-1:0] sch_recip_x;
  output wire [SCH_RECIP_TAG_W-1:0] sch_recip_tag;
  input wire recip_sch_ack;
  input wire recip_sch_valid;
  input wire [SCH_RECIP_TAG_W-1:0] recip_sch_tag;
  input wire recip_sch_zero;
  input wire [15:0] recip_sch_mant;
  input wire [5:0] recip_sch_exp;

  wire [TKD_LANE_W-1:0] sch_llr_close_lane;

  tkd_sch u_sch (.*);

  // tkd_llr reads the lane of a close token only with its valid
  assign close_lane_seen = sch_llr_close_valid ? sch_llr_close_lane : {TKD_LANE_W{1'b0}};

endmodule
