module tkd_sch_alloc_formal (
    input logic        clk,
    input logic [ 7:0] lane_req,
    input logic [23:0] lane_dcode,
    input logic [ 7:0] lane_release
);

  localparam int L = 8;
  localparam int N = 64;

  logic       started = 1'b0;
  logic       rst_n;
  logic [L-1:0] alloc_grant;
  logic [L-1:0] alloc_refuse;
  logic [L-1:0] alloc_granted;
  logic [  6:0] alloc_total;
  logic       sch_tim_cal_we;
  logic [  5:0] sch_tim_cal_slot;
  logic       sch_tim_cal_valid;
  logic [  2:0] sch_tim_cal_lane;

  assign rst_n = started;

  always_ff @(posedge clk) started <= 1'b1;

  tkd_sch_alloc dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_req         (lane_req),
      .lane_dcode       (lane_dcode),
      .lane_release     (lane_release),
      .alloc_grant      (alloc_grant),
      .alloc_refuse     (alloc_refuse),
      .alloc_granted    (alloc_granted),
      .alloc_total      (alloc_total),
      .sch_tim_cal_we   (sch_tim_cal_we),
      .sch_tim_cal_slot (sch_tim_cal_slot),
      .sch_tim_cal_valid(sch_tim_cal_valid),
      .sch_tim_cal_lane (sch_tim_cal_lane)
  );

  function automatic logic [6:0] ones(input logic [N-1:0] value);
    ones = '0;
    for (int i = 0; i < N; i++) ones = ones + 7'(value[i]);
  endfunction

  // lane state of the cycle before
  logic [L-1:0] granted_q;
  logic [L-1:0] release_q;
  logic         swap_q;
  logic [  6:0] count_q[L];
  logic [N-1:0] mask_q[L];

  always_ff @(posedge clk) begin
    granted_q <= alloc_granted;
    release_q <= lane_release;
    swap_q <= dut.rp_swap;
    for (int i = 0; i < L; i++) begin
      count_q[i] <= dut.alloc_lane_count[i];
      mask_q[i] <= dut.alloc_lane_mask[i];
    end
  end

  logic [N-1:0] union_mask;

  always_comb begin
    union_mask = '0;
    for (int i = 0; i < L; i++) if (alloc_granted[i]) union_mask = union_mask | dut.alloc_lane_mask[i];
  end

  // reservations against the map and the total
  always_comb begin
    if (started) begin
      assert (alloc_total <= 7'd56);
      assert (alloc_total == ones(dut.alloc_map));
      assert (dut.alloc_map == union_mask);
      for (int i = 0; i < L; i++) begin
        if (alloc_granted[i]) assert (ones(dut.alloc_lane_mask[i]) == dut.alloc_lane_count[i]);
        for (int j = i + 1; j < L; j++) begin
          if (alloc_granted[i] && alloc_granted[j])
            assert ((dut.alloc_lane_mask[i] & dut.alloc_lane_mask[j]) == '0);
        end
      end
    end
  end

  // a granted lane keeps its count, and its slots move only in a repack
  logic checked = 1'b0;

  always_ff @(posedge clk) checked <= started;

  always_comb begin
    if (checked) begin
      for (int i = 0; i < L; i++) begin
        if (granted_q[i] && !release_q[i]) begin
          assert (alloc_granted[i]);
          assert (dut.alloc_lane_count[i] == count_q[i]);
          if (!swap_q) assert (dut.alloc_lane_mask[i] == mask_q[i]);
        end
      end
    end
  end

endmodule
