module tkd_psd_floor (
    clk,
    rst_n,
    step_valid,
    step_index,
    step_power,
    floor_clear,
    pass_start,
    floor_level,
    floor_valid
);

  `include "tkd_psd_defs.vh"

  localparam DIFF_W = PSD_FLOOR_X_W + 1;
  localparam [PSD_HIST_IDX_W-1:0] LAST_HIST = {PSD_HIST_IDX_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire step_valid;
  input wire [PSD_BIN_W-1:0] step_index;
  input wire [PSD_LOG_W-1:0] step_power;
  input wire floor_clear;
  input wire pass_start;
  output wire [PSD_LOG_W-1:0] floor_level;
  output reg floor_valid;

  reg [PSD_HIST_CNT_W-1:0] hist_count[0:PSD_HIST_BINS-1];

  reg scan_active;
  reg [PSD_HIST_IDX_W-1:0] scan_index;
  reg [PSD_HIST_CNT_W-1:0] scan_total;
  reg scan_found;
  reg [PSD_LOG_W-1:0] scan_estimate;
  reg scan_cancel;
  reg scan_done;

  reg [PSD_FLOOR_X_W-1:0] floor_state;
  reg signed [DIFF_W-1:0] floor_diff;
  reg floor_load;
  reg floor_smooth;

  wire [PSD_HIST_IDX_W-1:0] hist_index;
  wire hist_hit;
  wire [PSD_HIST_CNT_W-1:0] scan_total_next;
  wire [PSD_FLOOR_X_W-1:0] scan_target;
  wire [PSD_FLOOR_X_W-1:0] floor_step;
  wire floor_unused;

  integer bin;

  assign hist_index = step_power[PSD_HIST_SHIFT+:PSD_HIST_IDX_W];
  assign hist_hit = step_valid;
  assign floor_unused = ^{step_power[PSD_LOG_W-1], step_power[PSD_HIST_SHIFT-1:0]};

  // histogram, shifted down one bin a cycle while scanned so that it empties
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bin = 0; bin < PSD_HIST_BINS; bin = bin + 1) begin
        hist_count[bin] <= {PSD_HIST_CNT_W{1'b0}};
      end
    end else if (scan_active) begin
      for (bin = 0; bin < PSD_HIST_BINS - 1; bin = bin + 1) begin
        hist_count[bin] <= hist_count[bin+1];
      end
      hist_count[PSD_HIST_BINS-1] <= {PSD_HIST_CNT_W{1'b0}};
    end else if (hist_hit) begin
      for (bin = 0; bin < PSD_HIST_BINS; bin = bin + 1) begin
        if (hist_index == bin[PSD_HIST_IDX_W-1:0]) begin
          hist_count[bin] <= hist_count[bin] + 1'b1;
        end
      end
    end
  end

  // percentile scan
  assign scan_total_next = scan_total + hist_count[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_index <= {PSD_HIST_IDX_W{1'b0}};
      scan_total <= {PSD_HIST_CNT_W{1'b0}};
      scan_found <= 1'b0;
      scan_estimate <= {PSD_LOG_W{1'b0}};
      scan_done <= 1'b0;
    end else begin
      scan_done <= scan_active && (scan_index == LAST_HIST);
      if (step_valid && (step_index == PSD_LAST_BIN)) begin
        scan_active <= 1'b1;
        scan_index  <= {PSD_HIST_IDX_W{1'b0}};
        scan_total  <= {PSD_HIST_CNT_W{1'b0}};
        scan_found  <= 1'b0;
      end else if (scan_active) begin
        scan_index <= scan_index + 1'b1;
        scan_total <= scan_total_next;
        if (scan_index == LAST_HIST) begin
          scan_active <= 1'b0;
        end
        if (!scan_found && (scan_total_next >= PSD_FLOOR_RANK)) begin
          scan_found <= 1'b1;
          scan_estimate <= {scan_index, {PSD_HIST_SHIFT{1'b0}}} + PSD_HIST_HALF_STEP;
        end
      end
    end
  end

  // smoothing
  assign scan_target = {scan_estimate, {PSD_FLOOR_XFRAC{1'b0}}};
  assign floor_step = {
    {PSD_FLOOR_ALPHA{floor_diff[DIFF_W-1]}}, floor_diff[DIFF_W-2:PSD_FLOOR_ALPHA]
  };
  assign floor_level = floor_state[PSD_FLOOR_X_W-1:PSD_FLOOR_XFRAC];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cancel  <= 1'b0;
      floor_valid  <= 1'b0;
      floor_load   <= 1'b0;
      floor_smooth <= 1'b0;
      floor_state  <= {PSD_FLOOR_X_W{1'b0}};
      floor_diff   <= {DIFF_W{1'b0}};
    end else begin
      floor_load   <= scan_done && !scan_cancel && !floor_valid && !floor_clear;
      floor_smooth <= scan_done && !scan_cancel && floor_valid && !floor_clear;
      floor_diff   <= $signed({1'b0, scan_target}) - $signed({1'b0, floor_state});
      if (floor_clear) begin
        scan_cancel <= 1'b1;
      end else if (pass_start) begin
        scan_cancel <= 1'b0;
      end
      if (floor_clear) begin
        floor_valid <= 1'b0;
      end else if (floor_load || floor_smooth) begin
        floor_valid <= 1'b1;
      end
      if (floor_load) begin
        floor_state <= scan_target;
      end else if (floor_smooth) begin
        floor_state <= floor_state + floor_step;
      end
    end
  end

endmodule
