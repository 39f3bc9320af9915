module tkd_psd_window (
    clk,
    rst_n,
    adc_tdata,
    adc_tvalid,
    win_valid,
    win_first,
    win_re,
    win_im
);

  `include "tkd_defs.vh"
  `include "tkd_psd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TKD_ADC_BUS_W-1:0] adc_tdata;
  input wire adc_tvalid;
  output reg win_valid;
  output reg win_first;
  output reg signed [PSD_FFT_IN_W-1:0] win_re;
  output reg signed [PSD_FFT_IN_W-1:0] win_im;

  reg [PSD_BIN_W-1:0] win_pos;

  reg win_valid_s1;
  reg [PSD_BIN_W-1:0] win_pos_s1;
  reg signed [TKD_ADC_W-1:0] win_i_s1;
  reg signed [TKD_ADC_W-1:0] win_q_s1;

  reg win_valid_s2;
  reg win_first_s2;
  reg win_mirror_s2;
  reg [PSD_WIN_ADDR_W-1:0] win_addr_s2;
  reg signed [TKD_ADC_W-1:0] win_i_s2;
  reg signed [TKD_ADC_W-1:0] win_q_s2;

  reg win_valid_s3;
  reg win_first_s3;
  reg win_mirror_s3;
  reg signed [TKD_ADC_W-1:0] win_i_s3;
  reg signed [TKD_ADC_W-1:0] win_q_s3;
  wire [PSD_WIN_W-1:0] win_coef_s3;

  reg win_valid_s4;
  reg win_first_s4;
  reg [PSD_WIN_W-1:0] win_coef_s4;
  reg signed [TKD_ADC_W-1:0] win_i_s4;
  reg signed [TKD_ADC_W-1:0] win_q_s4;

  reg win_valid_s5;
  reg win_first_s5;
  reg signed [PSD_WIN_PROD_W-1:0] win_prod_i_s5;
  reg signed [PSD_WIN_PROD_W-1:0] win_prod_q_s5;

  wire [PSD_BIN_W-1:0] win_fold_s1;
  wire [PSD_WIN_ADDR_W-1:0] win_quarter_s1;
  wire win_mirror_s1;
  wire signed [PSD_WIN_PROD_W-1:0] win_round_i_s5;
  wire signed [PSD_WIN_PROD_W-1:0] win_round_q_s5;
  wire win_unused;

  // frame position of each valid sample
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_pos <= {PSD_BIN_W{1'b0}};
      win_valid_s1 <= 1'b0;
    end else begin
      win_valid_s1 <= adc_tvalid;
      if (adc_tvalid) begin
        win_pos <= win_pos + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    win_pos_s1 <= win_pos;
    win_i_s1   <= adc_tdata[TKD_ADC_W-1:0];
    win_q_s1   <= adc_tdata[TKD_ADC_BUS_W-1:TKD_ADC_W];
  end

  // fold the position onto the quarter table
  assign win_fold_s1 = (win_pos_s1 <= PSD_HALF_BIN) ? win_pos_s1 : (~win_pos_s1 + 1'b1);
  assign win_mirror_s1 = win_fold_s1 > PSD_WIN_QUARTER;
  assign win_quarter_s1 = win_mirror_s1 ? (~win_fold_s1[PSD_WIN_ADDR_W-1:0] + 1'b1) :
      win_fold_s1[PSD_WIN_ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s2 <= 1'b0;
      win_valid_s3 <= 1'b0;
      win_valid_s4 <= 1'b0;
      win_valid_s5 <= 1'b0;
      win_valid <= 1'b0;
    end else begin
      win_valid_s2 <= win_valid_s1;
      win_valid_s3 <= win_valid_s2;
      win_valid_s4 <= win_valid_s3;
      win_valid_s5 <= win_valid_s4;
      win_valid <= win_valid_s5;
    end
  end

  always @(posedge clk) begin
    win_first_s2 <= win_pos_s1 == {PSD_BIN_W{1'b0}};
    win_mirror_s2 <= win_mirror_s1;
    win_addr_s2 <= win_quarter_s1;
    win_i_s2 <= win_i_s1;
    win_q_s2 <= win_q_s1;
  end

  tkd_psd_window_rom u_rom (
      .clk (clk),
      .addr(win_addr_s2),
      .data(win_coef_s3)
  );

  always @(posedge clk) begin
    win_first_s3 <= win_first_s2;
    win_mirror_s3 <= win_mirror_s2;
    win_i_s3 <= win_i_s2;
    win_q_s3 <= win_q_s2;
  end

  // coefficient
  always @(posedge clk) begin
    win_first_s4 <= win_first_s3;
    win_coef_s4 <= win_mirror_s3 ? (PSD_WIN_ONE - win_coef_s3) : win_coef_s3;
    win_i_s4 <= win_i_s3;
    win_q_s4 <= win_q_s3;
  end

  // weight
  always @(posedge clk) begin
    win_first_s5  <= win_first_s4;
    win_prod_i_s5 <= win_i_s4 * $signed({1'b0, win_coef_s4});
    win_prod_q_s5 <= win_q_s4 * $signed({1'b0, win_coef_s4});
  end

  // round to the core input width
  assign win_round_i_s5 = win_prod_i_s5 + PSD_WIN_ROUND;
  assign win_round_q_s5 = win_prod_q_s5 + PSD_WIN_ROUND;
  assign win_unused = ^{win_round_i_s5[PSD_WIN_PROD_W-1:PSD_WIN_SHIFT+PSD_FFT_IN_W],
      win_round_i_s5[PSD_WIN_SHIFT-1:0], win_round_q_s5[PSD_WIN_PROD_W-1:PSD_WIN_SHIFT+PSD_FFT_IN_W],
      win_round_q_s5[PSD_WIN_SHIFT-1:0]};

  always @(posedge clk) begin
    win_first <= win_first_s5;
    win_re <= win_round_i_s5[PSD_WIN_SHIFT+:PSD_FFT_IN_W];
    win_im <= win_round_q_s5[PSD_WIN_SHIFT+:PSD_FFT_IN_W];
  end

endmodule
