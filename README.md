# Seginus-DBA

Seginus-DBA is the upstream dynamic bandwidth assignment engine of an eight-port 10-Gb/s TDM-PON OLT
line card. Once per 125 µs frame and per port it turns the service contracts, queue reports and
burst usage of 4,096 Alloc-IDs into a grant list of up to 512 allocations, which the port's framer
encodes into the bandwidth map. The eight ports tick on their own, so their frames are staggered,
and they share one set of scheduling engines that run one job at a time from each port's report
cutoff. The block runs on one 480 MHz clock and targets ASAP7. The specification is
`doc/interface.rst`.

```
      frame ticks (8)            report and usage streams (8)         AXI4-Lite
            |                                |                            |
     +------v-------+        tick            |                    +-------v-------+
     |   sgn_seq    |------------------------|------------------->|   sgn_regs    |
     | timelines,   |                        |                    | registers,    |
     | job queue    |--------------+         |          +---------| shadow FIFOs  |
     +--+--------+--+       ingest |         |          | commit  +-------+-------+
        |        |            hold |         |          |                 | commit,
    job |   walk |                 v         v          |                 | indirect reads
        | +------v-------+      +------------------+    |         +-------v-------+
        | |   sgn_cal    | bits |     sgn_rpt      |    |         |    sgn_ctx    |
        | | nodes, slot  |----->| ingest, bitmaps, |----|-------->| Alloc-ID word |
        | | words,       |      | find-first-set   |    |   ctx   | RAMs, deltas  |
        | | insert queue |      +--^-----------+---+    |         +---^-----+-----+
        | +--^--------^--+         |           |        |             |     | flushes,
        |    |        +------------|-----------|--------+             |     | reads
        |    |                     |           |                      |     v
        | insert join         bitmap join      | find-first-set   ctx join  sgn_stat
        |    |                     |           v                      |
     +--v----+---------------------+----------------------------------+--------+
     | sgn_gtd fixed pass  ->  sgn_act quiet windows  ->  sgn_gtd demand pass  |
     | ->  sgn_pred colorless grants  ->  sgn_sur surplus and leftover pass    |
     +-------------------------------+----------------------------^------------+
                                     | alloc join                 | ledger state
                              +------v----------------------------+------+
                              |  sgn_grant: ledger, seal, list buffers   |---> grant streams (8)
                              +------------------------------------------+

     +--------------+
     |   sgn_stat   |<--- delta flushes and statistics reads in bank order from sgn_ctx
     | counters,    |<--- SImax misses from sgn_cal
     | errors       |<--- error pulses of every unit
     +------+-------+
            v irq
```

The passes of a job run one after another, so four joins (`sgn_ctx_mux`, `sgn_insert_mux`,
`sgn_bitmap_mux` and `sgn_alloc_mux`) put them on the one context port, insert channel, bitmap
channel and ledger channel. Every join registers both ways, so no combinational path crosses more
than one unit boundary, and the context and ledger joins route every answer back to the pass that
asked. Each Alloc-ID has one word in `sgn_ctx` with its context, request state, outstanding bytes
and statistics deltas. The demand pass hands the whole word of each visit to `sgn_sur` in visit
order, so the final pass writes it back in one access, and both passes hand the predictive
Alloc-IDs they grant to `sgn_pred`. The byte counters of `sgn_stat` take the deltas when a word
flushes them, and every unit sends its error pulses there.

## Features

- Eight ports end to end, with per-port cutoffs and deadlines, jobs in cutoff order, and errors for
  tick jumps, overruns, skipped jobs, late lists and cutoffs spaced too closely.
- Context writes staged per port and committed at a named list frame (activation, parameter change,
  deactivation), with every staging check of the specification, and indirect reads of context,
  request and statistics words.
- Calendar wheels of 1,024 slots per port holding SImax deadlines and SImin eligibility events, with
  flexible-interval placement, booking that includes burst overhead and the report field, SImax-miss
  counting and a catch-up walk after a tick whose number jumps.
- Report and usage ingest through per-port input FIFOs and a report buffer of 32 entries per port,
  each holding the latest report and a usage record of one Alloc-ID. Every access to the word
  applies the held records in the word bank's read path, so the write-back of the Alloc-ID's next
  visit takes them along at no access of their own, and a record that finds no room costs one
  read-modify-write. A report is reduced by the bytes still outstanding, which the word keeps,
  records from before an activation are dropped behind a guard bit, and the queue of a
  non-reporting Alloc-ID is inferred from a full or short burst.
- The guaranteed phase: every event at its deadline first, whatever its service type, then the
  fixed grants that can still wait, then the demand pass, which validates assured grants by
  reports and raises a small request to the minimum grant.
- Serial-number and ranging quiet windows of programmed size and period, placed after the fixed
  grants and deferred when they do not fit.
- Predictive colorless grants sized from the companion's rate estimate and the report age, made
  only while the companion is active on the same ONU.
- Surplus in two tiers, non-assured before best effort, with SImin policing. An overloaded tier is
  water-filled by a ceiling search over a contender list read eight lanes per cycle, burst overheads
  are settled once per ONU, and a leftover pass hands out the ledger's real remainder in
  round-robin order.
- The burst builder: one overhead per ONU burst, report-field bytes, the minimum-grant and
  512-record rules, start times, two list buffers per port, the empty-list marker and the late flag.
- Per-Alloc-ID statistics (48-bit granted, used and idle bytes, SImax misses), kept as deltas in
  the Alloc-ID word and flushed before they can overflow, with indirect reads ordered against the
  flushes, error status and counters, and the interrupt.
- Memories shaped for activity: one wide word per Alloc-ID, calendar nodes that carry both links
  with slot words of eight slots, inserts into one slot written as one chain, ledger tables with a
  flop front for the first 32 Alloc-IDs of a job, and list buffers of four records a word.
- A clock gate on every engine, and every RAM behind a wrapper that maps it onto the ASAP7 macro
  shape that leaves the fewest bits unused.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file, listed in `rtl/sgn.f` |
| `rtl/if/` | the interfaces between units |
| `dv/tb/` | the class-based top-level testbench, reference model and scoreboard |
| `dv/unit/` | unit testbenches of `sgn_ctx`, `sgn_cal`, `sgn_stat`, `sgn_grant`, `sgn_rpt`, `sgn_sur`, `sgn_act` and `sgn_pred` |
| `dv/unit/common/` | code the unit testbenches share: clock and watchdog, seed and failure report, port settings, and the ledger model that checks `sgn_grant` and answers `sgn_sur` |
| `dv/checkers/` | bound checker modules with the concurrent assertions and the test plan's cover points |
| `dv/formal/` | SymbiYosys harnesses of the bounded proofs at the small build |
| `dv/gate/` | the gate-level checks of the synthesized small build |
| `dv/coverage/` | coverage exclusions and listed shortfalls, each with its reason |
| `dv/tests/` | the regression list and the known failures |
| `dv/mutants/` | the table of deliberate one-line test bugs |
| `doc/` | the specification (`interface.rst`), the design review table, the test plan and the proof notes (`formal.rst`) |
| `sw/` | the C register header |
| `syn/` | elaboration, synthesis and layout set-up for ASAP7 |

## Building and testing

The tools are Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang`,
SymbiYosys and GNU make. The test command, which continuous integration runs through `.ci/run`, is:

```
make lint test elab coverage formal mutants
```

`.ci/run` runs these stages under one make with a job per processor, so lint, elaboration, the proofs
and the mutant builds run beside the coverage builds and the regression. A failing stage fails the
run, and every stage still runs to its end.

- `make lint` runs Verilator `-Wall` and slang on the full-size build and on the small build
  (`SGN_SMALL`: 2 ports, 8 Alloc-IDs, an 8-slot wheel). Every waiver carries its reason.
- `make test` builds the unit and top-level testbenches with line and branch coverage and with
  assertions on, and runs every entry of `dv/tests/regress.txt` once, from random initial state on
  fixed seeds. It ends with a count of passed and failed tests. A test listed in
  `dv/tests/known_failures.txt` does not fail the run. Each run leaves its coverage data in
  `BUILD/cov/data`.
- `make coverage` reads the data of that regression, running it first when needed, and lists every
  RTL file against the goal of 90% of lines and 90% of branches, followed by the test plan's cover
  points. Verilator counts points per instance, so the top-level runs and each unit testbench are
  merged apart, and a file is judged on the higher of its top-level and unit figures, for lines and
  branches separately. The stage fails on a file below the goal, unless the file is listed with its
  reason in `dv/coverage/known_shortfalls.txt`, a cover point that no test hits, a run that left no
  data (unless its test is a known failure), a line of the data it cannot parse and an exclusion in
  `dv/coverage/exclusions.vlt` without its reason.
- `make elab` reads the whole design in Yosys and fails on any latch, combinational loop, undriven
  or multiply driven net.
- `make mutants` applies the rows of `dv/mutants/mutants.tsv` to one copy of the RTL per
  testbench. The copies are plain builds without coverage, and they take every object that a row
  leaves alone from the compiler cache that the plain builds fill. In the copy each planted line
  keeps its original next to the fault, and the fault is selected at run time by a plusarg of its
  own, so the rows of one testbench share a build. Each row runs its tests in order until one
  fails, which kills it. A build error or a wall-clock time-out is never a kill. A row whose line
  cannot take the selection gets a copy of its own. A row's old text must occur exactly once in its
  file (`scripts/mutants.sh check`), and its tests must pass without the fault, which the stage
  reads from the regression's logs. The two rows waived as equivalent are settled by Yosys
  equivalence proofs (`equiv_make`, `equiv_induct`).
- `make formal` runs the bounded SymbiYosys proofs of `dv/formal/` at the small build.
- `make long` runs `surplus_random` at its default 2,000 frames on seeds 1 and 2
  (`dv/tests/regress_long.txt`) on the plain build, about an hour per seed, outside continuous
  integration.

`BUILD` names the build folder and `JOBS` the number of tests run at once, for example
`make BUILD=build JOBS=2 test`. A single test is best run on a plain build, which compiles faster
and runs without coverage counters: `make build/tb/Vtb_top` and then
`build/tb/Vtb_top +TEST=frame_wrap +SEED=1`, or `build/unit_sur/Vtb +TEST=tb_sur +SEED=1` for a
unit testbench.

## Measured results

Targets are the requirements' figures. Every figure below comes from one run of the named make
target on the seeds of `dv/tests/regress.txt`.

| quantity | measured | target | measured by |
| --- | --- | --- | --- |
| cutoff to seal, 512 reporting Alloc-IDs and 512 records on each of the 8 ports, worst job | 2,993 cycles | 3,750 cycles | `make test`, `surplus_headroom` |
| cutoff to seal, 512 reporting non-assured Alloc-IDs all granted surplus under SImin 2 to 9, one port | 3,720 cycles | 3,750 cycles | `make test`, `headroom_simin` |
| cutoff to seal, 512 due fixed Alloc-IDs on one port | 1,657 cycles | 3,750 cycles | `make test`, `fixed_512` |
| surplus phase of 512 contenders, worst job | 1,953 cycles | 2,000 cycles (plan budget within the 3,750) | `make test`, `tb_sur` |
| unassigned bytes per saturated list, 200 frames | worst 28, mean 5.9 | below 288 (one burst overhead plus the minimum grant) | `make test`, `surplus_saturation` |
| surplus spread of 64 equal-weight best-effort Alloc-IDs, 1,000 frames | 0.003% | within 1% | `make test`, `surplus_fairness` |
| SImax misses, 2,000 frames, fixed load admitted at 90% | 0 | 0 | `make test`, `fixed_guarantee` |
| SImax misses, 2,019 lists, reporting and fixed load admitted at 90.0% on one port, loop delays 2 to 8 | 0 | 0 | `make test`, `ingest_guarantee` |
| SImax misses, every phase on eight ports at 90% admitted load with surplus on top, 2,000 frames | 0 on seeds 1 and 2 | 0 | `make long`, `surplus_random` (200 frames of seed 1 in `make test`) |
| SImax misses, due events of one list at twice `CAPACITY` with the urgent ones fitting, ports 0 and 1 | 0 | 0 | `make test`, `deadline_first` |
| SRAM accesses with 5% of Alloc-IDs reporting and fixed SImax from 16 to 512, 64 port frames | 5,259 (82.2 per port frame) | below 10,544 (4 per due or reporting Alloc-ID plus 64 per port frame, 25.2 due or reporting per port frame) | `make test`, `activity_sparse` |
| SRAM accesses with 5% of Alloc-IDs reporting and every fixed SImax at 8, 64 port frames | 53,075 (829.3 per port frame), missed | below 25,892 (85.1 due or reporting per port frame, 60.8 of them fixed services) | `make test`, `activity_fixed8` |
| engine clock enables off, `activity_sparse` | 97.6% (`u_grant`) to 100% (`u_stat`) | at least 85% | `make test`, `activity_sparse` |
| line and branch coverage of the RTL, at the top level or in the unit testbench | every file at 90% or more of lines and branches except `sgn_gtd_post.sv`, whose branches are at 88.9%, missed and listed | 90% per file | `make coverage` |

The SRAM figures count every enabled port cycle of every RAM wrapper instance. Per port frame:

| RAM | `activity_sparse` | `activity_fixed8` |
| --- | ---: | ---: |
| Alloc-ID words (`u_ctx`) | 29.9 | 274.2 |
| SImax nodes (`u_cal`) | 16.1 | 195.3 |
| calendar slot words (`u_cal`) | 13.5 | 73.9 |
| SImin nodes (`u_cal`) | 12.0 | 12.0 |
| calendar insert queue RAM (`u_cal`) | 0 | 104.8 |
| ledger byte sums, chains, bursts and order (`u_grant`) | 0 | 121.6 |
| list buffers (`u_grant`) | 2.3 | 32.2 |
| contender list, received bytes and visit records (`u_sur`) | 8.4 | 15.2 |
| statistics (`u_stat`) | 0 | 0 |
| total | 82.2 | 829.3 |

In `activity_sparse` a port frame has on average 3.6 due Alloc-IDs, 6.7 accepted reports, 24.3
nonzero requests at the cutoff, 7.8 usage records, 7.7 visits and 7.2 records. In `activity_fixed8`
it has 60.8 fixed services, 67.4 usage records and 67.2 records, so a fixed service costs about
eleven accesses: its word read and write-back, its node read and re-insert, its usage record (a
read and a write, whether the record waits in the report buffer for a demand visit or finds the
buffer full), a share of its slot words, and the insert queue and ledger RAMs once the job passes
their flop fronts. The report buffer saves little there, because the usage records of fixed
Alloc-IDs take its entries and each of them still costs a visit of its own.

`make formal` proves each property at the small build to a bounded depth:

| property | depth (cycles) | result |
| --- | --- | --- |
| `cal_due_once` | 40 | pass |
| `cal_due_in_time` | 40 | pass |
| `seal_no_overlap` | 22 | pass |
| `seal_within_capacity` | 14 | pass |
| `seal_burst_per_onu` | 22 | pass |
| `service_urgent_first`, `service_urgent_sized`, `service_urgent_outcome`, `service_due_settled`, `service_access_order` (fixed-pass link of the SImax service chain) | 22 | pass |
| `service_grant_fits` (ledger link) | 8 | pass |
| `service_grant_listed` (seal link) | 24 | pass |

The SImax service chain, its links and what each link assumes are in `doc/formal.rst`. The
end-to-end property `service_within_si_max` runs as a concurrent assertion in every top-level test.

## Synthesis and layout

`make synth` synthesizes the full design with the OpenROAD flow scripts for ASAP7 (`syn/config.mk`,
`syn/constraints.sdc`, 2,083 ps period) and times the netlist at the slow (WC) and fast (BC)
corners. `make synth-unit UNIT=sgn_grant` does the same for one unit in a few minutes, with the
SDC's unit budget on its interface ports. `make pnr` lays out the units of `PNR_UNITS` one after the
other from the same config and SDC, because the whole block is far past the size that routes in
reasonable time, and `syn/layout_report.py` prints the table below from the flow's reports. It fails
on a missing report or section, a line it cannot parse, an unrouted net, a router DRC violation or a
negative slack. `make power` dumps the switching activity of `surplus_saturation` as SAIF and reads
it into the power report of every unit laid out at full size. `make gate` synthesizes the small
build and simulates its netlist in Icarus from unknown state (`dv/gate/tb_gate.sv`), checking every
control output after reset and a few register accesses. All of these need `FLOW_HOME` and run
outside continuous integration.

Each RAM wrapper maps its array onto the ASAP7 macro shape that leaves the fewest bits unused, and
of those the one with the fewest macros, from its depth and width. The one-port macros have no
write mask, so a partial-word update is a read and a write. Every port has a minimum and a maximum
delay in `syn/constraints.sdc`, and the timing step fails on a port without both.

`make synth` has not completed on the landed design. A run on the design with the registered joins,
before the memory reshaping, finished synthesis and picked the shapes fakeram7 256x32, 64x256 and
128x64 and fakeregfile 32x46 and 128x64, but its timing step did not finish. The last complete
figures come from the design before both changes: 907,403 standard cells and 627 RAM macros, WC
setup missed by 28.6 ps on a path of 55 cells from the colorless grant queue count in `u_pred`
through the context request join and `u_ctx` into an ingest FIFO count in `u_rpt`, and BC hold met
at +9.0 ps after buffering. Every join now registers both ways, which cuts that path at the join,
but no timing figure of the landed design has been measured.

Measured by `make pnr PNR_UNITS=sgn_act` and `make power` (clock 2,083 ps, WC and BC after
routing):

| unit | size laid out | cells | area | utilisation | WC setup slack | BC hold slack | DRC | unrouted nets | power at WC |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| `sgn_act` | full | 5,906 | 744.4 µm² | 17.3% | +658.6 ps | +0.5 ps | 0 | 0 | 0.771 mW (`surplus_saturation`) |

The other units have not been laid out (see the known issues).

## Known issues

- The SRAM activity target is met in the first mix and missed in the second, after a third design of the memories: `activity_fixed8` takes 829.3 accesses per port frame against an allowance of 404.6, listed as a known failure. A fixed service costs about eleven accesses, because the fixed pass still reads and writes the Alloc-ID word instead of serving the Alloc-ID from its SImax node, each SImax insert still reads its own node, 60 services a frame backlog the calendar insert queue into its RAM, and jobs of more than 32 Alloc-IDs spill into the ledger RAMs. The report buffer cannot tell a fixed Alloc-ID's usage record from a reporting one's when it takes it, so those records fill its entries and cost a demand visit each, as much as the read-modify-write the plan gives them.
- `make synth` has not completed on the landed design, so it has no WC setup or BC hold figure. The last complete run, before the memory reshaping and the registered joins, missed WC setup by 28.6 ps on a path that the registered context join now cuts. The slacks of that run came without wire load, so nets that cross the die were optimistic.
- Layout has been run for `sgn_act` alone (`make pnr PNR_UNITS=sgn_act`), which routes with no DRC violation and positive slack at both corners, with only +0.5 ps of hold slack at BC. `sgn_pred`, `sgn_seq` and `sgn_regs` have a floorplan in `syn/config.mk` but no layout run, and no reduced size set is defined for the units above 40,000 cells (`sgn_rpt`, `sgn_sur`, `sgn_grant`, `sgn_ctx`, `sgn_cal`). For `sgn_sur` no size below 30,000 cells keeps its paths, because the eight lanes of eight candidates in the fill dominate it.
- Power has been read for `sgn_act` alone, from `surplus_saturation` (`make power`). The timing tool propagates it inside the unit from the activity of its ports, because the netlist names inside a unit do not match the dump.
- The gate-level checks (`make gate`) are written but have not been run, and the netlist runs a directed bench of its own rather than a test of the class-based testbench, which needs the full size and probes the RTL hierarchy.
- `make long` was last run on a build of the reshaped design made before the flop front of `sgn_ram_front` was packed and its unused update path removed, neither of which changes behaviour, and without the SImax service checkers, which landed later. Both seeds passed with 0 SImax misses.
- `sgn_rpt` synthesized to 427,499 cells around its 28,672 bitmap flops in the last complete `make synth`, nearly half the block, and its bitmaps are unchanged since. The report buffer adds about 38,600 flops (32,512 in the entries of 127 bits, 4,608 in the pending bits and their scan copy, 928 in the word banks and about 550 in the ingest stages and the lookup pipeline of the buffer), and no synthesis or timing run has been made with it. The path from the word RAM through the held records to the modify stage of each bank, and the path from an ingest record's buffer lookup to its FIFO pop, are the ones to watch.
- `ingest_drops` is listed as a known failure: it reads `ERR_DROPPED` 40 cycles after each record, while a record held in the report buffer is now counted at the write that takes it along, in its port's next job or later. The test needs to wait for that job.
- Branches of `sgn_gtd_post.sv` miss the coverage goal at 88.9%, listed in `dv/coverage/known_shortfalls.txt`. `insert_queue_full` fills the calendar insert queue while jobs run, which sets the flag that marks an insert as taken, but no test offers a surplus visit or a colorless note while an insert waits, so the flags that mark those two outputs as taken are never set.
- The formal proofs are bounded below the depth the requirements set, two turns of the wheel (63 cycles at the small build). The calendar proof reaches depth 40, the seal proofs 22 for no overlap and one burst per ONU but 14 for capacity, which covers lists of one record, and the SImax service chain is proved link by link to the first job of each harness. Induction was tried and did not close. The same properties run at full size in every top-level test.
- The SImax guarantee holds only while the urgent events of each list fit `CAPACITY`, and admission by booking divided by `OFFSET` does not bound them when placements with `RANGE` = 0 meet in one slot. A build that delayed the list writes and the publish by one cycle, before deadline-first service landed, missed SImax once in `ingest_guarantee` seed 1 (port 5, frame 6910). The landed design keeps the publish on time and passes, but the cause is not removed.
- The calendar's count of pending inserts does not see the two that the insert join's skid buffer can hold, so a commit or walk that followed a seal within two cycles could start before they land. The seal always takes longer after the last insert of its job, but no assertion checks it.
- The in-flight FIFOs of `sgn_gtd` and `sgn_pred` rely on the context join's bound on accesses in flight and take no backpressure. Their FIFO checkers would catch an overflow.
- The surplus cost rule keeps the burst overhead of an ONU with several contenders in the ceiling search even when its first contender's share drops, so the search never budgets below what the ledger charges. When every contender of such an ONU drops, the reserved overhead goes to the leftover pass in round-robin order rather than by weight.
- The `sgn_ram_front` checker covers the one one-port front left (the visit records of `sgn_sur`) and is not bound in the unit testbenches. The list buffers use the two-port front, whose same-address read and write in one cycle is not checked.
- Continuous integration misses its half-hour aim: `.ci/run` took 32.0 minutes of wall time and 221 CPU-minutes with 8 jobs, with lint, the regression on coverage builds, elaboration, coverage, the proofs and the mutants. Coverage builds run the regression about 2.3 times slower than plain ones, and the mutant stage keeps plain builds of its own beside them.

## Release

Release 1.0 has not been declared. Between main and the release stand the activity target of the second mix, layout of every unit with `make pnr`, a clean `make synth` at both corners on the landed design, the gate-level run, and proofs at the depth the requirements set.
