Instruction set
===============

A Pergola-DSP core issues one bundle per cycle. A bundle holds one 32-bit operation per functional unit, so it is ``32 * NUM_UNITS`` bits wide. Slot *i* occupies bits ``32*i+31 .. 32*i`` and carries the operation for unit *i*. In the cluster address map every bundle takes 32 bytes, whatever NUM_UNITS is: slot *i* sits at byte offset ``4*i``, and the bytes above the last slot read as zero and are ignored on write.

Execution model
---------------

Semantics are sequential at bundle granularity. Every operation of a bundle reads its operands (registers, predicates, accumulators, memory) as they were after the previous bundle, and then all of its writes take effect together. A result is visible to every later bundle. The hardware interlocks, so a program never observes pipeline timing except through cycle counts and the two branch delay slots. Rerouting, splitting and rebinding by the repair hardware never change these semantics.

Architectural state of a core:

.. list-table::
   :header-rows: 1

   * - state
     - size
     - notes
   * - general registers ``r0`` .. ``r(NUM_REGS-1)``
     - 32 bits each
     - all general, none is hard-wired
   * - predicates ``p0`` .. ``p7``
     - 1 bit each
     - ``p0`` reads as 1 always, writes to it are dropped
   * - accumulators ``a0`` .. ``a3``
     - 40 bits each
     - two's complement, arithmetic wraps modulo 2^40
   * - program counter
     - 10 bits
     - bundle index into the program TCM, wraps modulo PTCM_DEPTH
   * - loop registers, levels 0 and 1
     - start, end, 16-bit count, active
     - level 1 is the inner loop
   * - EPC, CAUSE
     - 10 bits, 4 bits
     - written when the core takes an exception or an interrupt
   * - interrupt mask
     - 1 bit
     - set from interrupt entry until the RETI that ends the handler

Registers, predicates and accumulators reset to zero, and boot self-test leaves them with unspecified values. Programs initialise what they use.

Latencies
---------

A bundle that reads a result earlier than the latency below waits in decode. Hand-scheduled code avoids the wait. The values are the number of bundles between producer and the first consumer that runs without a wait (1 means the very next bundle).

.. list-table::
   :header-rows: 1

   * - producer
     - latency
   * - ALU and SHIFT results, CALL's link register, compare into predicate (for predicated operations)
     - 1
   * - MUL and ACCRD results
     - 2
   * - MAC, MSU, MACZ, ACCWR into an accumulator, read by MAC-class operations
     - 1
   * - loads
     - 3
   * - compare into a predicate, read by a control operation
     - 3
   * - any register write, read by JR or LOOPR
     - until the write is done: 4 after ALU, SHIFT, MUL, ACCRD and CALL results, 5 after loads

Multi-cycle operation rule: a load writes its unit's register write port one cycle later than the other classes. A load-store unit that issued a load in one issue cycle cannot take an operation that writes a general register (other than a load) in the next issue cycle. The hardware holds the bundle in decode for one cycle when such an operation sits in that unit's own slot (:doc:`pipeline`). Back-to-back loads on one unit do not wait, because their writes are one cycle apart as well.

Slot format
-----------

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - use
   * - 31:29
     - class
     - 0 NOP, 1 ALU, 2 SHIFT, 3 MAC, 4 MEM, 5 CTRL, 6 and 7 illegal
   * - 28:26
     - op
     - minor opcode within the class
   * - 25
     - sense
     - 0 executes when the predicate is 1, 1 when it is 0
   * - 24:22
     - pred
     - predicate register
   * - 21:16
     - rd
     - destination register, or store data register, or sub-fields below
   * - 15:10
     - ra
     - first source register
   * - 9:4
     - rb
     - second source register
   * - 3:0
     - fn
     - function
   * - 9:0
     - imm10
     - signed immediate, replaces rb and fn
   * - 15:0
     - imm16
     - signed immediate, replaces ra, rb and fn
   * - 8:4
     - shamt
     - shift amount or saturation width

A slot of class 0 is a NOP whatever its other bits are. The all-zero word is the canonical NOP. An operation whose predicate test fails has no effect at all: no register, predicate, accumulator, memory or control state changes. An operation with ``pred = 0`` and ``sense = 0`` is unpredicated. With ``pred = 0`` and ``sense = 1`` it never executes, but it still occupies its slot. Fields that an operation does not use are ignored.

In the tables, ``sx(x)`` is sign extension to the operand width, ``lo(x)`` is bits 15:0 and ``hi(x)`` bits 31:16.

Register operands
-----------------

Each unit has two operand inputs, A and B, each fed by its own read port and read-port mux. The table gives the register each operation reads through them. Immediates enter after the read-port mux and need no mux. The fault-aware router and the rebinding engine use this table to decide which muxes and forwarding paths an operation needs.

.. list-table::
   :header-rows: 1

   * - operations
     - operand A
     - operand B
   * - ALU register forms ADD to MAXU and CMP, SHIFT with register amount, MUL, MAC, MSU, MACZ
     - ``ra``
     - ``rb``
   * - MOV, ADDI, ANDI, ORI, CMPI, SHIFT with immediate amount, SAT, ACCWR, loads
     - ``ra``
     - none
   * - MOVHI
     - ``rd``
     - none
   * - stores
     - ``ra`` (address)
     - ``rd`` (data)
   * - MOVI, MFSR, ACCRD, every CTRL operation
     - none
     - none

JR and LOOPR read ``ra`` through a dedicated control read port in decode, not through unit 0's operand inputs.

ALU class (1)
-------------

Every unit has an ALU.

.. list-table::
   :header-rows: 1

   * - op
     - mnemonic
     - operation
   * - 0
     - register form, by fn
     - ``rd = f(ra, rb)``
   * - 1
     - ADDI
     - ``rd = ra + sx(imm10)``
   * - 2
     - MOVI
     - ``rd = sx(imm16)``
   * - 3
     - MOVHI
     - ``rd = {imm16, rd[15:0]}``, reads ``rd`` through operand A
   * - 4
     - CMP
     - ``p[rd[2:0]] = cond(ra, rb)``, cond in ``rd[5:3]``
   * - 5
     - CMPI
     - ``p[rd[2:0]] = cond(ra, sx(imm10))``, cond in ``rd[5:3]``
   * - 6
     - ANDI
     - ``rd = ra & sx(imm10)``
   * - 7
     - ORI
     - ``rd = ra | sx(imm10)``

Register-form functions: 0 ADD, 1 SUB (``ra - rb``), 2 AND, 3 OR, 4 XOR, 5 ANDN (``ra & ~rb``), 6 MIN, 7 MAX (signed), 8 MINU, 9 MAXU (unsigned), 10 MOV (``rd = ra``), 11 MFSR (``rd = SR[ra field]``). Functions 12 to 15 are illegal.

Compare conditions: 0 EQ, 1 NE, 2 LT, 3 GE (signed), 4 LTU, 5 GEU (unsigned). Conditions 6 and 7 are illegal. For CMP and CMPI, ``rd`` is not a register and is not checked against NUM_REGS.

Special registers read by MFSR, indexed by the 6-bit ``ra`` field: 0 core index, 1 task index of the core (from the remap table), 2 EPC, 3 CAUSE, 4 low 32 bits of the core's cycle counter (CYCLES in the core's register block). Other indices read as zero. The task index is the lowest *t* below NUM_TASKS whose REMAP_t names the core, or 0 when none does (interrupt routes read REMAP_t for every *t* below NUM_CORES, :doc:`interface`), and it lags a change of REMAP or NUM_TASKS by one cycle. Like every operand, the value is that of the bundle's first issue cycle, also when a split delays the MFSR to a later issue cycle, so two MFSR of CYCLE in one bundle return the same count. For MFSR the ``ra`` field is not a register and is not checked against NUM_REGS.

SHIFT class (2)
---------------

.. list-table::
   :header-rows: 1

   * - op
     - mnemonic
     - operation
   * - 0
     - register amount
     - ``rd = s(ra, rb[4:0])``
   * - 1
     - immediate amount
     - ``rd = s(ra, shamt)``
   * - 2
     - SAT
     - ``rd = ra`` clamped to a signed field of ``shamt + 1`` bits

Shift functions ``s``, by fn: 0 SHL, 1 SHR (logical), 2 SRA, 3 ROR, 4 SSHL (shift left with signed saturation to 32 bits: when the shifted value does not fit, the result is 0x7FFFFFFF for a positive operand and 0x80000000 for a negative one). Functions 5 to 15 and ops 3 to 7 are illegal. SAT ignores fn. ``SAT`` with ``shamt = 31`` returns ``ra`` unchanged.

MAC class (3)
-------------

A MAC-class operation runs on a unit that has the multiply-accumulate operator. Products are 16x16: operand A's half is ``hi(ra)`` when ``fn[0]`` is set and ``lo(ra)`` otherwise, operand B's half is chosen the same way by ``fn[1]``. Both halves are signed, or both unsigned when ``fn[2]`` is set. The 32-bit product is extended to 40 bits (sign or zero by ``fn[2]``) before it is accumulated.

.. list-table::
   :header-rows: 1

   * - op
     - mnemonic
     - operation
   * - 0
     - MUL
     - ``rd = product``
   * - 1
     - MAC
     - ``a[rd[1:0]] = a[rd[1:0]] + product``
   * - 2
     - MSU
     - ``a[rd[1:0]] = a[rd[1:0]] - product``
   * - 3
     - MACZ
     - ``a[rd[1:0]] = product``
   * - 4
     - ACCRD
     - ``rd = readout(a[ra[1:0]], shamt, fn)``
   * - 5
     - ACCWR
     - ``a[rd[1:0]] = sx(ra)``

Ops 6 and 7 are illegal. For the accumulator forms only the two low bits of the field name the accumulator, and the field is not checked against NUM_REGS.

ACCRD read-out: the 40-bit accumulator is shifted right arithmetically by ``shamt``. When ``fn[0]`` (round) is set and ``shamt`` is not zero, ``2^(shamt-1)`` is added to the 40-bit value before the shift (the sum wraps modulo 2^40). When ``fn[1]`` (saturate) is set, the shifted value is clamped to the signed 32-bit range. Otherwise its low 32 bits are returned.

MEM class (4)
-------------

Memory operations are legal only in the two load-store slots, which are the last two units (``NUM_UNITS-2`` and ``NUM_UNITS-1``). The byte address is ``ra + sx(imm10)``. The low address bits are ignored for halfword (bit 0) and word (bits 1:0) accesses. Data is little-endian.

.. list-table::
   :header-rows: 1

   * - op
     - mnemonic
     - operation
   * - 0
     - LDW
     - ``rd = mem32``
   * - 1
     - LDH
     - ``rd = sx(mem16)``
   * - 2
     - LDHU
     - ``rd = mem16`` zero-extended
   * - 3
     - LDB
     - ``rd = sx(mem8)``
   * - 4
     - LDBU
     - ``rd = mem8`` zero-extended
   * - 5
     - STW
     - ``mem32 = r[rd]``
   * - 6
     - STH
     - ``mem16 = r[rd][15:0]``
   * - 7
     - STB
     - ``mem8 = r[rd][7:0]``

Within a bundle, loads see memory as it was before the bundle's stores. Two stores of one bundle to overlapping bytes take effect in slot order, so the higher slot's bytes win. Addresses below 0x0001_0000 name the core's own data TCM. Any other address goes through the crossbar to the cluster address map (:doc:`interface`), and the pipeline holds until it is answered. A remote load that gets an error response returns zero and raises the core's bus-error event. A remote store that gets an error response writes nothing and raises the same event. Stores of a halfword or a byte to a data TCM through the crossbar are refused, because the data TCM's external port takes whole words only.

CTRL class (5)
--------------

Control operations are legal only in slot 0. They are resolved in decode. A control operation waits in decode until every older write of its predicate has been done, and JR and LOOPR also wait until every older write of ``ra`` has been done. BR, LOOP, RETI and HALT use none of unit 0's register ports, so unit 0 is idle under them. CALL writes its link register through unit 0, and JR and LOOPR count as using unit 0 as well, so unit 0 is busy under those three.

.. list-table::
   :header-rows: 1

   * - op
     - mnemonic
     - operation
   * - 0
     - BR
     - branch to ``pc + sx(imm16)``
   * - 1
     - CALL
     - ``rd = pc + 3``, branch to ``pc + sx(imm16)``
   * - 2
     - JR
     - branch to ``ra[9:0]``
   * - 3
     - LOOP
     - set up loop ``level = bit 21`` with count ``bits 20:10`` and end ``pc + bits 9:0``
   * - 4
     - LOOPR
     - as LOOP with the count from ``ra[15:0]``
   * - 5
     - RETI
     - branch to EPC, and clear the interrupt mask when the branch takes effect
   * - 6
     - HALT
     - stop the core
   * - 7
     - illegal
     -

Here ``pc`` is the bundle address of the control operation. Targets wrap modulo PTCM_DEPTH. CALL writes ``(pc + 3) mod PTCM_DEPTH``, zero-extended to 32 bits. LOOPR takes its level from bit 21 and its end offset from bits 9:0 like LOOP.

Branches (BR, CALL, JR, RETI) have two exposed delay slots. The two bundles that follow the branch in execution order always execute, and then execution continues at the target. Execution order includes loop-backs, so a loop end inside a delay slot loops back as usual and the loop's first bundle is then a delay slot. A branch in a delay slot of another branch is legal: its own target follows its own two delay slots, so the sequence is branch A, slot, slot (which is B's first slot), target of A (B's second slot), target of B.

Zero-overhead loops: a loop set-up at address ``A`` with end offset ``E`` makes the bundles ``A+3`` .. ``A+E`` the loop body, so the two bundles after the set-up run once before the body. ``E`` below 3 is illegal. A count of 0 runs the body once, like 1. After a bundle at address ``X`` executes, the next address is found as follows:

1. If a branch takes effect after this bundle, its target (a loop end here changes no loop state).
2. Else, if level 1 is active and ``X`` is its end: while its count is above 1, decrement it and go to its start. Otherwise deactivate level 1 and continue with rule 3 for the same ``X``.
3. Else, if level 0 is active and ``X`` is its end: the same with level 0.
4. Else ``X + 1``.

So an inner loop ending on the outer loop's last bundle works as expected. A set-up of an active level replaces it.

HALT stops the core after the halting bundle. No later bundle executes, and a pending branch is dropped. The core reports halted, and the cluster counts its task as ended.

Illegal bundles and the exception
---------------------------------

A bundle is illegal when any of its slots has

* class 6 or 7, or an op, fn or compare condition marked illegal above,
* a register field that the operation uses at or above NUM_REGS,
* a CTRL operation outside slot 0 or a MEM operation outside the two load-store slots,
* an ALU, SHIFT or MAC operation in a slot whose unit does not have that operator in the core's operator mix,
* a LOOP or LOOPR with an end offset below 3, or
* a destination that another operation of the bundle also writes, whether a general register (CALL's ``rd`` and load destinations included), a predicate or an accumulator.

The check uses the slot position as fetched. Faults and the fault map never make a bundle illegal.

An illegal bundle has no effect. The exception is precise: every older bundle completes, no younger one executes, a pending branch is dropped and loop state is left as it was after the previous bundle. EPC receives the illegal bundle's address, CAUSE receives 1, and execution continues at the core's vector base (VBASE in the core's register block). The interrupt mask is not changed. RETI returns to EPC.

Interrupts
----------

The interrupt controller (:doc:`interface`) delivers at most one pending interrupt to a core at a time. The core takes it at the next bundle boundary that is eligible: not directly after a branch or after its first delay slot, not between the issue cycles of a split bundle, and not while the interrupt mask is set or the core is halted. Taking interrupt source *s* works like a branch with no delay slots: EPC receives the address of the next bundle that would have executed (after the loop rules above), CAUSE receives 2 for a bus-error source and 4 for any other source, the interrupt mask is set, and execution continues at ``VBASE + 4*(s+1)`` modulo PTCM_DEPTH. Loop state is kept, so a handler must not set up a loop level that the interrupted code has active. At a boundary before an illegal bundle the interrupt is taken first, with EPC at the illegal bundle, because the exception belongs to an issue that does not happen. The mask is cleared when the RETI that ends the handler takes effect, after its two delay slots.

A bundle whose operation class has no healthy unit in the core is not issued. The core halts before it with CAUSE 3 and EPC set to its address (:doc:`repair`).

.. list-table::
   :header-rows: 1

   * - CAUSE
     - meaning
   * - 0
     - none since reset
   * - 1
     - illegal bundle
   * - 2
     - bus-error interrupt
   * - 3
     - unrepairable fault, core halted
   * - 4
     - other interrupt

Program convention
------------------

The first two bundles of a basic block carry no forwarded dependency: neither reads a register that the last three bundles executed before the block was entered write (thesis on hierarchical software-based repair of VLIW multicore systems, section 4.2.1). Loop bodies and branch targets start basic blocks. The hardware stays correct without the convention, but the program rebinding engine relies on it for performance.
