module tkd_cyc_gen (
    clk,
    rst_n,
    clear,
    clen,
    in_valid,
    in_tag,
    in_mark,
    in_data,
    gen_k,
    gen_k_valid,
    out_valid,
    out_first,
    out_a,
    out_b
);

  `include "tkd_defs.vh"
  `include "tkd_cyc_defs.vh"

  localparam PROD_W = 2 * CYC_SMP_W;
  localparam WIDE_W = PROD_W + 1;
  localparam P1_STAGES = 3;
  localparam LEVEL_W = CYC_SMP_W - 1;
  localparam LEVEL_COUNT_W = 5;
  localparam SQUARE_STAGES = 3;
  localparam BITLEN_W = 5;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [TKD_CLEN_W-1:0] clen;
  input wire in_valid;
  input wire [CYC_TAG_W-1:0] in_tag;
  input wire in_mark;
  input wire [2*TKD_CPX_W-1:0] in_data;
  output reg [CYC_K_W-1:0] gen_k;
  output reg gen_k_valid;
  output wire out_valid;
  output wire out_first;
  output wire [2*TKD_CPX_W-1:0] out_a;
  output wire [2*TKD_CPX_W-1:0] out_b;

  integer stage;
  genvar smp;

  function [CYC_SMP_W-1:0] sat16;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > 32767) begin
        sat16 = 16'h7fff;
      end else if (value < -32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[CYC_SMP_W-1:0];
      end
    end
  endfunction

  function [CYC_SMP_W-1:0] shift_sat;
    input [CYC_SMP_W-1:0] value;
    input [CYC_K_W-1:0] amount;
    reg signed [CYC_SMP_W+7-1:0] wide;
    begin
      wide = {{7{value[CYC_SMP_W-1]}}, value} <<< amount;
      if (wide > 32767) begin
        shift_sat = 16'h7fff;
      end else if (wide < -32768) begin
        shift_sat = 16'h8000;
      end else begin
        shift_sat = wide[CYC_SMP_W-1:0];
      end
    end
  endfunction

  // widest part of the first pairs of pass 1
  reg [LEVEL_COUNT_W-1:0] level_count;
  reg [LEVEL_W-1:0] level_bits;
  reg [CYC_K_W-1:0] first_k;

  wire level_take = in_valid && in_tag == CYC_TAG_PASS1 && level_count != CYC_LEVEL_PAIRS;
  wire [LEVEL_W-1:0] level_pair = magnitude_bits(in_data[0+:CYC_SMP_W])
      | magnitude_bits(in_data[CYC_SMP_W+:CYC_SMP_W]) | magnitude_bits(in_data[TKD_CPX_W+:CYC_SMP_W])
      | magnitude_bits(in_data[TKD_CPX_W+CYC_SMP_W+:CYC_SMP_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_count <= {LEVEL_COUNT_W{1'b0}};
      level_bits  <= {LEVEL_W{1'b0}};
      first_k     <= {CYC_K_W{1'b0}};
    end else if (clear) begin
      level_count <= {LEVEL_COUNT_W{1'b0}};
      level_bits  <= {LEVEL_W{1'b0}};
      first_k     <= {CYC_K_W{1'b0}};
    end else begin
      if (level_take) begin
        level_count <= level_count + 1'b1;
        level_bits  <= level_bits | level_pair;
      end
      first_k <= first_exponent(level_bits);
    end
  end

  // bits of the magnitude, so that their length is the least n with -2^n <= x < 2^n
  function [LEVEL_W-1:0] magnitude_bits;
    input [CYC_SMP_W-1:0] value;
    begin
      magnitude_bits = value[LEVEL_W-1:0] ^ {LEVEL_W{value[CYC_SMP_W-1]}};
    end
  endfunction

  // k1 = clamp(13 - bitlen, 0, 7)
  function [CYC_K_W-1:0] first_exponent;
    input [LEVEL_W-1:0] bits;
    integer bit_index;
    reg [3:0] length;
    reg [3:0] room;
    begin
      length = 4'd0;
      for (bit_index = 0; bit_index < LEVEL_W; bit_index = bit_index + 1) begin
        if (bits[bit_index]) begin
          length = bit_index[3:0] + 1'b1;
        end
      end
      room = 4'd13 - length;
      if (length >= 4'd13) begin
        first_exponent = {CYC_K_W{1'b0}};
      end else if (room > 4'd7) begin
        first_exponent = 3'd7;
      end else begin
        first_exponent = room[CYC_K_W-1:0];
      end
    end
  endfunction

  // pairs wait in the level line until the exponent of pass 1 is known. The
  // last slot holds each pair twice, scaled for pass 1 and raw for pass 2.
  reg [2*TKD_CPX_W-1:0] lead_data[0:CYC_LEVEL_LEAD-2];
  reg [CYC_TAG_W-1:0] lead_tag[0:CYC_LEVEL_LEAD-1];
  reg lead_mark[0:CYC_LEVEL_LEAD-1];
  reg [2*TKD_CPX_W-1:0] line_data;
  reg [2*TKD_CPX_W-1:0] line_scaled;

  always @(posedge clk) begin
    if (in_valid) begin
      lead_data[0] <= in_data;
      for (stage = 1; stage < CYC_LEVEL_LEAD - 1; stage = stage + 1) begin
        lead_data[stage] <= lead_data[stage-1];
      end
      line_data <= lead_data[CYC_LEVEL_LEAD-2];
      for (stage = 0; stage < 4; stage = stage + 1) begin
        line_scaled[stage*CYC_SMP_W+:CYC_SMP_W] <= shift_sat(
            lead_data[CYC_LEVEL_LEAD-2][stage*CYC_SMP_W+:CYC_SMP_W], first_k
        );
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < CYC_LEVEL_LEAD; stage = stage + 1) begin
        lead_tag[stage]  <= CYC_TAG_NONE;
        lead_mark[stage] <= 1'b0;
      end
    end else if (clear) begin
      for (stage = 0; stage < CYC_LEVEL_LEAD; stage = stage + 1) begin
        lead_tag[stage]  <= CYC_TAG_NONE;
        lead_mark[stage] <= 1'b0;
      end
    end else if (in_valid) begin
      lead_tag[0]  <= in_tag;
      lead_mark[0] <= in_mark;
      for (stage = 1; stage < CYC_LEVEL_LEAD; stage = stage + 1) begin
        lead_tag[stage]  <= lead_tag[stage-1];
        lead_mark[stage] <= lead_mark[stage-1];
      end
    end
  end

  wire [CYC_TAG_W-1:0] line_tag = lead_tag[CYC_LEVEL_LEAD-1];
  wire line_valid = in_valid && line_tag != CYC_TAG_NONE;
  wire line_mark = lead_mark[CYC_LEVEL_LEAD-1];

  // pass 1 control
  reg [P1_STAGES-1:0] p1_valid;
  reg [P1_STAGES-1:0] p1_first;
  reg [P1_STAGES-1:0] p1_mark;
  reg p1_started;

  wire p1_in = line_valid && line_tag == CYC_TAG_PASS1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid   <= {P1_STAGES{1'b0}};
      p1_first   <= {P1_STAGES{1'b0}};
      p1_mark    <= {P1_STAGES{1'b0}};
      p1_started <= 1'b0;
    end else if (clear) begin
      p1_valid   <= {P1_STAGES{1'b0}};
      p1_first   <= {P1_STAGES{1'b0}};
      p1_mark    <= {P1_STAGES{1'b0}};
      p1_started <= 1'b0;
    end else begin
      p1_valid   <= {p1_valid[P1_STAGES-2:0], p1_in};
      p1_first   <= {p1_first[P1_STAGES-2:0], p1_in && !p1_started};
      p1_mark    <= {p1_mark[P1_STAGES-2:0], p1_in && line_mark};
      p1_started <= p1_started || p1_in;
    end
  end

  // pass 1, |v|^2 and v^2 for both samples
  wire [CYC_SMP_W-1:0] p1_a[0:1];
  wire [CYC_SMP_W-1:0] p1_b_re[0:1];
  wire [CYC_SMP_W-1:0] p1_b_im[0:1];

  generate
    for (smp = 0; smp < 2; smp = smp + 1) begin : g_pass1
      wire signed [CYC_SMP_W-1:0] v_re = line_scaled[smp*TKD_CPX_W+:CYC_SMP_W];
      wire signed [CYC_SMP_W-1:0] v_im = line_scaled[smp*TKD_CPX_W+CYC_SMP_W+:CYC_SMP_W];
      reg signed [PROD_W-1:0] rr_s1;
      reg signed [PROD_W-1:0] ii_s1;
      reg signed [PROD_W-1:0] ri_s1;
      reg signed [WIDE_W-1:0] mag_s2;
      reg signed [WIDE_W-1:0] re_s2;
      reg signed [WIDE_W-1:0] im_s2;
      reg [CYC_SMP_W-1:0] a_s3;
      reg [CYC_SMP_W-1:0] b_re_s3;
      reg [CYC_SMP_W-1:0] b_im_s3;
      wire signed [WIDE_W-1:0] mag_rnd = (mag_s2 + (1 <<< 14)) >>> 15;
      wire signed [WIDE_W-1:0] re_rnd = (re_s2 + (1 <<< 14)) >>> 15;
      wire signed [WIDE_W-1:0] im_rnd = (im_s2 + (1 <<< 14)) >>> 15;

      always @(posedge clk) begin
        rr_s1   <= v_re * v_re;
        ii_s1   <= v_im * v_im;
        ri_s1   <= v_re * v_im;
        mag_s2  <= {rr_s1[PROD_W-1], rr_s1} + {ii_s1[PROD_W-1], ii_s1};
        re_s2   <= {rr_s1[PROD_W-1], rr_s1} - {ii_s1[PROD_W-1], ii_s1};
        im_s2   <= {ri_s1, 1'b0};
        a_s3    <= sat16(mag_rnd);
        b_re_s3 <= sat16(re_rnd);
        b_im_s3 <= sat16(im_rnd);
      end

      assign p1_a[smp]    = a_s3;
      assign p1_b_re[smp] = b_re_s3;
      assign p1_b_im[smp] = b_im_s3;
    end
  endgenerate

  // power sum P and the block exponent
  reg pw_valid_s4;
  reg pw_mark_s4;
  reg [CYC_SMP_W:0] pw_pair_s4;
  reg pw_mark_s5;
  reg [CYC_P_W-1:0] pw_sum;
  reg pw_mark_s6;
  reg [BITLEN_W-1:0] pw_bitlen_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pw_valid_s4 <= 1'b0;
      pw_mark_s4  <= 1'b0;
      pw_mark_s5  <= 1'b0;
      pw_mark_s6  <= 1'b0;
      pw_sum      <= {CYC_P_W{1'b0}};
      gen_k_valid <= 1'b0;
      gen_k       <= {CYC_K_W{1'b0}};
    end else if (clear) begin
      pw_valid_s4 <= 1'b0;
      pw_mark_s4  <= 1'b0;
      pw_mark_s5  <= 1'b0;
      pw_mark_s6  <= 1'b0;
      pw_sum      <= {CYC_P_W{1'b0}};
      gen_k_valid <= 1'b0;
      gen_k       <= {CYC_K_W{1'b0}};
    end else begin
      pw_valid_s4 <= p1_valid[P1_STAGES-1];
      pw_mark_s4  <= p1_mark[P1_STAGES-1];
      pw_mark_s5  <= pw_mark_s4;
      pw_mark_s6  <= pw_mark_s5;
      if (pw_valid_s4) begin
        pw_sum <= pw_sum + {{(CYC_P_W - CYC_SMP_W - 1) {1'b0}}, pw_pair_s4};
      end
      if (pw_mark_s6) begin
        gen_k_valid <= 1'b1;
        gen_k       <= exponent_of(pw_bitlen_s6, clen, first_k);
      end
    end
  end

  always @(posedge clk) begin
    pw_pair_s4   <= {1'b0, p1_a[0]} + {1'b0, p1_a[1]};
    pw_bitlen_s6 <= bit_length(pw_sum);
  end

  function [BITLEN_W-1:0] bit_length;
    input [CYC_P_W-1:0] value;
    integer bit_index;
    begin
      bit_length = {BITLEN_W{1'b0}};
      for (bit_index = 0; bit_index < CYC_P_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_length = bit_index[BITLEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // k = clamp(((13 - L) >> 1) + k1, 0, 7) with L = bitlen - log2(C)
  function [CYC_K_W-1:0] exponent_of;
    input [BITLEN_W-1:0] bitlen;
    input [TKD_CLEN_W-1:0] code;
    input [CYC_K_W-1:0] first;
    reg signed [7:0] twice;
    reg signed [7:0] half;
    begin
      twice = 8'sd24 + $signed({6'd0, code}) - $signed({3'd0, bitlen});
      half  = (twice >>> 1) + $signed({5'd0, first});
      if (half < 0) begin
        exponent_of = {CYC_K_W{1'b0}};
      end else if (half > 7) begin
        exponent_of = 3'd7;
      end else begin
        exponent_of = half[CYC_K_W-1:0];
      end
    end
  endfunction

  // pass 2 waits for k in a fixed delay
  wire p2_in = line_valid && (line_tag == CYC_TAG_PASS2 || line_tag == CYC_TAG_FLUSH);
  localparam P2_STAGES = CYC_KDELAY + 1 + 3 * SQUARE_STAGES;

  reg [P2_STAGES-1:0] p2_valid;
  reg [2*TKD_CPX_W-1:0] p2_delay[0:CYC_KDELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= {P2_STAGES{1'b0}};
    end else if (clear) begin
      p2_valid <= {P2_STAGES{1'b0}};
    end else begin
      p2_valid <= {p2_valid[P2_STAGES-2:0], p2_in};
    end
  end

  always @(posedge clk) begin
    p2_delay[0] <= line_data;
    for (stage = 1; stage < CYC_KDELAY; stage = stage + 1) begin
      p2_delay[stage] <= p2_delay[stage-1];
    end
  end

  wire [CYC_SMP_W-1:0] p2_c4_re[0:1];
  wire [CYC_SMP_W-1:0] p2_c4_im[0:1];
  wire [CYC_SMP_W-1:0] p2_c8_re[0:1];
  wire [CYC_SMP_W-1:0] p2_c8_im[0:1];

  generate
    for (smp = 0; smp < 2; smp = smp + 1) begin : g_pass2
      reg [CYC_SMP_W-1:0] w_re;
      reg [CYC_SMP_W-1:0] w_im;
      wire [CYC_SMP_W-1:0] c2_re;
      wire [CYC_SMP_W-1:0] c2_im;
      wire [CYC_SMP_W-1:0] c4_re;
      wire [CYC_SMP_W-1:0] c4_im;
      reg [CYC_SMP_W-1:0] c4_re_d[0:SQUARE_STAGES-1];
      reg [CYC_SMP_W-1:0] c4_im_d[0:SQUARE_STAGES-1];

      // block exponent shift
      always @(posedge clk) begin
        w_re <= shift_sat(p2_delay[CYC_KDELAY-1][smp*TKD_CPX_W+:CYC_SMP_W], gen_k);
        w_im <= shift_sat(p2_delay[CYC_KDELAY-1][smp*TKD_CPX_W+CYC_SMP_W+:CYC_SMP_W], gen_k);
      end

      tkd_cyc_square #(
          .SHIFT(15)
      ) u_c2 (
          .clk   (clk),
          .in_re (w_re),
          .in_im (w_im),
          .out_re(c2_re),
          .out_im(c2_im)
      );

      tkd_cyc_square #(
          .SHIFT(9)
      ) u_c4 (
          .clk   (clk),
          .in_re (c2_re),
          .in_im (c2_im),
          .out_re(c4_re),
          .out_im(c4_im)
      );

      tkd_cyc_square #(
          .SHIFT(13)
      ) u_c8 (
          .clk   (clk),
          .in_re (c4_re),
          .in_im (c4_im),
          .out_re(p2_c8_re[smp]),
          .out_im(p2_c8_im[smp])
      );

      // c4 waits for c8
      always @(posedge clk) begin
        c4_re_d[0] <= c4_re;
        c4_im_d[0] <= c4_im;
        for (stage = 1; stage < SQUARE_STAGES; stage = stage + 1) begin
          c4_re_d[stage] <= c4_re_d[stage-1];
          c4_im_d[stage] <= c4_im_d[stage-1];
        end
      end

      assign p2_c4_re[smp] = c4_re_d[SQUARE_STAGES-1];
      assign p2_c4_im[smp] = c4_im_d[SQUARE_STAGES-1];
    end
  endgenerate

  // cores take pass 1 or pass 2, never both in one cycle
  wire p1_out = p1_valid[P1_STAGES-1];
  wire p2_out = p2_valid[P2_STAGES-1];

  assign out_valid = p1_out || p2_out;
  assign out_first = p1_first[P1_STAGES-1];
  assign out_a = p1_out ? {{CYC_SMP_W{1'b0}}, p1_a[1], {CYC_SMP_W{1'b0}}, p1_a[0]}
      : {p2_c4_im[1], p2_c4_re[1], p2_c4_im[0], p2_c4_re[0]};
  assign out_b = p1_out ? {p1_b_im[1], p1_b_re[1], p1_b_im[0], p1_b_re[0]}
      : {p2_c8_im[1], p2_c8_re[1], p2_c8_im[0], p2_c8_re[0]};

endmodule
