module tkd_cyc_bank (
    clk,
    rst_n,
    clear,
    dcode,
    bw,
    start,
    skip,
    in_rate,
    known,
    rate,
    count
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cyc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [TKD_DCODE_W-1:0] dcode;
  input wire [TKD_CYJ_BW_W-1:0] bw;
  input wire start;
  input wire skip;
  input wire [TKD_NCO_W-1:0] in_rate;
  output reg known;
  output reg [TKD_NCO_W-1:0] rate;
  output reg [TKD_CYR_BANK_W-1:0] count;

  // roll-off bank, 40 (B + 1) >= rate (43 + 2 b) for b = 0 .. 5, at least 3 for B <= 32
  reg [2:0] bank_step;
  reg [21:0] bank_low[0:CYC_BANK_RULES-1];
  reg [21:0] bank_high[0:CYC_BANK_RULES-1];
  reg [22:0] bank_top[0:CYC_BANK_RULES-1];
  reg [CYC_BANK_RULES-1:0] bank_rest;
  reg [17:0] bank_need[0:CYC_BANK_RULES-1];
  reg [CYC_BANK_RULES-1:0] bank_pass;
  reg [18:0] bank_bw40;
  reg bank_narrow;
  wire [13:0] bank_width = {1'b0, bw} + 14'd1;
  reg [2:0] bank_count;
  wire [4:0] bank_shift = {2'd0, dcode} + 5'd6;
  integer rule;

  always @(*) begin
    bank_count = {2'd0, bank_pass[0]} + {2'd0, bank_pass[1]} + {2'd0, bank_pass[2]}
        + {2'd0, bank_pass[3]} + {2'd0, bank_pass[4]} + {2'd0, bank_pass[5]};
  end

  function [5:0] bank_factor;
    input [2:0] index;
    begin
      bank_factor = 6'd43 + {2'd0, index, 1'b0};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_step <= 3'd0;
      known     <= 1'b0;
    end else if (clear) begin
      bank_step <= 3'd0;
      known     <= 1'b0;
    end else begin
      if (start) begin
        bank_step <= 3'd1;
      end else if (bank_step != 3'd0) begin
        bank_step <= (bank_step == 3'd5) ? 3'd0 : bank_step + 1'b1;
        if (bank_step == 3'd5) begin
          known <= 1'b1;
        end
      end
      if (skip) begin
        known <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rate <= in_rate;
    end
    bank_bw40 <= {bank_width, 5'd0} + {2'd0, bank_width, 3'd0};
    bank_narrow <= bw <= 13'd32;
    for (rule = 0; rule < CYC_BANK_RULES; rule = rule + 1) begin
      case (bank_step)
        3'd1: begin
          bank_low[rule]  <= rate[15:0] * bank_factor(rule[2:0]);
          bank_high[rule] <= rate[31:16] * bank_factor(rule[2:0]);
        end
        3'd2: begin
          bank_top[rule]  <= {1'b0, bank_high[rule]} + {17'd0, bank_low[rule][21:16]};
          bank_rest[rule] <= bank_low[rule][15:0] != 16'd0;
        end
        3'd3: begin
          bank_need[rule] <= {1'b0, bank_top[rule][22:6] >> dcode};
          bank_rest[rule] <= bank_rest[rule] || ((bank_top[rule] & ~({23{1'b1}} << bank_shift)) != 23'd0);
        end
        3'd4: begin
          bank_pass[rule] <= {1'b0, bank_need[rule]} + {18'd0, bank_rest[rule]} <= bank_bw40;
        end
        default: begin
        end
      endcase
    end
    if (bank_step == 3'd5) begin
      count <= (bank_narrow && bank_count < 3'd3) ? 3'd3 : bank_count;
    end
    if (skip) begin
      count <= {TKD_CYR_BANK_W{1'b0}};
      rate  <= {TKD_NCO_W{1'b0}};
    end
  end

endmodule
