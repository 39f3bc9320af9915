module tkd_cyc_interp (
    clk,
    rst_n,
    clear,
    job_tag,
    clen,
    start,
    peak_bin,
    line_req,
    line_id,
    line_minus,
    line_centre,
    line_plus,
    line_take,
    line_done,
    line_done_id,
    line_frac,
    store_re,
    store_raddr,
    store_rdata,
    recip_req,
    recip_x,
    recip_tag,
    recip_ack,
    recip_valid,
    recip_rtag,
    recip_zero,
    recip_mant,
    recip_exp,
    done,
    rate,
    bg_sum,
    bg_count
);

  `include "tkd_defs.vh"
  `include "tkd_cyc_defs.vh"

  localparam ADDR_W = CYC_HALF_W;
  localparam DIFF_W = CYC_FFT_W + 3;
  localparam SPLIT = 14;
  localparam PART_W = SPLIT + 1;
  localparam MAC_W = 64;
  localparam EXP_W = 10;
  localparam LEN_W = 7;
  localparam BG_LO_W = 31;
  localparam BG_HI_W = CYC_SUM_W - BG_LO_W;
  localparam READ_LAT = 2;
  localparam POWER_LAT = 5;
  localparam BG_LAT = READ_LAT + POWER_LAT;
  localparam COUNT_W = 8;
  localparam SIGN_PART_W = 16;
  localparam SIGN_PARTS = MAC_W / SIGN_PART_W;
  localparam SIGN_LEN_W = 5;
  localparam PROD_W = 32;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire job_tag;
  input wire [TKD_CLEN_W-1:0] clen;
  input wire start;
  input wire [ADDR_W-1:0] peak_bin;
  input wire line_req;
  input wire [1:0] line_id;
  input wire [2*CYC_FFT_W-1:0] line_minus;
  input wire [2*CYC_FFT_W-1:0] line_centre;
  input wire [2*CYC_FFT_W-1:0] line_plus;
  output wire line_take;
  output reg line_done;
  output reg [1:0] line_done_id;
  output reg [CYC_IDX_W+1:0] line_frac;
  output reg store_re;
  output reg [ADDR_W-1:0] store_raddr;
  input wire [2*CYC_FFT_W-1:0] store_rdata;
  output reg recip_req;
  output reg [CYC_RECIP_IN_W-1:0] recip_x;
  output reg [CYC_RECIP_TAG_W-1:0] recip_tag;
  input wire recip_ack;
  input wire recip_valid;
  input wire [CYC_RECIP_TAG_W-1:0] recip_rtag;
  input wire recip_zero;
  input wire [15:0] recip_mant;
  input wire [5:0] recip_exp;
  output reg done;
  output reg [TKD_NCO_W-1:0] rate;
  output wire [CYC_SUM_W-1:0] bg_sum;
  output reg [COUNT_W-1:0] bg_count;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SWEEP = 4'd1;
  localparam [3:0] ST_DRAIN = 4'd2;
  localparam [3:0] ST_DIFF = 4'd3;
  localparam [3:0] ST_MAC = 4'd4;
  localparam [3:0] ST_NORM = 4'd5;
  localparam [3:0] ST_RECIP = 4'd6;
  localparam [3:0] ST_WAIT = 4'd7;
  localparam [3:0] ST_MUL = 4'd8;
  localparam [3:0] ST_FRAC = 4'd9;
  localparam [3:0] ST_RATE = 4'd10;

  // least n with -2^n <= x < 2^n, counted per 16-bit part of the folded
  // value and joined from the highest part that is not zero
  function [SIGN_LEN_W-1:0] part_length;
    input [SIGN_PART_W-1:0] folded;
    integer bit_index;
    begin
      part_length = {SIGN_LEN_W{1'b0}};
      for (bit_index = 0; bit_index < SIGN_PART_W; bit_index = bit_index + 1) begin
        if (folded[bit_index]) begin
          part_length = bit_index[SIGN_LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function [MAC_W-1:0] sign_fold;
    input [MAC_W-1:0] value;
    begin
      sign_fold = value ^ {MAC_W{value[MAC_W-1]}};
    end
  endfunction

  function [SIGN_PARTS*SIGN_LEN_W-1:0] sign_parts;
    input [MAC_W-1:0] folded;
    integer part;
    begin
      sign_parts = {(SIGN_PARTS * SIGN_LEN_W) {1'b0}};
      for (part = 0; part < SIGN_PARTS; part = part + 1) begin
        sign_parts[part*SIGN_LEN_W+:SIGN_LEN_W] = part_length(folded[part*SIGN_PART_W+:SIGN_PART_W]);
      end
    end
  endfunction

  function [LEN_W-1:0] sign_join;
    input [SIGN_PARTS*SIGN_LEN_W-1:0] parts;
    integer part;
    begin
      sign_join = {LEN_W{1'b0}};
      for (part = 0; part < SIGN_PARTS; part = part + 1) begin
        if (parts[part*SIGN_LEN_W+:SIGN_LEN_W] != {SIGN_LEN_W{1'b0}}) begin
          sign_join = (part[LEN_W-1:0] << $clog2(SIGN_PART_W))
              + {{(LEN_W - SIGN_LEN_W) {1'b0}}, parts[part*SIGN_LEN_W+:SIGN_LEN_W]};
        end
      end
    end
  endfunction

  // the products of the multiplier step fit 32 bits
  function [LEN_W-1:0] prod_length;
    input [PROD_W-1:0] value;
    reg [PROD_W-1:0] folded;
    integer bit_index;
    begin
      folded = value ^ {PROD_W{value[PROD_W-1]}};
      prod_length = {LEN_W{1'b0}};
      for (bit_index = 0; bit_index < PROD_W; bit_index = bit_index + 1) begin
        if (folded[bit_index]) begin
          prod_length = bit_index[LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // second half of norm(x, e), with the exponent limits
  function [16+EXP_W-1:0] norm_apply;
    input [MAC_W-1:0] value;
    input [15:0] shifted;
    input [LEN_W-1:0] length;
    input [EXP_W-1:0] exponent;
    reg signed [EXP_W-1:0] result_exp;
    begin
      result_exp = $signed(exponent) + $signed({{(EXP_W - LEN_W) {1'b0}}, length}) - 10'sd15;
      if (value == {MAC_W{1'b0}} || result_exp < -10'sd128) begin
        norm_apply = {(16 + EXP_W) {1'b0}};
      end else if (result_exp > 10'sd127) begin
        norm_apply = {value[MAC_W-1] ? 16'h8000 : 16'h7fff, 10'sd127};
      end else begin
        norm_apply = {shifted, result_exp};
      end
    end
  endfunction

  // first half, the mantissa shift
  function [MAC_W-1:0] norm_shift;
    input [MAC_W-1:0] value;
    input [LEN_W-1:0] length;
    begin
      if (length >= 7'd15) begin
        norm_shift = $signed(value) >>> (length - 7'd15);
      end else begin
        norm_shift = value << (7'd15 - length);
      end
    end
  endfunction

  reg [3:0] interp_state;
  reg rate_wait;
  reg line_run;
  reg [ADDR_W-1:0] interp_k;
  reg [ADDR_W-1:0] sweep_last;
  reg [3:0] step;

  // sweep over k - 64 .. k + 64 inside 1 .. 4095
  wire [ADDR_W-1:0] sweep_first = peak_bin - 12'd64;
  wire [ADDR_W:0] sweep_last_wide = {1'b0, peak_bin} + 13'd64;

  reg [BG_LAT-1:0] back_valid;
  reg [ADDR_W-1:0] back_bin[0:BG_LAT-1];
  reg [BG_LAT-1:0] back_bg;
  integer stage;

  wire [ADDR_W-1:0] read_bin = back_bin[READ_LAT-1];
  wire [ADDR_W-1:0] read_dist = (read_bin > interp_k) ? read_bin - interp_k : interp_k - read_bin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid <= {BG_LAT{1'b0}};
    end else if (clear) begin
      back_valid <= {BG_LAT{1'b0}};
    end else begin
      back_valid <= {back_valid[BG_LAT-2:0], store_re};
    end
  end

  always @(posedge clk) begin
    back_bin[0] <= store_raddr;
    back_bg[0]  <= 1'b0;
    for (stage = 1; stage < BG_LAT; stage = stage + 1) begin
      back_bin[stage] <= back_bin[stage-1];
      back_bg[stage]  <= back_bg[stage-1];
    end
    back_bg[READ_LAT] <= back_valid[READ_LAT-1] && read_dist >= CYC_BG_NEAR;
  end

  // neighbours of the peak
  reg [2*CYC_FFT_W-1:0] x_minus;
  reg [2*CYC_FFT_W-1:0] x_centre;
  reg [2*CYC_FFT_W-1:0] x_plus;

  always @(posedge clk) begin
    if (line_take) begin
      x_minus  <= line_minus;
      x_centre <= line_centre;
      x_plus   <= line_plus;
    end else if (back_valid[READ_LAT-1]) begin
      if (read_bin == interp_k - 1'b1) x_minus <= store_rdata;
      if (read_bin == interp_k) x_centre <= store_rdata;
      if (read_bin == interp_k + 1'b1) x_plus <= store_rdata;
    end
  end

  // background power
  wire [CYC_POW_W-1:0] bg_power;

  tkd_cyc_bin_power u_power (
      .clk      (clk),
      .in_re    (store_rdata[CYC_FFT_W+:CYC_FFT_W]),
      .in_im    (store_rdata[0+:CYC_FFT_W]),
      .out_power(bg_power)
  );

  reg [BG_LO_W:0] bg_lo;
  reg [BG_HI_W-1:0] bg_hi;
  wire bg_take = back_valid[BG_LAT-1] && back_bg[BG_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_lo    <= {(BG_LO_W + 1) {1'b0}};
      bg_hi    <= {BG_HI_W{1'b0}};
      bg_count <= {COUNT_W{1'b0}};
    end else if (clear || start) begin
      bg_lo    <= {(BG_LO_W + 1) {1'b0}};
      bg_hi    <= {BG_HI_W{1'b0}};
      bg_count <= {COUNT_W{1'b0}};
    end else begin
      bg_lo <= {1'b0, bg_lo[BG_LO_W-1:0]} + (bg_take ? {1'b0, bg_power[BG_LO_W-1:0]} : {(BG_LO_W + 1) {1'b0}});
      bg_hi <= bg_hi + {{(BG_HI_W - 1) {1'b0}}, bg_lo[BG_LO_W]}
          + (bg_take ? {{(BG_HI_W - CYC_POW_W + BG_LO_W) {1'b0}}, bg_power[CYC_POW_W-1:BG_LO_W]}
                     : {BG_HI_W{1'b0}});
      if (bg_take) begin
        bg_count <= bg_count + 1'b1;
      end
    end
  end

  assign bg_sum = {bg_hi, bg_lo[BG_LO_W-1:0]};

  // d = 2 X(k) - X(k-1) - X(k+1), u = X(k-1) - X(k+1), im in the low half
  reg signed [DIFF_W-1:0] d_re;
  reg signed [DIFF_W-1:0] d_im;
  reg signed [DIFF_W-1:0] u_re;
  reg signed [DIFF_W-1:0] u_im;

  function signed [DIFF_W-1:0] widen;
    input [CYC_FFT_W-1:0] value;
    begin
      widen = {{(DIFF_W - CYC_FFT_W) {value[CYC_FFT_W-1]}}, value};
    end
  endfunction

  // exact sums of products from 15 x 15 partial products
  reg mac_term;
  reg [1:0] mac_part;
  reg signed [DIFF_W-1:0] mac_a[0:1];
  reg signed [DIFF_W-1:0] mac_b[0:1];
  reg signed [2*PART_W-1:0] mac_prod[0:1];
  reg [5:0] mac_shift;
  reg mac_op_valid;
  reg mac_prod_valid;
  reg [MAC_W/2:0] mac_lo[0:1];
  reg [MAC_W/2-1:0] mac_hi[0:1];

  function signed [PART_W-1:0] part_of;
    input signed [DIFF_W-1:0] value;
    input high;
    begin
      if (high) begin
        part_of = {{(PART_W - DIFF_W + SPLIT) {value[DIFF_W-1]}}, value[DIFF_W-1:SPLIT]};
      end else begin
        part_of = {1'b0, value[SPLIT-1:0]};
      end
    end
  endfunction

  // mac operands: num = u d (re + im), den = d d (re + im)
  always @(*) begin
    mac_a[0] = mac_term ? u_im : u_re;
    mac_b[0] = mac_term ? d_im : d_re;
    mac_a[1] = mac_term ? d_im : d_re;
    mac_b[1] = mac_term ? d_im : d_re;
  end

  integer unit;
  wire [MAC_W-1:0] mac_addend[0:1];

  genvar term;
  generate
    for (term = 0; term < 2; term = term + 1) begin : g_addend
      assign mac_addend[term] = {{(MAC_W - 2 * PART_W) {mac_prod[term][2*PART_W-1]}}, mac_prod[term]} << mac_shift;
    end
  endgenerate

  // operands are registered ahead of the multiplier
  reg signed [PART_W-1:0] mac_op_a[0:1];
  reg signed [PART_W-1:0] mac_op_b[0:1];
  reg [5:0] mac_op_shift;

  always @(posedge clk) begin
    for (unit = 0; unit < 2; unit = unit + 1) begin
      mac_op_a[unit] <= part_of(mac_a[unit], mac_part[1]);
      mac_op_b[unit] <= part_of(mac_b[unit], mac_part[0]);
      mac_prod[unit] <= mac_op_a[unit] * mac_op_b[unit];
    end
    mac_op_shift <= (mac_part == 2'd0) ? 6'd0 : (mac_part == 2'd3) ? 6'd28 : 6'd14;
    mac_shift    <= mac_op_shift;
  end

  // norm results and the multiplier
  reg [MAC_W-1:0] num_value;
  reg [MAC_W-1:0] den_value;
  reg [MAC_W-1:0] num_folded;
  reg [MAC_W-1:0] den_folded;
  reg [SIGN_PARTS*SIGN_LEN_W-1:0] num_parts;
  reg [SIGN_PARTS*SIGN_LEN_W-1:0] den_parts;
  reg [LEN_W-1:0] num_len;
  reg [LEN_W-1:0] den_len;
  reg [15:0] num_m;
  reg [EXP_W-1:0] num_e;
  reg [15:0] den_m;
  reg [EXP_W-1:0] den_e;
  reg [15:0] rec_m;
  reg [EXP_W-1:0] rec_e;
  reg [15:0] mul_a_m;
  reg [EXP_W-1:0] mul_a_e;
  reg [15:0] mul_b_m;
  reg [EXP_W-1:0] mul_b_e;
  reg [MAC_W-1:0] mul_prod;
  reg [EXP_W-1:0] mul_exp;
  reg [LEN_W-1:0] mul_len;
  wire signed [31:0] mul_full = $signed(mul_a_m) * $signed(mul_b_m);
  reg signed [CYC_IDX_W+1:0] frac;

  wire [15:0] gain_m = (clen == TKD_CLEN_8K) ? CYC_G8K_MANT : (clen == TKD_CLEN_4K) ? CYC_G4K_MANT : CYC_G2K_MANT;
  wire [7:0] gain_e = (clen == TKD_CLEN_8K) ? CYC_G8K_EXP : (clen == TKD_CLEN_4K) ? CYC_G4K_EXP : CYC_G2K_EXP;
  wire [MAC_W-1:0] mul_shifted = norm_shift(mul_prod, mul_len);
  wire [MAC_W-1:0] num_shifted = norm_shift(num_value, num_len);
  wire [MAC_W-1:0] den_shifted = norm_shift(den_value, den_len);
  wire norm_unused = ^{mul_shifted[MAC_W-1:16], num_shifted[MAC_W-1:16], den_shifted[MAC_W-1:16], recip_zero};
  wire [16+EXP_W-1:0] mul_norm = norm_apply(mul_prod, mul_shifted[15:0], mul_len, mul_exp);
  wire [16+EXP_W-1:0] num_norm = norm_apply(num_value, num_shifted[15:0], num_len, {EXP_W{1'b0}});
  wire [16+EXP_W-1:0] den_norm = norm_apply(den_value, den_shifted[15:0], den_len, {EXP_W{1'b0}});
  wire signed [EXP_W-1:0] frac_shift = $signed(mul_a_e) + 10'sd19;
  wire signed [CYC_IDX_W+1:0] frac_wide = {{(CYC_IDX_W + 2 - 16) {mul_a_m[15]}}, mul_a_m};
  wire recip_mine = recip_valid && recip_rtag == {{(CYC_RECIP_TAG_W - 1) {1'b0}}, job_tag};

  // the rate goes first, a line waits while the rate sweep is pending
  wire rate_go = interp_state == ST_IDLE && (start || rate_wait);
  assign line_take = interp_state == ST_IDLE && !start && !rate_wait && line_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_state   <= ST_IDLE;
      store_re       <= 1'b0;
      done           <= 1'b0;
      line_done      <= 1'b0;
      rate_wait      <= 1'b0;
      line_run       <= 1'b0;
      mac_op_valid   <= 1'b0;
      mac_prod_valid <= 1'b0;
      step           <= 4'd0;
    end else if (clear) begin
      interp_state   <= ST_IDLE;
      store_re       <= 1'b0;
      done           <= 1'b0;
      line_done      <= 1'b0;
      rate_wait      <= 1'b0;
      line_run       <= 1'b0;
      mac_op_valid   <= 1'b0;
      mac_prod_valid <= 1'b0;
      step           <= 4'd0;
    end else begin
      done           <= 1'b0;
      line_done      <= 1'b0;
      mac_op_valid   <= interp_state == ST_MAC && step < 4'd8;
      mac_prod_valid <= mac_op_valid;
      if (start && !rate_go) begin
        rate_wait <= 1'b1;
      end else if (rate_go) begin
        rate_wait <= 1'b0;
      end
      case (interp_state)
        ST_IDLE: begin
          if (rate_go) begin
            interp_state <= ST_SWEEP;
            store_re     <= 1'b1;
            line_run     <= 1'b0;
          end else if (line_take) begin
            interp_state <= ST_DIFF;
            step         <= 4'd0;
            line_run     <= 1'b1;
          end
        end
        ST_SWEEP: begin
          if (store_raddr == sweep_last) begin
            store_re     <= 1'b0;
            interp_state <= ST_DRAIN;
            step         <= 4'd0;
          end
        end
        ST_DRAIN: begin
          step <= step + 1'b1;
          if (step == BG_LAT + 1) begin
            interp_state <= ST_DIFF;
            step         <= 4'd0;
          end
        end
        ST_DIFF: begin
          step <= step + 1'b1;
          if (step == 4'd1) begin
            interp_state <= ST_MAC;
            step         <= 4'd0;
          end
        end
        ST_MAC: begin
          step <= step + 1'b1;
          if (step == 4'd11) begin
            interp_state <= ST_NORM;
            step         <= 4'd0;
          end
        end
        ST_NORM: begin
          step <= step + 1'b1;
          if (step == 4'd3) begin
            interp_state <= ST_RECIP;
            step         <= 4'd0;
          end
        end
        ST_RECIP: begin
          if (den_m == 16'd0) begin
            interp_state <= ST_RATE;
          end else if (!recip_req) begin
            interp_state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (recip_mine) begin
            interp_state <= ST_MUL;
            step         <= 4'd0;
          end
        end
        ST_MUL: begin
          step <= step + 1'b1;
          if (step == 4'd6) begin
            interp_state <= ST_FRAC;
          end
        end
        ST_FRAC: interp_state <= ST_RATE;
        default: begin
          interp_state <= ST_IDLE;
          done         <= !line_run;
          line_done    <= line_run;
        end
      endcase
    end
  end

  // the request is held until taken, also across a clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_req <= 1'b0;
    end else if (recip_req) begin
      recip_req <= !recip_ack;
    end else if (interp_state == ST_RECIP && den_m != 16'd0 && !clear) begin
      recip_req <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!recip_req) begin
      recip_x   <= {{(CYC_RECIP_IN_W - 16) {1'b0}}, den_m};
      recip_tag <= {{(CYC_RECIP_TAG_W - 1) {1'b0}}, job_tag};
    end
  end

  always @(posedge clk) begin
    case (interp_state)
      ST_IDLE: begin
        interp_k    <= peak_bin;
        store_raddr <= (peak_bin > 12'd64) ? sweep_first : 12'd1;
        sweep_last  <= sweep_last_wide[ADDR_W] ? 12'd4095 : sweep_last_wide[ADDR_W-1:0];
        frac        <= {(CYC_IDX_W + 2) {1'b0}};
      end
      ST_SWEEP: begin
        store_raddr <= store_raddr + 1'b1;
      end
      ST_DIFF: begin
        if (step == 4'd0) begin
          d_re <= (widen(x_centre[CYC_FFT_W+:CYC_FFT_W]) <<< 1) - widen(x_minus[CYC_FFT_W+:CYC_FFT_W]);
          d_im <= (widen(x_centre[0+:CYC_FFT_W]) <<< 1) - widen(x_minus[0+:CYC_FFT_W]);
          u_re <= widen(x_minus[CYC_FFT_W+:CYC_FFT_W]) - widen(x_plus[CYC_FFT_W+:CYC_FFT_W]);
          u_im <= widen(x_minus[0+:CYC_FFT_W]) - widen(x_plus[0+:CYC_FFT_W]);
        end else begin
          d_re <= d_re - widen(x_plus[CYC_FFT_W+:CYC_FFT_W]);
          d_im <= d_im - widen(x_plus[0+:CYC_FFT_W]);
        end
        mac_term <= 1'b0;
        mac_part <= 2'd0;
        for (unit = 0; unit < 2; unit = unit + 1) begin
          mac_lo[unit] <= {(MAC_W / 2 + 1) {1'b0}};
          mac_hi[unit] <= {(MAC_W / 2) {1'b0}};
        end
      end
      ST_MAC: begin
        {mac_term, mac_part} <= {mac_term, mac_part} + 1'b1;
        for (unit = 0; unit < 2; unit = unit + 1) begin
          if (mac_prod_valid) begin
            mac_lo[unit] <= {1'b0, mac_lo[unit][MAC_W/2-1:0]} + {1'b0, mac_addend[unit][MAC_W/2-1:0]};
            mac_hi[unit] <= mac_hi[unit] + mac_addend[unit][MAC_W-1:MAC_W/2] + {{(MAC_W / 2 - 1) {1'b0}}, mac_lo[unit][MAC_W/2]};
          end else begin
            mac_lo[unit] <= {1'b0, mac_lo[unit][MAC_W/2-1:0]};
            mac_hi[unit] <= mac_hi[unit] + {{(MAC_W / 2 - 1) {1'b0}}, mac_lo[unit][MAC_W/2]};
          end
        end
      end
      ST_NORM: begin
        if (step == 4'd0) begin
          num_value <= {mac_hi[0], mac_lo[0][MAC_W/2-1:0]};
          den_value <= {mac_hi[1], mac_lo[1][MAC_W/2-1:0]};
          num_folded <= sign_fold({mac_hi[0], mac_lo[0][MAC_W/2-1:0]});
          den_folded <= sign_fold({mac_hi[1], mac_lo[1][MAC_W/2-1:0]});
        end else if (step == 4'd1) begin
          num_parts <= sign_parts(num_folded);
          den_parts <= sign_parts(den_folded);
        end else if (step == 4'd2) begin
          num_len <= sign_join(num_parts);
          den_len <= sign_join(den_parts);
        end else begin
          {num_m, num_e} <= num_norm;
          {den_m, den_e} <= den_norm;
        end
      end
      ST_WAIT: begin
        // rec = norm(M, -e - E), M in [2^15, 2^16) so the norm shift is one
        rec_m <= recip_mant >> 1;
        rec_e <= -den_e - {4'd0, recip_exp} + 10'd1;
        mul_a_m <= num_m;
        mul_a_e <= num_e;
      end
      ST_MUL: begin
        case (step)
          4'd0, 4'd3: begin
            mul_b_m <= (step == 4'd0) ? rec_m : gain_m;
            mul_b_e <= (step == 4'd0) ? rec_e : {{(EXP_W - 8) {gain_e[7]}}, gain_e};
          end
          4'd1, 4'd4: begin
            mul_prod <= {{(MAC_W - 32) {mul_full[31]}}, mul_full};
            mul_exp  <= mul_a_e + mul_b_e;
          end
          default: begin
            mul_len <= prod_length(mul_prod[PROD_W-1:0]);
          end
        endcase
        if (step == 4'd3 || step == 4'd6) begin
          {mul_a_m, mul_a_e} <= mul_norm;
        end
      end
      ST_FRAC: begin
        if (mul_a_m == 16'd0) begin
          frac <= {(CYC_IDX_W + 2) {1'b0}};
        end else if (frac_shift >= 10'sd4) begin
          frac <= mul_a_m[15] ? -(20'sd1 <<< 18) : (20'sd1 <<< 18);
        end else if (frac_shift >= 0) begin
          frac <= frac_wide <<< frac_shift;
        end else begin
          frac <= frac_wide >>> (-frac_shift);
        end
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (interp_state == ST_IDLE && line_take) begin
      line_done_id <= line_id;
    end
    if (interp_state == ST_RATE && line_run) begin
      line_frac <= frac;
    end
    if (interp_state == ST_RATE && !line_run) begin
      rate <= {1'b0, interp_k, {CYC_FRAC_SHIFT{1'b0}}} + {{(TKD_NCO_W - CYC_IDX_W - 2) {frac[CYC_IDX_W+1]}}, frac};
    end
  end

endmodule
