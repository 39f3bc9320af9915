module tkd_cum_accum (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_epoch,
    in_add,
    in_first,
    in_close,
    in_terms,
    in_lag_high,
    lane_epoch,
    block_done,
    rd_lane,
    rd_term,
    rd_hi,
    rd_lo,
    rd_carry
);

  `include "tkd_defs.vh"
  `include "tkd_cum_defs.vh"

  localparam H = CUM_HALF_W;
  localparam CELLS = TKD_LANES * CUM_TERMS;
  localparam CELL_W = $clog2(CELLS);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire [TKD_EPOCH_W-1:0] in_epoch;
  input wire in_add;
  input wire in_first;
  input wire in_close;
  input wire [CUM_TERMS*CUM_TERM_W-1:0] in_terms;
  input wire [2*CUM_LAG_HIGH_W-1:0] in_lag_high;
  input wire [TKD_LANES*TKD_EPOCH_W-1:0] lane_epoch;
  output reg [TKD_LANES-1:0] block_done;
  input wire [TKD_LANE_W-1:0] rd_lane;
  input wire [3:0] rd_term;
  output wire [H-1:0] rd_hi;
  output wire [H-1:0] rd_lo;
  output wire rd_carry;

  integer lane;
  integer term;

  // sums held as high half, low half and a carry not yet added to the high half
  reg [H-1:0] acc_hi[0:CELLS-1];
  reg [H-1:0] acc_lo[0:CELLS-1];
  reg [CELLS-1:0] acc_carry;

  wire [CELL_W-1:0] acc_base = {{(CELL_W - TKD_LANE_W) {1'b0}}, in_lane} * CUM_TERMS[CELL_W-1:0];
  reg [H:0] acc_low_sum[0:CUM_TERMS-1];
  reg [H-1:0] acc_high_sum[0:CUM_TERMS-1];
  reg [H-1:0] acc_term[0:CUM_TERMS-1];
  reg [H-1:0] acc_upper[0:CUM_TERMS-1];
  wire [CUM_LAG_HIGH_W-1:0] acc_l2_high = in_lag_high[0+:CUM_LAG_HIGH_W];
  wire [CUM_LAG_HIGH_W-1:0] acc_l4_high = in_lag_high[CUM_LAG_HIGH_W+:CUM_LAG_HIGH_W];

  // The high half adds the upper part of the term and the carry left by the last one. The upper part
  // is the sign of a 16-bit term, or the top bits of a 19-bit lag term.
  always @(*) begin
    for (term = 0; term < CUM_TERMS; term = term + 1) begin
      acc_term[term] = in_terms[term*CUM_TERM_W+:CUM_TERM_W];
      if (term == CUM_T_L2) begin
        acc_upper[term] = {{H - CUM_LAG_HIGH_W{acc_l2_high[CUM_LAG_HIGH_W-1]}}, acc_l2_high};
      end else if (term == CUM_T_L4) begin
        acc_upper[term] = {{H - CUM_LAG_HIGH_W{acc_l4_high[CUM_LAG_HIGH_W-1]}}, acc_l4_high};
      end else begin
        acc_upper[term] = {H{acc_term[term][H-1]}};
      end
      acc_low_sum[term] = {1'b0, acc_lo[acc_base+term[CELL_W-1:0]]} + {1'b0, acc_term[term]};
      acc_high_sum[term] = acc_hi[acc_base+term[CELL_W-1:0]] + acc_upper[term]
          + {{H - 1{1'b0}}, acc_carry[acc_base+term[CELL_W-1:0]]};
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_add) begin
      for (term = 0; term < CUM_TERMS; term = term + 1) begin
        if (in_first) begin
          acc_lo[acc_base+term[CELL_W-1:0]] <= acc_term[term];
          acc_hi[acc_base+term[CELL_W-1:0]] <= acc_upper[term];
          acc_carry[acc_base+term[CELL_W-1:0]] <= 1'b0;
        end else begin
          acc_lo[acc_base+term[CELL_W-1:0]] <= acc_low_sum[term][H-1:0];
          acc_hi[acc_base+term[CELL_W-1:0]] <= acc_high_sum[term];
          acc_carry[acc_base+term[CELL_W-1:0]] <= acc_low_sum[term][H];
        end
      end
    end
  end

  // block end once its last symbol is summed, not for a stale epoch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_done <= {TKD_LANES{1'b0}};
    end else begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        block_done[lane] <= in_valid && in_close && in_lane == lane[TKD_LANE_W-1:0]
            && in_epoch == lane_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W];
      end
    end
  end

  wire [CELL_W-1:0] rd_cell = {{(CELL_W - TKD_LANE_W) {1'b0}}, rd_lane} * CUM_TERMS[CELL_W-1:0] +
      {{(CELL_W - 4) {1'b0}}, rd_term};

  assign rd_hi = acc_hi[rd_cell];
  assign rd_lo = acc_lo[rd_cell];
  assign rd_carry = acc_carry[rd_cell];

endmodule
