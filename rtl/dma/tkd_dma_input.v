module tkd_dma_input (
    clk,
    rst_n,
    lane_epoch,
    beat_epoch,
    beat_reset,
    discard,
    beat_valid,
    beat,
    fields_valid,
    fields,
    fifo_issue_ptr,
    fifo_free_valid,
    fifo_we,
    fifo_waddr,
    fifo_wr_ptr,
    fifo_free_ptr,
    drop_pulse,
    pend_mark_valid,
    pend_mark,
    pend_truncated,
    pend_burst,
    pend_epoch,
    join_req,
    join_pop,
    join_fields,
    join_token,
    join_first_drop,
    join_drops,
    join_truncated,
    join_mark,
    join_symbol
);
  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_dma_defs.vh"
  parameter LANE = 0;
  localparam TOKEN_W = TKD_RT_FLAG_LSB + TKD_RT_FLAG_W;
  localparam COUNT_W = 32;
  localparam [TKD_DMA_FIFO_PTR_W-1:0] GROUP_ROOM = TKD_DMA_FIFO_DEPTH - TKD_GROUP_BEATS;

  input wire clk;
  input wire rst_n;
  input wire [TKD_EPOCH_W-1:0] lane_epoch;
  input wire [TKD_EPOCH_W-1:0] beat_epoch;
  input wire beat_reset;
  input wire discard;
  input wire beat_valid;
  input wire [TKD_LB_W-1:0] beat;
  input wire fields_valid;
  input wire [TKD_DR_W-1:0] fields;
  input wire [TKD_DMA_FIFO_PTR_W-1:0] fifo_issue_ptr;
  input wire fifo_free_valid;
  output wire fifo_we;
  output wire [TKD_DMA_FIFO_AW-1:0] fifo_waddr;
  output wire [TKD_DMA_FIFO_PTR_W-1:0] fifo_wr_ptr;
  output wire [TKD_DMA_FIFO_PTR_W-1:0] fifo_free_ptr;
  output wire drop_pulse;
  output wire pend_mark_valid;
  output wire [TKD_DMA_FIFO_PTR_W-1:0] pend_mark;
  output wire pend_truncated;
  output wire [TKD_BURST_W-1:0] pend_burst;
  output wire [TKD_EPOCH_W-1:0] pend_epoch;
  output wire join_req;
  input wire join_pop;
  output wire [TKD_DR_W-1:0] join_fields;
  output wire [TOKEN_W-1:0] join_token;
  output wire [COUNT_W-1:0] join_first_drop;
  output wire [COUNT_W-1:0] join_drops;
  output wire join_truncated;
  output wire [TKD_DMA_FIFO_PTR_W-1:0] join_mark;
  output wire [COUNT_W-1:0] join_symbol;

  reg [TKD_DMA_FIFO_PTR_W-1:0] in_wr_ptr;
  reg [TKD_DMA_FIFO_PTR_W-1:0] in_free_ptr;
  reg [TKD_DMA_FIFO_PTR_W-1:0] in_free_seen;
  reg [TKD_EPOCH_W-1:0] in_epoch;
  reg in_group_drop;
  reg in_burst_drop;
  reg [COUNT_W-1:0] in_groups;
  reg [COUNT_W-1:0] in_first_drop;
  reg [COUNT_W-1:0] in_drops;
  wire in_tok_valid;
  wire [TOKEN_W-1:0] in_tok;
  wire [COUNT_W-1:0] in_tok_first_drop;
  wire [COUNT_W-1:0] in_tok_drops;
  wire in_tok_truncated;
  wire [TKD_DMA_FIFO_PTR_W-1:0] in_tok_mark;
  wire [TKD_EPOCH_W-1:0] in_tok_epoch;
  reg [TKD_DMA_FIFO_PTR_W-1:0] in_last_mark;

  wire in_kind = beat[TKD_LB_KIND_LSB];
  wire [TKD_LB_BEAT_W-1:0] in_beat_idx = beat[TKD_LB_BEAT_LSB+:TKD_LB_BEAT_W];
  wire in_epoch_ok = beat[TKD_LB_EPOCH_LSB+:TKD_EPOCH_W] == beat_epoch;
  wire in_take = beat_valid && in_epoch_ok && !discard && !beat_reset;
  wire in_new_epoch = lane_epoch != in_epoch;
  // room as it stood when the beat was at the port
  wire [TKD_DMA_FIFO_PTR_W-1:0] in_used = in_wr_ptr - in_free_seen;
  wire in_first_beat = in_beat_idx == {TKD_LB_BEAT_W{1'b0}};
  wire in_data = in_take && in_kind == TKD_LB_KIND_DATA;
  wire in_record = in_take && in_kind == TKD_LB_KIND_RECORD;
  wire in_group_start = in_data && in_first_beat;
  wire in_group_full = in_burst_drop || in_used > GROUP_ROOM;
  wire in_drop_group = in_group_start && in_group_full;
  wire in_write = in_data && (in_first_beat ? !in_group_full : !in_group_drop);

  assign fifo_we         = in_write;
  assign fifo_waddr      = in_wr_ptr[TKD_DMA_FIFO_AW-1:0];
  assign fifo_wr_ptr     = in_wr_ptr;
  assign fifo_free_ptr   = in_free_ptr;
  assign drop_pulse      = in_drop_group;
  assign pend_mark_valid = in_tok_valid;
  assign pend_mark       = in_tok_mark;
  assign pend_truncated  = in_tok_truncated;
  assign pend_burst      = in_tok[TKD_RT_BURST_LSB+:TKD_BURST_W];
  assign pend_epoch      = in_tok_epoch;

  // fifo pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr_ptr    <= {TKD_DMA_FIFO_PTR_W{1'b0}};
      in_free_ptr  <= {TKD_DMA_FIFO_PTR_W{1'b0}};
      in_free_seen <= {TKD_DMA_FIFO_PTR_W{1'b0}};
    end else begin
      in_free_seen <= in_free_ptr;
      if (discard) begin
        in_wr_ptr <= fifo_issue_ptr;
      end else if (in_write) begin
        in_wr_ptr <= in_wr_ptr + 1'b1;
      end
      if (fifo_free_valid) begin
        in_free_ptr <= in_free_ptr + 1'b1;
      end
    end
  end

  // group drops of the open burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_epoch      <= {TKD_EPOCH_W{1'b0}};
      in_group_drop <= 1'b0;
      in_burst_drop <= 1'b0;
      in_groups     <= {COUNT_W{1'b0}};
      in_first_drop <= {COUNT_W{1'b0}};
      in_drops      <= {COUNT_W{1'b0}};
    end else begin
      in_epoch <= lane_epoch;
      if (discard || in_new_epoch || in_record) begin
        in_group_drop <= 1'b0;
        in_burst_drop <= 1'b0;
        in_groups     <= {COUNT_W{1'b0}};
        in_first_drop <= {COUNT_W{1'b0}};
        in_drops      <= {COUNT_W{1'b0}};
      end else if (in_group_start) begin
        in_group_drop <= in_group_full;
        if (in_group_full) begin
          in_drops <= in_drops + 1'b1;
          if (!in_burst_drop) begin
            in_burst_drop <= 1'b1;
            in_first_drop <= in_groups;
          end
        end else begin
          in_groups <= in_groups + 1'b1;
        end
      end
    end
  end

  // record tokens with the drop counts of their burst
  localparam TOKEN_ENTRY_W = TOKEN_W + 2 * COUNT_W + 1 + TKD_DMA_FIFO_PTR_W + TKD_EPOCH_W;
  wire tok_empty;
  wire tok_full;
  wire [TKD_DMA_JOIN_LOG2:0] tok_count;
  wire tok_pop = join_pop && join_fields[TKD_DR_TOKEN];

  tkd_fifo #(
      .WIDTH     (TOKEN_ENTRY_W),
      .DEPTH_LOG2(TKD_DMA_JOIN_LOG2)
  ) u_tokens (
      .clk(clk),
      .rst_n(rst_n),
      .clr(discard),
      .push(in_record),
      .push_data({
        beat[TKD_LB_DATA_LSB+:TOKEN_W],
        in_burst_drop ? in_first_drop : in_groups,
        in_drops,
        in_burst_drop,
        in_wr_ptr,
        beat[TKD_LB_EPOCH_LSB+:TKD_EPOCH_W]
      }),
      .pop(tok_pop),
      .pop_data({
        in_tok, in_tok_first_drop, in_tok_drops, in_tok_truncated, in_tok_mark, in_tok_epoch
      }),
      .empty(tok_empty),
      .full(tok_full),
      .count(tok_count)
  );

  assign in_tok_valid = !tok_empty;

  // end of the data of the last joined token, for bursts without one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_last_mark <= {TKD_DMA_FIFO_PTR_W{1'b0}};
    end else if (tok_pop) begin
      in_last_mark <= in_tok_mark;
    end
  end

  // record fields from tkd_sch
  wire fields_empty;
  wire fields_full;
  wire [TKD_DMA_JOIN_LOG2:0] fields_count;

  tkd_fifo #(
      .WIDTH     (TKD_DR_W),
      .DEPTH_LOG2(TKD_DMA_JOIN_LOG2)
  ) u_fields (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (discard),
      .push     (fields_valid && !discard),
      .push_data(fields),
      .pop      (join_pop),
      .pop_data (join_fields),
      .empty    (fields_empty),
      .full     (fields_full),
      .count    (fields_count)
  );

  wire input_unused = ^{fields_full, fields_count, tok_full, tok_count};

  assign join_req = !fields_empty && !discard && (!join_fields[TKD_DR_TOKEN] || in_tok_valid);
  assign join_token = join_fields[TKD_DR_TOKEN] ? in_tok : {TOKEN_W{1'b0}};
  assign join_first_drop = join_fields[TKD_DR_TOKEN] ? in_tok_first_drop : {COUNT_W{1'b0}};
  assign join_drops = join_fields[TKD_DR_TOKEN] ? in_tok_drops : {COUNT_W{1'b0}};
  assign join_truncated = join_fields[TKD_DR_TOKEN] && in_tok_truncated;
  assign join_mark = join_fields[TKD_DR_TOKEN] ? in_tok_mark : in_last_mark;
  assign join_symbol = join_fields[TKD_DR_TOKEN] ? in_tok[TKD_RT_FIRST_LSB+:COUNT_W] : {COUNT_W{1'b0}};

endmodule
