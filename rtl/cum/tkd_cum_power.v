module tkd_cum_power (
    clk,
    rst_n,
    in_valid,
    in_side,
    in_re,
    in_im,
    out_valid,
    out_side,
    out_terms,
    out_lag_high
);

  `include "tkd_defs.vh"
  `include "tkd_cum_defs.vh"

  parameter SIDE_W = 8;
  parameter SIDE_ADD = 7;
  parameter SIDE_FIRST = 6;

  localparam W = CUM_TERM_W;
  localparam PW = CUM_PROD_W;
  localparam SW = CUM_SUM_W;
  localparam STAGES = 9;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [SIDE_W-1:0] in_side;
  input wire [W-1:0] in_re;
  input wire [W-1:0] in_im;
  output wire out_valid;
  output wire [SIDE_W-1:0] out_side;
  output wire [CUM_TERMS*W-1:0] out_terms;
  output wire [2*CUM_LAG_HIGH_W-1:0] out_lag_high;

  function [W-1:0] rnd_sat;
    input [SW-1:0] value;
    reg [SW-1:0] rounded;
    begin
      rounded = ($signed(value) + 33'sd16384) >>> 15;
      if ($signed(rounded) > 33'sd32767) begin
        rnd_sat = 16'h7fff;
      end else if ($signed(rounded) < -33'sd32768) begin
        rnd_sat = 16'h8000;
      end else begin
        rnd_sat = rounded[W-1:0];
      end
    end
  endfunction

  function [PW-1:0] smul;
    input [W-1:0] a;
    input [W-1:0] b;
    begin
      smul = $signed(a) * $signed(b);
    end
  endfunction

  function [SW-1:0] sext;
    input [PW-1:0] a;
    begin
      sext = {a[PW-1], a};
    end
  endfunction

  // valid and side data
  reg [STAGES-1:0] pw_valid;
  reg [SIDE_W-1:0] pw_side[0:STAGES-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_valid <= {STAGES{1'b0}};
    end else begin
      pw_valid <= {pw_valid[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    pw_side[0] <= in_side;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      pw_side[stage] <= pw_side[stage-1];
    end
  end

  // p2 and q products
  reg [PW-1:0] s1_rr;
  reg [PW-1:0] s1_ii;
  reg [PW-1:0] s1_ri;

  always @(posedge clk) begin
    s1_rr <= smul(in_re, in_re);
    s1_ii <= smul(in_im, in_im);
    s1_ri <= smul(in_re, in_im);
  end

  reg [SW-1:0] s2_p2_re;
  reg [SW-1:0] s2_p2_im;
  reg [SW-1:0] s2_q;

  always @(posedge clk) begin
    s2_p2_re <= sext(s1_rr) - sext(s1_ii);
    s2_p2_im <= {s1_ri, 1'b0};
    s2_q <= sext(s1_rr) + sext(s1_ii);
  end

  reg [W-1:0] s3_p2_re;
  reg [W-1:0] s3_p2_im;
  reg [W-1:0] s3_q;

  always @(posedge clk) begin
    s3_p2_re <= rnd_sat(s2_p2_re);
    s3_p2_im <= rnd_sat(s2_p2_im);
    s3_q <= rnd_sat(s2_q);
  end

  // p4, m41 and q2 products
  reg [PW-1:0] s4_rr;
  reg [PW-1:0] s4_ii;
  reg [PW-1:0] s4_ri;
  reg [PW-1:0] s4_m41_re;
  reg [PW-1:0] s4_m41_im;
  reg [PW-1:0] s4_qq;
  reg [W-1:0] s4_p2_re;
  reg [W-1:0] s4_p2_im;
  reg [W-1:0] s4_q;

  always @(posedge clk) begin
    s4_rr <= smul(s3_p2_re, s3_p2_re);
    s4_ii <= smul(s3_p2_im, s3_p2_im);
    s4_ri <= smul(s3_p2_re, s3_p2_im);
    s4_m41_re <= smul(s3_p2_re, s3_q);
    s4_m41_im <= smul(s3_p2_im, s3_q);
    s4_qq <= smul(s3_q, s3_q);
    s4_p2_re <= s3_p2_re;
    s4_p2_im <= s3_p2_im;
    s4_q <= s3_q;
  end

  reg [SW-1:0] s5_p4_re;
  reg [SW-1:0] s5_p4_im;
  reg [PW-1:0] s5_m41_re;
  reg [PW-1:0] s5_m41_im;
  reg [PW-1:0] s5_qq;
  reg [W-1:0] s5_p2_re;
  reg [W-1:0] s5_p2_im;
  reg [W-1:0] s5_q;

  always @(posedge clk) begin
    s5_p4_re <= sext(s4_rr) - sext(s4_ii);
    s5_p4_im <= {s4_ri, 1'b0};
    s5_m41_re <= s4_m41_re;
    s5_m41_im <= s4_m41_im;
    s5_qq <= s4_qq;
    s5_p2_re <= s4_p2_re;
    s5_p2_im <= s4_p2_im;
    s5_q <= s4_q;
  end

  reg [W-1:0] s6_p4_re;
  reg [W-1:0] s6_p4_im;
  reg [W-1:0] s6_m41_re;
  reg [W-1:0] s6_m41_im;
  reg [W-1:0] s6_q2;
  reg [W-1:0] s6_p2_re;
  reg [W-1:0] s6_p2_im;
  reg [W-1:0] s6_q;

  always @(posedge clk) begin
    s6_p4_re <= rnd_sat(s5_p4_re);
    s6_p4_im <= rnd_sat(s5_p4_im);
    s6_m41_re <= rnd_sat(sext(s5_m41_re));
    s6_m41_im <= rnd_sat(sext(s5_m41_im));
    s6_q2 <= rnd_sat(sext(s5_qq));
    s6_p2_re <= s5_p2_re;
    s6_p2_im <= s5_p2_im;
    s6_q <= s5_q;
  end

  // p6, q3 and p8 products
  reg [PW-1:0] s7_p6_rr;
  reg [PW-1:0] s7_p6_ii;
  reg [PW-1:0] s7_p6_ri;
  reg [PW-1:0] s7_p6_ir;
  reg [PW-1:0] s7_q3;
  reg [PW-1:0] s7_p8_rr;
  reg [PW-1:0] s7_p8_ii;
  reg [PW-1:0] s7_p8_ri;
  reg [5*W-1:0] s7_keep;

  always @(posedge clk) begin
    s7_p6_rr <= smul(s6_p4_re, s6_p2_re);
    s7_p6_ii <= smul(s6_p4_im, s6_p2_im);
    s7_p6_ri <= smul(s6_p4_re, s6_p2_im);
    s7_p6_ir <= smul(s6_p4_im, s6_p2_re);
    s7_q3 <= smul(s6_q2, s6_q);
    s7_p8_rr <= smul(s6_p4_re, s6_p4_re);
    s7_p8_ii <= smul(s6_p4_im, s6_p4_im);
    s7_p8_ri <= smul(s6_p4_re, s6_p4_im);
    s7_keep <= {s6_p4_re, s6_p4_im, s6_m41_re, s6_m41_im, s6_q2};
  end

  reg [SW-1:0] s8_p6_re;
  reg [SW-1:0] s8_p6_im;
  reg [PW-1:0] s8_q3;
  reg [SW-1:0] s8_p8_re;
  reg [SW-1:0] s8_p8_im;
  reg [5*W-1:0] s8_keep;
  reg [3*W-1:0] s8_low;
  reg [3*W-1:0] s7_low;

  always @(posedge clk) begin
    s7_low <= {s6_p2_re, s6_p2_im, s6_q};
    s8_p6_re <= sext(s7_p6_rr) - sext(s7_p6_ii);
    s8_p6_im <= sext(s7_p6_ri) + sext(s7_p6_ir);
    s8_q3 <= s7_q3;
    s8_p8_re <= sext(s7_p8_rr) - sext(s7_p8_ii);
    s8_p8_im <= {s7_p8_ri, 1'b0};
    s8_keep <= s7_keep;
    s8_low <= s7_low;
  end

  // lag terms against the four symbols before, aligned with the powers of stage 9
  wire [CUM_LAG_TERM_W-1:0] s9_l2;
  wire [CUM_LAG_TERM_W-1:0] s9_l4;

  tkd_cum_lag u_lag (
      .clk(clk),
      .in_valid(pw_valid[5]),
      .in_lane(pw_side[5][TKD_LANE_W-1:0]),
      .in_add(pw_side[5][SIDE_ADD]),
      .in_first(pw_side[5][SIDE_FIRST]),
      .in_p2_re(s6_p2_re),
      .in_p2_im(s6_p2_im),
      .in_p4_re(s6_p4_re),
      .in_p4_im(s6_p4_im),
      .out_l2(s9_l2),
      .out_l4(s9_l4)
  );

  reg [(CUM_TERMS-2)*W-1:0] s9_terms;

  always @(posedge clk) begin
    s9_terms[CUM_T_P2_RE*W+:W] <= s8_low[2*W+:W];
    s9_terms[CUM_T_P2_IM*W+:W] <= s8_low[W+:W];
    s9_terms[CUM_T_Q*W+:W] <= s8_low[0+:W];
    s9_terms[CUM_T_P4_RE*W+:W] <= s8_keep[4*W+:W];
    s9_terms[CUM_T_P4_IM*W+:W] <= s8_keep[3*W+:W];
    s9_terms[CUM_T_M41_RE*W+:W] <= s8_keep[2*W+:W];
    s9_terms[CUM_T_M41_IM*W+:W] <= s8_keep[W+:W];
    s9_terms[CUM_T_Q2*W+:W] <= s8_keep[0+:W];
    s9_terms[CUM_T_P6_RE*W+:W] <= rnd_sat(s8_p6_re);
    s9_terms[CUM_T_P6_IM*W+:W] <= rnd_sat(s8_p6_im);
    s9_terms[CUM_T_Q3*W+:W] <= rnd_sat(sext(s8_q3));
    s9_terms[CUM_T_P8_RE*W+:W] <= rnd_sat(s8_p8_re);
    s9_terms[CUM_T_P8_IM*W+:W] <= rnd_sat(s8_p8_im);
  end

  assign out_valid = pw_valid[STAGES-1];
  assign out_side  = pw_side[STAGES-1];
  assign out_terms = {s9_l4[W-1:0], s9_l2[W-1:0], s9_terms};
  assign out_lag_high = {s9_l4[CUM_LAG_TERM_W-1:W], s9_l2[CUM_LAG_TERM_W-1:W]};

endmodule
