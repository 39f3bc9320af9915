module tkd_ddc (
    clk,
    rst_n,
    adc_tvalid,
    adc_tdata,
    sch_ddc_commit,
    sch_ddc_enable,
    sch_ddc_nco_word,
    sch_ddc_dcode,
    sch_ddc_gain,
    sch_ddc_epoch,
    reg_ddc_lane_reset,
    ddc_cap_valid,
    ddc_cap_data,
    ddc_sch_adc_count
);
  `include "tkd_defs.vh"
  `include "tkd_ddc_defs.vh"
  parameter LANES = TKD_LANES;
  input wire clk;
  input wire rst_n;
  input wire adc_tvalid;
  input wire [TKD_ADC_BUS_W-1:0] adc_tdata;
  input wire [LANES-1:0] sch_ddc_commit;
  input wire [LANES-1:0] sch_ddc_enable;
  input wire [LANES*TKD_NCO_W-1:0] sch_ddc_nco_word;
  input wire [LANES*TKD_DCODE_W-1:0] sch_ddc_dcode;
  input wire [LANES*TKD_DDC_GAIN_W-1:0] sch_ddc_gain;
  input wire [LANES*TKD_EPOCH_W-1:0] sch_ddc_epoch;
  input wire [LANES-1:0] reg_ddc_lane_reset;
  output wire [LANES-1:0] ddc_cap_valid;
  output wire [LANES*TKD_LS_W-1:0] ddc_cap_data;
  output wire [TKD_TS_W-1:0] ddc_sch_adc_count;

  // adc input stages
  reg ddc_adc_valid_s1;
  reg ddc_adc_valid_s2;
  reg [TKD_ADC_BUS_W-1:0] ddc_adc_data_s1;
  reg [TKD_ADC_BUS_W-1:0] ddc_adc_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_adc_valid_s1 <= 1'b0;
      ddc_adc_valid_s2 <= 1'b0;
    end else begin
      ddc_adc_valid_s1 <= adc_tvalid;
      ddc_adc_valid_s2 <= ddc_adc_valid_s1;
    end
  end

  always @(posedge clk) begin
    ddc_adc_data_s1 <= adc_tdata;
    ddc_adc_data_s2 <= ddc_adc_data_s1;
  end

  // adc beat count, upper half one cycle behind
  reg [TKD_DDC_COUNT_HALF_W-1:0] ddc_count_lo;
  reg [TKD_DDC_COUNT_HALF_W-1:0] ddc_count_lo_d;
  reg [TKD_DDC_COUNT_HALF_W-1:0] ddc_count_hi;
  reg ddc_count_carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_count_lo    <= {TKD_DDC_COUNT_HALF_W{1'b0}};
      ddc_count_lo_d  <= {TKD_DDC_COUNT_HALF_W{1'b0}};
      ddc_count_hi    <= {TKD_DDC_COUNT_HALF_W{1'b0}};
      ddc_count_carry <= 1'b0;
    end else begin
      if (adc_tvalid) begin
        ddc_count_lo <= ddc_count_lo + 1'b1;
      end
      ddc_count_carry <= adc_tvalid && (&ddc_count_lo);
      ddc_count_hi    <= ddc_count_hi + {{(TKD_DDC_COUNT_HALF_W - 1) {1'b0}}, ddc_count_carry};
      ddc_count_lo_d  <= ddc_count_lo;
    end
  end

  assign ddc_sch_adc_count = {ddc_count_hi, ddc_count_lo_d};

  // lanes
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      tkd_ddc_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .adc_valid(ddc_adc_valid_s2),
          .adc_data(ddc_adc_data_s2),
          .lane_reset(reg_ddc_lane_reset[l]),
          .commit(sch_ddc_commit[l]),
          .tune_enable(sch_ddc_enable[l]),
          .tune_word(sch_ddc_nco_word[l*TKD_NCO_W+:TKD_NCO_W]),
          .tune_dcode(sch_ddc_dcode[l*TKD_DCODE_W+:TKD_DCODE_W]),
          .tune_gain(sch_ddc_gain[l*TKD_DDC_GAIN_W+:TKD_DDC_GAIN_W]),
          .tune_epoch(sch_ddc_epoch[l*TKD_EPOCH_W+:TKD_EPOCH_W]),
          .out_valid(ddc_cap_valid[l]),
          .out_data(ddc_cap_data[l*TKD_LS_W+:TKD_LS_W])
      );
    end
  endgenerate

endmodule
