module tkd_cum_mul (
    clk,
    rst_n,
    in_valid,
    in_dst,
    in_a,
    in_b,
    out_valid,
    out_dst,
    out_value
);

  `include "tkd_cum_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [CUM_REG_W-1:0] in_dst;
  input wire [CUM_VAL_W-1:0] in_a;
  input wire [CUM_VAL_W-1:0] in_b;
  output wire out_valid;
  output wire [CUM_REG_W-1:0] out_dst;
  output wire [CUM_VAL_W-1:0] out_value;

  // m1: product and exponent sum
  reg m1_valid;
  reg [CUM_REG_W-1:0] m1_dst;
  reg [CUM_PROD_W-1:0] m1_product;
  reg [CUM_XEXP_W-1:0] m1_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    m1_dst <= in_dst;
    m1_product <= $signed(in_a[CUM_MANT_W-1:0]) * $signed(in_b[CUM_MANT_W-1:0]);
    m1_exp <= {{CUM_XEXP_W - CUM_EXP_W{in_a[CUM_VAL_W-1]}}, in_a[CUM_VAL_W-1:CUM_MANT_W]}
        + {{CUM_XEXP_W - CUM_EXP_W{in_b[CUM_VAL_W-1]}}, in_b[CUM_VAL_W-1:CUM_MANT_W]};
  end

  // m2: normalize into the register file
  wire [CUM_MANT_W-1:0] norm_mant;
  wire [CUM_EXP_W-1:0] norm_exp;

  tkd_cum_norm u_norm (
      .raw({{CUM_RAW_W - CUM_PROD_W{m1_product[CUM_PROD_W-1]}}, m1_product}),
      .raw_exp(m1_exp),
      .mant(norm_mant),
      .expo(norm_exp)
  );

  assign out_valid = m1_valid;
  assign out_dst   = m1_dst;
  assign out_value = {norm_exp, norm_mant};

endmodule
