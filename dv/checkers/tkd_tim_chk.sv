module tkd_tim_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         sch_tim_cal_we,
    input logic [  5:0] sch_tim_cal_slot,
    input logic         sch_tim_cal_valid,
    input logic [  2:0] sch_tim_cal_lane,
    input logic [  7:0] sch_tim_replay,
    input logic [  7:0] cap_tim_ready,
    input logic         tim_cap_pop,
    input logic [  2:0] tim_cap_lane,
    input logic         cap_tim_valid,
    input logic [  2:0] cap_tim_lane,
    input logic [ 69:0] cap_tim_sample,
    input logic         in_keep,
    input logic         cal_entry_valid,
    input logic [  2:0] cal_entry_lane,
    input logic [  2:0] cal_spare_last,
    input logic         tim_car_valid,
    input logic [ 78:0] tim_car_token
);

  localparam int LATENCY = 26;
  localparam int SEQ_LSB = 32;
  localparam int LANE_LSB = 68;
  localparam int SHIFT_LSB = 75;
  localparam int FLAG_LSB = 71;
  localparam int STROBE = 0;
  localparam int MARK = 3;

  // calendar shadow, independent of the design's prefetch
  logic [63:0] shadow_valid;
  logic [ 2:0] shadow_lane  [64];
  logic [ 5:0] shadow_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      shadow_slot  <= '0;
    end else begin
      shadow_slot <= shadow_slot + 6'd1;
      if (sch_tim_cal_we) begin
        shadow_valid[sch_tim_cal_slot] <= sch_tim_cal_valid;
        shadow_lane[sch_tim_cal_slot]  <= sch_tim_cal_lane;
      end
    end
  end

  logic owner_ready;
  logic spare_any;
  logic [7:0] spare_req;

  assign owner_ready = shadow_valid[shadow_slot] && cap_tim_ready[shadow_lane[shadow_slot]];
  assign spare_req = sch_tim_replay & cap_tim_ready;
  assign spare_any = |spare_req;

  // first requesting lane after the pointer
  function automatic logic [2:0] spare_pick(input logic [7:0] req, input logic [2:0] last);
    logic [2:0] pick;
    pick = last;
    for (int offset = 8; offset >= 1; offset--) begin
      if (req[last + 3'(offset)]) pick = last + 3'(offset);
    end
    return pick;
  endfunction

  a_entry_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_entry_valid == shadow_valid[shadow_slot]
      && (!cal_entry_valid || cal_entry_lane == shadow_lane[shadow_slot]))
  else $error("tkd_tim: slot %0d used with an entry the calendar does not hold", shadow_slot);

  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tim_cap_pop |-> cap_tim_ready[tim_cap_lane])
  else $error("tkd_tim: pop of lane %0d without a sample ready", tim_cap_lane);

  a_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      owner_ready |-> tim_cap_pop && tim_cap_lane == shadow_lane[shadow_slot])
  else $error("tkd_tim: slot %0d given away while its owner lane %0d is ready", shadow_slot,
              shadow_lane[shadow_slot]);

  a_spare_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_cap_pop && !owner_ready |-> sch_tim_replay[tim_cap_lane])
  else $error("tkd_tim: spare slot given to lane %0d, which is not in replay", tim_cap_lane);

  a_spare_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !owner_ready && spare_any |-> tim_cap_lane == spare_pick(spare_req, cal_spare_last))
  else $error("tkd_tim: spare slot to lane %0d out of round-robin order", tim_cap_lane);

  a_no_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n) owner_ready || spare_any |-> tim_cap_pop)
  else $error("tkd_tim: slot %0d left idle with a sample ready", shadow_slot);

  a_no_extra_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tim_cap_pop |-> owner_ready || spare_any)
  else $error("tkd_tim: pop without an owner or replay lane ready");

  // the sample follows its pop by one cycle
  a_sample_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_cap_pop |=> cap_tim_valid && cap_tim_lane == $past(tim_cap_lane))
  else $error("tkd_tim: popped sample did not arrive in the next cycle");

  a_sample_popped :
  assert property (@(posedge clk) disable iff (!rst_n) cap_tim_valid |-> $past(tim_cap_pop))
  else $error("tkd_tim: sample of lane %0d arrived without a pop", cap_tim_lane);

  // fixed latency from a kept sample to its token
  logic [LATENCY-1:0] kept_line;
  logic [LATENCY-1:0] flag_line;
  logic [2:0] lane_line[LATENCY];
  logic [31:0] seq_line[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_line <= '0;
      flag_line <= '0;
    end else begin
      kept_line <= {kept_line[LATENCY-2:0], in_keep};
      flag_line <= {flag_line[LATENCY-2:0], in_keep && (|cap_tim_sample[69:68])};
    end
  end

  always_ff @(posedge clk) begin
    lane_line[0] <= cap_tim_lane;
    seq_line[0]  <= cap_tim_sample[63:32];
    for (int i = 1; i < LATENCY; i++) begin
      lane_line[i] <= lane_line[i-1];
      seq_line[i]  <= seq_line[i-1];
    end
  end

  a_token_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_car_valid |-> kept_line[LATENCY-1]
      && tim_car_token[LANE_LSB+:3] == lane_line[LATENCY-1]
      && tim_car_token[SEQ_LSB+:32] == seq_line[LATENCY-1])
  else $error("tkd_tim: token of lane %0d seq %0d not 26 cycles after its sample",
              tim_car_token[LANE_LSB+:3], tim_car_token[SEQ_LSB+:32]);

  a_flag_token :
  assert property (@(posedge clk) disable iff (!rst_n) flag_line[LATENCY-1] |-> tim_car_valid)
  else $error("tkd_tim: flagged sample gave no token");

  a_mark_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_car_valid && tim_car_token[FLAG_LSB+MARK] |->
      tim_car_token[31:0] == '0 && !tim_car_token[FLAG_LSB+STROBE] && (|tim_car_token[FLAG_LSB+1+:2]))
  else $error("tkd_tim: mark token with data, strobe or no flag");

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_car_valid |-> $signed(tim_car_token[SHIFT_LSB+:4]) >= -1 && $signed(tim_car_token[SHIFT_LSB+:4]) <= 7)
  else $error("tkd_tim: level shift %0d outside -1 to 7", $signed(tim_car_token[SHIFT_LSB+:4]));

endmodule

module tkd_tim_context_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        valid_s3,
    input logic        first_s3,
    input logic [ 2:0] lane_s3,
    input logic        valid_s4,
    input logic        first_s4,
    input logic [ 2:0] lane_s4,
    input logic        pop_s4,
    input logic [ 4:0] read_s4,
    input logic [31:0] head_read_s3,
    input logic [31:0] head_now_s4,
    input logic        queue_we,
    input logic [ 2:0] queue_lane,
    input logic [ 4:0] queue_index,
    input logic        loop_valid,
    input logic        loop_first,
    input logic [ 2:0] loop_lane,
    input logic        valid_s0,
    input logic        first_s0,
    input logic [ 2:0] lane_s0,
    input logic [31:0] phase_s0,
    input logic [31:0] step_s0,
    input logic [29:0] acc_s4,
    input logic [31:0] sum_s4,
    input logic        valid_s5,
    input logic        first_s5,
    input logic [ 2:0] lane_s5,
    input logic [31:0] hist0_s5,
    input logic [31:0] hist1_s5,
    input logic [31:0] hist2_s5,
    input logic [31:0] sample_s5,
    input logic        valid_s14,
    input logic        first_s14,
    input logic [ 2:0] lane_s14,
    input logic [ 1:0] count_s14,
    input logic [31:0] newest_a_s14,
    input logic [31:0] newest_b_s14,
    input logic [31:0] line0_s14,
    input logic [31:0] line1_s14
);

  localparam int QUEUE_MAX = 17;

  // entries written by the loop filter and not yet taken by the nco
  logic [31:0] filled[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < 8; lane++) filled[lane] <= '0;
    end else begin
      for (int lane = 0; lane < 8; lane++) begin
        logic [31:0] next;
        next = filled[lane];
        // the write comes from a token ahead of the one in the loop stage
        if (queue_we && queue_lane == 3'(lane)) next[queue_index] = 1'b1;
        if (loop_valid && loop_first && loop_lane == 3'(lane)) next = '0;
        if (pop_s4 && lane_s4 == 3'(lane)) next[read_s4] = 1'b0;
        filled[lane] <= next;
      end
    end
  end

  logic [31:0] filled_q[8];
  logic [31:0] head_read_q;
  logic        next_same_lane;
  logic        filled_at_read;

  always_ff @(posedge clk) begin
    filled_q <= filled;
    head_read_q <= head_read_s3;
  end

  assign filled_at_read = filled_q[lane_s4][read_s4];

  assign next_same_lane = valid_s3 && !first_s3 && lane_s3 == lane_s4;

  // the correction must be in the queue before the sample that takes it reads it
  a_queue_written :
  assert property (@(posedge clk) disable iff (!rst_n) pop_s4 |-> filled_at_read)
  else $error("tkd_tim: lane %0d takes correction %0d before the loop filter wrote it", lane_s4, read_s4);

  a_queue_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) queue_we |-> !filled[queue_lane][queue_index])
  else $error("tkd_tim: lane %0d correction %0d overwritten before use", queue_lane, queue_index);

  for (genvar lane = 0; lane < 8; lane++) begin : g_lane
    a_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(filled[lane]) <= QUEUE_MAX)
    else $error("tkd_tim: lane %0d holds more than %0d corrections", lane, QUEUE_MAX);
  end

  // read in s2, used in s4: the head must still be the entry at the read pointer
  a_head_current :
  assert property (@(posedge clk) disable iff (!rst_n) pop_s4 |-> head_read_q == head_now_s4)
  else $error("tkd_tim: lane %0d queue head changed between read and use", lane_s4);

  // every context read finds what the previous sample of the lane wrote,
  // whichever cycle that sample came in
  logic [31:0] last_phase[8];
  logic [29:0] last_acc[8];
  logic [31:0] last_x[8][3];
  logic [31:0] last_u[8][2];

  always_ff @(posedge clk) begin
    if (valid_s0) last_phase[lane_s0] <= phase_s0 + step_s0;
    if (valid_s4) last_acc[lane_s4] <= sum_s4[29:0];
    if (valid_s5) begin
      last_x[lane_s5][0] <= first_s5 ? '0 : hist1_s5;
      last_x[lane_s5][1] <= first_s5 ? '0 : hist2_s5;
      last_x[lane_s5][2] <= sample_s5;
    end
    if (valid_s14) begin
      case (count_s14)
        2'd1: begin
          last_u[lane_s14][0] <= newest_a_s14;
          last_u[lane_s14][1] <= first_s14 ? '0 : last_u[lane_s14][0];
        end
        2'd2: begin
          last_u[lane_s14][0] <= newest_b_s14;
          last_u[lane_s14][1] <= newest_a_s14;
        end
        default: if (first_s14) begin
          last_u[lane_s14][0] <= '0;
          last_u[lane_s14][1] <= '0;
        end
      endcase
    end
  end

  a_phase_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s0 && !first_s0 |-> phase_s0 == last_phase[lane_s0])
  else $error("tkd_tim: lane %0d rotator phase does not follow its previous sample", lane_s0);

  a_acc_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s4 && !first_s4 |-> acc_s4 == last_acc[lane_s4])
  else $error("tkd_tim: lane %0d nco accumulator does not follow its previous sample", lane_s4);

  a_history_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && !first_s5 |->
      hist0_s5 == last_x[lane_s5][0] && hist1_s5 == last_x[lane_s5][1] && hist2_s5 == last_x[lane_s5][2])
  else $error("tkd_tim: lane %0d farrow history does not follow its previous sample", lane_s5);

  a_line_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s14 && !first_s14 |-> line0_s14 == last_u[lane_s14][0] && line1_s14 == last_u[lane_s14][1])
  else $error("tkd_tim: lane %0d filter delay line does not follow its previous sample", lane_s14);

  // two samples of a lane in a row never both take a correction, which the
  // head read of the second sample relies on
  a_single_take :
  assert property (@(posedge clk) disable iff (!rst_n) pop_s4 && next_same_lane |=> !pop_s4)
  else $error("tkd_tim: lane %0d took corrections in two consecutive samples", lane_s4);

endmodule

bind tkd_tim tkd_tim_chk u_tkd_tim_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sch_tim_cal_we   (sch_tim_cal_we),
    .sch_tim_cal_slot (sch_tim_cal_slot),
    .sch_tim_cal_valid(sch_tim_cal_valid),
    .sch_tim_cal_lane (sch_tim_cal_lane),
    .sch_tim_replay   (sch_tim_replay),
    .cap_tim_ready    (cap_tim_ready),
    .tim_cap_pop      (tim_cap_pop),
    .tim_cap_lane     (tim_cap_lane),
    .cap_tim_valid    (cap_tim_valid),
    .cap_tim_lane     (cap_tim_lane),
    .cap_tim_sample   (cap_tim_sample),
    .in_keep          (in_keep),
    .cal_entry_valid  (cal_entry_valid),
    .cal_entry_lane   (cal_entry_lane),
    .cal_spare_last   (cal_spare_last),
    .tim_car_valid    (tim_car_valid),
    .tim_car_token    (tim_car_token)
);

bind tkd_tim tkd_tim_context_chk u_tkd_tim_context_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_s3    (tag_valid[3]),
    .first_s3    (tag_first[3]),
    .lane_s3     (tag_lane[3]),
    .valid_s4    (tag_valid[4]),
    .first_s4    (tag_first[4]),
    .lane_s4     (tag_lane[4]),
    .pop_s4      (u_nco.nco_pop_s4),
    .read_s4     (u_nco.nco_read_s4),
    .head_read_s3(u_nco.nco_head_s3),
    .head_now_s4 (u_nco.nco_queue[{tag_lane[4], u_nco.nco_read_s4}*32+:32]),
    .queue_we    (gar_queue_we),
    .queue_lane  (gar_queue_lane),
    .queue_index (gar_queue_index),
    .loop_valid  (u_gardner.gar_valid[31]),
    .loop_first  (u_gardner.gar_first[31]),
    .loop_lane   (u_gardner.gar_lane[31]),
    .valid_s0    (tag_valid[0]),
    .first_s0    (tag_first[0]),
    .lane_s0     (tag_lane[0]),
    .phase_s0    (u_rot.rot_phase_s0),
    .step_s0     (tim_rot_s0),
    .acc_s4      (u_nco.nco_acc_s4),
    .sum_s4      (u_nco.nco_sum_s4),
    .valid_s5    (tag_valid[5]),
    .first_s5    (tag_first[5]),
    .lane_s5     (tag_lane[5]),
    .hist0_s5    (u_farrow.far_x0_s5),
    .hist1_s5    (u_farrow.far_x1_s5),
    .hist2_s5    (u_farrow.far_x2_s5),
    .sample_s5   (u_farrow.far_x3_s5),
    .valid_s14   (tag_valid[14]),
    .first_s14   (tag_first[14]),
    .lane_s14    (tag_lane[14]),
    .count_s14   (far_count_s14),
    .newest_a_s14({far_a_im_s14, far_a_re_s14}),
    .newest_b_s14({far_b_im_s14, far_b_re_s14}),
    .line0_s14   (u_rrc.rrc_old_s14[0]),
    .line1_s14   (u_rrc.rrc_old_s14[1])
);
