Overview
========

Pergola-DSP is a cluster of VLIW DSP cores that finds permanent datapath faults at boot and keeps running around them. The whole cluster runs from one clock (``clk``, 400 MHz on the ASAP7 reference flow) except the IEEE 1149.1 TAP, which has its own. The top-level module is ``pg_cluster``, written in Verilog-2005 with the module prefix ``pg_``.

Each core issues one bundle per cycle. A bundle holds one 32-bit operation per functional unit, and slot *i* always belongs to unit *i*. Every unit has an ALU, and the operator mix adds a shifter with saturation and a two-stage 16x16 multiply-accumulate with 40-bit accumulators to chosen units. The last two units are the load-store units, each with its own port into the core's data TCM. A core holds its program in a program TCM of 1024 bundles and its data in a 64 KB data TCM of four SECDED-protected banks.

Repair follows the hierarchical scheme of the thesis on hierarchical software-based repair of VLIW multicore systems (chapters 3 to 5) and the rebinding search of the paper "A Delay Estimation of Rescheduling Schemes for Static Scheduled Processor Architectures" (section 3.2). The steps the thesis runs as software on the cores are done here in hardware. Each core has a self-test unit that diagnoses its operators, read-port muxes and forwarding paths into a fault map, a fault-aware router in decode that reroutes or delays operations around the faults in the same cycle, a program rebinding engine that rewrites a program image so that the router has nothing left to do, and a descriptor-driven transfer controller. A cluster repair coordinator runs the local phase on all cores in parallel, elects a repair master and lets it repair or move the tasks of the cores that could not repair themselves.

This specification describes the complete design, and the current RTL contains all of it. :doc:`verification` lists the tests that are not written yet.

Cluster
-------

::

                       s_axil (host)              jtag
                            |                       |
                  +---------+----------+     +------+-------+
                  | register block     |     | TAP, debug   |
                  | repair coordinator |     | module       |
                  | interrupt control  |     +------+-------+
                  +---------+----------+            |
                            |                       |
     +----------------------+-----------------------+--------------+
     |                crossbar, 128 bits, region firewall,         |
     |                task-to-core remap table                     |
     +-----+--------------+-------------------+------------+-------+
           |              |                   |            |
     +-----+-----+  +-----+-----+       +-----+-----+  +---+----------+
     |  core 0   |  |  core 1   |  ...  | core N-1  |  | AXI4 manager |--> m_axi
     +-----------+  +-----------+       +-----------+  +--------------+

Every core connects to the crossbar through four ports: the load-store remote port and the repair port as initiators, and the external ports of its data TCM and its program TCM as targets. The host window and the debug module are further initiators, and the AXI4 manager and the register block further targets.

Core
----

::

     program TCM + fallback marks
            |
     IF1, IF2   fetch, loops, predecode, static capability
            |
     ID         interlocks, branch resolution, fault-aware router (fault map)
            |
     RR         register file, two read ports per unit
            |
     +------+------+------+------+------+------+
     |unit 0|unit 1|unit 2|unit 3|unit 4|unit 5|   EX1 EX2 EX3
     +------+------+------+------+------+------+
        forwarding network (result and write-back paths)
                                  |      |
                         load-store units 4 and 5 -- data TCM, 4 banks
                                                  -- remote port

     self-test unit with one MISR per unit
     program rebinding engine
     transfer controller                  -- repair port

Parameters
----------

``pg_cluster`` takes these parameters. All other sizes are constants of the design.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - range
     - meaning
   * - NUM_CORES
     - 4
     - 1 to 8
     - cores in the cluster
   * - NUM_UNITS
     - 6
     - 2 to 8
     - functional units and slots per core
   * - NUM_REGS
     - 64
     - 32 or 64
     - general registers per core
   * - UNIT_OPS
     - all zeros
     - any mix with at least one ALU, one shifter and one MAC per core
     - ``NUM_CORES*NUM_UNITS*3`` bits, three per unit: unit *u* of core *k* at bit ``3*(k*NUM_UNITS+u)``, bit 0 ALU, bit 1 SHIFT, bit 2 MAC. Every unit must have its ALU bit set. All zeros selects the default mix on every core
   * - IRQ_LINES
     - 16
     - 1 to 16
     - external interrupt inputs

.. list-table::
   :header-rows: 1

   * - constant
     - value
   * - program TCM depth (PTCM_DEPTH)
     - 1024 bundles
   * - data TCM
     - 64 KB per core (:doc:`memory`)
   * - accumulators
     - 4 per core, 40 bits
   * - predicates
     - 8 per core, 1 bit, ``p0`` always true

Default operator mix
--------------------

The default mix gives every unit an ALU and a multiply-accumulate operator. Unit 0 has a shifter, and so do units 2 and 3 where they are not load-store units. Below five units the last unit also gets a shifter, so that every build has two. The two load-store units are always ``NUM_UNITS-2`` and ``NUM_UNITS-1``. No shifter sits on a load-store unit where the build has room elsewhere, because the multi-cycle rule keeps a load-store unit from writing a register in the cycle after its load, and load-bound loops load in nearly every bundle, so such a unit is a poor twin for a single-cycle operator. At six units:

.. list-table::
   :header-rows: 1

   * - unit
     - ALU
     - SHIFT
     - MAC
     - load-store
   * - 0
     - yes
     - yes
     - yes
     -
   * - 1
     - yes
     -
     - yes
     -
   * - 2
     - yes
     - yes
     - yes
     -
   * - 3
     - yes
     - yes
     - yes
     -
   * - 4
     - yes
     -
     - yes
     - yes
   * - 5
     - yes
     -
     - yes
     - yes

Every unit has a MAC because a FIR loop with its window in registers accumulates into all four accumulators in every bundle and adds an accumulator read-out (ACCRD) in some of them, which makes five MAC-class operations in one bundle. With one MAC faulty, five healthy MAC units must remain for such a bundle to have a permutation. A MAC on a load-store unit is a good twin, because an accumulate writes no general register and so is not held back by the multi-cycle rule after a load. A bundle with no free slot still leaves the faulty unit nothing to take: four accumulates and two memory operations, or four accumulates, a read-out and a memory operation. Such a bundle is issued in two cycles, and the hand-scheduled kernels keep these full bundles few.

At other sizes the same rule gives:

.. list-table::
   :header-rows: 1

   * - NUM_UNITS
     - SHIFT on units
     - MAC on units
     - UNIT_OPS of one core
   * - 2
     - 0, 1
     - 0, 1
     - ``6'o77``
   * - 4
     - 0, 3
     - 0 to 3
     - ``12'o7557``
   * - 6
     - 0, 2, 3
     - 0 to 5
     - ``18'o557757``
   * - 8
     - 0, 2, 3
     - 0 to 7
     - ``24'o55557757``

The octal form shows one digit per unit, unit 0 last.
