module tkd_cum_add (
    clk,
    rst_n,
    in_valid,
    in_dst,
    in_raw,
    in_sub,
    in_a,
    in_b,
    in_raw_value,
    in_raw_exp,
    out_valid,
    out_dst,
    out_value
);

  `include "tkd_cum_defs.vh"

  localparam M = CUM_MANT_W;
  localparam AW = CUM_RAW_W - 1;
  localparam DIFF_W = CUM_EXP_W + 1;
  localparam [DIFF_W-1:0] SHIFT_MAX = 40;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [CUM_REG_W-1:0] in_dst;
  input wire in_raw;
  input wire in_sub;
  input wire [CUM_VAL_W-1:0] in_a;
  input wire [CUM_VAL_W-1:0] in_b;
  input wire [CUM_PROD_W-1:0] in_raw_value;
  input wire [CUM_XEXP_W-1:0] in_raw_exp;
  output wire out_valid;
  output wire [CUM_REG_W-1:0] out_dst;
  output wire [CUM_VAL_W-1:0] out_value;

  // a1: align both operands to the larger exponent
  wire [M-1:0] a_mant = in_a[M-1:0];
  wire [M-1:0] b_mant = in_b[M-1:0];
  wire [CUM_EXP_W-1:0] a_exp = in_a[CUM_VAL_W-1:M];
  wire [CUM_EXP_W-1:0] b_exp = in_b[CUM_VAL_W-1:M];
  wire a_zero = a_mant == {M{1'b0}};
  wire b_zero = b_mant == {M{1'b0}};
  wire [M:0] b_signed = in_sub ? -{b_mant[M-1], b_mant} : {b_mant[M-1], b_mant};

  reg [CUM_EXP_W-1:0] align_exp;
  reg [DIFF_W-1:0] align_a_shift;
  reg [DIFF_W-1:0] align_b_shift;
  reg [AW-1:0] align_a;
  reg [AW-1:0] align_b;

  always @(*) begin
    if (a_zero) begin
      align_exp = b_exp;
    end else if (b_zero || $signed(a_exp) >= $signed(b_exp)) begin
      align_exp = a_exp;
    end else begin
      align_exp = b_exp;
    end
    align_a_shift = {align_exp[CUM_EXP_W-1], align_exp} - {a_exp[CUM_EXP_W-1], a_exp};
    align_b_shift = {align_exp[CUM_EXP_W-1], align_exp} - {b_exp[CUM_EXP_W-1], b_exp};
    if (align_a_shift > SHIFT_MAX) begin
      align_a_shift = SHIFT_MAX;
    end
    if (align_b_shift > SHIFT_MAX) begin
      align_b_shift = SHIFT_MAX;
    end
    align_a = $signed({a_mant[M-1], a_mant, {M{1'b0}}}) >>> align_a_shift;
    align_b = $signed({b_signed, {M{1'b0}}}) >>> align_b_shift;
    if (a_zero) begin
      align_a = {AW{1'b0}};
    end
    if (b_zero) begin
      align_b = {AW{1'b0}};
    end
  end

  reg a1_valid;
  reg [CUM_REG_W-1:0] a1_dst;
  reg [AW-1:0] a1_a;
  reg [AW-1:0] a1_b;
  reg [CUM_XEXP_W-1:0] a1_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
    end else begin
      a1_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    a1_dst <= in_dst;
    if (in_raw) begin
      a1_a <= {in_raw_value[CUM_PROD_W-1], in_raw_value};
      a1_b <= {AW{1'b0}};
      a1_exp <= in_raw_exp;
    end else begin
      a1_a <= align_a;
      a1_b <= align_b;
      a1_exp <= {{CUM_XEXP_W - CUM_EXP_W{align_exp[CUM_EXP_W-1]}}, align_exp} - 10'sd16;
    end
  end

  // a2: sum
  reg a2_valid;
  reg [CUM_REG_W-1:0] a2_dst;
  reg [CUM_RAW_W-1:0] a2_sum;
  reg [CUM_XEXP_W-1:0] a2_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
    end else begin
      a2_valid <= a1_valid;
    end
  end

  always @(posedge clk) begin
    a2_dst <= a1_dst;
    a2_sum <= {a1_a[AW-1], a1_a} + {a1_b[AW-1], a1_b};
    a2_exp <= a1_exp;
  end

  // a3: normalize into the register file
  wire [M-1:0] norm_mant;
  wire [CUM_EXP_W-1:0] norm_exp;

  tkd_cum_norm u_norm (
      .raw(a2_sum),
      .raw_exp(a2_exp),
      .mant(norm_mant),
      .expo(norm_exp)
  );

  assign out_valid = a2_valid;
  assign out_dst   = a2_dst;
  assign out_value = {norm_exp, norm_mant};

endmodule
