Verification
============

The cluster is verified against an instruction-level reference model of the whole cluster, written in SystemVerilog from this specification without reference to the RTL. Where model and RTL disagree, this specification decides which one is fixed. The router and the engine also have unit testbenches of their own, and the router's properties are proved formally at two to four units. Expected values always come from the model or from an independent implementation, never from the design.

Reference model
---------------

The model executes each core bundle by bundle with the semantics of :doc:`isa`: registers, predicates, accumulators, loops, delay slots, exceptions and HALT. It holds the data TCMs, the program TCMs and external memory, decodes the cluster address map, applies the access rights of :doc:`interface`, and records the AXI writes of each initiator. Memory accesses of different initiators are atomic transactions in the order the testbench observes them at their targets. The model has no faults and no pipeline timing. Interrupts are taken at the bundle boundaries where the hardware takes them (observed through ``issue_pc``), and the model checks that each boundary is eligible.

For boot the model computes the coordinator's decisions from the task table, the operator mixes and the fault maps the cores report: healthy classes, guard and class checks, election, foreign repair, task placement (spare or swap partner) and unassigned tasks. The SECDED encoder of :doc:`memory` and the self-test pattern generator and MISR of :doc:`repair` are part of the model, and the expected-signature table is generated from it.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - invariant
     - checked by
   * - For any repairable fault set, architectural results and AXI writes equal the fault-free model's
     - the scoreboard below, with the fault plant active and the model fault-free
   * - No operation ever reaches an operator marked faulty
     - a bound checker that compares ``alu_valid``, ``shift_valid`` and ``mac_valid`` (:doc:`fault_model`) with the core's fault map in every cycle, and router assertions for muxes and forwarding paths
   * - Each engine output bundle is a permutation of its input, with every operation present once on a unit that can execute it
     - a checker that reads the image before and after each engine run: equal multisets of slots, every operation with the static capability on its new unit, marked bundles unchanged, no two stores exchanged

Scoreboard
----------

The testbench instantiates ``pg_cluster`` as ``dut``, and core *k* is ``dut.g_core[k].u_core``. The retire monitor reads these nets of ``pg_core`` (NU = NUM_UNITS):

.. list-table::
   :header-rows: 1

   * - net
     - width
     - meaning
   * - ``rf_write_enable``
     - NU
     - unit *u* writes the register file at this rising edge
   * - ``rf_write_addr``
     - NU*6
     - register index of unit *u*'s write, bits ``6u+5:6u``
   * - ``rf_write_data``
     - NU*32
     - value of unit *u*'s write
   * - ``rf_write_load``
     - NU
     - the write is a load result (EX3)
   * - ``pred_write_enable``
     - NU
     - unit *u* writes a predicate (compare)
   * - ``pred_write_index``
     - NU*3
     - predicate index
   * - ``pred_write_value``
     - NU
     - value written
   * - ``acc_write_enable``
     - NU
     - unit *u* writes an accumulator
   * - ``acc_write_index``
     - NU*2
     - accumulator index
   * - ``acc_write_value``
     - NU*40
     - value written
   * - ``issue_valid``
     - 1
     - a bundle enters register read (its first issue cycle)
   * - ``issue_pc``
     - 10
     - its bundle address

For every register, predicate and accumulator the scoreboard compares the sequence of values written with the model's sequence. Within one cycle a load's write is older than every non-load write, so when both write one register the non-load value comes second. Writes to ``p0`` are not reported by the hardware and the model drops them too. A task that was moved at boot is compared on the core that runs it. AXI writes are compared as one stream per AXI ID (address, data and strobes in order), and final memory contents through the host window or by backdoor.

The data TCM backdoor of bank *b* of core *k* is ``dut.g_core[k].u_core.u_lsu.u_dtcm.g_bank[b].u_ram.memory``, an array of 4096 words of 39 bits. Word *i* of bank *b* holds byte offset ``16*i + 4*b``, bits 31:0 the data and bits 38:32 the check bits. The testbench computes check bits with its own encoder and may flip bits there to inject ECC errors.

Testbench
---------

* An AXI4 memory with configurable backpressure on every channel, read data reordering across IDs, and SLVERR or DECERR on chosen address ranges.
* A host on AXI4-Lite.
* A JTAG probe, and for one test a DPI-C socket that lets OpenOCD drive the TAP over remote_bitbang.
* A fault plant that forces stuck bits onto the nets of :doc:`fault_model` from the testbench.

Tests run with assertions on, on fixed seeds, directed and random, with backpressure, error responses and resets under traffic. One run starts from a random initial state and checks that every control output is known after reset.

Configurations
--------------

CI runs the top-level suite at four points of the tested range.

.. list-table::
   :header-rows: 1

   * - name
     - NUM_CORES
     - NUM_UNITS
     - NUM_REGS
     - UNIT_OPS
   * - default
     - 4
     - 6
     - 64
     - default mix
   * - minimal
     - 1
     - 2
     - 32
     - default mix
   * - maximal
     - 8
     - 8
     - 64
     - default mix
   * - heterogeneous
     - 3
     - 4
     - 32
     - ``36'o3757_3353_3757``: cores 0 and 2 default, core 1 with a single multiplier on unit 1

Tests
-----

Every test below is planned. The finding column names the design-review row (:doc:`design_review`) that the test covers.

.. list-table::
   :header-rows: 1

   * - test
     - feature and check
     - finding
     - status
   * - ``isa_alu``, ``isa_shift``
     - every ALU and SHIFT operation, directed corners and random operands, against the model
     -
     - planned
   * - ``isa_mac``
     - MUL, MAC chains, MSU, MACZ, ACCRD round and saturate, ACCWR. A FIR loop runs with zero INTERLOCK cycles
     - DR-18
     - planned
   * - ``isa_mem``
     - loads and stores of every size and alignment, bundle order of loads and stores
     -
     - planned
   * - ``isa_control``
     - delay slots, nested loops, loop end in a delay slot, branch in a delay slot, CALL and JR, HALT
     -
     - planned
   * - ``isa_illegal``
     - each illegal-bundle case gives a precise exception
     -
     - planned
   * - ``pipe_load_use``
     - load-use distances 1 to 4 and the multi-cycle operation rule
     - DR-1
     - planned
   * - ``pipe_predicate_branch``
     - compare-to-branch distances 1 to 4, JR and LOOPR after register writes
     - DR-14
     - planned
   * - ``pipe_same_cycle_write``
     - an older load and a younger non-load write one register in one cycle
     -
     - planned
   * - ``pipe_random``
     - random legal bundle streams under external-port traffic and remote accesses
     -
     - planned
   * - ``mem_bank_conflict``
     - conflicts between the two ports with dependent consumers in the next bundles
     - DR-3
     - planned
   * - ``mem_subword``
     - sub-word stores to one word, to one bank, followed by loads. Later store and external write during a merge. Two sub-word stores of one bundle to one word
     - DR-13, R2-1
     - planned
   * - ``mem_ecc``
     - single and double errors injected by backdoor under loads, merges and external reads
     - DR-17
     - planned
   * - ``mem_init``
     - accesses right after reset wait for the initialisation, and a sub-word store merges into an untouched word
     - R2-5
     - planned
   * - ``mem_remote``
     - remote loads and stores, error responses, sub-word store to a data TCM through the crossbar
     -
     - planned
   * - ``mem_external_slot``
     - external beats are served within 8 cycles under continuous core traffic
     -
     - planned
   * - ``router_reroute``
     - every single operator fault with an idle twin costs no cycle
     -
     - planned
   * - ``router_two_faults``
     - a bundle that needs one reroute and one delay
     - DR-2
     - planned
   * - ``router_split_memory_order``
     - {store, load} and two stores to one word with a faulty operand-A mux, in both modes
     - DR-5
     - planned
   * - ``router_multi_cycle_split``
     - three MACs with the MACs of units 1 and 2 faulty, and at 8 units three of four MACs faulty
     - DR-7
     - planned
   * - ``router_split_mac_in_flight``
     - a bundle split while a multiply-accumulate is still in flight
     -
     - planned
   * - ``router_forwarding_fault``
     - a faulted forwarding path with a dependency in the next bundle
     -
     - planned
   * - ``router_hold_paths``
     - the bank-conflict hold with a faulty write-back path
     - DR-4
     - planned
   * - ``router_predicated_producers``
     - predicated producers of one register with a faulty path to one candidate
     - R2-2
     - planned
   * - ``router_unit0_control``
     - reroute onto unit 0 under BR, and none under CALL, JR and LOOPR
     - DR-16
     - planned
   * - ``router_empty_map``
     - with an empty map REROUTES and FALLBACK_CYCLES stay zero, and a hand-scheduled kernel takes the model's count of executed bundles in CYCLES plus the constant pipeline fill
     -
     - planned
   * - ``router_unrepairable``
     - a host-written map leaves a class with no healthy unit, and the core halts with CAUSE 3
     -
     - planned
   * - ``engine_rotation``
     - a rotation path with no NOP slot
     -
     - planned
   * - ``engine_store_pair``
     - two stores to one word with a faulty result path to one of them
     - DR-6
     - planned
   * - ``engine_random``
     - random images and fault maps, permutation invariant, marked bundles unchanged
     -
     - planned
   * - ``engine_time``
     - a 1024-bundle image under 16,000 cycles at 6 units, and the 8-unit run
     - DR-21
     - planned
   * - ``selftest_diagnosis``
     - each single stuck fault on a fault-plant net sets exactly its map bit, or its unit's dependent bits as listed in :doc:`repair`
     -
     - planned
   * - ``boot_basic``
     - four-core boot end to end with no fault
     -
     - planned
   * - ``boot_one_fault_each``
     - four cores with one fault each, within 200,000 cycles, defect record intact after the image load
     - DR-19
     - planned
   * - ``boot_single_multiplier``
     - fault in core 1's only multiplier, task moved to a spare core and, in a second run, swapped
     - DR-8
     - planned
   * - ``boot_guard_declined``
     - engine check forced to fail, foreign repair, host reads the defect table
     - DR-10
     - planned
   * - ``boot_master_failure``
     - elected master with its own operator fault. AXI error on the master's transfer and a stalled engine mid-global-phase, re-election and a correct result
     - DR-9
     - planned
   * - ``boot_diagnosis_incomplete``
     - one core's self-test held until the barrier ends, core held halted and its task rebound
     - R2-3
     - planned
   * - ``boot_no_candidate``
     - every guard declined, and the one-core minimal build with a declined guard, boot ends with STATUS.ERROR
     - R2-6
     - planned
   * - ``kernel_fir_mac_fault``
     - FIR kernel with each single MAC fault after engine repair
     - R2-4
     - planned
   * - ``xbar_firewall``
     - address map, DECERR, every refusal rule of :doc:`interface`, logging
     -
     - planned
   * - ``xfer_chains``
     - descriptor chains between all target kinds, bursts, errors and ERR_ADDR
     -
     - planned
   * - ``axi_manager``
     - backpressure, error responses, outstanding limits, write order per ID
     -
     - planned
   * - ``host_port``
     - register access types, strobes, window, read and write in one cycle
     -
     - planned
   * - ``irq_precise``
     - interrupts around split bundles and delay slots, routing and priority
     -
     - planned
   * - ``jtag_tap``
     - IDCODE after Test-Logic-Reset, BYPASS, unknown codes
     -
     - planned
   * - ``jtag_openocd``
     - OpenOCD over remote_bitbang reads IDCODE
     -
     - planned
   * - ``jtag_reset_debug_access``
     - TAP reset during a backpressured debug memory read, then a register read
     - DR-15
     - planned
   * - ``debug_halt_step``
     - halt, step, breakpoints and register access
     -
     - planned
   * - ``reset_clk_domain``
     - ``rst_n`` under AXI and host traffic, and an access in the first cycle after release
     -
     - planned
   * - ``reset_tap_domain``
     - ``jtag_trst_n`` alone during a debug access, and a TAP access in the first cycle after release
     -
     - planned

Runs outside the test list cover the other findings: synthesis timing of the core (DR-1, DR-2, DR-3), the kernel performance table for every single operator fault after engine repair and with the delay-only fallback, with FALLBACK_UNMARKED equal to zero on the kernels (DR-11, DR-20), stuck-at localization with kyupy on the synthesized unit netlist (DR-12) and the layout flow (DR-22).

Cover points
------------

* every operation, predicate sense, and predicate true and false
* every forwarding source (result path, write-back path, register file) for every producer class
* predicated candidates with each candidate selected
* every interlock condition and every hold event, and a hold during a split
* reroute onto each idle unit, onto unit 0 under a control operation, split into two and into three or more issue cycles, forwarding wait
* both router modes
* bank conflict of each kind (load and load, load and store, store and store), merge lock hit, external slot forced
* ECC corrected and uncorrectable on each read kind
* each fault-map bit set by diagnosis
* engine paths ending at a NOP and at the start node, unfixable bundle, store exchange avoided
* each boot outcome: self-repair done, guard declined, self-repair failed, spare, swap, unassigned, re-election
* each interrupt source taken, interrupt held off by a split and by delay slots
* each AXI response code on reads and writes
* each reset in mid-traffic

Formal properties
-----------------

The router is proved at two, three and four units with SymbiYosys, and each property is also written as concurrent SVA and run in the simulator. A bounded proof states its depth.

* No operation issues to an operator, read-port mux or forwarding path marked faulty.
* Every operation of a bundle issues exactly once.
* Loads of a bundle issue no later than its stores, stores in original slot order, and two stores are never exchanged.
* With an empty fault map every bundle issues in one cycle once its interlocks are met.
* Without holds, a bundle whose operations all have the static capability somewhere leaves ID within ``2*NUM_UNITS + 1`` cycles after its interlocks are met.

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - target
     - measured by
     - result
   * - kernels (DCT, FIR, FFT butterfly) at most 15% more cycles than fault-free after engine repair, any single faulty operator with a working twin, delay-only reported beside
     - ``make test``
     - not yet measured
   * - zero added cycles with an empty fault map
     - ``make test``
     - not yet measured
   * - 98% of collapsed stuck-at faults in the unit operators localized to operator and unit
     - ``make test``
     - not yet measured
   * - full boot repair of four cores with one fault each within 200,000 cycles of reset release
     - ``make test``
     - not yet measured
   * - 90% line and branch coverage
     - ``make coverage``
     - not yet measured
