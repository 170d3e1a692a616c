Service within SImax
====================

The requirements ask for a proof that guaranteed service arrives within SImax at the small build
(``SGN_SMALL``: 2 ports, 4 Alloc-IDs per port, an 8-slot wheel). A proof of the whole top does not
close at a useful depth, because a service cycle crosses the calendar, the bitmaps, the fixed pass,
the ledger and the seal, and each of them holds queues and RAMs. We split the property into links
at the unit interfaces. Each link is proved on its own unit, with the neighbouring links'
guarantees as the assumptions of its harness, and the end-to-end property runs as a concurrent
assertion in every top-level test.

Statement
---------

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
-----

The links below carry one service to the next. The calendar link belongs to the calendar proof,
and the others are ours.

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

Proofs
------

``make formal`` runs the links with SymbiYosys at the small build. Every task is bounded: it holds
for every input sequence up to its depth in clock cycles from reset. A reach task beside each
bound must fail, which shows that the depth reaches the step named.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Proof and task
     - Depth
     - Covers
   * - ``service_gtd`` ``links`` (G1 to G3)
     - 22
     - The fixed pass of the first job. ``reach`` ends a fixed pass with an urgent Alloc-ID granted
       and its served insert posted at cycle 19.
   * - ``service_grant`` ``fits`` (L)
     - 8
     - The answers of cycles 5 to 8, up to four, which is ``MAX_RECORDS`` at this build.
       ``reach_fits`` answers the first fitting request at cycle 5.
   * - ``service_grant`` ``listed`` (S)
     - 24
     - ``reach`` streams a list of two granted Alloc-IDs at cycle 20.
   * - ``cal`` ``prove`` (C)
     - 40
     - The calendar proof, described with the other properties in the test plan.

These depths do not reach two turns of the wheel (16 lists of a port), nor a second job in the
fixed-pass and ledger harnesses. We ran both harnesses in ``mode prove`` with ``abc pdr``, and
neither closed within about ten minutes, the time a proof may take in continuous integration, so
the links are bounded. What carries over from one job to the next (queue pointers, list buffers
and present bits) is therefore covered by simulation only, where the link checkers run at full
size in every top-level test.

The harnesses clock every engine on each edge and leave every handshake free. The fixed-pass
harness models the scanner, the context bank and a ledger with at most four open requests. The
bank answers every access but ``CTX_WRITE`` in order, no earlier than ``CTX_RSP_LATENCY`` cycles
after it and then after a free delay. It leaves at most six accesses open, against the nine that
the registered join and the bank can hold, because the solver does not reach the end of a fixed
pass with more. Deeper queues are covered by simulation. Its context
words change only between jobs, the rest of the Alloc-ID word is free at every answer, and the
minimum grant, the base grants and the requests are held below 2^6, 2^8 and 2^8 bytes. The ledger harness fixes ``CAPACITY`` at 500 bytes, the overheads, the minimum grant and the
report field, and keeps requests below 256 bytes, because the solver does not get past the first
answers with free values.

Simulation
----------

The end-to-end property is ``service_within_si_max`` in ``sgn_formal_service_chk``, bound into
``sgn_top``, and every top-level test runs it at full size. The checker keeps, per Alloc-ID, the
list frame of its last service from the grant streams and its calendar deadline from the served
inserts. It computes *k* from the context word written by each commit (``CTX_ACTIVATE``, ``CTX_WRITE``
and the masked ``CTX_MERGE``) and the port registers, not from the booking that ``sgn_regs``
sends, and it evaluates admission at the start of each job. At the
last record of every list it fails when an Alloc-ID that is armed, not in the list and served
``SI_MAX`` or more frames ago is found. The link checkers ``sgn_formal_service_gtd_chk`` and
``sgn_formal_service_grant_chk`` run in the same tests at full size, so each link is also checked
with every value range and with the real neighbours in place of the harness models.

The fixed-pass checker pairs each context answer with the oldest access still open, because the
registered join returns answers in order after a varying delay. Its ``service_access_order``
property fails when an answer arrives with no access open or more than 16 accesses are open, so a
broken pairing cannot pass unseen.
