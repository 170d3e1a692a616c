Design review
=============

The plan was reviewed before design work by working concrete cases through it. Rows R1 to R12 are
the faults found in the plan, and rows S1 to S6 are the faults found when the settled rules were
reviewed again. Row V1 is a fault that the tests found in the built design. Rows T1 to T5 are the
faults found when the memories were reshaped around one word per Alloc-ID, and rows U1 to U4 the
findings of a reading of the reshaped design as built. Rows W1 to W5 are the faults found by reading
the change that moved the granted bytes of a node-served fixed grant into its SImax node before it
was built, and row W6 is a fault of the first admission rule that the guarantee tests showed. Each
of these faults is fixed in the specification and, except where its row says otherwise, in the
RTL, and each row names the tests of ``dv/tests/regress.txt`` that cover it.
Rows C1 to C3 are the faults found while closing the flow (integration time, layout and proof
depth), and each names the make target or script that covers it. Rows H1 and H2 are faults of the headroom
target, H1 found by a test of records taken just before a cutoff and H2 by reading the fix of H1
as built. The activity rows R10, S6, T3 and
T4 are measured by ``activity_sparse`` and ``activity_fixed8``, and both meet their targets.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test
   * - R1
     - Commits left the shadow FIFO in staging order, so a deactivation staged for frame 150 behind
       an activation for frame 300 waited until 299 and the Alloc-ID kept its grants. After a tick
       that skipped numbers, a head entry never committed and the FIFO filled.
     - high
     - Every tick commits all entries targeted at or before its list frame. A target before the
       last staged one or already passed is rejected.
     - stage_commit
   * - R2
     - Outstanding bytes drifted for good. A list dropped at the seal had already lowered requests,
       and usage records of an earlier instance arrived after a reactivation had cleared the
       counters.
     - high
     - A job without a free list buffer at its cutoff is skipped and touches nothing. Records
       framed before the activation list frame are dropped, and an activation writes the whole
       request word.
     - stall_port, ingest_drops, frame_wrap
   * - R3
     - A commit shortened SImax and offset and moved a pending event into a slot already walked,
       so it fired 1,024 frames late.
     - high
     - A moved event goes to max(previous service + new offset, list frame), and a miss is counted
       when the new deadline has passed.
     - commit_race
   * - R4
     - A job still running at its port's next tick raced the walk and the commit, so calendar
       events were lost or linked twice.
     - high
     - The commit and the walk wait until the port's job has sealed and its inserts have drained.
     - overrun, tick_merge
   * - R5
     - Generation-tagged accumulator and ONU tables aliased after reset and after exactly 2^w jobs,
       so a stale match skipped an overhead and lost or overlapped a record at the seal.
     - high
     - Per-job present bits in flops, cleared in one cycle at job start.
     - min_grant_edge, tb_grant
   * - R6
     - With 64 saturated best-effort Alloc-IDs on 16 ONUs the water-fill reserved 64 overheads
       while the ledger charged 16, leaving 48 overheads unassigned in every frame.
     - high
     - Overheads are settled after guaranteed and colorless grants, one per ONU, carried by the
       ONU's first contender. A leftover pass offers the ledger's real remainder.
     - surplus_fairness, tb_sur
   * - R7
     - Two inserts into one slot on consecutive cycles both read the old head, and two placements
       read one booking word before either write landed.
     - high
     - Inserts go through a queue drained by the calendar, with forwarding between back-to-back
       operations on one head, link or booking word.
     - tb_cal
   * - R8
     - Two ports ticked 200 cycles apart with equal cutoffs, so the second job waited and its list
       was late in every frame.
     - medium
     - Software spaces cutoffs at least one job budget apart, and a spacing error is flagged.
     - cutoff_spacing
   * - R9
     - With 512 reporting assured Alloc-IDs every allocation read and wrote its accumulator and ONU
       entries on one-port RAMs, and the job took about 4,000 cycles against 3,750.
     - high
     - Present bits in flops, guaranteed bytes held per contender, inserts queued after the passes,
       and budget lines for windows and colorless grants.
     - fixed_512, surplus_headroom
   * - R10
     - 26 reporting best-effort Alloc-IDs per port cost about 11 counted accesses each against an
       allowance of 4, and the plan counted only some RAMs.
     - high
     - Bitmaps in flops, report fields in their own macro, no SImin event for SImin of 1, one head
       write per run of inserts. Every RAM counts, as settled in S6.
     - activity_sparse, activity_fixed8
   * - R11
     - Single-bit bitmap writes replaced whole 64-bit words on macros without a write mask, and a
       full walk needed 2,048 accesses, so jobs started with due bits unset.
     - high
     - Bitmaps in clock-gated flops, a job never starts before its walk has ended, and the walk is
       budgeted at about 1,150 cycles.
     - fixed_512, tb_cal
   * - R12
     - Refusing any grant that would leave a remainder below the minimum grant refused the last
       water-fill allocation and left a whole share unused.
     - medium
     - The ledger refuses only a data grant below the minimum grant and a new burst without room
       for overhead plus the minimum grant.
     - surplus_saturation, min_grant_edge
   * - S1
     - Reports and usage of an Alloc-ID active for more than 4.1 s failed the modulo-2^16
       activation compare and were dropped. A port that staged nothing for 4.1 s had its next
       command rejected.
     - high
     - A guard bit, set at activation and cleared by the first accepted usage record, limits the
       activation compare. The last-staged check applies only while the FIFO holds entries.
     - frame_wrap, stage_commit
   * - S2
     - A small remaining request below the minimum grant was refused by the ledger in every frame,
       which silenced an assured Alloc-ID.
     - high
     - A nonzero guaranteed request below the minimum grant is raised to the minimum grant rounded
       up to the granule.
     - small_request
   * - S3
     - Colorless grants kept going to a companion Alloc-ID after it had been deactivated.
     - high
     - A colorless grant needs the companion's own context active and on the same ONU-ID as the
       predictive Alloc-ID.
     - colorless_companion, surplus_colorless, tb_pred
   * - S4
     - Booking counted ABmin only, so a slot admitted more fixed load than fits once overheads are
       paid, and admitted fixed Alloc-IDs starved.
     - high
     - The booking amount includes the burst overhead and the report field. Alloc-IDs of every type
       whose deadline is the current list, carried or missed ones included, are served before those
       that can still wait, because a range-0 placement can still overbook a slot.
     - overhead_booking, fixed_guarantee
   * - S5
     - One lost tick left a wheel slot unwalked, so its events waited 1,024 frames.
     - high
     - A tick whose number jumps walks every skipped slot, at most 1,024, before the port's next
       job.
     - tick_jump, tick_merge
   * - S6
     - At 5% reporting the allowance is 168 accesses per port and frame, while the plan's own table
       gave about 7 per due or reporting Alloc-ID in the context and calendar RAMs alone, and the
       count left out statistics, list buffers and queues.
     - high
     - Every RAM wrapper instance is counted and the total is compared with the requirement's
       figure, with the count of each RAM beside it. Bitmaps are flops, and each visit reads the
       context and request word in one access of each RAM.
     - activity_sparse, activity_fixed8 (both print the accesses of every RAM instance beside the
       total)
   * - V1
     - At 90% admitted load with slots booked above ``GTD_BUDGET`` by range-0 placements, a
       reporting Alloc-ID at its deadline was refused in the demand pass, because the whole fixed
       pass, events that could still wait included, and reporting Alloc-IDs earlier in index order
       had taken the bytes.
     - high
     - Every event at or past its deadline sets ``MAP_DUE_CARRY`` whatever its type, and the fixed
       pass serves it first with the sizing of the demand pass. A granted reporting Alloc-ID has
       its ``request`` lowered through the context bank before the demand pass, which still makes
       contenders in index order.
     - deadline_first, and surplus_random at its default 2,000 frames (the regression runs 200)
   * - T1
     - A usage record applied by read-modify-write in the middle of its port's job lowered the
       outstanding bytes, and the final pass then wrote the Alloc-ID word back from a copy read
       before it, so outstanding stayed too high for good and the deltas lost the record.
     - high
     - Records of a port whose job is queued or running wait in its input FIFO until the seal, so
       the job owns its port's words from the first read to the last write-back. Within the job a
       colorless grant to a companion that the demand pass visited marks the word, and the
       write-back then merges the request state instead of writing its stale copy.
     - usage_during_job, tb_sur (write-back of marked words), tb_pred (marks and word updates),
       colorless_companion, ingest_backtoback, tb_rpt (jobs and commits emulated under traffic)
   * - T2
     - Nothing held the whole word between the demand pass and the final pass, so each write-back
       became a read and a write, 1,024 bank cycles for 512 visits, and a parameter change that
       wrote the whole word zeroed outstanding and the deltas.
     - high
     - The demand pass hands the whole word to ``sgn_sur`` with each visit, 32 in flops and the
       rest in a RAM behind them, and the write-back is a plain write that adds the granted bytes.
       A modify reads the word and writes it back with the new context.
     - modify_keeps_state, tb_sur (512-visit jobs within their cycle budget), surplus_headroom,
       stage_commit
   * - T3
     - With every fixed SImax at 8, about 60 fixed services per port frame, a fixed service cost
       about 8.5 accesses (walk, visit read and write, slot words, node and link writes, usage)
       against an allowance of about 4.
     - high
     - Granted bytes go into the Alloc-ID word's deltas instead of a statistics access at the
       seal, and inserts into one slot are written as one chain, with the slot word and the old
       neighbour's link once per run. The SImax node carries what the fixed pass needs and the
       calendar keeps up to 160 walked nodes, so a fixed-like Alloc-ID is served from its node
       without a word access, and the granted bytes of that service stay in the node (rows W1 to
       W5). The four runs of the second mix come to 358 to 362 accesses per port frame against
       about 404 (``make test``, ``activity_fixed8``).
     - activity_fixed8, node_service_stats, node_service_modify, node_service_reactivate,
       node_bytes_overflow, node_bytes_walks, tb_cal, tb_ctx, tb_gtd
   * - T4
     - Counting every Alloc-ID with a nonzero request as reporting took in non-reporting fixed
       Alloc-IDs whose full bursts mark them backlogged, so the allowance could not be missed,
       and the request held in the design at the cutoff is stale while records wait.
     - medium
     - Only status-reporting Alloc-IDs count as reporting, when a report of theirs was accepted
       in the frame or the reference model's request is nonzero at the cutoff. A non-reporting
       Alloc-ID counts only when due.
     - activity_sparse, activity_fixed8 (both print the counts per port frame)
   * - T5
     - A statistics read that took the word and the counter in two steps could see a flushed delta
       twice or not at all.
     - medium
     - The read passes through the word bank in order with every flush of that bank, carries the
       deltas it finds to ``sgn_stat`` on the same channel and is answered the counters plus those
       deltas. It writes nothing, so no job copy of the word is disturbed.
     - stat_read_order, tb_stat (flush and read in adjacent cycles in both orders), tb_ctx
       (write-back, usage, commit and statistics read of one word in adjacent cycles),
       stat_readback
   * - U1
     - The calendar counted a port's inserts as pending only from its own queue, so the two inserts
       that the registered insert join can hold were unseen, and a commit or walk of the port
       could start while the last insert of its job was still on its way.
     - high
     - The join reports per port the inserts it holds, and the calendar counts each insert from
       the cycle the join takes it until its placement retires. A commit or walk of the port waits
       for both. The calendar checker asserts that no commit or walk starts while an insert of its
       port is in the join, at the queue input, in the queue or in the placement pipeline.
     - tb_cal (``held_inserts``: the join's output held so that a commit and a walk arrive behind
       the last insert of a job), the checker in every top-level test
   * - U2
     - A placement with ``RANGE`` = 0, or one whose whole window is booked, takes a slot above
       ``GTD_BUDGET`` with the admission rule met, so the urgent events of one list can exceed
       ``CAPACITY`` and software had no way to see it.
     - high
     - Every placement with no fitting candidate flags ``ERR_BUDGET`` on its port, enabled and
       counted like the other causes. The SImax guarantee is stated for a port with no such
       placement, and the reference model computes the flag.
     - budget_overbook, tb_cal (count of over-budget placements against its model), and the
       guarantee tests, which fail on any such placement (W6)
   * - U3
     - The gate-level run checked reset and a few register accesses, and no grant list.
     - medium
     - ``make gate`` replays a two-port stimulus of fixed, reporting, predictive and non-reporting
       Alloc-IDs with commits and a quiet window on the small netlist and on the RTL, and compares
       every list with lists the reference model wrote. ``gnt_tlast`` and ``gnt_tuser`` are now 0
       while ``gnt_tvalid`` is low, so the stream leaves reset known.
     - ``make gate`` (``tb_gate``, ``tb_gate_lists``), outside continuous integration
   * - U4
     - Continuous integration took 32.0 minutes against its half-hour aim, because the mutant stage
       kept plain builds of its own beside the coverage builds of the regression.
     - low
     - The mutant unit copies are plain models built at ``-O0``, because as coverage builds their
       generated headers differed from the regression's and the compiler cache gave back almost no
       objects. The proofs run half as many at a time as there are jobs. The aim is still missed
       and listed, because the copies build slowly and the regression has grown.
     - ``.ci/run``
   * - W1
     - A fixed Alloc-ID had *B* bytes in its SImax node. The demand pass of job *L* read its word to
       apply a held usage record, a statistics read then merged *B* into the word, and the
       write-back wrote the copy read before the merge, so *B* was lost from ``granted`` and from
       the outstanding bytes.
     - high
     - Node bytes move into the word only in accesses that serialise with the port's job, which
       are the fixed-pass visit that reads the word of a held node and the commit's own access for
       a modify. A held node at ``NODE_BYTES_FULL`` or above is read that way instead of being
       served. A statistics read adds the node bytes to its answer and moves nothing.
     - node_bytes_matrix (reads while a visit of the same Alloc-ID runs), node_bytes_stat_windows,
       node_bytes_reads, node_bytes_commit_windows, stat_read_order, tb_gtd (bytes moved only by visits of held nodes), tb_ctx (node-byte merges of the commit
       client among the other clients)
   * - W2
     - A statistics read merged *B* and zeroed the node in RAM, and the re-insert then wrote the
       walked-node table's copy plus the new grant, so *B* was counted twice. A read made while the
       new grant waited in the insert queue behind another port's catch-up walk missed it.
     - high
     - A statistics read waits until its port has no calendar insert pending, no fixed-pass write
       on its way to the word bank and no commit running, and the fixed pass starts no move
       meanwhile. The read takes the bytes from the walked-node table when the table holds the
       node, and from the node RAM otherwise.
     - node_bytes_matrix (reads with the bytes in the node RAM, the walked-node table and the
       insert queue), node_bytes_stat_windows, node_bytes_reads, stat_read_order, node_service_stats, tb_cal (reads held back by a fixed-pass write or a commit, answered
       with the model's node bytes), tb_gtd (moves held back while a statistics read waits)
   * - W3
     - A reactivation committed ``CTX_ACTIVATE`` before it released the calendar event, so bytes
       handed over at the commit landed after the clear. The new instance inherited *B* in
       ``granted`` and in its outstanding bytes, and a reporting successor had every report cut by
       *B*.
     - high
     - An activation clears the node bytes together with the statistics and the outstanding bytes
       and adds them nowhere. A modify moves them into the word in an access of the commit, after
       its own word accesses, and the commit is not done until the bank has taken it. A
       deactivation leaves them in the idle node, where statistics reads still count them.
     - node_bytes_matrix (deactivations, modifies, reactivations and resets in each of the three
       places), node_service_reactivate, node_bytes_commits, node_bytes_commit_windows (the event linked,
       walked and due, or its re-insert queued at the commit), tb_cal (bytes handed over by each
       modify against its model)
   * - W4
     - A walked node was held from the tick to the end of its port's job, so the walked-node table
       had to hold the due events of every port whose tick-to-cutoff window overlapped, about 120
       at 60,000-cycle frames with a cutoff of 12,000, 240 at 30,000-cycle frames and more with a
       long cutoff. A table sized for one register setting would have overflowed like the
       held-grant tables before it.
     - high
     - Slot *L* is walked ``WALK_LEAD`` (1,875 cycles) before the port's cutoff, so a port holds
       its nodes for about one job. With cutoffs at least ``JOB_BUDGET`` apart and every job's
       inserts linked within 5,625 cycles of its cutoff, the table holds the nodes of at most two
       ports whatever ``CUTOFF``, the tick stagger or ``LOOP_DELAY``. Its 160 entries
       (``DUE_DEPTH``) hold two lists of the second activity mix. A node that finds the table full
       is read again by its insert and its Alloc-ID is served from the word, which costs accesses
       and changes no outcome.
     - activity_fixed8 at ``LOOP_DELAY`` 4, 2 and 8 and at ``CUTOFF`` 30,000, which print the
       table's highest occupancy (at most 73 of 160 entries and no refused fill in the four runs of
       ``make test``), tb_cal (a table filled past its depth, whose refused nodes are read again by
       their inserts)
   * - W5
     - Slot *S* was booked up to ``GTD_BUDGET``. A modify raised ``AB_MIN`` and kept ``SI_MAX`` and
       ``OFFSET``, so the event kept its old booking while the node served the larger grant. The
       list then needed more than fits, an urgent event missed SImax and ``ERR_BUDGET`` stayed 0. A
       moved event also had one candidate whatever its ``RANGE``.
     - high
     - A modify that changes *k* re-books its event in its own frame and flags ``ERR_BUDGET`` when
       that frame ends up booked above ``GTD_BUDGET``. The admission rule asks a modify to keep
       ``SI_MAX`` and ``OFFSET`` and not to raise *k*, because a moved or re-booked event has one
       candidate. A new interval or a larger grant is given by an activation.
     - modify_rebook, modify_full_slot (a raise of ``AB_MIN`` on a slot booked to the budget, and
       a move of a ``RANGE`` 3 event into its one full candidate), budget_overbook, fixed_guarantee and ingest_guarantee (modifies under the admission rule, with churn)
   * - W6
     - Under the first admission rule ``fixed_guarantee`` counted 546 over-budget placements in
       2,001 frames and ``ingest_guarantee`` 1,275 in 2,020 lists at 90% admitted load (``make
       test``), although neither missed SImax. The guarantee is stated for a port with no such
       placement, so both tests ran outside it.
     - high
     - The rule counts every guaranteed Alloc-ID, sets ``GTD_BUDGET`` to ``CAPACITY`` minus
       ``SN_WINDOW`` and ``RANGING_WINDOW``, and keeps the sum of *k* / ``OFFSET`` at or below 90%
       of ``GTD_BUDGET``. Every ``RANGE`` is at least 2 and no *k* is above ``GTD_BUDGET`` / 16.
       Both tests admit by the rule and fail on any ``ERR_BUDGET``.
     - fixed_guarantee, ingest_guarantee, with no over-budget placement at 200 frames in ``make
       test``. Single runs at 300 frames on seeds 1 to 5 and at 2,000 frames (seeds 1 and 2 of
       fixed_guarantee, seed 1 of ingest_guarantee) counted none as well. No make target holds the
       300-frame runs, and ``make long``, which holds the 2,000-frame runs on seed 1, has no
       result.
   * - C1
     - Continuous integration used 232 processor-minutes (``.ci/run`` on eight processors), which
       would take about two hours on a machine of two processors, where it must end within 90
       minutes.
     - medium
     - Tests run shorter in the regression where their length is not what they measure, and
       ``make long`` runs them at full length (``dv/tests/regress_long.txt``). The activity and
       eight-port runs, whose lines the other tests reach, run on the plain build, a third of the
       cost of a coverage run. The top-level coverage model is compiled at ``-O2``, the checkers
       are left out of line coverage, and the report checker updates only the bits written in a
       cycle. Every stage prints its wall and processor time, and ``.ci/run`` sums them in a table
       per stage.
     - ``.ci/run`` on two processors (``taskset -c 0,1``), 87.1 minutes and 174 processor-minutes
   * - C2
     - The largest units could not be routed whole in reasonable time at any size set, because
       their largest logic serves every port.
     - medium
     - Such a unit is cut into the partitions that ``syn/config.mk`` lists for it. Each partition
       has the partitions below it cut out and their pins made ports, so every cell of the unit is
       in one partition, and each is laid out from the same config and SDC with the unit budget on
       its ports.
     - ``make pnr`` (``PNR_UNITS`` may name a partition). The README lists what has been laid out.
   * - C3
     - The bounded proofs stayed below two turns of the wheel (63 cycles at the small build), so an
       event placed again after its service, and most of what carries over from one job to the
       next, rested on the bound checkers in simulation.
     - medium
     - The seal is proved alone by k-induction, with the ledger's sealed tables as free inputs held
       to the ledger's rules, so its three properties hold at every depth. The calendar has list
       invariants over its SImax lists and events. k-induction with them does not close, so they
       are checked to a bound, which ``doc/formal.rst`` gives with the other depths.
     - ``make formal`` (``seal`` ``prove``, ``cal`` ``lists``)
   * - H1
     - A job launches only once the records of its port taken before the cutoff have been applied.
       With the ``headroom_simin`` load, 32 reports taken from 39 to 8 cycles before the cutoff,
       each applied by a read and a write of its word, held the launch back 41 cycles and the list
       sealed 3,768 cycles after its cutoff. With other ports streaming, the waiting port had one
       pick in eight at the ingest's take stage, so a full FIFO could wait for hundreds of cycles.
     - high
     - The seal starts once the ledger has answered the job's last request and runs beside the
       write-back, which took ``headroom_simin`` from 3,727 to 3,208 cycles. The take stage picks
       the records of a port whose job or commit waits for them ahead of other ports, so the wait
       covers at most 43 records and 98 cycles, and the staging bound counts it per commit.
     - headroom_late, headroom_late_full, tb_rpt_take_wait, commit_after_burst
   * - H2
     - Eight ports of the ``headroom_simin`` load with cutoffs 3,750 cycles apart. A list posts up
       to 1,024 inserts, which the calendar linked about one every three cycles and not during
       walks, so one job's inserts and the next port's walk overran the gap between two cutoffs.
       The insert queue filled, and lists sealed up to 11,670 cycles after their cutoffs in
       30,000-cycle frames and 8,988 in 60,000-cycle frames.
     - high
     - The placement captures and compares in one stage and issues every second cycle, with its
       writes in the cycles between, and pops the queue as an insert loads. The drain links 2.09
       cycles per insert where it took 4.06, so one job's inserts and the next port's walk fit
       between two cutoffs, and every list seals within 3,208 cycles with ``ERR_QUEUE`` 0.
     - headroom_ports, headroom_ports_rated, headroom_late_ports (``make long``), tb_cal
