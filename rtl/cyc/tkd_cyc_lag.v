module tkd_cyc_lag (
    clk,
    rst_n,
    clear,
    in_valid,
    in_last,
    in_data,
    in_raw,
    out_valid,
    out_re,
    out_im
);

  `include "tkd_defs.vh"
  `include "tkd_cyc_defs.vh"

  localparam PROD_W = 2 * CYC_SMP_W;
  localparam LOW_W = 16;
  localparam PROD_HI_W = PROD_W - LOW_W;
  localparam TERM_LO_W = LOW_W + 2;
  localparam TERM_HI_W = PROD_HI_W + 1;
  localparam PAIR_LO_W = TERM_LO_W + 1;
  localparam PAIR_HI_W = TERM_HI_W + 1;
  localparam CARRY_W = 4;
  localparam SUM_LO_W = LOW_W + CARRY_W;
  localparam HIGH_W = CYC_R1_W - LOW_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_last;
  input wire [2*TKD_CPX_W-1:0] in_data;
  input wire [2*TKD_CPX_W-1:0] in_raw;
  output reg out_valid;
  output wire [CYC_R1_W-1:0] out_re;
  output wire [CYC_R1_W-1:0] out_im;

  integer part;

  wire signed [CYC_SMP_W-1:0] even_re = in_data[0+:CYC_SMP_W];
  wire signed [CYC_SMP_W-1:0] even_im = in_data[CYC_SMP_W+:CYC_SMP_W];
  wire signed [CYC_SMP_W-1:0] odd_re = in_data[TKD_CPX_W+:CYC_SMP_W];
  wire signed [CYC_SMP_W-1:0] odd_im = in_data[TKD_CPX_W+CYC_SMP_W+:CYC_SMP_W];
  wire signed [CYC_SMP_W-1:0] prev_re = in_raw[0+:CYC_SMP_W];
  wire signed [CYC_SMP_W-1:0] prev_im = in_raw[CYC_SMP_W+:CYC_SMP_W];
  wire signed [CYC_SMP_W-1:0] raw_re = in_raw[TKD_CPX_W+:CYC_SMP_W];
  wire signed [CYC_SMP_W-1:0] raw_im = in_raw[TKD_CPX_W+CYC_SMP_W+:CYC_SMP_W];

  // v(n) conj(x(n-1)) for n = 2m and 2m + 1
  reg signed [PROD_W-1:0] lag_prod_s1[0:7];
  reg [2:0] lag_valid;
  reg [3:0] lag_last;

  always @(posedge clk) begin
    lag_prod_s1[0] <= even_re * prev_re;
    lag_prod_s1[1] <= even_im * prev_im;
    lag_prod_s1[2] <= even_im * prev_re;
    lag_prod_s1[3] <= even_re * prev_im;
    lag_prod_s1[4] <= odd_re * raw_re;
    lag_prod_s1[5] <= odd_im * raw_im;
    lag_prod_s1[6] <= odd_im * raw_re;
    lag_prod_s1[7] <= odd_re * raw_im;
  end

  // products stay split at bit 16 until the accumulator, as a signed upper
  // part and an unsigned lower part, so that no adder exceeds 32 bits
  function signed [TERM_LO_W-1:0] low_of;
    input [LOW_W-1:0] part_value;
    begin
      low_of = {{(TERM_LO_W - LOW_W) {1'b0}}, part_value};
    end
  endfunction

  function signed [TERM_HI_W-1:0] high_of;
    input [PROD_HI_W-1:0] part_value;
    begin
      high_of = {part_value[PROD_HI_W-1], part_value};
    end
  endfunction

  reg signed [TERM_LO_W-1:0] lag_term_lo_s2[0:3];
  reg signed [TERM_HI_W-1:0] lag_term_hi_s2[0:3];
  reg signed [PAIR_LO_W-1:0] lag_pair_lo_s3[0:1];
  reg signed [PAIR_HI_W-1:0] lag_pair_hi_s3[0:1];

  always @(posedge clk) begin
    lag_term_lo_s2[0] <= low_of(lag_prod_s1[0][LOW_W-1:0]) + low_of(lag_prod_s1[1][LOW_W-1:0]);
    lag_term_lo_s2[1] <= low_of(lag_prod_s1[2][LOW_W-1:0]) - low_of(lag_prod_s1[3][LOW_W-1:0]);
    lag_term_lo_s2[2] <= low_of(lag_prod_s1[4][LOW_W-1:0]) + low_of(lag_prod_s1[5][LOW_W-1:0]);
    lag_term_lo_s2[3] <= low_of(lag_prod_s1[6][LOW_W-1:0]) - low_of(lag_prod_s1[7][LOW_W-1:0]);
    lag_term_hi_s2[0] <= high_of(lag_prod_s1[0][PROD_W-1:LOW_W]) + high_of(lag_prod_s1[1][PROD_W-1:LOW_W]);
    lag_term_hi_s2[1] <= high_of(lag_prod_s1[2][PROD_W-1:LOW_W]) - high_of(lag_prod_s1[3][PROD_W-1:LOW_W]);
    lag_term_hi_s2[2] <= high_of(lag_prod_s1[4][PROD_W-1:LOW_W]) + high_of(lag_prod_s1[5][PROD_W-1:LOW_W]);
    lag_term_hi_s2[3] <= high_of(lag_prod_s1[6][PROD_W-1:LOW_W]) - high_of(lag_prod_s1[7][PROD_W-1:LOW_W]);
    for (part = 0; part < 2; part = part + 1) begin
      lag_pair_lo_s3[part] <= {lag_term_lo_s2[part][TERM_LO_W-1], lag_term_lo_s2[part]}
          + {lag_term_lo_s2[part+2][TERM_LO_W-1], lag_term_lo_s2[part+2]};
      lag_pair_hi_s3[part] <= {lag_term_hi_s2[part][TERM_HI_W-1], lag_term_hi_s2[part]}
          + {lag_term_hi_s2[part+2][TERM_HI_W-1], lag_term_hi_s2[part+2]};
    end
  end

  // 46-bit sums, the signed carry of the low 16 bits taken a cycle later
  reg [SUM_LO_W-1:0] lag_low[0:1];
  reg [HIGH_W-1:0] lag_high[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_valid <= 3'd0;
      lag_last  <= 4'd0;
      out_valid <= 1'b0;
      for (part = 0; part < 2; part = part + 1) begin
        lag_low[part]  <= {SUM_LO_W{1'b0}};
        lag_high[part] <= {HIGH_W{1'b0}};
      end
    end else if (clear) begin
      lag_valid <= 3'd0;
      lag_last  <= 4'd0;
      out_valid <= 1'b0;
      for (part = 0; part < 2; part = part + 1) begin
        lag_low[part]  <= {SUM_LO_W{1'b0}};
        lag_high[part] <= {HIGH_W{1'b0}};
      end
    end else begin
      lag_valid <= {lag_valid[1:0], in_valid};
      lag_last  <= {lag_last[2:0], in_valid && in_last};
      for (part = 0; part < 2; part = part + 1) begin
        if (lag_valid[2]) begin
          lag_low[part] <= {{CARRY_W{1'b0}}, lag_low[part][LOW_W-1:0]}
              + {{(SUM_LO_W - PAIR_LO_W) {lag_pair_lo_s3[part][PAIR_LO_W-1]}}, lag_pair_lo_s3[part]};
          lag_high[part] <= lag_high[part]
              + {{(HIGH_W - PAIR_HI_W) {lag_pair_hi_s3[part][PAIR_HI_W-1]}}, lag_pair_hi_s3[part]}
              + {{(HIGH_W - CARRY_W) {lag_low[part][SUM_LO_W-1]}}, lag_low[part][SUM_LO_W-1:LOW_W]};
        end else if (lag_last[3]) begin
          lag_low[part]  <= {{CARRY_W{1'b0}}, lag_low[part][LOW_W-1:0]};
          lag_high[part] <= lag_high[part]
              + {{(HIGH_W - CARRY_W) {lag_low[part][SUM_LO_W-1]}}, lag_low[part][SUM_LO_W-1:LOW_W]};
        end
      end
      if (lag_last[3]) begin
        out_valid <= 1'b1;
      end
    end
  end

  assign out_re = {lag_high[0], lag_low[0][LOW_W-1:0]};
  assign out_im = {lag_high[1], lag_low[1][LOW_W-1:0]};

endmodule
