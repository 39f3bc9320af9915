module tkd_fft_twiddle #(
    parameter LOG2M = 12,
    parameter TW_W  = 16
) (
    input  wire             clk,
    input  wire             en,
    input  wire [LOG2M-1:0] exponent,
    output reg  [ TW_W-1:0] w_re,
    output reg  [ TW_W-1:0] w_im
);

  // the rom holds the first octant of the 8,192-point circle
  localparam ROM_LOG2N = 13;
  localparam INDEX_W = ROM_LOG2N - 2;
  localparam OCTANT_W = 3;
  localparam OFFSET_W = ROM_LOG2N - OCTANT_W;
  localparam OCTANT_SIZE = 1 << OFFSET_W;

  wire [ROM_LOG2N-1:0] tw_angle;
  wire [ OCTANT_W-1:0] tw_octant;
  wire [ OFFSET_W-1:0] tw_offset;
  reg  [ OCTANT_W-1:0] tw_octant_s1;
  reg  [  INDEX_W-1:0] tw_index_s1;
  wire [     TW_W-1:0] tw_rom_cos;
  wire [     TW_W-1:0] tw_rom_sin;
  reg  [ OCTANT_W-1:0] tw_octant_s2;
  reg  [     TW_W-1:0] tw_cos_s2;
  reg  [     TW_W-1:0] tw_sin_s2;

  // octant fold
  assign tw_angle  = {exponent, {(ROM_LOG2N - LOG2M) {1'b0}}};
  assign tw_octant = tw_angle[ROM_LOG2N-1:OFFSET_W];
  assign tw_offset = tw_angle[OFFSET_W-1:0];

  always @(posedge clk) begin
    if (en) begin
      tw_octant_s1 <= tw_octant;
      tw_index_s1  <= tw_octant[0] ? OCTANT_SIZE[INDEX_W-1:0] - {1'b0, tw_offset} : {1'b0, tw_offset};
    end
  end

  // rom, left at its generated width so that another TW_W shows as a width
  // mismatch in lint instead of a silently wrong scale
  tkd_fft_twiddle_rom #(
      .INDEX_W(INDEX_W)
  ) u_rom (
      .index    (tw_index_s1),
      .cos_value(tw_rom_cos),
      .sin_value(tw_rom_sin)
  );

  always @(posedge clk) begin
    if (en) begin
      tw_octant_s2 <= tw_octant_s1;
      tw_cos_s2    <= tw_rom_cos;
      tw_sin_s2    <= tw_rom_sin;
    end
  end

  // unfold, w = cos - j sin
  always @(posedge clk) begin
    if (en) begin
      case (tw_octant_s2)
        3'd0: begin
          w_re <= tw_cos_s2;
          w_im <= -tw_sin_s2;
        end
        3'd1: begin
          w_re <= tw_sin_s2;
          w_im <= -tw_cos_s2;
        end
        3'd2: begin
          w_re <= -tw_sin_s2;
          w_im <= -tw_cos_s2;
        end
        3'd3: begin
          w_re <= -tw_cos_s2;
          w_im <= -tw_sin_s2;
        end
        3'd4: begin
          w_re <= -tw_cos_s2;
          w_im <= tw_sin_s2;
        end
        3'd5: begin
          w_re <= -tw_sin_s2;
          w_im <= tw_cos_s2;
        end
        3'd6: begin
          w_re <= tw_sin_s2;
          w_im <= tw_cos_s2;
        end
        default: begin
          w_re <= tw_cos_s2;
          w_im <= tw_sin_s2;
        end
      endcase
    end
  end

endmodule
