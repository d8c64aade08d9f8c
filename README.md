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
  Stream gate edges reach frames in the cycle after the first time sample
  that passes them, as port gate edges do, whatever the register traffic.
- 802.1CB sequence generation and vector recovery with an in-order release
  stage, for 256 functions each.
- A shared buffer of 2,048 cells of 128 bytes and 4,096 queue nodes with
  per-class reserved and shared limits, per-copy demotion of unadmitted
  traffic and reference-counted multicast.
- 802.1Qbv gate control lists of 128 entries per port with live list change,
  forward time moves of up to 16 ns followed on the schedule, a restart of
  the lists on a time step, a length-aware guard band
  that also covers a pending list change, the discard of stored frames
  above QMAX_SDU, two credit-based shapers per port, 802.1Qbu
  express and preemptable channels with hold and release, and express
  cut-through whose aborted copies are charged for the bytes they sent.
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

The test command is `make ci`. It runs lint, elaboration, every unit and
top-level test, line, branch and cover point coverage, the formal proofs and
the mutants, prints the time of each step and ends with the line
`N passed, N failed`. The coverage builds compile and run beside the tests
in the same job slots. `.ci/run` installs tshark and python3-scapy and calls
it.

The targets below run outside CI.

| Target | Job |
|---|---|
| `make synth` | full-size synthesis at 480 MHz, setup at the slow corner and hold at the fast corner, cells, registers and worst paths per unit |
| `make synth-unit UNIT=x` | one unit alone with the unit constraints, setup only |
| `make pnr [UNIT=x]` | layout of each unit through the OpenROAD flow, the equivalence check of each routed netlist, the layout report and, without UNIT, the netlist test |
| `make pnr-report`, `make equiv` | the report, or the equivalence checks, of layouts already run |
| `make netlist-test` | the netlist of `make synth` in one top-level test, and from unknown state through reset and initialization |
| `make model` | the Murphi models of replication and elimination (needs the rumur package) |

The commands of the synthesis, layout, simulation and equivalence tools are
kept in tools/, and tools/README.rst gives their versions and the step each
one runs.

## Release status

This tree is not a release. It has every feature, and every layout of
`make pnr` meets its targets, but setup at 480 MHz is not met in full-size
synthesis, and faults found by review, tests and analysis are still open
(known issues below).

## Measured results

The figures below were measured on this tree. Each names the make target
that produced it. Targets are the requirements' figures and are not adjusted to
the results, and a latency is the maximum over all samples of its test.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Unit and top-level tests | all pass | 171 passed, 0 failed, 1 expected failure of the known issues (`cut_through_idle_after_drop`) | `make test` (in `make ci`) |
| Lint on the full, no-FRER, no-preemption and synthesis builds | clean | clean | `make lint` |
| Elaboration check (latches, loops, undriven and multiply driven nets) | clean | clean | `make elab` |
| Egress rate against offered line rate on every port, in steady state, 64-byte, 1,522-byte and mixed frames, and 64-byte identified streams | within 0.5 % | 99.98 to 100.12 % on every port, no loss, class occupancy equal at both ends of the window | `make test` (`line_rate_64`, `line_rate_1522`, `line_rate_mix`, `line_rate_streams`) |
| Express stream of 64-byte frames after cut-through from a 10 Gb/s port, one frame every 96 cycles to a 10 Gb/s egress and at the line rate of a 1 Gb/s egress. A back-to-back stream is cut through only at its first frame, because the express channel is not idle when the next header completes (Interface Specification, section 4.7) | no loss, every frame cut through, egress rate equal to offered | no loss, egress 100.00 % of offered, every copy after the first cut through (lead at most 15 cycles against at least 32 stored) | `make test` (`cut_through_rate_10g`, `cut_through_rate_1g`) |
| Express first beat out after first beat in, 10 Gb/s ingress, idle 10 or 1 Gb/s egress, other ports idle or loaded | 48 cycles | 40 cycles (idle 36 to 40, loaded 36 to 40) | `make test` (`cut_through_latency`) |
| The same with eight cut-through frames started together | 48 cycles | 44 cycles, no frame ran dry | `make test` (`cut_through_contention`) |
| The same from a 1 Gb/s ingress | reported (review R10) | 261 cycles (293 with eight frames started together) | `make test` (`cut_through_latency`, `cut_through_contention`) |
| Stream gate read after the header beat, one port alone and all eight ports starting frames together, tagged and untagged, with runts | window as in the specification (Filtering and Policing) | 11 to 18 cycles untagged, 6 to 16 tagged, wait at most 7 cycles, 6,593 STARTs timed | `make test` (`tb_start_lag`) |
| Stream gate edges as frames see them | within one cycle of the schedule | every probe read in the cycle of the first sample past the edge sees the old state and every probe read one cycle later the new one. 0 wrong verdicts: 320 frames at 40 edges, 64 gates switching together every 1,650 ns (64 probes) and every 500 ns (128 probes) beside 1,458 register accesses and 162 list changes, and 128 probes beside restarts after a time step | `make test` (`uc1_sgate_edges`, `psfp_gate_edges`, `sgate_edges_busy`, `sgate_edges_restart`) |
| Next frame after an aborted cut-through copy | within the wire time of what was sent plus the usual gap | 10 Gb/s: 12 cycles past the wire time (15 after a good copy), 1 Gb/s: 0 (0 after a good copy) | `make test` (`cut_through_abort`) |
| List change at the shortest lead with OPER_CYCLE_EXT set | extended at the lead, refused inside it (Interface Specification, section 5.2) | extended with its cycle end at T + 256 ns, refused with it 2 ns and 302 ns earlier | `make test` (`gate_change_lead`) |
| Port gate edges near list changes, cut entries and extensions, and o_mm_hold at entries that no sample falls in | in the first or second cycle after the first sample at or after the edge (Interface Specification, section 5.1) | every one of 6,221 edges at 2 cycles or less, o_mm_hold right in 8 of 8 changes that cut an entry, a release cut to 1 ns by the cycle end taken 5 ns after its start | `make test` (`gate_edges_change_a` to `_c`, `hold_cut_entry_a`, `hold_cut_entry_b`) |
| Forward moves of 4 to 16 ns within TIME_STEP_THRESH, random and placed at 16 ns entries, cut cycle ends, change times and extended cycles, and a 480 MHz time with corrections of 1 to 13 ns at any phase (Interface Specification, section 5.1) | every edge in the first or second cycle, no restart, STEP_COUNT 0 | 664 moves (123 of 16 ns), 96,302 edges checked, largest delay 2 cycles, no cycle against the schedule, no restart and STEP_COUNT 0 after the moves, 1 after the final 17 ns step | `make test` (`gate_move_a` to `_e`) |
| Port lists with cycles of 16 to 33 ns whose last entry the cycle end cuts to 1 to 4 ns, list changes pending for 1.0 to 4.3 us (part a: the two 17 ns lists with a 1 ns last entry, each change pending 2,080 to 2,666 ns), on the 480 MHz clock, at 16 ns per seven cycles, with moves of 4 to 16 ns and with cycles extended to the change | every edge in the first or second cycle (Interface Specification, section 5.1) | 176,128 edges checked, 108,493 of them moving o_mm_hold, largest delay 2 cycles, no cycle against the schedule, 369 changes, 67 of them extending the running cycle with 33 entries run past the nominal cycle end | `make test` (`gate_short_a` to `_e`) |
| Forward steps of 100 to 950 ns, above TIME_STEP_THRESH | the port lists restart and each step counts, gates closed until the entry that holds the time, within 1,000 cycles | 12 steps on 2 ports, STEP_COUNT 12, 24 restarts, longest 311 cycles, never open where the schedule is closed | `make test` (`gate_jump`) |
| Steps 0 to 60 ns before a pending list change, backward by 100 ns to 5 us and forward by 17 ns to 2 us, on a running port and a port with no list | gates, o_mm_hold and registers as Interface Specification, sections 5.2 and 5.5 | 25 cases, 0 cycles against the schedule, 0 wrong of 5,694 judged register reads, a change met by a restart made at most 210 cycles after the change time | `make test` (`gate_step_change_a`, `_b`) |
| 1,500-byte frames queued behind a list change that closes their class | no transmission past a close of either list | 7 frames, none past a close, smallest margin 399 ns | `make test` (`guard_change_lead`) |
| Frames released before a pending list change | no transmission past a close of either list | 0 ns past a close over 7 frames | `make test` (`guard_pending_change`) |
| Admitted stream behind best-effort frames above QMAX_SDU | within its bound, oversize copies never sent | worst 1,437.5 against a bound of 13,856, 57 of 57 oversize copies discarded and counted in SDU_DROPS | `make test` (`sdu_discard`) |
| Cut-through copies stopped at QMAX_SDU of 60 to 1,518 bytes | end at the last 16-byte word at or below QMAX_SDU, next frame within the window of section 4.7 | 24 of 42 copies stopped, each at its stop, every next frame inside its window | `make test` (`cut_through_stop_10g`, `_1g_a`, `_1g_b`) |
| Register reads of list banks while the lists run | every read returns the entry addressed | 0 wrong of 800 reads | `make test` (`list_bank_read`) |
| Largest read slot wait of a buffer reader, every egress busy, cut-through on both 10 Gb/s ports, and a 10 Gb/s port cut through to all six 1 Gb/s ports | no frame runs dry, wait within the 341-cycle bound of the microarchitecture | no frame ran dry, largest wait 21 and 43 cycles | `make test` (`read_wait`, `read_wait_fanout`) |
| The tests of the four rows above on the builds without FRER and without preemption | pass | pass | `make test` (`*_nofrer`, `*_nopreempt`) |
| Admission bounds and decisions over 10,000 random requests, in twenty parts | equal to the C++ model | equal, 10,000 requests | `make test` (`admission_random_0` to `_19`) |
| Measured latency of admitted copies against the bound in force | at most the bound | every copy within its bound, worst ratio 0.46 | `make test` (`admission_latency_0` to `_2`) |
| Live reconfiguration, 1,000 random changes in twenty parts under best-effort overload | no loss, duplicate or reorder of untouched streams, admitted copies within bound, gate edges on schedule | 20 of 20 parts pass, 1,000 changes. 5,636 admitted copies timed, 143 to 448 per part, worst latency to bound 0.80 (0.20 to 0.80 by part). Gate outputs equal the schedule model in every cycle | `make test` (`uc1_live_0` to `_19`) |
| Replication over two lossy radio paths, wrap past 65,535, R-TAGs decoded by tshark | one copy of each number, in order | 118 of 120 numbers delivered once and in order, the 2 lost on both paths counted as LOST, 459 R-TAGs decoded | `make test` (`frer_radio`) |
| Line and branch coverage of the RTL by every unit and top-level test | 90 % in total and in every folder | 98.4 % (3,500 of 3,558 points), every folder at 97.2 % or more | `make coverage` (in `make ci`) |
| Cover points of the test plan (dv/README.rst, section 7) | every one hit | 35 of 35 hit | `make coverage` (in `make ci`) |
| Formal proofs at small sizes | proved | FIFO order and flags, round-robin arbiter fairness, buffer cell count and the cell store slot arbiters against the buffer arbiter (8 and 16 requesters) proved by induction (depth 4, 4, 6 and 6). Buffer cell ownership checked to 14 cycles and queue order and node ownership to 10 cycles from reset (bounded, known issue) | `make formal` |
| Mutants, deliberate one-line faults (dv/mutants/mutants.rst) | every one killed, at most two waived | 29 killed, 1 waived as equivalent by a proof that `make mutants` reruns | `make mutants` (in `make ci`) |
| Protocol models of replication and elimination | no error, under five minutes each | both pass on two threads, the message model in 219 s (16,377,891 states) and the pipeline model in 74 s (2,063,457 states) | `make model` |
| Setup at the ASAP7 slow corner, ideal clocks, before buffering | 480 MHz, slack at least 0 | -260.0 ps (transmit ready of an egress port into the carry register of the editor's express channel), total negative slack -136,878 ps | `make synth` |
| Hold at the fast corner, ideal clocks | slack at least 0 | -43.1 ps before the clock tree and hold repair, into macro pins | `make synth` |
| Cells and registers, full design | reported | 1,092,823 cells, of them 248,689 registers | `make synth` |
| Synthesized netlist in one top-level test, and from unknown state through reset | passes, every control output known after reset | `edit_rewrite` passed (144 frames through six ports), and from unknown state 0 of 2,043 cycles after reset with an unknown output | `make netlist-test` (in `make pnr`) |
| `make ci` run time on 8 cores | about 30 minutes | 67.0 minutes on a clean clone (lint 175 s, elab 13 s, tests and coverage runs 3,512 s, formal 24 s, mutants 295 s), while synthesis and layouts of `make synth` and `make pnr` shared the machine; not measured alone on this tree | `.ci/run` |

The table below gives cells, registers and the worst setup slack of each unit
from `make synth`. Every unit is kept as a module of its own, so that layout
can take the units one at a time (doc/microarchitecture.rst, section 4).

| Unit | Cells | Registers | Worst setup slack (ps) |
|---|---|---|---|
| rbt_admit | 67,222 | 19,433 | -104.4 |
| rbt_buffer | 256,393 | 67,141 | -232.4 |
| rbt_edit | 65,837 | 15,610 | -260.0 |
| rbt_frer | 37,944 | 8,791 | -120.9 |
| rbt_ingress | 69,134 | 17,037 | +101.7 |
| rbt_psfp | 93,201 | 18,692 | -222.3 |
| rbt_regs | 1,365 | 258 | met |
| rbt_sched | 501,687 | 101,727 | -226.2 |
| total | 1,092,823 | 248,689 | -260.0 |

The ten largest register groups, in bits, are the buffer write FIFOs
(17,152) and reader line FIFOs (17,088), the edge times of the gate list
record queues of the eight port schedulers (8,192), the editor express and
preemptable FIFOs (5,440 each), the stream gate next-edge times (4,096), the
stream gate next-edge pipeline (3,537), the admission burst sums (2,624), the
queue head cache (2,496) and the upper half of the queue job FIFO (2,304). The
twenty worst paths that `make synth` prints, one per pair of start and end
groups, are listed below.

| Slack (ps) | From | To | Start point | End point |
|---|---|---|---|---|
| -260.0 | top input | rbt_edit | `i_txe_tready` | `u_edit/g_express.u_chan.carry_r` |
| -232.4 | rbt_frer | rbt_buffer | `g_frer.u_frer/s6_r` | `u_buffer/g_rd.u_rd.drop_r` |
| -226.2 | top input | rbt_sched | `i_time_ns` | `u_sched/g_port.u_port.u_engine.u_show.win_reached_r` |
| -222.3 | rbt_psfp | rbt_psfp | `u_psfp/u_gates.u_lists.seq_r` | `u_psfp/u_gates.u_lists.u_edge.promote_r` |
| -191.9 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_guard.cyc_dist_r` | `u_sched/g_port.u_port.u_guard.left_r` |
| -187.0 | rbt_psfp | rbt_psfp | `u_psfp/u_gates.u_lists.seq_r` | `u_psfp/u_gates.u_lists.u_next.pick_gate_r` |
| -180.1 | rbt_psfp | rbt_psfp | `u_psfp/u_gates.u_lists.seq_r` | `u_psfp/u_gates.u_lists.u_edge.pending_r` |
| -171.6 | rbt_psfp | rbt_psfp | `u_psfp/u_gates.u_lists.u_time.u_divider.divisor_r` | `u_psfp/u_gates.u_lists.u_time.u_divider.rem_r` |
| -153.3 | top input | rbt_sched | `i_time_ns` | `u_sched/g_port.u_port.u_engine.u_show.reached_r` |
| -148.0 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.change_r` | `u_sched/g_port.u_port.u_engine.u_cycle.sub_r` |
| -143.1 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.change_r` | `u_sched/g_port.u_port.u_engine.u_cycle.dhi_r` |
| -141.2 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.u_divider.divisor_r` | `u_sched/g_port.u_port.u_engine.u_calc.u_divider.rem_r` |
| -137.7 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_analyzer.dur_r` | `u_sched/g_port.u_port.u_analyzer.cur_plus_r` |
| -135.4 | top input | rbt_edit | `i_txe_tready` | `u_edit/g_express.u_chan.out_data_r` |
| -134.6 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.g_cbs.u_cbs.sending_r` | `u_sched/g_port.u_port.g_cbs.u_cbs.credit_r` |
| -128.2 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.u_divider.divisor_r` | `u_sched/g_port.u_port.u_engine.u_calc.u_divider.quot_r` |
| -128.1 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.u_calc.u_divider.quot_r` | `u_sched/g_port.u_port.u_engine.u_calc.u_divider.rem_r` |
| -124.7 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.g_chan.u_chan.occ_r` | `u_sched/g_port.u_port.g_chan.u_chan.occ_r` |
| -123.3 | rbt_sched | rbt_sched | `u_sched/g_port.u_port.u_engine.oper_cycle_r` | `u_sched/g_port.u_port.u_engine.u_calc.e_back_lo_r` |
| -120.9 | rbt_frer | rbt_frer | `g_frer.u_frer/s5_r` | `g_frer.u_frer/u_rcv.st4_r` |

### Layout

`make pnr` synthesizes each layout alone with the unit constraints
(syn/rbt_unit.sdc), lays it out through the stock OpenROAD flow from
syn/config.mk at 480 MHz, times setup and hold at the slow (WC) and the fast
(BC) corner with separate minimum and maximum port delays on every port, and
proves the routed netlist equal to its RTL with the macros compared at their
pins. It then runs the netlist test below. It fails when any layout misses a
target or leaves no report, when a proof fails, or when the netlist test
fails. The unit constraints give the input cone and the output cone of a
unit half of the period each, so the paths between two units are bounded by
their two layouts, and a combinational path from an input to an output
keeps 40 % of the period inside its unit, less the insertion delay of the
clock tree once the port delays count from a register of the tree
(doc/microarchitecture.rst, section 4.4).

Six units are laid out whole. rbt_sched and rbt_buffer, which are past
200,000 cells each, are laid out module by module from the same config and
constraints. Every module that either instantiates is laid out once for each
set of parameters that its instances take: the port scheduler and the
buffer reader for a 10 Gb/s port (FAST = 1, layouts rbt_sched_port and
rbt_buf_rd_10g) and for a 1 Gb/s port (FAST = 0, rbt_sched_port_1g and
rbt_buf_rd_1g), the two RAM wrappers of the buffer as rbt_buf_meta (2,048
words of 40 bits) and rbt_buf_desc (2,048 words of 111 bits, staged), the
lookup arbiter rbt_buf_arb at 16 requesters, and every other module under
its own name at its defaults. rbt_sched and rbt_buffer hold only instances
and wiring, so these layouts contain every gate of both units. The logic
that joins their modules sits in rbt_sched_sum, rbt_buf_prog and
rbt_buf_look, and the few gates of the top level in rbt_top_join, each laid
out as well. doc/microarchitecture.rst, section 4.4, lists the instances
that each layout stands for. `make pnr UNIT=rbt_sched` and `UNIT=rbt_buffer`
lay out the whole units with the same settings, and none has been run.

Before global routing, the via on each M5 track over a macro signal pin is
obstructed, so that every fakeram pin is entered by an M4 wire from outside
the macro. The 32 data macros of the cell store stand in a regular array
with a channel at every pin edge, and the register files of the cell links
keep a 6 um halo. Final timing uses parasitics extracted with the platform
rules. Each layout takes every core of the machine unless NUM_CORES says
otherwise. `make pnr`, the equivalence checks and the netlist test run
outside the per-landing CI.

The figures below are from `make pnr` on a clean checkout after
`make synth`, power at the slow corner, on eight cores (the run time column is
synthesis, layout and equivalence check of each layout). That checkout
differed from this tree in its layout inputs only in the halo of rbt_buf_cells, which detailed
routing there left with 569 violations at its macro pins, and
rbt_buf_cells was laid out again on this tree. The other layouts take the
same settings on both trees. Every
layout meets every target: all nets routed, no router violation, positive
setup and hold slack at both corners, and the routed netlist proved equal to
its RTL.

| Layout | Setup WC WS / TNS (ps) | Setup BC WS (ps) | Hold WC WS (ps) | Hold BC WS (ps) | Unrouted nets | Router DRC (at macros) | Core / die (um2) | Utilization | Cells / macros | Wire (um) | Power (mW) | Run time (s) | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| rbt_regs | 440.5 / 0 | 642.2 | 24.0 | 9.3 | 0 | 0 (0) | 416 / 605 | 49.8 % | 1,829 / 0 | 6,479 | 0.2 | 84 | proved, 3 s |
| rbt_frer | 104.6 / 0 | 443.1 | 25.8 | 4.4 | 0 | 0 (0) | 90,501 / 92,998 | 41.0 % | 47,596 / 94 | 412,336 | 180.0 | 298 | proved, 28 s |
| rbt_psfp | 99.1 / 0 | 503.9 | 24.8 | 7.0 | 0 | 0 (0) | 78,758 / 81,132 | 42.0 % | 111,142 / 71 | 879,064 | 203.0 | 471 | proved, 54 s |
| rbt_edit | 278.3 / 0 | 548.0 | 21.1 | 7.2 | 0 | 0 (0) | 23,569 / 24,885 | 43.6 % | 75,402 / 0 | 337,763 | 19.2 | 240 | proved, 27 s |
| rbt_admit | 155.6 / 0 | 463.6 | 40.7 | 8.9 | 0 | 0 (0) | 43,402 / 45,186 | 42.7 % | 83,202 / 24 | 524,907 | 80.2 | 370 | proved, 55 s |
| rbt_ingress | 242.8 / 0 | 514.4 | 13.6 | 4.1 | 0 | 0 (0) | 53,716 / 55,679 | 42.1 % | 81,261 / 40 | 633,494 | 125.0 | 342 | proved, 43 s |
| rbt_sched_time | 60.6 / 0 | 544.7 | 25.6 | 11.1 | 0 | 0 (0) | 185 / 317 | 52.3 % | 865 / 0 | 1,721 | 0.1 | 67 | proved, 2 s |
| rbt_sched_regs | 217.4 / 0 | 607.6 | 33.1 | 12.3 | 0 | 0 (0) | 58,030 / 60,041 | 11.9 % | 63,144 / 0 | 666,766 | 6.1 | 299 | proved, 27 s |
| rbt_sched_port | 64.6 / 0 | 491.7 | 30.6 | 9.1 | 0 | 0 (0) | 25,316 / 26,662 | 43.1 % | 64,277 / 7 | 361,533 | 31.7 | 251 | proved, 38 s |
| rbt_sched_port_1g | 82.2 / 0 | 490.0 | 32.1 | 7.3 | 0 | 0 (0) | 25,420 / 26,787 | 43.0 % | 64,211 / 7 | 374,976 | 31.7 | 254 | proved, 25 s |
| rbt_sched_sum | 213.7 / 0 | 543.7 | 53.0 | 12.7 | 0 | 0 (0) | 39,748 / 41,436 | 7.9 % | 31,295 / 0 | 224,853 | 1.8 | 112 | proved, 7 s |
| rbt_buf_regs | 135.0 / 0 | 487.3 | 29.9 | 10.7 | 0 | 0 (0) | 4,830 / 5,427 | 44.8 % | 16,393 / 0 | 76,236 | 2.1 | 136 | proved, 6 s |
| rbt_buf_admit | 103.3 / 0 | 562.5 | 21.0 | 7.7 | 0 | 0 (0) | 4,752 / 5,340 | 45.2 % | 15,343 / 0 | 48,277 | 6.6 | 65 | proved, 5 s |
| rbt_buf_meta | 533.3 / 0 | 703.4 | 49.1 | 27.8 | 0 | 0 (0) | 11,351 / 12,272 | 41.3 % | 2,365 / 16 | 78,567 | 43.8 | 57 | proved, 1 s |
| rbt_buf_cells | 161.5 / 0 | 498.5 | 19.3 | 6.2 | 0 | 0 (0) | 12,094 / 13,021 | 41.2 % | 4,335 / 16 | 56,097 | 44.6 | 61 | proved, 2 s |
| rbt_buf_wr | 509.9 / 0 | 654.5 | 25.9 | 10.0 | 0 | 0 (0) | 3,345 / 3,837 | 42.9 % | 10,153 / 0 | 33,273 | 1.8 | 55 | proved, 3 s |
| rbt_buf_enq | 164.6 / 0 | 488.7 | 24.7 | 8.9 | 0 | 0 (0) | 184 / 315 | 62.9 % | 1,169 / 0 | 3,184 | 0.1 | 42 | proved, 1 s |
| rbt_buf_arb | 64.1 / 0 | 442.3 | 48.4 | 21.5 | 0 | 0 (0) | 66 / 150 | 49.2 % | 376 / 0 | 925 | 0.0 | 42 | proved, 1 s |
| rbt_buf_desc | 568.0 / 0 | 686.6 | 9.4 | 3.8 | 0 | 0 (0) | 23,478 / 24,781 | 41.0 % | 5,850 / 32 | 167,080 | 88.2 | 65 | proved, 1 s |
| rbt_buf_queue | 89.9 / 0 | 399.3 | 36.4 | 6.7 | 0 | 0 (0) | 63,364 / 65,485 | 42.1 % | 67,234 / 64 | 615,719 | 185.0 | 161 | proved, 20 s |
| rbt_buf_release | 84.0 / 0 | 418.0 | 51.7 | 14.0 | 0 | 0 (0) | 28,249 / 29,681 | 42.3 % | 25,733 / 32 | 253,114 | 91.2 | 104 | proved, 11 s |
| rbt_buf_data | 119.9 / 0 | 426.0 | 41.5 | 10.6 | 0 | 0 (0) | 200,786 / 204,618 | 45.6 % | 21,415 / 32 | 2,195,076 | 51.8 | 164 | proved, 4 s |
| rbt_buf_rd_1g | 119.3 / 0 | 457.3 | 28.0 | 10.4 | 0 | 0 (0) | 1,990 / 2,373 | 45.5 % | 6,788 / 0 | 22,785 | 1.8 | 51 | proved, 2 s |
| rbt_buf_rd_10g | 101.2 / 0 | 447.9 | 28.8 | 10.4 | 0 | 0 (0) | 1,990 / 2,374 | 45.4 % | 6,771 / 0 | 22,693 | 1.9 | 54 | proved, 2 s |
| rbt_buf_prog | 293.7 / 0 | 546.4 | 31.3 | 12.4 | 0 | 0 (0) | 461 / 659 | 48.2 % | 1,924 / 0 | 5,881 | 0.2 | 43 | proved, 1 s |
| rbt_buf_look | 228.2 / 0 | 577.6 | 27.7 | 10.1 | 0 | 0 (0) | 1,074 / 1,366 | 38.8 % | 4,313 / 0 | 26,696 | 0.2 | 52 | proved, 1 s |
| rbt_top_join | 636.6 / 0 | 717.7 | 71.9 | 24.4 | 0 | 0 (0) | 72 / 162 | 1.7 % | 17 / 0 | 58 | 0.0 | 40 | proved, 1 s |

### Netlist test

`make netlist-test` takes the full netlist of `make synth` with the kit's
cell models and the macro models of dv/macros. A two-state model of it runs
one top-level test with the C++ testbench and a random start state:
`edit_rewrite`, 144 frames from ports 0, 2 and 4 to ports 1, 3 and 5 with
their VLAN tags and priorities rewritten. A four-state run then starts every
register and macro word at x and holds reset for 16 cycles. From the first
cycle after reset it samples every control output in each cycle (receive
tready, both transmit tvalids, o_mm_hold, o_gate_state, the AXI4-Lite
readies and valids and o_irq), together with the data, keep, last, user and
response signals whose valid is asserted. It fails on any unknown bit, on
initialization not done within 2,048 cycles, on an enable or address of a
macro left unknown, or on a STATUS read that is not answered with INIT_DONE
set. The run goes on for 1,000 idle cycles after initialization, then makes
the read and watches 16 cycles more. Each step fails after 600 s.

`make pnr` refuses to start when the netlist is missing or older than the
RTL, the constraints or the synthesis script, and runs the netlist test
after the layouts. With `UNIT=x` it does neither. The table below gives the
figures of the netlist test in `make pnr` on this tree.

| Step | Result | Wall time | Peak memory |
|---|---|---|---|
| Two-state model of the netlist (1,092,823 cells) | built | 84 s | 7.1 GiB |
| `edit_rewrite` on the model (30,967 cycles) | passed, 144 of 144 frames delivered | 100 s | |
| Four-state run from unknown state | passed, initialization done 1,024 cycles after reset, 2,043 cycles watched, 0 with an unknown output, STATUS reads 0x00000001 | 6 s | |

Other tests can run on the model with `NETLIST_TEST`. On the netlist of
the tree before the last RTL changes, `smoke` (one frame from port 0 to
port 1) passed in 37 s and `flood_multicast` (64 frames flooded and
multicast between all eight ports, 362 copies, 69,530 cycles) in 263 s,
past the two minutes a test may take. Neither was rerun on this netlist.

## Known issues

Each line names the failing test in its first column, or a dash where no
test covers the issue yet.

| Test | Issue |
|---|---|
| - | Setup at 480 MHz is not met in full-size synthesis after three rounds of restructuring (figures in the results table), although every unit and module layout meets it under the unit constraints. The worst paths are the transmit ready of the editor's express channel into its carry register, the FRER output stage into the drop flag of a buffer reader (a path through three units), the time input into the reached flags of the gate list window, the stream gate list sequencer into its edge and next-edge pipeline, the guard band open time, the remainder step of the shared sequential divider, the list change compare of the cycle unit and the credit of the credit-based shapers. Synthesis builds most of these 33- to 48-bit sums as ripple chains, and its results move by about 100 ps between runs of nearly the same text. |
| - | Hold misses at the fast corner on paths into macro pins in synthesis, before any clock tree or hold repair. |
| - | The joining logic of rbt_sched, rbt_buffer and rbt_top was moved into modules of its own (rbt_sched_sum, rbt_buf_prog, rbt_buf_look, rbt_top_join) without a change of behaviour. That rests on the tests and on each new layout being proved equal to its module. An equivalence check of the whole rbt_buffer before and after the move ended at its one-hour budget without an answer, and none was tried for rbt_sched. |
| - | The gate list record queue holds 16 records, and a cycle of 17 ns with a last entry cut to 1 ns can put nine waiting records and four taken ones in it (review L3). `tb_gcl_moves` and `gate_short_a` build that list with changes pending for more than 2 us, on every kind of time and with moves of up to 16 ns, and the queue held at most 7 slots (`tb_gcl_moves`, seeds 1 to 8). No test reaches the bound of 13, and its overflow is caught by an assertion in every test. |
| - | A cut-through head whose frame has ended good with a length above QMAX_SDU keeps the QMAX_SDU charge while its copy is stopped at QMAX_SDU (review Q1). No test builds that case. |
| - | The unit constraints bound a combinational path through three units only by the 40 % feedthrough budget of the middle unit, so such paths are timed as a whole only by full-size synthesis, where the FRER output stage into the buffer reader drop flag misses (results table). |
| - | An admission request decided while an approved list change is pending is checked under that list even if the scheduler refuses the change later, so it can be refused needlessly (review LC3). |
| - | The refusal of a list change whose extension is longer than its cycle (OPER_CYCLE_EXT above OPER_CYCLE) has no test. |
| - | The read slot wait bound of a stored 10 Gb/s reader holds only while no 1 Gb/s cut-through copy is read beside it. Each such copy adds 19 cycles, so a 10 Gb/s frame cut through to several 1 Gb/s ports could make a stored 10 Gb/s frame on the other 10 Gb/s port run dry. `read_wait_fanout` does not build that case, and the stored 10 Gb/s lead covers its bound with 1 cycle to spare at a cell boundary. |
| - | The formal proofs of buffer cell ownership (14 cycles) and queue order (10 cycles) are bounded checks from reset, because induction did not converge. Reference counts reaching zero exactly once are checked by assertions in simulation only. Replication and elimination, the guard band, progress and the read arbiter bound have no proof. |
| - | From a 1 Gb/s ingress the first beat of an express frame leaves far later than 48 cycles (figure in the results table), because a beat arrives every 31 cycles and the reader waits for two lines (review R10). |
| - | `tb_sched`, the unit testbench of the port scheduler, took 784 s in its coverage run of `make ci` (every run side by side, with synthesis and layouts sharing the machine), past the two minutes a single test may take. It is not split yet. |
| - | `overload` runs about 154,000 cycles, past two minutes of wall time when every test runs side by side. Each part of a split would have to fill class 0 to its node limit and drain it at 1 Gb/s, so it is kept whole. |
| - | The pipeline model of replication and elimination does not reach a release abort of the in-order release stage at its size (history 3, numbers modulo 8). Only the FRER unit test `test_release_abort` covers it. |
| - | A transmit MAC that accepts beats faster than its line rate can make a frame run dry. The specification forbids such a MAC, and the tests pace every MAC at line rate. |
| `cut_through_idle_after_drop` | A class 0 frame sent while the discarded class 6 copy still waits in its queue for the closed gate leaves 72 cycles after its first beat in (40 before any drop) on every port, so it is not cut through; the cause is not yet found. The class 6 frame sent once the gate has opened leaves after 40 cycles at 10 Gb/s but 234 at 1 Gb/s, behind the 60-byte charge of the discarded copy that Interface Specification section 4.7 gives, which the test does not yet allow for. |
