Registers
=========

Comoe-L2 is configured and observed through an APB4 slave with a 12-bit address and 32-bit data.
Every register is 32 bits wide and word aligned. The register package ``cm_reg_pkg`` carries the
offsets and field positions of this chapter. The C header ``sw/include/cm_l2_regs.h`` is printed
from that package by ``sw/cm_l2_regs_gen.sv`` (``make regs``), and ``make lint`` fails when the
committed header differs from what the package gives.

Access
------

The slave holds ``pready_o`` low from reset until the tag sweep has ended. It raises ``pready_o``
in the cycle after ``init_done_o`` is first high, so a transfer that started during the sweep
completes then, and a read of STATUS already returns INIT_DONE as 1. After that every access phase
completes in one cycle.

Writes honor ``pstrb_i`` byte by byte. A byte whose strobe is low keeps its value, and an action
bit (START, ARM, CLEAR and the write-one-to-clear bits) acts only when the strobe of its byte is
high. Writes to read-only registers and to read-only fields are ignored and complete without an
error. Reserved bits read as 0. ``pprot_i`` is not used.

``pslverr_o`` is asserted, and the transfer has no effect, for:

* an address that is not in the map below, including any address with bits [1:0] not 0,
* a counter block of a core that the build does not have,
* a write to MAINT_CMD with START set while an operation is in progress, or with START set and a
  reserved OP or TARGET, or with START set and TARGET 1 while MAINT_WAY names a BANKSET, BANK or
  SET that the build does not have,
* a write to INJECT with ARM set that names a bank above NUM_CORES or a bankset the build does
  not have.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 14 22 10 14 40

   * - Offset
     - Name
     - Access
     - Reset
     - Function
   * - 0x000
     - ID
     - RO
     - 0x434D4C32
     - fixed identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - major version in [31:16], minor in [15:0], so 0x00010000 is release 1.0
   * - 0x008
     - BUILD
     - RO
     - build
     - build parameters
   * - 0x010
     - STATUS
     - RO
     - 0x0
     - initialization and operation status
   * - 0x020
     - MIGRATION
     - RW
     - 0x00000221
     - migration enable and thresholds
   * - 0x024
     - RATE
     - RW
     - 0x00800004
     - migration rate limiter
   * - 0x028
     - PLACEMENT
     - RW
     - 0x00000000
     - bank that a miss fills
   * - 0x030
     - COUNTER_CTRL
     - WO
     - 0x0
     - clears the per-core counters. Reads as 0.
   * - 0x040
     - MAINT_ADDR_LO
     - RW
     - 0x0
     - line address of an operation by address, bits [31:6]
   * - 0x044
     - MAINT_ADDR_HI
     - RW
     - 0x0
     - line address of an operation by address, bits [39:32]
   * - 0x048
     - MAINT_WAY
     - RW
     - 0x0
     - bankset, bank, set and way of an operation by way
   * - 0x04C
     - MAINT_CMD
     - RW
     - 0x0
     - operation and target, START
   * - 0x050
     - MAINT_STATUS
     - RW1C
     - 0x0
     - operation done and busy
   * - 0x060
     - IRQ_STATUS
     - RW1C
     - 0x0
     - interrupt causes
   * - 0x064
     - IRQ_ENABLE
     - RW
     - 0x0000002A
     - interrupt cause enables
   * - 0x070
     - INJECT
     - RW
     - 0x0
     - error injection
   * - 0x100 + 0x10 k
     - ERR_k_ADDR_LO
     - RO
     - 0x0
     - first logged address of error kind k, bits [31:6]
   * - 0x104 + 0x10 k
     - ERR_k_ADDR_HI
     - RO
     - 0x0
     - first logged address of error kind k, bits [39:32]
   * - 0x108 + 0x10 k
     - ERR_k_COUNT
     - RO
     - 0x0
     - number of errors of kind k
   * - 0x10C + 0x10 k
     - ERR_k_STATUS
     - RW1C
     - 0x0
     - record valid, write 1 to clear the record
   * - 0x200 + 0x40 c + 0x8 n
     - CNT_c_n_LO
     - RO
     - 0x0
     - counter n of core c, bits [31:0]
   * - 0x204 + 0x40 c + 0x8 n
     - CNT_c_n_HI
     - RO
     - 0x0
     - counter n of core c, bits [47:32] in [15:0]

Error kind k runs from 0 to 5 and counter n from 0 to 6, as listed in their sections. Core c runs
from 0 to NUM_CORES - 1.

Identification and status
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - BUILD.CORES
     - [3:0]
     - NUM_CORES
   * - BUILD.BANKSETS
     - [7:4]
     - NUM_BANKSETS
   * - BUILD.MSHRS
     - [12:8]
     - NUM_MSHRS, miss-status registers per locator
   * - BUILD.BANK_KB
     - [31:16]
     - BANK_KB, size of one bank in KiB
   * - STATUS.INIT_DONE
     - [0]
     - 1 once every bank and locator has ended its tag sweep
   * - STATUS.MAINT_BUSY
     - [1]
     - a maintenance operation is in progress, the same bit as MAINT_STATUS.BUSY

Migration control
-----------------

The control registers drive the migration engines and the banks' migration counters through
the ``config_o`` output of the maintenance unit (``cm_config_t`` in ``cm_reg_pkg``). The output is
taken straight from the register flops, so it changes in the cycle after the write completes and
can be written at any time, also under traffic. A change of a threshold or of the rate limiter
takes effect for candidates raised after the write completes. Clearing ENABLE also makes every
locator refuse the starts of candidates that were queued before the write, so no migration starts
later than two cycles after the write completes. A migration that had started by then commits or
is cancelled as usual.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - MIGRATION.ENABLE
     - [0]
     - 1 lets the migration engines start migrations. With 0 every candidate is dropped and every
       start is refused.
   * - MIGRATION.YARD_THRESHOLD
     - [5:4]
     - value of a line's migration counter at which a yard bank raises a candidate
   * - MIGRATION.HUB_THRESHOLD
     - [9:8]
     - value of a line's migration counter at which a hub bank raises a candidate
   * - RATE.TOKENS
     - [3:0]
     - size of the rate limiter's token bucket. Each migration start takes one token. Lowering
       TOKENS drops the tokens above the new size.
   * - RATE.PERIOD
     - [31:16]
     - cycles between two token refills

A threshold of 0 behaves as 1. The bucket is full after reset. With TOKENS at 0 or PERIOD at 0 no
migration starts.

Placement
---------

PLACEMENT selects the bank that a miss fills. At its reset value a miss fills the requester's own
yard bank of the line's bankset (local placement). With STATIC set a miss fills the line's static
bank, which a constant table gives from the line address (see the Architecture chapter,
Placement), so the fill bank depends on the address alone. The locator reads the field when it
allocates the miss-status register and keeps the bank for that miss, so the field can be written
at any time, also under traffic. A miss allocated in the cycle after the write completes uses the
new value. Lines already resident stay where they are, and the locator finds them in any bank.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - PLACEMENT.STATIC
     - [0]
     - 0 fills the requester's yard bank, 1 fills the line's static bank

Maintenance operations
----------------------

A maintenance operation is started by writing MAINT_CMD with START set. The OP and TARGET
written with START are used, together with the values that MAINT_ADDR and MAINT_WAY hold at that
moment. The operation goes to the locators as a credited request and is serialized there with
every other access to its lines, so a request to a line under the operation waits and then sees
its result. Only one operation runs at a time.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - MAINT_ADDR_LO.ADDR
     - [31:6]
     - physical address bits [31:6] of the line. Bits [5:0] read as 0.
   * - MAINT_ADDR_HI.ADDR
     - [7:0]
     - physical address bits [39:32] of the line
   * - MAINT_WAY.SET
     - [7:0]
     - set index within the bank, below the number of sets of a bank (BANK_KB)
   * - MAINT_WAY.WAY
     - [19:16]
     - way
   * - MAINT_WAY.BANK
     - [27:24]
     - bank within the bankset, 0 to NUM_CORES - 1 for the yard bank of that core and NUM_CORES
       for the hub bank
   * - MAINT_WAY.BANKSET
     - [29:28]
     - bankset
   * - MAINT_CMD.OP
     - [1:0]
     - 0 clean, 1 invalidate, 2 clean and invalidate, 3 reserved
   * - MAINT_CMD.TARGET
     - [5:4]
     - 0 the line in MAINT_ADDR, 1 the way in MAINT_WAY, 2 every line (full flush), 3 reserved
   * - MAINT_CMD.START
     - [31]
     - write 1 to start the operation. Reads as 0.
   * - MAINT_STATUS.DONE
     - [0]
     - set when an operation completes, write 1 to clear
   * - MAINT_STATUS.BUSY
     - [1]
     - set from START until the operation completes, read only

Clean writes a dirty line back to memory and leaves it valid and clean. An L1 that holds the line
in E or M is downgraded to S first and its dirty data is merged. Invalidate removes the line from
the L2 after every L1 copy has been invalidated, and writes dirty data back to memory first.
Clean and invalidate has the same effect as invalidate, because an invalidation never discards
dirty data. Both encodings are accepted.

An operation by address that finds its line resident in no bank completes with no effect, and so
does an operation by way on an invalid way. An operation by way acts on the line that the way
holds when the operation reaches the locator. A full flush applies OP to every line of every
bankset and completes when the last line is done. Lines filled during a flush are not guaranteed
to be cleaned or invalidated by it, and a line written during a flush may be dirty again when the
flush completes.

An operation by address or by way is sent to the locator of its bankset. A full flush is sent to
every locator, and each locator walks its own copy of the tags, set by set, every way of every
bank, one way per lookup slot. The locators of the banksets walk in parallel, and each walk takes
turns with the requests of the cores. An empty way costs one lookup slot. A resident line holds
one of the locator's eight maintenance slots and one of its write-back credits until its
OP_CMD_DONE. The locator keeps one of its write-back credits for parity evictions, so at most
seven resident lines per locator are in flight at once (with eight credits per locator in the
default build). The flush time of the default build is given in the README. A full flush refuses
migration starts while it runs and begins its walk once the migrations in flight have committed
or been cancelled.

Completion sets MAINT_STATUS.DONE and IRQ_STATUS.MAINT_DONE in the same cycle and clears BUSY.
DONE is set only after the AXI write response (B) of every write-back that the operation caused,
including a write-back of the same line that was already under way, as the victim of a fill, when
the operation reached the locator. At DONE memory holds the last value written to every line the
operation cleaned or invalidated before it reached the line, unless the write response reported
an error, which the AXI error log records. The write-backs of a full flush are all answered before
its DONE in the same way.
A reset ends an operation in progress. The lines it has not reached keep their state, and BUSY
and DONE read as 0 after the reset.

Interrupt
---------

``irq_o`` is a level and is high while any bit of IRQ_STATUS is set whose bit in IRQ_ENABLE is
set. An event sets its IRQ_STATUS bit whatever the enable. Writing 1 to a bit of IRQ_STATUS clears
it. An event in the same cycle as the clear sets the bit again. ``irq_o`` follows a change of
IRQ_STATUS or IRQ_ENABLE within three cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Cause
     - Set when
   * - 0
     - CORRECTABLE
     - a correctable data error is logged
   * - 1
     - UNCORRECTABLE
     - an uncorrectable data error is logged
   * - 2
     - TAG_PARITY
     - a tag parity error in a bank is logged
   * - 3
     - LOCATOR_FATAL
     - a parity error in a locator's tag copy is logged
   * - 4
     - AXI_READ
     - a read response with SLVERR or DECERR is logged
   * - 5
     - AXI_WRITE
     - a write response with SLVERR or DECERR is logged
   * - 8
     - MAINT_DONE
     - a maintenance operation completes

At reset IRQ_ENABLE enables the uncorrectable, locator parity and AXI write errors.

Error log
---------

Each error kind k has a record of four registers: the address of the first error logged since
the record was last cleared, the number of errors logged and a valid bit. The count saturates at
0xFFFFFFFF. Writing 1 to ERR_k_STATUS bit 0 clears the valid bit, the address and the count. An
error that arrives in the cycle of the clear starts the new record. The address registers read as
0 while the record is not valid.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - k
     - Kind
     - Source and address
   * - 0
     - CORRECTABLE
     - a bank corrected a single-bit data error on a read, line address of the data
   * - 1
     - UNCORRECTABLE
     - a bank found an uncorrectable data error and returned the beat poisoned, line address. A
       beat stored poisoned is returned poisoned and is not logged again.
   * - 2
     - TAG_PARITY
     - a bank found a tag parity error, line address of the request that found it
   * - 3
     - LOCATOR_FATAL
     - a locator found a parity error in its own tag copy, line address of the entry
   * - 4
     - AXI_READ
     - a read burst returned SLVERR or DECERR, line address of the read
   * - 5
     - AXI_WRITE
     - a write burst returned SLVERR or DECERR, line address of the write

When several sources report errors of one kind in the same cycle, all are counted and the address
of the lowest source is logged. Sources are ordered by bankset, then by bank number (yard banks by
core, the hub bank last), then locators by bankset, then memory ports. Events reach the record
two cycles after the source reports them.

Error injection
---------------

INJECT arms a one-shot fault in one bank. A write with ARM set sends the request to the bank named
by BANKSET and BANK, which applies the flip to the next write of the kind that KIND selects in any
of its sub-banks. The armed fault stays in that bank until it is used, and arming the same bank
again before then replaces it.

A data flip (KIND 0 or 1) is applied to the next data write. A tag parity flip on a valid tag
(KIND 2) is applied to the next tag write that installs a line. A tag parity flip on an empty way
(KIND 3) is applied to the next tag write that removes a line from its way, which is the
invalidation of a maintenance operation (MAINT_CMD.OP 1 or 2), the end of a parity eviction or a
migration Release. The write of a parity repair, which only rewrites an empty way, never takes
it. A tag flip inverts the parity bit of the written word, so the way fails parity at its next
read. To leave a chosen way empty and in parity error, a test arms KIND 3 on the bank that holds a
line and then invalidates that line with a maintenance operation by address. The way that held
the line is empty and in error once MAINT_STATUS reports the operation done, and the error is
found and logged at the next victim choice or near probe in its set.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Field
     - Bits
     - Meaning
   * - KIND
     - [1:0]
     - 0 single-bit data flip, 1 double-bit data flip, 2 tag parity flip on a valid tag, 3 tag
       parity flip on an empty way
   * - BIT
     - [12:4]
     - bit of the line to flip, 0 to 511 over both beats. The double-bit flip also flips bit
       BIT XOR 1.
   * - BANK
     - [19:16]
     - bank within the bankset, NUM_CORES for the hub bank
   * - BANKSET
     - [21:20]
     - bankset
   * - ARM
     - [31]
     - write 1 to arm. Reads as 0.

Per-core counters
-----------------

Each core has seven 48-bit counters fed by its adapter, which reports every completed request
once, after the last beat of its response has been accepted by the core. A counter wraps after
2\ :sup:`48` - 1. Writing 1 to COUNTER_CTRL bit 0 clears every counter of every core.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - n
     - Counter
     - Counts
   * - 0
     - YARD_HITS
     - requests served by the core's own yard bank
   * - 1
     - HUB_HITS
     - requests served by a hub bank
   * - 2
     - FAR_HITS
     - requests served by another core's yard bank, and WriteBacks and Evicts completed by a
       locator
   * - 3
     - MISSES
     - requests served by a fill from memory
   * - 4
     - REQUESTS
     - every completed request
   * - 5
     - READS
     - completed ReadShared and ReadUnique requests
   * - 6
     - READ_LATENCY
     - sum over READS of the cycles from the acceptance of the request to the cycle its first
       response beat was first presented to the core

The two halves of a counter are read by separate transfers. Software that needs a consistent value
reads HI, then LO, then HI again, and repeats if HI changed. The average read latency is
READ_LATENCY divided by READS.
