module tkd_fifo_order_chk #(
    parameter WIDTH = 32,
    parameter DEPTH_LOG2 = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic                push,
    input logic [   WIDTH-1:0] push_data,
    input logic                pop,
    input logic [   WIDTH-1:0] pop_data,
    input logic [DEPTH_LOG2:0] count
);

  localparam logic [DEPTH_LOG2:0] DEPTH = 1 << DEPTH_LOG2;

  logic                push_ok;
  logic                pop_ok;
  logic                tracking;
  logic [   WIDTH-1:0] tracked_data;
  logic [DEPTH_LOG2:0] tracked_ahead;

  assign push_ok = push && !clr && (count != DEPTH || pop);
  assign pop_ok = pop && !clr && count != '0;

  // one word at a time, the next push after the last tracked word left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_data <= '0;
      tracked_ahead <= '0;
    end else if (clr) begin
      tracking <= 1'b0;
    end else if (tracking) begin
      if (pop_ok && tracked_ahead == '0) tracking <= 1'b0;
      else if (pop_ok) tracked_ahead <= tracked_ahead - 1'b1;
    end else if (push_ok) begin
      tracking <= 1'b1;
      tracked_data <= push_data;
      tracked_ahead <= count - (DEPTH_LOG2 + 1)'(pop_ok);
    end
  end

  a_order_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> tracked_ahead < count)
  else $error("tkd_fifo: tracked word lost, %0d ahead of it, count %0d", tracked_ahead, count);

  a_order_head :
  assert property (@(posedge clk) disable iff (!rst_n) tracking && tracked_ahead == '0 |-> pop_data == tracked_data)
  else $error("tkd_fifo: head %h, tracked word %h", pop_data, tracked_data);

endmodule

bind tkd_fifo tkd_fifo_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_tkd_fifo_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clr      (clr),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .count    (count)
);
