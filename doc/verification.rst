Verification
============

The engine is verified at its ports by one module-based testbench, ``tb_fce``, against one transaction-level reference model. The testbench drives headers, results and APB through task-driven bus-functional models, predicts every result from the model at the cycle the header is accepted, and checks the counters against the model after each phase. Port rules are also checked by concurrent assertions bound to ``cal_fce``. The tests were written from ``doc/interface.rst`` without reading the RTL.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/model/cal_model_pkg.sv``
     - reference model class ``cal_model``, bit-serial Toeplitz hash, register model
   * - ``dv/model/cal_model_parse.svh``
     - parser part of the model (header walk, key, RSS input, exceptions)
   * - ``dv/model/cal_model_frag.svh``
     - fragment part of the model (series, ranges, parking, timeouts) and the check of results that depend on a series
   * - ``dv/bfm/cal_hdr_driver.sv``
     - header driver, a queue of headers each with an idle gap before it
   * - ``dv/bfm/cal_res_sink.sv``
     - result sink, ``res_ready`` high with a settable probability, or held low
   * - ``dv/bfm/cal_apb_master.sv``
     - APB4 master with read and write tasks that return ``pslverr``
   * - ``dv/sva/cal_fce_sva.sv``
     - port assertions and cover properties, bound to ``cal_fce``
   * - ``dv/tb/cal_frame_pkg.sv``
     - frame builders: Ethernet with VLAN tags, IPv4 with options, IPv6 with extension and Fragment headers, TCP, UDP, VxLAN, NVGRE, and one fragment of a datagram with its exact payload
   * - ``dv/tb/traffic/cal_traffic_pkg.sv``
     - traffic model
   * - ``dv/tb/tb_fce.sv``, ``dv/tb/tests/``
     - monitor, scoreboard, helpers and the tests

The monitor samples the ports at every clock edge. In one edge it handles, in this order, a header acceptance, a result transfer and a completed APB access. A register write that completes in the cycle of an acceptance therefore reaches the model after that header, which is the sampling rule of the specification. The same holds for a rule command at its update point and for an RSS commit.

Reference model
~~~~~~~~~~~~~~~

The model computes everything about a header when it is accepted:

* parse and key under the port's configuration at that cycle;
* the best rule by a linear search of the rule list (larger priority wins, equal priority goes to the lower index), or ``DEFAULT_ACTION``;
* the RSS hash over the selected fields with the active copy's key, and the queue from that copy's table;
* the cache lookup with the same set hash, tree pseudo-LRU and victim rule as the engine, which gives HIT, MISS, EVICT and, once drained, FILL and SEARCH;
* ``EXCEPTION_ACTION`` and queue 0 for a parser exception;
* the fragment table decision for a marked fragment: a fragment table code, a first fragment that goes through the cache and writes its result back, or a fragment that takes its series' result later. The fragment set is the bit-serial Toeplitz hash of the 38-byte series key.

Fragment outcomes
~~~~~~~~~~~~~~~~~

The specification leaves some fragment outcomes to timing. For those the model keeps the set of allowed outcomes and checks each result against it. It never takes an outcome from the design. The model knows the cycle of every acceptance and every result transfer, and uses these rules:

* A series may expire from (``FRAG_TIMEOUT`` - 1) ticks after the acceptance of the fragment that allocated it, and has certainly expired (``FRAG_TIMEOUT`` + 2) ticks after it. Both edges are widened by 64 cycles to cover the distance from acceptance to D.
* A complete series may be freed from the D stage of its first fragment on. It is taken as freed for certain 64 cycles after the results of its first fragment and of every fragment that waited on it have been transferred, because the write-back happens when the first fragment's result enters the result port register.
* A fragment that waits on its series leaves with the series result when the first fragment was accepted while the series was present. It may leave with ``FRAG_TIMEOUT`` when its result is transferred after the earliest expiry, unless the first fragment's result left the engine more than the release bound (1,024 cycles, below) before that expiry.
* ``FRAG_PARK_FULL`` is predicted when 64 fragments are parked for certain, that is, their series has no first fragment yet. ``FRAG_SET_FULL`` is predicted when four series of the set are present for certain.
* A fragment that overlaps a complete series which may already have been freed is allowed ``FRAG_OVERLAP`` or a new series, in which it waits and later times out.

A lookup inside a timeout window, a set that may or may not be full and a park pool that may or may not be full are reported as errors, because the tests are built to avoid them. The tests pick fragment IDs so that a set never holds more than two series they did not intend, keep fewer than 56 fragments waiting, and keep every arrival of a series well inside its lifetime or well after it.

A successful insert or delete is applied at its update point. The model then drops the cache entries that the scrub invalidates (an insert's matching keys, a deleted index), so counts stay exact when the engine is drained around each command. Command outcomes are predicted in the specification's order, except ``TABLE_FULL``, which is always treated as a failure, and ``BUSY``, which is accepted only while the init sweep or an update may still be running.

The model counts the headers that selected each RSS copy and have not yet returned their result. A shadow write refused with ``pslverr`` is an error when that count is zero. A write that is accepted while headers still use the copy shows up as a wrong queue, because expected queues are fixed at acceptance.

Scoreboard
~~~~~~~~~~

* Exactly one result per handle. Handles come from a free pool and return to it only after their result. A result for a handle that is not open is an error, and so is a test that ends with an open handle.
* Per-flow order. Every header without an exception is queued under its key, and its result must be the oldest open one of that key. Non-first fragments that take their series' result are outside this rule.
* Series order. A fragment that leaves with its series' result must be the oldest open fragment of that series.
* Every field of every result equals the model's, or for a fragment that waits on its series lies in the allowed set above. ``FRAG_TIMEOUT`` must equal the number of results that left with that code.
* Register reads equal the model wherever the value is predictable (status bits and counters are checked by the tests).
* Every access completes in its first access cycle, except ``RULE_CMD`` writes (at most 32 wait cycles) and the first cycles after reset.
* A watchdog ends a test with ``$fatal`` after 20,000 cycles without progress while headers are open.

Port assertions
~~~~~~~~~~~~~~~

* ``hdr_valid`` and the header fields hold until accepted, ``res_valid`` and the result fields hold until transferred.
* An accepted handle is not already open, and a transferred result belongs to an open handle.
* ``hdr_ready``, ``res_valid`` and ``pready`` are low while ``rst_n`` is low.
* APB setup is followed by access, and the request holds while ``pready`` is low.

Traffic model
-------------

Flows are drawn by a Zipf law and sent in on-off bursts, and the link alternates runs of back-to-back headers with idle gaps. A header repeats the previous header's flow with a fixed probability, and otherwise picks one of the flows in their on period. A flow leaves its on period after a geometric number of picks and is replaced by a new Zipf draw. The parameters were fixed before the first hit ratio was measured.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Parameter
     - Value
     - Source
   * - popularity law
     - Zipf
     - Hardware acceleration of traffic classifiers, Section 4.1.1 (address distribution)
   * - Zipf exponent
     - 1.0
     - our choice, the classic law, because the document names the distribution without a fitted exponent
   * - next header from the same flow
     - 0.44
     - Section 4.1.1, the flow inter-arrival CDF of Figure 4.1 at distance 1
   * - mean on period of a flow
     - 22 headers
     - Section 4.2.2, more than 95% of flows have 64 or fewer packets, so a geometric length with mean 22 puts 95% at 64 or below
   * - flows in their on period
     - 128
     - Section 4.2.2 and Figure 4.7, 30 to 200 distinct flows in a 512-packet window for three of the four traces
   * - flow population
     - 8,192
     - our choice, four times the cache entries, because the document gives no population size
   * - mean run and idle gap on the link
     - 31 and 9 cycles
     - 64-byte frames at 200 Gb/s occupy 77.5% of the 384 MHz cycles

The Zipf test prints the resulting trace statistics beside the hit ratio: the share of headers that repeat the previous flow, the median flow inter-arrival distance (Section 4.2.2 reports medians of 3 to 11 packets for the same three traces) and the 90th percentile of distinct flows per 512 headers.

Tests
-----

Every test runs ``tb_fce`` with a fixed seed from ``dv/tests.list``, from random initial state, with assertions on. It prints ``RESULT PASS checks=N`` when every check passed, and figures on lines that start with ``MEASURE``.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Checks
     - Measures
   * - ``line_rate``
     - 1,024 IPv4 flows that fit the cache are warmed, then 64-byte frames are sent at 31 of every 40 cycles and then every cycle. Zero input stall cycles, every header a hit in the model, every result equal to the model, counters exact, hit latency at most 12 cycles.
     - ``hit_latency_max``, stall cycles per phase
   * - ``zipf_order``
     - Zipf traffic on a cold cache, 256 rules over 16 masks, ``res_ready`` high 85% of cycles. Per-flow order, results, HIT, MISS, FILL, EVICT and SEARCH equal to the model, MERGE at most HIT, PROBE at most 16 per search, hit ratio at least 90%.
     - ``hit_ratio``, ``probes_per_search``, ``input_stall_cycles``, ``merges``, trace statistics
   * - ``set_conflict``
     - Twelve flows of one set sent back to back on a cold cache and then mixed (R3); four flows filling one set with the result port held, then a fifth flow and a repeat (four pending fills); one flow resent at gaps of 0 to 19 cycles around its fill under random backpressure (R6); a new cache hash key, refused while enabled and taken while disabled and empty, then traffic on the new set index. Counts exact after each part (R5).
     -
   * - ``profiles``
     - Ports switch key profile and RSS field set while tunnel, IPv6, VLAN and non-IP traffic runs. Group 0 rules encode the key's meta field in the action, and group 1 holds exact keys under each profile, so a result with a mixed configuration shows in its action or queue. Then four rounds of an RSS commit followed at once by shadow writes, with headers held in the pipeline by a stalled result port (R4). BUSY must be seen in every round.
     - ``rss_busy_writes``
   * - ``malformed``
     - Truncated frames (Ethernet, IP header, options, ports, extension chain), bad IHL and version, long and short IPv4 total length, long IPv6 payload length, ports and extension chains past byte 127, a third VLAN tag, a fifth extension header and MAC errors, on all four ports (outer, inner, L3-only with a 4-tuple RSS set, reserved profile). The test first checks that the model gives the intended code. Each result carries the code, ``EXCEPTION_ACTION`` and queue 0. Counters exact.
     - frames sent per code
   * - ``capacity_seed1`` to ``3``
     - 4,096 random rules over the 16 masks insert with no refusal, then 200 deletes and re-inserts at full occupancy (R10), then 3,000 headers checked against the full rule list.
     - ``rules_refused``, ``update_cycles_max``
   * - ``reset``
     - Reset asserted at a random point of a cycle in mid-traffic, once with results flowing and once with the result port held, and once during a rule update. Ports closed during reset, a header and an APB access offered in the first cycle after it, ID and reset values read, counters zero, the header accepted only after the sweep and ``CTRL.enable``, a rule command answered OK or BUSY, and traffic checked afterwards. Handles after each reset come from another range so that a stale result is caught.
     - ``init_cycles``, ``first_access_cycles``
   * - ``rule_update``
     - 150 random inserts and deletes between bursts of 100 headers, with the engine drained around each command. Results under the rule set of their acceptance and counts exact.
     - ``update_cycles_max``
   * - ``rule_update_hitless``
     - 1,000 random inserts and deletes under continuous traffic. Every action equals the best rule as of the last command completed before the header's acceptance, per-flow order holds, and each update commits within 3,000 cycles. Some commands are issued with the result port held across the update (R1), and some are followed at once by a second command, which must see BUSY (R2).
     - ``update_cycles_max``
   * - ``cases``
     - Every frame of the parser case file (built by scapy and dissected by tshark), except fragments, sent on all four ports under four different profiles and RSS field sets with 64 rules taken from the frames' keys. Results and counters equal to the model.
     - ``case_frames_sent``
   * - ``coh_*`` (eleven tests)
     - The directed cases of ``doc/coherence.rst`` and the update corner cases of the requirements: an insert burst across the update point, a delete takeover and its order, a takeover in the cycle of the old fill (swept), fills behind buffered installs, a full miss tracker with a header waiting at D, commit held by a pre-update fill (R1), a delete while pre-update headers are stalled and a second command at once (R2), back-to-back misses to one set, one flow around its fill, a stale pre-update fill, and a deleted index reused while its scrub runs. Internal timings are reached by sweeping delays, and reaching a case is shown through counters and status where the ports allow.
     - ``update_cycles_max`` where an update runs
   * - ``frag_series_seed1``, ``2``
     - 24 batches of seven IPv4 and IPv6 datagrams of 3 to 6 pieces, each in shuffled order and interleaved with the others, ``res_ready`` high 80% of cycles. A datagram is sent whole, with a duplicate piece, with a piece that overlaps one already sent, with a piece lost, or without its first fragment, which then comes in the next batch after the series expired (16-cycle ticks, lifetime 200 ticks). Non-first fragments get the first fragment's result, duplicates and overlaps get ``FRAG_OVERLAP``, waiting fragments of a series without a first fragment get ``FRAG_TIMEOUT``, every handle one result, counters exact.
     - ``frag_kinds``, ``frag_timeouts``
   * - ``frag_miss_timeout``
     - The result port is held while two pieces of three datagrams park and their first fragments miss. After the lifetime a new piece of two of them finds the series expired and starts a new one, and the third is left to the sweep. The parked pieces may leave with the series result or ``FRAG_TIMEOUT``. A repeated first fragment then gives the new series its result, which shows that the stale write-back was dropped.
     - ``frag_timeouts``
   * - ``frag_dense``
     - 400 datagrams of 3 to 6 pieces, four interleaved back to back, each from its last piece down to its first fragment, with the result port always ready (R7). No exception beyond the model's, and every parked fragment's result within 1,024 cycles of the later of its acceptance and its first fragment's result.
     - ``frag_release_max``, ``frag_park_to_result_max``
   * - ``frag_zipf``
     - The Zipf traffic of ``zipf_order`` with about 6% of the headers sent instead as datagrams of 2 to 4 shuffled pieces spread over the following headers, ``res_ready`` high 85% of cycles. Per-flow order including first fragments, series order, results, and HIT, MISS, FILL, EVICT, SEARCH, EXCEPTION and FRAG_TIMEOUT equal to the model.
     - ``frag_series``
   * - ``frag_tunnel``
     - Inner IPv4 and IPv6 datagrams in unfragmented VxLAN and NVGRE packets, each also sent with the VNI or VSID changed, on two ``PROFILE_INNER`` ports, an outer port and an L3 port with inner RSS. On the inner ports the two copies are separate series. On the others the fragments are not marked and are classified on their own keys.
     - ``frag_inner_datagrams``
   * - ``frag_order``
     - Twenty shuffled pieces park, then the first fragment and at once the last piece, which must leave behind them. Then the same with the result port held across completion, followed by a duplicate of a parked piece, which may get ``FRAG_OVERLAP`` or a new series that times out.
     - ``frag_late_duplicate``
   * - ``frag_exception``
     - A first fragment with ``TRUNCATED`` (IPv4 ports cut) and one with ``L4_BEYOND`` (IPv6 behind two tags and an extension header) pass their code and ``EXCEPTION_ACTION`` to the pieces parked before it and sent after it. A first fragment with ``MAC_ERROR``, and a later piece with ``MAC_ERROR``, leave the series unchanged.
     -
   * - ``frag_limits``
     - Six series in one set, of which the fifth and sixth (a first fragment) get ``FRAG_SET_FULL``. Eight disjoint ranges, a ninth refused with ``FRAG_RANGE_FULL``, an adjacent and a bridging piece that merge, the ninth then taken, and a distant last piece refused. 64 parked pieces, then a piece of a new series and one of a known series refused with ``FRAG_PARK_FULL``. All 68 fragments left parked without a first fragment time out.
     - ``frag_timeouts``

Cover points
------------

The following events are required by the plan. Those marked SVA are cover properties in ``cal_fce_sva``, the others are counted by the tests and printed.

* result port stalled with a result waiting (SVA), header port stalled (SVA), APB wait states (SVA), APB error response (SVA);
* evictions, and a miss whose victim is pending (``set_conflict``);
* merges (``zipf_order``, ``set_conflict``);
* every parser exception code 1 to 5, on each profile (``malformed``);
* each profile with VxLAN, NVGRE, IPv6 and non-IP frames, with the configuration changing between headers (``profiles``);
* a refused RSS shadow write after a commit (``profiles``);
* a refused command with BUSY during the init sweep or an update (``reset``, ``rule_update_hitless``);
* a full rule store with churn (``capacity``);
* reset during traffic, during a held result port and during an update (``reset``);
* every fragment table code 6 to 10 (``frag_series``, ``frag_limits``);
* parked fragments released after their first fragment, and a later piece behind them (``frag_dense``, ``frag_order``);
* a first fragment's parser exception written back (``frag_exception``);
* a series timeout with its first fragment outstanding (``frag_miss_timeout``);
* inner fragments in VxLAN and NVGRE with the scope compared (``frag_tunnel``).

Status
------

Every test in ``dv/tests.list`` was run by ``.ci/run`` (``make lint test elab``) on a clean clone, with the unit checkers bound in ``tb_fce`` and random initial state. All of them pass. The figures below come from that run of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Value
     - Test
   * - input stall cycles, 77.5% and 100% all-hit load
     - 0 and 0
     - ``line_rate``
   * - hit latency, largest
     - 12 cycles
     - ``line_rate``
   * - hit ratio, Zipf trace on a cold cache
     - 0.9842
     - ``zipf_order``
   * - probes per search
     - 14.24
     - ``zipf_order``
   * - input stall cycles, Zipf trace with 85% result readiness
     - 2,408 of 20,000 headers
     - ``zipf_order``
   * - update commit, largest under 77.5% load
     - 692 cycles
     - ``rule_update_hitless``
   * - rules refused of 4,096
     - 0 on seeds 1, 2 and 3
     - ``capacity_seed1`` to ``3``
   * - init sweep
     - 4,101 cycles, polled
     - every test

The trace statistics of the Zipf run were a repeat share of 0.452, a median flow inter-arrival distance of 9 headers and 92 distinct flows per 512 headers at the 90th percentile, inside the ranges the reference reports. Note that the 20,000 headers touch only 315 distinct flows, far fewer than the 2,048 cache entries, so the hit ratio is set by cold misses and this trace causes few evictions. Evictions and full sets are exercised by ``set_conflict``.

We also checked that the scoreboard can fail. With the model's queue taken from hash bits [7:1] instead of [6:0], ``line_rate`` reports queue mismatches, and with the pseudo-LRU victim of ways 0 and 1 swapped, ``set_conflict`` reports HIT, MISS, FILL, EVICT and SEARCH counts that differ from the RTL.

Coverage of the cover points above is not collected yet. Fragments stay out of the case replay, because every case frame is sent four times and a repeated fragment overlaps its own series.

The fragment tests (``fce_frag_*``) were added after the run above and are not part of its figures. Their results on the connected fragment table are listed in ``dv/known_failures.txt`` where they fail.
