`timescale 1ps / 1ps

module tkd_netlist_tb;

  localparam HALF_PERIOD = 1111;
  localparam RESET_CYCLES = 8;
  localparam CHECK_CYCLES = 64;

  reg clk;
  reg rst_n;
  integer cycle;
  integer unknown_cycles;
  integer qualified_errors;

  `include "netlist_ports.vh"

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // every flip-flop starts at x, and the inputs are idle and known from the start
  initial begin
    rst_n = 1'b0;
    drive_inputs_idle;
    cycle = 0;
    unknown_cycles = 0;
    qualified_errors = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2) rst_n = 1'b1;

    // sample between edges, after the outputs have settled
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^dut_outputs === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        report_unknown_outputs;
      end
      check_qualified_outputs;
    end

    if (unknown_cycles == 0 && qualified_errors == 0)
      $display(
          "netlist: PASS %0d outputs (%0d bits) known and %0d data outputs known while valid in each of %0d cycles after reset",
          OUTPUT_PORTS,
          OUTPUT_BITS,
          QUALIFIED_PORTS,
          CHECK_CYCLES
      );
    else
      $display(
          "netlist: FAIL outputs unknown in %0d of %0d cycles after reset, %0d unknown data outputs while valid",
          unknown_cycles,
          CHECK_CYCLES,
          qualified_errors
      );
    $finish;
  end

endmodule
