// Read data of the capture SRAM is left free, because only addresses are checked.
module tkd_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 1024
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output reg  [        WIDTH-1:0] rdata
);
  (* anyseq *) wire [WIDTH-1:0] any_rdata;

  always @(posedge clk) rdata <= any_rdata;

endmodule

module tkd_cap_own_formal (
`include "tkd_cap_formal_dut.svh"

  // active rings in words and as unit masks, held rings as unit masks
  localparam int UNITS = TKD_RING_UNITS;

  logic [ADDR_W:0] ring_lo[LANES];
  logic [ADDR_W:0] ring_hi[LANES];
  logic [UNITS-1:0] ring[LANES];
  logic [UNITS-1:0] held[LANES];

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ring_lo[l] = (ADDR_W + 1)'(dut.ring_active_base[l*TKD_CAP_BASE_W+:TKD_CAP_BASE_W]) << UNIT_LOG2;
      ring_hi[l] = ((ADDR_W + 1)'(dut.ring_active_base[l*TKD_CAP_BASE_W+:TKD_CAP_BASE_W]) +
                    (ADDR_W + 1)'(dut.ring_active_quota[l*TKD_CAP_QUOTA_W+:TKD_CAP_QUOTA_W])) << UNIT_LOG2;
      for (int u = 0; u < UNITS; u++) begin
        ring[l][u] = dut.u_ring.act_valid[l] && (ADDR_W + 1)'(u << UNIT_LOG2) >= ring_lo[l] &&
            (ADDR_W + 1)'(u << UNIT_LOG2) < ring_hi[l];
      end
    end
  end

  // a replaced ring stays held until the lane has nothing in flight
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!rst_n) begin
        held[l] <= '0;
      end else begin
        held[l] <= (dut.lane_busy[l] ? held[l] : '0) |
            ((dut.lane_restart_take[l] && dut.u_ring.pend_valid[l]) || dut.lane_reset_take[l] ? ring[l] : '0);
      end
    end
  end

  // tkd_ddc numbers the samples of a lane in order from 0 after reset
  logic [TKD_SEQ_W-1:0] ddc_seq[LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!rst_n) ddc_seq[l] <= '0;
      else if (ddc_cap_valid[l]) ddc_seq[l] <= ddc_seq[l] + 1'b1;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      assume (ddc_cap_data[l*TKD_LS_W+TKD_LS_SEQ_LSB+:TKD_SEQ_W] == ddc_seq[l]);
    end
  end

  // the command rules of tkd_sch, per lane
  always_comb begin
    if (started) begin
      if (tim_cap_pop) assume (cap_tim_ready[tim_cap_lane]);
      if (sch_cap_ana_start) assume (dut.lane_capture_valid[sch_cap_ana_lane] && !cap_sch_ana_busy);
    end
  end

  // the anchor follows the capture start by A >= C
  wire [TKD_SEQ_W-1:0] anchor_lead = sch_cap_cmd_anchor - sch_cap_cmd_index;
  wire [TKD_SEQ_W-1:0] capture_length = TKD_SEQ_W'(TKD_CAPTURE_MIN) << sch_cap_cmd_clen;

  for (genvar l = 0; l < LANES; l++) begin : g_rules
    wire cmd = sch_cap_cmd_valid && sch_cap_cmd_lane == l;
    wire [2:0] phase = dut.g_lane[l].u_lane.phase;

    // tkd_reg refuses a commit that breaks the quota rule, so the ring a RESTART uses holds C + 2 units
    wire [TKD_CAP_QUOTA_W-1:0] restart_quota = dut.u_ring.pend_valid[l] ? dut.u_ring.pend_quota[l] :
        dut.ring_active_quota[l*TKD_CAP_QUOTA_W+:TKD_CAP_QUOTA_W];

    always_comb begin
      if (started && cmd) begin
        if (sch_cap_cmd_op == TKD_CAP_OP_RESTART) begin
          assume (dut.g_lane[l].u_lane.restart_ok && (dut.u_ring.act_valid[l] || dut.u_ring.pend_valid[l]));
          assume (anchor_lead >= capture_length && anchor_lead < (1 << 24));
          assume (restart_quota >= (2 << sch_cap_cmd_clen) + TKD_RING_MIN_UNITS);
        end
        if (sch_cap_cmd_op == TKD_CAP_OP_DEMOD)
          assume (phase == TKD_CAP_PHASE_STOP ||
                  ((phase == TKD_CAP_PHASE_SKIP || phase == TKD_CAP_PHASE_RUN) &&
                   dut.g_lane[l].u_lane.capture_valid && !dut.g_lane[l].u_lane.cap_held));
        if (sch_cap_cmd_op == TKD_CAP_OP_RESUME)
          assume (dut.g_lane[l].u_lane.paused || phase == TKD_CAP_PHASE_STOP);
        if (sch_cap_cmd_op == TKD_CAP_OP_END)
          assume (phase == TKD_CAP_PHASE_STOP ||
                  ((phase == TKD_CAP_PHASE_CAPTURE || phase == TKD_CAP_PHASE_SKIP ||
                    phase == TKD_CAP_PHASE_RUN) && !dut.g_lane[l].u_lane.rd_en));
        if (sch_cap_cmd_op == TKD_CAP_OP_RESET)
          assume (sch_cap_cmd_epoch != dut.g_lane[l].u_lane.epoch);
      end
    end

    // every sram access of a lane stays inside its own active ring
    always_comb begin
      if (started) begin
        if (dut.lane_wr_grant[l] && !dut.lane_wr_overflow[l]) begin
          assert ((ADDR_W + 1)'(dut.lane_wr_addr[l]) >= ring_lo[l]);
          assert ((ADDR_W + 1)'(dut.lane_wr_addr[l]) < ring_hi[l]);
        end
        if (dut.lane_rd_grant[l]) begin
          assert ((ADDR_W + 1)'(dut.lane_rd_addr[l]) >= ring_lo[l]);
          assert ((ADDR_W + 1)'(dut.lane_rd_addr[l]) < ring_hi[l]);
        end
      end
    end
  end

  // The arbiter grants only a lane that asks, which tkd_cap_lane_own assumes.
  always_comb begin
    if (started) begin
      assert ((dut.lane_wr_grant & ~dut.lane_wr_req) == '0);
      assert ((dut.lane_rd_grant & ~dut.lane_rd_req) == '0);
    end
  end

  // Analysis reads stay in the active or held ring of their lane. That rings of two lanes never
  // share a unit is proved on the ring table alone by tkd_cap_ring.
  wire [UNITS-1:0] ana_unit = UNITS'(1) << (dut.ana_addr >> UNIT_LOG2);

  always_comb begin
    if (started && dut.ana_go)
      assert ((ana_unit & (ring[dut.ana_lane] | held[dut.ana_lane])) != '0);
  end

endmodule
