=======================================
FRER engine interface specification
=======================================

The FRER engine runs the sequence recovery function of IEEE 802.1CB-2017 at a
merge point of the eight-port switch. The relay hands it one descriptor per
received frame copy, with the sequence number already decoded from the
redundancy tag and the handles of the frame's individual recovery function
(member) and sequence recovery function (compound). The engine passes the first
copy of each frame unchanged on the pass output and hands the buffer of every
discarded copy back on the release output. The frame data never enters the
block. Everything runs on one clock with one synchronous reset, and an APB4 slave
configures the functions and reads their counters.

This document specifies what is seen at the ports and registers. A reference
model and tests can be written from it alone.


Sizes
=====

The top module ``nat_frer`` has two parameters. The release size is the default.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Parameter
     - Release
     - Meaning
   * - ``NUM_MEMBERS``
     - 1,024
     - individual recovery functions (member table)
   * - ``NUM_COMPOUNDS``
     - 512
     - sequence recovery functions (compound table)

Both are powers of two, neither is above its release size, and
``NUM_COMPOUNDS`` is at most ``NUM_MEMBERS``. The handle ports keep their
release widths at every size. A handle at or beyond its table size is used
modulo the table size.


Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``local_time``
     - in
     - 48
     - local time, ns with 16 fractional bits
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``in_valid`` / ``in_ready``
     - in / out
     - 1
     - ingress handshake
   * - ``in_buffer``
     - in
     - 16
     - buffer pointer
   * - ``in_length``
     - in
     - 14
     - frame length in bytes
   * - ``in_ingress_port``, ``in_egress_port``
     - in
     - 3
     - ports
   * - ``in_class``
     - in
     - 1
     - traffic class
   * - ``in_arrival_time``
     - in
     - 48
     - arrival time
   * - ``in_sequence``, ``in_sequence_valid``
     - in
     - 16, 1
     - decoded sequence number, and whether the frame had one
   * - ``in_member``, ``in_member_valid``
     - in
     - 10, 1
     - individual recovery function, and whether the frame has one
   * - ``in_compound``, ``in_compound_valid``
     - in
     - 9, 1
     - sequence recovery function, and whether the frame has one
   * - ``pass_valid`` / ``pass_ready``
     - out / in
     - 1
     - pass handshake
   * - ``pass_buffer`` .. ``pass_compound_valid``
     - out
     - as ``in_*``
     - every ingress field of the passed descriptor, unchanged
   * - ``release_valid`` / ``release_ready``
     - out / in
     - 1
     - release handshake
   * - ``release_buffer``
     - out
     - 16
     - buffer pointer of the discarded copy
   * - ``release_reason``
     - out
     - 2
     - why the copy was discarded
   * - ``irq``
     - out
     - 1
     - latent-error event pending

The release reasons are:

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Code
     - Name
     - Meaning
   * - 0
     - duplicate
     - the compound function had already passed this sequence number
   * - 1
     - rogue
     - the compound function (vector algorithm) found the sequence number
       outside its history window
   * - 2
     - tagless
     - the frame had no sequence number and the compound function does not take
       frames without one
   * - 3
     - member
     - the member function discarded the copy, whatever its cause

Payload outputs carry meaning only in a cycle where their valid (``pready`` for
``prdata``) is high.


Handshakes
==========

Ingress
-------

A descriptor is transferred in a cycle where ``in_valid`` and ``in_ready`` are
both high. Once the relay raises ``in_valid`` it must hold it and the payload
stable until the transfer. ``in_ready`` never depends on ``in_valid`` in the same
cycle. It is low while the ingress FIFO (8 descriptors) is full, while either
output cannot reserve an entry for another descriptor, during reset and during
initialization. The order of transfers is the ingress order used throughout
this document.

Outputs
-------

``pass_valid`` and ``release_valid`` follow the usual stream rule. Once a valid
is high it stays high, with its payload stable, until the cycle where its ready
is also high. Each accepted descriptor leaves exactly once, on the pass output if
it was passed and on the release output if it was discarded. Each output keeps
ingress order among its own descriptors. The two outputs are independent: a
release output held low delays no passed descriptor until admission stops.

Every accepted descriptor reserves one pass entry and one release entry (16 of
each). The reservation it does not use returns when its verdict is known, and the
one it uses returns when it leaves. So with ``release_ready`` held low, about 16
discarded copies can wait before ``in_ready`` falls.

Latency
-------

A descriptor that finds the ingress FIFO empty and its own output FIFO empty and
ready leaves within 24 cycles of its transfer (about 14 in practice). With every
port at line rate with 64-byte frames, two copies of each (38.7 million
descriptors a second at 480 MHz), ``in_ready`` is low on under 1% of cycles.

APB4
----

The slave follows AMBA APB4 with a 12-bit byte address and 32-bit data. Every
access completes in the first cycle of its access phase, except a write to
``FN_COMMAND`` that passes its checks. A command refused by any check but the
latent period check completes in the first cycle too. An accepted command holds
``pready`` low until it has been carried out. A config command that passes the
other checks first takes three wait states for the latent period check, so when
that check refuses it, it completes with ``pslverr`` in the fourth cycle of its
access phase. ``pslverr`` is high only together with ``pready`` at the end of
a refused access. ``pprot`` is ignored, and so is ``pstrb`` on reads. A command
waits while initialization runs, and after that completes within about 300
cycles, even under saturated ingress.


Time and ticks
==============

``local_time`` is a 48-bit count of nanoseconds with 16 fractional bits from the
bridge's free-running counter. It wraps every 2^32 ns (4.295 s), and every
comparison with it is modular. It never moves backwards and must advance by less
than one tick period per three cycles.

Timeouts and latent-error periods count ticks. The tick counter ``TICK`` is 22
bits wide and wraps. It is 0 after reset and increments by one every tick
period (``TICK_PERIOD``, 1 µs to 10 ms in whole ns).

The exact rule uses ``S(c)``, the value of ``local_time`` in cycle ``c``, and the
next tick time ``N``:

* Let ``r0`` be the first cycle with ``rst_n`` high. Then ``N = S(r0) + 1,000 *
  2^16``, with the reset value of ``TICK_PERIOD``.
* The sample of cycle ``c > r0`` fires when ``(S(c) - N) mod 2^48 < 2^47`` and the
  sample of cycle ``c - 1`` did not fire.
* A sample that fires in cycle ``c`` makes ``TICK`` one higher from cycle ``c + 3``
  on, and moves ``N`` on by ``P * 2^16``. ``P`` is the tick period written by the
  last write to ``TICK_PERIOD`` that completed before cycle ``c``, or 1,000 when
  there was none since reset. A write that completes in cycle ``w`` therefore
  counts for the samples of cycle ``w + 1`` on.

A descriptor transferred in cycle ``c`` carries ``TICK`` as it is in cycle ``c``.
This acceptance tick, and nothing else, decides its timeouts, so verdicts and
counters do not depend on FIFO depth, slot phase or maintenance.

Tick stamps and deadlines are compared modulo 2^22. A tick ``t`` is at or past a
deadline ``d`` when ``(t - d) mod 2^22 < 2^21``.


Recovery functions
==================

Each table entry holds one function. Its configuration, state and counters are
listed below. The member table holds no latent-error fields, and they read as 0
there.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Field
     - Bits
     - Meaning
   * - ``enable``
     - 1
     - the function processes frames
   * - ``algorithm``
     - 1
     - 0 vector, 1 match
   * - ``take_no_sequence``
     - 1
     - pass frames without a sequence number
   * - ``latent_enable``
     - 1
     - latent error detection (compound only)
   * - ``history_length``
     - 6
     - 2 to 32
   * - ``paths``
     - 4
     - 2 to 8, latent error detection
   * - ``reset_period``
     - 20
     - ticks without a passed frame before the function resets
   * - ``latent_difference``
     - 32
     - largest tolerated ``|diff|``
   * - ``latent_test_period``, ``latent_reset_period``
     - 20
     - ticks between latent-error tests, and between resets of the base
   * - ``RecovSeqNum``
     - 16
     - highest sequence number passed
   * - ``history``
     - 32
     - bit ``k`` set when ``RecovSeqNum - k`` has been passed (vector)
   * - ``TakeAny``
     - 1
     - the next frame is passed whatever its number
   * - ``restart_tick``
     - 22
     - tick of the last timer restart
   * - ``latent_error``
     - 1
     - a latent error was found since the last clear
   * - ``latent_base``
     - 32
     - base difference of the latent-error test
   * - ``test_deadline``, ``reset_deadline``
     - 22
     - next latent test and next latent reset, in ticks
   * - counters
     - 32 each
     - passed, discarded, out-of-order, rogue, lost, tagless, resets, and
       latent-error resets (compound only)

Counters wrap. Software never clears them except by the clear command.

A function that was never configured is disabled, in the reset state
(``RecovSeqNum = 0xFFFF``, ``history = 0``, ``TakeAny = 1``), with every other field
0. Initialization after reset writes every row this way.

Frame path
----------

A frame visits its member function, if ``in_member_valid`` is set, and then its
compound function, if ``in_compound_valid`` is set. A disabled function lets the
frame through untouched. A frame that the member function discards is released
with reason member, and its compound function sees nothing of it: no counter,
no state and no due work. A frame that no enabled function touched, because it
had no handle or every named function is disabled, is passed unchanged and counts
in ``COUNT_BYPASS``.

Each function a frame reaches works in three steps, all at the frame's
acceptance tick ``t``:

1. Timeout. If ``TakeAny`` is clear and ``(t - restart_tick) mod 2^22 >=
   reset_period``, the function is reset: ``RecovSeqNum = 0xFFFF``, ``history =
   0``, ``TakeAny = 1``, and resets is counted. A function in ``TakeAny`` is not
   reset again until a frame with a sequence number has passed and cleared
   ``TakeAny``, so a timeout counts once. A frame without one that passes
   leaves ``TakeAny`` set.
2. Latent-error work that has fallen due (compound only, see below).
3. The frame's own update, below.

With ``delta = (seq - RecovSeqNum) mod 2^16`` read as a signed number in
[-32768, 32767] and ``length`` the history length, the update is the one of IEEE
802.1CB-2017, 7.4.3:

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Case
     - Vector algorithm
     - Match algorithm
   * - no sequence number
     - tagless counted, passed if ``take_no_sequence``, else discarded (tagless)
     - same
   * - ``TakeAny``
     - passed, ``RecovSeqNum = seq``, ``history = 1``, ``TakeAny`` cleared
     - passed, ``RecovSeqNum = seq``, ``TakeAny`` cleared
   * - ``delta >= length`` or ``delta <= -length``
     - rogue counted, discarded (rogue)
     - not a case of its own
   * - ``delta <= 0``, history bit ``-delta`` set
     - discarded (duplicate)
     - ``delta == 0``: discarded (duplicate)
   * - ``delta <= 0``, history bit ``-delta`` clear
     - bit set, out-of-order counted, passed
     - (``delta < 0``) as below
   * - ``delta > 0``
     - history shifted up ``delta`` places, bit 0 set, bits at ``length`` and
       above cleared, lost counted once for every 0 among the old bits
       ``length - delta`` to ``length - 1``, out-of-order counted if ``delta !=
       1``, ``RecovSeqNum = seq``, passed
     - (``delta != 0``) out-of-order counted if ``delta != 1``, ``RecovSeqNum =
       seq``, passed

Every discard counts in discarded and every pass in passed. Every pass restarts
the timer (``restart_tick = t``). In a member function every discard restarts it
too, because an individual recovery function only watches that its path is alive.

The shift rule counts the zeros of a cleared history as lost. After a reset,
frame 100 passes through ``TakeAny`` and leaves ``history = 1``. With a history
length of 4, frame 103 then shifts bits 1 to 3 out of the window and counts 3
lost (for 97 to 99), although nothing before frame 100 was ever seen. Frame 104
in its place would be discarded as rogue, because its ``delta`` equals the
history length. Up to ``length - 1`` frames can count as lost this way after each
reset, and a frame passed just before a reset can count as lost after it.

Limits of the recovery rules
----------------------------

The rules are the standard's, and so are their limits. The protocol model
(``make model``) shows each of these with a concrete trace, and the tests named
in the test plan replay them.

* A copy that arrives after the function has timed out passes again through
  ``TakeAny``. No duplicate passes only while the reset period, in ticks, is
  longer than the largest delay between the copies of one frame.
* At most ``2^16 - length`` frames may follow the newest passed frame before the
  timeout. Past that, an old history bit can make a new frame look like a
  duplicate.
* Once ``length`` frames in a row are lost on every path, every later frame is
  rogue and is discarded until the timer runs out.
* The match algorithm removes duplicates only from an intermittent stream, where
  no copy of an earlier frame is still on its way when the next frame is sent.
* An individual recovery function restarts its timer on every discard as well,
  so under steady traffic on a path it never times out, and after a gap of
  ``length`` frames it discards frames until the stream pauses for a reset
  period.
* A reset command lets a copy that is still on its way pass again.

Latent error detection
----------------------

A compound function with ``enable`` and ``latent_enable`` set tests its paths at
``test_deadline`` and rebases at ``reset_deadline``. The due work is done by the
first frame or sweep of the function whose tick is at or past the deadline, before
the token's own update and on the counters as they stand. Only the function's own
frames change its counters, so these are the counters at the deadline tick, and
the outcome does not depend on whether a frame or the sweeper gets there first.
Commands never do due work.

With ``v = passed * (paths - 1) - discarded`` in 32-bit two's complement:

* Test: ``diff = latent_base - v``. If ``|diff| > latent_difference`` (unsigned,
  with ``|-2^31| = 2^31``), ``latent_error`` is set and an event with the compound
  index and the value of ``test_deadline`` goes into the event FIFO. Then
  ``test_deadline`` moves on by ``latent_test_period``.
* Reset: ``latent_base = v``, latent-error resets is counted, and
  ``reset_deadline`` moves on by ``latent_reset_period``.

When both are due, the earlier deadline goes first, and the test goes first when
the two are equal. A rebase due before a test therefore leaves that test a zero
difference, exactly as a sweep between the two deadlines would. A period shorter
than the worst-case sweep interval (546,134 ns, see Sweeps) is refused, so at
most one deadline of each kind passes between two tokens of a function. The
period check assumes local time at real speed. Where local time runs faster (see
Time and ticks), more than one deadline can pass between two tokens of a
function, and the latent outcome is free. The event FIFO holds 16 events. An
event that finds it full is dropped, and the overflow flag and
``COUNT_EVENT_OVERFLOW`` record the loss. Events of one function come in deadline
order. The order of events of different functions is free.

Sweeps
------

The sweeper visits member function ``i`` and compound function ``i mod
NUM_COMPOUNDS`` together, for ``i = 0, 1, .., NUM_MEMBERS - 1`` and around again.
A sweep applies a due timeout, runs due latent-error work, and pulls a
``restart_tick`` older than 2^20 ticks forward to ``t - 2^20``, which changes no
decision because every period is below 2^20. It does nothing else. A sweep
applies no timeout to a disabled function. Sweeps take slots that no frame uses.
Under saturated ingress one slot in 64 still goes to maintenance, and sweeps and
commands alternate when both wait, so every function is visited within 1,024 x
256 cycles (546,134 ns). A counter read shows a timeout or latent deadline that
has fallen due only once a frame or sweep of the function has processed it, so
such a read can show the count before or after it, but no later than one sweep
interval after the deadline.


Commands
========

Functions are configured and read through staging registers and
``FN_COMMAND``. A command applies to one function of one table and is ordered
with the frames around it. Every frame transferred after the command completes
is processed after it. A frame transferred before the command's access phase is
processed before it, unless it is still waiting in the ingress FIFO when the
command's token is issued. The order of the command and such waiting frames, at
most 8, is free. With the relay idle the order is exact.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Effect
   * - config
     - Writes the staged configuration. A disabled function that becomes enabled
       is reset without counting (``RecovSeqNum = 0xFFFF``, ``history = 0``,
       ``TakeAny = 1``, ``restart_tick = t``), and if ``latent_enable`` is set its
       latent state is set up. An enabled function keeps its state and counters.
       A rewrite that keeps the algorithm and does not lengthen the history
       therefore passes no copy that the old setting would have discarded. A
       rewrite that lengthens the history, or switches from match to vector,
       can pass one more copy of a frame passed before it, because the new
       window positions hold no history (the match algorithm keeps none).
       Software that must avoid this makes such a rewrite while the stream is
       quiet for longer than the delay skew between its paths. A reset does not
       help, because it sets ``TakeAny``. Turning ``latent_enable`` on in an
       enabled function sets up its latent state, while a function whose
       latent detection stays on keeps its deadlines. Latent set-up is
       ``latent_base = v``, ``test_deadline = t + latent_test_period``,
       ``reset_deadline = t + latent_reset_period`` and ``latent_error = 0``.
       Disabling changes the configuration only.
   * - reset
     - ``RecovSeqNum = 0xFFFF``, ``history = 0``, ``TakeAny = 1``, ``restart_tick =
       t``, and resets is counted, enabled or not.
   * - clear
     - Every counter, ``latent_base`` and ``latent_error`` become 0.
   * - read
     - Copies the function's row, as left by every older frame and command, into
       the read-back registers. The row is not changed.

A command never applies a due timeout or due latent work itself. When it meets a
function whose timeout or latent deadline has fallen due but that no frame or
sweep has processed yet, it may find the work done or not, and both outcomes are
correct. A reset command on a function that has timed out, for example, counts
one or two resets.

Here ``t`` is the tick of the command's token, which is the acceptance tick of
the oldest descriptor still waiting, or the current ``TICK`` when none waits. The
member table ignores the latent fields of a config command.

A command is refused, with ``pslverr`` and an error code, and has no effect when:

* the index is at or beyond the table size (index range);
* the operation is none of the four (opcode);
* for config with ``enable`` set, ``history_length`` is outside 2 to 32 (history
  range) or ``reset_period`` is 0 (period zero);
* for config of a compound function with ``enable`` and ``latent_enable`` set,
  ``paths`` is outside 2 to 8 (paths range), a latent period is 0 (period zero),
  or ``period * TICK_PERIOD`` is below 546,134 ns for either latent period (latent
  period short).

The checks run in this order and the first that fails gives the code. Ahead of
them come the checks of every access: address, then strobe, then, for a
``TICK_PERIOD`` write, tick range. The latent
period check uses ``TICK_PERIOD`` as it is at the command. Lowering
``TICK_PERIOD`` later is not checked against configured functions, so firmware
sets the tick period before it configures latent error detection.


Registers
=========

Registers are 32 bits wide at 4-byte aligned addresses. Bits not listed read as
0 and ignore writes. Every register resets to 0 unless the table gives another
value, so the staging and read-back registers read 0 until they are written or a
read command loads them.

.. list-table::
   :header-rows: 1
   :widths: 10 26 8 56

   * - Address
     - Name
     - Access
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4E414652
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``CONTROL``
     - RW
     - bit 0 ``IRQ_ENABLE``, reset 0
   * - 0x00C
     - ``STATUS``
     - RO
     - bit 0 ``INIT_BUSY``, bit 1 ``EVENT_PENDING``, bit 2 ``EVENT_OVERFLOW``,
       bits 12:8 ``EVENT_COUNT`` (0 to 16)
   * - 0x010
     - ``ERROR``
     - RW
     - bits 7:0 code of the last refused access; any write clears it and is
       never refused
   * - 0x014
     - ``TICK_PERIOD``
     - RW
     - bits 23:0 tick period in ns, 1,000 to 10,000,000, reset 1,000
   * - 0x018
     - ``TICK``
     - RO
     - bits 21:0 tick counter
   * - 0x020
     - ``COUNT_IN``
     - RO
     - descriptors accepted
   * - 0x024
     - ``COUNT_PASS``
     - RO
     - pass transfers
   * - 0x028
     - ``COUNT_RELEASE``
     - RO
     - release transfers
   * - 0x02C
     - ``COUNT_BYPASS``
     - RO
     - frames that no enabled function touched, counted at their verdict
   * - 0x030
     - ``COUNT_EVENT_OVERFLOW``
     - RO
     - latent-error events dropped at a full FIFO
   * - 0x034
     - ``EVENT``
     - RO
     - oldest event, popped by the read: bit 31 ``VALID``, bits 30:22 compound
       index, bits 21:0 test deadline tick; 0 when empty
   * - 0x038
     - ``EVENT_CLEAR``
     - WO
     - writing 1 to bit 0 clears the overflow flag, unless an event is dropped
       in the cycle of the write, which leaves the flag set
   * - 0x100
     - ``FN_CONFIG``
     - RW
     - bit 0 ``ENABLE``, bit 1 ``ALGORITHM``, bit 2 ``TAKE_NO_SEQUENCE``, bit 3
       ``LATENT_ENABLE``, bits 13:8 ``HISTORY_LENGTH``, bits 19:16 ``PATHS``
   * - 0x104
     - ``FN_RESET_PERIOD``
     - RW
     - bits 19:0 ticks
   * - 0x108
     - ``FN_LATENT_DIFFERENCE``
     - RW
     - bits 31:0
   * - 0x10C
     - ``FN_LATENT_TEST_PERIOD``
     - RW
     - bits 19:0 ticks
   * - 0x110
     - ``FN_LATENT_RESET_PERIOD``
     - RW
     - bits 19:0 ticks
   * - 0x120
     - ``FN_COMMAND``
     - WO
     - bits 2:0 operation (1 config, 2 reset, 3 clear, 4 read), bit 8 table (0
       member, 1 compound), bits 25:16 index
   * - 0x140
     - ``RB_CONFIG``
     - RO
     - configuration of the last read, laid out as ``FN_CONFIG``
   * - 0x144 to 0x150
     - ``RB_RESET_PERIOD``, ``RB_LATENT_DIFFERENCE``, ``RB_LATENT_TEST_PERIOD``,
       ``RB_LATENT_RESET_PERIOD``
     - RO
     - as the staging registers
   * - 0x154
     - ``RB_STATE``
     - RO
     - bits 15:0 ``RecovSeqNum``, bit 16 ``TakeAny``, bit 17 ``latent_error``
   * - 0x158
     - ``RB_HISTORY``
     - RO
     - history
   * - 0x15C
     - ``RB_RESTART_TICK``
     - RO
     - bits 21:0
   * - 0x160
     - ``RB_LATENT_BASE``
     - RO
     - bits 31:0
   * - 0x164, 0x168
     - ``RB_TEST_DEADLINE``, ``RB_RESET_DEADLINE``
     - RO
     - bits 21:0
   * - 0x180 to 0x19C
     - ``RB_PASSED``, ``RB_DISCARDED``, ``RB_OUT_OF_ORDER``, ``RB_ROGUE``,
       ``RB_LOST``, ``RB_TAGLESS``, ``RB_RESETS``, ``RB_LATENT_RESETS``
     - RO
     - counters of the last read

``irq`` is high while ``IRQ_ENABLE`` is set and the event FIFO holds an event or
the overflow flag is set. The global counters are 32 bits wide, wrap and are
cleared only by reset.

Refused accesses
----------------

A refused access completes with ``pslverr`` high and writes its code into
``ERROR``. A refused write changes nothing else, and a refused read returns 0.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Name
     - Cause
   * - 1
     - history range
     - config: ``history_length`` outside 2 to 32
   * - 2
     - paths range
     - config: ``paths`` outside 2 to 8 with latent detection on
   * - 3
     - period zero
     - config: a needed period is 0
   * - 4
     - latent period short
     - config: a latent period below the worst-case sweep interval
   * - 5
     - tick range
     - ``TICK_PERIOD`` write with bits 23:0 outside 1,000 to 10,000,000
   * - 6
     - index range
     - command index beyond the table
   * - 7
     - address
     - an address not in the map, a write to a read-only register or a read of
       ``FN_COMMAND`` or ``EVENT_CLEAR``
   * - 8
     - opcode
     - ``FN_COMMAND`` operation other than 1 to 4
   * - 9
     - strobe
     - a write with ``pstrb`` other than 0xF, except to ``ERROR``


Reset and initialization
========================

``rst_n`` resets the whole block, the APB slave included. While it is low,
``in_ready``, ``pass_valid``, ``release_valid``, ``irq``, ``pready`` and
``pslverr`` are low, every input is ignored, and every descriptor and event
inside is dropped. The APB master must share this reset. A transfer that is
open when ``rst_n`` falls is dropped and never completes, and no transfer may
start while ``rst_n`` is low. After ``rst_n`` rises, initialization writes every
row of both tables to the unconfigured value, which takes about 2 x
``NUM_MEMBERS`` cycles. During that
time ``in_ready`` is low, ``STATUS.INIT_BUSY`` is set, and a command waits with
``pready`` low. Accesses to global registers complete from the first cycle after
reset. RAM contents are not reset, and no token reads a row before
initialization has written it.


Ordering and meetings
=====================

Every frame, sweep and command on a function is applied one at a time, in token
order, whatever their distance in the pipeline. The cases below follow from that.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - two copies of a frame back to back, any distance
     - the first transferred is passed, the second released as duplicate
   * - a frame and a command on one function
     - frames that have left the ingress FIFO before the command's token go
       first, frames transferred after the command completes go after it, and
       the order with frames still waiting in the ingress FIFO is free
   * - a frame and a sweep on one function
     - free order, and the same outcome either way, because both use their own
       tick and a sweep changes only what a frame at that tick would change
   * - a counter read racing a frame
     - as for any command, and the read returns the row as the frames before it
       left it, never a partial update
   * - a timeout falling due while frames of the function are in flight
     - each frame uses its acceptance tick: frames accepted before the deadline
       tick see the old state, the first accepted at or after it resets the
       function
   * - a latent test due right behind a frame of the same function
     - the test sees the counters after that frame
   * - events of different functions
     - free order in the event FIFO
   * - a pass and a release output
     - independent order, each in ingress order
