module tkd_ram_sp_macro #(
    parameter WIDTH = 32,
    parameter DEPTH = 1024
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata_s1
);

  // fakeram kinds, depth x width
  localparam KIND_256X256 = 0;
  localparam KIND_64X256 = 1;
  localparam KIND_256X128 = 2;
  localparam KIND_256X64 = 3;
  localparam KIND_256X32 = 4;
  localparam KIND_2048X39 = 5;
  localparam KIND_128X64 = 6;
  localparam KIND_512X8 = 7;
  localparam KINDS = 8;

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_256X256: kind_width = 256;
        KIND_64X256:  kind_width = 256;
        KIND_256X128: kind_width = 128;
        KIND_256X64:  kind_width = 64;
        KIND_256X32:  kind_width = 32;
        KIND_2048X39: kind_width = 39;
        KIND_128X64:  kind_width = 64;
        KIND_512X8:   kind_width = 8;
        default:      kind_width = 1;
      endcase
    end
  endfunction

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_256X256: kind_depth = 256;
        KIND_64X256:  kind_depth = 64;
        KIND_256X128: kind_depth = 256;
        KIND_256X64:  kind_depth = 256;
        KIND_256X32:  kind_depth = 256;
        KIND_2048X39: kind_depth = 2048;
        KIND_128X64:  kind_depth = 128;
        KIND_512X8:   kind_depth = 512;
        default:      kind_depth = 1;
      endcase
    end
  endfunction

  // lef outline grown by the 2 um placement halo on each side, square micrometres
  function integer kind_area;
    input integer kind;
    begin
      case (kind)
        KIND_256X256: kind_area = 3278;
        KIND_64X256:  kind_area = 1892;
        KIND_256X128: kind_area = 1823;
        KIND_256X64:  kind_area = 953;
        KIND_256X32:  kind_area = 569;
        KIND_2048X39: kind_area = 4151;
        KIND_128X64:  kind_area = 530;
        KIND_512X8:   kind_area = 376;
        default:      kind_area = 0;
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
  wire [MACRO_ADDR_W-1:0] ram_macro_addr;
  wire [       ROW_W-1:0] ram_row;
  reg  [       ROW_W-1:0] ram_row_s1;
  wire [       PAD_W-1:0] ram_row_rdata_s1[0:ROWS-1];

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_full
      assign ram_wdata_pad = wdata;
    end

    if (ADDR_W > MACRO_ADDR_W) begin : g_split
      assign ram_macro_addr = addr[MACRO_ADDR_W-1:0];
      assign ram_row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_narrow
      assign ram_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      assign ram_row = {ROW_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (en && !we) begin
      ram_row_s1 <= ram_row;
    end
  end

  assign rdata_s1 = ram_row_rdata_s1[ram_row_s1][WIDTH-1:0];

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire ram_ce = en && (ram_row == row);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        tkd_ram_sp_cell #(
            .KIND  (KIND),
            .WIDTH (MACRO_W),
            .ADDR_W(MACRO_ADDR_W)
        ) u_cell (
            .clk  (clk),
            .ce   (ram_ce),
            .we   (we),
            .addr (ram_macro_addr),
            .wdata(ram_wdata_pad[col*MACRO_W+:MACRO_W]),
            .rdata(ram_row_rdata_s1[row][col*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

endmodule
