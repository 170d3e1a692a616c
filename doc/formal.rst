Formal proofs
=============

``make formal`` proves the seal, the ledger, the calendar and the links of the SImax service chain
with SymbiYosys at the small build (``SGN_SMALL``: 2 ports, 4 Alloc-IDs per port, so 8 in all, an
8-slot wheel and ``MAX_RECORDS`` = 4). The small build keeps all 1,024 ONU-IDs, so its ledger and
surplus tables are those of the full-size build. Each unit is proved in a harness of its own, which
instantiates the unit, drives every channel from free inputs and holds those inputs to the rules of
``doc/interface.rst``. The properties are read from checker modules, and the same checkers are
bound into the design for Verilator, where each property is also written as a concurrent assertion
that every top-level test checks at full size.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Harness
     - Unit
     - Tasks of its ``.sby`` file
   * - ``sgn_formal_seal``
     - ``sgn_grant_seal``
     - ``seal``: ``prove``, ``reach``
   * - ``sgn_formal_grant``
     - ``sgn_grant``
     - ``grant``: ``ledger``, ``fits``, ``listed``, ``reach_fits``, ``reach_listed``
   * - ``sgn_formal_cal``
     - ``sgn_cal``
     - ``cal``: ``prove``, ``lists``, ``reach``
   * - ``sgn_formal_cal_walk``
     - ``sgn_cal_walk``
     - ``cal_walk``: ``prove``, ``reach``
   * - ``sgn_formal_cal_queue``
     - ``sgn_cal_queue``
     - ``cal_queue``: ``prove``, ``reach``
   * - ``sgn_formal_cal_place``
     - ``sgn_cal_place``
     - ``cal_place``: ``prove``, ``reach``
   * - ``sgn_formal_cal_commit``
     - ``sgn_cal_commit``
     - ``cal_commit``: ``prove``, ``reach``
   * - ``sgn_formal_cal_mode``
     - ``sgn_cal``, its engines, banks and tables cut out
     - ``cal_mode``: ``prove``, ``reach``
   * - ``sgn_formal_cal_bank``
     - ``sgn_cal_bank``
     - ``cal_bank``: ``prove``
   * - ``sgn_formal_cal_due``
     - ``sgn_cal_due``
     - ``cal_due``: ``prove``, ``reach``
   * - ``sgn_formal_cal_wheel``
     - ``visit`` and ``stamp_reached`` of ``sgn_cal_pkg``, as ``sgn_cal`` applies them
     - ``cal_wheel``: ``prove``, ``reach``
   * - ``sgn_formal_service_gtd``
     - ``sgn_gtd``
     - ``service_gtd``: ``links``, ``reach``

A reach task beside a proof must fail, which shows that the scenario it names happens within the
depth of the proof. ``scripts/formal.sh`` fails the stage on any other outcome, a time-out
included, and prints the engine, the wall time and the processor time of every task.

Results
-------

A proof by k-induction holds at every depth. A bounded proof holds for every input sequence up to
its depth in clock cycles from reset. The project sets the bound for the calendar and the service
chain at one turn of the wheel plus ``SI_MAX``, which at the small build is 16 frames. A walk takes
three cycles per slot and three more per request, and the reset and the initialisation sweep take
nine cycles, so a trace needs 63 cycles to end the walk of the 16th frame. The times below are
from ``make formal`` with ``FORMAL_JOBS=2`` on processors shared with other work, in two runs:
``make formal FORMAL_PROOFS="service_gtd cal grant"`` and ``make formal FORMAL_PROOFS="seal
cal_commit cal_queue cal_walk cal_place cal_mode cal_bank"``. The tasks of ``cal_due`` and
``cal_wheel`` were run on their own by ``scripts/formal.sh``, two at a time, as ``make formal``
runs them. The processor time of a task is what its processes used, Yosys included.

.. list-table::
   :header-rows: 1
   :widths: 24 12 10 40 14

   * - Property (task)
     - Method
     - Depth
     - What a trace of that depth covers
     - Processor time
   * - ``seal_no_overlap``, ``seal_within_capacity``, ``seal_burst_per_onu`` (``seal`` ``prove``)
     - k-induction
     - 3, unbounded
     - Every list of up to ``MAX_RECORDS`` records, windows first, in any number of bursts. ``seal``
       ``reach`` seals a list of four records in four bursts at cycle 11.
     - 22 s
   * - ``ledger_room`` (``grant`` ``ledger``)
     - k-induction
     - 2, unbounded
     - Every job, from its start to the next.
     - 1 s
   * - Calendar bank answers (``cal_bank`` ``prove``)
     - k-induction
     - 3, unbounded
     - Every sequence of requests after the sweep.
     - 2 s
   * - Calendar walk (``cal_walk`` ``prove``)
     - k-induction
     - 4, unbounded
     - Every walk of 1 to 8 slots over lists of up to four nodes. ``cal_walk`` ``reach`` ends a
       walk that marked a list of three nodes at cycle 13.
     - 6 s
   * - Placement slot and stamp (``cal_place`` ``prove``)
     - k-induction
     - 3, unbounded
     - Every sequence of inserts and commit operations. ``cal_place`` ``reach`` links a served
       insert past the first slot of its window at cycle 6.
     - 2 s
   * - Insert queue (``cal_queue`` ``prove``)
     - k-induction
     - 2, unbounded
     - Every sequence of pushes, pops and retires. ``cal_queue`` ``reach`` pops an insert that
       waited in the queue's RAM at cycle 19.
     - 23 s
   * - Commit sequencer (``cal_commit`` ``prove``)
     - k-induction
     - 9, unbounded
     - Every commit of any operation on lists of up to four nodes. ``cal_commit`` ``reach`` ends a
       commit that unlinked a node from the middle of its list at cycle 16.
     - 56 s
   * - Calendar mode (``cal_mode`` ``prove``)
     - k-induction
     - 3, unbounded
     - Every sequence of walks, commits, inserts and statistics reads. ``cal_mode`` ``reach``
       ends a commit after a walk and a drain at cycle 16.
     - 1 s
   * - Walked-node table (``cal_due`` ``prove``)
     - k-induction
     - 2, unbounded
     - Every sequence of fills, drops, forgets, takes, statistics reads and fixed-pass lookups.
       ``cal_due`` ``reach`` answers a fixed-pass hit on a node filled after a refused fill and a
       take at cycle 6.
     - 6 s
   * - Walk positions (``cal_wheel`` ``prove``)
     - k-induction
     - 2, unbounded
     - Every sequence of walked slots, jumps past the wheel included, with one linked stamp
       followed from its link. ``cal_wheel`` ``reach`` reaches a stamp that a jump passed over at
       cycle 4.
     - 1 s
   * - ``cal_due_once``, ``cal_due_in_time`` (``cal`` ``prove``)
     - bounded
     - 40
     - Commits, runs of inserts and walks in the 31 cycles after the sweep, which hold at most nine
       slot walks in all, and fewer beside commits and inserts. ``cal`` ``reach`` finds an
       activated event placed and walked at cycle 33.
     - 121 s
   * - List invariants (``cal`` ``lists``)
     - bounded
     - 30
     - The same in 21 cycles after the sweep, at most six slot walks.
     - 169 s
   * - ``service_urgent_first``, ``service_urgent_sized``, ``service_urgent_outcome``,
       ``service_due_settled``, ``service_access_order`` (``service_gtd`` ``links``)
     - bounded
     - 22
     - The fixed pass of the first job. ``service_gtd`` ``reach`` ends a fixed pass with an urgent
       Alloc-ID granted and its served insert posted at cycle 19.
     - 87 s
   * - ``service_grant_fits`` (``grant`` ``fits``)
     - bounded
     - 8
     - The answers of cycles 5 to 8, up to four, which is ``MAX_RECORDS``. ``reach_fits`` answers
       the first fitting request at cycle 5.
     - 9 s
   * - ``service_grant_listed`` (``grant`` ``listed``)
     - bounded
     - 24
     - One job and its list. ``reach_listed`` streams a list of two granted Alloc-IDs at cycle 20.
     - 34 s

The two runs took 654 s of processor time for all 23 tasks, 121 s of it in the reach tasks, and
the calendar's parts 109 s of it. The four tasks of ``cal_due`` and ``cal_wheel`` took 7 s more.
The seal's proof and the commit sequencer's run on bitwuzla, which needs less processor time for
them than yices, and their reach tasks on yices.

The seal and the ledger are proved at every depth, and so are the calendar's walk, insert queue,
RAM banks, commit sequencer, mode, walked-node table, walk positions and the placement's choice of
slot (see *Calendar parts*). The calendar's two properties and the service chain are not. No bounded task reaches the 63 cycles of
one turn of the wheel plus ``SI_MAX``: ``cal`` ``prove`` stops at 40, ``cal`` ``lists`` at 30 and
``service_gtd`` ``links`` at 22, which is one job of the sequence of 16 that the bound stands for. With ``abc bmc3`` each step of ``cal`` ``prove`` past the
30th costs about 1.1 to 1.4 times the one before, and its last step took about a minute of
processor time, so 63 cycles would take hours. An event placed again after its service, a carry
that runs across several jobs, and most of what carries over from one job to the next therefore
rest on the bound checkers in simulation.

The ``ledger`` task proves that from one job start to the next the ledger's room never exceeds the
capacity taken at the start and room plus used equals that capacity (``ledger_room``), so the
ledger never charges more than ``CAPACITY``. It needs four supporting invariants, which the
harness makes true: the ledger is idle until the first job, only data requests reach it, the
granule mask is a power of two less one up to 15, and the ledger holds the same capacity as the
seal checker. Simulation checks the same facts at full size (``used_within_capacity`` and
``used_beside_room`` in ``sgn_grant_chk``).

Seal alone
----------

The seal's two properties of the requirements, ``seal_no_overlap`` and ``seal_within_capacity``,
and ``seal_burst_per_onu`` are proved on ``sgn_grant_seal`` by itself. The harness
(``dv/formal/sgn_formal_seal.sv``) stands in for the ledger. At each seal start it takes a free set
of sealed tables: up to two windows, up to ``MAX_RECORDS`` bursts in order of first appearance, the
records of each burst along its chain with their table references, Alloc-IDs, byte sums and report
flags, and the capacity, overheads and report field of the job. It answers every order, burst and
chain read one cycle later from those tables, as the ledger's front flops and RAMs do, and a read
of an entry the job never wrote returns free data. The tables stand still until the next start,
because the seal starts only once the ledger has drained and the ledger writes its tables in no
other phase. The seal's checker (``sgn_formal_seal_chk``) is instantiated in the harness, and the
same module is bound into ``sgn_grant`` for simulation.

The tables are held to the following rules of the ledger.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Rule
     - Shown by
   * - Every running sum of the list's charges (window sizes, each burst's overhead once, byte
       sums and report fields) in list order is at most the job's capacity, which is at most
       155,520 bytes.
     - Used is at most the capacity by ``ledger_room``, proved by k-induction in the ``grant``
       ``ledger`` task. That the charges add up to used is checked in every simulation
       (``seal_matches_ledger`` in ``sgn_grant_chk`` compares the seal's total, which this proof
       ties to the charges, with used). Every charge is positive or zero, so each running sum is at
       most the total.
   * - At most two windows, each of a window kind, and at most ``MAX_RECORDS`` records with the
       windows. Every burst has at least one record, its ONU differs from every other burst's ONU,
       and no two records share a table reference.
     - The ledger's construction (``record_room``, ``onu_present`` and one front slot or RAM
       entry per Alloc-ID), checked at full size by ``records_within_limit`` and the list model of
       ``tb_grant``.

One value is narrowed beyond these rules. The ONU-IDs are drawn from 0 to 15 and 512 to 527, which
holds pairs that share their low three or low nine bits, because with every 10-bit ONU-ID the
induction did not close in five minutes. The seal indexes nothing by ONU-ID itself, and the ledger's
ONU tables are covered by the ``grant`` tasks, whose ONU-IDs are free. The capacity, the four
overheads, the report field, the byte sums and the order of the bursts are free for every seal, and a seal may start in any
cycle in which the last one has ended. The running sums fit the capacity at each record as it is
laid, so the harness checks that rule at each list write. To let k-induction close, the harness
asserts the seal's invariants as immediate assertions. An idle seal holds no work and its burst
queue pointers agree with its count. A running seal has fetched, queued and walked exactly the first
bursts and records in walk order, each pipeline stage holds the record that comes next, the running
start and byte sum of the seal, of the checker and of an exact ghost sum agree, and the checker's
burst state (last ONU, closed ONUs) matches the records laid. The sums are kept in the seal's own
order of addition and in the checker's, so that each step compares sums of the same shape. The proof
closes at depth 3.

The checker sums a record's end with two bits more than a byte offset, because with one bit a
start and a size both near 2^18 plus a report field can wrap and pass the capacity check.

Calendar lists
--------------

The calendar harness (``dv/formal/sgn_formal_cal.sv``) drives ``sgn_cal`` with free walks,
commits and inserts under the environment rules below, and the checker ``sgn_formal_cal_chk``
follows the SImax event of every Alloc-ID from the channels alone. ``cal_due_once`` and
``cal_due_in_time`` are proved by ``abc bmc3`` to depth 40.

The list invariants over the eight Alloc-IDs are immediate assertions in the harness (define
``LISTS``, task ``lists``). Whenever the calendar is quiet, with no operation open or queued, the
placement pipeline empty and no RAM write on its way, they state the following for every port:

* Next and previous links agree along every SImax list, and both ends of a list are linked nodes
  of its slot.
* Every list, followed from its head, reaches its tail within four hops through linked nodes of
  its own slot, each met once, and every linked node is reached from the head of its slot.
* Every event is linked, due or idle in exactly the place that the checker's model gives it.
* The walk, commit and old-tail sequencers are idle, no insert is counted as pending,
  and the port's count of walked slots matches the frames that the harness has walked.

These invariants do not close by k-induction within the stage budget. For the attempt we added
three more: a linked event lies in the slot that its stamp names, one to eight slots ahead of the
walk, and no later than the model's last frame for it, its ``SI_MAX``, ``OFFSET`` and previous
service are the model's, and every entry of the walked-node table is the only one of its Alloc-ID
and an exact copy of a due node in RAM. All of them hold only between operations, so an induction
step has to reach back to the last quiet state. To bound that distance we ran them with one
operation at a time (a commit, a walk of one or two slots, or a run
of one or two inserts), no SImin events and an assertion that no operation lasts more than 28
cycles, so that any 30 cycles contain a quiet state. ``smtbmc`` k-induction at depth 36 had gone
only five steps back after six minutes of wall time. A check from any quiet state that satisfies
the invariants through the next 30 cycles, which is the step of an induction over operations,
reached its eighth cycle after 4.6 processor-minutes, each cycle taking longer than the one
before. Both would take hours, so neither is part of the stage, and the ``lists`` task checks the
invariants to depth 30 from reset, with every operation of the environment below. It stops at 30
rather than 32 to pay for the proofs of the calendar's parts, because the commits and the mode
now keep the lists at every depth (C1 and M1 to M6 in *Calendar parts*). What rests on this
bound and ``cal`` ``prove`` alone is the linking of the placement and the joins of ``sgn_cal``
around the walked-node table (see *Calendar parts*). With the three
added invariants the ``lists`` task passed its first 30 cycles in 8 processor-minutes and was
stopped, so the stage keeps the set listed above.

The check from a quiet state also showed a fault outside the SImax properties. A fired SImin
node kept its linked bit, and ``min_linked`` read it as linked again once the port had walked 2^15
slots past its stamp, so the next SImin insert for that Alloc-ID was taken as an update and lost.
The walk now writes every SImin node that leaves its list back with the bit cleared, whether it
fires or is dead, and ``tb_cal_simin_long`` and ``tb_cal_simin_dead`` cover it.

Calendar parts
--------------

``cal_due_once`` and ``cal_due_in_time`` need every part of the calendar at once, so we also prove
the parts that close on their own. Each part runs in a harness of its own in which its neighbours
are free inputs held to what the neighbour's proof shows, and the walk and the commit sequencer see
their RAMs through a model. The logic of ``sgn_cal`` that joins the parts is proved with the parts
cut out of it by the script (``cutpoint``), so their outputs are free and held to their own
guarantees. The eight proofs below close by k-induction, so they hold at every depth.

.. list-table::
   :header-rows: 1
   :widths: 16 36 30 18

   * - Part (task)
     - Guarantee
     - Assumptions
     - Assumptions discharged by
   * - RAM bank of a port, ``sgn_cal_bank`` (``cal_bank``)
     - B: The sweep writes zero to every entry, requests of another port are ignored, and each
       read answers two cycles after its request with the entry as the request found it, so every
       earlier write request is seen.
     - The sweep runs once, for ``WHEEL_SLOTS`` cycles from reset.
     - M1 by ``cal_mode``.
   * - Walk, ``sgn_cal_walk`` (``cal_walk``)
     - W1: The slots of a walk are visited in frame order, and ``done`` follows the last. A slot
       takes at most 4 cycles plus 4 per node read and SImin relink, 52 at the small build.

       W2: Every node of the walked slot's SImax list is marked due exactly once, in list order,
       with the map that ``due_map`` gives for the node, and no other node is marked.

       W3: The walk empties the walked slot and keeps every other slot's list ends and booking.
       It writes an SImax node only for the scrub, which changes the node's state and aged mark
       and nothing else. Every request carries the walked port.

       W4: From the cycle after ``done`` to the next start the walk is idle and raises nothing.
     - The RAMs answer as B, and only the walk uses them during a walk. When a walk starts, each
       SImax list of the port reaches its tail from its head within ``ALLOCS_PER_PORT`` hops,
       meeting each node once. Each SImin list ends within ``ALLOCS_PER_PORT`` nodes, and its
       nodes are otherwise free. A walk starts only after ``done`` of the last.
     - B by ``cal_bank``, the RAM use by M6 of ``cal_mode``. The SImax lists by W3, C1 and
       the linking of the placement, which is bounded by ``cal`` ``lists`` (30) and simulation.
       The SImin lists by simulation only. The start rule by M3 and W4.
   * - Placement, ``sgn_cal_place`` (``cal_place``)
     - P1: Every SImax insert that is linked goes to a slot of its window, and its node holds that
       slot and the count at which the walk of the chosen frame reaches it, one to
       ``WHEEL_SLOTS`` frames past the list frame.

       P2: The frame of a served insert is at or before its deadline, list frame plus ``SI_MAX``,
       and that of a carried insert is the next frame.

       P3: Inserts retire in the order they were popped, each once. Operations issue at least two
       cycles apart, and a third popped insert is taken only in a cycle in which the first retires.

       P4: The placement turns busy only in the cycle after a drain with a queue head or an
       offered commit operation. It pops only as it loads an insert, after a drain with a head that
       stood in the cycle before, and while idle it sends no request and retires and misses
       nothing.
     - The queue head stands still until it is popped (Q1). The insert fields follow the context
       rules (``OFFSET`` + ``RANGE`` at most ``SI_MAX``, at most ``WHEEL_SLOTS``). No walk moves
       while the placement holds work, and the port last walked the insert's list frame. Commit
       operations are held until taken and never meet a drain. RAM answers and walked nodes are
       free.
     - Q1 by ``cal_queue``. The context rules by the commit checks of the register file,
       which refuse any other context (``ERR_COMMIT``). The still walk by M4 of ``cal_mode``, the
       list frame by the sequencer (bounded ``cal`` tasks, simulation). The commit rules by C2 and
       M4.
   * - Insert queue, ``sgn_cal_queue`` (``cal_queue``)
     - Q1: Every insert that the queue takes leaves its head once, unchanged and in push order.

       Q2: No push that the queue takes is dropped, and none is taken before the queue opens.

       Q3: Each port's pending count equals its inserts queued plus those popped and not yet
       retired, so a port is pending from the push of an insert until its retire. A head is
       counted in the queue's count.
     - The source holds a push with its entry until it is taken. The queue opens once and stays
       open. The placement retires inserts in pop order, and takes a third popped insert only as the
       first retires.
     - The source rule by the sequencer and its checkers in simulation. The opening by M2 of
       ``cal_mode``. The retire rule by P3 of ``cal_place``.
   * - Commit sequencer, ``sgn_cal_commit`` (``cal_commit``)
     - C1: When the commit applies its change, an event it removes is on no list, every other node
       is on the list it was on, and every list reaches its tail from its head with each node
       after the head naming the one before it. Only the links of the removed node's neighbours
       and the list ends and booking of its slot have changed, the booking less the event's own.

       C2: Outside a commit the sequencer is idle and raises nothing. The placement stays idle
       until the sequencer offers its operation, which it holds unchanged until taken, and it
       raises ``done`` only with the placement idle. Every request carries the committed port.
     - The RAMs answer as B, and only the commit uses them until it offers its operation. Until
       its first write every list of the port is whole with its previous links, and the listed
       nodes are exactly the linked ones, each in the slot it names. A commit starts only after
       ``done`` of the last, with the placement idle, and no walk moves during it. The placement
       turns busy only after the offer (P4, with no drain beside a commit).
     - B by ``cal_bank``, the RAM use by M6 and C2. The lists by W3, C1 and the linking
       of the placement, bounded by ``cal`` ``lists`` and simulation. The start and the still walk
       by M4. P4 by ``cal_place``.
   * - Mode and request choice of ``sgn_cal`` (``cal_mode``)
     - M1: The sweep runs once, for ``WHEEL_SLOTS`` cycles from reset.

       M2: The queue opens with the last cycle of the sweep and stays open.

       M3: A walk starts only after ``done`` of the last, never in its cycle.

       M4: A commit starts only after ``done`` of the last, never in its cycle, and with the
       placement idle. No walk moves while the placement holds work or a commit runs. A commit
       operation is held until taken and never meets a drain.

       M5: No walk, commit or statistics read starts while an insert of its port is pending.

       M6: During a walk the banks see only the walk's requests, during a commit with the
       placement idle only the commit's, and while the placement is busy only its own. Each answer comes from the bank of the port its request named.
     - The walk as W4, the commit sequencer as C2, the placement as P4 and the queue as Q3.
       Sources hold their requests until taken.
     - W4 by ``cal_walk``, C2 by ``cal_commit``, P4 by ``cal_place``, Q3 by ``cal_queue``. The
       source rule by the sequencer in simulation.
   * - Walked-node table, ``sgn_cal_due`` (``cal_due``)
     - D1: The table holds at most one entry per Alloc-ID. It holds exactly the Alloc-IDs of its
       model, each with the node of the last fill that found a free entry since the Alloc-ID was
       last removed.

       D2: A take removes the entry of its Alloc-ID, a forget the entry of its Alloc-ID and a drop
       every entry of its port, unless a fill of the same cycle brings the Alloc-ID back. A fill
       that finds a free entry at the start of its cycle adds its node, and one that finds none
       adds nothing.

       D3: In the cycle after a key, ``present`` and ``hit_node`` give whether the table held that
       Alloc-ID and its node. The key is that of the statistics read while it runs, and that of
       the take otherwise.

       D4: A fixed-pass lookup is answered exactly two cycles after its request. It hits when the
       table held the Alloc-ID in the cycle after the request, and it then carries that node's
       fixed service, service, ``SI_MAX``, ``OFFSET`` and ``RANGE``.
     - No fill finds its Alloc-ID held unless the same cycle removes it. No take comes during a
       statistics read.
     - The fill rule by ``due_fill_unique`` of ``sgn_cal_chk`` in simulation. It also follows from
       the drop when a walk is taken, W2, W4 and whole lists, the last bounded by ``cal``
       ``lists``. The take rule by ``cal_mode``, in which the placement is busy only in the
       commit and drain modes (``mode_place_where``), and by ``sgn_cal_place``, which takes only
       as its entry register loads an insert in the drain mode (P4).
   * - Walk positions, ``visit`` and ``stamp_reached`` of ``sgn_cal_pkg`` (``cal_wheel``)
     - V1: A stamp set as the placement sets it, the count of the port's last visit plus the slots
       from the last visited slot to its own, reads as linked by ``node_state`` and ``min_linked``
       until the first visit of its slot after the link. From that visit on it reads as reached,
       as long as it is less than 2^15 - 16 counts behind. This holds across visits that jump
       past slots, whose stamps then wait a turn.
     - A visit that is not of the slot after the port's last visit is followed by
       ``WHEEL_SLOTS - 1`` visits of consecutive slots. The first walk of a port starts at the
       slot after the one that a link took as walked.
     - The jump rule by the catch-up of ``sgn_seq``, whose walk of the skipped frames and walk of
       the list frame cover the wheel once (*Tick errors* and *Overrun* in ``doc/interface.rst``),
       and W1. No checker of its own covers it, the ``cal`` tasks walk no jumps, and only the
       calendar's checkers in the ``tick_jump`` tests see it. The first walk by the sequencer
       (``cal`` tasks, simulation). The stamp by P1.

The walk harness keeps the RAM contents of the walked port as its model, free between walks, and
applies the walk's own writes. The SImax list assumption is stated on the model in every cycle,
which is sound because W3 is asserted in the cycle of each write, so a write that broke a list
fails before the broken list is used. The SImin answers are free at every read, but for the end of
the list, so the SImax guarantees hold whatever the SImin lists hold. The queue harness follows
one insert, pushed in a free cycle, by the number of inserts ahead of it, through the head flops,
the RAM read data and the RAM. Both harnesses assert, beside the guarantees, the invariants that
let the induction close: the walk's pointers and reads in flight agree with the list being walked,
and the FIFO's pointers and each port's count agree with the entries held.

The placement harness records each operation as it enters, computing the base and window of an
insert from the queue head itself, and follows it through the stages with the walk position of its
port at issue. Its RAM answers are free, so P1 to P4 hold whatever the slot bookings and nodes hold,
and they say nothing of the lists.

The commit harness keeps a model of the committed port's SImax nodes and slot words, free between
commits and changed during a commit only by the commit's writes. The list assumption is stated on
the model from the start until the fetch of the slot word, the last step before the first write,
and the contents at that fetch are kept for the comparison at the apply. From the fetch to the
apply the steps are fixed, so an induction of depth 9 spans them, and one invariant ties the node
that the commit read to the model across the merge, whose wait is free. The harness takes
``OFFSET`` and the other context fields free, so C1 holds for every operation.

The mode harness runs ``sgn_cal`` with the walk, the commit sequencer, the placement, the insert
queue, the walked-node table and the RAM banks cut out. Its walks, commits, inserts and statistics
reads are free and held until taken, and the guarantees of the cut parts that the mode relies on
are assumptions. The miss FIFO and the statistics read sequencer stay in. The fields of commits
and the configuration are left at zero, because only the cut parts read them.

The table harness keeps the contract as a model, a set of held Alloc-IDs with the node of each
one's last kept fill. The removals of a cycle are applied before its fill, and a fill is kept when
the model held fewer than ``DUE_DEPTH`` nodes at the start of the cycle. Every input is free but
for the two assumptions, and both clocks of the table run on every edge. D1 and D2 are asserted on
the entries and D3 and D4 on the outputs against the model. One added invariant, that the lookup
stages hold the key and hit of the request on its way, lets the induction close at depth 2. The
proof does not need the rule in the RTL that a fill never meets a take, because the contract
applies a fill after the removals of its cycle. Without the fill rule the solver finds a second
entry of one Alloc-ID, and without the take rule a take during a read removes the read's
Alloc-ID. At the small build the table has two entries, so a full table and a refused fill are
reached, but the prefix OR that finds the free entry runs only its first step. Its wider steps are
checked at full size in simulation (``due_fill_room`` of ``sgn_cal_chk``).

The walk-position harness applies ``visit`` to one port's position at free walked slots, as
``sgn_cal`` does at each slot done of the walk, and links one node in a free cycle with a free
slot. It follows whether the walk has visited that slot since the link and asserts V1 on
``node_state`` and ``min_linked``. The invariants that close the induction at depth 2 state that
the count and the slot move together modulo the wheel, that a debt stands exactly while visits are
owed after a jump and its base and slots agree with the count, and where the stamp lies: one to
``WHEEL_SLOTS`` counts ahead, less than a turn behind after a jump passed over its slot, or outside
the debt once reached. Without the jump rule the solver finds a second jump within a turn of the
first, after which a stamp that the first jump passed over reads as reached before its slot is
walked. The stamp is followed until it is 2^15 - 16 counts behind. From ``SCRUB_AGE`` (2^14) the
walk's scrub writes the node back as due, and the state of a due node does not depend on its
stamp. That the scrub reaches every node within that age rests on the walk's round of its scrub
index, which no proof covers. The statement of ``sgn_cal`` that updates the walked port's position
at each slot done is covered by the bounded ``cal`` tasks only.

The parts above do not yet make a proof of the two calendar properties at every depth, because
one piece is not proved alone and some assumptions of the parts rest on other units:

* The linking of the placement (``sgn_cal_place``): that the node goes to the tail of the chosen
  slot's list with both links, that every other list is kept, and that the node and word written
  reach the RAMs. Its word cache, held node and old-tail rewrites keep list state outside the RAMs
  between operations, so the inductive invariant of the linking is the set of list invariants of
  the ``lists`` task, which did not close (see *Calendar lists*).
* The joins of ``sgn_cal`` around the walked-node table: the placement uses an answer only when
  the key and the table stood still in the cycle before (``due_looked``), the table is filled with
  the node that the walk read, and it drops and forgets in the cycle of a walk's and a commit's
  ready. The single statement that updates the walk positions is also part of ``sgn_cal``.
* The sequencer's rules: a port's inserts come from the job of the frame it walked last, every
  source holds its request until taken, and a walk that jumps past slots is followed by
  consecutive slots until the wheel has been covered once.

The chain to the two properties runs as follows. A served or carried event for deadline *D* is
given a slot and stamp that the walk of *D* or an earlier frame reaches (P1 and P2 at every depth),
and is linked into that slot's list (the linking, bounded by ``cal`` ``lists``). Its stamp reads as
linked until the walk visits that slot and as reached from then on, jumps included (V1 at every
depth, given the jump rule), so the commit and the placement judge it as its list holds it. The
lists stay whole between walks (the commits, C1 at every depth, the walk, W3 at every depth, and
the linking, bounded). The walk of that slot marks every node of its list due and ends (W1 and W2
at every depth, given B and whole lists), which is ``cal_due_in_time``. The walk marks no node that
is not on the walked list (W2), and a node is on a list only while its event is linked (C1 for the
commits at every depth, the linking bounded), which is ``cal_due_once``. A walked node that the
placement takes instead of reading its RAM is the node of the last fill of its Alloc-ID, removed by
a commit of that Alloc-ID and by the port's next walk (D1 to D3 at every depth, the joins in
``sgn_cal`` bounded). Inserts reach the placement unchanged and in order, and a port's walk or
commit waits while any of its inserts is pending (Q1 to Q3 and M5 at every depth). The engines
take turns at the banks and each sees its own answers (M1 to M6 at every depth). Every link that
rests on the linking of the placement or the joins of ``sgn_cal`` is therefore still held to 40
and 30 cycles by ``cal`` ``prove`` and ``cal`` ``lists``, and beyond that to simulation. So are the
sequencer's rules, but for the jump rule, which is checked only in simulation (the ``tick_jump``
tests), because the walks of the bounded tasks cover consecutive frames.

The fixed pass of ``sgn_gtd`` has not been split in the same way, so ``service_gtd`` ``links``
stays bounded at 22 and covers the first job only.

Environment
-----------

Every harness resets its unit in the first cycle only and then lets it run from the state that
reset leaves, with RAM contents unknown. Configuration registers are held flops without reset, so
that every port sees an arbitrary constant set of registers. Every engine is clocked on each edge
(``dv/formal/sgn_clock_gate.sv``), because the clock enables are checked in simulation. A request
is held with its payload until it is taken, as the valid and ready rule of every channel asks.

Beyond these rules each harness assumes the following. The reason is given with each assumption.
Some of them are taken from the specification, and the others narrow the values that the solver
explores, which we mark as a reduction.

Calendar
^^^^^^^^

* Each port walks consecutive frames from a first frame just below the wrap of the frame number,
  so every run crosses the wrap. Commits target the next frame to be walked and inserts the last
  frame walked, because the sequencer orders a port's work that way.
* Inserts come from a job and never run beside a commit, and a walk waits for them. No insert of a
  port arrives while its walk is offered or running, because a job starts after the walk of its
  frame.
* ``SI_MAX`` lies between 1 and the wheel length, ``OFFSET`` is at least 1 and ``OFFSET`` +
  ``RANGE`` is at most ``SI_MAX``, as the context rules state. The reserved codes of the insert kind
  and the commit operation are never sent.
* Reduction: bookings stay below 8 bytes and the budget of each port below 16, and the free
  inputs carry only those bits and the four bits of an ``SI_MAX``, ``SI_MIN`` or ``OFFSET`` of at
  most one turn of the wheel. These small values still reach every outcome of a placement (fits,
  over budget, window full) and keep the solver off wide sums.
* Reduction: the node-bytes paths are left out. No fixed-pass lookup or statistics read of node
  bytes is sent, a modify's merge is taken at once, and inserts and commits carry no fixed-service
  fields, so no served insert keeps the bytes of its node. These paths move no event, and
  ``tb_cal`` and the ``node_bytes`` tests check them.
* Reduction: every event is of the fixed type, and ``fixed_like`` is free. The type steers only the
  SImin events, which the properties do not follow and simulation checks.

Burst builder
^^^^^^^^^^^^^

* One job runs at a time, as the sequencer runs them. Its requests end (``grants_done``) at any
  cycle after its start with none waiting, and its write-back ends (``passes_done``) in that cycle
  or any later one, so before, with or after the seal. Only data requests are sent, and the
  serial-number and ranging windows are off.
* The ONU-ID of a request is below ``NUM_ONUS``, which at the small build takes in every 10-bit value.
* Reduction: the ``ledger`` task keeps requests below 2^10 bytes and leaves the capacity free.
* Reduction: the service tasks (``FIXED_FRAME``) fix the capacity at 500 bytes and keep requests
  below 2^8, so that the third or fourth record is refused. With a free capacity the solver does not
  get past the first answers.
* Reduction: the overheads of the four profiles are fixed at 0, 9, 32 and 300 bytes, the minimum
  grant at 16 and the report field at 4. The overheads differ, so a record laid with the wrong
  profile shows. With free values the solver does not get past the first answers.
* The granule is free, from 1 to 16 bytes.

Fixed pass
^^^^^^^^^^

* The scanner returns the set bits of its snapshot once each, in ascending order, then a done beat,
  or marks its last hit as the last beat.
* Contexts change only between jobs, because commits never run beside a job. The rest of the
  Alloc-ID word is free at every answer.
* The context bank answers every access but ``CTX_WRITE`` and ``CTX_HOLD_GRANT`` in order, no
  earlier than ``CTX_RSP_LATENCY`` cycles after it and then after a free delay. The ledger answers
  in request order at any later cycle, with at most four requests open.
* Every node lookup is answered ``NODE_RSP_LATENCY`` cycles later. The answer is a hit or a miss at
  will when the Alloc-ID is served from its node, and a miss otherwise, and a hit carries the
  fields of the Alloc-ID's context, because the calendar rewrites the node's copy at every commit
  and commits never run beside a job.
* Reduction: at most six context accesses are open, against the nine that the registered join and
  the bank can hold, because the solver does not reach the end of a fixed pass with more.
* Reduction: the minimum grant is held below 2^6 bytes, and the base grants and the requests below
  2^8.

Service within SImax
--------------------

A proof of the whole top does not close at a useful depth, because a service cycle crosses the
calendar, the bitmaps, the fixed pass, the ledger and the seal, and each of them holds queues and
RAMs. We split the property into links at the unit interfaces. Each link is proved on its own unit,
with the neighbouring links' guarantees as the assumptions of its harness, and the end-to-end
property runs as a concurrent assertion in every top-level test.

Statement
^^^^^^^^^

An Alloc-ID is served in a list when the list carries a data record of it, a zero-byte poll
included. A list counts only for the instance that built it, whose activation list frame is at or
before the list's, because a list sealed before an activation can still stream after it. Let *P*
be the list frame of its last service, or *L* - ``OFFSET`` after an activation at list frame *L*.
The property is that an active Alloc-ID is served again in a list frame no later
than *P* + ``SI_MAX``, as long as admission holds. Admission holds for a list when the urgent events
of that list fit it together:

* the urgent events of list *L* are those whose calendar deadline (previous served insert +
  ``SI_MAX``) is at or before *L*,
* the booking amounts *k* of the urgent events sum to at most ``CAPACITY``, and there are at most
  ``MAX_RECORDS`` of them.

The specification admits load by booking divided by ``OFFSET``, which keeps most lists well inside
this rule but does not bound it when placements with ``RANGE`` = 0 meet in one slot. That case is
a known issue, and the check lets the urgent events of such a list off until their next service.
A list that is not built is outside the guarantee as well, so a skipped job, a tick whose number
jumps and a change of the port enable let every Alloc-ID of the port off until its next service.
A modify whose new ``SI_MAX`` puts the deadline before its own list is a miss that the calendar
counts, and it lets that Alloc-ID off in the same way.

Chain
^^^^^

The links below carry one service to the next.

.. list-table::
   :header-rows: 1
   :widths: 10 30 36 24

   * - Link
     - Unit and property
     - Guarantee
     - Assumes
   * - C
     - ``sgn_cal``, ``cal_due_in_time``
     - A linked SImax event is marked due by the walk of its deadline frame at the latest. A
       served insert of list *L* links it with deadline *L* + ``SI_MAX``, and a carry insert links it
       for *L* + 1. When the walks of a tick skip frames, after a jump past ``WHEEL_SLOTS`` or a
       tick numbered behind the last one, an event placed in a skipped frame is due by the walk of
       the frame of that tick that shares its slot.
     - Legal commits and inserts, as the sequencer orders them.
   * - G1
     - ``sgn_gtd``, ``service_urgent_first``
     - Every active Alloc-ID found by the scan of ``MAP_DUE_CARRY`` is asked for before any other
       request of the job.
     - The scanner returns the set bits of its snapshot once each. Contexts stand still during a
       job.
   * - G2
     - ``sgn_gtd``, ``service_urgent_sized``
     - Each of those requests is whole, is 0 or at least ``MIN_GRANT``, is at most the base grant,
       and carries the Alloc-ID's own profile and a report flag only when it reports, so it costs
       the ledger at most *k*.
     - As G1.
   * - G3
     - ``sgn_gtd``, ``service_urgent_outcome`` and ``service_due_settled``
     - Every due Alloc-ID that is active posts a calendar insert of the job's list, served after a
       grant and carried after a refusal, before the pass ends.
     - As G1. The context bank and the ledger answer in request order.
   * - L
     - ``sgn_grant``, ``service_grant_fits``
     - While every request of a job so far is a whole data request and their worst costs sum to at
       most ``CAPACITY`` in at most ``MAX_RECORDS`` requests, each is granted in full.
     - One job at a time.
   * - S
     - ``sgn_grant``, ``service_grant_listed``
     - Every Alloc-ID granted in a job, polls included, has a data record in the list that the
       port streams for that job.
     - As L.

The worst cost of a request of *x* bytes is max(*x*, ``MIN_GRANT``) plus the overhead of its profile
plus ``REPORT_BYTES`` when it is flagged. G2 bounds it by *k*.

The links compose as follows. Take an admitted Alloc-ID whose last service was in list *P*, so
that its calendar deadline is *D* = *P* + ``SI_MAX``.

* By C its event is due at the latest in list *D*. Every visit before that is either served, which
  ends the argument early, or carried to the next list by G3, which C links again.
* In list *D* the event is urgent, so the walk sets ``MAP_DUE_CARRY`` and the carry scan of the
  job finds it.
* By G1 and G2 the urgent requests are the first of the job and each costs at most *k*. Admission
  makes their worst costs fit ``CAPACITY`` and ``MAX_RECORDS``, so by L every one of them is
  granted.
* By S the Alloc-ID has a record in list *D* or earlier, and by G3 the grant posts a served insert
  of that list, which C links with the next deadline.

The chain holds for every job only as far as each link does. ``service_gtd`` ``links`` covers the
fixed pass of the first job after reset, ``grant`` ``fits`` and ``listed`` the first job of the
ledger and its list, and ``cal`` ``prove`` the first nine walks. Within link C, the walk's marking
of every listed event, the insert queue, the RAM banks, the commits' unlinking, the mode of
``sgn_cal``, the placement's choice of slot, the walked-node table and the walk positions hold at
every depth (*Calendar parts*), and the placement's linking and the joins of ``sgn_cal`` hold to
the bound of ``cal`` ``prove``. Between two services at the bound lie 16 jobs of the port, so a
job that starts from what an earlier job left behind is checked only in simulation.

Two steps rest on the specification rather than a proof of ours. The walk marks an event whose
deadline is the walked frame, or whose missed flag is set, in ``MAP_DUE_CARRY``, and the bitmaps
of ``sgn_rpt`` hold a bit from the walk until the scan of the next job of the port, which returns
it. Both are checked only by simulation (``sgn_cal_chk``, ``sgn_rpt_chk`` and the end-to-end check).

Simulation
----------

The end-to-end property is ``service_within_si_max`` in ``sgn_formal_service_chk``, bound into
``sgn_top``, and every top-level test runs it at full size. The checker keeps, per Alloc-ID, the
list frame of its last record from the grant streams, and per port whether the conditions of the
guarantee in the interface specification hold. It reads them from the port registers, the active
Alloc-IDs of the commits, ``ERR_SKIP`` and ``ERR_TICK`` of the sequencer and ``ERR_BUDGET`` of the
calendar, and it follows the carry inserts. A port that has left the guarantee returns at the
start of a job once the conditions hold, no SImax event of the port is carried and the job's list
frame lies more than the port's longest ``SI_MAX`` past the first job that started with the
conditions holding, the bound of every slot booked before. At the last record of every list built
under the guarantee the property fails when an Alloc-ID that is armed, not in the list and served
``SI_MAX`` or more frames ago is found. The link checkers run in the same tests at full size, so
each link is also checked with every value range and with the real neighbours in place of the
harness models.

The fixed-pass checker pairs each context answer with the oldest access still open, because the
registered join returns answers in order after a varying delay. Its ``service_access_order``
property fails when an answer arrives with no access open or more than 16 accesses are open, so a
broken pairing cannot pass unseen.
