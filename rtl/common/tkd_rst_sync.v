module tkd_rst_sync (
    input  wire clk,
    input  wire rst_n_async,
    output wire rst_n_sync
);

  reg meta;
  reg sync;

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      meta <= 1'b0;
      sync <= 1'b0;
    end else begin
      meta <= 1'b1;
      sync <= meta;
    end
  end

  assign rst_n_sync = sync;

endmodule
