module tkd_cyc_cordic (
    clk,
    rst_n,
    clear,
    in_valid,
    in_re,
    in_im,
    out_valid,
    out_angle
);

  `include "tkd_cyc_defs.vh"

  localparam XY_W = 18;
  localparam ANGLE_W = 16;
  localparam ITERATIONS = 14;
  localparam STEP_W = 4;
  localparam LEN_W = 6;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire [CYC_R1_W-1:0] in_re;
  input wire [CYC_R1_W-1:0] in_im;
  output reg out_valid;
  output reg [ANGLE_W-1:0] out_angle;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SCALE = 3'd1;
  localparam [2:0] ST_SHIFT = 3'd2;
  localparam [2:0] ST_HALF = 3'd3;
  localparam [2:0] ST_ROTATE = 3'd4;

  function [ANGLE_W-1:0] atan_step;
    input [STEP_W-1:0] index;
    begin
      case (index)
        4'd0: atan_step = 16'd8192;
        4'd1: atan_step = 16'd4836;
        4'd2: atan_step = 16'd2555;
        4'd3: atan_step = 16'd1297;
        4'd4: atan_step = 16'd651;
        4'd5: atan_step = 16'd326;
        4'd6: atan_step = 16'd163;
        4'd7: atan_step = 16'd81;
        4'd8: atan_step = 16'd41;
        4'd9: atan_step = 16'd20;
        4'd10: atan_step = 16'd10;
        4'd11: atan_step = 16'd5;
        4'd12: atan_step = 16'd3;
        default: atan_step = 16'd1;
      endcase
    end
  endfunction

  function [LEN_W-1:0] bit_length;
    input [CYC_R1_W-1:0] value;
    integer bit_index;
    begin
      bit_length = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index < CYC_R1_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          bit_length = bit_index[LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  reg [2:0] cordic_state;
  reg [CYC_R1_W-1:0] cordic_re;
  reg [CYC_R1_W-1:0] cordic_im;
  reg [LEN_W-1:0] cordic_shift;
  reg cordic_zero;
  reg signed [XY_W-1:0] cordic_x;
  reg signed [XY_W-1:0] cordic_y;
  reg [ANGLE_W-1:0] cordic_z;
  reg [STEP_W-1:0] cordic_step;

  wire [CYC_R1_W-1:0] cordic_mag = (cordic_re ^ {CYC_R1_W{cordic_re[CYC_R1_W-1]}})
      | (cordic_im ^ {CYC_R1_W{cordic_im[CYC_R1_W-1]}});
  wire [LEN_W-1:0] cordic_len = bit_length(cordic_mag);
  wire signed [CYC_R1_W-1:0] cordic_re_shift = $signed(cordic_re) >>> cordic_shift;
  wire signed [CYC_R1_W-1:0] cordic_im_shift = $signed(cordic_im) >>> cordic_shift;
  wire cordic_unused = ^{cordic_re_shift[CYC_R1_W-1:16], cordic_im_shift[CYC_R1_W-1:16]};
  wire signed [XY_W-1:0] cordic_x_step = cordic_x >>> cordic_step;
  wire signed [XY_W-1:0] cordic_y_step = cordic_y >>> cordic_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_state <= ST_IDLE;
      cordic_step  <= {STEP_W{1'b0}};
      out_valid    <= 1'b0;
    end else if (clear) begin
      cordic_state <= ST_IDLE;
      cordic_step  <= {STEP_W{1'b0}};
      out_valid    <= 1'b0;
    end else begin
      case (cordic_state)
        ST_IDLE: begin
          if (in_valid && !out_valid) begin
            cordic_state <= ST_SCALE;
          end
        end
        ST_SCALE: cordic_state <= ST_SHIFT;
        ST_SHIFT: cordic_state <= ST_HALF;
        ST_HALF: begin
          cordic_state <= ST_ROTATE;
          cordic_step  <= {STEP_W{1'b0}};
        end
        default: begin
          cordic_step <= cordic_step + 1'b1;
          if (cordic_step == ITERATIONS - 1) begin
            cordic_state <= ST_IDLE;
            out_valid    <= 1'b1;
          end
        end
      endcase
    end
  end

  // scale R1 to 16 bits, then the right half plane, then 14 rotations
  always @(posedge clk) begin
    case (cordic_state)
      ST_IDLE: begin
        cordic_re <= in_re;
        cordic_im <= in_im;
      end
      ST_SCALE: begin
        cordic_shift <= (cordic_len > 6'd15) ? cordic_len - 6'd15 : {LEN_W{1'b0}};
        cordic_zero  <= ~|{cordic_re, cordic_im};
      end
      ST_SHIFT: begin
        cordic_x <= {{(XY_W - 16) {cordic_re_shift[15]}}, cordic_re_shift[15:0]};
        cordic_y <= {{(XY_W - 16) {cordic_im_shift[15]}}, cordic_im_shift[15:0]};
      end
      ST_HALF: begin
        if (cordic_x < 0) begin
          cordic_x <= -cordic_x;
          cordic_y <= -cordic_y;
          cordic_z <= 16'h8000;
        end else begin
          cordic_z <= {ANGLE_W{1'b0}};
        end
      end
      default: begin
        if (cordic_y >= 0) begin
          cordic_x <= cordic_x + cordic_y_step;
          cordic_y <= cordic_y - cordic_x_step;
          cordic_z <= cordic_z + atan_step(cordic_step);
        end else begin
          cordic_x <= cordic_x - cordic_y_step;
          cordic_y <= cordic_y + cordic_x_step;
          cordic_z <= cordic_z - atan_step(cordic_step);
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (cordic_state == ST_ROTATE && cordic_step == ITERATIONS - 1) begin
      out_angle <= cordic_zero ? {ANGLE_W{1'b0}} : (cordic_y >= 0 ? cordic_z + atan_step(cordic_step)
                                                                    : cordic_z - atan_step(cordic_step));
    end
  end

endmodule
