module tkd_reg_axil (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    reg_wr_apply,
    reg_wr_addr,
    reg_wr_data,
    reg_wr_strobe_ok,
    reg_wr_error,
    reg_rd_sample,
    reg_rd_addr,
    reg_rd_data,
    reg_rd_error
);
  `include "tkd_defs.vh"
  localparam STRB_W = TKD_AXIL_DATA_W / 8;
  localparam RESP_W = 2;
  localparam [RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam [RESP_W-1:0] RESP_SLVERR = 2'b10;
  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output reg s_axil_awready;
  input wire [TKD_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_wvalid;
  output reg s_axil_wready;
  input wire [TKD_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  output reg [RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output reg s_axil_arready;
  input wire [TKD_AXIL_ADDR_W-1:0] s_axil_araddr;
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output reg [TKD_AXIL_DATA_W-1:0] s_axil_rdata;
  output reg [RESP_W-1:0] s_axil_rresp;
  output wire reg_wr_apply;
  output reg [TKD_AXIL_ADDR_W-1:0] reg_wr_addr;
  output reg [TKD_AXIL_DATA_W-1:0] reg_wr_data;
  output wire reg_wr_strobe_ok;
  input wire reg_wr_error;
  output wire reg_rd_sample;
  output reg [TKD_AXIL_ADDR_W-1:0] reg_rd_addr;
  input wire [TKD_AXIL_DATA_W-1:0] reg_rd_data;
  input wire reg_rd_error;

  // write entries
  reg reg_aw_full;
  reg reg_w_full;
  reg [STRB_W-1:0] reg_wr_strb;

  wire reg_aw_take = s_axil_awvalid && s_axil_awready;
  wire reg_w_take = s_axil_wvalid && s_axil_wready;
  wire reg_b_done = s_axil_bvalid && s_axil_bready;
  wire reg_aw_full_next = (reg_aw_full || reg_aw_take) && !reg_b_done;
  wire reg_w_full_next = (reg_w_full || reg_w_take) && !reg_b_done;

  assign reg_wr_apply = reg_aw_full && reg_w_full && !s_axil_bvalid;
  assign reg_wr_strobe_ok = &reg_wr_strb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_aw_full    <= 1'b0;
      reg_w_full     <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      s_axil_bvalid  <= 1'b0;
      s_axil_bresp   <= RESP_OKAY;
    end else begin
      reg_aw_full    <= reg_aw_full_next;
      reg_w_full     <= reg_w_full_next;
      s_axil_awready <= !reg_aw_full_next;
      s_axil_wready  <= !reg_w_full_next;
      if (reg_wr_apply) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= reg_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (reg_b_done) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (reg_aw_take) begin
      reg_wr_addr <= s_axil_awaddr;
    end
    if (reg_w_take) begin
      reg_wr_data <= s_axil_wdata;
      reg_wr_strb <= s_axil_wstrb;
    end
  end

  // read entry and the two mux stages
  reg  reg_ar_full;
  reg  reg_rd_sampled;
  reg  reg_rd_stage2;

  wire reg_ar_take = s_axil_arvalid && s_axil_arready;
  wire reg_r_done = s_axil_rvalid && s_axil_rready;
  wire reg_ar_full_next = (reg_ar_full || reg_ar_take) && !reg_r_done;

  assign reg_rd_sample = reg_ar_full && !reg_rd_sampled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ar_full    <= 1'b0;
      reg_rd_sampled <= 1'b0;
      reg_rd_stage2  <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_rvalid  <= 1'b0;
      s_axil_rresp   <= RESP_OKAY;
      s_axil_rdata   <= {TKD_AXIL_DATA_W{1'b0}};
    end else begin
      reg_ar_full    <= reg_ar_full_next;
      s_axil_arready <= !reg_ar_full_next;
      reg_rd_stage2  <= reg_rd_sample;
      if (reg_rd_sample) begin
        reg_rd_sampled <= 1'b1;
      end else if (reg_r_done) begin
        reg_rd_sampled <= 1'b0;
      end
      if (reg_rd_stage2) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp  <= reg_rd_error ? RESP_SLVERR : RESP_OKAY;
        s_axil_rdata  <= reg_rd_data;
      end else if (reg_r_done) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (reg_ar_take) begin
      reg_rd_addr <= s_axil_araddr;
    end
  end

endmodule
