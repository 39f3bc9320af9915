module tkd_sch_cover_chk #(
    parameter int LANES = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [LANES*32-1:0] sch_reg_status,
    input logic [ LANES*7-1:0] sch_reg_event,
    input logic [   LANES-1:0] reg_sch_pending,
    input logic [   LANES-1:0] sch_tim_replay,
    input logic                llr_sch_req_valid,
    input logic [$clog2(LANES)-1:0] llr_sch_req_lane,
    input logic                repack_swap
);

  localparam int WORD_W = 32;
  localparam int EVENT_W = 7;
  localparam int EVENT_REFUSE = 5;
  localparam int STATES = 12;

  localparam logic [3:0] OFF = 4'd0;
  localparam logic [3:0] TUNE = 4'd1;
  localparam logic [3:0] CAPTURE = 4'd2;
  localparam logic [3:0] ANALYSE = 4'd3;
  localparam logic [3:0] ADMIT = 4'd4;
  localparam logic [3:0] ACQUIRE = 4'd5;
  localparam logic [3:0] DECIDE = 4'd6;
  localparam logic [3:0] RUN = 4'd7;
  localparam logic [3:0] RECLASS = 4'd8;
  localparam logic [3:0] BACKOFF = 4'd9;
  localparam logic [3:0] DRAIN = 4'd10;
  localparam logic [3:0] RESET = 4'd11;

  // STATUS.STATE follows the lane state one cycle late, so consecutive words give every transition
  logic [3:0] state[LANES];
  logic [3:0] last[LANES];
  logic [LANES-1:0] seen;
  logic [LANES-1:0] refused;
  logic [STATES-1:0] in_state;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) state[lane] = sch_reg_status[lane*WORD_W+:4];
    in_state = '0;
    for (int lane = 0; lane < LANES; lane++) if (state[lane] < 4'(STATES)) in_state[state[lane]] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
      refused <= '0;
    end else begin
      seen <= '1;
      for (int lane = 0; lane < LANES; lane++) begin
        last[lane] <= state[lane];
        if (state[lane] == OFF || state[lane] == RESET) refused[lane] <= 1'b0;
        else if (sch_reg_event[lane*EVENT_W+EVENT_REFUSE]) refused[lane] <= 1'b1;
      end
    end
  end

  function automatic logic moved(input logic [3:0] from, input logic [3:0] to);
    moved = 1'b0;
    for (int lane = 0; lane < LANES; lane++)
      if (seen[lane] && last[lane] == from && state[lane] == to) moved = 1'b1;
  endfunction

  function automatic logic admitted_after_refusal();
    admitted_after_refusal = 1'b0;
    for (int lane = 0; lane < LANES; lane++)
      if (seen[lane] && refused[lane] && last[lane] == ADMIT && state[lane] == ACQUIRE)
        admitted_after_refusal = 1'b1;
  endfunction

  // states
  c_sch_state_off :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[OFF]);
  c_sch_state_tune :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[TUNE]);
  c_sch_state_capture :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[CAPTURE]);
  c_sch_state_analyse :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ANALYSE]);
  c_sch_state_admit :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ADMIT]);
  c_sch_state_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[ACQUIRE]);
  c_sch_state_decide :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[DECIDE]);
  c_sch_state_run :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[RUN]);
  c_sch_state_reclass :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[RECLASS]);
  c_sch_state_backoff :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[BACKOFF]);
  c_sch_state_drain :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[DRAIN]);
  c_sch_state_reset :
  cover property (@(posedge clk) disable iff (!rst_n) in_state[RESET]);

  // transitions of the state table
  c_sch_off_tune :
  cover property (@(posedge clk) disable iff (!rst_n) moved(OFF, TUNE));
  c_sch_off_capture :
  cover property (@(posedge clk) disable iff (!rst_n) moved(OFF, CAPTURE));
  c_sch_tune_capture :
  cover property (@(posedge clk) disable iff (!rst_n) moved(TUNE, CAPTURE));
  c_sch_capture_analyse :
  cover property (@(posedge clk) disable iff (!rst_n) moved(CAPTURE, ANALYSE));
  c_sch_analyse_capture :
  cover property (@(posedge clk) disable iff (!rst_n) moved(ANALYSE, CAPTURE));
  c_sch_analyse_admit :
  cover property (@(posedge clk) disable iff (!rst_n) moved(ANALYSE, ADMIT));
  c_sch_analyse_backoff :
  cover property (@(posedge clk) disable iff (!rst_n) moved(ANALYSE, BACKOFF));
  c_sch_admit_acquire :
  cover property (@(posedge clk) disable iff (!rst_n) moved(ADMIT, ACQUIRE));
  c_sch_admit_backoff :
  cover property (@(posedge clk) disable iff (!rst_n) moved(ADMIT, BACKOFF));
  c_sch_acquire_decide :
  cover property (@(posedge clk) disable iff (!rst_n) moved(ACQUIRE, DECIDE));
  c_sch_decide_run :
  cover property (@(posedge clk) disable iff (!rst_n) moved(DECIDE, RUN));
  c_sch_decide_backoff :
  cover property (@(posedge clk) disable iff (!rst_n) moved(DECIDE, BACKOFF));
  c_sch_run_reclass :
  cover property (@(posedge clk) disable iff (!rst_n) moved(RUN, RECLASS));
  c_sch_reclass_decide :
  cover property (@(posedge clk) disable iff (!rst_n) moved(RECLASS, DECIDE));
  c_sch_backoff_capture :
  cover property (@(posedge clk) disable iff (!rst_n) moved(BACKOFF, CAPTURE));
  c_sch_acquire_drain :
  cover property (@(posedge clk) disable iff (!rst_n) moved(ACQUIRE, DRAIN));
  c_sch_decide_drain :
  cover property (@(posedge clk) disable iff (!rst_n) moved(DECIDE, DRAIN));
  c_sch_run_drain :
  cover property (@(posedge clk) disable iff (!rst_n) moved(RUN, DRAIN));
  c_sch_reclass_drain :
  cover property (@(posedge clk) disable iff (!rst_n) moved(RECLASS, DRAIN));
  c_sch_drain_capture :
  cover property (@(posedge clk) disable iff (!rst_n) moved(DRAIN, CAPTURE));
  c_sch_drain_backoff :
  cover property (@(posedge clk) disable iff (!rst_n) moved(DRAIN, BACKOFF));
  c_sch_drain_off :
  cover property (@(posedge clk) disable iff (!rst_n) moved(DRAIN, OFF));
  c_sch_reset_off :
  cover property (@(posedge clk) disable iff (!rst_n) moved(RESET, OFF));

  // admission, repack and reclassification
  c_sch_refused_admitted :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_after_refusal());

  c_sch_repack_replay :
  cover property (@(posedge clk) disable iff (!rst_n) repack_swap && |sch_tim_replay);

  c_sch_reclass_pending :
  cover property (@(posedge clk) disable iff (!rst_n) llr_sch_req_valid && reg_sch_pending[llr_sch_req_lane]);

endmodule

bind tkd_sch tkd_sch_cover_chk #(
    .LANES(L)
) u_tkd_sch_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_reg_status(sch_reg_status),
    .sch_reg_event(sch_reg_event),
    .reg_sch_pending(reg_sch_pending),
    .sch_tim_replay(sch_tim_replay),
    .llr_sch_req_valid(llr_sch_req_valid),
    .llr_sch_req_lane(llr_sch_req[TKD_RQ_LANE_LSB+:TKD_LANE_W]),
    .repack_swap(u_alloc.rp_swap)
);
