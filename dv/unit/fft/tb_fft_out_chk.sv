module tb_fft_out_chk #(
    parameter BIN_W = 12
) (
    input wire             clk,
    input wire             rst_n,
    input wire             out_valid,
    input wire             out_first,
    input wire             out_last,
    input wire [BIN_W-1:0] out_bin
);

  localparam [BIN_W-1:0] LAST_BIN = {BIN_W{1'b1}};

  reg             frame_open;
  reg [BIN_W-1:0] position;

  function automatic [BIN_W-1:0] bitrev(input [BIN_W-1:0] value);
    integer i;
    begin
      for (i = 0; i < BIN_W; i = i + 1) bitrev[i] = value[BIN_W-1-i];
    end
  endfunction

  // output position within the current frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      position   <= '0;
    end else if (out_valid) begin
      if (out_first) begin
        frame_open <= !out_last;
        position   <= 1;
      end else if (frame_open) begin
        frame_open <= !out_last;
        position   <= position + 1'b1;
      end
    end
  end

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  first_is_bin_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_first |-> out_bin == '0);

  last_is_last_bin :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_last |-> out_bin == LAST_BIN);

  // every bin after out_first follows bit-reversed order, and no bin comes outside a frame
  bins_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_first |-> frame_open && out_bin == bitrev(
      position
  ));

  last_closes_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_first && position == LAST_BIN |-> out_last);

endmodule
