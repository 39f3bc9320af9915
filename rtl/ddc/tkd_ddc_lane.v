module tkd_ddc_lane (
    clk,
    rst_n,
    adc_valid,
    adc_data,
    lane_reset,
    commit,
    tune_enable,
    tune_word,
    tune_dcode,
    tune_gain,
    tune_epoch,
    out_valid,
    out_data
);
  `include "tkd_defs.vh"
  `include "tkd_ddc_defs.vh"
  `include "tkd_ddc_coef.vh"
  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire [TKD_ADC_BUS_W-1:0] adc_data;
  input wire lane_reset;
  input wire commit;
  input wire tune_enable;
  input wire [TKD_NCO_W-1:0] tune_word;
  input wire [TKD_DCODE_W-1:0] tune_dcode;
  input wire [TKD_DDC_GAIN_W-1:0] tune_gain;
  input wire [TKD_EPOCH_W-1:0] tune_epoch;
  output reg out_valid;
  output wire [TKD_LS_W-1:0] out_data;

  localparam BANK_W = TKD_DDC_DROOP_TAPS * TKD_DDC_COEF_W;
  localparam CPX_W = TKD_DDC_CHANNELS * TKD_DDC_DATA_W;
  localparam [TKD_DCODE_W-1:0] DCODE_MAX = TKD_DCODE_MAX;

  // active settings
  reg ddc_lane_enable;
  reg [TKD_NCO_W-1:0] ddc_lane_word;
  reg [TKD_DCODE_W-1:0] ddc_lane_dcode;
  reg [TKD_DDC_GAIN_W-1:0] ddc_lane_gain;
  reg [TKD_EPOCH_W-1:0] ddc_lane_epoch;
  reg [BANK_W-1:0] ddc_lane_coef;
  reg ddc_commit_q;
  reg ddc_reset_q;

  wire [TKD_DCODE_W-1:0] ddc_dcode_clamped = (tune_dcode > DCODE_MAX) ? DCODE_MAX : tune_dcode;
  wire ddc_bypass = (ddc_lane_dcode == {TKD_DCODE_W{1'b0}});
  wire [BANK_W-1:0] ddc_bank_coef;

  tkd_ddc_droop_rom u_droop_rom (
      .dcode(ddc_dcode_clamped),
      .coef (ddc_bank_coef)
  );

  // the commit is registered before it clears the lane, and the adc path
  // carries one extra stage to match, so the beat of the commit cycle is
  // still the first sample of the new settings
  wire ddc_clear = ddc_commit_q || ddc_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_lane_enable <= 1'b0;
      ddc_lane_word   <= {TKD_NCO_W{1'b0}};
      ddc_lane_dcode  <= {TKD_DCODE_W{1'b0}};
      ddc_lane_gain   <= {TKD_DDC_GAIN_W{1'b0}};
      ddc_lane_epoch  <= {TKD_EPOCH_W{1'b0}};
      ddc_lane_coef   <= {BANK_W{1'b0}};
      ddc_commit_q    <= 1'b0;
      ddc_reset_q     <= 1'b0;
    end else begin
      ddc_reset_q  <= lane_reset;
      ddc_commit_q <= commit && !lane_reset;
      if (lane_reset) begin
        ddc_lane_enable <= 1'b0;
        ddc_lane_word   <= {TKD_NCO_W{1'b0}};
        ddc_lane_dcode  <= {TKD_DCODE_W{1'b0}};
        ddc_lane_gain   <= {TKD_DDC_GAIN_W{1'b0}};
        ddc_lane_epoch  <= {TKD_EPOCH_W{1'b0}};
        ddc_lane_coef   <= {BANK_W{1'b0}};
      end else if (commit) begin
        ddc_lane_enable <= tune_enable;
        ddc_lane_word   <= tune_word;
        ddc_lane_dcode  <= ddc_dcode_clamped;
        ddc_lane_gain   <= tune_gain;
        ddc_lane_epoch  <= tune_epoch;
        ddc_lane_coef   <= ddc_bank_coef;
      end
    end
  end

  // nco and mixer
  wire ddc_mix_valid;
  wire [TKD_DDC_DATA_W-1:0] ddc_mix_i;
  wire [TKD_DDC_DATA_W-1:0] ddc_mix_q;

  tkd_ddc_mixer u_mixer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ddc_clear),
      .word(ddc_lane_word),
      .in_valid(adc_valid && ddc_lane_enable),
      .in_i(adc_data[0+:TKD_ADC_W]),
      .in_q(adc_data[TKD_ADC_W+:TKD_ADC_W]),
      .out_valid(ddc_mix_valid),
      .out_i(ddc_mix_i),
      .out_q(ddc_mix_q)
  );

  // cic, bypassed at dcode 0
  wire ddc_cic_valid;
  wire [CPX_W-1:0] ddc_cic_data;

  tkd_ddc_cic u_cic (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ddc_clear),
      .dcode(ddc_lane_dcode),
      .in_valid(ddc_mix_valid && !ddc_bypass),
      .in_data({ddc_mix_q, ddc_mix_i}),
      .out_valid(ddc_cic_valid),
      .out_data(ddc_cic_data)
  );

  // halfbands
  wire ddc_hb1_in_valid = ddc_bypass ? ddc_mix_valid : ddc_cic_valid;
  wire [CPX_W-1:0] ddc_hb1_in_data = ddc_bypass ? {ddc_mix_q, ddc_mix_i} : ddc_cic_data;
  wire ddc_hb1_valid;
  wire [CPX_W-1:0] ddc_hb1_data;
  wire ddc_hb2_valid;
  wire [CPX_W-1:0] ddc_hb2_data;

  tkd_ddc_hb #(
      .PAIRS(TKD_DDC_HB1_PAIRS),
      .COEF (TKD_DDC_HB1_COEF)
  ) u_hb1 (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ddc_clear),
      .in_valid(ddc_hb1_in_valid),
      .in_data(ddc_hb1_in_data),
      .out_valid(ddc_hb1_valid),
      .out_data(ddc_hb1_data)
  );

  tkd_ddc_hb #(
      .PAIRS(TKD_DDC_HB2_PAIRS),
      .COEF (TKD_DDC_HB2_COEF)
  ) u_hb2 (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ddc_clear),
      .in_valid(ddc_hb1_valid),
      .in_data(ddc_hb1_data),
      .out_valid(ddc_hb2_valid),
      .out_data(ddc_hb2_data)
  );

  // droop compensation
  wire ddc_droop_valid;
  wire [CPX_W-1:0] ddc_droop_data;

  tkd_ddc_droop u_droop (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ddc_clear),
      .coef(ddc_lane_coef),
      .in_valid(ddc_hb2_valid),
      .in_data(ddc_hb2_data),
      .out_valid(ddc_droop_valid),
      .out_data(ddc_droop_data)
  );

  // lane gain
  reg ddc_gain_valid;
  reg [TKD_SEQ_W-1:0] ddc_seq_count;
  reg [TKD_SEQ_W-1:0] ddc_out_seq;
  reg [TKD_EPOCH_W-1:0] ddc_out_epoch;
  wire [CPX_W-1:0] ddc_out_sample;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_gain_valid <= 1'b0;
      out_valid <= 1'b0;
      ddc_seq_count <= {TKD_SEQ_W{1'b0}};
    end else if (ddc_clear) begin
      ddc_gain_valid <= 1'b0;
      out_valid <= 1'b0;
      ddc_seq_count <= {TKD_SEQ_W{1'b0}};
    end else begin
      ddc_gain_valid <= ddc_droop_valid;
      out_valid <= ddc_gain_valid;
      if (ddc_gain_valid) begin
        ddc_seq_count <= ddc_seq_count + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ddc_gain_valid) begin
      ddc_out_seq   <= ddc_seq_count;
      ddc_out_epoch <= ddc_lane_epoch;
    end
  end

  genvar c;
  generate
    for (c = 0; c < TKD_DDC_CHANNELS; c = c + 1) begin : g_gain
      wire signed [TKD_DDC_ACC_W-1:0] ddc_gain_product = $signed(
          ddc_droop_data[c*TKD_DDC_DATA_W+:TKD_DDC_DATA_W]
      ) * $signed(
          {1'b0, ddc_lane_gain}
      );
      reg [TKD_DDC_ACC_W-1:0] ddc_gain_product_s1;

      always @(posedge clk) begin
        ddc_gain_product_s1 <= ddc_gain_product;
      end

      tkd_ddc_round_sat #(
          .SHIFT(TKD_DDC_GAIN_SHIFT)
      ) u_round (
          .clk(clk),
          .in_sum(ddc_gain_product_s1),
          .out_data(ddc_out_sample[c*TKD_DDC_DATA_W+:TKD_DDC_DATA_W])
      );
    end
  endgenerate

  assign out_data[TKD_LS_I_LSB+:TKD_SMP_W] = ddc_out_sample[0+:TKD_DDC_DATA_W];
  assign out_data[TKD_LS_Q_LSB+:TKD_SMP_W] = ddc_out_sample[TKD_DDC_DATA_W+:TKD_DDC_DATA_W];
  assign out_data[TKD_LS_SEQ_LSB+:TKD_SEQ_W] = ddc_out_seq;
  assign out_data[TKD_LS_EPOCH_LSB+:TKD_EPOCH_W] = ddc_out_epoch;

endmodule
