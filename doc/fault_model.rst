Fault model
===========

A fault is a permanent stuck value: one or more bits of a datapath net held at 0 or 1. Three kinds of element can be faulty, each with its own bit in the core's fault map:

* an operator output of a unit (ALU, shifter, multiply-accumulate),
* a read-port mux output, the 2:1 mux in front of each operand input that chooses between the register file and the forwarding network (thesis on hierarchical software-based repair of VLIW multicore systems, figure 3.3),
* a forwarding path from a producer unit into one operand input of a consumer unit, either the result path or the write-back path (:doc:`pipeline`).

The register file storage and ports, the control read port, the memories, the crossbar, the control logic and the repair hardware itself (router, engine, self-test unit, transfer controller, coordinator) are outside the model. Data TCM words are protected by their own code (:doc:`memory`).

Effect of a fault
-----------------

.. list-table::
   :header-rows: 1

   * - faulty element
     - values affected
   * - ALU
     - every ALU-class result of the unit, compare results and MFSR, MOVI and MOVHI included
   * - shifter
     - every SHIFT-class result of the unit
   * - MAC
     - MUL results and the products of MAC, MSU and MACZ (EX1), every accumulator value the unit writes (EX2), ACCWR included, and ACCRD read-outs, whose rounding add uses the same accumulate adder
   * - read-port mux of operand A or B
     - every value that enters the operand input, from the register file, from any forwarding path or from a split bundle's captured operands
   * - forwarding path
     - only the values delivered over that path into that consumer operand

Address generation, store data encoding and CALL's link value pass no operator, so a memory or control operation needs only the read-port muxes and forwarding paths of the operands it reads.

Fault map
---------

Each core's fault map is stored in the core's repair block in the register block, which feeds it to the core's router and self-test unit as static vectors. It is read and written through that block, at ``0x1000 + 0x100*n`` for core *n* (:doc:`interface`). A bit set to 1 marks the element faulty. The layout does not depend on NUM_UNITS: bits of units at or above NUM_UNITS, and operator bits of operators that the unit does not have in its mix, read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
   * - 0x00
     - FMAP_OP
     - bit ``3*u + c`` for unit *u* and operator *c* (0 ALU, 1 SHIFT, 2 MAC), the same layout as one core's UNIT_OPS
   * - 0x04
     - FMAP_MUX
     - bit ``2*u + k`` for unit *u* and operand *k* (0 A, 1 B)
   * - 0x08 + 4*c
     - FMAP_PATH_c
     - paths into consumer unit *c*: bit ``16*k + 2*p + q`` for operand *k* (0 A, 1 B), producer unit *p* and path *q* (0 result, 1 write-back)

At the default build the map holds 18 operator bits, 12 mux bits and 144 path bits. The map is written by self-test diagnosis or by the host (the rights are listed in :doc:`interface`), and it changes only while the core is halted.

Fault-plant nets
----------------

The testbench's fault plant forces stuck values onto the nets below, inside ``dut.g_core[n].u_core.u_exec`` for core *n*. A stuck-at fault is a force of chosen bits of one net to constants. The product has no fault-injection switch.

.. list-table::
   :header-rows: 1

   * - fault-map bit
     - net
     - width
   * - FMAP_OP, unit *u*, ALU
     - ``g_unit[u].u_unit.alu_result``
     - 32
   * - FMAP_OP, unit *u*, SHIFT
     - ``g_unit[u].u_unit.shift_result``
     - 32
   * - FMAP_OP, unit *u*, MAC
     - ``g_unit[u].u_unit.mac_product`` (EX1 product) or ``g_unit[u].u_unit.mac_accumulate`` (EX2 accumulate result)
     - 32, 40
   * - FMAP_MUX, unit *u*, operand A and B
     - ``g_unit[u].operand_a_mux``, ``g_unit[u].operand_b_mux``
     - 32
   * - FMAP_PATH_c, operand *k*, producer *p*, result path
     - ``g_unit[c].g_operand[k].g_producer[p].result_path``
     - 32
   * - FMAP_PATH_c, operand *k*, producer *p*, write-back path
     - ``g_unit[c].g_operand[k].g_producer[p].writeback_path``
     - 32

A compare's flag is bit 0 of ``alu_result``, so an ALU fault that reaches bit 0 also reaches compares. Immediates are selected after ``operand_b_mux``. On a unit without a shifter or a multiply-accumulate operator in its mix, ``shift_result``, ``mac_product`` and ``mac_accumulate`` are still present and driven to zero.

Further testbench nets
----------------------

The checkers read these nets of core *n*, and a few tests force them, besides the observation points of :doc:`verification`.

.. list-table::
   :header-rows: 1

   * - net
     - width
     - meaning
   * - ``dut.g_core[n].u_core.u_exec.g_unit[u].u_unit.alu_valid``
     - 1
     - an operation uses unit *u*'s ALU in this cycle (EX1)
   * - ``dut.g_core[n].u_core.u_exec.g_unit[u].u_unit.shift_valid``
     - 1
     - an operation uses unit *u*'s shifter in this cycle (EX1)
   * - ``dut.g_core[n].u_core.u_exec.g_unit[u].u_unit.mac_valid``
     - 1
     - an operation enters unit *u*'s MAC operator in this cycle (EX1)
   * - ``dut.g_core[n].u_core.u_exec.g_unit[u].operand_a_used``, ``operand_b_used``
     - 1 each
     - an operation in EX1 on unit *u* takes its operand through this read-port mux
   * - ``dut.g_core[n].u_core.u_exec.g_unit[c].g_operand[k].g_producer[p].result_selected``, ``writeback_selected``
     - 1 each
     - an operation in EX1 on unit *c* has producer *p*'s path among the candidates of operand *k*
   * - ``dut.g_core[n].u_core.fmap_op``, ``fmap_mux``, ``fmap_path``
     - 3*NU, 2*NU, 4*NU*NU
     - the core's fault map as the router sees it (:doc:`microarchitecture`)
   * - ``dut.g_core[n].u_engine.check_pass``
     - 1
     - the engine's known-answer check passed. Forced to 0 to make the guard decline
   * - ``dut.g_core[n].u_engine.step_enable``
     - 1
     - the engine may take its next search or memory step. Forced to 0 to stall the engine
   * - ``dut.g_core[n].u_core.u_selftest.pattern_enable``
     - 1
     - the self-test unit may apply its next pattern. Forced to 0 to keep diagnosis from completing
