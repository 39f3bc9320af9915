module tkd_fakeram_model #(
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  localparam DEPTH = 1 << ADDR_W;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // undefined outputs are driven with noise so that a wrapper using them fails
  function [WIDTH-1:0] noise;
    input integer unused;
    integer i;
    reg [31:0] word;
    begin
      noise = {WIDTH{1'b0}};
      word  = 32'd0;
      for (i = 0; i < WIDTH; i = i + 1) begin
        if (i % 32 == 0) begin
          word = $unsigned($random);
        end
        noise[i] = word[i%32];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= noise(0);
    end
  end

endmodule
