module tkd_cap_chk #(
    parameter int LANES  = 8,
    parameter int LANE_W = 3,
    parameter int ADDR_W = 12
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tim_cap_pop,
    input logic [LANE_W-1:0] tim_cap_lane,
    input logic [ LANES-1:0] cap_tim_ready,
    input logic              cmd_valid,
    input logic [       2:0] cmd_op,
    input logic              cmd_done,
    input logic              cmd_accept,
    input logic              ana_start,
    input logic [LANE_W-1:0] ana_start_lane,
    input logic [ LANES-1:0] capture_valid,
    input logic              ana_busy,
    input logic              wr_access,
    input logic              rd_access,
    input logic              ana_access,
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ana_addr,
    input logic [ADDR_W-1:0] ana_first,
    input logic [ADDR_W-1:0] ana_last
);

  localparam logic [2:0] OP_BND = 3'd2;
  localparam logic [2:0] OP_BLOCK = 3'd3;
  localparam logic [2:0] OP_RING = 3'd7;

  logic answered;
  assign answered = cmd_valid && (cmd_op == OP_BND || cmd_op == OP_BLOCK || cmd_op == OP_RING);

  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tim_cap_pop |-> cap_tim_ready[tim_cap_lane])
  else $error("tkd_cap: pop of lane %0d, which is not ready", tim_cap_lane);

  // one sram access a cycle
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({wr_access, rd_access, ana_access}) &&
      ram_en == (wr_access || rd_access || ana_access) && ram_we == wr_access)
  else $error("tkd_cap: more than one sram access in a cycle");

  a_answer :
  assert property (@(posedge clk) disable iff (!rst_n) answered |=> cmd_done)
  else $error("tkd_cap: BND, BLOCK or RING not answered in the next cycle");

  a_answer_only :
  assert property (@(posedge clk) disable iff (!rst_n) !answered |=> !cmd_done && !cmd_accept)
  else $error("tkd_cap: answer without a BND, BLOCK or RING");

  a_ana_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ana_start |-> capture_valid[ana_start_lane] && !ana_busy)
  else $error("tkd_cap: analysis start of lane %0d without a capture or while busy", ana_start_lane);

  a_ana_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      ana_access |-> ana_addr >= ana_first && ana_addr <= ana_last)
  else $error("tkd_cap: analysis read at %0d outside the capture", ana_addr);

endmodule

module tkd_cap_lane_chk #(
    parameter int ADDR_W = 12
) (
    input logic              clk,
    input logic              rst_n,
    input logic              cmd_valid,
    input logic [       2:0] cmd_op,
    input logic [       2:0] phase,
    input logic              restart_ok,
    input logic              capture_valid,
    input logic              cap_held,
    input logic              rd_en,
    input logic              paused,
    input logic [       4:0] ring_base,
    input logic [       5:0] ring_quota,
    input logic              wr_grant,
    input logic              wr_overflow,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_grant,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [       3:0] rd_n,
    input logic [       2:0] rd_off,
    input logic [  ADDR_W:0] rd_lag,
    input logic              in_word,
    input logic              wbuf_valid,
    input logic              word_drop,
    input logic              push,
    input logic [       3:0] ret_n,
    input logic [       3:0] fifo_wr_ptr,
    input logic              reset_take,
    input logic [       3:0] cmd_epoch,
    input logic [       3:0] epoch,
    input logic              pop,
    input logic [       4:0] fifo_count,
    input logic [       4:0] inflight
);

  localparam logic [2:0] OP_RESTART = 3'd0;
  localparam logic [2:0] OP_DEMOD = 3'd1;
  localparam logic [2:0] OP_RESUME = 3'd4;
  localparam logic [2:0] OP_END = 3'd5;
  localparam logic [2:0] PHASE_CAPTURE = 3'd1;
  localparam logic [2:0] PHASE_SKIP = 3'd2;
  localparam logic [2:0] PHASE_RUN = 3'd3;
  localparam logic [2:0] PHASE_STOP = 3'd4;

  int unsigned ring_lo;
  int unsigned ring_hi;
  assign ring_lo = int'(ring_base) * (1 << (ADDR_W - 5));
  assign ring_hi = (int'(ring_base) + int'(ring_quota)) * (1 << (ADDR_W - 5));

  // commands in each phase
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_op == OP_RESTART |-> restart_ok)
  else $error("tkd_cap: RESTART in phase %0d before the lane drained", phase);

  a_demod :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_op == OP_DEMOD |->
      phase == PHASE_STOP || ((phase == PHASE_SKIP || phase == PHASE_RUN) && capture_valid && !cap_held))
  else $error("tkd_cap: DEMOD in phase %0d or before the capture was read", phase);

  a_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_op == OP_RESUME |-> paused || phase == PHASE_STOP)
  else $error("tkd_cap: RESUME of a lane that is not paused");

  a_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_op == OP_END |-> phase == PHASE_STOP ||
      ((phase == PHASE_CAPTURE || phase == PHASE_SKIP || phase == PHASE_RUN) && !rd_en))
  else $error("tkd_cap: END in phase %0d or after DEMOD", phase);

  // own ring only
  a_write_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_grant && !wr_overflow |-> int'(wr_addr) >= ring_lo && int'(wr_addr) < ring_hi)
  else $error("tkd_cap: write at %0d outside the lane's ring", wr_addr);

  a_read_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant |-> int'(rd_addr) >= ring_lo && int'(rd_addr) < ring_hi)
  else $error("tkd_cap: read at %0d outside the lane's ring", rd_addr);

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_lag != 0 && rd_n != 0)
  else $error("tkd_cap: demod read of a word not yet written");

  // write buffer, credit and prefetch fifo
  a_write_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_word && wbuf_valid && !word_drop |-> wr_grant && !wr_overflow)
  else $error("tkd_cap: staging word arrived at a full write buffer");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant |-> 6'(fifo_count) + 6'(inflight) <= 6'd8)
  else $error("tkd_cap: read without prefetch credit");

  a_return_credit :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> inflight >= 5'd8)
  else $error("tkd_cap: read returned without credit taken");

  a_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> 6'(fifo_count) + 6'(ret_n) - 6'(pop) <= 6'd16)
  else $error("tkd_cap: prefetch fifo overflow");

  // the return is not rotated, so its word offset must match the fifo write slot
  logic [1:0] grant_pipe;
  logic [2:0] off_pipe[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_pipe <= 2'b00;
      off_pipe[0] <= 3'd0;
      off_pipe[1] <= 3'd0;
    end else begin
      grant_pipe <= {grant_pipe[0], rd_grant};
      off_pipe[0] <= rd_off;
      off_pipe[1] <= off_pipe[0];
    end
  end

  a_return_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> grant_pipe[1] && fifo_wr_ptr[2:0] == off_pipe[1])
  else $error("tkd_cap: read from offset %0d pushed at fifo slot %0d", off_pipe[1], fifo_wr_ptr);

  // RESTART waits for the drain, so only RESET must move the epoch past the reads in flight
  a_new_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) reset_take |-> cmd_epoch != epoch)
  else $error("tkd_cap: RESET keeps epoch %0d", epoch);

  a_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> fifo_count != 5'd0)
  else $error("tkd_cap: pop of an empty prefetch fifo");

endmodule

module tkd_cap_ring_chk #(
    parameter int LANES = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [LANES*32-1:0] held_mask,
    input logic [   LANES-1:0] restart_take,
    input logic [   LANES-1:0] act_valid,
    input logic [   LANES-1:0] pend_valid
);

  for (genvar a = 0; a < LANES; a++) begin : g_a
    a_restart_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        restart_take[a] |-> act_valid[a] || pend_valid[a])
    else $error("tkd_cap: RESTART of lane %0d without a ring", a);

    for (genvar b = a + 1; b < LANES; b++) begin : g_b
      a_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          (held_mask[a*32+:32] & held_mask[b*32+:32]) == 32'd0)
      else $error("tkd_cap: rings of lanes %0d and %0d overlap", a, b);
    end
  end

endmodule

bind tkd_cap tkd_cap_chk #(
    .LANES (LANES),
    .LANE_W(LANE_W),
    .ADDR_W(ADDR_W)
) u_tkd_cap_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tim_cap_pop   (tim_cap_pop),
    .tim_cap_lane  (tim_cap_lane),
    .cap_tim_ready (cap_tim_ready),
    .cmd_valid     (sch_cap_cmd_valid),
    .cmd_op        (sch_cap_cmd_op),
    .cmd_done      (cap_sch_cmd_done),
    .cmd_accept    (cap_sch_cmd_accept),
    .ana_start     (sch_cap_ana_start),
    .ana_start_lane(sch_cap_ana_lane),
    .capture_valid (lane_capture_valid),
    .ana_busy      (cap_sch_ana_busy),
    .wr_access     (wr_go && !wr_ovf),
    .rd_access     (rd_go),
    .ana_access    (ana_go),
    .ram_en        (ram_en),
    .ram_we        (ram_we),
    .ana_addr      (ana_addr),
    .ana_first     (u_ana.first),
    .ana_last      (u_ana.first + ADDR_W'(u_ana.last_word))
);

bind tkd_cap_lane tkd_cap_lane_chk #(
    .ADDR_W(ADDR_W)
) u_tkd_cap_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (cmd_valid),
    .cmd_op       (cmd_op),
    .phase        (phase),
    .restart_ok   (restart_ok),
    .capture_valid(capture_valid),
    .cap_held     (cap_held),
    .rd_en        (rd_en),
    .paused       (paused),
    .ring_base    (ring_base),
    .ring_quota   (ring_quota),
    .wr_grant     (wr_grant),
    .wr_overflow  (wr_overflow),
    .wr_addr      (wr_addr),
    .rd_grant     (rd_grant),
    .rd_addr      (rd_addr),
    .rd_n         (rd_n),
    .rd_off       (rd_off),
    .rd_lag       (rd_lag),
    .in_word      (in_word),
    .wbuf_valid   (wbuf_valid),
    .word_drop    (lane_new || end_take || rd_at_end || wr_ovf_now),
    .push         (push),
    .ret_n        (ret_n),
    .fifo_wr_ptr  (fifo_wr_ptr),
    .reset_take   (cmd_reset),
    .cmd_epoch    (cmd_epoch),
    .epoch        (epoch),
    .pop          (pop),
    .fifo_count   (fifo_count),
    .inflight     (inflight)
);

bind tkd_cap_ring tkd_cap_ring_chk #(
    .LANES(LANES)
) u_tkd_cap_ring_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .held_mask   (held_mask),
    .restart_take(restart_take),
    .act_valid   (act_valid),
    .pend_valid  (pend_valid)
);

// ring spans from base and quota, also proved by dv/formal/tkd_cap_ring.sby

module tkd_cap_ring_span_chk #(
    parameter int LANES = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ LANES*5-1:0] active_base,
    input logic [ LANES*6-1:0] active_quota,
    input logic [   LANES-1:0] restart_take,
    input logic [   LANES-1:0] reset_take,
    input logic [   LANES-1:0] lane_busy,
    input logic [   LANES-1:0] act_valid,
    input logic [   LANES-1:0] pend_valid
);

  function automatic logic [31:0] span(input logic [4:0] base, input logic [5:0] quota);
    span = '0;
    for (int u = 0; u < 32; u++) span[u] = (u >= int'(base)) && (u < int'(base) + int'(quota));
  endfunction

  logic [31:0] ring[LANES];
  logic [31:0] held[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) ring[l] = span(active_base[l*5+:5], active_quota[l*6+:6]);
  end

  // a replaced ring stays held until the lane has no read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) held[l] <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        held[l] <= (lane_busy[l] ? held[l] : '0)
            | (act_valid[l] && ((restart_take[l] && pend_valid[l]) || reset_take[l]) ? ring[l] : '0);
      end
    end
  end

  for (genvar a = 0; a < LANES; a++) begin : g_a
    a_ring_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        act_valid[a] |-> int'(active_base[a*5+:5]) + int'(active_quota[a*6+:6]) <= 32
            && active_quota[a*6+:6] >= 6'd2)
    else $error("tkd_cap: ring of lane %0d outside the RAM or below two units", a);

    for (genvar b = 0; b < LANES; b++) begin : g_b
      if (a != b) begin : g_other
        a_ring_apart :
        assert property (@(posedge clk) disable iff (!rst_n)
            act_valid[a] && act_valid[b] |-> (ring[a] & ring[b]) == 32'd0)
        else $error("tkd_cap: active rings of lanes %0d and %0d overlap", a, b);

        a_ring_held :
        assert property (@(posedge clk) disable iff (!rst_n)
            act_valid[a] |-> (ring[a] & held[b]) == 32'd0)
        else $error("tkd_cap: ring of lane %0d overlaps the held ring of lane %0d", a, b);
      end
    end
  end

endmodule

bind tkd_cap_ring tkd_cap_ring_span_chk #(
    .LANES(LANES)
) u_tkd_cap_ring_span_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .active_base (active_base),
    .active_quota(active_quota),
    .restart_take(restart_take),
    .reset_take  (reset_take),
    .lane_busy   (lane_busy),
    .act_valid   (act_valid),
    .pend_valid  (pend_valid)
);

module tkd_cap_early_chk #(
    parameter int SEQ_W = 32,
    parameter int LOW_W = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ready,
    input logic [            4:0] fifo_count,
    input logic [      SEQ_W-1:0] out_seq,
    input logic [SEQ_W-LOW_W-1:0] out_seq_high_next
);

  // registered forms of the combinational values they replace
  a_ready_count :
  assert property (@(posedge clk) disable iff (!rst_n) ready == (fifo_count != 0))
  else $error("tkd_cap_lane: ready %0d with fifo count %0d", ready, fifo_count);

  a_high_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      &out_seq[LOW_W-1:0] |-> out_seq_high_next == out_seq[SEQ_W-1:LOW_W] + 1'b1)
  else $error("tkd_cap_lane: stale upper sum at out_seq %0h", out_seq);

endmodule

bind tkd_cap_lane tkd_cap_early_chk #(
    .SEQ_W(TKD_SEQ_W),
    .LOW_W(SEQ_LOW_W)
) u_tkd_cap_early_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ready            (ready),
    .fifo_count       (fifo_count),
    .out_seq          (out_seq),
    .out_seq_high_next(out_seq_high_next)
);

module tkd_cap_ana_early_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       busy,
    input logic       active,
    input logic [1:0] buf_count,
    input logic [1:0] inflight,
    input logic       out_valid
);

  a_busy_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy == (active || buf_count != 2'd0 || inflight != 2'd0 || out_valid))
  else $error("tkd_cap_ana: busy %0d against its state", busy);

endmodule

bind tkd_cap_ana tkd_cap_ana_early_chk u_tkd_cap_ana_early_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .busy     (busy),
    .active   (active),
    .buf_count(buf_count),
    .inflight (inflight),
    .out_valid(out_valid)
);
