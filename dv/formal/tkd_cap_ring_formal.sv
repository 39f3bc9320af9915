module tkd_cap_ring_formal (
    clk,
    cmd_valid,
    cmd_op,
    cmd_lane,
    cmd_base,
    cmd_quota,
    restart_take,
    reset_take,
    lane_busy
);
  `include "tkd_defs.vh"
  `include "tkd_cap_defs.vh"
  localparam int LANES = TKD_LANES;
  localparam int UNITS = TKD_CAP_UNITS;
  localparam int BASE_W = TKD_CAP_BASE_W;
  localparam int QUOTA_W = TKD_CAP_QUOTA_W;

  input logic clk;
  input logic cmd_valid;
  input logic [TKD_CAP_OP_W-1:0] cmd_op;
  input logic [TKD_LANE_W-1:0] cmd_lane;
  input logic [BASE_W-1:0] cmd_base;
  input logic [QUOTA_W-1:0] cmd_quota;
  input logic [LANES-1:0] restart_take;
  input logic [LANES-1:0] reset_take;
  input logic [LANES-1:0] lane_busy;

  logic started = 1'b0;
  logic rst_n;
  logic ring_accept;
  logic [LANES*BASE_W-1:0] active_base;
  logic [LANES*QUOTA_W-1:0] active_quota;
  logic [LANES-1:0] ring_free;

  assign rst_n = started;

  always_ff @(posedge clk) started <= 1'b1;

  tkd_cap_ring dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_op      (cmd_op),
      .cmd_lane    (cmd_lane),
      .cmd_base    (cmd_base),
      .cmd_quota   (cmd_quota),
      .restart_take(restart_take),
      .reset_take  (reset_take),
      .lane_busy   (lane_busy),
      .ring_accept (ring_accept),
      .active_base (active_base),
      .active_quota(active_quota),
      .ring_free   (ring_free)
  );

  // units of a ring from its base and quota
  function automatic logic [UNITS-1:0] span(input logic [BASE_W-1:0] base,
                                            input logic [QUOTA_W-1:0] quota);
    span = '0;
    for (int u = 0; u < UNITS; u++) span[u] = (u >= int'(base)) && (u < int'(base) + int'(quota));
  endfunction

  logic [UNITS-1:0] ring[LANES];
  logic [UNITS-1:0] held[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ring[l] = span(active_base[l*BASE_W+:BASE_W], active_quota[l*QUOTA_W+:QUOTA_W]);
    end
  end

  // a replaced ring stays held until the lane has no read in flight
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!rst_n) begin
        held[l] <= '0;
      end else begin
        held[l] <= (lane_busy[l] ? held[l] : '0)
            | (dut.act_valid[l] && ((restart_take[l] && dut.pend_valid[l]) || reset_take[l]) ? ring[l] : '0);
      end
    end
  end

  always_comb begin
    if (started) begin
      for (int l = 0; l < LANES; l++) begin
        if (dut.act_valid[l]) begin
          assert (int'(active_base[l*BASE_W+:BASE_W]) + int'(active_quota[l*QUOTA_W+:QUOTA_W]) <= UNITS);
          assert (int'(active_quota[l*QUOTA_W+:QUOTA_W]) >= TKD_RING_MIN_UNITS);
        end
      end
      for (int a = 0; a < LANES; a++) begin
        for (int b = 0; b < LANES; b++) begin
          if (a != b && dut.act_valid[a]) begin
            if (dut.act_valid[b]) assert ((ring[a] & ring[b]) == '0);
            assert ((ring[a] & held[b]) == '0);
          end
        end
      end
    end
  end

endmodule
