module tkd_dma_lane (
    clk,
    rst_n,
    lane_epoch,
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
    lane_stop,
    commit_valid,
    commit_merge,
    commit_mark,
    commit_truncated,
    commit_burst,
    commit_new_burst,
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
  localparam DW = TKD_AXI_DATA_W;
  localparam PAGE_W = AW - 12;
  localparam OFF_W = TKD_DMA_PAGE_BEATS_W;
  localparam FETCH_W = 3;
  localparam QUEUE_W = TKD_DMA_KIND_W + SW;
  localparam MODE_DATA = 1'b0;
  localparam MODE_RECORD = 1'b1;
  localparam [KW-1:0] BURST_MAX = TKD_DMA_BURST_MAX;
  localparam [FETCH_W-1:0] FETCH_MAX = TKD_DMA_SLOTS;
  localparam [LW-1:0] REC_BEATS = TKD_DMA_REC_BEATS;
  localparam integer PAGE_BEATS = 1 << OFF_W;
  localparam integer DATA_TAIL = PAGE_BEATS - TKD_DMA_BURST_MAX;
  localparam integer FETCH_TAIL = PAGE_BEATS - TKD_DMA_SLOTS;
  localparam [OFF_W-1:0] PAGE_TAIL = DATA_TAIL[OFF_W-1:0];
  localparam [OFF_W-1:0] PAGE_FETCH_TAIL = FETCH_TAIL[OFF_W-1:0];
  localparam [IW-1:0] FETCH_MAX_INDEX = TKD_DMA_SLOTS;
  localparam [LW-1:0] BURST_MAX_LEN = TKD_DMA_BURST_MAX;
  localparam [PW-1:0] BURST_MAX_PTR = TKD_DMA_BURST_MAX;

  input wire clk;
  input wire rst_n;
  input wire [TKD_EPOCH_W-1:0] lane_epoch;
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
  output wire lane_stop;
  input wire commit_valid;
  input wire commit_merge;
  input wire [PW-1:0] commit_mark;
  input wire commit_truncated;
  input wire [TKD_BURST_W-1:0] commit_burst;
  input wire [TKD_BURST_W-1:0] commit_new_burst;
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
  output wire idle;

  // base + 16 x index, the upper part only takes the carry
  function [AW-1:0] ring_addr;
    input [AW-1:4] base;
    input [IW-1:0] index;
    reg [IW:0] low;
    begin
      low = {1'b0, base[4+:IW]} + {1'b0, index};
      ring_addr = {low[IW] ? base[AW-1:IW+4] + 1'b1 : base[AW-1:IW+4], low[IW-1:0], 4'b0000};
    end
  endfunction

  function [FETCH_W-1:0] min_beats;
    input [FETCH_W-1:0] a;
    input [FETCH_W-1:0] b;
    begin
      min_beats = a < b ? a : b;
    end
  endfunction

  function [KW-1:0] min_burst;
    input [KW-1:0] a;
    input [KW-1:0] b;
    begin
      min_burst = a < b ? a : b;
    end
  endfunction

  // held descriptors
  reg [AW-1:0] slot_addr[0:NS-1];
  reg [LW-1:0] slot_len[0:NS-1];
  reg [LW-1:0] slot_used[0:NS-1];
  reg [LW-1:0] slot_left[0:NS-1];
  reg [TKD_BURST_W-1:0] slot_burst[0:NS-1];
  reg [TKD_DMA_OUT_W-1:0] slot_pend[0:NS-1];
  reg [NS-1:0] slot_valid;
  reg [NS-1:0] slot_closed;
  reg [NS-1:0] slot_record;
  reg [NS-1:0] slot_last;
  reg [NS-1:0] slot_error;
  reg [NS-1:0] slot_trunc;
  reg [NS-1:0] slot_comp;

  reg [SW-1:0] alloc_ptr;
  reg [SW-1:0] use_ptr;
  reg [SW-1:0] comp_issue_ptr;
  reg [SW-1:0] comp_ptr;
  reg [TKD_DMA_HELD_W-1:0] held;

  // ring indices
  reg [IW-1:0] fetch_index;
  reg [IW-1:0] issue_index;
  reg [IW-1:0] head_index;
  reg [TKD_CPL_SEQ_W-1:0] issue_seq;
  reg [AW-1:0] fetch_addr_q;
  reg [AW-1:0] comp_addr_q;

  // descriptor read
  reg rd_pend;
  reg [SW-1:0] rd_start;
  reg [SW-1:0] rd_fill;
  reg [FETCH_W-1:0] rd_count;
  reg rd_err;
  reg fetch_req_q;

  // record store entries
  reg [PW-1:0] entry_mark[0:NS-1];
  reg [TKD_BURST_W-1:0] entry_burst[0:NS-1];
  reg [NS-1:0] entry_trunc;
  reg [SW-1:0] entry_head;
  reg [TKD_DMA_HELD_W-1:0] entry_count;
  reg entry_open;
  reg entry_inflight;
  reg [TKD_BURST_W-1:0] next_burst;
  reg [TKD_EPOCH_W-1:0] seen_epoch;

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

  // stop
  reg stop;
  reg stop_reset;
  reg stop_closed;
  reg stop_done;
  reg [TKD_EPOCH_W-1:0] stop_epoch;
  reg idle_q;
  reg change_q;
  reg change_q2;

  wire [IW-1:0] size_mask = {IW{1'b1}} >> (IW - ring_log2_size);
  wire [SW-1:0] cur = use_ptr;
  wire [SW-1:0] ci = comp_issue_ptr;
  wire [SW-1:0] entry_tail = entry_head + entry_count[SW-1:0];
  wire entry_final = entry_count != 0 && !(entry_open && entry_count == 1) && !entry_inflight;
  wire [PW-1:0] entry_head_mark = entry_mark[entry_head];
  wire [TKD_BURST_W-1:0] data_burst = entry_count != 0 ? entry_burst[entry_head] : next_burst;

  // responses
  wire out_empty;
  wire out_full;
  wire [3:0] out_count;
  wire [QUEUE_W-1:0] out_head;
  wire [TKD_DMA_KIND_W-1:0] out_kind = out_head[SW+:TKD_DMA_KIND_W];
  wire [SW-1:0] out_slot = out_head[SW-1:0];
  wire b_error = b_valid && b_resp[1];
  wire b_done = b_valid && out_kind == TKD_DMA_KIND_DONE;
  wire r_error_now = r_valid && r_resp[1];
  wire r_end = r_valid && r_last;
  wire r_bad = r_end && (rd_err || r_error_now);
  wire err_event = b_error || r_bad;

  // fetch size
  reg [IW-1:0] f_avail;
  reg [IW-1:0] f_to_end;
  reg [OFF_W-1:0] f_page_pos;
  reg [FETCH_W-1:0] f_beats;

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
  reg [TKD_AXI_DATA_W-1:0] cand_word;

  wire grant_data = wr_grant && cand_kind == TKD_DMA_KIND_DATA;
  wire grant_rec = wr_grant && cand_kind == TKD_DMA_KIND_RECORD;
  wire grant_comp = wr_grant && cand_kind == TKD_DMA_KIND_DONE;
  wire stop_gate = stop || lane_reset;

  // writer steps that need no bus
  wire cur_open = slot_valid[cur] && !slot_closed[cur];
  wire limit_valid = entry_count != 0 || pend_mark_valid || join_busy;
  wire [PW-1:0] limit_mark = entry_count != 0 ? entry_head_mark : join_held ? commit_mark : pend_mark;
  wire [PW-1:0] live_to_mark = limit_mark - issue_ptr;
  wire mark_final = entry_count != 0 ? entry_final : pend_mark_valid || join_busy;
  wire mark_truncated = entry_count != 0 ? entry_trunc[entry_head] :
      join_held ? commit_truncated : pend_truncated;
  wire end_reached = !stop_gate && w_mode == MODE_DATA && entry_final && live_to_mark == 0;
  wire rec_short = !stop_gate && w_mode == MODE_RECORD && entry_final && cur_open &&
      slot_len[cur] < REC_BEATS;
  wire buf_start = !stop_gate && w_mode == MODE_DATA && !w_started && cur_open;
  wire step_end = !wr_grant && end_reached;
  wire step_short = !wr_grant && !end_reached && rec_short;
  wire step_start = !wr_grant && !end_reached && !rec_short && buf_start;
  wire end_close = step_end && cur_open && slot_used[cur] != 0;

  wire fill_start = grant_data && cand_fill && !cand_mark_known;
  wire fill_resolve = fill_pending && !wr_grant && !stop_gate &&
      (mark_final || fifo_wr_ptr != issue_ptr);
  wire fill_is_last = mark_final && live_to_mark == 0;

  // stop sequence
  wire lane_quiet = out_empty && !rd_pend;
  wire comp_waiting = slot_valid[ci] && slot_closed[ci];
  wire stop_close = stop && !stop_closed && lane_quiet && !comp_waiting && !wr_grant;
  wire stop_finish = stop && stop_closed && !stop_done && lane_quiet && !comp_waiting && !wr_grant;
  wire stop_leave = stop && stop_done && !lane_reset && (stop_reset || lane_epoch != stop_epoch);

  // store events
  wire entry_free = (rec_read_done && !stop) || (step_short);
  wire store_commit = commit_valid && !stop;
  wire early_close = entry_open && !join_busy && entry_count < NS;
  wire store_change = store_commit || entry_free || early_close || rec_read_done;

  // fetch
  wire [FETCH_W-1:0] fetch_room = FETCH_MAX - held;

  assign fifo_issue_ptr = issue_ptr;
  assign lane_stop = stop;
  assign store_tail = entry_tail;
  assign store_count = entry_count;
  assign store_open = entry_open;
  // the count uses RING_TAIL of the grant cycle
  assign fetch_req = fetch_req_q && !rd_pend && !change_q && !stop_gate && f_avail != 0;
  assign fetch_beats = f_beats;
  assign fetch_addr = fetch_addr_q;
  // a change reaches the candidate through the completion address two cycles later
  assign wr_req = (cand_comp || (!stop_gate && (cand_data || cand_rec))) && !change_q && !change_q2;
  assign wr_kind = cand_kind;
  assign wr_addr = cand_addr;
  assign wr_beats = cand_beats;
  assign wr_fifo_ptr = issue_ptr[TKD_DMA_FIFO_AW-1:0];
  assign wr_rec_slot = entry_head;
  assign wr_rec_part = cand_part;
  assign wr_word = cand_word;
  assign head = head_index;
  assign desc_pulse = b_done && !slot_record[out_slot];
  assign record_pulse = b_done && slot_record[out_slot];
  assign error_pulse = err_event;
  assign idle = idle_q;

  // outstanding transactions in issue order
  tkd_fifo #(
      .WIDTH     (QUEUE_W),
      .DEPTH_LOG2(3)
  ) u_outstanding (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .push     (wr_grant),
      .push_data({cand_kind, cand_kind == TKD_DMA_KIND_DONE ? ci : cur}),
      .pop      (b_valid),
      .pop_data (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  // fetch request

  always @(*) begin
    f_avail = (ring_tail - fetch_index) & size_mask;
    f_to_end = size_mask - fetch_index;
    f_page_pos = ring_base[4+:OFF_W] + fetch_index[OFF_W-1:0];
    f_beats = fetch_room;
    if (f_to_end < FETCH_MAX_INDEX - 1'b1) begin
      f_beats = min_beats(f_beats, f_to_end[FETCH_W-1:0] + 1'b1);
    end
    if (f_avail < FETCH_MAX_INDEX) begin
      f_beats = min_beats(f_beats, f_avail[FETCH_W-1:0]);
    end
    if (f_page_pos > PAGE_FETCH_TAIL) begin
      f_beats = min_beats(f_beats, 3'd0 - f_page_pos[FETCH_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req_q <= 1'b0;
    end else begin
      fetch_req_q <= ring_enable && !stop_gate && !rd_pend && held <= 2 && f_avail != 0;
    end
  end

  always @(posedge clk) begin
    fetch_addr_q <= ring_addr(ring_base[AW-1:4], fetch_index);
    comp_addr_q  <= ring_addr(ring_base[AW-1:4], issue_index);
  end

  // ring indices
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index <= {IW{1'b0}};
      issue_index <= {IW{1'b0}};
      head_index  <= {IW{1'b0}};
      issue_seq   <= {TKD_CPL_SEQ_W{1'b0}};
    end else if (ring_start) begin
      fetch_index <= {IW{1'b0}};
      issue_index <= {IW{1'b0}};
      head_index  <= {IW{1'b0}};
      issue_seq   <= {TKD_CPL_SEQ_W{1'b0}};
    end else begin
      if (stop_finish) begin
        fetch_index <= head_index;
      end else if (fetch_grant) begin
        fetch_index <= (fetch_index + {{(IW - FETCH_W) {1'b0}}, f_beats}) & size_mask;
      end else if (r_bad) begin
        fetch_index <= (fetch_index - {{(IW - FETCH_W) {1'b0}}, rd_count}) & size_mask;
      end
      if (grant_comp) begin
        issue_index <= (issue_index + 1'b1) & size_mask;
        issue_seq   <= issue_seq + 1'b1;
      end
      if (b_done) begin
        head_index <= (head_index + 1'b1) & size_mask;
      end
    end
  end

  // descriptor read state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend  <= 1'b0;
      rd_start <= {SW{1'b0}};
      rd_fill  <= {SW{1'b0}};
      rd_count <= {FETCH_W{1'b0}};
      rd_err   <= 1'b0;
    end else if (fetch_grant) begin
      rd_pend  <= 1'b1;
      rd_start <= alloc_ptr;
      rd_fill  <= alloc_ptr;
      rd_count <= f_beats;
      rd_err   <= 1'b0;
    end else if (r_valid) begin
      rd_fill <= rd_fill + 1'b1;
      if (r_error_now) begin
        rd_err <= 1'b1;
      end
      if (r_last) begin
        rd_pend <= 1'b0;
      end
    end
  end

  // slot pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr      <= {SW{1'b0}};
      use_ptr        <= {SW{1'b0}};
      comp_issue_ptr <= {SW{1'b0}};
      comp_ptr       <= {SW{1'b0}};
      held           <= {TKD_DMA_HELD_W{1'b0}};
    end else if (stop_finish) begin
      alloc_ptr      <= comp_ptr;
      use_ptr        <= comp_ptr;
      comp_issue_ptr <= comp_ptr;
      held           <= {TKD_DMA_HELD_W{1'b0}};
    end else begin
      if (fetch_grant) begin
        alloc_ptr <= alloc_ptr + f_beats[SW-1:0];
      end else if (r_bad) begin
        alloc_ptr <= alloc_ptr - rd_count[SW-1:0];
      end
      if (fetch_grant) begin
        held <= held + f_beats - {2'b00, b_done};
      end else if (r_bad) begin
        held <= held - rd_count - {2'b00, b_done};
      end else if (b_done) begin
        held <= held - 1'b1;
      end
      if ((grant_data && cand_fill) || (grant_rec && cand_rec_final) || end_close || step_short) begin
        use_ptr <= use_ptr + 1'b1;
      end
      if (grant_comp) begin
        comp_issue_ptr <= comp_issue_ptr + 1'b1;
      end
      if (b_done) begin
        comp_ptr <= comp_ptr + 1'b1;
      end
    end
  end

  // slot contents
  integer i;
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
          if (cur == i[SW-1:0]) begin
            if (grant_data) begin
              slot_used[i] <= slot_used[i] + {{(LW - KW) {1'b0}}, cand_beats};
              slot_left[i] <= slot_left[i] - {{(LW - KW) {1'b0}}, cand_beats};
              if (cand_fill) begin
                slot_closed[i] <= 1'b1;
                slot_last[i]   <= cand_last;
                slot_trunc[i]  <= cand_last && mark_truncated;
                slot_burst[i]  <= data_burst;
              end
            end
            if (grant_rec) begin
              slot_record[i] <= 1'b1;
              slot_used[i]   <= slot_used[i] + {{(LW - KW) {1'b0}}, cand_beats};
              slot_left[i]   <= slot_left[i] - {{(LW - KW) {1'b0}}, cand_beats};
              slot_trunc[i]  <= entry_trunc[entry_head];
              slot_burst[i]  <= entry_burst[entry_head];
              if (cand_rec_final) begin
                slot_closed[i] <= 1'b1;
              end
            end
            if (end_close) begin
              slot_closed[i] <= 1'b1;
              slot_last[i]   <= 1'b1;
              slot_trunc[i]  <= entry_trunc[entry_head];
              slot_burst[i]  <= entry_burst[entry_head];
            end
            if (step_short) begin
              slot_closed[i] <= 1'b1;
              slot_record[i] <= 1'b1;
              slot_error[i]  <= 1'b1;
              slot_burst[i]  <= entry_burst[entry_head];
            end
          end
          if (fill_resolve && fill_is_last && fill_slot == i[SW-1:0]) begin
            slot_last[i]  <= 1'b1;
            slot_trunc[i] <= mark_truncated;
            slot_burst[i] <= data_burst;
          end
          if (ci == i[SW-1:0]) begin
            if (grant_comp) begin
              slot_comp[i] <= 1'b1;
            end
            if (stop_close && slot_valid[i] && slot_used[i] != 0) begin
              slot_closed[i] <= 1'b1;
              slot_error[i]  <= 1'b1;
              slot_last[i]   <= 1'b0;
              slot_trunc[i]  <= 1'b0;
              slot_burst[i]  <= data_burst;
              if (w_mode == MODE_RECORD && ci == cur) begin
                slot_record[i] <= 1'b1;
              end
            end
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

  // record store entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_head     <= {SW{1'b0}};
      entry_count    <= {TKD_DMA_HELD_W{1'b0}};
      entry_open     <= 1'b0;
      entry_inflight <= 1'b0;
      entry_trunc    <= {NS{1'b0}};
      next_burst     <= {TKD_BURST_W{1'b0}};
      seen_epoch     <= {TKD_EPOCH_W{1'b0}};
    end else begin
      seen_epoch <= lane_epoch;
      if (grant_rec && cand_rec_final) begin
        entry_inflight <= 1'b1;
      end else if (rec_read_done) begin
        entry_inflight <= 1'b0;
      end
      if (stop) begin
        entry_count <= {TKD_DMA_HELD_W{1'b0}};
        entry_open  <= 1'b0;
      end else begin
        if (entry_free) begin
          entry_head <= entry_head + 1'b1;
        end
        entry_count <= entry_count + {2'b00, store_commit && !commit_merge} - {2'b00, entry_free};
        if (store_commit && !commit_merge) begin
          entry_open <= entry_count + {2'b00, !entry_free} == NS;
        end else if (early_close) begin
          entry_open <= 1'b0;
        end
      end
      if (store_commit) begin
        if (commit_merge) begin
          entry_trunc[entry_tail-1'b1] <= entry_trunc[entry_tail-1'b1] || commit_truncated;
        end else begin
          entry_trunc[entry_tail] <= commit_truncated;
        end
      end
      if (lane_epoch != seen_epoch) begin
        next_burst <= {TKD_BURST_W{1'b0}};
      end else if (store_commit) begin
        next_burst <= commit_new_burst + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (store_commit) begin
      if (commit_merge) begin
        entry_mark[entry_tail-1'b1] <= commit_mark;
      end else begin
        entry_mark[entry_tail]  <= commit_mark;
        entry_burst[entry_tail] <= commit_burst;
      end
    end
  end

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
      w_page <= slot_addr[cur][AW-1:12];
      w_off  <= slot_addr[cur][4+:OFF_W];
    end else if (grant_data) begin
      w_off <= cand_off_next[OFF_W-1:0];
      if (cand_off_next[OFF_W]) begin
        w_page <= w_page + 1'b1;
      end
    end
  end

  // next burst of the lane. The space left in each buffer is kept as its own
  // count, so no 20-bit subtract sits in front of the size chain.
  reg [ LW-1:0] c_left;
  reg [ KW-1:0] c_target;
  reg [ PW-1:0] c_avail;
  reg           c_data;
  reg           c_rec;
  reg           c_comp;
  reg [OFF_W:0] c_rec_room;
  reg [    1:0] c_rec_beats;

  always @(*) begin
    c_avail  = fifo_wr_ptr - issue_ptr;
    c_left   = slot_left[cur];
    c_target = BURST_MAX;
    if (c_left < BURST_MAX_LEN) begin
      c_target = c_left[KW-1:0];
    end
    if (w_off > PAGE_TAIL) begin
      c_target = min_burst(c_target, 5'd0 - w_off[KW-1:0]);
    end
    if (limit_valid && live_to_mark < BURST_MAX_PTR) begin
      c_target = min_burst(c_target, live_to_mark[KW-1:0]);
    end
    c_data = w_mode == MODE_DATA && cur_open && w_started && !entry_inflight && c_target != 0 &&
        c_avail >= {2'b00, c_target};
    c_rec = w_mode == MODE_RECORD && entry_final && cur_open && slot_len[cur] >= REC_BEATS;
    c_rec_room = {1'b1, {OFF_W{1'b0}}} - {1'b0, slot_addr[cur][4+:OFF_W]};
    c_rec_beats = 2'd3 - w_rec_done;
    if (w_rec_done == 2'd0 && c_rec_room < {{(OFF_W - 1) {1'b0}}, 2'd3}) begin
      c_rec_beats = c_rec_room[1:0];
    end
    c_comp = slot_valid[ci] && slot_closed[ci] && !slot_comp[ci] && slot_pend[ci] == 0 &&
        !(fill_pending && fill_slot == ci);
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
      cand_addr <= comp_addr_q;
    end else if (c_rec && w_rec_done != 2'd0) begin
      cand_addr <= {slot_addr[cur][AW-1:12] + 1'b1, 12'h000};
    end else if (c_rec) begin
      cand_addr <= slot_addr[cur];
    end else begin
      cand_addr <= {w_page, w_off, 4'b0000};
    end
    cand_fill <= c_target == c_left[KW-1:0] && c_left <= BURST_MAX_LEN;
    cand_last <= mark_final && {2'b00, c_target} == live_to_mark;
    cand_mark_known <= mark_final;
    cand_off_next <= {1'b0, w_off} + {{(OFF_W + 1 - KW) {1'b0}}, c_target};
    cand_issue_next <= issue_ptr + {2'b00, c_target};
    cand_word <= {
      issue_seq,
      8'h00,
      slot_used[ci],
      4'h0,
      slot_burst[ci],
      3'b000,
      slot_trunc[ci],
      slot_error[ci],
      slot_last[ci],
      slot_record[ci],
      1'b1,
      slot_addr[ci]
    };
  end

  // stop and leave
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop        <= 1'b0;
      stop_reset  <= 1'b0;
      stop_closed <= 1'b0;
      stop_done   <= 1'b0;
      stop_epoch  <= {TKD_EPOCH_W{1'b0}};
      idle_q      <= 1'b0;
    end else begin
      if (!stop && (err_event || lane_reset)) begin
        stop       <= 1'b1;
        stop_reset <= lane_reset;
        stop_epoch <= lane_epoch;
      end else if (stop_leave) begin
        stop        <= 1'b0;
        stop_reset  <= 1'b0;
        stop_closed <= 1'b0;
        stop_done   <= 1'b0;
      end else if (stop) begin
        if (lane_reset) begin
          stop_reset <= 1'b1;
        end
        if (stop_close) begin
          stop_closed <= 1'b1;
        end
        if (stop_finish) begin
          stop_done <= 1'b1;
        end
      end
      idle_q <= stop ? stop_done && !stop_leave : !lane_reset && lane_quiet && !wr_grant &&
          !fetch_grant;
    end
  end

  wire lane_unused = ^{
    out_full, out_count, ring_base[3:0], r_data[DW-1:TKD_DESC_LEN_LSB+TKD_DESC_LEN_W], r_data[TKD_DESC_LEN_LSB+3:AW], r_resp[0], b_resp[0]
  };

endmodule
