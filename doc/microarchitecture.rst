Microarchitecture
=================

This chapter fixes the internal interfaces that several blocks share. None of it is visible at the ports of ``pg_cluster``.

Cluster bus
-----------

Every crossbar port has a request channel and a response channel, each a valid and ready handshake. A beat transfers when valid and ready are both high at a rising edge, valid never waits for ready, and a beat's payload holds while valid is high and ready low. On the initiator side the signals carry the prefix ``m_<port>_`` and on the target side ``s_<port>_``.

.. list-table::
   :header-rows: 1

   * - signal
     - direction (initiator view)
     - width
     - meaning
   * - ``req_valid``
     - out
     - 1
     -
   * - ``req_ready``
     - in
     - 1
     -
   * - ``req_addr``
     - out
     - 32
     - byte address of the beat. Each write beat carries its own address, and a read request carries the first address
   * - ``req_write``
     - out
     - 1
     -
   * - ``req_len``
     - out
     - 4
     - beats minus one of the burst, the same on every beat of a write burst
   * - ``req_last``
     - out
     - 1
     - last beat of a write burst, 1 on a read request
   * - ``req_wdata``
     - out
     - 128
     - write data, byte lane *i* for address bits 3:0 equal to *i*
   * - ``req_wstrb``
     - out
     - 16
     - byte strobes
   * - ``rsp_valid``
     - in
     - 1
     -
   * - ``rsp_ready``
     - out
     - 1
     -
   * - ``rsp_rdata``
     - in
     - 128
     - read data
   * - ``rsp_err``
     - in
     - 2
     - 00 OKAY, 10 SLVERR (target error), 11 DECERR (unmapped or refused)
   * - ``rsp_last``
     - in
     - 1
     - last beat of a read burst, 1 on a write response

A read request of length *L* returns *L+1* response beats at consecutive 16-byte addresses (INCR). A write burst is *L+1* request beats followed by exactly one response beat. A burst never crosses a 4 KB boundary. An initiator may have several requests outstanding, and responses return in request order per initiator. A target answers in request order, except the AXI4 manager, whose responses the crossbar routes by AXI ID. A narrow access (a core load or store) is one beat with strobes on the accessed bytes, and read data is returned in its 128-bit lane position. The crossbar keeps a write burst's beats together at its target. A request answered with an error still completes: a read returns *L+1* beats, all with the error code, and a write burst takes all its beats and answers once. DECERR beats carry zero data.

Crossbar ports
--------------

``pg_xbar`` takes its ports as flattened vectors, port *i* at bits ``i*W+W-1 : i*W`` of each signal of width *W*. With ``NUM_INIT = NUM_TGT = 2*NUM_CORES + 2``:

.. list-table::
   :header-rows: 1

   * - index
     - initiator
     - target
   * - *k* (0 to NUM_CORES-1)
     - core *k*'s load-store remote port
     - core *k*'s data TCM external port
   * - NUM_CORES + *k*
     - core *k*'s repair port (transfer controller, engine and self-test)
     - core *k*'s program TCM external port, with the fallback marks
   * - 2*NUM_CORES
     - host window, also used by the coordinator to read the task table
     - AXI4 manager
   * - 2*NUM_CORES + 1
     - debug module
     - register block

The crossbar arbitrates each target round robin among the initiators. Every initiator and target port has a register slice on its request path and on its response path, so a request takes two cycles from initiator to target and a response two cycles back. The crossbar decodes the address and answers unmapped addresses itself with DECERR. A target decodes only the offset bits inside its own window. An initiator sends a request to a new target only after every response to its earlier requests has returned, which keeps its responses in order without a reorder buffer. For this rule AXI reads and AXI writes count as two separate targets, because the AXI4 manager may complete them in either order. The firewall (``pg_firewall``) sits in every initiator port behind the address decode, so it checks each request before arbitration. It decides on the first beat of a write, from the decoded target, the address, the burst length and the strobes, and a refused request then takes the path of an unmapped address: the crossbar absorbs its beats and answers DECERR itself. The register block runs a copy of it on the host's direct register writes. With each request to the AXI4 manager target the crossbar passes the sideband ``s_axi_req_id`` (5 bits), the initiator's AXI ID: core *k*'s load-store port *k*, core *k*'s repair port 8 + *k*, the host window 16, the debug module 17.

The register block has a second requester beside its crossbar target port. ``pg_host`` passes the host's accesses to offsets ``0x0000`` .. ``0xFFFF`` straight to ``pg_regs`` (``host_req_*``), outside the crossbar. ``pg_regs`` takes one access at a time from the two and arbitrates them round robin, which is the crossbar's rule applied to this target. When a host request and a crossbar request are presented in the same cycle, the side that was not taken last goes first. At the first such meeting after reset, before either side has been taken, the host goes first. The crossbar side is arbitrated beat by beat, so a host access can be taken between two beats of a write burst into the register block. ``pg_regs`` can take a new access in the cycle after it takes a host access, and ``pg_host`` presents no new request for at least three cycles after each one, so a crossbar request waits for at most one host access.

The coordinator hands transfers of the local and global phases to a transfer controller directly as descriptor words, without placing descriptors in memory. The repair port's requests carry the rights of whatever started the transfer, as listed in :doc:`interface`.

Repair hardware
---------------

The repair units are connected as below. A signal of width *W* per core or per unit is flattened, core or unit *i* at bits ``i*W+W-1 : i*W``. NU is NUM_UNITS and NC is NUM_CORES. Pulses last one cycle. Levels named ``*_pass`` or ``*_done`` stay until the next start of their unit.

Fault map wiring
~~~~~~~~~~~~~~~~

The fault map of core *k* is stored in its repair block in ``pg_regs`` and reaches the core as three static vectors. They change only while the core is halted, so the router treats them as constants.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - bit
   * - ``fmap_op``
     - 3*NU
     - ``3*u + c`` for unit *u* and operator *c* (0 ALU, 1 SHIFT, 2 MAC)
   * - ``fmap_mux``
     - 2*NU
     - ``2*u + k`` for unit *u* and operand *k*
   * - ``fmap_path``
     - 4*NU*NU
     - ``((2*c + k)*NU + p)*2 + q`` for consumer *c*, operand *k*, producer *p* and path *q* (0 result, 1 write-back)
   * - ``router_delay_only``
     - 1
     - ROUTER.DELAY_ONLY of the core

Decode and execution
~~~~~~~~~~~~~~~~~~~~

The issue packet from decode to ``pg_exec`` keeps its per-unit fields (``issue_valid``, ``issue_slot``, ``issue_imm``, ``issue_read_a/b``, ``issue_use_a/b``, ``issue_forward_a/b``), filled by the router's unit select instead of the identity. Three fields carry the captured operands of a split bundle:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``issue_capture``
     - NU
     - bit *s*: slot *s*'s operation is delayed in this first issue cycle. Lane *s* reads the slot's operands through unit *s*'s register-file read ports and carries its forwarding selects, with ``issue_valid[s]`` clear. In EX1 a capture network that uses the producers' result and write-back registers directly, never the faultable path and mux nets, stores both operands and the predicate test of slot *s*
   * - ``issue_captured``
     - NU
     - bit *u*: unit *u*'s operation is a delayed one. Its forwarding selects are zero, its operands enter at the register-file input of unit *u*'s read-port muxes from the capture registers, and its predicate test is the captured one
   * - ``issue_capture_slot``
     - 3*NU
     - the slot whose capture registers unit *u* uses

A lane is never both capturing and executing in one cycle, because a delayed operation's own unit takes no other operation in the first issue cycle. The capture registers of slot *s* are written at the end of EX1 of the first issue cycle, so a delayed operation that issues in the next cycle finds them in its own EX1.

Duplicated execution
~~~~~~~~~~~~~~~~~~~~

The choice of :doc:`repair` (On-line duplicated execution) is made in ID by ``pg_dup_choice``, beside the router. Its registers are the epoch counter, the rotation and one start mask per unit, in which bit *s* of unit *u* is set when slot *s* lies at or after S(*u*). They are reset, count from reset release whatever the core does, and take the next rotation and masks together at the end of an epoch. The pick of each unit depends on registers only: the class field of each slot in ID and the static capability registered from IF2 give the unit's candidates, and the unit takes the lowest candidate inside its start mask, or the lowest candidate of all when none lies inside it. The pick is then confirmed with the router's outputs of the same cycle: ``first``, the unit's own row of ``unit_select``, which must be zero (no reroute target), the primary's own bit ``unit_select[s*NU + s]`` and the router's capability matrix ``unit_capable`` (conditions 1 to 4 for every slot on every unit in this cycle, bit ``s*NU + u``). Only this confirm, an AND with the one-hot pick and an OR over the slots, follows the router's decision, and nothing of the choice feeds back into the router, the interlocks or the hold.

A confirmed duplicate fills the idle lane of the issue packet like a primary operation, with the slot's word after the MFSR rewrite, its immediate, read indices, use bits and forwarding selects. The lane's execute bit stays clear, and the register, load and predicate writes that decode passes to the scoreboard are masked with it, so a duplicate is never a scoreboard entry. Two more fields mark the lane:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``issue_dup_valid``
     - NU
     - bit *u*: lane *u* carries a duplicate, with ``issue_valid[u]`` clear. Reset to zero, and loaded under the same hold rule as ``issue_valid``
   * - ``issue_dup_primary``
     - 3*NU
     - the primary unit (its own slot) of lane *u*'s duplicate, zero when the lane carries none. Reset and loaded with ``issue_dup_valid``

A duplicate lane arrives in RR with ``issue_valid`` clear, and ``pg_exec`` carries ``issue_dup`` into EX1 in ``ex1_dup_reg``, reset and loaded under the hold rule of ``ex1_valid_reg``. The unit's ``execute`` stays clear, so the lane writes no register, predicate or accumulator and never sets its result path, while its operator runs on the operands of its own read ports, muxes and forwarding selects. The operator and path use nets that the fault checker reads (``alu_valid``, ``shift_valid``, ``mac_valid``, ``operand_a_used``, ``operand_b_used``, ``result_selected``, ``writeback_selected``) count duplicates as well as primaries.

Each unit keeps a copy of its operator output for the compare, loaded for primaries and duplicates alike, whatever the predicate:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - loaded at
     - contents
   * - ``check_value``
     - 33
     - end of EX1, ALU or SHIFT operation
     - [32] shifter saturation flag (zero for an ALU operation), [31:0] result. The 32 bits are the unit's result register, which is loaded for every ALU and SHIFT operation and leaves the unit only under ``result_wrote`` or the register write
   * - ``mac_check_value``
     - 73
     - end of EX2, MAC-class operation
     - [72] read-out clamp flag, [71:40] product (MUL, MAC, MSU, MACZ), read-out (ACCRD) or zero (ACCWR), [39:0] accumulate value

The term register of the multiply-accumulate operator is loaded at the end of EX1 for every MAC-class operation, so a duplicate and a primary that is predicated off accumulate the same term. Besides the AND that clears the flag bit of ``check_value`` for an ALU operation, nothing is added to the EX1 operator path.

``pg_dup_compare`` carries each duplicate lane's primary unit, class and bundle address from RR through EX1 and EX2 to EX3, frozen by ``hold`` like the units. In EX2 it compares the ``check_value`` of every ALU or SHIFT duplicate with its primary's, which a NU-way mux selects, and in EX3 the ``mac_check_value`` of every MAC-class duplicate. The cycle's pair and mismatch counts, first mismatch, suspect mask and participant mask are registered at the end of the compare cycle. At an edge with ``hold`` they are registered as zero, because the held pairs stay in their compare stage and are reported at the edge that moves them. ``pg_dup_report`` takes them into the report registers one cycle later and registers ``dup_event`` with them, so the event pulses in the cycle in which MISMATCH first reads set. The halt request comes straight from the compare's registers, in the cycle after the compare.

Counted from the first issue cycle of the pair's bundle in cycles without hold, the steps to a halt are:

.. list-table::
   :header-rows: 1

   * - cycle
     - ALU or SHIFT pair
     - MAC-class pair
   * - 0
     - ID, first issue cycle
     - ID, first issue cycle
   * - 1
     - RR
     - RR
   * - 2
     - EX1, ``check_value`` loaded at its end
     - EX1
   * - 3
     - EX2, compare
     - EX2, ``mac_check_value`` loaded at its end
   * - 4
     - halt request, ``halt_pending_reg`` of ``pg_boundary`` set at its end
     - EX3, compare
   * - 5
     - ID stops at the bundle boundary
     - halt request, ``halt_pending_reg`` set at its end
   * - 6
     -
     - ID stops at the bundle boundary

ID can issue in cycles 1 to 4 (ALU, SHIFT) or 1 to 5 (MAC class), which gives the bound of four and five issue cycles in :doc:`repair`. A hold cycle moves no stage and issues nothing, so it delays the halt without adding an issue cycle.

Ports of ``pg_core`` for duplicated execution:

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``dup_ctrl``
     - in
     - 2
     - DUP_CTRL: [0] ENABLE, [1] HALT. The core ignores ENABLE in test mode
   * - ``dup_clear``
     - in
     - 3
     - one-cycle pulses of the host's DUP_STATUS writes: [0] clear MISMATCH and DUP_SUSPECT, [1] clear HALTED, [2] clear DUP_PARTICIPANTS
   * - ``dup_status``
     - out
     - 2
     - DUP_STATUS [0] MISMATCH, [1] HALTED
   * - ``dup_pairs``, ``dup_mismatches``, ``dup_record``
     - out
     - 32 each
     - DUP_PAIRS, DUP_MISMATCHES, DUP_RECORD
   * - ``dup_suspect``, ``dup_participants``
     - out
     - 3*NU each
     - DUP_SUSPECT, DUP_PARTICIPANTS
   * - ``dup_event``
     - out
     - 1
     - one-cycle pulse: IRQ_STATUS bit 7 and interrupt source 25

The halt request of a mismatch joins the core's halt request inside ``pg_core``, so it does not pass the register block. The testbench's duplication checker (``dv/checkers``) observes these nets of ``pg_core``: the RR packet (``issue_unit_valid``, ``issue_dup_valid``, ``issue_dup_primary``, ``issue_slot``, ``issue_use_a/b``, ``issue_forward_a/b``, ``issue_valid``, ``issue_pc``), the router's first issue cycle ``u_frontend.u_decode.route_first`` with the bundle in ID (``u_frontend.u_decode.id_slot_reg``, ``id_pc_reg``), the state writes (``rf_write_enable``, ``rf_write_load``, ``pred_write_enable``, ``acc_write_enable``), the result path flags ``u_exec.result_wrote``, ``hold``, ``test_mode`` and the fault-map inputs.

Router ports
~~~~~~~~~~~~

``pg_router`` makes the issue decision of the bundle in ID and keeps the split state, so a whole bundle's life can be checked at its ports. Decode feeds it the bundle's operation classes, the static capability registered from IF2, the forwarding candidates of :doc:`pipeline` and the fault map's path bits. Its decision outputs, all but ``slot_pending`` and ``split``, are zero in a cycle without ``advance``. Every slot that ``bundle_valid`` presents must have at least one capable unit, because decode takes unrepairable bundles away before they reach the router.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``advance``
     - in
     - 1
     - ID steps in this cycle (no hold, no external program TCM access, no stop at a bundle boundary)
   * - ``bundle_valid``
     - in
     - 1
     - ID holds a legal bundle without an unrepairable operation
   * - ``interlock``
     - in
     - 1
     - an interlock of :doc:`pipeline` holds the first issue cycle (ignored between issue cycles)
   * - ``delay_only``
     - in
     - 1
     - ROUTER.DELAY_ONLY
   * - ``slot_execute``
     - in
     - NU
     - the slot's operation needs its unit (CALL included, the other control operations and NOPs not)
   * - ``slot_idle``
     - in
     - NU
     - the slot's unit is idle in this bundle
   * - ``slot_load``, ``slot_store``
     - in
     - NU each
     - memory operations
   * - ``slot_register_write``
     - in
     - NU
     - writes a general register other than by a load (condition 4)
   * - ``slot_acc_read``, ``slot_acc_read_index``
     - in
     - NU, 2*NU
     - reads an accumulator (MAC, MSU, ACCRD)
   * - ``slot_acc_write``, ``slot_acc_write_index``
     - in
     - NU, 2*NU
     - writes an accumulator (MAC, MSU, MACZ, ACCWR)
   * - ``static_capable``
     - in
     - NU*NU
     - bit ``s*NU + u``: conditions 1 and 2 hold for slot *s*'s operation on unit *u*
   * - ``slot_forward_a``, ``slot_forward_b``
     - in
     - NU*2*NU each
     - the candidates of each slot's operands, bit ``s*2*NU + q*NU + p`` for producer *p* and path *q*
   * - ``fmap_path``
     - in
     - 4*NU*NU
     - as in the fault map wiring
   * - ``unit_load_previous``
     - in
     - NU
     - the unit issued a load in the previous cycle
   * - ``unit_select``
     - out
     - NU*NU
     - bit ``u*NU + s``: unit *u* executes slot *s*'s operation in this cycle
   * - ``unit_captured``
     - out
     - NU
     - unit *u*'s operation is a delayed one (later issue cycles)
   * - ``slot_capture``
     - out
     - NU
     - first issue cycle: slot *s* is delayed, and its lane captures the operands
   * - ``slot_pending``
     - out
     - NU
     - state: slots still to issue after the first issue cycle
   * - ``split``
     - out
     - 1
     - state: the bundle is between its issue cycles
   * - ``first``
     - out
     - 1
     - the bundle's first issue cycle
   * - ``done``
     - out
     - 1
     - the bundle's last issue cycle, it leaves ID
   * - ``path_wait``
     - out
     - 1
     - the bundle waits for a faulty forwarding path
   * - ``reroute``
     - out
     - 1
     - an operation is rerouted in this cycle
   * - ``unit_capable``
     - out
     - NU*NU
     - bit ``s*NU + u``: conditions 1 to 4 hold for slot *s*'s operation on unit *u* in this cycle (used only by the duplicate choice)

Self-test and execution
~~~~~~~~~~~~~~~~~~~~~~~

While ``test_mode`` is set the core is halted and ``pg_core`` takes the issue packet from the self-test unit instead of decode. The self-test unit drives the same fields with registered outputs, and these in addition:

.. list-table::
   :header-rows: 1

   * - signal
     - dir (at ``pg_exec``)
     - width
     - meaning
   * - ``test_mode``
     - in
     - 1
     - test mode. MAC operations use each unit's private test accumulator T instead of the accumulator file, and write no accumulator
   * - ``test_operand_a``, ``test_operand_b``
     - in
     - NU*32
     - taken in RR instead of the register-file read data, so they pass the register-file input of the read-port muxes in EX1
   * - ``test_acc_load``
     - in
     - 1
     - with the packet: the MAC operations of this packet see ``test_acc_value`` as T in EX2
   * - ``test_acc_value``
     - in
     - 40
     - the value W loaded into T
   * - ``test_observe_select``
     - in
     - 3
     - what each unit reports: 0 ALU, 1 SHIFT, 2 MAC, 3 operand A mux output, 4 operand B mux output
   * - ``test_observe_valid``
     - out
     - NU
     - registered, one cycle after the observed stage (EX1 for ALU, SHIFT and the muxes, EX2 for MAC)
   * - ``test_observe_value``
     - out
     - NU*40
     - the MISR input of :doc:`repair` for the unit's pattern: ``{8'b0, r}``, ``{f, 7'b0, r}``, ``T ^ {8'b0, r} ^ {f, 39'b0}`` or ``{8'b0, v}``

Per-core repair ports of ``pg_core``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``fmap_op``, ``fmap_mux``, ``fmap_path``, ``router_delay_only``
     - in
     -
     - above
   * - ``perf_reroutes``, ``perf_fallback``, ``perf_fallback_unmarked``
     - out
     - 32 each
     - REROUTES, FALLBACK_CYCLES, FALLBACK_UNMARKED
   * - ``selftest_start``
     - in
     - 1
     - pulse, only while the core is halted: run self-test and diagnosis
   * - ``selftest_busy``
     - out
     - 1
     -
   * - ``selftest_done``
     - out
     - 1
     - pulse when the self-test unit has finished, with or without success
   * - ``diag_done``
     - out
     - 1
     - level: the fault map words and the defect record (MARKER last) were written and answered OKAY
   * - ``selftest_cycles``
     - out
     - 32
     - SELFTEST_CYCLES
   * - ``guard_start``
     - in
     - 1
     - pulse: write and read back the defect record MARKER, read bundle 0 of the own program TCM, and on success write the two KEY words
   * - ``guard_done``
     - out
     - 1
     - pulse
   * - ``guard_port_pass``
     - out
     - 1
     - level: every guard access answered OKAY with the expected data and both KEY writes were accepted
   * - ``m_test_*``
     - initiator
     - cluster bus
     - the self-test unit's bus port, joined with the transfer controller and the engine at the core's repair port

Engine ports
~~~~~~~~~~~~

``pg_engine`` sits beside each core's transfer controller in ``pg_cluster`` (``g_core[k].u_engine``). It reads the target core's fault map as bus reads of FMAP_OP, FMAP_MUX and FMAP_PATH_c from the register block, and takes the target's operator mix from the cluster parameter.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``start``
     - in
     - 1
     - pulse: rebind bundles 0 to ``length-1`` of core ``target``'s program TCM with that core's fault map
   * - ``target``
     - in
     - 3
     -
   * - ``length``
     - in
     - 11
     - bundles, at most PTCM_DEPTH
   * - ``busy``, ``done``, ``error``
     - out
     - 1 each
     - ``done`` is a pulse, ``error`` a level until the next start (a bus error answer)
   * - ``progress``
     - out
     - 1
     - pulse for every finished bundle, for the coordinator's watchdog
   * - ``marked``, ``cycles``
     - out
     - 32 each
     - ENGINE_MARKED and ENGINE_CYCLES of the last run
   * - ``kat_start``, ``kat_done``, ``kat_pass``
     - in, out, out
     - 1 each
     - the known-answer check, a pulse, a pulse and a level
   * - ``m_*``
     - initiator
     - cluster bus
     - joined at the repair port

Repair port
~~~~~~~~~~~

``pg_repair_port`` joins the transfer controller, the self-test unit and the engine of core *k* (clients 0, 1 and 2) onto crossbar initiator NUM_CORES + *k*. It grants one client at a time and changes the grant only between bursts when the granted client has no response outstanding and no request waiting for ready, so responses need no routing table. When another client requests at such a point, the grant moves to the next requesting client in round-robin order, and the granted client's request is held back in that cycle. The port passes the host-rights bit of the granted client (``s_req_host``) beside the request as ``m_req_host``, and the firewall of crossbar initiator NUM_CORES + *k* checks each request with that bit. The bit comes from the grant register and a registered client flag, so it reaches the firewall no later than the request address. It reports ``progress`` to the coordinator's watchdog one cycle late, for a request or response beat handed over at the port and for ``axi_wait``. The AXI4 manager raises ``repair_wait`` of core *k* one cycle after a request with ID 8 + *k* was held on AR, AW or W with ready low, and ``axi_wait`` is that bit. A request that waits for ready anywhere else is not reported.

Coordinator, register block and firewall
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - width
     - meaning
   * - ``selftest_start``, ``guard_start``
     - coordinator, cores
     - NC
     -
   * - ``selftest_done``, ``diag_done``, ``guard_done``, ``guard_port_pass``
     - cores, coordinator
     - NC
     -
   * - ``engine_start``, ``engine_target``, ``engine_length``, ``engine_kat_start``
     - coordinator, engines
     - NC, 3*NC, 11*NC, NC
     -
   * - ``engine_busy``, ``engine_done``, ``engine_error``, ``engine_progress``, ``engine_kat_done``, ``engine_kat_pass``
     - engines, coordinator
     - NC each
     -
   * - ``repair_progress``
     - repair ports, coordinator
     - NC
     -
   * - ``xfer_abort``
     - coordinator, transfer controllers (``abort``)
     - NC
     - one-cycle request from a register. The controller stops issuing in the cycle it arrives
   * - ``xfer_aborted``
     - transfer controllers (``event_aborted``), coordinator
     - NC
     - one-cycle pulse that answers every abort request once it is complete: nothing issued, no response owed. An idle controller answers in the cycle after the request
   * - ``xfer_status_aborted``
     - transfer controllers (``status_aborted``), register block
     - NC
     - STATUS.ABORTED of each XFER_k block
   * - ``repair_cfg``
     - register block, coordinator
     - 2
     - REPAIR_CFG
   * - ``barrier_limit``, ``watchdog_limit``
     - register block, coordinator
     - 32 each
     -
   * - ``class_healthy``
     - register block, coordinator
     - 4*NC
     - DEFECT[3:0] of each core, from its fault map and mix
   * - ``fmap_empty``
     - register block, coordinator
     - NC
     - core *k*'s FMAP_OP, FMAP_MUX and FMAP_PATH_c words are all zero
   * - ``key_done``
     - register block, coordinator
     - NC
     - pulse: the second KEY word followed the first from core *k*'s repair port
   * - ``repair_ctrl_selftest``, ``repair_ctrl_rebind``
     - register block, coordinator
     - NC each
     - pulses of REPAIR_CTRL, already checked against the access rules
   * - ``rebind_length``
     - register block, coordinator
     - 11*NC
     - REBIND_LEN
   * - ``defect_flags``
     - coordinator, register block
     - 4*NC
     - DEFECT[11:8] of each core: DIAG_DONE, KAT_PASS, PORT_PASS, GUARD_PASS
   * - ``repair_status``
     - coordinator, register block
     - 4*NC
     - REPAIR_STATUS
   * - ``host_run``
     - coordinator, debug module
     - NC
     - a self-test or rebinding that REPAIR_CTRL started holds core *k*. It rises in the cycle in which ``pg_coord_local`` takes the ``repair_ctrl_*`` pulse, so a command that the debug module checks in that cycle is refused, and falls with REPAIR_STATUS.BUSY. While it is high, the debug module ends RESUME, STEP, REG_READ and REG_WRITE of the core with ERROR
   * - ``debug_hold``
     - debug module, coordinator
     - NC
     - a RESUME, STEP, REG_READ or REG_WRITE holds core *k*, from the cycle after the debug module checks it until it completes. After a ``jtag_trst_n`` abort a register access still holds the core until ``dbg_reg_done``. The bit comes from the debug module's state register, so the two signals form no combinational loop. ``pg_coord_local`` takes a ``repair_ctrl_*`` pulse only while the core is halted and not running, no start of its own is in flight and this bit is low, and drops a start request that meets a pulse it takes (the register block never gives both in one cycle)
   * - ``coord_status``
     - coordinator, register block
     - 16
     - COORD
   * - ``task_state``
     - coordinator, register block
     - 4*NC
     - TASK_STATE of task *t*: PROGRESS in bits 2:0, UNASSIGNED in bit 3
   * - ``remap_write``, ``remap_task``, ``remap_value``
     - coordinator, register block
     - 1, 3, 3
     - REMAP entry written at the end of a task rebinding
   * - ``entry_write``, ``entry_value``
     - coordinator, register block
     - NC, 10*NC
     - ENTRY register written at release
   * - ``boot_running``
     - coordinator, firewall and register block
     - 1
     -
   * - ``rights_local``, ``rights_own_ptcm``, ``rights_master``
     - coordinator, firewall
     - NC each
     - the rights of repair port *k* (:doc:`interface`): own FMAP before the report, own program TCM after guard and key, every program TCM in the global phase
   * - ``rights_host``
     - coordinator, repair port *k* (engine client)
     - NC
     - a rebinding that the host started through REPAIR_CTRL runs on engine *k*
   * - ``client_req_host``
     - cluster, repair port *k* (``s_req_host``)
     - 3*NC
     - the client's requests carry the host's rights: the transfer controller while a chain started through XFER_k CTRL is busy, the engine with ``rights_host``, the self-test unit never
   * - ``fw_refused``, ``fw_address``, ``fw_initiator``
     - crossbar, register block
     - 2*NC+2, 32, 5
     - bit *i*: initiator port *i* had a write refused in this cycle. Address and AXI-numbered initiator of the lowest such port, for FW_ADDR and FW_INFO

The coordinator samples ``diag_done`` in the cycle after the ``selftest_done`` pulse, and ``engine_kat_pass`` and ``guard_port_pass`` two cycles after the later of ``engine_kat_done`` and ``guard_done``, so each level must be valid by then. The ``key_done`` pulse must come no later than that cycle. An engine must drop ``engine_error`` in the cycle after it takes ``engine_start``, because the coordinator ignores the error level only in the cycle of the start. The coordinator holds ``engine_target`` and ``engine_length`` after a start, and keeps a direct transfer request unchanged until ``xfer_direct_ready`` takes it. A request is withdrawn untaken only when its core is stopped at the barrier or its master loses the role. The coordinator then sends ``xfer_abort`` to that controller one cycle later, so a request taken in the last cycle it was offered is aborted too. It sends no abort to a controller whose previous abort is still unanswered.

Interrupts and debug
--------------------

The interrupt controller (``pg_irq``) and the debug module (``pg_debug`` on the ``clk`` side, with its TCK side beside ``pg_tap``) reach each core through the ports below. Their register and TAP views are specified in :doc:`interface`. CTRL.HALT of the register block and the debug module's HALT share the core's ``core_halt_req``, which ``pg_cluster`` forms as their OR. The debug module and the coordinator also exchange ``host_run`` and ``debug_hold``, which are listed with the coordinator's signals above.

Interrupt ports of ``pg_core``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - ``irq_valid``
     - in
     - 1
     - an interrupt is offered, from a register of ``pg_irq``, and withdrawn in a cycle in which another core takes the same source
   * - ``irq_source``
     - in
     - 5
     - the offered source
   * - ``irq_take``
     - out
     - 1
     - registered pulse, the core took the source in ``irq_take_source`` in the cycle before
   * - ``irq_take_source``
     - out
     - 5
     - the source taken

The core registers the offer at its input and decides at an eligible boundary in ID from the registered copy, so ``irq_take`` and ``irq_take_source`` in cycle *t+2* name the source offered in cycle *t*. :doc:`pipeline` (Exceptions, interrupts and halts) gives the cycles in which EPC, CAUSE and the interrupt mask are written. ``pg_irq`` clears the pending bit of ``irq_take_source`` in the cycle it sees ``irq_take`` and offers the next source no later than two cycles after that. The mask keeps a stale offer from being taken in between, because it is set from the take until a RETI takes effect, at least five cycles later. An assertion in the interrupt checker fails when a core takes a source that was not pending when it was offered.

Interrupt controller
~~~~~~~~~~~~~~~~~~~~

``pg_irq`` holds IRQ_STATUS, IRQ_ENABLE, the route registers and the pending bits. The register block passes it every register write and the beat address of every access, and takes its read data for beats 0x060 to 0x06F and its IRQ_STATUS and IRQ_ENABLE bits for beat 0x001. The register block itself is ``pg_regs``, which arbitrates the host and the crossbar and holds the global registers, the task registers and REMAP. The CORE_k and XFER_k blocks are in ``pg_core_regs`` and the REPAIR_k blocks with the repair and refusal registers in ``pg_repair_regs``, both below ``pg_regs``.

Delivery takes two register stages. The first registers, for each core, the sources that will be pending in the next cycle, have ENABLE set, name a task below NUM_CORES whose REMAP entry is this core, and find the core running. The second picks the highest PRIORITY among them, the lowest source on a tie, into the offer register. An event is therefore offered two cycles after its pulse, and a route, enable, remap or running change reaches the offer two cycles after it is made. The pick leaves out the sources that a core takes in the same cycle, and a source still offered to another core, which happens for one cycle after a remap moves its task. The old core can still take the source two cycles after its last offer, which is the first cycle in which the new core's offer register holds it, so ``irq_valid`` of a core is low in a cycle in which another core takes the offered source. A source is therefore taken once for each event.

The cluster events reach ``pg_irq`` as one-cycle pulses:

.. list-table::
   :header-rows: 1

   * - source
     - signal
     - from
   * - 16, 17, 18
     - ``event_boot_done``, ``event_boot_error``, ``event_tasks_ended``
     - coordinator
   * - 19
     - ``core_exception``
     - decode of each core, for an illegal bundle or an unrepairable fault
   * - 20
     - ``ecc_uncorrectable``
     - data TCM of each core
   * - 21
     - ``bus_error``
     - load-store unit of each core, for an error response to a remote access
   * - 22
     - ``fw_event``
     - refusal log of the register block, one cycle after the refusal
   * - 23, 24
     - ``event_done``, ``event_error`` with ``chain_mode``
     - transfer controller of each core. ``chain_mode`` is high from the start of a descriptor chain until the next direct request, so it still names the run that ended in the cycle of its event

The bound checker ``pg_irq_checker`` compares the pending bits every cycle with the events, takes and host clears of the cycle before, and checks each offer against the pending bits and routes of the two cycles before it, the offer of the best eligible source once the routes and eligible sources have held for three cycles, that no source is offered again two cycles after its take without a new event, that no source is taken twice for one event, and that a core takes only the source that ``irq_valid`` and ``irq_source`` offered it two cycles before the take.

Debug ports of ``pg_core``
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - width
     - meaning
   * - ``dbg_resume``
     - in
     - 1
     - pulse, continue from the kept state. Ignored unless the core is halted
   * - ``dbg_step``
     - in
     - 1
     - pulse, issue one bundle from the kept state and halt again. Ignored unless the core is halted
   * - ``dbg_bp_enable``
     - in
     - 4
     - breakpoint enables, static while the core runs
   * - ``dbg_bp_addr``
     - in
     - 4 x 10
     - breakpoint bundle addresses
   * - ``dbg_halt_reason``
     - out
     - 2
     - reason of the last halt (``PG_HALT_*``), valid while halted
   * - ``dbg_bp_hit``
     - out
     - 2
     - breakpoint that caused the last halt
   * - ``dbg_pc``
     - out
     - 10
     - the bundle address the core resumes at, valid while halted
   * - ``dbg_reg_valid``
     - in
     - 1
     - pulse, a register access. Sent only while the core is halted, and not again before ``dbg_reg_done``
   * - ``dbg_reg_write``, ``dbg_reg_space``, ``dbg_reg_index``, ``dbg_reg_wdata``
     - in
     - 1, 3, 6, 32
     - the access, held from ``dbg_reg_valid`` until ``dbg_reg_done``
   * - ``dbg_reg_done``
     - out
     - 1
     - pulse, one to four cycles after ``dbg_reg_valid``
   * - ``dbg_reg_error``, ``dbg_reg_rdata``
     - out
     - 1, 32
     - valid with ``dbg_reg_done``. Error for an index outside the space or a core that is not halted

``pg_core`` passes spaces 0 to 3 to ``pg_exec`` and answers space 4 from the front end. ``pg_exec`` has the port ``dbg_valid``, ``dbg_write``, ``dbg_space`` (2 bits, spaces 0 to 3), ``dbg_index``, ``dbg_wdata`` and ``dbg_rdata``, where ``dbg_rdata`` is registered and valid in the cycle after ``dbg_valid``, and a write takes effect at the edge that ends the ``dbg_valid`` cycle. It reads general registers through the control read port and accumulators through unit 0's accumulator read index, and writes through unit 0's write ports, which are idle while the core is halted.

The debug module keeps the breakpoint registers and delivers commands to the cores. Its crossbar initiator is port ``2*NUM_CORES+1`` with the AXI ID 17. The two clock domains meet in a four-phase handshake whose request and acknowledge pass through two-register synchronizers (``pg_sync`` on the ``clk`` side, ``pg_sync_async_reset`` on the TCK side, which ``jtag_trst_n`` resets asynchronously), and whose command and result registers hold still while the other side samples them. The result registers have no reset. A posted flag marks a result written for the request that is still up, and ``rst_n`` leaves the flag unchanged, so when the clock side leaves ``rst_n`` with that request still up it acknowledges the result again instead of writing ERROR over it. ``jtag_trst_n`` clears the flag through a plain two-register synchronizer on ``clk`` (``pg_sync``), which ``rst_n`` does not reset. Each side takes the other's command or result words at its first edge that sees the synchronized request or acknowledge, so the constraints bound the delay of each word group to one period of its capturing clock.
