module tkd_llr_tb_chk (
    input logic clk,
    input logic rst_n,
    input logic llr_dma_valid,
    input logic [137:0] llr_dma_beat,
    input logic llr_sch_req_valid,
    input logic [40:0] llr_sch_req
);

  logic [1:0] next_beat[8];
  logic out_of_reset;

  // the state before the first clock edge in reset is random, so the reset checks start after it
  logic clocked;
  initial clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  wire [1:0] beat_index = llr_dma_beat[129:128];
  wire beat_record = llr_dma_beat[130];
  wire [2:0] beat_lane = llr_dma_beat[137:135];
  wire [1:0] reason = llr_sch_req[40:39];

  // expected beat index per lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      for (int lane = 0; lane < 8; lane++) next_beat[lane] <= 2'd0;
    end else begin
      out_of_reset <= 1'b1;
      if (llr_dma_valid && !beat_record)
        next_beat[beat_lane] <= (beat_index == 2'd2) ? 2'd0 : beat_index + 2'd1;
    end
  end

  // llr fields that lie inside one beat, straddling ones are checked by the testbench
  function automatic logic has_minus_32(input logic [127:0] data, input logic [1:0] index);
    int first;
    logic found;
    found = 1'b0;
    first = index * 128;
    for (int j = 0; j < 64; j++) begin
      if (6 * j >= first && 6 * j + 5 < first + 128) begin
        if (data[6*j-first+:6] == 6'b100000) found = 1'b1;
      end
    end
    return found;
  endfunction

  quiet_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !llr_dma_valid && !llr_sch_req_valid);

  quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !out_of_reset |-> !llr_dma_valid && !llr_sch_req_valid);

  beat_index_valid :
  assert property (@(posedge clk) disable iff (!rst_n) llr_dma_valid && !beat_record |-> beat_index != 2'd3);

  group_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_dma_valid && !beat_record |-> beat_index == next_beat[beat_lane]);

  record_between_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_dma_valid && beat_record |-> next_beat[beat_lane] == 2'd0);

  no_minus_32 :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_dma_valid && !beat_record |-> !has_minus_32(llr_dma_beat[127:0], beat_index));

  request_reason_known :
  assert property (@(posedge clk) disable iff (!rst_n) llr_sch_req_valid |-> reason != 2'd0);

endmodule

bind tkd_llr tkd_llr_tb_chk tb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .llr_dma_valid(llr_dma_valid),
    .llr_sch_req_valid(llr_sch_req_valid),
    .llr_dma_beat(llr_dma_beat),
    .llr_sch_req(llr_sch_req)
);

// highest queue levels of a run, printed when the model is finished
module tkd_llr_tb_peak_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] input_count,
    input logic [6:0] item_count
);

  int input_peak = 0;
  int item_peak = 0;

  always @(posedge clk) begin
    if (rst_n && int'(input_count) > input_peak) input_peak <= int'(input_count);
    if (rst_n && int'(item_count) > item_peak) item_peak <= int'(item_count);
  end

  final $display("  queue peaks: input %0d of 8 entries, beat queue %0d of 48 items", input_peak, item_peak);

endmodule

bind tkd_llr tkd_llr_tb_peak_chk tb_peak_chk (
    .clk(clk),
    .rst_n(rst_n),
    .input_count(input_count),
    .item_count(u_pack.queue_count)
);
