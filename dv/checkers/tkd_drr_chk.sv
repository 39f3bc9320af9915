module tkd_drr_chk #(
    parameter LANES    = 8,
    parameter WEIGHT_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [         LANES-1:0] req,
    input logic [LANES*WEIGHT_W-1:0] weight,
    input logic                      grant,
    input logic [ $clog2(LANES)-1:0] grant_lane,
    input logic                      grant_first,
    input logic                      done
);

  localparam int LANE_W = $clog2(LANES);
  localparam int WAIT_W = $clog2(LANES) + 1;

  logic                      chk_busy;
  logic [         LANES-1:0] chk_req_q;
  logic [LANES*WEIGHT_W-1:0] chk_weight_q;
  logic [        WAIT_W-1:0] chk_jobs_waited[LANES];

  // outstanding item, requests of the deciding cycle, jobs started by
  // other lanes since each requesting lane last started one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_busy <= 1'b0;
      chk_req_q <= '0;
      chk_weight_q <= '0;
      for (int lane = 0; lane < LANES; lane++) chk_jobs_waited[lane] <= '0;
    end else begin
      chk_req_q <= req;
      chk_weight_q <= weight;
      if (grant) chk_busy <= 1'b1;
      else if (done) chk_busy <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (!req[lane] || weight[lane*WEIGHT_W+:WEIGHT_W] == '0
            || (grant && grant_first && grant_lane == LANE_W'(lane))) begin
          chk_jobs_waited[lane] <= '0;
        end else if (grant && grant_first && chk_jobs_waited[lane] < WAIT_W'(LANES)) begin
          chk_jobs_waited[lane] <= chk_jobs_waited[lane] + 1'b1;
        end
      end
    end
  end

  a_one_item :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !chk_busy)
  else $error("tkd_drr: grant while an item is outstanding");

  a_done_item :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> chk_busy)
  else $error("tkd_drr: done without an outstanding item");

  a_grant_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> chk_req_q[grant_lane] && chk_weight_q[grant_lane*WEIGHT_W+:WEIGHT_W] != '0)
  else $error("tkd_drr: grant to lane %0d, which did not request with a weight", grant_lane);

  a_grant_lane :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> 32'(grant_lane) < LANES)
  else $error("tkd_drr: grant to lane %0d out of range", grant_lane);

  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      a_start_bound :
      assert property (@(posedge clk) disable iff (!rst_n) chk_jobs_waited[lane] <= WAIT_W'(LANES - 1))
      else
        $error("tkd_drr: lane %0d waited for %0d jobs of other lanes", lane, chk_jobs_waited[lane]);
    end
  endgenerate

endmodule

bind tkd_drr tkd_drr_chk #(
    .LANES(LANES),
    .WEIGHT_W(WEIGHT_W)
) u_tkd_drr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .weight(weight),
    .grant(grant),
    .grant_lane(grant_lane),
    .grant_first(grant_first),
    .done(done)
);
