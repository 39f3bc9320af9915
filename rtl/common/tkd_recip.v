module tkd_recip #(
    parameter IN_W  = 24,
    parameter TAG_W = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [ IN_W-1:0] in_x,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire             out_zero,
    output wire [     15:0] out_mant,
    output wire [      5:0] out_exp
);

  localparam NORM_W = 24;
  localparam PAD_W = 32;
  localparam GROUP_W = 8;
  localparam LZ_W = 5;
  localparam MANT_W = 16;
  localparam EST_W = MANT_W + 1;
  localparam EXP_W = 6;
  localparam SEED_INDEX_W = 9;
  localparam SEED_W = 12;
  localparam HALF_W = 12;
  localparam ERR_LSB = 11;
  localparam ERR_W = 16;
  localparam FRAC_W = 4;
  localparam QUOT_SHIFT = 20 - FRAC_W;
  localparam SUM_W = 32;
  localparam STAGES = 10;
  localparam EXP_BASE = MANT_W - 1 + IN_W;

  function [2:0] lz8;
    input [GROUP_W-1:0] value;
    begin
      casez (value)
        8'b1???????: lz8 = 3'd0;
        8'b01??????: lz8 = 3'd1;
        8'b001?????: lz8 = 3'd2;
        8'b0001????: lz8 = 3'd3;
        8'b00001???: lz8 = 3'd4;
        8'b000001??: lz8 = 3'd5;
        8'b0000001?: lz8 = 3'd6;
        default:     lz8 = 3'd7;
      endcase
    end
  endfunction

  integer              stage;

  // arrays and vectors are indexed by the stage that holds the value
  reg     [  STAGES:1] recip_valid;
  reg     [ TAG_W-1:0] recip_tag   [1:STAGES];
  reg     [  STAGES:1] recip_zero;
  reg     [ EXP_W-1:0] recip_exp   [     2:9];
  reg     [STAGES-1:3] recip_pow2;
  reg     [NORM_W-1:0] recip_a     [     2:7];
  reg     [SEED_W-1:0] recip_seed  [     3:6];
  reg     [ EST_W-1:0] recip_est   [     7:9];

  // valid chain
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_valid <= {STAGES{1'b0}};
    end else begin
      recip_valid <= {recip_valid[STAGES-1:1], in_valid};
    end
  end

  // side data
  always @(posedge clk) begin
    recip_tag[1] <= in_tag;
    recip_zero <= {recip_zero[STAGES-1:1], in_x == {IN_W{1'b0}}};
    recip_pow2[STAGES-1:4] <= recip_pow2[STAGES-2:3];
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      recip_tag[stage] <= recip_tag[stage-1];
    end
    for (stage = 3; stage <= 9; stage = stage + 1) begin
      recip_exp[stage] <= recip_exp[stage-1];
    end
    for (stage = 3; stage <= 7; stage = stage + 1) begin
      recip_a[stage] <= recip_a[stage-1];
    end
    for (stage = 4; stage <= 6; stage = stage + 1) begin
      recip_seed[stage] <= recip_seed[stage-1];
    end
    recip_est[8] <= recip_est[7];
    recip_est[9] <= recip_est[8];
  end

  // s1 leading zeros
  wire [PAD_W-1:0] recip_x_pad = {in_x, {(PAD_W - IN_W) {1'b0}}};
  reg  [ LZ_W-1:0] recip_lz_s1;
  reg  [ IN_W-1:0] recip_x_s1;

  always @(posedge clk) begin
    recip_x_s1 <= in_x;
    if (recip_x_pad[31:24] != 8'd0) begin
      recip_lz_s1 <= {2'd0, lz8(recip_x_pad[31:24])};
    end else if (recip_x_pad[23:16] != 8'd0) begin
      recip_lz_s1 <= {2'd1, lz8(recip_x_pad[23:16])};
    end else if (recip_x_pad[15:8] != 8'd0) begin
      recip_lz_s1 <= {2'd2, lz8(recip_x_pad[15:8])};
    end else begin
      recip_lz_s1 <= {2'd3, lz8(recip_x_pad[7:0])};
    end
  end

  // s2 normalize
  wire [IN_W-1:0] recip_xn = recip_x_s1 << recip_lz_s1;

  always @(posedge clk) begin
    recip_exp[2] <= EXP_BASE[EXP_W-1:0] - {{(EXP_W - LZ_W) {1'b0}}, recip_lz_s1};
  end

  generate
    if (IN_W < NORM_W) begin : g_align
      always @(posedge clk) begin
        recip_a[2] <= {recip_xn, {(NORM_W - IN_W) {1'b0}}};
      end
    end else begin : g_full
      always @(posedge clk) begin
        recip_a[2] <= recip_xn;
      end
    end
  endgenerate

  // s3 seed
  wire [SEED_W-1:0] recip_seed_lookup;

  tkd_recip_seed u_seed (
      .index(recip_a[2][NORM_W-2-:SEED_INDEX_W]),
      .seed (recip_seed_lookup)
  );

  always @(posedge clk) begin
    recip_seed[3] <= recip_seed_lookup;
    recip_pow2[3] <= recip_a[2][NORM_W-2:0] == {(NORM_W - 1) {1'b0}};
  end

  // s4 a times seed, two partial products
  reg [HALF_W+SEED_W-1:0] recip_seed_hi_s4;
  reg [HALF_W+SEED_W-1:0] recip_seed_lo_s4;

  always @(posedge clk) begin
    recip_seed_hi_s4 <= recip_a[3][NORM_W-1:HALF_W] * recip_seed[3];
    recip_seed_lo_s4 <= recip_a[3][HALF_W-1:0] * recip_seed[3];
  end

  // s5 a times seed minus 2^35, kept modulo 2^32 because it is small
  reg [SUM_W-1:0] recip_err_s5;

  always @(posedge clk) begin
    recip_err_s5 <= {recip_seed_hi_s4[SUM_W-HALF_W-1:0], {HALF_W{1'b0}}}
        + {{(SUM_W - HALF_W - SEED_W) {1'b0}}, recip_seed_lo_s4};
  end

  // s6 newton-raphson correction term
  reg signed [SEED_W+ERR_W:0] recip_quot_s6;

  always @(posedge clk) begin
    recip_quot_s6 <= $signed({1'b0, recip_seed[5]}) *
        $signed(recip_err_s5[ERR_LSB+ERR_W-1:ERR_LSB]);
  end

  // s7 estimate, within one of the exact quotient
  localparam SCALED_W = MANT_W + FRAC_W + 1;
  wire signed [SCALED_W-1:0] recip_scaled = $signed(
      {1'b0, recip_seed[6], {(MANT_W - SEED_W) {1'b0}}, 1'b1, {(FRAC_W - 1) {1'b0}}}
  ) - $signed(
      {{(SCALED_W - (SEED_W + ERR_W + 1 - QUOT_SHIFT)) {recip_quot_s6[SEED_W+ERR_W]}},
       recip_quot_s6[SEED_W+ERR_W:QUOT_SHIFT]}
  );

  always @(posedge clk) begin
    recip_est[7] <= recip_scaled[SCALED_W-1:FRAC_W];
  end

  // s8 a times estimate, two partial products
  reg [HALF_W+EST_W-1:0] recip_est_hi_s8;
  reg [HALF_W+EST_W-1:0] recip_est_lo_s8;

  always @(posedge clk) begin
    recip_est_hi_s8 <= recip_a[7][NORM_W-1:HALF_W] * recip_est[7];
    recip_est_lo_s8 <= recip_a[7][HALF_W-1:0] * recip_est[7];
  end

  // s9 a times estimate, modulo 2^32 since 2^39 minus it is small
  reg [SUM_W-1:0] recip_prod_s9;

  always @(posedge clk) begin
    recip_prod_s9 <= {recip_est_hi_s8[SUM_W-HALF_W-1:0], {HALF_W{1'b0}}}
        + {{(SUM_W - HALF_W - EST_W) {1'b0}}, recip_est_lo_s8};
  end

  // s10 the estimate is the quotient or one above it, one above when
  // 2^39 - a * est is negative
  wire              recip_over = !recip_prod_s9[SUM_W-1] && (recip_prod_s9 != {SUM_W{1'b0}});
  wire [ EST_W-1:0] recip_est_dec = recip_est[9] - 1'b1;
  reg  [MANT_W-1:0] recip_mant_s10;
  reg  [ EXP_W-1:0] recip_exp_s10;

  always @(posedge clk) begin
    if (recip_zero[9]) begin
      recip_mant_s10 <= {MANT_W{1'b0}};
      recip_exp_s10  <= {EXP_W{1'b0}};
    end else if (recip_pow2[9]) begin
      recip_mant_s10 <= {1'b1, {(MANT_W - 1) {1'b0}}};
      recip_exp_s10  <= recip_exp[9] - 1'b1;
    end else begin
      recip_mant_s10 <= recip_over ? recip_est_dec[MANT_W-1:0] : recip_est[9][MANT_W-1:0];
      recip_exp_s10  <= recip_exp[9];
    end
  end

  // bits above 2^32 and below the rounding point are dropped on purpose
  wire recip_unused = &{
    1'b0,
    recip_seed_hi_s4[HALF_W+SEED_W-1:SUM_W-HALF_W],
    recip_err_s5[SUM_W-1:ERR_LSB+ERR_W],
    recip_err_s5[ERR_LSB-1:0],
    recip_quot_s6[QUOT_SHIFT-1:0],
    recip_scaled[FRAC_W-1:0],
    recip_est_hi_s8[HALF_W+EST_W-1:SUM_W-HALF_W],
    recip_est_dec[EST_W-1],
    recip_est[9][EST_W-1]
  };

  assign out_valid = recip_valid[STAGES];
  assign out_tag   = recip_tag[STAGES];
  assign out_zero  = recip_zero[STAGES];
  assign out_mant  = recip_mant_s10;
  assign out_exp   = recip_exp_s10;

endmodule
