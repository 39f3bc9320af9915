module tb_reg_chk #(
    parameter int LANES = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [LANES-1:0] reg_ddc_lane_reset,
    input logic [LANES-1:0] reg_cap_lane_reset,
    input logic [LANES-1:0] reg_sch_lane_reset,
    input logic [LANES-1:0] reg_dma_lane_reset,
    input logic [LANES-1:0] reg_dma_ring_start,
    input logic [LANES-1:0] reg_dma_ring_enable
);

  // the four units see one lane reset level
  a_lane_reset_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_ddc_lane_reset == reg_sch_lane_reset && reg_cap_lane_reset == reg_sch_lane_reset &&
      reg_dma_lane_reset == reg_sch_lane_reset)
  else $error("tb_reg: lane reset outputs differ");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_start_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_dma_ring_start[lane] |=> !reg_dma_ring_start[lane])
    else $error("tb_reg: lane %0d ring start longer than one cycle", lane);

    a_start_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_dma_ring_start[lane] |-> reg_dma_ring_enable[lane] && !$past(
        reg_dma_ring_enable[lane]
    ))
    else $error("tb_reg: lane %0d ring start without a fresh enable", lane);
  end

endmodule

bind tkd_reg tb_reg_chk #(
    .LANES(LANES)
) u_tb_reg_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .reg_ddc_lane_reset (reg_ddc_lane_reset),
    .reg_cap_lane_reset (reg_cap_lane_reset),
    .reg_sch_lane_reset (reg_sch_lane_reset),
    .reg_dma_lane_reset (reg_dma_lane_reset),
    .reg_dma_ring_start (reg_dma_ring_start),
    .reg_dma_ring_enable(reg_dma_ring_enable)
);
