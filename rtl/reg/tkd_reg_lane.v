module tkd_reg_lane (
    clk,
    rst_n,
    lane_wr_apply,
    lane_wr_word,
    lane_wr_data,
    lane_wr_error,
    lane_rd_sample,
    lane_rd_word,
    lane_rd_data,
    lane_others_held,
    lane_held,
    lane_irq,
    lane_reset,
    lane_reset_port_n,
    sch_reg_take,
    sch_reg_status,
    sch_reg_rate,
    sch_reg_offset,
    sch_reg_snr,
    sch_reg_event,
    sch_reg_reset_done,
    cap_reg_overflow,
    cap_reg_release,
    dma_reg_head,
    dma_reg_desc,
    dma_reg_record,
    dma_reg_drop,
    dma_reg_error,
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
    reg_car_r16,
    reg_car_r32,
    reg_llr_gain,
    reg_dma_ring_base,
    reg_dma_ring_log2_size,
    reg_dma_ring_enable,
    reg_dma_ring_tail,
    reg_dma_ring_start,
    reg_dma_ring_weight
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  localparam WORD_W = 6;
  localparam DATA_W = TKD_AXIL_DATA_W;
  localparam RING_UNITS = TKD_CAP_WORDS * TKD_CAP_WORD_SMP / TKD_RING_UNIT;
  localparam EVENT_W = TKD_LREG_EVENT_ENABLE_MASK_W;
  localparam DMA_ADDR_LSB = TKD_LREG_RING_BASE_LO_ADDR_LSB;
  localparam DMA_INDEX_W = TKD_LREG_RING_TAIL_INDEX_W;

  // sch_reg_event bits
  localparam SCH_EVENT_W = 7;
  localparam SCH_EVENT_LOCK = 0;
  localparam SCH_EVENT_RESTART = 1;
  localparam SCH_EVENT_CLASS = 2;
  localparam SCH_EVENT_RECLASS = 3;
  localparam SCH_EVENT_RETRY = 4;
  localparam SCH_EVENT_REFUSAL = 5;
  localparam SCH_EVENT_EXPIRE = 6;

  // bank layout, eleven words as in the shadow page
  localparam BANK_WORDS = 11;
  localparam BANK_W = BANK_WORDS * DATA_W;
  localparam B_MODE = DATA_W * (TKD_LREG_MODE / 4);
  localparam B_CENTRE = DATA_W * (TKD_LREG_CENTRE / 4);
  localparam B_BANDWIDTH = DATA_W * (TKD_LREG_BANDWIDTH / 4);
  localparam B_RING = DATA_W * (TKD_LREG_RING / 4);
  localparam B_WEIGHT = DATA_W * (TKD_LREG_WEIGHT / 4);
  localparam B_BLOCK = DATA_W * (TKD_LREG_BLOCK / 4);
  localparam B_GAIN = DATA_W * (TKD_LREG_GAIN / 4);
  localparam B_LLR_SCALE = DATA_W * (TKD_LREG_LLR_SCALE / 4);
  localparam B_APSK16 = DATA_W * (TKD_LREG_APSK16 / 4);
  localparam B_APSK32_A = DATA_W * (TKD_LREG_APSK32_A / 4);
  localparam B_APSK32_B = DATA_W * (TKD_LREG_APSK32_B / 4);

  localparam B_ENABLE = B_MODE + TKD_LREG_MODE_ENABLE_LSB;
  localparam B_AUTO = B_MODE + TKD_LREG_MODE_AUTO_LSB;
  localparam B_CLEN = B_MODE + TKD_LREG_MODE_CLEN_LSB;
  localparam B_BASE = B_RING + TKD_LREG_RING_BASE_LSB;
  localparam B_QUOTA = B_RING + TKD_LREG_RING_QUOTA_LSB;
  localparam B_WEIGHT_LANE = B_WEIGHT + TKD_LREG_WEIGHT_LANE_LSB;
  localparam B_WEIGHT_DMA = B_WEIGHT + TKD_LREG_WEIGHT_DMA_LSB;
  localparam B_NCODE = B_BLOCK + TKD_LREG_BLOCK_NCODE_LSB;

  localparam BASE_W = TKD_LREG_RING_BASE_W;
  localparam QUOTA_W = TKD_LREG_RING_QUOTA_W;
  localparam CLEN_W = TKD_LREG_MODE_CLEN_W;
  localparam BANDWIDTH_W = TKD_LREG_BANDWIDTH_VALUE_W;
  localparam WEIGHT_W = TKD_LREG_WEIGHT_LANE_W;
  localparam [BANDWIDTH_W-1:0] BANDWIDTH_MAX = 13'd1024;
  localparam [CLEN_W-1:0] CLEN_REFUSED = 2'd3;

  // word indices within the lane page
  localparam [WORD_W-1:0] W_ACTIVE = TKD_LREG_ACTIVE[WORD_W+1:2];
  localparam [WORD_W-1:0] W_CTRL = TKD_LREG_CTRL[WORD_W+1:2];
  localparam [WORD_W-1:0] W_STATUS = TKD_LREG_STATUS[WORD_W+1:2];
  localparam [WORD_W-1:0] W_RATE = TKD_LREG_RATE[WORD_W+1:2];
  localparam [WORD_W-1:0] W_OFFSET = TKD_LREG_OFFSET[WORD_W+1:2];
  localparam [WORD_W-1:0] W_SNR = TKD_LREG_SNR[WORD_W+1:2];
  localparam [WORD_W-1:0] W_EVENT = TKD_LREG_EVENT[WORD_W+1:2];
  localparam [WORD_W-1:0] W_EVENT_ENABLE = TKD_LREG_EVENT_ENABLE[WORD_W+1:2];
  localparam [WORD_W-1:0] W_CNT_OVERFLOW = TKD_LREG_CNT_OVERFLOW[WORD_W+1:2];
  localparam [WORD_W-1:0] W_CNT_DROP = TKD_LREG_CNT_DROP[WORD_W+1:2];
  localparam [WORD_W-1:0] W_CNT_RETRY = TKD_LREG_CNT_RETRY[WORD_W+1:2];
  localparam [WORD_W-1:0] W_CNT_REFUSE = TKD_LREG_CNT_REFUSE[WORD_W+1:2];
  localparam [WORD_W-1:0] W_CNT_ERROR = TKD_LREG_CNT_ERROR[WORD_W+1:2];
  localparam [WORD_W-1:0] W_CNT_EXPIRE = TKD_LREG_CNT_EXPIRE[WORD_W+1:2];
  localparam [WORD_W-1:0] W_RING_BASE_LO = TKD_LREG_RING_BASE_LO[WORD_W+1:2];
  localparam [WORD_W-1:0] W_RING_BASE_HI = TKD_LREG_RING_BASE_HI[WORD_W+1:2];
  localparam [WORD_W-1:0] W_RING_CTRL = TKD_LREG_RING_CTRL[WORD_W+1:2];
  localparam [WORD_W-1:0] W_RING_HEAD = TKD_LREG_RING_HEAD[WORD_W+1:2];
  localparam [WORD_W-1:0] W_RING_TAIL = TKD_LREG_RING_TAIL[WORD_W+1:2];
  localparam [WORD_W-1:0] W_RING_DOORBELL = TKD_LREG_RING_DOORBELL[WORD_W+1:2];

  function [DATA_W-1:0] field_mask;
    input integer lsb;
    input integer width;
    begin
      field_mask = ~({DATA_W{1'b1}} << width) << lsb;
    end
  endfunction

  function [RING_UNITS-1:0] ring_mask;
    input [BASE_W-1:0] base;
    input [QUOTA_W-1:0] quota;
    begin
      ring_mask = ~({RING_UNITS{1'b1}} << quota) << base;
    end
  endfunction

  localparam [DATA_W-1:0] M_MODE = field_mask(
      TKD_LREG_MODE_ENABLE_LSB, TKD_LREG_MODE_ENABLE_W
  ) | field_mask(
      TKD_LREG_MODE_AUTO_LSB, TKD_LREG_MODE_AUTO_W
  ) | field_mask(
      TKD_LREG_MODE_CLEN_LSB, TKD_LREG_MODE_CLEN_W
  );
  localparam [DATA_W-1:0] M_CENTRE = field_mask(TKD_LREG_CENTRE_VALUE_LSB, TKD_LREG_CENTRE_VALUE_W);
  localparam [DATA_W-1:0] M_BANDWIDTH = field_mask(
      TKD_LREG_BANDWIDTH_VALUE_LSB, TKD_LREG_BANDWIDTH_VALUE_W
  );
  localparam [DATA_W-1:0] M_RING = field_mask(
      TKD_LREG_RING_BASE_LSB, TKD_LREG_RING_BASE_W
  ) | field_mask(
      TKD_LREG_RING_QUOTA_LSB, TKD_LREG_RING_QUOTA_W
  );
  localparam [DATA_W-1:0] M_WEIGHT = field_mask(
      TKD_LREG_WEIGHT_LANE_LSB, TKD_LREG_WEIGHT_LANE_W
  ) | field_mask(
      TKD_LREG_WEIGHT_DMA_LSB, TKD_LREG_WEIGHT_DMA_W
  );
  localparam [DATA_W-1:0] M_BLOCK = field_mask(TKD_LREG_BLOCK_NCODE_LSB, TKD_LREG_BLOCK_NCODE_W);
  localparam [DATA_W-1:0] M_GAIN = field_mask(TKD_LREG_GAIN_VALUE_LSB, TKD_LREG_GAIN_VALUE_W);
  localparam [DATA_W-1:0] M_LLR_SCALE = field_mask(
      TKD_LREG_LLR_SCALE_VALUE_LSB, TKD_LREG_LLR_SCALE_VALUE_W
  );
  localparam [DATA_W-1:0] M_APSK16 = field_mask(
      TKD_LREG_APSK16_R1_LSB, TKD_LREG_APSK16_R1_W
  ) | field_mask(
      TKD_LREG_APSK16_R2_LSB, TKD_LREG_APSK16_R2_W
  );
  localparam [DATA_W-1:0] M_APSK32_A = field_mask(
      TKD_LREG_APSK32_A_R1_LSB, TKD_LREG_APSK32_A_R1_W
  ) | field_mask(
      TKD_LREG_APSK32_A_R2_LSB, TKD_LREG_APSK32_A_R2_W
  );
  localparam [DATA_W-1:0] M_APSK32_B = field_mask(TKD_LREG_APSK32_B_R3_LSB, TKD_LREG_APSK32_B_R3_W);
  localparam [BANK_W-1:0] BANK_MASK = {
    M_APSK32_B,
    M_APSK32_A,
    M_APSK16,
    M_LLR_SCALE,
    M_GAIN,
    M_BLOCK,
    M_WEIGHT,
    M_RING,
    M_BANDWIDTH,
    M_CENTRE,
    M_MODE
  };
  localparam [BANK_W-1:0] BANK_RST = BANK_MASK & {
    TKD_LREG_APSK32_B_RST,
    TKD_LREG_APSK32_A_RST,
    TKD_LREG_APSK16_RST,
    TKD_LREG_LLR_SCALE_RST,
    TKD_LREG_GAIN_RST,
    TKD_LREG_BLOCK_RST,
    TKD_LREG_WEIGHT_RST,
    TKD_LREG_RING_RST,
    TKD_LREG_BANDWIDTH_RST,
    TKD_LREG_CENTRE_RST,
    TKD_LREG_MODE_RST
  };

  input wire clk;
  input wire rst_n;
  input wire lane_wr_apply;
  input wire [WORD_W-1:0] lane_wr_word;
  input wire [DATA_W-1:0] lane_wr_data;
  output wire lane_wr_error;
  input wire lane_rd_sample;
  input wire [WORD_W-1:0] lane_rd_word;
  output reg [DATA_W-1:0] lane_rd_data;
  input wire [RING_UNITS-1:0] lane_others_held;
  output wire [RING_UNITS-1:0] lane_held;
  output reg lane_irq;
  output reg lane_reset;
  output reg lane_reset_port_n;
  input wire sch_reg_take;
  input wire [DATA_W-1:0] sch_reg_status;
  input wire [DATA_W-1:0] sch_reg_rate;
  input wire [DATA_W-1:0] sch_reg_offset;
  input wire [TKD_LREG_SNR_VALUE_W-1:0] sch_reg_snr;
  input wire [SCH_EVENT_W-1:0] sch_reg_event;
  input wire sch_reg_reset_done;
  input wire cap_reg_overflow;
  input wire cap_reg_release;
  input wire [DMA_INDEX_W-1:0] dma_reg_head;
  input wire dma_reg_desc;
  input wire dma_reg_record;
  input wire dma_reg_drop;
  input wire dma_reg_error;
  output reg reg_sch_pending;
  output reg reg_sch_retune;
  output wire reg_sch_pend_enable;
  output wire reg_sch_pend_auto;
  output wire [CLEN_W-1:0] reg_sch_pend_clen;
  output wire [TKD_LREG_CENTRE_VALUE_W-1:0] reg_sch_pend_centre;
  output wire [BANDWIDTH_W-1:0] reg_sch_pend_bandwidth;
  output wire [BASE_W-1:0] reg_sch_pend_ring_base;
  output wire [QUOTA_W-1:0] reg_sch_pend_ring_quota;
  output wire [WEIGHT_W-1:0] reg_sch_pend_weight;
  output wire [TKD_LREG_BLOCK_NCODE_W-1:0] reg_sch_pend_ncode;
  output wire [TKD_LREG_GAIN_VALUE_W-1:0] reg_sch_pend_gain;
  output wire [DATA_W-1:0] reg_car_r16;
  output wire [3*TKD_LREG_APSK32_B_R3_W-1:0] reg_car_r32;
  output wire [TKD_LREG_LLR_SCALE_VALUE_W-1:0] reg_llr_gain;
  output wire [TKD_AXI_ADDR_W-1:0] reg_dma_ring_base;
  output reg [TKD_LREG_RING_CTRL_LOG2_SIZE_W-1:0] reg_dma_ring_log2_size;
  output reg reg_dma_ring_enable;
  output reg [DMA_INDEX_W-1:0] reg_dma_ring_tail;
  output reg reg_dma_ring_start;
  output wire [TKD_LREG_WEIGHT_DMA_W-1:0] reg_dma_ring_weight;

  // write decode
  wire reg_wr_ctrl = lane_wr_apply && (lane_wr_word == W_CTRL);
  wire reg_commit_request = reg_wr_ctrl && lane_wr_data[TKD_LREG_CTRL_COMMIT_LSB];
  wire reg_reset_request = reg_wr_ctrl && lane_wr_data[TKD_LREG_CTRL_RESET_LSB];
  wire reg_reset_start = reg_reset_request && !lane_reset;

  // banks
  reg [BANK_W-1:0] reg_shadow;
  reg [BANK_W-1:0] reg_pending;
  reg [BANK_W-1:0] reg_active;
  reg [TKD_REFUSE_W-1:0] reg_refuse;
  reg [RING_UNITS-1:0] reg_shadow_mask;
  reg [RING_UNITS-1:0] reg_release;

  genvar bank_word;

  generate
    for (bank_word = 0; bank_word < BANK_WORDS; bank_word = bank_word + 1) begin : g_shadow
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_shadow[DATA_W*bank_word+:DATA_W] <= BANK_RST[DATA_W*bank_word+:DATA_W];
        end else if (lane_wr_apply && (lane_wr_word == bank_word)) begin
          reg_shadow[DATA_W*bank_word+:DATA_W] <=
              lane_wr_data & BANK_MASK[DATA_W*bank_word+:DATA_W];
        end
      end
    end
  endgenerate

  // commit checks
  wire shadow_enable = reg_shadow[B_ENABLE];
  wire shadow_auto = reg_shadow[B_AUTO];
  wire [CLEN_W-1:0] shadow_clen = reg_shadow[B_CLEN+:CLEN_W];
  wire [BASE_W-1:0] shadow_base = reg_shadow[B_BASE+:BASE_W];
  wire [QUOTA_W-1:0] shadow_quota = reg_shadow[B_QUOTA+:QUOTA_W];
  wire [BANDWIDTH_W-1:0] shadow_bandwidth = reg_shadow[B_BANDWIDTH+:BANDWIDTH_W];
  wire [WEIGHT_W-1:0] shadow_weight_lane = reg_shadow[B_WEIGHT_LANE+:WEIGHT_W];
  wire [WEIGHT_W-1:0] shadow_weight_dma = reg_shadow[B_WEIGHT_DMA+:WEIGHT_W];

  // quota in units is C / 1024 + margin, C = 2048 << CLEN
  wire [QUOTA_W:0] reg_quota_need = ({{(QUOTA_W - 1) {1'b0}}, 2'd2} << shadow_clen) +
      TKD_QUOTA_MARGIN_UNITS[QUOTA_W:0];
  wire [QUOTA_W:0] reg_ring_end = {{(QUOTA_W + 1 - BASE_W) {1'b0}}, shadow_base} +
      {1'b0, shadow_quota};

  wire reg_fail_quota = {1'b0, shadow_quota} < reg_quota_need;
  wire reg_fail_range = (reg_ring_end > RING_UNITS[QUOTA_W:0]) || (shadow_clen == CLEN_REFUSED);
  wire reg_fail_overlap = |(reg_shadow_mask & lane_others_held);
  wire reg_fail_weight = (shadow_weight_lane == {WEIGHT_W{1'b0}}) ||
      (shadow_weight_dma == {WEIGHT_W{1'b0}});
  wire reg_fail_bandwidth = !shadow_auto && ((shadow_bandwidth == {BANDWIDTH_W{1'b0}}) ||
      (shadow_bandwidth > BANDWIDTH_MAX));

  // ring regions, kept in step with the banks
  reg [RING_UNITS-1:0] reg_pending_mask;
  reg [RING_UNITS-1:0] reg_active_mask;

  wire reg_take = sch_reg_take && reg_sch_pending && !reg_reset_request;
  wire [RING_UNITS-1:0] reg_request_mask = shadow_enable ? reg_shadow_mask : {RING_UNITS{1'b0}};
  wire [RING_UNITS-1:0] reg_next_active_mask = reg_take ? reg_pending_mask : reg_active_mask;
  wire reg_take_moves = reg_take && (|reg_active_mask) && (reg_pending_mask != reg_active_mask);
  wire reg_fail_release = (|reg_next_active_mask) && (reg_request_mask != reg_next_active_mask) &&
      ((|reg_release) || reg_take_moves);

  assign lane_held = reg_active_mask | reg_release |
      (reg_sch_pending ? reg_pending_mask : {RING_UNITS{1'b0}});

  reg [TKD_REFUSE_W-1:0] reg_refuse_code;

  always @(*) begin
    reg_refuse_code = TKD_REFUSE_NONE;
    if (lane_reset || reg_reset_request) begin
      reg_refuse_code = TKD_REFUSE_RESET;
    end else if (shadow_enable && reg_fail_quota) begin
      reg_refuse_code = TKD_REFUSE_QUOTA;
    end else if (shadow_enable && reg_fail_range) begin
      reg_refuse_code = TKD_REFUSE_RANGE;
    end else if (shadow_enable && reg_fail_overlap) begin
      reg_refuse_code = TKD_REFUSE_OVERLAP;
    end else if (shadow_enable && reg_fail_weight) begin
      reg_refuse_code = TKD_REFUSE_WEIGHT;
    end else if (shadow_enable && reg_fail_bandwidth) begin
      reg_refuse_code = TKD_REFUSE_BANDWIDTH;
    end else if (reg_fail_release) begin
      reg_refuse_code = TKD_REFUSE_RELEASE;
    end
  end

  wire reg_refused = reg_commit_request && (reg_refuse_code != TKD_REFUSE_NONE);
  wire reg_accepted = reg_commit_request && (reg_refuse_code == TKD_REFUSE_NONE);

  // retuning fields of the new pending bank against the bank in force after this cycle
  wire [BANK_W-1:0] reg_next_active = reg_take ? reg_pending : reg_active;
  wire reg_retune_next =
      (reg_shadow[B_ENABLE] != reg_next_active[B_ENABLE]) ||
      (reg_shadow[B_AUTO] != reg_next_active[B_AUTO]) ||
      (reg_shadow[B_CENTRE+:DATA_W] != reg_next_active[B_CENTRE+:DATA_W]) ||
      (reg_shadow[B_BANDWIDTH+:DATA_W] != reg_next_active[B_BANDWIDTH+:DATA_W]) ||
      (reg_shadow[B_GAIN+:DATA_W] != reg_next_active[B_GAIN+:DATA_W]) ||
      (reg_shadow[B_RING+:DATA_W] != reg_next_active[B_RING+:DATA_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_pending      <= BANK_RST;
      reg_pending_mask <= {RING_UNITS{1'b0}};
      reg_sch_pending  <= 1'b0;
      reg_sch_retune   <= 1'b0;
    end else begin
      if (reg_reset_start) begin
        reg_sch_pending <= 1'b0;
        reg_sch_retune  <= 1'b0;
      end else if (reg_accepted) begin
        reg_pending      <= reg_shadow;
        reg_pending_mask <= reg_request_mask;
        reg_sch_pending  <= 1'b1;
        reg_sch_retune   <= reg_retune_next;
      end else if (reg_take) begin
        reg_sch_pending <= 1'b0;
        reg_sch_retune  <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_active      <= BANK_RST;
      reg_active_mask <= {RING_UNITS{1'b0}};
      reg_refuse      <= TKD_REFUSE_NONE;
    end else begin
      if (sch_reg_reset_done) begin
        reg_active      <= BANK_RST;
        reg_active_mask <= {RING_UNITS{1'b0}};
      end else if (reg_take) begin
        reg_active      <= reg_pending;
        reg_active_mask <= reg_pending_mask;
      end
      if (sch_reg_reset_done) begin
        reg_refuse <= TKD_REFUSE_NONE;
      end else if (reg_refused) begin
        reg_refuse <= reg_refuse_code;
      end
    end
  end

  wire [RING_UNITS-1:0] reg_shadow_ring = ring_mask(shadow_base, shadow_quota);

  // the shadow mask trails the shadow bank by a cycle, and a commit is applied three cycles
  // after the ring write at the earliest
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_release     <= {RING_UNITS{1'b0}};
      reg_shadow_mask <= {RING_UNITS{1'b0}};
    end else begin
      if (sch_reg_reset_done) begin
        reg_release <= {RING_UNITS{1'b0}};
      end else begin
        reg_release <= (cap_reg_release ? {RING_UNITS{1'b0}} : reg_release) |
            (reg_take_moves ? reg_active_mask : {RING_UNITS{1'b0}});
      end
      reg_shadow_mask <= reg_shadow_ring;
    end
  end

  // lane soft reset level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_reset <= 1'b0;
    end else if (reg_reset_request) begin
      lane_reset <= 1'b1;
    end else if (sch_reg_reset_done) begin
      lane_reset <= 1'b0;
    end
  end

  // The copy drives only the tkd_sch and tkd_dma ports, whose budget leaves this unit 0.15 of
  // the period. It is held low-active so that synthesis does not merge it back into lane_reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_reset_port_n <= 1'b1;
    end else if (reg_reset_request) begin
      lane_reset_port_n <= 1'b0;
    end else if (sch_reg_reset_done) begin
      lane_reset_port_n <= 1'b1;
    end
  end

  // events
  reg [EVENT_W-1:0] reg_event;
  reg [EVENT_W-1:0] reg_event_enable;
  reg [EVENT_W-1:0] reg_event_set;

  always @(*) begin
    reg_event_set = {EVENT_W{1'b0}};
    reg_event_set[TKD_LREG_EVENT_LOCK_LSB] = sch_reg_event[SCH_EVENT_LOCK];
    reg_event_set[TKD_LREG_EVENT_RESTART_LSB] = sch_reg_event[SCH_EVENT_RESTART];
    reg_event_set[TKD_LREG_EVENT_CLASS_LSB] = sch_reg_event[SCH_EVENT_CLASS];
    reg_event_set[TKD_LREG_EVENT_REFUSED_LSB] = reg_refused;
    reg_event_set[TKD_LREG_EVENT_OVERFLOW_LSB] = cap_reg_overflow;
    reg_event_set[TKD_LREG_EVENT_ERROR_LSB] = dma_reg_error;
    reg_event_set[TKD_LREG_EVENT_DESC_LSB] = dma_reg_desc;
    reg_event_set[TKD_LREG_EVENT_RECORD_LSB] = dma_reg_record;
    reg_event_set[TKD_LREG_EVENT_DROP_LSB] = dma_reg_drop;
    reg_event_set[TKD_LREG_EVENT_RECLASS_LSB] = sch_reg_event[SCH_EVENT_RECLASS];
    reg_event_set[TKD_LREG_EVENT_EXPIRED_LSB] = sch_reg_event[SCH_EVENT_EXPIRE];
    reg_event_set[TKD_LREG_EVENT_ADMISSION_LSB] = sch_reg_event[SCH_EVENT_REFUSAL];
  end

  wire [EVENT_W-1:0] reg_event_clear = (lane_wr_apply && (lane_wr_word == W_EVENT)) ?
      lane_wr_data[EVENT_W-1:0] : {EVENT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_event        <= {EVENT_W{1'b0}};
      reg_event_enable <= {EVENT_W{1'b0}};
      lane_irq         <= 1'b0;
    end else begin
      if (sch_reg_reset_done) begin
        reg_event <= {EVENT_W{1'b0}};
      end else begin
        reg_event <= (reg_event & ~reg_event_clear) | reg_event_set;
      end
      if (lane_wr_apply && (lane_wr_word == W_EVENT_ENABLE)) begin
        reg_event_enable <= lane_wr_data[EVENT_W-1:0];
      end
      lane_irq <= |(reg_event & reg_event_enable);
    end
  end

  // counters
  wire [DATA_W-1:0] reg_cnt_overflow;
  wire [DATA_W-1:0] reg_cnt_drop;
  wire [DATA_W-1:0] reg_cnt_retry;
  wire [DATA_W-1:0] reg_cnt_refuse;
  wire [DATA_W-1:0] reg_cnt_error;
  wire [DATA_W-1:0] reg_cnt_expire;

  tkd_reg_counter #(
      .WIDTH(DATA_W)
  ) u_cnt_overflow (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sch_reg_reset_done),
      .increment(cap_reg_overflow),
      .value    (reg_cnt_overflow)
  );

  tkd_reg_counter #(
      .WIDTH(DATA_W)
  ) u_cnt_drop (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sch_reg_reset_done),
      .increment(dma_reg_drop),
      .value    (reg_cnt_drop)
  );

  tkd_reg_counter #(
      .WIDTH(DATA_W)
  ) u_cnt_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sch_reg_reset_done),
      .increment(sch_reg_event[SCH_EVENT_RETRY]),
      .value    (reg_cnt_retry)
  );

  tkd_reg_counter #(
      .WIDTH(DATA_W)
  ) u_cnt_refuse (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sch_reg_reset_done),
      .increment(sch_reg_event[SCH_EVENT_REFUSAL]),
      .value    (reg_cnt_refuse)
  );

  tkd_reg_counter #(
      .WIDTH(DATA_W)
  ) u_cnt_error (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sch_reg_reset_done),
      .increment(dma_reg_error),
      .value    (reg_cnt_error)
  );

  tkd_reg_counter #(
      .WIDTH(DATA_W)
  ) u_cnt_expire (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (sch_reg_reset_done),
      .increment(sch_reg_event[SCH_EVENT_EXPIRE]),
      .value    (reg_cnt_expire)
  );

  // descriptor ring registers
  localparam LOG2_W = TKD_LREG_RING_CTRL_LOG2_SIZE_W;
  localparam BASE_LO_W = TKD_LREG_RING_BASE_LO_ADDR_W;
  localparam BASE_HI_W = TKD_LREG_RING_BASE_HI_ADDR_W;
  localparam ADD_W = TKD_LREG_RING_DOORBELL_ADD_W;

  reg [BASE_LO_W-1:0] reg_ring_base_lo;
  reg [BASE_HI_W-1:0] reg_ring_base_hi;

  wire [LOG2_W-1:0] reg_wr_log2 = lane_wr_data[TKD_LREG_RING_CTRL_LOG2_SIZE_LSB+:LOG2_W];
  wire reg_wr_ring_enable = lane_wr_data[TKD_LREG_RING_CTRL_ENABLE_LSB];
  wire reg_ring_locked_write = reg_dma_ring_enable &&
      ((lane_wr_word == W_RING_BASE_LO) || (lane_wr_word == W_RING_BASE_HI) ||
      ((lane_wr_word == W_RING_CTRL) && (reg_wr_log2 != reg_dma_ring_log2_size)));
  wire [DMA_INDEX_W-1:0] reg_ring_index_mask = ~({DMA_INDEX_W{1'b1}} << reg_dma_ring_log2_size);
  wire [DMA_INDEX_W-1:0] reg_tail_sum = reg_dma_ring_tail +
      lane_wr_data[TKD_LREG_RING_DOORBELL_ADD_LSB+:DMA_INDEX_W];

  assign lane_wr_error = lane_wr_apply && reg_ring_locked_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ring_base_lo       <= {BASE_LO_W{1'b0}};
      reg_ring_base_hi       <= {BASE_HI_W{1'b0}};
      reg_dma_ring_log2_size <= {LOG2_W{1'b0}};
      reg_dma_ring_enable    <= 1'b0;
      reg_dma_ring_tail      <= {DMA_INDEX_W{1'b0}};
      reg_dma_ring_start     <= 1'b0;
    end else begin
      reg_dma_ring_start <= 1'b0;
      if (lane_wr_apply && !reg_ring_locked_write) begin
        if (lane_wr_word == W_RING_BASE_LO) begin
          reg_ring_base_lo <= lane_wr_data[DMA_ADDR_LSB+:BASE_LO_W];
        end
        if (lane_wr_word == W_RING_BASE_HI) begin
          reg_ring_base_hi <= lane_wr_data[TKD_LREG_RING_BASE_HI_ADDR_LSB+:BASE_HI_W];
        end
        if (lane_wr_word == W_RING_CTRL) begin
          reg_dma_ring_log2_size <= reg_wr_log2;
          reg_dma_ring_enable    <= reg_wr_ring_enable;
          if (reg_wr_ring_enable && !reg_dma_ring_enable) begin
            reg_dma_ring_tail  <= {DMA_INDEX_W{1'b0}};
            reg_dma_ring_start <= 1'b1;
          end
        end
        if (lane_wr_word == W_RING_TAIL) begin
          reg_dma_ring_tail <= lane_wr_data[TKD_LREG_RING_TAIL_INDEX_LSB+:DMA_INDEX_W];
        end
        if (lane_wr_word == W_RING_DOORBELL) begin
          reg_dma_ring_tail <= reg_tail_sum & reg_ring_index_mask;
        end
      end
    end
  end

  // the doorbell add above bit 11 is a multiple of every ring size
  wire reg_unused_doorbell = lane_wr_data[ADD_W-1];

  // read stage one, word within the lane page
  reg [DATA_W-1:0] reg_rd_value;
  reg [DATA_W-1:0] reg_status_value;
  integer word;

  wire reg_unused_status = ^sch_reg_status[TKD_LREG_STATUS_REFUSE_LSB+:TKD_REFUSE_W];

  always @(*) begin
    reg_status_value = sch_reg_status;
    reg_status_value[TKD_LREG_STATUS_REFUSE_LSB+:TKD_REFUSE_W] = reg_refuse;
  end

  always @(*) begin
    reg_rd_value = {DATA_W{1'b0}};
    for (word = 0; word < BANK_WORDS; word = word + 1) begin
      reg_rd_value = reg_rd_value |
          ({DATA_W{lane_rd_word == word[WORD_W-1:0]}} & reg_shadow[DATA_W*word+:DATA_W]) |
          ({DATA_W{lane_rd_word == W_ACTIVE + word[WORD_W-1:0]}} &
           reg_active[DATA_W*word+:DATA_W]);
    end
    case (lane_rd_word)
      W_CTRL: begin
        reg_rd_value[TKD_LREG_CTRL_COMMIT_LSB] = reg_sch_pending;
        reg_rd_value[TKD_LREG_CTRL_RESET_LSB]  = lane_reset;
      end
      W_STATUS: reg_rd_value = reg_status_value;
      W_RATE: reg_rd_value = sch_reg_rate;
      W_OFFSET: reg_rd_value = sch_reg_offset;
      W_SNR: reg_rd_value[TKD_LREG_SNR_VALUE_LSB+:TKD_LREG_SNR_VALUE_W] = sch_reg_snr;
      W_EVENT: reg_rd_value[EVENT_W-1:0] = reg_event;
      W_EVENT_ENABLE: reg_rd_value[EVENT_W-1:0] = reg_event_enable;
      W_CNT_OVERFLOW: reg_rd_value = reg_cnt_overflow;
      W_CNT_DROP: reg_rd_value = reg_cnt_drop;
      W_CNT_RETRY: reg_rd_value = reg_cnt_retry;
      W_CNT_REFUSE: reg_rd_value = reg_cnt_refuse;
      W_CNT_ERROR: reg_rd_value = reg_cnt_error;
      W_CNT_EXPIRE: reg_rd_value = reg_cnt_expire;
      W_RING_BASE_LO: reg_rd_value[DMA_ADDR_LSB+:BASE_LO_W] = reg_ring_base_lo;
      W_RING_BASE_HI: reg_rd_value[TKD_LREG_RING_BASE_HI_ADDR_LSB+:BASE_HI_W] = reg_ring_base_hi;
      W_RING_CTRL: begin
        reg_rd_value[TKD_LREG_RING_CTRL_LOG2_SIZE_LSB+:LOG2_W] = reg_dma_ring_log2_size;
        reg_rd_value[TKD_LREG_RING_CTRL_ENABLE_LSB] = reg_dma_ring_enable;
      end
      W_RING_HEAD: reg_rd_value[TKD_LREG_RING_HEAD_INDEX_LSB+:DMA_INDEX_W] = dma_reg_head;
      W_RING_TAIL: reg_rd_value[TKD_LREG_RING_TAIL_INDEX_LSB+:DMA_INDEX_W] = reg_dma_ring_tail;
      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (lane_rd_sample) begin
      lane_rd_data <= reg_rd_value;
    end
  end

  // outputs from the pending and active banks
  assign reg_sch_pend_enable = reg_pending[B_ENABLE];
  assign reg_sch_pend_auto = reg_pending[B_AUTO];
  assign reg_sch_pend_clen = reg_pending[B_CLEN+:CLEN_W];
  assign reg_sch_pend_centre = reg_pending[B_CENTRE+:TKD_LREG_CENTRE_VALUE_W];
  assign reg_sch_pend_bandwidth = reg_pending[B_BANDWIDTH+:BANDWIDTH_W];
  assign reg_sch_pend_ring_base = reg_pending[B_BASE+:BASE_W];
  assign reg_sch_pend_ring_quota = reg_pending[B_QUOTA+:QUOTA_W];
  assign reg_sch_pend_weight = reg_pending[B_WEIGHT_LANE+:WEIGHT_W];
  assign reg_sch_pend_ncode = reg_pending[B_NCODE+:TKD_LREG_BLOCK_NCODE_W];
  assign reg_sch_pend_gain = reg_pending[B_GAIN+:TKD_LREG_GAIN_VALUE_W];

  assign reg_car_r16 = reg_active[B_APSK16+:DATA_W];
  assign reg_car_r32 = {
    reg_active[B_APSK32_B+TKD_LREG_APSK32_B_R3_LSB+:TKD_LREG_APSK32_B_R3_W],
    reg_active[B_APSK32_A+:DATA_W]
  };
  assign reg_llr_gain = reg_active[B_LLR_SCALE+:TKD_LREG_LLR_SCALE_VALUE_W];
  assign reg_dma_ring_weight = reg_active[B_WEIGHT_DMA+:TKD_LREG_WEIGHT_DMA_W];
  assign reg_dma_ring_base = {reg_ring_base_hi, reg_ring_base_lo, {DMA_ADDR_LSB{1'b0}}};

endmodule
