module tkd_psd_power (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_re,
    in_im,
    pwr_valid,
    pwr_tag,
    pwr_value
);

  `include "tkd_psd_defs.vh"

  parameter TAG_W = 16;

  localparam STAGES = 5;
  localparam ABS_W = PSD_FFT_OUT_W;
  localparam PROD_W = 2 * PSD_PART_W;
  localparam LOW_W = PROD_W + 2;
  localparam MID_W = PROD_W + 2;
  localparam HIGH_W = PSD_SQ_W;
  localparam RISE_W = PSD_PWR_SHIFT - 1;
  localparam HIGH_SHIFT = 2 * PSD_PART_W - PSD_PWR_SHIFT;
  localparam FULL_W = PSD_PWR_W + 2;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [PSD_FFT_OUT_W-1:0] in_re;
  input wire [PSD_FFT_OUT_W-1:0] in_im;
  output wire pwr_valid;
  output wire [TAG_W-1:0] pwr_tag;
  output reg [PSD_PWR_W-1:0] pwr_value;

  reg [STAGES-1:0] pwr_valid_pipe;
  reg [TAG_W-1:0] pwr_tag_pipe[0:STAGES-1];

  reg [ABS_W-1:0] pwr_abs_re_s1;
  reg [ABS_W-1:0] pwr_abs_im_s1;

  reg [PROD_W-1:0] pwr_hh_re_s2;
  reg [PROD_W-1:0] pwr_hl_re_s2;
  reg [PROD_W-1:0] pwr_ll_re_s2;
  reg [PROD_W-1:0] pwr_hh_im_s2;
  reg [PROD_W-1:0] pwr_hl_im_s2;
  reg [PROD_W-1:0] pwr_ll_im_s2;

  reg [HIGH_W-1:0] pwr_high_s3;
  reg [MID_W-1:0] pwr_mid_s3;
  reg [LOW_W-1:0] pwr_low_s3;

  reg [HIGH_W-1:0] pwr_high_s4;
  reg [MID_W-1:0] pwr_upper_s4;

  wire [FULL_W-1:0] pwr_full_s4;
  wire pwr_unused;

  integer stage;

  // tags ride alongside
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_valid_pipe <= {STAGES{1'b0}};
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        pwr_tag_pipe[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      pwr_valid_pipe  <= {pwr_valid_pipe[STAGES-2:0], in_valid};
      pwr_tag_pipe[0] <= in_tag;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        pwr_tag_pipe[stage] <= pwr_tag_pipe[stage-1];
      end
    end
  end

  assign pwr_valid = pwr_valid_pipe[STAGES-1];
  assign pwr_tag   = pwr_tag_pipe[STAGES-1];

  // magnitudes
  always @(posedge clk) begin
    pwr_abs_re_s1 <= in_re[PSD_FFT_OUT_W-1] ? (~in_re + 1'b1) : in_re;
    pwr_abs_im_s1 <= in_im[PSD_FFT_OUT_W-1] ? (~in_im + 1'b1) : in_im;
  end

  // partial products
  always @(posedge clk) begin
    pwr_hh_re_s2 <= pwr_abs_re_s1[ABS_W-1-:PSD_PART_W] * pwr_abs_re_s1[ABS_W-1-:PSD_PART_W];
    pwr_hl_re_s2 <= pwr_abs_re_s1[ABS_W-1-:PSD_PART_W] * pwr_abs_re_s1[PSD_PART_W-1:0];
    pwr_ll_re_s2 <= pwr_abs_re_s1[PSD_PART_W-1:0] * pwr_abs_re_s1[PSD_PART_W-1:0];
    pwr_hh_im_s2 <= pwr_abs_im_s1[ABS_W-1-:PSD_PART_W] * pwr_abs_im_s1[ABS_W-1-:PSD_PART_W];
    pwr_hl_im_s2 <= pwr_abs_im_s1[ABS_W-1-:PSD_PART_W] * pwr_abs_im_s1[PSD_PART_W-1:0];
    pwr_ll_im_s2 <= pwr_abs_im_s1[PSD_PART_W-1:0] * pwr_abs_im_s1[PSD_PART_W-1:0];
  end

  // column sums, rounding constant in the low column
  always @(posedge clk) begin
    pwr_high_s3 <= pwr_hh_re_s2 + pwr_hh_im_s2;
    pwr_mid_s3  <= {2'b00, pwr_hl_re_s2} + {2'b00, pwr_hl_im_s2};
    pwr_low_s3  <= {2'b00, pwr_ll_re_s2} + {2'b00, pwr_ll_im_s2} + PSD_PWR_ROUND;
  end

  // the cross products weigh 2^13, so the low column joins them above bit 13
  // and halving that sum gives the exact floor of the power over 2^14
  always @(posedge clk) begin
    pwr_high_s4  <= pwr_high_s3;
    pwr_upper_s4 <= pwr_mid_s3 + (pwr_low_s3 >> RISE_W);
  end

  assign pwr_full_s4 = ({{(FULL_W - HIGH_W) {1'b0}}, pwr_high_s4} << HIGH_SHIFT) +
      {{(FULL_W - MID_W + 1) {1'b0}}, pwr_upper_s4[MID_W-1:1]};

  assign pwr_unused = pwr_upper_s4[0];

  // saturate
  always @(posedge clk) begin
    if (|pwr_full_s4[FULL_W-1:PSD_PWR_W]) begin
      pwr_value <= {PSD_PWR_W{1'b1}};
    end else begin
      pwr_value <= pwr_full_s4[PSD_PWR_W-1:0];
    end
  end

endmodule
