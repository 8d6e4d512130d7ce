`ifndef PG_DEFS_VH
`define PG_DEFS_VH

// bundle and slot
`define PG_SLOT_W           32
`define PG_BUNDLE_STRIDE    32
`define PG_MAX_UNITS        8
`define PG_MAX_CORES        8
`define PG_REG_IDX_W        6
`define PG_PRED_IDX_W       3
`define PG_NUM_PREDS        8
`define PG_NUM_ACC          4
`define PG_ACC_IDX_W        2
`define PG_ACC_W            40
`define PG_PC_W             10
`define PG_PTCM_DEPTH       1024

// slot fields
`define PG_F_CLASS          31:29
`define PG_F_OP             28:26
`define PG_F_PSENSE         25
`define PG_F_PRED           24:22
`define PG_F_RD             21:16
`define PG_F_RA             15:10
`define PG_F_RB             9:4
`define PG_F_FN             3:0
`define PG_F_IMM10          9:0
`define PG_F_IMM16          15:0
`define PG_F_SHAMT          8:4
`define PG_F_PD             18:16
`define PG_F_COND           21:19
`define PG_F_ACC            17:16
`define PG_F_ACC_HI         21:18
`define PG_F_ACC_SRC        11:10
`define PG_F_ACC_SRC_HI     15:12
`define PG_F_LOOP_LEVEL     21
`define PG_F_LOOP_COUNT     20:10
`define PG_F_LOOP_END       9:0

// operation classes
`define PG_CLASS_W          3
`define PG_CLASS_NOP        3'd0
`define PG_CLASS_ALU        3'd1
`define PG_CLASS_SHIFT      3'd2
`define PG_CLASS_MAC        3'd3
`define PG_CLASS_MEM        3'd4
`define PG_CLASS_CTRL       3'd5

// alu minor opcodes
`define PG_ALU_RR           3'd0
`define PG_ALU_ADDI         3'd1
`define PG_ALU_MOVI         3'd2
`define PG_ALU_MOVHI        3'd3
`define PG_ALU_CMP          3'd4
`define PG_ALU_CMPI         3'd5
`define PG_ALU_ANDI         3'd6
`define PG_ALU_ORI          3'd7

// alu register-register functions
`define PG_FN_ADD           4'd0
`define PG_FN_SUB           4'd1
`define PG_FN_AND           4'd2
`define PG_FN_OR            4'd3
`define PG_FN_XOR           4'd4
`define PG_FN_ANDN          4'd5
`define PG_FN_MIN           4'd6
`define PG_FN_MAX           4'd7
`define PG_FN_MINU          4'd8
`define PG_FN_MAXU          4'd9
`define PG_FN_MOV           4'd10
`define PG_FN_MFSR          4'd11

// compare conditions
`define PG_COND_EQ          3'd0
`define PG_COND_NE          3'd1
`define PG_COND_LT          3'd2
`define PG_COND_GE          3'd3
`define PG_COND_LTU         3'd4
`define PG_COND_GEU         3'd5

// special registers read by mfsr
`define PG_SR_CORE_ID       6'd0
`define PG_SR_TASK_ID       6'd1
`define PG_SR_EPC           6'd2
`define PG_SR_CAUSE         6'd3
`define PG_SR_CYCLE         6'd4

// shifter minor opcodes and functions
`define PG_SHIFT_RR         3'd0
`define PG_SHIFT_RI         3'd1
`define PG_SHIFT_SAT        3'd2
`define PG_SFN_SHL          4'd0
`define PG_SFN_SHR          4'd1
`define PG_SFN_SRA          4'd2
`define PG_SFN_ROR          4'd3
`define PG_SFN_SSHL         4'd4

// mac minor opcodes
`define PG_MAC_MUL          3'd0
`define PG_MAC_MAC          3'd1
`define PG_MAC_MSU          3'd2
`define PG_MAC_MACZ         3'd3
`define PG_MAC_ACCRD        3'd4
`define PG_MAC_ACCWR        3'd5
`define PG_MFN_HI_A         0
`define PG_MFN_HI_B         1
`define PG_MFN_UNSIGNED     2
`define PG_MFN_ROUND        0
`define PG_MFN_SAT          1

// memory minor opcodes
`define PG_MEM_LDW          3'd0
`define PG_MEM_LDH          3'd1
`define PG_MEM_LDHU         3'd2
`define PG_MEM_LDB          3'd3
`define PG_MEM_LDBU         3'd4
`define PG_MEM_STW          3'd5
`define PG_MEM_STH          3'd6
`define PG_MEM_STB          3'd7

// control minor opcodes
`define PG_CTRL_BR          3'd0
`define PG_CTRL_CALL        3'd1
`define PG_CTRL_JR          3'd2
`define PG_CTRL_LOOP        3'd3
`define PG_CTRL_LOOPR       3'd4
`define PG_CTRL_RETI        3'd5
`define PG_CTRL_HALT        3'd6

// operator mix, three bits per unit
`define PG_OPS_W            3
`define PG_OPS_ALU          0
`define PG_OPS_SHIFT        1
`define PG_OPS_MAC          2

// required-class mask of a task
`define PG_REQ_ALU          0
`define PG_REQ_SHIFT        1
`define PG_REQ_MAC          2
`define PG_REQ_MEM          3

// latencies
`define PG_LAT_ALU          1
`define PG_LAT_MAC          2
`define PG_LAT_LOAD         3

// exception causes
`define PG_CAUSE_NONE       4'd0
`define PG_CAUSE_ILLEGAL    4'd1
`define PG_CAUSE_BUS        4'd2
`define PG_CAUSE_UNREPAIR   4'd3

// cluster address map
`define PG_ADDR_OWN_BASE    32'h0000_0000
`define PG_ADDR_DTCM_BASE   32'h1000_0000
`define PG_ADDR_TASK_BASE   32'h1800_0000
`define PG_ADDR_PTCM_BASE   32'h2000_0000
`define PG_ADDR_CSR_BASE    32'h3000_0000
`define PG_ADDR_EXT_BASE    32'h4000_0000
`define PG_WINDOW_SHIFT     20
`define PG_DTCM_BYTES       32'h0001_0000
`define PG_DTCM_ADDR_W      16
`define PG_DTCM_BANKS       4
`define PG_DTCM_BANK_DEPTH  4096
`define PG_DTCM_WORD_W      39
`define PG_ECC_W            7
`define PG_DEFECT_BASE      16'hFF00
`define PG_CSR_BYTES        32'h0001_0000

// internal bus
`define PG_BUS_AW           32
`define PG_BUS_DW           128
`define PG_BUS_SW           16
`define PG_BUS_LEN_W        4
`define PG_RSP_OKAY         2'b00
`define PG_RSP_SLVERR       2'b10
`define PG_RSP_DECERR       2'b11

// axi
`define PG_AXI_ID_W         5
`define PG_AXI_REPAIR_ID    8
`define PG_AXI_DW           128
`define PG_AXI_SW           16
`define PG_AXIL_DW          32

// register block offsets, shared by host and cluster map
`define PG_REG_ID           16'h0000
`define PG_REG_CONFIG       16'h0004
`define PG_REG_CTRL         16'h0008
`define PG_REG_STATUS       16'h000C
`define PG_REG_IRQ_STATUS   16'h0010
`define PG_REG_IRQ_ENABLE   16'h0014
`define PG_REG_BOOT_TABLE   16'h0018
`define PG_REG_NUM_TASKS    16'h001C
`define PG_REG_WIN_BASE     16'h0020
`define PG_REG_BOOT_CYCLES  16'h0024
`define PG_REG_UNIT_OPS     16'h0040
`define PG_REG_TASK_BASE    16'h0100
`define PG_REG_TASK_STRIDE  16'h0020
`define PG_REG_REMAP_BASE   16'h0200
`define PG_REG_CORE_BASE    16'h0400
`define PG_REG_CORE_STRIDE  16'h0040
`define PG_REG_XFER_BASE    16'h0800
`define PG_REG_XFER_STRIDE  16'h0020
`define PG_HOST_WIN_BASE    32'h0001_0000
`define PG_HOST_WIN_BYTES   32'h0001_0000
`define PG_ID_VALUE         32'h5047_0100
`define PG_IDCODE           32'h1504_7001
`define PG_IR_W             4
`define PG_IR_IDCODE        4'b0001
`define PG_IR_DEBUG         4'b1000
`define PG_IR_BYPASS        4'b1111

// per-core register offsets within a core block
`define PG_CORE_CTRL        6'h00
`define PG_CORE_STATE       6'h04
`define PG_CORE_ENTRY       6'h08
`define PG_CORE_VBASE       6'h0C
`define PG_CORE_EPC         6'h10
`define PG_CORE_CAUSE       6'h14
`define PG_CORE_CYCLES      6'h18
`define PG_CORE_BUNDLES     6'h1C
`define PG_CORE_INTERLOCK   6'h20
`define PG_CORE_HOLD_BANK   6'h24
`define PG_CORE_HOLD_MERGE  6'h28
`define PG_CORE_HOLD_REMOTE 6'h2C
`define PG_CORE_HOLD_EXT    6'h30
`define PG_CORE_ECC_COUNT   6'h34
`define PG_CORE_ECC_ADDR    6'h38
`define PG_CORE_ECC_STATUS  6'h3C

// transfer controller register offsets within its block
`define PG_XFER_DESC        5'h00
`define PG_XFER_CTRL        5'h04
`define PG_XFER_STATUS      5'h08
`define PG_XFER_ERR_ADDR    5'h0C

// transfer controller STATUS bits
`define PG_XFER_STATUS_BUSY    0
`define PG_XFER_STATUS_DONE    1
`define PG_XFER_STATUS_ERROR   2
`define PG_XFER_STATUS_ABORTED 3
`define PG_XFER_STATUS_CODE    4

// transfer descriptor, four words
`define PG_DESC_SRC         2'd0
`define PG_DESC_DST         2'd1
`define PG_DESC_LEN         2'd2
`define PG_DESC_NEXT        2'd3

// task table entry, eight words
`define PG_TASK_PROG_ADDR   3'd0
`define PG_TASK_PROG_LEN    3'd1
`define PG_TASK_DATA_ADDR   3'd2
`define PG_TASK_DATA_LEN    3'd3
`define PG_TASK_DATA_DST    3'd4
`define PG_TASK_ENTRY       3'd5
`define PG_TASK_REQ         3'd6
`define PG_TASK_FLAGS       3'd7

// core state codes
`define PG_STATE_W          4
`define PG_ST_STARTUP       4'd0
`define PG_ST_SELFTEST      4'd1
`define PG_ST_SELFTEST_DONE 4'd2
`define PG_ST_GUARD_PASSED  4'd3
`define PG_ST_GUARD_DECLINED 4'd4
`define PG_ST_REPAIR_DONE   4'd5
`define PG_ST_REPAIR_FAILED 4'd6
`define PG_ST_LOADING       4'd7
`define PG_ST_RUNNING       4'd8
`define PG_ST_HALTED        4'd9
`define PG_ST_EXCEPTION     4'd10
`define PG_ST_IDLE          4'd11

// repair and firewall registers of the register block
`define PG_REG_REPAIR_CFG     16'h0028
`define PG_REG_COORD          16'h002C
`define PG_REG_BARRIER_LIMIT  16'h0030
`define PG_REG_WATCHDOG_LIMIT 16'h0034
`define PG_REG_FW_ADDR        16'h0038
`define PG_REG_FW_INFO        16'h003C
`define PG_REG_TASK_STATE     16'h0240
`define PG_REG_IRQ_ROUTE      16'h0600
`define PG_REG_IRQ_PENDING    16'h0680
`define PG_REG_REPAIR_BASE    16'h1000
`define PG_REG_REPAIR_STRIDE  16'h0100
`define PG_REPAIR_CFG_RESET   2'b11
`define PG_BARRIER_RESET      32'h0002_0000
`define PG_WATCHDOG_RESET     32'h0000_4000

// repair block offsets within a core's repair block
`define PG_REP_FMAP_OP        8'h00
`define PG_REP_FMAP_MUX       8'h04
`define PG_REP_FMAP_PATH      8'h08
`define PG_REP_DEFECT         8'h40
`define PG_REP_ROUTER         8'h44
`define PG_REP_REROUTES       8'h48
`define PG_REP_FALLBACK       8'h4C
`define PG_REP_FALLBACK_UNMARKED 8'h50
`define PG_REP_ENGINE_MARKED  8'h54
`define PG_REP_ENGINE_CYCLES  8'h58
`define PG_REP_SELFTEST_CYCLES 8'h5C
`define PG_REP_KEY            8'h60
`define PG_REP_REPAIR_CTRL    8'h64
`define PG_REP_REPAIR_STATUS  8'h68
`define PG_REP_REBIND_LEN     8'h6C
`define PG_REP_DUP_CTRL       8'h70
`define PG_REP_DUP_STATUS     8'h74
`define PG_REP_DUP_PAIRS      8'h78
`define PG_REP_DUP_MISMATCHES 8'h7C
`define PG_REP_DUP_RECORD     8'h80
`define PG_REP_DUP_SUSPECT    8'h84
`define PG_REP_DUP_PARTICIPANTS 8'h88

// on-line duplicated execution: DUP_CTRL, DUP_STATUS, clear pulses and DUP_RECORD fields
`define PG_DUP_EPOCH          1024
`define PG_DUP_CTRL_W         2
`define PG_DUP_CTRL_ENABLE    0
`define PG_DUP_CTRL_HALT      1
`define PG_DUP_STATUS_W       2
`define PG_DUP_STATUS_MISMATCH 0
`define PG_DUP_STATUS_HALTED  1
`define PG_DUP_CLEAR_W        3
`define PG_DUP_CLEAR_MISMATCH 0
`define PG_DUP_CLEAR_HALTED   1
`define PG_DUP_CLEAR_PARTICIPANTS 2
`define PG_DUP_RECORD_PC      9:0
`define PG_DUP_RECORD_PRIMARY 14:12
`define PG_DUP_RECORD_DUPLICATE 18:16
`define PG_DUP_RECORD_OPERATOR 21:20
`define PG_DUP_RECORD_VALID   31
`define PG_DUP_OPERATOR_W     2
`define PG_DUP_CHECK_W        33
`define PG_DUP_MAC_CHECK_W    73

// DEFECT fields
`define PG_DEFECT_CLASS_ALU   0
`define PG_DEFECT_CLASS_SHIFT 1
`define PG_DEFECT_CLASS_MAC   2
`define PG_DEFECT_CLASS_MEM   3
`define PG_DEFECT_DIAG_DONE   8
`define PG_DEFECT_KAT_PASS    9
`define PG_DEFECT_PORT_PASS   10
`define PG_DEFECT_GUARD_PASS  11

// guard keys and defect record
`define PG_KEY_FIRST          32'h4B45_5931
`define PG_KEY_SECOND         32'h4B45_5932
`define PG_RECORD_MARKER_BASE 32'h5044_5200
`define PG_RECORD_MARKER      8'h00
`define PG_RECORD_DEFECT      8'h04
`define PG_RECORD_FMAP_OP     8'h08
`define PG_RECORD_FMAP_MUX    8'h0C
`define PG_RECORD_FMAP_PATH   8'h10
`define PG_RECORD_SELFTEST_CYCLES 8'h30

// fallback marks, inside a program TCM window
`define PG_MARK_OFFSET        32'h0008_0000

// fault-map operators, operands and paths
`define PG_OPERATOR_ALU       0
`define PG_OPERATOR_SHIFT     1
`define PG_OPERATOR_MAC       2
`define PG_OPERAND_A          0
`define PG_OPERAND_B          1
`define PG_PATH_RESULT        0
`define PG_PATH_WRITEBACK     1

// self-test sessions, pattern generator and signature register
`define PG_SESSION_ALU        0
`define PG_SESSION_SHIFT      1
`define PG_SESSION_MAC        2
`define PG_SESSION_MUX        3
`define PG_SESSION_PATH       5
`define PG_SESSIONS_MAX       37
`define PG_CORNER_PATTERNS    256
`define PG_WALK_PATTERNS      512
`define PG_RANDOM_PATTERNS    2048
`define PG_PORT_PATTERNS      64
`define PG_LFSR_SEED          32'hACE1_0000
`define PG_LFSR_TAPS          32'h0040_0007
`define PG_MISR_W             40
`define PG_MISR_TAPS          40'h40_0028_0001

// self-test observation select
`define PG_OBSERVE_W          3
`define PG_OBSERVE_ALU        3'd0
`define PG_OBSERVE_SHIFT      3'd1
`define PG_OBSERVE_MAC        3'd2
`define PG_OBSERVE_OPERAND_A  3'd3
`define PG_OBSERVE_OPERAND_B  3'd4

// coordinator phases (COORD.PHASE) and task progress (TASK_STATE)
`define PG_PHASE_IDLE         3'd0
`define PG_PHASE_LOCAL        3'd1
`define PG_PHASE_ELECTION     3'd2
`define PG_PHASE_GLOBAL       3'd3
`define PG_PHASE_RELEASED     3'd4
`define PG_PROGRESS_NONE      3'd0
`define PG_PROGRESS_PROGRAM   3'd1
`define PG_PROGRESS_DATA      3'd2
`define PG_PROGRESS_REBOUND   3'd3
`define PG_PROGRESS_RELEASED  3'd4

// initiator numbers as AXI IDs
`define PG_ID_LSU_BASE        5'd0
`define PG_ID_REPAIR_BASE     5'd8
`define PG_ID_HOST            5'd16
`define PG_ID_DEBUG           5'd17

// interrupt sources
`define PG_IRQ_SOURCES        32
`define PG_IRQ_SRC_W          5
`define PG_IRQ_SRC_BOOT_DONE  5'd16
`define PG_IRQ_SRC_BOOT_ERROR 5'd17
`define PG_IRQ_SRC_TASKS_END  5'd18
`define PG_IRQ_SRC_EXCEPTION  5'd19
`define PG_IRQ_SRC_ECC        5'd20
`define PG_IRQ_SRC_BUS_ERROR  5'd21
`define PG_IRQ_SRC_FIREWALL   5'd22
`define PG_IRQ_SRC_XFER_DONE  5'd23
`define PG_IRQ_SRC_XFER_ERROR 5'd24
`define PG_IRQ_SRC_DUP        5'd25
`define PG_IRQ_STATUS_W       8
`define PG_IRQ_STATUS_DUP     7
`define PG_IRQ_ROUTE_TASK     2:0
`define PG_IRQ_ROUTE_ENABLE   3
`define PG_IRQ_ROUTE_PRIO     7:4
`define PG_CAUSE_IRQ          4'd4

// debug access register of the TAP
`define PG_DBG_DR_W           68
`define PG_DBG_DATA           31:0
`define PG_DBG_ADDR           63:32
`define PG_DBG_OP             67:64
`define PG_DBG_STATUS         33:32
`define PG_DBG_HALTED         41:34
`define PG_DBG_OP_NOP         4'd0
`define PG_DBG_OP_HALT        4'd1
`define PG_DBG_OP_RESUME      4'd2
`define PG_DBG_OP_STEP        4'd3
`define PG_DBG_OP_STATUS      4'd4
`define PG_DBG_OP_REG_READ    4'd5
`define PG_DBG_OP_REG_WRITE   4'd6
`define PG_DBG_OP_MEM_READ    4'd7
`define PG_DBG_OP_MEM_WRITE   4'd8
`define PG_DBG_OP_BP_WRITE    4'd9
`define PG_DBG_OP_BP_READ     4'd10
`define PG_DBG_OK             2'd0
`define PG_DBG_ERROR          2'd1
`define PG_DBG_BUSY           2'd3
`define PG_DBG_ADDR_CORE      18:16
`define PG_DBG_ADDR_SPACE     10:8
`define PG_DBG_ADDR_INDEX     5:0
`define PG_DBG_BP_ENABLE      31
`define PG_NUM_BREAKPOINTS    4

// debug register spaces and control-space indices
`define PG_DBG_SPACE_W        3
`define PG_DBG_SPACE_GPR      3'd0
`define PG_DBG_SPACE_PRED     3'd1
`define PG_DBG_SPACE_ACC_LO   3'd2
`define PG_DBG_SPACE_ACC_HI   3'd3
`define PG_DBG_SPACE_CTRL     3'd4
`define PG_DBG_CTRL_PC        6'd0
`define PG_DBG_CTRL_LOOP_ON   6'd1
`define PG_DBG_CTRL_L0_START  6'd2
`define PG_DBG_CTRL_L0_END    6'd3
`define PG_DBG_CTRL_L0_COUNT  6'd4
`define PG_DBG_CTRL_L1_START  6'd5
`define PG_DBG_CTRL_L1_END    6'd6
`define PG_DBG_CTRL_L1_COUNT  6'd7
`define PG_DBG_CTRL_EPC       6'd8
`define PG_DBG_CTRL_CAUSE     6'd9
`define PG_DBG_CTRL_IMASK     6'd10
`define PG_DBG_CTRL_BRANCHES  6'd11

// reason of the last halt, as the debug module reports it
`define PG_HALT_OTHER         2'd0
`define PG_HALT_REQUEST       2'd1
`define PG_HALT_STEP          2'd2
`define PG_HALT_BREAKPOINT    2'd3

`endif
