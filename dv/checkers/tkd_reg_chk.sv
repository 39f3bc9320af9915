module tkd_reg_chk #(
    parameter int LANES = 8,
    parameter int RING_UNITS = 32
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_axil_awvalid,
    input logic                        s_axil_awready,
    input logic [                15:0] s_axil_awaddr,
    input logic                        s_axil_wvalid,
    input logic                        s_axil_wready,
    input logic [                31:0] s_axil_wdata,
    input logic [                 3:0] s_axil_wstrb,
    input logic                        s_axil_bvalid,
    input logic                        s_axil_bready,
    input logic [                 1:0] s_axil_bresp,
    input logic                        s_axil_arvalid,
    input logic                        s_axil_arready,
    input logic [                15:0] s_axil_araddr,
    input logic                        s_axil_rvalid,
    input logic                        s_axil_rready,
    input logic [                31:0] s_axil_rdata,
    input logic [                 1:0] s_axil_rresp,
    input logic                        irq,
    input logic [           LANES-1:0] sch_reg_take,
    input logic [           LANES-1:0] sch_reg_reset_done,
    input logic [           LANES-1:0] reg_sch_pending,
    input logic [           LANES-1:0] reg_sch_lane_reset,
    input logic [        LANES*32-1:0] reg_car_r16,
    input logic [        LANES*48-1:0] reg_car_r32,
    input logic [         LANES*8-1:0] reg_llr_gain,
    input logic [         LANES*4-1:0] reg_dma_ring_weight,
    input logic [LANES*RING_UNITS-1:0] lane_held
);

  // outstanding transfers from the handshakes alone
  logic chk_aw_open;
  logic chk_w_open;
  logic chk_ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_aw_open <= 1'b0;
      chk_w_open  <= 1'b0;
      chk_ar_open <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        chk_aw_open <= 1'b0;
        chk_w_open  <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready) chk_aw_open <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) chk_w_open <= 1'b1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        chk_ar_open <= 1'b0;
      end else if (s_axil_arvalid && s_axil_arready) begin
        chk_ar_open <= 1'b1;
      end
    end
  end

  // nothing ready or valid in reset and in the first cycle after it. The first edge of a reset
  // that starts at time zero is skipped because no flop has seen the reset before it.
  logic chk_reset_seen = 1'b0;

  always_ff @(posedge clk) chk_reset_seen <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && chk_reset_seen |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !irq)
  else $error("tkd_reg: ready, valid or irq high in reset");

  a_cycle0_quiet :
  assert property (@(posedge clk) rst_n && chk_reset_seen |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else $error("tkd_reg: ready or valid high in the first cycle after reset");

  // manager side, valid held and payload stable until ready
  a_awvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("tkd_reg: awvalid dropped or awaddr changed before awready");

  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("tkd_reg: wvalid dropped or write data changed before wready");

  a_arvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("tkd_reg: arvalid dropped or araddr changed before arready");

  // subordinate side, responses held and stable until taken
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("tkd_reg: bvalid dropped or bresp changed before bready");

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("tkd_reg: rvalid dropped or read data changed before rready");

  // one response per request, one request at a time
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> chk_aw_open && chk_w_open)
  else $error("tkd_reg: write response without an accepted address and data");

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> chk_ar_open)
  else $error("tkd_reg: read response without an accepted address");

  a_aw_single :
  assert property (@(posedge clk) disable iff (!rst_n) chk_aw_open |-> !s_axil_awready)
  else $error("tkd_reg: awready while a write is open");

  a_w_single :
  assert property (@(posedge clk) disable iff (!rst_n) chk_w_open |-> !s_axil_wready)
  else $error("tkd_reg: wready while a write is open");

  a_ar_single :
  assert property (@(posedge clk) disable iff (!rst_n) chk_ar_open |-> !s_axil_arready)
  else $error("tkd_reg: arready while a read is open");

  // response latency of the interface page
  logic [1:0] chk_r_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_r_wait <= 2'd0;
    end else if (chk_ar_open && !s_axil_rvalid) begin
      chk_r_wait <= chk_r_wait + 2'd1;
    end else begin
      chk_r_wait <= 2'd0;
    end
  end

  a_b_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_aw_open && chk_w_open && !s_axil_bvalid |=> s_axil_bvalid)
  else $error("tkd_reg: bvalid not raised in the second cycle after the write handshakes");

  a_r_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_ar_open && !s_axil_rvalid |-> chk_r_wait < 2'd2)
  else $error("tkd_reg: rvalid not raised in the third cycle after the read handshake");

  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s_axil_bvalid || s_axil_bresp inside {2'b00, 2'b10}) &&
      (!s_axil_rvalid || s_axil_rresp inside {2'b00, 2'b10}))
  else $error("tkd_reg: response code other than OKAY or SLVERR");

  // per lane invariants, with explicit copies of the previous cycle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [91:0] chk_active;
    logic [91:0] chk_active_q;
    logic        chk_allowed_q;
    logic        chk_reset_q;
    logic        chk_reset_done_q;

    assign chk_active = {
      reg_car_r16[32*lane+:32],
      reg_car_r32[48*lane+:48],
      reg_llr_gain[8*lane+:8],
      reg_dma_ring_weight[4*lane+:4]
    };

    always_ff @(posedge clk) begin
      chk_active_q     <= chk_active;
      chk_allowed_q    <= (sch_reg_take[lane] && reg_sch_pending[lane]) || sch_reg_reset_done[lane];
      chk_reset_q      <= reg_sch_lane_reset[lane];
      chk_reset_done_q <= sch_reg_reset_done[lane];
    end

    a_active_at_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chk_active != chk_active_q) |-> chk_allowed_q)
    else $error("tkd_reg: lane %0d active bank changed without a take or reset end", lane);

    a_reset_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chk_reset_q && !reg_sch_lane_reset[lane]) |-> chk_reset_done_q)
    else $error("tkd_reg: lane %0d left soft reset without sch_reg_reset_done", lane);

    a_no_pending_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chk_reset_q && reg_sch_lane_reset[lane]) |-> !reg_sch_pending[lane])
    else $error("tkd_reg: lane %0d holds a pending commit during soft reset", lane);

    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      a_rings_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          (lane_held[RING_UNITS*lane+:RING_UNITS] & lane_held[RING_UNITS*other+:RING_UNITS]) == '0)
      else $error("tkd_reg: lanes %0d and %0d hold overlapping ring regions", lane, other);
    end
  end

endmodule

bind tkd_reg tkd_reg_chk #(
    .LANES(LANES),
    .RING_UNITS(RING_UNITS)
) u_tkd_reg_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .irq                (irq),
    .sch_reg_take       (sch_reg_take),
    .sch_reg_reset_done (sch_reg_reset_done),
    .reg_sch_pending    (reg_sch_pending),
    .reg_sch_lane_reset (reg_sch_lane_reset),
    .reg_car_r16        (reg_car_r16),
    .reg_car_r32        (reg_car_r32),
    .reg_llr_gain       (reg_llr_gain),
    .reg_dma_ring_weight(reg_dma_ring_weight),
    .lane_held          (lane_held)
);

module tkd_reg_lane_chk #(
    parameter int BANK_W = 352
) (
    input logic              clk,
    input logic              rst_n,
    input logic [BANK_W-1:0] reg_active,
    input logic              reg_sch_pending,
    input logic              sch_reg_take,
    input logic              sch_reg_reset_done,
    input logic              lane_reset
);

  logic [BANK_W-1:0] chk_active_q;
  logic              chk_allowed_q;
  logic              chk_take_q;
  logic              chk_pending_q;

  always_ff @(posedge clk) begin
    chk_active_q  <= reg_active;
    chk_allowed_q <= (sch_reg_take && reg_sch_pending) || sch_reg_reset_done;
    chk_take_q    <= sch_reg_take;
    chk_pending_q <= reg_sch_pending;
  end

  a_active_at_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_active != chk_active_q) |-> chk_allowed_q)
  else $error("tkd_reg_lane: active bank changed without a take or reset end");

  a_pending_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_pending_q && !reg_sch_pending) |-> chk_take_q || lane_reset)
  else $error("tkd_reg_lane: pending flag cleared without a take or a reset");

endmodule

bind tkd_reg_lane tkd_reg_lane_chk #(
    .BANK_W(BANK_W)
) u_tkd_reg_lane_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .reg_active        (reg_active),
    .reg_sch_pending   (reg_sch_pending),
    .sch_reg_take      (sch_reg_take),
    .sch_reg_reset_done(sch_reg_reset_done),
    .lane_reset        (lane_reset)
);
