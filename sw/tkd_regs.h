#ifndef TKD_REGS_H
#define TKD_REGS_H

#include <stdint.h>

/* pages, address bits [15:12] select the page */
#define TKD_REG_PAGE_LSB                 12u
#define TKD_REG_PAGE_W                   4u
#define TKD_REG_LANE_BASE                0x1000u
#define TKD_REG_LANE_STRIDE              0x1000u

/* identification */
#define TKD_REG_ID                       0x0000u
#define TKD_REG_ID_RST                   0x544B4430u
#define TKD_REG_ID_VALUE_LSB             0u
#define TKD_REG_ID_VALUE_W               32u

#define TKD_REG_VERSION                  0x0004u
#define TKD_REG_VERSION_RST              0x00000100u
#define TKD_REG_VERSION_MINOR_LSB        0u
#define TKD_REG_VERSION_MINOR_W          8u
#define TKD_REG_VERSION_MAJOR_LSB        8u
#define TKD_REG_VERSION_MAJOR_W          8u

#define TKD_REG_CONFIG                   0x0008u
#define TKD_REG_CONFIG_RST               0x20104008u
#define TKD_REG_CONFIG_LANES_LSB         0u
#define TKD_REG_CONFIG_LANES_W           4u
#define TKD_REG_CONFIG_SLOTS_LSB         8u
#define TKD_REG_CONFIG_SLOTS_W           7u
#define TKD_REG_CONFIG_DETECTIONS_LSB    16u
#define TKD_REG_CONFIG_DETECTIONS_W      5u
#define TKD_REG_CONFIG_NODES_LSB         24u
#define TKD_REG_CONFIG_NODES_W           6u

/* sample time */
#define TKD_REG_TIME_LO                  0x0010u
#define TKD_REG_TIME_LO_RST              0x00000000u
#define TKD_REG_TIME_LO_VALUE_LSB        0u
#define TKD_REG_TIME_LO_VALUE_W          32u

#define TKD_REG_TIME_HI                  0x0014u
#define TKD_REG_TIME_HI_RST              0x00000000u
#define TKD_REG_TIME_HI_VALUE_LSB        0u
#define TKD_REG_TIME_HI_VALUE_W          32u

/* interrupt */
#define TKD_REG_INT_STATUS               0x0020u
#define TKD_REG_INT_STATUS_RST           0x00000000u
#define TKD_REG_INT_STATUS_LANE_LSB      0u
#define TKD_REG_INT_STATUS_LANE_W        8u
#define TKD_REG_INT_STATUS_PSD_LSB       8u
#define TKD_REG_INT_STATUS_PSD_W         1u

#define TKD_REG_INT_ENABLE               0x0024u
#define TKD_REG_INT_ENABLE_RST           0x00000000u
#define TKD_REG_INT_ENABLE_LANE_LSB      0u
#define TKD_REG_INT_ENABLE_LANE_W        8u
#define TKD_REG_INT_ENABLE_PSD_LSB       8u
#define TKD_REG_INT_ENABLE_PSD_W         1u

/* tkd_psd settings */
#define TKD_REG_PSD_CTRL                 0x0040u
#define TKD_REG_PSD_CTRL_RST             0x00000030u
#define TKD_REG_PSD_CTRL_ENABLE_LSB      0u
#define TKD_REG_PSD_CTRL_ENABLE_W        1u
#define TKD_REG_PSD_CTRL_FCODE_LSB       4u
#define TKD_REG_PSD_CTRL_FCODE_W         3u

#define TKD_REG_PSD_THRESHOLD            0x0044u
#define TKD_REG_PSD_THRESHOLD_RST        0x00400080u
#define TKD_REG_PSD_THRESHOLD_ON_LSB     0u
#define TKD_REG_PSD_THRESHOLD_ON_W       10u
#define TKD_REG_PSD_THRESHOLD_OFF_LSB    16u
#define TKD_REG_PSD_THRESHOLD_OFF_W      10u

#define TKD_REG_PSD_SHAPE                0x0048u
#define TKD_REG_PSD_SHAPE_RST            0x00040040u
#define TKD_REG_PSD_SHAPE_DIP_LSB        0u
#define TKD_REG_PSD_SHAPE_DIP_W          10u
#define TKD_REG_PSD_SHAPE_MIN_WIDTH_LSB  16u
#define TKD_REG_PSD_SHAPE_MIN_WIDTH_W    13u

#define TKD_REG_PSD_FLOOR                0x004Cu
#define TKD_REG_PSD_FLOOR_RST            0x00000000u
#define TKD_REG_PSD_FLOOR_VALUE_LSB      0u
#define TKD_REG_PSD_FLOOR_VALUE_W        12u
#define TKD_REG_PSD_FLOOR_VALID_LSB      16u
#define TKD_REG_PSD_FLOOR_VALID_W        1u

#define TKD_REG_DET_STATUS               0x0050u
#define TKD_REG_DET_STATUS_RST           0x00000000u
#define TKD_REG_DET_STATUS_COUNT_LSB     0u
#define TKD_REG_DET_STATUS_COUNT_W       5u
#define TKD_REG_DET_STATUS_OVERFLOW_LSB  8u
#define TKD_REG_DET_STATUS_OVERFLOW_W    1u
#define TKD_REG_DET_STATUS_PUBLISH_LSB   16u
#define TKD_REG_DET_STATUS_PUBLISH_W     16u

/* scheduler settings */
#define TKD_REG_SCH_CYC_QUANTUM          0x0080u
#define TKD_REG_SCH_CYC_QUANTUM_RST      0x00004000u
#define TKD_REG_SCH_CYC_QUANTUM_VALUE_LSB 0u
#define TKD_REG_SCH_CYC_QUANTUM_VALUE_W  24u

#define TKD_REG_SCH_CUM_QUANTUM          0x0084u
#define TKD_REG_SCH_CUM_QUANTUM_RST      0x00000200u
#define TKD_REG_SCH_CUM_QUANTUM_VALUE_LSB 0u
#define TKD_REG_SCH_CUM_QUANTUM_VALUE_W  16u

#define TKD_REG_SCH_CYC_BUDGET           0x0088u
#define TKD_REG_SCH_CYC_BUDGET_RST       0x00004000u
#define TKD_REG_SCH_CYC_BUDGET_VALUE_LSB 0u
#define TKD_REG_SCH_CYC_BUDGET_VALUE_W   24u

#define TKD_REG_SCH_CUM_BUDGET           0x008Cu
#define TKD_REG_SCH_CUM_BUDGET_RST       0x00000200u
#define TKD_REG_SCH_CUM_BUDGET_VALUE_LSB 0u
#define TKD_REG_SCH_CUM_BUDGET_VALUE_W   12u

#define TKD_REG_SCH_BACKOFF              0x0090u
#define TKD_REG_SCH_BACKOFF_RST          0x04010000u
#define TKD_REG_SCH_BACKOFF_BASE_LSB     0u
#define TKD_REG_SCH_BACKOFF_BASE_W       24u
#define TKD_REG_SCH_BACKOFF_CAP_LSB      24u
#define TKD_REG_SCH_BACKOFF_CAP_W        4u

#define TKD_REG_SCH_ANCHOR               0x0094u
#define TKD_REG_SCH_ANCHOR_RST           0x00000400u
#define TKD_REG_SCH_ANCHOR_SPACING_LSB   0u
#define TKD_REG_SCH_ANCHOR_SPACING_W     16u

#define TKD_REG_SCH_RETRY                0x0098u
#define TKD_REG_SCH_RETRY_RST            0x00100000u
#define TKD_REG_SCH_RETRY_PERIOD_LSB     0u
#define TKD_REG_SCH_RETRY_PERIOD_W       28u

#define TKD_REG_SCH_HANDOVER             0x009Cu
#define TKD_REG_SCH_HANDOVER_RST         0x00000020u
#define TKD_REG_SCH_HANDOVER_THRESHOLD_LSB 0u
#define TKD_REG_SCH_HANDOVER_THRESHOLD_W 12u

#define TKD_REG_SCH_MAX_BURST            0x00A0u
#define TKD_REG_SCH_MAX_BURST_RST        0x00000100u
#define TKD_REG_SCH_MAX_BURST_LENGTH_LSB 0u
#define TKD_REG_SCH_MAX_BURST_LENGTH_W   16u

#define TKD_REG_SCH_SETTLE               0x00A4u
#define TKD_REG_SCH_SETTLE_RST           0x00000C00u
#define TKD_REG_SCH_SETTLE_COUNT_LSB     0u
#define TKD_REG_SCH_SETTLE_COUNT_W       16u

/* tkd_cyc quality thresholds */
#define TKD_REG_CYC_THRESHOLD            0x00A8u
#define TKD_REG_CYC_THRESHOLD_RST        0x012A00EAu
#define TKD_REG_CYC_THRESHOLD_RATE_LSB   0u
#define TKD_REG_CYC_THRESHOLD_RATE_W     16u
#define TKD_REG_CYC_THRESHOLD_HINT_LSB   16u
#define TKD_REG_CYC_THRESHOLD_HINT_W     16u

/* tkd_car loop settings */
#define TKD_REG_CAR_LOOP                 0x00B0u
#define TKD_REG_CAR_LOOP_RST             0x003B022Cu
#define TKD_REG_CAR_LOOP_KPC_LSB         0u
#define TKD_REG_CAR_LOOP_KPC_W           16u
#define TKD_REG_CAR_LOOP_KIC_LSB         16u
#define TKD_REG_CAR_LOOP_KIC_W           16u

#define TKD_REG_CAR_STEP                 0x00B4u
#define TKD_REG_CAR_STEP_RST             0x00000A0Cu
#define TKD_REG_CAR_STEP_CMA_SHIFT_LSB   0u
#define TKD_REG_CAR_STEP_CMA_SHIFT_W     5u
#define TKD_REG_CAR_STEP_LMS_SHIFT_LSB   8u
#define TKD_REG_CAR_STEP_LMS_SHIFT_W     5u

/* tkd_llr monitor and apsk constants */
#define TKD_REG_LLR_MONITOR              0x00B8u
#define TKD_REG_LLR_MONITOR_RST          0x06000020u
#define TKD_REG_LLR_MONITOR_ERR_TH_LSB   0u
#define TKD_REG_LLR_MONITOR_ERR_TH_W     8u
#define TKD_REG_LLR_MONITOR_SNR_LOW_LSB  16u
#define TKD_REG_LLR_MONITOR_SNR_LOW_W    16u

#define TKD_REG_LLR_KAPPA                0x00BCu
#define TKD_REG_LLR_KAPPA_RST            0x6D1453D3u
#define TKD_REG_LLR_KAPPA_K16_LSB        0u
#define TKD_REG_LLR_KAPPA_K16_W          16u
#define TKD_REG_LLR_KAPPA_K32_LSB        16u
#define TKD_REG_LLR_KAPPA_K32_W          16u

/* decision tree, two banks of nodes */
#define TKD_REG_TREE_CTRL                0x00C0u
#define TKD_REG_TREE_CTRL_RST            0x00000100u
#define TKD_REG_TREE_CTRL_SELECT_LSB     0u
#define TKD_REG_TREE_CTRL_SELECT_W       1u
#define TKD_REG_TREE_CTRL_BUSY_LSB       8u
#define TKD_REG_TREE_CTRL_BUSY_W         2u

#define TKD_REG_TREE_BASE                0x0200u
#define TKD_REG_TREE_BANK_STRIDE         0x0080u
#define TKD_REG_TREE_NODE_STRIDE         0x0004u
#define TKD_REG_TREE_BANKS               2u
#define TKD_REG_TREE_NODES               32u
#define TKD_REG_TREE_LEAF                0x20u

#define TKD_REG_TREE_NODE                0x0200u
#define TKD_REG_TREE_NODE_RST            0xBEF00000u
#define TKD_REG_TREE_NODE_THRESHOLD_LSB  0u
#define TKD_REG_TREE_NODE_THRESHOLD_W    16u
#define TKD_REG_TREE_NODE_SELECT_LSB     16u
#define TKD_REG_TREE_NODE_SELECT_W       4u
#define TKD_REG_TREE_NODE_FALSE_LSB      20u
#define TKD_REG_TREE_NODE_FALSE_W        6u
#define TKD_REG_TREE_NODE_TRUE_LSB       26u
#define TKD_REG_TREE_NODE_TRUE_W         6u

/* detection table, sixteen entries */
#define TKD_REG_DET_BASE                 0x0400u
#define TKD_REG_DET_STRIDE               0x0010u

#define TKD_REG_DET_CENTRE               0x0400u
#define TKD_REG_DET_CENTRE_RST           0x00000000u
#define TKD_REG_DET_CENTRE_VALUE_LSB     0u
#define TKD_REG_DET_CENTRE_VALUE_W       12u

#define TKD_REG_DET_BANDWIDTH            0x0404u
#define TKD_REG_DET_BANDWIDTH_RST        0x00000000u
#define TKD_REG_DET_BANDWIDTH_VALUE_LSB  0u
#define TKD_REG_DET_BANDWIDTH_VALUE_W    13u

#define TKD_REG_DET_POWER                0x0408u
#define TKD_REG_DET_POWER_RST            0x00000000u
#define TKD_REG_DET_POWER_VALUE_LSB      0u
#define TKD_REG_DET_POWER_VALUE_W        12u

#define TKD_REG_DET_FLAGS                0x040Cu
#define TKD_REG_DET_FLAGS_RST            0x00000000u
#define TKD_REG_DET_FLAGS_VALID_LSB      0u
#define TKD_REG_DET_FLAGS_VALID_W        1u
#define TKD_REG_DET_FLAGS_CLAIMED_LSB    1u
#define TKD_REG_DET_FLAGS_CLAIMED_W      1u
#define TKD_REG_DET_FLAGS_LANE_LSB       4u
#define TKD_REG_DET_FLAGS_LANE_W         3u

/* lane page, shadow bank, the active copy sits TKD_LREG_ACTIVE higher */
#define TKD_LREG_ACTIVE                  0x0040u

#define TKD_LREG_MODE                    0x0000u
#define TKD_LREG_MODE_RST                0x00000000u
#define TKD_LREG_MODE_ENABLE_LSB         0u
#define TKD_LREG_MODE_ENABLE_W           1u
#define TKD_LREG_MODE_AUTO_LSB           1u
#define TKD_LREG_MODE_AUTO_W             1u
#define TKD_LREG_MODE_CLEN_LSB           4u
#define TKD_LREG_MODE_CLEN_W             2u

#define TKD_LREG_CENTRE                  0x0004u
#define TKD_LREG_CENTRE_RST              0x00000000u
#define TKD_LREG_CENTRE_VALUE_LSB        0u
#define TKD_LREG_CENTRE_VALUE_W          32u

#define TKD_LREG_BANDWIDTH               0x0008u
#define TKD_LREG_BANDWIDTH_RST           0x00000000u
#define TKD_LREG_BANDWIDTH_VALUE_LSB     0u
#define TKD_LREG_BANDWIDTH_VALUE_W       13u

#define TKD_LREG_RING                    0x000Cu
#define TKD_LREG_RING_RST                0x00000000u
#define TKD_LREG_RING_BASE_LSB           0u
#define TKD_LREG_RING_BASE_W             5u
#define TKD_LREG_RING_QUOTA_LSB          8u
#define TKD_LREG_RING_QUOTA_W            6u

#define TKD_LREG_WEIGHT                  0x0010u
#define TKD_LREG_WEIGHT_RST              0x00000101u
#define TKD_LREG_WEIGHT_LANE_LSB         0u
#define TKD_LREG_WEIGHT_LANE_W           4u
#define TKD_LREG_WEIGHT_DMA_LSB          8u
#define TKD_LREG_WEIGHT_DMA_W            4u

#define TKD_LREG_BLOCK                   0x0014u
#define TKD_LREG_BLOCK_RST               0x00000000u
#define TKD_LREG_BLOCK_NCODE_LSB         0u
#define TKD_LREG_BLOCK_NCODE_W           2u

#define TKD_LREG_GAIN                    0x0018u
#define TKD_LREG_GAIN_RST                0x00000100u
#define TKD_LREG_GAIN_VALUE_LSB          0u
#define TKD_LREG_GAIN_VALUE_W            16u

#define TKD_LREG_LLR_SCALE               0x001Cu
#define TKD_LREG_LLR_SCALE_RST           0x00000010u
#define TKD_LREG_LLR_SCALE_VALUE_LSB     0u
#define TKD_LREG_LLR_SCALE_VALUE_W       8u

#define TKD_LREG_APSK16                  0x0020u
#define TKD_LREG_APSK16_RST              0x486E196Au
#define TKD_LREG_APSK16_R1_LSB           0u
#define TKD_LREG_APSK16_R1_W             16u
#define TKD_LREG_APSK16_R2_LSB           16u
#define TKD_LREG_APSK16_R2_W             16u

#define TKD_LREG_APSK32_A                0x0024u
#define TKD_LREG_APSK32_A_RST            0x2C090F81u
#define TKD_LREG_APSK32_A_R1_LSB         0u
#define TKD_LREG_APSK32_A_R1_W           16u
#define TKD_LREG_APSK32_A_R2_LSB         16u
#define TKD_LREG_APSK32_A_R2_W           16u

#define TKD_LREG_APSK32_B                0x0028u
#define TKD_LREG_APSK32_B_RST            0x000051B7u
#define TKD_LREG_APSK32_B_R3_LSB         0u
#define TKD_LREG_APSK32_B_R3_W           16u

/* lane control and status */
#define TKD_LREG_CTRL                    0x0080u
#define TKD_LREG_CTRL_RST                0x00000000u
#define TKD_LREG_CTRL_COMMIT_LSB         0u
#define TKD_LREG_CTRL_COMMIT_W           1u
#define TKD_LREG_CTRL_RESET_LSB          1u
#define TKD_LREG_CTRL_RESET_W            1u

#define TKD_LREG_STATUS                  0x0084u
#define TKD_LREG_STATUS_RST              0x00000000u
#define TKD_LREG_STATUS_STATE_LSB        0u
#define TKD_LREG_STATUS_STATE_W          4u
#define TKD_LREG_STATUS_CLASS_LSB        4u
#define TKD_LREG_STATUS_CLASS_W          4u
#define TKD_LREG_STATUS_LOCK_LSB         8u
#define TKD_LREG_STATUS_LOCK_W           1u
#define TKD_LREG_STATUS_REPLAY_LSB       9u
#define TKD_LREG_STATUS_REPLAY_W         1u
#define TKD_LREG_STATUS_ADMITTED_LSB     10u
#define TKD_LREG_STATUS_ADMITTED_W       1u
#define TKD_LREG_STATUS_HINT_LSB         12u
#define TKD_LREG_STATUS_HINT_W           2u
#define TKD_LREG_STATUS_REFUSE_LSB       16u
#define TKD_LREG_STATUS_REFUSE_W         4u
#define TKD_LREG_STATUS_DCODE_LSB        20u
#define TKD_LREG_STATUS_DCODE_W          3u
#define TKD_LREG_STATUS_EPOCH_LSB        24u
#define TKD_LREG_STATUS_EPOCH_W          4u
#define TKD_LREG_STATUS_ANALYSIS_LSB     28u
#define TKD_LREG_STATUS_ANALYSIS_W       3u

#define TKD_LREG_RATE                    0x0088u
#define TKD_LREG_RATE_RST                0x00000000u
#define TKD_LREG_RATE_VALUE_LSB          0u
#define TKD_LREG_RATE_VALUE_W            32u

#define TKD_LREG_OFFSET                  0x008Cu
#define TKD_LREG_OFFSET_RST              0x00000000u
#define TKD_LREG_OFFSET_VALUE_LSB        0u
#define TKD_LREG_OFFSET_VALUE_W          32u

#define TKD_LREG_SNR                     0x0090u
#define TKD_LREG_SNR_RST                 0x00000000u
#define TKD_LREG_SNR_VALUE_LSB           0u
#define TKD_LREG_SNR_VALUE_W             16u

#define TKD_LREG_EVENT                   0x0094u
#define TKD_LREG_EVENT_RST               0x00000000u
#define TKD_LREG_EVENT_LOCK_LSB          0u
#define TKD_LREG_EVENT_LOCK_W            1u
#define TKD_LREG_EVENT_RESTART_LSB       1u
#define TKD_LREG_EVENT_RESTART_W         1u
#define TKD_LREG_EVENT_CLASS_LSB         2u
#define TKD_LREG_EVENT_CLASS_W           1u
#define TKD_LREG_EVENT_REFUSED_LSB       3u
#define TKD_LREG_EVENT_REFUSED_W         1u
#define TKD_LREG_EVENT_OVERFLOW_LSB      4u
#define TKD_LREG_EVENT_OVERFLOW_W        1u
#define TKD_LREG_EVENT_ERROR_LSB         5u
#define TKD_LREG_EVENT_ERROR_W           1u
#define TKD_LREG_EVENT_DESC_LSB          6u
#define TKD_LREG_EVENT_DESC_W            1u
#define TKD_LREG_EVENT_RECORD_LSB        7u
#define TKD_LREG_EVENT_RECORD_W          1u
#define TKD_LREG_EVENT_DROP_LSB          8u
#define TKD_LREG_EVENT_DROP_W            1u
#define TKD_LREG_EVENT_RECLASS_LSB       9u
#define TKD_LREG_EVENT_RECLASS_W         1u
#define TKD_LREG_EVENT_EXPIRED_LSB       10u
#define TKD_LREG_EVENT_EXPIRED_W         1u
#define TKD_LREG_EVENT_ADMISSION_LSB     11u
#define TKD_LREG_EVENT_ADMISSION_W       1u

#define TKD_LREG_EVENT_ENABLE            0x0098u
#define TKD_LREG_EVENT_ENABLE_RST        0x00000000u
#define TKD_LREG_EVENT_ENABLE_MASK_LSB   0u
#define TKD_LREG_EVENT_ENABLE_MASK_W     12u

/* lane counters, saturating */
#define TKD_LREG_CNT_OVERFLOW            0x00A0u
#define TKD_LREG_CNT_OVERFLOW_RST        0x00000000u
#define TKD_LREG_CNT_OVERFLOW_VALUE_LSB  0u
#define TKD_LREG_CNT_OVERFLOW_VALUE_W    32u

#define TKD_LREG_CNT_DROP                0x00A4u
#define TKD_LREG_CNT_DROP_RST            0x00000000u
#define TKD_LREG_CNT_DROP_VALUE_LSB      0u
#define TKD_LREG_CNT_DROP_VALUE_W        32u

#define TKD_LREG_CNT_RETRY               0x00A8u
#define TKD_LREG_CNT_RETRY_RST           0x00000000u
#define TKD_LREG_CNT_RETRY_VALUE_LSB     0u
#define TKD_LREG_CNT_RETRY_VALUE_W       32u

#define TKD_LREG_CNT_REFUSE              0x00ACu
#define TKD_LREG_CNT_REFUSE_RST          0x00000000u
#define TKD_LREG_CNT_REFUSE_VALUE_LSB    0u
#define TKD_LREG_CNT_REFUSE_VALUE_W      32u

#define TKD_LREG_CNT_ERROR               0x00B0u
#define TKD_LREG_CNT_ERROR_RST           0x00000000u
#define TKD_LREG_CNT_ERROR_VALUE_LSB     0u
#define TKD_LREG_CNT_ERROR_VALUE_W       32u

#define TKD_LREG_CNT_EXPIRE              0x00B4u
#define TKD_LREG_CNT_EXPIRE_RST          0x00000000u
#define TKD_LREG_CNT_EXPIRE_VALUE_LSB    0u
#define TKD_LREG_CNT_EXPIRE_VALUE_W      32u

/* descriptor ring */
#define TKD_LREG_RING_BASE_LO            0x00C0u
#define TKD_LREG_RING_BASE_LO_RST        0x00000000u
#define TKD_LREG_RING_BASE_LO_ADDR_LSB   4u
#define TKD_LREG_RING_BASE_LO_ADDR_W     28u

#define TKD_LREG_RING_BASE_HI            0x00C4u
#define TKD_LREG_RING_BASE_HI_RST        0x00000000u
#define TKD_LREG_RING_BASE_HI_ADDR_LSB   0u
#define TKD_LREG_RING_BASE_HI_ADDR_W     8u

#define TKD_LREG_RING_CTRL               0x00C8u
#define TKD_LREG_RING_CTRL_RST           0x00000000u
#define TKD_LREG_RING_CTRL_LOG2_SIZE_LSB 0u
#define TKD_LREG_RING_CTRL_LOG2_SIZE_W   4u
#define TKD_LREG_RING_CTRL_ENABLE_LSB    8u
#define TKD_LREG_RING_CTRL_ENABLE_W      1u

#define TKD_LREG_RING_HEAD               0x00CCu
#define TKD_LREG_RING_HEAD_RST           0x00000000u
#define TKD_LREG_RING_HEAD_INDEX_LSB     0u
#define TKD_LREG_RING_HEAD_INDEX_W       12u

#define TKD_LREG_RING_TAIL               0x00D0u
#define TKD_LREG_RING_TAIL_RST           0x00000000u
#define TKD_LREG_RING_TAIL_INDEX_LSB     0u
#define TKD_LREG_RING_TAIL_INDEX_W       12u

#define TKD_LREG_RING_DOORBELL           0x00D4u
#define TKD_LREG_RING_DOORBELL_RST       0x00000000u
#define TKD_LREG_RING_DOORBELL_ADD_LSB   0u
#define TKD_LREG_RING_DOORBELL_ADD_W     13u

/* status field codes */
#define TKD_LANE_STATE_W                 4u
#define TKD_LANE_OFF                     0u
#define TKD_LANE_TUNE                    1u
#define TKD_LANE_CAPTURE                 2u
#define TKD_LANE_ANALYSE                 3u
#define TKD_LANE_ADMIT                   4u
#define TKD_LANE_ACQUIRE                 5u
#define TKD_LANE_DECIDE                  6u
#define TKD_LANE_RUN                     7u
#define TKD_LANE_RECLASS                 8u
#define TKD_LANE_BACKOFF                 9u
#define TKD_LANE_DRAIN                   10u
#define TKD_LANE_RESET                   11u

#define TKD_REFUSE_W                     4u
#define TKD_REFUSE_NONE                  0u
#define TKD_REFUSE_QUOTA                 1u
#define TKD_REFUSE_RANGE                 2u
#define TKD_REFUSE_OVERLAP               3u
#define TKD_REFUSE_WEIGHT                4u
#define TKD_REFUSE_BANDWIDTH             5u
#define TKD_REFUSE_RESET                 6u
#define TKD_REFUSE_RELEASE               7u

#define TKD_ANALYSIS_W                   3u
#define TKD_ANALYSIS_NONE                0u
#define TKD_ANALYSIS_LOW_QUALITY         1u
#define TKD_ANALYSIS_BANDWIDTH           2u
#define TKD_ANALYSIS_LOW_SPS             3u
#define TKD_ANALYSIS_CANDIDATE           4u
#define TKD_ANALYSIS_CONFIRMED           5u
#define TKD_ANALYSIS_MISMATCH            6u
#define TKD_ANALYSIS_ABORT               7u

/* fixed rules checked at commit */
#define TKD_QUOTA_MARGIN_UNITS           2u

/* descriptor as posted, one 16-byte beat */
#define TKD_DESC_W                       128u
#define TKD_DESC_BYTES                   16u
#define TKD_DESC_ADDR_LSB                0u
#define TKD_DESC_ADDR_W                  40u
#define TKD_DESC_LEN_LSB                 64u
#define TKD_DESC_LEN_W                   24u

/* descriptor as completed */
#define TKD_CPL_ADDR_LSB                 0u
#define TKD_CPL_ADDR_W                   40u
#define TKD_CPL_DONE_LSB                 40u
#define TKD_CPL_DONE_W                   1u
#define TKD_CPL_RECORD_LSB               41u
#define TKD_CPL_RECORD_W                 1u
#define TKD_CPL_LAST_LSB                 42u
#define TKD_CPL_LAST_W                   1u
#define TKD_CPL_ERROR_LSB                43u
#define TKD_CPL_ERROR_W                  1u
#define TKD_CPL_TRUNCATED_LSB            44u
#define TKD_CPL_TRUNCATED_W              1u
#define TKD_CPL_BURST_LSB                48u
#define TKD_CPL_BURST_W                  16u
#define TKD_CPL_BYTES_LSB                64u
#define TKD_CPL_BYTES_W                  24u
#define TKD_CPL_SEQ_LSB                  96u
#define TKD_CPL_SEQ_W                    32u

/* burst record, three 16-byte beats */
#define TKD_REC_W                        384u
#define TKD_REC_BYTES                    48u
#define TKD_REC_TIMESTAMP_LSB            0u
#define TKD_REC_TIMESTAMP_W              64u
#define TKD_REC_FIRST_SEQ_LSB            64u
#define TKD_REC_FIRST_SEQ_W              32u
#define TKD_REC_SAMPLE_COUNT_LSB         96u
#define TKD_REC_SAMPLE_COUNT_W           32u
#define TKD_REC_FIRST_SYMBOL_LSB         128u
#define TKD_REC_FIRST_SYMBOL_W           32u
#define TKD_REC_SYMBOL_COUNT_LSB         160u
#define TKD_REC_SYMBOL_COUNT_W           32u
#define TKD_REC_FIRST_DROP_LSB           192u
#define TKD_REC_FIRST_DROP_W             32u
#define TKD_REC_DROP_COUNT_LSB           224u
#define TKD_REC_DROP_COUNT_W             32u
#define TKD_REC_RATE_LSB                 256u
#define TKD_REC_RATE_W                   32u
#define TKD_REC_OFFSET_LSB               288u
#define TKD_REC_OFFSET_W                 32u
#define TKD_REC_SNR_LSB                  320u
#define TKD_REC_SNR_W                    16u
#define TKD_REC_BURST_LSB                336u
#define TKD_REC_BURST_W                  16u
#define TKD_REC_BURST_COUNT_LSB          352u
#define TKD_REC_BURST_COUNT_W            8u
#define TKD_REC_SNR_LOW_LSB              360u
#define TKD_REC_SNR_LOW_W                1u
#define TKD_REC_RECLASS_LSB              361u
#define TKD_REC_RECLASS_W                1u
#define TKD_REC_SHORT_LSB                362u
#define TKD_REC_SHORT_W                  1u
#define TKD_REC_EPOCH_LSB                364u
#define TKD_REC_EPOCH_W                  4u
#define TKD_REC_CLASS_LSB                368u
#define TKD_REC_CLASS_W                  4u
#define TKD_REC_LANE_LSB                 372u
#define TKD_REC_LANE_W                   3u
#define TKD_REC_TRUNCATED_LSB            376u
#define TKD_REC_TRUNCATED_W              1u
#define TKD_REC_ERROR_LSB                377u
#define TKD_REC_ERROR_W                  1u
#define TKD_REC_ACQUISITION_LSB          378u
#define TKD_REC_ACQUISITION_W            1u
#define TKD_REC_REJECT_LSB               379u
#define TKD_REC_REJECT_W                 1u
#define TKD_REC_MERGED_LSB               380u
#define TKD_REC_MERGED_W                 1u
#define TKD_REC_DCODE_LSB                381u
#define TKD_REC_DCODE_W                  3u

/* address helpers */
#define TKD_LANE_ADDR(lane, reg) \
  (TKD_REG_LANE_BASE + (uint32_t)(lane) * TKD_REG_LANE_STRIDE + (reg))
#define TKD_LANE_ACTIVE_ADDR(lane, reg) \
  TKD_LANE_ADDR((lane), (reg) + TKD_LREG_ACTIVE)
#define TKD_TREE_NODE_ADDR(bank, node)                       \
  (TKD_REG_TREE_BASE + (uint32_t)(bank) * TKD_REG_TREE_BANK_STRIDE + \
   (uint32_t)(node) * TKD_REG_TREE_NODE_STRIDE)
#define TKD_DET_ADDR(entry, reg) \
  ((reg) + (uint32_t)(entry) * TKD_REG_DET_STRIDE)

/* field access */
#define TKD_FIELD_MASK(width) \
  ((width) >= 32u ? 0xFFFFFFFFu : ((1u << ((width) & 31u)) - 1u))
#define TKD_FIELD_GET(word, lsb, width) \
  (((uint32_t)(word) >> (lsb)) & TKD_FIELD_MASK(width))
#define TKD_FIELD_PUT(value, lsb, width) \
  (((uint32_t)(value) & TKD_FIELD_MASK(width)) << (lsb))

#endif
