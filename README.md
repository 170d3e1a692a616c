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
and ledger channel. Each join registers both ways, so no combinational path crosses more than one
unit boundary.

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
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make coverage` | checks every RTL file against 90% of lines and branches, at the top level or in its unit testbench, and the test plan's cover points |
| `make formal` | runs the proofs of `dv/formal/` at the small build, `FORMAL_JOBS` tasks at a time |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its tests until one kills it |
| `make long` | runs `surplus_random` for 2,000 frames on seeds 1 and 2 (`dv/tests/regress_long.txt`) |
| `make synth` | synthesizes every unit and the top apart at full size, joins the netlists and times them at WC and BC |
| `make synth-unit UNIT=<unit>` | synthesizes and times one unit, with the SDC's unit budget on its interface ports |
| `make pnr` | lays out each unit of `PNR_UNITS` with the OpenROAD flow and prints the layout table |
| `make power` | reads the activity of `surplus_saturation` into the power report of each unit laid out at full size |
| `make gate` | synthesizes the small build and runs the gate-level benches on the netlist and the RTL |

`BUILD` names the build folder and `JOBS` the number of tests run at once. A single test runs best
on the plain build (`make build/tb/Vtb_top`, then `build/tb/Vtb_top +TEST=frame_wrap +SEED=1`).

## Measured results

Targets are the requirements' figures. The figures of `make test` and `make coverage` were
recorded before the report-buffer write decode and take stage of `sgn_rpt` and the note-data gating
of `sgn_pred`.

| quantity | measured | target | measured by |
| --- | --- | --- | --- |
| cutoff to seal, 512 reporting Alloc-IDs and 512 records on each of 8 ports, worst job | 2,996 cycles | 3,750 cycles | `make test`, `surplus_headroom` |
| cutoff to seal, 512 non-assured Alloc-IDs all granted surplus under SImin 2 to 9 | 3,723 cycles | 3,750 cycles | `make test`, `headroom_simin` |
| cutoff to seal, 512 due fixed Alloc-IDs on one port | 1,580 cycles | 3,750 cycles | `make test`, `fixed_512` |
| surplus phase of 512 contenders, worst job | 1,877 cycles | 2,000 cycles (its budget within the 3,750) | `make test`, `tb_sur` |
| unassigned bytes per saturated list, 200 frames | worst 28, mean 5.9 | below 288 (one burst overhead plus the minimum grant) | `make test`, `surplus_saturation` |
| surplus spread of 64 equal-weight best-effort Alloc-IDs, 1,000 frames | 0.003% | within 1% | `make test`, `surplus_fairness` |
| SImax misses, 2,001 frames of fixed load admitted at 90% | 0 (546 over-budget placements) | 0 | `make test`, `fixed_guarantee` |
| SImax misses, 2,020 lists of reporting and fixed load admitted at 90.0%, loop delays 2 to 8 | 0 (1,275 over-budget placements) | 0 | `make test`, `ingest_guarantee` |
| SImax misses, every phase on 8 ports at 90% admitted load with surplus, 200 frames | 0 | 0 over 2,000 frames | `make test`, `surplus_random` (`make long` has no result) |
| SImax misses, due events of one list at twice `CAPACITY` with the urgent ones fitting | 0 on seeds 1 and 2 | 0 | `make test`, `deadline_first` |
| SRAM accesses, 5% reporting, fixed SImax 16 to 512, 64 port frames | 4,785 (74.8 per port frame) | below 10,544 | `make test`, `activity_sparse` |
| SRAM accesses, 5% reporting, every fixed SImax at 8, 64 port frames | 28,013 (437.7 per port frame), missed | below 25,892 | `make test`, `activity_fixed8` |
| engine clock enables off | 97.5% (`u_grant`) to 100% (`u_stat`) | at least 85% | `make test`, `activity_sparse` |
| line and branch coverage per RTL file | 90% or more, lowest `sgn_regs_shadow.sv` at 90.5% of branches | 90% | `make coverage` |
| continuous integration on 8 processors | 29.6 min, 232 processor-minutes | half an hour (aim) | `.ci/run` |

The SRAM allowance is 4 per due or reporting Alloc-ID plus 64 per port frame, with 25.2 due or
reporting Alloc-IDs per port frame in `activity_sparse` and 85.1 (60.8 of them fixed services) in
`activity_fixed8`. An access is one enabled port cycle of a RAM wrapper instance. Per port frame:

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

`make formal` proves these properties at the small build, bounded in cycles from reset except for
the ledger's, which closes by k-induction. The *Formal proofs* note says what each depth reaches.

| property | depth | result |
| --- | --- | --- |
| `cal_due_once`, `cal_due_in_time` | 40 | pass |
| `seal_no_overlap` | 22 | pass |
| `seal_within_capacity` | 14 | pass |
| `seal_burst_per_onu` | 40 | pass |
| `ledger_room` | unbounded | pass |
| `service_urgent_first`, `service_urgent_sized`, `service_urgent_outcome`, `service_due_settled`, `service_access_order` | 22 | pass |
| `service_grant_fits` | 8 | pass |
| `service_grant_listed` | 24 | pass |

Synthesis gives the cells of each unit's part of `make synth` at full size, with the unit timed
alone by `make synth-unit UNIT=<unit> SGN_SIZE=full` and the SDC's unit budget on its interface
ports. Slacks are after buffering and resizing. The last column names the commit measured, or says
current where the unit's RTL has not changed since the figure was measured, up to `e7948ca`.

| unit | standard cells | RAM macros | WC setup slack | BC hold slack | design |
| --- | ---: | ---: | ---: | ---: | --- |
| `sgn_rpt` | 588,643 (before buffering) | 0 | not timed | not timed | current |
| `sgn_cal` | 243,965 | 160 | +300.6 ps | +11.4 ps | current |
| `sgn_ctx` | 213,512 | 160 | +204.9 ps | +3.4 ps | `1b3fb5c`, before the held-grant tables of its banks |
| `sgn_sur` | 210,445 | 45 | +554.0 ps | +16.2 ps | current, slacks `1b3fb5c` |
| `sgn_grant` | 136,237 | 116 | +647.0 ps | +10.9 ps | current |
| `sgn_gtd` | 95,634 | 0 | +715.8 ps | +15.9 ps | current |
| `sgn_stat` | 35,842 | 112 | +280.6 ps | +16.2 ps | `1b3fb5c` |
| `sgn_regs` | 28,105 | 16 | +759.2 ps | +4.8 ps | `1b3fb5c`, before the node-service rule change in `sgn_pkg` |
| `sgn_pred` | 17,238 | 4 | +317.0 ps | -0.6 ps | current |
| `sgn_seq` | 13,694 | 0 | +463.4 ps | +15.9 ps | `1b3fb5c` |
| `sgn_act` | 5,146 | 0 | +1,015.8 ps | +30.3 ps | `1b3fb5c` |
| top and joins | 11,976 (with buffers) | 0 | not timed alone | not timed alone | `1b3fb5c`, before the held-grant change of the context join |

Layout by `make pnr PNR_UNITS=<unit>` at 2,083 ps, WC and BC after routing, and power by
`make power` from `surplus_saturation`. A layout that stopped gives its figures after global
routing and the violations where detailed routing stopped. The design column reads as above.

| unit | size | cells | area | utilisation | WC setup slack | BC hold slack | DRC | unrouted nets | power at WC | design |
| --- | --- | ---: | ---: | ---: | ---: | ---: | --- | ---: | ---: | --- |
| `sgn_act` | full | 5,906 | 744.4 µm² | 17.3% | +658.6 ps | +0.5 ps | 0 | 0 | 0.771 mW | current, flow before the pin spreading and clock-referenced port delays |
| `sgn_pred` | full | 16,910 and 4 macros | 3,821.2 µm² | 30.8% | +100.4 ps | +2.7 ps | 0 | 0 | not measured | before the note-data gating of its RTL |
| `sgn_seq` | full | 14,727 | | 31.6% | +142.9 ps | +14.7 ps | stopped, 1,861 at the second iteration | | not measured | current |
| `sgn_regs` | full | 32,299 and 16 macros | | 42.6% | +262.5 ps | +0.05 ps | stopped, 6,754 at the first iteration | | not measured | current, 40% core |

No other unit has been laid out. The *Implementation notes* give the size set of each large unit
and its synthesis at that size, with the synthesis, layout and gate-level flows.

## Known issues

- `activity_fixed8` misses its SRAM allowance with 437.7 accesses per port frame against 404.6 (known failure), because a fixed service still costs its usage record, node read, re-insert and shares of slot words and list buffers, and grants and nodes that find their 128-entry tables full fall back to word accesses.
- `make synth` has not timed the joined netlist, and `sgn_rpt` and `sgn_ctx` have no full-size timing of the current RTL, because `sgn_rpt` takes 89 processor-minutes, about 40 of them in ABC on its flat report buffer.
- `sgn_pred` misses BC hold by 0.6 ps into the write data of its note RAM, because the macro's 50 ps hold at BC is longer than a flop's clock-to-output, so it needs the hold buffers of layout.
- Layout passes for `sgn_act` and `sgn_pred` only, because `sgn_seq` and `sgn_regs` stopped in detailed routing with violations and the other units have not been laid out.
- `sgn_rpt`, `sgn_cal` and `sgn_grant` stay far above the 30,000 cells that route in about an hour at every size set, and `sgn_gtd` has none, because their largest logic serves every port.
- `sgn_regs` has not been laid out on the 20% core that its 4,723 ports need, because its only layout ran on the 40% core with 4,744 pin slots.
- Power has been read for `sgn_act` alone, because `make power` needs a unit laid out at full size.
- The traffic bench of `make gate` has not run on the netlist, because Verilator wrote no C++ for the flat netlist in 45 minutes, and it has a top of its own because the test library of `tb_top` does not elaborate at the small build.
- `make long` has no result on the current design, because a seed of `surplus_random` needs more than 72 processor-minutes.
- A reporting fixed Alloc-ID is served from its word in every fixed pass, because it can keep a request from before a modify that the pass must lower.
- `ERR_BUDGET` is flagged under the specification's admission rule (546 over-budget placements in `fixed_guarantee`), so the guarantee tests pass outside the guarantee, which is stated for a port with no such placement.
- Admission by booking divided by `OFFSET` does not bound the urgent events of a list where `RANGE` 0 placements meet in one slot, so the guarantee and its end-to-end check leave such lists out.
- The ledger front of 96 slots is sized from the largest list of one seed of `activity_fixed8` (77 records), so a larger list goes to the ledger RAMs at a cost in accesses.
- The proofs but the ledger's are bounded below two turns of the wheel (63 cycles), and `seal_within_capacity` covers lists of one record, because the invariants that would close them have not been written.
- The in-flight FIFOs of `sgn_gtd` and `sgn_pred` take no backpressure, because they rely on the context join's bound on accesses in flight (their checkers catch an overflow).
- When every contender of an ONU drops out of the water-fill, its reserved overhead goes to the leftover pass in round-robin order rather than by weight, because the ceiling search keeps it.
- The layout size sets of `rtl/sgn_pkg.sv` repeat every size parameter, so a new parameter must be added to each set.
- The `held_grant_*` tests reach held, fallen-back and flushed grants by traffic alone, because nothing at the ports shows which, and no cover point or planted fault checks them.
- The bank checker's `write_read_after_hold` and `close_after_writes` sample a proxy (clients that read a held entry, pending writes at entry close) rather than the word a write carries or the access at the bank.
- Staging about 600 cycles after a tick, with eight ports ticking within 280 cycles, can find a full shadow FIFO, because the specification bounds its entries but not how soon commits drain it.
- `.ci/run` has not been timed on two processors, where its 232 processor-minutes on eight suggest about two hours.

## Release

Release 1.0 has not been declared. A release has every feature of the requirements and no known
data corruption or hang. Each item below must be met, or listed with its best figure after two
attempts, before it is declared:

- fixed-service accesses with no held state that grows with the loop delay or the cutoff, and `activity_fixed8` within its allowance,
- `make synth` completing, with the joined netlist timed at WC and BC,
- `make pnr` of every unit, or of every partition of a unit too large to lay out whole,
- `.ci/run` within 90 minutes on two processors (`taskset -c 0,1 bash .ci/run` in a fresh clone with an empty HOME),
- `make long` passing on the release design,
- the proof harnesses run to the depths that the *Formal proofs* note states for them.
