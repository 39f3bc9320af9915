module tkd_psd_log2 (
    clk,
    in_value,
    out_log
);

  `include "tkd_psd_defs.vh"

  parameter IN_W = PSD_ACC_W;

  localparam WIDE_W = IN_W + PSD_MANT_W;

  input wire clk;
  input wire [IN_W-1:0] in_value;
  output reg [PSD_LOG_W-1:0] out_log;

  reg [IN_W-1:0] log_value_s1;
  reg [PSD_EXP_W-1:0] log_exp_s1;
  reg log_zero_s1;

  reg [PSD_EXP_W-1:0] log_exp_s2;
  reg [PSD_MANT_W-1:0] log_mant_s2;
  reg log_zero_s2;

  wire [WIDE_W-1:0] log_wide_s1;
  wire [PSD_LOG_FRAC-1:0] log_frac_s2;
  wire log_unused;

  function [PSD_EXP_W-1:0] leading_one;
    input [IN_W-1:0] value;
    integer bit_index;
    begin
      leading_one = {PSD_EXP_W{1'b0}};
      for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[PSD_EXP_W-1:0];
        end
      end
    end
  endfunction

  // exponent
  always @(posedge clk) begin
    log_value_s1 <= in_value;
    log_exp_s1   <= leading_one(in_value);
    log_zero_s1  <= ~|in_value;
  end

  // six bits below the leading one
  assign log_wide_s1 = {log_value_s1, {PSD_MANT_W{1'b0}}} >> log_exp_s1;
  assign log_unused  = ^log_wide_s1[WIDE_W-1:PSD_MANT_W];

  always @(posedge clk) begin
    log_exp_s2  <= log_exp_s1;
    log_mant_s2 <= log_wide_s1[PSD_MANT_W-1:0];
    log_zero_s2 <= log_zero_s1;
  end

  tkd_log2_rom #(
      .MANT_W(PSD_MANT_W),
      .FRAC_W(PSD_LOG_FRAC)
  ) u_rom (
      .mant(log_mant_s2),
      .frac(log_frac_s2)
  );

  always @(posedge clk) begin
    out_log <= log_zero_s2 ? {PSD_LOG_W{1'b0}} : {log_exp_s2, log_frac_s2};
  end

endmodule
