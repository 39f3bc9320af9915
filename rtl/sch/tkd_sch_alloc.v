module tkd_sch_alloc (
    clk,
    rst_n,
    lane_req,
    lane_dcode,
    lane_release,
    alloc_grant,
    alloc_refuse,
    alloc_granted,
    alloc_total,
    sch_tim_cal_we,
    sch_tim_cal_slot,
    sch_tim_cal_valid,
    sch_tim_cal_lane
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam L = TKD_LANES;
  localparam N = TKD_SLOTS;
  localparam LEVELS = 7;
  localparam TREE = 2 * N - 1;
  localparam [TKD_SLOT_W-1:0] SWAP_SLOT = 6'd62;
  localparam [31:0] LANE_LAST_INT = L - 1;
  localparam [TKD_LANE_W-1:0] LANE_LAST = LANE_LAST_INT[TKD_LANE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [L-1:0] lane_req;
  input wire [L*TKD_DCODE_W-1:0] lane_dcode;
  input wire [L-1:0] lane_release;
  output reg [L-1:0] alloc_grant;
  output reg [L-1:0] alloc_refuse;
  output reg [L-1:0] alloc_granted;
  output reg [SCH_SLOTS_W-1:0] alloc_total;
  output reg sch_tim_cal_we;
  output reg [TKD_SLOT_W-1:0] sch_tim_cal_slot;
  output reg sch_tim_cal_valid;
  output reg [TKD_LANE_W-1:0] sch_tim_cal_lane;

  function [TKD_SLOT_W-1:0] lowest_set;
    input [N-1:0] value;
    integer i;
    begin
      lowest_set = {TKD_SLOT_W{1'b0}};
      for (i = N - 1; i >= 0; i = i - 1) begin
        if (value[i]) lowest_set = i[TKD_SLOT_W-1:0];
      end
    end
  endfunction

  // slot map and lane classes
  reg [N-1:0] alloc_map;
  reg [N-1:0] alloc_lane_mask[0:L-1];
  reg [SCH_SLOTS_W-1:0] alloc_lane_count[0:L-1];
  reg [2:0] alloc_lane_level[0:L-1];
  reg [L-1:0] alloc_refused;

  // repacking into a scratch map
  reg [TKD_SLOT_W-1:0] cal_counter;
  reg rp_active;
  reg rp_wait;
  reg [2:0] rp_level;
  reg [TKD_LANE_W-1:0] rp_lane;
  reg [TKD_LANE_W-1:0] rp_new_lane;
  reg [2:0] rp_new_level;
  reg [N-1:0] rp_map;
  reg [N-1:0] rp_mask[0:L-1];

  // free classes of the map searched, level k holds the moduli 2^k at tree offset 2^k - 1
  wire [N-1:0] alloc_search_map;
  wire [TREE-1:0] alloc_free;
  wire [TREE-1:0] alloc_maximal;

  assign alloc_search_map = rp_active ? rp_map : alloc_map;

  genvar k;
  genvar r;
  generate
    for (r = 0; r < N; r = r + 1) begin : g_leaf
      assign alloc_free[N-1+r] = !alloc_search_map[r];
    end
    for (k = 0; k < LEVELS - 1; k = k + 1) begin : g_level
      for (r = 0; r < (1 << k); r = r + 1) begin : g_class
        assign alloc_free[(1<<k)-1+r] = alloc_free[(2<<k)-1+r] && alloc_free[(2<<k)-1+r+(1<<k)];
      end
    end
    assign alloc_maximal[0] = alloc_free[0];
    for (k = 1; k < LEVELS; k = k + 1) begin : g_maximal
      for (r = 0; r < (1 << k); r = r + 1) begin : g_class
        assign alloc_maximal[(1<<k)-1+r] = alloc_free[(1<<k)-1+r] && !alloc_free[(1<<(k-1))-1+(r%(1<<(k-1)))];
      end
    end
  endgenerate

  // request pick, lowest lane first
  reg [L-1:0] alloc_pick;
  reg [TKD_LANE_W-1:0] alloc_pick_lane;
  integer p;

  always @(*) begin
    alloc_pick = {L{1'b0}};
    alloc_pick_lane = {TKD_LANE_W{1'b0}};
    for (p = L - 1; p >= 0; p = p - 1) begin
      if (lane_req[p] && !alloc_refused[p] && !alloc_granted[p]) begin
        alloc_pick = {L{1'b0}};
        alloc_pick[p] = 1'b1;
        alloc_pick_lane = p[TKD_LANE_W-1:0];
      end
    end
  end

  // three-stage search
  reg alloc_busy;
  reg [1:0] alloc_stage;
  reg [TKD_LANE_W-1:0] alloc_lane;
  reg [2:0] alloc_level;
  reg [TREE-1:0] alloc_maximal_s1;
  reg [LEVELS-1:0] alloc_any_s1;
  reg alloc_found_s2;
  reg [TKD_SLOT_W-1:0] alloc_residue_s2;
  wire [2:0] alloc_pick_level;
  wire [TKD_DCODE_W-1:0] alloc_pick_dcode;

  assign alloc_pick_dcode = lane_dcode[alloc_pick_lane*TKD_DCODE_W+:TKD_DCODE_W];
  assign alloc_pick_level = (alloc_pick_dcode >= 3'd4) ? 3'd6 : alloc_pick_dcode + 3'd2;

  reg [LEVELS-1:0] alloc_any;
  integer a;

  always @(*) begin
    for (a = 0; a < LEVELS; a = a + 1) begin
      alloc_any[a] = |(alloc_maximal[((1<<a)-1)+:64] & ((64'd1 << (1 << a)) - 64'd1));
    end
  end

  // deepest level at or above the request with a maximal free class
  reg [2:0] alloc_best;
  reg alloc_best_found;
  reg [N-1:0] alloc_best_vector;
  integer b;

  always @(*) begin
    alloc_best = 3'd0;
    alloc_best_found = 1'b0;
    for (b = 0; b < LEVELS; b = b + 1) begin
      if (alloc_any_s1[b] && (b[2:0] <= alloc_level)) begin
        alloc_best = b[2:0];
        alloc_best_found = 1'b1;
      end
    end
    alloc_best_vector = alloc_maximal_s1[((1<<alloc_best)-1)+:64] & ((64'd1 << (1 << alloc_best)) - 64'd1);
  end

  // slots of class (residue, 2^level)
  wire [N-1:0] alloc_class_mask;
  wire [SCH_SLOTS_W-1:0] alloc_need;
  wire [TKD_SLOT_W-1:0] alloc_modulus_less;

  assign alloc_modulus_less = (6'd1 << alloc_level) - 6'd1;
  assign alloc_need = 7'd64 >> alloc_level;

  generate
    for (r = 0; r < N; r = r + 1) begin : g_mask
      assign alloc_class_mask[r] = ((r[TKD_SLOT_W-1:0] & alloc_modulus_less) == alloc_residue_s2);
    end
  endgenerate

  wire alloc_fits;

  assign alloc_fits = ({1'b0, alloc_total} + {1'b0, alloc_need}) <= TKD_SLOTS_RESERVED_MAX;

  // release masks of this cycle
  reg [N-1:0] alloc_release_mask;
  reg [SCH_SLOTS_W-1:0] alloc_release_count;
  integer m;

  always @(*) begin
    alloc_release_mask = {N{1'b0}};
    alloc_release_count = {SCH_SLOTS_W{1'b0}};
    for (m = 0; m < L; m = m + 1) begin
      if (lane_release[m] && alloc_granted[m]) begin
        alloc_release_mask = alloc_release_mask | alloc_lane_mask[m];
        alloc_release_count = alloc_release_count + alloc_lane_count[m];
      end
    end
  end

  // lanes placed by a repack, largest classes first and lanes in order
  wire rp_member;
  wire [2:0] rp_member_level;
  wire rp_abort;
  wire rp_swap;
  wire [L-1:0] rp_new_bit;

  assign rp_new_bit = {{(L - 1) {1'b0}}, 1'b1} << rp_new_lane;
  assign rp_member = alloc_granted[rp_lane] || (rp_lane == rp_new_lane);
  assign rp_member_level = (rp_lane == rp_new_lane) ? rp_new_level : alloc_lane_level[rp_lane];
  assign rp_abort = rp_active && ((|(lane_release & (alloc_granted | rp_new_bit))) || !lane_req[rp_new_lane]);
  assign rp_swap = rp_active && rp_wait && !rp_abort && (cal_counter == SWAP_SLOT);

  wire alloc_take;
  wire alloc_live;

  assign alloc_live = alloc_busy && (alloc_stage == 2'd2) && !rp_active && lane_req[alloc_lane]
                      && !lane_release[alloc_lane];
  assign alloc_take = alloc_live && alloc_found_s2 && alloc_fits;

  integer g;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_map <= {N{1'b0}};
      alloc_total <= {SCH_SLOTS_W{1'b0}};
      alloc_granted <= {L{1'b0}};
      alloc_refused <= {L{1'b0}};
      alloc_grant <= {L{1'b0}};
      alloc_refuse <= {L{1'b0}};
      alloc_busy <= 1'b0;
      alloc_stage <= 2'd0;
      alloc_lane <= {TKD_LANE_W{1'b0}};
      alloc_level <= 3'd0;
      alloc_maximal_s1 <= {TREE{1'b0}};
      alloc_any_s1 <= {LEVELS{1'b0}};
      alloc_found_s2 <= 1'b0;
      alloc_residue_s2 <= {TKD_SLOT_W{1'b0}};
      rp_active <= 1'b0;
      rp_wait <= 1'b0;
      rp_level <= 3'd0;
      rp_lane <= {TKD_LANE_W{1'b0}};
      rp_new_lane <= {TKD_LANE_W{1'b0}};
      rp_new_level <= 3'd0;
      rp_map <= {N{1'b0}};
      for (g = 0; g < L; g = g + 1) begin
        alloc_lane_mask[g] <= {N{1'b0}};
        alloc_lane_count[g] <= {SCH_SLOTS_W{1'b0}};
        alloc_lane_level[g] <= 3'd0;
        rp_mask[g] <= {N{1'b0}};
      end
    end else begin
      alloc_grant <= {L{1'b0}};
      alloc_refuse <= {L{1'b0}};

      // releases, a refused lane that leaves ADMIT asks again in its next attempt
      if (|(lane_release & alloc_granted)) begin
        alloc_refused <= {L{1'b0}};
      end else begin
        alloc_refused <= alloc_refused & ~lane_release;
      end
      alloc_granted <= alloc_granted & ~lane_release;

      if (rp_abort) begin
        rp_active <= 1'b0;
        rp_wait <= 1'b0;
        alloc_busy <= 1'b0;
      end else if (rp_swap) begin
        // the new map goes out in the next calendar period
        rp_active <= 1'b0;
        rp_wait <= 1'b0;
        for (g = 0; g < L; g = g + 1) begin
          if (alloc_granted[g] || (g[TKD_LANE_W-1:0] == rp_new_lane)) alloc_lane_mask[g] <= rp_mask[g];
        end
        alloc_grant[rp_new_lane] <= 1'b1;
        alloc_granted[rp_new_lane] <= 1'b1;
        alloc_lane_count[rp_new_lane] <= 7'd64 >> rp_new_level;
        alloc_lane_level[rp_new_lane] <= rp_new_level;
      end else if (!alloc_busy) begin
        if (rp_active) begin
          if (rp_wait) begin
            // wait for the slot before the wrap
          end else if (rp_level == 3'd7) begin
            rp_wait <= 1'b1;
          end else if (rp_member && (rp_member_level == rp_level)) begin
            alloc_busy <= 1'b1;
            alloc_stage <= 2'd0;
            alloc_lane <= rp_lane;
            alloc_level <= rp_level;
          end else begin
            rp_lane <= rp_lane + 1'b1;
            if (rp_lane == LANE_LAST) rp_level <= rp_level + 1'b1;
          end
        end else if (|alloc_pick) begin
          alloc_busy <= 1'b1;
          alloc_stage <= 2'd0;
          alloc_lane <= alloc_pick_lane;
          alloc_level <= alloc_pick_level;
        end
      end else begin
        case (alloc_stage)
          2'd0: begin
            alloc_maximal_s1 <= alloc_maximal;
            alloc_any_s1 <= alloc_any;
            alloc_stage <= 2'd1;
          end
          2'd1: begin
            alloc_found_s2 <= alloc_best_found;
            alloc_residue_s2 <= lowest_set(alloc_best_vector);
            alloc_stage <= 2'd2;
          end
          default: begin
            alloc_busy <= 1'b0;
            if (rp_active) begin
              rp_mask[alloc_lane] <= alloc_class_mask;
              rp_map <= rp_map | alloc_class_mask;
              rp_lane <= rp_lane + 1'b1;
              if (rp_lane == LANE_LAST) rp_level <= rp_level + 1'b1;
            end else if (alloc_take) begin
              alloc_grant[alloc_lane] <= 1'b1;
              alloc_granted[alloc_lane] <= 1'b1;
              alloc_lane_mask[alloc_lane] <= alloc_class_mask;
              alloc_lane_count[alloc_lane] <= alloc_need;
              alloc_lane_level[alloc_lane] <= alloc_level;
            end else if (alloc_live && alloc_fits) begin
              // the total fits but no class is free, so every reservation is placed again
              rp_active <= 1'b1;
              rp_wait <= 1'b0;
              rp_level <= 3'd2;
              rp_lane <= {TKD_LANE_W{1'b0}};
              rp_new_lane <= alloc_lane;
              rp_new_level <= alloc_level;
              rp_map <= {N{1'b0}};
            end else if (alloc_live) begin
              alloc_refuse[alloc_lane] <= 1'b1;
              alloc_refused[alloc_lane] <= 1'b1;
            end
          end
        endcase
      end

      if (rp_swap) begin
        alloc_map <= rp_map;
        alloc_total <= alloc_total + (7'd64 >> rp_new_level);
      end else begin
        alloc_map <= (alloc_map & ~alloc_release_mask) | (alloc_take ? alloc_class_mask : {N{1'b0}});
        alloc_total <= alloc_total - alloc_release_count + (alloc_take ? alloc_need : {SCH_SLOTS_W{1'b0}});
      end
    end
  end

  // calendar shadow, each entry written when the slot counter reaches it
  reg [N-1:0] cal_shadow_valid;
  reg [TKD_LANE_W-1:0] cal_shadow_lane[0:N-1];
  reg [N-1:0] cal_dirty;
  reg [N-1:0] cal_take_mask;
  reg [TKD_LANE_W-1:0] cal_owner[0:N-1];
  wire [TKD_SLOT_W-1:0] cal_next;
  wire [N-1:0] cal_clear_mask;
  integer e;
  integer f;
  integer o;
  integer ol;

  assign cal_next = cal_counter + 1'b1;
  assign cal_clear_mask = (cal_dirty[cal_next] && !alloc_release_mask[cal_next] && !cal_take_mask[cal_next])
                          ? ({{(N - 1) {1'b0}}, 1'b1} << cal_next) : {N{1'b0}};

  always @(*) begin
    cal_take_mask = alloc_take ? alloc_class_mask : {N{1'b0}};
    for (o = 0; o < N; o = o + 1) begin
      cal_owner[o] = {TKD_LANE_W{1'b0}};
      for (ol = 0; ol < L; ol = ol + 1) begin
        if (rp_mask[ol][o] && (alloc_granted[ol] || (ol[TKD_LANE_W-1:0] == rp_new_lane))) cal_owner[o] = ol[TKD_LANE_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_counter <= {TKD_SLOT_W{1'b0}};
      cal_dirty <= {N{1'b0}};
      cal_shadow_valid <= {N{1'b0}};
      for (e = 0; e < N; e = e + 1) begin
        cal_shadow_lane[e] <= {TKD_LANE_W{1'b0}};
      end
      sch_tim_cal_we <= 1'b0;
      sch_tim_cal_slot <= {TKD_SLOT_W{1'b0}};
      sch_tim_cal_valid <= 1'b0;
      sch_tim_cal_lane <= {TKD_LANE_W{1'b0}};
    end else begin
      cal_counter <= cal_counter + 1'b1;

      // the write leaves one cycle later, when the counter of tkd_tim is one ahead
      sch_tim_cal_we <= cal_dirty[cal_next];
      sch_tim_cal_slot <= cal_next;
      sch_tim_cal_valid <= cal_shadow_valid[cal_next];
      sch_tim_cal_lane <= cal_shadow_lane[cal_next];

      if (rp_swap) begin
        for (f = 0; f < N; f = f + 1) begin
          cal_shadow_lane[f] <= cal_owner[f];
        end
        cal_shadow_valid <= rp_map;
        cal_dirty <= {N{1'b1}};
      end else begin
        for (f = 0; f < N; f = f + 1) begin
          if (cal_take_mask[f]) begin
            cal_shadow_lane[f] <= alloc_lane;
          end
        end
        cal_shadow_valid <= (cal_shadow_valid & ~alloc_release_mask) | cal_take_mask;
        cal_dirty <= (cal_dirty | alloc_release_mask | cal_take_mask) & ~cal_clear_mask;
      end
    end
  end

endmodule
