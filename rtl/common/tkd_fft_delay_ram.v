module tkd_fft_delay_ram #(
    parameter WIDTH = 64,
    parameter DELAY = 2048
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             en,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  // the ram answers two cycles after a read while samples may come every
  // cycle, so reads run three samples ahead into a small register queue
  localparam ADDR_W = $clog2(DELAY);
  localparam READ_AHEAD = 3;
  localparam QUEUE_W = 2;
  localparam QUEUE_DEPTH = 1 << QUEUE_W;

  reg  [  WIDTH-1:0] delay_in_q;
  reg  [ ADDR_W-1:0] delay_waddr;
  wire [ ADDR_W-1:0] delay_raddr;
  wire [  WIDTH-1:0] delay_rdata;
  reg                delay_read_s1;
  reg                delay_read_s2;
  reg  [  WIDTH-1:0] delay_queue      [0:QUEUE_DEPTH-1];
  reg  [QUEUE_W-1:0] delay_queue_wptr;
  reg  [QUEUE_W-1:0] delay_queue_rptr;

  // input register
  always @(posedge clk) begin
    if (en) begin
      delay_in_q <= in_data;
    end
  end

  // ram addressing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_waddr <= {ADDR_W{1'b0}};
    end else if (en) begin
      delay_waddr <= delay_waddr + 1'b1;
    end
  end

  // the sample leaving READ_AHEAD samples from now entered DELAY-1
  // writes before it, and the ram depth equals DELAY
  assign delay_raddr = delay_waddr + READ_AHEAD[ADDR_W-1:0] + 1'b1;

  tkd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DELAY)
  ) u_ram (
      .clk  (clk),
      .we   (en),
      .waddr(delay_waddr),
      .wdata(delay_in_q),
      .re   (en),
      .raddr(delay_raddr),
      .rdata(delay_rdata)
  );

  // read tracking
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_read_s1 <= 1'b0;
      delay_read_s2 <= 1'b0;
    end else begin
      delay_read_s1 <= en;
      delay_read_s2 <= delay_read_s1;
    end
  end

  // queue pointers start READ_AHEAD apart, so the first samples out are
  // don't-care entries and every later pop finds its read returned
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_queue_wptr <= READ_AHEAD[QUEUE_W-1:0];
      delay_queue_rptr <= {QUEUE_W{1'b0}};
    end else begin
      if (delay_read_s2) begin
        delay_queue_wptr <= delay_queue_wptr + 1'b1;
      end
      if (en) begin
        delay_queue_rptr <= delay_queue_rptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (delay_read_s2) begin
      delay_queue[delay_queue_wptr] <= delay_rdata;
    end
  end

  assign out_data = delay_queue[delay_queue_rptr];

endmodule
