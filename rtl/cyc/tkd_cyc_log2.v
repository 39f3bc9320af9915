module tkd_cyc_log2 (
    clk,
    in_value,
    out_log
);

  `include "tkd_cyc_defs.vh"

  localparam IN_W = 64;
  localparam EXP_W = 6;
  localparam MANT_W = 6;
  localparam WIDE_W = IN_W + MANT_W;

  input wire clk;
  input wire [IN_W-1:0] in_value;
  output reg [CYC_LOG_W-1:0] out_log;

  function [EXP_W-1:0] leading_one;
    input [IN_W-1:0] value;
    integer bit_index;
    begin
      leading_one = {EXP_W{1'b0}};
      for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[EXP_W-1:0];
        end
      end
    end
  endfunction

  reg [IN_W-1:0] log_value_s1;
  reg [EXP_W-1:0] log_exp_s1;
  reg log_zero_s1;
  reg [EXP_W-1:0] log_exp_s2;
  reg [MANT_W-1:0] log_mant_s2;
  reg log_zero_s2;
  wire [MANT_W-1:0] log_frac_s2;

  // exponent
  always @(posedge clk) begin
    log_value_s1 <= in_value;
    log_exp_s1   <= leading_one(in_value);
    log_zero_s1  <= ~|in_value;
  end

  // six bits below the leading one
  wire [WIDE_W-1:0] log_wide_s1 = {log_value_s1, {MANT_W{1'b0}}} >> log_exp_s1;
  wire log_unused = ^log_wide_s1[WIDE_W-1:MANT_W];

  always @(posedge clk) begin
    log_exp_s2  <= log_exp_s1;
    log_mant_s2 <= log_wide_s1[MANT_W-1:0];
    log_zero_s2 <= log_zero_s1;
  end

  tkd_log2_rom #(
      .MANT_W(MANT_W),
      .FRAC_W(MANT_W)
  ) u_rom (
      .mant(log_mant_s2),
      .frac(log_frac_s2)
  );

  always @(posedge clk) begin
    out_log <= log_zero_s2 ? {CYC_LOG_W{1'b0}} : {log_exp_s2, log_frac_s2};
  end

endmodule
