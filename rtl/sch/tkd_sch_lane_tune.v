module tkd_sch_lane_tune (
    clk,
    rst_n,
    claim_take,
    claim_power,
    tune_take,
    reset_end,
    tune_centre,
    tune_dcode,
    act_auto,
    act_gain,
    psd_floor,
    psd_fcode,
    ddc_adc_count,
    ddc_commit,
    ddc_enable,
    ddc_nco,
    ddc_dcode,
    ddc_gain,
    gain,
    dcode,
    floor_level,
    fcode,
    time_zero
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire claim_take;
  input wire [SCH_DET_POWER_W-1:0] claim_power;
  input wire tune_take;
  input wire reset_end;
  input wire [SCH_CENTRE_W-1:0] tune_centre;
  input wire [TKD_DCODE_W-1:0] tune_dcode;
  input wire act_auto;
  input wire [SCH_GAIN_W-1:0] act_gain;
  input wire [SCH_FLOOR_W-1:0] psd_floor;
  input wire [SCH_FCODE_W-1:0] psd_fcode;
  input wire [TKD_TS_W-1:0] ddc_adc_count;
  input wire ddc_commit;
  input wire ddc_enable;
  output reg [TKD_NCO_W-1:0] ddc_nco;
  output reg [TKD_DCODE_W-1:0] ddc_dcode;
  output reg [SCH_DDC_GAIN_W-1:0] ddc_gain;
  output reg [SCH_GAIN_W-1:0] gain;
  output reg [TKD_DCODE_W-1:0] dcode;
  output reg [SCH_FLOOR_W-1:0] floor_level;
  output reg [SCH_FCODE_W-1:0] fcode;
  output reg [TKD_TS_W-1:0] time_zero;

  // auto lane gain, GAIN shifted by the nearest octave from the claimed band power
  localparam GAIN_WIDE_W = SCH_GAIN_W + 15;
  reg [SCH_AUTO_SHIFT_W-1:0] auto_shift;
  wire [SCH_DET_POWER_W+1:0] auto_octaves;
  wire auto_down;
  wire [SCH_AUTO_SHIFT_W-1:0] auto_magnitude;
  wire [GAIN_WIDE_W-1:0] gain_up;
  wire [SCH_GAIN_W-1:0] gain_down;
  wire [SCH_GAIN_W-1:0] tune_gain;
  reg time_zero_due;

  assign auto_octaves = {1'b0, SCH_AUTO_LEVEL} + 14'd64 - {2'b00, claim_power};
  assign auto_down = auto_shift[SCH_AUTO_SHIFT_W-1];
  assign auto_magnitude = auto_down ? -auto_shift : auto_shift;
  assign gain_up = {{(GAIN_WIDE_W - SCH_GAIN_W) {1'b0}}, act_gain} << auto_magnitude;
  assign gain_down = act_gain >> auto_magnitude;
  assign tune_gain = !act_auto ? act_gain
                   : auto_down ? gain_down
                   : (|gain_up[GAIN_WIDE_W-1:SCH_GAIN_W]) ? {SCH_GAIN_W{1'b1}} : gain_up[SCH_GAIN_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      auto_shift <= {SCH_AUTO_SHIFT_W{1'b0}};
      ddc_nco <= {TKD_NCO_W{1'b0}};
      ddc_dcode <= {TKD_DCODE_W{1'b0}};
      ddc_gain <= {SCH_DDC_GAIN_W{1'b0}};
      gain <= {SCH_GAIN_W{1'b0}};
      dcode <= {TKD_DCODE_W{1'b0}};
      floor_level <= {SCH_FLOOR_W{1'b0}};
      fcode <= {SCH_FCODE_W{1'b0}};
      time_zero <= {TKD_TS_W{1'b0}};
      time_zero_due <= 1'b0;
    end else begin
      if (claim_take) begin
        auto_shift <= auto_octaves[SCH_AUTO_SHIFT_W+6:7];
      end

      // settings of the new tuning
      if (tune_take) begin
        ddc_nco <= tune_centre;
        ddc_dcode <= tune_dcode;
        ddc_gain <= tune_gain;
        gain <= tune_gain;
        dcode <= tune_dcode;
        floor_level <= psd_floor;
        fcode <= psd_fcode;
      end
      if (reset_end) begin
        dcode <= {TKD_DCODE_W{1'b0}};
      end

      // T0 in the cycle after the commit
      time_zero_due <= ddc_commit && ddc_enable;
      if (time_zero_due) begin
        time_zero <= ddc_adc_count;
      end
    end
  end

  // the octave count needs only bits 12:7 for band powers of 0 to 4095
  wire tune_unused = ^{auto_octaves[SCH_DET_POWER_W+1], auto_octaves[6:0]};

endmodule
