module tkd_ram_rf_cell #(
    parameter KIND   = 0,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  localparam KIND_128X64 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_32X46 = 2;

  wire [WIDTH-1:0] rf_wmask = {WIDTH{1'b1}};

  generate
    case (KIND)
      KIND_128X64: begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (rf_wmask),
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (raddr),
            .rdata_out(rdata)
        );
      end
      KIND_64X64: begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (rf_wmask),
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (raddr),
            .rdata_out(rdata)
        );
      end
      KIND_32X46: begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (we),
            .waddr_in (waddr),
            .wdata_in (wdata),
            .wmask_in (rf_wmask),
            .rclk     (clk),
            .ren_in   (re),
            .raddr_in (raddr),
            .rdata_out(rdata)
        );
      end
    endcase
  endgenerate

endmodule
