module tkd_ram_sp_chk #(
    parameter DEPTH = 1024
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // the wrapper has no reset, so checks start after the first two edges,
  // by which time the reset of the logic driving it has taken effect
  logic [1:0] chk_armed;

  initial chk_armed = '0;

  always @(posedge clk) begin
    chk_armed <= {chk_armed[0], 1'b1};
  end

  a_addr_known :
  assert property (@(posedge clk) chk_armed[1] && en |-> !$isunknown(addr))
  else $error("tkd_ram_sp: access with unknown address");

  a_addr_range :
  assert property (@(posedge clk) chk_armed[1] && en |-> 32'(addr) < DEPTH)
  else $error("tkd_ram_sp: address %0d outside depth %0d", addr, DEPTH);

endmodule

bind tkd_ram_sp tkd_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_tkd_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
