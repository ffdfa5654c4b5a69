UCI encoder
===========

The UCI encoder (``rsl_uci_enc``) turns one ``uci`` job into ``ceil(E/8)``
bytes on the uplink stream. It covers UCI of TS 38.212 sections 6.3.1.2 to
6.3.1.5 on the PUCCH and PUSCH polar path: A from 12 to 1,706, CRC6 or CRC11,
N up to 1,024, parity-check bits, bit selection and the coded-bit
interleaver, with E up to 8,192 for one code block and up to 16,385 for a
job split into two. The sequencer refuses every other job before it reaches
the encoder (see the Interface specification, Admission and errors, and
Uplink stream for the segmentation rules).

The encoder is two units with a valid/ready hand-off between them. The front
end (``rsl_uci_front``) fetches the payload through the host, computes the
CRC, builds the frozen and parity-check sets with its own ``rsl_code_frozen``
(n_max 10, three parity-check bits), places the bits on u, applies the
polar transform and the sub-block interleaver, and hands over y(n) for n
below N. The back end (``rsl_uci_back``) applies bit selection and the
coded-bit interleaver, writes f into one half of a two-half buffer, and
streams the other half. A one-segment job therefore overlaps the stream of
the job before it. A two-segment job goes through both units as two codes,
one per segment, and its two halves leave as one packet.

Every handshake is valid/ready: a transfer happens in a cycle where both are
high, valid never depends on ready, and the payload is held while valid is
high and ready is low. Types are those of ``rsl_pkg``, ``rsl_seq_pkg`` and
``rsl_uci_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_clear``
     - in
     - soft reset, taken into ``clear_r`` first (see Timing below)
   * - ``i_job_valid``, ``o_job_ready``, ``i_job``
     - in/out/in
     - jobs (``uci_job_t``) in admission order; the sequencer sends only
       jobs that pass the admission checks
   * - ``o_pay_req_valid``, ``i_pay_req_ready``, ``o_pay_req_addr``,
       ``o_pay_req_beats``
     - out/in/out/out
     - payload reads, one of ``ceil(A/128)`` beats from the job's address
       for a one-segment job and two for a two-segment job (Interface
       specification, Uplink stream)
   * - ``i_pay_valid``, ``o_pay_ready``, ``i_pay_data``, ``i_pay_last``,
       ``i_pay_error``
     - in/out/in/in/in
     - payload beats in order; beat b holds a(128b + t) in bit t, and bits
       at and above A are ignored
   * - ``o_uplink_*``, ``i_uplink_tready``
     - out/in
     - the uplink stream of the Interface specification
   * - ``o_uplink_busy``
     - out
     - a packet's first beat has been presented and its ``TLAST`` has not
       been taken
   * - ``o_done_valid``, ``i_done_ready``, ``o_done``
     - out/in/out
     - one ``uci_done_t`` per job, in job order

Between the two units, ``o_code`` (``uci_code_t``) carries the job's tag,
ring index, admission time, E (E_r for a segment), N, the bit selection
mode, the segment flags (two segments, segment 1, odd E) and an error flag,
and ``o_code_bits`` carries y(n) in bit n, with zeros from N up.

Encoding
--------

The CRC is CRC6 (g(x) = x^6 + x^5 + 1) for A of 12 to 19 and CRC11
(g(x) = x^11 + x^10 + x^9 + x^5 + 1) for A of 20 or more, over a(0) first
with a zero register, and c is a followed by the parity bits, the
coefficient of x^(L-1) first. K is A + L. There is no input interleaver.

N follows section 5.3.1 with n_max 10 on K and E. With K of 18 to 25 there
are three parity-check bits. Two of them go to the two least reliable of the
K + 3 chosen positions. When E - K + 3 > 192 the third goes to the position
of minimum row weight among the K most reliable chosen positions, the most
reliable one on ties, as section 5.3.1.2 reads. Otherwise the third goes to
the third least reliable position. Parity-check bits take the value of the
five-bit cyclic register of section 5.3.1.2.

Bit selection repeats y when E is at least N, punctures the first N - E
bits of y when 16K is at most 7E, and shortens (keeps the first E) otherwise.
The coded-bit interleaver writes e row by row into the triangle of the
smallest T with T(T + 1)/2 at least E and reads it column by column,
skipping empty cells.

A two-segment job is two such codes with the same K_r and E_r, one per
segment, each with CRC11 and no parity-check bits (Interface specification,
Uplink stream). The rules above apply to each segment with K = K_r and
E = E_r. The CRC of segment 0 covers its filler bit too, but a leading zero
leaves a register that starts at zero unchanged, so segment 0's CRC is that
of a(0) to a(s - 1) alone. For example, A = 1,706 and E = 16,384 give
K_r = 864, E_r = 8,192 and N = 1,024 with repetition in both segments.

Front end
---------

The front end takes a job only when it is idle. In that cycle it decides
whether the job has one segment or two and starts its own ``rsl_code_frozen``
with the K and E of the job's code. For a one-segment job these are K = A + L
and E, with parity-check bits when K is 18 to 25, and with the weight bit
when E - K + 3 > 192. Two-segment jobs are described below. From the next
cycle the front end asks the host for the payload beats, so the fetch and the
build run side by side.

The payload read (``rsl_uci_fetch``) registers each beat with the bits
outside the segment cleared, which for a one-segment job are the bits at and
above A. The CRC takes a whole beat a cycle, with a constant matrix for the
beat's 128 bits and one for the register. The last beat is padded with
Z = 128 ceil(A/128) - A zeros, so at the end the register holds the CRC of a
followed by Z zeros, which is the CRC of a times x^Z mod g. Since g(0) = 1, x
has an inverse mod g, and we undo the padding with seven conditional steps,
the constant matrix of x^-(2^k) for each bit k of Z, in two register stages.
For example, A = 12 gives Z = 116, and the steps for x^-4, x^-16, x^-32 and
x^-64 are applied. CRC6 and CRC11 both run, A picks one, and its bits are
ORed into the c register at positions A to A + L - 1.

Beside the CRC, the read writes the beats into a 1,024-bit register that
will hold c. Each word of c is cut from the pair of the beat just registered
(high half) and the beat before it (low half). Word w takes the 128 bits from
bit D of the pair, with D fixed for the read. A one-segment job has D = 128,
so word w is simply beat w, written two cycles after the beat arrives. The
other values of D serve the two-segment jobs.

Once both the build and the CRC are done, u is placed 32 positions a cycle,
N/32 words in all, in three register stages. The first selects the word's
frozen and parity-check flags from the build, the second counts the
information positions ahead of each lane with a prefix tree, and the third
places the word. The c register shifts right by each word's information
count, so its low 32 bits always hold the next bits of c, and lane i takes
bit ahead(i) of them. A parity-check lane takes the running parity of the
earlier information bits with the same index mod 5. We keep those five
parities indexed relative to the word's first position. Because a word is 32
positions and 32 mod 5 is 2, the register is rotated by two after each word.
Frozen lanes and every position from N up stay 0.

The next job is taken in the cycle after its last word is placed, and u
moves on into the polar transform. The transform always works on 1,024
positions, since zeros from N up stay zero and the first N outputs are those
of the N-point transform. Its ten butterfly stages are split into two halves
of five with a register between. The second half feeds the sub-block
interleaver, a six-way select by N for every output bit, which loads the
output register directly. Five XOR levels and the select fit easily in the
clock period, so we do not register more often. Each of u, the half-way
register and the output register holds its job until the next one is free,
and ``o_code_valid`` is the output register's valid bit unless the code there
is held (see below).

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Cycles
   * - payload fetch
     - request, beat register, word register
     - M + B after the request is taken
   * - CRC
     - CRC register, two registers for the padding steps
     - 4 after the last beat
   * - code build
     - inside ``rsl_code_frozen``
     - 75
   * - placement
     - select, count, u
     - N/32 + 2
   * - transform, first half
     - half-way register
     - 1
   * - transform, second half, interleaver
     - output register
     - 1

B is the number of beats of the read, and M is the number of cycles from the
handshake of the payload request to that of the first beat. The stages
overlap, and the formulas under Timing also count the cycles in which one
stage hands its job to the next, so they are not the plain sum of this
column.

A beat with ``i_pay_error`` marks the job. The front end still takes every
beat of the read and places the job as usual, and hands it over with
``error`` set and code bits that carry no meaning. The same happens when the
build cannot find K + n_PC usable positions. That cannot happen for an
admitted job, because admission refuses E below K + 3 where there are
parity-check bits, the only case in which shortening leaves too few
positions.

While ``clear_r`` is high the front end takes no job and makes no payload
request. It cancels the build and the CRC, drops every job it holds,
including one waiting on ``o_code_valid`` and one between its two segments,
and keeps ``o_code_valid`` low. The host drops the payload beats of a read in
flight by itself.

Two-segment jobs
~~~~~~~~~~~~~~~~

A job has two segments when A is 1,013 or more, or when A is 360 or more and
E is 1,088 or more. Let A' be A rounded up to even, F = A' - A the filler and
s = floor(A/2) = A'/2 - F the first payload bit of segment 1. Both segments
use the same code, so the build runs once, with K_r = A'/2 + 11,
E_r = floor(E/2) and no parity-check bits, and both placements use its
result. These values are shifts and small adds of the job's fields,
registered as the job is taken.

The segments then run one after the other through the fetch, the CRC, the
placement and the transform, each with its own payload read.

.. list-table::
   :header-rows: 1

   * - Read
     - Beats
     - Address
     - Bits kept
     - D
     - Z
   * - one segment
     - ceil(A/128)
     - address
     - a(0) to a(A - 1)
     - 128
     - 128 ceil(A/128) - A
   * - segment 0
     - ceil(s/128)
     - address
     - a(0) to a(s - 1)
     - 127 when F = 1, else 128
     - 128 ceil(s/128) - s
   * - segment 1
     - floor((A - 1)/128) - floor(s/128) + 1
     - address + 16 floor(s/128)
     - a(s) to a(A - 1)
     - s mod 128, or 128 when that is 0
     - 128 ceil(A/128) - A

With D = 127 every bit moves up by one, and c(0) is the zero filler. With
D = s mod 128, bit a(s) lands at c(0), and beat 0 of the read yields no word
of its own. When D is below 128, one more word is cut after the last beat,
with zeros in the high half. The cut is a 128-bit funnel of seven mux levels
between the beat and word registers, so no 1,024-bit shifter is needed, and
the last word is in c the cycle before the CRC is added. The CRC register
starts at zero, so the bits cleared ahead of a segment leave it unchanged,
and only the padding Z behind it is undone. The CRC goes to c(A'/2) to
c(A'/2 + 10).

For example, A = 1,013 at 0x1000 gives F = 1, s = 506 and K_r = 518. Segment
0 reads four beats at 0x1000 and places c = 0, a(0), ..., a(505), followed by
its CRC. Segment 1 reads beats 3 to 7 from 0x1030, keeps bits 122 and up of
its first beat and cuts with D = 122, so c = a(506), ..., a(1012), followed by
its CRC. Beat 3 is read by both.

Segment 1's read is requested in the cycle after segment 0's last word is
placed, when c is free again. Segment 0's code moves on through u and the
transform with a hold bit beside it, and ``o_code_valid`` stays low while the
output register holds a held code. In the cycle after segment 1's last beat
is taken, every hold bit clears and the job's read errors are merged into the
held code. Segment 1 follows through the same stages. No other job starts
before segment 1 is placed, so no other code comes between the two. A read
error on any beat of either read, or a failed build, leaves segment 0's code
as the job's only code, with ``error`` set, and segment 1 is placed but not
loaded into u. The back end therefore knows whether a job failed when it
sees the job's first code.

.. list-table::
   :header-rows: 1

   * - Job
     - Codes handed over
     - ``e``
     - ``two_segments``, ``segment``
     - ``e_odd``
   * - one segment
     - one
     - E
     - 0, 0
     - 0
   * - two segments
     - segment 0, then segment 1
     - E_r
     - 1, 0, then 1, 1
     - E mod 2
   * - two segments, with an error
     - one, with ``error`` set
     - E_r
     - 1, 0
     - E mod 2

Timing
~~~~~~

With the back end ready to take the code, ``o_code_valid`` rises

   max(82, M + B + 10) + N/32

cycles after a one-segment job's handshake, when the host takes the request
in the cycle after the job and returns the beats back to back. The build's
75 cycles set the first term unless M is above about 70. For example, A = 12
with N = 32 and M = 10 gives 83 cycles, and A = 1,012 with N = 1,024 gives
114 cycles for M = 10 and 150 cycles for M = 100.

The next job is taken two cycles before the code is offered, so the front
end hands over a job every max(80, M + B + 8) + N/32 cycles when it has work
waiting. That is 81 to 112 cycles for a short fetch, and it is the pace of
the encoder for jobs whose packet takes fewer cycles, that is E below about
650 to 900.

For a two-segment job, let M0 and B0 be M and B of segment 0's read, M1 and
B1 those of segment 1's read, and P = max(77, M0 + B0 + 5) the cycle in
which segment 0's placement starts. Segment 1's request is offered
P + N/32 + 3 cycles after the job's handshake. When the host takes each
request in the cycle it is offered and returns the beats back to back, and
the back end takes segment 0's code as soon as it is offered, the two codes
are offered

   P + N/32 + M1 + B1 + 4 (segment 0)

   P + 2N/32 + M1 + B1 + 12 (segment 1)

cycles after the handshake. For example, A = 1,706 and E = 16,385 with
M = 10 for both reads give N = 1,024, B0 = 7 and B1 = 8, so the codes come
after 131 and 171 cycles. A = 360 and E = 1,088 give N = 512 and
B0 = B1 = 2, so they come after 109 and 133 cycles.

The next job is again taken two cycles before the last code is offered, so
back-to-back two-segment jobs are taken every P + 2N/32 + M1 + B1 + 10
cycles, 131 to 169 cycles for M = 10. A two-segment packet takes at least
130 cycles on the stream (A = 1,013, E = 1,036). We do not request segment 1 during segment 0's
placement, because its beats would have nowhere to go while c is walked, and
the overlap would save only M1 + B1 + 4 cycles a job.

Back end
--------

The back end copies y into a 1,024-bit register of its own when it takes a
code, so the front end can start on the next code at once. It never builds e.
The walker reads the interleaver's triangle straight out of y. For cell
(i, j) it works out the index k = rowstart(i) + j into e, and bit selection
turns k into a position of y: k mod N when repeating, k + N - E when
puncturing, and k when shortening. Both are a 10-bit add and a mask, because
N is a power of two.

T comes from 128 compares of E against the triangle numbers in the set-up
cycle. The walker then goes down one column at a time, 16 rows a cycle. It
holds the index of its current cell and that row's length T - i in
registers, and lane l (row i + l) adds l(T - i) - l(l - 1)/2 to the index
with shift-adds. A lane is valid while its row is inside the column and its
index is below E, so the valid lanes are always a prefix. When a column ends
inside a cycle, the next cycle starts at row 0 of the next column. For
example, E = 100 gives T = 14 with 5 empty cells at the end of the triangle,
and the columns hold 12, 11, 11, 11, 10, 9 and so on down to 1 cells. Each
column fits in one cycle, so the walk takes 14 cycles. With E = 8,192 the
first columns need eight cycles each and the walk takes 576 cycles.

Each lane picks its bit in two register stages, first one bit out of every
32-bit group of y and then one of the 32 groups. The packer appends the
valid lanes to a 64-bit word and writes each full word, and the last partial
one, into the job's buffer half. Bits above E in the last word are 0.

The buffer is ``rsl_ram_1r1w`` with 256 words of 64 bits, which maps to two
128 x 64 register-file macros. Half h is words 128h to 128h + 127, and f(j)
is bit j mod 64 of word j / 64 of the half. The halves take turns, one per
walk. A one-segment job owns its half from the moment the walker claims it
until the ``TLAST`` of its packet is taken, so the walker can fill the other
half for the next job while this one is streamed. An error job takes no half
and no walker time.

The stream reads the words of each written half, in walk order, into a
queue of three words, one read a cycle. The loader sends byte b mod 8 of the
head word as beat b and refills the output register whenever it is empty or
being taken, so a packet goes out at one beat a cycle while ``TREADY`` is
high. After the last word of a half has been read, the reader moves on to
the other half as soon as it is written. The next packet's first word is
then already in the queue when the current ``TLAST`` is taken.

Completions wait in job order in a queue of four entries. The head is
offered at once for an error job, and for a streamed job in the cycle after
its ``TLAST`` is taken. A stalled completion holds back only the
completions behind it, never the stream. A code is taken when the queue has
room and, unless it is an error job, the walker is idle. Segment 1's code
needs only the idle walker, because its job's entry came with segment 0.

Under ``clear_r`` the walker stops at once and no new packet is started. The
packet whose first beat is out reads its remaining words and runs to its
``TLAST``. In the cycle after that, or at once if no packet is out, the back
end empties its buffer halves, word queue and completion queue. This also
holds if the clear ends before the packet has ended.

Two-segment jobs
~~~~~~~~~~~~~~~~

A two-segment job arrives as segment 0's code and then segment 1's, both
with e = E_r, and the walker treats each as a code of its own. Segment 0 is
walked into one half and segment 1 into the other, so each half holds E_r
bits laid out as for a one-segment job. The job's completion entry is taken
with segment 0. Segment 1 only needs the walker to be idle, because it takes
no entry, so a job that we have begun always finishes even while the
completion queue is full.

We join the two segments in the stream rather than in the walker. The
packet is segment 0's half and then segment 1's half read as one stream of
bits, followed by one zero bit when E is odd. Let E_r = 8q + d with d below
8. Beats 0 to q - 1 are the first bytes of segment 0's half, as in a
one-segment packet. When d is 0 the boundary falls on a byte edge, and beat
q is simply the first byte of segment 1's half. Otherwise beat q holds
segment 0's last d bits in its low bits and the first 8 - d bits of segment
1 above them. The loader reads that byte from the second queue entry, which
is always segment 1's first word by then. From there on every byte of
segment 1 goes out shifted up by d, and its top d bits are carried into the
next beat. Let o be 1 for an odd E and 0 otherwise. When 2d + o exceeds 8,
or when d is 0 and E is odd, the last bits do not fit in the beats of
segment 1's own bytes, and the packet ends with a tail beat that reads no
word and holds only carried bits or the zero bit. The packet therefore has
2q + ceil((2d + o)/8) beats, which is ceil(E/8) as for any job. ``TUSER``
carries the job's tag on every beat and the valid bits of E on the last
one, and only the last beat has ``TLAST``.

For example, A = 1,013 and E = 1,039 give E_r = 519, q = 64 and d = 7.
Beat 64 holds bits 512 to 518 of segment 0 and bit 0 of segment 1. Beats
65 to 128 each hold the top seven bits of one byte of segment 1 with the
lowest bit of the next byte above them, and the tail beat 129 holds the
last six bits of segment 1 and the zero bit, so it has 7 valid bits.

A packet's first beat waits until every segment of its job is written,
which we track with one flag per half that is set when the job's last walk
ends and cleared when its first beat is loaded. With both halves written and
the reader ahead of the loader, a two-segment packet runs at one beat a
cycle while ``TREADY`` is high, and the boundary beat costs no cycle. The
beat that holds segment 0's last bit frees segment 0's half once it is
taken, so the next job can walk into that half while segment 1 is sent.
Segment 1's half is freed at the ``TLAST``. A ``TREADY`` stall holds the
output register, so the beats do not change anywhere, the boundary beat
included.

A two-segment job whose read failed arrives as one error code and is
handled like any other error job. Under ``clear_r`` the packet whose first
beat is out also reads segment 1's half and runs to its ``TLAST``. A job
that has sent nothing is dropped with both segments, whether it is between
its two walks, waiting for a half or waiting for its first beat.

Timing
~~~~~~

Let W be the number of walk cycles, the sum over the T columns of
ceil(c_j / 16), where c_j is the number of filled cells of column j. The
columns hold E cells in all and c_j is at most T - j, so W lies between
E / 16 and (E + 15T) / 16. From the cycle in which a code is taken, the
first beat is presented W + 9 cycles later: the copy of y, one set-up
cycle, W walk cycles, three lane stages, the buffer write, the read, the
queue and the output register. This figure needs both halves free, or else the walk waits
for the older packet's ``TLAST``.

The walker needs W + 6 cycles per job and a packet needs ceil(E/8) cycles on
the stream. Back-to-back jobs follow each other with no gap whenever the
next job's half has been written by the time the current ``TLAST`` is taken,
which holds in a run of equal jobs with E above 360 when the front end
keeps up. For smaller jobs the walker is the slower one. The gap is then
W + 6 - ceil(E/8) cycles (9 for E = 21), or up to two cycles more where the
walk also waited for its half to be freed.

Jobs of very different sizes can leave the stream idle. When jobs of E =
8,192 and E = 21 alternate, the third job cannot claim a half until the
first one's ``TLAST``, because the small job holds the other half, and its
walk of about 585 cycles is hidden behind only three beats. The stream then
carries about 1,027 beats in 1,610 cycles. No requirement sets the uplink's
throughput for such a mix, so we keep the simple ownership rule.

The figures below follow from these formulas, with ``TREADY`` held high,
the back end idle for the latency, and a run of equal jobs, each code
offered as soon as the back end can take it, for the gap.

.. list-table::
   :header-rows: 1

   * - E
     - T
     - W
     - Code to first beat (cycles)
     - Gap between back-to-back jobs (cycles)
   * - 21
     - 6
     - 6
     - 15
     - 9
   * - 64
     - 11
     - 11
     - 20
     - 9
   * - 100
     - 14
     - 14
     - 23
     - 7
   * - 200
     - 20
     - 20
     - 29
     - 1 to 2
   * - 512
     - 32
     - 48
     - 57
     - 0
   * - 1,024
     - 45
     - 87
     - 96
     - 0
   * - 4,096
     - 91
     - 295
     - 304
     - 0
   * - 8,192
     - 128
     - 576
     - 585
     - 0

For a two-segment job, T and W are those of E_r, and both segments walk in
W cycles. Segment 1 is claimed in the cycle after its code is taken, or in
the cycle after the ``TLAST`` that frees its half, whichever is later, and
the first beat is presented W + 7 cycles after the later of those two takes.
That is two cycles less than for a one-segment walk, because segment 0's
words are already in the queue and only the flag of the last walk is
waited for. With the back end idle, segment 1's code can be taken W + 6
cycles after segment 0's, and the first beat follows 2W + 13 cycles after
segment 0's code is taken.

In general, let t0 be the cycle in which segment 0's code is taken, R0 the
cycle in which the beat that frees segment 0's half is taken, and R1 the
cycle in which the ``TLAST`` of the packet before is taken. R0 is the end
beat of segment 0 of the job before when that job has two segments, and
the ``TLAST`` of the packet before that one otherwise. With segment 1's code
offered as soon as it can be taken, the first beat is presented in cycle

   max(max(t0, R0) + W + 6, R1) + W + 7.

A one-segment job that follows a two-segment job is claimed once the end
beat of segment 0 is taken, so its first beat comes W' + 9 cycles after the
later of its own take and that beat, where W' is its own walk, but never
before the cycle after the two-segment packet's ``TLAST`` is taken.

With ``TREADY`` held high, S = ceil(E/8) - ceil(E_r/8) beats follow the
beat that ends segment 0. The gaps between packets, when every code is
offered as soon as the back end can take it, are then as follows.

.. list-table::
   :header-rows: 1

   * - Packet before
     - Packet after
     - Gap (cycles)
   * - two segments, E
     - two segments, same E
     - max(W + 6, 2W + 12 - S)
   * - two segments, E
     - one segment, E'
     - max(0, W' + 8 - S)
   * - one segment
     - two segments, E
     - W + 6 when segment 1's code has been taken by the ``TLAST`` before,
       else from the rule above

Back-to-back jobs of E = 16,384 leave a gap of 582 cycles, about one walk,
per 2,048-beat packet, because segment 1 of the next job cannot be walked
until the ``TLAST`` frees its half. A mix of sizes can leave larger gaps.
After a short one-segment packet, the next two-segment job must wait for
the ``TLAST`` before that packet to walk its segment 0, so E = 100 followed
by E = 16,384 (after an E = 16,384 job) leaves 1,151 cycles. As for
one-segment jobs, no requirement sets the uplink's throughput for such a
mix.

.. list-table::
   :header-rows: 1

   * - E
     - E_r
     - T
     - W
     - Segment 0 to first beat (cycles)
     - Segment 1 to first beat (cycles)
     - Gap between back-to-back jobs (cycles)
   * - 1,036
     - 518
     - 32
     - 48
     - 109
     - 55
     - 54
   * - 1,088
     - 544
     - 33
     - 50
     - 113
     - 57
     - 56
   * - 2,048
     - 1,024
     - 45
     - 87
     - 187
     - 94
     - 93
   * - 4,097
     - 2,048
     - 64
     - 160
     - 333
     - 167
     - 166
   * - 8,192
     - 4,096
     - 91
     - 295
     - 603
     - 302
     - 301
   * - 16,384
     - 8,192
     - 128
     - 576
     - 1,165
     - 583
     - 582

A two-segment job followed by a one-segment job of E' = 8,192 (W' = 576)
leaves no gap after E = 16,384, where S = 1,024, and 459 cycles after
E = 2,000, where S = 125.

Completions and resets
----------------------

A job's ``uci_done`` is ``ok`` and is offered in the cycle after its
``TLAST`` is taken. A job whose payload read returns an error on any beat
sends no beat and gets ``uci_done`` with ``error``, after the ``uci_done``
of the job before it. Completions keep job order. The job, not the
segment, is the unit here. A two-segment job gets exactly one ``uci_done``,
whose entry is taken with segment 0's code, or with the single error code
when a read of either segment failed.

``i_clear`` is the host's soft reset. The encoder takes it into one
register, ``clear_r``, and its front end, back end and assertions use only
that register, so no output depends on ``i_clear`` in the same cycle. The
encoder therefore sees the clear from the cycle after the host raises it
until the cycle after the host drops it, as the sequencer and the result
writer do. While ``clear_r`` is high the encoder takes no job, drops every
job that has not presented its first beat, and offers no completion. A job
or completion that was waiting for its ready is withdrawn, and the unit at
the other end clears in the same cycle, so the stability rule of the
handshakes applies only outside the clear. The host stops its payload port
a cycle earlier, in the cycle it raises ``i_clear``, and the encoder simply
sees no ready and no beat there. A two-segment job that has sent nothing is
dropped with both segments.

Note that in the first cycle of the host's clear the encoder still works
as usual, so a packet can start then. Its ``o_uplink_busy`` rises in the
next cycle, and it runs to its ``TLAST`` like any packet already out, even
if the host has ended the clear by then.

While four completions wait, for example behind a full result ring, the
back end takes no new job. It still takes segment 1 of a job whose segment 0
it holds, and the jobs it already holds are still streamed. A packet whose
first beat has been presented runs to its ``TLAST``, with ``o_uplink_busy``
high, so the host waits for it before it ends the soft reset. This holds
for a two-segment packet as well, which reads segment 1's half under the
soft reset. From the first clock edge with ``i_rst_n`` low,
``o_uplink_tvalid`` is low and a packet in flight ends without ``TLAST``.
The uplink chain shares the reset and drops the partial packet.
