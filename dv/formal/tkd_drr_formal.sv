module tkd_drr_formal #(
    parameter LANES = 4
) (
    input wire                  clk,
    input wire [     LANES-1:0] req,
    input wire [ 2*LANES-1:0]   cost,
    input wire [ 2*LANES-1:0]   weight,
    input wire [           1:0] base,
    input wire                  done
);

  localparam LANE_W = $clog2(LANES);
  localparam COST_W = 2;
  localparam WEIGHT_W = 2;
  localparam BASE_W = 2;

  reg              started = 1'b0;
  wire             rst_n = started;
  wire             grant;
  wire [LANE_W-1:0] grant_lane;
  wire             grant_first;

  always @(posedge clk) started <= 1'b1;

  tkd_drr #(
      .LANES   (LANES),
      .COST_W  (COST_W),
      .WEIGHT_W(WEIGHT_W),
      .BASE_W  (BASE_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .cost       (cost),
      .weight     (weight),
      .base       (base),
      .grant      (grant),
      .grant_lane (grant_lane),
      .grant_first(grant_first),
      .done       (done)
  );

  // outstanding item
  reg busy = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (grant) busy <= 1'b1;
    else if (done) busy <= 1'b0;
  end

  // engine protocol and the start-bound condition, a fixed base that covers every cost
  integer lane;
  reg [BASE_W-1:0] base_q;

  always @(posedge clk) base_q <= base;

  always @(*) begin
    if (rst_n) assume(!done || (busy && !grant));
    if (rst_n) assume(base == base_q);
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      assume(cost[lane*COST_W+:COST_W] <= base);
    end
  end

  // jobs of other lanes started while a lane stays eligible
  reg [2:0] jobs_waited[0:LANES-1];
  reg [LANES-1:0] eligible_q;
  wire [LANES-1:0] eligible;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      assign eligible[l] = req[l] && weight[l*WEIGHT_W+:WEIGHT_W] != 0;

      always @(posedge clk) begin
        if (!rst_n || !eligible[l] || (grant && grant_first && grant_lane == l)) begin
          jobs_waited[l] <= 0;
        end else if (grant && grant_first && jobs_waited[l] != 3'd7) begin
          jobs_waited[l] <= jobs_waited[l] + 1'b1;
        end
      end

      always @(*) begin
        if (started) assert(jobs_waited[l] <= LANES - 1);
      end
    end
  endgenerate

  // one item at a time, only to a lane eligible in the cycle before
  always @(posedge clk) eligible_q <= eligible;

  always @(*) begin
    if (started && grant) begin
      assert(!busy);
      assert(grant_lane < LANES);
      assert(eligible_q[grant_lane]);
    end
  end

endmodule
