Calamansi-FCE
=============

The ``ID`` register reads 0xCA1F0100 (device 0xCA1F, version 1.0). This tree is not yet release 1.0. Every feature is built and no data corruption or hang is known, but these release checks are still open: ``make pnr`` over the whole engine (five units and the top assembly have no finished layout), the gate-level test and the reset check from X on the final netlist, and one full ``make coverage`` run.

Calamansi-FCE is a receive flow classification engine for one 200 GbE port, written in SystemVerilog. It takes the first 128 bytes of every frame, one header per cycle at 384 MHz, and returns an action index, a 7-bit RSS queue and an exception code per packet handle. A 4-way, 2,048-entry flow cache carries most lookups. Misses are searched in a 4,096-rule ternary rule store organized as 16 mask groups (tuple space search), and rules can be inserted and deleted over APB4 while traffic runs.

```
 hdr_* --> cal_parser --> cal_hash --> cal_flow_cache (D) -----------------> cal_result_arb --> res_*
           S0 .. S7       S8, S9        |    ^      |   \                    ^   ^   ^   |
                                        |    |      |    +-- D handshake     |   |   |   | first
                                 alloc, |    | fill |        cal_frag_table -+   |   |   | fragment
                                 merge  v    |      v search  256 series,  <-----|---|---+ write-back
                                 cal_miss_tracker <--- cal_rule_search  parked   |   |
                                 32 entries, pool      store, actions   and D    |   |
                                        |                               results -+   |
                                        +------------- released results -------------+

 APB4 <--> cal_regs --> cal_update_ctrl --> cal_rule_search, cal_flow_cache (pending rule, scrub)
```

Features
--------

- Parser for Ethernet with two VLAN tags, IPv4 with options, IPv6 with up to four extension headers and the Fragment header, TCP, UDP, VxLAN and NVGRE, with the inner headers parsed by the same logic. Every header start is decoded in parallel, so the parse fits seven stages.
- Per-port key profile (outer 5-tuple, inner 5-tuple plus VNI or VSID, L3 only) and RSS field set, both chosen at run time and sampled per header.
- Toeplitz RSS with a 40-byte key and a 128-entry indirection table, double-buffered with per-copy header counts. The cache set index is a second Toeplitz hash of the whole 328-bit key.
- Flow cache of 512 sets by 4 ways in single-port RAMs banked by set parity, way state and tree pseudo-LRU in flops, installs and fills on the free bank.
- Miss tracker with 32 misses in flight and a 64-packet merge pool. Later packets of a missing flow merge and leave in order behind it.
- Rule search over up to 16 mask groups in two hashed single-port banks, one group probe per cycle, interleaved searches, early stop on group priority bounds, two-level relocation on insert.
- Rule insert, delete and group mask commands with status codes, and an epoch-based update sequence.
- APB4 registers and 64-bit counters (hits, misses, merges, fills, evictions, exceptions, fragment timeouts, headers, results, searches, probes, stall cycles) with a high-word latch per counter and preload by write. The C register header is ``include/cal_fce_regs.h``.
- Fragment table beside the flow cache at D: 256 series in 64 sets of 4 ways keyed by the 38-byte series key and the tunnel scope, 8 byte ranges per series, 64 parked fragments released in acceptance order, first-fragment result and exception write-back, timeouts with a sweep. Series words and first-fragment results are in register file macros, so the table holds few flops and a write-back never waits for a release.

Interfaces
----------

One clock (``clk``, 384 MHz) and one active-low asynchronous reset (``rst_n``), synchronized inside. ``doc/interface.rst`` gives every field, code and register.

| Group | Signals | Notes |
|---|---|---|
| Header input | ``hdr_valid``, ``hdr_ready``, ``hdr_data`` (1,024 bits), ``hdr_handle`` (12), ``hdr_frame_len`` (14), ``hdr_port`` (2), ``hdr_mac_error`` | valid and ready, one header per cycle, the first 128 bytes of the frame |
| Result output | ``res_valid``, ``res_ready``, ``res_handle`` (12), ``res_action`` (16), ``res_rss_queue`` (7), ``res_exception`` (4) | valid and ready, one result per handle, per-flow order kept |
| Registers | APB4 ``psel``, ``penable``, ``pwrite``, ``paddr`` (12), ``pwdata``, ``pstrb``, ``pprot``, ``pready``, ``prdata``, ``pslverr`` | writes take no wait state, reads one, a rule command waits for its answer |

Repository
----------

| Folder | Contents |
|---|---|
| ``rtl/`` | one module per file, ``cal_fce.f`` is the shipped build, unit lists ``cal_*.f`` |
| ``dv/`` | reference model (``dv/model``), bus-functional models, top-level and unit testbenches, bound assertion checkers (``dv/sva``), Murphi coherence models (``dv/murphi``), mutation table (``dv/mutants``), test inputs (``dv/tests/cases``) |
| ``doc/`` | ``interface.rst`` (ports, registers and behaviour), ``microarchitecture.rst``, ``coherence.rst``, ``verification.rst``, ``design_review.rst`` |
| ``syn/`` | OpenROAD flow configuration, SDC, elaboration and synthesis scripts |
| ``include/`` | register header for software |

Build and test
--------------

The tools are Verilator 5.052, slang, Yosys with its slang frontend, and OpenROAD-flow-scripts for ASAP7 (``FLOW_HOME``). The test command is:

```
make lint test elab
```

``.ci/run`` runs the same command and ends with one line ``N passed, N failed``. Other targets:

| Target | What it does |
|---|---|
| ``make lint`` | Verilator ``-Wall`` and slang on every file list in ``rtl/``, waivers in ``dv/lint/waivers.vlt`` |
| ``make test`` | every line of ``dv/tests.list``, on fixed seeds, from random initial state, with assertions on. Known failures are listed in ``dv/known_failures.txt`` |
| ``make elab`` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net, or a combinational path from an input port to an output port, and checks the RAM macro mapping |
| ``make model`` | the Murphi coherence models (needs the Debian package ``rumur``), outside CI |
| ``make synth`` | ASAP7 synthesis of ``cal_fce`` with every unit kept as its own level, and OpenSTA at the slow corner, with cells, flops and worst path of each unit, outside CI |
| ``make gls`` | the netlist of ``make synth`` (or ``GLS_NETLIST``) from unknown state through reset in Icarus, and one top-level test (``GLS_TEST``, ``fce_line_rate`` by default) in Verilator, outside CI |
| ``make pnr`` | ASAP7 layout of each unit with the OpenROAD flow and then of ``cal_fce`` from the unit abstracts, with the sign-off figures of each layout, outside CI |
| ``make mutants`` | the planted-fault runs of ``dv/mutants``, which record their results in the table, outside CI |
| ``make mutants-check`` | the rows of the units in ``MUTANT_UNITS``, one PASS, FAIL or KNOWN line a row, run by ``.ci/run`` |
| ``make mutants-prove`` | the eqy proofs of the mutation rows noted as equivalent, outside CI |
| ``make formal`` | SymbiYosys proofs of the control invariants of the small units in ``dv/formal``, one PASS or FAIL line a proof, outside CI |
| ``make coverage`` | the regression with Verilator line, toggle and functional coverage in its own build folder, reported per unit and per cover bin, outside CI |

Layout
------

``cal_fce`` synthesizes to about 250,000 cells, far past what one layout run handles here, so ``make pnr`` lays it out unit by unit. Every unit goes through the stock OpenROAD flow on its own, with ``syn/config.mk`` and ``syn/constraint.sdc``, and is then placed as a block of ``cal_fce`` through the flow's block support. ``PNR_DESIGNS`` picks the units (``make pnr PNR_DESIGNS=cal_hash NUM_CORES=3``). We give every unit port the same budget as a top-level port, 30% of the cycle at the maximum, with separate minimum delays.

After each layout ``syn/pnr_report.py`` reads the report that ``syn/signoff.tcl`` writes at the end of the flow and the detailed router's log. It prints these figures and fails on a missing figure or a line it cannot read:

| Figure | Sign-off rule |
|---|---|
| Setup worst slack and total negative slack, WC and BC | no negative slack |
| Hold worst slack and total negative slack, WC and BC | no negative slack |
| Routing DRC violations | 0 |
| Nets without routing | 0 |
| Area, utilization, macros, power at WC and BC | none |

Two settings in ``syn/config.mk`` shorten a layout run without changing what is signed off:

- Pin access runs on one thread. It took 12 minutes on the 35,000-cell miss tracker, and half an hour when the machine was loaded. The stock flow runs it before global routing and again in the detailed router. We skip the flow's incremental repair after global routing, so no cell moves after the first run, and the detailed router reuses the stored access points (``-no_pin_access``). Timing is still repaired after clock tree synthesis and checked after routing at both corners.
- The detailed router writes its violation report after every iteration from the first on (``5_route_drc.rpt-<iteration>.rpt``), so a run that is stopped for time still shows which violations were left and where. The log gives the counts by type and layer for every iteration, the initial route included.

Unit pins go on M4 to M7. With M4 and M5 alone, the edge of ``cal_update_ctrl`` at 40% utilization had 3,432 pin positions for its 5,261 ports.

A unit run propagates its own clock tree to the flops that capture its inputs, but the flop that launches an input sits in the neighbouring unit, on a tree that the run does not see. ``syn/constraint.sdc`` therefore adds 88 ps to the minimum input delay of a unit run, the smallest latency measured at the flops of a routed unit (``cal_regs`` at the fast corner). The top level and ``make synth`` keep the plain 50 ps. One SDC serves both corners, so the slow corner's hold check of unit inputs takes less latency than the launching flop will see there. The layouts below were made with an earlier figure of 180 ps, the smallest latency of ``cal_regs`` after clock tree synthesis at the slow corner, which is more than a routed tree has at the fast corner. ``syn/clock_latency.tcl`` reports the clock latency of a layout at each corner and times hold again with the smallest latency of each corner in the minimum input delay. It runs through the flow's ``run`` target, for example after clock tree synthesis of ``cal_regs``:

```
make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/pnr \
  SYN_WORK=$PWD/build/pnr/sources/cal_regs DESIGN_NAME=cal_regs DESIGN_NICKNAME=cal_fce_cal_regs \
  LATENCY_ODB=4_cts.odb LATENCY_SDC=4_cts.sdc run RUN_SCRIPT=$PWD/syn/clock_latency.tcl
```

Three units are larger than one run handles here (``cal_parser``, ``cal_flow_cache`` and ``cal_frag_table``, past 40,000 cells), and ``make pnr`` lays each out as sub-units. ``SUB_UNITS`` in ``syn/pnr.py`` names the modules that become blocks, and every other module of the unit stays in the unit's own run. Each block module is laid out once with ``PNR_BLOCK=1``, which selects the platform's power grid for blocks and keeps the wiring on M5 and below, and all its instances use that layout. The unit's run then places the abstracts through the flow's ``BLOCKS`` support and routes over them on M6 and M7. Its power grid (``syn/pdn_blocks.tcl``) reaches the blocks on M5 and M6 and the RAM macros on M4 and M5, because the platform's grid for blocks has no connection for M4 pins. Blocks hold no RAM macros.

The flow writes a timing model of each abstract per corner, but its block support reads ``<block>_typ.lib``. ``syn/pnr.py`` copies the slow corner's model to that name for synthesis, and ``syn/config.mk`` gives each corner its own. With ``--target synth``, ``syn/pnr.py`` stops every run after synthesis and takes the blocks of a unit as black boxes, which gives the size of each piece without a layout.

Measured results
----------------

Every figure below names the target that measured it. The test, formal and mutant figures come from one run of ``.ci/run`` on a clean clone of the release tree (42 minutes on 8 cores that also ran a synthesis and other builds, 181 checks passed, none failed), in which 110 tests passed and the two known failures of that tree failed as listed. After that run the two known failures, new unit tests that made their final check one or two cycles too early, were fixed in the testbench and pass (``make test TESTS='frag_reserved|frag_last_short'``), and only documents and the layout scripts changed besides. The tests print their figures on ``MEASURE`` lines in ``build/test/<test>.log``.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Input stall cycles, all-hit 64-byte stream at 77.5% and at 100% of cycles | 0 | 0 and 0 | ``make test`` (``fce_line_rate``) |
| Hit latency, largest | 12 cycles or less | 12 cycles | ``make test`` (``fce_line_rate``) |
| Hit ratio on the capacity trace (19,953 flows, 200,000 headers) | 90% or more | 90.02%, met by a margin of 0.02% (see Known issues) | ``make test`` (``fce_zipf_capacity``) |
| Hit ratio on the Zipf flow-order trace, cold cache (328 flows) | none | 98.4% | ``make test`` (``fce_zipf_order``) |
| Probes per search, capacity trace and Zipf trace | none | 16.0 and 15.7 | ``make test`` (``fce_zipf_capacity``, ``fce_zipf_order``) |
| Input stall cycles with 85% result readiness | none | 131,213 in 200,000 headers, 2,588 in 20,000 | ``make test`` (``fce_zipf_capacity``, ``fce_zipf_order``) |
| Parked fragment released after its first fragment's result, largest, dense stream | 1,024 cycles (test plan) | 30 cycles | ``make test`` (``fce_frag_dense``) |
| Input stall cycles, two-fragment datagrams whose first fragments hit, both pieces in one set, 4,000 headers at 77.5% and at 100% of cycles | none | 6 and 14 (see Known issues) | ``make test`` (``fce_frag_rate``) |
| New series refused while every way of their set is reserved by a held first fragment | ``FRAG_SET_FULL`` as the model predicts | 3 refusals in 3 rounds, every result equal to the model | ``make test`` (``fce_frag_stale_wb``) |
| Rule inserts that need relocation moves, five rounds under line-rate traffic | every moved rule still found | 5 inserts after one move and 5 after two (update controller checker), 15 rules moved, 945 flow checks | ``make test`` (``fce_relocate``) |
| Rule update commit, largest of 1,000 random commands under 64-byte line-rate traffic | 3,000 cycles or less | 780 cycles | ``make test`` (``fce_rule_update_hitless``) |
| Rules refused while loading 4,096 random rules over 16 masks | 0 | 0 on three seeds | ``make test`` (``fce_capacity_seed1`` to ``3``, ``search_capacity_seed1`` to ``3``) |
| Formal proofs | every proof decided | 12 of 12 pass, the merge pool on 8 of its 64 slots, the miss tracker to depth 8, the fragment write-back owner at 2 of 64 sets to depth 9 | ``make formal`` |
| Mutation table, all 30 rows, every unit in CI (deliberate test bugs in copies) | every row killed or listed | 29 killed, M25 survives and is proved equivalent by eqy | ``make mutants-check`` |
| Line and branch coverage per unit, previous release, 36 of 97 tests (cache, fragment table and parser unit tests, six top-level tests) | 90% of each in every unit | update controller 85.6% of lines and 85.1% of branches, missed, every other unit 91.6% or more, not a full run (the previous release's run, with every bench but on older RTL, gave every unit 96.4% or more) | ``make coverage`` |
| Toggle coverage per unit, previous release, 30 unit tests | none | parser 86.6%, flow cache 92.7%, fragment table 94.7%, result arbiter 84.7%, other units not measured | ``make coverage`` |
| Functional cover points, previous release | every point hit or listed | 53 of 108 hit, the 55 others belong to tests that did not run, listed in ``doc/verification.rst`` | ``make coverage`` |
| Coherence models | no error | both pass (3.76 million and 1.21 million states) | ``make model`` |

``make synth`` was run on the RTL of this release, the fragment entry reservation included, and meets both targets. Setup is timed with OpenSTA at the slow corner before placement, on data pins only, with the port budgets of ``syn/constraint.sdc``.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Flip-flops outside SRAM macros | 40,000 or less | 36,354 | ``make synth`` |
| Worst setup slack at 384 MHz, slow corner, after synthesis, data pins only | 0 ps or more | +142.5 ps, no failing endpoint | ``make synth`` |
| Cells and SRAM macros | none | 342,872 cells, 124 macros, no latch | ``make synth`` |

Per unit, from the same ``make synth`` run (worst setup slack of the paths that end in the unit):

| Unit | Cells | Flip-flops | Macros | Worst setup slack |
|---|---|---|---|---|
| ``cal_parser`` | 50,525 | 9,194 | 0 | +1,349.5 ps |
| ``cal_hash`` | 33,727 | 2,819 | 0 | +1,388.3 ps |
| ``cal_flow_cache`` | 77,984 | 8,505 | 32 | +662.5 ps |
| ``cal_frag_table`` | 78,563 | 5,129 | 36 | +284.0 ps |
| ``cal_miss_tracker`` | 31,079 | 5,011 | 0 | +183.9 ps |
| ``cal_rule_search`` | 35,947 | 2,634 | 56 | +360.2 ps |
| ``cal_update_ctrl`` | 21,057 | 1,117 | 0 | +603.2 ps |
| ``cal_result_arb`` | 1,545 | 252 | 0 | +1,466.8 ps |
| ``cal_regs`` | 12,418 | 1,691 | 0 | +142.5 ps |
| top level (ports, reset synchronizer) | 27 | 2 | 0 | +629.3 ps |

The worst path of the engine starts at the fragment table's state RAM read register and ends in a counter latch of ``cal_regs``. The narrower fragment tag took about 800 flops out of the miss tracker and the result arbiter. The slack leaves about 5% of the cycle for wiring on that path, which only a layout of the engine will show.

Gate-level results
------------------

``make gls`` runs the netlist of ``make synth`` with behavioural models of the memory macros (``dv/gls/``). Its two halves were run as ``make gls-reset`` and ``make gls-test`` on the netlist whose figures are given under Synthesis. That netlist predates the refusal of a repeated empty fragment range in ``cal_frag_ranges``, the only RTL change made after it.

| Check | Rule | Result | Measured by |
|---|---|---|---|
| Reset from X in Icarus, control outputs after reset | ``hdr_ready``, ``res_valid``, ``pready``, ``pslverr`` never X, ``ID`` read in the first cycle after reset | pass (4,349 checks, 1,636 s) | ``make gls`` (``gls-reset``) |
| Top-level test ``fce_line_rate`` on the netlist in Verilator | every result equal to the reference model | pass (48,381 checks, 278 s), 0 stall cycles at 77.5% and 100% load, hit latency 12 | ``make gls`` (``gls-fce_line_rate``) |

Layout results
--------------

Three units have a finished layout that signs off. The figures come from ``syn/pnr_report.py`` at the end of ``make pnr PNR_DESIGNS=<unit> NUM_CORES=3`` (``NUM_CORES=2`` for ``cal_result_arb``). The ``cal_result_arb`` layout predates the unit insertion delay in the minimum input delay.

| Figure | Target | ``cal_result_arb`` | ``cal_regs`` | ``cal_miss_tracker`` |
|---|---|---|---|---|
| Cells after synthesis | none | 1,863 | 12,468 | 35,473 |
| Cell area, utilization | none | 279.8 um2, 44.0% | 1,773.7 um2, 43.5% | 4,892.9 um2, 41.1% |
| Setup worst slack, WC and BC | 0 ps or more | +481.5 ps and +787.7 ps | +619.7 ps and +852.8 ps | +887.5 ps and +1,399.1 ps |
| Hold worst slack, WC and BC | 0 ps or more | +2.8 ps and +22.3 ps | +56.2 ps and +37.6 ps | +63.5 ps and +37.4 ps |
| Total negative slack, setup and hold, both corners | 0 | 0 | 0 | 0 |
| Routing DRC violations | 0 | 0 (after 4 router iterations) | 0 (after 4 router iterations) | 0 (after 6 router iterations) |
| Nets without routing | 0 | 0 | 0 | 0 |
| Macros | none | 0 | 0 | 0 |
| Power, WC and BC | none | 0.656 mW and 1.05 mW | 1.33 mW and 2.10 mW | 13.7 mW and 21.8 mW |

At the slow corner the worst setup path of ``cal_result_arb`` runs from the input ``res_ready`` through logic to the output ``arb_frag_wb_result``, so it carries both port budgets. Its worst hold path is the removal check from ``rst_n``. Its sign-off figures were read again with the final report step alone (``do-6_report`` of the flow) after a fix to ``syn/signoff.tcl``, which had reported the worst slack of the first path group instead of the worst of all groups.

The runs below were made on the machine shared with other builds, at a load of 6 to 9 on 8 cores, two layouts at a time with 3 cores each. With the insertion delay in the minimum input delay, clock tree synthesis inserted 26 hold buffers in ``cal_miss_tracker`` and none in ``cal_regs``, against 1,701 and 299 before.

| Unit | Command | Furthest step | Figures | Wall time, peak memory |
|---|---|---|---|---|
| ``cal_regs`` | ``make pnr PNR_DESIGNS=cal_regs NUM_CORES=3`` | signed off | above. Router violations 3,962 after the initial route, then 461, 302, 16 and 0 | 65 minutes, 5.4 GB in detailed routing |
| ``cal_miss_tracker`` | ``make pnr PNR_DESIGNS=cal_miss_tracker NUM_CORES=3`` | signed off | above. Pin access 12 minutes, router violations 8,757 after the initial route, then 934, 495, 2, 1, 1 and 0 | 138 minutes, 11.8 GB in detailed routing |
| ``cal_update_ctrl``, first attempt | ``make pnr PNR_DESIGNS=cal_update_ctrl NUM_CORES=3`` | pin placement failed: 5,261 ports for 3,432 positions on M4 and M5 | 22,403 cells after synthesis | 5 minutes |
| ``cal_update_ctrl``, second attempt | the same, with pins on M4 to M7 | detailed routing, 30% of the initial route with 2,499 violations, stopped 42 minutes into the run | after global routing: 27,226 instances, 3,003 um2 at 45%, setup +465.0 ps, hold +39.5 ps, total negative slack 0, no overflow but 68% of M2, 65% of M3 and 56% of M4 used (flow metrics with global route parasitics) | 42 minutes, 6.1 GB in detailed routing |
| ``cal_rule_search`` | ``make pnr PNR_DESIGNS=cal_rule_search NUM_CORES=3`` | global placement, after its routability stage, which ended without reaching its congestion target, stopped for time 39 minutes into the run | 35,730 cells after synthesis with 56 RAM macros of 137,113 um2, which take a 353,285 um2 core at 40% utilization, 4,660 ports (macro placer and pin placer logs) | 39 minutes, 0.7 GB |
| ``cal_parser``, its block ``cal_parser_build`` (``PNR_BLOCK=1``) | ``make pnr PNR_DESIGNS=cal_parser NUM_CORES=3`` | detailed routing, 50% of the initial route with 5,834 violations, stopped for time 23 minutes into the run | 12,338 cells after synthesis, 2,352 ports for 2,468 positions on M4 and M5. After global routing: 13,394 instances, 1,442 um2 at 42%, setup +122.9 ps, hold +230.0 ps, total negative slack 0, no overflow but 71% of M2 and M3, 62% of M4 and 51% of M5 used (flow metrics with global route parasitics) | 23 minutes, 2.5 GB in detailed routing |

We stopped the second attempt at ``cal_update_ctrl`` at 02:50 UTC. It could not have finished by the end of the layout window, and with the miss tracker in detailed routing the two runs held 17 GB and less than 4 GB of the machine was left free. After its two attempts the unit stays a miss with the figures above. Its routing demand after global routing is about twice that of the miss tracker on each lower layer, because its key and mask buses bring 5,261 ports into 27,000 instances, so a later run should lower its core utilization. The runs of ``cal_rule_search`` and ``cal_parser`` were started in the last 40 minutes of the layout window and stopped for time at 03:30 UTC. The parser run was its first sub-unit, ``cal_parser_build``, laid out as a block, which put the block power grid and the M5 routing limit through global routing.

Clock latency at the flops of each unit tree, from ``syn/clock_latency.tcl`` (command above) on ``4_cts.odb`` after clock tree synthesis and on ``6_final.odb`` with the extracted parasitics of the finished layout:

| Unit | Step | Slow corner, smallest and largest | Fast corner, smallest and largest | Hold worst slack with each corner's own smallest latency, WC and BC |
|---|---|---|---|---|
| ``cal_regs`` | clock tree synthesis | 180.1 ps and 219.1 ps | 112.0 ps and 139.0 ps | +29.3 ps and +36.0 ps |
| ``cal_regs`` | finished layout | 155.0 ps and 187.7 ps | 88.2 ps and 107.4 ps | +31.2 ps and +37.6 ps |
| ``cal_miss_tracker`` | clock tree synthesis | 282.9 ps and 325.7 ps | 189.7 ps and 222.6 ps | +84.2 ps and +38.1 ps |
| ``cal_miss_tracker`` | finished layout | 223.6 ps and 255.4 ps | 135.2 ps and 157.2 ps | +83.5 ps and +37.4 ps |
| ``cal_update_ctrl`` | clock tree synthesis | 194.7 ps and 241.7 ps | 124.3 ps and 165.1 ps | +38.7 ps and +30.5 ps |

The 180 ps used for these layouts matches the smallest latency at the slow corner after clock tree synthesis, where it was taken. The routed trees are shorter, and at the fast corner the smallest latency is 88.2 ps in the finished ``cal_regs``, 92 ps less than those runs assumed there. Hold still meets in every layout above when each corner's own smallest latency replaces the 180 ps, so the sign-off of ``cal_regs`` and ``cal_miss_tracker`` stands. ``syn/constraint.sdc`` now takes 88 ps for later runs.

The three units past 40,000 cells do not yet split into blocks of the right size along their module boundaries. One module of each is too large by itself. The cell counts come from ``python3 syn/pnr.py --target synth --work build/pnr_sizes cal_flow_cache cal_frag_table cal_parser``, the block alone and the rest of the unit with the block as a black box:

| Unit | Block | Block cells | Rest of the unit | RTL split that the layout needs |
|---|---|---|---|---|
| ``cal_flow_cache`` | ``cal_cache_state``, way state and pseudo-LRU flops of all 512 sets | 46,610 | 34,706 cells, the 32 RAM macros and the block included | the set state in two banks by set parity, two instances of one bank module, the pending count outside them |
| ``cal_frag_table`` | ``cal_frag_park``, the park pool, before its split | 49,091 | 30,901 cells, the 36 register file macros and the block included | the park pool in two halves, now built (below) |
| ``cal_parser`` | ``cal_parser_build``, the key builder | 12,338 | 45,367 cells, the block included, also past the limit | the parser in two pipeline halves, the outer headers to the S4 register and the inner headers and key build after it |

The park pool of ``cal_frag_table`` is now built from two instances of one 32-slot bank module, ``cal_frag_park_bank``, which ``SUB_UNITS`` names as the unit's block. Each bank holds its slots and their per-slot logic, and ``cal_frag_park`` keeps only the choice between the banks, the slot count and the release queue, so it stays in the unit's run with the RAM macros. The bank module has no parameters. After the split, ``python3 syn/pnr.py --target synth --work build/pnr_sizes cal_frag_table`` gives 24,089 cells for the bank (992 flops, no macros) and 32,569 cells for the rest of the unit, the 36 register file macros and both bank instances included. The two bank instances in the unit's netlist carry no parameter list. The unit run then stops when the flow loads that netlist, because a synthesis-only run has no abstract of the bank (``ORD-2013``, no LEF master ``cal_frag_park_bank``). The unit tests of the fragment table pass on the split (``make test TESTS='^frag_'``, 22 of 22). The top-level fragment tests, the fragment table proof, ``make lint``, ``make elab`` and the timing of the split have not been run on it yet.

The black-box synthesis stops before the flow reads the netlist. slang writes the localparams of a black-box module, and one of its loop variables, as parameters of the instance, and the netlist reader of OpenROAD refuses the parameter list (``STA-0171``). We expect a unit run with ``BLOCKS`` to meet the same refusal, because the flow takes its blocks as black boxes in the same way, until these parameters are removed, which we have not done. The sub-unit runs themselves (``PNR_BLOCK=1``) and ``syn/pdn_blocks.tcl`` have not been through a finished layout either.

We did not lay out ``cal_flow_cache``, ``cal_frag_table`` and ``cal_hash`` (the previous release stopped ``cal_hash`` at 60% of the initial route with 5,169 violations). The top assembly ``cal_fce`` was not attempted. The unit layouts route up to M7 and carry the platform's default power grid with pins on M6, so a top level cannot route over them. The top assembly needs the units laid out as blocks (``PNR_BLOCK=1``) or routing channels between them, and a floorplan that places the units and pins, which is not written.

Known issues
------------

Each line is a missed target, a failing test, an unbuilt feature or a known weakness, with its reason.

- The capacity trace meets the hit ratio target by 0.02% (``fce_zipf_capacity``, 90.02%). At seed 32 its 200,000 headers touch 19,953 flows and the rule search ran 19,956 times, so nearly every miss is the first header of a new flow and no cache could do better on this trace. The trace follows the flow statistics of the reference document "Hardware acceleration of traffic classifiers" (chapter on flow caching), where most flows are short. Earlier draws of the same trace definition, from the shared random stream, touched between about 19,500 and 24,000 flows, so the figure passes or misses with the draw, not with the design. The seed is the one the test has always used.
- Layout is closed for ``cal_result_arb``, ``cal_regs`` and ``cal_miss_tracker`` only. ``cal_update_ctrl`` missed after two attempts (its best run reached detailed routing), and ``cal_rule_search`` and ``cal_parser`` were stopped for time (see Layout results). ``cal_flow_cache``, ``cal_frag_table`` and ``cal_parser`` are past 40,000 cells and one module of each is too large to be a block by itself, so each needs an RTL split before it can be laid out. The park pool of ``cal_frag_table`` has since been split into two banks of 24,089 cells each, with 32,569 cells left in the unit's own run, and the split passes the unit tests but has not been through the top-level tests, the proof, lint, elaboration or timing. A unit run with ``BLOCKS`` is expected to stop at the netlist reader's refusal of the black-box parameters (``STA-0171``). ``cal_hash`` and the top assembly have no layout, and the unit layouts route up to M7, which leaves no layer for a top level to route over them. The gate-level netlist test and the reset check from X of the release rules have not been run on a laid-out netlist.
- The signed-off layouts of ``cal_regs`` and ``cal_miss_tracker`` were made with 180 ps of clock insertion delay in the minimum input delay of a unit, the slow corner's figure after clock tree synthesis. Routed trees at the fast corner are shorter (88.2 ps in ``cal_regs``), so ``syn/constraint.sdc`` now takes 88 ps. The two layouts were timed again for hold with each corner's own smallest latency by ``syn/clock_latency.tcl`` and meet it, but they were not run again with the new SDC.
- ``make gls`` needs about an hour on a shared host, because Verilator runs out of memory on the whole flattened netlist, so each unit is built as a library of its own. Only ``fce_line_rate`` has been run on the netlist.
- Only the port checker ``cal_fce_sva`` runs at gate level. The unit, RAM wrapper and fragment connection checkers are bound to RTL modules or internal signals that the netlist does not have.
- Fragments stall the input. Two-fragment datagrams whose first fragments hit, with both pieces in one set, gave 6 input stall cycles in 4,000 headers at 77.5% of cycles and 14 at 100% (``make test``, ``fce_frag_rate``).
- An entry stays reserved while its first fragment's result is inside the engine, which a held result port can stretch without bound. A set whose four ways are reserved refuses every new series with ``FRAG_SET_FULL`` until a write-back is taken, as ``doc/interface.rst`` specifies.
- A cache hash key write (``hash_cache_flush``) clears every fragment entry, the reservations included. A write-back still owed would then reach a new series in the same entry. This cannot happen because the write is refused unless the engine is empty, but ``doc/interface.rst`` does not tie the two together, and only the checker ``cal_frag_owner_sva`` asserts it.
- ``doc/interface.rst`` does not say whether a non-empty range that contains a held empty range overlaps it (both models say it does), nor whether an expired series that the sweep has not yet freed still fills a way for another key's set-full check. The top-level tests avoid both cases.
- ``tb_tracker`` checks each fragment tag against one made from the packet handle. The tag is now the 8-bit entry index, so handles alias and that check is weaker than before.
- The sweep-bound assertion of ``tb_frag`` has one cycle of margin, because the unit testbench applies the hold request one cycle later than the engine does.
- ``make coverage`` was not run on this release, so the coverage figures above are the previous release's partial run on older RTL (36 of 97 tests). The update controller's relocation paths now have a top-level test, ``fce_relocate``, in which the controller's checker counts 5 inserts placed after one move and 5 after two, but the coverage of that run was not measured. Every cover bin of the new tests is unmeasured.
- ``make formal`` proves the merge pool on slots 0 to 7 only (the proof over all 64 slots timed out after 600 s), the miss tracker to depth 8 only, and the fragment write-back owner at 2 of the 64 fragment sets to depth 9 only. The unbounded owner proof (``frag_table.sby`` task ``sets2``, PDR) is not decided after 600 s and is not part of the target.
- The hash and register rows of the mutation table (M05, M06, M28 to M30) joined CI after ``make mutants MUTANT_UNITS="hash registers"`` killed all five, on the testbench before its build was split. ``make mutants-check MUTANT_UNITS="hash registers" MUTANT_JOBS=1 MUTANT_BUILD_JOBS=2`` killed them again on the split build in 5 minutes 38 seconds. Rows M07 to M11 and M15 to M22 were recorded before the last flow cache, rule search and update controller changes, and CI runs them again on every landing. M23 and M27 left the table because the fragment table lines they changed are gone, and M31 and M32 were drawn in their place. The table was first committed after its runs had started, although it was drawn before them.
- The install buffer of ``cal_flow_cache`` keeps four 328-bit keys (1,312 flops) and four key compares. They hold the only copy of a waiting miss key in the cache, so removing them needs a read port on the rule search's miss key file or a key write port at D, which is an architecture change.
- The relocation search in ``cal_update_reloc`` still hashes the low 2 bits of the other row of each of the four residents it reads per cycle. A store slot keeps only the high 9 bits of that row, because two slots of 370 bits fill the nineteen 2048 x 39 macros of a bank to one bit. Relocation moves are exercised in ``tb_search`` and, since this release, at the top level in ``fce_relocate``.
- An APB master that drops an access while the engine is in reset can cause one spurious access in the first cycle after reset. ``doc/interface.rst`` requires the master to keep the access on the bus.
- During an insert, a valid way whose key matches the new rule is stale even when a post-update search filled it, so such a flow gets no hits until commit. A per-way epoch bit would avoid this.
- A flow that keeps merging into a miss entry in every cycle in which its chain would empty keeps that entry from requesting its fill while no update runs. Results stay correct and leave through the chain, but the way stays pending.
- While an update is in flight MISS counts re-owned ways and FILL leaves out dropped and discarded fills. The specification leaves counts open during an update, and the model bounds MERGE only by HIT.
- Re-own at D is tested only at the top level, because the cache unit testbench's tracker stand-in has no predecessors. Fills ahead of their install (coherence case 5) are checked only through later hits, because the write order is not visible at the ports.
- In ``cal_regs`` the command valid towards the update controller is not gated by reset. The controller is held in the same reset, so nothing can act on it, but no check covers it.
- ``syn/synth.py`` run on a unit alone ends with a failure for the missing reset synchronizer flops, which exist only in ``cal_fce``. Its figures are still printed.
- The aim of building ``tb_fce`` and ``tb_frag`` from a clean tree in under 5 minutes on 8 cores, and a mutant copy in under 3 minutes, has not been checked on 8 free cores. On the shared host at ``-j 2``, ``tb_fce`` verilates in 33 s of CPU (490 s before the split) and compiles in 760 s of CPU, ``tb_frag`` in 24 s and 151 s, and a one-line mutant copy of either builds in under a minute (``doc/verification.rst``, Build time). In the release run of ``.ci/run``, with every testbench building at once on a host loaded to 12, the clean ``tb_fce`` build took 481 s.
- ``.ci/run`` took 42 minutes in the release run, against the half hour that CI aims at, on a host that also ran a synthesis and test builds. ``make mutants-check`` of all 30 rows took about its last 20 minutes, the longest share, with the eqy proof of M25 last.
