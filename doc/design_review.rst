..
   ============================================================================
   design_review.rst : review findings, fixes and covering tests
   ============================================================================

########################################
Rebab-TSN Design Review
########################################

1 Findings
==========

The plan was reviewed twice by reviewers who had only the requirements and
the plan, and the side-by-side event pipeline (Microarchitecture, section
2.2) was reviewed once more in the same way before its RTL, as was the later
change that registers the inputs of the recovery window and the descriptor
RAM. Each finding below was worked through as a concrete case and accepted.
The first column numbers the findings of the first review R, of the second
review S and of the two event pipeline reviews E. Rows T come from failures
that tests found after the reviews. Rows G come from the review of the
change that shows stream gate edges in one cycle with a next-edge pipeline,
and rows GT from the failures that its tests found. Rows AB come from the
review of the charge of an aborted cut-through copy and rows LC from the
review of a list change close to its approval. Rows J and H come from the
review of the restart on a time jump and of the operations of entries that
no sample falls in, and rows Q and GE from the review of the discard of
stored frames above QMAX_SDU and of the GATE_ENABLE lock. Rows L come from
the review of the gate lists that run 48 ns ahead of the time with a record
queue, which replaced the restart on a jump. That review worked from the
description of the change while its first RTL was written, and its findings
changed that RTL. Rows LT come from the failures that the tests of that
change found. Rows K come from the review of the cycle ends taken without
waiting for the setup of a last entry that the cycle end cuts short, and
rows KT from the failures that led to it. Rows J describe the jump rule as
it stood, and a forward move of more than 16 ns is now a step. Rows IN come
from the review of the stream table that keeps the four ways of a bucket in
one RAM word, which found no fault in the RTL, only gaps in its checks. The
cell store slot arbiters that set their order a cycle ahead were reviewed
in the same way, and no fault was found (proof ``fv_slot_arb``, unit test
``tb_slot_arb``). The last column names the test that covers the case, or
says that no test covers it yet. Test names refer to the test plan
in dv/README.rst and to the unit documents.

.. table:: Review findings

   ====  ==========================================  ========  =====================================  ==============================
   ID    Failing case                                Severity  Fix                                    Covered by
   ====  ==========================================  ========  =====================================  ==============================
   R1    64-byte best-effort floods use all 4,096    high      Queue nodes get per-class reserved     top test ``overload``
         nodes after about 585 frames and the next             and shared limits like cells,
         admitted frame is dropped at its start.               checked at START with the copy count.
   R2    A frame refused by the buffer at START      high      Event order is ingress, filtering,     ``frer_buffer_refusal``
         still reached recovery, consumed its                  buffer admission, FRER, enqueue.
         number, and the good copy on the other
         path was discarded.
   R3    Request A (flip) and B are staged in one    high      Shadow writes are refused while a      ``admission_directed``
         shadow bank. A's flip makes B's key live              flipping request is queued or          (flip_flag), ``tb_admit``,
         before B is checked.                                  committing, and a refused request      ``tb_ingress`` (refusal and
                                                               restores the shadow bank.              restore)
   R4    Oper list open 0 to 500 us and admin list   high      The pending bound covers the junction  ``admission_directed``
         closed 0 to 500 us. The swap junction is              of the swap and counts the bursts      (junction), ``tb_admit``
         closed for 1 ms.                                      that arrive during it.
   R5    1,024 random keys in 1,024 slots overflow   high      Two sub-tables of 256 four-way         top test ``table_1024``
         the stash from about 850 streams.                     buckets and a 16-entry stash.          and ``tb_ingress``
   R6    Reset at beat 40 of a frame. The MAC        high      The MACs share the reset and drop a    top test ``reset_midtraffic``
         resumes with beat 41, parsed as a new                 frame that reset cuts (Interface
         frame, and transmit splices frames.                   Specification, section 3.3).
   R7    Express class 7 waits behind a class 6      high      Block for an express class is the      ``admission_directed``
         frame of 1,522 bytes that cannot be                   residue plus the longest lower-class   (express_residue),
         preempted.                                            express frame.                         ``tb_admit``
   R8    An unadmitted class 7 stream, or a shaped   high      Unadmitted copies in reserved classes  ``admission_directed``
         class above an admitted one, delays the               are demoted, and requests at or below  (shaped), ``tb_buffer``
         admitted stream.                                      a shaped class are refused.            (demotion)
   R9    Path A drops number 5 and path B lags.      high      In-order release stage per recovery    ``tb_frer``, ``make model``
         Vector recovery alone sends 4, 6, 5.                  function with a hold timeout.
   R10   Cut-through lines wait behind seven other   high      Cut-through priority at every shared   ``cut_through_latency``,
         ports at the write and read slots and the             slot, minimum reader lead. From a      ``cut_through_contention``
         reader runs dry.                                      1 Gb/s port the target cannot be met.
   R11   A swap from a 250 us to a 1 ms cycle makes  high      A swap to another cycle time is        ``admission_directed``
         the per-cycle bursts four times larger.               refused while the port holds           (cycle_change), ``tb_admit``
                                                               reservations.
   S1    Unadmitted class 7 traffic with no          high      Every unadmitted copy at or above the  ``tb_buffer`` (demotion)
         reservation in class 7 starves an admitted            lowest class in RESERVED_CLASSES is
         class 5 stream.                                       demoted, and PORT_BE_CLASS lies below
                                                               it.
   S2    Eight simultaneous cut-through frames wait  high      10 Gb/s cut-through lines are served   ``cut_through_contention``
         14 cycles at each slot, so latency reaches            before 1 Gb/s ones at both slots, so
         56 cycles and the reader runs dry.                    a 10 Gb/s line waits at most one
                                                               other 10 Gb/s line per slot.
   S3    Demoted frames were charged to the          high      Demotion is decided before admission   ``tb_buffer`` (class limits)
         reserved class, so best effort took                   and demoted copies are charged to
         reserved cells.                                       their best-effort class.
   S4    The first or last reservation of a class    medium    Demotion follows RESERVED_CLASSES,     ``tb_buffer`` (register lock)
         changes demotion and reorders an                      which cannot change while the port
         untouched stream.                                     holds reservations. A stream whose
                                                               own admission changes may reorder.
   S5    A closed gate allows a second blocking      high      Gate adds a second Block when the      ``admission_directed``
         frame after it opens, so a frame is late              class has a closed run.                (second_block), ``tb_admit``
         by up to one frame time.
   S6    An oversize cut-through frame is checked    high      A cut-through copy ends with tuser     ``tb_buffer`` (QMAX_SDU edges)
         at its class QMAX_SDU by the guard band               once it passes QMAX_SDU.
         and then overruns the gate close.
   E1    A held END parks in stage 6 while the       high      The read goes first and the park       ``tb_frer`` (test_window_meet,
         release of another function reads the                 waits in a four-entry park queue that  test_random), assertion
         one-port window in stage 3, three cycles              the read also searches. At most three  a_park_room
         later. One access is lost, so cells leak              parks can wait, which is asserted.
         or a wrong frame is released.                         Holding releases back instead starved
                                                               them under load.
   E2    Two ENDs on one meter six cycles apart.     medium    The stamp search runs in stage 0 with  ``tb_psfp`` (one stream, meter
         The second addresses the bucket RAM while             the request and covers the write of    distance 1 to 8)
         the first writes it, and a search in stage            stage 6, as the meter engine does on
         1 has already lost the first.                         its own.
   E3    Thresholds and the bucket loop in one       medium    The meter keeps its own stage plan     no run yet (synthesis trial of
         stage, with the drop code muxed after the             (loop in stage 5). Color, verdict and  rbt_psfp and rbt_frer)
         loop, miss the clock.                                 event are registered side by side in
                                                               stage 6 and the drop code is formed
                                                               after that register.
   E4    Only the state word and the generation      medium    Every recovery side effect (state,     ``tb_frer`` (test_one_stream,
         counter wait for the meter. A red copy                counters, timer view, release queue,   test_red_silence)
         counts as PASSED, and red frames restamp              release view, park) is written in
         the timer so the reset never fires.                   stage 6 under the registered pass
                                                               bit.
   E5    The row read at START is not stated at the  low       Interface Specification 4.3 states     ``tb_psfp_row``
         ports: a write while a START waits in the             that either row may apply to a frame
         entry arbiter, and BLOCK_OVERSIZE cleared             whose START waited, and that the END
         while an oversize frame is in progress.               blocks by the START row (decision 11
                                                               of the filtering document).
   E6    Worked case 8 held a state that the hold    low       The case now uses an overflow flush    ``tb_frer``
         timeout rule cannot produce.                          and the END at its target. The abort   (test_release_race,
                                                               needs a late frame parked below the    test_release_abort)
                                                               viewed slot and a second overflow.
   E7    The unit documents and section 2.5 still    low       The unit documents and section 2.5     none (documents)
         describe the serial pipeline, and this                describe the side-by-side pipeline,
         table had no row for the change.                      and the rows above are added.
   E8    Every release gives a descriptor read from  high      Releases enter stage 0 at most every   ``tb_buffer``, assertions
         stage 5, ahead of the reader lookups. With            second cycle, so a lookup waits at     a_release_spaced and
         seven functions releasing, a lookup waits             most one cycle. Section 2.5 gains a    a_release_reads_spaced,
         for hundreds of cycles and an express                 row for that wait.                     ``cut_through_latency``
         frame misses 48 cycles.
   E9    A free-list pop that waits two cycles for   medium    Sixteen free cells are prefetched      ``tb_buffer``,
         the staged link RAM gives fewer cells than            and counted in FREE_CELLS and the      ``line_rate_mix``,
         STARTs on all eight ports can take.                   room checks, enough for a START on     ``overload``, assertion
                                                               every port in eight cycles running.    a_cell_conservation
   E10   The note claimed zero margin between a      low       The same-frame distance is at least    assertion
         descriptor write and the release read of              seven cycles, with five to spare. The  a_release_read_after_write
         the same word, which no listed test                   assertion is kept.                     (no test reaches the bound)
         reaches.
   E11   The first word of a stored frame and the    low       Section 2.4 and 2.5 give the lookup    ``cut_through_latency``
         cut-through budget still assumed a                    of three cycles and the release read
         two-cycle descriptor lookup.                          wait.
   E12   The lookup answer path was not stated for   low       A reader asks again only after its     ``tb_buffer``
         two cycles of latency: a second grant of              answer, and the written flag is
         one reader, and a written flag newer than             taken in the grant cycle and delayed
         the word.                                             with the word.
   T1    A class 6 copy waits behind two bursts of   high      The bound counts n bursts, the         ``uc1_live_4``, ``tb_admit``
         one class 7 reservation sent in                       smallest n from 2 to 8 whose wait      (four and six bursts, a burst
         consecutive list cycles and leaves 1.09               fits n - 1 cycles (Interface           above the cycle)
         times its bound, which counted one burst.             Specification 7.2), every n tried
                                                               side by side.
   T2    A port with GATE_ENABLE clear has no cycle  high      UNGATED_CYCLE gives the cycle of       ``tb_admit`` (ungated without
         and takes any reservation, such as 100                such a port, and at 0 every add on     a cycle, 20 us cycle)
         frames of 300 bytes per 20 us at 1 Gb/s.              it is refused as INFINITE.
   T3    A shaped class pays QMAX_SDU for a 60-byte  medium    The shaper takes the charge less the   ``tb_sched`` (test_cbs_cut,
         cut-through frame and its next frame                  true wire time off the send time that  10 and 1 Gb/s, length during
         waits for credit 17 times too long.                   is left, as the occupancy does.        start latency and transmission)
   GT1   A forward step whose first sample lies      medium    A sample applies an edge only if the   ``tb_psfp`` (gates, many gates),
         past the next edge of a gate applies that             sample before it plus 64 ns also       ``tb_sgate_restart`` (five steps)
         edge a cycle before the step flag, and the            reaches the edge (Interface
         restart then holds the wrong state.                   Specification 5.3 and 5.5).
   GT2   The control sequencer marked a restart as   high      Control results name their gate on a   ``tb_sgate_restart``
         aligned on the gate whose edge the                    port of their own, apart from the
         pipeline set in the same cycle, and that              pipeline result.
         gate never left its restart.
   GT3   After 63 gates swap together, a register    low       Register jobs go ahead of copies,      ``tb_sgate_edges`` (reads
         read of any gate waits for all 63 list                only admin bank jobs wait for the      throughout)
         copies, over 2,000 cycles.                            copy of their gate, and a copy reads
                                                               the next entry with each write.
   GT4   A unit test list held a 200 ns entry,       low       The entry is 500 ns, and the gate      ``tb_psfp`` (gate registers)
         which the 500 ns stream gate limit now                register test refuses a 499 ns entry
         refuses.                                              and a 499 ns cycle.
   G1    A last entry cut to 1 ns by a cycle of 501  high      A CONFIG_CHANGE walks the used admin   ``tb_sgate_cut`` (64 gates,
         ns on all 64 gates loads the pipeline with            entries and answers SLVERR when an     four refused lists, five
         128 jobs per 240 cycles, edges fall behind            entry starts after SG_CYCLE - 500 ns   accepted lists at the limit
         without bound, and register jobs and                  and before SG_CYCLE. An entry at or    checked every cycle)
         restarts never start.                                 after SG_CYCLE is accepted (Interface
                                                               Specification 5.3).
   G2    A 900 ns jump without a step passes two     high      The specification states the n-th      none (specification)
         edges; the second is shown only after the             edge passed by one jump, at the
         job of the first.                                     latest 137 x n cycles after E1.
   G3    A step whose old sample lies within 64 ns   high      The specification gives the held       ``tb_sgate_restart`` (steps
         before the next edge applies that edge in             state as the design makes it, with     away from edges only)
         cycle S, which the specification denied.              the swap of an idle gate in cycle S.
   G4    The specification gave stream gates the     high      Section 5.3 defines T for stream       ``tb_psfp`` (gates, base in
         256 ns lead and a T of the admission path,            gates, keeps the first boundary at or  the past)
         which they do not have.                               after T, and bounds a change under
                                                               500 ns after T to 230 cycles.
   G5    The request and the filtering document      low       The filtering document gives the hold  none (documents)
         gave different holds of a gate during its             and the wait of the recompute.
         own list change.
   AB1   QMAX_SDU 512 and a 1,000-byte copy: 16      high      When QMAX_SDU modulo 32 is below 16,   ``tb_buffer`` (QMAX_SDU stop,
         lines and the 8-byte abort word make 520              the reader marks the last line below   limits 60 to 1,518, frames of
         stored bytes against a charge of 512, so              the limit and holds its upper word     the limit, 1 and 40 bytes
         the charge, kept as the shorter, runs 8               until the next line shows whether the  longer, and dropped at the
         bytes short of the wire. The overrun                  frame runs past QMAX_SDU. The copy     end)
         predates the change.                                  then ends with tuser on that word.
                                                               A good frame of the limit is sent
                                                               whole. The length reported is the
                                                               bytes sent.
   AB2   The note put the shaper one cycle behind    high      None needed in the RTL: the shaper     ``tb_sched`` (test_cbs_cut);
         the channel, where a dequeue of another               takes the report in the same cycle as  no test of the other-class
         class would drop its correction.                      the channel and applies it in the      dequeue yet
                                                               next whatever is dequeued. Section
                                                               2.4 now says so.
   AB3   A 10 Gb/s frame ends good on a 1 Gb/s copy  high      The reader reports once per copy       ``tb_buffer``
         that is later cut at QMAX_SDU: two reports            (len_sent_r), so the stored length
         for one copy.                                         stands. Interface 4.7 states that the
                                                               first of the two events sets the
                                                               charge.
   AB4   The test rule had no lower bound and added  medium    Interface 4.7 gives both bounds from   top-level abort test (written
         the tags twice, so the old design passed              the first beat of the copy, with N     from 4.7 by verification)
         it.                                                   the wire bytes sent and the 114 ns
                                                               release point.
   AB5   Microarchitecture 2.4 still said that an    medium    Section 2.4 and the reader port table  review
         aborted copy sends no length.                         give the three report cases.
   AB6   The charge was promised before the last     low       Interface 4.7 says within three        review
         beat, which a drop at the end can miss by             cycles of the verdict or the QMAX_SDU
         a cycle.                                              stop.
   LC1   OPER_CYCLE_EXT above OPER_CYCLE: a change   high      The cycle unit extends, and refuses,   ``tb_gcl_extend`` for EXT
         several cycles ahead was extended from the            only when the change lies in the next  below the cycle; EXT above the
         running cycle, dropping cycle starts, and             cycle (d below twice OPER_CYCLE), and  cycle not yet covered
         rule (b) could refuse a change whose own              decides again at later starts.
         cycle end lies after T + 256 ns.
   LC2   A time step between the change time and     medium    Interface 5.2 states that the table    ``gate_time_step``,
         its placement: the change either happens              and the deadline hold without a step,  ``time_step`` (no step in that
         against the table or is refused after T +             and that a change time passed during   window yet)
         256 ns.                                               the restart takes effect when it
                                                               ends.
   LC3   An admission request decided before the     medium    Not fixed in this landing: the         none yet
         refusal is checked under a list that never            admission unit would hold requests of
         runs.                                                 the port until the change is placed
                                                               or refused. Listed in the known
                                                               issues.
   LC4   Section 5.3 carried the refusal over to     medium    Section 5.3 excludes stream gates      review
         stream gates, which have no refusal.                  from the refusal.
   LC5   A change refused at its placement shows     medium    Interface 5.2: poll until bit 3 is     ``tb_gcl_extend`` (refusal
         bit 3 for a few cycles, so a driver that              set or bit 0 is clear.                 pulse and pending)
         waits for bit 3 alone can hang.
   J1    Every cycle advances 3 ns, which is no      medium    Interface 5.1 holds the edge rule to   ``tb_gcl_edges`` (fast time)
         jump, and an entry of 16 ns ends before               a time that advances at most 16 ns
         its end is compared, so the edge shows                over any seven cycles, which the
         in the third cycle.                                   480 MHz time meets. No check over
                                                               several cycles is added.
   J2    A step or jump reaches the change time of   high      Already met: the swap and the restart  ``tb_sched_hold`` (jump to
         the first list of a port that runs no                 come in the same cycle. Interface 5.2  first list)
         list.                                                 and 5.5 state it.
   J3    A 4 ns jump 100 ns before a pending change  high      Already met for the gates: the swap    ``tb_sched_hold`` (jump before
         puts the restart target past the change               during the wait for the target         change)
         time.                                                 restarts the new list. Interface 5.2
                                                               states it.
   J4    The bound of 7.2 does not count the gates   high      Forward moves up to TIME_STEP_THRESH   ``gate_move_a`` to ``_e``,
         closed by a restart.                                  (at most 16 ns) no longer restart the  ``gate_jump`` (steps)
                                                               lists (rows L). Interface 7.2 states
                                                               that the bound assumes a time
                                                               without steps.
   J5    A TIME_STEP_THRESH below 3, a second step   low       Interface 3.4 gives the outcome of a   review
         during a restart and a time unit with a               low threshold and excludes a coarse
         coarse tick were not covered.                         tick. Section 5.5 counts 1,000 cycles
                                                               from the last step or jump.
   H1    One sample meets a release that the cycle   medium    Already met: the later operation is    ``tb_sched_hold`` (two entries
         end cuts to 1 ns and entry 0 of the next              passed as the lead. Interface 5.1      one sample)
         cycle, which a change cuts to 1 ns.                   states the net value.
   H2    A restart counts a hold or release entry    medium    The walk takes entries that start      ``tb_sched_hold`` (entry at
         that never runs, and a target in the                  before the cycle time and, in an       cycle end, restart in
         extension of a cycle found entry 0 of a               extension, the entries of the          extension)
         new cycle.                                            extended cycle. Interface 5.5.
   H3    o_mm_hold moved during a restart and        low       The port keeps o_mm_hold during a      ``tb_sched_hold`` (hold moves
         showed the old list past a change time met            restart. Interface 5.5.                in restarts)
         by it.
   Q1    A 1,000-byte frame cut through while its    high      An ended cut-through head above        ``tb_sched`` for ended heads
         class is closed ends good above QMAX_SDU              QMAX_SDU keeps the QMAX_SDU charge,    at or below QMAX_SDU. The case
         500 and is then timed at W(1,004), which              and the reader stops its copy there,   above it has no test yet.
         never fits a 600 ns window.                           so no head is timed above W(QMAX_SDU
                                                               plus its tags). Interface 4.6.
   Q2    A discard holds the reader, so a frame      medium    The discard adds nothing to the        ``tb_sched`` (discard beside a
         whose header completes meanwhile finds                frame count behind o_chan_idle and     frame on the wire)
         the channel busy and is not cut through.              takes the reader straight to its
                                                               release, without descriptor or line.
   Q3    The reused discard path would pulse         low       A stored discard reports no length     ``tb_buffer`` (discard phase,
         o_cut_started and report a length, and                and frees only its own copy, so the    multicast and demoted copies)
         the release of multicast cells was not                cells of a multicast frame are freed
         stated.                                               with its last copy. Microarchitecture
                                                               2.4.
   Q4    A QMAX_SDU of 0 or below 60 would discard   low       QMAX_SDU takes 60 to 2,047 bytes and   ``tb_sched`` (QMAX_SDU writes)
         every frame of the class, and 4.6 and                 other writes answer SLVERR. Interface
         4.7 measured frames differently.                      4.6, 4.7 and 6.7 count stored bytes.
   GE1   An add queued or being decided when a       high      The port counts as holding             ``tb_admit`` (lock window),
         PORT_CTRL write clears GATE_ENABLE commits            reservations for every lock from the   ``admission_lock_race``
         with its ungated bound, and the same gap              REQ_PUSH of an add until its result.
         exists for every setting locked by a                  Interface 6.9.
         reservation.
   GE2   A GATE_ENABLE change while a list change    low       Interface 5.2 states that the pending  review
         is pending was not described.                         change is kept, because GATE_ENABLE
                                                               only selects whether the gates follow
                                                               the list.
   L1    A backward step 37 ns before a change time  high      A change made ahead stays undoable     ``gate_step_change_a``,
         that the lead time had reached left the               until its record is shown: the copy    ``_b``
         new list running from the earlier time,               into the admin bank starts then, the
         before its change time, and a port that               old oper parameters are kept, and a
         ran no list showed it before its base.                step before that brings back the old
                                                               bank, parameters and pending flag.
                                                               A restarting list, or a step in the
                                                               cycle of the change, makes the change
                                                               only when the time itself reaches it.
   L2    A 40 ns correction, which the stream gates  medium    Not changed: a forward move of more    review
         followed before, is now a step and                    than 16 ns is a step for every list.
         restarts all 64 stream gates (about                   Interface 3.4 and 5.3 state it, and
         20 us).                                               5.5 gives the 20 us.
   L3    A 17 ns cycle with a last entry cut to      medium    The queue holds 16 records. Its        ``tb_gcl_moves`` (short
         1 ns puts two edges in every 17 ns, so                overflow is asserted in every test.    cycles, at most 7 slots held),
         nine records can wait, not the six                    Microarchitecture 3.4 recounts the     ``gate_short_a``, assertion
         counted.                                              bound.                                 ``a_no_overflow``
   L4    A 480 MHz time with a correction of 12.5    medium    Interface 5.1 counts each move as      ``gate_move_e``,
         ns (advances 3, 2, 2, 2, 2, 2, 15) broke              3 ns against 17 ns over seven cycles   ``tb_gcl_moves``
         the 15 ns over seven cycles of the rule,              and 240 ns over 112, states the
         although the design follows it.                       outcome outside the rule and lets a
                                                               change cut entry 0 up to 15 ns.
   L5    The entry a restart found, taken at once,   medium    Already met: the port keeps its gates  ``tb_sched_hold`` (hold moves
         would show its gates and hold before the              closed and o_mm_hold at its value      in restarts)
         restart target.                                       while the restart record waits.
                                                               Interface 5.5.
   L6    The guard band dropped the cap of a         high      Already met: the pending flag that     ``guard_change_lead``
         pending change 48 ns before its time,                 the guard band takes stays set while
         when the engine made the change.                      the change record waits, and that
                                                               record, as the cycle end, brings the
                                                               lead of the new list.
   L7    OPER_LEN, OPER_CYCLE and OPER_ENTRY reads   low       The OPER registers and the bank reads  ``gate_step_change_a``,
         showed the new list up to 48 ns before the            follow the lists as shown.             ``_b``
         change while LIST_STATUS still showed it
         pending.
   L8    The step and the 16 ns limit were stated    low       Interface 3.4 defines the move, the    review
         in 3.4 and again in 5.1, and 5.1 left out             step and the limit, and 5.1 refers
         backward moves.                                       to it.
   LT1   After a move the lead time passed an        high      A cycle end or change waits until the  ``tb_gcl_moves``,
         entry end and a cycle end 1 to 5 ns                   entry end is set up and compared, and  ``tb_sched_hold`` (moves
         behind it before the entry end was set                both edges pass in one event.          across operations),
         up, so the last entry got no record and                                                      ``gate_move_a`` to ``_c``
         its release was lost.
   LT2   A restart target 10 ns after a pending      high      A restart target at or after a         ``tb_sched_hold`` (restart in
         change was reached ahead of the time, so              pending change keeps the list          extension)
         the list opened before the change and                 aligning until the time reaches the
         showed the new list without a restart.                change.
   KT1   A 17 ns cycle with a last entry cut to      high      The setup of each entry also finds     ``gate_short_a`` to ``_d``,
         1 ns ran about 6 ns further behind its                whether the next entry ends before     ``tb_gcl_moves`` (short
         schedule in every cycle while a change                the cycle end. A cycle end behind an   cycles)
         was pending, because each cycle end                   entry that does not is taken without
         waited for the setup of the 1 ns entry                waiting for its setup, so such a
         (11 cycles for 17 ns).                                cycle takes seven cycles.
                                                               Microarchitecture 3.4.
   K1    A change 2 ns after a cycle start waits     high      While a change that the lead time has  ``gate_short_d`` (failed on
         for the placement of the cycle end, and               reached waits, no entry end or cycle   ``a_due_taken`` before the
         the end of entry 0, 16 ns after the                   end at or after it is taken.           fix)
         start, is taken before it. Entry 1 gets
         a record although it never runs, and the
         swap shows 14 ns late.
   K2    An extension in the cycle of an entry       high      Already met: an entry event holds the  ``gate_short_e``
         event leaves the finding of the setup                 cycle unit, so an extension never
         made with the nominal cycle length, and               comes in the cycle of an event. An
         entry 2 of an extended 17 ns cycle (16,               extension discards what the setup
         16, 16 ns, change 33 ns after the start)              found, and a setup finds it again in
         gets no record.                                       SU_ADD_HI after the new length.
   K3    Microarchitecture 3.4 still said that a     low       Microarchitecture 3.4 rewritten.       review
         change does not wait for the placement
         of the cycle end and that every cycle
         end waits for the entry setup.
   IN1   If the row kept for the apply step were     medium    In the cycle that the lookup result    ``tb_stream_table`` (frames in
         taken one cycle late, one cycle early or              of the command is ready, the valid     the take cycle), assertion
         from the live read data, a frame taken in             bits and key matches of the kept row   ``a_cmd_row_matches_lookup``
         the take cycle of a command would have its            must equal those of the lookup. A
         active-bank row merged into the shadow                directed case sends a frame in the
         bucket, overwriting three ways. No                    take cycle on a filled active bucket.
         assertion fired and tb_ingress passed.
   IN2   a_apply_row_fresh missed a row write given  low       The flag is set at the take when no    assertion
         in the take cycle or the two cycles after             row write is given in that cycle, and  ``a_apply_row_fresh``,
         it, because the read data set the flag                any later row write clears it.         ``tb_stream_table``
         with priority.
   ====  ==========================================  ========  =====================================  ==============================
