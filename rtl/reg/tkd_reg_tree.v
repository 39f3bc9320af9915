module tkd_reg_tree (
    clk,
    rst_n,
    tree_wr_apply,
    tree_wr_index,
    tree_wr_data,
    tree_wr_error,
    tree_busy,
    tree_rd_sample,
    tree_rd_index,
    tree_rd_data,
    cum_reg_node_addr,
    reg_cum_node
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  localparam NODES = TKD_REG_TREE_BANKS * TKD_REG_TREE_NODES;
  localparam INDEX_W = 6;
  localparam BANK_LSB = INDEX_W - 1;
  localparam DATA_W = TKD_AXIL_DATA_W;
  input wire clk;
  input wire rst_n;
  input wire tree_wr_apply;
  input wire [INDEX_W-1:0] tree_wr_index;
  input wire [DATA_W-1:0] tree_wr_data;
  output wire tree_wr_error;
  input wire [TKD_REG_TREE_BANKS-1:0] tree_busy;
  input wire tree_rd_sample;
  input wire [INDEX_W-1:0] tree_rd_index;
  output reg [DATA_W-1:0] tree_rd_data;
  input wire [INDEX_W-1:0] cum_reg_node_addr;
  output reg [DATA_W-1:0] reg_cum_node;

  reg [DATA_W-1:0] reg_node[0:NODES-1];

  assign tree_wr_error = tree_wr_apply && tree_busy[tree_wr_index[BANK_LSB]];

  genvar node;

  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          reg_node[node] <= TKD_REG_TREE_NODE_RST;
        end else if (tree_wr_apply && !tree_busy[tree_wr_index[BANK_LSB]] &&
                     (tree_wr_index == node)) begin
          reg_node[node] <= tree_wr_data;
        end
      end
    end
  endgenerate

  // tkd_cum read port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cum_node <= TKD_REG_TREE_NODE_RST;
    end else begin
      reg_cum_node <= reg_node[cum_reg_node_addr];
    end
  end

  always @(posedge clk) begin
    if (tree_rd_sample) begin
      tree_rd_data <= reg_node[tree_rd_index];
    end
  end

endmodule
