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
   2      release slot registered, window read of a release given
   3      recovery state read by function, window read latched
   4      admitted event joins, older bypass candidates merged into the state
          word register, bypass match, generation counter read
   5      vector recovery and in-order decision on both candidate states,
          pick by the commit of stage 6, number, slot check of a release,
          counter read, descriptor read of a release given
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
when the function matches. Stages 7 and 8 and the RAM word are merged into
the register in stage 4. Whether stage 6 holds the newer state is known only
from its commit bit, which depends on the meter result of that cycle. Stage 5
therefore works the operation on both candidates side by side, the merged
register and the stage 6 state, and the match of stage 6 and its commit bit
pick the result at the end of the cycle. The loop from the stage 6 register
back to itself then holds one update and one pick, and the meter result
reaches only the pick. The event to the enqueue stage is built the same way.
Its drop code, numbers and held flag are formed in stage 6 for a passed and
for a red meter result, and the meter result picks one of the two just
before the output, because the metered event arrives late in the cycle and
its path to the enqueue stage passes through this unit.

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
written by every commit) in stage 0 and the window in stage 3. The view read
does not show the write of its own cycle, so it holds the commits of the
operations seven or more ahead. Stage 5 checks the slot against the
bypassed state instead of searching the 64-bit map, which keeps the search
out of the update loop. The slot must be held and no held slot may lie
between the release point and it. A release whose slot fails the check takes
no frame, commits nothing and goes back into the queue.

A release never enters stage 0 in the cycle after an operation of its own
function (known in stage 1 from the selection read), so in stage 5 it
always takes the merged word and never the stage 6 state. The copy of the
update that works on the stage 6 state has no release logic. A release
waits at most one more cycle for this, which no port can tell from the
release queue wait.

The window registers its inputs, so a release gives its read from stage 2
and the RAM latches it in stage 3. A park is given only in a cycle in which
no read is given, and otherwise waits in a park queue of five entries. The
read takes the youngest frame of its slot from the waiting parks and the
park of its stage 3 cycle. Reads come from operations four stages behind
the parks, so at most four parks wait. A held range never spans more than
2 x 32 - 1 numbers, so a slot is free whenever it is written. A frame whose
slot is still taken is discarded, which the event budget rules out.

Releases are driven by a queue of function numbers. A function enters the
queue when an operation leaves it with release work (a held frame at the
release point, or a flush), and a pending bit keeps it there at most once.
A release operation re-queues its function while work remains, so one
release of a function is in flight at a time. Releases enter stage 0 at
most every second cycle, and each gives the descriptor read of its frame to
the buffer from stage 5.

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

frer_pipeline.m models the side-by-side pipeline of section 1 cycle by
cycle for one recovery function with a history of 3 and IN_ORDER set. Two
paths, one per ingress port, carry copies of four numbers modulo 8 starting
at 6, so the numbers wrap. A copy may be lost, may be turned red by the
meter, and may enter in any cycle up to two numbers ahead of the other
path. An event of another stream can take the entry slot that a release is
waiting for, and hold and reset timeouts enter as operations of their own.

The model holds the stage registers, the state RAM with its read before
write, the state word registered in stage 4, the bypass of stages 6, 7 and
8 under the pass bit, the release view, the window with its registered
inputs, the park queue, and the release queue with its pending bit. The
entry puts events ahead of timeouts and timeouts ahead of releases, and
releases enter at most every second cycle and never in the cycle after an
operation of their function. These are the only stalls. A release checks
the slot from its view against the state as stage 5 does, and aborts when
the slot is not the first held one.

The checks are listed below. A state with no successor is reported as a
deadlock, and a run that ends with every path dry, the pipeline empty and
nothing held starts over.

.. table:: Pipeline model checks

   ==============================  ============================================
   Check                           Fails when
   ==============================  ============================================
   state                           the bypassed state in stage 5 differs from
                                   the state after every committed operation
   order                           a number leaves at or below the last one to
                                   leave, so also when a number leaves twice
   exactly once                    a held frame is not released once, or a
                                   run ends with frames held
   window                          a release reads an empty slot or another
                                   frame, a frame parks in a taken slot, a
                                   write lands on the edge of a read, or more
                                   than four parks wait
   release queue                   work is left with the function neither
                                   queued nor in flight, or the queue
                                   overflows
   ==============================  ============================================

Each check was shown to fail on a planted fault in a copy of the model.
Removing stage 8 from the bypass or letting a red frame into it fails the
state check at once, and giving window writes against a read in stage 3, as
the window did before it registered its inputs, fails the window check.
Removing the forwarding from the park of the read cycle changes nothing,
because a release of one function reads its slot at least seven cycles
after the park of its frame.

3.3 What the Models Leave Out
-----------------------------

Neither model has counters, tagless frames, generation or register access.
The message model runs the release stage one number per step, while the
design skips a run of missing numbers in one operation. The pipeline model
checks the pipeline against its own sequential algorithm, which the message
model and the unit testbench check against 802.1CB and the rules above.

The pipeline model has one function, so its park queue holds at most one
frame. Parks of one function meeting the reads of others are covered by
test_window_meet. At this size no release aborts. An abort needs a late
frame to park between the flush target and the first held frame, and then
a higher target. With history 3 a frame that late is either a duplicate or
behind a frame already held, unless an earlier flush is still running,
which takes more numbers than the model holds. test_release_abort covers
the abort with history 4.

START events are not modeled. A START, or an END whose frame the buffer
refused, is either a cycle that keeps a release out or a lost copy, and the
END spacing after a START of the same port only removes cycles. Timeouts
are due whenever they are armed in stage 5. The reset timeout enters only
when both paths have sent the same numbers, which is the deployment rule
that RESET_TIMEOUT exceeds the path skew. Each run starts with the function
in step at number 6, and TakeAny is reached through a reset timeout. When a
frame withdraws a reset and starts an overflow flush at once, the model
compares the overflow target with the withdrawn target (the highest number
passed plus one), where the design compares it with the target word of the
state before the reset.

Sizes were cut until each model runs within five minutes on two threads
(make model sets two). Per run the pipeline model has at most three lost
copies, one red copy, one event of another stream and one reset timeout,
and a hold timeout only once both paths are dry.

.. table:: Model runs (make model)

   =================  ==========  =======  =========
   Model              States      Time     Result
   =================  ==========  =======  =========
   frer_messages.m    16,377,891  219 s    no error
   frer_pipeline.m    2,063,457   74 s     no error
   =================  ==========  =======  =========

4 Counterexamples
=================

Each counterexample found by the message model changed a rule and became a
case of the unit testbench. The pipeline model of the side-by-side stages,
with the registered window and the release spacing, found none.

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
   test_release_abort      a late frame parked below the slot of a queued
                           release and a second overflow that lifts the
                           flush target, 1 to 7 cycles behind the first,
                           LOST and the held count by hand, and a count of
                           the aborted releases that must not be 0
   test_window_meet        a parking END of one function and a release of
                           another, 1 to 9 cycles apart
   test_red_silence        red frames for longer than RESET_TIMEOUT: one
                           reset, RESETS and PASSED by hand
   test_flush_race         frames meeting a running flush (rule 8), and
                           clearing IN_ORDER with frames held
   test_register_stall     a register read held back by a burst of 40
                           back-to-back events, answered after the burst
                           with the state of all of them
   test_random             four functions on two paths with drops,
                           duplicates, skew and tagless frames, across a
                           wrap, histories 2, 8, 16 and 32
   test_reset_in_traffic   reset with events in flight, and again with
                           held frames being released, then a register
                           access as soon as initialization ends, reset
                           values of the registers and counters, no stale
                           release, and a fresh run with TakeAny
   ======================  ===================================================

On the serial pipeline the testbench passed on seeds 1 to 10 under the
simulator, from a random initial state as well, and under Verilator, where
every line of rtl/frer was covered but the unreachable default of the
operation case. Removing the oldest forwarding register of the state bypass
made it fail. On the side-by-side pipeline it passes seeds 1 to 3 under the
simulator (make test with TEST_SEED), which were the only runs repeated.
test_release_abort aborts 20 releases in its 21 runs on each of these seeds.
The unit has no backpressure to test at the enqueue side, which takes every
event it presents. Its only stall, a register access waiting for a free
entry slot, is covered by test_register_stall.

6 Known Limits
==============

Synthesis of rbt_frer alone (``make synth-unit UNIT=rbt_frer``, ASAP7 RVT
cells at the slow corner, 30% of the period outside on every port) misses
the clock by about 140 ps. The state loop from the stage 6 register back to
itself holds one update and one pick and no longer starts from the meter
result, but three groups of paths still miss: the LOST counter update of
stage 6 (the count of unseen numbers and its add), the update from the
merged word, and the stage 6 loop. In each of them synthesis builds the
16-bit differences of the sequence numbers as ripple carry chains of about
900 ps. The worst path moved between these groups, by up to about 150 ps,
after small changes of the text. The layout has not been run.

The window takes 64 macros of 256 x 32 bits for 11-bit entries, because the
one-port wrapper picks its macro by area. A wider macro would save most of
them.

The unit adds no stages of its own to the event pipeline, which reaches the
enqueue stage in stage 6 with or without FRER.

A frame that arrives while a reset or overflow flush of its function is
still releasing frames is judged against the state of the flush (rules 8
and 9), which differs from a reset that completes at once. A flush takes
about six cycles per held frame.
