module tb_ram_top #(
    parameter bit ONE_R_ONE_W = 1'b0
) (
    input  logic         clk,
    input  logic [  3:0] sel,
    output logic [ 15:0] cfg_width,
    output logic [ 15:0] cfg_depth,
    input  logic         en,
    input  logic         we,
    input  logic [ 11:0] addr,
    input  logic         re,
    input  logic [ 11:0] raddr,
    input  logic [255:0] wdata,
    output logic [255:0] rdata
);

  // sizes under test, every macro kind and one flip-flop array of each wrapper
  localparam int CONFIGS = ONE_R_ONE_W ? 5 : 9;

  function automatic int size_width(int k);
    if (ONE_R_ONE_W) begin
      case (k)
        0: return 64;
        1: return 50;
        2: return 128;
        3: return 36;
        4: return 138;
        default: return 0;
      endcase
    end
    case (k)
      0: return 32;
      1: return 36;
      2: return 256;
      3: return 8;
      4: return 100;
      5: return 256;
      6: return 128;
      7: return 64;
      8: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int size_depth(int k);
    if (ONE_R_ONE_W) begin
      case (k)
        0: return 32;
        1: return 200;
        2: return 64;
        3: return 1024;
        4: return 32;
        default: return 0;
      endcase
    end
    case (k)
      0: return 64;
      1: return 3000;
      2: return 4096;
      3: return 1024;
      4: return 600;
      5: return 64;
      6: return 256;
      7: return 256;
      8: return 256;
      default: return 0;
    endcase
  endfunction

  logic [255:0] cfg_rdata[CONFIGS];

  for (genvar k = 0; k < CONFIGS; k++) begin : g_cfg
    localparam int WIDTH = size_width(k);
    localparam int DEPTH = size_depth(k);
    localparam int ADDR_W = $clog2(DEPTH);
    logic [WIDTH-1:0] ram_rdata;

    if (ONE_R_ONE_W) begin : g_1r1w
      tkd_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .we   (we && sel == 4'(k)),
          .waddr(addr[ADDR_W-1:0]),
          .wdata(wdata[WIDTH-1:0]),
          .re   (re && sel == 4'(k)),
          .raddr(raddr[ADDR_W-1:0]),
          .rdata(ram_rdata)
      );
    end else begin : g_sp
      tkd_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (en && sel == 4'(k)),
          .we   (we),
          .addr (addr[ADDR_W-1:0]),
          .wdata(wdata[WIDTH-1:0]),
          .rdata(ram_rdata)
      );
    end

    assign cfg_rdata[k] = 256'(ram_rdata);
  end

  always_comb begin
    cfg_width = '0;
    cfg_depth = '0;
    rdata = '0;
    for (int k = 0; k < CONFIGS; k++) begin
      if (sel == 4'(k)) begin
        cfg_width = 16'(size_width(k));
        cfg_depth = 16'(size_depth(k));
        rdata = cfg_rdata[k];
      end
    end
  end

endmodule
