module tkd_dma_slots (
    clk,
    rst_n,
    r_valid,
    r_data,
    r_end,
    r_bad,
    rd_start,
    rd_fill,
    rd_count,
    cur,
    wr_grant,
    grant_comp,
    grant_data,
    grant_rec,
    write_beats,
    data_fill,
    data_last,
    data_truncated,
    data_burst,
    data_epoch,
    rec_final,
    rec_truncated,
    rec_burst,
    rec_epoch,
    end_close,
    rec_short,
    fill_last,
    fill_slot,
    b_valid,
    b_done,
    b_error,
    out_slot,
    comp_slot,
    stop_close,
    stop_record,
    stop_finish,
    slot_valid,
    slot_closed,
    slot_record,
    slot_last,
    slot_error,
    slot_trunc,
    slot_comp,
    slot_idle,
    slot_used_flat,
    slot_burst_flat,
    slot_addr_flat,
    out_epoch,
    cur_addr,
    cur_len,
    cur_left,
    cur_used
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_dma_defs.vh"
  localparam SW = TKD_DMA_SLOT_W;
  localparam NS = TKD_DMA_SLOTS;
  localparam LW = TKD_DMA_LEN_W;
  localparam KW = TKD_DMA_BEATS_W;
  localparam AW = TKD_AXI_ADDR_W;
  localparam DW = TKD_AXI_DATA_W;
  localparam FETCH_W = 3;

  input wire clk;
  input wire rst_n;
  input wire r_valid;
  input wire [DW-1:0] r_data;
  input wire r_end;
  input wire r_bad;
  input wire [SW-1:0] rd_start;
  input wire [SW-1:0] rd_fill;
  input wire [FETCH_W-1:0] rd_count;
  input wire [SW-1:0] cur;
  input wire wr_grant;
  input wire grant_comp;
  input wire grant_data;
  input wire grant_rec;
  input wire [KW-1:0] write_beats;
  input wire data_fill;
  input wire data_last;
  input wire data_truncated;
  input wire [TKD_BURST_W-1:0] data_burst;
  input wire [TKD_EPOCH_W-1:0] data_epoch;
  input wire rec_final;
  input wire rec_truncated;
  input wire [TKD_BURST_W-1:0] rec_burst;
  input wire [TKD_EPOCH_W-1:0] rec_epoch;
  input wire end_close;
  input wire rec_short;
  input wire fill_last;
  input wire [SW-1:0] fill_slot;
  input wire b_valid;
  input wire b_done;
  input wire b_error;
  input wire [SW-1:0] out_slot;
  input wire [SW-1:0] comp_slot;
  input wire stop_close;
  input wire stop_record;
  input wire stop_finish;
  output reg [NS-1:0] slot_valid;
  output reg [NS-1:0] slot_closed;
  output reg [NS-1:0] slot_record;
  output reg [NS-1:0] slot_last;
  output reg [NS-1:0] slot_error;
  output reg [NS-1:0] slot_trunc;
  output reg [NS-1:0] slot_comp;
  output reg [NS-1:0] slot_idle;
  output reg [NS*LW-1:0] slot_used_flat;
  output reg [NS*TKD_BURST_W-1:0] slot_burst_flat;
  output reg [NS*AW-1:0] slot_addr_flat;
  output wire [TKD_EPOCH_W-1:0] out_epoch;
  output wire [AW-1:0] cur_addr;
  output wire [LW-1:0] cur_len;
  output wire [LW-1:0] cur_left;
  output wire [LW-1:0] cur_used;

  reg [AW-1:0] slot_addr[0:NS-1];
  reg [LW-1:0] slot_len[0:NS-1];
  reg [LW-1:0] slot_used[0:NS-1];
  reg [LW-1:0] slot_left[0:NS-1];
  reg [TKD_BURST_W-1:0] slot_burst[0:NS-1];
  reg [TKD_EPOCH_W-1:0] slot_epoch[0:NS-1];
  reg [TKD_DMA_OUT_W-1:0] slot_pend[0:NS-1];
  integer i;

  assign cur_addr  = slot_addr[cur];
  assign cur_len   = slot_len[cur];
  assign cur_left  = slot_left[cur];
  assign cur_used  = slot_used[cur];

  // epoch of the buffer that the oldest outstanding transaction writes
  assign out_epoch = slot_epoch[out_slot];

  // Every write adds to the buffer in use, so its counts are formed once from registers. The
  // grant then only enables the load, which keeps the adder out of the arbiter path.
  wire [LW-1:0] write_len = {{(LW - KW) {1'b0}}, write_beats};
  wire [LW-1:0] used_next = cur_used + write_len;
  wire [LW-1:0] left_next = cur_left - write_len;

  always @(*) begin
    for (i = 0; i < NS; i = i + 1) begin
      slot_idle[i] = slot_pend[i] == 0;
      slot_used_flat[i*LW+:LW] = slot_used[i];
      slot_burst_flat[i*TKD_BURST_W+:TKD_BURST_W] = slot_burst[i];
      slot_addr_flat[i*AW+:AW] = slot_addr[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid  <= {NS{1'b0}};
      slot_closed <= {NS{1'b0}};
      slot_record <= {NS{1'b0}};
      slot_last   <= {NS{1'b0}};
      slot_error  <= {NS{1'b0}};
      slot_trunc  <= {NS{1'b0}};
      slot_comp   <= {NS{1'b0}};
      for (i = 0; i < NS; i = i + 1) begin
        slot_pend[i] <= {TKD_DMA_OUT_W{1'b0}};
        slot_used[i] <= {LW{1'b0}};
        slot_left[i] <= {LW{1'b0}};
      end
    end else begin
      for (i = 0; i < NS; i = i + 1) begin
        if (stop_finish) begin
          slot_valid[i] <= 1'b0;
        end else if (r_valid && rd_fill == i[SW-1:0]) begin
          slot_valid[i]  <= r_end && !r_bad;
          slot_closed[i] <= 1'b0;
          slot_record[i] <= 1'b0;
          slot_last[i]   <= 1'b0;
          slot_error[i]  <= 1'b0;
          slot_trunc[i]  <= 1'b0;
          slot_comp[i]   <= 1'b0;
          slot_used[i]   <= {LW{1'b0}};
          slot_left[i]   <= r_data[TKD_DESC_LEN_LSB+4+:LW];
          slot_pend[i]   <= {TKD_DMA_OUT_W{1'b0}};
        end else begin
          if (r_end && !r_bad && {1'b0, i[SW-1:0] - rd_start} < rd_count) begin
            slot_valid[i] <= 1'b1;
          end
          if (b_done && out_slot == i[SW-1:0]) begin
            slot_valid[i]  <= 1'b0;
            slot_closed[i] <= 1'b0;
          end
          slot_pend[i] <= slot_pend[i] + {3'b000, wr_grant && !grant_comp && cur == i[SW-1:0]} -
              {3'b000, b_valid && !b_done && out_slot == i[SW-1:0]};

          // writes into the buffer in use
          if (cur == i[SW-1:0]) begin
            if (grant_data || grant_rec) begin
              slot_used[i] <= used_next;
              slot_left[i] <= left_next;
            end
            if (grant_data) begin
              if (slot_used[i] == {LW{1'b0}}) begin
                slot_burst[i] <= data_burst;
                slot_epoch[i] <= data_epoch;
              end
              if (data_fill) begin
                slot_closed[i] <= 1'b1;
                slot_last[i]   <= data_last;
                slot_trunc[i]  <= data_last && data_truncated;
              end
            end
            if (grant_rec) begin
              slot_record[i] <= 1'b1;
              slot_trunc[i]  <= rec_truncated;
              slot_burst[i]  <= rec_burst;
              slot_epoch[i]  <= rec_epoch;
              if (rec_final) begin
                slot_closed[i] <= 1'b1;
              end
            end
            if (end_close) begin
              slot_closed[i] <= 1'b1;
              slot_last[i]   <= 1'b1;
              slot_trunc[i]  <= rec_truncated;
            end
            if (rec_short) begin
              slot_closed[i] <= 1'b1;
              slot_record[i] <= 1'b1;
              slot_error[i]  <= 1'b1;
              slot_burst[i]  <= rec_burst;
              slot_epoch[i]  <= rec_epoch;
            end
          end
          if (fill_last && fill_slot == i[SW-1:0]) begin
            slot_last[i]  <= 1'b1;
            slot_trunc[i] <= data_truncated;
          end

          // next completion, and the open buffer at a stop
          if (comp_slot == i[SW-1:0]) begin
            if (grant_comp) begin
              slot_comp[i] <= 1'b1;
            end
            if (stop_close && slot_valid[i] && slot_used[i] != 0) begin
              slot_closed[i] <= 1'b1;
              slot_error[i]  <= 1'b1;
              slot_last[i]   <= 1'b0;
              slot_trunc[i]  <= 1'b0;
              if (stop_record && comp_slot == cur) begin
                slot_record[i] <= 1'b1;
              end
            end
          end

          // an error response to a write into the buffer comes last, so that it wins over a
          // fill or an end mark resolved in the same cycle
          if (b_error && !b_done && out_slot == i[SW-1:0]) begin
            slot_error[i] <= 1'b1;
            slot_last[i]  <= 1'b0;
            slot_trunc[i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      slot_addr[rd_fill] <= r_data[TKD_DESC_ADDR_LSB+:AW];
      slot_len[rd_fill]  <= r_data[TKD_DESC_LEN_LSB+4+:LW];
    end
  end

  wire slots_unused = ^{r_data[DW-1:TKD_DESC_LEN_LSB+TKD_DESC_LEN_W], r_data[TKD_DESC_LEN_LSB+3:AW]};

endmodule
