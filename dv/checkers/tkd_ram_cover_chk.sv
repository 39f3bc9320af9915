module tkd_ram_cover_chk #(
    parameter int REGFILE = 0,
    parameter int MACRO_W = 1,
    parameter int MACRO_DEPTH = 1
) (
    input logic clk,
    input logic write,
    input logic read
);

  // the generate label names the macro of the table that the wrapper tiles with
  generate
    if (REGFILE != 0 && MACRO_DEPTH == 128 && MACRO_W == 64) begin : g_rf_128x64
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end else if (REGFILE != 0) begin : g_rf
      if (MACRO_DEPTH == 64 && MACRO_W == 64) begin : g_64x64
        c_ram_macro_write :
        cover property (@(posedge clk) write);
        c_ram_macro_read :
        cover property (@(posedge clk) read);
      end else if (MACRO_DEPTH == 32 && MACRO_W == 46) begin : g_32x46
        c_ram_macro_write :
        cover property (@(posedge clk) write);
        c_ram_macro_read :
        cover property (@(posedge clk) read);
      end
    end else if (MACRO_DEPTH == 256 && MACRO_W == 256) begin : g_256x256
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end else if (MACRO_DEPTH == 64 && MACRO_W == 256) begin : g_64x256
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end else if (MACRO_DEPTH == 256 && MACRO_W == 128) begin : g_256x128
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end else if (MACRO_DEPTH == 256 && MACRO_W == 64) begin : g_256x64
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end else if (MACRO_DEPTH == 256 && MACRO_W == 32) begin : g_256x32
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end else if (MACRO_DEPTH == 2048 && MACRO_W == 39) begin : g_2048x39
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end else if (MACRO_DEPTH == 128 && MACRO_W == 64) begin : g_128x64
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end else if (MACRO_DEPTH == 512 && MACRO_W == 8) begin : g_512x8
      c_ram_macro_write :
      cover property (@(posedge clk) write);
      c_ram_macro_read :
      cover property (@(posedge clk) read);
    end
  endgenerate

endmodule

bind tkd_ram_sp_macro tkd_ram_cover_chk #(
    .MACRO_W(MACRO_W),
    .MACRO_DEPTH(MACRO_DEPTH)
) u_tkd_ram_cover_chk (
    .clk(clk),
    .write(en && we),
    .read(en && !we)
);

bind tkd_ram_1r1w_macro tkd_ram_cover_chk #(
    .REGFILE(1),
    .MACRO_W(MACRO_W),
    .MACRO_DEPTH(MACRO_DEPTH)
) u_tkd_ram_cover_chk (
    .clk(clk),
    .write(we),
    .read(re)
);
