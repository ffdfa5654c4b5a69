Decoding rules
==============

This page defines the fixed-point decoding of Realgar-SCL bit for bit. The
reference model and the RTL both implement exactly these rules, and the
decoder-core and top-level tests compare payload, metric, winner and status
without tolerance. Every 3GPP table and bit order is the one of TS 38.212.

Input LLRs
----------

The demodulator delivers 6-bit two's-complement LLRs. A positive LLR favours
bit 0. An input of -32 is read as -31, so every LLR is symmetric. A decode of
a linked repetition candidate adds each of its LLRs to the partner's LLR at
the same position, which gives a 7-bit value in -62 to +62. A decode without a
partner uses the 6-bit values as they are. The first E LLRs of the decode's
units, in unit order and then in position order inside a unit, form the
received sequence e(0) to e(E-1).

Strong inputs with some wrong signs cost the standard mode frames, because
G saturates at ±127 near the leaves. For example, with every LLR at ±31
and each sign wrong with probability 1/10 (A = 39, E = N = 512), the model
of these rules finds 60.5 percent of 200 frames in the standard mode and
99.5 percent in fast mode, and a float list-8 decoder finds all of them
(``make fer-pinned``, and the README's Known issues for the other modes).

Mother code and rate recovery
-----------------------------

With K = A + 24, the mother code length N = 2^n follows TS 38.212 section
5.3.1 with n_max = 9 and n_min = 5:

- n1 = ceil(log2 E) - 1 if E <= (9/8) * 2^(ceil(log2 E) - 1) and 16K < 9E,
  otherwise n1 = ceil(log2 E)
- n2 = ceil(log2(8K))
- n = max(min(n1, n2, 9), 5)

The bit selection of section 5.4.1.2 is reversed into y(0) to y(N-1), whose
values are 8-bit and saturate symmetrically at -127 and +127:

- Repetition (E >= N): y(n) starts at 0, and e(k) is added to y(k mod N) for
  k = 0, 1, ..., E-1 in this order, saturating after every addition.
- Puncturing (E < N and 16K <= 7E): y(n) = e(n - N + E) for n >= N - E, and
  y(n) = 0 below.
- Shortening (E < N and 16K > 7E): y(n) = e(n) for n < E, and y(n) = +127
  from E on.

Sub-block deinterleaving then gives the mother-code LLRs d(J(n)) = y(n) with
J(n) = P(floor(32n/N)) * N/32 + (n mod N/32) and P the 32-entry pattern of
Table 5.4.1.1-1. There is no coded-bit interleaver on the downlink.

Frozen set and information bits
-------------------------------

The frozen set follows section 5.3.1.2 without parity-check bits. The
pre-frozen set holds, for puncturing, J(n) for n < N - E, together with every
index below ceil(3N/4 - E/2) when E >= 3N/4, or below ceil(9N/16 - E/4)
otherwise. For shortening it holds J(n) for n >= E. The K most reliable
indices below N that are not pre-frozen, taken from the 1,024-entry
reliability sequence of Table 5.3.1.2-1, are the information positions, and
all other positions are frozen.

The input interleaver of section 5.3.1.1 is on for every decode (I_IL = 1).
Its permutation Pi over K is derived from the 164-entry table by keeping the
entries of value 164 - K or more and subtracting 164 - K from them. The k-th
information position in increasing index order carries the original bit
Pi(k). Original bits 0 to A-1 are the payload a(0) to a(A-1), and original
bits A to A+23 are the CRC bits p(0) to p(23).

A decode whose frozen-set rule leaves fewer than K usable positions is
answered with ``error`` and is never started.

Successive cancellation
-----------------------

The tree has N leaves, which are decoded in increasing index order. A node of
stage s holds 2^s LLRs, the root (stage n) holds d(0) to d(N-1), and a leaf
is stage 0. For a node with LLRs x(0) to x(2^s - 1) and h = 2^(s-1), the
children get:

- left: F(x(i), x(i+h)) for i below h
- right: G(x(i), x(i+h), b(i)) for i below h, where b are the partial sums of
  the left child

with F(a, b) = sign(a) sign(b) min(\|a|, \|b|), negative exactly when one of
the two is negative and the minimum is not zero, and G(a, b, u) = b + a for
u = 0 and b - a for u = 1, saturated to -127 and +127. The partial sums of a
node are (b_L(i) xor b_R(i), b_R(i)) as usual.

Leaf decisions and path metrics
-------------------------------

Each decode starts with one active path, path 0, whose metric is 0. Metrics
are unsigned and 10 bits wide, and the decision cost of bit value u on LLR L
is \|L| when u differs from the hard decision (L < 0), and 0 otherwise.

A frozen leaf decides 0 on every active path. Its cost c(p) is \|L| where
L < 0. A rate-0 node (below) decides all its leaves 0, and its cost is the
sum of \|x(i)| over its negative LLRs. Either update is applied to every
active path as follows, with full precision inside:

- t(p) = m(p) + c(p)
- m(p) = min(1023, t(p) - min over active q of t(q))

The cost of a rate-0 node reaches 256 x 127 = 32,512, so t needs 16 bits.

So the best active path is at 0 after every update, and the differences
between paths are kept up to 1,023 (see the design review, metric
saturation during frozen runs).

An information leaf (payload or CRC) extends each active path p with both
values. Candidate 2p + u has the value v = m(p) + cost of u, which needs 11
bits (up to 1,150) and is ranked before any saturation. The candidates are
ranked by validity (candidates of inactive paths last), then by v, then by
the candidate index. Candidates of inactive paths rank among themselves by
index alone, so their values never matter. Survivor j, for j from 0 to 7, is the j-th candidate
in that order. It becomes path j, inherits the history of path p with bit u,
and gets the metric min(1023, v - v0), where v0 is the value of survivor 0.
The number of active paths doubles, up to 8.

A stage-1 node whose two leaves are both frozen is decoded as two frozen
leaves, one after the other. A rate-0 node is a node of stage 2 or higher
whose leaves are all frozen and whose parent has an information leaf. Its
partial sums are 0 and it is not descended.

CRC, RNTI and the winner
------------------------

The CRC is CRC24C. For a row index r, R(r) is the remainder of x^r modulo the
generator, and CRC bit p(j) is the coefficient of x^(23-j). Each path keeps a
24-bit accumulator, starting at 0, and one alive bit per RNTI slot of the
decode, starting at 1 for every slot in use.

- A decided payload bit a(k) = 1 adds R(A - 1 - k + 24) to the accumulator.
- A decided CRC bit p(j) is compared, for every RNTI slot, with the expected
  value: the coefficient of x^(23-j) in the accumulator, xor the same
  coefficient of the initial term, xor, for j of 8 or more, bit 23 - j of
  the slot's RNTI (its bit 15 is the first masked bit). A mismatch clears
  the alive bit of that slot. Two RNTI slots may hold the same RNTI, and
  both are then alive or dead together.

The initial term of a DCI is the CRC of 24 ones followed by A zeros, that is
the sum of R(A + 24 + i) for i from 0 to 23. A PBCH decode has an initial
term of 0 and one RNTI slot whose RNTI is 0.

When the survivors of an information leaf are chosen, path j takes the
accumulator, alive bits and history of its parent before its own bit is
applied.

After the last leaf the winner is the active path with the smallest metric
among those alive for any RNTI slot, and the lower path index on a tie. The
decode reports ``ok`` for exactly the RNTI slots this path is alive for and
``nodci`` for the others, with the winner's metric and payload bits. If no
active path is alive for any slot, every slot gets ``nodci``, and the metric
and payload are 0.

Early termination
-----------------

With early termination enabled, the alive bits are checked right after the
survivors of every CRC leaf are chosen, and a decode stops with ``nodci``
for every slot if no active path is then alive for any RNTI slot. Alive bits
are only ever cleared and are inherited by survivors, so such a decode would
end with ``nodci`` anyway. Records are therefore identical with and without
early termination, except for the cycle count.

Fast nodes
----------

In fast mode the decoder takes whole constituent nodes of the tree in one
step instead of descending to their leaves. The list size, the leaf rules,
the sort ranking, the CRC rules and the winner rule stay as above, but a
fast node charges its paths differently from the leaves it replaces, so
metrics and, for marginal candidates, outcomes differ from the standard
decoder. Everything in this section applies to fast mode only.

Mode
~~~~

``CTRL.FAST_NODES`` selects the mode. It is latched into a slot when the
slot's ``slot_open`` is admitted, every decode of the slot runs in that mode
(``dec_job_t.fast_nodes``), and the slot's result records and its
``slot_done`` carry it. With the mode off, every record is bit for bit the
record of the standard decoder except for the mode flag.

Node types
~~~~~~~~~~

Every node of stages 2 to 8 gets one type from the frozen mask, where
leaves at or above N count as frozen, as they do for the all-frozen flags.
Node j of stage s covers leaves j 2^s to (j + 1) 2^s - 1 and sits at entry
``frozen_node_offset(s) + j`` of ``code_tables_t.node_type``, where
``frozen_node_offset(s)`` is the sum of 512/2^t for t = 2 to s - 1. Stage 2
therefore comes first, at entries 0 to 127, then stage 3 from 128, stage 4
from 192 and so on to stage 8 at 252 and 253, so the map has 254 entries
for every code.

============  =====  ================================================
Type          Value  Frozen leaves of the node
============  =====  ================================================
mixed         0      any pattern not listed below
rate-0        1      all
repetition    2      all but the last
rate-1        3      none
SPC           4      only the first
============  =====  ================================================

A node wholly at or above N is therefore rate-0, and a node of a stage
above n, which holds N's leaves and padding, is rate-0 or mixed. Neither is
ever visited. The root of a code of N = 512 is not in the map and is always
descended.

Traversal
~~~~~~~~~

The tree is walked as in the standard decoder, and each node of stage 2 or
higher is looked up before it is descended:

- a rate-0 or repetition node is decoded whole at every stage from 2 up
- a rate-1 or SPC node is decoded whole at stages 2 to 4 (4, 8 or 16 LLRs)
  and descended above stage 4 like a mixed node, so its children are looked
  up in turn
- a mixed node is descended

A stage-1 node is decoded as two leaves exactly as in the standard decoder,
whatever its leaves are. A rate-0 node keeps the rule of the section
"Leaf decisions and path metrics". For example, the level-16 code (K = 164,
E = 1,728, N = 512) breaks into 49 nodes in decoding order: 10 rate-0, 12
repetition (the first of them with 128 LLRs), 12 SPC (seven of 4, three of
8 and two of 16 LLRs), 7 rate-1 (two of 4, two of 8 and three of 16) and 8
leaf pairs, with 119 sorts in all.

In the rules below a node has Nv LLRs, α(p) is the vector of LLRs of active
path p when the node is entered, as F and G produce it (8-bit, -127 to
+127), and L is the list size. The hard decision of an LLR is 0 when it is
0 or more and 1 when it is negative, and β(p) is the vector of hard
decisions. The least reliable positions i_1 to i_Nv of a path are its
positions ordered by \|α| from smallest to largest, with the lower position
first on ties.

Sorts inside a node
~~~~~~~~~~~~~~~~~~~

Every split of a node is one sort with the ranking of an information leaf.
Active path q gives two candidates: 2q with value v = m(q) + c0(q) and
2q + 1 with v = m(q) + c1(q), where c0 and c1 are the costs of the two
choices given below. Values go up to 2,046 and are ranked before any
saturation, by validity, then by v, then by candidate index. Survivor j
becomes path j with metric min(1023, v - v0). While the list is not yet
full, a sort keeps all 2A candidates of A active paths, so the list doubles
with every split until it holds L paths. Every path state (LLR buffers,
partial sums, history, CRC accumulator, alive bits and the node state
below) follows the survivor map of each split.

A node's own state per path is its current β, its entry ancestor e(q) (the
path that entered the node and whose α and positions it uses) and, for an
SPC node, whether i_1 is flipped. A survivor takes all three from its
parent, and its choice then changes β as given for the node type.

Repetition nodes
~~~~~~~~~~~~~~~~

For every active path the node's sums over all Nv LLRs are, in 16 bits:

- s0(p), the sum of \|α| over the negative LLRs, the cost of all leaves 0
- s1(p), the sum of α over the positive LLRs, the cost of all leaves 1

The common part min(s0, s1) is applied first, through the rate-0 update of
the section "Leaf decisions and path metrics" (full precision inside,
normalised by the smallest, saturating at 1,023). One sort follows, with
c0 = min(s0 - min(s0, s1), 1023) and c1 = min(s1 - min(s0, s1), 1023), so
the cheaper choice costs 0 and the other min(\|s1 - s0|, 1023). Candidate
2q + b sets every leaf of the node to b. The sums reach 16,256 for the
128-LLR node of the level-16 code, and splitting them this way keeps both
values within 2,046. For example, a path of that node with s0 = 14,700 and
s1 = 300 takes 300 through the rate-0 update, and in the sort its
candidate 2q + 1 costs 0 and its candidate 2q costs 1,023.

Rate-1 nodes
~~~~~~~~~~~~

A rate-1 node makes T = min(L - 1, Nv) splits, t = 1 to T, one after the
other. Every path starts with β(p) and e(p) = p. In split t, candidate 2q
keeps β(q) at cost 0, and candidate 2q + 1 flips position i_t of its entry
ancestor e(q) at cost \|α_{i_t}| of that ancestor. With a list of eight that
is 4 splits for a node of 4 LLRs and 7 for nodes of 8 and 16 LLRs.

SPC nodes
~~~~~~~~~

For every active path the parity of β(p) is computed first. A path of odd
parity flips position i_1 and is charged \|α_{i_1}|, and a path of even
parity is charged 0, both through the rate-0 update. Then with
T = min(L, Nv) the node makes T - 1 splits, t = 2 to T. In split t,
candidate 2q keeps β(q) at cost 0, and candidate 2q + 1 flips positions i_t
and i_1 together (those of e(q)) at a cost of:

- \|α_{i_t}| + \|α_{i_1}| when i_1 of path q agrees with its hard decision
- \|α_{i_t}| - \|α_{i_1}| when it does not

The cost is never negative and at most 254. Position i_t is never flipped
before split t, and every path leaves the node with even parity.

Partial sums, bits and CRC
~~~~~~~~~~~~~~~~~~~~~~~~~~

At the node's end the β of each path is the node's partial sums, all b for
a repetition node. The node's bits in the u domain are u = β G_Nv, the
node's own polar transform (for Nv = 4, u = (β0 xor β1 xor β2 xor β3,
β1 xor β3, β2 xor β3, β3)), and its information leaves are:

- all Nv for a rate-1 node
- 1 to Nv - 1 for an SPC node, whose u(0) is 0
- the last for a repetition node, whose other u bits are 0

After the node's last split, each final path takes the CRC accumulator,
alive bits and history of its entry ancestor, as the survivor maps carry
them, and then applies the node's information bits one by one in
increasing leaf order with the rules of the section "CRC, RNTI and the
winner". The information count of the decode is unchanged, and every
information leaf is applied exactly once, by a leaf sort or by its node.

Early termination and the winner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With early termination enabled, a fast-mode decode checks the alive bits
after the last information bit of every node and after every information
leaf, payload leaves included, and stops if no active path is then alive for
any RNTI slot. It can therefore stop a few leaves before the next CRC bit
would have stopped it, but the record is the same as without early
termination, except for the cycle count. The winner is chosen after the last
node or leaf, by the rule of the section "CRC, RNTI and the winner".

Example: an SPC node with odd parity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take a node of 4 LLRs with a list of eight and two active paths:

====  ======  ==================  ========  =======================  ====
Path  Metric  α                   β         i_1, i_2, i_3, i_4       Cost
====  ======  ==================  ========  =======================  ====
0     0       +5, -2, +7, +1      0 1 0 0   3, 1, 0, 2               1
1     3       -4, -6, +3, +2      1 1 0 0   3, 2, 0, 1               0
====  ======  ==================  ========  =======================  ====

Path 0 has odd parity, so it flips position 3 (β = 0 1 0 1) and is charged
1, and the rate-0 update leaves metrics 0 and 2. In split 2, path 0's i_1
disagrees with its hard decision, so its flip costs \|α_1| - \|α_3| = 1,
while path 1's flip costs \|α_2| + \|α_3| = 5. The candidates are 0, 1, 2
and 7, all four survive, and the new paths are:

====  =============  ========  ======  =============
Path  From           β         Metric  i_1 flipped
====  =============  ========  ======  =============
0     path 0, keep   0 1 0 1   0       yes
1     path 0, flip   0 0 0 0   1       no
2     path 1, keep   1 1 0 0   2       no
3     path 1, flip   1 1 1 1   7       yes
====  =============  ========  ======  =============

Split 3 gives eight paths with metrics 0, 1, 2, 4, 7, 7, 8 and 9, where the
two candidates of value 7 (candidates 3 and 6) keep their index order. In
split 4 the sixteen candidates are cut to the eight of values 0, 1, 2, 4,
6, 7, 7 and 8, and the new path 4 is path 0 with positions 2 and 3
flipped (β = 0 1 1 0, metric 6). Path 0 leaves the node with β = 0 1 0 1,
so its information bits u(1) to u(3) are 0, 1 and 1.

Example: a rate-1 node with two paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take a node of 4 LLRs with a list of eight and two active paths, path 0 at
metric 0 with α = (+6, -3, +1, +4) and path 1 at metric 2 with
α = (-5, +2, +2, -7). Their hard decisions are 0 1 0 0 and 1 0 0 1, and
their least reliable positions are 2, 1, 3, 0 and 1, 2, 0, 3 (the tie
between positions 1 and 2 goes to position 1). With T = 4:

=====  ====================================  ==============================
Split  Candidates (value)                    Survivor metrics
=====  ====================================  ==============================
1      0, 1, 2, 4                            0, 1, 2, 4 (four paths)
2      0, 3, 1, 4, 2, 4, 4, 6                0, 1, 2, 3, 4, 4, 4, 6
3      keeps 0 to 6, flips from 4 to 11      0, 1, 2, 3, 4, 4, 4, 4
4      keeps 0 to 4, flips from 6 to 11      0, 1, 2, 3, 4, 4, 4, 4
=====  ====================================  ==============================

In split 3 the candidates of value 4 are 2q + 1 of path 0 and the keeps of
paths 4, 5 and 6, which rank in that index order. Split 4 keeps every path
as it is. The winner of the list, if it passes the CRC, is path 0 with
β = 0 1 0 0, whose u bits 1, 1, 0, 0 are applied to its CRC in that order.

Adaptive list
-------------

In adaptive mode a decode is first run with a list of two, and it is run
again with the full list only when that first pass ends with no path alive
for any RNTI slot. Every rule above holds in both passes, except for the
list size of the first pass and its early stop. The full list L is the
engine's list, eight (four in a reduced build), and the first pass has a
list of two in every build. Adaptive mode combines with either fast-node
setting, so there are four modes.

Mode
~~~~

``CTRL.ADAPTIVE_LIST`` selects the mode, or the mode bits of a
``slot_open`` whose mode-valid bit is set. Like the fast-node bit it is
latched into the slot at its admission and travels with every decode of the
slot (``dec_job_t.adaptive_list``), and the slot's result and ``slot_done``
records carry it. With the mode off, metrics and outcomes are those of the
sections above, and every outcome gives a list size of L.

First pass
~~~~~~~~~~

The first pass starts as any decode, with path 0 active at metric 0, and
follows the rules above with a list limit of two:

- A sort keeps survivors 0 and 1 only, ranked as usual, so it keeps
  min(2, 2A) candidates of A active paths. Every other survivor is
  inactive. Only paths 0 and 1 ever become active.
- Frozen leaves, rate-0 nodes and the SPC parity update act on the active
  paths as usual.
- In fast mode the node rules use L = 2. A repetition node makes its one
  sort, a rate-1 node makes T = min(1, Nv) = 1 split (position i_1), and an
  SPC node makes T - 1 = 1 split (t = 2, flipping i_2 and i_1).

The first pass checks the alive bits at the points of the section "Early
termination" (in fast mode, those of "Early termination and the winner")
and stops as soon as no active path is alive for any RNTI slot, whatever
``CTRL.EARLY_TERM`` says. Such a pass would reach its end with no alive
path and lead to the second pass anyway, so the stop changes the cycle
count only.

If the first pass reaches its end with a winner by the rule of the section
"CRC, RNTI and the winner", that winner is the decode's outcome, with a
list size of 2. Note that a winner exists exactly when an active path is
alive for at least one RNTI slot, and that it then has ``ok`` for at least
one slot.

Second pass
~~~~~~~~~~~

A first pass that stops, or ends without an alive path, gives no outcome.
The frame restarts instead and decodes the same mother-code LLRs with the
same code tables and a list of L, from the start state of every decode:
path 0 active at metric 0, the CRC accumulator at 0 and all alive bits set.
Nothing of the first pass carries over. The second pass is an ordinary
decode, stopped early only when ``CTRL.EARLY_TERM`` is set, and its
outcome (``ok`` or ``nodci``) is the decode's, with a list size of L. The
second pass therefore gives exactly the outcome of a decode of the same
LLRs outside adaptive mode.

A decode answered with ``error`` runs neither pass, and its list size is L.

Example: a first-pass node
~~~~~~~~~~~~~~~~~~~~~~~~~~

Take the rate-1 node of the example above in a first pass, path 0 at
metric 0 with α = (+6, -3, +1, +4) and path 1 at metric 2 with
α = (-5, +2, +2, -7). Its one split has candidates 0 to 3 of values 0, 1,
2 and 4, since path 0 flips position 2 at cost 1 and path 1 flips
position 1 at cost 2. Candidates 0 and 1 survive, both from path 0, so the
node ends with path 0 (β = 0 1 0 0, metric 0) and path 1 (β = 0 1 1 0,
metric 1), and the old path 1 is gone.

The SPC node of the earlier example behaves the same way. The parity
update leaves path 0 with β = 0 1 0 1 at metric 0 and path 1 at metric 2.
The one split (t = 2) offers 0, 1, 2 and 7, and the survivors are path 0
(β = 0 1 0 1, metric 0) and path 0 with positions 1 and 3 flipped
(β = 0 0 0 0, metric 1).

PBCH soft combining
-------------------

This section is the rule that rate recovery's history pass, the PBCH code
word unit and the CRC unit's SFN-bit check follow bit for bit. The
reference model implements it in ``dv/model/pbch_combine.py`` and in the
SFN-bit check of its decoder.

A PBCH transport block is repeated in every SS burst of its 80 ms period,
but the SFN bits of the payload and the part of the scrambling sequence
applied to it change from burst to burst. The CRC starts from zero and the
polar code is linear, so when d is the difference of the scrambled payloads
a'' of two bursts, their mother code words differ by exactly the code word
of d. We therefore keep the mother-code LLRs of earlier bursts, flip their
signs where that code word is 1, and add them to the current burst's LLRs
before the decode. Everything else about the decode is unchanged, in every
mode.

History
~~~~~~~

The history has four entries. Each holds 512 mother-code LLRs d(0) to
d(511) of one burst, 8-bit, in the mother buffer's index order (after rate
recovery, so the two copies of a repeated position are already added), a
valid bit and an 8-bit tag. Soft and hard reset clear every valid bit, and
nothing else clears one.

A history candidate makes one pass over its mother-code buffer after rate
recovery has filled it and before its decode starts. The pass uses:

===================  ======  =====================================================
Input                Bits    Meaning
===================  ======  =====================================================
own LLRs             512x8   the burst's mother-code LLRs from rate recovery
combine mask         4       entries to add
word k               32      difference word for entry k, d(i) in bit i
tag k                8       tag that word k was computed against
keep, keep entry     1, 2    write this burst to an entry
keep tag             8       tag the kept entry takes
SFN check            1       compare the two SFN bits in the decode
expected SFN bits    2       a''(6) and a''(24) of the current burst
===================  ======  =====================================================

A candidate whose keep entry is in its own combine mask is answered with
``error`` at admission and makes no pass.

Difference code word
~~~~~~~~~~~~~~~~~~~~

Word k holds d(0) to d(31), the difference of a''(0) to a''(31) in the order
in which the payload enters the CRC (section 7.1.3 of TS 38.212), with d(i)
in bit i. Its code word x(0) to x(511) is formed as the encoder forms a
PBCH code word, with d in place of the payload:

1. The CRC24C of d is appended with an initial register of 0, giving
   c(0) to c(55), where c(32 + j) = p(j) is the coefficient of x^(23 - j).
2. The PBCH code is K = 56, E = 864, N = 512 (repetition, nothing
   pre-frozen). Its 56 information positions are the 56 most reliable
   indices below 512, by the rule of the section "Frozen set and
   information bits". The k-th of them in increasing index order, which is
   also the decoding order, gets u = c(Π(k)), with Π the input interleaver
   at K = 56. All other u are 0.
3. x = u G_512, the polar transform over all 512 positions: nine stages of
   XOR, in stage s every x(i) whose index bit s is 0 takes x(i) xor
   x(i + 2^s).

x(n) applies to d(n) of the buffer. The interleaver and the positions are
constants of the block, computed by constant functions and checked against
py3gpp entry by entry. For example, the positions run 247, 253, 254, 255,
367, ..., 510, 511, and Π starts 0, 2, 3, 5, 7, 10. The word with d(0) = 1
alone has the CRC bits 1110 0011 0001 1000 1100 0010 and a code word of
weight 224 whose first ones are at 0, 1, 2, 3, 5, 8, 12 and 13. A word of 0
gives a code word of 0.

The sum
~~~~~~~

The combined set is the set of entries k in the combine mask that are valid
and hold tag k when the pass starts. Every other entry of the mask is
skipped and left out of the reported mask. For every position n the own LLR
and the LLR of every combined entry, negated where that entry's code word
is 1, are added in full precision and the sum is saturated once:

.. code-block:: text

   s(n) = own(n) + sum over combined k of (x_k(n) = 1 ? -h_k(n) : h_k(n))
   d(n) = min(127, max(-127, s(n)))

The result does not depend on the order of the entries. For example, own
+62 with entries +62, +62 and -62 gives 124, whereas saturating after every
entry would give 65. Note that the sum needs 11 bits: with no keep all four
entries may be combined, and five values of ±127 reach ±635. PBCH LLRs from
rate recovery stay within ±62, so 10 bits hold every sum that real traffic
produces, but the rule is the full-precision sum. The decode then reads
d(0) to d(511), and an adaptive restart reads the same combined buffer.

Keeping a burst
~~~~~~~~~~~~~~~

A keep into an entry that is already valid with the keep tag writes
nothing, so several hypotheses of one burst can all keep it. Any other keep
clears the entry's valid bit when the pass starts, writes the own LLRs
(never the combined ones) into the entry row by row, in 16 rows of 32 LLRs,
and sets the valid bit and the tag at the end of the pass. The keep entry
is never in the combined set, so a pass never reads what it writes.

An abort or a deadline expiry during the pass stops it, and a keep that was
writing leaves its entry invalid. A candidate answered without a pass
(``error``, or ``late`` before its pass) changes no entry.

The result record of a history candidate gives:

================  =================================================================
Field             Meaning
================  =================================================================
keep entry        the keep entry, as in the descriptor
kept              1 when, at the end of this candidate's pass, the keep entry was
                  valid with the keep tag, that is for every completed pass with keep
combined mask     the combined set actually used
================  =================================================================

SFN-bit check
~~~~~~~~~~~~~

Under a wrong SFN hypothesis the flipped entry is the code word of another
valid payload, so the sum can pass the CRC with the payload of another SFN.
With the SFN check on, a PBCH decode therefore compares the decided payload
bits a(6) and a(24) (original bit indices, so a''(6) and a''(24), the 3rd
and the 2nd LSB of the SFN, which are sent unscrambled) with the expected
bits. A path whose decided bit differs loses its alive bit, as for an RNTI
mismatch at a CRC bit, and the bit is compared at the point where the path
applies it to its CRC accumulator: at its information leaf (leaf 469 for
a(6) and 441 for a(24)) or, in fast mode, when its node's bits are applied.
The winner rule is unchanged, so a path that failed the check never wins.

With early termination enabled, the two checked leaves are also check
points of the standard decoder (fast mode already checks after every
information bit), and a decode stops there when no active path is left
alive. Leaf 441 comes before the first CRC leaf (446).
Alive bits are only ever cleared, so the record is the same with and
without early termination except for the cycle count. An adaptive decode
applies the check in both passes. With the check off, the decode is the
decode of the earlier sections.

Firmware's difference words
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Firmware computes each hypothesis from the cell identity, the half-frame
bit, the SFN of the kept burst and the hypothesised SFN of the current
burst, with the MIB bits of both bursts equal. It builds both payloads a''
by sections 7.1.1 and 7.1.2 and XORs them. The expected SFN bits are the
hypothesis's SFN bits 2 and 1, which sit at a''(6) and a''(24) (G(7) and
G(8) of the payload interleaver). For example, for cell 321 with bursts two
frames apart, the hypothesis that the current SFN is 300 (kept 298) has the
word 0xCB69C65A and expects a''(6) = 1 and a''(24) = 0, and the hypothesis
298 (kept 296) has 0x9B92C534 and expects 0 and 1. The words of bursts in
one 80 ms period do not depend on the MIB, but a kept burst in the previous
period differs from the current one in SFN bit 3 and possibly in the SFN
bits that the MIB carries, and the hypothesis must name both SFNs.
