Slot sequencer and result writer
================================

The slot sequencer (``rsl_slot_seq``) turns admitted descriptors into
decodes and decode outcomes into staging commands. The result writer
(``rsl_result_writer``) keeps each candidate's best outcome and formats the
records. Between them runs one staging channel, so the order in which the
sequencer sends commands is the order of the records. Records wait in the
writer while the result ring is full, and the writer tells the sequencer
when each record has been taken by the host.

The sequencer has three parts. Admission looks at the head descriptor,
checks it and pops it from the ring only once its admission is certain, so
a descriptor that cannot be admitted stays in the ring and ``JOB_CONS``
does not move.
The checks of the descriptor are in ``rsl_seq_check``.
The candidate table (``rsl_seq_table``) holds every admitted candidate with
its decodes, dispatches and merges outcomes. Its parts are in modules of
their own: deduplication in ``rsl_seq_dedup``, the oldest-entry pick in
``rsl_seq_oldest``, the dispatch pick with the job register and the
in-flight counts in ``rsl_seq_dispatch``, the readiness queries in
``rsl_seq_ready``, the merges of an outcome in ``rsl_seq_merge``, the
complete commands in ``rsl_seq_complete`` and the PBCH history state in
``rsl_seq_hist``. The slot context logic keeps the two open slots with
their regions, deadlines, aborts and decoding mode. Types and channel formats are in
``rsl_seq_pkg``.

Admission
---------

A descriptor goes through four steps: capture, check, decide and, for a
candidate with decodes, a five-cycle deduplication before the commit. The
take is decided in the decide or commit step, and everything the
descriptor does (the region claim, the close, the table commit, the
staging command, the UCI push) happens in that cycle. ``o_desc_ready``
comes from a register, and the host pops the descriptor on it.

A candidate with decodes is popped when its deduplication starts, because
from then on nothing but a soft reset stops its commit. The commit may
still wait for the staging channel, for as long as the writer's queues are
full behind a full result ring, so ``JOB_CONS`` can pass a candidate
hundreds of cycles before its command is staged. The host shows the next
descriptor from the second deduplication cycle, and the commit cycle
captures it, so back-to-back candidates are admitted every eight cycles.
For example, a ``dci`` captured in cycle 0 is checked in cycle 1, starts
deduplication in cycle 2 (its ``o_desc_ready`` is high in cycle 3), is
committed in cycle 8, and the next ``dci`` is checked in cycle 9.

Every other descriptor is popped in the cycle after its take. In that
cycle the host still shows it, so admission stays idle and captures the
next one in the cycle after. A ``slot_open`` or ``slot_close`` therefore
takes four cycles. For example, a ``slot_close`` shown in cycle 0 is
checked in cycle 1, taken in cycle 2 and popped in cycle 3, and the next
descriptor is captured in cycle 4.

In the decide step the descriptor waits while it cannot be admitted:

- a ``dci``, ``pbch`` or ``uci`` waits for a free table entry, also when it
  will be answered at once with ``error`` or ``late`` (so the table-full
  rule is the same for every candidate). An entry whose record waits in the
  writer is not free.
- a descriptor answered with ``error`` also waits while ``i_direct_room`` is
  low (see Result writer)
- a ``slot_open`` waits while two slots are open, while its region mask
  overlaps the other open slot, and while the slot context it would take is
  still being aborted (see Deadlines and aborts)

While it waits, the reader counts as blocked, which makes the pending
decodes of every open slot eligible.

Checks follow the interface page (Admission and errors) with these readings.
An ``error`` is decided before ``late``, so a malformed candidate of an
expired slot is answered with ``error``. A ``dci`` whose A1 equals A0 has one
decode. Error and late records carry RNTI 0 and A0 of the descriptor, as a
``nodci`` record would, and metric, cycles and payload 0. A ``pbch`` is a
single decode with one RNTI slot holding 0 (``rnti_valid`` = 0001), so its
``ok`` arrives in bit 0 of the outcome's ``ok_mask``. A descriptor of an
unknown kind and a candidate with no current slot give an ``error`` record
with slot 0 that no ``slot_done`` counts. A ``slot_close`` with no current
slot is taken and ignored.

A ``slot_open`` that arrives while the current slot has no ``slot_close``
closes that slot in its first decide cycle, with the ring index and tag of
the ``slot_open``, and pulses ``o_bad_desc`` once. The ``slot_open`` is
taken in the same cycle if a context and its regions are free, and
otherwise waits as an ordinary open with no current slot. We close the old
slot without waiting for the admission because the open may be waiting for
that very slot's regions, which are released only after its
``slot_done``. For example, with ``slot_open`` A (ring index 10), two
``dci``, then ``slot_open`` B (ring index 13, tag 0x5C) on an overlapping
mask, A is closed when B reaches the decide step. A's ``slot_done`` carries
ring index 13 and tag 0x5C, and B is admitted once that record has been
handed to the host.

Deduplication
-------------

Each table entry holds one candidate and up to two decodes, one per size.
A size either owns a decode or points at the decode of another entry that
answers it. When a candidate is admitted, each of its sizes is compared in
parallel with every pending (not yet dispatched) decode of the same slot
context on region, first unit, AL, effective E, A, kind and the partner.
Of the matches we take the oldest. The next cycle reads that decode's RNTI
set, the one after compares RNTIs, and the last forms the union. If the
union of the decode's RNTI set and the candidate's RNTIs has at most four
members, the size attaches and the decode's set grows. Otherwise the size
gets a decode of its own. Note that only the oldest match is tried, so a
candidate whose RNTIs would fit a younger duplicate decode still gets its
own. The reference model must use the same rule.

Repeated RNTIs of one candidate take one RNTI slot of the decode. Each
candidate keeps, per size, the map from its own RNTI slots to the decode's
RNTI slots, so a merge reports the candidate's lowest RNTI slot that passed.

Dispatch is held during deduplication and commit, so a decode that was
matched is still pending when the candidate attaches to it.

Dispatch
--------

A pending decode can start when its units are ready and its slot's
``slot_close`` has been admitted or the reader is blocked (table full, a
third slot, a held region, a context still aborting, or a halted ring).
This slot eligibility is registered, so it takes effect one cycle after the
admission or the block. Of the decodes that can start we pick the oldest
entry by an age matrix (the entry's admission order, which is also oldest
slot first), and within the entry size 0 before size 1. The pick is
registered and loaded into the job register one cycle later, where the
decode gets its running mark. At most three decodes are in flight, counted
per slot context from the job register to the outcome. A pick that waits
for room in flight keeps its place, so an older decode that becomes ready
meanwhile goes next.

A decode's age is that of the entry that owns it, which is the oldest
candidate it answers, because a candidate attaches only to a decode that
already exists. One key can have two decodes in a slot: a candidate whose
RNTIs would take the oldest match past four gets its own, and so does a
candidate admitted after the match was dispatched. Each decode then goes in
the order of its own entry. For example, the candidates at ring indices 11,
13 and 19 share a key but have four RNTIs each that do not fit together,
so each owns a decode, and with every ready bit set the three decodes start
in the order 11, 13, 19.

Readiness is cached. Each cycle we pick the next entry and part (own units
or partner units) that still needs a query after the last one, read its
fields a cycle later, and send one range query to gather, whose
``range_ok`` sets the entry's ready bit. Readiness is monotone while a
candidate lives, so a set bit stays valid. Only parts still waiting are
queried, and each of them once per sweep, so the query that finds a part
valid comes at most 128 cycles (64 entries with two parts) after its last
unit became valid.

We pick by age among the set bits only, because checking every entry's
units in one cycle would take 128 range compares over the 336 valid bits.
The order among decodes that become ready while their slot is eligible is
therefore free. For example, with units that arrive youngest candidate
first, the youngest decode is seen first and starts first, and an older
decode whose units came a few cycles later can be passed by a younger one
that the sweep reached before it. Once the older decode is seen, no younger
one is picked ahead of it, so being passed costs it at most the sweep and
the wait until one of the decodes in flight finishes. In normal operation
the units arrive before ``slot_close``, every bit is set by then, and
decodes start in admission order.

The job's ``base_unit`` and ``link_base_unit`` are the region's base unit
plus the first unit. ``early_term`` is ``CTRL.EARLY_TERM`` in the cycle the
job is loaded. ``fast_nodes`` and ``adaptive_list`` are the modes of the
job's slot context.

Each slot context latches its two modes in the cycle its ``slot_open`` is
taken and keeps them until the context is free again. They come from the
descriptor's bits 73 and 74 when its mode-valid bit 72 is set, and from
``CTRL.FAST_NODES`` and ``CTRL.ADAPTIVE_LIST`` (``i_fast_nodes``,
``i_adaptive_list``) otherwise. The select is on the descriptor register,
which holds still through the decide step, so it adds nothing to the
admission path. Deduplication compares decodes of one slot context only, so
every decode of the slot, shared or not, is dispatched in the slot's modes,
and a register write reaches only slots taken after it. The modes cost two
registers per context and a select by the job's context, next to the one
that counts decodes in flight.

Outcomes and records
--------------------

The core's outcome first goes into a one-entry outcome register, which
takes a new outcome whenever it is empty or the table takes its content, so
the table's tag check and lookups start from a register and not from the
engine's frames. An outcome is accepted when its tag names a busy entry with the same slot
context and generation, the size is owned, and the decode's running mark is
set. Everything else is discarded in the cycle it arrives. The generation
changes every time an entry completes. In the cycle of acceptance every
candidate whose size points at the decode has that size cleared, and each
of them for which one of its own RNTIs passed gets a merge flag.
``outcome_ready`` stays low until all merges of the held outcome have been
sent, which is at most one merge per attached candidate and size.

A candidate completes when none of its sizes is pending or waiting for a
merge and every decode it owns has finished. The complete command names the
rule: best outcome, or ``late`` unless an ``ok`` was merged when the
candidate had a size still pending at expiry. A candidate whose decodes had
all finished before expiry is therefore not late, however long its record
then waits. The complete command leaves the entry's decodes and merges
behind, but the entry itself stays taken until the writer reports that the
record has been handed to the host. Only then can a new candidate (and a
new open command) use the entry and its staging word.

The cycles field counts from the dispatch of the first decode that answers
the candidate (its own or a shared one) to the cycle in which the writer
formats the record, and saturates at 2^24 - 1. It is 0 when no decode was
dispatched. Both times come from the 32-bit free-running ``o_time``, so the
difference is taken modulo 2^32. A record formatted more than 2^32 - 1
cycles (about 11.2 s at 384 MHz) after its first dispatch reports the
remainder, saturated only if that remainder reaches 2^24. This can only
happen when the host leaves the result ring full for that long. The
``uci_done`` cycles field has the same limit. The complete command carries the start time, which the table
reads into a register one cycle before it offers the command, and the
writer does the subtraction from registers. A record is formatted as soon
as the one before it has been taken and then waits in the record register,
so the count misses the time that this one record waits for the host.

Every complete, record and ``slot_done`` command of a slot carries its
context's modes in ``fast_nodes`` and ``adaptive_list``, so the records of
the slot carry them too, also those written after the register changed. A
record of admission with no current slot (slot 0) carries 0 for both.

A merge command carries the outcome's ``list_size`` beside its metric and
payload. The outcome of an adaptive decode gives 2 when its first pass
decided it and 8 otherwise, and the sequencer passes it on without looking
at it, so the table and its timing are unchanged.

The ``slot_done`` command of a slot is sent once its ``slot_close`` has been
admitted and every candidate of the slot has completed. Because every
complete of the slot went through the same channel before it, ``slot_done``
follows its records. The writer counts the statuses of the slot's records
itself, as it formats them. The slot stays open, holding its regions, until
the writer reports the ``slot_done`` record taken by the host. Then the
regions are released to gather and the slot context is free. The deadline
counter stops once ``slot_done`` has been sent, so a slot whose records
wait for the host does not expire and abort.

The writer's hand-off (``i_handoff_valid``, ``i_handoff``) goes into a
register first, and all of its effects are applied from there one cycle
later, in the same cycle: the release to gather, the slot context freed
and the table entry freed. The context still counts as open in the cycle
of the release, so a ``slot_open`` that waits for those regions claims
them one cycle after gather has seen the release at the earliest. Gather
never sees a claim and a release of one region in the same cycle
(``a_claim_after_release``).

Deadlines and aborts
--------------------

The deadline counter of a slot context is loaded with the deadline D in
the cycle the ``slot_open`` is taken, holds in the next cycle (the host's
handshake) and then counts down to 0. The slot expires in the cycle in
which the counter reads 0, which is D + 1 cycles after the handshake. In
that cycle every pending decode of the slot is dropped, every running mark
is cleared, and every candidate with a size still pending is marked late. An outcome accepted from the outcome register in the expiry cycle still counts, and
one a cycle later is discarded. A candidate committed in the expiry cycle or
later is answered with ``late`` at once.

A job of the slot that still waits in the job register at expiry is
dropped in the same cycle, so the abort of the slot context can be sent in
the next cycle. Waiting for gather to take the job instead would hold the
abort for as long as gather waits for a free mother-code buffer, and the
slot's regions could be released while gather still reads them. One abort
is in progress at a time (``abort_valid`` then ``abort_busy`` low again),
and the in-flight count of the context is cleared when it is sent. The
slot's ``slot_done`` is not sent before its abort, so gather has dropped
every job of the slot by the time its regions are released. A slot context
is reused by a new ``slot_open`` only after its abort has finished and while
no outcome of that context is in the outcome register or has waited at the
core's outcome port since the cycle before. The port is looked at through a
register, so that the engine's outcome does not reach the region claim. An
outcome first offered in the cycle of reuse cannot be of that context,
because a context is free only once every decode of its slot has been
accepted or aborted, and the engine withdraws the outcomes of an aborted
context. The assertion ``a_no_outcome_at_reuse`` checks this. Model checking
found this rule necessary, see below.

PBCH history candidates
-----------------------

A ``pbch`` with keep set or a nonzero combine mask is a history candidate.
Admission answers one whose keep entry is in its own combine mask with
``error``, like any other malformed candidate, so it pulses ``o_bad_desc``
and takes no entry. The check builds two flags for the table, history and
solo (history, or the SFN check set), and ``rsl_seq_hist`` keeps them per
entry.

A solo candidate never shares a decode. Deduplication leaves every pending
decode of a solo entry out of the compare, and a solo candidate compares
with nothing, so it always gets its own decode and no later candidate
attaches to it. A ``pbch`` with all history fields clear still shares as
before.

History candidates start in admission order over both slot contexts,
because each history pass must see the entries as every older pass left
them. A history candidate is not eligible while an older history candidate
of either context still has its decode pending, that is neither dispatched
(loaded into the job register) nor answered by an expiry. We find this
with the age matrix that the dispatch pick already uses: the hold of entry
i is the OR over j of pending history at j and ``older[j][i]``. All terms are
registered, so the hold sits beside the other eligibility terms and adds no
search. A newly committed entry is always the youngest, so no hold can
appear between the pick and the load. For example, slot A (context 0)
admits history candidate H1 at ring index 20, whose units come late, and
slot B (context 1) admits H2 at ring index 31, whose units are ready. H2
waits until H1 is loaded into the job register or until slot A expires,
which marks H1 late and releases H2 in the next cycle. DCI candidates and
plain ``pbch`` are not held and still pass a waiting history candidate.

The job carries the descriptor's history request (keep, keep entry and
tag, combine mask, the four difference tags and words) and the SFN check
with its two bits, 178 bits in all, and zero for every other candidate. We
keep them in a 64 x 178 request store behind ``rsl_ram_1r1w``, written at
commit from the held descriptor and read with the dispatch pick. Flops
would cost 11,392 registers and a 64-way select of 178 bits, and the
table needs none of these fields before dispatch. The store is three
64 x 64 register-file macros. It is read at the address the pick register
takes in the same cycle, so the word is ready in the cycle the job is
loaded, with no added latency.

Rate recovery reports each history pass (kept and the combined mask) with
the decode's tag before the decode's outcome. The table takes a report as
it takes an outcome: the tag must name a busy history entry with the same
context and generation whose decode is running. Both checks call the same
function of the tag (``tag_live``), and the report's adds only the history
flag. Anything else, for example a report of a decode that an expiry has
already dropped, is discarded. An accepted report is kept per entry in the table (five flops per entry)
beside the keep entry, and the complete command carries both to the writer
as ``hist``. We keep the report in the table rather than in the writer's
staging word because only the table knows the generation and the running
mark, and a write into the staging store would take its read port from
merges and emission. Kept is cleared for a candidate without keep.

UCI jobs
--------

A valid ``uci`` descriptor takes a table entry and waits in a queue of
``TABLE_ENTRIES`` jobs (``rsl_seq_uci_queue``, a 1R1W RAM with the head in
a register) until the encoder takes it, so a stalled uplink fills
the table and blocks the reader rather than stopping admission by itself.
The job carries the free-running time of its admission (``admit_time``).
The encoder hands back ``uci_done`` with that time, and the writer computes
the cycles field from it and the time it takes the completion, so the count
runs to the encoder's handshake. A malformed ``uci`` descriptor gets its
``uci_done`` with ``error`` through the staging channel at once.

The check works out the segment count as the encoder will. A job with A
of 1,013 or more, or with A of 360 or more and E of 1,088 or more, has two
segments and is refused unless floor(E/2) lies between K_r = ceil(A/2) + 11
and 8,192. Every other job is checked as before release 1.4. The job passes
only A and E on, and the encoder derives the segments from them itself.

Counters and soft reset
-----------------------

Every counter pulse comes from a register. ``o_count_decode`` pulses in
the cycle after gather takes a job, so a job dropped at expiry is not
counted. The other three pulse one cycle after their event:
``o_count_shared`` after the commit of a candidate that attached at least
one size to an existing decode, ``o_count_late`` after a ``late`` record
is staged (at once or at completion), and ``o_bad_desc`` after an
``error`` record or a ``uci_done`` error of admission is staged or a slot
is closed by a ``slot_open``.

The sequencer takes ``i_clear`` into the register ``clear_r`` and uses
only that register inside, also for its submodules and assertions, so it
acts on a soft reset one cycle after the host raises the clear and until
one cycle after the host drops it, like every other unit. While
``clear_r`` is high the sequencer returns to idle and holds
``o_desc_ready``, ``o_claim_valid``, ``o_release_valid``,
``o_abort_valid``, ``o_outcome_ready``, ``o_stage_valid``, ``o_uci_valid``
and the counter pulses low. A job or a range query can still be shown in
the first cycle of ``clear_r``, when gather clears as well. The host hides
its descriptor from the first cycle of its clear, so a descriptor whose
pop was decided in the cycle before is never popped and the clear drops
what was done with it.

No output port depends combinationally on an input port. The readies and
valids come from registers or logic of registers only, and ``i_stage_ready``
and ``i_direct_room`` feed registers only.

Ports
-----

.. list-table:: ``rsl_slot_seq``
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Meaning
   * - ``i_clk``, ``i_rst_n``, ``i_clear``
     - in
     - 1
     - clock, reset, soft-reset clear
   * - ``i_desc_valid``, ``o_desc_ready``, ``i_desc``, ``i_desc_index``
     - in/out/in/in
     - 1, 1, 256, 16
     - head descriptor of the job ring and its ring index (``o_desc_ready``
       is registered, one cycle after the take, or for a candidate with
       decodes after the start of its deduplication)
   * - ``i_job_halted``, ``i_early_term``, ``i_fast_nodes``,
       ``i_adaptive_list``
     - in
     - 1
     - ring halted, ``CTRL.EARLY_TERM``, ``CTRL.FAST_NODES``,
       ``CTRL.ADAPTIVE_LIST``
   * - ``i_region_base``, ``i_region_count``
     - in
     - 8 x 9
     - region registers
   * - ``o_claim_valid``, ``o_claim_regions``, ``o_claim_tag``
     - out
     - 1, 8, 8
     - a slot opens
   * - ``o_release_valid``, ``o_release_regions``
     - out
     - 1, 8
     - a slot is done, one cycle after its hand-off
   * - ``o_range_valid``, ``o_range_base``, ``o_range_count``,
       ``o_range_tag``, ``i_range_ok``
     - out/in
     - 1, 9, 5, 8, 1
     - readiness query, answered one cycle later
   * - ``o_job_valid``, ``i_job_ready``, ``o_job``
     - out/in/out
     - ``dec_job_t``
     - dispatch of one decode
   * - ``o_abort_valid``, ``o_abort_slot_ctx``, ``i_abort_busy``
     - out/out/in
     - 1
     - abort of a slot context (``i_abort_busy`` is the OR of gather and
       core)
   * - ``i_outcome_valid``, ``o_outcome_ready``, ``i_outcome``
     - in/out/in
     - ``dec_outcome_t``
     - decode outcomes
   * - ``i_hist_report_valid``, ``i_hist_report_tag``, ``i_hist_report``
     - in
     - 1, ``dec_tag_t``, ``hist_report_t``
     - report of a history pass from rate recovery, taken without
       backpressure
   * - ``o_stage_valid``, ``i_stage_ready``, ``o_stage``
     - out/in/out
     - ``stage_cmd_t``
     - staging channel to the writer
   * - ``i_handoff_valid``, ``i_handoff``
     - in
     - 1, ``handoff_t``
     - a record was taken by the host: free its entry or end its slot
       (registered, applied one cycle later)
   * - ``i_direct_room``
     - in
     - 1
     - the writer has room for an error record of admission
   * - ``o_uci_valid``, ``i_uci_ready``, ``o_uci``
     - out/in/out
     - ``uci_job_t``
     - UCI jobs in admission order
   * - ``o_count_decode``, ``o_count_shared``, ``o_count_late``,
       ``o_bad_desc``
     - out
     - 1
     - counter and error pulses, from registers
   * - ``o_entries_used``, ``o_open_slots``, ``o_busy``
     - out
     - 7, 2, 1
     - status fields (``o_entries_used`` is registered and counts entries
       whose records wait)
   * - ``o_time``
     - out
     - 32
     - free-running cycle count, for the writer

.. list-table:: ``rsl_result_writer``
   :header-rows: 1

   * - Port
     - Dir
     - Width or type
     - Meaning
   * - ``i_clk``, ``i_rst_n``, ``i_clear``
     - in
     - 1
     - clock, reset, soft-reset clear (registered before use)
   * - ``i_time``
     - in
     - 32
     - the sequencer's ``o_time``
   * - ``i_stage_valid``, ``o_stage_ready``, ``i_stage``
     - in/out/in
     - ``stage_cmd_t``
     - staging channel, ready from registers only
   * - ``i_uci_done_valid``, ``o_uci_done_ready``, ``i_uci_done``
     - in/out/in
     - ``uci_done_t``
     - UCI completions from the encoder, ready from registers only
   * - ``o_rec_valid``, ``i_rec_ready``, ``o_rec``
     - out/in/out
     - 1, 1, 256
     - records to the host, valid from registers only
   * - ``o_handoff_valid``, ``o_handoff``
     - out
     - 1, ``handoff_t``
     - registered, one cycle after the host took a result record of a
       complete (``frees_entry``, ``entry``) or a ``slot_done``
       (``ends_slot``, ``slot_ctx``)
   * - ``o_direct_room``
     - out
     - 1
     - registered, fewer than four records wait in the direct queue

Both modules take ``TABLE_ENTRIES`` (64). The staging channel format is
given in the Architecture page (Interfaces between units).

Result writer
-------------

The staging store has one word per table entry behind ``rsl_ram_1r1w``
(256 bits, so it maps to four columns of register-file macros): the open
fields (tag, slot, ring index, RNTI 0, A0), the best ``ok`` so far (RNTI, A,
metric, list size, size index, RNTI slot, payload), the start time and a
history flag. An open writes the word. A merge reads it and
writes it back one cycle later if the new outcome is better: an ``ok`` with
a smaller metric, then the smaller size index, then the smaller RNTI slot.
The writer takes no command in the write-back cycle, so a following command
for the same entry reads the new word (the wrapper returns the old word for
a read of the address written in the same cycle). A complete reads the word
too and writes it back with the start time. Merges and completes therefore
cost two cycles and every other command one.

The complete of a history candidate also writes its history fields into
payload bits 39:32 of the word (keep entry, kept, combined mask), which are
record bits 151:144. A ``pbch`` payload has 32 bits, so these bits are
otherwise unused and the word grows by the flag only. The record takes the
byte from the word in ``ok`` and ``nodci`` records of a flagged word and
leaves it 0 in ``late`` records. Error and late records of admission have
no word and carry 0.

The writer takes commands whether or not the host takes records. Every
command that makes a record puts a token into the record queue, in the
order the commands arrive. A complete's token holds the entry number, the
rule, the slot context and the modes, and the staging word stays in place until the
record leaves. The token is queued in the write-back cycle, so the word it
points at is already complete when it is read. The other records (``error`` and ``late``
at admission, ``slot_done``, ``uci_done``) have no staging word, so their
fields go into a direct queue of eight and their token only marks the turn.
The record queue holds ``TABLE_ENTRIES`` + 8 tokens, which is enough
because an entry is not reused while its record waits.

Records are formatted from the head token in two steps. When the record
register is free, the head token is popped and, for a
complete, the staging word is read (merges and completes have the read port
first, and take it at most every other cycle). The next cycle the record is formatted
into the record register, with the status from the rule and the cycles
field from the start time. The pop waits for an empty register rather than
one being taken, so the host's ready reaches only that register and not the
store's read port. A record therefore leaves at most every third cycle,
and the host takes one at most every second cycle.

When the host takes a record of a complete or a ``slot_done``, the writer
reports it to the sequencer one cycle later. For example, with a ring of
four entries (three records) and firmware that stops reading, the first
three records of a slot of eight candidates are written, the fourth is
formatted and waits in the record register, and the other four wait as
tokens. All eight candidates keep their table entries, the decodes and
merges go on, and ``slot_done`` waits behind the eighth token. Once
firmware moves ``RES_CONS``, the records leave in order, and the regions
are released after the ``slot_done`` record has gone.

The direct queue can fill only with error records or UCI completions. An
error record of admission is offered only while ``o_direct_room`` is high,
and a UCI completion is taken only while two places are left, so a
``slot_done`` finds room. A ``late`` record of a candidate committed after
expiry is not held back. While eight direct records wait, the staging
channel takes no command of any kind until one leaves. The check does not
look at the command's op, because the ready must not depend on the channel's
inputs.

UCI completions and staging commands share the intake, and at most one of
them is taken in a cycle. No output of the writer follows one of its inputs
in the same cycle, so both readies are decoded from registers: the
intake state, the direct queue count and a turn register that offers the
intake to one channel at a time. The turn stays with the staging channel
until a UCI completion waits while no command is waiting or a command has
just been taken. It moves back once the completion is taken, once no
completion waits, or when a command waits and the completion has no room.
The table below shows the usual case.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Inputs
     - Turn
     - Taken
   * - 0
     - a ``STAGE_RECORD`` and a completion wait
     - staging
     - the record
   * - 1
     - the completion waits
     - UCI
     - the completion
   * - 2
     - a merge waits
     - staging
     - nothing, the completion is queued
   * - 3
     - the merge waits
     - staging
     - the merge

Neither channel is therefore passed over twice while it waits, except a
completion without room. A completion that arrives while the turn is with
the staging channel is taken one cycle later than a free intake would allow,
which the ``uci_done`` cycles field shows. A UCI completion is put into the
direct queue one cycle after it is taken, with the cycles field computed
from registered times.

The writer takes ``i_clear`` into a register and uses only that register,
like every other unit. Its outputs therefore drop one cycle after the host
raises the clear and come back one cycle after the host drops it, and
``o_direct_room`` follows one cycle later still, when its register has been
reloaded.

The writer keeps the four status counts of each slot context and clears
them when it formats that context's ``slot_done``. Each count stops at 255,
so a slot of 300 ``late`` records reports 255. Payload bits at and above A
are cleared.

Model checking
--------------

The slot protocol and the dispatch pipeline were checked with Murphi
(``model/slot_protocol.m`` and ``model/dispatch_pipeline.m``, run by ``make
model``) before the RTL was written. The history protocol of PBCH soft
combining was checked the same way before its RTL, in a model of its own
(``model/pbch_history.m``, see PBCH history model below).

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Time
     - Result
   * - ``slot_protocol``
     - 2 slot contexts, 3 table entries, 1 region, 3 slots per run of up to
       2 candidates, 2 sizes, 2 decode keys, 1-bit generation, 3 decodes
       in flight, 1 outcome register
     - 6,121,309
     - 66 to 123 s on 8 threads, 195 s on 2
     - no error
   * - ``slot_protocol`` with ``RECORDS_WAIT_FOR_HOST``
     - as above, and records that wait for the host
     - 14,305,398
     - 578 s on 8 threads, shared with other runs (not in ``make model``)
     - no error
   * - ``slot_protocol_host``, the variant that ``make model`` runs
     - as above with records that wait for the host, but one candidate per
       slot
     - 138,447
     - 26 s on 8 threads, shared with other runs
     - no error
   * - ``dispatch_pipeline``
     - 3 jobs in 2 slot contexts, both adaptive, 2 table entries, the job
       register, 3 mother buffers, 2 frames, top-stage G of 2 reads, early
       stops, first passes with their restarts, each context expiring at
       most once a run with its abort, the writer with its token queue,
       record register and hand-off
     - 74,769
     - 56 s on 8 threads, shared with other runs
     - no error and no deadlock
   * - ``dispatch_pipeline`` with 4 jobs (not in ``make model``)
     - as above with 4 jobs, 2 in each slot context
     - 383,356
     - 78 s on 8 threads at a load average of about 10, over 300 s at
       about 25
     - no error and no deadlock
   * - ``dispatch_mixed``, a variant that ``make model`` runs
     - as ``dispatch_pipeline`` with slot context 1 not adaptive
     - 61,728
     - 40 s on 8 threads, shared with other runs
     - no error and no deadlock
   * - ``dispatch_release``, a variant that ``make model`` runs
     - 4 jobs, 2 mother buffers and no adaptive slot (release 1.1, with
       early stops added)
     - 214,650
     - 130 s on 8 threads, shared with other runs
     - no error and no deadlock
   * - ``pbch_history``
     - 2 history entries, 3 tags, 2 open slots of one burst each, up to 3
       history candidates a run, expiry, abort and reset, the history
       carried from run to run
     - 2,986,688
     - 118 to 167 s on 8 threads, shared with other runs
     - no error and no deadlock
   * - ``pbch_history`` with 4 tags (not in ``make model``)
     - as above with 4 tags
     - 9,291,856
     - 1,504 s on 4 threads, shared with other runs
     - no error and no deadlock
   * - ``history_*``, seven counterexample runs that ``make model`` runs
     - as ``pbch_history`` with 2 candidates and one rule switched off
     - 380 to 26,864 when the error is found (the count varies from run to
       run with the threads)
     - up to 2 s each
     - the expected counterexample

The slot model is a message model. Firmware writes one descriptor at a time
and the sequencer admits it when the rules allow. Decodes are dispatched,
finished by the core in any order into a single outcome register, aborted,
and accepted or discarded by tag and running mark. Expiry can happen at any
time. Deduplication attaches a size to any pending decode with its key or
gives it its own. Ghost flags mark every job and outcome of a freed entry,
and an accepted outcome with such a flag is an error. Table entries and
in-flight positions are symmetric (scalarsets), which cut the states by a
factor of four. A claim of a held
region, a release of a region the slot does not hold, a second record, an
abort that drops a decode still running for a live slot, and a record for a
slot that is done are errors too. Every completed run restarts the model,
so a state with no way forward is reported as a deadlock.

The result writer appears in the slot model as a count of records that the
host has not taken. With ``RECORDS_WAIT_FOR_HOST`` set, a complete adds one,
the host takes one at any time, and a candidate is admitted only while more
entries are free than records wait. ``slot_done`` is then sent and taken in
two steps. The region is released and the context freed at the second, and
the deadline cannot expire after the first. The count lets any free entry be
reused while a record waits, a superset of the RTL, where the entry of the
waiting record itself is held. The full model with the constant set takes
about ten minutes, over the five that ``make model`` allows. ``make model``
therefore runs the model as it stands (the constant false) and a variant
named in the model's ``-- variant`` line, ``slot_protocol_host``, with the
constant set and one candidate per slot. The variant keeps the three slots,
context reuse, expiry, aborts and waiting records, but with one candidate
per slot no size can attach to another candidate's decode, so
deduplication, merges and a record waiting beside a live candidate of its
own slot are checked only without the host wait.

The pipeline model steps the dispatcher with its job register, gather with
rate recovery, the constructor's table valid bits, three mother buffers with
owner tags and two frames one cycle at a time, with every stall the plan
names as a free input: gather waiting for a free buffer, frames in the
middle of a decode, the older frame taking group A, the outcome port not
ready. A frame reads the buffer in its top-stage F (one cycle) and G (two
cycles) and releases it after the last G read. A decode starts in a free
frame from the oldest full buffer once its tables are valid, and no younger
buffer passes it. The buffers are a scalarset, so states that differ only
in which buffer holds what are explored once. It checks that every
top-stage read sees a full buffer owned and written by the frame's own job,
that rate recovery never writes a buffer bound to a frame, that decodes
start in dispatch order, that the in-flight count matches the jobs held,
that the fill order holds exactly the full buffers that wait for a frame,
and that gather never waits for a buffer while there are as many buffers as
decodes in flight.

Each slot context has an adaptive mode bit. In an adaptive slot a frame
starts in a first pass and holds its buffer through it. From its first
middle cycle on, any pass can find no path alive (a free input). A first
pass then goes to a restart state, which lasts one cycle or more and gives
no outcome, and starts the second pass from top-stage F on the same buffer.
Any other pass stops early, as with early termination on, and gives back
its buffer if it still holds it.
A first pass that reaches its end passes, and gives back its buffer then.
The model checks that a frame in a first pass or in its restart always
holds its own buffer, that every decode hands over at most one outcome,
and, as before, that an outcome finds its own live entry.

The same model carries each job from admission to the host. A job is
admitted into the lowest free table entry, which sends an open command, and
only then dispatched. An accepted outcome, or the expiry of the job's
slot, lets the entry complete. The complete command moves the entry to waiting,
and the writer takes it in two cycles (the write-back cycle takes no
command) and queues its token. A job admitted after the expiry gets a
``late`` record through the direct path, and each slot context sends its
``slot_done`` after all of its records. The writer pops the head token and
reads the staging word in one cycle, formats into the record register in the
next, and the host takes the record when it likes. The hand-off follows one
cycle later and frees the entry, or for a ``slot_done`` releases the slot's
region. The writer's intake and the host are free inputs. The model checks
that an open never lands on an entry whose record still waits, that every
record carries the staging word of its own job, that records reach the host
in command order and once per job, that ``slot_done`` follows its slot's
records, that no decode starts after its slot's region was released, and
that a waiting entry always has its record in the writer or its hand-off
pending.

Either slot context can expire in any cycle before its ``slot_done`` has
been sent, once per run. As in the RTL, an outcome accepted in the expiry
cycle still counts, every decode of the slot that has not finished is
dropped, and its candidates complete as ``late``. A job of the slot in the
job register is dropped in the same cycle unless gather takes it then. The
abort follows in the next cycle and clears the slot's jobs from gather, the
frames and the mother buffers, and the slot's ``slot_done`` is sent only
after the abort. The model checks that neither the job register nor gather
ever holds a job of a slot whose region was released, and that after the
abort no frame runs and no buffer belongs to a decode of the slot, whether
that decode was in its first pass, its restart, its second pass or in a
full buffer waiting for a frame. Between expiry and
abort the in-flight count can still include dropped decodes, so there it
is only checked to be at least the number of the slot's jobs still held.

A cycle in which no free input can change anything is reported as a
deadlock. Every cycle of a run either stays put or moves some counter or
stage forward, and a finished run restarts, so a run that cannot finish
shows up as such a deadlock. We dropped the separate liveness check of the
first version, because it took over half an hour on the larger state
space.

What the models found:

- Slot contexts must not be reused too early. With only the running mark and
  the generation, an outcome of slot A (context 0) waited at the core's
  output while A expired. Its entry was reused by slot B in context 1, freed
  again, and reused by slot C back in context 0 with the same generation.
  The old outcome matched C's tag and running mark and was merged into C.
  A wider generation only makes this less likely, so a ``slot_open`` now
  waits until the context's abort has finished and no outcome of that
  context waits at the core.
- Dispatch does not need to wait for an abort. With the context rule above,
  the model without the dispatch wait explores the same states and finds no
  error, because every pending decode of an expired context is dropped.
- The job register must not hold back the abort. With
  ``EXPIRY_DROPS_JOB`` and ``SLOT_DONE_AFTER_ABORT`` both false, the abort
  waits until gather takes the slot's job from the job register, while the
  slot's ``slot_done`` is sent and its region released, so gather ends up
  holding a job of the released slot. This was the RTL's behaviour before
  the release review. Either rule alone passes in the model, because its
  one abort never waits behind another.
- With the buffer released at the first top-stage read instead of the last,
  a younger frame's G read sees a buffer that rate recovery is refilling.
- With an abort that frees the frame's buffer without checking the owner, a
  frame that had already released its buffer frees it again while the next
  job of the other context fills it.
- A frame must keep its buffer through a first pass. Released after the
  last top-stage G read as in release 1.1, the buffer of a first pass that
  then fails is free (or refilled by the next decode) when the second pass
  reads it at top-stage F. With ``HOLD_THROUGH_FIRST_PASS`` false the model
  fails the hold check at once and, without that check, the top-stage read
  check when the second pass reads the buffer.
- A failed first pass must give no outcome. With
  ``RESTART_WITHOUT_OUTCOME`` false the frame hands over ``nodci`` and
  restarts. The in-flight check fails at once, and without it a second pass
  that stops early hands over a second outcome of the same decode.
- The abort must free full buffers that wait for a frame, even when the
  buffer became full in the abort cycle itself. With
  ``ABORT_FREES_WAITING`` false, rate recovery writes the last LLR of an
  expired slot's decode in the cycle of its abort, gather is idle by then,
  and the full buffer stays owned by the dropped decode.
- Both frames can finish in the same cycle. The core needs an arbiter in
  front of its single outcome port, and no outcome may be lost there. The
  first version of the model lost one, which is why this is listed.
- With an entry freed at the complete command instead of the hand-off, the
  next job is admitted into it while its record waits, and the open
  overwrites the staging word that the record is still to be formatted
  from. ``seq_random`` (a 16-entry table with 26-candidate slots and
  backpressure on the record port) and ``writer_unit`` (no open of an
  entry before its hand-off) exercise this case in simulation.

What the models leave out: the slot model has one region, no PBCH, no UCI,
no errors other than a slot without its region, no candidates outside a
slot, two keys only and RNTI unions decided freely, so the RNTI rule is not
checked. It checks dispatch eligibility but not dispatch order. The
pipeline model has no linked partners and a fixed top-stage length. An
early stop and the outcome of a first pass are free inputs, so no decode
data is checked. Work of a first pass still in flight at its restart
(sorts, node rows and CRC-queue entries) is not modelled, and neither are
the constructor entries, which the frame copies at its start, so the
model's table valid bit lives with the buffer. It has one decode per candidate, so no deduplication and
no merges, no error records, no direct-queue room limit and no UCI
completions. Its admission sees a freed entry in the next cycle, where the
table's registered free pick takes one cycle more, and it sends one staging
command a cycle with completes first. Its own run has three jobs, two of
slot context 0 and one of context 1, because four jobs with three buffers
and adaptive passes took over five minutes on this shared machine. With
three jobs both frames can still run first passes while the third decode
waits full, and one table entry is reused, but the slot of context 1 has a
single decode. The four-job run passed once outside ``make model``. The
variant ``dispatch_release`` keeps the size of release 1.1 (four jobs, two
buffers, no adaptive slot), so that every case of the earlier model is
still checked, and ``dispatch_mixed`` runs slot context 1 without the
adaptive mode. Contexts are not reused within a run,
so the region released at a ``slot_done`` hand-off is only checked against
later decodes of the same run. Both contexts can expire in one run, also in
the same cycle, so an abort can wait for the other context's abort and a
``slot_done`` can be held by that wait. The slot model checks records that
wait for the host only with one candidate per slot (``slot_protocol_host``).
Both models leave timing to the testbenches.

The rules are constants at the top of each model. Setting
``OPEN_WAITS_FOR_ABORT``, ``RELEASE_AFTER_LAST_READ`` or
``ABORT_CHECKS_OWNER`` to false shows its counterexample again, as does
setting both ``EXPIRY_DROPS_JOB`` and ``SLOT_DONE_AFTER_ABORT`` to false,
and setting ``DISPATCH_WAITS_FOR_ABORT`` to true (it is false, as in the
RTL) leaves the explored states unchanged. Setting
``ENTRY_FREED_AT_HANDOFF`` to false frees an entry at its complete command
and shows the staging word counterexample. ``RECORDS_WAIT_FOR_HOST`` is
false only to keep ``make model`` short, the RTL behaves as if it were
true, and the variant above checks it at the smaller size.

PBCH history model
~~~~~~~~~~~~~~~~~~

PBCH soft combining adds a history of mother-code LLRs of earlier bursts to
rate recovery, and ``model/pbch_history.m`` checked its protocol before the
RTL was written. Each history entry has a valid bit and a
burst tag chosen by firmware. A ``pbch`` descriptor can keep its own burst in one
entry under a tag, and combine a mask of entries, each under the tag that its
difference word was computed against. Such a ``pbch`` is a history candidate. It
never shares a decode, and it waits at dispatch while an older history
candidate of either open slot has been neither dispatched nor answered. Rate
recovery takes decodes in dispatch order, so the passes over the history run in
admission order.

For a history candidate, rate recovery makes one pass over the mother-code
buffer before it marks the buffer full. At the pass start the combined set is
taken: every entry of the mask that is valid with the tag named for it. A keep
into an entry that is already valid with the same tag writes nothing.
Otherwise the keep entry's valid bit is cleared at the pass start, its rows are
written during the pass, and it becomes valid with the new tag at the end. An
expiry or an abort in the pass stops it and leaves the entry invalid. A
candidate answered without a pass changes no entry, and soft and hard reset
clear every valid bit. The record reports the keep entry, the kept bit (at the
end of this candidate's pass its keep entry was valid with its tag) and the
combined mask.

The model is a message model like the slot model. A run has up to two slots,
both open, and each slot carries one burst, whose tag firmware picks when it
opens the slot. Firmware posts up to three history candidates into the current
slot. Each keeps its slot's burst in either entry or not, and combines one or
both entries under tags in use. Dispatch is free apart from the start order,
rate recovery takes the queue's head, and a pass has a start and an end with a
possible cut between them. The decode follows the pass at once and answers the
candidate. Either slot can expire once a run, a reset can come in any state, and
the history and what firmware counts on are carried from run to run. Entries
and tags are scalarsets.

Ghost fields record what an entry's rows really hold: the burst (by its tag),
whether all rows were written, and whether it was kept before a reset. The
model checks:

- every entry a combine uses holds all rows of the burst whose tag it names,
  written after the last reset, so never a partly written, older or other
  burst
- a combine uses every entry firmware counts on. Firmware counts on entry k
  holding tag t if the last keep into k admitted before the combine has tag t,
  and it or an earlier keep into k under t, with no keep of another tag in
  between, reported kept (also across runs, until a reset)
- a kept bit of 1 means the entry holds all rows of the candidate's own burst
- passes run in admission order
- a candidate already answered changes no entry
- every candidate gets exactly one record, and no record comes from another
  hypothesis's decode
- no deadlock (every completed run starts the next)

What it found: with the rules as planned and one rule added, the model finds
no error and no deadlock. The added rule is that rate recovery must see a
slot's expiry itself, and must neither start a pass nor end one for an expired slot. When the
pass waited for the abort instead, a keep that was dispatched but had not
started its pass when its slot expired was answered ``late`` at the expiry.
Rate recovery then took it between the expiry and the abort, as gather may
take a job in the expiry cycle, and the pass cleared its keep entry after the
record had gone out. The other six rules each give a counterexample when
switched off:

.. list-table::
   :header-rows: 1

   * - Rule set false
     - Counterexample
   * - ``HISTORY_START_ORDER``
     - Keep H0 (entry 1) and combine H1 (entry 1, H0's tag) are admitted in
       that order. H1 is dispatched first and its pass misses the entry that
       H0's pass then keeps. Without the order check the same fault shows in
       the next run as a combine that skips an entry firmware counts on.
   * - ``NO_HISTORY_SHARING``
     - Two hypotheses of one burst share a decode, and the second is answered
       with the first hypothesis's decode.
   * - ``TAG_CHECK``
     - A combine names entry 1 under burst B's tag while it holds burst A,
       and A's LLRs are added under B's difference word.
   * - ``KEEP_SKIPS_SAME_TAG``
     - Two hypotheses keep entry 1 under their burst's tag. The first
       reports kept 1, the slot expires in the second's pass, and the entry
       is left invalid. The next run's combine naming entry 1 skips it.
   * - ``ABORT_INVALIDATES_KEEP`` (valid bit and tag changed only at the end
       of the pass)
     - Entry 0 holds burst A. A keep of burst B into entry 0 is cut by an
       expiry, and the entry stays valid under A's tag over rows partly
       written with B. A later combine naming entry 0 under A's tag reads
       them.
   * - ``PASS_SEES_EXPIRY`` (the pass stops at the abort)
     - The case above: a keep answered ``late`` starts its pass before the
       abort.
   * - ``RESET_CLEARS_HISTORY``
     - Entry 0 is kept under tag 1, a reset follows, and firmware, which
       starts its tags again, gives tag 1 to a new burst. A combine naming
       entry 0 under tag 1 reads the burst from before the reset. With that
       check removed, a keep of the new burst into entry 0 writes nothing and
       reports kept 1 over the old burst's rows.

``make model`` runs each of these with two candidates and requires the
failure with its own message (the model's ``-- counterexample`` lines). The
two runs with a check removed, for the order and for the reset, were made once
outside ``make model``.

What we had to decide where the plan is silent:

- A tag names one burst. Firmware gives a new burst a tag that no entry may
  still hold, that it does not count on, and that no waiting candidate names,
  and every hypothesis of a burst keeps under its burst's tag. The skip rule
  depends on this, because a keep under a reused tag into an entry that holds
  that tag writes nothing and leaves the older burst there. Firmware that
  numbers bursts modulo 256 can reuse a number once every entry that held it
  has since reported kept 1 under another tag, or after a reset. The model
  assumes this rule and does not check a firmware that breaks it.
- A keep that writes nothing and is cut leaves its entry valid, since it
  changed nothing.
- The kept bit and the combined mask are those of a pass that ended. A
  candidate answered before its pass or in it reports kept 0 and mask 0.
- A keep of another tag ends what firmware counts on for that entry even if
  it was answered without a pass, because its record (kept 0) does not tell
  firmware whether the pass was cut.
- A soft reset drops every candidate with no record, as it does today, and
  firmware counts on no entry after it.

What it leaves out: the difference words, the SFN check, the saturation of
the sum and all LLR data, which need tests of their own. There
are no other candidates, no deduplication other than the one switch, no room
limit in flight, no readiness of units and no slot contexts reused within a
run. A run has two entries, three tags, at most three history candidates and
two slots. Three tags is the fewest with which a new burst finds a tag not in
use while an entry holds another, but when both entries hold valid tags of
their own, the run has only one slot. The run with four tags, where both
slots always find one, took 25 minutes and passed once outside ``make
model``. A pass is a start and an end, so a cut
anywhere in it is the same case. The decode answers the candidate at the pass end, so a ``late`` record
of a candidate whose pass has ended is not modelled, and with
``PASS_SEES_EXPIRY`` set the expiry and the abort are one step. The read-only
register of valid bits is not modelled. A combine is checked against
firmware's expectation at its pass start only, so a combine that misses an
entry because an older keep had not run yet is caught by the order check.

The RTL stops a pass at the slot's abort, which follows the expiry by a few
cycles, as the interface page states. It therefore does not have the
model's ``PASS_SEES_EXPIRY`` rule: a keep dispatched before its slot
expires can still start its pass in that gap and leave its entry invalid
although its record says ``late``. Tags keep every combine correct, and the
top-level tests accept both outcomes, but firmware must treat the entry of
a ``late`` keep as lost.

Proof
-----

``formal/seq`` runs the sequencer at a table of four entries with free
inputs and a host that holds its descriptor until the cycle of
``o_desc_ready``. A stand-in for the writer drives the hand-off. It marks the record of every complete
and every ``slot_done`` as waiting, and the host may take any waiting record
in any cycle (a ``slot_done`` only after the records of its slot), with the
hand-off one cycle later. ``i_direct_room`` is a free input. The harness
checks that an open command never names an entry that has no record yet or
whose record still waits for the host, that complete and merge commands
name an open entry, that ``slot_done`` never comes while a candidate of its
slot has no record, that a context sends no second ``slot_done`` before
the first was handed back, and that a region is claimed only in a cycle
after gather has seen its release. We run it from ``formal/seq`` with
``sby -f seq.sby``. Bounded model checking finds no violation to depth 30, which is
not a full proof. The cover task runs to the same depth and reaches a
region release at step 13, a claim of a released region at step 14, a
full open to complete round trip at step 20 and an entry opened again
after its hand-off at step 29 (``make formal FORMAL_ONLY=seq``).
The UCI queue is a one-entry stand-in in the proof, and the history
request store a flop stand-in, because the proof front end rejects the
assertions of their RAM wrapper. History reports are free inputs, and the
descriptor is free, so history and solo candidates take part in the run.
The same checks are concurrent assertions in ``rsl_seq_table``,
``rsl_seq_merge`` and ``rsl_slot_seq`` and run in every simulation.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``seq_random``, ``seq_random_seed2``
     - 12 slots of 1 to 20 candidates (some of 26, filling the 16-entry
       table), shared decodes from a pool of 8 geometries, PBCH, UCI,
       malformed descriptors, random unit arrival, core latency 20 to 420
       cycles, backpressure on every port. Every record is checked against
       the rules of the interface page, with the best outcome computed from
       the test's own truth table. The counter pulses must match the
       records and the dispatched jobs. ``CTRL.FAST_NODES`` turns over
       after every ``slot_open`` and is inverted for stretches of up to 300
       cycles, also inside slots. Every dispatched job and every result and
       ``slot_done`` record must carry the mode its slot had at its
       ``slot_open`` (0 for a record with no slot), and both modes must
       occur.
   * - ``seq_expiry``, ``seq_expiry_seed2``
     - as above with deadlines of 300 to 3,300 cycles. Each size counts as
       finished only if its outcome was accepted in the expiry cycle or
       before. Records must be ``ok`` from finished sizes, ``nodci`` when
       every size finished, ``late`` otherwise. Half of the aborted decodes
       still hand back an outcome while the abort is busy, which the
       sequencer must discard.
   * - ``seq_expiry_stall``, ``seq_expiry_stall_seed2``
     - as ``seq_expiry``, with gather taking no job for stretches of 200 to
       2,000 cycles, so jobs wait in the job register as their slot
       expires. Gather must never take a job after its slot's expiry
       cycle, the regions of a slot must not be released while one of its
       decodes is in the core and not aborted, and at least one job must
       have waited at expiry.
   * - ``seq_order``, ``seq_order_seed2`` to ``seq_order_seed5``
     - units valid at the claim and a pause before ``slot_close``, so every
       ready bit is set. Decodes of a slot must start in the order of their
       owning entries, size 0 before size 1. The testbench names each job's
       decode by its tag, and the job must carry that decode's key, A and
       RNTI set as the test's own deduplication built them, so two decodes
       of one key are told apart. The test prints how many starts were of
       a key that an older candidate owns a decode of. In the simulator
       seeds 3 to 5 have such starts, and in seeds 4 and 5 the older decode
       is still in the core at the time. The deliberate test bugs m981
       (youngest entry first) and m982 (size 1 first) fail this check.
   * - ``seq_reverse``, ``seq_reverse_seed2``, ``seq_full_reverse``
     - 40 slots of 6 to 12 candidates with distinct units, some with
       partners, closed at once, and decodes of 4 to 12 cycles. The units
       arrive youngest candidate first, 0 to 12 cycles apart, and the
       deadline covers the arrivals, two sweeps and 300 cycles more. Every
       range check that finds a candidate's units valid must come within
       twice the table size in cycles after its last unit. Where no
       admission and no full in-flight count can have held a pick, a decode
       must not start ahead of an older one that was seen ready three
       cycles earlier. No record may be ``late``. The test also counts the
       starts that passed an older decode whose units were valid but not
       yet seen, and fails if there are none.
   * - ``seq_uci_stall``
     - the uplink takes nothing for 60,000 cycles. Candidates must still be
       decoded while UCI jobs fill the table.
   * - ``seq_uci_limits``, ``seq_uci_limits_seed2``
     - 40 ``uci`` descriptors at the admission limits, each with its verdict
       written in the testbench, then 200 random ones over A of 12 to 1,720
       with E mostly next to a limit, then three plain slots. The cases
       include A of 1,706 and 1,707, E of 16,385 and 16,386 for two
       segments, floor(E/2) of K_r - 1 and K_r for odd and even A, A of 359
       and 360 with E of 1,087 and 1,088, and A of 1,012 and 1,013. Every
       ``uci_done`` must agree with the test's own statement of the rules,
       and every job handed to the encoder must carry the descriptor's tag,
       A, E and address. Admission gives the same verdict on both sides of
       E = 1,088 for A of 360 to 1,012, so that threshold cannot be seen at
       the sequencer's ports. The A thresholds show through E of 8,193 (A
       of 359 and 360) and E of 1,030 (A of 1,012 and 1,013).
   * - ``seq_halted``
     - the ring halts before the last slot's ``slot_close``. That slot's
       candidates must still be decoded and reported.
   * - ``seq_result_full``
     - one slot of 8 to 12 candidates with a deadline of 8,000 cycles, the
       first of them one that passes, and a host that takes no record for the first 30,000 cycles. At
       least four entries must be held when the host resumes, and no
       record may be ``late``, because every decode finishes long before
       the deadline.
   * - ``seq_no_close``, ``seq_no_close_seed2``
     - as ``seq_random``, but half of the slots other than the last have no
       ``slot_close`` and end with the next ``slot_open``. The testbench
       closes its own model of the current slot when it sees
       ``o_bad_desc`` while a ``slot_open`` is offered. That slot's
       ``slot_done`` must carry the ring index and tag of that
       ``slot_open``, and the bad-descriptor pulses must equal the error
       records plus these implicit closes. Before the fix this test hung.
   * - ``seq_clear``, ``seq_clear_seed2``
     - soft resets of one to four cycles under traffic (the first between
       cycles 1,000 and 4,000). The testbench's host hides its descriptor
       from the first cycle of the clear, and its gather, core and encoder
       drop their work one cycle later, as the units do. No record of a
       dropped candidate may appear, and the sequencer must be idle in the
       second cycle after the clear falls.
   * - ``seq_commit_wait``, ``seq_commit_wait_seed2``
     - the host takes no record while the candidates of a slot that has
       already expired are answered with ``late``, until the writer takes
       no more commands and one more ``late`` record waits for it. The first
       candidate of the next slot is then popped at the start of its
       deduplication, and its commit waits for the staging channel.
       Firmware rewrites the popped entry at once, so the descriptor bus
       shows another tag, geometry, size and RNTI (with valid low) and then
       the next candidate, whose key and RNTIs let it share the decode.
       After 200 to 600 cycles of this the host takes records again. The
       record must match the descriptor as it was popped and the next
       candidate must share its decode. Every ``dci`` that is not malformed
       must be popped before its command is offered, and the next
       descriptor only after that. The run fails unless a popped candidate
       waited that long with its command not yet offered.
   * - ``seq_commit_clear``, ``seq_commit_clear_seed2``
     - four rounds as in ``seq_commit_wait``, each ended by a soft reset of
       one to four cycles while the popped candidate waits. No record of
       that candidate or of the records held back may appear. Firmware
       then starts over from ring index 0 with a slot holding the rewritten
       entry, the original descriptor and a malformed one, and each of them
       must get its record.
   * - ``seq_clear_pop``, ``seq_clear_pop_seed2``
     - as ``seq_clear``, but every clear lasts one cycle and is placed at
       the pop of a ``dci`` or ``pbch``. Turns alternate between a clear in
       the cycle that shows ``o_desc_ready``, so the host never pops the
       descriptor, and a clear in the cycle after the pop of a candidate
       with decodes, so ``clear_r`` reaches the sequencer during its
       deduplication. Each kind must happen at least once.
   * - ``seq_full_random``, ``seq_full_expiry``
     - 30 slots at the full table size of 64.
   * - ``seq_history``, ``seq_history_seed2``, ``seq_full_history``
     - 30 slots on alternating region masks, so two slots are often open
       at once, with deadlines of 1,500 to 5,500 cycles. Half of the
       candidates are ``pbch`` on two first units per region: plain, with
       the SFN check only, keeping or combining, or keeping into an entry
       of their own combine mask. A third of the regions get their units
       1,500 to 4,500 cycles after the claim. Every job must carry the
       descriptor's history request, no solo candidate may share, and a
       history candidate must not show in the job register while an older
       one of either slot is pending, up to two cycles after that slot's
       expiry. Each history job gets a pass report before its outcome,
       followed by a stale report with the next generation, and the records
       must carry the keep entry and the first report in ``ok`` and
       ``nodci`` and 0 in ``late`` and ``error``. The run fails unless it
       saw admission errors, refused shares, a history candidate held by an
       older one of the other slot whose units were late, a hold released
       by an expiry, stale reports and records with history fields. The
       deliberate test bugs m1021, m1022, m1024, m1025 and m1041 fail it.
   * - ``writer_unit``, ``writer_unit_seed2``
     - 20,000 random staging commands and UCI completions with bursts of
       merges into one entry, ties of metric and size, phases of record
       backpressure, and times that saturate the cycles field. Every
       record of a complete and every ``slot_done`` must be handed back
       the cycle after the host takes it, and an entry is not opened again
       before that. The run ends with a full result ring: the host takes
       nothing while a ``slot_done`` clears one context and 12 candidates
       of that context are opened, merged and completed, followed by an
       error record and a second ``slot_done``. Every command must be
       taken within three cycles and no record may leave. Once the host
       resumes, the 15 records must come in command order, the candidates
       with four ``ok``, four ``late`` and four ``nodci``, and the second
       ``slot_done`` with counts of 4, 4, 4 and 1. Last, one slot gets 320
       ``late`` and 20 ``error`` records, and its ``slot_done`` must report
       0, 0, 255 and 20. The next ``slot_done`` of that context, after one
       ``late`` record, must report 0, 0, 1 and 0. Complete, record and
       ``slot_done`` commands carry random mode bits, which each record
       must repeat. Half of the completes of entries opened with A = 32
       carry history fields, which ``ok`` and ``nodci`` records must show
       in bits 151:144 and ``late`` records must not (m1026).

Top-level test cases from the model checking, for the top-level tests:

.. list-table::
   :header-rows: 1

   * - Case
     - Steps and expected result
   * - Context reuse after expiry
     - Slot A with 20 candidates sharing one decode and one more decode, so
       the sequencer is busy merging when the second outcome arrives. A
       expires with that outcome waiting. Slot B opens, then slot C. C's
       ``slot_open`` is taken only after the abort and the waiting outcome
       are gone. Every ring index of A, B and C has exactly one record, and
       no record of C has A's payload.
   * - Release after the last top-stage read
     - Two frames decoding N = 512 while a third decode waits in rate
       recovery. The younger frame's top-stage G is delayed by the older
       frame's group A use. Every outcome matches the reference model.
   * - Abort of a released buffer
     - Slot A's decode is past its top-stage G and slot B's decode fills the
       buffer it released. A expires. B's outcome matches the reference
       model and A's candidates get ``late`` or ``ok``.
   * - Outcome in the expiry cycle
     - Deadline chosen so a decode's outcome arrives in the expiry cycle,
       and again one cycle after it. The first is reported, the second is
       ``late``.
   * - Two frames finish together
     - Two short decodes started back to back with equal lengths. Both
       outcomes arrive and both candidates are reported.

Open points
-----------

- A decode that the constructor answers with ``OUTCOME_ERROR`` is treated
  like ``nodci``. Admission checks make it unreachable.
- Synthesis of ``rsl_slot_seq`` at 64 entries (``make synth
  TOP=rsl_slot_seq``) gives 133,033 cells, of them 25,149 registers, and a
  worst setup slack of +201.6 ps at the slow corner before layout, from the
  outcome tag input into the decode states. Before the dispatch pick moved
  into ``rsl_seq_dispatch`` it gave 133,612 cells and +86.1 ps, from the
  outcome tag to the merge's held flag (128,072, 24,170 and +197.4 ps in
  the range query's pick before the history candidates). The move kept
  every register and its cycle, so the gain is the spread of synthesis
  rather than a shorter path. In the whole block (``make synth
  TOP=rsl_top``) no path of the sequencer, host, result writer or rate
  recovery is among the worst 20, which end at +104.2 ps. The first run
  with the history candidates gave +29.3 ps into the merge's held fields,
  which now follow the outcome port while nothing is held, so the tag
  check no longer enables them. The outcome tag input (given 30 percent of the
  period as input delay) into the decode states has moved with the way
  synthesis builds the unit: -24.2 ps and +123.5 ps in earlier runs, +206
  ps before the mode flag and -18.0 ps with it. The expiry update now tests
  the registered state, which takes the tag check off that path, and the
  path's endpoints are no longer among the worst 20.
  ``rsl_result_writer`` (``make synth TOP=rsl_result_writer``) gives 11,551
  cells, of them 3,064 registers, and +124.1 ps from the staging store's
  read through the cycles subtraction to the record register. Before the
  clear was registered it gave 11,596, 3,063 and +133.9 ps from the
  soft-reset clear input into the token queue (11,183, 2,911 and +176.0 ps
  before the history fields, and 10,623, 2,771 and +156.4 ps before the mode
  bits, both on the store read path). The unchanged writer gave +256 ps on
  that path, so its margin moves by about 85 ps with the way synthesis
  builds the 32-bit subtractor. ``rsl_host`` gives 13,325
  cells, of them 3,250 registers, and +195.0 ps with ``HIST_VALID``. The dedup compare, the oldest pick over the
  64 x 64 age matrix and the merge match across the table each fill a
  cycle. The range query sweep had come out 124 ps short in one run before
  its position was kept as a mask, so its margin depends on the run.
