Verification
============

The cluster is verified against an instruction-level reference model of the whole cluster, written in SystemVerilog from this specification without reference to the RTL. Where model and RTL disagree, this specification decides which one is fixed. The SECDED code, the load-store unit, the execution unit, the crossbar with the AXI4 manager, the transfer controller and the coordinator have unit testbenches of their own. The rebinding engine has its own testbench as well, and the router's properties are proved formally at two to four units. Expected values always come from the model or from an independent implementation, never from the design.

Reference model
---------------

The model executes each core bundle by bundle with the semantics of :doc:`isa`: registers, predicates, accumulators, loops, delay slots, exceptions and HALT. It holds the data TCMs, the program TCMs and external memory, decodes the cluster address map, applies the access rights of :doc:`interface`, and records the AXI writes of each initiator. Memory accesses of different initiators are atomic transactions in the order the testbench observes them at their targets. The model has no faults and no pipeline timing. Interrupts are taken at the bundle boundaries where the hardware takes them (observed through ``irq_take`` and the count of issued bundles), and the model checks that each boundary is eligible.

For boot the model computes the coordinator's decisions from the task table, the operator mixes and the fault maps the cores report: healthy classes, guard and class checks, election, foreign repair, task placement (spare or swap partner) and unassigned tasks. A test can tell the model that the barrier stops a core while that core loads its own task. The model then plans the core as self-repair failed and as neither master nor host, expects STATUS.ABORTED alone in its XFER_k block, and names the task whose images in that core are partly written, so the test leaves them out of the comparison. The SECDED encoder of :doc:`memory` and the self-test pattern generator and MISR of :doc:`repair` are part of the model, and the expected-signature table is generated from it.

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
     - passes at 2 to 8 units, see ``unit-engine2-1`` to ``unit-engine8-1`` below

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
* A JTAG probe (``dv/tb/pg_jtag_probe.sv``). In the ``jtag_openocd`` run the probe's pins follow OpenOCD instead, through a remote_bitbang server written in C and called over DPI-C (``dv/tb/pg_remote_bitbang.c``). The server listens on 127.0.0.1 at the port of ``+JTAG_PORT`` (0, the default, takes any free port) and never waits for OpenOCD. Each write or reset command is held for half a TCK period of 10 ns, and while no command waits the simulation advances in steps of the same length, so the ``clk`` domain keeps running between commands. A read command answers ``jtag_tdo`` as it stands before the rising edge. The system reset of the protocol has no pin in the testbench and is only reported. The server is compiled only into the builds that can run ``jtag_openocd`` (``dv/tb/tb_remote.f``), because the simulator keeps no compiled model of a build with C sources.
* A fault plant (``dv/tb/pg_fault_plant.sv``, instance ``u_plant`` of the testbench top) that forces stuck bits onto the fault-plant nets of :doc:`fault_model`. A test names the core, the element and a mask and value of the stuck bits. Each bit is forced on its own, so the other bits of the net pass their driven value, and a MAC fault goes onto the product, the accumulate result or both. The plant covers every core and unit of the build through generate blocks and uses no switch of the design. A build that defines ``PG_PLANT_OPERATORS_ONLY`` keeps the operator forces alone and stops a run that plants a mux or path fault. Only the coverage builds of the heterogeneous, default and maximal builds define it (Coverage below). The fault tests write the same elements into the core's fault map through the host, between reset and a boot that the host starts with REPAIR_CFG cleared, so the map survives the boot and only the router repairs.
* Bound checkers with concurrent assertions on the front end, the execution units, the load-store unit, the crossbar, the AXI4 manager, the host port, the transfer controllers, the interrupt controller and the FIFOs (``dv/checkers``). ``pg_irq_checker`` and ``pg_selftest_start_checker``, which fails when a core's self-test starts while the core is not halted, are bound in every top-level run, and so are ``pg_debug_checker``, ``pg_debug_tck_checker``, ``pg_boundary_checker``, ``pg_xfer_checker`` and ``pg_coord_checker``. The last holds the boundary rules of every core: no interrupt between the issue cycles of a split bundle, in a delay slot, with the mask set or while the core is not running, the mask set from a take until a RETI takes effect and clear after reset, one outcome per boundary, and exactly one bundle per step. These check the debug handshake on both clocks, the debug initiator's one-beat requests, the count of owed responses, that a response or register answer completes only the command that asked for it, and that register accesses, RESUME and STEP reach only a halted core.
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

The directed cases are a rotation with no NOP slot (unit 0's shifter faulty and every slot full), a rotation that has to avoid a faulty result path into unit 0 (4 units and more), the two stores of DR-6, a store exchanged with a load, bundles with every multiplier faulty, the third bundle of a loop body under a faulty write-back path from a load-store unit, shifts after a bundle with two loads in the alternating mix with the shifter of unit 1 faulty, so that the only free shifter is on a load-store unit (5 units and more), a bus error answer, a reset in mid-run followed by a new run, and the known-answer check. The directed rotations and the store exchange must match the search order of :doc:`repair` exactly. A 1024-bundle image with one multiplier fault, a bus latency of 5 cycles and no backpressure must take under 16,000 cycles at 6 and 8 units, and is reported at the other unit counts. Each run also checks ``done``, ``busy``, one ``progress`` pulse per bundle, one mark write per bundle in bundle order, ``marked`` and ``cycles``, and the first random run pulses ``start`` again while the engine is busy. The testbench runs in the simulator only. Its Verilator build did not finish within 15 minutes and was stopped. The seven runs are part of ``make unit``, and ``make unit-engine`` runs them alone and prints the times and mark rates. A failing unit run listed as ``unit-RUN`` in ``dv/known_failures.txt`` is reported and does not fail ``make unit``.

With the engine as built, seed 1, every bundle that needed repair under a single fault and was marked has no legal permutation by the exhaustive search, and under several faults the engine marks no bundle for which the search finds one. On revision 28b653d the 1024-bundle image takes 6,672 cycles at 6 units (``make unit-engine6-1``) and 6,608 cycles at 8 units (``make unit-engine8-1``) with the default mix of a multiply-accumulate on every unit, against the limit of 16,000.

Transfer controller and coordinator testbenches
-----------------------------------------------

``dv/unit/xfer`` runs ``pg_xfer`` alone against a bus model that holds ready low on a random share of the cycles and answers in order after 0 to 12 cycles (up to 40 or 60 in the slow cases). The expected memory is the model's own copy of the source beats, and a destination beat that is neither its old value nor the right copy fails the run. Besides a whole move, the runs abort a move as soon as a write burst has sent its first beat and not its last, with ready on 60% and on 15% of the cycles, abort with reads owed to slow answers, abort 0 to 11 cycles after the start with the target always ready, abort a chain whose descriptor read is owed, and abort an idle controller. The model counts new requests and beats with set strobes that leave after the abort, apart from a beat that was already waiting for ready, and checks the bound of 34 cycles from the last response, STATUS, ERR_ADDR after an earlier error, and a correct move after each abort. Runs ``xfer-1`` and ``xfer-2`` differ in their seed.

``dv/unit/coord`` runs ``pg_coord`` with behavioural cores, self-test units, engines and transfer controllers. Its abort cases are a program load that never ends until the barrier stops its core, and a master whose program load stalls in the global phase until the watchdog revokes it. The stand-in controller takes 40 and 25 cycles to drain an abort. Each case checks that only that controller is aborted, that the election and the first load of the global phase come after the abort is complete, and the final placement.

The bound checker ``pg_xfer_checker`` asserts that after an abort no new request leaves, that every write beat after it has clear strobes, apart from a beat already waiting for ready, that the abort is answered within 34 cycles once nothing is owed, that an aborted run raises no done or error event, and that STATUS.ABORTED is set only by an abort and never with BUSY, DONE or ERROR. ``pg_coord_checker`` asserts that aborts come only during boot, that the global phase and every election start with no abort unanswered, and that no transfer is requested from a controller whose abort is owed.

Configurations
--------------

CI runs the top-level suite at four builds across the tested range. In the simulator every top-level test runs once with all bound checkers: every run of the default build, each run that the default build does not have at the first of the minimal, heterogeneous and maximal builds that lists it, and ``smoke``, ``random1`` and ``fault_random1`` at the heterogeneous and maximal builds. The first run of a build compiles the simulation model into ``build/tb/models`` (``DV_MODELS``), and the later runs with the same sources and options load it. ``jtag_openocd``, whose build holds C sources, and every run at the maximal build compile their own. The coverage target runs shares of the suite at the minimal and heterogeneous builds under Verilator (Coverage below). ``make test-full`` runs every run at every build.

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
     - ``36'o3757_3353_3757``: cores 0 and 2 with shifters on units 0, 2 and 3, core 1 with a single multiplier on unit 1

The macro build is the minimal build with ``PG_ASAP7_MACROS`` defined, so that the RAM wrapper's macro branch and the simulation models of the ASAP7 macros run in simulation (:doc:`memory`, RAM macros). The data TCM backdoor of the top-level and load-store unit testbenches follows the define into the arrays of the macro models through the same wrapper hierarchy, so every test runs at the macro build unchanged. In CI it runs ``smoke``, ``isa_mem``, ``bank``, ``ecc`` and ``ptcm_span`` (``make test-RUN-macro``), and the load-store unit testbench runs on the macro models as ``unit-lsu_macro-1``. ``make lint`` lints the macro build as well, and ``make elab`` reads only the four builds without the define. The other runs of the minimal build are not in CI at the macro build. All 59 of them passed there once, before revision 879d039, in 444 s of wall time with ``make -j2`` on a shared machine.

Faults of the wrapper made by hand, each applied to a copy of the tree, were run against ``unit-lsu_macro-1`` and against ``smoke``, ``isa_mem``, ``bank`` and ``ecc`` at the macro build. A data TCM read select held at zero and a data TCM macro address without its top bit were caught by all five, and a swapped program TCM chip enable by the four top-level runs. A program TCM read select held at zero survived all five, because their programs stay below bundle 256. Of 58 runs of the minimal build at the macro build (all but ``jtag_openocd``) only ``isa_alu``, ``isa_shift``, ``isa_illegal``, ``reset`` and ``core_debug`` caught it. ``ptcm_span`` was added for this reason, and it catches that fault and a select that drops bundle bit 9.

In the last measurements, before revision 879d039, on eight cores under a load of 45 to 60, the six added runs took 37 s of wall time together, with ``make -j2`` on their result files (31 s of CPU time). Run alone, ``make unit-lsu_macro-1`` took 0.8 s, and ``make test-RUN-macro`` took 7.7 s for ``smoke``, 4.6 s for ``isa_mem``, 6.0 s for ``bank``, 4.3 s for ``ecc`` and 10.8 s for ``ptcm_span``, each with its own compile of the testbench. The same runs without the macros (``make unit-lsu-1``, ``make test-RUN-minimal``) took 0.8 s, 8.9 s, 6.3 s, 4.1 s and 5.3 s.

Tests
-----

A top-level run is started as ``make test-RUN-CONFIG``, with CONFIG one of default, minimal, maximal and hetero (or macro for the runs of the macro build), and a unit run as ``make unit-NAME-SEED``. The 30 unit runs are secded-1, lsu-1 to lsu-3, lsu_macro-1 (the load-store unit on the macro models), exec-1, exec-2, capture-1 (the capture network of a split bundle), selftest-1, selftest2-1 and selftest8-1 (the self-test unit at six, two and eight units), selftestmix-1 (four units, unit 3 with a shifter and a multiplier but no ALU), xbar-1, xbar-2 and xbar8-1 (the crossbar at eight cores), coord-1, coord1-1 and coord8-1 (the coordinator at four, one and eight cores), irq-1, irq1-1 and irq8-1 (the interrupt controller at four, one and eight cores), xfer-1 and xfer-2, and engine2-1 to engine8-1. ``make test`` runs every top-level run at the four builds and every unit run. Directed tests run on seed 1, and the random programs on seeds 1 to 3 as runs ``random1`` to ``random3``. The design-review cases run at the four builds as well (``dv/tests/review_tests.txt``). A failing run that ``dv/known_failures.txt`` lists with its reason is reported and does not fail ``make test``.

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
   * - ``unit-lsu_macro-1``, and ``smoke``, ``isa_mem``, ``bank``, ``ecc`` and ``ptcm_span`` at the macro build
     - the RAM wrapper's macro branch and the macro models: address split, chip enable and read select of each macro, write data and widths. ``ptcm_span`` fills all 1,024 bundles of the program TCM with a program in which every bundle after the register clearing adds a value of its own, so that fetch runs through the four program TCM macros, and compares with the model
     -
     - passes at the macro build, unit run passes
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
     - {store, load} with the load's operand-A mux faulty, {load, store} with the load's mux faulty, two stores to one word with the lower store's data mux faulty, and two stores to one word with a faulty result path into the lower store, each in both modes. FALLBACK_CYCLES and CYCLES equal the figures of the router rules and the cycle-count rule of :doc:`pipeline`, computed in the test from the program
     - DR-5, DR-6
     - passes at the four builds
   * - ``router_split_mfsr``
     - two MFSR of CYCLE in one bundle, the one in slot 0 delayed by a faulty ALU on unit 0 with every slot busy, in both modes: both return the count before the bundle's first issue cycle as the cycle-count rule gives it, and CYCLES matches the rule
     -
     - passes at the four builds
   * - ``router_multi_cycle_split``
     - three MACs with the MACs of units 1 and 2 faulty (four MACs, three faulty, at 8 units), and the same bundle with one healthy MAC unit left, which takes three or four issue cycles; the last delayed MAC reads a register its own bundle rewrites
     - DR-7
     - passes at default, maximal and hetero
   * - ``dr7_fourth_issue``
     - four MACs with only the first MAC unit healthy, so four issue cycles at six units, beside a load and an add of the same bundle whose registers the delayed MACs read. The load's result reaches the forwarding paths in the fourth issue cycle. Results against the model, FALLBACK_CYCLES 3 and CYCLES by the cycle-count rule, in both modes
     - DR-7
     - passes at default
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
   * - ``kr3_split_hold``
     - two loads of one bank one to four bundles ahead of a bundle that splits with every unit busy, in both modes: the sweep must hold the pipeline inside the split, the delayed add reads an in-flight result and a register its own bundle rewrites, and results, FALLBACK_CYCLES, CYCLES and HOLD_BANK follow the model, the router rules and the cycle-count rule
     - KR-3
     - passes at default
   * - ``router_predicated_producers``
     - predicated producers of one register with a faulty write-back path to the older, unpredicated candidate, with and without an idle unit
     - R2-2
     - passes at default, maximal and hetero
   * - ``router_unit0_control``
     - reroute onto unit 0 under BR and LOOP, and a split instead under CALL and LOOPR
     - DR-16
     - passes at the four builds
   * - ``router_empty_map``
     - straight-line random programs with word accesses to the data TCM, booted with REPAIR_CFG cleared, with no map written and with an empty map written in either mode: CYCLES, BUNDLES, INTERLOCK and HOLD_BANK of every core equal the figures of the cycle-count rule of :doc:`pipeline`, computed in the test from each program, and the router counters stay zero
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
   * - ``dr6_engine_store_pair``
     - a rebinding boot in which the store data of one load-store unit comes over a faulty result path and the other unit stores to the same word in the same bundle (lower store on core 0, upper on core 1): memory as the model's, and the router's one wait counted on a marked bundle (FALLBACK_UNMARKED zero)
     - DR-6
     - passes at default
   * - ``kr7_readout``
     - the read-out bundle of accumulator 0 (MACZ on unit 0, accumulates on units 1 to 3, ACCRD on the lower load-store unit, NOP on the upper) under one MAC fault per core: units 0 to 3 and both load-store units after a load on the upper load-store unit in the bundle before, and unit 1 and the lower load-store unit with no load. Four boots, the router alone in reroute-and-split and in delay-only mode, and engine repair (REPAIR_CFG.REBIND) with the router in either mode. REROUTES, FALLBACK_CYCLES, FALLBACK_UNMARKED and ENGINE_MARKED from the router rules, CYCLES by the cycle-count rule, and after engine repair the bundle and its mark read back through the host window against the move that the search order gives (the ACCRD to unit 0 and the MACZ to the upper load-store unit after the load). Results against the model
     - KR-7
     - passes at default and maximal
   * - ``kr7_accrd_load``
     - an ACCRD on the upper load-store unit and a load on that unit in the next bundle, with no fault (core 0), with the ACCRD moved there from the lower unit by its faulty MAC (core 1), with the load moved there by a faulty operand-A mux of the lower unit (core 2), and with the accumulate of unit 0 moved to the lower unit beside them (core 3), in the four settings of ``kr7_readout`` and with the same checks
     - KR-7
     - passes at default and maximal
   * - ``kr6_full_bundle``
     - two full bundles of four MACs and two memory operations, the first with a store and a load of one word, the second with two stores to one word, under the MAC fault of unit *k* on core *k* (units 0 to 3), in the four settings of ``kr7_readout``. The engine marks both bundles and leaves them unchanged, the router issues each in two cycles, the load returns the old word and the upper store is the last, and counters, CYCLES, registers, accumulators and memory are checked as in ``kr7_readout``
     - KR-6
     - passes at default. Needs six units, where these operations fill a bundle
   * - ``selftest_operator``, ``selftest_mux_path``, ``selftest_clean`` (``selftest_diagnosis``)
     - a stuck bit on every operator of every unit, and on a sample of read-port muxes and forwarding paths, one per core and boot, with the top-off patterns applied: diagnosis sets exactly the bits of :doc:`repair` (a faulty operator only its own bit, as the forwarding sessions from its unit then pass their values through its shifter or are skipped; a faulty mux the operators of its unit and the paths into its operand from the other units), the defect record matches the map, SELFTEST_CYCLES and DIAG_DONE, and the tasks run as in the fault-free model. A fault-free boot gives an empty map and a valid record
     -
     - the three pass at the four builds
   * - ``selftest_topoff`` (``make selftest-topoff-boot``, outside CI)
     - a boot at the default build in which core 0's unit 0 shifter is the synthesized netlist with one net held, the first net by name whose stuck-at fault the shifter session finds with its top-off patterns and not without them (``dv/diagnosis/topoff_fault.py``): diagnosis marks exactly that shifter, and the tasks run as the model plans
     -
     - passes
   * - ``boot_one_fault_each``
     - every core with one operator fault that has a twin, random images of 900 bundles after the register set-up (929 bundles in all at the default build), boot by the strap with the reset values of REPAIR_CFG: BOOT_CYCLES at most 200,000, diagnosis and defect record, results as the fault-free model's. ``make boot-repair-cycles`` prints the default and the eight-core figure
     -
     - passes at default (BOOT_CYCLES 31,959 on revisions 28b653d and 25ee389) and maximal (40,247 on revision 28b653d)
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
   * - ``kernel_target_fir16``, ``kernel_target_fir32``, ``kernel_target_fft``, ``kernel_target_dct``
     - each kernel in one boot after engine repair, cores 0 to 2 with the MAC, ALU and shifter fault of ``dv/tests/kernel_target_runs.txt`` and core 3 fault-free: at most 15% over the fault-free count of the schedule, core 3 exactly at that count, FALLBACK_UNMARKED zero and results as the fault-free model's (Kernel target below)
     - DR-11
     - pass at default
   * - ``kernel_perf`` (``kernel_fir_mac_fault``)
     - run by ``make perf``: each kernel with every single operator fault that has a twin, after engine repair and with the delay-only router, results as the fault-free model's, at most 15% added cycles and FALLBACK_UNMARKED zero after engine repair. ENGINE_MARKED of each case must equal the count of bundles that the testbench's own walk of the engine rules leaves unfixed, and those bundles are listed with their phase, operations and faults in ``build/perf/split_bundles.txt``
     - DR-11, DR-20, R2-4
     - outside ``make test``. Met for every kernel on revision 956e0ca: no fault adds a cycle to either FIR or the FFT, and the DCT's worst is +8.2% (MAC of units 0 to 3, two split bundles in each 22-bundle body). FALLBACK_UNMARKED is zero in every case, and an empty fault map adds no cycle (README table)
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
   * - ``r2_6_failed_master``
     - core 0 loses every multiplier while its task needs one, and every other guard declines: core 0 is elected although its self-repair failed, repairs the declined cores and swaps its task, with diagnosis, COORD, REMAP, TASK_STATE, DEFECT and results as the model plans them
     - R2-6
     - passes at default
   * - ``boot_axi_errors``
     - under AXI backpressure and latency: a program image and a data image that fail once in the local phase load on spare cores, and a data image that always fails costs every master its role and leaves its task unassigned
     -
     - passes at minimal, hetero and maximal. Default runs in ``make test``
   * - ``boot_reset_repair``
     - main reset in the middle of self-test and again during the loads, each followed by a host read in the first cycle after release, then a complete boot repair checked as above
     -
     - passes at default
   * - ``axi_err``
     - error responses on a program load, a data load and the task table read, and an error that answers once, with the transfer STATUS and ERR_ADDR, TASK_STATE and the boot status
     -
     - passes at minimal, hetero and maximal. Default runs in ``make test``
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
     - not written as a test of its own. A chain runs in ``host`` and transfer errors in ``axi_err``, both passing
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
   * - ``reset_domains`` (``reset_clk_domain``, ``reset_tap_domain``)
     - each reset alone while the cores store to external memory and the host reads and writes registers: a Test-Logic-Reset through ``jtag_tms`` while a debug MEM_READ waits 3,000 cycles for its data (nothing aborted, the next DEBUG scan captures the read's word), ``jtag_trst_n`` once a debug MEM_WRITE has reached external memory and waits 3,000 cycles for its response (the word lands, captures BUSY until the response is dropped, then OK with OP 0, and an IDCODE shift from the first TCK cycle after the reset), with every host access beside them answered and the cores' results equal to the model's. Then ``rst_n`` while a host window write waits for its response and an IDCODE shift runs: both ready signals low at the first edge after release, a host read and write made during the reset taken at the second edge, the shift's IDCODE intact, and a following boot compared with the model
     -
     - passes at the four builds
   * - ``xfer_abort_barrier``
     - core 0's last program burst waits 40,000 cycles for its read data at 25% ready on every AXI channel, past a BARRIER_LIMIT of 20,000. The read is accepted before the barrier and answered before the global phase starts, core 0's program TCM keeps what a boot before had left in that burst's bundles (read at the start of the global phase and after release), XFER_0 STATUS shows ABORTED alone with ERR_ADDR kept, no other controller is aborted, task 0 runs on the spare and every result equals the model's. A second round asserts ``rst_n`` 2,000 cycles after the barrier while the read is owed, reads XFER_0 STATUS in the first cycle after release, and boots again
     - transfer abort
     - passes at default
   * - ``xfer_abort_master``
     - task 1's local load gets SLVERR (XFER_1 shows ERROR, SLVERR and the failing address), master core 0 loads task 1 into the spare, and its read of the second data burst waits 20,000 cycles with WATCHDOG_LIMIT at 3,000. Core 2's first read as the new master comes after the owed read was answered, the spare's data TCM holds nothing of the dropped burst before the new master reloads it, XFER_0 shows ABORTED, and the results equal the model's. A second round asserts ``rst_n`` while the revoked master's read is owed
     - transfer abort, DR-9
     - passes at default
   * - ``xfer_abort_burst``
     - with every ready high and a fixed latency, a first boot measures when core 0 has read the eleventh 16-beat burst of its 8 KB data image, and eight boots place the barrier 0 to 28 cycles after it, so that it falls into write bursts into the data TCM. Each time the data TCM holds whole beats of the image followed by zero, nothing changes there after the global phase starts, and XFER_0 shows ABORTED. With whole 16-beat bursts from the image's aligned start, a count of beats that is not a multiple of 16 shows a burst cut after its first beat, and at least one point must give one. A last boot asserts ``rst_n`` at that point of the load
     - transfer abort
     - passes at default
   * - ``mfsr_cycle_split``
     - unit 1's ALU planted and marked faulty, two MFSR of CYCLE in one bundle (slots 0 and 1), in a full bundle and with idle units, in both router modes. The MFSR of slot 1, delayed or rerouted, returns the count of the MFSR in slot 0, and an MFSR in the next bundle returns that count plus the bundle's issue cycles (two for a split, one otherwise). REROUTES and FALLBACK_CYCLES from the router rules. The model has no cycle counter, so no count comes from it
     - MFSR of a split bundle
     - passes at the four builds
   * - ``firewall_walk``
     - every register of the map in the interface tables (UNIT_OPS, TASK, REMAP, TASK_STATE, CORE, XFER and REPAIR blocks of every built core, IRQ_ROUTE, IRQ_PENDING and five unused offsets) read and written back from the host with no boot and the cores halted, during a boot and while the cores run, from the debug module with the cores halted and while they run, from core 0's repair port in transfers that the host starts (one 16-byte beat each, with the host's rights), and from core 0's load-store port (every load taken, every store refused). Each outcome, FW_ADDR, FW_INFO, IRQ_STATUS bit 6 and the transfer STATUS against the access-rights table as written into the test. Also transfers from the repair port into core 0's program TCM and another core's data TCM and defect record. A repair port with privilege of its own and the master are not walked, because the testbench cannot drive them outside the boot steps
     - access rights
     - passes at default and minimal
   * - ``cr_abort_write_burst``
     - the host starts a 16 KB chain from external memory to external memory on core 0's transfer controller just before boot, with the write data channel ready in 1% of cycles, so core 0's load waits behind it and the barrier (BARRIER_LIMIT 20,000) stops core 0 inside a write burst. During the drain XFER_0 shows BUSY alone and the host's writes of XFER_0 DESC and CTRL are refused (DECERR, FW_INFO initiator 16, two refusals, FW_ADDR of the CTRL write). Core 0's repair port then writes a prefix of whole strobed beats followed by beats with no strobe to the end of its issued bursts, every burst is answered before ABORTED shows, the target holds the prefix and its old words behind it, XFER_0 shows ABORTED alone with ERR_ADDR zero, neither transfer event nor IRQ_STATUS bit 5 is raised, and the release matches the model. A second round asserts ``rst_n`` during the drain, reads XFER_0 STATUS in the first cycle after release, and boots again against the model
     - CR-3, CR-5
     - passes at default and minimal, the chain cut after 205 and 204 beats. Core 0's GUARD_PASS is not checked (CR-3)
   * - ``cr_abort_last_descriptor``
     - the host's chain moves 256 bytes and then reads its last descriptor, which answers 40,000 cycles late, past the barrier. The read is owed at the barrier, XFER_0 shows BUSY alone and COORD PHASE 2 2,000 cycles later, ABORTED comes only after the read was answered, the last descriptor's move writes nothing, the first move's words are in place, and no transfer event is raised. The guard's read-back waits behind the owed read, so core 0 is expected without GUARD_PASS. A second round asserts ``rst_n`` while the read is owed
     - CR-3, CR-5
     - passes at default and minimal
   * - ``cr_abort_idle``
     - the host's chain moves 256 bytes and ends with DONE early in boot, and core 0's self-test is held until the barrier (BARRIER_LIMIT 40,000) stops it, so the abort meets an idle controller. XFER_0 STATUS keeps DONE alone, the chain's done event is pending and its error event is not, and the release, the chain's AXI writes and every result match the model
     - transfer abort
     - passes at default and minimal
   * - ``cr_host_chain_rights``
     - the host's chain on core 0 copies 4 KB under 25% write readiness and then reads a last descriptor that answers 30,000 cycles late, whose 16-byte move targets core 0's FMAP words, while boot runs self-test and guard on core 0. The self-test ends while the descriptor read is owed. The chain's FMAP write is refused with the host's rights (one refusal, initiator 8, FW_ADDR at FMAP_OP), its error event is raised, the fault map and defect record are the self-test's, and the release, the first move's AXI writes and every result match the model
     - CR-2, CR-4
     - passes at default and minimal
   * - ``cr_watchdog_read_wait``
     - the setup of ``xfer_abort_master`` with WATCHDOG_LIMIT 3,000, checking that COORD.PHASE is back at 2 (the master has lost its role) within WATCHDOG_LIMIT plus 2,000 cycles of the master's slow read being accepted and before its data returns 20,000 cycles later, then the release and every result against the model. It needs four cores, so it runs at default only
     - CR-1
     - passes at default
   * - ``cr_mfsr_double_split``
     - every ALU but that of the last unit, a load-store unit, planted and marked faulty. One bundle holds a load on the last unit and MFSR of CYCLE in slot 0 (and slot 1 where the build has more than two units). The load issues first, the multi-cycle rule blocks every delayed MFSR in the second cycle, and each later cycle issues one MFSR, so FALLBACK_CYCLES is 2 at two units and 3 at six. Each MFSR returns the count before the bundle's first issue cycle and CYCLES equals the cycle-count rule, in both router modes
     - MFSR of a split bundle
     - passes at default and minimal
   * - ``firewall_host_chain``
     - the boot of ``boot_master_stall`` with core 0's engine left stalled in its foreign repair of the last core after it lost the role. Once every task has ended and the last core is halted, the host starts an eight-descriptor chain on XFER_0 into core 0's data TCM under 50% ready and 20 to 60 cycles of latency, and the engine is let go, so its writes into the last core's program TCM share core 0's repair port with the chain. The rights table gives that engine no right there, so the write must be refused while the chain is BUSY, with FW_INFO naming initiator 8, FW_ADDR in the last core's program TCM window and IRQ_STATUS bit 6. The chain then ends with DONE alone and its data in core 0's data TCM, and the last core's first eight bundles are unchanged
     - access rights
     - passes at default, hetero and maximal
   * - ``debug_halt_step``, ``jtag_reset_debug_access``, ``debug_rst_n``, ``core_debug``, ``debug_bringup``, ``host_halt_start``, ``jtag``, each with ``_fasttck`` and ``_slowtck``
     - the same tests with the probe's TCK period fixed at 10 ns (four ``clk`` periods) and at 100 ns, which the run name selects (``+TCK_PERIOD_NS`` fixes any other period). ``debug_halt_step`` scales the memory latency that keeps its boot running with the TCK period, and the slow runs scale the cycle watchdog by ten
     - TCK rate
     - the 14 runs pass at default

Runs outside the test list cover the other findings. ``make synth-core`` synthesizes and times one core at the default build and covers the timing side of DR-1 and DR-3. The timing side of DR-2 needs the router. ``make perf`` runs the kernel performance table for every single operator fault after engine repair and with the delay-only fallback, with FALLBACK_UNMARKED equal to zero on the kernels (DR-11, DR-20). ``make diagnosis`` measures the stuck-at localization with kyupy on the synthesized unit netlists (DR-12), and ``make pnr`` lays out one core whole and the cluster at the minimal build (DR-22).

Kernel target
~~~~~~~~~~~~~

The kernel target is checked in ``make test`` by one run per kernel at the default build: ``kernel_target_fir16``, ``kernel_target_fir32``, ``kernel_target_fft`` and ``kernel_target_dct``. Each run boots once with REPAIR_CFG.REBIND set and the router in reroute-and-split mode. The host writes the fault maps before boot, and the fault plant holds bit 4 of the faulty operator's result at one (of a MAC, both its product and its accumulate result). Cores 0, 1 and 2 each carry one faulty operator with a healthy twin in the core (a MAC, an ALU and a shifter, in that order), and core 3 runs with an empty map. The faults are listed in ``dv/tests/kernel_target_runs.txt`` as kernel, unit and operator. Each is the worst fault of its operator class in ``make perf`` after engine repair (most cycles, the lowest unit on a tie), and the list is chosen again when a schedule changes.

A run passes when the data TCMs, registers, external memory and AXI writes equal the fault-free model's and the kernel outputs equal the arithmetic computed in the testbench, FALLBACK_UNMARKED is zero on every core, and CYCLES of every faulty core is at most 15% above the fault-free count. CYCLES of core 3 must equal the fault-free count exactly, with INTERLOCK, HOLD_BANK, HOLD_MERGE, REROUTES and FALLBACK_CYCLES at zero.

The fault-free count is computed in the test from the kernel's schedule by the cycle-count rule of :doc:`pipeline`, and is never taken from a run. It is the sum of these terms:

* entry, 2 cycles, because the entry bundle issues in the third counted cycle
* setup, the straight-line bundles before the last loop body (set-up code and prologues, and for the DCT also the row pass's epilogue)
* loops, the body bundles of each loop times its trips, because a loop-back costs no cycle
* drain, the bundles between the last loop body and the HALT
* waits, the interlock waits of the schedule by the latencies of :doc:`isa`
* halt, the HALT bundle's issue cycle and the cycles until the last operation leaves EX3 (four when the bundle before the HALT holds an operation)

Hold cycles are not a term. The kernels have no bank conflict and no sub-word store, and the fault-free core must show no hold. A program with a branch, or a loop body that its set-up does not name, fails the run, because the rule as written covers straight-line code with counted loops only. The figures below come from ``make test-kernel_target_KERNEL-default`` on the kernel schedules of revision d710196.

.. list-table::
   :header-rows: 1

   * - kernel
     - entry, setup, loops, drain, waits, halt
     - fault-free count
     - core 3
     - MAC, ALU and shifter fault (cores 0, 1, 2)
   * - FIR, 16 taps
     - 2, 33, 64 x 3, 49, 0, 5
     - 281
     - 281
     - 281, 281, 281
   * - FIR, 32 taps
     - 2, 73, 32 x 14, 33, 0, 5
     - 561
     - 561
     - 561, 561, 561
   * - FFT butterflies
     - 2, 19, 8 x 13, 19, 0, 5
     - 149
     - 149
     - 149, 149, 149
   * - 2-D DCT
     - 2, 106, 22 x 14 twice, 31, 0, 5
     - 760
     - 760
     - 822 (+8.2%), 760, 760

Cover points
------------

The test plan's cover points are listed below. Those written as cover properties or covergroups sit in bound checkers of their own (``dv/checkers/pg_cover_*.sv``, bound from ``dv/tb/tb.f`` in every top-level build and added to the unit builds of their units by ``make coverage``), and ``make coverage`` fails when one of them, or a cover property of the other checkers, is reached by no run. A cover point that no legal stimulus can reach is listed in ``dv/coverage/exclusions.tsv`` with its reason and reported instead.

.. list-table::
   :header-rows: 1

   * - cover point
     - written as
   * - router outcomes in reroute-and-split mode: reroute, reroute onto unit 0 under a control operation, split, forwarding wait, unrepairable operation
     - ``pg_cover_router`` (``c_reroute``, ``c_reroute_unit0_control``, ``c_split``, ``c_path_wait``, ``c_unrepairable``)
   * - router outcomes in delay-only mode: split, forwarding wait, unrepairable operation. This mode never reroutes (formal property ``modes``), so it has no reroute point
     - ``pg_cover_router`` (``c_split_delay_only``, ``c_path_wait_delay_only``, ``c_unrepairable_delay_only``)
   * - split into three or more issue cycles, hold during a split
     - ``pg_cover_router`` (``c_split_three_cycles``, ``c_hold_in_split``)
   * - engine search ending at a NOP slot, rotation back to the faulty unit (a bundle with no NOP slot on the way), unfixable bundle
     - ``pg_cover_engine`` (``c_path_to_nop``, ``c_rotation_to_start``, ``c_unfixable``)
   * - election, re-election, no candidate, master lost, foreign repair, move to a spare core, swap, task left unassigned
     - ``pg_cover_coord`` (``c_election``, ``c_reelection``, ``c_no_master``, ``c_master_lost``, ``c_foreign_repair``, ``c_spare``, ``c_swap``, ``c_unassigned``)
   * - every firewall rule on a write: defect record refused, taken from its own core and from the host, program TCM refused, taken with the own-program right, the master right and from the host, register write of a load-store port, register burst refused and taken, and every register class (host, boot, halted, fault map, key) both taken and refused
     - ``pg_cover_firewall`` (covergroup ``cg_rule``, and cover properties ``c_host_taken`` to ``c_key_refused``)
   * - every interrupt source taken: the 16 ``irq_in`` lines and the nine cluster events
     - ``pg_cover_irq`` (covergroup ``cg_take``)
   * - interrupt taken, stop in a delay slot, end of a step, mask cleared by RETI
     - ``pg_boundary_checker``
   * - not written yet: every operation, predicate sense and predicate value, every forwarding source for every producer class, predicated candidates, every interlock condition and hold event, bank conflicts of each kind, merge lock hit, external slot forced, ECC outcomes on each read kind, each fault-map bit set by diagnosis, store exchange avoided by the engine, self-repair done, guard declined and self-repair failed, interrupts held off by a split and by delay slots, each AXI response code, each reset in mid-traffic
     -

Coverage
--------

``make coverage`` (``dv/coverage.mk``) builds the top-level testbench under Verilator with line coverage, assertions and the cover points, once for each build of ``COV_CONFIGS`` (``minimal hetero`` unless set), and the unit testbenches of ``COV_UNIT_RUNS``. It runs the top-level runs of ``COV_RUNS_<build>`` and the unit runs, and every run must pass: a top-level run is compared with the reference model as in ``make test``, and a unit run checks against its own reference. The files of ``dv/`` count no line or branch points (``dv/coverage/coverage.vlt``), only their cover points. Verilator's ``verilator_coverage`` merges the coverage files of the passing runs, and ``dv/coverage/rtl_coverage.py`` keeps the points in ``rtl/`` and sums them.

Line points are statement blocks and case items, and branch points are both arms of every ``if`` and every conditional operator. A point counts once per source location, whichever build, parameter set or instance reached it, so logic that only a larger build has (units 6 and 7, cores 4 to 7) counts once and only when that build runs. A cover point counts once over every instance of its checker as well. Points listed in ``dv/coverage/exclusions.tsv`` are dropped, each entry with its file, lines, point type and reason, and an entry that matches no point, or lists as unreachable a cover point that a run reached, fails the target. The target also fails when a run fails, when a step cannot run, when line or branch coverage is under 90%, and when a cover point is not reached. It prints the figures of each build and of the unit runs, the merged figures, the CPU and wall time of each build and the CPU time of the runs of each build. ``build/tb/coverage/files.tsv`` gives the merged figures per file and the cover points not reached, ``build/tb/coverage/runs.tsv`` the time of every run and ``build/tb/coverage/annotate`` the annotated sources.

The C++ of the top-level testbench is large, because Verilator inlines each task of the testbench top at every call (the test dispatch alone is a 12 MB function at the minimal build). The target therefore compiles it at ``-O0`` in eight groups with two jobs (``COV_OPT``, ``COV_GROUPS``, ``COV_JOBS``), in a make step after the verilation, so that the memory that Verilator holds is freed first, and it builds one top-level testbench at a time, in the order of ``COV_CONFIGS``. The unit testbenches are built beside them.

``dv/coverage/exclusions.tsv`` holds 14 entries, which matched 31 points on revision b393582: the constant functions ``default_ops`` of ``pg_cluster`` and ``path_mask`` of ``pg_repair_regs``, which run only at elaboration, the default arms of eleven state cases whose state register takes only listed states, and the default arm of the signature table, whose session number stops at the last session. No cover point is listed as unreachable.

CI runs ``make coverage`` at the minimal and heterogeneous builds with the unit runs. The fault plant sets the cost of the larger builds. It forces every bit of every operator output, read-port mux and forwarding path of every unit with statements of its own (712 bits per unit at the heterogeneous build, 968 at the default build and 1,224 at the maximal build, each with two force statements and a release). Verilator converts these statements within a second and then runs for many minutes at flat memory before it goes on. The wait lies between the force conversion and the end of the DFG passes that follow it, and turning those passes off (``-fno-dfg``) does not shorten it. At the heterogeneous build, verilated with the coverage options one change at a time on the loaded machine before revision 7360192:

.. list-table::
   :header-rows: 1

   * - fault plant in the heterogeneous build
     - CPU time
     - wall time
     - peak memory
   * - every force (25,052 force and release statements)
     - not finished
     - stopped at 25 minutes, after 17 minutes or more at 2.6 GB
     - 3.8 GB when stopped
   * - the same with Verilator's DFG passes off (``-fno-dfg``)
     - not finished
     - stopped after 7 minutes at 2.6 GB
     - 2.6 GB when stopped
   * - operator and mux forces, no path forces
     - 541 s
     - 17 minutes
     - 5.0 GB
   * - operator forces only (``PG_PLANT_OPERATORS_ONLY``)
     - 414 s
     - 14 minutes
     - 4.7 GB
   * - no forces
     - 246 s
     - 6 minutes
     - 4.8 GB

The coverage builds of the heterogeneous, default and maximal builds therefore define ``PG_PLANT_OPERATORS_ONLY`` (``COV_DEFINES_<build>``), and their runs plant operator faults only. The simulator runs keep the whole plant. The minimal build (912 forced bits) keeps it under Verilator as well. ``make coverage COV_CONFIGS="minimal hetero default maximal"`` runs all four builds.

Build times of ``make -j2 coverage`` were measured on revision b393582, on the shared 8-core machine at a load of 20 to 30.

.. list-table::
   :header-rows: 1

   * - build
     - CPU time
     - wall time
     - peak memory
   * - verilation of the minimal top-level testbench
     - 254 s
     - 468 s
     - 3.5 GB
   * - C++ of the minimal build at ``-O0``, two jobs
     - 576 s
     - 640 s
     - 2.1 GB
   * - verilation of the heterogeneous top-level testbench, operator forces only
     - 414 s
     - 864 s
     - 4.7 GB
   * - C++ of the heterogeneous build at ``-O0``, two jobs
     - 757 s
     - 854 s
     - 2.1 GB
   * - unit testbenches: coordinator, crossbar, interrupt controller, engine at 6 units with ``pg_engine_checker``, load-store unit, execution unit, capture network, self-test, transfer controller
     - 50, 156, 54, 180, 52, 24, 56, 67 and 39 s
     - 15 to 363 s each
     - 0.6 GB

The runs of ``make coverage`` on revision b393582, CPU time of each:

.. list-table::
   :header-rows: 1

   * - runs
     - CPU time
   * - minimal: ``jtag`` 8, ``ecc`` 18, ``host`` 22, ``core_debug`` 47, ``smoke`` 48, ``isa_illegal`` 34, ``debug_bringup`` 60, ``isa_ctrl`` 17, ``irq_precise`` 56, ``axi_err`` 61, ``isa_alu`` 20, ``irq_priority`` 68, ``router_reroute`` 56, ``router_unrepairable`` 12, ``router_unit0_control`` 28, ``fault_random1`` 18, ``fault_random2`` 18, ``jtag_reset_debug_access`` 46, ``fault_random4`` 18, ``debug_rst_n`` 63, ``mfsr_cycle_split`` 29, ``firewall`` 164, ``router_split_mfsr`` 28 s
     - 937 s
   * - heterogeneous: ``boot_master_failure`` 80, ``boot_single_multiplier`` 159, ``irq_follows_task`` 86, ``multicore`` 27, ``mfsr_cycle_split`` 89, ``router_reroute`` 232 s
     - 674 s
   * - units: ``coord-1`` 0.4, ``irq-1`` 21, ``xbar-2`` 22, ``xbar-6`` 24, ``engine6-1`` 8, ``lsu-1`` 0.6, ``exec-1`` 1, ``capture-1`` 0.3, ``selftest-1`` 12, ``xfer-1`` 0.2 s
     - 90 s

On revision b393582, ``/usr/bin/time make -j2 coverage`` from a clean coverage folder took 4,342 s of CPU time (72 minutes) and 65 minutes wall, with the coordinator's unit build (50 s) done before it. The heterogeneous build and its runs take 1,845 s of it. Every run passed.

.. list-table::
   :header-rows: 1

   * - points of ``rtl/``
     - lines
     - branches
   * - minimal build, 23 runs
     - 92.4% (1,101 of 1,191)
     - 87.9% (1,448 of 1,648)
   * - heterogeneous build, 6 runs
     - 85.2% (1,015 of 1,191)
     - 82.2% (1,354 of 1,648)
   * - unit runs, 10 runs
     - 90.7% (923 of 1,018)
     - 83.6% (1,147 of 1,372)
   * - merged
     - 97.0% (1,204 of 1,241)
     - 95.8% (1,584 of 1,654)
   * - maximal build
     - not measured
     - not measured

The default build was measured on revision 5ba2c78 with the run list of ``dv/coverage.mk``, by ``make -j2 coverage COV_CONFIGS="default minimal hetero"`` on two shared cores, and its figures come from the summary steps of ``make coverage COV_CONFIGS=default`` and ``make coverage COV_CONFIGS="minimal hetero default"`` on the same results. Its verilation took 564 s of CPU time (1,491 s wall) at a peak of 6.7 GB, and its C++ took 688 s of CPU time (1,319 s wall) at 2.0 GB. Its nine runs passed and took 2,304 s of CPU time, of which ``xfer_abort_barrier`` took 550 s, ``router_reroute`` 449 s, ``xfer_abort_burst`` 437 s and ``firewall`` 395 s.

.. list-table::
   :header-rows: 1

   * - points of ``rtl/``
     - lines
     - branches
   * - default build, 9 runs
     - 87.0% (1,040 of 1,195)
     - 84.9% (1,404 of 1,654)
   * - default build and unit runs
     - 89.8% (1,073 of 1,195)
     - 89.2% (1,476 of 1,654)
   * - minimal, heterogeneous and default builds and unit runs
     - 97.3% (1,209 of 1,243)
     - 96.3% (1,594 of 1,656)

Over the minimal and heterogeneous builds and the unit runs the same results give 97.0% of lines (1,206 of 1,243) and 95.9% of branches (1,588 of 1,656). The default build adds three line points (``pg_fetch`` and ``pg_xfer``) and six branch points (``pg_ptcm`` and ``pg_router``), and the cover points ``c_ptcm_request_waits`` (reached by ``boot_one_fault_each``) and ``c_repair`` (by ``random1``) of ``pg_frontend_checker``. In these results ``c_path_wait`` of ``pg_cover_router`` and ``c_path_wait`` of ``pg_frontend_checker`` were reached by no run of any build and are not listed in ``dv/known_failures.txt``, so ``make coverage`` fails on them.

Of the 114 cover points of revision b393582, 110 are reached. The other four are listed in ``dv/known_failures.txt``, so the target reports them and does not fail:

* ``c_path_wait_delay_only`` of ``pg_cover_router``: ``router_forwarding_fault`` needs four units and plants path faults, which the minimal build (two units) cannot run and the heterogeneous coverage build does not carry,
* ``c_unrepairable_delay_only`` of ``pg_cover_router``: ``router_unrepairable`` runs in reroute-and-split mode only, and no test presents an unrepairable operation in delay-only mode,
* ``c_full`` of ``pg_fifo_checker`` on the crossbar target's route FIFO: ``unit-xbar-6`` reaches it with some random initial states only, which move with every change of the build,
* the transfer error event of ``pg_xfer_checker``: neither ``unit-xfer-1`` nor ``boot_master_failure`` at the heterogeneous build raises it.

``pg_cover_firewall`` first held the register classes in a covergroup with a cross of class and refusal. Its bins counted more samples than the run had writes, so the classes are cover properties now. The other covergroups (``cg_rule`` and ``cg_take``) count plausibly: the takes of ``cg_take`` in ``unit-irq-1`` add up to the takes that ``pg_irq_checker`` counts.

Formal properties
-----------------

``make formal`` runs every proof and cover of ``dv/formal`` with SymbiYosys, one run per unit count or size and property group, and is part of ``make ci``. A run passes only when SymbiYosys reports PASS. A failing, undecided or timed-out run (900 s each, ``FORMAL_TIMEOUT``) fails ``make formal`` unless ``dv/known_failures.txt`` lists it, and a bounded run names its depth in the summary. Each proven property is also a concurrent assertion of a bound checker in ``dv/checkers`` that runs in every top-level simulation.

Router
~~~~~~

The router's properties are proved on ``pg_router`` alone at two, three and four units. The environment ``pg_router_formal`` drives every input freely under decode's contract:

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

The router takes the operator and mux faults only through ``static_capable``, so ``make formal`` also proves ``pg_capability`` against conditions 1 and 2 of the capability rule, written again in ``pg_capability_formal``: for every executing slot of a legal bundle the capability on each unit and the ``unrepairable`` flag match the rule. The module is combinational, and the proof holds for every input at 2, 3, 4, 6 and 8 units with the full, default and single-shifter single-multiplier mixes (runs ``capability_u2_default`` to ``capability_u8_full``). At two units the default mix is the full one, so the second run there takes a single shifter and multiplier on unit 0. All nine pass.

Each property is also a concurrent assertion of the bound checker ``pg_router_checker`` (``dv/checkers``), which is bound to every core's router in every top-level simulation. The router tests of ``dv/tests/review_tests.txt`` and ``random1`` and ``random2`` at the default build, ``random1`` at the four builds and ``random2`` at the maximal build ran with it without a failure.

Engine search
~~~~~~~~~~~~~

``pg_engine_search_formal`` drives the search of the rebinding engine alone at two, three and four units. The capability matrices, the NOP and store flags and the control flag of slot 0 are free inputs that hold from the start of a search until it is done, as ``pg_engine_prep`` holds them, and ``step_enable`` stalls the search freely. The environment assumes what prep guarantees: a move capability implies the stay capability, a NOP is capable everywhere, stores sit in the load-store slots and are capable only on load-store units, and slot 0 under a control operation is not a node of the graph. When the search is done, the placement is checked against the bundle that was searched. At two and three units the runs are proofs. At four units the placement and the step bound are checked by bounded model checking to 12 steps from reset, which covers every search that starts in the first cycles and ends within that depth (a search of up to two rounds), because the PDR proofs at four units did not finish within several minutes:

.. list-table::
   :header-rows: 1

   * - run
     - property
   * - ``engine_u2`` to ``engine_u4``
     - the placement is a permutation of the slots with a control operation left on unit 0, every operation that the search moved is capable where it is (checked in every cycle), two stores keep their slot order, a search that did not fail leaves every operation on a unit that can execute it, and a failed search leaves the identity, so the engine writes the bundle back exactly as it was read
   * - ``engine_u2_bound`` to ``engine_u4_bound``
     - a round of the search takes at most NUM_UNITS expansion steps, and the number of rounds plus the number of faulted units never exceeds NUM_UNITS. A search therefore ends within ``(NUM_UNITS + 1) * (NUM_UNITS + 2)`` enabled cycles
   * - ``engine_u2_cover`` to ``engine_u4_cover``
     - a failed search, a rotation that moves every operation with no NOP slot, a changed bundle with a store, and a search in round NUM_UNITS - 1 are each reached

``pg_engine_checker`` asserts the same on every search of the engine in the top-level runs, with the capability matrices that prep computed, and checks that the output bundle is the input bundle permuted by the placement, that a marked bundle is written back unchanged and that a search ends within ``(NUM_UNITS + 1) * (NUM_UNITS + 2)`` enabled cycles.

Crossbar
~~~~~~~~

``pg_xbar_formal`` connects the crossbar of one core (four initiators and four targets) to free initiators and to targets that answer their requests in order, the AXI target in order per ID. Initiators hold no payload stable and may start any request, read or write burst, so the firewall and the decode see every address. Three tags ride in address and data bits that no decode or firewall rule reads: bit 0 of the write data marks one request beat, bit 0 of the address the first beat of one request whose answer is followed, and bit 1 of the address every beat of a refused write burst. ``pg_xbar_grant_formal`` takes one target alone with 4, 6 and 10 initiators (one, two and four cores). ``xbar_refused`` and the grant runs are proofs. ``xbar_beats`` and ``xbar_order`` are bounded, to 12 and 10 steps from reset, because their PDR runs did not finish within three minutes. Twelve steps take a beat through both request slices of a crossbar with every initiator active, and ten take a request through the crossbar and its answer back.

.. list-table::
   :header-rows: 1

   * - run
     - property
   * - ``xbar_beats``
     - the marked beat is, in every cycle, in exactly one place: an initiator's request slice, a target's request slice, delivered to a target once, or taken by the error responder. It reaches a target only with its own initiator's ID, so no beat is lost, duplicated or misrouted
   * - ``xbar_order``
     - the followed request's response is the one that its initiator receives after the responses of all its earlier requests, it reaches no other initiator and it arrives once
   * - ``xbar_refused``
     - no beat of a write burst that the firewall refused on its first beat is ever offered to a target
   * - ``xbar_grant1``, ``xbar_grant2``, ``xbar_grant4``
     - at most one initiator is granted, only a candidate is granted, and an initiator that is a candidate at every burst start is granted before ``NUM_INIT - 1`` bursts of other initiators have started. With single-beat requests and a ready target this is a grant within ``NUM_INIT`` cycles
   * - ``xbar_cover``
     - a marked beat at the AXI target, a followed response, a beat taken by the error responder and a refusal are each reached

``pg_xbar_checker`` checks the same in every top-level run from the ports of ``pg_xbar``: every beat that an initiator sends reaches a target unchanged and in order, a request is delivered whole or answered with DECERR, responses return in request order per initiator, and a second module bound to every ``pg_xbar_target`` checks the grant bound. ``pg_firewall_checker`` checks that no beat of a refused or unmapped request is granted.

Firewall
~~~~~~~~

``pg_firewall_formal`` takes the decode and the firewall of one initiator at two cores, for each kind of initiator (both load-store ports, both repair ports, the host and the debug module). Address, length, strobes, remap table, rights, halted flags and ``boot_running`` are free. The rights are written again from the rights table of :doc:`interface`. The host's rights belong to the host, the debug module and a repair port request of a transfer or rebinding that the host started, which the proof takes as a free bit of the request. That a repair port passes that bit only with the requests of the client that has it is asserted by ``pg_repair_port_checker`` in every top-level run. A first write beat that is accepted into a program TCM window of core *k* needs the host's rights with core *k* halted and no boot, core *k*'s repair port with privilege for its program TCM, or a repair port with the master's privilege. One that touches a FMAP word of core *k* with a set strobe (every word of a burst counts) needs core *k*'s repair port with the local-phase right, or the host's rights with core *k* halted and no boot. KEY of core *k* is written only by core *k*'s repair port, the defect record of core *k* only by its load-store and repair ports and with the host's rights, and a load-store port writes nothing in the register block. That a refused access never reaches a target is ``xbar_refused`` above. ``pg_firewall_checker`` asserts the program TCM and FMAP rights in every top-level run.

Debug crossing
~~~~~~~~~~~~~~

``pg_debug_formal`` runs both sides of the debug crossing of one core, ``pg_debug_tck`` with its synchroniser and ``pg_debug`` with its own, on a formal time step from which the harness makes ``clk`` and ``jtag_tck``. Each clock changes level after a free number of steps between its half-period limits, so the clocks run at any phase and with jitter. The TAP is replaced by free capture, update and shift inputs, the core stays running, and the crossbar takes a memory request at once and answers it within two ``clk`` cycles. ``jtag_trst_n`` is asserted in the first step only and ``rst_n`` over the first ``clk`` edge. In ``debug_once`` a ``clk`` period is 2 to 4 steps and a TCK period 2 to 24 steps, so TCK runs from twice as fast as ``clk`` to twelve times slower. Metastability is not modelled: a synchroniser takes the level of its input at the edge.

The progress bounds are proved on each side alone, on its own clock, by ``pg_debug_side_formal``, with the other side's levels as free inputs that follow the four-phase handshake: a request rises only after a ready seen since the last request fell and with no acknowledge, and it holds with its command until the acknowledge. On the TCK side the acknowledge rises only under a request and falls only after it, and ready is high only with neither. The two bounds add up to the bound of a whole command: a request is acknowledged within ``11*Tclk`` of its rise (with the two-cycle crossbar answer), the TCK side drops it within ``4*Ttck`` of the acknowledge, the clock side is ready again within ``7*Tclk`` of its fall, and the TCK side is free within ``4*Ttck`` after that, each figure with one period for the first sampling edge. A command with a memory access thus takes at most ``18*Tclk + 8*Ttck`` from Update-DR until the next command can start.

.. list-table::
   :header-rows: 1

   * - run
     - property
   * - ``debug_once``
     - between the rise and the fall of a request, the clock side finishes exactly one command and makes at most one memory access, no command finishes outside a request, and the result that the TCK side takes has the OP of the command it sent
   * - ``debug_bound_clk``
     - a request stays unacknowledged for at most 10 ``clk`` cycles, and after it falls the clock side is ready again within 6 cycles
   * - ``debug_bound_tck``
     - the request falls within 3 TCK cycles of the acknowledge, and the TCK side is free within 3 TCK cycles once the acknowledge is low and ready is high
   * - ``debug_cover``
     - a memory read, a memory write with its one access and a status read are each reached, with TCK and ``clk`` of equal period

``pg_debug_checker`` asserts in every top-level run that the clock side finishes exactly one command for each request and raises the acknowledge two cycles after it, and ``pg_debug_tck_checker`` that the TCK side drops the request and ends the release at the first edge that sees the acknowledge change. The debug tests run with the testbench's probe at the fastest TCK of :doc:`interface`, a 10 ns period.

Proof runs
~~~~~~~~~~

The last timed ``make -j2 formal``, run before revision 1039955, took 12 minutes 29 seconds of wall-clock time and 9 minutes 45 seconds of CPU time (user and system) on the shared 8-core machine at a load of 30 to 60, where the wall-clock times of single runs were two to five times their CPU times. The times below are the wall-clock times of that run. PDR proofs hold in every reachable state and are unbounded. Bounded runs hold for every trace up to the depth given, counted in clock cycles from reset (formal steps for the debug crossing). Cover runs pass when every cover is reached within the depth.

.. list-table::
   :header-rows: 1

   * - unit
     - runs
     - size
     - engine
     - depth
     - time
   * - router
     - 8 property groups at each size
     - 2, 3 and 4 units
     - abc pdr
     - unbounded
     - 18, 39 and 125 s per size, at most 74 s (``router4_bound``)
   * - router
     - ``router2_cover`` to ``router4_cover``
     - 2, 3 and 4 units
     - smtbmc bitwuzla
     - 12
     - 3 to 10 s
   * - static capability
     - 9 mixes
     - 2 to 8 units
     - abc pdr
     - unbounded (combinational)
     - 10 s in all
   * - engine search
     - ``engine_u2``, ``engine_u3``, ``engine_u2_bound``, ``engine_u3_bound``
     - 2 and 3 units
     - abc pdr
     - unbounded
     - 1, 19, 2 and 18 s
   * - engine search
     - ``engine_u4``, ``engine_u4_bound``
     - 4 units
     - abc bmc3
     - 12
     - 17 and 35 s
   * - engine search
     - ``engine_u2_cover`` to ``engine_u4_cover``
     - 2, 3 and 4 units
     - smtbmc bitwuzla
     - 16, 20 and 24
     - 4, 6 and 20 s
   * - crossbar
     - ``xbar_refused``
     - one core, 4 initiators and 4 targets
     - abc pdr
     - unbounded
     - 205 s
   * - crossbar
     - ``xbar_beats``, ``xbar_order``
     - one core
     - abc bmc3
     - 12 and 10
     - 34 and 40 s
   * - crossbar
     - ``xbar_grant1``, ``xbar_grant2``, ``xbar_grant4``
     - one target, 4, 6 and 10 initiators
     - abc pdr
     - unbounded
     - 2, 4 and 7 s
   * - crossbar
     - ``xbar_cover``
     - one core
     - smtbmc bitwuzla
     - 9
     - see below
   * - firewall
     - 6 initiators
     - 2 cores
     - abc pdr
     - unbounded (combinational)
     - 13 to 18 s each
   * - debug crossing
     - ``debug_once``
     - one core, two clocks
     - abc pdr
     - unbounded
     - 172 s
   * - debug crossing
     - ``debug_bound_clk``, ``debug_bound_tck``
     - one core, each side on its own clock
     - abc pdr
     - unbounded
     - 4 and 1 s
   * - debug crossing
     - ``debug_cover``
     - one core, two clocks of equal period
     - smtbmc bitwuzla
     - 80
     - see below

In that run ``xbar_cover`` was set to a depth of 8 and missed the followed response, which an earlier run had reached in step 8, so its depth is now 9. ``debug_cover`` then held a cover that needed more than 80 steps (a status read followed by the return of the TCK side to free) and was stopped by hand. That cover became a plain status read, and the run on its own that followed passed, with the three covers reached in steps 71, 79 and 79, in 848 s (395 s of CPU time). Because that is two thirds of the CPU time of all the other runs together, ``debug_cover`` is not part of ``make formal`` and runs alone as ``make formal-debug_cover``, so the non-vacuity of ``debug_once`` is not checked in CI. ``xbar_cover`` at depth 9 passed on its own in 215 s (131 s of CPU time). Both runs alone were made before revision 1b9ca7f.

Mutants
-------

The mutant table is ``dv/mutants/mutants.tsv``. Its rows are deliberate test bugs that are only ever applied to a copy of the tree under ``build/mutants``. Each row is a one-line fault of the RTL and gives the unit, whether the line is control or data logic, the file and line, the old and the new text, the one test that must catch it and the outcome of its last run. The test is a single run, a unit testbench run (``unit-lsu-1``) or a top-level run (``test-isa_ctrl-minimal``), and it is the cheapest run found to kill the row, so unit testbenches and the minimal build come first. A row checked by an equivalence proof names ``proof`` instead.

``dv/mutants/units.tsv`` gives each unit its files and its catching tests, cheapest first. Every RTL file belongs to exactly one unit, except the simulation models of the ASAP7 macros, which stand in for the PDK's cells. ``mutants.py draw N`` draws N lines with ``shuf`` and a fixed random source, half of them in control logic, and picks each line's fault from a fixed list of operators. It only adds rows and never reuses an id. ``--units`` limits the draw to named units, ``--files`` to named files, and ``--since REV`` with ``--files`` to the lines of those files that changed since REV, which is how the rows of newly landed logic are drawn. A new row gets its unit's first catching test. ``mutants.py pick ID`` (``make mutants-pick ROWS=...``) then applies the row once and runs the unit's catching tests (or those given with ``--tests``) in order until one kills it, and keeps that test in the row. The table is committed after every draw and before any of the new rows is run.

A row is killed when its test fails for any reason but a build error (the simulator's error pattern in the run's log) or the wall-clock limit of 900 s. The cycle watchdog of a testbench is a kill. A run whose log passes 1 GiB, which a fault that fires an assertion in every cycle can cause, is stopped without a verdict. A kill counts only where the catching test passes on the tree without a mutant, so ``make mutants`` and ``make mutants-ci`` run every catching test there as well.

``make mutants-ci`` runs every row of the units that ``units.tsv`` marks for CI, which is every unit. Each row is a make target of its own, so the rows share make's job slots with the other runs of ``make ci``, and a last step writes the outcomes into the table and fails when a row is left open. A row that is listed as ``mutant-ID`` in ``dv/known_failures.txt`` is reported and does not fail the step. At most two rows may be waived, and the step refuses a table with more. ``make mutants`` runs every row with ``MUTANT_JOBS`` rows at once (two by default).

Rows listed in ``dv/mutants/proofs.tsv`` are checked by a sequential equivalence proof instead of a test. The proof reads the original and the mutated tree at the given top, parameters and defines, removes the instances of the named modules (exact module names) so that their ports become free inputs and compared outputs, and builds a miter of the two copies with shared inputs. rst_n is held low in the first cycle, and every register without a reset starts at zero. SymbiYosys checks the first cycle and writes the model, ABC merges the registers that provably hold the same value in both copies (signal correspondence), and PDR then proves that the outputs never differ, or SAT where no register is left. A proof is done at a reduced size, and the note names the top, the modules cut out and the parameters. A top with a second clock or with both clock edges is proved with every clock a free input. Each verdict is recorded with a key, a hash over the mutated line and its text, the proof's settings, the RTL sources below the top without the modules cut out, the macro definitions that they use, the code that builds and runs the proof, and the prover's version. ``make mutants-ci`` takes a recorded verdict over only while its key matches, and runs the proof again otherwise. Before any row starts, it prints the proofs whose key no longer matches, each with the wall and CPU time of its last recorded proof, so that a landing that changes the RTL sees which proofs CI will run and roughly what they cost. A proof that reaches no verdict within the limit of 900 s is open and fails the step. ``make mutants-proofs`` runs every proof again, and ``make mutants-proofs-stale`` only those whose key no longer matches. Both run one make target a proof and write the verdict, the key and the times into the note. ``mutants.py depends FILE...`` lists the proof rows whose key a change of the named files changes.

A proof's cost is mostly in turning the miter into an and-inverter graph, and it grows with wide indexed part-selects (the 16,384-bit read-out of the repair blocks, the 2,048-bit task table), so the modules cut out are chosen to keep every proof well under the limit. Cutting a module keeps its inputs as compared outputs, so a signal path from the mutated line is still observed. A parameter is not a port, though, so where the mutation acts on a parameter at least one module that reads it stays in the proof. For M83, which changes the first assignment of the function that builds the cluster's ``OPS``, that module is ``pg_regs``, whose capability words read ``OPS``. In runs by hand, which are not part of CI, a line change that does alter behaviour was found not equivalent under the settings of each row whose settings last changed: M83 with the ALU bit of every unit cleared in ``OPS``, M03 with ``access_valid_reg`` never loaded, and M23 with the two arms of the fetch length swapped. Cutting more can also give a difference that only the free outputs of a cut module make possible. M03 with ``pg_host`` and ``pg_firewall`` cut out as well found one, and is equivalent with both kept, so both stay in its proof.

The note of each proof row gives the wall and CPU time of its last proof, from 29 s (M24) to 176 s (M27) of wall time, with ``make -j2`` on eight cores under a load of about 30. M03, M27, M72, M82 and M83 were proved again on revision 2353b8c with ``make mutants-proofs-stale``, M77 on revision d0993ed, and the other six before revision 593b83c. Before revision 593b83c, ``make -j2 mutants-ci`` with every key current took 7 min 6 s of wall time and 826 s of CPU time from an empty build folder, with the catching tests on the tree without a mutant, and before revision 1b0992e ``make -j1 mutants-ci`` took 10 min 18 s and 797 s.

Outcomes by unit after the last run of ``make mutants-ci``, in the whole CI run that the README reports (the tree of revision 6befae4), in which every recorded proof was taken over under its key. Since then M76 was killed in a run of its row alone (``make mutants-pick ROWS=M76``), and M03, M27, M72, M77, M82 and M83 were proved equivalent again under their new keys. No run of the killed rows since the default mix changed (revision 150b490) is recorded. On revision 25ee389 every recorded key matches (``make mutants-stale``):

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
     - 5
     - 5
     - 0
     - 0
     - 0
   * - boot
     - 18
     - 14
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
     - 3
     - 2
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
     - 5
     - 4
     - 1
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
     - 1
     - 1
     - 0
     - 0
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
     - 3
     - 1
     - 2
     - 0
     - 0
   * - all
     - 78
     - 64
     - 12
     - 2
     - 0

M01 and M55 are waived, each with its reason in the table. M76 lies in the RAM wrapper's macro branch (``PG_ASAP7_MACROS``), which no testbench simulated before the macro build. It sends every access to the other macro of the bank, and ``unit-lsu_macro-1`` kills it with wrong load data. M77 was proved again because its key covers the macro models, which changed. The proofs of M25, M72, M82 and M83 show logic that no observation depends on: the reset of ``ex1_pred_write_reg`` in ``pg_scoreboard.v``, the reset value of the halted flags in the synchronizer of ``pg_debug_tck.v``, the reset of ``access_done_reg`` in ``pg_core.v`` and the first assignment of ``default_ops`` in ``pg_cluster.v``, which the loop overwrites. Those lines lie outside the self-test and the front end and are still in the RTL. The proof of M61 showed that the producer mask of the self-test's path-session forward selects could be widened without any observable change, because in a path session only the producer writes on the selected path, so the mask was removed and M61 left the table with its line. The self-test unit runs, ``selftest_operator``, ``dr19_defect_record``, ``selftest_clean`` and ``selftest_mux_path`` pass without it. An equivalence proof of the removal itself, on the same core as M61, did not finish within 3,300 s of PDR.

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - target
     - measured by
     - result
   * - kernels (DCT, FIR, FFT butterfly) at most 15% more cycles than fault-free after engine repair, any single faulty operator with a working twin, delay-only reported beside
     - ``make perf`` (table in ``build/perf/kernels.txt``)
     - met for every kernel on revision 956e0ca: no fault adds a cycle to either FIR or the FFT, and the DCT's worst is +8.2% (MAC of units 0 to 3, two split bundles in each 22-bundle body). FALLBACK_UNMARKED is zero in every case, and an empty fault map adds no cycle (README table)
   * - a 1024-bundle image rebound in under 16,000 cycles at the default build
     - ``make unit-engine6-1``, and ``make unit-engine8-1`` at 8 units
     - 6,672 cycles at 6 units and 6,608 at 8 units on revision 28b653d, with one multiplier fault and a bus latency of 5 cycles
   * - zero added cycles with an empty fault map
     - ``router_empty_map`` in ``make test``, the router counters read at the end of every run, and the assertions of ``pg_fault_checker``
     - met at the four builds: REROUTES and FALLBACK_CYCLES stay zero, and CYCLES is BUNDLES, interlocks and holds plus the same constant on every core, with and without an empty map written
   * - 98% of collapsed stuck-at faults in the unit operators localized to operator and unit
     - ``make diagnosis``
     - met on revision 28b653d: 14,231 of 14,283 collapsed faults (99.64%) in the synthesized ALU (99.62%), shifter (99.55%) and MAC (99.68%), each counted only when the map holds exactly its operator's bit. The 52 missed are proved by SAT to show under no legal encoding
   * - full boot repair of four cores with one fault each within 200,000 cycles of reset release
     - ``make boot-repair-cycles`` (``boot_one_fault_each`` at default and maximal)
     - met on revision 28b653d: 31,959 cycles at default (four cores, one operator fault each, images of 929 bundles, 900 of them random) and 40,247 at maximal (eight cores), with the top-off patterns in every core's self-test
   * - 90% line and branch coverage
     - ``make coverage`` (minimal build and unit runs)
     - met for the merged figures of the CI run before revision a6bae84: lines 96.7% (1,177 of 1,217), branches 95.5% (1,579 of 1,654), 31 points excluded. 103 of 114 cover points are reached and the other 11 are listed in ``dv/known_failures.txt``. The default, heterogeneous and maximal builds have not been measured
