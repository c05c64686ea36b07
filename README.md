Calamansi-FCE
=============

Calamansi-FCE is a receive flow classification engine for one 200 GbE port, written in SystemVerilog. It takes the first 128 bytes of every frame, one header per cycle at 384 MHz, and returns an action index, a 7-bit RSS queue and an exception code per packet handle. A 4-way, 2,048-entry flow cache carries most lookups. Misses are searched in a 4,096-rule ternary rule store organized as 16 mask groups (tuple space search), and rules can be inserted and deleted over APB4 while traffic runs.

```
              +------------+   +----------+   +-----------------+   +--------------+
 hdr_* -----> | cal_parser | ->| cal_hash | ->| cal_flow_cache  | ->|cal_result_arb| ----> res_*
              |  S0 .. S7  |   |  S8, S9  |   | S8 .. S10 (D)   |   | port register|
              +------------+   +----------+   +-----------------+   +--------------+
                                                |  ^       |               ^
                                   alloc, merge |  | fill  | search        | released
                                                v  |       v   request     | results
                                        +------------------+  result  +-----------------+
                                        | cal_miss_tracker |<---------| cal_rule_search |
                                        | 32 entries, pool |          | store, actions  |
                                        +------------------+          +-----------------+
                                                                               ^
 APB4 <----> cal_regs ------------------------------> cal_update_ctrl ---------+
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
- APB4 registers and counters (hits, misses, merges, fills, evictions, exceptions, searches, probes, stall cycles). The C register header is ``include/cal_fce_regs.h``.
- Fragment table (256 series, 4 ways, 8 ranges, 64 parked fragments, timeouts) as a unit with its own testbench. It is not yet connected at the top level (see Known issues).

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
| ``make elab`` | Yosys reads the whole design and fails on a latch, a combinational loop, an undriven or a multiply driven net, and checks the RAM macro mapping |
| ``make model`` | the Murphi coherence models (needs the Debian package ``rumur``), outside CI |
| ``make synth`` | ASAP7 synthesis of ``cal_fce`` with every unit kept as its own level, and OpenSTA at the slow corner, with cells, flops and worst path of each unit, outside CI |
| ``make pnr`` | ASAP7 layout of each unit with the OpenROAD flow and then of ``cal_fce`` from the unit abstracts, with the sign-off figures of each layout, outside CI |
| ``make mutants`` | the planted-fault runs of ``dv/mutants``, which record their results in the table, outside CI |
| ``make mutants-check`` | the rows of the units in ``MUTANT_UNITS``, one PASS, FAIL or KNOWN line a row, run by ``.ci/run`` |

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
| Hit ratio on the testbench's Zipf trace, cold cache | 90% or more | 98.4% | ``make test`` (``fce_zipf_order``) |
| Probes per search, Zipf trace | none | 14.2 | ``make test`` (``fce_zipf_order``) |
| Input stall cycles, Zipf trace with 85% result readiness | none | 2,408 of 20,000 headers | ``make test`` (``fce_zipf_order``) |
| Rule update commit, largest of 1,000 random commands under 64-byte line-rate traffic | 3,000 cycles or less | 692 cycles | ``make test`` (``fce_rule_update_hitless``) |
| Rules refused while loading 4,096 random rules over 16 masks | 0 | 0 on three seeds | ``make test`` (``fce_capacity_seed1`` to ``3``, ``search_capacity_seed1`` to ``3``) |
| Flip-flops outside SRAM macros, without the fragment table | 40,000 or less | 29,782 | ``make synth`` |
| Worst setup slack at 384 MHz, slow corner, after synthesis, data pins only | 0 ps or more | +106.6 ps (``psel`` to ``prdata``) | ``make synth`` |
| Cells and SRAM macros | none | 255,966 cells, 88 macros | ``make synth`` |
| Coherence models | no error | both pass (3.76 million and 1.21 million states) | ``make model`` |

Per unit, from the same ``make synth`` run (worst setup slack of the paths that end in the unit):

| Unit | Cells | Flip-flops | Macros | Worst setup slack |
|---|---|---|---|---|
| ``cal_parser`` | 50,899 | 9,198 | 0 | +1,390.7 ps |
| ``cal_hash`` | 33,727 | 2,819 | 0 | +1,414.5 ps |
| ``cal_flow_cache`` | 76,847 | 8,493 | 32 | +1,175.7 ps |
| ``cal_miss_tracker`` | 27,594 | 4,417 | 0 | +999.1 ps |
| ``cal_rule_search`` | 35,618 | 2,634 | 56 | +1,161.9 ps |
| ``cal_update_ctrl`` | 24,763 | 1,117 | 0 | +1,138.5 ps |
| ``cal_result_arb`` | 1,162 | 214 | 0 | +1,534.4 ps |
| ``cal_regs`` | 5,337 | 888 | 0 | +790.4 ps |
| top level (ports, reset synchronizer) | 19 | 2 | 0 | +106.6 ps |

The synthesis figures are from one run of ``make synth`` on the design without the fragment table, with every unit kept as its own level. Placement, routing and timing after them have not been run.


Known issues
------------

Each line is a missed target, a failing test, an unbuilt feature or a known weakness, with its reason.

- The fragment table is built and passes its unit tests (``frag_*``) but is not connected in ``cal_fce``. Fragments are classified on their own key, so non-first fragments are classified with zero ports and never receive their first fragment's result. The specification's rules for inner fragments in tunnels, arrival order behind parked fragments and exception write-back are implemented in the unit only.
- The fragment table unit uses about 10,750 flops (Yosys estimate on the unit), against about 3,000 in the plan. Added to the 29,782 of ``make synth`` it would bring the design to the 40,000 limit. Its per-bank write queues hold whole key and state words and are the place to save.
- ``make pnr`` has not completed on any unit, so there is no hold, fast corner or post-route timing figure. The top assembly from unit abstracts has not been run, and it still needs a floorplan with a pin placement for each unit, because the flow places the pins of a unit on its own.
- The coverage and formal targets of the sign-off plan do not exist yet, and the test plan's cover points are printed by the tests but not collected.
- CI runs the mutants of the parser, the rule search and the update controller only (``make mutants-check``). The flow cache, miss tracker and fragment table join once their own tests have been seen to pass on the current top level. The hash and register rows need ``tb_fce``, whose build alone takes longer than the ten minutes that CI allows for mutants, so they stay with ``make mutants``. Of 29 rows in ``dv/mutants/mutants.tsv``, 21 are killed, one is proved equivalent by eqy, two survive as test gaps (M12 in the miss tracker, M23 in the fragment table, each with the stimulus that would kill it), and five (hash and registers) have not been run on the current top level. The table was first committed after its runs had started, although it was drawn before them.
- The Zipf trace of ``fce_zipf_order`` touches only about 315 distinct flows in 20,000 headers, far fewer than the 2,048 cache entries, so its hit ratio mostly reflects cold misses. The reference document gives no Zipf exponent or flow population, and 1.0 and 8,192 were chosen.
- During an insert, a valid way whose key matches the new rule is stale even when a post-update search filled it, so such a flow gets no hits until commit. A per-way epoch bit would avoid this.
- A flow that keeps merging into a miss entry in every cycle in which its chain would empty keeps that entry from requesting its fill while no update runs. Results stay correct and leave through the chain, but the way stays pending.
- While an update is in flight MISS counts re-owned ways and FILL leaves out dropped and discarded fills. The specification leaves counts open during an update, and the model bounds MERGE only by HIT.
- Re-own at D is tested only at the top level, because the cache unit testbench's tracker stand-in has no predecessors. Fills ahead of their install (coherence case 5) are checked only through later hits, because the write order is not visible at the ports.
- A random parser vector with an inner IP header starting at byte 128 behind an outer IPv6 header with a bad length gives TRUNCATED in the RTL and BAD_IP in the reference model. The case is not in the committed case set and has not been settled against the specification.
- ``tb_fce`` takes several minutes to compile because one generated C++ file is about 10 MB, which dominates the CI time.

