# Nantahala-ATS

Nantahala-ATS is an IEEE 802.1Qcr asynchronous traffic shaper for an eight-port
automotive TSN switch. It runs a (b, r) token bucket for each of 1,024 streams,
assigns every frame copy its eligibility time or discards it, links its
descriptor into one of 128 shared queues drawn from a pool of 4,096 descriptors,
and offers each queue head to its egress port once local time has reached it.
The block is hand-written SystemVerilog for one 480 MHz clock on ASAP7.

```
 relay ──► ingress FIFO ──► scheduler pipeline ──► descriptor manager ──► egress selection ──► 16 offers
                │          │  stream RAM   ▲         data, link and        ▲     │
                │          ▼               │         free-list RAMs        │     ▼
                │       group state        │              │           eligibility watch
                ▼          │               │              └── head installs ──┘
          buffer release ◄─┘ discards      └── sweeper, local time (power unit)     registers (APB4)
```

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
| `rtl/` | package, interfaces, units, wrappers, bound checkers, `nat_ats.f` and `nat_checkers.f` |
| `dv/` | top-level testbench and reference model, unit testbenches, proofs, coverage, mutants, rate checker |
| `doc/` | specification, design, review and test plan (reStructuredText) |
| `syn/` | timing constraints and the layout configuration |
| `sw/` | register header |
| `tools/` | everything specific to the team's simulator, synthesis, router and equivalence tools |

## Build and test

The test command, which CI runs, is

```
make lint elab test formal mutants
```

`make test TEST=wrap SEED=3` runs one test with one seed. Other targets are
`make formal`, `make coverage`, `make mutants`, `make synth` and `make pnr`. The
tools and their versions are listed in `tools/README.rst`.

## Measured results

Results as measured on this repository. Each figure names the target that
produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ingress ready low at line rate, 64-byte frames on all ports | under 1 % of cycles | 0.000 % | `make test TEST=line_rate` |
| Frame rate | 38.7 Mfps | all 38.69 Mfps offered at line rate accepted; 239.5 Mfps with the relay saturated | `make test TEST=line_rate` |
| Release precision, worst head over every test | within 6 cycles | 5 cycles | `make test` (`release_delay_max`) |
| Long-term rate at 0.1, 1.0, 8.0 and 500/3 ns per bit, 100,000 frames each | never above, at most 1 ppm below | -0.498, 0.000, 0.000 and -0.0002 ppm | `make test TEST=rate_accuracy` |
| Long-term rate, frames one burst long near 10 Gb/s | never above, at most 1 ppm below | -0.806 ppm | `make test TEST=burst_long_rate` |
| Flop-cycles with the bank enable active, 10 % load on 200 streams | at most 12 % | 2.27 % | `make test TEST=power_10pct` |
| SRAM select, busiest RAM, same load | at most 5 % of cycles | 1.85 % (group RAM), 1.65 % (stream RAM) | `make test TEST=power_10pct` |
| Eligibility times bit-exact with the model, (b, r) curve of every stream | no mismatch, no excess | none in any test | `make test` |
| Worst setup slack, full size, slow corner, 480 MHz | 0 ps or more | +12.6 ps layout estimate, -68.1 ps plain timing of unbuffered nets, before the registered watch and egress compares | `make synth` |
| Area and size, full size | | 66,351 um2 (macros 35,878), 227,308 cells, 35,458 flops, before the registered watch and egress compares (35,890 flops with them) | `make synth` |
| Routed layout at the reduced size (1 port x 2 queues, 32 streams, 8 groups, 128 descriptors) | no negative slack, no DRC, all nets routed | setup +21.0 / +676.4 ps, hold +44.2 / +3.7 ps (slow / fast corner), 0 DRC, 0 unrouted, on an earlier revision of the RTL | `make pnr` |
| Routed netlist equal to the RTL at that size | proved | equivalent, on the same revision | `make pnr` |
| Bounded proofs at the formal sizes | all pass | 15 of 15, depths 7 to 24 | `make formal` |
| Line and branch coverage of the RTL | 90 % | 99.3 % of lines, 99.5 % of branches, on 38 of 59 top-level runs of an earlier revision of the RTL | `make coverage` |

The two synthesis slacks bracket the result. The estimate places buffers on
high-fanout nets as the layout does, while the plain timing leaves 100 and more
loads on one unbuffered net. The worst plain paths run from an egress port's
copy of the install lanes into its age matrix. Results of this synthesis move by
up to about 150 ps between runs of nearly equal logic.

## Known issues

| Issue | Reason |
|---|---|
| Full-size layout not run | The full design is about 230,000 cells; `make pnr` runs a reduced size, as the sign-off rules allow past 40,000 cells. Its figures predate the last timing changes and were not measured again. |
| Plain timing of the full-size netlist misses by 68 ps | After two rounds of pipelining, the worst path is the egress age-matrix update from a port's install-lane copy (fan-out over 100 on one net); the layout estimate meets the clock by 12.6 ps. |
| `make coverage` is not part of CI and has not completed a full run | A Verilator build of the testbench takes about 11 minutes and the long tests run for minutes each, so a full run exceeded 40 minutes on this machine; the figure above covers 38 of 59 runs and predates the last timing changes. |
| The proofs are bounded | k-induction did not close on any harness; each proof states its depth in `dv/formal/README.rst`. The full top, the registers and the credit path between scheduler and descriptor manager are covered by simulation only. |
| The watch follows local time only in steps under 2^40 LSB a cycle | The interface specification sets that limit; real time advances by about 2^17 LSB a cycle. |
| A pending head more than 2^44 + 2^40 LSB ahead of local time at install is offered at once | No eligibility time the scheduler assigns can be that far ahead; the window is the specification's. |
| Hold slack of the routed block at the fast corner is 3.7 ps | The clock uncertainty also applies to hold, and about 18,600 hold buffers were added. |
