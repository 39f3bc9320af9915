module tkd_dma_store (
    clk,
    rst_n,
    lane_epoch,
    stop,
    commit_valid,
    commit_merge,
    commit_mark,
    commit_truncated,
    commit_burst,
    commit_new_burst,
    commit_epoch,
    join_busy,
    join_held,
    pend_valid,
    pend_burst,
    pend_epoch,
    rec_read_done,
    rec_issued,
    rec_dropped,
    store_head,
    store_tail,
    store_count,
    store_open,
    store_inflight,
    store_final,
    store_change,
    head_mark,
    head_truncated,
    head_burst,
    head_epoch,
    data_burst,
    data_epoch
);
  `include "tkd_defs.vh"
  `include "tkd_dma_defs.vh"
  localparam SW = TKD_DMA_SLOT_W;
  localparam NS = TKD_DMA_SLOTS;
  localparam PW = TKD_DMA_FIFO_PTR_W;

  input wire clk;
  input wire rst_n;
  input wire [TKD_EPOCH_W-1:0] lane_epoch;
  input wire stop;
  input wire commit_valid;
  input wire commit_merge;
  input wire [PW-1:0] commit_mark;
  input wire commit_truncated;
  input wire [TKD_BURST_W-1:0] commit_burst;
  input wire [TKD_BURST_W-1:0] commit_new_burst;
  input wire [TKD_EPOCH_W-1:0] commit_epoch;
  input wire join_busy;
  input wire join_held;
  input wire pend_valid;
  input wire [TKD_BURST_W-1:0] pend_burst;
  input wire [TKD_EPOCH_W-1:0] pend_epoch;
  input wire rec_read_done;
  input wire rec_issued;
  input wire rec_dropped;
  output reg [SW-1:0] store_head;
  output wire [SW-1:0] store_tail;
  output reg [TKD_DMA_HELD_W-1:0] store_count;
  output reg store_open;
  output reg store_inflight;
  output wire store_final;
  output wire store_change;
  output wire [PW-1:0] head_mark;
  output wire head_truncated;
  output wire [TKD_BURST_W-1:0] head_burst;
  output wire [TKD_EPOCH_W-1:0] head_epoch;
  output wire [TKD_BURST_W-1:0] data_burst;
  output wire [TKD_EPOCH_W-1:0] data_epoch;

  reg [PW-1:0] entry_mark[0:NS-1];
  reg [TKD_BURST_W-1:0] entry_burst[0:NS-1];
  reg [TKD_EPOCH_W-1:0] entry_epoch[0:NS-1];
  reg [NS-1:0] entry_trunc;
  reg [TKD_BURST_W-1:0] next_burst;
  reg [TKD_EPOCH_W-1:0] seen_epoch;

  // an entry is freed by its record write or by a record that does not fit its buffer
  wire entry_free = (rec_read_done && !stop) || rec_dropped;
  wire store_commit = commit_valid && !stop;
  wire early_close = store_open && !join_busy && store_count < NS;

  assign store_tail = store_head + store_count[SW-1:0];
  assign store_final = store_count != 0 && !(store_open && store_count == 1) && !store_inflight;
  assign store_change = store_commit || entry_free || early_close || rec_read_done;
  assign head_mark = entry_mark[store_head];
  assign head_truncated = entry_trunc[store_head];
  assign head_burst = entry_burst[store_head];
  assign head_epoch = entry_epoch[store_head];

  // data being written belongs to the oldest record entry, else to the record in the join,
  // else to the oldest token waiting for its fields, else to the burst still arriving
  assign data_burst = store_count != 0 ? entry_burst[store_head] : join_held ? commit_burst :
      pend_valid ? pend_burst : next_burst;
  assign data_epoch = store_count != 0 ? entry_epoch[store_head] : join_held ? commit_epoch :
      pend_valid ? pend_epoch : lane_epoch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_head     <= {SW{1'b0}};
      store_count    <= {TKD_DMA_HELD_W{1'b0}};
      store_open     <= 1'b0;
      store_inflight <= 1'b0;
      entry_trunc    <= {NS{1'b0}};
      next_burst     <= {TKD_BURST_W{1'b0}};
      seen_epoch     <= {TKD_EPOCH_W{1'b0}};
    end else begin
      seen_epoch <= lane_epoch;
      if (rec_issued) begin
        store_inflight <= 1'b1;
      end else if (rec_read_done) begin
        store_inflight <= 1'b0;
      end
      if (stop) begin
        store_count <= {TKD_DMA_HELD_W{1'b0}};
        store_open  <= 1'b0;
      end else begin
        if (entry_free) begin
          store_head <= store_head + 1'b1;
        end
        store_count <= store_count + {2'b00, store_commit && !commit_merge} - {2'b00, entry_free};
        if (store_commit && !commit_merge) begin
          store_open <= store_count + {2'b00, !entry_free} == NS;
        end else if (early_close) begin
          store_open <= 1'b0;
        end
      end
      if (store_commit) begin
        if (commit_merge) begin
          entry_trunc[store_tail-1'b1] <= entry_trunc[store_tail-1'b1] || commit_truncated;
        end else begin
          entry_trunc[store_tail] <= commit_truncated;
        end
      end
      // a record of the old epoch joined after the change leaves the new epoch at burst 0
      if (lane_epoch != seen_epoch) begin
        next_burst <= {TKD_BURST_W{1'b0}};
      end else if (store_commit && commit_epoch == lane_epoch) begin
        next_burst <= commit_new_burst + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (store_commit) begin
      if (commit_merge) begin
        entry_mark[store_tail-1'b1]  <= commit_mark;
        entry_epoch[store_tail-1'b1] <= commit_epoch;
      end else begin
        entry_mark[store_tail]  <= commit_mark;
        entry_burst[store_tail] <= commit_burst;
        entry_epoch[store_tail] <= commit_epoch;
      end
    end
  end

endmodule
