..
   ============================================================================
   frer.rst : replication and elimination, design and protocol models
   ============================================================================

########################################
Rebab-TSN Replication and Elimination
########################################

1 Design
========

rbt_frer works beside filtering and buffer admission in the event pipeline
(Microarchitecture, section 2.2). It takes the event register of the entry
arbiter in stage 0, the admitted event in stage 4 and the metered event in
stage 6, and delivers every event to the enqueue stage in stage 6. It takes
at most one event per cycle and never applies backpressure. Held frames
leave later as EVT_RELEASE events, in output cycles that carry no event.

Every piece of work passes the same pipeline as one operation. An incoming
event always takes the entry slot. In a cycle without an event, the slot
goes to a register access, then to a timeout found by the scanner, then to
a release. The operations of one function are therefore applied in pipeline
order, and a release can never overtake an event of its function.

The stages are listed below.

.. table:: Pipeline stages

   =====  ===================================================================
   Stage  Work
   =====  ===================================================================
   0      entry choice, FRER_SEL read by handle, release view read
   1      selection known
   2      release slot registered
   3      recovery state read by function, window read of a release
   4      admitted event joins, state word registered, bypass matches,
          generation counter read
   5      bypass, vector recovery, in-order decision, number, slot check of
          a release, counter read
   6      join register, then under the pass bit: state, counters, timer
          view, release view and generation counter written, release queue
          updated, park
   =====  ===================================================================

The state of a function is one word of the state RAM: configuration,
TakeAny, the highest number passed, the 32-bit history, the release point,
a 64-bit map of held numbers, the flush target and the timer stamps. The
word is registered before use, so the update in stage 5 starts from
flip-flops. The registered word cannot show the writes of the three
operations ahead of it, so stage 5 takes the state from stage 6, 7 or 8
when the function matches. The matches are compared in stage 4, so the
select also comes from flip-flops.

Recovery runs in stage 5 as if the frame had passed the meter, whose color
appears in the same cycle. An operation commits in stage 6 only when the
metered event of that stage is not red and a release did not abort. Every
write of the operation waits for that bit, and an operation that does not
commit drops out of the bypass, so the next operation takes the state from
further back. The seven counters of a function live in a RAM of their own,
read in stage 5 and updated in stage 6, with one forwarding register. The
generation counter is read in stage 4, takes the updates of stages 6 and 7
by bypass, and is written in stage 6.

Held frame identifiers are parked in a one-port window RAM of 64 slots per
function, indexed by the number modulo 64. A held END parks its frame in
stage 6. A release must have its frame in a register by stage 5, so it reads
its slot from a release view (the next slot to release of each function,
written by every commit) in stage 0 and the window in stage 3. Stage 5
recomputes the slot from the bypassed state, and a release whose slot
moved takes no frame, commits nothing and goes back into the queue. When a
release read and a park meet, the read goes first and the park waits in a
park queue of four entries, which the read also searches. A held range
never spans more than 2 x 32 - 1 numbers, so a slot is free whenever it is
written. A frame whose slot is still taken is discarded, which the event
budget rules out.

Releases are driven by a queue of function numbers. A function enters the
queue when an operation leaves it with release work (a held frame at the
release point, or a flush), and a pending bit keeps it there at most once.
A release operation re-queues its function while work remains, so one
release of a function is in flight at a time.

A scanner reads a timer view of one function per cycle and raises a request
when a reset or hold timeout has expired. The request is checked again
against the current state in stage 5, so a stale view does no harm. A
timeout fires once the microsecond count since the stamp exceeds the
setting, between the setting and the setting plus 2 us later. Stamps have
17 bits, so that a setting of 65,535 us can still expire.

2 Recovery Rules
================

Recovery follows the vector algorithm of IEEE 802.1CB-2017, clause 7.4.3.4.
The rules below were decided where the interface specification leaves a
choice.

.. table:: Decisions

   ==  ======================================================================
   #   Rule
   ==  ======================================================================
   1   The frame taken by TakeAny marks every number of the history below
       it as seen. Late copies of older numbers are discarded as duplicates
       and are not counted as lost.
   2   A frame without an R-TAG counts as TAGLESS only. It passes at once,
       touches no state and does not restart the reset timer.
   3   PASSED counts frames that pass or are held. A frame passed by the
       vector algorithm but behind the release point counts as DISCARDED.
   4   Without IN_ORDER, LOST counts numbers that leave the history unseen.
       With IN_ORDER, LOST counts numbers that the release stage gives up.
   5   The reset timer runs only while TakeAny is clear and restarts on every
       passed or held frame. A reset fires once per silence. RESETS counts
       timeouts and writes of RCV_CFG, and only timeouts raise the interrupt.
   6   A passed frame that is the history length or more ahead of the
       release point makes the release stage give up the numbers that would
       fall out of the history.
   7   A hold timeout gives up every missing number up to the highest one
       passed. The hold timer starts when the first frame is held and again
       when a flush ends with frames still held. HOLD_TIMEOUT 0 means no
       hold timeout.
   8   While a flush runs, a frame below its target is discarded, because
       its number has been given up. A frame at or above the target is held
       and leaves behind the flushed frames.
   9   A reset of a function that holds frames waits until they have left.
       A frame that passes the old state in that time withdraws the reset,
       because the stream has resumed with its numbering.
   10  A handle with both functions numbers frames at their end in arrival
       order, so held frames may leave with generated numbers out of order.
   11  A write of RCV_CFG that clears IN_ORDER resets the function. Held
       frames leave first, and the in-order rules apply until none is held.
   ==  ======================================================================

3 Protocol Models
=================

Two Murphi models in dv/model cover the protocol. make model compiles them
with rumur and runs them.

3.1 Message Model
-----------------

frer_messages.m has a talker that sends ten frames with numbers modulo 8,
so the numbers wrap. Each frame is copied onto two paths of depth two, and
a copy may be dropped at the talker. One copy may be duplicated in a run.
The paths keep their own order and are interleaved freely, which delays one
against the other. The listener runs vector recovery with a history of 3,
TakeAny, the release stage with its flush, a hold timeout and a reset
timeout, the last two as events that may happen at any time.

The model checks that no frame is delivered twice, that frames leave in
order, that a discarded frame was delivered, held or given up, and that at
the end of a run every frame that arrived was delivered or given up.
Deadlock detection is on, and a complete run starts over.

The model assumes what a deployment must ensure. The skew between the paths
stays within the history length minus one frames. The talker never runs
half the number space ahead of the last number passed. The reset timeout
fires only while no frame is in flight, so it must exceed the path skew.
With ANY_RESET set true the model shows why (counterexample 3 below).

3.2 Pipeline Model
------------------

frer_pipeline.m models the pipeline cycle by cycle with two functions, a
history of 2, a window of 4 slots, numbers modulo 8 and four operations per
run. It holds the state RAM with its read-before-write behavior, the
registered state word, the window RAM, the stages from the read to the last
forwarding copy, the three forwarding registers, the release queue and the
pending bits. A reference state per function applies each operation in
order. The model checks that the bypassed state equals the reference state
in the update stage, that every released frame equals the reference one,
that the release queue never overflows, that a function with release work
is pending or in flight, and that a drained pipeline leaves no work behind.
Removing the oldest forwarding register makes it fail at once, and so does
the unit testbench. The model reads and writes the window one stage earlier
than the design does. Both accesses moved together, so their order is the
same.

3.3 What the Models Leave Out
-----------------------------

Neither model has counters, tagless frames, generation or register reads.
The pipeline model keeps the serial pipeline, with the read two stages
ahead of the update and three forwarding copies, which the side-by-side
pipeline keeps as well. It has no pass bit of the meter, no release view
with its slot check and no park queue.
The message model runs the release stage one number per step, while the
design skips a run of missing numbers in one operation. The pipeline model
checks that the design matches its own sequential algorithm, not that the
algorithm is right, which the message model and the unit testbench cover.
Sizes are cut so that each model runs within five minutes on two threads of
a loaded machine.

.. table:: Model runs

   =================  =========  =============
   Model              States     Time, 2 threads
   =================  =========  =============
   frer_messages.m    16.4 M     160 s
   frer_pipeline.m    5.7 M      75 s
   =================  =========  =============

4 Counterexamples
=================

Each counterexample found by the models changed a rule and became a case
of the unit testbench.

.. table:: Counterexamples

   =  ==========================================  ===========================  ======================
   #  Case                                        Change                       Unit test
   =  ==========================================  ===========================  ======================
   1  TakeAny takes 2, then the slower path       rule 1, and with IN_ORDER    test_take_any
      delivers 1, which leaves after 2            the frame is discarded
   2  A reset waits for held frames, frame 5      rule 9                       test_reset_with_held
      passes and is held, the reset then
      completes and TakeAny takes the second
      copy of 5
   3  The reset timeout fires while the second    none: RESET_TIMEOUT must     test_short_reset
      copy of a frame is in flight, and TakeAny   exceed the path skew
      delivers it again
   4  A number lost on both paths leaves later    rule 7, and with both        test_hold_timeout
      frames held with nothing to release them    timeouts 0 they wait for a
                                                  frame beyond the history
   5  HISTORY or more numbers lost on both        rogue as in 802.1CB, the     test_rogue
      paths make every later frame rogue          reset timeout recovers
   =  ==========================================  ===========================  ======================

5 Unit Testbench
================

tb_frer in dv/unit/frer has its own reference recovery function written
from 802.1CB and the rules above. The reference releases at once, so only
the order of deliveries per function is compared, and tagless frames may
leave anywhere among them. Each event is presented at stage 0, again as
the admitted event at stage 4 and again as the metered event at stage 6,
where a DROP_RED of an END first shows. Output fields are compared exactly
at the fixed latency. Counters are read back through the registers.

.. table:: Unit tests

   ======================  ===================================================
   Test                    Content
   ======================  ===================================================
   test_registers          reset values, SLVERR cases, FRER_SEL, GEN_SEQ
   test_sel_lookup         o_sel_recovery one cycle after i_sel_valid
   test_pass_through       random events without functions
   test_generation         numbering at the end and at the start of a cut
                           frame, wrap past 65,535, back-to-back events
   test_take_any           counterexample 1, with and without IN_ORDER
   test_reset_timeout      timer, interrupt, TakeAny after the timeout
   test_short_reset        counterexample 3
   test_hold_timeout       held frames released in order, LOST, late frame
   test_reset_with_held    counterexample 2, and a reset cancelled by frames
                           that arrive while it releases held frames
   test_rogue              counterexample 5
   test_back_to_back       one function on every cycle
   test_one_stream         both copies of a number one cycle apart, frames
                           dropped before recovery (DROP_RED, DROP_NOROOM)
                           between them taking no number, a cut START and
                           store-and-forward ENDs of one generation function
                           across the wrap, expected values by hand
   test_release_race       an overflow flush against the END at its target,
                           1 to 9 cycles apart, LOST by hand
   test_window_meet        a parking END of one function and a release of
                           another, 1 to 9 cycles apart
   test_red_silence        red frames for longer than RESET_TIMEOUT: one
                           reset, RESETS and PASSED by hand
   test_flush_race         frames meeting a running flush (rule 8), and
                           clearing IN_ORDER with frames held
   test_random             four functions on two paths with drops,
                           duplicates, skew and tagless frames, across a
                           wrap, histories 2, 8, 16 and 32
   reset in traffic        reset with events in flight, then a register
                           access as soon as initialization ends
   ======================  ===================================================

On the serial pipeline the testbench passed on seeds 1 to 10 under the
simulator, from a random initial state as well, and under Verilator, where
every line of rtl/frer was covered but the unreachable default of the
operation case. Removing the oldest forwarding register of the state bypass
made it fail. On the side-by-side pipeline it passes seeds 1 to 3 under the
simulator (make test with TEST_SEED), which were the only runs repeated. No
test reaches the abort of a release whose slot moved (about 1,400 releases
on seed 1, none aborted).

6 Known Limits
==============

The figures below come from the serial pipeline. A synthesis trial, run by hand, of rbt_frer alone with the ASAP7 RAM views, RVT cells at
the slow corner and 30% of the period outside on every port gave about
40,800 cells, 9,800 of them registers. The longest register path is the
state update, then in stage 3 (from the bypass select to the state register),
which the estimate of the layout meets with about 50 ps to spare. In the
side-by-side pipeline the update runs in stage 5 and its bypass select has
one more AND with the registered pass bit. The only
failing paths in the netlist are the window enables and addresses, each one
net to the 64 window macros, which synthesis leaves unbuffered. The layout
has not been run.

The window takes 64 macros of 256 x 32 bits for 11-bit entries, because the
one-port wrapper picks its macro by area. A wider macro would save most of
them.

The unit adds no stages of its own to the event pipeline, which reaches the
enqueue stage in stage 6 with or without FRER.

A frame that arrives while a reset or overflow flush of its function is
still releasing frames is judged against the state of the flush (rules 8
and 9), which differs from a reset that completes at once. A flush takes
about six cycles per held frame.
