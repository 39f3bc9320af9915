module tkd_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 1024
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output reg  [        WIDTH-1:0] rdata
);

`ifdef TKD_ASAP7_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = WIDTH * DEPTH > FLOP_MAX_BITS;
`else
  localparam USE_MACRO = 0;
`endif

  wire [WIDTH-1:0] ram_rdata_s1;
  reg              ram_read_s1;

  always @(posedge clk) begin
    ram_read_s1 <= en && !we;
  end

  always @(posedge clk) begin
    if (ram_read_s1) begin
      rdata <= ram_rdata_s1;
    end
  end

  generate
    if (USE_MACRO) begin : g_macro
      tkd_ram_sp_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_macro (
          .clk     (clk),
          .en      (en),
          .we      (we),
          .addr    (addr),
          .wdata   (wdata),
          .rdata_s1(ram_rdata_s1)
      );
    end else begin : g_array
      reg [WIDTH-1:0] ram_mem  [0:DEPTH-1];
      reg [WIDTH-1:0] ram_q_s1;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            ram_mem[addr] <= wdata;
          end else begin
            ram_q_s1 <= ram_mem[addr];
          end
        end
      end

      assign ram_rdata_s1 = ram_q_s1;
    end
  endgenerate

endmodule
