=======================================
Nantahala-ATS interface specification
=======================================

Nantahala-ATS is an IEEE 802.1Qcr asynchronous traffic shaper. It takes one
descriptor per frame copy from the switch relay, charges the (b, r) token bucket
of the frame's stream and either discards the frame or links its descriptor into
one of the shared queues, whose heads are offered to their egress port once local
time reaches their eligibility time. The frame data never enters the block, and
everything runs on one clock with one synchronous reset and an APB4 slave for
configuration.

This document specifies what is seen at the ports and registers. A reference
model and tests can be written from it alone.


Sizes
=====

The top module ``nat_ats`` has five parameters. The release size is the default.
The formal proofs run at the smaller size, once with two ports of two queues and
once with one port of four queues.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 56

   * - Parameter
     - Release
     - Formal
     - Meaning
   * - ``NUM_PORTS``
     - 8
     - 2 or 1
     - ingress and egress ports
   * - ``QUEUES_PER_PORT``
     - 16
     - 2 or 4
     - shared queues of each egress port
   * - ``NUM_STREAMS``
     - 1,024
     - 4
     - stream buckets
   * - ``NUM_GROUPS``
     - 128
     - 2
     - groups (group eligibility time and maximum residence time)
   * - ``NUM_DESCRIPTORS``
     - 4,096
     - 16
     - descriptors shared by all queues

The following quantities are derived from them. ``width_of(n)`` is
``ceil(log2(n))``, but at least 1.

.. list-table::
   :header-rows: 1
   :widths: 22 38 12 14

   * - Name
     - Definition
     - Release
     - Formal (2 x 2)
   * - ``NUM_QUEUES``
     - ``NUM_PORTS * QUEUES_PER_PORT``
     - 128
     - 4
   * - ``NUM_OFFERS``
     - ``2 * NUM_PORTS``
     - 16
     - 4
   * - ``PORT_W``
     - ``width_of(NUM_PORTS)``
     - 3
     - 1
   * - ``STREAM_W``
     - ``width_of(NUM_STREAMS)``
     - 10
     - 2
   * - ``QUEUE_W``
     - ``width_of(NUM_QUEUES)``
     - 7
     - 2
   * - ``GROUP_W``
     - ``width_of(NUM_GROUPS)``
     - 7
     - 1
   * - ``COUNT_W``
     - ``ceil(log2(NUM_DESCRIPTORS + 1))``
     - 13
     - 5

Every table must fit its register window, so ``NUM_PORTS`` is at most 8,
``NUM_QUEUES`` at most 128, ``NUM_STREAMS`` at most 1,024 and ``NUM_GROUPS`` at
most 128. ``NUM_DESCRIPTORS`` is a power of two from 16 to 4,096.


Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 24 6 26 8 36

   * - Port
     - Dir
     - Width
     - Release
     - Description
   * - ``clk``
     - in
     - 1
     - 1
     - clock, 480 MHz at release
   * - ``rst_n``
     - in
     - 1
     - 1
     - synchronous reset, active low
   * - ``local_time``
     - in
     - 48
     - 48
     - free-running local time
   * - ``paddr``
     - in
     - 12
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - 32
     - APB4 read data
   * - ``pready``, ``pslverr``
     - out
     - 1 each
     - 1
     - APB4 completion and error
   * - ``in_valid``
     - in
     - 1
     - 1
     - descriptor present
   * - ``in_ready``
     - out
     - 1
     - 1
     - descriptor taken
   * - ``in_buffer``
     - in
     - 16
     - 16
     - buffer pointer, opaque to the block
   * - ``in_length``
     - in
     - 14
     - 14
     - frame length in bytes
   * - ``in_stream``
     - in
     - ``STREAM_W``
     - 10
     - stream handle
   * - ``in_ingress_port``
     - in
     - ``PORT_W``
     - 3
     - port the frame arrived on
   * - ``in_egress_port``
     - in
     - ``PORT_W``
     - 3
     - port the copy leaves on
   * - ``in_class``
     - in
     - 1
     - 1
     - ATS class, 1 is the higher
   * - ``in_arrival_time``
     - in
     - 48
     - 48
     - arrival time, same format as ``local_time``
   * - ``offer_valid``
     - out
     - ``NUM_OFFERS``
     - 16
     - head offered, one bit per port and class
   * - ``offer_ready``
     - in
     - ``NUM_OFFERS``
     - 16
     - transmission selection takes the offer
   * - ``offer_buffer``
     - out
     - ``NUM_OFFERS * 16``
     - 256
     - buffer pointer of each offer
   * - ``offer_length``
     - out
     - ``NUM_OFFERS * 14``
     - 224
     - length of each offer
   * - ``offer_stream``
     - out
     - ``NUM_OFFERS * STREAM_W``
     - 160
     - stream of each offer
   * - ``offer_eligibility_time``
     - out
     - ``NUM_OFFERS * 48``
     - 768
     - eligibility time of each offer
   * - ``release_valid``
     - out
     - 1
     - 1
     - buffer pointer of a discarded frame present
   * - ``release_ready``
     - in
     - 1
     - 1
     - frame buffer takes it
   * - ``release_buffer``
     - out
     - 16
     - 16
     - buffer pointer of the discarded frame

Offer ``i = 2 * port + class`` uses bit ``i`` of ``offer_valid`` and
``offer_ready`` and bits ``[i*W +: W]`` of each payload vector, where ``W`` is the
payload field width. Offer 7 at release is port 3, class 1.

The payload outputs (``offer_*`` other than ``offer_valid``, ``release_buffer``
and ``prdata``) carry meaning only in a cycle where their valid (``pready`` for
``prdata``) is high. In other cycles they may take any value, unknown included.


Handshakes
==========

Ingress
-------

A descriptor is transferred in a cycle where ``in_valid`` and ``in_ready`` are
both high. Once the relay raises ``in_valid`` it must hold it and the payload
stable until the transfer. ``in_ready`` can fall in any cycle, typically while
the ingress FIFO is full. The order of transfers is the ingress order used
throughout this document.

With every port at line rate with 64-byte frames (38.7 million frames a second
at 480 MHz), ``in_ready`` is low on under 1% of cycles.

Offers
------

An offer is transferred in a cycle where ``offer_valid[i]`` and
``offer_ready[i]`` are both high, and the frame taken is the payload of that
cycle. Offers are not sticky: the payload may change and ``offer_valid[i]`` may
fall before any transfer, for example when a class 1 head preempts a class 0
offer or an older head becomes eligible. The port may raise and lower
``offer_ready[i]`` in any cycle, with or without a valid offer. After a transfer
``offer_valid[i]`` is low in the next cycle. Each kept frame copy is transferred
once.

Release
-------

``release_valid`` and ``release_buffer`` follow the usual stream rule. Once
``release_valid`` is high it stays high, with ``release_buffer`` stable, until
the cycle where ``release_ready`` is also high. Each discarded descriptor gives
one release, so a buffer shared by two discarded copies appears twice. The order
of releases is free. A low ``release_ready`` can eventually stall ingress, because
the block reserves a release slot for every descriptor it takes in.

With ``release_ready`` held high and the ingress FIFO empty, the buffer of a
discarded descriptor is presented within 11 cycles of its transfer. Each
descriptor waiting ahead of it in the FIFO adds 2 cycles, and each buffer still
waiting on the release port at the transfer adds one. Each stream command or
sweep that enters the pipeline first adds 2 cycles, or up to 18 when it is on
the stream of the descriptor or of one ahead of it, because frames of a stream
wait while a command or sweep of that stream waits or is in the pipeline.

APB4
----

The slave follows AMBA APB4 with a 12-bit byte address and 32-bit data. Only two
kinds of access can take wait states: writes to ``REG_STREAM_COMMAND`` and writes
to the qmap table. Every other access, refused or not, completes in the first
cycle of its access phase. ``pslverr`` is high only together with ``pready`` at the
end of a refused access. ``pprot`` is ignored, and so is ``pstrb`` on reads.

While ``release_ready`` is held high, a stream command completes within 256
cycles of its access phase and a qmap write within 64 cycles. A stream command
can wait longer while the release path is blocked. The testbench sets its
watchdogs from these numbers.


Time
====

Format
------

``local_time``, arrival times, eligibility times and bucket times are 48-bit
unsigned nanoseconds with 16 fractional bits. One LSB is 2^-16 ns, and the counter
wraps every 2^32 ns (4.295 s). Local time never moves backwards, may stand still
and must advance by less than 2^40 LSB (16.8 ms) per cycle. It must be
synchronous to ``clk``. The step limit is far above the 2.083 ns of a real clock
cycle and keeps local time from jumping more than 2^47 LSB past a pending head
before the watch has compared it.

Times are compared modulo 2^48:

* ``x`` is at or before ``y`` when ``(y - x) mod 2^48 < 2^47``.
* ``x`` is before ``y`` when ``x`` is at or before ``y`` and ``x != y``.
* ``x`` is after ``y`` when ``x`` is not at or before ``y``.
* ``max(x, y)`` is ``y`` when ``x`` is at or before ``y``, and ``x`` otherwise.

All sums and differences of times are taken modulo 2^48. The limits below keep
every comparison the block makes within 2^47 LSB (2.147 s).

Extended time
-------------

The block counts wraps of local time in a 16-bit epoch. The epoch is 0 after
reset and increments whenever bit 47 of local time falls from 1 to 0. The extended
local time is ``2^48 * epoch + local_time`` modulo 2^64. The extended value of an
eligibility time ``E`` is the 64-bit value congruent to ``E`` modulo 2^48 that
lies within 2^47 LSB of the extended local time when the frame was scheduled.

The testbench keeps the same count, starting from the first cycle after reset.
Comparisons between local time and a queued head (the release bound, the priority
rule and the check that nothing is offered early) use extended values. A head
whose port was stalled therefore stays due for up to 2^64 LSB (3.26 days) after
its eligibility time, while plain 48-bit order would turn it pending again after
2.15 s.

Quantities
----------

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Quantity
     - Format
     - Rule or limit
   * - frame length
     - 14-bit unsigned bytes, charged as ``8 * length`` bits
     - 0 to 16,383
   * - rate ``ns_per_bit``
     - 38-bit unsigned, 14 integer and 24 fractional bits, ns per bit
     - non-zero, so the slowest rate is 61.04 kb/s
   * - committed burst ``burst``
     - 24-bit unsigned, bits
     - 0 to 16,777,215
   * - empty-to-full duration ``e2f``
     - ``floor(burst * ns_per_bit / 2^8)`` in time LSB, rounded down
     - at most 2^45 LSB (0.537 s), a larger value is refused
   * - recovery duration ``L``
     - ``ceil(8 * length * ns_per_bit / 2^8)`` in time LSB, rounded up
     - not stored
   * - maximum residence time ``mrt``
     - 28-bit unsigned ns per group, used as ``mrt * 2^16`` LSB
     - at most 268.435455 ms
   * - arrival window
     - ``[now - 2^40, now]``, both ends included, that is
       ``(now - a) mod 2^48 <= 2^40``
     - 2^40 LSB is 16.777216 ms

In the two formulas ``ns_per_bit`` is the raw 38-bit integer (the rate in ns per
bit times 2^24). Firmware converts a rate by rounding up, ``ceil(ns * 2^24)``, so
the rate set in hardware never exceeds the requested rate and is at most 0.6 ppm
below it at 0.1 ns per bit.

The recovery duration rounds up and the empty-to-full duration rounds down. The
hardware therefore behaves as an exact bucket with slightly longer frames and a
slightly smaller burst, and its output conforms to the exact (b, r) curve. Each
rounding moves an eligibility time later by less than one LSB, never earlier.

The arrival window is checked against ``now``, the local time seen by the
scheduler when it reads the stream row. That is a few cycles after the transfer,
and later if the ingress FIFO is backed up. Tests that aim at either edge of the
window hold local time still from the transfer until the frame's outcome is seen.


Frame processing
================

Bucket update
-------------

Every stream has a bucket-empty time ``B`` and every group an eligibility time
``G``, which is invalid until the first frame of the group is kept. A frame with
arrival time ``a`` and length ``length`` on a stream with ``ns_per_bit``,
``burst`` and ``e2f``, whose group has maximum residence time ``mrt``, is scheduled
as follows:

.. code-block:: text

   L = ceil(8 * length * ns_per_bit / 2^8)
   S = B + L
   F = B + e2f
   E = max(max(a, G), S)            E = max(a, S) while the group is invalid

   keep if    8 * length <= burst
         and  E is at or before a + mrt * 2^16
         and  a descriptor credit is free

   on keep    G = E, the group becomes valid
              B = S                 if E is before F
              B = E                 else if 8 * length == burst
              B = E - e2f + L       else
              the stream's pass counter counts one
              the frame is queued with eligibility time E
   otherwise  B and G are unchanged

The ``B = E`` line is the burst-long case. There ``L - e2f`` is 0 for an exact
product and 1 LSB from rounding, and it is taken as 0 so that a frame exactly one
burst long loses no time. Exactly at the residence limit, ``E == a + mrt * 2^16``
is kept and one LSB later is discarded. With ``mrt`` at its reset value of 0, a
frame is kept only if it is eligible on arrival.

The result of a sequence of frames equals this update applied one frame at a
time in ingress order, whatever the spacing of the frames.

Checks and discards
-------------------

A frame goes through the checks below in order, and the first that fails decides.
Every discarded frame releases its buffer pointer on the release port and leaves
``B`` and ``G`` unchanged. The stream counters are ``REG_STREAM_PASS`` and
``REG_STREAM_DISCARD`` of the stream, read through a stream READ command.

.. list-table::
   :header-rows: 1
   :widths: 6 48 46

   * - Order
     - Frame is discarded when
     - Counted in
   * - 1
     - the stream is not configured or is disabled (a handle of
       ``NUM_STREAMS`` or more counts as not configured)
     - ``REG_COUNT_UNCONFIGURED`` only
   * - 2
     - the qmap has no entry for ``{in_egress_port, in_ingress_port, in_class}``
     - ``REG_COUNT_UNMAPPED`` only
   * - 3
     - the arrival time is outside ``[now - 2^40, now]``
     - ``REG_COUNT_ARRIVAL`` only
   * - 4
     - ``8 * length > burst``
     - stream discard counter
   * - 5
     - ``E`` is after ``a + mrt * 2^16``
     - stream discard counter
   * - 6
     - no descriptor credit is free
     - ``REG_COUNT_POOL`` and stream discard counter

A kept frame counts one in the stream pass counter. All counters are 32 bits
wide and wrap modulo 2^32. A frame is counted no later than its buffer pointer is
presented on the release port or the frame is first offered.

Multicast copies
----------------

The relay presents the copies of one frame as consecutive descriptors, one per
egress port. A descriptor is a copy of the frame before it when ``in_stream``,
``in_buffer`` and ``in_arrival_time`` all equal those of the previous descriptor
in ingress order. Stream commands and sweeps between them do not matter. 802.1Qcr
charges the bucket once per received frame, so the block keeps a chain state for
the current frame, which becomes resolved when one of its copies charged the
bucket (was kept) or failed check 4 or 5.

* Every copy goes through checks 1 to 3 on its own, with its own qmap lookup.
* A copy whose chain is resolved takes the chain's ``E`` and verdict instead of
  checks 4 and 5 and the update. It charges neither bucket nor group. A keep
  verdict still needs its own descriptor credit (check 6), and the copy is counted
  on its own, in the pass counter when kept and in the discard counter when not.
* A copy whose chain is not yet resolved (every earlier copy failed check 1, 2, 3
  or 6) runs the full update as a new frame and, if it charges the bucket or
  fails check 4 or 5, resolves the chain.

A copy that is not presented right behind the other copies of its frame is
scheduled as a frame of its own.


Stream table
============

Each stream row holds its configured and enable flags, its group, ``ns_per_bit``,
``burst``, ``e2f``, ``B`` and the pass and discard counters. Software reaches it
through staging registers and ``REG_STREAM_COMMAND``. The operations are:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Operation
     - Effect
   * - WRITE, first after reset
     - Writes the whole row from the staging registers with
       ``B = now - 2^40 - e2f``, both counters zero, and sets the configured flag.
       The bucket is then full for every admissible arrival. ``now`` is the local
       time of some cycle between the start of the command and its completion.
   * - WRITE, later
     - Changes ``ns_per_bit``, ``burst``, ``e2f``, the group and the enable flag.
       ``B`` and the counters are kept, so a rewrite never refills the bucket.
   * - ENABLE, DISABLE
     - Set or clear the enable flag and change nothing else. On a stream that is
       not configured they change nothing and are refused.
   * - READ
     - Copies the row into the staging and result registers. A row that is not
       configured reads as all zero, with the configured bit clear.

A WRITE computes ``e2f`` before it reaches the table. It is refused, and the
table left unchanged, in this order: the stream is ``NUM_STREAMS`` or more
(``ERROR_STREAM_RANGE``),
``ns_per_bit`` is zero (``ERROR_RATE_ZERO``), the group is ``NUM_GROUPS`` or more
(``ERROR_GROUP_RANGE``), ``e2f`` exceeds 2^45 (``ERROR_E2F_RANGE``). READ, ENABLE
and DISABLE check the stream range first, and ENABLE and DISABLE then refuse a
stream that is not configured (``ERROR_NOT_CONFIGURED``). Every refusal other
than ``ERROR_NOT_CONFIGURED`` happens before the command reaches the table and
leaves the staging and result registers as they were.

Only the exact value of ``now`` in a first WRITE depends on timing. It changes no
frame result except one corner: a frame with ``8 * length == burst`` whose ``L``
exceeds ``e2f`` by one LSB and whose arrival time is exactly ``now - 2^40`` of
that WRITE is eligible one LSB later than with a bucket that is full forever. The
same corner exists for a sweep of a stream whose ``e2f`` is exactly 2^45 (see
below). Tests that run frames at the lower
edge of the arrival window use burst-long frames only with an exact product or
with the sweeper stopped.


Sweeper
=======

An idle stream's ``B`` and an idle group's ``G`` fall behind local time and would
become ambiguous after 2^47 LSB. The sweeper keeps them close. Every
``sweep_interval`` cycles (``REG_SWEEP_INTERVAL``, 1,024 after reset, 16 or
more, 0 stops the sweeper) a visit falls due for the next stream index ``s``,
running over 0 to ``NUM_STREAMS - 1`` and wrapping, together with group
``s mod NUM_GROUPS``. With ``a_s = now - 2^40``:

* The group part runs on every visit, even for a stream that is not configured.
  A valid group gets ``G = max(G, a_s)``. An invalid group stays invalid.
* The stream part runs only for a configured stream, enabled or not. It is the
  frame update with length zero, arrival ``a_s``, the largest accepted ``e2f``
  (2^45) in place of the stream's own, the group left out of the maximum and no
  check, counting or queueing. Its effect is ``B = a_s - 2^45`` when
  ``B + 2^45`` is at or before ``a_s`` (the bucket is full at ``a_s`` for every
  ``e2f`` a WRITE can set), and no change otherwise. The row's ``e2f`` is kept.

A visit gives way to frames until the next visit falls due behind it. It is
then urgent, and so is each visit that follows it. An urgent visit enters the
pipeline ahead of stream commands and frames as soon as no older token of its
stream is in the pipeline, and frames of its stream wait until it has entered.
Every visit enters at most ``sweep_interval + 10`` cycles after it falls due,
whatever commands and frames do, and no visit is lost. Sweeps take at most one
pipeline slot in eight, so frames keep line rate at every accepted interval.

Guarantee. If local time advances by at most 2^45 LSB (0.537 s) during every
``NUM_STREAMS * sweep_interval`` cycles, every frame is scheduled as it would be
with exact unbounded integer time and no sweeper, apart from the one corner given
under Stream table. The reference model therefore needs no sweeper. At the
release size and the reset interval a full sweep takes 1,048,576 cycles
(2.18 ms at 480 MHz), far inside the limit in real time. A testbench that
fast-forwards time must respect it. With ``sweep_interval`` at 16, for example,
local time may advance by 2^31 LSB (32.768 us) per cycle.


Queues
======

Queue map and allocation rules
------------------------------

Queue ``q`` belongs to egress port ``q / QUEUES_PER_PORT`` (queue 57 is on port 3
at release). The qmap sends a frame with key ``{egress, ingress, class}`` to one
queue, and a queue serves at most one key. This is the 802.1Qcr allocation rule
that keeps frames of different ingress ports or classes in different queues. The
key is the integer ``egress * 2^(PORT_W + 1) + ingress * 2 + class``. The qmap
has an entry only for keys whose egress and ingress fields are below
``NUM_PORTS``, and a frame whose port fields are out of range is unmapped.

A qmap write is checked in this order and refused with the first code that
applies:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Condition (valid bit set)
     - Error code
   * - queue is ``NUM_QUEUES`` or more
     - ``ERROR_QUEUE_RANGE``
   * - queue is not on the key's egress port
     - ``ERROR_QMAP_PORT``
   * - queue is owned by another key
     - ``ERROR_QMAP_OWNED``

Writing the same key and queue again is accepted and changes nothing. Remapping a
key to a free queue releases its old queue. Writing with the valid bit clear
removes the entry and releases its queue, whatever the queue field holds, and is
always accepted. A refused write changes neither table.

Each queue has an owner record (``REG_QUEUE_OWNER_BASE``) with the key that owns
it. The class of a queue is the class of its last owner (0 after reset), so a
queue whose key is remapped or removed keeps its class, and frames left in it are
offered in their own class. The hardware does not check the occupancy of a queue
whose owner changes. Software waits for the occupancy to reach zero before
remapping. If a key of the other class takes a queue that still holds frames, the
head already installed keeps the class it was installed with, the frames behind
it take the new class, and the priority rule below is not checked for that port
until the queue is empty.

Descriptor pool and credits
---------------------------

The block holds ``NUM_DESCRIPTORS`` credits after reset. A kept frame takes one,
and a credit returns when the descriptor is freed after the frame's offer has been
transferred. A frame that finds no credit is discarded at check 6.
``REG_POOL_FREE`` reads the number of free credits. A credit returns in the cycle
its frame leaves the occupancy count, so the exact point of a pool discard depends
on timing, with one exception. If no offer has been transferred since the queues
were empty, the first ``NUM_DESCRIPTORS`` kept frames get a credit and every later
frame is discarded at check 6. When the block is idle and every offer has been
transferred, ``REG_POOL_FREE`` reads ``NUM_DESCRIPTORS``, and at any quiet moment
it reads ``NUM_DESCRIPTORS`` minus the sum of the queue occupancies.

``REG_QUEUE_OCCUPANCY_BASE + 4*q`` counts the frames queued in ``q`` and not yet
freed. A transferred frame leaves the count within ``NUM_QUEUES + 8`` cycles.

Queue order and egress selection
--------------------------------

Each queue is a FIFO. Its frames are offered in the order they were kept, and the
head's successor is offered only after the head has been transferred. At every
moment each queue has at most one head, which can be pending (its eligibility
time not yet reached) or eligible.

For each port and class, the offer shows the oldest eligible head among that
port's queues of that class. Oldest means first marked eligible, ties going to
the lower queue index. Heads that were pending when they reached the head of
their queue are marked in eligibility-time order. A head that was already due
when it reached the head ranks from that moment. The order between heads of
different queues is therefore partly internal, and the testbench checks it only
through the release bound and the priority rule.

Nothing is offered early. ``offer_valid[i]`` is high for a head only in a cycle
whose previous cycle had a ``local_time`` input at or after the head's eligibility
time (extended order).

Strict priority
---------------

Class 1 is served before class 0 on each port. The block keeps the earliest
pending head of each port and class and checks the two classes in alternate
cycles with one comparator per port. A class 0 offer is valid in a cycle only if,
in the cycle before, the port had no class 1 head eligible or becoming eligible,
no class 1 install had just been found already reached, and the latest class 1
check made two or more cycles earlier had found nothing due. A check in cycle
``c`` that finds a class 1 head due therefore holds class 0 back from ``c + 2`` on,
and a class 0 offer can still be valid, and taken, in ``c + 1``. The lag of four
cycles in the rule below allows for that.

Class 0 never holds back class 1. For a class 1 head, the release bound also
holds when class 0 is not ready or class 0 transfers happen, provided that class 1
is ready and no class 1 transfer happens.

The rule that verification checks is this. A class 0 transfer on port ``p`` in
cycle ``t`` never happens while

* ``offer_valid[2*p + 1]`` is high in cycle ``t``, or
* a class 1 head of port ``p`` that was installed before cycle ``t - 4`` and not
  yet transferred has an eligibility time at or before the ``local_time`` input of
  cycle ``t - 4`` (extended order).

Release bound
-------------

The install cycle of a head is the cycle in which the head bus inside the top
shows it. The testbench taps ``nat_ats.head_bus.install_valid[lane]`` and
``nat_ats.head_bus.install_queue[lane]`` for lanes 0 and 1. The two lanes never
name the same queue in one cycle.

The install cycle is also bounded at the ports. With ``release_ready`` held
high, a kept frame is installed by the later of two cycles: 13 cycles after its
own transfer, and 7 cycles after the offer transfer of the frame ahead of it in
its queue. A frame transferred in cycle 100 behind a frame whose offer is
transferred in cycle 120, for example, is installed by cycle 127. The first term
grows with the ingress FIFO, stream commands and sweeps as the release bound
does (see Handshakes). The second grows by up to ``NUM_QUEUES - 1`` cycles when
other queues also hold transferred frames that have not yet left their
occupancy counts, because these leave one a cycle in round-robin order. That
holds while the queues hold fewer than ``NUM_DESCRIPTORS / 2 - 1`` frames. With
more, each enqueue in the meantime can add a cycle.

For every head, let ``t0`` be the later of its install cycle and the first cycle
whose ``local_time`` input is at or after its eligibility time (extended order).
The head is offered (``offer_valid`` high with its payload) no later than cycle
``t0 + 6``, provided that from ``t0`` until it is offered both offers of its port
have ``offer_ready`` high and no transfer happens on either offer of its port.
Heads of one port that fall due together are marked one at a time in time order,
ties going to the lower queue index, so only the first of them is covered when the
port takes every offer.

Rate accuracy
-------------

The released rate is measured on the offered eligibility times, which are the
shaper's release times. The offer instants are covered by the release bound
instead. For a stream kept backlogged with frames of a fixed length, take the
first frame ``k0`` that is not eligible on arrival and the next ``N = 100,000``
offered frames. The measured rate is

.. code-block:: text

   rate = sum of 8 * length over frames k0+1 .. k0+N  /  (E[k0+N] - E[k0])

with times in ns. The configured rate is the rate firmware asked for before
rounding ``ns_per_bit`` up. The measured rate must never exceed it and must be at
most 1 ppm below it.

The conformance invariant holds for every stream while its configuration is
unchanged. For any two offered frames ``i`` and ``j`` of the stream, with ``i``
not after ``j``, the sum of ``8 * length`` over frames ``i`` to ``j`` is at most
``burst + (E[j] - E[i]) * 2^8 / ns_per_bit``, with times in LSB and the division
exact. Copies of one frame count once.


Registers
=========

Access rules
------------

The map below gives byte addresses. Reserved bits read as 0 and ignore writes.
A refused access completes with ``pslverr`` high and stores its code in
``REG_STATUS``. It changes nothing else, except that an ENABLE or DISABLE refused
with ``ERROR_NOT_CONFIGURED`` still loads the configured bit of
``REG_STREAM_CONFIG``. An access is checked in this order:

1. An address that is not in the map reads as 0 and is refused with
   ``ERROR_ADDRESS``, read or write. Addresses whose two low bits are not
   zero are not in the map, and neither are table entries past the table's size
   (group ``NUM_GROUPS`` or more, queue ``NUM_QUEUES`` or more, and qmap keys
   whose egress or ingress field is ``NUM_PORTS`` or more).
2. A write to a read-only register is refused with ``ERROR_ADDRESS``.
3. A write with ``pstrb`` other than ``4'b1111`` is refused with ``ERROR_STROBE``.
4. The register's own checks, given with the register.

Successful accesses leave ``REG_STATUS`` alone. Any accepted write to
``REG_STATUS`` clears the code.

.. list-table:: Error codes
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Name
     - Refused access
   * - 0
     - ``ERROR_NONE``
     - none since reset or the last clear
   * - 1
     - ``ERROR_QMAP_PORT``
     - qmap write to a queue of another egress port
   * - 2
     - ``ERROR_QMAP_OWNED``
     - qmap write to a queue owned by another key
   * - 3
     - ``ERROR_E2F_RANGE``
     - stream WRITE with ``e2f`` above 2^45
   * - 4
     - ``ERROR_MRT_RANGE``
     - group write with bits above 27 set
   * - 5
     - ``ERROR_RATE_ZERO``
     - stream WRITE with ``ns_per_bit`` zero
   * - 6
     - ``ERROR_STREAM_RANGE``
     - stream command with stream ``NUM_STREAMS`` or more
   * - 7
     - ``ERROR_NOT_CONFIGURED``
     - ENABLE or DISABLE of a stream that is not configured
   * - 8
     - ``ERROR_ADDRESS``
     - unmapped address, or write to a read-only register
   * - 9
     - ``ERROR_STROBE``
     - write with a partial ``pstrb``
   * - 10
     - ``ERROR_GROUP_RANGE``
     - stream WRITE with group ``NUM_GROUPS`` or more
   * - 11
     - ``ERROR_QUEUE_RANGE``
     - qmap write with queue ``NUM_QUEUES`` or more
   * - 12
     - ``ERROR_SWEEP_RANGE``
     - ``REG_SWEEP_INTERVAL`` write of 1 to 15

Register map
------------

Access RO is read-only, RW read-write. Reset values are for the release size.

.. list-table::
   :header-rows: 1
   :widths: 9 27 8 12 44

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``REG_ID``
     - RO
     - 0x4E41_5453
     - [31:0] block identifier
   * - 0x004
     - ``REG_VERSION``
     - RO
     - 0x0001_0000
     - [31:16] major, [15:0] minor
   * - 0x008
     - ``REG_CONTROL``
     - RW
     - 0x0000_0001
     - [0] gate_enable, [1] gate_test
   * - 0x00C
     - ``REG_STATUS``
     - RW
     - 0
     - [7:0] last error code, cleared by a write
   * - 0x010
     - ``REG_SWEEP_INTERVAL``
     - RW
     - 0x0_0400
     - [19:0] cycles between sweeps, 0 stops the sweeper, 1 to 15 refused
   * - 0x014
     - ``REG_POOL_FREE``
     - RO
     - 0x1000
     - [COUNT_W-1:0] free descriptor credits
   * - 0x020
     - ``REG_STREAM_COMMAND``
     - RW
     - 0
     - [9:0] stream, [17:16] op (0 READ, 1 WRITE, 2 ENABLE, 3 DISABLE)
   * - 0x024
     - ``REG_STREAM_RATE_LO``
     - RW
     - 0
     - [31:0] ``ns_per_bit[31:0]``
   * - 0x028
     - ``REG_STREAM_RATE_HI``
     - RW
     - 0
     - [5:0] ``ns_per_bit[37:32]``
   * - 0x02C
     - ``REG_STREAM_BURST``
     - RW
     - 0
     - [23:0] ``burst`` in bits
   * - 0x030
     - ``REG_STREAM_CONFIG``
     - RW
     - 0
     - [6:0] group, [16] enable, [31] configured (read-only)
   * - 0x034
     - ``REG_STREAM_E2F_LO``
     - RO
     - 0
     - [31:0] ``e2f[31:0]``
   * - 0x038
     - ``REG_STREAM_E2F_HI``
     - RO
     - 0
     - [13:0] ``e2f[45:32]``
   * - 0x03C
     - ``REG_STREAM_BUCKET_LO``
     - RO
     - 0
     - [31:0] ``B[31:0]``
   * - 0x040
     - ``REG_STREAM_BUCKET_HI``
     - RO
     - 0
     - [15:0] ``B[47:32]``
   * - 0x044
     - ``REG_STREAM_PASS``
     - RO
     - 0
     - [31:0] pass counter
   * - 0x048
     - ``REG_STREAM_DISCARD``
     - RO
     - 0
     - [31:0] discard counter
   * - 0x060
     - ``REG_COUNT_UNCONFIGURED``
     - RO
     - 0
     - [31:0] frames of streams not configured or disabled
   * - 0x064
     - ``REG_COUNT_UNMAPPED``
     - RO
     - 0
     - [31:0] frames without a qmap entry
   * - 0x068
     - ``REG_COUNT_ARRIVAL``
     - RO
     - 0
     - [31:0] frames outside the arrival window
   * - 0x06C
     - ``REG_COUNT_POOL``
     - RO
     - 0
     - [31:0] frames without a descriptor credit
   * - 0x400 + 4g
     - ``REG_GROUP_MRT_BASE``
     - RW
     - 0
     - [27:0] ``mrt`` of group ``g`` in ns
   * - 0x600 + 4k
     - ``REG_QMAP_BASE``
     - RW
     - 0
     - [6:0] queue, [31] valid, for key ``k``
   * - 0x800 + 4q
     - ``REG_QUEUE_OCCUPANCY_BASE``
     - RO
     - 0
     - [COUNT_W-1:0] frames queued in ``q``
   * - 0xA00 + 4q
     - ``REG_QUEUE_OWNER_BASE``
     - RO
     - 0
     - [0] class, [6:4] ingress, [10:8] egress, [31] valid, for queue ``q``

Every other address is unmapped. ``REG_ID`` reads the ASCII characters "NATS".
``REG_POOL_FREE`` resets to ``NUM_DESCRIPTORS``.

Control and status
------------------

``gate_enable`` lets the clock gates close when their banks are idle, and
``gate_test`` holds every gate open for test. Clock gates stay open while
``gate_enable`` is 0 or ``gate_test`` is 1. Neither bit changes any result at the
ports, so tests may set them at random.

A write of 1 to 15 to ``REG_SWEEP_INTERVAL`` (bits 19 to 0) is refused with
``ERROR_SWEEP_RANGE`` and leaves the interval as it was, because sweeps at such
intervals would take the pipeline slots that frames need (see Sweeper).

Stream registers
----------------

A stream command is started by writing ``REG_STREAM_COMMAND``. The transfer holds
``pready`` low until the command has taken effect in the stream table and, for a
WRITE, the ``e2f`` product is done. The command register reads back the last
accepted command. A WRITE takes ``ns_per_bit`` from ``REG_STREAM_RATE_LO`` and
``REG_STREAM_RATE_HI``, ``burst`` from ``REG_STREAM_BURST``, and the group and
enable flag from ``REG_STREAM_CONFIG``. These staging registers hold what software
wrote until a READ overwrites them.

An accepted WRITE loads ``REG_STREAM_E2F_LO`` and ``REG_STREAM_E2F_HI``. An
accepted READ loads the staging registers, ``e2f``, ``B`` and both counters from
the row. The configured bit (bit 31 of ``REG_STREAM_CONFIG``) is loaded by every
command that reaches the table, with the stream's configured flag after the
command. It reads 1 after a WRITE and 0 after a READ of an unconfigured stream or
an ENABLE or DISABLE refused with ``ERROR_NOT_CONFIGURED``. Writes to bit 31 are
ignored.

Group and qmap registers
------------------------

A group write takes effect for the frames behind it at once and has no wait
states. It is refused with ``ERROR_MRT_RANGE`` when any of bits 31 to 28 is set.

A qmap write holds ``pready`` low until every frame that looked up the old entry
has been queued or released, so an occupancy read after it counts them. The qmap
entry of key ``k`` is at ``REG_QMAP_BASE + 4*k`` and reads back ``{valid, queue}``.
A removed entry reads 0. The owner record reads the owning key, with the ingress
and egress fields ``PORT_W`` bits wide. The owner record of a queue without an
owner reads 0.


Requests that meet
==================

The table gives the outcome wherever two requests meet on one address or
resource, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - Frames of one stream or one group, back to back in the pipeline
     - Results equal the update applied one frame at a time in ingress order.
       Frames of two streams sharing a group share only ``G``.
   * - Stream command and frames of the same stream
     - The command takes effect at one point in the ingress order. Frames ahead
       of it see the old row and frames behind it the new one. Frames accepted
       after the command completes are behind it. Frames whose offer or release
       appeared before the command's setup phase are ahead of it. Frames
       accepted in between may fall on either side. A READ returns the counters
       and ``B`` as of that point.
   * - Group write and frames of the group
     - The same rule as for a stream command, with the completion of the group
       write.
   * - Qmap write and frames with that key
     - The same rule, applied to the lookup. When the write completes, every
       frame that used the old entry has been queued or released.
   * - Sweep and frames of the swept stream or group
     - The order is free, because a sweep changes no frame result (see
       Sweeper).
   * - Enqueue and dequeue of one queue in the same cycle
     - Both take place. The queue stays in FIFO order and no frame is lost or
       offered twice. An occupancy read counts the result of both.
   * - Two lanes of the head bus
     - They never install the same queue in one cycle.
   * - APB accesses
     - They are sequential on the one APB port.
   * - Counter increment and counter read
     - The read returns the value before or after the increment.
   * - Release backpressure and traffic
     - Frames and commands wait at the pipeline entry. Nothing already in the
       pipeline is dropped or reordered.


Reset
=====

The block has one clock domain and one synchronous active-low reset, ``rst_n``,
which resets everything, the APB slave included. A reset of this domain is
therefore a reset of the whole block.

While ``rst_n`` is low, ``in_ready``, every ``offer_valid``, ``release_valid``,
``pready`` and ``pslverr`` are low, and every input is ignored. A reset in the
middle of traffic drops every frame in flight and every queued descriptor without
a release, so the frame buffer is reset with the block. An APB master must not
start a transfer while ``rst_n`` is low.

After reset every stream is unconfigured, the qmap and owner tables are empty,
every group is invalid with ``mrt`` zero, every queue is empty, the pool holds
``NUM_DESCRIPTORS`` credits, the epoch is 0, the counters are zero and every
register holds its reset value. RAM contents are not reset, and nothing reads a
row before it is written. In the first cycle with ``rst_n`` high, ``in_ready`` is
high and a descriptor can be transferred, and an APB setup phase is answered
normally.


Power monitoring
================

Two power figures are counted in simulation at 10% load, which is one 64-byte
frame every 124 cycles on average spread over 200 configured streams, with
``REG_CONTROL`` at its reset value.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Figure
     - Definition
     - Target
   * - flop enable fraction
     - Sum over clock gates of the gate's ``FLOPS`` parameter times the cycles in
       which it passes the clock, plus every ungated flop on every cycle,
       divided by all flops times all cycles
     - at most 12%
   * - SRAM select fraction
     - For each RAM instance, the cycles with its select (or read or write
       enable) high divided by all cycles
     - at most 5% for each RAM

Both are measured over the traffic phase, after configuration.


Worked example
==============

Firmware configures stream 17 at 2 Mb/s with a burst of one 1,522-byte frame,
group 57 with a 10 ms residence limit, and queue 57 for egress port 3, ingress
port 5, class 1.

.. list-table::
   :header-rows: 1
   :widths: 36 22 42

   * - Call
     - Register write
     - Value
   * - ``sched_set(17, ns_per_bit=500.0, cbs_bits=12176, group=57)``
     - ``REG_STREAM_RATE_LO``
     - 0xF400_0000
   * -
     - ``REG_STREAM_RATE_HI``
     - 0x0000_0001 (``ns_per_bit`` = 500 * 2^24 = 8,388,608,000)
   * -
     - ``REG_STREAM_BURST``
     - 0x0000_2F90 (12,176 bits)
   * -
     - ``REG_STREAM_CONFIG``
     - 0x0001_0039 (enable, group 57)
   * -
     - ``REG_STREAM_COMMAND``
     - 0x0001_0011 (WRITE, stream 17)
   * - ``group_set(57, max_residence_ns=10000000)``
     - 0x4E4
     - 0x0098_9680
   * - ``qmap(egress=3, ingress=5, class=1, queue=57)``
     - 0x6EC (key 59)
     - 0x8000_0039

The WRITE gives ``e2f = floor(12,176 * 8,388,608,000 / 2^8) = 398,983,168,000``
LSB, which is 6.088 ms, so ``REG_STREAM_E2F_HI`` reads 0x5C and
``REG_STREAM_E2F_LO`` 0xE540_0000. Queue 57 is on port 3 (57 / 16 = 3), and its
owner record at 0xAE4 reads 0x8000_0351. A second qmap write of key
``{3, 4, 1}`` or ``{3, 5, 0}`` to queue 57 is refused with ``ERROR_QMAP_OWNED``.

A 1,522-byte frame is 12,176 bits, exactly one burst, and
``L = ceil(12,176 * 8,388,608,000 / 2^8) = e2f`` because the product is exact.
The three frames arrive back to back on a 1 Gb/s port, 12.336 us apart
(808,452,096 LSB), with the first at ``a1`` = 1 s = 0x3B9A_CA00_0000. The stream
was written 1 us earlier, so ``B`` starts at 0x3A3D_E0D8_0000 and group 57 is
invalid. ``mrt * 2^16`` is 655,360,000,000 LSB.

.. list-table::
   :header-rows: 1
   :widths: 8 17 17 17 17 24

   * - Frame
     - ``a``
     - ``S = B + L``
     - ``E``
     - ``a + mrt``
     - Result
   * - 1
     - 0x3B9A_CA00_0000
     - 0x3A9A_C618_0000
     - 0x3B9A_CA00_0000
     - 0x3C33_6080_0000
     - kept, eligible on arrival, ``B = G = E``
   * - 2
     - 0x3B9A_FA30_0000
     - 0x3BF7_AF40_0000
     - 0x3BF7_AF40_0000
     - 0x3C33_90B0_0000
     - kept, eligible 6.088 ms after frame 1, ``B = G = E``
   * - 3
     - 0x3B9B_2A60_0000
     - 0x3C54_9480_0000
     - 0x3C54_9480_0000
     - 0x3C33_C0E0_0000
     - discarded, ``E`` is 12.176 ms after frame 1 and past ``a + mrt``

Frame 1 finds a full bucket, so ``E = a1`` and, since ``E`` is not before
``F = B + e2f``, the burst-long rule gives ``B = E``. Frame 2 finds
``S = a1 + L``, later than its arrival and than ``G``, so it is eligible at
``a1 + 6.088 ms``. Frame 3 would need ``a1 + 12.176 ms``, which is 2.151 ms past
its residence limit. It is discarded at check 5, counts one in the discard counter
of stream 17, leaves ``B`` and ``G`` as frame 2 set them, and its buffer pointer is
released.

Frames 1 and 2 are offered on offer 7 (port 3, class 1). Frame 1 is due when
installed and is offered within 6 cycles of its install. Frame 2 is offered
within 6 cycles of the first cycle whose ``local_time`` is at or after
0x3BF7_AF40_0000, once frame 1 has been transferred. A READ of stream 17
afterwards gives pass 2, discard 1 and ``B`` = 0x3BF7_AF40_0000.
