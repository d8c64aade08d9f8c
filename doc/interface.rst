..
   ============================================================================
   interface.rst : ports, registers and behavior seen outside the bridge
   ============================================================================

########################################
Rebab-TSN Interface Specification
########################################

1 Design
========

Rebab-TSN is an eight-port time-sensitive Ethernet bridge in one clock domain
at 480 MHz. Ports 0 and 1 run at 10 Gb/s and ports 2 to 7 at 1 Gb/s. Every
port attaches to a MAC client over 64-bit AXI4-Stream interfaces. A received
frame is parsed, identified as a stream, filtered and policed, passed through
frame replication and elimination, stored once in a shared buffer, queued per
egress port and traffic class, released by time-aware gates and credit-based
shapers, rebuilt with the egress tags and sent. Configuration, statistics and
admission requests use an AXI4-Lite slave.

This document specifies everything that can be observed at the ports and
registers. It is the reference for the testbench and its transaction-level
model. Internal structure is described in the Microarchitecture document.

Two parameters select the build.

.. table:: Build parameters

   ==========  =======  =====================================================
   Parameter   Default  Effect when 0
   ==========  =======  =====================================================
   FRER_EN     1        No sequence generation or recovery. Frames keep no
                        R-TAG at egress. The FRER window answers SLVERR.
   PREEMPT_EN  1        The preemptable transmit channels stay idle and every
                        class uses the express channel. o_mm_hold stays low.
   ==========  =======  =====================================================

2 Ports
=======

Receive and transmit signals are packed arrays indexed by port. Bit slice
``[p]`` belongs to port p.

.. table:: Top-level ports of rbt_top

   ====================  ===  =========  ===========================================
   Signal                Dir  Width      Description
   ====================  ===  =========  ===========================================
   i_clk                 in   1          core clock, 480 MHz
   i_rst_n               in   1          synchronous reset, active low
   i_time_ns             in   64         network time in ns, valid every cycle
   i_rx_tvalid           in   8          receive beat valid
   o_rx_tready           out  8          receive beat accepted
   i_rx_tdata            in   8 x 64     receive data, first byte in bits 7:0
   i_rx_tkeep            in   8 x 8      receive byte enables
   i_rx_tlast            in   8          last beat of a frame
   i_rx_tuser            in   8          with tlast, the frame is bad
   o_txe_tvalid          out  8          express transmit beat valid
   i_txe_tready          in   8          express transmit beat accepted
   o_txe_tdata           out  8 x 64     express transmit data
   o_txe_tkeep           out  8 x 8      express transmit byte enables
   o_txe_tlast           out  8          last beat of a frame
   o_txe_tuser           out  8          with tlast, abort the frame
   o_txp_*               out  as txe     preemptable transmit, same set
   i_txp_tready          in   8          preemptable transmit beat accepted
   o_mm_hold             out  8          MAC merge hold request
   o_gate_state          out  8 x 8      operational gate states, bit c = class c
   i_axil_aw*, w*, b*    --   --         AXI4-Lite write channels, 32-bit data
   i_axil_ar*, r*        --   --         AXI4-Lite read channels
   o_irq                 out  1          interrupt, level, active high
   ====================  ===  =========  ===========================================

The AXI4-Lite signals are awvalid, awready, awaddr[31:0], wvalid, wready,
wdata[31:0], wstrb[3:0], bvalid, bready, bresp[1:0], arvalid, arready,
araddr[31:0], rvalid, rready, rdata[31:0] and rresp[1:0]. There are no prot
signals.

3 Client Interfaces
===================

3.1 Receive
-----------

A frame arrives as consecutive beats from DA to the end of the payload,
without preamble and without FCS. The MAC has already checked the FCS and
marks a bad frame by asserting tuser with tlast. tdata[7:0] carries the first
byte of the beat. tkeep is all ones on every beat but the last, and on the
last beat it has 1 to 8 ones contiguous from bit 0. Within a frame the MAC
presents beats at its line rate, and a beat may be late by at most one beat
time. Gaps of any length can occur between frames. A cut-through copy relies
on this pace, because the bridge sends the copy while the frame arrives.

The bridge asserts o_rx_tready while it is out of reset and initialized. It
deasserts it only while the port write FIFO is full, which cannot happen at
line rate, and never while another frame is dropped. The MAC is expected to
deliver at most line rate, which is one beat per 6.4 ns at 10 Gb/s and one
beat per 64 ns at 1 Gb/s, with 20 bytes of preamble and gap between frames.

The following frames are dropped and counted per port. The length is counted
as received, without FCS.

.. table:: Receive errors

   ==============  ==========================================================
   Error           Condition
   ==============  ==========================================================
   FCS             tuser asserted with tlast
   Runt            fewer than 60 bytes
   Oversize        more than 1,518 bytes once the VLAN tag and R-TAG are
                   removed
   Malformed       tkeep not all ones before the last beat, or not
                   contiguous from bit 0, or zero on the last beat
   ==============  ==========================================================

A frame with several errors is counted once, under the first of malformed,
FCS, runt and oversize.

3.2 Transmit
------------

Each port has an express channel (o_txe_*) and a preemptable channel
(o_txp_*). A frame leaves as consecutive beats with no gap in tvalid from the
first beat to the last, without preamble and without FCS. tkeep follows the
receive rules. A frame shorter than 60 bytes after editing is padded with zero
bytes to 60. tuser on the last beat tells the MAC to send the frame with a bad
FCS (abort). The MAC may hold tready low at any time, and it accepts beats no
faster than its line rate, one beat per 6.4 ns at 10 Gb/s and per 64 ns at
1 Gb/s on average over a frame.

The guard band (section 4.6) counts the transmission of a frame from its
first beat at line rate. It holds only while the MAC, once it has accepted
the first beat of an express frame, accepts the rest at its line rate. A MAC
that holds tready low for longer delays the end of the frame by as much, and
the bridge does not see the delay.

A frame of a class that is express on its egress port (EXPRESS_MAP) leaves on
the express channel and any other frame on the preemptable channel. The MAC
merge sublayer interleaves the two. While o_mm_hold[p] is high the sublayer
must not start or resume preemptable fragments on port p. Without preemption
every frame leaves on the express channel.

3.3 Reset Contract
------------------

The MACs share i_rst_n with the bridge. A MAC drops a frame that reset cuts,
in both directions, so that a cut frame is never spliced onto the next one.
After reset the receive MAC resumes at the start of a new frame. The bridge
discards every frame in flight when reset is asserted.

3.4 Time
--------

i_time_ns is the 802.1AS time in nanoseconds from the time unit. It is
sampled every cycle and normally advances by about 2.083 ns per cycle, that
is by 2 or 3 ns from one sample to the next. A sample that advances the
time by more than 3 ns is a move. A step is declared when the sampled time
goes backward, or forward by more than TIME_STEP_THRESH ns in one cycle.
Only a step restarts the gate lists (section 5.5), and each step counts in
STEP_COUNT. Every other move is ordinary time, which the gate lists follow
by the rules of sections 5.1 and 5.3.

TIME_STEP_THRESH takes values from 0 to 16, and a write of a larger value
answers SLVERR. A forward move of more than 16 ns is therefore always a
step. TIME_STEP_THRESH must be at least 3 for the lists to run. With a lower
value the normal advance of 3 ns is a step (below 2, the advance of 2 ns as
well), so the lists restart every few cycles and their gates stay closed.

4 Frame Processing
==================

4.1 Parsing
-----------

A frame may carry one C-VLAN tag (TPID 0x8100) after the SA, and one R-TAG
(EtherType 0xF1C1, 16 reserved bits, 16-bit sequence number) after the VLAN
tag or after the SA. Both are removed, so the stored frame is DA, SA,
EtherType and payload. An untagged frame takes the port default VID and PCP
from PORT_CFG. A frame whose VLAN tag has VID 0 (priority tagged) takes the
default VID and keeps its PCP. The traffic class is PCP_MAP[PCP] of the
ingress port unless a stream gate gives an IPV.

The stored length is the received length less 4 for a VLAN tag and 6 for an
R-TAG.

4.2 Identification and Forwarding
---------------------------------

The stream table maps a key to a stream handle (0 to 1,023) and an egress port
mask. Two kinds of key exist: null-stream (DA, VID) and source (SA, VID). Every
frame looks up both, and the null-stream entry wins when both match. A frame
with a match is forwarded to the entry mask. A frame without a match is best
effort and is forwarded to the default egress mask of its ingress port. The
ingress port is always removed from the mask. There is no address learning.
A frame with an empty mask is dropped without a count.

The table has an active bank, used by frames, and a shadow bank, written by
software. Commands (section 6.3) insert and delete keys in the shadow bank,
read either bank and flip the banks. A flip makes the shadow bank active for
every frame whose lookup starts after the flip. A frame is looked up at its
second beat, so a frame whose second beat arrives after the FLIP write
response uses the new bank. Right after the flip the
hardware copies the new active bank into the new shadow bank, and commands
wait for the copy to finish. The table holds at most 1,024 keys per bank. An
insert may fail with FULL below that number only when both candidate buckets
and the 16-entry stash are full, which is rare at up to 1,024 keys.

4.3 Filtering and Policing
--------------------------

A frame with a handle whose stream filter is enabled is counted as matching
and checked in this order:

1. A blocked filter drops the frame (gate drop counter).
2. If the filter names a stream gate, the frame takes the state of that gate
   in the cycle in which the filters read it for its START event, which
   follows the header beat as given below. A closed gate drops the frame
   (gate drop counter). An open gate entry with an IPV sets the frame class
   to that IPV.
3. When the frame ends, a stored length above MAX_SDU (when MAX_SDU is not
   0) drops it (SDU drop counter) and blocks the filter if BLOCK_OVERSIZE is
   set.
4. If the filter names a flow meter, the frame is metered with its stored
   length. A red frame is dropped (red drop counter). A yellow frame is
   dropped if DROP_YELLOW is set and otherwise leaves with DEI set. A
   cut-through copy has sent its tag before the color is known, so it keeps
   its received DEI, and a red or dropped yellow copy is aborted.
5. A frame that passes every check counts as passing.

The header beat is the receive beat that completes the header: the second
beat of an untagged frame, and the third beat of a frame with a VLAN tag, an
R-TAG or both. Counted from the cycle in which the header beat is accepted
(tvalid and tready both high), the filters read the stream gate after a
fixed number of cycles plus the cycles that the START event waits for the
stream table lookup and for the entry into the event pipeline. The stream
table lookup of a tagged frame starts from its second beat, so its fixed
part is the later of 6 cycles after the header beat and 11 cycles after the
second beat. It is 6 when the second beat is accepted 5 or more cycles
before the header beat, as at 1 Gb/s, 7 or 8 on the line-rate schedule of a
10 Gb/s port, and at most 10 when the two beats come back to back. The gate
read falls within the window given in the table below.

.. table:: Stream gate read, in cycles after the header beat is accepted

   ============  =======================  ==========  ========  ===========
   Port speed    Frame                    Fixed part  Wait at   Gate read
                                                      most
   ============  =======================  ==========  ========  ===========
   10 Gb/s       untagged                 11          37        11 to 48
   10 Gb/s       VLAN tag, R-TAG or both  6 to 10     37        6 to 47
   1 Gb/s        untagged                 11          48        11 to 59
   1 Gb/s        VLAN tag, R-TAG or both  6 to 10     48        6 to 58
   ============  =======================  ==========  ========  ===========

The wait is 0 while no other port receives. A START waits only for two
shared resources, and every figure in the table is derived from the design
rules and from the spacing of frames at line rate, runts included. The
stream table starts one lookup every second cycle, and a port asks for one
lookup at a time. A lookup therefore has at most eight lookups of other
ports ahead of it from a 10 Gb/s port (16 cycles) and nine from a 1 Gb/s
port (18 cycles), counting a second lookup from each other 10 Gb/s port.
The entry arbiter issues one event per cycle, express STARTs first, and a
START waits only while it issues events of other ports. These are at most
the two events that each other port can hold, the events of the shortest
frames that the other 10 Gb/s ports receive meanwhile and, at 10 Gb/s, the
END of the previous frame of the same port, which gives 21 cycles at
10 Gb/s and 30 cycles at 1 Gb/s. Register accesses, stream table commands
and flips, and the operations of replication and elimination never delay a
START.

Frames without a handle, or whose filter is disabled, skip filtering.
The filter row of a frame (FILTER_CFG and MAX_SDU) is read once, when its
START event enters filtering, and the END of the frame is checked against
that row. A write of either register applies to every frame whose header
completes after the write response. A frame whose header completed before
the response, but whose START still waited for the entry arbiter, may be
checked against either row. An oversize END blocks its filter when
BLOCK_OVERSIZE was set in the row of its frame, even if software cleared
BLOCK_OVERSIZE and the blocked flag after the frame started. MATCHING counts when the header completes.
A frame that ends in or before its header beat may or may not count as
matching. A frame already dropped by an
earlier check (for example a receive error) counts as matching only. A
yellow frame dropped by DROP_YELLOW counts in RED_DROP.

The meters follow the MEF 10.3 two-rate three-color algorithm. Buckets are
updated when a frame ends, from the elapsed core cycles, so a time step has no
effect on policing. Rates are in units of 2^-20 bytes per cycle. Color-aware
meters take DEI as the incoming color (1 yellow). With MARK_ALL_RED, the first
red frame sets the meter RED_STATE, and while both are set every frame is
red. Software clears RED_STATE. A meter starts with full buckets after reset, and a
write of CBS or EBS fills that bucket.

4.4 Replication and Elimination
-------------------------------

Each handle may select one generation function and one recovery function
(FRER_SEL). A generation function owns a 16-bit counter. Every frame of the
handle takes the next number, which wraps from 65,535 to 0, and every egress
copy carries an R-TAG with it. A frame is numbered when it ends, or when its
header completes if it is cut through.

A recovery function runs the 802.1CB vector recovery algorithm on frames
that end complete and good and pass filtering and buffer admission. A frame
without an R-TAG is counted as tagless and passed. A frame whose number lies
outside the history window is rogue and discarded. A number seen before in the
window is discarded. Any other number passes. A rogue frame counts in ROGUE
only, and only a number below the highest one passed counts as out of order.
The function resets when no frame has passed
for RESET_TIMEOUT microseconds, or on a write to RCV_CFG. After a reset the
next frame is taken as it comes (TakeAny). A frame that passed recovery leaves
without an R-TAG. A frame that arrived with an R-TAG and meets no recovery
function leaves with the same R-TAG, unless generation renumbers it.

The first frame taken after a reset marks every lower number of the history
as seen, so later copies of older numbers are discarded. A frame without an
R-TAG counts as tagless only and does not restart the reset timer.
RESET_TIMEOUT must exceed the largest delay between the two paths, because a
reset lets a late copy pass again.

With IN_ORDER set, a passed frame whose number is ahead of the next expected
number is held until the missing numbers arrive or HOLD_TIMEOUT microseconds
pass. Held frames then leave in sequence order, and each number given up on
counts as lost. The hold timer starts when a frame is held while none is, and
when it expires every missing number up to the highest one passed is given
up. HOLD_TIMEOUT 0 means no hold timeout. A frame whose number was already
passed or given up is discarded. A passed frame that is the history length or
more ahead of the next number to leave makes the function give up the
numbers that fall out of the history, each counted as lost. A reset of a
function that holds frames takes effect once they have left in order. Frames
that arrive meanwhile are judged against the old state with the written
history length, and one that passes the vector algorithm withdraws the reset
even when the release of the held frames then discards it. A timeout takes effect
between its setting and its setting plus 2 us. RESETS counts timeout resets
and writes of RCV_CFG, and only a timeout raises the FRER interrupt event.
Frames of a recovery function are never cut through.

4.5 Buffer Admission and Queueing
---------------------------------

The buffer holds 2,048 cells of 128 bytes and 4,096 queue nodes. A frame uses
ceil(stored length / 128) cells and one node per egress copy. Each class has
a reserved pool and a limit in the shared pool, for cells and for nodes. The
shared pool holds the cells (nodes) not reserved by any class. A frame is
admitted when its header completes only if its charged class can take a
maximum-size frame (12 cells) and one node per copy, either from its own
reserved pool or within its shared limit and the free shared pool. Otherwise
it is dropped and counted per class. The hold falls back to the cells
actually used when the frame ends.

A copy is queued at (egress port, frame class) unless it is demoted. A copy
is demoted to the PORT_BE_CLASS of its egress port when its class is at or
above the lowest class in RESERVED_CLASSES of that port and its handle is not
admitted on that port (section 7). PORT_BE_CLASS must lie below that lowest
class. A frame is charged to the class of its copies. A frame whose copies
fall in two classes is charged to both, and it is dropped only on the demoted
ports when only the best-effort class lacks room.

Within a queue, frames leave in the order they were enqueued. A store-and-
forward frame is enqueued when it ends. A cut-through frame is enqueued when
its header completes.

4.6 Transmission Selection
--------------------------

Each channel serves its classes by strict priority, class 7 highest. A class
is eligible when its queue holds a frame, its gate is open, the guard band
allows the head frame and, for a credit-shaped class, its credit is not
negative. The guard band allows a frame only if its transmission, with
preamble, IFG, inserted tags, padding and FCS, ends no later than the close
of its gate, counted from the time the frame will start on the wire. While a
list change is pending, the remaining open time is bounded by the first entry
of the new list. It ends no later than the change time plus the time for
which the first entries of the new list keep the gate open, in whichever
cycle of the running list the change time lies. From T (section 5.2) until
the change time is valid, the change is taken to happen at once. A frame
released before T, or up to two cycles after it, is checked against the
running list alone. The head of a cut-through frame is checked as section
4.7 gives.

A copy of a store-and-forward frame whose stored length exceeds QMAX_SDU of
its queue class on its egress port (the class after demotion) is discarded
when it reaches the head of its queue. It is not sent, takes no wire time
and no guard band time, is charged to no shaper and does not wait for its
gate. It is counted in SDU_DROPS of the port and not in the transmit
counters. A frame with a stored length of QMAX_SDU or less is sent. A
cut-through copy is never discarded this way and stops at QMAX_SDU as
section 4.7 gives. QMAX_SDU counts stored bytes (section 4.1), without the
tags that the editor inserts, here and in section 4.7, and it lies between
60 and 2,047 (section 6.7).

Credit-based shapers follow 802.1Q clause 8.6.8.2. Credit rises at
IDLE_SLOPE while the class has a frame waiting and is not transmitting, falls
at SEND_SLOPE while it transmits, is limited to HI_CREDIT and LO_CREDIT, and
is frozen while the class gate is closed. Without a frame waiting and while
the class does not transmit, positive credit is reset to 0 and negative
credit rises at IDLE_SLOPE up to 0.

4.7 Cut-Through
---------------

A frame is cut through when all of these hold when its header completes:
CUT_THROUGH_EN is set, its class after demotion is express on every egress
port, the queue
of its class is empty and the express channel is idle on every egress port,
every egress port is no faster than the ingress port, and its handle has no
recovery function. Its first beat leaves within 48 cycles of its first beat
in when it comes from a 10 Gb/s port and no other cut-through frame competes.
If the frame then fails at its end (receive error, SDU, meter), every copy
ends with tuser set and is counted as aborted. A copy that has not sent its
first beat by then is discarded without a beat and is not counted. A copy of a
frame whose stored length exceeds QMAX_SDU of its class ends with tuser at
the last 16-byte word of the stored frame that ends at or below byte
QMAX_SDU, so it never overruns its gate. It sends floor(QMAX_SDU / 16) x 16
stored bytes, for example 512 for a QMAX_SDU of 512 and 720 for one of 723.
A stopped copy shorter than 60 bytes is padded to 60 bytes as any short
frame is (section 3.2), with tuser on its last beat.
A frame with a stored length of QMAX_SDU or less is sent whole. The bytes of
an aborted copy after its first 12 are undefined, and the copy may run past
the length of its frame until the verdict, never past the QMAX_SDU stop.

The length of a cut-through frame is not known while it runs, so the guard
band checks its head at QMAX_SDU of its class with both the VLAN tag and the
R-TAG counted, whether or not the copy carries them. Once the frame has ended
good, its own wire time replaces that charge, and the next frame of the
channel is released as if the cut-through frame had been stored. A head
whose frame has already ended good, with at most QMAX_SDU bytes of its class,
is checked as a stored frame of that length, and a head whose frame has ended
with a drop as a 60-byte frame.

A copy that ends with tuser is charged for what it sent. Its charge is
replaced, within three cycles of the END verdict or of the stop at QMAX_SDU,
by the wire time of a stored frame whose length is at least the bytes that
the copy sent and at most 8 bytes more, padded to 60. The next frame of the
channel is then released as if that stored frame had been sent. A copy
discarded without a beat is charged as a 60-byte frame. The charge of a copy
is replaced once, at the first of the two events, so a copy whose frame
ends good and which is then cut at QMAX_SDU keeps the stored length of its
frame. A length above the charge leaves the charge in place.

With W(n) the wire time of n bytes plus 24 at the line rate, and N the bytes
that an aborted copy sent with its tags, the first beat of the next frame of
its channel, when one waits, comes no earlier than W(max(N, 60)) after the
first beat of the copy, and no later than W(max(N + 8, 60)) plus 114 ns plus
the start latency of that frame, because the scheduler takes the next frame
once the wire time left is at most 114 ns.

A credit-based shaper charges a cut-through frame of its class the same way.
The class counts as transmitting for the QMAX_SDU charge until the charge of
the copy is replaced, and then for the wire time that replaces it, so the
credit left after the frame equals that of a stored frame of that length.

4.8 Editing
-----------

Each copy is rebuilt as DA, SA, a VLAN tag, an R-TAG, then EtherType and
payload. The VLAN tag is present unless the frame VID equals UNTAG_VID of the
egress port and UNTAG_EN is set. Its PCP is CLASS_PCP_MAP[c] of the egress
port, with c the class of the copy after demotion. Its DEI is the frame DEI,
and its VID is the frame VID. The
R-TAG is present when the copy carries a sequence number (section 4.4), with
the reserved field 0.

4.9 Ordering
------------

Frames of one stream from one ingress port to one egress port leave in the
order they arrived, as long as the stream stays in one class and its
admission on that port does not change. A frame that takes another class
(IPV change, demotion change) may pass or be passed by earlier frames of its
stream.

5 Time-Aware Gates
==================

5.1 Gate Control Lists
----------------------

Each port has a gate control list of up to 128 entries in an admin bank and
an oper bank. An entry holds eight gate states (bit c for class c, 1 open),
an operation and a time interval in ns. The operations are SetGateStates (0),
SetAndHoldMAC (1) and SetAndReleaseMAC (2). With GATE_ENABLE clear every
gate of the port is open and o_mm_hold is low. The oper list keeps its
position and applies again when GATE_ENABLE is set.

The oper list runs cycles of OPER_CYCLE_TIME ns starting at its base time.
Entry i starts at the sum of the intervals of entries before it. The last
entry is cut short at the cycle end, and if the intervals end before the
cycle end the last entry state holds until then. o_gate_state[p] shows the
gate states of the current entry. It changes in the first or second cycle
whose sampled time is at or after the edge. Cycle n begins at the rising
edge that samples i_time_ns, and an output that changes in cycle n takes its
new value at that edge.

The edge rule holds for either of two kinds of time between steps. The
first advances by at most 16 ns over any seven consecutive cycles, for
example a time unit with a tick of 4 or 8 ns. The second is the time of a
480 MHz clock with phase corrections. Its moves (section 3.4) lie at least
256 cycles apart, and with each move counted as 3 ns it advances by at most
17 ns over any seven consecutive cycles and by at most 240 ns over any 112.
A time that advances by 3 ns in every cycle is of neither kind. Under a time
of neither kind the gate states still follow the list in order, but an edge
can show later than the rule allows, and a list change does not wait for
entries of the old list that show late, so these can be skipped.

Every entry interval of a port list and its cycle time are at least 16 ns.
This is a limit of this specification, and a list change that breaks it is
refused (section 6.7).

o_mm_hold[p] rises at the start of a SetAndHoldMAC entry and falls at the
start of a SetAndReleaseMAC entry. SetGateStates leaves it unchanged. Each
sample applies, in list order, the operations of every entry that starts
after the previous sample and at or before this one. This includes an entry
that no sample falls in, which happens when the cycle end or a list change
cuts the entry to less than one cycle. o_mm_hold changes in the same cycle
as the gate states of the entry shown from that sample and shows only the
net value of these operations, never a one-cycle pulse of the earlier one.
Under the limits of this section at most two such entries can arise: the
last entry of a cycle, cut short by the cycle end, and entry 0 of the next
cycle, cut short by a change time less than 16 ns after its start. An entry that
would start at or after the change time never runs, and its operation is
not applied.

5.2 List Change
---------------

Software writes the admin list and parameters and then sets CONFIG_CHANGE.
The request passes through the admission queue (section 7.6). If it is
approved, its change time is computed from the time T sampled in the cycle
after the approval. The change time is the first of ADMIN_BASE_TIME + n x
ADMIN_CYCLE_TIME, for n = 0, 1, 2 and so on, that is at or after T + 256 ns.
It is ADMIN_BASE_TIME when the base lies at least 256 ns after T, and a base
less than 256 ns ahead of T is handled as one in the past. The 256 ns cover
the calculation, so the change time still lies ahead when it becomes valid.
If the list is restarting (section 5.5) when the change is approved, or a
time step comes before the change time is valid, the calculation is
made again once any restart has found its entry, and T is sampled at that
point. At the change time the admin list becomes the oper list. If no oper list
runs, the gates hold ADMIN_GATE_STATES until the change time. A step
whose first sample lies at or after the change time of a port that
runs no list yet makes the admin list the oper list in the same cycle and
restarts it (section 5.5), so that it opens at the entry that holds the
time and not at entry 0.

LIST_STATUS bit 0 (pending) is set by the CONFIG_CHANGE write and cleared
when the change happens or is refused. While it is set the admin registers
and entries are frozen, including the time the request waits in the
admission queue, and a write to them answers SLVERR. A PORT_CTRL write that
sets CONFIG_CHANGE or changes ADMIN_GATE_STATES answers SLVERR then, and one
that changes only GATE_ENABLE is taken unless the settings of the port are
locked (section 6.9). Such a change leaves the pending change as it is, so
that change is approved, placed and made as if GATE_ENABLE had not changed,
and GATE_ENABLE only selects whether the gates follow the lists (section
5.1). LIST_STATUS bit 3
(change time valid) is set once the change is approved and its change time
is computed, and it is cleared when the change happens or is refused.
CHANGE_LO and CHANGE_HI hold the change time while bit 3 is set and are
undefined otherwise. Bit 3 is set at most 74 cycles (154 ns) after T, so software
that reads the change time polls bit 3. Seen from the register accesses, T
lies between the CONFIG_CHANGE write and the read that finds bit 3 set.

If the oper cycle that contains the change time began less than
OPER_CYCLE_EXT ns before it, the cycle before it is extended to the change
time and no new cycle starts. Otherwise the current cycle is cut short at the
change time. In an extended cycle entry i still starts at the sum of the
intervals before it, so entries that begin after the nominal cycle end take
their turn and the last entry holds until the change time. After a change the
new oper list is also kept in the admin bank.

An extension needs the nominal end of the cycle that it extends to lie at or
after T + 256 ns, the earliest change time. The table below gives the outcome
of a change with change time C, where E is the start of the oper cycle that
contains C (the last cycle start at or before C).

.. table:: Change near its approval

   ======================================================  ==========================
   Condition                                               Outcome
   ======================================================  ==========================
   no oper list runs, OPER_CYCLE_EXT is 0, or C equals E   change at C
   C - E at least OPER_CYCLE_EXT                           cycle cut short at C
   C - E below OPER_CYCLE_EXT, E at or after T + 256 ns    cycle before C extended
   C - E below OPER_CYCLE_EXT, E before T + 256 ns         change refused
   ======================================================  ==========================

A refused change leaves the oper list running as if no change had been
requested. LIST_STATUS bits 0 and 3 are cleared, bit 2 is set and
IRQ_STATUS.SWAP is set, as for a change refused by admission (section 7.5). The refusal is made before T + 256 ns. Admission approved the change
before T, so it is counted in LIST_ACCEPTED. CHANGE_MIN_LO and CHANGE_MIN_HI
hold T + 256 ns of the last change time computed on the port.

A change that is refused at its placement can show bit 3 for a few cycles
before bits 0 and 3 clear, so software that waits for the change time polls
until bit 3 is set or bit 0 is clear. The table and the refusal deadline hold
when no time step falls between T and the change time. A step in that
time restarts the list (section 5.5), the change keeps its
change time and its T, and it is placed again by the same table against the
restarted list. When the change time passes before the restart ends, the
restart first finds its entry in the old list, at most 250 cycles after the
first sample of the step. The admin list then becomes the oper list with the
first sample at or after the change time that comes after the entry is
found, and restarts in turn. LIST_STATUS, IRQ_STATUS.SWAP and the OPER
registers show the change from that sample on. The gates stay closed throughout and open with the entry
of the new list that holds the time, so no entry that the schedule has left
is shown.

5.3 Stream Gates
----------------

The 64 stream gates follow the same rules with 16 entries per list,
extended cycles included, except for the change time. The refusal of a
change near its approval (section 5.2) does not apply to stream gates. An
entry holds the gate state (open or closed), an optional IPV and an
interval. Stream gate changes do not pass through admission. The change time
of a stream gate is the first of ADMIN_BASE_TIME + n x ADMIN_CYCLE_TIME, for
n = 0, 1, 2 and so on, that is at or after a time T sampled between the
SG_CTRL write with CONFIG_CHANGE and its answer. A change time that lies less
than 500 ns after T can change the state late, at the latest 230 cycles after
T. While a change is pending, SG_CTRL accepts writes that leave
CONFIG_CHANGE clear, and the other admin registers answer SLVERR. A disabled
stream gate is open with no IPV, and its list keeps running.

Every entry interval of a stream gate list and its cycle time are at least
500 ns, and no used entry starts less than 500 ns before the cycle end, so
that the edges of a running list lie at least 500 ns apart. Let S(k) be the
sum of the intervals of entries 0 to k - 1. A CONFIG_CHANGE answers SLVERR
and leaves no change pending, as a list of length 0 or above 16 does, when
SG_CYCLE or
the interval of one of the first SG_LEN entries lies below 500 ns, or when
an entry k below SG_LEN has SG_CYCLE - 500 ns < S(k) < SG_CYCLE. An entry
with S(k) at or after SG_CYCLE is accepted. It never runs in a cycle of
SG_CYCLE and runs only in a cycle extended to a change time. The check
reads the used entries one at a time before the write is answered, which
adds about 5 cycles per entry after the first to the answer.

Let E1 be the first cycle whose sampled time is at or after an edge of a
stream gate. The state that frames see changes in cycle E1 + 1, as for a
port gate, and a frame takes that state in the cycle given in section 4.3,
6 to 59 cycles after its header beat. A frame whose header beat is accepted
shortly before an edge can therefore already see the new state. This holds
for every edge that lies at least 500 ns after the edge before it on the
same gate, for all 64 gates switching in the same cycle, and whatever
register accesses to the stream gates, list changes and restarts of other
gates are in progress.

Two edges of one gate can lie closer than 500 ns when a list change cuts a
cycle short or extends it. The later edge then changes the state in cycle
E1 + 1, or at the latest 150 cycles after the cycle E1 of the edge before
it.

An edge is applied from a sample only when the sample before it lies at
most 64 ns before the edge. Because TIME_STEP_THRESH is at most 16, a
forward move of more than 64 ns is always a step, after which the gate
restarts (section 5.5).

5.4 List Analysis
-----------------

When a list is committed (CONFIG_CHANGE approved), its summaries per class
are readable in the analysis registers. CLOSED_MAX is the longest run in
which the class gate is closed, OPEN_MIN the shortest open run, and
LEAD_CLOSED and TRAIL_CLOSED the closed runs at the start and the end of the
cycle. Runs wrap from the end of the cycle to its start. A class whose gate
never closes has CLOSED_MAX 0 and OPEN_MIN 0xFFFFFFFF. A class whose gate
never opens has CLOSED_MAX 0xFFFFFFFF, OPEN_MIN 0, and LEAD_CLOSED and
TRAIL_CLOSED equal to the cycle time. A port with GATE_ENABLE
set and no oper list yet reports OPEN_MIN 0, so admissions on it are refused
as INFINITE until its first list change. All values are in ns. The admin
summaries read 0 while no change is pending.

5.5 Time Steps
--------------

After a step every running list restarts. A step that reaches the change time
of a port that runs no list yet restarts the new list in the same way
(section 5.2). The list finds its position in the cycle from the new time,
which takes a few hundred cycles, and then continues from the entry that
holds that position. A time that lies in the extension of a cycle before a
pending change (section 5.2) belongs to the extended cycle, so the list
continues from an entry of that cycle, one that starts past its nominal
end included. A restarting port list keeps every gate of the port closed and
sets LIST_STATUS bit 1. The gates close at the first sample after the step,
in place of any edge that this sample reaches, and they open again
with the entry that holds the time at which the restart ends, which may lie
in a later cycle than the one the restart began in. A pending change keeps
its change time. A step during a restart starts it again, and the restart
of a port list ends at most 1,000 cycles after the last step.

o_mm_hold[p] keeps its value while the list restarts (LIST_STATUS bit 1
set), also when a change time passes in that time. It changes in the cycle
in which the gates open again, to the operation of the last SetAndHoldMAC or
SetAndReleaseMAC entry at or before the entry found in its cycle. If there
is none, it takes the operation of the last such entry that starts before
OPER_CYCLE_TIME, that is the last one that runs in a cycle that no change
cuts short or extends, and a list without such entries leaves it unchanged.

Let S be the cycle of the first sample after a step, so that the step is
declared in cycle S + 1. A running stream gate restarts and keeps the state
that frames saw in cycle S + 1. This is the state of its list at the sample
of cycle S - 1, moved on by the next edge when that edge lies at most 64 ns
after that sample and a forward step reaches it. It leaves the restart once its list has found the entry that holds the current
time and its next edge lies ahead of that time, and it then shows that
entry. A time that lies in the extension of a cycle before a pending change
(section 5.2) belongs to the extended cycle. A stream gate whose list has not
started yet, and that a step takes past its change time, swaps in cycle
S + 1, or in cycle S when the change time lies at most 64 ns after the
sample of cycle S - 1, and restarts in the same way. SG_STATUS bit 1 (restarting) is set from
cycle S + 2 until the gate shows its list again. The stream gates restart
one after another, so the restarts of all 64 gates take about 20 us.

6 Registers
===========

6.1 Access
----------

Every register is 32 bits wide at a word-aligned address. Bits 19:16 of the
address select a window, one per unit. Writes must have all four strobes set.
The following cases answer SLVERR, return read data 0 and change nothing: an
address outside every register (including an unaligned address, a set bit
among 31:20 and windows 8 to 15), a write to a read-only register, a write with partial
strobes, a write to a frozen register and the cases named with each
register. A read of a write-only register returns 0. Reserved bits read 0
and are ignored on writes.

An access can take many cycles, because table accesses wait for the
datapath. The bridge serves one access at a time. When a write and a read are
both waiting, the write is served first. No transfer is accepted while the
bridge is in reset or initializing.

A 64-bit counter is read low word first. Reading the low word of a counter
latches its high word, and each window keeps this one latch until the next
low-word read of any of its counters. A read of a high word returns the
latched word when the latch belongs to that counter, and the live high word
otherwise, including before any low-word read after reset. Counters wrap. Counters
count from reset and are not cleared by software.

.. table:: Register windows

   ========  =======  ===================================================
   Base      Window   Contents
   ========  =======  ===================================================
   0x00000   GLOBAL   identification, status, interrupts
   0x10000   INGRESS  port receive settings, stream table, receive counters
   0x20000   PSFP     stream filters, flow meters, stream gates
   0x30000   FRER     selection, generation, recovery
   0x40000   BUFFER   class limits, demotion, occupancy
   0x50000   SCHED    gate control lists, shapers, class maps, time
   0x60000   EDIT     egress tagging, transmit counters
   0x70000   ADMIT    admission requests, results, bounds
   ========  =======  ===================================================

In the tables below, RW is read-write, RO read-only, WO write-only and W1C
write one to clear. Offsets are from the window base.

6.2 Global
----------

.. table:: Global registers

   =======  ==========  ====  ==========  ==========================================
   Offset   Name        Type  Reset       Fields
   =======  ==========  ====  ==========  ==========================================
   0x0000   ID          RO    0x5254534E  block identifier
   0x0004   VERSION     RO    0x00010000  [31:16] major, [15:0] minor
   0x0008   BUILD       RO    --          [0] FRER_EN, [1] PREEMPT_EN
   0x000C   STATUS      RO    --          [0] INIT_DONE
   0x0010   IRQ_STATUS  W1C   0           [0] TABLE, [1] SGATE, [2] FRER,
                                          [3] SWAP, [4] ADMIT
   0x0014   IRQ_ENABLE  RW    0           same bits
   0x0018   SCRATCH     RW    0           free for software
   =======  ==========  ====  ==========  ==========================================

An IRQ_STATUS bit is set by its event: TABLE when a stream table command
completes, SGATE when a stream gate list change happens, FRER when a
recovery function resets by timeout, SWAP when a port list change happens or
is refused, ADMIT when an admission result is written. o_irq is high while
any bit is set in both IRQ_STATUS and IRQ_ENABLE. An event in the same cycle
as a write that clears its bit leaves the bit set.

6.3 Ingress
-----------

Port p settings and counters start at 0x0000 + p x 0x40.

.. table:: Ingress port registers

   ======  =============  ====  =========  ==========================================
   Offset  Name           Type  Reset      Fields
   ======  =============  ====  =========  ==========================================
   0x00    PORT_CFG       RW    0xFF0001   [11:0] default VID, [14:12] default PCP,
                                           [23:16] default egress mask
   0x04    PCP_MAP        RW    0xFAC688   [3n+2:3n] class of PCP n
   0x08    RX_FRAMES_LO   RO    0          good frames received, 64-bit
   0x0C    RX_FRAMES_HI   RO    0
   0x10    RX_OCTETS_LO   RO    0          bytes of good frames as received, 64-bit
   0x14    RX_OCTETS_HI   RO    0
   0x18    RX_ERR_FCS     RO    0          frames with tuser
   0x1C    RX_ERR_RUNT    RO    0          runts
   0x20    RX_ERR_OVER    RO    0          oversize frames
   0x24    RX_ERR_KEEP    RO    0          malformed tkeep
   ======  =============  ====  =========  ==========================================

A good frame is one without a receive error. The PCP_MAP reset value maps
PCP n to class n.

The stream table registers start at 0x1000. The 48-bit MAC address is
written with its first byte on the wire in bits 47:40.

.. table:: Stream table registers

   ======  ===========  ====  =====  ==============================================
   Offset  Name         Type  Reset  Fields
   ======  ===========  ====  =====  ==============================================
   0x1000  KEY_LO       RW    0      MAC address bits 31:0
   0x1004  KEY_HI       RW    0      [15:0] MAC bits 47:32, [27:16] VID,
                                     [31] kind (0 null-stream DA, 1 source SA)
   0x1008  ENTRY        RW    0      [9:0] handle, [23:16] egress mask
   0x100C  CMD          WO    --     1 INSERT, 2 DELETE, 3 READ_SHADOW,
                                     4 READ_ACTIVE, 5 FLIP
   0x1010  CMD_STATUS   RO    0      [0] busy copying, [7:4] result of the last
                                     command: 0 OK, 1 FULL, 2 NOT_FOUND,
                                     3 REFUSED
   0x1014  COUNT        RO    0      [10:0] keys in the active bank,
                                     [26:16] keys in the shadow bank
   ======  ===========  ====  =====  ==============================================

A CMD write completes (its write response returns) when the command is done,
and a FLIP completes as soon as the banks are swapped. From then COUNT shows
the shadow count equal to the active count.
INSERT writes KEY and ENTRY into the shadow bank, replacing the entry of an
existing key. DELETE removes the key from the shadow bank. DELETE of a key
that is not in the shadow bank sets NOT_FOUND. READ_SHADOW and
READ_ACTIVE look the key up and load ENTRY, or set NOT_FOUND and leave ENTRY
unchanged. FLIP swaps the banks and starts the copy. A command written while
the copy runs waits for it. INSERT, DELETE and FLIP written while an
admission request with the flip flag is queued or committing answer SLVERR
with result REFUSED. Any other CMD value answers SLVERR. FULL and NOT_FOUND
answer OKAY. The TABLE interrupt event is raised by every command with a
valid CMD value, refused ones included.

6.4 PSFP
--------

Stream filter f (0 to 1,023) starts at 0x0000 + f x 0x20.

.. table:: Stream filter registers

   ======  ==========  ====  =====  ===============================================
   Offset  Name        Type  Reset  Fields
   ======  ==========  ====  =====  ===============================================
   0x00    FILTER_CFG  RW    0      [0] enable, [1] gate used, [7:2] gate,
                                    [8] meter used, [16:9] meter,
                                    [17] BLOCK_OVERSIZE, [18] blocked (write 0
                                    clears, write 1 is ignored)
   0x04    MAX_SDU     RW    0      [10:0] bytes, 0 for no check
   0x08    MATCHING    RO    0      frames matching
   0x0C    PASSING     RO    0      frames passing
   0x10    GATE_DROP   RO    0      frames dropped by gate or blocked filter
   0x14    SDU_DROP    RO    0      frames dropped by SDU
   0x18    RED_DROP    RO    0      frames dropped by the meter
   ======  ==========  ====  =====  ===============================================

Flow meter m (0 to 255) starts at 0x8000 + m x 0x20.

.. table:: Flow meter registers

   ======  =========  ====  =====  ================================================
   Offset  Name       Type  Reset  Fields
   ======  =========  ====  =====  ================================================
   0x00    CIR        RW    0      committed rate, 2^-20 bytes per cycle
   0x04    CBS        RW    0      [23:0] committed burst, bytes
   0x08    EIR        RW    0      excess rate, 2^-20 bytes per cycle
   0x0C    EBS        RW    0      [23:0] excess burst, bytes
   0x10    METER_CFG  RW    0      [0] coupling, [1] color aware,
                                   [2] DROP_YELLOW, [3] MARK_ALL_RED,
                                   [4] RED_STATE (write 0 clears)
   ======  =========  ====  =====  ================================================

Stream gate g (0 to 63) starts at 0xC000 + g x 0x100.

.. table:: Stream gate registers

   ======  ================  ====  =====  ==========================================
   Offset  Name              Type  Reset  Fields
   ======  ================  ====  =====  ==========================================
   0x00    SG_CTRL           RW    0x4    [0] enable, [1] CONFIG_CHANGE (reads 0),
                                          [2] admin gate state, [6:3] admin IPV
                                          ([6] valid, [5:3] value)
   0x04    SG_BASE_LO        RW    0      admin base time, ns, bits 31:0
   0x08    SG_BASE_HI        RW    0      bits 63:32
   0x0C    SG_CYCLE          RW    0      admin cycle time, ns
   0x10    SG_CYCLE_EXT      RW    0      admin cycle extension, ns
   0x14    SG_LEN            RW    0      [4:0] admin list length, 1 to 16
   0x18    SG_STATUS         RO    0x4    [0] pending, [1] restarting,
                                          [2] oper gate state, [6:3] oper IPV,
                                          [11:8] oper entry
   0x1C    SG_OPER_CYCLE     RO    0      oper cycle time, ns
   0x20    SG_CHANGE_LO      RO    0      pending change time, bits 31:0
   0x24    SG_CHANGE_HI      RO    0      bits 63:32
   0x40    SG_ADMIN[i]       RW    0      entry i at 0x40 + 4i: [0] open,
                                          [4:1] IPV ([4] valid), [31:8] interval ns
   0x80    SG_OPER[i]        RO    0      entry i at 0x80 + 4i, same fields
   ======  ================  ====  =====  ==========================================

A disabled stream gate is open with no IPV.

6.5 FRER
--------

.. table:: FRER registers

   ===================  ==========  ====  =======  =====================================
   Offset               Name        Type  Reset    Fields
   ===================  ==========  ====  =======  =====================================
   0x0000 + 4h          FRER_SEL    RW    0        handle h: [7:0] generation function,
                                                   [8] generation used, [23:16] recovery
                                                   function, [24] recovery used
   0x1000 + 4n          GEN_SEQ     RW    0        function n: [15:0] next number
   0x4000 + 0x40n       RCV_CFG     RW    0x2      function n: [5:0] history length
                                                   2 to 32, [8] IN_ORDER
   0x4004 + 0x40n       RCV_RESET   RW    0        [15:0] RESET_TIMEOUT, microseconds,
                                                   0 for none
   0x4008 + 0x40n       RCV_HOLD    RW    0        [15:0] HOLD_TIMEOUT, microseconds
   0x400C + 0x40n       RCV_STATUS  RO    0x10000  [15:0] highest number passed,
                                                   [16] TakeAny, [29:24] frames held
   0x4010 + 0x40n       PASSED      RO    0        counters, 32-bit
   0x4014 + 0x40n       DISCARDED   RO    0
   0x4018 + 0x40n       OUT_OF_ORD  RO    0
   0x401C + 0x40n       ROGUE       RO    0
   0x4020 + 0x40n       LOST        RO    0
   0x4024 + 0x40n       TAGLESS     RO    0
   0x4028 + 0x40n       RESETS      RO    0
   ===================  ==========  ====  =======  =====================================

A write to RCV_CFG resets the function. A history length outside 2 to 32
answers SLVERR.

6.6 Buffer
----------

.. table:: Buffer registers

   ==================  ================  ====  =======  ================================
   Offset              Name              Type  Reset    Fields
   ==================  ================  ====  =======  ================================
   0x0000 + 0x10c      CELL_RESERVED     RW    0        class c: [11:0] reserved cells
   0x0004 + 0x10c      CELL_SHARED_MAX   RW    2048     [11:0] shared cells the class
                                                        may hold
   0x0008 + 0x10c      NODE_RESERVED     RW    0        [12:0] reserved nodes
   0x000C + 0x10c      NODE_SHARED_MAX   RW    4096     [12:0] shared nodes
   0x0100 + 0x10p      PORT_BE_CLASS     RW    0        port p: [2:0] best-effort class
   0x0104 + 0x10p      RESERVED_CLASSES  RW    0        [7:0] classes with reservations
   0x0200              BUF_CTRL          RW    0x1      [0] CUT_THROUGH_EN
   0x0204              FREE_CELLS        RO    2048     [11:0] cells free
   0x0208              FREE_NODES        RO    4096     [12:0] nodes free
   0x020C              READ_WAIT_MAX     RW    0        [9:0] largest read slot wait,
                                                        cycles (a write clears it)
   0x0300 + 0x10c      CELLS_USED        RO    0        class c: cells held
   0x0304 + 0x10c      NODES_USED        RO    0        nodes held
   0x0308 + 0x10c      CLASS_DROPS       RO    0        frames refused, 32-bit
   0x0400 + 4q         QUEUE_DEPTH       RO    0        queue q = 8 x port + class:
                                                        [12:0] frames waiting
   0x0500 + 4q         QUEUE_DROPS       RO    0        queue q: copies refused, 32-bit
   ==================  ================  ====  =======  ================================

A write that would make the reserved cells of all classes exceed 2,048, or
the reserved nodes exceed 4,096, answers SLVERR. A write to PORT_BE_CLASS or
RESERVED_CLASSES while the settings of the port are locked (section 6.9)
answers SLVERR.
When the bridge is idle, FREE_CELLS reads 2,048 and FREE_NODES 4,096.

READ_WAIT_MAX holds the longest time that a transmit channel has waited for
one line of the shared buffer since reset or since it was last written. A
wait is counted in cycles from the cycle in which the channel asks for a line
to the cycle in which its read is granted, so a line granted at once counts
0. The value saturates at 1,023. A write of any value clears it, and a wait in
progress is then counted from the cycle after the write. The buffer
readers are built so that no read waits longer than 341 cycles, so
READ_WAIT_MAX never exceeds 341.

CLASS_DROPS and QUEUE_DROPS count the refusals of section 4.5, which are
decided when the header of a frame completes. CLASS_DROPS of class c counts
one for every frame in which class c lacks room for its copies. A frame
refused because no free cell is left for its first cell counts once, at the
frame class. QUEUE_DROPS of queue q counts the copies lost to these
refusals, one for each egress port of the frame mask whose copy is lost, at
the class that the copy has on that port after demotion. Every copy of a
refused frame is counted. When a frame is admitted and only the class of its
demoted copies lacks room, only those copies are counted.

A frame that filtering drops at its header is not refused and is counted in
neither, nor is a frame with an empty mask. Frames lost after admission (a
receive error, SDU or meter drop at the end of the frame, elimination, or a
copy aborted at transmission) are not counted either. The CLASS_DROPS and
QUEUE_DROPS counts of one refusal change together in one cycle, a few
cycles after the header completes and never at the end of the frame, so
they are compared with expected values at a quiet point, after the last
header has been decided.

6.7 Scheduler
-------------

Port p registers start at 0x0000 + p x 0x1000.

.. table:: Port list registers

   ======  ===============  ====  ==========  ========================================
   Offset  Name             Type  Reset       Fields
   ======  ===============  ====  ==========  ========================================
   0x000   PORT_CTRL        RW    0xFF00      [0] GATE_ENABLE, [1] CONFIG_CHANGE
                                              (reads 0), [15:8] ADMIN_GATE_STATES
   0x004   ADMIN_BASE_LO    RW    0           admin base time, ns, bits 31:0
   0x008   ADMIN_BASE_HI    RW    0           bits 63:32
   0x00C   ADMIN_CYCLE      RW    0           admin cycle time, ns
   0x010   ADMIN_CYCLE_EXT  RW    0           admin cycle extension, ns
   0x014   ADMIN_LEN        RW    0           [7:0] admin list length, 1 to 128
   0x018   LIST_STATUS      RO    0xFF00      [0] pending, [1] restarting,
                                              [2] last change refused,
                                              [3] change time valid,
                                              [15:8] oper gate states,
                                              [22:16] oper entry, [24] oper list
                                              running
   0x01C   OPER_CYCLE       RO    0           oper cycle time, ns
   0x020   OPER_CYCLE_EXT   RO    0           oper cycle extension, ns
   0x024   OPER_BASE_LO     RO    0           oper base time, bits 31:0
   0x028   OPER_BASE_HI     RO    0           bits 63:32
   0x02C   OPER_LEN         RO    0           [7:0] oper list length
   0x030   CHANGE_LO        RO    0           change time, bits 31:0, valid
                                              with LIST_STATUS[3]
   0x034   CHANGE_HI        RO    0           bits 63:32
   0x038   CHANGE_MIN_LO    RO    0           T + 256 ns of the last change time
                                              computed, bits 31:0
   0x03C   CHANGE_MIN_HI    RO    0           bits 63:32
   0x040   EXPRESS_MAP      RW    0xFF        [7:0] express classes
   0x044   SDU_DROPS        RO    0           copies discarded above QMAX_SDU
                                              (section 4.6), wraps
   0x060   QMAX_SDU[c]      RW    1518        class c at 0x60 + 4c: [10:0] stored
                                              bytes, 60 to 2,047
   0x080   CBS0_CFG         RW    0           [2:0] class, [8] enable
   0x084   CBS0_IDLE        RW    0           idle slope, 2^-12 bits per cycle
   0x088   CBS0_SEND        RW    0           send slope, 2^-12 bits per cycle
   0x08C   CBS0_HI          RW    0           hiCredit, 2^-12 bits, signed
   0x090   CBS0_LO          RW    0           loCredit, 2^-12 bits, signed
   0x0A0   CBS1_*           RW    0           second shaper, same layout
   0x100   OPER_SUM         RO    0           class c at 0x100 + 0x10c: +0 CLOSED_MAX,
                                              +4 OPEN_MIN, +8 LEAD_CLOSED,
                                              +C TRAIL_CLOSED, ns
   0x200   ADMIN_SUM        RO    0           the same for the admin list
   0x800   ADMIN_ENTRY[i]   RW    0           entry i at 0x800 + 8i: +0 [7:0] gate
                                              states, [9:8] operation;
                                              +4 interval ns
   0xC00   OPER_ENTRY[i]    RO    0           entry i at 0xC00 + 8i, same fields
   ======  ===============  ====  ==========  ========================================

The global scheduler registers start at 0x8000.

.. table:: Scheduler global registers

   ======  ================  ====  =====  ==========================================
   Offset  Name              Type  Reset  Fields
   ======  ================  ====  =====  ==========================================
   0x8000  TIME_STEP_THRESH  RW    16     ns, 0 to 16
   0x8004  TIME_LO           RO    --     sampled time, bits 31:0
   0x8008  TIME_HI           RO    --     bits 63:32 (latched by TIME_LO)
   0x800C  STEP_COUNT        RO    0      steps declared
   ======  ================  ====  =====  ==========================================

Writing CONFIG_CHANGE with an admin cycle time below 16 ns, an admin length
of 0 or above 128, an interval below 16 ns in one of the first ADMIN_LEN
admin entries, or while a change is pending, answers SLVERR. A QMAX_SDU
write whose field is below 60 answers SLVERR. A write to
EXPRESS_MAP, QMAX_SDU or the CBS settings of a port whose settings are locked
(section 6.9) answers SLVERR, and so does a PORT_CTRL write that changes
GATE_ENABLE on such a port, with or without CONFIG_CHANGE. A refused write
changes nothing. A PORT_CTRL write that leaves GATE_ENABLE as it is follows
the rules above. The CBS slopes are given per core cycle, so for
a rate R in bit/s the idle slope is R x 2^12 / 480e6.

6.8 Editor
----------

Port p registers start at 0x0000 + p x 0x40.

.. table:: Editor registers

   ======  ==============  ====  ========  ==========================================
   Offset  Name            Type  Reset     Fields
   ======  ==============  ====  ========  ==========================================
   0x00    UNTAG           RW    0x10001   [11:0] UNTAG_VID, [16] UNTAG_EN
   0x04    CLASS_PCP_MAP   RW    0xFAC688  [3c+2:3c] PCP of class c
   0x08    TX_FRAMES_LO    RO    0         frames sent without abort, 64-bit
   0x0C    TX_FRAMES_HI    RO    0
   0x10    TX_OCTETS_LO    RO    0         bytes of those frames as sent, 64-bit
   0x14    TX_OCTETS_HI    RO    0
   0x18    TX_ABORTS       RO    0         frames ended with tuser
   ======  ==============  ====  ========  ==========================================

Transmit counters cover both channels of the port. TX_OCTETS counts the
bytes sent, tags and padding included and FCS excluded. An aborted frame
counts only in TX_ABORTS.

6.9 Admission
-------------

.. table:: Admission registers

   ===============  ===================  ====  ========  ==========================================
   Offset           Name                 Type  Reset     Fields
   ===============  ===================  ====  ========  ==========================================
   0x000            REQ_HANDLE           RW    0         [9:0] stream handle
   0x004            REQ_CTRL             RW    0         [2:0] port, [6:4] class, [8] remove,
                                                         [9] flip the stream table on accept
   0x008            REQ_MAX_FRAME        RW    0         [10:0] largest frame as sent, bytes,
                                                         without FCS
   0x00C            REQ_FPI              RW    0         [15:0] frames per cycle of the port list
   0x010            REQ_ACC_LAT          RW    0         accumulated latency, 0.1 ns
   0x014            REQ_BUDGET           RW    0         latency budget, 0.1 ns
   0x018            REQ_PUSH             WO    --        any value queues the request
   0x020            RES_STATUS           RO    0         [0] valid, [1] accepted, [7:4] reason,
                                                         [9:8] kind (0 add, 1 remove, 2 list
                                                         change), [22:12] handle or port,
                                                         [27:24] requests queued
   0x024            RES_BOUND_OPER       RO    0         bound under the oper list, 0.1 ns
   0x028            RES_BOUND_ADMIN      RO    0         bound under the pending list, 0.1 ns
   0x02C            RES_POP              WO    --        any value removes the oldest result
   0x030            BRIDGE_DELAY         RO    10000     fixed bridge delay, 0.1 ns
   0x040            ACCEPTED             RO    0         decisions accepted
   0x044            REFUSED_BUDGET       RO    0         decisions refused as BUDGET
   0x048            REFUSED_BREAKS       RO    0         decisions refused as BREAKS
   0x04C            REFUSED_SHAPED       RO    0         decisions refused as SHAPED
   0x050            REFUSED_DUPLICATE    RO    0         decisions refused as DUPLICATE
   0x054            REFUSED_UNKNOWN      RO    0         decisions refused as UNKNOWN
   0x058            REFUSED_CYCLE        RO    0         decisions refused as CYCLE
   0x05C            REFUSED_INFINITE     RO    0         decisions refused as INFINITE
   0x060            REFUSED_BAD_REQUEST  RO    0         decisions refused as BAD_REQUEST
   0x064            LIST_ACCEPTED        RO    0         list changes accepted
   0x068            LIST_REFUSED         RO    0         list changes refused
   0x100 + 4p       RESIDUE              RW    143       port p: [10:0] non-preemptable residue,
                                                         bytes
   0x140 + 4p       UNGATED_CYCLE        RW    0         port p: cycle in which FPI is counted
                                                         while GATE_ENABLE is clear, ns
   0x200 + 4(8p+c)  BOUND                RO    all ones  current bound of port p, class c,
                                                         0.1 ns, 0xFFFFFFFF when infinite
   0x400 + 4(8p+c)  HEADROOM             RO    all ones  least headroom of port p, class c,
                                                         0xFFFFFFFF when none
   0x600 + 4h       ADMITTED             RO    0         handle h: [7:0] admitted ports
   ===============  ===================  ====  ========  ==========================================

RES_BOUND_OPER and RES_BOUND_ADMIN hold the bounds of the request class for
an add that reached the bound check and the bounds after an accepted
removal, and 0 otherwise, as do every field of RES_STATUS but the queue count
while no result is held. RES_BOUND_ADMIN is 0 while no change is pending.
For an accepted removal both give the bounds of the class of the reservation
removed. A finite bound above 0xFFFFFFFE reads as 0xFFFFFFFE here and in
BOUND.
REQ_PUSH answers SLVERR when four requests are already queued. List changes
do not count among the four queued requests. The result
FIFO holds eight results. A request is not taken from the queue while the
result FIFO is full. RES_STATUS shows the oldest result.

.. table:: Admission reasons

   ======  ===============  =======================================================
   Reason  Name             Meaning
   ======  ===============  =======================================================
   0       OK               accepted
   1       BUDGET           the new stream does not fit its own budget
   2       BREAKS           an admitted stream would exceed its budget
   3       SHAPED           the class is credit-shaped or below a shaped class
   4       DUPLICATE        the handle is already admitted on the port, or its
                            parameters differ from its reservations elsewhere
   5       UNKNOWN          removal of a reservation that does not exist
   6       CYCLE            list change to another cycle time while the port
                            holds reservations
   7       INFINITE         the shortest open window cannot carry the traffic
   8       BAD_REQUEST      class at or below PORT_BE_CLASS or outside
                            RESERVED_CLASSES, or zero frames
   ======  ===============  =======================================================

When several reasons apply, the checks run in the order BAD_REQUEST,
SHAPED, DUPLICATE, INFINITE, BUDGET, BREAKS, and the first that fails is
reported.

The decision counters count the results written to the result FIFO.
ACCEPTED and the eight REFUSED registers count results of every kind (add,
remove and list change) by their reason, so the counter of reason r is at
0x040 + 4r, and the nine together equal the number of results written,
modulo 2^32. LIST_ACCEPTED and LIST_REFUSED count the list changes among
them. A counter is incremented in the cycle in which its result is written
to the result FIFO, so a result is counted by the time it shows in
RES_STATUS. The counters therefore equal the counts of the results read so far whenever no
request or list change is waiting for its result.

The settings that the bounds of a port are computed from are locked while
the port holds admitted reservations, and also from the REQ_PUSH write of an
add on the port until the result of that add is written to the result FIFO,
whether the add is accepted or refused. A removal or a list change does not
lock the port. While the settings of a port are locked, a write to
RESIDUE or UNGATED_CYCLE of the port answers SLVERR, as do the writes to its
buffer settings (section 6.6) and to its scheduler settings (section 6.7)
named there. A refused write changes nothing.

7 Admission Arithmetic
======================

7.1 Units and Rates
-------------------

Latencies are integers in units of 0.1 ns. One byte takes r = 8 units at
10 Gb/s and r = 80 units at 1 Gb/s. The wire time of a frame of n bytes
(without FCS) is W(n) = (max(n, 60) + 24) x r, counting preamble, FCS and IFG.
List times in ns are multiplied by 10.

The latency of a frame is measured from the acceptance of its last beat at
ingress to the acceptance of its last beat at egress.

7.2 Bound
---------

A reservation promises that at most FPI frames of its stream, none longer
than MAX_FRAME, end at the bridge (last beat accepted at ingress) within each
cycle of the oper list of its egress port, or within each UNGATED_CYCLE of
the port while its GATE_ENABLE is clear. The frames may come anywhere in
the cycle, so the frames of one cycle can arrive at its end and those of the
next at its start. A wait that spans n - 1 cycles can therefore meet n bursts
of every reservation, and the bound counts as many bursts as its own length
allows.

For port p and class c the bound is built from the terms below, where B is
Burst, K is Block, G is the guard band W(QMAX_SDU[c] + 10), D is
BRIDGE_DELAY and T is 10 x the cycle time of the list, or 10 x
UNGATED_CYCLE[p] while GATE_ENABLE is clear.

.. table:: Bound terms

   ======  ===================================================================
   Term    Value
   ======  ===================================================================
   Burst   the sum of FPI x W(MAX_FRAME) over reservations on p at class c
           or above, the request included when it is an add
   Block   W(QMAX_SDU[k] + 10) for the largest such value over classes k
           below c, or 0 for class 0. When c is express on p, PREEMPT_EN
           is set and some class of p is preemptable, W(RESIDUE) plus the
           same maximum taken over express classes below c only.
   Gate    for a list whose CLOSED_MAX[c] is X: 10 x X + G + K when X is not
           0, else 0
   Bursts  n, the smallest whole number from 2 to 8 for which
           n x B + K + Gate is at most (n - 1) x T
   Delay   BRIDGE_DELAY
   ======  ===================================================================

The bound under the oper list is n x B + K + Gate + D. The second K in Gate
covers a lower-class frame that starts just before the gate opens, in
addition to the one counted in Block. The bound is infinite when the port has
GATE_ENABLE set and 10 x OPEN_MIN[c] < B + K, or when no n from 2 to 8
satisfies the Bursts rule. When GATE_ENABLE is clear, Gate is 0. A port
whose gates are off and whose UNGATED_CYCLE is 0 has no cycle to count FPI
in, so every add on it is refused as INFINITE.

The bound assumes a time without steps (section 3.4). Each step closes
every gate of the port until its restart ends, for up to 1,000
cycles (section 5.5), and a frame that waits across a restart can exceed
the bound.

The example below is a 1 Gb/s port with an 18 us cycle, QMAX_SDU 1518 on
every class and class 6 never closed. Class 7 holds FPI 4 of 201 bytes and
class 6 holds FPI 2 of 273 bytes, so B = 72,000 + 47,520 = 119,520 and
K = 124,160 for class 6.

.. table:: Bursts rule, worked example

   ===  =================  ===============
   n    n x B + K          (n - 1) x T
   ===  =================  ===============
   2    363,200            180,000
   5    721,760            720,000
   6    841,280            900,000
   ===  =================  ===============

Class 6 takes n = 6 and a bound of 851,280.

7.3 Pending List
----------------

While a list change is pending, two more bounds are computed. The admin bound
is n x B + K + Gate + D with the admin summaries and the admin cycle time.
The junction bound covers the swap itself. With J = 10 x (oper
TRAIL_CLOSED[c] + oper CYCLE_EXT + admin LEAD_CLOSED[c]), it is n x B + K +
(J + G + K when J is not 0) + D, where n follows the Bursts rule of section
7.2 with (J + G + K when J is not 0) in place of Gate and T taken from the
oper cycle time. While GATE_ENABLE is clear, both take T from UNGATED_CYCLE,
and the admin bound, like the oper bound, has Gate 0. The junction bound
then has no J term either, because no gate closes at the swap. The pending bound is the larger of the admin and junction
bounds, and it is infinite when either of them is. RES_BOUND_ADMIN reports it.
BOUND reads the larger of the oper and pending bounds as of the last accepted
decision on the port, and 0xFFFFFFFF before the first one. A refused decision
leaves BOUND unchanged.

7.4 Checks
----------

An add request for handle h, port p and class c is accepted only when all of
these hold, under the oper list and, when a change is pending, under the
admin list:

1. c is in RESERVED_CLASSES of p and above PORT_BE_CLASS, FPI is not 0,
   and no credit-shaped class of p is at or above c.
2. h holds no reservation on p, and any reservation of h on other ports has
   the same class, MAX_FRAME, FPI, ACC_LAT and BUDGET.
3. ACC_LAT + bound(p, c) is at most BUDGET, and the bound is finite.
4. For every class k at or below c with reservations on p, bound(p, k)
   with the request included is at most HEADROOM[p][k].

Here and in section 7.5 every bound is taken at its full value, however many
bits it needs, and never in the saturated form that the registers show.

An accepted add sets h in ADMITTED for p, updates the sums and the least
headroom (BUDGET - ACC_LAT), and flips the stream table if asked, all at one
cycle as seen by frames. A remove request subtracts the burst of h on p.

7.5 List Change Check
---------------------

A CONFIG_CHANGE of port p enters the same queue. It is accepted when the
port holds no reservations. Otherwise it is refused with CYCLE if the admin
cycle time differs from the oper one, and with BREAKS if any class k with
reservations would have bound(p, k) above HEADROOM[p][k] under the admin
list with its junction. A refused change leaves nothing pending and sets
LIST_STATUS bit 2.

7.6 Order
---------

Requests and list changes are handled one at a time in the order they were
queued, each with the state left by the one before. A request arriving while
another commit on the same port is in progress is therefore checked against
the state after that commit. A refused request with the flip flag restores
the shadow stream table from the active bank.

8 Reset and Initialization
==========================

i_rst_n is synchronous. While it is low, and during initialization after it,
no port accepts a transfer: o_rx_tready, o_axil_awready, o_axil_wready and
o_axil_arready are low, and every transmit tvalid, o_mm_hold and o_irq are
low. o_gate_state reads all open. Reset discards frames in flight, resets
every register to its reset value and every counter to 0, and empties every
queue, list bank and table. Initialization clears the valid bits held in
RAMs and takes at most 2,048 cycles, after which STATUS.INIT_DONE is set and
receive and register transfers are accepted. An access presented in the
first cycle after initialization is served normally.

9 Limits
========

The numbers below are limits of this specification.

.. table:: Limits

   ==================================  ===============
   Item                                Limit
   ==================================  ===============
   stream keys per bank                1,024
   stored frame                        50 to 1,518 bytes (60 or more
                                       as received)
   buffer cells, queue nodes           2,048, 4,096
   port list entries, stream gate      128, 16
   entries
   port list entry interval and cycle  at least 16 ns
   time
   stream gate entry interval, cycle   at least 500 ns
   time and start of a used entry
   before the cycle end
   recovery history                    2 to 32
   admission requests queued           4
   admission results held              8
   express first-beat latency from a   48 cycles
   10 Gb/s port on an idle egress
   ==================================  ===============
