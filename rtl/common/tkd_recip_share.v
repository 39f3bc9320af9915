module tkd_recip_share #(
    parameter PORTS = 3,
    parameter IN_W  = 24,
    parameter TAG_W = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [        PORTS-1:0] req,
    input  wire [   PORTS*IN_W-1:0] req_x,
    input  wire [  PORTS*TAG_W-1:0] req_tag,
    output reg  [        PORTS-1:0] ack,
    output wire                     out_valid,
    output wire [$clog2(PORTS)-1:0] out_port,
    output wire [        TAG_W-1:0] out_tag,
    output wire                     out_zero,
    output wire [             15:0] out_mant,
    output wire [              5:0] out_exp
);

  localparam PORT_W = $clog2(PORTS);
  localparam LAST_PORT = PORTS - 1;

  integer              port;
  integer              offset;

  reg     [PORT_W-1:0] share_ptr;
  reg     [PORT_W-1:0] share_pick;
  reg                  share_pick_valid;
  reg     [  PORT_W:0] share_candidate;

  // first request at or after the pointer
  always @(*) begin
    share_pick = {PORT_W{1'b0}};
    share_pick_valid = 1'b0;
    for (offset = PORTS - 1; offset >= 0; offset = offset - 1) begin
      share_candidate = {1'b0, share_ptr} + offset[PORT_W:0];
      if (share_candidate >= PORTS[PORT_W:0]) begin
        share_candidate = share_candidate - PORTS[PORT_W:0];
      end
      if (req[share_candidate[PORT_W-1:0]]) begin
        share_pick = share_candidate[PORT_W-1:0];
        share_pick_valid = 1'b1;
      end
    end
  end

  // no request is taken in reset or in the cycle it ends
  reg share_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_ready <= 1'b0;
    end else begin
      share_ready <= 1'b1;
    end
  end

  wire share_take = share_ready && share_pick_valid;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      ack[port] = share_take && (share_pick == port[PORT_W-1:0]);
    end
  end

  // pointer moves past the port served
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_ptr <= {PORT_W{1'b0}};
    end else if (share_take) begin
      share_ptr <= (share_pick == LAST_PORT[PORT_W-1:0]) ? {PORT_W{1'b0}} : share_pick + 1'b1;
    end
  end

  // registered request into the reciprocal
  reg                    share_valid_s0;
  reg [        IN_W-1:0] share_x_s0;
  reg [PORT_W+TAG_W-1:0] share_tag_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_valid_s0 <= 1'b0;
    end else begin
      share_valid_s0 <= share_take;
    end
  end

  always @(posedge clk) begin
    share_x_s0   <= req_x[share_pick*IN_W+:IN_W];
    share_tag_s0 <= {share_pick, req_tag[share_pick*TAG_W+:TAG_W]};
  end

  wire [PORT_W+TAG_W-1:0] share_out_tag;

  tkd_recip #(
      .IN_W (IN_W),
      .TAG_W(PORT_W + TAG_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (share_valid_s0),
      .in_x     (share_x_s0),
      .in_tag   (share_tag_s0),
      .out_valid(out_valid),
      .out_tag  (share_out_tag),
      .out_zero (out_zero),
      .out_mant (out_mant),
      .out_exp  (out_exp)
  );

  assign out_port = share_out_tag[PORT_W+TAG_W-1:TAG_W];
  assign out_tag  = share_out_tag[TAG_W-1:0];

endmodule
