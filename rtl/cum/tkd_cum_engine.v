module tkd_cum_engine (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job,
    abort,
    result_valid,
    result,
    node_addr,
    node,
    recip_req,
    recip_x,
    recip_ack,
    recip_valid,
    recip_mant,
    recip_exp,
    blk_closed,
    blk_short,
    blk_epoch,
    blk_ncode,
    blk_shift,
    blk_floor,
    blk_fcode,
    blk_gain,
    blk_dcode,
    blk_rate,
    blk_eqg_mant,
    blk_eqg_exp,
    sum_lane,
    sum_term,
    sum_hi,
    sum_lo,
    sum_carry
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cum_defs.vh"

  localparam M = CUM_MANT_W;
  localparam V = CUM_VAL_W;
  localparam R = CUM_REG_W;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_CHECK = 3'd1;
  localparam [STATE_W-1:0] ST_RUN = 3'd2;
  localparam [STATE_W-1:0] ST_CONVERT = 3'd3;
  localparam [STATE_W-1:0] ST_GAIN = 3'd4;
  localparam [STATE_W-1:0] ST_WALK_READ = 3'd5;
  localparam [STATE_W-1:0] ST_WALK_STEP = 3'd6;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd7;

  // fixed registers and constants
  localparam [R-1:0] REG_C21S = 6'd45;
  localparam [R-1:0] REG_FEATURE = 6'd46;
  localparam [R-1:0] REG_CONST = 6'd57;
  localparam NOISE_DELAY = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire job_valid;
  output wire job_ready;
  input wire [TKD_CUJ_W-1:0] job;
  input wire abort;
  output reg result_valid;
  output reg [TKD_CMR_W-1:0] result;
  output reg [CUM_NODE_ADDR_W-1:0] node_addr;
  input wire [TKD_NODE_W-1:0] node;
  output reg recip_req;
  output reg [CUM_RECIP_IN_W-1:0] recip_x;
  input wire recip_ack;
  input wire recip_valid;
  input wire [M-1:0] recip_mant;
  input wire [CUM_RECIP_EXP_W-1:0] recip_exp;
  input wire [TKD_LANES-1:0] blk_closed;
  input wire [TKD_LANES-1:0] blk_short;
  input wire [TKD_LANES*TKD_EPOCH_W-1:0] blk_epoch;
  input wire [TKD_LANES*CUM_NCODE_W-1:0] blk_ncode;
  input wire [TKD_LANES*CUM_SHIFT_W-1:0] blk_shift;
  input wire [TKD_LANES*CUM_FLOOR_W-1:0] blk_floor;
  input wire [TKD_LANES*CUM_FCODE_W-1:0] blk_fcode;
  input wire [TKD_LANES*CUM_GAIN_W-1:0] blk_gain;
  input wire [TKD_LANES*TKD_DCODE_W-1:0] blk_dcode;
  input wire [TKD_LANES*CUM_RATE_W-1:0] blk_rate;
  input wire [TKD_LANES*TKD_EQG_MANT_W-1:0] blk_eqg_mant;
  input wire [TKD_LANES*TKD_EQG_EXP_W-1:0] blk_eqg_exp;
  output wire [TKD_LANE_W-1:0] sum_lane;
  output wire [3:0] sum_term;
  input wire [CUM_HALF_W-1:0] sum_hi;
  input wire [CUM_HALF_W-1:0] sum_lo;
  input wire sum_carry;

  integer index;

  reg [STATE_W-1:0] state;

  // job in hand
  reg [TKD_LANE_W-1:0] job_lane;
  reg [TKD_EPOCH_W-1:0] job_epoch;
  reg job_bank;
  reg job_active;

  wire job_take = job_valid && job_ready;
  wire abort_take = abort && job_active;

  // noise level of the job lane
  wire [M-1:0] level_value;
  wire [CUM_XEXP_W-1:0] level_exp;
  wire [M:0] step_value;
  reg [2:0] noise_wait;
  wire noise_ready = noise_wait == NOISE_DELAY;

  tkd_cum_noise u_noise (
      .clk(clk),
      .floor_value(blk_floor[job_lane*CUM_FLOOR_W+:CUM_FLOOR_W]),
      .fcode(blk_fcode[job_lane*CUM_FCODE_W+:CUM_FCODE_W]),
      .gain(blk_gain[job_lane*CUM_GAIN_W+:CUM_GAIN_W]),
      .dcode(blk_dcode[job_lane*TKD_DCODE_W+:TKD_DCODE_W]),
      .rate(blk_rate[job_lane*CUM_RATE_W+15+:CUM_RATE_W-15]),
      .level_value(level_value),
      .level_exp(level_exp),
      .step_value(step_value)
  );

  wire [CUM_NCODE_W-1:0] job_ncode = blk_ncode[job_lane*CUM_NCODE_W+:CUM_NCODE_W];
  wire [CUM_SHIFT_W-1:0] job_shift = blk_shift[job_lane*CUM_SHIFT_W+:CUM_SHIFT_W];
  wire [TKD_EQG_MANT_W-1:0] job_eqg_mant = blk_eqg_mant[job_lane*TKD_EQG_MANT_W+:TKD_EQG_MANT_W];
  wire [TKD_EQG_EXP_W-1:0] job_eqg_exp = blk_eqg_exp[job_lane*TKD_EQG_EXP_W+:TKD_EQG_EXP_W];

  // program and issue
  reg [CUM_PC_W-1:0] pc;
  reg [CUM_INSTR_W-1:0] ir;
  wire [CUM_INSTR_W-1:0] rom_instr;

  tkd_cum_program u_program (
      .addr (state == ST_RUN ? pc : {CUM_PC_W{1'b0}}),
      .instr(rom_instr)
  );

  wire [CUM_OP_W-1:0] ir_op = ir[3*R+:CUM_OP_W];
  wire [R-1:0] ir_dst = ir[2*R+:R];
  wire [R-1:0] ir_a = ir[R+:R];
  wire [R-1:0] ir_b = ir[0+:R];

  reg [V-1:0] regs[0:REG_CONST-1];
  reg [CUM_REGS-1:0] busy;

  function [V-1:0] read_reg;
    input [R-1:0] addr;
    begin
      case (addr)
        6'd57: read_reg = {8'd0, 16'd2};
        6'd58: read_reg = {8'd0, 16'd3};
        6'd59: read_reg = {8'd0, 16'd9};
        6'd60: read_reg = {8'd0, 16'd12};
        6'd61: read_reg = {8'd0, 16'd15};
        6'd62: read_reg = {8'd0, 16'd30};
        6'd63: read_reg = {8'd0, 16'd35};
        default: read_reg = regs[addr];
      endcase
    end
  endfunction

  function is_busy;
    input [R-1:0] addr;
    begin
      is_busy = busy[addr];
    end
  endfunction

  wire [V-1:0] value_a = read_reg(ir_a);
  wire [V-1:0] value_b = read_reg(ir_b);
  wire a_ready = !is_busy(ir_a);
  wire b_ready = !is_busy(ir_b);
  wire dst_ready = !is_busy(ir_dst);

  // reciprocal request and result
  reg recip_wait;
  reg recip_have;
  reg [M-1:0] recip_mant_q;
  reg [CUM_RECIP_EXP_W-1:0] recip_exp_q;

  reg issue;
  reg issue_mul;
  reg issue_add;
  reg issue_raw;
  reg reject;
  reg finish_program;

  always @(*) begin
    issue = 1'b0;
    issue_mul = 1'b0;
    issue_add = 1'b0;
    issue_raw = 1'b0;
    reject = 1'b0;
    finish_program = 1'b0;
    if (state == ST_RUN && !abort_take) begin
      case (ir_op)
        CUM_OP_MUL: begin
          issue = a_ready && b_ready && dst_ready;
          issue_mul = issue;
        end
        CUM_OP_ADD, CUM_OP_SUB: begin
          issue = a_ready && b_ready && dst_ready;
          issue_add = issue;
        end
        CUM_OP_RAW: begin
          issue = dst_ready && (ir_a < {1'b0, CUM_SRC_NOISE} || noise_ready);
          issue_add = issue;
          issue_raw = issue;
        end
        CUM_OP_CHK: begin
          issue = a_ready;
          reject = issue && (value_a[M-1] || value_a[M-1:0] == {M{1'b0}});
        end
        CUM_OP_RQ: begin
          issue = a_ready && !recip_req && !recip_wait;
        end
        CUM_OP_RR: begin
          issue = a_ready && dst_ready && recip_have;
          issue_add = issue;
          issue_raw = issue;
        end
        default: begin
          finish_program = busy == {CUM_REGS{1'b0}};
        end
      endcase
    end
  end

  // raw operands: sums, noise terms and the reciprocal
  assign sum_lane = job_lane;
  assign sum_term = ir_a[3:0];

  reg [CUM_PROD_W-1:0] raw_value;
  reg [CUM_XEXP_W-1:0] raw_exp;
  reg [CUM_XEXP_W-1:0] moment_shift;
  reg [CUM_XEXP_W-1:0] block_scale;

  // a moment of order k carries the block shift k times
  always @(*) begin
    case (ir_a[3:0])
      CUM_T_P2_RE, CUM_T_P2_IM, CUM_T_Q: begin
        moment_shift = 10'd23;
        block_scale  = {6'd0, job_shift, 1'b0};
      end
      CUM_T_P6_RE, CUM_T_P6_IM, CUM_T_Q3: begin
        moment_shift = 10'd19;
        block_scale  = {5'd0, job_shift, 2'b00} + {6'd0, job_shift, 1'b0};
      end
      CUM_T_P8_RE, CUM_T_P8_IM: begin
        moment_shift = 10'd17;
        block_scale  = {4'd0, job_shift, 3'b000};
      end
      // four lag products a symbol
      CUM_T_L2: begin
        moment_shift = 10'd25;
        block_scale  = {5'd0, job_shift, 2'b00};
      end
      CUM_T_L4: begin
        moment_shift = 10'd22;
        block_scale  = {4'd0, job_shift, 3'b000};
      end
      default: begin
        moment_shift = 10'd21;
        block_scale  = {5'd0, job_shift, 2'b00};
      end
    endcase
    if (ir_op == CUM_OP_RR) begin
      raw_value = {16'd0, recip_mant_q};
      raw_exp = -{{CUM_XEXP_W - CUM_EXP_W{value_a[V-1]}}, value_a[V-1:M]}
          - {4'd0, recip_exp_q};
    end else if (ir_a == {1'b0, CUM_SRC_NOISE}) begin
      raw_value = {16'd0, level_value};
      raw_exp = level_exp;
    end else if (ir_a == {1'b0, CUM_SRC_RATE}) begin
      raw_value = {15'd0, step_value};
      raw_exp = -10'sd14;
    end else if (ir_a == {1'b0, CUM_SRC_EQG}) begin
      raw_value = {16'd0, job_eqg_mant};
      raw_exp = {4'd0, job_eqg_exp} - 10'sd40;
    end else begin
      raw_value = {sum_hi + {{CUM_HALF_W - 1{1'b0}}, sum_carry}, sum_lo};
      raw_exp = -moment_shift - {8'd0, job_ncode} - block_scale;
    end
  end

  // operand registers in front of the units
  reg op_mul_valid;
  reg op_add_valid;
  reg op_raw;
  reg op_sub;
  reg [R-1:0] op_dst;
  reg [V-1:0] op_a;
  reg [V-1:0] op_b;
  reg [CUM_PROD_W-1:0] op_raw_value;
  reg [CUM_XEXP_W-1:0] op_raw_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_mul_valid <= 1'b0;
      op_add_valid <= 1'b0;
    end else begin
      op_mul_valid <= issue_mul;
      op_add_valid <= issue_add;
    end
  end

  always @(posedge clk) begin
    op_raw <= issue_raw;
    op_sub <= ir_op == CUM_OP_SUB;
    op_dst <= ir_dst;
    op_a <= value_a;
    op_b <= value_b;
    op_raw_value <= raw_value;
    op_raw_exp <= raw_exp;
  end

  wire mul_valid;
  wire [R-1:0] mul_dst;
  wire [V-1:0] mul_value;
  wire add_valid;
  wire [R-1:0] add_dst;
  wire [V-1:0] add_value;

  tkd_cum_mul u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(op_mul_valid),
      .in_dst(op_dst),
      .in_a(op_a),
      .in_b(op_b),
      .out_valid(mul_valid),
      .out_dst(mul_dst),
      .out_value(mul_value)
  );

  tkd_cum_add u_add (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(op_add_valid),
      .in_dst(op_dst),
      .in_raw(op_raw),
      .in_sub(op_sub),
      .in_a(op_a),
      .in_b(op_b),
      .in_raw_value(op_raw_value),
      .in_raw_exp(op_raw_exp),
      .out_valid(add_valid),
      .out_dst(add_dst),
      .out_value(add_value)
  );

  // register file writes and busy bits
  always @(posedge clk) begin
    if (mul_valid) begin
      regs[mul_dst] <= mul_value;
    end
    if (add_valid) begin
      regs[add_dst] <= add_value;
    end
  end

  wire writes_dst = issue_mul || issue_add;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= {CUM_REGS{1'b0}};
    end else begin
      for (index = 0; index < CUM_REGS; index = index + 1) begin
        if ((mul_valid && mul_dst == index[R-1:0]) || (add_valid && add_dst == index[R-1:0])) begin
          busy[index] <= 1'b0;
        end else if (writes_dst && ir_dst == index[R-1:0]) begin
          busy[index] <= 1'b1;
        end
      end
    end
  end

  wire units_idle = busy == {CUM_REGS{1'b0}} && !op_mul_valid && !op_add_valid;

  // reciprocal port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_req <= 1'b0;
      recip_wait <= 1'b0;
      recip_have <= 1'b0;
    end else begin
      if (issue && ir_op == CUM_OP_RQ) begin
        recip_req <= 1'b1;
      end else if (recip_ack) begin
        recip_req <= 1'b0;
      end
      if (recip_req && recip_ack) begin
        recip_wait <= 1'b1;
      end else if (recip_valid) begin
        recip_wait <= 1'b0;
      end
      if (recip_valid && job_active && !abort_take) begin
        recip_have <= 1'b1;
      end else if (job_take || (issue && ir_op == CUM_OP_RR)) begin
        recip_have <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue && ir_op == CUM_OP_RQ) begin
      recip_x <= {{CUM_RECIP_IN_W - M{1'b0}}, value_a[M-1:0]};
    end
    if (recip_valid) begin
      recip_mant_q <= recip_mant;
      recip_exp_q  <= recip_exp;
    end
  end

  // features in Q4.12
  function [TKD_FEAT_W-1:0] to_feature;
    input [V-1:0] value;
    reg [M-1:0] mant;
    reg [CUM_XEXP_W-1:0] shift;
    reg [M+1:0] wide;
    begin
      mant  = value[M-1:0];
      shift = {{CUM_XEXP_W - CUM_EXP_W{value[V-1]}}, value[V-1:M]} + 10'sd12;
      wide  = {mant[M-1], mant[M-1], mant} << 1;
      if (mant == {M{1'b0}}) begin
        to_feature = {TKD_FEAT_W{1'b0}};
      end else if ($signed(shift) >= 10'sd2) begin
        to_feature = mant[M-1] ? 16'h8000 : 16'h7fff;
      end else if (shift == 10'sd1) begin
        if (wide[M+1] != wide[M-1]) begin
          to_feature = mant[M-1] ? 16'h8000 : 16'h7fff;
        end else begin
          to_feature = wide[M-1:0];
        end
      end else if ($signed(shift) <= -10'sd16) begin
        to_feature = {TKD_FEAT_W{mant[M-1]}};
      end else begin
        to_feature = $signed(mant) >>> (-shift);
      end
    end
  endfunction

  reg [TKD_FEAT_W-1:0] feature[0:TKD_FEAT_COUNT-1];

  always @(posedge clk) begin
    if (state == ST_CONVERT) begin
      for (index = 0; index < TKD_FEAT_COUNT; index = index + 1) begin
        feature[index] <= to_feature(regs[REG_FEATURE+index[R-1:0]]);
      end
    end
  end

  // noise field from the noise-to-signal ratio
  wire [V-1:0] nsr = regs[REG_FEATURE+{2'b00, TKD_FEAT_NSR}];
  wire [CUM_XEXP_W-1:0] nsr_exp = {{CUM_XEXP_W - CUM_EXP_W{nsr[V-1]}}, nsr[V-1:M]} + 10'sd31;
  reg [TKD_CMR_NOISE_MANT_W-1:0] noise_mant;
  reg [TKD_CMR_NOISE_EXP_W-1:0] noise_exp;

  always @(posedge clk) begin
    if (state == ST_CONVERT) begin
      if (nsr[M-1] || nsr[M-1:0] == {M{1'b0}} || $signed(nsr_exp) < 10'sd0) begin
        noise_mant <= {TKD_CMR_NOISE_MANT_W{1'b0}};
        noise_exp  <= {TKD_CMR_NOISE_EXP_W{1'b0}};
      end else if ($signed(nsr_exp) > 10'sd63) begin
        noise_mant <= {TKD_CMR_NOISE_MANT_W{1'b1}};
        noise_exp  <= {TKD_CMR_NOISE_EXP_W{1'b1}};
      end else begin
        noise_mant <= {nsr[M-2:0], 1'b0};
        noise_exp  <= nsr_exp[TKD_CMR_NOISE_EXP_W-1:0];
      end
    end
  end

  // gain 1 / sqrt(c21s) in U2.14
  wire [V-1:0] c21s = regs[REG_C21S];
  wire c21s_odd = c21s[M];
  wire [7:0] gain_index = c21s_odd ? c21s[M-2:M-9] : c21s[M-1:M-8];
  wire [CUM_XEXP_W-1:0] gain_half = {{CUM_XEXP_W - CUM_EXP_W + 1{c21s[V-1]}}, c21s[V-1:M+1]};
  wire [CUM_XEXP_W-1:0] gain_shift = gain_half + 10'sd8;
  reg [CUM_XEXP_W-1:0] gain_shift_q;
  reg [7:0] gain_index_q;
  wire [15:0] gain_table;
  reg [TKD_CMR_GAIN_W-1:0] gain;
  reg [31:0] gain_wide;

  tkd_cum_rsqrt_rom u_rsqrt (
      .addr(gain_index_q),
      .data(gain_table)
  );

  always @(posedge clk) begin
    if (state == ST_CONVERT) begin
      gain_index_q <= gain_index;
      gain_shift_q <= gain_shift;
    end
  end

  always @(*) begin
    gain_wide = {16'd0, gain_table};
    if ($signed(gain_shift_q) >= 10'sd16) begin
      gain_wide = 32'd0;
    end else if ($signed(gain_shift_q) >= 10'sd0) begin
      gain_wide = {16'd0, gain_table} >> gain_shift_q[3:0];
    end else if ($signed(gain_shift_q) > -10'sd16) begin
      gain_wide = {16'd0, gain_table} << (-gain_shift_q);
    end else begin
      gain_wide = 32'hffff_ffff;
    end
    gain = gain_wide[31:16] != 16'd0 ? 16'hffff : gain_wide[15:0];
  end

  reg [TKD_CMR_GAIN_W-1:0] gain_q;

  always @(posedge clk) begin
    if (state == ST_GAIN) begin
      gain_q <= gain;
    end
  end

  // tree walk
  reg [TKD_NODE_IDX_W-1:0] walk_node;
  reg [5:0] walk_visits;

  wire [TKD_NODE_THR_W-1:0] node_threshold = node[TKD_NODE_THR_LSB+:TKD_NODE_THR_W];
  wire [TKD_NODE_FEAT_W-1:0] node_feature = node[TKD_NODE_FEAT_LSB+:TKD_NODE_FEAT_W];
  wire [TKD_FEAT_W-1:0] walk_value = node_feature < TKD_FEAT_COUNT[TKD_NODE_FEAT_W-1:0] ? feature[node_feature]
      : {TKD_FEAT_W{1'b0}};
  wire walk_true = $signed(walk_value) >= $signed(node_threshold);
  wire [TKD_NODE_CHILD_W-1:0] walk_target = walk_true ? node[TKD_NODE_HI_LSB+:TKD_NODE_CHILD_W]
      : node[TKD_NODE_LO_LSB+:TKD_NODE_CHILD_W];
  wire walk_leaf = walk_target[TKD_NODE_LEAF_BIT];
  wire walk_limit = walk_visits == CUM_WALK_MAX[5:0];
  wire [TKD_CLS_W-1:0] walk_class = walk_target[TKD_CLS_W-1:0];
  wire walk_known = walk_class >= TKD_CLS_BPSK && walk_class <= TKD_CLS_64QAM;

  // results
  reg finish;
  reg [TKD_CLS_W-1:0] finish_cls;
  reg [TKD_CMR_STATUS_W-1:0] finish_status;
  reg finish_fields;

  always @(*) begin
    finish = 1'b0;
    finish_cls = TKD_CLS_REJECT;
    finish_status = TKD_CMS_ABORT;
    finish_fields = 1'b0;
    if (abort_take) begin
      finish = 1'b1;
    end else if (state == ST_CHECK) begin
      if (!blk_closed[job_lane]
          || blk_epoch[job_lane*TKD_EPOCH_W+:TKD_EPOCH_W] != job_epoch) begin
        finish = 1'b1;
      end else if (blk_short[job_lane]) begin
        finish = 1'b1;
        finish_status = TKD_CMS_SHORT;
      end
    end else if (state == ST_DRAIN && job_active && units_idle) begin
      finish = 1'b1;
      finish_status = TKD_CMS_REJECT;
    end else if (state == ST_WALK_STEP && (walk_leaf || walk_limit)) begin
      finish = 1'b1;
      finish_fields = 1'b1;
      if (walk_leaf && walk_known) begin
        finish_cls = walk_class;
        finish_status = TKD_CMS_OK;
      end else begin
        finish_status = TKD_CMS_REJECT;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= finish;
    end
  end

  always @(posedge clk) begin
    result <= {TKD_CMR_W{1'b0}};
    result[TKD_CMR_CLS_LSB+:TKD_CLS_W] <= finish_cls;
    result[TKD_CMR_STATUS_LSB+:TKD_CMR_STATUS_W] <= finish_status;
    result[TKD_CMR_EPOCH_LSB+:TKD_EPOCH_W] <= job_epoch;
    result[TKD_CMR_LANE_LSB+:TKD_LANE_W] <= job_lane;
    if (finish_fields) begin
      result[TKD_CMR_NOISE_MANT_LSB+:TKD_CMR_NOISE_MANT_W] <= noise_mant;
      result[TKD_CMR_NOISE_EXP_LSB+:TKD_CMR_NOISE_EXP_W] <= noise_exp;
      result[TKD_CMR_GAIN_LSB+:TKD_CMR_GAIN_W] <= gain_q;
      result[TKD_CMR_LEAF_LSB+:TKD_CMR_LEAF_W] <= walk_node;
    end
  end

  // state
  wire recip_idle = !recip_req && !recip_wait;
  assign job_ready = state == ST_IDLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      job_active <= 1'b0;
      noise_wait <= 3'd0;
      pc <= {CUM_PC_W{1'b0}};
      ir <= {CUM_INSTR_W{1'b0}};
      walk_node <= {TKD_NODE_IDX_W{1'b0}};
      walk_visits <= 6'd0;
      node_addr <= {CUM_NODE_ADDR_W{1'b0}};
      job_lane <= {TKD_LANE_W{1'b0}};
      job_epoch <= {TKD_EPOCH_W{1'b0}};
      job_bank <= 1'b0;
    end else begin
      if (job_take) begin
        job_lane <= job[TKD_CUJ_LANE_LSB+:TKD_LANE_W];
        job_epoch <= job[TKD_CUJ_EPOCH_LSB+:TKD_EPOCH_W];
        job_bank <= job[TKD_CUJ_BANK_LSB];
        job_active <= 1'b1;
      end else if (finish) begin
        job_active <= 1'b0;
      end
      if (state == ST_IDLE) begin
        noise_wait <= 3'd0;
      end else if (!noise_ready) begin
        noise_wait <= noise_wait + 3'd1;
      end
      if (state != ST_RUN) begin
        pc <= {{CUM_PC_W - 1{1'b0}}, 1'b1};
        ir <= rom_instr;
      end else if (issue) begin
        pc <= pc + 1'b1;
        ir <= rom_instr;
      end
      case (state)
        ST_IDLE: begin
          if (job_take) begin
            state <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          state <= finish ? ST_DRAIN : ST_RUN;
        end
        ST_RUN: begin
          if (abort_take || reject) begin
            state <= ST_DRAIN;
          end else if (finish_program) begin
            state <= ST_CONVERT;
          end
        end
        ST_CONVERT: begin
          state <= abort_take ? ST_DRAIN : ST_GAIN;
        end
        ST_GAIN: begin
          node_addr <= {job_bank, {TKD_NODE_IDX_W{1'b0}}};
          walk_node <= {TKD_NODE_IDX_W{1'b0}};
          walk_visits <= 6'd1;
          state <= abort_take ? ST_DRAIN : ST_WALK_READ;
        end
        ST_WALK_READ: begin
          state <= abort_take ? ST_DRAIN : ST_WALK_STEP;
        end
        ST_WALK_STEP: begin
          if (finish) begin
            state <= ST_DRAIN;
          end else begin
            node_addr <= {job_bank, walk_target[TKD_NODE_IDX_W-1:0]};
            walk_node <= walk_target[TKD_NODE_IDX_W-1:0];
            walk_visits <= walk_visits + 6'd1;
            state <= ST_WALK_READ;
          end
        end
        default: begin
          if (!job_active && !finish && units_idle && recip_idle && !recip_valid) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

endmodule
