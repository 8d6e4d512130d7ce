Verification
============

The cluster is verified against an instruction-level reference model of the whole cluster, written in SystemVerilog from this specification without reference to the RTL. Where model and RTL disagree, this specification decides which one is fixed. The SECDED code, the load-store unit, the execution unit and the crossbar with the AXI4 manager have unit testbenches of their own. The rebinding engine has its own testbench as well, and the router's properties are proved formally at two to four units. Expected values always come from the model or from an independent implementation, never from the design.

Reference model
---------------

The model executes each core bundle by bundle with the semantics of :doc:`isa`: registers, predicates, accumulators, loops, delay slots, exceptions and HALT. It holds the data TCMs, the program TCMs and external memory, decodes the cluster address map, applies the access rights of :doc:`interface`, and records the AXI writes of each initiator. Memory accesses of different initiators are atomic transactions in the order the testbench observes them at their targets. The model has no faults and no pipeline timing. Interrupts are taken at the bundle boundaries where the hardware takes them (observed through ``irq_take`` and the count of issued bundles), and the model checks that each boundary is eligible.

For boot the model computes the coordinator's decisions from the task table, the operator mixes and the fault maps the cores report: healthy classes, guard and class checks, election, foreign repair, task placement (spare or swap partner) and unassigned tasks. The SECDED encoder of :doc:`memory` and the self-test pattern generator and MISR of :doc:`repair` are part of the model, and the expected-signature table is generated from it.

The current model covers the instruction set, the memories, the address map and a boot that loads each task into the core that REMAP names, reports table and load errors and starts the cores at their entry bundles. For a boot with repair the test tells the model the fault maps that diagnosis must find and what goes wrong during boot (a held self-test, a declined guard, a stalled master, load attempts that fail), and the model plans the local phase, the election with its re-elections, foreign repair, the move of each failed task to a spare core or a swap partner and the unassigned tasks, then starts every task on its planned host. The model's access rights decide which write of the host or of a repair port the firewall must take, and stores of the load-store ports that the rights refuse write nothing and count as bus errors. For the debug port the model holds the breakpoints and the fallback marks that the debug module writes, reads and writes a halted core's register spaces (the interrupt mask among them), and performs the debug module's memory accesses with the host's rights. Where a core halts is observed from the design: the testbench steps the model over the bundles the core issued (``issue_pc``), checks each against the model's next bundle and against the enabled breakpoints, and then compares the stop with the debug module's STATUS. The self-test pattern generator and MISR are not in the model yet. The SECDED encoder is in the testbench package.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - invariant
     - checked by
     - status
   * - For any repairable fault set, architectural results and AXI writes equal the fault-free model's
     - the scoreboard below, with the fault plant active and the model fault-free
     - the scoreboard runs in every top-level run, and with faults in the ``fault_random`` runs and the ``router_*`` cases
   * - No operation ever reaches an operator marked faulty
     - the bound checker ``pg_fault_checker`` (below)
     - runs in every top-level run
   * - Each engine output bundle is a permutation of its input, with every operation present once on a unit that can execute it
     - the engine testbench, which reads the image before and after each engine run: equal multisets of slots, every operation on a unit that can execute it, marked and illegal bundles unchanged, no two stores exchanged
     - passes at 2, 3, 4, 6, 7 and 8 units, see ``unit-engine2-1`` to ``unit-engine8-1`` below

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
     - high for one cycle per bundle, while the bundle is in RR after its first issue cycle. A hold does not lengthen the pulse, and the later issue cycles of a split bundle do not repeat it
   * - ``issue_pc``
     - 10
     - its bundle address
   * - ``selftest_busy``
     - 1
     - the self-test unit runs. Its patterns overwrite registers, predicates and accumulators outside any program, so the monitor records no write while it is high
   * - ``irq_take``, ``irq_take_source``
     - 1, 5
     - the core took an interrupt of this source in the cycle before (:doc:`microarchitecture`)

For every register, predicate and accumulator the scoreboard compares the sequence of values written with the model's sequence. Within one cycle a load's write is older than every non-load write, so when both write one register the non-load value comes second. Writes to ``p0`` are not reported by the hardware and the model drops them too. A task that was moved at boot is compared on the core that runs it. AXI writes are compared as one stream per AXI ID (address, data and strobes in order), and final memory contents through the host window or by backdoor.

The data TCM backdoor of bank *b* of core *k* is ``dut.g_core[k].u_core.u_lsu.u_dtcm.g_bank[b].u_ram.memory``, an array of 4096 words of 39 bits. Word *i* of bank *b* holds byte offset ``16*i + 4*b``, bits 31:0 the data and bits 38:32 the check bits. The testbench computes check bits with its own encoder and may flip bits there to inject ECC errors.

Interrupts
----------

The interrupt monitor (``dv/tb/pg_irq_monitor.sv``) records, for every ``irq_take`` of a core, the cycle, the source and the number of bundles the core had issued, and it records the cycle of every ``issue_valid``. The testbench follows the pending bits of the lines it drives and of the cluster events that a test step raises, with IRQ_ROUTE, IRQ_PENDING and the remap table held in the model. Each take must be of a pending source (an event taken once), enabled and routed to the task of the core that took it, and no line that the route sends to the same core with a better priority (higher PRIORITY, or equal and a lower number) may have been pending for longer than the bounds of :doc:`interface` allow. The bounds are counted from the first clock edge that samples the pin high, four cycles to the pending bit and three to the offer, plus two cycles of margin for the sampling of both ends.

The model runs after the cluster has finished. Before each bundle of a core it looks at the next take of that core: at the bundle count where the cluster took it, the boundary must be eligible (mask clear and neither of the last two bundles a taken branch) and the model writes EPC, CAUSE and the mask and continues at the vector. A take of a line whose offer was due earlier must not pass an eligible boundary after that offer, so a line is taken at the first eligible boundary, and after a RETI the next pending source is taken at once. The exception event (source 19) is taken after the bundle that raised it. A take that lands between the issue cycles of a split bundle leaves operations of the bundle out of the cluster's results, which the scoreboard then finds. The monitor also checks that the first bundle issued after each take is the source's vector, and the model reports how many boundaries each offered take waited in delay slots and under the mask. The handlers of the tests log EPC and CAUSE, tagged with the source, into the data TCM, so a wrong vector, EPC or CAUSE shows in the data TCM comparison as well as in the final EPC and CAUSE registers.

Testbench
---------

* An AXI4 memory with configurable backpressure and latency on every channel, read data reordering and interleaving across IDs, and SLVERR or DECERR on chosen address ranges, also once only.
* A host on AXI4-Lite.
* A JTAG probe (``dv/tb/pg_jtag_probe.sv``). In the ``jtag_openocd`` run the probe's pins follow OpenOCD instead, through a remote_bitbang server written in C and called over DPI-C (``dv/tb/pg_remote_bitbang.c``). The server listens on 127.0.0.1 at the port of ``+JTAG_PORT`` (0, the default, takes any free port) and never waits for OpenOCD. Each write or reset command is held for half a TCK period of 10 ns, and while no command waits the simulation advances in steps of the same length, so the ``clk`` domain keeps running between commands. A read command answers ``jtag_tdo`` as it stands before the rising edge. The system reset of the protocol has no pin in the testbench and is only reported.
* A fault plant (``dv/tb/pg_fault_plant.sv``, instance ``u_plant`` of the testbench top) that forces stuck bits onto the fault-plant nets of :doc:`fault_model`. A test names the core, the element and a mask and value of the stuck bits. Each bit is forced on its own, so the other bits of the net pass their driven value, and a MAC fault goes onto the product, the accumulate result or both. The plant covers every core and unit of the build through generate blocks and uses no switch of the design. The fault tests write the same elements into the core's fault map through the host, between reset and a boot that the host starts with REPAIR_CFG cleared, so the map survives the boot and only the router repairs.
* Bound checkers with concurrent assertions on the front end, the execution units, the load-store unit, the crossbar, the AXI4 manager, the host port, the transfer controllers, the interrupt controller and the FIFOs (``dv/checkers``). ``pg_irq_checker`` and ``pg_selftest_start_checker``, which fails when a core's self-test starts while the core is not halted, are bound in every top-level run, and so are ``pg_debug_checker``, ``pg_debug_tck_checker`` and ``pg_boundary_checker``. The last holds the boundary rules of every core: no interrupt between the issue cycles of a split bundle, in a delay slot, with the mask set or while the core is not running, the mask set from a take until a RETI takes effect and clear after reset, one outcome per boundary, and exactly one bundle per step. These check the debug handshake on both clocks, the debug initiator's one-beat requests, the count of owed responses, that a response or register answer completes only the command that asked for it, and that register accesses, RESUME and STEP reach only a halted core.
* The fault-use checker ``pg_fault_checker``, bound into every ``pg_core`` of the top-level build. In every cycle it compares the use nets of :doc:`fault_model` (``alu_valid``, ``shift_valid``, ``mac_valid``, ``operand_a_used``, ``operand_b_used``, ``result_selected`` and ``writeback_selected``) with the core's ``fmap_op``, ``fmap_mux`` and ``fmap_path``, and fails when a used element is marked. It also fails when the map changes while the core is not halted, when REROUTES, FALLBACK_CYCLES or FALLBACK_UNMARKED count while the map is empty, and when FALLBACK_UNMARKED exceeds FALLBACK_CYCLES.

``make test-jtag_openocd-CONFIG`` starts the simulation and then OpenOCD with ``dv/tests/cases/jtag_openocd.cfg``, once the testbench has opened its socket and written a settings file with the port, the core, the register, the BYPASS pattern and the memory address and word. OpenOCD prints every result as a line that starts with ``pg``. After OpenOCD's quit command the testbench checks the memory model and the core states through the host and writes the lines it expects, with IDCODE from :doc:`interface`, the register value from the model and the memory word as the memory model holds it. The run passes only when the simulation and OpenOCD both exit 0 and the two sets of lines are equal, and a run where OpenOCD is not installed fails. How many cycles pass between OpenOCD's commands depends on the host's timing, so the bundle at which core 0 halts varies from run to run, and the run checks only values that do not depend on it. ``.ci/run`` installs OpenOCD when it is missing.

At the end of every run that compares with the model, the testbench reads REROUTES, FALLBACK_CYCLES and FALLBACK_UNMARKED of every core through the host. With an empty map all three must be zero. With faults, REROUTES must be zero in delay-only mode, and FALLBACK_UNMARKED must equal FALLBACK_CYCLES, because these runs set no fallback mark.

Tests run with assertions on, on fixed seeds, directed and random, with backpressure, error responses and resets under traffic. Two runs (``smoke`` and ``random3``) start from a random initial state and check that every control output is known after reset.

Engine testbench
----------------

``dv/unit/engine`` runs ``pg_engine`` alone, built once per unit count from 2 to 8 (runs ``engine2-1`` to ``engine8-1``, the 2- and 4-unit builds with 32 registers). Its four target cores have different operator mixes: the default mix, a single shifter and multiplier, every operator on every unit, and alternating shifters and multipliers. A bus model answers for the target core's program TCM window, mark window and FMAP words with the rules of :doc:`interface`, under random request backpressure, response gaps and latencies of 4 to 16 cycles. It fails the run on any access outside those windows, a write beyond the image, a broken strobe or half-bundle rule, a burst that crosses 4 KB, a payload that changes under backpressure and a request to a new target while responses are owed.

Images are random bundles of every class in their legal slots, with NOPs (some with non-zero fields), predicated operations, control operations in slot 0, loads and stores, and about 2% illegal bundles. A fault map holds one fault (an operator, a read-port mux, or a forwarding path that the image uses) or two to five. After each run the checker takes the bundles in address order, with the engine's output as the history:

* an illegal bundle is unchanged and unmarked,
* a marked bundle is unchanged,
* an unmarked bundle is a permutation of its input words, with every operation on a unit that meets conditions 1 to 3 of the capability rule, condition 4 as well where it moved, and no two stores exchanged,
* a bundle whose operations can all stay where they are is left alone,
* with a single fault, a bundle is marked only where an exhaustive search over all permutations finds none.

The forwarding check models a fault-free core that runs the rewritten bundles in address order with the interlocks of :doc:`pipeline`, and derives from it each operand's candidates and paths. The issue cycle of a bundle comes from its interlocks as it was read, against the previous bundles as rewritten, so moves inside the bundle do not change it. At the first bundle of a loop body (three after a LOOP or LOOPR) the exhaustive search moves no register write onto a load-store unit, and at the third bundle every operand read needs the write-back paths of both load-store units, which are the engine's conservative rules there. The five bundles after an illegal bundle are checked without the forwarding rules and without the search, because the specification does not say how the engine times an illegal bundle. Runs with several faults report the engine's mark rate beside the exhaustive search's and do not fail on the difference.

The directed cases are a rotation with no NOP slot (unit 0's shifter faulty and every slot full), a rotation that has to avoid a faulty result path into unit 0 (4 units and more), the two stores of DR-6, a store exchanged with a load, bundles with every multiplier faulty, the third bundle of a loop body under a faulty write-back path from a load-store unit, two shifts after a bundle with two loads with the shifter of unit 0 faulty (5 units and more), a bus error answer, a reset in mid-run followed by a new run, and the known-answer check. The directed rotations and the store exchange must match the search order of :doc:`repair` exactly. A 1024-bundle image with one multiplier fault, a bus latency of 5 cycles and no backpressure must take under 16,000 cycles at 6 and 8 units, and is reported at the other unit counts. Each run also checks ``done``, ``busy``, one ``progress`` pulse per bundle, one mark write per bundle in bundle order, ``marked`` and ``cycles``, and the first random run pulses ``start`` again while the engine is busy. The testbench runs in the simulator only. Its Verilator build did not finish within 15 minutes and was stopped. The seven runs are part of ``make unit``, and ``make unit-engine`` runs them alone and prints the times and mark rates. A failing unit run listed as ``unit-RUN`` in ``dv/known_failures.txt`` is reported and does not fail ``make unit``.

With the engine as built, seed 1, every bundle that needed repair under a single fault and was marked has no legal permutation by the exhaustive search, and under several faults the engine marks no bundle for which the search finds one. The 1024-bundle image takes 6,671 cycles at 6 units (``make unit-engine6-1``) and 6,604 cycles at 8 units (``make unit-engine8-1``), against the limit of 16,000.

Configurations
--------------

CI runs the top-level suite at four builds across the tested range.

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
   * - hetero
     - 3
     - 4
     - 32
     - ``36'o3757_3353_3757``: cores 0 and 2 default, core 1 with a single multiplier on unit 1

Tests
-----

A top-level run is started as ``make test-RUN-CONFIG``, with CONFIG one of default, minimal, maximal and hetero, and a unit run as ``make unit-NAME-SEED``. The unit runs are secded-1, lsu-1 to lsu-3, exec-1, exec-2, xbar-1, xbar-2 and xbar8-1 (the crossbar at eight cores), and engine2-1 to engine8-1. ``make test`` runs every top-level run at the four builds and every unit run. Directed tests run on seed 1, and the random programs on seeds 1 to 3 as runs ``random1`` to ``random3``. The design-review cases run at the four builds as well (``dv/tests/review_tests.txt``). A failing run that ``dv/known_failures.txt`` lists with its reason is reported and does not fail ``make test``.

The status column gives the outcome of the last full ``make test``. Where a run replaces a test of the plan, the planned name follows in parentheses. Tests of units that are not built keep their planned names. The finding column names the row of :doc:`design_review` that the test covers.

.. list-table::
   :header-rows: 1

   * - test
     - feature and check
     - finding
     - status
   * - ``smoke``, ``boot_cycles`` (``boot_basic``)
     - boot end to end with one task per core, and BOOT_CYCLES against the testbench's count from reset release to the last core's first issue
     -
     - passes at the four builds
   * - ``isa_alu``, ``isa_shift``
     - every ALU and SHIFT operation, directed corners and random operands, compares into every predicate, both predicate senses, against the model
     -
     - passes at the four builds
   * - ``unit-exec-1``, ``unit-exec-2``
     - ALU, shifter and multiply-accumulate of one unit against an independent reference, every legal function on corner operands, every shift amount and saturation width, accumulator wrap, random operations
     -
     - passes
   * - ``isa_mac``
     - MUL with every half and sign selection, MAC and MSU chains, MACZ, ACCRD round and saturate, ACCWR, accumulator wrap past 2^40, predicated MAC
     -
     - passes at the four builds
   * - ``dr18_mac_chain``
     - twenty accumulates into one accumulator on consecutive bundles, each on the next MAC unit. INTERLOCK rises only by the one planned wait
     - DR-18
     - passes at the four builds
   * - ``isa_mem``
     - loads and stores of every size and alignment, sub-word stores to one word in one bundle, overlapping stores, bundle order of loads and stores, external memory, predicated stores
     -
     - passes at the four builds
   * - ``isa_ctrl`` (``isa_control``)
     - taken and predicated branches with their delay slots, a branch in a delay slot, CALL and return through JR, JR and LOOPR right after the write of their register, nested loops, a loop end in a delay slot, a loop count of zero, HALT in a delay slot
     -
     - passes at the four builds
   * - ``isa_illegal``
     - each illegal-bundle case gives a precise exception, also in a delay slot
     -
     - passes at the four builds
   * - ``fwd`` (``pipe_load_use``, ``pipe_same_cycle_write``)
     - every producer class at distances 1 to 4 into every consumer unit, forwarded addresses, the multi-cycle operation rule, and an older load and a younger non-load writing one register in one cycle
     -
     - passes at the four builds
   * - ``dr1_write_port``
     - a register write on a load-store unit right after its load waits one cycle, back-to-back loads do not wait, and INTERLOCK equals the waits of the instruction set
     - DR-1
     - passes at the four builds
   * - ``cmp_branch`` (``pipe_predicate_branch``)
     - compare-to-branch distances 1 to 4, taken and not taken, a predicate written twice in a row, predicated operations of every class right behind the compare
     - DR-14
     - passes at the four builds
   * - ``r2_pred_forward``
     - a predicated producer between an older producer and its readers on every unit, with the deciding compare early and right before the producer
     - R2-2
     - passes at the four builds
   * - ``random1`` to ``random3`` (``pipe_random``)
     - random legal programs with branches and loops on every core, with external-memory loads and stores under AXI backpressure and latency, and a boot method drawn from the seed. External-port traffic into the data TCMs is not generated yet
     -
     - passes at the four builds
   * - ``bank``, ``unit-lsu-1`` to ``unit-lsu-3`` (``mem_bank_conflict``)
     - both load-store ports on one bank in every combination, with dependent consumers in the next bundles. The unit runs add random bundles under external-port and remote traffic and check that every hold cycle is counted once
     - DR-3
     - passes at the four builds, unit runs pass
   * - ``r2_merge_ext`` (``mem_subword``)
     - a merge racing an external write from another core and from the host over a sweep of delays, two sub-word stores of one bundle to one word, a sub-word store followed by a word store from either port, a load right behind a byte store
     - DR-13, R2-1
     - passes at the four builds
   * - ``ecc``, ``unit-secded-1`` (``mem_ecc``)
     - single and double errors injected by backdoor under loads, merges and external reads, a byte store over a double-bit error, every single and double error pattern of the code
     - DR-17
     - passes at the four builds, unit run passes
   * - ``r2_uninit_store`` (``mem_init``)
     - random RAM contents before reset release, window accesses right after release wait for the initialisation, sub-word stores into untouched words, ECC_COUNT zero afterwards
     - R2-5
     - passes at the four builds
   * - ``multicore``, ``unit-lsu-1`` to ``unit-lsu-3`` (``mem_remote``)
     - remote loads and stores through the core and task windows of the other cores. Error responses to remote accesses and sub-word stores refused by a data TCM are checked in the unit runs
     -
     - passes at the four builds, unit runs pass
   * - ``unit-lsu-1`` to ``unit-lsu-3`` (``mem_external_slot``)
     - a bound assertion that every external beat is served by its eighth cycle, and HOLD_EXT above zero under core traffic
     -
     - passes
   * - ``router_reroute``
     - every single operator fault with an idle twin, one run each in reroute-and-split mode, costs no cycle and one reroute
     -
     - passes at default, minimal and hetero
   * - ``fault_random1`` to ``fault_random4``
     - random programs with dense forwarding and loads and stores that meet one word, on every core, each core with an empty map or one to four random faults (operators, muxes, paths) that leave every class of its task healthy, odd seeds in reroute-and-split mode and even seeds in delay-only mode, against the fault-free model
     -
     - passes at the four builds
   * - ``router_two_faults``
     - a bundle that needs one reroute and one delay, with a same-bundle write of a register the delayed operation reads
     - DR-2
     - passes at default, maximal and hetero
   * - ``router_split_memory_order``
     - {store, load} with the load's operand-A mux faulty, {load, store} with the load's mux faulty, two stores to one word with the lower store's data mux faulty, and two stores to one word with a faulty result path into the lower store, each in both modes
     - DR-5, DR-6
     - passes at the four builds
   * - ``router_multi_cycle_split``
     - three MACs with the MACs of units 1 and 2 faulty (four MACs, three faulty, at 8 units), and the same bundle with one healthy MAC unit left, which takes three or four issue cycles; the last delayed MAC reads a register its own bundle rewrites
     - DR-7
     - passes at default, maximal and hetero
   * - ``router_split_mac_in_flight``
     - a bundle split while the MUL and MAC of the previous bundle are in flight, its delayed MAC reading the MUL result and an ACCRD of the bundle reading the in-flight accumulator
     -
     - passes at default, maximal and hetero
   * - ``router_forwarding_fault``
     - a faulty result path into a consumer in the next bundle, rerouted onto an idle unit, a one-cycle wait with no idle unit, and a wait for the register file when both paths are faulty
     -
     - passes at default, maximal and hetero
   * - ``router_hold_paths``
     - the bank-conflict hold with a value pending on the result path and the write-back path of the same producer faulty
     - DR-4
     - passes at default, maximal and hetero
   * - ``router_predicated_producers``
     - predicated producers of one register with a faulty write-back path to the older, unpredicated candidate, with and without an idle unit
     - R2-2
     - passes at default, maximal and hetero
   * - ``router_unit0_control``
     - reroute onto unit 0 under BR and LOOP, and a split instead under CALL and LOOPR
     - DR-16
     - passes at the four builds
   * - ``router_empty_map``
     - straight-line random programs, booted with REPAIR_CFG cleared, with no map written and with an empty map written in either mode: CYCLES equals BUNDLES, INTERLOCK and the hold counters plus one constant on every core and in every run, and the router counters stay zero
     -
     - passes at the four builds
   * - ``router_unrepairable``
     - a host-written map leaves SHIFT with no healthy unit while the task's REQ word leaves it out: the core halts at the shift with CAUSE 3, EPC at the bundle, STATE exception and the core-exception event
     -
     - passes at the four builds
   * - ``unit-engine2-1`` to ``unit-engine8-1`` (``engine_rotation``, ``engine_store_pair``, ``engine_random``, ``engine_time``)
     - the engine alone at 2 to 8 units (below): a rotation with no NOP slot, the two stores of DR-6, random images and fault maps against the permutation invariant and an exhaustive search, and the 1024-bundle time at 6 and 8 units
     - DR-6, DR-21
     - pass at 2 to 8 units
   * - ``selftest_operator``, ``selftest_mux_path``, ``selftest_clean`` (``selftest_diagnosis``)
     - a stuck bit on every operator of every unit, and on a sample of read-port muxes and forwarding paths, one per core and boot: diagnosis sets exactly the bits of :doc:`repair` (a faulty ALU also marks the paths from its unit, a faulty mux the operators of its unit and the paths into its operand, and the paths from its unit for operand A, whose mux carries the value the unit produces), the defect record matches the map, SELFTEST_CYCLES and DIAG_DONE, and the tasks run as in the fault-free model. A fault-free boot gives an empty map and a valid record
     -
     - ``selftest_operator`` passes at default, minimal and hetero, ``selftest_mux_path`` and ``selftest_clean`` at default, minimal and hetero. Maximal runs of the self-test tests are in ``make test-repair`` and were not run
   * - ``boot_one_fault_each``
     - every core with one operator fault that has a twin, 900-bundle random images, boot by the strap with the reset values of REPAIR_CFG: BOOT_CYCLES at most 200,000, diagnosis and defect record, results as the fault-free model's. ``make boot-repair-cycles`` prints the default and the eight-core figure
     -
     - passes at default (BOOT_CYCLES 32,333) and maximal (40,800)
   * - ``dr19_defect_record``
     - data images that end exactly at 0xFF00 leave the defect record's MARKER intact, and an image that crosses 0xFF00 marks its task unassigned with STATUS.DONE and STATUS.ERROR set
     - DR-19
     - passes at the four builds
   * - ``r2_default_mix``
     - UNIT_OPS as the host reads it follows the default-mix rule, and a bundle of four accumulates and two loads runs against the model
     - R2-4
     - passes at the four builds
   * - ``kernel_fir16``, ``kernel_fir32``, ``kernel_fft``, ``kernel_dct``
     - the kernels of ``dv/tests/cases`` on every core, fault-free: outputs equal to the model and to the kernel arithmetic computed in the testbench, no interlock or hold cycle, and the same CYCLES on every core
     - DR-11
     - passes at default (the kernels are scheduled for six units)
   * - ``kernel_perf`` (``kernel_fir_mac_fault``)
     - run by ``make perf``: each kernel with every single operator fault that has a twin, after engine repair and with the delay-only router, results as the fault-free model's, at most 15% added cycles and FALLBACK_UNMARKED zero after engine repair
     - DR-11, DR-20, R2-4
     - outside ``make test``. met for FIR with 32 taps (worst +10.5%) and DCT (worst +8.6%). Missed for FIR with 16 taps (+20.2% for each MAC fault) and for FFT (+20.8% for the shifters of units 0 and 2). FALLBACK_UNMARKED is zero in every case, and an empty fault map adds no cycle (README table)
   * - ``boot_single_multiplier``
     - fault in core 1's only multiplier, task moved to a spare core and, in a second run, swapped with core 0's task. Hosts, REMAP, TASK_STATE, COORD and DEFECT as the model plans them, results as the fault-free model's
     - DR-8
     - passing
   * - ``boot_guard_declined``
     - ``check_pass`` of the last core forced to 0, foreign repair by the master, the host reads every core's DEFECT row
     - DR-10
     - passes at default, maximal and hetero
   * - ``boot_master_failure``, ``boot_master_stall``
     - the first master, with an operator fault of its own, loses its role on an error of its transfer for a moved task, and the second one redoes the step. In the second test the first master's ``step_enable`` is forced to 0 once the global phase began, the watchdog takes the role away and the next candidate redoes the foreign repair
     - DR-9
     - ``boot_master_failure`` passes at default, maximal and hetero, ``boot_master_stall`` at default and hetero
   * - ``boot_diagnosis_incomplete``
     - core 0's ``pattern_enable`` held until BARRIER_LIMIT, the core stays halted and its task moves to the spare
     - R2-3
     - passing at default and hetero
   * - ``boot_no_candidate``, ``boot_all_declined``
     - no core passes its guard (every self-test held, or every ``check_pass`` forced), every task is unassigned and boot ends with STATUS.DONE and STATUS.ERROR, also on the one-core build
     - R2-6
     - ``boot_no_candidate`` passes at default, minimal and hetero, ``boot_all_declined`` at default and minimal
   * - ``boot_axi_errors``
     - under AXI backpressure and latency: a program image and a data image that fail once in the local phase load on spare cores, and a data image that always fails costs every master its role and leaves its task unassigned
     -
     - passes at minimal. Known failure at default and hetero: the cluster does not take a failed core whose task moved as a spare for the next failed task, and the model does, which the specification leaves open
   * - ``boot_reset_repair``
     - main reset in the middle of self-test and again during the loads, each followed by a host read in the first cycle after release, then a complete boot repair checked as above
     -
     - passes at default
   * - ``axi_err``
     - error responses on a program load, a data load and the task table read, and an error that answers once, with the transfer STATUS and ERR_ADDR, TASK_STATE and the boot status
     -
     - known failure at default, maximal and hetero, because a task whose load failed once is not rebound to the spare core (no global phase). Passes at minimal, which has no spare core
   * - ``unit-xbar-1``, ``unit-xbar-2``, ``unit-xbar8-1`` (``xbar_firewall``, ``axi_manager``)
     - address map and DECERR, task windows with a remap write in mid-burst, response order per initiator, streaming rates, and the AXI4 manager against a subordinate that reorders and interleaves read data across IDs and answers with errors
     -
     - passes
   * - ``unit-irq-1``, ``unit-irq1-1``, ``unit-irq8-1``
     - the interrupt controller alone at four, one and eight cores under random route, IRQ_PENDING, IRQ_STATUS and IRQ_ENABLE writes, line pulses, events, remap and running changes, and cores that take offers under a mask. ``pg_irq_checker`` judges the pending bits and offers, the bench the register views, and every source that can be pending must be taken
     -
     - passes
   * - ``firewall`` (``xbar_firewall``)
     - every row of the access rights of :doc:`interface` from the host with no boot running, during boot and while the cores run (the model's rights decide), stores of every load-store port into its own and another core's defect record, the register block, its program TCM, another data TCM and external memory, and a boot with self-test whose repair-port writes are all taken. FW_ADDR, FW_INFO with its count and W1C, IRQ_STATUS bit 6, and ECC_STATUS bus errors of the refused stores
     -
     - passes at the four builds
   * - ``host`` (``host_port``, part of ``xfer_chains``)
     - reset values and access types of the register block, unused offsets, boot through the task registers, refusal of boot-register writes during boot, KEY rights, events and ``irq_host``, the window into every kind of target, and a descriptor chain from external memory into a data TCM and back
     -
     - passes at the four builds
   * - ``xfer_chains``
     - descriptor chains between all target kinds, bursts, errors and ERR_ADDR
     -
     - not written as a test of its own. A chain runs in ``host`` and transfer errors in ``axi_err``, both known failures for other reasons
   * - ``irq_precise``
     - a counted loop of random bundles with forward branches, some predicated, under one to three random repairable faults per core, each core's mode swapped between two rounds (reroute and split, delay only), with the fault maps written by the host before a host-started boot. One line per core, 31 pulses at offsets swept over 31 cycles, each taken before the next. Registers, data TCMs, AXI writes, EPC and CAUSE against the model, every take checked as above
     -
     - passes at the four builds
   * - ``irq_loops``
     - 45 pulses per core at swept offsets over a single loop, a nest with the inner end inside the outer body, a nest with both ends on one bundle, and a loop whose end lies in the first delay slot of a branch. The handlers use no loop level
     -
     - passes at the four builds
   * - ``irq_priority``
     - lines raised while a long handler holds the mask (a tie, then a lower priority, each after the RETI before), ENABLE off then on, a host clear of a pending line, a line routed to task 1 (taken by its core, or left pending on the one-core build), IRQ_ROUTE and IRQ_PENDING reads. Events: boot done, a core store into the register block (firewall refusal and bus error with CAUSE 2), an illegal bundle (on core 1, or core 0 on the one-core build), transfer done and error through XFER_0, and a refused host write of KEY. Boot error, all tasks ended and the ECC event are not raised
     -
     - passes at the four builds
   * - ``irq_follows_task``
     - task 1 needs a multiplier, every multiplier of core 1 is marked faulty, and the boot moves the task to another core (the model plans the move). Line 1, routed to task 1, is taken by the new core and never by core 1
     -
     - passes at default, maximal and hetero. Not run on the one-core build, which has no core to move the task to
   * - ``jtag`` (``jtag_tap``)
     - IDCODE after ``jtag_trst_n`` and after five TMS cycles, Capture-IR, BYPASS, an unknown code, TDO low outside the shift states, TAP state kept across ``rst_n``
     -
     - passes at the four builds
   * - ``jtag_openocd``
     - OpenOCD over remote_bitbang declares the TAP with its expected IDCODE, reads IDCODE, shifts a pattern through BYPASS, halts core 0 while cores 0 and 1 run endless loops and the others have halted, polls until STATUS is not BUSY and HALTED shows core 0, writes a word of external memory and reads it back, and reads a general register of core 0. The run fails on a differing or missing line, a time-out, or OpenOCD absent
     -
     - passes at the four builds
   * - ``core_debug``
     - core 0 alone: interrupts raised on ``irq_in`` and routed through IRQ_ROUTE, CTRL.HALT with steps and resumes driven on the core's debug ports, breakpoints, a round trip through every register space, and a spin of branches where every boundary is a delay slot, left by a write of PC. Results are compared with the model
     -
     - passes at the four builds
   * - ``debug_bringup``
     - the debug register after ``jtag_trst_n``, STATUS against the STATE register, MEM_WRITE and MEM_READ of a data TCM and of external memory, ERROR for the own data TCM window, OP 11 and above and a missing core, BP_WRITE and BP_READ, BUSY during ``rst_n`` and breakpoints cleared by it
     -
     - passes at the four builds
   * - ``jtag_reset_debug_access``
     - a debug MEM_READ of external memory under a read latency of 3,000 cycles and 15% ready on every AXI channel, ``jtag_trst_n`` pulsed once the read has reached the AXI4 manager. Every capture before the read's response is BUSY, and the next REG_READ returns the model's register value, not the memory word
     - DR-15
     - passes at the four builds
   * - ``debug_halt_step``
     - breakpoints before boot, REG_READ, REG_WRITE, RESUME and STEP refused while boot runs, a breakpoint before a taken branch, single steps over the branch, both delay slots and the target (one of them ending before an enabled breakpoint, which reports the step), a breakpoint in a delay slot, RESUME past a breakpoint, a breakpoint on a split bundle and a step over it (one issue pulse, both loads written), four breakpoints enabled and disabled, HALT inside delay slots and HALT of a halted core, ERROR for a running core, a bad index or space, a core that is not built, an idle core and OP 11 to 15, and memory access to data TCMs, the defect record, a halted and a running core's program TCM and marks, external memory and the register block with FW_INFO initiator 17. Every space is read against the model at each stop and written, and the program then runs on the written registers and loop state to its HALT operation and is compared as a whole
     -
     - passes at the four builds
   * - ``debug_rst_n``
     - ``rst_n`` alone while a debug MEM_READ is owed: captures BUSY during the reset and a command refused by it, a STATUS command right after release, and every breakpoint of two cores cleared, and the aborted command then reported with ERROR
     -
     - passes at the four builds
   * - ``host_halt_start``
     - CTRL.HALT of core 0 at twelve phases, alternately in a spin of three branches (every boundary in delay slots) and in a loop over a split bundle, each followed by START at a new ENTRY, START ignored while running, and host writes into the running core's program TCM and marks (refused, FW_INFO initiator 16) and into the halted core's (SLVERR for one word). The model follows the issued bundles at every halt, and the program ends at its HALT operation and is compared as a whole
     -
     - passes at the four builds, with six of the twelve halts in the spin and six in the split loop at each
   * - ``reset`` (``reset_clk_domain``, ``reset_tap_domain``)
     - ``rst_n`` while the programs load and while they store to external memory, each followed by an access in the first cycle after release, and ``jtag_trst_n`` in mid-shift while the cores run, followed at once by a full IDCODE shift
     -
     - passes at the four builds. A TAP reset during a debug access is tested by ``jtag_reset_debug_access``

Runs outside the test list cover the other findings. ``make synth-core`` synthesizes and times one core at the default build and covers the timing side of DR-1 and DR-3. The timing side of DR-2 needs the router. ``make perf`` runs the kernel performance table for every single operator fault after engine repair and with the delay-only fallback, with FALLBACK_UNMARKED equal to zero on the kernels (DR-11, DR-20). The stuck-at localization with kyupy on the synthesized unit netlist (DR-12) and the layout flow (DR-22) have not been run.

Cover points
------------

The cover points below make up the test plan's coverage. The bound checkers hold some of them as cover properties, which ``make coverage`` counts, and the others are not written yet.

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

Coverage
--------

``make coverage`` (``dv/coverage.mk``) builds the top-level testbench under Verilator with line coverage and the cover properties of the bound checkers, runs the top-level runs of the builds named in ``COV_CONFIGS`` (the default build unless set, with the run list of ``make test``), merges the coverage files of the runs, and keeps the points in ``rtl/``. Line points are statement blocks and case items, branch points are both arms of every ``if`` and every conditional operator, and a point counts once per module and parameter set, whichever instance reached it. Points listed in ``dv/coverage/exclusions.tsv`` are dropped, each entry with its file, lines, point type and reason, and an entry that matches no point fails the target. The target also fails when a run fails, when a step cannot run, and when line or branch coverage is under 90%. ``build/tb/coverage/files.tsv`` gives the figures per file and the cover properties that no run reached, and ``build/tb/coverage/annotate`` the annotated sources. The exclusion list is empty.

At the minimal build the 42 runs of ``make coverage COV_CONFIGS=minimal`` all pass under Verilator and reach 90.1% of the line points (1,243 of 1,380) and 89.5% of the branch points (1,705 of 1,906) in ``rtl/``, with no exclusion, so the target fails on branches. Most of the missed points are in the global repair sequencing of ``pg_coord_global`` (69 of 128 branch points), which a single core runs only in part, in the firewall and in the debug module. Eleven of the 16 cover properties of the bound checkers are reached. The two of ``pg_debug_checker`` (drain with owed responses, aborted access) and three of ``pg_irq_checker`` are not. The default build compiles and ``isa_alu`` and ``smoke`` pass there, but its full set of coverage runs has not been made, nor those of the maximal and heterogeneous builds.

The Verilator build of the top-level testbench is slow for three reasons. Verilator inlines each task of the testbench top at every call, because a task that reads the module's variables cannot be kept as a function of its own (``-fno-inline-funcs`` stops with IMPURE), so the test processes make up most of the generated C++: 85 MB at the minimal build and 129 MB at the default build without the fault plant, of which 29 MB is the design's clocked logic. Verilator also groups the C++ into as many compile units as build jobs, so a build with two jobs compiles two units of over 40 MB each. An earlier build at Verilator's default ``-Os`` did not finish within 25 minutes. The fault plant's per-bit forces, finally, double the verilation at the default build. The target therefore compiles at ``-O0`` in eight groups with four jobs (``COV_OPT``, ``COV_GROUPS``, ``COV_JOBS``), in a make step after the verilation, because Verilator holds its 3.1 GB of the default build until a build that it starts has ended, and the shared machine once ran out of memory there. Measured in CPU time on the shared 8-core machine at a load of 70 to 90, where wall-clock times were three to five times longer:

.. list-table::
   :header-rows: 1

   * - step
     - CPU time
   * - verilation of the design alone, default build
     - 40 s
   * - verilation of the testbench without the plant's forces, default build
     - 155 s
   * - verilation of the testbench, default build
     - about 300 s, in 3.1 GB of memory
   * - verilation of the testbench, minimal build
     - 92 s
   * - whole build of the minimal testbench (``make coverage-build COV_CONFIGS=minimal``)
     - 445 s (4.7 minutes wall at a load of about 30)
   * - the 42 runs of the minimal build, three at a time
     - 25 minutes (24 minutes wall)
   * - C++ of the default build at ``-O0``, four jobs
     - not recorded. It finished 22 minutes after the verilation, with three of its four compile processes paused for 16 of them
   * - ``isa_alu`` and ``smoke`` (from a random initial state) at the default build
     - 31 s and 92 s, both pass

Formal properties
-----------------

``make formal`` proves the router's properties on ``pg_router`` alone at two, three and four units with SymbiYosys (``dv/formal``, one run per unit count and property group, outside CI). The environment ``pg_router_formal`` drives every input freely under decode's contract:

* every presented operation has at least one capable unit, memory operations sit in the load-store slots and are capable only on load-store units, two stores (or two loads) of a bundle have the same capability because they read the same operands, and no two operations write one accumulator,
* a bundle keeps its fields while it is in ID, and once its interlocks are met its forwarding candidates age by one step per advancing cycle (result path to write-back path, write-back path to the register file) and ``interlock`` stays low,
* ``interlock`` is high in a first issue cycle in which an operation would write a register on its own unit behind that unit's load,
* the fault map and ROUTER.DELAY_ONLY are constant, and reset is applied in the first cycle.

``unit_load_previous`` is fed back from the loads that the router issued in the previous advancing cycle. The proofs use the abc pdr engine, so a pass holds in every reachable state and is not bounded. Only the cover run is bounded, at 12 steps. A failing, undecided or timed-out run is reported by ``make formal`` as such and fails it.

.. list-table::
   :header-rows: 1

   * - run
     - property
     - 2, 3 and 4 units
   * - ``once``
     - outputs are zero without ``advance``. Every unit takes at most one slot and every slot at most one unit in a cycle, only operations issue, none issues twice, and every operation has issued when the bundle leaves
     - proved
   * - ``fault``
     - every issued operation has the static capability on its unit (operator and read-port mux), an operation that is not captured has no faulty path among its candidates, and no register write issues to a unit that issued a load in the previous cycle
     - proved
   * - ``order``
     - a store issues only when every load of its bundle and every store of a lower slot has issued or issues in the same cycle
     - proved
   * - ``exchange``
     - two stores that issue in one cycle are on units in slot order
     - proved
   * - ``accumulator``
     - an accumulator write issues only when every other operation of the bundle that reads that accumulator has issued or issues in the same cycle
     - proved
   * - ``bound``
     - counted from the first advancing cycle with the interlocks met, a bundle leaves ID within ``2*NUM_UNITS + 1`` advancing cycles. This is tighter than the bound of :doc:`repair` (three forwarding waits, then ``2*NUM_UNITS`` cycles after the first issue cycle), because the environment lets every candidate reach the register file within two waits
     - proved
   * - ``empty``
     - with no faulty path and every operation capable on its own unit, the bundle issues on its own units in its first counted cycle
     - proved
   * - ``modes``
     - an operation that is not a delayed one moves to another unit only in reroute-and-split mode, and at most one in a cycle
     - proved
   * - ``cover``
     - a later issue cycle, a rerouted operation, a forwarding wait, a delayed store and a bundle of two or more counted cycles are each reached
     - reached

Without the rule that two stores have the same capability, ``exchange`` fails at every size: with the first store capable only on the second load-store unit and the second store on both, the later issue cycle places each on the lowest-numbered capable free unit and exchanges them. Decode cannot present such a bundle, because a store needs both read-port muxes of its unit whatever its slot.

The router takes the operator and mux faults only through ``static_capable``, so ``make formal`` also proves ``pg_capability`` against conditions 1 and 2 of the capability rule, written again in ``pg_capability_formal``: for every executing slot of a legal bundle the capability on each unit and the ``unrepairable`` flag match the rule. The module is combinational, and the proof holds for every input at 2, 3, 4, 6 and 8 units with the full, default and single-shifter single-multiplier mixes (runs ``capability_u2_full`` to ``capability_u8_full``). All nine pass.

Each property is also a concurrent assertion of the bound checker ``pg_router_checker`` (``dv/checkers``), which is bound to every core's router in every top-level simulation. The router tests of ``dv/tests/review_tests.txt`` and ``random1`` and ``random2`` at the default build, ``random1`` at the four builds and ``random2`` at the maximal build ran with it without a failure.

Mutants
-------

The mutant table is ``dv/mutants/mutants.tsv``. Its rows are deliberate test bugs that are only ever applied to a copy of the tree under ``build/mutants``. Each row is a one-line fault of the RTL and gives the unit, whether the line is control or data logic, the file and line, the old and the new text, the one test that must catch it and the outcome of its last run. The test is a single run, a unit testbench run (``unit-lsu-1``) or a top-level run (``test-isa_ctrl-minimal``), and it is the cheapest run found to kill the row, so unit testbenches and the minimal build come first. A row checked by an equivalence proof names ``proof`` instead.

``dv/mutants/units.tsv`` gives each unit its files and its catching tests, cheapest first. Every RTL file belongs to exactly one unit, except the simulation models of the ASAP7 macros, which stand in for the PDK's cells. ``mutants.py draw N`` draws N lines with ``shuf`` and a fixed random source, half of them in control logic, and picks each line's fault from a fixed list of operators. It only adds rows and never reuses an id. ``--units`` limits the draw to named units, ``--files`` to named files, and ``--since REV`` with ``--files`` to the lines of those files that changed since REV, which is how the rows of newly landed logic are drawn. A new row gets its unit's first catching test. ``mutants.py pick ID`` (``make mutants-pick ROWS=...``) then applies the row once and runs the unit's catching tests (or those given with ``--tests``) in order until one kills it, and keeps that test in the row. The table is committed after every draw and before any of the new rows is run.

A row is killed when its test fails for any reason but a build error (the simulator's error pattern in the run's log) or the wall-clock limit of 900 s. The cycle watchdog of a testbench is a kill. A run whose log passes 1 GiB, which a fault that fires an assertion in every cycle can cause, is stopped without a verdict. A kill counts only where the catching test passes on the tree without a mutant, so ``make mutants`` and ``make mutants-ci`` run every catching test there as well.

``make mutants-ci`` runs every row of the units that ``units.tsv`` marks for CI, which is every unit. Each row is a make target of its own, so the rows share make's job slots with the other runs of ``make ci``, and a last step writes the outcomes into the table and fails when a row is left open. A row that is listed as ``mutant-ID`` in ``dv/known_failures.txt`` is reported and does not fail the step. At most two rows may be waived, and the step refuses a table with more. ``make mutants`` runs every row with ``MUTANT_JOBS`` rows at once (two by default).

Rows listed in ``dv/mutants/proofs.tsv`` are checked by a sequential equivalence proof instead of a test. The proof reads the original and the mutated tree at the given top, parameters and defines, removes the instances of the named modules (exact module names) so that their ports become free inputs and compared outputs, and builds a miter of the two copies with shared inputs. rst_n is held low in the first cycle, and every register without a reset starts at zero. SymbiYosys checks the first cycle and writes the model, ABC merges the registers that provably hold the same value in both copies (signal correspondence), and PDR then proves that the outputs never differ, or SAT where no register is left. A proof is done at a reduced size, and the note names the top, the modules cut out and the parameters. A top with a second clock or with both clock edges is proved with every clock a free input. Each verdict is recorded with a key, a hash over the mutated line and its text, the proof's settings, the RTL sources below the top without the modules cut out, the macro definitions that they use, the code that builds and runs the proof, and the prover's version. ``make mutants-ci`` takes a recorded verdict over only while its key matches, and runs the proof again otherwise. ``make mutants-proofs`` runs every proof again.

Outcomes by unit after the last run of ``make mutants-ci``, in which every recorded proof was taken over under its key:

.. list-table::
   :header-rows: 1

   * - unit
     - rows
     - killed
     - proved equivalent
     - waived
     - open
   * - frontend
     - 4
     - 3
     - 1
     - 0
     - 0
   * - exec
     - 7
     - 5
     - 1
     - 1
     - 0
   * - lsu
     - 7
     - 7
     - 0
     - 0
     - 0
   * - interconnect
     - 4
     - 4
     - 0
     - 0
     - 0
   * - boot
     - 16
     - 12
     - 3
     - 1
     - 0
   * - router
     - 4
     - 3
     - 1
     - 0
     - 0
   * - selftest
     - 1
     - 0
     - 1
     - 0
     - 0
   * - engine
     - 3
     - 3
     - 0
     - 0
     - 0
   * - repair
     - 1
     - 1
     - 0
     - 0
     - 0
   * - interrupts
     - 3
     - 3
     - 0
     - 0
     - 0
   * - debug
     - 1
     - 1
     - 0
     - 0
     - 0
   * - boundary
     - 4
     - 4
     - 0
     - 0
     - 0
   * - TAP
     - 2
     - 1
     - 1
     - 0
     - 0
   * - synchronizers
     - 1
     - 1
     - 0
     - 0
     - 0
   * - FIFO
     - 2
     - 2
     - 0
     - 0
     - 0
   * - RAM wrapper
     - 2
     - 0
     - 1
     - 0
     - 1
   * - core registers
     - 2
     - 2
     - 0
     - 0
     - 0
   * - engine known-answer table
     - 2
     - 2
     - 0
     - 0
     - 0
   * - top levels
     - 2
     - 0
     - 2
     - 0
     - 0
   * - all
     - 68
     - 54
     - 11
     - 2
     - 1

M01 and M55 are waived, each with its reason in the table. M76 is open and listed in ``dv/known_failures.txt``: it lies in the RAM wrapper's macro branch (``PG_ASAP7_MACROS``), which only synthesis reads, and both the top-level and the load-store unit testbench reach the data TCM array by a backdoor path that the macro branch does not have, so no testbench simulates it. The proofs of M25, M72, M82 and M83 show logic that no observation depends on: the reset of ``ex1_pred_write_reg`` in ``pg_scoreboard.v``, the reset value of the halted flags in the synchronizer of ``pg_debug_tck.v``, the reset of ``access_done_reg`` in ``pg_core.v`` and the first assignment of ``default_ops`` in ``pg_cluster.v``, which the loop overwrites. Those lines lie outside the self-test and the front end and are still in the RTL. The proof of M61 showed that the producer mask of the self-test's path-session forward selects could be widened without any observable change, because in a path session only the producer writes on the selected path, so the mask was removed and M61 left the table with its line. The self-test unit runs, ``selftest_operator``, ``dr19_defect_record``, ``selftest_clean`` and ``selftest_mux_path`` pass without it. An equivalence proof of the removal itself, on the same core as M61, did not finish within 3,300 s of PDR.

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - target
     - measured by
     - result
   * - kernels (DCT, FIR, FFT butterfly) at most 15% more cycles than fault-free after engine repair, any single faulty operator with a working twin, delay-only reported beside
     - ``make perf`` (table in ``build/perf/kernels.txt``)
     - met for FIR with 32 taps (worst +10.5%) and DCT (worst +8.6%). Missed for FIR with 16 taps (+20.2% for each MAC fault) and for FFT (+20.8% for the shifters of units 0 and 2). FALLBACK_UNMARKED is zero in every case, and an empty fault map adds no cycle (README table)
   * - a 1024-bundle image rebound in under 16,000 cycles at the default build
     - ``make unit-engine6-1``, and ``make unit-engine8-1`` at 8 units
     - 6,671 cycles at 6 units and 6,604 at 8 units, with one multiplier fault and a bus latency of 5 cycles
   * - zero added cycles with an empty fault map
     - ``router_empty_map`` in ``make test``, the router counters read at the end of every run, and the assertions of ``pg_fault_checker``
     - met at the four builds: REROUTES and FALLBACK_CYCLES stay zero, and CYCLES is BUNDLES, interlocks and holds plus the same constant on every core, with and without an empty map written
   * - 98% of collapsed stuck-at faults in the unit operators localized to operator and unit
     - ``make diagnosis``
     - missed: 12,877 of 14,070 collapsed faults (91.5%) in the synthesized ALU, shifter and MAC, where tied cell inputs and gates without an output leave at most 92.8% reachable
   * - full boot repair of four cores with one fault each within 200,000 cycles of reset release
     - ``make boot-repair-cycles`` (``boot_one_fault_each`` at default and maximal)
     - met: 32,333 cycles at default (four cores, one operator fault each, 929-bundle images) and 40,800 at maximal (eight cores)
   * - 90% line and branch coverage
     - ``make coverage`` (``COV_CONFIGS=minimal``)
     - missed at the minimal build: lines 90.1% (1,243 of 1,380), branches 89.5% (1,705 of 1,906), no exclusion. The other builds have not been measured
