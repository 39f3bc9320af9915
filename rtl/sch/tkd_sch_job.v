module tkd_sch_job (
    clk,
    rst_n,
    lane_req,
    lane_cancel,
    lane_weight,
    lane_budget,
    lane_job,
    cfg_base,
    job_grant,
    job_start,
    job_active,
    job_hold,
    job_valid,
    job_ready,
    job_word,
    job_abort,
    job_result_valid
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  parameter [SCH_COST_W-1:0] COST = 16'd480;
  parameter BASE_W = 24;
  parameter BUDGET_W = 24;
  parameter JOB_W = 8;

  localparam L = TKD_LANES;

  input wire clk;
  input wire rst_n;
  input wire [L-1:0] lane_req;
  input wire [L-1:0] lane_cancel;
  input wire [L*SCH_WEIGHT_W-1:0] lane_weight;
  input wire [L*BUDGET_W-1:0] lane_budget;
  input wire [L*JOB_W-1:0] lane_job;
  input wire [BASE_W-1:0] cfg_base;
  output wire [L-1:0] job_grant;
  output wire [L-1:0] job_start;
  output wire [L-1:0] job_active;
  input wire job_hold;
  output wire job_valid;
  input wire job_ready;
  output wire [JOB_W-1:0] job_word;
  output reg job_abort;
  input wire job_result_valid;

  // arbiter
  wire drr_grant;
  wire [TKD_LANE_W-1:0] drr_lane;
  wire drr_first;
  reg drr_done;

  tkd_drr #(
      .LANES(L),
      .COST_W(SCH_COST_W),
      .WEIGHT_W(SCH_WEIGHT_W),
      .BASE_W(BASE_W)
  ) u_drr (
      .clk(clk),
      .rst_n(rst_n),
      .req(lane_req),
      .cost({L{COST}}),
      .weight(lane_weight),
      .base(cfg_base),
      .grant(drr_grant),
      .grant_lane(drr_lane),
      .grant_first(drr_first),
      .done(drr_done)
  );

  // job in hand, its word is latched at the grant
  reg job_pending;
  reg job_running;
  reg job_doomed;
  reg job_aborted;
  reg [TKD_LANE_W-1:0] job_lane;
  reg [JOB_W-1:0] job_held;
  reg [BUDGET_W:0] job_timer;
  wire job_handshake;
  wire job_over;

  assign job_valid = job_pending && !job_hold;
  assign job_handshake = job_valid && job_ready;
  assign job_over = job_running && (job_timer >= {1'b0, lane_budget[job_lane*BUDGET_W+:BUDGET_W]});
  assign job_word = job_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_pending <= 1'b0;
      job_running <= 1'b0;
      job_doomed <= 1'b0;
      job_aborted <= 1'b0;
      job_lane <= {TKD_LANE_W{1'b0}};
      job_held <= {JOB_W{1'b0}};
      job_timer <= {(BUDGET_W + 1) {1'b0}};
      job_abort <= 1'b0;
      drr_done <= 1'b0;
    end else begin
      job_abort <= 1'b0;
      drr_done <= 1'b0;
      if (drr_grant) begin
        // the request behind a grant can be cancelled in the grant cycle
        job_pending <= 1'b1;
        job_doomed <= lane_cancel[drr_lane];
        job_lane <= drr_lane;
        job_held <= lane_job[drr_lane*JOB_W+:JOB_W];
      end else if (job_handshake) begin
        // a job cancelled while it waited is taken and aborted at once
        job_pending <= 1'b0;
        job_running <= 1'b1;
        job_aborted <= job_doomed || lane_cancel[job_lane];
        job_abort <= job_doomed || lane_cancel[job_lane];
        job_timer <= {(BUDGET_W + 1) {1'b0}};
      end else if (job_pending && lane_cancel[job_lane]) begin
        job_doomed <= 1'b1;
      end
      if (job_running) begin
        if (job_result_valid) begin
          job_running <= 1'b0;
          drr_done <= 1'b1;
        end else begin
          job_timer <= job_timer + 1'b1;
          if ((job_over || lane_cancel[job_lane]) && !job_aborted) begin
            job_abort <= 1'b1;
            job_aborted <= 1'b1;
          end
        end
      end
    end
  end

  // per-lane views
  genvar l;
  generate
    for (l = 0; l < L; l = l + 1) begin : g_lane
      assign job_grant[l] = drr_grant && (drr_lane == l);
      assign job_start[l] = job_handshake && !job_doomed && !lane_cancel[l] && (job_lane == l);
      assign job_active[l] = (job_pending || job_running) && (job_lane == l);
    end
  endgenerate

  wire job_unused = drr_first;

endmodule
