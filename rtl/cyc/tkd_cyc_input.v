module tkd_cyc_input (
    clk,
    rst_n,
    clear,
    job_run,
    job_lane,
    job_epoch,
    job_clen,
    cap_cyc_valid,
    cap_cyc_data,
    cap_cyc_first,
    cap_cyc_lane,
    cap_cyc_epoch,
    cyc_cap_next,
    feed_valid,
    feed_tag,
    feed_pad,
    feed_mark,
    feed_data,
    recv_match,
    fifo_pop,
    fifo_full,
    head_wait
);

  `include "tkd_defs.vh"
  `include "tkd_cyc_defs.vh"

  localparam PAIR_W = 2 * TKD_CPX_W;
  localparam FIFO_W = PAIR_W + 1;
  localparam RECV_W = 14;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire job_run;
  input wire [TKD_LANE_W-1:0] job_lane;
  input wire [TKD_EPOCH_W-1:0] job_epoch;
  input wire [TKD_CLEN_W-1:0] job_clen;
  input wire cap_cyc_valid;
  input wire [PAIR_W-1:0] cap_cyc_data;
  input wire cap_cyc_first;
  input wire [TKD_LANE_W-1:0] cap_cyc_lane;
  input wire [TKD_EPOCH_W-1:0] cap_cyc_epoch;
  output reg cyc_cap_next;
  output reg feed_valid;
  output reg [CYC_TAG_W-1:0] feed_tag;
  output reg feed_pad;
  output reg feed_mark;
  output reg [PAIR_W-1:0] feed_data;
  output wire recv_match;
  output wire fifo_pop;
  output wire fifo_full;
  output wire head_wait;

  // capture pairs of the job, both passes
  reg [RECV_W-1:0] recv_count;
  wire [RECV_W-1:0] recv_total = {RECV_W{1'b0}} | (14'd2048 << job_clen);
  assign recv_match = cap_cyc_valid && job_run && cap_cyc_lane == job_lane && cap_cyc_epoch == job_epoch
      && recv_count != recv_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recv_count <= {RECV_W{1'b0}};
    end else if (clear) begin
      recv_count <= {RECV_W{1'b0}};
    end else if (recv_match) begin
      recv_count <= recv_count + 1'b1;
    end
  end

  wire [FIFO_W-1:0] fifo_head;
  wire fifo_empty;
  wire [CYC_FIFO_LOG2:0] fifo_count;

  tkd_fifo #(
      .WIDTH     (FIFO_W),
      .DEPTH_LOG2(CYC_FIFO_LOG2)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clear),
      .push     (recv_match),
      .push_data({cap_cyc_first, cap_cyc_data}),
      .pop      (fifo_pop),
      .pop_data (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  // head of the pipe: capture pairs, zeros past the capture, flush
  reg [CYC_TAG_W-1:0] head_pass;
  reg [CYC_POS_W-1:0] head_pos;
  reg head_next_sent;
  wire [CYC_POS_W-1:0] head_half = {CYC_POS_W{1'b0}} | (13'd1024 << job_clen);
  wire head_in_capture = (head_pass == CYC_TAG_PASS1 || head_pass == CYC_TAG_PASS2) && head_pos < head_half;
  wire head_skip = head_in_capture && !fifo_empty && head_pos == {CYC_POS_W{1'b0}} && !fifo_head[PAIR_W];
  wire head_emit = (head_pass != CYC_TAG_NONE) && (!head_in_capture || (!fifo_empty && !head_skip));
  wire head_pass_end = (head_pass == CYC_TAG_FLUSH) ? head_pos == CYC_FLUSH_PAIRS - 1 : head_pos == CYC_PAIRS - 1;
  wire [CYC_POS_W-1:0] head_zeros_left = CYC_PAIRS[CYC_POS_W-1:0] - ((head_pos > head_half) ? head_pos : head_half);
  reg head_started;

  assign fifo_pop = head_in_capture && !fifo_empty;

  // the head waits for a capture pair
  assign head_wait = head_in_capture && fifo_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_pass      <= CYC_TAG_NONE;
      head_pos       <= {CYC_POS_W{1'b0}};
      head_started   <= 1'b0;
      head_next_sent <= 1'b0;
      cyc_cap_next   <= 1'b0;
    end else if (clear) begin
      head_pass      <= CYC_TAG_NONE;
      head_pos       <= {CYC_POS_W{1'b0}};
      head_started   <= 1'b0;
      head_next_sent <= 1'b0;
      cyc_cap_next   <= 1'b0;
    end else begin
      cyc_cap_next <= 1'b0;
      if (job_run && !head_started) begin
        head_started <= 1'b1;
        head_pass    <= CYC_TAG_PASS1;
      end
      if (head_pass == CYC_TAG_PASS1 && !head_next_sent && head_zeros_left <= CYC_NEXT_LEAD) begin
        head_next_sent <= 1'b1;
        cyc_cap_next   <= 1'b1;
      end
      if (head_emit) begin
        if (head_pass_end) begin
          head_pos  <= {CYC_POS_W{1'b0}};
          head_pass <= (head_pass == CYC_TAG_FLUSH) ? CYC_TAG_NONE : head_pass + 1'b1;
        end else begin
          head_pos <= head_pos + 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid <= 1'b0;
    end else if (clear) begin
      feed_valid <= 1'b0;
    end else begin
      feed_valid <= head_emit;
    end
  end

  always @(posedge clk) begin
    feed_tag  <= head_pass;
    feed_pad  <= !head_in_capture;
    feed_mark <= head_pass == CYC_TAG_PASS1 && head_pos == CYC_PAIRS - 1;
    feed_data <= head_in_capture ? fifo_head[PAIR_W-1:0] : {PAIR_W{1'b0}};
  end

  wire input_unused = ^fifo_count;

endmodule
