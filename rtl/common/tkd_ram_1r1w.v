module tkd_ram_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 1024
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output reg  [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);

`ifdef TKD_ASAP7_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = WIDTH * DEPTH > FLOP_MAX_BITS;
`else
  localparam USE_MACRO = 0;
`endif

  wire [WIDTH-1:0] ram_rdata_s1;
  reg              ram_read_s1;

  always @(posedge clk) begin
    ram_read_s1 <= re;
  end

  always @(posedge clk) begin
    if (ram_read_s1) begin
      rdata <= ram_rdata_s1;
    end
  end

  generate
    if (USE_MACRO) begin : g_macro
      // the macro writes one cycle late, so a read of the address being
      // written in the macro takes the pending word instead of the macro
      // output, whose value on a collision is not defined
      reg               ram_wr_pend;
      reg  [ADDR_W-1:0] ram_wr_pend_addr;
      reg  [ WIDTH-1:0] ram_wr_pend_data;
      reg               ram_fwd_s1;
      reg  [ WIDTH-1:0] ram_fwd_data_s1;
      wire [ WIDTH-1:0] ram_macro_rdata_s1;

      always @(posedge clk) begin
        ram_wr_pend      <= we;
        ram_wr_pend_addr <= waddr;
        ram_wr_pend_data <= wdata;
      end

      always @(posedge clk) begin
        ram_fwd_s1 <= ram_wr_pend && (ram_wr_pend_addr == raddr);
        ram_fwd_data_s1 <= ram_wr_pend_data;
      end

      tkd_ram_1r1w_macro #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_macro (
          .clk     (clk),
          .we      (ram_wr_pend),
          .waddr   (ram_wr_pend_addr),
          .wdata   (ram_wr_pend_data),
          .re      (re),
          .raddr   (raddr),
          .rdata_s1(ram_macro_rdata_s1)
      );

      assign ram_rdata_s1 = ram_fwd_s1 ? ram_fwd_data_s1 : ram_macro_rdata_s1;
    end else begin : g_array
      reg [WIDTH-1:0] ram_mem  [0:DEPTH-1];
      reg [WIDTH-1:0] ram_q_s1;

      always @(posedge clk) begin
        if (we) begin
          ram_mem[waddr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (re) begin
          ram_q_s1 <= ram_mem[raddr];
        end
      end

      assign ram_rdata_s1 = ram_q_s1;
    end
  endgenerate

endmodule
