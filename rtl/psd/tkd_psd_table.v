module tkd_psd_table (
    clk,
    rst_n,
    pass_start,
    pass_fcode,
    floor_level,
    floor_valid,
    cfg_min_width,
    emit_valid,
    emit_done,
    emit_start,
    emit_end,
    emit_sum_end,
    emit_sum_base,
    emit_top,
    off_level,
    psd_det_pulse,
    psd_det_count,
    psd_det_overflow,
    psd_det_center,
    psd_det_width,
    psd_det_power,
    psd_floor,
    psd_floor_valid
);

  `include "tkd_defs.vh"
  `include "tkd_psd_defs.vh"

  localparam SUM_HI_W = PSD_CSUM_W - PSD_CSUM_LO_W;
  localparam CENTER_BUS_W = TKD_DET_MAX * PSD_DET_CENTER_W;
  localparam WIDTH_BUS_W = TKD_DET_MAX * PSD_DET_WIDTH_W;
  localparam POWER_BUS_W = TKD_DET_MAX * PSD_DET_POWER_W;
  localparam [PSD_DET_CNT_W-1:0] FULL = TKD_DET_MAX;
  localparam STAGES = 6;

  input wire clk;
  input wire rst_n;
  input wire pass_start;
  input wire [PSD_FCODE_W-1:0] pass_fcode;
  input wire [PSD_LOG_W-1:0] floor_level;
  input wire floor_valid;
  input wire [PSD_WIDTH_W-1:0] cfg_min_width;
  input wire emit_valid;
  input wire emit_done;
  input wire [PSD_BIN_W-1:0] emit_start;
  input wire [PSD_BIN_W-1:0] emit_end;
  input wire [PSD_CSUM_W-1:0] emit_sum_end;
  input wire [PSD_CSUM_W-1:0] emit_sum_base;
  input wire [PSD_LOG_W-1:0] emit_top;
  input wire [PSD_LVL_W-1:0] off_level;
  output reg psd_det_pulse;
  output reg [PSD_DET_CNT_W-1:0] psd_det_count;
  output reg psd_det_overflow;
  output reg [CENTER_BUS_W-1:0] psd_det_center;
  output reg [WIDTH_BUS_W-1:0] psd_det_width;
  output reg [POWER_BUS_W-1:0] psd_det_power;
  output reg [PSD_LOG_W-1:0] psd_floor;
  output reg psd_floor_valid;

  // pass settings
  reg table_armed;
  reg [PSD_WIDTH_W-1:0] table_min_width;
  reg [PSD_FCODE_W-1:0] table_fcode;
  reg [PSD_LOG_W-1:0] table_floor;

  // entry pipeline
  reg [STAGES-1:0] entry_valid_pipe;
  reg [STAGES-1:0] entry_done_pipe;
  reg [PSD_DET_CENTER_W-1:0] entry_center_pipe[0:STAGES-1];
  reg [PSD_DET_WIDTH_W-1:0] entry_width_pipe[0:STAGES-1];
  reg [PSD_CSUM_LO_W-1:0] entry_lo_s1;
  reg entry_borrow_s1;
  reg [SUM_HI_W-1:0] entry_end_hi_s1;
  reg [SUM_HI_W-1:0] entry_base_hi_s1;
  reg [PSD_CSUM_W-1:0] entry_sum_s2;
  reg [PSD_LOG_W-1:0] entry_power_s6;
  reg signed [PSD_LVL_W-1:0] entry_height_s1;
  reg [PSD_CUT_W-1:0] entry_cut_s2;
  reg [PSD_DET_WIDTH_W-1:0] entry_narrow_pipe[2:STAGES-1];

  wire [PSD_BIN_W:0] entry_span_s0;
  wire [PSD_CSUM_LO_W:0] entry_lo_diff_s0;
  wire [PSD_LOG_W-1:0] entry_log_s5;
  wire [PSD_LOG_W:0] entry_norm_s5;
  wire entry_keep_s6;
  wire entry_unused;

  // building table
  reg [PSD_DET_CNT_W-1:0] build_count;
  reg build_overflow;
  reg [CENTER_BUS_W-1:0] build_center;
  reg [WIDTH_BUS_W-1:0] build_width;
  reg [POWER_BUS_W-1:0] build_power;
  reg table_publish;

  integer stage;
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_armed <= 1'b0;
      table_min_width <= {PSD_WIDTH_W{1'b0}};
      table_fcode <= {PSD_FCODE_W{1'b0}};
      table_floor <= {PSD_LOG_W{1'b0}};
    end else if (pass_start) begin
      table_armed <= floor_valid;
      table_min_width <= cfg_min_width;
      table_fcode <= pass_fcode;
      table_floor <= floor_level;
    end
  end

  // width, centre and band sum
  assign entry_span_s0 = {1'b0, emit_start} + {1'b0, emit_end};
  assign entry_unused = entry_span_s0[0];
  assign entry_lo_diff_s0 = {1'b0, emit_sum_end[PSD_CSUM_LO_W-1:0]} -
      {1'b0, emit_sum_base[PSD_CSUM_LO_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_pipe <= {STAGES{1'b0}};
      entry_done_pipe  <= {STAGES{1'b0}};
    end else begin
      entry_valid_pipe <= {entry_valid_pipe[STAGES-2:0], emit_valid};
      entry_done_pipe  <= {entry_done_pipe[STAGES-2:0], emit_done};
    end
  end

  always @(posedge clk) begin
    entry_center_pipe[0] <= entry_span_s0[PSD_BIN_W:1] ^ PSD_HALF_BIN;
    entry_width_pipe[0]  <= {1'b0, emit_end} - {1'b0, emit_start} + 1'b1;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      entry_center_pipe[stage] <= entry_center_pipe[stage-1];
      entry_width_pipe[stage]  <= entry_width_pipe[stage-1];
    end
    entry_height_s1 <= $signed({{(PSD_LVL_W - PSD_LOG_W) {1'b0}}, emit_top}) - $signed(off_level);
    entry_cut_s2 <= {{(PSD_CUT_W - 1) {1'b0}}, entry_height_s1 >= PSD_NARROW_STEP1}
        + {{(PSD_CUT_W - 1) {1'b0}}, entry_height_s1 >= PSD_NARROW_STEP2}
        + {{(PSD_CUT_W - 1) {1'b0}}, entry_height_s1 >= PSD_NARROW_STEP3}
        + {{(PSD_CUT_W - 1) {1'b0}}, entry_height_s1 >= PSD_NARROW_STEP4}
        + {{(PSD_CUT_W - 1) {1'b0}}, entry_height_s1 >= PSD_NARROW_STEP5};
    entry_narrow_pipe[2] <= (entry_width_pipe[1] > {{(PSD_DET_WIDTH_W - PSD_CUT_W) {1'b0}}, entry_cut_s2})
        ? entry_width_pipe[1] - {{(PSD_DET_WIDTH_W - PSD_CUT_W) {1'b0}}, entry_cut_s2}
        : {{(PSD_DET_WIDTH_W - 1) {1'b0}}, 1'b1};
    for (stage = 3; stage < STAGES; stage = stage + 1) begin
      entry_narrow_pipe[stage] <= entry_narrow_pipe[stage-1];
    end
    entry_lo_s1 <= entry_lo_diff_s0[PSD_CSUM_LO_W-1:0];
    entry_borrow_s1 <= entry_lo_diff_s0[PSD_CSUM_LO_W];
    entry_end_hi_s1 <= emit_sum_end[PSD_CSUM_W-1:PSD_CSUM_LO_W];
    entry_base_hi_s1 <= emit_sum_base[PSD_CSUM_W-1:PSD_CSUM_LO_W];
    entry_sum_s2 <= {
      entry_end_hi_s1 - entry_base_hi_s1 - {{(SUM_HI_W - 1) {1'b0}}, entry_borrow_s1}, entry_lo_s1
    };
  end

  // band power
  tkd_psd_log2 #(
      .IN_W(PSD_CSUM_W)
  ) u_log2 (
      .clk     (clk),
      .in_value(entry_sum_s2),
      .out_log (entry_log_s5)
  );

  assign entry_norm_s5 = {1'b0, entry_log_s5} - {{(PSD_LOG_W - PSD_FCODE_W - PSD_LOG_FRAC) {1'b0}},
      {1'b0, table_fcode} + 1'b1, {PSD_LOG_FRAC{1'b0}}};

  always @(posedge clk) begin
    entry_power_s6 <= entry_norm_s5[PSD_LOG_W] ? {PSD_LOG_W{1'b0}} : entry_norm_s5[PSD_LOG_W-1:0];
  end

  assign entry_keep_s6 = entry_valid_pipe[STAGES-1] &&
      (entry_width_pipe[STAGES-1] >= table_min_width);

  // fill in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_count <= {PSD_DET_CNT_W{1'b0}};
      build_overflow <= 1'b0;
      build_center <= {CENTER_BUS_W{1'b0}};
      build_width <= {WIDTH_BUS_W{1'b0}};
      build_power <= {POWER_BUS_W{1'b0}};
    end else if (pass_start) begin
      build_count <= {PSD_DET_CNT_W{1'b0}};
      build_overflow <= 1'b0;
      build_center <= {CENTER_BUS_W{1'b0}};
      build_width <= {WIDTH_BUS_W{1'b0}};
      build_power <= {POWER_BUS_W{1'b0}};
    end else if (entry_keep_s6) begin
      if (build_count == FULL) begin
        build_overflow <= 1'b1;
      end else begin
        build_count <= build_count + 1'b1;
        for (slot = 0; slot < TKD_DET_MAX; slot = slot + 1) begin
          if (build_count == slot[PSD_DET_CNT_W-1:0]) begin
            build_center[slot*PSD_DET_CENTER_W+:PSD_DET_CENTER_W] <= entry_center_pipe[STAGES-1];
            build_width[slot*PSD_DET_WIDTH_W+:PSD_DET_WIDTH_W] <= entry_narrow_pipe[STAGES-1];
            build_power[slot*PSD_DET_POWER_W+:PSD_DET_POWER_W] <= entry_power_s6;
          end
        end
      end
    end
  end

  // publish
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_publish <= 1'b0;
      psd_det_pulse <= 1'b0;
      psd_det_count <= {PSD_DET_CNT_W{1'b0}};
      psd_det_overflow <= 1'b0;
      psd_det_center <= {CENTER_BUS_W{1'b0}};
      psd_det_width <= {WIDTH_BUS_W{1'b0}};
      psd_det_power <= {POWER_BUS_W{1'b0}};
      psd_floor <= {PSD_LOG_W{1'b0}};
      psd_floor_valid <= 1'b0;
    end else begin
      table_publish <= entry_done_pipe[STAGES-1] && table_armed;
      psd_det_pulse <= table_publish;
      if (table_publish) begin
        psd_det_count <= build_count;
        psd_det_overflow <= build_overflow;
        psd_det_center <= build_center;
        psd_det_width <= build_width;
        psd_det_power <= build_power;
        psd_floor <= table_floor;
        psd_floor_valid <= 1'b1;
      end
    end
  end

endmodule
