# Nantahala-ATS

Release 1.0.

Nantahala-ATS is an IEEE 802.1Qcr asynchronous traffic shaper for an eight-port
automotive TSN switch. It runs a (b, r) token bucket for each of 1,024 streams,
assigns every frame copy its eligibility time or discards it, links its
descriptor into one of 128 shared queues drawn from a pool of 4,096 descriptors,
and offers each queue head to its egress port once local time has reached it.
The block is hand-written SystemVerilog for one 480 MHz clock on ASAP7.

The repository also holds the first companion block of the shaper, the IEEE
802.1CB FRER engine, which is usable alone and is described in its own section
below. It has a release 1.0 of its own.

```
                   APB4                                         local_time
                    │                                               │
             ┌──────▼──────┐                             ┌──────────▼────────┐
             │  registers  ├────── gating control ──────►│ sweeper and power │
             │  nat_regs   │                             │ nat_power         │
             └──────▲──────┘                             └───────────────────┘
                    │ stream commands, tables, counters
            ┌───────▼────────────────────┐   enqueue   ┌────────────────────┐
 relay ────►│ scheduler pipeline         ├────────────►│ descriptor manager │
            │ nat_sched (stream RAM)     │◄────────────┤ nat_desc           │
            └──┬──────────────┬──────────┘   credits   └──┬──────────────▲──┘
               │              │                  head installs            │ accepts
 release ◄─────┘ discards ┌───▼─────────┐       ┌─────────▼──────────────┴──┐
                          │ group state │       │ egress selection          ├───► 16 offers
                          │ nat_group   │       │ nat_egress                │◄─── 16 readies
                          └─────────────┘       └──────┬──────────────▲─────┘
                                        earliest heads │              │ marks
                                                ┌──────▼──────────────┴─────┐
                                                │ eligibility watch         │
                                                │ nat_watch                 │
                                                └───────────────────────────┘
```

The sweeper and power unit hands local time, sweep tokens and the gating policy
to every other unit.

## Features

- Exact 802.1Qcr bucket update in modular 48-bit time, rounding every time later,
  never earlier, with a two-stage 14 x 38 multiply and a staged three-way maximum.
- One frame every two cycles through a forwarding pipeline, with no stall between
  back-to-back frames of one stream or group.
- Group eligibility times, residence-time discard, multicast copies charged once.
- Shared queues in linked lists over a 4,096-descriptor pool with one enqueue and
  one dequeue per cycle.
- One comparator per port, strict priority of class 1, oldest eligible head per
  port and class, offers within 6 cycles of eligibility.
- A sweeper that keeps idle buckets and groups inside the modular window, and a
  wrap count that keeps heads of long-stalled ports due.
- APB4 registers with the 802.1Qcr queue allocation rules, per-stream and global
  counters, a C register header (`sw/nat_ats_regs.h`), clock-gated banks and idle
  SRAMs.

The design is described in `doc/design.rst`, the ports and registers in
`doc/interface.rst`, the plan review in `doc/design_review.rst` and the test plan
in `doc/test_plan.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | package, interfaces, units, wrappers, bound checkers, `nat_ats.f` and `nat_checkers.f`; the FRER engine in `rtl/frer/` with `nat_frer.f` and `nat_frer_checkers.f` |
| `dv/` | top-level testbench and reference model, unit testbenches, proofs, coverage, mutants, rate checker; the FRER engine's benches in `dv/frer/` and its Murphi models in `dv/model/` |
| `doc/` | specification, design, review and test plan (reStructuredText) |
| `syn/` | timing constraints and the layout configuration |
| `sw/` | register header |
| `tools/` | everything specific to the team's simulator, synthesis, router and equivalence tools |

## Build and test

The test command, which CI runs, is

```
make -j2 -O coverage lint elab test formal mutants
```

Make runs two targets at a time, so the Verilator coverage run of the whole
suite goes on beside the others, and `-O` keeps each target's output together.
`make test TEST=wrap SEED=3` runs one test with one seed and ends with its
measured figures and their targets. Six top-level tests run a second time on the
simulation models of the ASAP7 RAM macros, as synthesis builds the RAMs, under
names such as `random.asap7` (`dv/tests/test_list_asap7.txt`). `make coverage`
runs every test and seed of the lists again in Verilator and reports line,
branch and cover-point coverage. Other targets are `make formal`,
`make mutants`, `make synth` and `make pnr`. Inside each target the jobs follow the
machine's cores (`nproc`): the coverage build and runs use every core, and the
tests, mutants and proofs half of them. The tools and their versions are listed
in `tools/README.rst`.

`make lint`, `make elab`, `make test`, `make coverage`, `make formal`,
`make mutants` and `make pnr` check both blocks. The FRER engine also builds and
tests alone with `make lint_frer`, `make elab_frer`, `make test_frer`,
`make synth_frer` and `make pnr_frer`, and `make model` runs its Murphi models
(outside CI).

## Measured results

Every figure below names the make target that produced it. The simulation
figures were measured on the RTL of release 1.0 and are measured again by every
run of `make test`. Synthesis and layout were run again after the sweeper
change, with `rst_n` timed as a data input. The machine had 8 cores and was shared with other jobs during
most runs.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ingress ready low at line rate, 64-byte frames on all ports | under 1 % of cycles | 0.000 % | `make test TEST=line_rate` |
| Frame rate | 38.7 Mfps | all 38.69 Mfps offered at line rate accepted; 239.5 Mfps with the relay saturated | `make test TEST=line_rate` |
| Release precision, worst head over every test | within 6 cycles | 5 cycles (`watch_displace_cancel`, `priority_every_cycle`) | `make test` (`release_delay_max`) |
| Long-term rate at 0.1 ns per bit, 100,000 frames | never above, at most 1 ppm below | -0.498 ppm | `make test TEST=rate_accuracy_fast` |
| Long-term rate at 1.0, 8.0 and 500/3 ns per bit, 100,000 frames each | never above, at most 1 ppm below | 0.000, 0.000 and -0.0002 ppm | `make test TEST=rate_accuracy_slow` |
| Long-term rate, frames one burst long near 10 Gb/s | never above, at most 1 ppm below | -0.582 ppm (`rate_accuracy_fast`), -0.806 ppm (`burst_long_rate`) | `make test TEST=rate_accuracy_fast`, `make test TEST=burst_long_rate` |
| Frames' share of the pipeline slots with the relay saturated by one stream, at the lowest sweep interval | line rate (38.7 Mfps needs about one slot in six) | 87.15 % of one frame every two cycles at interval 16, 88.20 % at 17, 99.80 % at 1,024 | `make test TEST=sweep_short_interval` |
| Flop-cycles with the bank enable active, 10 % load on 200 streams | at most 12 % | 2.62 % | `make test TEST=power_10pct` |
| SRAM select, busiest RAM, same load | at most 5 % of cycles | 1.85 % (group RAM), 1.65 % (stream RAM) | `make test TEST=power_10pct` |
| Eligibility times bit-exact with the model, (b, r) curve of every stream | no mismatch, no excess | none in any test, 124 of 124 runs pass, 9 of them on the RAM macro models | `make test` |
| Worst setup slack, full size, slow corner, 480 MHz | 0 ps or more | +2.9 ps layout estimate, +94.5 ps plain timing | `make synth` |
| Area and size, full size | | 66,502 um2 (macros 35,878), 224,406 cells, 36,044 flops | `make synth` |
| Routed layout, 2 ports x 16 queues, 1,024 streams, 128 groups, 256 descriptors | no negative slack, no DRC, all nets routed | setup +211.7 / +500.7 ps, hold +28.0 / +16.3 ps (slow / fast corner), 0 DRC, 0 unrouted, 123,855 cells, 4,380 hold buffers | `make pnr` |
| Routed netlist equal to the RTL at that size | proved | equivalent | `make pnr` |
| Routed layout of the descriptor manager alone, 128 queues, 4,096 descriptors | no negative slack, no DRC, all nets routed | setup +189.1 / +453.4 ps, hold +55.3 / +14.8 ps (slow / fast corner), 0 DRC, 0 unrouted, 32,784 cells; routed netlist proved equal to its RTL | `make pnr` |
| Worked example of stream 17 on the synthesized and routed netlists | passes | passes on both, and on the RTL | `make pnr` |
| Reset of the netlists from X | every control output known | passes on both | `make pnr` |
| Proofs and covers at the formal sizes | all pass | 19 of 19: 11 bounded proofs at depths 7 to 32 and 8 covers | `make formal` |
| Line and branch coverage of the RTL, cover points of the test plan | 90 %, every point | 99.4 % of lines (487 of 490), 99.6 % of branches (488 of 490), 101 of 101 cover points, over 124 runs | `make coverage` |
| Mutants, 30 drawn one-line RTL faults and 2 in the RAM wrappers | every one killed, proved equivalent or waived (at most two) | 31 killed, 1 proved equivalent (m07), none waived | `make mutants` |
| CI, `.ci/run` on a clean clone with an empty `HOME`, both blocks | about half an hour | passed in 10 min 51 s on the 8-core machine, with 220 test runs, 39 proofs, 220 coverage runs and 62 mutants | `.ci/run` |

The two synthesis slacks bracket the result. The estimate places buffers on
high-fanout nets as the layout does, while the plain timing takes the netlist
as synthesis left it. The worst path of both is the scheduler's length-times-rate
multiply, from the S3 stage into its partial product. Every path from `rst_n`
is timed like those of the other inputs. Results of this synthesis move by up
to about 110 ps between runs of nearly equal logic.

## Known issues

| Issue | Reason |
|---|---|
| CI can take longer than the aim of half an hour | The clean-clone `.ci/run` took 10 min 51 s with this suite, but 44 min 35 s with the nearly equal suite of the previous commits. The longest proof, `sched_forwarding`, took 150 s in the later run against 365 s alone before, so the speed of the shared machine moved more than the suite did. Coverage and then the mutants run on the critical path. |
| Full-size block layout not run | The full design is about 223,000 cells, so `make pnr` lays out the block at 2 ports x 16 queues with full stream and group tables and 256 descriptors, and lays out the descriptor manager alone at release size (128 queues, 4,096 descriptors, sixteen register-file macros), as the sign-off rules allow past 40,000 cells. |
| The layout times every input against one tree latency for both corners | The virtual input clock takes the latency of our own tree, and the router applies one value to both corners, so input paths are timed a little pessimistically. |
| The proofs are bounded, and the descriptor proofs stop short of a full pool | k-induction with invariants for every descriptor did not close on the descriptor harness, nor PDR on the egress harness. The descriptor proofs end before all 16 descriptors can be in use (step 18), which the covers reach beyond the proof depth. The early proofs stop before the fire and re-arm case, and the bound proof checks heads whose bound starts by cycle 2. Each proof states its mode and depth in `dv/formal/README.rst`. The full top and the registers are covered by simulation only. |
| Three RTL lines and two branches are not fully covered | In `rtl/nat_sched_writeback.sv` the arm that gives an eligibility time from before the latest wrap of local time the previous epoch is never taken, because no test processes such a frame in the cycles just after a wrap. The other two lines are the headers of the two type classes in `rtl/nat_pkg.sv`, which hold no logic. The two branches are the single-row arms of the read and write row selects in the macro branch of `rtl/lib/nat_ram_1r1w.sv`. Both two-port RAMs built from macros, the link RAM and the free lists, have more than one row. |
| Five one-line faults in the RAM wrappers' macro branches pass every test | A probe applied 20 faults to the macro branches of `nat_ram_sp` and `nat_ram_1r1w` in copies and ran `test_list_asap7.txt`. 15 were caught. The other five (a macro held enabled, or the read row updated on writes or on every cycle) change the read data only from the second cycle after a read on. Every unit takes its read data in the cycle after the read, so no output can show them. They break the wrappers' rule that read data holds until the next read, which only a test of the wrapper alone could check. |
| `curve_frames 0` is printed against a target of 1 for some register tests | The rate logs of `apb_errors`, `refusals`, `register_reset_values`, `apb_with_traffic` and `first_cycle_after_reset` hold no offered frame, and the runner accepts an empty log on purpose, so the line is printed but not judged. `apb_with_traffic` checks the frames of its one stream against an exact update of its own. |
| The class 0 gate's use of the class 1 idle flag is caught by one test only | A fault planted in a copy that ignored the idle and late flags was caught by `class1_late_install` and by the priority proof, but not by `class0_behind_class1` seed 1 or `class0_behind_class1_lag`. |
| The watch follows local time only in steps under 2^40 LSB a cycle | The interface specification sets that limit; real time advances by about 2^17 LSB a cycle. |
| A pending head more than 2^44 + 2^40 LSB ahead of local time at install is offered at once | No eligibility time the scheduler assigns can be that far ahead; the window is the specification's. |
| The occupancy bound of `NUM_QUEUES + 8` cycles may not hold once a data bank is used up | In the descriptor manager an enqueue can then hold the next fetch for a cycle (`read_hold`), which also holds the next dequeue, so by reasoning the bound can grow by up to about `NUM_QUEUES` cycles. `read_hold` was never high in the 14 test runs that a probe watched, and the install bound at the ports is stated only while the queues hold fewer than `NUM_DESCRIPTORS / 2 - 1` frames. |
| The release and install bounds at the ports rest partly on reasoning | Transfer to release (11 cycles with an empty FIFO) and to install (13 cycles, or 7 after the offer ahead) were measured with a probe over 14 test runs. The extra delay of a command or sweep on the descriptor's own stream, up to 18 cycles each, was derived from the pipeline and not reached by a test. |

## FRER engine

Release 1.0.

The FRER engine (`nat_frer`) runs IEEE 802.1CB-2017 sequence recovery at a
merge point of the same switch. The relay hands it one descriptor per received
frame copy, with the decoded sequence number and the handles of the frame's
individual recovery function (1,024 of them, the member table) and sequence
recovery function (512, the compound table). The engine passes the first copy of
each frame with all its fields on the pass output and hands the buffer of every
other copy back on the release output with its reason. It shares only the
library in `rtl/lib` with the shaper: the RAM wrapper and the APB protocol
checker, beside its own FIFO and FIFO checker.

```
                 APB4                                            irq
                  │                                               ▲
           ┌──────▼────────────────────────────────────────────────┴──┐
           │ registers  nat_frer_regs                                  │
           └──────┬──────────────────────▲─────────────────────▲──────┘
                  │ commands             │ done, read-back     │ done, events
           ┌──────▼───────────┐   ┌──────┴──────────┐   ┌──────┴──────────┐
 relay ───►│ ingress and slot ├──►│ member pipeline ├──►│ compound        │
           │ arbiter          │   │ nat_frer_recover│   │ pipeline        │
           │ nat_frer_ingress │   └─────────────────┘   │ nat_frer_recover│
           └──────▲────────▲──┘                         └──────┬──────────┘
                  │        │ payload FIFO, credits             │ verdicts
                  │        │                            ┌──────▼──────────┐
                  │        └────────────────────────────┤ result output   ├──► pass
                  │ sweeps, ticks                       │ nat_frer_output ├──► release
           ┌──────┴───────────┐                         └─────────────────┘
local_time►│ timer and sweeper│
           │ nat_frer_sweep   │
           └──────────────────┘
```

### Features

- Vector and match recovery as IEEE 802.1CB-2017, 7.4.3 gives them, with
  `TakeNoSequence`, history lengths of 2 to 32 and 16-bit modular sequence
  numbers, and every counter of the standard in 32 bits.
- Individual recovery before sequence recovery, so a member discard never
  reaches the compound function.
- Timeouts in ticks of local time, decided by each descriptor's acceptance tick,
  so every verdict and counter depends only on what happens at the ports.
- Latent error test and rebase at their deadline ticks, in deadline order, with a
  16-entry event FIFO and an interrupt.
- One token every two cycles through two pipelines that forward whole rows, with
  no stall between back-to-back copies of one frame.
- Separate pass and release outputs, each in arrival order, so a held release
  output delays no passed frame.
- APB4 registers with function commands, read-back of every field and counter,
  and a C register header (`sw/nat_frer_regs.h`).

The ports and registers are specified in `doc/frer_interface.rst`, the design in
`doc/frer_design.rst`, the plan review in `doc/frer_design_review.rst` and the
tests in `doc/frer_test_plan.rst`. The Murphi models of the recovery rules and
the pipeline are described in `dv/model/README.rst`.

### Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ingress ready low at line rate, 64-byte frames on all ports, two copies of each | under 1 % of cycles | 0.000 %, all 38.69 million descriptors a second accepted | `make test_frer TEST=frer_line_rate` |
| Latency from acceptance, empty ingress FIFO, empty and ready output, worst over every test | at most 24 cycles | 15 cycles (14 at line rate) | `make test_frer` (`latency_max`) |
| Verdicts, counters and events equal to the reference model | no mismatch | none: 41 top-level tests in 64 runs and 15 pipeline tests in 32 runs pass | `make test_frer` |
| Worst setup slack, full size, slow corner, 480 MHz | 0 ps or more | +25.0 ps layout estimate, +21.7 ps plain timing | `make synth_frer` |
| Area and size, full size | | 39,424 um2 (macros 33,023, twelve 256 x 256 RAMs), 44,601 cells, 10,859 flops | `make synth_frer` |
| Line and branch coverage of the RTL, cover points of the test plan | 90 %, every point | 99.7 % of lines (320 of 321), 100 % of branches (224 of 224), 64 of 64 cover points, over 96 runs | `make coverage` |
| Proofs and covers at 2 functions a table, history length 4, 4-bit sequence numbers | all pass | 20 of 20: 12 bounded proofs at depths 17 to 300, 2 unbounded proofs of the sweep bound and 6 covers | `make formal` |
| Mutants, 30 one-line RTL faults | every one killed, proved equivalent or waived (at most two) | 30 killed | `make mutants` |
| Routed layout, whole at release size | no negative slack, no DRC, all nets routed | setup +280.5 / +622.1 ps, hold +26.7 / +16.1 ps (slow / fast corner), 0 DRC, 0 unrouted, 51,415 cells, 3,308 hold buffers | `make pnr` |
| Routed netlist equal to the RTL | proved | equivalent | `make pnr` |
| Worked example on the synthesized and routed netlists | passes | passes on both, and on the RTL | `make pnr` |
| Reset of the netlists from X | every control output known | passes on both | `make pnr` |
| Protocol model, two paths, 3-bit sequence space, history length 3 | every property holds, no deadlock | holds, 466,176 states | `make model` |
| Lint and synthesis lint | no warning without a written reason | none | `make lint_frer`, `make elab_frer` |
| Pipeline model, two functions a table, forwarding, sweeps and commands | no error, within five minutes | no error in 1,640,603 states over three scenarios, 2.5 minutes | `make model` |

### Known issues

| Issue | Reason |
|---|---|
| Most proofs are bounded | Only the two proofs of the sweep bound are unbounded. The latency proof checks descriptors admitted up to cycle 11, and the proof that compares each compound token with the same token applied alone stops before two frames four cycles apart. Induction was not tried on the recovery and flow harnesses. The depths and covers are in `dv/formal/README.rst`. |
| Two proofs compare the pipeline with its own stage logic | `frer_recover_alone_*` prove that the pipeline equals one token at a time through the same stage modules, so they cannot see a fault in a rule itself. The rules are checked against the reference model in every test and by the window proofs. |
| Both output FIFOs full at once is not covered | It cannot happen, because admission reserves an entry in each, so at most 31 descriptors wait in both. The covers fill each FIFO in a run of its own, and the checker asserts the bound of 31. |
| One RTL line is not covered | The `default` arm of the register unit's APB state machine is taken only when its state register holds an unused encoding, which no run gives it. |
| `$assertoff` acts on every assertion in Verilator | Verilator ignores the scope it names. In the pipeline bench all assertions are in the four recovery checkers, so `recover_counter_wrap` turns off the same ones in both simulators. |
| How close the tests come to the sweep bounds was not measured | Every test checks both bounds. At the release size the sweep gap bound is 256 cycles and the visit bound 262,144 cycles, and the longest gap and visit seen in the tests were not recorded. The proofs reach both bounds exactly at their small size. |
| The timing margin of the compound pipeline moves between runs | Both slacks are positive, but the same recovery RTL gave +4.8 ps plain and +33.1 ps estimated before the FIFOs moved into the library, +81.1 and +65.8 ps after, and +21.7 and +25.0 ps once `rst_n` was timed as a data input. Synthesis trades spare time for area, and results move by up to about 100 ps between runs of nearly equal logic. The worst estimated path runs from the register unit's command stage into the compound pipeline's C3 row, and the worst plain path from its C3 base into the C4 difference. |
| The pipeline model never has colliding tokens in both tables at once | To fit its five-minute budget, only one table takes commands in each live scenario and the other stays unconfigured, and the latent test runs on every token rather than at deadlines (`dv/model/README.rst`). The pipeline bench's random and distance tests run both tables together. |
| The model is lenient on the overflow flag after a clear | Once any event can have been dropped, the reference model accepts a set overflow flag for the rest of the run, even after an `EVENT_CLEAR`. `frer_event_clear_drop` checks the flag after each clear itself. The cycle in which a drop meets a clear cannot be seen at the ports, so that test sweeps the write across it and checks the limits on both sides. |
| The recovery RAMs run on the macro models only in the netlist test of `make pnr` | At the release size the member and compound tables are tiled from four and two rows of 256 x 256 macros. No FRER test list runs with `NAT_ASAP7_MACROS`, so in CI the wrappers' macro branches are run by the shaper's macro tests alone. |
| Lowering `TICK_PERIOD` is not checked against configured functions | The latent period check uses the tick period at the command, so firmware sets the tick period before it configures latent error detection, as the specification says. |
