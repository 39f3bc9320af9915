module tkd_reg (
    clk,
    rst_n,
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
    reg_psd_enable,
    reg_psd_fcode,
    reg_psd_on_th,
    reg_psd_off_th,
    reg_psd_dip,
    reg_psd_min_width,
    psd_det_pulse,
    psd_det_count,
    psd_det_overflow,
    psd_det_center,
    psd_det_width,
    psd_det_power,
    psd_floor,
    psd_floor_valid,
    reg_cyc_rate_th,
    reg_cyc_hint_th,
    reg_car_cma_shift,
    reg_car_lms_shift,
    reg_car_kpc,
    reg_car_kic,
    reg_car_r16,
    reg_car_r32,
    reg_llr_gain,
    reg_llr_err_th,
    reg_llr_snr_low,
    reg_llr_k16,
    reg_llr_k32,
    cum_reg_node_addr,
    reg_cum_node,
    reg_ddc_lane_reset,
    reg_cap_lane_reset,
    reg_sch_lane_reset,
    reg_dma_lane_reset,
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
    sch_reg_take,
    sch_reg_status,
    sch_reg_rate,
    sch_reg_offset,
    sch_reg_snr,
    sch_reg_event,
    sch_reg_claim,
    sch_reg_reset_done,
    sch_reg_tree_busy,
    ddc_sch_adc_count,
    cap_reg_overflow,
    cap_reg_release,
    reg_dma_ring_base,
    reg_dma_ring_log2_size,
    reg_dma_ring_enable,
    reg_dma_ring_tail,
    reg_dma_ring_start,
    reg_dma_ring_weight,
    dma_reg_head,
    dma_reg_desc,
    dma_reg_record,
    dma_reg_drop,
    dma_reg_error
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  parameter LANES = TKD_LANES;
  localparam DATA_W = TKD_AXIL_DATA_W;
  localparam ADDR_W = TKD_AXIL_ADDR_W;
  localparam PROT_W = 3;
  localparam STRB_W = DATA_W / 8;
  localparam RESP_W = 2;
  localparam WORD_W = 6;
  localparam WORD_LSB = 2;
  localparam BLOCK_W = 4;
  localparam BLOCK_LSB = WORD_LSB + WORD_W;
  localparam PAGE_LSB = TKD_REG_PAGE_LSB;
  localparam PAGE_W = TKD_REG_PAGE_W;
  localparam RING_UNITS = TKD_CAP_WORDS * TKD_CAP_WORD_SMP / TKD_RING_UNIT;
  localparam SCH_EVENT_W = 7;
  localparam CLAIM_W = 1 + TKD_REG_DET_FLAGS_LANE_W;
  localparam NODE_ADDR_W = 6;
  localparam DMA_INDEX_W = TKD_LREG_RING_TAIL_INDEX_W;
  localparam CLEN_W = TKD_LREG_MODE_CLEN_W;
  localparam CENTRE_W = TKD_LREG_CENTRE_VALUE_W;
  localparam BANDWIDTH_W = TKD_LREG_BANDWIDTH_VALUE_W;
  localparam BASE_W = TKD_LREG_RING_BASE_W;
  localparam QUOTA_W = TKD_LREG_RING_QUOTA_W;
  localparam WEIGHT_W = TKD_LREG_WEIGHT_LANE_W;
  localparam NCODE_W = TKD_LREG_BLOCK_NCODE_W;
  localparam GAIN_W = TKD_LREG_GAIN_VALUE_W;
  localparam SCALE_W = TKD_LREG_LLR_SCALE_VALUE_W;
  localparam LOG2_W = TKD_LREG_RING_CTRL_LOG2_SIZE_W;
  localparam DMA_WEIGHT_W = TKD_LREG_WEIGHT_DMA_W;
  localparam SNR_W = TKD_LREG_SNR_VALUE_W;
  localparam R16_W = 2 * TKD_LREG_APSK16_R1_W;
  localparam R32_W = 3 * TKD_LREG_APSK32_A_R1_W;

  // 256-byte blocks inside a page
  localparam [BLOCK_W-1:0] BLOCK_REGS = TKD_REG_ID[BLOCK_LSB+BLOCK_W-1:BLOCK_LSB];
  localparam [BLOCK_W-1:0] BLOCK_TREE = TKD_REG_TREE_BASE[BLOCK_LSB+BLOCK_W-1:BLOCK_LSB];
  localparam [BLOCK_W-1:0] BLOCK_DET = TKD_REG_DET_BASE[BLOCK_LSB+BLOCK_W-1:BLOCK_LSB];

  // stage two sources
  localparam SOURCE_W = 2;
  localparam [SOURCE_W-1:0] SOURCE_GLOBAL = 2'd0;
  localparam [SOURCE_W-1:0] SOURCE_TREE = 2'd1;
  localparam [SOURCE_W-1:0] SOURCE_DET = 2'd2;
  localparam [SOURCE_W-1:0] SOURCE_LANE = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [ADDR_W-1:0] s_axil_awaddr;
  input wire [PROT_W-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [ADDR_W-1:0] s_axil_araddr;
  input wire [PROT_W-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [DATA_W-1:0] s_axil_rdata;
  output wire [RESP_W-1:0] s_axil_rresp;
  output wire irq;
  output wire reg_psd_enable;
  output wire [TKD_REG_PSD_CTRL_FCODE_W-1:0] reg_psd_fcode;
  output wire [TKD_REG_PSD_THRESHOLD_ON_W-1:0] reg_psd_on_th;
  output wire [TKD_REG_PSD_THRESHOLD_OFF_W-1:0] reg_psd_off_th;
  output wire [TKD_REG_PSD_SHAPE_DIP_W-1:0] reg_psd_dip;
  output wire [TKD_REG_PSD_SHAPE_MIN_WIDTH_W-1:0] reg_psd_min_width;
  input wire psd_det_pulse;
  input wire [TKD_REG_DET_STATUS_COUNT_W-1:0] psd_det_count;
  input wire psd_det_overflow;
  input wire [TKD_DET_MAX*TKD_REG_DET_CENTRE_VALUE_W-1:0] psd_det_center;
  input wire [TKD_DET_MAX*TKD_REG_DET_BANDWIDTH_VALUE_W-1:0] psd_det_width;
  input wire [TKD_DET_MAX*TKD_REG_DET_POWER_VALUE_W-1:0] psd_det_power;
  input wire [TKD_REG_PSD_FLOOR_VALUE_W-1:0] psd_floor;
  input wire psd_floor_valid;
  output wire [TKD_REG_CYC_THRESHOLD_RATE_W-1:0] reg_cyc_rate_th;
  output wire [TKD_REG_CYC_THRESHOLD_HINT_W-1:0] reg_cyc_hint_th;
  output wire [TKD_REG_CAR_STEP_CMA_SHIFT_W-1:0] reg_car_cma_shift;
  output wire [TKD_REG_CAR_STEP_LMS_SHIFT_W-1:0] reg_car_lms_shift;
  output wire [TKD_REG_CAR_LOOP_KPC_W-1:0] reg_car_kpc;
  output wire [TKD_REG_CAR_LOOP_KIC_W-1:0] reg_car_kic;
  output wire [LANES*R16_W-1:0] reg_car_r16;
  output wire [LANES*R32_W-1:0] reg_car_r32;
  output wire [LANES*SCALE_W-1:0] reg_llr_gain;
  output wire [TKD_REG_LLR_MONITOR_ERR_TH_W-1:0] reg_llr_err_th;
  output wire [TKD_REG_LLR_MONITOR_SNR_LOW_W-1:0] reg_llr_snr_low;
  output wire [TKD_REG_LLR_KAPPA_K16_W-1:0] reg_llr_k16;
  output wire [TKD_REG_LLR_KAPPA_K32_W-1:0] reg_llr_k32;
  input wire [NODE_ADDR_W-1:0] cum_reg_node_addr;
  output wire [DATA_W-1:0] reg_cum_node;
  output wire [LANES-1:0] reg_ddc_lane_reset;
  output wire [LANES-1:0] reg_cap_lane_reset;
  output wire [LANES-1:0] reg_sch_lane_reset;
  output wire [LANES-1:0] reg_dma_lane_reset;
  output wire [LANES-1:0] reg_sch_pending;
  output wire [LANES-1:0] reg_sch_retune;
  output wire [LANES-1:0] reg_sch_pend_enable;
  output wire [LANES-1:0] reg_sch_pend_auto;
  output wire [LANES*CLEN_W-1:0] reg_sch_pend_clen;
  output wire [LANES*CENTRE_W-1:0] reg_sch_pend_centre;
  output wire [LANES*BANDWIDTH_W-1:0] reg_sch_pend_bandwidth;
  output wire [LANES*BASE_W-1:0] reg_sch_pend_ring_base;
  output wire [LANES*QUOTA_W-1:0] reg_sch_pend_ring_quota;
  output wire [LANES*WEIGHT_W-1:0] reg_sch_pend_weight;
  output wire [LANES*NCODE_W-1:0] reg_sch_pend_ncode;
  output wire [LANES*GAIN_W-1:0] reg_sch_pend_gain;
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
  input wire [LANES-1:0] sch_reg_take;
  input wire [LANES*DATA_W-1:0] sch_reg_status;
  input wire [LANES*DATA_W-1:0] sch_reg_rate;
  input wire [LANES*DATA_W-1:0] sch_reg_offset;
  input wire [LANES*SNR_W-1:0] sch_reg_snr;
  input wire [LANES*SCH_EVENT_W-1:0] sch_reg_event;
  input wire [TKD_DET_MAX*CLAIM_W-1:0] sch_reg_claim;
  input wire [LANES-1:0] sch_reg_reset_done;
  input wire [TKD_REG_TREE_BANKS-1:0] sch_reg_tree_busy;
  input wire [TKD_TS_W-1:0] ddc_sch_adc_count;
  input wire [LANES-1:0] cap_reg_overflow;
  input wire [LANES-1:0] cap_reg_release;
  output wire [LANES*TKD_AXI_ADDR_W-1:0] reg_dma_ring_base;
  output wire [LANES*LOG2_W-1:0] reg_dma_ring_log2_size;
  output wire [LANES-1:0] reg_dma_ring_enable;
  output wire [LANES*DMA_INDEX_W-1:0] reg_dma_ring_tail;
  output wire [LANES-1:0] reg_dma_ring_start;
  output wire [LANES*DMA_WEIGHT_W-1:0] reg_dma_ring_weight;
  input wire [LANES*DMA_INDEX_W-1:0] dma_reg_head;
  input wire [LANES-1:0] dma_reg_desc;
  input wire [LANES-1:0] dma_reg_record;
  input wire [LANES-1:0] dma_reg_drop;
  input wire [LANES-1:0] dma_reg_error;

  // address map
  function address_mapped;
    input [ADDR_W-1:WORD_LSB] address;
    reg [PAGE_W-1:0] page;
    reg [BLOCK_W-1:0] block;
    reg [7:0] offset;
    begin
      page = address[PAGE_LSB+:PAGE_W];
      block = address[BLOCK_LSB+:BLOCK_W];
      offset = {address[BLOCK_LSB-1:WORD_LSB], 2'b00};
      address_mapped = 1'b0;
      if (page == {PAGE_W{1'b0}}) begin
        if ((block == BLOCK_TREE) || (block == BLOCK_DET)) begin
          address_mapped = 1'b1;
        end else if (block == BLOCK_REGS) begin
          case ({
            8'h00, offset
          })
            TKD_REG_ID, TKD_REG_VERSION, TKD_REG_CONFIG, TKD_REG_TIME_LO, TKD_REG_TIME_HI,
            TKD_REG_INT_STATUS, TKD_REG_INT_ENABLE, TKD_REG_PSD_CTRL, TKD_REG_PSD_THRESHOLD,
            TKD_REG_PSD_SHAPE, TKD_REG_PSD_FLOOR, TKD_REG_DET_STATUS, TKD_REG_SCH_CYC_QUANTUM,
            TKD_REG_SCH_CUM_QUANTUM, TKD_REG_SCH_CYC_BUDGET, TKD_REG_SCH_CUM_BUDGET,
            TKD_REG_SCH_BACKOFF, TKD_REG_SCH_ANCHOR, TKD_REG_SCH_RETRY, TKD_REG_SCH_HANDOVER,
            TKD_REG_SCH_MAX_BURST, TKD_REG_SCH_SETTLE, TKD_REG_CYC_THRESHOLD, TKD_REG_CAR_LOOP,
            TKD_REG_CAR_STEP, TKD_REG_LLR_MONITOR, TKD_REG_LLR_KAPPA, TKD_REG_TREE_CTRL:
            address_mapped = 1'b1;
            default: ;
          endcase
        end
      end else if ((page <= LANES) && (block == BLOCK_REGS)) begin
        if (({8'h00, offset} <= TKD_LREG_APSK32_B) ||
            (({8'h00, offset} >= TKD_LREG_ACTIVE) &&
             ({8'h00, offset} <= TKD_LREG_ACTIVE + TKD_LREG_APSK32_B)) ||
            (({8'h00, offset} >= TKD_LREG_CTRL) &&
             ({8'h00, offset} <= TKD_LREG_EVENT_ENABLE)) ||
            (({8'h00, offset} >= TKD_LREG_CNT_OVERFLOW) &&
             ({8'h00, offset} <= TKD_LREG_CNT_EXPIRE)) ||
            (({8'h00, offset} >= TKD_LREG_RING_BASE_LO) &&
             ({8'h00, offset} <= TKD_LREG_RING_DOORBELL))) begin
          address_mapped = 1'b1;
        end
      end
    end
  endfunction

  // bus front end
  wire reg_wr_apply;
  wire [ADDR_W-1:0] reg_wr_addr;
  wire [DATA_W-1:0] reg_wr_data;
  wire reg_wr_strobe_ok;
  wire reg_wr_error;
  wire reg_rd_sample;
  wire [ADDR_W-1:0] reg_rd_addr;
  wire [DATA_W-1:0] reg_rd_data;
  wire reg_rd_error;

  tkd_reg_axil u_axil (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .reg_wr_apply    (reg_wr_apply),
      .reg_wr_addr     (reg_wr_addr),
      .reg_wr_data     (reg_wr_data),
      .reg_wr_strobe_ok(reg_wr_strobe_ok),
      .reg_wr_error    (reg_wr_error),
      .reg_rd_sample   (reg_rd_sample),
      .reg_rd_addr     (reg_rd_addr),
      .reg_rd_data     (reg_rd_data),
      .reg_rd_error    (reg_rd_error)
  );

  // protection and byte address bits carry nothing here
  wire reg_unused_address = ^{s_axil_awprot, s_axil_arprot, reg_wr_addr[1:0], reg_rd_addr[1:0]};

  // write decode
  wire [PAGE_W-1:0] reg_wr_page = reg_wr_addr[PAGE_LSB+:PAGE_W];
  wire [BLOCK_W-1:0] reg_wr_block = reg_wr_addr[BLOCK_LSB+:BLOCK_W];
  wire [WORD_W-1:0] reg_wr_word = reg_wr_addr[WORD_LSB+:WORD_W];
  wire reg_wr_enable = reg_wr_apply && reg_wr_strobe_ok;
  wire reg_wr_global = reg_wr_enable && (reg_wr_page == {PAGE_W{1'b0}}) &&
      (reg_wr_block == BLOCK_REGS);
  wire reg_wr_tree = reg_wr_enable && (reg_wr_page == {PAGE_W{1'b0}}) &&
      (reg_wr_block == BLOCK_TREE);
  wire reg_tree_error;
  wire [LANES-1:0] reg_lane_error;

  assign reg_wr_error = !reg_wr_strobe_ok || !address_mapped(
      reg_wr_addr[ADDR_W-1:WORD_LSB]
  ) || reg_tree_error || (|reg_lane_error);

  // read stage one, source select beside the word muxes
  wire [PAGE_W-1:0] reg_rd_page = reg_rd_addr[PAGE_LSB+:PAGE_W];
  wire [BLOCK_W-1:0] reg_rd_block = reg_rd_addr[BLOCK_LSB+:BLOCK_W];
  wire [WORD_W-1:0] reg_rd_word = reg_rd_addr[WORD_LSB+:WORD_W];
  wire reg_rd_global = reg_rd_sample && (reg_rd_page == {PAGE_W{1'b0}}) &&
      (reg_rd_block == BLOCK_REGS);

  wire reg_rd_mapped = address_mapped(reg_rd_addr[ADDR_W-1:WORD_LSB]);

  reg [SOURCE_W-1:0] reg_rd_source_s1;
  reg [PAGE_W-1:0] reg_rd_page_s1;
  reg reg_rd_mapped_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rd_source_s1 <= SOURCE_GLOBAL;
      reg_rd_page_s1   <= {PAGE_W{1'b0}};
      reg_rd_mapped_s1 <= 1'b0;
    end else if (reg_rd_sample) begin
      reg_rd_page_s1   <= reg_rd_page;
      reg_rd_mapped_s1 <= reg_rd_mapped;
      if (reg_rd_page != {PAGE_W{1'b0}}) begin
        reg_rd_source_s1 <= SOURCE_LANE;
      end else if (reg_rd_block == BLOCK_TREE) begin
        reg_rd_source_s1 <= SOURCE_TREE;
      end else if (reg_rd_block == BLOCK_DET) begin
        reg_rd_source_s1 <= SOURCE_DET;
      end else begin
        reg_rd_source_s1 <= SOURCE_GLOBAL;
      end
    end
  end

  // global registers, detection table, interrupt
  wire [DATA_W-1:0] glb_rd_data;
  wire [DATA_W-1:0] det_rd_data;
  wire [TKD_REG_TREE_BANKS-1:0] reg_tree_busy;
  wire [LANES-1:0] reg_lane_irq;

  tkd_reg_global #(
      .LANES(LANES)
  ) u_global (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .glb_wr_apply              (reg_wr_global),
      .glb_wr_word               (reg_wr_word),
      .glb_wr_data               (reg_wr_data),
      .glb_rd_sample             (reg_rd_sample),
      .glb_rd_page               (reg_rd_global),
      .glb_rd_word               (reg_rd_word),
      .glb_rd_data               (glb_rd_data),
      .det_rd_data               (det_rd_data),
      .tree_busy                 (reg_tree_busy),
      .lane_irq                  (reg_lane_irq),
      .irq                       (irq),
      .psd_det_pulse             (psd_det_pulse),
      .psd_det_count             (psd_det_count),
      .psd_det_overflow          (psd_det_overflow),
      .psd_det_center            (psd_det_center),
      .psd_det_width             (psd_det_width),
      .psd_det_power             (psd_det_power),
      .psd_floor                 (psd_floor),
      .psd_floor_valid           (psd_floor_valid),
      .sch_reg_claim             (sch_reg_claim),
      .sch_reg_tree_busy         (sch_reg_tree_busy),
      .ddc_sch_adc_count         (ddc_sch_adc_count),
      .reg_psd_enable            (reg_psd_enable),
      .reg_psd_fcode             (reg_psd_fcode),
      .reg_psd_on_th             (reg_psd_on_th),
      .reg_psd_off_th            (reg_psd_off_th),
      .reg_psd_dip               (reg_psd_dip),
      .reg_psd_min_width         (reg_psd_min_width),
      .reg_cyc_rate_th           (reg_cyc_rate_th),
      .reg_cyc_hint_th           (reg_cyc_hint_th),
      .reg_car_cma_shift         (reg_car_cma_shift),
      .reg_car_lms_shift         (reg_car_lms_shift),
      .reg_car_kpc               (reg_car_kpc),
      .reg_car_kic               (reg_car_kic),
      .reg_llr_err_th            (reg_llr_err_th),
      .reg_llr_snr_low           (reg_llr_snr_low),
      .reg_llr_k16               (reg_llr_k16),
      .reg_llr_k32               (reg_llr_k32),
      .reg_sch_cfg_cyc_quantum   (reg_sch_cfg_cyc_quantum),
      .reg_sch_cfg_cum_quantum   (reg_sch_cfg_cum_quantum),
      .reg_sch_cfg_cyc_budget    (reg_sch_cfg_cyc_budget),
      .reg_sch_cfg_cum_budget    (reg_sch_cfg_cum_budget),
      .reg_sch_cfg_backoff_base  (reg_sch_cfg_backoff_base),
      .reg_sch_cfg_backoff_cap   (reg_sch_cfg_backoff_cap),
      .reg_sch_cfg_anchor_spacing(reg_sch_cfg_anchor_spacing),
      .reg_sch_cfg_retry_period  (reg_sch_cfg_retry_period),
      .reg_sch_cfg_handover      (reg_sch_cfg_handover),
      .reg_sch_cfg_max_burst     (reg_sch_cfg_max_burst),
      .reg_sch_cfg_settle        (reg_sch_cfg_settle),
      .reg_sch_cfg_tree_select   (reg_sch_cfg_tree_select)
  );

  // decision tree
  wire [DATA_W-1:0] tree_rd_data;

  tkd_reg_tree u_tree (
      .clk              (clk),
      .rst_n            (rst_n),
      .tree_wr_apply    (reg_wr_tree),
      .tree_wr_index    (reg_wr_word),
      .tree_wr_data     (reg_wr_data),
      .tree_wr_error    (reg_tree_error),
      .tree_busy        (reg_tree_busy),
      .tree_rd_sample   (reg_rd_sample),
      .tree_rd_index    (reg_rd_word),
      .tree_rd_data     (tree_rd_data),
      .cum_reg_node_addr(cum_reg_node_addr),
      .reg_cum_node     (reg_cum_node)
  );

  // lanes
  wire [LANES*DATA_W-1:0] lane_rd_data;
  wire [LANES*RING_UNITS-1:0] lane_held;
  wire [LANES-1:0] lane_reset;
  wire [LANES-1:0] lane_reset_port_n;
  reg [LANES*RING_UNITS-1:0] lane_others_held;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire lane_wr_apply = reg_wr_enable && (reg_wr_page == lane + 1) &&
          (reg_wr_block == BLOCK_REGS);

      tkd_reg_lane u_lane (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .lane_wr_apply          (lane_wr_apply),
          .lane_wr_word           (reg_wr_word),
          .lane_wr_data           (reg_wr_data),
          .lane_wr_error          (reg_lane_error[lane]),
          .lane_rd_sample         (reg_rd_sample),
          .lane_rd_word           (reg_rd_word),
          .lane_rd_data           (lane_rd_data[DATA_W*lane+:DATA_W]),
          .lane_others_held       (lane_others_held[RING_UNITS*lane+:RING_UNITS]),
          .lane_held              (lane_held[RING_UNITS*lane+:RING_UNITS]),
          .lane_irq               (reg_lane_irq[lane]),
          .lane_reset             (lane_reset[lane]),
          .lane_reset_port_n      (lane_reset_port_n[lane]),
          .sch_reg_take           (sch_reg_take[lane]),
          .sch_reg_status         (sch_reg_status[DATA_W*lane+:DATA_W]),
          .sch_reg_rate           (sch_reg_rate[DATA_W*lane+:DATA_W]),
          .sch_reg_offset         (sch_reg_offset[DATA_W*lane+:DATA_W]),
          .sch_reg_snr            (sch_reg_snr[SNR_W*lane+:SNR_W]),
          .sch_reg_event          (sch_reg_event[SCH_EVENT_W*lane+:SCH_EVENT_W]),
          .sch_reg_reset_done     (sch_reg_reset_done[lane]),
          .cap_reg_overflow       (cap_reg_overflow[lane]),
          .cap_reg_release        (cap_reg_release[lane]),
          .dma_reg_head           (dma_reg_head[DMA_INDEX_W*lane+:DMA_INDEX_W]),
          .dma_reg_desc           (dma_reg_desc[lane]),
          .dma_reg_record         (dma_reg_record[lane]),
          .dma_reg_drop           (dma_reg_drop[lane]),
          .dma_reg_error          (dma_reg_error[lane]),
          .reg_sch_pending        (reg_sch_pending[lane]),
          .reg_sch_retune         (reg_sch_retune[lane]),
          .reg_sch_pend_enable    (reg_sch_pend_enable[lane]),
          .reg_sch_pend_auto      (reg_sch_pend_auto[lane]),
          .reg_sch_pend_clen      (reg_sch_pend_clen[CLEN_W*lane+:CLEN_W]),
          .reg_sch_pend_centre    (reg_sch_pend_centre[CENTRE_W*lane+:CENTRE_W]),
          .reg_sch_pend_bandwidth (reg_sch_pend_bandwidth[BANDWIDTH_W*lane+:BANDWIDTH_W]),
          .reg_sch_pend_ring_base (reg_sch_pend_ring_base[BASE_W*lane+:BASE_W]),
          .reg_sch_pend_ring_quota(reg_sch_pend_ring_quota[QUOTA_W*lane+:QUOTA_W]),
          .reg_sch_pend_weight    (reg_sch_pend_weight[WEIGHT_W*lane+:WEIGHT_W]),
          .reg_sch_pend_ncode     (reg_sch_pend_ncode[NCODE_W*lane+:NCODE_W]),
          .reg_sch_pend_gain      (reg_sch_pend_gain[GAIN_W*lane+:GAIN_W]),
          .reg_car_r16            (reg_car_r16[R16_W*lane+:R16_W]),
          .reg_car_r32            (reg_car_r32[R32_W*lane+:R32_W]),
          .reg_llr_gain           (reg_llr_gain[SCALE_W*lane+:SCALE_W]),
          .reg_dma_ring_base      (reg_dma_ring_base[TKD_AXI_ADDR_W*lane+:TKD_AXI_ADDR_W]),
          .reg_dma_ring_log2_size (reg_dma_ring_log2_size[LOG2_W*lane+:LOG2_W]),
          .reg_dma_ring_enable    (reg_dma_ring_enable[lane]),
          .reg_dma_ring_tail      (reg_dma_ring_tail[DMA_INDEX_W*lane+:DMA_INDEX_W]),
          .reg_dma_ring_start     (reg_dma_ring_start[lane]),
          .reg_dma_ring_weight    (reg_dma_ring_weight[DMA_WEIGHT_W*lane+:DMA_WEIGHT_W])
      );
    end
  endgenerate

  assign reg_ddc_lane_reset = lane_reset;
  assign reg_cap_lane_reset = lane_reset;
  assign reg_sch_lane_reset = ~lane_reset_port_n;
  assign reg_dma_lane_reset = ~lane_reset_port_n;

  // ring regions held by the other lanes
  integer self;
  integer other;

  always @(*) begin
    lane_others_held = {(LANES * RING_UNITS) {1'b0}};
    for (self = 0; self < LANES; self = self + 1) begin
      for (other = 0; other < LANES; other = other + 1) begin
        if (other != self) begin
          lane_others_held[RING_UNITS*self+:RING_UNITS] =
              lane_others_held[RING_UNITS*self+:RING_UNITS] |
              lane_held[RING_UNITS*other+:RING_UNITS];
        end
      end
    end
  end

  // read stage two
  reg [DATA_W-1:0] reg_rd_value;
  integer index;

  always @(*) begin
    reg_rd_value = {DATA_W{1'b0}};
    case (reg_rd_source_s1)
      SOURCE_GLOBAL: reg_rd_value = glb_rd_data;
      SOURCE_TREE: reg_rd_value = tree_rd_data;
      SOURCE_DET: reg_rd_value = det_rd_data;
      default: begin
        for (index = 0; index < LANES; index = index + 1) begin
          reg_rd_value = reg_rd_value |
              ({DATA_W{reg_rd_page_s1 == index[PAGE_W-1:0] + 1'b1}} &
               lane_rd_data[DATA_W*index+:DATA_W]);
        end
      end
    endcase
  end

  assign reg_rd_data  = reg_rd_mapped_s1 ? reg_rd_value : {DATA_W{1'b0}};
  assign reg_rd_error = !reg_rd_mapped_s1;

endmodule
