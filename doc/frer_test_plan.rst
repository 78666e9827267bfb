=====================
FRER engine test plan
=====================

The FRER engine is verified on two benches. The top-level testbench drives the
relay, both outputs and the APB through bus-functional models and compares
everything the engine shows with a transaction-level reference model. The
recovery pipeline, the hardest unit, has a testbench of its own that runs both
tables at two sizes against a one-token-at-a-time reference. Both benches run
with every bound checker, and the tests use fixed seeds.

``make test_frer`` runs the top-level list (``dv/tests/test_list_frer.txt``) and
the unit list (``dv/tests/test_list_frer_unit.txt``), and ``make test`` runs
them with the shaper's lists. One run is picked with ``TEST=<name>`` and
``SEED=<n>``. The Murphi models of the recovery rules and
the pipeline run with ``make model``, outside CI, and are described with the
models in ``dv/model``.


Reference model
===============

``nat_frer_model_pkg`` holds the top-level reference model. It follows the
interface specification in exact integer arithmetic and sees only the ports. The
monitor hands it every transfer, every APB access and the sample of
``local_time`` in each cycle, in cycle order. The model runs its own timer from
those samples with the rule of the specification, so each descriptor gets its
acceptance tick from the model, and it keeps ticks as counts since reset. Every
test first runs the model's recovery rules on worked cases computed by hand from
IEEE 802.1CB-2017, 7.4.3, and fails if one of them comes out wrong.

The model evaluates each event 48 cycles after it happened, so that a command
can still be placed ahead of frames that were transferred shortly before it.
Where the specification leaves an order or a moment free, the model keeps one
outcome for each possibility and drops those that the outputs and registers
contradict. This covers a command against the frames that can still wait in the
ingress FIFO, a timeout or latent deadline that a sweep or a later frame
applies, and an event that a sweep may already have pushed. No outcome left, or
more than 64 open at once, is a model error.

The model checks:

* every pass transfer (the whole payload) and every release transfer (buffer
  and reason), in order within each output
* that every accepted descriptor leaves exactly once and nothing else leaves
* every read-back register, 0 before the first read command and after it
  against the row the command can have copied
* the global counters, which a read may show up to four cycles late, and
  ``STATUS``, ``TICK``, ``COUNT_BYPASS``, ``COUNT_EVENT_OVERFLOW`` and every
  ``EVENT`` pop, where an overflow flag or count is accepted only once more
  events than the FIFO holds can have reached it since the last pop, those
  that sweeps can have raised included
* the completion and error code of every APB access

The bench itself checks ``irq`` against ``IRQ_ENABLE``, and the latent tests
check it against the events they expect.

The unit bench has its own reference, ``recover_ref`` in
``nat_frer_recover_ref_pkg``. It applies each token to its table one at a time,
in token order, and predicts the result, the done pulse and row of a command
and the latent event of every token at W.


Benches
=======

Top-level testbench
-------------------

``nat_frer_tb`` holds the engine at its release size with its bound checkers,
the bus-functional models, the port checker ``nat_frer_tb_checker`` and the
reference model. The clock period is 2.084 ns. Local time starts at a random
value and advances by 136,533 LSB a cycle, and a test can fast-forward it by an
exact amount in steps below a quarter of the tick period per cycle. Tests
configure the engine
through firmware calls written in C against the register header
(``dv/frer/fw/nat_frer_fw.c``), which return their APB operations one at a time
through DPI. The tests are in eight files under ``dv/frer/tb/tests``, for
recovery, the limits of the recovery rules, latent error detection, control and
system tests, the timer, the rules of registers, credits, reset and sweeps
(``nat_frer_tests_outcomes.svh``), and the cases of the review of the engine
(``nat_frer_tests_review.svh``).

A seed sets the generators of the test, the APB master, the relay and both
sinks, and the start of local time. The generators are the bench's own, so a
seed plays the same run in every simulator.

Recovery pipeline testbench
---------------------------

``nat_frer_recover_tb`` drives one token stream into four lanes, each a
``nat_frer_recover`` with its reference: the member and the compound table at 4
functions, and both at their release sizes (1,024 and 512). A token's index
names the member function, and modulo the table size the other functions, so
the small lanes see heavy aliasing. Tokens come at least two cycles apart,
including odd distances, which only this bench produces, and their ticks jump
freely forward. Outside a command the staged configuration changes at random,
so a pipeline that samples it at the wrong time is caught. The other table's
fields of each token and the upstream result carry noise.

Each lane checks, five cycles after each token, the downstream token and result,
the done pulse and row of a command, and the latent event. The reference rows
also aim the stimulus at edges (a ``delta`` at the window edge, a tick at the
deadline), but never judge the design.


Bus-functional models
=====================

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Behaviour
   * - relay, ``nat_frer_relay_bfm``
     - Sends queued descriptors, each after its own idle delay and not before a
       given cycle, with a random idle share. It holds ``in_valid`` and the
       payload until the transfer.
   * - pass and release sinks, ``nat_frer_sink_bfm``
     - Drive ``pass_ready`` and ``release_ready`` with a random low share,
       long holds of a given length started at random, or low until enabled
   * - APB master, ``nat_apb_bfm``
     - APB4 transfers with up to ``idle_max`` idle cycles before each, random
       ``pprot`` and random ``pwdata`` on reads
   * - firmware, ``nat_frer_fw.c``
     - Tick period, function set-up with and without latent detection,
       reset, clear, read with every read-back register, and event pops, as
       sequences of APB operations


Judging a run
=============

A run passes when its log holds ``TEST PASSED <name>``, the simulator exits
with 0 and the run ends within its time-out. The simulator exits with 1 on any
``$error`` or failed assertion, so every assertion of the bound checkers can
fail any run. A run marked random-init fails when the simulator is given no
random-init option.

At the end of a top-level test the bench waits until every accepted descriptor
has left, lets the model evaluate everything and counts the model errors, the
testbench errors and the failures of the port checker. Any of them fails the
test, and so does the watchdog. Tests also check their own stimulus, and a test
whose scenario did not happen (no duplicate released, no timeout, too few
offsets hit) fails with a testbench error. The unit bench fails on any lane
error, on a lane that checked no token or no command row, and on a test whose
stimulus never reached its case.


Tests
=====

Top level
---------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Seeds
     - What it checks
   * - ``frer_registers``
     - 1
     - ``ID``, ``VERSION``, ``STATUS`` and ``EVENT`` after reset, read-write
       registers with their unused bits, the tick period limits, writes to
       read-only and reads of reserved, unaligned and write-only addresses,
       partial and empty strobes (also on a command, and accepted on ``ERROR``),
       unknown operations, index range before operation, history lengths 0, 1
       and 33, a zero reset period, configs at the limits of both tables, and
       reset, clear and read commands, each with its error code
   * - ``frer_example``
     - 1, random-init
     - The worked example as firmware writes it: 100 µs ticks, a compound
       function with latent detection and two member functions, a frame lost
       on one path and on both, a repeat, 3 ms of silence and a timeout, then
       a failed path, its latent error, ``irq`` and the event
   * - ``frer_copies``
     - 1, 2
     - Two copies of every frame with 0 to 6 idle cycles between them, so 2,
       4 and 6 cycles apart in the pipelines, for one function and for four
       interleaved, then three paths with member functions, losses, lag and
       reordering
   * - ``frer_window``
     - 1, 2
     - History lengths 2, 3, 8, 16, 31 and 32 at both edges of the window and
       in a random walk around it, with rogue frames on both sides
   * - ``frer_window_edges``
     - 1, 2
     - History lengths 2 and 32 in both tables at both window edges and
       across the wrap of the sequence number, spaced and back to back, and
       with a member function ahead of the compound function
   * - ``frer_wrap``
     - 1
     - The wrap of the sequence number in both algorithms, lost counting after
       a reset, the specification's case of frames 100 and 103 or 104 at a
       history length of 4, and the wrap again after a reset
   * - ``frer_match``
     - 1
     - The match algorithm at history lengths 2 and 32 with repeats, steps,
       jumps and late numbers
   * - ``frer_tagless``
     - 1
     - Frames without a sequence number in both algorithms, with and without
       ``TakeNoSequence``, first in ``TakeAny``, with and without member
       functions
   * - ``frer_member``
     - 1, 2
     - Member functions ahead of a compound function with a babbling path and
       a match member, a disabled member, a frame that only its member
       function touches, and frames that no enabled function touches
       (``COUNT_BYPASS``)
   * - ``frer_timeout``
     - 1
     - Timeouts applied by frames after 3 to 5 idle ticks, a copy of a passed
       frame passing again after the timeout, a timeout applied by the sweeper
       alone, and a member function kept alive by discards, then reset by
       silence
   * - ``frer_timeout_edge``
     - 1, 2
     - A late duplicate transferred from 16 cycles before to 16 after the cycle
       of the deadline tick, with up to 14 descriptors sent ahead of it, under
       saturated ingress in the second half so that forced maintenance slots
       fall around it, and a competing read command in every third round. It
       needs 26 of the 33 offsets and both outcomes.
   * - ``frer_tagless_timeout``
     - 1, 2, 3
     - Frames without a sequence number 2 to 4 ticks after the last ones at a
       reset period of 3, straddling a tick edge, in both tables with and
       without ``TakeNoSequence``. It needs timeouts in all four functions
       and rounds without one.
   * - ``frer_register_rules``
     - 1
     - The order of the checks of an access (address, strobe, then tick range
       or command) and of a config command, ``ERROR`` kept over accepted
       accesses and replaced by a later refusal, strobes on reads, a member
       config with latent fields out of range, and ``CONTROL``, ``ERROR``,
       ``TICK_PERIOD``, ``TICK``, the staging and the read-back registers after
       a reset that follows writes to them, with ``CONTROL`` read in the first
       cycle after it
   * - ``frer_latent_config``
     - 1, 2
     - Latent detection turned on in a running function, a test at exactly
       the tolerated difference and one above, a rewrite that keeps it on
       with its deadlines and flag, clear, latent detection off while
       deadlines pass without an event, on again, disable and enable, and a
       reset command, each read back
   * - ``frer_pass_hold``
     - 1, 2
     - ``pass_ready`` held low while 300 duplicates flow on the release output
       with ``in_ready`` high, each timed against the latency bound, then new
       frames until admission stops with exactly 16 passes waiting. In the
       middle of every cycle ``in_valid`` is turned over for 100 ps, and
       ``in_ready`` must not follow it.
   * - ``frer_reset_state``
     - 1, 2, random-init
     - Events, the overflow flag, ``irq``, ``IRQ_ENABLE``, an error code and a
       tick period set, then reset with descriptors inside. ``CONTROL`` is
       read in the first cycle after it, ``STATUS`` 300 times during
       initialization with a descriptor waiting, and a read command waits for
       initialization. Nothing set before the reset is left. ``in_valid`` is
       turned over in every cycle as in ``frer_pass_hold``.
   * - ``frer_sweep_saturated``
     - 1
     - Ingress saturated with bypassed frames for over a sweep interval, while
       a timeout of each table and a latent test fall due on functions that
       get no frame. Read commands and ``EVENT`` pops issued one sweep interval
       after the deadlines, still under saturation, must show them.
   * - ``frer_tick_wrap``
     - 1
     - Functions idle for most of the 2^22 tick space, with stamps pulled
       forward and a timeout at a period of 2^20 - 1, then ``TICK`` across its
       wrap and frames of both tables one tick short of and at their
       deadlines across it
   * - ``frer_tick_wrap_traffic``
     - 1
     - Functions of both algorithms timed out by sweeps after 1.5 million idle
       ticks, and one left in ``TakeAny`` with an old stamp, then copies in
       both tables with timeouts across the wrap of ``TICK``, and latent tests
       whose events fall on both sides of it
   * - ``frer_tick_period``
     - 1, 2, 3
     - ``TICK_PERIOD`` writes completing from 3 cycles before to 3 after a
       firing sample, resets of 1 to 3 cycles near a firing sample with a write
       in the first cycles after reset, and copies accepted around two tick
       changes in a row against a reset period of one tick, so that a tick one
       cycle off shows as a wrong verdict or counter
   * - ``frer_limits``
     - 1, 2
     - The traces of the protocol model's findings replayed at the ports, each
       checked for the verdicts the finding predicts: a copy passing again
       after a timeout (and not with a longer reset period), a new frame
       aliased into the window after ``2^16 - length`` lost frames, lost
       counting after a reset and the specification's case of frames 100, 103
       and 104, rogue frames until the timeout, a late copy passed by the match
       algorithm, a member function that keeps discarding until a pause, a copy
       passing again after a reset command, and a copy a lap old
   * - ``frer_limits_lap``
     - 1
     - A member function that has seen a gap of ``length`` frames, fed a
       steady stream for a whole lap of the sequence space, discards until
       frames alias into the window and pass behind ``RecovSeqNum``
   * - ``frer_latent_paths``
     - 1
     - No event with both paths healthy, events and ``irq`` with one path
       failed, no event after the rebase that follows its repair, and an event
       raised by the sweeper when no frame comes after the test deadline
   * - ``frer_latent_behind``
     - 1
     - A due latent test in the token right behind a frame of the same
       function, with the two frames 1 to 12 cycles apart around the deadline
       tick
   * - ``frer_latent_saturated``
     - 1
     - Two functions of two and three paths, one path failing for a third of
       3,000 frames, under saturated ingress with local time fast-forwarded
   * - ``frer_latent_overflow``
     - 1
     - Twenty events at one deadline, twice: ``STATUS``,
       ``COUNT_EVENT_OVERFLOW`` (kept by ``EVENT_CLEAR``, and raised again by
       the second overflow), ``irq`` following ``IRQ_ENABLE`` with events
       waiting and with the overflow flag alone, ``EVENT_CLEAR`` written with 0
       and with 1, and the latent error flag of every function
   * - ``frer_sweep_overflow``
     - 1
     - Events that only sweeps raise: 16, which leave the overflow flag clear,
       then 20, of which 4 are dropped. ``STATUS``, ``COUNT_EVENT_OVERFLOW``
       and the pops are read a sweep interval after the deadline, before any
       frame or command of the functions.
   * - ``frer_event_clear_drop``
     - 1, 2
     - A full event FIFO and an event dropped at each test deadline, with an
       ``EVENT_CLEAR`` write completing from 4 cycles before the dropping
       frame's transfer to 27 after it and once 200 after. A write before the
       deadline tick must leave the flag set and one more than 64 cycles after
       the frame must clear it. ``COUNT_EVENT_OVERFLOW`` must count every drop.
   * - ``frer_latent_refusals``
     - 1
     - The latent period check at its limit (546 and 547 periods of 1 µs, one
       tick of 546,133 and 546,134 ns), each refusal after three wait states,
       paths 1 and 9, zero periods, the order of the checks, and configs
       without latent detection
   * - ``frer_latent_order``
     - 1, 2
     - Local time jumps past both latent deadlines of three functions with
       lone copies, and one frame each does the due work: no event with the
       rebase due first, an event with the test due first or with both due at
       the same tick
   * - ``frer_config_traffic``
     - 1, 2
     - Configuration rewrites under traffic that keep the algorithm and do
       not lengthen the history keep the state, so no second copy passes. Disable and enable under traffic reset the function, and so
       does an enable, but not a rewrite, when quiet. Each change is read back
       at once.
   * - ``frer_config_rewrite``
     - 1
     - Late copies after a rewrite with the relay idle. One more copy passes
       after the history is lengthened or match is switched to vector, in
       both tables, and none after a rewrite that keeps or shortens the
       history or switches vector to match.
   * - ``frer_config_race``
     - 1, 2
     - Config commands of both tables whose access phase falls from 2 cycles
       before to 12 after the transfer of a frame of the same function: the
       history length rewritten from 8 to 4 up to 16, a disable, an enable,
       and latent detection or the match algorithm turned on
   * - ``frer_command_race``
     - 1
     - Reset, clear and read commands of both tables whose access phase falls
       from 2 cycles before to 12 after the transfer of a frame of the same
       function
   * - ``frer_slots``
     - 1, 2
     - The slot arbiter cases of the pipeline model at the ports. With the
       relay idle, a lone read, a reset and a frame are each applied once.
       Then frames wait in every slot until a sweep interval after the latent
       test deadline of a function that gets no frame, first with only the
       sweeper waiting and then with commands back to back. The event must
       come from a sweep within 1,024 x 256 cycles of the deadline, every
       command must complete within 300 cycles, and one of them must wait for
       a second forced slot.
   * - ``frer_backpressure``
     - 1, 2
     - Random and long back-pressure on the pass output, the release output
       and both, with copies of eight functions
   * - ``frer_release_hold``
     - 1
     - ``release_ready`` held low while over 300 passes flow, each timed
       against the latency bound with ``in_ready`` high. Then duplicates use
       every release entry, after which ``in_ready`` must stay low with
       exactly 16 releases waiting.
   * - ``frer_reset_traffic``
     - 1, 2, random-init
     - Reset of 1 to 20 cycles with descriptors inside, a global read in the
       first cycle after it, a ``TICK_PERIOD`` write, and a command issued
       during initialization, which must wait for it
   * - ``frer_unconfigured_random``
     - 1, 2, random-init
     - From random flops and RAM words, rows of both tables read unconfigured
       after reset (the first, the last and random ones), and 50 frames to
       random handles are all bypassed
   * - ``frer_line_rate``
     - 1
     - Every port at line rate with 64-byte frames, two copies of each (ports
       0 and 1 at 10 Gb/s, 2 to 7 at 1 Gb/s, in four pairs), with 256
       compound and 512 member functions
   * - ``frer_random``
     - 1, 2, 3, random-init
     - Sixteen random compound functions (vector or match, ``TakeNoSequence``,
       some with latent detection) with up to three members each, 6,000
       frames of one to three copies with losses, repeats, late numbers, jumps
       and tagless frames, time jumps, 60 commands at random moments, random
       back-pressure, relay idling and APB idle cycles

Recovery pipeline
-----------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Seeds
     - What it checks
   * - ``recover_distance``
     - 1, 2
     - Every ordered pair of 18 token kinds (frames that step, copy, come late,
       jump, are rogue, tagless, dropped upstream, time out or make a latent
       test due, sweeps plain, with a timeout and with latent work, config
       rewrites and toggles, reset, clear, read and initialization) on one
       function at 2, 4, 6 and 8 cycles (two commands at 6 and 8 only), some
       with tokens of another function between them and a third token behind
   * - ``recover_random``
     - 1, 2, 3
     - Random streams on two to four functions, some of which alias in the
       small tables, with ticks starting just below the 2^22 wrap, distances of
       2 to 16 cycles, frames, sweeps, no-ops and every command
   * - ``recover_window``
     - 1, 2
     - History lengths 2, 3, 4, 8, 16, 30, 31 and 32 at ``delta`` of 0, 1, 2,
       the edges ``±(length - 1)``, ``±length`` and ``±(length + 1)``, and
       ``32767``, ``-32767`` and ``-32768``, near the sequence wrap, and a
       fresh history after a reset
   * - ``recover_history``
     - 1, 2
     - History lengths 2 and 32 under reordering, loss, copies and sweeps
   * - ``recover_match``
     - 1, 2
     - The match algorithm around ``RecovSeqNum`` with copies, and switches
       between the algorithms on a running function
   * - ``recover_tagless``
     - 1, 2
     - Tagless frames in ``TakeAny`` and among numbered frames, and the timer
       restarted by a tagless discard in a member function but not in a
       compound one
   * - ``recover_timeout``
     - 1, 2
     - Reset periods 1, 2, 7, 100, 4,095 and 2^20 - 1 across the tick wrap:
       nothing one tick short, the timeout at the tick by a frame or a sweep, a
       pass right ahead of the due tick, a timeout counted once, and stamp
       refresh one tick before and just past its age
   * - ``recover_latent``
     - 1, 2, 3
     - Latent tests with ``|diff|`` exactly at the limit or one above, left by
       the frame 2 or 4 cycles ahead of the due frame or sweep, paths 2 to 8,
       both deadlines due in one token with either one the earlier, clear and
       reset commands, the rebase right behind a frame, and latent detection
       turned off and on
   * - ``recover_config``
     - 1, 2
     - A rewrite right behind a frame keeps the state, a shorter window takes
       effect for the next frame, a disabled function lets frames through, an
       enable resets without counting, and latent detection turned on in a
       running function
   * - ``recover_commands``
     - 1, 2
     - Clear, reset and read at 2, 4, 6 and 8 cycles behind frames, frames
       behind them, and a read with two frames in flight
   * - ``recover_init``
     - 1, 2, random-init
     - Initialization over random RAM contents with every row read back,
       traffic, initialization right behind frames, and a second pass
   * - ``recover_large``
     - 1, 2
     - Twenty-eight functions across the release-size tables, the first and
       last indices included
   * - ``recover_reset``
     - 1, 2, random-init
     - Reset in mid-traffic with tokens in flight, and initialization from the
       first cycle after it
   * - ``recover_counterexamples``
     - 1, 2
     - The token streams on which the wrong copies of the pipeline model
       failed, replayed from reset with their cycle distances, the operations
       and indices of both tables, sequence numbers and ticks. Every prefix of
       each stream is replayed, and the rows of both tables are read right
       behind its last token and again once the pipelines are empty.
   * - ``recover_counter_wrap``
     - 1, 2
     - Rows written straight into the RAM arrays with counters at or just
       below 0xFFFF_FFFF, so that frames, sweeps and commands take all eight
       counters over the wrap, then latent tests with ``diff`` of -2^31 and
       within 3 of ±2^31, against limits one below, at and above ``|diff|``
       up to 0xFFFF_FFFF, each outcome also worked out by hand


Assertions
==========

The bound checkers are listed in ``rtl/nat_frer_checkers.f`` and run in every
test of both benches. Their assertions have no labels and are named here by
their messages.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Assertions
   * - ``nat_apb_checker``
     - APB4 sequencing of both blocks' register units: "penable without
       psel", "setup phase not followed by an access phase", "transfer changed
       during a wait state", "access phase not closed after pready", "pready
       outside an access phase", "pready held past its transfer", "pslverr
       without pready" and "pready or pslverr high in reset"
   * - ``nat_fifo_checker``
     - Every ``nat_fifo`` against a shadow FIFO: "push into a full FIFO", "pop
       of an empty FIFO", "FIFO level above its depth", "FIFO level differs
       from its pushes and pops", "FIFO not empty after reset", "FIFO out of
       order", "pushed entry not at the head the next cycle" and "head changed
       before its pop"
   * - ``nat_frer_regs_checker``
     - Slave answers: "prdata not zero outside the answer of an accepted read", "wait state on a global register", "refused access
       without an error code". Commands: "command during initialization",
       "command dropped or changed before acceptance", "second command while
       one is outstanding", done pulses of the right table, "staged settings
       changed under a command", "latent fields staged to the member table",
       and the transfer ending exactly in the cycle after its done pulse. Event
       FIFO count, pops, drops and the overflow flag, and "irq disagrees with
       IRQ_ENABLE and the event FIFO".
   * - ``nat_frer_ingress_checker``
     - "a port is not silent in reset", "in_ready during initialization",
       "in_ready does not follow room, credits and initialization", the
       relay's and the requests' handshakes, "two tokens in one slot", "token
       taken outside a slot", "tokens closer than two cycles", lost slots of
       initialization, frames and maintenance, "maintenance waited past its
       share of slots", "commands and sweeps do not alternate", "sweep request
       waited more than" its bound of ``4 x MAINTENANCE_SHARE`` cycles, frame, sweep
       and command token fields against shadow copies, "maintenance tick is
       neither the oldest waiting nor the current tick", "tick decreased in
       token order", "token tick ahead of the current tick", the payload FIFO
       pushed with each accepted descriptor, and credits against held
       reservations
   * - ``nat_frer_recover_checker``
     - "RAM read and write in one cycle", the read each token needs in its R
       cycle, every retired row written at its row in W or, behind a read, in
       the next cycle, and no other write, "tokens less than two cycles apart",
       "downstream token not five cycles after its upstream one", "token
       changed in the pipeline", results of tokens that are no frame, touched
       and discard, the discard reason of each table, done pulses, events only
       from frames and sweeps of the compound table with the right index and
       deadline, "row differs from the one the older token wrote", "configuration
       or state changed between C1 and C2", the row, verdict and event against
       the same token applied alone to the row its function last wrote, the rows
       written by initialization, read, config, reset and clear, a disabled
       function's frame, "frame not counted once, as passed or as discarded",
       the lost count, "member row holds latent fields", and no sequence number
       passed twice inside the checker's own window between resets
   * - ``nat_frer_sweep_checker``
     - Reset state, "tick differs from the reference timer" (a timer in plain
       48-bit arithmetic), tick steps of one, the order, range and stability of
       initialization and sweep requests, and "function waited past the visit
       bound" (``NUM_MEMBERS x 4 x MAINTENANCE_SHARE`` cycles)
   * - ``nat_frer_output_checker``
     - "an output is valid in reset", each verdict against its payload and
       steered into its own FIFO, FIFOs never full at a verdict, each offer
       equal to its FIFO's head, credit returns, stalled offers held, and
       counter pulses
   * - ``nat_frer_checker``
     - At the top, every frame token and verdict backed by an admitted
       descriptor, every pass and release transfer the oldest descriptor owed
       to its output, at most 16 owed to an output and 31 outstanding, and
       "descriptor not at its ready output 24 cycles after admission" for one
       that found the ingress FIFO and its output FIFO empty

``nat_frer_recover_checker`` also has cover properties for each forwarding
source (near, middle and far, alone and together), for a deferred write, and for
a deferred write followed by the far forwarding. The port checker of the
top-level bench asserts silence in reset, known control outputs, APB answers,
held offers on both outputs and a held relay descriptor.


Random initial state
====================

Runs marked random-init in the lists start every flop and RAM word of
``nat_frer``, or of each ``nat_frer_recover`` in the unit bench, from a random
two-state value drawn from the seed. The simulator's option is set in
``tools/tools.mk``. The runs marked so are ``frer_example``,
``frer_reset_traffic``, ``frer_reset_state``, ``frer_unconfigured_random``,
``frer_random``, ``recover_init`` and ``recover_reset``, and they show that reset
and initialization bring the engine to its defined state whatever it held.


Measured targets
================

Tests print measured figures as ``METRIC`` lines, and ``dv/run_tests.py``
collects them after the results.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Figure
     - Target
     - Measured by
   * - ``latency_max``
     - at most 24 cycles
     - Every top-level test that timed a descriptor which found the ingress
       FIFO empty (every earlier descriptor gone at one per slot, and
       ``in_ready`` high for 16 cycles) and its own output empty and ready.
       Such a descriptor over 24 cycles fails the test.
   * - ``in_ready_low_fraction``
     - under 1% of cycles
     - ``frer_line_rate``, over 80,000 cycles after 4,000 cycles of warm-up. The
       test also fails when fewer than 99.5% of the 38.7 million descriptors a
       second are accepted.

The top-level bench also fails a test on wait states that the specification
does not allow. An accepted command may take up to 300 and a config command at
least three, a refusal by the latent period check exactly three, and every other
access none. It also fails on initialization longer than 4,096 cycles and on
``irq`` high for three cycles with ``IRQ_ENABLE`` clear, and on a fast-forward to
a tick that ends more than one cycle later or two cycles earlier than the test
asked for. Exactness is judged by
the reference model on every run. The clock target is reported by
``make synth_frer`` at the slow corner.

The SymbiYosys proofs of the engine (``make formal``) prove the assertions of
the recovery, ingress, sweep and top checkers at 2 functions per table, history
length 4 and 4-bit sequence numbers. They are listed with their depths and
covers in ``dv/formal/README.rst``.


Coverage
========

``make coverage`` measures the engine together with the shaper. It builds both
FRER benches in Verilator, runs every test and seed of both FRER lists against
those builds, listed after the shaper's lists, and merges the FRER runs apart
from the shaper's. Each block is judged on its own runs, so the engine's figures
count the lines and branches of ``rtl/frer`` and of the library units it uses
(``nat_fifo`` and ``nat_ram_sp``) from the FRER runs alone. The target is 90% of
lines and of branches, and every cover point below must be hit. The measure is
the shaper's (see the shaper's test plan, section Coverage measure). The bound
checkers of the engine and of the library are left out, and every exclusion is
listed with its reason in ``dv/coverage/exclusions_frer.txt``. The merged data,
the report and the annotated sources are left in ``build/coverage`` as
``coverage_frer.dat``, ``coverage_frer_report.txt`` and
``annotated_coverage_frer``. A test that fails in Verilator alone is listed with
its reason in ``dv/coverage/known_issues.txt``.

The cover points are in the testbench module ``nat_frer_cover``, which is bound
into ``nat_frer_tb``. They watch the ports and the reference model, never the
design. A point on a decision of the recovery rules follows each frame through
the model and compares the rows of its functions just before and just after the
model evaluated it, so it shows what the model decided. A point on a register
access reads the model after the monitor has handed it the completed access.
The pipeline bench has no cover points, and its runs count toward the line and
branch figures.

Two constructs of the benches behave differently in Verilator. A variable that
a test has forced keeps the forced value after ``release`` until its next
assignment, so the relay drives ``in_valid`` through a continuous assignment,
which ``release`` restores at once. ``$assertoff`` and ``$asserton`` act on every
assertion whatever scope they name. In the pipeline bench the four recovery
checkers hold every assertion, so ``recover_counter_wrap`` turns off the same
assertions in both simulators.

Handshakes and reset
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - What it shows
     - Tests
   * - ``cover_ingress_stall``
     - Ingress back-pressure, ``in_valid`` high with ``in_ready`` low after
       initialization
     - ``frer_backpressure``, ``frer_release_hold``, ``frer_latent_saturated``
   * - ``cover_pass_stalled_release_flows``
     - A pass offer held by ``pass_ready`` low while a release transfers
     - ``frer_pass_hold``, ``frer_backpressure``
   * - ``cover_release_stalled_pass_flows``
     - A release offer held by ``release_ready`` low while a pass transfers
     - ``frer_release_hold``, ``frer_backpressure``
   * - ``cover_both_outputs``
     - Both outputs transfer in one cycle
     - ``frer_backpressure``, ``frer_random``
   * - ``cover_reset_with_ingress``
     - Reset asserted while the relay offers a descriptor
     - ``frer_reset_traffic``, ``frer_reset_state``
   * - ``cover_reset_with_output``
     - Reset asserted while an output is valid
     - ``frer_reset_traffic``, ``frer_reset_state``
   * - ``cover_apb_first_cycle``
     - An APB setup phase in the first cycle after reset
     - ``frer_register_rules``, ``frer_reset_state``, ``frer_tick_period``
   * - ``cover_command_in_init``
     - A command whose access phase began during initialization, completed
       after it
     - ``frer_reset_traffic``, ``frer_reset_state``

Verdicts and recovery rules
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - What it shows
     - Tests
   * - ``cover_pass``
     - A passed descriptor leaves on the pass output
     - every test with traffic
   * - ``cover_release_duplicate``, ``cover_release_rogue``,
       ``cover_release_tagless``, ``cover_release_member``
     - A discarded copy leaves on the release output with each reason
     - ``frer_copies``, ``frer_window``, ``frer_tagless``, ``frer_member``
   * - ``cover_bypass``
     - A frame that no enabled function touched, counted in ``COUNT_BYPASS``
       by the model
     - ``frer_member``, ``frer_sweep_saturated``, ``frer_random``
   * - ``cover_take_any_pass``
     - A compound function in ``TakeAny`` passes a frame
     - ``frer_copies``, ``frer_wrap``, ``frer_random``
   * - ``cover_tagless_pass``
     - A compound function with ``TakeNoSequence`` passes a frame without a
       sequence number
     - ``frer_tagless``, ``frer_tagless_timeout``
   * - ``cover_match_pass``, ``cover_match_duplicate``
     - The match algorithm passes a frame and discards a repeat
     - ``frer_match``, ``frer_config_rewrite``
   * - ``cover_window_upper_inside``, ``cover_window_upper_rogue``
     - A frame at ``delta = length - 1`` and at ``delta = length`` in the vector
       algorithm
     - ``frer_window``, ``frer_window_edges``
   * - ``cover_window_lower_inside``, ``cover_window_lower_rogue``
     - A frame at ``delta = 1 - length`` and at ``delta = -length``
     - ``frer_window``, ``frer_limits``
   * - ``cover_sequence_wrap``
     - A frame ahead of ``RecovSeqNum`` across the wrap of the sequence number
     - ``frer_wrap``, ``frer_window_edges``
   * - ``cover_out_of_order``
     - Out-of-order counted by a frame
     - ``frer_copies``, ``frer_example``, ``frer_random``
   * - ``cover_lost``
     - Lost counted by a frame
     - ``frer_wrap``, ``frer_example``, ``frer_random``

Time, timeouts and latent errors
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - What it shows
     - Tests
   * - ``cover_timeout_member_frame``, ``cover_timeout_compound_frame``
     - A frame applies the timeout of its member and of its compound function
     - ``frer_example``, ``frer_limits``, ``frer_tagless_timeout``
   * - ``cover_timeout_sweep``
     - A read command shows a timeout that only a sweep can have applied, its
       deadline a whole sweep interval past with no frame of the function
     - ``frer_timeout``, ``frer_sweep_saturated``, ``frer_tick_wrap``
   * - ``cover_latent_test_frame``
     - A frame runs a due latent test
     - ``frer_example``, ``frer_latent_behind``, ``frer_latent_order``
   * - ``cover_latent_test_sweep``
     - A read command shows a latent test that only a sweep can have run
     - ``frer_sweep_saturated``, ``frer_sweep_overflow``, ``frer_slots``
   * - ``cover_latent_rebase``
     - A frame rebases the latent test (latent reset)
     - ``frer_latent_order``, ``frer_latent_saturated``
   * - ``cover_latent_raised``
     - The model raises a latent-error event
     - ``frer_example``, ``frer_latent_overflow``, ``frer_latent_config``
   * - ``cover_event_popped``, ``cover_event_from_sweep``
     - An ``EVENT`` read pops an event, and one that no frame raised
     - ``frer_latent_overflow``, ``frer_sweep_overflow``, ``frer_slots``
   * - ``cover_event_overflow``
     - ``STATUS`` or ``COUNT_EVENT_OVERFLOW`` reads show a dropped event
     - ``frer_latent_overflow``, ``frer_sweep_overflow``,
       ``frer_event_clear_drop``
   * - ``cover_overflow_cleared``
     - ``EVENT_CLEAR`` written with bit 0 set
     - ``frer_latent_overflow``, ``frer_event_clear_drop``
   * - ``cover_irq``
     - ``irq`` high
     - ``frer_example``, ``frer_latent_overflow``, ``frer_reset_state``
   * - ``cover_tick_wrap``
     - ``TICK`` wraps from 2^22 - 1 to 0 in the model's timer
     - ``frer_tick_wrap``, ``frer_tick_wrap_traffic``
   * - ``cover_local_time_wrap``
     - ``local_time`` wraps
     - ``frer_tick_wrap``, ``frer_tick_wrap_traffic``
   * - ``cover_tick_period_write``
     - An accepted ``TICK_PERIOD`` write
     - ``frer_tick_period``, ``frer_example``

Registers and commands
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - What it shows
     - Tests
   * - ``commands.op_point``, ``table_point`` and ``op_table_cross``
     - Every accepted command (config, reset, clear and read) in both tables
     - ``frer_command_race``, ``frer_slots``
   * - ``refusals.code_point``, one bin per code
     - Every error code of a refused access, as the model gives it
     - ``frer_registers``, ``frer_register_rules``, ``frer_latent_refusals``
   * - ``cover_refused_read``
     - A refused read
     - ``frer_registers``, ``frer_register_rules``

Results
-------

A full ``make coverage`` run merged all 96 runs of the FRER lists (64
top-level and 32 pipeline runs), and every run passed in Verilator. It reached
99.7% of lines (320 of 321), 100% of branches (224 of 224) and all 64 cover
points. The line not reached is the default arm of the APB state machine in the
register unit, which only a state value outside the seven named states can
take. Together with the shaper's 113 runs the target took 15 min 52 s with
three jobs.
