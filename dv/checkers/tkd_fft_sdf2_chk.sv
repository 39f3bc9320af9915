module tkd_fft_sdf2_chk #(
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
    input logic [LOG2N-2:0] out_bin,
    input logic [OUT_W-1:0] out0_re,
    input logic [OUT_W-1:0] out0_im,
    input logic [OUT_W-1:0] out1_re,
    input logic [OUT_W-1:0] out1_im
);

  localparam int HALF_LOG2N = LOG2N - 1;
  localparam int LATENCY = (1 << HALF_LOG2N) + 2 * LOG2N + 3 * ((LOG2N - 2) / 2) + 1;
  localparam int INDEX_W = $clog2(LATENCY + 1);
  localparam logic [INDEX_W-1:0] INDEX_MAX = INDEX_W'(LATENCY);

  logic [HALF_LOG2N-1:0] chk_next_pos;
  logic                  chk_synced;
  logic [   INDEX_W-1:0] chk_next_index;
  logic                  chk_live_s1;
  logic                  chk_live_s2;
  logic [HALF_LOG2N-1:0] chk_out_pos_s1;
  logic [HALF_LOG2N-1:0] chk_out_pos_s2;
  logic                  chk_sync;
  logic [   INDEX_W-1:0] chk_index;

  function automatic logic [HALF_LOG2N-1:0] bitrev(input logic [HALF_LOG2N-1:0] value);
    for (int i = 0; i < HALF_LOG2N; i++) bitrev[i] = value[HALF_LOG2N-1-i];
  endfunction

  function automatic int expected_out_w();
    int width = IN_W;
    for (int i = 0; i < LOG2N; i++) width += 1 - ((SHIFT_MASK >> i) & 1);
    return width;
  endfunction

  initial begin
    a_out_w :
    assert (OUT_W == expected_out_w())
    else $error("tkd_fft_sdf2: OUT_W %0d, the stage growth gives %0d", OUT_W, expected_out_w());
    a_log2n :
    assert (LOG2N >= 3 && LOG2N <= 13)
    else $error("tkd_fft_sdf2: LOG2N %0d outside 3 to 13", LOG2N);
  end

  // frame count and resyncs, from the ports alone
  assign chk_sync  = in_first && (!chk_synced || chk_next_pos != '0);
  assign chk_index = chk_sync ? '0 : chk_next_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next_pos   <= '0;
      chk_synced     <= 1'b0;
      chk_next_index <= '0;
    end else if (in_valid) begin
      chk_next_pos   <= (in_first ? '0 : chk_next_pos) + 1'b1;
      chk_synced     <= chk_synced || in_first;
      chk_next_index <= chk_index == INDEX_MAX ? INDEX_MAX : chk_index + 1'b1;
    end
  end

  // the output due two cycles after each accepted sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live_s1    <= 1'b0;
      chk_live_s2    <= 1'b0;
      chk_out_pos_s1 <= '0;
      chk_out_pos_s2 <= '0;
    end else begin
      chk_live_s1    <= in_valid && chk_synced && chk_index == INDEX_MAX;
      chk_live_s2    <= chk_live_s1;
      chk_out_pos_s1 <= (in_first ? '0 : chk_next_pos) - HALF_LOG2N'(LATENCY);
      chk_out_pos_s2 <= chk_out_pos_s1;
    end
  end

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, in_first}))
  else $error("tkd_fft_sdf2: unknown in_valid or in_first");

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == chk_live_s2)
  else
    $error(
        "tkd_fft_sdf2: out_valid %0d, a full frame since the last resync gives %0d",
        out_valid,
        chk_live_s2
    );

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_first == (chk_out_pos_s2 == '0))
  else $error("tkd_fft_sdf2: out_first %0d at output position %0d", out_first, chk_out_pos_s2);

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_last == (chk_out_pos_s2 == '1))
  else $error("tkd_fft_sdf2: out_last %0d at output position %0d", out_last, chk_out_pos_s2);

  a_out_bin :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_bin == bitrev(
      chk_out_pos_s2
  ))
  else $error("tkd_fft_sdf2: out_bin %0d at output position %0d", out_bin, chk_out_pos_s2);

  // effective only on a four-state simulator, as Verilator has no x
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_first, out_last, out_bin, out0_re, out0_im, out1_re, out1_im}
  ))
  else $error("tkd_fft_sdf2: unknown output with out_valid");

endmodule

bind tkd_fft_sdf2 tkd_fft_sdf2_chk #(
    .LOG2N     (LOG2N),
    .IN_W      (IN_W),
    .OUT_W     (OUT_W),
    .SHIFT_MASK(SHIFT_MASK)
) u_tkd_fft_sdf2_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_first (in_first),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last (out_last),
    .out_bin  (out_bin),
    .out0_re  (out0_re),
    .out0_im  (out0_im),
    .out1_re  (out1_re),
    .out1_im  (out1_im)
);
