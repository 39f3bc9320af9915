// pages, address bits [15:12] select the page
localparam TKD_REG_PAGE_LSB = 12;
localparam TKD_REG_PAGE_W = 4;
localparam TKD_REG_LANE_BASE = 16'h1000;
localparam TKD_REG_LANE_STRIDE = 16'h1000;

// identification
localparam TKD_REG_ID = 16'h0000;
localparam [31:0] TKD_REG_ID_RST = 32'h544B_4430;
localparam TKD_REG_ID_VALUE_LSB = 0;
localparam TKD_REG_ID_VALUE_W = 32;

localparam TKD_REG_VERSION = 16'h0004;
localparam [31:0] TKD_REG_VERSION_RST = 32'h0000_0100;
localparam TKD_REG_VERSION_MINOR_LSB = 0;
localparam TKD_REG_VERSION_MINOR_W = 8;
localparam TKD_REG_VERSION_MAJOR_LSB = 8;
localparam TKD_REG_VERSION_MAJOR_W = 8;

localparam TKD_REG_CONFIG = 16'h0008;
localparam [31:0] TKD_REG_CONFIG_RST = 32'h2010_4008;
localparam TKD_REG_CONFIG_LANES_LSB = 0;
localparam TKD_REG_CONFIG_LANES_W = 4;
localparam TKD_REG_CONFIG_SLOTS_LSB = 8;
localparam TKD_REG_CONFIG_SLOTS_W = 7;
localparam TKD_REG_CONFIG_DETECTIONS_LSB = 16;
localparam TKD_REG_CONFIG_DETECTIONS_W = 5;
localparam TKD_REG_CONFIG_NODES_LSB = 24;
localparam TKD_REG_CONFIG_NODES_W = 6;

// sample time
localparam TKD_REG_TIME_LO = 16'h0010;
localparam [31:0] TKD_REG_TIME_LO_RST = 32'h0000_0000;
localparam TKD_REG_TIME_LO_VALUE_LSB = 0;
localparam TKD_REG_TIME_LO_VALUE_W = 32;

localparam TKD_REG_TIME_HI = 16'h0014;
localparam [31:0] TKD_REG_TIME_HI_RST = 32'h0000_0000;
localparam TKD_REG_TIME_HI_VALUE_LSB = 0;
localparam TKD_REG_TIME_HI_VALUE_W = 32;

// interrupt
localparam TKD_REG_INT_STATUS = 16'h0020;
localparam [31:0] TKD_REG_INT_STATUS_RST = 32'h0000_0000;
localparam TKD_REG_INT_STATUS_LANE_LSB = 0;
localparam TKD_REG_INT_STATUS_LANE_W = 8;
localparam TKD_REG_INT_STATUS_PSD_LSB = 8;
localparam TKD_REG_INT_STATUS_PSD_W = 1;

localparam TKD_REG_INT_ENABLE = 16'h0024;
localparam [31:0] TKD_REG_INT_ENABLE_RST = 32'h0000_0000;
localparam TKD_REG_INT_ENABLE_LANE_LSB = 0;
localparam TKD_REG_INT_ENABLE_LANE_W = 8;
localparam TKD_REG_INT_ENABLE_PSD_LSB = 8;
localparam TKD_REG_INT_ENABLE_PSD_W = 1;

// tkd_psd settings
localparam TKD_REG_PSD_CTRL = 16'h0040;
localparam [31:0] TKD_REG_PSD_CTRL_RST = 32'h0000_0030;
localparam TKD_REG_PSD_CTRL_ENABLE_LSB = 0;
localparam TKD_REG_PSD_CTRL_ENABLE_W = 1;
localparam TKD_REG_PSD_CTRL_FCODE_LSB = 4;
localparam TKD_REG_PSD_CTRL_FCODE_W = 3;

localparam TKD_REG_PSD_THRESHOLD = 16'h0044;
localparam [31:0] TKD_REG_PSD_THRESHOLD_RST = 32'h0040_0080;
localparam TKD_REG_PSD_THRESHOLD_ON_LSB = 0;
localparam TKD_REG_PSD_THRESHOLD_ON_W = 10;
localparam TKD_REG_PSD_THRESHOLD_OFF_LSB = 16;
localparam TKD_REG_PSD_THRESHOLD_OFF_W = 10;

localparam TKD_REG_PSD_SHAPE = 16'h0048;
localparam [31:0] TKD_REG_PSD_SHAPE_RST = 32'h0004_0040;
localparam TKD_REG_PSD_SHAPE_DIP_LSB = 0;
localparam TKD_REG_PSD_SHAPE_DIP_W = 10;
localparam TKD_REG_PSD_SHAPE_MIN_WIDTH_LSB = 16;
localparam TKD_REG_PSD_SHAPE_MIN_WIDTH_W = 13;

localparam TKD_REG_PSD_FLOOR = 16'h004C;
localparam [31:0] TKD_REG_PSD_FLOOR_RST = 32'h0000_0000;
localparam TKD_REG_PSD_FLOOR_VALUE_LSB = 0;
localparam TKD_REG_PSD_FLOOR_VALUE_W = 12;
localparam TKD_REG_PSD_FLOOR_VALID_LSB = 16;
localparam TKD_REG_PSD_FLOOR_VALID_W = 1;

localparam TKD_REG_DET_STATUS = 16'h0050;
localparam [31:0] TKD_REG_DET_STATUS_RST = 32'h0000_0000;
localparam TKD_REG_DET_STATUS_COUNT_LSB = 0;
localparam TKD_REG_DET_STATUS_COUNT_W = 5;
localparam TKD_REG_DET_STATUS_OVERFLOW_LSB = 8;
localparam TKD_REG_DET_STATUS_OVERFLOW_W = 1;
localparam TKD_REG_DET_STATUS_PUBLISH_LSB = 16;
localparam TKD_REG_DET_STATUS_PUBLISH_W = 16;

// scheduler settings
localparam TKD_REG_SCH_CYC_QUANTUM = 16'h0080;
localparam [31:0] TKD_REG_SCH_CYC_QUANTUM_RST = 32'h0000_4000;
localparam TKD_REG_SCH_CYC_QUANTUM_VALUE_LSB = 0;
localparam TKD_REG_SCH_CYC_QUANTUM_VALUE_W = 24;

localparam TKD_REG_SCH_CUM_QUANTUM = 16'h0084;
localparam [31:0] TKD_REG_SCH_CUM_QUANTUM_RST = 32'h0000_0200;
localparam TKD_REG_SCH_CUM_QUANTUM_VALUE_LSB = 0;
localparam TKD_REG_SCH_CUM_QUANTUM_VALUE_W = 16;

localparam TKD_REG_SCH_CYC_BUDGET = 16'h0088;
localparam [31:0] TKD_REG_SCH_CYC_BUDGET_RST = 32'h0000_4000;
localparam TKD_REG_SCH_CYC_BUDGET_VALUE_LSB = 0;
localparam TKD_REG_SCH_CYC_BUDGET_VALUE_W = 24;

localparam TKD_REG_SCH_CUM_BUDGET = 16'h008C;
localparam [31:0] TKD_REG_SCH_CUM_BUDGET_RST = 32'h0000_0200;
localparam TKD_REG_SCH_CUM_BUDGET_VALUE_LSB = 0;
localparam TKD_REG_SCH_CUM_BUDGET_VALUE_W = 12;

localparam TKD_REG_SCH_BACKOFF = 16'h0090;
localparam [31:0] TKD_REG_SCH_BACKOFF_RST = 32'h0401_0000;
localparam TKD_REG_SCH_BACKOFF_BASE_LSB = 0;
localparam TKD_REG_SCH_BACKOFF_BASE_W = 24;
localparam TKD_REG_SCH_BACKOFF_CAP_LSB = 24;
localparam TKD_REG_SCH_BACKOFF_CAP_W = 4;

localparam TKD_REG_SCH_ANCHOR = 16'h0094;
localparam [31:0] TKD_REG_SCH_ANCHOR_RST = 32'h0000_0400;
localparam TKD_REG_SCH_ANCHOR_SPACING_LSB = 0;
localparam TKD_REG_SCH_ANCHOR_SPACING_W = 16;

localparam TKD_REG_SCH_RETRY = 16'h0098;
localparam [31:0] TKD_REG_SCH_RETRY_RST = 32'h0010_0000;
localparam TKD_REG_SCH_RETRY_PERIOD_LSB = 0;
localparam TKD_REG_SCH_RETRY_PERIOD_W = 28;

localparam TKD_REG_SCH_HANDOVER = 16'h009C;
localparam [31:0] TKD_REG_SCH_HANDOVER_RST = 32'h0000_0020;
localparam TKD_REG_SCH_HANDOVER_THRESHOLD_LSB = 0;
localparam TKD_REG_SCH_HANDOVER_THRESHOLD_W = 12;

localparam TKD_REG_SCH_MAX_BURST = 16'h00A0;
localparam [31:0] TKD_REG_SCH_MAX_BURST_RST = 32'h0000_0100;
localparam TKD_REG_SCH_MAX_BURST_LENGTH_LSB = 0;
localparam TKD_REG_SCH_MAX_BURST_LENGTH_W = 16;

localparam TKD_REG_SCH_SETTLE = 16'h00A4;
localparam [31:0] TKD_REG_SCH_SETTLE_RST = 32'h0000_0C00;
localparam TKD_REG_SCH_SETTLE_COUNT_LSB = 0;
localparam TKD_REG_SCH_SETTLE_COUNT_W = 16;

// tkd_cyc quality thresholds
localparam TKD_REG_CYC_THRESHOLD = 16'h00A8;
localparam [31:0] TKD_REG_CYC_THRESHOLD_RST = 32'h012A_00EA;
localparam TKD_REG_CYC_THRESHOLD_RATE_LSB = 0;
localparam TKD_REG_CYC_THRESHOLD_RATE_W = 16;
localparam TKD_REG_CYC_THRESHOLD_HINT_LSB = 16;
localparam TKD_REG_CYC_THRESHOLD_HINT_W = 16;

// tkd_car loop settings
localparam TKD_REG_CAR_LOOP = 16'h00B0;
localparam [31:0] TKD_REG_CAR_LOOP_RST = 32'h003B_022C;
localparam TKD_REG_CAR_LOOP_KPC_LSB = 0;
localparam TKD_REG_CAR_LOOP_KPC_W = 16;
localparam TKD_REG_CAR_LOOP_KIC_LSB = 16;
localparam TKD_REG_CAR_LOOP_KIC_W = 16;

localparam TKD_REG_CAR_STEP = 16'h00B4;
localparam [31:0] TKD_REG_CAR_STEP_RST = 32'h0000_0A0C;
localparam TKD_REG_CAR_STEP_CMA_SHIFT_LSB = 0;
localparam TKD_REG_CAR_STEP_CMA_SHIFT_W = 5;
localparam TKD_REG_CAR_STEP_LMS_SHIFT_LSB = 8;
localparam TKD_REG_CAR_STEP_LMS_SHIFT_W = 5;

// tkd_llr monitor and apsk constants
localparam TKD_REG_LLR_MONITOR = 16'h00B8;
localparam [31:0] TKD_REG_LLR_MONITOR_RST = 32'h0600_0020;
localparam TKD_REG_LLR_MONITOR_ERR_TH_LSB = 0;
localparam TKD_REG_LLR_MONITOR_ERR_TH_W = 8;
localparam TKD_REG_LLR_MONITOR_SNR_LOW_LSB = 16;
localparam TKD_REG_LLR_MONITOR_SNR_LOW_W = 16;

localparam TKD_REG_LLR_KAPPA = 16'h00BC;
localparam [31:0] TKD_REG_LLR_KAPPA_RST = 32'h6D14_53D3;
localparam TKD_REG_LLR_KAPPA_K16_LSB = 0;
localparam TKD_REG_LLR_KAPPA_K16_W = 16;
localparam TKD_REG_LLR_KAPPA_K32_LSB = 16;
localparam TKD_REG_LLR_KAPPA_K32_W = 16;

// decision tree, two banks of nodes
localparam TKD_REG_TREE_CTRL = 16'h00C0;
localparam [31:0] TKD_REG_TREE_CTRL_RST = 32'h0000_0100;
localparam TKD_REG_TREE_CTRL_SELECT_LSB = 0;
localparam TKD_REG_TREE_CTRL_SELECT_W = 1;
localparam TKD_REG_TREE_CTRL_BUSY_LSB = 8;
localparam TKD_REG_TREE_CTRL_BUSY_W = 2;

localparam TKD_REG_TREE_BASE = 16'h0200;
localparam TKD_REG_TREE_BANK_STRIDE = 16'h0080;
localparam TKD_REG_TREE_NODE_STRIDE = 16'h0004;
localparam TKD_REG_TREE_BANKS = 2;
localparam TKD_REG_TREE_NODES = 32;
localparam TKD_REG_TREE_LEAF = 6'h20;

localparam TKD_REG_TREE_NODE = 16'h0200;
localparam [31:0] TKD_REG_TREE_NODE_RST = 32'hBEF0_0000;
localparam TKD_REG_TREE_NODE_THRESHOLD_LSB = 0;
localparam TKD_REG_TREE_NODE_THRESHOLD_W = 16;
localparam TKD_REG_TREE_NODE_SELECT_LSB = 16;
localparam TKD_REG_TREE_NODE_SELECT_W = 4;
localparam TKD_REG_TREE_NODE_FALSE_LSB = 20;
localparam TKD_REG_TREE_NODE_FALSE_W = 6;
localparam TKD_REG_TREE_NODE_TRUE_LSB = 26;
localparam TKD_REG_TREE_NODE_TRUE_W = 6;

// detection table, sixteen entries
localparam TKD_REG_DET_BASE = 16'h0400;
localparam TKD_REG_DET_STRIDE = 16'h0010;

localparam TKD_REG_DET_CENTRE = 16'h0400;
localparam [31:0] TKD_REG_DET_CENTRE_RST = 32'h0000_0000;
localparam TKD_REG_DET_CENTRE_VALUE_LSB = 0;
localparam TKD_REG_DET_CENTRE_VALUE_W = 12;

localparam TKD_REG_DET_BANDWIDTH = 16'h0404;
localparam [31:0] TKD_REG_DET_BANDWIDTH_RST = 32'h0000_0000;
localparam TKD_REG_DET_BANDWIDTH_VALUE_LSB = 0;
localparam TKD_REG_DET_BANDWIDTH_VALUE_W = 13;

localparam TKD_REG_DET_POWER = 16'h0408;
localparam [31:0] TKD_REG_DET_POWER_RST = 32'h0000_0000;
localparam TKD_REG_DET_POWER_VALUE_LSB = 0;
localparam TKD_REG_DET_POWER_VALUE_W = 12;

localparam TKD_REG_DET_FLAGS = 16'h040C;
localparam [31:0] TKD_REG_DET_FLAGS_RST = 32'h0000_0000;
localparam TKD_REG_DET_FLAGS_VALID_LSB = 0;
localparam TKD_REG_DET_FLAGS_VALID_W = 1;
localparam TKD_REG_DET_FLAGS_CLAIMED_LSB = 1;
localparam TKD_REG_DET_FLAGS_CLAIMED_W = 1;
localparam TKD_REG_DET_FLAGS_LANE_LSB = 4;
localparam TKD_REG_DET_FLAGS_LANE_W = 3;

// lane page, shadow bank, the active copy sits TKD_LREG_ACTIVE higher
localparam TKD_LREG_ACTIVE = 16'h0040;

localparam TKD_LREG_MODE = 16'h0000;
localparam [31:0] TKD_LREG_MODE_RST = 32'h0000_0000;
localparam TKD_LREG_MODE_ENABLE_LSB = 0;
localparam TKD_LREG_MODE_ENABLE_W = 1;
localparam TKD_LREG_MODE_AUTO_LSB = 1;
localparam TKD_LREG_MODE_AUTO_W = 1;
localparam TKD_LREG_MODE_CLEN_LSB = 4;
localparam TKD_LREG_MODE_CLEN_W = 2;

localparam TKD_LREG_CENTRE = 16'h0004;
localparam [31:0] TKD_LREG_CENTRE_RST = 32'h0000_0000;
localparam TKD_LREG_CENTRE_VALUE_LSB = 0;
localparam TKD_LREG_CENTRE_VALUE_W = 32;

localparam TKD_LREG_BANDWIDTH = 16'h0008;
localparam [31:0] TKD_LREG_BANDWIDTH_RST = 32'h0000_0000;
localparam TKD_LREG_BANDWIDTH_VALUE_LSB = 0;
localparam TKD_LREG_BANDWIDTH_VALUE_W = 13;

localparam TKD_LREG_RING = 16'h000C;
localparam [31:0] TKD_LREG_RING_RST = 32'h0000_0000;
localparam TKD_LREG_RING_BASE_LSB = 0;
localparam TKD_LREG_RING_BASE_W = 5;
localparam TKD_LREG_RING_QUOTA_LSB = 8;
localparam TKD_LREG_RING_QUOTA_W = 6;

localparam TKD_LREG_WEIGHT = 16'h0010;
localparam [31:0] TKD_LREG_WEIGHT_RST = 32'h0000_0101;
localparam TKD_LREG_WEIGHT_LANE_LSB = 0;
localparam TKD_LREG_WEIGHT_LANE_W = 4;
localparam TKD_LREG_WEIGHT_DMA_LSB = 8;
localparam TKD_LREG_WEIGHT_DMA_W = 4;

localparam TKD_LREG_BLOCK = 16'h0014;
localparam [31:0] TKD_LREG_BLOCK_RST = 32'h0000_0000;
localparam TKD_LREG_BLOCK_NCODE_LSB = 0;
localparam TKD_LREG_BLOCK_NCODE_W = 2;

localparam TKD_LREG_GAIN = 16'h0018;
localparam [31:0] TKD_LREG_GAIN_RST = 32'h0000_0100;
localparam TKD_LREG_GAIN_VALUE_LSB = 0;
localparam TKD_LREG_GAIN_VALUE_W = 16;

localparam TKD_LREG_LLR_SCALE = 16'h001C;
localparam [31:0] TKD_LREG_LLR_SCALE_RST = 32'h0000_0010;
localparam TKD_LREG_LLR_SCALE_VALUE_LSB = 0;
localparam TKD_LREG_LLR_SCALE_VALUE_W = 8;

localparam TKD_LREG_APSK16 = 16'h0020;
localparam [31:0] TKD_LREG_APSK16_RST = 32'h486E_196A;
localparam TKD_LREG_APSK16_R1_LSB = 0;
localparam TKD_LREG_APSK16_R1_W = 16;
localparam TKD_LREG_APSK16_R2_LSB = 16;
localparam TKD_LREG_APSK16_R2_W = 16;

localparam TKD_LREG_APSK32_A = 16'h0024;
localparam [31:0] TKD_LREG_APSK32_A_RST = 32'h2C09_0F81;
localparam TKD_LREG_APSK32_A_R1_LSB = 0;
localparam TKD_LREG_APSK32_A_R1_W = 16;
localparam TKD_LREG_APSK32_A_R2_LSB = 16;
localparam TKD_LREG_APSK32_A_R2_W = 16;

localparam TKD_LREG_APSK32_B = 16'h0028;
localparam [31:0] TKD_LREG_APSK32_B_RST = 32'h0000_51B7;
localparam TKD_LREG_APSK32_B_R3_LSB = 0;
localparam TKD_LREG_APSK32_B_R3_W = 16;

// lane control and status
localparam TKD_LREG_CTRL = 16'h0080;
localparam [31:0] TKD_LREG_CTRL_RST = 32'h0000_0000;
localparam TKD_LREG_CTRL_COMMIT_LSB = 0;
localparam TKD_LREG_CTRL_COMMIT_W = 1;
localparam TKD_LREG_CTRL_RESET_LSB = 1;
localparam TKD_LREG_CTRL_RESET_W = 1;

localparam TKD_LREG_STATUS = 16'h0084;
localparam [31:0] TKD_LREG_STATUS_RST = 32'h0000_0000;
localparam TKD_LREG_STATUS_STATE_LSB = 0;
localparam TKD_LREG_STATUS_STATE_W = 4;
localparam TKD_LREG_STATUS_CLASS_LSB = 4;
localparam TKD_LREG_STATUS_CLASS_W = 4;
localparam TKD_LREG_STATUS_LOCK_LSB = 8;
localparam TKD_LREG_STATUS_LOCK_W = 1;
localparam TKD_LREG_STATUS_REPLAY_LSB = 9;
localparam TKD_LREG_STATUS_REPLAY_W = 1;
localparam TKD_LREG_STATUS_ADMITTED_LSB = 10;
localparam TKD_LREG_STATUS_ADMITTED_W = 1;
localparam TKD_LREG_STATUS_HINT_LSB = 12;
localparam TKD_LREG_STATUS_HINT_W = 2;
localparam TKD_LREG_STATUS_REFUSE_LSB = 16;
localparam TKD_LREG_STATUS_REFUSE_W = 4;
localparam TKD_LREG_STATUS_DCODE_LSB = 20;
localparam TKD_LREG_STATUS_DCODE_W = 3;
localparam TKD_LREG_STATUS_EPOCH_LSB = 24;
localparam TKD_LREG_STATUS_EPOCH_W = 4;
localparam TKD_LREG_STATUS_ANALYSIS_LSB = 28;
localparam TKD_LREG_STATUS_ANALYSIS_W = 3;

localparam TKD_LREG_RATE = 16'h0088;
localparam [31:0] TKD_LREG_RATE_RST = 32'h0000_0000;
localparam TKD_LREG_RATE_VALUE_LSB = 0;
localparam TKD_LREG_RATE_VALUE_W = 32;

localparam TKD_LREG_OFFSET = 16'h008C;
localparam [31:0] TKD_LREG_OFFSET_RST = 32'h0000_0000;
localparam TKD_LREG_OFFSET_VALUE_LSB = 0;
localparam TKD_LREG_OFFSET_VALUE_W = 32;

localparam TKD_LREG_SNR = 16'h0090;
localparam [31:0] TKD_LREG_SNR_RST = 32'h0000_0000;
localparam TKD_LREG_SNR_VALUE_LSB = 0;
localparam TKD_LREG_SNR_VALUE_W = 16;

localparam TKD_LREG_EVENT = 16'h0094;
localparam [31:0] TKD_LREG_EVENT_RST = 32'h0000_0000;
localparam TKD_LREG_EVENT_LOCK_LSB = 0;
localparam TKD_LREG_EVENT_LOCK_W = 1;
localparam TKD_LREG_EVENT_RESTART_LSB = 1;
localparam TKD_LREG_EVENT_RESTART_W = 1;
localparam TKD_LREG_EVENT_CLASS_LSB = 2;
localparam TKD_LREG_EVENT_CLASS_W = 1;
localparam TKD_LREG_EVENT_REFUSED_LSB = 3;
localparam TKD_LREG_EVENT_REFUSED_W = 1;
localparam TKD_LREG_EVENT_OVERFLOW_LSB = 4;
localparam TKD_LREG_EVENT_OVERFLOW_W = 1;
localparam TKD_LREG_EVENT_ERROR_LSB = 5;
localparam TKD_LREG_EVENT_ERROR_W = 1;
localparam TKD_LREG_EVENT_DESC_LSB = 6;
localparam TKD_LREG_EVENT_DESC_W = 1;
localparam TKD_LREG_EVENT_RECORD_LSB = 7;
localparam TKD_LREG_EVENT_RECORD_W = 1;
localparam TKD_LREG_EVENT_DROP_LSB = 8;
localparam TKD_LREG_EVENT_DROP_W = 1;
localparam TKD_LREG_EVENT_RECLASS_LSB = 9;
localparam TKD_LREG_EVENT_RECLASS_W = 1;
localparam TKD_LREG_EVENT_EXPIRED_LSB = 10;
localparam TKD_LREG_EVENT_EXPIRED_W = 1;
localparam TKD_LREG_EVENT_ADMISSION_LSB = 11;
localparam TKD_LREG_EVENT_ADMISSION_W = 1;

localparam TKD_LREG_EVENT_ENABLE = 16'h0098;
localparam [31:0] TKD_LREG_EVENT_ENABLE_RST = 32'h0000_0000;
localparam TKD_LREG_EVENT_ENABLE_MASK_LSB = 0;
localparam TKD_LREG_EVENT_ENABLE_MASK_W = 12;

// lane counters, saturating
localparam TKD_LREG_CNT_OVERFLOW = 16'h00A0;
localparam [31:0] TKD_LREG_CNT_OVERFLOW_RST = 32'h0000_0000;
localparam TKD_LREG_CNT_OVERFLOW_VALUE_LSB = 0;
localparam TKD_LREG_CNT_OVERFLOW_VALUE_W = 32;

localparam TKD_LREG_CNT_DROP = 16'h00A4;
localparam [31:0] TKD_LREG_CNT_DROP_RST = 32'h0000_0000;
localparam TKD_LREG_CNT_DROP_VALUE_LSB = 0;
localparam TKD_LREG_CNT_DROP_VALUE_W = 32;

localparam TKD_LREG_CNT_RETRY = 16'h00A8;
localparam [31:0] TKD_LREG_CNT_RETRY_RST = 32'h0000_0000;
localparam TKD_LREG_CNT_RETRY_VALUE_LSB = 0;
localparam TKD_LREG_CNT_RETRY_VALUE_W = 32;

localparam TKD_LREG_CNT_REFUSE = 16'h00AC;
localparam [31:0] TKD_LREG_CNT_REFUSE_RST = 32'h0000_0000;
localparam TKD_LREG_CNT_REFUSE_VALUE_LSB = 0;
localparam TKD_LREG_CNT_REFUSE_VALUE_W = 32;

localparam TKD_LREG_CNT_ERROR = 16'h00B0;
localparam [31:0] TKD_LREG_CNT_ERROR_RST = 32'h0000_0000;
localparam TKD_LREG_CNT_ERROR_VALUE_LSB = 0;
localparam TKD_LREG_CNT_ERROR_VALUE_W = 32;

localparam TKD_LREG_CNT_EXPIRE = 16'h00B4;
localparam [31:0] TKD_LREG_CNT_EXPIRE_RST = 32'h0000_0000;
localparam TKD_LREG_CNT_EXPIRE_VALUE_LSB = 0;
localparam TKD_LREG_CNT_EXPIRE_VALUE_W = 32;

// descriptor ring
localparam TKD_LREG_RING_BASE_LO = 16'h00C0;
localparam [31:0] TKD_LREG_RING_BASE_LO_RST = 32'h0000_0000;
localparam TKD_LREG_RING_BASE_LO_ADDR_LSB = 4;
localparam TKD_LREG_RING_BASE_LO_ADDR_W = 28;

localparam TKD_LREG_RING_BASE_HI = 16'h00C4;
localparam [31:0] TKD_LREG_RING_BASE_HI_RST = 32'h0000_0000;
localparam TKD_LREG_RING_BASE_HI_ADDR_LSB = 0;
localparam TKD_LREG_RING_BASE_HI_ADDR_W = 8;

localparam TKD_LREG_RING_CTRL = 16'h00C8;
localparam [31:0] TKD_LREG_RING_CTRL_RST = 32'h0000_0000;
localparam TKD_LREG_RING_CTRL_LOG2_SIZE_LSB = 0;
localparam TKD_LREG_RING_CTRL_LOG2_SIZE_W = 4;
localparam TKD_LREG_RING_CTRL_ENABLE_LSB = 8;
localparam TKD_LREG_RING_CTRL_ENABLE_W = 1;

localparam TKD_LREG_RING_HEAD = 16'h00CC;
localparam [31:0] TKD_LREG_RING_HEAD_RST = 32'h0000_0000;
localparam TKD_LREG_RING_HEAD_INDEX_LSB = 0;
localparam TKD_LREG_RING_HEAD_INDEX_W = 12;

localparam TKD_LREG_RING_TAIL = 16'h00D0;
localparam [31:0] TKD_LREG_RING_TAIL_RST = 32'h0000_0000;
localparam TKD_LREG_RING_TAIL_INDEX_LSB = 0;
localparam TKD_LREG_RING_TAIL_INDEX_W = 12;

localparam TKD_LREG_RING_DOORBELL = 16'h00D4;
localparam [31:0] TKD_LREG_RING_DOORBELL_RST = 32'h0000_0000;
localparam TKD_LREG_RING_DOORBELL_ADD_LSB = 0;
localparam TKD_LREG_RING_DOORBELL_ADD_W = 13;

// status field codes
localparam TKD_LANE_STATE_W = 4;
localparam TKD_LANE_OFF = 4'd0;
localparam TKD_LANE_TUNE = 4'd1;
localparam TKD_LANE_CAPTURE = 4'd2;
localparam TKD_LANE_ANALYSE = 4'd3;
localparam TKD_LANE_ADMIT = 4'd4;
localparam TKD_LANE_ACQUIRE = 4'd5;
localparam TKD_LANE_DECIDE = 4'd6;
localparam TKD_LANE_RUN = 4'd7;
localparam TKD_LANE_RECLASS = 4'd8;
localparam TKD_LANE_BACKOFF = 4'd9;
localparam TKD_LANE_DRAIN = 4'd10;
localparam TKD_LANE_RESET = 4'd11;

localparam TKD_REFUSE_W = 4;
localparam TKD_REFUSE_NONE = 4'd0;
localparam TKD_REFUSE_QUOTA = 4'd1;
localparam TKD_REFUSE_RANGE = 4'd2;
localparam TKD_REFUSE_OVERLAP = 4'd3;
localparam TKD_REFUSE_WEIGHT = 4'd4;
localparam TKD_REFUSE_BANDWIDTH = 4'd5;
localparam TKD_REFUSE_RESET = 4'd6;
localparam TKD_REFUSE_RELEASE = 4'd7;

localparam TKD_ANALYSIS_W = 3;
localparam TKD_ANALYSIS_NONE = 3'd0;
localparam TKD_ANALYSIS_LOW_QUALITY = 3'd1;
localparam TKD_ANALYSIS_BANDWIDTH = 3'd2;
localparam TKD_ANALYSIS_LOW_SPS = 3'd3;
localparam TKD_ANALYSIS_CANDIDATE = 3'd4;
localparam TKD_ANALYSIS_CONFIRMED = 3'd5;
localparam TKD_ANALYSIS_MISMATCH = 3'd6;
localparam TKD_ANALYSIS_ABORT = 3'd7;

// fixed rules checked at commit
localparam TKD_QUOTA_MARGIN_UNITS = 2;

// descriptor as posted, one 16-byte beat
localparam TKD_DESC_W = 128;
localparam TKD_DESC_BYTES = 16;
localparam TKD_DESC_ADDR_LSB = 0;
localparam TKD_DESC_ADDR_W = 40;
localparam TKD_DESC_LEN_LSB = 64;
localparam TKD_DESC_LEN_W = 24;

// descriptor as completed
localparam TKD_CPL_ADDR_LSB = 0;
localparam TKD_CPL_ADDR_W = 40;
localparam TKD_CPL_DONE_LSB = 40;
localparam TKD_CPL_DONE_W = 1;
localparam TKD_CPL_RECORD_LSB = 41;
localparam TKD_CPL_RECORD_W = 1;
localparam TKD_CPL_LAST_LSB = 42;
localparam TKD_CPL_LAST_W = 1;
localparam TKD_CPL_ERROR_LSB = 43;
localparam TKD_CPL_ERROR_W = 1;
localparam TKD_CPL_TRUNCATED_LSB = 44;
localparam TKD_CPL_TRUNCATED_W = 1;
localparam TKD_CPL_BURST_LSB = 48;
localparam TKD_CPL_BURST_W = 16;
localparam TKD_CPL_BYTES_LSB = 64;
localparam TKD_CPL_BYTES_W = 24;
localparam TKD_CPL_SEQ_LSB = 96;
localparam TKD_CPL_SEQ_W = 32;

// burst record, three 16-byte beats
localparam TKD_REC_W = 384;
localparam TKD_REC_BYTES = 48;
localparam TKD_REC_TIMESTAMP_LSB = 0;
localparam TKD_REC_TIMESTAMP_W = 64;
localparam TKD_REC_FIRST_SEQ_LSB = 64;
localparam TKD_REC_FIRST_SEQ_W = 32;
localparam TKD_REC_SAMPLE_COUNT_LSB = 96;
localparam TKD_REC_SAMPLE_COUNT_W = 32;
localparam TKD_REC_FIRST_SYMBOL_LSB = 128;
localparam TKD_REC_FIRST_SYMBOL_W = 32;
localparam TKD_REC_SYMBOL_COUNT_LSB = 160;
localparam TKD_REC_SYMBOL_COUNT_W = 32;
localparam TKD_REC_FIRST_DROP_LSB = 192;
localparam TKD_REC_FIRST_DROP_W = 32;
localparam TKD_REC_DROP_COUNT_LSB = 224;
localparam TKD_REC_DROP_COUNT_W = 32;
localparam TKD_REC_RATE_LSB = 256;
localparam TKD_REC_RATE_W = 32;
localparam TKD_REC_OFFSET_LSB = 288;
localparam TKD_REC_OFFSET_W = 32;
localparam TKD_REC_SNR_LSB = 320;
localparam TKD_REC_SNR_W = 16;
localparam TKD_REC_BURST_LSB = 336;
localparam TKD_REC_BURST_W = 16;
localparam TKD_REC_BURST_COUNT_LSB = 352;
localparam TKD_REC_BURST_COUNT_W = 8;
localparam TKD_REC_SNR_LOW_LSB = 360;
localparam TKD_REC_SNR_LOW_W = 1;
localparam TKD_REC_RECLASS_LSB = 361;
localparam TKD_REC_RECLASS_W = 1;
localparam TKD_REC_SHORT_LSB = 362;
localparam TKD_REC_SHORT_W = 1;
localparam TKD_REC_EPOCH_LSB = 364;
localparam TKD_REC_EPOCH_W = 4;
localparam TKD_REC_CLASS_LSB = 368;
localparam TKD_REC_CLASS_W = 4;
localparam TKD_REC_LANE_LSB = 372;
localparam TKD_REC_LANE_W = 3;
localparam TKD_REC_TRUNCATED_LSB = 376;
localparam TKD_REC_TRUNCATED_W = 1;
localparam TKD_REC_ERROR_LSB = 377;
localparam TKD_REC_ERROR_W = 1;
localparam TKD_REC_ACQUISITION_LSB = 378;
localparam TKD_REC_ACQUISITION_W = 1;
localparam TKD_REC_REJECT_LSB = 379;
localparam TKD_REC_REJECT_W = 1;
localparam TKD_REC_MERGED_LSB = 380;
localparam TKD_REC_MERGED_W = 1;
localparam TKD_REC_DCODE_LSB = 381;
localparam TKD_REC_DCODE_W = 3;
