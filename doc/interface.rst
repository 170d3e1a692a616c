Seginus-DBA interface specification
===================================

Seginus-DBA builds one upstream grant list per port per frame for eight ports of a TDM-PON optical
line terminal. The ports share one set of scheduling engines and one clock. Each port has its own
frame tick, so the frames of the eight ports are staggered, and a port's list is computed in a job
that starts at the port's report cutoff. Software provisions Alloc-IDs through AXI4-Lite by staging
whole contexts that take effect at a named frame. The transmission-convergence framer of each port
delivers queue reports and burst usage as records and takes the finished list as an AXI4-Stream.

This document describes what is seen at the ports and registers, in enough detail for a
transaction-level model to be written without the RTL. Sizes, record layouts, register offsets and
reset values are those of the package ``sgn_pkg``, and the names used here are the package names.

Numbering and sizes
-------------------

An Alloc-ID is 12 bits wide and is formed as ``{port[2:0], local[8:0]}``. Every port owns the
Alloc-IDs whose port field is its own number, with local indices 0 to 511.

The small build (``SGN_SMALL``), which the proofs and the gate-level benches run, forms an Alloc-ID
as ``{port[0], local[1:0]}``, so its Alloc-IDs are 0 to 7. There, ``STAGE_CMD`` and ``IND_CMD`` of
an Alloc-ID from 8 up answer SLVERR, and such a ``STAGE_CMD`` flags ``ERR_COMMIT`` on port
``ALLOC_ID[2]``. A report or usage record of an Alloc-ID from 8 up flags ``ERR_MALFORMED`` on the
port that took it, as for another port's Alloc-ID. With a shadow FIFO of 4 entries the ``STAGE``
level stops at 4 and a fifth command answers SLVERR, and with an input FIFO of 4 records
``usg_ready`` needs one free entry and ``rpt_ready`` two.

A tick that carries frame number *n* starts frame *n*. The list built after that tick is for frame
*n* + 1, which we call the list frame *L*. Frame numbers are 16 bits and all frame arithmetic wraps
modulo 2^16. Frame *a* is at or before frame *b* when (*b* - *a*) mod 2^16 is below 2^15, and the
words "before" and "after" in this document always mean this comparison. Frame *f* maps to wheel
slot *f* mod ``WHEEL_SLOTS``.

.. table:: Sizes

   =================== ========= ========= ================================================
   Name                Value     Small     Meaning
   =================== ========= ========= ================================================
   ``NUM_PORTS``       8         2         ports, each with its own tick, streams and
                                           registers
   ``ALLOCS_PER_PORT`` 512       4         Alloc-IDs per port, 4,096 in all, 8 when small
   ``MAX_RECORDS``     512       4         records per list, quiet windows included
   ``NUM_ONUS``        1,024     1,024     ONU-IDs, each with its own burst in a list
   ``MAX_CAPACITY``    155,520   155,520   largest frame capacity in bytes
   ``WHEEL_SLOTS``     1,024     8         calendar slots per port, also the largest SImax
                                           and SImin
   ``SHADOW_DEPTH``    16        4         staged context changes per port
   ``INGEST_DEPTH``    16        4         reports and usage records held per port before
                                           they apply
   ``JOB_BUDGET``      3,750     3,750     cycles allowed from a cutoff to the seal of its
                                           list
   ``NUM_PROFILES``    4         4         burst profiles per port, each with its own
                                           overhead
   ``MAX_GRANULE_LOG`` 4         4         the granule is 2^GRANULE bytes, so 1 to 16 bytes
   =================== ========= ========= ================================================

The block runs on one 480 MHz clock, which gives 60,000 cycles per 125 µs frame. A number of
cycles in this document counts rising edges of ``clk``.

Ports
-----

Every port of ``sgn_top`` is synchronous to the rising edge of ``clk``. Per-port signals are packed
vectors with the port number as the outer index, so ``tick_frame[p]`` is the frame number of port
*p*. A valid/ready transfer takes place in a cycle where both are high. An output valid, once
raised, stays high with its payload stable until the transfer takes place. A payload input is
sampled only in the cycle of its transfer (``tick_frame`` with ``tick_valid``, ``rpt_*`` and
``usg_*`` with their handshake), and ``gnt_tdata``, ``gnt_tlast`` and ``gnt_tuser`` are meaningful
only while ``gnt_tvalid`` is high.

.. table:: Top-level ports

   ==================== ====== ========= ===================================================
   Port                 Dir    Width     Use
   ==================== ====== ========= ===================================================
   ``clk``              in     1         the one clock of the block
   ``rst_n``            in     1         synchronous reset, active low
   ``s_axi_awvalid``    in     1         AXI4-Lite write address
   ``s_axi_awready``    out    1
   ``s_axi_awaddr``     in     16
   ``s_axi_awprot``     in     3         ignored
   ``s_axi_wvalid``     in     1         AXI4-Lite write data
   ``s_axi_wready``     out    1
   ``s_axi_wdata``      in     32
   ``s_axi_wstrb``      in     4
   ``s_axi_bvalid``     out    1         AXI4-Lite write response
   ``s_axi_bready``     in     1
   ``s_axi_bresp``      out    2
   ``s_axi_arvalid``    in     1         AXI4-Lite read address
   ``s_axi_arready``    out    1
   ``s_axi_araddr``     in     16
   ``s_axi_arprot``     in     3         ignored
   ``s_axi_rvalid``     out    1         AXI4-Lite read data
   ``s_axi_rready``     in     1
   ``s_axi_rdata``      out    32
   ``s_axi_rresp``      out    2
   ``tick_valid``       in     8         one-cycle pulse per port at a frame start, no ready
   ``tick_frame``       in     8 x 16    number of the frame that starts
   ``rpt_valid``        in     8         report stream
   ``rpt_ready``        out    8
   ``rpt_alloc_id``     in     8 x 12    Alloc-ID of the report
   ``rpt_bytes``        in     8 x 24    queue occupancy in bytes, saturated by the framer
   ``rpt_frame``        in     8 x 16    upstream frame that carried the report
   ``usg_valid``        in     8         usage stream
   ``usg_ready``        out    8
   ``usg_alloc_id``     in     8 x 12    Alloc-ID of the allocation
   ``usg_used_bytes``   in     8 x 18    bytes of the allocation that carried data
   ``usg_idle_bytes``   in     8 x 18    bytes of the allocation that carried idle fill
   ``usg_frame``        in     8 x 16    list frame of the allocation
   ``gnt_tvalid``       out    8         grant stream
   ``gnt_tready``       in     8
   ``gnt_tdata``        out    8 x 64    one grant record (``grant_record_t``)
   ``gnt_tlast``        out    8         last record of a list
   ``gnt_tuser``        out    8 x 17    ``{late, frame}`` of the list
   ``irq``              out    1         level interrupt
   ==================== ====== ========= ===================================================

AXI4-Lite slave
---------------

The slave has a 16-bit byte address and 32-bit data. Address bits [1:0] are ignored, and so are
``awprot`` and ``arprot``. One write and one read can be in progress at a time, and they proceed
independently of each other. AW and W can arrive in either order or in the same cycle. The slave
accepts no new AW or W until the B response of the previous write has been taken, and no new AR
until the previous R beat has been taken. The responses used are OKAY (0) and SLVERR (2).

Every access completes. The following cases answer SLVERR and write nothing, although a rejected
staging command flags ``ERR_COMMIT``:

* a read or write of an address that is not in the register map (read data 0),
* a ``STAGE_CMD`` write that is rejected (see `Staging and commit`_),
* an ``IND_CMD`` write with ``SPACE`` = 3 or with ``wstrb`` other than ``4'hF``,
* a ``CAPACITY`` write whose new value is above ``MAX_CAPACITY``,
* a ``GRANULE`` write whose new value is above ``MAX_GRANULE_LOG``.

RW registers honour the byte strobes, and the new value checked above is the old value with the
strobed bytes replaced. Writes to RO registers are ignored and answer OKAY. Reads of the two
write-only command registers return 0 with OKAY. Bits that a register does not define read as 0 and
ignore writes.

A write of ``IND_CMD`` holds its B response until the requested word is in ``IND_DATA0`` to
``IND_DATA4``, so a read issued after that response returns the new word. Reads go on while the
write waits, and ``STATUS.IND_BUSY`` reads as 1 during that time.

Grant stream
------------

Each port has an AXI4-Stream master that carries one record per beat. A list is a run of beats in
start order, and ``gnt_tlast`` is high on its last beat. ``gnt_tuser`` bits [15:0] hold the list
frame and bit 16 is the late flag, set when the list was sealed at or after its deadline. Both
are the same on every beat of a list. While ``gnt_tvalid`` is low, ``gnt_tlast`` and ``gnt_tuser``
are 0.

.. table:: Grant record in ``gnt_tdata`` (``grant_record_t``, 64 bits)

   ========= ============ ===============================================================
   Bits      Field        Meaning
   ========= ============ ===============================================================
   [63]      ``spare``    always 0
   [62:61]   ``kind``     ``record_kind_e``: 0 ``REC_DATA``, 1 ``REC_SN_WINDOW``,
                          2 ``REC_RANGING_WINDOW``, 3 ``REC_EMPTY``
   [60:49]   ``alloc_id`` Alloc-ID of a data record, otherwise 0
   [48:39]   ``onu_id``   ONU-ID of a data record, otherwise 0
   [38:21]   ``start``    first byte of the allocation, counted from the start of the frame
   [20:3]    ``size``     granted data bytes, 0 for a poll, the length of a quiet window
   [2:1]     ``profile``  burst-profile index of the burst, otherwise 0
   [0]       ``report``   report field requested
   ========= ============ ===============================================================

A data record occupies ``size`` bytes from ``start``, followed by ``REPORT_BYTES`` more when
``report`` is set. The overhead of a burst comes just before its first record. A list with no
records is sent as one ``REC_EMPTY`` beat, with every TDATA field 0 and ``gnt_tlast`` high.

Each port has two list buffers. Lists stream in the order they were sealed, and a sealed list
waits until the list ahead of it has been sent. A buffer becomes free in the cycle after its
``gnt_tlast`` beat is taken, so a cutoff in the cycle of that beat still finds it busy. A port whose
framer stops taking beats never holds up another port or the engines.

Ticks, reports and usage
------------------------

A tick is one cycle of ``tick_valid[p]`` high. A tick is taken only when the port's bit of
``PORT_ENABLE`` is set and ``STATUS.INIT_DONE`` is 1. Every other tick is ignored entirely.

A report carries the occupancy of one Alloc-ID's queue (``rpt_bytes``, where 2^24 - 1 stands for
that much or more) and the number of the upstream frame in which it arrived. A usage record
carries the used and idle bytes of one allocation and the list frame of that allocation. Their sum
is the size of the allocation as the framer received it. For each list it received, the framer
sends one usage record per allocation, polls and colorless grants included, and it sends the usage
records of a frame before the reports carried in the same frame.

Each port's reports and usage records enter one input FIFO of ``INGEST_DEPTH`` records. Both
streams can transfer in the same cycle, and the usage record is then taken first. Records are
applied in the order taken. ``usg_ready`` is high while the FIFO has a free entry and ``rpt_ready``
while it has two, so a usage record offered beside a report always finds room ahead of it. Both are
low during reset, during initialisation and in the first cycle after initialisation ends.

Records of a port taken at or after its cutoff stay in the FIFO until the list is sealed, so a job
sees a frozen request table for its own port, and such a record counts for the next list. The
records taken before the cutoff still leave the FIFO after it, and the job starts only once they
have been applied. In the same way, records taken after the port's commit starts stay in the FIFO
until the commit is done, and the commit makes its first access only once every record taken
before it has been applied. A commit that runs while the port's job is queued waits only for the
records taken before that job's cutoff.

While a port's job or commit waits for its records, the port's records are taken ahead of those of
every other port. At most one job and one commit wait at a time, so such a wait covers the records
already in flight and the FIFOs of two ports, 43 records of a read and a write each. It lasts at
most 98 cycles while the context banks of those records are free.

Register map
------------

Offsets are byte addresses. The per-port registers of port *p* sit at ``REG_PORT_BASE`` (0x1000)
plus ``PORT_STRIDE`` (0x100) times *p* plus the offset in the second table. Reset values are
hexadecimal unless written with a thousands separator.

.. table:: Global registers

   ==================== =============== ====== =========== =========================================
   Name                 Offset          Access Reset       Fields
   ==================== =============== ====== =========== =========================================
   ``ID``               0x0000          RO     0x53470100  [31:0] ``BLOCK_ID``
   ``STATUS``           0x0004          RO     0           [0] ``INIT_DONE``, [1] ``IND_BUSY``
   ``PORT_ENABLE``      0x0008          RW     0           [7:0] one bit per port
   ``IRQ_STATUS``       0x000C          RO     0           [7:0] port *p* has an enabled error bit
   ``IRQ_ENABLE``       0x0010          RW     0           [7:0] one bit per port
   ``STAGE_WORD0``      0x0100          RW     0           staged context, see below
   ``STAGE_WORD1``      0x0104          RW     0           staged context
   ``STAGE_WORD2``      0x0108          RW     0           staged context
   ``STAGE_WORD3``      0x010C          RW     0           staged context
   ``STAGE_WORD4``      0x0110          RW     0           staged context
   ``STAGE_CMD``        0x0120          WO     none        [11:0] ``ALLOC_ID``, [13:12] ``OP``,
                                                           [31:16] ``TARGET``
   ``IND_CMD``          0x0140          WO     none        [11:0] ``ALLOC_ID``, [13:12] ``SPACE``
   ``IND_DATA0`` to 4   0x0150..0x0160  RO     0           word of the last ``IND_CMD``
   ==================== =============== ====== =========== =========================================

.. table:: Per-port registers

   ==================== =========== ====== =========== =============================================
   Name                 Offset      Access Reset       Fields
   ==================== =========== ====== =========== =============================================
   ``CAPACITY``         0x00        RW     155,520     [17:0] frame capacity in bytes
   ``GRANULE``          0x04        RW     0           [2:0] log2 of the granule in bytes
   ``CUTOFF``           0x08        RW     12,000      [15:0] cycles from the tick to the cutoff
   ``DEADLINE``         0x0C        RW     20,000      [15:0] cycles from the tick to the deadline
   ``MIN_GRANT``        0x10        RW     0x10        [17:0] smallest data grant in bytes
   ``REPORT_BYTES``     0x14        RW     0x4         [3:0] bytes of a report field
   ``OVERHEAD0`` to 3   0x18..0x24  RW     0           [11:0] burst overhead of profile 0 to 3
   ``GTD_BUDGET``       0x28        RW     139,968     [17:0] guaranteed bytes booked per slot
   ``LOOP_DELAY``       0x2C        RW     0           [3:0] report loop delay in frames
   ``SN_WINDOW``        0x30        RW     0           [17:0] serial-number window size in bytes
   ``SN_PERIOD``        0x34        RW     0           [15:0] serial-number window period in jobs
   ``RANGING_WINDOW``   0x38        RW     0           [17:0] ranging window size in bytes
   ``RANGING_PERIOD``   0x3C        RW     0           [15:0] ranging window period in jobs
   ``FRAME``            0x40        RO     0           [15:0] list frame of the last tick taken,
                                                       [16] ``TICKED``
   ``STAGE``            0x44        RO     0           [4:0] shadow FIFO level,
                                                       [31:16] last staged target
   ``JOB_CYCLES``       0x48        RO     0           [15:0] cutoff to seal of the last job,
                                                       [31:16] largest since reset
   ``ERR_STATUS``       0x50        W1C    0           [11:0] one bit per ``err_cause_e``
   ``ERR_ENABLE``       0x54        RW     0           [11:0] one bit per ``err_cause_e``
   ``ERR_COUNT0`` to 11 0x60..0x8C  RO, WC 0           [15:0] count of cause 0 to 11, saturating
   ==================== =========== ====== =========== =============================================

Registers with a number range repeat every 4 bytes. Offsets 0x4C, 0x58, 0x5C and 0x90 to 0xFF of a
port block are not in the map, and neither are the blocks of ports at or above ``NUM_PORTS``.

``TICKED`` is set by the first tick taken after reset and is cleared only by reset. The tick
inputs are registered, so ``FRAME`` and ``TICKED`` change two cycles after the cycle in which
``tick_valid`` is high. Both halves of ``JOB_CYCLES`` saturate at 0xFFFF. A write of
``ERR_STATUS`` clears each bit whose data bit and byte strobe are both 1. Any write of an
``ERR_COUNT`` register (WC) clears the whole counter, whatever its data and strobes.

Software changes ``CAPACITY``, ``GRANULE``, ``MIN_GRANT``, ``REPORT_BYTES``, the overheads,
``GTD_BUDGET`` and ``LOOP_DELAY`` of a port while the port is disabled, or it accepts that a job
running at that time may use the old or the new value of each. ``CUTOFF`` and ``DEADLINE`` are
taken at each tick. A write of ``SN_WINDOW`` or ``SN_PERIOD`` restarts the serial-number window
timer, and a write of either ranging register restarts the ranging timer.

Staging words and commands
~~~~~~~~~~~~~~~~~~~~~~~~~~

``STAGE_WORD0`` to ``STAGE_WORD4`` hold the context of the next staging command. They keep their
values after the command, so software rewrites only the words that change.

.. table:: Staging words and command fields

   ================ ======== ================ =====================================================
   Register         Bits     Field            Meaning
   ================ ======== ================ =====================================================
   ``STAGE_WORD0``  [17:0]   ``AB_MIN``       guaranteed bytes per service (ABmin)
   ``STAGE_WORD0``  [19:18]  ``SERVICE``      ``service_e``: 0 fixed, 1 assured, 2 non-assured,
                                              3 best effort
   ``STAGE_WORD0``  [20]     ``REPORTING``    status-reporting Alloc-ID
   ``STAGE_WORD0``  [21]     ``PREDICTIVE``   colorless grants go to the companion
   ``STAGE_WORD0``  [23:22]  ``PROFILE``      burst-profile index
   ``STAGE_WORD0``  [31:24]  ``WEIGHT``       surplus weight
   ``STAGE_WORD1``  [17:0]   ``AB_SUR``       largest surplus per list (ABsur)
   ``STAGE_WORD1``  [27:18]  ``ONU_ID``       ONU-ID
   ``STAGE_WORD2``  [10:0]   ``SI_MAX``       largest service interval in frames (SImax)
   ``STAGE_WORD2``  [21:11]  ``SI_MIN``       smallest surplus interval in frames (SImin)
   ``STAGE_WORD2``  [24:22]  ``RANGE``        flexible range in frames
   ``STAGE_WORD3``  [10:0]   ``OFFSET``       flexible offset in frames
   ``STAGE_WORD3``  [19:11]  ``COMPANION``    local index of the colorless companion, [12:11]
                                              at the small build
   ``STAGE_WORD4``  [17:0]   ``PRED_CAP``     cap of colorless grants and rate estimates in bytes
   ``STAGE_CMD``    [11:0]   ``ALLOC_ID``     Alloc-ID to change, its port field selects the FIFO
   ``STAGE_CMD``    [13:12]  ``OP``           ``commit_op_e``: 0 activate, 1 modify,
                                              2 deactivate, 3 rejected
   ``STAGE_CMD``    [31:16]  ``TARGET``       list frame whose tick commits the change
   ``IND_CMD``      [11:0]   ``ALLOC_ID``     Alloc-ID to read
   ``IND_CMD``      [13:12]  ``SPACE``        ``ind_space_e``: 0 context, 1 request,
                                              2 statistics, 3 rejected
   ================ ======== ================ =====================================================

Indirect read spaces
~~~~~~~~~~~~~~~~~~~~

``IND_CMD`` reads the context or the request state of an Alloc-ID, which are two parts of its
Alloc-ID word, or its statistics. The word is
the packed structure of ``sgn_pkg`` (``context_t``, ``request_t`` or ``stat_word_t``), zero-extended
to 160 bits and split over the data registers, with bits [31:0] in ``IND_DATA0`` and bits [159:128]
in ``IND_DATA4``. All five data registers change in the same cycle.

.. table:: Context word (``context_t``, 124 bits)

   =========== ================ ===================================================
   Bits        Field            Meaning
   =========== ================ ===================================================
   [123]       ``active``       the Alloc-ID is provisioned
   [122:121]   ``service``      ``SERVICE``
   [120]       ``reporting``    ``REPORTING``
   [119]       ``predictive``   ``PREDICTIVE``
   [118:109]   ``onu_id``       ``ONU_ID``
   [108:107]   ``profile``      ``PROFILE``
   [106:89]    ``ab_min``       ``AB_MIN``
   [88:71]     ``ab_sur``       ``AB_SUR``
   [70:60]     ``si_max``       ``SI_MAX``
   [59:49]     ``si_min``       ``SI_MIN``
   [48:38]     ``offset``       ``OFFSET``
   [37:35]     ``range``        ``RANGE``
   [34:27]     ``weight``       ``WEIGHT``
   [26:9]      ``pred_cap``     ``PRED_CAP``
   [8:0]       ``companion``    ``COMPANION``
   =========== ================ ===================================================

At the small build ``companion`` is 2 bits wide, so the context word has 117 bits and every field
above ``companion`` sits 7 bits lower than in the table (``active`` at bit 116).

.. table:: Request word (``request_t``, 77 bits)

   =========== ======================== ===========================================
   Bits        Field                    Meaning
   =========== ======================== ===========================================
   [76:53]     ``request``              bytes still asked for
   [52:37]     ``activation_frame``     list frame of the activation
   [36]        ``guard``                activation-frame check armed
   [35]        ``eligible``             eligibility as last written, see `Write-back`_
   [34]        ``queue_empty``          queue inferred empty (non-reporting only)
   [33:16]     ``rate``                 arrival estimate in bytes per frame
   [15:0]      ``last_report_frame``    frame of the last accepted report
   =========== ======================== ===========================================

.. table:: Statistics word (``stat_word_t``, 160 bits)

   =========== ============== =====================================================
   Bits        Field          Meaning
   =========== ============== =====================================================
   [159:112]   ``granted``    data bytes granted, wrapping
   [111:64]    ``used``       used bytes of usage records, wrapping
   [63:16]     ``idle``       idle bytes of usage records, wrapping
   [15:0]      ``misses``     SImax misses, saturating
   =========== ============== =====================================================

Frame timeline of a port
------------------------

A tick for frame *n* starts the work on list *L* = *n* + 1. In normal operation the port goes
through these steps once per frame:

1. The tick is taken. ``FRAME`` shows *L* and ``TICKED`` is set.
2. Once the port's previous job has sealed and the port has no entries left in the calendar
   insert queue, the shadow FIFO commits every entry due at *L* (see `Staging and commit`_).
3. The calendar walks wheel slot *L* mod ``WHEEL_SLOTS``, starting ``WALK_LEAD`` cycles before
   the cutoff, or after the commit when that comes later. Its SImax events set due bits and
   its SImin events set eligible bits.
4. Reports and usage records are applied as they arrive, and until the cutoff they all count for
   list *L*.
5. At the cutoff, ``CUTOFF`` cycles after the cycle in which ``tick_valid`` is high, the port's
   job is queued. A record taken in the cutoff cycle or later counts for the next list, and one
   taken in the cycle before it counts for *L*.
6. The job builds and seals list *L* into a free list buffer, and the list streams out.
7. At the deadline, ``DEADLINE`` cycles after the tick, a job that has not sealed is late.

``WALK_LEAD`` is 1,875 cycles, half of ``JOB_BUDGET``. The walk comes late in the frame because the
calendar keeps the SImax nodes it reads until the job's re-inserts take them, and a walk at the tick
would hold them through the whole wait for the cutoff (see `Walked-node table`_).

Jobs run one at a time. A queued job starts when it is the oldest in the queue, no job is running
and its own walk has ended. Jobs queue in cutoff order, and cutoffs in the same cycle queue in
ascending port order. A job never starts before its walk has ended, so a ``CUTOFF`` too short for
the commit and the walk only delays the job.

Software sets ``CUTOFF`` below ``DEADLINE`` and spaces the cutoffs of the ports at least
``JOB_BUDGET`` cycles apart. When a port's cutoff comes less than ``JOB_BUDGET`` cycles after the
last cutoff of another port whose enable bit is set, ``ERR_SPACING`` is flagged on the later port,
and its job is still queued. Jobs then run back to back while the walks of the later ports, which
start at their leads, stop the insert drain, so the insert queue can fill. An insert that finds it
full waits and flags ``ERR_QUEUE``, which delays its job and loses nothing. ``JOB_CYCLES`` records
the cycles from each cutoff to the seal of its list.

A list sealed in its deadline cycle or later still streams, with the late flag set in
``gnt_tuser``, and ``ERR_LATE`` is flagged at the seal.

Clearing a port's enable bit only stops it from taking ticks. The commit, walk, cutoff, job and
deadline of a tick already taken go ahead.

Special cases of the timeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

**Tick errors.** After the port has ticked once, a tick whose number is not the last one plus 1
flags ``ERR_TICK``. Its walk then covers count = min((*L* - last *L*) mod 2^16, ``WHEEL_SLOTS``)
frames, from *L* - count + 1 to *L*, one slot after another, before the port's next job. The
skipped frames *L* - count + 1 to *L* - 1 are walked before the commit and frame *L* after it, so
an event that the commit places in a skipped slot waits for its own frame instead of firing early.
A tick that repeats the last number gives count 0 and walks nothing, because slot *L* may already
hold an event booked ``WHEEL_SLOTS`` frames ahead. The first tick after reset walks one slot and is
no error.

**Overrun.** A tick that finds the port's previous job queued or running flags ``ERR_OVERRUN``. Its
commit and walk wait for that job to seal. A tick that comes while an earlier tick's commit or
walk is still pending also flags ``ERR_OVERRUN``. When neither that commit nor that walk has
started and its job has not been queued, the two merge into one commit at the newer *L* and one
walk that ends at it, capped at ``WHEEL_SLOTS`` slots. As for a tick error, the frames before *L*
are walked before the commit and *L* after it. Otherwise the new tick's commit and walk follow once
the earlier walk has ended. This holds also for a tick that comes while the skipped frames of the
earlier tick are walked ahead of its commit. The calendar keeps one open walk per port, and a
merged walk would start again from slots that the running one has already passed. When the earlier
tick's job has been queued, its commit and walk, skipped frames included, run first and the new
tick's wait for the seal, so the job sees no change that targets a later list.

**Walk timing.** A walk that waits for its lead starts at once when the port's job of *L* has been
queued, when the cutoff has been dropped or when a later tick of the port has been taken, so a
waiting walk never holds up a job or a commit of its own port. Commits go ahead of every walk of
another port that has not started. That includes a walk whose lead has come while its own port
commits, which then waits until no other port has a commit ready. Nothing changes the port's wheel
between the commit and the walk, because the port's previous job has linked its inserts and its next
job waits for the walk. A tick that finds the walk of the last list still waiting has found its
cutoff not yet come, so it flags ``ERR_SKIP`` as below and no ``ERR_OVERRUN``, and that walk runs
before the new tick's commit. Skipped frames of a tick error are walked right after the tick, ahead
of the commit as described above, and only the walk of *L* waits for its lead.

**Skip.** At the cutoff the job is skipped when the port's previous job has not sealed or when
neither list buffer of the port is free. A skipped job flags ``ERR_SKIP`` and touches nothing, so
its due bits stay set for the next job, which serves them. Every tick restarts the port's cutoff
and deadline counts. A cutoff that has not come when the next tick is taken is dropped and counted
as a skip, and a list that has not sealed by the next tick of its port is late. A skipped job leaves
``JOB_CYCLES`` unchanged.

Walked-node table
~~~~~~~~~~~~~~~~~

The calendar keeps each SImax node that a walk reads in a table of 160 entries shared by the
ports, so that the fixed pass can serve from it and the re-insert can write the node without
reading it. An entry is taken by the node's re-insert, forgotten by a commit of its Alloc-ID, and
dropped when its port starts its next walk. A port therefore holds nodes from the start of its
walk until its job's inserts have been linked. The table is invisible at the ports.

We size the table by this rule. Unless a tick drops the cutoff, every port walks slot *L* no earlier
than ``WALK_LEAD`` cycles before its cutoff, whatever ``CUTOFF`` and the tick stagger, because a
commit or another walk can only delay the walk. When the cutoffs of the enabled ports are spaced at
least ``JOB_BUDGET`` apart, as software must space them, and every job's inserts are linked
within 2 × ``JOB_BUDGET`` - ``WALK_LEAD`` = 5,625 cycles of its cutoff, a port starts its walk only
after the port two cutoffs before it has released its nodes. The calendar links an insert every
second cycle while no walk, commit or statistics read holds it, so the inserts keep up when one
job's inserts at two cycles each, the walk of the next port and the commits between two cutoffs
take at most ``JOB_BUDGET``. A job of 512 Alloc-IDs that all take surplus under SImax 1 posts
1,024 inserts, which take 2,048 cycles, and the next port's walk of its 512 SImax events about
1,040. The table then holds the nodes of at most two
ports, the one whose job runs or drains its inserts and the next in cutoff order. No fill is refused
when the SImax events walked for any two lists with neighbouring cutoffs number at most 160,
whatever ``CUTOFF``, the tick stagger, ``LOOP_DELAY`` or the number of Alloc-IDs provisioned. A job
that meets the headroom target seals within ``JOB_BUDGET`` of its cutoff and leaves 1,875 cycles for
its last inserts.

The second activity mix walks at most 73 SImax events for one list (``activity_fixed8``, ``make
test``), so two neighbouring lists need at most 146 entries. In ``activity_fixed8`` the cutoffs are
7,500 cycles apart and each port releases its nodes before the next one walks, so at every
``LOOP_DELAY`` and ``CUTOFF`` of the regression the table holds at most 73 entries, all of one
port, and refuses no fill.

Outside the rule the table can fill. That happens when two neighbouring lists walk more than 160
SImax events between them, after a skipped job, whose nodes stay until the port walks again, after
a catch-up walk, whose nodes stay until the walk of *L*, and when a late job or a slow insert drain
keeps its nodes past the next walks. A fill that finds no free entry is refused. Its node is read
again by its insert, and the fixed pass reads and writes the Alloc-ID word instead, so the refusal
costs accesses and changes no outcome. The activity tests count every refused fill.

Service types and parameters
----------------------------

Every Alloc-ID has one of four service types and is either status-reporting or non-reporting.
Fixed and non-reporting Alloc-IDs are called fixed-like, because they are served by the fixed pass
without looking at reports.

.. table:: Service types

   ================ ====================================== =====================================
   Type             Guaranteed part                        Surplus part
   ================ ====================================== =====================================
   fixed            ABmin every SImax, unconditional       none
   assured          ABmin every SImax, validated by report none
   non-assured      as assured                             non-assured tier, up to ABsur
   best effort      a poll of ABmin every SImax            best-effort tier, up to ABsur
   ================ ====================================== =====================================

Non-reporting assured, non-assured and best-effort Alloc-IDs get ABmin unconditionally like fixed
ones, and non-reporting non-assured and best-effort Alloc-IDs contend for surplus on the strength of
an inferred queue state. SImin limits how often an Alloc-ID can receive surplus.

**Granule.** The granule is 2^GRANULE bytes. Rounding up means ``round_up_granule`` (the next
multiple of the granule at or above the value) and rounding down means ``round_down_granule``.
Every data grant is a multiple of the granule.

**Base grant.** The base grant of an Alloc-ID is ABmin raised to ``MIN_GRANT`` and rounded up,
round_up(max(``AB_MIN``, ``MIN_GRANT``)).

**Booking amount.** The booking amount *k* of an Alloc-ID is its base grant plus the overhead of
its profile plus ``REPORT_BYTES`` when it is reporting. The calendar books *k* for every placement,
with the port's register values at the time the placement is posted.

Staging and commit
------------------

Software never writes a live context. It writes the staging words and then ``STAGE_CMD`` with an
Alloc-ID, an operation and a target list frame. The command goes into the shadow FIFO of the
Alloc-ID's port as {operation, local index, context, target}. ``STAGE_CMD`` is accepted during
initialisation.

A command is rejected with SLVERR when any of the following holds. Nothing is staged, and
``ERR_COMMIT`` of the port is flagged once:

* ``OP`` = 3, or ``wstrb`` is not ``4'hF``,
* the port's FIFO is full,
* ``TICKED`` is set and the target is at or before ``FRAME`` (already passed),
* the FIFO holds entries and the target is before the last staged target (an equal target is
  accepted),
* for activate and modify: ``SI_MAX`` or ``SI_MIN`` outside 1 to ``WHEEL_SLOTS``, ``OFFSET`` = 0,
  ``OFFSET`` + ``RANGE`` above ``SI_MAX``, ``AB_MIN`` = 0, ``AB_MIN`` above ``MAX_CAPACITY``, or
  ``WEIGHT`` = 0 for non-assured or best effort.

The last-staged check applies only while the FIFO holds entries. A port that has not staged for
more than 2^15 frames therefore still accepts commands, although its last staged target then
compares as being in the future. A command whose write completes in the two cycles before
``FRAME`` moves is checked against the old list frame. Its entry still commits at the tick that
moves ``FRAME``, so the outcome is the same as for a command written just before that tick.

At each tick the port's FIFO commits, in staging order, every entry at its head whose target is at
or before *L*. The targets in one FIFO never decrease, so an entry never waits behind a later one.
Each entry is applied as follows:

* **Activate.** The context becomes the staged one with ``active`` set. An Alloc-ID that was already
  active is first deactivated, and an indirect read that meets the commit can return the word
  before it, the deactivated word or the activated one. The request word is cleared except ``activation_frame`` = *L*,
  ``guard`` = 1 and ``eligible`` = 1, a non-assured or best-effort Alloc-ID has its bit set in the
  eligible map of its own tier only (``MAP_ELIGIBLE_NA`` or ``MAP_ELIGIBLE_BE``), the outstanding
  bytes and the statistics are cleared and the calendar places the first SImax event.
* **Modify.** For an active Alloc-ID the context becomes the staged one, the request word, the
  outstanding bytes and the statistics are kept, and the calendar adjusts the pending event. The nonzero and eligible bits of both tiers are
  cleared. A non-assured or best-effort Alloc-ID then gets the nonzero bit of its new tier, so the
  next demand pass offers the kept request in that tier, and the eligible bit of that tier when no
  SImin event of it is live. In its own tier only a surplus grant clears the eligible bit, and
  that grant posts the event, so an Alloc-ID without a live SImin event is eligible. A kept
  request of 0 costs one demand visit, whose write-back clears the nonzero bit again. A modify of
  an inactive Alloc-ID is dropped and flags ``ERR_COMMIT``.
* **Deactivate.** ``active`` is cleared and the rest of the context is kept. The request word is
  cleared, the SImax event is unlinked and its booking released, and every bitmap bit of the
  Alloc-ID is cleared. A deactivation of an inactive Alloc-ID changes nothing. The statistics are
  kept, granted bytes still owned by the SImax node included, until an activation clears them.

The commit completes before the walk of the same tick begins, so a change that targets *L* is seen
by the walk of slot *L* and by the job of list *L*. Nothing is granted to an Alloc-ID in its
deactivation list frame or after it, even with a report or a calendar event pending.

**When the FIFO has room.** The commit removes each entry from the FIFO as it applies it, so a
command staged while the commit runs can still find the FIFO full. ``STAGE`` shows the level at
every moment. The commit of a tick starts once the port's previous job has sealed, the port has no
insert pending and every record taken before the commit starts has been applied, but for those
that a queued job of the port holds until its seal. It then waits for the commit
or walk in progress, if any, and for the commits of other ports that are ready when the calendar is
free and come first in round-robin order, starting from the port after the last one served. No walk
is started while a commit is ready, so a commit waits for at most one walk. These bounds hold:

* A walk of one slot with *m* SImax events and *n* SImin events, of which *f* fire or are found
  dead and *r* are linked again, takes at most 2 × max(*m*, *n* + *f* + *r*) + 16 cycles. A port has at most 512
  events in each list, so no walk of one slot takes more than 2,064 cycles.
* A commit of *e* entries takes at most 64 × *e* + 16 cycles from its start.

When the port's previous job has sealed and linked its inserts before the tick and no port has a
catch-up walk pending, the entries due at *L* have therefore left the FIFO within
2,064 + 64 × *E* + 114 × *C* cycles of the tick, where *C* counts the commits served up to the
port's own and *E* their entries. Each commit served adds 16 cycles and at most 98 cycles of its
wait for records. With 16 entries due on every port that is 11,168 cycles.
Software that stages for a port sooner after its tick reads ``STAGE`` first.

Calendar
--------

Each Alloc-ID has one SImax event, which is idle, linked in a slot, or due (walked and awaiting
service). The event carries the frame of the previous service, the deadline (previous service +
SImax), the booked amount, and a carry flag and a missed flag. SImin events form a second, singly
linked set of lists on the same wheel.

**Flexible placement.** A placement with base frame *b* considers the frames *b* to *b* + ``RANGE``.
It takes the first frame *c* whose booked amount plus *k* is at most ``GTD_BUDGET``, or the least
booked frame when none fits (the first of equals), and adds *k* to the booked amount of *c*.
A slot's booked amount is wide enough to hold the bookings of every Alloc-ID of the port without
wrapping. Walking a slot clears its booked amount, and removing or moving an event subtracts its
own booked amount from its slot, floored at 0.

**Over budget.** A placement goes over budget when no candidate fits, so the frame it takes ends up
booked above ``GTD_BUDGET``. That is the case for a ``RANGE`` of 0 or a move whose one candidate is
booked above ``GTD_BUDGET`` - *k*, for a window whose every frame is, and for any placement whose
*k* alone exceeds ``GTD_BUDGET``. Only the placements that book can go over budget: an activation,
a served event, and the move or re-booking of a modify. A carried event and an SImin event book
nothing, and a modify that finds its event due, or leaves it in place with its booked amount
unchanged, places nothing. A re-booking has one candidate, the event's own frame, so it goes over
budget when the frame's booked amount after it is above ``GTD_BUDGET``. Each placement that goes
over budget flags ``ERR_BUDGET`` once on its port when the calendar makes it, which is during the
commit for an activation, a move or a re-booking and before the port's next commit for a served
event. ``GTD_BUDGET`` is taken when the placement is made.

While no placement of a port has gone over budget, no slot of the port is booked above
``GTD_BUDGET``. Every event due in a list then fits that list, so the SImax guarantee holds for the
port, when in addition:

* ``GTD_BUDGET`` plus both window sizes fits ``CAPACITY``,
* the port's jobs are neither skipped nor merged by a tick jump,
* the port has no more active Alloc-IDs than ``MAX_RECORDS`` minus its enabled windows, so the due
  events and the windows of a list have a record each, and
* every booking still linked was made with the current values of ``GTD_BUDGET``, ``CAPACITY``, the
  window sizes and the registers that enter *k*.

Software therefore treats ``ERR_BUDGET`` as an admission fault.

A port leaves the guarantee when one of these conditions fails. It returns once they all hold again,
every slot booked before that has been walked and none of its SImax events is carried, and each
Alloc-ID is then held to SImax from its activation or from its first record in a list built after
the return. A port without active Alloc-IDs has nothing booked, so it returns as soon as the
conditions hold.

**Admission.** First fit keeps every slot within ``GTD_BUDGET`` only while each window still has a
frame with room, and that depends on how software admits load. Software keeps these rules on every
port. They count every active Alloc-ID, whatever its service type and whether it reports or not,
because each has an SImax event that books *k* at every placement.

* ``GTD_BUDGET`` is ``CAPACITY`` minus ``SN_WINDOW`` and ``RANGING_WINDOW``, the largest value the
  guarantee allows. The reset value is 90% of the reset ``CAPACITY``, which would hold the load to
  81% of it, so software writes the register before it admits load.
* The sum of *k* / ``OFFSET`` over the port is at most 90% of ``GTD_BUDGET``. An event is placed
  ``OFFSET`` to ``OFFSET`` + ``RANGE`` frames after its last service, so a slot books at most 90% of
  the budget on average, and first fit moves the peaks into the tenth left over.
* ``RANGE`` is at least 2, which needs ``SI_MAX`` of at least 3. An Alloc-ID that wants service in
  every frame takes ``OFFSET`` 1 and ``RANGE`` 2, at the same cost *k*, and is served within three
  frames. ``SI_MAX`` 1 or 2 and ``RANGE`` 0 or 1 give a placement one or two candidates and are
  outside the rule.
* No *k* is above ``GTD_BUDGET`` / 16.
* A modify keeps ``SI_MAX`` and ``OFFSET`` and never raises *k*. A moved event has exactly one
  candidate and a re-booked one stays in its frame, whatever the ``RANGE``, so either can take a
  slot above ``GTD_BUDGET``. A modify can lower *k*, change ``RANGE`` up to ``SI_MAX`` - ``OFFSET``
  and change any field that does not enter *k*. A new interval or a larger ``AB_MIN``, or a change
  of ``PROFILE`` or ``REPORTING`` that raises *k*, is given by an activation, which places the
  event within its ``RANGE`` and clears the request word and the statistics.
* An activation of an active Alloc-ID starts a new instance, and the SImax bound starts again with
  it. Its first service comes in list *L* to *L* + ``RANGE``, which can be up to the old ``SI_MAX``
  plus the new ``RANGE`` frames after the last grant of the old instance. Software that needs the
  bound across the change targets a list *L* at most the new ``OFFSET`` frames after that grant,
  which keeps the gap within the new ``SI_MAX``.
* The sum is kept with the register values in force, so a change of ``GRANULE``, ``MIN_GRANT``, an
  overhead or ``REPORT_BYTES`` is checked against it first. A booking keeps the *k* of its
  placement, so such a change, or one of ``GTD_BUDGET``, takes the port out of the guarantee until
  the slots booked before it have been walked, which takes up to the longest ``SI_MAX`` of the port.

These rules are not a bound for every sequence of commits. First fit can still find a whole window
booked, for example when many Alloc-IDs are activated for one list frame on a loaded port, and
``ERR_BUDGET`` then reports the placement. ``fixed_guarantee`` and ``ingest_guarantee`` admit by
these rules up to 90% of ``GTD_BUDGET`` with churn, and fail on any over-budget placement and any
SImax miss. They keep both window sizes at 0 and ``GTD_BUDGET`` equal to ``CAPACITY``, stage at
most 16 activations for one list, and raise *k* only by an activation in place. Their modifies
change ``RANGE`` and ``ONU_ID`` only. ``modify_rebook`` and ``modify_full_slot`` check a raise, a
lowering and a move of one candidate against the reference model, with ``ERR_BUDGET``.

**Events.** The calendar changes an Alloc-ID's SImax event in five ways:

* An activation at *L* sets the previous service to *L* - ``OFFSET`` and the deadline to the
  previous service + ``SI_MAX``, and places the event with *b* = *L*. An event placed in frame *L*
  fires in list *L*, because slot *L* is walked right after the commit.
* A served event of list *L* first counts one miss when its deadline is before *L* and the missed
  flag is clear. The previous service then becomes *L*, the deadline *L* + ``SI_MAX``, both flags
  are cleared, and the event is placed with *b* = *L* + ``OFFSET``.
* A carried event of list *L* goes to frame *L* + 1, books nothing and sets the carry flag. When its
  deadline is at or before *L* and the missed flag is clear, one miss is counted and the missed flag
  is set.
* A modify at *L* that changes ``SI_MAX`` or ``OFFSET`` moves a linked event to exactly max(previous
  service + new ``OFFSET``, *L*), books the new *k* there, keeps its carry flag and sets the
  deadline to the previous service + new ``SI_MAX``. When that deadline is before *L* and the missed
  flag is clear, one miss is counted and the missed flag is set. A previous service that is not at
  or before *L* lies 2^15 or more frames back, as after a long carry across tick jumps. It counts as
  before *L*, so the event moves to *L* and its deadline counts as before *L* as well. A due event
  only takes the new deadline. When both are unchanged the event stays in its frame *f*. If it is
  linked, is not carried and its booked amount differs from the *k* of the modify, it is re-booked
  there: the booked amount of *f* becomes max(booked - old booked amount, 0) + *k*, the event's
  booked amount becomes *k*, and ``ERR_BUDGET`` is flagged when the new booked amount of *f* is
  above ``GTD_BUDGET``. The *k* of the modify is computed from the new context and the port's
  registers at the commit, so a modify that changes ``AB_MIN``, ``PROFILE`` or ``REPORTING``, or
  follows a change of ``MIN_GRANT``, the profile overheads or ``REPORT_BYTES``, re-books. Every
  modify also rewrites the node's copy of the fields that the fixed pass serves from (see
  `Fixed pass`_), wherever the event is.
* A deactivation unlinks the event and releases its booking.

A counted miss increments the statistics ``misses`` and flags ``ERR_MISS`` on the Alloc-ID's port.
No event is ever placed in a frame that has already been walked. A served event is placed at
*L* + 1 or later, and an ``SI_MAX`` of ``WHEEL_SLOTS`` with the same offset lands in the slot just
walked and fires ``WHEEL_SLOTS`` frames later. Every placement is at most SImax after the
previous service, so a grant made when the event fires keeps the SImax guarantee.

**SImin events.** After an Alloc-ID receives surplus in list *L* with ``SI_MIN`` above 1, an SImin
event is wanted at *L* + ``SI_MIN``. An idle SImin event is linked there. A linked one is never
moved. When the walk of frame *f* finds a live SImin event, the event is linked again at its wanted
frame *W* if *f* is before *W*. Otherwise it fires: it makes the Alloc-ID eligible and becomes idle,
so the next SImin event is linked anew however many frames later it is posted. The comparison is
made with the walked frame, not with the list frame of a catch-up walk, so an event walked exactly
2^15 frames before *W* fires, and so does one walked more than 2^15 frames before *W* while *W* is
still ahead of the list frame. With ``SI_MIN`` = 1 no event is posted and the Alloc-ID stays
eligible. A deactivation leaves a linked SImin event in place. When it fires it sets no bit, and a
later activation makes the Alloc-ID eligible on its own. When the new instance receives surplus
before that event fires, the event takes the new wanted frame and is live again, so it is linked
again at that frame when it fires, or makes the Alloc-ID eligible if the frame has come. An event is
live from its posting until it fires or the Alloc-ID is deactivated.

**Walk.** Walking frame *f* empties slot *f* mod ``WHEEL_SLOTS``. Each SImax event found there
becomes due. An event is urgent when its missed flag is set or its deadline modulo ``WHEEL_SLOTS``
equals the slot, that is, when this list is its last chance or has already passed it. Every urgent
event sets its Alloc-ID's bit in ``MAP_DUE_CARRY``, whatever the service type. Of the events that
can still wait, a fixed-like Alloc-ID sets its bit in ``MAP_DUE_FIXED``, carried or not, and any
other Alloc-ID sets it in ``MAP_DUE_OTHER``, because the demand pass serves it from its report. Each SImin event found there that fires sets the Alloc-ID's bit in the eligible
map of its own tier only, ``MAP_ELIGIBLE_NA`` for non-assured and ``MAP_ELIGIBLE_BE`` for best
effort. The tier is the ``SERVICE`` of the context when the event fires, because a modify that
changes ``SERVICE`` also changes the tier of a linked SImin event. A fixed or assured Alloc-ID has
no surplus tier, and its event sets no bit.

**Long gaps.** The state of an event never depends on how many frames its port has walked,
skipped or jumped. A due event stays due until a job serves or carries it. A linked event stays
linked until the first walk of its slot, whatever frame it was placed for, so an event that a
modify places more than ``WHEEL_SLOTS`` frames ahead fires at that walk, and an event that a
commit after a repeated tick number places in frame *L* fires ``WHEEL_SLOTS`` frames later. An
SImin event whose target is more than ``WHEEL_SLOTS`` frames ahead is linked again each time its
slot is walked, until its target has come.

A due event that waits long enough for its deadline to lie 2^15 or more frames back no longer
reads as late, although it has certainly missed. Once it has stayed due while its port walked
2^14 + ``ALLOCS_PER_PORT`` slots, its service or carry counts the miss when the missed flag is
clear, whatever its deadline reads. A tick past the wheel walks ``WHEEL_SLOTS`` slots however
many frames it passes.

Jobs post their events to an insert queue that the calendar drains in the background, in the order
posted. An insert counts as pending from the cycle its job posts it until the calendar has linked
it, and the next commit and walk of its port wait until none is pending. The order matters
for placement, because each placement sees the bookings of those before it.

Building a list
---------------

A job builds the list of one port for list frame *L*. It runs these phases one after another:

1. the fixed pass,
2. quiet windows,
3. the demand pass,
4. the colorless pass,
5. surplus, non-assured tier then best-effort tier,
6. the leftover pass,
7. write-back of request words and bitmaps, with the seal beside it.

The seal reads only the ledger, which no request changes once the job's last one has been
answered, and the write-back asks the ledger nothing. The seal therefore starts then and runs beside
the write-back. The list is sealed, and the job ends, when both are over.

Each phase asks the capacity ledger for allocations one at a time, and the ledger's answer is final.
The list depends only on the sequence of requests, which this section defines. The bitmaps are
those of the port. A bitmap scan visits the set bits of a snapshot taken at the start of the scan
in ascending local index. Every pass serves an Alloc-ID by the context it reads at the visit, and
an inactive Alloc-ID found by a pass is skipped and its bits in the scanned maps are cleared.

Capacity ledger
~~~~~~~~~~~~~~~

The ledger keeps the bytes used *U* and the record count *N*, both 0 at the start of the job, and a
present bit per Alloc-ID and per ONU-ID, all cleared at the start of the job. A data request names
an Alloc-ID *a*, its ONU *o*, profile *pr*, a byte count *x*, a report flag *f* and whether it is
whole or partial. The ledger computes:

* oh = ``OVERHEAD[pr]`` when *o* is not yet present, otherwise 0,
* rb = ``REPORT_BYTES`` when *f* is set and *a* has not yet been flagged in this list, otherwise 0,
* room = ``CAPACITY`` - *U* and avail = room - oh - rb.

It refuses the request when *a* is not yet present and *N* = ``MAX_RECORDS``, when *o* is not yet
present and room < oh + rb + ``MIN_GRANT``, or when avail is negative. A whole request is granted
*g* = *x* when *x* ≤ avail and *x* is either 0 or at least ``MIN_GRANT``, and is refused
otherwise.
A partial request is granted *g* = round_down(min(*x*, avail)) and is refused when *x* > 0 and
*g* < ``MIN_GRANT``. A request with *x* = 0 is a poll. It is granted 0 bytes and still makes *a*
and *o* present.

A grant adds oh + rb + *g* to *U* and *g* to *a*'s accumulated size. A first grant to *a* appends
*a* to *o*'s chain and increments *N*, and a first grant to *o* appends *o* to the ONU order and
fixes the burst profile to *pr*. A grant with *f* set marks *a* flagged. A refusal changes nothing.
All grants to one Alloc-ID merge into one record.

A window request carries only a size *x*. It is granted when *x* ≤ ``CAPACITY`` - *U* and *N* <
``MAX_RECORDS``, adds *x* to *U* and increments *N*. It pays no overhead and no report field.

Fixed pass
~~~~~~~~~~

The fixed pass scans ``MAP_DUE_CARRY`` and then ``MAP_DUE_FIXED``, so every Alloc-ID that must be
served in this list goes before those that can still wait, whatever its type. For each bit it
clears the bit and reads the Alloc-ID word. An active Alloc-ID is asked for its
guaranteed request *x*, whole, sized by the rules of the demand pass below. A grant posts a served
event and a refusal posts a carry event. When the guaranteed request of a reporting Alloc-ID is
granted with *g0* > 0 bytes, its ``request`` is lowered by *g0*, floored at 0, before the demand
pass reads it. Every grant of *g0* > 0 bytes in this pass adds *g0* to the outstanding bytes and
the granted delta of the word, or to the bytes of the SImax node when the visit is served from the
node. The fixed pass writes no other field of the request word and leaves
the nonzero bits alone, because the write-back of the next demand visit sets them from
``request``.

**Service from the node.** A non-reporting Alloc-ID that is not predictive is usually served
without reading its word. A reporting fixed Alloc-ID is always served from its word, because it
can keep a ``request`` from before a modify, which the pass lowers. Its SImax node carries a copy of what the pass needs (``SERVICE``, ``REPORTING``,
``ONU_ID``, ``PROFILE``, ``AB_MIN``, ``SI_MAX``, ``OFFSET`` and ``RANGE``), written by every
placement and rewritten by every commit of the Alloc-ID, and the calendar keeps the nodes that its
walk has read. When the node is still held, the pass takes the fields from it. Otherwise it reads
the word. A walk first drops every held node of its port, and a commit drops the node of its
Alloc-ID, so a held node always has the fields of the Alloc-ID's last commit. Commits and walks of a
port never overlap its job, so both give the same request. A held node whose granted bytes have
reached ``NODE_BYTES_FULL`` counts as not held, and its word is read. The granted bytes of a visit
served from the node stay in the node, see `Granted bytes in the SImax node`_. Visits served from
the node and visits that read the word keep the scan order between them, so the ledger requests,
the list and the inserts come out exactly as if every word had been read.

The guaranteed request never exceeds the base grant, the base grant never falls below
``MIN_GRANT``, and booking reserves it with its overhead and report field, so admitted guaranteed
load fits as booked. Placement serves an Alloc-ID about every ``OFFSET`` frames, not every
``SI_MAX`` frames, so software admits guaranteed load by *k* / ``OFFSET`` under the rules of
`Calendar`_ (Admission). A placement can still book a slot above ``GTD_BUDGET``, under those
rules or outside them, and it flags ``ERR_BUDGET``. When such a list runs out of capacity,
Alloc-IDs whose window reaches past it are refused before any at its deadline, and their carried
events are still served within SImax. An Alloc-ID misses SImax only when the urgent events of one list do not fit
``CAPACITY`` together.

Quiet windows
~~~~~~~~~~~~~

The serial-number window and the ranging window of a port each have a job counter and a deferral
counter, both 0 after reset and after a write of either of the window's registers. A window is off
while its size or period is 0, and its counters then stand still.

At every job after the fixed pass the serial-number window and then the ranging window are handled
in turn. The job counter is incremented, saturating at 0xFFFF. When it has reached the period, the
window is due and is requested from the ledger with its size. A granted window clears both
counters. A refused window is deferred to the next job and increments the deferral counter. When
the deferral counter reaches the period, ``ERR_WINDOW`` is flagged and the deferral counter
restarts from 0. Windows follow the fixed pass, so a window never pushes out a fixed grant. Software
keeps ``GTD_BUDGET`` plus the two window sizes within ``CAPACITY``, so a window cannot cost an
assured Alloc-ID its SImax either.

Demand pass
~~~~~~~~~~~

The demand pass scans the union of ``MAP_DUE_OTHER``, ``MAP_NONZERO_NA`` AND ``MAP_ELIGIBLE_NA``,
and ``MAP_NONZERO_BE`` AND ``MAP_ELIGIBLE_BE``. It reads the context and request word of each
Alloc-ID once and does three things.

First, when the Alloc-ID's bit in ``MAP_DUE_OTHER`` is set, the bit is cleared and the guaranteed
request *x* is sent, whole. The fixed pass sizes its requests by the same rules:

* a reporting assured or non-assured Alloc-ID with ``request`` = 0 gets a poll with the report
  flag,
* a reporting assured or non-assured Alloc-ID with a nonzero ``request`` asks for
  round_up(max(min(``AB_MIN``, ``request``), ``MIN_GRANT``)) with the report flag. A small
  remaining request below the minimum grant is thus raised to the minimum grant rounded up, so an
  assured Alloc-ID is never silenced by it,
* a reporting best-effort Alloc-ID asks for its base grant with the report flag,
* a fixed-like Alloc-ID (changed by a modify since its event was walked) asks for its base grant
  with the report flag equal to ``REPORTING``.

A grant posts a served event and a refusal posts a carry event. The guaranteed bytes *g0* are the
granted bytes, 0 for a poll, a refusal, or an Alloc-ID that is not due in the demand pass. An
Alloc-ID served by the fixed pass is visited here only through its nonzero and eligible bits, and
its ``request`` already excludes what the fixed pass granted.

Second, the remaining request is left = max(``request`` - *g0*, 0). A non-assured or best-effort
Alloc-ID whose eligible bit of its tier is set and whose demand *d* = round_down(min(``AB_SUR``,
left)) is at least ``MIN_GRANT`` becomes a contender of its tier, in visit order. A demand below
``MIN_GRANT`` makes no contender, and such a request is served at the Alloc-ID's next SImax event.

Third, a predictive reporting Alloc-ID whose guaranteed request is granted is noted for the colorless
pass. The fixed pass notes the predictive reporting Alloc-IDs that it grants in the same way, so
every served event of a predictive reporting Alloc-ID is noted exactly once, and a visit that is not
due notes nothing. A non-reporting predictive Alloc-ID gets no colorless grant.

Colorless pass
~~~~~~~~~~~~~~

The colorless pass runs only when ``LOOP_DELAY`` is not 0. It visits the noted Alloc-IDs in the
order noted, those of the fixed pass first. For a predictive Alloc-ID *A* with companion *B* (local
index ``COMPANION`` on the same port), a colorless grant is made only when *B*'s own context is
active and has the same ONU-ID as *A*. Its size is

   *x* = round_down(min(``PRED_CAP`` of *A*, ``rate`` of *B* × *E*)),

where *E* = (*L* - ``last_report_frame`` of *A*) mod 2^16, clamped to 1 to 15. When *x* is not 0,
a partial request of *x* bytes without the report flag is sent for *B* with *B*'s ONU-ID and
profile. A colorless grant changes no request word and posts no event, and its bytes are added
to the companion's outstanding bytes and granted delta. It comes after all
guaranteed grants and ahead of surplus.

Surplus
~~~~~~~

The non-assured tier is settled first and the best-effort tier second, each against the ledger's
remainder *R* = ``CAPACITY`` - *U* at the start of the tier. Contender *i* of a tier has demand
*d*\ :sub:`i`, weight *w*\ :sub:`i` and a fixed cost *c*\ :sub:`i`. The cost is the overhead of its
profile when its ONU is not yet present in the ledger and it is the first contender of that ONU in
the tier, plus ``REPORT_BYTES`` when it is reporting and not yet flagged. When that ONU has more
than one contender in the tier, the overhead is also held, *h*\ :sub:`i` = overhead. Otherwise
*h*\ :sub:`i` = 0.

For a ceiling *C* the share of contender *i* is s\ :sub:`i`\ (*C*) = round_down(min(*d*\ :sub:`i`,
*C* × *w*\ :sub:`i`)), set to 0 when it is below ``MIN_GRANT``. The total is the sum over the
contenders of s\ :sub:`i`\ (*C*) + *c*\ :sub:`i` when the share is nonzero and of
*h*\ :sub:`i` when it is 0. A dropped share thus drops its report field, and it drops its overhead
only when no other contender of the tier can open the burst. The ledger charges an ONU's overhead
to the first of its contenders whose share survives, which need not be the one that carries it
here, and the total counts the overhead whenever the ledger can charge it. The final pass is
therefore never cut short for want of bytes. An overhead held for an ONU whose shares all drop
stays unused by the tier and goes to the leftover pass.

The total never decreases as *C* grows. The tier uses the largest *C* in 0 to 2^18 - 1 whose total
is at most *R*, or 0 when even the total at 0 exceeds *R*. It is found by an eight-way search
that evaluates eight ceilings per read of the contender list and settles three bits of *C* each
time. At *C* = 2^18 - 1
every share equals its demand. A tier whose total at that ceiling exceeds *R* is in overload, and
when the non-assured tier is in overload the best-effort tier gets nothing in that job, the leftover
pass included.

The tier's final pass then sends, in contender order, a partial request with the report flag equal
to ``REPORTING`` for every contender with a nonzero share.

Leftover pass
~~~~~~~~~~~~~

The ledger is the authority, so the bytes that the ceiling's rounding left over are offered
again. Each port keeps a round-robin pointer per tier, 0 after reset. The leftover pass visits the
non-assured contenders and then the best-effort ones, each tier in ascending local index starting
from its pointer and wrapping. Every contender that has received less surplus than its demand in
this job asks for the difference, partial, with the report flag equal to ``REPORTING``. Afterwards
a tier's pointer moves to one past the last contender that received bytes in the leftover pass, or
stays when none did. The pointer moves on every frame in which rounding leaves bytes over, so those
bytes are shared evenly over time.

Write-back
~~~~~~~~~~

Every Alloc-ID visited by the demand pass has its request word written back in visit order, with
``request`` = max(left - surplus received, 0), where surplus received counts its final-pass and
leftover grants. Its guaranteed and surplus bytes of the list are added to its outstanding
bytes and granted delta. Its nonzero bit in its own tier becomes ``request`` ≠ 0, and its nonzero and
eligible bits in any tier that is not its own are cleared. An Alloc-ID that received surplus with
``SI_MIN`` above 1 loses its eligible bit, gets ``eligible`` = 0 in its request word and posts an
SImin event.
The walk sets the eligible bit again without writing the request word, so ``eligible`` in an
indirect read shows the value last written. An activation writes 1 and a deactivation clears the
whole request word, and no other write changes ``eligible``.

The SImax events of a job are posted in this order: the fixed pass in its visit order, then the
demand pass in its visit order.

Seal and stream
~~~~~~~~~~~~~~~

The seal lays out the list with a running byte offset that starts at 0. Granted windows come first,
in the order granted, each starting at the offset and adding its size. Then come the ONUs in order
of first appearance. Each adds the overhead of its burst profile to the offset, and then each of its
Alloc-IDs in order of first appearance gives one record with ``start`` at the offset, ``size`` the
accumulated size, ``profile`` the burst profile and ``report`` the flagged bit. The record adds its
size and, when flagged, ``REPORT_BYTES`` to the offset. The final offset equals *U*, so bursts
never overlap and the list never exceeds ``CAPACITY``. The list goes into a free buffer of the
port. It counts as sealed, and streams out, only once the write-back is over too, so records of the
port wait in its FIFO until every request word of the job has been written, and ``JOB_CYCLES`` ends
at the later of the two.

Reports, usage and outstanding bytes
------------------------------------

The bytes outstanding for an Alloc-ID are the bytes granted to it whose usage has not come back
yet. They are kept as a 32-bit field of its Alloc-ID word, modulo 2^32, and read as a signed
value that is treated as 0 when negative. Every grant raises them by its size when the list that
holds it is built, and every usage record that adds its bytes to the statistics lowers them by used
+ idle. The activation clears them, so they count only the current instance. They therefore equal
granted - used - idle of the statistics word for as long as that difference stays within
±2^31.

A report on port *p* is handled in this order:

1. a port field other than *p* flags ``ERR_MALFORMED`` and drops the report,
2. an inactive, fixed or non-reporting Alloc-ID flags ``ERR_DROPPED`` and drops it,
3. with ``guard`` set, a ``rpt_frame`` before ``activation_frame`` flags ``ERR_DROPPED`` and drops
   it,
4. otherwise ``request`` = max(``rpt_bytes`` - outstanding, 0), ``last_report_frame`` =
   ``rpt_frame``, and for non-assured and best effort the nonzero bit becomes ``request`` ≠ 0.

Subtracting the outstanding bytes keeps a report loop of several frames from granting one backlog
more than once.

A usage record on port *p* is handled in this order:

1. a port field other than *p* flags ``ERR_MALFORMED`` and drops the record,
2. for an inactive Alloc-ID the used and idle bytes are added to the statistics and nothing else
   changes,
3. with ``guard`` set, a ``usg_frame`` before ``activation_frame`` flags ``ERR_DROPPED`` and drops
   it,
4. otherwise ``guard`` is cleared, the used and idle bytes are added to the statistics, and the
   rate and the queue state are updated as below.

**Guard bit.** The activation sets ``guard``, and the first accepted usage record clears it. Frames
are compared with ``activation_frame`` only while it is set, so late records of an earlier instance
are dropped while an Alloc-ID active for more than 2^15 frames (4.1 s) keeps receiving reports.
Every active Alloc-ID is polled at least once per SImax, so the guard clears within SImax frames of
the activation plus the report loop delay.

**Empty-queue inference.** For a non-reporting assured, non-assured or best-effort Alloc-ID an
accepted usage record with used + idle > 0 sets the queue state. Idle = 0 means the burst filled
its allocation, so ``queue_empty`` = 0 and ``request`` = 2^24 - 1 (backlogged). Idle > 0, one byte
short included, means the queue ran dry, so ``queue_empty`` = 1 and ``request`` = 0 until the next
poll's usage record. For non-assured and best effort the nonzero bit follows ``request``.

**Rate estimate.** Every accepted usage record with used + idle > 0 updates ``rate`` of its own
Alloc-ID, which is read when the Alloc-ID is some predictive Alloc-ID's companion. With
*E*\ :sub:`d` = ``LOOP_DELAY`` clamped to 1 to 15 and a cap of the Alloc-ID's own ``PRED_CAP``:

* idle > 0: ``rate`` = min(cap, (used × RECIP[*E*\ :sub:`d`]) >> 16), where RECIP[*e*] =
  ceil(2^16 / *e*), because idle fill shows that the allocation exceeded what arrived,
* idle = 0: ``rate`` = min(cap, ``rate`` + (``rate`` >> 1) + 2^GRANULE).

Report buffer
~~~~~~~~~~~~~

Most records are not written to the Alloc-ID word when they are taken. Each port has a report
buffer of 32 entries, and an entry holds the records of one Alloc-ID: at most one report and one
usage record, in the order taken. A record taken from the input FIFO goes into the entry of its
Alloc-ID when that entry has no record of its kind yet, or into a free entry when its Alloc-ID has
none. A record that finds its kind already held, or no free entry, is applied at once by a read and
a write of the word, and the held records of its Alloc-ID are applied ahead of it in the same
access. A record whose Alloc-ID has an earlier record still being applied at once is applied at once
too, so the two keep their order. A malformed record is never held. The ``LOOP_DELAY`` and ``GRANULE`` that a held usage record needs for the
rate estimate are taken from the registers when the record is taken.

We keep the buffer invisible at the ports. Every access to an Alloc-ID word applies the held
records of that Alloc-ID in the order taken, by the rules above, before it uses the word: indirect
reads of all three spaces, commits, the read-modify-write of a record applied at once, and every
read of a job (fixed pass, demand pass and the colorless pass reading a companion's ``rate``).
Lists, request words, statistics and the guard bit are therefore what they would be with every
record applied when taken, and the activation frame check of each held record sees the ``guard``
that the records before it left. The records stay held until some write of the word takes them
along, and only then are they removed from the buffer. A held Alloc-ID is also added to the next
demand scan of its port, so the write-back of its visit takes the records along. The visit of an
Alloc-ID that is in the scan for this reason alone requests nothing from the ledger, so it changes
no list. Records held for an Alloc-ID that is inactive at its visit are written by a read and a
write once the port's list is sealed.

The buffer changes two things seen at the ports:

* ``ERR_DROPPED`` of a held record is flagged when the write that takes the record along happens,
  not when the record is taken. That is the write-back of the Alloc-ID in its port's next job, a
  commit of the Alloc-ID, or a later record of the Alloc-ID that is applied at once. The count is
  the same as without the buffer, because the record is judged by the word it would have been
  applied to. A record dropped before any write takes it along is counted once, at that write.
* A reset loses the held records with the rest of the ingest state, as it loses the records in the
  input FIFOs. A reset with every entry in use leaves the buffer empty.

Commits see the held records applied, so a report held before a deactivation is judged by the
active context (accepted, then cleared by the deactivation), and a report held before a modify is
judged by the old ``SERVICE`` and ``REPORTING``. Records taken after the commit are judged by the
new context.

Granted bytes in the SImax node
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A grant that the fixed pass serves from the node is not written to the word. Its bytes are owned
by the Alloc-ID's SImax node, in a 20-bit field that the re-insert writes with the rest of the
node, so a node-served grant costs no word access. Every byte granted to an Alloc-ID is therefore
in exactly one place: the statistics word, the deltas of its word, or its node.

The bytes move as follows:

* A grant served from the node adds *g* to the node's bytes.
* A fixed-pass visit that reads the word of a held node adds the node's bytes to the outstanding
  bytes and the granted delta of the word, together with its own grant, and the re-insert writes
  the node with no bytes. A held node whose bytes have reached ``NODE_BYTES_FULL`` = 3 × 2^18 is
  read this way instead of being served from the node.
* A fixed-pass visit that reads the word of a node the table does not hold adds only its own grant
  to the word, and the node keeps what it owns. The calendar reads the node back before it links
  the event.
* A carried event keeps its node, bytes included.
* A modify adds the node's bytes to the outstanding bytes and the granted delta of the word in an
  access of the commit, after the commit's own word accesses, and the node is rewritten with none.
  The commit is not done until the word bank has taken that access.
* A deactivation leaves the bytes in the idle node, where statistics reads still count them, and
  an activation clears them without adding them anywhere, together with the statistics and the
  outstanding bytes.

Nothing else writes node bytes into a word, because a job's visit holds a whole copy of the word
from its read to its write-back and would overwrite a change made in between. The fixed pass and
the commit are the only accesses that serialise with the job of the Alloc-ID's port.

A grant is below 2^18 bytes and a node at ``NODE_BYTES_FULL`` or above takes no further grant, so
node bytes stay below 2^20. A stored delta is below 2^23, so adding node bytes and a grant to it
stays below 2^24 and no delta wraps.

While node-served, a non-reporting Alloc-ID's outstanding bytes in its word lag its grants by the
node's bytes. A non-reporting Alloc-ID takes no reports, every modify moves the bytes into the
word and an activation clears them, so no report ever sees the lag.

Node bytes are invisible at the ports, except that a statistics read counts them. The
initialisation sweep clears every node, so after a reset the statistics start from the sweep's
zeros like every other counter.

Statistics, errors and the interrupt
------------------------------------

Each Alloc-ID has a statistics word with 48-bit ``granted``, ``used`` and ``idle`` counters, which
wrap, and a 16-bit ``misses`` counter, which saturates. The byte counters of an Alloc-ID are the sum
of its statistics word in ``sgn_stat`` and three deltas held in its Alloc-ID word:

* The job that builds a list adds each Alloc-ID's granted bytes to its granted delta when it
  writes the word back, between the port's cutoff and the first beat of the list. A colorless
  grant is added to the companion's word in the same job.
* A usage record adds its used and idle bytes to the deltas when it is applied.
* A write that leaves any delta at 2^23 or above sends all three to the statistics word and
  stores them zero. A delta is 24 bits wide and an addition is below 2^20, so no delta wraps.
* The granted bytes of a fixed grant served from the SImax node are kept in the node until a
  fixed-pass visit or a modify moves them into the word, see `Granted bytes in the SImax node`_.
* The activation clears the statistics word, the deltas and the node bytes together.

Misses are counted in the statistics word when the calendar counts them.

An indirect statistics read first takes the node bytes of its Alloc-ID from the calendar. It
waits until the port has no calendar insert pending, no fixed-pass write on its way to the word
bank and no commit running, and meanwhile the fixed pass starts no visit that moves node bytes
into a word. The bytes are taken from the walked-node table when it holds the node, otherwise from
the node RAM. Until the read has passed the word bank, the calendar links, walks and commits
nothing and no commit access reaches a word. The read then passes through the word bank of its
port like any other access, and every flush and activation of that bank reaches ``sgn_stat`` in
bank order on one channel. The read takes the deltas at its place in that order, adds the node
bytes to the granted delta and sends them on the same channel, and ``sgn_stat`` answers the
statistics word plus those deltas. A delta is therefore counted exactly once, whether its flush
comes just before or just after the read, and node bytes are counted once, whether their move
into the word comes before or after the read. The read changes neither the word, the node nor the
statistics, so it never disturbs a job that holds a copy of the word. A read during a port's job,
from its cutoff to the first beat of its list, may include any part of that list's grants.

Each error cause of ``err_cause_e`` has, per port, a status bit in ``ERR_STATUS``, an enable bit in
``ERR_ENABLE`` and a 16-bit saturating counter in ``ERR_COUNT``\ *n*. An error pulse sets the status
bit and increments the counter by one. No error stops the block.

.. table:: Error causes

   ===== =================== ====================================== ================================
   Bit   Cause               Flagged when                           Outcome
   ===== =================== ====================================== ================================
   0     ``ERR_TICK``        tick number does not follow the last   catch-up walk of skipped slots
   1     ``ERR_OVERRUN``     tick while the previous job is queued  commit and walk wait, or merge
                             or running, or while an earlier
                             commit or walk is pending
   2     ``ERR_LATE``        list sealed at or after its deadline   list streams with late set
   3     ``ERR_SPACING``     cutoff within ``JOB_BUDGET`` of        job still queued
                             another port's cutoff
   4     ``ERR_SKIP``        job skipped or cutoff dropped          nothing touched, due bits kept
   5     ``ERR_COMMIT``      ``STAGE_CMD`` rejected, or modify of   SLVERR, or entry dropped
                             an inactive Alloc-ID at commit
   6     ``ERR_MISS``        SImax miss counted                     ``misses`` incremented
   7     ``ERR_MALFORMED``   report or usage for another port       record dropped
   8     ``ERR_DROPPED``     record of an inactive, fixed or        record dropped
                             non-reporting Alloc-ID, or framed
                             before its activation
   9     ``ERR_WINDOW``      window deferred for a whole period     window stays due
   10    ``ERR_QUEUE``       calendar insert waits for room in a    insert waits, nothing lost
                             full insert queue
   11    ``ERR_BUDGET``      a placement books a slot above         slot taken, SImax not assured
                             ``GTD_BUDGET``                         on the port
   ===== =================== ====================================== ================================

``ERR_QUEUE`` is flagged once per waiting insert, on the insert's port. The statistics queue only
holds its sources back when it is full, which flags nothing. A word bank whose flushes wait for
that queue takes no further access until it has room for them. ``IRQ_STATUS`` bit *p* is the
OR of ``ERR_STATUS[p]`` AND ``ERR_ENABLE[p]``, and ``irq`` is the OR of ``IRQ_STATUS`` AND
``IRQ_ENABLE``. An error pulse in the same cycle as a write that clears its status bit leaves the
bit set, and in the same cycle as a write that clears its counter leaves the counter at 1.

Where requests meet
-------------------

Requests that can reach one address or resource in the same period are listed here with their
outcome. Where the order is free, the outcome holds in every order.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - Two commits of one Alloc-ID at one tick
     - Applied in staging order. An activation followed by a deactivation leaves the Alloc-ID
       inactive with cleared statistics.
   * - A staging command and the commit of its port
     - Order free. A command accepted after the tick targets a later frame, so the commit never
       takes it.
   * - A report or usage record and a commit of the same Alloc-ID
     - A record taken before the port's commit starts is applied before it, whether it is held in
       the report buffer or not, unless it is taken at or after the cutoff of a job of the port
       that is queued, which holds it until the seal. A record taken later is applied after the
       commit. The commit waits for every other record taken before it starts, those still in the
       FIFO included. A held record that the commit drops flags ``ERR_DROPPED`` at the commit.
   * - A report or usage record and the job of its port
     - A record taken at or after the cutoff waits in the port's FIFO until the list is sealed. A
       record taken before the cutoff is applied before the job starts, including one still in
       the FIFO at the cutoff, and records held in the report buffer are applied before every
       read of the job.
   * - Two records of one Alloc-ID, back to back on its port
     - Applied in the order taken, whether held or applied at once. The later record is judged by
       the request word that the earlier one left, guard bit included.
   * - A held record and a read-modify-write of a later record of its Alloc-ID
     - The held records are applied first in the same access and leave the buffer with it.
   * - A held usage record and the colorless pass reading its Alloc-ID as a companion
     - ``rate`` is read with the held usage record applied.
   * - A statistics read and a fixed-pass visit that moves node bytes into the word
     - The read waits for the move's insert and write-back to finish, and a move not yet started
       waits for the read, so the bytes are counted once.
   * - A statistics read and a grant served from the node
     - Order free. The grant belongs to the list being built and may or may not be included.
   * - A statistics read and a commit of the same port
     - The read waits for a running commit, and a commit that starts meanwhile waits for the read.
       The answer is the statistics before or after the commit, never between.
   * - A node-byte move of a modify and a report or usage record of the Alloc-ID
     - Bank order. Both add to the word in one access each.
   * - An indirect read and a held record of its Alloc-ID
     - The word is returned with the held records applied. A record taken in the cycles around
       the read may or may not be included, as for a record applied at once.
   * - An indirect read and a job or a commit
     - Order free. The word returned is whole, as it stood before or after each update.
   * - A statistics read and a flush, usage record or activation of the same Alloc-ID
     - Bank order. The read answers the statistics word plus the deltas held in the Alloc-ID word
       at its place in that order and the node bytes, so every delta is counted once.
   * - A statistics read and a miss of the same Alloc-ID
     - Queue order in ``sgn_stat``, which is the order of their handshakes into it. A read and a
       miss taken in the same cycle are queued with the read first.
   * - Cutoffs of two ports
     - Cutoff order, and in one cycle the lower port first.
   * - A walk set and an engine clear of one bitmap bit
     - They never meet on one port, because a port's walk waits for its job to seal and its job
       waits for its walk. A set and a clear of one bit in one cycle leave it clear.
   * - Two inserts into one slot
     - Both are linked, in queue order, and the later placement sees the earlier booking.
   * - Two SImin events wanted for one Alloc-ID
     - The linked event is never moved, see `Calendar`_.
   * - An AXI read and write of one register in one cycle
     - Order free. The read returns the whole old or the whole new value.
   * - An error pulse and a clearing write
     - The status bit stays set and the counter reads 1.

Reset and initialisation
------------------------

The block has one clock domain and one reset, so a reset always resets the whole block. ``rst_n``
is synchronous and active low. In every cycle where it is sampled low, every control flop returns
to its reset value, ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``, ``s_axi_bvalid``,
``s_axi_rvalid``, ``gnt_tvalid``, ``rpt_ready``, ``usg_ready`` and ``irq`` are low, and ticks are
ignored.

A reset in mid-traffic loses everything in flight: staged entries, queued and running jobs, lists
in the buffers, and records in the input FIFOs and the report buffers. A list that was streaming stops without its
``gnt_tlast`` beat, and the framer discards it. Registers return to their reset values, ``TICKED``
is cleared, and error status, counters, pointers and window counters return to 0.

After reset an initialisation sweep clears every context and request word, every wheel head, event
node and booking word, and every statistics word. ``STATUS.INIT_DONE`` becomes 1 when the sweep has
ended, and software waits for it rather than counting cycles. Until then ticks are ignored,
``rpt_ready`` and ``usg_ready`` stay low, and an ``IND_CMD`` holds its B response until the sweep
has ended and the word has been read. Other register accesses, ``STAGE_CMD`` included, work during
the sweep.

In the first cycle after reset an AXI transfer is accepted in that cycle or a later one and
completes normally with reset values, a tick is ignored, no stream beat is offered and no report or
usage record is taken.

Activity accounting
-------------------

An SRAM access is one enabled port cycle of an ``sgn_ram_sp`` or ``sgn_ram_1r1w`` instance, so a
read-modify-write counts two and a 1R1W cycle with both ports enabled counts two. Every RAM wrapper
instance of the block counts: Alloc-ID words, wheel heads, links, booking, the insert queue, the
contender list, the ledger tables, the list buffers, the statistics banks and their queue, and any
other.

The figure is measured at the top level in two mixes. Both have 5% of the Alloc-IDs reporting (26
per port, with traffic) and the rest fixed and non-reporting with their SImax events running. In
the first the fixed SImax values are spread from 16 to 512 frames, and in the second every fixed
SImax is 8, which gives about 60 fixed services per port frame. The total over every port frame of
the measurement must stay below the sum, over the same port frames, of 4 per due or reporting
Alloc-ID plus 64. The count of each RAM is reported beside the total.

A port frame runs from one tick of the port to the next. An Alloc-ID counts once in a port frame
when any of these holds:

* its SImax event was walked or carried for that list, so it is due,
* it is status-reporting and a report of it was accepted in that frame,
* it is status-reporting and its request is nonzero at the cutoff of the frame's job.

The request at the cutoff is the one this document defines with every record taken before the
cutoff applied, not the value held in the design, which can lag while records wait in the report
buffer. A
non-reporting Alloc-ID counts only when it is due, even while a full burst has marked its queue
backlogged, and a fixed Alloc-ID never counts as reporting.

The scheduling bitmaps are flops, so walks, reports and jobs set and clear single bits without a
RAM access. The context, request state, outstanding bytes and statistics deltas of an Alloc-ID
share one word, so a visit reads it in one access and writes it back in one. A record held in the
report buffer costs no access of its own, because the write-back of the next visit takes it along,
and a record applied at once reads and writes the word once. The statistics RAM is accessed only for flushes, misses,
activations and indirect reads. Other accesses are left out wherever flops already hold
the answer:

* The statistics event queue and the calendar insert queue hand an event straight to a flop FIFO
  at their head while their RAM is empty, of eight entries for statistics and 64 for inserts. Each
  queue RAM is written and read only behind a deeper backlog. The insert head is sized to hold
  every insert of one job, because the passes post up to one insert a cycle while the drain links
  one every second cycle and stops while a walk or commit holds the calendar. A job that posts at
  most 64 inserts into an empty queue therefore never reaches the queue RAM. A job of the second
  mix posts about 60.
* The calendar keeps the SImax nodes that a walk reads, up to 160 of them for all ports, until
  their re-insert. The fixed pass serves a fixed-like Alloc-ID from its held node, and its granted
  bytes stay in the node, which the re-insert writes anyway. A fixed service therefore costs its
  node read by the walk, its re-insert and a share of the slot words, besides its usage record.
  The insert takes its node from the table and writes the whole node, so it reads no node. A node
  that found no room, or whose port walks again before its insert (after a skipped job or a walk
  split by a tick jump), is read by its insert, and the fixed pass then reads and writes the word.
  A node whose bytes reach ``NODE_BYTES_FULL`` costs one word read and write, about once every
  786,432 bytes granted. A modify of a node with bytes costs one more read and write of the word, and a
  statistics read reads the node only when the table does not hold it.
* A walk reads one SImax node of its port for each slot it walks, which bounds how long a due node
  can wait without a write per walked event. In normal operation it writes none back.
* A placement reads no slot word that the placement before it left in the calendar's word cache,
  so a run of inserts into one word reads and writes the word once. The held node of a run is
  written once with both links, and the old tail of a slot once per run.
* The byte sums, chain links and burst entries of the first 96 Alloc-IDs and the first 96 bursts
  of a job are held in ledger flops, so a job of up to 96 Alloc-IDs makes no ledger RAM access.
  The front must hold the largest list of the second mix. That list has 77 records in
  ``activity_fixed8`` (``make test``, 361 lists), and the front is that size rounded up to a
  multiple of 32, which leaves about a quarter for lists that vary with the traffic. An Alloc-ID
  slot has 38 flops (valid bit, local index, byte sum and link) and a burst slot 43 (valid bit,
  ONU-ID, head, tail, record count and profile), 7,776 flops in all, beside the 1,536 present
  bits. One ledger serves the eight ports, so the front is paid once. Past the front, the ledger
  reads the byte sum of an Alloc-ID only when the Alloc-ID is already in the list, and the burst
  entry of an ONU only when a new Alloc-ID joins that burst, and the seal does not read the link
  of the last record of a burst.
* A list-buffer word holds four records, written once at the seal and read once by the stream.
  The first word of each list buffer and the first 32 visit records of a job are held in flops
  in ``sgn_ram_front``, which keeps the first words of a RAM in flops and enables its RAM only for
  the other words.
* A placement reads the second booking word only when its window of candidate slots reaches it.

None of these changes what is seen at the ports. Each engine runs behind one ``sgn_clock_gate``
instance named ``u_clock_gate``, and the testbench counts the cycles in which its enable is on.

Implementation status
---------------------

Every unit described here is built and runs at the top level: registers, contexts, the sequencer,
the calendar, report and usage ingest with the bitmaps, the fixed and demand passes, quiet windows,
the colorless pass, surplus with the water-fill and leftover pass, the burst builder, statistics
and the grant streams, for all eight ports. The README lists what is measured against the targets
and the known issues.
