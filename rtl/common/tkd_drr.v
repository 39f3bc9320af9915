module tkd_drr #(
    parameter LANES    = 8,
    parameter COST_W   = 16,
    parameter WEIGHT_W = 4,
    parameter BASE_W   = 24
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [         LANES-1:0] req,
    input  wire [  LANES*COST_W-1:0] cost,
    input  wire [LANES*WEIGHT_W-1:0] weight,
    input  wire [        BASE_W-1:0] base,
    output reg                       grant,
    output reg  [ $clog2(LANES)-1:0] grant_lane,
    output reg                       grant_first,
    input  wire                      done
);

  localparam LANE_W = $clog2(LANES);
  localparam LAST_LANE = LANES - 1;
  localparam QUANTUM_W = WEIGHT_W + BASE_W;
  localparam DEFICIT_W = ((QUANTUM_W > COST_W) ? QUANTUM_W : COST_W) + 1;

  localparam [2:0] ST_PICK = 3'd0;
  localparam [2:0] ST_QUANTUM = 3'd1;
  localparam [2:0] ST_ADD = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;

  integer                 lane;
  integer                 offset;

  reg     [          2:0] drr_state;
  reg     [   LANE_W-1:0] drr_ptr;
  reg     [   LANE_W-1:0] drr_lane;
  reg                     drr_first;
  reg     [QUANTUM_W-1:0] drr_quantum;
  reg     [DEFICIT_W-1:0] drr_deficit  [0:LANES-1];

  // eligible lanes
  reg     [    LANES-1:0] drr_eligible;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      drr_eligible[lane] = req[lane] && (weight[lane*WEIGHT_W+:WEIGHT_W] != {WEIGHT_W{1'b0}});
    end
  end

  // first eligible lane at or after the pointer, a fixed priority chain
  reg [LANE_W-1:0] drr_pick;
  reg              drr_pick_valid;
  reg [  LANE_W:0] drr_candidate;

  always @(*) begin
    drr_pick = {LANE_W{1'b0}};
    drr_pick_valid = 1'b0;
    for (offset = LANES - 1; offset >= 0; offset = offset - 1) begin
      drr_candidate = {1'b0, drr_ptr} + offset[LANE_W:0];
      if (drr_candidate >= LANES[LANE_W:0]) begin
        drr_candidate = drr_candidate - LANES[LANE_W:0];
      end
      if (drr_eligible[drr_candidate[LANE_W-1:0]]) begin
        drr_pick = drr_candidate[LANE_W-1:0];
        drr_pick_valid = 1'b1;
      end
    end
  end

  // deficit of the lane in turn against the cost of its next item
  wire [DEFICIT_W-1:0] drr_lane_deficit = drr_deficit[drr_lane];
  wire [COST_W-1:0] drr_lane_cost = cost[drr_lane*COST_W+:COST_W];
  wire [  DEFICIT_W:0] drr_left = {1'b0, drr_lane_deficit} - {{(DEFICIT_W + 1 - COST_W) {1'b0}}, drr_lane_cost};
  wire drr_afford = drr_eligible[drr_lane] && !drr_left[DEFICIT_W];
  wire [   LANE_W-1:0] drr_next_ptr = (drr_lane == LAST_LANE[LANE_W-1:0]) ? {LANE_W{1'b0}} : drr_lane + 1'b1;

  // turn control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drr_state   <= ST_PICK;
      drr_ptr     <= {LANE_W{1'b0}};
      drr_lane    <= {LANE_W{1'b0}};
      drr_first   <= 1'b0;
      grant       <= 1'b0;
      grant_lane  <= {LANE_W{1'b0}};
      grant_first <= 1'b0;
    end else begin
      grant <= 1'b0;
      case (drr_state)
        ST_PICK: begin
          if (drr_pick_valid) begin
            drr_lane  <= drr_pick;
            drr_first <= 1'b1;
            drr_state <= ST_QUANTUM;
          end
        end
        ST_QUANTUM: drr_state <= ST_ADD;
        ST_ADD:     drr_state <= ST_CHECK;
        ST_CHECK: begin
          if (drr_afford) begin
            grant       <= 1'b1;
            grant_lane  <= drr_lane;
            grant_first <= drr_first;
            drr_first   <= 1'b0;
            drr_state   <= ST_WAIT;
          end else begin
            drr_ptr   <= drr_next_ptr;
            drr_state <= ST_PICK;
          end
        end
        ST_WAIT: begin
          if (done) begin
            drr_state <= ST_CHECK;
          end
        end
        default:    drr_state <= ST_PICK;
      endcase
    end
  end

  always @(posedge clk) begin
    drr_quantum <= weight[drr_lane*WEIGHT_W+:WEIGHT_W] * base;
  end

  // deficits, cleared whenever a lane is idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        drr_deficit[lane] <= {DEFICIT_W{1'b0}};
      end
    end else begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (!drr_eligible[lane]) begin
          drr_deficit[lane] <= {DEFICIT_W{1'b0}};
        end else if (lane[LANE_W-1:0] == drr_lane) begin
          if (drr_state == ST_ADD) begin
            drr_deficit[lane] <= drr_deficit[lane] + {{(DEFICIT_W - QUANTUM_W) {1'b0}}, drr_quantum};
          end else if (drr_state == ST_CHECK && drr_afford) begin
            drr_deficit[lane] <= drr_left[DEFICIT_W-1:0];
          end
        end
      end
    end
  end

endmodule
