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
                                       stages 1 to 5, select for the loop
                                       decided a stage early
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
slot in stage 3. The EVT_RELEASE leaves in its own slot at stage 6.

Stage 5 recomputes the slot from the bypassed state. When the two differ, an
operation of the same function ahead of the release has moved the release
point or the held map, and the release takes no frame, changes no state and
queues its function again. An operation ahead cannot park a frame in the
chosen slot, because that slot holds the frame to be released, and only one
release of a function is in flight.

The window keeps one port. A park writes it in stage 6 and a release reads
it in stage 3, so the two meet when a release follows a parking END by
exactly three cycles. The read goes first, and the park waits in a park
queue of four entries that writes in the next cycle without a read. A read
takes the youngest waiting frame of its slot from the queue. Reads come from
operations that entered three cycles after the parks they meet, and at most
one operation enters per cycle, so at most three parks ever wait, which an
assertion checks. Holding a release back while a park could meet it was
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
first cell, the cut flag, the copy mask and DROP_NOROOM from it. A frame
dropped by filtering at START is not admitted, and a frame that the buffer
refuses is marked DROP_NOROOM before recovery, so it never reaches recovery
and never takes a number.

2.4 Queues and Readers
----------------------

The head cache gives rbt_sched one head_t per queue (8 x port + class). The
scheduler dequeues by pulsing i_deq_valid[ch] with a class while
o_rd_busy[ch] is low and the head of that queue is valid. From the next cycle
the head is invalid until the following frame is loaded, and o_rd_busy[ch]
is high until the reader has fetched the last line of the frame. Channel ch
below 8 is the express channel of port ch, and channel ch from 8 up is the
preemptable channel of port ch - 8. Only one channel dequeues a given queue in
a cycle.

A reader passes rd_word_t words to rbt_edit, the first with the descriptor
and the last with the byte count and the abort flag. A store-and-forward
frame is delivered at least as fast as its egress rate once started. When no
other reader and no enqueue compete, the first word of a stored frame is
offered within 12 cycles of its dequeue, because a reader asks for its
descriptor only in the cycle of the dequeue. A
cut-through reader never passes the progress published by the writer of its
frame and passes its first word to the editor only once two lines are granted
or the last line is in. A copy aborted before its first line is read is
discarded without a word. A reader ends its copy with abort once it has
passed the class QMAX_SDU without reaching the end.

Both the write slot and the read slot serve requests in tiers, round robin
within each tier. The first write tier holds cut-through writes of 10 Gb/s
ports, and the first read tier cut-through reads for 10 Gb/s egress channels.
Other cut-through lines come next, then the rest.

rbt_edit pulses o_tx_done[ch] when the last beat of a frame is accepted by
the MAC. o_chan_idle[ch] is high while the channel has no frame dequeued,
read or in transmission.

2.5 Cut-Through Latency
-----------------------

The table gives the cycles that an express frame from a 10 Gb/s port spends
in each step on its way to an idle egress, as measured in the unit and
top-level testbenches. With cut-through lines of 10 Gb/s ports served first
at both slots, such a line waits at most for the line of the other 10 Gb/s
port, one slot of 2 cycles, at the write slot and at the read slot.

.. table:: Cut-through latency by step

   ==================================  ======
   Step                                Cycles
   ==================================  ======
   receive to START                    about 14
   event pipeline to enqueue stage     6
   enqueue to valid head               4
   head to dequeue                     8
   reader and editor to first beat     7
   ==================================  ======

The sum is about 39 cycles against the 48 allowed. The event pipeline
figures are those that the unit test tb_event_latency prints (6 cycles to
the enqueue stage, 10 to a valid head), and the fastest frame of the top
test cut_through_latency leaves 39 cycles after its first beat in. From a
1 Gb/s port the reader lead of two lines alone takes about 246 cycles, so
that target cannot be met.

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
ports with reservations, on which rbt_sched refuses shaper changes.

rbt_admit pulses o_flip only while i_table_busy is low. o_flip_pending is
high from the push of a request with the flip flag until it is committed or
refused, and rbt_ingress refuses shadow writes during that time.

3.3 Interrupt Events
--------------------

Each unit pulses its interrupt event for one cycle. rbt_regs sets the
matching IRQ_STATUS bit.
