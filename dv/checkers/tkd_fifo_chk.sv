module tkd_fifo_chk #(
    parameter DEPTH_LOG2 = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic                push,
    input logic                pop,
    input logic                empty,
    input logic                full,
    input logic [DEPTH_LOG2:0] count
);

  localparam logic [DEPTH_LOG2:0] DEPTH = 1 << DEPTH_LOG2;

  logic [DEPTH_LOG2:0] chk_count;

  // occupancy from the handshake alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_count <= '0;
    end else if (clr) begin
      chk_count <= '0;
    end else begin
      chk_count <= chk_count + (DEPTH_LOG2 + 1)'(push && (!full || pop))
          - (DEPTH_LOG2 + 1)'(pop && !empty);
    end
  end

  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push && full && !clr |-> pop)
  else $error("tkd_fifo: push while full without a pop");

  a_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !clr |-> !empty)
  else $error("tkd_fifo: pop while empty");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == chk_count)
  else $error("tkd_fifo: count %0d, handshakes give %0d", count, chk_count);

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("tkd_fifo: count %0d over depth", count);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty == (count == '0) && full == (count == DEPTH))
  else $error("tkd_fifo: flags do not match count %0d", count);

endmodule

bind tkd_fifo tkd_fifo_chk #(
    .DEPTH_LOG2(DEPTH_LOG2)
) u_tkd_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .clr  (clr),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
