=========================
FRER engine design review
=========================

The plan of the FRER engine was reviewed before its RTL was written, by a
reviewer who had only the requirements and the plan. Each finding came with a
failing case, and the plan was fixed before design work started. The recovery
rules and the pipeline are also model-checked in Murphi (``make model``), and
what the models found is listed after the review. The last column names the
tests of the FRER test lists (``make test TEST=<name>``), the runs and the
assertions of the bound checkers that cover each row.

Review of the plan
==================

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-1
     - With the stages R, C1, C2, C3 and W the write came four cycles after the
       read. At one token per two cycles, the token read in cycle ``t + 4``
       met the write of the token read in ``t`` on the single-port RAM, in
       every slot.
     - high
     - A fifth stage (C4) puts the write five cycles after the read, so reads
       and writes fall in alternate cycles. Forwarding covers the older tokens
       that have not written back.
     - assertion "RAM read and write in one cycle" of
       ``nat_frer_recover_checker`` in every run, with back-to-back tokens of
       every kind in ``recover_distance`` and ``recover_random``, ``make model``
       (pipeline model), and the proofs ``frer_recover_ram_member`` and
       ``frer_recover_ram_compound`` (``make formal``)
   * - FR-2
     - The latent test put ``base - v`` and the signed compare with the limit
       in one stage (about 2.2 ns). A sweep right behind a frame of the same
       function chained the frame's counter add, the forwarding multiplexer
       and the shifted adds of the multiply (about 2.6 ns).
     - medium
     - One carry chain per stage, with ``v`` in C2, ``diff`` in C3 and the
       compare in C4. Every field is forwarded into the stage that first uses
       it, from the stage register of the older token that holds it.
     - ``frer_latent_behind``, ``recover_latent``, and ``make synth_frer``,
       which reports the slack at the slow corner but does not fail on it
   * - FR-3
     - Latent tests ran only when the sweep came by, up to hundreds of ticks
       after the deadline and on later counters, so the engine raised events
       that the model did not. With a 2-tick period the deadlines fell behind
       by more than the stamp window and the tests stopped.
     - medium
     - The first frame or sweep of the function at or past a deadline does the
       work on the counters as they stand, and the event names the deadline.
       Latent periods shorter than the worst-case sweep interval are refused.
     - ``frer_latent_saturated``, ``frer_latent_paths``,
       ``frer_latent_order``, ``frer_latent_refusals``, ``recover_latent``, and
       the proofs ``frer_sweep_visit`` and ``frer_sweep_visit_unbounded`` of the
       sweep interval the refusal rests on (``make formal``)
   * - FR-4
     - A late duplicate whose C1 fell a cycle before or after a timeout tick was
       passed or discarded depending on the FIFO depth, the slot phase and the
       forced maintenance slot, which no model can see.
     - medium
     - A frame carries the tick at which it was accepted. A maintenance token
       carries the tick of the oldest waiting descriptor, or the current tick
       when none waits.
     - ``frer_timeout_edge``, ``recover_timeout``, assertions "tick decreased in
       token order" and "maintenance tick is neither the oldest waiting nor the
       current tick" of ``nat_frer_ingress_checker``
   * - FR-5
     - With one result FIFO in arrival order, a release output held low for
       200 cycles kept a passed frame of another stream for 150 cycles, past
       the 24-cycle latency bound, and then stopped all ingress.
     - medium
     - Separate pass and release FIFOs, each in arrival order. Admission
       reserves one entry in each, and the one a verdict does not use goes back
       at once.
     - ``frer_release_hold``, ``frer_backpressure``, and the proof
       ``frer_flow_latency`` (``make formal``), which fails on a copy that holds
       the pass output while a release waits

Protocol model
==============

The protocol model follows frames from one talker over lossy paths into one
recovery function. Its findings are limits of the rules of IEEE 802.1CB-2017,
7.4.3, which the engine follows exactly, so none of them is fixed in the
design. The interface specification states each limit (section Limits of the
recovery rules), and ``make model`` checks the properties inside those limits.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PM-1
     - The function times out while a copy of the last passed frame is still
       on a slower path. That copy then passes again through ``TakeAny``.
     - medium
     - None in the design. The reset period, in ticks, must be longer than the
       largest delay between the copies of one frame.
     - ``make model``, ``frer_limits``, ``frer_timeout``, ``recover_timeout``
   * - PM-2
     - More than ``2^16 - length`` frames follow the newest passed frame
       before the timeout. A new frame then aliases into the window and is
       discarded as a duplicate, or passes without moving ``RecovSeqNum``.
     - low
     - None in the design. The specification limits the frames a talker may
       send within the reset period and the largest path delay.
     - ``make model``, ``frer_limits``
   * - PM-3
     - After a reset the first shifts count the zeros of the cleared history as
       lost. Up to ``length - 1`` frames are counted lost, whether they were
       never sent or passed before the reset.
     - low
     - None in the design. The specification gives the worked case of frames
       100 and 103 at a history length of 4.
     - ``make model``, ``frer_limits``, ``frer_wrap``, ``recover_window``
   * - PM-4
     - ``length`` frames in a row are lost on every path. Every later frame is
       rogue and is discarded until the timer runs out, because a discard does
       not restart the timer of a sequence recovery function.
     - medium
     - None in the design. The specification states the limit.
     - ``make model``, ``frer_limits``
   * - PM-5
     - With the match algorithm, frame 1 passes before the late copy of frame
       0 arrives, which then differs from ``RecovSeqNum`` and passes again.
     - medium
     - None in the design. The match algorithm only removes duplicates from a
       stream whose frames do not overlap on the paths.
     - ``make model``, ``frer_limits``, ``recover_match``, ``frer_match``
   * - PM-6
     - In an individual recovery function every discard restarts the timer, so
       a path that keeps sending never times out. After a gap of ``length``
       frames every frame is rogue until the stream pauses for a reset period,
       or until it has moved ``2^16 - length + 1`` frames on and frames alias
       into the window.
     - medium
     - None in the design. The specification states the limit.
     - ``make model``, ``frer_limits``, ``frer_limits_lap``, ``frer_timeout``,
       ``recover_tagless``
   * - PM-7
     - A reset command puts the function into ``TakeAny`` while a copy is on
       its way, and the copy passes again.
     - low
     - None, the standard allows it. The specification says so.
     - ``make model``, ``frer_limits``, ``recover_commands``,
       ``frer_command_race``
   * - PM-8
     - A copy stays on its path while the talker sends a whole lap of the
       sequence space. It then arrives behind the window's newest frame with
       its bit clear and passes with the payload of the lap before.
     - low
     - None in the design. A copy must leave its path before the talker has
       sent ``2^16`` more frames.
     - ``make model``, ``frer_limits``

Found while building
====================

The reference models, written from the specification alone, exposed these
cases in the specification while the RTL was built. Each was fixed in the
specification, and the RTL follows it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - VB-1
     - A function's rebase deadline falls due before its test deadline, and no
       token of the function comes between them. One token then found both
       due and ran the test first, on the old base, and raised an event. With a
       sweep between the deadlines the rebase came first and the test found a
       zero difference, so the outcome depended on the sweep.
     - medium
     - Due latent work runs in deadline order, and the test goes first on
       equal deadlines.
     - ``frer_latent_order``, ``recover_latent``
   * - VB-2
     - A reset command meets a function that has timed out but that no frame
       or sweep has processed yet. It counts one or two resets depending on
       whether the sweep came first.
     - low
     - The specification states that a command finds such work done or not,
       and that both outcomes are correct. The reference model accepts both.
     - ``frer_command_race``, ``frer_config_traffic``
   * - VB-3
     - The specification's example of lost counting after a reset said that
       frame 103 after frame 100 counts no loss. By its own rule it counts 3
       (97 to 99), and frame 104 is rogue.
     - low
     - The example was corrected.
     - ``frer_wrap``, ``frer_limits``
   * - VB-4
     - A refused latent period check took three wait states, where the
       specification promised a refusal in the first access cycle.
     - low
     - The specification gives the three wait states of the check.
     - ``frer_latent_refusals``

Review of the changes
=====================

The changes made to the pipeline while it was built were reviewed afterwards by
a reviewer with no part in them: tokens at any spacing with forwarding at three
and five cycles and the deferred write, due latent work in deadline order, the
latent base picked at the end of C2, the timer's start-up, and the latent period
product in carry-save form. The reviewer found one fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - Firmware writes ``TICK_PERIOD`` in the first cycle after reset, or
       within two cycles of a firing sample. The timer added the new period
       at the start or at that fire, where the specification gives the old one,
       so ``TICK`` ran one behind the specification for most of every period.
     - medium
     - The timer reads the tick period three cycles late, with every copy reset
       to the reset value, and the specification says that a write counts from
       the sample after the cycle in which it completes.
     - ``frer_tick_period``, the timer assertions of
       ``nat_frer_sweep_checker``

Review of the engine
====================

The engine as built was reviewed against its specification and IEEE
802.1CB-2017, and each suspected fault was run as a directed test on a copy of
the top-level bench. The review found four cases that the interface
specification left open or stated wrongly, each now settled there
without a change to the design, and two faults of the bench, which were fixed.
The ``ER`` rows are the cases and the ``TB`` rows the bench faults.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - ER-1
     - A config command lengthens the history of an enabled vector function
       from 4 to 32, or switches it from match to vector, and a late copy of a
       frame passed before it arrives. The new window positions hold no
       history, so the copy passes again, where the specification said that a
       rewrite under traffic passes no duplicate.
     - low
     - None in the design, which keeps state and counters as specified. The
       specification now says which rewrites can pass one more copy and which
       cannot. The reference model already predicted it.
     - ``frer_config_rewrite``, ``frer_config_race``
   * - ER-2
     - ``rst_n`` falls while a command waits with ``pready`` low, or while a
       read is in its setup phase. The transfer is dropped, and a master that
       holds ``psel`` and ``penable`` until ``pready`` waits forever.
     - low
     - None in the design, whose shaper has the same rule. The specification
       requires the APB master to share the reset and to start no transfer
       while ``rst_n`` is low.
     - No test, because a master that keeps the rule cannot reach the case.
       ``frer_reset_traffic`` and ``frer_reset_state`` reset the block between
       transfers and access it in the first cycle after reset.
   * - ER-3
     - An event is dropped at a full FIFO in the cycle in which an
       ``EVENT_CLEAR`` write takes effect. The overflow flag stays set, which
       the specification did not say.
     - low
     - None in the design. The specification now gives the drop precedence
       over the clear in that cycle.
     - ``frer_event_clear_drop``. The cycle of a drop cannot be seen at the
       ports, so the test moves the write across it one cycle at a time. The
       flag stayed set for writes up to 14 cycles after the dropping frame's
       transfer and was cleared from 15 on.
   * - ER-4
     - The staging, read-back and ``ERROR`` registers read 0 after reset,
       which the specification did not state.
     - low
     - The specification now says that every register resets to 0 unless
       its table row gives another value.
     - ``frer_register_rules``, and the model's check of every read-back
       register before the first read command
   * - TB-1
     - Twenty latent tests fall due on functions that get no frame, so sweeps
       raise the events and four are dropped. The reference model counted only
       the events of tokens it had run itself, and failed the overflow flag
       and ``COUNT_EVENT_OVERFLOW`` as impossible.
     - medium
     - At every read of ``STATUS``, ``EVENT`` and ``COUNT_EVENT_OVERFLOW`` the
       model counts the events that can have reached the FIFO since the last
       pop, those that sweeps can have raised included, and accepts an
       overflow only when they are more than 16.
     - ``frer_sweep_overflow``, where 16 events raised by sweeps must leave
       the flag clear and 20 must set it. A flag forced high at 16 events
       fails the model, and the model without the fix fails the run.
   * - TB-2
     - ``advance_time`` took only the boost off the amount, while every cycle
       also added the normal step, so a long fast-forward went about 0.83%
       too far at a 1 µs tick, and ``approach_tick`` could pass its tick
       without a report.
     - medium
     - The normal step of every cycle counts toward the amount, so a
       fast-forward ends exactly on it, and ``approach_tick`` fails the test
       when the tick ends up more than one cycle nearer or two cycles farther
       than asked.
     - Every test that fast-forwards, among them ``frer_tick_wrap``, which
       now reaches a far tick in one step, ``frer_tick_wrap_traffic`` and
       ``frer_event_clear_drop``. With the old fast-forward the check fails
       ``frer_event_clear_drop``, ``frer_latent_paths`` and
       ``frer_tagless_timeout``.

Pipeline model
==============

The pipeline model checks the recovery pipelines cycle by cycle against
one-token-at-a-time update. The intended design gives no counterexample in
1,640,603 states. Deliberately wrong copies, among them a write four cycles after
the read (FR-1) and counters or latent fields forwarded from the wrong stage
(FR-2), each gave a counterexample, and the pipeline bench's
``recover_distance`` and ``recover_random`` tests and the recover checker's
assertions cover the same collisions in the RTL.

Each wrong copy's trace is also replayed on the RTL. ``recover_counterexamples``
runs the token streams of the write four cycles after the read, the counters,
state and latent fields forwarded from the wrong stage, the missing forward from
W, the member discard that reaches the compound table and the forward matches
that ignore the index or find a no-op, token for token in the pipeline bench. It
checks every result, event and row against the reference after each token.
Where a trace ran on unconfigured rows, which hide the fault at the outputs, the
case runs again on enabled functions. ``frer_slots`` replays the arbiter's
traces at the ports. Without the forced slot a sweep waited behind frames
forever, and a wait bound one slot short failed on a sweep that lost a forced
slot to a command. The test holds the latent work of a sweep and commands
issued back to back under saturated ingress to the bounds of the interface
specification. A
copy without the slot phase issued a command twice, and the test checks that a
lone command and a lone frame are each applied once.
