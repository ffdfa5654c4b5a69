UCI encoder
===========

The UCI encoder (``rsl_uci_enc``) turns one ``uci`` job into ``ceil(E/8)``
bytes on the uplink stream. It covers single-segment UCI of TS 38.212
sections 6.3.1.2 to 6.3.1.4: A from 12 to 1,012, CRC6 or CRC11, N up to
1,024, parity-check bits, bit selection and the coded-bit interleaver, with E
up to 8,192. The sequencer refuses every other job before it reaches the
encoder (see the Interface specification, Admission and errors).

The encoder is two units with a valid/ready hand-off between them. The front
end (``rsl_uci_front``) fetches the payload through the host, computes the
CRC, builds the frozen and parity-check sets with its own ``rsl_code_frozen``
(n_max 10, three parity-check bits), places the bits on u, applies the
polar transform and the sub-block interleaver, and hands over y(n) for n
below N. The back end (``rsl_uci_back``) applies bit selection and the
coded-bit interleaver, writes f into one half of a two-job buffer, and
streams the other half. A job therefore overlaps the stream of the job
before it.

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
     - soft reset, see below
   * - ``i_job_valid``, ``o_job_ready``, ``i_job``
     - in/out/in
     - jobs (``uci_job_t``) in admission order; the sequencer sends only
       jobs that pass the admission checks
   * - ``o_pay_req_valid``, ``i_pay_req_ready``, ``o_pay_req_addr``,
       ``o_pay_req_beats``
     - out/in/out/out
     - payload read of ``ceil(A/128)`` beats from the job's address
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
ring index, admission time, E, N, the bit selection mode and an error flag,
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

Completions and resets
----------------------

A job's ``uci_done`` is ``ok`` and is offered in the cycle after its
``TLAST`` is taken. A job whose payload read returns an error on any beat
sends no beat and gets ``uci_done`` with ``error``, after the ``uci_done``
of the job before it. Completions keep job order.

``i_clear`` is the host's soft reset. While it is high the encoder takes no
job, drops every job that has not presented its first beat, and offers no
completion. A packet whose first beat has been presented runs to its
``TLAST``, with ``o_uplink_busy`` high, so the host waits for it before it
ends the soft reset. From the first clock edge with ``i_rst_n`` low,
``o_uplink_tvalid`` is low and a packet in flight ends without ``TLAST``.
The uplink chain shares the reset and drops the partial packet.
