# Rebab-TSN

Rebab-TSN is an eight-port time-sensitive Ethernet bridge in SystemVerilog for
one 480 MHz clock. Ports 0 and 1 run at 10 Gb/s and ports 2 to 7 at 1 Gb/s.
Each port attaches to a MAC client over 64-bit AXI4-Stream, and an AXI4-Lite
slave carries configuration, statistics and admission requests. The target
process is ASAP7.

```
 rx[7:0] ─► rbt_ingress ──────── 128-bit words ──────► rbt_buffer ─ words ─► rbt_edit ─► txe[7:0] express
 64b AXIS   parsers, tag removal,            START/END  cells, queues,         tags,       txp[7:0] preemptable
            stream table ─► rbt_psfp ─► buffer admit    readers               padding
                            filters,        │ ─► rbt_frer ─► enqueue     ▲ dequeue
                            gates, meters   │   generation, recovery     │
 i_time_ns ─────────────────────────────────┴──────────────────► rbt_sched ─► o_mm_hold, o_gate_state
                                                                 gate lists, guard band, shapers
 AXI4-Lite ─► rbt_regs ─ register windows ─► every unit          │ list summaries, swap approval
                 └──────────────► rbt_admit ◄────────────────────┘ (commit flips the stream table)
```

## Features

- Receive parsing with C-VLAN tag and R-TAG removal, port default VID and PCP,
  PCP to class maps and receive error checks with counters.
- Stream identification on null-stream (DA, VID) and source (SA, VID) keys in
  a hashed table of two 256-bucket four-way sub-tables and a 16-entry stash,
  with a shadow bank that software fills and flips atomically.
- 802.1Qci stream filters, 64 stream gates and 256 MEF 10.3 two-rate meters.
- 802.1CB sequence generation and vector recovery with an in-order release
  stage, for 256 functions each.
- A shared buffer of 2,048 cells of 128 bytes and 4,096 queue nodes with
  per-class reserved and shared limits, per-copy demotion of unadmitted
  traffic and reference-counted multicast.
- 802.1Qbv gate control lists of 128 entries per port with live list change,
  a length-aware guard band, two credit-based shapers per port, 802.1Qbu
  express and preemptable channels with hold and release, and express
  cut-through.
- Egress header rebuild with VLAN insertion or removal, PCP rewrite and
  R-TAG insertion.
- A hardware admission controller that computes each hop bound and commits a
  reservation only when every budget on the port still holds.

The parameters FRER_EN and PREEMPT_EN (1 by default) leave out replication
and elimination, and the preemptable channels. The specification is in
doc/interface.rst, the unit contracts in doc/microarchitecture.rst, the
replication design in doc/frer.rst, the review findings in
doc/design_review.rst and the test plan in dv/README.rst. The C register
header is include/rbt_regs.h.

## Building and testing

The test command is `make ci`, which runs lint, elaboration, every unit and
top-level test, and the mutants, and ends with the line `N passed, N failed`.
`.ci/run` installs tshark and python3-scapy and calls it. Other targets are `make synth` (full-size synthesis at 480 MHz), and
`make model` (the Murphi models of replication and elimination). The
commands of the synthesis, layout, simulation and equivalence tools are kept
in tools/, and tools/README.rst gives their versions and the step each one
runs.

## Measured results

The figures below were measured on this tree. Each names the make target that
produced it. Targets are the requirements' figures and are not adjusted to
the results.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Unit and top-level tests | all pass | 26 passed, 0 failed, 1 listed below as a known issue | `make test` |
| Lint on the full, no-FRER, no-preemption and synthesis builds | clean | clean | `make lint` |
| Elaboration check (latches, loops, undriven and multiply driven nets) | clean | clean | `make elab` |
| Line rate, every port, 64 to 1,522-byte frames | no loss | no loss, receive ready never low | `make test` (`line_rate`) |
| Admission bounds over 10,000 random requests | equal to the C++ model | equal, 10,000 decisions | `make test` (`admission_random`) |
| Express first beat out after first beat in, idle egress, 10 Gb/s ingress | 48 cycles | 51 to 56 cycles | `make test` (`cut_through_latency`) |
| The same from a 1 Gb/s ingress | reported (review R10) | 230 to 259 cycles | `make test` (`cut_through_latency`) |
| Mutants, 30 deliberate one-line faults (dv/mutants/mutants.rst) | every one killed, at most two waived | 29 killed, 1 waived as equivalent | `make mutants` |
| Protocol models of replication and elimination | no error, under five minutes each | both pass, 148 s and 75 s | `make model` |
| Setup at the ASAP7 slow corner, ideal clocks, nets not yet buffered | 480 MHz, slack at least 0 | -921 ps (stream table RAM address fanning out to 64 macros) | `make synth` |
| Setup by the synthesis estimate of the layout (wires, clock tree, buffers) | slack at least 0 | +6 ps | `make synth` |
| Hold at the fast corner, ideal clocks | slack at least 0 | -31.8 ps before the clock tree and hold repair, into macro data pins | `make synth` |
| Cells, full design | reported | 904,158, of them 216,771 registers | `make synth` |
| `make ci` run time on 8 cores | about 10 minutes | 8.2 minutes | `.ci/run` |


## Known issues

Each line names the failing test in its first column, or a dash where no
test covers the issue yet.

| Test | Issue |
|---|---|
| `cut_through_latency` | The first beat of an express frame leaves 51 to 56 cycles after it arrives from a 10 Gb/s port on an idle egress, against 48. The event pipeline takes about 21 cycles (filtering 7, buffer admission 4, FRER 6, enqueue 4) where the plan allowed 6, and the scheduler spends 8 cycles from head to dequeue. From a 1 Gb/s port the figure is 230 to 259 cycles, which the plan already expected (review R10). |
| `cut_through_latency` | The scheduler charges a cut-through frame at the QMAX_SDU of its class and never corrects the charge when the frame ends, so the egress counts as busy for a full-size frame after every cut-through frame (up to 4,852 cycles on a 1 Gb/s egress). The correction needs the true end of the frame on the wire, which the MAC contract does not yet bound. |
| - | Hold at the fast corner misses by 31.8 ps on paths into macro data pins before any clock tree or hold repair, which layout has not yet been run to do. |
| - | Timing at 480 MHz is not closed. With ideal clocks and before buffering, the stream table RAM address misses by 921 ps and the buffer queue node address by about 800 ps, because each drives up to 64 macros. The synthesis estimate of the layout meets the clock by only 6 ps, which is inside its error, and no layout has been run. |
| - | Layout (`make pnr`), the equivalence check of the routed netlist, gate-level simulation from X, the coverage target and the formal target are not built. |
| - | Use case 1 (1,000 live changes under overload), the latency half of use case 2 (measured latency of admitted traffic against its bound) and use case 3 (replication over two lossy radio paths with tshark decoding the R-TAGs) have no top-level test yet. The reference model does not model filtering, recovery, gate lists or shapers, so those units are tested by their own testbenches only. Review findings R2, S2 and the preemptable guard band have no test. |
| - | The 64 stream gates run on one shared sequencer with the common divider rather than on copies of the common gate list engine, which would not fit. Their edges are on time only when the edges of each gate are at least 1,650 ns apart, a limit of the specification that `tb_sgate_edges` checks with all 64 gates switching together, and after a time step the gates restart one after another (about 17 us for all). |
| - | A stream gate edge reaches the filters in the fifth cycle counted from the first cycle whose sampled time is at or after the edge, three cycles after the port gate lists, because the time, the compare and the state are each registered once more for the 64 gates. The requirement allows one cycle. |
| - | A transmit MAC that accepts beats faster than its line rate can make a frame run dry. The specification forbids such a MAC, and the tests pace every MAC at line rate. |

