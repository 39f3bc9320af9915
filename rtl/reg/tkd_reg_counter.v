module tkd_reg_counter #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             increment,
    output reg  [WIDTH-1:0] value
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= {WIDTH{1'b0}};
    end else if (clear) begin
      value <= {WIDTH{1'b0}};
    end else if (increment && !(&value)) begin
      value <= value + 1'b1;
    end
  end

endmodule
