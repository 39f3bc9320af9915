module tkd_tim (
    clk,
    rst_n,
    sch_tim_cal_we,
    sch_tim_cal_slot,
    sch_tim_cal_valid,
    sch_tim_cal_lane,
    sch_tim_replay,
    sch_tim_epoch,
    sch_tim_rot,
    sch_tim_rate,
    sch_tim_recip,
    sch_tim_bank,
    cap_tim_ready,
    tim_cap_pop,
    tim_cap_lane,
    cap_tim_valid,
    cap_tim_lane,
    cap_tim_sample,
    tim_car_valid,
    tim_car_token
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_tim_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire sch_tim_cal_we;
  input wire [TKD_SLOT_W-1:0] sch_tim_cal_slot;
  input wire sch_tim_cal_valid;
  input wire [TKD_LANE_W-1:0] sch_tim_cal_lane;
  input wire [TKD_LANES-1:0] sch_tim_replay;
  input wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_tim_epoch;
  input wire [TKD_LANES*TKD_NCO_W-1:0] sch_tim_rot;
  input wire [TKD_LANES*TIM_STEP_W-1:0] sch_tim_rate;
  input wire [TKD_LANES*TIM_RECIP_W-1:0] sch_tim_recip;
  input wire [TKD_LANES*TKD_BANK_W-1:0] sch_tim_bank;
  input wire [TKD_LANES-1:0] cap_tim_ready;
  output reg tim_cap_pop;
  output reg [TKD_LANE_W-1:0] tim_cap_lane;
  input wire cap_tim_valid;
  input wire [TKD_LANE_W-1:0] cap_tim_lane;
  input wire [TKD_DS_W-1:0] cap_tim_sample;
  output reg tim_car_valid;
  output reg [TKD_HS_W-1:0] tim_car_token;

  integer lane;
  integer stage;

  // calendar
  reg [TKD_SLOTS-1:0] cal_valid;
  reg [TKD_LANE_W-1:0] cal_lane[0:TKD_SLOTS-1];
  reg [TKD_SLOT_W-1:0] cal_slot;
  reg cal_entry_valid;
  reg [TKD_LANE_W-1:0] cal_entry_lane;
  reg [TKD_LANE_W-1:0] cal_spare_last;
  wire [TKD_SLOT_W-1:0] cal_slot_next;
  reg cal_owner_pop;
  reg [TKD_LANES-1:0] cal_spare_req;
  reg cal_spare_pop;
  reg [TKD_LANE_W-1:0] cal_spare_lane;
  reg [TKD_LANE_W-1:0] cal_candidate;
  integer offset;

  assign cal_slot_next = cal_slot + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_valid <= {TKD_SLOTS{1'b0}};
    end else if (sch_tim_cal_we) begin
      cal_valid[sch_tim_cal_slot] <= sch_tim_cal_valid;
    end
  end

  always @(posedge clk) begin
    if (sch_tim_cal_we) begin
      cal_lane[sch_tim_cal_slot] <= sch_tim_cal_lane;
    end
  end

  // entry of the next slot, with the write of this cycle bypassed so that it
  // takes effect at the next use
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_slot <= {TKD_SLOT_W{1'b0}};
      cal_entry_valid <= 1'b0;
      cal_entry_lane <= {TKD_LANE_W{1'b0}};
    end else begin
      cal_slot <= cal_slot_next;
      if (sch_tim_cal_we && sch_tim_cal_slot == cal_slot_next) begin
        cal_entry_valid <= sch_tim_cal_valid;
        cal_entry_lane  <= sch_tim_cal_lane;
      end else begin
        cal_entry_valid <= cal_valid[cal_slot_next];
        cal_entry_lane  <= cal_lane[cal_slot_next];
      end
    end
  end

  // slot owner first, then replay lanes round robin
  always @(*) begin
    cal_owner_pop  = cal_entry_valid && cap_tim_ready[cal_entry_lane];
    cal_spare_req  = sch_tim_replay & cap_tim_ready;
    cal_spare_pop  = |cal_spare_req;
    cal_spare_lane = cal_spare_last;
    for (offset = TKD_LANES; offset >= 1; offset = offset - 1) begin
      cal_candidate = cal_spare_last + offset[TKD_LANE_W-1:0];
      if (cal_spare_req[cal_candidate]) begin
        cal_spare_lane = cal_candidate;
      end
    end
    tim_cap_pop  = cal_owner_pop || cal_spare_pop;
    tim_cap_lane = cal_owner_pop ? cal_entry_lane : cal_spare_lane;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_spare_last <= {TKD_LANE_W{1'b1}};
    end else if (!cal_owner_pop && cal_spare_pop) begin
      cal_spare_last <= cal_spare_lane;
    end
  end

  // input check and lane settings
  reg [TKD_LANES-1:0] ctx_valid;
  reg [TKD_EPOCH_W-1:0] ctx_epoch[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] ctx_load;
  reg [TKD_LANES*TKD_EPOCH_W-1:0] ctx_sch_epoch;
  reg [TKD_LANES-1:0] ctx_epoch_moved;
  reg [TKD_NCO_W-1:0] set_rot[0:TKD_LANES-1];
  reg [TIM_STEP_W-1:0] set_rate[0:TKD_LANES-1];
  reg [TIM_RECIP_W-1:0] set_recip[0:TKD_LANES-1];
  reg [TKD_BANK_W-1:0] set_bank[0:TKD_LANES-1];

  wire [TKD_EPOCH_W-1:0] in_epoch;
  wire [TKD_DS_FLAG_W-1:0] in_flags;
  reg in_keep;
  reg in_first;
  reg in_load;
  reg [TKD_NCO_W-1:0] in_rot;
  reg [TIM_STEP_W-1:0] in_rate;
  reg [TIM_RECIP_W-1:0] in_recip;
  reg [TKD_BANK_W-1:0] in_bank;

  assign in_epoch = cap_tim_sample[TKD_LS_EPOCH_LSB+:TKD_EPOCH_W];
  assign in_flags = cap_tim_sample[TKD_DS_FLAG_LSB+:TKD_DS_FLAG_W];

  // any change of the scheduler's epoch empties the context, so that an epoch
  // number reused after the count wraps still starts afresh
  always @(*) begin
    for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
      ctx_epoch_moved[lane] = sch_tim_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W]
          != ctx_sch_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W];
    end
  end

  always @(*) begin
    in_keep = cap_tim_valid && in_epoch == sch_tim_epoch[cap_tim_lane*TKD_EPOCH_W+:TKD_EPOCH_W];
    in_first = !ctx_valid[cap_tim_lane] || ctx_epoch[cap_tim_lane] != in_epoch || ctx_epoch_moved[cap_tim_lane];
    in_load = in_first || ctx_load[cap_tim_lane];
    if (in_load) begin
      in_rot   = sch_tim_rot[cap_tim_lane*TKD_NCO_W+:TKD_NCO_W];
      in_rate  = sch_tim_rate[cap_tim_lane*TIM_STEP_W+:TIM_STEP_W];
      in_recip = sch_tim_recip[cap_tim_lane*TIM_RECIP_W+:TIM_RECIP_W];
      in_bank  = sch_tim_bank[cap_tim_lane*TKD_BANK_W+:TKD_BANK_W];
    end else begin
      in_rot   = set_rot[cap_tim_lane];
      in_rate  = set_rate[cap_tim_lane];
      in_recip = set_recip[cap_tim_lane];
      in_bank  = set_bank[cap_tim_lane];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= {TKD_LANES{1'b0}};
      ctx_load <= {TKD_LANES{1'b0}};
      ctx_sch_epoch <= {TKD_LANES * TKD_EPOCH_W{1'b0}};
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        ctx_epoch[lane] <= {TKD_EPOCH_W{1'b0}};
      end
    end else begin
      ctx_sch_epoch <= sch_tim_epoch;
      ctx_valid <= ctx_valid & ~ctx_epoch_moved;
      if (in_keep) begin
        ctx_valid[cap_tim_lane] <= 1'b1;
        ctx_epoch[cap_tim_lane] <= in_epoch;
        ctx_load[cap_tim_lane]  <= in_flags[TKD_DS_FLAG_BOUNDARY];
      end
    end
  end

  always @(posedge clk) begin
    if (in_keep && in_load) begin
      set_rot[cap_tim_lane]   <= in_rot;
      set_rate[cap_tim_lane]  <= in_rate;
      set_recip[cap_tim_lane] <= in_recip;
      set_bank[cap_tim_lane]  <= in_bank;
    end
  end

  // token tags along the pipeline, s0 is the input register
  reg tag_valid[0:TIM_TAG_STAGES-1];
  reg tag_first[0:TIM_TAG_STAGES-1];
  reg [TKD_LANE_W-1:0] tag_lane[0:TIM_TAG_STAGES-1];
  reg [TKD_SEQ_W-1:0] tag_seq[0:TIM_TAG_STAGES-1];
  reg [TKD_EPOCH_W-1:0] tag_epoch[0:TIM_TAG_STAGES-1];
  reg [TKD_DS_FLAG_W-1:0] tag_flags[0:TIM_TAG_STAGES-1];
  reg [TKD_BANK_W-1:0] tag_bank[0:TIM_TAG_STAGES-1];
  reg [TIM_STEP_W-1:0] tag_rate[0:3];
  reg [TIM_RECIP_W-1:0] tag_recip[0:5];
  reg [TKD_NCO_W-1:0] tim_rot_s0;
  reg [TKD_SMP_W-1:0] tim_re_s0;
  reg [TKD_SMP_W-1:0] tim_im_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < TIM_TAG_STAGES; stage = stage + 1) begin
        tag_valid[stage] <= 1'b0;
      end
    end else begin
      tag_valid[0] <= in_keep;
      for (stage = 1; stage < TIM_TAG_STAGES; stage = stage + 1) begin
        tag_valid[stage] <= tag_valid[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    tag_first[0] <= in_first;
    tag_lane[0] <= cap_tim_lane;
    tag_seq[0] <= cap_tim_sample[TKD_LS_SEQ_LSB+:TKD_SEQ_W];
    tag_epoch[0] <= in_epoch;
    tag_flags[0] <= in_flags;
    tag_bank[0] <= in_bank;
    tag_rate[0] <= in_rate;
    tag_recip[0] <= in_recip;
    tim_rot_s0 <= in_rot;
    tim_re_s0 <= cap_tim_sample[TKD_LS_I_LSB+:TKD_SMP_W];
    tim_im_s0 <= cap_tim_sample[TKD_LS_Q_LSB+:TKD_SMP_W];
    for (stage = 1; stage < TIM_TAG_STAGES; stage = stage + 1) begin
      tag_first[stage] <= tag_first[stage-1];
      tag_lane[stage]  <= tag_lane[stage-1];
      tag_seq[stage]   <= tag_seq[stage-1];
      tag_epoch[stage] <= tag_epoch[stage-1];
      tag_flags[stage] <= tag_flags[stage-1];
      tag_bank[stage]  <= tag_bank[stage-1];
    end
    for (stage = 2; stage < TIM_TAG_STAGES; stage = stage + 1) begin
    end
    for (stage = 1; stage < 4; stage = stage + 1) begin
      tag_rate[stage] <= tag_rate[stage-1];
    end
    for (stage = 1; stage < 6; stage = stage + 1) begin
      tag_recip[stage] <= tag_recip[stage-1];
    end
  end

  // datapath
  wire [TKD_SMP_W-1:0] rot_re_s5;
  wire [TKD_SMP_W-1:0] rot_im_s5;
  wire [1:0] nco_count_s5;
  wire [TIM_RECIP_W-1:0] nco_res_a_s5;
  wire [TIM_RECIP_W-2:0] nco_res_b_s5;
  wire [1:0] nco_index_s5;
  wire [1:0] far_count_s14;
  wire [1:0] far_index_s14;
  wire [TKD_SMP_W-1:0] far_a_re_s14;
  wire [TKD_SMP_W-1:0] far_a_im_s14;
  wire [TKD_SMP_W-1:0] far_b_re_s14;
  wire [TKD_SMP_W-1:0] far_b_im_s14;
  wire rrc_out_s22;
  wire rrc_out_s24;
  wire rrc_strobe_s24;
  wire [TKD_HS_SHIFT_W-1:0] lev_shift_s23;
  wire [TKD_HS_SHIFT_W-1:0] lev_shift_s24;
  wire [TKD_SMP_W-1:0] rrc_re_s24;
  wire [TKD_SMP_W-1:0] rrc_im_s24;
  wire gar_queue_we;
  wire [TKD_LANE_W-1:0] gar_queue_lane;
  wire [TIM_QUEUE_W-1:0] gar_queue_index;
  wire [TIM_CORR_W-1:0] gar_queue_corr;

  tkd_tim_rot u_rot (
      .clk(clk),
      .rot_valid_s0(tag_valid[0]),
      .rot_first_s0(tag_first[0]),
      .rot_lane_s0(tag_lane[0]),
      .rot_step_s0(tim_rot_s0),
      .rot_re_s0(tim_re_s0),
      .rot_im_s0(tim_im_s0),
      .rot_re_s5(rot_re_s5),
      .rot_im_s5(rot_im_s5)
  );

  tkd_tim_nco u_nco (
      .clk(clk),
      .rst_n(rst_n),
      .nco_first_s2(tag_first[2]),
      .nco_lane_s2(tag_lane[2]),
      .nco_valid_s3(tag_valid[3]),
      .nco_first_s3(tag_first[3]),
      .nco_lane_s3(tag_lane[3]),
      .nco_rate_s3(tag_rate[3]),
      .nco_valid_s4(tag_valid[4]),
      .nco_first_s4(tag_first[4]),
      .nco_lane_s4(tag_lane[4]),
      .gar_queue_we(gar_queue_we),
      .gar_queue_lane(gar_queue_lane),
      .gar_queue_index(gar_queue_index),
      .gar_queue_corr(gar_queue_corr),
      .nco_count_s5(nco_count_s5),
      .nco_res_a_s5(nco_res_a_s5),
      .nco_res_b_s5(nco_res_b_s5),
      .nco_index_s5(nco_index_s5)
  );

  tkd_tim_farrow u_farrow (
      .clk(clk),
      .far_valid_s5(tag_valid[5]),
      .far_first_s5(tag_first[5]),
      .far_lane_s5(tag_lane[5]),
      .far_re_s5(rot_re_s5),
      .far_im_s5(rot_im_s5),
      .far_count_s5(nco_count_s5),
      .far_res_a_s5(nco_res_a_s5),
      .far_res_b_s5(nco_res_b_s5),
      .far_index_s5(nco_index_s5),
      .far_recip_s5(tag_recip[5]),
      .far_count_s14(far_count_s14),
      .far_index_s14(far_index_s14),
      .far_a_re_s14(far_a_re_s14),
      .far_a_im_s14(far_a_im_s14),
      .far_b_re_s14(far_b_re_s14),
      .far_b_im_s14(far_b_im_s14)
  );

  tkd_tim_rrc u_rrc (
      .clk(clk),
      .rrc_valid_s14(tag_valid[14]),
      .rrc_first_s14(tag_first[14]),
      .rrc_lane_s14(tag_lane[14]),
      .rrc_bank_s14(tag_bank[14]),
      .rrc_count_s14(far_count_s14),
      .rrc_index_s14(far_index_s14),
      .rrc_a_re_s14(far_a_re_s14),
      .rrc_a_im_s14(far_a_im_s14),
      .rrc_b_re_s14(far_b_re_s14),
      .rrc_b_im_s14(far_b_im_s14),
      .rrc_shift_s23(lev_shift_s23),
      .rrc_out_s22(rrc_out_s22),
      .rrc_out_s24(rrc_out_s24),
      .rrc_strobe_s24(rrc_strobe_s24),
      .rrc_re_s24(rrc_re_s24),
      .rrc_im_s24(rrc_im_s24)
  );

  tkd_tim_level u_level (
      .clk(clk),
      .rst_n(rst_n),
      .lev_valid_s22(tag_valid[22]),
      .lev_first_s22(tag_first[22]),
      .lev_lane_s22(tag_lane[22]),
      .lev_out_s22(rrc_out_s22),
      .lev_re_s24(rrc_re_s24),
      .lev_im_s24(rrc_im_s24),
      .lev_shift_s23(lev_shift_s23),
      .lev_shift_s24(lev_shift_s24)
  );

  tkd_tim_gardner u_gardner (
      .clk(clk),
      .rst_n(rst_n),
      .gar_valid_s24(tag_valid[24]),
      .gar_first_s24(tag_first[24]),
      .gar_lane_s24(tag_lane[24]),
      .gar_bank_s24(tag_bank[24]),
      .gar_out_s24(rrc_out_s24),
      .gar_strobe_s24(rrc_strobe_s24),
      .gar_re_s24(rrc_re_s24),
      .gar_im_s24(rrc_im_s24),
      .gar_queue_we(gar_queue_we),
      .gar_queue_lane(gar_queue_lane),
      .gar_queue_index(gar_queue_index),
      .gar_queue_corr(gar_queue_corr)
  );

  // output token
  wire out_send;
  wire [TKD_HS_FLAG_W-1:0] out_flags;

  assign out_send = tag_valid[24] && (rrc_out_s24 || (|tag_flags[24]));
  assign out_flags = {
    !rrc_out_s24,
    tag_flags[24][TKD_DS_FLAG_BLOCK],
    tag_flags[24][TKD_DS_FLAG_BOUNDARY],
    rrc_out_s24 && rrc_strobe_s24
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_car_valid <= 1'b0;
    end else begin
      tim_car_valid <= out_send;
    end
  end

  always @(posedge clk) begin
    tim_car_token[TKD_HS_I_LSB+:TKD_HS_DATA_W] <= rrc_out_s24 ? rrc_re_s24 : {TKD_HS_DATA_W{1'b0}};
    tim_car_token[TKD_HS_Q_LSB+:TKD_HS_DATA_W] <= rrc_out_s24 ? rrc_im_s24 : {TKD_HS_DATA_W{1'b0}};
    tim_car_token[TKD_HS_SEQ_LSB+:TKD_SEQ_W] <= tag_seq[24];
    tim_car_token[TKD_HS_EPOCH_LSB+:TKD_EPOCH_W] <= tag_epoch[24];
    tim_car_token[TKD_HS_LANE_LSB+:TKD_LANE_W] <= tag_lane[24];
    tim_car_token[TKD_HS_FLAG_LSB+:TKD_HS_FLAG_W] <= out_flags;
    tim_car_token[TKD_HS_SHIFT_LSB+:TKD_HS_SHIFT_W] <= lev_shift_s24;
  end

endmodule
