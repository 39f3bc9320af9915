`timescale 1ps / 1ps

module tkd_netlist_tb;

  localparam HALF_PERIOD = 1111;
  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 64;

  reg clk;
  reg rst_n;
  integer cycle;
  integer unknown_cycles;

  `include "netlist_ports.vh"

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // every flip-flop starts at x, and the inputs are idle and known from the start
  initial begin
    rst_n = 1'b0;
    drive_inputs_idle;
    cycle = 0;
    unknown_cycles = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2) rst_n = 1'b1;

    // sample between edges, after the outputs have settled
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^dut_outputs === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        report_unknown_outputs;
      end
    end

    if (unknown_cycles == 0)
      $display(
          "netlist: PASS %0d outputs (%0d bits) known in each of %0d cycles after reset",
          OUTPUT_PORTS,
          OUTPUT_BITS,
          CHECK_CYCLES
      );
    else
      $display(
          "netlist: FAIL outputs unknown in %0d of %0d cycles after reset",
          unknown_cycles,
          CHECK_CYCLES
      );
    $finish;
  end

endmodule
