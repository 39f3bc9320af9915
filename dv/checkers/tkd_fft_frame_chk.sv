module tkd_fft_frame_chk #(
    parameter string CORE    = "tkd_fft_sdf",
    parameter int    POS_W   = 12,
    parameter int    LATENCY = 4096
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_first,
    input logic             out_valid,
    input logic             out_first,
    input logic             out_last,
    input logic [POS_W-1:0] out_bin
);

  localparam int INDEX_W = $clog2(LATENCY + 1);
  localparam logic [INDEX_W-1:0] INDEX_MAX = INDEX_W'(LATENCY);

  logic [  POS_W-1:0] chk_next_pos;
  logic               chk_synced;
  logic [INDEX_W-1:0] chk_next_index;
  logic               chk_live_s1;
  logic               chk_live_s2;
  logic [  POS_W-1:0] chk_out_pos_s1;
  logic [  POS_W-1:0] chk_out_pos_s2;
  logic               chk_sync;
  logic [INDEX_W-1:0] chk_index;

  function automatic logic [POS_W-1:0] bitrev(input logic [POS_W-1:0] value);
    for (int i = 0; i < POS_W; i++) bitrev[i] = value[POS_W-1-i];
  endfunction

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
      chk_out_pos_s1 <= (in_first ? '0 : chk_next_pos) - POS_W'(LATENCY);
      chk_out_pos_s2 <= chk_out_pos_s1;
    end
  end

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, in_first}))
  else $error("%s: unknown in_valid or in_first", CORE);

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == chk_live_s2)
  else
    $error(
        "%s: out_valid %0d, a full frame since the last resync gives %0d",
        CORE,
        out_valid,
        chk_live_s2
    );

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_first == (chk_out_pos_s2 == '0))
  else $error("%s: out_first %0d at output position %0d", CORE, out_first, chk_out_pos_s2);

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_last == (chk_out_pos_s2 == '1))
  else $error("%s: out_last %0d at output position %0d", CORE, out_last, chk_out_pos_s2);

  a_out_bin :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_bin == bitrev(
      chk_out_pos_s2
  ))
  else $error("%s: out_bin %0d at output position %0d", CORE, out_bin, chk_out_pos_s2);

endmodule
