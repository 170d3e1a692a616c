# Seginus-DBA

Seginus-DBA is the upstream dynamic bandwidth assignment engine of an eight-port 10-Gb/s TDM-PON OLT
line card. Once per 125 µs frame and per port it turns provisioned service contracts (and, in later
releases, queue reports and burst usage) for 4,096 Alloc-IDs into a grant list of up to 512 allocations.
It runs on one 480 MHz clock and targets ASAP7. The specification is `doc/interface.rst`.

```
            AXI4-Lite                         frame ticks (8)
                |                                  |
          +-----v------+    commit     +-----------v-----------+
          |  sgn_regs  |-------------->|        sgn_seq        |
          | shadow FIFO|<--------------| ticks, cutoffs, jobs  |
          +--+------+--+   trigger     +--+--------+--------+--+
             |      |                     | walk   | job    |
     context |      | commit ops          |        |        |
          +--v------+--+   +--------------v--+  +--v------+  |
          |  sgn_ctx   |   |     sgn_cal     |  | sgn_gtd |  |
          | ctx + req  |<--| wheels, links,  |  |  fixed  |  |
          | 8 x 512    |   | booking, queue  |  |  pass   |  |
          +-----^------+   +--------+--------+  +-+--+--+-+  |
                |                   | set/clear   |  |  |    |
                +-------------------+-------------+  |  |    |
                                    |   find-first   |  | inserts
                               +----v----+<-----------+  |
                               | sgn_rpt |   bitmaps     |
                               +---------+        alloc  |
                                               +---------v------+
               +-----------+   granted bytes   |   sgn_grant    |
     irq <-----| sgn_stat  |<------------------| ledger, seal,  |---> grant streams (8)
               | counters  |   misses, errors  | list buffers   |     AXI4-Stream
               +-----------+                   +----------------+
```

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | the design, one module per file, listed in `rtl/sgn.f` |
| `rtl/if/` | the interfaces between units |
| `dv/tb/` | the class-based top-level testbench, reference model and scoreboard |
| `dv/unit/` | unit testbenches of `sgn_ctx`, `sgn_cal` and `sgn_stat` |
| `dv/checkers/` | bound checker modules with the concurrent assertions and the test plan's cover points |
| `dv/formal/` | SymbiYosys harnesses of the bounded proofs at the small build |
| `dv/coverage/` | coverage exclusions with their reasons |
| `dv/tests/` | the regression list, known failures and test inputs (`cases/`) |
| `dv/mutants/` | the table of deliberate one-line test bugs |
| `doc/` | the specification (`interface.rst`), the design review table and the test plan |
| `sw/` | the C register header |
| `syn/` | elaboration, synthesis and layout set-up for ASAP7 |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and GNU make. The test command, which
continuous integration runs through `.ci/run`, is:

```
make lint test elab mutants
```

- `make lint` runs Verilator `-Wall` and slang on the full-size build and on the small build
  (`SGN_SMALL`: 2 ports, 8 Alloc-IDs, an 8-slot wheel). Every waiver in the RTL carries its reason.
- `make test` builds the unit and top-level testbenches with assertions on and runs every entry of
  `dv/tests/regress.txt` from random initial state on fixed seeds. It closes with a count of passed
  and failed tests. Tests listed in `dv/tests/known_failures.txt` do not fail the run.
- `make elab` reads the synthesis view of the whole design in Yosys and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make mutants` applies each row of `dv/mutants/mutants.tsv` whose unit is listed in
  `dv/mutants/units_in_ci.txt` to a copy of the RTL and runs the row's test. The rows are deliberate
  test bugs, never applied to the product. A row whose unit has its own testbench runs against it
  when that testbench kills the fault, and rows waived as equivalent are settled by their eqy proof
  alone. Builds go through ccache when it is installed, so a copy recompiles only the objects that
  its fault changes.

Two more targets run outside continuous integration for now:

- `make formal` runs the bounded SymbiYosys proofs of `dv/formal/` at the small build. Each proof
  states its depth in its `.sby` file, and a reach task beside it shows that the scenario fits in
  that depth. `doc/test_plan.rst` lists the properties.
- `make coverage` rebuilds the testbenches with Verilator line and branch coverage, runs the
  regression, merges the data and lists each RTL file against the 90% goal, followed by the test
  plan's cover points and the tests that reach them. It needs `lcov` besides Verilator.

`make synth` synthesizes the full design with the OpenROAD flow scripts for ASAP7 (`syn/config.mk`,
`syn/constraints.sdc`) and times the netlist at the slow and fast corners. `make pnr` lays out each
unit on its own from the same config and SDC, because the whole block is far past the size that
routes in reasonable time. Neither runs in continuous integration.

## What works in this release

- All eight ports end to end with fixed grants: staggered frame ticks, per-port cutoffs and
  deadlines, the job queue in cutoff order, and grant lists streamed on the AXI4-Stream outputs.
- Non-reporting assured, non-assured and best-effort Alloc-IDs are polled in the fixed pass with
  their base grant, like fixed ones.
- Shadowed context writes with commits at a named list frame (activation, parameter change,
  deactivation), with every staging check of the specification, and indirect reads of context,
  request and statistics words.
- Calendar wheels of 1,024 slots per port with flexible-interval placement, booking that includes
  burst overhead and the report field, service in deadline order within a list, SImax-miss
  counting, and the catch-up walk after a tick whose number jumps.
- The burst builder: one burst overhead per ONU, report-field bytes, the minimum-grant and
  512-record rules, start times, two list buffers per port, the empty-list marker and the late flag.
- Per-Alloc-ID statistics (granted, used and idle bytes, SImax misses), error status, counters and
  the interrupt for every error cause.
- Clock gates on every engine, RAMs behind wrappers that map onto the ASAP7 macros.

Report and usage ingest, the demand pass, colorless grants, quiet windows and the surplus phase
with its water-fill are specified in `doc/interface.rst` and are not built yet, so `rpt_ready` and
`usg_ready` stay low.

## Measured results

Each figure comes from one run of the named make target on seed 1. Targets are the requirements'
figures.

| quantity | measured | target | measured by |
| --- | --- | --- | --- |
| 512 due fixed Alloc-IDs on one port, cutoff to seal | 1,057 cycles | 3,750 cycles | `make test`, `fixed_512` |
| seal of 512 records on 512 ONUs | 521 cycles | 560 cycles (plan budget) | `make test`, `tb_grant` |
| wheel walk of 512 SImax and 512 SImin events in one slot | 1,031 cycles | about 1,150 cycles (plan budget) | `make test`, `tb_cal` |
| SImax misses, one port, 2,000 frames, 90% admitted fixed load | 0 | 0 | `make test`, `fixed_guarantee` |
| SImax misses, 512 fixed Alloc-IDs, overhead 300, SImax 2 | 0 | 0 | `make test`, `overhead_booking` |
| engine clock enables off, eight ports of fixed traffic | 88.8% (`u_cal`) to 97.4% (`u_ctx`) | 85% with 5% reporting | `make test`, `fixed_eight_ports` |
| SRAM accesses per port frame, 5% of Alloc-IDs reporting | 206.3 (13,204 over 64 port frames) | 4 per due or reporting Alloc-ID plus 64, so 102.8 here | `make test`, `activity_sparse` |
| engine clock enables off, 5% of Alloc-IDs reporting | 98.0% (`u_grant`) to 99.9% (`u_act`) | 85% | `make test`, `activity_sparse` |
| line coverage of the RTL, lowest file | 95.7% (`sgn_grant.sv`) | 90% per file | `make coverage` |
| branch coverage of the RTL, lowest file | 90.5% (`sgn_regs_shadow.sv`) | 90% per file | `make coverage` |

Synthesis of the full design (`make synth`, before placement, ideal clocks, 2,083 ps period):

| quantity | value |
| --- | --- |
| standard cells | 258,348 |
| RAM macros | 599 (404 fakeram7_256x32, 195 fakeregfile_128x64) |
| worst setup slack, slow corner (WC) | +233 ps, `sgn_grant` seal to list buffer |
| worst setup slack, fast corner (BC) | +1,237 ps |
| worst hold slack, WC / BC | +32 ps / -2.8 ps |

The fixed pass is about 536 of the 1,057 cycles of `fixed_512`, the rest being the seal.

The SRAM accesses of `activity_sparse` per port frame, by engine: context and request RAMs 59.7
(`u_ctx`), calendar 70.9 (`u_cal`), statistics banks 36.1 (`u_stat`), ledger tables and list
buffers 31.1 (`u_grant`) and surplus lists 8.6 (`u_sur`). The test prints the count of each RAM.

## Known issues

- Report and usage ingest, the demand pass, colorless grants, quiet windows and the surplus phase are not built, so `rpt_ready` and `usg_ready` stay low and the fairness and saturation targets cannot be measured.
- The SRAM activity target is missed: 206.3 accesses per port frame against 102.8 in `activity_sparse`, which is listed as a known failure. Each record, report and usage record still costs a few accesses in several RAMs (calendar nodes and links, statistics read-modify-writes, ledger byte sums), and every report and usage record reads its context and request word and writes the request word back instead of being folded into the next visit.
- Timing is checked only before placement: `make synth` meets setup at both corners, hold at the fast corner is 2.8 ps short on flop-to-output paths timed with ideal clocks, and `make pnr` has not been run.
- `sgn_rpt` keeps 28,672 bitmap flops and is too large to lay out on its own at full size.
- The coverage and formal targets are not in continuous integration yet, because they start once every unit runs at the top level.
- Continuous integration misses the 10-minute aim. On 4 cores of a shared machine the README's command took 23.3 minutes: test 6.7, the 24 simulated mutant rows 4.7, and the eqy proofs of M07 (12.2) and M15 (4.4), which run one after the other beside the rows and set the length of `make mutants`.
- Mutants M07 and M15 are waived as equivalent, and `make mutants` proves both with eqy on every run. The proof of M07 treats `sgn_regs` as one partition and has also run past its 30-minute limit under heavy load, which fails `make mutants`.
- The formal proofs are shallow: the calendar proof ends 4 cycles after the first walk marks an event due, and the capacity proof covers lists of one burst. The same properties run at full size in every top-level test.
- Coverage measures only the RTL that exists. Ingest, the demand pass, windows, prediction and surplus add their own files and their share of the 90% goal as they land.
- No power figure is recorded yet from the saturation test, which needs the surplus phase.
