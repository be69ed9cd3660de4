// Larkspur-D2D shared definitions

`ifndef LK_DEFS_VH
`define LK_DEFS_VH

// Datapath widths of one module; a build of MODULES modules has MODULES times
// the data and lane bits, module m on the m-th slice
`define LK_DATA_W        2048
`define LK_BEAT_BYTES    256
`define LK_LANES         4
`define LK_LANE_W        512
`define LK_LANE_BYTES    64
`define LK_CHUNK_BYTES   16
`define LK_CHUNKS        16
`define LK_PHASE_W       4
`define LK_MODULES_MAX   2

// Data slices of the transmit arbiter, each holding the same bits of every lane
`define LK_TXARB_SLICES  8

// Transmit gearbox slices, each of the same byte columns of every chunk
`define LK_GB_SLICES     4
`define LK_GB_SLICE_W    2

// Retry sizes
`define LK_SEQ_W         8
`define LK_WIN_UNITS     64
`define LK_WIN_W         7
`define LK_RAM_AW        6
`define LK_TIMER_W       9
`define LK_TIMER_MAX     9'h1FF
`define LK_REPLAY_CNT_W  2

// Per-lane kind on the slot word
`define LK_KIND_W        2
`define LK_KIND_FILL     2'd0
`define LK_KIND_ACKNOP   2'd1
`define LK_KIND_PAYLOAD  2'd2

// Flit header fields
`define LK_HDR_W         16
`define LK_HDR_TYPE      1:0
`define LK_HDR_STACK     2
`define LK_HDR_NUMKIND   3
`define LK_HDR_NUM       11:4
`define LK_HDR_NAK       12
`define LK_HDR_CREDIT    15:13

`define LK_TYPE_NOP      2'd0
`define LK_TYPE_PAYLOAD  2'd1

`define LK_NUMKIND_SEQ   1'b0
`define LK_NUMKIND_ACK   1'b1

// NOP flit body: full cumulative credit count in bytes 2 and 3
`define LK_NOP_CREDIT_LSB 16
`define LK_NOP_CREDIT_W   16

// Flit formats
`define LK_FMT_W         3
`define LK_FMT_RAW       3'd0
`define LK_FMT_STD       3'd1
`define LK_FMT_LAT       3'd2
`define LK_FMT_LATSPARE  3'd3
`define LK_FMT_68B       3'd4

// Byte positions in 256B formats
`define LK_STD_CRC_BYTE      252
`define LK_LAT_CRC0_BYTE     124
`define LK_LAT_CRC1_BYTE     252
`define LK_LAT_SPARE_BYTE    250
`define LK_68B_FLIT_BYTES    68
`define LK_68B_GROUP_BYTES   272
`define LK_68B_GROUP_CHUNKS  17

// CRC definitions
`define LK_CRC32_POLY    32'hEDB88320
`define LK_CRC16_POLY    16'h1021
`define LK_CRC16_INIT    16'hFFFF

// Multiplexing modes
`define LK_MUX_W         2
`define LK_MUX_SINGLE    2'd0
`define LK_MUX_STATIC    2'd1
`define LK_MUX_DYNAMIC   2'd2

// Link and stack states, on both the raw and the flit port state buses
`define LK_STATE_W         4
`define LK_ST_RESET        4'h0
`define LK_ST_ACTIVE       4'h1
`define LK_ST_ACTIVE_PMNAK 4'h3
`define LK_ST_L1           4'h4
`define LK_ST_L2           4'h8
`define LK_ST_LINKRESET    4'h9
`define LK_ST_LINKERROR    4'hA
`define LK_ST_RETRAIN      4'hB
`define LK_ST_DISABLED     4'hC

// Requests use the same codes, with NOP for no request
`define LK_REQ_NOP         4'h0

// Sideband message fields
`define LK_SB_W          64
`define LK_SB_OPC        5:0
`define LK_SB_STACK      6
`define LK_SB_PAYLOAD    62:7
`define LK_SB_PAYLOAD_W  56
`define LK_SB_PARITY     63

// Sideband opcodes
`define LK_OPC_W         6
`define LK_OPC_ADV_CAP   6'h01
`define LK_OPC_FIN_CAP   6'h02
`define LK_OPC_ADV_STALL 6'h03
`define LK_OPC_FIN_STALL 6'h04
`define LK_OPC_CAP_RESTART 6'h05
`define LK_OPC_LM_REQ    6'h08
`define LK_OPC_LM_RSP    6'h09
`define LK_OPC_LM_PMNAK  6'h0A
`define LK_OPC_PAR_REQ   6'h10
`define LK_OPC_PAR_ACK   6'h11
`define LK_OPC_PAR_NAK   6'h12

// Capability word, bit positions within the sideband payload
`define LK_CAP_W            25
`define LK_CAP_FMT_RAW      0
`define LK_CAP_FMT_STD      1
`define LK_CAP_FMT_LAT      2
`define LK_CAP_FMT_LATSPARE 3
`define LK_CAP_FMT_68B      4
`define LK_CAP_RETRY        5
`define LK_CAP_MUX_STATIC   6
`define LK_CAP_MUX_DYNAMIC  7
`define LK_CAP_STACK0       8
`define LK_CAP_STACK1       9
`define LK_CAP_LIMIT0       10
`define LK_CAP_LIMIT1       11
`define LK_CAP_RETIMER      12
`define LK_CAP_CREDITS      21:13
`define LK_CAP_DP           22
`define LK_CAP_STREAMING    23
`define LK_CAP_MODULES      24

// Retimer credits
`define LK_CREDIT_W      9
`define LK_CREDIT_UNIT_W 13

// Timeouts in timebase ticks: 8192 ticks lies inside 8 ms -0%/+50%
`define LK_TICK_CNT_W    14
`define LK_TIMEOUT_TICKS 14'd8192
`define LK_STALL_TICKS   14'd2048

// Parity
`define LK_PAR_N_W       2
`define LK_PAR_N1        2'd0
`define LK_PAR_N2        2'd1
`define LK_PAR_N4        2'd2
// N code of a request that asks for no parity
`define LK_PAR_OFF       2'd3

// Parity request number, payload bits 9:2 of PAR_REQ, PAR_ACK and PAR_NAK
`define LK_PAR_TAG_W     8
`define LK_PAR_TAG_LSB   2

// Error log bits
`define LK_ERR_W             8
`define LK_CE_CRC            0
`define LK_CE_SEQ_GAP        1
`define LK_CE_REPLAY_TIMEOUT 2
`define LK_CE_REPLAY_ROLL    3
`define LK_CE_PARITY         4
`define LK_CE_SB             5
`define LK_CE_PHY            6
`define LK_UE_ACK_WINDOW     0
`define LK_UE_CAP_TIMEOUT    1
`define LK_UE_HS_TIMEOUT     2
`define LK_UE_RESOLVE        3
`define LK_UE_SLOT_RULE      4
`define LK_UE_CLOSED_STACK   5
`define LK_UE_PHY            6

// Per-module error log bits
`define LK_ME_CRC0           0
`define LK_ME_CRC1           1
`define LK_ME_PARITY0        4
`define LK_ME_PARITY1        5

// APB
`define LK_APB_AW        12

`endif
