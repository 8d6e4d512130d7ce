#ifndef PG_REGS_H
#define PG_REGS_H

/* cluster address map */
#define PG_OWN_DTCM_BASE        0x00000000u
#define PG_DTCM_BASE            0x10000000u
#define PG_TASK_DTCM_BASE       0x18000000u
#define PG_PTCM_BASE            0x20000000u
#define PG_MARK_OFFSET          0x00080000u
#define PG_CSR_BASE             0x30000000u
#define PG_EXT_BASE             0x40000000u
#define PG_WINDOW_STRIDE        0x00100000u

#define PG_DTCM_ADDR(k)         (PG_DTCM_BASE + (unsigned)(k) * PG_WINDOW_STRIDE)
#define PG_TASK_DTCM_ADDR(t)    (PG_TASK_DTCM_BASE + (unsigned)(t) * PG_WINDOW_STRIDE)
#define PG_PTCM_ADDR(k)         (PG_PTCM_BASE + (unsigned)(k) * PG_WINDOW_STRIDE)
#define PG_BUNDLE_ADDR(k, b)    (PG_PTCM_ADDR(k) + (unsigned)(b) * PG_BUNDLE_BYTES)
#define PG_MARK_ADDR(k, b)      (PG_PTCM_ADDR(k) + PG_MARK_OFFSET + (unsigned)(b) * 4u)

#define PG_DTCM_BYTES           0x00010000u
#define PG_DEFECT_RECORD        0x0000FF00u
#define PG_BUNDLE_BYTES         32u
#define PG_PTCM_DEPTH           1024u
#define PG_MAX_CORES            8u
#define PG_MAX_UNITS            8u

/* host port */
#define PG_HOST_WIN_BASE        0x00010000u
#define PG_HOST_WIN_BYTES       0x00010000u

/* cluster registers */
#define PG_REG_ID               0x0000u
#define PG_REG_CONFIG           0x0004u
#define PG_REG_CTRL             0x0008u
#define PG_REG_STATUS           0x000Cu
#define PG_REG_IRQ_STATUS       0x0010u
#define PG_REG_IRQ_ENABLE       0x0014u
#define PG_REG_BOOT_TABLE       0x0018u
#define PG_REG_NUM_TASKS        0x001Cu
#define PG_REG_WIN_BASE         0x0020u
#define PG_REG_BOOT_CYCLES      0x0024u
#define PG_REG_REPAIR_CFG       0x0028u
#define PG_REG_COORD            0x002Cu
#define PG_REG_BARRIER_LIMIT    0x0030u
#define PG_REG_WATCHDOG_LIMIT   0x0034u
#define PG_REG_FW_ADDR          0x0038u
#define PG_REG_FW_INFO          0x003Cu
#define PG_REG_UNIT_OPS(k)      (0x0040u + 4u * (unsigned)(k))
#define PG_REG_TASK(t, w)       (0x0100u + 32u * (unsigned)(t) + 4u * (unsigned)(w))
#define PG_REG_REMAP(t)         (0x0200u + 4u * (unsigned)(t))
#define PG_REG_TASK_STATE(t)    (0x0240u + 4u * (unsigned)(t))
#define PG_REG_CORE(k, off)     (0x0400u + 64u * (unsigned)(k) + (off))
#define PG_REG_IRQ_ROUTE(s)     (0x0600u + 4u * (unsigned)(s))
#define PG_REG_IRQ_PENDING      0x0680u
#define PG_REG_XFER(k, off)     (0x0800u + 32u * (unsigned)(k) + (off))
#define PG_REG_REPAIR(k, off)   (0x1000u + 256u * (unsigned)(k) + (off))

#define PG_ID_VALUE             0x50470100u
#define PG_IDCODE_VALUE         0x15047001u

/* CONFIG */
#define PG_CONFIG_CORES_SHIFT   0
#define PG_CONFIG_CORES_MASK    0x0000000Fu
#define PG_CONFIG_UNITS_SHIFT   4
#define PG_CONFIG_UNITS_MASK    0x000000F0u
#define PG_CONFIG_REGS_SHIFT    8
#define PG_CONFIG_REGS_MASK     0x0000FF00u
#define PG_CONFIG_IRQS_SHIFT    16
#define PG_CONFIG_IRQS_MASK     0x00FF0000u

/* CTRL */
#define PG_CTRL_BOOT            0x00000001u
#define PG_CTRL_FETCH           0x00000002u

/* STATUS */
#define PG_STATUS_BUSY          0x00000001u
#define PG_STATUS_DONE          0x00000002u
#define PG_STATUS_ERROR         0x00000004u
#define PG_STATUS_ENDED_SHIFT   8
#define PG_STATUS_ENDED_MASK    0x0000FF00u

/* IRQ_STATUS and IRQ_ENABLE */
#define PG_IRQ_BOOT_DONE        0x00000001u
#define PG_IRQ_BOOT_ERROR       0x00000002u
#define PG_IRQ_TASKS_ENDED      0x00000004u
#define PG_IRQ_CORE_EXCEPTION   0x00000008u
#define PG_IRQ_ECC_UNCORR       0x00000010u
#define PG_IRQ_BUS_ERROR        0x00000020u
#define PG_IRQ_FIREWALL         0x00000040u
#define PG_IRQ_DUP_MISMATCH     0x00000080u

/* IRQ_ROUTE_s and the cluster event sources */
#define PG_IRQ_ROUTE_TASK_MASK  0x00000007u
#define PG_IRQ_ROUTE_ENABLE     0x00000008u
#define PG_IRQ_ROUTE_PRIO_SHIFT 4
#define PG_IRQ_ROUTE_PRIO_MASK  0x000000F0u
#define PG_IRQ_SOURCES          32u
#define PG_IRQ_SRC_LINE(n)      ((unsigned)(n))
#define PG_IRQ_SRC_BOOT_DONE    16u
#define PG_IRQ_SRC_BOOT_ERROR   17u
#define PG_IRQ_SRC_TASKS_ENDED  18u
#define PG_IRQ_SRC_EXCEPTION    19u
#define PG_IRQ_SRC_ECC_UNCORR   20u
#define PG_IRQ_SRC_ECC          PG_IRQ_SRC_ECC_UNCORR
#define PG_IRQ_SRC_BUS_ERROR    21u
#define PG_IRQ_SRC_FIREWALL     22u
#define PG_IRQ_SRC_XFER_DONE    23u
#define PG_IRQ_SRC_XFER_ERROR   24u
#define PG_IRQ_SRC_DUP_MISMATCH 25u
#define PG_IRQ_VECTOR(vbase, s) (((unsigned)(vbase) + 4u * ((unsigned)(s) + 1u)) % PG_PTCM_DEPTH)

/* NUM_TASKS and WIN_BASE */
#define PG_NUM_TASKS_MASK       0x0000000Fu
#define PG_WIN_BASE_MASK        0xFFFF0000u

/* REPAIR_CFG */
#define PG_REPAIR_CFG_SELFTEST  0x00000001u
#define PG_REPAIR_CFG_REBIND    0x00000002u
#define PG_REPAIR_CFG_RESET     0x00000003u

/* BARRIER_LIMIT and WATCHDOG_LIMIT, in cycles */
#define PG_BARRIER_LIMIT_RESET  0x00020000u
#define PG_WATCHDOG_LIMIT_RESET 0x00004000u

/* COORD */
#define PG_COORD_MASTER_SHIFT   0
#define PG_COORD_MASTER_MASK    0x00000007u
#define PG_COORD_MASTER_VALID   0x00000008u
#define PG_COORD_PHASE_SHIFT    4
#define PG_COORD_PHASE_MASK     0x00000070u
#define PG_COORD_SPARES_SHIFT   8
#define PG_COORD_SPARES_MASK    0x00000F00u
#define PG_COORD_ELECT_SHIFT    12
#define PG_COORD_ELECT_MASK     0x0000F000u

#define PG_PHASE_IDLE           0u
#define PG_PHASE_LOCAL          1u
#define PG_PHASE_ELECTION       2u
#define PG_PHASE_GLOBAL         3u
#define PG_PHASE_RELEASED       4u

/* FW_INFO */
#define PG_FW_INFO_ID_SHIFT     0
#define PG_FW_INFO_ID_MASK      0x0000001Fu
#define PG_FW_INFO_COUNT_SHIFT  8
#define PG_FW_INFO_COUNT_MASK   0x0000FF00u
#define PG_FW_INFO_VALID        0x80000000u

/* UNIT_OPS and FMAP_OP, three bits per unit */
#define PG_OPS_BITS             3
#define PG_OPS_ALU              0x1u
#define PG_OPS_SHIFT            0x2u
#define PG_OPS_MAC              0x4u
#define PG_OPS_UNIT_SHIFT(u)    (3u * (unsigned)(u))

/* REMAP and TASK_STATE */
#define PG_REMAP_CORE_MASK      0x00000007u
#define PG_TASK_PROGRESS_MASK   0x00000007u
#define PG_TASK_UNASSIGNED      0x00000010u

#define PG_PROGRESS_NONE        0u
#define PG_PROGRESS_PROGRAM     1u
#define PG_PROGRESS_DATA        2u
#define PG_PROGRESS_REBOUND     3u
#define PG_PROGRESS_RELEASED    4u

/* per-core block */
#define PG_CORE_CTRL            0x00u
#define PG_CORE_STATE           0x04u
#define PG_CORE_ENTRY           0x08u
#define PG_CORE_VBASE           0x0Cu
#define PG_CORE_EPC             0x10u
#define PG_CORE_CAUSE           0x14u
#define PG_CORE_CYCLES          0x18u
#define PG_CORE_BUNDLES         0x1Cu
#define PG_CORE_INTERLOCK       0x20u
#define PG_CORE_HOLD_BANK       0x24u
#define PG_CORE_HOLD_MERGE      0x28u
#define PG_CORE_HOLD_REMOTE     0x2Cu
#define PG_CORE_HOLD_EXT        0x30u
#define PG_CORE_ECC_COUNT       0x34u
#define PG_CORE_ECC_ADDR        0x38u
#define PG_CORE_ECC_STATUS      0x3Cu

#define PG_CORE_CTRL_START      0x00000001u
#define PG_CORE_CTRL_HALT       0x00000002u
#define PG_CORE_STATE_CODE_MASK 0x0000000Fu
#define PG_CORE_STATE_RUNNING   0x00000010u
#define PG_CORE_STATE_HALTED    0x00000020u
#define PG_CORE_PC_MASK         0x000003FFu
#define PG_CORE_VBASE_RESET     0x3C0u
#define PG_ECC_STATUS_UNCORR    0x00000001u
#define PG_ECC_STATUS_BUS       0x00000002u

/* core state codes */
#define PG_ST_STARTUP           0u
#define PG_ST_SELFTEST          1u
#define PG_ST_SELFTEST_DONE     2u
#define PG_ST_GUARD_PASSED      3u
#define PG_ST_GUARD_DECLINED    4u
#define PG_ST_REPAIR_DONE       5u
#define PG_ST_REPAIR_FAILED     6u
#define PG_ST_LOADING           7u
#define PG_ST_RUNNING           8u
#define PG_ST_HALTED            9u
#define PG_ST_EXCEPTION         10u
#define PG_ST_IDLE              11u

/* exception and interrupt causes */
#define PG_CAUSE_NONE           0u
#define PG_CAUSE_ILLEGAL        1u
#define PG_CAUSE_BUS            2u
#define PG_CAUSE_UNREPAIR       3u
#define PG_CAUSE_IRQ            4u

/* transfer controller block */
#define PG_XFER_DESC            0x00u
#define PG_XFER_CTRL            0x04u
#define PG_XFER_STATUS          0x08u
#define PG_XFER_ERR_ADDR        0x0Cu

#define PG_XFER_CTRL_START      0x00000001u
#define PG_XFER_STATUS_BUSY     0x00000001u
#define PG_XFER_STATUS_DONE     0x00000002u
#define PG_XFER_STATUS_ERROR    0x00000004u
#define PG_XFER_STATUS_ABORTED  0x00000008u
#define PG_XFER_STATUS_RESP_SHIFT 4
#define PG_XFER_STATUS_RESP_MASK  0x00000030u

#define PG_RESP_OKAY            0u
#define PG_RESP_SLVERR          2u
#define PG_RESP_DECERR          3u

/* transfer descriptor, four words */
#define PG_DESC_SRC             0
#define PG_DESC_DST             1
#define PG_DESC_LEN             2
#define PG_DESC_NEXT            3
#define PG_DESC_WORDS           4
#define PG_DESC_ALIGN           16u

/* task table */
#define PG_TASK_PROG_ADDR       0
#define PG_TASK_PROG_LEN        1
#define PG_TASK_DATA_ADDR       2
#define PG_TASK_DATA_LEN        3
#define PG_TASK_DATA_DST        4
#define PG_TASK_ENTRY           5
#define PG_TASK_REQ             6
#define PG_TASK_FLAGS           7
#define PG_TASK_WORDS           8
#define PG_TABLE_HEADER_BYTES   16u
#define PG_TABLE_ENTRY_BYTES    32u
#define PG_TABLE_ENTRY(t)       (PG_TABLE_HEADER_BYTES + PG_TABLE_ENTRY_BYTES * (unsigned)(t))

#define PG_REQ_ALU              0x1u
#define PG_REQ_SHIFT            0x2u
#define PG_REQ_MAC              0x4u
#define PG_REQ_MEM              0x8u

/* repair block */
#define PG_REPAIR_FMAP_OP       0x00u
#define PG_REPAIR_FMAP_MUX      0x04u
#define PG_REPAIR_FMAP_PATH(c)  (0x08u + 4u * (unsigned)(c))
#define PG_REPAIR_DEFECT        0x40u
#define PG_REPAIR_ROUTER        0x44u
#define PG_REPAIR_REROUTES      0x48u
#define PG_REPAIR_FALLBACK      0x4Cu
#define PG_REPAIR_FALLBACK_UNMARKED 0x50u
#define PG_REPAIR_ENGINE_MARKED 0x54u
#define PG_REPAIR_ENGINE_CYCLES 0x58u
#define PG_REPAIR_SELFTEST_CYCLES 0x5Cu
#define PG_REPAIR_KEY           0x60u
#define PG_REPAIR_CTRL          0x64u
#define PG_REPAIR_STATUS        0x68u
#define PG_REPAIR_REBIND_LEN    0x6Cu
#define PG_REPAIR_DUP_CTRL      0x70u
#define PG_REPAIR_DUP_STATUS    0x74u
#define PG_REPAIR_DUP_PAIRS     0x78u
#define PG_REPAIR_DUP_MISMATCHES 0x7Cu
#define PG_REPAIR_DUP_RECORD    0x80u
#define PG_REPAIR_DUP_SUSPECT   0x84u
#define PG_REPAIR_DUP_PARTICIPANTS 0x88u

/* fault map bit positions */
#define PG_FMAP_OP_BIT(u, c)    (3u * (unsigned)(u) + (unsigned)(c))
#define PG_FMAP_MUX_BIT(u, k)   (2u * (unsigned)(u) + (unsigned)(k))
#define PG_FMAP_PATH_BIT(k, p, q) (16u * (unsigned)(k) + 2u * (unsigned)(p) + (unsigned)(q))
#define PG_OPERATOR_ALU         0u
#define PG_OPERATOR_SHIFT       1u
#define PG_OPERATOR_MAC         2u
#define PG_OPERAND_A            0u
#define PG_OPERAND_B            1u
#define PG_PATH_RESULT          0u
#define PG_PATH_WRITEBACK       1u

/* DEFECT */
#define PG_DEFECT_ALU_OK        0x00000001u
#define PG_DEFECT_SHIFT_OK      0x00000002u
#define PG_DEFECT_MAC_OK        0x00000004u
#define PG_DEFECT_MEM_OK        0x00000008u
#define PG_DEFECT_DIAG_DONE     0x00000100u
#define PG_DEFECT_KAT_PASS      0x00000200u
#define PG_DEFECT_PORT_PASS     0x00000400u
#define PG_DEFECT_GUARD_PASS    0x00000800u

/* ROUTER, REPAIR_CTRL, REPAIR_STATUS, REBIND_LEN */
#define PG_ROUTER_DELAY_ONLY    0x00000001u
#define PG_REPAIR_CTRL_SELFTEST 0x00000001u
#define PG_REPAIR_CTRL_REBIND   0x00000002u
#define PG_REPAIR_STATUS_BUSY   0x00000001u
#define PG_REPAIR_STATUS_SELFTEST_DONE 0x00000002u
#define PG_REPAIR_STATUS_REBIND_DONE   0x00000004u
#define PG_REPAIR_STATUS_REBIND_ERROR  0x00000008u
#define PG_REBIND_LEN_MASK      0x000007FFu

/* DUP_CTRL, DUP_STATUS, DUP_RECORD */
#define PG_DUP_CTRL_ENABLE      0x00000001u
#define PG_DUP_CTRL_HALT        0x00000002u
#define PG_DUP_STATUS_MISMATCH  0x00000001u
#define PG_DUP_STATUS_HALTED    0x00000002u
#define PG_DUP_STATUS_CLEAR_PARTICIPANTS 0x00000004u
#define PG_DUP_RECORD_PC(r)     ((unsigned)(r) & 0x3FFu)
#define PG_DUP_RECORD_PRIMARY(r) (((unsigned)(r) >> 12) & 0x7u)
#define PG_DUP_RECORD_DUPLICATE(r) (((unsigned)(r) >> 16) & 0x7u)
#define PG_DUP_RECORD_OPERATOR(r) (((unsigned)(r) >> 20) & 0x3u)
#define PG_DUP_RECORD_VALID     0x80000000u
#define PG_DUP_EPOCH            1024u

/* guard key sequence */
#define PG_KEY_FIRST            0x4B455931u
#define PG_KEY_SECOND           0x4B455932u

/* defect record, byte offsets from PG_DEFECT_RECORD */
#define PG_RECORD_MARKER        0x00u
#define PG_RECORD_DEFECT        0x04u
#define PG_RECORD_FMAP_OP       0x08u
#define PG_RECORD_FMAP_MUX      0x0Cu
#define PG_RECORD_FMAP_PATH(c)  (0x10u + 4u * (unsigned)(c))
#define PG_RECORD_SELFTEST_CYCLES 0x30u
#define PG_RECORD_MARKER_VALUE(k) (0x50445200u + (unsigned)(k))

/* axi ids of the initiators */
#define PG_AXI_ID_LSU(k)        ((unsigned)(k))
#define PG_AXI_ID_REPAIR(k)     (8u + (unsigned)(k))
#define PG_AXI_ID_HOST          16u
#define PG_AXI_ID_DEBUG         17u

#endif
