module tkd_recip_share_formal (
    input wire        clk,
    input wire        rst_n,
    input wire [ 2:0] req,
    input wire [71:0] req_x,
    input wire [ 5:0] req_tag
);

  localparam PORTS = 3;
  localparam TAG_W = 2;
  localparam LATENCY = 11;

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  wire [PORTS-1:0] ack;
  wire             out_valid;
  wire [      1:0] out_port;
  wire [TAG_W-1:0] out_tag;
  wire             out_zero;
  wire [     15:0] out_mant;
  wire [      5:0] out_exp;

  tkd_recip_share #(
      .PORTS(PORTS),
      .IN_W (24),
      .TAG_W(TAG_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .req_x    (req_x),
      .req_tag  (req_tag),
      .ack      (ack),
      .out_valid(out_valid),
      .out_port (out_port),
      .out_tag  (out_tag),
      .out_zero (out_zero),
      .out_mant (out_mant),
      .out_exp  (out_exp)
  );

  // reset at the start, then free
  always @(*) if (!started) assume (!rst_n);

  // a port holds its request and tag until it is acknowledged
  reg [PORTS-1:0] req_q;
  reg [PORTS-1:0] ack_q;
  reg [2*PORTS-1:0] tag_q;
  reg rst_q;

  always @(posedge clk) begin
    req_q <= req;
    ack_q <= ack;
    tag_q <= req_tag;
    rst_q <= rst_n;
  end

  integer p;

  always @(*) begin
    if (started && rst_n && rst_q) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (req_q[p] && !ack_q[p]) begin
          assume (req[p]);
          assume (req_tag[p*TAG_W+:TAG_W] == tag_q[p*TAG_W+:TAG_W]);
        end
      end
    end
  end

  // acknowledgements of other ports while a port waits
  reg [1:0] waited[0:PORTS-1];

  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (!rst_n || !req[p] || ack[p]) waited[p] <= 0;
      else if (ack != 0 && waited[p] != 2'd3) waited[p] <= waited[p] + 1'b1;
    end
  end

  // requests taken, by the cycle they leave
  reg [LATENCY-1:0] pipe_valid;
  reg [1:0] pipe_port[0:LATENCY-1];
  reg [TAG_W-1:0] pipe_tag[0:LATENCY-1];
  reg [1:0] ack_port;
  integer s;

  always @(*) begin
    ack_port = 0;
    for (p = 0; p < PORTS; p = p + 1) if (ack[p]) ack_port = p;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= 0;
    end else begin
      pipe_valid <= {pipe_valid[LATENCY-2:0], ack != 0};
    end
    pipe_port[0] <= ack_port;
    pipe_tag[0] <= req_tag[ack_port*TAG_W+:TAG_W];
    for (s = 1; s < LATENCY; s = s + 1) begin
      pipe_port[s] <= pipe_port[s-1];
      pipe_tag[s] <= pipe_tag[s-1];
    end
  end

  always @(*) begin
    if (started) begin
      // one port at a time, only a requesting one, never in reset or the cycle after
      assert ((ack & (ack - 1'b1)) == 0);
      assert ((ack & ~req) == 0);
      if (!rst_n || !rst_q) assert (ack == 0);
      else if (req != 0) assert (ack != 0);

      // round robin bound of the page
      for (p = 0; p < PORTS; p = p + 1) assert (waited[p] <= PORTS - 1);

      // each request leaves once, eleven cycles after its acknowledgement, with its port and tag
      if (rst_n) begin
        assert (out_valid == pipe_valid[LATENCY-1]);
        if (out_valid) begin
          assert (out_port == pipe_port[LATENCY-1]);
          assert (out_tag == pipe_tag[LATENCY-1]);
        end
      end
    end
  end

endmodule
