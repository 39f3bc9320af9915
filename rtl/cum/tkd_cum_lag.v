module tkd_cum_lag (
    clk,
    in_valid,
    in_lane,
    in_add,
    in_first,
    in_p2_re,
    in_p2_im,
    in_p4_re,
    in_p4_im,
    out_l2,
    out_l4
);

  `include "tkd_defs.vh"
  `include "tkd_cum_defs.vh"

  localparam W = CUM_TERM_W;
  localparam HW = CUM_LAG_SUM_W;
  localparam PW = W + HW;
  localparam LW = PW + 1;
  localparam TW = CUM_LAG_TERM_W;
  localparam SLOT_W = 4 * W;
  localparam HIST_W = CUM_LAGS * SLOT_W;

  input wire clk;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_add;
  input wire in_first;
  input wire [W-1:0] in_p2_re;
  input wire [W-1:0] in_p2_im;
  input wire [W-1:0] in_p4_re;
  input wire [W-1:0] in_p4_im;
  output reg [TW-1:0] out_l2;
  output reg [TW-1:0] out_l4;

  integer slot;

  // p2 and p4 of the last four counted symbols of each lane, newest in slot 0
  reg [HIST_W-1:0] lag_hist[0:TKD_LANES-1];
  reg [HIST_W-1:0] lag_lane_hist;
  reg [HW-1:0] lag_h2_re;
  reg [HW-1:0] lag_h2_im;
  reg [HW-1:0] lag_h4_re;
  reg [HW-1:0] lag_h4_im;

  function [HW-1:0] widen;
    input [W-1:0] value;
    begin
      widen = {{HW - W{value[W-1]}}, value};
    end
  endfunction

  // the first symbol of a block pairs with nothing
  always @(*) begin
    lag_lane_hist = in_first ? {HIST_W{1'b0}} : lag_hist[in_lane];
    lag_h2_re = {HW{1'b0}};
    lag_h2_im = {HW{1'b0}};
    lag_h4_re = {HW{1'b0}};
    lag_h4_im = {HW{1'b0}};
    for (slot = 0; slot < CUM_LAGS; slot = slot + 1) begin
      lag_h2_re = lag_h2_re + widen(lag_lane_hist[slot*SLOT_W+3*W+:W]);
      lag_h2_im = lag_h2_im + widen(lag_lane_hist[slot*SLOT_W+2*W+:W]);
      lag_h4_re = lag_h4_re + widen(lag_lane_hist[slot*SLOT_W+W+:W]);
      lag_h4_im = lag_h4_im + widen(lag_lane_hist[slot*SLOT_W+:W]);
    end
  end

  // A symbol of the same lane in the next cycle reads the history written here, so the read and
  // the write stay in this one stage.
  always @(posedge clk) begin
    if (in_valid && in_add) begin
      lag_hist[in_lane] <= {
        lag_lane_hist[HIST_W-SLOT_W-1:0], in_p2_re, in_p2_im, in_p4_re, in_p4_im
      };
    end
  end

  // sums of the four before and the symbol itself
  reg [HW-1:0] s1_h2_re;
  reg [HW-1:0] s1_h2_im;
  reg [HW-1:0] s1_h4_re;
  reg [HW-1:0] s1_h4_im;
  reg [W-1:0] s1_p2_re;
  reg [W-1:0] s1_p2_im;
  reg [W-1:0] s1_p4_re;
  reg [W-1:0] s1_p4_im;

  always @(posedge clk) begin
    s1_h2_re <= lag_h2_re;
    s1_h2_im <= lag_h2_im;
    s1_h4_re <= lag_h4_re;
    s1_h4_im <= lag_h4_im;
    s1_p2_re <= in_p2_re;
    s1_p2_im <= in_p2_im;
    s1_p4_re <= in_p4_re;
    s1_p4_im <= in_p4_im;
  end

  // real part of the symbol times the conjugate of the sum
  function [PW-1:0] smul;
    input [W-1:0] a;
    input [HW-1:0] b;
    begin
      smul = $signed(a) * $signed(b);
    end
  endfunction

  reg [PW-1:0] s2_l2_rr;
  reg [PW-1:0] s2_l2_ii;
  reg [PW-1:0] s2_l4_rr;
  reg [PW-1:0] s2_l4_ii;

  always @(posedge clk) begin
    s2_l2_rr <= smul(s1_p2_re, s1_h2_re);
    s2_l2_ii <= smul(s1_p2_im, s1_h2_im);
    s2_l4_rr <= smul(s1_p4_re, s1_h4_re);
    s2_l4_ii <= smul(s1_p4_im, s1_h4_im);
  end

  // 19 bits, because a constant-modulus block spans a range of 64 to steps of 2^-6 across the shift
  function [TW-1:0] rnd_sat;
    input [LW-1:0] value;
    input integer bits;
    reg [LW-1:0] rounded;
    begin
      rounded = ($signed(value) + (1 <<< (bits - 1))) >>> bits;
      if ($signed(rounded) > $signed({{LW - TW + 1{1'b0}}, {TW - 1{1'b1}}})) begin
        rnd_sat = {1'b0, {TW - 1{1'b1}}};
      end else if ($signed(rounded) < $signed({{LW - TW + 1{1'b1}}, {TW - 1{1'b0}}})) begin
        rnd_sat = {1'b1, {TW - 1{1'b0}}};
      end else begin
        rnd_sat = rounded[TW-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    out_l2 <= rnd_sat({s2_l2_rr[PW-1], s2_l2_rr} + {s2_l2_ii[PW-1], s2_l2_ii}, CUM_LAG_L2_SHIFT);
    out_l4 <= rnd_sat({s2_l4_rr[PW-1], s2_l4_rr} + {s2_l4_ii[PW-1], s2_l4_ii}, CUM_LAG_L4_SHIFT);
  end

endmodule
