=============
Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the
requirements and the plan. Each finding came with a failing case, and the plan
was fixed before design work started. A second review of the plan added the
cases SR-1 to SR-5. The last column names the tests of the test lists
(``make test TEST=<name>``) and the proofs of ``make formal`` that cover each
row. A proof is bounded, and its depth is given with the proofs.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A queue holds A and B and C is enqueued behind B. If A's install read
       ``link[B]`` before B had a successor, B's successor is garbage at its
       dequeue, C is never offered and an index can be handed out twice.
     - high
     - The dequeue reads ``link[head]`` and then ``data[link[head]]``. An
       enqueue meeting a dequeue of the same queue is ordered after it.
     - ``dr1_single_queue``, ``desc_dr1``, proof ``desc_order``
   * - DR-2
     - With a backlogged stream on one queue, the next head becomes the earliest
       pending head while the armed register still holds the passed time of the
       head before it, so it fires at once.
     - high
     - The armed time has a valid bit, cleared on a fire, and a head that
       enters ahead of the armed one replaces it. A bound assertion checks that
       a valid armed head is always the earliest pending head.
     - ``dr2_backlog``, proofs ``egress_early_2x2`` and ``egress_early_1x4``
   * - DR-3
     - Class 0 and class 1 heads of one port cross together. The class 0 head is
       marked first and taken, and the class 1 head waits a frame.
     - medium
     - The watch keeps one armed head per class (see SR-4), so heads of the two
       classes are never ranked against each other.
     - ``class_priority``, ``heads_cross_together``, proofs
       ``egress_priority_2x2`` and ``egress_priority_1x4``
   * - DR-4
     - The customer's example multicast to two ports charges stream 17 once per
       copy, so frame 2 of port 4 is discarded.
     - medium
     - A copy reuses the verdict of the copy that charged the bucket (refined
       by SR-3).
     - ``copies``, ``example_multicast``
   * - DR-5
     - Streams 17 and 18 share group 57. Forwarding matched on "same stream or
       same group" hands stream 18 the bucket of stream 17.
     - high
     - The bucket and counters forward by stream, the group time by group.
     - ``back_to_back``, ``same_stream_group``, ``sched_same_group``, proof
       ``sched_forwarding``
   * - DR-6
     - A disable and enable, or a rate rewrite, with frames queued refills the
       bucket and breaks (b, r).
     - high
     - Only the first WRITE after reset fills the bucket.
     - ``rate_rewrite``, ``rate_disable_enable``
   * - DR-7
     - After back-pressure all 16 readies rise together and a 16-entry dequeue
       FIFO overflows, leaking descriptors.
     - high
     - A pending-dequeue mask with one bit per queue, served one per cycle.
     - ``dr7_release_all``, ``desc_dr7``, proofs ``desc_conservation`` and
       ``pool_conservation``
   * - DR-8
     - A port stalls for over 2.15 s. Times of its eligible heads no longer
       order, and a late install reads as a future time.
     - high
     - Eligible heads are ordered by marking order. The pending test at install
       uses the 64-bit time with the wrap count (see SR-2).
     - ``port_stall_3s``
   * - DR-9
     - Three or more heads of one port fall due in one cycle and the third is
       offered 9 cycles after the crossing.
     - high
     - One mark per cycle per port, and the bound is defined per head while its
       port is ready and takes nothing else.
     - ``heads_together``, ``heads_cross_together``, proof ``egress_bound_1x4``
   * - DR-10
     - Stage S5 chained ``L - e2f`` and ``a + D``, two 48-bit adds in one cycle.
     - medium
     - ``a - e2f`` is formed in S4, so S5 holds one add on each path.
     - ``make pnr``, which lays out the scheduler at its release size and fails
       on negative slack. ``make synth`` reports the full-size slack but does
       not fail on it.
   * - DR-11
     - With 20 fractional bits a rate of 10 Gb/s cannot be set within 1 ppm.
     - medium
     - ``ns_per_bit`` has 24 fractional bits and software rounds up.
     - ``rate_accuracy_fast``, ``rate_accuracy_slow``
   * - DR-12
     - Offer jitter alone can put a rate measured on offer instants above the
       configured rate.
     - medium
     - The rate is measured on offered eligibility times, and offer instants
       are checked against the 6-cycle bound.
     - ``rate_accuracy_fast``, ``rate_accuracy_slow``, ``precision``
   * - DR-13
     - A frame looked up the old qmap entry before a remap and is enqueued after
       software read occupancy zero and reassigned the queue.
     - low
     - A qmap write completes only once every frame that looked up the old
       entry is queued or released.
     - ``remap_under_traffic``
   * - DR-14
     - An APB read or a sweep after reset reads a stream row that was never
       written.
     - low
     - A configured flag per stream in flops. Sweeps and reads skip rows whose
       flag is clear.
     - ``unconfigured_read_random_ram``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Only stream 17 is configured, in group 57. The sweeper skips unconfigured
       streams and so never clamps group 57. After 3 s idle, G looks like a
       future time and every frame is discarded for about 1.3 s.
     - high
     - Every sweep step clamps group ``s mod NUM_GROUPS``, whether stream ``s``
       is configured or not.
     - ``group_clamp_unconfigured``
   * - SR-2
     - A port is down for 4.2 s with two frames queued at ``t0``. After the
       first is taken, the second looks 95 ms in the future and is held.
     - medium
     - A 16-bit count of local-time wraps is kept with every eligibility time in
       the data RAM's spare bits, and the pending test uses the 64-bit value.
     - ``stall_4s_requeue``
   * - SR-3
     - The first copy of a frame is unmapped or finds the pool empty. The second
       copy either inherits that discard or passes without charging the bucket.
     - medium
     - A copy reuses a result only when an earlier copy charged the bucket or
       failed the burst or residence check. Otherwise it runs the full update.
     - ``copy_chain``
   * - SR-4
     - Three class 0 heads and one class 1 head of one port fall due in one
       cycle. Marking in time order offers a class 0 head first.
     - medium
     - One armed head per port and class, with the port's comparator checking
       the classes in alternate cycles. A class 0 offer needs the latest class 1
       check to have found nothing due (refined by ER-2).
     - ``class0_behind_class1``, proofs ``egress_priority_2x2`` and
       ``egress_priority_1x4``
   * - SR-5
     - Frames exactly one burst long lose almost two LSB each at about 10 Gb/s,
       1.17 ppm below the configured rate in all.
     - medium
     - When ``8 * length == burst`` the term ``L - e2f`` is taken as zero.
     - ``burst_long_rate``, ``burst_boundary``, ``sched_burst_long``

Registered compares in watch and egress
=======================================

Registering every 48-bit compare of egress selection and the watch changed the
architecture, so the design of that change was reviewed on paper before it was
built. No finding broke age order, the strict priority rule, the release bound
or the rule that nothing is offered early.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - ER-1
     - The watch assertions keep the old timing. A class 1 check in ``c`` reaches
       the armed head and the mark follows in ``c + 1``, when the comparator
       checks class 0, so the mark is compared with the class 0 armed head. The
       class 1 check outcome is compared with a class 0 mark, and the armed head
       differs from the offered head in every displacement cycle.
     - medium
     - The assertions were rewritten for the registered fire. A mark is checked
       against the armed head and local time of the cycle before, the valid bit
       must be clear after a fire that was not cancelled, the idle flag rule is an
       assertion of its own, and the armed head is compared with the matrix's
       earliest head outside displacement cycles.
     - ``watch_displace_cancel``, ``precision``, ``heads_together``
   * - ER-2
     - A class 1 check in ``c - 2`` finds A not reached and the check in ``c``
       reaches it. In ``c`` the class 0 gate still sees the idle flag set, so a
       class 0 head is offered and taken in ``c + 1``. The interface
       specification said a class 0 offer needs the latest class 1 check to have
       found nothing due, and the lag argument said a due class 1 head was
       eligible from ``i + 2``.
     - low
     - The Strict priority section of the interface specification says which
       check holds class 0 back and from when. The lag argument gives the
       eligible flag from ``i + 3`` and the block in ``i + 2`` from the becoming
       eligible term.
     - ``class0_behind_class1_lag``, proof ``egress_priority_2x2``
   * - ER-3
     - The late flag adds a 48-bit compare against local time per lane and port,
       outside the watch's one comparator per port. A strictly-before compare
       would let a head reached exactly by the input of ``i + 1`` through, and a
       class 0 transfer in ``i + 5`` would break the strict priority rule.
     - low
     - The compare stays in the lane as part of install classification, at or
       before, and the design explains why. It only sees the head just
       installed and never marks.
     - ``class1_late_install``, proof ``egress_priority_2x2``
   * - ER-4
     - The cost left out the result registers, about 1,150 flops over eight ports,
       and their 48 time bits repeat what the head register holds from the end
       of C.
     - low
     - The result register reads the time from the head register by its queue
       index. The design lists the added registers and their reset values, 440
       flops, and the power figure was measured again.
     - ``make synth``, ``power_10pct``

Stage A sums after the forwarding hit
=====================================

To take the forwarding hit off the 48-bit adds of stage B, stage A now forms the
start time, the full time and the doubled start from both the forwarded and the
read bucket, and the registered hit picks the finished sums. A reviewer with no
part in the change worked back-to-back tokens of one stream and of two streams
in one group, sweeps and rate rewrites behind frames, resets in mid-pipeline and
the 48-bit wrap through it, and proved the old and new stage A equal with Yosys.
The one fault was in the checks, not in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SA-1
     - The forwarding proof and the checker compared only the picked bucket,
       which after the change feeds just the uncharged bucket written back. A
       fault planted in a copy, in which the forwarded start sum used the read
       bucket, passed the forwarding proof at depth 22.
     - medium
     - The proof and the checker's ``a_stage_a_sums`` also compare each picked
       sum with the sum of the expected bucket.
     - proof ``sched_forwarding``, ``back_to_back``, unit tests of
       ``test_list_unit.txt``

Sweeper share and the sweep's bucket test
=========================================

Three faults of the sweeper were found in the released design by working cases
at its ports (SW-1 to SW-3). Their mend changed the sweeper's share of the
pipeline, the token order and the sweep's bucket test, so the change was
reviewed before it was built by a reviewer with no part in it. The reviewer
worked urgent sweeps and commands of one stream in every order, interval
rewrites with visits owed, resets, a saturated relay, sweeps behind frames of
the same stream and the ``e2f`` rewrites through it, recomputed the bounds from
the stage counts and ran a cycle model of the token choice. The bounds held.
The findings SW-4 to SW-7 were in the checks, the tests and two details of the
power unit.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SW-1
     - ``REG_SWEEP_INTERVAL`` = 1 with the relay sending frames of one stream
       back to back. An urgent sweep fell due every cycle and went ahead of
       every frame, so after eight descriptors ``in_ready`` stayed low and no
       offer or release appeared.
     - high
     - Intervals from 1 to 15 are refused with ``ERROR_SWEEP_RANGE``. At 16 or
       more, sweeps take at most one slot in eight.
     - ``sweep_short_interval``, ``refusals``
   * - SW-2
     - Interval 8 at 1 port x 4 queues, four or more frames of one stream
       waiting at the relay. An urgent sweep held by a busy stream and a
       command waited longer than an interval, and the power unit, which owed
       at most one visit, dropped the third. A due, an accept and an owed visit
       in one cycle also merged two visits into one.
     - high
     - The power unit counts up to three visits owed, and an urgent visit goes
       ahead of commands and no longer waits for a command request of its
       stream. A visit enters at most ``sweep_interval + 10`` cycles after it
       falls due, so at most two are owed. The checker keeps its own count of
       visits owed and asserts both bounds at every accepted interval.
     - power checker in every test, ``sweep_short_interval`` at intervals 16,
       17 and 1,024 with the relay saturated
   * - SW-3
     - A stream idle for 1 s at interval 4 (``e2f`` 2^25 LSB), then a WRITE
       raising ``e2f`` to 2^45 and forty 1,500-byte frames at one local time.
       The sweeps had left ``B = a_s - e2f``, so the bucket held about 2^40 LSB
       of tokens, and the later frames were eligible after their arrival,
       where with no sweeper all forty are eligible on arrival.
     - medium
     - A sweep tests the bucket against 2^45 instead of the row's ``e2f`` and
       moves only a bucket that is full for it, to ``a_s - 2^45``.
     - ``sweep_e2f_raise``, ``sched_wrap``, ``sched_random``, proof
       ``sched_forwarding``
   * - SW-4
     - The checker's ``a_stage_a_sums``, property 5 of the forwarding proof,
       the unit bench's reference and the Sweeper section still took the
       row's ``e2f`` for a sweep. With only the RTL changed, ``sched_wrap``
       and ``sched_random`` failed on all six seeds.
     - medium
     - All four take 2^45 for a sweep.
     - ``sched_wrap``, ``sched_random``, proof ``sched_forwarding``
   * - SW-5
     - ``group_clamp_unconfigured``, ``unconfigured_read_random_ram``,
       ``port_stall_3s`` and ``stall_4s_requeue`` fast-forwarded at interval
       4, which is now refused. At 16 the 4 s stall needs about 910,000
       cycles against its budget of 900,000, and the wait for three full
       sweeps in ``unconfigured_read_random_ram`` covered less than one.
     - medium
     - The tests use 16, the stall's budget is 1,000,000 cycles and the wait
       scales with the interval.
     - the four tests
   * - SW-6
     - The proof harnesses drive ``sweep_interval`` freely. At 4 with frames
       in every slot a 2-bit count of visits owed reached 4 in cycle 15 and
       wrapped to 0, dropping four visits at once.
     - low
     - The count saturates at three. Below 16 a visit can still be lost,
       which the register prevents.
     - none in simulation, since the register refuses such intervals
   * - SW-7
     - The proposed ``sweep.valid = pending != 0`` dropped the reset gate, so
       a visit owed when reset falls was still valid in the first reset cycle.
     - low
     - ``sweep.valid`` keeps ``rst_n``.
     - power checker (no sweep token in reset), ``reset_traffic``
