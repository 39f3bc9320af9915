module tkd_cap_ring (
    clk,
    rst_n,
    cmd_valid,
    cmd_op,
    cmd_lane,
    cmd_base,
    cmd_quota,
    restart_take,
    reset_take,
    lane_busy,
    ring_accept,
    active_base,
    active_quota,
    ring_free
);
  `include "tkd_defs.vh"
  `include "tkd_cap_defs.vh"
  parameter LANES = TKD_LANES;
  parameter LANE_W = TKD_LANE_W;
  localparam BASE_W = TKD_CAP_BASE_W;
  localparam QUOTA_W = TKD_CAP_QUOTA_W;
  localparam UNITS = TKD_CAP_UNITS;
  localparam [QUOTA_W-1:0] QUOTA_MIN = TKD_RING_MIN_UNITS;
  localparam [QUOTA_W:0] UNITS_END = UNITS;

  input wire clk;
  input wire rst_n;
  input wire cmd_valid;
  input wire [TKD_CAP_OP_W-1:0] cmd_op;
  input wire [LANE_W-1:0] cmd_lane;
  input wire [BASE_W-1:0] cmd_base;
  input wire [QUOTA_W-1:0] cmd_quota;
  input wire [LANES-1:0] restart_take;
  input wire [LANES-1:0] reset_take;
  input wire [LANES-1:0] lane_busy;
  output wire ring_accept;
  output wire [LANES*BASE_W-1:0] active_base;
  output wire [LANES*QUOTA_W-1:0] active_quota;
  output reg [LANES-1:0] ring_free;

  reg [BASE_W-1:0] act_base[0:LANES-1];
  reg [QUOTA_W-1:0] act_quota[0:LANES-1];
  reg [LANES-1:0] act_valid;
  reg [BASE_W-1:0] pend_base[0:LANES-1];
  reg [QUOTA_W-1:0] pend_quota[0:LANES-1];
  reg [LANES-1:0] pend_valid;
  reg [LANES-1:0] old_valid;

  function [UNITS-1:0] unit_mask;
    input [BASE_W-1:0] base;
    input [QUOTA_W-1:0] quota;
    integer u;
    reg [QUOTA_W:0] ring_end;
    begin
      ring_end = {2'b00, base} + {1'b0, quota};
      unit_mask = {UNITS{1'b0}};
      for (u = 0; u < UNITS; u = u + 1) begin
        unit_mask[u] = u >= base && u < ring_end;
      end
    end
  endfunction

  // regions held by every lane, as registered unit masks
  reg [UNITS-1:0] act_mask[0:LANES-1];
  reg [UNITS-1:0] pend_mask[0:LANES-1];
  reg [UNITS-1:0] old_mask[0:LANES-1];
  wire [LANES*UNITS-1:0] held_mask;
  reg [UNITS-1:0] all_mask;
  integer l;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign held_mask[g*UNITS+:UNITS] = act_mask[g] | pend_mask[g] | old_mask[g];
      assign active_base[g*BASE_W+:BASE_W] = act_base[g];
      assign active_quota[g*QUOTA_W+:QUOTA_W] = act_quota[g];
    end
  endgenerate

  always @(*) begin
    all_mask = {UNITS{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      all_mask = all_mask | held_mask[l*UNITS+:UNITS];
    end
  end

  // ring request check, one a cycle, reserved at once
  wire cmd_ring = cmd_valid && cmd_op == TKD_CAP_OP_RING;
  wire [QUOTA_W:0] req_end = {2'b00, cmd_base} + {1'b0, cmd_quota};
  wire [UNITS-1:0] req_mask = unit_mask(cmd_base, cmd_quota);
  assign ring_accept = cmd_ring && cmd_quota >= QUOTA_MIN && req_end <= UNITS_END &&
      (req_mask & all_mask) == {UNITS{1'b0}} && !old_valid[cmd_lane];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid <= {LANES{1'b0}};
      pend_valid <= {LANES{1'b0}};
      old_valid <= {LANES{1'b0}};
      ring_free <= {LANES{1'b0}};
      for (l = 0; l < LANES; l = l + 1) begin
        act_base[l] <= {BASE_W{1'b0}};
        act_quota[l] <= {QUOTA_W{1'b0}};
        pend_base[l] <= {BASE_W{1'b0}};
        pend_quota[l] <= {QUOTA_W{1'b0}};
        act_mask[l] <= {UNITS{1'b0}};
        pend_mask[l] <= {UNITS{1'b0}};
        old_mask[l] <= {UNITS{1'b0}};
      end
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        ring_free[l] <= 1'b0;

        // held ring goes once the lane has no read in flight
        if (old_valid[l] && !lane_busy[l]) begin
          old_valid[l] <= 1'b0;
          old_mask[l] <= {UNITS{1'b0}};
          ring_free[l] <= 1'b1;
        end

        if (ring_accept && cmd_lane == l[LANE_W-1:0]) begin
          pend_valid[l] <= 1'b1;
          pend_base[l] <= cmd_base;
          pend_quota[l] <= cmd_quota;
          pend_mask[l] <= req_mask;
        end

        if (restart_take[l] && pend_valid[l]) begin
          act_valid[l] <= 1'b1;
          act_base[l] <= pend_base[l];
          act_quota[l] <= pend_quota[l];
          act_mask[l] <= pend_mask[l];
          pend_valid[l] <= 1'b0;
          pend_mask[l] <= {UNITS{1'b0}};
          if (act_valid[l]) begin
            old_valid[l] <= 1'b1;
            old_mask[l] <= act_mask[l];
          end
        end

        // a lane reset leaves the lane without a ring, as tkd_reg does
        if (reset_take[l]) begin
          pend_valid[l] <= 1'b0;
          pend_mask[l] <= {UNITS{1'b0}};
          if (act_valid[l]) begin
            act_valid[l] <= 1'b0;
            act_mask[l] <= {UNITS{1'b0}};
            old_valid[l] <= 1'b1;
            old_mask[l] <= act_mask[l] | (lane_busy[l] ? old_mask[l] : {UNITS{1'b0}});
          end
        end
      end
    end
  end

endmodule
