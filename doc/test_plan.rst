Test plan
=========

The regression in ``dv/tests/regress.txt`` runs the top-level testbench and the unit testbenches on
fixed seeds, from random initial state and with every bound checker on. The top-level tests check
every grant list against the reference model in the scoreboard, and the unit testbenches check
their unit against a model of their own. A test listed in ``dv/tests/known_failures.txt`` stays in
the regression and does not fail ``make test``. Cover points are ``cover property`` statements in
bound checkers, labelled ``plan_*``. ``make coverage`` reads their hit counts from the Verilator
coverage data of each test, because covergroup ``get_coverage()`` returns 0 in this simulator. It
fails when a labelled point in the corner-case table below is missing from the data or was hit by
no test.

Unit testbenches
----------------

Each unit testbench runs on seeds 1 and 2.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - Checks
   * - tb_ctx
     - Context and request banks under random traffic from every client, forwarding between
       back-to-back operations on one Alloc-ID, stream throughput, sparse traffic behind a closed
       clock gate, and resets in mid-traffic and during the sweep. In adjacent cycles on one
       Alloc-ID a visit write-back, a usage read-modify-write, a commit and a statistics read, and
       with records of the Alloc-ID held in the report buffer a write-back, a usage record, a
       commit and a write that flushes the deltas, in random order. Node-byte merges of the commit
       client and statistics reads that carry node bytes meet the other clients, and commit
       accesses wait behind a statistics read. The commit and job writes that the bank reports to
       the report buffer are checked every cycle.
   * - tb_cal
     - Commits, walks and queued inserts against the calendar model, a full slot of 512 SImax and
       512 SImin events walked within the walk budget, flexible-interval edges, booking and commit
       races, and resets in mid-traffic. A run of 256 inserts of one port into an idle calendar, a
       served re-insert and an SImin insert per Alloc-ID in alternating slot words, must be linked
       within 2 × 256 + 6 cycles of the first reaching the queue. Three tests of their own post an SImin insert after a
       gap and check that only the walk of the frame ``SI_MIN`` after its list sets the eligible
       bit. In ``tb_cal_simin_short`` and ``tb_cal_simin_long`` the Alloc-ID's previous SImin
       event fired 100 and 33,000 one-slot walks before. In ``tb_cal_simin_dead`` it was found
       dead after a deactivation, 33 walks of a whole wheel pass, and the Alloc-ID is activated
       again. ``tb_cal_simax_skipped`` leaves an SImax event due through 33 skipped jobs that walk
       a whole wheel each, serves it in the next with its miss, and checks that its next event
       fires ``OFFSET`` frames later. In ``tb_cal_due_expired`` two events stay due through
       32,769 frames of skipped jobs, so that their deadlines read as after the list, and the one
       served and the one carried must each count a miss. Five more walk a port as the sequencer
       does after a tick error and check every walk against the model. In ``tb_cal_jump_commit``
       a tick past the wheel finds three events of its list frame's slot linked at the commit,
       which deactivates one and moves another. In ``tb_cal_behind_relink`` a tick 2^15 - 1
       frames behind an SImin target relinks the event, the modify of the commit before the list frame's walk finds it live, and the
       next SImin insert retargets it.
       In ``tb_cal_behind_fire`` the catch-up walk reads one SImin event exactly 2^15 frames
       before its target and another 2^15 + 2 frames before a target that the walk has still to
       reach, and both must fire. In ``tb_cal_modify_far`` an event is carried across a jump of
       about 2^15 frames, so its previous service reads as 32,664 frames ahead, and a modify must
       count a miss and move it to its list frame, where it fires and is served. In
       ``tb_cal_repeat_commit`` a commit after the walk of its list frame places two events in the
       slot just walked, and one is deactivated before that slot comes round. They run on seed 1.
   * - tb_stat
     - The ordered statistics queue and banks, a full queue, miss and error counter saturation, the
       48-bit counter wrap, error status, enables and the interrupt, and a reset with events
       offered across it.
   * - tb_grant
     - Ledger answers, the seal and the grant streams against the list model, for every granule,
       a list of 512 records sealed within the seal budget, random jobs with stream backpressure,
       and reset. Each job ends its write-back (``passes_done``) with ``grants_done``, at a random
       cycle after it, in the last cycle of the seal or 64 to 256 cycles after the seal, and the
       list must be published in the cycle after the later of the seal's end and ``passes_done``.
       Built at the small build, the bench runs ``tb_grant_small`` instead: two jobs whose
       ONU-IDs share their low three or nine bits (8, 9 and 1, then 1, 1023 and 513), with
       the records worked by hand, each ONU in its own burst.
   * - tb_rpt
     - Report and usage ingest against a reference of the ingest rules, with backpressure, holds,
       runs on one Alloc-ID and full-rate streams, the bitmaps read back, the demand scan, and no
       record taken during reset and initialisation. A job whose write-backs reach the bank 20 to
       60 cycles after its hold drops, with no flush of its entries until they have. As
       ``tb_rpt_scan_start`` the bench runs 600 jobs instead, which start their demand scans while
       records of the port are still put, applied at once and flushed in the start cycle and the
       cycle after. The scan visits the Alloc-IDs held before its start, an entry made from the
       start on is not flushed before the next scan, and the entries held before it leave with the
       job. As ``tb_rpt_take_wait`` it makes a job cut and then a commit cut on port 0 with every
       buffer full, port 0's FIFO full of records of distinct Alloc-IDs, the entries full of
       records of the other ports and those ports streaming on, and checks the wait until the busy
       of the cut's kind drops against the bound derived in the bench.
   * - tb_sur
     - Water-fill, final and leftover passes and the write-back against an independent water-fill
       model, ties, lists that run out of records, a late ledger state, a surplus phase of 512
       contenders within its 2,000-cycle budget, and reset. ``grants_done`` must come once per job,
       after the last answer of the job's requests and ahead of ``passes_done``, with no request
       after it.
   * - tb_act
     - Window timers, granted and deferred windows, ``ERR_WINDOW`` after a period of deferral,
       restarts by register writes, saturated job counters, and reset.
   * - tb_pred
     - Colorless grant sizes against the model, the companion's own context checked before each
       grant, a colorless pass of 512 notes within 600 cycles, backpressure on context and ledger,
       and reset.
   * - tb_gtd
     - The fixed pass against an independent calculation of its requests, bookings, inserts,
       write-backs and node bytes, with node lookups answered as hits or misses, nodes with bytes
       near and above ``NODE_BYTES_FULL``, moves of node bytes held back by statistics reads, and
       bank answers bunched behind node hits. The scan order is kept throughout, and a pass of
       about 500 due Alloc-IDs runs as fast as the context channel allows, with backpressure on
       every channel and a reset in mid-pass. Its demand scans find nothing, so the demand pass
       is left to the top-level tests.

Top-level tests
---------------

Each top-level test runs on seed 1, and a few also on seed 2.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - fixed_eight_ports
     - Fixed traffic on all eight ports with activations, modifies and deactivations staged
       throughout, including invalid ones.
   * - fixed_512
     - 512 fixed Alloc-IDs due in every frame on one port, each list of 512 records sealed within
       the job budget, and ``JOB_CYCLES``.
   * - commit_race
     - Commits that move, shorten or remove a pending SImax event at the frame its slot is walked,
       and the misses they count.
   * - stall_port
     - A framer that stops taking beats in mid-list, skipped jobs while both buffers are full, and
       the port resuming without holding up the others.
   * - min_grant_edge
     - Capacity and minimum grant set around the exact total of a full list, lists one byte short
       and the carried events that follow.
   * - tick_jump
     - Lost ticks, a restart with an earlier number, short and long jumps with their catch-up
       walks, and a repeated number that walks nothing.
   * - overhead_booking
     - 512 fixed Alloc-IDs whose booking must include burst overhead and the report field, with no
       SImax miss.
   * - cutoff_spacing
     - Cutoffs 200 cycles apart flag ``ERR_SPACING`` on the later port, and cutoffs exactly one job
       budget apart flag nothing.
   * - overrun
     - A cutoff next to the following tick, so jobs overrun, with commits staged meanwhile.
   * - regs_reset
     - Reset values, ``INIT_DONE`` during the sweep, register ranges and strobes, rejected indirect
       commands, and the error status, counter and interrupt chain.
   * - regs_axi
     - AXI4-Lite ordering of AW and W, backpressure on every channel, requests held through reset,
       ``IND_CMD`` waiting for the sweep, and a read and write of one register in one cycle.
   * - stage_commit
     - Random staging commands against the staging and commit rules, every rejection cause alone,
       and ticks that follow, jump or repeat.
   * - reset_traffic
     - A reset in mid-traffic with changes still staged, then a read, a write and a tick offered in
       the first cycle after reset, and a hand-worked list of the checked port.
   * - fixed_guarantee
     - Fixed Alloc-IDs, about a quarter of them with a report field, and about a quarter of
       non-reporting assured, non-assured and best-effort ones, admitted by the admission rule up to
       90% of ``GTD_BUDGET``, which equals ``CAPACITY`` with no windows. Churn in every frame
       deactivates, reactivates with new timing, raises *k* by an activation in place and modifies
       ``RANGE`` and ``ONU_ID``. The model and ``ERR_MISS`` must count no SImax miss, the scoreboard
       must find a grant in every SImax window, and the model and ``ERR_BUDGET`` must count no
       over-budget placement. The gap from the last grant before each activation in place to the
       first grant after it is measured from the kept lists and printed beside the larger ``SI_MAX``
       of the two instances, not checked, because the window check starts again with the new
       instance. 200 frames in ``make test`` and 2,000 in ``make long``.
   * - tick_merge
     - Cutoffs dropped by the next tick, a tick during a long walk, and two ticks merged into one
       commit and one walk.
   * - stat_readback
     - Statistics words read after every list of each port, and reads that meet a seal or a miss.
   * - axi_overlap
     - Reads and writes in flight on both channels at once, with the expected value of every
       register and of an indirect word.
   * - job_queue
     - Cutoffs that queue several jobs behind a running one, which seal and stream in cutoff order.
   * - ingest_eight_ports
     - Mixed service types with report and usage traffic on all eight ports, report loops of 2 to
       8 frames, stream backpressure and churn of activations, deactivations and surplus
       parameters.
   * - ingest_guarantee
     - Guaranteed load carried mostly by reporting assured Alloc-IDs with report loops of 2 to 8
       frames, admitted as in fixed_guarantee with ``CAPACITY`` cut so that the load is 90% of it,
       and churn of the same kinds, except that an activation in place only raises *k*. The
       model, ``ERR_MISS`` and the statistics words must count no SImax miss, and the model and
       ``ERR_BUDGET`` no over-budget placement. Gaps across activations in place are printed as in
       fixed_guarantee. 200 frames in ``make test`` and 2,000 in ``make long``.
   * - nonreport_full_short
     - Non-reporting queues fed faster than, exactly at and one byte below their grant, and the
       queue state inferred from each burst.
   * - deactivate_race
     - Deactivations that meet reports taken before, around and after their commit, while every
       Alloc-ID has an event in each slot.
   * - frame_wrap
     - Alloc-IDs kept active across the 16-bit frame wrap and more than 2^15 frames, with late
       records of an earlier instance still dropped.
   * - small_request
     - Reporting assured and non-assured queues below the minimum grant, served at the raised grant.
   * - ingest_drops
     - Every drop cause with its counter and interrupt, and the guard bit cleared by the first
       accepted usage record.
   * - ingest_backtoback
     - Usage records and reports on both streams of every port in every cycle, then with gaps.
   * - ingest_reset
     - A reset with records on the streams, and records offered in the first cycle after reset and
       after the sweep.
   * - activity_sparse
     - SRAM accesses with 26 reporting Alloc-IDs per port and the other 486 fixed and non-reporting
       with SImax spread from 16 to 512, compared in total with 4 per due or reporting Alloc-ID plus
       64 per port frame, and the engine clock enables. It prints the model's counts per port frame
       (due, accepted reports, nonzero requests, visits, reports, usage records, fixed services,
       SImax and SImin events, insert runs, records and flushes), the Alloc-IDs and bursts of each
       job, worst and mean, and the accesses of every RAM instance.
   * - activity_fixed8
     - The same mix and checks with every fixed SImax at 8, so about 60 fixed services per port
       frame, at ``LOOP_DELAY`` 4 and ``CUTOFF`` 12,000 on seed 1. Both activity tests also print
       the Alloc-ID word accesses by cause (visit reads and write-backs, visits forced by held
       records, word accesses of fixed-pass Alloc-IDs not served from their node, fallbacks for
       nodes the walked-node table refused or no longer held, records applied at once, the
       colorless pass, commits and indirect reads), the delta flushes, and the walked-node table's
       highest occupancy, fills, refused fills and entries dropped untaken. A test fails when an
       engine access reaches its bank out of the order the cause probes saw, and the figures of
       causes and of the table are printed and not checked.
   * - activity_fixed8, seed 2, ``+LOOP_DELAY=2``
     - The second mix at the shortest report loop, so that the accesses and the walked-node table
       are seen not to depend on ``LOOP_DELAY``.
   * - activity_fixed8, seed 3, ``+LOOP_DELAY=8``
     - The second mix at the longest report loop, for the same reason.
   * - activity_fixed8, seed 4, ``+CUTOFF=30000``
     - The second mix with ``DEADLINE`` 38,000, so the tick-to-cutoff window of each port spans
       the cutoffs of three other ports. A walk at the tick would hold the nodes of several ports
       at once, and the printed occupancy shows whether the walk lead keeps the walked-node table
       to one port at a time.
   * - colorless_companion
     - A predictive Alloc-ID whose companion is deactivated, reactivated on another ONU and moved
       back, with no colorless grant outside an active companion on the same ONU.
   * - surplus_headroom
     - 512 reporting Alloc-IDs due in every frame on all eight ports, with every list of 512 records
       sealed within the job budget.
   * - surplus_saturation
     - Every class at once with more demand than capacity, and the bytes left unassigned per list.
   * - surplus_fairness
     - 64 saturated equal-weight best-effort Alloc-IDs on 16 ONUs over 1,000 frames, and the spread
       of their surplus.
   * - surplus_weighted
     - Overloaded tiers with weights 1 to 64, each share checked against the model's ceiling, and
       nothing for best effort while the non-assured tier is in overload.
   * - surplus_simin
     - Saturated best-effort Alloc-IDs on an underloaded port, each served surplus exactly when
       SImin makes it eligible.
   * - surplus_colorless
     - Colorless grants at report loops of 2, 5 and 8 frames, with the companion deactivated,
       reactivated on another ONU and modified.
   * - tier_change
     - Modifies that move an Alloc-ID between the assured, non-assured and best-effort tiers, with
       and without a live SImin event, and a weight-only change: surplus resumes in the new tier only.
   * - window_sizes
     - Serial-number and ranging windows of sizes from 1 byte to most of a frame and periods of 1
       to 16 jobs on all eight ports, rewritten in rounds, with skipped jobs on one port.
   * - window_full_frame
     - A window on each port of frames full of fixed grants: deferred without pushing out a fixed
       grant, ``ERR_WINDOW`` once a period of deferrals, both windows flagging in one job.
   * - surplus_windows
     - Serial-number and ranging windows of several sizes and periods over reported and surplus
       traffic, and a window deferred on a port full of fixed grants.
   * - surplus_random
     - Every phase on all eight ports at 90% admitted guaranteed load with surplus on top, no SImax
       miss, and a reset in mid-traffic. It runs 200 frames in the regression and its default
       2,000 frames on seeds 1 and 2 in ``make long`` (``dv/tests/regress_long.txt``).
   * - usage_during_job
     - Port 1 seals 160 records just ahead of port 0, so port 0's job is queued and then runs while
       usage records and reports of the Alloc-IDs in that job are taken. Every list, the request
       words and the statistics (and so the outstanding bytes) follow the model, and both phases of
       the job must have met records.
   * - modify_keeps_state
     - Parameter changes of reporting Alloc-IDs with a standing request, bytes outstanding and
       granted bytes. The context, request word and statistics read back after the list built with
       the new parameters, and every later list, follow the model.
   * - stat_read_order
     - Indirect statistics reads back to back on eight Alloc-IDs granted in every list with their
       usage streaming in. Each read equals the counters after one update of that Alloc-ID, no
       earlier than the read before it, and the reads after the traffic has drained equal the model.
   * - insert_queue_full
     - Four ports of 512 non-assured Alloc-IDs due in every list and granted surplus with SImin 2
       to 9, with cutoffs a few cycles apart, so each job posts up to 1,024 inserts while those of
       the jobs before it drain. ``ERR_QUEUE`` must count, and every list follows the model.
   * - insert_queue_demand
     - The load of insert_queue_full on six ports, with most Alloc-IDs due in the demand pass
       (SImax 2, OFFSET 1), some of them predictive, and some that only contend for surplus, so
       the demand pass posts inserts, contender entries and colorless notes while the insert queue
       is full. Fixed Alloc-IDs due in every list post their inserts in the fixed pass first.
       Every list follows the model, ``ERR_QUEUE`` must count, and each port must see such visits,
       notes and colorless grants.
   * - headroom_simin
     - One port of 512 reporting non-assured Alloc-IDs due in every list and granted surplus under
       SImin 2 to 9, so each job also posts its SImin events. Reports start once all 512 are active,
       so one list grants surplus to all of them. Every job runs alone and must seal within 3,750
       cycles of its cutoff, with lists of 512 records.
   * - headroom_late
     - The headroom_simin load on port 0 (``CUTOFF`` 6,000, ``DEADLINE`` 9,750, ``GTD_BUDGET``
       155,520, ``LOOP_DELAY`` 2, ticks 16,000 cycles apart) with each report drawn from 2,000 to
       60,000 bytes. In every frame the reports of 0x000 to 0x1DF are offered from 5 cycles after
       the tick and those of 0x1E0 to 0x1FF are taken one a cycle from 39 to 8 cycles before the
       cutoff, and the usage records of each list are offered once it has streamed. The first list
       after the reports start must give all 512 Alloc-IDs 128 bytes (ABmin and ABsur), every list
       follows the model, and ``JOB_CYCLES`` must stay within 3,750 cycles for every list.
   * - headroom_late_full
     - As headroom_late, but the late reports are taken one a cycle in the 32 cycles before the
       cutoff, and the usage records of the last list are offered from 2 cycles before it. Both
       streams then transfer together in the last two cycles and the input FIFO is full at the
       cutoff, which the handshakes must show in every frame, and the usage records taken from
       the cutoff on count for the next list. The checks are those of headroom_late.
   * - headroom_late_ports
     - Port 0 as in headroom_late_full while ports 1 to 7 carry the same load, with the cutoffs
       3,750 cycles apart in 30,000-cycle frames. Every other port sends all the reports and usage
       records of a frame from 400 cycles before port 0's cutoff, so port 0's FIFO drains about one
       record in nine cycles. Its last 14 late reports are taken one a cycle up to the cutoff with
       usage records beside the last three, and the other 18 from 400 cycles before it. Every list
       of every port must seal within 3,750 cycles of its cutoff. ``ERR_QUEUE`` is printed.
       Provisioning 512 Alloc-IDs on each port takes 32 of these frames, so the test runs for about
       90 s, in ``make long``.
   * - headroom_ports
     - The headroom_late load on all eight ports, with ``PORT_ENABLE`` 0xFF and port *p* ticking
       3,750 × *p* cycles after port 0 in 30,000-cycle frames, so the cutoffs come exactly
       ``JOB_BUDGET`` apart and no ``ERR_SPACING`` is flagged. Every Alloc-ID reports once a frame
       from 5 cycles after its port's tick, and the usage records of each list follow once it has
       streamed. For three frames, every list of every port from the first with reports must seal
       within 3,750 cycles of its cutoff and carry no late flag, ``ERR_LATE`` and ``ERR_QUEUE``
       must stay 0 on every port, and every list follows the model.
   * - headroom_ports_rated
     - As headroom_ports in the rated 60,000-cycle frames, with the cutoffs still 3,750 cycles
       apart.
   * - deadline_first
     - Ports 0 and 1 at about 57% admitted load, where the due events of one list need twice
       ``CAPACITY`` (32,352 of 16,000 bytes on port 0) and its urgent ones 10,232. Alloc-IDs that
       can wait sit below those at their deadline, SImax 1 ones included, and no SImax miss is
       allowed. The test file works the numbers for
       port 0, and port 1 draws its ABmin values per seed under the same three limits.
   * - report_buffer_full
     - Two ports of 72 Alloc-IDs of every type, nearly all with a usage record and one or two
       reports in every frame, loop delays 2 to 8. More than 32 Alloc-IDs have records for one job,
       and later records of the first 32 come once that point is passed. Every list follows the
       model, and so do the context, request word and statistics of every Alloc-ID, read halfway
       on port 0 with records taken after its list and on port 1 after its next job, and on both at
       the end.
   * - report_during_job
     - Four ports whose cutoffs come 150 cycles apart, the first with 160 more fixed Alloc-IDs, so
       three jobs wait in the queue, and records are offered slowly through each cutoff. Records
       must meet a queued and a running job on at least three ports, and every list and word
       follows the model.
   * - report_deactivate_pending
     - Records of twelve Alloc-IDs taken after a job and before the tick that commits their
       deactivation or parameter change, late records of the old instance after the commit, and
       the same around the reactivation, whose late records are dropped by the guard. Words are
       read back with the records taken before each commit and again after the commit's job, and
       ``ERR_DROPPED`` is exact after each job.
   * - report_reset_full
     - A reset while more than 32 Alloc-IDs of port 0 have records for the next job, an indirect
       read, a register read and a record from the first cycle after reset, then the same
       Alloc-IDs provisioned again with traffic, so a record kept across the reset would show.
   * - ingest_random
     - Random ONUs of the three traffic shapes on four ports, with backpressure on the grant,
       report and usage streams, second reports, reports of fixed, non-reporting, inactive and
       other ports' Alloc-IDs, and a tenth of each port deactivated and later reactivated, over
       200 frames on seeds 1 and 2.
   * - budget_overbook
     - Eight RANGE 0 fixed Alloc-IDs booked into one slot at twice ``GTD_BUDGET`` on ports 1 and 5,
       with a two-slot window found full, a modify that moves an event into the heavy slot, and on
       port 5 a ``CAPACITY`` that holds only six of the eight, so two miss each time they are
       activated back into the slot. ``ERR_BUDGET`` and its status bit are read late in every frame
       and must equal the model, port 1 must miss nothing and port 5 exactly its two per activation.
   * - modify_rebook
     - Modifies that raise and lower ``AB_MIN`` of a ``RANGE`` 0 fixed Alloc-ID in a slot booked to
       9,000 of a ``GTD_BUDGET`` of 10,000. A raise that fits re-books the slot, so a later
       activation finds it full and goes to the next frame, and a raise past the budget flags
       ``ERR_BUDGET`` once. The lists and the count are worked by hand and compared with the model.
   * - modify_full_slot
     - Two slots booked exactly to ``GTD_BUDGET`` by Alloc-IDs with ``RANGE`` 2. A modify raises
       ``AB_MIN`` of one and must re-book its slot in place, a modify that only narrows ``RANGE``
       must book nothing, and a modify of ``OFFSET`` moves a ``RANGE`` 3 event into the other
       full slot, its one candidate, although later frames of its window are free. The
       ``ERR_BUDGET`` count and status bit are compared with the model before and after the
       commit and two rounds later, the model must log both placements over budget, and the
       raised and moved Alloc-IDs must be granted in the frames where the model linked them.
   * - cutoff_fifo_commit
     - A report of a non-assured Alloc-ID with no request is taken 10 cycles after the tick of list
       104, while the commit of sixteen fixed activations holds the input FIFO, and 290 cycles
       before the cutoff. List 104 must hold the sixteen grants of 50 bytes at starts 0 to 750 and
       then 3,000 bytes of surplus at start 800 with the report flag, worked by hand and compared
       with the model.
   * - cutoff_fifo_ingest
     - Two ports of 40 reporting non-assured and best-effort Alloc-IDs, each granted its reported
       bytes in every list, send all their usage records and reports in one burst from 120 cycles
       before port 0's cutoff, so the shared ingest lags and port 0's FIFO still holds records taken
       before the cutoff. At a quiet cutoff, a report taken ``CUTOFF`` - 1 cycles after the tick
       must be granted in list *L* and one taken ``CUTOFF`` cycles after it in *L* + 1.
   * - simin_dead_wrap
     - A best-effort Alloc-ID with ``SI_MIN`` 3 takes surplus in list 102 and is deactivated for
       105, so the walk finds its SImin event dead. 36 ticks 1,025 apart walk 36,864 slots, and
       the activation for list 37,015 must bring a poll, surplus in 37,016 and again in 37,019.
   * - tick_behind_relink
     - A best-effort Alloc-ID with ``SI_MIN`` 3 takes surplus and posts SImin events beside a fixed
       Alloc-ID, and after ticks 100 to 103 a tick carries 102, so the walk covers the whole wheel
       and relinks a live SImin event into a slot it has already read. The lists and counters of
       the next fourteen frames, the SImin surplus included, must equal the model with every
       checker on.
   * - stall_reactivate
     - An assured Alloc-ID is activated again as fixed with ``SI_MAX`` 1 for list 7 while
       ``gnt_tready`` stays low from list 5, so lists 5 and 6 stream late and the jobs of lists 7 to
       9 are skipped. A second stall lowers ``CAPACITY`` below ``GTD_BUDGET``. The lists, the
       ``ERR_SKIP`` count and the 200 bytes granted in every list from 10 must equal the model with
       every checker on.
   * - tick_jump_wheel
     - A non-assured Alloc-ID polled in list 101 has its next SImax event in frame 105, and the tick
       after list 102 jumps ``WHEEL_SLOTS`` + 2 frames. The event must be walked as frame *L* in the
       second walk of that tick, list *L* must poll it and one miss must be counted, as the model
       says, with every checker on.
   * - capacity_stall
     - A fixed Alloc-ID with ``SI_MAX`` 1 is granted in list 5 while ``gnt_tready`` stays low, and
       ``CAPACITY`` drops below its grant and ``GTD_BUDGET`` before the job of list 6, so it is
       refused from list 6 while lists 5 and 6 stream after the skipped jobs of 7 to 9.
       ``CAPACITY`` is restored before list 15. The grants of both Alloc-IDs, worked by hand, the
       skipped frames and two misses must equal the model, and the SImax checker must hold the
       port to the guarantee only after its return.
   * - overhead_stall
     - Two fixed Alloc-IDs with ``SI_MAX`` 1 fill 1,900 of 2,000 bytes, and ``OVERHEAD1`` is raised
       to 100 over their bookings while list 5 stalls, so the second is refused from list 6 until
       the overhead is written back before list 15. The grants, worked by hand, the skipped frames,
       two misses and no ``ERR_BUDGET`` must equal the model with every checker on.
   * - records_windows
     - 511 Alloc-IDs on one port with both quiet windows due in every job, one more than
       ``MAX_RECORDS`` less the windows, placed so that 508 fixed and 3 assured events fall in
       one frame. That list must hold 512 records with both windows and the third assured
       Alloc-ID must be polled in the next list, with no miss, as the model says.
   * - simax_skipped_wrap
     - ``gnt_tready`` stays low from list 115, and five Alloc-IDs (urgent, fixed that can wait,
       demand-served and two more) are walked due in skipped jobs. 34 tick jumps walk 34,816 slots,
       one due Alloc-ID is modified and another deactivated in the commit that activates a new one
       into its old slot. The first job after the stream resumes must serve every due event once,
       each must return on its own interval, and a later modify and deactivation must leave the
       lists equal to the model.
   * - tick_jump_commit
     - Three fixed Alloc-IDs served together are linked at frame *X* + 8, and the next tick starts
       list *X* + 8 + ``WHEEL_SLOTS``, whose commit deactivates, activates again or modifies the
       middle one. The neighbours must be served in that list and 8 frames later, the middle one
       as its commit says, seven misses must be counted over the three jumps, and a last jump must
       walk the wheel again without a hang.
   * - tick_jump_twice
     - Port 0 jumps past the wheel twice within one turn. Each trial puts a crowd of fixed
       Alloc-IDs in the slot of the first jump's list and scattered fixed, assured and SImin events
       over the wheel, and stages an activation, a modify that books again, a deactivation and a
       moving modify for both jumped lists. The second jump comes while the walk of the first list
       waits for its lead, while it walks the crowd, while the first job waits behind the catch-up
       walk and after it sealed, with second jumps of one and two turns and of a few frames. Every
       list, the statistics and misses of every Alloc-ID and every error count must equal the
       model with every checker on.
   * - tick_jump_twice_queued
     - As tick_jump_twice, while port 1 holds port 0 back: port 1's job of 300 fixed Alloc-IDs runs
       when port 0's cutoff queues its job, or port 1's catch-up walk holds the calendar when port
       0 jumps, so both of port 0's jumps merge. The checks are those of tick_jump_twice.
   * - tick_jump_twice_merge
     - As tick_jump_twice, with the second jump 150 or 1,500 cycles into the first one's catch-up
       walk, before the first commit. That walk has started, so the two must not merge. The first
       commit and walk end before the second tick's start, the first list is skipped, and the
       activation staged for the first list keeps it as its frame and counts the miss that follows.
   * - tick_jump_twice_behind
     - Port 1's catch-up walk holds the calendar when port 0 jumps past the wheel to list *L1*, whose
       cutoff queues its job behind the waiting work. Port 0 then jumps to *L2*, past the wheel on
       odd seeds and by exactly ``WHEEL_SLOTS`` on even ones. The job of *L1* must see the commit of
       *L1* and not that of *L2*, and the Alloc-ID activated for *L1* must be served again within
       its ``SI_MAX``.
   * - tick_walk_wait
     - The smallest case of tick_jump_twice_behind: port 0's job of list *L* is queued while its
       walk waits for port 1's catch-up walk, and port 0 then ticks a jump of one, ``WHEEL_SLOTS``
       or ``WHEEL_SLOTS`` + 1 frames. List *L* must hold none of the Alloc-IDs activated for the
       later list.
   * - tick_behind_simin
     - Eight best-effort Alloc-IDs with ``SI_MIN`` 3 each take surplus, two of them again under
       another ``SI_MIN`` so that the wanted frame leaves the slot of the linked event, and the
       next tick lies 30,718 to 33,789 frames behind. The catch-up walk reads the event 31,744 to
       33,792 frames before its wanted frame, and links it again or fires it. Each is activated
       again and takes surplus, and the surplus of the next 13 lists and of the lists after a jump
       round the wheel must follow the Calendar rules for one SImin event.
   * - modify_carried_wrap
     - A fixed Alloc-ID asks for twice ``CAPACITY`` and is carried through 34 jumps of
       ``WHEEL_SLOTS`` frames. A modify that lowers ``AB_MIN`` moves the event into the slot of its
       list, and it must be served there and every new ``OFFSET`` frames, with one miss in all.
   * - modify_behind_wrap
     - A fixed Alloc-ID asks for twice ``CAPACITY``, so it is carried in list 101 and again after a
       jump of 33,000 frames, which leaves its deadline reading as ahead and counts no miss. A modify
       of ``OFFSET`` and ``SI_MAX`` in the next list finds its last service 33,005 frames back, so the
       event must move to that list and count its miss there, be served in it and every new
       ``OFFSET`` frames, with one miss in all, worked by hand and compared with the model.
   * - record_before_commit
     - The tick of list *L* + 1 comes two cycles after the cutoff of *L*, so its commit, which
       modifies a reporting fixed Alloc-ID into a reporting non-assured one, waits for the seal of
       *L*. A report taken 4 cycles after that tick and before the seal that ``JOB_CYCLES`` gives
       must be judged by the fixed context and dropped, so *L* + 1 holds no surplus. The same
       report taken in the next frame must give 3,000 bytes of surplus in *L* + 2, with one
       ``ERR_DROPPED``, worked by hand and compared with the model.
   * - commit_after_burst
     - All eight ports tick in the same cycle with sixteen activations or modifies due at their list
       frame, and ``STAGE`` of every port is read in turn until it reaches 0. Four rounds alternate
       quiet and burst. In a burst round every port is offered usage records and reports of 16
       reporting Alloc-IDs from 48 cycles before the tick, so its input FIFO is full at the tick,
       while its report buffer holds reports of 32 other Alloc-IDs, so every record of the burst is
       applied by a read and a write of its word. The cycles from the tick to an empty shadow FIFO
       must stay within 2,064 + 64 × *E* + (16 + *W*) × *C*, with *W* = 98 in burst rounds, the
       specification's wait for records, and 0 in quiet ones. *C* comes from the order in which the levels reach
       0, and a port that may have emptied either side of another between two reads takes the later
       position. The test prints the cycles of every port and what the burst adds at each position
       of the order, and the lists and the words read back after each commit follow the model. On
       seeds 1 and 2 the last port empties at most 4,716 cycles after the tick in quiet rounds and
       4,989 in burst rounds, and the burst adds 246 to 312 cycles at every position, so its
       records delay the first commit and are not paid again by the later ones.
   * - node_service_stats
     - Fixed and non-reporting Alloc-IDs on four ports, served by the fixed pass every one to eight
       frames with report loops of 1 to 4 frames, and 28 watched Alloc-IDs whose statistics are read
       at random times, during jobs, at the first beat of a list and within a few cycles of a usage
       record of the same Alloc-ID. The used and idle bytes of each read must be those of a run of
       the usage records taken, from every record already applied at the read to every record taken
       before it completed. The granted bytes must hold every list streamed before the read and no
       list whose cutoff came after it, and only a read during a job may hold part of a list. The
       reads after the traffic has drained equal the model.
   * - node_service_modify
     - Modifies of 40 fixed-like Alloc-IDs on a strict period while their events are linked, half
       of them targeting the frame their slot fires. Each changes ABmin, the ONU-ID, the profile,
       the service type, the report flag (fixed-like to reporting assured and back) or the
       predictive flag. Reports follow the change to reporting with fixed-pass grants still
       outstanding. Every list follows the model, and so do the words read back after the list
       built with the new parameters.
   * - node_service_reactivate
     - Fixed-like Alloc-IDs served every one to three frames with a report loop of 4 frames are
       deactivated and reactivated at the same list, one to three lists later, and by an
       activation over the active instance, each time on another ONU. The context, request word
       and statistics are read after each commit and two lists later, once late usage records of
       the old instance have met the guard.
   * - node_bytes_overflow
     - About 100 fixed-like services per list on port 0 with a report loop of 8 frames, so the node
       bytes of about 100 Alloc-IDs wait for their usage records, and Alloc-IDs served every frame
       collect the bytes of several services. Port 1 grants one Alloc-ID 140,000 bytes per list with
       no usage stream, so the bytes granted from its node pass 2^20 with no record to take them.
       Words are read back halfway and at the end.
   * - node_bytes_walks
     - Eight ports that tick within 280 cycles and cut off 3,790 cycles apart, each with 40
       fixed-like Alloc-IDs due in every list, so about 320 walked nodes wait for their jobs at
       once. Port 3 stops taking beats for five frames, so its jobs are skipped, it walks again with
       due events unserved, and modifies of ABmin, ONU-ID and profile commit while those events are
       due. Every list and word follows the model.
   * - node_bytes_reads
     - Port 0 serves about 100 node-served Alloc-IDs per list and takes no records for twelve
       frames, so more than 128 Alloc-IDs collect the bytes of several services in their nodes.
       Port 1 grants one Alloc-ID 150,000 bytes per list with no usage stream, so the bytes in its
       node pass 3 × 2^18 every six lists and its granted delta reaches the flush point. Context,
       request and statistics words are read at random times, in the fixed passes of both ports,
       after the ticks and at the first beats. Context words, and request words that no job writes
       while records are stopped, must equal the model, and statistics reads are bounded as in
       node_service_stats.
   * - node_bytes_commits
     - Commits staged while node-served Alloc-IDs have the bytes of the last lists in their nodes:
       a modify, a deactivation, a deactivation and activation at one tick, an activation over the
       active instance, an activation and deactivation at one tick, and the return of a deactivated
       Alloc-ID. Context and statistics words read through each commit must be the word before it
       or one it passes through. Usage records of each Alloc-ID follow in the same frame, some
       rounds also take records before the commit, and colorless grants go to targets. The words
       after each commit's list follow the model.
   * - node_bytes_reset
     - A reset during the fixed pass while every node-served Alloc-ID of port 0 has the bytes of
       several services in its node, with a statistics read from the first cycle after it. Every
       statistics word must read 0, usage records of inactive Alloc-IDs add only their bytes, and
       half of the Alloc-IDs are provisioned again with traffic.
   * - node_bytes_stat_windows
     - Port 0 with 120 node-served and 24 reporting Alloc-IDs cuts off a few cycles after ports 1
       and 2, whose 256 fixed Alloc-IDs each are due in every list, so the inserts of port 0's job
       are still queued when its list begins. In every frame statistics are read for Alloc-IDs
       whose bytes are in the node (not due in the list) and walked (due, just before the cutoff
       and while the job waits). Even frames also read reporting Alloc-IDs and node-served ones
       with a usage record taken in the frame while their job runs, between the demand pass's read
       of the word and its write-back, and odd frames read due ones right after the first beat
       with their inserts queued, every other time behind a catch-up walk of port 2 after a tick
       whose number jumps by 40. Reads are bounded as in node_service_stats, and every third list
       the words of the Alloc-IDs read must equal the model.
   * - node_bytes_commit_windows
     - On the set-up of node_bytes_stat_windows, a deactivation, a modify, a deactivation and
       activation at one tick, and an activation over the active instance of node-served Alloc-IDs
       with granted bytes, in three rounds: the event linked for a later frame, the event walked
       and still due after a skipped job, and the re-insert queued, with the tick moved up to the
       first beat of the list. Statistics read through each commit must be the word before or
       after it, a deactivation or modify keeps them and an activation reads 0, and the words after
       the next list follow the model.
   * - node_bytes_reset_windows
     - Three resets on the same set-up, with the bytes of port 0 in its nodes in mid-frame, walked
       while its job waits, and queued at the first beat of its list. A statistics read from the
       first cycle after each reset and every word read after it must be 0, and the lists and words
       of a last provisioning with traffic follow the model.
   * - node_bytes_matrix
     - Port 0 has 120 node-served and 24 reporting Alloc-IDs, fewer than the walked-node table
       holds, so every walked node stays in the table until its re-insert. Port 2 has no Alloc-IDs
       and ticks 40 cycles before port 0's cutoff, in some frames with a number that jumps by 800,
       so its catch-up walk holds the calendar through port 0's job and the job's inserts are still
       queued after its first beat. Statistics reads come first, in frames that alternate between
       a read during the job and a read behind the hold. Commit rounds follow, then one reset for
       each place. Every operation meets node bytes in each of the three places of the table
       below, and statistics are also read during the job while the demand pass visits the
       Alloc-ID read. The test prints how often each cell was reached by its timing and fails on an
       empty cell. Reads are bounded as in node_service_stats, statistics read through a commit
       before the cutoff of its list are the word before or after it, a deactivation or modify
       keeps them and an activation reads 0, every word read after a reset is 0, and lists and
       words follow the model.

The bytes of a node-served grant stay in the Alloc-ID's SImax node until a fixed-pass visit or a
modify moves them into the word. Between its walk and its re-insert the node is held in the
walked-node table, and from the fixed pass to the link of its re-insert the bytes travel in the
insert queue. node_bytes_matrix counts an operation for a place only when the timeline below puts
bytes there, from the model's node bytes and the cycles of the tick, the cutoff and the first beat.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Operation
     - Node RAM
     - Walked-node table
     - Insert queue
   * - Statistics read
     - Issued 650 to 900 cycles after the tick, once the last job's inserts are linked by the
       sizing rule and before the walk can start at ``CUTOFF`` - ``WALK_LEAD``, or of an Alloc-ID
       linked for a later list
     - Issued after ``CUTOFF`` - ``WALK_LEAD`` + 1,150 cycles, the longest walk, and done before
       the cutoff, so no job has started
     - Issued at the first beat, before the holder's walk of 799 slots and three cycles per insert
       ahead of it can have linked the insert
   * - Deactivation, modify, reactivation
     - Event linked for a list after the next, committed at the next tick after a job that ran,
       and the return of a deactivated Alloc-ID from its idle node
     - Committed at the tick after a skipped job of a list in which the Alloc-ID was due (SImax 1),
       so the table still holds its node
     - Tick moved up to the first beat of the list while the holder keeps the insert queued, so
       the commit waits for it
   * - Reset
     - 700 cycles after the tick and before the walk can start
     - After the latest end of the walk and before the cutoff
     - At the first beat, before the insert of a due Alloc-ID can have been linked

A reactivation is a deactivation and activation at one tick, an activation over the active
instance, or the return of a deactivated Alloc-ID. A statistics read during a visit goes to a
reporting non-assured Alloc-ID with a request, which the demand pass visits as a contender. It is
issued in the job window, from the cutoff to the first beat, at a third to a half of the last
measured window, and counts when the model's demand pass of that list visits the Alloc-ID. The
specification gives no phase times inside a job, so such a read may fall before the demand pass
reads the word or after the write-back.

node_bytes_stat_windows, node_bytes_commit_windows and node_bytes_reset_windows run the same
operations behind 512 fixed Alloc-IDs of ports 1 and 2, which walk more nodes than the table holds
before port 0 walks. Their INFO line gives the table's fills from a testbench probe, and on seed 1
of node_bytes_stat_windows (``make test``) 8,544 of 12,064 fills are refused, so port 0's nodes are
mostly read from the node RAM there and those tests do not show which place they reach.

Line and branch coverage
------------------------

``make test`` builds the testbenches with ``--coverage-line --coverage-user`` and no toggle
coverage, and ``make coverage`` merges the data of that one regression with ``verilator_coverage``
and lists every file under ``rtl/`` with its line and branch rate. The goal is 90% of lines and 90%
of branches in every file, taken from the top-level tests or from the unit testbench, whichever
gives the higher figure. Branches count Verilator's block points beside its if, else and case arms.
The rows marked ``plain`` in ``dv/tests/regress.txt`` run on the plain build and give no coverage
data. A row is marked so when the data of the other rows gives every file the same line and branch
figures without it and still reaches every cover point. The top-level coverage model is compiled
at ``-O2``, and so is the plain one, so a plain run takes between a third and two thirds of the
processor time of a coverage run.

The unreachable ``default:`` arm of each state machine is excluded in the RTL, between
``/* verilator coverage_off */`` and ``/* verilator coverage_on */``, with its reason on the first
of the two lines. ``make coverage`` fails if such a region holds anything but one ``default:`` arm,
so an exclusion cannot come to cover another line when the file is edited. The testbench and the
checkers are left out in ``dv/coverage/exclusions.vlt``, each line with its reason above it.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Corner case
     - Cover point
     - Tests
   * - Deactivation racing a pending report and a calendar event
     - ``plan_deactivate_pending_event``, ``plan_deactivate_due_event``
     - deactivate_race, commit_race, fixed_eight_ports, fixed_guarantee, overrun, stage_commit,
       tick_merge
   * - A quiet window in a frame already full of fixed grants
     - none, checked by the test
     - window_full_frame, surplus_windows, tb_act
   * - SImax equal to the wheel length
     - ``plan_simax_wheel``
     - fixed_eight_ports, fixed_guarantee
   * - A non-reporting burst that is full versus one byte short
     - none, checked by the test
     - nonreport_full_short, tb_rpt
   * - Parameters committed in the frame their wheel slot fires
     - ``plan_commit_in_firing_slot``
     - commit_race, fixed_eight_ports, fixed_guarantee, overrun, stage_commit, stall_port

``deactivate_race`` covers the report half of the deactivation race, and the cover points count
the calendar half. ``plan_simax_wheel`` counts events served with SImax and offset both equal to
the wheel length, which land in the slot just walked.

Targets
-------

The measured figures are in the README, each with the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Tests
     - Status
   * - Headroom: each list sealed within 3,750 cycles of its cutoff
     - surplus_headroom, fixed_512, headroom_simin, headroom_late, headroom_late_full,
       headroom_ports, headroom_ports_rated, headroom_late_ports
     - met in every one
   * - Guarantees: no SImax miss over 2,000 frames at 90% admitted load
     - fixed_guarantee, ingest_guarantee, surplus_random, overhead_booking
     - checked by each test, which fails on any miss, and the guarantee tests also fail on any
       over-budget placement. Their 2,000-frame runs are in ``make long``.
   * - Guarantees: unassigned bytes at saturation below one overhead plus the minimum grant
     - surplus_saturation
     - met
   * - Fairness: 64 best-effort Alloc-IDs within 1% over 1,000 frames
     - surplus_fairness
     - met
   * - Activity: SRAM accesses under 4 per due or reporting Alloc-ID plus 64 per port and frame
     - activity_sparse, activity_fixed8
     - met in activity_sparse and in the four runs of activity_fixed8
   * - Activity: engine clock enables off at least 85% of cycles
     - activity_sparse
     - met

Formal properties
-----------------

``make formal`` proves the properties below with SymbiYosys at the small build (``SGN_SMALL``: 2
ports, 4 Alloc-IDs per port, an 8-slot wheel). The calendar, seal and service
properties are also written as concurrent assertions in ``dv/checkers/sgn_formal_*_chk.sv``, and
the ledger's in ``sgn_grant_chk``, which every top-level test runs at full size. The list
invariants are harness assertions only, and ``tb_cal`` checks the lists against its calendar
model. A bounded depth is in cycles from reset. The project's bound for the calendar and the service
chain is 63 cycles (one turn of the wheel plus ``SI_MAX``), which no bounded task reaches.

.. list-table::
   :header-rows: 1
   :widths: 26 44 16 14

   * - Property
     - Statement
     - Harness
     - Depth
   * - ``cal_due_once``
     - A walk marks an SImax event due only while it is linked, so no event is linked twice.
     - ``sgn_cal``
     - 40
   * - ``cal_due_in_time``
     - Every linked event is marked due by the walk of its deadline frame at the latest (the
       next frame for a carried event, the moved frame after a parameter change), so no event is
       lost and the fixed pass sees it within SImax.
     - ``sgn_cal``
     - 40
   * - List invariants (``cal_links_agree``, ``cal_linked_listed``, ``cal_ends_linked``,
       ``cal_paths_whole``, ``cal_one_place``, ``cal_engines_idle``, ``cal_frames_agree``)
     - Between operations every SImax list is whole and doubly linked, and every event is linked,
       due or idle in exactly one place.
     - ``sgn_cal``
     - 32
   * - ``seal_no_overlap``
     - Every record starts at or after the end of the record before it, plus the burst overhead
       when it opens a burst.
     - ``sgn_grant_seal``
     - unbounded
   * - ``seal_within_capacity``
     - Every record ends within ``CAPACITY``.
     - ``sgn_grant_seal``
     - unbounded
   * - ``seal_burst_per_onu``
     - A record that opens a burst belongs to an ONU with no earlier burst in the list.
     - ``sgn_grant_seal``
     - unbounded
   * - ``ledger_room``
     - The ledger never charges more than the capacity taken at the job start.
     - ``sgn_grant``
     - unbounded
   * - ``service_urgent_first``, ``service_urgent_sized``, ``service_urgent_outcome``,
       ``service_due_settled``
     - Every urgent Alloc-ID of a job is asked for first, within its booking, and every due
       Alloc-ID posts a served or carried insert.
     - ``sgn_gtd``
     - 22
   * - ``service_grant_fits``
     - Urgent requests that fit ``CAPACITY`` and ``MAX_RECORDS`` together are granted in full.
     - ``sgn_grant``
     - 8
   * - ``service_grant_listed``
     - Every granted Alloc-ID has a record in the list of its job.
     - ``sgn_grant``
     - 24

``doc/formal.rst`` gives what a trace of each depth covers, the processor time of every task, the
assumptions of each harness with their reasons, and why the calendar and the service chain stay
bounded.
