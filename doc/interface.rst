Interface
=========

This chapter specifies what is seen at the ports and registers of ``pg_cluster``. It is the reference for the testbench and for software, and ``include/pg_regs.h`` gives its offsets and fields to C code. The parameters of ``pg_cluster`` are listed in :doc:`overview`.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock for everything but the TAP
   * - ``rst_n``
     - in
     - 1
     - synchronous active-low reset of the ``clk`` domain
   * - ``s_axil_*``
     -
     -
     - AXI4-Lite subordinate, 32-bit address and data: ``awvalid awready awaddr[31:0] awprot[2:0] wvalid wready wdata[31:0] wstrb[3:0] bvalid bready bresp[1:0] arvalid arready araddr[31:0] arprot[2:0] rvalid rready rdata[31:0] rresp[1:0]``
   * - ``m_axi_*``
     -
     -
     - AXI4 manager, 32-bit address, 128-bit data, 5-bit IDs: ``awid awaddr awlen[7:0] awsize[2:0] awburst[1:0] awlock awcache[3:0] awprot[2:0] awvalid awready wdata[127:0] wstrb[15:0] wlast wvalid wready bid bresp[1:0] bvalid bready arid araddr arlen arsize arburst arlock arcache arprot arvalid arready rid rdata[127:0] rresp[1:0] rlast rvalid rready``
   * - ``irq_in``
     - in
     - IRQ_LINES
     - asynchronous interrupt lines, synchronised inside
   * - ``irq_host``
     - out
     - 1
     - level, high while any enabled bit of IRQ_STATUS is set
   * - ``jtag_tck jtag_tms jtag_tdi jtag_trst_n``
     - in
     - 1 each
     - IEEE 1149.1 TAP, ``jtag_trst_n`` asynchronous active low
   * - ``jtag_tdo``
     - out
     - 1
     - changes on the falling edge of ``jtag_tck``
   * - ``boot_auto``
     - in
     - 1
     - sampled in the first cycle after reset release: start boot from a task table in memory
   * - ``boot_table_addr``
     - in
     - 32
     - sampled with ``boot_auto``: reset value of BOOT_TABLE

Every input except ``irq_in`` and the JTAG pins is sampled on the rising edge of ``clk``. Every output except ``jtag_tdo`` comes from a register. Both AXI ports follow the AXI valid and ready rules: a valid signal never waits for its ready, and a payload holds while valid is high and ready low. The ready and response-ready outputs may be low for any number of cycles.

Cluster address map
-------------------

Every initiator (a core's load-store unit, a core's repair port, the host window and the debug module) sees the same map, except for the own-TCM alias.

.. list-table::
   :header-rows: 1

   * - range
     - target
   * - ``0x0000_0000`` .. ``0x0000_FFFF``
     - the issuing core's own data TCM, for core initiators only (the others get DECERR)
   * - ``0x1000_0000 + k * 0x10_0000``, 64 KB
     - data TCM of core *k*
   * - ``0x1800_0000 + t * 0x10_0000``, 64 KB
     - data TCM of the core that runs task *t*, through the remap table, for *t* below NUM_TASKS
   * - ``0x2000_0000 + k * 0x10_0000``, ``PTCM_DEPTH * 32`` bytes
     - program TCM of core *k*, bundle *b* at offset ``32*b``
   * - ``0x2008_0000 + k * 0x10_0000``, ``PTCM_DEPTH * 4`` bytes
     - fallback marks of core *k*'s program TCM, bundle *b*'s mark in bit 0 of the word at offset ``4*b``, other bits zero
   * - ``0x3000_0000`` .. ``0x3000_FFFF``
     - cluster control registers (the register block below)
   * - ``0x4000_0000`` .. ``0xFFFF_FFFF``
     - external memory through the AXI4 manager, same address
   * - anything else, windows of cores that do not exist, and windows of tasks at or above NUM_TASKS or whose REMAP_t names no existing core
     - DECERR

Data TCM words are 32 bits. A write through the crossbar into a data TCM must have whole-word strobes: each group of four strobe bits is all ones or all zeros. A write with a partial word strobe writes nothing and answers SLVERR. A read that meets an uncorrectable word answers SLVERR with the raw data (:doc:`memory`).

A program TCM bundle is written when its last 16-byte half arrives (the half that holds slot ``NUM_UNITS-1``). The halves must be written in ascending order with all strobes set, the low half first, and the high half is accepted only when the previous write to this program TCM was the low half of the same bundle from the same initiator. A write that breaks these rules answers SLVERR and writes nothing. At four units or fewer the low half holds every slot, so a low-half write writes the bundle and a high-half write is accepted and ignored. A program TCM write clears the bundle's fallback mark. Program TCM reads return the stored slots and zero above the last slot.

The fallback marks are held in flops beside the program TCM and take no RAM cycle, so a mark access never delays the fetch. A mark read returns four marks per 16-byte beat, each in bit 0 of its word with the other bits zero. In a mark write each group of four strobe bits must be all ones or all zeros: a word with all four strobes set takes bit 0 of its data as the new mark, and a word with none is left alone. A write with a partial word strobe writes nothing and answers SLVERR. Mark writes do not count as program TCM writes for the pairing of bundle halves. When a bundle write and a mark write meet on one bundle, the later request decides.

Host interface
--------------

The AXI4-Lite port reaches the register block at offsets ``0x0000`` .. ``0xFFFF`` and a window into the cluster map at ``0x0001_0000`` .. ``0x0001_FFFF``. A window access goes to cluster address ``WIN_BASE + offset`` as a 32-bit access with the same strobes, and it waits for the target's answer. Any other address answers DECERR. A window access that the target refuses answers SLVERR or DECERR as the target does. ``awprot`` and ``arprot`` are ignored.

The port accepts one read and one write at a time, and a write whose address and data arrive in different cycles is accepted. It carries out one access at a time, the coordinator's task-table reads included, which go first, so a register read or write waits while a window access of the other direction or a table read waits for its target. A register write takes only the bytes whose strobes are set. When a read and a write are accepted in the same cycle, the write takes effect first.

AXI4 manager
------------

The manager carries the requests of every crossbar initiator that address external memory. AWID and ARID name the initiator: core *k*'s load-store port uses ID *k*, core *k*'s repair port ID ``8 + k``, the host window ID 16 and the debug module ID 17. The coordinator reads the task table through the host window initiator, so those reads carry ID 16.

Bursts are INCR with AxSIZE 4 (16 bytes) and at most 16 beats, and never cross a 4 KB boundary. Narrow accesses of a core or of the host window use one beat with WSTRB covering the accessed bytes, and AxADDR is the address of the first accessed byte. AxLOCK, AxCACHE and AxPROT are driven as zero. The write data of a burst is never driven before its address, and the bursts' data follow the order of their addresses without interleaving.

The manager takes the requests of all initiators from one queue in arrival order. Writes of one initiator therefore reach the bus in the initiator's order, and writes of different initiators may interleave at burst boundaries. Up to four reads and four writes can be outstanding. A request that finds the limit of its direction reached waits, and the requests behind it wait too. Read data of different IDs may return in any order and interleaved, and responses are routed back by ID. The subordinate must answer every request that it has accepted, because no AXI4 manager may drop an outstanding transaction. A transfer abort of the repair coordinator waits for these answers (:doc:`repair`), so a subordinate that never answers an accepted request holds the abort, and with it the boot, until ``rst_n`` is asserted. This is a requirement on the system around the cluster, and no time limit of the cluster covers it. SLVERR and DECERR are passed back to the initiator: a transfer chain stops with status and an event, and a core load returns zero with a bus-error event. While ``rst_n`` is asserted the manager drives no valid and accepts no response.

Register block
--------------

Offsets are from the register block base (``0x3000_0000`` in the cluster map, ``0x0`` on the host port). Access types: RO read-only, RW read-write, W1S write one to set, W1C write one to clear, WO write-only (reads return zero). Writes to RO registers are ignored and answer OKAY. Reads of unused offsets inside the block return zero. Counters are 32 bits, count from reset and wrap, and are not cleared by a core's START. When the hardware sets a W1C bit in the cycle the host clears it, the bit stays set. Some writes are refused as listed under access rights below.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x5047_0100
     - identity and version
   * - 0x004
     - CONFIG
     - RO
     - build
     - [3:0] NUM_CORES, [7:4] NUM_UNITS, [15:8] NUM_REGS, [23:16] IRQ_LINES
   * - 0x008
     - CTRL
     - W1S
     - 0
     - [0] BOOT: start the boot sequence from the task table held in the task registers. [1] FETCH: start boot by first fetching the task table from BOOT_TABLE. Ignored while STATUS.BUSY is set. FETCH wins when both are written
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] ERROR (a transfer failed or a task is unassigned), [15:8] TASKS_ENDED bit per task (set when its core halts)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] boot done, [1] boot error, [2] all tasks ended, [3] core exception (illegal bundle or unrepairable fault), [4] ECC uncorrectable, [5] bus error (a core's remote access or a transfer controller), [6] firewall refusal, [7] duplicate mismatch (a core's DUP_STATUS.MISMATCH went from clear to set, or a mismatch met a host clear of it)
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - enables for IRQ_STATUS bits
   * - 0x018
     - BOOT_TABLE
     - RW
     - ``boot_table_addr``
     - cluster address of the task table in memory
   * - 0x01C
     - NUM_TASKS
     - RW
     - 0
     - [3:0] number of tasks in the task registers, at most NUM_CORES
   * - 0x020
     - WIN_BASE
     - RW
     - 0
     - [31:16] base of the host window, [15:0] read as zero
   * - 0x024
     - BOOT_CYCLES
     - RO
     - 0
     - cycles from the start of boot until the cores were released
   * - 0x028
     - REPAIR_CFG
     - RW
     - 0x3
     - [0] SELFTEST: run self-test at boot. [1] REBIND: run the engine at boot
   * - 0x02C
     - COORD
     - RO
     - 0
     - [2:0] MASTER core, [3] MASTER_VALID, [6:4] PHASE (0 idle, 1 local, 2 barrier and election, 3 global, 4 released), [11:8] SPARES (cores with DIAG_DONE and no task at release), [15:12] ELECTIONS (saturates at 15). MASTER_VALID is cleared when a boot starts and set by that boot's election. MASTER keeps the core last elected. ELECTIONS keeps the previous boot's count until the barrier of a boot ends, and then counts that boot's elections
   * - 0x030
     - BARRIER_LIMIT
     - RW
     - 0x0002_0000
     - cycles from the start of boot until the barrier ends without waiting for more reports
   * - 0x034
     - WATCHDOG_LIMIT
     - RW
     - 0x0000_4000
     - cycles without progress after which the repair master loses its role
   * - 0x038
     - FW_ADDR
     - RO
     - 0
     - address of the last refused write
   * - 0x03C
     - FW_INFO
     - RO, [31] W1C
     - 0
     - [4:0] initiator of the last refused write, numbered as the AXI IDs, [15:8] refusals (saturates at 255), [31] VALID. Clearing VALID also clears the count. A refusal in the cycle of the clear leaves VALID set and the count at the number of refusals of that cycle
   * - 0x040 + 4*k
     - UNIT_OPS_k
     - RO
     - build
     - operator mix of core *k*, three bits per unit
   * - 0x100 + 32*t + 4*w
     - TASK_t_w
     - RW
     - 0
     - word *w* of task *t*'s entry, format below
   * - 0x200 + 4*t
     - REMAP_t
     - RW
     - t
     - [2:0] core that runs task *t*
   * - 0x240 + 4*t
     - TASK_STATE_t
     - RO
     - 0
     - [2:0] PROGRESS (0 none, 1 program loaded, 2 data loaded, 3 rebound, 4 released), [4] UNASSIGNED
   * - 0x400 + 64*k
     - CORE_k block
     -
     -
     - below
   * - 0x600 + 4*s
     - IRQ_ROUTE_s
     - RW
     - 0
     - interrupt source *s* (0 to 31): [2:0] TASK, [3] ENABLE, [7:4] PRIORITY, [31:8] read as zero
   * - 0x680
     - IRQ_PENDING
     - W1C
     - 0
     - bit *s* set while source *s* is pending
   * - 0x800 + 32*k
     - XFER_k block
     -
     -
     - below
   * - 0x1000 + 256*k
     - REPAIR_k block
     -
     -
     - below

Per-core registers, at ``0x400 + 64*k``:

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - CTRL
     - W1S
     - 0
     - [0] START: release the core at ENTRY, [1] HALT: stop it at the next bundle boundary that is not between the issue cycles of a split bundle
   * - 0x04
     - STATE
     - RO
     - 0x20
     - [3:0] state code, [4] running, [5] halted
   * - 0x08
     - ENTRY
     - RW
     - 0
     - [9:0] entry bundle
   * - 0x0C
     - VBASE
     - RW
     - 0x3C0
     - [9:0] exception vector bundle
   * - 0x10
     - EPC
     - RO
     - 0
     - [9:0]
   * - 0x14
     - CAUSE
     - RO
     - 0
     - [3:0]
   * - 0x18
     - CYCLES
     - RO
     - 0
     - cycles while running
   * - 0x1C
     - BUNDLES
     - RO
     - 0
     - bundles issued, a split bundle counted once
   * - 0x20
     - INTERLOCK
     - RO
     - 0
     - cycles a bundle waited in decode for an interlock or an external program TCM access, router waits excluded
   * - 0x24
     - HOLD_BANK
     - RO
     - 0
     - hold cycles for bank conflicts
   * - 0x28
     - HOLD_MERGE
     - RO
     - 0
     - hold cycles for sub-word store merges
   * - 0x2C
     - HOLD_REMOTE
     - RO
     - 0
     - hold cycles waiting on remote accesses
   * - 0x30
     - HOLD_EXT
     - RO
     - 0
     - hold cycles given to the external port
   * - 0x34
     - ECC_COUNT
     - RO
     - 0
     - corrected single-bit errors
   * - 0x38
     - ECC_ADDR
     - RO
     - 0
     - byte offset of the last uncorrectable word
   * - 0x3C
     - ECC_STATUS
     - W1C
     - 0
     - [0] uncorrectable seen, [1] bus error seen

State codes: 0 startup, 1 self-test, 2 self-test done, 3 guard passed, 4 guard declined, 5 self-repair done, 6 self-repair failed, 7 loading, 8 running, 9 halted, 10 exception, 11 idle (no task). The boot states are described in :doc:`repair`. A core that takes an illegal-bundle exception or an interrupt stays in state running. A core halted for an unrepairable fault is in state exception. After reset every core is halted in state startup, so, while no boot runs, the host may write its program TCM and fault map and start it.

START is accepted only while the core is halted (STATE bit 5), its REPAIR_STATUS.BUSY is clear and it is not waiting for DIAG_DONE after a barrier failure (:doc:`repair`, Repair outside boot), and is ignored otherwise. It starts the core at ENTRY with no branch pending and the interrupt mask clear, and leaves the loop registers, EPC and CAUSE as they were. HALT takes effect at the next bundle boundary that is not between the issue cycles of a split bundle (:doc:`pipeline`), also inside delay slots. The bundles already issued complete, and the core then reports halted in state halted. The debug module's RESUME continues such a core where it stopped (Debug port below).

Transfer controller registers, at ``0x800 + 32*k``:

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - DESC
     - RW
     - 0
     - cluster address of the first descriptor, 16-byte aligned
   * - 0x04
     - CTRL
     - W1S
     - 0
     - [0] START, ignored while BUSY
   * - 0x08
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] ERROR, [3] ABORTED (the coordinator aborted the run, :doc:`repair`), [5:4] response code of the error. START clears DONE, ERROR and ABORTED
   * - 0x0C
     - ERR_ADDR
     - RO
     - 0
     - address of the failing access

Repair registers of core *k*, at ``0x1000 + 256*k``. The fault-map words FMAP_OP, FMAP_MUX and FMAP_PATH_c are specified in :doc:`fault_model`, and the DEFECT flags are set by the boot steps of :doc:`repair`. The block stores the fault map, ROUTER and REBIND_LEN. The counters come from the router, the engine and the self-test unit, and DEFECT[11:8] and REPAIR_STATUS from the coordinator.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - FMAP_OP
     - RW
     - 0
     - operator fault bits
   * - 0x04
     - FMAP_MUX
     - RW
     - 0
     - read-port mux fault bits
   * - 0x08 + 4*c
     - FMAP_PATH_c
     - RW
     - 0
     - forwarding-path fault bits into consumer unit *c*, *c* = 0 to 7
   * - 0x40
     - DEFECT
     - RO
     - 0
     - [0] ALU, [1] SHIFT, [2] MAC, [3] MEM class healthy (from the fault map and the mix, read as zero while DIAG_DONE is clear), [8] DIAG_DONE, [9] KAT_PASS, [10] PORT_PASS, [11] GUARD_PASS
   * - 0x44
     - ROUTER
     - RW
     - 0
     - [0] DELAY_ONLY: 0 reroute and split, 1 delay only
   * - 0x48
     - REROUTES
     - RO
     - 0
     - operations moved to another unit by the router
   * - 0x4C
     - FALLBACK_CYCLES
     - RO
     - 0
     - cycles added by the router (later issue cycles of split bundles, forwarding waits)
   * - 0x50
     - FALLBACK_UNMARKED
     - RO
     - 0
     - the part of FALLBACK_CYCLES spent on bundles without the fallback mark
   * - 0x54
     - ENGINE_MARKED
     - RO
     - 0
     - bundles marked by the engine's last run, counted as their marks are decided
   * - 0x58
     - ENGINE_CYCLES
     - RO
     - 0
     - cycles of the engine's last run, from its start to its end, the fault-map read included
   * - 0x5C
     - SELFTEST_CYCLES
     - RO
     - 0
     - cycles of the last self-test and diagnosis
   * - 0x60
     - KEY
     - WO
     - 0
     - key sequence of the guard: ``0x4B45_5931`` then ``0x4B45_5932``, with no other KEY write between
   * - 0x64
     - REPAIR_CTRL
     - W1S
     - 0
     - [0] SELFTEST, [1] REBIND. A run lasts from the cycle in which the write takes effect until REPAIR_STATUS.BUSY falls. The write is ignored, with no run started and REPAIR_STATUS unchanged, while REPAIR_STATUS.BUSY is set, when in the cycle in which it takes effect the core has left halted or a START of it is under way, and while a debug RESUME, STEP, REG_READ or REG_WRITE of the core is in progress
   * - 0x68
     - REPAIR_STATUS
     - RO
     - 0
     - [0] BUSY, [1] SELFTEST_DONE, [2] REBIND_DONE, [3] REBIND_ERROR
   * - 0x6C
     - REBIND_LEN
     - RW
     - 0
     - [10:0] bundles from bundle 0 rebound by REPAIR_CTRL.REBIND, at most PTCM_DEPTH
   * - 0x70
     - DUP_CTRL
     - RW
     - 0
     - [0] ENABLE: on-line duplicated execution on. [1] HALT: halt the core at a mismatch
   * - 0x74
     - DUP_STATUS
     - W1C, [2] WO
     - 0
     - [0] MISMATCH, sticky, clearing it also clears DUP_SUSPECT. [1] HALTED: a mismatch requested a halt, also one that found the core already halting. [2] writing one clears DUP_PARTICIPANTS, reads zero
   * - 0x78
     - DUP_PAIRS
     - RO
     - 0
     - compared pairs
   * - 0x7C
     - DUP_MISMATCHES
     - RO
     - 0
     - pairs whose two outputs differed
   * - 0x80
     - DUP_RECORD
     - RO
     - 0
     - first mismatch: [9:0] bundle address, [14:12] primary unit, [18:16] duplicate unit, [21:20] operator (0 ALU, 1 SHIFT, 2 MAC), [31] VALID (a record was ever taken)
   * - 0x84
     - DUP_SUSPECT
     - RO
     - 0
     - suspect operators in the FMAP_OP layout: both units' operator of every mismatching pair since MISMATCH was last cleared
   * - 0x88
     - DUP_PARTICIPANTS
     - RO
     - 0
     - operators in the FMAP_OP layout that took part in a compared pair since the mask was last cleared

The DUP registers are specified in :doc:`repair` (On-line duplicated execution). The fields of DUP_RECORD, DUP_SUSPECT and DUP_PARTICIPANTS change only as a pair is compared, and the counters count every compared pair, also while MISMATCH is set. Where the DUP registers meet other requests:

.. list-table::
   :header-rows: 1

   * - requests in one cycle
     - outcome
   * - a host clear of DUP_STATUS.MISMATCH and the report of a mismatching pair (the clear acts in the cycle in which the register block takes the write)
     - MISMATCH stays set, DUP_RECORD takes the new pair, DUP_SUSPECT holds only the new pair's two operators, and IRQ_STATUS bit 7 and source 25 are raised, as for a mismatch with MISMATCH clear
   * - a host clear of DUP_STATUS.HALTED and a mismatch that halts the core
     - HALTED stays set
   * - a write of DUP_STATUS bit 2 and the report of compared pairs
     - DUP_PARTICIPANTS holds only the operators of the pairs reported in that cycle
   * - a write of DUP_CTRL.ENABLE and bundles in flight
     - ENABLE is read in each bundle's first issue cycle. A pair chosen before the write is still compared and reported, and the new value applies from the first issue cycle in the cycle after the write
   * - a write of DUP_CTRL.HALT and the report of a mismatch
     - HALT is read in the cycle of the report, so a write in that cycle has no effect on it
   * - CTRL.HALT or a debug HALT and a mismatch that halts the core, in one cycle or while the core drains
     - the core halts once, with halt reason 1 (halt request), and DUP_STATUS.HALTED is set
   * - CTRL.START and DUP_STATUS.MISMATCH set
     - START is accepted as usual and MISMATCH stays set until the host clears it

Access rights
-------------

The region firewall checks every crossbar request before arbitration, and the same rules apply to the host's direct register accesses. No read is refused, so every initiator may read whatever the address map lets it reach. A refused write is dropped, answers DECERR, is logged in FW_ADDR and FW_INFO, and raises IRQ_STATUS bit 6. Every request is judged on its own. A request of a repair port counts as core *k*'s repair port when it carries the port's own rights, and as the host when it carries the host's rights (below). Writes are accepted as follows:

.. list-table::
   :header-rows: 1

   * - target
     - accepted from
   * - data TCM words below 0xFF00
     - every initiator
   * - defect record of core *k* (data TCM bytes 0xFF00 to 0xFFFF)
     - core *k*'s load-store port and repair port, the host, the debug module
   * - program TCM and fallback marks of core *k*
     - the host and the debug module while core *k* is halted and no boot runs. Core *k*'s repair port with privilege for it. The master's repair port during the global phase
   * - FMAP words of core *k*
     - core *k*'s repair port from the start of boot until it reports. The host and the debug module while core *k* is halted and no boot runs
   * - KEY of core *k*
     - core *k*'s repair port
   * - TASK, NUM_TASKS, BOOT_TABLE, REMAP, REPAIR_CFG, BARRIER_LIMIT, WATCHDOG_LIMIT, CORE_k CTRL and ENTRY, XFER_k DESC and CTRL, ROUTER, REPAIR_CTRL, REBIND_LEN
     - the host and the debug module while no boot runs. ROUTER, REPAIR_CTRL and REBIND_LEN of core *k* also need core *k* halted
   * - other RW, W1S and W1C registers, DUP_CTRL and DUP_STATUS among them, at any time
     - the host and the debug module
   * - external memory
     - every initiator

A core's load-store port writes nothing in the register block. Writes to RO registers and unused offsets of the block are accepted from every other initiator, and they have no effect. Core *k*'s repair port carries the transfer controller, the self-test unit and the engine of core *k*, and each request is checked with the rights of the unit that issued it and of whatever started that unit's run. The requests of a transfer chain started through XFER_k CTRL, and those of a rebinding started through REPAIR_CTRL until a boot starts, have the host's rights and lose the port's own rights, and a self-test started through REPAIR_CTRL has the rights of the local phase. The other units of the port keep their own rights while such a run lasts, so a self-test or engine request never gains the host's rights from a chain that runs beside it. The coordinator grants privilege to a repair port for its own program TCM after the guard passes and the key sequence has been written (:doc:`repair`). Every privilege ends at release.

A write burst is checked once, on its first beat, and is refused as a whole when any of its beats would be refused. A burst into a data TCM is checked against the defect record when any beat reaches offset 0xFF00. A single-beat write into the register block is refused when any word with a set strobe is refused. A register write burst of more than one beat is accepted only inside the fault-map words of one existing core (offsets 0x00 to 0x2F of its REPAIR_k block, which the FMAP rule then governs), and refused anywhere else.

FW_ADDR holds the cluster address of the refused request's first beat. A refused direct register write of the host is logged with ``0x3000_0000`` plus its offset and initiator 16. When several initiators are refused in one cycle, each refusal is counted, and the one with the lowest crossbar port index (the host's direct access before all of them) is logged in FW_ADDR and FW_INFO.

Transfer descriptors
--------------------

A descriptor is four 32-bit words at a 16-byte aligned cluster address: word 0 source address, word 1 destination address, word 2 length in bytes, word 3 next descriptor address (zero ends the chain). Source, destination and length are multiples of 16, and a descriptor that breaks this stops the chain with response code SLVERR and the descriptor's address in ERR_ADDR. A length of zero moves nothing. A program TCM destination takes 32 bytes per bundle, so a program image in memory is stored with 32 bytes per bundle too. The controller reads and writes in bursts of at most 16 beats that never cross a 4 KB boundary, and writes the destination in ascending address order. It reads the next descriptor only after every beat of the previous move has been written and answered.

An error response, a firewall refusal or uncorrectable data stops the chain: STATUS gets ERROR with the response code, ERR_ADDR the failing address, and the coordinator sees the failure. For a read the failing address is that of the failing beat, and for a write burst that of the burst's first beat. Every transfer error also sets IRQ_STATUS bit 5.

The coordinator's transfers reach the controller directly as source, destination and length, without a descriptor in memory. A direct request whose source, destination or length is not a multiple of 16 moves nothing and ends with ERROR, response code SLVERR and the source address (bits 3:0 cleared) in ERR_ADDR.

Task table
----------

A task entry is eight 32-bit words:

.. list-table::
   :header-rows: 1

   * - word
     - name
     - meaning
   * - 0
     - PROG_ADDR
     - cluster address of the program image, 32 bytes per bundle
   * - 1
     - PROG_LEN
     - bundles in the image, loaded to bundle 0 onwards, at most PTCM_DEPTH
   * - 2
     - DATA_ADDR
     - cluster address of the data image
   * - 3
     - DATA_LEN
     - bytes in the data image, a multiple of 16, at most 0xFF00 minus DATA_DST
   * - 4
     - DATA_DST
     - byte offset in the data TCM, a multiple of 16
   * - 5
     - ENTRY
     - entry bundle
   * - 6
     - REQ
     - required operator classes: [0] ALU, [1] SHIFT, [2] MAC, [3] MEM
   * - 7
     - FLAGS
     - reserved, zero

In memory the table starts with a header word holding the number of tasks, followed by three reserved words, and task *t*'s entry starts at byte ``16 + 32*t``.

A task whose entry breaks the limits above (a data image that would cross 0xFF00, for example) is marked unassigned. Its core loads nothing and stays halted in state idle, and boot continues to its normal end with STATUS.ERROR set beside STATUS.DONE.

A header with more tasks than NUM_CORES, REMAP entries of the tasks that name one core twice or a core that does not exist, or an error response while the header or an entry is read ends boot at once. STATUS.BUSY is cleared and STATUS.ERROR and IRQ_STATUS bit 1 are set, while STATUS.DONE and IRQ_STATUS bit 0 stay clear. No image is loaded and every core stays halted in state startup. Entry words that arrived before a read error remain in the task registers.

Boot sequence
-------------

Boot starts in the first cycle after reset release when ``boot_auto`` is high, or when the host sets CTRL.BOOT or CTRL.FETCH. STATUS.BUSY is set and DONE, ERROR and TASKS_ENDED are cleared. With ``boot_auto`` or FETCH the coordinator first reads the header and the entries from BOOT_TABLE into NUM_TASKS and the task registers. Task *t* starts on core REMAP_t (identity after reset).

The coordinator then runs the local phase, barrier, election, global phase and release of :doc:`repair`. In the local phase each core's own transfer controller copies its task's program image to bundle 0 onwards of its program TCM and the data image to DATA_DST in its data TCM. Boot waits for the data TCM initialisation after reset. Cores without a task stay halted in state idle. A chain that the host started and that still runs when boot starts keeps its core's repair port, and responses return in order per initiator, so that core's guard and image loads wait behind the chain. A chain that outlasts BARRIER_LIMIT therefore gets its core stopped at the barrier and set self-repair failed, and the chain is aborted. A self-test or rebinding that the host started through REPAIR_CTRL and that still runs when boot starts keeps its core's self-test unit or engine, and that core's local phase starts only when the run has ended. While boot runs, such a run has no more than the rights of its core's local phase, so a write of a rebinding to the program TCM or its marks is refused and ends the rebinding with REBIND_ERROR. A run that outlasts BARRIER_LIMIT gets its core stopped at the barrier and set self-repair failed as a chain does, but it is not aborted. Software should let its chains and REPAIR_CTRL runs end before it sets CTRL.BOOT or CTRL.FETCH.

Boot ends when every task's core has been released or the task has been marked unassigned. STATUS.BUSY is then cleared, STATUS.DONE and IRQ_STATUS bit 0 are set, and BOOT_CYCLES holds the cycle count. A failed transfer of the coordinator makes its core self-repair failed, and its task is rebound to another core. The error of a chain that the host started does not fail the core, and the coordinator's later transfers on that controller replace its STATUS. If a task ends up unassigned, STATUS.ERROR and IRQ_STATUS bit 1 are set too, and that task's core stays halted. When a core halts, the bit in STATUS.TASKS_ENDED of the task that boot placed on it is set, whatever the host writes to REMAP afterwards, and when every assigned task has ended, IRQ_STATUS bit 2. A boot that releases no task raises neither bit 2 nor source 18. The boot that ends at once on a bad task table is described under Task table above.

Interrupts
----------

The interrupt controller has 32 sources, each with a pending bit in IRQ_PENDING and a route register IRQ_ROUTE_s that holds its task, enable and priority. Sources 0 to ``IRQ_LINES-1`` are the ``irq_in`` lines, and a rising edge after the synchroniser makes a line pending. The other sources are cluster events, each pending from a one-cycle event:

.. list-table::
   :header-rows: 1

   * - source
     - event
     - CAUSE when taken
   * - 0 to ``IRQ_LINES-1``
     - rising edge of ``irq_in`` line *s*
     - 4
   * - 16
     - boot done (the event of IRQ_STATUS bit 0)
     - 4
   * - 17
     - boot error (bit 1)
     - 4
   * - 18
     - every assigned task ended (bit 2)
     - 4
   * - 19
     - a core takes an illegal-bundle exception or halts for an unrepairable fault (bit 3)
     - 4
   * - 20
     - an uncorrectable ECC error in any data TCM (bit 4)
     - 4
   * - 21
     - a bus error on a core's load-store remote access
     - 2
   * - 22
     - a firewall refusal (bit 6)
     - 4
   * - 23
     - a transfer controller ends a descriptor chain started through its XFER registers without error
     - 4
   * - 24
     - a transfer controller ends such a chain with an error
     - 4
   * - 25
     - duplicate mismatch in any core (bit 7)
     - 4
   * - 26 to 31, and ``IRQ_LINES`` to 15
     - never pending
     -

Transfers that the coordinator starts during boot raise neither source 23 nor 24. A chain that is aborted (STATUS.ABORTED) raises neither source either, so software that waits for a chain it started across a boot should also take IRQ_STATUS bit 0 and then read the controller's STATUS. The same events still set their IRQ_STATUS bits for the host, which IRQ_PENDING does not affect.

IRQ_ROUTE_s routes source *s* to task TASK, and so to the core that runs it through the remap table, which is read at the time of delivery. An interrupt therefore follows its task when the task is rebound to another core. Among the pending sources with ENABLE set that are routed to a running core's task, the one with the highest PRIORITY is offered to the core, the lowest source number first on a tie. A core takes the offered interrupt at its next eligible bundle boundary (:doc:`isa`). Its pending bit is then cleared, EPC and CAUSE are written, the interrupt mask is set and the core continues at ``VBASE + 4*(s+1)`` modulo PTCM_DEPTH. A source routed to a task whose core is not running, or that no core runs, stays pending. A task number at or above NUM_CORES names no task. A line's pending bit is set at most four cycles after its rising edge at the pin, an event's in the cycle after the event, and a pending source is offered to its core at most three cycles after its bit is set, or after the change of route, enable, remap or running state that makes it eligible. A line that is high when ``rst_n`` is released becomes pending, because the synchroniser leaves reset low and so sees a rising edge.

The host clears pending bits with IRQ_PENDING (W1C). An event that arrives while its source is pending is merged with it and taken once. The following meet on one pending bit:

.. list-table::
   :header-rows: 1

   * - requests in one cycle
     - outcome
   * - an event and a host clear
     - the bit stays set
   * - an event and the take of the same source
     - the bit stays set, and the source is taken again after the handler
   * - a host clear or a route change and the take of an interrupt already offered
     - order free: the core may still take the interrupt it was offered, once

Software on a core can read IRQ_PENDING and IRQ_ROUTE through the register block. Their writes follow the access rights below.

Debug port
----------

The TAP follows IEEE 1149.1 with a 4-bit instruction register. After Test-Logic-Reset, entered by ``jtag_trst_n`` or by five ``jtag_tck`` cycles with ``jtag_tms`` high, IDCODE is selected. Capture-IR loads 0001. ``jtag_tdo`` is driven low outside the Shift-IR and Shift-DR states. Data registers shift least significant bit first.

.. list-table::
   :header-rows: 1

   * - instruction
     - code
     - data register
   * - IDCODE
     - 0001
     - 32 bits, 0x1504_7001 (version 1, part number 0x5047, manufacturer field zero)
   * - DEBUG
     - 1000
     - 68 bits, the debug access register below
   * - BYPASS
     - 1111
     - 1 bit, captures 0
   * - any other code
     -
     - BYPASS

The debug module behind DEBUG runs one command at a time. ``jtag_tck`` may run with any period of 10 ns or more (clocks and resets below). A command is shifted in and starts at Update-DR. Its result is shifted out by the next scan, whose Capture-DR loads the register as follows:

.. list-table::
   :header-rows: 1

   * - bits
     - shifted in (Update-DR)
     - shifted out (Capture-DR)
   * - [31:0]
     - DATA
     - RESULT, the read data of the last command that completed
   * - [63:32]
     - ADDR
     - [33:32] STATUS: 0 OK, 1 ERROR, 3 BUSY. [41:34] HALTED, a bit per core. [63:42] zero
   * - [67:64]
     - OP
     - OP of the last command that completed

STATUS is BUSY while a command runs, while ``rst_n`` is asserted and while the clock side still owes responses of an access aborted by ``jtag_trst_n``. RESULT is zero while STATUS is BUSY. A scan whose Capture-DR reported BUSY starts no command at its Update-DR, so a probe repeats a command until the capture of the scan that carries it reports OK or ERROR. An OP of 0 (NOP) starts nothing and only reads the status. HALTED shows each core's halted flag (STATE bit 5) at the time of capture. After ``jtag_trst_n`` the capture shows OP 0, RESULT 0 and STATUS OK, when not BUSY, until a command completes. RESULT is zero for a command without read data and for a command that ends with ERROR.

.. list-table::
   :header-rows: 1

   * - OP
     - command
     - ADDR
     - completes, and RESULT
   * - 0
     - NOP
     -
     - nothing runs
   * - 1
     - HALT
     - [18:16] core
     - once the request is delivered. The core halts at its next bundle boundary that is not between the issue cycles of a split bundle
   * - 2
     - RESUME
     - [18:16] core
     - once the core runs again
   * - 3
     - STEP
     - [18:16] core
     - once the core has issued one bundle and halted again
   * - 4
     - STATUS
     - [18:16] core
     - at once. [9:0] PC, [19:16] STATE code, [20] running, [21] halted, [23:22] halt reason (0 other, 1 halt request, 2 step, 3 breakpoint), [25:24] breakpoint that hit. A HALT operation gives halt reason 0, also when it is the stepped bundle and when a halt request reaches the core while it drains after the HALT. A halt request that is pending when the HALT bundle waits at its boundary stops the core before that bundle, with halt reason 1
   * - 5
     - REG_READ
     - [18:16] core, [10:8] space, [5:0] index
     - within eight cycles, the register's value
   * - 6
     - REG_WRITE
     - as REG_READ, DATA the value
     - within eight cycles
   * - 7
     - MEM_READ
     - cluster address
     - when the read response arrives, the 32-bit word at ADDR with bits [1:0] taken as zero
   * - 8
     - MEM_WRITE
     - cluster address, DATA the word
     - when the write response arrives
   * - 9
     - BP_WRITE
     - [18:16] core, [1:0] breakpoint
     - at once. DATA [9:0] bundle address, [31] ENABLE
   * - 10
     - BP_READ
     - [18:16] core, [1:0] breakpoint
     - at once, the breakpoint as BP_WRITE wrote it

A command ends with ERROR when its core index is at or above NUM_CORES, when OP is 11 or above, when a memory access gets an error response (a firewall refusal answers DECERR), and in the cases below. Nothing is changed by a command that ends with ERROR, except a memory access that the target took.

RESUME and STEP need the core halted in state halted (code 9), with no boot running and no self-test or rebinding that REPAIR_CTRL started on the core. RESUME continues where the core stopped. The bundle that the core would have issued next is kept as PC when it halts, together with the loop state and the delay slots still owed to a taken branch, so a core halted in a delay slot resumes in it. After a HALT operation the core resumes at the bundle after it in execution order, with no branch pending. STEP issues exactly one bundle from PC, with all its issue cycles when it is split, and halts again before the next one with halt reason 2. A stepped branch therefore leaves its delay slots to the following steps. A stepped illegal bundle takes the exception and the core halts before the vector bundle. No interrupt is taken at the boundary that a STEP or RESUME starts from, or at the end of a step.

Each core has four breakpoints. A core halts with halt reason 3 before the first issue cycle of a bundle whose address matches an enabled breakpoint, also in a delay slot or at an interrupt vector, except for the first bundle that issues after a RESUME or a STEP, so a resumed core moves past the breakpoint that stopped it. A breakpoint and an interrupt at one boundary: the breakpoint wins and the interrupt stays pending. A step that ends before a bundle with an enabled breakpoint reports halt reason 2. The breakpoint registers are in the ``clk`` domain, keep their values while their core runs and are cleared by ``rst_n``. A BP_WRITE to a running core is stored at once, and the core uses the new value from its next halt on.

REG_READ and REG_WRITE need the core halted, with no boot running and no self-test or rebinding that REPAIR_CTRL started on the core, and an index inside the space:

.. list-table::
   :header-rows: 1

   * - space
     - contents
     - index
   * - 0
     - general registers
     - 0 to NUM_REGS-1
   * - 1
     - predicates, in bit 0. Writes to ``p0`` are dropped
     - 0 to 7
   * - 2
     - accumulator bits [31:0]
     - 0 to 3
   * - 3
     - accumulator bits [39:32], in bits [7:0]
     - 0 to 3
   * - 4
     - control: 0 PC, 1 loop levels active ([0] level 0, [1] level 1), 2 loop 0 start, 3 loop 0 end, 4 loop 0 count, 5 loop 1 start, 6 loop 1 end, 7 loop 1 count, 8 EPC, 9 CAUSE, 10 interrupt mask in bit 0, 11 taken branches owed (read only: [1:0] count of delay slots still to issue)
     - 0 to 11

Addresses and loop starts and ends are bundle addresses in bits [9:0]. A loop count is 16 bits and holds the passes still to run, the current one included, as LOOP loads it and each loop-back decrements it. A write of PC drops the delay slots owed, so the core resumes exactly at the written PC. A write to index 11 is ignored and completes OK.

MEM_READ and MEM_WRITE go through the crossbar as the debug initiator (AXI ID 17) with the host's rights under the firewall, as one-beat accesses with the strobes of the addressed word. A HALT of a core that is already halted completes OK without effect. RESUME and STEP of a core that is not halted in state halted end with ERROR. The halt request of a HALT stays raised until the core reports halted, beside CTRL.HALT on the same request line of the core.

Clocks and resets
-----------------

``clk`` runs the whole cluster except the TAP and the TCK side of the debug crossing, which run on ``jtag_tck``. The two clocks have no phase or frequency relation. The fastest supported TCK has a period of 10 ns, which is four ``clk`` periods at 400 MHz. The crossing itself sets no ratio between the clocks: the request, acknowledge and ready levels of its four-phase handshake each pass a two-register synchroniser, and the command and result words stay unchanged until the far side has taken them, so it works with TCK faster or slower than ``clk``. The limit comes from the timing of the TCK domain against the probe's delays, which the cluster constraints (``syn/pg_cluster.sdc``) give. The far side takes the command or result words at its first edge that sees the synchronised request or acknowledge, so each word group must reach it within one period of the capturing clock, a bound that the constraints also set.

``rst_n`` resets the whole ``clk`` domain. While it is asserted, no port accepts a transfer: the AXI4-Lite ready signals are low, and the AXI4 manager drives no valid and accepts no response. The testbench resets its AXI partners with it, because the cluster neither completes nor expects a transfer begun before the reset. The ready signals stay low in the first cycle after release and rise in the second, so a request presented in the first cycle is accepted one cycle later. The data TCMs are then initialised (:doc:`memory`), and accesses to them wait until that is done. Program TCMs and their marks keep their contents. The TAP keeps its state.

``jtag_trst_n`` resets only the TAP (to Test-Logic-Reset) and the debug clock-domain crossing, and does not disturb the cores or any ``clk`` port. A debug command in flight is aborted: a memory access already offered to the crossbar still completes at its target, but the clock side discards the responses still owed to it and answers BUSY until none remain. A register access already sent to a core is finished in the same way. A core halt request already delivered stays in effect. A Test-Logic-Reset entered through ``jtag_tms`` alone aborts nothing, and the command's result is captured by the next scan of DEBUG.

A reset of ``rst_n`` alone aborts a running command too, and the capture reports BUSY until ``rst_n`` is released and the clock side is idle. The aborted command then ends with ERROR, and whatever it did before the reset stays done. A command that had already finished when ``rst_n`` was asserted keeps its result, which the clock side acknowledges again after the release if the request is still up. The clock side remembers such a result across ``rst_n`` and forgets it at ``jtag_trst_n``, which it sees through a two-register synchroniser, so at power-up ``jtag_trst_n`` must be asserted for at least two ``clk`` cycles while ``clk`` runs. A command that reaches the clock side while ``rst_n`` is asserted is aborted in the same way. Breakpoints and debug halt requests are cleared by ``rst_n``.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - the host and the coordinator on a boot register (TASK, REMAP, CORE CTRL, FMAP and the others in the rights table)
     - the host's write is refused while boot runs
   * - a hardware set and a host clear of one W1C bit in one cycle
     - the bit stays set
   * - a host read and a host write accepted in one cycle
     - the write first
   * - two initiators on one address of any target
     - order free, each beat atomic, responses in order per initiator
   * - an external read or write and the core's fetch on one program TCM
     - the external access takes the port, and the fetch waits one cycle
   * - high halves of a program TCM bundle from two initiators
     - only the one that follows its own low half is accepted
   * - data TCM accesses
     - as listed in :doc:`memory`
   * - a host-started transfer chain or rebinding and a request of another unit of the same repair port in the same cycles
     - each request is checked with its own unit's rights, and only the host-started run's requests have the host's rights
   * - a debug RESUME, STEP, REG_READ or REG_WRITE and a REPAIR_CTRL self-test or rebinding of the same core
     - they never both hold the core. Either the command ends as it would alone and the REPAIR_CTRL write is ignored, or the run goes on to its end and the command ends with ERROR and changes nothing. The write takes effect in a cycle between the acceptance of its beats and its response, so a STEP or register access that ends at the core inside that window can also be followed by the whole run
   * - CTRL.START and a REPAIR_CTRL self-test or rebinding of the same core
     - the register block takes the two writes in turn, and the first to take effect wins. A START that takes effect first starts the core and the REPAIR_CTRL write is ignored, and a run that takes effect first ignores the START while REPAIR_STATUS.BUSY is set
   * - an initiator that pauses between the beats of a write burst, and other initiators on the same target
     - the target stays locked to the burst until its last beat, and the others wait. Every initiator of the cluster starts a write burst only with all its beats at hand, so consecutive beats of a burst leave the initiator at most 32 cycles apart
