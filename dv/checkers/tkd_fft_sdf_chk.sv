module tkd_fft_sdf_chk #(
    parameter int LOG2N      = 12,
    parameter int IN_W       = 16,
    parameter int OUT_W      = 28,
    parameter int SHIFT_MASK = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_first,
    input logic             out_valid,
    input logic             out_first,
    input logic             out_last,
    input logic [LOG2N-1:0] out_bin,
    input logic [OUT_W-1:0] out_re,
    input logic [OUT_W-1:0] out_im
);

  localparam int LATENCY = (1 << LOG2N) + 2 * LOG2N + 3 * ((LOG2N - 1) / 2) - 2;

  function automatic int expected_out_w();
    int width = IN_W;
    for (int i = 0; i < LOG2N; i++) width += 1 - ((SHIFT_MASK >> i) & 1);
    return width;
  endfunction

  initial begin
    a_out_w :
    assert (OUT_W == expected_out_w())
    else $error("tkd_fft_sdf: OUT_W %0d, the stage growth gives %0d", OUT_W, expected_out_w());
    a_log2n :
    assert (LOG2N >= 2 && LOG2N <= 13)
    else $error("tkd_fft_sdf: LOG2N %0d outside 2 to 13", LOG2N);
  end

  tkd_fft_frame_chk #(
      .CORE   ("tkd_fft_sdf"),
      .POS_W  (LOG2N),
      .LATENCY(LATENCY)
  ) u_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last (out_last),
      .out_bin  (out_bin)
  );

  // effective only on a four-state simulator, as Verilator has no x
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_first, out_last, out_bin, out_re, out_im}
  ))
  else $error("tkd_fft_sdf: unknown output with out_valid");

endmodule

bind tkd_fft_sdf tkd_fft_sdf_chk #(
    .LOG2N     (LOG2N),
    .IN_W      (IN_W),
    .OUT_W     (OUT_W),
    .SHIFT_MASK(SHIFT_MASK)
) u_tkd_fft_sdf_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_first (in_first),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last (out_last),
    .out_bin  (out_bin),
    .out_re   (out_re),
    .out_im   (out_im)
);
