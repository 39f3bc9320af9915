module tkd_sch_lane_class (
    clk,
    rst_n,
    class_clear,
    class_take,
    cum_result,
    llr_record_seen,
    llr_record_snr,
    reset_end,
    cls,
    cls_gain,
    noise,
    snr
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire class_clear;
  input wire class_take;
  input wire [TKD_CMR_W-1:0] cum_result;
  input wire llr_record_seen;
  input wire [SCH_SNR_W-1:0] llr_record_snr;
  input wire reset_end;
  output reg [TKD_CLS_W-1:0] cls;
  output reg [SCH_CAR_GAIN_W-1:0] cls_gain;
  output reg [SCH_NOISE_W-1:0] noise;
  output reg [SCH_SNR_W-1:0] snr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls <= TKD_CLS_NONE;
      cls_gain <= {SCH_CAR_GAIN_W{1'b0}};
      noise <= {SCH_NOISE_W{1'b0}};
      snr <= {SCH_SNR_W{1'b0}};
    end else begin
      // SNR of the last record token of the demodulator epoch
      if (llr_record_seen) begin
        snr <= llr_record_snr;
      end
      if (reset_end) begin
        snr <= {SCH_SNR_W{1'b0}};
      end

      // class in force
      if (class_clear) begin
        cls <= TKD_CLS_NONE;
      end
      if (class_take) begin
        cls <= cum_result[TKD_CMR_CLS_LSB+:TKD_CLS_W];
        cls_gain <= cum_result[TKD_CMR_GAIN_LSB+:TKD_CMR_GAIN_W];
        noise <= {cum_result[TKD_CMR_NOISE_EXP_LSB+:TKD_CMR_NOISE_EXP_W],
                  cum_result[TKD_CMR_NOISE_MANT_LSB+:TKD_CMR_NOISE_MANT_W]};
      end
    end
  end

  wire class_unused = ^cum_result[TKD_CMR_W-1:TKD_CMR_LEAF_LSB];

endmodule
