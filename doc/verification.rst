Verification
============

One bit-exact transaction-level model in Python with NumPy (``dv/model``)
is the reference for every test. It was written from the Decoding rules and
the Interface specification, without the RTL. The decode function follows
the fixed-point rules exactly, and the slot model on top of it turns
descriptors and demodulator packets into records. The testbenches are
module-based SystemVerilog with tasks and bus-functional models, and they
compare every record field that the specification fixes. A field that
depends on timing (the cycle count, or ``ok`` against ``late`` at a deadline
boundary) is checked by the rule that must hold instead.

py3gpp 0.6.0 supplies every 3GPP table and bit order, but it covers less
than the block needs: its encoder fixes N at 2^n_max, its rate matcher
handles only E of N or more without the coded-bit interleaver, it has no
parity-check bits, and its decoder is plain SC with the list size ignored.
The model therefore implements N selection, puncturing, shortening,
parity-check bits and the coded-bit interleaver itself and is checked
against py3gpp on every case py3gpp covers. Its floating-point CRC-aided
list-8 decoder is the error-rate peer and is checked at list size 1 against
py3gpp's SC decoder.

Levels of test
--------------

.. list-table::
   :header-rows: 1

   * - Level
     - Where
     - What it checks
   * - Model
     - ``dv/model/tests``
     - model against py3gpp, table checks, noiseless sweep, float against
       fixed point, slot model rules
   * - Unit
     - ``dv/unit/*``
     - FIFO and RAM wrappers, constructor tables, rate recovery buffers,
       sorter, engine arbiter, CRC unit, path memory, host registers and
       rings, gather
       accept and drop rules, sequencer ordering, result writer
   * - Decoder core
     - ``dv/core``
     - the model's core cases through ``rsl_dec_core``, bit-exact on
       status, RNTI mask, metric and payload, with aborts and two frames
   * - Top level
     - ``dv/tb``
     - descriptors to records through ``rsl_top`` with BFMs on every port,
       backpressure, errors, resets and the cycle targets

At the top level, ``top_release_in_flight`` starts a 9-beat packet for a
held region at every cycle from 16 cycles before to 12 cycles after the
completion of the ``RES_CONS`` write that lets the holder's ``slot_done``
out of a full result ring. A packet of the holder's tag must be stored at every offset, and one
of the next slot's tag must be dropped while the region is held and stored
once it is free, with both outcomes allowed where the write and the
record's AW handshake leave the order of release and first beat open.

Every test runs on fixed seeds with assertions on, in the simulator (``make
test``) and in Verilator (``make test SIM=verilator``). A test that fails
stays in ``dv/tests.list``. It is also listed with its reason in
``dv/known_issues.list``, which keeps it from failing CI.

Verilator's seed option (``+verilator+seed+``) did not reach the random
stimulus of the sequencer testbench, so every seed of a ``tb_seq`` test ran
the same program there (seeds 1 to 5 of ``seq_order`` gave the same 103
descriptors). In Verilator 5.052 a call of ``$random`` with a seed
variable, which the testbench makes for the slot modes, seeds the
generator that ``$urandom`` draws from when the process has none of its
own. The testbench therefore gives its stimulus process a generator seeded
from the option. The two simulators still draw different programs for one
seed. No other testbench calls ``$random`` with a seed variable, and
``tb_writer`` gets a different program for each seed.

Most tests start from unknown register values, so a check must fail when a
design value has unknown bits. A plain ``!=`` inside an ``if`` does not,
because the comparison is unknown and the ``if`` is not taken. We therefore
compare design values with ``!==`` (or ``===`` where equality passes), test
``$isunknown`` before a value is cast to ``int`` or used as an index, and
keep captured outputs in four-state variables. The bus models and benches
also fail on an unknown valid or ready. Three deliberate test bugs of
``dv/mutants/mutants.tsv`` leave a value unknown after reset: m201 a
register read field (``top_dedup_rnti``), m202 the counts of a ``slot_done``
record (``top_review_expiry_job``, and ``top_review_expiry_job_fast`` in a
run of the mutant against it) and m203 an uplink byte
(``top_uci_mix``). The benches before this rule let m202 pass. They caught
m201 only through the RTL's own read-data assertion (``a_known_read`` in
``rsl_host_regs``), which the gate-level test does not have, and m203
through the uplink sink, which already tested ``$isunknown``.

Test runs
---------

``dv/run_tests.py`` runs the list for ``make test`` and ``make coverage``,
and ``make mutants`` uses its pool too. The pool keeps ``JOBS`` slots busy
and starts the longest work first. Every run writes the seconds of each
test, build and pytest case to ``times.tsv`` in its output folder, and the
next run orders its work by them. Work without a time counts as 60 s, so a
fresh clone runs the list in its own order, with the pytest parts ahead.
A clean clone takes the simulator's times from ``dv/tests.times`` and the
Verilator times from ``dv/coverage.times``, which ``make test-times`` and
``make coverage-times`` write from a whole run. The two are kept apart
because a test has the same name in both. Coverage and mutants also fall
back on the times of ``make test`` (``build/tests/default/times.tsv``). The
order decides only when work starts, never what runs or how a result is
judged.

Each simulation runs on one thread (``SIM_THREADS`` in ``tools/flow.mk``),
because the pool already keeps a run on every core. With the simulator's
default threads, eight runs at once asked for far more threads than there
are cores, and each run took several times the processor time. On the
shared machine, at a load average of 33 to 63, one thread took 12 s of
processor time for ``engine_fast`` against 52 s with the default threads,
and 33 s for ``core_noiseless`` against 94 s. The test times of release 1.1
gave 185 s and 298 s for these two.

CI runs the coverage runs in the same pool as the tests (``make test
COVERAGE_WITH_TEST=1``). The Verilator builds then start at once, ahead of
most simulations because a build ranks by its whole chain, and their long
compiles overlap the tests instead of following them. The coverage runs
keep their own output folder, time limit and build slots, and their report
goes to ``build/coverage/tests.log`` instead of the test stage's output, so
the test stage's summary counts only the tests. ``make coverage
COVERAGE_WITH_TEST=1`` then only prints that log and checks the coverage.
Without the variable, ``make coverage`` runs its tests itself as before.

A Verilator build is a task of its own, and its tests become ready when it
ends, so no slot waits on another test's build. A build ranks by its own
time plus that of its longest test, which in CI puts ``tb_top`` first. In
coverage a build runs ``COVERAGE_BUILD_JOBS`` compiler jobs (half of
``JOBS``) but holds only ``COVERAGE_BUILD_SLOTS`` slots (a quarter), because
much of a build is single-threaded verilation and linking. At most twice
``JOBS`` compilers then run at once, which bounds the memory, as one
compiler can take over 1 GB.

Verilator joins a model's C++ into as many files as its build has jobs, so
each job compiles one share of the model. We compile at ``-O1`` instead of
Verilator's ``-Os`` (``VERILATOR_OPTS``). Built with one job, the top
testbench's model took 550 s of processor time to compile at ``-Os`` and
159 s at ``-O1``, in one compiler of 2.1 GB either way. The ``-O1`` model
also ran faster (2.4 s against 3.3 to 3.9 s for ``top_backpressure`` and
3.3 s against 4.5 s for ``top_dci_levels``), and both models wrote the same
coverage file for each test. The small model of ``tb_gather`` took about a
minute to build at either level.

Every run writes ``schedule.tsv`` beside its times, with the start and end
of each task of the pool in seconds, which shows the chain that set the
run's length.

The model's pytest suite is collected once and runs as one pytest process
per test file, in the same pool as the simulations. A file whose cases took
more than 120 s in the last run is split into several processes by those
times. Each part is given its node ids and must report every one of them,
so a case is counted exactly once. A part that times out (1,200 s), exits
with a code other than 0 or 1, or reports fewer cases than it was given
fails, and its unreported cases count as failed. With two jobs, at a load
average of about 15 to 25, the suite took 140 s as one process, 103 s in 13
parts without earlier times and 80 s in 13 parts ordered by the times of
the run before, and each run counted the same 142 passed cases.

``make mutants`` runs every mutant beside the baselines of the catching
tests, and a mutant counts only when its baseline passed, as before. Six
mutants with their five baselines, ordered by the CI run's test times,
took 278 s instead of 304 s with two jobs, because a mutant no longer waits
for the slowest baseline. The load average went from 18 to 41 during the
old run and from 41 to 31 during the new one.

Every test run also writes ``results.tsv``, with each test's outcome and
the commands that ran it, and a digest of every file under ``rtl/`` and
``dv/``. ``make mutants`` takes a baseline from the ``results.tsv`` of
``make test`` when the test passed there with the same commands and the
digest still matches, and runs the other baselines as before. It prints
how many baselines it took. After any change to the RTL or the testbench
every baseline runs again.

A whole ``.ci/run`` on a clean clone with these changes took 25 min 43 s.
It ran at nice 19 while seven other sessions shared the 8-core machine, at
a load average of 29 to 62 (47 on average), and it got 4.0 cores on
average, 6,183 s of processor time in all. Its test stage, with the
coverage runs in the same pool, ended at 24 min 5 s, the coverage report
5 s later and the mutants at 25 min 43 s, with all 26 baselines taken from
the test results. Lint, synthesis lint and the proofs had ended before the
tests. The pool kept its 8 slots busy for all but its last minute. The 27
Verilator builds held 3,919 s of it (two slots each), the coverage runs
1,148 s, the simulations 2,211 s and the pytest parts 166 s. The longest
builds were those of ``tb_engine_queue`` (549 s), ``tb_top`` (544 s),
``tb_engine`` (494 s) and ``tb_core`` (490 s), so no single chain set the
length, and the run is bound by its processor time. At eight cores that
time would be about 13 minutes, but the run was not repeated on an idle
machine. The run gave 481 passed and 2 failed. The two failures are cases
of ``sw/test_rsl_regs.py`` that also fail without these changes.

Generated cases
---------------

Every case file under ``dv/tests/cases``, but the small tables of
``port_budgets/`` (Port budgets), and the constant package
``rtl/rsl_polar_pkg.sv`` are written by a generator, and the committed file
must be exactly what its generator writes. ``scripts/check_cases.py`` runs
each generator into a temporary folder and compares the files byte for
byte. It fails with the name of every file that differs, that the generator
writes but is not committed, or that lies in a generator's folder without
being written by it. A case file that no generator owns fails too, as does
a generator that exits with an error. ``make lint`` runs one check per
generator and one for the owners.

.. list-table::
   :header-rows: 1

   * - Generator
     - Files
   * - ``dv/unit/construct/gen_cases.py``
     - ``construct/tables.txt``
   * - ``dv/unit/construct/gen_uci_cases.py``
     - ``construct/uci_masks.txt``
   * - ``dv/unit/history/gen_cases.py``
     - ``history/passes.txt``
   * - ``dv/unit/rate/gen_cases.py``
     - ``rate/buffers.txt``
   * - ``dv/model/gen_pbch_cases.py``
     - ``pbch/code.txt``
   * - ``dv/unit/uci/gen_cases.py``
     - the 3 files of ``uci/``
   * - ``dv/model/gen_core_cases.py``
     - the 7 files of ``core/``
   * - ``dv/unit/engine/gen_engine_cases.py``
     - the 19 files of ``engine/``
   * - ``dv/model/gen_top_cases.py``
     - the 82 files of ``top/``
   * - ``dv/model/gen_polar_pkg.py``
     - ``rtl/rsl_polar_pkg.sv``

Every set and top-level case seeds a random stream of its own, so a
generator run on some of its sets writes the same files as a full run.
``make lint`` leaves out the slowest of them, which took about two thirds of
the processor time. These are the engine sets ``chain``, ``fast_corner`` and
``fast_two_frames``, the core sets ``fast`` and ``sfn``, and 14 top-level
cases (the ``slow`` lists of the script). Each of them took more than 8 s
alone, or more than 2.2 s for a top-level case. ``python3
scripts/check_cases.py --all`` compares every file. At a load average of
about 10, the checks that ``make lint`` runs took 119 s of processor time in
all (52 s for the top-level cases, the longest check), and the whole
comparison took 333 s. The files were regenerated with Python 3.11, NumPy
2.4.6 and py3gpp 0.6.0. NumPy does not promise the same random streams
across versions, so another version can make the check fail on every file
with noise in it.

The release 1.3 review found that ``engine/adaptive.txt`` differed from its
generator's output from line 10. Of the 106 LLRs of the second case, 26 were
one step larger in magnitude, and from the fifth case on the searches had
kept other decodes. With the window of the search for decodes that the
second pass decides changed from -1.5 to 1.5 dB around the waterfall to -1.0
to 1.5 dB, the generator writes the committed file exactly. So the file was
written by an earlier state of the generator and not again after the window
changed, while ``adaptive_reduced.txt``, which the same function wrote in
the same commit, matches the committed window. The generator was right and
deterministic (two runs gave the same bytes), so we regenerated the file. It
still holds 38 cases, and ``engine_adaptive`` passes on it in the simulator.

``engine/refill.txt`` had no generator. It held decodes 18, 19, 16, 17, 20
and 21 of ``fast_codes_standard.txt``. The engine generator now writes it as
the set ``refill`` from the same decodes, with the same data and a generated
header, and ``engine_refill`` passes. Every other file matched its
generator's output.

Port budgets
------------

The block is laid out one unit at a time, and each unit's layout times its
ports against the delays of ``syn/constraints.sdc``. A path between two
units closes only if the source's output delay and the sink's input delay
leave the period plus the wire between them. The SDC therefore gives every
signal between units one arrival time in its ``unit_signals`` table. The
source gets the period less the arrival as its output delay, and each sink
gets the arrival plus the wire as its input delay. Pins of the block keep
30 percent of the period. ``scripts/check_port_budgets.py`` checks that the
RTL and the table fit this scheme, and ``make lint`` runs it as one check
per unit (``port paths <unit>``) and one for the table (``port budgets
table``).

A unit's check reads the unit's own file list with Yosys and its slang
frontend, at the unit's default parameters, and flattens it. The macro
models of ``rtl/macros`` are black boxes whose outputs are registered. We
then follow every output bit back through the logic to registers and input
ports. The check fails on every output that an input reaches this way,
unless the pair is in the script's allow list. The list holds only the
host's paths between the block's pins and the units:

.. list-table::
   :header-rows: 1

   * - Output of ``rsl_host``
     - Inputs
   * - ``o_apb_prdata``
     - ``i_apb_paddr``, ``i_open_slots``, ``i_seq_busy``, ``i_table_used``
   * - ``o_apb_pslverr``
     - ``i_apb_paddr``, ``i_apb_psel``, ``i_apb_penable``
   * - ``o_axi_rready``
     - ``i_axi_rid``, ``i_pay_ready``
   * - ``o_pay_valid``
     - ``i_axi_rid``, ``i_axi_rvalid``
   * - ``o_pay_data``
     - ``i_axi_rdata``
   * - ``o_pay_error``
     - ``i_axi_rresp``

An allowed path must also leave its output due after its input arrives. An
input pin arrives at 30 percent of the period and an output pin is due at
70 percent. A unit port counts at its row's arrival, plus the wire for an
input. For example, ``i_pay_ready`` with an arrival of 1,000 ps and 130 ps
of wire arrives at 1,130 ps, well before ``o_axi_rready`` is due at
1,822.8 ps. If it arrived after 1,822.8 ps, the host's check would fail.

The table's check reads ``rsl_top`` with the eight units as black boxes,
so that the wiring of ``rsl_top.sv`` and ``rsl_dec_core.sv`` gives the
unit outputs and pins that drive each unit input. It fails when:

- a unit output drives a unit input and has no row, or its row does not
  list that input
- a row names a port that no unit has, or a sink that its source does not
  drive
- a row lists a unit input that a pin drives (the reset, the demodulator
  and AXI inputs), because such an input keeps the pin delay
- a row's arrival plus its wire is not below the period, or a source has
  two rows

Every fault is one ``FAIL`` line, and a check that cannot run (no Yosys, a
file that does not parse, no table in the SDC, a unit missing from
``rsl_top``) fails as well. ``dv/model/tests/test_port_budgets.py`` runs
the table's check on the real wiring between the sequencer and the result
writer, with the hand-written tables of ``dv/tests/cases/port_budgets``.
Each table holds one fault (a missing row, a sink under the wrong source, a
row for a signal that does not exist, a port that no unit has, the reset
as a sink and a late arrival) and must give exactly its own ``FAIL``
lines. The test also checks the arrival rule on the host's real paths.

The checks are structural. A word-level cell other than a gate or a
multiplexer counts every input bit as reaching every output bit, so a
reported path may be one that the logic never uses, but a path is never
missed. Asynchronous set, reset and load inputs of registers do not count
as paths, and a latch counts as logic. The checks do not say whether an
arrival can be met by the logic behind a port (``ports.rpt`` of ``make
synth TOP=<unit>`` shows that), how much time a sink is left beyond a
positive amount, or anything about hold, and they do not look at outputs
that drive no unit.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checked by
   * - Noiseless input decodes correctly for every K and E of the sweep
     - model sweep test and the decoder-core ``noiseless`` set
   * - The sorter keeps exactly the eight smallest metrics
     - concurrent assertion in ``rsl_metric_sort``, sorter unit test, and a
       proof at list size 4 and width 6 with one request source
       (``formal/sort``). The select among the chained sort and the two
       frames is proved against a one-source sorter at list size 4 and at
       full size, and ``sort_chain_unit`` checks the chained sort with its
       carried next costs at full size.
   * - The node unit picks the least reliable positions of each lane in
       ascending magnitude, the lower position first on ties
     - concurrent assertion in ``rsl_sc_node``, the node unit tests
       (``node_unit``, ``node_unit_seed2``, and ``node_unit_list4`` at a list
       of four) against a behavioural sort, and a proof at 3-bit magnitudes,
       8 LLRs and list size 4 (``formal/node``)
   * - Path buffers are never double-allocated or leaked
     - concurrent assertions in ``rsl_path_mem``, and a proof of the same
       assertions at list size 4 and 4-bit LLRs (``formal/path_mem``)
   * - Each admitted candidate reports exactly once, within a bound
     - top-level record checker by ring index, sequencer assertions, and a
       bounded proof at a table of four entries (``formal/seq``)
   * - Every path the CRC unit holds alive for a frame is active in that
       frame, so early termination may mask the alive bits with the frame's
       current active paths although the CRC unit lags behind in fast mode
     - concurrent assertions in ``rsl_sc_frame`` (the invariant, and the
       active paths being a prefix that only grows), the deliberate test
       bug m912, and a proof of the CRC unit's part at list size 4
       (``formal/crc_alive``)
   * - A frame's hand-overs to the CRC unit come at least two cycles apart,
       so the four-entry leaf FIFO never overflows
     - concurrent assertion in ``rsl_sc_engine`` where the hand-overs are
       formed, the FIFO's overflow assertion in ``rsl_crc_et_queue``, the
       deliberate test bug m911, and a proof that the spacing is enough
       (``formal/crc_alive``)

The last two rows each have a deliberate test bug. m911 hands the younger
frame's leaf bits to the older frame's queue, and ``engine_fast_two_frames``
fails first on the spacing assertion, before its records go wrong. m912
gives every path that a CRC step leaves inactive the alive bits of path 0.
Early termination and the winner both mask the alive bits with the active
paths, so ``engine_fast`` still gets every record right and fails only on
``a_alive_active``. Two earlier forms of these bugs survived
``engine_fast`` and were not kept: inactive paths inheriting from their
parents, and a node handed over with every path active. Both leave the
alive bits unchanged at the full list, because the sorter then gives
inactive survivors inactive parents, whose alive bits are clear. At the list
limit of two this no longer holds: survivors 2 and up are marked inactive but
keep their real parents, which can be active, so every consumer must go by
the active bit, as the CRC unit and the path memory do.

Note that the simulations check ``a_alive_active`` in every cycle but have
not reached the case that it guards, in which a frame's active paths grow
while a node is still queued in the CRC unit. A copy of the frame that
counted such cycles (not kept) found none in ``engine_fast``,
``engine_fast_corner`` and ``engine_fast_reduced``, over 5,139 nodes of the
two frames. We expect this, because a rate-1 or SPC node makes at least as
many splits as it takes to fill the list, so after it the active paths no
longer grow, and a repetition node has one bit, which is applied two cycles
after its hand-over, before the frame's next sort can come back. The case
is therefore covered only by the proof, whose frames may grow their active
paths in any cycle.

The same kind of count shows that the spacing assertion is met with no
margin. A frame's hand-overs came exactly two cycles apart 169 times in
``engine_fast`` and 818 times in ``engine_fast_two_frames``. In neither
test did a leaf bit ever wait in the FIFO, so only ``crc_node_unit`` and
the proof fill it.

No engine, core or top-level test fires the new assertions. All 74 of them,
fast and standard, pass in the simulator, and 73 pass in Verilator, where
``top_soak_seed13_hard_reset_standard`` still fails on the unexpected
``uci_done`` record of its known issue. The growth check first fired in the
three seed-13 soak cases at their one-edge hard reset, and like the sorter's
latency check it now starts only in a cycle sampled out of reset.

Model checking
--------------

``make model`` runs the Murphi models of the sequencer page (Model
checking) with rumur, each within five minutes. The figures below are from
one run on this machine with a load average of about 15 to 25 from other
jobs, which passed all five in about six minutes.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time
     - Result
   * - ``dispatch_pipeline``, three jobs, three buffers, both slots
       adaptive, each context expiring once a run
     - 74,769
     - 56 s
     - no error and no deadlock
   * - ``dispatch_mixed``, as above with slot context 1 not adaptive
     - 61,728
     - 40 s
     - no error and no deadlock
   * - ``dispatch_release``, four jobs, two buffers, no adaptive slot
     - 214,650
     - 130 s
     - no error and no deadlock
   * - ``slot_protocol``
     - 6,121,309
     - 113 s
     - no error
   * - ``slot_protocol_host``
     - 138,447
     - 2 s
     - no error

Each context of the dispatch model carries one slot a run, with a
``slot_done`` of its own, and a slot expires at most once, because its
deadline counter stops at its expiry. Expiring each context at most once a
run therefore covers every expiry the protocol has, and the model lets the
two contexts expire in either order or in the same cycle, at any point of
their decodes. A later slot of the same context, which can open only once
that context is free again, is not in the model.

An earlier run, with a load average of about 45, stopped ``slot_protocol``
at the 300 s limit after 2,060,000 states and so failed, so the limit holds
only on a machine that is not heavily shared. Another run, at a load
average of about 45 to 50, stopped ``dispatch_release`` and
``slot_protocol`` at the limit. The dispatch model with four jobs and both
slots adaptive (383,356 states) passed in 78 s at a load average of about
10, outside ``make model``, and ran past 300 s at about 25.

With ``EXPIRY_DROPS_JOB`` and ``SLOT_DONE_AFTER_ABORT`` both false, the
dispatch model still finds the P2 case (Design review, Release review).
Each of its other rule switches, the three of the adaptive list included,
still gives a counterexample when it is turned off (Sequencer, Model
checking).

Proofs
------

Five units are proved with SymbiYosys, at reduced sizes except for one task
of the sorter. ``make formal`` runs every task of ``formal/*/*.sby`` in
parallel, prints a ``PASS`` or ``FAIL`` line per task with its mode and
depth, and ends with ``N passed, N failed``. A task that ends undecided,
runs out of time (``FORMAL_TIMEOUT``, 1,200 s) or whose proof folder is
missing counts as failed. Each proved property also stands as a concurrent
assertion in the RTL, so it is checked in every simulation at full size.
``make formal FORMAL_ONLY=crc_alive`` runs one proof alone, and a proof may
set its own time limit with ``timeout`` in its ``.sby`` file.

The times below are from one ``make formal JOBS=2`` on a shared 8-core
machine with a load of about 40 to 70, after the sorter took costs instead
of LLRs and the node proof was added. The whole run took 620 s. CI runs the
proofs beside the simulations, which is why the time limit is well above
the longest task seen here.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Time
   * - ``sort prove``
     - smtbmc, Bitwuzla
     - 316 s
   * - ``sort cover``
     - smtbmc, Bitwuzla
     - 3 s
   * - ``sort select_prove``
     - smtbmc, Bitwuzla
     - 22 s
   * - ``sort select_cover``
     - smtbmc, Bitwuzla
     - 9 s
   * - ``sort select_full``
     - smtbmc, Bitwuzla
     - 128 s
   * - ``node prove``
     - smtbmc, Bitwuzla
     - 266 s
   * - ``node cover``
     - smtbmc, Bitwuzla
     - 6 s
   * - ``path_mem prove``
     - smtbmc, Bitwuzla
     - 65 s
   * - ``path_mem cover``
     - smtbmc, Bitwuzla
     - 48 s
   * - ``seq bmc``
     - ABC ``bmc3``
     - 158 s
   * - ``seq cover``
     - smtbmc, Yices
     - 96 s
   * - ``crc_alive prove``
     - smtbmc, Bitwuzla
     - 19 s
   * - ``crc_alive cover``
     - smtbmc, Bitwuzla
     - 78 s

The ``crc_alive`` times come from a later run of that proof alone
(``make formal FORMAL_ONLY=crc_alive JOBS=2``) at a load of about 45. Each of
its tasks stops after 600 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Mode
     - What it shows
   * - ``formal/sort``
     - list size 4, 6-bit metrics, one request source
     - k-induction, depth 6
     - the survivors are the four smallest candidates in rank order, each
       with its candidate's next cost and charged choice (6-bit costs)
   * - ``formal/sort``, select tasks
     - list size 4 and 6-bit metrics, and full size (``select_full``),
       three request sources
     - k-induction, depth 3
     - the sorter's stage-1 flops and results equal those of a one-source
       sorter given the selected request, with the chained sort fed from
       the sorter's own outputs
   * - ``formal/node``
     - list size 4, 4-bit LLRs (3-bit magnitudes), 8 LLRs per row, both
       frames
     - k-induction, depth 6
     - every result equals the sort of its frame's own row (hard decisions,
       parity, the four least reliable positions of Nv = 4 or 8 with their
       magnitudes), each frame's result comes within four cycles of its row,
       and a frame has exactly one row or result in the unit while it waits
   * - ``formal/path_mem``
     - list size 4, 4-bit LLRs, all nine stages
     - k-induction, depth 4
     - reference counts equal the pointers, every buffer is free or held
       and never both, writers are distinct, moves get free buffers, and a
       written stage stays exclusive until the next sort
   * - ``formal/seq``
     - table of 4 entries
     - bounded, depth 30
     - no open over an entry whose record is due or waits for the host, no
       complete or merge of a closed entry, no early or second ``slot_done``
   * - ``formal/crc_alive``
     - ``rsl_crc_et`` at list size 4, both frames, the package's other sizes
     - k-induction, depth 4
     - no path outside a frame's active paths is alive, queued or in the
       step register, and the leaf FIFO never holds more than four bits
       nor takes a bit while full

The select tasks run the sorter with three sources, wired as in the
engine (the chained sort is source 0 and takes the survivors, their metrics
and their next costs from the sorter's own output flops), beside a
one-source sorter that is handed the selected request. They assert that
after every request both hold the same stage-1 values, candidate flags,
comparisons, next costs and frame, and that their results are equal.
The one-source proof then says that the result is the sort of the selected
request, chained ones included, at list size 4. Both harnesses take the
selected request from one shared module (``formal/sort/sort_reference.sv``),
which also holds the behavioural check of a result that the one-source proof
and ``sort_chain_unit`` use. At full size only the
select itself is proved. The stage-1 assertion reads the sorter's
flops by name, which is what lets the induction close at depth 3. Note that
these properties are concurrent assertions of the two harnesses, not of the
RTL, so they are simulated only in ``sort_chain_unit``, which runs both
harnesses at full size with the chain taken after a random half of the
results. A direct proof of the three-source sorter against the sort itself
(the one-source harness with ``CHAIN`` set, list size 4, 6-bit metrics)
also closed by induction at depth 3, but it took 1,218 s (325 s of
processor time) on the loaded machine, over the time limit, so it is not a
task.

The node proof drives both frames' rows, stages, flushes and the older
frame freely, under the rule that a frame hands over its next row only
after its last result came back or was flushed, which is how the frames use
the unit. The harness keeps each frame's own copy of its row and checks
every result against it, so the serving order and the flushes are checked
along with the selection. The third assertion reads the unit's valid
registers by name. Without it the induction found an unreachable state
with two results of one frame in flight.

The path memory proof reads the assertions at the end of ``rsl_path_mem``
themselves. Its harness drives every input freely under four rules of the
frame, which are also input assertions of the module and hold in the
engine and core tests: no sort in a write cycle, the later rows of a write
on the stage of its first row with no sort or start in between, written
stages 1 to 8, and survivors on the lowest path indices. Note that the rows
of one write need not be back to back, because the other frame may hold the
PE group. The induction closes at depth 4 in about 10 s. Most of the run
time (about a minute) is spent elaborating the LLR buffers, which the proof
then drops because no checked state depends on them.

The sequencer's bounded run uses ABC's ``bmc3``, which reaches depth 30 in
the time given above, where the SMT engine took ten minutes. The sequencer
proof does not close by induction. Without helper invariants k-induction
fails at depth 12 on unreachable table states, and writing
invariants for the table, the dedup pipeline and the slot contexts was not
attempted. The bounded run covers every input sequence of the first 30
cycles. At the reduced table that is long enough for a candidate to be
admitted, decoded, merged and completed (first complete at step 19), and
for its entry to be handed back and opened again (step 26), so every step
of the exactly-once path is exercised at least once, but the proof says
nothing about states that need more cycles, such as a full table with
several waiting records.

The cover task checks those step counts. It runs to the same depth of 30,
so it fails if any point moves out of the bounded run, and the extra depth
costs nothing while it passes because the solver stops at the last point.
We run it on Yices, which reaches step 26 in about a minute. Bitwuzla, the
engine of the other proofs, ran out of the 600 s limit and needed over two
and a half minutes for step 19 alone. Boolector took two and a half minutes
in all, and Z3 took three times as long as Yices to reach step 11. Giving
each cover point a task of its own saved only about 5 s on the reopened
entry, so the three points share one task.

The CRC unit's proof (``formal/crc_alive``) checks the unit's part of the
early-termination invariant (Invariants). Its harness keeps a model of each
frame's active paths, set to path 0 by the frame's start and grown freely
by the frame's sorts, and hands over leaf bits and nodes with any data under
the rules that the frames and the engine keep and assert in simulation. A
hand-over carries only paths that are active by the end of its cycle, a node
comes only while ``o_node_ready`` is high and never with a leaf bit of the
same frame, a node has 1 to 16 bits inside the interleaver table, and a
frame's hand-overs are at least two cycles apart. Starts, aborts, flushes
and clears come at any time. The harness asserts that no path outside the
model's active paths is alive, that every node, leaf bit and step waiting
in a queue carries only active paths, and that the FIFO stays within its
four entries. The last two read the queues' registers by name so that the
induction closes. For the FIFO we also assert that the leaf bits still to
come behind a queued node fit. With s steps of the node to go, at most
ceil(s/2) more leaf bits can arrive, or floor(s/2) if a hand-over came in
the cycle before. Without that bound the induction failed on the FIFO
assertion. In simulation the alive-paths property is the frame's
``a_alive_active`` and the FIFO's limit is the queue's overflow assertion,
while the queued-paths assertion and the bound for a queued node exist only
in the harness. The frame's part, that its active paths are a prefix that only grows, is
checked by the assertions in ``rsl_sc_frame`` in every simulation and is
not proved.

We checked that the proof can fail. With the spacing rule removed, a
bounded run to depth 12 breaks the FIFO assertion at step 4 (its bound for
a queued node), and with leaf bits allowed to carry paths that are not
active, it breaks the queued-paths assertion at step 2. With m912 applied
to a copy of the CRC unit, the induction fails on the alive-paths
assertion. The cover task reaches a full FIFO behind a node at step 11,
an alive bit on frame 1's last path, and at step 4 an SFN check that clears
an active path while the frame has a path alive. The harness leaves the
SFN check and its expected bits free at every start, so the proof holds
with the check on and off.

Cover points
------------

The test plan counts a feature as covered when a self-checking test hits
each of these points:

- every aggregation level, A of 1, 12, 39, 57 and 140, N of 32 to 512
- repetition, puncturing and shortening, on both sides of K/E = 7/16
- a linked repetition pair, PBCH, two payload sizes, four RNTIs
- two candidates sharing a decode, with RNTI pairs 0xFFFF and 0xFFFE
- a slot whose ``slot_open`` gives modes that differ from ``CTRL``
- early termination stopping a decode, and all paths failing at the first
  CRC bit
- LLRs pinned at saturation on input and after linked summing
- a rate-0 node whose penalty exceeds 1,023
- two frames in the engine at once, and an abort in every core stage
- deadline expiry with decodes in gather and in the engine, and an outcome
  in the cycle of expiry and one cycle after it
- region reuse, early packets of the next slot, late packets of an old slot
- a full table, a full result ring, AXI error responses on every ID
- hardware reset and soft reset in mid-traffic, and an access in the first
  cycle after each

Each point is a named ``cover property`` in a checker module under
``dv/cover``. A ``bind`` statement at the end of each checker file places
it in the unit that sees the event, where it reads the unit's ports and,
for an internal event, its signals by name, so the RTL holds no coverage
code. The encoder's points are those listed under UCI encoder below.
Only ``make coverage`` compiles the checkers, and a testbench gets a
checker file only when its file list holds every module that file binds to.
A point counts only in a test that passed.

Deadline expiry is the only source of an abort, so the two expiry points
of gather and the engine are the abort points of those units. The AXI
master uses ID 0 for job reads and result writes and ID 1 for payload
reads, which gives three error points.

.. list-table::
   :header-rows: 1

   * - Point
     - Bound into
     - Event
     - First tests that hit it
   * - ``level_1``, ``level_2``, ``level_4``, ``level_8``, ``level_16``
     - ``rsl_rate_recover``
     - a DCI job of each aggregation level taken
     - ``top_dci_levels``, ``core_clear``
   * - ``a_1``, ``a_12``, ``a_39``, ``a_57``, ``a_140``
     - ``rsl_rate_recover``
     - a DCI job of each payload size taken
     - ``core_clear``
   * - ``n_32``, ``n_64``, ``n_128``, ``n_256``, ``n_512``
     - ``rsl_rate_recover``
     - the last LLR of a job written, for each N
     - ``core_noiseless``
   * - ``repetition``, ``puncturing``, ``shortening``
     - ``rsl_rate_recover``
     - the last LLR of a job written, for each bit selection mode (puncturing has 16K <= 7E, shortening the rest below N)
     - ``top_axi_errors``, ``core_noiseless``
   * - ``pbch``
     - ``rsl_rate_recover``
     - the last LLR of a PBCH job written
     - ``top_dci_levels``, ``core_clear``
   * - ``history_combined_one``, ``history_combined_three_with_keep``,
       ``history_combined_four``
     - ``rsl_rate_history``
     - a history pass combines one entry, three entries with a keep that
       writes, and all four entries
     - ``rate_history``
   * - ``history_skip_invalid``, ``history_skip_mistagged``
     - ``rsl_rate_history``
     - a pass starts with an entry of its mask invalid, and with one valid
       under another tag
     - ``rate_history``
   * - ``history_keep_writes``, ``history_keep_already_held``,
       ``history_keep_completed``
     - ``rsl_rate_history``
     - a keep that writes, a keep into an entry already valid with its tag,
       and a pass with a writing keep that ends
     - ``rate_history``
   * - ``history_saturate_positive``, ``history_saturate_negative``,
       ``history_sum_eleven_bits``
     - ``rsl_rate_history``
     - a finished row with a sum above 127, below -127, and beyond the
       10-bit range
     - ``rate_history``
   * - ``history_abort_in_pass``, ``history_clear_in_pass``
     - ``rsl_rate_history``
     - an abort during a pass whose keep writes, and soft reset during a
       pass
     - ``rate_history``
   * - ``history_back_to_back``
     - ``rsl_rate_recover``
     - a history candidate's header waits while another candidate's pass
       runs
     - ``rate_history``
   * - ``linked_pair``, ``second_payload_size``, ``four_rntis``
     - ``rsl_slot_seq``
     - a decode dispatched with a linked partner, for the second size of its candidate, and with four RNTIs
     - ``seq_clear``
   * - ``shared_decode``, ``shared_ffff_fffe``
     - ``rsl_slot_seq``
     - a candidate joins a pending decode, and a decode is dispatched with both 0xFFFF and 0xFFFE
     - ``top_dedup_rnti``, ``seq_clear``
   * - ``early_termination``, ``all_paths_fail_first_crc``
     - ``rsl_sc_frame``
     - a frame stops early, and stops at the check of its first CRC bit
     - ``top_slot48_et``, ``core_clear``
   * - ``llr_saturated_input``, ``llr_saturated_link_sum``
     - ``rsl_llr_gather``
     - a demodulator beat taken with an LLR of -32, -31 or 31, and a linked sum of magnitude 62 or more sent to the core
     - ``top_axi_errors``, ``gather_unit``
   * - ``rate0_penalty_over_1023``
     - ``rsl_sc_frame_metric``
     - a rate-0 node costs an active path more than 1,023
     - ``core_clear``
   * - ``two_frames``
     - ``rsl_sc_engine``
     - both frame contexts busy
     - ``top_axi_errors``, ``core_clear``
   * - ``chain_meets_frame_sort``
     - ``rsl_sc_engine``
     - a chained sort and the other frame's sort request in the same cycle
     - ``engine_unit``, ``engine_chain``, ``engine_reduced``
   * - ``flush_hits_chain_in_sorter``
     - ``rsl_sc_engine``
     - an abort or clear of a frame whose chained sort is in the sorter's first stage or output flops
     - ``engine_chain``, ``engine_share``, ``engine_reduced``
   * - ``node_f0_rep_s2`` to ``node_f0_rep_s8``, ``node_f0_rate1_s2`` to ``node_f0_rate1_s4``, ``node_f0_spc_s2`` to ``node_f0_spc_s4``, and the same 13 with ``f1``
     - ``rsl_sc_engine``
     - a fast node of each type starts at each stage it is decoded at, in frame 0 and in frame 1
     - ``engine_fast``, ``core_fast``, ``engine_fast_corner``
   * - ``node_chain_meets_frame_sort``
     - ``rsl_sc_engine``
     - a chained split of a fast node and the other frame's sort request in the same cycle
     - ``engine_fast``, ``core_fast``
   * - ``abort_hits_node_split``
     - ``rsl_sc_engine``
     - an abort of a frame with a split of a fast node in the sorter
     - ``engine_fast_abort``, ``engine_fast_reduced``
   * - ``node_rows_both_frames``
     - ``rsl_sc_engine``
     - both frames show a node row to the node unit in the same cycle
     - ``engine_fast``, ``core_fast``, ``top_fast_pbch``
   * - ``sfn_check_clears_path``
     - ``rsl_crc_et``
     - the SFN check clears a path that was alive before its step
     - ``crc_node_unit``, ``core_sfn``
   * - ``early_stop_by_sfn_check``
     - ``rsl_sc_engine``
     - a frame stops early at the check after a leaf bit or node in which the SFN check cleared a path that was alive
     - ``core_sfn``
   * - ``node_end_queue_busy``
     - ``rsl_sc_node_seq``
     - a fast node's last split is back while the CRC unit's queue still holds the hand-off of the node before
     - ``node_seq_unit`` only. It cannot occur in the engine (SC tree engine page, CRC unit), which asserts that every hand-off is taken when offered, and ``engine_fast_queue`` and ``engine_fast_queue_reduced`` come closest.
   * - ``abort_in_rate_recovery``, ``abort_in_constructor``, ``abort_in_engine``
     - ``rsl_rate_recover``, ``rsl_code_construct``, ``rsl_sc_engine``
     - an abort drops a partly filled buffer, a build or queued start, and a running frame
     - ``top_deadline``
   * - ``abort_in_gather``
     - ``rsl_gather_read``
     - an abort drops the decode being gathered
     - ``top_deadline``, ``gather_unit``
   * - ``outcome_at_expiry``, ``outcome_after_expiry``
     - ``rsl_slot_seq``
     - an outcome taken in the expiry cycle of its slot context, and one cycle later
     - ``top_deadline``
   * - ``region_reuse``, ``early_packet_kept``, ``late_packet_dropped``
     - ``rsl_llr_gather``
     - a region claimed under a new tag, a packet stored into a free region, and a first beat refused because its tag is older than the region's or the unit's
     - ``top_region_reuse``, ``gather_unit``
   * - ``descriptor_mode_over_ctrl``
     - ``rsl_slot_seq``
     - a ``slot_open`` with mode valid set admitted while its fast-node or adaptive bit differs from ``CTRL``
     - ``seq_modes``, whose own count of the event must be nonzero
   * - ``table_full``
     - ``rsl_slot_seq``
     - all 64 entries in use
     - ``top_two_slots_full``, ``seq_full_expiry``
   * - ``history_keep_in_mask_error``
     - ``rsl_slot_seq``
     - a ``pbch`` answered with ``error`` because its keep entry is in its own combine mask
     - ``seq_history``
   * - ``history_waits_other_slot``
     - ``rsl_seq_table``
     - a history candidate with ready units in an eligible slot held by an older history candidate of the other slot context
     - ``seq_history``, whose own count of such waits must be nonzero
   * - ``history_report_stale``
     - ``rsl_seq_table``
     - a history pass report discarded because its tag names no running history decode
     - ``seq_history``
   * - ``history_record_ok``, ``history_record_nodci``, ``history_record_late``
     - ``rsl_result_writer``
     - a record of a history candidate formatted as ``ok``, ``nodci`` and ``late``
     - ``writer_unit``, ``seq_history``
   * - ``result_ring_full``
     - ``rsl_host_res_writer``
     - a record waits because the ring has no free entry
     - ``top_result_full``, ``host_unit``
   * - ``axi_error_job_read``, ``axi_error_payload_read``, ``axi_error_result_write``
     - ``rsl_top``
     - SLVERR or DECERR on a job read, a payload read and a result write
     - ``top_axi_errors``, ``top_uci_mix``
   * - ``hard_reset_mid_traffic``, ``soft_reset_mid_traffic``
     - ``rsl_top``
     - reset or clear asserted while the sequencer is busy
     - ``top_hard_reset_random``, ``top_soft_reset``
   * - ``access_after_hard_reset``, ``access_after_soft_reset``
     - ``rsl_top``
     - an APB select in the first cycle after reset or clear ends
     - ``top_axi_errors``, ``top_hard_reset_random``
   * - ``uci_a_12``, ``uci_a_19``, ``uci_a_20``, ``uci_a_1012``
     - ``rsl_uci_enc``
     - a job of each A taken
     - ``top_uci_mix``, ``uci_unit``
   * - ``uci_weight_bit``, ``uci_no_weight_bit``
     - ``rsl_uci_enc``
     - a job of A 12 to 19 taken with E - K + 3 above 192 and not above
     - ``top_uci_mix``, ``uci_unit``
   * - ``uci_repetition``, ``uci_puncturing``, ``uci_shortening``
     - ``rsl_uci_enc``
     - a code handed to the back end in each mode
     - ``top_uci_mix``, ``uci_resets``
   * - ``uci_e_8192``
     - ``rsl_uci_enc``
     - a job of E 8,192 taken
     - ``top_uci_hard_reset``, ``uci_resets``
   * - ``uci_soft_reset_in_flight``
     - ``rsl_uci_enc``
     - clear asserted while an uplink packet is in flight
     - ``top_soft_reset``, ``uci_resets``
   * - ``uci_segment_filler``, ``uci_segment_no_filler``
     - ``rsl_uci_front``
     - a two-segment job with odd and with even A
     - ``top_uci_segments``, ``uci_two_segment``
   * - ``uci_segment1_shifted``, ``uci_segment1_aligned``
     - ``rsl_uci_front``
     - segment 1 starting inside a payload beat and on a beat boundary
     - ``top_uci_segments``, ``uci_two_segment``
   * - ``uci_segment0_read_error``, ``uci_segment1_read_error``
     - ``rsl_uci_front``
     - a payload read error in each segment's read
     - ``top_uci_read_errors``, ``uci_errors``
   * - ``uci_segment0_held``, ``uci_clear_between_segments``
     - ``rsl_uci_front``
     - segment 0's code held back with the back end ready, and clear
       asserted between the two segments
     - ``uci_two_segment``, ``uci_resets_two``
   * - ``uci_join_inside_beat``, ``uci_join_on_byte_edge``,
       ``uci_join_tail_beat``
     - ``rsl_uci_stream``
     - the segment boundary inside a beat and on a byte edge, and a last
       beat of carried bits only
     - ``top_uci_segments``, ``uci_two_segment``
   * - ``uci_join_stalled``
     - ``rsl_uci_stream``
     - ``TREADY`` low on the beat that joins the two segments
     - ``top_uci_segments``, ``uci_two_segment_seed2``
   * - ``uci_odd_zero_bit``
     - ``rsl_uci_stream``
     - the zero bit that ends a two-segment packet of odd E
     - ``top_uci_segments``, ``uci_two_segment``

Coverage
--------

``make coverage`` measures line and branch coverage of the files of
``rtl/rsl_top.f`` over every test of ``dv/tests.list``, the same tests that
``make test SIM=verilator`` runs. Each testbench is built once in Verilator
with ``--coverage-line --coverage-user`` and without toggle coverage, all
its tests run from that build in parallel, and each test writes its own
``coverage.dat``. ``scripts/coverage.py`` then merges the files of the
passing tests with ``verilator_coverage --write`` and reads the merged file.

Verilator places a point on every straight-line block and on every arm of
an ``if``, ``case`` or conditional operator, including the missing ``else``
of an ``if``. We count the points it names ``block`` as lines and the arms
(``if``, ``else``, ``elsif``, ``case``, ``cond_then`` and ``cond_else``) as
branches. Note that the summary of ``verilator_coverage`` sorts points by
their type field instead, which files the arms of some ``if`` statements
under lines, so its percentages differ from ours. A point is one file, line,
column and kind, and it is hit when any instance of it in any passing test
was hit. Testbench files and the checkers do not count.

The target fails when the whole of ``rsl_top`` is below 90 % of its lines
or of its branches. It prints both figures for each unit of the
Architecture page and for each file, and it marks a unit below 90 %, which
does not fail the target by itself. The points that were never hit are
listed in ``build/coverage/tests/uncovered.txt``.

Exclusions are kept in ``dv/coverage_exclusions.txt``, one line per file
pattern and line range with its reason. A range is a line number, ``N-M``,
``all``, or ``ifndef-SYNTHESIS`` for the lines inside a file's
``ifndef SYNTHESIS`` blocks. An untested feature gets a test, never an
exclusion. The target also fails when a test fails or crashes, when a
coverage file is missing or unreadable, when an exclusion matches no point,
when a point has a kind we do not know, and when a file of
``rtl/rsl_top.f`` with an ``always`` block has no point in any test. Its
last line is ``N passed, N failed``, with one check for the test run, one
for the coverage files, one per threshold and one per cover point.

Results
~~~~~~~

The run of ``make coverage`` in the last CI rehearsal of the adaptive list,
over the 178 tests of the list (one of them a listed known issue), passed
all 119 checks, with the 116 cover points. The figures count the points
left after the exclusions of that time, before the return arms below were
excluded.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - Host interface
     - 100.0 % (31 of 31)
     - 100.0 % (179 of 179)
   * - Slot sequencer
     - 100.0 % (116 of 116)
     - 97.6 % (243 of 249)
   * - LLR gather
     - 100.0 % (53 of 53)
     - 98.7 % (156 of 158)
   * - Decoder core
     - 100.0 % (434 of 434)
     - 98.0 % (835 of 852)
   * - Result writer
     - 100.0 % (10 of 10)
     - 100.0 % (72 of 72)
   * - UCI encoder
     - 100.0 % (76 of 76)
     - 100.0 % (179 of 179)
   * - Shared pieces
     - 100.0 % (14 of 14)
     - 100.0 % (34 of 34)
   * - ``rsl_top`` as a whole
     - 100.0 % (734 of 734)
     - 98.5 % (1,698 of 1,723)

The rehearsal itself counted the constructor's second constant function as
two lines and two branches never run, because its exclusion still named the
lines the function had before the third buffer moved it. The figures above
are the same coverage data reported again with the exclusion moved to the
function's lines.

The 25 branches not taken in that run are the arms of functions that end in
``return``, described below. No full run has been made since their
exclusions were added.
In release 1.0, a run before the directed tests below were added left 21
branches untaken, against 16 after them.

Six of those 21 belonged to features without a directed test, and each
now has one. Each was seen taken in
``make coverage TEST_ONLY=...`` over the test named below. Such a partial
run fails its own summary, because the files that its testbenches do not
build have no points.

.. list-table::
   :header-rows: 1

   * - Branch
     - Test that takes it
     - What the test checks
   * - ``rsl_result_writer``, slot counts of ``ok``, ``nodci`` and ``error``
       stopping at 255 (``late`` was already taken)
     - ``writer_unit``
     - one slot of 256 ``ok``, 270 ``nodci``, 300 ``late`` and 290 ``error``
       records, whose ``slot_done`` must carry 255 in all four fields
   * - ``rsl_gather_stream``, the beat count stopping past the ninth beat
     - ``gather_unit``
     - packets of 17 and 25 beats are dropped and leave their units
       invalid. With a wrapping count the 25th beat would complete the unit.
   * - ``rsl_sc_frame``, tables marked ``error`` at frame start (the next
       state and the outcome status)
     - ``core_corner``
     - three decodes with E below K (A and E of 140 and 108, 60 and 80, 1
       and 24) must end in ``OUTCOME_ERROR`` with a zero mask, metric and
       payload

In the whole block these error tables cannot reach a frame, because
admission answers a candidate with A + 24 > E with ``error``, and every
admitted (A, E) leaves at least K usable positions. The decoder core takes
such a job without checks, so the core tests reach it.

Verilator 5.052 never counts an arm of a function that ends in
``return``, however often it runs. A small module shows it: in a function
that starts with ``if (v > 5) return 9;``, the arm reads 0 although calls
with v of 6 and 7 return through it, while the same function written with
one ``return`` at the end counts them. The functions of ``rsl_pkg`` and
``rsl_seq_pkg`` get no points at all, so the early returns of
``select_mode`` and ``elapsed_cycles`` count neither way.

The shipped RTL has 25 such arms in twelve functions. Sixteen of them were
listed for release 1.1, from a run made before fast-node decoding reached
the frame. The other nine are in the functions of fast-node decoding:
``node_kind`` and ``info_bits`` of the frame walk and ``split_cost`` of the
node sequencer, which had their arms in release 1.1 already, and
``split_select``, which took over the range check of ``split_cost`` when the
split decodes moved to flops of their own after that release.

To see the tests take them, we rewrote all twelve functions with one
``return`` at the end (a result variable and an ``else`` chain) in a copy
of the RTL outside the repository, and ran ``make coverage JOBS=2
TEST_ONLY='core_corner core_fast core_adaptive seq_clear seq_random
seq_expiry writer_unit gather_unit gather_stream_unit uci_unit rate_unit
node_seq_unit'`` there. Every arm was taken. The table gives the test named
in each arm's exclusion and its count in that test, summed over the
instances of the module. In the PE groups each of the five instances
saturated at +127 at least 160,202 times and at -127 at least 145,688
times.

.. list-table::
   :header-rows: 1

   * - File
     - Function and arm
     - Release 1.1 list
     - Test on the copy
     - Count
   * - ``rsl_gather_read``
     - ``beat_addr``, odd beat
     - yes
     - ``gather_unit``
     - 2,147
   * - ``rsl_gather_stream``
     - ``beat_addr``, odd beat
     - yes
     - ``gather_unit`` (``gather_stream_unit`` 8)
     - 827
   * - ``rsl_rate_recover``
     - ``saturate_add``, +127 and -127
     - yes
     - ``core_corner``
     - 7,700 and 7,448
   * - ``rsl_sc_leaf``
     - ``saturate``, +127 and -127
     - yes
     - ``core_corner``
     - 127,884 and 58,188
   * - ``rsl_sc_pe_group``
     - ``saturate``, +127 and -127
     - yes
     - ``core_corner``
     - 5,503,430 and 6,401,840
   * - ``rsl_sc_frame_walk``
     - ``group_of``, stage at or above ``ROW_STAGE``
     - yes
     - ``core_corner``
     - 3,942
   * - ``rsl_sc_frame_walk``
     - ``rows_last``, stage below ``ROW_STAGE``
     - yes
     - ``core_corner``
     - 127,742
   * - ``rsl_seq_check``
     - ``level_bits``, levels 1, 2, 4, 8 and 16 and an invalid level
     - yes
     - ``seq_clear``
     - 217, 84, 168, 357, 175 and 7
   * - ``rsl_sc_frame_walk``
     - ``node_kind``, child below ``FAST_STAGE_LO``
     - no
     - ``core_corner``
     - 97,587
   * - ``rsl_sc_frame_walk``
     - ``node_kind``, repetition node
     - no
     - ``core_fast``
     - 18,952
   * - ``rsl_sc_frame_walk``
     - ``node_kind``, rate-1 or SPC node up to ``FAST_STAGE_HI``
     - no
     - ``core_fast``
     - 62,201
   * - ``rsl_sc_frame_walk``
     - ``info_bits``, rate-1, SPC and default
     - no
     - ``core_fast``, ``core_fast``, ``core_corner``
     - 30,323, 22,347 and 87,204
   * - ``rsl_sc_node_seq``
     - ``split_select``, invalid split
     - no
     - ``node_seq_unit`` (``core_fast`` 14,876)
     - 35,401
   * - ``rsl_sc_node_seq``
     - ``split_cost``, invalid split and rate-1 node
     - no
     - ``node_seq_unit``
     - 1,942,184 and 875,040

Each arm now has an exclusion line of its own in
``dv/coverage_exclusions.txt``, whose reason names the test and the count
above. An exclusion covers a whole line, so for the 15 excluded ``if``
lines the fall-through arm (the missing ``else``) leaves the count too.
Those arms are counted normally in the repository's RTL, and every one of
them was taken in the same tests. The same partial run in the repository,
with the exclusions, matched each of them to a point, and no return arm was
left among its points not hit. Over its twelve tests the branches not hit
went from 40 of 1,540 without the new exclusions to 15 of 1,500 with them.
Such a partial run fails its own summary,
because the host's files are not built by its testbenches and have no
points, and because the cover points and the 15 other branches that only
the tests left out reach are reported as not hit.

The saturation had been exercised before as well. Run through the model,
the noiseless and corner case files saturate repetition sums and G at both
signs many times, and the core tests compare those decodes bit for bit.
To tie a test to each check, the corner set now also holds six linked
level-16 decodes with A of 1, 12 and 20 and E of 1,728, so each position
of N is summed three to seven times. ``gen_core_cases.py`` keeps such a
case only when it passes and a copy of the model with one of the six
saturation checks missing (rate recovery, leaf G or PE group G, at +127 or
-127) reports a different mask, metric or payload, and the kept cases
must together catch all six copies. The corner set grew from 50 to 59
cases, which adds about 6 % to the engine cycles of ``core_corner``.

The full run took 30 minutes of wall time on a shared 8-core machine, with two
tests at a time and four compile jobs per build. Most of it goes into the
C++ compilation of the Verilator builds of ``tb_top``, ``tb_core`` and
``tb_engine``. The longest tests are ``top_deadline`` and
``top_slot48_et`` at one to two minutes.

In the clean-clone CI run of this release (eight jobs, a load average of up
to 50) the target took 26.3 minutes, and its builds took about 2,500 s
between them. They ran mostly one at a time, because a worker that picked
a test whose build was under way waited for that build. With builds as
tasks of their own (Test runs), ten unit benches and their 23 tests took
317 s instead of 1,276 s, with two workers and two compiler jobs a build in
both runs. The old runner built them one after another while the second
worker waited, and the new one built two at a time. The load average fell
from about 50 to about 20 during the second run, which accounts for about
half of the gain, as each build there took about half as long. The whole
target has not been timed with the new runner. Replaying the CI run's own
build and test times through the new order, with two slots a build, gives
about 13 minutes at eight jobs, if each build with four compiler jobs takes
as long as it took there with eight.

Error rates
-----------

``dv/model/fer.py`` measures how far the fixed-point decoder falls behind
its float list-8 peer. Each frame is sent as QPSK over AWGN and received as
its exact LLR, 2√2·y/N0. The fixed-point decoder gets that LLR quantised as
round(4 × LLR) and clipped to ±31, and the float peer gets it unquantised.
The peer uses min-sum F and G and the hard-decision path metric, in
floating point without saturation.
Every batch of 1,000 frames has a seed of its own, so the counts do not
depend on ``--jobs``, and a longer run repeats the batches of a shorter one
before adding its own.

A frame fails when no path passes or the payload is wrong. At each of four
Es/N0 points the run counts the failures and gives each rate a 95 percent
Wilson interval. The FER 1e-2 point is interpolated linearly in log10 of
the rate between the two grid points around it, and the gap is the
fixed-point decoder's point minus the float peer's. The low end of the
gap's range pairs the fixed-point curve of lower bounds with the peer's
curve of upper bounds, and the high end pairs the opposite bounds. A check
fails when its gap is over 0.2 dB or when a curve does not reach 1e-2 in
its grid. The check reads the gap itself, so we call a figure settled only
when its whole range lies on one side of 0.2 dB.

PBCH soft combining
~~~~~~~~~~~~~~~~~~~

With ``--combine`` the run decodes PBCH bursts (A = 32, E = 864) of one
cell, two frames apart, each with noise of its own at the same Es/N0. Each
burst is rate-recovered alone. The fixed-point path adds the kept bursts to
the current one through their difference code words and saturates once, as
the history pass does, and the float peer adds its bursts the same way
without saturation. The sum is decoded with the SFN check of the right
hypothesis. Each of the three wrong values of the SFN's 3rd and 2nd LSB is
decoded as well and counted when it passes. A single burst is decoded
alone, without the check. ``--bursts`` picks the burst counts, and ``make
fer-combine`` passes ``COMBINE_BURSTS`` (1, 2 and 4 by default) and
``COMBINE_FRAMES`` (20,000) to the run.

.. list-table::
   :header-rows: 1

   * - Bursts
     - Es/N0 per burst (dB)
   * - 1
     - -9.0, -8.5, -8.0, -7.5
   * - 2
     - -12.0, -11.5, -11.0, -10.5
   * - 4
     - -15.0, -14.5, -14.0, -13.5

Results
~~~~~~~

Four bursts were run at 100,000 frames a point with ``make fer-combine
COMBINE_BURSTS=4 COMBINE_FRAMES=100000 JOBS=3``, which took 10 min 48 s
beside other work on a shared 8-core machine. The same command run outside
make gave the same counts.

.. list-table::
   :header-rows: 1

   * - Es/N0 per burst (dB)
     - Fixed-point errors
     - Float errors
   * - -15.0
     - 15,908
     - 11,780
   * - -14.5
     - 6,299
     - 4,472
   * - -14.0
     - 1,926
     - 1,320
   * - -13.5
     - 424
     - 284

The fixed-point decoder reaches FER 1e-2 at -13.78 dB and the float peer at
-13.91 dB, a gap of +0.13 dB with a 95 percent range of +0.08 to +0.17 dB.
The whole range is below 0.2 dB, so the four-burst figure meets its target.
It is also above zero, so the loss is real. No wrong hypothesis passed its
CRC and SFN check in 1,200,000 tries (95 percent upper bound 3.2e-6).

.. list-table::
   :header-rows: 1

   * - Run
     - Frames a point
     - Two bursts
     - Four bursts
   * - ``make fer-combine COMBINE_BURSTS=4 COMBINE_FRAMES=100000``
     - 100,000
     - not run
     - +0.13 dB (+0.08 to +0.17)
   * - ``make fer-combine``, release 1.3, not rerun since
     - 20,000
     - +0.05 dB (-0.04 to +0.14)
     - +0.14 dB (+0.06 to +0.23)
   * - ``test_fer_gap_pbch_combining``
     - 2,000
     - +0.05 dB (-0.24 to +0.40)
     - +0.14 dB (-0.16 to +0.44)

The last row is from the test's own arguments run with three jobs
(``python3 -m dv.model.fer --configs none --combine --jobs 3``), which took
35 s.

The loss comes from the demodulator model, not from the combining. The
LLR's noise has a standard deviation of 2/√N0, which the scale of 4 turns
into 1.6 levels at -14 dB a burst, against 2.8 to 3.4 levels on the
one-burst grid and 3.3 to 5.7 levels on the grids of ``make fer``. Taken as
added noise, rounding has a variance of about 1/12 of a level squared,
which at 1.6 levels is worth about 0.14 dB of Es/N0 (10 log10(1 + 1/(12 ×
1.6²))) and at 3.3 levels about 0.03 dB. An earlier probe of 6,000 frames also put the gap on the
scale. A real demodulator would set its scale from its noise estimate, but
the model keeps the fixed scale of 4, because the target is met with it.

Pinned inputs
~~~~~~~~~~~~~

With ``--pinned`` the run sends random DCI payloads with every LLR at ±31,
each sign flipped with a fixed probability (1/10 for A = 39 at
E = N = 512, 1/20 for A = 57 at E = 432), and counts the frames that each
fixed-point mode and the float peer find with the right payload. ``make
fer-pinned`` runs it alone at 200 frames a case, and
``test_fer_pinned.py`` repeats those frames in ``make test`` and checks
that the peer finds all of them and each fast mode at least 97 percent.
The standard modes' losses on these inputs are a known issue in the
README.

Fast-node cases
---------------

The fast-node mode has cases of its own, written by the same generators
from the model's fast mode (``fast=True``). A case's flags field holds
early termination in bit 0 and the mode in bit 1, and the testbenches put
bit 1 into ``dec_job_t.fast_nodes``. The engine bench also types every node
from the frozen mask itself and hands the map over in
``code_tables_t.node_type``, while the core bench takes it from the
constructor. Every standard case file is unchanged by this, byte for byte.

The generators keep searching until the fast nodes of a set exercise every
node type at every stage that a downlink code reaches (rate-0 at stages 2
to 7, repetition at stages 2 to 8, rate-1 and SPC at stages 2 to 4, and up
to stage 5 for the reduced build), a node entered while the list is not yet
full, LLRs pinned at 127, LLRs of 0 from puncturing, tied magnitudes, odd
and even SPC parity, a repetition cost cut to 1,023 and a metric at 1,023
after a node. No downlink code visits a rate-0 node above stage 7.

Fast and standard decoding agree on most decodes, so every fast set also
holds noisy decodes whose fast-mode record (mask, metric or payload)
differs from the standard one, found by decoding batches of frames near the
waterfall in both modes. An engine or core that ignored the mode bit would
fail those. The generators print how many records of each set the mode
changes.

Records do not show every slip in the walk, though. If the walk descends a
repetition node of stage 7 down to stage 4 instead of decoding it whole,
the records and the number of sorts stay the same, and in 3,600 noisy
decodes of three codes with such nodes (A = 140 and E = 1,728, A = 12 and
E = 289, A = 39 and E = 864) the model gave the same record both ways.
The engine bench therefore walks each case's tree by the rules on its own
and, for every decode that ends without an early stop, compares the
number of sorter results, the number of nodes decoded whole and the leaves
they cover with what the frame did. Mutant m921 is that slip, and
``engine_fast_corner`` kills it.

.. list-table::
   :header-rows: 1

   * - Test
     - Cases
     - What it adds
   * - ``engine_fast``
     - ``engine/fast.txt``
     - the basic codes clean and noisy, and noise only
   * - ``engine_fast_codes_standard``
     - ``engine/fast_codes_standard.txt``
     - the decodes of ``engine/fast.txt`` in the standard mode, with the
       standard records
   * - ``engine_fast_corner``
     - ``engine/fast_corner.txt``
     - the level-16 code's 128-LLR repetition node clean, noisy, pinned at
       127 and with its cost cut to 1,023, LLRs of 0 from puncturing,
       pinned LLRs and metrics at 1,023
   * - ``engine_fast_two_frames``
     - ``engine/fast_two_frames.txt``
     - pairs of decodes of one code loaded in the same cycle (``+pairs``),
       so both frames can deliver a node row together, and two pairs that
       put a standard decode beside a fast one
   * - ``engine_fast_abort``
     - ``engine/fast_abort.txt``
     - short codes whose first node is a rate-1 or SPC node, with the 24
       abort rounds stepped evenly through delays of 1 to 48 cycles after
       loading (``+abort_from``), to land in the first split chain or its
       CRC work
   * - ``engine_fast_reduced``
     - ``engine/fast_reduced.txt``
     - the reduced build (list of four, N up to 128)
   * - ``engine_fast_queue``
     - ``engine/fast_queue.txt``
     - codes whose walk reaches another fast node within four tree
       operations of a rate-1 or SPC node of 16 LLRs, with no leaf pair
       between, two noisy decodes of each in pairs, and aborts 1 to 150
       cycles after loading
   * - ``engine_fast_queue_reduced``
     - ``engine/fast_queue_reduced.txt``
     - the same in the reduced build, where a rate-1 node of 16 LLRs makes
       three splits, with aborts 1 to 100 cycles after loading
   * - ``core_fast``
     - ``core/fast.txt``
     - fast decodes through the whole core, with standard decodes between
       them so that the two frames hold decodes of different modes
   * - ``core_fast_clear``
     - ``core/fast.txt``
     - the same, with the clear stepped from 150 to 450 cycles after the
       last LLR beat of two level-16 decodes, every 30 cycles, and the
       in-flight abort at 260 cycles

The abort and clear delays were chosen from the plan's timing of a
fast-mode decode before the engine decoded fast nodes, and were not tuned
afterwards. Every fast test passes.

The two queue tests were meant to hit ``node_end_queue_busy`` above the
unit, with a node that ends while its frame's CRC queue still holds the node
before. The point cannot be reached there, because the queue is through with
a node and the leaf bits behind it before the frame's next node can end
(SC tree engine page, CRC unit), so the tests instead run the codes that
come closest and rely on the engine's assertions that every hand-off finds
its queue free and is taken in the cycle it is offered. Each test prints,
per frame, its node hand-offs and the fewest cycles its queue was free
before one: 11 in ``engine_fast_queue`` and 5 in
``engine_fast_queue_reduced``, with no cycle held, in the simulator and in
Verilator. Their abort windows were set from the short decodes of these
codes so that at least 12 of the 24 aborts hit a decode (22 and 23 do in the
simulator, 23 and 24 in Verilator). ``make coverage TEST_ONLY='engine_fast_queue
engine_fast_queue_reduced node_seq_unit'`` reports the point hit by
``node_seq_unit`` alone. Of the engine's other fast-node points, both queue
tests hit all but the repetition nodes of stages 4 to 8. Only
``engine_fast_queue`` reaches stages 4 and 5, and neither reaches 6 to 8.

In the run of ``engine_fast_codes_standard`` with two decodes in flight, one
decode (A = 1, E = 25) used to get no outcome. The testbench had written it
into mother buffer 0 in the cycle after the engine handed that buffer back,
so the engine never saw the buffer empty. It kept the buffer bound to the
frame that had just released it, and the new job never started. The engine
now unbinds a buffer in the cycle it hands it back, and an assertion checks
that every bound buffer is owned by a frame. ``engine_refill``
(``engine/refill.txt`` with ``+refill``) loads the second decode of each pair
into buffer 0 in the cycle after its release. It timed out before the change
and passes with it, as does ``engine_fast_codes_standard``.

At the top level, ``top_fast_differ`` runs 42 noisy candidates in three
slots in fast mode, and ``top_fast_differ_standard`` runs the same input
with ``CTRL.FAST_NODES`` cleared. The record of every one of them differs
between the modes in more than the mode bit, so a fast-node rule that slips
in a metric or in the order of the list is likely to change some of those
42 records, where the other top-level tests hold only four such candidates.
``fast_differ()`` in ``gen_top_cases.py`` finds them by decoding batches of
64 frames of each row below in both modes with the model, within 1 dB of an
Es/N0 near the row's waterfall, and keeping the frames whose records
differ. We quantise these LLRs at four times the scale of the error-rate
runs, as from a demodulator that overrates its symbols. Many of them then
sit at 31, and the standard decoder's internal LLRs clip where the fast
nodes' sums and splits do not. In a check of 256 frames of each row at
those Es/N0 values, 354 of the 3,840 frames differed at this scale and 7 at
the error-rate scale. The generator also builds the case of the other mode,
and it stops unless each of the 42 records differs from its record there
in the status, RNTI, A, metric or payload field.

.. list-table::
   :header-rows: 1

   * - Kind, AL
     - A
     - E
     - N, bit selection
     - RNTIs listed
     - Candidates
   * - DCI, 16
     - 140
     - 1,728
     - 512, repetition
     - 1
     - 1
   * - DCI, 16
     - 57
     - 1,200
     - 512, repetition
     - 2
     - 1
   * - DCI, 16
     - 39
     - 1,728
     - 512, repetition
     - 1
     - 1
   * - DCI, 8
     - 57
     - 864
     - 512, repetition
     - 2
     - 2
   * - PBCH
     - 32
     - 864
     - 512, repetition
     - 1
     - 2
   * - DCI, 4
     - 140
     - 432
     - 512, puncturing
     - 1
     - 2
   * - DCI, 4
     - 39 and 57, 57 sent
     - 432
     - 512, puncturing
     - 1
     - 2
   * - DCI, 4
     - 39
     - 432
     - 512, puncturing
     - 2
     - 2
   * - DCI, 2
     - 57
     - 216
     - 256, puncturing
     - 2
     - 4
   * - DCI, 2
     - 100
     - 216
     - 256, shortening
     - 1
     - 3
   * - DCI, 2
     - 80
     - 216
     - 256, shortening
     - 1
     - 4
   * - DCI, 2
     - 39
     - 150
     - 256, puncturing
     - 1
     - 3
   * - DCI, 1
     - 12
     - 108
     - 128, puncturing
     - 1
     - 7
   * - DCI, 1
     - 20
     - 108
     - 128, puncturing
     - 1
     - 5
   * - DCI, 1
     - 39
     - 108
     - 128, shortening
     - 2
     - 3

Where two RNTIs are listed, the second one was sent, so a record that turns
from ``ok`` to ``nodci`` also changes its RNTI field, and the two-size
candidates change their A field the same way. Of the 42 candidates, 18 are
``ok`` only in fast mode, 2 only in the standard mode, and 22 are ``ok`` in
both with different metrics. No candidate is ``ok`` in both modes with
different payloads. Each candidate has its own units, so no decode is
shared, and the first lines of each case file list every candidate with
both records.

Both tests pass in the simulator, where each takes about 50 s of processor
time, twice as much as ``top_fast_pbch``, and in Verilator, where each
takes about 10 s once the testbench is built. To see that every candidate tells
the modes apart in the block, we ran scratch copies that are not kept: the
standard case with the mode bit set in its ``CTRL`` write, so the fast
input against the standard records, and the fast case with the bit
cleared. With the mode bits left out of the comparison, each copy failed on
exactly the 42 candidate records and on the ``slot_done`` records of the
first and third slots, whose counts differ. The second slot's counts are
the same in both modes. With the mode bits compared, the fast input failed
all 45 records, and a copy of the fast case with only the mode bits left
out passed.

Top level in fast mode
----------------------

``CTRL.FAST_NODES`` is set at reset, and the top-level case generator keeps
it set in every ``CTRL`` write, so every top-level test decodes in fast mode
and expects the model's fast-mode records. A case built with
``fast_nodes=False`` clears the bit in its first enabling write, before its
first ``slot_open``. Seven tests run that way, each named after its fast
test with ``_standard`` appended: the three cycle targets,
``top_dci_levels``, the soak's first seed and the two expiry cases of the
release review. Their case files are the release 1.0 cases under a new
name, and ``level16_standard.txt`` has one ``measure`` step more.
The two expiry cases were tuned for the standard decoder, and in fast mode
``top_review_expiry_outcome`` gives no ``late`` record and
``top_review_expiry_job`` gives 3 instead of 8. Each therefore has a fast
version with its own deadlines, ``top_review_expiry_job_fast`` and
``top_review_expiry_outcome_fast`` (below).
``top_fast_differ_standard`` runs that way too, with the input of
``top_fast_differ`` (Fast-node cases).

Each fast target test runs its slot a second time after clearing the bit
between the slots, with the same LLRs and descriptors under another slot
number, and its ``faster`` step (``dv/tb/README.rst``) fails unless the fast
figure is below the standard one. ``top_slot48_et`` does this for each of
its ten seeds and compares the two means. The requirement's limit is
checked on the fast figure there, and on the standard figure in the
``_standard`` test, by the same ``level16`` and ``target`` steps as in
release 1.0. We ran copies of ``level16``, ``level16_standard``, ``slot48``
and ``slot48_standard`` with the limit just below the measured figure, and
of ``level16`` with the two groups of ``faster`` swapped, and each of the
five failed on that check. The figures below are from one run of each test
on the current RTL.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Fast mode
     - Standard mode
     - Tests
   * - level-16 candidate, A = 140, record's cycles field
     - 1,500 cycles
     - 911
     - 1,270
     - ``top_level16``, ``top_level16_standard``
   * - 48 candidates, early termination off, last LLR write to
       ``slot_done``
     - 24,000 cycles
     - 10,499
     - 14,020
     - ``top_slot48``, ``top_slot48_standard``
   * - the same with noise in 46 candidates and early termination on, mean
       of ten seeds
     - under 12,000 cycles
     - 9,471
     - 11,421
     - ``top_slot48_et``, ``top_slot48_et_standard``

The fast target tests measure the same standard figures in their second run.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_fast_deadline``
     - 63 slots, each with two level-16 decodes (A = 140) in the engine's
       two frames and a level-4 decode behind them. A calibration slot of
       the same mix gives the cycles from the ring write to the second
       level-16 record (1,084 in our run), and every later deadline is set
       from it, in steps of 20 cycles over the last 1,000 cycles and then in
       steps of 3 across the record. Every record may be ``ok`` or
       ``late``, and ``latestarted`` asks for at least 10 ``late`` records
       with a nonzero cycles field, so from decodes that had started. Our
       run had 157 ``late`` records, 153 of them from started decodes.
   * - ``top_fast_pbch``
     - three slots of the same data (fast, standard, fast), each with a
       clean PBCH, one at -6 dB, one at -14 dB, a second descriptor sharing
       the clean decode, three DCI candidates and a PBCH whose record tells
       the modes apart (``ok`` in fast mode, ``nodci`` in the standard one)
   * - ``top_fast_rnti_pair``
     - 16 pairs of one candidate under 0xFFFF and 0xFFFE, with each RNTI
       sent and each listed first, at A and AL of 12 and 1, 39 and 2, 57 and
       4, and 57 and 8, noiseless and at 0 dB. Every pair shares one
       decode, and exactly one of its candidates gets ``ok``.
   * - ``top_fast_crc_fail``
     - two noise-only candidates of each code below, once with early
       termination on and once off. All records are ``nodci``, and the
       mean of their cycles fields must be lower with early termination
       (417 against 586 cycles in our run).
   * - ``top_review_expiry_job_fast``
     - three slots, each with four level-16 decodes (A = 140), two more
       than the engine's frames hold, with deadlines of 800, 1,250 and
       1,600 cycles, then a slot without a deadline. The
       first slot expires before any outcome and before its fourth decode
       starts, the others early and late in their third and fourth decodes.
       Every record has one expected status, which gives 8 ``late``
       records as ``top_review_expiry_job_standard`` has in the standard
       mode, and ``latestarted`` asks for 7 from started decodes.
   * - ``top_review_expiry_outcome_fast``
     - candidates X and Y share a decode (AL 1, A = 60), Z has its own
       (AL 1, A = 21), and the deadlines are offsets from a calibration
       slot's record of Z (482 cycles after the ring write in our run).
       Offsets of -400 to -75 expect ``late`` for all three, -55 to -20,
       cycle by cycle, allow ``ok`` and ``late``, and -5 to 200 expect
       ``ok``. X and Y must get the same status in every slot
       (``samestatus``), and ``latestarted`` asks for the 18 ``late``
       records of the first six slots from started decodes.

In ``top_fast_crc_fail`` the first CRC bit in decoding order lies inside a
node that fast mode decodes whole. The generator keeps a candidate only
when the model, stopped right after that bit, has eight active paths and
none alive, and the model's early termination then ends the decode at the
node's last leaf.

.. list-table::
   :header-rows: 1

   * - AL, A
     - First CRC leaf
     - Node
   * - 1, 57
     - 51
     - rate-1, leaves 48 to 63
   * - 1, 39
     - 56
     - SPC, leaves 48 to 63
   * - 2, 57
     - 188
     - SPC, leaves 184 to 191
   * - 2, 100
     - 125
     - rate-1, leaves 112 to 127

The slot model has no timing, so we chose the deadlines of the two fast
expiry cases from sweeps in the simulator. For the job case we swept the
deadline from 700 to 2,000 cycles in steps of 50. A slot's records came
972, 1,093, 1,760 and 1,889 cycles after the ring write, the fourth decode
started after 963 cycles, and a deadline of D gave its first ``late``
record D + 29 cycles after the write. The outcomes changed between the
deadlines of 900 and 950, 1,050 and 1,100, 1,700 and 1,750, and 1,850 and
1,900, so each deadline of the case is at least 100 cycles from a change.

For the outcome case we swept offsets from -200 to 4 in steps of 6 with
the release 1.0 sizes (A = 20 for all three), where the two outcomes lay
about 90 cycles apart. We then tried other sizes for X, Y and Z until the
outcome of Z followed that of X and Y closely, and swept the chosen sizes
cycle by cycle from -60 to -15. The decode of X and Y counts from an
offset of -39 and that of Z from -34, so at offsets -39 to -35 X and Y get
``ok`` and Z ``late``, and at -39 and -38 Z's ``late`` record is written
before X's ``ok``. The two decodes start about 430 cycles before the
calibrated record, so the offsets from -400 to -75 expire in the middle of
both.

The model allows ``ok`` and ``late`` for every candidate of a slot whose
deadline races its decodes. Where the expiry is far from every outcome,
the generator keeps only the status that the sweep gives
(``keep_status``), at least 29 cycles from the nearest change in the
outcome case and 100 cycles in the job case. A wrong deadline decision in
those slots fails the case, and so will a change of the decoder's timing
by more than that margin, after which the deadlines must be chosen again.
We changed the status of one expected record in scratch copies, ``late``
to ``ok`` and ``ok`` to ``late`` in each case, and each of the four copies
failed on that record. A copy whose ``samestatus`` step paired X with Z at
offset -37 failed too.

Both cases pass in the simulator and in Verilator with the same counts:
8 ``late`` records in the job case, 7 of them from started decodes, and 71
``late`` and 70 ``ok`` records in the outcome case, every ``late`` one from
a started decode. ``make coverage`` was not run on them.

Every top-level test passes in fast mode, ``top_fast_toggle`` and
``top_soak_seed13`` included. The seed-13 soak ends its third epoch with a
one-cycle hard reset in mid-traffic, which ``top_soak_seed13_hard_reset``
(fast mode) and ``top_soak_seed13_hard_reset_standard`` run alone. At that
reset edge the gather's header was waiting for the core and the engine had
a sort request on the sorter's input. Both are cleared by the reset, as
specified, but ``a_header_stable`` of the gather's read side and
``a_latency`` of the sorter still started a check at that edge, because the
disable sees a reset of one edge released already, and they fired one and
two cycles later. Like the checks of C16, these two and ``a_llr_stable``
now start only in a cycle sampled out of reset. A planted header withdrawal,
a dropped back-to-back sort and a beat advanced without ready still fire
them in ``gather_unit`` and ``sort_unit``.

``top_soak_seed13_hard_reset_standard`` failed in Verilator because of a
race in the top testbench, not in the block. The memory model reports a
record one edge after its write response is taken. In that run the
response for job 25's ``uci_done`` was taken at cycle 2,071, the last edge
before the one-edge reset, so its report came at the reset edge, where the
hard-reset task also closed the epoch. Verilator ran the task first, and
the record was matched against the next epoch, which expects nothing. The
block had written the record before the reset, as the interface allows,
and every record of that epoch is optional. Random register values play no
part, because the run fails the same way with ``+verilator+rand+reset`` set
to 0, 1 or 2. The Verilator seed changes only the testbench's random
timing. Of Verilator seeds 1 to 200, 4 failed the standard-mode case and
10 the fast-mode case, on a ``uci_done`` or ``result`` record, and each time
the write response came at the edge before the reset. In the simulator,
seeds 1 to 12 of each case, a third of them with random register values,
failed once in the same way (seed 8 of the fast-mode case). The testbench
now checks a pending report before it closes an epoch, so the record is
checked once, against its own epoch, whichever process runs first.

``top_hard_reset_at_record`` places this race on purpose. It publishes four
UCI jobs and resets for one edge at the edge of the first record write
response, then again at the second in a new round, and a final round runs
two jobs to completion. Before the fix it failed in both simulators. In the
simulator it also fired ``a_head_stable`` of the sequencer's UCI queue,
because a job waiting at the queue's head was dropped by the reset, which
Verilator did not report. This is the same one-edge problem as above, so
that check now also starts only in a cycle sampled out of reset. A planted
fault that lowers the queue's valid while its head waits still fires it in
``top_uci_mix``.

After both changes, the two seed-13 cases, ``top_hard_reset_at_record``,
``top_hard_reset``, ``top_hard_reset_random``, ``top_uci_hard_reset`` and
the five soak tests pass in both simulators. Verilator seeds 1 to 200 of
both seed-13 cases and 1 to 50 of the new case pass as well. No release
review case holds a hard reset. ``make coverage`` was not run.

The same false start threatens every check that begins on a waiting
handshake and looks at the next cycle, because the reset clears the valid
that the check expects to stay high. We went through every concurrent
assertion of ``rtl/`` whose check reaches past the edge it starts on. The
checks below can start on a state that a one-edge reset then clears, and
they now also start only in a cycle sampled out of reset.

.. list-table::
   :header-rows: 1

   * - Module
     - Checks
   * - ``rsl_host``
     - ``a_ar_stable``, ``a_pay_stable``
   * - ``rsl_host_job_reader``
     - ``a_ar_stable``, ``a_desc_stable``
   * - ``rsl_host_regs``
     - ``a_access_wait``
   * - ``rsl_host_res_writer``
     - ``a_aw_stable``, ``a_w_stable``
   * - ``rsl_result_writer``
     - ``a_rec_stable``
   * - ``rsl_fifo``
     - ``a_out_valid_held``
   * - ``rsl_seq_dispatch``
     - ``a_job_stable``
   * - ``rsl_slot_seq``
     - ``a_stage_stable``, ``a_current_left_closed``
   * - ``rsl_sc_node_seq``
     - ``a_crc_hold``
   * - ``rsl_uci_front``
     - ``a_pay_req_stable``, ``a_code_stable``
   * - ``rsl_uci_enc``
     - ``a_code_stable``, ``a_pay_req_stable``, ``a_done_stable``
   * - ``rsl_uci_back``
     - ``a_done_stable``
   * - ``rsl_uci_stream``
     - ``a_tvalid_held``, ``a_beat_stable``

``a_access_wait`` is a little different. PREADY is low in the cycle after
every reset, so the check can start at the last edge of a reset of any
length if an APB access is held through it. ``a_current_left_closed`` starts
when the current slot changes at the reset edge, and the reset clears the
slot's close.

The other checks that reach past their first edge are left alone, because
the state a reset leaves cannot fail them:

.. list-table::
   :header-rows: 1

   * - Check
     - Why the reset cannot fail it
   * - ``a_build_bounded`` (constructor)
     - the reset returns the build to idle, which is what the check waits for
   * - ``a_out_data_held`` (FIFO)
     - it needs the output valid one cycle on, and the reset clears it
   * - ``a_lock_only_stored`` (gather stream), ``a_served_next`` (node
       unit), ``a_flush_drops`` (node sequencer)
     - the cleared lock, request and state are what they expect
   * - ``a_sort_spacing`` (node sequencer)
     - the frame's node-sort flag is reset, and it gates the sort valid
   * - ``a_decode_counted``, ``a_decode_rnti_count`` (descriptor check)
     - the action resets to a record, which meets both
   * - ``a_decode_two_sizes`` (descriptor check)
     - the candidate register has no reset and is loaded as without one
   * - ``a_frame`` (sorter)
     - the frame tags have no reset and follow ``i_frame`` through it
   * - ``a_final_latency`` (CRC unit)
     - it looks back two cycles, and the reset only lowers the final valid

The three checks of the form ``!i_rst_n |=> ...`` check the reset itself
and have no disable. Checks built on their own registers, such as
``a_outcome_stable`` of the engine's start unit, are safe as long as those
registers are reset, because they see the reset as the design does.

``top_stall_hard_reset`` resets for one edge three times on a stalled
transfer. The first reset comes while the sink holds TREADY low on a beat of
an E = 8,192 packet, the second while the memory holds its write channels
low on a ``uci_done`` record, and the third while it holds ARREADY low on a
descriptor read. Two jobs then run to completion. On the RTL before this
change the simulator fired ``a_tvalid_held`` of the uplink stream,
``a_aw_stable`` and ``a_w_stable`` of the result ring writer and
``a_ar_stable`` of the host, one at each reset. The same case on that RTL
was not run in Verilator.

Three mutants show that the guarded checks still catch a real fault. m931
lowers the uplink stream's TVALID in a stall, m932 moves the result ring
writer's W channel to the record's second half while the first one waits,
and m933 drops the UCI front end's code while the back end holds it off.
In the simulator ``uci_unit`` kills m931 and m933 and ``host_unit`` kills
m932 (``make mutants MUTANT_IDS='m931 m932 m933'``). The logs show
``a_tvalid_held`` of the stream firing for m931, ``a_w_stable`` of the
writer for m932, and ``a_code_stable`` of the front end and of
``rsl_uci_enc`` for m933. In all three runs the testbenches' own checks
of the sink or the memory fail as well. The mutants were not run in
Verilator.

After these changes the simulator passes ``top_stall_hard_reset``,
``top_hard_reset``, ``top_hard_reset_random``, ``top_hard_reset_at_record``,
``top_uci_hard_reset``, both seed-13 hard-reset cases, ``top_soft_reset``,
``top_soft_reset_random``, ``top_uci_soft_reset`` and the unit tests of the
modules touched (``fifo_unit``, ``host_unit``, ``writer_unit``,
``node_seq_unit``, ``uci_unit`` and ``uci_resets``, each with its seeds,
and every ``seq_*`` test), 46 tests in all, and Verilator passes the same
46. ``make lint`` and ``make elab`` pass, and only assertion code changed.
The engine, core and other top-level tests were not run again, and neither
was ``make coverage``.

Only the records show where a deadline met a decode. Whether an expiry in
``top_fast_deadline`` met a split chain is left to the cover point
``abort_hits_node_split``, which only ``make coverage`` measures, and that
was not run. Neither were the gate-level test nor the Verilator run of
these tests.

Other terms of a disable
~~~~~~~~~~~~~~~~~~~~~~~~

The reset is not the only term that a disable reads unsampled. Any term
that a register holds high from one edge to the next is seen at the second
edge as high by the check, which samples it, and as low by the disable. We
went through the gather's ``drop`` and the UCI back end's ``stop`` for this
case, as below.

In ``rsl_gather_read``, ``drop`` is the registered clear or an abort of the
job's slot context. ``a_llr_stable`` and ``a_header_stable`` start on a
waiting ``o_llr_valid`` or ``o_core_job_valid``. Both valids come from
registers and stay high in a drop, so both checks also sample ``!drop`` in
their antecedent. In the cycle of a pulse the check that the next edge
would start has a false antecedent, and the check started at the edge
where the pulse rises is disabled at once. A pulse therefore cannot start
either check.

In ``rsl_uci_back``, ``stop`` is the clear or ``stopping_r``, which holds
the stop until a started packet has ended. ``a_done_stable`` starts on
``o_done_valid``, which is gated by ``!stop``, as above.
``a_finished_bound``, ``a_packet_in_order`` and ``a_write_owned`` look at
one cycle only. In a stop of one cycle the registers that they read have
not changed yet, so the values sampled in that cycle are those of the state
before the stop, in which the checks hold. A longer stop has already
emptied the completion queue and cleared the walker's write enable at its
first edge, and its last cycle flushes only when no packet is out, so that
cycle holds no write, no completion and no packet end.

Two directed cases drive these pulses at the clock edge, as the
sequencer's and the host's registers drive them. ``gather_unit`` and its
seeds abort for one cycle on a stalled LLR beat and on a stalled header,
and on a beat and a header that the core would take in the abort cycle,
and ``uci_resets`` and its seeds clear for one cycle on a stalled
completion and on a packet stalled on TREADY. Both pass on the RTL of this
release in the simulator and in Verilator. The earlier abort cases of
``gather_unit`` are driven between edges, where the disable is still high
at the next edge, so they never reached this case.

For the back end the argument rests on the gated valid, and m942 takes the
gating away by offering the completion during a stop. The new cases kill it
through ``a_done_stable`` and the testbench's completion check, and the
testbench before them passes it (``make mutants MUTANT_IDS='m942'``, in
the simulator). The gather's checks rest on the sampled ``!drop`` instead.
Its row m941 lets a header pass in an abort of the other slot context,
which the core refuses, and ``gather_unit`` kills it at the header that the
core would take in the abort cycle.

Not examined for this case are the checks of ``rsl_uci_walk``, which take
the same ``stop`` as ``i_stop``, the clear of ``rsl_gather_stream`` and of
``a_units_in_regions`` in ``rsl_llr_gather``, and the terms of other units
that the known issues name.

UCI encoder
-----------

The encoder's unit test (``dv/unit/uci``) drives ``rsl_uci_enc`` on its own.
Its jobs and their expected bytes are written by ``dv/unit/uci/gen_cases.py``
from the model's ``encode_uci``, and the bench compares every uplink beat,
every completion and every payload read with them. Three bus-functional
models sit around the encoder:

- a payload memory that answers one read at a time as the host does, after
  a random latency, with gaps in ``i_pay_valid``, noise in the bits at and
  above A, and ``i_pay_error`` on a chosen beat of some jobs
- an uplink sink with random ``TREADY`` that checks ``TDATA``, ``TUSER``,
  ``TLAST`` and ``o_uplink_busy`` on every beat, and that a beat is held
  unchanged while ``TREADY`` is low
- a completion checker with random ``i_done_ready`` that checks the fields
  and order of every ``uci_done``, that an ``ok`` one comes after its
  ``TLAST``, and that it is offered in the cycle after the ``TLAST`` when no
  older completion waits

The sweep runs every job of ``sweep.txt`` three times: one job at a time for
the latency, all back to back under random traffic, and then the runs of
``runs.txt`` (four equal jobs each) back to back with ``TREADY`` high for the
gap between packets. The reset test runs three soft-reset rounds and three
hard-reset rounds. In each round a packet of E = 8,192 is in flight with two
more jobs queued behind it. A soft reset comes while the sink holds
``TREADY`` low in mid-packet and stays high until ``o_uplink_busy`` falls, as
the host drives it. The packet must then run to its ``TLAST``, the queued
jobs must send nothing and complete nothing, and no completion may be
offered while ``i_clear`` is high. A hard reset cuts the packet, after which
``TVALID`` must stay low and the sink drops the partial packet. In both
cases a job is offered throughout the reset and must be taken in the first
cycle after it ends, and ``o_job_ready`` must stay low during it. The sweep
does not check the job port during its initial reset, which is left to the
reset test.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
     - Traffic
   * - ``uci_unit``
     - ``sweep.txt`` (97 jobs, 8 with a payload error) and ``runs.txt`` (44)
     - ``TREADY`` and ``i_done_ready`` 70 %
   * - ``uci_unit_seed2``
     - the same
     - ``TREADY`` 30 %, ``i_done_ready`` 40 %
   * - ``uci_unit_random``
     - the same
     - as ``uci_unit``, from random register values
   * - ``uci_resets``, ``uci_resets_seed2``, ``uci_resets_random``
     - ``resets.txt`` (30)
     - 60 % while the packets run, then 100 % after each reset

The latency and the gap are checked against the figures of the UCI encoder
page. With M the cycles from the payload request to its first beat (1 in
these runs), B = ceil(A/128) and W the back end's walk cycles, the first beat
of a job taken by an idle encoder must come within
max(82, M + B + 10) + N/32 + W + 9 cycles of its hand-off. Within a run of
equal jobs, the gap after each ``TLAST`` must not exceed the larger of
max(80, M + B + 8) + N/32 - ceil(E/8) and W + 8 - ceil(E/8), and 0 when both
are negative. For example, A = 12 and E = 21 (N = 32, W = 6) allows 98
cycles of latency, and a run of A = 100 and E = 512 allows a gap of 32. The
bench prints ``uci latency`` and ``uci gap`` lines with the measured and the
stated figure. In all three sweep tests each of the 89 latencies and 33 gaps
equals its stated figure.

Two-segment jobs have tests of their own, with jobs written by the same
generator from the model's ``encode_uci_job``. The payload memory checks
each request against the job: one read of ceil(A/128) beats, or for two
segments ceil(s/128) beats from the address and then the read from the
address plus 16 x floor(s/128), requested only after segment 0's last beat
has returned. The sink takes packets of up to 16,385 bits and fails when
``TVALID`` drops inside a packet, which checks that the segment boundary
costs no cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``uci_two_segment``, ``uci_two_segment_seed2``,
       ``uci_two_segment_random``
     - A of 359 and 360 with E of 1,087 and 1,088, A of 1,012 and 1,013,
       A = 1,706 with E of 16,384 and 16,385, odd and even A, E_r with and
       without a factor of 8 and of 64, each bit selection mode within a
       segment, runs of equal two-segment jobs, and one- and two-segment
       jobs in turn (``two_segment.txt``, ``two_runs.txt``,
       ``mixed.txt``); seed 2 also holds ``TREADY`` low on the boundary beat
   * - ``uci_errors``, ``uci_errors_seed2``
     - a read error on the first and the last beat of each segment's read
       for four job shapes, each error job behind and ahead of other jobs,
       and completions held back with three and with four waiting
       (``errors.txt``, ``held.txt``)
   * - ``uci_resets_two``, ``uci_resets_two_seed2``,
       ``uci_resets_two_random``
     - soft and hard reset rounds with two-segment jobs, and a soft reset
       swept one cycle at a time across segment 1's read, the start of its
       walk and the first beat (``resets_two.txt``)

Each two-segment job's latency and each gap within a run are checked
against the two-segment formulas of the UCI encoder page, with each read's
own M and B. Every measured figure equals its stated one. Two gaps are not
checked: between two-segment jobs of different E, because the general
formula needs the cycle in which segment 0's code is taken, which is
internal, and from a one-segment job to a two-segment one where segment 1's
code was not taken by the earlier ``TLAST``. In the committed runs every
such pair met that condition.

py3gpp's chain (``nrCRCEncode``, ``nrPolarEncode`` and ``nrRateMatchPolar``)
agrees with single-segment UCI only with CRC11, because it places no
parity-check bits, and only when E is at least N, because its rate matcher
only repeats. It has no coded-bit interleaver, and it fixes N at 2^n_max.
With n_max 10 that N equals the N of section 5.3.1 when A is 54 or more and
E is 1,024 or more. We therefore check the model against py3gpp in
``dv/model/tests/test_uci_py3gpp.py`` in three ways:

- 90 jobs at py3gpp's own N of 1,024, bit for bit before the interleaver
- 60 jobs of N = 256 or 512 (A of 20 to 53, or E just above a power of two),
  with py3gpp run at the model's N, so the N rule itself is not checked there
- every unit-test job that py3gpp covers (64 of the 162 error-free jobs),
  whose expected bytes must equal py3gpp's output passed through the model's
  interleaver

The other jobs, with CRC6 and parity-check bits, puncturing or shortening,
are checked against the model only, as is the coded-bit interleaver. The
same file checks every mask of ``dv/tests/cases/construct/uci_masks.txt``
against the model, so the constructor's UCI form and the model place the
minimum-row-weight parity bit alike.

The model's ``encode_uci_job`` gives a job's whole packet. A one-segment job
is encoded as before. A two-segment job is split into its two segments of
A'/2 bits, with the filler bit of an odd A at the front of segment 0, and
each segment is encoded as a CRC11 code of K_r = A'/2 + 11 at E_r =
floor(E/2). The slot model admits jobs by the same rule and lists the two
payload reads of each job, and a failed line in either read makes the job an
``error``. The segments are checked against py3gpp in two ways:

- 60 two-segment jobs whose segments are repeated (E_r of at least N, with N
  of 512 or 1,024) are encoded segment by segment with py3gpp's chain, passed
  through the model's interleaver and compared with the whole packet
  (``test_uci_py3gpp.py``)
- 27 two-segment jobs are split at E_r, and each half is de-interleaved by an
  inverse written in the test itself, which is checked against the model's
  interleaver for about 450 lengths. Where E_r is at least N, py3gpp
  recovers and decodes each half to its segment, filler included, and checks
  its CRC11 (``test_uci_segments.py``)

Below E_r = N py3gpp can neither puncture nor shorten, so there the second
check stops at the interleaver and compares the de-interleaved halves with
the model's own bit selection. The 27 jobs cover A = 360, 361, 1,013, 1,014
and 1,706, E = 1,088 and 1,089, odd and even E, E_r below and above N,
E_r that is a multiple of 8 or 64 and E_r that is not, and repetition,
puncturing and shortening within a segment.

The encoder's cover points, with the number of error-free sweep jobs that
hit them:

- A of 12, 19, 20 and 1,012 (6, 11, 6 and 3 jobs)
- CRC6 without and with the minimum-row-weight parity bit (17 and 8)
- repetition, puncturing and shortening (39, 18 and 32), with E on both sides
  of N and of 16K = 7E, and E equal to N (9)
- E of 8,192 (6), and a payload error on any beat (8 jobs)
- a soft reset with a packet in flight and a hard reset in mid-packet (three
  rounds each)

The sweep tests and the reset tests pass.

The two-segment work changed the mutant table, which holds deliberate test
bugs. The lines of m038, m203 and m933 are gone from the rewritten front
end and stream, so those rows left the table, and m1050, m1051 and m1052
put the same faults on the lines that replaced them. m1023's line in the
sequencer's table went with the shared tag function, and m1041 drops the
generation compare from the history report's use of that function alone.
m1042 to m1049 are new, on the segment join, the half release, the
completion push, the payload fetch's filler and first-beat mask, the drop
of segment 1 after a read error and the sequencer's E_r. In a rehearsal of
``.ci/run`` on a clean clone ``make mutants`` gave 131 passed, 0 failed,
with m014 and m032 waived as before. m1048 is caught by the front end's
own assertions, while the testbench's port checks saw correct outputs.

List limit and short resets
---------------------------

A sort request at the list limit of two must keep exactly min(2, valid
candidates) survivors, the first two of the usual order. ``sort_unit`` gives
about half of its requests the limit, while the other sources carry random
flags, and compares every survivor and the returned flag with the bench's
own sort. Nine hand-worked requests come first: every candidate tied, ties
for second and third place, one active path, none, and values near 2,046.
``sort_chain_unit`` feeds the returned flag back through the chained
source, as the engine does. The proof task ``limit_prove`` (k-induction,
depth 3, 21 s) shows the count and the order at reduced size, and
``limit_cover`` reaches a limit that drops valid candidates. The sorter's
reference and its ``a_smallest`` assertion now also check the tie rule
against the candidates left out, which they did not before. In
``node_seq_unit`` about a quarter of the nodes run at the limit, with one
or two active paths, and each of them must split once.

The checks of the sorter, the node unit and the PE groups compare a
registered result with copies kept in checker registers that have no reset.
The copies follow the stage they shadow, so after the first edge of a reset
they always match the result flops, whose valid bit is reset. The edge of
the reset itself is the problem. When the reset is low for one edge and
released right after it, the disable clause sees it released, while the
antecedent samples the valid bits from before the reset, so from random
register values a check starts on random data. With the old checks,
``sort_unit_short_reset`` fired ``a_smallest``, ``a_order`` and five more
sorter checks, ``node_unit_short_reset`` fired ``a_least_reliable`` and
``a_waited_pending``, and
``node_seq_unit_short_reset`` fired ``a_state_copies``, ``a_costs_agree``
and ``a_chain_agrees``. Every check of these modules and of the node
sequencer now starts only in a cycle sampled out of reset, as the other
units' checks did in release 1.1, and the copies still have no reset. We
have no test of a PE group alone, so its row-sum check got the same fix
without a test that shows the failure, and the engine tests use longer
resets.

The node sequencer's CRC hold check is also disabled by the flush, which
the frame drives from a register. A flush of one cycle is released right
after the edge that takes it, so the check started at that edge from the
hand-off that the flush drops, and failed a cycle later. It now also starts
only in a cycle sampled out of flush. ``node_seq_unit`` flushes a waiting
hand-off that way 14 times a run, and the old check fails there. The
deliberate test bug m456 changes a waiting hand-off, and the check still
fires.

Decoder core in adaptive mode
-----------------------------

The core bench runs the adaptive cases of ``core/adaptive.txt``, written by
``adaptive_set`` of the core case generator: clean decodes that the first
pass decides, noisy ones that need the second pass (with and without
success) and noise alone, in both node modes and with early termination on
and off. The two leading cases are clean level-16 decodes, so two frames
can hold first passes while the next decode is prepared in the third
buffer.

.. list-table::
   :header-rows: 1

   * - Test
     - What it adds
   * - ``core_adaptive``
     - every case bit for bit against the model and the number of second
       passes; a fourth header held back while two level-16 first passes
       and a waiting third decode take all three buffers; an abort with two
       buffers held and one waiting full
   * - ``core_adaptive_clear``
     - the same, with a clear of two decodes in flight
   * - ``core_adaptive_abort_fill``
     - the same, then an abort of a slot context in the cycle its decode's
       buffer fills, and one cycle before and after, while both frames run
       first passes (below)

The dispatch model's counterexample for ``ABORT_FREES_WAITING`` (Sequencer,
Model checking) is an abort in the very cycle in which rate recovery writes
the last LLR of a decode, while both frames hold their buffers in first
passes and gather is idle. ``core_adaptive_abort_fill`` times that abort
from the run. Two level-16 first-pass decodes of slot context 0 go in
first, and once both frames are busy a short decode of context 1 follows
(A = 1, E = 25). The bench counts the cycles from its last LLR beat until
rate recovery's ``o_buffer_full`` port shows its buffer full (2 cycles in
both simulators) and lets it decode. The same traffic then runs three
times with the context-1 decode aborted so that the abort is sampled one
edge before the edge that fills the buffer, at that edge, and one edge
after it. Each round checks the following:

- the buffer shows full at the abort only in the last round, so the fill
  timing has not moved
- both frames are busy and neither first pass has reported
- from the cycle after the abort until 8 cycles past the abort window and
  the fill delay, no buffer shows full with a context-1 job, and abort
  busy is high for at most 8 cycles
- in the first two rounds the aborted decode's buffer never shows full
- the next header is taken into the freed buffer while both first passes
  still run
- each context-0 decode reports exactly once and matches the model, and
  the aborted decode never reports

A last round fills all three buffers again and every decode must report.
A buffer left owned by the aborted decode takes no header, and a full one
blocks every later start, so the round ends at the bench's cycle
watchdog.

Deliberate test bug m979 (the abort leaves the full flags of its buffers)
fails the round one cycle after the fill, and m980 (the abort does not
stop a beat already taken) fails the round one cycle before it. Under m980
the stray last write marks the buffer of the aborted decode full two
cycles after the abort, which is why the bench keeps watching past the
abort window. Both are also caught earlier in the same run, which holds
the phases of ``core_adaptive``: m979 by the abort with all three buffers
taken, and m980 by rate recovery's write assertion in the abort-at-start
sweep, where one decode is aborted in every cycle after its last beat
with both frames idle. In this rate recovery an abort both stops the last write of
its decode and clears the buffer's full flag, so the counterexample itself
needs both removed. With the two lines changed on a copy of ``rtl/``, the
round one cycle before the fill passes, the round at the fill cycle fails
(a buffer still full with the aborted job), and the run then stops at the
bench's watchdog. The same copy also trips the write assertion in the
abort-at-start sweep. Two lines make no row of the mutant table, so ``make mutants`` does not repeat
that run.

Restart isolation
-----------------

A first pass that stops can leave work of its own in the shared units, and
the restart must see none of it. ``engine_adaptive_isolation`` requires at
least four restarts with each kind of work in flight at the stop: a leaf
sort, a split, a node row and CRC queue work. A leaf sort is left in flight
where the younger frame's chained sort loses the sorter to the older frame,
so the test sweeps the start of its last decode over 64 offsets behind a
long decode in the other frame. The SC tree engine page (Restart) gives the
cases and the counts. The leaf-sort requirement fails as it should on the
case file without the two swept decodes, which leaves no leaf sort in flight
with or without the sweep, and with the minimum raised to 15 on the current
cases, where the test reaches 14. With the deliberate test bug m972, which
takes every sorter result outside a node as a leaf bit, the test fails on
the engine's assertion that a leaf bit reaches the CRC unit only in a pass,
and every outcome still matches the model, because the restart clears what
the stale bits changed.

Top level in adaptive mode
--------------------------

``CTRL.ADAPTIVE_LIST`` is clear at reset, and a case built with
``adaptive_list=True`` sets it in its first enabling write. Some slots take
their modes from the ``slot_open`` descriptor instead (mode valid set), so
one case can hold all four modes. The slot model decodes an adaptive slot
through the model's adaptive decode and expects each ``ok`` record's list
size from the pass that decided it, 8 in every other record, the adaptive
flag in every result and ``slot_done`` record, and ``CNT_SECOND`` where a
case reads the counters. Only adaptive cases read ``CNT_SECOND``, so the
older case files changed only in the list size of their records when the
field was added.

A case that needs a second pass gets its input from a search with the
model. The generator sends the coded bits through noise over a range of
Es/N0 for the aggregation level and keeps the first input whose first pass
has no path alive at its end and whose second pass passes. For a first pass
that fails at the first CRC bit it sends noise and keeps inputs where both
paths of the list-two pass are dead at that bit.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_level16_adaptive``, ``top_slot48_adaptive``,
       ``top_slot48_et_adaptive``
     - the three targets in adaptive fast mode, each slot run again in fast
       mode alone; the level-16 and clean-slot figures must be below the
       fast-mode ones, and the noise slot prints both means against 12,000
   * - ``top_level16_adaptive_standard``, ``top_dci_levels_adaptive_standard``
     - the level-16 target and every level, PBCH and a linked pair in
       adaptive standard mode
   * - ``top_adaptive_retry``
     - a level-16 candidate whose record needs the second pass, against
       1,500 cycles; a retry shared by two candidates, noise that fails both
       passes and a clean candidate, with early termination off and on and
       again in adaptive standard mode
   * - ``top_level16_retry_adaptive_standard``,
       ``top_level16_retry_adaptive``
     - four level-16 frames (A = 140) at LLR magnitude 3 with Gaussian noise
       of standard deviation 7, each chosen so that the list-2 pass fails
       and the list-8 pass passes, each in its own slot whose descriptor
       sets adaptive standard or adaptive fast mode, and every record
       against 1,500 cycles
   * - ``top_slot48_et_adaptive_standard``
     - the noise slot of ``top_slot48_et`` in adaptive standard mode, its ten
       seeds' mean against 12,000
   * - ``top_adaptive_pbch``, ``top_adaptive_rnti_pair``
     - PBCH clean, retried, swamped and shared; identical candidates under
       0xFFFF and 0xFFFE and under 0x4601 and 0x4600, clean, noisy and retried
   * - ``top_adaptive_crc_fail``
     - first passes whose two paths fail at the first CRC bit, with early
       termination on and off
   * - ``top_adaptive_saturate``
     - linked level-16 candidates whose LLRs the link sum and repetition pin
       at ±127, and linked level-4 repetition candidates, each clean or
       retried
   * - ``top_adaptive_expiry_passes``
     - expiry swept across the restart of a shared decode while the other
       frame runs a first pass (below)
   * - ``top_adaptive_expiry_buffers``
     - four level-16 decodes per slot, with the deadline swept from 300 to
       1,140 cycles in steps of 60 across the time when both frames run first
       passes and the third buffer waits full
   * - ``top_adaptive_modes``
     - descriptor modes against the ``CTRL`` bits in both orders, with two
       slots open and a third ``slot_open`` waiting while ``CTRL`` changes
   * - ``top_adaptive_resets``
     - a soft reset and then a hard reset 100 cycles after ``CNT_SECOND``
       shows a level-16 second pass, the registers after each, and a slot
       with another second pass after each
   * - ``top_soak_adaptive``
     - the soak's first seed in adaptive fast mode

The restart of a decode is seen at the ports only in ``CNT_SECOND``, so
``top_adaptive_expiry_passes`` takes its reference time from that counter
(``calibreg``) in a first slot and repeats the same data in every later
slot. The X and Y candidates share a level-2 decode whose first pass fails,
and Z has a clean level-8 decode that starts next and passes in its first
pass, so at the restart the two frames run different passes. The deadline
moves in steps of 40 cycles up to 60 cycles before the reference, then
cycle by cycle to 20 cycles after it, then in steps of 40 through the
second pass. Up to 20 cycles after the reference X and Y must be ``late``,
because their second pass has all its work ahead, and later either outcome
is allowed. The expiry counts from the ``slot_open`` admission, a few tens
of cycles after the ring write, which the early start of the cycle-by-cycle
steps covers.

The port-level cover points of the mode are in ``dv/cover/cover_top.sv``.
They read the first beat of every record written to the result ring.
``make coverage`` with ``top_adaptive_retry``, ``top_adaptive_modes`` and
``top_adaptive_expiry_passes`` hit all five, and the sweep of
``top_adaptive_expiry_passes`` also hit the engine's points of an abort in a
first pass, while a restart waits, in the restart cycle and in a second
pass.

.. list-table::
   :header-rows: 1

   * - Point
     - Event
     - Tests that hit it
   * - ``adaptive_first_pass_ok``, ``adaptive_second_pass_ok``
     - an ``ok`` record of an adaptive slot with list size 2, and with 8
     - all three
   * - ``adaptive_late_after_start``
     - a ``late`` record of an adaptive slot with a nonzero cycles field
     - ``top_adaptive_expiry_passes``
   * - ``adaptive_slot_with_both_list_sizes``
     - the ``slot_done`` of an adaptive slot after ``ok`` records with both
       list sizes
     - all three
   * - ``adaptive_and_standard_slots_open``
     - a result record of one mode while a slot of the other mode has
       written a result record and not yet its ``slot_done``
     - ``top_adaptive_modes``

The model dispatches every ready decode as soon as its slot may start, so
it never lets a candidate admitted behind a blocked reader join a decode
that waits for a mother-code buffer. The hardware can, with two buffers or
three, and the cases keep identical candidates away from that moment, as
they did with two buffers.

Results
~~~~~~~

These figures come from the tests above with the adaptive RTL of the
engine, the list limit, the buffers and the host merged. Every record of
every adaptive test matched the model, and every adaptive test passes but
``top_slot48_et_adaptive``, ``top_slot48_et_adaptive_standard`` and the two
``top_level16_retry`` tests, which are in the known issues. The standard
figures come from the ``_standard`` target tests.

.. list-table::
   :header-rows: 1

   * - Figure
     - Adaptive fast
     - Fast alone
     - Adaptive standard
     - Standard
     - Test
   * - level-16 record, clean (target 1,500)
     - 751
     - 911
     - 1,270
     - 1,270
     - ``top_level16_adaptive``, ``top_level16_adaptive_standard``
   * - level-16 record, second pass (target 1,500)
     - 1,327
     -
     -
     -
     - ``top_adaptive_retry``
   * - level-16 records, second pass at magnitude 3 and noise of standard
       deviation 7, four frames (target 1,500)
     - 1,327 to 1,527
     -
     - 1,859 to 2,311
     -
     - ``top_level16_retry_adaptive``,
       ``top_level16_retry_adaptive_standard``
   * - 48-candidate slot, early termination off (target 24,000)
     - 8,568
     - 10,499
     -
     - 14,020
     - ``top_slot48_adaptive``
   * - 48-candidate slot, noise in 46, early termination on, mean of ten
       seeds (target 12,000)
     - 15,592
     - 9,471
     - 20,217
     - 11,421
     - ``top_slot48_et_adaptive``, ``top_slot48_et_adaptive_standard``

The noise slot misses its target in both adaptive modes because every noise
decode runs both passes. The default modes meet it. A level-16 decode that
needs the second pass misses its target too, in standard mode on every
frame and in fast mode on three of four, because the record's cycles field
counts the list-2 pass and then the whole list-8 decode.

Because ``top_slot48_et_adaptive`` is a known issue, its failure never
fails ``make test``, however far the mean moves.
``top_slot48_et_adaptive_listed`` runs the same case and seed with
``+bound=slot48-early-termination-mean:15638`` and is not listed, so it
fails when the adaptive fast mean rises above 15,638 cycles, the figure at
which the miss was first listed.

PBCH history pass
-----------------

``rate_history``, ``rate_history_seed2`` and ``rate_history_random`` run
rate recovery with its history pass through a sequence of 89 steps written
by ``dv/unit/history/gen_cases.py``. The generator keeps one history of the
combining model (``dv/model/pbch_combine.py``) across the sequence, takes
each job's own buffer from the model's rate recovery, and writes the
expected buffer, report and valid bits of every job. The pytest
``test_history_cases.py`` checks that the committed file is what the
generator writes and that its code table agrees with the model.

Jobs are streamed back to back, except around an abort, a soft reset or an
entry load, which wait until every earlier job has been checked. An entry
load writes LLRs pinned at ±127 into the macro model behind the design and
into the model's history at the same point. The real PBCH code unit runs
inside, and the testbench skips the case file's code table, which the
pytest checks against the model. The steps hold the review's case of entries pinned at ±127 in
three entry orders with own LLRs pinned at ±62, invalid and mistagged
entries, a keep into an entry already held, an abort of the other slot
context that the pass rides through, aborts and soft resets at
several points of a pass, and 40 random back-to-back candidates between
plain DCI and PBCH jobs.

Deliberate test bugs m1011 to m1015 each fail ``rate_history`` in the
simulator: m1011 saturates the running sum after every entry, m1012 drops
the tag compare of the combined set, m1013 keeps a writing keep's entry
valid through its pass, m1014 lets a keep into an entry already held
write, and m1015 lets soft reset leave a pass running.

PBCH SFN check
--------------

The SFN check of the CRC unit is tested in the unit and in the decoder core.
``crc_node_unit`` and its two other seeds add PBCH decodes whose paths follow
two code words that differ in a''(6), a''(24) or both (SC tree engine page,
CRC unit). ``core_sfn`` runs ``core/sfn.txt``, written by ``sfn_set`` of the
core case generator with the model's ``sfn_check``: PBCH with the check in
all four modes, with early termination on and off, clean code words with
each expected bit right or wrong, noisy decodes, noise alone, and two PBCH
decodes without the check and two DCIs. Case flags bit 3 is the check and
bits 4 and 5 are the expected a''(6) and a''(24). Besides comparing every
record with the model, the core bench checks where a standard decode with
the check stops. The model names the leaf, and the bench checks that the
last bit the frame checked before its stop was a''(24) for leaf 441, a''(6)
for leaf 469, and a CRC bit otherwise. ``test_core_sfn.py`` checks that
these are the leaves of the two bits in the PBCH code. A stop at leaf 441
needs all eight paths to agree on a''(24) before the first CRC leaf, which
about one noisy decode in 10,000 does, so the generator searches for one.
The other core case files are unchanged, byte for byte.

Deliberate test bug m1031 swaps the two expected bits in the CRC unit's
compare and fails ``crc_node_unit`` on the alive bits after a completion.
m1032 removes the frame's check points at the two leaves and fails
``core_sfn`` on the stop bit of three cases, while every record still
matches the model, because the decode then stops at the next CRC bit.

Top level with PBCH soft combining
----------------------------------

The slot model reads a ``pbch`` descriptor's keep, combine mask, tags,
difference words and SFN-check bits. A ``pbch`` with keep set or a nonzero
mask is a history candidate. It never shares a decode, and neither does a
``pbch`` with the SFN check set. At dispatch the model rate-recovers the
burst, runs the pass of ``dv/model/pbch_combine.py`` on its history and
decodes the sum with the SFN check, in the slot's modes. A history
candidate is dispatched only when every older history candidate, of either
slot, has been dispatched or answered, so passes run in admission order.
Its ``ok`` and ``nodci`` records carry the keep entry, the kept bit and the
mask the pass combined, and ``late`` and ``error`` records carry 0.

The model is untimed, so where a deadline races a pass it keeps a set of
history states. Each history candidate of a racing slot splits every state
in three: the slot expired before the pass (no entry changes), in the pass
(an entry being written is left invalid) or after it. Later candidates of
that slot make no pass in the first two. States that agree in valid bits,
tags and kept LLRs are merged. A record then accepts the outcome of every
state, ``HIST_VALID`` is read with ``readany`` against the valid bits of
every state, and the ``slot_done`` counts are checked against the records
where the states disagree on a status. Soft and hard reset leave one empty
state. Where several records and a register read must agree on one state,
the testbench checks that with ``histstate`` and ``keptholds``
(``dv/tb/README.rst``).

Bursts come from py3gpp's ``nrBCH`` for cell 321 (and 587 for a cell
change) with the MIB fixed and the SFN varied. The generator checks each
burst's payload against the model's ``scrambled_payload``, and takes each
hypothesis's difference word and SFN bits from the firmware helper. A
search posts four descriptors for one burst, one for each SFN the burst
can have in its period, and the generator checks in the model that exactly
one gives ``ok`` with the burst's payload. ``HIST_VALID`` is read after
every slot that changes the history and in the first access after each
reset.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_pbch_search``
     - the four bursts of one 80 ms period, the first kept, each later one
       searched over four hypotheses that combine every earlier burst, all
       keeping the burst's own entry; noiseless at equal strength and at an
       Es/N0 of -4 dB, in the default modes; then a plain ``pbch``, a keep
       and a keep-free combine of three entries of one burst for the pass
       figure (review row P1)
   * - ``top_pbch_stale``
     - a keep answered ``late`` before its pass (deadline 0), and keeps
       whose deadline is swept in 10-cycle steps across their pass, each
       followed by combines naming the entry under the keep's tag and under
       the tag it held before; at least one keep must be cut in its pass (P2)
   * - ``top_pbch_cell_change``
     - an old-cell keep into entry 2 whose units come late, while the new
       cell's plain ``pbch`` decodes and its combine and keep of entry 2
       under a new tag wait; then a new-cell search on entry 2 (P3)
   * - ``top_pbch_keep_expiry``
     - four hypotheses of one burst keep entry 3, the first in a slot
       without a deadline and three in a slot whose deadline is swept in
       40-cycle steps from the pass start of the first; a later burst names
       entry 3 and must find it whenever a keep reported ``kept`` (P5)
   * - ``top_pbch_bad_keep``
     - keeps whose entry is in their own mask get ``error`` and
       ``ERR_CAUSE.BAD_DESC`` and change no entry, a combine of entry 0
       without keep is no error, and an SFN-checked ``pbch`` and a history
       candidate admitted around plain ones of the same units share with
       none of them
   * - ``top_pbch_start_order``
     - history candidates of two open slots where the older slot's units
       come late; the younger slot's plain ``pbch`` decodes first, and its
       combines must see the older slot's keeps
   * - ``top_pbch_modes``
     - a noisy kept burst and four hypotheses combining it in all four slot
       modes with early termination on; the right hypothesis's combined
       buffer fails at a list of two and passes at eight
   * - ``top_pbch_saturate``
     - every burst of a period at the full demodulator scale with 30 % of
       the LLRs of the wrong sign (both copies of a repeated position), so
       sums reach ±127; the last search decodes the right hypothesis where
       saturating after each entry, in index order or in reverse, would not
       (review row P4)
   * - ``top_pbch_resets``
     - a soft reset and then a hard reset as soon as ``HIST_VALID`` shows a
       keep's pass started, ``HIST_VALID`` read 0 in the first access after
       each, and combines of the cleared entries skipped (P3)
   * - ``top_pbch_soak``
     - the soak's second seed with half of its sites a ``pbch`` with random
       keep, combine, tag and SFN-check fields drawn from three tags, so
       that some combines find their entry (25 such ``pbch``, eight of
       them in slots whose deadline races)

Two figures are printed. ``top_pbch_search`` prints the history pass as
the difference of cycles fields between the keep (and the three-entry
combine) and the plain ``pbch`` of one burst, and each search from the
last LLR write to its ``slot_done`` (``resolve``). The requirements set no
target for either.

The sweeps depend on the block's timing, which the cases calibrate in a
first slot without a deadline. ``top_pbch_stale`` takes the time from the
ring write to the drop of the keep's valid bit (``calibreg`` on
``HIST_VALID``), and ``top_pbch_keep_expiry`` the same for its first
hypothesis, whose keep writes. No port shows when the pass of a keep that
writes nothing runs, so ``top_pbch_keep_expiry`` cannot confirm that one
expiry fell inside such a pass. It checks the rule on every step of the
sweep instead.

The cover points of the feature in ``dv/cover/cover_top.sv`` read the
``pbch`` descriptors from the job ring's read data and the records'
second beats, and match them by slot and tag.

.. list-table::
   :header-rows: 1

   * - Point
     - Event
   * - ``pbch_combine_skips_an_entry``
     - an ``ok`` or ``nodci`` record whose combined mask lacks an entry of
       its descriptor's mask
   * - ``pbch_keep_into_valid_same_tag``
     - a kept record whose entry an earlier record reported kept under the
       same tag
   * - ``hist_valid_cleared_by_soft_reset``
     - ``HIST_VALID`` read nonzero, a soft reset, then read as 0

Results
~~~~~~~

With the history RTL of the sequencer, the host, rate recovery, the code
word unit and the CRC unit merged, all eleven ``top_pbch_*`` tests pass, and
every record of them matched the model by ring index. ``top_pbch_stale``
saw its swept keeps expire 3 times before the pass, 2 times in it and 11
times after it. In ``top_pbch_keep_expiry`` all 15 steps of the sweep had a
kept keep and a ``late`` keep of the same burst, and the later combine
found entry 3 every time. The figures below come from one run of
``top_pbch_search`` in the default modes (fast nodes, early termination off).

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles
   * - history pass, keep alone, over a plain ``pbch`` of the same burst
       (difference of cycles fields)
     - 0
   * - history pass, three entries combined, over a plain ``pbch``
     - 38
   * - four-hypothesis search, last LLR write to ``slot_done``, combining
       one, two and three entries
     - 1,087, 1,113 and 1,145

The keep alone adds nothing to the record's cycles field, and a combine of
three entries adds 38 cycles, which is below the plan's estimate of about 70
cycles for a pass.

We also applied deliberate test bugs of the history RTL from
``dv/mutants/mutants.tsv`` to a copy and ran the top-level tests against
them. m1011, m1012, m1013, m1014, m1015, m1021, m1022, m1024, m1025, m1026
and m1031 each failed at least one ``top_pbch_*`` test. m1023 (the check of
stale pass reports) passed ``top_pbch_stale``, the only top-level test it
was run against. The cover points above were linted with the design in
Verilator but not run, because ``make coverage`` was not run.
