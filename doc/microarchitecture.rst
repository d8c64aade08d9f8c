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

Events pass ingress, rbt_psfp, the admission stage of rbt_buffer, rbt_frer
and the enqueue stage of rbt_buffer. Each stage has a fixed latency and takes
one event per cycle with no backpressure. The entry arbiter in rbt_ingress
serves START events of express frames first. The events of one port keep
their order.

An END event repeats every START field of its frame, so a stage that acts
only on END needs no per-port state of earlier stages. A stage that drops a
frame at START records it per port and marks the END of that frame with the
same drop code. A class change by an IPV at START is carried onto the END in
the same way.

.. table:: Event fields written per stage

   ===============  ==================================  =====================================
   Stage            START                               END
   ===============  ==================================  =====================================
   rbt_ingress      port, hit, handle, mask, vid, pcp,  the START fields, length, drop =
                    dei, tclass, rtag, seq_in           DROP_RX_ERR on a receive error
   rbt_psfp         drop = DROP_FILTER, tclass by IPV   drop = DROP_SDU or DROP_RED, dei for
                                                        yellow
   buffer admit     drop = DROP_NOROOM, frame, cut      frame, cut
   rbt_frer         seq_valid, seq for a cut frame      seq_valid, seq, drop = DROP_FRER,
                                                        held
   buffer enqueue   enqueue a cut frame                 enqueue, free, finish or abort
   ===============  ==================================  =====================================

rbt_frer has a fixed latency of six cycles. It also emits EVT_RELEASE events for held frames, carrying only the
frame field. The enqueue stage reads the descriptor written at the END of
that frame and enqueues it. rbt_frer never emits two events in one cycle.

2.3 Buffer Admission
--------------------

On START the admission stage issues o_sel_valid and o_sel_handle. One cycle
later rbt_frer answers whether the handle has a recovery function and
rbt_admit answers the ports on which it is admitted. The stage then decides
demotion, checks the class limits, allocates the first cell, which is the
frame identifier, and decides cut-through from i_express_map, i_chan_idle and
the queue state.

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

The guard band needs the wire time of a head five cycles before its result
is valid. A stored head is timed at its length and tags. An empty queue and a
cut-through head are timed at QMAX_SDU of the class with both tags, which
depends on configuration alone, so the result for a cut-through head is
ready before the head arrives. A head takes part once five cycles have
passed since the last change of what its wire time is computed from (the
head turning valid or invalid with a stored frame, QMAX_SDU, UNTAG_EN,
UNTAG_VID or EXPRESS_MAP). No head is taken while the guard result is being
recomputed for another reason. The table gives those windows.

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
   ===========================================  ======================

Each channel keeps a wire occupancy in units of 1/60 ns. A dequeue adds the
wire time of the head, counted from 64 ns after the dequeue or from the end
of the frame before, and the occupancy falls by one cycle per cycle. The next
frame is dequeued once the occupancy is at most 64 ns plus 50 ns.
o_chan_idle[ch] is high while the channel has no frame dequeued, read or in
transmission and the occupancy is at most that same value.

A cut-through copy is charged at its class limit with both tags. Once the
frame has ended good, the reader passes its stored length to the scheduler
(o_cut_len_valid, o_cut_len), one pulse per copy. It pulses o_cut_started
when the first word of the copy is taken by the editor or the copy is
discarded. The scheduler computes the true wire time from the length and the
tags of the copy and, within six cycles, subtracts the charge minus the true
wire time from the occupancy. Until the copy has started, the occupancy
does not fall below the wire time of the copy and the channel takes no other
frame, because the occupancy bounds the wire only from the first beat. A copy
that is dropped at its end, or that passes QMAX_SDU, keeps its charge.

.. table:: Reader ports toward the scheduler

   ================  ===  ======  ==========================================
   Signal            Dir  Width   Meaning
   ================  ===  ======  ==========================================
   o_cut_len_valid   out  16      the copy of channel ch ended good, once
                                  per copy
   o_cut_len         out  16x11   stored length in bytes, without tags
   o_cut_started     out  16      first word of a cut-through copy taken by
                                  the editor, or the copy discarded
   ================  ===  ======  ==========================================

A reader passes rd_word_t words to rbt_edit, the first with the descriptor
and the last with the byte count and the abort flag. A store-and-forward
frame is delivered at least as fast as its egress rate once started. When no
other reader and no enqueue compete, the first word of a stored frame is
offered within 12 cycles of its dequeue, because a reader asks for its
descriptor only in the cycle of the dequeue. A
cut-through reader never passes the progress published by the writer of its
frame and passes its first word to the editor only once two lines are granted
or the last line is in. It reads its last line as soon as the writer has
written it, and holds only the last word until the END verdict, which then
sets the abort flag of that word. The readers take the verdict from the
output of the admission stage, because rbt_frer never drops a cut-through
frame. A reader stays busy with a cut-through copy until its last word has
gone to the editor. A copy aborted before its first line is read is
discarded without a word. A reader ends its copy with abort once it has
passed the class QMAX_SDU without reaching the end.

Both the write slot and the read slot serve requests in tiers, round robin
within each tier. The first write tier holds cut-through writes of 10 Gb/s
ports, and the first read tier cut-through reads for 10 Gb/s egress channels.
Other cut-through lines come next, then the rest.

rbt_edit pulses o_tx_done[ch] when the last beat of a frame is accepted by
the MAC.

2.5 Cut-Through Latency
-----------------------

The table gives the budget of each step for an express frame from a 10 Gb/s
port to an idle egress, from its first beat in to its first beat out. The
event pipeline is given its budget of 10 cycles. Under load a cut-through line
of a 10 Gb/s egress waits at most for the line of the other 10 Gb/s port at
the read slot, one slot of 2 cycles. The lines that the reader needs first
are written before the dequeue, so the write slot adds nothing.

.. table:: Cut-through latency budget from a 10 Gb/s port

   ========================================  ======  ===========================
   Step                                      Cycles  Held by
   ========================================  ======  ===========================
   receive to START                          14      parser, header complete
   event pipeline                            10      rbt_psfp, buffer admission,
                                                     rbt_frer
   enqueue to valid head                     3       result read, job FIFO,
                                                     copy into the head cache
   head to dequeue                           1       guard result ready ahead
   descriptor lookup and open                2       descriptor RAM
   read slot phase                           0 to 1  slot phase
   read slot, other 10 Gb/s reader           0 to 2  under load only
   line read to first word                   4       three-cycle return, line
                                                     FIFO
   first word to first beat                  1       editor output register
   total                                     35 to   target 48
                                             38
   ========================================  ======  ===========================

The event pipeline takes 17 cycles on this tree (rbt_psfp 7, buffer admission
4, rbt_frer 6), so `make test` (``cut_through_latency``) measures 42 to 43
cycles on an idle egress, 10 or 1 Gb/s, and at most 43 with the other ports
loaded. The steps from the enqueue onward take 11 to 12 cycles, or 14 under
load, so the target holds up to an event pipeline of 20 cycles.

The editor runs dry on the last word of a short frame unless the END verdict
reaches the readers early enough, because that word waits for the verdict.
The first-beat latency must exceed the time from the last beat in to the
verdict at the readers by about the wire time of the last line (13 cycles at
10 Gb/s) plus the few cycles from the verdict to the editor. With the
verdict taken at the admission output, the difference is the lead of START
over END at the parser (about 9 cycles) plus rbt_frer and the steps from the
enqueue onward, 26 cycles on this tree. A shorter rbt_frer, or a verdict
taken later than the admission output, takes cycles off that difference, and
a shorter rbt_psfp or admission stage does not change it.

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
ports with reservations, on which rbt_sched refuses shaper changes.

rbt_admit pulses o_flip only while i_table_busy is low. o_flip_pending is
high from the push of a request with the flip flag until it is committed or
refused, and rbt_ingress refuses shadow writes during that time.

3.3 Interrupt Events
--------------------

Each unit pulses its interrupt event for one cycle. rbt_regs sets the
matching IRQ_STATUS bit.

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
   stream table buckets  8 x 512    from next-state values      unchanged
   queue links           4,096      at the reload pick          unchanged
   node pool             4,096      at the issue                one cycle more
   ====================  =========  ==========================  ================

In the stream table the next-state values are the read stage valid, the hash
of the key in the hash stage, the bank (active_nxt for a DA key, active_r for
the SA key that follows it), the control state and the copy index. A queue
link entry holds the next node and the contents of that node, so a reload
reads one RAM and no RAM address is taken from another RAM's read data. The
head cache takes the reload data straight from the link RAM in the second
reload stage. The extra cycle of the node pool is covered by the prefetch
FIFO of free nodes, and the free node count includes both read stages.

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
the RTL, so that layout can take the design one unit at a time from
syn/config.mk and syn/rbt_top.sdc. No logic is optimised across unit
borders. The cells and registers of each unit are given below, as
``make synth`` reports them. The top level holds only the wiring between
the units.

.. table:: Cells and registers by unit

   ===========  ========  =========  ==================
   Unit            Cells  Registers  Layout
   ===========  ========  =========  ==================
   rbt_ingress    70,298     17,067  whole
   rbt_psfp       60,671     13,493  whole
   rbt_frer       26,217      5,868  whole
   rbt_buffer    229,412     60,867  by sub-unit, below
   rbt_sched     299,010     63,768  by sub-unit, below
   rbt_edit       65,775     15,594  whole
   rbt_admit      56,430     14,232  whole
   rbt_regs        1,350        258  whole
   rbt_top             8          0  wiring only
   total         809,171    191,147
   ===========  ========  =========  ==================

rbt_sched and rbt_buffer are past 200,000 cells. rbt_sched holds eight equal
copies of rbt_sched_port, which is laid out once and placed eight times.
rbt_buffer holds eight copies of rbt_buf_wr and sixteen of rbt_buf_rd, laid
out once each, and the cell store, links and queues as the remainder. The
macros of each unit stay inside its own layout.

4.5 Timing
----------

Setup is timed at the slow corner with ideal clocks and unbuffered nets, so
a net that drives many macro pins shows its full load. Every RAM address,
enable and write data net that reaches more than a few macro pins therefore
starts at a register of its own (section 4.2), and a RAM address is never
taken from the read data of another RAM. The paths that still miss the
clock lie in control logic and are listed by unit with the measured results
in the README.

Hold at the fast corner is timed before clock tree synthesis and hold
repair. A staged register drives its macro pins through no logic, so these
paths show negative hold slack against the macro hold time of 50 ps and the
clock uncertainty of 40 ps until layout inserts delay on them.
