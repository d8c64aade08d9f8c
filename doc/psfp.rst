..
   ============================================================================
   psfp.rst : per-stream filtering and policing, design and verification
   ============================================================================

########################################
Rebab-TSN Filtering and Policing
########################################

1 Design
========

rbt_psfp takes the event register of the entry arbiter (stage 0 of the
event pipeline, Microarchitecture section 2.2), takes at most one event per
cycle and never applies backpressure. It hands every event to buffer
admission after its stage 1 decisions and delivers the metered event exactly
six cycles after it arrived. Events without a stream handle, or whose filter
is disabled, leave unchanged.

The filter table is read with the handle of the incoming event, so the event
input must come from a register. START reads the filter row, decides the
stream gate and IPV in stage 1 and records the row in the frame record of
its port. A frame sees the stream gate state of the cycle in which its START
is in stage 1, which the Interface Specification (section 4.3) places after
the header beat of the frame. END takes the row from that record, so it can
request the meter in stage 0, and gets its color in stage 5. The stages are
listed below.

.. table:: Pipeline stages

   =====  ===================================================================
   Stage  Work
   =====  ===================================================================
   0      filter row and blocked flag read by handle, frame record read, SDU
          check and meter request of an END, in-flight stamp search
   1      gate state, blocked flag with forwarding, frame record written,
          drop code and IPV, event handed to buffer admission, bucket words
          with forwarding, elapsed cycles
   2      partial products of elapsed cycles times CIR and EIR
   3      saturated refills from one sum of the partial products, frame
          and burst sizes in bucket units
   4      thresholds for the bucket loop
   5      bucket loop and color, counter read, final drop code
   6      output register, bucket write-back, counter increment
   =====  ===================================================================

The frame record of a port holds, from START to END, whether the frame
matched an enabled filter, whether START dropped it, its IPV, and the
filter row of the START (meter use and index, MAX_SDU and BLOCK_OVERSIZE).
It is written in stage 1 and read by the END in stage 0, so the entry
arbiter never issues the END of a port in the cycle after its START, which
an assertion checks.

1.1 Flow Meters
---------------

Buckets are kept in units of 2^-20 bytes, the unit of CIR and EIR, so the
arithmetic is exact. A free-running 64-bit cycle counter stamps every END
that reaches a meter, and the refill is the elapsed cycles since the last
stamp times the rate. The elapsed count saturates at 2^32 - 1 cycles
(8.9 s), and a refill saturates above CBS plus EBS, which keeps the coupled
overflow exact. A time step of i_time_ns has no effect on policing.

The bucket loop is a one-cycle loop from the write-back register to
itself. Every bucket value is compared against a threshold prepared a stage
earlier, and each comparison or new value is one carry chain of at most
three operands, so the loop holds one 48-bit add and a few selects.
Back-to-back ENDs on one meter see each other's update: the request stage
finds the stamp of the youngest update in flight, the write of the
write-back stage included, and the following stages take the write-back of
each cycle. The loop stage register takes the write-back of its own cycle
too, so the loop starts from flip-flops and ends in that select. A write to CBS or EBS fills that bucket through the same write-back
slot, so frames in flight see it in order.

An END whose frame was dropped before the meter (receive error, START drop,
SDU) brings the buckets up to date without taking tokens. Refills compose,
so this does not change later colors.

1.2 Counters
------------

The five counters of a filter are one 160-bit word of a RAM, read in stage
5, incremented in stage 6 and written back in the cycle after. Two
forwarding registers cover increments of the same filter in the next two
cycles. MATCHING and GATE_DROP are counted at
START, SDU_DROP, RED_DROP and PASSING at END.

1.3 Stream Gates
----------------

The 64 stream gates share one list context RAM and two entry RAM banks, all
one-read one-write. Per gate, flip-flops hold the current state and entry,
the mode (idle, running, restarting, aligning), the next edge with the state
it brings, and the state that the filters read. Each gate compares its next
edge with the raw time sample (i_time_raw, the chip input that the port
gates also compare) as a balanced tree of greater and equal terms, so every
gate switches in parallel. The state that the filters read is registered
from that compare, with the enable and the admin state applied, and changes
in the cycle after the first sample at or past the edge. The scheduler's
registered time and its step flag, one cycle later, serve only the step
handling and the time snapshots of the sequencer.

A sample applies an edge only when the sample before it, plus 64 ns, also
reaches the edge. The step flag of a sample comes a cycle after the sample,
and this rule keeps a step from applying an edge before the gate restarts.
The sum of the previous sample and 64 is registered once for all gates, so
its compare runs beside the raw compare.

The next edge after an applied one is computed in a pipeline of its own
(rbt_psfp_sgate_next). A gate that applies an edge requests a job, and the
requests are served round robin. A gate has at most one request or job at a
time. One job is issued every second cycle, always on even cycles, and the
job runs through the stages below. The context RAM is read at the issue and
written 7 cycles later, the entry RAM 1 and 6 cycles after the issue, so
jobs never meet on a port.

.. table:: Next-edge pipeline

   ========  ==============================================================
   Cycle     Work
   ========  ==============================================================
   0         round-robin pick of the cycle before, context read
   1         context loaded (the pending list becomes the oper list after
             a swap), start of the cycle or entry, entry read
   2         entry end within the cycle, low halves of the cycle end and
             of the distance to a pending change
   3         high halves, low half of the entry end as a time
   4         cycle end: the stored one, start plus cycle, or the change when
             it lies in the cycle or in the extension before it
   5         next entry exists and ends before the cycle end
   6         entry read of the state that the next edge brings
   7         next edge set, context write
   ========  ==============================================================

The request of an edge applied in cycle E1 is seen in E1 + 1, picked in an
odd cycle and, with at most 63 other requests ahead, issued by E1 + 129. Its
result is then valid from E1 + 137, so the next edge of that gate is applied
on time when it lies at least 138 cycles (290 ns with the time resolution)
after the edge before it. A list change of the same gate can hold the
request for up to three more issue slots while it stores the change, which
gives 144 cycles. The interface limit of 500 ns and the bound of 150 cycles
for closer edges cover both.

A control sequencer runs the restarts, list changes, list copies and
register accesses, one at a time: restarts first, then register jobs, then
copies. It takes a register job from a register, a cycle after the request. It takes a RAM port only in a cycle that the pipeline leaves free
and otherwise waits in its state. Entry data that it has read is held in a
register, because a pipeline read can replace the RAM output while the
sequencer waits for a port. A register job for a gate starts only when that
gate has no request and no job in the pipeline, and one that takes the
admin bank also waits for the copy of its gate. The job lengths without
waits are listed below.

.. table:: Control sequencer jobs

   ===============================================  ===========
   Job                                              Cycles
   ===============================================  ===========
   register access to a list entry                  4
   copy of the new oper list after a change         17 to 33
   CONFIG_CHANGE                                    about 80
   entry check of a CONFIG_CHANGE, per used entry   5
   after the first
   restart after a time step                        about 135
   ===============================================  ===========

Before a CONFIG_CHANGE reaches the sequencer, the register block checks
the admin list. Entry intervals below 500 ns are flagged per entry as they
are written. The entry starts are formed by a walk that reads the used
entries through register jobs of the sequencer, one at a time, and adds
each interval to a running start and to that start plus 500 ns. The list is
refused when a used entry starts after SG_CYCLE - 500 ns and before
SG_CYCLE, because the cycle end would then cut it to less than 500 ns in
every cycle and the edges of such lists can load the pipeline beyond its
rate. The sums and compares are carry-select halves, each between
registers.

A CONFIG_CHANGE computes the change time with the shared divider from the
admin parameters and the time, without the context. It then reads the
context once the gate has no job in the pipeline, stores the pending list
and the change time in the next cycle, and answers the register write. From
the context read to the end of the job the pipeline leaves the gate alone.
The read and the write each wait at most one cycle for their port, so a
request of the gate waits at most three issue slots in that part.
An idle gate then sets the change as its next edge. A running gate places
the change against its current cycle, as a next-edge job would, and gives
way as soon as the gate applies an edge meanwhile: its result is dropped,
the hold ends in the cycle in which the gate asks for its next job, and the
job of that edge reads the context with the change. The recompute itself
can wait up to about 126 cycles for an entry read while the pipeline is
full, which only delays the change. An edge applied
in the cycle of the result wins over it, per gate.

After a time step every running gate holds the state that the filters read
and waits for its restart job. The job takes the time, finds the position in
the oper cycle with the shared divider, moves the cycle start back by one
cycle when the position lies in the extension before a pending change, walks
the entries to the one that holds the position and computes its next edge.
The gate is then aligning. Its list takes the edges that passed during the
job through normal next-edge jobs, while the filters still read the held
state. The first cycle in which its next edge lies ahead of the raw sample
ends the restart, and the state of the current entry is registered for the
filters. With 64 running gates the restarts take about 18 us.

A gate without a running list whose change a step passes swaps in the cycle
of the step and restarts like a running gate. The oper parameters of a
swapped list move from the pending slot of the context to the oper slot in
the next job of the gate (next edge, restart or list change), which a
promote flag per gate marks.

The arithmetic of the control sequencer decodes its state from one flag per
state, registered from the next state, so that no state decode lies in
front of its adders.

The common gate list engine was not used. It keeps its state in registers
with no way to save and restore it, so it cannot be time-shared, and 64
copies of it at 16 entries synthesize to about 620,000 cells.

2 Behavior Decided Here
=======================

The interface specification leaves the points below open. They were decided
as a user of such a bridge expects.

.. table:: Decisions

   ===  ====================================================================
   No.  Decision
   ===  ====================================================================
   1    A frame counts as matching at START. Its END is checked (SDU, meter)
        when it matched at START, with the filter row read at START.
   2    A frame dropped by an earlier stage keeps that drop code and counts
        only as matching.
   3    A yellow frame dropped by DROP_YELLOW counts in RED_DROP with drop
        code DROP_RED. It takes excess tokens like any yellow frame.
   4    RED_STATE turns frames red only while MARK_ALL_RED is set.
   5    A FILTER_CFG write that clears the blocked flag in the cycle in which
        an END sets it takes effect after that END.
   6    A disabled stream gate is open without IPV, but its list keeps
        running. SG_STATUS shows the state that frames see.
   7    SG_CTRL writes without CONFIG_CHANGE are accepted while a change is
        pending. The other admin registers and entries are frozen.
   8    The cycle before the change is extended by the oper list's
        extension (OperCycleTimeExtension), as for the port lists. A change
        that falls exactly on a cycle end swaps there.
   9    After a change the new oper list is copied into the admin bank.
   10   SG_CHANGE_LO and SG_CHANGE_HI keep the last change time after the
        swap.
   11   An oversize END blocks its filter by the BLOCK_OVERSIZE of the row
        read at START, so clearing BLOCK_OVERSIZE and the blocked flag while
        an oversize frame is in progress leaves the filter blocked.
   ===  ====================================================================

3 Verification
==============

The unit testbench dv/unit/psfp/tb_psfp.sv drives events and register
accesses and compares every output event, field by field, with a reference
model written from the specification: a filter model, a MEF 10.3 bandwidth
profile meter in exact integer arithmetic, and a stream gate model that
computes the state of each list from the time, including pending changes
and extended cycles, whose entries run past the nominal cycle end. A gate is
not sampled within 8 ns of an edge, nor while it restarts after a time step,
except in the first 120 ns of the restart, where it must hold the state it
had. Counters are read through the registers
and compared with the model. Every test runs on fixed seeds under a cycle
watchdog.

.. table:: Tests

   =====================  =================================================
   Test                   Checks
   =====================  =================================================
   passthrough            unconfigured handles and frames without a handle
                          leave unchanged, back to back and sparse
   registers              unmapped offsets and read-only writes answer
                          SLVERR, field masks, blocked written as 1
   oversize               SDU limit with and without blocking, clearing the
                          blocked flag
   back to back           one filter and one meter, then two filters on one
                          meter, at one event per cycle
   one stream             an oversize END blocking the START right behind
                          it, two ENDs on one meter in consecutive cycles,
                          an SDU drop taking no tokens from the next END,
                          an END two cycles behind its START, two ENDs on
                          a meter of one frame 1 to 8 cycles apart, with
                          counts worked out by hand
   meter profiles         eleven profiles (rates 0 to 2^32 - 1, bursts 0 to
                          16 MB) in all eight combinations of coupling,
                          color mode and DROP_YELLOW, MARK_ALL_RED, RED_STATE
                          read-back and clear
   random filters         24 random filters on 12 random meters per round
   reads under traffic    counter and meter reads wait for the datapath and
                          never go backwards
   meter change           one filter's meter and filter rewritten while two
                          other filters run on
   gate registers         reset values, refused changes, read-back
   gates                  closed and open entries, IPV onto START and END,
                          admin state before the change, frozen registers,
                          change interrupt, a swap under traffic, time steps
                          forward, back and before the list base
   gate changes           extended and shortened cycles at a change, and
                          an extended cycle that runs two entries past its
                          nominal end
   many gates             64 random lists and a time step
   reset                  reset in mid-traffic, a read waiting through
                          initialization, reset values
   refill saturation      a refill of exactly 2^48, caught only by the
                          saturation
   counter wrap           elapsed time across the wrap of the low half of
                          the cycle counter
   =====================  =================================================

A second testbench, dv/unit/psfp/tb_sgate_edges.sv, checks the edge timing
at the interval limit. All 64 gates start lists of 500 ns entries from the
same base, gate 0 with one long entry. While gates 1 to 63 switch together
every 500 ns, their second lists are written and committed, and gate 0
takes its list again so that its copy runs among their edges. Ten cycles
later the 63 gates change to lists of 16 entries of 500 ns with the states
inverted and switch together again at each entry, and the 63 copies after
that change run among their edges. Every wait of the testbench is filled
with register reads of list entries, cycle times and change times of random
gates. In every cycle the state of every gate must equal a list model at the
sample of the cycle before, so an edge shown in any other cycle fails.

A third testbench, dv/unit/psfp/tb_sgate_restart.sv, takes all 64 gates
through five time steps: forward, back, into the extension of a cycle before
a pending change, back before the list base, and a short one forward. Gates
0 to 3 run lists with two entries past the nominal cycle end and take a
second list at a change that extends the cycle before it, and the other
gates run random lists whose edges are at least 1,650 ns apart. In every
cycle a restarting gate must show the state it had in the cycle in which the
step is flagged,
a gate that has left its restart must follow the list model as in
tb_sgate_edges, and every gate must leave its restart within 30,000 cycles.
Gates 4 to 7 start their lists after the time that the first step jumps
over, so they swap and restart in that step.

A fourth testbench, dv/unit/psfp/tb_psfp_row.sv, writes MAX_SDU and
FILTER_CFG between the START and the END of a frame and expects the END to
be checked against the row of its START (decision 1 and 11).

A fifth testbench, dv/unit/psfp/tb_sgate_cut.sv, checks the refusal of
lists that their cycle end cuts. All 64 gates are given lists with a used
entry that starts inside the last 500 ns of the cycle: a last entry of 1 ns
(SG_CYCLE 501 ns, two entries of 500 ns), of 499 ns, the sixteenth entry
cut to 1 ns, and a second entry that starts 499 ns before the cycle end.
Every CONFIG_CHANGE must answer SLVERR and leave no change pending, as a
model of the rule computes from the prefix sums. The 64 gates then take
lists next to the limit (a last entry cut to exactly 500 ns, an entry that
starts at the cycle end, a refused interval beyond SG_LEN, and 16 entries
with the last cut to 500 ns), which must be accepted, and their states are
checked in every cycle against a list model as in tb_sgate_edges while
register reads fill the waits.

The results on the simulator are listed below. The stream gate rows were
run on the next-edge pipeline, each on seed 1 by its own make target, and
the tb_psfp and tb_psfp_row rows of seed 1 also. The other seeds were run by
make test on the side-by-side event pipeline before the next-edge pipeline.

.. table:: Results

   ===========================================  ===========================
   Run                                          Result
   ===========================================  ===========================
   tb_psfp, seeds 1 to 3                        pass
   tb_psfp_row, seeds 1 to 3                    pass
   tb_sgate_edges, seed 1                       pass, 13,139 switches and
                                                18,985 register reads
   tb_sgate_restart, seed 1                     pass, 320 restarts, the
                                                longest 6,342 cycles from
                                                the step
   tb_sgate_cut, seed 1                         pass, 64 refusals, 6,951
                                                switches, 16,991 register
                                                reads, longest accepted
                                                CONFIG_CHANGE 87 cycles
   ===========================================  ===========================

On the serial pipeline the testbench had also passed seeds 1 to 10, a random
start and Verilator seeds 1 to 3, with 98 % line coverage of the unit and 22
of 25 hand mutants killed. Two surviving mutants were equivalent (a compare
at a bucket boundary where both branches give the full bucket, and a job
priority). The third moved the restart walk by one at an exact entry
boundary, which a random time step hits with a chance of about one in the
entry length in ns. These runs have not been repeated.

4 Synthesis Trial
=================

Synthesis of rbt_psfp with the RAMs as black boxes, at the slow corner of
ASAP7 RVT cells and 2,083 ps, gave about 49,000 cells, 12,000 of them
registers. The trial was run on the serial event pipeline and has not been
repeated since the stages were rearranged. The worst path of rbt_psfp in the
full design is given by ``make synth``.

In ``make synth-unit UNIT=rbt_psfp`` the bucket loop, which now starts from
the stage register, misses the clock by 24 ps. The product sums of the
threshold stage miss by up to 89 ps, the sum of the partial products by
27 ps and the elapsed count after the stamp RAM by 17 ps. The read of the
one-bit red flag from the request port misses by 457 ps. That port is
constrained with 625 ps of outside delay, while in the design it is driven
straight by the event register of rbt_ingress, so the path there is shorter
by most of that delay. It has not been timed in the full design.
Carrying the sum of both buckets as a third loop value would make every
loop sum a two-operand one.
