Interface
=========

This chapter specifies what is seen at the ports and registers of ``pg_cluster``. It is the reference for the testbench and for software.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - range
     - meaning
   * - NUM_CORES
     - 4
     - 1 to 8
     - cores
   * - NUM_UNITS
     - 6
     - 2 to 8
     - units and slots per core
   * - NUM_REGS
     - 64
     - 32 or 64
     - general registers per core
   * - UNIT_OPS
     - default mix
     - at least one of each operator per core
     - ``NUM_CORES*NUM_UNITS*3`` bits, three bits per unit, unit *u* of core *k* at bit ``3*(k*NUM_UNITS+u)``: bit 0 ALU, bit 1 SHIFT, bit 2 MAC. Every unit must have its ALU bit set
   * - IRQ_LINES
     - 16
     -
     - external interrupt inputs

The default mix (UNIT_OPS given as all zeros selects it) gives every unit an ALU, a shifter to units 0, 2 and ``NUM_UNITS-1``, and a multiply-accumulate operator to every unit but the last. At six units that is MAC on units 0 to 4 and SHIFT on units 0, 2 and 5. The load-store units are always the last two.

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

Every input except ``irq_in`` and the JTAG pins is sampled on the rising edge of ``clk``. Every output except ``jtag_tdo`` comes from a register.

Cluster address map
-------------------

Every initiator (a core's load-store unit, a core's transfer controller, the host window and the debug module) sees the same map, except for the own-TCM alias.

.. list-table::
   :header-rows: 1

   * - range
     - target
   * - ``0x0000_0000`` .. ``0x0000_FFFF``
     - the issuing core's own data TCM (core initiators only; others get DECERR)
   * - ``0x1000_0000 + k * 0x10_0000``, 64 KB
     - data TCM of core *k*
   * - ``0x1800_0000 + t * 0x10_0000``, 64 KB
     - data TCM of the core that runs task *t*, through the remap table
   * - ``0x2000_0000 + k * 0x10_0000``, ``PTCM_DEPTH * 32`` bytes
     - program TCM of core *k*, bundle *b* at offset ``32*b``
   * - ``0x3000_0000`` .. ``0x3000_FFFF``
     - cluster control registers (the register block below)
   * - ``0x4000_0000`` .. ``0xFFFF_FFFF``
     - external memory through the AXI4 manager, same address
   * - anything else, and windows of cores or tasks that do not exist
     - DECERR

Data TCM words are 32 bits. A write through the crossbar into a data TCM must have whole-word strobes: each group of four strobe bits is all ones or all zeros. A write with a partial word strobe writes nothing and answers SLVERR. A program TCM bundle is written when its last 16-byte half arrives (the half that holds slot ``NUM_UNITS-1``). The halves must be written in ascending order with all strobes set, the low half first, and a write that breaks this rule answers SLVERR and writes nothing. A program TCM write clears the bundle's fallback mark. Program TCM reads return the stored slots and zero above the last slot.

Host interface
--------------

The AXI4-Lite port reaches the register block at offsets ``0x0000`` .. ``0xFFFF`` and a window into the cluster map at ``0x0001_0000`` .. ``0x0001_FFFF``. A window access goes to cluster address ``WIN_BASE + offset`` as a 32-bit access with the same strobes. Any other address answers DECERR. A window access that the target refuses answers SLVERR or DECERR as the target does. ``awready``, ``wready`` and ``arready`` are low while ``rst_n`` is asserted. The port handles one read and one write at a time, and a write whose address and data arrive in different cycles is accepted.

Register block
--------------

Offsets are from the register block base (``0x3000_0000`` in the cluster map, ``0x0`` on the host port). Access types: RO read-only, RW read-write, W1S write one to set, W1C write one to clear. Writes to RO registers are ignored and answer OKAY. Reads of unused offsets inside the block return zero.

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
     - [0] BOOT: start the boot sequence from the task table held in the task registers. [1] FETCH: start boot by first fetching the task table from BOOT_TABLE
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] ERROR (a transfer failed or a task is unassigned), [15:8] TASKS_ENDED bit per task (set when its core halts)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] boot done, [1] boot error, [2] all tasks ended, [3] core exception, [4] ECC uncorrectable, [5] bus error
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
     - cycles from the start of boot until the last core was released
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
   * - 0x400 + 64*k
     - CORE_k block
     -
     -
     - below
   * - 0x800 + 32*k
     - XFER_k block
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
     - [0] START: release the core at ENTRY, [1] HALT: stop it at the next bundle boundary
   * - 0x04
     - STATE
     - RO
     - 0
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
     - bundles issued
   * - 0x20
     - INTERLOCK
     - RO
     - 0
     - cycles a bundle waited in decode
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

State codes: 0 startup, 1 self-test, 2 self-test done, 3 guard passed, 4 guard declined, 5 self-repair done, 6 self-repair failed, 7 loading, 8 running, 9 halted, 10 exception, 11 idle (no task).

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
     - [0] START
   * - 0x08
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] ERROR, [5:4] response code of the error
   * - 0x0C
     - ERR_ADDR
     - RO
     - 0
     - address of the failing access

Transfer descriptors
--------------------

A descriptor is four 32-bit words at a 16-byte aligned cluster address: word 0 source address, word 1 destination address, word 2 length in bytes, word 3 next descriptor address (zero ends the chain). Source, destination and length are multiples of 16. A length of zero moves nothing. A program TCM destination takes 32 bytes per bundle, so a program image in memory is stored with 32 bytes per bundle too. An error stops the chain: STATUS gets ERROR with the response code, ERR_ADDR the failing address, and the coordinator sees the failure.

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
     - bundles in the image, loaded to bundle 0 onwards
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

Boot sequence
-------------

Boot starts at reset release when ``boot_auto`` is high, or when the host sets CTRL.BOOT or CTRL.FETCH. With ``boot_auto`` or FETCH the coordinator first reads the header and the entries from BOOT_TABLE into NUM_TASKS and the task registers. Task *t* runs on core REMAP_t (identity after reset). For every task the coordinator then programs the transfer controller of its core to copy the program image to bundle 0 onwards of that core's program TCM and the data image to DATA_DST in its data TCM, and when both are done it releases the core at ENTRY. Cores without a task stay halted in state idle. When every task's core has been released, STATUS.DONE and IRQ_STATUS bit 0 are set and BOOT_CYCLES holds the cycle count. A failed transfer sets STATUS.ERROR, IRQ_STATUS bit 1 and leaves that core halted. When a core halts, its task's bit in STATUS.TASKS_ENDED is set, and when every task has ended, IRQ_STATUS bit 2.

AXI4 manager
------------

The manager carries the requests of every crossbar initiator that address external memory. AWID and ARID name the initiator: core *k*'s load-store port uses ID *k*, core *k*'s transfer controller ID ``8 + k``, the host window ID 16 and the debug module ID 17. Writes of one initiator reach the bus in the initiator's order, and writes of different initiators may interleave at burst boundaries in any order. Bursts are INCR with AxSIZE 4 (16 bytes) and at most 16 beats, and never cross a 4 KB boundary. Narrow accesses of a core use one beat with WSTRB covering the accessed bytes. AxLOCK, AxCACHE and AxPROT are driven as zero. SLVERR and DECERR are passed back to the initiator: a transfer chain stops with status and an event, and a core load returns zero with a bus-error event. Up to four reads and four writes can be outstanding. While ``rst_n`` is asserted the manager drives no valid and accepts no response.

Resets
------

``rst_n`` resets the whole ``clk`` domain. While it is asserted, no port accepts a transfer: AXI4-Lite ready signals are low and the AXI4 manager drives no valid. After release every data TCM writes zero with valid check bits to all its words, which takes 4,096 cycles, so that a sub-word store never merges into an uninitialised word. Accesses to a data TCM wait until this is done, and boot waits for it. Program TCMs keep their contents. ``jtag_trst_n`` resets only the TAP (to Test-Logic-Reset) and the debug crossing, and does not disturb the cores.
