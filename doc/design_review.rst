Design review
=============

The architecture was reviewed before design work against the requirements and the plan alone, and a second review worked six further cases through the revised plan. Every finding of these two rounds (DR and R2) was fixed in the plan before RTL was written. Once the RTL was complete, a router change proposed for the kernel target was reviewed in the same way and withdrawn (KR-1 to KR-5). The default mix that followed, with a multiply-accumulate operator on every unit, was reviewed before the release by working the kernels' schedules by hand (KR-6 and KR-7). That round found no correctness fault, and KR-7 records the cases it checked that hold. The transfer abort, the repair port's host rights, the MFSR of CYCLE in a split bundle, the TCK limit and the per-domain resets were added to the specification after the RTL was complete, and a third round worked concrete cases through them (CR-1 to CR-5). Cases of that round that showed no fault have no row. The CR rows were found on the specification, the testbench and the model, without reading the RTL. On-line duplicated execution, the first feature after release 1.0, was reviewed from its plan and the released specification before its RTL was written (DD-1 to DD-5), and the tests of these rows were written from the specification without reading the RTL. The last column names the run that covers the finding (``make test-RUN-CONFIG`` at the four builds, ``make unit-NAME-SEED`` or another make target) with its status in the last full run. Where the finding's unit is not built, it names the planned test of :doc:`verification`.

.. list-table::
   :header-rows: 1

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A local load needs RAM access, bank steering, SECDED correction, alignment and the register write in EX2, about 2.75 ns against a 2.5 ns cycle.
     - serious
     - Correction and alignment move to a new EX3 (load latency 3), with the multi-cycle operation rule for the load's write port.
     - ``dr1_write_port`` and ``fwd``, passing at the four builds. ``make synth-core`` for the timing of the load path
   * - DR-2
     - Tag compares, forwarding-fault lookup and a serial allocation of idle units take 3.25 ns in ID at 6 units and 4 ns at 8.
     - serious
     - Static capability is computed in IF2, and ID makes one reroute pick. Other operations are delayed.
     - ``router_two_faults`` at default, maximal and hetero, passing. ``make synth-core`` with the router at the slow corner and 2.5 ns, revision 28b653d: ID decode +415.6 ps at 6 units, the core's worst path +241.1 ps (EX1). At 8 units with the default mix (``SYNTH_PARAMS_pg_core="-G NUM_UNITS=8 -G UNIT_OPS=24\'o55557757"``): ID decode +268.8 ps, the core's worst path +88.2 ps (EX1, a forwarded operand into a multiplier), 164,676 cells
   * - DR-3
     - Operand select, address add, decode, conflict test and macro steering overflow EX1, and the conflict stall reaches the front end after the bundle has moved on.
     - serious
     - The address is registered in EX1, banks arbitrate in EX2, and events after ID hold the whole pipeline.
     - ``bank`` at the four builds and ``unit-lsu-1`` to ``unit-lsu-3``, all passing. ``make synth-core`` for the EX1 and EX2 timing
   * - DR-4
     - A bank-conflict stall of the front end only lets the next bundle reach EX1 a cycle late, so its operand arrives on a faulty write-back path instead of the healthy result path the router checked.
     - serious
     - All interlocks are decided in ID, and later events hold every stage and forwarding register.
     - ``router_hold_paths`` at default, maximal and hetero, with the fault plant on the write-back path, passing
   * - DR-5
     - With unit 5's operand-A mux faulty, {st r1,[r2] on unit 4; ld r3,[r2] on unit 5} delays the load, which then reads the new word. A delayed lower-slot store to the same word as another store loses its order as well.
     - serious
     - Memory operations of a split keep bundle order, loads before stores and stores in slot order.
     - ``router_split_memory_order`` at the four builds, both cases in both modes, with FALLBACK_CYCLES and CYCLES checked against the router rules and the cycle-count rule of :doc:`pipeline`, passing
   * - DR-6
     - An engine rotation through units 4 and 5 exchanges two stores to one word, so memory keeps the wrong value although the bundle is a permutation.
     - serious
     - The engine never exchanges two stores and marks such a bundle. The router never exchanges them either.
     - the router side by ``router_split_memory_order`` (two stores to one word behind a faulty result path, in both modes), passing. The engine side by the ``engine_store_pair`` case of ``unit-engine2-1`` to ``unit-engine8-1``, passing, and at the top level by ``dr6_engine_store_pair`` at default (a rebinding boot with the faulty path planted, memory compared with the model, and the bundle's router wait counted as marked), passing
   * - DR-7
     - With two MACs faulty, a bundle of three MACs needs two extra issue cycles, and at 8 units a fourth issue cycle would read its own bundle's results.
     - serious
     - A split takes as many cycles as needed, with operands captured at the original read and completed by older results only.
     - ``router_multi_cycle_split`` at default, maximal and hetero, passing. ``dr7_fourth_issue`` at default, a bundle of four MACs with one healthy MAC unit, so four issue cycles, whose delayed MACs read registers that a load and an add of the same bundle write, passing
   * - DR-8
     - A fault in a core's only multiplier leaves the engine marking bundles and reporting done, so the core halts at its first MAC after release.
     - serious
     - The local phase checks the core's healthy classes against its task's required classes, and a missing class makes it self-repair failed.
     - ``boot_single_multiplier`` at hetero (the task moves to the spare, then swaps with core 0's task), passing
   * - DR-9
     - A master loses its role between writing a remap entry and finishing the image reload, and the next master finds the remap done and the image torn.
     - serious
     - Remap entries are written only after reload and rebinding succeed, progress is kept per task, and a new master redoes unfinished steps. A request held by AXI backpressure counts as progress, and a read or write that waits for its answer after it was accepted does not.
     - ``boot_master_failure`` (the first master, itself faulty, loses its role on an AXI error of its transfer and the next one redoes the step) and ``boot_master_stall`` (the first master's engine held by ``step_enable``, replaced by the watchdog), passing at default, maximal and hetero. ``dr9_remap_order`` at default and hetero, passing: a moved task loses its first master once on an AXI error in its data image and once on the watchdog while the master's engine is held in the task's rebinding, and the host polls REMAP and TASK_STATE of the task throughout (211 and 323 polls on revision ecc74a7, 38 and 150 of them inside the move). REMAP must keep the old core until TASK_STATE shows the task rebound, and release and results must follow the model. A probe that forced an early remap write at the program load and, in a second run, at the data load was caught by this check and by the coordinator checker's assertion on the order of the remap write
   * - DR-10
     - At boot the firewall refuses the self-test's defect-table writes, and a core whose guard declined is never loaded before foreign repair.
     - serious
     - Until it reports, a repair port may write its own fault map, defect-table row and defect record. The master loads a declined core's images before rebinding them.
     - ``boot_guard_declined`` (``check_pass`` forced, foreign repair, the host reads every DEFECT row), passing at default, maximal and hetero. The repair ports' own writes are checked unrefused in ``firewall``
   * - DR-11
     - A FIR loop that keeps every MAC busy splits every bundle after one MAC fault, and no rebinding can do better than +50%.
     - serious
     - The default mix has spare MAC units beyond what the kernels keep busy, and kernels are reported with the resource that bounds them (see R2-4).
     - ``make perf`` on revision 956e0ca (kernel table of the README): every kernel within 15% for every fault, the DCT's worst at +8.2%, met
   * - DR-12
     - MISRs on the register write port miss the accumulate result and the saturation logic, and random operands take millions of cycles to saturate an accumulator.
     - serious
     - The MISR compresses every operator output, and test mode preloads accumulators and applies corner and walk patterns with every ALU and shifter operand form.
     - ``make diagnosis`` (kyupy localization on the synthesized operators) on revision 28b653d: 99.64% (14,231 of 14,283 collapsed faults) with the top-off patterns and the synthesis recipe that keeps tied-input cells out of mapping, against the 98% target. The 52 missed faults show under no legal encoding. Unit runs ``selftest-1``, ``selftest2-1``, ``selftest8-1`` and ``selftestmix-1`` check diagnosis with stuck values on operator, mux and path nets
   * - DR-13
     - Two byte stores to one word in one bundle lose a byte, and a load right after a byte store reads the old byte.
     - serious
     - A merge buffer per port with its own bank cycle, and later accesses see merged data.
     - ``r2_merge_ext`` and ``isa_mem`` at the four builds and ``unit-lsu-1`` to ``unit-lsu-3``, all passing
   * - DR-14
     - A branch right after the compare that sets its predicate resolves in ID while the compare is still in RR.
     - serious
     - A control operation waits in ID until every older write of its predicate is done.
     - ``cmp_branch``, passing at the four builds
   * - DR-15
     - A TAP reset during a debug access lets the aborted access's response arrive later and be taken as the next access's data.
     - minor
     - The clock side discards owed responses and answers busy until none remain.
     - ``jtag_reset_debug_access``, passing at the four builds
   * - DR-16
     - An operation rerouted onto unit 0 collides with a CALL link write or a loop count read through unit 0's ports.
     - minor
     - Unit 0 is idle only under control operations that use none of its ports.
     - ``router_unit0_control`` at the four builds, passing
   * - DR-17
     - A sub-word store over a double-bit error re-encodes corrupt data with clean check bits.
     - minor
     - The merge writes nothing and raises the error event.
     - ``ecc`` at the four builds and ``unit-lsu-1`` to ``unit-lsu-3``, all passing
   * - DR-18
     - Read literally, a MAC chain into one accumulator interlocks every cycle.
     - minor
     - The accumulator file is read and written in EX2, so a chain runs at one per cycle.
     - ``dr18_mac_chain``, passing at the four builds
   * - DR-19
     - A data-image load overwrites the defect record.
     - minor
     - The top 256 bytes of each data TCM are reserved for the record.
     - ``dr19_defect_record``, passing at the four builds. ``selftest_clean`` and the other self-test runs check the whole record after the image load
   * - DR-20
     - The engine judges forwarding by bundle distance and approves placements that the router must then stall.
     - minor
     - The engine models the interlocks.
     - ``make perf`` on revision 956e0ca: FALLBACK_UNMARKED is zero in every kernel and fault case after engine repair
   * - DR-21
     - At 8 units an engine that does not overlap memory with its search needs about 18 cycles per bundle.
     - minor
     - Reads and writes of the image overlap the search.
     - ``engine_time`` in ``unit-engine6-1`` and ``unit-engine8-1`` (a 1024-bundle image in 6,672 and 6,608 cycles on revision 28b653d) and ``make boot-repair-cycles`` at eight cores (40,247 cycles in its ``boot_one_fault_each`` run at the maximal build on revision 28b653d), passing
   * - DR-22
     - One core's register file is about 40,000 cells, too large for one layout run.
     - minor
     - Layout runs unit by unit or at reduced sizes, as the README states.
     - ``make pnr`` on revision f9d0541, with every net routed, no DRC violation and no negative slack at the slow (WC) and fast (BC) corners: one core whole at the default build (``make pnr-pg_core``, 144,519 cells after layout, WC setup +73.6 ps and hold +54.7 ps, BC setup +763.8 ps and hold +12.2 ps, 14,951 hold buffers) and the cluster at the minimal build (``make pnr-pg_cluster``, 120,064 cells, WC +380.1 ps and +22.8 ps, BC +1,128.7 ps and +14.6 ps, 4,035 hold buffers). Both routed netlists are equivalent to their RTL (``make pnr-equiv``). The status of the whole default cluster is given in the README
   * - R2-1
     - A byte store's merge reads word W, a store of the next bundle or an external write then writes W, and the merge's write-back restores the stale word. Two sub-word stores of one bundle to W each merge into the old word, so one is lost.
     - serious
     - W is locked from the merge's read until its write-back, and every other access to it waits. Sub-word stores of one bundle to one word merge one after the other in slot order.
     - ``r2_merge_ext``, passing at the four builds
   * - R2-2
     - A consumer's register has a predicated producer one bundle back and an unpredicated one two bundles back. ID cannot know which one delivers, so a faulty path from the older one goes unchecked when the predicate turns out false.
     - serious
     - ID marks every in-flight producer back to the first unpredicated one as a candidate, EX1 takes the youngest whose predicate is true, and the router requires every candidate's path to be healthy or waits.
     - ``r2_pred_forward``, passing at the four builds, for the candidate choice in EX1. The router's check of every candidate's path by ``router_predicated_producers`` at default, maximal and hetero, passing
   * - R2-3
     - A core whose self-test never completes reaches the global phase with an empty or partial fault map, and foreign repair rebinds its program for faults it never found.
     - serious
     - A per-core diagnosis-complete flag is set once the fault map is written. A core without it at the barrier, also after a timeout, is set self-repair failed, held halted and its task rebound.
     - ``boot_diagnosis_incomplete`` (``pattern_enable`` held on core 0 until BARRIER_LIMIT), passing at default, maximal and hetero
   * - R2-4
     - With MAC on units 1 to 4, a FIR loop that issues four accumulates per bundle has no twin for a faulty MAC, so every bundle splits.
     - serious
     - The default mix first gained a fifth MAC, on unit 0, and later a MAC on every unit (KR-5). Four accumulators allow at most four accumulates per bundle, so a twin is always free of accumulates. It can take the faulted operation when its slot holds no memory or control operation.
     - ``r2_default_mix``, passing at the four builds on revision 25ee389: UNIT_OPS of every core follows the default-mix rule (an ALU and a MAC on every unit) or the heterogeneous build's own mix, and a bundle of four accumulates and two loads runs against the model. The faulty-MAC case runs in ``make perf`` on revision 956e0ca, met: no single operator fault adds a cycle to either FIR (281 and 561 cycles, read-out bundles free of memory operations) or the FFT (149), and the DCT's worst, a MAC fault of units 0 to 3, takes 822 cycles against 760 (+8.2%). With the delay-only router the worst cases are 537, 1,073, 214 and 1,400 cycles for the 16-tap FIR, the 32-tap FIR, the FFT and the DCT
   * - R2-5
     - After reset the data TCM holds random bits, so a byte store merges into a word that decodes as uncorrectable and is dropped, or is corrected into garbage.
     - serious
     - After reset release every word is written with zero and valid check bits, 4,096 cycles with the four banks in parallel, and accesses wait until then.
     - ``r2_uninit_store``, passing at the four builds
   * - R2-6
     - When the class check comes before the guard, a core that lacks a class for its own task never runs its guard and cannot be master. If no core passes, for example in a one-core cluster whose guard declines, the barrier waits for a master forever.
     - serious
     - The guard runs before the class check, and any core whose guard passed can be master, preferring self-repair done and then the lowest index. With no candidate the tasks are marked unassigned, boot ends and STATUS.ERROR reports it.
     - ``boot_no_candidate`` (every self-test held, so no core passes its guard, also the one-core build) and ``boot_all_declined`` (every ``check_pass`` forced), the first passing at the four builds and the second at default and minimal, the builds that ``dv/tests/repair_tests.txt`` gives it. ``r2_6_failed_master`` at default: core 0 lacks the multiplier its task needs and every other guard declines, so core 0 is elected, repairs the other cores and swaps its task, passing
   * - KR-1
     - Proposed change: the delayed operations of a split bundle issue with the next bundle when it leaves a capable unit idle and has no dependency on them. With the MACs of units 1 and 3 faulty, bundle A's products into r11 and r13 are delayed. r11 co-issues with bundle B and r13 issues after B, so A's older product overwrites B's add into r13.
     - serious
     - None in the design, because the change was withdrawn (KR-4). Had it stood, co-issue would have needed every pending delayed operation to fit.
     - not applicable. In the design a bundle leaves ID only once every operation of it has issued, which ``make formal`` proves at two to four units (each operation issues once)
   * - KR-2
     - Under the same change, a next bundle that raises the illegal-bundle exception (a register number at or above NUM_REGS) has no issue cycle, so the delayed operation of the bundle before it is lost or issues with an excepting bundle.
     - serious
     - None in the design, because the change was withdrawn (KR-4).
     - not applicable. ``isa_illegal`` at the four builds runs the exception path of the design as it stands
   * - KR-3
     - Under the same change, a bank-conflict hold freezes RR while the rule sends the delayed operation alone, so the delayed operation is dropped.
     - serious
     - None in the design, because the change was withdrawn (KR-4). The split must keep the rule that a hold freezes ID with the operations still pending.
     - ``make formal``: the router proofs leave ``advance`` free, so a hold between issue cycles is among the proved cases (each operation issues once, at two to four units). ``kr3_split_hold`` at default sweeps a bank-conflict hold across the issue cycles of a split in both modes, checks that the sweep reaches a hold inside the split, and compares results, CYCLES and HOLD_BANK with the model and the cycle-count rule, passing
   * - KR-4
     - The change saves no cycle for the kernels that miss. A delayed multiply that co-issues with the next bundle delivers its product a cycle late to a consumer scheduled at exact latency, and in a FIR every bundle accumulates into all four accumulators, so a delayed accumulate always has a dependent in the next bundle. The FFT misses for another reason. With shifters on units 0, 2 and 5 and the shifter of unit 0 (or 2) faulty, it takes 180 cycles against 149 (+20.8%). Two bundles of its body hold two shifts, the only other shifter is on load-store unit 5, and the multi-cycle rule keeps unit 5 from writing a register in the cycle after its load, which the bundle before always holds.
     - serious
     - The change was withdrawn. The default mix puts its shifters on units 0, 2 and 3, so no shifter sits on a load-store unit where the build has room elsewhere.
     - ``make perf`` on revision 956e0ca: the FFT takes its fault-free 149 cycles under every single operator fault after engine repair, met
   * - KR-5
     - The 16-tap FIR cannot meet 15% by any per-bundle repair. Every bundle of its 16-bundle body holds four accumulates, and four read-out bundles hold a fifth MAC-class operation. With one MAC faulty, four healthy MAC units remain, so no read-out bundle has room for its fifth operation and each costs a cycle (+25% in the loop body).
     - serious
     - The default mix puts a MAC on every unit, and the shipped schedule keeps the read-out bundles free of memory operations. The window sits in a ring of eight registers, so that each pass loads two new words and every bundle with four accumulates holds at most one load-store operation.
     - ``make perf`` on revision 956e0ca: FIR with 16 taps at 281 cycles under every single operator fault, no bundle marked, met
   * - KR-6
     - With a MAC on every unit, full bundles remain, so not every bundle has a permutation under a MAC fault. The 16-tap FIR has 14 memory operations and 2 pointer updates per pass, which must use units 4 and 5. With its four read-out bundles kept free of memory operations, at least two other bundles hold four MACs and two memory operations, and with the MAC of unit 0 to 3 faulty they split, at about +12.5% in the loop body and +10% on the program. The 32-tap FIR keeps three full read-out bundles (four MACs, an ACCRD and a load), and phase 1 of the DCT (two ACCRDs, a MACZ, an MSU and two loads) has no free slot either.
     - minor
     - None in the design. Full bundles are kept few and reported, and are not forbidden. The engine marks such a bundle and leaves it unchanged, and the router issues it in two cycles. The FIR schedules keep their read-out bundles free of memory operations and put at most one load-store operation in every other bundle, and the 16-tap FIR keeps its window in a ring of eight registers, so neither FIR has a full bundle. ``make perf`` lists every bundle that a single fault leaves split and checks the count against ENGINE_MARKED.
     - ``kr6_full_bundle`` at default, passing: two full bundles of four MACs and two memory operations (a store and a load of one word, then two stores to one word) under the MAC fault of each of units 0 to 3, with the router alone in both modes and after engine repair with either mode. The engine marks both bundles and leaves them unchanged (ENGINE_MARKED 2), the router issues each in two cycles (FALLBACK_CYCLES 2, FALLBACK_UNMARKED 0 after engine repair), and registers, accumulators, memory and CYCLES follow the model and the cycle-count rule. ``make perf`` on revision 956e0ca, met: every single operator fault with a twin stays within 15% in all four kernels after engine repair, the FIRs have no full bundle and lose no cycle (281 and 561 cycles), the DCT keeps two split bundles per body (822 cycles against 760, +8.2%), and no fault-free count grew. The kernel target runs ``kernel_target_KERNEL`` check this in CI, passing
   * - KR-7
     - Checked, and holding. A FIR read-out bundle of four MACs, an ACCRD and a NOP has a permutation under every single MAC fault, also with the MAC of unit 4 faulty after a load on unit 5 in the bundle before. The ACCRD then goes to unit 0 and the MACZ of unit 0 to unit 5. An ACCRD on unit 5 writes its register before a load of the next bundle on unit 5 does, so the two writes do not meet on unit 5's write port. The FFT keeps 149 cycles under every fault, and the self-test's MAC session runs on all units at once, so the self-test time does not change.
     - none
     - None needed.
     - ``kr7_readout`` at default and maximal, passing: the read-out bundle under the MAC fault of units 0 to 3 and of both load-store units after a load on the upper load-store unit, and of unit 1 and the lower load-store unit with no load before. With the router alone each fault costs one reroute, or one later issue cycle for the ACCRD after the load and in delay-only mode, and the fault of the upper unit, whose slot holds the NOP, costs nothing. After engine repair the router adds nothing, no bundle is marked, and the program TCM holds the bundle as the search order of :doc:`repair` moves it. ``kr7_accrd_load`` at default and maximal, passing: an ACCRD on the upper load-store unit and a load on that unit in the next bundle, with no fault, with the ACCRD moved there from the lower unit, with the load moved there by a faulty operand-A mux of the lower unit, and with an accumulate moved beside them, in the same four settings. In both runs results and CYCLES follow the model and the cycle-count rule, and the fault-use checker finds no operation on a faulty operator. ``unit-selftest-1`` passes with a MAC on every unit, and each of its self-tests took the same cycles as with the five-MAC mix (12,054 or 12,718 by fault case), which the run prints and does not compare. The fault-free run of ``unit-selftest-1``, ``unit-selftest2-1``, ``unit-selftest8-1`` and ``unit-selftestmix-1`` checks that the MAC session issues its 2,824 patterns in 2,824 cycles with every MAC unit of the mix in each of them, passing, so the session length does not depend on the number of MAC units. The same run with the five-MAC mix (``-G Mix=24\'hDFEF``) gave 2,824 cycles and the same 12,718 cycles of fault-free self-test. ``make perf`` on revision 956e0ca gives the FFT 149 cycles under every single operator fault
   * - CR-1
     - Task 1's local load fails and master core 0 loads it into the spare. Its read of the second data burst is accepted and its data held back 20,000 cycles with WATCHDOG_LIMIT at 3,000. The master keeps its role until the data returns. The progress rule counts a request that waits at the AXI4 manager under backpressure, DR-9 says that AXI waits count as progress, and neither says whether waiting for the data of an accepted read is such a wait.
     - serious
     - Waiting for the data of an accepted read is not progress, so the master loses its role WATCHDOG_LIMIT cycles after its last beat (Watchdog in the repair chapter). The AXI4 manager reports which repair port it holds under backpressure, and the repair port counts only that, handshakes and finished engine bundles.
     - ``cr_watchdog_read_wait`` and ``xfer_abort_master`` at default, passing
   * - CR-2
     - The host starts a chain on core 0's transfer controller just before CTRL.FETCH, and its last descriptor writes 16 bytes into core 0's FMAP words while core 0's self-test writes its fault map through the same repair port. The rights follow the port instead of the request. At the default build two writes of the port are refused, the defect record is never written, DIAG_DONE stays clear and task 0 moves to the spare. At the minimal build the chain's FMAP write during boot is accepted (FMAP_OP reads 0x7), which the rights table refuses to the host, and the self-test's write is refused.
     - serious
     - Rights are taken per request: only the requests of a chain or rebinding that the host started have the host's rights, and the self-test, guard and coordinator's transfers keep those of the local or global phase. The repair port passes the granted client's host-rights bit with each request to the firewall.
     - ``cr_host_chain_rights`` at default and minimal and ``firewall_host_chain`` at default, hetero and maximal, passing
   * - CR-3
     - A chain that the host starts before boot keeps core 0's repair port busy. Responses come in order per initiator, so the guard's marker write and read-back are answered only after the chain's owed responses, and core 0's own load waits for the controller. A chain that outlasts BARRIER_LIMIT gets a healthy core 0 stopped at the barrier without GUARD_PASS, set self-repair failed, and its task moved to a spare. The specification says that such a chain can run on into boot, but not that it delays its core's local phase, nor how the local phase's accesses share the port with it.
     - minor
     - The interface chapter (Boot sequence) states that a host chain still running at boot delays its core's guard and loads, and that one outlasting BARRIER_LIMIT gets the core stopped and set self-repair failed. The design is unchanged, and the tests leave the stopped core's GUARD_PASS unchecked where the order on the port is free.
     - ``cr_abort_write_burst`` and ``cr_abort_last_descriptor`` at default and minimal, passing with that check left out (core 0 ends with DEFECT 0x10F)
   * - CR-4
     - The host's chain on core 0 ends with a firewall refusal during boot, before core 0's own load. The transfer descriptor section says that the coordinator sees every chain failure, and the boot sequence says that a failed transfer makes its core self-repair failed, so the text can be read as failing a healthy core for the host's chain. Neither says whether the coordinator's later transfers on the same controller keep the chain's ERROR in XFER_0 STATUS.
     - minor
     - The interface chapter (Boot sequence) states that only the coordinator's own transfers fail a core and that its later transfers replace the controller's STATUS. ``cr_host_chain_rights`` takes that reading and does not check XFER_0 STATUS after the core's load.
     - ``cr_host_chain_rights`` at default and minimal, passing
   * - CR-5
     - Software enables interrupt sources 23 and 24 for a chain it started and then sets CTRL.FETCH. The barrier stops the core and aborts the chain, and an aborted run raises neither event, so software that waits for its chain's interrupt waits forever.
     - minor
     - None in the design, because the host learns that boot has ended from IRQ_STATUS bit 0 and can read STATUS.ABORTED then. The interface chapter says so beside sources 23 and 24.
     - ``cr_abort_write_burst`` and ``cr_abort_last_descriptor`` at default and minimal, which check that neither source is raised, passing
   * - DD-1
     - A duplicate start that advances by one per bundle aliases with the loop length. In a two-bundle loop X, Y with unit 3 idle and four candidates in each, X is always copied from slots 0 and 2 and Y from slots 1 and 5, so the MAC in X's slot 1 is never copied and a field fault in it is never found.
     - serious
     - The rotation start advances once per epoch of DUP_EPOCH cycles, whatever the core issues and whatever ID confirms, and each idle unit takes the first capable candidate at or after its own start. Every operation that keeps running is copied within NUM_UNITS epochs on every idle unit that can run it (Choice in :doc:`repair`).
     - ``dup_dd1_rotation`` at default, passing: that loop, started a few cycles into an epoch of rotation 5, with a stuck product bit planted on unit 1's MAC. The mismatch comes about five epochs later, in the first epoch of rotation 4, at the cycle that the choice rule gives for X's first copy on unit 3, and within NUM_UNITS epochs of the start. DUP_RECORD names X with primary 1, duplicate 3 and the MAC, DUP_SUSPECT holds the MACs of units 1 and 3, DUP_PAIRS, DUP_MISMATCHES and DUP_PARTICIPANTS follow the choice rule, one event is raised, and the results equal the model's except the accumulator that the faulty MAC writes
   * - DD-2
     - A choice made in IF2 and refused in ID stops a start that advances only on a confirmed duplicate. In a FIR loop the full bundle never copies, and the other bundle's first candidate for idle load-store unit 4 is an ADDI, which the multi-cycle rule refuses after unit 4's load, so the loop gets no duplicate at all.
     - serious
     - The epoch rule of DD-1, which advances whatever ID decides. An unconfirmed pick gives no duplicate in that cycle and no other candidate is tried.
     - ``dup_dd2_fir`` at default, passing: a full bundle of four MACs, a load on unit 4 and a store, and a bundle of four MACs and a pointer ADDI on unit 5 with unit 4 idle, started in an epoch of rotation 0, where unit 4's pick is the refused ADDI, and run for more than six epochs. The loop adds compared pairs, DUP_PARTICIPANTS holds the MACs of units 0 to 3 and of unit 4, DUP_PAIRS and DUP_PARTICIPANTS equal the choice rule and the duplication checker, nothing mismatches, and the results equal the model's
   * - DD-3
     - A mismatch interrupt on every mismatch livelocks a task. With a permanent fault on a unit that copies in every pass, the bundles already past ID mismatch after the take and set the pending bit again, which the handler cannot clear, so the interrupt is taken again after every RETI.
     - serious
     - IRQ_STATUS bit 7 and source 25 are raised only when DUP_STATUS.MISMATCH goes from clear to set, a host clear re-arms them, and recovery clears the pending bit before the task starts again.
     - ``dup_dd3_irq_once`` at default and minimal, passing: a stuck bit in unit 1's ALU, a loop in which unit 1 copies one bundle and executes an add of the other as a primary, and source 25 routed to the core's own task with a logging handler. The handler is taken exactly once, at a boundary that the model accepts, the task ends, and the results equal the model's except the register that the faulty ALU writes
   * - DD-4
     - Recovery by self-test and rebinding fails when self-test removes a class that the task needs. On the heterogeneous build's single-multiplier core, a field fault on unit 1's read-port mux fails all of unit 1's operator sessions, diagnosis marks every operator of unit 1, and after START the first MAC bundle halts the core with CAUSE 3.
     - serious
     - Task rebinding exists only in the global phase of boot, so the recovery of such a task is a new boot (CTRL.BOOT), which moves the task and restarts every task. The repair chapter (Recovery) says so.
     - ``dup_dd4_new_boot`` at hetero, passing: a stuck bit on the operand-A mux of core 1's unit 1 is found by duplication, the host halts core 1 and runs REPAIR_CTRL.SELFTEST, which writes the expected map and defect record and clears the MAC class in DEFECT, clears the report and pending source 25, halts every core and sets CTRL.BOOT with self-test and rebinding. Task 1 moves to core 2 as the model plans, the coordinator registers and the new map follow the model, and the results of the new boot equal the model's
   * - DD-5
     - A host clear of MISMATCH in the cycle in which pair B mismatches loses B's report. The flag stays set by the rule for a W1C bit that the hardware sets in the cycle of a clear, DUP_RECORD keeps the earlier pair A, and with DD-3's fix no event is raised for B, so the host is never told.
     - serious
     - A mismatch in the cycle of a host clear of MISMATCH is reported as if the flag were clear: it takes DUP_RECORD, sets DUP_SUSPECT to its own pair and raises the event (the meeting table of the DUP registers in :doc:`interface`).
     - ``dup_dd5_clear_race`` at default and minimal, passing: A's primary on unit 1 with a stuck ALU bit and B's duplicate on unit 1, each alone in its bundle, run again by CTRL.START while a cycle-exact host write clears MISMATCH one cycle later in each run, across the cycle of B's report (17 runs, checked to be cycle-exact by the cycles of A's event). Every clear up to that cycle ends with the record naming B, MISMATCH set, DUP_SUSPECT holding B's two operators, IRQ_STATUS bit 7 and source 25 set again and one event for B, every later clear with MISMATCH clear and A's record, and the sweep reaches both
