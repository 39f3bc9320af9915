module tkd_cyc_search (
    clk,
    rst_n,
    clear,
    in_valid,
    in_last,
    in_bin,
    in_power0,
    in_power1,
    in_value0,
    in_value1,
    rate_lo,
    rate_hi,
    rate_empty,
    win_span,
    win0_lo,
    win0_start,
    win1_lo,
    win1_start,
    done,
    done_frame,
    found,
    peak_power,
    peak_index,
    peak_key,
    sum,
    keep_valid,
    keep_frame,
    keep_addr,
    keep_data
);

  `include "tkd_cyc_defs.vh"

  parameter FRAME0_RATE = 0;

  localparam LO_W = 31;
  localparam HI_W = CYC_SUM_W - LO_W;
  localparam PHI_W = CYC_POW_W - LO_W;
  localparam SCORE_W = CYC_POW_W + CYC_TILT_MAX;
  localparam CMP_W = SCORE_W / 2;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_last;
  input wire [CYC_HALF_W-1:0] in_bin;
  input wire [CYC_POW_W-1:0] in_power0;
  input wire [CYC_POW_W-1:0] in_power1;
  input wire [2*CYC_FFT_W-1:0] in_value0;
  input wire [2*CYC_FFT_W-1:0] in_value1;
  input wire [CYC_HALF_W-1:0] rate_lo;
  input wire [CYC_HALF_W-1:0] rate_hi;
  input wire rate_empty;
  input wire [CYC_BIN_W-1:0] win_span;
  input wire [CYC_BIN_W-1:0] win0_lo;
  input wire [CYC_IDX_W-1:0] win0_start;
  input wire [CYC_BIN_W-1:0] win1_lo;
  input wire [CYC_IDX_W-1:0] win1_start;
  output reg done;
  output reg done_frame;
  output reg found;
  output reg [CYC_POW_W-1:0] peak_power;
  output reg [CYC_IDX_W-1:0] peak_index;
  output reg [CYC_BIN_W-1:0] peak_key;
  output wire [CYC_SUM_W-1:0] sum;
  output reg keep_valid;
  output reg keep_frame;
  output reg [CYC_HALF_W-1:0] keep_addr;
  output reg [2*CYC_FFT_W:0] keep_data;

  // frame in progress at the first stage
  reg search_frame;
  wire search_rate = FRAME0_RATE != 0 && !search_frame;
  wire [CYC_BIN_W-1:0] search_lo = search_frame ? win1_lo : win0_lo;
  wire [CYC_BIN_W-1:0] bin0 = {1'b0, in_bin};
  wire [CYC_BIN_W-1:0] bin1 = {1'b1, in_bin};
  wire [CYC_BIN_W-1:0] offset0 = bin0 - search_lo;
  wire [CYC_BIN_W-1:0] offset1 = bin1 - search_lo;

  // stage 1, window test
  reg s1_valid;
  reg s1_last;
  reg s1_frame;
  reg s1_in0;
  reg s1_in1;
  reg [CYC_BIN_W-1:0] s1_key0;
  reg [CYC_BIN_W-1:0] s1_key1;
  reg [CYC_POW_W-1:0] s1_power0;
  reg [CYC_POW_W-1:0] s1_power1;
  reg [2*CYC_FFT_W-1:0] s1_value0;
  reg [2*CYC_FFT_W-1:0] s1_value1;
  reg [CYC_HALF_W-1:0] s1_bin;
  reg [CYC_TILT_W-1:0] s1_tilt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid     <= 1'b0;
      s1_last      <= 1'b0;
      search_frame <= 1'b0;
    end else if (clear) begin
      s1_valid     <= 1'b0;
      s1_last      <= 1'b0;
      search_frame <= 1'b0;
    end else begin
      s1_valid <= in_valid;
      s1_last  <= in_valid && in_last;
      if (in_valid && in_last) begin
        search_frame <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    s1_frame  <= search_frame;
    s1_power0 <= in_power0;
    s1_power1 <= in_power1;
    s1_value0 <= in_value0;
    s1_value1 <= in_value1;
    s1_bin    <= in_bin;
    s1_tilt   <= search_rate ? tilt(in_bin) : {CYC_TILT_W{1'b0}};
    if (search_rate) begin
      s1_in0  <= !rate_empty && in_bin >= rate_lo && in_bin <= rate_hi;
      s1_in1  <= 1'b0;
      s1_key0 <= bin0;
      s1_key1 <= bin1;
    end else begin
      s1_in0  <= offset0 <= win_span;
      s1_in1  <= offset1 <= win_span;
      s1_key0 <= offset0;
      s1_key1 <= offset1;
    end
  end

  // the rate search weighs P(k) by 2^tilt so that the falling |x|^2
  // background of the prefiltered noise looks flat
  function [CYC_TILT_W-1:0] tilt;
    input [CYC_HALF_W-1:0] bin;
    begin
      tilt = {2'd0, bin >= CYC_TILT_BIN1} + {2'd0, bin >= CYC_TILT_BIN2} + {2'd0, bin >= CYC_TILT_BIN3}
          + {2'd0, bin >= CYC_TILT_BIN4} + {2'd0, bin >= CYC_TILT_BIN5} + {2'd0, bin >= CYC_TILT_BIN6};
    end
  endfunction

  // score and key compares split into two 27-bit halves and the key, each
  // giving greater and equal
  function [1:0] order_half;
    input [CMP_W-1:0] a;
    input [CMP_W-1:0] b;
    begin
      order_half = {a > b, a == b};
    end
  endfunction

  function [4:0] order_split;
    input [SCORE_W-1:0] power_a;
    input [CYC_BIN_W-1:0] key_a;
    input [SCORE_W-1:0] power_b;
    input [CYC_BIN_W-1:0] key_b;
    begin
      order_split = {order_half(power_a[SCORE_W-1:CMP_W], power_b[SCORE_W-1:CMP_W]),
                     order_half(power_a[CMP_W-1:0], power_b[CMP_W-1:0]), key_a < key_b};
    end
  endfunction

  // a before b, higher power first and the lower key on ties
  function order_join;
    input [4:0] order;
    begin
      order_join = order[4] || (order[3] && (order[2] || (order[1] && order[0])));
    end
  endfunction

  // stage 2, pair compare halves
  wire [SCORE_W-1:0] s1_wide0 = {{CYC_TILT_MAX{1'b0}}, s1_power0};
  wire [SCORE_W-1:0] s1_wide1 = {{CYC_TILT_MAX{1'b0}}, s1_power1};
  reg s2_valid;
  reg s2_last;
  reg s2_frame;
  reg s2_in0;
  reg s2_in1;
  reg [CYC_BIN_W-1:0] s2_key0;
  reg [CYC_BIN_W-1:0] s2_key1;
  reg [CYC_POW_W-1:0] s2_power0;
  reg [CYC_POW_W-1:0] s2_power1;
  reg [2*CYC_FFT_W-1:0] s2_value0;
  reg [2*CYC_FFT_W-1:0] s2_value1;
  reg [CYC_HALF_W-1:0] s2_bin;
  reg [4:0] s2_order;
  reg [SCORE_W-1:0] s2_score0;
  reg [CYC_TILT_W-1:0] s2_tilt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_last  <= 1'b0;
    end else if (clear) begin
      s2_valid <= 1'b0;
      s2_last  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_last  <= s1_last;
    end
  end

  always @(posedge clk) begin
    s2_frame  <= s1_frame;
    s2_in0    <= s1_in0;
    s2_in1    <= s1_in1;
    s2_key0   <= s1_key0;
    s2_key1   <= s1_key1;
    s2_power0 <= s1_power0;
    s2_power1 <= s1_power1;
    s2_value0 <= s1_value0;
    s2_value1 <= s1_value1;
    s2_bin    <= s1_bin;
    s2_order  <= order_split(s1_wide1, s1_key1, s1_wide0, s1_key0);
    s2_score0 <= s1_wide0 << s1_tilt;
    s2_tilt   <= s1_tilt;
  end

  // stage 3, better bin of the pair
  wire s2_take1 = s2_in1 && (!s2_in0 || order_join(s2_order));

  reg s3_valid;
  reg s3_last;
  reg s3_frame;
  reg s3_in;
  reg [CYC_BIN_W-1:0] s3_key;
  reg [SCORE_W-1:0] s3_power;
  reg [CYC_TILT_W-1:0] s3_tilt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_last  <= 1'b0;
    end else if (clear) begin
      s3_valid <= 1'b0;
      s3_last  <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_last  <= s2_last;
    end
  end

  always @(posedge clk) begin
    s3_frame <= s2_frame;
    s3_in    <= s2_in0 || s2_in1;
    s3_key   <= s2_take1 ? s2_key1 : s2_key0;
    s3_power <= s2_take1 ? {{CYC_TILT_MAX{1'b0}}, s2_power1} : s2_score0;
    s3_tilt  <= s2_take1 ? {CYC_TILT_W{1'b0}} : s2_tilt;
  end

  // better bin of the pair with its value, for the line store
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_valid <= 1'b0;
    end else if (clear) begin
      keep_valid <= 1'b0;
    end else begin
      keep_valid <= s2_valid && (s2_in0 || s2_in1);
    end
  end

  always @(posedge clk) begin
    keep_frame <= s2_frame;
    keep_addr  <= s2_bin;
    keep_data  <= s2_take1 ? {1'b1, s2_value1} : {1'b0, s2_value0};
  end

  // window sum, pair sums split at bit 31, the low carries added a cycle later
  wire [CYC_POW_W-1:0] add0 = s2_in0 ? s2_power0 : {CYC_POW_W{1'b0}};
  wire [CYC_POW_W-1:0] add1 = s2_in1 ? s2_power1 : {CYC_POW_W{1'b0}};

  reg [LO_W:0] pair_lo;
  reg [PHI_W:0] pair_hi;

  always @(posedge clk) begin
    pair_lo <= {1'b0, add0[LO_W-1:0]} + {1'b0, add1[LO_W-1:0]};
    pair_hi <= {1'b0, add0[CYC_POW_W-1:LO_W]} + {1'b0, add1[CYC_POW_W-1:LO_W]};
  end

  reg [LO_W+1:0] acc_lo;
  reg [HI_W-1:0] acc_hi;
  reg [LO_W+1:0] res_lo;
  reg [HI_W-1:0] res_hi;

  wire [LO_W+1:0] acc_lo_next = {2'b00, acc_lo[LO_W-1:0]} + {1'b0, pair_lo};
  wire [HI_W-1:0] acc_hi_next = acc_hi + {{(HI_W - PHI_W - 1) {1'b0}}, pair_hi}
      + {{(HI_W - 2) {1'b0}}, acc_lo[LO_W+1:LO_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_lo <= {(LO_W + 2) {1'b0}};
      acc_hi <= {HI_W{1'b0}};
      res_lo <= {(LO_W + 2) {1'b0}};
      res_hi <= {HI_W{1'b0}};
    end else if (clear) begin
      acc_lo <= {(LO_W + 2) {1'b0}};
      acc_hi <= {HI_W{1'b0}};
      res_lo <= {(LO_W + 2) {1'b0}};
      res_hi <= {HI_W{1'b0}};
    end else begin
      if (s3_valid && s3_last) begin
        acc_lo <= {(LO_W + 2) {1'b0}};
        acc_hi <= {HI_W{1'b0}};
        res_lo <= acc_lo_next;
        res_hi <= acc_hi_next;
      end else begin
        if (s3_valid) begin
          acc_lo <= acc_lo_next;
          acc_hi <= acc_hi_next;
        end
        res_lo <= {2'b00, res_lo[LO_W-1:0]};
        res_hi <= res_hi + {{(HI_W - 2) {1'b0}}, res_lo[LO_W+1:LO_W]};
      end
    end
  end

  assign sum = {res_hi, res_lo[LO_W-1:0]};

  // running peaks, lowest key on ties. bins alternate between two held
  // peaks, so each compare against a held peak has two cycles: the halves are
  // registered in the first and joined in the second
  reg lane_next;
  reg s3_lane;
  reg s4_valid;
  reg s4_last;
  reg s4_in;
  reg s4_frame;
  reg s4_lane;
  reg [SCORE_W-1:0] s4_power;
  reg [CYC_BIN_W-1:0] s4_key;
  reg [CYC_TILT_W-1:0] s4_tilt;
  reg [4:0] s4_order;
  reg [1:0] have;
  reg [1:0] have_frame;
  reg [SCORE_W-1:0] max_power[0:1];
  reg [CYC_BIN_W-1:0] max_key[0:1];
  reg [CYC_TILT_W-1:0] max_tilt[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_next <= 1'b0;
      s4_valid  <= 1'b0;
      s4_last   <= 1'b0;
    end else if (clear) begin
      lane_next <= 1'b0;
      s4_valid  <= 1'b0;
      s4_last   <= 1'b0;
    end else begin
      if (s2_valid) begin
        lane_next <= !lane_next;
      end
      s4_valid <= s3_valid;
      s4_last  <= s3_valid && s3_last;
    end
  end

  always @(posedge clk) begin
    s3_lane  <= lane_next;
    s4_in    <= s3_in;
    s4_frame <= s3_frame;
    s4_lane  <= s3_lane;
    s4_power <= s3_power;
    s4_key   <= s3_key;
    s4_tilt  <= s3_tilt;
    s4_order <= order_split(s3_power, s3_key, max_power[s3_lane], max_key[s3_lane]);
  end

  wire s4_held = have[s4_lane] && have_frame[s4_lane] == s4_frame;
  wire better = s4_valid && s4_in && (!s4_held || order_join(s4_order));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have       <= 2'b00;
      have_frame <= 2'b00;
    end else if (clear) begin
      have       <= 2'b00;
      have_frame <= 2'b00;
    end else if (better) begin
      have[s4_lane]       <= 1'b1;
      have_frame[s4_lane] <= s4_frame;
    end
  end

  always @(posedge clk) begin
    if (better) begin
      max_power[s4_lane] <= s4_power;
      max_key[s4_lane]   <= s4_key;
      max_tilt[s4_lane]  <= s4_tilt;
    end
  end

  // both held peaks are final in the cycle after the join of the last bin,
  // and the next frame cannot replace them before then
  reg s5_last;
  reg s5_frame;
  reg final_valid;
  reg final_frame;
  reg [1:0] final_have;
  reg [SCORE_W-1:0] final_power[0:1];
  reg [CYC_BIN_W-1:0] final_key[0:1];
  reg [CYC_TILT_W-1:0] final_tilt[0:1];
  reg pick_valid;
  reg pick_frame;
  reg [1:0] pick_have;
  reg [4:0] pick_order;
  reg [SCORE_W-1:0] pick_power[0:1];
  reg [CYC_BIN_W-1:0] pick_key[0:1];
  reg [CYC_TILT_W-1:0] pick_tilt[0:1];
  integer lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_last     <= 1'b0;
      final_valid <= 1'b0;
      pick_valid  <= 1'b0;
      done        <= 1'b0;
      done_frame  <= 1'b0;
      found       <= 1'b0;
    end else if (clear) begin
      s5_last     <= 1'b0;
      final_valid <= 1'b0;
      pick_valid  <= 1'b0;
      done        <= 1'b0;
      done_frame  <= 1'b0;
      found       <= 1'b0;
    end else begin
      s5_last     <= s4_last;
      final_valid <= s5_last;
      pick_valid  <= final_valid;
      done        <= pick_valid;
      if (pick_valid) begin
        done_frame <= pick_frame;
        found      <= |pick_have;
      end
    end
  end

  always @(posedge clk) begin
    s5_frame <= s4_frame;
    if (s5_last) begin
      final_frame <= s5_frame;
      for (lane = 0; lane < 2; lane = lane + 1) begin
        final_have[lane]  <= have[lane] && have_frame[lane] == s5_frame;
        final_power[lane] <= max_power[lane];
        final_key[lane]   <= max_key[lane];
        final_tilt[lane]  <= max_tilt[lane];
      end
    end
    for (lane = 0; lane < 2; lane = lane + 1) begin
      pick_power[lane] <= final_power[lane];
      pick_key[lane]   <= final_key[lane];
      pick_tilt[lane]  <= final_tilt[lane];
    end
    pick_frame <= final_frame;
    pick_have  <= final_have;
    pick_order <= order_split(final_power[1], final_key[1], final_power[0], final_key[0]);
  end

  // better of the two held peaks
  wire pick1 = pick_have[1] && (!pick_have[0] || order_join(pick_order));
  wire pick_rate = FRAME0_RATE != 0 && !pick_frame;
  wire [CYC_BIN_W-1:0] pick_best = pick1 ? pick_key[1] : pick_key[0];
  wire [CYC_IDX_W-1:0] pick_start = pick_frame ? win1_start : win0_start;
  wire [SCORE_W-1:0] pick_score = pick1 ? pick_power[1] : pick_power[0];
  wire [CYC_TILT_W-1:0] pick_shift = pick1 ? pick_tilt[1] : pick_tilt[0];
  wire [SCORE_W-1:0] pick_plain = pick_score >> pick_shift;

  always @(posedge clk) begin
    if (pick_valid) begin
      peak_key   <= pick_best;
      peak_power <= pick_plain[CYC_POW_W-1:0];
      peak_index <= pick_rate ? {{(CYC_IDX_W - CYC_BIN_W) {1'b0}}, pick_best}
          : pick_start + {{(CYC_IDX_W - CYC_BIN_W) {1'b0}}, pick_best};
    end
  end

  wire search_unused = ^pick_plain[SCORE_W-1:CYC_POW_W];

endmodule
