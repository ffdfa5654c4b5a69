Decoder core
============

The decoder core (``rsl_dec_core``) takes one decode at a time from LLR
gather and hands back one outcome per decode. Inside, rate recovery fills one
of three mother-code buffers while the code constructor builds the tables for
the same decode, and the SC tree engine runs up to two decodes in its two
frame contexts. The path memory, the metric sorter and the CRC unit sit under
the engine. The decoding itself is defined bit for bit in the Decoding rules
page. This page fixes the interfaces between the core's units, so each can
be built and tested on its own.

Every handshake is valid/ready: a transfer happens in a cycle where both are
high, valid never depends on ready, and the payload is held while valid is
high and ready is low. Types are those of ``rsl_pkg``.

Core ports
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     -
     - clock, synchronous active-low reset
   * - ``i_clear``
     - in
     - logic
     - soft reset. Every unit takes it through one register, so it drops its
       work and returns to idle from the cycle after ``i_clear`` rises until
       the cycle after it falls. No ready is asserted then but
       ``o_llr_ready``, and a beat taken then is discarded. A busy frame stays busy
       (``o_frames_busy``) in the cycle ``i_clear`` rises and for at most
       six cycles after it, however long ``i_clear`` is held
   * - ``i_job_valid``, ``o_job_ready``, ``i_job``
     - in/out/in
     - ``dec_job_t``
     - header of the next decode, ahead of its LLRs
   * - ``i_llr_valid``, ``o_llr_ready``, ``i_llr``, ``i_llr_last``
     - in/out/in/in
     - ``logic signed [GATHER_LLRS-1:0][SUM_LLR_W-1:0]``
     - received LLRs e(k) in order, 16 a beat, element 0 first; every beat
       is full except the last, which carries E mod 16 LLRs (or 16);
       ``i_llr_last`` marks it
   * - ``i_abort_valid``, ``i_abort_slot_ctx``
     - in
     - logic
     - one-cycle request to drop every decode whose tag has this slot
       context, wherever it is in the core
   * - ``o_abort_busy``
     - out
     - logic
     - high from the cycle after an abort request until the core holds no
       state of the aborted slot context, at most 8 cycles
   * - ``o_outcome_valid``, ``i_outcome_ready``, ``o_outcome``
     - out/in/out
     - ``dec_outcome_t``
     - one outcome per decode that was not aborted, in completion order
   * - ``o_frames_busy``
     - out
     - ``logic [FRAMES-1:0]``
     - frame contexts in use, for tests and counters
   * - ``o_hist_valid``, ``o_hist_report_valid``, ``o_hist_report_tag``,
       ``o_hist_report``
     - out
     - see PBCH history below
     - the history's valid bits, and the report of each completed pass

A job header is accepted only when a mother-code buffer is free. The LLR
beats of that job follow. The next header can be accepted right after the
last beat, or after the history pass when the job is a PBCH history
candidate. An aborted decode produces no outcome. An outcome of a decode
whose slot context is aborted in the same cycle may still appear, and the
sequencer discards it by its tag.

Gather sends a job's header before its first LLR beat and then every beat
of the job, unless the job's slot context is aborted. An abort drops the job
in gather at once, whether the core has taken its header or not, and no
further beat of it is sent. Rate recovery drops a partly filled buffer of
that context in the same cycle, so a cut job never reaches the engine.

Gather's valids and the core's readies come from registers only, so
neither the abort nor the clear reaches them in the same cycle. Both sides
instead apply the same rules to the transfer they see:

- A header is void in a cycle with an abort of either slot context, or
  while the registered clear is high. Gather keeps offering it after an
  abort of the other context, and the core takes it in a later cycle.
- A beat offered in the cycle of an abort of its job's slot context, or
  while the registered clear is high, is discarded by rate recovery, and
  gather drops the job in that cycle.

Beats of a job of the other context are taken as usual.

Units and their interfaces
--------------------------

Rate recovery (``rsl_rate_recover``)
   Takes the job header and the LLR beats, picks the lowest-indexed free
   mother-code buffer b, records the job there, starts the constructor on
   entry b with the job, and writes y(n) as d(J(n)) into buffer b. When the
   last LLR is written the buffer is full, except for a PBCH history
   candidate, whose buffer is full only at the end of its history pass. It exports every buffer as flops
   (``o_mother_llr[b][i]``, 8-bit signed), a full flag, the job of each
   buffer and the oldest full buffer (``o_buffer_older``). The engine pulses
   ``i_release[b]`` after the last cycle of the last top-stage read. An
   abort frees a buffer only if its job has the aborted slot context, and a
   buffer is never written while it is full. A release counts only for a
   full buffer. A release that comes in the cycle after an abort or the
   clear has freed its buffer therefore does nothing, even when the next
   header has taken that buffer in the meantime.

Code constructor (``rsl_code_construct``)
   ``i_start``, ``i_entry`` (buffer index) and the job's A, E and kind start
   a build. The frozen set comes from ``rsl_code_frozen``, which works out
   N and the pre-frozen set and then walks the reliability sequence 16
   entries a cycle. Alongside it the constructor compacts the input
   interleaver into the original index of each information leaf in decoding
   order and sums the CRC initial term. When the walk is done it adds the
   all-frozen flags and the type of every node of stages 2 to 8. Its result is
   ``o_tables[b]`` (``code_tables_t``) with ``o_tables_valid[b]``. The
   engine clears an entry with ``i_tables_release[b]`` in the cycle after it
   has copied it at frame start. A build that finds fewer than K usable
   positions sets ``error``. The constructor takes ``i_clear`` into one
   register (``clear_r``), and the clear drops its build, its queue and every
   valid entry from that register, a cycle after the host raises it.

   A start that arrives during a build waits in a queue with one place for
   every other entry, so it can never overflow, because each queued start
   owns its own buffer. Queued starts are built in arrival order, which is
   also the order in which their buffers will fill. An abort takes the
   queued starts of its slot context out and keeps the others in order.

   ``node_type`` is indexed like ``frozen_node``. A node is rate-0 when all
   its leaves are frozen, repetition when all but the last are, rate-1 when
   none is, SPC when only the first is, and mixed otherwise. We build the
   types bottom-up from the frozen mask in the same cycle as the all-frozen
   flags: a node is rate-0 from two rate-0 children, repetition from a
   rate-0 left and a repetition right child, rate-1 from two rate-1
   children, and SPC from an SPC left and a rate-1 right child. A single
   leaf counts as rate-0 and SPC when frozen and as rate-1 and repetition
   when not, so a (frozen, information) pair is both, and the kinds exclude each
   other only from stage 2 up. Positions at or above N are frozen, so a node
   outside a shorter code is rate-0 like its all-frozen flag. For example,
   the level-16 code (K = 164, N = 512) split at rate-0 and repetition nodes
   of any stage and at rate-1 and SPC nodes of stages 2 to 4 gives 10
   rate-0, 12 repetition, 12 SPC and 7 rate-1 nodes and 8 leaf pairs.

   ``construct_unit`` compares every entry of ``node_type`` in its 1,291
   builds with the model's type map (``dv/model/fast.py``). The case
   generator stops if that map differs from its own reading of the leaves,
   and the model's test suite checks the committed entries once more.

   A build on an idle constructor takes 81 cycles from ``i_start`` to
   ``o_tables_valid[b]`` for every code size, because the walk always
   covers all 1,024 entries. Only rate recovery of a level-16 candidate
   (108 beats) takes longer, so a smaller candidate's frame can wait for
   its tables. A start behind two queued builds waits up to 162 cycles
   more. The UCI
   encoder uses ``rsl_code_frozen`` on its own, with N up to 1,024 and
   parity-check bits.

SC tree engine (``rsl_sc_engine``)
   When a frame context is free and the oldest waiting buffer b has its
   tables valid (see Mother-code buffers below), it starts the decode in
   that frame, copies the tables and runs the SC schedule. A table entry with
   ``error`` produces an ``OUTCOME_ERROR`` outcome at once. It owns the
   path memory, the sorter and the CRC unit and produces the outcome. The
   frame gives buffer b back in the cycle after the last row of the root's
   G is fetched, and the engine pulses ``i_release[b]`` of rate recovery
   from a register one cycle later. In the first pass of an adaptive decode
   the frame keeps the buffer, because a second pass reads it again, and
   gives it back at the end of a first pass that passed. The engine pulses
   ``i_tables_release[b]`` from a register in the cycle after the frame
   starts. It releases nothing on an abort or a clear (see Mother-code
   buffers below). Its schedule is described in the SC tree engine page.

   .. list-table::
      :header-rows: 1

      * - Port
        - Dir
        - Meaning
      * - ``i_mother_llr``, ``i_mother_full``, ``i_mother_job``
        - in
        - rate recovery's ``o_mother_llr``, ``o_buffer_full`` and
          ``o_buffer_job``
      * - ``o_mother_release``
        - out
        - rate recovery's ``i_release``
      * - ``i_tables``, ``i_tables_valid``, ``o_tables_release``
        - in/in/out
        - the constructor's entries and their release. Bit i of
          ``code_tables_t.frozen`` is leaf i (1 for frozen), and bit i of
          ``crc_init`` is the coefficient of x^i of the initial term
          (Decoding rules, CRC, RNTI and the winner)
      * - ``i_abort_valid``, ``i_abort_slot_ctx``, ``o_abort_busy``,
          ``o_outcome_valid``, ``i_outcome_ready``, ``o_outcome``,
          ``o_frames_busy``
        - in/out
        - as the core ports
      * - ``i_clear``
        - in
        - as the core's. The engine takes it into one register
          (``clear_r``), which flushes the frames and the CRC unit and
          drops any release registered in that cycle. It expects rate
          recovery's full flags (``i_mother_full``) and the constructor's
          valid flags (``i_tables_valid``) to be low from the cycle after
          its ``clear_r`` rises, which holds when both units register
          ``i_clear`` in the same way. The engine's testbench holds
          ``i_clear`` low, so the engine sees it only in the core and
          top-level tests

Mother-code buffers
-------------------

There are three buffers (``MOTHER_BUFFERS``) for two frames, so while both
frames hold their buffers the next decode can already be gathered, rate
recovered and constructed into the third. A buffer goes through these
states:

.. list-table::
   :header-rows: 1

   * - State
     - Entered when
     - Left when
   * - free
     - released or aborted
     - rate recovery takes a job header into it
   * - filling
     - a job header is taken
     - the last LLR is written (full) or, for a history candidate, its
       history pass ends, or its slot context is aborted
   * - waiting
     - filling ends
     - a frame starts from it, or its slot context is aborted
   * - held
     - a frame starts from it
     - the frame releases it, or its slot context is aborted

The start logic keeps the buffers in the order in which they became full.
For each buffer it remembers which other buffers were already full at that
time, and a decode starts only from the waiting buffer that no other waiting
buffer precedes. The order does not follow the index. For example, with
long decodes in buffers 0 and 1 and a short one waiting in buffer 2, the
frame in buffer 0 releases it after its root's G, and the next job fills
buffer 0. When the first frame finishes, the decode in buffer 2 starts, and
buffer 0 waits for the other frame. The oldest waiting buffer also waits
for its tables, and no younger buffer passes it meanwhile, so decodes start
in the order in which their jobs were taken. Rate recovery keeps the same
fill order for ``o_buffer_older``.

A frame releases its buffer when it no longer reads it, and it may hold it
for any time after its start. The start logic assumes nothing about when a
release comes. In adaptive mode, for example, two level-16 first passes hold
buffers 0 and 1 to their ends, about 1,250 cycles, while the next decode is
gathered and built into buffer 2, so it can start as soon as either pass
ends. An abort releases every buffer whose job has the aborted slot
context, whether it is filling, waiting or held. Rate recovery frees all of
them in the cycle of the abort, and the constructor clears their table
entries and queued starts. The engine flushes the frames that hold them and
releases nothing itself. No decode starts in that cycle from a buffer of the
aborted context.

The engine's releases come from registers, one cycle after the frame gives
the buffer back or starts, and the abort rule keeps a late release away
from a buffer that has been handed out again. Rate recovery can take a new
job into a freed buffer from the cycle after the abort, so the engine drops
a release whose buffer's slot context is aborted in the cycle the frame
gives the buffer back. For example, if frame 0 gives buffer 1 back in cycle
500 and slot context 1 of that job is aborted in cycle 500, rate recovery
frees buffer 1 in cycle 500 and may take the next header into it in cycle
501, and the engine sends no release in cycle 501. If the abort comes in
cycle 501 instead, the release and the abort reach rate recovery together
and free the same buffer. A table release comes in the cycle after the
start, while the frame still holds the buffer, so its entry cannot have
been built again by then. An abort in that cycle clears the same entry.

Path memory (``rsl_path_mem``)
   Per frame and stage from 8 down to 1, eight LLR buffers, one pointer per
   path and stage, and a reference count per buffer. The paths that share a
   buffer write it in place if they are the lowest-indexed sharer, and take
   a free buffer otherwise. Per path and stage it also keeps the partial
   sums. The engine has one instance per frame context.

Metric sorter (``rsl_metric_sort``)
   Shared by both frames, one request a cycle, results two cycles later.
   It takes a cost per path and the choice that cost is charged to, and
   carries each candidate's next cost for a chained sort. Its ports are in
   the engine page (Sorter and node unit ports).

CRC and early termination (``rsl_crc_et``)
   Per frame and path: a 24-bit accumulator, a 4-bit alive mask and the
   decided payload bits. ``i_start`` with the frame, A, kind, CRC initial
   term, RNTIs and RNTI-valid mask sets up a frame with path 0 alive for
   every valid slot. ``i_bit_valid`` with the frame, the survivor map
   (``i_parent``, ``i_bit``, ``i_active``) and the original index of the
   leaf applies one information bit: every new path j takes the state of
   path ``i_parent[j]`` and then applies ``i_bit[j]``. Frozen leaves never
   reach it. ``o_alive_any[frame][path]`` tells the engine which paths are
   alive for any slot (for early termination) and shows a bit two cycles
   after its ``i_bit_valid``, which is when the engine looks. Then
   ``i_final_valid`` with the frame, metrics and active mask returns the
   winner's ok mask, metric and payload one or two cycles later.

PBCH difference code word (``rsl_pbch_code``)
---------------------------------------------

The PBCH history pass flips the signs of a kept burst's LLRs wherever the
code word of its difference word is 1 (Decoding rules page, PBCH soft
combining). ``rsl_pbch_code`` forms that code word. It takes one 32-bit word
a cycle and gives the 512-bit code word ``PBCH_CODE_LATENCY`` (2) cycles
later, with no handshake and no stall. The history pass in rate recovery
is its one user.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_valid``, ``i_word``
     - in
     - ``logic [DIFF_WORD_W-1:0]``
     - a difference word, d(i) in bit i
   * - ``o_valid``, ``o_code``
     - out
     - ``logic [N_MAX-1:0]``
     - its code word, x(n) in bit n, exactly ``PBCH_CODE_LATENCY`` cycles
       after ``i_valid``

The PBCH code never changes, so its tables are constants of
``rsl_pbch_pkg``. Constant functions work them out at elaboration from the
tables of ``rsl_polar_pkg``, so nothing is typed in twice:

.. list-table::
   :header-rows: 1

   * - Constant
     - Entries
     - Contents
   * - ``PBCH_INTERLEAVER``
     - 56
     - Π at K = 56, the entries of 108 and above of the 164-entry
       interleaver, in its order, less 108
   * - ``PBCH_INFO_POSITION``
     - 56
     - the 56 most reliable indices below 512, in increasing order
   * - ``PBCH_CRC_ROW``
     - 32
     - row i is x^(55 - i) mod g(x), the CRC24C remainder that d(i) adds
       from a zero register, with p(j) in bit 23 - j

The first stage XORs the CRC rows of the set word bits into the remainder
and picks the 56 bits c(Π(k)) of the word and its CRC into a 56-bit
register. The second places them at their information positions and runs
the nine XOR stages of the transform into the 512-bit output register.
Both data registers load only with a word, so ``o_code`` holds the last code
word until the next one. The two valid bits are reset and the data
registers are not, so a reset drops the words in flight. For example, the
word with only d(0) set has the CRC bits ``e318c2`` and a code word of
weight 224.

.. list-table::
   :header-rows: 1

   * - Build (``make synth TOP=rsl_pbch_code``)
     - Cells (of them registers)
     - Cell area
     - Worst setup slack, slow corner, 2,604 ps clock
   * - two stages
     - 2,795 (570)
     - 386 µm²
     - +804.8 ps

The worst path runs from the information register through the transform
into the output register. The slack is taken before layout.

The test ``pbch_code_unit`` (seeds 1 and 2, and seed 3 from a random
register state) reads ``dv/tests/cases/pbch/code.txt``, which
``dv/model/gen_pbch_cases.py`` writes from the model after checking Π and
the positions against py3gpp entry by entry. It checks the three tables of
the package entry by entry, and the code words of 341 words (zero, all
ones, every single bit and random words) back to back, then in random order
with gaps of up to four cycles and random values on ``i_word`` between
words, and then around twelve resets in mid-traffic, each followed by a
word in its first cycle. It ran in the simulator and in Verilator.

PBCH history
------------

Rate recovery keeps the PBCH history (``rsl_rate_history``) that soft
combining needs, and runs the combine pass of a history candidate before
its buffer is marked full. The rules are in the Decoding rules page (PBCH
soft combining). A job is a history candidate when its ``hist.keep`` is set
or its ``hist.combine_mask`` is not zero. Every other job goes through rate
recovery exactly as before, and its buffer is full when the last LLR is
written.

The four entries sit in one single-port macro of 64 rows of 256 bits (the
64 x 256 macro behind ``rsl_ram_sp``). Row r of entry k is at address
16k + r and holds d(32r) to d(32r + 31), d(32r + j) in bits 8j + 7 to 8j.
The valid bits and 8-bit tags are flops. Reset and ``i_clear`` clear the
valid bits, and nothing else does.

The pass starts in the cycle in which the last LLR of the candidate is
written. It first works out the combined set (the mask entries that are
valid and hold their named tag) and whether the keep writes, clearing the
keep entry's valid bit if it does. It then feeds the difference word of each
combined entry to ``rsl_pbch_code``, one a cycle, and stores the four code
words in flops. When every code word is in, it walks the 16 rows. Each row
takes one macro access a cycle: the reads of the combined entries in entry
order, then the write of the own row into the keep entry when the keep
writes. For a keep into entry 3 that combines entries 0 and 2, for example,
a row goes read 0, read 2, write 3, and the next row starts in the following
cycle. The own row is taken from the buffer at the row's first access, so
the keep always stores the burst's own LLRs.

Read data comes back one cycle after the read, and each entry row is added
to the row's running sum with its signs flipped where the code word is 1.
The first entry starts from the own row. The sum is 11 bits
(``HIST_SUM_W``), wide enough for five values of 127, and it is saturated to
±127 only once, as the finished row goes back into the buffer. The row
write uses a mux leg of its own on the buffer flops, ahead of the fill's
accumulate, so the fill path's last mux level is unchanged. The fill never
writes a buffer during its pass anyway.

At the end of the pass the keep entry, if written, becomes valid with the
keep tag. In the next cycle the buffer is full and the report is given for
one cycle (``o_hist_report_valid``). The report waits for that cycle
because the end of the pass depends on an abort in the same cycle, and no
port of rate recovery may follow an input combinationally. An abort of the
candidate's slot context during the pass stops it at once, and ``i_clear``
one cycle after it rises. Rate recovery frees
the buffer as for any abort, no report is given, and a keep entry that was
being written stays invalid, because its valid bit was cleared at the
start. Code words still in flight in ``rsl_pbch_code`` after a stop are
counted and dropped when they come out, so a following pass never takes one
of them.

While a pass runs, rate recovery takes no job header. History candidates
therefore pass one at a time in dispatch order, and every pass sees the
entries as the passes before it left them.

.. list-table:: Pass length in cycles, from the last LLR written to the
   report and the full flag, as ``rate_history`` prints them (``make test``)
   :header-rows: 1

   * - Combined entries
     - 0
     - 1
     - 2
     - 3
     - 4
   * - without a keep write
     - 3
     - 26
     - 43
     - 60
     - 77
   * - with a keep write
     - 20
     - 41
     - 58
     - 75
     -

Each row takes one cycle per access, so a pass of c combined entries that
keeps takes 16(c + 1) cycles of row accesses plus the code words and a few
cycles of pipeline. A keep into an entry that is already valid with its tag
writes nothing and costs nothing. For comparison, rate recovery of a PBCH
burst takes at least 54 beats.

.. list-table:: History ports of rate recovery and the core
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``o_hist_valid``
     - out
     - ``logic [HIST_ENTRIES-1:0]``
     - valid bit of each entry, for ``HIST_VALID``
   * - ``o_hist_report_valid``
     - out
     - logic
     - one-cycle pulse in the cycle after every completed pass, when the
       buffer shows full
   * - ``o_hist_report_tag``
     - out
     - ``dec_tag_t``
     - tag of the decode whose pass ended
   * - ``o_hist_report``
     - out
     - ``hist_report_t``
     - ``kept`` (the job's keep bit, since a completed pass with keep
       always leaves its entry valid with the keep tag) and
       ``combined_mask`` (the combined set)

``rsl_top`` connects the core's history ports to signals named
``pending_hist_*`` until the result writer and the host take them.

The history module's own ports, between it and rate recovery, are the
start with the job's ``hist`` request and tag, the abort of the pass, the
row whose own LLRs it wants (``o_own_row``, ``i_own_llr``), the finished
row (``o_row_valid``, ``o_row``, ``o_row_llr``), ``o_done``, and the valid
bits and report above.

``rate_history`` (with two more seeds) runs 89 steps from
``dv/unit/history/gen_cases.py`` through rate recovery and checks every
buffer, report and valid bit against the combining model
(``dv/model/pbch_combine.py``), with the real PBCH code unit in place. It
also checks that each report comes in the cycle its buffer shows full.
The steps cover entries
pinned at ±127 in three entry orders, invalid and mistagged entries, a keep
into an entry already held, aborts and soft resets in a pass, an abort of
the other slot context during a pass, and back-to-back candidates between
plain DCI and PBCH jobs.
