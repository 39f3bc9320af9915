module tkd_cum_norm (
    raw,
    raw_exp,
    mant,
    expo
);

  `include "tkd_cum_defs.vh"

  localparam SHIFT_W = 6;
  localparam SUM_EXP_W = CUM_XEXP_W + 1;
  localparam signed [SUM_EXP_W-1:0] EXP_MIN = -11'sd128;
  localparam signed [SUM_EXP_W-1:0] EXP_MAX = 11'sd127;

  input wire [CUM_RAW_W-1:0] raw;
  input wire [CUM_XEXP_W-1:0] raw_exp;
  output reg [CUM_MANT_W-1:0] mant;
  output reg [CUM_EXP_W-1:0] expo;

  reg [CUM_RAW_W-1:0] norm_mag;
  reg [SHIFT_W-1:0] norm_bits;
  reg [CUM_RAW_W-1:0] norm_shifted;
  wire norm_unused_shifted = ^norm_shifted[CUM_RAW_W-1:CUM_MANT_W];
  reg [SUM_EXP_W-1:0] norm_exp;
  reg [SHIFT_W-1:0] norm_left;
  reg [SHIFT_W-1:0] norm_right;

  // bit length of the value without its sign, halving the field at each level
  reg [63:0] norm_field64;
  reg [31:0] norm_field32;
  reg [15:0] norm_field16;
  reg [7:0] norm_field8;
  reg [3:0] norm_field4;
  reg [SHIFT_W-1:0] norm_top;
  wire norm_unused_low = norm_field4[0];

  always @(*) begin
    norm_mag = raw ^ {CUM_RAW_W{raw[CUM_RAW_W-1]}};
    norm_field64 = {{64 - CUM_RAW_W{1'b0}}, norm_mag};
    norm_top[5] = |norm_field64[63:32];
    norm_field32 = norm_top[5] ? norm_field64[63:32] : norm_field64[31:0];
    norm_top[4] = |norm_field32[31:16];
    norm_field16 = norm_top[4] ? norm_field32[31:16] : norm_field32[15:0];
    norm_top[3] = |norm_field16[15:8];
    norm_field8 = norm_top[3] ? norm_field16[15:8] : norm_field16[7:0];
    norm_top[2] = |norm_field8[7:4];
    norm_field4 = norm_top[2] ? norm_field8[7:4] : norm_field8[3:0];
    norm_top[1] = |norm_field4[3:2];
    norm_top[0] = norm_top[1] ? norm_field4[3] : norm_field4[1];
    norm_bits = (norm_mag == {CUM_RAW_W{1'b0}}) ? {SHIFT_W{1'b0}} : norm_top + 6'd1;
  end

  // shift to a mantissa of magnitude 2^14 to 2^15
  always @(*) begin
    norm_left = 6'd15 - norm_bits;
    norm_right = norm_bits - 6'd15;
    if (norm_bits >= 6'd15) begin
      norm_shifted = $signed(raw) >>> norm_right;
    end else begin
      norm_shifted = raw << norm_left;
    end
    norm_exp = {raw_exp[CUM_XEXP_W-1], raw_exp} + {{SUM_EXP_W - SHIFT_W{1'b0}}, norm_bits}
        - 11'sd15;
  end

  // zero, underflow and overflow
  always @(*) begin
    if (raw == {CUM_RAW_W{1'b0}} || $signed(norm_exp) < $signed(EXP_MIN)) begin
      mant = {CUM_MANT_W{1'b0}};
      expo = {CUM_EXP_W{1'b0}};
    end else if ($signed(norm_exp) > $signed(EXP_MAX)) begin
      mant = raw[CUM_RAW_W-1] ? 16'h8000 : 16'h7fff;
      expo = EXP_MAX[CUM_EXP_W-1:0];
    end else begin
      mant = norm_shifted[CUM_MANT_W-1:0];
      expo = norm_exp[CUM_EXP_W-1:0];
    end
  end

endmodule
