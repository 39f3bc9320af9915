module tkd_reg_cover_chk #(
    parameter int LANES = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_axil_awvalid,
    input logic               s_axil_awready,
    input logic [       15:0] s_axil_awaddr,
    input logic               s_axil_arvalid,
    input logic               s_axil_arready,
    input logic [       15:0] s_axil_araddr,
    input logic [LANES*7-1:0] sch_reg_event,
    input logic [  LANES-1:0] cap_reg_overflow,
    input logic [  LANES-1:0] dma_reg_error,
    input logic [  LANES-1:0] dma_reg_desc,
    input logic [  LANES-1:0] dma_reg_record,
    input logic [  LANES-1:0] dma_reg_drop
);

  localparam int PAGE_LSB = 12;
  localparam int EVENT_W = 7;
  localparam int EVENT_LOCK = 0;
  localparam int EVENT_RESTART = 1;
  localparam int EVENT_CLASS = 2;
  localparam int EVENT_RECLASS = 3;

  logic [LANES-1:0] lock;
  logic [LANES-1:0] restart;
  logic [LANES-1:0] class_event;
  logic [LANES-1:0] reclass;
  logic [     15:0] page_access;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lock[lane] = sch_reg_event[lane*EVENT_W+EVENT_LOCK];
      restart[lane] = sch_reg_event[lane*EVENT_W+EVENT_RESTART];
      class_event[lane] = sch_reg_event[lane*EVENT_W+EVENT_CLASS];
      reclass[lane] = sch_reg_event[lane*EVENT_W+EVENT_RECLASS];
    end
  end

  // an accepted access on each mapped page
  always_comb begin
    page_access = '0;
    if (s_axil_awvalid && s_axil_awready) page_access[s_axil_awaddr[PAGE_LSB+:4]] = 1'b1;
    if (s_axil_arvalid && s_axil_arready) page_access[s_axil_araddr[PAGE_LSB+:4]] = 1'b1;
  end

  c_reg_page_0 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[0]);
  c_reg_page_1 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[1]);
  c_reg_page_2 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[2]);
  c_reg_page_3 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[3]);
  c_reg_page_4 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[4]);
  c_reg_page_5 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[5]);
  c_reg_page_6 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[6]);
  c_reg_page_7 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[7]);
  c_reg_page_8 :
  cover property (@(posedge clk) disable iff (!rst_n) page_access[8]);

  // EVENT bits set by the units, REFUSED is set inside the lane
  c_reg_event_lock :
  cover property (@(posedge clk) disable iff (!rst_n) |lock);
  c_reg_event_restart :
  cover property (@(posedge clk) disable iff (!rst_n) |restart);
  c_reg_event_class :
  cover property (@(posedge clk) disable iff (!rst_n) |class_event);
  c_reg_event_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) |cap_reg_overflow);
  c_reg_event_error :
  cover property (@(posedge clk) disable iff (!rst_n) |dma_reg_error);
  c_reg_event_desc :
  cover property (@(posedge clk) disable iff (!rst_n) |dma_reg_desc);
  c_reg_event_record :
  cover property (@(posedge clk) disable iff (!rst_n) |dma_reg_record);
  c_reg_event_drop :
  cover property (@(posedge clk) disable iff (!rst_n) |dma_reg_drop);
  c_reg_event_reclass :
  cover property (@(posedge clk) disable iff (!rst_n) |reclass);

endmodule

module tkd_reg_lane_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic refused,
    input logic accepted,
    input logic pending,
    input logic take
);

  c_reg_event_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refused);

  c_reg_commit_replace :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && pending && !take);

endmodule

bind tkd_reg tkd_reg_cover_chk #(
    .LANES(LANES)
) u_tkd_reg_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr(s_axil_araddr),
    .sch_reg_event(sch_reg_event),
    .cap_reg_overflow(cap_reg_overflow),
    .dma_reg_error(dma_reg_error),
    .dma_reg_desc(dma_reg_desc),
    .dma_reg_record(dma_reg_record),
    .dma_reg_drop(dma_reg_drop)
);

bind tkd_reg_lane tkd_reg_lane_cover_chk u_tkd_reg_lane_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .refused(reg_refused),
    .accepted(reg_accepted),
    .pending(reg_sch_pending),
    .take(reg_take)
);
