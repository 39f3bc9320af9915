module tkd_dma_complete (
    clk,
    rst_n,
    ring_base,
    size_mask,
    ring_start,
    stop_finish,
    wr_grant,
    wr_kind,
    write_slot,
    b_valid,
    b_resp,
    slot_valid,
    slot_closed,
    slot_done,
    slot_idle,
    slot_record,
    slot_last,
    slot_error,
    slot_truncated,
    slot_used,
    slot_burst,
    slot_addr,
    fill_pending,
    fill_slot,
    comp_issue_ptr,
    comp_ptr,
    comp_ready,
    comp_addr,
    comp_word,
    out_empty,
    out_slot,
    b_done,
    b_data,
    b_error,
    head,
    desc_pulse,
    record_pulse
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_dma_defs.vh"
  localparam SW = TKD_DMA_SLOT_W;
  localparam NS = TKD_DMA_SLOTS;
  localparam IW = TKD_DMA_INDEX_W;
  localparam LW = TKD_DMA_LEN_W;
  localparam AW = TKD_AXI_ADDR_W;
  localparam DW = TKD_AXI_DATA_W;
  localparam QUEUE_W = TKD_DMA_KIND_W + SW;

  input wire clk;
  input wire rst_n;
  input wire [AW-1:0] ring_base;
  input wire [IW-1:0] size_mask;
  input wire ring_start;
  input wire stop_finish;
  input wire wr_grant;
  input wire [TKD_DMA_KIND_W-1:0] wr_kind;
  input wire [SW-1:0] write_slot;
  input wire b_valid;
  input wire [TKD_AXI_RESP_W-1:0] b_resp;
  input wire [NS-1:0] slot_valid;
  input wire [NS-1:0] slot_closed;
  input wire [NS-1:0] slot_done;
  input wire [NS-1:0] slot_idle;
  input wire [NS-1:0] slot_record;
  input wire [NS-1:0] slot_last;
  input wire [NS-1:0] slot_error;
  input wire [NS-1:0] slot_truncated;
  input wire [NS*LW-1:0] slot_used;
  input wire [NS*TKD_BURST_W-1:0] slot_burst;
  input wire [NS*AW-1:0] slot_addr;
  input wire fill_pending;
  input wire [SW-1:0] fill_slot;
  output reg [SW-1:0] comp_issue_ptr;
  output reg [SW-1:0] comp_ptr;
  output wire comp_ready;
  output reg [AW-1:0] comp_addr;
  output reg [DW-1:0] comp_word;
  output wire out_empty;
  output wire [SW-1:0] out_slot;
  output wire b_done;
  output wire b_data;
  output wire b_error;
  output wire [IW-1:0] head;
  output wire desc_pulse;
  output wire record_pulse;

  reg [IW-1:0] issue_index;
  reg [IW-1:0] head_index;
  reg [TKD_CPL_SEQ_W-1:0] issue_seq;
  reg issue_seq_step;

  wire [SW-1:0] ci = comp_issue_ptr;
  wire grant_comp = wr_grant && wr_kind == TKD_DMA_KIND_DONE;

  // outstanding transactions in issue order
  wire out_full;
  wire [3:0] out_count;
  wire [QUEUE_W-1:0] out_head;
  wire [TKD_DMA_KIND_W-1:0] out_kind = out_head[SW+:TKD_DMA_KIND_W];

  assign out_slot = out_head[SW-1:0];
  assign b_error = b_valid && b_resp[1];
  assign b_done = b_valid && out_kind == TKD_DMA_KIND_DONE;
  assign b_data = b_valid && out_kind == TKD_DMA_KIND_DATA;
  assign head = head_index;
  assign desc_pulse = b_done && !slot_record[out_slot];
  assign record_pulse = b_done && slot_record[out_slot];

  tkd_fifo #(
      .WIDTH     (QUEUE_W),
      .DEPTH_LOG2(3)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .push     (wr_grant),
      .push_data({wr_kind, grant_comp ? ci : write_slot}),
      .pop      (b_valid),
      .pop_data (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  // ring indices. The sequence number steps in the cycle after the grant, to keep the
  // 32-bit count out of the arbiter path. The lane makes no request in the two cycles after
  // a grant, so the next completion word still reads the new number.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index <= {IW{1'b0}};
      head_index  <= {IW{1'b0}};
      issue_seq   <= {TKD_CPL_SEQ_W{1'b0}};
      issue_seq_step <= 1'b0;
    end else if (ring_start) begin
      issue_index <= {IW{1'b0}};
      head_index  <= {IW{1'b0}};
      issue_seq   <= {TKD_CPL_SEQ_W{1'b0}};
      issue_seq_step <= 1'b0;
    end else begin
      issue_seq_step <= grant_comp;
      if (grant_comp) begin
        issue_index <= (issue_index + 1'b1) & size_mask;
      end
      if (issue_seq_step) begin
        issue_seq <= issue_seq + 1'b1;
      end
      if (b_done) begin
        head_index <= (head_index + 1'b1) & size_mask;
      end
    end
  end

  // completion order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_issue_ptr <= {SW{1'b0}};
      comp_ptr       <= {SW{1'b0}};
    end else if (stop_finish) begin
      comp_issue_ptr <= comp_ptr;
    end else begin
      if (grant_comp) begin
        comp_issue_ptr <= comp_issue_ptr + 1'b1;
      end
      if (b_done) begin
        comp_ptr <= comp_ptr + 1'b1;
      end
    end
  end

  // next completion and its word
  assign comp_ready = slot_valid[ci] && slot_closed[ci] && !slot_done[ci] && slot_idle[ci] &&
      !(fill_pending && fill_slot == ci);

  wire [AW-1:0] comp_ring_addr;

  tkd_dma_ring_addr u_comp_addr (
      .base (ring_base[AW-1:4]),
      .index(issue_index),
      .addr (comp_ring_addr)
  );

  always @(posedge clk) begin
    comp_addr <= comp_ring_addr;
    comp_word <= {
      issue_seq,
      8'h00,
      slot_used[ci*LW+:LW],
      4'h0,
      slot_burst[ci*TKD_BURST_W+:TKD_BURST_W],
      3'b000,
      slot_truncated[ci],
      slot_error[ci],
      slot_last[ci],
      slot_record[ci],
      1'b1,
      slot_addr[ci*AW+:AW]
    };
  end

  wire complete_unused = ^{out_full, out_count, ring_base[3:0], b_resp[0]};

endmodule
