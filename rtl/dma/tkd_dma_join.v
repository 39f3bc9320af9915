module tkd_dma_join (
    clk,
    rst_n,
    join_req,
    join_pop,
    join_fields,
    join_token,
    join_first_drop,
    join_drops,
    join_truncated,
    join_mark,
    join_symbol,
    store_tail,
    store_count,
    store_open,
    join_busy,
    join_held,
    join_mismatch,
    commit_valid,
    commit_merge,
    commit_mark,
    commit_truncated,
    commit_burst,
    commit_new_burst,
    commit_epoch,
    rec_we,
    rec_waddr,
    rec_wdata,
    rec_re,
    rec_raddr,
    rec_rdata
);
  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_dma_defs.vh"
  parameter LANES = TKD_LANES;
  localparam LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  localparam SW = TKD_DMA_SLOT_W;
  localparam PW = TKD_DMA_FIFO_PTR_W;
  localparam TOKEN_W = TKD_RT_FLAG_LSB + TKD_RT_FLAG_W;
  localparam COUNT_W = 32;
  localparam REC_AW = LANE_W + SW;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_MERGE = 3'd3;
  localparam [2:0] ST_WRITE = 3'd4;
  localparam [TKD_DMA_HELD_W-1:0] ENTRY_LAST = TKD_DMA_SLOTS - 1;
  localparam [TKD_REC_BURST_COUNT_W-1:0] COUNT_MAX = {TKD_REC_BURST_COUNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] join_req;
  output reg [LANES-1:0] join_pop;
  input wire [LANES*TKD_DR_W-1:0] join_fields;
  input wire [LANES*TOKEN_W-1:0] join_token;
  input wire [LANES*COUNT_W-1:0] join_first_drop;
  input wire [LANES*COUNT_W-1:0] join_drops;
  input wire [LANES-1:0] join_truncated;
  input wire [LANES*PW-1:0] join_mark;
  input wire [LANES*COUNT_W-1:0] join_symbol;
  input wire [LANES*SW-1:0] store_tail;
  input wire [LANES*TKD_DMA_HELD_W-1:0] store_count;
  input wire [LANES-1:0] store_open;
  output reg [LANES-1:0] join_busy;
  output reg [LANES-1:0] join_held;
  output wire join_mismatch;
  output wire [LANES-1:0] commit_valid;
  output wire commit_merge;
  output wire [PW-1:0] commit_mark;
  output wire commit_truncated;
  output wire [TKD_BURST_W-1:0] commit_burst;
  output wire [TKD_BURST_W-1:0] commit_new_burst;
  output wire [TKD_EPOCH_W-1:0] commit_epoch;
  output wire rec_we;
  output wire [REC_AW-1:0] rec_waddr;
  output wire [TKD_REC_W-1:0] rec_wdata;
  output wire rec_re;
  output wire [REC_AW-1:0] rec_raddr;
  input wire [TKD_REC_W-1:0] rec_rdata;

  reg [2:0] join_state;
  reg [LANE_W-1:0] join_lane;
  reg [LANE_W-1:0] join_last;
  reg [SW-1:0] join_slot;
  reg join_merge;
  reg [PW-1:0] join_mark_q;
  reg [TKD_BURST_W-1:0] join_new_burst;
  reg [TKD_REC_W-1:0] join_rec;

  // round robin pick from the lane after the last one served
  reg pick_valid;
  reg [LANE_W-1:0] pick;
  reg [LANE_W-1:0] pick_index;
  integer step;

  // a lane whose record is being written now is picked again only when it
  // takes a new entry that leaves one free, using the tail after this write
  wire [LANES-1:0] join_ready;
  genvar ready_lane;
  generate
    for (ready_lane = 0; ready_lane < LANES; ready_lane = ready_lane + 1) begin : g_ready
      assign join_ready[ready_lane] = join_req[ready_lane] && (join_state == ST_IDLE ||
          (join_state == ST_WRITE && (join_lane != ready_lane ||
          (!join_merge && store_count[ready_lane*TKD_DMA_HELD_W+:TKD_DMA_HELD_W] < ENTRY_LAST))));
    end
  endgenerate

  always @(*) begin
    pick_valid = 1'b0;
    pick = {LANE_W{1'b0}};
    for (step = LANES; step >= 1; step = step - 1) begin
      pick_index = join_last + step[LANE_W-1:0];
      if (join_ready[pick_index]) begin
        pick_valid = 1'b1;
        pick = pick_index;
      end
    end
  end

  // selected lane
  wire [TKD_DR_W-1:0] sel_fields = join_fields[pick*TKD_DR_W+:TKD_DR_W];
  wire [TOKEN_W-1:0] sel_token = join_token[pick*TOKEN_W+:TOKEN_W];
  wire [COUNT_W-1:0] sel_first_drop = join_first_drop[pick*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] sel_drops = join_drops[pick*COUNT_W+:COUNT_W];
  wire sel_truncated = join_truncated[pick];
  wire [PW-1:0] sel_mark = join_mark[pick*PW+:PW];
  wire [COUNT_W-1:0] sel_symbol = join_symbol[pick*COUNT_W+:COUNT_W];
  wire sel_again = join_state == ST_WRITE && join_lane == pick;
  wire [SW-1:0] sel_tail = store_tail[pick*SW+:SW] + {{(SW - 1) {1'b0}}, sel_again};
  wire sel_open = store_open[pick] && !sel_again;
  wire start = pick_valid;

  assign join_mismatch = start && sel_fields[TKD_DR_TOKEN] && (
      sel_token[TKD_RT_BURST_LSB+:TKD_BURST_W] != sel_fields[TKD_DR_BURST_LSB+:TKD_BURST_W]
      || sel_fields[TKD_DR_LANE_LSB+:LANE_W] != pick);

  // record of one burst
  reg [TKD_REC_W-1:0] new_rec;

  always @(*) begin
    new_rec = {TKD_REC_W{1'b0}};
    new_rec[TKD_REC_TIMESTAMP_LSB+:TKD_TS_W] = sel_fields[TKD_DR_TIME_LSB+:TKD_TS_W];
    new_rec[TKD_REC_FIRST_SEQ_LSB+:TKD_SEQ_W] = sel_fields[TKD_DR_FIRST_SEQ_LSB+:TKD_SEQ_W];
    new_rec[TKD_REC_SAMPLE_COUNT_LSB+:COUNT_W] = sel_fields[TKD_DR_SAMPLES_LSB+:COUNT_W];
    new_rec[TKD_REC_FIRST_SYMBOL_LSB+:COUNT_W] = sel_symbol;
    new_rec[TKD_REC_SYMBOL_COUNT_LSB+:COUNT_W] = sel_token[TKD_RT_COUNT_LSB+:TKD_RT_COUNT_W];
    new_rec[TKD_REC_FIRST_DROP_LSB+:COUNT_W] = sel_first_drop;
    new_rec[TKD_REC_DROP_COUNT_LSB+:COUNT_W] = sel_drops;
    new_rec[TKD_REC_RATE_LSB+:COUNT_W] = sel_fields[TKD_DR_RATE_LSB+:COUNT_W];
    new_rec[TKD_REC_OFFSET_LSB+:COUNT_W] = sel_fields[TKD_DR_OFFSET_LSB+:COUNT_W];
    new_rec[TKD_REC_SNR_LSB+:TKD_RT_SNR_W] = sel_token[TKD_RT_SNR_LSB+:TKD_RT_SNR_W];
    new_rec[TKD_REC_BURST_LSB+:TKD_BURST_W] = sel_fields[TKD_DR_BURST_LSB+:TKD_BURST_W];
    new_rec[TKD_REC_BURST_COUNT_LSB+:TKD_REC_BURST_COUNT_W] = 1;
    new_rec[TKD_REC_SNR_LOW_LSB] = sel_token[TKD_RT_FLAG_LSB+TKD_RT_FLAG_SNR_LOW];
    new_rec[TKD_REC_RECLASS_LSB] = sel_token[TKD_RT_FLAG_LSB+TKD_RT_FLAG_RECLASS];
    new_rec[TKD_REC_SHORT_LSB] = sel_token[TKD_RT_FLAG_LSB+TKD_RT_FLAG_SHORT];
    new_rec[TKD_REC_EPOCH_LSB+:TKD_EPOCH_W] = sel_fields[TKD_DR_EPOCH_LSB+:TKD_EPOCH_W];
    new_rec[TKD_REC_CLASS_LSB+:TKD_CLS_W] = sel_fields[TKD_DR_CLS_LSB+:TKD_CLS_W];
    new_rec[TKD_REC_LANE_LSB+:TKD_LANE_W] = sel_fields[TKD_DR_LANE_LSB+:TKD_LANE_W];
    new_rec[TKD_REC_TRUNCATED_LSB] = sel_truncated;
    new_rec[TKD_REC_ERROR_LSB] = sel_fields[TKD_DR_ERROR];
    new_rec[TKD_REC_ACQUISITION_LSB] = sel_fields[TKD_DR_ACQ];
    new_rec[TKD_REC_REJECT_LSB] = sel_fields[TKD_DR_REJECT];
    new_rec[TKD_REC_DCODE_LSB+:TKD_DCODE_W] = sel_fields[TKD_DR_DCODE_LSB+:TKD_DCODE_W];
  end

  // merge into the open entry, one 32-bit add per field
  reg [TKD_REC_W-1:0] merged;
  wire [TKD_REC_BURST_COUNT_W-1:0] old_count = rec_rdata[TKD_REC_BURST_COUNT_LSB+:TKD_REC_BURST_COUNT_W];

  always @(*) begin
    merged = join_rec;
    merged[TKD_REC_TIMESTAMP_LSB+:TKD_TS_W] = rec_rdata[TKD_REC_TIMESTAMP_LSB+:TKD_TS_W];
    merged[TKD_REC_FIRST_SEQ_LSB+:TKD_SEQ_W] = rec_rdata[TKD_REC_FIRST_SEQ_LSB+:TKD_SEQ_W];
    merged[TKD_REC_FIRST_SYMBOL_LSB+:COUNT_W] = rec_rdata[TKD_REC_FIRST_SYMBOL_LSB+:COUNT_W];
    merged[TKD_REC_BURST_LSB+:TKD_BURST_W] = rec_rdata[TKD_REC_BURST_LSB+:TKD_BURST_W];
    merged[TKD_REC_SAMPLE_COUNT_LSB+:COUNT_W] = rec_rdata[TKD_REC_SAMPLE_COUNT_LSB+:COUNT_W] +
        join_rec[TKD_REC_SAMPLE_COUNT_LSB+:COUNT_W];
    merged[TKD_REC_SYMBOL_COUNT_LSB+:COUNT_W] = rec_rdata[TKD_REC_SYMBOL_COUNT_LSB+:COUNT_W] +
        join_rec[TKD_REC_SYMBOL_COUNT_LSB+:COUNT_W];
    merged[TKD_REC_DROP_COUNT_LSB+:COUNT_W] = rec_rdata[TKD_REC_DROP_COUNT_LSB+:COUNT_W] +
        join_rec[TKD_REC_DROP_COUNT_LSB+:COUNT_W];
    merged[TKD_REC_FIRST_DROP_LSB+:COUNT_W] = rec_rdata[TKD_REC_FIRST_DROP_LSB+:COUNT_W];
    if (!rec_rdata[TKD_REC_TRUNCATED_LSB]) begin
      merged[TKD_REC_FIRST_DROP_LSB+:COUNT_W] = rec_rdata[TKD_REC_FIRST_DROP_LSB+:COUNT_W] +
          join_rec[TKD_REC_FIRST_DROP_LSB+:COUNT_W];
    end
    merged[TKD_REC_BURST_COUNT_LSB+:TKD_REC_BURST_COUNT_W] = old_count == COUNT_MAX ? COUNT_MAX : old_count + 1'b1;
    merged[TKD_REC_SNR_LOW_LSB] = rec_rdata[TKD_REC_SNR_LOW_LSB] || join_rec[TKD_REC_SNR_LOW_LSB];
    merged[TKD_REC_RECLASS_LSB] = rec_rdata[TKD_REC_RECLASS_LSB] || join_rec[TKD_REC_RECLASS_LSB];
    merged[TKD_REC_SHORT_LSB] = rec_rdata[TKD_REC_SHORT_LSB] || join_rec[TKD_REC_SHORT_LSB];
    merged[TKD_REC_TRUNCATED_LSB] = rec_rdata[TKD_REC_TRUNCATED_LSB] || join_rec[TKD_REC_TRUNCATED_LSB];
    merged[TKD_REC_ERROR_LSB] = rec_rdata[TKD_REC_ERROR_LSB] || join_rec[TKD_REC_ERROR_LSB];
    merged[TKD_REC_ACQUISITION_LSB] = rec_rdata[TKD_REC_ACQUISITION_LSB] || join_rec[TKD_REC_ACQUISITION_LSB];
    merged[TKD_REC_REJECT_LSB] = rec_rdata[TKD_REC_REJECT_LSB] || join_rec[TKD_REC_REJECT_LSB];
    merged[TKD_REC_MERGED_LSB] = 1'b1;
  end

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_state <= ST_IDLE;
      join_lane  <= {LANE_W{1'b0}};
      join_last  <= {LANE_W{1'b0}};
      join_slot  <= {SW{1'b0}};
      join_merge <= 1'b0;
    end else begin
      case (join_state)
        ST_READ:  join_state <= ST_WAIT;
        ST_WAIT:  join_state <= ST_MERGE;
        ST_MERGE: join_state <= ST_WRITE;
        default: begin
          if (pick_valid) begin
            join_lane  <= pick;
            join_last  <= pick;
            join_merge <= sel_open;
            join_slot  <= sel_open ? sel_tail - 1'b1 : sel_tail;
            join_state <= sel_open ? ST_READ : ST_WRITE;
          end else begin
            join_state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      join_rec       <= new_rec;
      join_mark_q    <= sel_mark;
      join_new_burst <= sel_fields[TKD_DR_BURST_LSB+:TKD_BURST_W];
    end else if (join_state == ST_MERGE) begin
      join_rec <= merged;
    end
  end

  integer lane;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      join_pop[lane]  = start && pick == lane[LANE_W-1:0];
      join_held[lane] = join_state != ST_IDLE && join_lane == lane[LANE_W-1:0];
      join_busy[lane] = join_pop[lane] || join_held[lane];
    end
  end

  assign commit_valid = {{(LANES - 1) {1'b0}}, join_state == ST_WRITE} << join_lane;
  assign commit_merge = join_merge;
  assign commit_mark = join_mark_q;
  assign commit_truncated = join_rec[TKD_REC_TRUNCATED_LSB];
  assign commit_burst = join_rec[TKD_REC_BURST_LSB+:TKD_BURST_W];
  assign commit_new_burst = join_new_burst;
  assign commit_epoch = join_rec[TKD_REC_EPOCH_LSB+:TKD_EPOCH_W];
  assign rec_we = join_state == ST_WRITE;
  assign rec_waddr = {join_lane, join_slot};
  assign rec_wdata = join_rec;
  assign rec_re = join_state == ST_READ;
  assign rec_raddr = {join_lane, join_slot};

endmodule
