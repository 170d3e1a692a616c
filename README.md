# Seginus-DBA

Seginus-DBA is the upstream dynamic bandwidth assignment engine of an eight-port 10-Gb/s TDM-PON OLT
line card. Once per 125 µs frame and per port it turns the service contracts, queue reports and
burst usage of 4,096 Alloc-IDs into a grant list of up to 512 allocations, which the port's framer
encodes into the bandwidth map. The eight ports tick on their own, so their frames are staggered,
and they share one set of scheduling engines that run one job at a time from each port's report
cutoff. The block runs on one 480 MHz clock and targets ASAP7. The ports and registers are
specified in the *Seginus-DBA interface specification*.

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

The passes of a job run one after another, and four joins (`sgn_ctx_mux`, `sgn_insert_mux`,
`sgn_bitmap_mux` and `sgn_alloc_mux`) put them on one context port, insert channel, bitmap channel
and ledger channel. No combinational path runs through a join. Some units still answer a request
in the cycle it arrives, so a path from one unit's flop can run through another unit into a third
(a request of the context join through the arbitration of `sgn_ctx` to its ready). The SDC gives
each side of a unit or partition boundary half the period, so such a path fails the timing of the
unit it runs through, and the known issues list those that remain.

## Features

- Eight ports end to end, with per-port cutoffs and deadlines, jobs in cutoff order, and errors for
  tick jumps, overruns, skipped jobs, late lists and cutoffs spaced too closely.
- Context writes staged per port and committed at a named list frame, and indirect reads.
- Calendar wheels of 1,024 slots per port, with SImax and SImin events in linked lists,
  flexible-interval placement with booking, SImax-miss counting and catch-up walks.
- Report and usage ingest with a 32-entry report buffer per port, reports reduced by outstanding
  bytes, and empty-queue inference from full or short bursts of non-reporting Alloc-IDs.
- Guaranteed phase with deadline events first, non-reporting fixed grants served from the walked
  SImax node, and a demand pass that validates assured grants by reports.
- Serial-number and ranging quiet windows placed after the fixed grants.
- Predictive colorless grants, made only while the companion is active on the same ONU.
- Surplus in two tiers under SImin policing, water-filled under overload by a ceiling bisection
  read eight lanes per cycle, with a leftover pass in round-robin order.
- Burst builder with one overhead per ONU burst, start bytes and two list buffers per port.
- 48-bit byte counters and SImax-miss counters per Alloc-ID, error counters and the interrupt.
- Memories shaped for activity behind wrappers mapped onto ASAP7 macros, and a clock gate on each
  engine.

## Folders

| folder | contents |
| --- | --- |
| `rtl/`, `rtl/if/` | the design, one module per file, listed in `rtl/sgn.f`, and the interfaces between units |
| `dv/tb/` | the class-based top-level testbench, reference model and scoreboard |
| `dv/unit/` | testbenches of `sgn_ctx`, `sgn_cal`, `sgn_stat`, `sgn_grant`, `sgn_rpt`, `sgn_sur`, `sgn_act`, `sgn_pred` and `sgn_gtd`, and their shared code in `common/` |
| `dv/checkers/` | bound checker modules with the concurrent assertions and the test plan's cover points |
| `dv/formal/` | SymbiYosys harnesses at the small build |
| `dv/gate/` | gate-level benches of the small build and the generator of their cases |
| `dv/coverage/` | coverage exclusions and shortfalls, each with its reason |
| `dv/tests/` | the regression lists, the known failures and the gate-level cases (`cases/`) |
| `dv/mutants/` | the table of one-line RTL faults |
| `doc/` | the interface specification, design review, test plan, formal proofs and implementation notes |
| `sw/` | the C register header |
| `syn/` | elaboration, synthesis and layout set-up for ASAP7 |

## Building and testing

The tools are Verilator 5.052 with `verilator_coverage`, slang, Yosys with `read_slang`,
SymbiYosys and GNU make. Synthesis, layout and the gate-level benches also need the OpenROAD flow
scripts (`FLOW_HOME`) and Icarus Verilog, and run outside continuous integration. Continuous
integration runs `.ci/run`, which calls the test command under one make with a job per processor:

```
make lint test elab coverage formal mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full-size build and the small build (`SGN_SMALL`: 2 ports of 4 Alloc-IDs, an 8-slot wheel) |
| `make test` | runs `dv/tests/regress.txt` with assertions on, from random initial state on fixed seeds, on coverage builds except the rows marked `plain`, and a test in `dv/tests/known_failures.txt` does not fail the run |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net, or on a path from a unit or partition input straight to an output that `syn/through_paths.txt` does not list |
| `make coverage` | checks every RTL file against 90% of lines and branches, at the top level or in its unit testbench, and the test plan's cover points |
| `make formal` | runs the proofs of `dv/formal/` at the small build, `FORMAL_JOBS` tasks at a time |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its tests until one kills it |
| `make long` | runs the full-length measurements of `dv/tests/regress_long.txt`: 2,000 frames of `surplus_random` on seeds 1 and 2 and of `fixed_guarantee` and `ingest_guarantee` on seed 1, and 1,000 frames of `surplus_fairness` |
| `make synth` | synthesizes every unit and the top apart at full size, joins the netlists and times them at WC and BC |
| `make synth-unit UNIT=<unit>` | synthesizes and times one unit, with half the period on each side of its interface ports |
| `make synth-join` | joins the netlists of the last `make synth` and times them again at WC and BC |
| `make pnr` | lays out each unit of `PNR_UNITS` with the OpenROAD flow and prints the layout table |
| `make power` | reads the activity of `surplus_saturation` into the power report of each unit laid out at full size |
| `make gate` | synthesizes the small build and runs the gate-level benches on the netlist and the RTL |

`BUILD` names the build folder and `JOBS` the number of tests run at once. A single test runs best
on the plain build (`make build/tb/Vtb_top`, then `build/tb/Vtb_top +TEST=frame_wrap +SEED=1`).

## Measured results

Targets are the requirements' figures. `make test` figures are from the regression of the current
design. `make long` ran on `a389285`, whose RTL is the current design's.

| quantity | measured | target | measured by |
| --- | --- | --- | --- |
| cutoff to seal, 512 reporting Alloc-IDs and 512 records on each of 8 ports, worst job | 3,035 cycles | 3,750 cycles | `make test`, `surplus_headroom` |
| cutoff to seal, 512 non-assured Alloc-IDs all granted surplus under SImin 2 to 9 | 3,726 cycles | 3,750 cycles | `make test`, `headroom_simin` |
| cutoff to seal, 512 due fixed Alloc-IDs on one port | 1,589 cycles | 3,750 cycles | `make test`, `fixed_512` |
| surplus phase of 512 contenders, worst job over seeds 1 and 2 | 1,953 cycles | 2,000 cycles (its budget within the 3,750) | `make test`, `tb_sur` |
| unassigned bytes per saturated list, 200 frames | worst 28, mean 5.9 | below 288 (one burst overhead plus the minimum grant) | `make test`, `surplus_saturation` |
| surplus spread of 64 equal-weight best-effort Alloc-IDs, 1,000 frames | 0.003% | within 1% | `make long`, `surplus_fairness` |
| SImax misses and over-budget placements, 2,001 frames of fixed load admitted at 90% by the specification's rule | 0 and 0 | 0 misses | `make long`, `fixed_guarantee` (200 frames in `make test`) |
| SImax misses and over-budget placements, 2,020 lists of reporting and fixed load admitted at 90% by the rule | 0 and 0 | 0 misses | `make long`, `ingest_guarantee` (200 frames in `make test`) |
| SImax misses, every phase on 8 ports at 90% admitted load with surplus, 2,000 frames on seeds 1 and 2 | 0 | 0 over 2,000 frames | `make long`, `surplus_random` (100 frames in `make test`) |
| SImax misses, due events of one list at twice `CAPACITY` with the urgent ones fitting | 0 on seeds 1 and 2 | 0 | `make test`, `deadline_first` |
| SRAM accesses, 5% reporting, fixed SImax 16 to 512, 64 port frames | 5,095 (79.6 per port frame) | below 10,544 | `make test`, `activity_sparse` |
| SRAM accesses, 5% reporting, every fixed SImax at 8, 64 port frames, `LOOP_DELAY` 4 | 23,191 (362.4 per port frame) | below 25,892 | `make test`, `activity_fixed8` seed 1 |
| the same at `LOOP_DELAY` 2, at `LOOP_DELAY` 8, and at `CUTOFF` 30,000 (half the frame) | 359.3, 359.1 and 363.3 per port frame | below 400.4, 403.2 and 404.2 | `make test`, `activity_fixed8` seeds 2 to 4 |
| engine clock enables off | 97.6% (`u_grant`) to 100% (`u_stat`) | at least 85% | `make test`, `activity_sparse` |
| line and branch coverage per RTL file, default arms excluded between `coverage_off` and `coverage_on` | 90% or more, lowest `sgn_regs_shadow.sv` at 92.1% of branches | 90% | `make coverage` in `.ci/run` on `b5462dd` |
| continuous integration on 2 processors (`taskset -c 0,1`, fresh clone, empty HOME) | 69.7 min, 139 processor-minutes, on `b5462dd` | within 90 minutes | `.ci/run` |
| continuous integration on 8 processors | 29.6 min, 232 processor-minutes, before the regression's runs were shortened | half an hour (aim) | `.ci/run` |

The *Implementation notes* (Activity) break the SRAM accesses down by RAM and by cause.

`make formal` proves these properties at the small build (2 ports of 4 Alloc-IDs, an 8-slot wheel,
all 1,024 ONU-IDs).
The seal's and the ledger's close by k-induction, the seal taken alone with the ledger's answers
as free inputs under its proved invariants. The others are bounded in cycles from reset, short of
the 63 cycles of one turn of the wheel plus `SI_MAX`. The *Formal proofs* note says what each depth
reaches.

| property | depth | result | processor time |
| --- | --- | --- | ---: |
| `seal_no_overlap`, `seal_within_capacity`, `seal_burst_per_onu` | unbounded | pass | 64 s |
| `ledger_room` | unbounded | pass | 3 s |
| `cal_due_once`, `cal_due_in_time` | 40 | pass | 133 s |
| calendar list invariants (links agree, every linked node reached from its slot's head, one place per event) | 32 | pass | 349 s |
| `service_urgent_first`, `service_urgent_sized`, `service_urgent_outcome`, `service_due_settled`, `service_access_order` | 22 | pass | 216 s |
| `service_grant_fits` | 8 | pass | 16 s |
| `service_grant_listed` | 24 | pass | 75 s |

Synthesis gives the cells of each unit's part of `make synth` on `e0b8413`, before buffering. The
slacks of a unit are those of `make synth-unit UNIT=<unit> SGN_SIZE=full`, the unit timed alone
after buffering and resizing with half the period on each side of its interface ports, unless the
last column says they were measured with 30% of the period outside each port. The last column names
the commit of those slacks, or says current where the unit's RTL has not changed since. The joined
netlist is timed whole by `make synth`, with the top's own port delays and no budget at the cuts,
before buffering and resizing.

| unit | standard cells | RAM macros | WC setup slack | BC hold slack | design |
| --- | ---: | ---: | ---: | ---: | --- |
| `sgn_rpt` | 739,817 | 0 | not timed alone | not timed alone | current |
| `sgn_cal` | 291,837 | 288 | -276.5 ps (`inserts_held` to `walk.ready`, through the unit), +304.5 ps between its own flops | +6.5 ps | `e0b8413`, before its handshakes were registered, `make synth-unit UNIT=sgn_cal` at its layout size (250,359 cells and 136 macros) |
| `sgn_ctx` | 218,569 | 160 | +132.7 ps | +15.9 ps | current, `make synth-unit UNIT=sgn_ctx` at its layout size |
| `sgn_sur` | 210,534 | 45 | +554.0 ps | +16.2 ps | `1b3fb5c`, before the colorless look-up was registered, with 30% outside each port |
| `sgn_grant` | 136,237 | 116 | +647.0 ps | +10.9 ps | current, with 30% outside each port |
| `sgn_gtd` | 103,935 | 0 | +7.3 ps | +15.9 ps | current |
| `sgn_stat` | 35,332 | 112 | +342.9 ps | +16.1 ps | current |
| `sgn_regs` | 27,909 | 16 | +326.2 ps | +15.9 ps | current |
| `sgn_pred` | 17,328 | 4 | +331.8 ps | -0.6 ps | current |
| `sgn_seq` | 16,052 | 0 | +58.8 ps | +15.9 ps | current |
| `sgn_act` | 5,146 | 0 | +599.2 ps | +30.3 ps | current |
| top and joins | 12,208 | 0 | not timed alone | not timed alone | |
| joined netlist | 1,814,228 | 741 | -7.1 ps (an indirect-space flop of `sgn_regs` through the request arbiter of `sgn_ctx` and the ingest of `sgn_rpt` into the count of a take FIFO, depth 49) | -2.3 ps (a word flop of a `sgn_cal` bank straight into its word RAM) | `e0b8413`, `make synth`, 60 processor-minutes for the parts and 5 for the joined timing |

Layout by `make pnr PNR_UNITS=<unit>` at 2,083 ps, WC and BC after routing, and power by
`make power` from `surplus_saturation`. A layout that stopped gives its figures after global
routing and the violations where detailed routing stopped. The design column reads as above.

| unit | size | cells | area | utilisation | WC setup slack | BC hold slack | DRC | unrouted nets | power at WC | design |
| --- | --- | ---: | ---: | ---: | ---: | ---: | --- | ---: | ---: | --- |
| `sgn_act` | full | 5,210 | 693.6 µm² | 16.1% | +404.1 ps | +50.2 ps | 0 | 0 | not measured (1.070 mW at the flow's default activity) | current |
| `sgn_pred` | full | 16,908 and 4 macros | 3,822.3 µm² | 30.8% | +167.1 ps | +12.2 ps | 0 | 0 | not measured | `78c4cb9`, hold repaired to 20 ps |
| `sgn_seq` | full | 15,462 | 2,041.1 µm² | 31.6% | -267.7 ps (`ingest.busy` to `tick.commit_valid`, through the unit) | +21.6 ps | 0 | 0 | not measured | `e0b8413`, before `tick.commit_valid` was registered |
| `sgn_regs` | full | 29,979 and 16 macros | | 21.7% | +169.7 ps | +14.0 ps | 1,447 after the second iteration, still routing | | not measured | `a4c97c3`, before the address hit of `sgn_stat` was registered, 20% core with fenced macros |
| `sgn_stat` | full | 43,040 and 112 macros | | 51.9% | +19.8 ps | +20.3 ps | stopped at 30% of the first iteration with 2,599, the router at 15.4 GB | | not measured | `76fab8d`, macros in columns on a 50% core |

`sgn_act`, `sgn_pred` and `sgn_seq` were laid out with half the period on each side of their
ports, as was the last attempt at `sgn_stat`. `sgn_regs` was laid out with 30% of the period
outside each port, which left 1.4 periods to a path across a unit boundary, so its slacks do not
bound such paths. No other unit or partition has been laid out. The *Implementation notes* give
the size set of each large unit, its partitions and its synthesis at that size, with the synthesis,
layout and gate-level flows.

## Known issues

- Paths that run from a partition input straight to an output remain in partitions of `sgn_cal`, `sgn_grant`, `sgn_gtd` and `sgn_rpt` (`syn/through_paths.txt`, *Implementation notes*, Cuts), so those partitions fail WC setup under the cut budget until each path is registered on one side.
- The joined netlist of `make synth` is timed before buffering and resizing only, because OpenROAD held 10 GB of it before timing. It misses WC setup by 7.1 ps on a path from `sgn_regs` through the listed through-paths of `sgn_ctx` and of the ingest of `sgn_rpt`, and BC hold by 2.3 ps into a word RAM of `sgn_cal`, whose 50 ps macro hold the hold repair of layout must cover. `sgn_rpt` has not been timed alone, and `sgn_ctx` has no full-size timing of the current RTL alone.
- The partitions of `sgn_rpt` have 45,957 to 59,549 cells at its layout size (`make partitions PNR_UNITS=sgn_rpt`), above the 30,000 that route in about an hour, because the take stage now stays in `u_ingest` and the report buffer alone has 45,957.
- Under the cut budget, layout passes for `sgn_act` and `sgn_pred` only. `sgn_seq` missed WC setup by 267.7 ps at `e0b8413` on its path from `ingest.busy` to `tick.commit_valid`, which the current RTL registers, and has not been laid out since. `sgn_regs` was still in detailed routing on its 20% core (1,447 violations after two iterations) when it was last laid out, with 30% outside each port, after its 40% core stopped with 6,754.
- `sgn_stat` has no layout after three attempts. On a 40% core one buffer found no site in its macro array, on a 30% core detailed routing ran out of the machine's memory at 21 GB at 40% of its first iteration, and on a 50% core with its macros in columns it held 15.4 GB at 30% of the first iteration (2,599 violations) and was stopped to leave the memory to another layout (`make pnr`). Its 47,582 nets include 2,862 hold buffers behind a clock skew of 496 ps across the macro array. Its error registers (`u_err`, 15,918 cells) are now a partition of their own, and neither `sgn_stat_err` nor `sgn_stat_rest` has been laid out.
- `sgn_ctx` has no layout, because its 30% core left 417 µm of edge for 4,971 connected pins that need 597 µm, and its 15% core with fenced macros has not been run to the end.
- `sgn_rpt`, `sgn_cal`, `sgn_grant`, `sgn_sur` and the partitions of `sgn_gtd` have not been laid out, and the walked-node table of `sgn_cal` alone has 137,496 cells, past what one partition routes.
- Power has been read for `sgn_act` alone, because `make power` needs a unit laid out at full size.
- The traffic bench of `make gate` has not run on the netlist, because Verilator wrote no C++ for the flat netlist in 45 minutes, and it has a top of its own because the test library of `tb_top` does not elaborate at the small build.
- A slot whose 512 SImax and 512 SImin events all fire walks in 2,053 cycles (`tb_cal`), longer than the 1,875-cycle walk lead, so such a job starts up to 178 cycles after its cutoff.
- A relink of an SImin event costs 6 cycles where the specification's walk bound counts 4, so a slot of 512 relinked events would walk in about 3,088 cycles, found by reading the walk and not run.
- The proofs but the seal's and the ledger's are bounded below the 63 cycles of one turn of the wheel plus `SI_MAX` (calendar 40 and 32, service chain 22, which covers the first job only), because their k-induction did not close within the stage's time.
- The guarantee holds only under the admission rule of the specification, so `SI_MAX` below 3 or `RANGE` below 2 relies on `ERR_BUDGET` staying 0, and no guarantee test uses them.
- `GTD_BUDGET` resets to 139,968, 90% of the reset `CAPACITY`, below the rule's `CAPACITY` less the window sizes, so software must write it to admit the full load.
- The guarantee tests run with both quiet windows at 0, so the windows' share of the admission rule is not exercised at 90% load.
- An activation of an active Alloc-ID restarts its SImax window, and the guarantee tests print the gap across it rather than check it.
- `surplus_random` admits its contracts at 90% of `CAPACITY` without the specification's rule, so it counts over-budget placements (up to 2,254 on one port in 2,000 frames of `make long`) and its zero misses lie outside the guarantee.
- The walked-node table holds the SImax events of two neighbouring lists up to 160 between them, and beyond that a fill falls back to a word access, which the activity tests count.
- `node_bytes_stat_windows`, `node_bytes_commit_windows` and `node_bytes_reset_windows` walk more nodes than the walked-node table holds, so they mostly meet node bytes in the node RAM, and `node_bytes_matrix` reaches each place by its timing.
- A reporting fixed Alloc-ID is served from its word in every fixed pass, because it can keep a request from before a modify that the pass must lower.
- The ledger front of 96 slots is sized from the largest list of one seed of `activity_fixed8` (77 records), so a larger list goes to the ledger RAMs at a cost in accesses.
- The in-flight FIFOs of `sgn_gtd` and `sgn_pred` take no backpressure, because they rely on the context join's bound on accesses in flight (their checkers catch an overflow).
- When every contender of an ONU drops out of the water-fill, its reserved overhead goes to the leftover pass in round-robin order rather than by weight, because the ceiling search keeps it.
- The layout size sets of `rtl/sgn_pkg.sv` repeat every size parameter, so a new parameter must be added to each set.
- The reference model applies a record taken between a tick and the start of its commit after the commit, where the specification applies it before, which changes only a record of an Alloc-ID that the commit changes, and the tests allow the `ERR_DROPPED` count that follows.
- A burst of records just before a cutoff delays the job's launch by the time the port's FIFO takes to drain, which neither headroom test measures (`headroom_simin` seals at 3,726 of 3,750 cycles with no record near its cutoffs).
- The seal proof draws ONU-IDs from 0 to 15 and 512 to 527 only, because with every 10-bit ONU-ID free its induction did not close in seven minutes.
- The water-fill lanes of `sgn_sur_fill` load their line and lane mask in every cycle, so a cycle without a read carries lanes never written, which made the `u_sur` request unknown in one netlist replay of `tb_gate_lists` before the last merge and can come back.
- The SImax checker (`sgn_formal_service_chk`) holds no Alloc-ID to `SI_MAX` while its port is outside the guarantee, so the rule that a miss needs urgent events that do not fit `CAPACITY` together is checked in `budget_overbook`, `deadline_first` and `surplus_random` only through the model's miss counts.
- The report buffer's checker samples a proxy at entry close (writes pending for the port) rather than the word a write carries at the bank.

## Release

Release 1.0 has not been declared. A release has every feature of the requirements and no known
data corruption or hang. These items stand between main and the release:

- the joined netlist of `make synth` meeting WC setup, which it misses by 7.1 ps before buffering,
- every path from a unit or partition input straight to an output registered, so that each meets the cut budget,
- `make pnr` of every unit, or of every partition of a unit too large to lay out whole,
- the proofs but the seal's and the ledger's, which stay below one turn of the wheel plus `SI_MAX`.

Met on the current design: the fixed-service accesses with no held state that grows with the loop
delay or the cutoff, with `activity_fixed8` within its allowance at every loop delay and cutoff of
the regression, `make long` passing, and `.ci/run` within 90 minutes on two processors.
