module tkd_fifo_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  c_fifo_full_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) full && push && pop);

  c_fifo_empty_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) empty && push && pop);

endmodule

bind tkd_fifo tkd_fifo_cover_chk u_tkd_fifo_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .empty(empty),
    .full(full)
);
