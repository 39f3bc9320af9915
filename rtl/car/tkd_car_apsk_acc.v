module tkd_car_apsk_acc (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_accumulate,
    in_start,
    in_end,
    in_pair,
    in_phase,
    in_half,
    in_inner,
    in_roll,
    in_terms,
    in_check_last,
    in_check_ring,
    in_check_repeat,
    end_valid,
    end_lane,
    start_valid,
    start_lane,
    start_steps,
    dump_request,
    dump_lane,
    dump_grant,
    dump_word
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_accumulate;
  input wire in_start;
  input wire in_end;
  input wire [CAR_ACCS-1:0] in_pair;
  input wire [CAR_ACCS*CAR_ANGLE_W-1:0] in_phase;
  input wire [1:0] in_half;
  input wire [CAR_RINGS-1:0] in_inner;
  input wire in_roll;
  input wire [CAR_POWERS*TKD_CPX_W-1:0] in_terms;
  input wire in_check_last;
  input wire in_check_ring;
  input wire in_check_repeat;
  output wire end_valid;
  output wire [TKD_LANE_W-1:0] end_lane;
  output reg start_valid;
  output reg [TKD_LANE_W-1:0] start_lane;
  output reg [CAR_STEPS_W-1:0] start_steps;
  input wire dump_request;
  input wire [TKD_LANE_W-1:0] dump_lane;
  output wire dump_grant;
  output wire [CAR_APSK_WORD_W-1:0] dump_word;

  localparam CAR_INNER_BASE = CAR_ACC_WORD_W + CAR_HALF_WORD_W;

  integer m;

  // accumulator word, read with the h3 inputs and written at h5
  reg h4_valid;
  reg [TKD_LANE_W-1:0] h4_lane;
  reg h4_accumulate;
  reg h4_start;
  reg h4_end;
  reg [CAR_ACCS-1:0] h4_pair;
  reg [CAR_ACCS*9-1:0] h4_lower;
  reg [CAR_ACCS-1:0] h4_upper;
  reg [CAR_ACCS*2-1:0] h4_quadrant;
  reg [1:0] h4_half;
  reg [CAR_RINGS-1:0] h4_inner;
  reg h4_roll;
  reg [CAR_POWERS*TKD_CPX_W-1:0] h4_terms;
  reg h4_check_last;
  reg h4_check_ring;
  reg h4_check_repeat;
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h4_valid <= 1'b0;
      h4_check_last <= 1'b0;
    end else begin
      h4_valid <= in_valid;
      h4_check_last <= in_valid && in_check_last;
    end
  end

  always @(posedge clk) begin
    h4_lane <= in_lane;
    h4_accumulate <= in_accumulate;
    h4_start <= in_start;
    h4_end <= in_end;
    h4_pair <= in_pair;
    h4_half <= in_half;
    h4_inner <= in_inner;
    h4_roll <= in_roll;
    h4_terms <= in_terms;
    h4_check_ring <= in_check_ring;
    h4_check_repeat <= in_check_repeat;
    for (q = 0; q < CAR_ACCS; q = q + 1) begin
      h4_upper[q] <= in_phase[CAR_ANGLE_W*q+13];
      h4_lower[9*q+:9] <= in_phase[CAR_ANGLE_W*q+13] ? ~in_phase[CAR_ANGLE_W*q+4+:9] : in_phase[CAR_ANGLE_W*q+4+:9];
      h4_quadrant[2*q+:2] <= in_phase[CAR_ANGLE_W*q+14+:2];
    end
  end

  // h4: unit vectors from the rotator table at phase b << 16
  // The direct and the mirrored index of a quarter-wave lookup always fall in
  // opposite halves of the table, so each vector reads one lower-half and one
  // upper-half copy instead of two full copies. The index is folded at h3.
  wire [14:0] unit_direct[0:CAR_ACCS-1];
  wire [14:0] unit_mirror[0:CAR_ACCS-1];

  genvar r;
  generate
    for (r = 0; r < CAR_ACCS; r = r + 1) begin : g_unit
      wire [14:0] lower_value;
      wire [14:0] upper_value;

      tkd_cos_rom u_lower (
          .index({1'b0, h4_lower[9*r+:9]}),
          .value(lower_value)
      );
      tkd_cos_rom u_upper (
          .index({1'b1, ~h4_lower[9*r+:9]}),
          .value(upper_value)
      );

      assign unit_direct[r] = h4_upper[r] ? upper_value : lower_value;
      assign unit_mirror[r] = h4_upper[r] ? lower_value : upper_value;
      wire apsk_unit_unused = ^in_phase[CAR_ANGLE_W*r+:4];
    end
  endgenerate

  reg signed [TKD_SMP_W-1:0] unit_cos[0:CAR_ACCS-1];
  reg signed [TKD_SMP_W-1:0] unit_sin[0:CAR_ACCS-1];
  reg signed [TKD_SMP_W-5:0] h5_cos[0:CAR_ACCS-1];
  reg signed [TKD_SMP_W-5:0] h5_sin[0:CAR_ACCS-1];

  always @(*) begin
    for (m = 0; m < CAR_ACCS; m = m + 1) begin
      case (h4_quadrant[2*m+:2])
        2'd0: begin
          unit_cos[m] = {1'b0, unit_direct[m]};
          unit_sin[m] = {1'b0, unit_mirror[m]};
        end
        2'd1: begin
          unit_cos[m] = -$signed({1'b0, unit_mirror[m]});
          unit_sin[m] = {1'b0, unit_direct[m]};
        end
        2'd2: begin
          unit_cos[m] = -$signed({1'b0, unit_direct[m]});
          unit_sin[m] = -$signed({1'b0, unit_mirror[m]});
        end
        default: begin
          unit_cos[m] = {1'b0, unit_mirror[m]};
          unit_sin[m] = -$signed({1'b0, unit_direct[m]});
        end
      endcase
    end
  end

  // c >> 4 and s >> 4
  always @(posedge clk) begin
    for (m = 0; m < CAR_ACCS; m = m + 1) begin
      if (h4_pair[m]) begin
        h5_cos[m] <= unit_cos[m][TKD_SMP_W-1:4];
        h5_sin[m] <= unit_sin[m][TKD_SMP_W-1:4];
      end else begin
        h5_cos[m] <= {TKD_SMP_W - 4{1'b0}};
        h5_sin[m] <= {TKD_SMP_W - 4{1'b0}};
      end
    end
  end

  reg h5_valid;
  reg [TKD_LANE_W-1:0] h5_lane;
  reg h5_accumulate;
  reg h5_start;
  reg h5_end;
  reg [1:0] h5_half;
  reg [CAR_RINGS-1:0] h5_inner;
  reg h5_roll;
  reg [CAR_POWERS*TKD_CPX_W-1:0] h5_terms;
  reg h5_check_last;
  reg h5_check_ring;
  reg h5_check_repeat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h5_valid <= 1'b0;
      h5_check_last <= 1'b0;
    end else begin
      h5_valid <= h4_valid;
      h5_check_last <= h4_check_last;
    end
  end

  always @(posedge clk) begin
    h5_lane <= h4_lane;
    h5_accumulate <= h4_accumulate;
    h5_start <= h4_start;
    h5_end <= h4_end;
    h5_half <= h4_half;
    h5_inner <= h4_inner;
    h5_roll <= h4_roll;
    h5_terms <= h4_terms;
    h5_check_ring <= h4_check_ring;
    h5_check_repeat <= h4_check_repeat;
  end

  // h5: accumulate and write back, the unit vectors and the half sums of the powers
  // A read misses the write made in its own cycle, so a word of the same lane
  // written two cycles earlier is taken from the bypass register.
  wire ram_re;
  wire [TKD_LANE_W-1:0] ram_raddr;
  wire [CAR_APSK_WORD_W-1:0] ram_rdata;
  reg [CAR_APSK_WORD_W-1:0] acc_base;
  reg [CAR_APSK_WORD_W-1:0] acc_next;
  reg bypass_valid_d1;
  reg [TKD_LANE_W-1:0] bypass_lane_d1;
  reg [CAR_APSK_WORD_W-1:0] bypass_word_d1;
  reg [CAR_APSK_WORD_W-1:0] bypass_word_d2;
  reg [TKD_SMP_W-1:0] half_term[0:2*CAR_POWERS-1];
  reg [CAR_INNER_RECENT_W-1:0] inner_term[0:1];
  reg [CAR_INNER_RECENT_W-1:0] inner_base[0:1];
  reg [CAR_INNER_RECENT_W-1:0] inner_window[0:1];
  integer o;
  integer c;
  wire acc_write = h5_valid && h5_accumulate;

  // the base of the word is selected by flags registered at h4
  reg h5_bypass;

  always @(posedge clk) begin
    h5_bypass <= bypass_valid_d1 && bypass_lane_d1 == h4_lane;
  end

  always @(*) begin
    if (h5_start) begin
      acc_base = {CAR_APSK_WORD_W{1'b0}};
    end else if (h5_bypass) begin
      acc_base = bypass_word_d2;
    end else begin
      acc_base = ram_rdata;
    end
    for (m = 0; m < CAR_ACCS; m = m + 1) begin
      acc_next[2*CAR_ACC_W*m+:CAR_ACC_W] = acc_base[2*CAR_ACC_W*m+:CAR_ACC_W]
          + {{CAR_ACC_W - TKD_SMP_W + 4{h5_cos[m][TKD_SMP_W-5]}}, h5_cos[m]};
      acc_next[2*CAR_ACC_W*m+CAR_ACC_W+:CAR_ACC_W] = acc_base[2*CAR_ACC_W*m+CAR_ACC_W+:CAR_ACC_W]
          + {{CAR_ACC_W - TKD_SMP_W + 4{h5_sin[m][TKD_SMP_W-5]}}, h5_sin[m]};
    end
    for (m = 0; m < 2 * CAR_POWERS; m = m + 1) begin
      half_term[m] = h5_terms[TKD_SMP_W*m+:TKD_SMP_W];
      for (q = 0; q < 2; q = q + 1) begin
        acc_next[CAR_ACC_WORD_W+CAR_HALF_SUM_W*(2*CAR_POWERS*q+m)+:CAR_HALF_SUM_W] =
            acc_base[CAR_ACC_WORD_W+CAR_HALF_SUM_W*(2*CAR_POWERS*q+m)+:CAR_HALF_SUM_W]
            + (h5_half[q] ? {{CAR_HALF_SUM_W - TKD_SMP_W{half_term[m][TKD_SMP_W-1]}}, half_term[m]}
                          : {CAR_HALF_SUM_W{1'b0}});
      end
    end

    // inner rings: at a new window the two-window sum restarts from the sum of the window before
    for (o = 0; o < CAR_RINGS; o = o + 1) begin
      for (c = 0; c < 2; c = c + 1) begin
        inner_term[c] = h5_inner[o]
            ? {{CAR_INNER_RECENT_W - TKD_SMP_W{h5_terms[TKD_CPX_W+TKD_SMP_W*c+TKD_SMP_W-1]}},
               h5_terms[TKD_CPX_W+TKD_SMP_W*c+:TKD_SMP_W]}
            : {CAR_INNER_RECENT_W{1'b0}};
        inner_window[c] = {acc_base[CAR_INNER_BASE+CAR_INNER_ENTRY_W*o+2*CAR_INNER_RECENT_W+CAR_INNER_WINDOW_W*c
                                    +CAR_INNER_WINDOW_W-1],
                           acc_base[CAR_INNER_BASE+CAR_INNER_ENTRY_W*o+2*CAR_INNER_RECENT_W+CAR_INNER_WINDOW_W*c+:
                                    CAR_INNER_WINDOW_W]};
        inner_base[c] = h5_roll ? inner_window[c]
                      : acc_base[CAR_INNER_BASE+CAR_INNER_ENTRY_W*o+CAR_INNER_RECENT_W*c+:CAR_INNER_RECENT_W];
        acc_next[CAR_INNER_BASE+CAR_INNER_ENTRY_W*o+CAR_INNER_RECENT_W*c+:CAR_INNER_RECENT_W] =
            inner_base[c] + inner_term[c];
        acc_next[CAR_INNER_BASE+CAR_INNER_ENTRY_W*o+2*CAR_INNER_RECENT_W+CAR_INNER_WINDOW_W*c+:CAR_INNER_WINDOW_W] =
            (h5_roll ? {CAR_INNER_WINDOW_W{1'b0}} : inner_window[c][CAR_INNER_WINDOW_W-1:0])
            + inner_term[c][CAR_INNER_WINDOW_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_valid_d1 <= 1'b0;
    end else begin
      bypass_valid_d1 <= acc_write;
    end
  end

  always @(posedge clk) begin
    bypass_lane_d1 <= h5_lane;
    bypass_word_d1 <= acc_next;
    bypass_word_d2 <= bypass_word_d1;
  end

  // start check: ring sums of the window in accumulators 0 (inner), 1 (middle) and 2 (outer)
  wire check_valid;
  wire [TKD_LANE_W-1:0] check_lane;
  wire [CAR_STEPS_W-1:0] check_steps;

  tkd_car_apsk_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(h5_check_last),
      .in_lane(h5_lane),
      .in_ring(h5_check_ring),
      .in_repeat(h5_check_repeat),
      .in_inner(acc_next[0+:2*CAR_ACC_W]),
      .in_middle(acc_next[2*CAR_ACC_W+:2*CAR_ACC_W]),
      .in_outer(acc_next[4*CAR_ACC_W+:2*CAR_ACC_W]),
      .out_valid(check_valid),
      .out_lane(check_lane),
      .out_steps(check_steps)
  );

  always @(*) begin
    start_valid = check_valid;
    start_lane = check_lane;
    start_steps = check_steps;
  end

  // the estimate engine reads a word when no symbol does
  assign dump_grant = dump_request && !(in_valid && in_accumulate);
  assign ram_re = (in_valid && in_accumulate) || dump_grant;
  assign ram_raddr = (in_valid && in_accumulate) ? in_lane : dump_lane;
  assign dump_word = ram_rdata;
  assign end_valid = h5_valid && h5_end;
  assign end_lane = h5_lane;

  tkd_ram_1r1w #(
      .WIDTH(CAR_APSK_WORD_W),
      .DEPTH(TKD_LANES)
  ) u_acc_ram (
      .clk(clk),
      .we(acc_write),
      .waddr(h5_lane),
      .wdata(acc_next),
      .re(ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

endmodule
