// command opcodes on sch_cap_cmd_op
localparam TKD_CAP_OP_W = 3;
localparam [2:0] TKD_CAP_OP_RESTART = 3'd0;
localparam [2:0] TKD_CAP_OP_DEMOD = 3'd1;
localparam [2:0] TKD_CAP_OP_BND = 3'd2;
localparam [2:0] TKD_CAP_OP_BLOCK = 3'd3;
localparam [2:0] TKD_CAP_OP_RESUME = 3'd4;
localparam [2:0] TKD_CAP_OP_END = 3'd5;
localparam [2:0] TKD_CAP_OP_RESET = 3'd6;
localparam [2:0] TKD_CAP_OP_RING = 3'd7;

// boundary kinds on sch_cap_cmd_kind
localparam TKD_CAP_KIND_W = 2;
localparam [1:0] TKD_CAP_KIND_COMMIT = 2'd0;
localparam [1:0] TKD_CAP_KIND_PAUSE = 2'd1;
localparam [1:0] TKD_CAP_KIND_END = 2'd2;

// lane phases
localparam TKD_CAP_PHASE_W = 3;
localparam [2:0] TKD_CAP_PHASE_IDLE = 3'd0;
localparam [2:0] TKD_CAP_PHASE_CAPTURE = 3'd1;
localparam [2:0] TKD_CAP_PHASE_SKIP = 3'd2;
localparam [2:0] TKD_CAP_PHASE_RUN = 3'd3;
localparam [2:0] TKD_CAP_PHASE_STOP = 3'd4;
localparam [2:0] TKD_CAP_PHASE_RESET = 3'd5;

// ring fields
localparam TKD_CAP_BASE_W = 5;
localparam TKD_CAP_QUOTA_W = 6;
localparam TKD_CAP_UNITS = TKD_RING_UNITS;

// prefetch fifo and credit, in samples
localparam TKD_CAP_FIFO_LOG2 = 4;
localparam TKD_CAP_FIFO_DEPTH = 16;
localparam TKD_CAP_CREDIT_W = 5;
localparam TKD_CAP_BACKLOG_W = 16;
