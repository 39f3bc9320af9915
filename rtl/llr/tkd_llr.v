module tkd_llr (
    clk,
    rst_n,
    car_sym_valid,
    car_sym_token,
    sch_llr_epoch,
    sch_llr_noise,
    sch_llr_close_valid,
    sch_llr_close_lane,
    reg_llr_gain,
    reg_llr_err_th,
    reg_llr_snr_low,
    reg_llr_k16,
    reg_llr_k32,
    reg_llr_r16,
    reg_llr_r32,
    llr_dma_valid,
    llr_dma_beat,
    llr_sch_req_valid,
    llr_sch_req
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_llr_defs.vh"

  // side data carried along the demapper
  localparam SD_LANE = 0;
  localparam SD_EPOCH = SD_LANE + TKD_LANE_W;
  localparam SD_DISCARD = SD_EPOCH + TKD_EPOCH_W;
  localparam SD_START = SD_DISCARD + 1;
  localparam SD_LLR = SD_START + 1;
  localparam SD_COUNT = SD_LLR + 1;
  localparam SD_FLUSH = SD_COUNT + 3;
  localparam SD_APPLY = SD_FLUSH + 1;
  localparam SD_WINDOW_END = SD_APPLY + 1;
  localparam SD_BLOCK = SD_WINDOW_END + 1;
  localparam SD_CLS = SD_BLOCK + 1;
  localparam SD_LABEL = SD_CLS + TKD_CLS_W;
  localparam SD_SEQ = SD_LABEL + TKD_SY_DEC_W;
  localparam SD_BURST = SD_SEQ + TKD_SEQ_W;
  localparam SD_FIRST = SD_BURST + TKD_BURST_W;
  localparam SD_SYMBOLS = SD_FIRST + TKD_SEQ_W;
  localparam SD_ACQ = SD_SYMBOLS + TKD_RT_COUNT_W;
  localparam SD_SNR_LOW = SD_ACQ + 1;
  localparam SD_NOISE = SD_SNR_LOW + LLR_SNR_W;
  localparam SD_TE = SD_NOISE + LLR_NOISE_W;
  localparam SD_PARITY = SD_TE + LLR_TE_W;
  localparam SIDE_W = SD_PARITY + 1;

  localparam TAG_W = TKD_EPOCH_W + TKD_BURST_W + 1;
  localparam RECIP_TAG_W = 1 + TKD_LANE_W;
  localparam [LLR_WIN_LOG2-1:0] WINDOW_LAST = {LLR_WIN_LOG2{1'b1}};
  localparam [TKD_LLR_W-1:0] LLR_POSITIVE = 6'd31;
  localparam [TKD_LLR_W-1:0] LLR_NEGATIVE = 6'b100001;

  input wire clk;
  input wire rst_n;
  input wire car_sym_valid;
  input wire [TKD_SY_W-1:0] car_sym_token;
  input wire [TKD_LANES*TKD_EPOCH_W-1:0] sch_llr_epoch;
  input wire [TKD_LANES*LLR_NOISE_W-1:0] sch_llr_noise;
  input wire sch_llr_close_valid;
  input wire [TKD_LANE_W-1:0] sch_llr_close_lane;
  input wire [TKD_LANES*LLR_GAIN_W-1:0] reg_llr_gain;
  input wire [LLR_TE_W-1:0] reg_llr_err_th;
  input wire [LLR_SNR_W-1:0] reg_llr_snr_low;
  input wire [LLR_K_W-1:0] reg_llr_k16;
  input wire [LLR_K_W-1:0] reg_llr_k32;
  input wire [TKD_LANES*2*LLR_RADIUS_W-1:0] reg_llr_r16;
  input wire [TKD_LANES*3*LLR_RADIUS_W-1:0] reg_llr_r32;
  output wire llr_dma_valid;
  output wire [TKD_LB_W-1:0] llr_dma_beat;
  output wire llr_sch_req_valid;
  output wire [TKD_RQ_W-1:0] llr_sch_req;

  integer lane;

  // epoch check on arrival
  wire [TKD_LANE_W-1:0] port_lane = car_sym_token[TKD_SY_LANE_LSB+:TKD_LANE_W];
  wire [TKD_EPOCH_W-1:0] port_epoch = car_sym_token[TKD_SY_EPOCH_LSB+:TKD_EPOCH_W];
  wire port_take = car_sym_valid
      && (port_epoch == sch_llr_epoch[port_lane*TKD_EPOCH_W+:TKD_EPOCH_W]);

  // input queue in arrival order, a token before a close of the same cycle
  localparam INPUT_DEPTH = 8;
  localparam INPUT_W = 1 + TKD_LANE_W + TKD_SY_W;
  localparam INPUT_PTR_W = 3;

  reg [INPUT_W-1:0] input_entry[0:INPUT_DEPTH-1];
  reg [INPUT_PTR_W-1:0] input_write;
  reg [INPUT_PTR_W-1:0] input_read;
  reg [INPUT_PTR_W:0] input_count;
  wire input_empty = (input_count == {INPUT_PTR_W + 1{1'b0}});
  wire [INPUT_W-1:0] input_token = {1'b0, port_lane, car_sym_token};
  wire [INPUT_W-1:0] input_close = {1'b1, sch_llr_close_lane, {TKD_SY_W{1'b0}}};

  reg input_take_first;
  reg [INPUT_W-1:0] input_first;
  reg [1:0] input_pushes;
  reg input_push_token;
  reg input_push_close;
  reg input_pop;
  reg [INPUT_PTR_W-1:0] input_close_slot;

  always @(*) begin
    input_pop = !input_empty;
    input_take_first = input_empty && (port_take || sch_llr_close_valid);
    input_first = port_take ? input_token : input_close;
    input_push_token = port_take && !input_empty;
    input_push_close = sch_llr_close_valid && !(input_empty && !port_take);
    input_pushes = {1'b0, input_push_token} + {1'b0, input_push_close};
    input_close_slot = input_write + {{INPUT_PTR_W - 1{1'b0}}, input_push_token};
  end

  wire input_overflow = ({1'b0, input_count} + {2'b00, input_pushes}
      > INPUT_DEPTH + {{INPUT_PTR_W + 1{1'b0}}, input_pop});

  always @(posedge clk) begin
    if (input_push_token) begin
      input_entry[input_write] <= input_token;
    end
    if (input_push_close) begin
      input_entry[input_close_slot] <= input_close;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_write <= {INPUT_PTR_W{1'b0}};
      input_read  <= {INPUT_PTR_W{1'b0}};
      input_count <= {INPUT_PTR_W + 1{1'b0}};
    end else begin
      input_write <= input_write + {{INPUT_PTR_W - 2{1'b0}}, input_pushes};
      input_read <= input_read + {{INPUT_PTR_W - 1{1'b0}}, input_pop};
      input_count <= input_count + {{INPUT_PTR_W - 1{1'b0}}, input_pushes}
          - {{INPUT_PTR_W{1'b0}}, input_pop};
    end
  end

  // c0: token or close for the context step
  reg c0_valid;
  reg c0_close;
  reg [TKD_LANE_W-1:0] c0_lane;
  reg [TKD_SY_W-1:0] c0_token;
  wire [INPUT_W-1:0] input_next = input_empty ? input_first : input_entry[input_read];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid <= 1'b0;
      c0_close <= 1'b0;
    end else begin
      c0_valid <= input_pop || input_take_first;
      c0_close <= input_next[INPUT_W-1];
    end
  end

  always @(posedge clk) begin
    c0_lane  <= input_next[TKD_SY_W+:TKD_LANE_W];
    c0_token <= input_next[TKD_SY_W-1:0];
  end

  // lane contexts
  reg [TKD_LANES-1:0] ctx_valid;
  reg [TKD_LANES-1:0] ctx_start;
  reg [TKD_LANES-1:0] ctx_block;
  reg [TKD_LANES-1:0] ctx_llr_seen;
  reg [TKD_EPOCH_W-1:0] ctx_epoch[0:TKD_LANES-1];
  reg [TKD_BURST_W-1:0] ctx_burst[0:TKD_LANES-1];
  reg [TKD_SEQ_W-1:0] ctx_first[0:TKD_LANES-1];
  reg [TKD_SEQ_W-1:0] ctx_symbol[0:TKD_LANES-1];
  reg [TKD_CLS_W-1:0] ctx_cls[0:TKD_LANES-1];
  reg [LLR_WIN_LOG2-1:0] ctx_window_pos[0:TKD_LANES-1];
  reg [1:0] ctx_windows[0:TKD_LANES-1];
  reg [TKD_LANES-1:0] ctx_parity;
  reg [2*LLR_RADIUS_W-1:0] ctx_r16[0:TKD_LANES-1];
  reg [3*LLR_RADIUS_W-1:0] ctx_r32[0:TKD_LANES-1];
  reg [LLR_GAIN_W-1:0] ctx_gain[0:TKD_LANES-1];
  reg [LLR_K_W-1:0] ctx_k16[0:TKD_LANES-1];
  reg [LLR_K_W-1:0] ctx_k32[0:TKD_LANES-1];
  reg [LLR_TE_W-1:0] ctx_te[0:TKD_LANES-1];
  reg [LLR_NOISE_W-1:0] ctx_noise[0:TKD_LANES-1];
  reg [LLR_SNR_W-1:0] ctx_snr_low[0:TKD_LANES-1];

  wire [TKD_EPOCH_W-1:0] c0_epoch = c0_token[TKD_SY_EPOCH_LSB+:TKD_EPOCH_W];
  wire [TKD_CLS_W-1:0] c0_cls = c0_token[TKD_SY_CLS_LSB+:TKD_CLS_W];
  wire [TKD_SY_FLAG_W-1:0] c0_flags = c0_token[TKD_SY_FLAG_LSB+:TKD_SY_FLAG_W];
  wire c0_token_valid = c0_valid && !c0_close;

  reg c1_new_epoch;
  reg c1_start;
  reg c1_symbol;
  reg c1_llr;
  reg c1_block_flag;
  reg c1_in_block;
  reg c1_boundary;
  reg c1_emit;
  reg [TKD_BURST_W-1:0] c1_burst;
  reg [TKD_SEQ_W-1:0] c1_first;
  reg [TKD_SEQ_W-1:0] c1_symbol_index;
  reg [TKD_SEQ_W-1:0] c1_symbol_next;
  reg [TKD_CLS_W-1:0] c1_cls;
  reg c1_llr_seen;
  reg [LLR_WIN_LOG2-1:0] c1_window_pos;
  reg [1:0] c1_windows;
  reg c1_parity;
  reg c1_window_end;
  reg c1_apply;
  reg [2:0] c1_count;
  reg [2*LLR_RADIUS_W-1:0] c1_r16;
  reg [3*LLR_RADIUS_W-1:0] c1_r32;
  reg [LLR_RADIUS_W-1:0] c1_r1;
  reg [LLR_RADIUS_W-1:0] c1_r2;
  reg [LLR_RADIUS_W-1:0] c1_r3;
  reg [LLR_TE_W-1:0] c1_te;
  reg [LLR_NOISE_W-1:0] c1_noise;
  reg [LLR_SNR_W-1:0] c1_snr_low;
  reg [TKD_EPOCH_W-1:0] c1_epoch;

  function [2:0] class_bits;
    input [TKD_CLS_W-1:0] cls;
    begin
      case (cls)
        TKD_CLS_BPSK: class_bits = 3'd1;
        TKD_CLS_QPSK: class_bits = 3'd2;
        TKD_CLS_8PSK: class_bits = 3'd3;
        TKD_CLS_16APSK: class_bits = 3'd4;
        TKD_CLS_32APSK: class_bits = 3'd5;
        TKD_CLS_16QAM: class_bits = 3'd4;
        TKD_CLS_64QAM: class_bits = 3'd6;
        default: class_bits = 3'd0;
      endcase
    end
  endfunction

  // c1: context step
  always @(*) begin
    c1_new_epoch = c0_token_valid && (!ctx_valid[c0_lane] || ctx_epoch[c0_lane] != c0_epoch);
    c1_start = c0_token_valid && (c1_new_epoch || ctx_start[c0_lane]);
    c1_symbol = !c0_flags[TKD_PF_MARK];
    c1_llr = c0_token_valid && c1_symbol && !c0_flags[TKD_PF_ACQ] && (class_bits(c0_cls) != 3'd0);
    c1_block_flag = c0_token_valid && c0_flags[TKD_PF_BLOCK];
    c1_boundary = c0_close || c0_flags[TKD_PF_BOUNDARY];
    c1_emit = c0_token_valid || (c0_valid && ctx_valid[c0_lane]);
    c1_epoch = c0_close ? ctx_epoch[c0_lane] : c0_epoch;

    c1_burst = c1_new_epoch ? {TKD_BURST_W{1'b0}} : ctx_burst[c0_lane];
    c1_symbol_index = c1_new_epoch ? {TKD_SEQ_W{1'b0}} : ctx_symbol[c0_lane];
    c1_first = c1_start ? c1_symbol_index : ctx_first[c0_lane];
    c1_symbol_next = c1_symbol_index + {{TKD_SEQ_W - 1{1'b0}}, c0_token_valid && c1_symbol};
    c1_in_block = !c1_start && ctx_block[c0_lane];
    c1_llr_seen = (!c1_start && ctx_llr_seen[c0_lane]) || c1_llr;
    c1_cls = c1_llr ? c0_cls : (c1_start ? TKD_CLS_NONE : ctx_cls[c0_lane]);

    c1_window_pos = c1_start ? {LLR_WIN_LOG2{1'b0}} : ctx_window_pos[c0_lane];
    c1_windows = c1_start ? 2'd0 : ctx_windows[c0_lane];
    c1_parity = !c1_start && ctx_parity[c0_lane];
    c1_window_end = c1_llr && (c1_window_pos == WINDOW_LAST);
    c1_apply = c1_llr && (c1_window_pos == {LLR_WIN_LOG2{1'b0}}) && c1_windows[1];
    c1_count = c1_llr ? class_bits(c0_cls) : 3'd0;

    c1_r16 = (c1_new_epoch || c1_block_flag) ? reg_llr_r16[c0_lane*2*LLR_RADIUS_W+:2*LLR_RADIUS_W]
        : ctx_r16[c0_lane];
    c1_r32 = (c1_new_epoch || c1_block_flag) ? reg_llr_r32[c0_lane*3*LLR_RADIUS_W+:3*LLR_RADIUS_W]
        : ctx_r32[c0_lane];
    if (c0_cls == TKD_CLS_32APSK) begin
      c1_r1 = c1_r32[0+:LLR_RADIUS_W];
      c1_r2 = c1_r32[LLR_RADIUS_W+:LLR_RADIUS_W];
      c1_r3 = c1_r32[2*LLR_RADIUS_W+:LLR_RADIUS_W];
    end else begin
      c1_r1 = c1_r16[0+:LLR_RADIUS_W];
      c1_r2 = c1_r16[LLR_RADIUS_W+:LLR_RADIUS_W];
      c1_r3 = {LLR_RADIUS_W{1'b0}};
    end

    c1_te = c1_start ? reg_llr_err_th : ctx_te[c0_lane];
    c1_noise = c1_start ? sch_llr_noise[c0_lane*LLR_NOISE_W+:LLR_NOISE_W] : ctx_noise[c0_lane];
    c1_snr_low = c1_start ? reg_llr_snr_low : ctx_snr_low[c0_lane];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= {TKD_LANES{1'b0}};
      ctx_parity <= {TKD_LANES{1'b0}};
      ctx_start <= {TKD_LANES{1'b0}};
      ctx_block <= {TKD_LANES{1'b0}};
      ctx_llr_seen <= {TKD_LANES{1'b0}};
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        ctx_epoch[lane] <= {TKD_EPOCH_W{1'b0}};
        ctx_burst[lane] <= {TKD_BURST_W{1'b0}};
        ctx_window_pos[lane] <= {LLR_WIN_LOG2{1'b0}};
        ctx_windows[lane] <= 2'd0;
      end
    end else if (c0_valid) begin
      if (c0_close) begin
        ctx_valid[c0_lane] <= 1'b0;
      end else begin
        ctx_valid[c0_lane] <= 1'b1;
        ctx_epoch[c0_lane] <= c0_epoch;
        ctx_start[c0_lane] <= c1_boundary;
        ctx_block[c0_lane] <= !c1_boundary && (c1_in_block || c1_block_flag);
        ctx_llr_seen[c0_lane] <= c1_llr_seen;
        ctx_burst[c0_lane] <= c1_burst + {{TKD_BURST_W - 1{1'b0}}, c1_boundary};
        ctx_window_pos[c0_lane] <= c1_window_pos + {{LLR_WIN_LOG2 - 1{1'b0}}, c1_llr};
        ctx_windows[c0_lane] <= c1_windows + {1'b0, c1_window_end && !c1_windows[1]};
        ctx_parity[c0_lane] <= c1_parity ^ c1_window_end;
      end
    end
  end

  always @(posedge clk) begin
    if (c0_token_valid) begin
      ctx_first[c0_lane] <= c1_first;
      ctx_symbol[c0_lane] <= c1_symbol_next;
      ctx_cls[c0_lane] <= c1_cls;
      ctx_r16[c0_lane] <= c1_r16;
      ctx_r32[c0_lane] <= c1_r32;
      ctx_te[c0_lane] <= c1_te;
      ctx_noise[c0_lane] <= c1_noise;
      ctx_snr_low[c0_lane] <= c1_snr_low;
      if (c1_start) begin
        ctx_gain[c0_lane] <= reg_llr_gain[c0_lane*LLR_GAIN_W+:LLR_GAIN_W];
        ctx_k16[c0_lane]  <= reg_llr_k16;
        ctx_k32[c0_lane]  <= reg_llr_k32;
      end
    end
  end

  // a close right after a boundary sends an empty burst
  wire [TKD_SEQ_W-1:0] close_first = ctx_start[c0_lane] ? ctx_symbol[c0_lane] : ctx_first[c0_lane];

  // p1: token into the demapper
  reg p1_valid;
  reg [SIDE_W-1:0] p1_side;
  reg [TKD_CLS_W-1:0] p1_cls;
  reg [TKD_SY_DATA_W-1:0] p1_re;
  reg [TKD_SY_DATA_W-1:0] p1_im;
  reg [TKD_SY_DEC_W-1:0] p1_label;
  reg [LLR_RADIUS_W-1:0] p1_r1;
  reg [LLR_RADIUS_W-1:0] p1_r2;
  reg [LLR_RADIUS_W-1:0] p1_r3;
  reg p1_init;
  reg [LLR_NOISE_W-1:0] p1_init_noise;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_init  <= 1'b0;
    end else begin
      p1_valid <= c0_valid && c1_emit;
      p1_init  <= c1_start;
    end
  end

  always @(posedge clk) begin
    p1_side[SD_LANE+:TKD_LANE_W] <= c0_lane;
    p1_side[SD_EPOCH+:TKD_EPOCH_W] <= c1_epoch;
    p1_side[SD_DISCARD] <= c1_new_epoch;
    p1_side[SD_START] <= c1_start;
    p1_side[SD_LLR] <= c1_llr;
    p1_side[SD_COUNT+:3] <= c1_count;
    p1_side[SD_FLUSH] <= c1_boundary;
    p1_side[SD_APPLY] <= c1_apply;
    p1_side[SD_WINDOW_END] <= c1_window_end;
    p1_side[SD_BLOCK] <= c1_in_block || c1_block_flag;
    p1_side[SD_CLS+:TKD_CLS_W] <= c1_cls;
    p1_side[SD_LABEL+:TKD_SY_DEC_W] <= c0_token[TKD_SY_DEC_LSB+:TKD_SY_DEC_W];
    p1_side[SD_SEQ+:TKD_SEQ_W] <= c0_token[TKD_SY_SEQ_LSB+:TKD_SEQ_W];
    p1_side[SD_BURST+:TKD_BURST_W] <= c0_close ? ctx_burst[c0_lane] : c1_burst;
    p1_side[SD_FIRST+:TKD_SEQ_W] <= c0_close ? close_first : c1_first;
    p1_side[SD_SYMBOLS+:TKD_RT_COUNT_W] <= c0_close
        ? ctx_symbol[c0_lane] - close_first : c1_symbol_next - c1_first;
    p1_side[SD_ACQ] <= c0_close ? !ctx_llr_seen[c0_lane] || ctx_start[c0_lane] : !c1_llr_seen;
    p1_side[SD_SNR_LOW+:LLR_SNR_W] <= c0_close ? ctx_snr_low[c0_lane] : c1_snr_low;
    p1_side[SD_NOISE+:LLR_NOISE_W] <= c1_noise;
    p1_side[SD_TE+:LLR_TE_W] <= c1_te;
    p1_side[SD_PARITY] <= c1_parity;
    p1_cls <= c0_cls;
    p1_re <= c0_token[TKD_SY_I_LSB+:TKD_SY_DATA_W];
    p1_im <= c0_token[TKD_SY_Q_LSB+:TKD_SY_DATA_W];
    p1_label <= c0_token[TKD_SY_DEC_LSB+:TKD_SY_DEC_W];
    p1_r1 <= c1_r1;
    p1_r2 <= c1_r2;
    p1_r3 <= c1_r3;
    p1_init_noise <= sch_llr_noise[c0_lane*LLR_NOISE_W+:LLR_NOISE_W];
  end

  // demapper
  wire q_valid;
  wire [SIDE_W-1:0] q_side;
  wire [LLR_Q_W-1:0] q_value;
  wire [2*LLR_Q_W-1:0] q_square;
  wire err_valid;
  wire [SIDE_W-1:0] err_side;
  wire [LLR_MON_ERR_W-1:0] err_value;
  wire err_near;
  wire ahead_valid;
  wire [SIDE_W-1:0] ahead_side;
  wire demap_valid;
  wire [SIDE_W-1:0] demap_side;
  wire [LLR_BITS_MAX*LLR_D16_W-1:0] demap_d16;

  tkd_llr_demap #(
      .SIDE_W(SIDE_W)
  ) u_demap (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p1_valid),
      .in_side(p1_side),
      .in_cls(p1_cls),
      .in_re(p1_re),
      .in_im(p1_im),
      .in_label(p1_label),
      .in_r1(p1_r1),
      .in_r2(p1_r2),
      .in_r3(p1_r3),
      .q_valid(q_valid),
      .q_side(q_side),
      .q_value(q_value),
      .q_square(q_square),
      .err_valid(err_valid),
      .err_side(err_side),
      .err_value(err_value),
      .err_near(err_near),
      .ahead_valid(ahead_valid),
      .ahead_side(ahead_side),
      .out_valid(demap_valid),
      .out_side(demap_side),
      .out_d16(demap_d16)
  );

  // lane settings for the window jobs
  reg [TKD_LANES*LLR_K_W-1:0] lane_k;
  reg [TKD_LANES*LLR_GAIN_W-1:0] lane_gain;

  always @(*) begin
    for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
      case (ctx_cls[lane])
        TKD_CLS_16APSK: lane_k[lane*LLR_K_W+:LLR_K_W] = ctx_k16[lane];
        TKD_CLS_32APSK: lane_k[lane*LLR_K_W+:LLR_K_W] = ctx_k32[lane];
        TKD_CLS_16QAM: lane_k[lane*LLR_K_W+:LLR_K_W] = LLR_K_16QAM;
        TKD_CLS_64QAM: lane_k[lane*LLR_K_W+:LLR_K_W] = LLR_K_64QAM;
        default: lane_k[lane*LLR_K_W+:LLR_K_W] = LLR_K_PSK;
      endcase
      lane_gain[lane*LLR_GAIN_W+:LLR_GAIN_W] = ctx_gain[lane];
    end
  end

  // m2m4 windows and their jobs
  wire p1_init_take = p1_valid && p1_init;
  wire job_recip_req;
  wire [LLR_NOISE_MANT_W-1:0] job_recip_x;
  wire job_recip_ack = job_recip_req && !p1_init_take;
  wire job_valid;
  wire [TKD_LANE_W-1:0] job_lane;
  wire [TAG_W-1:0] job_tag;
  wire [LLR_SCALE_W-1:0] job_scale;
  wire [LLR_SNR_W-1:0] job_snr;
  wire m2m4_overrun;

  wire recip_valid;
  wire [RECIP_TAG_W-1:0] recip_tag;
  wire recip_zero;
  wire [15:0] recip_mant;
  wire [5:0] recip_exp;

  tkd_llr_m2m4 u_m2m4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(q_valid),
      .in_lane(q_side[SD_LANE+:TKD_LANE_W]),
      .in_restart(q_side[SD_START]),
      .in_add(q_side[SD_LLR]),
      .in_window_end(q_side[SD_WINDOW_END]),
      .in_tag({q_side[SD_EPOCH+:TKD_EPOCH_W], q_side[SD_BURST+:TKD_BURST_W], q_side[SD_PARITY]}),
      .in_q(q_value),
      .in_q2(q_square),
      .lane_k(lane_k),
      .lane_gain(lane_gain),
      .recip_req(job_recip_req),
      .recip_x(job_recip_x),
      .recip_ack(job_recip_ack),
      .recip_valid(recip_valid && !recip_tag[TKD_LANE_W]),
      .recip_zero(recip_zero),
      .recip_mant(recip_mant),
      .recip_exp(recip_exp),
      .out_valid(job_valid),
      .out_lane(job_lane),
      .out_tag(job_tag),
      .out_scale(job_scale),
      .out_snr(job_snr),
      .m2m4_overrun(m2m4_overrun)
  );

  // reciprocal, a burst start has the fixed-latency slot and a job waits
  wire [LLR_NOISE_MANT_W-1:0] recip_x = p1_init_take
      ? p1_init_noise[0+:LLR_NOISE_MANT_W] : job_recip_x;
  wire [RECIP_TAG_W-1:0] recip_in_tag = {p1_init_take, p1_side[SD_LANE+:TKD_LANE_W]};

  tkd_recip #(
      .IN_W (LLR_NOISE_MANT_W),
      .TAG_W(RECIP_TAG_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p1_init_take || job_recip_ack),
      .in_x(recip_x),
      .in_tag(recip_in_tag),
      .out_valid(recip_valid),
      .out_tag(recip_tag),
      .out_zero(recip_zero),
      .out_mant(recip_mant),
      .out_exp(recip_exp)
  );

  // burst start scale, window results and the scale of each symbol. The scale is read one
  // stage ahead of the demapper output, so that its select and the product are in different
  // stages.
  wire [TKD_LANE_W-1:0] sc_lane = ahead_side[SD_LANE+:TKD_LANE_W];
  wire sc_due = ahead_valid && ahead_side[SD_APPLY];
  wire [LLR_SCALE_W-1:0] sc_scale;
  wire [LLR_SNR_W-1:0] sc_snr;
  wire sc_short;
  wire sc_ready;
  wire job_match = job_valid && ctx_valid[job_lane]
      && job_tag[TAG_W-1:1] == {ctx_epoch[job_lane], ctx_burst[job_lane]} && !ctx_start[job_lane];

  tkd_llr_scale u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .init_noise(p1_init_noise),
      .lane_gain(lane_gain),
      .recip_valid(recip_valid && recip_tag[TKD_LANE_W]),
      .recip_tag(recip_tag),
      .recip_zero(recip_zero),
      .recip_mant(recip_mant),
      .recip_exp(recip_exp),
      .job_match(job_match),
      .job_lane(job_lane),
      .job_parity(job_tag[0]),
      .job_scale(job_scale),
      .job_snr(job_snr),
      .sc_lane(sc_lane),
      .sc_due(sc_due),
      .sc_parity(ahead_side[SD_PARITY]),
      .sc_scale(sc_scale),
      .sc_snr(sc_snr),
      .sc_short(sc_short),
      .sc_ready(sc_ready)
  );

  reg [LLR_SCALE_W-1:0] sc_scale_s0;
  reg [LLR_SNR_W-1:0] sc_snr_s0;
  reg sc_short_s0;

  always @(posedge clk) begin
    sc_scale_s0 <= sc_scale;
    sc_snr_s0   <= sc_snr;
    sc_short_s0 <= sc_short;
  end

  // scale stage: d16 times S
  wire [TKD_LANE_W-1:0] out_lane = demap_side[SD_LANE+:TKD_LANE_W];
  reg sc_valid_s1;
  reg [SIDE_W-1:0] sc_side_s1;
  reg signed [LLR_D16_W+LLR_SCALE_W:0] sc_product_s1[0:LLR_BITS_MAX-1];
  reg [LLR_SNR_W-1:0] sc_snr_s1;
  reg sc_short_s1;
  reg sc_reclass_s1;
  reg [TKD_LANES-1:0] reclass_seen;
  integer bit_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_valid_s1 <= 1'b0;
    end else begin
      sc_valid_s1 <= demap_valid;
    end
  end

  always @(posedge clk) begin
    sc_side_s1 <= demap_side;
    for (bit_pos = 0; bit_pos < LLR_BITS_MAX; bit_pos = bit_pos + 1) begin
      sc_product_s1[bit_pos] <= $signed(demap_d16[bit_pos*LLR_D16_W+:LLR_D16_W]) *
          $signed({1'b0, sc_scale_s0});
    end
    sc_snr_s1 <= sc_snr_s0;
    sc_short_s1 <= sc_short_s0;
    sc_reclass_s1 <= reclass_seen[out_lane] || (llr_sch_req_valid
        && llr_sch_req[TKD_RQ_LANE_LSB+:TKD_LANE_W] == out_lane);
  end

  // requests seen in the open burst, cleared as its record passes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reclass_seen <= {TKD_LANES{1'b0}};
    end else begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        if (llr_sch_req_valid && llr_sch_req[TKD_RQ_LANE_LSB+:TKD_LANE_W] == lane[TKD_LANE_W-1:0]) begin
          reclass_seen[lane] <= 1'b1;
        end else if (demap_valid && demap_side[SD_FLUSH] && out_lane == lane[TKD_LANE_W-1:0]) begin
          reclass_seen[lane] <= 1'b0;
        end
      end
    end
  end

  // clamp stage: rnd(., 16) into -31 .. 31, and the record
  reg lm_valid_s2;
  reg [SIDE_W-1:0] lm_side_s2;
  reg [LLR_BITS_MAX*TKD_LLR_W-1:0] lm_llr_s2;
  reg [LLR_RECORD_W-1:0] lm_record_s2;
  reg signed [LLR_D16_W+LLR_SCALE_W:0] lm_rounded;
  reg [LLR_BITS_MAX*TKD_LLR_W-1:0] lm_llr;
  reg [LLR_RECORD_W-1:0] lm_record;
  reg lm_acq;
  reg lm_snr_low;

  always @(*) begin
    for (bit_pos = 0; bit_pos < LLR_BITS_MAX; bit_pos = bit_pos + 1) begin
      lm_rounded = (sc_product_s1[bit_pos] + 33'sd32768) >>> 16;
      if (lm_rounded > LLR_MAX) begin
        lm_llr[bit_pos*TKD_LLR_W+:TKD_LLR_W] = LLR_POSITIVE;
      end else if (lm_rounded < -LLR_MAX) begin
        lm_llr[bit_pos*TKD_LLR_W+:TKD_LLR_W] = LLR_NEGATIVE;
      end else begin
        lm_llr[bit_pos*TKD_LLR_W+:TKD_LLR_W] = lm_rounded[TKD_LLR_W-1:0];
      end
    end

    lm_acq = sc_side_s1[SD_ACQ];
    lm_snr_low = !lm_acq && ($signed(sc_snr_s1) < $signed(sc_side_s1[SD_SNR_LOW+:LLR_SNR_W]));
    lm_record = {LLR_RECORD_W{1'b0}};
    lm_record[TKD_RT_BURST_LSB+:TKD_BURST_W] = sc_side_s1[SD_BURST+:TKD_BURST_W];
    lm_record[TKD_RT_FIRST_LSB+:TKD_SEQ_W] = sc_side_s1[SD_FIRST+:TKD_SEQ_W];
    lm_record[TKD_RT_COUNT_LSB+:TKD_RT_COUNT_W] = sc_side_s1[SD_SYMBOLS+:TKD_RT_COUNT_W];
    lm_record[TKD_RT_SNR_LSB+:TKD_RT_SNR_W] = lm_acq ? {TKD_RT_SNR_W{1'b0}} : sc_snr_s1;
    lm_record[TKD_RT_CLS_LSB+:TKD_CLS_W] = lm_acq ? TKD_CLS_NONE : sc_side_s1[SD_CLS+:TKD_CLS_W];
    lm_record[TKD_RT_FLAG_LSB+TKD_RT_FLAG_ACQ] = lm_acq;
    lm_record[TKD_RT_FLAG_LSB+TKD_RT_FLAG_SNR_LOW] = lm_snr_low;
    lm_record[TKD_RT_FLAG_LSB+TKD_RT_FLAG_RECLASS] = sc_reclass_s1;
    lm_record[TKD_RT_FLAG_LSB+TKD_RT_FLAG_SHORT] = !lm_acq && sc_short_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lm_valid_s2 <= 1'b0;
    end else begin
      lm_valid_s2 <= sc_valid_s1;
    end
  end

  always @(posedge clk) begin
    lm_side_s2   <= sc_side_s1;
    lm_llr_s2    <= lm_llr;
    lm_record_s2 <= lm_record;
  end

  // packer and beat queue
  wire pack_overflow;

  tkd_llr_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lm_valid_s2),
      .in_lane(lm_side_s2[SD_LANE+:TKD_LANE_W]),
      .in_epoch(lm_side_s2[SD_EPOCH+:TKD_EPOCH_W]),
      .in_discard(lm_side_s2[SD_DISCARD]),
      .in_count(lm_side_s2[SD_COUNT+:3]),
      .in_llr(lm_llr_s2),
      .in_flush(lm_side_s2[SD_FLUSH]),
      .in_record(lm_record_s2),
      .llr_dma_valid(llr_dma_valid),
      .llr_dma_beat(llr_dma_beat),
      .pack_overflow(pack_overflow)
  );

  // overflows and overrun are watched by the bound checker
  wire llr_unused = ^{c0_token[TKD_SY_LANE_LSB+:TKD_LANE_W], m2m4_overrun, pack_overflow, input_overflow, sc_ready};

  // quality monitor
  tkd_llr_monitor u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(err_valid),
      .in_lane(err_side[SD_LANE+:TKD_LANE_W]),
      .in_restart(err_side[SD_DISCARD] || err_side[SD_BLOCK]),
      .in_active(err_side[SD_LLR] && !err_side[SD_BLOCK]),
      .in_cls(err_side[SD_CLS+:TKD_CLS_W]),
      .in_label(err_side[SD_LABEL+:TKD_SY_DEC_W]),
      .in_err(err_value),
      .in_near(err_near),
      .in_seq(err_side[SD_SEQ+:TKD_SEQ_W]),
      .in_epoch(err_side[SD_EPOCH+:TKD_EPOCH_W]),
      .in_noise(err_side[SD_NOISE+:LLR_NOISE_W]),
      .in_te(err_side[SD_TE+:LLR_TE_W]),
      .llr_sch_req_valid(llr_sch_req_valid),
      .llr_sch_req(llr_sch_req)
  );

endmodule
