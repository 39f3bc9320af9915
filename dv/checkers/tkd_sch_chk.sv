module tkd_sch_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] reg_sch_lane_reset,
    input logic [  7:0] sch_reg_reset_done,
    input logic         sch_cap_cmd_valid,
    input logic [  2:0] sch_cap_cmd_op,
    input logic [  2:0] sch_cap_cmd_lane,
    input logic [  1:0] sch_cap_cmd_kind,
    input logic         cap_sch_cmd_done,
    input logic         cap_sch_cmd_accept,
    input logic [  7:0] cap_sch_boundary,
    input logic [  7:0] cap_sch_drained,
    input logic [  7:0] cap_sch_overflow,
    input logic [ 31:0] cap_sch_epoch_flat,
    input logic         sch_cap_ana_start,
    input logic         sch_cap_ana_abort,
    input logic         sch_cyc_job_valid,
    input logic         cyc_sch_job_ready,
    input logic [ 24:0] sch_cyc_job,
    input logic         sch_cyc_abort,
    input logic         cyc_sch_valid,
    input logic         sch_cum_job_valid,
    input logic         cum_sch_job_ready,
    input logic [  7:0] sch_cum_job,
    input logic         sch_cum_abort,
    input logic         cum_sch_valid,
    input logic         sch_llr_close_valid,
    input logic [  2:0] sch_llr_close_lane,
    input logic [  2:0] sch_cap_ana_lane,
    input logic [  7:0] lane_close_expire
);

  localparam logic [2:0] OP_RESTART = 3'd0;
  localparam logic [2:0] OP_DEMOD = 3'd1;
  localparam logic [2:0] OP_BND = 3'd2;
  localparam logic [2:0] OP_BLOCK = 3'd3;
  localparam logic [2:0] OP_RESUME = 3'd4;
  localparam logic [2:0] OP_END = 3'd5;
  localparam logic [2:0] OP_RESET = 3'd6;
  localparam logic [1:0] KIND_PAUSE = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;

  // lane phase as tkd_sch has commanded it
  logic [7:0] live;
  logic [7:0] demod;
  logic [7:0] stopping;
  logic [7:0] bnd_pending;
  logic [7:0] bnd_pause;
  logic [7:0] paused;
  logic       answer_due;
  logic [2:0] answer_lane;
  logic [2:0] answer_op;
  logic [1:0] answer_kind;
  logic [7:0] reset_seen;
  logic [7:0] reset_ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 8'd0;
      demod <= 8'd0;
      stopping <= 8'd0;
      bnd_pending <= 8'd0;
      bnd_pause <= 8'd0;
      paused <= 8'd0;
      answer_due <= 1'b0;
      answer_lane <= 3'd0;
      answer_op <= 3'd0;
      answer_kind <= 2'd0;
      reset_seen <= 8'd0;
      reset_ended <= 8'd0;
    end else begin
      reset_seen <= reg_sch_lane_reset;
      reset_ended <= sch_reg_reset_done;
      answer_due <= sch_cap_cmd_valid && ((sch_cap_cmd_op == OP_BND) || (sch_cap_cmd_op == OP_BLOCK)
                                          || (sch_cap_cmd_op == 3'd7));
      answer_lane <= sch_cap_cmd_lane;
      answer_op <= sch_cap_cmd_op;
      answer_kind <= sch_cap_cmd_kind;
      for (int l = 0; l < 8; l++) begin
        if (cap_sch_boundary[l] && bnd_pending[l]) begin
          bnd_pending[l] <= 1'b0;
          paused[l] <= bnd_pause[l];
        end
        if (cap_sch_overflow[l] && live[l]) begin
          stopping[l] <= 1'b1;
        end
        // tkd_cap may report an overflow before DEMOD together with its drain
        if (cap_sch_drained[l] && (stopping[l] || (cap_sch_overflow[l] && live[l]))) begin
          live[l] <= 1'b0;
          stopping[l] <= 1'b0;
        end
      end
      if (answer_due && cap_sch_cmd_done && cap_sch_cmd_accept && (answer_op == OP_BND)) begin
        bnd_pending[answer_lane] <= 1'b1;
        bnd_pause[answer_lane] <= (answer_kind == KIND_PAUSE);
        if (answer_kind == KIND_END) stopping[answer_lane] <= 1'b1;
      end
      // a command sets only its own lane's bits, so a drain of another lane in this cycle is kept
      if (sch_cap_cmd_valid) begin
        case (sch_cap_cmd_op)
          OP_RESTART: begin
            live[sch_cap_cmd_lane] <= 1'b1;
            demod[sch_cap_cmd_lane] <= 1'b0;
            stopping[sch_cap_cmd_lane] <= 1'b0;
            bnd_pending[sch_cap_cmd_lane] <= 1'b0;
            paused[sch_cap_cmd_lane] <= 1'b0;
          end
          OP_DEMOD: demod[sch_cap_cmd_lane] <= 1'b1;
          OP_RESUME: paused[sch_cap_cmd_lane] <= 1'b0;
          OP_END: stopping[sch_cap_cmd_lane] <= 1'b1;
          OP_RESET: begin
            stopping[sch_cap_cmd_lane] <= 1'b1;
            live[sch_cap_cmd_lane] <= 1'b1;
            bnd_pending[sch_cap_cmd_lane] <= 1'b0;
            paused[sch_cap_cmd_lane] <= 1'b0;
            demod[sch_cap_cmd_lane] <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  // commands per lane phase
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_cap_cmd_valid && (sch_cap_cmd_op == OP_RESTART)) |-> !live[sch_cap_cmd_lane])
  else $error("tkd_sch: RESTART for lane %0d before it drained", sch_cap_cmd_lane);

  a_demod :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_cap_cmd_valid && (sch_cap_cmd_op == OP_DEMOD))
    |-> (live[sch_cap_cmd_lane] && !demod[sch_cap_cmd_lane] && !stopping[sch_cap_cmd_lane]))
  else $error("tkd_sch: DEMOD for lane %0d outside a capture", sch_cap_cmd_lane);

  a_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_cap_cmd_valid && (sch_cap_cmd_op == OP_END))
    |-> (live[sch_cap_cmd_lane] && !demod[sch_cap_cmd_lane] && !stopping[sch_cap_cmd_lane]))
  else $error("tkd_sch: END for lane %0d after DEMOD or outside a capture", sch_cap_cmd_lane);

  a_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_cap_cmd_valid && (sch_cap_cmd_op == OP_RESUME)) |-> paused[sch_cap_cmd_lane])
  else $error("tkd_sch: RESUME for lane %0d that is not paused", sch_cap_cmd_lane);

  a_bnd_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_cap_cmd_valid && (sch_cap_cmd_op == OP_BND)) |-> !bnd_pending[sch_cap_cmd_lane])
  else $error("tkd_sch: BND for lane %0d while one is pending", sch_cap_cmd_lane);

  // cyclic job handshake
  logic cyc_running;
  logic cum_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_running <= 1'b0;
      cum_running <= 1'b0;
    end else begin
      if (sch_cyc_job_valid && cyc_sch_job_ready) cyc_running <= 1'b1;
      else if (cyc_sch_valid) cyc_running <= 1'b0;
      if (sch_cum_job_valid && cum_sch_job_ready) cum_running <= 1'b1;
      else if (cum_sch_valid) cum_running <= 1'b0;
    end
  end

  a_cyc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_cyc_job_valid && !cyc_sch_job_ready) |=> (sch_cyc_job_valid && $stable(sch_cyc_job)))
  else $error("tkd_sch: cyclic job withdrawn or changed before it was taken");

  a_cyc_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cyc_abort |-> cyc_running)
  else $error("tkd_sch: cyclic abort without a running job");

  a_cyc_one :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cyc_job_valid |-> !cyc_running)
  else $error("tkd_sch: cyclic job offered while one runs");

  a_ana_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_cap_ana_start |-> (sch_cyc_job_valid && cyc_sch_job_ready))
  else $error("tkd_sch: capture stream started without the cyclic handshake");

  // a job that lost its capture to a restart is cancelled and never starts the stream
  a_ana_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_cap_ana_start && sch_cap_cmd_valid && (sch_cap_cmd_op == OP_RESTART || sch_cap_cmd_op == OP_RESET))
    |-> (sch_cap_cmd_lane != sch_cap_ana_lane))
  else $error("tkd_sch: capture stream of lane %0d started with its RESTART or RESET", sch_cap_ana_lane);

  a_ana_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_cap_ana_start |-> (sch_cyc_job[6:3] == cap_sch_epoch_flat[sch_cap_ana_lane*4+:4]))
  else $error("tkd_sch: capture stream of lane %0d started for a job of another epoch", sch_cap_ana_lane);

  a_ana_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cap_ana_abort == sch_cyc_abort)
  else $error("tkd_sch: capture stream abort differs from the cyclic abort");

  a_cum_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sch_cum_job_valid && !cum_sch_job_ready) |=> (sch_cum_job_valid && $stable(sch_cum_job)))
  else $error("tkd_sch: cumulant job withdrawn or changed before it was taken");

  a_cum_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cum_abort |-> cum_running)
  else $error("tkd_sch: cumulant abort without a running job");

  a_cum_one :
  assert property (@(posedge clk) disable iff (!rst_n) sch_cum_job_valid |-> !cum_running)
  else $error("tkd_sch: cumulant job offered while one runs");

  // close token in the first cycle of a lane reset, a reset level held across the end starts anew, or for a
  // lane whose drain expired
  wire [7:0] close_lane_bit = 8'd1 << sch_llr_close_lane;

  a_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_llr_close_valid |-> |((reg_sch_lane_reset & (~reset_seen | reset_ended)) | (lane_close_expire & close_lane_bit)))
  else $error("tkd_sch: close token without a lane reset starting or a drain expiring");

endmodule

module tkd_sch_alloc_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [  63:0] alloc_map,
    input logic [   6:0] alloc_total,
    input logic [   7:0] alloc_granted,
    input logic [   7:0] lane_release,
    input logic [ 511:0] lane_masks,
    input logic [  55:0] lane_counts
);

  function automatic int ones(input logic [63:0] value);
    int n = 0;
    for (int i = 0; i < 64; i++) n += value[i];
    return n;
  endfunction

  logic [63:0] union_mask;
  logic        overlap;
  logic        counts_match;

  always_comb begin
    union_mask = 64'd0;
    overlap = 1'b0;
    counts_match = 1'b1;
    for (int l = 0; l < 8; l++) begin
      if (alloc_granted[l]) begin
        if (|(union_mask & lane_masks[l*64+:64])) overlap = 1'b1;
        union_mask = union_mask | lane_masks[l*64+:64];
        if (ones(lane_masks[l*64+:64]) != int'(lane_counts[l*7+:7])) counts_match = 1'b0;
      end
    end
  end

  a_slots_max :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_total <= 7'd56)
  else $error("tkd_sch: %0d slots reserved", alloc_total);

  a_slots_total :
  assert property (@(posedge clk) disable iff (!rst_n) ones(alloc_map) == int'(alloc_total))
  else $error("tkd_sch: slot map and reserved total differ");

  a_slots_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap)
  else $error("tkd_sch: two lanes hold the same slot");

  a_slots_map :
  assert property (@(posedge clk) disable iff (!rst_n) union_mask == alloc_map)
  else $error("tkd_sch: slot map is not the union of the granted classes");

  a_slots_count :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match)
  else $error("tkd_sch: a lane class does not hold its slot count");

  genvar g;
  generate
    for (g = 0; g < 8; g++) begin : g_keep
      a_slots_keep :
      assert property (@(posedge clk) disable iff (!rst_n)
        (alloc_granted[g] && !lane_release[g]) |=> (alloc_granted[g] && $stable(lane_counts[g*7+:7])))
      else $error("tkd_sch: lane %0d lost or changed its slots without a release", g);
    end
  endgenerate

endmodule

bind tkd_sch tkd_sch_chk u_tkd_sch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_sch_lane_reset(reg_sch_lane_reset),
    .sch_reg_reset_done(sch_reg_reset_done),
    .sch_cap_cmd_valid(sch_cap_cmd_valid),
    .sch_cap_cmd_op(sch_cap_cmd_op),
    .sch_cap_cmd_lane(sch_cap_cmd_lane),
    .sch_cap_cmd_kind(sch_cap_cmd_kind),
    .cap_sch_cmd_done(cap_sch_cmd_done),
    .cap_sch_cmd_accept(cap_sch_cmd_accept),
    .cap_sch_boundary(cap_sch_boundary),
    .cap_sch_drained(cap_sch_drained),
    .cap_sch_overflow(cap_sch_overflow),
    .cap_sch_epoch_flat(cap_sch_epoch),
    .sch_cap_ana_start(sch_cap_ana_start),
    .sch_cap_ana_abort(sch_cap_ana_abort),
    .sch_cyc_job_valid(sch_cyc_job_valid),
    .cyc_sch_job_ready(cyc_sch_job_ready),
    .sch_cyc_job(sch_cyc_job),
    .sch_cyc_abort(sch_cyc_abort),
    .cyc_sch_valid(cyc_sch_valid),
    .sch_cum_job_valid(sch_cum_job_valid),
    .cum_sch_job_ready(cum_sch_job_ready),
    .sch_cum_job(sch_cum_job),
    .sch_cum_abort(sch_cum_abort),
    .cum_sch_valid(cum_sch_valid),
    .sch_llr_close_valid(sch_llr_close_valid),
    .sch_llr_close_lane(sch_llr_close_lane),
    .sch_cap_ana_lane(sch_cap_ana_lane),
    .lane_close_expire(lane_close_expire)
);

// tkd_dma discards the fields of a lane only while an AXI error holds it in its stopping state, which the epoch
// step ends, so fields of an epoch with an error must not come after that step
module tkd_sch_error_record_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] dma_sch_error,
    input logic [ 7:0] reg_sch_lane_reset,
    input logic [31:0] sch_dma_epoch,
    input logic        record_valid,
    input logic [ 2:0] record_lane,
    input logic [ 3:0] record_epoch
);

  logic [31:0] epoch_seen;
  logic [31:0] epoch_last;
  logic [ 7:0] error_now;
  logic [ 7:0] error_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_seen <= 32'd0;
      epoch_last <= 32'd0;
      error_now <= 8'd0;
      error_last <= 8'd0;
    end else begin
      epoch_seen <= sch_dma_epoch;
      for (int l = 0; l < 8; l++) begin
        if (reg_sch_lane_reset[l]) begin
          error_now[l] <= 1'b0;
          error_last[l] <= 1'b0;
        end else if (sch_dma_epoch[l*4+:4] != epoch_seen[l*4+:4]) begin
          epoch_last[l*4+:4] <= epoch_seen[l*4+:4];
          error_last[l] <= error_now[l];
          error_now[l] <= dma_sch_error[l];
        end else if (dma_sch_error[l]) begin
          error_now[l] <= 1'b1;
        end
      end
    end
  end

  a_error_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(record_valid && !reg_sch_lane_reset[record_lane] && error_last[record_lane]
      && (record_epoch == epoch_last[record_lane*4+:4]) && (record_epoch != sch_dma_epoch[record_lane*4+:4])))
  else $error("tkd_sch: fields of lane %0d epoch %0d sent after the epoch step that follows its AXI error",
              record_lane, record_epoch);

endmodule

bind tkd_sch tkd_sch_error_record_chk u_tkd_sch_error_record_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dma_sch_error(dma_sch_error),
    .reg_sch_lane_reset(reg_sch_lane_reset),
    .sch_dma_epoch(sch_dma_epoch),
    .record_valid(sch_dma_rec_valid),
    .record_lane(sch_dma_rec[TKD_DR_LANE_LSB+:3]),
    .record_epoch(sch_dma_rec[TKD_DR_EPOCH_LSB+:4])
);

bind tkd_sch_alloc tkd_sch_alloc_chk u_tkd_sch_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_map(alloc_map),
    .alloc_total(alloc_total),
    .alloc_granted(alloc_granted),
    .lane_release(lane_release),
    .lane_masks({alloc_lane_mask[7], alloc_lane_mask[6], alloc_lane_mask[5], alloc_lane_mask[4],
                 alloc_lane_mask[3], alloc_lane_mask[2], alloc_lane_mask[1], alloc_lane_mask[0]}),
    .lane_counts({alloc_lane_count[7], alloc_lane_count[6], alloc_lane_count[5], alloc_lane_count[4],
                  alloc_lane_count[3], alloc_lane_count[2], alloc_lane_count[1], alloc_lane_count[0]})
);

// slot moves, also proved by dv/formal/tkd_sch_alloc.sby

module tkd_sch_alloc_move_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] alloc_granted,
    input logic [  7:0] lane_release,
    input logic         rp_swap,
    input logic [511:0] lane_masks
);

  genvar g;
  generate
    for (g = 0; g < 8; g++) begin : g_move
      a_slots_move :
      assert property (@(posedge clk) disable iff (!rst_n)
        (alloc_granted[g] && !lane_release[g] && !rp_swap) |=> $stable(lane_masks[g*64+:64]))
      else $error("tkd_sch: lane %0d slots moved outside a repack", g);
    end
  endgenerate

endmodule

bind tkd_sch_alloc tkd_sch_alloc_move_chk u_tkd_sch_alloc_move_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_granted(alloc_granted),
    .lane_release(lane_release),
    .rp_swap(rp_swap),
    .lane_masks({alloc_lane_mask[7], alloc_lane_mask[6], alloc_lane_mask[5], alloc_lane_mask[4],
                 alloc_lane_mask[3], alloc_lane_mask[2], alloc_lane_mask[1], alloc_lane_mask[0]})
);

// a lane's rate changes only to zero or to a confirmed value within the tolerance of the first rate
module tkd_sch_rate_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] rate,
    input logic [31:0] offset,
    input logic [ 2:0] analysis,
    input logic [31:0] confirm_low,
    input logic [32:0] confirm_high,
    input logic        result_valid,
    input logic [15:0] result_quality,
    input logic [16:0] confirm_level
);

  localparam logic [2:0] AN_CONFIRMED = 3'd5;

  logic signed [17:0] quality_wide;
  assign quality_wide = {{2{result_quality[15]}}, result_quality};

  logic window_open;
  assign window_open = confirm_low == 32'd0 && confirm_high == {1'b0, 32'hFFFF_FFFF};

  a_rate_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rate != $past(rate) || offset != $past(offset)) && (rate != 32'd0 || offset != 32'd0)
      |-> analysis == AN_CONFIRMED && rate >= confirm_low && {1'b0, rate} <= confirm_high)
  else $error("tkd_sch: rate %08x offset %08x taken without a confirmation", rate, offset);

  // a rate taken without a second capture comes from the result two cycles before, at the confirm level
  a_rate_certain :
  assert property (@(posedge clk) disable iff (!rst_n)
    rate != $past(rate) && rate != 32'd0 && window_open
      |-> $past(result_valid, 2) && $past(quality_wide, 2) >= $signed({1'b0, $past(confirm_level, 2)}))
  else $error("tkd_sch: rate %08x taken at once without a result at the confirm level", rate);

endmodule

bind tkd_sch_lane tkd_sch_rate_chk u_tkd_sch_rate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rate(rate),
    .offset(offset),
    .analysis(analysis),
    .confirm_low(u_confirm.confirm_low),
    .confirm_high(u_confirm.confirm_high),
    .result_valid(cyc_mine),
    .result_quality(cyc_result[79:64]),
    .confirm_level(cyc_confirm_level)
);
