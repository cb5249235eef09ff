Verification
============

The gate is checked against the interface specification in simulation at two levels. The top-level testbench drives a build top through its ports and scores every output against a C reference model. Unit testbenches check the exposure unit, the share unit, the open-order table and the volatility and band path on their own, where corner cases are cheaper to reach. Formal proofs at small sizes add unbounded or bounded results for ordering, the band check, exposure and the share reservation, and mutants, line and branch coverage and the testbench's cover points show how much of the design the tests reach.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - Part
     - Where
     - What it scores
   * - Reference model
     - ``dv/model/mrg_model.c``, called over DPI-C
     - The outcome of every order message, bit for bit, on its lane and output, with its arrival cycle. The counters. The share totals of every security and the share snapshot. The band writes, which the tests read back to place prices inside or just outside a band.
   * - Top-level scoreboard and monitors
     - ``dv/tb/tb_mrg.sv``
     - Output framing, the pass latency of 20 cycles for every outcome, measured both from the arrival and from the port transfer of the ``tlast`` that closed its unit (see Ingress readiness), arrival order per output, ``ord_in_tready`` of every lane against its prediction on every cycle (see Ingress readiness), reset and initialization, AXI4-Lite response timing and codes, and concurrent assertions on every handshake (held while not ready, never unknown).
   * - Directed intent checks
     - ``dv/tb/tb_mrg_tests.svh``
     - Each directed case states the outcome the specification gives it. A model that disagrees fails the test with an ``intent`` error, so a directed case does not pass on a fault that the model and the design share.
   * - Model self-test
     - ``dv/model/test_model.c`` (check ``model``)
     - The model's own directed cases, compiled with warnings as errors.
   * - Unit testbenches
     - ``dv/unit``
     - ``tb_mrg_expo``: the exposure unit against a bench reference, with totals carried past 2^64, multi-leg groups checked on both sides beside single orders, and the report amounts with one multiplier per leg. ``tb_mrg_thr``: the throttle unit with one to four tokens per unit against a bench reference. ``tb_mrg_oid``: the open-order table against ``tb_mrg_oid_ref``, lifecycle, forwarding, ``BUSY``, collisions and a fill to the committed count. ``tb_mrg_vol_band``: the volatility and band units of both builds against the C model and against a state, result and band that the bench keeps for every operation from the rules of the specification. Its last phase sends status messages: auctions with late prints and a reopening print, a status and a trade on one instrument from two lanes at every skew, back-to-back traffic on one and two instruments, and every malformed-status rule. ``tb_mrg_luld``: the plan unit, with the operation in U and the class record in U + 1, every plan write and its cycle against a 64-bit reference of the collar, every extension count, rounding at exactly one half and one below, saturation of the fraction and of both edges, the minimum width, the published edges, ``NONE`` and ``HALTED``, statuses and re-band operations of one instrument back to back, class changes and a reset in mid-traffic, then 60,000 random cycles on few instruments (``tb_mrg_luld_large`` on the large build). ``tb_mrg_ref``: the reference tables, with bands and plan entries written beside the commits, a write seen by a read in the next cycle and not in its own, an instrument commit that leaves the plan entry, and a reset in mid-run after which every table reads cleared. ``tb_mrg_band_sqrt``: the square root against an independent check of every root. ``tb_mrg_leg_lane``: the lane part of ``mrg_leg`` against a bench model of the lane sequence, with random collar results that include ``HALTED``, ``LIMIT_UP`` and ``LIMIT_DOWN``, with groups, broken sequences of every kind, stray legs and timeouts, checking unit strobes and ``k``, pacing, the unit's lane reason, the exact held totals past 2^63 and the bank read requested in the cycle before the commit. ``tb_mrg_leg_top``: a directed multi-leg smoke of the small build with a bench of its own and the ``dv/formal`` checkers bound, covering an accepted two- and four-leg group, a message that waits at its fourth beat behind a group, a broken sequence, a group rejected for one leg's reason, a stray leg, a leg 0 with a bad count and a timeout, each outcome at ``A + 20 + 4i``. The benches of share limits per security are listed in Positions tests.
   * - Library tests
     - ``dv/lib``
     - ``lib``, ``lib_behavioural`` and ``lib_random_start``: every mapping of the RAM wrapper, the FIFO, the reciprocal ROM and the reset synchronizer.
   * - NumPy check
     - ``dv/scripts/check_vol.py`` (check ``vol_numpy``)
     - The roots and variances that ``tb_mrg_band_sqrt`` and ``tb_mrg_vol_band`` log, against double precision.
   * - Formal proofs
     - ``dv/formal`` (``make formal``)
     - Serial order and egress, the band check, the exposure invariant and the share reservation at small sizes. See ``dv/formal/README.rst``.
   * - Mutants
     - ``dv/mutants`` (``make mutants``)
     - One-line faults applied to a copy of ``rtl/``. Each row names the test expected to kill it.
   * - Line and branch coverage
     - ``make coverage``
     - The top-level tests of the large build, less its throughput runs, and ``tb_mrg_expo``, ``tb_mrg_pos`` and ``tb_mrg_stp`` rebuilt under Verilator, with line and branch points of ``rtl/`` merged over these runs (see Coverage runs).
   * - Cover points
     - ``dv/tb/mrg_tb_cover.sv``
     - The cases of the test plan below, seen at the top-level ports.

``make test`` runs the library tests, the unit testbenches, the model self-test, the NumPy check and every top-level test. CI runs ``make coverage``, ``make mutants`` and ``make formal`` as well, together with ``make lint``, ``make test`` and ``make elab``. ``make formal`` runs three bounded checks at lower depths than their full ones, which ``make formal-signoff`` runs outside CI (see Formal proofs, Sign-off).

CI run
~~~~~~

``.ci/run`` installs the packages that the checks need and runs every check in one ``make`` call, ``make -j$(nproc) formal-first mutant-base mutants coverage formal lint test elab``. The same targets run whatever the core count. The sign-off targets ``synth``, ``pnr``, ``gl-test``, ``gl-xstart`` and ``formal-signoff`` run outside CI. Each line of the CI log starts with the minutes and seconds since the checks started, and the table gives, from those stamps, the time into the run at which each goal ended. The goals share the cores, so the end of one depends on the others as much as on its own work.

.. list-table::
   :header-rows: 1

   * - Goal
     - What runs in CI
     - Ended after, 8 cores, ``5b69a4d``
     - Ended after, 2 cores, ``96c35e3``
     - Ended after, 8 cores, ``98340d1``
     - Ended after, 8 cores, ``368bd42``
     - Ended after, 2 cores, ``368bd42``
   * - ``formal-first``
     - ``dec.groups``, the first task of ``FORMAL_RUNS``, started first
     - 9:38
     - 2:28
     - 11:34
     - 13:32
     - 4:37
   * - ``mutant-base``
     - the 29 tests that the mutant rows name, with the rule of ``make test`` (28 on ``98340d1``, 27 on ``368bd42``)
     - 1:49
     - 4:14
     - 2:05
     - 2:16
     - 8:39
   * - ``mutants``
     - the 114 rows of ``dv/mutants/mutants.tsv`` (94 on ``98340d1``, 86 on ``368bd42``), with the base results taken from ``mutant-base``
     - 18:45
     - 38:28
     - 24:08
     - 18:09
     - 66:56
   * - ``coverage``
     - 22 Verilator models, 182 runs and the report (20 models and 160 runs on ``98340d1``, 158 runs on ``368bd42``)
     - 36:52
     - 72:13
     - 41:44
     - 42:10
     - 107:52
   * - ``formal``
     - the 18 tasks of ``FORMAL_RUNS`` and the four tasks that must fail
     - 35:09
     - 94:17 (its last run ended at 73:22)
     - 38:36
     - 40:03
     - not ended (its 22 runs ended by 111:53)
   * - ``lint``
     - Verilator and slang on the library and both builds, the ROM and the test tasks
     - 22:54
     - 74:03
     - 27:37
     - 27:28
     - 113:30
   * - ``test``
     - every test of ``TESTS`` and the two checks, 184 in all (162 on ``98340d1``, 160 on ``368bd42``)
     - 35:54
     - 94:18
     - 39:45
     - 41:09
     - not ended (74 of 160 run)
   * - ``elab``
     - synthesis lint and the port path check of the library and both builds
     - 35:12
     - 94:17
     - 38:39
     - 42:27
     - not started

Every run was made in a fresh clone with an empty ``HOME``. The run of commit ``a364afa``, with self-trade prevention and the cuts of Coverage runs, one simulator thread a test and one seed for a proved mutant row, was pinned to cores 0 and 1 with nothing else on the machine. It passed in 94.7 minutes with the package install and took 187 CPU-minutes (178 of user and 9 of system time), with ``219 passed, 0 failed``, ``formal: 30 passed, 0 failed``, ``mutants: 138 rows, 116 killed, 20 proved equivalent, 2 waived``, 99.8% of line and 99.9% of branch points and 149 of 149 cover points. The mutants ended 39:55 in, the coverage report 42:53 in, the formal runs 93:10 in and the tests last. The run of commit ``163ae71``, which integrates self-trade prevention, took 45.8 minutes on 8 cores with nothing else on the machine and 354 CPU-minutes, and passed with ``214 passed, 0 failed``, ``mutants: 138 rows, 116 killed, 20 proved equivalent, 2 waived``, ``formal: 28 passed, 0 failed``, 99.8% of line and 99.9% of branch points (``mrg_stp`` 100% of both) and 149 of 149 cover points. It was not pinned to two cores. The run of commit ``5b69a4d``, which adds the plan bands, took 36.9 minutes on 8 cores with nothing else on the machine, with the package install, and 284 CPU-minutes (266 of user and 18 of system time). It passed with ``184 passed, 0 failed``, ``mutants: 114 rows, 98 killed, 16 proved equivalent``, ``formal: 22 passed, 0 failed`` and coverage at 99.8% of line and 99.9% of branch points. The top-level coverage models took 1,359 s (small) and 1,396 s (large) to build. No run of that commit was pinned to two cores. The run of commit ``96c35e3``, which marks release 1.3 and differs from ``5b69a4d`` only in documents and in the plan cover points declared as cover properties, was pinned to cores 0 and 1 (``taskset -c 0,1``) with nothing else on the machine. It passed in 95.7 minutes with the package install, within the 100 minutes asked of two cores, and took 190 CPU-minutes (179 of user and 11 of system time), with the same counts as the 8-core run of ``5b69a4d``. The run of commit ``98340d1``, which proves every surviving mutant and adds ``legs_report_race``, took 41.8 minutes on 8 cores with the package install, and 306 CPU-minutes. One proof job of other work ran on one core during its first 13 minutes. Every check passed: ``162 passed, 0 failed``, ``formal: 22 passed, 0 failed``, ``mutants: 94 rows, 79 killed, 15 proved equivalent, 0 waived, 0 survived, 0 open`` and the coverage of the README's results table. The mutants ended six minutes later than on ``368bd42``, because four more proofs run, the longest (m49) for 666 s, but they did not lie on the critical path. The 8-core run of ``368bd42`` had the machine to itself and took 42.5 minutes with the package install, and 320 CPU-minutes. The 2-core run was pinned to cores 0 and 1 while other work used the rest of the machine, and was stopped after 122 minutes, past the two-hour limit of a CI run, with every goal that had ended passed and no test failed. The runs are also listed with the whole CI run in ``tools/README.rst``. In the 8-core run every check passed: ``160 passed, 0 failed``, ``formal: 22 passed, 0 failed``, the mutant count of the README and the coverage of its results table.

Multi-leg orders in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model follows the leg sequence of every order lane itself. It classifies each arrival, checks a leg in the lane at its own arrival, and forms the group, broken-sequence and timeout units, each of which takes one place in the serial order. From there it predicts every outcome of a unit on its output, the group checks at the commit, the leg records with their free-record visibility, the reports on each leg and the group counters. ``mrg_model_expect`` returns ``A + 4i`` as the arrival of outcome ``i``, so the existing pass-latency check of 20 cycles applies to every leg unchanged.

Two lane inputs come from the testbench. The leg timeout counts only cycles in which the lane holds ``ord_in_tready`` high, so the testbench must pass the order-lane readies of every cycle with ``mrg_model_order_ready``. Without that call every cycle is counted, which is exact only while both outputs of every lane are ready. The end of the lane's hold depends on the outcomes of the previous unit, so the testbench must take it from ``mrg_model_order_hold`` rather than adding four cycles to the previous arrival. The call rules are in ``dv/model/mrg_model.h``.

The top-level testbench passes every order message to the model, legs included, calls ``mrg_model_order_ready`` in every cycle with the lanes' ``ord_in_tready``, and takes the end of the lane's hold from ``mrg_model_order_hold``, both for the arrival of a held runt and for the cycles in which ``ord_in_tready`` waits before a fourth beat. Before it pops an outcome it reads ``mrg_model_expect_info``, which gives the unit's arrival, the message's own arrival and the outcome index, and it checks that the popped arrival is ``A + 4i``. The random generators no longer draw type ``0x04`` as a bad type, because it is the leg type.

The model and the tests take three readings of the specification as given: a side of a group that has a leg is checked even when its total is zero, a replace of a group is checked against the throttles with one token and takes none, and a timeout can expire while a message is part way in.

Positions in the model
~~~~~~~~~~~~~~~~~~~~~~

The model keeps the open buy, open sell and position in shares of every security, and checks each leg of a unit in its commit against the security limits that the leg read at its own arrival. It keeps the totals twice. The share check reads a view that holds every earlier accepted unit and the releases and position changes of reports with ``R + 16 <= I``. The other copy is the current state, which ``mrg_model_sec_open_buy``, ``mrg_model_sec_open_sell`` and ``mrg_model_sec_position`` return for a quiescent block. A replace is checked on ``Qp - Ql`` with the target's live quantity at the commit, a leg of a group on the sum of the group's legs with its security and side, and a replace of a group not at all. Every applied report releases the reservation before it less the one after it, on the security that the order or leg recorded at its commit.

The share read is modelled from the ``SEC_READ`` write, which the testbench passes to ``mrg_model_write`` with its ``W`` as it does every write. ``mrg_model_sec_snapshot`` then returns the position, open buy and open sell as the snapshot registers hold them, counting the order commits with ``C <= W - 4`` and the reports with ``R <= W - 21``. It is valid once the model has been advanced to ``W - 15``. The call rules are in ``dv/model/mrg_model.h``.

The model and the tests settle four points that the specification leaves open or states only in passing:

* An applied outside fill counts in the share snapshot as a fill does, by its merge cycle, with the same bound ``R <= W - 21``.
* A fill larger than what the order or leg still has open moves the position by the whole fill quantity, while the release is only what was still reserved.
* ``INS_SECURITY`` reads back all 16 bits that were written. Only the security that the record uses is reduced to ``log2(S)`` bits, so a listing written as ``s + S`` is security ``s``.
* A ``SEC_READ`` written during the initialization has no bound on its ``W``. The scoreboard checks ``T + 5 <= W <= T + 10`` only for a ``SEC_READ`` accepted after the initialization, and ``pos_reset`` checks only that the one it writes during the initialization is not answered before the initialization ends.

Self-trade prevention in the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model keeps the eight level slots of every instrument twice. The check and the slot choice of a unit read a view that holds every earlier accepted unit and the removals of reports with ``R + 16 <= I``, so a slot that a report has emptied but that the unit cannot see yet is still occupied, and only its own tag can join it. The other copy is the state after every report commit, which ``mrg_model_stp_live`` and ``mrg_model_stp_tag`` return. Every open entry records whether its live and pending terms hold a reference and which slot, and every leg record does the same per leg, so a report removes the references held before it less those held after it. The groups of an account come from ``ACC_STP`` at ``ACC_COMMIT``, reduced to ``log2(G)`` bits and in force for units with ``I >= W + 3``.

The staged read is modelled from the ``STP_READ`` write and its ``W``, as the share read is. ``mrg_model_stp_snapshot`` returns ``STP_PRICE_k`` and ``STP_LEVEL_k`` as loaded, with the tag in force for the commits with ``C <= W - 4`` and the count of those commits less the removals of reports with ``R <= W - 21``. The model replays the slot changes newest first, so a slot claimed again after ``W`` still reads its earlier tag.

The model and the tests settle these points, which follow from the specification without being stated there:

* The legs of a group that cross each other are checked only when ``g`` or ``g'`` is nonzero. A group of an account with neither is accepted.
* A replace made after its account moved to another group has another tag, so at an unchanged price it claims a slot of its own rather than joining its live term's.
* A replace of an order that is still pending new makes a pending reference, and a reject of the new order removes both.
* ``ACC_STP`` reads back bits 5:0 and 13:8 as written, and only the groups in use are reduced.

``make check-model`` runs eight self-tests of the feature with expected values worked from the specification, among them the four review rows 35 to 38, and a random run of 6,000 steps on three instruments that compares every slot count with the references held by the open entries. Fifteen one-line faults planted in a copy of the model, among them each of the four review faults, the crossing compares and the three visibility offsets, were each caught by these self-tests.

Running a test
--------------

A top-level test is listed in ``TB_TESTS`` of ``dv/tests.mk`` as ``NAME.SEED``. A name that ends in ``_large`` runs on the large build, compiled with the macros ``MRG_TB_LARGE`` and ``MRG_RAM_BEHAVIOURAL``, and every other name runs on the small build. You can run a test in either of two ways:

* ``make test TESTS=top_reasons_1`` runs it as one of the tests of ``make test``, which are named ``top_NAME_SEED``, and writes ``build/test/top_reasons_1.log``.
* ``make tb-reasons.1`` runs it on its own and writes ``build/test/tb-reasons.1.log``. ``make tb`` runs every entry of ``TB_TESTS`` and prints the count.

The two builds do not run the same memories. The small build's tests use the macro tiling of the RAM wrapper with the register-file models of ``rtl/macros.f``. The large build's top-level tests, and its build for ``make coverage``, use the wrapper's behavioural memories (``MRG_RAM_BEHAVIOURAL``), which keep every array in flops. No top-level test runs the large build on the macro tiling.

Unit testbenches run by their own names, for example ``make test TESTS=tb_mrg_oid``. Pass ``BUILD=DIR`` to keep the logs and work files of your runs apart from others. A test passes when the simulator exits with 0 and the log holds the line ``TEST NAME PASSED`` (``TEST PASSED`` for a unit testbench). Errors are counted by kind, and the summary at the end of the log lists them.

Seeds and plusargs
~~~~~~~~~~~~~~~~~~

The top-level testbench draws all of its stimulus from its own generator (xorshift64*), seeded by ``+SEED``. The same test and seed therefore drive the same stimulus in the simulator and under Verilator. The unit testbenches take their seed from the simulator.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+TEST=NAME``
     - Test to run, from the name of the ``TB_TESTS`` entry
   * - ``+SEED=N``
     - Seed of the testbench's generator, from the entry
   * - ``+ORDERS=N``
     - Orders of the random-traffic phase, set per test by ``TB_ARGS_NAME`` in ``dv/tests.mk``
   * - ``+TRACE``
     - Print every input message, register write and output
   * - ``+MAXPRINT=N``
     - Errors printed per kind, 6 by default

To add a top-level test, you write a task ``test_NAME`` and an ``initial`` block ``run_NAME`` in ``dv/tb/tb_mrg_tests.svh``, next to the tests of the same feature, add the name to ``known_test``, and list ``NAME.SEED`` in ``TB_TESTS``. Tests that need the four lanes of the large build go in ``dv/tb/tb_mrg_tests_lanes.svh`` and ``known_lanes_test``. Tests of multi-leg orders go in ``dv/tb/tb_mrg_tests_legs.svh``, are dispatched from its ``run_legs`` block and are named in ``known_legs_test``. Tests of share limits go in ``dv/tb/tb_mrg_tests_pos.svh`` in the same way, with ``run_pos`` and ``known_pos_test``.

The first line of every task named ``test_*`` in these files must be the Verilator metacomment ``/*verilator no_inline_task*/``. It keeps the task out of line in the coverage model, so that each test compiles as a function of its own and the compiler can build them in parallel. Without it, Verilator copies every test dispatched from one ``initial`` block into one coroutine, which for the multi-leg tests was over 110,000 lines of C++ and compiled for more than 20 minutes. ``make lint`` fails when a test task lacks the line, and ``dv/tb/tb_mrg.vlt`` turns off Verilator's IMPURE check for these files, because every test writes variables of the testbench module. The simulator reads the line as an ordinary comment.

Ingress readiness
-----------------

The testbench predicts ``ord_in_tready`` of every lane on every cycle from the rules of the interface specification (Streams) and from what it sees at the ports, and fails with an ``ord_in_tready`` error in the first cycle where the port differs. The lane's hold ends in ``Ap + 4k`` after its previous arrival ``Ap`` (a message or a timeout expiry), with ``k`` the outcomes of the unit that ``Ap`` completed, or 1 after a leg that left its group open. The testbench takes ``Ap + 4k`` from ``mrg_model_order_hold``, given the arrivals up to the previous cycle. The prediction is low in four cases:

* While the block is in reset or initializing, up to the cycle in which ``rpt_in_tready`` and ``md_in_tready`` rise.
* While three beats of the current message have been taken and the fourth has not, in every cycle before the end of the hold. A four-beat message therefore arrives with its own ``tlast`` transfer, and a longer one waits at its fourth beat.
* From the cycle after a runt's ``tlast`` that was taken before the end of the hold, up to and including the end of the hold, which is the runt's arrival.
* At a message boundary, when in the previous cycle the ``ord_out`` or the ``rej_out`` buffer of the lane had fewer than its messages in flight plus three free entries.

For the last case the testbench keeps the state of the egress buffers itself. Every message of the lane is in flight from cycle ``Am + 2``, with ``Am`` its own arrival, up to the cycle in which its outcome is written, ``A + 18 + 4i`` for outcome ``i`` of a unit with arrival ``A``. A leg held for its group therefore stays in flight until its unit has an outcome, and the testbench learns its end from ``mrg_model_expect_info`` when the model gives that outcome. The outcome takes an entry of its buffer (eight entries) from cycle ``A + 19 + 4i`` and frees it in the cycle in which its first beat is first presented, however long ``tready`` held it back. A message counts as at a boundary when no beat of it has been taken.

At the end of a run the testbench prints the cycles it checked and the lane cycles in which it predicted a low ``tready``, split by case, and the lane cycles of hold beyond the four cycles that a single message needs, which units of several outcomes and leg timeout expiries cause.

The pass latency is also measured from the port. The testbench records the cycle in which every ``tlast`` was transferred and, for each outcome, takes that of the message that closed its unit, or the expiry for a timeout unit. Outcome ``i`` must present its first beat exactly ``20 + 4i`` cycles after it, and a ``port latency`` error names the outcome otherwise. The check applies to every outcome that the output did not hold back, so in the tests with output backpressure it applies only to outcomes that left at ``A + 20 + 4i``. A unit closed by a held ``tlast`` that is not a fourth beat (a runt, or a long message part way in at a timeout expiry) is the one exception, because its arrival is the end of the hold. Its outcomes are measured and printed apart, and after a unit of ``k`` outcomes their latency can reach ``20 + 4k - 1`` cycles. The run's summary prints both histograms under ``Pass latency from the closing tlast at the port`` and ``Outcomes of units closed by a held runt``. The tests that hold the output ``tready`` low at random are ``backpressure``, ``random`` and their large-build copies, ``top_random_start_6``, and ``reset`` and ``reset_large`` in some of their rounds. All but the reset tests fail with an ``intent`` error if their backpressure never left the egress buffers short of room.

Coverage runs
-------------

``make coverage`` builds one Verilator model of the large build's top-level testbench and models of ``tb_mrg_expo``, ``tb_mrg_pos`` and ``tb_mrg_stp``, and runs on them every top-level test of the large build except the five throughput runs, and those three unit tests (``COVERAGE_TESTS`` in ``dv/coverage.mk``). Every test still runs in the simulator in ``make test``. The selection was made from the per-run coverage files of the CI run of commit ``163ae71``, in which all 212 tests ran under Verilator and reached 3,189 line, branch and cover points. The large build's top-level tests reach every line and branch point that the small build's tests reach, and these three unit tests reach the five points that no top-level test reaches (in ``mrg_exec_amt``, ``mrg_expo_rpt``, ``mrg_pos_rpt`` and ``mrg_stp_rpt``). Four cover points were reached only by the small build's ``warmup`` and ``counters_carry``, which therefore also run on the large build. The small build's model, nineteen unit and library models and the throughput runs were left out to keep CI within its time on two cores. A line that only a left-out run reaches after a later change shows up as missed in the report, and the test that reaches it must then be added to ``COVERAGE_TESTS``.

Cover points
------------

``mrg_tb_cover`` is instantiated in ``tb_mrg`` and watches the ports, except for the plan points named below. It decodes every message from the field layout of the specification, keeps its own copy of the registers from the AXI4-Lite writes it sees, and follows the warm-up count of every instrument from the trades. It takes two values from the model: the exposure of an account at an account commit and the share totals of a security at a security commit, which decide whether a limit was set below current exposure.

Each cover point is a ``cover property`` with a label that starts with ``cp_``. At the end of a run the testbench prints the hits of every point under ``Cover points (hits):`` and closes with ``Cover points hit: H of N``. A point that needs more lanes than the build has is printed as ``n/a in this build``. Under Verilator the same properties are counted by ``--coverage-user`` and go into the coverage data of ``make coverage``, whose summary keeps only the points of ``rtl/``.

The points that join an outcome to its arrival (``cp_lanes_exhaust_account``, ``cp_throttle_lanes``, ``cp_cancel_under_kill``) follow the outcome itself, not its cycle. Every whole order message waits on its lane with the group that its arrival cycle formed and the kill state of that cycle. When an outcome has left on ``ord_out`` or ``rej_out``, it is matched to the oldest waiting message of the lane that it repeats (beats 1 to 3 and the untouched fields of beat 0 for a reject). An outcome that backpressure delays therefore still counts. The match waits for the last beat because beat 0 alone does not tell apart two messages with the same type, session, account and instrument.

Test plan
---------

The table maps the features and rules of the specification to the tests that exercise them and to their cover points. Top-level tests are named as in ``dv/tests.mk`` and unit tests as in ``dv/unit.mk``. Every directed top-level test also runs on the large build as ``NAME_large`` (for example ``reasons_large``).

.. list-table::
   :header-rows: 1
   :widths: 28 30 18 24

   * - Feature or rule
     - Tests
     - Large build
     - Cover points
   * - Build parameters and identification registers
     - ``smoke``
     - ``smoke_large``
     -
   * - Stream framing, ``tkeep`` and ``tlast`` of outputs, beats back to back, outputs held under backpressure
     - every top-level test, ``backpressure``
     - ``random_large``
     - ``cp_ord_out_held``, ``cp_rej_out_held``
   * - Registered ports, no path from an input port to an output port through logic alone
     - ``make elab`` (both builds)
     -
     -
   * - A runt's ``tlast`` that comes too early, held until the fourth cycle after the previous arrival
     - ``malformed``, ``backpressure``, ``random``
     - ``malformed_large``
     - ``cp_tlast_paced``, ``cp_order_runt``
   * - ``ord_in_tready`` lowered only for egress room, a held runt and the hold before a fourth beat, report and market-data lanes never held
     - every top-level test (predicted on every cycle), ``backpressure``, ``random``, ``reset``
     - ``backpressure_large``, ``random_large``, ``throughput_large``
     - ``cp_ingress_backpressure``
   * - Order, cancel and replace inputs
     - every top-level test
     - ``random_large``
     - ``cp_order_new``, ``cp_order_cancel``, ``cp_order_replace``, ``cp_accept_new``, ``cp_accept_cancel``, ``cp_accept_replace``
   * - Malformed order messages (short, long, ``tkeep``) and field errors
     - ``malformed``, ``reasons``, ``random``
     - ``malformed_large``
     - ``cp_order_runt``, ``cp_order_long``, ``cp_order_bad_keep``, ``cp_order_bad_type``, ``cp_reject_malformed``, ``cp_reject_field``
   * - Reject message format and the lowest failing reason
     - ``reasons`` (each reason, and the pairs that test the order of reasons), ``malformed`` (beats not received sent as zero)
     - ``reasons_large``
     - ``cp_reject_*``, one per reason
   * - Cancels checked only for ``MALFORMED``, ``FIELD``, ``UNKNOWN_ORDER`` and ``PENDING``, passing the kill switch and the throttles
     - ``kill``, ``throttle``, ``reasons``
     - ``kill_large``
     - ``cp_cancel_under_kill``, ``cp_accept_cancel``
   * - Open-order table, duplicate IDs, lifecycle, ``PENDING``, ``MISMATCH``
     - ``reasons``, ``cancel_replace``, ``tb_mrg_oid``
     - ``same_id_large``
     - ``cp_reject_duplicate``, ``cp_reject_unknown_order``, ``cp_reject_mismatch``, ``cp_reject_pending``, ``cp_same_id_two_lanes``
   * - ``TABLE_FULL``
     - ``reasons``, ``tb_mrg_oid``
     - ``table_full_random``
     - ``cp_reject_table_full``
   * - Serial order and commit of all lanes, ``I = max(A + 2, I_prev + 1)``, commit in ``I + 9``
     - every top-level test (latency and outcomes), formal ``dec.push``
     - ``throughput_large``, ``random_large``, ``target_race_large``
     - ``cp_lanes_exhaust_account``, ``cp_target_race``
   * - Pass latency of 20 cycles, order per output, outputs of a lane independent
     - every top-level test, ``backpressure``, formal ``egress.prove``
     - ``throughput_large``
     - ``cp_ord_out_held``, ``cp_rej_out_held``
   * - Notional and collar, ``MAX_QTY``, ``MAX_NOTIONAL`` (also past 2^63)
     - ``reasons``, ``band_live``, ``md_corners``, formal ``band.prove``
     - ``reasons_large``
     - ``cp_reject_price_band``, ``cp_reject_max_qty``, ``cp_reject_max_notional``
   * - Exposure limits, replace reservations, risk-reducing replace under a lowered limit
     - ``exposure``, ``reports``, ``tick_change``, ``tb_mrg_expo``, formal ``expo.bmc_ci`` (``expo.bmc`` in sign-off)
     - ``throughput_large``
     - ``cp_reject_open_buy``, ``cp_reject_open_sell``, ``cp_reject_long``, ``cp_reject_short``, ``cp_limit_lowered_reject``, ``cp_lanes_exhaust_account``
   * - Execution reports: merge, expected and unexpected reports, releases, position with the recorded tick size
     - ``reports``, ``cancel_replace``, ``tick_change``, ``fill_in_pipeline``, ``release_position`` (releases without a fill leave the position), ``tb_mrg_oid``
     - ``report_lanes_large``
     - ``cp_report_*``, ``cp_report_in_pipeline``, ``cp_fill_in_pipeline``, ``cp_report_lanes_one_order``
   * - ``BUSY`` window from ``C - 8`` to ``C``
     - ``busy``, ``cancel_replace``, ``tb_mrg_oid``
     - ``busy_large``
     - ``cp_reject_busy``
   * - Session and account throttles
     - ``throttle``, ``reasons``
     - ``throttle_lanes_large``
     - ``cp_reject_thr_session``, ``cp_reject_thr_account``, ``cp_throttle_lanes``
   * - Kill switch from ``kill_i`` and ``CTRL.KILL``
     - ``kill``, ``reasons``, ``random``
     - ``random_large``
     - ``cp_reject_kill``, ``cp_kill_rise_beat0`` to ``3``, ``cp_kill_fall_beat0`` to ``3``, ``cp_cancel_under_kill``
   * - Market-data inputs, malformed updates and the merge of lanes
     - ``md_corners``, ``malformed``, ``tb_mrg_vol_band``
     - ``md_lanes_large``
     - ``cp_md_trade``, ``cp_md_quote``, ``cp_md_malformed``, ``cp_md_lanes_one_instrument``
   * - Volatility warm-up, change to the weighted form at ``2^kw``, ``K`` changed during warm-up
     - ``warmup``, ``md_corners``, ``tb_mrg_vol_band``, ``vol_numpy``
     - ``tb_mrg_vol_band`` (two lanes)
     - ``cp_warmup_end_k4`` to ``cp_warmup_end_k10``
   * - Tick change saturated to 16 bits
     - ``md_corners``, ``random``, ``tb_mrg_vol_band``
     - ``random_large``
     - ``cp_trade_gap_up``, ``cp_trade_gap_down``
   * - Variance, square root, band width and clamps, band not valid before the first trade or quote
     - ``band_live``, ``md_corners``, ``reasons``, ``sweep``, ``tb_mrg_band_sqrt``, ``tb_mrg_vol_band``, ``vol_numpy``
     - ``md_corners_large``
     - ``cp_md_first_after_reset``, ``cp_md_instrument_first_trade``, ``cp_md_instrument_first_quote``
   * - Re-band sweep and ``STATUS.SWEEP_BUSY``
     - ``sweep``, ``tb_mrg_vol_band``
     - ``sweep_large``
     - ``cp_status_sweep_busy``
   * - Visibility of bands (``U + 34``), commits (``W + 3``) and reports (``R + 9``, ``R + 16``)
     - ``band_live``, ``kill``, ``exposure``, ``throttle``, ``reports``, ``fill_in_pipeline``, ``same_cycle``, ``cfg_commits``, ``md_commit_edge`` (an instrument commit against trades merged in ``W + 1`` to ``W + 5``), ``tb_mrg_expo``
     - ``commits_rate_large``
     - ``cp_order_trade_same_cycle``, ``cp_fill_in_pipeline``, ``cp_commit_instrument_traffic``, ``cp_commit_account_traffic``, ``cp_commit_class_traffic``, ``cp_commit_session_traffic``, ``cp_commits_back_to_back``
   * - Register map, field masks, ``SLVERR``, write address and data in either order, a read in the cycle of a write, indexes past the build's count
     - ``smoke``
     - ``smoke_large``
     - ``cp_axil_write_apart``, ``cp_axil_write_slverr``, ``cp_axil_read_slverr``
   * - Counters and the high-word snapshot
     - every top-level test (all counters compared with the model at the end, as of the cycle of each read), ``counters`` (malformed reports and market data), ``random``
     - ``counters_carry``
     - ``cp_counter_high_nonzero``
   * - Reset in mid-traffic, initialization, commits held through the initialization
     - ``reset``
     - ``reset_lanes_large``
     - ``cp_reset_mid_traffic``, ``cp_reset_mid_message``, ``cp_reset_outputs_pending``, ``cp_commit_during_init``
   * - Every port used in the first cycle after initialization
     - ``first_cycle``
     - ``reset_lanes_large``
     - ``cp_first_cycle_ord_in``, ``cp_first_cycle_rpt_in``, ``cp_first_cycle_md_in``, ``cp_first_cycle_axil``
   * - Throughput of four lanes at one order every four cycles
     -
     - ``throughput_large``
     -
   * - Registers started from random values
     - ``top_random_start_6`` (``random`` with a random start)
     -
     -

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Corner case
     - Tests
     - Cover point and what it requires
   * - An order and a trade on one instrument in the same cycle
     - ``same_cycle``
     - ``cp_order_trade_same_cycle``: the last beats of a new order or replace and of a well-formed trade on one instrument in one cycle
   * - A fill for an order still in the check pipeline
     - ``fill_in_pipeline``
     - ``cp_fill_in_pipeline``: a fill whose ID is that of a new order that arrived 1 to 19 cycles earlier, before its outcome
   * - Four lanes exhausting one account's limit in one cycle
     - ``throughput_large``, ``report_lanes_large``, ``commits_rate_large``
     - ``cp_lanes_exhaust_account``: last beats of a new order or replace on every lane in one cycle, all on one account, and at least one exposure reject among their outcomes, whenever it leaves
   * - A limit lowered below current exposure
     - ``exposure``, ``tb_mrg_expo``
     - ``cp_limit_lowered_reject``: an account commit that leaves an exposure above a limit, then an exposure reject on that account
   * - The first update after reset, with the variance undefined
     - ``md_corners``, ``reset``, ``tb_mrg_vol_band``
     - ``cp_md_first_after_reset``: the first well-formed market-data update after a reset. ``cp_md_instrument_first_trade`` and ``cp_md_instrument_first_quote``: an instrument's first update after a reset is a trade, or a quote.
   * - A price gap that saturates the 16-bit tick change
     - ``md_corners``, ``tb_mrg_vol_band``
     - ``cp_trade_gap_up``, ``cp_trade_gap_down``: a trade more than 32,767 ticks above or 32,768 below the instrument's last trade

Large-build directed cases
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - Cover point
   * - One client order ID on two lanes in one cycle
     - ``same_id_large``
     - ``cp_same_id_two_lanes``
   * - A cancel or replace on lanes 1 and 2 aimed at a new order on lane 0 in the same cycle
     - ``target_race_large``
     - ``cp_target_race``
   * - Four lanes on one throttle in one cycle, with a throttle reject among them
     - ``throttle_lanes_large``
     - ``cp_throttle_lanes``
   * - Both market-data lanes updating one instrument in one cycle
     - ``md_lanes_large``
     - ``cp_md_lanes_one_instrument``
   * - All four report lanes reporting on one order in one cycle
     - ``report_lanes_large``
     - ``cp_report_lanes_one_order``
   * - Reset in mid-traffic
     - ``reset_lanes_large``
     - ``cp_reset_mid_traffic``, ``cp_reset_mid_message``, ``cp_reset_outputs_pending``
   * - Commits at the full rate of the register port under traffic
     - ``commits_rate_large``
     - ``cp_commits_back_to_back``

Multi-leg tests
~~~~~~~~~~~~~~~

The group tests are in ``dv/tb/tb_mrg_tests_legs.svh``. Each runs on the small build and again as ``NAME_large``, except ``legs_lanes_large`` and ``legs_throughput_large``, which need four lanes.

The stimulus is a group object with its legs as messages, the framing of each leg (beats, ``tkeep``) and the submitted messages, from which the outcomes are found. ``group_of`` builds ``n`` legs with one session, account and ID, ``set_leg`` sets a leg's side, instrument, price and quantity with fresh user data, and ``add_message`` puts any message among the legs. ``send_group`` sends them back to back on a lane, from a given cycle and with a given number of idle cycles between messages, so that the arrival of every leg is known in advance. A broken sequence is built by replacing or changing one message, and a stray leg by sending a leg with an index other than 0 on an idle lane. ``leg_report`` sends a report with the leg index in beat 0. In the random tests the strategy engine starts a group in ``pct_group`` percent of its messages and breaks ``pct_group_break`` percent of them, and the TCP engine acknowledges, fills leg by leg (partial, overfilled, full, short full and on done or missing legs), cancels and rejects groups.

Every directed group case states its outcome per the specification. ``expect_group`` checks the reason of every leg and that the legs are outcomes 0 to ``n - 1`` of one unit on one output, with outcome ``i`` due at ``A + 20 + 4i`` and ``A`` the planned arrival of the last leg or of the timeout. The release tests compare the model's open buy, open sell and position with the specification's arithmetic after every report, then place orders exactly at the limits that the releases left, so that the design's exposure is checked through its outcomes. ``LEG_FREE`` and ``STATUS.GROUP_OPEN`` are read at planned cycles and compared with the model and with the cycle rules. The group tests also read ``REJECT_21`` to ``REJECT_23`` in the final counter check.

.. list-table::
   :header-rows: 1
   :widths: 28 30 18 24

   * - Feature or rule
     - Tests
     - Large build
     - Cover points
   * - ``VERSION``, ``LEG_RECORDS``, ``LEG_TIMEOUT`` (reset, mask, values below 4), ``LEG_FREE`` around a commit and at ``R + 11`` and ``R + 13`` of a freeing report, ``STATUS.GROUP_OPEN`` from the cycle after leg 0 to the last leg
     - ``legs_registers``
     - ``legs_registers_large``
     -
   * - Groups of two to four legs in band, one leg out of band on one of four instruments
     - ``legs_band``
     - ``legs_band_large``
     - ``cp_order_leg``, ``cp_accept_leg``
   * - Every lane check failing on one leg alone, framing faults that keep the sequence, lowest reason among legs and group checks, ``DUPLICATE`` both ways, totals past 2^63, ``n`` tokens from an empty burst, exposure on each side, ``TABLE_FULL``, a lone leg 0 with a bad count, a stray leg
     - ``legs_reasons``
     - ``legs_reasons_large``
     - ``cp_reject_leg_sequence``, ``cp_reject_group_replace``
   * - Fills of single legs, overfills and short full fills, fills on done and missing legs, releases and position, orders at the limits left
     - ``legs_release``
     - ``legs_release_large``
     - ``cp_legs_release``
   * - Cancel of a partly filled group, ``PENDING``, ``GROUP_REPLACE``, rejected new and cancel requests, reports before and in the group's commit, a cancel that commits before the group
     - ``legs_reports``
     - ``legs_reports_large``
     - ``cp_reject_group_replace``
   * - Every way to break a sequence at leg 1 and at leg 2, the legs left over as strays, ``GRP_BROKEN``
     - ``legs_sequence``
     - ``legs_sequence_large``
     - ``cp_reject_leg_sequence``
   * - Timeout one cycle before, in and after the expiry cycle, the count restarted by each leg, values below 4, a write while a group is open, ``ord_in_tready`` low between legs for egress room, a timeout whose reject waits for ``rej_out``
     - ``legs_timeout_backpressure``
     - ``legs_timeout_backpressure_large``
     - ``cp_legs_timeout_backpressure``
   * - Runts and long messages right after groups, broken units and timeouts, the runts held until ``A + 4k`` and the long messages waiting at their fourth beat, on every lane at once
     - ``legs_pacing``
     - ``legs_pacing_large``
     - ``cp_legs_pacing``
   * - A four-beat new order sent at once behind groups of two, three and four legs, a broken unit of three and timeouts of one and three legs, on every lane at once, each new order arriving with its own ``tlast`` in ``A + 4k`` and every outcome leaving ``20 + 4i`` cycles after the unit's closing ``tlast`` at the port
     - ``legs_next_latency``
     - ``legs_next_latency_large``
     -
   * - Every leg record taken, ``GROUP_FULL``, a record freed for commits in ``R + 11`` and ``R + 12``, recovery, four lanes completing groups in one cycle with two records left
     - ``legs_free_list``
     - ``legs_free_list_large``
     - ``cp_reject_group_full``, ``cp_legs_free_list``
   * - Kill state at each leg's arrival, between arrivals, under a lower reason and in a broken sequence, ``CTRL.KILL`` between legs
     - ``legs_kill``
     - ``legs_kill_large``
     - ``cp_reject_kill``
   * - Reset with legs held and a leg part way in, accesses and a leg 0 in the first cycle after the initialization
     - ``legs_reset``
     - ``legs_reset_large``
     - ``cp_reset_mid_message``, ``cp_first_cycle_ord_in``
   * - Session and account buckets at their limit with groups of two to four legs among single orders, each outcome computed from the bucket
     - ``legs_throttle``
     - ``legs_throttle_large``
     - ``cp_legs_throttle``
   * - A group and single orders on one account, two groups with one ID, and four groups completing in one cycle
     -
     - ``legs_lanes_large``
     - ``cp_legs_lanes_account``, ``cp_same_id_two_lanes``, ``cp_legs_free_list``
   * - Each of the twelve lane checks (``FIELD`` three ways, ``KILL``, ``INSTRUMENT``, ``RESTRICTED``, ``PRICE_BAND`` above, below and without a band, ``MAX_QTY``, ``MAX_NOTIONAL``, ``MALFORMED``) failing on one leg alone, at every position of groups of two to four legs on four instruments, and ``FIELD`` for the account
     - ``legs_leg_checks``
     - ``legs_leg_checks_large``
     -
   * - Every release of a fill or a cancel, probed with orders at the open-buy and open-sell limits it leaves: overfills, short full fills, fills on done and missing legs, a group closed by a full fill at zero, and a four-leg group cancelled with legs partly filled, one done and one overfilled
     - ``legs_release_limits``
     - ``legs_release_limits_large``
     - ``cp_legs_release``
   * - A replace of a group: every lane check ranked above ``GROUP_REPLACE``, no ``MISMATCH``, exposure or ``BUSY`` check, one token checked and none taken from a session or an account bucket, the group unchanged after it (a fill applies, replaced and rejected-replace reports are unexpected, the open buy probed at its limit), a closed group's ID unknown, and on four lanes a replace one cycle before and in the cycle of the last leg
     - ``legs_group_replace``
     - ``legs_group_replace_large``
     - ``cp_reject_group_replace``
   * - Fills committing from ``C - 3`` to ``C + 3`` of the group's commit, and on the large build fills on all four report lanes in one cycle committing from ``C - 1`` to ``C + 2``, with ``RPT_UNKNOWN`` and ``RPT_APPLIED`` read from the design after each case
     - ``legs_report_commit``
     - ``legs_report_commit_large``
     -
   * - Reports arriving from ``A - 3`` to ``A + 10`` of the last message of a group or order that opens under their ID (acknowledged, partial fill, full fill of a leg, cancelled and rejected new), with the ID fresh, left by a group or by a single order, the cancel of the old occupant committing from ``C - 6`` to ``C + 1``, and output backpressure off and then on. After each case the report counters and ``LEG_FREE`` are read from the design, both legs' securities are read with ``SEC_READ``, and orders at the long and short limits probe the account's open buy, open sell and position. On the small build's one report lane, only cancels at least four cycles from the race report are sent.
     - ``legs_report_race``
     - ``legs_report_race_large``
     -
   * - Thirteen ways to break a four-leg group at legs 1, 2 and 3, each stray that follows at its planned arrival, strays of every index on an idle lane, and the fields that a leg may change freely
     - ``legs_sequence_four``
     - ``legs_sequence_four_large``
     - ``cp_reject_leg_sequence``
   * - Timeouts of one to three held legs at ``LEG_TIMEOUT`` 0, 4, 5 and 37 with every output ready, each reject's first beat seen on ``rej_out`` at ``E + 20 + 4i``
     - ``legs_timeout_exact``
     - ``legs_timeout_exact_large``
     -
   * - A lone leg's timeout paused while the lane holds ``ord_in_tready`` low for egress room, with the expiry counted from the port's ready cycles and the reject seen on ``rej_out`` at ``E + 20``
     - ``legs_timeout_paused``
     - ``legs_timeout_paused_large``
     - ``cp_legs_timeout_backpressure``
   * - ``kill_i`` at leg 1 or leg 2 of four alone, ``kill_i`` in every cycle of a group but its arrivals, and ``CTRL.KILL`` set in ``W`` and cleared in ``W + 12`` with leg 1 in ``W + 2``, ``W + 3``, ``W + 14`` and ``W + 15``
     - ``legs_kill_middle``
     - ``legs_kill_middle_large``
     - ``cp_reject_kill``
   * - ``GROUP_FULL`` below ``OPEN_BUY``, ``DUPLICATE``, ``THR_SESSION`` and ``PRICE_BAND``, taking no token and reserving nothing, a record freed by the full fill that closes a group for commits in ``R + 11`` and ``R + 12``, and ``LEG_FREE`` through the recovery
     - ``legs_group_full``
     - ``legs_group_full_large``
     - ``cp_reject_group_full``
   * - Reset with three records taken, four group outcomes held on ``ord_out`` and two legs held, then a ``LEG_FREE`` read, a ``LEG_TIMEOUT`` write and a leg 0 in the first cycle, and ``STATUS`` in the next
     - ``legs_reset_records``
     - ``legs_reset_records_large``
     - ``cp_reset_outputs_pending``
   * - Groups, broken groups, cancels, replaces, reports and market data under random output backpressure
     - ``legs_random`` (seeds 1 and 2)
     - ``legs_random_large``
     - every multi-leg point
   * - Throughput with groups, the latency of every outcome at ``A + 20 + 4i`` and the ingress hold that groups cause
     - ``legs_rate``
     - ``legs_throughput_large``, ``legs_rate_large``
     -
   * - ``LEG_FREE`` and ``STATUS`` read in pairs from the first cycle after reset to after ``INIT_DONE``, each ``LEG_FREE`` read checked against the ``INIT_DONE`` reads around it (0 while clear, the build's count once set)
     - ``legs_init``
     - ``legs_init_large``
     -
   * - Two stray legs on an idle lane, with ``ORD_REJECTED``, ``GRP_BROKEN`` and ``REJECT_21`` read over the register port before and after (2 each) and ``GRP_REJECTED`` and ``GRP_TIMEOUT`` unchanged
     - ``legs_stray``
     - ``legs_stray_large``
     - ``cp_reject_leg_sequence``

The five findings on multi-leg orders in the design review each have a test of the same name and a cover point. ``cp_legs_pacing`` needs ``ord_in_tready`` low for four cycles with both outputs ready, after a runt's ``tlast`` or before a fourth beat, which only a unit of several outcomes causes. ``cp_legs_release`` needs a partial fill above a leg's remainder or a full fill below it. ``cp_legs_timeout_backpressure`` needs ``ord_in_tready`` low at a boundary between two legs of an open group while an output holds a message. ``cp_legs_throttle`` needs a leg rejected with ``THR_SESSION`` or ``THR_ACCOUNT``. ``cp_legs_free_list`` needs the last legs of groups on all four lanes in one cycle. ``cp_legs_lanes_account`` needs the last beats of a new order, replace or leg on every lane in one cycle, all on one account and at least one of them a leg, and an exposure reject among their outcomes. ``cp_lanes_exhaust_account`` counts new orders and replaces only, so a group does not reach it.

Several of the newer tests check that their case happened beyond the model's outcome. ``cover_expect`` fails a test whose cover point was not hit during it, ``counter_read_expect`` reads a counter from the design and compares it with the model in the cycle of the read, and ``reject_cycle`` finds the first cycle in which ``rej_out`` presents a given reject. Every run that scores a group prints the latency of each outcome from its unit's arrival, by outcome index, under ``Latency from the unit's arrival``.

Required multi-leg cases
~~~~~~~~~~~~~~~~~~~~~~~~

The table maps each case that multi-leg orders must be tested for to the tests that cover it on each build. Every test named here is scored by the model on every output and checks ``ord_in_tready`` on every cycle. Tests that hold an output low (``legs_timeout_backpressure``, ``legs_timeout_paused``, ``legs_reset_records`` and ``legs_random``) check each outcome's first beat only as no earlier than ``A + 20``, so ``legs_timeout_paused`` finds its reject's cycle at ``rej_out`` itself. The last column says how the test shows that the case was reached, beyond the model's outcome for each message. A cover point marked required fails its test when the test did not hit it. Cases 3, 4, 5 and 13 need several order lanes, so they run on the large build only.

.. list-table::
   :header-rows: 1
   :widths: 4 26 22 22 26

   * - No.
     - Case
     - Small build
     - Large build
     - Case reached
   * - 1
     - Legs in band on three instruments and out of band on the fourth, the group rejected whole
     - ``legs_band``, ``legs_leg_checks``
     - ``legs_band_large``, ``legs_leg_checks_large``
     - ``PRICE_BAND`` on every leg at the planned unit arrival (``legs_leg_checks``)
   * - 2
     - Every per-leg check failing alone
     - ``legs_leg_checks``, ``legs_reasons``, ``legs_kill``
     - ``legs_leg_checks_large``, ``legs_reasons_large``, ``legs_kill_large``
     - The reason of every leg at the planned unit arrival, at every leg position, and at least 100 cases run
   * - 3
     - A group and single orders from other lanes on one account in one cycle exhausting its limit
     - not applicable
     - ``legs_lanes_large``
     - ``cp_legs_lanes_account``, and the reason of each lane in lane order
   * - 4
     - Groups on all four lanes completing in one cycle
     - not applicable
     - ``legs_lanes_large``, ``legs_free_list_large``
     - ``cp_legs_free_list``, and the unit arrival of each lane
   * - 5
     - Two groups with one ID on two lanes
     - not applicable
     - ``legs_lanes_large``
     - ``cp_same_id_two_lanes``, and the unit arrival of each group
   * - 6
     - Fills of single legs, with overfills and short full fills
     - ``legs_release``, ``legs_release_limits``
     - ``legs_release_large``, ``legs_release_limits_large``
     - ``cp_legs_release`` (required by ``legs_release_limits``), and orders at the open-buy and open-sell limits after every report
   * - 7
     - A cancel of a group with legs partly filled
     - ``legs_reports``, ``legs_release_limits``
     - ``legs_reports_large``, ``legs_release_limits_large``
     - Orders at both limits after the cancel and after the cancelled report
   * - 8
     - A replace of a group
     - ``legs_group_replace``, ``legs_reasons``, ``legs_reports``
     - ``legs_group_replace_large``, ``legs_reasons_large``, ``legs_reports_large``
     - ``cp_reject_group_replace`` (required), counters read from the design, and the open buy at its limit
   * - 9
     - Reports for a group before its commit
     - ``legs_report_commit``, ``legs_reports``
     - ``legs_report_commit_large``, ``legs_reports_large``
     - ``RPT_UNKNOWN`` and ``RPT_APPLIED`` read from the design after every case
   * - 10
     - Sequence errors of every kind
     - ``legs_sequence``, ``legs_sequence_four``, ``legs_reasons``
     - ``legs_sequence_large``, ``legs_sequence_four_large``, ``legs_reasons_large``
     - ``cp_reject_leg_sequence`` (required), the planned arrival of every broken unit and stray, and ``GRP_BROKEN`` read from the design
   * - 11
     - The timeout with and without output backpressure
     - ``legs_timeout_backpressure``, ``legs_timeout_exact``, ``legs_timeout_paused``
     - the same tests with ``_large``
     - ``cp_legs_timeout_backpressure`` (required), not-ready cycles counted during the hold, and each reject's first beat seen on ``rej_out`` at ``E + 20 + 4i``
   * - 12
     - Runts, short messages and well-formed messages right after groups
     - ``legs_pacing``, ``legs_next_latency``
     - ``legs_pacing_large``, ``legs_next_latency_large``
     - ``cp_legs_pacing``, every following message's arrival at ``A + 4k``, the lane cycles waited at the fourth beat, and the port latency checked on every outcome (``legs_next_latency``)
   * - 13
     - Sequence units and timeouts on every lane at once
     - not applicable
     - ``legs_pacing_large``
     - The planned expiry on each of the four lanes, and the arrival of the runt behind it
   * - 14
     - ``GROUP_FULL`` and its recovery
     - ``legs_free_list``, ``legs_group_full``
     - ``legs_free_list_large``, ``legs_group_full_large``
     - ``cp_reject_group_full`` (required by ``legs_group_full``), and ``LEG_FREE`` read at planned cycles
   * - 15
     - A kill at a middle leg's arrival
     - ``legs_kill``, ``legs_kill_middle``
     - ``legs_kill_large``, ``legs_kill_middle_large``
     - ``cp_reject_kill`` (required), and the ``CTRL.KILL`` writes found in their planned cycles
   * - 16
     - Reset in the middle of a group, and an access in the first cycle after it
     - ``legs_reset``, ``legs_reset_records``
     - ``legs_reset_large``, ``legs_reset_records_large``
     - ``cp_reset_mid_message``, ``cp_reset_outputs_pending`` (required), and every access accepted in its planned cycle
   * - 17
     - Throttles at their limit with groups
     - ``legs_throttle``
     - ``legs_throttle_large``
     - ``cp_legs_throttle``, and at least ten rounds within a cycle of the bucket's edge with both outcomes seen
   * - 18
     - A seeded random test of groups of two to four legs among single orders, cancels, replaces, reports and market data under random output backpressure
     - ``legs_random`` (seeds 1 and 2)
     - ``legs_random_large``
     - Groups accepted and broken, and the egress buffers left short of room at least once
   * - 19
     - A throughput run with groups, with the latency of every outcome from ``A`` and the ingress hold that groups cause, beside the 200,000-order single-order run
     - ``legs_rate``
     - ``legs_throughput_large``, ``legs_rate_large``, ``throughput_large``
     - Every outcome index 0 to 3 seen at ``A + 20 + 4i`` and at no other latency (``legs_rate``)
   * - 20
     - Findings 20 to 24 of the design review, each with its test and a cover point
     - ``legs_pacing``, ``legs_release``, ``legs_timeout_backpressure``, ``legs_throttle``, ``legs_free_list``
     - the same tests with ``_large``
     - ``cp_legs_pacing``, ``cp_legs_release``, ``cp_legs_timeout_backpressure``, ``cp_legs_throttle``, ``cp_legs_free_list`` (large build only)

Positions tests
~~~~~~~~~~~~~~~

The share tests are in ``dv/tb/tb_mrg_tests_pos.svh``. ``pos_venues``, ``pos_groups``, ``pos_race``, ``pos_review``, ``pos_random``, ``pos_limit_lowered``, ``pos_saturation``, ``pos_reset``, ``pos_read`` and ``pos_outside`` run on both builds, and ``pos_lanes_large`` and ``pos_throughput_large`` on the large build only.

A directed test lists each security on two or more instruments (its venues), each with a tick size of 1 and a band around the price of 1,000 (``venue``). ``config_sec_limits`` commits a security's limits, ``config_security`` moves an instrument to another security, and ``send_outside_fill`` sends an outside fill on a given report lane in a given cycle. Every directed order and group states its outcome per the specification. ``share_check`` compares the model's position, open buy and open sell of a security with the values that the case works out from the specification, and fails with an ``intent`` error where they differ. It then reads the design's totals with ``sec_snapshot``, which writes ``SEC_INDEX`` and ``SEC_READ``, reads the six snapshot registers right after the write response and compares them with ``mrg_model_sec_snapshot`` at the write's ``W``. Every run that reads shares prints its reads by ``W - T``. In the random tests the TCP engine also sends outside fills on the traded instruments (``per_mille_outside``), and for ``pct_race`` percent of the accepted replaces it sends a partial fill in the cycle of the replaced report. On the large build the two then go to different report lanes, and on the small build the fill goes ahead of the replaced report on the one lane.

.. list-table::
   :header-rows: 1
   :widths: 28 30 18 24

   * - Feature or rule
     - Tests
     - Large build
     - Cover points
   * - Buys and sells of one security on two venues against its maximum long and short, at the limit and one share past it, a fill and an outside fill that move the position, a cancel that releases, a third listing written as ``s + SECURITIES``, and a security whose ``ENABLE`` is clear keeping its totals until it is set
     - ``pos_venues``
     - ``pos_venues_large``
     - ``cp_reject_position_long``, ``cp_reject_position_short``, ``cp_outside_applied``
   * - Legs of a group on one security summed per side, a buy and a sell leg each checked on its own side, ``POSITION_LONG`` when both sides fail, four legs on four securities each at its limit, fills of every leg with every security read after each, and one cancelled report releasing all four legs
     - ``pos_groups``
     - ``pos_groups_large``
     - ``cp_pos_group_one_security``, ``cp_pos_group_both_sides``
   * - Four lanes on the last shares of one security in one cycle, taken in lane order, a rejected lane that takes nothing, groups completing on four lanes in one cycle, and a group with single orders behind it
     -
     - ``pos_lanes_large``
     - ``cp_pos_lanes_security`` (required)
   * - Fills sent from 3 cycles before to 12 cycles after their order, dropped as unknown when they commit no later than the order and applied otherwise, an outside fill in the cycle of an order on its security, and cancelled reports, outside sells and a group's cancel seen at ``I = R + 16`` but not at ``R + 15``. On the large build, orders on four lanes around ``R + 16`` of one report, and outside fills on four report lanes in one cycle merged in lane order
     - ``pos_race``
     - ``pos_race_large``
     - ``cp_outside_order_same_cycle``, ``cp_fill_in_pipeline``
   * - Maximum long and short committed below the current totals: an increase and a replace up rejected, a replace at a lower price with the same quantity, a replace down, a sell that reduces the position and a cancel accepted
     - ``pos_limit_lowered``
     - ``pos_limit_lowered_large``
     - ``cp_pos_limit_lowered`` (required)
   * - Findings 25 to 29 of the design review (see below)
     - ``pos_review``
     - ``pos_review_large``
     - ``cp_replace_security_mismatch``, ``cp_sec_read_groups`` (both required), ``cp_outside_dropped``, ``cp_sec_read_after_response``
   * - An account's position saturated both ways by single outside fills, share positions past 32 bits both ways with limits at and one share past them, limits of ``2^63 - 1``, and start-of-day positions loaded as outside fills after a reset, with ``OUT_APPLIED`` read from the design
     - ``pos_saturation``
     - ``pos_saturation_large``
     - ``cp_outside_applied``
   * - Reset under traffic with shares open, ``SEC_READ`` and a snapshot read presented in the first cycle after reset and taken in the second, the read answered after the initialization with zero, every total zero after it, and limits committed right after the reset applied to the first orders
     - ``pos_reset``
     - ``pos_reset_large``
     -
   * - Share reads with an order commit at ``W - 4`` and ``W - 3`` and an outside fill merged at ``W - 21`` and ``W - 20``, each edge required, and reads of index ``SECURITIES`` and ``0xFFFF``, which return zero
     - ``pos_read``
     - ``pos_read_large``
     -
   * - Eight kinds of malformed outside fill (price 0, quantity 0, account or instrument out of range, instrument ``0xFFFF``, three and five beats, a wrong ``tkeep``), counted and leaving every position unchanged. Outside fills merged 0 to 6 cycles after commits that make an instrument valid and then not valid, with both edges of ``W <= R - 3`` required. On the large build, a malformed outside fill beside a full fill on another lane with orders at ``R + 15`` and ``R + 16``
     - ``pos_outside``
     - ``pos_outside_large``
     - ``cp_outside_malformed``
   * - Random traffic with limits set near the model's totals, instruments moved between securities, one security's limits switched on and off, share reads, outside fills, groups, broken groups, replaces racing fills, kills and output backpressure
     - ``pos_random`` (seeds 1 and 2)
     - ``pos_random_large``
     - ``cp_outside_applied``, ``cp_outside_dropped``, ``cp_reject_position_long``, ``cp_reject_position_short``
   * - Four lanes at one order every four cycles with every security checked, outside fills and busy report lanes
     -
     - ``pos_throughput_large``
     -

``pos_random`` fails with an ``intent`` error unless its traffic applied and dropped outside fills, rejected orders with both share reasons, accepted groups and moved an instrument, and unless output backpressure left the egress buffers short of room. ``pos_throughput_large`` runs 200,000 orders and fails if ``ord_in_tready`` fell for egress room or a held ``tlast``, if any outcome left at a latency other than 20 cycles, or if fewer than two orders were rejected for shares.

The five findings of the design review on positions are worked through in ``pos_review``, one task each, and every task prints its finding (``P1`` to ``P5``) as it starts:

* Finding 25: a buy of 100 replaced to 500 with a fill of 200 ahead of the replaced report, and a buy of 100 replaced to 50 that a fill of 30 and a full fill of 20 close, with the totals read after every report and the room left probed one share past and exactly.
* Finding 26: an instrument moved to another security with a buy open, replaces up and down rejected with ``MISMATCH``, the fill and the cancel released on the first security, an outside fill on the second, and the same after the move back.
* Finding 27: on the large build, an outside fill on an instrument that is not valid on report lane 0 and a full fill on lane 1 in the same cycle, with sells at ``I = R + 15`` and ``R + 16`` of the fill, then ``OUT_DROPPED``, ``OUT_APPLIED`` and ``RPT_MALFORMED`` read from the design. The small build has one report lane, so there the fill follows the outside fill four cycles later.
* Finding 28: a replace of a group on a security at its maximum long gets ``GROUP_REPLACE``. With both limits at zero, an order that fails each other reason keeps that reason, and the reject counters of ``POSITION_LONG``, ``POSITION_SHORT``, ``GROUP_REPLACE`` and ``GROUP_FULL`` are read from the design.
* Finding 29: 40 four-leg groups per lane with the TCP engine answering, and share reads back to back for as long as the lanes are busy, each scored at its ``W``. The test fails if fewer than ten reads fall during the groups.

The unit testbenches below were added for share limits. Each draws its stimulus from ``+SEED`` and runs in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Testbench
     - What it checks
   * - ``tb_mrg_pos``
     - ``mrg_pos`` against a bench reference that follows the timing of the specification (share terms in ``I + 2``, commit in ``I + 9``, amounts in ``R + 14``, reports seen from ``I = R + 16``, a share read counting ``C <= W - 4`` and ``R <= W - 21``), in three environments: the small build, four securities, and sixteen securities with 60-bit quantities. It covers the boundaries of both checks, ``ENABLE``, replaces and groups, two units at every spacing up to the commit distance, report visibility, reports back to back on one security, share reads during four-leg traffic with commits and reports at the edges of what they count, bursts of the widest quantities, positions at both saturation bounds, totals carried past 2^64, random traffic with a reset in the middle, and a read of every security at the end.
   * - ``tb_mrg_ref``, ``tb_mrg_ref_large``
     - ``mrg_ref`` under instrument and security limits commits, with order reads on every lane and reads of the report copy. Every response is compared with tables kept by the visibility rules (``A >= W + 3`` for orders, ``R >= W + 3`` for outside fills), with the security reduced modulo the build's count and a limits commit past the count changing nothing. The bench fails if too few reads fall one cycle before a commit is seen.
   * - ``tb_mrg_exec``, ``tb_mrg_exec_large``
     - The report path on one and on four report lanes, with reports, outside fills and malformed messages, a table result ten cycles after each merged report and a stub of the report copy. It checks the merge order, the instrument read of an outside fill in ``R + 1``, its counter event in ``R + 10`` and its amounts in ``R + 14``.
   * - ``tb_mrg_exec_amt``
     - ``pos_amt``, ``amt`` and ``grp_amt`` against the report table of the specification: fills that meet a pending replace (both cases of finding 25), replaced and rejected replaces both ways, group releases per leg, outside fills applied and dropped, then 20,000 random reports.
   * - ``tb_mrg_cfg``
     - The security registers with their masks, the 16 bits of ``INS_SECURITY``, the commit strobes, ``SEC_READ`` held until its snapshot at every response delay from five to ten cycles, past the count and during the initialization, the counters of outside fills and share rejects, and the snapshot cleared by reset.

``tb_mrg_oid``, ``tb_mrg_leg`` and ``tb_mrg_leg_lane`` also drive the share terms now. ``tb_mrg_oid`` checks the recorded security in every report result and the ``MISMATCH`` of a replace whose security changed, including replaces that commit one to nine cycles after their target. ``tb_mrg_leg`` checks the securities of the leg records, and ``tb_mrg_leg_lane`` the total of each leg of a group on its security and side.

``mrg_tb_cover`` holds these cover points for share limits:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - What it requires
   * - ``cp_reject_position_long``, ``cp_reject_position_short``
     - A reject with that reason on ``rej_out``
   * - ``cp_outside_applied``, ``cp_outside_dropped``
     - A well-formed outside fill on an instrument that is valid, or not valid, in the point's copy of the registers
   * - ``cp_outside_order_same_cycle``
     - The last beats of an outside fill and of a new order, replace or leg on the same security in one cycle
   * - ``cp_pos_group_one_security``, ``cp_pos_group_both_sides``
     - A group with two legs on one security, and with those legs on opposite sides
   * - ``cp_pos_lanes_security``
     - The last beats of a new order or replace on every lane in one cycle, all on one security, with a share reject among their outcomes as they leave (large build)
   * - ``cp_pos_limit_lowered``
     - A share reject on a security whose enabled limits were committed below the model's totals
   * - ``cp_sec_read_groups``
     - A ``SEC_READ`` write within 16 cycles of the last leg of a four-leg group
   * - ``cp_sec_read_after_response``
     - A read of a snapshot register taken within two cycles of a ``SEC_READ`` response
   * - ``cp_replace_security_mismatch``
     - A replace rejected with ``MISMATCH`` whose side, account and instrument are those of its target, so that only the recorded security differs
   * - ``cp_outside_malformed``
     - An outside fill counted as malformed
   * - ``cp_pos_fill_races_replaced``
     - A fill on one report lane in the cycle of the replaced report of its order on another (large build, required by ``pos_random_large``)

The exposure checker ``mrg_sva_expo``, bound into every top-level test, also checks the share tables of ``mrg_pos``. From shadows of the share table writes and of the open-order table it checks, for every security and side, that the reserved less the released totals over the four leg tables equal the sum of the share reservations of the open orders (``a_share_total``). That sum takes ``Ql``, or ``max(Ql, Qp)`` while a replace is pending, for a single order on its recorded security, and ``Qj`` for every leg of a group that is not done. The check is made at the first quiescent cycle after a change. ``a_share_flight`` checks the same in every cycle after the initialization, less the releases in flight, for the pairs that the cycle changed. A release is in flight from its report's table write to its released share write at the end of ``R + 17``. ``a_share_write`` requires a reserved share write to come with an order write and a released share write with a release due. At the end of a run the checker prints how many cycles it checked.

The formal ``share`` job (``dv/formal/mrg_fv_share.sby`` with the wrapper ``mrg_fv_share.sv``) reads the design of the exposure job with ``mrg_pos`` in place of ``mrg_expo`` and ``mrg_exec_amt`` presenting the share amounts, at small sizes with four securities. The wrapper drives new orders, replaces and cancels with free share terms (security, ``ENABLE`` and a small limit) and the reports of the exposure job. It checks the same equality as ``a_share_total`` at quiescent cycles (``a_share_open``), the same less the releases in flight in every cycle (``a_share_flight``), and that open entries keep the narrow quantities and securities that the sums rely on (``a_share_narrow``). The bounded tasks hold every ``ENABLE`` clear, so the share check itself is reached only by the cover task, which shows a reservation, a share reject, and a fill and a cancel that release shares. The group tasks add two-leg groups with a security per leg. Outside fills, positions and the share read are not in the job. ``dv/formal/README.rst`` (Share reservation) gives the depth of each task, the tasks that ``make formal`` runs and the results recorded for them.

Mutant draw 4 took its 24 rows (m71 to m94) from the lines added or changed for share limits, 13 of them in the share unit, and each row names the unit testbench of its file (``tb_mrg_pos``, ``tb_mrg_cfg``, ``tb_mrg_exec``, ``tb_mrg_exec_amt``, ``tb_mrg_ref``, ``tb_mrg_leg``, ``tb_mrg_leg_lane`` or ``tb_mrg_oid``). ``dv/mutants/README.rst`` (Draw 4) records the run of the rows committed in ``9b97c1a`` with ``make mutants MUTANT_ROWS="m71 ... m94"``: 21 rows were killed, m74 was proved equivalent by ``m74.eqy``, and m75 and m78 survived. m78 was then killed by a check of ``tb_mrg_leg`` on the securities of legs past the group's count, which ``doc/design.rst`` now defines as zero, and m75 was open until ``m75.sby`` proved it equivalent. It also records the rerun of the 38 earlier rows on the files that share limits changed, the eight rows of the first draw that came back as m95 to m102 (all killed), and the proofs of m08, m23, m49 and m75 that leave no row waived or open.

Runs of the share tests with the checkers bound are recorded in ``dv/formal/README.rst``. This guide gives no other results for share limits.

Limit-up and limit-down tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plan tests are in ``dv/tb/tb_mrg_tests_luld.svh``. ``luld_edges``, ``luld_race``, ``luld_states``, ``luld_band``, ``luld_reset``, ``luld_gap``, ``luld_class``, ``luld_malformed`` and ``luld_random`` run on both builds, and ``luld_throughput_large`` on the large build only.

The testbench pulls the model's plan writes with ``mrg_model_plan_write`` as it pulls band writes, and keeps the latest entry of every instrument with the cycle from which orders see it, so that a test can place orders at each edge. It also keeps the last 64 entries of each instrument, from which it finds the entry in force at any arrival. A plan write beyond the well-formed statuses seen on its instrument comes from a re-band operation. ``send_status`` builds a status with any state, count, ``P`` and edges on any market-data lane, with any number of beats or a broken ``tkeep``. ``config_class`` takes the auction fraction, step and minimum width and writes each auction register only when the class's value differs from the staged one, and ``config_instrument`` takes ``PLAN_REQUIRED``.

Every directed case states the entry it needs. ``status_case`` sends a status, waits until its entry is in force and compares the model's entry with the one that the case works out from the specification, including the collar arithmetic, and fails with an ``intent`` error where they differ. ``probe_plan`` then places orders at both edges of the entry in force and one tick beyond, buys and sells on each side, each with the reason that the latest band and the entry give. The plan classes 9 to 13 hold the band at 16,000,000 ticks, so the plan decides every probe near its edges.

.. list-table::
   :header-rows: 1
   :widths: 28 30 18 24

   * - Feature or rule
     - Tests
     - Large build
     - Cover points
   * - Published edges taken as they are (``[968, 1070]`` for 1,019 at 5%, where a computed edge would be a tick inside), a band of one price, a band from 0 and a band to ``2^32 - 1``, and collars for every count ``e`` from 0 to 7, halves rounded up (500.5, 535.5 and 499.5 ticks), ``a + e * s`` saturated at ``2^16 - 1``, a width below ``m``, ``P`` below the width, and ``P`` near and at ``2^32 - 1``, with orders at each edge and one tick beyond
     - ``luld_edges``
     - ``luld_edges_large``
     - ``cp_reject_limit_up``, ``cp_reject_limit_down``, ``cp_plan_continuous_check``, ``cp_plan_auction_check``
   * - A status and orders on its instrument in one cycle, orders at ``U + 33`` and ``U + 34`` after eight statuses of every state, with ``U = A + 2`` and the model's entry required from ``U + 34``. On the large build every lane takes an order in the round, and two statuses in one cycle on the two market-data lanes merge in lane order, probed at ``U + 33``, ``U + 34`` and ``U + 35``
     - ``luld_race``
     - ``luld_race_large``
     -
   * - ``NONE``, ``CONTINUOUS``, ``AUCTION`` with zero to two extensions, ``HALTED`` and ``CONTINUOUS`` again, with new orders, replaces, cancels and groups in each state, a group with a leg on a halted instrument and a leg above another instrument's collar (``HALTED``), legs above and below one collar (``LIMIT_UP``), and a leg on the halted instrument beside a leg outside the band (``PRICE_BAND``). Lower codes win over the plan reasons: ``INSTRUMENT``, ``RESTRICTED``, ``DUPLICATE`` and ``MAX_QTY`` on a halted instrument, and ``KILL`` and ``MAX_QTY`` above a high edge
     - ``luld_states``
     - ``luld_states_large``
     - ``cp_reject_halted``, ``cp_plan_none_check``, ``cp_plan_halted_check``
   * - Finding L1 of the design review: orders inside a 10% collar and outside the band of ``[990, 1010]`` in ``AUCTION`` get ``PRICE_BAND``, as does a group with such a leg, and a halted instrument gives ``PRICE_BAND`` outside the band and ``HALTED`` inside it
     - ``luld_band``
     - ``luld_band_large``
     -
   * - Finding L2: two resets in mid-traffic with instruments halted and in auction, ``HALTED`` for every instrument with ``PLAN_REQUIRED`` until its first status and no plan check without the flag, the flag set and cleared by instrument commits while the state stays ``UNKNOWN``, the first status seen at ``U + 34`` and not at ``U + 33``, and ``CLS_AUC_FRACTION`` and ``CLS_AUC_MIN`` accessed in the first cycle after reset and taken in the second
     - ``luld_reset``
     - ``luld_reset_large``
     - ``cp_plan_unknown_check``, ``cp_plan_unknown_required``
   * - Finding L3: late prints during an auction on every market-data lane, a halt and a trade in one cycle (halt first), a trade and the reopening status in one cycle (trade first), the reopening print, a trade and an auction in one cycle (trade first), and statuses and trades back to back. The model's gap flag and band half-width are compared with the specification after each step and the band is probed with orders at its edges. The small build has one market-data lane, so there the second message follows four cycles later
     - ``luld_gap``
     - ``luld_gap_large``
     - ``cp_gap_trade``, ``cp_gap_clear``, ``cp_status_trade_same_cycle`` (large build)
   * - Two class commits that change ``a``, ``s`` and ``m`` while 32 instruments spread over the whole range are in auction and statuses run at full rate on every market-data lane. Each instrument in auction must have its new collar from the model by ``W + 2 * instruments + 40``, and orders at its edges then see it. An instrument commit that moves an instrument in auction to another class re-collars it with that class's parameters
     - ``luld_class``
     - ``luld_class_large``
     - ``cp_reband_auction``
   * - Malformed statuses of one, two, three, five and six beats, ``tkeep`` broken on each beat, instrument at the count and ``0xFFFF``, states 0 and 5 to 15, counts 8 to 15 in ``AUCTION`` and above 7 in ``HALTED`` and ``CONTINUOUS``, ``AUCTION`` with ``P = 0``, ``CONTINUOUS`` with a zero high edge or a low edge above the high, and type ``0x33``, each moving ``MD_MALFORMED`` and (for type ``0x32``) ``ST_MALFORMED`` by one and leaving the entry as it was. Well-formed statuses whose unused fields would be malformed for another state move ``MD_APPLIED`` and ``ST_APPLIED``. Then random market data with malformed statuses
     - ``luld_malformed``
     - ``luld_malformed_large``
     - ``cp_status_malformed``, ``cp_md_status``
   * - Random orders, groups, reports, market data and statuses of every state, some malformed, with ``PLAN_REQUIRED`` on a third of the traded instruments and switched at random, auction parameters on every class and changed at random, and a quarter of the orders priced at or one tick past a plan edge
     - ``luld_random`` (seeds 1 and 2)
     - ``luld_random_large``
     - ``cp_reject_halted``, ``cp_reject_limit_up``, ``cp_reject_limit_down``, ``cp_reband_auction``
   * - Four lanes at one order every four cycles with one market-data message in ten a status
     -
     - ``luld_throughput_large``
     - ``cp_md_status``

The counter check at the end of every test reads ``ST_APPLIED``, ``ST_MALFORMED`` and ``REJECT_26`` to ``REJECT_28`` too. ``luld_random`` fails with an ``intent`` error unless its traffic rejected orders with each plan reason, re-collared an instrument in auction and dropped a malformed status. ``luld_throughput_large`` runs 200,000 orders and fails if ``ord_in_tready`` fell for egress room or a held ``tlast``, if any outcome left at a latency other than 20 cycles, if a plan reason never rejected an order, or if any status reached its plan entry more than 37 cycles after its last beat. It prints the statuses by that delay.

Each directed plan test except ``luld_race`` and ``luld_band`` fails with an ``intent`` error unless the points that its row names were hit after its set-up.

``luld_malformed`` reads a count above 7 as malformed in every state, following the list of malformed statuses in the specification, although the count is a field that ``CONTINUOUS`` and ``HALTED`` do not use.

``mrg_tb_cover`` holds these cover points for the plan. The points of the plan state at an order's check are cover properties of ``mrg_collar`` and the point of a re-band write in auction one of ``mrg_luld``, because the ports do not show the plan entry. ``mrg_tb_cover`` counts them from the same signals of those units, so that each test can require them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - What it requires
   * - ``cp_reject_halted``, ``cp_reject_limit_up``, ``cp_reject_limit_down``
     - A reject with that reason on ``rej_out``
   * - ``cp_md_status``, ``cp_status_malformed``
     - A well-formed status, and a market-data message of type ``0x32`` dropped as malformed
   * - ``cp_plan_unknown_check``, ``cp_plan_none_check``, ``cp_plan_continuous_check``, ``cp_plan_auction_check``, ``cp_plan_halted_check``
     - A whole new order, replace or leg whose plan entry in force at its arrival is in that state
   * - ``cp_plan_unknown_required``
     - The same in ``UNKNOWN`` on an instrument whose ``PLAN_REQUIRED`` flag the tests set
   * - ``cp_gap_trade``, ``cp_gap_clear``
     - A well-formed trade on an instrument whose last status in merge order was ``AUCTION`` or ``HALTED``, and a ``CONTINUOUS`` or ``NONE`` status that clears that gap
   * - ``cp_status_trade_same_cycle``
     - The last beats of a well-formed status and a trade on one instrument in one cycle (large build)
   * - ``cp_reband_auction``
     - A plan write of a re-band operation for an instrument in ``AUCTION``

Self-trade prevention tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The self-trade tests are in ``dv/tb/tb_mrg_tests_stp.svh``. Each directed case states the reason that the specification gives it and fails with an ``intent`` error where the model gives another. After each case the test compares the model's row of eight slots with the slot choice worked by hand and reads the design's snapshot registers with ``STP_READ`` against ``mrg_model_stp_snapshot``. At its end each directed test requires exactly the intended number of ``SELF_TRADE`` and ``STP_LEVELS`` outcomes, each random run requires both, and ``REJECT_29`` and ``REJECT_30`` are read from the design. ``config_account_stp`` commits an account with its groups and stages ``ACC_STP`` back to zero, because staging registers keep their values.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Cases
   * - ``stp_cross``
     - Crossings at the resting price and one tick either side, on both sides. Accounts of other groups and of group 0 never blocked. A group written as ``1 + G``.
   * - ``stp_replace``
     - A replace moved through the opposite side, the old price blocking until the replaced report, a replace reject after a partial fill, a full fill with a replace pending.
   * - ``stp_same_price``
     - Row 36: a replace at an unchanged price then a full fill, or a cancel, before the replaced report, the slot freed and claimed again.
   * - ``stp_removal``
     - Row 37: a cancel reject then a crossing order, a partial fill that removes nothing, a full fill of one leg that leaves the other leg's level, a fill of a done leg, a group cancel reject.
   * - ``stp_levels``
     - Row 35: the ninth level rejected with ``STP_LEVELS``, a level freed by a cancel and claimed again, leg 0 still finding room after single orders fill six slots, a leg whose own bank is full while others have room.
   * - ``stp_groups``
     - A leg crossing a resting order, two legs crossing each other (in a four-leg group too), groups rejected for ``PRICE_BAND``, ``DUPLICATE`` or ``MAX_QTY`` leaving no reference, a group cancel freeing every leg.
   * - ``stp_lanes_large``
     - Four lanes in one cycle on one instrument with lane order deciding, a rejected lane leaving no level, the last slots claimed from four lanes, groups on four lanes in one cycle.
   * - ``stp_distance``
     - Two commits on one instrument at every distance (0 to 12 on the large build, 4 to 12 on the small), crossing, claiming and joining, and on the large build groups on two lanes.
   * - ``stp_race``
     - Six kinds of report freeing the only crossing level, with the order at ``I = R + 15`` and ``R + 16``, spread over every lane, and on the large build four lanes in one cycle.
   * - ``stp_move``
     - Row 38: an account moved to another group and to group 0 with orders open, and one moved from group 0 into a group followed by a replace and its replaced report.
   * - ``stp_reset``
     - A reset in mid-traffic with levels live, ``STP_READ`` and a snapshot read in the first cycle after the reset, an ``ACC_COMMIT`` with groups during the initialization, every row empty afterwards.
   * - ``stp_read``
     - Snapshots zero after reset, a full row with counts above 1, freed slots reading zero, indexes at the count and ``0xFFFF``, commits at ``W - 4`` and ``W - 3`` and reports at ``W - 21`` and ``W - 20``.
   * - ``stp_random``
     - 10,000 orders with groups on most accounts, group moves, level reads, multi-leg orders, report races, kills and backpressure (seeds 1 and 2, and the large build).
   * - ``stp_throughput_large``
     - 200,000 orders on four lanes with groups on the accounts, full-rate reports and market data.
   * - ``stp_stress``
     - 20,000 orders crowded onto three instruments with bands of seven ticks, most accounts in three groups, 20% cancels, 30% replaces, 12% groups of legs, reports within 1 to 53 cycles racing the orders, group moves and moves to group 0 and back. It requires ``SELF_TRADE`` and ``STP_LEVELS`` outcomes and references joining a live slot, counted from the model's level rows in every cycle as a lower bound (seeds 1 and 2, and the large build). Seeds 1 to 6 and two seeds of the large build passed, with about 5,000 to 6,000 ``SELF_TRADE`` and 1,400 to 2,500 ``STP_LEVELS`` outcomes and 400 to 600 joins a run. About a third of the cancels and replaces are refused as unknown orders, because the fast reports close their orders first.

Every test but ``stp_lanes_large`` and ``stp_throughput_large`` runs on both builds.

Results
-------

With the testbench at interface version 1.1 and the single-order RTL, ``make -j3 tb`` over the 60 entries that ``TB_TESTS`` held before the group tests gave 60 passed and 0 failed, and ``throughput_large`` still took 200,000 orders in 200,036 cycles with every outcome at a latency of 20. The 29 group entries fail on that RTL as expected. Their intent checks agree with the model wherever the single-order RTL does not upset the lane sequence. That was seen in ``legs_release``, ``legs_reports``, ``legs_throttle`` and the timeouts of ``legs_timeout_backpressure`` as they stand, and in ``legs_reasons``, ``legs_band``, ``legs_kill`` and ``legs_reset`` in a run with 24 idle cycles added after every unit, a change that was not kept, because the single-order RTL does not hold the ``tlast`` that follows a group. ``make coverage`` has not been run with the new cover points.

With the multi-leg RTL integrated, ``make tb`` over the 89 entries of ``TB_TESTS`` first gave 85 passed and 4 failed, every single-order test among the passes. The unit testbenches ``tb_mrg_leg``, ``tb_mrg_leg_large``, ``tb_mrg_leg_lane``, ``tb_mrg_leg_top``, ``tb_mrg_thr``, ``tb_mrg_expo`` and ``tb_mrg_oid`` passed, as did ``top_random_start_6`` and the formal runs ``dec.push``, ``dec.cover`` and ``dec.cover4``. The other formal runs, the mutants and ``make coverage`` were not run on this version. Every output of the four failing runs matched the model, and each failure came from a test or model timing that the specification does not support:

* ``legs_reset`` and ``legs_reset_large`` read ``LEG_FREE`` before the commit of the four-leg group they had just sent, and ``legs_free_list_large`` read it before the commits of the groups that took the last two records. ``LEG_FREE`` is the state in the cycle in which the read is accepted, and a record is taken at the commit, so the design was right. These reads now come after the last commit.
* ``legs_throughput_large`` left a group open at the end of its traffic, which timed out during the final counter reads, and ``GRP_BROKEN`` was read before the timeout unit committed. A unit is counted at its commit, so the design's 0 was right, but the model had run its commits ahead and already counted the unit. The model now keeps each counter increment with the cycle in which it takes effect, and ``mrg_model_counter_at`` gives the value that a read accepted in a given cycle returns. Every counter read is compared with it at the cycle of its low word. The test also waits for every group to close before the drain, so that the timeout unit commits before the final reads.

After these changes, ``make -j4 tb`` gave 89 passed and 0 failed, and the model's own test passed.

After ``LEG_FREE`` was gated with ``INIT_DONE`` and the multi-leg assertions were added, ``make lint`` and ``make elab`` were clean, and ``tb_mrg_leg``, ``tb_mrg_leg_large``, ``tb_mrg_leg_lane`` and ``tb_mrg_leg_top`` passed. Seventeen top-level runs passed: ``smoke``, ``random``, ``legs_registers``, ``legs_random``, ``legs_reports``, ``legs_sequence``, ``legs_reset``, ``legs_init``, ``legs_stray``, ``legs_timeout_backpressure`` and ``legs_pacing`` on the small build, and ``smoke_large``, ``legs_random_large``, ``legs_registers_large``, ``legs_init_large``, ``legs_stray_large`` and ``legs_lanes_large``, each with seed 1. On the RTL before the gate, ``legs_init`` failed with ``LEG_FREE`` at 1,024 from cycle 1,056 while ``INIT_DONE`` was still clear in cycle 2,040. The other entries of ``TB_TESTS``, the formal runs, the mutants and ``make coverage`` were not run on this version.

The multi-leg tests were then audited against the required cases (see Required multi-leg cases), and 22 entries were added: eleven tests on both builds. ``make -j3 test TESTS="..." CHECKS=`` over all 111 entries of ``TB_TESTS`` gave 111 passed and 0 failed in 1,262 s, and all 106 cover points were hit in at least one of those runs. No new test found a fault in the design. The throughput figures of that run are in the table below.

With self-trade prevention integrated, ``make -j6 test`` over every entry gave 212 passed and 2 failed on the first run. All 28 self-trade entries and the three ``tb_mrg_stp`` runs passed, and the two failures were ``tb_mrg_leg`` and ``tb_mrg_leg_large``, whose testbench did not yet drive the new ports of ``mrg_oid``. With the leg testbenches completed, ``tb_mrg_leg``, ``tb_mrg_leg_large``, ``tb_mrg_leg_lane`` and ``tb_mrg_leg_top`` passed. ``stp_throughput_large`` took 200,000 orders in 200,001 cycles with every outcome at a latency of 20. ``make -j5 coverage`` on that tree gave 100% of line and branch points in ``mrg_stp`` (101 and 90) and 99.8% and 99.9% in total. Its cover-point check first failed, because the design's cover properties were counted per instance and the instances in ``tb_mrg_leg_top`` and in lanes that a test does not drive stay at zero. The report now counts a cover property of the design over every instance of its unit, and on the same data all 157 cover points were hit. ``make lint`` and ``make elab`` passed on both builds, and Verilator and slang passed on the reduced build ``mrg_pnr``.

.. list-table::
   :header-rows: 1

   * - Test
     - Messages
     - Cycles
     - Per cycle
     - Latency from the unit's arrival (outcome index: cycles)
     - Ingress hold past four cycles
   * - ``throughput_large``
     - 200,000
     - 200,036
     - 1.000
     - 0: 20 (every outcome)
     - none
   * - ``legs_throughput_large``
     - 40,000
     - 49,174
     - 0.813
     - 0: 20, 1: 24, 2: 28, 3: 32 (30,849, 4,588, 3,045 and 1,518 outcomes)
     - 36,600 lane cycles, 18.61% of the run
   * - ``legs_rate_large``
     - 20,000
     - 26,735
     - 0.748
     - 0: 20, 1: 24, 2: 28, 3: 32
     - 26,864 lane cycles, 25.12%
   * - ``legs_rate`` (one lane)
     - 20,000
     - 106,990
     - 0.187
     - 0: 20, 1: 24, 2: 28, 3: 32
     - 26,984 lane cycles, 25.22%

Under Verilator, the 22 new entries and ``legs_lanes_large`` passed with the models of ``make coverage`` built at ``COVERAGE_OPT=-O0`` instead of ``-O2``, to shorten the build (735 s small, 728 s large), and the cover points that they require were hit there too. The unit testbenches, the formal runs, the mutants and ``make coverage`` itself were not run on this version.

In the CI run of commit ``368bd42``, ``make coverage`` merged 158 unit and top-level runs under Verilator and all 120 cover points were hit, with the line and branch figures of the README. An earlier run, over 67 unit and top-level runs, hit all 95 cover points of its time. The small build has 89 points and the large build all 95. That run came before the large build's top-level tests moved to the behavioural memories and before ``cp_lanes_exhaust_account``, ``cp_throttle_lanes`` and ``cp_cancel_under_kill`` were tied to the outcome as it leaves.

The table below was recorded earlier, in one run of the 38 entries that ``TB_TESTS`` then held and of ``top_random_start_6`` in the simulator, where 94 of the 95 points were hit. It lists, for each point, the tests in which it was hit at least once. The large-build copies of the directed tests, ``counters_carry``, ``table_full_random``, ``counters``, ``md_commit_edge`` and ``release_position`` came later and are not in it. ``counters_carry`` hits ``cp_counter_high_nonzero``, the one point that was missing then.

Under Verilator with ``--coverage-user``, ``smoke``, ``malformed`` and ``malformed_large`` gave the same hits per point as the simulator for the same seed.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Tests that hit it
   * - ``cp_reject_malformed``
     - ``backpressure``, ``malformed``, ``malformed_large``, ``random``, ``random_large``, ``reasons`` and 3 more
   * - ``cp_reject_field``
     - ``kill``, ``malformed``, ``malformed_large``, ``random``, ``random_large``, ``reasons`` and 4 more
   * - ``cp_reject_kill``
     - ``kill``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_reject_instrument``
     - ``cfg_commits``, ``first_cycle``, ``random``, ``random_large``, ``reasons``, ``reset_lanes_large``, ``top_random_start_6``
   * - ``cp_reject_restricted``
     - ``cfg_commits``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_reject_duplicate``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 25 more
   * - ``cp_reject_unknown_order``
     - every test
   * - ``cp_reject_mismatch``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 21 more
   * - ``cp_reject_pending``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 24 more
   * - ``cp_reject_busy``
     - ``backpressure``, ``band_live``, ``busy``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large`` and 25 more
   * - ``cp_reject_price_band``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 25 more
   * - ``cp_reject_max_qty``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 25 more
   * - ``cp_reject_max_notional``
     - ``cfg_commits``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_reject_thr_session``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 25 more
   * - ``cp_reject_thr_account``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 25 more
   * - ``cp_reject_open_buy``
     - every test
   * - ``cp_reject_open_sell``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 25 more
   * - ``cp_reject_long``
     - ``backpressure``, ``band_live``, ``cfg_commits``, ``commits_rate_large``, ``exposure``, ``malformed`` and 3 more
   * - ``cp_reject_short``
     - ``backpressure``, ``cfg_commits``, ``exposure``, ``md_lanes_large``, ``random``, ``random_large`` and 6 more
   * - ``cp_reject_table_full``
     - ``reasons``, ``same_id_large``
   * - ``cp_accept_new``
     - every test
   * - ``cp_accept_cancel``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 25 more
   * - ``cp_accept_replace``
     - every test
   * - ``cp_order_new``
     - every test
   * - ``cp_order_cancel``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 25 more
   * - ``cp_order_replace``
     - every test
   * - ``cp_order_bad_type``
     - ``malformed``, ``malformed_large``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_order_runt``
     - ``backpressure``, ``malformed``, ``malformed_large``, ``random``, ``random_large``, ``reasons`` and 3 more
   * - ``cp_order_long``
     - ``backpressure``, ``malformed``, ``malformed_large``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_order_bad_keep``
     - ``backpressure``, ``malformed``, ``malformed_large``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_report_ack``
     - every test
   * - ``cp_report_partial``
     - ``backpressure``, ``band_live``, ``busy``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large`` and 25 more
   * - ``cp_report_full``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 24 more
   * - ``cp_report_cancelled``
     - every test
   * - ``cp_report_replaced``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 24 more
   * - ``cp_report_rejected_new``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 24 more
   * - ``cp_report_rejected_cancel``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 24 more
   * - ``cp_report_rejected_replace``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 24 more
   * - ``cp_report_malformed``
     - ``malformed``, ``malformed_large``, ``random``, ``random_large``, ``report_lanes_large``, ``reports``, ``reset_lanes_large``, ``top_random_start_6``
   * - ``cp_md_trade``
     - every test
   * - ``cp_md_quote``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 24 more
   * - ``cp_md_malformed``
     - ``malformed``, ``malformed_large``, ``md_corners``, ``md_lanes_large``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_md_first_after_reset``
     - every test
   * - ``cp_md_instrument_first_trade``
     - every test
   * - ``cp_md_instrument_first_quote``
     - ``md_corners``, ``reset_lanes_large``
   * - ``cp_trade_gap_up``
     - ``first_cycle``, ``md_corners``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_trade_gap_down``
     - ``md_corners``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_order_trade_same_cycle``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 23 more
   * - ``cp_fill_in_pipeline``
     - ``commits_rate_large``, ``exposure``, ``fill_in_pipeline``, ``kill``, ``malformed_large``, ``random`` and 5 more
   * - ``cp_report_in_pipeline``
     - ``backpressure``, ``busy``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 15 more
   * - ``cp_lanes_exhaust_account``
     - ``commits_rate_large``, ``report_lanes_large``, ``throughput_large``
   * - ``cp_limit_lowered_reject``
     - ``cfg_commits``, ``commits_rate_large``, ``exposure``, ``random``, ``random_large``
   * - ``cp_kill_rise_beat0``
     - ``kill``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_kill_rise_beat1``
     - ``kill``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_kill_rise_beat2``
     - ``kill``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_kill_rise_beat3``
     - ``kill``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_kill_fall_beat0``
     - ``kill``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_kill_fall_beat1``
     - ``kill``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_kill_fall_beat2``
     - ``kill``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_kill_fall_beat3``
     - ``kill``, ``random``, ``random_large``, ``reasons``, ``top_random_start_6``
   * - ``cp_cancel_under_kill``
     - ``kill``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_commit_instrument_traffic``
     - ``cfg_commits``, ``commits_rate_large``, ``random``, ``random_large``, ``reset_lanes_large``, ``tick_change``, ``top_random_start_6``
   * - ``cp_commit_account_traffic``
     - ``cfg_commits``, ``commits_rate_large``, ``exposure``, ``random``, ``random_large``, ``report_lanes_large`` and 6 more
   * - ``cp_commit_class_traffic``
     - ``cfg_commits``, ``commits_rate_large``, ``random``, ``random_large``, ``sweep``, ``top_random_start_6``
   * - ``cp_commit_session_traffic``
     - ``cfg_commits``, ``commits_rate_large``, ``random``, ``random_large``, ``throttle_lanes_large``, ``top_random_start_6``
   * - ``cp_commit_during_init``
     - ``reset``
   * - ``cp_commits_back_to_back``
     - ``commits_rate_large``, ``reset``
   * - ``cp_warmup_end_k4``
     - ``backpressure``, ``band_live``, ``cancel_replace``, ``cfg_commits``, ``commits_rate_large``, ``exposure`` and 24 more
   * - ``cp_warmup_end_k5``
     - ``warmup``
   * - ``cp_warmup_end_k6``
     - ``backpressure``, ``band_live``, ``cfg_commits``, ``commits_rate_large``, ``md_corners``, ``md_lanes_large`` and 7 more
   * - ``cp_warmup_end_k7``
     - ``warmup``
   * - ``cp_warmup_end_k8``
     - ``md_corners``, ``warmup``
   * - ``cp_warmup_end_k9``
     - ``warmup``
   * - ``cp_warmup_end_k10``
     - ``cfg_commits``, ``commits_rate_large``, ``random``, ``random_large``, ``throughput_large``, ``warmup``
   * - ``cp_reset_mid_traffic``
     - ``reset``, ``reset_lanes_large``
   * - ``cp_reset_mid_message``
     - ``reset``, ``reset_lanes_large``
   * - ``cp_reset_outputs_pending``
     - ``reset``, ``reset_lanes_large``
   * - ``cp_first_cycle_ord_in``
     - ``first_cycle``, ``reset_lanes_large``
   * - ``cp_first_cycle_rpt_in``
     - ``first_cycle``, ``reset_lanes_large``
   * - ``cp_first_cycle_md_in``
     - ``first_cycle``, ``reset_lanes_large``
   * - ``cp_first_cycle_axil``
     - ``first_cycle``, ``reset_lanes_large``
   * - ``cp_same_id_two_lanes``
     - ``same_id_large``, ``target_race_large``
   * - ``cp_target_race``
     - ``target_race_large``
   * - ``cp_throttle_lanes``
     - ``commits_rate_large``, ``md_lanes_large``, ``report_lanes_large``, ``reset_lanes_large``, ``same_id_large``, ``target_race_large``, ``throttle_lanes_large``, ``throughput_large``
   * - ``cp_md_lanes_one_instrument``
     - every test
   * - ``cp_report_lanes_one_order``
     - ``report_lanes_large``
   * - ``cp_ingress_backpressure``
     - ``backpressure``, ``random``, ``random_large``, ``reset``, ``top_random_start_6``
   * - ``cp_tlast_paced``
     - ``backpressure``, ``malformed``, ``malformed_large``, ``random``, ``random_large``, ``top_random_start_6``
   * - ``cp_ord_out_held``
     - ``backpressure``, ``random``, ``random_large``, ``reset``, ``top_random_start_6``
   * - ``cp_rej_out_held``
     - ``backpressure``, ``random``, ``random_large``, ``reset``, ``top_random_start_6``
   * - ``cp_axil_write_apart``
     - ``smoke``
   * - ``cp_axil_write_slverr``
     - ``smoke``
   * - ``cp_axil_read_slverr``
     - ``smoke``
   * - ``cp_status_sweep_busy``
     - ``kill``, ``sweep``
   * - ``cp_counter_high_nonzero``
     - none

Some points were hit only in directed tests, or not at all, in that earlier run. The table names them and the later tests that hit them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit in the earlier run
     - Also hit by
   * - ``cp_counter_high_nonzero``
     - none
     - ``counters_carry``
   * - ``cp_reject_table_full``
     - ``reasons`` and ``same_id_large``, never in random traffic
     - ``table_full_random``
   * - ``cp_commit_during_init``
     - ``reset``, small build only
     - ``reset_large``
   * - ``cp_target_race``, ``cp_report_lanes_one_order``
     - ``target_race_large`` and ``report_lanes_large`` only
     - no other test
