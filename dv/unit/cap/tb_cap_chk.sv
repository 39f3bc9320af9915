import "DPI-C" function void tkd_cap_tb_access(
  input int unsigned width,
  input int unsigned depth,
  input bit write,
  input int unsigned address,
  input bit [255:0] data
);

import "DPI-C" function void tkd_cap_tb_peek(
  input int unsigned width,
  input int unsigned depth,
  input bit enable,
  input bit write,
  input int unsigned address
);

// reports every access of the capture sram to the testbench
module tkd_cap_tb_sram #(
    parameter WIDTH = 32,
    parameter DEPTH = 1024
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata
);

  always @(posedge clk) begin
    if (en) tkd_cap_tb_access(WIDTH, DEPTH, we, 32'(addr), 256'(wdata));
  end

  // the access about to be made, so that a test can place a command in the same cycle
  always @(*) begin
    tkd_cap_tb_peek(WIDTH, DEPTH, en, we, 32'(addr));
  end

endmodule

bind tkd_ram_sp tkd_cap_tb_sram #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tkd_cap_tb_sram (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);

module tkd_cap_tb_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tim_cap_pop,
    input logic [2:0] tim_cap_lane,
    input logic [7:0] cap_tim_ready,
    input logic       cap_tim_valid,
    input logic       sch_cap_cmd_valid,
    input logic [2:0] sch_cap_cmd_op,
    input logic       cap_sch_cmd_done,
    input logic       cap_cyc_valid,
    input logic [7:0] cap_sch_overflow,
    input logic [7:0] cap_reg_overflow
);

  // random state before the first edge in reset is not checked
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  wire answered = sch_cap_cmd_valid && (sch_cap_cmd_op == 3'd2 || sch_cap_cmd_op == 3'd3 || sch_cap_cmd_op == 3'd7);

  quiet_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !cap_tim_valid && !cap_cyc_valid && !cap_sch_cmd_done
      && cap_tim_ready == 8'd0 && cap_sch_overflow == 8'd0);

  pop_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tim_cap_pop |-> cap_tim_ready[tim_cap_lane]);

  valid_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tim_cap_pop |=> cap_tim_valid);

  valid_only_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !tim_cap_pop |=> !cap_tim_valid);

  done_after_answered_command :
  assert property (@(posedge clk) disable iff (!rst_n) answered |=> cap_sch_cmd_done);

  done_only_after_answered_command :
  assert property (@(posedge clk) disable iff (!rst_n) !answered |=> !cap_sch_cmd_done);

  overflow_pulses_agree :
  assert property (@(posedge clk) disable iff (!rst_n) cap_sch_overflow == cap_reg_overflow);

endmodule

bind tkd_cap tkd_cap_tb_chk u_tkd_cap_tb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .tim_cap_pop      (tim_cap_pop),
    .tim_cap_lane     (tim_cap_lane),
    .cap_tim_ready    (cap_tim_ready),
    .cap_tim_valid    (cap_tim_valid),
    .sch_cap_cmd_valid(sch_cap_cmd_valid),
    .sch_cap_cmd_op   (sch_cap_cmd_op),
    .cap_sch_cmd_done (cap_sch_cmd_done),
    .cap_cyc_valid    (cap_cyc_valid),
    .cap_sch_overflow (cap_sch_overflow),
    .cap_reg_overflow (cap_reg_overflow)
);
