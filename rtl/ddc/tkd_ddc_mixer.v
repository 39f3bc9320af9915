module tkd_ddc_mixer (
    clk,
    rst_n,
    clear,
    word,
    in_valid,
    in_i,
    in_q,
    out_valid,
    out_i,
    out_q
);
  `include "tkd_defs.vh"
  `include "tkd_ddc_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [TKD_NCO_W-1:0] word;
  input wire in_valid;
  input wire [TKD_ADC_W-1:0] in_i;
  input wire [TKD_ADC_W-1:0] in_q;
  output reg out_valid;
  output wire [TKD_DDC_DATA_W-1:0] out_i;
  output wire [TKD_DDC_DATA_W-1:0] out_q;

  localparam QUADRANT_MSB = TKD_DDC_PHASE_W - 1;
  localparam INDEX_MSB = TKD_DDC_PHASE_W - 3;
  localparam INDEX_LSB = TKD_DDC_PHASE_W - TKD_DDC_PHASE_USED;
  localparam EXT_W = TKD_DDC_ACC_W - TKD_DDC_MIX_SUM_W;

  reg [TKD_DDC_PHASE_W-1:0] ddc_mix_phase;

  reg ddc_mix_valid_s2;
  reg ddc_mix_valid_s3;
  reg ddc_mix_valid_s4;
  reg ddc_mix_valid_s5;
  reg ddc_mix_valid_s6;

  reg [TKD_DDC_FOLD_ADDR_W-1:0] ddc_mix_fold_addr_s2;
  reg ddc_mix_swap_s2;
  reg ddc_mix_sin_neg_s2;
  reg ddc_mix_cos_neg_s2;
  reg [TKD_ADC_W-1:0] ddc_mix_in_i_s2;
  reg [TKD_ADC_W-1:0] ddc_mix_in_q_s2;

  wire [2*TKD_DDC_SINE_W-1:0] ddc_mix_rom_row;
  wire [TKD_DDC_SINE_W-1:0] ddc_mix_rom_low = ddc_mix_rom_row[0+:TKD_DDC_SINE_W];
  wire [TKD_DDC_SINE_W-1:0] ddc_mix_rom_high = ddc_mix_rom_row[TKD_DDC_SINE_W+:TKD_DDC_SINE_W];
  reg [TKD_DDC_SINE_W-1:0] ddc_mix_sin_mag_s3;
  reg [TKD_DDC_SINE_W-1:0] ddc_mix_cos_mag_s3;
  reg ddc_mix_sin_neg_s3;
  reg ddc_mix_cos_neg_s3;
  reg [TKD_ADC_W-1:0] ddc_mix_in_i_s3;
  reg [TKD_ADC_W-1:0] ddc_mix_in_q_s3;

  reg signed [TKD_DDC_TRIG_W-1:0] ddc_mix_sin_s4;
  reg signed [TKD_DDC_TRIG_W-1:0] ddc_mix_cos_s4;
  reg signed [TKD_ADC_W-1:0] ddc_mix_in_i_s4;
  reg signed [TKD_ADC_W-1:0] ddc_mix_in_q_s4;

  reg signed [TKD_DDC_PROD_W-1:0] ddc_mix_i_cos_s5;
  reg signed [TKD_DDC_PROD_W-1:0] ddc_mix_q_sin_s5;
  reg signed [TKD_DDC_PROD_W-1:0] ddc_mix_q_cos_s5;
  reg signed [TKD_DDC_PROD_W-1:0] ddc_mix_i_sin_s5;

  reg signed [TKD_DDC_MIX_SUM_W-1:0] ddc_mix_sum_i_s6;
  reg signed [TKD_DDC_MIX_SUM_W-1:0] ddc_mix_sum_q_s6;

  wire [1:0] ddc_mix_quadrant = ddc_mix_phase[QUADRANT_MSB-:2];
  wire [TKD_DDC_SINE_ADDR_W-1:0] ddc_mix_index = ddc_mix_phase[INDEX_MSB:INDEX_LSB];
  wire ddc_mix_index_high = ddc_mix_index[TKD_DDC_SINE_ADDR_W-1];
  wire [TKD_DDC_FOLD_ADDR_W-1:0] ddc_mix_index_low = ddc_mix_index[TKD_DDC_FOLD_ADDR_W-1:0];
  wire [TKD_DDC_SINE_W:0] ddc_mix_sin_mag_ext = {1'b0, ddc_mix_sin_mag_s3};
  wire [TKD_DDC_SINE_W:0] ddc_mix_cos_mag_ext = {1'b0, ddc_mix_cos_mag_s3};

  // phase accumulator and valid tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_mix_phase <= {TKD_DDC_PHASE_W{1'b0}};
      ddc_mix_valid_s2 <= 1'b0;
      ddc_mix_valid_s3 <= 1'b0;
      ddc_mix_valid_s4 <= 1'b0;
      ddc_mix_valid_s5 <= 1'b0;
      ddc_mix_valid_s6 <= 1'b0;
      out_valid <= 1'b0;
    end else if (clear) begin
      ddc_mix_phase <= {TKD_DDC_PHASE_W{1'b0}};
      ddc_mix_valid_s2 <= 1'b0;
      ddc_mix_valid_s3 <= 1'b0;
      ddc_mix_valid_s4 <= 1'b0;
      ddc_mix_valid_s5 <= 1'b0;
      ddc_mix_valid_s6 <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (in_valid) begin
        ddc_mix_phase <= ddc_mix_phase + word;
      end
      ddc_mix_valid_s2 <= in_valid;
      ddc_mix_valid_s3 <= ddc_mix_valid_s2;
      ddc_mix_valid_s4 <= ddc_mix_valid_s3;
      ddc_mix_valid_s5 <= ddc_mix_valid_s4;
      ddc_mix_valid_s6 <= ddc_mix_valid_s5;
      out_valid <= ddc_mix_valid_s6;
    end
  end

  // The cosine address is always the complement of the sine address, so one row of the folded
  // table, {T[1023 - r], T[r]}, holds both. Swap the halves when the sine address is 512 or more.
  always @(posedge clk) begin
    ddc_mix_fold_addr_s2 <= ddc_mix_index_high ? ~ddc_mix_index_low : ddc_mix_index_low;
    ddc_mix_swap_s2      <= ddc_mix_quadrant[0] ^ ddc_mix_index_high;
    ddc_mix_sin_neg_s2   <= ddc_mix_quadrant[1];
    ddc_mix_cos_neg_s2   <= ddc_mix_quadrant[1] ^ ddc_mix_quadrant[0];
    ddc_mix_in_i_s2      <= in_i;
    ddc_mix_in_q_s2      <= in_q;
  end

  tkd_ddc_sine_rom u_sine_rom (
      .addr(ddc_mix_fold_addr_s2),
      .data(ddc_mix_rom_row)
  );

  // table read
  always @(posedge clk) begin
    ddc_mix_sin_mag_s3 <= ddc_mix_swap_s2 ? ddc_mix_rom_high : ddc_mix_rom_low;
    ddc_mix_cos_mag_s3 <= ddc_mix_swap_s2 ? ddc_mix_rom_low : ddc_mix_rom_high;
    ddc_mix_sin_neg_s3 <= ddc_mix_sin_neg_s2;
    ddc_mix_cos_neg_s3 <= ddc_mix_cos_neg_s2;
    ddc_mix_in_i_s3    <= ddc_mix_in_i_s2;
    ddc_mix_in_q_s3    <= ddc_mix_in_q_s2;
  end

  // quadrant sign
  always @(posedge clk) begin
    ddc_mix_sin_s4  <= ddc_mix_sin_neg_s3 ? -ddc_mix_sin_mag_ext : ddc_mix_sin_mag_ext;
    ddc_mix_cos_s4  <= ddc_mix_cos_neg_s3 ? -ddc_mix_cos_mag_ext : ddc_mix_cos_mag_ext;
    ddc_mix_in_i_s4 <= ddc_mix_in_i_s3;
    ddc_mix_in_q_s4 <= ddc_mix_in_q_s3;
  end

  // products
  always @(posedge clk) begin
    ddc_mix_i_cos_s5 <= ddc_mix_in_i_s4 * ddc_mix_cos_s4;
    ddc_mix_q_sin_s5 <= ddc_mix_in_q_s4 * ddc_mix_sin_s4;
    ddc_mix_q_cos_s5 <= ddc_mix_in_q_s4 * ddc_mix_cos_s4;
    ddc_mix_i_sin_s5 <= ddc_mix_in_i_s4 * ddc_mix_sin_s4;
  end

  // multiply by exp(-j phase)
  always @(posedge clk) begin
    ddc_mix_sum_i_s6 <= ddc_mix_i_cos_s5 + ddc_mix_q_sin_s5;
    ddc_mix_sum_q_s6 <= ddc_mix_q_cos_s5 - ddc_mix_i_sin_s5;
  end

  // round, the result always fits the sample width
  tkd_ddc_round_sat #(
      .SHIFT(TKD_DDC_MIX_SHIFT)
  ) u_round_i (
      .clk(clk),
      .in_sum({{EXT_W{ddc_mix_sum_i_s6[TKD_DDC_MIX_SUM_W-1]}}, ddc_mix_sum_i_s6}),
      .out_data(out_i)
  );

  tkd_ddc_round_sat #(
      .SHIFT(TKD_DDC_MIX_SHIFT)
  ) u_round_q (
      .clk(clk),
      .in_sum({{EXT_W{ddc_mix_sum_q_s6[TKD_DDC_MIX_SUM_W-1]}}, ddc_mix_sum_q_s6}),
      .out_data(out_q)
  );

endmodule
