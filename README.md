Calamansi-FCE
=============

The ``ID`` register reads 0xCA1F0100 (device 0xCA1F, version 1.0). This tree is not yet release 1.0. Every feature is built and no data corruption or hang is known, but these release checks are still open: ``make pnr`` over the whole engine (``cal_result_arb``, ``cal_miss_tracker``, ``cal_regs`` and three of the five block modules have signed-off layouts, the other six units and the top assembly have none), the gate-level test and the reset check from X on the final netlist, and the one cover point of the fragment write-back path (``frag_wb_known_cover``) that the last full ``make coverage`` run left unhit.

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

``.ci/run`` runs these three, ``make formal`` and ``make mutants-check`` of every unit on a clean clone, prints the wall time of each step on a ``TIME`` line, and ends with one line ``N passed, N failed in N s``. Other targets:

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
| ``make formal`` | SymbiYosys proofs of the control invariants of the small units in ``dv/formal``, one PASS or FAIL line a proof, with the end of the log of a failing proof, run by ``.ci/run`` |
| ``make coverage`` | the regression with Verilator line, toggle and functional coverage in its own build folder, reported per unit and per cover bin, outside CI |

Layout
------

``cal_fce`` synthesizes to about 325,000 cells, far past what one layout run handles here, so ``make pnr`` lays it out unit by unit. Every unit goes through the stock OpenROAD flow on its own, with ``syn/config.mk`` and ``syn/constraint.sdc``, and is then placed as a block of ``cal_fce`` through the flow's block support. ``PNR_DESIGNS`` picks the units (``make pnr PNR_DESIGNS=cal_hash NUM_CORES=3``). We give every unit port the same budget as a top-level port, 30% of the cycle at the maximum, with separate minimum delays.

After each layout ``syn/pnr_report.py`` reads the report that ``syn/signoff.tcl`` writes at the end of the flow and the detailed router's log. It prints these figures and fails on a missing figure or a line it cannot read:

| Figure | Sign-off rule |
|---|---|
| Setup worst slack and total negative slack, WC and BC | no negative slack |
| Hold worst slack and total negative slack, WC and BC | no negative slack |
| Routing DRC violations | 0 |
| Nets without routing | 0 |
| Area, utilization, macros, power at WC and BC | none |
| Setup and hold worst slack from each placed block to each other block, WC and BC (runs with ``BLOCKS`` only) | none of its own, because every such path is also in the worst slack above |

Two settings in ``syn/config.mk`` shorten a layout run without changing what is signed off:

- Pin access runs on one thread. It took 12 minutes on the 35,000-cell miss tracker, and half an hour when the machine was loaded. The stock flow runs it before global routing and again in the detailed router. We skip the flow's incremental repair after global routing, so no cell moves after the first run, and the detailed router reuses the stored access points (``-no_pin_access``). Timing is still repaired after clock tree synthesis and checked after routing at both corners.
- The detailed router writes its violation report after every iteration from the first on (``5_route_drc.rpt-<iteration>.rpt``), so a run that is stopped for time still shows which violations were left and where. The log gives the counts by type and layer for every iteration, the initial route included.

Unit pins go on M4 to M7. With M4 and M5 alone, the edge of ``cal_update_ctrl`` at 40% utilization had 3,432 pin positions for its 5,261 ports.

A unit run propagates its own clock tree to the flops that capture its inputs, but the flop that launches an input sits in the neighbouring unit, on a tree that the run does not see. ``syn/constraint.sdc`` therefore adds 88 ps to the minimum input delay of a unit run, the smallest latency measured at the flops of a routed unit (``cal_regs`` at the fast corner). The top level and ``make synth`` keep the plain 50 ps. One SDC serves both corners, so the slow corner's hold check of unit inputs takes less latency than the launching flop will see there. The two layouts with the platform's default grid in the run table below were made with an earlier figure of 180 ps, the smallest latency of ``cal_regs`` after clock tree synthesis at the slow corner, which is more than a routed tree has at the fast corner. ``syn/clock_latency.tcl`` reports the clock latency of a layout at each corner and times hold again with the smallest latency of each corner in the minimum input delay. It runs through the flow's ``run`` target, for example after clock tree synthesis of ``cal_regs``:

```
make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/pnr \
  SYN_WORK=$PWD/build/pnr/sources/cal_regs DESIGN_NAME=cal_regs DESIGN_NICKNAME=cal_fce_cal_regs \
  LATENCY_ODB=4_cts.odb LATENCY_SDC=4_cts.sdc run RUN_SCRIPT=$PWD/syn/clock_latency.tcl
```

Four units are larger than one run handles here (``cal_parser``, ``cal_flow_cache``, ``cal_frag_table`` and ``cal_rule_search``, past 40,000 cells), and ``make pnr`` lays each out as sub-units. ``SUB_UNITS`` in ``syn/pnr.py`` names the modules that become blocks, and every other module of the unit stays in the unit's own run. Each block module is laid out once with ``PNR_BLOCK=1``, and all its instances use that layout. The unit's run then places the abstracts through the flow's ``BLOCKS`` support. Blocks hold no RAM macros.

The first unit with RAM macros and blocks to reach clock tree synthesis was ``cal_flow_cache``. Its 32 macros and two ``cal_cache_state_bank`` blocks sit along the die edges and its 2,873 flops left of the centre. TritonCTS gives the macro and block clock pins one tree and the flops another, then delays the flop tree until its average latency meets the macro tree's. The block timing model carries the block's own clock tree (162 to 201 ps at WC) as clock tree path arcs, and the balancing adds it to the latency of the block pins. The skew between the trees is not the trouble, since it left only 124 endpoints inside the unit failing hold, by 61 ps at most. Their depth is. The pin placer had put the clock pin in a corner, 440 um from the centre of the flops, and about 210 ps (BC) of every clock path lay between the pin and the root of the trees. Each sink fed from a unit input then misses hold by roughly its own latency less the 88 ps of the SDC, and each flop-to-output path loses its latency from the setup slack, because the output is required at the ideal clock. In that run 3,458 of the endpoints failing hold were fed from inputs, and the hold repair after clock tree synthesis was still buffering paths after 40 minutes and 4,450 iterations, with hold at -352 ps worst and -80 ns total.

``syn/clock_pin.tcl`` now places the clock pin of ``cal_flow_cache``, ``cal_frag_table``, ``cal_parser`` and ``cal_rule_search``, the units with macros or blocks, on the die edge nearest the centre of the flops. It runs after placement without pins and before the pin placer (``PRE_IO_PLACEMENT_TCL``), which keeps the fixed pin. The same units give TritonCTS clusters of two macro clock pins within 60 um (``CTS_ARGS``) instead of four within 174 um. The other units keep the pin placer's choice and the flow's clock tree arguments, so their layouts are unchanged. Of the other options that we tried none helped. With ``-no_insertion_delay`` the block pins came out about 200 ps later than the flops, before the block's own tree, and a delay buffer derate of 0 (``cts::set_delay_buffer_derate``) still gave the same five delay buffers. Pairs within 30 um made one block pin 130 ps later than pairs within 60 um, and single macro clusters (``-macro_clustering_size 1``) crashed this OpenROAD build.

The table gives the latency after clock tree synthesis, before detailed placement and repair, with placement parasitics. It was measured by running the commands of the flow's clock tree step on a copy of the placed ``cal_flow_cache`` from ``make pnr PNR_DESIGNS=cal_flow_cache``, made before ``syn/clock_pin.tcl``. Where the clock pin is on the left edge, the pin of that copy was moved with ``place_pin`` to where ``syn/clock_pin.tcl`` puts it for this placement, and nothing else changed. Hold is the worst slack at WC and BC, and the failing endpoints are counted at both corners together.

| Clock pin and macro clusters | Flops, BC and WC (ps) | Macros, BC and WC (ps) | Block pins, BC and WC (ps) | Setup worst slack (ps) | Hold worst slack, WC and BC (ps) | Failing hold endpoints, fed from inputs and from inside |
|---|---|---|---|---|---|---|
| corner (355, 375 um), four within 174 um, as run | 492 to 530, 759 to 811 | 522 to 666, 733 to 927 | 509 to 541, 720 to 754 | -206.6 | -683.5, -505.1 | 3,458 and 124 (worst -60.7 ps) |
| corner, two within 60 um | 483 to 520, 737 to 789 | 412 to 656, 576 to 937 | 437 to 545, 594 to 747 | -184.9 | -574.0, -392.5 | 3,380 and 249 (worst -67.7 ps) |
| left edge (0, 181 um), four within 174 um | 334 to 371, 590 to 642 | 420 to 564, 593 to 787 | 408 to 440, 579 to 614 | -37.3 | -543.5, -398.6 | 1,412 and 443 (worst -118.3 ps) |
| left edge, two within 60 um, as now configured | 318 to 355, 559 to 611 | 297 to 540, 419 to 780 | 321 to 430, 437 to 590 | -30.8 | -396.0, -271.7 | 1,324 and 599 (worst -117.2 ps) |

We then ran the whole clock tree step of the flow, detailed placement and repair included, on the same copy with the pin on the left edge. The figures are with placement parasitics.

| Run | Before repair, setup and hold worst slack (ps) | Repair | After the last detailed placement, setup and hold worst slack (ps) | Hold endpoints failing after it | Step time |
|---|---|---|---|---|---|
| corner, four within 174 um (``make pnr``) | -214.6, -657.7 | still iterating after 40 minutes, hold at -352 ps | not reached | not reached | over 40 minutes |
| left edge, four within 174 um | -45.3, -517.6 (WC) and -377.9 (BC) | setup met with one resized cell, hold left at -183.9 ps ("Unable to repair all hold violations"), 1.5% more cell area | -0.1, -202.1 (WC) and -184.7 (BC) | 359 fed from inputs, 26 inside | 591 s |
| left edge, two within 60 um | -33.9, -396.0 (WC) and -229.7 (BC) | setup met with one resized cell, hold met with 5,712 hold buffers in 189 s, 1.1% more cell area | +7.6, -25.6 (WC) and -10.1 (BC) | 170 fed from inputs, 14 inside, -1.1 ns in total | 334 s |

With both changes the repair closes hold, and what the last detailed placement leaves is small. The flow's own target on that copy with ``syn/config.mk`` as it now stands (``make do-4_1_cts``, run by hand with the variables of ``make pnr``) took 6.6 minutes and reports +4.7 ps of setup slack and +0.004 ps of hold slack with no violation, because it does not estimate the parasitics again after its last detailed placement. The figures in the table do. The flow's repair after global routing is skipped in this configuration (see above), so those last 26 ps of hold stay for sign-off to show unless routing changes them. The unit's tree is still 300 to 560 ps deep at BC, because its macros sit on the die edges, while the SDC gives unit inputs 88 ps of launching latency, and the hold buffers pay for the difference. A neighbour's flops will see more than 88 ps once the top-level tree balances the units, whose timing models carry their trees, but no top-level layout has been run to show it. The unit has not yet been laid out from the start with the new settings.

The routing layers are shared out by level, so that every level routes over the one below:

| Level | Signal routing | Power grid | Power pins |
|---|---|---|---|
| Sub-unit (``PNR_BLOCK=1``) | M2 to M5 | the platform's grid for blocks | M5 |
| Unit | M2 to M7, over its sub-units on M6 and M7 | ``syn/pdn_unit.tcl`` | M7 |
| Top level ``cal_fce`` | M2 to M7 in the channels, M8 and M9 over the units | ``syn/pdn_top.tcl`` | M8 |

ASAP7 has two routing layers above M7, M8 (horizontal) and M9 (vertical), both on an 80 nm pitch. The platform has their tracks, vias, extraction rules and GDS layers but stops routing at M7 by default, and its ``setRC.tcl`` gives them no resistance or capacitance. ``syn/rc_top.tcl`` gives both the figures of M7, whose narrower wire has the higher resistance, so that estimates before extraction do not take the top level's longest wires as free. Sign-off reads the extracted parasitics. The flow writes an abstract with every layer that the unit uses blocked over its whole area, so the top level can cross a unit on M8 and M9 but reaches its signal pins only from the channel beside it. Unit pins stay on the unit edges, on M4 to M7.

Power follows the same stack. A unit grid has M7 straps as its power pins, and the top level's M8 straps run across the die and meet them. In the channels the top-level grid comes down to the rails of its own cells. The RAM macros connect from M4 to the unit's M5 straps, and sub-units from M5 to the unit's M6 straps. The platform's default grid, which the units laid out before used, ends on M6 under the unit's own M7 wiring, where no top level can reach it, so those units must be laid out again with ``syn/pdn_unit.tcl``. We did not take the other arrangement, every unit laid out as a block on M5 and below with the top level on M6 and M7, because it takes two layers from units that already need M7 (``cal_update_ctrl`` did not close with them) and because the units with sub-units need M6 and M7 for themselves.

The top assembly, ``syn/pnr.py cal_fce`` (``make pnr PNR_DESIGNS=cal_fce``), runs once every unit has an abstract. It reads the size of each abstract and places the units in rows in pipeline order (parser, hash, flow cache, miss tracker, rule search, fragment table, update controller, result arbiter, registers), each row running back under the one before, with a 12 um channel around every unit. A row is filled up to the width of a die about twice as wide as it is high. The RAM macros stay inside their units. The header pins go on the die edge nearest ``cal_parser``, the result pins nearest ``cal_result_arb`` and the APB pins nearest ``cal_regs``, each along the span of its unit. The floorplan goes to the flow as the die and core area, a macro placement script and a pin constraint script, written to ``<work>/floorplan/``. The unit timing models carry the clock tree of each unit, so the top level keeps the plain minimum input delay of ``syn/constraint.sdc``. It is timed at WC and BC like a unit, with each unit's own model at each corner. With ``--partial`` the top assembly takes the units that have an abstract, takes the others as black boxes in synthesis and removes them from the netlist. Such a trial is never signed off.

The flow writes a timing model of each abstract per corner, but its block support reads ``<block>_typ.lib``. ``syn/pnr.py`` copies the slow corner's model to that name for synthesis, and ``syn/config.mk`` gives each corner its own. With ``--target synth``, ``syn/pnr.py`` stops every run after synthesis and takes the blocks of a unit as black boxes, which gives the size of each piece without a layout. A black box has no LEF master to link, so such a unit run ends with its netlist, which ``syn/pnr.py`` then reads with the netlist reader of OpenROAD alone.

The slang frontend puts on every instance of a black box each parameter that it meets in the module body, the localparams of generate blocks and the genvars included, with the value of the last loop pass. The netlist reader of OpenROAD accepts only ordered parameter values and stops at named ones with ``STA-0171``. A module of one generate loop with one localparam, black-boxed under a one-instance top, shows both. ``syn/blackbox_parameters.tcl`` runs in the flow's canonicalize step (``SYNTH_CANONICALIZE_TCL``) and removes the parameters of every black-box instance before the netlist is written. A run that places blocks meets the parameters earlier, in the ``hierarchy -check`` that the flow runs before that step, because the timing model of a block declares none. ``syn/pnr.py`` therefore leaves the source file of every block out of the run that places it, and the frontend takes the block from its timing model, which the flow reads first, with no parameters. A block is laid out once with its default parameters, and no instance of a block module in this design sets another value.

Measured results
----------------

Every figure below names the target that measured it. The test, formal and mutant figures come from one run of ``.ci/run`` on a clean clone of this tree before its last documentation changes, with an empty HOME and an empty compiler cache, on 8 cores with no other build running: 205 checks passed and none failed in 552 s, 134 tests among them. The tests print their figures on ``MEASURE`` lines in ``build/test/<test>.log``.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Input stall cycles, all-hit 64-byte stream at 77.5% and at 100% of cycles | 0 | 0 and 0 | ``make test`` (``fce_line_rate``) |
| Hit latency, largest | 12 cycles or less | 12 cycles | ``make test`` (``fce_line_rate``) |
| Hit ratio on the capacity trace (19,953 flows, 200,000 headers) | 90% or more | 90.02%, met by a margin of 0.02% (see Known issues) | ``make test`` (``fce_zipf_capacity``) |
| Hit ratio on the Zipf flow-order trace, cold cache (328 flows) | none | 98.4% | ``make test`` (``fce_zipf_order``) |
| Probes per search, capacity trace and Zipf trace | none | 16.0 and 15.7 | ``make test`` (``fce_zipf_capacity``, ``fce_zipf_order``) |
| Input stall cycles with 85% result readiness | none | 131,013 in 200,000 headers, 2,649 in 20,000 | ``make test`` (``fce_zipf_capacity``, ``fce_zipf_order``) |
| Parked fragment released after its first fragment's result, largest, dense stream | 1,024 cycles (test plan) | 30 cycles | ``make test`` (``fce_frag_dense``) |
| Input stall cycles, two-fragment datagrams whose first fragments hit, both pieces in one set, 4,000 headers at 77.5% and at 100% of cycles | none | 6 and 14 (see Known issues) | ``make test`` (``fce_frag_rate``) |
| New series refused while every way of their set is reserved by a held first fragment | ``FRAG_SET_FULL`` as the model predicts | 3 refusals in 3 rounds, every result equal to the model | ``make test`` (``fce_frag_stale_wb``) |
| New series in a set whose four ways hold expired series of other keys, port ready and with one way reserved | four taken, the fifth ``FRAG_SET_FULL``, as the model predicts | 6 and 2 rounds, every result equal to the model, old pieces still parked at the new first fragment in 4 of 6 rounds | ``make test`` (``fce_frag_expired_ways``) |
| Results offered while the fragment table refuses write-backs (cover point ``frag_wb_blocked_c``) | hit | 25 cycles in 24 of 40 rounds, counted by its checker, every result equal to the model | ``make test`` (``fce_frag_wb_blocked``) |
| Rule inserts that need relocation moves, five rounds under line-rate traffic | every moved rule still found | 5 inserts after one move and 5 after two (update controller checker), 15 rules moved, 945 flow checks | ``make test`` (``fce_relocate``) |
| Rule update commit, largest of 1,000 random commands under 64-byte line-rate traffic | 3,000 cycles or less | 814 cycles | ``make test`` (``fce_rule_update_hitless``) |
| Rules refused while loading 4,096 random rules over 16 masks | 0 | 0 on three seeds | ``make test`` (``fce_capacity_seed1`` to ``3``, ``search_capacity_seed1`` to ``3``) |
| Formal proofs | every proof decided | 12 of 12 pass within the 1,200 s limit, the merge pool on 8 of its 64 slots, the miss tracker to depth 8, the fragment write-back owner at 2 of 64 sets to depth 9. The ``update_ctrl`` proofs took 257 s (``cut``) and 305 s (``full``) beside ``make test`` | ``make formal`` |
| Mutation table, all 30 rows, every unit in CI (deliberate test bugs in copies) | every row killed or listed | 29 killed, M25 survives and is proved equivalent by eqy | ``make mutants-check`` |
| CI time, ``.ci/run`` on a clean clone | 30 minutes or less on 8 cores | 552 s (9.2 minutes), met. ``make test`` took 393 s with lint (43 s), elab (53 s) and formal (305 s) beside it, then ``make mutants-check`` 151 s | ``.ci/run``, ``TIME`` lines |
| Clean build of ``tb_fce`` and of ``tb_frag``, CI flags, empty compiler cache | under 5 minutes on 8 cores | ``tb_fce`` 169 s, of which 62 s is Verilator's conversion, ``tb_frag`` 62 s, both met. Both at ``-j 4`` in the same ``.ci/run``, with the other testbenches, lint, elab and formal running beside them | ``.ci/run`` (Verilator's Walltime line in ``build/test/build-<bench>.log``) |
| Mutant copy build, one-line change | under 3 minutes | in the same ``.ci/run``, eight rows at a time: ``tb_fce`` 34 to 40 s, ``tb_parser`` 9 to 116 s, ``tb_cache`` 7 to 21 s, ``tb_tracker`` 10 to 61 s, ``tb_search`` 8 to 36 s, ``tb_frag`` 8 to 11 s, all met | ``.ci/run`` (``make mutants-check``) |
| Line and branch coverage per unit, one full run of 124 tests, on this tree before the rule search block split | 90% of each in every unit | met in every unit, lowest the update controller at 96.4% of lines and 96.0% of branches, then the fragment table (98.9% of branches) and the flow cache (99.2%), every other unit 100% | ``make coverage`` |
| Toggle coverage per unit, same run | none | parser 87.6%, hash 99.1%, flow cache 99.3%, miss tracker 99.9%, rule search 100%, update controller 99.8%, fragment table 96.7%, registers 100%, result arbiter 100%, top level 99.6%, RAM and reset wrappers 82.9% | ``make coverage`` |
| Functional cover points, same run | every point hit or listed | 110 of 111 hit, ``frag_wb_known_cover`` not hit (no stimulus reaches it by the specification, not proved) | ``make coverage`` |
| Coherence models | no error | both pass (3.76 million and 1.21 million states) | ``make model`` |

``make synth`` was run on the RTL of this tree and meets both targets. Setup is timed with OpenSTA at the slow corner before placement, on data pins only, with the port budgets of ``syn/constraint.sdc``. The run took 22 minutes, of which Yosys took 20 with 1.2 GB at its peak, on the shared host at a load average of 5 to 11 on 8 cores, beside two layouts.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Flip-flops outside SRAM macros | 40,000 or less | 38,310 | ``make synth`` |
| Worst setup slack at 384 MHz, slow corner, after synthesis, data pins only | 0 ps or more | +345.2 ps, no failing endpoint | ``make synth`` |
| Cells and SRAM macros | none | 327,126 cells, 124 macros, no latch | ``make synth`` |

Per unit, from the same ``make synth`` run (worst setup slack of the paths that end in the unit):

| Unit | Cells | Flip-flops | Macros | Worst setup slack |
|---|---|---|---|---|
| ``cal_parser`` | 50,354 | 9,188 | 0 | +1,323.7 ps |
| ``cal_hash`` | 34,148 | 2,862 | 0 | +1,132.1 ps |
| ``cal_flow_cache`` | 80,768 | 8,505 | 32 | +883.1 ps |
| ``cal_frag_table`` | 53,126 | 5,182 | 36 | +345.2 ps |
| ``cal_miss_tracker`` | 30,151 | 5,027 | 0 | +608.1 ps |
| ``cal_rule_search`` | 42,096 | 4,476 | 56 | +848.1 ps |
| ``cal_update_ctrl`` | 22,487 | 1,125 | 0 | +711.3 ps |
| ``cal_result_arb`` | 1,545 | 252 | 0 | +1,466.8 ps |
| ``cal_regs`` | 12,424 | 1,691 | 0 | +615.8 ps |
| top level (ports, reset synchronizer) | 27 | 2 | 0 | +662.3 ps |

The worst path of the engine, at +345.2 ps, starts at the read row register of the state register file of the fragment table, passes through the flow cache's logic at D and ends at the table's head state register. The same register starts the worst paths into the miss tracker, the rule search, the update controller and ``cal_regs``, and a state macro of the fragment table starts the one into the flow cache, which ends at a way state flop of a cache state bank. Only a layout of the engine will show the wiring on them. No path runs from an input port to an output port.

Gate-level results
------------------

``make gls`` runs the netlist of ``make synth`` with behavioural models of the memory macros (``dv/gls/``). Its two halves were run as ``make gls-reset`` and ``make gls-test`` on the netlist of an earlier ``make synth``, before the fragment entry reservation and the block splits, and have not been run on the netlist whose figures are given under Synthesis.

| Check | Rule | Result | Measured by |
|---|---|---|---|
| Reset from X in Icarus, control outputs after reset | ``hdr_ready``, ``res_valid``, ``pready``, ``pslverr`` never X, ``ID`` read in the first cycle after reset | pass (4,349 checks, 1,636 s) | ``make gls`` (``gls-reset``) |
| Top-level test ``fce_line_rate`` on the netlist in Verilator | every result equal to the reference model | pass (48,381 checks, 278 s), 0 stall cycles at 77.5% and 100% load, hit latency 12 | ``make gls`` (``gls-fce_line_rate``) |

Layout results
--------------

Six layouts made with the unit grid of ``syn/pdn_unit.tcl``, or the block grid, sign off: the units ``cal_result_arb``, ``cal_miss_tracker`` and ``cal_regs`` and the blocks ``cal_cache_state_bank`` of ``cal_flow_cache``, ``cal_frag_park_bank`` of ``cal_frag_table`` and ``cal_parser_walk`` of ``cal_parser``. The figures come from ``syn/pnr_report.py`` at the end of each run. ``cal_result_arb`` was laid out by ``python3 syn/pnr.py --cores 2 --work build/pnr cal_result_arb`` (the command of ``make pnr PNR_DESIGNS=cal_result_arb NUM_CORES=2``), in 12 minutes of flow steps. ``cal_miss_tracker`` was laid out by ``make pnr PNR_DESIGNS=cal_miss_tracker NUM_CORES=3`` and ``cal_regs`` by ``make pnr PNR_DESIGNS=cal_regs NUM_CORES=3``. Its reset values of the configuration have since moved into ``cal_pkg`` (``CFG_RESET``) with the same values, a change of source text that leaves its logic as it was. Each block was laid out by the block step of ``make pnr PNR_DESIGNS=<unit>``. The cache bank was the first step of ``make pnr PNR_DESIGNS=cal_flow_cache NUM_CORES=3``, stopped before the unit step. The park bank and the walk block went through ``lay_out`` of ``syn/pnr.py`` alone with ``PNR_BLOCK=1``, the park bank with ``NUM_CORES=3`` and the walk block with ``NUM_CORES=2``. These are the steps that ``make pnr PNR_DESIGNS=cal_frag_table`` and ``make pnr PNR_DESIGNS=cal_parser`` run first.

| Figure | Target | ``cal_result_arb`` | ``cal_miss_tracker`` | ``cal_regs`` | ``cal_cache_state_bank`` | ``cal_frag_park_bank`` | ``cal_parser_walk`` |
|---|---|---|---|---|---|---|---|
| Cells after synthesis | none | 1,632 | 30,852 | 12,521 | 23,337 | 10,490 | 7,436 |
| Cell area, utilization | none | 237.5 um2, 43.6% | 4,325 um2, 41% | 1,784 um2, 44% | 2,966 um2, 41% | 1,318 um2, 40% | 946 um2, 42% |
| Setup worst slack, WC and BC | 0 ps or more | +502.0 ps and +806.0 ps | +856.3 ps and +1,420.3 ps | +701.0 ps and +881.6 ps | +117.1 ps and +538.3 ps | +203.4 ps and +685.4 ps | +214.9 ps and +1,090.5 ps |
| Hold worst slack, WC and BC | 0 ps or more | +32.6 ps and +45.7 ps | +56.9 ps and +37.4 ps | +34.7 ps and +36.5 ps | +55.4 ps and +49.7 ps | +31.5 ps and +41.6 ps | +55.6 ps and +50.8 ps |
| Total negative slack, setup and hold, both corners | 0 | 0 | 0 | 0 | 0 | 0 | 0 |
| Routing DRC violations | 0 | 0 (244 after the initial route, then 13, 7 and 0) | 0 (7,746 after the initial route, then 884, 435, 8 and 0) | 0 (3,956 after the initial route, then 409, 280, 9 and 0) | 0 (8,007 after the initial route, then 1,108, 839, 10, 2, 2 and 0) | 0 (3,504 after the initial route, then 511, 399, 5 and 0) | 0 (4,275 after the initial route, then 1,056, 804, 32 and 0) |
| Nets without routing | 0 | 0 | 0 | 0 | 0 | 0 | 0 |
| Macros | none | 0 | 0 | 0 | 0 | 0 | 0 |
| Power, WC and BC | none | 0.554 mW and 0.890 mW | 12.2 mW and 19.5 mW | 1.34 mW and 2.11 mW | 1.88 mW and 2.96 mW | 2.28 mW and 3.64 mW | 1.03 mW and 1.63 mW |

The worst hold path of ``cal_result_arb`` is the removal check from ``rst_n`` to a flop of ``arb_tracker_pipe_done``. A run of the same unit in a tree without the unit grid, with the platform's default grid and the same SDC (``make pnr PNR_DESIGNS=cal_result_arb NUM_CORES=2``), also signed off, with +505.0 ps and +807.6 ps of setup slack and +33.0 ps and +45.7 ps of hold slack. Its worst setup path at the slow corner runs from the input ``tracker_arb_valid`` to the output ``arb_frag_wb_result`` and so carries both port budgets.

The runs below were made on the machine shared with other builds, at a load of 6 to 12 on 8 cores, two layouts at a time with 3 cores each. The latest runs of ``cal_miss_tracker`` (3 cores) and ``cal_parser_walk`` (2 cores) ran together and beside ``make synth``, at a load average of 2 to 15 on 8 cores (``uptime``). The first ``cal_regs`` and ``cal_miss_tracker`` runs used the platform's default grid, so the top level cannot power them, and the ``cal_regs`` RTL has changed since its run (registered hash window reads), so neither of those two layouts stands. With 180 ps of insertion delay in the minimum input delay, clock tree synthesis inserted 26 hold buffers in ``cal_miss_tracker`` and none in ``cal_regs``, against 1,701 and 299 before. With the 88 ps of the present SDC it inserted 392 in the latest run of ``cal_miss_tracker``.

| Unit | Command | Furthest step | Figures | Wall time, peak memory |
|---|---|---|---|---|
| ``cal_regs``, default grid, RTL before the registered hash read | ``make pnr PNR_DESIGNS=cal_regs NUM_CORES=3`` | signed off, superseded | 12,468 cells, 1,773.7 um2 at 43.5%, setup +619.7 ps and +852.8 ps, hold +56.2 ps and +37.6 ps, router violations 3,962 after the initial route, then 461, 302, 16 and 0 | 65 minutes, 5.4 GB in detailed routing |
| ``cal_miss_tracker``, default grid | ``make pnr PNR_DESIGNS=cal_miss_tracker NUM_CORES=3`` | signed off, superseded | 35,473 cells, setup +887.5 ps and +1,399.1 ps, hold +63.5 ps and +37.4 ps, router violations 8,757 after the initial route, then 934, 495, 2, 1, 1 and 0 | 138 minutes, 11.8 GB in detailed routing |
| ``cal_miss_tracker``, unit grid, RTL that takes ``DEFAULT_ACTION`` at release | ``make pnr PNR_DESIGNS=cal_miss_tracker NUM_CORES=3`` | signed off | above. The worst setup path at WC runs from ``release_entry_q`` to ``head_q`` | 57 minutes, of which 40 in detailed routing, 10.5 GB |
| ``cal_miss_tracker``, unit grid, RTL before the ``DEFAULT_ACTION`` change, grid before the change for rows beside macros and blocks | ``make pnr PNR_DESIGNS="cal_miss_tracker cal_regs" NUM_CORES=3``, stopped after the miss tracker | signed off, superseded | 30,810 cells after synthesis, 4,290 um2 at 41%, setup +967.9 ps and +1,395.4 ps, hold +62.6 ps and +37.3 ps, power 11.2 mW and 17.8 mW, router violations 7,966 after the initial route, then 946, 494, 5, 3, 3 and 0 | 112 minutes, of which 90 in detailed routing, 10.2 GB |
| ``cal_regs``, unit grid | ``make pnr PNR_DESIGNS=cal_regs NUM_CORES=3`` | signed off | above | 70 minutes, of which 45 in detailed routing, 5.3 GB |
| ``cal_flow_cache``, unit run with both ``cal_cache_state_bank`` instances from the signed-off block, first attempt | the unit step of ``make pnr PNR_DESIGNS=cal_flow_cache NUM_CORES=3``, through ``lay_out`` of ``syn/pnr.py`` with the block's abstract kept | clock tree synthesis, stopped in hold repair 92 minutes into the run | 34,772 cells after synthesis, a 375.5 um square die, 41% utilization after placement. Macro placement took 20 minutes and global placement 17. Setup -30.8 ps after detailed placement with an ideal clock, on the input-to-output path from ``update_cache_pending_index`` to ``cache_tracker_merge_valid_d``. Clock tree synthesis built one tree for the 32 RAM macros and the two block clock pins (average sink wire 665 um) and one for 3,027 register sinks, from a clock pin that the pin placer had put on the far corner. After its setup repair the worst setup slack was +2.1 ps, but 3,978 endpoints failed hold, worst -601 ps at RAM write data pins, and after 40 minutes of hold repair the worst hold slack was still -352 ps | 92 minutes, 1.5 GB |
| ``cal_parser_tail``, block of the split parser (``PNR_BLOCK=1``) at 30% utilization | ``lay_out`` of ``syn/pnr.py`` for the block alone, ``PNR_BLOCK=1 NUM_CORES=3`` | detailed routing, 90% of the initial route with 11,661 violations, stopped for time 80 minutes into the run | 23,654 cells after synthesis, 3,602 um2 at 31% after placement. Setup +819.3 ps and hold +50.0 ps after detailed placement, setup +954.0 ps and hold +36.8 ps after global routing, no overflow, with 48.7% of M2, 42.2% of M3, 27.0% of M4 and 16.5% of M5 used (flow metrics) | 80 minutes, of which 42 in detailed routing |
| ``cal_search_match``, block of ``cal_rule_search`` (``PNR_BLOCK=1``), first attempt | ``lay_out`` of ``syn/pnr.py`` for the block alone, ``PNR_BLOCK=1 NUM_CORES=2`` | pin placement failed: 2,581 ports for 2,192 positions on M4 and M5 at 40% utilization | 7,576 cells after synthesis. ``syn/config.mk`` now gives the block 25% utilization, which lengthens its edge past the 247.8 um that the pin placer asked for | 3 minutes |
| ``cal_cache_state_bank``, block of ``cal_flow_cache``, first attempt | block step of ``make pnr PNR_DESIGNS=cal_flow_cache NUM_CORES=3``, stopped before the unit step | signed off | above | 110 minutes, of which 90 in detailed routing, 8.1 GB |
| ``cal_frag_park_bank``, block of ``cal_frag_table``, first attempt | block step of ``make pnr PNR_DESIGNS=cal_frag_table NUM_CORES=3`` | clock tree synthesis, stopped after 240 repair iterations | 24,089 cells after synthesis. Setup +66.4 ps before placement, -241.5 ps after detailed placement and -157.7 ps (TNS -4,083 ps) after the repair iterations, 31 failing endpoints, all outputs ``bank_candidate_entry``, ``_next``, ``_handle`` and ``_has_next``. The paths ran from the input ``table_result_known`` through the release search and the slot read to those outputs, so they kept only the 40% of the cycle between two port budgets | 8 minutes |
| ``cal_frag_park_bank``, second attempt, release search from bank flops | ``lay_out`` of ``syn/pnr.py`` for the block alone, ``PNR_BLOCK=1 NUM_CORES=3`` | signed off | above | 48 minutes, of which 33 in detailed routing, 4.5 GB |
| ``cal_update_ctrl``, first attempt | ``make pnr PNR_DESIGNS=cal_update_ctrl NUM_CORES=3`` | pin placement failed: 5,261 ports for 3,432 positions on M4 and M5 | 22,403 cells after synthesis | 5 minutes |
| ``cal_update_ctrl``, second attempt | the same, with pins on M4 to M7 | detailed routing, 30% of the initial route with 2,499 violations, stopped 42 minutes into the run | after global routing: 27,226 instances, 3,003 um2 at 45%, setup +465.0 ps, hold +39.5 ps, total negative slack 0, no overflow but 68% of M2, 65% of M3 and 56% of M4 used (flow metrics with global route parasitics) | 42 minutes, 6.1 GB in detailed routing |
| ``cal_rule_search``, earlier run, not counted as an attempt | ``make pnr PNR_DESIGNS=cal_rule_search NUM_CORES=3`` | global placement, after its routability stage, which ended without reaching its congestion target, stopped for time 39 minutes into the run | 35,730 cells after synthesis with 56 RAM macros of 137,113 um2, which take a 353,285 um2 core at 40% utilization, 4,660 ports (macro placer and pin placer logs) | 39 minutes, 0.7 GB |
| ``cal_rule_search``, first attempt | the same | detailed placement, stopped for time 72 minutes into the run | 35,730 cells after synthesis and the same floorplan as the earlier run (4,662 ports). Global placement took 42 minutes and its routability stage again ended at a congestion of 1.02 without reaching its target. After placement repair: 71,155 instances, setup -216.0 ps, total negative slack -4,218.9 ps, hold +38.9 ps (flow metrics, ideal clock, placement parasitics) | 72 minutes, 2.6 GB in global placement |
| ``cal_hash``, first attempt | ``make pnr PNR_DESIGNS=cal_hash NUM_CORES=3`` | detailed routing, initial route finished with 9,611 violations, first repair iteration at 10%, stopped for time 97 minutes into the run | 34,889 cells after synthesis, 1,112 ports, 11,043 um2 core. Clock tree synthesis inserted 48 hold buffers and left setup at +1.3 ps. After global routing: 38,960 instances, 4,668 um2 at 42%, setup -23.9 ps, total negative slack -36.4 ps, hold +19.5 ps, no overflow, 46% of M2, 39% of M3 and 19% of M4 used (flow metrics with global route parasitics) | 97 minutes, 11.2 GB in detailed routing, the initial route alone 53 minutes |
| ``cal_parser``, its block ``cal_parser_build`` (``PNR_BLOCK=1``) | ``make pnr PNR_DESIGNS=cal_parser NUM_CORES=3`` | detailed routing, 50% of the initial route with 5,834 violations, stopped for time 23 minutes into the run | 12,338 cells after synthesis, 2,352 ports for 2,468 positions on M4 and M5. After global routing: 13,394 instances, 1,442 um2 at 42%, setup +122.9 ps, hold +230.0 ps, total negative slack 0, no overflow but 71% of M2 and M3, 62% of M4 and 51% of M5 used (flow metrics with global route parasitics) | 23 minutes, 2.5 GB in detailed routing |
| ``cal_parser_build``, first attempt | the same | detailed routing, 24,572 violations after the initial route and 15,948 after the first repair iteration, stopped for time 61 minutes into the run | the same synthesis and global routing as the run before, with hold +138.0 ps after global routing because of the smaller unit insertion delay. Most violations are end-of-line keep-out, short and spacing violations on M2 to M4 | 61 minutes, 3.3 GB in detailed routing |
| ``cal_parser_walk``, block of the split parser (``PNR_BLOCK=1``), RTL that marks a fragment only when its series key can be read | ``lay_out`` of ``syn/pnr.py`` for the block alone, ``PNR_BLOCK=1 NUM_CORES=2`` | signed off | above. The worst setup path at WC runs from the input ``walk_fixed`` to the walk register ``walk_q`` | 30 minutes, of which 23 in detailed routing, 3.3 GB |
| ``cal_parser_walk``, second attempt, walk register inside the block, RTL before the fragment marking change | ``lay_out`` of ``syn/pnr.py`` for the block alone, ``PNR_BLOCK=1 NUM_CORES=3`` | signed off, superseded | 7,580 cells after synthesis, 953 um2 at 42%, setup +242.9 ps and +1,134.9 ps, hold +52.7 ps and +50.1 ps, power 1.04 mW and 1.64 mW, router violations 3,999 after the initial route, then 892, 757, 8 and 0 | 44 minutes, of which 31 in detailed routing, 3.6 GB |
| ``cal_parser_walk``, block of the split parser (``PNR_BLOCK=1``), first attempt | the block step of ``make pnr PNR_DESIGNS=cal_parser``, run alone through ``lay_out`` of ``syn/pnr.py`` with ``NUM_CORES=4`` and ``PNR_BLOCK=1`` | finished, fails sign-off on setup at WC | 874 um2 at 41.8%, router violations 4,364 after the initial route, 0 after the sixth iteration, 0 unrouted nets. Setup -66.3 ps (TNS -4,293.8 ps) at WC and +906.9 ps at BC, hold +55.5 ps and +51.5 ps, power 0.859 mW and 1.35 mW. The failing paths run from ``walk_q`` through the last three chain steps to the output ``walk_out``, which carries the 30% output budget of a unit port | about 30 minutes on an otherwise quiet machine |

We stopped the second attempt at ``cal_update_ctrl`` for time. It could not have finished by the end of the layout window, and with the miss tracker in detailed routing the two runs held 17 GB and less than 4 GB of the machine was left free. After its two attempts the unit stays a miss with the figures above. Its routing demand after global routing is about twice that of the miss tracker on each lower layer, because its key and mask buses bring 5,261 ports into 27,000 instances, so a later run should lower its core utilization. The runs of ``cal_rule_search`` and ``cal_parser`` were started in the last 40 minutes of the layout window and stopped for time. The parser run was its first sub-unit, ``cal_parser_build``, laid out as a block, which put the block power grid and the M5 routing limit through global routing.

Neither unit run of this release could finish inside the layout window, so we stopped both. The rule search was still in detailed placement after 72 minutes, with clock tree synthesis, pin access and all of detailed routing ahead, and the miss tracker, of the same size, spent 99 minutes in detailed routing alone. The hash run needed 53 minutes for its initial route, and its first repair iteration ran at about the same pace with 9,611 violations to clear. We count each run as the first attempt at its unit, because each showed negative setup slack before routing on a path that needs an RTL change (see Known issues) before a second attempt is worth its two and a half hours. The earlier runs of both units are not counted. We stopped the parser block after its first repair iteration, 21 minutes long, which cleared only 35% of its violations, so it had no prospect of routing before the window closed. We count that run as the first attempt at the block, because its routing demand (71% of M2 and M3 after global routing, with M5 as the top layer of a block) is the failure, and a second attempt needs a lower core utilization for this block in ``syn/config.mk``.

Clock latency at the flops of each unit tree, from ``syn/clock_latency.tcl`` (command above) on ``4_cts.odb`` after clock tree synthesis and on ``6_final.odb`` with the extracted parasitics of the finished layout:

| Unit | Step | Slow corner, smallest and largest | Fast corner, smallest and largest | Hold worst slack with each corner's own smallest latency, WC and BC |
|---|---|---|---|---|
| ``cal_regs`` | clock tree synthesis | 180.1 ps and 219.1 ps | 112.0 ps and 139.0 ps | +29.3 ps and +36.0 ps |
| ``cal_regs`` | finished layout | 155.0 ps and 187.7 ps | 88.2 ps and 107.4 ps | +31.2 ps and +37.6 ps |
| ``cal_miss_tracker`` | clock tree synthesis | 282.9 ps and 325.7 ps | 189.7 ps and 222.6 ps | +84.2 ps and +38.1 ps |
| ``cal_miss_tracker`` | finished layout | 223.6 ps and 255.4 ps | 135.2 ps and 157.2 ps | +83.5 ps and +37.4 ps |
| ``cal_update_ctrl`` | clock tree synthesis | 194.7 ps and 241.7 ps | 124.3 ps and 165.1 ps | +38.7 ps and +30.5 ps |

The 180 ps used for these layouts matches the smallest latency at the slow corner after clock tree synthesis, where it was taken. The routed trees are shorter, and at the fast corner the smallest latency is 88.2 ps in the finished ``cal_regs``, 92 ps less than those runs assumed there. Hold still meets in every layout above when each corner's own smallest latency replaces the 180 ps, so the sign-off of ``cal_regs`` and ``cal_miss_tracker`` stands. ``syn/constraint.sdc`` now takes 88 ps for later runs.

The four units past 40,000 cells are split into blocks of the right size. The cell counts come from ``python3 syn/pnr.py --target synth --work build/pnr_sizes`` with the unit named, the block alone and the rest of the unit with the block as a black box:

| Unit | Block | Block cells | Rest of the unit | RTL split that the layout needs |
|---|---|---|---|---|
| ``cal_flow_cache`` | ``cal_cache_state_bank``, way state and pseudo-LRU flops of the 256 sets of one bank, placed twice | 23,337 | 34,674 cells, the 32 RAM macros and both block instances included | done, two instances of one bank module by set parity |
| ``cal_frag_table`` | ``cal_frag_park_bank``, 32 slots of the park pool with their per-slot logic, placed twice | 10,490 | 32,101 cells, the 36 register file macros and both block instances included | done, two instances of one bank module |
| ``cal_parser`` | ``cal_parser_tail`` and ``cal_parser_walk`` (placed twice), see below | 23,654 and 7,580 | 33,588 cells, the three block instances included | made, see below |
| ``cal_rule_search`` | ``cal_search_match``, the probe data path, see below | 7,576 | 34,425 cells, the 56 RAM macros and the block instance included | done, the probe stages moved out of ``cal_search_probe`` |

The parser is split along its pipeline, with the same stages and ports. ``cal_parser_walk`` holds the IPv6 extension header walk of one level, its two chain stages, the walk and hop registers between them (S2 for the outer headers, S5 for the inner ones) and the walk register after them (S3 and S6), and the unit places it twice. ``cal_parser_tail`` holds the window registers S4 to S6, the inner L4 decode, the key builder ``cal_parser_build`` of cycle 7 and the S7 result register. Every output of both blocks leaves from a flop. The unit's own run keeps the input register, the window registers S0 to S3, the candidate decoders and the other stage registers. The window registers are most of the unit, because each of the 1,024 bits of a stage is a flop with its enable mux. With ``cal_parser_build`` and the two walk instances as black boxes the rest still came to 46,478 cells, more than with ``cal_parser_build`` alone, since the walk logic had been small once flattened with the constant fields of the hop decoders. The parser figures in the table are from ``python3 syn/pnr.py --target synth --work build/pnr_sizes cal_parser``. The rest leaves 6,412 cells of margin below 40,000. The black-box instance of ``cal_parser_tail`` carries the loop variable of its inner transport decoders as a parameter, which the canonicalize step described under Layout removes.

The park pool of ``cal_frag_table`` is built from two instances of one 32-slot bank module, ``cal_frag_park_bank``. Each bank holds its slots and their per-slot logic, and ``cal_frag_park`` keeps only the choice between the banks, the slot count and the release queue, so it stays in the unit's run with the RAM macros. Every slot keeps a known bit of its series, loaded at park and set by each result write to its entry, and every bank keeps its own copy of the search start, so the release search of a bank starts only from bank flops and no path runs from a bank input through the search to a bank output. The bank module has no parameters and 1,030 flops. Its figures come from ``python3 syn/pnr.py --target synth --work build/pnr_sizes cal_frag_table``.

In ``cal_flow_cache`` the way state and pseudo-LRU flops sit in two instances of ``cal_cache_state_bank``, one for the even and one for the odd sets, with 2,816 flops each. The bank select and the pending way count stay in ``cal_cache_state``, in the unit's own run. The figures of that row come from ``python3 syn/pnr.py --target synth --work build/pnr_sizes cal_flow_cache`` on the split RTL, the rest of the unit from its ``synth_stat.txt``. The bank module builds its rows with procedural loops and has no localparam, so its instances carry no parameters.

In ``cal_rule_search`` the probe data path sits in ``cal_search_match``, which ``cal_search_probe`` instances once. The block holds the masked key, the store row hash, the compare of both rows and of the pending rule, and the probe stage registers P0 to P3. Its bank rows leave from the P1 register and its probe result from the P3 register, so no path runs from a block input to a block output. Its inputs are the read data of the key and mask register files and of the store banks, which reach the block pins through the unit's wiring. The request queue, the contexts, the issue arbitration and the completion stay in ``cal_search_probe``, in the unit's own run with the 56 RAM macros, because the issue arbitration drives the register file read addresses in its own cycle and a register there would add a cycle to every probe. The block has no parameters and no macro. ``python3 syn/pnr.py --target synth --cores 2 --work build/pnr_sizes cal_rule_search`` gives, at the slow corner before placement with the port budgets:

| Piece | Cells | Flops | Worst setup slack | Worst path |
|---|---|---|---|---|
| ``cal_search_match`` | 7,576 | 735 | +1,208.7 ps | input ``bank_rdata`` to the P3 index register |
| rest of ``cal_rule_search`` | 34,425 | 3,741 | +771.4 ps | ``update_search_hold`` to ``search_event_probe`` |

The rest leaves 5,575 cells of margin below 40,000. The two pieces hold 4,476 flops, 360 more than the unit before the mask and action registers.

``python3 syn/pnr.py --target synth --cores 2 --work build/pnr_synth cal_parser`` runs to the end. The canonicalize step removed ``Start`` and ``position`` from ``u_build``, and the netlist reader of OpenROAD read the unit's netlist without an error, where the previous run stopped with ``STA-0171``. Its exit status is 1 as for every run that stops before sign-off. The sub-unit runs with ``PNR_BLOCK=1`` and a unit run with ``BLOCKS`` have not been through a finished layout.

A unit run with ``BLOCKS`` was tried up to its power grid on ``cal_parser``, from an abstract of ``cal_parser_build`` taken after placement (``PNR_BLOCK=1``, flow target ``place``, then ``do-generate_abstract`` with ``ABSTRACT_SOURCE=3_place``, a block of 60.8 x 60.8 um). The unit run, made through ``run_flow`` of ``syn/pnr.py`` with the flow target ``floorplan``, synthesized the unit to 45,425 cells with the block taken from its timing model, placed the block and built the grid of ``syn/pdn_unit.tcl`` with the block grid on ``u_build``. ``check_power_grid`` on that grid finds three pieces of M1 rail per supply, each about 1.4 um long, that connect to nothing. The finished ``cal_result_arb`` has none.

On ``cal_flow_cache`` with both ``cal_cache_state_bank`` instances placed (flow target ``floorplan``, with a block abstract taken after placement), that ``syn/pdn_unit.tcl`` stopped with ``PDN-0179`` on three M2 channels above the bottom row of macros, where every point of the first rail lay within the grid's 2 um halo of a macro. The grid now keeps half the row halo around macros and blocks, and it removes the row pieces that no pair of M5 straps crosses, with their tap cells (512 of 1,997 rows there). ``check_power_grid`` then finds every shape of VDD and VSS connected and both block instances and all 32 RAM macros powered. The fix has not been through a finished unit layout, and the 1.4 um pieces of the parser trial were not reproduced.

``python3 syn/pnr.py --target synth`` also times every piece it synthesizes with ``syn/sta.tcl`` and ``syn/constraint.sdc``, at the slow corner before placement and on data pins, and prints a NOTE line with the worst slack, the total negative slack and the ends of the worst path. A block is timed alone with the port budgets. The rest of a unit is timed with each block as a timing model that captures its inputs 30% of the cycle before the clock edge and launches its outputs 30% of the cycle after it, so every path into or out of a block gets the budget of a unit port. On ``cal_parser`` it gives:

| Piece | Before the output registers moved into the blocks | After |
|---|---|---|
| ``cal_parser_walk`` | +356.9 ps, ``walk_q`` to the output ``walk_out`` | +702.0 ps, input ``walk_fixed`` to ``walk_q`` |
| ``cal_parser_tail`` | +365.7 ps, input ``outer_walk_s6`` to the output ``result_c7`` | +1,075.3 ps, ``outer_walk_s6`` to the S7 result register |
| rest of ``cal_parser`` | +816.4 ps, ``pipe_hold`` to the walk advance | +814.4 ps, the same path |

The first layout of ``cal_parser_walk`` missed setup by 66.3 ps on the path that has +356.9 ps here, so placement and wiring took about 420 ps from it. Figures before placement are therefore only a first filter for a block or unit port.

We stopped the run of ``cal_parser_tail`` for time, before it showed a failure, so it is not counted as an attempt. Its timing after global routing has ample margin, and the violations of its initial route are about 1.5 times those of ``cal_cache_state_bank``, which cleared in six repair iterations.

The first unit run of ``cal_flow_cache`` is the first layout of a unit with RAM macros to reach clock tree synthesis. Its clock tree was 300 to 560 ps deep at the fast corner, against the 88 ps of launching latency that a unit input is given, so hold failed on thousands of paths from the unit inputs, and the run could not have finished in the layout window. We count it as the first attempt at the unit. The clock pin and macro cluster settings described under Layout take the repair to 184 endpoints of at most 25.6 ps on a copy of this placement. A second attempt needs them, and the path from ``update_cache_pending_index`` to ``cache_tracker_merge_valid_d`` must start or end at a flop. The units ``cal_frag_table`` and ``cal_parser`` have not been laid out as units. The top assembly was tried with ``python3 syn/pnr.py --partial --cores 2 --work <work> cal_fce`` on the units that have an abstract, in a work folder holding a copy of each abstract:

| Trial | Units | Furthest step | Result |
|---|---|---|---|
| 1 (``--target floorplan``) | ``cal_regs`` and ``cal_miss_tracker``, laid out before with the platform's default grid | power grid, stopped | Synthesis with both units as blocks, floorplan of 143.4 x 221.7 um with both units where the floorplan put them. The grid then stops with ``PDN-0006`` (VSS on M6 is blocked by obstructions on M7 for ``u_miss_tracker``), as expected for power pins under the unit's own M7 wiring. |
| 2 (``--target grt``) | ``cal_result_arb`` with ``syn/pdn_unit.tcl`` | global routing | Die 57.6 x 57.8 um. Six M7 to M8 vias on the unit for each supply, and ``check_power_grid`` finds every shape of VDD and VSS connected. The result pins sit on the die edge next to the unit. 107 nets routed without overflow, with 145 units of demand on M9 and 1 on M8. |
| 3 (``--target finish``) | ``cal_result_arb`` with ``syn/pdn_unit.tcl`` | finished layout, 9 minutes of flow steps | Router violations 2 after the initial route, then 1, 1 and 0, no net without routing, 83 um of wire on M9. Setup worst slack +1,320.4 ps at WC and +1,465.0 ps at BC, hold +20.4 ps and +25.6 ps, total negative slack 0. The worst paths run from the port ``res_ready`` into the timing model of the unit. ``syn/pnr_report.py`` prints PASS for these figures, and ``syn/pnr.py`` then ends with exit status 1 because the top level was partial. |
| 4 (``--target finish``) | ``cal_miss_tracker`` with ``syn/pdn_unit.tcl`` (the abstract of its superseded signed-off run) and ``cal_result_arb``, laid out again for the trial | finished layout, 46 minutes of flow steps, 4.2 GB | Floorplan of 173.6 x 136.1 um, both units in one row in pipeline order with 12 um channels. The grid has 100 M7 to M8 vias on the miss tracker and 6 on the result arbiter for each supply, and ``check_power_grid`` finds every shape of VDD and VSS connected. The 41 result pins sit on the right edge from 16.2 to 41.6 um, along the result arbiter, which is 16.1 um from that edge. Global routing put 180 nets on 11,800 um of wire without overflow and used 2.05% of M8. Router violations 41 after the initial route (shorts and spacing on M6 to M8, end-of-line spacing on M2), then 0, no net without routing, 3,964 um of wire on M8 and 487 um on M9. Setup worst slack +1,087.6 ps at WC and +1,420.7 ps at BC, hold +74.4 ps and +33.0 ps, total negative slack 0. ``syn/pnr_report.py`` prints PASS, and ``syn/pnr.py`` ends with exit status 1 because the top level was partial |

The fourth trial holds two connected units. ``cal_result_arb`` was laid out again for it with ``python3 syn/pnr.py --cores 2 --work <work> cal_result_arb`` and signed off with the figures above, in 17 minutes and 1.5 GB. The miss tracker came from its signed-off run before the ``DEFAULT_ACTION`` change, now superseded. A copy of an abstract needs ``<unit>.lef``, the timing models ``<unit>_typ.lib``, ``<unit>_WC.lib`` and ``<unit>_BC.lib``, and ``6_final.gds`` of the unit's results folder, which the flow's block support and ``syn/config.mk`` read. The command was ``python3 syn/pnr.py --cores 2 --work <work> --partial --target finish cal_fce``. It is the first run whose sign-off report has the worst path between each pair of placed blocks. We also timed those paths after global routing, with the same section of ``syn/signoff.tcl`` sourced in OpenROAD on ``5_1_grt.odb`` with both corners' libraries and the global routing parasitics:

| Paths | Setup worst slack, WC and BC | Hold worst slack, WC and BC |
|---|---|---|
| ``u_miss_tracker`` to ``u_result_arb``, sign-off | +1,384.1 ps and +1,687.8 ps | +583.8 ps and +584.8 ps |
| ``u_result_arb`` to ``u_miss_tracker``, sign-off | +1,984.2 ps and +2,210.3 ps | +216.3 ps and +177.9 ps |
| ``u_miss_tracker`` to ``u_result_arb``, global routing | +1,337.3 ps and +1,644.3 ps | +661.7 ps and +647.7 ps |
| ``u_result_arb`` to ``u_miss_tracker``, global routing | +1,995.7 ps and +2,248.7 ps | +206.4 ps and +157.5 ps (``arb_tracker_pipe_done``) |

Every path between the units is timed through the unit models at both corners, with the clock latency of each unit inside its model. The top-level clock tree does not balance the units against each other. After global routing it reaches the clock pin of the miss tracker at 218.0 ps and that of the result arbiter at 134.6 ps (WC), of which 94 ps is the wire to the miss tracker's pin. Hold between units has margin here, but the skew can grow with the distances of the whole die. The pins of a unit are placed by its own run, which does not know its neighbours. Most of the miss tracker's pins toward the result arbiter sit on its far edge, so those nets cross the unit on M8.

The detailed router is the limit of the top assembly. Its initial route took 18.5 minutes on 2 threads for 180 nets in this 0.024 mm2 die, against 29 minutes on 3 threads for the 30,954 nets of the miss tracker in 0.011 mm2, and the one repair iteration that cleared the 41 violations took another 20.6 minutes. The router works through the die tile by tile, so its time follows the die area rather than the number of nets. Detailed routing took 39 minutes of the 46, with 4.1 GB at its peak in the router's log. The steps before it took 4 minutes and the steps after it 2 minutes.

We estimated the die of the whole engine with the floorplan function of ``syn/pnr.py`` and these unit sizes, each the side of a square core as the flow makes it:

| Unit | Side | Source |
|---|---|---|
| ``cal_parser`` | about 133 um | estimated from 50,402 cells at 0.14 um2 a cell, the figure of the laid-out units |
| ``cal_hash`` | 105.1 um | core of its first attempt (11,043 um2) |
| ``cal_flow_cache`` | 375.5 um | floorplan step of a unit run with both state banks placed, not yet finished when this was written |
| ``cal_miss_tracker`` | 103.9 um | LEF of its abstract before the ``DEFAULT_ACTION`` change (104.4 um in the latest run) |
| ``cal_rule_search`` | 594.4 um | core of its first attempt (353,285 um2), before the registered store rows |
| ``cal_frag_table`` | about 210 um | estimated from 52,570 cells and 36 register file macros of at most 281 um2 |
| ``cal_update_ctrl`` | 81.7 um | 3,003 um2 at 45% in its second attempt |
| ``cal_result_arb`` | 25.5 um | LEF of its abstract |
| ``cal_regs`` | 63.9 um | 1,773.7 um2 at 43.5% in its first run |

The function gives a die of 1,054.6 x 1,014.1 um (1.07 mm2), of which the units cover 0.59 mm2. The first row holds the parser, the hash, the flow cache and the miss tracker and is 375.5 um high. The second row holds the rule search at the right end and then the fragment table, the update controller, the result arbiter and the registers, and it is as high as the rule search. The function places the large units without overlap, because a row is never narrower than the widest unit and its channels, but it handles them poorly:

- Every row is as high as its tallest unit, so 45% of the die holds no unit, mostly above the small units of the second row. The die is almost square instead of twice as wide as it is high.
- The result arbiter lands at the lower left corner, about 1,140 um (Manhattan, centre to centre) from the flow cache and 1,260 um from the miss tracker. Repeaters can only go into the 12 um channels, and with the figures of ``syn/rc_top.tcl`` an unbuffered 1.2 mm wire on M8 has an Elmore delay of about 1.3 ns, half the cycle.
- The update controller brings 5,261 pins onto the 327 um edge of an 82 um unit, about 1,300 a side, and each of its nets has to climb to M8 or M9 inside the 12 um channel beside it. The channel width has not been tried against that density.

From the unit ports of the RTL, the whole top level has about 7,800 nets driven by units and 1,100 driven by input ports, with 19,000 unit pins in all. The die is 45 times the area of the fourth trial. If the router's time follows the area as in the trials, the initial route alone would take about 14 hours on 2 threads, and each repair iteration about 15 hours, which no layout window here allows. Its memory, 4.1 GB in the trial, grew during the route and cannot be scaled with any confidence, so the full run needs a memory measurement on a cut-down die before it is started beside other layouts. The steps before detailed routing took 4 minutes and 0.62 GB in the trial. They handle few cells at the top level, so we expect them to stay short at full size, but global routing on the larger grid has not been measured.

Known issues
------------

Each line is a missed target, a failing test, an unbuilt feature or a known weakness, with its reason.

- The capacity trace meets the hit ratio target by 0.02% (``fce_zipf_capacity``, 90.02%). At seed 32 its 200,000 headers touch 19,953 flows and the rule search ran 19,956 times, so nearly every miss is the first header of a new flow and no cache could do better on this trace. The trace follows the flow statistics of the reference document "Hardware acceleration of traffic classifiers" (chapter on flow caching), where most flows are short. Earlier draws of the same trace definition, from the shared random stream, touched between about 19,500 and 24,000 flows, so the figure passes or misses with the draw, not with the design. The seed is the one the test has always used.
- Layout is closed with the unit or block grid for ``cal_result_arb``, ``cal_miss_tracker``, ``cal_regs`` and the blocks ``cal_cache_state_bank``, ``cal_frag_park_bank`` and ``cal_parser_walk`` only. ``cal_update_ctrl`` missed after two attempts (its best run reached detailed routing). ``cal_rule_search`` and ``cal_hash`` were stopped for time in their first attempts, in detailed placement and in detailed routing, and the RTL changes that each needed before a second attempt are made (see below), but neither has been laid out again. The parser block ``cal_parser_tail``, the rule search block ``cal_search_match``, and the unit runs of ``cal_parser``, ``cal_flow_cache``, ``cal_frag_table`` and ``cal_rule_search`` with their blocks placed, are still to be made. The first attempt at ``cal_flow_cache`` stopped in clock tree synthesis with hold failing by up to 601 ps at its RAM macros (see Layout results). The top assembly has been tried on ``cal_miss_tracker`` and ``cal_result_arb`` to a finished layout, not signed off because it is partial, and the router's time on the whole die is estimated at about 14 hours for its initial route on 2 threads (see Layout results). The gate-level netlist test and the reset check from X of the release rules have not been run on a laid-out netlist.
- ``cal_rule_search`` registers the rule store rows, the group mask and the action RAM entry that it sends to the update controller, so ``search_update_bank_rdata``, which missed setup by 216 ps after placement repair in the first layout of the unit, ``search_update_mask_rdata`` and ``search_update_act_rdata`` start at flops, and the update controller takes each one cycle later. ``search_arb_act_data`` still leaves straight from the action RAM, because it feeds the result port register in cycle 11 of a hit and a register would lengthen the hit latency. It had +1,515.1 ps to +1,604.8 ps before placement with the other two ports, in the run before the split, and has not been timed since. The unit is now laid out with ``cal_search_match`` as a block. Neither the block nor the unit has been laid out since the split. On this RTL ``make lint``, ``make elab``, the eight ``search_*`` tests, ``fce_rule_update``, ``fce_rule_update_hitless`` (largest commit 814 cycles, against 812 before), ``fce_coh_update_stale_fill``, ``fce_coh_update_index_reuse``, ``fce_held_update``, ``fce_capacity_seed2`` and both ``update_ctrl`` proofs of ``make formal`` passed. ``fce_relocate``, ``fce_capacity_seed1`` and ``3`` and ``make mutants-check`` for the rule search and update controller rows have not been run on it.
- The register read of ``cal_hash`` now comes from a register loaded in the setup phase of the APB transfer, so no port path ends at its read data, and reads keep one wait state. ``make synth SYN_TOP=cal_hash`` gives +522.2 ps, against +351.6 ps before. Its worst path is now the cache set hash from ``parser_result_s7`` to ``hash_cache_set_s7``, an input-to-output path that keeps 40% of the cycle in a unit run. The read path lost about 375 ps between synthesis and global routing in the first attempt, so the set hashes may come to about +150 ps after layout. The unit has not been laid out again.
- The parser blocks now register their outputs inside them (the S3 and S6 walk registers in ``cal_parser_walk``, the S7 result register in ``cal_parser_tail``). The first layout of ``cal_parser_walk``, with the walk register outside, missed setup at the slow corner by 66.3 ps on ``walk_q`` to ``walk_out``. With the register inside, the block signs off with +214.9 ps at the slow corner (``make pnr`` block step, see Layout results). ``cal_parser_tail`` has been laid out to 90% of its initial route and stopped there for time (see Layout results).
- ``cal_frag_table`` now registers ``FRAG_TIMEOUT``, ``FRAG_PRESCALE`` and ``EXCEPTION_ACTION`` at its input, compares the way ages with the timeout in the cycle before D, and decides an allocation without the park lists. Before the change, ``python3 syn/pnr.py --target synth --cores 2 --work build/pnr_sizes cal_frag_table`` gave -493.1 ps (TNS -17,733.6 ps) for the rest of the unit, on a path from ``cfg`` (``FRAG_TIMEOUT``) through the age compare, the way choice at D and an unbuffered inverter of high fanout to the search start of a park bank. Its only input-to-output paths ran from ``cfg`` to ``frag_cache_tag_d`` (+10.9 ps), ``frag_cache_tag_valid_d``, ``frag_cache_bypass_d`` and ``frag_arb_result_s10``, and the new register now ends each of them. The worst path that did not start at ``cfg`` ran from one park bank's output through the allocation at D and the sweep check into the other bank (+132.4 ps in the 40% of the cycle between two block port budgets). The changed RTL has not been through that command yet, so its slack before placement is not known, and the unit has not been laid out.
- The platform gives M8 and M9 no wire resistance or capacitance. ``syn/rc_top.tcl`` takes M7's figures for both in the top level's estimates before extraction, which is not a measured figure. Sign-off reads the extracted parasitics, whose rules cover both layers.
- In the trial of ``cal_parser`` with its sub-unit placed, ``check_power_grid`` found three unconnected M1 rail pieces of about 1.4 um per supply after the grid was built. ``syn/pdn_unit.tcl`` now removes row pieces that no strap pair crosses, which would remove such pieces, but the parser case was not run again and no unit with blocks has been through a finished layout. The flow does not run that check, so a cell placed on such a piece would go unnoticed.
- The units are placed by a fixed rule (rows in pipeline order, 12 um channels), not by their connections, and the top-level pins only by the unit they belong to. With the sizes of all nine units the rule leaves 45% of the die empty and puts the result arbiter about 1.2 mm from the flow cache and the miss tracker, with repeaters only in the channels. The 12 um channel has not been tried beside the 5,261 pins of ``cal_update_ctrl``.
- ``make gls`` needs about an hour on a shared host, because Verilator runs out of memory on the whole flattened netlist, so each unit is built as a library of its own. Only ``fce_line_rate`` has been run on the netlist.
- Only the port checker ``cal_fce_sva`` runs at gate level. The unit, RAM wrapper and fragment connection checkers are bound to RTL modules or internal signals that the netlist does not have.
- Fragments stall the input. Two-fragment datagrams whose first fragments hit, with both pieces in one set, gave 6 input stall cycles in 4,000 headers at 77.5% of cycles and 14 at 100% (``make test``, ``fce_frag_rate``).
- An entry stays reserved while its first fragment's result is inside the engine, which a held result port can stretch without bound. A set whose four ways are reserved refuses every new series with ``FRAG_SET_FULL`` until a write-back is taken, as ``doc/interface.rst`` specifies.
- A cache hash key write (``hash_cache_flush``) clears every fragment entry, the reservations included. A write-back still owed would then reach a new series in the same entry. This cannot happen because the write is refused unless the engine is empty, but ``doc/interface.rst`` does not tie the two together, and only the checker ``cal_frag_owner_sva`` asserts it.
- ``fce_frag_expired_ways`` cannot see at the ports whether the sweep had already freed the expired series when the new series came to their set. In 4 of its 6 rounds with the port ready, every old piece was still parked when the new first fragment was accepted (14 of 20 pieces in all, ``make test``).
- ``tb_tracker`` checks each fragment tag against one made from the packet handle. The tag is now the 8-bit entry index, so handles alias and that check is weaker than before.
- The sweep-bound assertion of ``tb_frag`` has one cycle of margin, because the unit testbench applies the hold request one cycle later than the engine does.
- The sweep-bound checks count the sweep time from the ``FRAG_TIMEOUT`` and ``FRAG_PRESCALE`` register values, while ``cal_frag_table`` ages its series by its own registered copy, one cycle later, so after a write the checks allow one cycle less than the specification does.
- ``make coverage COVERAGE_JOBS=2 SIM_BUILD_JOBS=2`` took 4,358 s (73 minutes) in its last full run on the shared host, against the half hour that CI aims at. That run was made on this tree before the rule search block split, the fixed counter check of ``tb_fce`` and the four fragment stress tests, with 124 tests, of which ``fce_enable_gate`` then failed on the counter check and wrote no data file. It fails on one cover point, ``frag_wb_known_cover``, a write-back into an entry whose result is already known. By the specification no stimulus reaches it, because a series takes one first fragment and a write-back reaches only its own allocation (see ``doc/verification.rst``), but this is not proved for the RTL, so the point is not listed as unreachable. The per-point counts in ``doc/verification.rst`` are still those of the run before.
- Verilator counts 0 for the arms of the ``case`` in ``read_schedule`` of ``cal_update_reloc`` although they run, which costs the update controller 7 lines and 7 branches. Five ``else`` arms that saturate wait counters in the flow cache and the fragment table are not hit, and are not excluded because their reach is not proved.
- The known bit that each park slot keeps is checked against the table's known bit of its entry in every cycle by the assertion ``frag_park_known`` in simulation only. The formal harness of the fragment table does not cover it.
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
- The build targets are met with little margin on a loaded host. In the last ``.ci/run`` the clean build of ``tb_fce`` took 169 s on a quiet host and 234 s beside a layout and ``make synth`` (load average up to 14.8), against 5 minutes, and the slowest mutant copy (M01, ``tb_parser``) took 116 s and 177 s, against 3 minutes.
- ``dv/scripts/run_coverage.py`` still builds ``tb_frag`` at ``-O0``, for a reason that no longer holds since its per-cycle task became a class task. An instrumented build at a higher level has not been measured.
- The fragment part of the reference model gives the non-first fragments of a series whose result is a parser code the ``EXCEPTION_ACTION`` value at the first fragment's acceptance, and checks a parked fragment that leaves with ``FRAG_TIMEOUT`` against the register value at its transfer, while the specification applies a write to every header accepted after it completes. A test that writes ``EXCEPTION_ACTION`` while such a series is live, or while fragments are parked, could therefore fail on a correct design. No test does, and ``fce_action_exception`` writes it only around unfragmented traffic.
- The scoreboard does not accept a changed ``DEFAULT_ACTION`` or ``EXCEPTION_ACTION`` value for a result transferred in the cycle in which the write completes, which the specification would allow for a header in flight. The result port register is loaded before that cycle, so the engine cannot offer it.
- The tests check the offer of timed-out parked fragments only against a margin of 256 cycles after the latest cycle in which their series must be freed, not against the tighter bound that ``doc/interface.rst`` gives from the cycle of the free, which is not visible at the ports for a free by the sweep.
- No test writes ``EXCEPTION_ACTION`` while fragments are parked, time out or take an exception series' code, so those paths of the fragment table follow the write rule by reading of the RTL only.
- ``tb_tracker`` never changes ``DEFAULT_ACTION``, so the miss tracker's read of the register at release is checked only at the top level (``fce_action_merge``, ``fce_action_delete``) and by the assertion ``tracker_no_match_takes_register``.
- The parser assertion ``fragment_key_readable`` fails only on a marked fragment whose key cannot be read. That a readable fragment is marked is checked against the model by ``parser_unit_frag_sweep`` alone.
