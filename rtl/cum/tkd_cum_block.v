module tkd_cum_block (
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
    block_done,
    sym_valid,
    sym_re,
    sym_im,
    sym_side,
    blk_closed,
    blk_short,
    blk_epoch,
    blk_ncode,
    blk_shift,
    blk_floor,
    blk_fcode,
    blk_gain,
    blk_dcode,
    blk_rate,
    blk_eqg_mant,
    blk_eqg_exp
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cum_defs.vh"

  // side data: lane, epoch, add, first, close
  localparam SIDE_LANE = 0;
  localparam SIDE_EPOCH = SIDE_LANE + TKD_LANE_W;
  localparam SIDE_ADD = SIDE_EPOCH + TKD_EPOCH_W;
  localparam SIDE_FIRST = SIDE_ADD + 1;
  localparam SIDE_CLOSE = SIDE_FIRST + 1;
  localparam SIDE_W = SIDE_CLOSE + 1;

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
  input wire [TKD_LANES-1:0] block_done;
  output reg sym_valid;
  output reg [TKD_SY_DATA_W-1:0] sym_re;
  output reg [TKD_SY_DATA_W-1:0] sym_im;
  output reg [SIDE_W-1:0] sym_side;
  output reg [TKD_LANES-1:0] blk_closed;
  output reg [TKD_LANES-1:0] blk_short;
  output reg [TKD_LANES*TKD_EPOCH_W-1:0] blk_epoch;
  output reg [TKD_LANES*CUM_NCODE_W-1:0] blk_ncode;
  output reg [TKD_LANES*CUM_SHIFT_W-1:0] blk_shift;
  output reg [TKD_LANES*CUM_FLOOR_W-1:0] blk_floor;
  output reg [TKD_LANES*CUM_FCODE_W-1:0] blk_fcode;
  output reg [TKD_LANES*CUM_GAIN_W-1:0] blk_gain;
  output reg [TKD_LANES*TKD_DCODE_W-1:0] blk_dcode;
  output reg [TKD_LANES*CUM_RATE_W-1:0] blk_rate;
  output reg [TKD_LANES*TKD_EQG_MANT_W-1:0] blk_eqg_mant;
  output reg [TKD_LANES*TKD_EQG_EXP_W-1:0] blk_eqg_exp;

  integer lane;

  // registered token, with the epoch check and the lane settings of its cycle
  wire [TKD_LANE_W-1:0] port_lane = car_sym_token[TKD_SY_LANE_LSB+:TKD_LANE_W];
  wire port_take = car_sym_valid && car_sym_token[TKD_SY_EPOCH_LSB+:TKD_EPOCH_W]
      == sch_cum_epoch[port_lane*TKD_EPOCH_W+:TKD_EPOCH_W];

  reg in_take;
  reg [CUM_FLOOR_W-1:0] in_floor;
  reg [CUM_FCODE_W-1:0] in_fcode;
  reg [CUM_GAIN_W-1:0] in_gain;
  reg [TKD_DCODE_W-1:0] in_dcode;
  reg [CUM_RATE_W-1:0] in_rate;
  reg [CUM_NCODE_W-1:0] in_ncode;
  reg [TKD_SY_DATA_W-1:0] in_re;
  reg [TKD_SY_DATA_W-1:0] in_im;
  reg [TKD_LANE_W-1:0] in_lane;
  reg [TKD_EPOCH_W-1:0] in_epoch;
  reg [TKD_SY_FLAG_W-1:0] in_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_take <= 1'b0;
    end else begin
      in_take <= port_take;
    end
  end

  wire block_unused_token = ^car_sym_token[TKD_SY_LANE_LSB-1:TKD_SY_DEC_LSB];

  always @(posedge clk) begin
    in_re <= car_sym_token[TKD_SY_I_LSB+:TKD_SY_DATA_W];
    in_im <= car_sym_token[TKD_SY_Q_LSB+:TKD_SY_DATA_W];
    in_lane <= car_sym_token[TKD_SY_LANE_LSB+:TKD_LANE_W];
    in_epoch <= car_sym_token[TKD_SY_EPOCH_LSB+:TKD_EPOCH_W];
    in_flags <= car_sym_token[TKD_SY_FLAG_LSB+:TKD_SY_FLAG_W];
    in_floor <= sch_cum_floor[port_lane*CUM_FLOOR_W+:CUM_FLOOR_W];
    in_fcode <= sch_cum_fcode[port_lane*CUM_FCODE_W+:CUM_FCODE_W];
    in_gain <= sch_cum_gain[port_lane*CUM_GAIN_W+:CUM_GAIN_W];
    in_dcode <= sch_cum_dcode[port_lane*TKD_DCODE_W+:TKD_DCODE_W];
    in_rate <= sch_cum_rate[port_lane*CUM_RATE_W+:CUM_RATE_W];
    in_ncode <= sch_cum_ncode[port_lane*CUM_NCODE_W+:CUM_NCODE_W];
  end


  // epoch changes clear the block state of a lane
  reg [TKD_LANES-1:0] lane_live;
  reg [TKD_EPOCH_W-1:0] lane_epoch[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] lane_restart;

  always @(*) begin
    for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
      lane_restart[lane] = !lane_live[lane]
          || lane_epoch[lane] != sch_cum_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_live <= {TKD_LANES{1'b0}};
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        lane_epoch[lane] <= {TKD_EPOCH_W{1'b0}};
      end
    end else begin
      lane_live <= {TKD_LANES{1'b1}};
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        lane_epoch[lane] <= sch_cum_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W];
      end
    end
  end

  // block state
  reg [TKD_LANES-1:0] blk_open;
  reg [CUM_COUNT_W-1:0] blk_count[0:TKD_LANES-1];

  reg ctx_take;
  reg ctx_block;
  reg ctx_open;
  reg [CUM_COUNT_W-1:0] ctx_count;
  reg [CUM_NCODE_W-1:0] ctx_ncode;
  reg [CUM_COUNT_W:0] ctx_length;
  reg ctx_add;
  reg ctx_close;
  reg [CUM_COUNT_W-1:0] ctx_count_next;

  // A token that passed the epoch check at the port is dropped if its lane's epoch changes while
  // it sits in the input register, because a stale BLOCK token would open a block of the old epoch.
  always @(*) begin
    ctx_take = in_take && !lane_restart[in_lane];
    ctx_block = ctx_take && in_flags[TKD_PF_BLOCK];
    ctx_open = ctx_block || (blk_open[in_lane] && !lane_restart[in_lane]);
    ctx_count = ctx_block ? {CUM_COUNT_W{1'b0}} : blk_count[in_lane];
    ctx_ncode = ctx_block ? in_ncode : blk_ncode[in_lane*CUM_NCODE_W+:CUM_NCODE_W];
    ctx_length = {{CUM_COUNT_W - 10{1'b0}}, 11'd1024} << ctx_ncode;
    ctx_add = ctx_take && ctx_open && !in_flags[TKD_PF_MARK]
        && {1'b0, ctx_count} < ctx_length;
    ctx_count_next = ctx_count + {{CUM_COUNT_W - 1{1'b0}}, ctx_add};
    ctx_close = ctx_take && ctx_open && in_flags[TKD_PF_BOUNDARY];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_open <= {TKD_LANES{1'b0}};
      blk_closed <= {TKD_LANES{1'b0}};
      blk_short <= {TKD_LANES{1'b0}};
    end else begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        if (lane_restart[lane]) begin
          blk_open[lane] <= 1'b0;
          blk_closed[lane] <= 1'b0;
        end
        if (block_done[lane]) begin
          blk_closed[lane] <= 1'b1;
        end
      end
      if (ctx_block || ctx_close) begin
        blk_open[in_lane] <= ctx_open && !ctx_close;
        blk_closed[in_lane] <= 1'b0;
        blk_short[in_lane] <= {1'b0, ctx_count_next} < ctx_length;
      end
    end
  end

  // symbol peak of the lane and the shift it gives a block
  reg [CUM_PEAK_W-1:0] peak_recent[0:TKD_LANES-1];
  reg [CUM_PEAK_W-1:0] peak_older[0:TKD_LANES-1];
  reg [CUM_PEAK_COUNT_W-1:0] peak_count[0:TKD_LANES-1];
  reg [CUM_PEAK_W-1:0] ctx_peak;
  reg [CUM_PEAK_W-1:0] ctx_magnitude;
  reg ctx_peak_take;
  reg ctx_peak_wrap;
  reg [CUM_SHIFT_W-1:0] ctx_block_shift;
  reg [CUM_SHIFT_W-1:0] ctx_shift;

  function [CUM_PEAK_W-1:0] magnitude;
    input [TKD_SY_DATA_W-1:0] value;
    begin
      magnitude = value[TKD_SY_DATA_W-1] ? ~value[CUM_PEAK_W-1:0] : value[CUM_PEAK_W-1:0];
    end
  endfunction

  function [CUM_SHIFT_W-1:0] peak_shift;
    input [CUM_PEAK_W-1:0] peak;
    begin
      casez (peak)
        15'b1??????????????, 15'b01?????????????: peak_shift = 3'd0;
        15'b001????????????: peak_shift = 3'd1;
        15'b0001???????????: peak_shift = 3'd2;
        15'b00001??????????: peak_shift = 3'd3;
        15'b000001?????????: peak_shift = 3'd4;
        15'b0000001????????: peak_shift = 3'd5;
        15'b00000001???????: peak_shift = 3'd6;
        15'b000000000000000: peak_shift = 3'd0;
        default: peak_shift = CUM_SHIFT_MAX[CUM_SHIFT_W-1:0];
      endcase
    end
  endfunction

  always @(*) begin
    ctx_peak = peak_recent[in_lane] | peak_older[in_lane];
    ctx_magnitude = magnitude(in_re) | magnitude(in_im);
    ctx_peak_take = ctx_take && !in_flags[TKD_PF_MARK];
    ctx_peak_wrap = peak_count[in_lane] == {CUM_PEAK_COUNT_W{1'b1}};
    ctx_block_shift = peak_shift(ctx_peak);
    ctx_shift = ctx_block ? ctx_block_shift : blk_shift[in_lane*CUM_SHIFT_W+:CUM_SHIFT_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        peak_recent[lane] <= {CUM_PEAK_W{1'b0}};
        peak_older[lane]  <= {CUM_PEAK_W{1'b0}};
        peak_count[lane]  <= {CUM_PEAK_COUNT_W{1'b0}};
      end
    end else begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        if (lane_restart[lane]) begin
          peak_recent[lane] <= {CUM_PEAK_W{1'b0}};
          peak_older[lane]  <= {CUM_PEAK_W{1'b0}};
          peak_count[lane]  <= {CUM_PEAK_COUNT_W{1'b0}};
        end
      end
      if (ctx_peak_take) begin
        peak_count[in_lane] <= peak_count[in_lane] + {{CUM_PEAK_COUNT_W - 1{1'b0}}, 1'b1};
        if (ctx_peak_wrap) begin
          peak_recent[in_lane] <= {CUM_PEAK_W{1'b0}};
          peak_older[in_lane]  <= peak_recent[in_lane] | ctx_magnitude;
        end else begin
          peak_recent[in_lane] <= peak_recent[in_lane] | ctx_magnitude;
        end
      end
    end
  end

  // counts and settings latched at the block start
  always @(posedge clk) begin
    if (ctx_take && ctx_open) begin
      blk_count[in_lane] <= ctx_count_next;
    end
    if (ctx_block) begin
      blk_epoch[in_lane*TKD_EPOCH_W+:TKD_EPOCH_W] <= in_epoch;
      blk_ncode[in_lane*CUM_NCODE_W+:CUM_NCODE_W] <= ctx_ncode;
      blk_shift[in_lane*CUM_SHIFT_W+:CUM_SHIFT_W] <= ctx_block_shift;
      blk_floor[in_lane*CUM_FLOOR_W+:CUM_FLOOR_W] <= in_floor;
      blk_fcode[in_lane*CUM_FCODE_W+:CUM_FCODE_W] <= in_fcode;
      blk_gain[in_lane*CUM_GAIN_W+:CUM_GAIN_W] <= in_gain;
      blk_dcode[in_lane*TKD_DCODE_W+:TKD_DCODE_W] <= in_dcode;
      blk_rate[in_lane*CUM_RATE_W+:CUM_RATE_W] <= in_rate;
    end
  end

  // noise gain of the held taps, last one of the epoch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_eqg_mant <= {TKD_LANES * TKD_EQG_MANT_W{1'b0}};
      blk_eqg_exp  <= {TKD_LANES * TKD_EQG_EXP_W{1'b0}};
    end else begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        if (lane_restart[lane]) begin
          blk_eqg_mant[lane*TKD_EQG_MANT_W+:TKD_EQG_MANT_W] <= {TKD_EQG_MANT_W{1'b0}};
          blk_eqg_exp[lane*TKD_EQG_EXP_W+:TKD_EQG_EXP_W] <= {TKD_EQG_EXP_W{1'b0}};
        end
      end
      if (car_cum_eqg_valid && car_cum_eqg_epoch
          == sch_cum_epoch[car_cum_eqg_lane*TKD_EPOCH_W+:TKD_EPOCH_W]) begin
        blk_eqg_mant[car_cum_eqg_lane*TKD_EQG_MANT_W+:TKD_EQG_MANT_W] <= car_cum_eqg_mant;
        blk_eqg_exp[car_cum_eqg_lane*TKD_EQG_EXP_W+:TKD_EQG_EXP_W] <= car_cum_eqg_exp;
      end
    end
  end

  // to the power pipeline, scaled by the block shift one cycle later
  reg pre_valid;
  reg [TKD_SY_DATA_W-1:0] pre_re;
  reg [TKD_SY_DATA_W-1:0] pre_im;
  reg [SIDE_W-1:0] pre_side;
  reg [CUM_SHIFT_W-1:0] pre_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid <= 1'b0;
      sym_valid <= 1'b0;
    end else begin
      pre_valid <= ctx_add || ctx_close;
      sym_valid <= pre_valid;
    end
  end

  always @(posedge clk) begin
    pre_re <= in_re;
    pre_im <= in_im;
    pre_shift <= ctx_shift;
    pre_side[SIDE_LANE+:TKD_LANE_W] <= in_lane;
    pre_side[SIDE_EPOCH+:TKD_EPOCH_W] <= in_epoch;
    pre_side[SIDE_ADD] <= ctx_add;
    pre_side[SIDE_FIRST] <= ctx_count == {CUM_COUNT_W{1'b0}};
    pre_side[SIDE_CLOSE] <= ctx_close;
  end

  function [TKD_SY_DATA_W-1:0] scaled;
    input [TKD_SY_DATA_W-1:0] value;
    input [CUM_SHIFT_W-1:0] shift;
    reg [TKD_SY_DATA_W+CUM_SHIFT_MAX-1:0] wide;
    begin
      wide = {{CUM_SHIFT_MAX{value[TKD_SY_DATA_W-1]}}, value} << shift;
      if (wide[TKD_SY_DATA_W+CUM_SHIFT_MAX-1:TKD_SY_DATA_W-1] == {CUM_SHIFT_MAX + 1{1'b0}}
          || wide[TKD_SY_DATA_W+CUM_SHIFT_MAX-1:TKD_SY_DATA_W-1] == {CUM_SHIFT_MAX + 1{1'b1}}) begin
        scaled = wide[TKD_SY_DATA_W-1:0];
      end else begin
        scaled = {value[TKD_SY_DATA_W-1], {TKD_SY_DATA_W - 1{!value[TKD_SY_DATA_W-1]}}};
      end
    end
  endfunction

  always @(posedge clk) begin
    sym_re   <= scaled(pre_re, pre_shift);
    sym_im   <= scaled(pre_im, pre_shift);
    sym_side <= pre_side;
  end
endmodule
