module tkd_sch_lane_record (
    clk,
    rst_n,
    lane_id,
    epoch_dem,
    time_zero,
    rate,
    offset,
    cls,
    dcode,
    capture_start,
    burst_first,
    bnd_out_index,
    block_end,
    acq_burst,
    error_due,
    cum_abort,
    fail_record,
    end_lock,
    end_lock_acq,
    end_hold,
    held_send,
    held_flush,
    commit_lock,
    decide_overflow,
    decide_stop,
    decide_ok,
    decide_fail,
    paused_overflow,
    ovf_rec,
    ovf_rec_first,
    ovf_rec_count,
    ovf_rec_token,
    ovf_rec_acq,
    ovf_rec_error,
    burst_clear,
    rec_ack,
    rec_req,
    rec_fields,
    end_held
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_dma_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam S = TKD_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire [TKD_LANE_W-1:0] lane_id;
  input wire [TKD_EPOCH_W-1:0] epoch_dem;
  input wire [TKD_TS_W-1:0] time_zero;
  input wire [SCH_RATE_W-1:0] rate;
  input wire [SCH_OFFSET_W-1:0] offset;
  input wire [TKD_CLS_W-1:0] cls;
  input wire [TKD_DCODE_W-1:0] dcode;
  input wire [S-1:0] capture_start;
  input wire [S-1:0] burst_first;
  input wire [S-1:0] bnd_out_index;
  input wire [S-1:0] block_end;
  input wire acq_burst;
  input wire error_due;
  input wire cum_abort;
  input wire fail_record;
  input wire end_lock;
  input wire end_lock_acq;
  input wire end_hold;
  input wire held_send;
  input wire held_flush;
  input wire commit_lock;
  input wire decide_overflow;
  input wire decide_stop;
  input wire decide_ok;
  input wire decide_fail;
  input wire paused_overflow;
  input wire ovf_rec;
  input wire [S-1:0] ovf_rec_first;
  input wire [S-1:0] ovf_rec_count;
  input wire ovf_rec_token;
  input wire ovf_rec_acq;
  input wire ovf_rec_error;
  input wire burst_clear;
  input wire rec_ack;
  output reg rec_req;
  output reg [TKD_DR_W-1:0] rec_fields;
  output reg end_held;

  reg [TKD_BURST_W-1:0] burst;

  // fields of an end burst held for the token of an earlier burst
  reg [S-1:0] held_first;
  reg [S-1:0] held_count;
  reg held_acq;
  reg held_error;

  // fields of the burst that ends in this cycle
  reg build;
  reg [S-1:0] first;
  reg [S-1:0] count;
  reg token;
  reg acq;
  reg reject;
  reg error;

  always @(*) begin
    build = 1'b1;
    first = burst_first;
    count = block_end - burst_first;
    token = 1'b1;
    acq = acq_burst;
    reject = 1'b0;
    error = 1'b0;
    if (fail_record) begin
      // failure before admission, no token and no rate, both views move on
      first = capture_start;
      count = {S{1'b0}};
      token = 1'b0;
      acq   = 1'b1;
      error = 1'b1;
    end else if (end_lock) begin
      build = !end_hold;
      count = bnd_out_index - burst_first;
      acq   = end_lock_acq && acq_burst;
      error = error_due;
    end else if (held_send || held_flush) begin
      // at an expiry the held burst has no token to come, and is written with zero symbols
      first = held_first;
      count = held_count;
      token = held_send;
      acq   = held_acq;
      error = held_error || held_flush;
    end else if (commit_lock) begin
      count = bnd_out_index - burst_first;
      acq   = 1'b0;
    end else if (decide_overflow) begin
      error = 1'b1;
    end else if (decide_stop) begin
      error = error_due;
    end else if (decide_ok) begin
      error = 1'b0;
    end else if (decide_fail) begin
      // reject, short block or abort ends the attempt at the pause
      reject = !cum_abort;
      error  = cum_abort;
    end else if (paused_overflow) begin
      // a lane still paused at the block end has no token for this burst
      count = {S{1'b0}};
      token = 1'b0;
      acq   = 1'b0;
      error = 1'b1;
    end else if (ovf_rec) begin
      first = ovf_rec_first;
      count = ovf_rec_count;
      token = ovf_rec_token;
      acq   = ovf_rec_acq;
      error = ovf_rec_error;
    end else begin
      build = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_req <= 1'b0;
      rec_fields <= {TKD_DR_W{1'b0}};
      burst <= {TKD_BURST_W{1'b0}};
      end_held <= 1'b0;
      held_first <= {S{1'b0}};
      held_count <= {S{1'b0}};
      held_acq <= 1'b0;
      held_error <= 1'b0;
    end else begin
      if (rec_req && rec_ack) begin
        rec_req <= 1'b0;
      end
      if (build) begin
        rec_fields <= {TKD_DR_W{1'b0}};
        rec_fields[TKD_DR_TIME_LSB+:TKD_TS_W] <= time_zero;
        rec_fields[TKD_DR_FIRST_SEQ_LSB+:S] <= first;
        rec_fields[TKD_DR_SAMPLES_LSB+:S] <= count;
        rec_fields[TKD_DR_RATE_LSB+:SCH_RATE_W] <= fail_record ? {SCH_RATE_W{1'b0}} : rate;
        rec_fields[TKD_DR_OFFSET_LSB+:SCH_OFFSET_W] <= fail_record ? {SCH_OFFSET_W{1'b0}} : offset;
        rec_fields[TKD_DR_BURST_LSB+:TKD_BURST_W] <= burst;
        rec_fields[TKD_DR_CLS_LSB+:TKD_CLS_W] <= cls;
        rec_fields[TKD_DR_DCODE_LSB+:TKD_DCODE_W] <= dcode;
        rec_fields[TKD_DR_LANE_LSB+:TKD_LANE_W] <= lane_id;
        rec_fields[TKD_DR_EPOCH_LSB+:TKD_EPOCH_W] <= epoch_dem;
        rec_fields[TKD_DR_TOKEN] <= token;
        rec_fields[TKD_DR_ACQ] <= acq;
        rec_fields[TKD_DR_REJECT] <= reject;
        rec_fields[TKD_DR_ERROR] <= error;
        rec_req <= 1'b1;
      end

      if (end_lock && end_hold) begin
        end_held   <= 1'b1;
        held_first <= first;
        held_count <= count;
        held_acq   <= acq;
        held_error <= error;
      end
      if (held_send || held_flush || burst_clear) begin
        end_held <= 1'b0;
      end

      // burst numbers restart with every demodulator epoch
      if (burst_clear) begin
        burst <= {TKD_BURST_W{1'b0}};
      end else if (build) begin
        burst <= burst + 1'b1;
      end
    end
  end

endmodule
