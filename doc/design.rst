=====================
Nantahala-ATS design
=====================

Nantahala-ATS shapes the critical traffic of an eight-port switch with the
IEEE 802.1Qcr algorithm. For every frame copy the relay hands us a descriptor.
We run the stream's token bucket in a read-modify-write pipeline, give the frame
an eligibility time or drop it, link the descriptor into one of 128 shared queues
and offer each queue head to its port when local time gets there. The frame data
stays in the switch's buffer, and we only ever see its pointer.

The whole block runs on one 480 MHz clock with one synchronous reset. The
behaviour at the ports and registers is defined in the interface specification,
and this document explains how we get there.


Block diagram
=============

.. code-block:: text

                        +--------------------------------------------------+
    APB4 -------------->| nat_regs: settings, qmap and owners, group mrt,  |
                        | stream staging, counters, e2f multiplier         |
                        +----+-----------+-------------+-------------------+
                     commands|    qmap,  |mrt          |counters, occupancy
                             v           v             |
    relay --> ingress FIFO --> nat_sched: S0 S1 S2 S3 S4 S5 A B W
                                   |  stream RAM       |   |
                                   |  (4 macros)       |   +--> release FIFO --> release port
                                   |                   |
                               nat_group: group RAM <--+
                                                       |
                                         credited enqueue
                                                       v
                              nat_desc: data RAM (2 banks), link RAM, free lists
                                   |  head installs           ^ accepts
                                   v                          |
                              nat_egress: head registers, age matrices, offers --> 16 offers
                                   ^   |
                                   |   v
                              nat_watch: earliest pending head per port and class

    local_time --> nat_power: now, epoch, sweeper, gating policy --> every unit


Units
=====

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Unit
     - Module
     - Job
   * - Registers
     - ``nat_regs``
     - APB4 slave. Holds the settings, the qmap and owner tables, the group
       residence times, the stream staging registers and the global counters.
       Checks the allocation rules and computes the empty-to-full duration
       before a stream write goes to the pipeline.
   * - Scheduler
     - ``nat_sched``
     - Ingress FIFO, the stream RAM and the bucket pipeline. Turns frames,
       stream commands and sweeps into tokens, one every two cycles, keeps the
       descriptor credits and the release FIFO.
   * - Group state
     - ``nat_group``
     - Group eligibility times in a RAM with valid flags in flops, served to the
       pipeline with its own forwarding.
   * - Descriptor manager
     - ``nat_desc``
     - Linked-list queues over the shared descriptor pool, one enqueue and one
       dequeue per cycle, head fetch and install.
   * - Eligibility watch
     - ``nat_watch``
     - Armed copy of the earliest pending head of every port and class, one
       comparator per port.
   * - Egress selection
     - ``nat_egress``
     - Head registers of all queues, a per-port copy of the install lanes, an
       age matrix per port, strict priority and the 16 offer registers.
   * - Power and sweeper
     - ``nat_power``
     - Registers local time and counts its wraps, runs the sweeper and sets the
       clock-gate policy.

Units talk through SystemVerilog interfaces with modports, and the top,
``nat_ats``, only wires them to the flat ports. Widths, field types, limits and
the register map live in ``nat_pkg``. Every RAM and clock gate goes through the
wrappers in ``rtl/lib``.


Time arithmetic
===============

All times are 48-bit nanoseconds with 16 fractional bits, so the counter wraps
every 4.3 s and we compare times modulo 2^48. One time is at or before another
when their difference, taken modulo 2^48, is below 2^47. That is only meaningful
while the two times are less than 2.15 s apart, and most of the design exists to
keep every compare inside that window. The arrival window (2^40 LSB, 16.8 ms),
the largest ``e2f`` (2^45 LSB, 0.54 s), the largest residence time (just under
2^44 LSB) and the sweeper all serve that purpose.

``nat_power`` registers ``local_time`` once and hands ``now`` to every unit, so
no unit sees the raw input. Next to it runs a 16-bit epoch that counts the wraps
of ``now``. The scheduler attaches an epoch to every eligibility time it hands to
the descriptor manager, picked so that ``{epoch, time}`` lies within 2^47 of
``{now_epoch, now}``. Queue heads can then be compared with local time over 64
bits, which matters after a port has been stalled for seconds.

Local time must not step by 2^40 LSB or more in one cycle. A real clock moves by
2.083 ns, so this only restricts testbenches that fast-forward time. The limit
matters for the watch, which compares each armed head every second cycle and
takes a few cycles to rearm. With the limit, local time can be at most a few
times 2^40 past a head when the watch finally compares it, far inside 2^47.

The 48-bit adds, subtracts and compares are written as prefix trees, because
synthesis builds a plain ``+`` or ``<`` as a ripple chain of about 48 cells, and
that misses the 2.083 ns cycle. ``nat_pkg`` holds the shared functions:
``time_sum`` (a Kogge-Stone carry tree with a carry in, so ``a - b`` is
``time_sum(a, ~b, 1)``), ``time_difference`` (the same tree for ``a - b``, with
the borrow on top), ``time_below`` (an unsigned less-than over the low 47 bits)
and the modular orders ``time_at_or_before`` and ``time_before``. The modular
order needs no subtract, because the top bit of ``b - a`` is
``b[47] ^ a[47]`` flipped by the borrow of the low 47 bits, which is
``time_below``. The scheduler, the group state, egress and the watch all use
these functions.

The multiply is 14 x 38 bits for the recovery duration ``L`` and runs over two
stages. Stage S3 forms the fourteen partial products and reduces them with the
rounding constant 2^5 - 1 to a sum and a carry word. Stage S4 adds the two with
the same carry tree and drops the low 5 bits. That gives
``ceil(8 * length * ns_per_bit / 2^8)`` without the factor 8 ever being formed.
The empty-to-full duration is computed once per stream write in ``nat_regs`` by
a sequential multiplier, under APB wait states, because that is not a throughput
path.

We round every time later, never earlier. ``L`` rounds up and ``e2f`` rounds down,
so the hardware behaves like an exact bucket fed slightly longer frames with a
slightly smaller burst. Its output therefore conforms to the exact (b, r) curve,
which is the invariant the customer checks, and the cost is under one LSB per
frame. At 10 Gb/s with 64-byte frames one LSB is 0.3 ppm of the frame spacing.
Firmware rounds ``ns_per_bit`` up for the same reason, which costs at most
0.6 ppm at 0.1 ns per bit, so the released rate stays within 1 ppm of what was
asked for.


Scheduler
=========

Tokens
------

The ingress FIFO holds eight descriptors, enough to keep ``in_ready`` high
through the bursts that eight ports at line rate produce. The scheduler takes a
token every second cycle, because the stream RAM is single-ported and each token
reads and later writes its row. A token is a frame, a stream command from the
registers or a sweep. An urgent sweep goes first, then a command, then frames,
then a sweep that is not yet urgent. Commands and sweeps run alone on their
stream, so they need no forwarding. Each waits until no older token of its
stream is still in flight, and younger tokens of that stream wait for its
write-back. Commands and sweeps are rare, so this costs nothing measurable.

The configured and enable flags of every stream are kept in flops (two bits per
stream) next to the RAM. Stage S0 can then reject a frame of an unconfigured or
disabled stream without a RAM read, and a row that was never written is never
read into the datapath. RAM contents are not reset.

Every frame reserves a slot in the 16-entry release FIFO at S0 and waits there
when none is free. Past S0 the pipeline never stalls, which keeps the forwarding
simple and makes the length of the pipeline a constant. ``nat_regs`` relies on
that constant for qmap writes. When a qmap entry changes, the scheduler drops
``lookups_settled`` for exactly as many cycles as a frame needs from its S0
lookup to its enqueue or release, and the APB write completes when it rises
again.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - S0
     - FIFO head, flag check, qmap lookup, copy detection, release slot
   * - S1
     - stream RAM read, ``now - a`` split into the borrow of the low 40 bits
       and the difference of the high 8 bits
   * - S2
     - stream row registered, arrival window check
   * - S3
     - group RAM read, residence time lookup, multiply stage 1
   * - S4
     - multiply stage 2 gives ``L``, ``a + (mrt << 16)``, ``a - e2f``, length check
   * - S5
     - ``D = L - e2f`` (0 for a burst-long frame), ``2L - e2f``, ``a + D`` as
       ``(a - e2f) + L``
   * - A
     - ``S = B + L``, ``F = B + e2f``, ``B + (2L - e2f)``, ``G + D``,
       ``max(a, G)``, ``G`` against ``a + mrt``
   * - B
     - ``E = max(max(a, G), S)``, ``max(a, G)`` against ``F``, ``S`` against
       ``a + mrt``, descriptor credit, keep decision, new ``B`` and ``G``,
       counter increments
   * - W
     - stream and group write-back, release and eligibility epoch. The
       enqueue leaves from registers a cycle later.

``nat_sched`` wires the stages from sub-modules: ``nat_sched_issue`` (S0, S1
and the window test of S2), ``nat_sched_prepare`` (S2 to S5, with
``nat_sched_multiply``), ``nat_sched_update`` (A and B) and
``nat_sched_writeback`` (W and the enqueue), next to the ingress FIFO
``nat_sched_ingress`` and the release FIFO ``nat_sched_release``. A token
crosses from one sub-module to the next as one packed struct, with the types in
``nat_pkg`` (``sched_types``).

The trick is that only stages A and B depend on ``B`` and ``G``. Everything else
is worked out ahead, so each stage holds one 48-bit add or compare plus muxes.
The new bucket time in the late branch is ``E + D``, and since ``E`` is one of
``a``, ``G`` or ``S`` we compute all three sums early (``a + D`` in S5, ``G + D``
and ``S + D = B + (2L - e2f)`` in A) and only select in B. The residence check
splits the same way: ``E`` is within ``a + mrt`` exactly when both ``max(a, G)``
and ``S`` are, and ``a`` always is.

The arrival window check is split over S1 and S2 in the same spirit. A frame is
in the window when ``(now - a) mod 2^48 <= 2^40``. S1 takes the borrow of the
low 40 bits as a compare, subtracts the high 8 bits with that borrow and notes
whether the low 40 bits are equal. S2 then only tests the high difference for 0,
or for 1 with equal low bits, which is exactly a distance of 2^40. The ``now``
used is the one of the RAM read cycle. Commands and sweeps skip the check.

Forwarding
----------

A token can be two cycles behind the previous one, so its RAM read may be stale.
We forward on two keys separately. ``B`` and the counters come from the youngest
older token of the same stream, and ``G`` comes from the youngest older token of
the same group. When that token is exactly two cycles ahead, the value comes
from stage B's output registers. A token four or six cycles ahead writes back
while the younger one is in S4 or S2, and those stages compare the stream of
every write-back with their own and take its bucket time and counters. The
stream compare for the stage B bypass is made a cycle early, between the token
in stage B and the token about to enter stage A, and registered. Stage A forms
the stage B sums from both the forwarded and the read bucket, and the registered
hit selects after the adds, so no 48-bit add waits on the hit. Matching stream
and group separately matters, because two streams can share a group while
keeping their own buckets. A sweep's group key is the group it sweeps, not the stream's.

``nat_group`` follows the same idea. Its read in S3 travels down a copy of the
pipeline to stage A, and each write-back on the way replaces the time if it is
for the same group, with a final bypass from a write in the same cycle. The group
compare of that final bypass is also made a cycle early, on the values that the
write-back and stage A registers will hold next.

Multicast copies
----------------

802.1Qcr charges a bucket once per received frame, but the relay sends one
descriptor per copy. S0 recognizes a copy by its stream, buffer pointer and
arrival time, which match the previous frame descriptor. The pipeline keeps a
small chain state for the current frame. Once a copy has charged the bucket or
failed the burst or residence check, the chain is resolved, and later copies
take its eligibility time and verdict without touching ``B`` or ``G``. Each copy
still does its own qmap lookup and takes its own descriptor credit, so one port
without a queue or a full pool only affects that copy.

Credits and discards
--------------------

The scheduler holds a credit counter that starts at the pool size. A frame is
kept at stage B only if a credit is free, and the credit goes back when the
descriptor manager frees the index. The descriptor manager can therefore never
refuse an enqueue, which is why the enqueue interface has no ready. A discarded
frame leaves ``B`` and ``G`` untouched in the same stage that would have written
them, before any younger token can pick them up through forwarding.


Descriptor manager
==================

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Structure
     - Organization
   * - queue state
     - head index, tail index and count of each queue in flops
   * - data RAM
     - 4,096 words of 104 bits (buffer 16, length 14, stream 10, time 48,
       epoch 16), two single-port banks of 2,048
   * - link RAM
     - 1,024 words holding four 12-bit links each, 1R1W with a lane mask
   * - free lists
     - one per bank, a three-entry output buffer in flops, a FIFO of freed
       indices in a 1R1W register file behind it and a counter of never-used
       indices

The fresh-index counter hands out indices that were never used, so reset needs no
pass that fills the free lists. An enqueue takes its index from the bank that the
pending data read leaves alone. If that bank's list is empty, the enqueue takes
the other bank and the read waits a cycle. A frame for an empty queue skips the
data RAM and is installed straight into the head registers on lane 1 of the head
bus. Otherwise we write the data word and ``link[tail]``.

Every RAM pin is driven from flops, so each access is decided a cycle before the
macro sees it. The data RAM address, select and write data are registered, the
link write reaches the RAM a cycle after its enqueue, and the free-list writes are
registered the same way. A read can therefore meet the write to the same entry
that is still in its register, and the RAM would return the old word. Both the
link RAM and the free-list RAM forward the registered write value in that case.
The link case happens when a dequeue follows right behind an append to a
one-frame queue.

A freed index is also registered on its way to the free list and counts as free
while it sits there. Its credit goes back to the scheduler in the serve cycle,
and the index is in the list by the time a frame using that credit can arrive,
two cycles later. The spill and refill decisions of a free list look at
registered state only, not at the allocation of the same cycle, which keeps the
RAM pins and pointers off the allocation path. The third buffer entry makes up
for that. Whenever the RAM holds indices, the buffer still holds two, or one with
a read in flight, so one allocation per cycle is sustained.

When a head is accepted, its queue's bit is set in a 128-bit pending-dequeue mask.
Every queue can have one accepted head waiting, so a FIFO of accepts would have to
be as deep as the number of queues anyway. One dequeue per cycle is picked
round-robin from the mask and registered into the serve stage. The arbiter keeps
its pointer as a thermometer mask of the positions above the last grant. One
prefix OR over the masked requests and one over all requests give the lowest
request of each and the next mask, so a pick needs no subtract and no compare
with a pointer.

The serve stage frees the head index, returns a credit and, if the queue holds
more, reads ``link[head]``. The successor's index goes into a four-entry fetch
queue, and its data word is read from there and installed on lane 0. The arbiter
picks only while the fetch queue has room for every dequeue in flight, so the
serve stage never stalls. We read the link at dequeue time rather than at
install time, because the successor of a queue's last frame only exists once the
next frame arrives. When an enqueue and a dequeue hit the same queue in one
cycle, the dequeue goes first, so an enqueue behind a lone accepted head finds
the queue empty and is installed directly.


Watch and egress
================

Every queue head sits in ``nat_egress`` with its eligibility time, epoch and
payload, and two flags, pending and eligible. Heads arrive on the two install
lanes of the head bus. Each port keeps its own registered copy of both lanes,
loaded only for installs into its own queues. The compares then see the port's
heads without a mux across ports, and each copy of the install time drives only
its own port. The payload (buffer, length and stream) is registered once per lane
and shared by all ports.

Every 48-bit compare in egress and the watch ends in a register. The head flags,
the age matrix, the marks and the offer registers only ever see compare results
from the cycle before. Two bypasses keep the release latency where it was with
unregistered compares. A head that becomes eligible can go into the offer
register in the same cycle its flag is written, and a newly installed head that
becomes the earliest pending head of its class is armed straight from its lane.

Install lanes
-------------

An install settles in three cycles. We call the cycle in which the head bus shows
it I, and the two after it C and U.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work on one port
   * - I
     - The port matches the queue index and its lane copy loads the queue, class,
       time and epoch.
   * - C
     - The lane takes the difference of ``{epoch, time}`` and ``{now_epoch, now}``
       and compares its time with every head of the port, ties going to the lower
       queue. The ahead bits of the other class's heads and of the lane's own queue
       are set, so the displacement test in U needs no class compare. When both
       lanes install into the port, the two times are also compared with each
       other. The pending flag and the 16 ahead bits are registered in the lane's
       result register with the queue and class, and the lane pair bit in a
       register of the port. The head register of the queue loads time, class
       and payload at the end of C, with both flags still clear. A due install
       also sets a flag of its queue in the port, so that selection in U starts
       from one register per queue rather than from the lanes' shared result
       registers.
   * - U
     - The head's pending flag is written from the registered pending bit, or
       its eligible flag from the due flag, and the age matrix takes its new
       pairs from the registered ahead bits. A pending head that enters ahead of
       the earliest one of its class is armed. A due head can be selected into
       the offer register. A class 1 head found pending is compared with
       ``now`` once more for the late flag.

The head is pending when the difference lies in (0, 2^44 + 2^40], which covers
every time the scheduler can assign, and due otherwise. Only a zero epoch
difference matters, so this is the 48-bit subtract and two epoch equalities.

The head register loads at the end of C, not U, so an install into the same port
in the next cycle already compares against the new time. Two installs in the same
cycle cannot see each other in the head registers, which is what the lane pair
compare is for. From the end of C to the end of U the head has neither flag set,
so neither selection nor the watch can see it.

The result register keeps no time of its own. In U the head register already
holds the installed time, so the lane reads it there through a 16-way mux on its
registered queue index, for the armed copy and for the late compare. That mux
feeds a register in both cases and has most of the cycle to itself.

Late flag
---------

For a class 1 head found pending in C, the lane compares the time with ``now``
again in U and registers the result as the late flag, which is set in the cycle
after U. The pending test used the local time of the cycle before C, so local
time may have reached the head during C. The head's first watch check can be two
cycles after U, and without the late flag the class 0 gate would hear of the head
one cycle too late for the strict priority rule of the interface specification.

The late compare is part of install classification, like the pending test
before it, and is not a second watch comparator. It only ever sees the head that
the lane has just installed, and it never marks anything. A set late flag blocks
the class 0 load of its cycle and clears the class 1 idle flag of the watch. The
head itself is still marked by the watch.

The compare must be at or before. A head reached exactly by the input of C
(``E`` equal to the input of ``i + 1``) counts for the strict priority rule from a
class 0 transfer in ``i + 5``. Its first check can come in ``i + 4``, whose result
only reaches the class 0 gate in ``i + 5``, too late for the load in ``i + 4``.
A strictly-before compare would let that head through.

Age matrix
----------

Each port ranks its heads in one age matrix, kept as the 120 bits of the upper
triangle of a 16 x 16 matrix. Pending heads are ranked by eligibility time, as
the lane compares found it, and eligible heads by the cycle in which they were
marked, ties going to the lower queue index. Ranking eligible heads by time would
break after a long stall, because three times more than 2^47 apart have no oldest
among them.

A head that changes state in U rewrites its pairs. A pending install takes its
pairs from its registered ahead bits. A head marked or installed due is placed
behind every head that was already eligible. A pair of heads that change in the
same cycle is settled by the lane pair bit when both are installed pending, and by
queue index when both become eligible. The order between a pending and an
eligible head is never read, and it is rewritten when the pending head is marked.
Neither is the order between heads of different classes, because each class
selects among its own heads only.
Since the pending bits come from a register, the matrix has one next state, where
it used to form four and let the late pending flags pick one.

Eligibility watch
-----------------

``nat_watch`` keeps an armed copy (queue, time and a valid bit) of the earliest
pending head of every port and class. Each port has one 48-bit comparator, which
checks class 1 and class 0 in alternate cycles. A check in cycle ``c`` finds the
armed head reached when its valid bit is set and its time is at or before
``now``. The result is registered with the queue as the port's fire, and the
class's valid bit falls at the end of ``c``. In ``c + 1`` the registered fire marks
the head, which clears its pending flag and sets its eligible flag at the end of
that cycle.

Each port offers the watch one head per class to arm, and ``nat_watch`` loads it
in two cases.

* Displacement. A lane in U installs a pending head whose registered ahead bits
  put it ahead of every pending head of its class, leaving out a head marked in
  the same cycle. The new head replaces the armed copy at once, and the valid bit
  stays set. When both lanes displace the same class, the lane pair bit picks one.
* Reload. The valid bit is clear. The armed copy loads the earliest pending head
  of the class from the matrix, again leaving out a head marked in the same cycle.

Leaving out the marked head lets the class reload in ``c + 1``, the cycle of the
mark, so it is armed again for its next turn in ``c + 2``. Heads of one class that
fall due together are therefore marked every second cycle. A set valid bit always
means that the armed head is the earliest pending head of its class, and a time
that has fired can never mark a second head.

Pending heads are all within 2^44 + 2^40 of local time, and local time moves less
than 2^40 per cycle, so these compares never meet the wrap.

Offers and strict priority
--------------------------

Each port and class has an offer register. It loads the oldest eligible head of
its class. If no head of the class has its eligible flag set, it loads a head that
becomes eligible in this cycle, by a mark or by a due install, the lower queue
first when there are several. A head that becomes eligible is younger than every
eligible head of its class, so this is the choice the matrix would make a cycle
later. The bypass looks at the eligible flags as they are, an accepted head
included. Looking at the heads left after the accept instead would reload the
offer in the cycle of its transfer and keep it valid in the next. A held offer is
never reloaded. It stays the oldest eligible head of its class, because heads
become eligible behind it and it leaves only by its own transfer. Offers are not
sticky. When an offer is taken, the head's eligible flag is cleared at once, its
offer is idle in the next cycle and the queue's bit goes into the pending-dequeue
mask.

Class 1 wins. The watch keeps a class 1 idle flag per port. It is written at
every class 1 check, and is set only when the armed class 1 head was valid and not
reached, or when the port had no pending class 1 head. A late flag from either
lane clears it as well. The flag is written from the check even when a
displacement cancels its fire, because a reached armed head means the head that
displaced it is reached too. A class 0 head is loaded into its offer register only
when the class 1 idle flag is set, no late flag is set, and the port has no
class 1 head that is eligible or becoming eligible. Every term of this gate
comes from a flop.

The idle flag reaches the gate a cycle after its check. In the cycle of a check
that finds a class 1 head reached, the gate still sees the flag of the check
before, so a class 0 head can be loaded there and taken in the next cycle. The
class 1 head was not reached at the earlier check, so the transfer is one the
strict priority rule allows, and the class 1 head is offered right after it.

Registers added for the registered compares
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 38 12 14 36

   * - Register
     - Bits
     - Count
     - Reset
   * - Lane result valid
     - 1
     - 16
     - clear
   * - Lane result pending, ahead bits, queue and class
     - 22
     - 16
     - none, read only while valid
   * - Lane late flag
     - 1
     - 16
     - clear
   * - Lane pair bit
     - 1
     - 8
     - none, read only with both results valid
   * - Fire (mark valid)
     - 1
     - 8
     - clear
   * - Fire queue
     - 4
     - 8
     - none, read only with the fire
   * - Class 1 idle flag
     - 1
     - 8
     - set

That is 440 flops for the eight ports. The class 1 idle flag replaces the
register that held the outcome of the latest class 1 check, so the count grows by
432, as synthesis of the full design confirmed (35,458 flops before, 35,890
after). The due flags per queue and the registered table decode of the APB read
path came later and bring the design to 36,044 flops. The result register reads
its time from the head register instead of keeping 48 bits per lane, which would have added another 768. The result
register is clock-gated on its load, so at the power measurement's load it adds
almost nothing to the active flop-cycles.

Events that meet on one port
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events
     - Outcome
   * - Two installs in the same cycle
     - They compare with each other in C. Their pair is set by that bit if both
       are pending, and by queue index if both are due.
   * - An install one cycle after another
     - The second compares against the first's time, which the head register
       holds since the end of the first's C. Its U uses the first's flag, written
       at the end of the first's U.
   * - Install and a mark in the same U
     - The marked head is left out of the displacement test and out of the
       matrix's earliest head. A due install and the marked head become eligible
       together and are ordered by queue index.
   * - Install and an accept in the same cycle
     - A queue is installed only after its head was accepted, so an accept never
       meets the install of its own queue. The accepted head leaves the
       selection at once, and its pairs are rewritten by its next install.
   * - Ahead bit against a head that is replaced
     - A head is replaced only after it was accepted, and an accepted head is not
       pending, so the stale bit sits in a pair that is never read. The new head
       rewrites the pair in its own U from a compare against our time.
   * - Displacement in the cycle of a check of that class
     - The fire is cancelled. The new head passed its pending test against the
       local time of the cycle before, so it can be ahead of the armed head and
       already due. It is checked in the next turn of the class.
   * - Displacement in the cycle after a fire of that class
     - The fire marks the armed head. The new head's pending test and the check
       used the same ``now``, so the armed head was the earlier of the two.
   * - Class 1 head falls due while a class 0 head is offered
     - The class 1 fire clears the class 1 idle flag, and the mark makes a
       class 1 head eligible in the same cycle. The class 0 offer is idle in the
       next cycle, and the class 1 offer is valid instead.
   * - Fire of the other class in flight
     - Each port has one comparator, so it fires at most one class per cycle and
       marks at most one head per cycle.

Release latency
---------------

The release bound of the interface specification counts from ``t0``, the later of
the install cycle and the first cycle whose ``local_time`` input has reached the
head. The table counts the cycle in which the head is first offered. A check in
cycle ``c`` compares with ``now`` of ``c``, which is the input of ``c - 1``.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Case
     - Cycles
     - Offered
   * - Reached at or before the install cycle ``i = t0``
     - due in C (``i + 1``), eligible and selected in U (``i + 2``)
     - ``t0 + 3``
   * - Reached in the cycle after the install, ``t0 = i + 1``
     - pending in C, armed from the lane in U (``i + 2``), checked in ``i + 3``
       or ``i + 4``, marked and selected in ``i + 4`` or ``i + 5``
     - ``t0 + 5``
   * - Installed earlier and armed, reached in ``t0``
     - checked in ``t0 + 1`` or ``t0 + 2``, marked and selected a cycle later
     - ``t0 + 4``

The worst case is 5 cycles, as it was with unregistered compares, which leaves
one cycle inside the 6-cycle bound. A check that fires can offer at ``c + 2`` at
the earliest, and the input of ``c + 1`` is at or after the input of ``c - 1``, so
nothing is offered before local time has reached it. When several heads of one
port fall due together they are marked one at a time, so the bound is defined per
head while the port keeps taking nothing else.

A class 0 head is held back only by a class 1 head that is eligible or has been
found reached, by a check or by a late flag. If its load in cycle ``h`` is held
back, a class 1 head of the port is offered by ``h + 3``. A head loaded right after
its own check is loaded in a class 1 turn, and then the class 1 offer comes by
``h + 2``. Either way it comes no later than ``t0 + 6``, so with the port ready a
transfer falls inside the class 0 head's bound. One case has no cycle to spare. A
class 0 head that displaced the armed head of its class and cancelled its fire is
marked at ``t0 + 4``. If a class 1 head blocks its load there, the class 1 offer
comes at exactly ``t0 + 6``. This slowest case cannot repeat. The displacing head
passed its pending test against the input of the cycle before the check, and any
head that displaces it in turn must be later than that input, so it cannot be
ahead of it.

The strict priority rule counts a class 1 head installed before ``t - 4`` and
reached by the input of ``t - 4``. A class 0 transfer in ``t`` needs its offer
register loaded in ``t - 1``. Take a class 1 head installed in ``i``, so
``t - 1`` is ``i + 4`` or later.

* Due at install. Its eligible flag is set from ``i + 3``, and in ``i + 2`` it
  blocks the load as a head becoming eligible.
* Reached by the input of ``i + 1``. The late flag is set in ``i + 3`` and
  clears the idle flag from ``i + 4`` on.
* Reached by the input of ``x``, ``x`` at or after ``i + 2``. It is checked by
  ``x + 2``, which clears the idle flag by ``x + 3``, and ``t - 1`` is at least
  ``x + 3``.

When the head is not the earliest of its class, the earlier head is reached as
well and is caught the same way. After its fire the idle flag stays low, because
the next head is checked two cycles later, and the mark makes the head eligible.


Registers
=========

Every transfer is decoded in its setup cycle, which decides whether the address
is mapped and writable and also registers the address with its decode, that is
the table it falls into, if any, and a copy of the index for each table. In the
access cycle the read data is selected from these registers, which keeps the
table multiplexers off the APB input paths and the address compares off
``prdata``. A plain register therefore completes without a wait state. A stream
command goes through the staging registers. Its write holds ``pready`` low
through the ``e2f`` multiply, the wait for a pipeline slot and the token's
write-back, and the response carries the row for a READ.

The ``e2f`` multiplier takes one bit of ``burst`` per cycle and keeps the partial
product in carry-save form, so a step is one full-adder row with no carry chain.
Two more cycles resolve the carries, the lower half first, and the product is
ready 26 cycles (``BURST_W + 2``) after the start.

A qmap write checks the allocation rules in one cycle, updates the qmap and owner
tables and then waits for ``lookups_settled``. The class of a queue is that of
its last owner. A released queue keeps its class, so frames still in it are
offered in the class they were queued in. Refusals answer with ``pslverr`` and
leave their code in the status register.

Sweeper
=======

A stream that goes quiet leaves its bucket-empty time behind, and a quiet group
leaves its eligibility time behind. After 2.15 s those times would wrap round in
the modular order and look like the future. The sweeper stops that. It raises one
token every ``sweep_interval`` cycles and walks a cursor over every stream
index. The token for index ``s`` also carries group ``s mod NUM_GROUPS``.

The group part runs for every index and moves a valid ``G`` up to at least
``now - 2^40``. The stream part runs only for a configured stream. It is a frame
update with zero length, arrival ``a_s = now - 2^40`` and the group left out, in
which the largest ``e2f`` the block accepts, 2^45, stands in for the row's own.
A bucket that is full at ``a_s`` even for that ``e2f`` moves to
``a_s - 2^45``, and any other bucket is left alone. A later frame cannot arrive
before ``a_s``, and a later WRITE cannot raise ``e2f`` past 2^45, so the moved
bucket is still full for every frame that either bucket would have found full.
With the row's own ``e2f`` in the test, a WRITE that later raised ``e2f`` would
find a partly full bucket where the unswept one was full.

The interval timer runs freely and counts the visits that have fallen due and
not yet entered the pipeline, up to three. A visit waits for a free slot until
the next one falls due behind it. It is then urgent, and so is every visit
that follows it while the count stays above zero. An urgent visit holds the
frames of its own stream at S0 and takes the next even cycle on which no older
token of its stream is in flight, ahead of commands and frames. The last such
token leaves W at most eight cycles later, so an urgent visit enters within
nine cycles, and every visit enters at most ``sweep_interval + 10`` cycles after
it falls due. ``REG_SWEEP_INTERVAL`` refuses intervals from 1 to 15, which keeps
that bound below two intervals, so at most two visits are ever counted, and
holds sweeps to one slot in eight. Frames need about one slot in six at line
rate. At an interval of 1 or 2 the urgent sweeps would take every slot.

A full pass takes ``NUM_STREAMS * sweep_interval`` cycles, plus the lateness of
one visit. At the reset interval of 1,024 that is 2.2 ms, and local time may
advance by 2^45 LSB (0.54 s) per pass, so real time is far inside the limit.
After a visit ``B`` is at most ``2^40 + 2^45`` behind local time, and the next
visit of the same index comes less than two passes later, so ``B`` never falls
``2^40 + 2^45 + 2^46`` behind, inside the modular window of 2^47. Testbenches
that fast-forward time shorten the interval.


Power control
=============

The power target is 12% of flop-cycles with an active enable and 5% of cycles
with each RAM selected, at 10% load on 200 streams. Every register bank wider
than a few bits has its own load condition, and the large banks (head registers,
queue state, tables, pipeline stages, staging registers) are clocked through
``nat_clock_gate`` with that load condition as the gate enable. The flops keep
their explicit enables, so the gates are redundant and cannot change behaviour.
``nat_power`` forces every gate open while ``gate_enable`` is 0, ``gate_test`` is
1 or the block is in reset, so gated banks see their reset. Each gate carries
its flop count as the ``FLOPS`` parameter, and the testbench adds these up to get
the enable fraction.

The RAM wrappers keep each macro idle between real accesses, with the select low
and the address and data inputs held at zero. At 10% load a frame arrives every
124 cycles and costs two stream RAM accesses, which is about 1.6% of cycles,
and the data, link and free-list RAMs see at most two accesses per frame each.


Memories
========

.. list-table::
   :header-rows: 1
   :widths: 18 26 28 28

   * - Memory
     - Size
     - Release macros
     - Port use
   * - stream RAM
     - 1,024 x 256
     - 4 x fakeram7_256x256
     - one read or write per cycle, alternating
   * - group RAM
     - 128 x 64
     - 1 x fakeram7_128x64
     - read in S3, write in W
   * - data RAM
     - 2 banks of 2,048 x 104
     - 6 x fakeram7_2048x39, three per bank
     - one access per bank per cycle
   * - link RAM
     - 1,024 x 48 (four 12-bit links a word)
     - 8 x fakeregfile_128x64
     - 1R1W, four lanes
   * - free lists
     - 2 x 512 x 44 (four 11-bit indices a word)
     - 8 x fakeregfile_128x64, four per bank
     - 1R1W, four lanes

The wrappers pick the macro from the depth and width and tile it. Arrays of
4,096 bits or less, and every array without the macro define, use a behavioural
array instead, so the formal sizes run without macros. The other tables (queue
state, qmap, owners, residence times, stream flags, heads and the FIFOs) are
flops. A stream row holds the configured
and enable flags, the group, ``ns_per_bit`` (38 bits), ``burst`` (24), ``e2f``
(46), ``B`` (48) and the pass and discard counters (32 each). The three data RAM
macros of a bank give 117 bits, so the 16 epoch bits fit into what would otherwise
be spare.


Corner cases that shaped the design
===================================

Five cases from the design review (SR-1 to SR-5) explain parts of the design
that might otherwise look more elaborate than needed.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Feature
     - Case
     - What the design does
   * - Epoch bits
     - A head that waited more than 4.0 s behind a stalled port had a 48-bit
       difference that made it look pending again.
     - Every eligibility time carries a 16-bit epoch, and install compares over
       64 bits, good for 3.3 days.
   * - Per-class watch
     - With one armed head per port for both classes, heads were marked one
       per cycle in time order. A backlog of due class 0 heads delayed the
       marking of a due class 1 head, and class 0 could be offered meanwhile.
     - Earliest pending head per port and class, one comparator alternating
       between the classes, class 0 offered only while the latest class 1
       check found nothing due.
   * - Sweeping every group
     - The group part rode on stream tokens that were skipped for unconfigured
       streams, so a group whose index matched only unused streams was never
       swept.
     - The group part runs on every step, and only the stream part is skipped.
   * - Copy chain rule
     - A copy took the verdict of the copy just ahead, even when that one was
       unmapped or found no credit and never charged the bucket.
     - Copies share a chain state that resolves only when a copy charges the
       bucket or fails the burst or residence check.
   * - Burst-long fix
     - For a frame exactly one burst long, rounding can make ``L`` one LSB
       larger than ``e2f``. The new bucket time then came out later than the
       exact value, a small but steady loss of rate for such streams.
     - When ``8 * length == burst`` the term ``L - e2f`` is taken as 0.

The configured and enable flags are also kept in flops, the credit counter and a
16-entry release FIFO sit in the scheduler, and qmap writes wait for the pipeline
to drain its old lookups. The
interface specification gives the resulting behaviour in full.
