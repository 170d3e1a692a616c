Formal proofs
=============

``make formal`` proves the calendar, the burst builder and the SImax service chain with SymbiYosys
at the small build (``SGN_SMALL``: 2 ports, 4 Alloc-IDs per port, an 8-slot wheel). Each unit is
proved in a harness of its own, which instantiates the unit, drives every channel from free inputs
and holds those inputs to the rules of ``doc/interface.rst``. The properties are read from checker
modules bound into the unit, and the same checkers run in Verilator, where each property is also
written as a concurrent assertion and every top-level test checks it at full size.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Harness
     - Unit
     - Tasks of its ``.sby`` file
   * - ``sgn_formal_cal``
     - ``sgn_cal``
     - ``cal``: ``prove``, ``reach``
   * - ``sgn_formal_grant``
     - ``sgn_grant``
     - ``grant``: ``gap``, ``capacity``, ``onu``, ``fits``, ``listed``, ``ledger`` and the reach
       tasks
   * - ``sgn_formal_service_gtd``
     - ``sgn_gtd``
     - ``service_gtd``: ``links``, ``reach``

The burst builder serves the seal proofs and the two service links that it carries, so its
harness is shared and each task reads it with a define of its own, which keeps only that task's
property in the cone. A reach task beside the proofs must fail, which shows that the scenario it
names happens within the depth.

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
* Reduction: bookings stay below 8 bytes and the budget of each port below 16. These small values
  still reach every outcome of a placement (fits, over budget, window full) and keep the solver off
  wide sums.
* Reduction: every event is of the fixed type, and ``fixed_like`` is free. The type steers only the
  SImin events, which the properties do not follow and simulation checks.

Burst builder
^^^^^^^^^^^^^

* One job runs at a time, as the sequencer runs them, and its passes end at any cycle after its
  start. Only data requests are sent, and the serial-number and ranging windows are off.
* The ONU of a request is below the number of ONUs of the build.
* Reduction: the seal tasks keep requests below 2^10 bytes and leave the capacity free, which a
  few records fill when it is small. Holding the capacity below 2^10 bytes as well made these
  tasks slower rather than faster, so they do not.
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

Properties
----------

The calendar and seal properties are stated in the test plan, and the links of the service chain
below. The ``ledger`` task proves that from one job start to the next the ledger's room never
exceeds the capacity taken at the start and room plus used equals that capacity (``ledger_room``),
so the ledger never charges more than ``CAPACITY``. It needs four supporting invariants, which the
harness makes true: the ledger is idle until the first job, only data requests reach it, the granule
mask is a power of two less one up to 15, and the ledger holds the same capacity as the seal
checker. Simulation checks the same facts at full size (``used_within_capacity`` and
``used_beside_room`` in ``sgn_grant_chk``).

Each harness asserts its own properties as single expressions, because Yosys takes no sequence,
and reads the signals they need from the bound checker (``sgn_formal_cal_chk``,
``sgn_formal_seal_chk``, ``sgn_formal_service_grant_chk`` and ``sgn_formal_service_gtd_chk``).

Depths
------

The ``ledger`` task is a proof by k-induction and holds at every depth. Every other task is
bounded: it holds for every input sequence up to its depth in clock cycles from reset.

.. list-table::
   :header-rows: 1
   :widths: 18 9 14 9 9 41

   * - Task
     - Depth
     - Engine
     - Processor time
     - Wall time
     - What the depth reaches
   * - ``cal`` ``prove``
     - 40
     - ``abc bmc3``
     - 377 s
     - 975 s
     - Activation, modify and deactivation commits, inserts, and the first walks of each port.
       ``reach`` finds an activated event placed and walked at cycle 32.
   * - ``grant`` ``gap``
     - 22
     - ``abc bmc3``
     - 373 s
     - 732 s
     - Lists of up to four records in two bursts or more. ``reach_seal`` seals such a list at
       cycle 20, and ``reach_bursts`` lays the last record of a list of four records in three
       bursts at cycle 18.
   * - ``grant`` ``onu``
     - 40
     - ``abc bmc3``
     - 267 s
     - 533 s
     - A second list after a first list of two records or more. ``reach_second`` writes a record
       of the second list at cycle 28.
   * - ``grant`` ``capacity``
     - 14
     - ``abc bmc3``
     - 16 s
     - 42 s
     - Lists of one record.
   * - ``grant`` ``ledger``
     - unbounded
     - ``smtbmc yices``
     - 3 s
     - 5 s
     - k-induction at depth 2.
   * - ``grant`` ``fits``
     - 8
     - ``smtbmc bitwuzla``
     - 19 s
     - 45 s
     - The answers of cycles 5 to 8, up to four, which is ``MAX_RECORDS`` at this build.
       ``reach_fits`` answers the first fitting request at cycle 5.
   * - ``grant`` ``listed``
     - 24
     - ``abc bmc3``
     - 34 s
     - 56 s
     - ``reach_listed`` streams a list of two granted Alloc-IDs at cycle 20.
   * - ``service_gtd`` ``links``
     - 22
     - ``abc bmc3``
     - 385 s
     - 1,085 s
     - The fixed pass of the first job. ``reach`` ends a fixed pass with an urgent Alloc-ID granted
       and its served insert posted at cycle 19.

The times come from one ``make formal`` run with ``FORMAL_JOBS=2`` on a shared machine of eight
processors, whose load average stayed between 24 and 52 during the run. The processor time of a
task is what its processes used, Yosys included, and the wall time is up to three times that. The
seven reach tasks used 4 to 110 s each, and the whole stage took 35 minutes. All tasks together
use 1,752 s of processor time, of which the four longest take 1,402 s. At two tasks at a time on
otherwise idle processors the stage therefore ends after about 15 minutes, at the limit set for it
in continuous integration, and with four tasks at a time it cannot end before ``service_gtd``
``links``.

The bounded depths fall short of the depth the project set, two turns of the wheel at a port (63
cycles at the small build). An event placed again after its service, longer lists within capacity,
and most of what carries over from one job to the next (queue pointers, list buffers and present
bits) therefore rest on the bound checkers in simulation. Only the ``onu`` task reaches a second
list.

We tried the following to close the proofs or to reach 63 cycles. Each was run as the task's
``.sby`` file with the engine or the defines changed, outside ``make formal``.

* ``abc pdr`` on ``cal`` ``prove`` reached frame 23 in ten minutes without closing. On ``grant``
  ``capacity`` it stayed at frame 11. The fixed-pass and ledger harnesses did not close within ten
  minutes either.
* k-induction of ``cal`` ``prove`` with ``smtbmc yices`` fails at once. Its first counterexample
  starts from an unused mode code, with a walk of 15 slots recorded by the checker and a done pulse
  during a commit. Closing it needs invariants over the mode, the walk and commit engines, the
  insert queue, the placement, the SImax nodes and their lists from the slot words, and the
  checker's event model, which we have not written.
* k-induction of ``gap`` with ``smtbmc yices`` does not close. A record's start stays below 2^18
  only while the seal's sum of spans matches the ledger's used count, and an inductive invariant for
  that must cover the ledger's byte sums and burst entries, the burst chains and the seal's walk.
  The ledger's own accounting closes, which is the ``ledger`` task.
* With ``abc bmc3``, step 33 of ``cal`` ``prove`` takes 16 s and step 40 takes 190 s, about 1.4
  times the step before, so 63 steps are out of reach at that rate. Taking the parameters of each
  insert from the Alloc-ID's last commit did not shorten the steps.
* The capacity proof ends at 14 steps, which covers lists of one record, while a list of three
  bursts needs 19 (``reach_bursts``). Its 15th step did not end within two minutes with ``smtbmc
  bitwuzla`` or ``smtbmc yices``, nor within 12 minutes of processor time with ``abc bmc3``, with
  its default SAT solver or with Glucose. Holding the capacity at 500 bytes, leaving out the
  report field or asking each Alloc-ID once per job got ``abc bmc3`` through the 15th step, but none
  of them through the 16th within two and a half minutes. Whole requests only, a granule of
  one byte and assuming the ledger invariants did not get through the 15th. Nor did lemmas that give
  each Alloc-ID the bytes its grants added to used and tie each record the seal sizes to that
  figure, which an smtbmc task assumes at every step it has proved. With every seal lemma assumed
  rather than proved, each step past 14 still took about twice the one before.
* The no-overlap proof nearly doubles its time with each step past 20, and the ``fits`` and
  ``listed`` tasks do not reach a second job within the time allowed.
* The SAT solver inside ``abc bmc3`` matters little. With Glucose (``-g``) or CaDiCaL (``-c``) in
  place of its default, ``cal`` ``prove`` and ``gap`` took as long per step or longer, run side by
  side with the default. ``smtbmc bitwuzla`` reached step 14 of ``links`` in the time that ``abc
  bmc3`` took to reach step 18.
* ``btor btormc`` cannot read the ``cal`` model as Yosys writes it, because the one-word slot RAMs
  of the 8-slot wheel get an address of zero bits. With the memories mapped to flops it reached
  bound 23 in the time that ``abc bmc3`` took to reach 29.
* ABC's sequential reductions find little to remove. ``scorr`` took 200 s to cut the latches of
  ``cal`` ``prove`` by 4 %, and ``dc2`` ahead of ``bmc3`` did not shorten the steps.
* A job of the seal proofs can be started whatever the buffer flags say, which only adds behaviour
  and takes the streams and list buffers out of the cone. That cuts the ``onu`` model from 4,389
  latches to 955 and the ``gap`` model from 4,452 to 1,392, but neither got faster per step. Their
  cost lies in the ledger's arithmetic rather than in the state, so the harness keeps the flags.
* ``abc pdr`` on ``onu``, ``listed`` and ``links``, and ABC's ``int`` and ``dprove`` on ``cal``
  ``prove``, had not closed after several minutes each. k-induction of ``onu`` with ``smtbmc yices``
  finds a counterexample to induction at every depth up to 11. Closing it needs invariants that tie
  the seal's burst queue and walk to the ledger's burst order, present bits and burst entries, and
  those to the forwarding between the ledger's stages.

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
included. Let *P* be the list frame of its last service, or *L* - ``OFFSET`` after an activation at
list frame *L*. The property is that an active Alloc-ID is served again in a list frame no later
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
       for *L* + 1.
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

Two steps rest on the specification rather than a proof of ours. The walk marks an event whose
deadline is the walked frame, or whose missed flag is set, in ``MAP_DUE_CARRY``, and the bitmaps
of ``sgn_rpt`` hold a bit from the walk until the scan of the next job of the port, which returns
it. Both are checked only by simulation (``sgn_cal_chk``, ``sgn_rpt_chk`` and the end-to-end check).

Simulation
----------

The end-to-end property is ``service_within_si_max`` in ``sgn_formal_service_chk``, bound into
``sgn_top``, and every top-level test runs it at full size. The checker keeps, per Alloc-ID, the
list frame of its last service from the grant streams and its calendar deadline from the served
inserts. It computes *k* from the context word written by each commit (``CTX_ACTIVATE``,
``CTX_WRITE`` and the masked ``CTX_MERGE``) and the port registers, not from the booking that
``sgn_regs`` sends, and it evaluates admission at the start of each job. At the last record of
every list it fails when an Alloc-ID that is armed, not in the list and served ``SI_MAX`` or more
frames ago is found. The link checkers run in the same tests at full size, so each link is also
checked with every value range and with the real neighbours in place of the harness models.

The fixed-pass checker pairs each context answer with the oldest access still open, because the
registered join returns answers in order after a varying delay. Its ``service_access_order``
property fails when an answer arrives with no access open or more than 16 accesses are open, so a
broken pairing cannot pass unseen.
