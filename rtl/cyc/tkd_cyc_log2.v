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
  localparam PART_W = 16;
  localparam PARTS = IN_W / PART_W;
  localparam POS_W = 4;

  input wire clk;
  input wire [IN_W-1:0] in_value;
  output reg [CYC_LOG_W-1:0] out_log;

  // leading one of one 16-bit part
  function [POS_W-1:0] part_leading;
    input [PART_W-1:0] value;
    integer bit_index;
    begin
      part_leading = {POS_W{1'b0}};
      for (bit_index = 0; bit_index < PART_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          part_leading = bit_index[POS_W-1:0];
        end
      end
    end
  endfunction

  reg [IN_W-1:0] log_value_s1;
  reg [PARTS-1:0] log_part_any_s1;
  reg [PARTS*POS_W-1:0] log_part_pos_s1;
  reg [IN_W-1:0] log_value_s2;
  reg [EXP_W-1:0] log_exp_s2;
  reg log_zero_s2;
  reg [EXP_W-1:0] log_exp_s3;
  reg [MANT_W-1:0] log_mant_s3;
  reg log_zero_s3;
  wire [MANT_W-1:0] log_frac_s3;
  integer part;

  // leading one per part
  always @(posedge clk) begin
    log_value_s1 <= in_value;
    for (part = 0; part < PARTS; part = part + 1) begin
      log_part_any_s1[part] <= |in_value[part*PART_W+:PART_W];
      log_part_pos_s1[part*POS_W+:POS_W] <= part_leading(in_value[part*PART_W+:PART_W]);
    end
  end

  // exponent from the highest part holding a one
  reg [EXP_W-1:0] log_exp_join;

  always @(*) begin
    log_exp_join = {EXP_W{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      if (log_part_any_s1[part]) begin
        log_exp_join = {part[EXP_W-POS_W-1:0], log_part_pos_s1[part*POS_W+:POS_W]};
      end
    end
  end

  always @(posedge clk) begin
    log_value_s2 <= log_value_s1;
    log_exp_s2   <= log_exp_join;
    log_zero_s2  <= ~|log_part_any_s1;
  end

  // six bits below the leading one
  wire [WIDE_W-1:0] log_wide_s2 = {log_value_s2, {MANT_W{1'b0}}} >> log_exp_s2;
  wire log_unused = ^log_wide_s2[WIDE_W-1:MANT_W];

  always @(posedge clk) begin
    log_exp_s3  <= log_exp_s2;
    log_mant_s3 <= log_wide_s2[MANT_W-1:0];
    log_zero_s3 <= log_zero_s2;
  end

  tkd_log2_rom #(
      .MANT_W(MANT_W),
      .FRAC_W(MANT_W)
  ) u_rom (
      .mant(log_mant_s3),
      .frac(log_frac_s3)
  );

  always @(posedge clk) begin
    out_log <= log_zero_s3 ? {CYC_LOG_W{1'b0}} : {log_exp_s3, log_frac_s3};
  end

endmodule
