module tkd_ram_1r1w_macro #(
    parameter WIDTH = 64,
    parameter DEPTH = 128
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata_s1
);

  // fakeregfile kinds, depth x width
  localparam KIND_128X64 = 0;
  localparam KIND_64X64 = 1;
  localparam KIND_32X46 = 2;
  localparam KINDS = 3;

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_width = 64;
        KIND_64X64:  kind_width = 64;
        KIND_32X46:  kind_width = 46;
        default:     kind_width = 1;
      endcase
    end
  endfunction

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_depth = 128;
        KIND_64X64:  kind_depth = 64;
        KIND_32X46:  kind_depth = 32;
        default:     kind_depth = 1;
      endcase
    end
  endfunction

  // lef outline grown by the 2 um placement halo on each side, square micrometres
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_area = 465;
        KIND_64X64:  kind_area = 396;
        KIND_32X46:  kind_area = 210;
        default:     kind_area = 0;
      endcase
    end
  endfunction

  function integer kind_count;
    input integer kind;
    begin
      kind_count = ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) *
          ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind));
    end
  endfunction

  // smallest total footprint, fewer macros on a tie
  function integer pick_kind;
    input integer unused;
    integer kind;
    integer area;
    integer best_area;
    begin
      pick_kind = 0;
      best_area = kind_count(0) * kind_area(0);
      for (kind = 1; kind < KINDS; kind = kind + 1) begin
        area = kind_count(kind) * kind_area(kind);
        if (area < best_area || (area == best_area && kind_count(
                kind
            ) < kind_count(
                pick_kind
            ))) begin
          pick_kind = kind;
          best_area = area;
        end
      end
    end
  endfunction

  localparam KIND = pick_kind(0);
  localparam MACRO_W = kind_width(KIND);
  localparam MACRO_DEPTH = kind_depth(KIND);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ADDR_W = $clog2(DEPTH);
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_W;

  wire [       PAD_W-1:0] ram_wdata_pad;
  wire [MACRO_ADDR_W-1:0] ram_macro_waddr;
  wire [MACRO_ADDR_W-1:0] ram_macro_raddr;
  wire [       ROW_W-1:0] ram_wrow;
  wire [       ROW_W-1:0] ram_rrow;
  reg  [       ROW_W-1:0] ram_rrow_s1;
  wire [       PAD_W-1:0] ram_row_rdata_s1[0:ROWS-1];

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_full
      assign ram_wdata_pad = wdata;
    end

    if (ADDR_W > MACRO_ADDR_W) begin : g_split
      assign ram_macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign ram_macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign ram_wrow = waddr[ADDR_W-1:MACRO_ADDR_W];
      assign ram_rrow = raddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_narrow
      assign ram_macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
      assign ram_macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
      assign ram_wrow = {ROW_W{1'b0}};
      assign ram_rrow = {ROW_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (re) begin
      ram_rrow_s1 <= ram_rrow;
    end
  end

  assign rdata_s1 = ram_row_rdata_s1[ram_rrow_s1][WIDTH-1:0];

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire ram_we = we && (ram_wrow == row);
      wire ram_re = re && (ram_rrow == row);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        tkd_ram_rf_cell #(
            .KIND  (KIND),
            .WIDTH (MACRO_W),
            .ADDR_W(MACRO_ADDR_W)
        ) u_cell (
            .clk  (clk),
            .we   (ram_we),
            .waddr(ram_macro_waddr),
            .wdata(ram_wdata_pad[col*MACRO_W+:MACRO_W]),
            .re   (ram_re),
            .raddr(ram_macro_raddr),
            .rdata(ram_row_rdata_s1[row][col*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

endmodule
