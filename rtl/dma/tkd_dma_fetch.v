module tkd_dma_fetch (
    clk,
    rst_n,
    ring_base,
    size_mask,
    ring_enable,
    ring_tail,
    ring_start,
    stop_gate,
    stop_finish,
    change_hold,
    head_index,
    comp_ptr,
    b_done,
    fetch_req,
    fetch_beats,
    fetch_addr,
    fetch_grant,
    r_valid,
    r_resp,
    r_last,
    rd_pend,
    rd_start,
    rd_fill,
    rd_count,
    r_end,
    r_bad
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_dma_defs.vh"
  localparam SW = TKD_DMA_SLOT_W;
  localparam IW = TKD_DMA_INDEX_W;
  localparam AW = TKD_AXI_ADDR_W;
  localparam OFF_W = TKD_DMA_PAGE_BEATS_W;
  localparam FETCH_W = 3;
  localparam [FETCH_W-1:0] FETCH_MAX = TKD_DMA_SLOTS;
  localparam integer PAGE_BEATS = 1 << OFF_W;
  localparam integer FETCH_TAIL = PAGE_BEATS - TKD_DMA_SLOTS;
  localparam [OFF_W-1:0] PAGE_FETCH_TAIL = FETCH_TAIL[OFF_W-1:0];
  localparam [IW-1:0] FETCH_MAX_INDEX = TKD_DMA_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire [AW-1:0] ring_base;
  input wire [IW-1:0] size_mask;
  input wire ring_enable;
  input wire [IW-1:0] ring_tail;
  input wire ring_start;
  input wire stop_gate;
  input wire stop_finish;
  input wire change_hold;
  input wire [IW-1:0] head_index;
  input wire [SW-1:0] comp_ptr;
  input wire b_done;
  output wire fetch_req;
  output wire [FETCH_W-1:0] fetch_beats;
  output wire [AW-1:0] fetch_addr;
  input wire fetch_grant;
  input wire r_valid;
  input wire [TKD_AXI_RESP_W-1:0] r_resp;
  input wire r_last;
  output reg rd_pend;
  output reg [SW-1:0] rd_start;
  output reg [SW-1:0] rd_fill;
  output reg [FETCH_W-1:0] rd_count;
  output wire r_end;
  output wire r_bad;

  function [FETCH_W-1:0] min_beats;
    input [FETCH_W-1:0] a;
    input [FETCH_W-1:0] b;
    begin
      min_beats = a < b ? a : b;
    end
  endfunction

  reg [IW-1:0] fetch_index;
  reg [AW-1:0] fetch_addr_q;
  reg fetch_req_q;
  reg rd_err;
  reg [SW-1:0] alloc_ptr;
  reg [TKD_DMA_HELD_W-1:0] held;

  // TAIL and the page position of the base are registered, to keep the port delay out of
  // the fetch size. The base only changes while the ring is disabled.
  reg [IW-1:0] tail_q;
  reg [OFF_W-1:0] base_page_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q      <= {IW{1'b0}};
      base_page_q <= {OFF_W{1'b0}};
    end else begin
      tail_q      <= ring_tail;
      base_page_q <= ring_base[4+:OFF_W];
    end
  end

  wire r_error_now = r_valid && r_resp[1];
  wire [FETCH_W-1:0] fetch_room = FETCH_MAX - held;

  assign r_end = r_valid && r_last;
  assign r_bad = r_end && (rd_err || r_error_now);

  // fetch size
  reg [IW-1:0] f_avail;
  reg [IW-1:0] f_to_end;
  reg [OFF_W-1:0] f_page_pos;
  reg [FETCH_W-1:0] f_beats;

  always @(*) begin
    f_avail = (tail_q - fetch_index) & size_mask;
    f_to_end = size_mask - fetch_index;
    f_page_pos = base_page_q + fetch_index[OFF_W-1:0];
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

  // the count uses RING_TAIL of the cycle before the grant
  assign fetch_req   = fetch_req_q && !rd_pend && !change_hold && !stop_gate && f_avail != 0;
  assign fetch_beats = f_beats;
  assign fetch_addr  = fetch_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_req_q <= 1'b0;
    end else begin
      fetch_req_q <= ring_enable && !stop_gate && !rd_pend && held <= 2 && f_avail != 0;
    end
  end

  wire [AW-1:0] fetch_ring_addr;

  tkd_dma_ring_addr u_fetch_addr (
      .base (ring_base[AW-1:4]),
      .index(fetch_index),
      .addr (fetch_ring_addr)
  );

  always @(posedge clk) begin
    fetch_addr_q <= fetch_ring_addr;
  end

  // fetch index
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index <= {IW{1'b0}};
    end else if (ring_start) begin
      fetch_index <= {IW{1'b0}};
    end else if (stop_finish) begin
      fetch_index <= head_index;
    end else if (fetch_grant) begin
      fetch_index <= (fetch_index + {{(IW - FETCH_W) {1'b0}}, f_beats}) & size_mask;
    end else if (r_bad) begin
      fetch_index <= (fetch_index - {{(IW - FETCH_W) {1'b0}}, rd_count}) & size_mask;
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

  // slots taken by fetches and held descriptors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= {SW{1'b0}};
      held      <= {TKD_DMA_HELD_W{1'b0}};
    end else if (stop_finish) begin
      alloc_ptr <= comp_ptr;
      held      <= {TKD_DMA_HELD_W{1'b0}};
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
    end
  end

  wire fetch_unused = ^{ring_base[3:0], r_resp[0]};

endmodule
