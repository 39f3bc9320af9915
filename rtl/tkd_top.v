module tkd_top (
    clk,
    rst_n,
    adc_tvalid,
    adc_tdata,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_psd_defs.vh"
  `include "tkd_cap_defs.vh"
  `include "tkd_cyc_defs.vh"
  `include "tkd_sch_defs.vh"
  `include "tkd_cum_defs.vh"
  `include "tkd_dma_defs.vh"

  localparam AXI_SIZE_W = 3;
  localparam AXI_BURST_W = 2;
  localparam AXI_CACHE_W = 4;
  localparam AXI_PROT_W = 3;
  localparam AXIL_STRB_W = TKD_AXIL_DATA_W / 8;
  localparam AXI_STRB_W = TKD_AXI_DATA_W / 8;

  localparam RECIP_PORTS = 3;
  localparam RECIP_PORT_W = 2;
  localparam RECIP_IN_W = CYC_RECIP_IN_W;
  localparam RECIP_TAG_W = CYC_RECIP_TAG_W;
  localparam RECIP_MANT_W = 16;
  localparam RECIP_EXP_W = 6;
  localparam [RECIP_PORT_W-1:0] RECIP_SCH = 2'd0;
  localparam [RECIP_PORT_W-1:0] RECIP_CYC = 2'd1;
  localparam [RECIP_PORT_W-1:0] RECIP_CUM = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire adc_tvalid;
  input wire [TKD_ADC_BUS_W-1:0] adc_tdata;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [TKD_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [AXI_PROT_W-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [TKD_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [AXIL_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [TKD_AXI_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [TKD_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [AXI_PROT_W-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [TKD_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [TKD_AXI_RESP_W-1:0] s_axil_rresp;
  output wire irq;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [TKD_AXI_ID_W-1:0] m_axi_awid;
  output wire [TKD_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [TKD_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AXI_BURST_W-1:0] m_axi_awburst;
  output wire [AXI_CACHE_W-1:0] m_axi_awcache;
  output wire [AXI_PROT_W-1:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [TKD_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [TKD_AXI_ID_W-1:0] m_axi_bid;
  input wire [TKD_AXI_RESP_W-1:0] m_axi_bresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [TKD_AXI_ID_W-1:0] m_axi_arid;
  output wire [TKD_AXI_ADDR_W-1:0] m_axi_araddr;
  output wire [TKD_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [AXI_BURST_W-1:0] m_axi_arburst;
  output wire [AXI_CACHE_W-1:0] m_axi_arcache;
  output wire [AXI_PROT_W-1:0] m_axi_arprot;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [TKD_AXI_ID_W-1:0] m_axi_rid;
  input wire [TKD_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [TKD_AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;

  wire rst_n_sync;

  // tkd_reg outputs
  wire reg_psd_enable;
  wire [TKD_REG_PSD_CTRL_FCODE_W-1:0] reg_psd_fcode;
  wire [TKD_REG_PSD_THRESHOLD_ON_W-1:0] reg_psd_on_th;
  wire [TKD_REG_PSD_THRESHOLD_OFF_W-1:0] reg_psd_off_th;
  wire [TKD_REG_PSD_SHAPE_DIP_W-1:0] reg_psd_dip;
  wire [TKD_REG_PSD_SHAPE_MIN_WIDTH_W-1:0] reg_psd_min_width;
  wire [TKD_REG_CYC_THRESHOLD_RATE_W-1:0] reg_cyc_rate_th;
  wire [TKD_REG_CYC_THRESHOLD_HINT_W-1:0] reg_cyc_hint_th;
  wire [TKD_REG_CAR_STEP_CMA_SHIFT_W-1:0] reg_car_cma_shift;
  wire [TKD_REG_CAR_STEP_LMS_SHIFT_W-1:0] reg_car_lms_shift;
  wire [TKD_REG_CAR_LOOP_KPC_W-1:0] reg_car_kpc;
  wire [TKD_REG_CAR_LOOP_KIC_W-1:0] reg_car_kic;
  wire [TKD_LANES*2*TKD_LREG_APSK16_R1_W-1:0] reg_car_r16;
  wire [TKD_LANES*3*TKD_LREG_APSK32_A_R1_W-1:0] reg_car_r32;
  wire [TKD_LANES*TKD_LREG_LLR_SCALE_VALUE_W-1:0] reg_llr_gain;
  wire [TKD_REG_LLR_MONITOR_ERR_TH_W-1:0] reg_llr_err_th;
  wire [TKD_REG_LLR_MONITOR_SNR_LOW_W-1:0] reg_llr_snr_low;
  wire [TKD_REG_LLR_KAPPA_K16_W-1:0] reg_llr_k16;
  wire [TKD_REG_LLR_KAPPA_K32_W-1:0] reg_llr_k32;
  wire [TKD_AXIL_DATA_W-1:0] reg_cum_node;
  wire [TKD_LANES-1:0] reg_ddc_lane_reset;
  wire [TKD_LANES-1:0] reg_cap_lane_reset;
  wire [TKD_LANES-1:0] reg_sch_lane_reset;
  wire [TKD_LANES-1:0] reg_dma_lane_reset;
  wire [TKD_LANES-1:0] reg_sch_pending;
  wire [TKD_LANES-1:0] reg_sch_retune;
  wire [TKD_LANES-1:0] reg_sch_pend_enable;
  wire [TKD_LANES-1:0] reg_sch_pend_auto;
  wire [TKD_LANES*TKD_LREG_MODE_CLEN_W-1:0] reg_sch_pend_clen;
  wire [TKD_LANES*TKD_LREG_CENTRE_VALUE_W-1:0] reg_sch_pend_centre;
  wire [TKD_LANES*TKD_LREG_BANDWIDTH_VALUE_W-1:0] reg_sch_pend_bandwidth;
  wire [TKD_LANES*TKD_LREG_RING_BASE_W-1:0] reg_sch_pend_ring_base;
  wire [TKD_LANES*TKD_LREG_RING_QUOTA_W-1:0] reg_sch_pend_ring_quota;
  wire [TKD_LANES*TKD_LREG_WEIGHT_LANE_W-1:0] reg_sch_pend_weight;
  wire [TKD_LANES*TKD_LREG_BLOCK_NCODE_W-1:0] reg_sch_pend_ncode;
  wire [TKD_LANES*TKD_LREG_GAIN_VALUE_W-1:0] reg_sch_pend_gain;
  wire [TKD_REG_SCH_CYC_QUANTUM_VALUE_W-1:0] reg_sch_cfg_cyc_quantum;
  wire [TKD_REG_SCH_CUM_QUANTUM_VALUE_W-1:0] reg_sch_cfg_cum_quantum;
  wire [TKD_REG_SCH_CYC_BUDGET_VALUE_W-1:0] reg_sch_cfg_cyc_budget;
  wire [TKD_REG_SCH_CUM_BUDGET_VALUE_W-1:0] reg_sch_cfg_cum_budget;
  wire [TKD_REG_SCH_BACKOFF_BASE_W-1:0] reg_sch_cfg_backoff_base;
  wire [TKD_REG_SCH_BACKOFF_CAP_W-1:0] reg_sch_cfg_backoff_cap;
  wire [TKD_REG_SCH_ANCHOR_SPACING_W-1:0] reg_sch_cfg_anchor_spacing;
  wire [TKD_REG_SCH_RETRY_PERIOD_W-1:0] reg_sch_cfg_retry_period;
  wire [TKD_REG_SCH_HANDOVER_THRESHOLD_W-1:0] reg_sch_cfg_handover;
  wire [TKD_REG_SCH_MAX_BURST_LENGTH_W-1:0] reg_sch_cfg_max_burst;
  wire [TKD_REG_SCH_SETTLE_COUNT_W-1:0] reg_sch_cfg_settle;
  wire reg_sch_cfg_tree_select;
  wire [TKD_LANES*TKD_AXI_ADDR_W-1:0] reg_dma_ring_base;
  wire [TKD_LANES*TKD_LREG_RING_CTRL_LOG2_SIZE_W-1:0] reg_dma_ring_log2_size;
  wire [TKD_LANES-1:0] reg_dma_ring_enable;
  wire [TKD_LANES*TKD_LREG_RING_TAIL_INDEX_W-1:0] reg_dma_ring_tail;
  wire [TKD_LANES-1:0] reg_dma_ring_start;
  wire [TKD_LANES*TKD_LREG_WEIGHT_DMA_W-1:0] reg_dma_ring_weight;

  // tkd_psd outputs
  wire psd_spec_valid;
  wire [PSD_BIN_W-1:0] psd_spec_bin;
  wire [PSD_LOG_W-1:0] psd_spec_power;
  wire psd_det_pulse;
  wire [PSD_DET_CNT_W-1:0] psd_det_count;
  wire psd_det_overflow;
  wire [TKD_DET_MAX*PSD_DET_CENTER_W-1:0] psd_det_center;
  wire [TKD_DET_MAX*PSD_DET_WIDTH_W-1:0] psd_det_width;
  wire [TKD_DET_MAX*PSD_DET_POWER_W-1:0] psd_det_power;
  wire [PSD_LOG_W-1:0] psd_floor;
  wire psd_floor_valid;

  // tkd_ddc outputs
  wire [TKD_LANES-1:0] ddc_cap_valid;
  wire [TKD_LANES*TKD_LS_W-1:0] ddc_cap_data;
  wire [TKD_TS_W-1:0] ddc_sch_adc_count;

  // tkd_cap outputs
  wire [TKD_LANES-1:0] cap_tim_ready;
  wire cap_tim_valid;
  wire [TKD_LANE_W-1:0] cap_tim_lane;
  wire [TKD_DS_W-1:0] cap_tim_sample;
  wire cap_cyc_valid;
  wire [2*TKD_CPX_W-1:0] cap_cyc_data;
  wire cap_cyc_first;
  wire cap_cyc_last;
  wire [TKD_LANE_W-1:0] cap_cyc_lane;
  wire [TKD_EPOCH_W-1:0] cap_cyc_epoch;
  wire cap_sch_ana_busy;
  wire cap_sch_cmd_done;
  wire cap_sch_cmd_accept;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] cap_sch_epoch;
  wire [TKD_LANES-1:0] cap_sch_capture_done;
  wire [TKD_LANES-1:0] cap_sch_boundary;
  wire [TKD_LANES-1:0] cap_sch_overflow;
  wire [TKD_LANES*TKD_SEQ_W-1:0] cap_sch_wr_seq;
  wire [TKD_LANES-1:0] cap_sch_drained;
  wire [TKD_LANES*TKD_CAP_BACKLOG_W-1:0] cap_sch_backlog;
  wire [TKD_LANES-1:0] cap_reg_overflow;
  wire [TKD_LANES-1:0] cap_reg_release;

  // tkd_cyc outputs
  wire cyc_sch_job_ready;
  wire cyc_sch_valid;
  wire [TKD_CYR_W-1:0] cyc_sch_result;
  wire cyc_cap_next;
  wire cyc_recip_req;
  wire [CYC_RECIP_IN_W-1:0] cyc_recip_x;
  wire [CYC_RECIP_TAG_W-1:0] cyc_recip_tag;

  // tkd_sch outputs
  wire [TKD_LANES-1:0] sch_reg_take;
  wire [TKD_LANES*SCH_DATA_W-1:0] sch_reg_status;
  wire [TKD_LANES*SCH_DATA_W-1:0] sch_reg_rate;
  wire [TKD_LANES*SCH_DATA_W-1:0] sch_reg_offset;
  wire [TKD_LANES*SCH_SNR_W-1:0] sch_reg_snr;
  wire [TKD_LANES*SCH_EVENT_W-1:0] sch_reg_event;
  wire [TKD_DET_MAX*SCH_CLAIM_W-1:0] sch_reg_claim;
  wire [TKD_LANES-1:0] sch_reg_reset_done;
  wire [SCH_TREE_BANKS-1:0] sch_reg_tree_busy;
  wire [TKD_LANES-1:0] sch_ddc_commit;
  wire [TKD_LANES-1:0] sch_ddc_enable;
  wire [TKD_LANES*TKD_NCO_W-1:0] sch_ddc_nco_word;
  wire [TKD_LANES*TKD_DCODE_W-1:0] sch_ddc_dcode;
  wire [TKD_LANES*SCH_DDC_GAIN_W-1:0] sch_ddc_gain;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_ddc_epoch;
  wire sch_cap_cmd_valid;
  wire [TKD_CAP_OP_W-1:0] sch_cap_cmd_op;
  wire [TKD_LANE_W-1:0] sch_cap_cmd_lane;
  wire [TKD_EPOCH_W-1:0] sch_cap_cmd_epoch;
  wire [TKD_EPOCH_W-1:0] sch_cap_cmd_tune_epoch;
  wire [TKD_SEQ_W-1:0] sch_cap_cmd_index;
  wire [TKD_SEQ_W-1:0] sch_cap_cmd_anchor;
  wire [TKD_CLEN_W-1:0] sch_cap_cmd_clen;
  wire [TKD_CAP_KIND_W-1:0] sch_cap_cmd_kind;
  wire [SCH_BASE_W-1:0] sch_cap_cmd_base;
  wire [SCH_QUOTA_W-1:0] sch_cap_cmd_quota;
  wire sch_cap_ana_start;
  wire [TKD_LANE_W-1:0] sch_cap_ana_lane;
  wire sch_cap_ana_abort;
  wire sch_cyc_job_valid;
  wire [TKD_CYJ_W-1:0] sch_cyc_job;
  wire sch_cyc_abort;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_cum_epoch;
  wire [TKD_LANES*SCH_FLOOR_W-1:0] sch_cum_floor;
  wire [TKD_LANES*SCH_FCODE_W-1:0] sch_cum_fcode;
  wire [TKD_LANES*SCH_GAIN_W-1:0] sch_cum_gain;
  wire [TKD_LANES*TKD_DCODE_W-1:0] sch_cum_dcode;
  wire [TKD_LANES*SCH_RATE_W-1:0] sch_cum_rate;
  wire [TKD_LANES*SCH_NCODE_W-1:0] sch_cum_ncode;
  wire sch_cum_job_valid;
  wire [TKD_CUJ_W-1:0] sch_cum_job;
  wire sch_cum_abort;
  wire sch_tim_cal_we;
  wire [TKD_SLOT_W-1:0] sch_tim_cal_slot;
  wire sch_tim_cal_valid;
  wire [TKD_LANE_W-1:0] sch_tim_cal_lane;
  wire [TKD_LANES-1:0] sch_tim_replay;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_tim_epoch;
  wire [TKD_LANES*TKD_NCO_W-1:0] sch_tim_rot;
  wire [TKD_LANES*SCH_RATE_W-1:0] sch_tim_rate;
  wire [TKD_LANES*SCH_RECIP_W-1:0] sch_tim_recip;
  wire [TKD_LANES*TKD_BANK_W-1:0] sch_tim_bank;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_car_epoch;
  wire [TKD_LANES*TKD_CLS_W-1:0] sch_car_cls;
  wire [TKD_LANES*SCH_CAR_GAIN_W-1:0] sch_car_gain;
  wire [TKD_LANES*TKD_BANK_W-1:0] sch_car_bank;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_llr_epoch;
  wire [TKD_LANES*SCH_NOISE_W-1:0] sch_llr_noise;
  wire sch_llr_close_valid;
  wire [TKD_LANE_W-1:0] sch_llr_close_lane;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_dma_epoch;
  wire sch_dma_rec_valid;
  wire [TKD_DR_W-1:0] sch_dma_rec;
  wire sch_recip_req;
  wire [SCH_RECIP_IN_W-1:0] sch_recip_x;
  wire [SCH_RECIP_TAG_W-1:0] sch_recip_tag;

  // tkd_tim outputs
  wire tim_cap_pop;
  wire [TKD_LANE_W-1:0] tim_cap_lane;
  wire tim_car_valid;
  wire [TKD_HS_W-1:0] tim_car_token;

  // tkd_car outputs
  wire car_sym_valid;
  wire [TKD_SY_W-1:0] car_sym_token;
  wire car_cum_eqg_valid;
  wire [TKD_LANE_W-1:0] car_cum_eqg_lane;
  wire [TKD_EPOCH_W-1:0] car_cum_eqg_epoch;
  wire [TKD_EQG_MANT_W-1:0] car_cum_eqg_mant;
  wire [TKD_EQG_EXP_W-1:0] car_cum_eqg_exp;

  // tkd_cum outputs
  wire [TKD_LANES-1:0] cum_sch_block_done;
  wire cum_sch_job_ready;
  wire cum_sch_valid;
  wire [TKD_CMR_W-1:0] cum_sch_result;
  wire [CUM_NODE_ADDR_W-1:0] cum_reg_node_addr;
  wire cum_recip_req;
  wire [CUM_RECIP_IN_W-1:0] cum_recip_x;

  // tkd_llr outputs
  wire llr_dma_valid;
  wire [TKD_LB_W-1:0] llr_dma_beat;
  wire llr_sch_req_valid;
  wire [TKD_RQ_W-1:0] llr_sch_req;

  // tkd_dma outputs
  wire [TKD_LANES-1:0] dma_sch_idle;
  wire [TKD_LANES-1:0] dma_sch_error;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] dma_sch_error_epoch;
  wire [TKD_LANES*TKD_DMA_INDEX_W-1:0] dma_reg_head;
  wire [TKD_LANES-1:0] dma_reg_desc;
  wire [TKD_LANES-1:0] dma_reg_record;
  wire [TKD_LANES-1:0] dma_reg_drop;
  wire [TKD_LANES-1:0] dma_reg_error;

  // shared reciprocal results
  wire recip_out_valid;
  wire [RECIP_PORT_W-1:0] recip_out_port;
  wire [RECIP_TAG_W-1:0] recip_out_tag;
  wire recip_out_zero;
  wire [RECIP_MANT_W-1:0] recip_out_mant;
  wire [RECIP_EXP_W-1:0] recip_out_exp;
  wire [RECIP_PORTS-1:0] recip_ack;
  wire recip_sch_ack;
  wire recip_sch_valid;
  wire [SCH_RECIP_TAG_W-1:0] recip_sch_tag;
  wire recip_sch_zero;
  wire [RECIP_MANT_W-1:0] recip_sch_mant;
  wire [RECIP_EXP_W-1:0] recip_sch_exp;
  wire recip_cyc_ack;
  wire recip_cyc_valid;
  wire [CYC_RECIP_TAG_W-1:0] recip_cyc_tag;
  wire recip_cyc_zero;
  wire [RECIP_MANT_W-1:0] recip_cyc_mant;
  wire [RECIP_EXP_W-1:0] recip_cyc_exp;
  wire recip_cum_ack;
  wire recip_cum_valid;
  wire [CUM_MANT_W-1:0] recip_cum_mant;
  wire [CUM_RECIP_EXP_W-1:0] recip_cum_exp;

  // apsk radii, tkd_llr reads the same registers as tkd_car
  wire [TKD_LANES*2*TKD_LREG_APSK16_R1_W-1:0] reg_llr_r16;
  wire [TKD_LANES*3*TKD_LREG_APSK32_A_R1_W-1:0] reg_llr_r32;

  assign reg_llr_r16 = reg_car_r16;
  assign reg_llr_r32 = reg_car_r32;

  // reset synchronizer
  tkd_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_async(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // shared reciprocal, tkd_cum has one request in flight and sends no tag
  tkd_recip_share #(
      .PORTS(RECIP_PORTS),
      .IN_W(RECIP_IN_W),
      .TAG_W(RECIP_TAG_W)
  ) u_recip_share (
      .clk(clk),
      .rst_n(rst_n_sync),
      .req({cum_recip_req, cyc_recip_req, sch_recip_req}),
      .req_x({cum_recip_x, cyc_recip_x, sch_recip_x}),
      .req_tag({{RECIP_TAG_W{1'b0}}, cyc_recip_tag, {(RECIP_TAG_W - SCH_RECIP_TAG_W){1'b0}}, sch_recip_tag}),
      .ack(recip_ack),
      .out_valid(recip_out_valid),
      .out_port(recip_out_port),
      .out_tag(recip_out_tag),
      .out_zero(recip_out_zero),
      .out_mant(recip_out_mant),
      .out_exp(recip_out_exp)
  );

  // reciprocal port decode
  assign recip_sch_ack = recip_ack[RECIP_SCH];
  assign recip_sch_valid = recip_out_valid && (recip_out_port == RECIP_SCH);
  assign recip_sch_tag = recip_out_tag[SCH_RECIP_TAG_W-1:0];
  assign recip_sch_zero = recip_out_zero;
  assign recip_sch_mant = recip_out_mant;
  assign recip_sch_exp = recip_out_exp;

  assign recip_cyc_ack = recip_ack[RECIP_CYC];
  assign recip_cyc_valid = recip_out_valid && (recip_out_port == RECIP_CYC);
  assign recip_cyc_tag = recip_out_tag;
  assign recip_cyc_zero = recip_out_zero;
  assign recip_cyc_mant = recip_out_mant;
  assign recip_cyc_exp = recip_out_exp;

  assign recip_cum_ack = recip_ack[RECIP_CUM];
  assign recip_cum_valid = recip_out_valid && (recip_out_port == RECIP_CUM);
  assign recip_cum_mant = recip_out_mant;
  assign recip_cum_exp = recip_out_exp;

  tkd_reg u_reg (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .reg_psd_enable(reg_psd_enable),
      .reg_psd_fcode(reg_psd_fcode),
      .reg_psd_on_th(reg_psd_on_th),
      .reg_psd_off_th(reg_psd_off_th),
      .reg_psd_dip(reg_psd_dip),
      .reg_psd_min_width(reg_psd_min_width),
      .psd_det_pulse(psd_det_pulse),
      .psd_det_count(psd_det_count),
      .psd_det_overflow(psd_det_overflow),
      .psd_det_center(psd_det_center),
      .psd_det_width(psd_det_width),
      .psd_det_power(psd_det_power),
      .psd_floor(psd_floor),
      .psd_floor_valid(psd_floor_valid),
      .reg_cyc_rate_th(reg_cyc_rate_th),
      .reg_cyc_hint_th(reg_cyc_hint_th),
      .reg_car_cma_shift(reg_car_cma_shift),
      .reg_car_lms_shift(reg_car_lms_shift),
      .reg_car_kpc(reg_car_kpc),
      .reg_car_kic(reg_car_kic),
      .reg_car_r16(reg_car_r16),
      .reg_car_r32(reg_car_r32),
      .reg_llr_gain(reg_llr_gain),
      .reg_llr_err_th(reg_llr_err_th),
      .reg_llr_snr_low(reg_llr_snr_low),
      .reg_llr_k16(reg_llr_k16),
      .reg_llr_k32(reg_llr_k32),
      .cum_reg_node_addr(cum_reg_node_addr),
      .reg_cum_node(reg_cum_node),
      .reg_ddc_lane_reset(reg_ddc_lane_reset),
      .reg_cap_lane_reset(reg_cap_lane_reset),
      .reg_sch_lane_reset(reg_sch_lane_reset),
      .reg_dma_lane_reset(reg_dma_lane_reset),
      .reg_sch_pending(reg_sch_pending),
      .reg_sch_retune(reg_sch_retune),
      .reg_sch_pend_enable(reg_sch_pend_enable),
      .reg_sch_pend_auto(reg_sch_pend_auto),
      .reg_sch_pend_clen(reg_sch_pend_clen),
      .reg_sch_pend_centre(reg_sch_pend_centre),
      .reg_sch_pend_bandwidth(reg_sch_pend_bandwidth),
      .reg_sch_pend_ring_base(reg_sch_pend_ring_base),
      .reg_sch_pend_ring_quota(reg_sch_pend_ring_quota),
      .reg_sch_pend_weight(reg_sch_pend_weight),
      .reg_sch_pend_ncode(reg_sch_pend_ncode),
      .reg_sch_pend_gain(reg_sch_pend_gain),
      .reg_sch_cfg_cyc_quantum(reg_sch_cfg_cyc_quantum),
      .reg_sch_cfg_cum_quantum(reg_sch_cfg_cum_quantum),
      .reg_sch_cfg_cyc_budget(reg_sch_cfg_cyc_budget),
      .reg_sch_cfg_cum_budget(reg_sch_cfg_cum_budget),
      .reg_sch_cfg_backoff_base(reg_sch_cfg_backoff_base),
      .reg_sch_cfg_backoff_cap(reg_sch_cfg_backoff_cap),
      .reg_sch_cfg_anchor_spacing(reg_sch_cfg_anchor_spacing),
      .reg_sch_cfg_retry_period(reg_sch_cfg_retry_period),
      .reg_sch_cfg_handover(reg_sch_cfg_handover),
      .reg_sch_cfg_max_burst(reg_sch_cfg_max_burst),
      .reg_sch_cfg_settle(reg_sch_cfg_settle),
      .reg_sch_cfg_tree_select(reg_sch_cfg_tree_select),
      .sch_reg_take(sch_reg_take),
      .sch_reg_status(sch_reg_status),
      .sch_reg_rate(sch_reg_rate),
      .sch_reg_offset(sch_reg_offset),
      .sch_reg_snr(sch_reg_snr),
      .sch_reg_event(sch_reg_event),
      .sch_reg_claim(sch_reg_claim),
      .sch_reg_reset_done(sch_reg_reset_done),
      .sch_reg_tree_busy(sch_reg_tree_busy),
      .ddc_sch_adc_count(ddc_sch_adc_count),
      .cap_reg_overflow(cap_reg_overflow),
      .cap_reg_release(cap_reg_release),
      .reg_dma_ring_base(reg_dma_ring_base),
      .reg_dma_ring_log2_size(reg_dma_ring_log2_size),
      .reg_dma_ring_enable(reg_dma_ring_enable),
      .reg_dma_ring_tail(reg_dma_ring_tail),
      .reg_dma_ring_start(reg_dma_ring_start),
      .reg_dma_ring_weight(reg_dma_ring_weight),
      .dma_reg_head(dma_reg_head),
      .dma_reg_desc(dma_reg_desc),
      .dma_reg_record(dma_reg_record),
      .dma_reg_drop(dma_reg_drop),
      .dma_reg_error(dma_reg_error)
  );

  tkd_psd u_psd (
      .clk(clk),
      .rst_n(rst_n_sync),
      .adc_tdata(adc_tdata),
      .adc_tvalid(adc_tvalid),
      .reg_psd_enable(reg_psd_enable),
      .reg_psd_fcode(reg_psd_fcode),
      .reg_psd_on_th(reg_psd_on_th),
      .reg_psd_off_th(reg_psd_off_th),
      .reg_psd_dip(reg_psd_dip),
      .reg_psd_min_width(reg_psd_min_width),
      .psd_spec_valid(psd_spec_valid),
      .psd_spec_bin(psd_spec_bin),
      .psd_spec_power(psd_spec_power),
      .psd_det_pulse(psd_det_pulse),
      .psd_det_count(psd_det_count),
      .psd_det_overflow(psd_det_overflow),
      .psd_det_center(psd_det_center),
      .psd_det_width(psd_det_width),
      .psd_det_power(psd_det_power),
      .psd_floor(psd_floor),
      .psd_floor_valid(psd_floor_valid)
  );

  tkd_ddc u_ddc (
      .clk(clk),
      .rst_n(rst_n_sync),
      .adc_tvalid(adc_tvalid),
      .adc_tdata(adc_tdata),
      .sch_ddc_commit(sch_ddc_commit),
      .sch_ddc_enable(sch_ddc_enable),
      .sch_ddc_nco_word(sch_ddc_nco_word),
      .sch_ddc_dcode(sch_ddc_dcode),
      .sch_ddc_gain(sch_ddc_gain),
      .sch_ddc_epoch(sch_ddc_epoch),
      .reg_ddc_lane_reset(reg_ddc_lane_reset),
      .ddc_cap_valid(ddc_cap_valid),
      .ddc_cap_data(ddc_cap_data),
      .ddc_sch_adc_count(ddc_sch_adc_count)
  );

  tkd_cap u_cap (
      .clk(clk),
      .rst_n(rst_n_sync),
      .ddc_cap_valid(ddc_cap_valid),
      .ddc_cap_data(ddc_cap_data),
      .cap_tim_ready(cap_tim_ready),
      .tim_cap_pop(tim_cap_pop),
      .tim_cap_lane(tim_cap_lane),
      .cap_tim_valid(cap_tim_valid),
      .cap_tim_lane(cap_tim_lane),
      .cap_tim_sample(cap_tim_sample),
      .cap_cyc_valid(cap_cyc_valid),
      .cap_cyc_data(cap_cyc_data),
      .cap_cyc_first(cap_cyc_first),
      .cap_cyc_last(cap_cyc_last),
      .cap_cyc_lane(cap_cyc_lane),
      .cap_cyc_epoch(cap_cyc_epoch),
      .sch_cap_ana_start(sch_cap_ana_start),
      .sch_cap_ana_lane(sch_cap_ana_lane),
      .cyc_cap_next(cyc_cap_next),
      .sch_cap_ana_abort(sch_cap_ana_abort),
      .cap_sch_ana_busy(cap_sch_ana_busy),
      .sch_cap_cmd_valid(sch_cap_cmd_valid),
      .sch_cap_cmd_op(sch_cap_cmd_op),
      .sch_cap_cmd_lane(sch_cap_cmd_lane),
      .sch_cap_cmd_epoch(sch_cap_cmd_epoch),
      .sch_cap_cmd_tune_epoch(sch_cap_cmd_tune_epoch),
      .sch_cap_cmd_index(sch_cap_cmd_index),
      .sch_cap_cmd_anchor(sch_cap_cmd_anchor),
      .sch_cap_cmd_clen(sch_cap_cmd_clen),
      .sch_cap_cmd_kind(sch_cap_cmd_kind),
      .sch_cap_cmd_base(sch_cap_cmd_base),
      .sch_cap_cmd_quota(sch_cap_cmd_quota),
      .cap_sch_cmd_done(cap_sch_cmd_done),
      .cap_sch_cmd_accept(cap_sch_cmd_accept),
      .cap_sch_epoch(cap_sch_epoch),
      .cap_sch_capture_done(cap_sch_capture_done),
      .cap_sch_boundary(cap_sch_boundary),
      .cap_sch_overflow(cap_sch_overflow),
      .cap_sch_wr_seq(cap_sch_wr_seq),
      .cap_sch_drained(cap_sch_drained),
      .cap_sch_backlog(cap_sch_backlog),
      .cap_reg_overflow(cap_reg_overflow),
      .cap_reg_release(cap_reg_release)
  );

  tkd_cyc u_cyc (
      .clk(clk),
      .rst_n(rst_n_sync),
      .sch_cyc_job_valid(sch_cyc_job_valid),
      .cyc_sch_job_ready(cyc_sch_job_ready),
      .sch_cyc_job(sch_cyc_job),
      .sch_cyc_abort(sch_cyc_abort),
      .cyc_sch_valid(cyc_sch_valid),
      .cyc_sch_result(cyc_sch_result),
      .cap_cyc_valid(cap_cyc_valid),
      .cap_cyc_data(cap_cyc_data),
      .cap_cyc_first(cap_cyc_first),
      .cap_cyc_last(cap_cyc_last),
      .cap_cyc_lane(cap_cyc_lane),
      .cap_cyc_epoch(cap_cyc_epoch),
      .cyc_cap_next(cyc_cap_next),
      .reg_cyc_rate_th(reg_cyc_rate_th),
      .reg_cyc_hint_th(reg_cyc_hint_th),
      .cyc_recip_req(cyc_recip_req),
      .cyc_recip_x(cyc_recip_x),
      .cyc_recip_tag(cyc_recip_tag),
      .recip_cyc_ack(recip_cyc_ack),
      .recip_cyc_valid(recip_cyc_valid),
      .recip_cyc_tag(recip_cyc_tag),
      .recip_cyc_zero(recip_cyc_zero),
      .recip_cyc_mant(recip_cyc_mant),
      .recip_cyc_exp(recip_cyc_exp)
  );

  tkd_sch u_sch (
      .clk(clk),
      .rst_n(rst_n_sync),
      .reg_sch_lane_reset(reg_sch_lane_reset),
      .reg_sch_pending(reg_sch_pending),
      .reg_sch_retune(reg_sch_retune),
      .reg_sch_pend_enable(reg_sch_pend_enable),
      .reg_sch_pend_auto(reg_sch_pend_auto),
      .reg_sch_pend_clen(reg_sch_pend_clen),
      .reg_sch_pend_centre(reg_sch_pend_centre),
      .reg_sch_pend_bandwidth(reg_sch_pend_bandwidth),
      .reg_sch_pend_ring_base(reg_sch_pend_ring_base),
      .reg_sch_pend_ring_quota(reg_sch_pend_ring_quota),
      .reg_sch_pend_weight(reg_sch_pend_weight),
      .reg_sch_pend_ncode(reg_sch_pend_ncode),
      .reg_sch_pend_gain(reg_sch_pend_gain),
      .reg_sch_cfg_cyc_quantum(reg_sch_cfg_cyc_quantum),
      .reg_sch_cfg_cum_quantum(reg_sch_cfg_cum_quantum),
      .reg_sch_cfg_cyc_budget(reg_sch_cfg_cyc_budget),
      .reg_sch_cfg_cum_budget(reg_sch_cfg_cum_budget),
      .reg_sch_cfg_backoff_base(reg_sch_cfg_backoff_base),
      .reg_sch_cfg_backoff_cap(reg_sch_cfg_backoff_cap),
      .reg_sch_cfg_anchor_spacing(reg_sch_cfg_anchor_spacing),
      .reg_sch_cfg_retry_period(reg_sch_cfg_retry_period),
      .reg_sch_cfg_handover(reg_sch_cfg_handover),
      .reg_sch_cfg_max_burst(reg_sch_cfg_max_burst),
      .reg_sch_cfg_settle(reg_sch_cfg_settle),
      .reg_sch_cfg_tree_select(reg_sch_cfg_tree_select),
      .reg_sch_cfg_rate_threshold(reg_cyc_rate_th),
      .reg_psd_fcode(reg_psd_fcode),
      .reg_psd_enable(reg_psd_enable),
      .sch_reg_take(sch_reg_take),
      .sch_reg_status(sch_reg_status),
      .sch_reg_rate(sch_reg_rate),
      .sch_reg_offset(sch_reg_offset),
      .sch_reg_snr(sch_reg_snr),
      .sch_reg_event(sch_reg_event),
      .sch_reg_claim(sch_reg_claim),
      .sch_reg_reset_done(sch_reg_reset_done),
      .sch_reg_tree_busy(sch_reg_tree_busy),
      .psd_det_pulse(psd_det_pulse),
      .psd_det_count(psd_det_count),
      .psd_det_overflow(psd_det_overflow),
      .psd_det_center(psd_det_center),
      .psd_det_width(psd_det_width),
      .psd_det_power(psd_det_power),
      .psd_floor(psd_floor),
      .psd_floor_valid(psd_floor_valid),
      .sch_ddc_commit(sch_ddc_commit),
      .sch_ddc_enable(sch_ddc_enable),
      .sch_ddc_nco_word(sch_ddc_nco_word),
      .sch_ddc_dcode(sch_ddc_dcode),
      .sch_ddc_gain(sch_ddc_gain),
      .sch_ddc_epoch(sch_ddc_epoch),
      .ddc_sch_adc_count(ddc_sch_adc_count),
      .sch_cap_cmd_valid(sch_cap_cmd_valid),
      .sch_cap_cmd_op(sch_cap_cmd_op),
      .sch_cap_cmd_lane(sch_cap_cmd_lane),
      .sch_cap_cmd_epoch(sch_cap_cmd_epoch),
      .sch_cap_cmd_tune_epoch(sch_cap_cmd_tune_epoch),
      .sch_cap_cmd_index(sch_cap_cmd_index),
      .sch_cap_cmd_anchor(sch_cap_cmd_anchor),
      .sch_cap_cmd_clen(sch_cap_cmd_clen),
      .sch_cap_cmd_kind(sch_cap_cmd_kind),
      .sch_cap_cmd_base(sch_cap_cmd_base),
      .sch_cap_cmd_quota(sch_cap_cmd_quota),
      .cap_sch_cmd_done(cap_sch_cmd_done),
      .cap_sch_cmd_accept(cap_sch_cmd_accept),
      .sch_cap_ana_start(sch_cap_ana_start),
      .sch_cap_ana_lane(sch_cap_ana_lane),
      .sch_cap_ana_abort(sch_cap_ana_abort),
      .cap_sch_ana_busy(cap_sch_ana_busy),
      .cap_sch_epoch(cap_sch_epoch),
      .cap_sch_capture_done(cap_sch_capture_done),
      .cap_sch_boundary(cap_sch_boundary),
      .cap_sch_overflow(cap_sch_overflow),
      .cap_sch_wr_seq(cap_sch_wr_seq),
      .cap_sch_drained(cap_sch_drained),
      .cap_sch_backlog(cap_sch_backlog),
      .sch_cyc_job_valid(sch_cyc_job_valid),
      .cyc_sch_job_ready(cyc_sch_job_ready),
      .sch_cyc_job(sch_cyc_job),
      .sch_cyc_abort(sch_cyc_abort),
      .cyc_sch_valid(cyc_sch_valid),
      .cyc_sch_result(cyc_sch_result),
      .sch_cum_epoch(sch_cum_epoch),
      .sch_cum_floor(sch_cum_floor),
      .sch_cum_fcode(sch_cum_fcode),
      .sch_cum_gain(sch_cum_gain),
      .sch_cum_dcode(sch_cum_dcode),
      .sch_cum_rate(sch_cum_rate),
      .sch_cum_ncode(sch_cum_ncode),
      .cum_sch_block_done(cum_sch_block_done),
      .sch_cum_job_valid(sch_cum_job_valid),
      .cum_sch_job_ready(cum_sch_job_ready),
      .sch_cum_job(sch_cum_job),
      .sch_cum_abort(sch_cum_abort),
      .cum_sch_valid(cum_sch_valid),
      .cum_sch_result(cum_sch_result),
      .sch_tim_cal_we(sch_tim_cal_we),
      .sch_tim_cal_slot(sch_tim_cal_slot),
      .sch_tim_cal_valid(sch_tim_cal_valid),
      .sch_tim_cal_lane(sch_tim_cal_lane),
      .sch_tim_replay(sch_tim_replay),
      .sch_tim_epoch(sch_tim_epoch),
      .sch_tim_rot(sch_tim_rot),
      .sch_tim_rate(sch_tim_rate),
      .sch_tim_recip(sch_tim_recip),
      .sch_tim_bank(sch_tim_bank),
      .sch_car_epoch(sch_car_epoch),
      .sch_car_cls(sch_car_cls),
      .sch_car_gain(sch_car_gain),
      .sch_car_bank(sch_car_bank),
      .sch_llr_epoch(sch_llr_epoch),
      .sch_llr_noise(sch_llr_noise),
      .sch_llr_close_valid(sch_llr_close_valid),
      .sch_llr_close_lane(sch_llr_close_lane),
      .llr_sch_req_valid(llr_sch_req_valid),
      .llr_sch_req(llr_sch_req),
      .llr_dma_valid(llr_dma_valid),
      .llr_dma_beat(llr_dma_beat),
      .sch_dma_epoch(sch_dma_epoch),
      .sch_dma_rec_valid(sch_dma_rec_valid),
      .sch_dma_rec(sch_dma_rec),
      .dma_sch_idle(dma_sch_idle),
      .dma_sch_error(dma_sch_error),
      .dma_sch_error_epoch(dma_sch_error_epoch),
      .sch_recip_req(sch_recip_req),
      .sch_recip_x(sch_recip_x),
      .sch_recip_tag(sch_recip_tag),
      .recip_sch_ack(recip_sch_ack),
      .recip_sch_valid(recip_sch_valid),
      .recip_sch_tag(recip_sch_tag),
      .recip_sch_zero(recip_sch_zero),
      .recip_sch_mant(recip_sch_mant),
      .recip_sch_exp(recip_sch_exp)
  );

  tkd_tim u_tim (
      .clk(clk),
      .rst_n(rst_n_sync),
      .sch_tim_cal_we(sch_tim_cal_we),
      .sch_tim_cal_slot(sch_tim_cal_slot),
      .sch_tim_cal_valid(sch_tim_cal_valid),
      .sch_tim_cal_lane(sch_tim_cal_lane),
      .sch_tim_replay(sch_tim_replay),
      .sch_tim_epoch(sch_tim_epoch),
      .sch_tim_rot(sch_tim_rot),
      .sch_tim_rate(sch_tim_rate),
      .sch_tim_recip(sch_tim_recip),
      .sch_tim_bank(sch_tim_bank),
      .cap_tim_ready(cap_tim_ready),
      .tim_cap_pop(tim_cap_pop),
      .tim_cap_lane(tim_cap_lane),
      .cap_tim_valid(cap_tim_valid),
      .cap_tim_lane(cap_tim_lane),
      .cap_tim_sample(cap_tim_sample),
      .tim_car_valid(tim_car_valid),
      .tim_car_token(tim_car_token)
  );

  tkd_car u_car (
      .clk(clk),
      .rst_n(rst_n_sync),
      .tim_car_valid(tim_car_valid),
      .tim_car_token(tim_car_token),
      .sch_car_epoch(sch_car_epoch),
      .sch_car_cls(sch_car_cls),
      .sch_car_gain(sch_car_gain),
      .sch_car_bank(sch_car_bank),
      .reg_car_cma_shift(reg_car_cma_shift),
      .reg_car_lms_shift(reg_car_lms_shift),
      .reg_car_kpc(reg_car_kpc),
      .reg_car_kic(reg_car_kic),
      .reg_car_r16(reg_car_r16),
      .reg_car_r32(reg_car_r32),
      .car_sym_valid(car_sym_valid),
      .car_sym_token(car_sym_token),
      .car_cum_eqg_valid(car_cum_eqg_valid),
      .car_cum_eqg_lane(car_cum_eqg_lane),
      .car_cum_eqg_epoch(car_cum_eqg_epoch),
      .car_cum_eqg_mant(car_cum_eqg_mant),
      .car_cum_eqg_exp(car_cum_eqg_exp)
  );

  tkd_cum u_cum (
      .clk(clk),
      .rst_n(rst_n_sync),
      .car_sym_valid(car_sym_valid),
      .car_sym_token(car_sym_token),
      .car_cum_eqg_valid(car_cum_eqg_valid),
      .car_cum_eqg_lane(car_cum_eqg_lane),
      .car_cum_eqg_epoch(car_cum_eqg_epoch),
      .car_cum_eqg_mant(car_cum_eqg_mant),
      .car_cum_eqg_exp(car_cum_eqg_exp),
      .sch_cum_epoch(sch_cum_epoch),
      .sch_cum_floor(sch_cum_floor),
      .sch_cum_fcode(sch_cum_fcode),
      .sch_cum_gain(sch_cum_gain),
      .sch_cum_dcode(sch_cum_dcode),
      .sch_cum_rate(sch_cum_rate),
      .sch_cum_ncode(sch_cum_ncode),
      .cum_sch_block_done(cum_sch_block_done),
      .sch_cum_job_valid(sch_cum_job_valid),
      .cum_sch_job_ready(cum_sch_job_ready),
      .sch_cum_job(sch_cum_job),
      .sch_cum_abort(sch_cum_abort),
      .cum_sch_valid(cum_sch_valid),
      .cum_sch_result(cum_sch_result),
      .cum_reg_node_addr(cum_reg_node_addr),
      .reg_cum_node(reg_cum_node),
      .cum_recip_req(cum_recip_req),
      .cum_recip_x(cum_recip_x),
      .recip_cum_ack(recip_cum_ack),
      .recip_cum_valid(recip_cum_valid),
      .recip_cum_mant(recip_cum_mant),
      .recip_cum_exp(recip_cum_exp)
  );

  tkd_llr u_llr (
      .clk(clk),
      .rst_n(rst_n_sync),
      .car_sym_valid(car_sym_valid),
      .car_sym_token(car_sym_token),
      .sch_llr_epoch(sch_llr_epoch),
      .sch_llr_noise(sch_llr_noise),
      .sch_llr_close_valid(sch_llr_close_valid),
      .sch_llr_close_lane(sch_llr_close_lane),
      .reg_llr_gain(reg_llr_gain),
      .reg_llr_err_th(reg_llr_err_th),
      .reg_llr_snr_low(reg_llr_snr_low),
      .reg_llr_k16(reg_llr_k16),
      .reg_llr_k32(reg_llr_k32),
      .reg_llr_r16(reg_llr_r16),
      .reg_llr_r32(reg_llr_r32),
      .llr_dma_valid(llr_dma_valid),
      .llr_dma_beat(llr_dma_beat),
      .llr_sch_req_valid(llr_sch_req_valid),
      .llr_sch_req(llr_sch_req)
  );

  tkd_dma u_dma (
      .clk(clk),
      .rst_n(rst_n_sync),
      .llr_dma_valid(llr_dma_valid),
      .llr_dma_beat(llr_dma_beat),
      .sch_dma_epoch(sch_dma_epoch),
      .sch_dma_rec_valid(sch_dma_rec_valid),
      .sch_dma_rec(sch_dma_rec),
      .dma_sch_idle(dma_sch_idle),
      .dma_sch_error(dma_sch_error),
      .dma_sch_error_epoch(dma_sch_error_epoch),
      .reg_dma_lane_reset(reg_dma_lane_reset),
      .reg_dma_ring_base(reg_dma_ring_base),
      .reg_dma_ring_log2_size(reg_dma_ring_log2_size),
      .reg_dma_ring_enable(reg_dma_ring_enable),
      .reg_dma_ring_tail(reg_dma_ring_tail),
      .reg_dma_ring_start(reg_dma_ring_start),
      .reg_dma_ring_weight(reg_dma_ring_weight),
      .dma_reg_head(dma_reg_head),
      .dma_reg_desc(dma_reg_desc),
      .dma_reg_record(dma_reg_record),
      .dma_reg_drop(dma_reg_drop),
      .dma_reg_error(dma_reg_error),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // outputs with no destination
  wire top_unused = ^{reg_cap_lane_reset, psd_spec_valid, psd_spec_bin, psd_spec_power};

endmodule
