module tkd_cum (
    clk,
    rst_n,
    car_sym_valid,
    car_sym_token,
    car_cum_eqg_valid,
    car_cum_eqg_lane,
    car_cum_eqg_epoch,
    car_cum_eqg_mant,
    car_cum_eqg_exp,
    sch_cum_epoch,
    sch_cum_floor,
    sch_cum_fcode,
    sch_cum_gain,
    sch_cum_dcode,
    sch_cum_rate,
    sch_cum_ncode,
    cum_sch_block_done,
    sch_cum_job_valid,
    cum_sch_job_ready,
    sch_cum_job,
    sch_cum_abort,
    cum_sch_valid,
    cum_sch_result,
    cum_reg_node_addr,
    reg_cum_node,
    cum_recip_req,
    cum_recip_x,
    recip_cum_ack,
    recip_cum_valid,
    recip_cum_mant,
    recip_cum_exp
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cum_defs.vh"

  localparam SIDE_W = TKD_LANE_W + TKD_EPOCH_W + 3;
  localparam SIDE_EPOCH = TKD_LANE_W;
  localparam SIDE_ADD = SIDE_EPOCH + TKD_EPOCH_W;
  localparam SIDE_FIRST = SIDE_ADD + 1;
  localparam SIDE_CLOSE = SIDE_FIRST + 1;

  input wire clk;
  input wire rst_n;
  input wire car_sym_valid;
  input wire [TKD_SY_W-1:0] car_sym_token;
  input wire car_cum_eqg_valid;
  input wire [TKD_LANE_W-1:0] car_cum_eqg_lane;
  input wire [TKD_EPOCH_W-1:0] car_cum_eqg_epoch;
  input wire [TKD_EQG_MANT_W-1:0] car_cum_eqg_mant;
  input wire [TKD_EQG_EXP_W-1:0] car_cum_eqg_exp;
  input wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_cum_epoch;
  input wire [TKD_LANES*CUM_FLOOR_W-1:0] sch_cum_floor;
  input wire [TKD_LANES*CUM_FCODE_W-1:0] sch_cum_fcode;
  input wire [TKD_LANES*CUM_GAIN_W-1:0] sch_cum_gain;
  input wire [TKD_LANES*TKD_DCODE_W-1:0] sch_cum_dcode;
  input wire [TKD_LANES*CUM_RATE_W-1:0] sch_cum_rate;
  input wire [TKD_LANES*CUM_NCODE_W-1:0] sch_cum_ncode;
  output wire [TKD_LANES-1:0] cum_sch_block_done;
  input wire sch_cum_job_valid;
  output wire cum_sch_job_ready;
  input wire [TKD_CUJ_W-1:0] sch_cum_job;
  input wire sch_cum_abort;
  output wire cum_sch_valid;
  output wire [TKD_CMR_W-1:0] cum_sch_result;
  output wire [CUM_NODE_ADDR_W-1:0] cum_reg_node_addr;
  input wire [TKD_NODE_W-1:0] reg_cum_node;
  output wire cum_recip_req;
  output wire [CUM_RECIP_IN_W-1:0] cum_recip_x;
  input wire recip_cum_ack;
  input wire recip_cum_valid;
  input wire [CUM_MANT_W-1:0] recip_cum_mant;
  input wire [CUM_RECIP_EXP_W-1:0] recip_cum_exp;

  // block state and lane settings
  wire sym_valid;
  wire [TKD_SY_DATA_W-1:0] sym_re;
  wire [TKD_SY_DATA_W-1:0] sym_im;
  wire [SIDE_W-1:0] sym_side;
  wire [TKD_LANES-1:0] blk_closed;
  wire [TKD_LANES-1:0] blk_short;
  wire [TKD_LANES*TKD_EPOCH_W-1:0] blk_epoch;
  wire [TKD_LANES*CUM_NCODE_W-1:0] blk_ncode;
  wire [TKD_LANES*CUM_SHIFT_W-1:0] blk_shift;
  wire [TKD_LANES*CUM_FLOOR_W-1:0] blk_floor;
  wire [TKD_LANES*CUM_FCODE_W-1:0] blk_fcode;
  wire [TKD_LANES*CUM_GAIN_W-1:0] blk_gain;
  wire [TKD_LANES*TKD_DCODE_W-1:0] blk_dcode;
  wire [TKD_LANES*CUM_RATE_W-1:0] blk_rate;
  wire [TKD_LANES*TKD_EQG_MANT_W-1:0] blk_eqg_mant;
  wire [TKD_LANES*TKD_EQG_EXP_W-1:0] blk_eqg_exp;

  tkd_cum_block u_block (
      .clk(clk),
      .rst_n(rst_n),
      .car_sym_valid(car_sym_valid),
      .car_sym_token(car_sym_token),
      .car_cum_eqg_valid(car_cum_eqg_valid),
      .car_cum_eqg_lane(car_cum_eqg_lane),
      .car_cum_eqg_epoch(car_cum_eqg_epoch),
      .car_cum_eqg_mant(car_cum_eqg_mant),
      .car_cum_eqg_exp(car_cum_eqg_exp),
      .sch_cum_epoch(sch_cum_epoch),
      .sch_cum_floor(sch_cum_floor),
      .sch_cum_fcode(sch_cum_fcode),
      .sch_cum_gain(sch_cum_gain),
      .sch_cum_dcode(sch_cum_dcode),
      .sch_cum_rate(sch_cum_rate),
      .sch_cum_ncode(sch_cum_ncode),
      .block_done(cum_sch_block_done),
      .sym_valid(sym_valid),
      .sym_re(sym_re),
      .sym_im(sym_im),
      .sym_side(sym_side),
      .blk_closed(blk_closed),
      .blk_short(blk_short),
      .blk_epoch(blk_epoch),
      .blk_ncode(blk_ncode),
      .blk_shift(blk_shift),
      .blk_floor(blk_floor),
      .blk_fcode(blk_fcode),
      .blk_gain(blk_gain),
      .blk_dcode(blk_dcode),
      .blk_rate(blk_rate),
      .blk_eqg_mant(blk_eqg_mant),
      .blk_eqg_exp(blk_eqg_exp)
  );

  // symbol powers
  wire term_valid;
  wire [SIDE_W-1:0] term_side;
  wire [CUM_TERMS*CUM_TERM_W-1:0] term_values;
  wire [2*CUM_LAG_HIGH_W-1:0] term_lag_high;

  tkd_cum_power #(
      .SIDE_W(SIDE_W),
      .SIDE_ADD(SIDE_ADD),
      .SIDE_FIRST(SIDE_FIRST)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sym_valid),
      .in_side(sym_side),
      .in_re(sym_re),
      .in_im(sym_im),
      .out_valid(term_valid),
      .out_side(term_side),
      .out_terms(term_values),
      .out_lag_high(term_lag_high)
  );

  // moment sums
  wire [TKD_LANE_W-1:0] sum_lane;
  wire [3:0] sum_term;
  wire [CUM_HALF_W-1:0] sum_hi;
  wire [CUM_HALF_W-1:0] sum_lo;
  wire sum_carry;

  tkd_cum_accum u_accum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(term_valid),
      .in_lane(term_side[0+:TKD_LANE_W]),
      .in_epoch(term_side[SIDE_EPOCH+:TKD_EPOCH_W]),
      .in_add(term_side[SIDE_ADD]),
      .in_first(term_side[SIDE_FIRST]),
      .in_close(term_side[SIDE_CLOSE]),
      .in_terms(term_values),
      .in_lag_high(term_lag_high),
      .lane_epoch(sch_cum_epoch),
      .block_done(cum_sch_block_done),
      .rd_lane(sum_lane),
      .rd_term(sum_term),
      .rd_hi(sum_hi),
      .rd_lo(sum_lo),
      .rd_carry(sum_carry)
  );

  // job engine
  tkd_cum_engine u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(sch_cum_job_valid),
      .job_ready(cum_sch_job_ready),
      .job(sch_cum_job),
      .abort(sch_cum_abort),
      .result_valid(cum_sch_valid),
      .result(cum_sch_result),
      .node_addr(cum_reg_node_addr),
      .node(reg_cum_node),
      .recip_req(cum_recip_req),
      .recip_x(cum_recip_x),
      .recip_ack(recip_cum_ack),
      .recip_valid(recip_cum_valid),
      .recip_mant(recip_cum_mant),
      .recip_exp(recip_cum_exp),
      .blk_closed(blk_closed),
      .blk_short(blk_short),
      .blk_epoch(blk_epoch),
      .blk_ncode(blk_ncode),
      .blk_shift(blk_shift),
      .blk_floor(blk_floor),
      .blk_fcode(blk_fcode),
      .blk_gain(blk_gain),
      .blk_dcode(blk_dcode),
      .blk_rate(blk_rate),
      .blk_eqg_mant(blk_eqg_mant),
      .blk_eqg_exp(blk_eqg_exp),
      .sum_lane(sum_lane),
      .sum_term(sum_term),
      .sum_hi(sum_hi),
      .sum_lo(sum_lo),
      .sum_carry(sum_carry)
  );

endmodule
