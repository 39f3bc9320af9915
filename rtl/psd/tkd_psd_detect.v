module tkd_psd_detect (
    clk,
    rst_n,
    pass_start,
    floor_level,
    cfg_on_th,
    cfg_off_th,
    cfg_dip,
    step_valid,
    step_index,
    step_power,
    step_level,
    step_csum,
    step_cprev,
    emit_valid,
    emit_done,
    emit_start,
    emit_end,
    emit_sum_end,
    emit_sum_base
);

  `include "tkd_psd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire pass_start;
  input wire [PSD_LOG_W-1:0] floor_level;
  input wire [PSD_TH_W-1:0] cfg_on_th;
  input wire [PSD_TH_W-1:0] cfg_off_th;
  input wire [PSD_TH_W-1:0] cfg_dip;
  input wire step_valid;
  input wire [PSD_BIN_W-1:0] step_index;
  input wire [PSD_LOG_W-1:0] step_power;
  input wire [PSD_LOG_W-1:0] step_level;
  input wire [PSD_CSUM_W-1:0] step_csum;
  input wire [PSD_CSUM_W-1:0] step_cprev;
  output reg emit_valid;
  output reg emit_done;
  output reg [PSD_BIN_W-1:0] emit_start;
  output reg [PSD_BIN_W-1:0] emit_end;
  output reg [PSD_CSUM_W-1:0] emit_sum_end;
  output reg [PSD_CSUM_W-1:0] emit_sum_base;

  // levels for the pass
  reg signed [PSD_LVL_W-1:0] det_on_level;
  reg signed [PSD_LVL_W-1:0] det_off_level;
  reg signed [PSD_LVL_W-1:0] det_dip;

  // streak below the on level
  reg det_cand;
  reg [PSD_BIN_W-1:0] det_cand_start;
  reg [PSD_CSUM_W-1:0] det_cand_base;
  reg [PSD_LOG_W-1:0] det_cand_peak;

  // run and dip
  reg det_run;
  reg [PSD_BIN_W-1:0] det_run_start;
  reg [PSD_CSUM_W-1:0] det_run_base;
  reg [PSD_LOG_W-1:0] det_run_peak;
  reg det_dip_open;
  reg [PSD_LOG_W-1:0] det_min_value;
  reg [PSD_BIN_W-1:0] det_min_index;
  reg [PSD_CSUM_W-1:0] det_min_sum;
  reg [PSD_LOG_W-1:0] det_after_peak;

  reg det_flush;
  reg [PSD_CSUM_W-1:0] det_last_sum;

  wire signed [PSD_LVL_W-1:0] det_power;
  wire signed [PSD_LVL_W-1:0] det_level;
  wire signed [PSD_LVL_W-1:0] det_dip_level;
  wire signed [PSD_LVL_W-1:0] det_rise_level;
  wire det_above_off;
  wire det_above_on;
  wire det_dip_enter;
  wire det_rise;
  wire det_new_min;
  wire det_last_step;
  wire [PSD_BIN_W-1:0] det_streak_start;
  wire [PSD_CSUM_W-1:0] det_streak_base;
  wire [PSD_LOG_W-1:0] det_streak_peak;

  function [PSD_LOG_W-1:0] larger;
    input [PSD_LOG_W-1:0] left;
    input [PSD_LOG_W-1:0] right;
    begin
      larger = (left > right) ? left : right;
    end
  endfunction

  function signed [PSD_LVL_W-1:0] level;
    input [PSD_LOG_W-1:0] value;
    begin
      level = $signed({{(PSD_LVL_W - PSD_LOG_W) {1'b0}}, value});
    end
  endfunction

  always @(posedge clk) begin
    if (pass_start) begin
      det_on_level <= level(floor_level) + $signed({{(PSD_LVL_W - PSD_TH_W) {1'b0}}, cfg_on_th});
      det_off_level <= level(floor_level) + $signed({{(PSD_LVL_W - PSD_TH_W) {1'b0}}, cfg_off_th});
      det_dip <= $signed({{(PSD_LVL_W - PSD_TH_W) {1'b0}}, cfg_dip});
    end
  end

  // edges on the bin power, dips on the smoothed level
  assign det_power = level(step_power);
  assign det_level = level(step_level);
  assign det_dip_level = level(det_run_peak) - det_dip;
  assign det_rise_level = level(det_min_value) + det_dip;
  assign det_above_off = det_power >= det_off_level;
  assign det_above_on = det_power >= det_on_level;
  assign det_dip_enter = !det_dip_open && (det_level < det_dip_level);
  assign det_rise = det_dip_open && (det_level >= det_rise_level);
  assign det_new_min = det_dip_open && (step_level < det_min_value);
  assign det_last_step = step_valid && (step_index == PSD_LAST_BIN);

  assign det_streak_start = det_cand ? det_cand_start : step_index;
  assign det_streak_base = det_cand ? det_cand_base : step_cprev;
  assign det_streak_peak = det_cand ? larger(det_cand_peak, step_level) : step_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_cand <= 1'b0;
      det_run <= 1'b0;
      det_dip_open <= 1'b0;
      det_flush <= 1'b0;
      emit_valid <= 1'b0;
      emit_done <= 1'b0;
    end else begin
      det_flush  <= det_last_step;
      emit_valid <= 1'b0;
      emit_done  <= det_flush;
      if (det_flush) begin
        emit_valid <= det_run;
        det_run <= 1'b0;
        det_cand <= 1'b0;
        det_dip_open <= 1'b0;
      end else if (step_valid && !det_run) begin
        if (!det_above_off) begin
          det_cand <= 1'b0;
        end else if (det_above_on) begin
          det_run <= 1'b1;
          det_cand <= 1'b0;
          det_dip_open <= 1'b0;
        end else begin
          det_cand <= 1'b1;
        end
      end else if (step_valid) begin
        if (!det_above_off) begin
          emit_valid <= 1'b1;
          det_run <= 1'b0;
          det_cand <= 1'b0;
          det_dip_open <= 1'b0;
        end else if (det_dip_enter) begin
          det_dip_open <= 1'b1;
        end else if (det_rise) begin
          emit_valid   <= 1'b1;
          det_dip_open <= 1'b0;
        end
      end
    end
  end

  // run bookkeeping
  always @(posedge clk) begin
    if (det_last_step) begin
      det_last_sum <= step_csum;
    end
    if (step_valid && !det_run && det_above_off) begin
      det_cand_start <= det_streak_start;
      det_cand_base  <= det_streak_base;
      det_cand_peak  <= det_streak_peak;
      det_run_start  <= det_streak_start;
      det_run_base   <= det_streak_base;
      det_run_peak   <= det_streak_peak;
    end else if (step_valid && det_run && det_above_off) begin
      if (det_dip_enter) begin
        det_min_value <= step_level;
        det_min_index <= step_index;
        det_min_sum <= step_csum;
        det_after_peak <= step_level;
      end else if (!det_dip_open) begin
        det_run_peak <= larger(det_run_peak, step_level);
      end else if (det_rise) begin
        det_run_start <= det_min_index + 1'b1;
        det_run_base  <= det_min_sum;
        det_run_peak  <= larger(det_after_peak, step_level);
      end else if (det_new_min) begin
        det_min_value <= step_level;
        det_min_index <= step_index;
        det_min_sum <= step_csum;
        det_after_peak <= step_level;
      end else begin
        det_after_peak <= larger(det_after_peak, step_level);
      end
    end
  end

  // emitted run
  always @(posedge clk) begin
    if (det_flush) begin
      emit_start <= det_run_start;
      emit_end <= PSD_LAST_BIN;
      emit_sum_end <= det_last_sum;
      emit_sum_base <= det_run_base;
    end else if (det_rise && det_above_off) begin
      emit_start <= det_run_start;
      emit_end <= det_min_index;
      emit_sum_end <= det_min_sum;
      emit_sum_base <= det_run_base;
    end else begin
      emit_start <= det_run_start;
      emit_end <= step_index - 1'b1;
      emit_sum_end <= step_cprev;
      emit_sum_base <= det_run_base;
    end
  end

endmodule
