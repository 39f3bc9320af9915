module tkd_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH_LOG2 = 4
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clr,
    input  wire                push,
    input  wire [   WIDTH-1:0] push_data,
    input  wire                pop,
    output wire [   WIDTH-1:0] pop_data,
    output wire                empty,
    output wire                full,
    output wire [DEPTH_LOG2:0] count
);

  localparam DEPTH = 1 << DEPTH_LOG2;

  reg  [     WIDTH-1:0] fifo_mem                              [0:DEPTH-1];
  reg  [DEPTH_LOG2-1:0] fifo_wr_ptr;
  reg  [DEPTH_LOG2-1:0] fifo_rd_ptr;
  reg  [  DEPTH_LOG2:0] fifo_count;

  // push on full is taken only when a pop frees the head in the same cycle
  wire                  fifo_pop_ok = pop && !empty;
  wire                  fifo_push_ok = push && (!full || pop);

  assign empty    = (fifo_count == {(DEPTH_LOG2 + 1) {1'b0}});
  assign full     = fifo_count[DEPTH_LOG2];
  assign count    = fifo_count;
  assign pop_data = fifo_mem[fifo_rd_ptr];

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {DEPTH_LOG2{1'b0}};
      fifo_rd_ptr <= {DEPTH_LOG2{1'b0}};
      fifo_count  <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else if (clr) begin
      fifo_wr_ptr <= {DEPTH_LOG2{1'b0}};
      fifo_rd_ptr <= {DEPTH_LOG2{1'b0}};
      fifo_count  <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (fifo_push_ok) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop_ok) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      if (fifo_push_ok && !fifo_pop_ok) begin
        fifo_count <= fifo_count + 1'b1;
      end else if (fifo_pop_ok && !fifo_push_ok) begin
        fifo_count <= fifo_count - 1'b1;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (fifo_push_ok && !clr) begin
      fifo_mem[fifo_wr_ptr] <= push_data;
    end
  end

endmodule
