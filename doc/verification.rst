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

Each file in ``dv/tb/tests/`` is compiled as a class of its own inside ``tb_fce``, declared by one ``CAL_TESTS`` line in ``tb_fce.sv`` that names the class it extends (``cal_tests_common``, or the class of a file whose helpers it calls). A test is a task of its class, and one ``CAL_RUN`` line in the ``+test=`` dispatch creates the class and calls the task. A new test therefore takes a file and one ``CAL_TESTS`` line, or one task in an existing file, plus its ``CAL_RUN`` line. The classes keep the tests out of one process, which is what made the testbench slow to build (see Build time below).

A random draw (``$urandom``, ``$urandom_range``, a method of ``cal_random`` or a function that calls one) must not sit in an operand of ``&&``, ``||`` or ``?:``. Such an operand may or may not be evaluated depending on how Verilator lowers it, and a coverage build lowers it differently, so the stimulus would depend on the build. A draw that is made only under a condition is placed in an ``if`` of its own. The testbench, the model, the bus-functional models and the unit testbenches follow this rule. An earlier check listed exceptions by line in ``dv/tb/tests/cal_test_frag.svh`` and ``dv/unit/frag/tb_frag.sv``. Those lines have since moved, and a search of both files for a draw inside such an operand on the same line now finds none. Draws in operands that span several lines were not searched for.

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

The model applies the range rules of the specification exactly: an overlap, an empty range equal to a held empty range, a range past a known total, a last fragment whose end differs from a known total or lies below the end of a recorded range, and a second first fragment of a series all get ``FRAG_OVERLAP`` and change nothing. A first fragment with a parser code other than ``MAC_ERROR`` goes through the same checks. When it passes, its range is recorded and its code becomes the series result at D, and when it fails, nothing changes and it keeps its own code.

The specification leaves some fragment outcomes to timing. For those the model keeps the set of allowed outcomes and checks each result against it. It never takes an outcome from the design. The model knows the cycle of every acceptance and every result transfer, and uses these rules:

* A series is expired from ``FRAG_TIMEOUT`` * (``FRAG_PRESCALE`` + 1) + 1 cycles after its allocation at D, and surely from (``FRAG_TIMEOUT`` + 1) * (``FRAG_PRESCALE`` + 1) cycles. Both edges are widened by 64 cycles to cover the distance from acceptance to D. A lookup treats a series that may be expired as undecided. A series that is surely expired is not live, so its way is free for a new series of any key unless its entry is reserved.
* The sweep frees an expired series within 1,538 cycles of its expiry. A series may hold a write-back until then, because a write-back and the timeout of its series are unordered. A lookup of its set frees it earlier. Once a fragment of the set is accepted after the series is surely expired, we take the series as freed 74 cycles after that acceptance (the 10 cycles to D and the 64-cycle margin), the same bound on the distance to D that the held result port relies on.
* A first fragment without a parser code reserves its entry from its D cycle. The reservation surely lasts while the result port is held with another result offered, which the tests declare to the model, and surely ends when the lookup's D comes 64 cycles after the transfer of the first fragment's result. In between it may or may not hold. A freed series whose entry is reserved still fills its way.
* A complete series may be freed from the D stage of its first fragment on. It is taken as freed for certain 64 cycles after the results of its first fragment and of every fragment that waited on it have been transferred, because the write-back happens when the first fragment's result enters the result port register.
* A complete series is present for certain while it surely still holds parked fragments. We count its waiting fragments whose results are still open and subtract 11 (one result a cycle until the new header reaches D) and 16 (a generous bound on results between the table and the port). A positive remainder means the series cannot have been freed.
* A fragment that waits on its series leaves with the series result when the first fragment was accepted while the series was present, and only after the first fragment's own result has been transferred, or after its D stage for a first fragment with a parser code. The write-back can come no earlier than the D stage of the first fragment and the transfer of the result before it. When that is after the series was surely freed, the write-back was dropped and the waiting fragments must leave with ``FRAG_TIMEOUT``.
* A waiting fragment may leave with ``FRAG_TIMEOUT`` when its result is transferred after the earliest expiry, unless the first fragment's result left the engine more than the release bound (1,024 cycles, below) before that expiry. In tests that keep ``res_ready`` high, it must also be transferred within 256 cycles of the time by which its series was surely freed, by the sweep or by a lookup.
* ``FRAG_PARK_FULL`` is predicted when 64 fragments are parked for certain, that is, their series has no first fragment yet. ``FRAG_SET_FULL`` is predicted when four ways of the set hold a series or a reservation for certain.
* A fragment that overlaps a complete series which may already have been freed is allowed ``FRAG_OVERLAP`` or a new series, in which it waits and later times out.
* The specification does not say whether a series that is live when ``FRAG_TIMEOUT`` or ``FRAG_PRESCALE`` is written ages by the values of its allocation or by the current ones. A write therefore widens both edges of every live series to the smallest and largest values it has seen, with one tick of the largest prescale added on each side for a tick that the write cuts short or stretches. A write that raises either register while a series may already be expired, but is not surely freed, is reported as an error, because a longer lifetime could revive it. A series counts as freed from the transfer of its first piece with ``FRAG_TIMEOUT``, because a piece leaves with that code only once its series is freed. Series allocated after the write use the new values alone.

A lookup inside a timeout window, a set that may or may not be full and a park pool that may or may not be full are reported as errors, because the tests are built to avoid them. The tests pick fragment IDs so that a set never holds more than two series or reservations they did not intend, keep fewer than 56 fragments waiting, and keep every arrival of a series well inside its lifetime or well after it. The pieces that a test cuts can be empty or shorter than the minimum frame. Such a frame is padded, and the test sets its IP length back to the piece. An overlapping piece that ``frag_series`` makes up lies 8 bytes into a piece of 16 bytes or more, so it never spans an empty range alone. Empty ranges inside and at the edges of recorded ranges have their own directed test, ``frag_empty_ranges``.

The parser part of the model follows the cut-header and precedence rules of the specification. A header whose length field lies at byte 128 or above is taken at its minimum length, and a field check is made only when every byte it reads lies below byte 128. The model is checked against the parser case file by the ``parser_model`` test, which needs no RTL. The model marks a fragment only when its series key can be read, as the specification states, and the parser comparison of ``tb_parser`` also compares the marking and the fragment record of a first fragment with a parser code other than ``MAC_ERROR``, because the fragment table enters such a header into its series. ``parser_unit_frag_sweep`` (``tb_parser +frag_sweep``) cuts every frame length through the IPv4 fixed header and options and the IPv6 Fragment header, at the outer level and behind VxLAN and NVGRE with the inner header moved past byte 128, bad versions and IHL 3 included.

Counters
~~~~~~~~

The model keeps every counter as a 64-bit value with its own high-word latch. Five counters have events that are visible at the ports, and the model follows them cycle by cycle: ``HEADER`` (acceptance), ``RESULT`` (transfer), ``EXCEPTION`` (transfer with a nonzero code), ``FRAG_TIMEOUT`` (transfer with that code) and ``STALL`` (``hdr_valid`` high and ``hdr_ready`` low). The monitor hands the model the events of a clock edge before the APB access that completes on it, and the model applies them at the end of the edge. A low-word read therefore sees the count from the start of the cycle and latches its high word, and a write or clear in that cycle drops the event. The model counts the dropped events, so that a test can show that a write or clear met one.

``FRAG_TIMEOUT`` counts transfers with that code and is followed the same way. Reads of these five counters are predicted exactly on every access, in both words. The cache counters change inside the pipeline, so their reads are not predicted while traffic runs, and their latch is unknown after such a read. They are compared as 64-bit values after a drain, as before.

After a reset in mid-traffic the synchronized reset may still hold the counters while ``hdr_valid`` is already high, so ``STALL`` is unknown to the model from a stall event before the first completed transfer until the next clear.

A successful insert or delete is applied at its update point. The model then drops the cache entries that the scrub invalidates (an insert's matching keys, a deleted index), so counts stay exact when the engine is drained around each command. Command outcomes are predicted in the specification's order, except ``TABLE_FULL`` and ``BUSY``. ``TABLE_FULL`` is treated as a failure unless the test has set ``table_full_possible``, which only ``store_full`` does, or ``table_full_placed`` and the model's placement below finds no slot for the insert, which only ``relocate`` does. The model then takes a refused insert as ``TABLE_FULL``, leaves the rule out and counts the refusal in ``table_full_seen``. ``BUSY`` is accepted only while the init sweep or an update may still be running.

The model also places every inserted rule in a copy of the rule store, as ``doc/microarchitecture.rst`` describes it. The rows come from the Toeplitz hash of the masked value and group with the store's fixed key from ``cal_search_pkg``, row A from hash bits [31:21] and row B from bits [20:10]. An insert takes the emptier of its two rows. When both are full, the model looks for a resident that can move to its other row, first one level deep and then two, and writes the moves farthest first. A delete frees its rule's slot. The specification leaves three things open, so the model makes its own choice and the tests that rely on its placement build their rows so that the choice does not matter:

* which row an insert takes when both hold the same number of rules (the model takes row A and counts these ties in ``store_ties``);
* which path a full pair of rows takes when several exist (the model takes the first by depth and node);
* that an insert takes the emptier row at all, which is the plan's rule but is not written in ``doc/interface.rst``.

The model counts the inserts that needed a move (``store_moved_inserts``), the rules moved (``store_moves``) and the inserts that the engine accepted although the placement found no slot (``store_unplaced``). It does not check a placement of the engine, which is not visible at the ports.

The model counts the headers that selected each RSS copy and have not yet returned their result. A shadow write refused with ``pslverr`` is an error when that count is zero. A write that is accepted while headers still use the copy shows up as a wrong queue, because expected queues are fixed at acceptance.

Scoreboard
~~~~~~~~~~

* Exactly one result per handle. Handles come from a free pool and return to it only after their result. A result for a handle that is not open is an error, and so is a test that ends with an open handle.
* Per-flow order. Every header without an exception is queued under its key, and its result must be the oldest open one of that key. Non-first fragments that take their series' result are outside this rule.
* Series order. A fragment that leaves with its series' result must be the oldest open fragment of that series.
* Every field of every result equals the model's, or for a fragment that waits on its series lies in the allowed set above. ``FRAG_TIMEOUT`` counts at the transfer, like ``RESULT``, so its reads are predicted exactly.
* ``DEFAULT_ACTION`` and ``EXCEPTION_ACTION`` writes may complete under traffic. The model takes both registers at a header's acceptance, and a completed write adds its value to the allowed actions of every header still open in that cycle (no-match hits and misses for ``DEFAULT_ACTION``, exception results for ``EXCEPTION_ACTION``). A header accepted after the write has the model's value alone.
* Register reads equal the model wherever the value is predictable (status bits and the cache counters are checked by the tests).
* Every write completes in its first access cycle, except ``RULE_CMD`` writes (at most 32 wait cycles), and every read completes in its second. The first cycles after reset are exempt.
* A watchdog ends a test with ``$fatal`` after 20,000 cycles without progress while headers are open.

Port assertions
~~~~~~~~~~~~~~~

* ``hdr_valid`` and the header fields hold until accepted, ``res_valid`` and the result fields hold until transferred.
* An accepted handle is not already open, and a transferred result belongs to an open handle.
* ``hdr_ready``, ``res_valid`` and ``pready`` are low while ``rst_n`` is low.
* APB setup is followed by access, and the request holds while ``pready`` is low.

Build time
~~~~~~~~~~

Verilator inlines a task into every caller, and ``/* verilator no_inline_task */`` cannot keep apart a task that uses the testbench's own variables. When every test was a task of ``tb_fce`` called from one ``initial`` block, the inlined stimulus became one coroutine of about 330,000 lines of C++. Its ``--stats`` report gave 454 of the 500 seconds of verilation to the gate pass (``076_gate``), whose cost on one process grows much faster than the size of the process. As classes, the tests are methods that Verilator and gcc handle one by one, and the helpers of ``tb_fce.sv`` are inlined into each test instead of into one process.

The other large function was the design's combinational evaluation (``_nba_comb``, 18,000 lines in one function), which took about 14 minutes at ``-Os``. The testbench builds therefore cut generated functions at 2,000 statements and files at 8,000 (``--output-split-cfuncs``, ``--output-split``), and keep one compile unit a generated file (``--output-groups 0``). These flags were first set in ``dv/tb_fce.f`` and ``dv/tb_frag.f`` and are now part of ``SIM_FLAGS`` in the Makefile, so every testbench is built with them. ``tb_frag`` runs every test from one ``initial`` block. When the table below was measured, that block's coroutine of 229,000 lines filled the first generated file of its root, and ``dv/sim_opt.mk`` compiled the file at ``-O0``.

We timed the verilation and the C++ compile separately with ``/usr/bin/time -v``. The verilation is the Makefile's command with ``--cc --exe --main`` in place of ``--binary``, which would also start the compile, and ``--stats``. The compile is ``make -j 2 -C <folder> -f V<tb>.mk -f dv/sim_opt.mk``, which is what ``--binary`` runs. Both used ``-j 2`` and ``OBJCACHE=ccache`` with an empty cache, except the mutant copies, which found the cache of their unmutated build. The host was shared with layouts and other builds at a load average of 8 to 11 on 8 cores, so the wall times are long, and the CPU times (user and system) are the figures that carry over. Before means the tree before the tests became classes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step, ``-j 2``
     - Before
     - After
   * - ``tb_fce`` verilation
     - 490 s of CPU, 8 min 21 s
     - 33 s of CPU, 30 s
   * - ``tb_fce`` C++ compile, empty cache
     - about 1,020 s of CPU (80 files)
     - 760 s of CPU, 6 min 23 s (220 files)
   * - ``tb_fce`` M05 copy, verilation and compile
     - 490 s of CPU before its first compile
     - 35 s and 17 s of CPU, 34 s and 11 s (2 files compiled)
   * - ``tb_frag`` verilation
     - 27 s of CPU, 26 s
     - 24 s of CPU, 23 s
   * - ``tb_frag`` C++ compile, empty cache
     - stopped after 20 min, see below
     - 151 s of CPU, 1 min 17 s (30 files)
   * - ``tb_frag`` M24 copy, verilation and compile
     -
     - 28 s and 9 s of CPU, 27 s and 6 s (1 file compiled)

Notes on the figures:

* The first compile of the earlier ``tb_fce`` left out ``dv/sim_opt.mk``, so its stimulus file was built at ``-Os``. We stopped it after 30 minutes, when that file had taken 1,718 s of CPU and the other 79 files about 890 s. The same file at ``-O0``, as ``dv/sim_opt.mk`` builds it, then took 128 s, which gives the 1,020 s above.
* The earlier ``tb_frag`` compiled its test process at ``-Os``. We stopped that compile after 20 minutes, when the other 19 files had taken 111 s of CPU and the file of the test process about 20 minutes of CPU without finishing.
* A mutant copy was made by copying ``rtl/``, ``dv/`` and the Makefile and applying one row of ``dv/mutants/mutants.tsv`` (M05 in ``cal_hash``, M24 in ``cal_frag_table``). It was built with the same two commands and the cache of its unmutated build, as ``make mutants`` does. M05 changes 2 of the 220 generated files of ``tb_fce`` and M24 one of the 30 of ``tb_frag``.
* We could not time the builds on 8 free cores. The largest file of the new ``tb_fce`` (the model class, 27,000 lines) compiles in 17 s, so 8 jobs should need about 95 s for the 760 s of compile, and the whole build about two and a half minutes. That is an estimate and remains to be measured.

The builds were timed again on the current tree, inside the step runs of CI run below, with the CI flags and an empty compiler cache at the start. The clean builds come from ``make -k test JOBS=2 SIM_BUILD_JOBS=2``, which builds two testbenches at a time with two jobs each, and the mutant copies from ``make -k mutants-check MUTANT_JOBS=2 MUTANT_BUILD_JOBS=2`` after it, with the cache that ``make test`` filled. The split into verilation and compile is the one that Verilator reports at the end of each build log. The load average was 7.5 to 13.6 on 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Build, ``-j 2``
     - Wall time
     - Verilation and compile
   * - ``tb_fce``, clean
     - 601 s
     - 33 s (38 s of CPU) and 560 s
   * - ``tb_frag``, clean
     - 446 s
     - 214 s (183 s of CPU) and 228 s
   * - ``tb_fce`` mutant copies (M05, M06, M28 to M30)
     - 49 to 59 s
     - 31 to 35 s and 12 to 18 s
   * - ``tb_frag`` mutant copies (M24 to M26)
     - 169 to 187 s
     - 160 to 175 s (145 to 166 s of CPU) and 7 to 9 s

Both clean builds miss the 5 minutes that the builds should take on 8 cores, and the ``tb_frag`` copies miss the 3 minutes of a mutant copy. Neither was measured on 8 free cores. The ``tb_frag`` rows show the testbench before the change described next.

The verilation of ``tb_frag`` grew with its per-cycle task ``step``, which drives the unit and checks its outputs against the model. The tests call it directly or through ``run_until_drained``, ``run_until_decided`` and ``idle``, which makes 105 calls in the ``initial`` block once those helpers are expanded, against 56 when the first table was measured. Verilator inlined every one of them, each with the model's decision and two copies of the result check. Its ``--stats`` report counted 891 assignments before the task pass (``046_task``) and 77,000 after it, and gave 74 of the 88 s of conversion to the gate pass. ``step`` is now a static task of the class ``cal_frag_cycle`` inside ``tb_frag``, so Verilator builds it once as a coroutine of its own. The process then holds 7,700 assignments after the task pass, and the whole conversion, checkers and RTL included, takes 3 to 4 s. ``dv/sim_opt.mk`` no longer builds any ``tb_frag`` file at ``-O0``. Each of the 23 ``tb_frag`` tests prints the same ``STATS``, ``MEASURE`` and ``RESULT`` lines as before the change.

We timed the trees before and after the change one after the other, at a load average of about 9 on 8 cores. The clean build is the Makefile's rule, ``make build/sim/tb_frag/sim SIM_BUILD_JOBS=2``, with the CI flags, ``OBJCACHE=ccache`` and an empty cache. The mutant copies come from ``make mutants-check MUTANT_UNITS=frag_table MUTANT_JOBS=1 MUTANT_BUILD_JOBS=2`` with a cache that a build of the same tree had filled. The split into conversion and compile is the one of Verilator's Walltime line.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build, ``-j 2``
     - Before
     - After
   * - ``tb_frag``, clean
     - 347 s (200 s and 145 s)
     - 81 s (4 s and 75 s)
   * - ``tb_frag`` mutant copies (M24 to M26)
     - 195 to 210 s
     - 12 to 14 s

The clean build and the mutant copies now meet their targets on this host, and both trees kill M24 and M26 with the same messages. ``.ci/run`` has not been run again since the change.

We then looked for the same kind of cause in ``tb_parser`` and ``tb_fce``. Each build was the Makefile's rule (``make build/sim/<tb>/sim SIM_BUILD_JOBS=2``) with the CI flags and ``--stats``, under ``/usr/bin/time -v``, with ``OBJCACHE`` pointing at a wrapper that timed every compile through ``ccache`` into an empty cache of its own. The mutant copies come from ``make mutants-check MUTANT_UNITS=parser MUTANT_JOBS=1 MUTANT_BUILD_JOBS=2``. We found three causes:

* ``tb_parser`` calls its task ``send`` from five places in its one ``initial`` process, and Verilator copied the task into each of them, with the reference model's parse inside. The process came to 130,000 lines of C++ in five functions, about 84,000 of them from the model. ``send`` is now a static task of the class ``cal_parser_offer``, and the frame builders of the directed cases are static functions of ``cal_parser_frames``, so each is built once. ``send`` with the model's parse is now one function of 26,600 lines, and the whole bench went from 212,000 to 109,000 lines of C++.
* ``tb_parser`` kept Verilator's default grouping, which at ``-j 2`` joins all generated files into two compile units. Every mutant copy therefore compiled one or both of them again, test process included. The grouping and function splits that ``tb_fce``, ``tb_frag``, ``tb_cache`` and ``tb_tracker`` set in their file lists are now part of ``SIM_FLAGS`` in the Makefile, so every testbench, ``tb_parser`` and ``tb_search`` among them, is built with them. ``dv/scripts/run_coverage.py`` passes the same flags. ``make lint`` does not use ``SIM_FLAGS``, and ``make -n lint`` prints the same commands as before.
* In ``tb_fce`` the 49 generated files of the test classes took 298 s of the 775 s of CPU of the compile, although they hold only stimulus code built at ``-O0``. ``dv/sim_opt.mk`` built them without the precompiled header, which is made at ``-Os`` and which gcc does not take at another optimization level. Each of them therefore read the headers of the whole testbench, and a file of 1 KB took 4 s. They now take the header that Verilator precompiles for its cold code, which is built without optimization like them. The 49 files then took 152 s of CPU, and the file of 1 KB took 1.3 s.

The conversion of ``tb_fce`` needs no change, because its ``--stats`` report gives no pass more than 4 s of its 34 s. The parser RTL does not verilate into one large function. Its largest generated functions are pieces of the clocked and settle processes of 2,300 to 3,300 lines, and no generated file of the RTL takes more than 3 s of CPU to compile. No RTL change is needed for its build time.

In the ``tb_fce`` build the behavioural RAM models add cold code that is not needed. Their power-up loop, with ``random_word`` inside it, is unrolled for the four key RAMs of the fragment table (64 rows of 345 bits each), and the lines of these models make about 12 MB of the 22 MB of generated cold code. These files compile at ``-O0`` in 3 to 4 s each, about 55 s of CPU in all. Filling the array in the RAM wrappers through a loop that Verilator does not unroll would remove most of it. We have not made that change, because it is in ``rtl/``.

The trees before and after the changes were built one after the other on the same host, at a load average of 8 to 10 on 8 cores, except the earlier ``tb_parser`` build and its copies, which ran at 12 to 17. The CPU times therefore compare better than the wall times. The split into conversion and compile is the one of Verilator's Walltime line, and the CPU time is user and system time of the whole build. The copies before the change did not find the cache of their unmutated build, because ``make mutants-check`` took that build from ``build/sim/``. Their times therefore include the compile of any unit that a cache would have given them.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build, ``-j 2``
     - Before
     - After
   * - ``tb_parser``, clean
     - 140 s (9 s and 128 s), 201 s of CPU, 2 compile units
     - 62 s (6 s and 55 s), 110 s of CPU, 40 generated files
   * - ``tb_parser`` mutant copies (M01 to M04, M32)
     - 83 to 122 s
     - 11 to 59 s
   * - ``make mutants-check MUTANT_UNITS=parser``
     - 507 s, 750 s of CPU
     - 255 s, 416 s of CPU
   * - ``tb_fce``, clean
     - 496 s (29 s and 461 s), 817 s of CPU
     - 344 s (23 s and 316 s), 636 s of CPU

Both trees kill the five parser rows with the same messages, and ``parser_unit_seed2`` counts the same 586,478 checks, so the stimulus is unchanged. The longest copies after the change are M01, M03 and M04, which change a package function and two modules with many instances.

On the new tree ``make test`` passed all four ``tb_parser`` tests with the same check and header counts as the old build, and ``fce_line_rate``, ``fce_cases``, ``fce_malformed`` and ``fce_reset_access``. ``search_status``, ``ram_wrappers_seed1``, ``traffic_trace_seed32`` and ``parser_model`` passed as well, because their benches now take the split flags too. The other tests were not run on this change, and the builds of ``tb_search`` and the small benches were not timed before it. ``.ci/run`` has not been run since.

Traffic model
-------------

``dv/tb/traffic/cal_traffic_pkg.sv`` contains two generators of flow sequences and one link model. The link alternates runs of back-to-back headers with idle gaps, both of geometric length, with means of 31 and 9 cycles. This is the 77.5% of cycles that 64-byte frames at 200 Gb/s take at 384 MHz. Every flow is a random 64-byte frame on port 0 (30% IPv6, 70% TCP), so the flow key is the outer 5-tuple.

The parameters of both generators were fixed and committed before any hit ratio was measured on their traces, and they are never tuned on it. The document cited below is Hardware acceleration of traffic classifiers, whose Chapter 4 measures traffic locality and flow caching on four public traces.

Each generator draws from a random source of its own (``cal_random``, an xorshift64* generator whose state is set from the seed by splitmix64). The flow frames come from a second source, seeded from the complement of the seed, so the flow sequence does not depend on when a test draws the frames. The seed is the test seed, from ``+seed`` or else from ``+verilator+seed``, so a trace depends on the seed alone. The traces used to call ``$urandom``, and the capacity trace of seed 32 had 23,604 flows in one release run, 20,150 in the next and 19,482 under the coverage build. Two causes were found.

* The stream was shared with the flow frames, the padding bytes, the RSS key and the rule picks drawn by the same process, so a change in any of that stimulus moved the trace. This is the likely cause of the change between the two release runs, which was not reproduced.
* ``next_flow`` drew its repeat chance as the last term of a ``&&``. Verilator without coverage called the draw even when the earlier terms were false, and with coverage it did not, so the two builds used different numbers of draws. The earlier generator, built alone with the ``make test`` flags, gave 21,881 flows at seed 32, and with the coverage flags 19,394. The draw now sits in its own ``if``.

``zipf_order`` and ``zipf_capacity`` also reseed their own process from the test seed before they draw the RSS key and pick the rules, which still use ``$urandom``.

``zipf_capacity`` prints a checksum of the gap, flow and 5-tuple of every header, after 1,000 headers (``trace_checksum_1000``) and at the end (``trace_checksum``), so that two builds can be compared. ``traffic_trace_seed32`` runs both generators in a testbench of their own (``dv/unit/traffic``). It builds each trace twice, once alone and once with other ``$urandom`` draws between the headers in its own process and in a clocked one, and checks that the two checksums agree and that the next seed gives another trace. With ``uniform`` changed to call ``$urandom``, both checks fail.

Flow trace
~~~~~~~~~~

``cal_flow_trace`` builds the trace of ``zipf_capacity``. Flows have finite lifetimes and new ones keep arriving, so the trace touches many times more flows than the cache holds.

* Every new flow gets a fresh 5-tuple and a size in headers. Once it has sent them it is never seen again.
* Three flows hold the on slots of the link at any time. A header stays on the previous header's flow with probability 0.2, and otherwise goes to one of the three slots at random.
* A flow keeps its slot for an on period of a geometric number of headers. It then rests for an off period of a Pareto number of headers, counted in headers of the whole trace.
* A freed slot goes to the resting flow that has been due longest, or to a new flow when no off period is over.
* Flow sizes follow Zipf's law over flow ranks. With exponent s, a size of at least n headers has probability n^(-1/s).

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Parameter
     - Value
     - Source
   * - flow size law
     - Zipf
     - Section 4.1.1 (heavy-tailed, Zipf-distributed addresses), Section 4.2.2 (short flows dominate by count, long flows by volume)
   * - Zipf exponent
     - 1.0
     - our choice, the classic law, because the document fits no exponent. It puts 80% of flows at 4 headers or fewer and 98% at 64 or fewer, inside the ranges of Figure 4.2
   * - largest flow
     - 1,000,000 headers
     - longer than any trace, because Section 4.2.2 says only the sampling duration limits the longest flows
   * - flow population
     - a fresh 5-tuple per flow
     - follows from the sizes. The document gives no population, and the 200,000 headers of the test touch 19,953 flows at seed 32
   * - flows on the link at once
     - 3
     - Figure 4.1 (F(1) = 0.44, F(5) = 0.81). Of a grid of 2 to 4 flows, repeat chances of 0.2 to 0.4 and mean on periods of 4 to 16 headers, run on the trace statistics alone, this setting came nearest
   * - next header from the same flow
     - 0.2
     - as above
   * - mean on period
     - 16 headers
     - as above
   * - off period
     - Pareto, at least 32 headers, shape 1.5
     - Section 4.1.1 (on-off transmission with heavy-tailed periods). The values are our choice because the document gives none. A shape of 1.5 gives a finite mean (96 headers) and an infinite variance

The generator measures its own trace and the test fails when a statistic falls outside its range. The inter-arrival distance is counted in headers as in Algorithm 4.1 of Section 4.1.1: for every header except the first of its flow, the number of headers since the previous one of the same flow. F(n) is the share of these distances that are n or less.

.. list-table::
   :header-rows: 1
   :widths: 44 18 38

   * - Statistic
     - Range
     - Source
   * - F(1)
     - 0.40 to 0.48
     - Figure 4.1, 0.44
   * - F(5)
     - 0.77 to 0.85
     - Figure 4.1, 0.81
   * - distinct flows in a 512-header window, 90th percentile
     - 30 to 400
     - Figure 4.7 (30 to 200 for three traces, close to 400 for WAND)
   * - share of flows of 64 headers or fewer
     - 0.95 or more
     - Section 4.2.2, Figure 4.2
   * - share of flows of 4 headers or fewer
     - 0.20 to 0.90
     - Section 4.2.2, Figure 4.2 (Naples and MAWI)
   * - share of headers in flows longer than 100 headers
     - 0.50 or more
     - Section 4.2.2, Figure 4.3 (most volume in flows longer than 100 packets for Naples, 10,000 for MAWI and LBNL)
   * - distinct flows
     - 8,192 or more
     - four times the 2,048 cache entries
   * - headers sent before every cache way is valid
     - less than half
     - so that most lookups meet a full cache

The median inter-arrival distance is printed but not checked. Figure 4.1 allows a median of 2 to 5, and the trace gives 2, while Figure 4.5 shows medians of 3 to 11 for three of the traces. We follow Figure 4.1, whose CDF Section 4.4 names as the predictor of cache performance.

Results on the flow trace
~~~~~~~~~~~~~~~~~~~~~~~~~

The full trace of 200,000 headers runs in about 55 seconds, so CI runs it as ``fce_zipf_capacity`` in ``make test`` and no shorter trace or separate target is needed. The figures below come from that line of ``dv/tests.list`` (seed 32), in the ``.ci/run`` of the release.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - distinct flows
     - 19,953
   * - headers sent when every cache way was valid
     - 50,496
   * - hit ratio, whole trace
     - 0.9002 (target 0.90, met)
   * - hit ratio after the cache filled
     - 0.9100 over 149,504 lookups
   * - misses and searches
     - 19,956
   * - evictions
     - 17,908
   * - merges
     - 46,308
   * - probes per search
     - 15.97
   * - input stall cycles
     - 131,313
   * - F(1) and F(5)
     - 0.438 and 0.799
   * - distinct flows per 512 headers, 90th percentile
     - 94
   * - flows of 4 and of 64 headers or fewer
     - 0.801 and 0.985
   * - headers in flows longer than 100 headers
     - 0.586
   * - median inter-arrival distance
     - 2 headers

Results, per-flow order and the HIT, MISS, FILL, EVICT and SEARCH counts equal the model at the fill point and at the end, and every trace statistic is inside its range. The hit ratio meets the target by 0.0002.

The misses exceed the distinct flows by 3, so nearly every miss is the first header of a new flow. No cache can do better than 1 - 19,953 / 200,000 = 0.9002 on this trace, and the cache reaches it. Earlier draws of the same trace definition from the shared random stream touched between 19,482 and 23,990 flows, so the pass depends on the draw, not on the design. Replacement and size are therefore not what limits the hit ratio. The limit is the share of headers that open a flow (10.0%), which follows from the flow-size law of Figure 4.2, where most flows are short. The trace is not changed to meet the target.

The input stalls come from the miss path. At 77.5% load the trace asks for a rule search on about one cycle in eleven, and each search takes 15.97 probes on average.

Fixed population
~~~~~~~~~~~~~~~~

``cal_traffic`` builds the trace of ``zipf_order``. It draws flows by a Zipf law from a fixed population and sends them in on-off bursts. A header repeats the previous header's flow with a fixed probability, and otherwise picks one of the flows in their on period. A flow leaves its on period after a geometric number of picks and is replaced by a new Zipf draw. A trace of 20,000 headers touches about 315 distinct flows, far fewer than the cache entries, so its hit ratio measures cold misses and says little about replacement.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Parameter
     - Value
     - Source
   * - popularity law
     - Zipf
     - Section 4.1.1 (address distribution)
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

The test prints the trace statistics beside the hit ratio: the share of headers that repeat the previous flow, the median flow inter-arrival distance and the 90th percentile of distinct flows per 512 headers. They are not checked.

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
   * - ``zipf_capacity``
     - The flow trace of the traffic model, 200,000 headers on a cold cache, 256 rules over 16 masks, ``res_ready`` high 85% of cycles. The engine is drained once, when every way of the model's cache has become valid, to split the counts there. Per-flow order, results, HIT, MISS, FILL, EVICT and SEARCH equal to the model at the fill point and at the end, MERGE at most HIT, PROBE at most 16 per search, trace statistics inside their ranges, hit ratio at least 90%.
     - ``hit_ratio``, ``hit_ratio_after_fill``, ``evictions``, ``merges``, ``searches``, ``probes_per_search``, ``input_stall_cycles``, trace statistics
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
     - Every frame of the parser case file (built by scapy and dissected by tshark), except fragments, sent on all four ports under four different profiles and RSS field sets with 64 rules taken from the frames' keys. Results and counters equal to the model. The file holds one frame for every pair of parser codes that can meet (``prec_*``), among them an inner IPv4 header at byte 128 behind an outer IPv6 header with a bad payload length, and an Options header at byte 128 cut by the frame and by the window alone.
     - ``case_frames_sent``
   * - ``counters_access``
     - Counters and latches zero after reset. Every counter preloaded with a random 64-bit value and read back, the latches unchanged by the writes, and each counter's latch its own. Writes with five partial strobes refused on both words without effect, addresses around the block unmapped. The clear and a high-word write leave the latch. The cache counters, ``HEADER`` and ``RESULT`` preloaded below a low-word carry and carried by traffic, compared as 64-bit values.
     -
   * - ``counters_carry``
     - ``STALL`` with the engine disabled and a header held, so that every cycle has an event. Four rounds of 24 low and high read pairs across the carry, each round shifted by one cycle, every pair equal to the count at its low-word read. Then ``HEADER`` under back-to-back headers and ``HIT`` under all-hit traffic read in pairs across their carry. A torn pair is off by 2^32 and falls outside the bounds set by the earlier pair and the model.
     - ``carry_straddling_pairs``
   * - ``counters_write_event``
     - Low- and high-word writes of ``STALL`` in cycles with an event, among them a high-word write in the cycle whose event would carry and a low-word write in the same cycle, and a refused write that keeps its event. Then random writes of ``HEADER``, ``RESULT`` and ``EXCEPTION`` while headers and results move every cycle. Every outcome is read back and equal to the model, and each of the three counters lost at least one event to a write.
     - ``events_lost_to_writes_*``
   * - ``counters_clear_event``
     - A clear in a cycle with a ``STALL`` event, with the latch taken before it read after it. Then eight clears while headers and results move every cycle. Every read equal to the model, and ``HEADER``, ``RESULT`` and ``EXCEPTION`` each lost at least one event to a clear.
     - ``events_lost_to_clears_*``
   * - ``coh_*`` (eleven tests)
     - The directed cases of ``doc/coherence.rst`` and the update corner cases of the requirements: an insert burst across the update point, a delete takeover and its order, a takeover in the cycle of the old fill (swept), fills behind buffered installs, a full miss tracker with a header waiting at D, commit held by a pre-update fill (R1), a delete while pre-update headers are stalled and a second command at once (R2), back-to-back misses to one set, one flow around its fill, a stale pre-update fill, and a deleted index reused while its scrub runs. Internal timings are reached by sweeping delays, and reaching a case is shown through counters and status where the ports allow.
     - ``update_cycles_max`` where an update runs
   * - ``frag_series_seed1``, ``2``
     - 24 batches of seven IPv4 and IPv6 datagrams of 3 to 6 pieces, each in shuffled order and interleaved with the others, ``res_ready`` high 80% of cycles. A datagram is sent whole, with a duplicate piece, with a piece that overlaps one already sent, with a piece lost, or without its first fragment, which then comes in the next batch after the series expired (16-cycle ticks, lifetime 200 ticks). Non-first fragments get the first fragment's result, duplicates and overlaps get ``FRAG_OVERLAP``, waiting fragments of a series without a first fragment get ``FRAG_TIMEOUT``, every handle one result, counters exact.
     - ``frag_kinds``, ``frag_timeouts``
   * - ``frag_miss_timeout``
     - The result port is held while two pieces of three datagrams park and their first fragments miss (corner case 4). After the lifetime a new piece of two of them finds the series expired and starts a new one, and the third is left to the sweep. The port is released 200 cycles later, so every old write-back comes after its series expired and the six parked pieces must leave with ``FRAG_TIMEOUT``. The two new pieces must stay parked, which shows that the stale write-backs were dropped, until a repeated first fragment, sent well inside the new lifetime, gives the new series its result.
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
   * - ``frag_behind``
     - Six datagrams of 40 pieces. The middle pieces park from the top down, so they form one range, and the first fragment follows. As soon as the first parked piece has left, the last piece completes the datagram and a duplicate piece follows, with ``res_ready`` always high or high 25% of cycles. The last piece must park and leave behind every parked piece, and the duplicate must get ``FRAG_OVERLAP``, because a series with parked fragments is not freed. The test fails unless the model counts both cases in every round.
     - ``frag_queued_behind``, ``frag_overlap_parked``
   * - ``frag_exception``
     - A first fragment with ``TRUNCATED`` (IPv4 ports cut) and one with ``L4_BEYOND`` (IPv6 behind two tags and an extension header) pass their code and ``EXCEPTION_ACTION`` to the pieces parked before it and sent after it. A first fragment with ``MAC_ERROR``, and a later piece with ``MAC_ERROR``, leave the series unchanged.
     -
   * - ``frag_limits``
     - Six series in one set, of which the fifth and sixth (a first fragment) get ``FRAG_SET_FULL``. Eight disjoint ranges, a ninth refused with ``FRAG_RANGE_FULL``, an adjacent and a bridging piece that merge, the ninth then taken, and a distant last piece refused. 64 parked pieces, then a piece of a new series and one of a known series refused with ``FRAG_PARK_FULL``. All 68 fragments left parked without a first fragment time out.
     - ``frag_timeouts``
   * - ``frag_series_short_seed3``, ``4``
     - As ``frag_series``, with pieces cut from 0 to 160 bytes: a quarter of the pieces before the last are empty, a third are 8 to 40 bytes, and the last is 0 to 47 bytes. Empty pieces repeat held empty ranges, an empty piece at offset 0 makes a second first fragment, and pieces shorter than the minimum frame carry padding after their IP length. A non-empty piece of each datagram is sent last, so that no piece arrives at a complete series that may already have been freed.
     - ``frag_kinds``, ``frag_timeouts``
   * - ``frag_rules``
     - Directed cases in two rounds, with ``res_ready`` high always and half the cycles. A second first fragment, empty after a full one and full after an empty one, gets ``FRAG_OVERLAP``, and the pieces carry the first one's result. A first fragment with ``TRUNCATED`` after a clean one, and one that overlaps a recorded piece, keep their code and record nothing, so the clean first fragment after the second is taken. A coded first fragment sets the series result, and a clean one after it gets ``FRAG_OVERLAP``. A last fragment, full or empty, that ends below a recorded range gets ``FRAG_OVERLAP`` and the real last piece is taken. An empty piece held alone is refused when repeated and taken once a piece touches it. Then the parked pieces of three series without a first fragment must time out within 256 cycles of the sweep bound, and ``FRAG_TIMEOUT`` is read every few cycles while 20 timed-out pieces leave at 30% ``res_ready``. The test checks that the model predicts the outcome each case needs.
     - ``frag_sweep_late_max``
   * - ``frag_stale_wb``
     - Three rounds with the result port held behind a MAC error result. Two first fragments miss and reserve their entries, their series time out, and four times a pair of new series takes the other two ways of the set and times out. A fifth series then gets ``FRAG_SET_FULL``. After the release the late write-backs are dropped, so every parked piece, those of the live pair included, leaves with ``FRAG_TIMEOUT``. ``frag_stale_wb_churn`` runs one round of 28 pairs, so the two free ways take 56 series while the other two entries stay reserved. More pairs would overflow the park pool, because no timed-out piece can leave while the port is held.
     - ``frag_reserved_full``
   * - ``frag_rate``
     - Two-fragment datagrams of 256 warm flows, so each first fragment hits, 2,000 at 77.5% of cycles and 2,000 back to back, each a new series in a set with a free way, ``res_ready`` always high. Results and counters exact. Stall cycles are reported, with no target.
     - ``frag_rate_stall_cycles_*``, ``frag_rate_cycles_*``
   * - ``frag_empty_ranges``
     - Three directed cases in two rounds, with ``res_ready`` high always and half the cycles, 4-cycle ticks and a lifetime of 150 ticks. Empty ranges held alone, then a piece that strictly contains one (``FRAG_OVERLAP``), pieces that end or start at one (taken and merged), a recorded piece with an empty range strictly inside it (``FRAG_OVERLAP``, also inside the last piece) and at each of its edges (taken), and a first fragment and a last fragment that strictly contain an empty range (``FRAG_OVERLAP``) and are then taken cut at it. Every datagram completes, so the pieces carry the first fragment's result. The test checks that the model predicts the outcome each case needs.
     -
   * - ``frag_expired_ways``
     - Four parked pieces of four series fill a set, and as soon as the model takes them as expired a first fragment, three pieces of other new series and a fifth new series come to that set, with ``res_ready`` always high. The first four are taken and the fifth gets ``FRAG_SET_FULL``, and the old pieces must leave with ``FRAG_TIMEOUT`` within 256 cycles of the time by which that lookup freed them. Each round's new series are the next round's expired ones, three rounds in each of two sets. Then two rounds with the result port held behind a MAC error result, in which a first fragment reserves one way and its series and three others expire. A new first fragment and two new pieces take the three other ways, a fourth series gets ``FRAG_SET_FULL``, and the piece behind the held first fragment must time out, because its series was freed before the write-back. Whether the sweep had already freed the old series cannot be seen, so the test counts the rounds in which every old piece was still parked when the new first fragment was accepted.
     - ``frag_unswept_rounds``, ``frag_old_pieces_open``
   * - ``store_full``
     - Six TCP flows whose keys, under a group mask of both IPv4 addresses and both ports, have equal 32-bit store hashes, so all six rules have the same two candidate rows. The test finds them from the null space of the store hash, which is linear, using the store's fixed key from ``cal_search_pkg``. Four inserts fill the rows and must succeed. The fifth and sixth, at top priority, must be refused with ``pslverr`` and ``RULE_STATUS`` 5, because every resident's other row is the same full row. A delete frees a slot and the fifth is then taken, and the sixth is refused again. Traffic on all six flows after each command shows that a refused rule was not stored (a low-priority rule matches every flow), and counters are exact.
     - ``rules_refused_full``
   * - ``relocate``
     - Five rounds on fresh rows of the store, with rules of two groups whose mask covers both IPv4 addresses and the destination port, under line-rate traffic of the rule flows with new and repeated source ports and ``res_ready`` high 90% of cycles. Each rule value is solved from the linear store hash so that its two rows are the ones the round wants. Four rules fill rows A1 and B1, whose residents can only move into each other. Then every insert meets a full row or rows of unequal occupancy, so where each rule lands does not depend on a tie. Insert X finds both its rows full and exactly one path, a move of one resident, and insert Y exactly one path of two moves. The three moved rules are then deleted, and three new rules take the freed slots. Every insert must succeed, every command status and every result must equal the model, and after each step one header of every flow with a new source port, so that it searches the store, must get its own rule's action, or the catch-all rule's once its rule is deleted. The model's move counts must equal the construction (2 inserts and 3 moves a round) and its ties the two inside the saturated rows.
     - ``relocate_inserts_moved``, ``relocate_rules_moved``, ``relocate_found_checks``, ``update_cycles_max``
   * - ``fill_slot``
     - Eight rounds, alternating between the two cache banks. One miss is followed by 400 back-to-back hits whose sets all lie in the bank of the miss, with the missed flow again after every 100 headers. Every lookup takes that bank, so the fill has no free slot until it is forced. Results, one model miss per round, and HIT, MISS, FILL, EVICT and SEARCH after each round equal to the model, then the missed flow again as hits.
     - ``fill_slot_stalls_max``
   * - ``held_update``
     - Twelve rounds. A cached flow's hit is held in the result port with ``res_ready`` low, and a command is issued: an insert above the flow's best rule, a delete of that rule, or an unrelated insert. The update must commit while the hit is still held, because nothing before D is pre-update. The held result must carry the old rule's action, and three headers of the flow sent after the commit the new one. Counters exact.
     - ``held_commits``, ``update_cycles_max``
   * - ``frag_merge_timeout``
     - As ``frag_miss_timeout``, with four datagrams, but an unfragmented header of the same flow misses first, so each first fragment merges into that miss's chain and its series tag waits in a merge pool slot. Two flows get a second unfragmented header behind the first fragment. After the lifetime, two datagrams get a later piece that starts a new series and the other two are left to the sweep. The eight parked pieces must leave with ``FRAG_TIMEOUT``, every first fragment behind its flow's miss, and the two new pieces must stay parked until a repeated first fragment.
     - ``frag_timeouts``
   * - ``reset_access``
     - Twelve resets (idle, in mid-traffic, with a result held and during an update, three of each). While ``rst_n`` is low an access is put on the bus: a write of ``CACHE_KEY0``, ``PORT_CFG1``, ``DEFAULT_ACTION`` or ``RSS_KEY4``, a ``RULE_CMD`` insert, or a ``STATUS`` read, each after two kinds of reset. It must complete the same number of edges after ``rst_n`` rises for every reset, a write must complete without ``pslverr`` and read back, the command must get ``BUSY``, and ``STATUS`` must show the shadow copy free, bank 0 and the engine empty. Traffic then runs under the written configuration with counters exact.
     - ``first_access_edges_*``
   * - ``frag_wb_blocked``
     - Forty rounds, each on a flow that the cache has not seen. Four to twelve two-piece datagrams of that flow send their first fragments back to back, so the first one misses and the others merge into its chain, and about half of them park their second piece first. Right behind them come 24 to 56 first fragments of other series whose ports are cut off by the frame length (``TRUNCATED``), each of which writes its code to its series at D. When the chain is released, its write-backs meet those writes, the write-back queue fills and ``frag_arb_wb_ready`` falls while a result is offered. One round in four holds the result port for 10 to 60 cycles from the chain on, and one in four runs ``res_ready`` at 85%. Every result is checked against the model, counters exact, and the test fails unless ``frag_wb_blocked_c`` held in at least one cycle.
     - ``frag_wb_blocked_cycles``, ``frag_wb_blocked_rounds``, ``frag_wb_chained_first``, ``frag_wb_coded_first``, ``frag_wb_held_rounds``
   * - ``frag_second_first``
     - Twenty-four rounds of six datagrams in which two first fragments of one series follow a parked piece of it, 0 to 3 cycles apart: clean and clean, clean and coded, coded and clean, clean and empty, empty and clean, coded and empty. Half the flows are warm, so a clean first fragment can hit and write back within a few cycles of the second one's D. The second first fragment must get ``FRAG_OVERLAP``, or keep its parser code, and the parked piece and the last piece the first one's result. The test fails if a write-back is ever written into a series whose result is already known (``frag_wb_known_cover``). ``frag_second_first_late`` runs the three other pairs in the same way: empty and coded, empty and empty, coded and coded (``+first_kind=6 +last_kind=8``).
     - ``frag_wb_known_cycles``, ``frag_second_pairs``
   * - ``register_map``
     - Every mapped word is read after reset and after each step below, and compared with the model. Unmapped and unaligned addresses (the holes at 0x034 and 0x068, 0x22C, 0x248, past the counters, and byte addresses such as 0x001 and 0x23E) complete with ``pslverr`` and read zero. Every read-write word takes all ones, random data and zeros while the engine is disabled and empty, and reads back with its unlisted bits zero. Partial strobes on every word and on ``CTRL``, ``RSS_CTRL`` and ``RULE_CMD``, and writes to ``ID``, ``STATUS``, ``RULE_STATUS`` and ``UPDATE_CYCLES``, are refused and change nothing. ``RSS_CTRL`` commits only with bit 0 set, and ``CTRL`` keeps only its enable bit. Then every command status in order: ``BAD_COMMAND`` (also with the upper bits of ``RULE_CMD`` set), ``INDEX_FREE``, ``INDEX_USED`` ahead of ``DUPLICATE``, a duplicate that differs only outside the group mask, the same value in another group, ``GROUP_BUSY`` and a mask write to an empty group. A code 0, a mask write and a delete while an insert is in flight get ``BUSY`` with ``STATUS.update_busy`` high, and staging written after the update point goes to the next command. A group takes a new mask once its last rule is deleted and the next insert uses it. A refused shadow write leaves ``RULE_STATUS``. ``HEADER``, ``RESULT``, ``EXCEPTION`` and ``HIT``, preloaded a few events below 2^64, must wrap, and every counter must equal the model after the drain. Traffic after each step shows that refused commands stored nothing.
     - ``register_busy_commands``
   * - ``enable_gate``
     - Sixteen rounds of traffic on all four ports, with ``res_ready`` at 100%, 70% or 40% or held across the disable. ``CTRL.enable`` is cleared while headers arrive. A watcher checks in every cycle after the clear that ``hdr_ready`` is low. The headers accepted up to the write cycle must all leave, ``STATUS.engine_empty`` must rise with a header still offered, and the counters, ``STALL`` included, must equal the model before the engine is enabled again. The test fails unless a header was accepted in the cycle of a clear and a held result met a clear.
     - ``gate_accept_in_write_cycle``, ``gate_ready_checks``, ``gate_held_rounds``
   * - ``rss_commit_traffic``
     - 12,000 headers of the ``profiles`` mix (tunnels, IPv6, VLAN tags, non-IP) on four ports with different profiles and RSS field sets, at 77.5% and 100% of cycles. Forty rounds poll ``STATUS.rss_shadow_free``, rewrite the whole shadow copy, which must be taken, check that the flag has not fallen, and commit with ``res_ready`` at 100% or 85%. A shadow write follows each commit at once, while headers still read the old copy. Some rounds change a port's profile and RSS field set or ``VXLAN_PORT``, and some write ``RSS_CTRL`` with bit 0 clear. Every queue and action is checked against the copy and port settings at acceptance, and the test fails unless a commit completed in a cycle with an acceptance and a write after a commit was refused.
     - ``rss_commit_accept_same_cycle``, ``rss_shadow_writes_refused``
   * - ``reset_frag``
     - Six resets at a random point of a cycle while series have parked pieces and first fragments in flight, under results flowing, at 60% ``res_ready`` or with the result port held. Before every second reset a new cache hash key and a new active and shadow RSS copy are written. A ``STATUS`` read and an ``RSS_TABLE31`` read are put on the bus during reset and must return reset values in the first accesses after it. After the reset no RSS copy is loaded, so queues come from the reset copy, and six flows that share one cache set under the reset key must evict as the model does. The same datagrams are then sent again, parked pieces first, and must be handled as new series. A result for a handle from before the reset is an error.
     -
   * - ``frag_update_churn_seed1``, ``2``
     - Forty rounds, each of four datagrams of 3 to 5 shuffled pieces, two of cached flows and two of new ones, mixed with unfragmented headers of the same flows, ``res_ready`` high 85% of cycles. During the traffic one or two commands change the top rule of a round flow: an insert at top priority with a new action, a delete, or a delete whose index is reused at once by an insert for the same or another round flow, retried through ``BUSY`` while the delete's scrub runs. One round in three holds the result port for 100 to 400 cycles across the commands, and one in four adds a datagram without its first fragment. Every first fragment gets the rule set of its acceptance, every parked piece the first fragment's result, and the orphaned pieces ``FRAG_TIMEOUT``. The test fails unless a first fragment was accepted while an update was in flight and an index was reused.
     - ``frag_firsts_in_update``, ``frag_churn_index_reuses``, ``frag_churn_busy_retries``
   * - ``frag_timeout_change``
     - Sixteen rounds on a chain of ``FRAG_PRESCALE`` and ``FRAG_TIMEOUT`` pairs, six fixed (a smaller prescale, a larger prescale with a smaller timeout, a timeout below the age of the parked series, both changed, prescale 0, prescale 383) and ten random, with lifetimes of 300 to 4,000 cycles. In each round two complete datagrams, two without their first fragment and two whose first fragment is held back park under the old pair. The pair is written while they wait, the held-back first fragments follow where the model can still decide them, and two complete and two orphaned datagrams then run under the new pair alone. ``res_ready`` is always high, so every orphaned piece must leave with ``FRAG_TIMEOUT`` within 256 cycles of the time by which its series was surely freed, and the number of timeouts must equal the orphaned pieces.
     - ``frag_config_rounds``, ``frag_late_firsts``, ``frag_timeouts``
   * - ``frag_key_bytes``
     - Two rounds over the 38 bytes of the series key. For each byte a second datagram differs from the first in that byte alone (IPv6 for the high address and ID bytes, IPv4 or IPv6 for the low ones, IPv4 for the protocol) and is drawn so that both series fall in one set, with its own ports so that its first fragment matches its own exact rule. The version byte pairs an IPv4 series with protocol 0 and an IPv6 series of the same addresses and ID, which lie in different sets unless the hash puts them together. Both datagrams use the same pieces, their middle pieces park first, then both first fragments come, then both last pieces, at 70% ``res_ready``. In IPv6 pairs one parked piece carries another next header, which is not part of the key. Every piece must get its own series' result and nothing may time out.
     - ``frag_key_pairs``
   * - ``frag_key_cut_seed1``, ``2``
     - First fragments whose series key cannot be read, each followed by a later piece that would expose a recorded series: outer IPv4 cut inside its fixed 20 bytes, outer IPv6 cut inside the Fragment header at every frame length from 55 to 61, inner IPv4 cut inside its fixed bytes under VxLAN and NVGRE on a ``PROFILE_INNER`` port, and inner keys that run past byte 127 (an inner IPv6 Fragment header at byte 124, an inner IPv4 header at byte 112), with pieces of the zero key and a first fragment in a set that already holds three series. First fragments whose options are cut, or whose version or IHL is bad, with readable fixed bytes, are marked and enter their series. The model's parse of each probe is checked for the intended code and marking before it is sent. Every later piece of an unmarked first fragment must leave with ``FRAG_TIMEOUT``, 44 in all.
     - 
   * - ``action_merge``
     - Twelve mask groups with one rule each that no frame matches, so every search runs long. A new no-match flow is offered in every cycle with 64-byte frames, and a ``DEFAULT_ACTION`` write completes at a random cycle W from 60 to 400, with the flow kept up for 100 to 600 cycles more. Six rounds, every third with ``res_ready`` high 60% of cycles. Every header accepted after W must carry the new value, and a header in flight at W may carry either.
     - headers after W, in-flight headers with the new value, per round
   * - ``action_delete``
     - A flow hits on its own rule R, R is deleted while the flow is offered in 2 of every 3 cycles, and ``DEFAULT_ACTION`` is written 2 to 100 cycles after U. Headers accepted up to U carry R's action, those between U and the write the old or the new value, and those after the write the new one. Six rounds, odd ones with ``res_ready`` high 70% of cycles.
     - W - U, update cycles, headers per period
   * - ``action_exception``
     - MAC error, truncated and bad-version frames mixed into a cached flow at one header per cycle, with ``EXCEPTION_ACTION`` written under traffic. Four rounds, odd ones with ``res_ready`` high 70% of cycles.
     - exception results after the write, in-flight ones with the new value

The four tests above from ``register_map`` to ``reset_frag`` were added after the release run of Status below. They were run alone with ``make test TESTS='^fce_(register_map|enable_gate|rss_commit_traffic|reset_frag)$'``. ``register_map``, ``rss_commit_traffic`` and ``reset_frag`` passed (6,764, 54,720 and 55,352 checks). In ``rss_commit_traffic`` 34 of the 40 commits completed in a cycle with an acceptance and 74 shadow writes were refused, and in ``reset_frag`` 49 fragments were waiting on their series when the six resets fell. ``enable_gate`` first failed. ``STALL`` read 5 below the model in every round while the header waited, and equal to it after the final drain. The read check of each low word at its completion had passed, and the difference came from the testbench, whose counter check compared the 64-bit value read with the model's count after the high-word read, while a waiting header kept counting. The check now takes the model's count at each low-word read, and ``make test`` of the eight counter, register and reset tests (``fce_enable_gate``, ``fce_register_map``, ``fce_reset``, ``fce_profiles`` and the four ``fce_counters`` tests) passed with it. In the passing run a header was accepted in the cycle of the clear in 10 rounds, a result was held in 4 and a cache key write was refused in 4.

The two cover points that these tests check are counted by their checkers in ``cal_cover_count_pkg``, because a test cannot read the coverage data file.

Cover points
------------

The cover points are cover properties and covergroups in ``cal_fce_cover`` (``dv/sva/cal_fce_cover.sv``), bound to ``cal_fce`` and compiled into ``tb_fce`` by ``make coverage`` only. Their counts are read from the merged coverage data file, never from a test's own output. The cover properties of the bound checkers are also reported. A cover property is named by its module and label and counts as hit in any instance and any testbench. A covergroup bin is named by group, coverpoint or cross, and bin.

Verilator writes the copies of a cover property inside a generate loop as one point, so the points that come per value (exception code, profile with RSS field, profile with frame kind) are covergroup bins. The covergroups sample on every clock with an ``iff`` guard.

The tests meant to reach each point:

* result port stalled with a result waiting (SVA), header port stalled (SVA), APB wait states (SVA), APB error response (SVA);
* evictions, and a miss whose victim is pending (``set_conflict``);
* merges (``zipf_order``, ``set_conflict``);
* every parser exception code 1 to 5, on each profile (``malformed``), and every pair of codes that can meet (``cases``);
* a counter pair read across a low-word carry, and a counter write and a clear in a cycle with an event (``counters_*``);
* each profile with VxLAN, NVGRE, IPv6 and non-IP frames, with the configuration changing between headers (``profiles``);
* a refused RSS shadow write after a commit (``profiles``);
* a refused command with BUSY during the init sweep or an update (``reset``, ``rule_update_hitless``);
* a full rule store with churn (``capacity``);
* reset during traffic, during a held result port and during an update (``reset``);
* every fragment table code 6 to 10 (``frag_series``, ``frag_limits``);
* parked fragments released after their first fragment, and a later piece behind them (``frag_dense``, ``frag_order``), also once the result is known (``frag_behind``);
* a complete series kept while fragments remain parked (``frag_behind``);
* a first fragment's parser exception written back (``frag_exception``);
* a series timeout with its first fragment outstanding (``frag_miss_timeout``), also while the first fragment waits in another miss's chain (``frag_merge_timeout``), and a set kept full by reserved entries (``frag_stale_wb``);
* empty and short pieces, second first fragments and last fragments below a recorded range (``frag_series_short_*``, ``frag_rules``);
* an insert refused with ``TABLE_FULL`` (``store_full``);
* a fill that takes a forced slot (``fill_slot``);
* a result held from before an update point until the commit (``held_update``);
* an APB access that completes in the first cycle after each kind of reset (``reset``, ``reset_access``);
* inner fragments in VxLAN and NVGRE with the scope compared (``frag_tunnel``).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Event
   * - ``result_stalled``, ``header_stalled``
     - a port holds a transfer while the other side is not ready
   * - ``apb_wait_state``, ``apb_error``
     - an access phase without ``pready``, and one that completes with ``pslverr``
   * - ``apb_first_cycle_after_reset``
     - an access that completes in the first cycle after the synchronized reset ends
   * - ``exception_cg.code.value[c]``
     - a result with exception code ``c`` transferred, for every code 0 to 10
   * - ``profile_rss_cg.profile_<field>``
     - a header accepted on a port with each key profile and RSS field ``<field>`` set, one cross bin per profile, for the 5 fields
   * - ``frame_cg.profile_<kind>``
     - a parsed frame of kind ``vxlan``, ``nvgre``, ``ipv6`` or ``non_ip``, one cross bin per key profile
   * - ``eviction``, ``merge``
     - the event counters' eviction and merge pulses
   * - ``set_all_ways_pending``
     - a header reaches D with all four ways of its set pending (corner case 2 of the requirements)
   * - ``stale_fill_dropped_insert``
     - a fill of an entry allocated before an insert's update point, whose key matches the new rule, is dropped instead of installed (corner case 1)
   * - ``stale_fill_dropped_delete``
     - a pre-update fill that returns the index being deleted is dropped
   * - ``deleted_index_reused_in_scrub``
     - an insert of the index of a delete in flight is offered while the scrub runs (corner case 3)
   * - ``tracker_full``, ``merge_pool_full``
     - no free miss tracker entry, and no free merge pool slot
   * - ``forced_install_slot``, ``forced_fill_slot``
     - an install or a fill waited long enough to force a slot in the pipeline
   * - ``forced_fragment_slot``
     - a fragment table write-back, parked release or sweep waited ``FRAG_FORCE_AGE`` (6) cycles for the result RAM, which raises the hold request
   * - ``parked_series_timeout_in_tracker``
     - a series with live parked fragments times out while a first fragment tagged with the same series entry is in the miss tracker, counted from its append to the pool until its release takes the result port (corner case 4)
   * - ``fragment_timeout_at_port``
     - a parked fragment leaves with ``FRAG_TIMEOUT``
   * - ``command_busy_init``, ``command_busy_update``, ``command_table_full``
     - a rule command answered BUSY during the init sweep or an update, and TABLE_FULL
   * - ``result_held_across_update``
     - the result port is held from before an update point until that update commits
   * - ``rss_shadow_write_refused``
     - an RSS key or table write refused with ``pslverr``
   * - ``reset_in_traffic``, ``reset_with_result_held``, ``reset_in_update``
     - reset asserted with a header offered, with a result held, and during an update

The series point matches the tag by entry index and not by generation, so a tag left from an older series of the same entry would also count. ``dv/cover_unreachable.txt`` lists the points that cannot be hit, each with its reason, and the report prints them as UNREACHABLE.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the small control units. Each proof reads the RTL unchanged with ``read_slang`` and binds a harness from ``dv/formal/`` into the unit. The harness restricts the inputs to what the neighbouring units do, keeps a small reference where a property needs one, and states every property as an immediate assertion. A watched requester, entry, handle or drain cycle is an undriven net in the harness, which the proof script turns into an arbitrary constant. Reset is asserted in the first cycle only, except in the APB proof, where it may assert in any cycle.

The same properties are written as concurrent assertions in bound checkers, so every test of ``dv/tests.list`` also runs them (the checker for all requesters, entries and sets, where the proof watches one). Each checker is listed in the file list of ``tb_fce`` and of the unit testbench that holds its unit:

* ``cal_tracker_arbiter_sva``, ``cal_tracker_pool_sva`` and ``cal_miss_tracker_order_sva`` in ``tb_tracker``;
* ``cal_cache_state_ref_sva`` and ``cal_result_arb_count_sva`` in ``tb_cache`` and ``tb_tracker``;
* ``cal_frag_owner_sva`` in ``tb_frag``;
* ``cal_update_ctrl_progress_sva`` and ``cal_regs_apb_sva`` in ``tb_fce`` only, because neither unit has a testbench of its own.

.. list-table::
   :header-rows: 1
   :widths: 18 34 24 24

   * - Proof
     - Properties
     - Size and method
     - Checker
   * - ``tracker_arbiter``
     - one grant among the requests, index matches the grant, and a request held high is granted before more than WIDTH-1 other grants
     - WIDTH 4 and 8, PDR (unbounded)
     - ``cal_tracker_arbiter_sva``
   * - ``tracker_pool``
     - the offered slot is free, free count plus used slots plus a release in flight equals 64, stored links match the appends
     - full RTL with appends restricted to slots 0 to 7, PDR (unbounded)
     - ``cal_tracker_pool_sva``
   * - ``miss_tracker``
     - no slot lost or taken twice, each chain count equals the slots appended to the entry and not released, head and tail are the oldest and newest of them, a chain releases in append order, and the release FIFO keeps count and order
     - full RTL with the flow cache restricted to entries 0 to 3 and slots 0 to 7, BMC depth 8
     - ``cal_miss_tracker_order_sva``
   * - ``cache_state``
     - way state and pseudo-LRU of one set follow the update rules (flush, then install, then fill or drop, then scrub of valid ways), and no way takes the unused encoding
     - full size, sets 0, 257 and 511, k-induction depth 2
     - ``cal_cache_state_ref_sva``
   * - ``update_ctrl``
     - from any reachable state, once commands stop and the engine has drained, the controller is back in ``StateIdle`` within 64 cycles
     - full size, with and without the relocation search cut, PDR (unbounded)
     - ``cal_update_ctrl_progress_sva``
   * - ``result_arb``
     - a result that enters from the pipeline (flow cache or fragment table), the tracker or the parked fragment release is held exactly once and unchanged until the port transfers it, FIFO count and pointers agree, and a tagged result is written back exactly once, with its own tag and result, in the cycle it enters the port register and only while ``frag_arb_wb_ready`` is high
     - full size (4-entry FIFO), k-induction depth 3
     - ``cal_result_arb_count_sva``
   * - ``frag_table``
     - a write-back writes its result only into the allocation of its entry whose series took its tag, and no tag is issued for an entry while an earlier tag of that entry is out
     - 2 sets (8 entries) of the whole table, PDR (unbounded)
     - ``cal_frag_owner_sva``
   * - ``regs``
     - ``pready`` low in reset, every write other than ``RULE_CMD`` completes in its first access cycle (also right after reset) and every read in its second, ``pslverr`` only when completing, a command passed on once, completed only with its answer and with ``pslverr`` when it failed, carrying the staged fields
     - full size, k-induction depth 6
     - ``cal_regs_apb_sva``

Notes on the proofs:

* The tracker sizes are package constants, so the miss tracker and pool proofs keep the full RTL and limit the environment instead. Entries and slots are offered lowest first, so allocating only while entry 3 or lower is offered and appending only while slot 7 or lower is offered keeps the proof to those entries and slots. The pool harness takes the slot limit from ``CAL_FORMAL_POOL_SLOTS`` and uses all 64 slots without it (task ``full``).
* The watched set of ``cache_state`` is a parameter, because a symbolic set index keeps all 512 sets in the cone and the induction did not finish. Set 0 is in the even bank and sets 257 and 511 are in the odd bank. The pending way count is global and has no proof.
* The ``update_ctrl`` proof runs twice. In task ``cut`` the relocation search (``cal_update_reloc``) is cut and its outputs are free, except that it is assumed to finish its reads within eight cycles and to plan at most two moves. Task ``full`` keeps the relocation search.
* The ``result_arb`` harness models the pipeline entry from the ports, with the action RAM word in place of the action when ``cache_arb_use_act_ram_s10`` is set and the fragment table result in place of the cache result. It assumes that the flow cache and the fragment table never both have an S10 result, that both stop in the cycle after ``arb_cache_full``, that a released miss or parked fragment holds until taken, and that two sources never offer the same handle in one cycle.
* The bound checker ``cal_result_arb_count_sva`` counts all four sources: the flow cache and fragment table results in the S10 slot, released misses and released parked fragments. What the harness assumes of its neighbours is asserted by the checker (one S10 source, nothing in the cycle after ``arb_cache_full``, never a released miss and a parked fragment taken together). It has no write-back check, which the proof alone covers.
* The ``frag_table`` proof reads the whole fragment table at 2 sets (parameter ``Sets``, 8 entries) with the register files in their synthesis view, a flop array whose read returns the old word when it meets a write. The harness counts the allocations of every entry in 32 bits and records the count of the tag's entry with every tag issued at D (a pop with ``frag_cache_tag_valid_d``, including an allocation in that cycle). It follows the write-back queue, and a write-back that writes its result must find its own entry with the recorded count, no allocation of that entry since the tag was issued and none in the cycle of the write. The second check is a sticky bit, so a count that wrapped would be caught too. A tag is out from its D cycle until ``arb_frag_wb_valid`` carries it back, and no tag may be issued for an entry while an earlier tag of that entry is out.
* The ``frag_table`` environment keeps four rules and leaves every other input free in every cycle (parser results, set hash, pops, holds, configuration and the release port). A fragment at S7 is marked first exactly when its offset is zero, as the parser marks it. A write-back comes only while ``frag_arb_wb_ready`` is high, which ``result_arb`` proves of the arbiter. It carries a tag that is out, or one that D issues in the same cycle, so a tag comes back at most once, after any delay. A flush (``hash_cache_flush``) comes only while no header is at S7 or in the table, the write-back queue and the park pool are empty and no tag is out, because a cache hash key write is refused unless the engine is empty. ``cal_frag_owner_sva`` asserts the tag and flush rules in every test.
* ``make formal`` runs ``frag_table.sby`` task ``bounded``, a BMC run to depth 9 with bitwuzla on this harness (steps 0 to 8, about two and a half minutes). Nine cycles are enough for a first fragment to take a tag, its series to time out and be freed, another fragment to need a way of the set and the write-back to return, and a copy in which reserved ways count as free fails at step 4.
* The unbounded task ``sets2`` (PDR) is not decided and is not part of the target. Run alone, it was stopped by the 600 s limit in frame 6, while BMC found no violation in steps 0 to 10 in the same time. A first run, whose harness still let a fragment at a nonzero offset be marked first, failed at step 4 with two first fragments of one series taking tags, which the parser never produces. An unbounded proof may need the key and state RAMs cut or fewer park slots.
* ``regs`` is proved against its ports as they are on the main branch. Its harness keeps the APB protocol through reset, because the slave takes the access phase from a flop loaded in every cycle, also in reset.
* ``cal_regs_apb_sva`` lets every access other than a rule command take wait states, so that it holds with a registered read path too. It asserts instead that no such access waits 16 cycles, which is a progress bound and not a wait state count.
* The placement of rules that the update controller writes has no proof. The bound checker ``cal_update_store_sva`` checks in ``tb_search`` and ``tb_fce`` that every valid slot written goes to its own hashed row and carries the kept bits of its other row, and that the rows the relocation search reads carry them too.
* The round-robin picks inside ``cal_search_probe`` are functions of that module and have no proof.

Proof results
~~~~~~~~~~~~~

These results come from ``make formal FORMAL_JOBS=2`` (259 seconds in all, two proofs at a time), except the ``frag_table`` proof, which was added later (its ``bounded`` task by ``make formal FORMAL_PROOFS=frag_table:bounded``, its ``sets2`` task alone with ``sby -f dv/formal/frag_table.sby sets2``), and the full-size pool proof, which is not part of the target and was run alone from the same proof file. The host was shared with a CI run and a layout, so the times are wall-clock times under that load. A proof that does not report PASS within ``FORMAL_TIMEOUT`` (600 seconds) fails. A failing proof prints the last 20 lines of its log (``FORMAL_LOG_LINES``) under its FAIL line, so the CI log shows why it failed.

Each proof must reach its verdict within ``FORMAL_TIMEOUT`` (1,200 s). The limit was 600 s until the update controller gained its wait for the registered group mask. Its ``cut`` task then passed in 259 s in ``make formal FORMAL_PROOFS="update_ctrl:cut update_ctrl:full"`` on a loaded host, but twice ran past 600 s without a verdict in ``.ci/run`` beside ``make test``, where the ``full`` task passed in 366 s.

Every proof runs in a work directory of its own, ``build/formal/<file>-<task>``. The tasks of one proof file once shared a prefix, and ``make formal`` runs them at the same time. SymbiYosys then gives them one status database, ``<prefix>/status.sqlite``, and ``sby -f`` resets that database as each task starts. In about one run in twenty-five (2 of 50 runs of ``tracker_arbiter`` tasks ``width4`` and ``width8`` with one prefix, started within half a second of each other) a task ended with ``sqlite3.OperationalError: no such table: task_property_status`` instead of a verdict. This is the likely cause of a CI run in which ``formal-tracker_arbiter-width8`` failed and whose log was not kept. With a directory per task, 40 such runs gave no failure.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Proof
     - Method
     - Result
     - Time
   * - ``tracker_arbiter`` width 4
     - PDR, unbounded
     - PASS
     - 0 s
   * - ``tracker_arbiter`` width 8
     - PDR, unbounded
     - PASS
     - 1 s
   * - ``tracker_pool``, slots 0 to 7
     - PDR, unbounded
     - PASS
     - 60 s
   * - ``tracker_pool``, full 64 slots
     - PDR, unbounded
     - FAIL, timed out
     - 600 s
   * - ``miss_tracker``
     - BMC with bitwuzla, depth 8
     - PASS
     - 25 s
   * - ``cache_state`` set 0
     - k-induction with bitwuzla, depth 2
     - PASS
     - 33 s
   * - ``cache_state`` set 257
     - k-induction with bitwuzla, depth 2
     - PASS
     - 34 s
   * - ``cache_state`` set 511
     - k-induction with bitwuzla, depth 2
     - PASS
     - 35 s
   * - ``update_ctrl``, relocation search cut
     - PDR, unbounded
     - PASS
     - 129 s
   * - ``update_ctrl``, full model
     - PDR, unbounded
     - PASS
     - 163 s
   * - ``result_arb``
     - k-induction with bitwuzla, depth 3
     - PASS
     - 5 s
   * - ``regs``
     - k-induction with yices, depth 6
     - PASS
     - 3 s
   * - ``frag_table``, 2 sets, task ``bounded``
     - BMC with bitwuzla, depth 9
     - PASS
     - 142 s, rerun alone with ``make formal-frag_table-bounded`` after the count was widened to 32 bits
   * - ``frag_table``, 2 sets, task ``sets2`` (outside the target)
     - PDR, unbounded
     - FAIL, timed out at frame 6
     - 600 s

The arbiter at its full width of 32 also passed with PDR, in 404 seconds, which is too slow for the target.

Proofs that did not finish within the limit were tried with other engines and sizes, each run alone:

* At the full 64 slots the pool proof (task ``full``) ran out of time with PDR, as listed above. With k-induction on bitwuzla its base case passed at depth 2, but the induction step was still open after three minutes and the run was stopped. Restricted to slots 0 to 15, PDR also ran out of time, so the target proves slots 0 to 7.
* With bitwuzla the miss tracker proof reaches depth 8 in well under a minute, where abc's BMC had needed 498 seconds. A run to depth 16 with bitwuzla had finished depth 10 after about 450 seconds and ran out of time in step 11, so the target stops at depth 8, which is enough for an entry to be allocated, merged into, answered and released.
* Bitwuzla proves every watched set of ``cache_state`` in about half a minute, where yices had taken 277 and 374 seconds for sets 0 and 257 and run out of time on set 511.
* A BMC run of the cut ``update_ctrl`` task with bitwuzla reached only step 22 in 100 seconds. A violation of the 64-cycle bound needs at least 65 steps, so we use PDR alone for this proof.

We checked that the proofs can fail. With the arbiter reduced to a fixed lowest-first pick, the arbiter proof reports the starved request. On copies of the result arbiter, the proof reports a lost parked fragment when ``arb_frag_release_ready`` ignores a waiting released miss, a missing write-back when a tagged result leaves the FIFO without one, and a write-back while ``frag_arb_wb_ready`` is low when the FIFO head no longer waits for it, each at step 2. With the idle bound lowered to 3 cycles, the cut ``update_ctrl`` task fails at step 5, which shows that its environment lets the controller stay busy after the drain starts. On a copy of ``cal_frag_decide`` in which a reserved way counts as free, the ``bounded`` task of ``frag_table`` reports at step 4 a write-back written in the cycle in which its entry is given to a new series (run before the offset rule was added to the harness).

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults that are planted in the RTL on purpose, to find out whether the tests notice them. They are deliberate test bugs and never a variant of the design. Each row gives the unit, the file and line, the operator, the old and the new text, and the test that must catch the fault. A row leaves the table only when its mutant does not build or its line is gone, and a later draw only adds rows. A row finds its line by the old text, so edits elsewhere in the file do not lose it.

``dv/mutants/draw.py`` draws the lines with ``shuf``. Its random source is a byte stream made from a fixed seed and the name of the draw, so the same tree always gives the same rows. A candidate is a statement line of a unit that at least one operator changes. Declarations, block headers, port connections and the reset test itself are left out. The operators are the GNU ``sed -E`` scripts of ``dv/mutants/operators.txt``, and the operator of a row is the first one, in a shuffled order seeded by the line's place, that changes its line. A line is control when it is a condition or a case label, when it compares a state, or when the signal it assigns ends in a control word (valid, ready, hold, busy and the like), and ``stuck_enable`` applies to control lines only.

* The first draw split 30 rows over the units by their number of candidate lines, at least two a unit, with half of each unit's rows on control lines.
* A later draw refills the table to 15 control and 15 data rows, with one ``shuf`` a class over the lines of every unit. It never takes a line that a row or a removed row holds.

M01 to M30 came from the first draw. M23 and M27 left with their lines, and M31 and M32 refilled the table. Both draws ran with the earlier form of ``draw.py``, which wrote the same operators in Python and had the refill added for the second draw, so ``draw.py`` as it is now would pick other lines from the same tree. Each row keeps its own old and new text, so the runner needs neither form.

``dv/mutants/run.py`` copies ``rtl/`` into a work folder (``build/mutants/<id>/``), plants the fault in the copy, builds the row's testbench there with the ``make`` rule of ``make test`` and runs its test with the pass rule of ``make test`` (``dv/scripts/run_tests.py``). ``rtl/`` itself is never edited. The unmutated copy is built and run first, and a row whose test fails there is not run. A mutant is killed when its test fails, which includes a failed assertion and the testbench's own cycle watchdog. A build error and the wall-clock limit (five times the test's own time, at least 60 s) are no kill. Each row is saved to the table as it ends.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Action
   * - ``make mutants``
     - runs the rows of ``MUTANT_UNITS`` (every unit by default) or of ``MUTANT_IDS`` and writes the results into the table
   * - ``make mutants-check``
     - runs the rows of ``MUTANT_UNITS`` and prints one PASS, FAIL or KNOWN line a row, leaving the table as it is
   * - ``make mutants-prove``
     - runs only the eqy proof of each row whose note says it is equivalent

``MUTANT_JOBS`` rows run at once, each build with ``MUTANT_BUILD_JOBS`` compile jobs, and ``MUTANT_WORK`` names the work folder, so that runs of different units can go side by side.

The current form of ``run.py`` has run ``make mutants-check MUTANT_UNITS=parser``, ``make mutants MUTANT_IDS=M31`` and the hash and register rows. ``make mutants-prove`` has not been run with it.

A survivor gets a new test or an equivalence proof by eqy. ``run.py`` writes the eqy script into the copy: ``read_slang`` of the unmutated and the mutated module, and strategy ``sat`` at depth 5. At most two survivors may be waived, each with a reason in its note, and none is.

Build cost
~~~~~~~~~~

Every copy is verilated on its own, because Verilator has no incremental build. The generated C++ goes through ccache (``OBJCACHE=ccache``), so a file that Verilator writes the same in two copies is compiled once, and only the files that hold the mutated module are compiled again. ``.ci/run`` installs ccache and points ``make test`` and the mutants at one cache in ``build/ccache``. ``run.py --no-cache`` turns it off.

By default Verilator joins its generated files into as many compile units as there are build jobs. A one-line change then recompiles a whole unit, and a copy built with another job count than ``make test`` shares no unit with it. ``SIM_FLAGS`` in the Makefile therefore passes ``--output-groups 0`` to every testbench, which keeps each generated file its own compile unit. The parser and rule search testbenches joined their files until the flag moved there from the file lists of the other four.

The unmutated copy is taken from the tree's own build in ``build/sim/`` (``run.py --reuse-tree``, set by both make targets) when that build is newer than the ``Makefile`` and every source under ``rtl/`` and ``dv/``. In CI, ``make test`` has just built ``tb_fce`` that way, so the run verilates it only for the mutants. Any other testbench is built anew in ``build/mutants/base/``.

We measured on the shared host with about twenty other jobs running, so the times are long and only their ratios carry over.

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Build
     - Wall time
     - Run
   * - ``tb_cache``, unmutated copy, empty cache
     - 986 s
     - ``make mutants``
   * - ``tb_tracker``, unmutated copy, empty cache
     - 1,229 s
     - ``make mutants``
   * - ``tb_tracker``, unmutated copy, from the cache
     - 62 s
     - ``make mutants MUTANT_IDS=M12``
   * - ``tb_frag``, unmutated copy, empty cache
     - 3,432 s
     - ``make mutants``
   * - ``tb_frag``, unmutated copy, from the cache
     - 28 s
     - ``make mutants-check``
   * - ``tb_cache``, one mutant (M07 to M11), cache filled
     - 357 to 658 s
     - ``make mutants``
   * - ``tb_tracker``, one mutant (M12 to M14), cache filled
     - 400 to 641 s
     - ``make mutants``
   * - ``tb_frag``, one mutant (M24 to M26), cache filled
     - 62 to 106 s
     - ``make mutants``
   * - ``tb_parser``, unmutated copy, from the cache
     - 14 s
     - ``make mutants-check MUTANT_UNITS=parser``
   * - ``tb_parser``, one mutant (M01 to M04, M32)
     - 18 to 143 s
     - ``make mutants-check MUTANT_UNITS=parser``
   * - ``tb_fce`` before its build was split, unmutated copy, from the shared cache
     - 1,217 s
     - ``make mutants MUTANT_UNITS="hash registers"``
   * - ``tb_fce`` before its build was split, one mutant (M05, M06, M28 to M30), two at a time
     - 602 to 641 s
     - ``make mutants MUTANT_UNITS="hash registers"``
   * - ``tb_fce`` before its build was split, verilation alone (CPU time)
     - about 9 min
     - ``make mutants``
   * - eqy proof of M25
     - 248 to 946 s
     - ``make mutants-prove``, ``make mutants``

A mutant of ``tb_cache`` or ``tb_tracker`` then cost about half of a full build, because those testbenches joined their generated files (see CI run for their builds since), while a ``tb_frag`` mutant built in one or two minutes. The cost depends on how many generated files the mutated module reaches.

These figures were taken before the build changes described under Build time above. A ``tb_fce`` copy then spent 572 s of CPU in verilation, and the file of its combinational evaluation (one function of 18,000 lines) took about 14 minutes at ``-Os``. The times of both testbenches since then, and of one mutant copy of each, are given there.

Results
~~~~~~~

The table has 30 rows, and every row's line is still in its file. The register rows found theirs by text after ``cal_regs`` gained its registered read data (M28 now at line 298, M29 at 197, M30 at 178). The miss tracker and fragment table rows were run with ``make mutants`` on RTL of those units that is still current. The parser rows, M32 among them, passed ``make mutants-check MUTANT_UNITS=parser`` on the current RTL. The flow cache rows M07 to M11 were run just before the install buffer and skid compare changes in ``cal_flow_cache`` and ``cal_cache_view``, and the rule search and update controller rows before the changes to ``cal_search_probe``, ``cal_update_ctrl`` and ``cal_update_reloc``, so these thirteen rows (M07 to M11 and M15 to M22) are recorded from older RTL. ``.ci/run`` runs them again on every landing. The line of M15 moved with the probe compare from ``cal_search_probe`` to ``cal_search_match``, with its text unchanged, and the table names the new file.

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 14 10 42

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Not run
     - Test
   * - parser
     - 5
     - 5
     - 0
     - 0
     - ``parser_unit_seed2``
   * - hash
     - 2
     - 2
     - 0
     - 0
     - ``fce_profiles``
   * - flow cache
     - 6
     - 6
     - 0
     - 0
     - ``cache_random_seed1``, ``cache_scrub_seed11``
   * - miss tracker
     - 3
     - 3
     - 0
     - 0
     - ``tracker_last_entry``, ``tracker_random_seed1``
   * - rule search
     - 4
     - 4
     - 0
     - 0
     - ``search_random_seed1``
   * - update controller
     - 4
     - 4
     - 0
     - 0
     - ``search_random_seed1``
   * - fragment table
     - 3
     - 2
     - 1
     - 0
     - ``frag_random_seed1``
   * - registers
     - 3
     - 3
     - 0
     - 0
     - ``fce_reset``

The hash and register rows were run with ``make mutants MUTANT_UNITS="hash registers" MUTANT_JOBS=2 MUTANT_BUILD_JOBS=2`` on a host with a load of about 8 on its 8 cores. The unmutated ``tb_fce`` was built in 1,217 s from the shared compiler cache, and ``fce_profiles`` and ``fce_reset`` passed on it in 14.5 s and 15.3 s. The run used the testbench from before its build was split into one class a test file, so these rows have not been run on the current ``tb_fce``.

- M05 (``cal_hash``, the RSS output stage loads only while the pipeline holds) is killed in 13 s by ``hash_users_bounded`` in ``cal_hash_sva``.
- M06 (``cal_hash``, a 4-tuple RSS input hashed with zero ports and a 2-tuple input with its ports) is killed in 13 s by the RSS queue check against the model.
- M28 (``cal_regs``, every write loads the rule index and group) is killed at once by ``apb_staging_agree`` in ``cal_regs_apb_sva``.
- M29 (the counter block dropped from the local decode) is killed in 5 s by ``regs_counter_read_accepted`` in ``cal_regs_sva``.
- M30 (the prescale select inverted) is killed in 1 s by a register read check of the test.

Each copy took 602 to 641 s to build, of which about ten minutes of CPU was the verilation, and the run took 3,113 s in all.

Every row of the table is now killed, except M25, which eqy proves equivalent.

Survivors
~~~~~~~~~

- M12 (miss tracker, ``free_enable`` stuck at 1) survived the earlier tests, because every result stays right. With the enable stuck, an offered free entry is withdrawn in the next cycle whenever no alloc takes it, so with one entry left a miss at D can wait a cycle for nothing. ``tb_tracker`` now checks that an offer stays, with the same entry, until an alloc takes it, and that an entry free for more than three cycles is on offer. The new test ``tracker_last_entry`` holds 31 of the 32 entries with slow searches and sends the next miss after a longer idle gap each round.
- M31 (scrub, ``active_q`` set instead of cleared when the last row is read) survived ``cache_random_seed1``, which starts no scrub. The row now names ``cache_scrub_seed11``, as M08 and M10 do, and the testbench's cycle watchdog kills the mutant (no result for 20,000 cycles with two headers outstanding).
- M25 (fragment ranges, the slot of a new range taken from ``count[3:0]`` instead of ``count[2:0]``) is proved equivalent by eqy. The write sits under ``count < 8``, so bit 3 of the count is zero and both slices give the same slot.

CI share
~~~~~~~~

``.ci/run`` runs ``make mutants-check`` on every unit, all 30 rows. Each of them must be killed, or proved equivalent by eqy. A survivor whose note names the missing stimulus is reported KNOWN. The proof of M25 runs in every CI run and fails its row when it takes longer than 20 minutes, which it came within four minutes of on the busy host. The hash and register rows joined once they had passed the run above.

The hash and register rows (M05, M06, M28 to M30) joined CI once ``make mutants MUTANT_UNITS="hash registers"`` had killed all five. That run still verilated ``tb_fce`` at 572 s of CPU a copy. A copy of M05 now builds in 35 s of verilation and 17 s of compile (Build time above), and with the compiler cache of ``make test``, ``make mutants-check MUTANT_UNITS="hash registers" MUTANT_JOBS=1 MUTANT_BUILD_JOBS=2`` passed all five rows in 5 minutes 38 seconds (360 s of CPU) on the shared host, with each copy built in 43 to 55 s. Rows of the largest testbench start first.

The estimate below was made from the build times before the split of ``tb_fce`` and is kept as a record. The CI time measured on the release tree is given in the README.

We have not run ``make mutants-check`` of all units in one pass. Its time in CI is estimated from the measured parts below, as the sum of the rows' build and test times spread over ``MUTANT_JOBS=4``. The unmutated copies come from the compiler cache or from the ``make test`` build, in 14 to 62 s each where measured.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Rows
     - Build and test time
     - Measured by
   * - hash and registers (5)
     - 602 to 641 s each
     - ``make mutants MUTANT_UNITS="hash registers"``
   * - parser (5)
     - 267 s for the five, two at a time
     - ``make mutants-check MUTANT_UNITS=parser``
   * - flow cache (6)
     - 220 to 658 s each, 2,860 s in all
     - ``make mutants``, M31 from its first build
   * - miss tracker (3)
     - 400 to 548 s each
     - ``make mutants``
   * - fragment table (3)
     - 62 to 108 s each, and 248 to 946 s for the eqy proof of M25
     - ``make mutants``, ``make mutants-prove``
   * - rule search and update controller (8)
     - not recorded
     - none, taken as 500 s each for the estimate

The hash and register rows add about 3,160 s of work, so 13 to 22 minutes at four rows at once, depending on how the fifth of them overlaps the unit rows. With every unit the total comes to about 12,800 s of work, or about 53 minutes of ``make mutants-check`` at four rows at once. The eight rule search and update controller rows are a guess in this sum, and the other figures were taken on a host loaded with other builds, so CI on an idle host should be faster. In CI the rows of ``tb_fce`` start first, so the five take the first four workers and the fifth runs beside the unit rows.

Coverage
--------

``make coverage`` builds every testbench of ``dv/tests.list`` once with ``--coverage-line --coverage-user --coverage-toggle`` in ``build/coverage/``, runs its tests with the same pass rule as ``make test``, merges the data files with ``verilator_coverage --write`` into ``build/coverage/merged.dat`` and reports from it. ``COVERAGE_FLAGS=--no-toggle`` leaves toggle coverage out and ``TESTS`` selects tests as for ``make test``. The files under ``dv/`` are marked ``coverage_off`` in a Verilator configuration file, so only the RTL gets line, branch and toggle points, while the cover properties and covergroups of the bound checkers are still counted. The run stays within ``COVERAGE_JOBS`` (3) cores:

* ``tb_fce`` is built first, on all but one core, while the unit testbenches build and run one at a time on the remaining core;
* each testbench's tests start as soon as it is built, longest first once a run has recorded their times;
* the instrumented testbenches are compiled at ``-O1``, except ``tb_frag`` at ``-O0``, and the rules of ``dv/sim_opt.mk`` still apply, so the test classes of ``tb_fce`` are compiled at ``-O0``.

``tb_frag`` is the exception because its test process was one large C++ file, which had not finished compiling after 40 minutes at ``-O1`` on the loaded host, while its tests are short. The process has been small since its per-cycle task became a class method (see Build time), and ``tb_frag`` has not been built instrumented at ``-O1`` since. The parser and rule search benches must stay optimized, as their tests run one to two orders of magnitude longer at ``-O0`` (``parser_unit_seed2`` ran for more than 13 minutes against 3.7 seconds in ``make test``).

The data of a test that passes, or that fails and is listed in ``dv/known_failures.txt``, is merged. The report begins with one line per test that names its data file and says whether it was merged. A test that fails otherwise, passes without writing a data file, or was selected and not run fails the run, and its data is left out. A known failure that ends in ``$stop`` writes no data file, and the report says so. ``--report-only`` merges the data of the tests recorded so far and reports it, and ``--work`` selects another build folder. ``--resume`` keeps the results already recorded in the build folder, runs only the selected tests that have not passed, and reuses a built testbench whose recorded Verilator command has the same coverage flags and which is newer than every source under ``rtl/`` and ``dv/``. ``--merge <folder>`` adds the tests of an earlier run that the current run did not repeat, so new tests can be measured without running the whole regression again. The merged report then requires every test of ``dv/tests.list``.

The report fails when the merged data file is incomplete. Every line must parse as a coverage point, and when the top level was run, each of the nine units of ``cal_fce`` must have line, branch and toggle points and the cover module must have cover property and covergroup points. With ``--toggle`` (the default) every merged test must come from a build whose recorded Verilator command has ``--coverage-toggle``.

A unit is a group of RTL files (``cal_parser*``, ``cal_hash*``, ``cal_flow_cache`` and ``cal_cache_*``, ``cal_miss_tracker`` and ``cal_tracker_*``, ``cal_rule_search`` and ``cal_search_*``, ``cal_update_*``, ``cal_frag_*``, ``cal_regs``, ``cal_result_arb``, ``cal_fce``, the RAM and reset wrappers, and ``cal_pkg``). The instances of one module are merged. A line counts as covered when a line point that spans it was hit, and a branch is every ``if``, ``else``, ``case`` and conditional operator arm. A unit passes at 90% of both. A toggle bit counts as covered when it has both risen and fallen. Toggle coverage has no target. Verilator leaves out of toggle coverage every signal or array of more than 256 bits (its ``--coverage-max-width`` default), which includes the header, key and parser result buses and the RAM arrays.

The report lists the five largest uncovered blocks of each unit. ``verilator_coverage --annotate --annotate-points --annotate-min 1`` copies every source that has an unhit point into ``build/coverage/annotated/``, with each point under its line and its count, and marks the unhit lines with ``%``. The exclusions of ``dv/cover_unreachable.txt`` apply to the report and not to these copies. An exclusion is a ``file:lines`` entry in ``dv/cover_unreachable.txt`` with its reason, and the report prints it as EXCLUDED. Each cover point is printed on its own line with its count from the merged file, as HIT, MISS or UNREACHABLE.

We first checked this form of the report on the four RAM wrapper tests alone (``make coverage TESTS='^ram_wrappers' COVERAGE_JOBS=2``), which gave the same figures as the earlier form of the report on the same data files. The whole regression has since been run with it once (Coverage results below).

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from one full run of ``make coverage COVERAGE_JOBS=2 SIM_BUILD_JOBS=2`` on the RTL of this tree, with toggle coverage on. It built all eleven testbenches of ``dv/tests.list`` instrumented, ran the 112 tests that it then listed and merged their 112 data files into ``build/coverage/merged.dat``. Every test passed. The run took 1 hour 16 minutes (4,574 s of wall time and 8,696 s of CPU) on a host with a load average of about 10 on 8 cores, which two layout runs and other builds shared.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Testbench
     - Build
     - Longest test
   * - ``tb_fce``
     - 1,608 s
     - ``fce_capacity_seed2``, 929 s
   * - ``tb_parser``
     - 641 s
     - ``parser_unit_seed2``, 73 s
   * - ``tb_frag`` (``-O0``)
     - 422 s
     - ``frag_random_seed1``, 39 s
   * - ``tb_tracker``
     - 361 s
     - ``tracker_random_seed1``, 11 s
   * - ``tb_cache``
     - 259 s
     - ``cache_random_seed1``, 19 s
   * - ``tb_search``
     - 105 s
     - ``search_capacity_seed1``, 83 s
   * - parser model, traffic and three RAM testbenches
     - 5 to 59 s each
     - ``parser_model``, 3 s

Under coverage the three ``fce_capacity`` tests took 895 to 929 s each, ``fce_rule_update_hitless`` 304 s and ``fce_zipf_capacity`` 239 s (about 55 s in ``make test``), so the top level sets the length of the run.

Every unit meets the target of 90% of lines and branches. The run still ends with a failure, because three cover properties were not hit (Cover point counts below).

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - Lines
     - Branches
     - Toggle bits
   * - parser
     - 100% (233 of 233)
     - 100% (121 of 121)
     - 87.0% (19,497 of 22,418)
   * - hash
     - 100% (59 of 59)
     - 100% (49 of 49)
     - 98.7% (367 of 372)
   * - flow cache
     - 100% (206 of 206)
     - 99.2% (238 of 240)
     - 96.6% (9,308 of 9,640)
   * - miss tracker
     - 100% (93 of 93)
     - 100% (89 of 89)
     - 99.8% (3,361 of 3,367)
   * - rule search
     - 100% (223 of 223)
     - 100% (135 of 135)
     - 99.9% (4,744 of 4,747)
   * - update controller
     - 96.8% (209 of 216)
     - 96.4% (187 of 194)
     - 99.8% (1,079 of 1,081)
   * - fragment table
     - 100% (201 of 201)
     - 98.8% (257 of 260)
     - 97.7% (4,960 of 5,076)
   * - registers
     - 100% (95 of 95)
     - 100% (81 of 81)
     - 98.6% (692 of 702)
   * - result arbiter
     - 100% (33 of 33)
     - 100% (32 of 32)
     - 100% (644 of 644)
   * - top level
     - 100% (14 of 14)
     - no branches
     - 99.1% (1,185 of 1,196)
   * - RAM and reset wrappers
     - 100% (33 of 33)
     - 100% (22 of 22)
     - 82.9% (5,381 of 6,492)

The three constant functions excluded in ``dv/cover_unreachable.txt`` run only at elaboration: ``pick_macro`` in ``cal_sram_sp`` and ``cal_regfile``, and ``hash_taps`` in ``cal_search_hash``. No other exclusion was added. Verilator leaves every signal wider than 256 bits out of toggle coverage, so the toggle figures say nothing about the header, key and parser result buses.

These lines and branches were not hit:

* ``cal_update_reloc`` lines 58 to 64, the seven arms of the ``case`` in the function ``read_schedule``, are all of the update controller's missed lines and branches. The arms do run. The function's entry counts 49, and the 51 plans with two moves (``update_two_moves``) use the level 3 nodes 6 to 13, whose free slots are recorded only from the reads of steps 3 to 6. Verilator does not count the arms of a ``case`` inside a function called from an ``always_comb``. We checked this on a small module outside the tree, built with the flags of ``make coverage``: each arm was taken 13 times, every arm counted 0 and the function counted 1, also with Verilator's table optimization off (``-fno-table``). The lines are not excluded, because they run, so the unit's figures count them as missed.
* ``cal_cache_maint`` line 212 and ``cal_cache_scrub`` line 133 in the flow cache, and ``cal_frag_table`` lines 214, 356 and 361, are the ``else`` arms at which the wait counters ``fill_wait_q``, ``wait_q``, ``sweep_wait_q``, ``wb_wait_q`` and ``release_wait_q`` saturate. A wait that reaches its force age (64 cycles in the flow cache, ``FRAG_FORCE_AGE`` of 6 in the fragment table) raises a forced slot, which serves it long before the counter reaches all ones (127 and 15). We have not proved this, so the arms are not excluded.

The update controller's relocation paths, which the previous release's partial run missed, are now hit from both ``tb_search`` and ``tb_fce``. In the merged data 34,071 plans placed the rule directly, 336 after one move and 51 after two. At the top level, ``fce_relocate`` placed 5 inserts after one move and 5 after two, and the three ``fce_capacity`` tests 81 after one move, from their own data files. The re-own at D in ``cal_flow_cache`` (lines 456 and 457) is hit from the top level.

Cover point counts
~~~~~~~~~~~~~~~~~~

The merged data holds 110 cover points: 46 cover properties and 64 covergroup bins. 107 are hit and no point is listed as unreachable. These three were not hit:

* ``cal_fce_frag_sva.frag_wb_blocked_c``, a result at the port while the fragment table refuses write-backs. ``frag_arb_wb_ready`` falls only when more than ``FRAG_WB_READY_COUNT`` (2) write-backs are queued, which needs the queue's pops to be blocked for several cycles while first-fragment results keep transferring. No test of ``tb_fce`` had a result offered while the ready was low. The arbiter's own point for a blocked write-back (``arb_wb_blocked_c``, 1,605) was hit only in ``tb_tracker``, whose fragment table stand-in drops the ready. The top-level test ``frag_wb_blocked`` was added after the run for this point. Its write-backs come from a released miss chain of first fragments while coded first fragments write the result RAM at D. In ``make test TESTS='^fce_frag_wb_blocked$'`` the point held in 24 cycles in 23 of the 40 rounds, counted by its checker, and every result matched the model. The full coverage run has not been repeated with it.
* ``cal_frag_table_sva.frag_wb_forced_cover``, a write-back that waited ``FRAG_FORCE_AGE`` cycles and was granted within 8 more. The write-back wait counter rose in three cycles of the whole run, all in ``tb_frag``, and never reached the force age. The unit test ``frag_wb_forced`` was added after the run for this point. It withholds the write-back of one series until a run of 16 coded first fragments of other series reaches D, each of which writes the result RAM, and fails unless the write-back waits at least ``FRAG_FORCE_AGE`` cycles and the hold request stalls the pipeline. It passes in ``make test TESTS='^frag_wb_forced$'``, where the longest wait was 9 cycles, and the model checks every result as in the other unit tests. ``make coverage COVERAGE_JOBS=2 TESTS='^frag_wb_forced$' COVERAGE_FLAGS='--work build/coverage_frag --merge build/coverage'`` then rebuilt ``tb_frag`` alone, ran this test and merged it with the 112 data files of the full run. ``frag_wb_forced_cover`` counts 1 in that merged report, every unit figure above is unchanged, and 108 of the 110 points are hit. The run still fails on the other two points.
* ``cal_frag_table_sva.frag_wb_known_cover``, a write-back written into an entry whose result is already known. The specification leaves no stimulus that reaches it, so only a fault in the table can hit it. A write-back is written only into the allocation that issued its tag (``frag_wb_owner_current``), because the entry stays reserved until the write-back is taken and a write-back to a freed series is dropped. A tag goes only to a first fragment without a parser code that the table accepts, and the result of an allocation becomes known only through that write-back or through the D write of a coded first fragment that the table accepts. A series accepts one first fragment, so an allocation has at most one of these two events, and its known bit is still clear when its one write-back is written. The fault of design review T2, an empty first fragment taken beside the real one, is the kind of fault that the point watches for. It stayed at zero in that run. The tests aimed at it, two of them added after the run, put every pair of clean, coded and empty first fragments of one series 0 to 3 cycles apart at D, at the top level (``fce_frag_second_first`` and ``fce_frag_second_first_late``) and in ``tb_frag`` (``frag_second_first``, ``frag_second_first_late`` and ``frag_empty_first``), and each fails if the checker counts a write into a known result. The two tests added after the run passed in ``make test`` and the other three in ``.ci/run``, both on the tree before the fragment configuration register. The argument rests on the specification and is not a proof of the RTL, so the point is not listed in ``dv/cover_unreachable.txt`` and the run fails on it.

``frag_wb_drop_cover`` and ``frag_reserved_dead_cover`` in ``cal_frag_table_sva`` are the same property (``wb_pop && !wb_write``), so they always count the same (21).

Every cover point and covergroup bin of the merged data is listed below with its count, as the report prints it.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Cover point or bin
     - Count
   * - ``cal_fce_cover.apb_error``
     - 1,374
   * - ``cal_fce_cover.apb_first_cycle_after_reset``
     - 8
   * - ``cal_fce_cover.apb_wait_state``
     - 2,689,287
   * - ``cal_fce_cover.command_busy_init``
     - 5
   * - ``cal_fce_cover.command_busy_update``
     - 703
   * - ``cal_fce_cover.command_table_full``
     - 3
   * - ``cal_fce_cover.deleted_index_reused_in_scrub``
     - 593
   * - ``cal_fce_cover.eviction``
     - 57,874
   * - ``cal_fce_cover.forced_fill_slot``
     - 8
   * - ``cal_fce_cover.forced_fragment_slot``
     - 131
   * - ``cal_fce_cover.forced_install_slot``
     - 13,791
   * - ``cal_fce_cover.fragment_timeout_at_port``
     - 720
   * - ``cal_fce_cover.header_stalled``
     - 228,496
   * - ``cal_fce_cover.merge``
     - 523,048
   * - ``cal_fce_cover.merge_pool_full``
     - 90,113
   * - ``cal_fce_cover.parked_series_timeout_in_tracker``
     - 9
   * - ``cal_fce_cover.reset_in_traffic``
     - 21
   * - ``cal_fce_cover.reset_in_update``
     - 15
   * - ``cal_fce_cover.reset_with_result_held``
     - 18
   * - ``cal_fce_cover.result_held_across_update``
     - 12
   * - ``cal_fce_cover.result_stalled``
     - 148,785
   * - ``cal_fce_cover.rss_shadow_write_refused``
     - 133
   * - ``cal_fce_cover.set_all_ways_pending``
     - 4,586
   * - ``cal_fce_cover.stale_fill_dropped_delete``
     - 237
   * - ``cal_fce_cover.stale_fill_dropped_insert``
     - 23
   * - ``cal_fce_cover.tracker_full``
     - 73,436
   * - ``cal_fce_frag_sva.frag_bypass_c``
     - 9,667
   * - ``cal_fce_frag_sva.frag_tag_c``
     - 5,633
   * - ``cal_fce_frag_sva.frag_wb_blocked_c``
     - 0, not hit
   * - ``cal_fce_sva.apb_error_c``
     - 1,374
   * - ``cal_fce_sva.apb_wait_c``
     - 2,689,287
   * - ``cal_fce_sva.hdr_stall_c``
     - 228,496
   * - ``cal_fce_sva.res_stall_c``
     - 148,785
   * - ``cal_frag_park_sva.park_pick_cover``
     - 3,228
   * - ``cal_frag_table_sva.frag_hold_follows_pipe``
     - 74
   * - ``cal_frag_table_sva.frag_reserved_dead_cover``
     - 21
   * - ``cal_frag_table_sva.frag_state_forward_cover``
     - 10,759
   * - ``cal_frag_table_sva.frag_wb_drop_cover``
     - 21
   * - ``cal_frag_table_sva.frag_wb_forced_cover``
     - 0, not hit
   * - ``cal_frag_table_sva.frag_wb_known_cover``
     - 0, not hit
   * - ``cal_result_arb_sva.arb_release_taken_c``
     - 8,304
   * - ``cal_result_arb_sva.arb_wb_blocked_c``
     - 1,605
   * - ``cal_result_arb_sva.arb_wb_c``
     - 11,822
   * - ``cal_update_ctrl_sva.update_direct_insert``
     - 34,071
   * - ``cal_update_ctrl_sva.update_one_move``
     - 336
   * - ``cal_update_ctrl_sva.update_two_moves``
     - 51
   * - ``exception_cg.code.value[0]``
     - 1,276,764
   * - ``exception_cg.code.value[10]``
     - 720
   * - ``exception_cg.code.value[1]``
     - 3,685
   * - ``exception_cg.code.value[2]``
     - 262
   * - ``exception_cg.code.value[3]``
     - 233
   * - ``exception_cg.code.value[4]``
     - 102
   * - ``exception_cg.code.value[5]``
     - 75
   * - ``exception_cg.code.value[6]``
     - 397
   * - ``exception_cg.code.value[7]``
     - 2
   * - ``exception_cg.code.value[8]``
     - 5
   * - ``exception_cg.code.value[9]``
     - 2
   * - ``frame_cg.ipv6.set``
     - 280,756
   * - ``frame_cg.non_ip.set``
     - 873
   * - ``frame_cg.nvgre.set``
     - 2,892
   * - ``frame_cg.profile.auto_0``
     - 1,490,608
   * - ``frame_cg.profile.auto_1``
     - 3,197
   * - ``frame_cg.profile.auto_2``
     - 4,872
   * - ``frame_cg.profile.auto_3``
     - 2,505
   * - ``frame_cg.profile_ipv6.auto_0_x_set``
     - 276,410
   * - ``frame_cg.profile_ipv6.auto_1_x_set``
     - 1,410
   * - ``frame_cg.profile_ipv6.auto_2_x_set``
     - 1,955
   * - ``frame_cg.profile_ipv6.auto_3_x_set``
     - 981
   * - ``frame_cg.profile_non_ip.auto_0_x_set``
     - 211
   * - ``frame_cg.profile_non_ip.auto_1_x_set``
     - 263
   * - ``frame_cg.profile_non_ip.auto_2_x_set``
     - 275
   * - ``frame_cg.profile_non_ip.auto_3_x_set``
     - 124
   * - ``frame_cg.profile_nvgre.auto_0_x_set``
     - 984
   * - ``frame_cg.profile_nvgre.auto_1_x_set``
     - 605
   * - ``frame_cg.profile_nvgre.auto_2_x_set``
     - 921
   * - ``frame_cg.profile_nvgre.auto_3_x_set``
     - 382
   * - ``frame_cg.profile_vxlan.auto_0_x_set``
     - 751
   * - ``frame_cg.profile_vxlan.auto_1_x_set``
     - 605
   * - ``frame_cg.profile_vxlan.auto_2_x_set``
     - 1,023
   * - ``frame_cg.profile_vxlan.auto_3_x_set``
     - 452
   * - ``frame_cg.vxlan.set``
     - 2,831
   * - ``profile_rss_cg.inner.set``
     - 4,711
   * - ``profile_rss_cg.ipv4.set``
     - 1,279,739
   * - ``profile_rss_cg.ipv6.set``
     - 1,279,295
   * - ``profile_rss_cg.profile.auto_0``
     - 1,276,223
   * - ``profile_rss_cg.profile.auto_1``
     - 2,001
   * - ``profile_rss_cg.profile.auto_2``
     - 3,074
   * - ``profile_rss_cg.profile.auto_3``
     - 1,201
   * - ``profile_rss_cg.profile_inner.auto_0_x_set``
     - 1,051
   * - ``profile_rss_cg.profile_inner.auto_1_x_set``
     - 1,528
   * - ``profile_rss_cg.profile_inner.auto_2_x_set``
     - 1,689
   * - ``profile_rss_cg.profile_inner.auto_3_x_set``
     - 443
   * - ``profile_rss_cg.profile_ipv4.auto_0_x_set``
     - 1,275,918
   * - ``profile_rss_cg.profile_ipv4.auto_1_x_set``
     - 870
   * - ``profile_rss_cg.profile_ipv4.auto_2_x_set``
     - 2,611
   * - ``profile_rss_cg.profile_ipv4.auto_3_x_set``
     - 340
   * - ``profile_rss_cg.profile_ipv6.auto_0_x_set``
     - 1,275,960
   * - ``profile_rss_cg.profile_ipv6.auto_1_x_set``
     - 1,783
   * - ``profile_rss_cg.profile_ipv6.auto_2_x_set``
     - 1,063
   * - ``profile_rss_cg.profile_ipv6.auto_3_x_set``
     - 489
   * - ``profile_rss_cg.profile_tcp_4tuple.auto_0_x_set``
     - 1,275,189
   * - ``profile_rss_cg.profile_tcp_4tuple.auto_1_x_set``
     - 1,791
   * - ``profile_rss_cg.profile_tcp_4tuple.auto_2_x_set``
     - 2,530
   * - ``profile_rss_cg.profile_tcp_4tuple.auto_3_x_set``
     - 473
   * - ``profile_rss_cg.profile_udp_4tuple.auto_0_x_set``
     - 1,275,913
   * - ``profile_rss_cg.profile_udp_4tuple.auto_1_x_set``
     - 889
   * - ``profile_rss_cg.profile_udp_4tuple.auto_2_x_set``
     - 916
   * - ``profile_rss_cg.profile_udp_4tuple.auto_3_x_set``
     - 451
   * - ``profile_rss_cg.tcp_4tuple.set``
     - 1,279,983
   * - ``profile_rss_cg.udp_4tuple.set``
     - 1,278,169

Gate-level simulation
---------------------

``make gls`` simulates the netlist written by ``make synth``. ``GLS_NETLIST`` names it and defaults to ``build/syn/results/asap7/cal_fce/base/1_2_yosys.v``, and the target fails at once when the file is missing. The memory macros are replaced by the behavioural models in ``dv/gls/``, which carry the macro names and the ports of the platform Liberty files. Their contents start unknown, and read data is X in any cycle that does not follow a read. A register file read that meets a write to the same row also returns X. An unknown enable, or an unknown address with the enable set, is reported as an error.

There are two runs, and both must print ``RESULT PASS`` with no error line:

* ``gls-reset`` runs ``dv/gls/tb_gls_reset.sv`` in Icarus with the platform's RVT cell models, so every flop and every macro row starts at X. ``rst_n`` falls at time zero and is held low for 2 cycles (``+reset_cycles``). While it is low, ``hdr_ready``, ``res_valid`` and ``pready`` must be 0. A read of ``ID`` is put on the bus in the cycle ``rst_n`` rises and must return 0xCA1F0100 within 8 wait cycles. From then on ``hdr_ready``, ``res_valid``, ``pready`` and ``pslverr`` must be 0 or 1 at every rising edge, through 4,296 idle cycles (``+idle_cycles``), which cover the init sweep, and through reads of ``ID``, ``CTRL``, ``STATUS``, ``VXLAN_PORT`` and ``FRAG_TIMEOUT``. Each of these reads must return its reset value, ``STATUS.init_done`` included, with at most one wait cycle.
* ``gls-<test>`` runs one top-level test of ``tb_fce`` in Verilator, ``fce_line_rate`` by default (``GLS_TEST``), with the plusargs of its line in ``dv/tests.list``. The reference model checks every result as in RTL simulation.

Verilator cannot read the UDP tables of the cell models, so ``dv/gls/flatten.tcl`` first has Yosys replace every standard cell by the logic of its Liberty function. The units that synthesis keeps as modules stay modules, and each is written to a file of its own under its RTL name. The whole netlist in one Verilator run needs more memory than a shared host has, so each unit is verilated on its own with ``--lib-create`` into a library and a wrapper module of the same name and ports, and compiled at ``-O0``. The testbench build then reads the top level of the netlist and the wrappers. Verilator reports combinational loops through the wrappers (``UNOPTFLAT``), because a wrapper updates all its outputs whenever an input changes. They cost evaluation time only.

The gate-level file list ``dv/gls/tb_fce_gls.f`` keeps the port checker ``cal_fce_sva`` and leaves out every other checker of ``dv/tb_fce.f``. These are bound to RTL modules that do not exist in the netlist, or connect to internal signals whose names synthesis does not keep:

* the unit checkers of the parser, hash, registers, flow cache, miss tracker, rule search, update controller, fragment table and result arbiter;
* the RAM wrapper checkers ``cal_sram_sp_checker`` and ``cal_regfile_checker``;
* ``cal_fce_frag_sva``, which checks the fragment table connection inside ``cal_fce``.

The testbench itself makes no hierarchical reference into the design.

Gate-level results
~~~~~~~~~~~~~~~~~~

The two halves of ``make gls`` were run as ``make gls-reset`` and ``make gls-test`` on the netlist of ``make synth`` of this release (10 modules, 51 MB of Verilog), which predates the refusal of a repeated empty fragment range. The host was shared with seven other builds at a load average near 20, and memory ran out several times.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Run
     - Netlist
     - Result
   * - ``gls-reset``
     - release
     - pass, 4,349 checks in 1,636 s (4,296 idle cycles after reset, ``STATUS.init_done`` set). All 39 bits of the result data outputs were still X at the end, which shows that the run started from unknown state.
   * - ``gls-fce_line_rate``
     - release
     - pass, 48,381 checks in 278 s of simulation, 0 stall cycles at 77.5% and 100% load, hit latency 12 cycles, the same figures as in RTL simulation. The flattening and the unit libraries come from a ``make gls-test`` run whose testbench build was stopped. The testbench build (about 8 minutes) and the run were then done with the two commands that ``make -n gls-test`` prints for them.
   * - ``gls-fce_line_rate``
     - earlier netlist
     - built, linked and ran, then failed at the first ``STATUS`` poll, because that netlist predates the registered APB read data and answers a read with no wait cycle where ``tb_fce`` now requires one. This run shows that the unit libraries, the wrappers and the testbench work together. It says nothing about the release netlist.

The earlier netlist comes from ``make synth`` of an older commit, from before the fragment table was connected. On it, ``gls-reset`` ran for 1,217 cycles after reset with every control output known and every register read correct, except ``STATUS.init_done``, which was still 0 because the init sweep needs 4,096 cycles.

Icarus needs about 0.2 s of CPU time per cycle of the netlist during the init sweep, so ``gls-reset`` takes 15 to 30 minutes. Verilator builds of the whole flattened netlist in one run were stopped by the out-of-memory killer at 3.3 to 3.7 GB, also with ``--hierarchical``, whose first pass reads the whole netlist. Verilating the largest unit, the flow cache, on its own took 101 s and 1.1 GB.

CI run
------

``.ci/run`` runs every CI check on a clean clone with an empty ``HOME``. ``make test`` runs in the foreground, while ``make lint``, ``make elab`` and ``make formal`` run one after the other in a second process beside it. Their lines are printed after those of the tests. ``make mutants-check`` of every unit comes last, because it takes the unmutated testbenches from the build of ``make test``. Each step prints a ``TIME`` line with its wall time, and the last line gives the total. CI aims at 30 minutes on 8 cores.

Inside the steps the work is ordered so that the longest parts start first:

* ``make test`` builds ``tb_fce`` first and starts the tests of every testbench as soon as it is built, so the unit tests run while ``tb_fce`` compiles;
* ``make formal`` starts the two ``update_ctrl`` proofs and the ``frag_table`` proof first;
* ``make mutants-check`` starts the rows noted as equivalent first, so the eqy proof of M25 runs beside the other rows and not at the end, and then the rows of ``tb_fce``;
* ``tb_cache`` and ``tb_tracker`` are built one generated file a compile unit, so a mutant copy compiles only the files that its change reaches;
* ``.ci/run`` runs one mutant row per core (``MUTANT_JOBS`` from ``nproc``, 8 where it used to be 4), because a row verilates, compiles a few changed files and runs one test, mostly on one core. In the step run below two rows at a time used 1.8 cores on average.

No check was dropped or shortened for time.

Step times
~~~~~~~~~~

We ran each step of ``.ci/run`` on its own, one after the other, on a clean clone with the environment of ``.ci/run`` (empty ``HOME``, one compiler cache in ``build/ccache`` that starts empty). The host was shared with two layouts, a coverage run and synthesis runs, so we used two jobs everywhere instead of the eight cores that CI gets. The load average stayed between 7.5 and 13.6 on 8 cores. The tree already started the equivalent mutant rows first, but had none of the other changes above.

.. list-table::
   :header-rows: 1
   :widths: 16 44 16 24

   * - Step
     - Command
     - Wall time
     - CPU time (user and system)
   * - lint
     - ``make -k lint``
     - 33 s
     - 33 s
   * - test
     - ``make -k test JOBS=2 SIM_BUILD_JOBS=2``
     - 2,052 s
     - 4,581 s
   * - elab
     - ``make -k elab``
     - 48 s
     - 51 s
   * - formal
     - ``make -k formal FORMAL_JOBS=2``
     - 526 s
     - 871 s
   * - mutants
     - ``make -k mutants-check MUTANT_UNITS="parser hash rule_search update_ctrl flow_cache miss_tracker frag_table registers" MUTANT_JOBS=2 MUTANT_BUILD_JOBS=2``
     - 2,300 s
     - 4,172 s

Every check passed: 112 tests, lint, elab, the 12 proofs and the 30 mutant rows (29 killed, M25 proved equivalent by eqy).

Notes on the figures:

* ``make test`` spent 1,015 s building the 11 testbenches two at a time and 1,037 s running the 112 tests, which add up to 2,068 s of test time, two at a time. ``tb_fce`` took 601 s to build, and its three ``fce_capacity`` tests are the longest (301 to 325 s), followed by ``fce_rule_update_hitless`` (159 s) and ``fce_coh_insert_burst_reown`` (149 s). On 8 cores the step cannot end sooner than the ``tb_fce`` build plus its longest test.
* ``formal`` is bounded by ``update_ctrl`` task ``cut``, which took 396 s under this load (129 s on the quieter host of Proof results).
* ``make mutants-check`` took the unmutated testbenches from ``make test`` and ran the baseline tests in 18.5 s at most. M25 started first, and its copy, test and eqy proof were done after six minutes. The copies of ``tb_cache`` (114 to 331 s), ``tb_tracker`` (206 to 284 s) and ``tb_frag`` (169 to 187 s) took longest to build, and the last row, M31 on ``tb_cache``, ran alone for its last minutes.
* In that run ``tb_cache`` and ``tb_tracker`` still joined their generated files into as many compile units as there are build jobs, so a mutant copy compiled most of the testbench again (305 s of compile in the M07 copy of ``tb_cache``, 264 s in the M12 copy of ``tb_tracker``). Both now keep one compile unit a generated file, with the splits of ``tb_fce``. On a clean clone with an empty compiler cache and a load average of 6 to 7, ``make test JOBS=2 SIM_BUILD_JOBS=2 TESTS='^cache_|^tracker_'`` then built ``tb_cache`` in 69 s and ``tb_tracker`` in 107 s and passed all 23 of their tests, and ``dv/mutants/run.py --check --ids "M07 M12" --jobs 2 --build-jobs 2 --reuse-tree`` built the M07 copy in 16 s and the M12 copy in 109 s, and both were killed. The lower load accounts for part of the gain.
* ``tb_frag`` copies spend most of their time in verilation (Build time above).

These step times add up to 4,959 s (83 minutes) at two jobs, and their CPU times to 9,708 s. The whole ``.ci/run`` on a clean clone of the release, with an empty compiler cache and all steps as described above, then took 1,042 s on 8 cores that also ran ``make synth`` at low priority. Its ``TIME`` lines give 658 s for ``make test``, 52 s for lint, 94 s for elab and 387 s for formal beside it, and 384 s for ``make mutants-check``, with 186 checks passed and none failed. In that run ``tb_fce`` built in 278 s and ``tb_frag`` in 585 s from clean (Verilator's Walltime line, ``-j 4``), and the mutant copies in 9 to 142 s except those of ``tb_frag`` (189 to 257 s).

Status
------

The last ``.ci/run`` on a clean clone of this tree ran all 134 tests of ``dv/tests.list``, lint, elab, the 12 proofs and the 30 mutant rows, and passed every check (205 passed, none failed, in 552 s on 8 cores with no other build running). ``dv/known_failures.txt`` is empty. Its figures are in the README.

Earlier, every test in ``dv/tests.list`` was run by ``.ci/run`` (``make test``) on a clean clone of the release, with every checker of ``dv/tb_*.f`` bound and random initial state. All 115 tests passed. The figures below come from that run.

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
   * - hit ratio, capacity trace of 19,953 flows in 200,000 headers
     - 0.9002, target of 0.90 met
     - ``zipf_capacity``
   * - hit ratio, Zipf trace on a cold cache (328 flows)
     - 0.9836
     - ``zipf_order``
   * - probes per search
     - 15.97 and 15.72
     - ``zipf_capacity``, ``zipf_order``
   * - parked fragment to result after the first fragment's result, largest
     - 30 cycles, bound 1,024
     - ``frag_dense``
   * - input stall cycles, two-fragment datagrams whose first fragments hit, 77.5% and 100% load
     - 6 and 14 in 4,000 headers each
     - ``frag_rate``
   * - new series refused while their set is fully reserved
     - 3, as the model predicts
     - ``frag_stale_wb``
   * - rounds in which every old piece was still parked when a new series came to the set of the expired series
     - 4 of 6 (14 of 20 pieces)
     - ``frag_expired_ways``
   * - inserts that needed one and two relocation moves, by the update controller's checker
     - 5 and 5, 15 rules moved
     - ``relocate``
   * - rule update commit, largest
     - 812 cycles, target 3,000
     - ``rule_update_hitless``
   * - init sweep
     - 4,100 cycles, polled
     - every test

The current trace generator was also built alone, once with the ``make test`` flags and once with the coverage flags and a clocked process drawing ``$urandom``, and both builds gave the 200,000-header trace of ``zipf_capacity`` at seed 32 with 19,953 flows and the checksums ``97e8a8e172740c23`` after 1,000 headers and ``456412d6a1cf5f24`` at the end. ``zipf_capacity`` in ``tb_fce`` printed the same two checksums.

In ``relocate`` every one of the 945 flow checks found its own rule after the moves, or the catch-all once the rule was deleted.

The five tests ``store_full``, ``fill_slot``, ``held_update``, ``frag_merge_timeout`` and ``reset_access`` passed in that run, with every checker bound. Their figures:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Value
     - Test
   * - inserts refused with ``TABLE_FULL``
     - 3 of 3 into full rows
     - ``store_full``
   * - input stall cycles of a round, largest
     - 2
     - ``fill_slot``
   * - updates committed with the result port held
     - 12 of 12
     - ``held_update``
   * - rule update commit with a held result, largest
     - 515 cycles
     - ``held_update``
   * - parked fragments that left with ``FRAG_TIMEOUT``
     - 8
     - ``frag_merge_timeout``
   * - rising edges from ``rst_n`` to the completion of an access posted during reset
     - 3 for a write, 4 for a read or a rule command, after all twelve resets
     - ``reset_access``

The two stall cycles of a ``fill_slot`` round match one forced install slot and one forced fill slot. The ports cannot show which slot was taken, so only the ``forced_fill_slot`` cover point shows that the fill was forced.

The four tests ``frag_update_churn_seed1`` and ``2``, ``frag_timeout_change`` and ``frag_key_bytes`` came after that run. They were run on their own with ``make test TESTS='^fce_frag_(update_churn_seed1|update_churn_seed2|timeout_change|key_bytes)$'`` and passed, with every checker bound. Their figures:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Value
     - Test
   * - first fragments accepted while an update was in flight, seeds 1 and 2
     - 45 and 35
     - ``frag_update_churn``
   * - indexes reused by an insert while their delete was in flight, seeds 1 and 2
     - 7 and 6, with 324 and 277 ``BUSY`` answers before the insert was taken
     - ``frag_update_churn``
   * - register pairs written while series were parked
     - 16, of which 10 shortened the lifetime and 2 set a timeout below the age of the parked series
     - ``frag_timeout_change``
   * - held-back first fragments sent after the write, parked pieces timed out
     - 16, and 243 pieces timed out as predicted
     - ``frag_timeout_change``
   * - series key pairs that differ in one byte, in one set
     - 74 of 76, 58 of them IPv6 pairs with a parked piece of another next header
     - ``frag_key_bytes``

The same testbench binary was also run directly with more rounds on other seeds: ``+test=frag_update_churn +rounds=250`` at seeds 81, 82 and 86, ``+test=frag_timeout_change +rounds=60`` at seeds 83 and 85, and ``+test=frag_key_bytes +rounds=6`` at seed 84. Every run passed. They reused indexes 71, 87 and 79 times at seeds 81, 82 and 86, with 274, 231 and 269 first fragments accepted during an update, wrote 60 register pairs a run with 7 and 11 timeouts set below the age of parked series, and sent 228 key pairs, 222 of them in one set.
