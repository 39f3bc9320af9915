module tkd_fft_delay_flop #(
    parameter WIDTH = 32,
    parameter DELAY = 16
) (
    input  wire             clk,
    input  wire             en,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  reg [WIDTH-1:0] delay_line[0:DELAY-1];
  integer i;

  always @(posedge clk) begin
    if (en) begin
      delay_line[0] <= in_data;
      for (i = 1; i < DELAY; i = i + 1) begin
        delay_line[i] <= delay_line[i-1];
      end
    end
  end

  assign out_data = delay_line[DELAY-1];

endmodule
