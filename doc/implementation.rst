Implementation notes
====================

We synthesize and lay out Seginus-DBA with the OpenROAD flow scripts on ASAP7, from one flow
configuration (``syn/config.mk``) and one constraint file (``syn/constraints.sdc``), at a clock
period of 2,083 ps. Setup is checked at the slow corner (WC) and hold at the fast corner (BC).
Synthesis reads ``rtl/sgn.f`` through slang and keeps the unit boundaries, so that ABC maps one
module at a time and the cells of each unit can be counted.

Every RAM wrapper maps its array onto the ASAP7 macro shape that leaves the fewest bits unused, and
of those the one with the fewest macros. An array of 4,096 bits or fewer is built as flops. The
one-port macros have no write mask, so a partial-word update is a read and a write.

The targets below need ``FLOW_HOME`` and run outside continuous integration. Each figure names the
target that measured it and the commit of the unit's RTL it was measured on. Where the unit's RTL has
changed since, the figure also names the change that it predates.

Constraints
-----------

Every port has a minimum and a maximum delay, and the timing step (``syn/timing.tcl``) fails on a
port without both. The maximum delays are shares of the period, left to the logic outside the
port.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Ports
     - Maximum delay
   * - Inputs and outputs of a unit or partition built alone
     - 50%
   * - ``rst_n``
     - 15%
   * - AXI4-Lite and ``irq``
     - 35%
   * - Ticks, reports, usage and the grant stream outputs
     - 25%
   * - ``gnt_tready``
     - 35%

The minimum delays come from a neighbour flop of the same library. At BC a ``DFFHQNx1`` switches
32 ps after its clock and needs at most 16 ps of hold, and we allow 15 ps of skew between the two
clock trees. An input can therefore change 17 ps after the edge, and an output must hold for
31 ps.

All port delays are taken from the clock pin of one of the block's own flops rather than from the
ideal clock. The neighbour sits behind a clock tree as deep as ours, so after clock tree synthesis
the two insertion delays cancel. Timed from the ideal clock, every input of ``sgn_seq`` misses hold
after clock tree synthesis by up to 168 ps, which is more than hold repair can buffer.

Cuts
^^^^

A unit or partition laid out alone meets its neighbours at every interface port. We budget each cut
so that its two sides add up to one period. Every input of a unit or partition takes half the
period as input delay, and every output takes the other half as output delay. A flop-to-flop path
across one cut is then bounded by the period, whichever side holds its logic.

We split at half because both sides carry logic. In ``make synth-unit`` the decoded outputs of
``sgn_gtd`` toward the insert join and the inputs of ``sgn_seq`` from the job handshake each take
close to half a period, so a smaller share for either side would fail them.

A path that runs from an input of a unit straight to one of its outputs is left no time and fails
in that unit. Such a path crosses two cuts, and unit by unit it would otherwise pass while the
joined path misses the clock. Each one must be registered on one side.

``make elab`` keeps the hierarchy, cuts out every unit of ``make synth``, every partition and the
rest of each partitioned unit as ``make pnr`` does, and lists each input port whose logic reaches an
output port without passing a flop, a RAM macro or the clock gate. It fails on a path that
``syn/through_paths.txt`` does not list under a comment giving its reason, and on a listed path that
it no longer finds, so a registered path must leave the list.

Every unit and every partition is now free of such paths, and ``syn/through_paths.txt`` lists
none. A port of a partition that only copies one of its input ports is dropped by
``syn/partition.tcl``, so the net joins the neighbours outside the partition, and the check does
not count it.

The check leaves out the reset. It reaches the valid and ready outputs of most units through
one gate, which keeps a port from taking a transfer in reset, and it has its own input delay.
The register port from ``sgn_regs`` to ``sgn_stat`` is registered on the ``sgn_stat`` side, which
returns the address hit with the read data a cycle after the access, and ``sgn_regs`` registers
the read word before it merges the byte strobes of a partial write into it.
The colorless look-up of ``sgn_pred`` answers a cycle after its query. The surplus write-back
asks it about each visit record as the record lands from its RAM, and a small queue beside the
record buffer keeps the answers until their records move on, so the write-back still takes one
record a cycle.
The ledger of ``sgn_grant`` takes ``job.start``, ``job.port`` and the capacity of every port as
they arrive and decodes its own start and start capacity. The seal takes the ledger's burst and
window counts into flops at its start, and a chain walk that runs on asks the ledger
(``chain_linked``) to read at the link it has just returned, so the seal issues the same reads in
the same cycles with no path from the ledger back into it.
The FIFOs of ``sgn_gtd`` that are laid out apart hold data only, and the rest decides every push
and pop from its own flops. A one-bit copy of the post queue keeps each visit's due flag and a
counter follows the pending queue. A visit moves from the post queue to the pending queue when the
pending queue has room and, with a guaranteed request, when the two-entry request queue that
drives ``alloc`` has room too. A request therefore reaches the ledger a cycle after its visit
moves. Visits leave the pending queue into a two-entry head queue, from whose flops the insert,
visit, note and write-back outputs are decoded. Every context answer is pushed into the word FIFO
and the kept words are counted beside it. A word that goes straight to the response stage is
popped unused in the next cycle.
``sgn_gtd`` registers ``node.hold_moves`` before its fixed pass acts on it, and keeps
``node.words_open`` high in the first cycle of a hold, because a move can still start in that
cycle. A statistics read therefore starts a cycle later, and every move started before the pass
saw the hold is counted in ``words_open``.
The calendar's drain lives in its placement (``u_place``). The placement builds an insert from
the queue head into an entry register, and it pops the queue and takes the walked node as the
entry loads. The pop and the take are decided from flops, from the drain, the head and the
table's answer of the cycle before, so that no path runs from the queue or the table through the
placement back to them. The next head is looked up while the entry issues. An operation reads its
node and slot words when it issues, captures the data and compares the candidate slots two cycles
later, and chooses, books, links and writes in the pick stage after that. It issues only when no
operation is in the pick stage, so operations issue every second cycle and the pick stage writes
in the cycles between, and no RAM is read and written in one cycle. The operation behind another
reads before that one's write and captures after it, from the word cache, the write record or the
held node. The cached word and the held node are written back after eight idle cycles of the
drain, or at once when the drain stops, so that the inserts of a job that come after a short gap
find them still there. The insert queue (``u_queue``, laid out whole) raises ``insert.ready`` from a flop set from
the count of the next cycle. The walked-node table drops a port's entries and forgets a commit's
entry in the cycle of ready, from the request that the source still holds, and it chooses
between the queue head and a statistics read as its key itself. The placement decodes the
over-budget pulse per port from its choose stage.
Every client port of ``sgn_ctx``, and the node-byte merges of the calendar as a client of their
own, has a skid entry and is ready while that entry is empty. A request that its bank does not
take in the cycle of the handshake waits in the entry and competes there as the client's held
request did, so the banks take ops in the same cycles, and ready stays low until the cycle after
the bank has taken it. Ingest tells from that ready when a write of its own has reached the bank.
A statistics read waits in the indirect entry, which names its Alloc-ID to the calendar, the
calendar's release follows the bank's take by a cycle, and the answer of ``sgn_stat`` is
registered on its way to ``sgn_regs``. The report buffer answers a bank's lookup a cycle later,
in the stage where the bank applies the records. Behind its answer flop it adds the used and idle
bytes, and the report bytes to that sum, and sends both with the records, so each path from the
answer into the bank passes one adder after the input delay.
A demand scan clears the pending bits of its port when it starts, and ``u_held`` marks the port's
held entries a cycle later from a flop pair in the rest of ``sgn_rpt``. An entry that took a
record in the start cycle came after the scan's snapshot of the pending bits, so the buffer leaves
it unmarked, and it waits for the next scan.
``sgn_stat`` takes the event of each source into a flop of its own, so its ready depends only on
that flop and the queue. The flops enter the queue in the order taken, the bank's event first
when both came in one cycle. Either source alone still passes one event a cycle, and steady
traffic from both alternates them.

The ingest raises ``ingest.job_busy`` and ``ingest.commit_busy`` from flops. A cut loads the
fence count of its FIFO, which the busy of its kind shows from the next cycle, so ``sgn_seq``
reads neither busy in the cycle of a cut and a job launches at the earliest a cycle after its
cutoff. A commit cut under a job hold counts only the records that the job hold still lets out,
and a job cut under a commit hold counts every record taken before it. Each busy therefore
needs no hold, and after a commit the job's own records still drain before it launches.
The take stage picks a port whose hold waits for its fenced records ahead of every other port,
in round-robin order among such ports from the common pointer, so the wait does not grow with the
traffic of the other ports. A second rotate pick over the held ports with an open head wins when
it finds one, which adds one mux level to the pick.

The report buffer and the ingest meet at registers on both sides, and the ingest still decides one
record a cycle:

* ``u_held`` answers for two keys, the record in the apply stage of the ingest and the record that
  follows it there, and registers both answers. Each answer gives the buffer as the actions of its
  own cycle leave it, without an entry that a bank write takes out in that cycle. The ingest picks
  the answer of the record that is in the stage now.
* The ingest registers its put and close, so they reach the buffer a cycle after the decision. The
  next record sees the registered action by comparing keys, including the free entry that a new
  put takes. An entry removed by a write of the ingest between answer and action is covered by the
  window of recent writes, which already kept a record of that Alloc-ID out of the buffer.
* The take of an entry left behind is registered too. The buffer offers such an entry only if no
  commit or job write was reported in the cycle before, and the take stage takes it only once the
  port has been free of holds for two cycles, and not in the cycle after it took one of that port.
  The buffer then closes the entry if it still holds that Alloc-ID.
* Drops of held records reach the ingest as a count per port and cycle from a flop of the buffer.
  The ingest keeps the backlog and flags one drop a cycle when the classify stage flags none.

The take stage (``u_take``) is laid out with the rest of ``u_ingest``, because its pick of the next
record follows the apply decision in the same cycle, and every signal between the two would
otherwise cross ``u_ingest`` as a wire with no budget. ``sgn_grant_ledger`` raises
``alloc.req_ready`` from a flop set by the start of the job, which lags the open phase by a cycle
at its end only, when no pass asks.

``sgn_seq`` raises ``tick.commit_valid`` in the cycle after it finds ``ingest.commit_busy`` low,
so a commit starts a cycle later than the records require.
``sgn_seq`` keeps its job queue as a matrix of which port was queued first, so a cutoff enters
the queue through two gates after ``job.sealed`` and ``job.buffer_free``, and it compares each
port's deadline a cycle ahead, so ``job.late`` leaves from flops through the port select. The calendar starts a walk or a commit in
the cycle it takes the request and raises ``walk.ready`` or ``commit.ready`` from a flop in the
next cycle, while the source still holds the request. ``walk.inserts_pending`` covers the inserts
in the calendar's queue and placement only, and ``sgn_seq`` adds those that the insert join still
holds from ``inserts_held``. The SImax-miss pulse of ``sgn_cal`` follows its statistics handshake by
a cycle. The walked-node table answers the fixed pass on ports of its own, and ``sgn_cal`` drives
``node.hold_moves`` from its own flops beside it.

Only the joined netlist of ``make synth`` times a path across cuts whole, with the top's own port
delays and no budget at the cuts. The layouts give each piece of a path against its half of the
period, and no timing of the joined layouts is built.

Synthesis
---------

``make synth`` builds the full design in parts and times the joined netlist:

* Each unit of ``SYN_UNITS`` in ``syn/flow.mk`` is synthesized alone at full size, ``SYN_JOBS``
  units at a time (2 unless given). It is the same module, with the same kept hierarchy below it,
  as in a synthesis of the whole, so the unit boundaries stay as they are.
* ``sgn_top`` with its four joins is synthesized with the units left as black boxes
  (``syn/unit_blackboxes.tcl``).
* Each unit netlist is buffered in OpenROAD in the same job as its synthesis
  (``syn/repair.tcl``). Every input port but the clock and reset first gets a ``BUFx2``, the SDC's
  driving cell, because ``repair_design`` leaves nets driven by ports alone. The nets are then
  buffered by ``repair_design -pre_placement``, the step of ``make synth-unit``, with the reset
  net left out. A unit whose repair fails fails the target.
* Each unit netlist, as synthesized and as repaired, is renamed to the module that the top
  instantiates, and each set is joined with the glue.
* ``syn/joined.tcl`` reads each joined netlist in OpenSTA, with the SDC of the top, and times it at
  WC and BC. The port delays then apply to the top's own ports, and no cut between units is
  budgeted, so every path between units is timed whole. OpenROAD would first build a database of
  the joined netlist, which took over 10 GB, so it is buffered unit by unit instead.

The glue is joined as synthesized. With the unit inputs buffered, none of its nets but the clock and
reset drives more than about twenty pins.

The figure after buffering has no placement and no wire load, and the clock and reset nets stay
ideal. No cell is resized and no hold is repaired, which layout does. A net between units is driven
by a cell that synthesis sized for the SDC's output load of 4 fF.

``make synth-join`` repeats the last two steps on the netlists already made.

A part that has finished is not run again unless its sources change. We split the run this way
because one synthesis of the whole maps the units one after another and takes hours.

``make synth-unit UNIT=<unit>`` synthesizes and times one unit from the same configuration and
constraints. Paths between the unit's own flops and macros are timed as in the full design, and its
interface ports take the cut budget (*Cuts* below). The hold figures at those ports are not those
of the full design. A unit with a layout size is built at that size unless ``SGN_SIZE=full`` is
given.

``make synth SYN_JOBS=2`` from an empty build folder took 51 minutes of wall time and 78
processor-minutes. The largest part was ``sgn_rpt``, whose synthesis took about 15 minutes and whose
buffering took 8.5 minutes and 4.5 GB, and each joined timing took about 3 minutes and 8.5 to 9.1 GB.
On ``19c8bf8`` the joined netlist has 1,886,460 cells before buffering and 2,057,924 after, with 741
RAM macros:

==================  ==========  ==============  ================
netlist             WC setup    BC hold         worst path
==================  ==========  ==============  ================
before buffering    -101.7 ps   -2.3 ps         WC, ledger front
after buffering     +114.8 ps   +10.9 ps        WC, ``sgn_rpt``
==================  ==========  ==============  ================

* Before buffering, ``update_ref`` of the ledger front selects among its slots and drives
  ``update_entry`` at depth 9 through a fanout in the hundreds. Buffered, ``sgn_grant`` ends its
  worst path at +736.9 ps. The BC miss runs from a word flop of a ``sgn_cal`` bank straight into its
  word RAM, whose 50 ps of macro hold a buffer now covers (+11.4 ps).
* After buffering, the worst WC path runs from ``tick.commit_port`` of ``sgn_seq`` to the count of a
  take FIFO in the ingest of ``sgn_rpt`` at depth 55. The worst BC hold path runs from
  ``update_slot`` of the ledger into its order RAM (+10.9 ps).

Paths of note in the units timed alone:

* ``sgn_ctx`` (``42a631d``, +132.7 ps). The report buffer sends the sums of the held records with
  its answer, so the bank adds one sum after the port instead of two. Its worst paths run from
  ``held.records`` into ``s3_old`` at depth 22.
* ``sgn_seq`` (``9cb8033``, +345.5 ps). The job queue is an age matrix, and the deadline flag is
  computed a cycle ahead. The pending-insert bits arrive half a period into the cycle, so the commit
  or walk is picked as one-hot vectors, each port's bit an AND over the ports whose turn comes
  first, and the served port and last frame load in every idle cycle. Its worst paths run from
  ``inserts_held`` into ``serve_pointer_q`` at depth 18.
* ``sgn_pred`` misses BC hold by 0.6 ps from ``note.entry`` into the write data of its note RAM,
  which the hold repair of layout covers (+12.2 ps after routing).

Layout
------

``make pnr`` lays out the units of ``PNR_UNITS`` (``sgn_act sgn_pred sgn_seq sgn_regs`` unless
given) one after another, each through the stock flow to its final stage and then through
``syn/timing.tcl`` at WC and BC. The whole block is far past the size that routes in reasonable
time, so it is laid out unit by unit, and the largest units partition by partition.
``syn/layout_report.py`` reads the flow's reports and prints the README's layout table. It fails on
a missing report, a missing or repeated section, a line it cannot parse, an unrouted net, a router
DRC violation or a negative slack at either corner. ``make pnr-report`` prints the table again from
the reports on disk.

The flow repairs hold after clock tree synthesis and again after global routing, each time against
wires estimated from the placement or the global routes. We repair to a margin of 20 ps rather than
to zero. The RAM macros need 50 ps of hold at BC, more than a flop's clock-to-output, so a short path
into their data pins depends on its wires, and the extracted wires after routing are faster than the
estimate. The note RAM data pins of ``sgn_pred`` went from +2.1 ps after global routing to -5.6 ps
after routing when hold was repaired to zero.

Cores
^^^^^

The floorplan has an aspect ratio of 1, a margin of 2 µm, a placement density of 0.60 and a halo
of 2 µm around macros. A unit whose pins would fill more than about three quarters of the pin
slots of a 40% core gets a larger core, so that its pins have perimeter to spread over.
``sgn_regs`` has 4,744 ports, as many as a 40% core has pin slots, and a 20% core gives it about
6,700.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Unit or partition
     - Core utilisation
   * - ``sgn_gtd_rest``
     - 13%
   * - ``sgn_act``, ``sgn_ctx``
     - 15%
   * - ``sgn_regs``, ``sgn_grant_rest``
     - 20%
   * - ``sgn_pred``, ``sgn_seq``
     - 30%
   * - ``sgn_stat_rest``
     - 50%
   * - every other unit or partition
     - 40%

The macro placer pushes macros to the core edge. On the 20% core of ``sgn_regs`` it put the 16
shadow macros along two edges, which left 393 µm of edge for 4,348 connected pins that need 522 µm.
The macros of ``sgn_regs`` and ``sgn_ctx`` are therefore given a fence 12 µm inside the core
(``syn/macros.tcl``, run before macro placement). In ``sgn_regs`` the placer keeps them off the
left and right edges but still puts some against the top and bottom, which leaves 570 µm of free
edge. ``sgn_ctx`` has 5,013 connected pins, which need 602 µm, and on a 15% core it has 755.6 µm
of free edge.

The 112 macros of ``sgn_stat`` make up 91% of its synthesized area. Placed by the macro placer on a
30% core with a 4 µm halo, they left most of the core empty, and detailed routing ran out of memory.
On a 40% core with a 2 µm halo the macros sat 4 µm apart, where the platform's 2 µm row halo leaves
no site, and a buffer that repair placed inside the array found none within reach. The rest of
``sgn_stat``, which holds every macro, therefore has them placed by ``syn/macros.tcl`` before the
macro placer runs, on a 50% core.
Every platform macro has its pins on one edge, so the script stacks the macros of one master in
columns from the left edge of the core and stands the columns back to back in mirrored pairs. A
channel of 8 µm lies between the pin edges of neighbouring pairs, and 4 µm of it holds rows. The
cells fill the channels and the part of the core right of the last column. For the whole unit the
17 columns took 216.7 µm of the 267.0 µm core, and the rows left after the macro halos held 42% of
the core's sites. Laid out whole on that floorplan, the unit still took 15.4 GB in the first third
of its first routing iteration, so its error registers (``u_err``, 15,918 cells) form a partition
of their own.

Power grid
^^^^^^^^^^

The detailed router cuts the die into workers of 7 by 7 routing cells (about 4 µm square) and
routes them in four interleaved sets. Every worker of a set keeps its data, with the fixed shapes
within 2 µm of its box, until the whole set is done, so the router's memory in its first iteration
grows with the die area rather than with the number of threads. The platform grid joins the M1 and
M2 rails with V1 cuts at the minimum pitch of 36 nm along their whole length, 2.2 million cuts on
the 20% core of ``sgn_regs``, or about 5,500 within reach of each worker. With those cuts taken out
of its globally routed database, ``sgn_regs`` held 4.3 GB instead of 10.1 GB at 20% of the first
iteration.

Every unit and partition therefore takes ``syn/pdn.tcl``, the platform grid with one V1 cut every
0.54 µm between the rails (148,675 cuts in ``sgn_regs``). On it, ``make pnr PNR_UNITS=sgn_regs``
held 5.9 GB at 30% of the first iteration, where the same placement had held 11.9 GB on the
platform grid, and its router peaked at 8.8 GB. The layout routed with no violation, and the flow
found both supply nets connected, with a worst static IR drop of 6.4 mV on VDD and 6.8 mV on VSS
(about 1% of 0.63 V at the flow's default activity). The layouts of ``sgn_act``, ``sgn_pred`` and
``sgn_seq`` were taken on the platform grid.

Pins
^^^^

A unit laid out alone carries whole interface records and the full register bundle, so most of its
ports have no sink (``sgn_pred`` has 931 connected of 3,041). Placed next to their logic, the
connected pins are packed at the minimum pitch of two tracks along one or two edges and in front
of the RAM macros, where the detailed router cannot clear them. ``syn/pins.tcl`` therefore runs
before pin placement and spreads the connected pins evenly over all four edges, in segments of
about four pins kept clear of the corners. It takes them in name order, so the bits of a bus land
in neighbouring segments. The unconnected pins fill the slots that are left, and placement then
pulls the logic towards its pins. The supply pins are left out of the segments. In
``sgn_gtd_rest`` the segment that held ``VDD`` had one of its signal pins placed outside it, and
the pin placer stopped (PPL-0107).

The pin placer keeps two tracks (0.096 µm on M4 and M5) between pins, and a segment needs room for
one pin more than it holds. The script stops the flow when the edge left free of macros and
corners is shorter than that, rather than leave the pin placer to refuse some of the segments.

Sizes
^^^^^

A unit past 40,000 cells at full size is laid out alone at a reduced size set of
``rtl/sgn_pkg.sv`` (``SGN_LAYOUT_RPT`` and the like), so that it routes in about an hour.
``syn/config.mk`` selects the set by ``SGN_SIZE``, and ``make pnr`` and ``make synth-unit`` use it
unless ``SGN_SIZE=full`` is given. The flow does not track ``SGN_SIZE``, so a unit built at another
size needs its results in the build folder removed first.

A set cuts the copies of the logic that sets the cell count (ports, lanes, candidates, per-job
tables) and keeps every field width, pipeline stage and register boundary. A path therefore keeps
its cells, except that a select tree over the copies loses one level per halving. Note that a RAM
cut to 4,096 bits or fewer becomes flops.

* ``sgn_sur`` keeps the multiply, ceiling, rounding, minimum-grant and lane-sum stages of every
  lane. The lane sums go through a tree built for eight lanes, so two lanes keep its three adder
  stages. The candidate pick is one level deep instead of three, the Alloc-ID and ONU look-ups lose
  levels, and the visit records and contender list are held in flops. The records travel as whole
  Alloc-ID words through its queues, which keeps the unit near 37,000 cells.
* ``sgn_ctx`` keeps the pipeline, forwarding and client arbiter of one bank whole, with 64
  Alloc-IDs. The response and flush paths that choose between banks have no choice left.
* ``sgn_cal`` keeps the node and slot-word banks of two ports whole. The placement (about 32,000
  cells with its two slot words, forwarding caches and eight candidate slots), the walked-node
  table, the commit, the walk and the insert queue serve every port, so no set brings it under
  30,000 cells without shortening those paths.
* ``sgn_grant`` keeps each stream and list buffer whole, and its ledger (about 35,000 cells) serves
  every port. A set of 64 Alloc-IDs and 128 ONUs turned the ledger tables into flops and came out
  larger (59,779 cells at one port). The flop front of the ledger is set in ``sgn_grant_pkg``,
  outside the size sets.
* ``sgn_rpt`` keeps the 64-bit words of its bitmaps, and the find-first-set its word and summary
  stages, with two words behind the summary instead of eight. The ingest pipeline serves every
  port, so the unit stays above 80,000 cells.
* ``sgn_gtd`` has no size set. Most of its cells are the flop FIFOs of its ledger requests
  (``u_post``) and of the words read for a pass (``u_word_fifo``), which serve every port.

Measured by ``make synth-unit UNIT=<unit>`` at the layout size, with cells counted after synthesis
and before buffering, and slacks after buffering and resizing:

.. list-table::
   :header-rows: 1
   :widths: 11 25 10 8 10 10 26

   * - Unit
     - Size set
     - Cells
     - RAM macros
     - WC setup slack
     - BC hold slack
     - Design
   * - ``sgn_sur``
     - 8 ports, 4 Alloc-IDs, 64 ONUs, 2 lanes, 2 ceiling candidates
     - 37,376
     - 0
     - +834.7 ps
     - +16.2 ps
     - ``e7948ca``, the same RTL at ``215fe8e``, with 30% outside each port
   * - ``sgn_ctx``
     - 1 bank of 64 Alloc-IDs
     - 35,033
     - 2
     - +132.7 ps
     - +15.9 ps
     - current
   * - ``sgn_cal``
     - 2 wheels
     - 258,505
     - 136
     - -153.1 ps
     - +11.4 ps
     - ``11dbc0e``, before the walk cleared fired SImin nodes, with 30% outside each port
   * - ``sgn_grant``
     - 1 port
     - 81,592
     - 60
     - +594.1 ps
     - +10.9 ps
     - current
   * - ``sgn_rpt``
     - 2 ports of 128 Alloc-IDs
     - 84,627
     - 0
     - +565.6 ps
     - +16.2 ps
     - ``02feb41``, before the report buffer and its take stage, with 30% outside each port

Partitions
^^^^^^^^^^

A unit with a partition list in ``syn/config.mk`` (``SGN_PARTITIONS.sgn_gtd``) stays far above
30,000 cells at every size set. It is synthesized at its layout size, and ``syn/partition.tcl`` then
cuts its netlist. Each listed instance is laid out alone, named after its path
(``sgn_gtd_post_pending_low`` for ``u_post.u_pending_low``), as is the rest of the unit
(``sgn_gtd_rest``). A partition loses the listed instances below it, and every pin of a cut instance
becomes a port, so each cell of the unit is in exactly one partition. A dotted name
(``u_post.u_post_low``) reaches through a module that synthesis kept (``u_post``), which is
flattened into the unit first, so its own logic goes with the rest. Every partition takes the cut
budget of the SDC on its ports, like a unit, so a path through a cut instance from pin to pin
fails in its partition.

A cut instance whose pin is wired straight to a port of the unit, or to a pin of another cut
instance, would leave the rest with a net from one port to another and no cell. Such a net holds no
logic of the rest, and its path would be timed against both cut budgets at once, so
``syn/partition.tcl`` drops its output port, and its input port when nothing else reads it. The
neighbour and the cut instance then meet directly. The rest of ``sgn_stat`` loses 25 such ports,
every port of ``u_err`` but its clock and reset. In the rest of ``sgn_gtd`` each pending FIFO takes
its data straight from a posting FIFO (``u_post.u_post_high.pop_data`` to
``u_post.u_pending_high.push_data``). Yosys writes such a bus through a wire of the unit, so the
script removes the wires that only alias a port before it looks for these nets.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Instances laid out alone
   * - ``sgn_rpt``
     - ``u_ingest``, ``u_held``
   * - ``sgn_cal``
     - ``u_due``, ``u_queue``, ``u_place``
   * - ``sgn_grant``
     - ``u_ledger``
   * - ``sgn_stat``
     - ``u_err``
   * - ``sgn_gtd``
     - ``u_post.u_post_low``, ``u_post.u_post_high``, ``u_post.u_pending_low``,
       ``u_post.u_pending_high``, ``u_word_fifo``

``make partitions PNR_UNITS=<unit>`` writes the partition netlists alone, to size them before a
layout. ``PNR_UNITS`` may name a partition (``make pnr PNR_UNITS=sgn_gtd_rest``).

At its layout size, ``make partitions PNR_UNITS=sgn_rpt`` gives 45,957 cells for ``u_held``, 59,549
for ``u_ingest`` (16,123 of them in its take stage) and 46,973 for the rest of ``sgn_rpt``. All
three are above the 30,000 cells that route in about an hour.

``sgn_gtd`` is cut at full size. ``make partitions PNR_UNITS=sgn_gtd`` gives the cells below,
counted before buffering. Each FIFO partition has about 585 ports. The rest loses 32 feed-through
ports and keeps 5,562.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Partition
     - Instance
     - Cells
   * - ``sgn_gtd_post_post_low``
     - ``u_post.u_post_low``
     - 21,920
   * - ``sgn_gtd_post_post_high``
     - ``u_post.u_post_high``
     - 21,760
   * - ``sgn_gtd_post_pending_low``
     - ``u_post.u_pending_low``
     - 12,285
   * - ``sgn_gtd_post_pending_high``
     - ``u_post.u_pending_high``
     - 12,326
   * - ``sgn_gtd_word_fifo``
     - ``u_word_fifo``
     - 15,198
   * - ``sgn_gtd_rest``
     - the rest
     - 27,027

Results
^^^^^^^

The README's layout table gives every layout that completed and the best figure of each that
stopped. Beyond that table, from ``make pnr PNR_UNITS=<unit>``:

* ``sgn_seq`` (``9cb8033``) routed at the fifth iteration of the detailed router, which left
  4,154, 444, 268, 9 and 0 violations, and took 6.5 GB at its peak. It meets WC setup by +249.9 ps
  and BC hold by +27.1 ps. Its worst setup paths run through 15 cells from the walk's
  pending-insert count into the walk frame that a commit parks.
* ``sgn_act`` (``e7948ca``, the same RTL at ``215fe8e``) was laid out again with the pin spreading
  and clock-referenced port delays above. It stopped in detailed routing at the first iteration, at
  80% with 891 violations, after global routing with 5,939 cells, 16.0% utilisation, +665.9 ps at
  WC and +44.3 ps at BC.
* ``sgn_regs`` (``051d630``) routed on its 20% core with fenced macros and the grid of
  ``syn/pdn.tcl``, clean after iteration 6 of the detailed router. Iterations 0 and 1 left
  10,290 and 1,719 violations, most of them end-of-line keep-out on M2 at cell pins. The router
  peaked at 8.8 GB with two threads and took 74 minutes. On the platform grid the same placement
  had held 11.9 GB at 30% of the first iteration. Its worst setup path runs from the
  ``tick.list_frame`` port to the push target, and its worst hold path at BC is a stage register
  into a shadow macro's write data.
* ``sgn_stat`` (``215fe8e``) has 37,407 cells and 112 macros after synthesis. On a 40% core with a
  2 µm macro halo it stopped in detailed placement, because one buffer inside the macro array found
  no site. On a 30% core with a 4 µm halo its detailed routing stopped at 40% of the first
  iteration, with 3,407 violations, when the router held 21 GB. With its macros in columns on a
  50% core (``76fab8d``) it was placed and globally routed without overflow, with 43,040 cells,
  51.9% utilisation, +19.8 ps of setup and +20.3 ps of hold slack as the flow estimates them after
  global routing. Clock tree synthesis put in 2,806 hold buffers against a clock skew of 461 ps
  across the macro array. Its detailed routing held 15.4 GB at 30% of the first iteration,
  with 2,599 violations, and was stopped there.
* ``sgn_seq`` (``79e49ff``) has 19,677 cells after repair on its 30% core. It routed on the grid
  of ``syn/pdn.tcl`` clean after the fifth iteration of the detailed router, whose first three
  left 5,074, 682 and 360 violations, with a router peak of 5.0 GB. It meets WC setup by +0.6 ps
  through 32 cells from ``serve_count_q`` to the work count of a port, which the split of work
  behind a queued job lengthened, and BC hold by +28.0 ps.
* ``sgn_stat_err`` (``3dded7d``) has 15,759 cells and a 75 µm die. It routed clean after iteration 6
  of the detailed router, whose first three iterations left 3,837, 393 and 290 violations, and the
  router peaked at 3.9 GB.
* ``sgn_stat_rest`` (``db8df07``) has 26,269 cells and the 112 macros in columns on its 50% core. It
  routed with the grid of ``syn/pdn.tcl`` in 80 minutes, with 7,483, 1,012 and 703 violations left
  by the first three iterations of the detailed router and 0 after the fifteenth, and a router peak
  of 12.4 GB. It meets WC setup by +93.5 ps from the ``ctx_port.valid`` port into the clock gate
  enable and BC hold by +27.0 ps.
* ``sgn_ctx`` (``215fe8e``) stopped at pin placement on its 30% core, where ``syn/pins.tcl`` found
  417 µm of free edge for 4,971 connected pins that need 597 µm. On its 15% core with fenced macros
  and the grid of ``syn/pdn.tcl`` (``0016787``) it has 35,035 cells after synthesis, and the pins
  found 755.6 µm of free edge for 5,013 connected pins. It was placed and through clock tree
  synthesis, with 16% utilisation and 230 hold buffers, and was stopped in global routing. Its
  first routed layout (``df3d845``) has 40,250 cells after repair at 16.7% utilisation. The
  detailed router left 11,931, 2,067 and 1,615 violations after its first three iterations and 0
  after the seventh, in 65 minutes with a peak of 15.2 GB. It misses WC setup by 4.5 ps from the
  ``held.records`` port through 20 cells into the old-word register of bank 0, a path that the
  cut gives half the period, and meets BC hold by +7.2 ps on the ``bytes.read_bytes`` ports.
* ``sgn_sur`` (``db8df07``) routed on its 40% core with the grid of ``syn/pdn.tcl``, clean after
  iteration 6 of the detailed router. Iterations 0 to 3 left 8,578, 775, 339 and 7 violations. The
  router peaked at 8.8 GB with three threads, and the layout took 60 minutes. On the platform grid
  an earlier floorplan had held 4.5 GB at 10% of the first iteration, where the sparse vias held
  3.0 GB. It meets WC setup by +106.6 ps, from the ``visit.valid`` port into the unit's clock gate
  enable, and BC hold by +27.5 ps.
* ``sgn_rpt``, ``sgn_cal`` and ``sgn_grant`` stay above 30,000 cells at their sizes, so they are
  laid out as partitions. Only the rest of ``sgn_grant`` has been laid out.
* ``sgn_grant_rest`` (``db8df07``) has 16,962 cells and the 8 list-buffer macros of its port on a
  20% core. It routed clean after iteration 4 of the detailed router, whose first three iterations
  left 4,186, 589 and 328 violations, with a router peak of 6.3 GB, in 41 minutes. It misses WC
  setup by 231.8 ps from the ledger's ``chain_local`` pin through 20 cells of the seal's placement,
  which in the whole unit starts at a ledger register and here gets half the period, and BC setup
  by 133.4 ps on ``order_onu``, which the seal returns to the ledger's ``burst_slot`` pin as a
  wire, so the two cut budgets leave it no time. BC hold misses by 8.0 ps on nets from the unit's
  ``cfg`` ports to the ledger's pins.
* The two halves of the pending queue of ``sgn_gtd`` (``393ebad``, the RTL of ``19dcb0f``) routed
  at the sixth iteration of the detailed router, whose first three left about 2,100, 130 and 40
  violations. Their worst setup paths run through 8 cells from one flop to the pop data. The
  detailed router held 5.2 GB for ``sgn_gtd_post_pending_low`` and 5.7 GB for
  ``sgn_gtd_post_pending_high``, and each layout took under 30 minutes.

  .. list-table::
     :header-rows: 1
     :widths: 34 10 12 12 12 10 10

     * - Partition
       - Cells
       - Utilisation
       - WC setup
       - BC hold
       - DRC
       - Unrouted
     * - ``sgn_gtd_post_pending_low``
       - 12,386
       - 41.6%
       - +258.8 ps
       - +43.4 ps
       - 0
       - 0
     * - ``sgn_gtd_post_pending_high``
       - 12,473
       - 41.8%
       - +245.7 ps
       - +45.2 ps
       - 0
       - 0

* ``sgn_gtd_rest`` (``db8df07``) routed on its 13% core with the grid of ``syn/pdn.tcl`` in 64
  minutes, clean after iteration 4 of the detailed router, whose first three iterations left 6,880,
  810 and 381 violations, with a router peak of 10.3 GB. It has 30,074 cells and meets WC setup by
  +60.8 ps from the head queue of ``u_post`` to the ``visit`` output through 7 cells, and BC hold
  by +16.9 ps, 3.1 ps short of the repair margin, from the ``node`` answer port into the answer
  FIFO. On the platform grid an earlier run had reached the 8 GB cap at 10% of its first
  iteration.
* ``sgn_gtd_word_fifo`` (``d90d471``) routed on a 41% core with the grid of ``syn/pdn.tcl`` in
  39 minutes, with 14,608 cells, 0 DRC violations, +233.8 ps of WC setup from a FIFO pointer to the
  pop data through 8 cells, and +42.6 ps of BC hold.
* ``sgn_gtd_post_post_low`` (``db8df07``) routed on a 41% core with the grid of ``syn/pdn.tcl`` in
  42 minutes, clean after iteration 6 of the detailed router, whose first three iterations left
  5,592, 739 and 416 violations, with a router peak of 7.1 GB. It has 20,817 cells and meets WC
  setup by +197.5 ps to the pop data through 8 cells and BC hold by +30.4 ps.
* ``sgn_gtd_post_post_high`` (``db8df07``) routed the same way in 25 minutes, clean after
  iteration 4, whose first three iterations left 3,684, 287 and 112 violations, with a router peak
  of 5.4 GB. It has 21,474 cells and meets WC setup by +146.3 ps to the pop data through 9 cells
  and BC hold by +37.3 ps.

Power
-----

``make power`` builds the top-level testbench with SAIF tracing, runs ``surplus_saturation`` on
seed 1, and reads its switching activity into the final timing of every unit laid out at full
size. Verilator writes every package as a top-level instance, which ``read_saif`` refuses, so only
the testbench's tree is kept. ``syn/unit_activity.py`` then cuts the activity down to each unit's
instance. A unit laid out at a reduced size keeps the flow's default activity, because the test
runs only at full size. Power is a figure, not a target. It has been read for ``sgn_act`` alone
(0.771 mW at WC, in the README's layout table). ``make pnr`` writes the power at the flow's default
activity into each report, and the layout table gives that figure only where ``make power`` has
replaced it.

Gate level
----------

``make gate`` synthesizes the small build (``SGN_SMALL``: 2 ports of 4 Alloc-IDs, an 8-slot wheel)
from the same configuration and simulates the netlist in Icarus with the platform's cell models
(``*RVT*.v`` and ``empty.v``) and in Verilator with the cells' Liberty functions. It first checks
that the committed case files in ``dv/tests/cases/`` equal what the generator
(``dv/gate/sgn_gate_gen.sv``) writes from the reference model alone, and fails when they differ.
``make gate-cases`` writes them again. Three benches run:

* ``tb_gate`` runs on the netlist in Icarus with every flop starting at X. It holds reset for 16
  cycles, reads ``ID`` in the first cycle after it, waits for ``INIT_DONE``, and reads the reset
  values and every context, request and statistics word, which the sweep clears. From the second
  cycle of reset on, the outputs that reset holds low must be 0. From the first cycle after reset
  on, ready and valid of every stream, ``gnt_tlast`` and ``gnt_tuser`` of both ports, the B and R
  channels and ``irq`` must hold no X or Z.
* ``tb_gate_lists`` runs on the netlist in Icarus from X and on the RTL in Verilator with the
  checkers bound, so a mismatch on the netlist alone points at synthesis. It replays
  ``gate_stimulus.hex`` and compares every beat of both grant streams with ``gate_lists.hex`` and
  every register read with the reference model, and the handshake outputs must be known in every
  cycle. The stimulus runs 12 frames of 800 cycles per port with fixed, assured, non-assured,
  best-effort, predictive and non-reporting Alloc-IDs, a serial-number window, modifies,
  deactivations, a reactivation and a rejected staging command. The frames are short because
  Icarus runs the netlist at 7 to 16 cycles a second.
* ``tb_gate_traffic`` is the class-based environment of the top-level testbench (framer, ONU
  traffic, reference model and scoreboard) with a test of its own for two ports of four Alloc-IDs.
  It covers every service type, reports and usage records, a modify, a deactivation and a
  reactivation per port, list frames that wrap through 0, and a read-back of every word at the end.
  It runs in Verilator on the RTL and on the netlist from random initial state, because its frames
  are ten times as long as those of the replay. The test library of ``tb_top`` does not elaborate
  at the small build, so the bench has a top of its own.

Verilator does not take the netlist with the platform's cell models. It wrote no C++ for a netlist
of about 549,000 cells in 56 minutes with those models, nor in 15 minutes (at 5.3 GB) with cell
modules that Yosys wrote from the Liberty files. Flattening in Yosys went over 8 GB, and a netlist
with the cells inlined into each of its 54 modules (240 MB) took Verilator over 8 GB within half a
minute. We therefore rewrite the netlist with ``dv/gate/sgn_gate_functions.py``, which puts the
function of its Liberty cell (the RVT TT files of the platform) in place of every standard cell
instance, as one assignment per output, and as a register clocked as the ``ff`` group gives for a
flop. Net and instance names are kept. The clock gate, whose Liberty cell has a state table, takes
the latch model in ``dv/gate/icg_asap7.sv``, and the macros keep our own model. Verilator writes the
rewritten netlist (62 MB) in about 5.5 minutes at 4.2 GB, and its C++ compiles in about 7 minutes
on three jobs. The bench fails on the rewritten netlist when one cell on bit 2 of the port 0 grant
data is inverted.

``make gate`` fails when any run fails. It runs the traffic bench on seed 1. The small build keeps
every ONU-ID, so the ledger's burst table of 1,024 entries maps onto 32 ``fakeregfile_32x46``
macros, and the netlist benches load our own model of that macro from ``dv/gate``, because the
platform's macro models merge a written word into the old one and its model of this shape does not
parse. Measured by ``make gate`` on ``966e987``, before the calendar's two-cycle placement and the
sequencer's split of work behind a queued job, with the synthesis up to date from an earlier run on
the same RTL. On ``eafbfb4`` the same runs pass but the netlist replay of ``tb_gate_lists``, whose
handshake outputs turn unknown from cycle 2,528 (see the README's known issues):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - Synthesis of the small build
     - 549,231 cells (549,199 standard cells and 32 macros), 79,590 µm²
   * - ``tb_gate``, netlist, Icarus
     - passes, every control output known from the first cycle after reset
   * - ``tb_gate_lists``, netlist, Icarus
     - passes, 82 beats of 24 lists in 12,316 cycles
   * - ``tb_gate_lists``, RTL, Verilator
     - passes
   * - ``tb_gate_traffic``, RTL, Verilator
     - passes on seed 1 (160,822 cycles)
   * - ``tb_gate_traffic``, netlist, Verilator
     - passes on seed 1 (160,822 cycles in 10 s)

Activity
--------

The SRAM allowance is 4 per due or reporting Alloc-ID plus 64 per port frame, with 25.2 due or
reporting Alloc-IDs per port frame in ``activity_sparse`` and 85.1 (60.8 of them fixed services) in
``activity_fixed8`` seed 1. An access is one enabled port cycle of a RAM wrapper instance. Per port
frame, from the regression of ``04b4cb9`` in ``.ci/run``:

.. list-table::
   :header-rows: 1

   * - RAM
     - ``activity_sparse``
     - ``activity_fixed8``
   * - Alloc-ID words (``u_ctx``)
     - 28.3
     - 152.6
   * - SImax nodes (``u_cal``)
     - 13.5
     - 132.8
   * - calendar slot words (``u_cal``)
     - 9.8
     - 9.4
   * - SImin nodes (``u_cal``)
     - 16.0
     - 16.0
   * - calendar insert queue RAM, ledger RAMs (``u_grant``), statistics (``u_stat``)
     - 0
     - 0
   * - list buffers (``u_grant``)
     - 2.3
     - 32.2
   * - contender list, received bytes and visit records (``u_sur``)
     - 8.4
     - 15.2
   * - total
     - 78.3
     - 358.2

A fixed service costs no word access when its node is in the walked-node table. The tests also
print the word accesses by cause, but since the client ports of ``sgn_ctx`` wait in skid entries
their probes see only the records applied at once (76.5 per port frame in ``activity_fixed8``), so
that breakdown is not given here.

Calendar state
--------------

Each port of ``sgn_cal`` counts the slots its walks pass, modulo 2^16, and a linked node keeps
the count at which the walk next reaches its slot. The walk writes no SImax node, so a node whose
stamp the count has reached reads as due. Three rules keep that reading right however long a port
runs:

* A stamp is the count of the last visit plus the slots from the last slot visited to the node's
  slot, so it is never more than ``WHEEL_SLOTS`` ahead of the count, whatever frame the event was
  placed for. A port that has not walked since reset counts from the slot before the list frame of
  its first commit.
* A walk that does not start at the slot after its last visit raises the count by the slots it
  passes over as well. The sequencer does this only for a tick past the wheel, whose walk comes
  round to those slots before the commit, except the slot of the list frame, which it walks after
  the commit. Until then a node whose stamp is one of the passed-over counts reads as linked. No
  walk passes slots over again before the last ones are walked, which ``walk_debt_settled``
  checks.
* In the head cycle of every slot, which leaves the node RAM free, the walk reads one SImax node
  of its port, and writes it back as due when it has been due for 2^14 counts. A port's 512 nodes
  are read every 512 slots, during which the count rises by at most 512 plus one turn, so no due
  node comes near 2^15 counts, where its stamp would compare as ahead again. Jobs serve or carry
  every due event, so the write comes only after about 16,000 skipped jobs, and in normal
  operation the scrub costs one node read per port frame.

Proofs
------

``make formal`` runs the SymbiYosys harnesses of ``dv/formal/`` at the small build. The harnesses,
their assumptions with the reasons, the depth of each task and what a trace of that depth covers
are in the *Formal proofs* note, and the README lists the depths.
