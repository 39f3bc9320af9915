// build size, the shipped block is 8 lanes and a pool of 32,768 samples. The
// proofs and the small lint build set TKD_BUILD_LANES=2 and TKD_BUILD_POOL=256.
`ifndef TKD_BUILD_LANES
`define TKD_BUILD_LANES 8
`endif
`ifndef TKD_BUILD_POOL
`define TKD_BUILD_POOL 32768
`endif

// lanes and calendar
localparam TKD_LANES = `TKD_BUILD_LANES;
localparam TKD_LANE_W = $clog2(TKD_LANES);
localparam TKD_SLOTS = 64;
localparam TKD_SLOT_W = $clog2(TKD_SLOTS);
localparam TKD_SLOTS_RESERVED_MAX = 56;

// adc stream, tdata is {q, i}
localparam TKD_ADC_W = 12;
localparam TKD_ADC_BUS_W = 24;

// complex lane samples, {q, i} two's complement
localparam TKD_SMP_W = 16;
localparam TKD_CPX_W = 32;

// tags
localparam TKD_SEQ_W = 32;
localparam TKD_EPOCH_W = 4;
localparam TKD_TS_W = 64;
localparam TKD_BURST_W = 16;

// tagged lane sample from tkd_ddc, {epoch, seq, q, i}
localparam TKD_LS_I_LSB = 0;
localparam TKD_LS_Q_LSB = 16;
localparam TKD_LS_SEQ_LSB = 32;
localparam TKD_LS_EPOCH_LSB = 64;
localparam TKD_LS_W = 68;

// demod sample from tkd_cap, tagged lane sample plus flags
localparam TKD_DS_FLAG_LSB = 68;
localparam TKD_DS_FLAG_W = 2;
localparam TKD_DS_W = 70;
localparam TKD_DS_FLAG_BOUNDARY = 0;
localparam TKD_DS_FLAG_BLOCK = 1;

// decimation, D = 4 << dcode
localparam TKD_DCODE_W = 3;
localparam TKD_DCODE_MAX = 6;

// nco
localparam TKD_NCO_W = 32;

// capture pool of 32 ring units, a ring holds at least two
localparam TKD_CAP_WORD_SMP = 8;
localparam TKD_CAP_WORD_W = 256;
localparam TKD_POOL = `TKD_BUILD_POOL;
localparam TKD_RING_UNITS = 32;
localparam TKD_RING_UNIT = TKD_POOL / TKD_RING_UNITS;
localparam TKD_RING_MIN_UNITS = 2;
localparam TKD_CAP_WORDS = TKD_POOL / TKD_CAP_WORD_SMP;
localparam TKD_CAP_ADDR_W = $clog2(TKD_CAP_WORDS);
localparam TKD_RING_UNIT_LOG2 = $clog2(TKD_RING_UNIT / TKD_CAP_WORD_SMP);

// capture length, C = 2 << clen ring units (2048 << clen samples when shipped)
localparam TKD_CAPTURE_MIN = TKD_RING_MIN_UNITS * TKD_RING_UNIT;
localparam TKD_CLEN_W = 2;
localparam TKD_CLEN_2K = 2'd0;
localparam TKD_CLEN_4K = 2'd1;
localparam TKD_CLEN_8K = 2'd2;

// spectra
localparam TKD_PSD_LOG2N = 12;
localparam TKD_CYC_LOG2N = 13;
localparam TKD_DET_MAX = 16;

// classes
localparam TKD_CLS_W = 4;
localparam TKD_CLS_NONE = 4'd0;
localparam TKD_CLS_BPSK = 4'd1;
localparam TKD_CLS_QPSK = 4'd2;
localparam TKD_CLS_8PSK = 4'd3;
localparam TKD_CLS_16APSK = 4'd4;
localparam TKD_CLS_32APSK = 4'd5;
localparam TKD_CLS_16QAM = 4'd6;
localparam TKD_CLS_64QAM = 4'd7;
localparam TKD_CLS_REJECT = 4'd15;

// psk order hint from tkd_cyc
localparam TKD_HINT_W = 2;
localparam TKD_HINT_NONE = 2'd0;
localparam TKD_HINT_PSK2 = 2'd1;
localparam TKD_HINT_PSK4 = 2'd2;
localparam TKD_HINT_PSK8 = 2'd3;

// soft output, 64 llrs in three beats
localparam TKD_LLR_W = 6;
localparam TKD_LLR_GROUP = 64;
localparam TKD_BEAT_W = 128;
localparam TKD_GROUP_BEATS = 3;

// bus widths
localparam TKD_AXIL_ADDR_W = 16;
localparam TKD_AXIL_DATA_W = 32;
localparam TKD_AXI_ADDR_W = 40;
localparam TKD_AXI_DATA_W = 128;
localparam TKD_AXI_ID_W = 4;
localparam TKD_AXI_LEN_W = 8;
