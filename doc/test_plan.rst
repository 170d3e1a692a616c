Test plan
=========

The regression in ``dv/tests/regress.txt`` runs the top-level testbench and the unit testbenches on
fixed seeds. Every corner case that the requirements name and every stated target has a test, a
cover point, or both. Cover points are ``cover property`` statements in bound checkers, labelled
``plan_*``. ``make coverage`` reads their hit counts from the Verilator coverage data of each test,
because covergroup ``get_coverage()`` returns 0 in this simulator. It fails when a labelled point in
the table below is missing from the data or was hit by no test.

Line and branch coverage
------------------------

``make coverage`` builds the testbenches with ``--coverage-line --coverage-user`` and no toggle
coverage, runs the whole regression, merges the data with ``verilator_coverage`` and lists every
file under ``rtl/`` with its line and branch rate. The goal is 90% of lines and 90% of branches in
every file. Branches count Verilator's block points beside its if, else and case arms.

Every exclusion sits in ``dv/coverage/exclusions.vlt`` as a ``coverage_off`` line with its reason
in the comment above it.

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
     - commit_race, fixed_eight_ports, fixed_guarantee, overrun, stage_commit, tick_merge
   * - A quiet window in a frame already full of fixed grants
     - none yet
     - planned with ``sgn_act``
   * - SImax equal to the wheel length
     - ``plan_simax_wheel``
     - fixed_eight_ports, fixed_guarantee
   * - A non-reporting burst that is full versus one byte short
     - none yet
     - planned with report and usage ingest in ``sgn_rpt``
   * - Parameters committed in the frame their wheel slot fires
     - ``plan_commit_in_firing_slot``
     - commit_race, fixed_eight_ports, fixed_guarantee, overrun, stage_commit, stall_port

The calendar half of the deactivation race is covered today. The report half needs report ingest,
which does not take records yet. ``plan_simax_wheel`` counts events served with SImax and offset
both equal to the wheel length, which land in the slot just walked.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Test
     - Status
   * - Headroom: each list sealed within 3,750 cycles of its cutoff
     - fixed_512
     - fixed grants only until ingest lands
   * - Guarantees: no SImax miss over 2,000 frames at 90% admitted load
     - fixed_guarantee, overhead_booking
     - measured
   * - Guarantees: unassigned bytes at saturation below one overhead plus the minimum grant
     - none yet
     - needs the surplus phase
   * - Fairness: 64 best-effort Alloc-IDs within 1% over 1,000 frames
     - none yet
     - needs the surplus phase
   * - Activity: SRAM accesses and engine clock enables
     - activity_sparse, fixed_eight_ports
     - measured, SRAM accesses above the target (known failure)

Formal properties
-----------------

``make formal`` proves four properties with SymbiYosys at the small build (``SGN_SMALL``: 2 ports,
4 Alloc-IDs per port, an 8-slot wheel). The same properties are written as concurrent assertions
in ``dv/checkers/sgn_formal_*_chk.sv``, which every top-level test runs at full size.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Property
     - Statement
     - Harness
   * - ``cal_due_once``
     - A walk marks an SImax event due only while it is linked, so no event is linked twice.
     - ``sgn_cal`` alone
   * - ``cal_due_in_time``
     - Every linked event is marked due by the walk of its deadline frame at the latest (the
       next frame for a carried event, the moved frame after a parameter change), so no event is
       lost and the fixed pass sees it within SImax.
     - ``sgn_cal`` alone
   * - ``seal_no_overlap``
     - Every record starts at or after the end of the record before it, plus the burst overhead
       when it opens a burst.
     - ``sgn_grant``
   * - ``seal_within_capacity``
     - Every record ends within ``CAPACITY``.
     - ``sgn_grant``

Each proof is bounded. Its depth in clock cycles from reset is set in its ``.sby`` file, and a
reach task beside it must fail, which shows how far into a run the depth reaches.

.. table:: Proof depths

   ======================== ======= ===========================================================
   Property                 Depth   Reach
   ======================== ======= ===========================================================
   ``cal_due_once``         38      an activated event is first marked due at cycle 34
   ``cal_due_in_time``      38      as above
   ``seal_no_overlap``      18      a list of two bursts is sealed at cycle 14
   ``seal_within_capacity`` 14      lists of one burst only
   ======================== ======= ===========================================================

The calendar depth covers activation, modify and deactivation commits and the first walks of each
port. An event placed again after its service lies beyond it, so that case rests on the bound
checkers in simulation. The harnesses clock every engine on each edge. They start the frame count
just below its wrap, and they keep bookings, budgets and requests small and fix the overheads, the
minimum grant and the report field, so that the solver stays fast. Simulation checks the clock
enables and the full value ranges.
