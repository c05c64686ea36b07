Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and the plan. Each finding below came with a concrete failing case. The table keeps the case, its severity, the fix adopted in the architecture, and the test or run that covers it. Test names are entries of ``dv/tests.list`` and run under ``make test``. A finding whose test does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A key's best rule changes with an insert while its pre-update miss waits with the result port held low. The scrub skips the pending way, no search is outstanding, the update commits, and the late fill installs the old rule index. The same path can install a deleted index that a later insert reuses.
     - high
     - Commit also waits until every pre-update miss tracker entry has resolved its fill, written or dropped by the staleness test.
     - ``make model`` (the ``commit_waits_fills`` variants fail without the fix), ``fce_coh_commit_waits_prefill``, ``fce_rule_update_hitless``.
   * - R2
     - A header accepted before a delete is still upstream of D, behind a stall, when the store is written and the update commits, so it searches the new store. A second command can flip the one-bit epoch back to that header's value.
     - high
     - The store write and the commit wait until no pre-update header remains between S0 and D.
     - ``make model`` (the ``write_waits_headers`` variants fail without the fix), ``fce_coh_write_waits_preheader`` (a delete 0 to 23 cycles into a held stream, then a second command at once). Epoch aliasing needs a second update, which the models leave out.
   * - R3
     - Two misses to one cold set on consecutive cycles. The second read the set before the first's install, sees every way invalid, and installs over the first's pending way.
     - high
     - Way state of all 2,048 ways in flops changed only at D. D overlays the keys of installs its read could not see. Installs get the free bank first and a forced slot after 4 cycles.
     - ``make model`` (reached, with the overlay in place), ``fce_set_conflict``, ``fce_coh_back_to_back_miss``, ``cache_set_conflict_seed4`` and ``cache_set_conflict_seed5``.
   * - R4
     - Software commits the RSS shadow copy and at once rewrites the old copy while a header that selected it is still hashing, so that header mixes two configurations.
     - medium
     - Per-copy header counts. Writes to the old copy complete with pslverr and BUSY until its count is zero, and STATUS shows when it may be written.
     - ``fce_profiles``.
   * - R5
     - Whether a later packet of a new flow merges or hits depends on search time and result backpressure, so an exact hit count cannot match a timing-free model.
     - medium
     - The hit counter counts every lookup that finds its key valid or pending. Merges are a separate subcount that the model only bounds.
     - ``fce_zipf_order``, ``fce_set_conflict``.
   * - R6
     - A packet that read the set just before the fill lands merges into a chain that has already drained, while the next packet of the flow hits and leaves first.
     - high
     - An entry requests its fill only in a cycle with an empty chain and no merge into it. From then on D treats the pending way as a hit on the stored result. The entry is freed only after every header that read the set before the fill has passed D.
     - ``make model`` (reached and passing with fill forwarding, see M2), ``fce_coh_drained_owner_race``, ``fce_set_conflict``.
   * - R7
     - A fragment every two cycles fills the single port of the fragment table, so write-backs and the timeout sweep starve and the park pool overflows.
     - medium
     - First adopted as key and state RAM banked by set parity with write queues. The table was later rebuilt with key, state and result words in register files, whose write port takes the writes decided at D. Write-backs, releases and sweep reads get a forced slot after 8 cycles (see F1 to F3 below).
     - ``frag_dense_same_bank`` and ``frag_dense_mixed_banks`` (unit), ``fce_frag_dense`` (top level, release bound printed as ``frag_release_max``).
   * - R8
     - Counting every flop-held structure gives about 42,900 flops against the 40,000 limit.
     - high
     - Masks and miss keys move into register file macros. The estimate is about 33,700 flops.
     - ``make synth`` reports the flop count (see the README).
   * - R9
     - With random priorities early stop rarely helps, so a search takes 12.5 to 15.9 probes and one miss per 16 cycles is the worst case. At a 90% hit ratio and 64-byte line rate about 19% of the input is held back.
     - medium
     - The budget states the worst case. No target depends on it. The Zipf test reports probes per search and input stall cycles.
     - ``fce_zipf_order`` (MEASURE lines).
   * - R10
     - One relocation is not enough for 4,096 rules: 19 of 200 random loads hit TABLE_FULL, the earliest at rule 3,554.
     - medium
     - Prepare searches relocation paths two levels deep (at most 14 row reads). Moves are written farthest first and update each moved rule's location.
     - ``search_capacity_seed1`` to ``_seed3`` (unit), ``fce_capacity_seed1`` to ``_seed3`` (top level, with churn at full occupancy).

Second review
-------------

A second reading of the plan against the requirements found the cases below. Nothing was run by that review. The outcome column says what the design does now.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With the inner profile, IPv4 fragments carried each in an unfragmented VxLAN packet are not seen as fragments, because only the outermost IP header is checked. A non-first inner fragment then takes its ports from payload and can match the wrong rule and install a false flow.
     - high
     - The specification marks inner fragments when the outer header is unfragmented and the profile uses inner headers, and the series compare includes the VNI or VSID.
     - ``fce_frag_tunnel``.
   * - S2
     - During an insert that matches flow K, a burst of K re-owns the way on every header, because a pending way whose key matches the new rule is always stale. All 32 entries end up on one way and the header that needs a 33rd entry is one of those that must pass D before any entry frees, so the engine hangs.
     - high
     - During an insert a pending way is stale only if its owner is a pre-update miss.
     - ``fce_coh_insert_burst_reown``, ``make model``. The freeing deadlock behind this case is M2.
   * - S3
     - A pre-update owner's fill passes the delete staleness test and sets the way valid after a post-update miss has re-owned it. A later hit overtakes the re-owner's chain, and the re-owner's fill can land in a way since given to another key.
     - high
     - An entry whose way was taken over is flagged. Its fill is discarded without touching the RAM or way state and counts as resolved for commit.
     - ``fce_coh_delete_takeover_order``, ``fce_coh_takeover_same_cycle``, ``make model`` (M1).
   * - S4
     - A later fragment gets the series result forwarded at D while an earlier parked fragment waits for the write-back, so it overtakes. A completed series can also be freed while fragments are still parked.
     - high
     - Later fragments queue behind parked ones until the list drains, and the series is kept until then.
     - ``fce_frag_order``.
   * - S5
     - With the L3-only profile and a 4-tuple RSS set, a TCP header past byte 127 raised no exception, so the queue came from bytes outside the window.
     - medium
     - The L4-beyond-window exception applies to the outer headers whatever the key profile or RSS field set.
     - ``malformed`` (top level), parser unit test.
   * - S6
     - A first fragment that ends in an exception has no way to pass its code to parked fragments, which then leave as normal results or wait for the timeout.
     - medium
     - A first fragment with an exception writes back its code, and the series' other fragments receive that code and the exception action.
     - ``fce_frag_exception``.

Fragment table rework
---------------------

The fragment table was rebuilt to fit the flop limit, with key and state words in register files and no write queues. The new organization and its connection to the engine were given to a reviewer with no part in them, together with the requirements. The reviewer worked cases on paper and confirmed them against the RTL. Nothing was simulated for this review.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - With a short timeout, a first fragment of series A misses and waits in the tracker with its tag. Other series in the same set take and free the same entry 32 times, by completion, and the 5-bit generation wraps. A later series then holds the entry with the tag's generation, and A's write-back gives that series A's action.
     - high
     - A 12-bit generation was tried first and is not enough, because one entry can be allocated at every header at D (a coded single-fragment datagram allocates and frees its series in one cycle) and no bound on a first fragment's time in the miss tracker rules out 4,096 allocations. The entry of a first fragment's tag is now reserved from its D cycle until the table takes its write-back, also when its series is freed meanwhile, and no series is allocated in a reserved entry. A write-back therefore finds either its own series or a freed entry, where it is dropped. The generation is gone.
     - ``frag_generation_wrap`` (4,096 allocations in the set while the write-back is held, the reserved way never taken), ``frag_reserved_drop``, and at the top level ``fce_frag_stale_wb`` (first fragments held behind the result port while other series of their set are allocated and timed out, then ``FRAG_SET_FULL`` while every way is reserved). The assertions ``frag_wb_owner_current``, ``frag_wb_tag_unique``, ``frag_reserved_while_owed`` and ``frag_no_alloc_reserved`` in ``cal_frag_table_sva`` and the checker ``cal_frag_owner_sva`` check every write-back and tag against a full-width allocation count in every test of ``tb_frag`` and ``tb_fce``. ``make formal`` proves the same at 2 sets to depth 9 (``frag_table``, task ``bounded``). ``frag_reserved_set_full`` fills every way of a set with reservations and expects ``FRAG_SET_FULL`` for new series.
   * - F2
     - Two-fragment datagrams whose first fragments hit, one per cycle. Each datagram needs four slots of the single-port result RAM (the allocation write, the write-back read and write, the release read), so at most one fragment every two cycles is sustained, not one per cycle.
     - medium
     - The result word is held in a register file with one read and one write port. The write-back writes through the write port and the release reads through the read port. Since the reservation of F1 a write-back needs no check read and an allocation writes no result word, so such a datagram needs one slot of each port. Parked fragments were also picked lowest slot first, so under a steady stream of releases a high slot could wait for thousands of cycles (``fce_frag_dense`` measured 2,432 cycles). The search now starts after the last pick.
     - ``fce_frag_dense`` measures ``frag_release_max`` at 42 cycles against the test plan's bound of 1,024 (2,432 before the change). ``fce_frag_rate`` measures the sustained rate of two-fragment datagrams whose first fragments hit, both pieces in one set: 6 input stall cycles in 4,000 headers at 77.5% of cycles and 14 at 100%.
   * - F3
     - Series N timed out in way 3 and was allocated again in way 1. A new series is allocated in way 3 in the cycle in which a fragment of N reads the set. If the register file returns the old word of way 3, two ways match N and the reduction picks way 3, whose patch then clears the match, so the fragment gets ``FRAG_SET_FULL`` or opens a second series.
     - medium
     - The way written in the read cycle is left out of the compare before the ways are reduced to one match, and the registered name compare decides it.
     - ``frag_same_cycle``. It makes the register file model return the old word of the way written in the read cycle, builds the case above in four sets, and fails unless the old word named the younger header's series in each of them. It also sends back-to-back pieces of one series, so that the state written at D is forwarded into the head register, and the exact copy among them must get ``FRAG_OVERLAP``.

Coherence models
----------------

The Murphi models of ``doc/coherence.rst`` were run on the architecture as written before the miss tracker and update controller were designed. They found three more faults, each with a counterexample trace, and the architecture was changed.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A delete reaches its update point while key K is pending under a pre-update entry. A post-update K header re-owns the way. The old entry's fill passes the staleness test and sets the way valid, so a third K header hits and leaves ahead of the second. In the cycle model the fill and the new install meet in one cycle and leave a valid way whose result word is an entry id.
     - high
     - An entry whose way is taken over is flagged, and its fill is discarded without touching RAM or way state. It counts as resolved for commit.
     - ``make model`` (``takeover`` variants fail without the fix), ``fce_coh_delete_takeover_order``, ``fce_coh_takeover_same_cycle``.
   * - M2
     - Entries are freed only after every header that read the set before their fill has passed D. A header that read the set before two fills waits at D for a free entry, and both entries wait for it. The same deadlock occurs with one flow during an insert that matches it, also with the second review's suggested fix (S2).
     - high
     - A fill is also written into the read data held at S9 and D for its set and way, and the entry is freed as soon as its fill is written, dropped or discarded.
     - ``make model`` (``forward_fill`` variants deadlock without the fix), ``fce_coh_tracker_full_wait``.
   * - M3
     - A miss's install waits in the install buffer, its search ends quickly, and its fill lands in a forced slot first. The way turns valid before its key is in RAM, and the later install write overwrites the rule with the owner field.
     - high
     - A fill is not written while an install to the same way is buffered.
     - ``make model`` (``fill_after_install`` variant fails without the fix), ``fce_coh_fill_before_install`` (through later hits only, because the write order is not visible at the ports).

Found by tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Flow K is cached and arrives at half rate. A delete makes its way stale and a post-update K header re-owns it with a new entry. An insert that follows waits for that entry's fill, but K keeps merging into it, its chain never empties in a cycle without a merge, and the insert never commits while the traffic lasts. The three-header coherence models cannot show this because it needs an endless stream.
     - high
     - During any update a pending way under a pre-update owner is stale, also when its key does not match an inserted rule. The first post-update header re-owns it, the old entry stops taking merges, and its fill is discarded and counts as resolved.
     - ``fce_coh_update_index_reuse``. The fix is not in the coherence models.
   * - T2
     - In ``frag_random_seed2`` a datagram was cut with a first piece of no payload. Its empty range [0, 0) shares no byte with the series, so the series took it beside its real first fragment, and the second write-back reached the entry in the cycle a parked fragment's release read it. Two empty first fragments held on their own also both passed, although the specification calls an exact duplicate an overlap, and merging them dropped the held range.
     - medium
     - A write-back waits to write while its entry is read. An empty range that duplicates a held one gets ``FRAG_OVERLAP``. A series takes one first fragment, so a second one gets ``FRAG_OVERLAP`` whether or not either is empty, and a series result is written once.
     - ``frag_empty_first`` (two first fragments refused in every round, no write-back into a known result), ``frag_second_first`` and ``frag_second_first_late``, ``fce_frag_second_first`` and ``fce_frag_second_first_late`` (every pair of clean, coded and empty first fragments, 0 to 3 cycles apart at D), ``fce_frag_rules``, ``fce_frag_series_short_seed3`` and ``4`` (empty and short pieces at the top level), and the same-entry read assertion ``frag_wb_write_not_read``.
