module tkd_cap_ana (
    clk,
    rst_n,
    start,
    start_lane,
    start_epoch,
    start_first,
    start_last_word,
    next,
    abort,
    kill,
    grant,
    ret_valid,
    ret_data,
    req,
    addr,
    cap_release,
    busy,
    lane,
    out_valid,
    out_data,
    out_first,
    out_last,
    out_epoch
);
  `include "tkd_defs.vh"
  `include "tkd_cap_defs.vh"
  parameter LANE_W = TKD_LANE_W;
  parameter ADDR_W = TKD_CAP_ADDR_W;
  parameter CAPW_W = TKD_RING_UNIT_LOG2 + 3;
  localparam PAIR_W = 2 * TKD_CPX_W;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [LANE_W-1:0] start_lane;
  input wire [TKD_EPOCH_W-1:0] start_epoch;
  input wire [ADDR_W-1:0] start_first;
  input wire [CAPW_W-1:0] start_last_word;
  input wire next;
  input wire abort;
  input wire kill;
  input wire grant;
  input wire ret_valid;
  input wire [TKD_CAP_WORD_W-1:0] ret_data;
  output wire req;
  output reg [ADDR_W-1:0] addr;
  output wire cap_release;
  output reg busy;
  output reg [LANE_W-1:0] lane;
  output reg out_valid;
  output reg [PAIR_W-1:0] out_data;
  output reg out_first;
  output reg out_last;
  output reg [TKD_EPOCH_W-1:0] out_epoch;

  reg active;
  reg pass;
  reg next_seen;
  reg [CAPW_W-1:0] word;
  reg [CAPW_W-1:0] last_word;
  reg [ADDR_W-1:0] first;
  reg [1:0] inflight;
  reg [CAPW_W-1:0] ret_word;

  // output buffer of two words
  reg [TKD_CAP_WORD_W-1:0] buf_data[0:1];
  reg [1:0] buf_first;
  reg [1:0] buf_last;
  reg buf_head;
  reg [1:0] buf_count;
  reg [1:0] pair;

  wire stop = abort || kill;
  wire word_last = word == last_word;
  wire [2:0] occupied = {1'b0, buf_count} + {1'b0, inflight};
  assign req = active && occupied < 3'd2 && (!pass || next_seen);
  assign cap_release = grant && pass && word_last;

  // returned words arrive in issue order
  wire ret_ok = ret_valid && !stop && !start;
  wire ret_first = ret_word == {CAPW_W{1'b0}};
  wire ret_last = ret_word == last_word;
  wire show_buffer = buf_count != 2'd0;
  wire show = show_buffer || ret_ok;
  wire [TKD_CAP_WORD_W-1:0] show_data = show_buffer ? buf_data[buf_head] : ret_data;
  wire show_first = show_buffer ? buf_first[buf_head] : ret_first;
  wire show_last = show_buffer ? buf_last[buf_head] : ret_last;
  wire show_done = show && pair == 2'd3;
  wire buf_tail = buf_head ^ buf_count[0];
  wire [1:0] inflight_step = inflight + {1'b0, grant} - {1'b0, ret_ok};
  wire [1:0] buf_count_step = buf_count + {1'b0, ret_ok} - {1'b0, show_done};
  wire active_stays = active && !(grant && word_last && pass);

  // busy leaves a flip-flop, because its port budget gives this unit 0.18 of the period. It is
  // formed from the next values of active, inflight, buf_count and out_valid below.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else begin
      busy <= start || (!stop && (active_stays || inflight_step != 2'd0 ||
          buf_count_step != 2'd0 || show));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      pass <= 1'b0;
      next_seen <= 1'b0;
      word <= {CAPW_W{1'b0}};
      last_word <= {CAPW_W{1'b0}};
      first <= {ADDR_W{1'b0}};
      addr <= {ADDR_W{1'b0}};
      lane <= {LANE_W{1'b0}};
      out_epoch <= {TKD_EPOCH_W{1'b0}};
      inflight <= 2'd0;
      ret_word <= {CAPW_W{1'b0}};
      buf_first <= 2'b00;
      buf_last <= 2'b00;
      buf_head <= 1'b0;
      buf_count <= 2'd0;
      pair <= 2'd0;
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last <= 1'b0;
    end else begin
      // second pass waits for tkd_cyc
      if (next && active) begin
        next_seen <= 1'b1;
      end

      // read issue
      if (grant) begin
        if (word_last) begin
          word <= {CAPW_W{1'b0}};
          addr <= first;
          pass <= 1'b1;
          if (pass) begin
            active <= 1'b0;
          end
        end else begin
          word <= word + 1'b1;
          addr <= addr + 1'b1;
        end
      end
      inflight <= inflight_step;

      // returns into the buffer
      if (ret_ok) begin
        ret_word <= ret_last ? {CAPW_W{1'b0}} : ret_word + 1'b1;
        buf_first[buf_tail] <= ret_first;
        buf_last[buf_tail] <= ret_last;
      end
      buf_count <= buf_count_step;
      if (show_done) begin
        buf_head <= !buf_head;
      end

      // two samples a cycle
      out_valid <= show;
      out_first <= show && show_first && pair == 2'd0;
      out_last <= show && show_last && pair == 2'd3;
      if (show) begin
        pair <= pair + 1'b1;
      end

      if (stop || start) begin
        active <= 1'b0;
        next_seen <= start && next;
        inflight <= 2'd0;
        ret_word <= {CAPW_W{1'b0}};
        buf_head <= 1'b0;
        buf_count <= 2'd0;
        pair <= 2'd0;
        out_valid <= 1'b0;
        out_first <= 1'b0;
        out_last <= 1'b0;
      end
      if (start) begin
        active <= 1'b1;
        pass <= 1'b0;
        word <= {CAPW_W{1'b0}};
        last_word <= start_last_word;
        first <= start_first;
        addr <= start_first;
        lane <= start_lane;
        out_epoch <= start_epoch;
      end
    end
  end

  always @(posedge clk) begin
    if (ret_ok) begin
      buf_data[buf_tail] <= ret_data;
    end
    if (show) begin
      out_data <= show_data[pair*PAIR_W+:PAIR_W];
    end
  end

endmodule
