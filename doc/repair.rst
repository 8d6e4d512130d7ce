Repair
======

Repair works at two levels, following the thesis on hierarchical software-based repair of VLIW multicore systems (chapters 4 and 5). Inside a core, the fault-aware router in ID keeps operations away from faulty elements from cycle to cycle, and the program rebinding engine rewrites a program image once so that the router has nothing left to do. Across the cluster, the repair coordinator runs self-test and local repair on all cores, elects a repair master, and lets it repair the cores that could not repair themselves or move their tasks to other cores.

This chapter specifies the repair hardware, which the current RTL contains in full.

Capability rule
---------------

An operation *o* can run on unit *v* when all of the following hold:

1. *v* has the operator that *o*'s class needs in the core's operator mix and its fault-map bit is clear. A memory operation needs a load-store unit instead, and a NOP can run anywhere. A control operation stays in slot 0.
2. The read-port muxes of *v* for the operands that *o* reads (:doc:`isa`, register operands) are healthy.
3. Every forwarding path that would deliver one of *o*'s operand candidates into *v* (:doc:`pipeline`) is healthy.
4. If *v* is a load-store unit that issued a load in the previous cycle, *o* does not write a general register other than by a load. Hold cycles, in which no stage moves, do not count, and a cycle in which ID issued nothing leaves no load behind.

Conditions 1 and 2 are the static capability, computed in IF2 from the operator mix and the operator and mux bits of the fault map. Conditions 3 and 4 depend on the operations in flight and are checked in ID.

An operator class is healthy in a core when at least one unit has a healthy operator of that class and two healthy read-port muxes. The class MEM is healthy when at least one load-store unit has two healthy read-port muxes. An operation is unrepairable when no unit of its core has the static capability for it.

In the current RTL ``pg_capability`` computes conditions 1 and 2 in IF2 for every slot on every unit, and the result is registered into ID with the bundle. Condition 4 is applied on an operation's own unit as the interlock of the multi-cycle operation rule, before the router runs, and by the router on every other unit it considers.

Fault-aware router
------------------

The router sits in ID. It sees the decoded bundle, the static capability from IF2, the fault map and the tags, units and predicates of the results in flight. It runs after the interlocks of :doc:`pipeline` have passed, and it has two modes, selected per core by ROUTER.DELAY_ONLY in the core's repair block. Reroute-and-split is the complex hardware solution of the paper "A Delay Estimation of Rescheduling Schemes for Static Scheduled Processor Architectures" (section 3.1) and the reset mode. Delay-only is the paper's simple hardware solution.

A unit is idle in a bundle when its slot holds a NOP, and unit 0 is also idle when slot 0 holds BR, LOOP, RETI or HALT.

The router is the module ``pg_router``, which decode instantiates (its ports are listed in :doc:`microarchitecture`). The points below, where the current RTL chooses among orders the specification leaves open or is more cautious than it, are part of its behaviour:

* In a later issue cycle the delayed operations that are neither stores nor accumulator writes take their units first, in slot order, and the stores and accumulator writes follow, in slot order. A store then meets a delayed load of a higher slot in the same cycle instead of waiting a cycle for it.
* A store is rerouted only when it is the only store of its bundle, and in a later issue cycle a store takes a unit only above the units of the stores that issue before it in that cycle, or waits.
* A forwarding wait is also taken when the operation whose path is faulty would be delayed anyway to keep bundle order.

In cycles in which ID steps, a bundle whose interlocks have passed takes at most three forwarding waits before its first issue cycle, because every candidate reaches the register file by then, and a split bundle leaves ID at most 2*NUM_UNITS cycles after its first issue cycle. Each later issue cycle issues at least one operation, except a cycle in which condition 4 blocks every remaining one, and the cycle after it is free of that block.

First issue cycle
~~~~~~~~~~~~~~~~~

1. If an operation of the bundle is unrepairable, the bundle does not issue. The core halts with CAUSE 3, EPC set to the bundle's address and STATE exception, and raises the core-exception event.
2. Each operation is checked on its own unit.
3. In reroute-and-split mode, the operation in the lowest-numbered slot that cannot run on its own unit moves to the lowest-numbered idle unit that can run it, if there is one. At most one operation per bundle is rerouted, which keeps ID to a single pick. With one faulty operator a bundle has at most one such operation.
4. If an operation that has the static capability on its own unit still cannot run there because a forwarding path is faulty, and it was not rerouted, the bundle waits in ID for one cycle and the steps are repeated.
5. Otherwise every other operation that cannot run on its own unit is delayed, and the bundle is split. The following operations are delayed with them to keep bundle order: every store of the bundle if one of its loads is delayed, every store in a higher slot than a delayed store, and every operation that writes an accumulator that a delayed operation of the bundle reads. All other operations issue in this cycle on their own units, or on the reroute target.

Later issue cycles
~~~~~~~~~~~~~~~~~~

In each further cycle the delayed operations are taken in slot order. Each takes the lowest-numbered unit that has the static capability for it, is not yet taken in this cycle and meets condition 4 of the capability rule. A store may issue only in a cycle in which every load of its bundle and every store of a lower slot has issued or issues. An operation that writes an accumulator may issue only in a cycle in which every operation of the bundle that reads that accumulator has issued or issues. An operation that finds no unit stays for the next cycle. The bundle leaves ID with its last issue cycle, so a split bundle takes as many cycles as it needs.

A delayed operation uses the register and predicate values of its bundle's original read: the values as of the first issue cycle, completed by the results of older bundles as they are written, and never a result of its own bundle. The hardware delivers these captured values at the register-file input of the read-port muxes of the unit that executes the operation. A delayed operation therefore needs no forwarding path, but it needs healthy read-port muxes for its operands.

Guarantees
~~~~~~~~~~

* No operation is ever issued to an operator marked faulty, through a read-port mux marked faulty, or over a forwarding path marked faulty.
* Every operation of a bundle issues exactly once.
* Loads of a bundle reach the data TCM no later than its stores, and stores in original slot order. The router never exchanges two stores: two stores of one bundle that issue in one cycle are on the load-store units in original slot order.
* With an empty fault map the router adds no cycle.
* A bundle is never interrupted, halted or stepped between its issue cycles.

Counters in the core's repair block: REROUTES counts rerouted operations, FALLBACK_CYCLES counts the cycles the router added (later issue cycles and forwarding waits), and FALLBACK_UNMARKED counts the part of them spent on bundles without the fallback mark. The mark does not change what the router does.

On-line duplicated execution
----------------------------

Boot self-test finds the faults present at boot. A fault that appears later is found while the program runs: in a bundle's first issue cycle, units that the router leaves idle execute copies of ALU, SHIFT and MAC-class operations of the same bundle, and each copy's output is compared with the output of its original. The original is the primary of the pair and the copy its duplicate. Duplication is enabled per core by DUP_CTRL.ENABLE in the core's repair block (:doc:`interface`). It is off after reset and in test mode, and it never changes routing, issue, waits or holds, so with duplication on every bundle issues in exactly the cycles it would with duplication off, whatever the fault map.

Choice
~~~~~~

The rotation R of a core is a number from 0 to NUM_UNITS-1. Cycle 0 is the first cycle whose closing ``clk`` edge samples ``rst_n`` high, and in cycle *c* R is ``floor(c / DUP_EPOCH) mod NUM_UNITS``, where DUP_EPOCH is a parameter of the cluster (1024 cycles by default, any value from 1 up). R advances at the end of every epoch whatever the core does. Only ``rst_n`` sets it back, so it depends neither on the bundles issued, the duplicates, START, HALT or a boot, nor on ENABLE. The start of unit *u* is ``S(u) = (R + u) mod NUM_UNITS``.

In the first issue cycle of a bundle, when ENABLE is set, each unit *u* takes at most one duplicate as follows:

1. *u* must be idle in the router's sense (a NOP in slot *u*, or *u* = 0 under BR, LOOP, RETI or HALT), and no operation may be rerouted to *u* in this cycle.
2. The candidates are the slots whose operation is of class ALU, SHIFT or MAC. MFSR counts as an ALU operation. *u* looks at the slots S(u), S(u)+1, ... in turn, wrapping from NUM_UNITS-1 to 0, and picks the first candidate *s* for which *u* has the static capability (conditions 1 and 2 of the capability rule).
3. The pick is confirmed when the operation of slot *s* issues on its own unit in this cycle (it is neither rerouted nor delayed), and *u* also meets conditions 3 and 4 of the capability rule for it: every forwarding path that the operation's operands take in this cycle is healthy into *u*, and if *u* issued a load in the previous cycle, the operation writes no general register. A duplicate writes no register, but it follows condition 4 like the router's own choices.
4. A confirmed pick issues the duplicate of *s* on *u*. An unconfirmed pick gives *u* no duplicate in this cycle, and no other candidate is tried.

Memory and control operations are never duplicated, nor a delayed or rerouted operation, nor anything in the later issue cycles of a split bundle. Two idle units may duplicate the same operation. Because every start takes each value within NUM_UNITS epochs, an operation that keeps running is duplicated within NUM_UNITS epochs on every idle unit that can run it and confirms it.

Execution
~~~~~~~~~

A duplicate is the same operation on another unit. It reads its operands through its own unit's read ports, read-port muxes and forwarding paths, and its own predicate and accumulator reads, so it also exercises the paths into its unit. It has no destination: it writes no register, predicate, accumulator or status, takes no scoreboard entry, is never a forwarding source or a forwarding candidate and raises no exception. It is executed whatever its predicate, and so is the primary's operator output for the compare. The predicate itself is therefore not compared, and a fault on a predicate read is not found by duplication.

Compare
~~~~~~~

A pair is compared on the operator's whole output, taken from a register that holds each unit's output one stage after the operator:

* ALU and SHIFT: the 32-bit result (whose bit 0 is the compare bit of CMP and CMPI) and the shifter's saturation flag, registered at the end of EX1 and compared in EX2.
* MAC class: the 40-bit accumulate value, the 32-bit product or read-out and the read-out's saturation flag, registered at the end of EX2 and compared in EX3.

Each pair is compared exactly once, in the cycle in which its stage advances, so a hold does not repeat it. The compare adds no stage and no cycle, and every pair of a bundle has been compared and reported by the cycle in which the core reports halted.

Report
~~~~~~

The report registers of the core's repair block are updated one cycle after the compare:

* DUP_PAIRS counts every compared pair and DUP_MISMATCHES every pair whose two outputs differ.
* DUP_STATUS.MISMATCH is set by a mismatch and stays set until the host clears it.
* DUP_RECORD takes the first mismatch, the one that finds MISMATCH clear: the address of the pair's bundle, the primary and duplicate units and the operator (0 ALU, 1 SHIFT, 2 MAC). When several pairs mismatch in one cycle, a MAC-class pair in EX3 comes before an ALU or SHIFT pair in EX2, because its bundle is older, and within a stage the lower duplicate unit comes first.
* DUP_SUSPECT gets both units' operator bit of every mismatching pair, because a pair cannot tell which of its two units is wrong. Clearing MISMATCH also clears it.
* DUP_PARTICIPANTS gets both units' operator bit of every compared pair.
* IRQ_STATUS bit 7 and interrupt source 25 are raised only when MISMATCH goes from clear to set, so a permanent fault that mismatches on every pass interrupts its task once and not in every bundle. The host's clear re-arms them. A mismatch in the cycle of a host clear of MISMATCH is reported as if the flag were clear: it takes DUP_RECORD and raises the event, so no report is lost.

Detection never writes the fault map. A mismatch cannot undo the primary's write, which has already happened, so a program that needs its results correct reruns from a known point.

With DUP_CTRL.HALT set, every mismatch requests a halt of the core, which the core takes as it takes CTRL.HALT, with halt reason 1 (halt request), or 0 when a HALT operation issues first, and DUP_STATUS.HALTED is set. The request is raised in the cycle after the compare. Counting the issue cycles after the first issue cycle of the mismatching pair's bundle, the core issues in at most four of them for an ALU or SHIFT pair and in at most five for a MAC-class pair, and then halts. A bundle that is between its issue cycles at that point issues its remaining cycles first, because a bundle is never halted between its issue cycles. A mismatch that is reported while the core already drains towards a halt changes nothing but HALTED.

Recovery
~~~~~~~~

Recovery uses the existing repair steps. After a mismatch the host:

1. halts the core (CTRL.HALT) and waits until it reports halted,
2. runs REPAIR_CTRL.SELFTEST, which localizes the fault and writes the fault map, and waits for REPAIR_STATUS.SELFTEST_DONE,
3. clears the pending interrupt (IRQ_PENDING bit 25), IRQ_STATUS bit 7 and DUP_STATUS.MISMATCH,
4. reads DEFECT: if every class that the task needs (its task entry's REQ) is still healthy, it runs REPAIR_CTRL.REBIND over the program and waits for REBIND_DONE, then restarts the task with CTRL.START at its entry.

Source 25 and IRQ_STATUS bit 7 are shared by all cores, and a core whose MISMATCH is already set raises no new event. After the event the host therefore reads DUP_STATUS of every core and recovers each core whose MISMATCH is set.

If the new map leaves a class that the task needs with no healthy unit (the core's only multiplier, for example), the task cannot stay on that core. Task rebinding exists only in the global phase of boot, so recovery is then a new boot: the host halts every running core, clears the pending interrupt as above and sets CTRL.BOOT, which runs self-test on every core, moves the task to a core that can run it and restarts every task. Data that the tasks had written is reloaded from their images.

Program rebinding engine
------------------------

Each core has a rebinding engine that walks a program image in any core's program TCM, bundle by bundle in address order from bundle 0, using the fault map and operator mix of the core that will run the image. It reads each bundle through the core's repair port, writes back each bundle it changed, and writes the fallback mark of each bundle: 1 for a bundle it could not fix, 0 otherwise. A bundle that is illegal for the target core is left unchanged and unmarked.

For each bundle, the engine applies the rebinding algorithm of the paper (section 3.2) and the thesis (algorithm 4.1):

1. An operation can stay where it is when conditions 1 to 3 of the capability rule hold on its unit, with the forwarding check of the next paragraph.
2. While some operation cannot stay, the lowest-numbered slot holding such an operation is the start node *s*. The engine builds the rebinding graph and searches it breadth first from *s*.
3. If the search finds a path, every operation on the path moves one step along it, and step 2 repeats. If it finds none, the bundle is restored to its original form, marked, and left alone.

The graph has a node for every unit whose slot holds an operation other than a control operation, or a NOP. Slot 0 under a control operation is never a node, so the engine never frees it. There is an edge from *u* to *v* (*u* and *v* different) when the operation on *u* is not a NOP, meets conditions 1 to 4 of the capability rule on *v*, and is not a store while *v* holds a store. The engine never exchanges two stores. The sinks are *s* itself and the NOP nodes. The search expands the nodes of each level in ascending unit order and the edges of a node in ascending target order, reaches each node other than *s* at most once, and stops at the first sink it reaches. A path that ends at a NOP node moves the NOP to *s*. A path that returns to *s* rotates the operations on it.

The forwarding check uses the previous bundles as already rewritten (two, and three for loads). The engine assumes they executed in address order immediately before the bundle, with the interlock waits of :doc:`pipeline` that a fault-free core would insert between them, and derives from that the issue distance, the candidates and the path of each operand. The wait before the bundle itself is found from its operands, its control operation and the multi-cycle rule as the bundle was read, against the previous bundles as rewritten, and it does not change when the search moves operations. Condition 4 refers to a load on *v* in the previous bundle as rewritten, and applies only when the bundle issues in the cycle right after it. When a bundle that is illegal for the target core is among the previous bundles, the engine's choice for the three bundles after it is free within the rules that every output bundle keeps (a permutation of its input, with every operation on a unit that can run it). The hardware stays correct whatever the engine decides, because the router checks every bundle again.

Basic-block entries
~~~~~~~~~~~~~~~~~~~

The engine does not find basic blocks, so at a branch target or a loop body the bundles before it in address order may not be the ones executed before it. The program convention covers the operands: the first two bundles of a block read no register that the three bundles executed before the block write, so they need no forwarding path from outside the block, whatever came before. The convention does not cover the multi-cycle rule at the first bundle of a block, nor a load in the last bundle before a block whose result the third bundle of the block reads on the write-back path. For a loop body, which the engine recognises as the bundle three after a LOOP or LOOPR, it takes the conservative case in both. A LOOP or LOOPR in a bundle that is illegal for the target core starts no loop body for the engine. At the first bundle of the body, both load-store units count as having issued a load in the previous cycle, so no operation that writes a general register other than by a load is moved onto them. At the third bundle of the body, any register operand may be the result of a load that the loop end issued three cycles before on either load-store unit, so every operand read there also needs the write-back paths of both load-store units into that operand of the unit, whether the operation stays or moves. At a branch target the engine takes the bundles before it in address order, and the router may then add a wait counted in FALLBACK_UNMARKED.

Every output bundle is a permutation of its input, with every operation present once on a unit that can execute it. The engine is skipped during boot when the target core's fault map is empty. A 1024-bundle image must take under 16,000 cycles at the default build. The cycles of the last run are reported in ENGINE_CYCLES and the marked bundles in ENGINE_MARKED.

Run and bus traffic
~~~~~~~~~~~~~~~~~~~

A run starts with one read burst of three beats at the target's repair block, which returns FMAP_OP, FMAP_MUX and FMAP_PATH_0 to FMAP_PATH_7. The operator mix is the target's part of UNIT_OPS. The engine then reads the bundles in address order, up to four ahead of the search, and takes each bundle through three preparation cycles (register match against the previous bundles, interlock wait and operand paths, capability of every operation on every unit) and the search. The search runs over registers, one cycle to choose the start node and one per frontier step. A changed bundle is written back as a burst (two beats above four units, one beat otherwise), and then the bundle's mark word is written. Every bundle gets its mark write, in bundle order, and unchanged bundles are not written. Writes go before reads on the engine's port, so the reads of later bundles, the search and the writes of earlier ones overlap.

A bus error answer on any request ends the run. The engine makes no further request, takes the responses still owed, sets ``error`` and pulses ``done``. Bundles and marks already written stay written. The engine is busy during a run and during the known-answer check. ``start`` and ``kat_start`` are ignored while it is busy, ``start`` wins when both arrive together, and a length above PTCM_DEPTH is taken as PTCM_DEPTH.

Known-answer check
~~~~~~~~~~~~~~~~~~

Before the guard, the engine runs a known-answer check on its own datapath, without bus traffic: it rebinds ten built-in bundles under a built-in fault map and mix and compares every output bundle and mark with a built-in answer. In the built-in mix every unit has all three operators, and the built-in map marks unit 1's ALU and its operand B mux, the result paths of every producer into operand A of unit 0, and the result path of unit 0 into operand B of unit NUM_UNITS-2 faulty. The bundles exercise a move to a NOP, a rotation, a forwarding fault, a multi-cycle block, a bundle under a control operation, an unfixable bundle, two stores that must not be exchanged and an illegal bundle. The answer table is generated for each NUM_UNITS by ``dv/model/pg_engine_kat_gen.py`` from a reference model of this section (``dv/model/pg_engine_ref.py``). The result is reported in DEFECT.KAT_PASS.

Self-test and diagnosis
-----------------------

Each core has a self-test unit (``pg_selftest``) that runs while the core is halted. A pattern generator drives each unit's operators through the normal operand paths, and one MISR per unit compresses the whole output of each operator: the 32-bit result, the 40-bit accumulate result and the saturation flag. While it runs, the self-test unit drives the issue packet in test mode (:doc:`microarchitecture`). It writes general registers r0 to r7 and may leave any register, predicate or accumulator changed, so software must not rely on their values after a self-test. Self-test runs a fixed list of sessions in index order, and skips those that name a unit at or above NUM_UNITS.

.. list-table::
   :header-rows: 1

   * - index
     - session
     - patterns
     - units checked
   * - 0, 1, 2
     - operator ALU, SHIFT, MAC, on all units in parallel
     - 256 corner, 512 walk, 2048 random, then the top-off patterns of the table (15, 30 and 8)
     - units with that operator
   * - 3 + k
     - read-port mux of operand *k* (0 A, 1 B), values through its register-file input
     - 64
     - every unit
   * - 5 + 4p + 2q + k
     - path *q* (0 result, 1 write-back) from producer *p* into operand *k* of every unit
     - 64
     - every unit as consumer

Pattern generator
~~~~~~~~~~~~~~~~~

A 32-bit LFSR with the polynomial x^32 + x^22 + x^2 + x + 1 steps as ``s = (s << 1) ^ (s[31] ? 0x0040_0007 : 0)``, keeping 32 bits. At the start of session *i* it is set to ``0xACE1_0000 + i``. Each pattern draws three words ``x``, ``y`` and ``z``, each the state after one more step. All units that take part in a session receive the same pattern stream.

In operator sessions, pattern *j* has the pattern operands ``a = V[j mod 8]`` and ``b = V[(j >> 3) mod 8]`` for the 256 corner patterns and ``a = x``, ``b = y`` for the random ones. The 512 walk patterns that follow the corner patterns move one bit ``k = j mod 32`` through the operand. In the ALU session they have ``a = x`` and ``b = x ^ (1 << k)``, so the operands differ in one bit. In the SHIFT session they have ``b = y`` and ``a = (x >>> n) ^ (1 << k)``, an arithmetic shift right with ``n = y[4:0]`` for the shift functions and ``n = 31 - y[4:0]`` for SAT, so ``a`` sits exactly at the edge of the field that SSHL or SAT checks and the flipped bit moves it across. In the MAC session walk patterns take ``a = x``, ``b = y`` like random ones. Each MAC unit has a private 40-bit test accumulator ``T``, zero at the start of the session. Before each corner pattern of the MAC session ``T`` is loaded with ``W[z[15:13]]``. In other patterns it keeps its value from the previous pattern.

.. list-table::
   :header-rows: 1

   * - index
     - V (32 bits)
     - W (40 bits)
   * - 0
     - 0x0000_0000
     - 0x00_0000_0000
   * - 1
     - 0xFFFF_FFFF
     - 0xFF_FFFF_FFFF
   * - 2
     - 0x7FFF_FFFF
     - 0x7F_FFFF_FFFF
   * - 3
     - 0x8000_0000
     - 0x80_0000_0000
   * - 4
     - 0x0000_0001
     - 0x00_7FFF_FFFF
   * - 5
     - 0x5555_AAAA
     - 0xFF_8000_0000
   * - 6
     - 0x7FFF_8000
     - 0x00_8000_0000
   * - 7
     - 0x8000_7FFF
     - 0x55_AAAA_5555

The operation of each pattern, the inputs it is applied on, and the 40-bit MISR input ``in`` it yields, are chosen from ``z``. The pattern operand ``b`` always reaches the input that the operation reads (operand B, the immediate or the shift amount), and the other of these inputs receives its complement, so a select fault between them changes the result.

.. list-table::
   :header-rows: 1

   * - session
     - operation
     - inputs
     - MISR input
   * - ALU
     - op ``z[2:0]``, every one of the eight ALU ops. In walk patterns op is CMP when ``z[0]`` is clear and CMPI when it is set. Function ``z[6:3]`` (values above 10 less 5), also driven for ops other than RR. Condition ``z[9:7]`` for CMP and CMPI, where 6 and 7 count as 4 and 5. Each op gives its ISA result on ``a`` and ``b``, an immediate op with all 32 bits of ``b`` as its immediate (MOVHI ``{b[15:0], a[15:0]}``)
     - RR and CMP: operand B ``b``, immediate ``~b``. ADDI, MOVI, MOVHI, CMPI, ANDI and ORI: immediate ``b`` (all 32 bits), operand B ``~b``
     - ``{8'b0, r}``, a compare giving ``r`` = 0 or 1
   * - SHIFT
     - ``z[2:0]`` 0 to 4: shift function 0 to 4 of ``a`` by ``b[4:0]``, RR when ``z[3]`` is clear and RI when it is set. 5 to 7: SAT of ``a`` with width field ``b[4:0]`` and function 0
     - RR: register amount ``b[4:0]``, shamt field ``~b[4:0]``. RI and SAT: shamt field ``b[4:0]``, register amount ``~b[4:0]``
     - ``{f, 7'b0, r}``, ``f`` set when SSHL saturated or SAT clamped
   * - MAC
     - ``z[5:3]``: 0 MUL, 1 MAC, 2 MSU, 3 MACZ, 4 ACCRD, 5 ACCWR, 6 and 7 MAC, all on ``T``. Product fn = ``z[2:0]``. ACCRD: round ``z[0]``, saturate ``z[1]``, shift ``z[10:6]``
     - operands ``a`` and ``b``
     - ``T ^ {8'b0, r} ^ {f, 39'b0}`` with ``T`` after the pattern, ``r`` the product (MUL, MAC, MSU, MACZ), the read-out (ACCRD) or 0 (ACCWR), ``f`` set when ACCRD saturated

Top-off patterns follow the random patterns of each operator session. They come from a constant table, ``pg_selftest_topoff``, that ``make selftest-topoff`` generates (``dv/diagnosis/topoff.py``): it fault simulates the synthesized operator netlists of the synthesis recipe under the corner, walk and random patterns, fault simulates a fixed, seeded pool of 32,768 legal candidates per operator against the faults that these miss (operands at sign and carry boundaries, register shift amounts at and past the word width, values at the edge of the SSHL and SAT fields in both directions, accumulator values at the 32- and 40-bit boundaries and at the edges of the read-out range, random values), and keeps a greedy cover of the candidates. For each fault that no candidate finds, a SAT solver (pycosat) on the fault's miter under the legal encodings gives a pattern or proves that none exists. Each row gives every input of one pattern: op, fn, the condition (compares) or shift field (shifts, SAT and ACCRD), operands A and B and the immediate, and for the MAC the value that the test accumulator ``T`` loads before the pattern, so every MAC top-off pattern stands alone. The table holds 15 ALU, 30 shifter and 8 MAC patterns. The signature generator reads the same table through the same module, so the expected signatures cover exactly what the hardware applies, and its pattern listing is what ``make diagnosis`` simulates. The table feeds only the self-test's issue registers, and no path from it passes ID or EX.

Every applied encoding is legal. The ALU is never given functions 11 to 15 or conditions 6 and 7 (MFSR is turned into an immediate move before the unit), and the shifter never gets ops 3 to 7 or functions 5 to 15.

In mux and forwarding sessions each pattern carries the single value ``x`` (``y`` and ``z`` are drawn and unused). In mux session *k* the value enters as a test operand in RR and reaches operand *k* through the register-file input of the mux. In forwarding session (*p*, *q*, *k*) unit *p* produces the value, and each consumer, unit *p* included, reads it over path *q* into operand *k* one (result path) or two (write-back path) issue cycles later. The producer passes the value through an operator whose own session passed: an ALU MOV while its ALU bit is clear, else a shift left by zero while its shifter bit is clear. The sessions from a unit with neither are skipped and set no bit, so an operator fault that its own session found never fails a forwarding session. The MISR input is ``{8'b0, v}`` with ``v`` the value at the mux output.

Operator sessions apply one pattern per cycle on every unit that takes part. Each unit writes its ALU, shift, MUL and ACCRD results to the register of its own index, and compares write no predicate. Forwarding sessions take two or three cycles per pattern, and the self-test up to the end of diagnosis takes 12,718 cycles at the default build with six units, 53 of them for the top-off patterns (SELFTEST_CYCLES of the fault-free case, measured by ``make unit-selftest-1`` on revision 956e0ca).

Each MISR starts at zero and steps once per pattern as ``m = (m << 1) ^ (m[39] ? 0x40_0028_0001 : 0) ^ in``, keeping 40 bits (polynomial x^40 + x^38 + x^21 + x^19 + 1).

Diagnosis
~~~~~~~~~

Every unit that takes part in a session must end with the session's expected signature. The expected signatures are a constant table (``pg_selftest_signatures``) with one entry per session index, generated from the operator functions of the reference model by ``make selftest-signatures``. Every unit of a session gets the same pattern stream, so the table does not depend on the build. A fault-map bit is set exactly when its unit's signature differs in its session:

.. list-table::
   :header-rows: 1

   * - fault-map bit
     - session, unit
   * - FMAP_OP, unit *u*, operator *c*
     - session *c*, unit *u*
   * - FMAP_MUX, unit *u*, operand *k*
     - session 3 + *k*, unit *u*
   * - FMAP_PATH_c, operand *k*, producer *p*, path *q*
     - session 5 + 4p + 2q + k, consumer *c*

A faulty mux also fails the operator sessions of its unit and the path sessions into its operand that run. The path sessions from its own unit are skipped, because all its operators failed. Diagnosis then marks more elements than are faulty, which costs performance but never lets an operation reach a faulty element. A fault inside an operator that its session finds shows in that session alone, because the forwarding sessions from its unit then use another operator or are skipped, so it is localized to operator and unit: the map holds exactly that operator's bit. The target is 98% of the collapsed stuck-at faults in the unit operators, measured on the synthesized unit netlist.

``make diagnosis`` measures the localization outside CI. It synthesizes the ALU, shifter and multiply-accumulate modules with the synthesis recipe of ``make synth-core``, ``make synth`` and the layout (``tools/synth.mk``), models every cell by its gate structure (AND-OR and OR-AND gates for the AO and OA cells, the mirror circuits of the kit's transistor netlists for the majority and full-adder cells, all checked against the Liberty functions), and collapses the stuck-at faults on every line by gate equivalence. A cell output that nothing outside the cell reads, such as the carry of a full adder that only gives a sum, is the node that the cell's own sum stage reads, so its faults join that node's. kyupy then simulates each collapsed fault under the self-test's own pattern sequence, which the signature generator lists with every input as applied, top-off patterns included, and for the ALU also under the MOVs with which each unit produces the values of its forwarding sessions. A fault counts as localized only when the map that diagnosis writes holds exactly its operator's bit of its own unit: the signature of its operator's session differs from the fault-free one, and no forwarding session fails through it. A fault that the script cannot simulate counts as missed, as do faults on gates that reach no output and on cell inputs tied to another input of the same gate. The report gives these counts and lists every missed fault by driving and reading node. The ACCRD shift and clamp and the test accumulator multiplexers sit in ``pg_unit`` outside the operator modules and are not part of the measured netlists.

On revision 28b653d, ``make diagnosis`` localized 14,231 of 14,283 collapsed faults (99.64%): ALU 3,705 of 3,719 (99.62%), shifter 3,094 of 3,108 (99.55%) and multiply-accumulate 7,432 of 7,456 (99.68%). The corner, walk and random patterns find 14,114 of them and the top-off patterns 117 more. No cell of these netlists has two inputs on one net, and no gate is left that reaches no output. Of the 394 ALU faults that also fail the forwarding sessions of their unit when these pass their values through the faulty ALU, none sets a path bit, as the sessions then use the unit's shifter or are skipped. The generator's SAT step proves that no legal pattern on the operator's ports finds any of the 52 faults still missed (``build/diagnosis/topoff.txt`` lists them), so the patterns localize every fault that a legal pattern can reach. 17 of them show only under illegal encodings: 5 in the ALU's function and condition decoding (functions 11 to 15, conditions 6 and 7) and 12 in the shifter's (ops 3 to 7 and functions 5 to 15, among them op bit 2 and fn bit 3 stuck at 0). The other 35 show under no input at all: 9 in the ALU, 2 in the shifter and 24 in the multiply-accumulate operator. Of the last, 21 sit inside full adders of the multiplier array, whose inputs take only some combinations there, 1 elsewhere in the array and 2 at the top of the accumulate adder.

Diagnosis writes the fault-map words FMAP_OP, FMAP_MUX and FMAP_PATH_c (*c* below NUM_UNITS) of the core's repair block through the core's repair port, then the defect record, and raises ``diag_done`` when every write was answered OKAY. The writes stop at the first error answer, and ``diag_done`` stays clear. SELFTEST_CYCLES counts the cycles from the start to the end of the last session's comparison, before the writes.

Defect record
~~~~~~~~~~~~~

The defect record sits at byte offset 0xFF00 of the core's data TCM. Its fields have the formats of the repair block registers of the same names (:doc:`interface`). DEFECT holds the class bits of the diagnosed map and the core's mix with DIAG_DONE set, and the guard flags clear. MARKER is written last, so a record with a valid marker is complete. Boot keeps every data image below 0xFF00.

.. list-table::
   :header-rows: 1

   * - offset
     - field
   * - 0x00
     - MARKER: ``0x5044_5200`` plus the core index
   * - 0x04
     - DEFECT
   * - 0x08
     - FMAP_OP
   * - 0x0C
     - FMAP_MUX
   * - 0x10 + 4*c
     - FMAP_PATH_c, *c* = 0 to 7
   * - 0x30
     - SELFTEST_CYCLES
   * - 0x34 to 0xFC
     - reserved, not written

Guard port check
~~~~~~~~~~~~~~~~

On ``guard_start`` the self-test unit writes the MARKER word of the defect record, reads it back, reads the first 16 bytes of bundle 0 of the core's program TCM, and then writes ``0x4B45_5931`` and ``0x4B45_5932`` to the core's KEY register. The check passes when every access is answered OKAY and the read-back MARKER equals the written one. The content of bundle 0 is not compared, because the program is loaded after the guard. The sequence stops at the first failure, so no KEY word is written after a failed check, and ``guard_port_pass`` stays clear.

Repair coordinator
------------------

The coordinator sequences boot and repair, keeps each core's state (thesis, table 5.1) and defect-table row, elects the repair master and counts the spare cores. The state codes are listed with the core's STATE register in :doc:`interface`. A task table gives each task its program and data images in external memory, entry bundle and required operator classes.

Boot begins with every core halted and its DEFECT flags clear. It runs in four phases. The coordinator (``pg_coord``) runs one local-phase sequencer per core (``pg_coord_local``), all in parallel, and one sequencer for the election and the global phase (``pg_coord_global``).

Local phase
~~~~~~~~~~~

Every core, with or without a task, runs these steps in parallel:

1. Self-test and diagnosis (state self-test, then self-test done). With REPAIR_CFG.SELFTEST clear, the fault map is kept as it is and DIAG_DONE is set at once.
2. Guard. It passes when DIAG_DONE is set, the engine's known-answer check passed, and the core's repair port reached its own memories: it writes and reads back the defect record's MARKER and reads bundle 0 of its program TCM, all answered OKAY with the expected data. The repair port then writes the two-step key sequence (thesis, section 5.1.2) to the core's KEY register, and the coordinator grants it repair privilege for its own program TCM. The state becomes guard passed and DEFECT.GUARD_PASS is set. If any check fails the state becomes guard declined and the core reports.
3. A core without a task reports with state self-repair done.
4. Class check. If a class that the task's REQ word requires is not healthy, the state becomes self-repair failed and the core reports.
5. Load (state loading). The core's transfer controller copies PROG_LEN bundles from PROG_ADDR to the program TCM from bundle 0 onwards and DATA_LEN bytes from DATA_ADDR to DATA_DST in the data TCM.
6. Rebinding. With REPAIR_CFG.REBIND set and a fault map that is not empty, the core's engine rebinds the PROG_LEN bundles with the core's own map.
7. The state becomes self-repair done and the core reports. An error in step 5 or 6 makes it self-repair failed instead.

The guard runs before the class check, so a core that lacks a class for its own task can still be the repair master.

The coordinator starts the known-answer check and the guard's port check together once DIAG_DONE is set, and the core stays in state self-test done until both have answered. A core whose DIAG_DONE is clear after self-test is guard declined without either check. During rebinding the state stays loading. A task whose entry breaks the limits of the task table is marked unassigned before the local phase starts, so its core runs the local phase without a task.

Barrier
~~~~~~~

The barrier ends when every core has reported, or BARRIER_LIMIT cycles after boot started. A core that has not reported by then is stopped and set self-repair failed, and its repair port loses all privileges. A core whose DIAG_DONE is clear at the barrier is set self-repair failed, stays halted through boot and after it, hosts no task, and its task is rebound, because its fault map may be incomplete.

A task needs global work when its core is guard declined (foreign repair) or self-repair failed (task rebinding). When no task needs global work, boot goes straight to release.

BARRIER_LIMIT is compared with the cycle count that BOOT_CYCLES shows, so the table fetch counts towards it. When a core is stopped at the barrier, the coordinator aborts its transfer controller (Transfer abort below). Its core no longer counts as reporting, and the firewall refuses the later privileged writes of its self-test and engine. The global phase, or the release when no task needs global work, starts only after every aborted transfer controller has reported the abort complete. COORD.PHASE shows 2 while the coordinator waits.

Transfer abort
~~~~~~~~~~~~~~

The coordinator aborts the transfer controller of a core stopped at the barrier, and that of a master that loses the role. An aborted controller issues no new request on its repair port from the cycle in which the abort arrives. A request beat that is already offered and waiting for ready is sent unchanged, because the cluster bus does not let a beat be withdrawn. A write burst whose first beat has been offered is finished, and every beat offered after the abort has its byte strobes clear, so it writes nothing. The controller then takes the responses of every request already issued, drops their read data and writes nothing with it, discards the data it had buffered, and reports the abort complete. The report comes at most 34 cycles after the last owed response has arrived and the last beat of the open burst has been accepted. The controller waits for every response, so a write that was accepted before the abort has been answered by its target when the abort is complete.

STATUS keeps BUSY while the controller drains. When the abort is complete, STATUS shows ABORTED with BUSY, DONE and ERROR clear and a zero response code, and ERR_ADDR keeps its last value, also when a response owed to the aborted run carries an error. An aborted run raises neither the done nor the error event of the controller. An abort of an idle controller changes nothing in STATUS, and the controller reports it complete in the next cycle. The coordinator aborts only during boot. Software cannot start a chain through XFER_k CTRL while a boot runs, but a chain started before the boot can still be running, and an abort ends it like any other run.

A master that loses the role has its privileges withdrawn at once, so its engine's later writes to program TCMs and fallback marks are refused. Its engine is not stopped. The coordinator holds the next election until the revoked master's transfer controller has reported the abort complete, so no write of the old chain can land after the new master starts loading a core. COORD.PHASE shows 2 from the loss of the role until the next master is elected.

The abort waits for the targets, so a target that never answers an owed request holds the coordinator before the global phase or before the next election. The cluster bus and AXI4 require every request to be answered, so this happens only with a target that breaks its protocol.

Election
~~~~~~~~

The candidates are the cores with DEFECT.GUARD_PASS set that reported before the barrier ended and have not lost the master role before. Cores in state self-repair done come first, and within each group the lowest index wins. COORD shows the master and counts elections. The master's repair port gets repair privilege for all program TCMs and their fallback marks.

If there is no candidate, every task that needs global work is marked unassigned and boot ends with an error. A one-core cluster whose guard declined ends this way, with a report rather than a hang.

A master that lost the role is never elected again during the same boot. The election itself takes one cycle, and COORD.PHASE shows 2 during it.

Global phase
~~~~~~~~~~~~

The master's transfer controller and engine do the work, and other cores stay halted.

1. Foreign repair, for each task whose core's guard declined, in task order. If a class that the task requires is not healthy on that core, the core is set self-repair failed and the task goes to step 2. Otherwise the master loads the task's images into that core and rebinds its program with that core's fault map, and the core becomes self-repair done.
2. Task rebinding, for each task whose core is self-repair failed, in task order. The new host is the lowest-numbered spare core (no task, DIAG_DONE set, every required class healthy, and not self-repair failed, so a core whose own task moved away never becomes a spare). Otherwise it is the lowest-numbered swap partner: a core in state self-repair done whose task the failed core can host (failed core with DIAG_DONE set and every class of that task healthy) and which can host this task. A core that was stopped at the barrier or lost the master role is chosen as neither a spare nor a swap partner, and when such a core is the failed one, its task goes to a spare only. A step in which a revoked master was already the spare or the swap partner is finished with it in that role by the next master. The master loads the moved images into their new cores and rebinds each for the core that will run it, and only then writes the remap entries. A task with no host is marked unassigned.

TASK_STATE records each task's progress (program loaded, data loaded, rebound, released). A master that makes no progress for WATCHDOG_LIMIT cycles, or whose transfer or engine reports an error, loses its privilege and the master role, and the next candidate is elected. The new master redoes each unfinished step from the external images, the program load included, and both tasks of an unfinished swap. When no candidate is left, the remaining tasks are marked unassigned.

Each step loads the program image, then the data image, then rebinds the program when REPAIR_CFG.REBIND is set and the new core's fault map is not empty. A swap first moves the failed core's task to the partner and then the partner's task to the failed core, and writes both remap entries after the second rebinding, this task's entry first. A spare takes the task over and the failed core loses it. The new host leaves the global phase in state self-repair done. A new master repeats an interrupted step with the hosts that its predecessor chose. If no master is left while a swap is unfinished, the partner's task is marked unassigned as well, because its image may be partly overwritten.

Watchdog
~~~~~~~~

The watchdog counts the cycles in which the master makes no progress while its transfer controller or engine is expected to work, and restarts at every cycle of progress. The master makes progress in a cycle when one of these happens:

* a request or response beat is handed over at the master's repair port (every TCM write of the master is such a beat),
* the master's engine finishes a bundle,
* a request of the master's repair port waits on an AXI4 channel of the manager under backpressure, with its valid high and the subordinate's ready low.

Nothing else counts. A read that waits for its data or a write that waits for its response after the subordinate accepted it is latency, not backpressure, and so is a request that waits in the crossbar or in the AXI4 manager because the manager already has four reads or four writes outstanding. A master whose accepted read is not answered within WATCHDOG_LIMIT cycles therefore loses the role, and the abort then waits for that answer (Transfer abort above).

Release
~~~~~~~

Each core with an assigned task has its ENTRY register loaded from its task's entry word, and all of them start at once, in state running. Cores without a task go to state idle, and failed cores stay halted. All repair privileges are withdrawn. BOOT_CYCLES holds the cycles from the start of boot, STATUS.DONE and IRQ_STATUS bit 0 are set, and if a task is unassigned so are STATUS.ERROR and IRQ_STATUS bit 1. Full boot repair of four cores with one fault each must finish within 200,000 cycles of reset release.

A core in state guard declined without a task goes to state idle. COORD.SPARES counts every core with DIAG_DONE and no task after release, a failed core whose task was moved included.

Repair outside boot
~~~~~~~~~~~~~~~~~~~

The host can run self-test and diagnosis (REPAIR_CTRL.SELFTEST) or rebinding of the core's own program TCM over REBIND_LEN bundles with its own map (REPAIR_CTRL.REBIND) on a halted core while no boot is running. The write is ignored when a start or a debug command takes the core first, as the REPAIR_CTRL register in :doc:`interface` gives. Progress and results are reported in REPAIR_STATUS. BUSY is set while a run lasts. At its end one of SELFTEST_DONE, REBIND_DONE and REBIND_ERROR is set, and all three are cleared when the next run starts. A self-test started this way also sets or clears DEFECT.DIAG_DONE. A core that was set self-repair failed at the barrier for a clear DIAG_DONE ignores CORE_k CTRL.START until such a self-test sets DIAG_DONE again.
