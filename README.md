# Pergola-DSP

Pergola-DSP is a cluster of VLIW DSP cores written in Verilog-2005. Each core issues one bundle of six 32-bit operations per cycle (two to eight in general) through a seven-stage pipeline, and the cluster runs from one 400 MHz clock on the ASAP7 reference flow. The cluster boots itself from a task table in external memory: it loads every core's program and data over a 128-bit AXI4 manager and releases the cores at their entry bundles.

The cluster finds permanent datapath faults at boot and works around them. A self-test unit in every core drives each operator, read-port mux and forwarding path through the real pipeline and writes the core's fault map. A fault-aware router in decode keeps every operation away from faulty elements in the same cycle, by rerouting one operation to an idle unit or splitting the bundle. A program rebinding engine rewrites each program image once so that the router has little left to do, and a repair coordinator elects a repair master that repairs the cores that could not repair themselves and moves their tasks to spare cores. The repair method is specified in `doc/repair.rst`.

```
                     s_axil (host)                     jtag
                          |                              |
              +-----------+-----------+            +-----+-----+
              | register block, repair|            |    TAP    |
              | coordinator, host port|            | TCK side  |
              +-----------+-----------+            +-----+-----+
                          |                              | handshake
                          |                        +-----+-----+
                          |                        |   debug   |
                          |                        +-----+-----+
                          |                              |
   +----------------------+------------------------------+--------+
   | crossbar, 128 bits, region firewall, address map, remap table|
   +-----+--------------+-----------------+--------------+--------+
         |              |                 |              |
   +-----+-----+  +-----+-----+     +-----+-----+  +-----+--------+
   |  core 0   |  |  core 1   | ... | core N-1  |  | AXI4 manager |--> m_axi
   | + transfer|  | + transfer|     | + transfer|  +--------------+
   | + engine  |  | + engine  |     | + engine  |
   +-----------+  +-----------+     +-----------+

   core: program TCM -> IF1 IF2 ID (router) -> RR -> EX1 EX2 EX3 (six units,
         forwarding network) -> two load-store units -> data TCM, 4 SECDED banks
         self-test unit with one MISR per unit, fault map from the register block
```

## Features

- Bundle-sequential VLIW instruction set of its own (`doc/isa.rst`): ALU, shifter with saturation, 16x16 multiply-accumulate into four 40-bit accumulators with rounding and saturating read-out, byte, halfword and word loads and stores, predication of every operation, branches with two exposed delay slots, call and return, two nested zero-overhead loops, precise illegal-bundle exception.
- Pipeline IF1 IF2 ID RR EX1 EX2 EX3 with result and write-back forwarding per unit, every interlock decided in decode, and a full-pipeline hold for later events (`doc/pipeline.rst`).
- Register file of 32 or 64 registers with two read ports and one write port per unit, operator mix per unit and per core as a parameter.
- 64 KB data TCM per core in four word-interleaved banks with Hsiao SECDED, merge buffers for sub-word stores, hardware initialisation after reset, and an external port with a guaranteed slot (`doc/memory.rst`).
- Program TCM of 1024 bundles per core with an external port.
- Crossbar over all TCM windows, the register block and external memory, with task windows through the remap table; AXI4 manager with bursts and several IDs; AXI4-Lite host port with a window into the cluster map (`doc/interface.rst`).
- Descriptor-driven transfer controller per core and a boot coordinator that fetches the task table and loads every core.
- Fault map per core with a bit per operator, read-port mux and forwarding path (`doc/fault_model.rst`), written by diagnosis or by the host.
- Fault-aware router in decode: static capability in IF2, same-cycle reroute of one operation to an idle unit, split bundles over as many issue cycles as needed with operands captured at the original read, memory and accumulator order kept, waits for faulty forwarding paths, delay-only mode, and a precise exception for an operation that no unit can run (`doc/repair.rst`).
- Self-test and diagnosis: 37 sessions of corner and pseudo-random patterns through the pipeline, a 40-bit MISR per unit, expected signatures from a table generated from the reference model, and a defect record in the top 256 bytes of each data TCM.
- Program rebinding engine per core: breadth-first search of the rebinding graph with rotations, forwarding and interlock checks against the previous bundles as rewritten, no exchange of two stores, fallback marks for bundles it cannot fix, and a known-answer check for the guard.
- Repair coordinator: local phase on all cores in parallel (self-test, guard with key sequence, class check, load, rebinding), barrier with a time limit, election of a repair master, foreign repair of declined cores, task rebinding to a spare core or a swap partner, a progress watchdog with re-election, and release with each core's ENTRY written.
- Region firewall in every crossbar initiator and on the host's register path, with repair privileges granted by the coordinator and refusals logged in FW_ADDR and FW_INFO.
- Interrupt controller with 32 sources (the `irq_in` lines and nine cluster events), a route per source to a task and so through the remap table to its core, 16 priorities, and a registered offer to each running core. A core takes an interrupt at a bundle boundary outside delay slots and never between the issue cycles of a split bundle, with EPC, CAUSE, a mask until RETI and a vector per source.
- IEEE 1149.1 TAP with IDCODE, BYPASS and a debug access register: halt, resume and single step of each core, four bundle-address breakpoints per core, register access of a halted core, and cluster memory access as a crossbar initiator, all across a four-phase handshake to the core clock (`doc/interface.rst`).

Parameters: NUM_CORES 1 to 8, NUM_UNITS 2 to 8, NUM_REGS 32 or 64, UNIT_OPS (all zero selects the default mix). The register header for software is `include/pg_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, file list `rtl/pg_cluster.f` (core alone: `rtl/core/pg_core.f`) |
| `dv/` | reference model (`dv/model`), top-level testbench and tests (`dv/tb`, `dv/tests`), unit testbenches (`dv/unit`), bound checkers (`dv/checkers`), mutants (`dv/mutants`) |
| `doc/` | the specification, in reStructuredText, starting at `doc/index.rst` |
| `syn/` | timing constraints and the timing report script |
| `tools/` | everything that names the installed tools, with their versions (`tools/README.rst`) |

## Running

The test command, which CI runs, is

```
make -j"$(nproc)" ci
```

It runs `lint` (Verilator -Wall and slang on the four shipped builds), `elab` (the synthesis read check for latches, combinational loops, undriven and multiply driven nets on the four builds) `test` (unit testbenches and the top-level suite at the four builds) and `mutants-ci` (every row of the mutant table on its one catching test, or its recorded proof). Single runs are `make test-RUN-CONFIG` (for example `make test-random2-maximal`) and `make unit-lsu-1`. `make mutants` runs the whole mutant table and `make mutants-proofs` its equivalence proofs. Rows for newly landed lines are drawn with `python3 dv/mutants/mutants.py draw N --files FILE... --since REV`, committed, and then given their cheapest killing test with `make mutants-pick ROWS="ID..."`.

Outside CI:

| target | what it does |
|---|---|
| `make synth-core`, `make synth-engine`, `make synth` | synthesis of one core, of one engine, and of the whole default cluster, timed at the ASAP7 slow corner at 2.5 ns (`syn/`) |
| `make formal` | proofs of the router's properties at two, three and four units, and of the static capability at two to eight units (`dv/formal`) |
| `make perf` | the kernels at the default build, fault-free and under every single operator fault with a twin, after engine repair and delay-only |
| `make boot-repair-cycles` | full boot repair with one operator fault on every core, at four and eight cores |
| `make test-repair` | every self-test, boot-repair and firewall run at every build (`dv/tests/repair_tests.txt`) |
| `make diagnosis` | localization of collapsed stuck-at faults in the synthesized unit operators by the self-test patterns, with kyupy (installed when missing) |
| `make coverage` | line and branch coverage of `rtl/` from the top-level runs under Verilator at the builds of `COV_CONFIGS` (the default build unless set), with the exclusions of `dv/coverage/exclusions.tsv`; fails when a run fails or either figure is under 90% |
| `make selftest-signatures` | regenerates the expected-signature table `rtl/core/pg_selftest_signatures.v` from the reference model |

The four shipped builds are default (4 cores, 6 units, 64 registers), minimal (1, 2, 32), maximal (8, 8, 64) and heterogeneous (3 cores, 4 units, 32 registers, core 1 with a single multiplier).

## Measured results

| measure | result | target | make target |
|---|---|---|---|
| top-level runs passing (directed, review, router, kernel, repair, interrupt, debug and OpenOCD tests, three random and four random-fault seeds, at up to four builds) | 224 of 224 | all | `make test` |
| unit testbench runs passing | 27 of 27 | all | `make unit` |
| whole CI run on 8 cores (lint, design read, unit and top-level tests, mutants of the units in CI), fresh clone | 34 minutes | ten minutes | `.ci/run` |
| mutants (68 one-line faults in 19 units, every row in CI on its one catching test or its recorded proof) | 54 killed, 11 proved equivalent at reduced sizes or with submodules cut out (M03, M23, M24, M25, M27, M60, M62, M72, M77, M82, M83), 2 survived and waived (M01, M55), 1 open and listed as known (M76). M61 left the table when the proof of its row led to the removal of its line. Killed, proved, waived and open by unit: frontend 3, 1, 0, 0; exec 5, 1, 1, 0; lsu 7, 0, 0, 0; interconnect 4, 0, 0, 0; boot 12, 3, 1, 0; router 3, 1, 0, 0; selftest 0, 1, 0, 0; engine 3, 0, 0, 0; repair 1, 0, 0, 0; interrupts 3, 0, 0, 0; debug 1, 0, 0, 0; boundary 4, 0, 0, 0; TAP 1, 1, 0, 0; synchronizers 1, 0, 0, 0; FIFO 2, 0, 0, 0; RAM wrapper 0, 1, 0, 1; core registers 2, 0, 0, 0; engine known-answer table 2, 0, 0, 0; top levels 0, 2, 0, 0. `make -j2 mutants-ci` on a fresh build folder took 7 min 9 s and 614 s of CPU (user and system), with the 21 catching tests run without a mutant and every recorded proof taken over, on a shared 8-core machine | every row killed or proved, at most two waived | `make mutants-ci` |
| fault-free boot with self-test, 4 cores, BOOT_CYCLES | 17,396 cycles | none by itself | `make test-boot_cycles-default` |
| self-test and diagnosis of one core, default build, SELFTEST_CYCLES | 12,665 cycles | within the boot-repair budget | `make unit-selftest-1` |
| collapsed stuck-at faults of the synthesized ALU, shifter and MAC localized to operator and unit by the self-test patterns | 12,877 of 14,070 (91.5%): ALU 90.7%, shifter 83.8%, MAC 95.8%. 932 faults sit on cell inputs that synthesis tied to another input of the same gate and 77 on gates that reach no output, so no pattern set can pass 92.8% on these netlists | 98% | `make diagnosis` |
| line and branch coverage of `rtl/`, minimal build, 42 runs under Verilator | lines 90.1% (1,243 of 1,380), branches 89.5% (1,705 of 1,906), no exclusion | 90% each | `make coverage COV_CONFIGS=minimal` |
| router properties (each operation issues once, no faulty operator, mux or path, load and store order, no store exchange, accumulator order, bound of 2*NUM_UNITS+1 cycles in ID, one cycle with an empty map, reroutes by mode) | 36 of 36 proved by PDR (unbounded) at two, three and four units, and the static capability at two to eight units in 9 of 9 | all proved | `make formal` |
| engine, 1024-bundle image with one multiplier fault | 6,327 to 6,752 cycles at two to eight units (6,671 at six, 6,604 at eight) | under 16,000 at six units | `make unit-engine` |
| full boot repair with self-test and rebinding, one operator fault on every core, 900-bundle images, BOOT_CYCLES from reset release | 32,333 cycles with 4 cores, 40,800 with 8 cores (maximal build) | 200,000 cycles for 4 cores | `make boot-repair-cycles` |
| one core with router and self-test, default build, slow corner, 2.5 ns, synthesis without wires | worst setup slack +208 ps, 94,180 cells | no negative slack | `make synth-core` |
| one core, worst path by stage (endpoint group), slack | IF1 +287, IF2 +339, ID +399, ID boundary registers +380, RR +1062, EX1 +208, EX2 +254, load-store unit +403 ps | no negative slack | `make synth-core` |
| whole default cluster (4 cores, 6 units), slow corner, 2.5 ns, synthesis without wires | worst setup slack +208 ps (EX1 of core 2), 633,871 cells of which 97,275 registers and 48 RAM macros, no unit negative. Worst hold slack -19 ps, from the `m_axi_bresp` input into its skid register, with ideal clocks and before any hold fixing | no negative slack | `make synth` |
| whole default cluster, worst setup slack per unit (endpoint group) | core stages: IF1 +224, IF2 +249, ID +254, ID boundary registers +297, RR +1,028, EX1 +208, EX2 +245, load-store unit +500. Self-test units +1,013, crossbar +838, AXI4 manager +1,296, host port +1,357, register block +1,175, interrupt controller +681, coordinator +1,025, transfer controllers +474, repair ports +1,381, engines +950, TAP +5,763 and debug TCK side +19,360 (20 ns TCK), debug clk side +1,011 ps | no negative slack | `make synth` |
| one engine, 6 and 8 units, slow corner, 2.5 ns, worst setup slack | +955 ps, 17,357 cells; +571 ps, 25,300 cells | no negative slack | `make synth-engine` (`ENGINE_UNITS=8` for 8 units) |

The timing figures are from synthesis with ideal clocks and no wires. Place and route has not been run.

Kernels at the default build (`make perf`, rows of `build/perf/kernels.txt`): cycles of the whole program on one core, fault-free, and the worst single operator fault that has a twin in the core, after engine repair (REPAIR_CFG.REBIND, reroute and split) and with the delay-only router without rebinding. FALLBACK_UNMARKED is zero in every case, and an empty fault map adds no cycle.

| kernel | loop body, slots used, bound | fault-free | worst after engine repair | worst delay-only | 15% target |
|---|---|---|---|---|---|
| FIR, 16 taps, 64 outputs | 16 bundles, 84 of 96, accumulators | 297 | 357 (+20.2%, any MAC) | 553 (+86.2%, MAC of units 0 to 3) | missed for the five MAC faults |
| FIR, 32 taps, 64 outputs | 32 bundles, 156 of 192, accumulators | 573 | 633 (+10.5%, any MAC) | 1,085 (+89.4%, MAC of units 0 to 3) | met |
| FFT, 32 radix-2 butterflies | 8 bundles, 42 of 48, load-store units | 149 | 180 (+20.8%, shifter of unit 0 or 2) | 214 (+43.6%, ALU of unit 1) | missed for two shifter faults |
| 2-D DCT, four 8x8 blocks | 22 bundles, 126 of 132, issue slots (twice) | 760 | 825 (+8.6%, ALU of unit 5) | 1,400 (+84.2%, MAC of unit 0 or 1) | met |

Both misses come from bundles that no permutation can place, whatever the placement of the bundle before them, so the engine marks them and the router issues each in two cycles. In the 16-tap FIR, four read-out bundles of the 16-bundle body hold five MAC-class operations, one more than the four healthy MAC units can take. In the FFT, two bundles of the 8-bundle body hold two shifts. With the shifter of unit 0 or 2 faulty, the second shift can only go to unit 5, which the multi-cycle rule keeps from writing a register in the cycle after a load, and the bundle before holds two loads, so one of them is always on unit 5. The 32-tap FIR has the same four split bundles in a body twice as long.

## Known issues

| item | reason |
|---|---|
| self-test localization | `make diagnosis` localizes 91.5% of the collapsed stuck-at faults of the synthesized unit operators, against the target of 98%, after a second pattern set that applies every operand form and walk patterns. 932 faults on cell inputs that synthesis tied to another input of the same gate and 77 on gates that reach no output cap any pattern set at 92.8% on these netlists, so the target needs a synthesis of the operators that does not tie inputs |
| kernel performance | after engine repair the 16-tap FIR takes 357 cycles (+20.2%, any MAC fault) and the FFT 180 cycles (+20.8%, shifter of unit 0 or 2), against the 15% target (`make perf`). Their marked bundles have no legal permutation (above), so no rebinding that keeps every bundle a permutation of its input can meet the target in these cases |
| mutants | M76, in the RAM wrapper's macro branch, survives every test, because that branch is read only by synthesis and both testbenches reach the data TCM array by a backdoor path that it does not have. It is listed in `dv/known_failures.txt`. M01 and M55 are waived, each with its reason in `dv/mutants/mutants.tsv`. The proofs of M25, M72, M82 and M83 show lines that no observation depends on and that are still in the RTL: the reset of `ex1_pred_write_reg` in `pg_scoreboard.v`, the reset value of the halted flags in the TAP side's synchronizer (`pg_debug_tck.v`), the reset of `access_done_reg` in `pg_core.v`, and the first assignment in `default_ops` of `pg_cluster.v`, which the loop overwrites. The producer mask of the self-test's path-session forward selects (M61) was removed after the proof of M61 showed that only the producer's own write can hit them, and the self-test unit and top-level runs pass without it, but the equivalence proof of the removal itself did not finish within 3,300 s of PDR |
| CI time | a CI run on a fresh clone takes 34 minutes on 8 cores against the aim of ten, after the interrupt, debug and OpenOCD tests were added (224 top-level runs, 27 unit runs, 50 mutant rows). Every top-level run loads the compiled model of its configuration, each mutant row compiles its tree once and shares make's job slots, and the longest runs start first. The boots and long programs of the maximal build and the mutant rows that run whole tests remain the longest parts |
| transfers of a stopped core or a replaced master | a transfer stopped at the barrier, or one of a master that lost its role, is not aborted, so its writes to data TCM below 0xFF00 can still land |
| engine at basic-block entries | the first and third bundles of a loop body are rebound for the conservative case, but at a branch target the engine takes the bundles before it in address order, so the router may add waits there |
| delayed MFSR | an MFSR of CYCLE that a split bundle delays returns the cycle count of its own issue cycle |
| testbench under Verilator | the coverage build compiles the top-level testbench at -O0 in its own step, and the 42 runs of the minimal build pass under Verilator. The default build compiles there too, and `isa_alu` and `smoke` pass, but its full set of coverage runs has not been made. `make test-verilator` still builds at Verilator's -Os |
| line and branch coverage | 89.5% of the branch points and 90.1% of the line points at the minimal build against 90% (`make coverage COV_CONFIGS=minimal`), the other builds not measured. Five of the 16 cover properties are not reached, and most cover points of the test plan are not written as cover properties yet. `make coverage` is not part of `make ci`, because it misses the target and would take about as long again as the rest of CI |
| TCK rate | the specification gives no TCK limit, and the cluster constraints assume a 20 ns TCK |
| router checks in tests | `router_empty_map` learns its cycle constant from the runs, and the DR-5 cases check only that the split adds a cycle |
| place and route, equivalence checking, gate-level simulation | not run yet |
