module tkd_llr_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         input_overflow,
    input logic         c0_valid,
    input logic         c0_close,
    input logic [  2:0] c0_lane,
    input logic [  3:0] c0_epoch,
    input logic [  7:0] ctx_valid,
    input logic [  3:0] context_epoch,
    input logic         sc_apply_due,
    input logic         sc_apply_ready,
    input logic         pack_overflow,
    input logic         m2m4_overrun,
    input logic         llr_dma_valid,
    input logic [137:0] llr_dma_beat
);

  localparam int BEAT_LSB = 128;
  localparam int KIND_LSB = 130;
  localparam int EPOCH_LSB = 131;
  localparam int LANE_LSB = 135;
  localparam int PAD_LSB = 100;

  logic [1:0] beat_index;
  logic       kind;
  logic [3:0] epoch;
  logic [2:0] lane;

  assign beat_index = llr_dma_beat[BEAT_LSB+:2];
  assign kind = llr_dma_beat[KIND_LSB];
  assign epoch = llr_dma_beat[EPOCH_LSB+:4];
  assign lane = llr_dma_beat[LANE_LSB+:3];

  // group in progress on the beat port
  logic       group_open;
  logic [1:0] group_next;
  logic [2:0] group_lane;
  logic [3:0] group_epoch;
  logic [7:0] last_was_group_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open <= 1'b0;
      group_next <= 2'd0;
      group_lane <= 3'd0;
      group_epoch <= 4'd0;
      last_was_group_end <= 8'd0;
    end else if (llr_dma_valid) begin
      if (kind == 1'b0) begin
        group_open <= (beat_index != 2'd2);
        group_next <= beat_index + 2'd1;
        group_lane <= lane;
        group_epoch <= epoch;
        last_was_group_end[lane] <= (beat_index == 2'd2);
      end else begin
        last_was_group_end[lane] <= 1'b0;
      end
    end
  end

  a_group_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_dma_valid && !group_open |-> kind == 1'b1 || beat_index == 2'd0)
  else $error("tkd_llr: data beat %0d of lane %0d outside a group", beat_index, lane);

  a_group_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_dma_valid && group_open |->
      kind == 1'b0 && beat_index == group_next && lane == group_lane && epoch == group_epoch)
  else $error("tkd_llr: group of lane %0d broken by another beat", group_lane);

  a_record_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_dma_valid && kind == 1'b1 |-> beat_index == 2'd0 && llr_dma_beat[127:110] == '0)
  else $error("tkd_llr: record beat with beat index or padding bits set");

  // a padded record follows the last data beat of its lane
  a_record_after_pad :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_dma_valid && kind == 1'b1 && llr_dma_beat[PAD_LSB+:6] != '0 |->
      last_was_group_end[lane])
  else $error("tkd_llr: record of lane %0d with padding but no group before it", lane);

  // after a close, nothing more of the closed epoch
  logic [7:0] closed;
  logic [3:0] closed_epoch[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed <= 8'd0;
    end else if (c0_valid) begin
      if (c0_close && ctx_valid[c0_lane]) begin
        closed[c0_lane] <= 1'b1;
        closed_epoch[c0_lane] <= context_epoch;
      end else if (!c0_close) begin
        closed[c0_lane] <= 1'b0;
      end
    end
  end

  a_no_token_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      c0_valid && !c0_close && closed[c0_lane] |-> c0_epoch != closed_epoch[c0_lane])
  else $error("tkd_llr: token of lane %0d in its closed epoch", c0_lane);

  a_input_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !input_overflow)
  else $error("tkd_llr: input queue overflow");

  a_scale_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sc_apply_due |-> sc_apply_ready)
  else $error("tkd_llr: window result not ready at its switch point");

  a_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !pack_overflow)
  else $error("tkd_llr: beat queue overflow");

  a_window_job :
  assert property (@(posedge clk) disable iff (!rst_n) !m2m4_overrun)
  else $error("tkd_llr: window closed while the previous window of the lane waits");

endmodule

bind tkd_llr tkd_llr_chk u_tkd_llr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .input_overflow(input_overflow),
    .c0_valid(c0_valid),
    .c0_close(c0_close),
    .c0_lane(c0_lane),
    .c0_epoch(c0_epoch),
    .ctx_valid(ctx_valid),
    .context_epoch(ctx_epoch[c0_lane]),
    .sc_apply_due(sc_due),
    .sc_apply_ready(sc_ready),
    .pack_overflow(pack_overflow),
    .m2m4_overrun(m2m4_overrun),
    .llr_dma_valid(llr_dma_valid),
    .llr_dma_beat(llr_dma_beat)
);
