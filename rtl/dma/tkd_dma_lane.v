module tkd_dma_lane (
    clk,
    rst_n,
    lane_epoch,
    resp_epoch,
    lane_reset,
    ring_base,
    ring_log2_size,
    ring_enable,
    ring_tail,
    ring_start,
    fifo_wr_ptr,
    fifo_issue_ptr,
    pend_mark_valid,
    pend_mark,
    pend_truncated,
    pend_burst,
    pend_epoch,
    lane_stop,
    commit_valid,
    commit_merge,
    commit_mark,
    commit_truncated,
    commit_burst,
    commit_new_burst,
    commit_epoch,
    join_busy,
    join_held,
    store_tail,
    store_count,
    store_open,
    rec_read_done,
    fetch_req,
    fetch_beats,
    fetch_addr,
    fetch_grant,
    r_valid,
    r_data,
    r_resp,
    r_last,
    b_valid,
    b_resp,
    wr_req,
    wr_kind,
    wr_addr,
    wr_beats,
    wr_fifo_ptr,
    wr_rec_slot,
    wr_rec_part,
    wr_word,
    wr_grant,
    head,
    desc_pulse,
    record_pulse,
    error_pulse,
    error_epoch,
    idle
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_dma_defs.vh"
  parameter LANE = 0;
  localparam SW = TKD_DMA_SLOT_W;
  localparam NS = TKD_DMA_SLOTS;
  localparam PW = TKD_DMA_FIFO_PTR_W;
  localparam IW = TKD_DMA_INDEX_W;
  localparam LW = TKD_DMA_LEN_W;
  localparam KW = TKD_DMA_BEATS_W;
  localparam AW = TKD_AXI_ADDR_W;
  localparam PAGE_W = AW - 12;
  localparam OFF_W = TKD_DMA_PAGE_BEATS_W;
  localparam FETCH_W = 3;
  localparam MODE_DATA = 1'b0;
  localparam MODE_RECORD = 1'b1;
  localparam [KW-1:0] BURST_MAX = TKD_DMA_BURST_MAX;
  localparam [LW-1:0] REC_BEATS = TKD_DMA_REC_BEATS;
  localparam integer PAGE_BEATS = 1 << OFF_W;
  localparam integer DATA_TAIL = PAGE_BEATS - TKD_DMA_BURST_MAX;
  localparam [OFF_W-1:0] PAGE_TAIL = DATA_TAIL[OFF_W-1:0];
  localparam [LW-1:0] BURST_MAX_LEN = TKD_DMA_BURST_MAX;
  localparam [PW-1:0] BURST_MAX_PTR = TKD_DMA_BURST_MAX;

  input wire clk;
  input wire rst_n;
  input wire [TKD_EPOCH_W-1:0] lane_epoch;
  input wire [TKD_EPOCH_W-1:0] resp_epoch;
  input wire lane_reset;
  input wire [AW-1:0] ring_base;
  input wire [TKD_DMA_LOG2_W-1:0] ring_log2_size;
  input wire ring_enable;
  input wire [IW-1:0] ring_tail;
  input wire ring_start;
  input wire [PW-1:0] fifo_wr_ptr;
  output wire [PW-1:0] fifo_issue_ptr;
  input wire pend_mark_valid;
  input wire [PW-1:0] pend_mark;
  input wire pend_truncated;
  input wire [TKD_BURST_W-1:0] pend_burst;
  input wire [TKD_EPOCH_W-1:0] pend_epoch;
  output wire lane_stop;
  input wire commit_valid;
  input wire commit_merge;
  input wire [PW-1:0] commit_mark;
  input wire commit_truncated;
  input wire [TKD_BURST_W-1:0] commit_burst;
  input wire [TKD_BURST_W-1:0] commit_new_burst;
  input wire [TKD_EPOCH_W-1:0] commit_epoch;
  input wire join_busy;
  input wire join_held;
  output wire [SW-1:0] store_tail;
  output wire [TKD_DMA_HELD_W-1:0] store_count;
  output wire store_open;
  input wire rec_read_done;
  output wire fetch_req;
  output wire [FETCH_W-1:0] fetch_beats;
  output wire [AW-1:0] fetch_addr;
  input wire fetch_grant;
  input wire r_valid;
  input wire [TKD_AXI_DATA_W-1:0] r_data;
  input wire [TKD_AXI_RESP_W-1:0] r_resp;
  input wire r_last;
  input wire b_valid;
  input wire [TKD_AXI_RESP_W-1:0] b_resp;
  output wire wr_req;
  output wire [TKD_DMA_KIND_W-1:0] wr_kind;
  output wire [AW-1:0] wr_addr;
  output wire [KW-1:0] wr_beats;
  output wire [TKD_DMA_FIFO_AW-1:0] wr_fifo_ptr;
  output wire [SW-1:0] wr_rec_slot;
  output wire [TKD_DMA_PART_W-1:0] wr_rec_part;
  output wire [TKD_AXI_DATA_W-1:0] wr_word;
  input wire wr_grant;
  output wire [IW-1:0] head;
  output wire desc_pulse;
  output wire record_pulse;
  output wire error_pulse;
  output wire [TKD_EPOCH_W-1:0] error_epoch;
  output wire idle;

  reg [SW-1:0] use_ptr;

  // a full buffer waits for the end mark to know whether it is the last
  reg fill_pending;
  reg [SW-1:0] fill_slot;

  // writer
  reg w_mode;
  reg w_started;
  reg [1:0] w_rec_done;
  reg [PAGE_W-1:0] w_page;
  reg [OFF_W-1:0] w_off;
  reg [PW-1:0] issue_ptr;

  reg change_q;
  reg change_q2;

  // candidate registers
  reg cand_data;
  reg cand_rec;
  reg cand_comp;
  reg [TKD_DMA_KIND_W-1:0] cand_kind;
  reg [AW-1:0] cand_addr;
  reg [KW-1:0] cand_beats;
  reg [TKD_DMA_PART_W-1:0] cand_part;
  reg cand_rec_final;
  reg cand_mark_known;
  reg cand_fill;
  reg cand_last;
  reg [OFF_W:0] cand_off_next;
  reg [PW-1:0] cand_issue_next;

  reg [IW-1:0] size_mask;
  wire [SW-1:0] cur = use_ptr;
  wire grant_data = wr_grant && cand_kind == TKD_DMA_KIND_DATA;
  wire grant_rec = wr_grant && cand_kind == TKD_DMA_KIND_RECORD;
  wire stop;
  wire stop_gate = stop || lane_reset;

  // LOG2_SIZE only changes while the ring is disabled, so the decoded mask is registered
  // to keep the decode out of the fetch size and index paths
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_mask <= {IW{1'b0}};
    end else begin
      size_mask <= {IW{1'b1}} >> (IW - ring_log2_size);
    end
  end

  // descriptor fetch
  wire rd_pend;
  wire [SW-1:0] rd_start;
  wire [SW-1:0] rd_fill;
  wire [FETCH_W-1:0] rd_count;
  wire r_end;
  wire r_bad;
  wire stop_finish;
  wire [SW-1:0] comp_ptr;
  wire b_done;

  tkd_dma_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .ring_base  (ring_base),
      .size_mask  (size_mask),
      .ring_enable(ring_enable),
      .ring_tail  (ring_tail),
      .ring_start (ring_start),
      .stop_gate  (stop_gate),
      .stop_finish(stop_finish),
      .change_hold(change_q),
      .head_index (head),
      .comp_ptr   (comp_ptr),
      .b_done     (b_done),
      .fetch_req  (fetch_req),
      .fetch_beats(fetch_beats),
      .fetch_addr (fetch_addr),
      .fetch_grant(fetch_grant),
      .r_valid    (r_valid),
      .r_resp     (r_resp),
      .r_last     (r_last),
      .rd_pend    (rd_pend),
      .rd_start   (rd_start),
      .rd_fill    (rd_fill),
      .rd_count   (rd_count),
      .r_end      (r_end),
      .r_bad      (r_bad)
  );

  // record store entries
  wire [SW-1:0] entry_head;
  wire [TKD_DMA_HELD_W-1:0] entry_count;
  wire entry_open;
  wire entry_inflight;
  wire entry_final;
  wire store_change;
  wire [PW-1:0] entry_head_mark;
  wire entry_head_trunc;
  wire [TKD_BURST_W-1:0] entry_head_burst;
  wire [TKD_EPOCH_W-1:0] entry_head_epoch;
  wire [TKD_BURST_W-1:0] data_burst;
  wire [TKD_EPOCH_W-1:0] data_epoch;
  wire step_short;

  tkd_dma_store u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .lane_epoch      (lane_epoch),
      .stop            (stop),
      .commit_valid    (commit_valid),
      .commit_merge    (commit_merge),
      .commit_mark     (commit_mark),
      .commit_truncated(commit_truncated),
      .commit_burst    (commit_burst),
      .commit_new_burst(commit_new_burst),
      .commit_epoch    (commit_epoch),
      .join_busy       (join_busy),
      .join_held       (join_held),
      .pend_valid      (pend_mark_valid),
      .pend_burst      (pend_burst),
      .pend_epoch      (pend_epoch),
      .rec_read_done   (rec_read_done),
      .rec_issued      (grant_rec && cand_rec_final),
      .rec_dropped     (step_short),
      .store_head      (entry_head),
      .store_tail      (store_tail),
      .store_count     (entry_count),
      .store_open      (entry_open),
      .store_inflight  (entry_inflight),
      .store_final     (entry_final),
      .store_change    (store_change),
      .head_mark       (entry_head_mark),
      .head_truncated  (entry_head_trunc),
      .head_burst      (entry_head_burst),
      .head_epoch      (entry_head_epoch),
      .data_burst      (data_burst),
      .data_epoch      (data_epoch)
  );

  // held descriptors
  wire [NS-1:0] slot_valid;
  wire [NS-1:0] slot_closed;
  wire [NS-1:0] slot_record;
  wire [NS-1:0] slot_last;
  wire [NS-1:0] slot_error;
  wire [NS-1:0] slot_trunc;
  wire [NS-1:0] slot_comp;
  wire [NS-1:0] slot_idle;
  wire [NS*LW-1:0] slot_used_flat;
  wire [NS*TKD_BURST_W-1:0] slot_burst_flat;
  wire [NS*AW-1:0] slot_addr_flat;
  wire [AW-1:0] cur_addr;
  wire [LW-1:0] cur_len;
  wire [LW-1:0] cur_left;
  wire [LW-1:0] cur_used;

  // completions
  wire [SW-1:0] ci;
  wire c_comp;
  wire [AW-1:0] comp_addr;
  wire out_empty;
  wire [SW-1:0] out_slot;
  wire [TKD_EPOCH_W-1:0] out_epoch;
  wire b_data;
  wire b_error;

  tkd_dma_complete u_complete (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring_base     (ring_base),
      .size_mask     (size_mask),
      .ring_start    (ring_start),
      .stop_finish   (stop_finish),
      .wr_grant      (wr_grant),
      .wr_kind       (cand_kind),
      .write_slot    (cur),
      .b_valid       (b_valid),
      .b_resp        (b_resp),
      .slot_valid    (slot_valid),
      .slot_closed   (slot_closed),
      .slot_done     (slot_comp),
      .slot_idle     (slot_idle),
      .slot_record   (slot_record),
      .slot_last     (slot_last),
      .slot_error    (slot_error),
      .slot_truncated(slot_trunc),
      .slot_used     (slot_used_flat),
      .slot_burst    (slot_burst_flat),
      .slot_addr     (slot_addr_flat),
      .fill_pending  (fill_pending),
      .fill_slot     (fill_slot),
      .comp_issue_ptr(ci),
      .comp_ptr      (comp_ptr),
      .comp_ready    (c_comp),
      .comp_addr     (comp_addr),
      .comp_word     (wr_word),
      .out_empty     (out_empty),
      .out_slot      (out_slot),
      .b_done        (b_done),
      .b_data        (b_data),
      .b_error       (b_error),
      .head          (head),
      .desc_pulse    (desc_pulse),
      .record_pulse  (record_pulse)
  );

  wire grant_comp = wr_grant && cand_kind == TKD_DMA_KIND_DONE;
  wire err_event = b_error || r_bad;

  // A write error carries the epoch of the buffer it writes, a read error the lane's epoch in the
  // cycle of the response, registered with it so that no path runs from the epoch input to the
  // error outputs. A read answered while the lane stops was issued before the stop, so it takes
  // the epoch of the stop.
  wire [TKD_EPOCH_W-1:0] stop_epoch;
  wire [TKD_EPOCH_W-1:0] err_epoch = !r_bad ? out_epoch : stop ? stop_epoch : resp_epoch;

  // a record waits for the responses of the data writes before it, so that the record of a
  // burst whose data is answered with an error is still in the store when the lane stops
  reg [TKD_DMA_OUT_W-1:0] data_out;
  wire data_quiet = data_out == {TKD_DMA_OUT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_out <= {TKD_DMA_OUT_W{1'b0}};
    end else begin
      data_out <= data_out + {{(TKD_DMA_OUT_W - 1) {1'b0}}, grant_data} -
          {{(TKD_DMA_OUT_W - 1) {1'b0}}, b_data};
    end
  end

  // writer steps that need no bus
  wire cur_open = slot_valid[cur] && !slot_closed[cur];
  wire limit_valid = entry_count != 0 || pend_mark_valid || join_busy;
  wire [PW-1:0] limit_mark = entry_count != 0 ? entry_head_mark : join_held ? commit_mark : pend_mark;
  wire [PW-1:0] live_to_mark = limit_mark - issue_ptr;
  wire mark_final = entry_count != 0 ? entry_final : pend_mark_valid || join_busy;
  wire mark_truncated = entry_count != 0 ? entry_head_trunc :
      join_held ? commit_truncated : pend_truncated;
  wire end_reached = !stop_gate && w_mode == MODE_DATA && entry_final && live_to_mark == 0;
  wire rec_short = !stop_gate && w_mode == MODE_RECORD && entry_final && cur_open &&
      cur_len < REC_BEATS;
  wire buf_start = !stop_gate && w_mode == MODE_DATA && !w_started && cur_open;
  wire step_end = !wr_grant && end_reached;
  assign step_short = !wr_grant && !end_reached && rec_short;
  wire step_start = !wr_grant && !end_reached && !rec_short && buf_start;
  wire end_close = step_end && cur_open && cur_used != 0;

  wire fill_start = grant_data && cand_fill && !cand_mark_known;
  wire fill_resolve = fill_pending && !wr_grant && !stop_gate &&
      (mark_final || fifo_wr_ptr != issue_ptr);
  wire fill_is_last = mark_final && live_to_mark == 0;

  // stopping state
  wire stop_close;
  wire stop_leave;

  tkd_dma_stop u_stop (
      .clk         (clk),
      .rst_n       (rst_n),
      .lane_epoch  (lane_epoch),
      .lane_reset  (lane_reset),
      .err_event   (err_event),
      .err_epoch   (err_epoch),
      .lane_quiet  (out_empty && !rd_pend),
      .comp_waiting(slot_valid[ci] && slot_closed[ci]),
      .wr_grant    (wr_grant),
      .fetch_grant (fetch_grant),
      .stop        (stop),
      .stop_close  (stop_close),
      .stop_finish (stop_finish),
      .stop_leave  (stop_leave),
      .stop_epoch  (stop_epoch),
      .idle        (idle)
  );

  assign fifo_issue_ptr = issue_ptr;
  assign lane_stop = stop;
  assign store_count = entry_count;
  assign store_open = entry_open;
  // a change reaches the candidate through the completion address two cycles later
  assign wr_req = (cand_comp || (!stop_gate && (cand_data || (cand_rec && data_quiet)))) && !change_q && !change_q2;
  assign wr_kind = cand_kind;
  assign wr_addr = cand_addr;
  assign wr_beats = cand_beats;
  assign wr_fifo_ptr = issue_ptr[TKD_DMA_FIFO_AW-1:0];
  assign wr_rec_slot = entry_head;
  assign wr_rec_part = cand_part;
  assign error_pulse = err_event;
  assign error_epoch = err_epoch;

  // buffer in use
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_ptr <= {SW{1'b0}};
    end else if (stop_finish) begin
      use_ptr <= comp_ptr;
    end else if ((grant_data && cand_fill) || (grant_rec && cand_rec_final) || end_close || step_short) begin
      use_ptr <= use_ptr + 1'b1;
    end
  end

  tkd_dma_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .r_valid        (r_valid),
      .r_data         (r_data),
      .r_end          (r_end),
      .r_bad          (r_bad),
      .rd_start       (rd_start),
      .rd_fill        (rd_fill),
      .rd_count       (rd_count),
      .cur            (cur),
      .wr_grant       (wr_grant),
      .grant_comp     (grant_comp),
      .grant_data     (grant_data),
      .grant_rec      (grant_rec),
      .write_beats    (cand_beats),
      .data_fill      (cand_fill),
      .data_last      (cand_last),
      .data_truncated (mark_truncated),
      .data_burst     (data_burst),
      .data_epoch     (data_epoch),
      .rec_final      (cand_rec_final),
      .rec_truncated  (entry_head_trunc),
      .rec_burst      (entry_head_burst),
      .rec_epoch      (entry_head_epoch),
      .end_close      (end_close),
      .rec_short      (step_short),
      .fill_last      (fill_resolve && fill_is_last),
      .fill_slot      (fill_slot),
      .b_valid        (b_valid),
      .b_done         (b_done),
      .b_error        (b_error),
      .out_slot       (out_slot),
      .comp_slot      (ci),
      .stop_close     (stop_close),
      .stop_record    (w_mode == MODE_RECORD),
      .stop_finish    (stop_finish),
      .slot_valid     (slot_valid),
      .slot_closed    (slot_closed),
      .slot_record    (slot_record),
      .slot_last      (slot_last),
      .slot_error     (slot_error),
      .slot_trunc     (slot_trunc),
      .slot_comp      (slot_comp),
      .slot_idle      (slot_idle),
      .slot_used_flat (slot_used_flat),
      .slot_burst_flat(slot_burst_flat),
      .slot_addr_flat (slot_addr_flat),
      .out_epoch      (out_epoch),
      .cur_addr       (cur_addr),
      .cur_len        (cur_len),
      .cur_left       (cur_left),
      .cur_used       (cur_used)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pending <= 1'b0;
      fill_slot    <= {SW{1'b0}};
    end else if (stop_gate || grant_data || fill_resolve) begin
      fill_pending <= fill_start;
      fill_slot    <= cur;
    end
  end

  // writer position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_mode    <= MODE_DATA;
      w_started <= 1'b0;
      w_rec_done <= 2'd0;
      issue_ptr <= {PW{1'b0}};
    end else begin
      if (stop_finish || (grant_rec && cand_rec_final)) begin
        w_rec_done <= 2'd0;
      end else if (grant_rec) begin
        w_rec_done <= w_rec_done + cand_beats[1:0];
      end
      if (grant_data) begin
        issue_ptr <= cand_issue_next;
      end
      if (stop_finish) begin
        w_mode    <= MODE_DATA;
        w_started <= 1'b0;
      end else if (grant_data) begin
        if (cand_fill) begin
          w_started <= 1'b0;
          if (cand_last) begin
            w_mode <= MODE_RECORD;
          end
        end
      end else if ((grant_rec && cand_rec_final) || step_short) begin
        w_mode    <= MODE_DATA;
        w_started <= 1'b0;
      end else if (step_end) begin
        w_mode <= MODE_RECORD;
        if (end_close) begin
          w_started <= 1'b0;
        end
      end else if (step_start) begin
        w_started <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (step_start) begin
      w_page <= cur_addr[AW-1:12];
      w_off  <= cur_addr[4+:OFF_W];
    end else if (grant_data) begin
      w_off <= cand_off_next[OFF_W-1:0];
      if (cand_off_next[OFF_W]) begin
        w_page <= w_page + 1'b1;
      end
    end
  end

  // next burst of the lane. A data burst is cut by the space left in the buffer, the 4 KB
  // page and the end mark. The three limits are compared pairwise at once, and the FIFO
  // compare, the fill and last flags and the next positions are formed for every limit
  // and then selected, so that no compare waits for another.
  localparam LIMITS = 3;
  localparam LIMIT_LEFT = 0;
  localparam LIMIT_PAGE = 1;
  localparam LIMIT_MARK = 2;

  reg [LW-1:0] c_left;
  reg [PW-1:0] c_avail;
  reg [KW-1:0] c_limit[0:LIMITS-1];
  reg [LIMITS-1:0] c_pick;
  reg [LIMITS-1:0] c_fits;
  reg [LIMITS-1:0] c_fill_at;
  reg [LIMITS-1:0] c_last_at;
  reg [OFF_W:0] c_off_at[0:LIMITS-1];
  reg [PW-1:0] c_issue_at[0:LIMITS-1];
  reg [KW-1:0] c_target;
  reg [OFF_W:0] c_off_next;
  reg [PW-1:0] c_issue_next;
  reg c_data;
  reg c_rec;
  reg [OFF_W:0] c_rec_room;
  reg [1:0] c_rec_beats;
  integer limit;

  always @(*) begin
    c_avail = fifo_wr_ptr - issue_ptr;
    c_left = cur_left;
    c_limit[LIMIT_LEFT] = c_left < BURST_MAX_LEN ? c_left[KW-1:0] : BURST_MAX;
    c_limit[LIMIT_PAGE] = w_off > PAGE_TAIL ? 5'd0 - w_off[KW-1:0] : BURST_MAX;
    c_limit[LIMIT_MARK] = limit_valid && live_to_mark < BURST_MAX_PTR ? live_to_mark[KW-1:0] : BURST_MAX;
    c_pick[LIMIT_LEFT] = c_limit[LIMIT_LEFT] <= c_limit[LIMIT_PAGE]
        && c_limit[LIMIT_LEFT] <= c_limit[LIMIT_MARK];
    c_pick[LIMIT_PAGE] = c_limit[LIMIT_PAGE] < c_limit[LIMIT_LEFT]
        && c_limit[LIMIT_PAGE] <= c_limit[LIMIT_MARK];
    c_pick[LIMIT_MARK] = !c_pick[LIMIT_LEFT] && !c_pick[LIMIT_PAGE];

    c_target = {KW{1'b0}};
    c_off_next = {(OFF_W + 1) {1'b0}};
    c_issue_next = {PW{1'b0}};
    for (limit = 0; limit < LIMITS; limit = limit + 1) begin
      c_fits[limit] = c_limit[limit] != 0 && c_avail >= {2'b00, c_limit[limit]};
      c_fill_at[limit] = c_limit[limit] == c_left[KW-1:0];
      c_last_at[limit] = {2'b00, c_limit[limit]} == live_to_mark;
      c_off_at[limit] = {1'b0, w_off} + {{(OFF_W + 1 - KW) {1'b0}}, c_limit[limit]};
      c_issue_at[limit] = issue_ptr + {2'b00, c_limit[limit]};
      c_target = c_target | ({KW{c_pick[limit]}} & c_limit[limit]);
      c_off_next = c_off_next | ({(OFF_W + 1) {c_pick[limit]}} & c_off_at[limit]);
      c_issue_next = c_issue_next | ({PW{c_pick[limit]}} & c_issue_at[limit]);
    end

    c_data = w_mode == MODE_DATA && cur_open && w_started && !entry_inflight && |(c_pick & c_fits);
    c_rec = w_mode == MODE_RECORD && entry_final && cur_open && cur_len >= REC_BEATS;
    c_rec_room = {1'b1, {OFF_W{1'b0}}} - {1'b0, cur_addr[4+:OFF_W]};
    c_rec_beats = 2'd3 - w_rec_done;
    if (w_rec_done == 2'd0 && c_rec_room < {{(OFF_W - 1) {1'b0}}, 2'd3}) begin
      c_rec_beats = c_rec_room[1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_data <= 1'b0;
      cand_rec  <= 1'b0;
      cand_comp <= 1'b0;
      cand_kind <= TKD_DMA_KIND_DATA;
      change_q  <= 1'b0;
      change_q2 <= 1'b0;
    end else begin
      change_q2 <= change_q;
      cand_comp <= c_comp;
      cand_rec <= !c_comp && c_rec;
      cand_data <= !c_comp && !c_rec && c_data;
      cand_kind <= c_comp ? TKD_DMA_KIND_DONE : c_rec ? TKD_DMA_KIND_RECORD : TKD_DMA_KIND_DATA;
      change_q <= wr_grant || fetch_grant || fill_resolve || store_change || step_end || step_short || step_start ||
          stop_close || stop_finish || stop_leave || ring_start || r_end;
    end
  end

  always @(posedge clk) begin
    cand_beats <= c_comp ? 5'd1 : c_rec ? {3'b000, c_rec_beats} : c_target;
    cand_part <= {c_rec_beats + w_rec_done == 2'd3, w_rec_done};
    cand_rec_final <= c_rec_beats + w_rec_done == 2'd3;
    if (c_comp) begin
      cand_addr <= comp_addr;
    end else if (c_rec && w_rec_done != 2'd0) begin
      cand_addr <= {cur_addr[AW-1:12] + 1'b1, 12'h000};
    end else if (c_rec) begin
      cand_addr <= cur_addr;
    end else begin
      cand_addr <= {w_page, w_off, 4'b0000};
    end
    cand_fill <= |(c_pick & c_fill_at) && c_left <= BURST_MAX_LEN;
    cand_last <= mark_final && |(c_pick & c_last_at);
    cand_mark_known <= mark_final;
    cand_off_next <= c_off_next;
    cand_issue_next <= c_issue_next;
  end

  wire lane_unused = ^{ring_base[3:0]};

endmodule
