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
and ledger channel. No combinational path runs through a join, nor from an input of a unit to one
of its outputs. `make elab` checks this for every unit and for every partition that `make pnr` lays
out alone, and fails on a path that `syn/through_paths.txt` does not list. The SDC gives each side
of a unit or partition boundary half the period, so the two sides of every cut add up to one period.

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
| `make long` | runs the full-length measurements of `dv/tests/regress_long.txt`: 2,000 frames of `surplus_random` on seeds 1 and 2 and of `fixed_guarantee` and `ingest_guarantee` on seed 1, 1,000 frames of `surplus_fairness`, and `headroom_late_ports` |
| `make synth` | synthesizes every unit and the top apart at full size, buffers each unit, joins the netlists and times them at WC and BC |
| `make synth-unit UNIT=<unit>` | synthesizes and times one unit, with half the period on each side of its interface ports |
| `make synth-join` | joins the netlists of the last `make synth` and times them again at WC and BC |
| `make pnr` | lays out each unit of `PNR_UNITS` with the OpenROAD flow and prints the layout table |
| `make power` | reads the activity of `surplus_saturation` into the power report of each unit laid out at full size |
| `make gate` | synthesizes the small build and runs the gate-level benches on the netlist and the RTL |

`BUILD` names the build folder and `JOBS` the number of tests run at once. A single test runs best
on the plain build (`make build/tb/Vtb_top`, then `build/tb/Vtb_top +TEST=frame_wrap +SEED=1`).

## Measured results

Targets are the requirements' figures. `make test` figures are from the regression of `.ci/run` on
`5f6b0af`, and `make long` ran on the same commit. The headroom and activity tests, `surplus_headroom`
included, and `headroom_late_ports` were run again on the current design, whose calendar links an
insert every second cycle, and their rows give those runs. The other rows predate that change and the sequencer's mend of its
split of work behind a queued job.

| quantity | measured | target | measured by |
| --- | --- | --- | --- |
| cutoff to seal, 512 reporting Alloc-IDs and 512 records on each of 8 ports, worst job | 2,696 cycles | 3,750 cycles | `make test`, `surplus_headroom` |
| cutoff to seal, 512 non-assured Alloc-IDs all granted surplus under SImin 2 to 9 | 3,208 cycles | 3,750 cycles | `make test`, `headroom_simin` |
| the same with 32 reports taken from 39 to 8 cycles before the cutoff | 3,249 cycles | 3,750 cycles | `make test`, `headroom_late` |
| the same with the last report taken in the cycle before the cutoff and the input FIFO full there | 3,269 cycles | 3,750 cycles | `make test`, `headroom_late_full` |
| the same load on each of 8 ports, every report early, cutoffs 3,750 cycles apart, in 30,000-cycle frames | 3,208 cycles | 3,750 cycles | `make test`, `headroom_ports` |
| the same in 60,000-cycle frames | 3,208 cycles | 3,750 cycles | `make test`, `headroom_ports_rated` |
| the same in 30,000-cycle frames with port 0's late reports as in `headroom_late_full` and the other ports' records 400 cycles before its cutoff | 3,257 cycles | 3,750 cycles | `make long`, `headroom_late_ports` |
| cutoff to seal, 512 due fixed Alloc-IDs on one port | 1,587 cycles | 3,750 cycles | `make test`, `fixed_512` |
| surplus phase of 512 contenders, worst job over seeds 1 and 2 | 1,953 cycles | 2,000 cycles (its budget within the 3,750) | `make test`, `tb_sur` |
| unassigned bytes per saturated list, 200 frames | worst 28, mean 5.9 | below 288 (one burst overhead plus the minimum grant) | `make test`, `surplus_saturation` |
| surplus spread of 64 equal-weight best-effort Alloc-IDs, 1,000 frames | 0.003% | within 1% | `make long`, `surplus_fairness` |
| SImax misses and over-budget placements, 2,001 frames of fixed load admitted at 90% by the specification's rule | 0 and 0 | 0 misses | `make long`, `fixed_guarantee` (200 frames in `make test`) |
| SImax misses and over-budget placements, 2,020 lists of reporting and fixed load admitted at 90% by the rule | 0 and 0 | 0 misses | `make long`, `ingest_guarantee` (200 frames in `make test`) |
| SImax misses, every phase on 8 ports at 90% admitted load with surplus, 2,000 frames on seeds 1 and 2 | 0 | 0 over 2,000 frames | `make long`, `surplus_random` (100 frames in `make test`) |
| SImax misses, due events of one list at twice `CAPACITY` with the urgent ones fitting | 0 on seeds 1 and 2 | 0 | `make test`, `deadline_first` |
| SRAM accesses, 5% reporting, fixed SImax 16 to 512, 64 port frames | 4,994 (78.0 per port frame) | below 10,544 | `make test`, `activity_sparse` |
| SRAM accesses, 5% reporting, every fixed SImax at 8, 64 port frames, `LOOP_DELAY` 4 | 22,944 (358.5 per port frame) | below 25,892 | `make test`, `activity_fixed8` seed 1 |
| the same at `LOOP_DELAY` 2, at `LOOP_DELAY` 8, and at `CUTOFF` 30,000 (half the frame) | 355.7, 355.5 and 359.8 per port frame | below 400.4, 403.2 and 404.2 | `make test`, `activity_fixed8` seeds 2 to 4 |
| engine clock enables off | 97.7% (`u_grant`) to 100% (`u_stat`) | at least 85% | `make test`, `activity_sparse` |
| line and branch coverage per RTL file, default arms excluded between `coverage_off` and `coverage_on` | 90% or more, lowest `sgn_regs_shadow.sv` at 90.5% of branches | 90% | `make coverage` in `.ci/run` on `08dd3fc` |
| continuous integration on 2 processors (`taskset -c 0,1`, fresh clone, empty HOME) | 84.4 min, 168 processor-minutes, on `eafbfb4` | within 90 minutes | `.ci/run` |
| continuous integration on 8 processors | 29.6 min, 232 processor-minutes, before the regression's runs were shortened | half an hour (aim) | `.ci/run` |

The *Implementation notes* (Activity) break the SRAM accesses down by RAM.

`make formal` proves these properties at the small build (2 ports of 4 Alloc-IDs, an 8-slot wheel,
all 1,024 ONU-IDs).
The seal's and the ledger's close by k-induction, the seal taken alone with the ledger's answers
as free inputs under its proved invariants, and so do those of the calendar's walk, insert queue,
RAM banks, placement choice, commit sequencer, mode, walked-node table and walk positions, each
taken alone. The others are bounded in cycles from reset, short of
the 63 cycles of one turn of the wheel plus `SI_MAX`. The *Formal proofs* note says what each depth
reaches. The processor times are from `.ci/run` on `08dd3fc`, and those of the walked-node table
and the walk positions from `scripts/formal.sh` run on their own.

| property | depth | result | processor time |
| --- | --- | --- | ---: |
| `seal_no_overlap`, `seal_within_capacity`, `seal_burst_per_onu` | unbounded | pass | 25 s |
| `ledger_room` | unbounded | pass | 2 s |
| calendar walk (slots in order and in bounded time, every listed node marked due once, other lists kept) | unbounded | pass | 6 s |
| calendar insert queue (every insert leaves once, in order and unchanged, pending until retired) | unbounded | pass | 24 s |
| calendar placement (every SImax insert in a slot of its window, by its deadline, with the stamp of that walk; retires in pop order) | unbounded | pass | 2 s |
| calendar commit sequencer (a removed event leaves its list, every other list kept whole; placement operation held, done with the placement idle) | unbounded | pass | 58 s |
| calendar mode (sweep once, one engine at the banks at a time, no start while an insert is pending, no walk beside a placement or commit) | unbounded | pass | 2 s |
| calendar RAM bank (every read answers the last write) | unbounded | pass | 3 s |
| calendar walked-node table (one entry per Alloc-ID, each the node of its last accepted fill; takes, forgets and drops remove; answers in one and two cycles) | unbounded | pass | 5 s |
| calendar walk positions (a stamp reads as linked until the first visit of its slot and as reached from it, across jumps) | unbounded | pass | 1 s |
| `cal_due_once`, `cal_due_in_time` | 40 | pass | 107 s |
| calendar list invariants (links agree, every linked node reached from its slot's head, one place per event) | 30 | pass | 172 s |
| `service_urgent_first`, `service_urgent_sized`, `service_urgent_outcome`, `service_due_settled`, `service_access_order` | 22 | pass | 85 s |
| `service_grant_fits` | 8 | pass | 9 s |
| `service_grant_listed` | 24 | pass | 54 s |

`make synth` synthesizes every unit and the top apart at full size, buffers each unit alone, joins
the netlists and times the joined netlist whole in OpenSTA, with the top's own port delays and no
budget at the cuts. The buffering has no placement and no wire load, and no hold is repaired there.
The figures are from `make synth` on `05fa4b0`, the current design (27 minutes of wall time with
two parts at a time, only `sgn_cal` and `sgn_seq` synthesized again, the other units from their
synthesis at `df3d845`, whose sources are the same).

| unit | standard cells, buffered | RAM macros | WC setup, joined | BC hold, joined |
| --- | ---: | ---: | ---: | ---: |
| `sgn_rpt` | 824,488 | 0 | +160.6 ps | +36.7 ps |
| `sgn_cal` | 335,870 | 288 | +400.4 ps | +11.4 ps |
| `sgn_ctx` | 256,708 | 160 | +413.2 ps | +25.1 ps |
| `sgn_sur` | 230,352 | 45 | +544.9 ps | +26.6 ps |
| `sgn_grant` | 150,439 | 116 | +645.1 ps | +10.9 ps |
| `sgn_gtd` | 119,860 | 0 | +997.7 ps | +36.7 ps |
| `sgn_stat` | 41,926 | 112 | +925.5 ps | +31.4 ps |
| `sgn_regs` | 31,102 | 16 | +933.0 ps | +27.6 ps |
| `sgn_pred` | 19,018 | 4 | +885.5 ps | +49.2 ps |
| `sgn_seq` | 21,697 | 0 | +71.2 ps | +34.4 ps |
| `sgn_act` | 6,122 | 0 | +1,218.1 ps | +51.3 ps |
| joins and top | 12,208 | 0 | +1,225.8 ps | +50.2 ps |
| joined netlist | 2,049,790 | 741 | +71.2 ps | +10.9 ps |

Before buffering the joined netlist has 1,879,020 cells and misses WC setup by 361.1 ps on the
fanout of the ledger front and BC hold by 2.3 ps into a word RAM of `sgn_cal`. The worst path after
buffering runs inside `sgn_seq`, from the served count of a share to the work count of a port, at
depth 50.

Layout by `make pnr PNR_UNITS=<unit>` at 2,083 ps with half the period on each side of the unit's
ports, WC and BC after routing, hold repaired to a margin of 20 ps. A layout that stopped gives its
figures after global routing. Power is at the flow's default activity. The RTL of every unit in the
table is the current design's.

| unit | cells | area | utilisation | WC setup slack | BC hold slack | DRC | unrouted nets | power at WC | run on |
| --- | ---: | ---: | ---: | ---: | ---: | --- | ---: | ---: | --- |
| `sgn_act` | 5,210 | 693.6 µm² | 16.1% | +404.1 ps | +50.2 ps | 0 | 0 | 1.070 mW | `c35645e` |
| `sgn_pred` | 16,908 and 4 macros | 3,822.3 µm² | 30.8% | +167.1 ps | +12.2 ps | 0 | 0 | not read | `78c4cb9` |
| `sgn_seq` | 19,677 | 2,518.4 µm² | 31.6% | +0.6 ps | +28.0 ps | 0 | 0 | 3.600 mW | `79e49ff`, sparse rail vias |
| `sgn_regs` | 30,075 and 16 macros | 5,330.1 µm² | 21.4% | +3.5 ps | +24.2 ps | 0 | 0 | 48.600 mW | `051d630`, sparse rail vias |
| `sgn_sur` at its layout size | 37,400 | 5,690.3 µm² | 41.7% | +106.6 ps | +27.5 ps | 0 | 0 | 9.170 mW | `db8df07`, sparse rail vias |
| `sgn_ctx` at its layout size | 40,250 and 2 macros | 9,033.0 µm² | 16.7% | -4.5 ps | +7.2 ps | 0 | 0 | 9.980 mW | `df3d845`, sparse rail vias, misses at its input port |
| `sgn_stat` | 43,040 and 112 macros | | 51.9% | +19.8 ps | +20.3 ps | 2,599 at 30% of the first iteration, the router at 15.4 GB | | | `76fab8d`, whole unit on the platform grid, stopped |
| `sgn_stat_err` | 15,759 | 2,102.9 µm² | 41.5% | +149.3 ps | +41.3 ps | 0 | 0 | 2.790 mW | `3dded7d`, sparse rail vias |
| `sgn_stat_rest` | 26,269 and 112 macros | 34,807.4 µm² | 51.8% | +93.5 ps | +27.0 ps | 0 | 0 | 206.000 mW | `db8df07`, sparse rail vias |
| `sgn_gtd_post_pending_low` | 12,386 | 1,795.8 µm² | 41.6% | +258.8 ps | +43.4 ps | 0 | 0 | 2.940 mW | `393ebad` |
| `sgn_gtd_post_pending_high` | 12,473 | 1,803.4 µm² | 41.8% | +245.7 ps | +45.2 ps | 0 | 0 | 2.960 mW | `393ebad` |
| `sgn_gtd_word_fifo` | 14,608 | 2,282.9 µm² | 41.0% | +233.8 ps | +42.6 ps | 0 | 0 | 3.870 mW | `d90d471`, sparse rail vias |
| `sgn_gtd_post_post_low` | 20,817 | 3,142.6 µm² | 41.0% | +197.5 ps | +30.4 ps | 0 | 0 | 4.680 mW | `db8df07`, sparse rail vias |
| `sgn_gtd_post_post_high` | 21,474 | 3,131.9 µm² | 41.6% | +146.3 ps | +37.3 ps | 0 | 0 | 4.750 mW | `db8df07`, sparse rail vias |
| `sgn_gtd_rest` | 30,074 | 4,743.1 µm² | 14.8% | +60.8 ps | +16.9 ps | 0 | 0 | 11.100 mW | `db8df07`, sparse rail vias |
| `sgn_grant_rest` at its layout size | 16,962 and 8 macros | 4,513.3 µm² | 21.8% | -231.8 ps | -8.0 ps | 0 | 0 | 24.500 mW | `db8df07`, sparse rail vias, misses at its cut |

No other unit or partition has been laid out to the end. The *Implementation notes* give the size
set of each large unit, its partitions and its synthesis at that size, with the synthesis, layout
and gate-level flows.

## Known issues

Timing and layout:
- The joined netlist of `make synth` is timed after each unit is buffered alone, with no placement, no wire load and no hold repair, because OpenROAD held over 10 GB of the joined netlist before timing. Each unit input carries a buffer there that a flat netlist would not have.
- The buffering step of `make synth` reports `sgn_rpt` 10.5% smaller in area with no cell resized, which has not been explained.
- The rest of `sgn_stat` (`sgn_stat_rest`, with its 112 macros) needed 12.4 GB to route even on the sparse rail vias.
- `sgn_regs` needed 9.2 GB to route even on the sparse rail vias.
- `sgn_regs` meets WC setup by only +3.5 ps after layout, on the path from the `tick.list_frame` port to `push_target`.
- `sgn_seq` meets WC setup by only +0.6 ps after layout, through 32 cells from the served count of a share to the work count of its port, which the split of work behind a queued job made deeper.
- The layouts of `sgn_act`, `sgn_pred` and the pending halves of `sgn_gtd` predate the sparse rail vias of `syn/pdn.tcl` and were made on the platform's power grid.
- `sgn_ctx` routes clean at its layout size on its 15% core with fenced macros, with a router peak of 15.2 GB, but misses WC setup by 4.5 ps from its `held.records` input port, which the cut gives half the period, through 20 cells into the old-word register of a bank, and meets BC hold by only +7.2 ps, inside the 20 ps repair margin. It is the first routed attempt.
- The rest of `sgn_grant` (`sgn_grant_rest`) routes clean but misses WC setup by 231.8 ps and BC setup by 133.4 ps at its cut from the ledger. The seal's placement logic after the ledger's `chain_local` pin needs more than the half period that the cut leaves it, the ledger's `order_onu` runs through the seal straight back to its `burst_slot` pin, which the cut leaves no time for. `make elab` passes such a copied bit as a feed-through that `syn/partition.tcl` drops, but the script drops only the copy of a whole port, and this one is a slice, and nets from the unit's ports straight to the ledger's pins miss BC hold by 8.0 ps.
- `sgn_rpt`, `sgn_cal` and the ledger of `sgn_grant` have not been laid out. Every partition of `sgn_gtd` has, and its rest meets BC hold by +16.9 ps, inside the 20 ps repair margin, and needed 10.3 GB to route. The partitions of `sgn_rpt` have 45,957 to 59,549 cells at its layout size, and the walked-node table of `sgn_cal` alone 137,496, above the 30,000 that route in about an hour.
- Power has been read at the flow's default activity only.
- The traffic bench of `make gate` runs on the netlist in Verilator with every standard cell written out as the function of its Liberty cell (`dv/gate/sgn_gate_functions.py`) and the clock gate as a latch model, not with the platform's cell models, on which Verilator wrote no C++ in 56 minutes. The bench has a top of its own because the test library of `tb_top` does not elaborate at the small build.
- `make gate` on `eafbfb4` fails in the netlist replay of `tb_gate_lists`: from cycle 2,528 the handshake outputs are unknown. The unknown value enters the water-fill lanes of `sgn_sur_fill` from a list line of the job (cycle 2,479) and reaches the ledger through the surplus requests. The replay fails the same way on the netlists of `79e49ff` and of `05fa4b0` without the sequencer's mend, so neither the calendar's faster drain nor that mend alone brings it. Its first source has not been found. The other four runs pass, the traffic bench on the netlist included.

Performance:
- A slot whose 512 SImax and 512 SImin events all fire walks in 2,053 cycles (`tb_cal`), longer than the 1,875-cycle walk lead, so such a job starts up to 178 cycles after its cutoff.
- A relink of an SImin event costs 6 cycles where the specification's walk bound counts 4, so a slot of 512 relinked events would walk in about 3,088 cycles, found by reading the walk and not run.
- The wait of a job or commit for the records taken before its cut is bounded by the specification at 98 cycles only while the context banks of those records are free, because statistics flushes and indirect reads at the same banks can slow it further.

Calendar:
- The calendar keeps one open walk debt per port, so a walk that passed slots over again before coming round to the last ones would misread their nodes. `walk_debt_settled` fires on it, and neither the sequencer nor the double-jump tests (`tick_jump_twice` and the four after it) are known to do it.
- An event marks its age in walked slots, not frames, so one left due by skipped jobs across tick jumps of more than about 2,048 frames each can lie 2^15 frames past its deadline before it has been due for 2^14 walked slots, and then counts no miss.
- The reference model takes a commit to start at its tick unless the test gives the start, as `record_before_commit` does from `JOB_CYCLES`, because the seal and the insert drain that a commit waits for are not seen at the ports. The tests therefore allow the `ERR_DROPPED` count of a record taken within 1,000 cycles after a tick that commits its Alloc-ID.

Guarantee and admission:
- The guarantee holds only under the admission rule of the specification, so `SI_MAX` below 3 or `RANGE` below 2 relies on `ERR_BUDGET` staying 0, and no guarantee test uses them.
- `GTD_BUDGET` resets to 139,968, 90% of the reset `CAPACITY`, below the rule's `CAPACITY` less the window sizes, so software must write it to admit the full load.
- The guarantee tests run with both quiet windows at 0, so the windows' share of the admission rule is not exercised at 90% load.
- An activation of an active Alloc-ID restarts its SImax window, and the guarantee tests print the gap across it rather than check it.
- `surplus_random` admits its contracts at 90% of `CAPACITY` without the specification's rule, so it counts over-budget placements and its zero misses lie outside the guarantee.
- The SImax checker (`sgn_formal_service_chk`) holds no Alloc-ID to `SI_MAX` while its port is outside the guarantee, so the rule that a miss needs urgent events that do not fit `CAPACITY` together is checked in `budget_overbook`, `deadline_first` and `surplus_random` only through the model's miss counts.

Verification:
- `.ci/run` on 2 processors takes 84.4 minutes on `eafbfb4`, under 6 minutes inside its limit, while the other six processors carried synthesis and gate-level runs.
- The calendar's properties and the service chain are bounded below the 63 cycles of one turn of the wheel plus `SI_MAX` (calendar 40 and 30, service chain 22, which covers the first job only), because their k-induction did not close within the stage's time. The walk, the insert queue, the RAM banks, the commit sequencer, the mode of `sgn_cal`, the walked-node table, the walk positions and the placement's choice of slot are proved alone at every depth, but the placement's linking of lists, the joins of `sgn_cal` around the walked-node table and the fixed pass of `sgn_gtd` are not, so the chain to `cal_due_in_time` rests on the bounded tasks and simulation at those links.
- The walk proof assumes that every SImin list ends within `ALLOCS_PER_PORT` nodes, which only simulation checks.
- The list invariants are bounded at 30 cycles rather than 32 to pay for the proofs of the calendar's parts, so the placement's linking of lists, which only they and `cal_due_once` and `cal_due_in_time` check formally, is covered by them for two cycles fewer.
- The commit proof assumes that the lists are whole and hold exactly the linked nodes when a commit starts, which rests on the placement's linking (bounded) and simulation.
- The seal proof draws ONU-IDs from 0 to 15 and 512 to 527 only, because with every 10-bit ONU-ID free its induction did not close in seven minutes.
- `node_bytes_stat_windows`, `node_bytes_commit_windows` and `node_bytes_reset_windows` walk more nodes than the walked-node table holds, so they mostly meet node bytes in the node RAM, and `node_bytes_matrix` reaches each place by its timing.
- The report buffer's checker samples a proxy at entry close (writes pending for the port) rather than the word a write carries at the bank, and `tb_rpt` never holds a port for a job and a commit at once.
- `tb_ctx` reaches the rate cap of a held usage record only a few times a seed, so a one-byte error in that comparison escapes seed 3.
- The activity tests' count of word accesses by cause sees only records applied at once, because its probes watch the client requests of `sgn_ctx` ahead of the skid entries where they now wait. The counts by RAM are taken at the RAM wrappers and stand.

Design limits:
- The walked-node table holds the SImax events of two neighbouring lists up to 160 between them, and beyond that a fill falls back to a word access, which the activity tests count.
- A reporting fixed Alloc-ID is served from its word in every fixed pass, because it can keep a request from before a modify that the pass must lower.
- The ledger front of 96 slots is sized from the largest list of one seed of `activity_fixed8` (77 records), so a larger list goes to the ledger RAMs at a cost in accesses.
- The in-flight FIFOs of `sgn_gtd` and `sgn_pred` take no backpressure, because they rely on the context join's bound on accesses in flight (their checkers catch an overflow).
- When every contender of an ONU drops out of the water-fill, its reserved overhead goes to the leftover pass in round-robin order rather than by weight, because the ceiling search keeps it.
- The layout size sets of `rtl/sgn_pkg.sv` repeat every size parameter, so a new parameter must be added to each set.
- An orphan flush of the report buffer decided in the cycle that a record joins its entry takes the joined record along a job early, found by reading. It changes only when `ERR_DROPPED` is flagged.

## Release

Release 1.0 has not been declared. A release has every feature of the requirements and no known
data corruption or hang. These items stand between main and the release:

- `make pnr` of every unit, or of every partition of a unit too large to lay out whole,
- the calendar's properties and the service chain, which stay below one turn of the wheel plus `SI_MAX` until the placement's linking and the fixed pass are proved alone.

Met on the current design: the fixed-service accesses with no held state that grows with the loop
delay or the cutoff, with `activity_fixed8` within its allowance at every loop delay and cutoff of
the regression, the joined netlist of `make synth` meeting WC setup and BC hold once buffered, and `make long` passing on `5f6b0af`.
