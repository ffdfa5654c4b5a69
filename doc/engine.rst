SC tree engine
==============

The engine (``rsl_sc_engine``) decodes up to two decodes at once, one in each
frame context. Every context walks the SC tree of its own code with its own
traversal controller (``rsl_sc_frame``) and its own path memory
(``rsl_path_mem``). The PE groups, the leaf unit and the metric sorter are
shared, and each serves one frame per cycle. The CRC unit has a queue and an
apply stage for each frame, so it serves both in every cycle. Eight lanes,
one per path, work side by side in every unit, so one operation computes a
row of a node for all active paths of a frame. The arithmetic follows the Decoding
rules page bit for bit.

Units
-----

A group serves one parent stage and writes the child node one stage below it.

.. list-table::
   :header-rows: 1

   * - Unit
     - PEs per lane
     - Parent stage
     - Rows per operation
   * - group A
     - 32
     - 9, 8, 7, 6
     - 8, 4, 2, 1
   * - group B
     - 16
     - 5
     - 1
   * - group C
     - 8
     - 4
     - 1
   * - group D
     - 4
     - 3
     - 1
   * - group E
     - 2
     - 2
     - 1
   * - leaf unit
     - 2
     - 1
     - 1

The group of the code's top stage reads the mother-code buffer instead of the
path memory, so an N = 32 code starts at group B and never uses group A. The
leaf unit turns the two LLRs of a stage-1 node into the first bit's LLR
(F) and the second bit's LLR for both values of the first bit (G with 0 and
with 1). The first bit's decision later picks one of the two per path.

Two fetch flags keep a computed row out of the path memory. With
``i_rate0`` the row belongs to a rate-0 or repetition node. The group then
sums, per lane and over the row, the magnitudes of the negative LLRs
(``o_penalty``) and of the positive ones (``o_penalty_pos``), both in
``PENALTY_W`` bits and both two cycles after the compute cycle with the same
valid, frame, first-row and last-row flags. The frame adds up these row sums
over every row of the node, so a repetition node can be decoded at any stage
from 2 up, including the multi-row nodes of group A. With ``i_node`` the row
belongs to a rate-1 or SPC node of child stage 2 to 4, which only groups B, C
and D produce. The row is shown on ``o_data`` with ``o_node_valid`` and
``o_frame`` in the compute cycle, and the node unit registers it there.

Schedule of one frame
---------------------

Every group is a two-stage pipeline. In the fetch cycle the controller's
pointers select the parent's buffers, the crossbar brings each lane its row,
and the group registers it. In the next cycle the group computes F or G and
writes the row into the child's buffers. A dependent operation therefore
issues two cycles after the previous one, and an operation of R rows issues
one row a cycle and lets the next one follow R + 1 cycles after its first
row. The controller of a decode with N = 512 issues the root's F in 8 rows,
then stage 8's F in 4 rows, and so on down to group E, which writes a stage-1
node two cycles later.

A leaf pair starts with the leaf unit's fetch (cycle 0) and compute
(cycle 1). Each bit is then either a frozen bit, which updates the metrics in
the frame's own normaliser in one cycle, or an information bit, which goes
to the sorter and comes back two cycles later. When the first bit comes back
from the sorter and the second is also an information bit, the second sort
is requested in the same cycle from the sorter's outputs. The node then
completes, its partial sums move up the tree, and the next operation (a G
further up) is fetched in the same cycle, with the survivor map applied to
the pointers inside that fetch.

.. list-table::
   :header-rows: 1

   * - Leaf pair (first, second)
     - Cycles from leaf fetch to the next fetch
   * - frozen, frozen
     - 3
   * - frozen, information
     - 5
   * - information, frozen
     - 5
   * - information, information
     - 6

For example, a pair of information bits fetched in cycle 100 computes in
cycle 101, sorts its first bit in cycle 102, gets the survivors and sorts the
second bit in cycle 104, and fetches the next G in cycle 106 while the
second sort's survivors are written into the pointers and partial sums.

A chained sort takes nothing from its frame in the cycle it issues. With the
first sort's request the frame also hands the sorter the second bit's cost
and charged bit of every candidate (candidate 2p + b gets the magnitude of path p's G for a
first bit b, charged against its sign). The sorter picks these by rank beside
the metrics and registers the survivors' values (``o_next_cost``), so the
second sort's metrics and costs are the sorter's own output flops. Whether a result starts a chained sort is a flop
of the frame too, set while it waits for a first bit whose second bit is an
information bit.

A rate-0 node (all leaves frozen, stage 2 or higher) is computed by the
operation that produces it but is not written and not descended. Its group
forms the magnitudes of the row's negative LLRs in one cycle and sums them per
lane in a balanced tree in the next. The frame adds each row's sums straight
onto the path metrics, finds the best total over the two cycles after the
last row (pairs of paths first), and settles the metrics in the third. The
next operation issues right after the rate-0 node's last row, because nothing
reads that node. Metric users (a frozen bit, a sort, the final winner) wait
until the node has settled, and so does the first row sum of a following
rate-0 node, which is why a rate-0 node is not issued before the rows of the
previous one are back.

The frozen update fits in one cycle because the best active metric is always
0 after every update. The best total is therefore at most 127 and is found on
8-bit sums. The search does not wait for those sums, though. It orders each
pair of paths by the sign of one difference of four terms (the two metrics
and the two costs), which synthesis builds as a single adder tree, and a
metric above 127 puts its path last. Beside the search, we form the low byte
of every path's total less each candidate's 8-bit sum, and the search's
one-hot result picks one of these 9-bit differences for each path. Its borrow
then picks the upper bits of the total or those bits less one, both also
formed beside the search. For example, with totals 3, 40 and 300 and the first
path best, the third path's low byte 44 less 3 is 41 with no borrow, so it
keeps its upper bits and its new metric is 256 + 41 = 297.

Two earlier forms put more in series with the search. Picking every path's
full 11-bit gap to each candidate let each one-hot output drive 88 bits, and
picking the best sum as one value left a subtraction behind the search.

The path metrics, the active flags and the rate-0 pipeline sit in a module of
their own (``rsl_sc_frame_metric``), which the frame instantiates once. The
frame tells it when a frozen bit, a sorter result or a rate-0 node's last row
comes, and passes the frozen bit's decision costs and the penalty rows
through. It gives back the metrics and active flags, which go to the sorter
and the CRC unit as before, and a busy flag that holds back every metric user
until a rate-0 node has settled.

After the root completes, the frame waits two cycles for the CRC unit to take
the last bit, asks the CRC unit for the winner, and holds the outcome until
the core's output takes it.

Path memory
-----------

Each frame has, for every stage from 8 down to 1, eight LLR buffers of the
stage's node size, a 3-bit pointer per path and stage, and a reference count
per buffer. A fetch reads every buffer of the parent stage at the same row and
each lane takes the buffer its pointer names, so no buffer is read twice in a
cycle. At a sort, the survivors copy their parent's pointers and the counts
are recounted from the new pointers. When a stage is written, the first row
allocates. The lowest-indexed active path of each group of sharers keeps its
buffer and writes in place, and every other sharer takes the next free buffer
in index order. A stage has as many buffers as paths, so there is always a
free one. The rows after the first write through the new pointers.

The allocation is worked out for every stage at once from the registered
pointers, counts and active paths, and the written stage and the first-row
flag only pick a finished result. Behind the written stage, the keeper,
rank and free-list logic would not fit in front of the LLR buffers' write
enables in one cycle. The write data is then selected by a one-hot writer
per buffer.

Partial sums are kept per path and stage as plain copies. At a sort the
survivors copy their parent's sums. When a node of stage s with index j
completes, its sums are combined with the stored left-sibling sums for every
trailing one of j, and the result is stored at the first stage where the
node is a left child. A G operation reads the stored sums of its left sibling
in its compute cycle.

A completing node hands in 16 bits per path (``i_done_beta``). A leaf pair
gives its two sums in bits 1:0, and a node of stage 2 to 4 its 2^s sums in
bits 0 to 2^s - 1. Above stage 4 only repetition and rate-0 nodes complete,
so bit 0 stands for every bit of the node: all b for a repetition node whose
information bit is b, and 0 for a rate-0 node. The replicated bit enters the
same combining network as a leaf pair's sums. The frame zero-extends a leaf
pair's two bits and gives a fast node's β from its node sequencer.
``path_mem_unit`` completes nodes of every stage with all 16 bits random (a
quarter of them all zero), so bits beyond a node's own must be ignored, and
checks the stored sums against its own per-path copies.

CRC unit
--------

The CRC unit (``rsl_crc_et``) keeps, for every frame and path, the CRC24C
accumulator, one alive bit per RNTI slot and the payload bits decided so far,
and applies the rules of the Decoding rules page (CRC, RNTI and the winner).
Every frame has its own queue and its own apply stage, so the two frames never
wait for each other here. In standard decoding the frame hands over each
information bit with the survivor map of its sort and the original bit index,
which it has already looked up through the input interleaver. The bit is
registered in the frame's step register and applied in the next cycle, so
``o_alive_any`` shows the result two cycles after the handover, as in release
1.0.

In fast mode the frame hands over a whole rate-1, SPC or repetition node once
its last split is done. Its information bits are consecutive in decoding
order, so the frame gives only the first information index and the count,
with each final path's u bits, the survivor map composed over the node's
splits and the active mask. The queue (``rsl_crc_et_queue``) holds one node
per frame and walks its bits two at a time. In every step it sends the
information index of the step's first bit to its frame (``o_lookup_first``),
gets the original indices of that bit and the next back from the frame's
interleaver table in the same cycle (``i_lookup_index``), and loads the step
register. The first step carries the node's map and the later ones keep
every path in place. The apply stage copies each path from its source and
then applies the two bits in order, so a node of n bits takes ceil(n/2)
steps, 8 for 16 bits. When the first bit of a step is a payload bit and the
second a CRC bit, the second is compared with the accumulator that already
holds the first bit's generator row.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning and timing
   * - ``i_flush``
     - 2
     - drops that frame's work like an abort of it, for any number of frames
       in one cycle
   * - ``i_node_valid``, ``i_node_frame``
     - 1, 1
     - one node for that frame, only in a cycle in which the frame's
       ``o_node_ready`` is high and never together with a leaf bit of the
       same frame
   * - ``i_node_first``
     - 8
     - information index of the node's first bit, in decoding order
   * - ``i_node_count``
     - 5
     - number of information bits, 1 to 16 (Nv for rate-1, Nv - 1 for SPC,
       1 for repetition)
   * - ``i_node_bits``
     - 8 x 16
     - u bits of every final path, bit 0 first in decoding order
   * - ``i_node_parent``
     - 8 x 3
     - node-entry path of every final path
   * - ``i_node_active``
     - 8
     - active final paths. The alive bits of the others are cleared.
   * - ``o_node_ready``
     - 2
     - high while the frame's queue holds no node and no waiting leaf bit,
       from flops
   * - ``o_lookup_valid``
     - 2 x 2
     - per frame, bit 0 high while the queue issues a step of a node and bit
       1 high when that step has a second bit, from flops
   * - ``o_lookup_first``
     - 2 x 8
     - per frame, information index of the step's first bit in decoding
       order, from flops
   * - ``i_lookup_index``
     - 2 x 2 x 8
     - per frame, original bit index at ``o_lookup_first`` and at the next
       information index, from the frame's table in the same cycle. Only
       the indices that ``o_lookup_valid`` flags are used, and each must be
       below K.
   * - ``o_applied``
     - 2
     - one-cycle pulse when a leaf bit or the last step of a node has been
       applied. ``o_alive_any`` of that frame shows the state after it in the
       same cycle.
   * - ``o_idle``
     - 2
     - high while nothing handed over before this cycle is queued or in the
       step register, so every bit is in the alive bits and payloads

SFN check
~~~~~~~~~

A PBCH decode can carry the SFN check of the Decoding rules page (PBCH soft
combining). The unit takes ``i_sfn_check`` and ``i_sfn_bits`` with the
frame's start, as it takes the RNTIs, keeps them over a restart, and drops
the check for a DCI. In every step it compares each of the step's bits whose
original index is 6 or 24 with the expected bit, and a path whose bit
differs loses all its alive bits in that step. Leaf bits and a node's bits
are treated alike, and either bit of a two-bit step can be the checked one.
The compare needs only the step register's indices and bits, so it runs
beside the row subtraction and joins the CRC compare at the alive bits'
final AND, off the unit's worst path. With the check off the alive bits are
those of the CRC compare alone.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning and timing
   * - ``i_sfn_check``
     - 1
     - the decode compares a''(6) and a''(24), taken with ``i_start``
   * - ``i_sfn_bits``
     - 2
     - expected a''(6) in bit 0 and a''(24) in bit 1, taken with ``i_start``

A path cleared this way shows in ``o_alive_any`` with the same timing as an
RNTI mismatch, and the winner rule is unchanged. For early termination the
frame adds the two checked leaves to its check points in standard decoding
(``sfn_bit`` beside ``crc_bit``), so with the check on a decode can stop
right after the leaf of a''(24) (leaf 441 of the PBCH code) or of a''(6)
(leaf 469). In fast mode the frame already checks after every leaf bit and
node. The engine hands the job's ``sfn_check`` and ``sfn_bits`` to the unit
from the start job, and nothing else in the engine changes.

The valid-to-result times below hold when the frame's queue is empty at the
handover. With S = ceil(n/2):

.. list-table::
   :header-rows: 1

   * - Handed over in cycle c
     - ``o_node_ready`` low
     - ``o_applied`` high, ``o_idle`` high again
   * - leaf bit
     - never
     - c + 2
   * - node of n bits
     - c + 1 to c + S
     - c + S + 2

A leaf bit that arrives while a node is queued waits in a FIFO of four
entries behind it and is applied one bit a cycle once the node's last step
has issued. For example, a node of 16 bits handed over in cycle 200 issues
its steps in cycles 201 to 208 and pulses ``o_applied`` in cycle 210. A leaf
bit handed over in cycle 204 issues in cycle 209 and pulses in cycle 211,
and ``o_node_ready`` is high again from cycle 210.

The FIFO has no ready of its own, and its depth follows from the schedule. A
frame has at most one sort in flight and a sort takes two cycles, so its leaf
bits and nodes come at least two cycles apart. A node keeps the queue for at
most 8 cycles, in which at most four leaf bits can arrive, and the FIFO then
drains one bit a cycle, faster than bits come in. The engine asserts the
spacing where it forms each frame's hand-overs (``a_crc_spacing``), and the
queue's assertions fire if a leaf bit finds the FIFO full, if a node is
handed over while ``o_node_ready`` is low, or if a node and a leaf bit of one
frame arrive together. The proof ``formal/crc_alive`` shows that with this
spacing the FIFO never overflows (Verification, Proofs). The node sequencer
holds a frame whose next node ends before the previous node and the leaf
bits behind it are through.

In the engine a frame's node never waits for its queue. Say a node completes
in cycle c. Its hand-off is offered and taken in cycle c + 1, and even a node
of 16 bits has left the queue by cycle c + 10. The frame's next operation
issues in cycle c + 1 at the earliest, and with a list of four or eight the
quickest fast node needs 13 cycles from its first row to its hand-off. A
one-row repetition node has its sums 3 cycles after its first row, its penalty at 5, settled metrics at 9 and
its sort result at 11, ends at 12 and offers its hand-off at 13, and a rate-1
or SPC node takes longer. The queue is therefore free for at least 4 cycles
before the next hand-off. A leaf bit in between adds one cycle of work to the
queue but holds back the next node by at least two, because it needs a sort
of its own. The two frames' hand-offs never start in the same cycle either,
because each starts two cycles after its frame's last split result and the
sorter returns one result a cycle. The engine asserts both
(``a_node_queue_free`` and ``a_node_taken``), so the sequencer's wait in
``NS_END`` and the older-frame choice at the node port are used only in the
sequencer's own test.

For example, at a list of four a rate-1 node of 16 LLRs followed by its
sibling, another rate-1 node of 16 LLRs with three splits, leaves the queue
free for 5 cycles before the second hand-off, the fewest seen in
``engine_fast_queue_reduced``. At a list of eight the fewest seen are 11 cycles, in ``engine_fast_queue``, where a rate-1 node
of stage 2 follows one of 16 LLRs. Both tests print the figure for each frame.
With the queue made to hold off a node for 20 cycles after each hand-off, in
a copy of the RTL, the assertions fire in ``engine_fast_queue_reduced`` and
the decodes still end with the model's outcomes.

For early termination the frame looks at ``o_alive_any`` in the cycles in
which its ``o_applied`` is high, and stops if no path that it holds active
is alive. In fast mode the CRC unit can then still be a node and a few leaf
bits behind the frame, so its alive bits number the paths as the frame's
sorts did back then, not as they do now. The mask with the current active
paths is still exact, because it never removes an alive bit. A frame's
active paths are always a prefix (paths 0 to k - 1) that only grows during a
decode, and every hand-over carries the active paths of an earlier sort or
of the sort in its own cycle. A step clears the alive bits of every path
that it does not make active, so every path alive in the CRC unit is active
in the frame. For example, with a list of eight, a node handed over while
paths 0 to 3 were active can only leave paths 0 to 3 alive, and by the time
it is applied the frame's active paths are 0 to 3 or 0 to 7. The frame
asserts the prefix, the growth and the invariant itself
(``a_active_prefix``, ``a_active_grows`` and ``a_alive_active``) in every
cycle of a decode, in both modes, and ``formal/crc_alive`` proves the CRC
unit's part of it. In standard decoding the pulse comes two cycles after
every bit, the cycle at which the frame looks today. The frame asks for the winner in a cycle in which its
``o_idle`` is high and it hands over nothing else. The final request and its
result are unchanged, and an assertion checks that no work of the requesting
frame is left when the request is registered. Waiting two cycles after the
last bit, as the standard frame does, meets this.

An abort, a flush, a clear, the frame's next start or its restart
(``i_restart``) drops the frame's node, its waiting leaf bits and its step
register in that cycle. No ``o_applied``
follows, and ``o_idle`` and ``o_node_ready`` are high in the next cycle.

The frame keeps the interleaver table (164 entries of 8 bits, the code
tables' ``info_index``) for its own leaf bits and gives the CRC unit two
read ports on it (``i_crc_lookup_first`` and ``o_crc_lookup_index``). An
index and the next are always one even and one odd, so one port reads only
the even entries and the other only the odd ones, each through a mux of 82
entries, and the two results are swapped when the first index is odd. The
read is combinational from the queue's node register through the frame into
the step register, as the lookup in the queue's own copy of the table used
to be. For example, a step at index 37 reads odd entry 18 (index 37) and
even entry 19 (index 38), and a step at index 36 reads even entry 18 and
odd entry 18. A start with a code error leaves the frame's table as it was,
because the CRC unit does not take that start and can still be applying
nodes of the frame's previous decode. Every other start of the frame is
also a start of the CRC unit, which drops the frame's queue in that cycle,
so a queued node never reads a table that changed under it.

The abort port names one frame, so when both frames are flushed in one
cycle the engine's abort drops only frame 0's CRC work. That was enough
while a frame's CRC work ended two cycles after its last bit, but a node can
keep the queue busy for longer, so the engine also gives ``i_flush`` every
flushed frame.

.. list-table::
   :header-rows: 1

   * - Build (``make synth TOP=rsl_crc_et``)
     - Cells (of them registers)
     - Worst setup slack, slow corner, 2,604 ps clock
   * - release 1.0
     - 18,412 (3,148)
     - +276.7 ps
   * - with the node queues
     - 45,533 (6,606)
     - +467.4 ps
   * - with the node queues, reading the frames' tables
     - 34,696 (3,990)
     - +275.4 ps
   * - with the SFN check
     - 34,749 (3,996)
     - +384.9 ps

The unit grows by the node and leaf registers and an apply stage per frame
with two bits a step. It used to hold a copy of the interleaver table per
frame as well, and the RTL just before the change gave 45,666 cells (6,614
registers) at +453.2 ps. Reading the frames' tables saves 10,970 cells, the
2,624 flops of the two copies and their load and lookup logic. The worst
path runs from a step register's index through the row subtraction, the
generator-row table and the second bit's comparison into the alive bits,
both before the change and after it. No logic on that path changed, and its
slack moves with how synthesis buffers the row subtraction's fan-out of
about 110.
The frame grows by its two read ports, from 35,328 to 35,695 cells with the
same 5,764 registers (``make synth TOP=rsl_sc_frame``). Its worst path lies
elsewhere (+64.2 ps against +51.3 ps before), and the read ports' path from
``i_crc_lookup_first`` to ``o_crc_lookup_index`` has +134.0 ps with the
ports' delays of 30 percent of the clock at both ends.
With the node inputs tied off, before the frames handed over nodes,
``make synth TOP=rsl_sc_engine`` gave 569,327
cells (95,945 registers) at +183.6 ps, and the reduced build 153,372 cells
(20,871) at +73.4 ps, against 151,101 cells at +165.1 ps for the reduced
build of the same RTL before the queues. The worst paths of all three runs
lie outside the CRC unit, in the frames, the path memories and a PE group.

The SFN check adds 53 cells to the unit, six of them registers (the check
and the expected bits of each frame). The worst path is still the one from
the step register's index through the row subtraction, and its slack moved
by +109.5 ps with no logic on it changed, which again is synthesis buffering
the subtraction's fan-out in another way.
With its check flop and the two compares on the leaf's index, the frame gives
35,680 cells (5,765 registers) at +74.3 ps, and its worst path is still the
walk's path to ``o_pm_done_valid``.

The test ``crc_node_unit`` (and ``crc_node_unit_seed2``) runs 400 decodes
over both frames, mixing leaf bits and nodes of 1 to 16 bits, against a model
that applies every bit one after another and a model of the queue's timing.
It checks ``o_applied`` with its alive bits, ``o_idle`` and ``o_node_ready``
in every cycle and every winner. Among the decodes are nodes handed over as
soon as the queue is free in both frames, leaf bits behind a node, aborts in
the middle of a node, decodes in which every path fails at the first CRC
bit inside a node, so that the frame stops on the pulse, PBCH, and the RNTIs
0xFFFF and 0xFFFE, which differ only in the last CRC bit, with exactly one
winner. The test fails if one of these cases never occurs. The frames hand
over nodes in fast mode, so the engine's and core's fast cases run the queue
too.

One decode in seven of that test is a PBCH decode for the SFN check. Its
paths follow two code words whose a''(6), a''(24) or both differ, so both
pass the CRC, and in three of four decodes the check is on with random
expected bits. The bench's model clears a path whose bit differs from the
expected one when it applies that bit, and in half the decodes the bench
acts as a frame with early termination and stops on the pulse after which
no path is alive. The test fails unless the check clears paths by leaf bits,
inside nodes and as the second bit of a step, unless some path differs in
one bit and some in both, and unless the check stops a decode, leaves the
winner on either code word, leaves no winner, and is off in a decode that
has a winner. The CRC unit's own bench (``crc_unit``) ties the check off.

Two frames
----------

A decode starts in a free context when its mother-code buffer is full and its
tables are valid, and the buffer that filled first starts first. A buffer is
free again from the cycle in which the engine hands it back, so a job written
into it in the next cycle starts even though the engine never saw it empty.
The frame that started first wins every unit it asks for in the same cycle as the other
frame, and that includes a chained sort of the younger frame. The losing
chain waits one cycle in ``FS_BIT`` and is then requested again from the
frame's own registers. The sorter gets the chained request and every frame's
request side by side, adds and compares each of them in full, and a one-hot
select formed from the sort requests alone picks one just before the stage-1
flops. We do it this way because every request starts at flops while the
select settles late. The frame also keeps its two state decodes that start a
sort request (``FS_BIT`` and ``FS_SORT_WAIT``) as flops of their own, which
takes a few gates off that select. The leaf unit's rows are picked in the
same spirit, from the frames' leaf requests (flops, older frame first) rather
than from the grant, and its operand registers load in every cycle.

The grant compares both frames' requests, so it settles late and must not
reach the path memories in the same cycle. A rate-0 node completes with the
grant of its last row, and that completion folds the node's partial sums
(all zero) up the tree. The arbiter (``rsl_sc_engine_arbiter``) knows that
grant from the frame's fetch flags, registers the completion's stage and
target, and hands the write to the path memory in the next cycle, beside the
frame's own leaf-pair and fast-node completions, which do not depend on the
grant. This costs no cycle. The first reader of the written stage is the
next operation's write-back, and that operation is granted in the cycle
after the node's last row at the earliest and reads the partial sums one
cycle after its grant. A sort that remaps the paths in the cycle of the
delayed write does no harm, because folding zero sums does the same on every
path. We chose this over a grant from registered requests, which would add
a cycle to every operation, and over delaying every completion's write,
which would need a bypass for the G that a leaf pair's completion fetches in
its own cycle. For example, if frame 1 is granted the last row of a rate-0
node of stage 4 that is a left child in cycle 200, frame 1's path memory
writes the node's sums in cycle 201, and the parent's G issued in cycle 201
reads them in cycle 202.

When a leaf completes, the frame looks up the last-row and rate-0 flags of the next
operation from its registers beside those of the current one, and the late
completion only picks one. A frame waiting for its sorter result or
its write-back leaves every group free, and the other frame fills those
cycles. Interleaving is on.

The frame gives the mother-code buffer back in the cycle after the last row
of the root's G is fetched, so the next decode's rate recovery runs beside
the second half of this one. The start logic (``rsl_sc_engine_start``) turns
that into ``o_mother_release`` from a register one cycle later, and the
start of a frame into ``o_tables_release`` in the same way, so neither port
depends on an input in the same cycle. An abort flushes every context with
the aborted slot context in five cycles and drops the decode's sorter and
CRC work in flight. It releases nothing, because rate recovery frees the
context's buffers and the constructor clears their tables in the abort
cycle. For the same reason a buffer whose job has the aborted slot context
is not started in the abort cycle, and a release of such a buffer that the
start logic would register in that cycle is dropped. Rate recovery can take
a new job into the freed buffer in the next cycle, and the late release
would free it again. The rule and an example are in the Decoder core page
(Mother-code buffers). Once the abort has finished, the engine shows no
outcome of that slot context until a new decode of the context starts.
With early termination on, the frame looks at the CRC unit's alive
bits two cycles after every CRC bit (in fast mode whenever the CRC unit
reports a bit or a node applied) and stops when no active path is alive,
with a ``nodci`` outcome and ``early_stop`` set.

The engine takes ``i_clear`` into one register (``clear_r``) and uses only
that register, for the frame flush, the CRC unit and the start logic. It
therefore sees the clear one cycle after the host raises it, in the same
cycle as rate recovery and the constructor, and a release registered in a
clear cycle is dropped.

Every engine test ends with up to four more decodes, each aborted in the
cycle its frame gives the buffer back. The bench frees the buffer at the
abort as rate recovery does, fails if the engine releases it in the next
cycle, and then loads the next case into it, which must decode as usual.

Outcomes leave the first-started frame first. Once an outcome is shown and
``i_outcome_ready`` is low, the engine keeps showing the same frame until it
is taken, even if the older frame finishes in the meantime. For example, a
short decode started after a long one finishes first, waits at the port, and
leaves before the long one.

Unit arbiter
------------

Each frame shows the arbiter (``rsl_sc_engine_arbiter``) at most one request
a cycle, and every grant comes back in the same cycle. A request names a
unit by its code. The PE groups take the codes below ``GROUPS`` (the number
of groups, 5 at full size), the leaf unit has ``GROUPS``, the sorter
``GROUPS + 1`` and the CRC unit's final port ``GROUPS + 2``. A frame's leaf
request is high exactly when it asks for the leaf unit. ``i_older`` names the
frame that started first, and every rule below that settles a tie between
the frames gives it to that frame.

.. list-table::
   :header-rows: 1

   * - Output
     - Value in a cycle
   * - ``o_grant[f]``
     - frame f asks, unless the other frame asks for the same unit and is
       the older one
   * - ``o_leaf_issue``
     - a frame is granted the leaf unit
   * - ``o_leaf_frame``
     - the frame whose leaf request is high, the older one when both are.
       With no leaf request the value is don't-care.
   * - ``o_final_issue``, ``o_final_frame``
     - a frame is granted the final port, and which one. The frame number
       is don't-care without an issue.
   * - ``o_restart_grant[f]``
     - frame f is ready to restart, unless the other frame is ready too and
       is the older one
   * - ``o_done_valid[f]``, ``o_done_stage[f]``, ``o_done_target[f]``
     - frame f's own completion (``i_done_*``), or in the cycle after a
       rate-0 completion the delayed write, with the stage and target that
       ``i_done_stage`` and ``i_done_target`` carried in the grant cycle

A rate-0 completion is a frame's grant of a PE group for the last row of a
rate-0 node, that is, with ``i_fetch_last`` and ``i_fetch_rate0`` high and
``i_fetch_rep`` low. A repetition node's sums depend on its decision, so
it completes later through the frame's own completion. The fold must also
end below the code's top stage (``i_done_target`` below ``i_n_log2``), and
a fold that reaches the top stage is not written. A flush of the
frame or an initialisation of its path memory (``i_init``) in the grant
cycle drops the write, and so does a reset. The frames keep two rules that
the arbiter asserts: in a grant cycle of a rate-0 completion the fold runs
from stage 2 or more up to its target, and in the write cycle the frame has
no completion of its own and its partial sums are zero.

The unit test ``arbiter_unit`` (with ``arbiter_unit_seed2``, and
``arbiter_unit_random`` from random register values) drives both frames'
ports and compares every output in every cycle with a model of the rules
above. It steps through every pair of requests, unit codes and older
frame, then runs a rate-0 completion that each frame wins, loses, or has
dropped, and then 24,000 cycles of random traffic with resets in
mid-traffic and requests from both frames in the first cycle after each
reset. Both frames ask for the leaf unit together in half of the random
phases, which the engine never does, so the test switches off the
arbiter's ``a_leaf_alone`` there (in Verilator this switches off every
assertion for those phases). The engine tests alone cannot catch a fault in
the leaf pick's tie rule (mutant m986), and this test catches it and the
arbiter's other mutants in under a second.

Measured cycles
---------------

The engine test (``make test TEST_ONLY=engine_unit``) runs the model's cases
of ``dv/tests/cases/engine/basic.txt`` first one decode at a time and then
with two decodes in the engine. Engine cycles run from the frame's start to
its outcome.

.. list-table::
   :header-rows: 1

   * - Case
     - One frame
     - Two frames
   * - A = 140, E = 1,728, N = 512 (level 16)
     - 1,143
     - 1,143 to 1,167
   * - A = 140, E = 1,728, noise, early termination
     - 589
     - 596
   * - A = 100, E = 864, N = 512
     - 943
     - 943 to 970
   * - PBCH, A = 32, E = 864, N = 512
     - 516
     - 516 to 525
   * - A = 39, E = 108, N = 128
     - 427
     - 427 to 435
   * - A = 8, E = 32, N = 32
     - 163
     - 163 to 164

The 28 cases take 16,192 busy cycles one at a time and 8,580 two at a time,
so two frames give 1.89 times the throughput of one. In the two-frame run a
request had to wait for a unit in 173 cycles, the same with and without
the arbiter of release 1.2.

The other figures come from the decoder core and the whole block.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - level-16 decode, job acceptance to outcome, 16 LLRs a beat
     - 1,256 cycles
     - ``make test TEST_ONLY=core``
   * - 48 candidates in one slot, last LLR write to ``slot_done``
     - 14,054 cycles
     - ``make test TEST_ONLY=top_slot48``
   * - the same with early termination, mean over 10 slots
     - 11,481 cycles
     - ``make test TEST_ONLY=top_slot48_et``
   * - worst setup slack of ``rsl_dec_core``, slow corner, 2,604 ps clock,
       with the fast nodes
     - +65.2 ps (release 1.0 +124.7 ps)
     - ``make synth TOP=rsl_dec_core``
   * - cells of ``rsl_dec_core`` (of them registers), with the fast nodes
     - 814,778 (131,487), release 1.0 674,726 (112,498)
     - ``make synth TOP=rsl_dec_core``

The slack is taken with ideal clocks and wires estimated by fan-out. The
worst path now runs from the sorter's parent outputs into the path memory's
partial sums. Before the chained sort started from the sorter's own output
flops, the worst path ran from the sorter's frame register through the frame's
second-bit pick into the sorter's first stage, and the engine alone missed
by 123.4 ps (``make synth TOP=rsl_sc_engine``).

Reduced build
-------------

The engine has two parameters, ``LIST_SIZE`` (8) and ``LOG_N_MAX`` (9, for
N = 512), and passes them to every unit beneath it. The row width, the
number of PE groups, the unit codes, the widths of path indices and row
numbers, the path memory's stages and the frame's node and information
tables all follow from them. The code tables, jobs and outcomes keep the
package's sizes at the ports, so a build can be smaller than the package but
not larger.

The full engine is too big for one layout run, so ``make pnr`` lays it out
with a list of four and mother codes up to N = 128
(``PNR_PARAMS_rsl_sc_engine`` in the Makefile). This is the same RTL with
every unit present: both frames with their path memories, all five PE
groups, the leaf unit, the sorter with its chained source and the CRC unit.
The pipeline depths do not change. N = 128 is the smallest size at which
group A reads the path memory (parent stage 6) as well as the mother-code
buffer, from which it fetches two rows per operation. At full size the worst
path runs inside the CRC unit, from a queue's step index into the alive
bits, and at the reduced size from a frame's next operation (the stage a
leaf pair climbs to) through the arbitration into group A's operand
registers.
The test ``engine_reduced`` runs the engine
testbench at this size on ``dv/tests/cases/engine/reduced.txt``, which the
model decodes with a list of four. A few of those cases decode differently
with a list of two or eight.

.. list-table::
   :header-rows: 1

   * - Build (``make synth TOP=rsl_sc_engine``)
     - Cells (of them registers)
     - Worst setup slack, slow corner, 2,604 ps clock
   * - full size, frozen update ordered by four-term differences, with
       its low differences picked
     - 676,430 (110,838)
     - +56.1 ps
   * - full size, release 1.2, rate-0 partial sums written a cycle after
       the grant and the frozen update's best total picked by value
     - 682,955 (113,462)
     - +76.1 ps
   * - full size, release 1.2, rate-0 partial sums written a cycle after
       the grant only
     - 687,731 (113,462)
     - −34.8 ps
   * - full size, release 1.2 before these two changes
     - 691,696 (113,444)
     - −109.2 ps
   * - full size, final RTL of the fast nodes (after the mother-buffer
       hand-back fix)
     - 685,508 (113,348)
     - +75.8 ps
   * - full size, with the fast nodes wired in
     - 682,344 (113,146)
     - +9.9 ps
   * - full size, before the node unit and sequencers
     - 563,287 (95,919)
     - +103.0 ps
   * - ``SYNTH_PARAMS="LIST_SIZE=4 LOG_N_MAX=7"``, before the node unit and
       sequencers
     - 151,854 (20,857)
     - +340.7 ps

Before release 1.2 the worst path ran from one frame's operation stage
through the unit grant, which that frame won against the younger frame, into
the younger frame's partial-sum write enable and its fan-out over every
partial-sum flop of its path memory. With the rate-0 write registered in the
arbiter, the frozen-bit update came next (−34.8 ps). Its one-hot search
result drove 88 gap bits per candidate, and picking the best total by value
instead moved it to +91.5 ps. In the final run the next paths are the CRC
unit's alive bits (+76.1 ps), the other frame's operation stage through the
grant into a frame's wait counter (+89.0 ps) and the frozen-bit update
(+91.5 ps). The synthesis estimate of the layout meets the clock by 8 ps.

With the frozen update's search ordered by four-term differences, the worst
path runs from one frame's walk (the stage a leaf pair climbs to) through the
grant into the other frame's wait counter (+56.1 ps), and the frozen-bit
update follows at +77.5 ps. Before that change the update was the worst path,
at +19.9 ps.

With the fast nodes wired in, the worst path is a frame's frozen-bit update,
from its metrics through the 8-bit best-total search back into the metrics,
and the synthesis estimate of the layout meets the clock by 1 ps. Two runs
before it missed by 13.7 ps, from a group's row-sum frame flag through the
frame compare and the fan-out of the sums into the rate-0 total's adder
(the positive sums had doubled that fan-out), and then by 7.1 ps on the
frozen-bit update. The row-sum selects are now registered from the issue, and
the frozen update's result passes the last select in front of the
metrics.

Laid out by ``make pnr`` at the reduced size with the fast nodes, the
engine takes 284,793 cells with its hold buffers (200,871 in release 1.0),
routes all 292,727 nets with no DRC violation, and has +561.5 ps of setup and
+53.6 ps of hold slack at the slow corner and +763.9 ps and +16.5 ps at the
fast one. ``make equiv`` proves the routed netlist equal to the RTL at that
size. Both were run again on the final RTL of this release. Its changes to
the engine since the first layout are assertions, comments and two named
wires, synthesis of the earlier and the final RTL writes the same netlist
file, and the layout gave the same figures.

With the arbiter and the frozen update's pick by value (release 1.2),
``make pnr PNR_UNITS='rsl_sc_frame rsl_sc_engine'`` gives the results below.
Both units route every net with no DRC violation, and ``make equiv`` proves
both routed netlists equal to the RTL. The reduced engine's own synthesis in
that run meets the clock by 41.0 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Setup, slow corner
     - Hold, slow corner
     - Setup, fast corner
     - Hold, fast corner
   * - ``rsl_sc_engine``, list of four, N up to 128
     - 288,338
     - +521.0 ps
     - +66.5 ps
     - +747.7 ps
     - +16.5 ps
   * - ``rsl_sc_frame``
     - 53,293
     - +386.0 ps
     - +48.2 ps
     - +689.0 ps
     - +16.0 ps

Sorter and node unit ports
--------------------------

The sorter (``rsl_metric_sort``) sees a cost per path instead of an LLR.
Candidate 2p + b has the value m(p) + c(p) when b equals the path's charged
choice and m(p) otherwise. A leaf bit with LLR l costs the magnitude of l
and charges b = 1 when l is 0 or more and b = 0 when l is negative, so
l = 0 costs nothing. The engine makes this conversion in front of the sorter, and turns
the carried cost of a chained sort back into the LLR that the frame keeps,
so the frames' ports and standard decoding are unchanged. A node's cost can
use all 10 bits. Every candidate value stays at or below 2,046, so the
comparators are as wide as before. Results leave exactly two cycles after
the request, one request a cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_valid``, ``i_frame``, ``i_select[SOURCES]``
     - in
     - request and its one-hot source (0 the chained sort, 1 + f frame f)
   * - ``i_metric[SOURCES][LIST_SIZE]`` (``PM_W``), ``i_active[SOURCES][LIST_SIZE]``
     - in
     - path metrics and active paths, per source
   * - ``i_cost[SOURCES][LIST_SIZE]`` (``COST_W``, 10 bits), ``i_cost_bit[SOURCES][LIST_SIZE]``
     - in
     - cost of each path and the choice b it is charged to
   * - ``i_next_cost[2 LIST_SIZE]`` (``COST_W``), ``i_next_cost_bit[2 LIST_SIZE]``
     - in
     - cost and charged choice of candidate 2p + b's next sort, sampled with
       the request
   * - ``o_valid``, ``o_frame``
     - out
     - result, two cycles after the request
   * - ``o_parent[LIST_SIZE]``, ``o_bit[LIST_SIZE]``, ``o_metric[LIST_SIZE]``, ``o_active[LIST_SIZE]``
     - out
     - survivor j comes from path ``o_parent[j]`` with choice ``o_bit[j]``
       and its normalised metric
   * - ``o_next_cost[LIST_SIZE]``, ``o_next_cost_bit[LIST_SIZE]``
     - out
     - the next cost and charged choice of survivor j, which the chained
       source uses as its costs

The node unit (``rsl_sc_node``) serves both frames. Each frame has one input
register for a node row of every lane (``NODE_LLRS`` LLRs, of which the first
Nv = 2^stage count). A row shown in cycle C is registered at the end of C
and normally enters the rank stage in C + 1. When both frames deliver a row
in the same cycle, the older frame's (``i_older``) goes first and the other
one a cycle later, and a row that has waited a cycle always goes before a
new one. The rank stage forms per lane the hard decisions (an LLR of 0 or
more decides 0), their parity over Nv and the rank of each position, that is
the number of positions with a smaller magnitude or an equal one at a lower
index. The select stage then picks the T_MAX = LIST_SIZE least reliable
positions by rank. The result is shown for one cycle in C + 3, or C + 4
after a wait. For example, if frame 1 is older and both frames show a row in
cycle 100, frame 1's result comes in cycle 103 and frame 0's in cycle 104.

A flush of frame f clears that frame's input row and its entries of both
pipeline registers at the end of the flush cycle, so no result of the frame
leaves after it. A result already on the outputs in the flush cycle itself
is still shown there, and the frame ignores it. A frame must not load a new
row while its previous one still waits, which an assertion checks.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_load[FRAMES]``, ``i_stage[FRAMES]`` (``N_LOG_W``)
     - in
     - frame f shows a node row of child stage 2 to 4 in this cycle
   * - ``i_row[FRAMES][LIST_SIZE][NODE_LLRS]`` (``LLR_W``)
     - in
     - the row of every lane, from group B, C or D's compute stage.
       Positions at or past Nv are ignored.
   * - ``i_older`` (``FRAME_W``)
     - in
     - the frame that started first
   * - ``i_flush[FRAMES]``
     - in
     - drop frame f's row and its work in the pipeline
   * - ``o_valid``, ``o_frame``, ``o_stage``
     - out
     - result, three or four cycles after the row was shown
   * - ``o_beta[LIST_SIZE][NODE_LLRS]``, ``o_parity[LIST_SIZE]``
     - out
     - hard decisions (1 for a negative LLR, 0 past Nv) and their parity
   * - ``o_position[LIST_SIZE][T_MAX]`` (``NODE_POS_W``),
       ``o_magnitude[LIST_SIZE][T_MAX]`` (``NODE_MAG_W``)
     - out
     - the least reliable positions in ascending magnitude, the lower
       position first on ties, with their magnitudes

A rate-1 node uses the first min(L − 1, Nv) entries and an SPC node the
first min(L, Nv). When Nv is smaller than T_MAX (Nv = 4 at list 8), the
entries from Nv on are don't-care. The unit shows them as zero.

Both units were synthesized alone at the slow corner with the 2,604 ps
clock. The node unit's worst path runs from ``i_older`` through the pick of
the waiting row into the rank registers.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells (of them registers)
     - Worst setup slack
   * - ``make synth TOP=rsl_metric_sort``
     - 9,874 (682)
     - +498.0 ps
   * - ``make synth TOP=rsl_sc_node``
     - 31,321 (4,501)
     - +101.1 ps

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Property
   * - ``rsl_path_mem``
     - each reference count equals the number of active paths pointing at its
       buffer, so no buffer is leaked
   * - ``rsl_path_mem``
     - no two active paths write the same buffer, and a moving path only gets
       a free buffer (no double allocation)
   * - ``rsl_path_mem``
     - a sort never lands in an allocating write, and survivors are the lowest
       path indices
   * - ``rsl_path_mem``
     - the buffers written and their writing lanes match the allocation of
       the written stage
   * - ``rsl_sc_frame_walk``
     - at most one node completes in a cycle, a fast node is granted only at
       stage 2 or more and never as rate-0, and its completion comes while
       the frame waits for it
   * - ``rsl_sc_frame_metric``
     - a frozen update finds an active path with metric 0, which its 8-bit
       search relies on
   * - ``rsl_sc_frame``
     - a sort from the frame's registers is never requested while a rate-0
       node or a node penalty is in flight
   * - ``rsl_sc_frame_metric``
     - a rate-0 node's first row sum or a node penalty lands after the
       previous update has settled, a node penalty comes alone and fits the
       metric module's 16-bit total
   * - ``rsl_sc_frame``
     - leaf, sorter, node unit and penalty results only arrive when the frame
       expects them, and the information count stays within K_MAX, also
       after a node's bits
   * - ``rsl_sc_frame``
     - the active paths are a prefix that only grows between starts, and
       while a decode runs, every path the CRC unit holds alive for the
       frame is active in it, which makes the early-termination mask exact
   * - ``rsl_sc_frame``
     - a leaf bit never reaches the CRC unit while a node's hand-off waits, a
       node starts only in fast mode, and the sequencer is busy while the
       frame waits for its node
   * - ``rsl_sc_frame_sort``
     - a leaf pair and a node never complete in the same cycle
   * - ``rsl_sc_engine_groups``
     - one write-back, one node row and one row sum per frame and cycle, node
       rows only from groups of at most 16 PEs, and the registered write-back
       fields equal the groups' own
   * - ``rsl_sc_engine_arbiter``
     - a unit is granted only on request and never to both frames, the older
       frame wins a conflict and a request without one is granted, the leaf
       unit and the final port serve the frame that holds the grant, and at
       most one frame restarts in a cycle, only when ready
   * - ``rsl_sc_engine_arbiter``, ``rsl_sc_frame``
     - the arbiter's rate-0 completion equals the frame's own, and its
       delayed write lands in a cycle with no other completion of that frame,
       folding from stage 2 or more up to its target
   * - ``rsl_sc_engine``
     - the sorter's inputs are taken from the frame that holds the grant, and
       a node is handed to the CRC unit only while that frame's queue is free
   * - ``rsl_sc_engine``
     - a frame's hand-overs to the CRC unit, leaf bits and nodes, are at
       least two cycles apart, which the leaf FIFO's four entries rely on
   * - ``rsl_sc_engine``
     - the build is no larger than the package, and its list size is a power
       of two from 2 up
   * - ``rsl_sc_engine_start``, ``rsl_sc_engine``
     - a mother-code buffer is released only while full, and the top stage is
       read only from a buffer the frame owns
   * - ``rsl_sc_engine_start``
     - in the cycle after an abort no buffer of the aborted slot context is
       full and no table entry of it is valid, since the engine leaves both
       to rate recovery and the constructor
   * - ``rsl_sc_engine``
     - the path memory and its frame agree on the active paths
   * - ``rsl_sc_engine_start``
     - no start of a job whose slot context is aborted in that cycle, and no
       outcome of a slot context after its abort has finished until that
       context starts again
   * - ``rsl_sc_engine_start``
     - the outcome stays valid and unchanged while ``i_outcome_ready`` is low
       (unless an abort or a clear comes in that cycle)
   * - ``rsl_sc_pe_group``
     - both row sums equal the sums of the computed row's negative and
       positive magnitudes, and no fetch is flagged both rate-0 and node
   * - ``rsl_sc_node``
     - the chosen entries lie inside the node, carry their positions'
       magnitudes, rise in (magnitude, position) order, and no other
       position of the node ranks before the last of them
   * - ``rsl_sc_node``
     - a frame loads only when its input register is free, a waiting row is
       served in the next cycle, and no LLR inside the node is −128
   * - ``rsl_crc_et_queue``
     - a node arrives only while the queue is ready, with 1 to 16 bits inside
       the interleaver table and never with a leaf bit, no leaf bit finds
       the FIFO full, and no lookup reaches past the table
   * - ``rsl_crc_et``
     - the winner is requested only when none of the frame's CRC work is
       queued or in the step register, and every index that a lookup
       returns is below the decode's K
   * - ``rsl_sc_frame``
     - during a pass the CRC unit looks up only information indices of nodes
       that the frame has already handed over
   * - ``rsl_dec_core``
     - ``o_abort_busy`` is never high for more than 8 cycles in a row
   * - ``rsl_sc_frame``
     - a first pass has at most two active paths, owns its mother-code
       buffer until its end, and reaches its winner only with a path alive
   * - ``rsl_sc_frame``
     - a frame restarts only from the wait of a first pass, asks for nothing
       and hands nothing to the CRC unit or the path memory in the wait, and
       sees no result of any unit in the restart cycle or the cycle after
   * - ``rsl_sc_engine``
     - a leaf bit or a node reaches the CRC unit only for a frame in a pass,
       never in its restart wait, at most one frame restarts in a cycle, and a
       chained sort carries its frame's list limit
   * - ``rsl_crc_et``
     - a frame's restart never meets its own start or a winner request of it
   * - ``rsl_sc_node_seq``
     - the flops behind ``o_sort_ready`` and ``o_sort_more`` equal the state
       decodes they copy
   * - ``rsl_sc_node_seq``
     - a node starts only when idle, at a stage its type allows, and node
       data and sorter results arrive only when the node waits for them
   * - ``rsl_sc_node_seq``
     - two sorter results of a node are at least two cycles apart, which the
       precomputed chained costs rely on
   * - ``rsl_sc_node_seq``
     - on active paths, the costs loaded by parent select equal the costs
       worked out from the updated path registers, and the precomputed
       chained costs and flips equal theirs one cycle after a result
   * - ``rsl_sc_node_seq``
     - the node unit's magnitudes ascend on active lanes, an SPC node ends
       with even parity on every active path, and the CRC hand-off holds
       until taken

Fast nodes
----------

Each frame gets a node sequencer (``rsl_sc_node_seq``) that runs a
repetition, rate-1 or SPC node once the frame has reached it. The frame
starts it with the node's type, stage, active paths and first information
index, and it then collects what the node needs: the node unit's hard
decisions, parity and least reliable positions of every lane, or the row sums
s0 and s1 of a repetition node. From these it hands the frame the metric
penalty (min(s0, s1) for a repetition node, \|λ at i_1\| on SPC lanes with odd
parity) and the cost of every split. The frame owns the sorter requests, the
metrics and the path memory, and the sequencer keeps only what the node adds:
per node-entry lane the position and magnitude list and the sums, and per
current path its hard decisions β, its entry lane and, for an SPC node,
whether i_1 is flipped.

A rate-1 node makes min(L − 1, Nv) splits, an SPC node min(L, Nv) − 1 splits
(t = 2 and up) and a repetition node one sort, all by the rules of the
Decoding rules page. Every request gives each path its cost and the charged
bit, and each candidate 2p + b the cost of its own next split. The sorter
carries the latter to the survivors, so split t + 1 is requested from the
sorter's output flops in the cycle split t comes back, with the sequencer's
next costs picked by the survivors' parents and bits. Those next costs are
precomputed from our own registers for every path and both values of
bit xor b, so only a select by parent and a select by bit lie between the
sorter's flops and its next request. For example, an SPC path p whose i_1 is
not flipped offers \|λ at i_3\| + \|λ at i_1\| to candidate 2p and
\|λ at i_3\| − \|λ at i_1\| to candidate 2p + 1, because the flip at split 2
toggles i_1.

Each result updates β, the entry lane and the flip flag of every path one
cycle after the map arrives, from the same parent and bit outputs. The entry
lane of a path is also the survivor map composed over the node's splits, so
the CRC hand-off needs no separate composition. At the end, β of each path is
its partial sums (every bit is b for a repetition node, and above stage 4
bit 0 stands for every bit), and u = β·G_Nv gives the information bits: all
Nv for rate-1, bits 1 to Nv − 1 for SPC and the last bit for repetition.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning and timing
   * - ``i_flush``
     - 1
     - Drops the node, the penalty and a pending CRC hand-off. The sequencer
       is idle in the next cycle, and node-unit, sum and sorter results of
       the 4 cycles after the flush are ignored.
   * - ``i_start``, ``i_type``, ``i_stage``, ``i_active``, ``i_info_index``
     - 1, 3, 4, L, 8
     - Node start, one cycle, only while ``o_busy`` is low. Rate-1 and SPC
       nodes are at stages 2 to 4, repetition nodes at 2 to 8.
   * - ``o_busy``
     - 1
     - High from the cycle after the start until the node ends or is
       flushed.
   * - ``i_unit_valid``, ``i_unit_beta``, ``i_unit_parity``,
       ``i_unit_pos``, ``i_unit_mag``
     - 1, L × 16, L, L × L × 4, L × L × 7
     - Node unit result, one cycle, after the start of a rate-1 or SPC node:
       per lane β, its parity over Nv, and L positions of ascending \|λ\|
       (lower position first on ties) with their magnitudes.
   * - ``i_sum_valid``, ``i_sum_first``, ``i_sum_last``, ``i_sum_neg``,
       ``i_sum_pos``
     - 1, 1, 1, L × 16, L × 16
     - Row sums of a repetition node, one row a cycle with gaps allowed,
       summed here in 16 bits.
   * - ``o_penalty_valid``, ``o_penalty``
     - 1, L × 16
     - One cycle, two cycles after the node unit result or the last row
       sum, for repetition and SPC nodes only. The frame applies it with
       the rate-0 update before the first sort.
   * - ``o_sort_ready``
     - 1
     - High from two cycles after the node's data until its last result.
       The costs below are valid for a request from the frame's registers.
   * - ``o_cost``, ``o_cost_bit``
     - L × 10, L
     - Per path, the cost of the next split and the bit that is charged.
   * - ``o_next_cost``, ``o_next_cost_bit``
     - 2L × 10, 2L
     - Per candidate of the request in this cycle, the cost of its next
       split. In a cycle with ``i_sort_valid`` it is the chained form,
       indexed by the survivors of that result.
   * - ``o_sort_more``
     - 1
     - In the cycle of a result, high when another split follows, so the
       frame requests it.
   * - ``i_sort_valid``, ``i_sort_parent``, ``i_sort_bit``,
       ``i_sort_active``
     - 1, L × 3, L, L
     - This frame's sorter result during the node. Two results are at least
       two cycles apart. A chained request that loses the sorter can be
       repeated from ``o_cost`` and ``o_next_cost`` from the next cycle on.
   * - ``o_done``, ``o_beta``, ``o_active``
     - 1, L × 16, L
     - One cycle after the last result, or later while the previous CRC
       hand-off is still waiting: per path the node's partial sums and the
       active paths.
   * - ``o_crc_valid``, ``i_crc_ready``
     - 1, 1
     - The hand-off is valid from the cycle after ``o_done`` and held until
       taken with ``i_crc_ready``. Leaf bits of the frame must wait while it
       is high, to keep the decoding order.
   * - ``o_crc_index``, ``o_crc_count``, ``o_crc_u``, ``o_crc_map``,
       ``o_crc_active``
     - 8, 5, L × 16, L × 3, L
     - First information index, the count (Nv, Nv − 1 or 1), per final
       path the information bits from bit 0 up, its node-entry path, and
       the active paths.

Widths are given for the package's sizes. With L = 4 the path indices are 2
bits, and the node unit still gives L positions per lane.

The unit test ``node_seq_unit`` (with ``node_seq_unit_seed2``, and
``node_seq_unit_random`` from random register values) runs 4,000 random
nodes at a list of eight and 3,000 at a list of four through the sequencer,
after the SPC and rate-1 examples of the Decoding rules page, whose metrics,
partial sums and u bits it checks against the figures given there. Its frame, node unit and sorter are behavioural models in the
testbench, which also works out the expected penalties, costs, partial sums
and information bits from the node's LLRs by the rules, without the
sequencer's registers. The nodes cover every stage from 2 to 8, lists that
are not yet full, LLRs pinned at ±127, zero and small LLRs with many ties,
both SPC parities, chained requests and requests repeated from the frame's
registers, a slow CRC unit, and flushes after the start, after the node's data and
with each split's sort in flight. The test
passes in the simulator and in Verilator.

.. list-table::
   :header-rows: 1

   * - Build (``make synth TOP=rsl_sc_node_seq``)
     - Cells (of them registers)
     - Worst setup slack, slow corner, 2,604 ps clock
   * - L = 8
     - 16,742 (1,964)
     - +75.8 ps
   * - L = 4 (``SYNTH_PARAMS="LIST_SIZE=4"``)
     - 5,551 (826)
     - +336.4 ps

The worst path is the chained next-cost select from ``i_sort_parent`` to
``o_next_cost``, timed from port to port, where the input and the output
delay take 781 ps of the cycle each. In the engine the select sits between the
sorter's output flops and its stage-1 flops, with only the frame's source
select (driven by a flop) and the engine's pick of the sorting frame after it.
``o_sort_ready``, ``o_sort_more``, ``o_cost`` and ``o_cost_bit`` come
straight from flops.

Fast nodes in the frame
-----------------------

The frame is split four ways. ``rsl_sc_frame`` keeps the states, the unit
requests, the information count, early termination and the outcome.
``rsl_sc_frame_walk`` holds the current operation, the code's frozen and
node-type tables and the climb after each completion, and gives the mother
buffer back. ``rsl_sc_frame_sort`` holds the leaf pair's LLR registers and
first bits and the node sequencer, gives the sorter the costs of whichever of
the two the frame is on, and gives the path memory the partial sums of the
pair or node that completes. ``rsl_sc_frame_metric`` keeps the metrics.

The frame copies ``fast_nodes`` from the job at its start and the node types
from the code tables beside the all-frozen flags. Without the mode every node
reads as mixed, so the walk, every cycle and every result are those of the
standard decoder. In fast mode the walk stops at a rate-0 node as before, at
a repetition node of stage 2 or more and at a rate-1 or SPC node of stage 2 to
4. It descends every other node, and stage-1 nodes stay with the leaf unit.

The operation that produces a fast node computes it and writes nothing, as
for a rate-0 node. Its first row waits until the metrics have settled and is
not issued in the cycle a leaf pair completes, so the node starts from the
sorted paths. The grant of that first row starts the node sequencer with the
node's type, stage, active paths and first information index, and the frame
adds the node's information bits to its count at once. A rate-1 or SPC row is
shown to the node unit in the group's compute cycle. The row sums of a
repetition node go to the sequencer instead of the metrics, from the grant of
its first row until it completes. After the last row is granted, the frame
waits in ``FS_NODE``.

.. list-table::
   :header-rows: 1

   * - State
     - What the frame does
   * - ``FS_NODE``
     - Requests the next split from the sequencer's registers once
       ``o_sort_ready`` is high and the metrics have settled. Completes the
       node when the sequencer is done, and goes on to the next operation
       (``FS_OP``) or to the winner (``FS_FINAL``).
   * - ``FS_NODE_SORT``
     - One split in the sorter. When its result comes back and the sequencer
       has another split, the frame requests it from the sorter's output
       flops in the same cycle (a chained split) and stays. If the other
       frame wins the sorter, the frame goes back to ``FS_NODE`` and asks
       again from the sequencer's registers.

The sequencer's penalty (min(s0, s1) of a repetition node, or the parity
penalty of an SPC node) enters the metric module as a second source of its
rate-0 update. It adds onto the metrics in one cycle and settles over the
next three, as a one-row rate-0 node does, and the metric module reports busy
from the penalty's cycle, which holds back the first split. Every split's
result replaces the metrics and goes to the path memory's pointers and
partial sums as a leaf bit's sort does, and the sequencer follows the same
map a cycle later in its own registers. At the node's end the path memory
takes the sequencer's β as the node's partial sums (16 bits a path), and the
climb to the next operation is that of a rate-0 node, from the operation
registers, which hold the node's operation until then. The leaf pair's sums
and the node's are zero outside their own completion, so they join by an OR
in front of the path memory, not a select.

For example, an SPC node of four LLRs whose G row is granted to group D in
cycle 0 is computed in cycle 1 and shown to the node unit. The node unit's
result reaches the sequencer in cycle 4, its parity penalty the metrics in
cycle 6, and the metrics settle in cycle 9. The three splits are requested in
cycles 10, 12 and 14, the last comes back in cycle 16, the node completes in
cycle 17, and the next operation issues in cycle 18. A rate-1 node has no
penalty, so its first split is requested in cycle 6. The 128-LLR repetition
node of the level-16 code issues its four rows in cycles 0 to 3, its sums
arrive in cycles 3 to 6, and its one sort is requested in cycle 12.

Alone in the engine, the level-16 code (A = 140, E = 1,728, N = 512) takes
784 engine cycles in fast mode and 1,143 in standard mode, the A = 100,
E = 864 code 652 cycles and the N = 128 codes of the set 284 to 286 cycles
(``engine_fast_two_frames``, first pass, one decode at a time). The plan's
estimate for the level-16 code was about 650 cycles, and the difference has
not been broken down. By design each node penalty settles for four cycles
before the first split, and a node's end costs one cycle before the next
operation issues.

The sequencer hands the node to the CRC unit's queue one cycle after it is
done, and holds it until the queue is free. A frame requests no leaf-bit sort
while a node's hand-off is waiting, so its bits keep their decoding order. In
fast mode the frame looks at the alive bits for early termination in the
cycles in which the CRC unit reports a leaf bit or a node applied, instead of
two cycles after each CRC bit, and it asks for the winner only once its
queue is idle and no hand-off waits. An abort, a flush or an early stop drops
the sequencer's node and the frame's row in the node unit in that cycle, and
the CRC unit drops the frame's queue on the abort, on the frame's next start
or on its restart. Results of the node unit and the groups that arrive later fall within
the frame's five flush cycles.

Engine hookup
-------------

The engine's own logic is split three ways as well. ``rsl_sc_engine_groups``
holds the five PE groups, the top-stage rows from the mother-code buffer and
the merge of the groups' results by frame (the row to write, the row sums,
and the node rows for the node unit). ``rsl_sc_engine_start`` starts frames,
flushes them on an abort and picks the outcome. ``rsl_sc_engine_arbiter``
grants the units, picks the frame of the leaf unit, the final port and a
restart, and writes a rate-0 node's partial sums a cycle after its grant.
``rsl_sc_engine`` keeps the frames, path memories, the leaf unit, the node
unit, the sorter and the CRC unit.

.. list-table::
   :header-rows: 1

   * - Connection
     - From
     - To
   * - node row, stage and load per frame, in the compute cycle
     - the group of the node's stage (B, C or D)
     - node unit (``i_load``, ``i_stage``, ``i_row``), older frame first
   * - node unit result of a frame
     - node unit (``o_valid`` with ``o_frame``)
     - the frame's sequencer
   * - positive and negative row sums
     - every group
     - the frame, which sends them to its metrics or its sequencer
   * - cost, charged bit and each candidate's next cost
     - each frame, from its leaf LLRs or its sequencer
     - sorter sources 1 and 2. Source 0, the chained request, takes the
       sorter's own outputs.
   * - node hand-off (first index, count, u bits, map, active)
     - each frame's sequencer
     - CRC unit, one node a cycle, from a frame whose queue is free, older
       frame first
   * - ``o_applied``, ``o_idle`` per frame
     - CRC unit
     - the frame's early termination and winner request
   * - drop of a frame's node row
     - the frame on an abort, flush or early stop
     - node unit (``i_flush``)

The groups module registers, from each issue, which frame a group's row sums
will belong to three cycles later, beside the groups' own sum pipeline, so
the sums fan out to the frames from flops rather than behind a frame compare.
The positive sums have a select of their own, set only for a repetition
node's rows. A frame's metric module takes every row sum into its rate-0
total, and ignores those of a repetition node, which keeps the node's select
off the total's adder. A node penalty has a total register of its own.

Only a sorter result of a frame that waits in ``FS_SORT_WAIT`` reaches the
CRC unit as a leaf bit (``o_leaf_sort``). A split, and a result that returns
after its frame has stopped early, been aborted or begun to wait for a
restart, is dropped there. The CRC unit also takes the code
tables' information order at the frame's start, for its own look-up of a
node's bits.

With the mode off, ``engine_unit``, ``engine_chain``, ``engine_saturate``,
``engine_share`` and ``engine_reduced`` report the same busy cycles and
waits as before the feature.

Adaptive list
-------------

An adaptive decode (the job's ``adaptive_list``) runs in one frame from start
to outcome, in one or two passes. The first pass is the decode of the
Decoding rules page at a list of two. It stops as soon as no active path is
alive for any RNTI slot, whatever the job's ``early_term`` says, because
nothing but a second pass can follow a pass in that state. A first pass that
reaches its winner therefore always has one, and its outcome leaves the
engine with ``list_size`` 2. A first pass that stops gives no outcome.
Instead the frame waits for the pass's work to leave the shared units and
starts the same decode again at the full list, from the same mother-code
buffer and its own copies of the code tables. This second pass is an
ordinary decode, with early termination as the job says, and its outcome
carries ``list_size`` equal to the engine's list. A decode with a code error
never restarts, and its outcome, like every outcome outside adaptive mode,
gives the full list.

List limit
~~~~~~~~~~

Each frame holds its list limit in one flop (``list_two_r``), set at the
start of an adaptive decode and cleared by its restart. The flag travels with
every sort request of the frame, and a chained request takes it back from the
sorter's own output flop (``o_list_two``), as it does its metrics. With the
flag set the sorter keeps only the two best survivors active, so paths 0 and 1
are the only active paths of a first pass. The node sequencer takes the same
flag and splits a rate-1 node on one position and an SPC node on two. The
flag goes into the sorter's select beside the metrics and is registered with
the stage-1 values, so it adds nothing in front of the comparators or the
path-memory pointers.

Mother-code buffer
~~~~~~~~~~~~~~~~~~

A first pass keeps its mother-code buffer, because the second pass reads it
again. The frame hands it back with the winner of a first pass that passed,
and in a second pass after its last top-stage read, as in any decode. An
abort or a deadline expiry in either pass or in the restart frees the frame
as in any decode, and rate recovery frees the buffer that the frame still
owns.

Restart
~~~~~~~

The first pass's forced early stop puts the frame into ``FS_RESTART`` with
the same drop as an early stop: the node sequencer and the frame's row in the
node unit are dropped, and that drop is held through the whole wait, so that
a node row fetched in the stop cycle is dropped when it reaches the node
unit. The frame requests nothing and ignores every result while it waits. A
sorter result of the first pass is not a leaf bit, because the engine passes
a result to the CRC unit only for a frame in ``FS_SORT_WAIT``. After four
cycles the frame asks to restart, and the engine grants one frame a cycle,
the older first, so that ``o_second_pass`` pulses once per restart. In the
cycle after the grant ``restart_r`` is high for one cycle and does what a
start does, except for the tables and the job:

* the path memory is initialised (``o_pm_init``), which frees every buffer,
* the walk returns to the root of the code it has kept,
* the metrics return to one active path of metric 0, and the bit count and
  early-termination pipeline are cleared,
* the CRC unit clears the frame's accumulators, payloads and queue and sets
  path 0 alive for the RNTI slots it took at the start (``i_restart``), and
* the outcome register returns to ``nodci`` with the full list size.

The frame is in ``FS_OP`` in the next cycle. From the stop to the first
request of the second pass takes seven cycles: the stop cycle, four wait
cycles, the grant cycle and the restart cycle, and one more for a frame that
waits behind the other's restart. A group's row sums arrive at most three
cycles after the last grant of the first pass, a sorter result two and a
node unit result four, so the wait is long enough, and the frame asserts
that no result of any unit arrives in the restart cycle or the one after.

For example, take a first pass that splits an SPC node when the CRC unit
applies the previous node and finds no path alive in cycle 500. The split
issued in cycle 500 returns in cycle 502, in the wait, and is dropped. The
frame asks to restart in cycle 505 and restarts in cycle 506, and the second
pass fetches the root's first row in cycle 507. An abort in any of these
cycles, the restart cycle included, flushes the frame as in any other state.
A restart cycle that meets the abort still pulses ``o_second_pass``.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning and timing
   * - ``o_second_pass`` (``rsl_sc_engine``, ``rsl_dec_core``)
     - 1
     - one-cycle pulse in each frame's restart cycle, at most one a cycle
   * - ``o_list_two`` (``rsl_sc_frame``)
     - 1
     - the frame is in a first pass, to the sorter and node sequencer
   * - ``o_restart_ready``, ``i_restart_grant`` (``rsl_sc_frame``)
     - 1
     - the wait has ended, and the engine lets the frame restart
   * - ``o_restart`` (``rsl_sc_frame``)
     - 1
     - restart cycle, to the CRC unit's ``i_restart``
   * - ``o_leaf_sort`` (``rsl_sc_frame``)
     - 1
     - the frame waits for a leaf sort, so its sorter result is a leaf bit

A leaf sort is rarely in flight at a first pass's early stop. The stop that
follows a leaf bit comes two cycles after its result, in the very cycle in
which a chained second sort returns, so that result still counts. In every
such restart seen in the tests, the younger frame's chained sort had lost
the sorter to a request of the older frame. It was then requested a cycle
later from the frame's own registers and returned in the wait. For example,
the younger frame sorts the first bit of a pair of information bits in cycle
100 and gets it back in cycle 102, when the older frame takes the sorter.
The second bit's sort issues in cycle 103, the CRC unit applies the first
bit in cycle 104 and finds no path alive, and the second bit comes back in
cycle 105, in the wait, where it is dropped.

``engine_adaptive_isolation`` counts, over its restarts, the leaf sorts,
splits, node rows and CRC queue work in flight at the stop, and fails below
four of each (``+isolation_min``). The bench tells a leaf sort from a split
at the unit ports: a sort is a leaf sort when the frame's last fetch of a
leaf or of a node's rows before it went to the leaf unit. The last two cases
of the test are a clean standard decode of A = 100, E = 864 and a noise
decode of A = 64, E = 128 whose first pass stops at leaf 70, the first bit
of a pair of information bits. With ``+stagger=64`` the bench starts the
second 0 to 63 cycles after the first. Offsets 9 to 22 leave a leaf sort in
flight, and the other decodes of the test leave none. The sweep is wide, so
the count does not hang on one exact cycle of the unit arbitration. In the
simulator the test counts 14 leaf sorts, 13 splits, 17 node rows and 119 CRC
queues in flight over 293 second passes, and in Verilator 14, 17, 20 and
117, because its abort rounds draw other decodes.
``engine_adaptive_two_frames`` leaves a leaf sort in flight in one restart
in the simulator, a standard decode of A = 39, E = 108 whose chained sort
lost the sorter, and in two restarts in Verilator.
