module tkd_fifo_formal (
    input wire       clk,
    input wire       clr,
    input wire       push,
    input wire [3:0] push_data,
    input wire       pop,
    input wire       pick
);

  localparam WIDTH = 4;
  localparam DEPTH_LOG2 = 2;
  localparam DEPTH = 1 << DEPTH_LOG2;

  reg              started = 1'b0;
  wire             rst_n = started;
  wire [WIDTH-1:0] pop_data;
  wire             empty;
  wire             full;
  wire [DEPTH_LOG2:0] count;

  always @(posedge clk) started <= 1'b1;

  tkd_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // handshake rules of the page
  always @(*) begin
    if (rst_n && !clr) begin
      assume(!(push && full && !pop));
      assume(!(pop && empty));
    end
  end

  // one tracked word, taken at a push chosen by the solver
  wire             push_ok = push && !clr;
  wire             pop_ok = pop && !clr;
  reg              tracking = 1'b0;
  reg              tracked_done = 1'b0;
  reg [WIDTH-1:0]  tracked_data;
  reg [DEPTH_LOG2:0] tracked_ahead;
  reg [DEPTH_LOG2:0] model_count = 0;

  always @(posedge clk) begin
    if (!rst_n || clr) begin
      tracking <= 1'b0;
      tracked_done <= 1'b0;
      model_count <= 0;
    end else begin
      model_count <= model_count + push_ok - pop_ok;
      if (tracking) begin
        if (pop_ok) begin
          if (tracked_ahead == 0) begin
            tracking <= 1'b0;
            tracked_done <= 1'b1;
          end else begin
            tracked_ahead <= tracked_ahead - 1'b1;
          end
        end
      end else if (!tracked_done && push_ok && pick) begin
        tracking <= 1'b1;
        tracked_data <= push_data;
        tracked_ahead <= model_count - pop_ok;
      end
    end
  end

  // tracked word leaves at its turn with its value, and only once
  always @(*) begin
    if (rst_n) begin
      assert(count == model_count);
      assert(empty == (model_count == 0));
      assert(full == (model_count == DEPTH));
      if (tracking) begin
        assert(tracked_ahead < model_count);
        if (tracked_ahead == 0) assert(pop_data == tracked_data);
      end
    end
  end

endmodule
