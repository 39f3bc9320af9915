module tkd_reg_global (
    clk,
    rst_n,
    glb_wr_apply,
    glb_wr_word,
    glb_wr_data,
    glb_rd_sample,
    glb_rd_page,
    glb_rd_word,
    glb_rd_data,
    det_rd_data,
    tree_busy,
    lane_irq,
    irq,
    psd_det_pulse,
    psd_det_count,
    psd_det_overflow,
    psd_det_center,
    psd_det_width,
    psd_det_power,
    psd_floor,
    psd_floor_valid,
    sch_reg_claim,
    sch_reg_tree_busy,
    ddc_sch_adc_count,
    reg_psd_enable,
    reg_psd_fcode,
    reg_psd_on_th,
    reg_psd_off_th,
    reg_psd_dip,
    reg_psd_min_width,
    reg_cyc_rate_th,
    reg_cyc_hint_th,
    reg_car_cma_shift,
    reg_car_lms_shift,
    reg_car_kpc,
    reg_car_kic,
    reg_llr_err_th,
    reg_llr_snr_low,
    reg_llr_k16,
    reg_llr_k32,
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
    reg_sch_cfg_tree_select
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  parameter LANES = TKD_LANES;
  localparam WORD_W = 6;
  localparam DATA_W = TKD_AXIL_DATA_W;
  localparam LANE_FIELD_W = TKD_REG_INT_STATUS_LANE_W;
  localparam CLAIM_W = 1 + TKD_REG_DET_FLAGS_LANE_W;
  localparam CENTRE_W = TKD_REG_DET_CENTRE_VALUE_W;
  localparam WIDTH_W = TKD_REG_DET_BANDWIDTH_VALUE_W;
  localparam POWER_W = TKD_REG_DET_POWER_VALUE_W;
  localparam COUNT_W = TKD_REG_DET_STATUS_COUNT_W;
  localparam FLOOR_W = TKD_REG_PSD_FLOOR_VALUE_W;
  localparam PUBLISH_W = TKD_REG_DET_STATUS_PUBLISH_W;
  localparam ENTRY_W = 4;
  localparam TIME_HALF_W = TKD_TS_W / 2;

  function [DATA_W-1:0] field_mask;
    input integer lsb;
    input integer width;
    begin
      field_mask = ~({DATA_W{1'b1}} << width) << lsb;
    end
  endfunction

  // read-write words, one slot each
  localparam RW_COUNT = 20;
  localparam I_INT_ENABLE = 0;
  localparam I_PSD_CTRL = 1;
  localparam I_PSD_THRESHOLD = 2;
  localparam I_PSD_SHAPE = 3;
  localparam I_SCH_CYC_QUANTUM = 4;
  localparam I_SCH_CUM_QUANTUM = 5;
  localparam I_SCH_CYC_BUDGET = 6;
  localparam I_SCH_CUM_BUDGET = 7;
  localparam I_SCH_BACKOFF = 8;
  localparam I_SCH_ANCHOR = 9;
  localparam I_SCH_RETRY = 10;
  localparam I_SCH_HANDOVER = 11;
  localparam I_SCH_MAX_BURST = 12;
  localparam I_SCH_SETTLE = 13;
  localparam I_CYC_THRESHOLD = 14;
  localparam I_CAR_LOOP = 15;
  localparam I_CAR_STEP = 16;
  localparam I_LLR_MONITOR = 17;
  localparam I_LLR_KAPPA = 18;
  localparam I_TREE_CTRL = 19;

  localparam [RW_COUNT*WORD_W-1:0] RW_WORD = {
    TKD_REG_TREE_CTRL[WORD_W+1:2],
    TKD_REG_LLR_KAPPA[WORD_W+1:2],
    TKD_REG_LLR_MONITOR[WORD_W+1:2],
    TKD_REG_CAR_STEP[WORD_W+1:2],
    TKD_REG_CAR_LOOP[WORD_W+1:2],
    TKD_REG_CYC_THRESHOLD[WORD_W+1:2],
    TKD_REG_SCH_SETTLE[WORD_W+1:2],
    TKD_REG_SCH_MAX_BURST[WORD_W+1:2],
    TKD_REG_SCH_HANDOVER[WORD_W+1:2],
    TKD_REG_SCH_RETRY[WORD_W+1:2],
    TKD_REG_SCH_ANCHOR[WORD_W+1:2],
    TKD_REG_SCH_BACKOFF[WORD_W+1:2],
    TKD_REG_SCH_CUM_BUDGET[WORD_W+1:2],
    TKD_REG_SCH_CYC_BUDGET[WORD_W+1:2],
    TKD_REG_SCH_CUM_QUANTUM[WORD_W+1:2],
    TKD_REG_SCH_CYC_QUANTUM[WORD_W+1:2],
    TKD_REG_PSD_SHAPE[WORD_W+1:2],
    TKD_REG_PSD_THRESHOLD[WORD_W+1:2],
    TKD_REG_PSD_CTRL[WORD_W+1:2],
    TKD_REG_INT_ENABLE[WORD_W+1:2]
  };

  localparam [RW_COUNT*DATA_W-1:0] RW_MASK = {
    field_mask(TKD_REG_TREE_CTRL_SELECT_LSB, TKD_REG_TREE_CTRL_SELECT_W),
    field_mask(
        TKD_REG_LLR_KAPPA_K16_LSB, TKD_REG_LLR_KAPPA_K16_W
    ) | field_mask(
        TKD_REG_LLR_KAPPA_K32_LSB, TKD_REG_LLR_KAPPA_K32_W
    ),
    field_mask(
        TKD_REG_LLR_MONITOR_ERR_TH_LSB, TKD_REG_LLR_MONITOR_ERR_TH_W
    ) | field_mask(
        TKD_REG_LLR_MONITOR_SNR_LOW_LSB, TKD_REG_LLR_MONITOR_SNR_LOW_W
    ),
    field_mask(
        TKD_REG_CAR_STEP_CMA_SHIFT_LSB, TKD_REG_CAR_STEP_CMA_SHIFT_W
    ) | field_mask(
        TKD_REG_CAR_STEP_LMS_SHIFT_LSB, TKD_REG_CAR_STEP_LMS_SHIFT_W
    ),
    field_mask(
        TKD_REG_CAR_LOOP_KPC_LSB, TKD_REG_CAR_LOOP_KPC_W
    ) | field_mask(
        TKD_REG_CAR_LOOP_KIC_LSB, TKD_REG_CAR_LOOP_KIC_W
    ),
    field_mask(
        TKD_REG_CYC_THRESHOLD_RATE_LSB, TKD_REG_CYC_THRESHOLD_RATE_W
    ) | field_mask(
        TKD_REG_CYC_THRESHOLD_HINT_LSB, TKD_REG_CYC_THRESHOLD_HINT_W
    ),
    field_mask(TKD_REG_SCH_SETTLE_COUNT_LSB, TKD_REG_SCH_SETTLE_COUNT_W),
    field_mask(TKD_REG_SCH_MAX_BURST_LENGTH_LSB, TKD_REG_SCH_MAX_BURST_LENGTH_W),
    field_mask(TKD_REG_SCH_HANDOVER_THRESHOLD_LSB, TKD_REG_SCH_HANDOVER_THRESHOLD_W),
    field_mask(TKD_REG_SCH_RETRY_PERIOD_LSB, TKD_REG_SCH_RETRY_PERIOD_W),
    field_mask(TKD_REG_SCH_ANCHOR_SPACING_LSB, TKD_REG_SCH_ANCHOR_SPACING_W),
    field_mask(
        TKD_REG_SCH_BACKOFF_BASE_LSB, TKD_REG_SCH_BACKOFF_BASE_W
    ) | field_mask(
        TKD_REG_SCH_BACKOFF_CAP_LSB, TKD_REG_SCH_BACKOFF_CAP_W
    ),
    field_mask(TKD_REG_SCH_CUM_BUDGET_VALUE_LSB, TKD_REG_SCH_CUM_BUDGET_VALUE_W),
    field_mask(TKD_REG_SCH_CYC_BUDGET_VALUE_LSB, TKD_REG_SCH_CYC_BUDGET_VALUE_W),
    field_mask(TKD_REG_SCH_CUM_QUANTUM_VALUE_LSB, TKD_REG_SCH_CUM_QUANTUM_VALUE_W),
    field_mask(TKD_REG_SCH_CYC_QUANTUM_VALUE_LSB, TKD_REG_SCH_CYC_QUANTUM_VALUE_W),
    field_mask(
        TKD_REG_PSD_SHAPE_DIP_LSB, TKD_REG_PSD_SHAPE_DIP_W
    ) | field_mask(
        TKD_REG_PSD_SHAPE_MIN_WIDTH_LSB, TKD_REG_PSD_SHAPE_MIN_WIDTH_W
    ),
    field_mask(
        TKD_REG_PSD_THRESHOLD_ON_LSB, TKD_REG_PSD_THRESHOLD_ON_W
    ) | field_mask(
        TKD_REG_PSD_THRESHOLD_OFF_LSB, TKD_REG_PSD_THRESHOLD_OFF_W
    ),
    field_mask(
        TKD_REG_PSD_CTRL_ENABLE_LSB, TKD_REG_PSD_CTRL_ENABLE_W
    ) | field_mask(
        TKD_REG_PSD_CTRL_FCODE_LSB, TKD_REG_PSD_CTRL_FCODE_W
    ),
    field_mask(
        TKD_REG_INT_ENABLE_LANE_LSB, TKD_REG_INT_ENABLE_LANE_W
    ) | field_mask(
        TKD_REG_INT_ENABLE_PSD_LSB, TKD_REG_INT_ENABLE_PSD_W
    )
  };

  localparam [RW_COUNT*DATA_W-1:0] RW_RST = RW_MASK & {
    TKD_REG_TREE_CTRL_RST,
    TKD_REG_LLR_KAPPA_RST,
    TKD_REG_LLR_MONITOR_RST,
    TKD_REG_CAR_STEP_RST,
    TKD_REG_CAR_LOOP_RST,
    TKD_REG_CYC_THRESHOLD_RST,
    TKD_REG_SCH_SETTLE_RST,
    TKD_REG_SCH_MAX_BURST_RST,
    TKD_REG_SCH_HANDOVER_RST,
    TKD_REG_SCH_RETRY_RST,
    TKD_REG_SCH_ANCHOR_RST,
    TKD_REG_SCH_BACKOFF_RST,
    TKD_REG_SCH_CUM_BUDGET_RST,
    TKD_REG_SCH_CYC_BUDGET_RST,
    TKD_REG_SCH_CUM_QUANTUM_RST,
    TKD_REG_SCH_CYC_QUANTUM_RST,
    TKD_REG_PSD_SHAPE_RST,
    TKD_REG_PSD_THRESHOLD_RST,
    TKD_REG_PSD_CTRL_RST,
    TKD_REG_INT_ENABLE_RST
  };

  // read-only words
  localparam [WORD_W-1:0] W_ID = TKD_REG_ID[WORD_W+1:2];
  localparam [WORD_W-1:0] W_VERSION = TKD_REG_VERSION[WORD_W+1:2];
  localparam [WORD_W-1:0] W_CONFIG = TKD_REG_CONFIG[WORD_W+1:2];
  localparam [WORD_W-1:0] W_TIME_LO = TKD_REG_TIME_LO[WORD_W+1:2];
  localparam [WORD_W-1:0] W_TIME_HI = TKD_REG_TIME_HI[WORD_W+1:2];
  localparam [WORD_W-1:0] W_INT_STATUS = TKD_REG_INT_STATUS[WORD_W+1:2];
  localparam [WORD_W-1:0] W_PSD_FLOOR = TKD_REG_PSD_FLOOR[WORD_W+1:2];
  localparam [WORD_W-1:0] W_DET_STATUS = TKD_REG_DET_STATUS[WORD_W+1:2];
  localparam [WORD_W-1:0] W_TREE_CTRL = TKD_REG_TREE_CTRL[WORD_W+1:2];
  localparam [DATA_W-1:0] CONFIG_VALUE = (TKD_REG_CONFIG_RST & ~field_mask(
      TKD_REG_CONFIG_LANES_LSB, TKD_REG_CONFIG_LANES_W
  )) | (LANES << TKD_REG_CONFIG_LANES_LSB);

  // detection entry words
  localparam [1:0] DET_CENTRE = TKD_REG_DET_CENTRE[3:2];
  localparam [1:0] DET_BANDWIDTH = TKD_REG_DET_BANDWIDTH[3:2];
  localparam [1:0] DET_POWER = TKD_REG_DET_POWER[3:2];
  localparam [1:0] DET_FLAGS = TKD_REG_DET_FLAGS[3:2];

  input wire clk;
  input wire rst_n;
  input wire glb_wr_apply;
  input wire [WORD_W-1:0] glb_wr_word;
  input wire [DATA_W-1:0] glb_wr_data;
  input wire glb_rd_sample;
  input wire glb_rd_page;
  input wire [WORD_W-1:0] glb_rd_word;
  output reg [DATA_W-1:0] glb_rd_data;
  output reg [DATA_W-1:0] det_rd_data;
  output wire [TKD_REG_TREE_BANKS-1:0] tree_busy;
  input wire [LANES-1:0] lane_irq;
  output reg irq;
  input wire psd_det_pulse;
  input wire [COUNT_W-1:0] psd_det_count;
  input wire psd_det_overflow;
  input wire [TKD_DET_MAX*CENTRE_W-1:0] psd_det_center;
  input wire [TKD_DET_MAX*WIDTH_W-1:0] psd_det_width;
  input wire [TKD_DET_MAX*POWER_W-1:0] psd_det_power;
  input wire [FLOOR_W-1:0] psd_floor;
  input wire psd_floor_valid;
  input wire [TKD_DET_MAX*CLAIM_W-1:0] sch_reg_claim;
  input wire [TKD_REG_TREE_BANKS-1:0] sch_reg_tree_busy;
  input wire [TKD_TS_W-1:0] ddc_sch_adc_count;
  output wire reg_psd_enable;
  output wire [TKD_REG_PSD_CTRL_FCODE_W-1:0] reg_psd_fcode;
  output wire [TKD_REG_PSD_THRESHOLD_ON_W-1:0] reg_psd_on_th;
  output wire [TKD_REG_PSD_THRESHOLD_OFF_W-1:0] reg_psd_off_th;
  output wire [TKD_REG_PSD_SHAPE_DIP_W-1:0] reg_psd_dip;
  output wire [TKD_REG_PSD_SHAPE_MIN_WIDTH_W-1:0] reg_psd_min_width;
  output wire [TKD_REG_CYC_THRESHOLD_RATE_W-1:0] reg_cyc_rate_th;
  output wire [TKD_REG_CYC_THRESHOLD_HINT_W-1:0] reg_cyc_hint_th;
  output wire [TKD_REG_CAR_STEP_CMA_SHIFT_W-1:0] reg_car_cma_shift;
  output wire [TKD_REG_CAR_STEP_LMS_SHIFT_W-1:0] reg_car_lms_shift;
  output wire [TKD_REG_CAR_LOOP_KPC_W-1:0] reg_car_kpc;
  output wire [TKD_REG_CAR_LOOP_KIC_W-1:0] reg_car_kic;
  output wire [TKD_REG_LLR_MONITOR_ERR_TH_W-1:0] reg_llr_err_th;
  output wire [TKD_REG_LLR_MONITOR_SNR_LOW_W-1:0] reg_llr_snr_low;
  output wire [TKD_REG_LLR_KAPPA_K16_W-1:0] reg_llr_k16;
  output wire [TKD_REG_LLR_KAPPA_K32_W-1:0] reg_llr_k32;
  output wire [TKD_REG_SCH_CYC_QUANTUM_VALUE_W-1:0] reg_sch_cfg_cyc_quantum;
  output wire [TKD_REG_SCH_CUM_QUANTUM_VALUE_W-1:0] reg_sch_cfg_cum_quantum;
  output wire [TKD_REG_SCH_CYC_BUDGET_VALUE_W-1:0] reg_sch_cfg_cyc_budget;
  output wire [TKD_REG_SCH_CUM_BUDGET_VALUE_W-1:0] reg_sch_cfg_cum_budget;
  output wire [TKD_REG_SCH_BACKOFF_BASE_W-1:0] reg_sch_cfg_backoff_base;
  output wire [TKD_REG_SCH_BACKOFF_CAP_W-1:0] reg_sch_cfg_backoff_cap;
  output wire [TKD_REG_SCH_ANCHOR_SPACING_W-1:0] reg_sch_cfg_anchor_spacing;
  output wire [TKD_REG_SCH_RETRY_PERIOD_W-1:0] reg_sch_cfg_retry_period;
  output wire [TKD_REG_SCH_HANDOVER_THRESHOLD_W-1:0] reg_sch_cfg_handover;
  output wire [TKD_REG_SCH_MAX_BURST_LENGTH_W-1:0] reg_sch_cfg_max_burst;
  output wire [TKD_REG_SCH_SETTLE_COUNT_W-1:0] reg_sch_cfg_settle;
  output wire reg_sch_cfg_tree_select;

  // read-write words
  reg [RW_COUNT*DATA_W-1:0] reg_rw;

  genvar rw_slot;

  generate
    for (rw_slot = 0; rw_slot < RW_COUNT; rw_slot = rw_slot + 1) begin : g_rw
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_rw[DATA_W*rw_slot+:DATA_W] <= RW_RST[DATA_W*rw_slot+:DATA_W];
        end else if (glb_wr_apply && (glb_wr_word == RW_WORD[WORD_W*rw_slot+:WORD_W])) begin
          reg_rw[DATA_W*rw_slot+:DATA_W] <= glb_wr_data & RW_MASK[DATA_W*rw_slot+:DATA_W];
        end
      end
    end
  endgenerate

  wire [DATA_W-1:0] rw_int_enable = reg_rw[DATA_W*I_INT_ENABLE+:DATA_W];

  assign reg_psd_enable = reg_rw[DATA_W*I_PSD_CTRL+TKD_REG_PSD_CTRL_ENABLE_LSB];
  assign reg_psd_fcode = reg_rw[DATA_W*I_PSD_CTRL+TKD_REG_PSD_CTRL_FCODE_LSB+:TKD_REG_PSD_CTRL_FCODE_W];
  assign reg_psd_on_th =
      reg_rw[DATA_W*I_PSD_THRESHOLD+TKD_REG_PSD_THRESHOLD_ON_LSB+:TKD_REG_PSD_THRESHOLD_ON_W];
  assign reg_psd_off_th =
      reg_rw[DATA_W*I_PSD_THRESHOLD+TKD_REG_PSD_THRESHOLD_OFF_LSB+:TKD_REG_PSD_THRESHOLD_OFF_W];
  assign reg_psd_dip = reg_rw[DATA_W*I_PSD_SHAPE+TKD_REG_PSD_SHAPE_DIP_LSB+:TKD_REG_PSD_SHAPE_DIP_W];
  assign reg_psd_min_width =
      reg_rw[DATA_W*I_PSD_SHAPE+TKD_REG_PSD_SHAPE_MIN_WIDTH_LSB+:TKD_REG_PSD_SHAPE_MIN_WIDTH_W];
  assign reg_cyc_rate_th =
      reg_rw[DATA_W*I_CYC_THRESHOLD+TKD_REG_CYC_THRESHOLD_RATE_LSB+:TKD_REG_CYC_THRESHOLD_RATE_W];
  assign reg_cyc_hint_th =
      reg_rw[DATA_W*I_CYC_THRESHOLD+TKD_REG_CYC_THRESHOLD_HINT_LSB+:TKD_REG_CYC_THRESHOLD_HINT_W];
  assign reg_car_cma_shift =
      reg_rw[DATA_W*I_CAR_STEP+TKD_REG_CAR_STEP_CMA_SHIFT_LSB+:TKD_REG_CAR_STEP_CMA_SHIFT_W];
  assign reg_car_lms_shift =
      reg_rw[DATA_W*I_CAR_STEP+TKD_REG_CAR_STEP_LMS_SHIFT_LSB+:TKD_REG_CAR_STEP_LMS_SHIFT_W];
  assign reg_car_kpc = reg_rw[DATA_W*I_CAR_LOOP+TKD_REG_CAR_LOOP_KPC_LSB+:TKD_REG_CAR_LOOP_KPC_W];
  assign reg_car_kic = reg_rw[DATA_W*I_CAR_LOOP+TKD_REG_CAR_LOOP_KIC_LSB+:TKD_REG_CAR_LOOP_KIC_W];
  assign reg_llr_err_th =
      reg_rw[DATA_W*I_LLR_MONITOR+TKD_REG_LLR_MONITOR_ERR_TH_LSB+:TKD_REG_LLR_MONITOR_ERR_TH_W];
  assign reg_llr_snr_low =
      reg_rw[DATA_W*I_LLR_MONITOR+TKD_REG_LLR_MONITOR_SNR_LOW_LSB+:TKD_REG_LLR_MONITOR_SNR_LOW_W];
  assign reg_llr_k16 = reg_rw[DATA_W*I_LLR_KAPPA+TKD_REG_LLR_KAPPA_K16_LSB+:TKD_REG_LLR_KAPPA_K16_W];
  assign reg_llr_k32 = reg_rw[DATA_W*I_LLR_KAPPA+TKD_REG_LLR_KAPPA_K32_LSB+:TKD_REG_LLR_KAPPA_K32_W];
  assign reg_sch_cfg_cyc_quantum = reg_rw[DATA_W*I_SCH_CYC_QUANTUM+
      TKD_REG_SCH_CYC_QUANTUM_VALUE_LSB+:TKD_REG_SCH_CYC_QUANTUM_VALUE_W];
  assign reg_sch_cfg_cum_quantum = reg_rw[DATA_W*I_SCH_CUM_QUANTUM+
      TKD_REG_SCH_CUM_QUANTUM_VALUE_LSB+:TKD_REG_SCH_CUM_QUANTUM_VALUE_W];
  assign reg_sch_cfg_cyc_budget = reg_rw[DATA_W*I_SCH_CYC_BUDGET+
      TKD_REG_SCH_CYC_BUDGET_VALUE_LSB+:TKD_REG_SCH_CYC_BUDGET_VALUE_W];
  assign reg_sch_cfg_cum_budget = reg_rw[DATA_W*I_SCH_CUM_BUDGET+
      TKD_REG_SCH_CUM_BUDGET_VALUE_LSB+:TKD_REG_SCH_CUM_BUDGET_VALUE_W];
  assign reg_sch_cfg_backoff_base =
      reg_rw[DATA_W*I_SCH_BACKOFF+TKD_REG_SCH_BACKOFF_BASE_LSB+:TKD_REG_SCH_BACKOFF_BASE_W];
  assign reg_sch_cfg_backoff_cap =
      reg_rw[DATA_W*I_SCH_BACKOFF+TKD_REG_SCH_BACKOFF_CAP_LSB+:TKD_REG_SCH_BACKOFF_CAP_W];
  assign reg_sch_cfg_anchor_spacing = reg_rw[DATA_W*I_SCH_ANCHOR+
      TKD_REG_SCH_ANCHOR_SPACING_LSB+:TKD_REG_SCH_ANCHOR_SPACING_W];
  assign reg_sch_cfg_retry_period = reg_rw[DATA_W*I_SCH_RETRY+
      TKD_REG_SCH_RETRY_PERIOD_LSB+:TKD_REG_SCH_RETRY_PERIOD_W];
  assign reg_sch_cfg_handover = reg_rw[DATA_W*I_SCH_HANDOVER+
      TKD_REG_SCH_HANDOVER_THRESHOLD_LSB+:TKD_REG_SCH_HANDOVER_THRESHOLD_W];
  assign reg_sch_cfg_max_burst = reg_rw[DATA_W*I_SCH_MAX_BURST+
      TKD_REG_SCH_MAX_BURST_LENGTH_LSB+:TKD_REG_SCH_MAX_BURST_LENGTH_W];
  assign reg_sch_cfg_settle = reg_rw[DATA_W*I_SCH_SETTLE+
      TKD_REG_SCH_SETTLE_COUNT_LSB+:TKD_REG_SCH_SETTLE_COUNT_W];
  assign reg_sch_cfg_tree_select = reg_rw[DATA_W*I_TREE_CTRL+TKD_REG_TREE_CTRL_SELECT_LSB];

  // a bank is busy while selected or held by a lane
  assign tree_busy = sch_reg_tree_busy |
      ({{(TKD_REG_TREE_BANKS - 1) {1'b0}}, 1'b1} << reg_sch_cfg_tree_select);

  // psd status, publish count, time holding register
  wire glb_wr_int_status = glb_wr_apply && (glb_wr_word == W_INT_STATUS);
  wire glb_rd_time_lo = glb_rd_page && (glb_rd_word == W_TIME_LO);

  reg reg_psd_status;
  reg [PUBLISH_W-1:0] reg_publish;
  reg [TIME_HALF_W-1:0] reg_time_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_psd_status <= 1'b0;
      reg_publish    <= {PUBLISH_W{1'b0}};
      reg_time_hi    <= {TIME_HALF_W{1'b0}};
    end else begin
      if (psd_det_pulse) begin
        reg_psd_status <= 1'b1;
        reg_publish    <= reg_publish + 1'b1;
      end else if (glb_wr_int_status && glb_wr_data[TKD_REG_INT_STATUS_PSD_LSB]) begin
        reg_psd_status <= 1'b0;
      end
      if (glb_rd_time_lo) begin
        reg_time_hi <= ddc_sch_adc_count[TKD_TS_W-1:TIME_HALF_W];
      end
    end
  end

  // interrupt
  wire [LANE_FIELD_W-1:0] reg_lane_summary = {{(LANE_FIELD_W - LANES) {1'b0}}, lane_irq};
  wire [DATA_W-1:0] reg_int_status = ({{(DATA_W - 1) {1'b0}}, reg_psd_status} <<
      TKD_REG_INT_STATUS_PSD_LSB) | ({{(DATA_W - LANE_FIELD_W) {1'b0}}, reg_lane_summary} <<
      TKD_REG_INT_STATUS_LANE_LSB);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(reg_int_status & rw_int_enable);
    end
  end

  // read stage one, global words
  reg [DATA_W-1:0] reg_rd_value;
  integer slot;

  always @(*) begin
    reg_rd_value = {DATA_W{1'b0}};
    for (slot = 0; slot < RW_COUNT; slot = slot + 1) begin
      reg_rd_value = reg_rd_value |
          ({DATA_W{glb_rd_word == RW_WORD[WORD_W*slot+:WORD_W]}} & reg_rw[DATA_W*slot+:DATA_W]);
    end
    case (glb_rd_word)
      W_ID: reg_rd_value = TKD_REG_ID_RST;
      W_VERSION: reg_rd_value = TKD_REG_VERSION_RST;
      W_CONFIG: reg_rd_value = CONFIG_VALUE;
      W_TIME_LO: reg_rd_value = ddc_sch_adc_count[TIME_HALF_W-1:0];
      W_TIME_HI: reg_rd_value = reg_time_hi;
      W_INT_STATUS: reg_rd_value = reg_int_status;
      W_PSD_FLOOR: begin
        reg_rd_value[TKD_REG_PSD_FLOOR_VALUE_LSB+:FLOOR_W] = psd_floor;
        reg_rd_value[TKD_REG_PSD_FLOOR_VALID_LSB] = psd_floor_valid;
      end
      W_DET_STATUS: begin
        reg_rd_value[TKD_REG_DET_STATUS_COUNT_LSB+:COUNT_W] = psd_det_count;
        reg_rd_value[TKD_REG_DET_STATUS_OVERFLOW_LSB] = psd_det_overflow;
        reg_rd_value[TKD_REG_DET_STATUS_PUBLISH_LSB+:PUBLISH_W] = reg_publish;
      end
      W_TREE_CTRL: begin
        reg_rd_value[TKD_REG_TREE_CTRL_SELECT_LSB] = reg_sch_cfg_tree_select;
        reg_rd_value[TKD_REG_TREE_CTRL_BUSY_LSB+:TKD_REG_TREE_BANKS] = tree_busy;
      end
      default: ;
    endcase
  end

  // read stage one, detection entry
  wire [ENTRY_W-1:0] det_entry = glb_rd_word[WORD_W-1:2];
  wire [CLAIM_W-1:0] det_claim = sch_reg_claim[CLAIM_W*det_entry+:CLAIM_W];
  reg  [ DATA_W-1:0] det_rd_value;

  always @(*) begin
    det_rd_value = {DATA_W{1'b0}};
    case (glb_rd_word[1:0])
      DET_CENTRE:
      det_rd_value[TKD_REG_DET_CENTRE_VALUE_LSB+:CENTRE_W] =
          psd_det_center[CENTRE_W*det_entry+:CENTRE_W];
      DET_BANDWIDTH:
      det_rd_value[TKD_REG_DET_BANDWIDTH_VALUE_LSB+:WIDTH_W] =
          psd_det_width[WIDTH_W*det_entry+:WIDTH_W];
      DET_POWER:
      det_rd_value[TKD_REG_DET_POWER_VALUE_LSB+:POWER_W] =
          psd_det_power[POWER_W*det_entry+:POWER_W];
      DET_FLAGS: begin
        det_rd_value[TKD_REG_DET_FLAGS_VALID_LSB] =
            {{(COUNT_W - ENTRY_W) {1'b0}}, det_entry} < psd_det_count;
        det_rd_value[TKD_REG_DET_FLAGS_CLAIMED_LSB] = det_claim[0];
        det_rd_value[TKD_REG_DET_FLAGS_LANE_LSB+:TKD_REG_DET_FLAGS_LANE_W] = det_claim[CLAIM_W-1:1];
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (glb_rd_sample) begin
      glb_rd_data <= reg_rd_value;
      det_rd_data <= det_rd_value;
    end
  end

endmodule
