=========
Test plan
=========

The block is verified at the top level by directed and random tests that drive
the relay, port, release and APB models of the testbench and compare every
result with the reference model. Each row below is a feature of the interface
specification or a case of the design review, the tests that exercise it, and
the cover point that shows it was reached. Tests are run with
``make test TEST=<name>``. The formal proofs and the unit testbenches of the
scheduler and the descriptor manager are not listed here.

Coverage is measured with ``make coverage``. It builds each bench file list
once in Verilator (the top-level bench, that bench with the RAM macro models,
and the two unit benches), runs every test and seed of the test lists against
those builds, one per core at a time, merges the results and reports the line
and branch coverage of the RTL, file by file, together with every cover point.
The target is 90% of lines and of branches. The cover points are in the
testbench module ``nat_cover``, which is bound into ``nat_tb``. Points that
read the reference model classify each descriptor from the model counter it
moved, so they show what the model decided, never what the design did. Since
every test also runs in Verilator, a test that fails there alone is a failing
test. It is listed with its reason in ``dv/coverage/known_issues.txt``, and the
run reports it as known.

Coverage measure
================

A line counts as covered when every block on it has run at least once, in any
parameter set of its module. A branch is each arm of an ``if``, ``case`` or
conditional operator. The checker modules are left out of the figures, and
every exclusion is listed with its reason in ``dv/coverage/exclusions.txt``. A
run that fails leaves no coverage behind. The target fails when a run fails
that is not a known issue, when a run that passed wrote no coverage, when an
exclusion matches nothing, when a cover point is never hit, or when either
figure is under 90%. The merged data and the annotated sources are left in
``build/coverage``.

Handshakes and reset
====================

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or risk
     - Tests
     - Cover point
   * - Ingress back-pressure, ``in_ready`` low with a descriptor waiting
     - ``line_rate``, ``dr7_release_all``, ``random``
     - ``cover_ingress_stall``
   * - Every offer (port and class) transfers a frame
     - ``random``, ``heads_together``, ``precision``
     - ``offer[i].cover_transfer`` for each ``i``
   * - Offer held while the port is not ready
     - ``precision``, ``dr7_release_all``
     - ``cover_offer_held``
   * - Offer withdrawn before a transfer (offers are not sticky)
     - ``class0_behind_class1``, ``shared_queues_hol``
     - ``cover_offer_withdrawn``
   * - All readies rise together after back-pressure (DR-7)
     - ``dr7_release_all``
     - ``cover_ready_burst``, ``cover_four_transfers``
   * - Release held by ``release_ready`` low, releases back to back
     - ``random``, ``apb_with_traffic``
     - ``cover_release_stall``, ``cover_release_back_to_back``
   * - Reset in the middle of traffic
     - ``reset_traffic``, ``reset_mid_traffic``
     - ``cover_reset_with_ingress``, ``cover_reset_with_offer``,
       ``cover_reset_with_release``
   * - Descriptor and APB setup in the first cycle after reset
     - ``first_cycle_after_reset``
     - ``cover_ingress_first_cycle``, ``cover_apb_first_cycle``

Frame processing
================

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or risk
     - Tests
     - Cover point
   * - Each check that discards a frame (unconfigured, unmapped, arrival,
       burst, residence, pool)
     - ``counters_random``, ``arrival_window``, ``burst_boundary``,
       ``residence_boundary``, ``random``
     - ``frame_outcomes.outcome_point``, one bin per check
   * - Frames kept on arrival and frames held by the bucket, in both classes
     - ``example``, ``random``
     - ``frame_outcomes.outcome_point`` and ``class_point``
   * - Same-stream frames back to back in the pipeline (DR-5)
     - ``back_to_back``, ``same_stream_group``
     - ``cover_same_stream_back_to_back``
   * - Streams of one group back to back (DR-5)
     - ``back_to_back``, ``same_stream_group``
     - ``cover_same_group_back_to_back``
   * - Eligibility exactly at arrival plus maximum residence time, and one LSB
       later
     - ``residence_boundary``
     - ``cover_residence_exact``, ``cover_residence_one_late``
   * - A frame exactly one committed burst long (SR-5)
     - ``burst_boundary``, ``burst_long_rate``, ``example``
     - ``cover_burst_long_kept``
   * - Both edges of the arrival window, and arrival after local time
     - ``arrival_window``
     - ``cover_window_edge_kept``, ``cover_window_edge_refused``,
       ``cover_future_refused``
   * - Multicast copies reuse the verdict of the copy that charged the bucket
       (DR-4)
     - ``copies``, ``example_multicast``
     - ``cover_copy``, ``outcome_point.copy_kept`` and ``copy_discarded``
   * - A copy behind copies that failed checks 1 to 3 or 6 runs the full
       update (SR-3)
     - ``copy_chain``
     - ``cover_copy_unresolved_chain``
   * - Pool exhaustion and credit return
     - ``random``, ``dr7_release_all``
     - ``outcome_point.pool``
   * - A rate rewritten while that stream's frames are queued (DR-6)
     - ``rate_rewrite``, ``rate_disable_enable``
     - ``cover_rewrite_with_frames_queued``
   * - Rate accuracy over 100,000 frames (DR-11, DR-12)
     - ``rate_accuracy_fast``, ``rate_accuracy_slow``, ``burst_long_rate``
     - measured targets ``rate_error_ppm_*``, one per rate
   * - Throughput at line rate with 64-byte frames
     - ``line_rate``
     - measured targets ``ingress_ready_low_fraction`` and ``frame_rate``

Time
====

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or risk
     - Tests
     - Cover point
   * - Local time wraps while a stream is idle for three seconds
     - ``wrap``
     - ``cover_time_wrap``
   * - Local time standing still across a transfer
     - ``residence_boundary``, ``arrival_window``
     - ``cover_time_still``
   * - A port stalled past 2^47 LSB, so its due head looks like a future time
       in 48-bit order (DR-8, SR-2)
     - ``port_stall_3s``, ``stall_4s_requeue``
     - ``cover_stalled_transfer``
   * - The sweeper clamps groups of unconfigured streams (SR-1), and a stopped
       sweeper
     - ``group_clamp_unconfigured``, ``wrap``, and ``register_reset_values``,
       which writes a zero interval
     - ``cover_sweep_stopped``, and the sweep lines of the scheduler in the
       line coverage
   * - Sweep intervals below 16 refused, frames at line rate and no visit lost
       or late at the lowest accepted interval with the relay saturated by one
       stream (SW-1, SW-2)
     - ``sweep_short_interval``, ``refusals``, and the power checker in every
       test
     - ``refusals.code_point.sweep_range``, measured targets
       ``sweep_interval_*_frame_share``
   * - A WRITE raising ``e2f`` to 2^45 after a second of sweeps (SW-3)
     - ``sweep_e2f_raise``
     - the sweep lines of the scheduler in the line coverage
   * - Nothing offered before local time reaches the eligibility time, and the
       6-cycle release bound (DR-2, DR-9)
     - ``precision``, ``dr2_backlog``, ``heads_together``
     - measured target ``release_delay_max``

Egress selection and priority
=============================

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or risk
     - Tests
     - Cover point
   * - Both head lanes install in one cycle
     - ``heads_together``, ``heads_cross_together``
     - ``cover_install_both_lanes``
   * - Class 1 taken while a class 0 head of the same port is due (DR-3)
     - ``class_priority``, ``priority_every_cycle``
     - ``cover_class1_over_class0``
   * - A class 1 head preempts a class 0 offer (SR-4)
     - ``class0_behind_class1``, ``priority_every_cycle``
     - ``cover_class_preempted``
   * - Enqueue behind a head that is being dequeued (DR-1)
     - ``dr1_single_queue``
     - line coverage of the descriptor manager
   * - Heads of shared queues, oldest eligible first
     - ``shared_queues_hol``
     - ``cover_offer_withdrawn``
   * - Heads of one port meeting within three cycles: an install against
       another head falling due, an accept or a second install, at every
       offset from -3 to +3 cycles
     - ``heads_sweep``, ``heads_random``
     - offset table of the heads tests
   * - A head installed one LSB before, at and after its eligibility time,
       or falling due up to three cycles before or after its install
     - ``heads_sweep``, ``heads_random``
     - offset table of the heads tests
   * - A successor installed while other heads of its port are pending, and
       multicast copies queued on two ports
     - ``heads_sweep``, ``heads_random``
     - counts in the log of the heads tests
   * - Oldest eligible head on each offer, and both classes of a port never
       offered together, with class 0 made ready around a class 1 head
       falling due
     - ``heads_sweep``, ``heads_random``
     - order check of the heads tests

The heads tests put sixteen queues of both classes on one port and copy some
frames to a second port. Each round holds local time still while heads are
queued, then starts it, sends first frames and raises the readies at planned
cycles, so that heads fall due, are installed and are taken within a few cycles
of each other. ``heads_sweep`` moves the restart of local time cycle by cycle
over a fixed layout, and ``heads_random`` draws the layout, the times and the
cycles. Both measure the offset of every pair of events of a port and fail
unless each offset from -3 to +3 was seen, and ``heads_random`` runs extra
rounds until it has seen them.

Their order check takes the rule of the interface specification, section Queue
order and egress selection, where the ports can show it. A head is pending at
install when its eligibility time is after the local time of its install cycle,
and due when it is at or before the local time of the cycle before. An offer
must not show a head while another head of its port and class waits that ranks
first by one of these cases:

* both were pending at install, and the waiting one has the earlier time, or
  the same time and the lower queue,
* the waiting one was shown before the other was installed or fell due,
* the waiting one was due at install, earlier than the other was installed or
  fell due (or in the same cycle on a lower queue when both were due at
  install), and was installed at least 6 cycles before.

The last case allows for the release bound, because the specification lets an
older head appear on the offer after a younger one.

Registers
=========

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or risk
     - Tests
     - Cover point
   * - Reads of every register kind, and reset values
     - ``register_reset_values``
     - ``register_accesses.read_point``, one bin per kind
   * - Writes to every register kind, read-only and unmapped ones refused
     - ``refusals``, ``apb_errors``
     - ``register_accesses.write_point``
   * - Every error code of a refused access
     - ``refusals``, ``apb_errors``
     - ``refusals.code_point``, one bin per code other than the three
       range codes (see below)
   * - Partial write strobes refused
     - ``refusals``
     - ``cover_strobe_refused``
   * - Stream commands READ, WRITE, ENABLE and DISABLE, accepted and refused
     - ``refusals``, ``rate_disable_enable``
     - ``stream_commands.op_point``, ``op_refused_cross``
   * - A stream command with wait states, and one waiting on a blocked release
       path
     - ``apb_with_traffic``
     - ``cover_command_wait``, ``cover_command_release_blocked``
   * - A qmap write that waits for frames in flight (DR-13), and a qmap entry
       removed
     - ``remap_under_traffic``, ``remap_class_change``
     - ``cover_qmap_wait``, ``cover_qmap_remove``
   * - Reads of rows that were never written (DR-14)
     - ``unconfigured_read_random_ram``
     - ``register_accesses.read_point.result``
   * - Clock gates held open by ``gate_enable`` 0 or ``gate_test`` 1
     - ``apb_errors``, ``register_reset_values``, ``first_cycle_after_reset``
     - ``cover_gate_open``
   * - Power figures at 10% load
     - ``power_10pct``
     - measured targets of ``power_10pct``

RAM macros
==========

Synthesis and layout build every array of more than 4,096 bits from ASAP7
macros, which the wrappers in ``rtl/lib`` tile in rows and columns. The other
lists run the behavioural arrays of the wrappers. ``test_list_asap7.txt``
therefore runs six top-level tests again with ``NAT_ASAP7_MACROS`` defined and
the simulation models of the macros from ``rtl/lib/asap7`` (file list
``dv/tb_asap7.f``). Such a run is named after its test with ``.asap7`` added,
for example ``random.asap7``. At the release size the stream RAM has four rows
of macros, and the link RAM and each free list have eight and four rows of
register files. A read selects its row from the address, but its data arrives a
cycle later, when the address may already point to another row. The wrappers
therefore register the row of each read and keep it until the next read.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Feature or risk
     - Tests
     - Cover point
   * - Read data of a tiled RAM taken from the row of its own read, with reads
       and writes in other rows in between
     - ``random.asap7``, ``dr2_backlog.asap7``, ``line_rate.asap7``
     - lines and branches of the wrappers' macro branches
   * - A reset of the block in mid-traffic, which leaves the macro contents
       as they were, and random initial contents
     - ``reset_mid_traffic.asap7``, ``unconfigured_read_random_ram.asap7``
     - none, the runs' own checks
   * - SRAM select share on the macros at 10% load
     - ``power_10pct.asap7``
     - measured targets of ``power_10pct``

Points left out and results
===========================

Three error codes have no bin, because the release size cannot produce them.
The stream field of ``REG_STREAM_COMMAND`` is 10 bits wide, and the group field
of ``REG_STREAM_CONFIG`` and the queue field of a qmap entry are 7 bits wide, so
every value names a stream, group or queue (``ERROR_STREAM_RANGE``,
``ERROR_GROUP_RANGE`` and ``ERROR_QUEUE_RANGE``). ``refusals`` checks them on
a second instance of the block at the formal size (2 x 2 queues, 4 streams and
2 groups), and the line coverage of the register unit shows them reached. Both classes of one port
are never offered in the same cycle, because a class 0 offer is made only while
its port has no eligible class 1 head, so that case has no cover point either.

A full ``make coverage`` run merged all 124 runs of the shaper's lists, and
every run passed in Verilator. It reached 99.4% of lines (487 of 490), 99.6%
of branches (488 of 490) and all 101 cover points. The lines not reached are
the epoch of an eligibility time that falls before the latest wrap of local
time, in the write-back stage of the scheduler, and the headers of the two
type classes in the package, which hold no logic. The branches not reached are
the single-row arms of the row selects in the macro branch of the two-port RAM
wrapper. Every two-port RAM built from macros has more than one row at the
release size.