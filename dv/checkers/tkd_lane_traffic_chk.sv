// events go to the bench through the DPI function tkd_traffic_note, so only the tkd_top bench compiles
// this file

import "DPI-C" function void tkd_traffic_note(
  input int kind,
  input int lane,
  input int a,
  input int b,
  input int c
);

// event kinds, as numbered in dv/unit/top/top_traffic.h
localparam int TRAFFIC_CYC_START = 1;
localparam int TRAFFIC_CYC_END = 2;
localparam int TRAFFIC_CUM_START = 3;
localparam int TRAFFIC_CUM_END = 4;
localparam int TRAFFIC_CAPTURE_DONE = 5;
localparam int TRAFFIC_RESTART = 6;
localparam int TRAFFIC_REPLAY_ON = 7;
localparam int TRAFFIC_REPLAY_OFF = 8;
localparam int TRAFFIC_CAL_WRITE = 9;
localparam int TRAFFIC_EPOCH_FIRST = 10;
localparam int TRAFFIC_EPOCH_SPAN = 11;
localparam int TRAFFIC_ORDER_ERROR = 12;
localparam int TRAFFIC_OVERFLOW = 13;
localparam int TRAFFIC_RING = 14;
localparam int TRAFFIC_BOUNDARY = 15;
localparam int TRAFFIC_BND = 16;

module tkd_lane_traffic_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         sch_cyc_job_valid,
    input logic         cyc_sch_job_ready,
    input logic [ 24:0] sch_cyc_job,
    input logic         sch_cyc_abort,
    input logic         cyc_sch_valid,
    input logic [ 95:0] cyc_sch_result,
    input logic         sch_cum_job_valid,
    input logic         cum_sch_job_ready,
    input logic [  7:0] sch_cum_job,
    input logic         sch_cum_abort,
    input logic         cum_sch_valid,
    input logic [ 55:0] cum_sch_result,
    input logic [  7:0] cap_sch_capture_done,
    input logic [  7:0] cap_sch_overflow,
    input logic [  7:0] cap_sch_boundary,
    input logic [255:0] cap_sch_wr_seq,
    input logic         sch_cap_cmd_valid,
    input logic [  2:0] sch_cap_cmd_op,
    input logic [  2:0] sch_cap_cmd_lane,
    input logic [  3:0] sch_cap_cmd_epoch,
    input logic [ 31:0] sch_cap_cmd_index,
    input logic [ 31:0] sch_cap_cmd_anchor,
    input logic [  1:0] sch_cap_cmd_kind,
    input logic [  4:0] sch_cap_cmd_base,
    input logic [  5:0] sch_cap_cmd_quota,
    input logic         cap_sch_cmd_done,
    input logic         cap_sch_cmd_accept,
    input logic [127:0] cap_sch_backlog,
    input logic [  7:0] sch_tim_replay
);

  import "DPI-C" function void tkd_invariant_stop();

  localparam logic [2:0] OP_RESTART = 3'd0;
  localparam logic [2:0] OP_BND = 3'd2;
  localparam logic [2:0] OP_RING = 3'd7;

  logic       cyc_running;
  logic [2:0] cyc_lane;
  logic       cum_running;
  logic [2:0] cum_lane;
  logic [7:0] replay_q;
  logic [127:0] backlog_peak;
  logic [255:0] since_peak;
  logic         ring_due;
  logic [  2:0] ring_lane;
  logic [ 10:0] ring_span;
  logic         bnd_due;
  logic [  2:0] bnd_lane;
  logic [ 31:0] bnd_index;
  logic [  1:0] bnd_kind;

  wire cyc_take = sch_cyc_job_valid && cyc_sch_job_ready;
  wire cum_take = sch_cum_job_valid && cum_sch_job_ready;

  // jobs, from the handshake to the result or the abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_running <= 1'b0;
      cyc_lane <= 3'd0;
      cum_running <= 1'b0;
      cum_lane <= 3'd0;
    end else begin
      if (cyc_running && (cyc_sch_valid || sch_cyc_abort)) begin
        cyc_running <= 1'b0;
        tkd_traffic_note(TRAFFIC_CYC_END, int'(cyc_lane), sch_cyc_abort ? -1 : int'(cyc_sch_result[87:85]),
                         int'(cyc_sch_result[92:89]), 0);
      end
      if (cyc_take) begin
        cyc_running <= 1'b1;
        cyc_lane <= sch_cyc_job[2:0];
        tkd_traffic_note(TRAFFIC_CYC_START, int'(sch_cyc_job[2:0]), int'(sch_cyc_job[6:3]),
                         int'(sch_cyc_job[11:9]), 0);
      end
      if (cum_running && (cum_sch_valid || sch_cum_abort)) begin
        cum_running <= 1'b0;
        tkd_traffic_note(TRAFFIC_CUM_END, int'(cum_lane), sch_cum_abort ? -1 : int'(cum_sch_result[48:47]),
                         int'(cum_sch_result[3:0]), 0);
      end
      if (cum_take) begin
        cum_running <= 1'b1;
        cum_lane <= sch_cum_job[2:0];
        tkd_traffic_note(TRAFFIC_CUM_START, int'(sch_cum_job[2:0]), int'(sch_cum_job[6:3]), 0, 0);
      end
    end
  end

  // captures, restarts, overflows and replay per lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= 8'd0;
      backlog_peak <= 128'd0;
      since_peak <= 256'd0;
      ring_due <= 1'b0;
      ring_lane <= 3'd0;
      ring_span <= 11'd0;
      bnd_due <= 1'b0;
      bnd_lane <= 3'd0;
      bnd_index <= 32'd0;
      bnd_kind <= 2'd0;
    end else begin
      replay_q <= sch_tim_replay;
      // capture rings as tkd_sch hands them to tkd_cap, with the answer of the next cycle
      ring_due <= sch_cap_cmd_valid && (sch_cap_cmd_op == OP_RING);
      ring_lane <= sch_cap_cmd_lane;
      ring_span <= {sch_cap_cmd_quota, sch_cap_cmd_base};
      if (ring_due && cap_sch_cmd_done) begin
        tkd_traffic_note(TRAFFIC_RING, int'(ring_lane), int'(ring_span[4:0]), int'(ring_span[10:5]),
                         int'(cap_sch_cmd_accept));
      end
      // boundaries with their kind and the answer of the next cycle
      bnd_due <= sch_cap_cmd_valid && (sch_cap_cmd_op == OP_BND);
      bnd_lane <= sch_cap_cmd_lane;
      bnd_index <= sch_cap_cmd_index;
      bnd_kind <= sch_cap_cmd_kind;
      if (bnd_due && cap_sch_cmd_done) begin
        tkd_traffic_note(TRAFFIC_BND, int'(bnd_lane), int'(bnd_index), int'(bnd_kind), int'(cap_sch_cmd_accept));
      end
      if (sch_cap_cmd_valid && (sch_cap_cmd_op == OP_RESTART)) begin
        tkd_traffic_note(TRAFFIC_RESTART, int'(sch_cap_cmd_lane), int'(sch_cap_cmd_index), int'(sch_cap_cmd_anchor),
                         int'(sch_cap_cmd_epoch));
      end
      for (int l = 0; l < 8; l++) begin
        if (cap_sch_capture_done[l]) tkd_traffic_note(TRAFFIC_CAPTURE_DONE, l, 0, 0, 0);
        if (cap_sch_overflow[l]) begin
          tkd_traffic_note(TRAFFIC_OVERFLOW, l, int'(cap_sch_wr_seq[l*32+:32]), int'(cap_sch_backlog[l*16+:16]), 0);
        end
        if (cap_sch_boundary[l]) begin
          tkd_traffic_note(TRAFFIC_BOUNDARY, l, int'(cap_sch_wr_seq[l*32+:32]), int'(cap_sch_backlog[l*16+:16]), 0);
        end
        // the catch-up of an episode is timed from its largest backlog
        since_peak[l*32+:32] <= since_peak[l*32+:32] + 32'd1;
        if (sch_tim_replay[l] && !replay_q[l]) begin
          backlog_peak[l*16+:16] <= cap_sch_backlog[l*16+:16];
          since_peak[l*32+:32] <= 32'd0;
          tkd_traffic_note(TRAFFIC_REPLAY_ON, l, int'(cap_sch_backlog[l*16+:16]), 0, 0);
        end else if (sch_tim_replay[l] && (cap_sch_backlog[l*16+:16] > backlog_peak[l*16+:16])) begin
          backlog_peak[l*16+:16] <= cap_sch_backlog[l*16+:16];
          since_peak[l*32+:32] <= 32'd0;
        end
        if (!sch_tim_replay[l] && replay_q[l]) begin
          tkd_traffic_note(TRAFFIC_REPLAY_OFF, l, int'(backlog_peak[l*16+:16]), int'(since_peak[l*32+:32]),
                           int'(cap_sch_backlog[l*16+:16]));
        end
      end
    end
  end

  a_job_lane_cyc :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cyc_running && cyc_sch_valid) |-> (cyc_sch_result[95:93] == cyc_lane))
  else begin
    $error("tkd_lane_traffic: cyclic result of lane %0d for a job of lane %0d", cyc_sch_result[95:93], cyc_lane);
    tkd_invariant_stop();
  end

  a_job_lane_cum :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cum_running && cum_sch_valid) |-> (cum_sch_result[55:53] == cum_lane))
  else begin
    $error("tkd_lane_traffic: cumulant result of lane %0d for a job of lane %0d", cum_sch_result[55:53], cum_lane);
    tkd_invariant_stop();
  end

endmodule

module tkd_lane_order_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sch_tim_cal_we,
    input logic [ 5:0] sch_tim_cal_slot,
    input logic        sch_tim_cal_valid,
    input logic [ 2:0] sch_tim_cal_lane,
    input logic [31:0] sch_tim_epoch,
    input logic        cap_tim_valid,
    input logic [ 2:0] cap_tim_lane,
    input logic [69:0] cap_tim_sample
);

  import "DPI-C" function void tkd_invariant_stop();

  logic [   7:0] seen;
  logic [  31:0] last_epoch;
  logic [ 255:0] next_seq;
  logic [ 255:0] first_seq;

  wire [ 3:0] sample_epoch = cap_tim_sample[67:64];
  wire [31:0] sample_seq = cap_tim_sample[63:32];
  wire        live = cap_tim_valid && (sample_epoch == sch_tim_epoch[cap_tim_lane*4+:4]);
  wire        same_epoch = seen[cap_tim_lane] && (last_epoch[cap_tim_lane*4+:4] == sample_epoch);
  wire [31:0] want_seq = next_seq[cap_tim_lane*32+:32];

  // every sample of a lane and epoch that reaches tkd_tim follows the previous one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 8'd0;
      last_epoch <= 32'd0;
      next_seq <= 256'd0;
      first_seq <= 256'd0;
    end else begin
      if (sch_tim_cal_we) begin
        tkd_traffic_note(TRAFFIC_CAL_WRITE, int'(sch_tim_cal_lane), int'(sch_tim_cal_slot), int'(sch_tim_cal_valid), 0);
      end
      if (live) begin
        if (!same_epoch) begin
          if (seen[cap_tim_lane]) begin
            tkd_traffic_note(TRAFFIC_EPOCH_SPAN, int'(cap_tim_lane), int'(first_seq[cap_tim_lane*32+:32]),
                             int'(want_seq - first_seq[cap_tim_lane*32+:32]),
                             int'(last_epoch[cap_tim_lane*4+:4]));
          end
          tkd_traffic_note(TRAFFIC_EPOCH_FIRST, int'(cap_tim_lane), int'(sample_seq), int'(sample_epoch), 0);
          first_seq[cap_tim_lane*32+:32] <= sample_seq;
        end else if (sample_seq != want_seq) begin
          tkd_traffic_note(TRAFFIC_ORDER_ERROR, int'(cap_tim_lane), int'(sample_seq), int'(want_seq), 0);
        end
        seen[cap_tim_lane] <= 1'b1;
        last_epoch[cap_tim_lane*4+:4] <= sample_epoch;
        next_seq[cap_tim_lane*32+:32] <= sample_seq + 32'd1;
      end
    end
  end

  a_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) (live && same_epoch) |-> (sample_seq == want_seq))
  else begin
    $error("tkd_lane_order: lane %0d sample %0d after %0d", cap_tim_lane, sample_seq, want_seq - 32'd1);
    tkd_invariant_stop();
  end

endmodule

bind tkd_sch tkd_lane_traffic_chk u_tkd_lane_traffic_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sch_cyc_job_valid   (sch_cyc_job_valid),
    .cyc_sch_job_ready   (cyc_sch_job_ready),
    .sch_cyc_job         (sch_cyc_job),
    .sch_cyc_abort       (sch_cyc_abort),
    .cyc_sch_valid       (cyc_sch_valid),
    .cyc_sch_result      (cyc_sch_result),
    .sch_cum_job_valid   (sch_cum_job_valid),
    .cum_sch_job_ready   (cum_sch_job_ready),
    .sch_cum_job         (sch_cum_job),
    .sch_cum_abort       (sch_cum_abort),
    .cum_sch_valid       (cum_sch_valid),
    .cum_sch_result      (cum_sch_result),
    .cap_sch_capture_done(cap_sch_capture_done),
    .cap_sch_overflow    (cap_sch_overflow),
    .cap_sch_boundary    (cap_sch_boundary),
    .cap_sch_wr_seq      (cap_sch_wr_seq),
    .sch_cap_cmd_valid   (sch_cap_cmd_valid),
    .sch_cap_cmd_op      (sch_cap_cmd_op),
    .sch_cap_cmd_lane    (sch_cap_cmd_lane),
    .sch_cap_cmd_epoch   (sch_cap_cmd_epoch),
    .sch_cap_cmd_index   (sch_cap_cmd_index),
    .sch_cap_cmd_anchor  (sch_cap_cmd_anchor),
    .sch_cap_cmd_kind    (sch_cap_cmd_kind),
    .sch_cap_cmd_base    (sch_cap_cmd_base),
    .sch_cap_cmd_quota   (sch_cap_cmd_quota),
    .cap_sch_cmd_done    (cap_sch_cmd_done),
    .cap_sch_cmd_accept  (cap_sch_cmd_accept),
    .cap_sch_backlog     (cap_sch_backlog),
    .sch_tim_replay      (sch_tim_replay)
);

bind tkd_tim tkd_lane_order_chk u_tkd_lane_order_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_tim_cal_we   (sch_tim_cal_we),
    .sch_tim_cal_slot (sch_tim_cal_slot),
    .sch_tim_cal_valid(sch_tim_cal_valid),
    .sch_tim_cal_lane (sch_tim_cal_lane),
    .sch_tim_epoch    (sch_tim_epoch),
    .cap_tim_valid    (cap_tim_valid),
    .cap_tim_lane     (cap_tim_lane),
    .cap_tim_sample   (cap_tim_sample)
);
