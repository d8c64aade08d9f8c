# Rebab-TSN

Rebab-TSN is an eight-port time-sensitive Ethernet bridge in SystemVerilog for
one 480 MHz clock. Ports 0 and 1 run at 10 Gb/s and ports 2 to 7 at 1 Gb/s.
Each port attaches to a MAC client over 64-bit AXI4-Stream, and an AXI4-Lite
slave carries configuration, statistics and admission requests. The target
process is ASAP7.

```
 rx[7:0] ─► rbt_ingress ───────── 128-bit words ─────────► rbt_buffer ─ words ─► rbt_edit ─► txe[7:0] express
 64b AXIS   parsers, tag removal,             START/END   cells, queues,         tags,       txp[7:0] preemptable
            stream table ─┬─► rbt_psfp ──────┐           readers                padding
                          │   filters, gates, meters     ▲ admit, enqueue  ▲ dequeue
                          ├─► buffer admission ──────────┤                 │
                          └─► rbt_frer ──────────────────┘ (side by side)  │
 i_time_ns ───────────────────────────────────────────────────► rbt_sched ─► o_mm_hold, o_gate_state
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
top-level test, the formal proofs and the mutants, and ends with the line
`N passed, N failed`.
`.ci/run` installs tshark and python3-scapy and calls it. Other targets are
`make synth` (full-size synthesis at 480 MHz, with a report of cells,
registers and worst paths per unit), `make coverage` (line and branch
coverage of the top-level tests, about ten minutes on 8 cores) and `make model` (the Murphi models of
replication and elimination, which need the rumur package). The
commands of the synthesis, layout, simulation and equivalence tools are kept
in tools/, and tools/README.rst gives their versions and the step each one
runs.

## Measured results

The figures below were measured on this tree. Each names the make target that
produced it. Targets are the requirements' figures and are not adjusted to
the results, and a latency is the maximum over all samples of its test.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Unit and top-level tests | all pass | 101 passed, 0 failed | `make test` |
| Lint on the full, no-FRER, no-preemption and synthesis builds | clean | clean | `make lint` |
| Elaboration check (latches, loops, undriven and multiply driven nets) | clean | clean | `make elab` |
| Egress rate against offered line rate on every port, in steady state, 64-byte, 1,522-byte and mixed frames, and 64-byte identified streams | within 0.5 % | 99.93 to 100.11 % on every port, no loss, class occupancy equal at both ends of the window | `make test` (`line_rate_64`, `line_rate_1522`, `line_rate_mix`, `line_rate_streams`) |
| Express stream of 64-byte frames after cut-through, to a 10 Gb/s and to a 1 Gb/s egress | no loss, every frame cut through, egress rate equal to offered | no loss, egress 100.00 % of offered, every copy after the first cut through (lead at most 15 cycles against at least 31 stored) | `make test` (`cut_through_rate_10g`, `cut_through_rate_1g`) |
| Express first beat out after first beat in, 10 Gb/s ingress, idle 10 or 1 Gb/s egress, other ports idle or loaded | 48 cycles | 40 cycles (idle egress 36 to 40, loaded 36 to 40) | `make test` (`cut_through_latency`) |
| The same with eight cut-through frames started together (review S2) | 48 cycles | 44 cycles, no frame ran dry | `make test` (`cut_through_contention`) |
| The same from a 1 Gb/s ingress | reported (review R10) | 261 cycles (293 with eight frames started together) | `make test` (`cut_through_latency`) |
| Stream gate read after the header beat, one port alone and all eight ports starting frames together, tagged and untagged, with runts | fixed part and wait as in the specification (Filtering and Policing) | fixed part exactly 11 untagged and 6 to 10 tagged (7 or 8 at 10 Gb/s line rate, 6 at 1 Gb/s), wait at most 7 cycles | `make test` (`tb_start_lag`) |
| Admission bounds and decisions over 10,000 random requests, in ten parts | equal to the C++ model | equal, 10,000 requests | `make test` (`admission_random_0` to `_9`) |
| Measured latency of admitted copies against the bound in force | at most the bound | every copy within its bound, worst ratio 0.41 | `make test` (`admission_latency`) |
| Live reconfiguration, 1,000 random changes in twenty parts under best-effort overload | no loss, duplicate or reorder of untouched streams, admitted copies within bound, gate edges on schedule | 20 of 20 parts pass, 1,000 changes. 4,989 admitted copies timed, 92 to 489 per part, worst latency to bound 0.82 (0.34 to 0.82 by part). Gate outputs equal the schedule model in every cycle | `make test` (`uc1_live_0` to `_19`) |
| Stream gate edges as frames see them, eight gates switching together, frames placed from 66 cycles before to 4 cycles after each edge | the state before the edge up to the latest gate read, the state after it from the earliest read (Interface Specification, sections 4.3 and 5.3) | 0 wrong verdicts of 320 frames. The 85 frames whose latest read falls before the earliest state change see the old state, the 94 whose earliest read falls after the latest change see the new one, and 141 may see either | `make test` (`uc1_sgate_edges`) |
| Replication over two lossy radio paths, wrap past 65,535, R-TAGs decoded by tshark | one copy of each number, in order | 118 of 120 numbers delivered once and in order, the 2 lost on both paths counted as LOST, 459 R-TAGs decoded | `make test` (`frer_radio`) |
| Mutants, deliberate one-line faults (dv/mutants/mutants.rst) | every one killed, at most two waived | 29 killed, 1 waived as equivalent by a proof that `make mutants` reruns | `make mutants` |
| Formal proofs at small sizes: FIFO order and flags, round-robin arbiter fairness, buffer cell count and cell ownership | proved | FIFO, arbiter and cell count proved by induction, cell ownership checked to 14 cycles from reset (bounded, known issue) | `make formal` |
| Line and branch coverage of the RTL by the top-level tests | 90 % | 95.2 % (2,807 of 2,950 points), every folder at 93.4 % or more except rtl/psfp at 87.6 % | `make coverage` |
| Protocol models of replication and elimination | no error, under five minutes each | both pass on two threads, the message model in 160 s (16,377,891 states) and the pipeline model in 129 s (2,755,613 states) | `make model` |
| Setup at the ASAP7 slow corner, ideal clocks, before buffering | 480 MHz, slack at least 0 | -348.2 ps (recovery state loop), total negative slack -511,880 ps | `make synth` |
| Hold at the fast corner, ideal clocks | slack at least 0 | -42.2 ps before the clock tree and hold repair, into macro pins | `make synth` |
| Cells and registers, full design | reported | 880,270 cells, of them 207,128 registers | `make synth` |
| `make ci` run time on 8 cores | about 10 minutes | 20.6 minutes (known issue) | `.ci/run` |

The table below gives cells, registers and the worst setup slack of each unit
from `make synth`. Every unit is kept as a module of its own, so that layout
can take the units one at a time (doc/microarchitecture.rst, section 4).

| Unit | Cells | Registers | Worst setup slack (ps) |
|---|---|---|---|
| rbt_admit | 67,133 | 16,141 | -302.1 |
| rbt_buffer | 241,591 | 64,291 | -187.4 |
| rbt_edit | 65,634 | 15,594 | -58.6 |
| rbt_frer | 35,901 | 8,684 | -348.2 |
| rbt_ingress | 70,173 | 17,073 | -192.8 |
| rbt_psfp | 63,835 | 13,592 | -335.6 |
| rbt_regs | 1,360 | 258 | met |
| rbt_sched | 334,618 | 71,495 | -323.3 |
| total | 880,270 | 207,128 | -348.2 |

The ten largest register groups, in bits, are the buffer write FIFOs
(17,152) and reader line FIFOs (17,024), the editor express and preemptable
FIFOs (5,440 each), the stream gate next-edge times (4,096), the admission
burst sums (2,816), the queue head cache (2,304), the two halves of the queue
job FIFO (2,176 each) and the scheduler analyzer run lengths (2,112). The
microarchitecture document (section 4) says why each stays in flip-flops.
The twenty worst paths that `make synth` prints, one per pair of start and
end groups, are listed below.

| Slack (ps) | From | To | Start point | End point |
|---|---|---|---|---|
| -348.2 | rbt_frer | rbt_frer | `g_frer.u_frer/u_rcv.st4_r` | `g_frer.u_frer/u_rcv.st4_r` |
| -335.6 | rbt_psfp | rbt_psfp | `u_psfp/u_meter.patch_hit_r` | `u_psfp/u_meter.wr_r` |
| -323.3 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_banks.scan_phys_r` | `u_sched/g_port.u_port.u_analyzer.sum_r` |
| -302.1 | rbt_admit | rbt_admit | `u_admit/class_r` | `u_admit/need_r` |
| -294.9 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.sum_end_r` | `u_sched/g_port.u_port.u_engine.su_r` |
| -282.4 | rbt_psfp | rbt_psfp | `u_psfp/u_gates.u_lists.seq_r` | `u_psfp/u_gates.u_lists.u_time.lo_r` |
| -273.7 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.sum_end_r` | `u_sched/g_port.u_port.u_engine.start_off_r` |
| -266.5 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.g_cbs.u_cbs.sending_r` | `u_sched/g_port.u_port.g_cbs.u_cbs.credit_r` |
| -255.4 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.sum_end_r` | `u_sched/g_port.u_port.u_engine.cur_intv_r` |
| -249.4 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.sum_end_r` | `u_sched/g_port.u_port.u_engine.u_edges.aim_compared_r` |
| -242.3 | rbt_admit | rbt_admit | `u_admit/u_calc.multiple_r` | `u_admit/u_calc.fit_r` |
| -242.1 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.sum_end_r` | `u_sched/g_port.u_port.u_engine.u_calc.calc_r` |
| -232.7 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.g_chan.u_chan.occ_r` | `u_sched/g_port.u_port.g_chan.u_chan.occ_r` |
| -232.6 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_analyzer.continues_r` | `u_sched/g_port.u_port.u_analyzer.cur_len_r` |
| -224.2 | rbt_admit | rbt_admit | `u_admit/u_calc.class_r` | `u_admit/u_calc.own_r` |
| -217.8 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.cs_r` | `u_sched/g_port.u_port.u_engine.u_cycle.delta_r` |
| -216.8 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.sum_end_r` | `u_sched/g_port.u_port.u_engine.mode_r` |
| -214.7 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.sum_end_r` | `u_sched/g_port.u_port.u_engine.u_cycle.ce_r` |
| -212.7 | rbt_psfp | rbt_psfp | `u_psfp/u_meter.patch_hit_r` | `u_psfp/u_filter.out_evt_r` |
| -209.5 | rbt_admit | rbt_admit | `u_admit/cur_r` | `u_admit/u_calc.cycle_oper_r` |

## Known issues

Each line names the failing test in its first column, or a dash where no
test covers the issue yet.

| Test | Issue |
|---|---|
| - | Setup at 480 MHz is not closed after two attempts. The best figure on this tree is given in the results table. The worst paths are the recovery state loop, the meter bucket loop, the list analyzer sums and the change time arithmetic of the gate list engine, the admission class and burst count checks, the stream gate sequencer and the credit update of the shapers. Hold misses at the fast corner on paths into macro pins, before any clock tree or hold repair. |
| - | Layout (`make pnr`), the equivalence check of the routed netlist and gate-level simulation from X are not built. |
| - | `make coverage` runs outside `make ci`, because it runs every top-level test a second time on its own builds. It counts the top-level tests only, because the scheduler unit testbench does not build under plain Verilator. rtl/psfp stays below 90 % (figure in the results table), because no top-level test restarts a stream gate while its list runs. The test plan defines no cover points. |
| - | The formal proof of buffer cell ownership is a bounded check, 14 cycles from reset, because the full proof did not converge. Queue order and the recovery park queue have no proof. |
| - | From a 1 Gb/s ingress the first beat of an express frame leaves far later than 48 cycles (figure in the results table), because a beat arrives every 31 cycles and the reader waits for two lines (review R10). |
| - | Frames see a stream gate edge in the second or third cycle whose sampled time reaches it, one cycle later than a port gate edge, because the stream gates take the time from the scheduler's time base register, where a time step is known (Interface Specification, section 5.3). The requirements give one cycle for gate edges. |
| - | A stream gate edge reaches the filters on time (Interface Specification, section 5.3) only while the edges of that gate are at least 1,650 ns apart and no register access to the stream gates and no stream gate restart is in progress in the 1,650 ns before it, a limit that the specification states. Closer edges can be applied late by the backlog of the shared list sequencer, and no test runs such lists. |
| - | The wait that the specification gives for the stream gate read (at most 37 cycles from a 10 Gb/s port and 48 from a 1 Gb/s port) is derived from the arbitration rules and the line-rate spacing of frames. It is not proved, and no test reaches it. The entry arbiter's bound of one round per tier is proved at four requesters (`make formal`). |
| - | When a list change needs the cycle before it extended (OPER_CYCLE_EXT not 0) and falls within a few hundred ns of its approval, the nominal end of that cycle can pass before the change time is known, and the change then cuts the next cycle short instead. No test covers it. |
| - | A cut-through copy that ends with tuser keeps the QMAX_SDU charge of its class (Interface Specification, section 4.7), so its egress sends nothing else for up to the wire time of QMAX_SDU (12.4 us at 1 Gb/s) after it. |
| - | The read tiers of the buffer readers were set from failing runs. No analysis bounds the wait of a stored reader at the read slot, and only the assertion a_reader_dry and the editor model of the buffer unit testbench check that a frame never runs dry. |
| - | The pipeline model of replication and elimination does not reach a release abort of the in-order release stage at its size (history 3, numbers modulo 8). Only the FRER unit test `test_release_abort` covers it. |
| - | A transmit MAC that accepts beats faster than its line rate can make a frame run dry. The specification forbids such a MAC, and the tests pace every MAC at line rate. |
| - | `make ci` takes 20.6 minutes on 8 cores, twice the ten minutes that CI aims at. When every test runs side by side, `admission_random_0` to `_9` (140 to 167 s), `overload` (162 s) and `admission_latency` (203 s) run past two minutes of wall time each and need splitting into shorter parts. |
