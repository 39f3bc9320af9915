module tkd_cyc_near (
    clk,
    rst_n,
    clear,
    a_keep_valid,
    a_keep_frame,
    a_keep_addr,
    a_keep_data,
    b_keep_valid,
    b_keep_frame,
    b_keep_addr,
    b_keep_data,
    line_span,
    peak_done,
    peak_bin0,
    peak_key0,
    peak_bin1,
    peak_key1,
    peak_bin2,
    peak_key2,
    known,
    held,
    engine_req,
    engine_line,
    engine_minus,
    engine_centre,
    engine_plus,
    engine_take
);

  `include "tkd_cyc_defs.vh"

  localparam LINES = 3;
  localparam WORD_W = 2 * CYC_FFT_W + 1;
  localparam VALUE_W = 2 * CYC_FFT_W;
  localparam READ_LAT = 2;
  localparam READS = 3;
  localparam X8_LATE = CYC_NEAR_DELAY + 2;
  localparam STEP_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire a_keep_valid;
  input wire a_keep_frame;
  input wire [CYC_HALF_W-1:0] a_keep_addr;
  input wire [WORD_W-1:0] a_keep_data;
  input wire b_keep_valid;
  input wire b_keep_frame;
  input wire [CYC_HALF_W-1:0] b_keep_addr;
  input wire [WORD_W-1:0] b_keep_data;
  input wire [CYC_BIN_W-1:0] line_span;
  input wire [LINES-1:0] peak_done;
  input wire [CYC_BIN_W-1:0] peak_bin0;
  input wire [CYC_BIN_W-1:0] peak_key0;
  input wire [CYC_BIN_W-1:0] peak_bin1;
  input wire [CYC_BIN_W-1:0] peak_key1;
  input wire [CYC_BIN_W-1:0] peak_bin2;
  input wire [CYC_BIN_W-1:0] peak_key2;
  output reg [LINES-1:0] known;
  output reg [LINES-1:0] held;
  output wire engine_req;
  output wire [1:0] engine_line;
  output wire [VALUE_W-1:0] engine_minus;
  output wire [VALUE_W-1:0] engine_centre;
  output wire [VALUE_W-1:0] engine_plus;
  input wire engine_take;

  integer stage;

  // store of x^4 from core A, second frame only
  wire [WORD_W-1:0] x4_rdata;
  reg store_re;
  reg [CYC_HALF_W-1:0] store_raddr;
  reg [CYC_BIN_W-1:0] store_rbin;
  reg [1:0] read_line;

  tkd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(CYC_PAIRS)
  ) u_store_x4 (
      .clk  (clk),
      .we   (a_keep_valid && a_keep_frame),
      .waddr(a_keep_addr),
      .wdata(a_keep_data),
      .re   (store_re && read_line == 2'd1),
      .raddr(store_raddr),
      .rdata(x4_rdata)
  );

  // store of x^2 and then x^8 from core B. the x^8 writes are held back so
  // that the x^2 neighbours are read before the first of them lands
  reg [CYC_NEAR_DELAY-1:0] late_valid;
  reg [CYC_HALF_W-1:0] late_addr[0:CYC_NEAR_DELAY-1];
  reg [WORD_W-1:0] late_data[0:CYC_NEAR_DELAY-1];
  wire [WORD_W-1:0] b_rdata;
  wire b_early = b_keep_valid && !b_keep_frame;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid <= {CYC_NEAR_DELAY{1'b0}};
    end else if (clear) begin
      late_valid <= {CYC_NEAR_DELAY{1'b0}};
    end else begin
      late_valid <= {late_valid[CYC_NEAR_DELAY-2:0], b_keep_valid && b_keep_frame};
    end
  end

  always @(posedge clk) begin
    late_addr[0] <= b_keep_addr;
    late_data[0] <= b_keep_data;
    for (stage = 1; stage < CYC_NEAR_DELAY; stage = stage + 1) begin
      late_addr[stage] <= late_addr[stage-1];
      late_data[stage] <= late_data[stage-1];
    end
  end

  wire b_late = late_valid[CYC_NEAR_DELAY-1];

  tkd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(CYC_PAIRS)
  ) u_store_b (
      .clk  (clk),
      .we   (b_early || b_late),
      .waddr(b_late ? late_addr[CYC_NEAR_DELAY-1] : b_keep_addr),
      .wdata(b_late ? late_data[CYC_NEAR_DELAY-1] : b_keep_data),
      .re   (store_re && read_line != 2'd1),
      .raddr(store_raddr),
      .rdata(b_rdata)
  );

  // the x^8 reads wait for the last held-back write
  reg [X8_LATE-1:0] x8_late;
  reg [LINES-1:0] pending;
  wire [LINES-1:0] raise = {x8_late[X8_LATE-1], peak_done[1], peak_done[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x8_late <= {X8_LATE{1'b0}};
    end else if (clear) begin
      x8_late <= {X8_LATE{1'b0}};
    end else begin
      x8_late <= {x8_late[X8_LATE-2:0], peak_done[2]};
    end
  end

  // neighbour reads, one line at a time
  reg reading;
  reg [STEP_W-1:0] read_step;
  reg [CYC_BIN_W-1:0] read_peak;
  reg [CYC_BIN_W-1:0] read_key;
  reg [READ_LAT+READS-1:0] back_valid;
  wire [1:0] next_line = pending[0] ? 2'd0 : pending[1] ? 2'd1 : 2'd2;
  wire [CYC_BIN_W-1:0] next_bin = pending[0] ? peak_bin0 : pending[1] ? peak_bin1 : peak_bin2;
  wire [CYC_BIN_W-1:0] next_key = pending[0] ? peak_key0 : pending[1] ? peak_key1 : peak_key2;
  wire [CYC_BIN_W-1:0] read_bin = read_peak + {{(CYC_BIN_W - 2) {1'b0}}, read_step[1:0]}
      - {{(CYC_BIN_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending    <= {LINES{1'b0}};
      reading    <= 1'b0;
      store_re   <= 1'b0;
      read_step  <= {STEP_W{1'b0}};
      back_valid <= {(READ_LAT + READS) {1'b0}};
    end else if (clear) begin
      pending    <= {LINES{1'b0}};
      reading    <= 1'b0;
      store_re   <= 1'b0;
      read_step  <= {STEP_W{1'b0}};
      back_valid <= {(READ_LAT + READS) {1'b0}};
    end else begin
      back_valid <= {back_valid[READ_LAT+READS-2:0], store_re};
      if (!reading && pending != {LINES{1'b0}}) begin
        reading   <= 1'b1;
        read_step <= {STEP_W{1'b0}};
        pending   <= (pending & ~(3'd1 << next_line)) | raise;
      end else begin
        pending <= pending | raise;
      end
      if (reading) begin
        read_step <= read_step + 1'b1;
        store_re  <= read_step < READS;
        if (read_step == READS + READ_LAT + 1) begin
          reading <= 1'b0;
        end
      end
    end
  end

  // read the peak bin and its neighbours, modulo 8192
  always @(posedge clk) begin
    if (!reading) begin
      read_line <= next_line;
      read_peak <= next_bin;
      read_key  <= next_key;
    end
    store_raddr <= read_bin[CYC_HALF_W-1:0];
    store_rbin  <= read_bin;
  end

  // a neighbour counts when it lies in the window and its word holds it, not
  // the other bin of its pair
  reg [CYC_BIN_W-1:0] back_bin[0:READ_LAT-1];
  reg [VALUE_W-1:0] near_value[0:LINES-1][0:READS-1];
  reg [READS-1:0] near_have;
  wire [WORD_W-1:0] read_word = (read_line == 2'd1) ? x4_rdata : b_rdata;
  wire [CYC_BIN_W:0] key_plus = {1'b0, read_key} + 1'b1;
  wire back_data = back_valid[READ_LAT-1];
  wire back_minus = back_data && !back_valid[READ_LAT];
  wire back_plus = back_data && !back_valid[READ_LAT-2];
  wire back_word_ok = read_word[WORD_W-1] == back_bin[READ_LAT-1][CYC_BIN_W-1];

  always @(posedge clk) begin
    back_bin[0] <= store_rbin;
    for (stage = 1; stage < READ_LAT; stage = stage + 1) begin
      back_bin[stage] <= back_bin[stage-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      near_have <= {READS{1'b0}};
    end else if (!reading) begin
      near_have <= {READS{1'b0}};
    end else if (back_minus) begin
      near_have[0] <= back_word_ok && read_key != {CYC_BIN_W{1'b0}};
    end else if (back_plus) begin
      near_have[2] <= back_word_ok && key_plus <= {1'b0, line_span};
    end else if (back_data) begin
      near_have[1] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (back_minus) begin
      near_value[read_line][0] <= read_word[VALUE_W-1:0];
    end else if (back_plus) begin
      near_value[read_line][2] <= read_word[VALUE_W-1:0];
    end else if (back_data) begin
      near_value[read_line][1] <= read_word[VALUE_W-1:0];
    end
  end

  // requests to the interpolation engine
  reg [LINES-1:0] asked;
  wire [LINES-1:0] want = known & held & ~asked;
  wire done_read = reading && read_step == READS + READ_LAT + 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known <= {LINES{1'b0}};
      held  <= {LINES{1'b0}};
      asked <= {LINES{1'b0}};
    end else if (clear) begin
      known <= {LINES{1'b0}};
      held  <= {LINES{1'b0}};
      asked <= {LINES{1'b0}};
    end else begin
      if (done_read) begin
        known[read_line] <= 1'b1;
        held[read_line]  <= &near_have;
      end
      if (engine_take) begin
        asked[engine_line] <= 1'b1;
      end
    end
  end

  assign engine_req = want != {LINES{1'b0}};
  assign engine_line = want[0] ? 2'd0 : want[1] ? 2'd1 : 2'd2;
  assign engine_minus = near_value[engine_line][0];
  assign engine_centre = near_value[engine_line][1];
  assign engine_plus = near_value[engine_line][2];

endmodule
