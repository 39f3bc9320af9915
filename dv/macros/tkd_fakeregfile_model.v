module tkd_fakeregfile_model #(
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  localparam DEPTH = 1 << ADDR_W;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // undefined outputs, including a read of the word being written, are
  // driven with noise so that a wrapper using them fails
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

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= noise(0);
    end
  end

endmodule
