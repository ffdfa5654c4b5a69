Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading the plan
against the requirements. Each row gives the failing case, its severity, the
fix or the reason for none, and the test or run that covers it. A test named
here is a line of ``dv/tests.list``, run by ``make test``. A row whose test
does not exist yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two consecutive slots hold region 1, and the second slot decodes
       units still valid with the first slot's LLRs.
     - high
     - ``slot_open`` names its regions and waits while the other open slot
       holds one. Units carry a slot tag, and a claim invalidates units of
       other tags.
     - ``top_region_reuse``, ``gather_unit``
   * - R2
     - Expiry while a decode is in gather or rate recovery, and its outcome
       lands in a late candidate or a reused entry.
     - high
     - Dispatch tags with generation numbers, flush of the slot context,
       stale outcomes discarded.
     - ``top_deadline``, ``seq_expiry``, ``seq_full_expiry``, the slot protocol model (``make model``)
   * - R3
     - An abort frees a mother-code buffer that another decode already
       owns.
     - high
     - Each buffer records its owner's tag, and an abort frees only a buffer
       of its slot context that it still owns.
     - ``rate_unit`` (abort of the other context), the core tests' abort after the top-stage G, the dispatch pipeline model (``make model``), release assertions in ``rsl_sc_engine``
   * - R4
     - ``al=1 sizes=100`` with E = 0 gives E = 108 < K = 124, and the
       constructor hangs or skips CRC bits.
     - high
     - The rate check uses the effective E. The constructor's scan is
       bounded and reports an error.
     - ``top_bad_descriptors``, ``seq_random``, ``construct_unit`` (too few positions)
   * - R5
     - A stalled uplink sink fills the UCI queue and stops admission before
       ``slot_close``.
     - medium
     - UCI jobs wait in table entries, and a decode is eligible when the
       reader cannot admit its next descriptor.
     - ``top_uplink_stall``, ``seq_uci_stall``
   * - R6
     - RNTIs 0xFFFF and 0xFFFE share a decode, and a per-RNTI winner reports
       a false ``ok``.
     - high
     - One winner per decode.
     - ``top_dedup_rnti``, ``core_corner``, ``crc_unit``
   * - R7
     - All eight paths share one stage-8 buffer and all write it at once.
     - high
     - The lowest-indexed sharer writes in place, the others take free
       buffers.
     - assertions of ``rsl_path_mem`` in ``path_mem_unit`` and the core tests, PBCH sharing case of ``core_corner``; no formal proof yet
   * - R8
     - A mother-code buffer released at the issue of the top-stage G is
       refilled while the frame still reads it.
     - medium
     - Release after the last cycle of the last top-stage read.
     - the core tests with two frames, the top-stage read assertion in ``rsl_sc_engine``, the dispatch pipeline model
   * - R9
     - A padded DCI passed with A = 8 decodes with the wrong K.
     - medium
     - A is the size as transmitted, stated in the interface
       specification.
     - ``core_noiseless`` (A of 1 to 12)
   * - R10
     - py3gpp has no list decoder, no puncturing or shortening, no
       parity-check bits and no coded-bit interleaver.
     - high
     - The model implements them and is checked against py3gpp wherever
       py3gpp covers a case.
     - ``test_encode.py`` and ``test_uci_py3gpp.py`` of the model's suite in ``make test``
   * - R11
     - A one-cycle PE operation does not fit 2.604 ns.
     - high
     - Two-stage PE groups, the second frame in the free issue slots.
     - ``engine_unit``, ``core_noiseless``, ``top_level16`` (cycles)
   * - R12
     - 48 candidates need more than the planned 112 CCEs per slot.
     - medium
     - The buffer holds 336 units (see case 5 below).
     - ``top_slot48``, ``top_slot48_et``
   * - R13
     - The result staging store is read and written in one cycle.
     - low
     - None needed: it sits behind the 1R1W wrapper, which returns the old
       word on a read of the address being written.
     - ``ram_unit``, ``ram_unit_seed2``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Late packets of a finished slot land in a free region and are read
       as data of the next slot of the same parity.
     - high
     - TUSER and every buffer unit carry an 8-bit slot tag instead of a
       parity. A claim invalidates units of another tag, and in a free
       region only a newer tag replaces an older one.
     - ``top_region_reuse`` (late packets of a finished slot), ``gather_unit``
   * - S2
     - An outcome arrives a few cycles after expiry with a tag that is
       still current, and the candidate is completed twice.
     - high
     - A running mark per dispatched decode, cleared at expiry. An outcome
       is taken only when its tag matches and the mark is set.
     - ``top_deadline``, ``seq_expiry``, the slot protocol model
   * - S3
     - Soft reset drops ``TVALID`` in the middle of an uplink packet.
     - medium
     - A started uplink packet runs to ``TLAST`` before the encoder is
       cleared, and ``SOFT_RESET`` reads 1 until then.
     - ``host_unit``, ``uci_resets``, ``top_uci_soft_reset``
   * - S4
     - Frozen-run penalties saturate the metrics at 1,023 before the first
       information bit, and the difference between paths is lost.
     - high
     - Every frozen and rate-0 update subtracts the smallest active metric
       before saturating (Decoding rules, Leaf decisions and path metrics).
     - ``core_corner`` (rate-0 penalty above 1,023), ``dv/model/tests``
   * - S5
     - Two slots of 168 CCEs plus PBCH need 336 units, more than 256.
     - medium
     - The buffer, unit index and region registers are sized for 336
       units.
     - ``top_two_slots_full``

Review of the UCI encoder
-------------------------

The encoder's plan (the UCI encoder page and the parts of the interface it
touches) was reviewed by a reviewer who had not designed it and read no RTL
or test. No fault was found in the encoding rules, the bit orders or the
timing arithmetic. The rows below are the faults found, each worked through a
concrete case. Rows E1 to E3 describe what the plan allowed, and the RTL was
checked for each one.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A soft reset cuts the payload read of an A = 1,012 job. The next job
       has A = 128, so its one beat rewrites bits 0 to 127 of the c register,
       and its CRC bits are ORed over bits 128 to 138 still holding the cut
       payload.
     - high
     - The c register is cleared when a job is taken (so it was in the
       RTL). The plan now says so.
     - ``uci_resets`` (rounds with A = 1,012 queued and K above the fetched
       beats after the reset)
   * - E2
     - A job of N = 1,024 is followed by one of N = 32, and the words of u
       above 32, the parity registers or the packer word keep the first
       job's bits.
     - medium
     - u and the parity registers are cleared when placement starts, and
       the packer starts each job empty (so it was in the RTL).
     - ``uci_unit`` (sweep with N changing between jobs)
   * - E3
     - After a small job the stream's reader goes back to a half that still
       counts as written because its packet has not ended, and sends its
       first word again.
     - medium
     - A half has a written flag, cleared when the reader has read it, apart
       from its ownership, which ends at ``TLAST`` (so it was in the RTL).
     - ``uci_unit`` (E = 8,192, 21, 8,192, 21 in a row)
   * - E4
     - With the uplink stalled, more ``uci`` jobs are admitted than the
       table holds, because a UCI entry is freed when the encoder takes the
       job.
     - medium
     - The interface states when a UCI entry is freed and that the encoder
       holds at most eight jobs.
     - ``top_uplink_stall``, ``seq_uci_stall``
   * - E5
     - The pages disagree on where the ``uci_done`` cycles field ends, and
       none gives it for a job refused at admission.
     - medium
     - The record table defines it once, to the writer's hand-off from the
       encoder, and gives 0 for a refused job.
     - ``top_uci_mix`` (checked by rule)
   * - E6
     - The order of ``uci_done`` against result and ``slot_done`` records is
       not stated.
     - low
     - They fall freely among each other, also before a ``slot_done``.
     - ``top_uci_mix``
   * - E7
     - With four completions waiting, the back end takes no new code, which
       the plan did not say.
     - low
     - Stated in the UCI encoder page.
     - ``uci_unit_seed2`` (completion ready 40 percent)
   * - E8
     - A payload request, code or completion waiting for its ready is
       withdrawn by a soft reset, against the handshake rule.
     - low
     - The rule holds outside ``i_clear``, and both ends clear together.
     - ``uci_resets``
   * - E9, E10
     - The latency breakdowns do not add up to the stated formulas.
     - low
     - The back end names its ninth cycle, and the front end's table says
       its stages overlap.
     - ``uci_unit`` (latency against the formulas)
   * - E11
     - The timing examples use E = 18, which admission refuses.
     - low
     - The examples use E = 21.
     - none needed
   * - E12
     - Alternating jobs of E = 8,192 and 21 leave the stream idle about a
       third of the time.
     - low
     - Stated in the UCI encoder page. No requirement sets the uplink's
       throughput for such a mix.
     - none
   * - E13
     - The sequencer page counts a payload read error as a bad descriptor.
     - low
     - Only admission errors set ``BAD_DESC``.
     - ``top_uci_mix``
   * - E14
     - The README and row S3 still say the encoder is not built.
     - low
     - Updated.
     - none needed
   * - E15
     - A job of A = 12 to 19 with E of K to K + 2 is admitted, but no code
       has K + 3 usable positions for it.
     - medium
     - Admission refuses E below K + 3 where there are parity-check bits.
     - ``top_uci_mix`` (refused jobs)

Review of the RTL
-----------------

The RTL was reviewed once against the interface specification and the
decoding rules by a reviewer who had not written it. The faults below were
shown with a concrete case, most of them in a scratch simulation.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A frame starts in the cycle of an abort of its slot context, escapes
       the abort and frees another decode's mother-code buffer.
     - high
     - A buffer whose job belongs to the aborting slot context cannot start a frame in the abort cycle.
     - core tests (abort swept over every offset around the frame start), assertions ``a_no_start_on_abort`` and ``a_no_outcome_after_abort``
   * - V2
     - A duplicate packet right behind a stored one on the same stream is
       stored over valid data.
     - high
     - The unit completing in the same cycle counts as valid in the
       first-beat check.
     - ``gather_unit``
   * - V3
     - The core's outcome changes while valid is high and ready is low.
     - medium
     - The engine holds the presented frame until the handshake.
     - core tests (stalled outcome and random backpressure), assertion ``a_outcome_stable``
   * - V4
     - A full result ring stops merges, so finished candidates go late.
     - medium
     - The writer takes every command while records wait, and entries and
       regions are freed at the record hand-off.
     - ``top_result_full``, ``seq_result_full``, ``writer_unit``
   * - V5
     - A packet that fails its checks locks the unit and drops a good
       packet on the other stream.
     - medium
     - A unit is locked only by a packet that passed the first-beat checks.
     - ``gather_unit``, ``gather_stream_unit``
   * - V6
     - A ``slot_open`` with no ``slot_close`` before it leaves that slot
       open, and the next ``slot_open`` waits for ever.
     - medium
     - The ``slot_open`` closes the current slot first.
     - ``seq_no_close``
   * - V7
     - Region and ring registers change under work in flight, and a region
       past unit 335 wraps onto other units.
     - medium
     - Writes are ignored unless the block is disabled and idle, and a
       region past the buffer is refused.
     - ``host_unit``
   * - V8
     - ``slot_done`` counts wrap after 255 records.
     - medium
     - They saturate.
     - ``writer_unit``
   * - V9
     - Continuous demodulator traffic starves a gather read.
     - medium
     - A read that waited two cycles goes first.
     - ``gather_unit``
   * - V10
     - A job burst already waiting is issued after a halt or a soft reset
       has begun.
     - medium
     - The waiting burst is dropped.
     - ``host_unit``

Release review
--------------

Before release 1.0 the RTL was read once more, unit by unit, against the
interface specification, looking only for hangs and data corruption that the
tests could miss. We read ``rsl_top``, the host (``rsl_host``,
``rsl_host_regs``, ``rsl_host_job_reader``, ``rsl_host_res_writer``), the
sequencer (``rsl_slot_seq``, ``rsl_seq_table``, ``rsl_seq_dedup``,
``rsl_seq_uci_queue``), the result writer, LLR gather (``rsl_llr_gather``,
``rsl_gather_stream``, ``rsl_gather_read``), ``rsl_fifo``, ``rsl_dec_core``,
``rsl_rate_recover``, ``rsl_crc_et``, the abort and release paths of
``rsl_code_construct`` and ``rsl_sc_engine`` and the soft-reset paths of the
UCI encoder (``rsl_uci_enc``, ``rsl_uci_back``, ``rsl_uci_stream``, the
payload fetch of ``rsl_uci_front``). We did not read ``rsl_sc_frame``,
``rsl_sc_pe_group``, ``rsl_sc_leaf``, ``rsl_path_mem``, ``rsl_metric_sort``,
the rest of ``rsl_code_construct`` and ``rsl_code_frozen``, or
``rsl_uci_walk``, ``rsl_uci_place``, ``rsl_uci_crc`` and
``rsl_uci_transform``.

During the review only P1 was shown, in a scratch case of ``tb_top`` on the
simulator, next to a control case that differs only in the region writes and
passes. The other rows were read from the RTL, and the State column names
the tests that show them now (the ``top_review_*`` cases and the unit tests
named there). Synthesis of ``rsl_top``
(``make synth TOP=rsl_top``) warns of a read past the end of an array only in
``rsl_crc_et`` and of an unknown value only in ``rsl_code_frozen``, both in
P6. We found no unknown value that reaches a data output (the record, AXI,
uplink and APB data registers without reset are always qualified by their
valid), and no field of the interface that is cut short.

.. list-table::
   :header-rows: 1
   :widths: 5 40 30 10 8

   * - ID
     - Finding
     - Case
     - Severity
     - State
   * - P1
     - Gather invalidates units by the region they were written through
       (``rsl_llr_gather.sv`` lines 290 to 295, recorded at line 309), and a
       ``REGION`` write is accepted while units are valid
       (``rsl_host_regs.sv`` line 253). After a region is moved, a claim or
       release misses the units it now covers, so a good packet of the new
       slot is dropped as a duplicate and its candidate goes late. If the
       stale unit carries the new slot's tag, the decode reads another
       region's LLRs, which the interface's own rules allow too. Units should
       be invalidated when a ``REGION`` register changes, or the interface
       should ask for a soft reset after such a write.
     - ``REGION0`` = base 0, count 8 and ``REGION1`` = base 8, count 8 with
       ``ENABLE`` 0. A 9-beat packet for region 0, unit 0, tag 4 on stream 0
       is stored in buffer unit 0. Then ``REGION0`` = base 100,
       ``REGION1`` = base 0, rings set, ``ENABLE`` 1, and descriptors
       ``slot_open`` (slot 5, regions 0x02, deadline 20,000), ``dci``
       (region 1, unit 0, AL 1, A0 = 20, one RNTI) and ``slot_close``, then
       a 9-beat packet for region 1, unit 0, tag 5 on stream 1. Expected a
       ``nodci`` record soon after the packet. Seen ``late`` at cycle 20,123
       with cycles 0, and the packet counted as dropped.
     - corruption
     - Fixed in the RTL. Gather compares the region registers with their
       values of the previous cycle. When one changes, the units written
       through that region are invalidated and its packets in flight are
       dropped. The rule is stated in the interface (Demodulator streams).
       ``gather_unit`` moves regions under stored units and under packets
       on both streams, and fails on the previous RTL. The review's case
       now gets its ``nodci`` record.
   * - P2
     - The abort of an expired slot context waits while a job of that
       context sits in the job register (``rsl_slot_seq.sv`` line 265), and
       that job waits until gather is idle. Meanwhile the slot's records and
       its ``slot_done`` can be written and its regions released (line 591),
       so gather goes on reading units that are no longer valid
       (``a_read_valid_unit`` fails) and the core spends whole decodes on the
       expired slot before the abort. No record is wrong, because outcomes of
       an expired slot are discarded. The job register could be emptied at
       expiry instead.
     - Three decodes of slot A in flight: one in the engine, one in gather
       waiting for a free mother-code buffer, one in the job register. Slot A
       expires after its ``slot_close``. Expected the abort within a few
       cycles of expiry and before the release. Suspected: the release comes
       first and the abort only once gather takes the third job.
     - low
     - Fixed in the RTL. The table drops a job from its job register when
       the job's slot expires, so the abort is sent in the next cycle, and
       ``slot_done`` waits for the abort, so the regions are released only
       after gather has dropped the slot's jobs. ``CNT_DECODES`` now counts
       a decode when gather takes it, so a dropped job is not counted.
       ``seq_expiry_stall`` and ``seq_expiry_stall_seed2`` stall gather for
       long stretches and fail on the previous RTL.
   * - P3
     - An outcome that waits at the core's port while the previous outcome's
       merges go out (``o_outcome_ready`` of ``rsl_seq_table`` low while
       ``rsl_seq_merge`` holds the previous outcome, ``merge_held``) is
       discarded if its slot expires before it is taken, because expiry
       moves every running decode of the slot from ``DEC_RUNNING`` to
       ``DEC_DONE`` in the table's decode state (``state_nxt``). The interface says an
       outcome that reaches the sequencer in the cycle of expiry or earlier
       counts. Either the interface should say "is accepted", or a waiting
       outcome should count.
     - Candidates X and Y are the same ``dci`` (one RNTI) and share decode
       D1, candidate Z has decode D2, and both decodes pass. D2's outcome is
       presented while D1's two merges are sent. Sweep the deadline so that
       expiry falls in that window. Expected ``ok`` for Z. Suspected ``late``.
     - wrong status
     - Interface changed. An outcome counts only if the sequencer accepts
       it by the expiry cycle, and the interface now says that the next
       outcome waits while the previous one is merged. We kept the RTL,
       because counting a waiting outcome would mean keeping that decode
       running past expiry and holding its candidates' records for it. In
       ``top_review_expiry_outcome_fast`` the outcome of Z counts five
       cycles after that of X and Y, and the deadline crosses both cycle by
       cycle.
   * - P4
     - A job-ring burst that the reader has handed to the host's AR register
       (``rsl_host.sv`` lines 392 to 412) is still issued after a read error
       halts the ring. Row V10 dropped only the burst still held in the
       reader. The interface says no further read is issued until a soft
       reset. The data of that burst is dropped, so no descriptor is
       affected.
     - ``JOB_PROD`` = 8 so that two bursts of four are fetched. ``ARREADY``
       is high for the first burst and low for the second, the first returns
       ``SLVERR`` on its first beat, and ``ARREADY`` rises ten cycles later.
       Expected no AR after the error. Suspected the second burst's AR (ID 0)
       after the halt.
     - low
     - Interface changed. The AXI section now says that a read requested up
       to the cycle of the error response is still issued and its data
       discarded. The RTL is right, since ``ARVALID`` must not fall before
       ``ARREADY``.
   * - P5
     - Descriptors answered at once (``error`` at admission, ``late`` for an
       expired slot, ``uci`` refused) take no table entry, and a ``uci`` job
       gives its entry back when the encoder takes it (``rsl_slot_seq.sv``
       lines 258 and 611 to 615). The interface says every ``dci``, ``pbch``
       and ``uci`` takes an entry until its record is written. Row E4 meant
       the interface to say when a UCI entry is freed, but the admission
       section still says otherwise. ``STATUS`` bits 14:8 and the point
       where the reader stops differ from the interface.
     - With ``i_uplink_tready`` low, post 72 valid ``uci`` descriptors.
       Expected ``JOB_CONS`` to stop at 64. Suspected more than 64 admitted,
       as the encoder takes jobs. Five ``dci`` with AL 3 in a row: expected
       ``STATUS`` bits 14:8 to read 5 until their records are written,
       suspected 0.
     - low
     - Interface changed. The admission section now says which descriptors
       take an entry, that a ``uci`` entry is freed when the encoder starts
       the job, what ``STATUS`` bits 14:8 read and when the reader stops.
       The RTL is unchanged.
   * - P6
     - Synthesis warns that ``crc_pos`` (5 bits) can index past bit 23 of
       ``acc_r`` and ``pattern_r`` (``rsl_crc_et.sv`` lines 125 and 128). It
       does so only for payload bits, whose update (line 145) does not use
       those reads, so no unknown value reaches state or outputs. It also
       warns of ``best_weight_r`` and ``best_position_r`` without reset in
       ``rsl_code_frozen.sv`` lines 357 and 366. They are read only after
       ``best_valid_r`` is cleared in the permute step, and they are constant
       in the decoder's instance. Masking ``crc_pos`` would remove the first
       warning.
     - none needed
     - cosmetic
     - Left, cosmetic. No unknown value reaches state or outputs, and
       ``rsl_crc_et`` and ``rsl_code_frozen`` were being laid out, so their
       RTL is not changed.
   * - P7
     - The regions of a slot are released when the host takes its
       ``slot_done`` record, before the write response
       (``rsl_result_writer.sv`` line 491), and also when that write fails.
       The interface says the regions are free once the record is written.
       Early packets of the next slot are stored a little sooner than the
       interface allows, which is harmless.
     - ``AWREADY`` and ``BVALID`` held back after the ``slot_done`` record is
       taken, and a packet for one of its regions with a newer tag sent in
       that window. Expected a drop, suspected a store.
     - cosmetic
     - Interface changed. The Demodulator streams section now says that the
       regions are freed when the ``slot_done`` record is taken for writing
       to the result ring, before the write response, and also when that
       write fails.

Code review of the release candidate
------------------------------------

The landed RTL and tests were then read as a reviewer at a chip company
would read them before tape-out. The rows give each finding, the change made
and the test or run that covers it. C5 closes P6 and C7 follows up P2.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Finding
     - Severity
     - Fix
     - Covered by
   * - C1
     - ``rsl_seq_table`` held 797 lines of logic, past the house guide of
       about 600.
     - low
     - Split into ``rsl_seq_ready`` (range query and ready bits),
       ``rsl_seq_merge`` (held outcome and merge flags) and
       ``rsl_seq_complete`` (complete pick and offer), leaving 594 lines.
       Registers keep their names and count (24,166). A first cut put the
       outcome acceptance inside each of the 128 merge terms and missed by
       80.8 ps in synthesis, so the acceptance is applied after the OR as
       before.
     - ``seq_*``, ``top_dedup_rnti``, ``top_slot48``, ``top_review_*``,
       ``top_deadline``, ``top_soak``, the sequencer proof, mutants m012 and
       m018, ``make synth TOP=rsl_slot_seq``
   * - C2
     - ``rsl_slot_seq`` held 692 lines of logic.
     - low
     - The checks of the head descriptor move to ``rsl_seq_check``, and the
       action type to ``rsl_seq_pkg``, leaving 580 lines. Synthesis gives
       the same cells, registers and worst path as before.
     - as C1, with ``top_bad_descriptors``, ``top_region_reuse``,
       ``top_soft_reset`` and ``top_pbch_mix``
   * - C3
     - ``rsl_sc_frame`` held 756 lines of logic.
     - low
     - Split after the release. The path-metric datapath (metrics, active
       flags, the rate-0 penalty pipeline and its settle functions, and the
       frozen update) moves to ``rsl_sc_frame_metric``, leaving 635 lines in
       the frame and 179 in the new module. Registers keep their names,
       under ``u_metric``, and their count (2,871), and the new RTL is
       proved equal to the netlist synthesized from the old. The engine
       layouts below were taken before the split.
     - ``engine_unit``, ``engine_unit_random``, ``engine_chain``,
       ``engine_saturate``, ``engine_share``, ``engine_reduced``,
       ``core_noiseless``, ``core_corner``, ``core_chain``, ``core_clear``,
       ``make synth TOP=rsl_sc_frame`` and the equivalence check against the
       old netlist
   * - C4
     - ``rsl_host_regs`` built each register's word twice, for the read mux
       and for its own write merge.
     - low
     - One word per register feeds both, and the write merge still uses
       only the register's own word, so the APB address stays off the write
       path.
     - ``host_unit`` and its seeds, ``top_soft_reset``, ``top_hard_reset``
       and their random starts, ``top_soak``, ``make synth TOP=rsl_host``
   * - C5
     - P6: ``rsl_crc_et`` read ``acc_r`` and ``pattern_r`` past bit 23, and
       ``rsl_code_frozen`` read ``best_weight_r`` and ``best_position_r``
       without reset. The decoder's constructor has no parity-check bits,
       never loads them and still reads them.
     - low
     - The CRC words are padded to every value of the bit position. The
       two registers and ``best_valid_r`` get a synchronous reset.
     - ``make synth TOP=rsl_top`` reports no read past the end of an array
       and no read of an unreset register, ``crc_unit``, ``construct_unit``,
       ``code_frozen_unit``, ``uci_unit``
   * - C6
     - Runs of blank lines inside ``rsl_sc_engine``, ``rsl_seq_table``,
       ``rsl_slot_seq`` and ``rsl_host_regs``.
     - cosmetic
     - Removed.
     - none needed
   * - C7
     - The dispatch model of ``make model`` drained the sequencer's job
       register before an abort, while the RTL drops a job of an expired
       slot from it (P2).
     - low
     - The model now holds the job register, drops an expired slot's job
       from it unless gather takes it in that cycle, aborts one cycle later
       and sends ``slot_done`` after the abort. With both rules switched off
       it finds the P2 case (a released slot's job held by gather) in 8,821
       states, and with either rule on it finds none.
     - ``make model`` (``dispatch_pipeline``, 132,003 states)
   * - C8
     - The gate-level test ran DCI decodes only, and its reset check did not
       look at ``PSLVERR``, ``WLAST`` or the uplink ``TLAST``. Once it did,
       ``TLAST`` read unknown from reset until the first packet, because its
       register had no reset.
     - low
     - ``top_dci_levels_uci`` adds seven UCI jobs with the uplink stalled
       and then ready 60 percent of cycles, and is the gate-level test. The
       reset check covers every control output and the data of every valid
       transfer. ``TLAST`` is reset.
     - ``top_dci_levels_uci`` and its random start, ``make gls``
   * - C9
     - PBCH reached the top level only inside the soak's random slots.
     - low
     - New directed test: clean, noisy and failing PBCH among DCI
       candidates of one slot, a PBCH starting behind two level-16 decodes
       in flight, one ending late at the deadline and one waiting through a
       soft reset.
     - ``top_pbch_mix``
   * - C10
     - The engine tests could not show that a chained sort met the other
       frame's sort request, or that an abort hit a chained sort inside the
       sorter.
     - low
     - Cover points ``chain_meets_frame_sort`` and
       ``flush_hits_chain_in_sorter`` in ``dv/cover/cover_engine.sv``.
     - ``make coverage`` (hit by the ``engine_*`` tests)
   * - C11
     - The sorter was proved with one request source only.
     - medium
     - The three-source sorter, wired as in the engine with the chain fed
       from its own outputs, is proved equal to a one-source sorter given
       the selected request, by k-induction at list 4 and at full size.
     - ``make formal`` (``sort`` tasks ``select_prove``, ``select_full``,
       ``select_cover``), ``sort_chain_unit``
   * - C12
     - ``rsl_slot_seq`` wrote a record status register that nothing read.
     - cosmetic
     - Removed.
     - the tests of C2
   * - C13
     - Layout timed every port against the ideal clock. After the clock
       tree a unit's registers and macros see the clock 50 to 500 ps later,
       so hold repair padded every input, the frame controller missed hold
       and the whole engine's repair ran out of buffers. A single source
       latency on the port clock, taken over both corners, still left the
       rate recovery and the result writer short of hold at their buffer
       limits, because the slow corner's tree is about 1.7 times the fast
       one's.
     - high (sign-off)
     - Ports are timed against a virtual clock before the tree. After it,
       every port delay refers to the unit's own earliest or latest clock
       pin of each corner (input minimum and output maximum to the earliest,
       input maximum and output minimum to the latest), and the hook after
       the clock tree runs the setup and hold repair.
     - ``make pnr``
   * - C14
     - The SC engine had never been laid out whole, and at full size it
       missed setup in synthesis through a frame's completion, the
       arbitration and the leaf select (-33.7 ps, then -88.9 ps).
     - high (sign-off)
     - The engine and its units take list-size and code-size parameters,
       and the engine is laid out at a list of four and N up to 128. The
       frame looks up the next operation's flags from registers, and the
       leaf rows are picked from the frames' registered requests.
     - ``engine_reduced``, ``make pnr``, ``make equiv``, ``make synth
       TOP=rsl_sc_engine``
   * - C15
     - After C1, synthesis of ``rsl_top`` missed by 37.1 ps from the
       complete pick through the 64-entry read of the start times and a
       32-bit subtract.
     - medium
     - Start times are stored one cycle early, so the read takes no
       subtract. The record's cycles field is unchanged.
     - ``make synth TOP=rsl_top``, ``seq_*``, ``top_level16``,
       ``top_deadline``, ``top_dci_levels``, ``top_pbch_mix``
   * - C16
     - The ready-bit check that C1 added tripped on the one-edge hard reset
       of ``top_soak_seed13``, which the disable sees released already.
     - low
     - The check, and the complete-entry check, start only in a cycle
       sampled out of reset, as the host's lock check does.
     - ``top_soak_seed13``
   * - C17
     - The descriptor check's action and record flag (C2) had no reset,
       although they are control state.
     - low
     - Both are reset.
     - the tests of C2

Code review of release 1.0
--------------------------

Release 1.0 was read once more as a whole, with the testbenches, models and
documents in scope.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Finding
     - Severity
     - Fix
     - Covered by
   * - G1
     - About 160 checks compared a design value with ``!=`` inside an
       ``if``. An unknown bit makes such a comparison unknown, the ``if`` is
       not taken and the check passes, for example a register read or
       ``waitreg`` of ``tb_top``, its ``slot_done`` count check, or a value
       cast to ``int`` before the compare, which turns unknown bits into 0.
     - medium
     - Every check of a design value compares with ``!==`` or tests
       ``$isunknown`` first (135 comparisons, 2 equality tests and 25
       unknown tests in ``tb_top``, its bus models, ``tb_core`` and the unit
       benches). The bus models and benches also fail on an unknown valid or
       ready, and captured outputs stay four-state. Comparisons of the
       testbench's own values are unchanged. The benches added for the
       fast nodes follow the same rule (``tb_crc_node``, ``tb_node``,
       ``tb_node_seq``, ``tb_sort_chain`` and the engine bench's waits).
     - mutant m202 (the writer's slot counts without reset,
       ``top_review_expiry_job``, and ``top_review_expiry_job_fast`` in a
       run of the mutant against it), which the previous benches let pass,
       and m201 (``CNT_SHARED`` without reset, ``top_dedup_rnti``) and m203
       (an uplink byte read from an unwritten queue word, ``top_uci_mix``),
       which an RTL assertion and the uplink sink caught before
   * - G2
     - ``tb_gls_reset`` formatted four messages with ``$sformatf`` in every
       cycle, also with the valid low.
     - low
     - A message is formatted only for a payload check that fails.
     - ``make gls`` not run again. The bench was bound to the RTL of
       ``rsl_top`` in one ``top_level16`` run, which passed with every
       payload known.
   * - G3
     - The slot model left the RNTI and A of ``late`` and ``error`` records
       unchecked, and the tag and status of ``slot_done`` were checked only
       in the soak and ``top_pbch_mix``.
     - medium
     - The model gives every field that the interface defines, RNTI slot 0
       and A0 of the descriptor for ``late`` and ``error``, and the tag of
       the closing descriptor and status 0 for ``slot_done``. Only an
       ``error`` for a descriptor of unknown kind leaves RNTI and A open,
       since the interface names none. The top-level cases are generated
       again.
     - ``test_slot_model.py``, the top-level tests, mutant m204 (RNTI 0 in
       every admission record, ``top_bad_descriptors``), which the previous
       cases let pass
   * - G4
     - The dispatch model expired a slot at most once a run, so an abort
       never waited behind the other context's abort.
     - low
     - Each slot context can expire once a run, both in one run and both in
       one cycle. A slot expires at most once, and each context carries one
       slot a run, so this covers every expiry of the protocol
       (Verification, Model checking).
     - ``make model`` (``dispatch_pipeline``, 281,680 states)
   * - G5
     - Row P3 cited line numbers of ``rsl_seq_table`` from before its
       split.
     - cosmetic
     - P3 names the modules and signals.
     - none needed
   * - G6
     - ``first_index`` stood in three copies, in ``rsl_seq_table``,
       ``rsl_seq_merge`` and ``rsl_seq_complete``.
     - cosmetic
     - One function in ``rsl_seq_pkg`` over a vector of the full table,
       which a smaller table passes zero-extended. Synthesis gives the same
       127,969 cells, 24,167 registers and +203.1 ps as before.
     - ``seq_*``, ``make synth TOP=rsl_slot_seq``
   * - G7
     - Of the three assertions of ``rsl_seq_check``, only the RNTI-count one
       had been shown to fire on a planted fault.
     - low
     - Mutants m301 (a decode with no counting slot) and m302 (two sizes
       of one length) make the other two fire.
     - ``make mutants``: both killed by ``seq_random`` through the
       assertion's own message
   * - G8
     - The two sorter proof harnesses, ``sort_formal.sv`` and
       ``sort_select_formal.sv``, each carried a copy of the reference sort.
     - cosmetic
     - Both use one reference module, ``formal/sort/sort_reference.sv``.
     - ``make formal`` (the sort tasks)

Code review of release 1.3
--------------------------

Release 1.3 was read again with its generated files, its sequencer changes
and its error-rate figures in scope.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Finding
     - Severity
     - Fix
     - Covered by
   * - H1
     - ``dv/tests/cases/engine/adaptive.txt`` is not what its generator
       writes, with LLRs off by one from line 10.
     - low
     - The file had been written by an earlier generator whose search drew
       Es/N0 from -1.0 dB instead of -1.5 dB. It was regenerated, and
       ``engine_adaptive`` passes with it. Every generated case file was
       regenerated and compared, and ``engine/refill.txt``, which had no
       generator, got one that writes it unchanged.
     - ``make lint`` (``scripts/check_cases.py``, every generator but the
       slowest sets, which ``--all`` adds)
   * - H2
     - The sequencer's table checks a history report's tag with a copy of
       the expression that checks an outcome's tag, so the two can drift.
     - low
     - One function of the tag serves both, and the report adds only its
       history flag.
     - ``seq_history`` (m1041, the generation compare dropped from the
       report's check alone)
   * - H3
     - The four-burst PBCH combined decode measured +0.14 dB from its float
       peer with a 95 percent range up to +0.23 dB, past the 0.2 dB target.
     - medium
     - None needed. At 100,000 frames a point the gap is +0.13 dB with a
       range of +0.08 to +0.17 dB. The loss comes from the test
       demodulator's fixed LLR scale at -14 dB a burst, and it is listed.
     - ``make fer-combine COMBINE_BURSTS=4 COMBINE_FRAMES=100000``

Code review of release 1.4
--------------------------

Release 1.4 was read again with its cycle targets in all four modes and the
timing of the paths between units in scope.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Finding
     - Severity
     - Fix
     - Covered by
   * - K1
     - Region 0 is held by slot tag 0x2C while its ``slot_done`` waits for
       a full result ring. A packet of tag 0x2C for a unit that is not
       valid starts, and ``RES_CONS`` moves so that the record is taken
       and the region released while the packet is in flight. The gather
       dropped and counted the packet at 9 of 29 offsets, though it passes
       the checks both before and after the release.
     - medium
     - A release no longer stops a packet in flight. Only a claim by
       another tag does, because a packet in flight in a held region
       carries the holder's tag.
     - ``top_release_in_flight`` (offsets -12 to +16 for tags 0x2C and
       0x2D), ``gather_unit``
   * - K2
     - A level-16 candidate that needs the second pass, and the noise slot
       with early termination, in both adaptive modes. The README gave the
       first pass's figures and listed only adaptive fast mode's slot miss.
     - medium
     - None in the RTL: the second pass starts after the list-2 pass and
       both count. Both misses in both modes are measured and listed.
     - ``top_level16_retry_adaptive``,
       ``top_level16_retry_adaptive_standard``,
       ``top_slot48_et_adaptive_standard`` (all listed in
       ``dv/known_issues.list``)
   * - K3
     - The engine's outcome is a multiplexer of its frames' state, and the
       sequencer's tag check and lookups took it with no register, while
       each unit's port budget allowed 70 percent of the period on its own
       side. The host's ring check and the result writer's store read
       formed another such path. The reset reached every unit with the
       same budgets and was false-pathed in the whole block's synthesis.
       Other crossings had logic on both sides, and handshakes whose
       ready followed the other side's valid chained three units.
     - high
     - Every signal between units has one arrival time in the SDC, from
       which the source's output delay and the sink's input delay are
       taken, so the two add up to the period plus the wire. No unit has a
       path from an input to an output any more (the host's paths between
       pins and units aside): every unit takes the soft reset's clear into
       a register, the writer's readies come from a turn register, the
       sequencer's descriptor ready, counts and hand-off are registered,
       the gather and rate recovery void a header or beat in an abort on
       both sides instead of gating the port, and the engine's releases
       are registered. The sequencer also takes the outcome into a
       register. The whole block's synthesis times the reset and the clear
       with their buffer trees.
     - ``make lint`` (the port budget checks of every unit and of the
       table), ``make pnr`` and ``make equiv`` of every unit, ``make synth
       TOP=rsl_top``, and the unit and top-level tests for the behaviour

Review of the fast-node plan
----------------------------

The fast-node plan of the architecture was reviewed once, before its RTL,
by a reviewer who had the requirements and the whole plan, across ordinary
decodes, limits, mode changes and the budgets. Four faults were found and
fixed in the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Finding
     - Severity
     - Fix
     - Covered by
   * - F1
     - The first node of every level-16 decode is a repetition node of 128
       LLRs, whose sums s0 and s1 reach 16,256. Charged whole, both
       candidates would saturate the sorter's 11-bit values and tie, and
       the b = 1 path would get the wrong metric. SPC split penalties reach
       254 with LLRs at ±127, past an 8-bit carried value.
     - high
     - min(s0, s1) and the SPC parity penalty go through the frame's rate-0
       update. The sort charges min(\|s1 - s0|, 1023) to one choice. The
       sorter's cost input and carried cost are 10 bits, and values stay at
       or below 2,046.
     - ``engine_fast`` and ``engine_fast_corner`` (the level-16 code clean,
       on noise and with LLRs at ±127, SPC nodes with pinned LLRs),
       ``core_fast``, ``top_level16``, all bit-exact against the model;
       ``sort_unit`` (costs up to 1,023), mutant m401
   * - F2
     - Both frames produce a node row in one cycle from two different
       groups. An unwritten row exists nowhere else, so the loser's row would
       be lost and its frame would hang or decode garbage.
     - high
     - The node unit has one registered input row per frame. The older
       frame's row is served first and the other one cycle later.
     - ``engine_fast_two_frames``, ``node_unit`` (both frames loading in one
       cycle), cover point ``node_rows_both_frames``, mutant m403
   * - F3
     - Firmware that clears ``CTRL.FAST_NODES`` while a slot is pending
       gets decodes of one slot in two modes, and a candidate sharing a
       decode inherits its mode, so no one can say which mode produced a
       record.
     - high
     - Each slot context latches the bit at its ``slot_open`` admission,
       the job carries the slot's mode, and every result and ``slot_done``
       record of the slot carries it in bit 82 and bit 48.
     - ``top_fast_toggle``, ``seq_*``, ``writer_unit``, ``host_unit``,
       mutants m303 to m305
   * - F4
     - Composing the survivor maps at a node's end and picking each path's
       β by parent would put two or three selects in front of the pointers,
       the fetch crossbar and the partial sums, which hold the engine's worst
       paths.
     - high
     - Each split's map goes to the path memory as it arrives, as a leaf
       sort's does. β and the entry lane are registers of the node sequencer,
       updated a cycle later, and the composed map is built only for the
       CRC queue.
     - ``make synth TOP=rsl_sc_engine`` and ``make synth TOP=rsl_dec_core``
       (README, Measured results), ``node_seq_unit``

Review of the adaptive-list plan
--------------------------------

The adaptive-list plan of the architecture was reviewed before its RTL by a
reviewer who had the requirements and the whole plan. That report stopped
after two faults, so a second reviewer with the same material and the first
two findings looked at limits, errors, mode changes and the budgets, and
found three more, all minor. The second reviewer also worked expiry and
abort in each pass and in the restart cycle, the restart with splits and
CRC-queue work in flight, reference counts across the restart and the
sorter at a list limit of two, and found no fault there.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Finding
     - Severity
     - Fix
     - Covered by
   * - A1
     - Candidate 6 owns decode D, whose list-2 pass loses the DCI path. The
       CRC unit of release 1.1 stops the decode (early termination on) or
       ends it with no alive winner (off) and hands a ``nodci`` outcome to
       the result writer, which writes the record and frees the entry. The
       second pass then passes and sends ``ok`` with the same tag, which
       gives candidate 6 a second record, or is lost once the entry is
       reused. The forced early stop of a first pass had no owner either,
       since early termination lives in the CRC unit.
     - high
     - The frame and the CRC unit take the pass flag at the start, stop a
       first pass as soon as no active path is alive whatever
       ``CTRL.EARLY_TERM`` says, and turn a failed first pass into a restart
       instead of an outcome. Every outcome carries its list size.
     - ``engine_adaptive``, ``engine_adaptive_two_frames``,
       ``crc_node_restart``, ``top_adaptive_retry`` (early termination off
       and on, one record per candidate by ring index, noise failing both
       passes), ``top_adaptive_crc_fail``, the dispatch pipeline model
       (``make model``, one outcome per decode and none from a failed first
       pass)
   * - A2
     - A clean 48-candidate slot in adaptive fast mode. Both frames are in
       first passes and hold both mother-code buffers, so the next decode
       cannot be gathered. When one passes and frees its buffer, gather,
       rate recovery and the constructor (up to about 200 cycles at level
       16) run while that frame idles, after every decode, and the mode is
       no faster than list eight.
     - high
     - A third mother-code buffer and constructor entry
       (``MOTHER_BUFFERS`` = 3). The start, release and abort rules are
       those of release 1.1 for any number of buffers.
     - ``top_slot48_adaptive`` faster than ``top_slot48`` (fast mode),
       ``top_adaptive_expiry_buffers`` (both frames in first passes while
       the third buffer waits full, then expiry), ``core_adaptive``,
       ``core_adaptive_abort_fill`` (the model's counterexample: with both
       frames in first passes, an abort in the cycle the third buffer
       fills, and one cycle before and after), the dispatch pipeline model
       with three buffers (``make model``)
   * - A3
     - The plan counted 47 first-pass sorts for the level-16 code instead of
       39 (the leaf sorts twice), took its list-8 fast figure from the
       fast-node plan (650) instead of the measured 784, and declared the
       noise slot's 12,000 missed.
     - low
     - The budget is recomputed from the measured figure, and no target is
       declared missed before the test target has measured it.
     - ``top_level16_adaptive``, ``top_slot48_adaptive`` and
       ``top_slot48_et_adaptive``, with their figures in the README
   * - A4
     - The table is full, the reader is blocked, and both frames are in the
       first halves of their decodes. In release 1.1 the next decode waits,
       and a newly admitted identical candidate under 0xFFFE joins it, so
       one winner is named. With a third buffer the decode goes ahead at
       once and the new candidate gets its own decode. The records differ
       from release 1.1, against the plan's claim that records are bit for
       bit unchanged with the mode off.
     - low
     - The claim is narrowed to each decode's metrics and outcome. The third
       buffer is used in every mode, and the documents say that it moves
       dispatch where sharing already depends on timing.
     - the reference model's sharing rule behind a full table
       (``test_slot_model.py``), the dispatch pipeline model with three
       buffers and both modes (``make model``), the table-full cases
       ``top_two_slots_full``, ``seq_full_random`` and ``seq_full_reverse``
       with their records regenerated
   * - A5
     - Two slots are open and a third ``slot_open`` waits in the ring when
       firmware writes the mode bit meant for the slot after it. Whether the
       waiting slot is admitted before or after the write depends on stalls
       that firmware cannot see, so the mode of a whole slot depends on
       timing, and the model cannot predict it from the ring. This is
       inherited from ``FAST_NODES``, now with two bits.
     - low
     - ``slot_open`` gets a mode-valid bit and both mode bits. With
       mode-valid clear the slot latches the ``CTRL`` bits at its admission
       as before.
     - ``top_adaptive_modes`` (descriptor modes against ``CTRL`` in both
       orders with two slots open, every record's mode fields checked),
       ``seq_modes``

Review of the PBCH soft-combining plan
--------------------------------------

The PBCH soft-combining plan of the architecture was reviewed before its
RTL by a reviewer who had the requirements and the whole plan. The reviewer
rebuilt the PBCH chain from py3gpp (cell 321, Lmax 8) and confirmed the
linearity argument: the CRC starts from zero, so the code word of x XOR y
is the XOR of their code words, the difference does not depend on the MIB
bits, and repetition at E = 864 happens before the combine. The history
macro and the budget of the pass were found right. The rows keep the
review's own numbering, so P1 to P5 here are not the rows of the release
review.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Finding
     - Severity
     - Fix
     - Covered by
   * - P1
     - Entry 0 holds the burst of SFN 8k+2 and the current burst is at
       8k+4. Hypotheses 1, 2 and 3 each combine entry 0 with their own
       difference word. Under a wrong hypothesis the flipped entry is the
       code word of another valid payload, so the sum holds two valid code
       words. Noiseless with bursts of equal strength all three pass the
       CRC, and the wrong two give the payload of another SFN.
     - high
     - Each hypothesis gives the two SFN bits it assumes, a''(6) and
       a''(24), which are sent unscrambled. A path whose decided bit differs
       loses its alive bit, as for an RNTI mismatch, and early termination
       stops the wrong hypotheses.
     - ``top_pbch_search`` (four hypotheses over each burst of a period,
       noiseless at equal strength and with noise, exactly one ``ok`` with
       the right payload), ``top_pbch_modes``, ``core_sfn``,
       ``test_p1_only_the_right_hypothesis_passes`` and
       ``test_p1_with_noise`` in ``test_pbch_combine.py``, the
       wrong-hypothesis pass rate of ``make fer-combine``
   * - P2
     - Entry 0 holds burst X of the previous period. H1 (keep 0, SFN 8k+2)
       expires before its pass, so the entry keeps X. H2 (SFN 8k+4) combines
       entry 0 with a word computed against H1's burst. X flipped by that
       code word is the valid code word of SFN 8(k-1)+4, which passes the
       CRC and the SFN check with an SFN 80 ms off, and the record's mask
       looks like a good combine.
     - high
     - Each entry keeps the 8-bit burst tag of its keep, each difference
       word names the tag it was computed against, and an entry that is
       invalid or holds another tag is skipped and left out of the record's
       mask.
     - ``top_pbch_stale`` (a keep ``late`` before its pass, keeps cut short
       in their pass by a swept deadline, combines naming the entry under
       both tags), ``test_p2_stale_entry_is_skipped``
   * - P3
     - At a cell change firmware clears valid bit 2 by register while an
       old-cell keep into entry 2 is in its pass or waits for dispatch. The
       pass ends and sets the bit again, and the next new-cell combine adds
       old-cell LLRs under a new-cell word. A register write cannot be
       ordered against admitted candidates.
     - high
     - No register clears entries. Tags keep stale entries out, and
       firmware moves on to new tags at a cell change. ``HIST_VALID`` shows
       the valid bits, and soft and hard reset clear them.
     - ``top_pbch_cell_change`` (an old-cell keep in flight, new-cell
       combines and a keep of entry 2 under new tags, then a new-cell
       search), ``top_pbch_resets`` (soft and hard reset during a pass)
   * - P4
     - One mother position over four bursts: own +62, entries +62, +62 and
       -62. Saturating at 127 after each entry gives 124, 127, 127, 65,
       although the exact sum 124 fits, and another entry order gives 124.
       Three or four bursts lose gain against the floating-point sum.
     - low
     - Each row adds the own LLRs and every combined entry at full width and
       saturates once.
     - ``rate_history`` (entries pinned at ±127 in three entry orders),
       ``test_sum_saturates_once_in_any_entry_order`` in
       ``test_pbch_combine.py``, ``top_pbch_saturate`` (every burst at full
       scale, and a decode that saturating per entry would change)
   * - P5
     - Four hypotheses of one burst all keep entry 3. H0 ends its pass with
       kept 1, then an expiry cuts H1's pass and leaves entry 3 invalid.
       Firmware that trusts H0's kept bit names entry 3 later, and it is
       skipped.
     - low
     - A keep into an entry that is valid with the same tag writes nothing,
       and the kept bit means that at the end of the candidate's pass its
       entry was valid with its tag.
     - ``top_pbch_keep_expiry`` (the kept bits and a later combine of entry 3
       on every step of a deadline sweep),
       ``test_p5_keeps_of_one_burst_survive_an_abort``

Review of the two-segment UCI plan
----------------------------------

The two-segment UCI plan of the architecture was reviewed before its RTL by
a reviewer who had the requirements, the whole plan, and the encoder and
interface pages as built. The reviewer worked the segmentation thresholds,
the filler and split point, E_r = floor(E/2) with a zero bit for odd E, the
CRC of leading zeros, the fetch sizes, the buffer halves and walk figures,
the claiming order, ``TREADY`` stalls at the boundary and resets between the
segments, and found them sound. The three faults below were found, and the
plan was fixed before design.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run that covers it
   * - U1
     - Jobs P (one segment), X (A = 1,706, E = 16,384), Y and Z. X's
       segment 0 is walked into a half and the stream queues its first
       words. Segment 1's read then returns an error and its code is taken
       as an error job with no half, so X's packet waits forever for
       segment 1, Y and Z wait behind it and admission stops when the table
       fills. An error in segment 0 instead gives one error ``uci_done`` at
       once and a second when segment 1's error code arrives, and a full
       completion queue at segment 1 leaves X holding a half until firmware
       drains the ring.
     - high
     - The job is the unit of errors and completions. The front end holds
       segment 0's code until segment 1's read has ended, then hands over
       both codes or one error code. The back end takes the completion
       entry with segment 0 and needs none for segment 1, so a job it has
       begun always finishes.
     - ``uci_errors`` and ``uci_errors_seed2`` (a read error on the first
       and the last beat of each segment's read, behind and ahead of other
       jobs, with completions held at each segment), ``uci_resets_two``
       (soft reset swept across both walks and the boundary beat),
       ``top_uci_read_errors`` (SLVERR and DECERR on the first and last
       beat of each read and on the shared beat, a full result ring),
       ``top_uci_segment_resets``
   * - U2
     - A = 1,013, E = 1,087. py3gpp's rate recovery exits with coded-bit
       interleaving, which every UCI code block uses, and with it off and
       E_r below N it exits as well. Its decoder builds the frozen set
       without rate matching. The planned independent check of the
       packet's bit order cannot run.
     - medium
     - The test undoes the coded-bit interleaver with an inverse written
       apart from the model's, checked by a round trip, and uses py3gpp's
       rate recovery and decoder only where E_r is at least N. Below E_r =
       N the check stops at the interleaver.
     - ``test_uci_segments.py`` in ``make test`` (27 jobs on both sides of
       E_r = N)
   * - U3
     - A = 1,013 at 0x1000. Segment 0 reads 4 beats from 0x1000 and
       segment 1 reads 5 beats from 0x1030, so one beat is read twice,
       while the interface page promised one burst per job from the
       descriptor's address. A monitor written from the page flags it.
     - low
     - The interface page's AXI row and its Uplink stream section give two
       reads for a two-segment job, the second from the address plus
       16 x floor(s/128), with one beat possibly read by both.
     - the payload read monitor of ``tb_top`` in every top-level test
       (``top_uci_segments``, ``top_uci_read_errors`` and the soaks among
       them), and ``tb_uci_pay_mem`` in the ``uci_*`` tests
