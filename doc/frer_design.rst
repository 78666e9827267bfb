==================
FRER engine design
==================

The FRER engine runs IEEE 802.1CB sequence recovery at a merge point of the
switch. The relay hands us one descriptor per received frame copy, with the
sequence number already decoded and the handles of the frame's individual
recovery function (member) and sequence recovery function (compound). Each
descriptor becomes a token that reads, updates and writes back one row of the
member table and then one row of the compound table. The verdict sends the
descriptor to the pass output or its buffer to the release output. Frame data
never enters the block.

Everything runs on one 480 MHz clock with one synchronous reset. What is seen at
the ports and registers is defined in the FRER engine interface specification,
and this document explains how the RTL gets there.


Block diagram
=============

.. code-block:: text

                       +-------------------------------------------------+
    APB4 ------------->| nat_frer_regs: settings, staging, read-back,    |---> irq
                       | event FIFO, global counters                     |
                       +----+-------------------+------------------^-----+
                    commands|        settings   |    done, row, events
                            v                   v                  |
    relay --> nat_frer_ingress --token--> nat_frer_recover --token--> nat_frer_recover
              ingress FIFO (8)            member, 1,024 rows         compound, 512 rows
              payload FIFO (16)           function RAM               function RAM
              credits, slot arbiter                                        |
                 ^        |                                                | verdict
                 |        +---------- payload FIFO head, credits ----+     v
                 |                                                   nat_frer_output
                 | sweep and initialization requests, tick           pass FIFO (16)   --> pass
                 |                                                   release FIFO (16)--> release
    local_time --> nat_frer_sweep: tick timer, sweep cursor


Units
=====

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Unit
     - Module
     - Holds
   * - Registers
     - ``nat_frer_regs``
     - ``IRQ_ENABLE``, the error code, the tick period, the staged
       configuration (106 bits), the read-back row (510 bits), the five global
       counters, the 16-entry event FIFO with its overflow flag, and the APB
       transfer state
   * - Ingress and slot arbiter
     - ``nat_frer_ingress``
     - the 8-entry ingress FIFO of token fields and acceptance ticks, the
       16-entry payload FIFO, the pass and release credit counters, the slot
       phase, the count of frame slots in a row, and the token register
   * - Recovery pipeline
     - ``nat_frer_recover``, twice
     - the function RAM of one table and the stage registers C1 to W, with a
       row in each of C2 to W
   * - Timer and sweeper
     - ``nat_frer_sweep``
     - the registered local time, the next tick time, the compare stage, three
       delayed copies of the tick period, the 22-bit tick counter, the sweep
       cursor and the initialization flag
   * - Result output
     - ``nat_frer_output``
     - the pass FIFO (16 payloads) and the release FIFO (16 buffers with their
       reason), each with a head register

The member instance has ``INDIVIDUAL = 1`` and 1,024 functions, the compound
instance ``INDIVIDUAL = 0`` and 512 functions. Units talk through the
interfaces in ``rtl/frer/if`` with modports, and the top, ``nat_frer``, only
wires them to the flat ports. Widths, field types, the register map and the row
layout live in ``nat_frer_pkg``, and the types that pass between the stages of
the recovery pipeline in ``nat_frer_recover_pkg``. The C1 classification, the C2
update and history work, the C3 counter adds and the latent arithmetic sit in
sub-modules of ``nat_frer_recover`` of their own.


Slots and tokens
================

The function RAMs are single-ported, and each token reads its row and writes it
back later. The slot phase is a flop that toggles every cycle from reset, and
the token register loads only in cycles where it is set, so a token enters the
pipelines every second cycle. That is 240 million tokens a second against the
38.7 million descriptors a second of every port at line rate with 64-byte
frames, so about five slots in six are left for maintenance.

Each slot carries one token, which is a frame, a sweep, an initialization step
or a command. The arbiter decides in the slot cycle from these rules:

* A frame waiting in the ingress FIFO takes the slot.
* A sweep or command takes it when no frame waits, and also after 63 frame
  slots in a row, so that maintenance gets one slot in 64 under saturated
  ingress.
* Initialization takes every slot until it is done.
* A command and a sweep that both wait alternate, as recorded by the kind of the
  last maintenance token. Commands wait while initialization runs.

The share is the parameter ``MAINTENANCE_SHARE`` of ``nat_frer_ingress``, 64 at
the top. Only the proofs make it smaller, so that a sweep under saturated
ingress fits in their depth.

.. list-table:: Token (``token_t``, 65 bits)
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Content
   * - ``frame``
     - 1
     - set for a descriptor, clear for maintenance
   * - ``member_op``
     - 3
     - operation in the member table (``op_e``)
   * - ``member``
     - 10
     - member index
   * - ``compound_op``
     - 3
     - operation in the compound table
   * - ``compound``
     - 9
     - compound index
   * - ``tick``
     - 22
     - the token's tick
   * - ``sequence_number``, ``sequence_valid``
     - 16, 1
     - decoded sequence number of a frame

The operation is one of none, frame, sweep, init, config, reset, clear and
read. A frame token names the frame operation in each table whose handle it
has, and none in the other. A sweep or initialization token carries the sweep
index as member index and the same index modulo 512 as compound index, with the
same operation in both tables. A command token carries its operation in the
table it addresses and none in the other. Beside the token travels a 4-bit
result (``touched``, ``discard`` and the 2-bit reason), which the ingress sends
as zero and each table updates for frames.

A frame token carries the tick at which its descriptor was accepted, which the
ingress FIFO stores next to the token fields. A maintenance token takes the tick
of the oldest descriptor still in the ingress FIFO, or the current tick when
the FIFO is empty. Ticks therefore never decrease in token order, and a
decision never depends on FIFO depth, slot phase or the maintenance share.


Recovery pipeline
=================

Both tables use the same module. The member instance's output in its W cycle is
the compound instance's input, so the compound pipeline runs five cycles behind
the member pipeline and sees each frame with the member verdict. A frame that
its member function discarded becomes a no-op in the compound table, with no
read, no write and no due work.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - R
     - RAM read of the token's row, and compare of its index with the older
       tokens in C2, C3, C4 and W. An initialization token reads nothing.
   * - C1
     - The row as older tokens leave it (RAM data or forwarded). Sequence
       number against ``RecovSeqNum`` (equal, behind, one ahead, rogue, shift
       and bit index), tick age and timeout, stamp refresh of a sweep, and the
       two latent deadlines with their order.
   * - C2
     - Counters as they stand. Timeout applied, due deadlines moved on, the
       frame's own step of IEEE 802.1CB-2017, 7.4.3 (history bit test and set,
       or the shift with its count of zeros pushed out), the new
       ``RecovSeqNum``, ``TakeAny`` and restart tick, the verdict, a command's
       configuration or reset, and the latent balance ``v``.
   * - C3
     - Latent base and flag as they stand. Each counter adds its own increment
       (or a clear zeroes them), and ``diff = base - v``.
   * - C4
     - ``|diff|`` against the configured difference, the latent flag and the
       rebase. The row is complete.
   * - W
     - RAM write, the token and result to the next unit, the done pulse and row
       of a command, and a latent event.

Configuration and state are final at the end of C2, counters at the end of C3,
and the latent base and flag at the end of C4. A command's configuration is
taken in C2 straight from the staging registers, which hold still because the
APB transfer that issued the command waits until the command's W.

A frame of a disabled function, a read and a sweep with nothing to do write
their row back unchanged. Initialization writes the unconfigured row
(disabled, ``RecovSeqNum = 0xFFFF``, ``TakeAny`` set, everything else zero),
which C1 puts in place of the RAM data.

Forwarding
----------

A token can meet older tokens of the same function that have not written back
yet. Each field is forwarded into the stage that first uses it, from the stage
register of the older token that holds its final value. The hit is found at R,
registered into C1 and carried along, so forwarding adds a multiplexer in front
of each stage and never an add.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Older token, cycles ahead
     - Into C1
     - Into C2
     - Into C3
   * - near, 2
     - configuration and state, from its C3 register
     - counters, from its C4 register
     - latent base and flag, from its W register
   * - middle, 3
     - configuration, state and counters, from its C4 register
     - latent base and flag, from its W register
     -
   * - far, 4 or 5
     - the whole row, from its W register
     -
     -

A token six or more cycles behind reads the RAM after the older write. Only a
token that reads looks for older tokens, and only tokens that write are found,
so initialization steps are found and no-ops are not. When several older tokens
hit, the newest wins, because the multiplexers apply the far, middle and near
rows in that order. Commands and sweeps take the same path
as frames, so a configuration write, a reset or a timeout is ordered with the
frames around it.

Tokens in slots are always an even number of cycles apart, so at the top only
the near and far cases at 2 and 4 cycles occur. We also handle 3 and 5 cycles,
because the pipeline takes tokens at any distance of two or more, and its unit
testbench uses that.

Deferred write
--------------

A token reads in R and writes five cycles later in W. With tokens in slots, the
reads fall on every other cycle and the writes between them, so the port is
never asked for both. A token five cycles behind another, which only happens
off the slot phase, reads in the cycle in which the older token would write.
The read then takes the port and the write waits one cycle. The older row stays
in the W register, where the younger token finds it through the far
forwarding, and the next cycle is free, because tokens are at least two cycles
apart. The C4 register is empty in that cycle for the same reason. The token
and its result still leave W in their own cycle.

One carry chain per stage
-------------------------

Every stage holds at most one carry chain of 32 bits or less after its
forwarding multiplexer. Where a compare would follow a subtract, the two are
folded into one three-input carry-save row and one add, whose sign is the
result.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Arithmetic, all side by side
   * - R
     - index equality compares only
   * - C1
     - ``delta`` (16 bits). The rogue test ahead,
       ``seq - RecovSeqNum - length >= 0``, and behind,
       ``delta + length - 1 < 0``, each folded into one 16-bit add. The tick
       age (23 bits). The timeout, ``tick - restart - period``, folded into
       one 24-bit add and corrected by the age's wrap bit. Three 22-bit
       subtracts for the two deadline tests and the order of the deadlines.
   * - C2
     - The history shift and the population count of the zeros pushed out, a
       tree of short adds. The four 22-bit deadline sums (moved on by the
       period, or set up from the tick), of which the set-up decision only
       picks. The balance ``v`` as a carry-save tree and one 32-bit add.
   * - C3
     - Eight 32-bit counter adds, and ``base - v`` on a base picked at the end
       of C2
   * - C4
     - Two 32-bit compares of ``diff`` with the limit, selected by its sign
   * - W
     - none

Sequence numbers
----------------

The module takes the width of the sequence number as a parameter
(``SEQUENCE_W``, 2 to 16, 16 at the top), so that small models and proofs can
use a short sequence space. In a space narrower than 6 bits the history length
is cut to what ``delta`` can reach, which keeps the folded rogue tests from
overflowing. C1 hands C2 the low 5 bits of ``delta`` as the shift of a frame
ahead and of ``-delta`` as the history bit of a frame behind. Both are below the
history length whenever the frame is not rogue.

In C2 the history module tests and sets bit ``-delta`` for a frame behind. For
a frame ahead it shifts the history up by ``delta``, sets bit 0 and masks the
bits at the history length and above. The old bits from ``length - delta`` to
``length - 1`` leave the window, and the zeros among them are counted as lost.
A timeout found in C1 is applied first, and a numbered frame that found it is
then handled as in ``TakeAny``. Every pass restarts the timer, and in the member
table every discard does too. A member discard takes the reason member whatever
its cause.


Latent error detection
======================

Latent error detection lives in the compound table only. C1 finds a deadline
due when the token's tick is at or past it modulo 2^22, for a frame or sweep of
an enabled function with latent detection on. C2 then moves each due deadline
on by its period, counts a latent reset and notes the test deadline that an
event would name. Commands never do due work.

The balance is ``v = passed * (paths - 1) - discarded`` in 32-bit two's
complement, on the counters as they stand in C2. We form it as
``passed * paths + ~passed + ~discarded + 2``. The four partial products of
``passed`` (``paths`` has 4 bits) and the two inverted rows go through a tree of
four carry-save rows, and one add gives the sum. The two ones of the negations
sit in bit 0 of the two first carry rows, which is always free.

C3 forms ``diff = base - v`` from the base as it stands, and C4 tests
``|diff| > difference``. For a non-negative ``diff`` that is
``diff > difference``. For a negative one, ``-diff`` is ``~diff + 1``, so the
test is ``~diff >= difference``, which also gives ``|-2^31| = 2^31``. Both
compares run side by side and the sign picks one.

When the near token hits, its base only reaches the W register at the start of
C3. The base for the subtract is therefore picked at the end of C2, from the
row that the near token's C4 is about to hand to W, so the hit only selects a
register input and the subtract has C3 to itself.

When both deadlines are due in one token, the earlier one goes first, and the
test when they are equal. A test first uses the old base, and the rebase follows
it in C4. A rebase first would leave the test a zero difference, so C2 drops the
test and only moves its deadline on, which is what a sweep between the two
deadlines would have left. C1 finds the order from the sign of the difference of
the two deadlines.

A due test that finds the limit exceeded sets the latent flag and sends an event
(compound index and test deadline) to the event FIFO in W. A due reset sets the
base to ``v``. A config command that turns latent detection on, or enables a
function with it on, sets both deadlines from the token's tick, rebases and
clears the flag. A clear command zeroes the counters, the base and the flag.


Timer and sweeper
=================

``nat_frer_sweep`` registers ``local_time`` every cycle, in reset as well. In
the second cycle out of reset the next tick time is set to the sample of the
first cycle plus the reset tick period. A sample has reached the next tick time when
``(now - next) mod 2^48 < 2^47``, and we split that test over two stages. The
first registers the difference of the top bits, a 23-bit compare of bits 46 to
24 and a 24-bit compare of bits 23 to 0. The second combines them into the fire.
A fire adds one to the 22-bit tick counter and moves the next tick time on by
the tick period, a 32-bit add on the whole nanoseconds that keeps the 16
fractional bits. Until the first cycle out of reset has been sampled the next
tick time follows local time, so the start takes the same add as a fire. The
sample right behind a firing one was compared with the old next tick time, so it
never fires.

The sample of cycle ``c`` is compared in ``c + 1`` and fires in ``c + 2``, and
the new tick is seen from ``c + 3``, which is the rule of the interface
specification. The fire stage adds the tick period as the register held it
three cycles earlier, from three copies that reset to the register's reset
value. A write that completes in the cycle of a sample therefore counts from the
next sample on, and the start always adds 1,000 ns, which is what the
specification gives.

The sweeper walks a cursor over the member indices and raises a request in every
cycle from the second one out of reset. During its first lap the requests are
initialization steps, and after that sweeps, forever. Since a request is always
waiting, every slot that carries no frame or command is a sweep, and with an
idle relay both RAMs see a read and a write in every slot. A sweep of member
``i`` also sweeps compound ``i mod 512``, so a compound function is visited
twice per lap.

A sweep applies a due timeout and the due latent work, and pulls a restart tick
that is 2^20 ticks old or older forward to ``tick - 2^20``. That keeps every
stamp within the 2^21-tick window of the modular compare and changes no
decision, because every period is below 2^20. Under saturated ingress a
maintenance slot comes every 128 cycles and sweeps take at least every other
one, so a lap takes at most 1,024 x 256 cycles, 546,134 ns. The registers
refuse a latent period shorter than that.


Initialization
==============

After reset the sweeper's first lap is 1,024 initialization tokens, one per
slot from the second cycle out of reset. Each writes the unconfigured row into
member ``i`` and compound ``i mod 512`` without reading the RAM, so every
compound row is written twice. Sharing the member index keeps the sweeper to
one cursor, and both tables are written in about 2 x 1,024 cycles. ``in_ready``
is low and ``STATUS.INIT_BUSY`` is set until the last step has been taken.
Counting the first cycle out of reset as cycle 0, ``in_ready`` can rise in cycle
2,048. A token that reads a row right behind its initialization step gets the
unconfigured row by forwarding.


Admission and credits
=====================

``in_ready`` is high when the block is out of reset and initialization, the
ingress FIFO has fewer than 8 descriptors, and one pass and one release entry
can be reserved. It never looks at ``in_valid``. A transfer writes the token
fields and the acceptance tick into the ingress FIFO, writes the whole payload
(123 bits) into the payload FIFO, and takes one credit of each output.

The verdict is not known at admission, so each descriptor holds an entry in both
output FIFOs until it is. When the verdict arrives, the reservation it does not
use goes back at once and the other when its entry drains. Each credit counter
starts at 16 and takes one subtract and two returns per cycle. Once a token has
entered, nothing in its path can stall. The payload FIFO never holds more than
16 descriptors, because each of them holds a credit of each kind.


Output FIFOs
============

A verdict is the compound pipeline's W output for a frame token. It pops the
payload FIFO, whose head is that descriptor's payload because tokens keep
acceptance order. A passed descriptor's payload goes into the pass FIFO, and a
discarded one's buffer and reason into the release FIFO. A verdict that no
enabled function touched counts in ``COUNT_BYPASS``.

Each FIFO keeps 16 entries in flops and drives its output from a head register,
loaded on a drain or on a push into an empty FIFO, so ``pass_valid`` or
``release_valid`` rises in the cycle after the push. Each drains in arrival
order on its own handshake. A release output held low only fills its own FIFO,
and admission stops when its 16 credits are gone.


Latency
=======

A descriptor that finds the ingress FIFO empty and its output FIFO empty and
ready leaves 13 or 14 cycles after its transfer, depending on the slot phase.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Cycle
     - Event
   * - ``a``
     - transfer, written into the ingress and payload FIFOs
   * - ``a + 1`` or ``a + 2``
     - first slot, token register loaded
   * - ``a + 2`` or ``a + 3``
     - member R
   * - ``a + 7`` or ``a + 8``
     - member W and compound R
   * - ``a + 12`` or ``a + 13``
     - compound W, verdict pushed into its output FIFO
   * - ``a + 13`` or ``a + 14``
     - output valid, transfer with ready high

Each descriptor ahead in the ingress FIFO adds a slot of two cycles, and so does
a forced maintenance slot.


Registers and commands
======================

Every transfer is decoded and checked in its setup cycle. The same cycle takes
the read data and makes the write, and ``pready`` is a register set from that
decision, so a global register answers in the first cycle of its access phase.
Read data is zero outside the answer of an accepted read. An ``EVENT`` read pops
the FIFO in its setup cycle.

A write to ``FN_COMMAND`` that passes the setup checks (address, strobe, index,
operation, and for a config the history length, the reset period, the paths and
zero latent periods) runs through the states below, with ``pready`` low until
the last.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - State
     - Cycles
     - Work
   * - ``APB_PRODUCT``
     - 1
     - for a config, both latent periods times the tick period, in
       carry-save form
   * - ``APB_COMPARE``
     - 1
     - for a config, the margin of each product over the sweep interval
   * - ``APB_DECIDE``
     - 1
     - for a config, refused with latent period short, or on to issue
   * - ``APB_ISSUE``
     - until accepted
     - command offered to the slot arbiter, held back during initialization
   * - ``APB_WAIT_DONE``
     - until done
     - the table's done pulse in the token's W, which loads the read-back
       registers for a read
   * - ``APB_RESPOND``
     - 1
     - ``pready`` high, with ``pslverr`` after a refusal

A command to the member table is done in its W, five cycles after its member R,
and one to the compound table ten cycles after it. The latent period check
needs ``period * TICK_PERIOD >= 546,134 ns``. A period of 1,024 ticks or more,
or a tick period of 2^20 ns or more, always passes, so we multiply only the low
10 bits of the period by the low 20 bits of the tick period. In the product
cycle each 5-bit half of the period times the tick period is reduced to a sum
and a carry word, with no carry chain. The tick period comes from a copy
registered a cycle earlier, which keeps the products off the timer's add and
equals the register, because a write to it ends before any command can start.
In the compare cycle one add sums the four words less the sweep interval, and
its sign is the answer. A refused config therefore completes in the fourth cycle
of its access phase.

The staging registers feed both tables, with the latent fields forced to zero
toward the member table. The event FIFO takes the compound pipeline's events in
W. An event that finds 16 entries is dropped, even when a pop frees one in the
same cycle, and it sets the sticky overflow flag and counts in
``COUNT_EVENT_OVERFLOW``. ``irq`` is ``IRQ_ENABLE`` and an event or the overflow
flag, held low in reset and during initialization.


Reset
=====

``rst_n`` resets every valid bit, pointer, count and state of control:
the FIFO levels, the credits (to 16), the slot phase, the pipeline valids, the
tick counter, the sweep cursor and initialization flag, the APB state, the
settings, staging and read-back registers, the global counters and the event
FIFO. Data registers (FIFO entries, stage rows, the token register and the next
tick time) are not reset and are read only under a valid. A synchronous reset
clears the flops only at its first edge, so ``in_ready``, ``pass_valid``,
``release_valid``, ``pready``, ``pslverr`` and ``irq`` are also masked with
``rst_n`` directly.

A reset in mid-traffic drops every descriptor, token and event inside. Only the
write pending in W can still reach its RAM, in the first cycle of reset, before
that edge clears it. Initialization rewrites every row before any token reads
one. Global registers answer from the first cycle after reset, and a command
waits for initialization.


Memories
========

.. list-table::
   :header-rows: 1
   :widths: 16 14 16 54

   * - Memory
     - Depth
     - Word
     - Release macros
   * - member RAM
     - 1,024
     - 324 bits
     - 8 x fakeram7_256x256, four deep and two wide
   * - compound RAM
     - 512
     - 510 bits
     - 4 x fakeram7_256x256, two deep and two wide

A compound row holds the configuration (106 bits), the recovery and latent
state (148 bits) and the eight counters (256 bits). The member row
(``member_row_t``) leaves out every latent field: latent enable, paths,
difference and periods, the latent flag, base and deadlines, and the latent
reset counter. The pipeline unpacks it into the full row with those fields at
zero and packs it again at W, and its stage registers keep only the member
fields. A config command to the member table ignores the latent fields, and a
read of a member function shows them as zero.

Both RAMs sit behind ``nat_ram_sp``. With ``NAT_ASAP7_MACROS`` defined, the
wrapper maps an array over 4,096 bits to macros by its depth and width, and
tiles it in rows and columns. Both tables get fakeram7_256x256, so the member
word uses 68 bits of its second column. The macro inputs are held at zero while
not selected. Without the define, as in simulation, the wrapper is a
behavioural array. The FIFOs, the event FIFO and every other table are flops.
Every FIFO of the block is an instance of ``nat_fifo`` in ``rtl/lib``, which
shows a pushed entry at its head in the next cycle. The output FIFOs drive their
head from a register, and the others read it from the array.


Bound checkers
==============

Each unit has a checker module in ``rtl/frer/checkers``, bound to it by a
``bind`` statement and listed in ``rtl/nat_frer_checkers.f``, and
``nat_frer_checker`` is bound to the top. Two checkers in
``rtl/lib/checkers`` serve both blocks. ``nat_fifo_checker`` is bound to every
``nat_fifo`` and checks overflow, underflow, the level and the order against a
shadow FIFO, and ``nat_apb_checker`` checks the APB4 protocol for both register
units. Synthesis reads the design without assertions. The formal proofs read
these checkers and prove their own assertions, as ``dv/formal/README.rst``
describes, so each property proved also runs in every simulation. The test plan
lists the assertions.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Checker
     - Watches
   * - ``nat_frer_regs_checker``
     - APB sequencing and answers, no wait state outside a command, one command
       outstanding and its done pulse, staged settings held under a command,
       the event FIFO and its overflow, and ``irq``
   * - ``nat_frer_ingress_checker``
     - silence in reset, the ``in_ready`` rule, one token per slot and only in
       slots, the maintenance share and alternation, the longest wait of a
       sweep request, token fields and ticks
       against shadow copies of the accepted descriptors, the payload FIFO's
       hookup to the relay transfer and credits
   * - ``nat_frer_recover_checker``
     - the RAM port, token spacing and the five-cycle latency, results, done
       pulses and events, the row each token starts from against the row the
       last token of its function wrote, the row, verdict and event against the
       same token applied alone to that row, and the checker's own window of
       passed sequence numbers
   * - ``nat_frer_sweep_checker``
     - reset state, the tick against a reference timer in plain 48-bit
       arithmetic, the order of initialization and sweep requests, and the
       bound on the time between two visits of a function
   * - ``nat_frer_output_checker``
     - each verdict against its own payload, steering into and offers from the
       output FIFOs, offers held until taken, credit returns and counter pulses
   * - ``nat_frer_checker``
     - at the top, every admitted descriptor leaving exactly once and in arrival
       order within its output, the reservations of both outputs, and the
       latency bound while an output is ready
