module tkd_car_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        port_keep,
    input logic [74:32] tim_car_token,
    input logic        car_sym_valid,
    input logic [84:0] car_sym_token,
    input logic        c1_valid,
    input logic [ 2:0] c1_lane,
    input logic        c1_first,
    input logic        c1_symbol,
    input logic [ 7:0] c1_index,
    input logic        queue_write,
    input logic [127:0] queue_valid,
    input logic [ 2:0] queue_lane,
    input logic [ 7:0] queue_index,
    input logic        decide_read,
    input logic [ 2:0] decide_lane,
    input logic        tap_write,
    input logic        tap_write_first,
    input logic [ 2:0] tap_lane,
    input logic        noise_request,
    input logic [ 2:0] noise_request_lane,
    input logic        noise_load,
    input logic [ 2:0] noise_lane,
    input logic        eqg_valid,
    input logic [ 5:0] eqg_exp,
    input logic        apsk_decide,
    input logic [ 2:0] apsk_lane,
    input logic [ 2:0] phase_lane,
    input logic [ 7:0] apsk_ready,
    input logic [ 7:0] lag_ready,
    input logic        phase_step,
    input logic [31:0] phase_base,
    input logic [31:0] phase_phi,
    input logic [31:0] phase_omega,
    input logic        phase_decide,
    input logic [31:0] phase_carry,
    input logic [31:0] phase_mean,
    input logic [32:0] phase_drift,
    input logic [31:0] phase_rate,
    input logic        start_reset,
    input logic        start_write,
    input logic [ 2:0] start_lane,
    input logic        start_correct
);

  localparam int LATENCY = 27;
  localparam int HS_SEQ_LSB = 32;
  localparam int HS_EPOCH_LSB = 64;
  localparam int HS_LANE_LSB = 68;
  localparam int HS_FLAG_LSB = 71;
  localparam int SY_DEC_LSB = 32;
  localparam int SY_SEQ_LSB = 42;
  localparam int SY_EPOCH_LSB = 74;
  localparam int SY_LANE_LSB = 78;
  localparam int SY_FLAG_LSB = 81;
  localparam int FLAG_BOUNDARY = 1;
  localparam int FLAG_BLOCK = 2;
  localparam int FLAG_MARK = 3;

  // kept tokens of the last 27 cycles
  logic        kept[LATENCY+1];
  logic [ 2:0] kept_lane[LATENCY+1];
  logic [ 3:0] kept_epoch[LATENCY+1];
  logic [31:0] kept_seq[LATENCY+1];
  logic [ 3:0] kept_flags[LATENCY+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 1; i <= LATENCY; i++) kept[i] <= 1'b0;
    end else begin
      kept[1] <= port_keep;
      for (int i = 2; i <= LATENCY; i++) kept[i] <= kept[i-1];
    end
  end

  always_ff @(posedge clk) begin
    kept_lane[1] <= tim_car_token[HS_LANE_LSB+:3];
    kept_epoch[1] <= tim_car_token[HS_EPOCH_LSB+:4];
    kept_seq[1] <= tim_car_token[HS_SEQ_LSB+:32];
    kept_flags[1] <= tim_car_token[HS_FLAG_LSB+:4];
    for (int i = 2; i <= LATENCY; i++) begin
      kept_lane[i] <= kept_lane[i-1];
      kept_epoch[i] <= kept_epoch[i-1];
      kept_seq[i] <= kept_seq[i-1];
      kept_flags[i] <= kept_flags[i-1];
    end
  end

  a_sym_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      car_sym_valid |-> kept[LATENCY]
      && car_sym_token[SY_LANE_LSB+:3] == kept_lane[LATENCY]
      && car_sym_token[SY_EPOCH_LSB+:4] == kept_epoch[LATENCY]
      && car_sym_token[SY_SEQ_LSB+:32] == kept_seq[LATENCY])
  else $error("tkd_car: symbol token without a T/2 token 27 cycles before");

  a_flags_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept[LATENCY] && (kept_flags[LATENCY][FLAG_BOUNDARY] || kept_flags[LATENCY][FLAG_BLOCK]) |->
      car_sym_valid
      && car_sym_token[SY_FLAG_LSB+FLAG_BOUNDARY] == kept_flags[LATENCY][FLAG_BOUNDARY]
      && car_sym_token[SY_FLAG_LSB+FLAG_BLOCK] == kept_flags[LATENCY][FLAG_BLOCK])
  else $error("tkd_car: BOUNDARY or BLOCK of lane %0d lost", kept_lane[LATENCY]);

  a_mark_content :
  assert property (@(posedge clk) disable iff (!rst_n)
      car_sym_valid && car_sym_token[SY_FLAG_LSB+FLAG_MARK] |->
      car_sym_token[31:0] == '0 && car_sym_token[SY_DEC_LSB+:6] == '0
      && (car_sym_token[SY_FLAG_LSB+FLAG_BOUNDARY] || car_sym_token[SY_FLAG_LSB+FLAG_BLOCK]))
  else $error("tkd_car: MARK token of lane %0d with data or without a flag", car_sym_token[SY_LANE_LSB+:3]);

  a_acq_label :
  assert property (@(posedge clk) disable iff (!rst_n)
      car_sym_valid && car_sym_token[SY_FLAG_LSB] |-> car_sym_token[SY_DEC_LSB+:6] == '0)
  else $error("tkd_car: label in ACQ");

  // the errors of symbol k - 16 must be in the queue when symbol k reads them
  logic [7:0] written[8][16];
  logic [8:0] count[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < 8; l++) count[l] <= '0;
    end else if (c1_valid && c1_symbol) begin
      if (c1_first) count[c1_lane] <= 9'd1;
      else if (count[c1_lane] != 9'h1ff) count[c1_lane] <= count[c1_lane] + 9'd1;
    end else if (c1_valid && c1_first) begin
      count[c1_lane] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_write) written[queue_lane][queue_index[3:0]] <= queue_index;
  end

  a_queue_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_valid && c1_symbol && !c1_first && count[c1_lane] >= 9'd16 |->
      written[c1_lane][c1_index[3:0]] == c1_index - 8'd16)
  else $error("tkd_car: errors of symbol %0d of lane %0d not written before use", c1_index - 8'd16, c1_lane);

  a_queue_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_valid && c1_symbol && queue_write && queue_lane == c1_lane |-> queue_index[3:0] != c1_index[3:0])
  else $error("tkd_car: queue entry of lane %0d written in the cycle it is read", c1_lane);

  // a new epoch starts with no pending update, whatever is still in flight
  a_queue_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_valid && c1_first |=> queue_valid[16*$past(c1_lane)+:16] == 16'h0000)
  else $error("tkd_car: lane %0d starts an epoch with a pending update", $past(c1_lane));

  // the gain scaling reads the taps one stage before the tap write, and only
  // the start state of an epoch is forwarded into it
  a_scale_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_read && tap_write && !tap_write_first |-> decide_lane != tap_lane)
  else $error("tkd_car: tap gain read of lane %0d races a tap write", decide_lane);

  // held taps must not change between the noise request and the job start
  logic [7:0] noise_waiting;
  logic [7:0] noise_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_waiting <= '0;
      noise_changed <= '0;
    end else begin
      if (tap_write && noise_waiting[tap_lane]) noise_changed[tap_lane] <= 1'b1;
      if (noise_load) noise_waiting[noise_lane] <= 1'b0;
      if (noise_request) begin
        noise_waiting[noise_request_lane] <= 1'b1;
        noise_changed[noise_request_lane] <= 1'b0;
      end
    end
  end

  a_noise_taps_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      noise_load |-> !noise_changed[noise_lane])
  else $error("tkd_car: taps of lane %0d changed before their noise gain job", noise_lane);

  a_eqg_exp :
  assert property (@(posedge clk) disable iff (!rst_n) eqg_valid |-> eqg_exp <= 6'd42)
  else $error("tkd_car: noise gain exponent %0d out of range", eqg_exp);

  // the block estimates must be ready when a decision loads phi and omega
  a_apsk_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apsk_decide |-> apsk_ready[apsk_lane])
  else $error("tkd_car: block estimates of lane %0d not ready at its class decision", apsk_lane);

  a_lag_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apsk_decide |-> lag_ready[apsk_lane])
  else $error("tkd_car: lag frequency of lane %0d not ready at its class decision", apsk_lane);

  // every start correction must come from a check window of the lane's own decision that ended after the
  // correction before it
  logic [7:0] start_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_done <= '0;
    end else begin
      if (start_reset || start_correct) start_done[apsk_lane] <= 1'b0;
      if (start_write) start_done[start_lane] <= 1'b1;
    end
  end

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start_correct |-> start_done[apsk_lane])
  else $error("tkd_car: start correction of lane %0d not ready at its loop step", apsk_lane);

  // the loop sums formed a stage early must equal those from the state the step reads
  a_phase_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_step |-> phase_base == phase_phi + {{4{phase_rate[31]}}, phase_rate[31:4]} + {31'd0, phase_rate[3]})
  else $error("tkd_car: phase step of lane %0d used a stale phi + omega", phase_lane);

  a_phase_drift :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_step |-> phase_drift == {phase_omega[31], phase_omega} - {phase_mean[31], phase_mean})
  else $error("tkd_car: phase step of lane %0d used a stale omega - omegam", phase_lane);

  a_phase_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_decide |-> phase_carry == {phase_phi[31:4] + phase_mean[31:4] + {27'd0, phase_mean[3]}, phase_phi[3:0]})
  else $error("tkd_car: decision of lane %0d used a stale held phase", phase_lane);

endmodule

bind tkd_car tkd_car_chk u_tkd_car_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_keep(port_keep),
    .tim_car_token(tim_car_token[74:32]),
    .car_sym_valid(car_sym_valid),
    .car_sym_token(car_sym_token),
    .c1_valid(in_valid_s1),
    .c1_lane(c1_lane),
    .c1_first(c1_first),
    .c1_symbol(c1_symbol),
    .c1_index(c1_index),
    .queue_write(queue_write),
    .queue_valid(queue_valid),
    .queue_lane(queue_slot[6:4]),
    .queue_index(pipe_side[30][SD_INDEX+:8]),
    .decide_read(pipe_valid[4] && pipe_side[4][SD_DECIDE]),
    .decide_lane(c4_lane),
    .tap_write(pipe_valid[5] && u_taps.tap_write),
    .tap_write_first(pipe_side[5][SD_FIRST]),
    .tap_lane(c5_lane),
    .noise_request(noise_request),
    .noise_request_lane(pipe_side[6][SD_LANE+:3]),
    .noise_load(u_noise.noise_state == 2'd1),
    .noise_lane(u_noise.noise_lane),
    .eqg_valid(car_cum_eqg_valid),
    .eqg_exp(car_cum_eqg_exp),
    .apsk_decide(pipe_valid[2] && pipe_side[2][SD_DECIDE]
                 && c2_cls >= TKD_CLS_BPSK && c2_cls <= TKD_CLS_64QAM),
    .apsk_lane(c2_lane),
    .phase_lane(c3_lane),
    .apsk_ready(apsk_ready),
    .lag_ready(lag_ready),
    .phase_step(pipe_valid[3] && pipe_side[3][SD_SYMBOL] && pipe_side[3][SD_PHASE]
                && !pipe_side[3][SD_FIRST] && !pipe_side[3][SD_DECIDE] && u_phase.ph_settle[c3_lane] == 5'd0),
    .phase_base(u_phase.c3_base),
    .phase_phi(u_phase.ph_phi[c3_lane]),
    .phase_omega(u_phase.ph_omega[c3_lane]),
    .phase_decide(pipe_valid[3] && pipe_side[3][SD_DECIDE] && !pipe_side[3][SD_FIRST]),
    .phase_carry(u_phase.c3_carry),
    .phase_mean(u_phase.ph_mean[c3_lane]),
    .phase_drift(u_phase.c3_drift),
    .phase_rate(pipe_side[3][SD_MODE+:2] == 2'd2 ? u_phase.ph_mean[c3_lane] : u_phase.ph_omega[c3_lane]),
    .start_reset(pipe_valid[2] && (pipe_side[2][SD_FIRST] || pipe_side[2][SD_DECIDE])),
    .start_write(u_apsk.start_write),
    .start_lane(u_apsk.start_lane),
    .start_correct(pipe_valid[2] && pipe_side[2][SD_CORRECT])
);
