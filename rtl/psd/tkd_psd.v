module tkd_psd (
    clk,
    rst_n,
    adc_tdata,
    adc_tvalid,
    reg_psd_enable,
    reg_psd_fcode,
    reg_psd_on_th,
    reg_psd_off_th,
    reg_psd_dip,
    reg_psd_min_width,
    psd_spec_valid,
    psd_spec_bin,
    psd_spec_power,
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

  input wire clk;
  input wire rst_n;
  input wire [TKD_ADC_BUS_W-1:0] adc_tdata;
  input wire adc_tvalid;
  input wire reg_psd_enable;
  input wire [PSD_FCODE_W-1:0] reg_psd_fcode;
  input wire [PSD_TH_W-1:0] reg_psd_on_th;
  input wire [PSD_TH_W-1:0] reg_psd_off_th;
  input wire [PSD_TH_W-1:0] reg_psd_dip;
  input wire [PSD_WIDTH_W-1:0] reg_psd_min_width;
  output wire psd_spec_valid;
  output wire [PSD_BIN_W-1:0] psd_spec_bin;
  output wire [PSD_LOG_W-1:0] psd_spec_power;
  output wire psd_det_pulse;
  output wire [PSD_DET_CNT_W-1:0] psd_det_count;
  output wire psd_det_overflow;
  output wire [TKD_DET_MAX*PSD_DET_CENTER_W-1:0] psd_det_center;
  output wire [TKD_DET_MAX*PSD_DET_WIDTH_W-1:0] psd_det_width;
  output wire [TKD_DET_MAX*PSD_DET_POWER_W-1:0] psd_det_power;
  output wire [PSD_LOG_W-1:0] psd_floor;
  output wire psd_floor_valid;

  wire win_valid;
  wire win_first;
  wire signed [PSD_FFT_IN_W-1:0] win_re;
  wire signed [PSD_FFT_IN_W-1:0] win_im;

  wire fft_valid;
  wire fft_first;
  wire fft_last;
  wire [PSD_BIN_W-1:0] fft_bin;
  wire signed [PSD_FFT_OUT_W-1:0] fft_re;
  wire signed [PSD_FFT_OUT_W-1:0] fft_im;

  wire welch_drop;
  wire pass_start;
  wire [PSD_FCODE_W-1:0] pass_fcode;
  wire pass_valid;
  wire [PSD_BIN_W-1:0] pass_step;
  wire [PSD_ACC_W-1:0] pass_data;

  wire step_valid;
  wire [PSD_BIN_W-1:0] step_index;
  wire [PSD_LOG_W-1:0] step_power;
  wire [PSD_CSUM_W-1:0] step_csum;

  wire smooth_valid;
  wire [PSD_BIN_W-1:0] smooth_index;
  wire [PSD_LOG_W-1:0] smooth_power;
  wire [PSD_LOG_W-1:0] smooth_level;
  wire [PSD_CSUM_W-1:0] smooth_csum;
  wire [PSD_CSUM_W-1:0] smooth_cprev;

  wire [PSD_LOG_W-1:0] floor_level;
  wire floor_valid;

  wire emit_valid;
  wire emit_done;
  wire [PSD_BIN_W-1:0] emit_start;
  wire [PSD_BIN_W-1:0] emit_end;
  wire [PSD_CSUM_W-1:0] emit_sum_end;
  wire [PSD_CSUM_W-1:0] emit_sum_base;

  tkd_psd_window u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_tdata (adc_tdata),
      .adc_tvalid(adc_tvalid),
      .win_valid (win_valid),
      .win_first (win_first),
      .win_re    (win_re),
      .win_im    (win_im)
  );

  tkd_fft_sdf #(
      .LOG2N     (PSD_LOG2N),
      .IN_W      (PSD_FFT_IN_W),
      .OUT_W     (PSD_FFT_OUT_W),
      .TW_W      (PSD_FFT_TW_W),
      .SHIFT_MASK(PSD_FFT_SHIFT_MASK)
  ) u_fft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (win_valid),
      .in_first (win_first),
      .in_re    (win_re),
      .in_im    (win_im),
      .out_valid(fft_valid),
      .out_first(fft_first),
      .out_last (fft_last),
      .out_bin  (fft_bin),
      .out_re   (fft_re),
      .out_im   (fft_im)
  );

  tkd_psd_welch u_welch (
      .clk       (clk),
      .rst_n     (rst_n),
      .fft_valid (fft_valid),
      .fft_first (fft_first),
      .fft_last  (fft_last),
      .fft_bin   (fft_bin),
      .fft_re    (fft_re),
      .fft_im    (fft_im),
      .cfg_enable(reg_psd_enable),
      .cfg_fcode (reg_psd_fcode),
      .welch_drop(welch_drop),
      .pass_start(pass_start),
      .pass_fcode(pass_fcode),
      .pass_valid(pass_valid),
      .pass_step (pass_step),
      .pass_data (pass_data)
  );

  tkd_psd_pass u_pass (
      .clk       (clk),
      .rst_n     (rst_n),
      .pass_valid(pass_valid),
      .pass_step (pass_step),
      .pass_data (pass_data),
      .pass_fcode(pass_fcode),
      .step_valid(step_valid),
      .step_index(step_index),
      .step_power(step_power),
      .step_csum (step_csum)
  );

  // spectrum stream in frequency order
  assign psd_spec_valid = step_valid;
  assign psd_spec_bin   = step_index ^ PSD_HALF_BIN;
  assign psd_spec_power = step_power;

  tkd_psd_floor u_floor (
      .clk        (clk),
      .rst_n      (rst_n),
      .step_valid (step_valid),
      .step_index (step_index),
      .step_power (step_power),
      .floor_clear(welch_drop),
      .pass_start (pass_start),
      .floor_level(floor_level),
      .floor_valid(floor_valid)
  );

  tkd_psd_smooth u_smooth (
      .clk         (clk),
      .rst_n       (rst_n),
      .step_valid  (step_valid),
      .step_index  (step_index),
      .step_power  (step_power),
      .step_csum   (step_csum),
      .smooth_valid(smooth_valid),
      .smooth_index(smooth_index),
      .smooth_power(smooth_power),
      .smooth_level(smooth_level),
      .smooth_csum (smooth_csum),
      .smooth_cprev(smooth_cprev)
  );

  tkd_psd_detect u_detect (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_start   (pass_start),
      .floor_level  (floor_level),
      .cfg_on_th    (reg_psd_on_th),
      .cfg_off_th   (reg_psd_off_th),
      .cfg_dip      (reg_psd_dip),
      .step_valid   (smooth_valid),
      .step_index   (smooth_index),
      .step_power   (smooth_power),
      .step_level   (smooth_level),
      .step_csum    (smooth_csum),
      .step_cprev   (smooth_cprev),
      .emit_valid   (emit_valid),
      .emit_done    (emit_done),
      .emit_start   (emit_start),
      .emit_end     (emit_end),
      .emit_sum_end (emit_sum_end),
      .emit_sum_base(emit_sum_base)
  );

  tkd_psd_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_start      (pass_start),
      .pass_fcode      (pass_fcode),
      .floor_level     (floor_level),
      .floor_valid     (floor_valid),
      .cfg_min_width   (reg_psd_min_width),
      .emit_valid      (emit_valid),
      .emit_done       (emit_done),
      .emit_start      (emit_start),
      .emit_end        (emit_end),
      .emit_sum_end    (emit_sum_end),
      .emit_sum_base   (emit_sum_base),
      .psd_det_pulse   (psd_det_pulse),
      .psd_det_count   (psd_det_count),
      .psd_det_overflow(psd_det_overflow),
      .psd_det_center  (psd_det_center),
      .psd_det_width   (psd_det_width),
      .psd_det_power   (psd_det_power),
      .psd_floor       (psd_floor),
      .psd_floor_valid (psd_floor_valid)
  );

endmodule
