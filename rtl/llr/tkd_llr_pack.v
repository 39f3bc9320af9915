module tkd_llr_pack (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_epoch,
    in_discard,
    in_count,
    in_llr,
    in_flush,
    in_record,
    llr_dma_valid,
    llr_dma_beat,
    pack_overflow
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_llr_defs.vh"

  localparam ITEM_W = 1 + TKD_LANE_W + TKD_EPOCH_W + LLR_GROUP_W;
  localparam ITEM_KIND = ITEM_W - 1;
  localparam ITEM_LANE_LSB = LLR_GROUP_W + TKD_EPOCH_W;
  localparam ITEM_EPOCH_LSB = LLR_GROUP_W;
  localparam LLR_IN_W = LLR_BITS_MAX * TKD_LLR_W;
  localparam [1:0] LAST_BEAT = TKD_GROUP_BEATS - 1;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire [TKD_EPOCH_W-1:0] in_epoch;
  input wire in_discard;
  input wire [2:0] in_count;
  input wire [LLR_IN_W-1:0] in_llr;
  input wire in_flush;
  input wire [LLR_RECORD_W-1:0] in_record;
  output reg llr_dma_valid;
  output reg [TKD_LB_W-1:0] llr_dma_beat;
  output wire pack_overflow;

  integer slot;
  integer lane;
  integer index;

  // group registers, filled in stream order
  reg [LLR_GROUP_W-1:0] pack_group[0:TKD_LANES-1];
  reg [LLR_FILL_W-1:0] pack_fill[0:TKD_LANES-1];

  reg [LLR_GROUP_W-1:0] pack_old;
  reg [LLR_GROUP_W-1:0] pack_merged;
  reg [LLR_GROUP_W-1:0] pack_full;
  reg [LLR_GROUP_W-1:0] pack_padded;
  reg [LLR_FILL_W-1:0] pack_start;
  reg [LLR_FILL_W-1:0] pack_offset;
  reg [LLR_FILL_W:0] pack_end;
  reg [LLR_FILL_W-1:0] pack_next_fill;
  reg pack_complete;
  reg pack_partial;
  reg [TKD_RT_PAD_W-1:0] pack_pad;

  always @(*) begin
    pack_old = pack_group[in_lane];
    pack_start = in_discard ? {LLR_FILL_W{1'b0}} : pack_fill[in_lane];
    pack_end = {1'b0, pack_start} + {{LLR_FILL_W - 2{1'b0}}, in_count};
    pack_complete = pack_end[LLR_FILL_W];
    pack_next_fill = pack_end[LLR_FILL_W-1:0];
    pack_partial = in_flush && (pack_next_fill != {LLR_FILL_W{1'b0}});
    pack_pad = pack_partial ? (~pack_next_fill + 1'b1) : {TKD_RT_PAD_W{1'b0}};

    // slots at and after the fill point take the new llrs, wrapping
    for (slot = 0; slot < TKD_LLR_GROUP; slot = slot + 1) begin
      pack_offset = slot[LLR_FILL_W-1:0] - pack_start;
      pack_merged[slot*TKD_LLR_W+:TKD_LLR_W] =
          old_or_new(pack_old[slot*TKD_LLR_W+:TKD_LLR_W], in_llr, pack_offset, in_count);
      pack_full[slot*TKD_LLR_W+:TKD_LLR_W] = (slot[LLR_FILL_W-1:0] >= pack_start)
          ? pack_merged[slot*TKD_LLR_W+:TKD_LLR_W] : pack_old[slot*TKD_LLR_W+:TKD_LLR_W];
      pack_padded[slot*TKD_LLR_W+:TKD_LLR_W] = (slot[LLR_FILL_W-1:0] < pack_next_fill)
          ? pack_merged[slot*TKD_LLR_W+:TKD_LLR_W] : {TKD_LLR_W{1'b0}};
    end
  end

  function [TKD_LLR_W-1:0] old_or_new;
    input [TKD_LLR_W-1:0] old_value;
    input [LLR_IN_W-1:0] llrs;
    input [LLR_FILL_W-1:0] offset;
    input [2:0] count;
    begin
      old_or_new = old_value;
      if (offset < {3'd0, count}) begin
        old_or_new = llrs[offset[2:0]*TKD_LLR_W+:TKD_LLR_W];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (in_valid) begin
      pack_group[in_lane] <= pack_merged;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        pack_fill[lane] <= {LLR_FILL_W{1'b0}};
      end
    end else if (in_valid) begin
      pack_fill[in_lane] <= in_flush ? {LLR_FILL_W{1'b0}} : pack_next_fill;
    end
  end

  // items in queue order: completed group, padded group, record
  reg [ITEM_W-1:0] pack_item[0:2];
  reg [2:0] pack_item_valid;
  reg [TKD_BEAT_W-1:0] pack_record_data;

  always @(*) begin
    pack_record_data = {TKD_BEAT_W{1'b0}};
    pack_record_data[LLR_RECORD_W-1:0] = in_record;
    pack_record_data[TKD_RT_PAD_LSB+:TKD_RT_PAD_W] = pack_pad;
    pack_item[0] = {TKD_LB_KIND_DATA, in_lane, in_epoch, pack_full};
    pack_item[1] = {TKD_LB_KIND_DATA, in_lane, in_epoch, pack_padded};
    pack_item[2] = {
      TKD_LB_KIND_RECORD, in_lane, in_epoch, {LLR_GROUP_W - TKD_BEAT_W{1'b0}}, pack_record_data
    };
    pack_item_valid = {in_valid && in_flush, in_valid && pack_partial, in_valid && pack_complete};
  end

  // valid items in queue order, without gaps
  reg [ITEM_W-1:0] pack_packed[0:2];

  always @(*) begin
    pack_packed[0] = pack_item_valid[0] ? pack_item[0]
        : (pack_item_valid[1] ? pack_item[1] : pack_item[2]);
    pack_packed[1] = (pack_item_valid[0] && pack_item_valid[1]) ? pack_item[1] : pack_item[2];
    pack_packed[2] = pack_item[2];
  end

  // item queue in three ram banks, item n in bank n mod 3, so that the up to
  // three items of a token go to three banks in one cycle
  localparam BANKS = 3;
  localparam ROWS = 1 << LLR_ITEM_ROWS_LOG2;
  localparam CAPACITY = BANKS * ROWS;
  localparam COUNT_W = LLR_ITEM_ROWS_LOG2 + 3;

  reg [1:0] queue_write_bank;
  reg [LLR_ITEM_ROWS_LOG2-1:0] queue_write_row;
  reg [1:0] queue_read_bank;
  reg [LLR_ITEM_ROWS_LOG2-1:0] queue_read_row;
  reg [COUNT_W-1:0] queue_count;
  reg [1:0] queue_pushes;
  reg [2:0] bank_sum[0:2];
  reg [1:0] item_bank[0:2];
  reg [LLR_ITEM_ROWS_LOG2-1:0] item_row[0:2];
  reg [BANKS-1:0] bank_we;
  reg [LLR_ITEM_ROWS_LOG2-1:0] bank_waddr[0:BANKS-1];
  reg [ITEM_W-1:0] bank_wdata[0:BANKS-1];
  wire [ITEM_W-1:0] bank_rdata[0:BANKS-1];
  wire queue_read;
  integer bank;

  always @(*) begin
    queue_pushes = {1'b0, pack_item_valid[0]} + {1'b0, pack_item_valid[1]}
        + {1'b0, pack_item_valid[2]};
    bank_we = {BANKS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_waddr[bank] = queue_write_row;
      bank_wdata[bank] = pack_item[0];
    end

    // valid items are packed to the front, then placed from the write bank on
    for (index = 0; index < 3; index = index + 1) begin
      bank_sum[index] = {1'b0, queue_write_bank} + index[2:0];
      item_bank[index] = (bank_sum[index] >= 3'd3) ? bank_sum[index][1:0] - 2'd3
          : bank_sum[index][1:0];
      item_row[index] = queue_write_row + {{LLR_ITEM_ROWS_LOG2 - 1{1'b0}}, bank_sum[index] >= 3'd3};
    end
    for (index = 0; index < 3; index = index + 1) begin
      if (index[1:0] < queue_pushes) begin
        bank_we[item_bank[index]] = 1'b1;
        bank_waddr[item_bank[index]] = item_row[index];
        bank_wdata[item_bank[index]] = pack_packed[index];
      end
    end
  end

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      tkd_ram_1r1w #(
          .WIDTH(ITEM_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk(clk),
          .we(bank_we[bank_index]),
          .waddr(bank_waddr[bank_index]),
          .wdata(bank_wdata[bank_index]),
          .re(queue_read && queue_read_bank == bank_index),
          .raddr(queue_read_row),
          .rdata(bank_rdata[bank_index])
      );
    end
  endgenerate

  // reads run two ahead into a two-item prefetch buffer
  reg [1:0] fetch_in_flight;
  reg [1:0] fetch_count;
  reg [1:0] fetch_bank_r1;
  reg [1:0] fetch_bank_r2;
  reg fetch_valid_r1;
  reg fetch_valid_r2;
  reg [ITEM_W-1:0] fetch_item[0:1];
  reg fetch_head;
  reg [1:0] queue_beat;
  wire [ITEM_W-1:0] queue_head = fetch_item[fetch_head];
  wire queue_empty = (fetch_count == 2'd0);
  wire queue_head_record = (queue_head[ITEM_KIND] == TKD_LB_KIND_RECORD);
  wire queue_pop = !queue_empty && (queue_head_record || queue_beat == LAST_BEAT);
  wire [1:0] fetch_room = 2'd2 - fetch_count - fetch_in_flight + {1'b0, queue_pop};

  assign queue_read = (queue_count != {COUNT_W{1'b0}}) && (fetch_room != 2'd0);
  assign pack_overflow = ({1'b0, queue_count} + {{COUNT_W - 1{1'b0}}, queue_pushes}
      > CAPACITY + {{COUNT_W{1'b0}}, queue_read});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_bank <= 2'd0;
      queue_write_row <= {LLR_ITEM_ROWS_LOG2{1'b0}};
      queue_read_bank <= 2'd0;
      queue_read_row <= {LLR_ITEM_ROWS_LOG2{1'b0}};
      queue_count <= {COUNT_W{1'b0}};
      fetch_valid_r1 <= 1'b0;
      fetch_valid_r2 <= 1'b0;
      fetch_in_flight <= 2'd0;
      fetch_count <= 2'd0;
      fetch_head <= 1'b0;
      queue_beat <= 2'd0;
    end else begin
      if (queue_pushes != 2'd0) begin
        queue_write_bank <= item_bank[queue_pushes-1] == 2'd2 ? 2'd0 : item_bank[queue_pushes-1] + 1'b1;
        queue_write_row <= (item_bank[queue_pushes-1] == 2'd2) ? item_row[queue_pushes-1] + 1'b1
            : item_row[queue_pushes-1];
      end
      if (queue_read) begin
        queue_read_bank <= (queue_read_bank == 2'd2) ? 2'd0 : queue_read_bank + 1'b1;
        if (queue_read_bank == 2'd2) begin
          queue_read_row <= queue_read_row + 1'b1;
        end
      end
      queue_count <= queue_count + {{COUNT_W - 2{1'b0}}, queue_pushes}
          - {{COUNT_W - 1{1'b0}}, queue_read};
      fetch_valid_r1 <= queue_read;
      fetch_valid_r2 <= fetch_valid_r1;
      fetch_in_flight <= fetch_in_flight + {1'b0, queue_read} - {1'b0, fetch_valid_r2};
      fetch_count <= fetch_count + {1'b0, fetch_valid_r2} - {1'b0, queue_pop};
      if (queue_pop) begin
        fetch_head <= !fetch_head;
        queue_beat <= 2'd0;
      end else if (!queue_empty) begin
        queue_beat <= queue_beat + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    fetch_bank_r1 <= queue_read_bank;
    fetch_bank_r2 <= fetch_bank_r1;
    if (fetch_valid_r2) begin
      fetch_item[fetch_head^fetch_count[0]] <= bank_rdata[fetch_bank_r2];
    end
  end

  // beat output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_dma_valid <= 1'b0;
    end else begin
      llr_dma_valid <= !queue_empty;
    end
  end

  always @(posedge clk) begin
    llr_dma_beat[TKD_LB_DATA_LSB+:TKD_BEAT_W] <= queue_head[queue_beat*TKD_BEAT_W+:TKD_BEAT_W];
    llr_dma_beat[TKD_LB_BEAT_LSB+:TKD_LB_BEAT_W] <= queue_beat;
    llr_dma_beat[TKD_LB_KIND_LSB] <= queue_head[ITEM_KIND];
    llr_dma_beat[TKD_LB_EPOCH_LSB+:TKD_EPOCH_W] <= queue_head[ITEM_EPOCH_LSB+:TKD_EPOCH_W];
    llr_dma_beat[TKD_LB_LANE_LSB+:TKD_LANE_W] <= queue_head[ITEM_LANE_LSB+:TKD_LANE_W];
  end

endmodule
