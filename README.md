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
  and what the fixed pass needs, with slot words of eight slots, inserts into one slot written as
  one chain, a fixed pass that serves non-reporting Alloc-IDs from their walked node and holds their
  grants in the word bank, ledger tables with a flop front for the first 96 Alloc-IDs and bursts of
  a job, and list buffers of four records a word.
- A clock gate on every engine, and every RAM behind a wrapper that maps it onto the ASAP7 macro
  shape that leaves the fewest bits unused.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file, listed in `rtl/sgn.f` |
| `rtl/if/` | the interfaces between units |
| `dv/tb/` | the class-based top-level testbench, reference model and scoreboard |
| `dv/unit/` | unit testbenches of `sgn_ctx`, `sgn_cal`, `sgn_stat`, `sgn_grant`, `sgn_rpt`, `sgn_sur`, `sgn_act`, `sgn_pred` and `sgn_gtd` |
| `dv/unit/common/` | code the unit testbenches share: clock and watchdog, seed and failure report, port settings, and the ledger model that checks `sgn_grant` and answers `sgn_sur` |
| `dv/checkers/` | bound checker modules with the concurrent assertions and the test plan's cover points |
| `dv/formal/` | SymbiYosys harnesses of the bounded proofs at the small build |
| `dv/gate/` | the gate-level benches of the synthesized small build and the generator of their cases |
| `dv/coverage/` | coverage exclusions and listed shortfalls, each with its reason |
| `dv/tests/` | the regression list, the known failures and the generated gate-level cases (`cases/`) |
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
- `make mutants` applies the rows of `dv/mutants/mutants.tsv` to one copy of the RTL per testbench.
  The copies are coverage builds like the regression's, and they take every object that a row leaves
  alone from the compiler cache that the regression's builds fill, so the stage builds no plain
  testbench. In the copy each planted line keeps its original next to the fault, and the fault is
  selected at run time by a plusarg of its own, so the rows of one testbench share a build. Each row
  runs its tests in order until one fails, which kills it. A build error or a wall-clock time-out is
  never a kill. A row whose line cannot take the selection gets a copy of its own. A row's old text
  must occur exactly once in its file (`scripts/mutants.sh check`), and its tests must pass without
  the fault, which the stage reads from the regression's logs. The two rows waived as equivalent are
  settled by Yosys equivalence proofs (`equiv_make`, `equiv_induct`).
- `make formal` runs the SymbiYosys proofs of `dv/formal/` at the small build, bounded but for the
  ledger's, `FORMAL_JOBS` tasks at a time (half of `JOBS` unless given). `doc/formal.rst` states
  each depth.
- `make long` runs `surplus_random` at its default 2,000 frames on seeds 1 and 2
  (`dv/tests/regress_long.txt`) on the plain build, over an hour per seed, outside continuous
  integration.

`BUILD` names the build folder and `JOBS` the number of tests run at once, for example
`make BUILD=build JOBS=2 test`. A single test is best run on a plain build, which compiles faster
and runs without coverage counters: `make build/tb/Vtb_top` and then
`build/tb/Vtb_top +TEST=frame_wrap +SEED=1`, or `build/unit_sur/Vtb +TEST=tb_sur +SEED=1` for a
unit testbench.

## Measured results

Targets are the requirements' figures. Every figure below comes from one run of the named make
target on the seeds of `dv/tests/regress.txt`, on the landed design.

| quantity | measured | target | measured by |
| --- | --- | --- | --- |
| cutoff to seal, 512 reporting Alloc-IDs and 512 records on each of the 8 ports, worst job | 2,996 cycles | 3,750 cycles | `make test`, `surplus_headroom` |
| cutoff to seal, 512 reporting non-assured Alloc-IDs all granted surplus under SImin 2 to 9, one port | 3,723 cycles | 3,750 cycles | `make test`, `headroom_simin` |
| cutoff to seal, 512 due fixed Alloc-IDs on one port | 1,580 cycles | 3,750 cycles | `make test`, `fixed_512` |
| surplus phase of 512 contenders, worst job | 1,877 cycles | 2,000 cycles (plan budget within the 3,750) | `make test`, `tb_sur` |
| unassigned bytes per saturated list, 200 frames | worst 28, mean 5.9 | below 288 (one burst overhead plus the minimum grant) | `make test`, `surplus_saturation` |
| surplus spread of 64 equal-weight best-effort Alloc-IDs, 1,000 frames | 0.003% | within 1% | `make test`, `surplus_fairness` |
| SImax misses, 2,001 frames, fixed load admitted at 90% | 0 (546 over-budget placements) | 0 | `make test`, `fixed_guarantee` |
| SImax misses, 2,020 lists, reporting and fixed load admitted at 90.0% on one port, loop delays 2 to 8 | 0 (1,275 over-budget placements) | 0 | `make test`, `ingest_guarantee` |
| SImax misses, every phase on eight ports at 90% admitted load with surplus on top, 200 frames | 0 | 0 (over 2,000 frames) | `make test`, `surplus_random` (`make long` runs 2,000 frames and has not run on this design) |
| SImax misses, due events of one list at twice `CAPACITY` with the urgent ones fitting, ports 0 and 1 | 0 on seeds 1 and 2 | 0 | `make test`, `deadline_first` |
| SRAM accesses with 5% of Alloc-IDs reporting and fixed SImax from 16 to 512, 64 port frames | 4,785 (74.8 per port frame) | below 10,544 (4 per due or reporting Alloc-ID plus 64 per port frame, 25.2 due or reporting per port frame) | `make test`, `activity_sparse` |
| SRAM accesses with 5% of Alloc-IDs reporting and every fixed SImax at 8, 64 port frames | 28,013 (437.7 per port frame), missed | below 25,892 (85.1 due or reporting per port frame, 60.8 of them fixed services) | `make test`, `activity_fixed8` |
| engine clock enables off, `activity_sparse` | 97.5% (`u_grant`) to 100% (`u_stat`) | at least 85% | `make test`, `activity_sparse` |
| line and branch coverage of the RTL, at the top level or in the unit testbench | every file at 90% or more of lines and branches, the lowest `sgn_regs_shadow.sv` at 90.5% of branches and `sgn_gtd_post.sv` at 94.4% | 90% per file | `make coverage` |

The SRAM figures count every enabled port cycle of every RAM wrapper instance. Per port frame:

| RAM | `activity_sparse` | `activity_fixed8` |
| --- | ---: | ---: |
| Alloc-ID words (`u_ctx`) | 28.3 | 231.2 |
| SImax nodes (`u_cal`) | 12.5 | 133.2 |
| calendar slot words (`u_cal`) | 11.3 | 13.8 |
| SImin nodes (`u_cal`) | 12.0 | 12.0 |
| calendar insert queue RAM (`u_cal`) | 0 | 0 |
| ledger byte sums, chains, bursts and order (`u_grant`) | 0 | 0 |
| list buffers (`u_grant`) | 2.3 | 32.2 |
| contender list, received bytes and visit records (`u_sur`) | 8.4 | 15.2 |
| statistics (`u_stat`) | 0 | 0 |
| total | 74.8 | 437.7 |

In `activity_sparse` a port frame has on average 3.6 due Alloc-IDs, 6.7 accepted reports, 24.3
nonzero requests at the cutoff, 7.8 usage records, 7.7 visits and 7.2 Alloc-IDs granted. In
`activity_fixed8` it has 60.8 fixed services, 67.4 usage records, 67.7 visits and 67.2 Alloc-IDs
granted (77 at most). A fixed service served from its node costs its node read by the walk and its
re-insert, its usage record (a demand visit or a read-modify-write of the word), and a share of the
slot words and list buffers, about 4.5 accesses. Grants that find no free held-grant entry and
nodes that find the walked-node table full fall back to word accesses, which is most of what the
Alloc-ID words take above 2 per usage record and report.

`make formal` proves each property at the small build to a bounded depth, and the ledger's
accounting by induction (`doc/formal.rst`):

| property | depth (cycles) | result |
| --- | --- | --- |
| `cal_due_once`, `cal_due_in_time` | 40 | pass |
| `seal_no_overlap` (lists up to four records in three bursts) | 22 | pass |
| `seal_within_capacity` (lists of one record) | 14 | pass |
| `ledger_room` (the ledger's used count never exceeds `CAPACITY`) | unbounded (k-induction) | pass |
| `seal_burst_per_onu` | 40 | pass |
| `service_urgent_first`, `service_urgent_sized`, `service_urgent_outcome`, `service_due_settled`, `service_access_order` (fixed-pass link of the SImax service chain) | 22 | pass |
| `service_grant_fits` (ledger link) | 8 | pass |
| `service_grant_listed` (seal link) | 24 | pass |

The end-to-end property `service_within_si_max` runs as a concurrent assertion in every top-level
test.

## Synthesis and layout

`make synth` synthesizes the full design with the OpenROAD flow scripts for ASAP7 (`syn/config.mk`,
`syn/constraints.sdc`, 2,083 ps period) and times the netlist at the slow (WC) and fast (BC)
corners. `make synth-unit UNIT=sgn_grant` does the same for one unit, with the SDC's unit budget on
its interface ports. `make pnr` lays out the units of `PNR_UNITS` one after the other from the same
config and SDC, because the whole block is far past the size that routes in reasonable time, and
`syn/layout_report.py` prints the table below from the flow's reports. It fails on a missing
report, a missing or repeated section, a line it cannot parse, an unrouted net, a router DRC
violation or a negative slack at either corner. `make power` dumps the switching activity of
`surplus_saturation` as SAIF and reads it into the power report of every unit laid out at full
size. `make gate` runs the gate-level checks of the small build described below. All of these
need `FLOW_HOME` and run outside continuous integration.

Each RAM wrapper maps its array onto the ASAP7 macro shape that leaves the fewest bits unused, and
of those the one with the fewest macros, from its depth and width. An array of 4,096 bits or fewer
is built as flops. The one-port macros have no write mask, so a partial-word update is a read and a
write. Every port has a minimum and a maximum delay in `syn/constraints.sdc`, and the timing step
fails on a port without both.

### Layout sizes

A unit past 40,000 cells is laid out alone at a reduced size set of `rtl/sgn_pkg.sv`
(`SGN_LAYOUT_RPT` and the like), which `syn/config.mk` selects by `SGN_SIZE` for that unit, so that
`make pnr` and `make synth-unit` build it at that size unless `SGN_SIZE=full` is given. The flow
does not track `SGN_SIZE`, so a unit built at another size needs its results in the build folder
removed first. A set cuts the copies of the logic that sets the cell count (ports, lanes,
candidates, per-job tables) and keeps every field width, pipeline stage and register boundary. A
path therefore keeps its cells, except that a select tree over the copies loses one level per
halving, and a RAM cut to 4,096 bits or fewer becomes flops. The sizes at the layout size come from
`make synth-unit UNIT=<unit>`, counted after synthesis and before buffering, with the slacks after
buffering and resizing and the SDC's unit budget on the interface ports. The full-size count of
`sgn_sur` comes from `make synth-unit UNIT=sgn_sur SGN_SIZE=full` on the landed design, and the
others from the last complete `make synth`, on an earlier design.

| unit | cells at full size | layout size | cells at layout size | RAM macros | WC setup slack | BC hold slack |
| --- | ---: | --- | ---: | ---: | ---: | ---: |
| `sgn_sur` | 210,015 | 8 ports, 4 Alloc-IDs, 64 ONUs, 2 lanes, 2 ceiling candidates | 37,376 | 0 | +834.7 ps | +16.2 ps |
| `sgn_ctx` | 68,650 (before the held grants) | 1 bank of 64 Alloc-IDs | 33,464 | 2 | +368.1 ps | +3.4 ps |
| `sgn_cal` | 66,086 | 2 wheels | 70,091 | 96 | +136.1 ps | +11.4 ps |
| `sgn_grant` | 76,625 | 1 port | 49,446 | 60 | +829.5 ps | +10.9 ps |
| `sgn_rpt` | 427,499 | 2 ports of 128 Alloc-IDs | 84,627 | 0 | +565.6 ps | +16.2 ps |

What each set keeps, and what stands above 30,000 cells:

- `sgn_sur` keeps the multiply, ceiling, rounding, minimum-grant and lane-sum stages of every lane,
  whose tree has the same three adder stages at two lanes. The candidate pick is one level deep
  instead of three, the Alloc-ID and ONU look-ups lose levels, and the visit records and the
  contender list are held in flops. The unit is still about 37,000 cells, because the records
  travel as whole Alloc-ID words through its queues.
- `sgn_ctx` keeps the bank's pipeline, forwarding and client arbiter whole. The response and
  flush paths that choose between banks have no choice left. The bank holds 64 Alloc-IDs and so 64
  held grants, because one bank of 512 with its 128 held grants came to 46,807 cells. The held-grant
  match keeps its compare and adder and loses one level of its OR tree.
- `sgn_cal` keeps the per-port node and slot-word banks whole, but only about 3,700 of its cells
  are per port. The placement (about 32,000 cells with its two slot words, forwarding caches and
  eight candidate slots), the commit, the walk and the insert queue serve every port, so no set of
  `rtl/sgn_pkg.sv` brings it under 30,000 cells without shortening those paths.
- `sgn_grant` keeps each stream and list buffer whole, and its ledger (about 35,000 cells) serves
  every port. A set of 64 Alloc-IDs and 128 ONUs made the ledger tables flops and came out larger
  (59,779 cells at one port). The flop front of the ledger is set in `sgn_grant_pkg`, outside the
  size sets.
- `sgn_rpt` is cut to two ports of 128 Alloc-IDs. Its bitmaps keep their 64-bit words and the
  find-first-set its word and summary stages, with two words behind the summary instead of eight.
  The fourteen bitmaps are then about 18,700 cells and the two input FIFOs 12,600, but the ingest
  pipeline, which serves every port, is 41,943, so the unit stays above 80,000 cells.

### Synthesis of the full design

`make synth` synthesizes the full design in parts and times the joined netlist. Each unit of
`sgn_top` (`SYN_UNITS` in `syn/flow.mk`) is synthesized on its own at full size from `syn/config.mk`
and the SDC, `SYN_JOBS` units at a time (2 by default). The top with its four joins is synthesized
with the units left as black boxes (`syn/unit_blackboxes.tcl`). Each unit netlist is renamed to the
module that the top instantiates, the netlists are joined, and `syn/timing.tcl` times the result
whole, so every path between units is timed. A unit is synthesized as the same module, with the
same kept hierarchy below it, as in a hierarchical synthesis of the whole, which keeps the unit
boundaries too. A part that has finished is not run again unless its sources change.

`make synth` has not completed on the landed design. In its first run `sgn_rpt` was held up by
its report buffer, which was written and read through a port and entry index, so synthesis built
selects over all 256 entries of 113 bits. Each entry now decodes its own write enable from one-hot
masks, and the held flags of an ingest query are read through its hit mask. In the second run,
on a machine loaded about four times over, `sgn_rpt` finished in 89 CPU-minutes with 588,643 cells
before buffering, 156,914 of them in the report buffer. ABC took 79 of those minutes, about 40 on
the flat buffer. The other parts and the joined timing were then stopped, so no path between units
has been timed. Each unit below was timed alone by `make synth-unit UNIT=<unit> SGN_SIZE=full`,
with the SDC's unit budget on its interface ports, on the design named in the last column.

| unit | standard cells | RAM macros | WC setup slack | BC hold slack | design |
| --- | ---: | ---: | ---: | ---: | --- |
| `sgn_rpt` | 588,643 (before buffering) | 0 | not timed | not timed | this release |
| `sgn_cal` | 243,965 | 160 | +300.6 ps | +11.4 ps | previous release |
| `sgn_ctx` | 213,512 | 160 | +204.9 ps | +3.4 ps | before the held grants |
| `sgn_sur` | 210,445 | 45 | +554.0 ps | +16.2 ps | previous release (slacks from before the held grants) |
| `sgn_grant` | 136,237 | 116 | +647.0 ps | +10.9 ps | previous release |
| `sgn_gtd` | 95,634 | 0 | +715.8 ps | +15.9 ps | previous release |
| `sgn_stat` | 35,842 | 112 | +280.6 ps | +16.2 ps | before the held grants |
| `sgn_regs` | 28,105 | 16 | +759.2 ps | +4.8 ps | before the held grants |
| `sgn_pred` | 17,238 | 4 | +317.0 ps | -0.6 ps | this release |
| `sgn_seq` | 13,694 | 0 | +463.4 ps | +15.9 ps | before the held grants |
| `sgn_act` | 5,146 | 0 | +1,015.8 ps | +30.3 ps | before the held grants |
| top and joins | 11,976 (with buffers) | 0 | not timed alone | not timed alone | before the held grants |

The RTL of `sgn_cal`, `sgn_sur`, `sgn_grant` and `sgn_gtd` is the same in this release as in the
previous one. Slacks are after buffering and resizing. The registered overflow pulse of the
calendar's insert queue took `sgn_cal` from -77.9 ps to +300.6 ps, and none of the five worst
paths of the unit runs through the 128-entry walked-node table (`u_due`, 100,344 cells) or, in
`sgn_grant`, through the ledger front. The full `sgn_ctx` with 128 held grants a bank was
synthesized but its timing step did not end. One bank timed alone (36,539 cells) has +168.2 ps at
WC, on the word RAM's read data through the held records and held grant into the modify stage,
with the input budget standing in for the macro's clock-to-output, and the 128-entry held-grant
match reaches the RAM's read enable with +357 ps.

`sgn_pred` misses BC hold by 0.6 ps from `note.entry` into the write data of its note RAM. The
data is now gated with the write, which keeps the demand pass's note bus off the macro pins between
writes and took the path from -7.9 ps. The macros' 50 ps hold at BC is longer than a flop's
clock-to-output, so a macro data pin needs a cell or a hold buffer in front of it, which the hold
repair of layout adds.

### Layout

Measured by `make pnr PNR_UNITS=<unit>` (clock 2,083 ps, WC and BC after routing), and for
`sgn_act` by `make power`:

| unit | size laid out | cells | area | utilisation | WC setup slack | BC hold slack | DRC | unrouted nets | power at WC |
| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: |
| `sgn_act` | full | 5,906 | 744.4 µm² | 17.3% | +658.6 ps | +0.5 ps | 0 | 0 | 0.771 mW (`surplus_saturation`) |
| `sgn_pred` | full | 16,910 and 4 RAM macros | 3,821.2 µm² | 30.8% | +100.4 ps | +2.7 ps | 0 | 0 | not measured |

`sgn_act` was laid out before the pin placement and the port delays described here. `sgn_pred`
had failed to route: only 931 of its 3,041 ports connect to logic, and the pin placer packed them
at the minimum pitch along two edges, 688 of them on one side. `syn/pins.tcl` now spreads the
connected pins evenly over all four edges before pin placement, and the unit routes with no
violation. The port delays of `syn/constraints.sdc` are taken from the clock pin of one of the
unit's flops, so that after clock tree synthesis the insertion delays of the unit and of its
neighbour cancel. Timed from the ideal clock, every input of `sgn_seq` missed hold after clock tree
synthesis, by up to 168 ps, and hold repair ran out of buffers. The `sgn_pred` figures come from a
run with these port delays and pin placement, before the RTL changes of the last two releases.

No other unit has completed a layout. The last attempts ran on a machine loaded three to six times
over, where the first iteration of detailed routing took 36 minutes for `sgn_seq` and over 100
minutes for `sgn_regs`. After global routing, on the design before this release:

| unit | cells | utilisation | WC setup slack | BC hold slack | where it stopped |
| --- | ---: | ---: | ---: | ---: | --- |
| `sgn_regs` | 32,299 and 16 RAM macros | 42.6% | +262.5 ps | +0.05 ps | detailed routing, first iteration at 90% with 6,754 violations, after 1 h 48 min at 10.3 GB |
| `sgn_seq` | 14,727 | 31.6% | +142.9 ps | +14.7 ps | detailed routing, second iteration at 60% with 1,861 violations |
| `sgn_act` | 5,939 | 16.0% | +665.9 ps | +44.3 ps | detailed routing, first iteration at 80% with 891 violations |

The first iteration of `sgn_seq` left 3,187 violations, 2,400 of them on M2, mostly end-of-line
spacing at cell pins rather than at its port pins on M4 and M5. `sgn_regs` has 4,723 ports for
4,744 pin slots on its 40% core, far past the three-quarters rule of `syn/config.mk`, so its next
attempt needs a larger core. `sgn_sur` and `sgn_ctx` at their layout sizes were synthesized but not
laid out.

### Gate-level run

`make gate` synthesizes the small build (`SGN_SMALL`: 2 ports, 4 Alloc-IDs per port, an 8-slot
wheel) from the same config and simulates the netlist with the platform's cell models (`*RVT*.v`
and `empty.v`). Three benches run on it:

- `dv/gate/tb_gate.sv` runs in Icarus with every flop starting at X. It holds reset for 16 cycles,
  reads `ID` in the first cycle after it, waits for `INIT_DONE`, and reads reset values and every
  context, request and statistics word, which the sweep clears. From the second cycle of reset on,
  the outputs that reset holds low must be 0. From the first cycle after reset on, every control
  output must hold no X or Z: ready and valid of every stream, `gnt_tlast` and `gnt_tuser` of both
  ports, the B and R channels and `irq`.
- `dv/gate/tb_gate_lists.sv` runs in Icarus from X too. It replays
  `dv/tests/cases/gate_stimulus.hex` and compares every beat of both grant streams with
  `dv/tests/cases/gate_lists.hex`, and every register read with the reference model. The
  handshake outputs must be known in every cycle. The stimulus runs 12 frames of 800 cycles per
  port with fixed, assured, non-assured, best-effort, predictive and non-reporting Alloc-IDs, a
  serial-number window, modifies, deactivations, a reactivation and a rejected staging command.
  `dv/gate/sgn_gate_gen.sv` writes both case files from the reference model alone
  (`make gate-cases`), and `make gate` fails when the committed files differ.
- `dv/gate/tb_gate_traffic.sv` is the class-based environment of `dv/tb` (framer, ONU traffic,
  reference model and scoreboard) with a test of its own for two ports of four Alloc-IDs: every
  service type, reports and usage records, a modify, a deactivation and a reactivation per port,
  list frames that wrap through 0, and a read-back of every word at the end. It runs on the netlist
  in Verilator from random initial state, because its frames are ten times as long as the replay's.
  The test library of `tb_top` does not elaborate at the small build, hence the separate top.

The two list benches also run on the RTL in Verilator with the checkers bound, so a mismatch on
the netlist alone points at synthesis. `make gate` fails when any run fails. Measured by
`make gate` on the design before this release's changes to `sgn_rpt` and `sgn_pred`, with the
traffic bench run by hand on the RTL:

| run | result |
| --- | --- |
| synthesis of the small build | 455,846 cells, no RAM macro |
| `tb_gate` on the netlist in Icarus | passes: every control output is known from the first cycle after reset, and every read matches |
| `tb_gate_lists` on the netlist in Icarus | passes: 82 beats of 24 lists and 254 register accesses in 12,316 cycles |
| `tb_gate_lists` on the RTL in Verilator | passes |
| `tb_gate_traffic` on the RTL in Verilator | passes on seeds 1 to 10 (seed 1: 160,725 cycles, 18 lists a port with 57 and 69 records, 259 register accesses) |
| `tb_gate_traffic` on the netlist in Verilator | not measured: Verilator had written no C++ for the flat netlist after 45 minutes at 4.6 GB and was stopped |

The earlier failure of `tb_gate_lists` on the netlist (`granted` bits [47:44] unknown) was
X-pessimism of the statistics merge, fed by a register that no event had loaded. The init sweep
now clears the merge registers, and the netlist reads every statistics word as the model expects.

## Known issues

- The SRAM activity target is met in the first mix and missed in the second, after the second design of the access pattern: `activity_fixed8` takes 437.7 accesses per port frame against an allowance of 404.6 and is listed as a known failure. The fixed pass now serves non-reporting Alloc-IDs from their walked SImax node and holds their grants in the word bank, which took the figure from 510.8 to 437.7, but each fixed service still costs its usage record (a demand visit or a read-modify-write of the word, 2), its node read by the walk and its re-insert (2), and shares of the slot words and list buffers. The per-event budget of the plan gives about 400 for this mix, so the organisation has no margin left in it. Grants that wait longer than the 128 entries of a bank can hold, and walked nodes that find the shared table full, fall back to word accesses.
- `make synth` has not completed, so the design has no WC setup or BC hold figure as a whole. It synthesizes each unit alone and times the joined netlist, but `sgn_rpt` takes 89 CPU-minutes (2 h 22 min on a loaded machine), 79 of them in ABC and about 40 on its flat report buffer (`u_held`), and the joined timing has not run. Mapping the buffer as one module per port, as the bitmaps are, is the next step. Timed alone at full size against the unit budget, `sgn_pred` misses BC hold by 0.6 ps at the data pins of its note RAM, whose 50 ps hold at BC is longer than any flop's clock-to-output, so the path needs the hold buffers of layout. `sgn_rpt` and `sgn_ctx` have no full-size timing figure of this design.
- Layout is complete for `sgn_pred` only, and for `sgn_act` before the current pin placement and port delays (`make pnr`). `sgn_seq`, `sgn_regs` and `sgn_act` stopped in detailed routing with violations left (best figures in the layout section), `sgn_ctx` and `sgn_sur` at their layout sizes have not been laid out, and `sgn_rpt` (84,627 cells at two ports of 128 Alloc-IDs), `sgn_cal` (70,091 at two wheels) and `sgn_grant` (49,446 at one port) are dominated by logic that serves every port, so no reduced size brings them near the 30,000 cells that route in about an hour.
- Power has been read for `sgn_act` alone, from `surplus_saturation` (`make power`).
- The class-based traffic bench of `make gate` has not run on the netlist: Verilator had not compiled the 455,846-cell flat netlist after 45 minutes, so the netlist is checked only by the Icarus replay of directed stimulus, whose frames are 800 cycles long because Icarus runs the netlist at 7 to 16 cycles a second. The test library of `tb_top` does not elaborate at the small build (the window tests fill tables sized by the port count with eight entries), so the traffic bench has a top of its own.
- `make long` has no result on the landed design. On a machine loaded three to five times over, both seeds of `surplus_random` reached the 7,200 s wall-clock limit of the target after about 35 CPU-minutes, and runs without the limit had not reached frame 1,000 after 50 CPU-minutes, so a seed needs more than 72 CPU-minutes. Its last result, on the design before the report buffer, the walked-node table and the larger ledger front, passed both seeds with 0 SImax misses.
- A reporting fixed Alloc-ID is served from its word in every fixed pass, because it can keep a `request` from before a modify that the pass must lower.
- `ERR_BUDGET` is flagged under the admission rule of the specification too: `fixed_guarantee` counts 546 over-budget placements at 90% admitted load with no SImax miss. The guarantee is stated for a port with no such placement, so the guarantee tests run outside it and pass.
- The ledger front of 96 slots comes from the largest list of one seed of `activity_fixed8` (77 records). A larger list goes back to the ledger RAMs, correctly but at a cost in accesses.
- The formal proofs are bounded below the depth the requirements set, two turns of the wheel (63 cycles at the small build). The calendar proof reaches depth 40, the burst-builder proofs 22 for no overlap, 40 for one burst per ONU but 14 for capacity, which covers lists of one record, and the SImax service chain is proved link by link to the first job of each harness (`doc/formal.rst`). Only the ledger's accounting is proved by induction. PDR and k-induction did not close the calendar or seal proofs, and lemmas tying the seal's records to the ledger's charges did not take the capacity proof past 14 cycles. A third attempt with other engines (`abc bmc3` with other SAT solvers, `abc pdr`, `btor btormc`, k-induction) and a cut of the seal proofs' cone moved no depth: each step of the calendar proof costs about 1.35 times the one before, and the 15th step of the capacity proof had not ended after 12.6 processor-minutes. Closing them needs invariants over the queues, RAM lists and ledger forwarding that have not been written. `make formal` took 35 minutes of wall time with two tasks at a time on a loaded machine; its tasks use 1,752 s of processor time, about 15 minutes at two tasks at a time on idle processors, which is the stage's whole share of the half hour. The same properties run at full size as concurrent assertions in every top-level test.
- The in-flight FIFOs of `sgn_gtd` and `sgn_pred` rely on the context join's bound on accesses in flight and take no backpressure. Their FIFO checkers would catch an overflow.
- The surplus cost rule keeps the burst overhead of an ONU with several contenders in the ceiling search even when its first contender's share drops, so the search never budgets below what the ledger charges. When every contender of such an ONU drops, the reserved overhead goes to the leftover pass in round-robin order rather than by weight.
- The layout size sets of `rtl/sgn_pkg.sv` repeat every size parameter in each set.
- Nothing at the ports shows whether a fixed-pass grant was held, fell back to a read-modify-write for a full bank or a crowded entry, or was flushed, so `held_grant_reads`, `held_grant_commits` and `held_grant_reset` reach those cases by their traffic alone, and no cover point counts them. The tests have not been run against a planted fault.
- The bank checker's `write_read_after_hold` records which clients read a held entry since its last hold, not which copy of the word a write carries, and `close_after_writes` samples the port's pending writes when a record closes its report-buffer entry, not when the access reaches the bank.
- `sgn_regs` has 4,723 ports for 4,744 pin slots on the 40% core of `syn/config.mk`, and its layout stopped in detailed routing with violations. Its next layout needs a larger core.
- The specification bounds the shadow FIFO of a port by its 16 entries, but not how long after a tick its commits drain it. With eight ports ticking within 280 cycles, staging commands about 600 cycles after a tick were refused for a full FIFO, so `held_grant_walks` stages its modifies later.
- Continuous integration misses its half-hour aim after two attempts. The `.ci/run` of this release ran in a fresh clone with an empty HOME while synthesis, layout, gate-level and long runs loaded the machine three to five times over. Its coverage builds took 47 minutes, and an hour after its start it had passed lint and elaboration, the finished proof tasks and 19 tests with no failure, so it has no final result or time. The run before it took 52 minutes of wall time and 312 CPU-minutes with 8 jobs, most of it in the coverage builds of the regression and the mutant stage.

## Release

Release 1.0 has not been declared. Between main and the release stand the activity target of the
second mix, a `make synth` that completes and meets timing at both corners, layout of every unit
with `make pnr`, the traffic bench of `make gate` on the netlist, `make long` on the landed
design, and proofs at the depth the requirements set.
