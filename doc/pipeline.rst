Pipeline
========

A core has a seven-stage pipeline. Two fetch stages read the program TCM, decode makes all issue decisions, and from register read onwards a bundle moves through the execution stages in lockstep. A bundle *issues* when it leaves ID for RR. A bundle that the router splits issues in more than one cycle (:doc:`repair`).

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - IF1
     - next bundle address (sequential, loop back, branch target, interrupt vector, debug), program TCM access
   * - IF2
     - bundle and fallback mark from the TCM, predecode of operation classes, illegal-bundle check, static capability of each slot's operation on each unit
   * - ID
     - interlocks, control operations and branch resolution through the control read port, fault-aware routing (reroute, split, wait), issue
   * - RR
     - register-file read through the executing unit's two read ports
   * - EX1
     - predicate test, operand select through the read-port mux and the forwarding network, ALU and shifter results into the result register, compare results into the predicate file, multiply, address generation into a register, store-data encoding
   * - EX2
     - accumulate and accumulator write, ACCRD read-out, bank arbitration and RAM access, register-file write of ALU, SHIFT, MUL and ACCRD results and of CALL's link
   * - EX3
     - load data from the RAM, SECDED correction, alignment, register-file write of load results, merge of sub-word stores

When on-line duplicated execution is enabled, ID also chooses the duplicates of each bundle's first issue cycle (:doc:`repair`). The choice runs beside the router, from registers and the router's decision of the same cycle, and feeds nothing back into routing, interlocks or holds, so it adds no cycle and no stage.

The cycle in which each result becomes architectural, for a bundle that issues at the end of cycle *t* (it is in ID during *t*) and meets no hold:

.. list-table::
   :header-rows: 1

   * - write
     - written at the end of
   * - predicate (CMP, CMPI)
     - *t+2* (EX1)
   * - general register from ALU, SHIFT, MUL, ACCRD, CALL link
     - *t+3* (EX2)
   * - accumulator
     - *t+3* (EX2)
   * - general register from a load
     - *t+4* (EX3)

The register file returns a value in RR only if it was written in an earlier cycle. The same holds for the predicate file in EX1 and for the accumulator file in EX2, so a chain of accumulates into one accumulator runs at one per cycle on any units. The latencies in :doc:`isa` follow from this table and the forwarding paths below.

Forwarding
----------

Every producer unit has two forwarding paths into each operand input of each unit (thesis on hierarchical software-based repair of VLIW multicore systems, section 3.1):

* The **result path** is the unit's EX1 result register. It carries ALU and SHIFT results and CALL's link value to the operation that issues in the next cycle.
* The **write-back path** is a register that holds, for one cycle, the value the unit wrote to the register file in the previous cycle. It carries every class of result.

The source of an operand depends on the number of issue cycles between producer and consumer (waits and split cycles included):

.. list-table::
   :header-rows: 1

   * - producer
     - 1 cycle
     - 2 cycles
     - 3 cycles
     - 4 or more
   * - ALU, SHIFT, CALL link
     - result path
     - write-back path
     - register file
     - register file
   * - MUL, ACCRD
     - interlock
     - write-back path
     - register file
     - register file
   * - load
     - interlock
     - interlock
     - write-back path
     - register file

Forwarding is matched by register tags, and the youngest producer of a register wins. ID chooses the source of each operand, and because the bundle then moves in lockstep the choice holds in EX1.

Predicated producers
~~~~~~~~~~~~~~~~~~~~

Whether a predicated producer writes is known only when its predicate is evaluated in its EX1, which is after the consumer has left ID. ID therefore marks as candidates every in-flight producer of the operand's register, youngest first, back to and including the first unpredicated one. If all in-flight producers are predicated, the register file is a candidate too. In EX1 the consumer takes the youngest candidate whose predicate turned out true, or the register file when none did. A candidate whose predicate test failed writes nothing. The router requires the paths of all candidates to be healthy (:doc:`repair`).

Register writes
---------------

Writes to each register, predicate and accumulator happen in program order. The one exception in timing is a load and a younger non-load operation that write the same register in the same cycle (the load in EX3, the other in EX2). They come from different units, and the younger non-load value is the one the register keeps. Two operations of one bundle never write the same destination, because such a bundle is illegal.

Interlocks
----------

All interlocks are decided in ID. A bundle that waits there holds IF1 to ID and sends a bubble into RR. The cycles are counted in the core's INTERLOCK register, except the router's forwarding waits, which are counted with the other fallback cycles (:doc:`repair`). An external access to the program TCM (:doc:`interface`) takes the RAM for one cycle, and IF1 to ID hold in that cycle as they do for an interlock. That cycle is counted in INTERLOCK too.

.. list-table::
   :header-rows: 1

   * - condition
     - the bundle waits until
   * - an operand is produced by a MUL or ACCRD one issue cycle earlier, or by a load one or two issue cycles earlier
     - the forwarding table above can deliver it
   * - a load-store unit that issued a load in the previous issue cycle has in its own slot an operation that writes a general register other than by a load and that the unit has the static capability for (multi-cycle operation rule). An operation without that capability is left to the router
     - one cycle has passed
   * - a control operation's predicate has an older write that is not done
     - the predicate file holds it
   * - a JR or LOOPR has an older write of ``ra`` that is not done
     - the register file holds it
   * - the router finds a needed forwarding path faulty with no healthy alternative
     - the value no longer needs that path

Holds after ID
--------------

Events after ID hold the whole pipeline. During a hold all stages from IF1 to EX3 keep their contents, and the result and write-back path registers keep their values. A held stage performs its register, predicate and accumulator writes once, in the last cycle of the hold, so the forwarding paths carry after the hold exactly what they would have carried without it and no result changes path under a routing decision.

.. list-table::
   :header-rows: 1

   * - event
     - hold
     - counted in
   * - both load-store ports access one data TCM bank in EX2
     - one cycle
     - HOLD_BANK
   * - a sub-word store merge needs its bank cycle, or an access must wait for a merge of the same word
     - until the merge has written back
     - HOLD_MERGE
   * - remote access (address not below 0x0001_0000)
     - until the response has arrived, the cycle that takes it included
     - HOLD_REMOTE
   * - a due beat of the data TCM external port takes a bank that a load-store port needs
     - one cycle, up to three per beat
     - HOLD_EXT

Each hold cycle is counted once, in the first of HOLD_REMOTE, HOLD_EXT, HOLD_MERGE and HOLD_BANK whose cause is present in that cycle. A local access that waits for the data TCM initialisation is counted in HOLD_BANK. The memory side of these events is specified in :doc:`memory`.

Cycle count
-----------

CYCLES (:doc:`interface`) counts every cycle from the one after the core is started (START or its release at boot) up to the cycle in which it reports halted. The entry bundle is fetched in IF1 in the first counted cycle, so with no wait it issues in cycle 3. For a program that runs straight from ENTRY to a HALT, without branches, loops, interrupts or accesses to the program TCM from outside, the count follows from the program alone:

* Bundle *i* issues first in cycle *f(i) = c(i-1) + 1 + w(i) + v(i)* and last in *c(i) = f(i) + s(i)*, with *c(-1) = 2*. The wait *w(i)* is the least number of cycles that meets every condition of the interlock table above, with distances counted in issue cycles from the producers' own. Where the youngest producers of an operand are predicated, every candidate (Predicated producers above) must meet the table, and an operation with ``pred = 0`` and ``sense = 1`` counts as predicated. *v(i)* is the number of the router's forwarding waits and *s(i)* the number of later issue cycles of a split (:doc:`repair`), both zero with an empty fault map.
* Each hold cycle of the table above adds one cycle. A bundle whose two load-store units access one data TCM bank in the same issue cycle causes one.
* The HALT bundle issues in cycle *h*. The core reports halted at the end of the first cycle after *h* in which RR, EX1, EX2 and EX3 hold no operation. If the last bundle that issued an operation did so in cycle *l*, that cycle is the later of *h + 1* and *l + 5*.

CYCLES is therefore the later of *h + 1* and *l + 5*, plus the hold cycles. A program of *N* bundles, the HALT bundle included, whose last bundle before the HALT holds an operation and which meets no hold takes *N + 6* cycles plus its waits, forwarding waits and later issue cycles. BUNDLES counts the *N* bundles, a split bundle once. An MFSR of CYCLE in bundle *i* returns the number of cycles counted before the bundle's first issue cycle, also when a split delays it, which is *f(i) - 1* when no hold came before.

Control operations
------------------

Control operations are resolved in ID. JR and LOOPR read ``ra`` through a dedicated control read port of the register file, once every older write of ``ra`` is done. A branch takes effect by redirecting IF1 in the next cycle, so the two bundles already in IF2 and IF1 are its delay slots and no cycle is lost. Loop ends are detected in IF1 against the loop registers, so a loop-back costs no cycle either, except in the cases after a loop set-up below.

IF1 finds the next address after a loop set-up, and after the bundle that follows the set-up in execution order, from the loop registers as they were before the set-up issues. Where the loop registers that the set-up writes give one of these two bundles another next address by the rules of :doc:`isa`, the bundle in IF2 is discarded in the cycle in which that bundle issues, and the bundle at the right address is fetched in the next cycle, so it issues two cycles later. This happens, for example, when the set-up replaces a level that ends at the set-up or at the bundle after it and would loop back there, and when a set-up in the second delay slot of a branch starts or replaces a level, with a count above 1, that ends at the branch target. In the last case the first loop-back of the level costs the two cycles.

CALL's link write goes down unit 0 as a register write: it passes through unit 0's RR, EX1 and EX2 like an ALU result, written in EX2 without passing through any operator, and it reaches later bundles on unit 0's forwarding paths. For the router unit 0 counts as busy under CALL, JR and LOOPR, and as idle under BR, LOOP, RETI and HALT.

Exceptions, interrupts and halts
--------------------------------

The illegal-bundle check and the unrepairable-fault check are made before the bundle issues. The bundle does not issue, all older bundles complete, and the bundles behind it in IF1 and IF2 are discarded. An interrupt, a halt request, a breakpoint or the end of a debug step takes effect at a bundle boundary in ID in the same way: the bundle waiting in ID does not issue, the older bundles complete, and the bundles behind it are discarded. A halt request (CTRL.HALT or the debug module's HALT) and a breakpoint may stop the core inside delay slots, so the taken branches still owed are kept with the bundle address and the loop state for a resume. An interrupt waits for a boundary that is not in a delay slot, that is, where no delay slot of a taken branch is still owed. A branch dropped by an exception in its delay slot owes none. A split bundle is never interrupted, halted or stepped between its issue cycles.

A boundary in ID is the cycle in which a bundle waits there before its first issue cycle, also while it waits for an interlock. At one boundary at most one of these happens, in this order of priority: the end of a debug step, a breakpoint, a halt request, an interrupt, the exception of an illegal bundle and the halt for an unrepairable fault. A halt of any kind lets the older bundles drain and then reports the core halted. The decision in ID uses only registered state, and the breakpoint addresses are compared with the bundle's address in IF2 and registered with it into ID.

.. list-table::
   :header-rows: 1

   * - event, in cycle *t*
     - effect
   * - ``irq_valid`` offered
     - registered at the core input, so the earliest take is at the boundary in ID in cycle *t+1*. EPC, CAUSE and the mask are written at the end of that cycle, ``irq_take`` is high in *t+2* and the first vector bundle is in ID in *t+4*
   * - ``core_halt_req`` asserted
     - registered, so the earliest stop is at the boundary in ID in cycle *t+1*
   * - ``dbg_resume`` or ``dbg_step`` on a halted core
     - the kept bundle is fetched in *t+1* and waits in ID in *t+3*. The branches still owed are refetched behind it in their order

The kept state of a halted core is the address of the bundle that did not issue (or the bundle after a HALT operation by the loop rules, with any owed branch dropped), the loop registers as the last issued bundle left them, and the taken branches among the last two issued bundles with their targets. A write of PC through the debug port clears the branches. A RETI is marked among the taken branches, and the mask is cleared when the bundle in its second delay slot issues. After a resume or a step, the first bundle is never stopped by a breakpoint and no interrupt is taken before it. The exception of an illegal bundle counts as that first bundle.
