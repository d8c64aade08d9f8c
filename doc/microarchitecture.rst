..
   ============================================================================
   microarchitecture.rst : units and the contracts between them
   ============================================================================

########################################
Rebab-TSN Microarchitecture
########################################

1 Units
=======

The bridge is built from eight units joined in rbt_top. Shared widths and
formats are defined in rbt_pkg.

.. table:: Units

   ===========  ==============================================================
   Unit         Job
   ===========  ==============================================================
   rbt_ingress  port parsers, tag removal, 64 to 128-bit packing, stream
                table, event entry arbiter, receive counters
   rbt_psfp     stream filters, stream gates, flow meters, filter counters
   rbt_buffer   write FIFOs, cell store, free list, descriptors, admission,
                queues and head cache, egress readers
   rbt_frer     sequence generation, vector recovery, in-order release
   rbt_sched    time base, port gate lists, list analyzer, guard band,
                shapers, transmission selection
   rbt_edit     header rebuild, 128 to 64-bit conversion, transmit counters
   rbt_admit    admission queue, bound arithmetic, reservation table
   rbt_regs     AXI4-Lite slave, window decode, global registers, interrupt
   ===========  ==============================================================

2 Frame Path
============

2.1 Receive Words
-----------------

Each parser removes the tags of its frame, packs the stored bytes into
128-bit words from byte 0 and pushes them into the write FIFO of its port in
rbt_buffer (wr_word_t). A word is pushed only while i_wr_ready is high, and
the parser stalls its receive port otherwise. Every frame that pushes a word
produces exactly one START event and then exactly one END event, and the
words and events of a port stay in frame order. A frame that ends before its
header is complete (a runt) produces START and END together, with the END
marked DROP_RX_ERR.

2.2 Event Pipeline
------------------

Events leave the entry arbiter of rbt_ingress in the event register, which
is stage 0 of the event pipeline. rbt_psfp, the admission stage of
rbt_buffer and rbt_frer work side by side on the same event, each reading
its own per-stream state from the handle in stage 0, and every event
reaches the enqueue stage of rbt_buffer exactly six cycles later. The
pipeline takes one event per cycle with no backpressure, and events leave
in the order in which they entered, so the events of one port keep their
order. The entry arbiter serves START events of express frames first.

The event record passes from unit to unit with the stage. rbt_psfp holds it
in stages 0 to 2, the admission stage in stages 2 to 4 and rbt_frer in
stages 4 to 6. In the build without FRER, rbt_evt_join holds stages 4 to 6
and performs the stage 5 join described below. The stages are listed in the
table below.

.. table:: Event pipeline stages

   =====  ======================================  ======================================
   Stage  START                                   END
   =====  ======================================  ======================================
   0      filter row, blocked flag, FRER_SEL and  FRER_SEL read by handle, frame record
          admitted ports read by handle           of the port read, SDU check, meter
                                                  request, in-flight stamp search
   1      blocked flag with forwarding, gate      drop = DROP_FILTER or DROP_SDU, class
          state, drop = DROP_FILTER or class by   by IPV, meter buckets and stamp,
          IPV, frame record of the port written   elapsed cycles
   2      demotion, queue classes, copies per     blocked flag write, partial products,
          class, cut-through conditions           FRER_SEL registered
   3      room check, first cell, cut-through,    refills, admission record read,
          admission record of the port written    drop = DROP_NOROOM, recovery state
                                                  read
   4      generation counter read                 thresholds, recovery state word,
                                                  bypass matches, generation counter
                                                  read
   5      number taken for a cut frame            bucket loop and color, vector
                                                  recovery and in-order decision,
                                                  number taken
   6      join register, enqueue stage input      join register, enqueue stage input,
                                                  every recovery side effect written
   =====  ======================================  ======================================

The meter engine keeps the stages it has on its own (search and request,
elapsed cycles, partial products, refills, thresholds, loop). It is
requested in stage 0, so the bucket loop of stage 5 gives the color of an
END. In the same cycle rbt_frer applies vector recovery to the END as if it
had passed the meter. Stage 6 is the join register. It holds the event, the
color and the recovery verdict side by side, and the drop code, DEI and held
flag presented to the enqueue stage are formed from these registers by two
gate levels, so neither the bucket loop nor the recovery update drives more
than a register. A number is taken only by a cut START that was admitted or
by an END that passes every check, recovery included.

The START of a cut-through frame spends the cycles below from the event
register to a valid queue head. The last step belongs to the enqueue path
of rbt_buffer (section 2.4).

.. table:: Cut-through START by step

   =============================================  ======
   Step                                           Cycles
   =============================================  ======
   lookups by handle (stage 0)                    1
   filter, gate and IPV (stage 1)                 1
   demotion and cut-through conditions (stage 2)  1
   room check, first cell, cut-through (stage 3)  1
   admission result, counter read (stage 4)       1
   number and join (stage 5)                      1
   enqueue to valid head                          4
   total                                          10
   =============================================  ======

The decisions of one event are made at fixed stages, so a later stage sees
every earlier drop in the event record. A START drop is recorded per port
and given to the END of the same frame as listed below, so that the END is
dropped with the same code and is neither metered with tokens, recovered
nor numbered.

.. table:: Per-port frame records

   ==========  =====================================  =======  =======
   Unit        Record                                 Written  Read at
                                                      at       END
   ==========  =====================================  =======  =======
   rbt_psfp    matched, dropped, IPV, meter used,     1        0
               meter, MAX_SDU, BLOCK_OVERSIZE
   admission   admitted, cut, first cell, copy mask   3        3
   rbt_frer    number of a cut frame                  5        5
   ==========  =====================================  =======  =======

An END reads the meter fields of its record in stage 0, one stage before the
START of its frame writes them. The entry arbiter therefore never issues the
END of a port in the cycle right after the START of that port, and issues
the event of another port, or none, in that cycle. This delays only the END.

2.2.1 Drops After Admission
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A frame that was admitted at START can still be dropped at END by a receive
error, the SDU check, the meter or recovery. The code is in the stage 6
event, and the enqueue stage frees the cells of a store-and-forward frame or
aborts every copy of a cut frame. Such a frame has taken no number, unless it
was cut through, and recovery state is untouched unless recovery itself
discarded it. A frame dropped by the SDU check or refused by the buffer is
still metered without tokens, and a frame refused by the buffer still takes
tokens when it passes the SDU check, as in the serial order of filtering,
admission and recovery.

2.2.2 Per-Stream Forwarding
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every piece of per-stream state is read and written at the same stages by
every event kind, so two events of one stream meet only in the forwarding
listed below. The read stage is the one in which the RAM is addressed. Each
row lets an event see the writes of the events ahead of it that the RAM does
not yet show.

.. table:: Forwarding between events of one stream

   =====================  ====  =====  ========================================
   State                  Read  Write  Forwarding
   =====================  ====  =====  ========================================
   blocked flag           0     2      the two writes in flight, compared in
                                       stage 1
   meter buckets, stamp   0     6      in-flight stamp search in stage 0 over
                                       stages 1 to 6, the write of stage 6
                                       included, write-back of each cycle into
                                       stages 1 to 6, so the loop starts from
                                       flip-flops
   filter counters        5     7      two forwarding registers
   recovery state         3     6      states of stages 6, 7 and 8, matched in
                                       stage 4
   generation counter     4     6      counters of stages 6 and 7
   recovery counters      5     6      one forwarding register, loaded only
                                       by a committed operation
   class usage            3     4      charges of the last four decisions
                                       taken off the room, as before
   =====================  ====  =====  ========================================

An operation commits in stage 6 only when its event passed the meter, which
the join register holds. Every side effect of recovery is written from
stage 6 under that bit: the state word, the recovery counters and their
forwarding register, the timer view used by the scanner, the release queue
and its pending bit, the release view and the window park. An operation
that does not commit is left out of the bypass matches of the operations
behind it, which then take the state from further back, so the bypass needs
no copy of the state an operation started from. The generation counter is
forwarded the same way with the registered take bit. A red END therefore
changes no recovery state, restamps no timer and counts nothing in rbt_frer.

2.2.3 Recovery Operations
^^^^^^^^^^^^^^^^^^^^^^^^^

Register accesses, timeouts and releases of rbt_frer enter stage 0 in cycles
that carry no event, and pass stages 0 to 6 like events, so a release never
overtakes an event of its function. The frame of a release must be in a
register by stage 5, earlier than the state word allows, so the release
reads its slot in stage 0 from a release view (one slot number per function,
written by every write-back of recovery state) and reads the window at that
slot in stage 3. The EVT_RELEASE leaves in its own slot at stage 6. Every
release gives the descriptor read of its frame to rbt_buffer from stage 5
(o_rel_rd_valid, o_rel_rd_frame), one cycle before its event, and a release
that takes no frame leaves the word unused. Releases enter stage 0 at most
every second cycle, so that a reader lookup waits at most one cycle behind
them.

Stage 5 does not search the held map. It checks the slot from the view
against the bypassed state: the slot must be held, and no held slot may lie
between the release point and it. When the check fails, an operation of the
same function ahead of the release has moved the release point or the held
map, and the release takes no frame, changes no state, gives up no missing
number and queues its function again. With nothing held the check passes,
and the release only gives up numbers up to a flush target. An operation ahead cannot park a frame in the
chosen slot, because that slot holds the frame to be released, and only one
release of a function is in flight. The view read in stage 0 does not show
the write-back of its own cycle, so the operations one to six ahead of a
release are the ones that can move its slot.

The window keeps one port, and it registers its inputs per macro row
(section 4.2). A release gives its read from stage 2 and the RAM latches it
in stage 3. A park is given in stage 6 only when no read is given in the
same cycle, and otherwise waits in a park queue of five entries that writes
in the first cycle without a read. A read compares its slot with the
waiting parks and the park of its stage 3 cycle, which are exactly the
writes that the RAM does not yet hold, and takes the youngest match. Reads
are given by operations that entered four cycles after the parks they meet,
and at most one operation enters per cycle, so at most four parks ever wait
(four parking ENDs followed by four releases), which an assertion checks. Holding a release back while a park could meet it was
tried first and starved the releases of a busy function until its held
range passed 64 numbers.

2.2.4 Stream Table Flips
^^^^^^^^^^^^^^^^^^^^^^^^

The handle of an event is fixed by its lookup. A flip during the pipeline
changes no event in flight, and the END of a frame carries the handle of its
START. The filter row, the admitted ports and the cut-through choice are
taken once, at START. FRER_SEL is read by both events, so a commit between
the START and the END of a frame can give the END another recovery or
generation function. An END of a cut frame never enters recovery, and its
number is the one taken at START.

2.3 Buffer Admission
--------------------

The admission stage registers the stage 1 event of rbt_psfp, with the class
that filtering gave it, together with the answers of two lookups that
rbt_top raises from the event register for every START in stage 0: the
recovery bit of FRER_SEL (rbt_frer) and the admitted ports (rbt_admit).
Both answer one cycle later. In stage 2 it decides demotion, the queue class and the
copy count per class, and the cut-through conditions from i_express_map,
i_chan_idle and the queue state. In stage 3 it checks the class limits,
allocates the first cell, which is the frame identifier, decides
cut-through, and writes the admission record of the port. The result is
registered in stage 4. An END reads the record in stage 3 and takes the
first cell, the cut flag, the copy mask and DROP_NOROOM from it. The END of
a frame without cells leaves with DROP_NOROOM even when it carries a receive
error, SDU or meter code, or with DROP_FILTER when filtering dropped it, so
that the enqueue stage never returns a hold that was not taken. A frame
dropped by filtering at START is not admitted, and a frame that the buffer
refuses is marked DROP_NOROOM before recovery, so it never reaches recovery
and never takes a number.

The copies lost to a refusal are rebuilt in stage 4 from the registered event
(its whole mask when it carries DROP_NOROOM, otherwise the copies of its
refused classes) with their queue classes, and the register block adds them
to the 64 queue drop counters at the end of that cycle. The decision logic
of stage 3 drives no new load for this.

2.4 Queues and Readers
----------------------

The head cache gives rbt_sched one head_t per queue (8 x port + class). The
scheduler dequeues by pulsing i_deq_valid[ch] with a class while
o_rd_busy[ch] is low and the head of that queue is valid. From the next cycle
the head is invalid until the following frame is loaded, and o_rd_busy[ch]
is high until the reader has fetched the last line of the frame, or for a
cut-through copy until its last word has gone to the editor. Channel ch
below 8 is the express channel of port ch, and channel ch from 8 up is the
preemptable channel of port ch - 8. Only one channel dequeues a given queue in
a cycle.

For a cut-through copy discarded without a beat, o_rd_busy[ch] falls once
the release has taken the copy. Its o_cut_drop[ch] is not tied to that cycle,
because the pulse follows the abort word through the line FIFO.

When i_deq_discard[ch] is high with i_deq_valid[ch], the head copy is
discarded. The reader then asks for no descriptor and no line and passes
nothing to the editor, but hands the copy to the release at once, which
frees its node and its reference to the cells as for a sent copy. Its
o_rd_busy[ch] is high from the next cycle until the release has taken the
copy, and the words of an earlier copy that the reader still passes to the
editor are not disturbed.

The guard band takes the open time left from the entry and cycle ends of the
engine (section 3.4). From the approval of a list change until the swap or
a refusal, it also takes the change time and caps the open time at the
change time plus the lead of the new list, whichever cycle of the running
list the change time lies in. While o_computing is high the change time is
not yet known, and the cap is taken from the current time. While a change is
pending, a cycle end that is not the swap adds the open time after the last
entry of the cycle from the analyzer in place of the lead. That value is 0
when an entry that begins past the nominal cycle end closes the class, and
such an entry runs when the change extends the cycle. A cycle end that turns
into the swap settles the guard like an entry start, because the current
entry is then set up again for the extended cycle. Each cap is compared with
the entry and cycle paths by a sum of four terms, so stage 3 keeps the depth
of one adder and a compare.

The guard band needs the wire time of a head five cycles before its result
is valid. A stored head is timed at its length and tags. An empty queue and a
cut-through head are timed at QMAX_SDU of the class with both tags, which
depends on configuration alone, so the result for a cut-through head is
ready before the head arrives. The queue node of a cut-through frame holds
its ingress port, and the head cache follows the writer progress of that
port. Once the frame has ended good with every line written, the head shows
ended with the stored length, and once it has ended with a drop, ended with
length 0. The scheduler then times the head as a stored one, unless the
length is above QMAX_SDU of the class. A head takes part once five cycles
have passed since the last change of what its wire time is computed from
(the head turning valid or invalid while timed at its length, a cut-through
head becoming timed at its length, QMAX_SDU, UNTAG_EN, UNTAG_VID or
EXPRESS_MAP). No head is taken while the guard result is being recomputed
for another reason. The table gives those windows.

.. table:: Guard invalidation windows

   ==========================================  ==================================
   Event                                       Heads held
   ==========================================  ==================================
   gate entry start, list swap, time step,     every class of the port, in the
   list restart, GATE_ENABLE set               cycle of the event and 11 after,
                                               while GATE_ENABLE is set
   dequeue on the express channel              every class, 2 cycles after the
                                               dequeue
   dequeue on the preemptable channel          preemptable classes, 2 cycles
                                               after the dequeue
   list change approved (o_computing rises)    every class, 4 cycles after it
                                               rises, while GATE_ENABLE is set
   ==========================================  ==================================

The dequeue latencies below follow from these rules. They hold on an idle
channel with no event of the table in the window.

.. table:: Head to dequeue

   ===========================================  ======================
   Head                                         i_deq_valid after the
                                                head turns valid
   ===========================================  ======================
   cut-through head into an empty queue         1 cycle
   stored head                                  6 cycles
   stored head above QMAX_SDU, discarded        6 cycles
   ===========================================  ======================

Each channel keeps a wire occupancy in units of 1/60 ns. A dequeue adds the
wire time of the head, counted from 64 ns after the dequeue or from the end
of the frame before, and the occupancy falls by one cycle per cycle. The next
frame is dequeued once the occupancy is at most 64 ns plus 50 ns.

Each channel also counts its frames in flight. A dequeue that sends adds one
in the cycle after it, and the count falls by one for each o_tx_done[ch] of
rbt_edit and for each o_cut_drop[ch] of the reader. The editor gives a done
for every frame whose last beat leaves, an aborted copy among them, but none
for a cut-through copy that the reader discards without a beat, so that copy
is ended by o_cut_drop[ch] alone. Both pulses come from registers and join
the count at the same depth. A reset clears the count with the readers and
the editor. o_chan_idle[ch] is high while the count is 0, no dequeue is in
its first cycle, no cut-through copy waits for its first beat and the
occupancy is at most 64 ns plus 50 ns.

A stored head longer than QMAX_SDU of its class is flagged from the head
record and QMAX_SDU one cycle after it turns valid, and the flag is used
once the head has aged as above, so a change of either is covered. Such a
head keeps its place in the strict priority order of its channel and holds
back the lower classes, but it waits for no gate, guard band, credit or
occupancy. It is dequeued with o_deq_discard[ch] once the reader is free and
no higher class of the channel is eligible or being checked. The discard adds nothing to the occupancy, to the frames counted
for o_chan_idle or to a shaper, and a shaper does not take it as a dequeue
of its channel. The decision is taken once, at the dequeue, so a later
QMAX_SDU write cannot split it. SDU_DROPS of the port counts the discard two
cycles after the dequeue.

A cut-through copy is charged at its class limit with both tags. The reader
passes a length to the scheduler (o_cut_len_valid, o_cut_len) once per copy,
at the first of these: the frame has ended good with every line written (its
stored length), the frame has ended with a drop after its last line was read
(its stored length), or the copy stops in ST_READ on a drop or at QMAX_SDU
(32 bytes per line read, plus the 16-byte abort word unless a held upper
word ends the copy, which gives 16 for a copy discarded without a beat). It pulses o_cut_started
when the first word of the copy is taken by the editor or the copy is
discarded. A copy discarded without a beat also pulses o_cut_drop in the
next cycle, once its abort word reaches the head of the line FIFO, because
the editor sees nothing of it and gives no transmit done. Its charge stays
in the occupancy. The scheduler computes the true wire time from the length and the
tags of the copy and, within six cycles, subtracts the charge minus the true
wire time from the occupancy. Until the copy has started, the occupancy
does not fall below the wire time of the copy and the channel takes no other
frame, because the occupancy bounds the wire only from the first beat. A
length above the charge leaves the charge in place.

A credit-based shaper whose class was dequeued as a cut-through copy keeps
the charge as its send time. It takes the true wire time in the cycle in
which it reaches the channel, and the difference comes off the send time
that is left in the next cycle, also when another class of the channel is
dequeued in that cycle. The
shaper owns the correction only until the next dequeue on its channel. A
correction that would take the send time below zero ends it at zero, which
leaves the credit lower than a stored frame would and never lets the class
run ahead of its slope.

.. table:: Reader ports toward the scheduler

   ================  ===  ======  ==========================================
   Signal            Dir  Width   Meaning
   ================  ===  ======  ==========================================
   o_cut_len_valid   out  16      the length of the copy of channel ch is
                                  known, once per copy
   o_cut_len         out  16x11   stored length, or bytes let go by a copy
                                  that stops, in bytes, without tags
   o_cut_started     out  16      first word of a cut-through copy taken by
                                  the editor, or the copy discarded
   o_cut_drop        out  16      registered, the cut-through copy was
                                  discarded without a beat, once per copy
   i_deq_discard     in   16      the copy dequeued with i_deq_valid is
                                  discarded without a word
   ================  ===  ======  ==========================================

A reader passes rd_word_t words to rbt_edit, the first with the descriptor
and the last with the byte count and the abort flag. A store-and-forward
frame is delivered at least as fast as its egress rate once started. It is
offered to the editor once three lines are in the line FIFO of a 1 Gb/s
channel, or four (the whole FIFO) on a 10 Gb/s channel, or once the whole
frame is in. When no other reader and no enqueue compete, the first word of
a stored frame is offered within 13 cycles of its dequeue on a 1 Gb/s
channel and 15 on a 10 Gb/s channel, one cycle more behind a release read,
because a reader asks for its descriptor only in the cycle of the dequeue
and the answer comes two cycles after the grant. A
cut-through reader never passes the progress published by the writer of its
frame and passes its first word to the editor only once two lines are in its
line FIFO or the last line is in. It reads its last line as soon as the writer has
written it, and holds only the last word until the END verdict, which then
sets the abort flag of that word. The readers take the verdict from the
stage 6 event at the enqueue stage, because the meter color and the drop
code of recovery join the event only there. A reader stays busy with a cut-through copy until its last word has
gone to the editor. A copy aborted before its first line is read is
discarded without a word. A cut-through reader whose next line would end past the class
QMAX_SDU before the end of the frame reads no more lines. When QMAX_SDU
modulo 32 is 16 or more, the copy ends with the abort word, which stands in
for the first word of that line. Otherwise the copy must end on the upper
word of the line before it, which was read before the reader could know
whether the frame runs past QMAX_SDU. That line is marked in the line FIFO
when it is granted, and its upper word waits at the editor port until the
reader either reads the next line (the frame ends at or below QMAX_SDU, and
the word goes on as usual) or stops, which makes the held word the last of
the copy with its abort flag set. Either way the copy ends on the last
16-byte word that ends at or below QMAX_SDU. The line index and the choice
between the two cases are registered from qmax_r, so the read request keeps
its inputs. The wait moves the upper word of that line by at most one line
time of the writer.

Both the write slot and the read slot serve requests in tiers, round robin
within each tier. The first write tier holds cut-through writes of 10 Gb/s
ports, other cut-through writes come next, then the rest. The read tiers are
given in the table below.

.. table:: Read slot tiers

   ====  ===============================================================
   Tier  Line reads
   ====  ===============================================================
   1     cut-through copies of 10 Gb/s channels
   2     cut-through copies of 1 Gb/s channels that hold fewer than two
         lines, stored frames of 10 Gb/s channels that hold fewer than
         three lines
   3     the rest, stored frames of every channel among them
   ====  ===============================================================

A 1 Gb/s cut-through copy leaves tier 2 once it holds two lines, because the
copies of a 10 Gb/s frame flooded to several 1 Gb/s ports would otherwise
take every read slot while their FIFOs fill at the writer's rate, and a stored
10 Gb/s frame would run dry. Stored frames of 10 Gb/s channels stay in the
last tier with those of 1 Gb/s channels while they hold three lines or more,
because a higher tier for them at all times cost a 1 Gb/s port about a tenth
of its line rate in ``line_rate_mix``. Below three lines they join tier 2.
The 1 Gb/s copies of one 10 Gb/s frame can otherwise hold tier 2 for about
48 cycles, since the editor FIFO takes their first two lines at once and
each copy then enters tier 2 again, and a round of the last tier among eight
channels then gives a 10 Gb/s reader a line every 16 cycles, less than the
one line per 12.3 cycles it sends.

The slot arbiters of the cell store (rbt_buf_slot_arb) grant in the slot
cycle itself, from the requests of that cycle, but their order is set one
cycle earlier. The tier of every writer and reader is a register of its
own, so each gives the value that its tier will have in the next cycle
(o_line_urgent_nxt, o_rd_urgent_nxt and o_rd_first_nxt), and the round-robin
pointer moves only in a slot. In the cycle before a slot the arbiter
registers, for every pair of requesters, which of the two goes first, by
tier, then from the pointer on, then by index. In the slot a requester is
granted when no requester ahead of it requests. The grants are the same as
those of rbt_buf_arb in every cycle, which ``make formal`` proves for 8 and
16 requesters (fv_slot_arb) and tb_slot_arb checks in simulation, and an
assertion in the cell store checks that each tier shown in a slot equals the
value given the cycle before. The request to grant path then passes one AND-OR stage, because in a
unit layout it is timed from port to port within the feedthrough bound.

2.4.1 Read Slot Wait
^^^^^^^^^^^^^^^^^^^^

A transmit frame that runs dry in mid-frame is an underrun at the MAC, so
the wait of a reader at the read slot is bounded from the rules of the slot,
and each reader must hold enough lines to cover it. The wait counts
from the cycle in which a reader asks for a line to the cycle of its grant,
as READ_WAIT_MAX does. The bound uses the following rules of the design.

1. The read slot comes every second cycle. The write slot, the descriptor
   RAM and the link RAM are separate, so writes at full ingress and the
   lookups take no read slot.
2. The tiers are strict, and a slot is never left empty while a request
   waits. A waiting reader therefore loses a slot only to a reader of its
   own tier or a higher one.
3. A reader asks for a line only while it holds fewer than four lines in
   flight and in its line FIFO, and the editor takes a line only while its
   own FIFO has room for two words. Over any interval, a reader is granted at
   most six lines more than its channel sends on the wire.
4. A cut-through reader never passes the writer of its frame. A 10 Gb/s
   writer adds a line every 12.3 cycles, and the reader starts at most three
   lines behind it.
5. The two channels of a port share its wire, and the express channel of a
   port takes a cut-through copy only while it is idle.
6. A read granted in cycle t returns its line in cycle t + 3, and the editor
   can take it in cycle t + 4. At a cell boundary the reader first asks for
   the link of the next cell. That lookup waits at most for the other
   readers of the same or a higher tier and for one free-list pop in three
   cycles, 5 cycles in the cases below, and is answered 2 cycles after its
   grant, so it adds at most 7 cycles.

A line is 32 bytes, which takes 12.3 cycles on a 10 Gb/s wire and 123
cycles on a 1 Gb/s wire. With n lines taken by other readers ahead of a
waiting reader and r the lines their channels send per cycle, a wait W
satisfies (W - 1) / 2 <= n + r x W, since W cycles hold at least (W - 1) / 2
read slots.

The case that sets the tiers has all eight ports sending at line rate with
stored frames on all 16 channels, cut-through copies on the express channels
of both 10 Gb/s ports, and every receive port writing. The table gives the
bound of each reader in that case.

.. table:: Read slot wait by reader

   ===========================  ====  ==========================  =======  ==========================
   Reader                       Tier  Lines taken ahead           Bound W  Lead when it asks
   ===========================  ====  ==========================  =======  ==========================
   cut-through, 10 Gb/s         1     the other 10 Gb/s           3        2 lines, 24.6 cycles, for
                                      cut-through reader, once             W + 4
   stored, 10 Gb/s, fewer than  2     15 lines: the other         37       4 lines, 49.2 cycles, for
   three lines                        channel of its port, which           W + 4 + 7
                                      is not sending (6), the
                                      other port's cut-through
                                      reader (3) and preemptable
                                      channel (6), and the other
                                      port's wire (1 in 12.3)
   stored, 1 Gb/s               3     98 lines: 6 for each of     341      3 lines, 369 cycles, for
                                      the 15 other channels, one           W + 4
                                      per port for rounding, and
                                      every wire (0.21 a cycle)
   cut-through, 1 Gb/s, fewer   2     44 lines: 6 for each        150      2 lines, 246 cycles, for
   than two lines                     channel of both 10 Gb/s              W + 4 + 7
                                      ports, 4 for each other
                                      1 Gb/s copy, and their
                                      wires
   ===========================  ====  ==========================  =======  ==========================

A tier 1 reader lets the other tier 1 reader pass at most once, because the
round-robin pointer then stands behind that reader, so it waits at most one
cycle for the slot phase and one slot. A stored 10 Gb/s reader drops below
three lines when the editor takes a line, and at that point it holds two
lines and the editor two, four lines in all. The same holds when its frame
starts, because it offers the first word only with four lines in hand and
the editor takes two of them. The lead of a 1 Gb/s stored reader is least
when its frame starts, with three lines, and five lines later on. Every
reader's lead covers its bound, with 1 cycle to spare for a stored 10 Gb/s
reader at a cell boundary.

The wait of a stored 10 Gb/s reader above counts the slots of tier 2 only.
Its whole wait also holds the time in tier 3 while it still has three lines,
which rule 3 bounds as for any reader, so no read waits longer than 341
cycles in any traffic. READ_WAIT_MAX is checked against that figure.

The bound of a stored 10 Gb/s reader holds only while no 1 Gb/s cut-through
copy is read beside it. Each such copy can take four slots of tier 2 (two
lines to reach its lead and the two that the editor takes at once), which
adds 19 cycles to the bound, so a 10 Gb/s frame sent by cut-through to
several 1 Gb/s ports can run a stored 10 Gb/s frame on another port dry.

rbt_edit pulses o_tx_done[ch] when the last beat of a frame is accepted by
the MAC, also when that beat carries the abort flag.

2.5 Cut-Through Latency
-----------------------

The table gives the budget of each step for an express frame from a 10 Gb/s
port to an idle egress, from its first beat in to its first beat out. The
event pipeline has a budget of 6 cycles to the enqueue stage. Under load a cut-through line
of a 10 Gb/s egress waits at most for the line of the other 10 Gb/s port at
the read slot, one slot of 2 cycles. The lines that the reader needs first
are written before the dequeue, so the write slot adds nothing.

.. table:: Cut-through latency budget from a 10 Gb/s port

   ========================================  ======  ===========================
   Step                                      Cycles  Held by
   ========================================  ======  ===========================
   receive to START                          14      parser, header complete
   event pipeline to enqueue stage           6       rbt_psfp, buffer admission
                                                     and rbt_frer side by side
   enqueue to valid head                     3       result read, job FIFO,
                                                     copy into the head cache
   head to dequeue                           1       guard result ready ahead
   descriptor lookup and open                3       descriptor RAM, inputs
                                                     registered
   descriptor read of a release              0 to 1  release traffic only
   read slot phase                           0 to 1  slot phase
   read slot, other 10 Gb/s reader           0 to 2  under load only
   line read to first word                   4       three-cycle return, line
                                                     FIFO
   second line in hand                       2       one read slot behind the
                                                     first line
   first word to first beat                  1       editor output register
   total                                     34 to   target 48
                                             38
   ========================================  ======  ===========================

The event pipeline takes 6 cycles from the entry arbiter to the enqueue stage
on this tree, as the unit test ``tb_event_latency`` prints. `make test`
(``cut_through_latency``) measures 36 to 40 cycles on an idle egress, 10 or
1 Gb/s, and at most 40 with the other ports loaded.

The editor runs dry on the last word of a short frame unless the END verdict
reaches the readers early enough, because that word waits for the verdict.
The first-beat latency must exceed the time from the last beat in to the
verdict at the readers by about the wire time of the last line (13 cycles at
10 Gb/s) plus the few cycles from the verdict to the editor. The top-level tests
that send short cut-through frames (``cut_through_latency``,
``cut_through_contention`` and ``cut_through_rate_10g``) fail on any gap in
a transmitted frame, so they check this margin.

From a 1 Gb/s port a beat arrives every 31 cycles, and the reader lead of two
lines alone takes 8 beats, so that target cannot be met. `make test` measures
259 cycles for it.

3 Control Path
==============

3.1 Register Bus
----------------

rbt_regs decodes address bits 19:16 into a window and drives cfg_req_t of
that unit with the byte offset in the window. The request is held until the
unit answers with a one-cycle ready, with err for SLVERR. A unit answers
every request, including unmapped offsets. Datapath accesses to a RAM come
first, so a unit may delay ready for as long as its datapath needs the port.
A unit does not answer before its initialization sweep is done.

3.2 Admission Links
-------------------

rbt_admit reads list summaries by raising o_sum_req with a port and a bank.
rbt_sched returns the summaries of all classes one cycle later and holds them
until the next request. The summaries carry no guard band. rbt_sched raises
o_swap_req only after the analyzer has finished the admin list, and the valid
bit of the admin summaries is set from then until the change happens or is
refused. A CONFIG_CHANGE write makes rbt_sched pulse
o_swap_req with the port and freeze that admin list. rbt_admit answers in
queue order with o_swap_ack, the port and o_swap_ok. o_port_reserved marks
the ports whose settings are locked, on which rbt_sched refuses changes of
EXPRESS_MAP, QMAX_SDU, the shaper settings and GATE_ENABLE, and rbt_buffer
changes of PORT_BE_CLASS and RESERVED_CLASSES. A port is marked while it
holds reservations and while an add for it waits in the queue or is being
decided. The queue counts the adds of each port from the push to the result
push, which covers the bound pipeline reading the port settings long after
the pop.

rbt_admit pulses o_flip only while i_table_busy is low. o_flip_pending is
high from the push of a request with the flip flag until it is committed or
refused, and rbt_ingress refuses shadow writes during that time.

3.3 Interrupt Events
--------------------

Each unit pulses its interrupt event for one cycle. rbt_regs sets the
matching IRQ_STATUS bit.

3.4 Gate List Engine
--------------------

Each port of rbt_sched runs one gate list engine. It is built from the
modules below.

.. table:: Gate list engine modules

   ==============  ============================================================
   Module          Job
   ==============  ============================================================
   rbt_gcl_engine  list state, entry setup, events in the order change, cycle
                   end, entry end, time step
   rbt_gcl_banks   admin and oper banks, register and analyzer reads, copy
                   of the new oper list into the admin bank
   rbt_gcl_edges   compare of the sampled time with the entry end, the cycle
                   end, the change time and the restart target, in two stages
   rbt_gcl_cycle   end of the running cycle and placement of a pending change,
                   which cuts the cycle short or extends it
   rbt_gcl_calc    change time, restart position and restart walk
   rbt_gcl_show    queue of edge records, each shown when the sampled time
                   reaches its edge, and the edges of the entry shown
   ==============  ============================================================

The engine runs 48 ns ahead of the time. Its edge compares take the sampled
time plus 48 ns, formed in the same cycle from the low half and the carry
into the high half. Every edge that an engine event passes is written into
rbt_gcl_show as a record: the edge time, the gates and operation of the
entry that starts there, its index and its kind (entry end, cycle start,
change, restart target, or the entry a restart walk found). An event that
passes several edges writes one record for each, in time order and up to
three in a cycle, so that the queue groups edges by the samples of the time
itself and not by those of the lead time. An entry that a change meets at or
before its start gets no record. The records of an event wait one cycle in
an input stage and then join the queue of 16 behind its last record. Slot 0
is the head. Every slot and stage lane is compared with the sampled time in
two stages, like the engine, and the result moves with its record. In one
cycle the queue takes every record at its head whose edge the sample has
reached, up to four. Taken records stay at the head for one more cycle,
marked gone by a registered count, so that the shift of all 16 slots is
selected by a register among next contents prepared for each count, and the
take decision reads the head past the gone records. It shows the gates and index of the last one, passes the hold operations of the
others as the lead operation, and gives the swap when one of them was a
change. A found entry is taken at once, because the port stays closed until
the record of the restart target is taken. The list state seen by the port,
the registers and the guard band is that of the queue.

A running or idle list makes a change 48 ns ahead like any other edge, but
the change stays undoable until its record is taken. rbt_gcl_banks flips
the oper bank at once and starts the copy of the new list into the admin
bank only when the change is shown, and the engine keeps the old oper
parameters beside the new ones. Register reads of both banks and of the
OPER registers see the lists as shown. On a running port, a step before
the change is shown brings back the old bank, the old parameters and the
pending flag, and the old list restarts. A port that ran no list keeps the
change, because its first list starts at the change time whatever the time
did before, and it also makes the change ahead in the cycle of a step that
stops short of the change time. A step tests whether this sample reaches
a waiting change record through a registered compare of the change time,
which is the edge of every change record. When the list is restarting, or a step comes in the cycle of the
change, the change is made only once the sampled time itself reaches it,
from a compare of the change time with the sampled time beside the lead
compare, because the new list then restarts at once. A restart target at or
after a pending change time is therefore not taken from the lead compare,
and the list keeps aligning until the change.

Every entry end before a cycle end is passed before that cycle end or with
it, so that the entry between them always gets its record. While entry k is
set up, the engine also finds from the end of entry k and the interval of
entry k + 1 whether entry k + 1 ends before the cycle end. An entry that
does not, and the last entry of the list, count as passed from their start,
so the cycle end behind them is taken without waiting for their setup.
Otherwise the cycle end waits until the entry end is set up and compared,
and an entry end reached together with the cycle end goes with it only if
the entry after it is passed from its start. A cycle extension changes the
cycle length, so it discards what the setup found. A change waits in the
same way for the current entry end and also for the cycle end to be
compared, so that a cycle end before the change goes with it. While a
change that the lead time has reached waits, no entry end or cycle end at or
after it is taken, which keeps the records in time order.

An entry is compared against its own end six cycles after the edge that
started it: four cycles set up its end time from the bank and two compare it.
A cycle end with a pending change takes seven, and a change less than 16 ns
after a cycle start is made at most seven cycles after that start, when the
placement has loaded the cycle end. A cycle end less than 16 ns after the
start of the last entry of its cycle is taken one cycle after that start,
or with it. The limit of 16 ns on entry intervals and cycle times in the
specification follows from these figures.
An event keeps every compare whose edge it does not replace. An entry end
retires only the entry compare, and the placement of a change loads the
cycle end again without a flush unless it moves that end to the change time.

These figures bound the advance of the time that the lists follow. A
record must be in the queue in the cycle before the first sample that
reaches its edge, and the engine writes it in the cycle after its event.
When the engine is in time, its event comes with the first sample whose time
plus 48 ns reaches the edge, so the record is ready unless the two following
samples advance the time by more than 48 ns. After a move of up to 16 ns
the engine can be late by up to one edge. Let E be the last edge that the
engine passed in time, in cycle k, so the sample of cycle k - 1 lies more
than 48 ns before E. The next edge lies at least 16 ns after E, and its
record is ready for the sample of cycle k + 8 (k + 9 after a cycle end with
a pending change). The time may therefore advance by up to 64 ns from the
sample of cycle k - 1 to that of cycle k + 7 (k + 8). A 480 MHz time with one
move of 16 ns advances by at most 33 ns in those nine samples. An edge less
than 16 ns after E is a cycle end behind the start of a last entry, whose
record is ready one cycle later, or a change behind a cycle start, whose
record is also ready for the sample of cycle k + 9, and the time advances by
less than 48 ns in those samples. Every later edge either lies at least
16 ns after the one before and is passed at most seven cycles after it, or
closes such a pair, which costs one more cycle. A change less than 16 ns
after a cycle start costs up to seven cycles, once per change. Apart from it the engine
passes at least 16 ns of edges in seven cycles and makes up a lag while the
time advances less. A cycle of 17 ns with a last entry cut to 1 ns takes
seven cycles, also with a change pending. The rule of the Interface
Specification (section 5.1) limits the time to 240 ns over 112
cycles besides its moves, which gains the engine at least 16 ns back before
the next move. A time that advances by 16 ns over every seven cycles keeps
the engine in time, as it did before the lead. The queue holds records whose
edges lie up to 48 ns plus two samples ahead, at most 67 ns. A cycle of
17 ns with a last entry cut to 1 ns puts two edges in every 17 ns, so at
most eight such edges and a change wait, nine records, besides up to four
gone ones.

While a change is pending, its time is also compared on its own, so that a
change placed in the middle of a cycle is made once the lead time reaches
it, before the placement has moved the cycle end to the change time.

A change time is found with the same divider, from the time 256 ns after
the sample taken in the commit cycle. A base at or after that time is taken
at once (4 cycles). Otherwise the time since the base is divided by the cycle
time and the change time is set to the next cycle start, which takes 74
cycles (154 ns), and its compare is armed one cycle later. The change time
therefore still lies ahead when it is first compared, and the swap keeps the
edge timing of the port gates. The lead is needed because a cycle start
that fell within those 74 cycles would otherwise be found only after it had
passed.

The same lead bounds the extension of a cycle. rbt_gcl_calc keeps the time
256 ns after the sample (the earliest change time) until the next change
time is computed. rbt_gcl_cycle compares the start and the nominal end of
the running cycle with it, in halves like the edge compares, and takes the
decision in CE_DECIDE. That state runs when the change time is placed and
again at every cycle start while the change is pending, within the seven
cycles given above for a cycle end with a pending change. The change time
is valid at most 154 ns after the sample, about 100 ns before the earliest
change time, so a nominal end at or after that time is always extended
before it passes. A change that needs the cycle
ending before that time extended, or the cycle before the running one, is
refused there instead: the cycle end is loaded without a swap and the
pending flag falls, and rbt_sched_regs takes the refusal as it takes a
refusal by admission.

The sums of the cycle unit and of the change time calculation are carry
selects over 16-bit blocks (fast_sum in rbt_gcl_pkg), and the high half of
the distance to the change is registered one cycle behind its low half,
which CE_SUB_HI leaves room for.

A restart divides the time since the base by the cycle time (one bit per
cycle, 64 cycles) and walks the oper list one entry per cycle. The walk sums
an entry in one stage and tests it in the next, so it may sum one entry past
the one found, which is dropped. It aims at the time 640 ns after its sample
rather than at the sample itself. The longest restart, with 128 entries,
takes about 220 cycles (460 ns), so the walk always ends before that time,
and the gates stay closed until it comes. The list
then continues from the entry found, without catching up through entries
that passed meanwhile. The gates therefore open 640 ns (307 cycles) plus the
few cycles of step detection and compare after the step. The walk goes on
past the entry found to the last entry that starts before the cycle time,
and keeps the last hold or release operation at or before the entry found
and the last one of those entries. The longest walk reads the whole list in
any case, so this adds only the result cycle.

A target in the extension of the cycle before a pending change belongs to
that extended cycle. Once the start of the target cycle is loaded,
rbt_gcl_cycle tells from its free-running compares, three cycles later,
whether the change lies after that start, less than OPER_CYCLE_EXT and less
than a cycle after it, and the start not before the earliest change time.
The walk then starts one cycle earlier, at the position plus the cycle
time, counts the entries past the nominal end and ends at the entry found.
The engine leaves that entry unclipped until the placement of the change
extends the cycle. A change time that the restart meets is handled after
the walk: the list waits for its target with the change compare armed, and
a swap in that time restarts the new list at once. A step whose
first sample reaches the change time of a port that runs no list swaps and
restarts in the same cycle, because the swap makes the list run. The port
keeps o_mm_hold at its value from before the restart and shows the hold of
the list again when the restart ends.

The port scheduler applies the operation of each entry in the cycle the
entry is shown (o_entry_start). When one sample reaches several records,
the entries of the earlier ones are never shown, and the queue passes the
last hold or release among their operations as the lead operation, which
the port applies first. This covers a last entry that the cycle end cut, and
entry 0 of a cycle that a change 1 or 2 ns after its start cut. A record of
an entry that a change meets at or before its start is never written. After
a restart, the record of the entry found carries the operation kept by the
walk as its lead. Hold and release each set the hold to a fixed value, so
the later of two is their net value and no pulse of the earlier one is
shown.

4 Storage and Timing
====================

4.1 RAM Wrappers
----------------

Every RAM of the bridge is an instance of rbt_ram_1p (one port) or
rbt_ram_1r1w (one read and one write port). The behavioral views in
rtl/common serve simulation, and the ASAP7 views in rtl/asap7 serve
synthesis. Both views read with a latency of one cycle, hold the read data
until the next read, and return the old word when a word is read in the
cycle it is written.

The ASAP7 view builds an array of more than 2,048 bits from fakeram macros
(one port) or fakeregfile macros (one read, one write), choosing the macro
kind of least area with a fixed allowance per macro for halo and pin access.
A smaller array stays in flip-flops. From 2,048 bits on, one register file
macro is smaller than the flip-flops and their read multiplexer, even with
most of its columns unused.

The wrappers take the parameters below.

.. table:: RAM wrapper parameters

   ========  ========  ========================================================
   Name      Default   Meaning
   ========  ========  ========================================================
   DEPTH     256       words
   WIDTH     32        bits per word
   ADDR_W    log2      address bits
   STAGE     0         1 registers the enables, addresses and write data, so
                       the RAM acts on them one cycle after they are given
   ========  ========  ========================================================

4.2 Staged RAM Inputs
---------------------

A RAM of many macros loads its address and enable nets far beyond what one
cell can drive in a cycle. With STAGE set, the ASAP7 view keeps one copy of
the enables and addresses per row of macros and one copy of the write data
per four rows, so that no register drives more than a few macro pins. The
copies carry the keep attribute, which stops synthesis from merging them.
The behavioral view registers its inputs once, so both views have the same
latency.

A caller keeps its own latency in one of two ways. It gives reads one cycle
ahead, from the next-state values of its registers, or it takes the read
data one cycle later in a pipeline stage that it already has. Writes reach
the RAM one cycle after they are given. This is safe because in each caller
no word is read in the cycle after it is written, and reads and writes given
in one cycle reach the RAM together.

The staged RAMs are listed below.

.. table:: Staged RAMs

   ====================  =========  ==========================  ================
   RAM                   Words      Reads given                 Read latency
                                                                seen by caller
   ====================  =========  ==========================  ================
   stream table buckets  2 x 512    from next-state values      unchanged
   queue links           4,096      at the reload pick          unchanged
   node pool             4,096      at the issue                one cycle more
   recovery window       16,384     stage 2 of a release        unchanged
   descriptors           2,048      stage 5 of a release, or    unchanged for a
                                    at the lookup grant         release, one
                                                                cycle more for a
                                                                lookup
   cell links            2,048      at the pop issue or the     one cycle more
                                    lookup grant
   ====================  =========  ==========================  ================

In the stream table the next-state values are the read stage valid, the hash
of the key in the hash stage, the bank (active_nxt for a DA key, active_r for
the SA key that follows it), the control state and the copy index. Each
word of a bucket RAM holds the four ways of one bucket of a sub-table (320
bits), so each sub-table takes 20 register file macros with every column in
use. A command writes one way only, so the apply step writes the whole word
again, with the other three ways taken from the word that the lookup of the
same command read. That word is registered two cycles after the hash stage
takes the command. No write reaches the command's bank between that read and
the apply step, because commands run one at a time and a flip copy never
runs beside one. A queue
link entry holds the next node and the contents of that node, so a reload
reads one RAM and no RAM address is taken from another RAM's read data. The
head cache takes the reload data straight from the link RAM in the second
reload stage. The extra cycle of the node pool is covered by the prefetch
FIFO of free nodes, and the free node count includes both read stages. In
the same way the cell allocator prefetches sixteen free cells, which covers a
START on every port in eight cycles running while a pop waits for its link,
and FREE_CELLS counts them. The window has one port, so its park queue
(section 2.2.3) takes the place of the ordering argument above. A release
reads the descriptor of a frame at least seven cycles after the END of that
frame wrote it.

4.3 Storage in Flip-Flops
-------------------------

Storage of more than 4,096 bits sits behind the RAM wrappers. The largest
register groups that stay in flip-flops are listed below with the reason,
in the order of their size as ``make synth`` reports them. A group counts
all bits and generate copies of one variable.

.. table:: Largest register groups

   ===========================================  ======  ========================================
   Register group                                 Bits  Reason
   ===========================================  ======  ========================================
   u_buffer/g_wr.u_wr.u_words.mem_r             17,152  write FIFO of each port, 16 words of 134
                                                        bits
   u_buffer/g_rd.u_rd.u_lines.mem_r             17,024  line FIFO of each reader, 4 lines of 266
                                                        bits
   u_edit/g_preempt.g_port.u_chan.u_fifo.mem_r   5,440  FIFO of each preemptable channel, 4
                                                        words of 170 bits
   u_edit/g_express.u_chan.u_fifo.mem_r          5,440  FIFO of each express channel, 4 words of
                                                        170 bits
   u_psfp/u_gates.u_lists.u_edge.nxt_edge_r      4,096  next edge time of the 64 stream gates,
                                                        all compared with the time in every
                                                        cycle
   u_admit/u_commit.burst_sum_r                  2,816  burst sum per port and class, added over
                                                        all classes at once for a bound
   u_buffer/u_queue.head_r                       2,304  head cache, 64 queue heads that the
                                                        scheduler reads at once
   u_buffer/u_queue.u_jobs_lo.mem_r              2,176  job FIFO of the queue copy engine, low
                                                        half, 64 jobs
   u_buffer/u_queue.u_jobs_hi.mem_r              2,176  job FIFO of the queue copy engine, high
                                                        half, 64 jobs
   u_sched/g_port.u_port.u_analyzer.merged_r     2,112  run length per class in each list
                                                        analyzer, arithmetic state
   ===========================================  ======  ========================================

The FIFOs in this table give their head word in the cycle of the pop. A RAM
would read it one cycle later, which adds a cycle on the write and read
paths of every cut-through frame, and no FIFO holds more than 2,176 bits.

4.4 Units and Layout
--------------------

Synthesis keeps the eight units as modules of their own, with the ports of
the RTL, so that layout can take the design one unit at a time. No logic is
optimised across unit borders. The cells and registers of each unit are given
below, as ``make synth`` reports them. Apart from the wiring between the
units, the top level holds only rbt_top_join, which joins the initialization
flags of the units and picks the START events for the per-handle lookups.
Synthesis does not keep it apart, so its cells count under rbt_top.

.. table:: Cells and registers by unit

   ===========  =========  =========
   Unit             Cells  Registers
   ===========  =========  =========
   rbt_ingress     69,134     17,037
   rbt_psfp        93,201     18,692
   rbt_frer        37,944      8,791
   rbt_buffer     256,393     67,141
   rbt_sched      501,687    101,727
   rbt_edit        65,837     15,610
   rbt_admit       67,222     19,433
   rbt_regs         1,365        258
   rbt_top             40          0
   total        1,092,823    248,689
   ===========  =========  =========

The block is far beyond the size that one layout run handles in reasonable
time, so ``make pnr`` lays out the units one at a time. Each is synthesized
alone with syn/rbt_unit.sdc and then placed and routed by the stock OpenROAD
flow from syn/config.mk, which takes the unit name from ``make pnr``. The
macros of each unit are those in its own netlist, and they stay inside its
layout.

Six units are laid out whole. rbt_sched and rbt_buffer, each past 200,000
cells, are laid out module by module from the same configuration and
constraints, because a whole run of either would take well over an hour on
four cores, going by the run times of the smaller units. Every module that
either unit instantiates is laid out once for each set of parameter values
that its instances take, so each instance is represented by exactly one
layout. A layout named apart from its module is synthesized with the
parameters given, and its equivalence reference is built with the same
ones. ``make pnr UNIT=rbt_sched`` and ``UNIT=rbt_buffer`` lay out the whole
units with the same settings.

The layouts of the two units are listed below. Parameters not given keep
the module defaults, which are those of the full build.

.. table:: Layouts of rbt_sched and rbt_buffer

   =================  ===============  ==============================  ================================
   Layout             Module           Parameters                      Instances
   =================  ===============  ==============================  ================================
   rbt_sched_time     rbt_sched_time   defaults                        u_sched/u_time
   rbt_sched_regs     rbt_sched_regs   defaults                        u_sched/u_regs
   rbt_sched_port     rbt_sched_port   defaults (FAST = 1)             g_port[0..1].u_port
   rbt_sched_port_1g  rbt_sched_port   FAST = 0                        g_port[2..7].u_port
   rbt_sched_sum      rbt_sched_sum    defaults                        u_sched/u_sum
   rbt_buf_regs       rbt_buf_regs     defaults                        u_buffer/u_regs
   rbt_buf_admit      rbt_buf_admit    defaults                        u_buffer/u_admit
   rbt_buf_meta       rbt_ram_1r1w     DEPTH = 2048, WIDTH = 40,       u_buffer/u_meta
                                       STAGE = 0
   rbt_buf_cells      rbt_buf_cells    defaults                        u_buffer/u_cells
   rbt_buf_wr         rbt_buf_wr       defaults                        u_buffer/g_wr[0..7].u_wr
   rbt_buf_enq        rbt_buf_enq      defaults                        u_buffer/u_enq
   rbt_buf_arb        rbt_buf_arb      N = 16                          u_buffer/u_desc_arb,
                                                                       u_buffer/u_link_arb
   rbt_buf_desc       rbt_ram_1r1w     DEPTH = 2048, WIDTH = 111,      u_buffer/u_desc
                                       STAGE = 1
   rbt_buf_queue      rbt_buf_queue    defaults                        u_buffer/u_queue
   rbt_buf_release    rbt_buf_release  defaults                        u_buffer/u_release
   rbt_buf_data       rbt_buf_data     defaults                        u_buffer/u_data
   rbt_buf_rd_1g      rbt_buf_rd       FAST = 0                        u_buffer/g_rd[2..7,10..15].u_rd
   rbt_buf_rd_10g     rbt_buf_rd       FAST = 1                        u_buffer/g_rd[0,1,8,9].u_rd
   rbt_buf_prog       rbt_buf_prog     defaults                        u_buffer/u_prog
   rbt_buf_look       rbt_buf_look     defaults                        u_buffer/u_look
   =================  ===============  ==============================  ================================

rbt_sched and rbt_buffer hold nothing but instances and wiring, so these
layouts together contain every gate of both units. The logic that joins
their other modules is kept in three modules of its own, given below.

.. table:: Joining logic of rbt_sched and rbt_buffer

   =============  ============================================================
   Module         Contents
   =============  ============================================================
   rbt_sched_sum  List summary register for admission, shaped class map,
                  express map of the build, join of the port initialization
                  flags
   rbt_buf_prog   Cut-through progress of each ingress port, drop verdict for
                  the readers, START decisions of the writers, END verdict
                  decode, initialization flag
   rbt_buf_look   Descriptor and link lookup selects, written flags and their
                  row select, lookup answer pipeline, channel decodes of the
                  lookup answers and line returns
   =============  ============================================================

rbt_top_join is laid out on its own as well.

The floorplan is a square core. Its utilization is 40%, which includes the
macro area. The cell store is mostly macro area and is set to 45%, and the
whole rbt_buffer and rbt_sched are set lower (30% and 35%) for the wide read
and write buses in their macro channels. The scheduler registers
(rbt_sched_regs) have 23,388 pins, which take every routing track of M4, M5
and M7 on the die edge, and the core is set at 8% so that its edges hold
them. The list summary select (rbt_sched_sum, 19,256 pins) and the
lookup selects (rbt_buf_look, 2,566 pins) take their pins the same
way, with the core at 4% and 20%. The top join (rbt_top_join) is set at
0.5%, because a core at 40% of its few cells is too narrow for the power
straps. The flow's macro placer places the macros with a halo of 2 um. The
sixteen register files of the cell links (rbt_buf_cells) stand in two rows,
where that halo left some pin edges 2.5 um from the back of the next macro,
and they keep 6 um.

The data macros of the cell store are placed by a script of their own
(syn/pnr_buf_data_macros.tcl) in eight columns of four, all in R0, because
every signal pin of a fakeram lies on M4 at its left edge. Each column has a
channel of standard cells of about 22 um at its pin edge, and no pin edge
faces another macro or the die edge. A corridor across the middle of the
array joins the channels. Banks 4c to 4c+3 stand in column c, so the read
data of one column meet first in its own channel. The macro placer of the
flow packs these macros with pin edges facing each other across channels
of 2 to 4 um, which global routing cannot pass. The
request, urgency and grant pins of the two slot arbiters and the clock pin
are placed together on the left edge beside the corridor
(syn/pnr_buf_data_pins.tcl), because the request to grant paths pass
through the unit in one cycle.

A unit port faces another unit inside the block, so the output cone of one
unit and the input cone of the other share one period. The modules of
rbt_sched and rbt_buffer take the same constraints at their own ports, as
if each were a unit. The input cone is
given half of the period and the output cone the other half, so two units
that each meet their own constraints also meet the path between them. A
combinational path from an input to an output passes through the unit
between two others and is given 40% of the period inside the unit, so such
a path is bounded as a whole only by the full-size synthesis. Both
ends take 20 ps after the clock edge as the earliest change of a port, the
outputs as a hold requirement and the inputs as their minimum delay. The ports are timed against a virtual copy of the
clock until the clock tree of the unit is built (for the whole layout in
rbt_top_join, which has no registers). The port delays are then
moved to count from the clock pin of one register of the unit, the one whose
clock arrives nearest the mean insertion delay of the tree at the slow
corner. A port path thus sees about the same clock delay at its launch and
at its capture, at each corner, as it will between two units on one block
clock tree. The limit of a combinational path from an input to an output
counts no clock delay at its end, while its input delay now counts from
the reference clock pin, so such a path keeps about the insertion delay of
the tree (up to 536 ps at the slow corner) less than its 40% inside the
unit. The layouts meet this tighter bound. Timing is repaired once, after
global routing, because a repair before the port delays move would buffer
every port path for hold.

The reset is left untimed until the clock tree step, since its buffer tree is
only built during placement. From then on it is timed like any input, with
10% of the period outside the unit. Setup keeps 40 ps of clock uncertainty.
Hold keeps 20 ps, because launch and capture are the same clock edge, and
the flow repairs hold with a further 10 ps to spare.

The sign-off figures of every layout (setup and hold at both the slow and
the fast corner, unrouted nets, router DRC violations, areas, cell and macro
counts, wire length and power) are printed by ``make pnr``, and each routed
netlist is proved equal to its RTL by ``make equiv``, with the macros
compared at their pins.

The fakeram views place every signal pin on M4 at the macro edge. On the
register file macros a pin is a 24 nm square that ends 24 nm short of the
macro's own M4 power stripes. A via from M5 onto such a pin leaves too
little M4 for the minimum area rule, and the router then extends the pin
into the macro, against the stripes and the macro obstruction. Before
global routing, syn/pnr_macro_access.tcl therefore obstructs the via (V4)
on each M5 track that would overlap or abut a macro signal pin, so that
every pin is entered by an M4 wire on its own track from outside the
macro, as the router already does for pins that face open standard cell
area. Each obstruction is a line 2 nm wide on the track, which leaves a via
on the next track outside the pin at the full cut spacing. The obstructions
only add to the rules that the router checks. The report counts the
violations within the 2 um macro halo apart from the rest. The final timing
takes its parasitics from extraction with the platform rules.

4.5 Timing
----------

Setup is timed at the slow corner with ideal clocks and unbuffered nets, so
a net that drives many macro pins shows its full load. Every RAM address,
enable and write data net that reaches more than a few macro pins therefore
starts at a register of its own (section 4.2), and a RAM address is never
taken from the read data of another RAM. The paths that still miss the
clock lie in control logic and are listed by unit with the measured results
in the README.

The admission controller is not bound by the frame rate, so its arithmetic
is spread over as many registers as it needs. The settings and tables of the
request port are registered ahead of the bound pipeline, the new sums of a
commit are formed in the cycles before it, and every sum wider than about 30
bits is split over two register stages (rbt_admit_adder). The bounds of one
port take 105 cycles, 12 per class after a prefix of 9.

The stream lookup of rbt_ingress starts in the cycle of the key or header
pulse, so its request path is kept short instead of deepened. The lookup
arbiter searches the urgent and plain tiers side by side and chooses the tier
on the one-hot grant, and each frame context looks up the express hint for
its key and for its header separately. The bucket hashes are built as one
parity tree per hash bit, and the RAM read address takes the frame hash in
its last select, after the command and idle addresses. No cycle count of
the lookup changes.

Hold at the fast corner is timed before clock tree synthesis and hold
repair. A staged register drives its macro pins through no logic, so these
paths show negative hold slack against the macro hold time of 50 ps and the
clock uncertainty of 40 ps until layout inserts delay on them.

5 Assertions Between Units
==========================

rbt_top checks the interfaces between the units with the concurrent
assertions below. The event counts allow 24 events in flight per stage of
the event pipeline, which is above the latency of every stage.

.. table:: Assertions between units

   =====================  ======================================================
   Assertion              Rule
   =====================  ======================================================
   a_evt_kind             an event is a START or an END, or a release on the
                          enqueue interface
   a_evt_start_end        the START and the END of each ingress port alternate
                          on every event interface
   a_evt_no_duplicate     a stage passes on no event while none is in it
   a_evt_in_flight        a stage holds at most 24 events
   a_evt_no_loss          a stage is empty once it has had no input for
                          more than 24 cycles
   a_deq_head             a dequeue meets an idle reader and a valid head
   a_deq_answered         the reader is busy in the cycle after a dequeue
   a_reader_dequeued      a reader turns busy only after a dequeue
   a_deq_one_channel      the two channels of a port never dequeue one class
                          in the same cycle
   a_init_done_held       the bridge stays initialized once it is
   a_unit_done_held       each unit stays initialized once it is
   a_cfg_ready_requested  a unit answers only a request, and only once it is
                          initialized
   a_cfg_one_cycle        an answer lasts one cycle
   a_cfg_held             a request stays valid and unchanged until answered
   =====================  ======================================================

Each assertion was shown to fire on a fault of its own. The faults were
planted in a scratch copy of the RTL, never in the design, and `smoke` ran
once per fault with the error limit of the simulator raised, so that every
assertion that fired was logged. The table gives the fault and the result.

.. table:: Planted faults

   =====================  ============================================  =====  =====
   Assertion              Planted fault                                 Test   Fired
   =====================  ============================================  =====  =====
   a_evt_kind             the filter stage turns every END it passes    smoke  yes
                          into a release
   a_evt_start_end        the filter stage turns every END it passes    smoke  yes
                          into a START
   a_evt_no_duplicate     buffer admission repeats each event in the    smoke  yes
                          next cycle
   a_evt_in_flight        the filter stage passes no event              smoke  yes
   a_evt_no_loss          replication drops every event of ingress      smoke  yes
                          port 0
   a_deq_head             the scheduler takes a class as ready with no  smoke  yes
                          valid head
   a_deq_answered         a reader holds busy low in the cycle after    smoke  yes
                          its dequeue
   a_reader_dequeued      a reader raises busy for one cycle without a  smoke  yes
                          dequeue
   a_deq_one_channel      the preemptable channel may take express      smoke  yes
                          classes
   a_init_done_held       the admission controller drops its init done  smoke  yes
                          for one cycle, 100 cycles after its sweep
   a_unit_done_held       the editor drops its init done for one        smoke  yes
                          cycle, 100 cycles after its sweep, while
                          other units still initialize
   a_cfg_ready_requested  the editor answers ready once with no         smoke  yes
                          request
   a_cfg_one_cycle        the editor holds ready for a second cycle     smoke  yes
   a_cfg_held             the register block drops valid in every       smoke  yes
                          other cycle of a request
   =====================  ============================================  =====  =====

a_init_done_held did not fire on the editor fault, because the bridge was
not yet initialized when the editor dropped its flag. No assertion needed a
change to fire.
