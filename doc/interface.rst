Interface specification
=======================

Realgar-SCL is driven by firmware through two rings in system memory. The
block reads descriptors from the job ring, takes descrambled LLRs from the
demodulator on two AXI4-Stream ports, decodes, and writes one record for
every admitted candidate into the result ring. UCI jobs are encoded and sent
on the uplink stream. Everything here is seen at the ports of ``rsl_top`` and
is enough to verify the block from. Types and offsets are those of
``rsl_pkg`` (``rtl/rsl_pkg.sv``) and of the C header ``sw/rsl_regs.h``.

The block has one clock, ``i_clk`` (384 MHz), and one synchronous active-low
reset, ``i_rst_n``. Multi-byte fields in memory are little-endian, and bit
``n`` of a 256-bit descriptor or record is bit ``n mod 8`` of byte
``n / 8``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_apb_paddr``
     - in
     - 12
     - byte address
   * - ``i_apb_pwdata``, ``i_apb_pstrb``, ``i_apb_pprot``
     - in
     - 32, 4, 3
     - write data, strobes (bytes with a low strobe keep their value),
       protection (ignored)
   * - ``o_apb_prdata``, ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - 32, 1, 1
     - read data, ready, error
   * - ``o_axi_aw*``, ``o_axi_w*``, ``i_axi_b*``, ``o_axi_ar*``,
       ``i_axi_r*``
     - mixed
     - data 128, address 40, ID 2
     - AXI4 master (``awid``, ``awaddr``, ``awlen``, ``awsize``,
       ``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``,
       ``bresp``, ``bvalid``, ``bready``, and the same for reads)
   * - ``i_demod0_tvalid``, ``o_demod0_tready``, ``i_demod0_tdata``,
       ``i_demod0_tuser``, ``i_demod0_tlast``
     - in/out
     - data 72, user 19
     - demodulator stream 0
   * - ``i_demod1_*``, ``o_demod1_tready``
     - in/out
     - as stream 0
     - demodulator stream 1
   * - ``o_uplink_tvalid``, ``i_uplink_tready``, ``o_uplink_tdata``,
       ``o_uplink_tuser``, ``o_uplink_tlast``
     - out/in
     - data 8, user 12
     - coded UCI bits
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

AXI4 master
-----------

All bursts are INCR with 16-byte beats (``AxSIZE`` = 4), ``AxCACHE`` = 0011
and ``AxPROT`` = 000. No burst crosses a 4 KB boundary.

.. list-table::
   :header-rows: 1

   * - Traffic
     - ID
     - Bursts
   * - Job ring reads
     - 0
     - 2 to 8 beats, one to four whole descriptors, never past the ring end;
       at most two bursts outstanding
   * - UCI payload reads
     - 1
     - up to 8 beats per read, one read for a one-segment job and two for a
       two-segment job (Uplink stream, below); a read is one burst, or two
       where it crosses a 4 KB boundary
   * - Result ring writes
     - 0
     - 2 beats per record, ``WSTRB`` all ones; responses in order; at most
       four records outstanding

Read data of one ID returns in order. A response of SLVERR or DECERR is an
error. A job ring read error halts the job ring (``STATUS.JOB_HALTED``):
the descriptors of the failed burst are not admitted, ``JOB_CONS`` stays at
the first of them, and no new read is requested until a soft reset. A read
requested up to the cycle of the error response is still issued, because
``ARVALID`` must stay high until ``ARREADY``, and its data is discarded. A
result write error halts the result ring (``STATUS.RES_HALTED``) in the same
way, ``RES_PROD`` stays at the failed record, and records back up. A payload
read error answers that UCI job with ``error`` and does not halt anything.
Each error also sets its ``ERR_CAUSE`` bit.

Rings
-----

A ring is a base address (32-byte aligned), a size in entries (2 to 65,535)
and a producer and a consumer index. The job ring is empty when ``JOB_PROD``
equals ``JOB_CONS``. The block reads descriptors in order from ``JOB_CONS``
and advances ``JOB_CONS`` once a descriptor's admission is certain, so
firmware may reuse that entry. The result ring is full when ``RES_PROD`` + 1 equals
``RES_CONS`` modulo the size, so it holds size - 1 records. ``RES_PROD``
advances only after the write response of the record, and the block never
writes a record while the ring is full. Indices wrap to 0 at the size.

The ring index of a descriptor is its entry number in the job ring. Every
record carries it, so each admitted descriptor can be matched with exactly
one record.

Descriptors
-----------

Descriptors are 32 bytes. Bits 3:0 hold the kind and bits 15:8 a firmware
tag, which the block copies into the record. Reserved bits should be zero
and are ignored.

.. list-table:: ``slot_open`` (kind 1)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:16
     - slot
     - slot number; its low 8 bits are the slot tag
   * - 63:32
     - deadline
     - cycles from admission until the slot expires
   * - 71:64
     - region mask
     - regions the slot holds
   * - 72
     - mode valid
     - 1 if bits 73 and 74 give the slot's modes, 0 if the slot takes them
       from ``CTRL``
   * - 73
     - fast nodes
     - fast node decoding, read only with mode valid set
   * - 74
     - adaptive list
     - adaptive list decoding, read only with mode valid set

.. list-table:: ``dci`` (kind 2)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 18:16
     - region
     - region of the candidate's units
   * - 31:24
     - first unit
     - unit index inside the region
   * - 36:32
     - AL
     - aggregation level, 1, 2, 4, 8 or 16 units
   * - 42:40
     - RNTI count
     - 1 to 4
   * - 58:48
     - E
     - number of coded bits, 0 for 108 x AL
   * - 71:64, 79:72
     - A0, A1
     - payload sizes as transmitted, 1 to 140; A1 = 0 for a single size
   * - 80
     - link
     - the candidate is a repetition linked to a partner
   * - 83:81, 95:88
     - link region, link unit
     - the partner's first unit
   * - 143:128 to 191:176
     - RNTI 0 to 3
     - RNTIs, in slot order

.. list-table:: ``pbch`` (kind 3), ``uci`` (kind 4) and ``slot_close`` (kind 5)
   :header-rows: 1

   * - Kind
     - Bits
     - Field
   * - ``pbch``
     - 18:16, 31:24
     - region and first unit of its 8 units (A = 32, E = 864)
   * - ``pbch``
     - 32, 34:33, 47:40
     - keep, keep entry (0 to 3) and the burst tag the entry is to hold
       (PBCH soft combining, below)
   * - ``pbch``
     - 51:48
     - combine mask, bit k naming history entry k
   * - ``pbch``
     - 52, 53, 54
     - SFN check, and the expected a''(6) and a''(24)
   * - ``pbch``
     - 71:64 to 95:88
     - tag that the difference word of entry 0 to 3 was computed against
   * - ``pbch``
     - 159:128 to 255:224
     - difference word of entry 0 to 3, d(i) in bit i of the word
   * - ``uci``
     - 74:64, 94:80, 167:128
     - A (12 to 1,706), E (up to 16,385), 16-byte aligned payload address
   * - ``slot_close``
     - 31:16
     - slot number (informative)

A is the payload size as transmitted. DCI formats under 12 bits are padded
to 12 by the sender (TS 38.212 section 7.3.1), so firmware passes 12 for
them. The block decodes any A from 1 to 140 as given, so a generic polar
frame with A of 8 or less and E of 32 or less uses N = 32.

A candidate is one ``dci`` or ``pbch`` descriptor. Each of its payload sizes
is one decode, and a candidate whose A1 equals A0 has one decode. A ``uci`` descriptor is not a candidate and ``slot_done`` does
not count it. The UCI payload is read from memory with bit a(k) in bit k mod
8 of byte k / 8.

Admission and errors
--------------------

Descriptors are admitted in ring order into a 64-entry candidate table. A
``dci`` or ``pbch`` that goes to decoding takes an entry from its admission
until its record is taken for writing to the result ring, which is before
the write response. A ``uci`` job takes an entry from its admission until
the UCI encoder starts it. A descriptor that is answered at once (``error``
at admission, ``late`` for an expired slot, a refused ``uci``) takes none,
and neither do ``slot_open`` and ``slot_close``. ``STATUS`` bits 14:8 read
the entries in use. The reader stops before a descriptor it cannot admit
and waits:

- the descriptor is a ``dci``, ``pbch``, ``uci`` or of an unknown kind and
  all 64 entries are in use, also when it would be answered at once
- the descriptor would be answered at once and four records without an
  entry (answered at once, or ``slot_done``) wait in the result writer's
  queue, which does not count the record the writer holds while the result
  ring is full (with a full ring of size 4, for example, three records are
  in the ring, one is held and four wait, so the reader stops before the
  ninth such descriptor)
- the descriptor is a ``slot_open`` and two slots are open
- the descriptor is a ``slot_open`` whose region mask overlaps a region held
  by the other open slot (it waits for that slot's ``slot_done``)

The current slot is the slot of the latest admitted ``slot_open`` that has
no ``slot_close`` yet. A ``dci`` or ``pbch`` belongs to the current slot. A
candidate is admitted and answered with ``error`` at once when any of these
holds, and it still counts in its slot's ``slot_done``:

- its region, or its partner's region, is not held by the current slot
- AL is not 1, 2, 4, 8 or 16, or first unit + AL (8 for PBCH) exceeds the
  region's unit count, for the candidate or its partner
- the RNTI count is not 1 to 4, A0 is not 1 to 140, or A1 exceeds 140
- for a size A and the effective E (E, or 108 x AL when E is 0), A + 24 > E
  or E > 108 x AL
- it is a ``pbch`` with keep set whose keep entry is in its own combine
  mask

Firmware must keep every unit of a candidate and of its partner below unit
256 of its region, because ``TUSER`` carries an 8-bit unit. Admission
checks only the region's count, which can be up to 336, so a candidate
that reaches unit 256 is admitted and never becomes ready. For example, a
candidate at unit 250 with AL 16 in a region of 300 units reports ``late``
at its slot's deadline, and its slot holds its regions until then.

A ``dci`` or ``pbch`` with no current slot, and a descriptor of an unknown
kind, is answered with an ``error`` record with slot 0 that no ``slot_done``
counts. The record of an unknown kind carries RNTI 0 and A = 0. A
malformed candidate of an expired slot gets ``error``, not ``late``. A ``slot_close`` with no current slot is ignored. A ``slot_open`` while
the current slot has no ``slot_close`` closes that slot first, as its
``slot_close`` would, before the ``slot_open`` itself is admitted or waits, and sets ``ERR_CAUSE.BAD_DESC``. That slot's
``slot_done`` then carries the ring index and tag of the ``slot_open``. A ``uci`` job is
answered with ``error`` when A is outside 12 to 1,706 or the address is not
16-byte aligned. A one-segment job (Uplink stream, below) is also answered
with ``error`` when E exceeds 8,192 or E is less than A plus its CRC length
(plus the three parity-check bits where A is 19 or less). A two-segment job
is answered with ``error`` when E_r exceeds 8,192 (E above 16,385) or E_r is
less than K_r. Every such error also sets ``ERR_CAUSE.BAD_DESC``. For
example, A = 1,706 needs E of at least 1,728, and A = 360 with E = 1,088 is
sent as two segments of K_r = 191 and E_r = 544.

Deduplication and RNTIs
-----------------------

Each decode of a new candidate is compared with every decode of the same
slot that has not been dispatched. Two decodes match when region, first
unit, AL, effective E, A, kind and the partner (link, region and unit) are
equal. The new decode tries the oldest match only. It attaches to that
decode, whose RNTI set grows by the candidate's RNTIs that it lacks, as long
as the union stays within four; otherwise the candidate gets a decode of its
own. A decode that has been dispatched takes no new candidates, so sharing
is complete only when the decodes wait for ``slot_close`` (see below).
``CNT_SHARED`` counts a candidate once if any of its sizes attached. A decode has
one winner over its whole RNTI set (see the Decoding rules page, CRC, RNTI
and the winner), so two candidates that share a decode see the same winner.

Each candidate's record reports its best outcome over its sizes and RNTIs:
an ``ok`` with the smallest metric, then the first size, then the lowest
RNTI slot of the candidate. A candidate with no ``ok`` gets ``nodci`` with
RNTI 0 of the candidate and size A0, and ``late`` and ``error`` records
carry the same.

Dispatch, deadline and records
------------------------------

A decode starts when the sequencer dispatches it to LLR gather. It can
start once every unit of its candidate (AL units, or 8 for PBCH) and of the
partner of a linked candidate holds valid data of its slot, and its slot's
``slot_close`` has been admitted or the reader cannot admit its next
descriptor (table full, a third slot, a held region or a halted ring). A
decode waits for all these units whatever E is, so firmware must send
every CCE of a candidate even when E is below 108 x AL. The sequencer
learns that the units are valid from range checks it
sends one a cycle in a sweep over the candidate table, so a decode is seen
ready at most 128 cycles after the last of its units became valid (or after
its admission, if that is later). Among the decodes seen ready, the oldest
slot starts first, then admission order, first size before second. Decodes
whose units arrive while their slot can already start therefore have no
fixed order, and a younger decode can start ahead of an older one whose
units became valid first but were not yet seen. Once a decode is seen, no
younger decode is picked ahead of it. Decodes whose units were valid 128
cycles before their slot became eligible start in admission order, which is
the normal case because the units arrive before ``slot_close``. Early
termination (``CTRL.EARLY_TERM``) is sampled when a decode starts.

The two decoding modes, fast nodes and adaptive list (see the Decoding
rules page), belong to the slot, so there are four combinations. Both are
latched when the slot's ``slot_open`` is admitted. A ``slot_open`` with
mode valid set gives both modes itself, and ``CTRL.FAST_NODES`` and
``CTRL.ADAPTIVE_LIST`` are ignored for that slot. With mode valid clear,
the slot takes the two ``CTRL`` bits as they are in the cycle its
``slot_open`` is admitted. Every decode of the slot runs in the slot's
modes, and every ``result`` and ``slot_done`` record of the slot carries
both, ``late`` and ``error`` records included. A decode is shared only
within its slot, so a shared decode has one pair of modes. A record with no
slot (slot 0) carries 0 for both.

A ``CTRL`` write therefore applies to the slots with mode valid clear whose
``slot_open`` is admitted after the write, and never to a slot that is
already open. Firmware cannot see when a ``slot_open`` waiting in the ring
is admitted, because it waits while two slots are open or while the other
slot holds one of its regions. It sets mode valid when the slot's modes
must not depend on that timing. For example, slots A and B are open with
fast nodes on, ``slot_open`` C waits in the ring, and firmware clears
``CTRL.FAST_NODES``. A and B keep fast nodes in all their records. If C
has mode valid clear, C decodes without fast nodes when it is admitted
after the write, and with them when it was admitted before. If C has mode
valid set, C takes its own bits 73 and 74 whenever it is admitted.

With both modes off, every decode's metric and outcome are those of the
standard list-8 decoder. With adaptive list off, every outcome's list size
is 8.

The deadline counter of a slot starts at its ``slot_open`` admission and
counts down every cycle. The slot expires D + 1 cycles after the admission
of a ``slot_open`` with deadline D, so a deadline of 0 expires in the next
cycle. Every
candidate of the slot without a record then gets one: ``ok`` if one of its
finished decodes passed for one of its RNTIs, ``late`` otherwise. A decode
outcome that the sequencer accepts in the cycle of expiry or earlier counts
as finished, and any later outcome of that slot is discarded. The sequencer
accepts an outcome at the earliest one cycle after it was presented, takes
one outcome at a time and holds the next one back while the previous
outcome is merged into its candidates, so an outcome presented shortly
before expiry can still miss it. Candidates
admitted to an expired slot get ``late`` at once. No candidate ever gets two
records.

Records are written in the order their candidates complete. The
``slot_done`` record of a slot follows the last record of its candidates
and comes only after its ``slot_close`` has been admitted. Both slots'
records may interleave.

Adaptive list decoding
----------------------

In a slot with adaptive list on, each decode first runs with a list of two.
When that first pass ends with a winner that is alive for at least one of
the decode's RNTI slots, its outcome is the decode's outcome, with list
size 2. Otherwise the decode runs again from the same LLRs with the full
list of eight, and that second pass decides the outcome (``ok`` or
``nodci``) with list size 8. The Decoding rules page, Adaptive list, gives
both passes bit for bit. Each decode still hands exactly one outcome to
the sequencer, so deduplication, RNTI sets, merging and the choice of a
candidate's best outcome are those of the sections above. At the ports the
mode shows as follows:

- The ``result`` record's list size is that of the pass that decided the
  reported ``ok`` outcome: 2 for a first pass, 8 for a second pass or a
  slot without the mode. ``nodci``, ``late`` and ``error`` records carry 8.
  A candidate with two sizes reports the list size of the outcome it
  reports, so its two decodes may have used different passes.
- The cycles field counts from the first decode start to the record, so it
  includes both passes of every decode that took two.
- A first pass stops as soon as no active path is alive for any RNTI slot,
  whatever ``CTRL.EARLY_TERM`` says. This changes cycles only. ``CTRL.EARLY_TERM``
  governs second passes as it governs every decode outside the mode.
- A decode is finished only when the pass that decides it has handed over
  its outcome. When the deadline expires in either pass, the decode has no
  outcome, and a candidate with no other finished ``ok`` reports ``late``.
- ``CNT_SECOND`` counts second passes as they start, including those that a
  deadline later cuts short. ``CNT_DECODES`` counts each decode once,
  whichever pass decides it.

The decoder prepares the next decode while both of its frames are busy, in
one of three mother-code buffers, and a frame keeps its buffer through a
first pass because the second pass reads it again. A decode is dispatched
once a buffer is free. Because there are three, decodes can be dispatched
earlier than with two buffers in every mode, adaptive or not. This matters
only where sharing already depends on dispatch timing, that is for a
decode dispatched before its slot's ``slot_close`` because the reader
cannot admit its next descriptor. An identical candidate admitted after
that dispatch gets a decode of its own. It may then get one where a
decoder with two buffers would have let it share, and the two decodes name
their winners over their own RNTI sets.

PBCH soft combining
-------------------

The block keeps a history of four entries, each holding the mother-code
LLRs of one earlier PBCH burst with a valid bit and an 8-bit burst tag
chosen by firmware. A ``pbch`` descriptor can keep its own burst in an
entry, combine up to four entries with its own LLRs before decoding, and
check the two SFN bits that its hypothesis assumes. The Decoding rules
page, PBCH soft combining, gives the difference code word, the sum and the
SFN check bit for bit. A ``pbch`` with keep, combine mask and SFN check all
clear is decoded and reported exactly as without this feature.

A ``pbch`` with keep set or a nonzero combine mask is a history candidate.
For each of them:

- The candidate never shares a decode, and neither does a ``pbch`` with
  the SFN check set.
- History candidates start in admission order over both open slots. One is
  not dispatched while an older history candidate, of either slot, has been
  neither dispatched nor answered. Its history pass therefore sees every
  entry as every older history candidate left it.
- After rate recovery, a pass over the mother-code buffer runs before the
  decode. The combined set is the combine mask reduced to the entries that
  are valid and hold the tag the descriptor names for them when the pass
  starts. An entry named but invalid or holding another tag is skipped.
- A keep into an entry that is valid with the keep's tag writes nothing.
  Otherwise the entry's valid bit is cleared when the pass starts, the
  burst's own (uncombined) LLRs are written to it, and it becomes valid with
  the keep's tag when the pass ends.
- An abort, a deadline expiry or a soft reset during the pass stops it and
  leaves an entry that was being written invalid. A candidate answered
  without a pass (``error`` at admission, ``late`` before dispatch) changes
  no entry. An expiry can stop the pass of a dispatched candidate
  only after a few cycles, when the slot's abort arrives, so the keep entry
  of a ``late`` keep may or may not have been cleared.
- The decode then runs in the slot's modes on the combined buffer, and an
  adaptive second pass reads the combined buffer again.

A tag names one burst. Every hypothesis that keeps a burst keeps it under
the same tag, and firmware gives a new burst a tag that no entry still
holds and no waiting candidate names. The skip rule for a keep into an
entry already valid with its tag relies on this, and the block does not
check it.

With the SFN check set, a path whose decided a''(6) or a''(24) differs from
the descriptor's expected bit is no longer alive, as a path that fails an
RNTI. With early termination on, a decode stops once no path is alive, as
usual.

The ``result`` record of a ``pbch`` gives, in ``ok`` and ``nodci`` records,
the keep entry (the descriptor's, when keep is set), the kept bit and the
combined mask that its pass used. Kept is 1 when the keep entry was valid
with the keep's tag at the end of the candidate's pass. ``late`` and
``error`` records carry 0 in all three fields, even where a pass ran
before an expiry. ``HIST_VALID`` shows the four valid bits, and no
register writes them. Reset and soft reset clear them.

Records
-------

Records are 32 bytes with the kind in bits 3:0 and the status in bits 7:4
(0 ``ok``, 1 ``nodci``, 2 ``late``, 3 ``error``).

.. list-table:: ``result`` (kind 1)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:8
     - tag
     - descriptor's tag
   * - 31:16
     - slot
     - slot number
   * - 47:32
     - ring index
     - descriptor's entry in the job ring
   * - 63:48
     - RNTI
     - RNTI of the reported outcome (0 for PBCH)
   * - 71:64
     - A
     - payload size of the reported outcome
   * - 81:72
     - metric
     - winner's path metric for ``ok``, otherwise 0
   * - 82
     - fast nodes
     - 1 if the slot decodes with fast nodes
   * - 83
     - adaptive list
     - 1 if the slot decodes with adaptive list
   * - 87:84
     - list size
     - list size of the pass that decided the reported ``ok`` (2 or 8),
       8 for ``nodci``, ``late`` and ``error``
   * - 111:88
     - cycles
     - from the candidate's first decode start to the cycle its record is
       formatted, saturating at 2^24 - 1 (an interval over 2^32 cycles is
       reported modulo 2^32); 0 if no decode started
   * - 255:112
     - payload
     - a(k) in bit 112 + k for ``ok``, otherwise 0. For ``pbch`` (A = 32)
       bits 255:144 hold the fields below
   * - 145:144
     - keep entry
     - ``pbch`` only: the descriptor's keep entry when keep is set, 0
       otherwise, in ``ok`` and ``nodci`` records
   * - 146
     - kept
     - ``pbch`` only: the keep entry was valid with its tag at the end of the
       pass, in ``ok`` and ``nodci`` records
   * - 151:148
     - combined mask
     - ``pbch`` only: the entries that the pass combined, in ``ok`` and
       ``nodci`` records

.. list-table:: ``slot_done`` (kind 2) and ``uci_done`` (kind 3)
   :header-rows: 1

   * - Kind
     - Bits
     - Field
   * - ``slot_done``
     - 15:8, 31:16, 47:32
     - tag, slot and ring index, status 0. Tag and ring index are those of
       its ``slot_close``, or of the ``slot_open`` that closed the slot, and
       the slot is the number in the slot's own ``slot_open``
   * - ``slot_done``
     - 48, 49
     - fast nodes and adaptive list of the slot, as in its result records
   * - ``slot_done``
     - 71:64, 79:72, 87:80, 95:88
     - counts of ``ok``, ``nodci``, ``late`` and ``error`` records,
       saturating at 255
   * - ``uci_done``
     - 7:4, 15:8, 47:32, 111:88
     - status (``ok`` or ``error``), tag, ring index, cycles from admission
       to the hand-off of the record

Demodulator streams
-------------------

A packet carries one unit (one CCE) of 108 LLRs in 9 beats of 12. LLR i of
a beat is in ``TDATA`` bits 6i+5:6i, two's complement, and beat b carries
LLRs 12b to 12b+11. ``TLAST`` marks the 9th beat. ``TUSER`` holds the
region (bits 2:0), the unit inside the region (bits 10:3) and the slot tag
(bits 18:11), and is taken from the first beat.

The LLR buffer holds 336 units. Each region register maps a region to a base
buffer unit and a unit count. Each buffer unit has a valid bit, the slot tag
of its data and the region it was written through. A slot holds the
regions of its ``slot_open`` from admission until its ``slot_done``. A packet for unit u of region r with tag t
is stored and its unit marked valid when u is below the region's count, the
packet is exactly 9 beats long, and either

- region r is held by an open slot with tag t and the unit is not valid, or
- region r is free and the unit is not valid or holds an older tag (t minus
  the unit's tag, modulo 256, is 1 to 127).

Every other packet is dropped, its beats are still accepted, and
``ERR_CAUSE.STREAMn_DROP`` and ``CNT_DROPPED`` record it. A packet that
fails the first check is never written. When a slot opens, valid units of
its regions with another tag are invalidated. When its ``slot_done`` record
is taken for writing to the result ring, every unit of its regions is
invalidated and the regions are free. This happens before the write
response, and also when that write then fails. So late packets of an old
slot can never be read as data of a newer one, and early packets of the
next slot are kept if their region is free. A packet in flight when its
region is released passes the checks on both sides of the release if it
carries the releasing slot's tag, so it is stored. A packet in flight when a
slot with another tag takes its region is dropped and counted.

A write that changes ``REGION`` r invalidates every unit written through
region r, whatever its tag, and a packet for region r that is in progress
when the write completes is dropped and counted. Packets whose first beat
is taken after the write use the new base. A packet is stored a few cycles
after its ``TLAST``, so one that ends just before the write can be dropped
as well. Either way, no data written through the old mapping is ever read.
A write of the value the register already holds changes nothing. For
example, with ``REGION0`` at base 0 and a packet stored for region 0 unit
0, moving ``REGION0`` to base 100 and ``REGION1`` to base 0 leaves buffer
unit 0 invalid, so a later packet for region 1 unit 0 is stored there.

Both ports take one beat per cycle unless both address the same SRAM bank
in one cycle, when stream 0 goes first and stream 1 waits. A gather read
that has waited two cycles for its bank goes first in the next cycle, and
the streams wait instead. Two packets for one unit at once: the one whose
first beat passes the checks above first is stored, and the other is
dropped (stream 0 first within one cycle). A packet that fails the checks
never holds the unit. A packet right behind a stored one for the same unit
is dropped, because the unit is valid by then.

Uplink stream
-------------

A UCI job produces ceil(E/8) beats. Coded bit f(j) is in bit j mod 8 of beat
j / 8. A job is sent as one code block or, where TS 38.212 section
6.3.1.2.1 segments it, as two:

- A job has two segments when A is 1,013 or more, or when A is 360 or more
  and E is 1,088 or more. Otherwise it has one.
- A' is A rounded up to even, and F = A' - A is 0 or 1. Segment 0 holds F
  zero filler bits followed by a(0) to a(s - 1), with s = A'/2 - F, and
  segment 1 holds a(s) to a(A - 1). Each segment is A'/2 bits and gets its
  own CRC11, so K_r = A'/2 + 11 (191 to 864). There are no parity-check
  bits.
- Both segments are encoded with E_r = floor(E/2), so they have the same N,
  frozen set and bit selection, and each is rate matched and coded-bit
  interleaved over its own E_r bits.
- f(0) to f(E_r - 1) are segment 0's rate-matched bits, f(E_r) to
  f(2E_r - 1) segment 1's, and for odd E the last bit f(E - 1) is 0.

For example, A = 1,013 and E = 2,001 give A' = 1,014, F = 1, s = 506,
K_r = 518 and E_r = 1,000. Segment 0 is a zero followed by a(0) to a(505),
and the packet's last bit, f(2,000), is 0.

A one-segment job reads ceil(A/128) beats from the descriptor's address. A
two-segment job makes two reads, segment 0's first: ceil(s/128) beats from
the address, and then the beats from floor(s/128) to floor((A - 1)/128),
starting at the address plus 16 x floor(s/128). The beat that holds a(s - 1)
and a(s) is read by both when s is not a multiple of 128. In the example
above, a payload at 0x1000 is read as 4 beats from 0x1000 and then 5 beats
from 0x1030. ``TUSER`` holds the job's tag (bits 7:0) and the number of valid bits
of the beat (bits 11:8, 8 except possibly on the last beat). ``TLAST`` marks
the job's last beat. Unused bits of the last beat are 0. Beats of one job
are contiguous, and jobs leave in admission order.

``TLAST`` is set on the job's last beat only, also for two segments, and a
two-segment job's beats follow each other at one a cycle while ``TREADY``
is high, across the segment boundary too.

A job's ``uci_done`` reports ``ok`` once its ``TLAST`` has been taken, so
its cycles field includes the whole stream. A job whose payload read ends
with an error response on any beat sends nothing and reports ``error``.
For a two-segment job this holds for a beat of either read, so its packet
is either sent whole or not at all, and every job gets exactly one
``uci_done``.
``uci_done`` records keep admission order among UCI jobs that pass the
admission checks. The encoding itself is specified in the UCI encoder
page.

Registers
---------

Registers are 32 bits wide. An access to an unmapped address completes with
``PSLVERR``, and a read of it returns 0. ``PADDR[1:0]`` is ignored, so a
read of 0x001 returns ``ID`` and a write to 0x011 writes ``IRQ_ENABLE``.
Writes to read-only fields are ignored. Status bits marked W1C clear where
a 1 is written. If the hardware sets a bit in the cycle firmware clears it,
the bit stays set.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5253_4C01
     - block identification
   * - 0x004
     - ``CTRL``
     - RW
     - 0x8
     - 0 ``ENABLE``: the job ring is read (clearing it stops new reads,
       and the descriptors already requested, up to eight, are still read
       and admitted); 1 ``EARLY_TERM``; 2
       ``SOFT_RESET``: write 1 to start, reads 1 until it completes; 3
       ``FAST_NODES`` and 4 ``ADAPTIVE_LIST``: modes of the slots admitted
       from now on with mode valid clear
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - 0 ``BUSY``; 1 ``SOFT_RESET_BUSY``; 2 ``JOB_HALTED``; 3
       ``RES_HALTED``; 14:8 table entries in use; 17:16 open slots
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 result record written; 1 ``slot_done`` written; 2 an
       ``ERR_CAUSE`` bit was set; 3 ``uci_done`` written
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enables of the ``IRQ_STATUS`` bits
   * - 0x014
     - ``ERR_CAUSE``
     - W1C
     - 0
     - 0 job read error; 1 result write error; 2 payload read error; 3
       stream 0 packet dropped; 4 stream 1 packet dropped; 5 bad
       descriptor
   * - 0x020, 0x024
     - ``JOB_BASE_LO``, ``JOB_BASE_HI``
     - RW
     - 0
     - job ring address bits 31:5 (bits 4:0 read 0) and 39:32
   * - 0x028
     - ``JOB_SIZE``
     - RW
     - 0
     - 15:0 entries
   * - 0x02C
     - ``JOB_PROD``
     - RW
     - 0
     - 15:0 written by firmware
   * - 0x030
     - ``JOB_CONS``
     - RO
     - 0
     - 15:0 next descriptor to admit
   * - 0x040 to 0x050
     - ``RES_BASE_LO``, ``RES_BASE_HI``, ``RES_SIZE``, ``RES_PROD`` (RO),
       ``RES_CONS``
     - as the job ring
     - 0
     - result ring, ``RES_CONS`` written by firmware
   * - 0x080 + 4r
     - ``REGION`` r (r = 0 to 7)
     - RW
     - 0
     - 8:0 base unit, 24:16 unit count
   * - 0x100 to 0x10C
     - ``CNT_DECODES``, ``CNT_SHARED``, ``CNT_LATE``, ``CNT_DROPPED``
     - RO
     - 0
     - decodes started, candidates attached to an existing decode,
       ``late`` records, dropped packets; each wraps
   * - 0x110
     - ``CNT_SECOND``
     - RO
     - 0
     - second passes started by adaptive decodes; wraps
   * - 0x114
     - ``HIST_VALID``
     - RO
     - 0
     - 3:0 valid bits of the PBCH history entries

Ring bases, sizes and region registers are written while ``CTRL.ENABLE`` is
0 and ``STATUS.BUSY`` is 0, and writes to them at other times are ignored.
A ``REGION`` write whose base plus count exceeds 336 is also ignored. A
``REGION`` write that changes the register drops the LLRs stored through
that region (see Demodulator streams).
Regions must not overlap, or decodes may read another region's LLRs. A write of a producer or
consumer index at or above the ring size is ignored. A ring's base or size
is changed only while its indices are 0, that is after a reset or a soft
reset, because the indices are not moved by the change. ``o_irq`` is the OR of
``IRQ_STATUS`` and ``IRQ_ENABLE`` bit by bit.

Reset and soft reset
--------------------

From the first rising clock edge at which ``i_rst_n`` is low until the
first edge at which it is high again, no port accepts a transfer: ``PREADY``, every ``TREADY``, ``AWVALID``, ``WVALID`` and
``ARVALID``, ``o_uplink_tvalid`` and ``o_irq`` are low. Every register returns to its reset
value, and all job state is cleared. An uplink packet in flight ends
without ``TLAST``, so the uplink chain, which shares the reset, must drop
the partial packet.

Writing 1 to ``CTRL.SOFT_RESET`` starts a soft reset, which clears the job
state and keeps the configuration. The block stops fetching descriptors,
aborts all decodes, lets an uplink packet that has started run to its
``TLAST`` (the uplink chain is not reset with the block, so a cut packet
would join the next job's bytes), and waits for every outstanding AXI
response (read data is discarded, and records not yet issued are dropped).
It then clears the candidate table, the open slots, the LLR buffer's valid
bits, the PBCH history's valid bits, the rings' producer and consumer
indices, the halts, ``IRQ_STATUS``,
``ERR_CAUSE`` and the counters, and ``SOFT_RESET`` reads 0 again. ``CTRL``'s
other bits, ``IRQ_ENABLE``, ring bases and sizes and the region registers
keep their values. During a soft reset the demodulator ports hold ``TREADY``
low, and APB accesses work as usual. Every unit takes the soft reset through a register of its
own, so the units enter and leave it together, one cycle after the host,
and the host looks for drained units only from the cycle after they have
entered it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Both demodulator ports address one SRAM bank
     - stream 0 first, stream 1 waits; a gather read waits at most two
       cycles, then goes first
   * - A packet for a unit that a decode reads
     - cannot happen: a decode reads only valid units of a held region,
       and such a packet is dropped
   * - Two packets for one unit at once
     - the first to pass the first-beat checks is stored and holds the unit
       until its last beat, even if it is then dropped for its length, and
       the other is dropped. A packet for the unit on the other stream is
       dropped when its first beat is taken after the holder's first beat,
       up to and including the cycle after the holder's last beat. Every
       cycle in which the holder's last beats wait (for a bank or a gather
       read) adds one. On the holder's own stream the unit is free from the
       cycle after the last beat, so a packet right behind is checked as
       usual
   * - An outcome presented in the cycle of its slot's expiry, or shortly
       before it
     - counts as finished only if the sequencer accepts it by the expiry
       cycle, which is one cycle after it was presented at the earliest, so
       one presented in the expiry cycle itself never counts
   * - A full result ring
     - records wait; deadlines keep counting, and a candidate whose record
       waits is not late, but the table can fill with waiting records, so
       candidates not yet admitted can become late
   * - A ``slot_open`` naming a region of the other open slot
     - waits for that slot's ``slot_done``
   * - A ``CTRL`` mode write and the admission of a ``slot_open`` with mode
       valid clear
     - the slot takes the ``CTRL`` bits held in its admission cycle, so a
       write whose access phase ends in that cycle applies to later slots only
   * - A candidate identical to one whose decode was dispatched before
       ``slot_close``
     - it gets a decode of its own; whether the first decode had been
       dispatched depends on a free mother-code buffer
   * - Firmware writes ``JOB_PROD`` while the reader compares it
     - the new value is seen one cycle later
   * - A W1C write in the cycle hardware sets the bit
     - the bit stays set
   * - History candidates of both open slots
     - they start in admission order, so each pass sees the entries as
       every older history candidate's pass left them
   * - A keep into an entry that is valid with the keep's tag
     - nothing is written and the entry stays valid; the record's kept bit
       is 1
   * - A combine naming an entry that is invalid or holds another tag
     - the entry is skipped and left out of the record's combined mask
   * - An expiry of a history candidate before its dispatch
     - no entry changes
   * - An expiry of a dispatched history candidate before its pass starts
     - the candidate reports ``late`` at once, but its pass can still start
       in the few cycles before the slot's abort reaches rate recovery, and
       then leaves a keep entry that it was to write invalid. Firmware
       therefore treats the keep entry of any ``late`` keep as possibly
       invalid. Tags keep every combine correct either way
   * - An abort, expiry or soft reset during a pass
     - the pass stops, and an entry it was writing is left invalid (a keep
       that writes nothing leaves its entry as it was); a soft reset then
       clears every valid bit
   * - A hard reset during a pass
     - every valid bit is cleared
   * - The two payload reads of a two-segment job
     - segment 0's read is issued first, and segment 1's only after segment
       0's last beat has returned; the beat that holds a(s - 1) and a(s) can
       be read by both
   * - A payload read error in segment 1 after segment 0 is encoded
     - nothing of the job is sent, and its one ``uci_done`` reports
       ``error`` in its place among the UCI completions
   * - A soft reset between the two segments of a job
     - a job that has sent no beat is dropped with both segments and gets
       no ``uci_done``; a packet whose first beat is out runs to its
       ``TLAST`` across the boundary
