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
  localparam CMP_W = CYC_POW_W / 2;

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

  // power and key compares split into two 24-bit halves and the key, each
  // giving greater and equal
  function [1:0] order_half;
    input [CMP_W-1:0] a;
    input [CMP_W-1:0] b;
    begin
      order_half = {a > b, a == b};
    end
  endfunction

  function [4:0] order_split;
    input [CYC_POW_W-1:0] power_a;
    input [CYC_BIN_W-1:0] key_a;
    input [CYC_POW_W-1:0] power_b;
    input [CYC_BIN_W-1:0] key_b;
    begin
      order_split = {order_half(power_a[CYC_POW_W-1:CMP_W], power_b[CYC_POW_W-1:CMP_W]),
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
    s2_order  <= order_split(s1_power1, s1_key1, s1_power0, s1_key0);
  end

  // stage 3, better bin of the pair
  wire s2_take1 = s2_in1 && (!s2_in0 || order_join(s2_order));

  reg s3_valid;
  reg s3_last;
  reg s3_frame;
  reg s3_in;
  reg [CYC_BIN_W-1:0] s3_key;
  reg [CYC_POW_W-1:0] s3_power;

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
    s3_power <= s2_take1 ? s2_power1 : s2_power0;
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

  // running peak, lowest key on ties. the compare against the held peak is
  // a loop and cannot take a register, so its halves are joined in the same
  // cycle
  reg have;
  reg s4_last;
  reg s4_frame;
  reg s4_found;
  reg [CYC_POW_W-1:0] max_power;
  reg [CYC_BIN_W-1:0] max_key;

  wire better = s3_in && (!have || order_join(order_split(s3_power, s3_key, max_power, max_key)));
  wire final_have = have || s3_in;
  wire s4_rate = FRAME0_RATE != 0 && !s4_frame;
  wire [CYC_IDX_W-1:0] s4_start = s4_frame ? win1_start : win0_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have       <= 1'b0;
      s4_last    <= 1'b0;
      done       <= 1'b0;
      done_frame <= 1'b0;
      found      <= 1'b0;
    end else if (clear) begin
      have       <= 1'b0;
      s4_last    <= 1'b0;
      done       <= 1'b0;
      done_frame <= 1'b0;
      found      <= 1'b0;
    end else begin
      s4_last <= s3_valid && s3_last;
      done    <= s4_last;
      if (s4_last) begin
        done_frame <= s4_frame;
        found      <= s4_found;
      end
      if (s3_valid && s3_last) begin
        have <= 1'b0;
      end else if (s3_valid && better) begin
        have <= 1'b1;
      end
    end
  end

  // the held peak is final in the cycle after the last bin, and the next
  // frame cannot replace it before then
  always @(posedge clk) begin
    if (s3_valid && better) begin
      max_power <= s3_power;
      max_key   <= s3_key;
    end
    s4_frame <= s3_frame;
    s4_found <= final_have;
    if (s4_last) begin
      peak_key   <= max_key;
      peak_power <= max_power;
      peak_index <= s4_rate ? {{(CYC_IDX_W - CYC_BIN_W) {1'b0}}, max_key}
          : s4_start + {{(CYC_IDX_W - CYC_BIN_W) {1'b0}}, max_key};
    end
  end

endmodule
