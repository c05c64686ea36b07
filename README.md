Calamansi-FCE
=============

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
- Fragment table beside the flow cache at D: 256 series in 64 sets of 4 ways keyed by the 38-byte series key and the tunnel scope, 8 byte ranges per series, 64 parked fragments released in acceptance order, first-fragment result and exception write-back, timeouts with a sweep. Series words are in register file macros, so the table holds few flops.

Layout
------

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

Every figure below names the target that measured it. The tests print their figures on ``MEASURE`` lines in ``build/test/<test>.log``.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| Input stall cycles, all-hit 64-byte stream at 77.5% and at 100% of cycles | 0 | 0 and 0 | ``make test`` (``fce_line_rate``) |
| Hit latency, largest | 12 cycles or less | 12 cycles | ``make test`` (``fce_line_rate``) |
| Hit ratio on the capacity trace (23,604 flows, 200,000 headers) | 90% or more | 88.2%, missed | ``make test`` (``fce_zipf_capacity``) |
| Hit ratio on the Zipf flow-order trace, cold cache (360 flows) | none | 98.2% | ``make test`` (``fce_zipf_order``) |
| Probes per search, capacity trace and Zipf trace | none | 14.7 and 15.5 | ``make test`` (``fce_zipf_capacity``, ``fce_zipf_order``) |
| Input stall cycles with 85% result readiness | none | 137,342 in 200,000 headers, 2,558 in 20,000 | ``make test`` (``fce_zipf_capacity``, ``fce_zipf_order``) |
| Parked fragment released after its first fragment's result, largest, dense stream | 1,024 cycles (test plan) | 2,432 cycles, missed | ``make test`` (``fce_frag_dense``) |
| Rule update commit, largest of 1,000 random commands under 64-byte line-rate traffic | 3,000 cycles or less | 758 cycles | ``make test`` (``fce_rule_update_hitless``) |
| Rules refused while loading 4,096 random rules over 16 masks | 0 | 0 on three seeds | ``make test`` (``fce_capacity_seed1`` to ``3``, ``search_capacity_seed1`` to ``3``) |
| Flip-flops outside SRAM macros | 40,000 or less | 37,033 | ``make synth`` |
| Worst setup slack at 384 MHz, slow corner, after synthesis, data pins only | 0 ps or more | -418.3 ps, missed (fragment table decision at D, see Known issues) | ``make synth`` |
| Cells and SRAM macros | none | 345,984 cells, 123 macros | ``make synth`` |
| Formal proofs | every proof decided | 11 of 11 pass, the merge pool on 8 of its 64 slots | ``make formal`` |
| Mutants of the parser, rule search, update controller, flow cache, miss tracker and fragment table (deliberate test bugs in copies) | every row killed or listed | 22 of 23 killed, M25 proved equivalent by eqy | ``make mutants``, ``make mutants-prove`` |
| Coherence models | no error | both pass (3.76 million and 1.21 million states) | ``make model`` |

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
| top level (ports, reset synchronizer) | 21 | 2 | 0 | -195.9 ps (``psel`` to ``prdata``) |

The synthesis figures are from one run of ``make synth`` on the engine as committed, with every unit kept as its own level. Placement, routing and timing after them have not been run.

Known issues
------------

Each line is a missed target, a failing test, an unbuilt feature or a known weakness, with its reason.

- The hit ratio on the capacity trace is 88.2% against the target of 90% (``fce_zipf_capacity``, a known failure). The trace follows the flow statistics of the reference document "Hardware acceleration of traffic classifiers" (chapter on flow caching), and most of its flows are short: 23,604 flows in 200,000 headers, with about as many misses. Nearly every miss is the first header of a new flow, so no replacement policy or cache size would reach 90% on this trace, and it says little about replacement. ``fce_zipf_order`` touches only 360 flows in 20,000 headers, so its 98.2% mostly reflects cold misses.
- Setup timing after synthesis is missed by 418.3 ps at the slow corner (``make synth``). The failing paths start at the fragment table's D register (``decide_set_d``) and run through its range and set checks into the bypass decision, the cache's pop and the pipeline hold, ending in the fragment result RAM, the miss tracker's chain counts and other flops that the hold enables. The decision has to move a cycle earlier or the hold has to be taken from a flop, as the cache's own hold is. The APB path from ``psel`` to ``prdata`` failed by 195.9 ps in that run. The read data is now registered, with one wait state per read, and ``make elab`` fails on any combinational path from an input port to an output port. ``make synth`` has not been run again since, so the figures above still show the old path.
- Three fragment tests fail and are listed in ``dv/known_failures.txt``. ``fce_frag_dense`` releases a parked fragment 2,432 cycles after its first fragment's result, past the test plan's bound of 1,024 cycles, which points at the write-back and release slots of the single-port result RAM. ``fce_frag_miss_timeout`` sends lookups into the window where the model cannot decide a timeout, and ``fce_frag_tunnel`` fails on the model's series match for inner fragments with a nonzero VNI. Both are testbench faults that are not yet settled, so inner fragments in tunnels and a timeout with the first fragment still in the miss tracker are not yet checked at the top level.
- The fragment generation is 12 bits. A first fragment's write-back is taken for current if its entry was allocated a multiple of 4,096 times while the write-back was in flight, and no bound on that flight time has been proven (design review F1). With the earlier 5-bit generation a short timeout made this reachable.
- The single-port fragment result RAM limits a stream of short fragmented datagrams to about one fragment every two cycles, and each forced fragment slot costs up to three cycles of D (design review F2). The rate is not measured by a test.
- The fragment table's same-cycle paths (an allocation in the cycle a younger header reads its set, design review F3, and the state forwarded into the head register) are reached only by random tests through the register file model's random read data, with no directed test. No assertion bounds the wait of a write-back for its RAM slot.
- The ``FRAG_TIMEOUT`` counter event fires when the result arbiter takes a timed-out fragment into the port register, which can be a few cycles before its transfer, so a counter read in between can be one ahead of the transfers seen at the port.
- The reference model leaves two fragment points to the tests to avoid, because the specification does not settle them: whether a first fragment with a parser exception records its byte range when it fails a range check elsewhere in its series, and whether a last fragment that ends below a recorded range is refused.
- ``make pnr`` has completed on no unit yet. A layout of ``cal_hash`` (34,889 cells, 41% utilization after detailed placement) reached detailed routing and was stopped there, at 60% of an iteration with 5,169 violations, so it gave no sign-off figure. The top assembly from unit abstracts has not been run, and it still needs a floorplan with a pin placement for each unit, because the flow places the pins of a unit on its own.
- Coverage and formal are not closed. ``make coverage`` has not finished a full run, because the instrumented testbenches take longer to build than the machine allowed, and per-unit figures exist only for the flow cache tests. ``make formal`` passes its eleven proofs, but the merge pool is proved on slots 0 to 7 only: the proof over all 64 slots timed out after 600 s, and the miss tracker is proved to depth 8 only. The concurrent versions of the formal properties in ``dv/sva`` are not yet bound in the testbenches, apart from the update controller's progress check in ``tb_search``, and ``cal_result_arb_count_sva`` still follows only the cache and tracker sources.
- Wide logic that does no work has been found but not removed: six 328-bit key compares and four buffered keys around the install buffer in ``cal_flow_cache`` (about 2,600 cells and 1,312 flops, an estimate from the widths).
- The relocation search in ``cal_update_reloc`` still hashes the low 2 bits of the other row of each of the four residents it reads per cycle. A store slot keeps only the high 9 bits of that row, because two slots of 370 bits fill the nineteen 2048 x 39 macros of a bank to one bit. Keeping the rows in their slots took a synthesis of ``cal_update_ctrl`` alone (``syn/synth.py --top cal_update_ctrl`` with its five files) from 24,384 to 22,403 cells.
- CI runs the mutants of the parser, rule search, update controller, flow cache, miss tracker and fragment table (``make mutants-check``). The hash and register rows stay out because each verilates ``tb_fce`` anew. Of 28 rows in ``dv/mutants/mutants.tsv``, 22 are killed, one is proved equivalent by eqy (M25), and five (hash and registers) have not been run. The ``tb_fce`` build failure reported for their copies earlier was not reproduced, and their run was stopped for time. Thirteen of the killed rows (M07 to M11 and M15 to M22) were last run before the latest changes to the flow cache, rule search and update controller RTL and must be run again. The time of the added mutants in CI has not been measured. M23 left the table because the fragment table line it changed is gone. The table was first committed after its runs had started, although it was drawn before them.
- During an insert, a valid way whose key matches the new rule is stale even when a post-update search filled it, so such a flow gets no hits until commit. A per-way epoch bit would avoid this.
- A flow that keeps merging into a miss entry in every cycle in which its chain would empty keeps that entry from requesting its fill while no update runs. Results stay correct and leave through the chain, but the way stays pending.
- While an update is in flight MISS counts re-owned ways and FILL leaves out dropped and discarded fills. The specification leaves counts open during an update, and the model bounds MERGE only by HIT.
- Re-own at D is tested only at the top level, because the cache unit testbench's tracker stand-in has no predecessors. Fills ahead of their install (coherence case 5) are checked only through later hits, because the write order is not visible at the ports.
- In ``cal_regs`` the command valid towards the update controller is not gated by reset. The controller is held in the same reset, so nothing can act on it, but no check covers it.
- ``tb_fce`` and ``tb_frag`` each take 15 minutes or more to build, because Verilator writes single generated C++ files of 10 to 19 MB. On a machine with two cores CI may come close to its time limit.

