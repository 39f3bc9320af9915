module tkd_cum_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sch_cum_job_valid,
    input logic        cum_sch_job_ready,
    input logic [ 7:0] sch_cum_job,
    input logic        sch_cum_abort,
    input logic        cum_sch_valid,
    input logic [55:0] cum_sch_result,
    input logic [ 7:0] cum_sch_block_done,
    input logic [ 5:0] cum_reg_node_addr,
    input logic        cum_recip_req,
    input logic [23:0] cum_recip_x,
    input logic        recip_cum_ack,
    input logic        recip_cum_valid,
    input logic        walk_read,
    input logic        sum_read,
    input logic [ 2:0] sum_lane,
    input logic [ 3:0] sum_term,
    input logic [ 7:0] blk_closed,
    input logic [ 7:0] blk_open,
    input logic [31:0] blk_epoch,
    input logic [31:0] sch_cum_epoch,
    input logic        term_valid,
    input logic        term_add,
    input logic [ 2:0] term_lane,
    input logic        mul_valid,
    input logic [ 5:0] mul_dst,
    input logic        add_valid,
    input logic [ 5:0] add_dst,
    input logic [63:0] busy
);

  localparam int BUDGET = 480;
  localparam int STATUS_LSB = 47;
  localparam int EPOCH_LSB = 49;
  localparam int LANE_LSB = 53;
  localparam logic [1:0] STATUS_ABORT = 2'd3;

  // job in flight
  logic       job_open;
  logic [2:0] job_lane;
  logic [3:0] job_epoch;
  logic       job_bank;
  logic [9:0] job_age;
  logic       abort_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      job_lane <= 3'd0;
      job_epoch <= 4'd0;
      job_bank <= 1'b0;
      job_age <= 10'd0;
      abort_due <= 1'b0;
    end else begin
      abort_due <= job_open && sch_cum_abort && !cum_sch_valid;
      if (sch_cum_job_valid && cum_sch_job_ready) begin
        job_open <= 1'b1;
        job_lane <= sch_cum_job[2:0];
        job_epoch <= sch_cum_job[6:3];
        job_bank <= sch_cum_job[7];
        job_age <= 10'd0;
      end else if (cum_sch_valid) begin
        job_open <= 1'b0;
      end else if (job_open) begin
        job_age <= job_age + 10'd1;
      end
    end
  end

  // handshakes
  a_ready_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job_open |-> !cum_sch_job_ready)
  else $error("tkd_cum: job ready while a job runs");

  a_result_for_job :
  assert property (@(posedge clk) disable iff (!rst_n) cum_sch_valid |-> job_open)
  else $error("tkd_cum: result without a job");

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cum_sch_valid |-> cum_sch_result[LANE_LSB+:3] == job_lane
      && cum_sch_result[EPOCH_LSB+:4] == job_epoch)
  else $error("tkd_cum: result lane or epoch differs from the job");

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) job_open |-> job_age < BUDGET[9:0])
  else $error("tkd_cum: job of lane %0d runs past %0d cycles", job_lane, BUDGET);

  // abort answered in the next cycle
  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_due |-> cum_sch_valid && cum_sch_result[STATUS_LSB+:2] == STATUS_ABORT)
  else $error("tkd_cum: abort not answered in the next cycle");

  // reciprocal port
  logic recip_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_open <= 1'b0;
    end else if (cum_recip_req && recip_cum_ack) begin
      recip_open <= 1'b1;
    end else if (recip_cum_valid) begin
      recip_open <= 1'b0;
    end
  end

  a_recip_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cum_recip_req && !recip_cum_ack |=> cum_recip_req && $stable(cum_recip_x))
  else $error("tkd_cum: reciprocal request dropped or changed before its ack");

  a_recip_single :
  assert property (@(posedge clk) disable iff (!rst_n) recip_open |-> !cum_recip_req)
  else $error("tkd_cum: second reciprocal request in flight");

  a_recip_result :
  assert property (@(posedge clk) disable iff (!rst_n) recip_cum_valid |-> recip_open)
  else $error("tkd_cum: reciprocal result without a request");

  a_recip_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cum_sch_job_ready |-> !recip_open && !cum_recip_req)
  else $error("tkd_cum: engine idle with a reciprocal request in flight");

  // tree reads stay in the bank of the job
  a_walk_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_read && job_open |-> cum_reg_node_addr[5] == job_bank)
  else $error("tkd_cum: node read outside bank %0d", job_bank);

  // accumulator access
  a_block_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cum_sch_block_done))
  else $error("tkd_cum: two block ends in one cycle");

  // an open block belongs to the epoch its lane had in the last cycle
  logic [31:0] epoch_last;
  logic [ 7:0] open_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_last <= 32'd0;
    end else begin
      epoch_last <= sch_cum_epoch;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      open_stale[lane] = blk_open[lane] && blk_epoch[lane*4+:4] != epoch_last[lane*4+:4];
    end
  end

  a_open_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) open_stale == 8'd0)
  else $error("tkd_cum: open block of an old epoch, lanes %b", open_stale);

  a_sum_term :
  assert property (@(posedge clk) disable iff (!rst_n) sum_read |-> sum_term < 4'd15)
  else $error("tkd_cum: sum %0d read", sum_term);

  a_sum_closed :
  assert property (@(posedge clk) disable iff (!rst_n) sum_read |-> blk_closed[sum_lane])
  else $error("tkd_cum: sums of lane %0d read without a closed block", sum_lane);

  a_sum_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_read |-> !(term_valid && term_add && term_lane == sum_lane))
  else $error("tkd_cum: sums of lane %0d read while a symbol is added", sum_lane);

  a_sum_lane :
  assert property (@(posedge clk) disable iff (!rst_n) sum_read |-> sum_lane == job_lane)
  else $error("tkd_cum: sums of lane %0d read for a job of lane %0d", sum_lane, job_lane);

  // register file writes
  a_mul_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mul_valid |-> busy[mul_dst])
  else $error("tkd_cum: product written to register %0d without a pending operation", mul_dst);

  a_add_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> busy[add_dst])
  else $error("tkd_cum: sum written to register %0d without a pending operation", add_dst);

  a_write_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_valid && add_valid |-> mul_dst != add_dst)
  else $error("tkd_cum: two writes to register %0d", mul_dst);

endmodule

bind tkd_cum tkd_cum_chk u_tkd_cum_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_cum_job_valid(sch_cum_job_valid),
    .cum_sch_job_ready(cum_sch_job_ready),
    .sch_cum_job(sch_cum_job),
    .sch_cum_abort(sch_cum_abort),
    .cum_sch_valid(cum_sch_valid),
    .cum_sch_result(cum_sch_result),
    .cum_sch_block_done(cum_sch_block_done),
    .cum_reg_node_addr(cum_reg_node_addr),
    .cum_recip_req(cum_recip_req),
    .cum_recip_x(cum_recip_x),
    .recip_cum_ack(recip_cum_ack),
    .recip_cum_valid(recip_cum_valid),
    .walk_read(u_engine.state == u_engine.ST_WALK_STEP),
    .sum_read(u_engine.issue_raw && u_engine.ir_op == u_engine.CUM_OP_RAW
              && u_engine.ir_a < 6'd15),
    .sum_lane(u_engine.sum_lane),
    .sum_term(u_engine.sum_term),
    .blk_closed(u_block.blk_closed),
    .blk_open(u_block.blk_open),
    .blk_epoch(u_block.blk_epoch),
    .sch_cum_epoch(sch_cum_epoch),
    .term_valid(u_accum.in_valid),
    .term_add(u_accum.in_add),
    .term_lane(u_accum.in_lane),
    .mul_valid(u_engine.mul_valid),
    .mul_dst(u_engine.mul_dst),
    .add_valid(u_engine.add_valid),
    .add_dst(u_engine.add_dst),
    .busy(u_engine.busy)
);
