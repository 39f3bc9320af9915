module tkd_cap_ring_formal (
    input logic        clk,
    input logic        cmd_valid,
    input logic [ 2:0] cmd_op,
    input logic        cmd_lane,
    input logic [ 4:0] cmd_base,
    input logic [ 5:0] cmd_quota,
    input logic [ 1:0] restart_take,
    input logic [ 1:0] reset_take,
    input logic [ 1:0] lane_busy
);

  localparam int LANES = 2;
  localparam int UNITS = 32;

  logic         started = 1'b0;
  logic         rst_n;
  logic         ring_accept;
  logic [  9:0] active_base;
  logic [ 11:0] active_quota;
  logic [  1:0] ring_free;

  assign rst_n = started;

  always_ff @(posedge clk) started <= 1'b1;

  tkd_cap_ring #(
      .LANES (LANES),
      .LANE_W(1)
  ) dut (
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
  function automatic logic [UNITS-1:0] span(input logic [4:0] base, input logic [5:0] quota);
    span = '0;
    for (int u = 0; u < UNITS; u++) span[u] = (u >= int'(base)) && (u < int'(base) + int'(quota));
  endfunction

  logic [UNITS-1:0] ring[LANES];
  logic [UNITS-1:0] held[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) ring[l] = span(active_base[l*5+:5], active_quota[l*6+:6]);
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
          assert (int'(active_base[l*5+:5]) + int'(active_quota[l*6+:6]) <= UNITS);
          assert (active_quota[l*6+:6] >= 6'd2);
        end
      end
      if (dut.act_valid[0] && dut.act_valid[1]) assert ((ring[0] & ring[1]) == '0);
      if (dut.act_valid[0]) assert ((ring[0] & held[1]) == '0);
      if (dut.act_valid[1]) assert ((ring[1] & held[0]) == '0);
    end
  end

endmodule
