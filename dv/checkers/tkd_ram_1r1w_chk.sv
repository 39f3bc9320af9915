module tkd_ram_1r1w_chk #(
    parameter DEPTH = 1024
) (
    input logic                     clk,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic                     re,
    input logic [$clog2(DEPTH)-1:0] raddr
);

  // the wrapper has no reset, so checks start after the first two edges,
  // by which time the reset of the logic driving it has taken effect
  logic [1:0] chk_armed;

  initial chk_armed = '0;

  always @(posedge clk) begin
    chk_armed <= {chk_armed[0], 1'b1};
  end

  a_waddr_known :
  assert property (@(posedge clk) chk_armed[1] && we |-> !$isunknown(waddr))
  else $error("tkd_ram_1r1w: write with unknown address");

  a_raddr_known :
  assert property (@(posedge clk) chk_armed[1] && re |-> !$isunknown(raddr))
  else $error("tkd_ram_1r1w: read with unknown address");

  a_waddr_range :
  assert property (@(posedge clk) chk_armed[1] && we |-> 32'(waddr) < DEPTH)
  else $error("tkd_ram_1r1w: write address %0d outside depth %0d", waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) chk_armed[1] && re |-> 32'(raddr) < DEPTH)
  else $error("tkd_ram_1r1w: read address %0d outside depth %0d", raddr, DEPTH);

endmodule

bind tkd_ram_1r1w tkd_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_tkd_ram_1r1w_chk (
    .clk(clk),
    .we(we),
    .waddr(waddr),
    .re(re),
    .raddr(raddr)
);
