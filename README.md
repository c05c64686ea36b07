Calamansi-FCE
=============

Version 1.0. The ``ID`` register reads 0xCA1F0100 (device 0xCA1F, version 1.0).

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
| ``make coverage`` | the regression with Verilator line and functional coverage in its own build folder, reported per unit and per cover bin, outside CI |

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

Measured results
----------------

Every figure below names the target that measured it. The test, formal and mutant figures come from one run of ``.ci/run`` on a clean clone of this release (43 minutes on 8 cores, 154 checks passed, none failed), in which 91 tests passed and the one known failure failed as listed. The tests print their figures on ``MEASURE`` lines in ``build/test/<test>.log``.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Input stall cycles, all-hit 64-byte stream at 77.5% and at 100% of cycles | 0 | 0 and 0 | ``make test`` (``fce_line_rate``) |
| Hit latency, largest | 12 cycles or less | 12 cycles | ``make test`` (``fce_line_rate``) |
| Hit ratio on the capacity trace (20,150 flows, 200,000 headers) | 90% or more | 89.9%, missed | ``make test`` (``fce_zipf_capacity``) |
| Hit ratio on the Zipf flow-order trace, cold cache (365 flows) | none | 98.2% | ``make test`` (``fce_zipf_order``) |
| Probes per search, capacity trace and Zipf trace | none | 15.4 and 15.3 | ``make test`` (``fce_zipf_capacity``, ``fce_zipf_order``) |
| Input stall cycles with 85% result readiness | none | 126,561 in 200,000 headers, 2,650 in 20,000 | ``make test`` (``fce_zipf_capacity``, ``fce_zipf_order``) |
| Parked fragment released after its first fragment's result, largest, dense stream | 1,024 cycles (test plan) | 38 cycles | ``make test`` (``fce_frag_dense``) |
| Rule update commit, largest of 1,000 random commands under 64-byte line-rate traffic | 3,000 cycles or less | 826 cycles | ``make test`` (``fce_rule_update_hitless``) |
| Rules refused while loading 4,096 random rules over 16 masks | 0 | 0 on three seeds | ``make test`` (``fce_capacity_seed1`` to ``3``, ``search_capacity_seed1`` to ``3``) |
| Formal proofs | every proof decided | 11 of 11 pass, the merge pool on 8 of its 64 slots, the miss tracker to depth 8 | ``make formal`` |
| Mutants in CI: parser, rule search, update controller, flow cache, miss tracker, fragment table (deliberate test bugs in copies) | every row killed or listed | 22 of 23 killed, M25 survives and is proved equivalent by eqy | ``make mutants-check`` |
| Mutation table, all 28 rows | every row killed or listed | 22 killed, 1 proved equivalent by eqy (M25), 5 not run (hash and registers) | ``make mutants``, ``make mutants-prove`` |
| Line and branch coverage per unit | 90% of each in every unit | every unit at 96.4% or more (lowest: update controller, 96.7% of lines, 96.4% of branches), on the RTL before the last timing changes | ``make coverage`` |
| Functional cover points | every point hit or listed | all but four hit, the four listed in ``doc/verification.rst`` | ``make coverage`` |
| Coherence models | no error | both pass (3.76 million and 1.21 million states) | ``make model`` |

Synthesis (``make synth``) has not been run on this release. The figures below are from the last run, on the engine before its last three timing changes (the fragment decision at D taken from flops, the fragment results in a register file, the registered APB read data) and before the install buffer and relocation changes. A run started on this release had not finished synthesis when these figures were written.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Flip-flops outside SRAM macros | 40,000 or less | 37,033 | ``make synth`` |
| Worst setup slack at 384 MHz, slow corner, after synthesis, data pins only | 0 ps or more | -418.3 ps, missed (fragment decision at D, since restructured) | ``make synth`` |
| Cells and SRAM macros | none | 345,984 cells, 123 macros (124 now, by ``make elab``) | ``make synth`` |

Per unit, from the same ``make synth`` run (worst setup slack of the paths that end in the unit):

| Unit | Cells | Flip-flops | Macros | Worst setup slack |
|---|---|---|---|---|
| ``cal_parser`` | 50,693 | 9,194 | 0 | +1,325.9 ps |
| ``cal_hash`` | 33,727 | 2,819 | 0 | +1,388.1 ps |
| ``cal_flow_cache`` | 75,943 | 8,514 | 32 | +262.0 ps |
| ``cal_frag_table`` | 76,347 | 4,994 | 35 | -418.3 ps (837 of 7,555 endpoints) |
| ``cal_miss_tracker`` | 34,568 | 5,803 | 0 | -53.6 ps (489 of 5,803 endpoints) |
| ``cal_rule_search`` | 35,850 | 2,634 | 56 | +168.4 ps |
| ``cal_update_ctrl`` | 24,763 | 1,117 | 0 | +73.3 ps |
| ``cal_result_arb`` | 1,856 | 300 | 0 | +1,450.4 ps |
| ``cal_regs`` | 12,216 | 1,656 | 0 | +120.6 ps |
| top level (ports, reset synchronizer) | 21 | 2 | 0 | -195.9 ps (``psel`` to ``prdata``, since registered) |

Since that run, unit synthesis (``syn/synth.py --top <unit>``) gave ``cal_flow_cache`` 77,960 cells (was 80,038 alone), ``cal_update_ctrl`` 22,403 cells (was 24,384 alone) and ``cal_regs`` +717.2 ps worst slack alone. These are units on their own, with every port budgeted as a top-level port.

Gate-level results
------------------

``make gls`` runs the netlist of ``make synth`` with behavioural models of the memory macros (``dv/gls/``). Its two halves were run on the netlist of this release as ``make gls-reset`` and ``make gls-test``.

| Check | Rule | Result | Measured by |
|---|---|---|---|
| Reset from X in Icarus, control outputs after reset | ``hdr_ready``, ``res_valid``, ``pready``, ``pslverr`` never X, ``ID`` read in the first cycle after reset | pass (4,349 checks, 1,636 s) | ``make gls`` (``gls-reset``) |
| Top-level test ``fce_line_rate`` on the netlist in Verilator | every result equal to the reference model | not finished, see Known issues | ``make gls`` (``gls-fce_line_rate``) |

Layout results
--------------

One unit layout was run this release, ``cal_miss_tracker`` (``make pnr PNR_DESIGNS=cal_miss_tracker NUM_CORES=3``), on the RTL before the last fragment changes, which do not touch that unit. After global routing it had 35,473 cells at 42% utilization (5,063 um2), a worst setup slack of +829.5 ps at the slow corner with no negative slack, and a worst hold slack of +39.7 ps, with parasitics estimated from the global routes. Detailed routing ran for 65 minutes on three cores and reached 80% of its first iteration with 5,539 violations, and was stopped for time, so there is no sign-off figure. No other unit and no top assembly has a layout.

Known issues
------------

Each line is a missed target, a failing test, an unbuilt feature or a known weakness, with its reason.

- The hit ratio on the capacity trace is 89.9% against the target of 90% (``fce_zipf_capacity``, a known failure). The trace follows the flow statistics of the reference document "Hardware acceleration of traffic classifiers" (chapter on flow caching), and most of its flows are short: 20,150 flows in 200,000 headers, with about as many misses. Nearly every miss is the first header of a new flow, so no replacement policy or cache size would reach 90% on this trace. ``fce_zipf_order`` touches only 365 flows in 20,000 headers, so its 98.2% mostly reflects cold misses.
- The capacity trace is not the same from one build to another for the same seed: 23,604 flows (88.2%) in the previous release's run, 20,150 (89.9%) in this one, and 19,482 (90.3%) under the coverage build. The figure therefore depends on the build. The likely cause, not yet confirmed, is that the trace generator shares a random stream with other testbench activity, and the test should take the trace from a generator of its own.
- ``make synth`` has not been run on this release (see Measured results), so the setup slack of the restructured fragment decision, the registered APB read path and the final flop count are not measured. The last run missed setup by 418.3 ps on the fragment decision path and by 195.9 ps on ``psel`` to ``prdata``, and met the flop limit with 37,033.
- Layout is not closed. Only ``cal_miss_tracker`` reached detailed routing this release, and ``cal_hash`` in the previous one (60% of the first iteration, 5,169 violations). Both were stopped for time, and the detailed router needed about 11 GB for the miss tracker. The top assembly from unit abstracts has not been run, and it still needs a floorplan with a pin placement for each unit.
- The top-level test on the release netlist (``make gls``, ``gls-fce_line_rate``) has not finished. Verilator runs out of memory on the whole flattened netlist on a shared host, so ``make gls`` builds each unit as a library of its own, which takes about 20 minutes for the units and as long again for the testbench. The flow was built and run end to end on an older netlist only, where the test failed at once on the APB wait cycles of that older RTL. ``doc/verification.rst`` has the details.
- Only the port checker ``cal_fce_sva`` runs at gate level. The unit, RAM wrapper and fragment connection checkers are bound to RTL modules or internal signals that the netlist does not have.
- The fragment generation is 12 bits. A first fragment's write-back is taken for current if its entry was allocated a multiple of 4,096 times while the write-back was in flight, and no bound on that flight time has been proven (design review F1).
- In ``frag_random_seed2`` a write-back reached an entry in the cycle a release or D read it, which a new assertion caught before the same-entry guard was added. The guard now makes the write-back wait, but which case sends a write-back to an entry whose result is already known has not been found. It may be linked to F1.
- The specification does not say by when the sweep frees an expired series. The model assumes ``FRAG_TIMEOUT`` plus 2 ticks plus 64 cycles, and the fragment timeout checks depend on that.
- The fragment table's same-cycle paths (an allocation in the cycle a younger header reads its set, design review F3, and the state forwarded into the head register) are reached only by random tests through the register file model's random read data, with no directed test.
- The ``FRAG_TIMEOUT`` counter event fires when the result arbiter takes a timed-out fragment into the port register, which can be a few cycles before its transfer, so a counter read in between can be one ahead of the transfers seen at the port.
- The reference model leaves two fragment points to the tests to avoid, because the specification does not settle them: whether a first fragment with a parser exception records its byte range when it fails a range check elsewhere in its series, and whether a last fragment that ends below a recorded range is refused.
- Coverage was measured on the engine before the last timing and wide-logic changes, and ``make coverage`` has not finished in one pass (seven unit tests were rerun separately and merged). Four functional cover points are not hit and need tests: an insert refused with ``STATUS_TABLE_FULL``, a forced fill slot, a parked series timing out while its first fragment is in the miss tracker (its test failed in that run and wrote no data), and the result port held across an update. The per-value bins of the exception code and profile points have not been run under coverage. Toggle coverage is not reported.
- ``make formal`` proves the merge pool on slots 0 to 7 only (the proof over all 64 slots timed out after 600 s) and the miss tracker to depth 8 only.
- The hash and register rows of the mutation table (M05, M06, M28 to M30) have not been run, because each verilates ``tb_fce`` anew and their run was stopped for time. They stay out of CI for the same reason. Rows M07 to M11 and M15 to M22 were recorded before the last flow cache, rule search and update controller changes, and CI runs them again on every landing. M23 left the table because the fragment table line it changed is gone. The table was first committed after its runs had started, although it was drawn before them.
- The install buffer of ``cal_flow_cache`` keeps four 328-bit keys (1,312 flops) and four key compares. They hold the only copy of a waiting miss key in the cache, so removing them needs a read port on the rule search's miss key file or a key write port at D, which is an architecture change.
- The relocation search in ``cal_update_reloc`` still hashes the low 2 bits of the other row of each of the four residents it reads per cycle. A store slot keeps only the high 9 bits of that row, because two slots of 370 bits fill the nineteen 2048 x 39 macros of a bank to one bit. Relocation moves are exercised in ``tb_search`` only, as the top-level rule tests placed every insert directly.
- An APB master that drops an access while the engine is in reset can cause one spurious access in the first cycle after reset. ``doc/interface.rst`` requires the master to keep the access on the bus.
- During an insert, a valid way whose key matches the new rule is stale even when a post-update search filled it, so such a flow gets no hits until commit. A per-way epoch bit would avoid this.
- A flow that keeps merging into a miss entry in every cycle in which its chain would empty keeps that entry from requesting its fill while no update runs. Results stay correct and leave through the chain, but the way stays pending.
- While an update is in flight MISS counts re-owned ways and FILL leaves out dropped and discarded fills. The specification leaves counts open during an update, and the model bounds MERGE only by HIT.
- Re-own at D is tested only at the top level, because the cache unit testbench's tracker stand-in has no predecessors. Fills ahead of their install (coherence case 5) are checked only through later hits, because the write order is not visible at the ports.
- In ``cal_regs`` the command valid towards the update controller is not gated by reset. The controller is held in the same reset, so nothing can act on it, but no check covers it.
- ``syn/synth.py`` run on a unit alone ends with a failure for the missing reset synchronizer flops, which exist only in ``cal_fce``. Its figures are still printed.
- ``tb_fce`` and ``tb_frag`` each take 10 to 15 minutes to build, because Verilator writes single generated C++ files of 10 to 19 MB. CI shares one compiler cache between the test builds and the mutant copies.
