Protocol
========

The units of Comoe-L2 talk through messages on the mesh. A message is one flit, or two flits when
it carries a line, and every flit carries the full header. The opcode fixes the message class
(``op_class``), and ``op_has_data`` tells whether the message has two flits. Beat 0 is sent before
beat 1 on the same class, ``beat`` gives the beat index, ``last`` marks the last flit and ``poison``
belongs to the beat of its flit.

Header
------

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``cls``
     - 2
     - message class (CLASS_REQ, CLASS_SNP, CLASS_RSP)
   * - ``route``
     - 4
     - router the flit is steered to, filled by the fabric (units leave it zero)
   * - ``dst``, ``src``
     - 6 each
     - destination and source endpoint
   * - ``op``
     - 6
     - opcode (``cm_op_e``)
   * - ``addr``
     - 34
     - line address
   * - ``req``
     - 3
     - core request type (``cm_req_e``)
   * - ``core``
     - 3
     - requesting core
   * - ``txn``
     - 5
     - reorder-buffer slot of the request at its adapter
   * - ``mshr``
     - 4
     - miss-status register at the locator
   * - ``fill``
     - 2
     - fill-buffer id at the destination bank
   * - ``way``
     - 4
     - way within the set
   * - ``bank``
     - 4
     - bank number within the bankset (NUM_CORES for the hub bank)
   * - ``state``
     - 2
     - granted or recorded MESI state
   * - ``sharers``
     - 8
     - sharer vector
   * - ``credit``
     - 2
     - credit pool of an OP_CREDIT, or CREDIT_BANK_CMD in an OP_VICTIM that returns the command
       credit of its Allocate or LockVictim
   * - ``maint``
     - 2
     - maintenance operation (clean, invalidate, clean and invalidate)
   * - ``owner``
     - 1
     - snoop addresses the core as E or M owner
   * - ``keep``
     - 1
     - the core holds the line in S after the snoop
   * - ``dirty``
     - 1
     - dirty data, or a write-back was sent
   * - ``valid_line``
     - 1
     - a line is present (victim reports, lock data), or the operation is by way
   * - ``miss``
     - 1
     - the response was served by a fill
   * - ``beat``, ``last``, ``poison``
     - 1 each
     - beat index, last flit, poison of this beat

Messages
--------

Fields not listed for a message are zero. In the table, flits is 2 for every message that carries
a line.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 26 30 8

   * - Opcode
     - Value
     - Class
     - Source to destination
     - Fields
     - Flits
   * - OP_REQ_NEAR
     - 0
     - req
     - adapter to its yard bank, copied to the hub bank by the edge node
     - req, addr, core, txn
     - 1
   * - OP_REQ_FAR
     - 1
     - req
     - adapter to locator
     - req, addr, core, txn
     - 1
   * - OP_REQ_FWD
     - 2
     - req
     - locator to bank
     - req, addr, core, txn, way, bank
     - 1
   * - OP_ALLOCATE
     - 3
     - req
     - locator to fill bank
     - req, addr, core, txn, mshr, fill, state (granted)
     - 1
   * - OP_LOCK
     - 4
     - req
     - locator to source bank
     - addr, way, bank, mshr (slot)
     - 1
   * - OP_LOCK_VICTIM
     - 5
     - req
     - locator to destination bank
     - addr (of the moving line), bank, mshr (slot)
     - 1
   * - OP_INSTALL
     - 6
     - req
     - locator to bank
     - addr, way, bank, mshr (slot), state, sharers, dirty, poison, data
     - 2
   * - OP_RELEASE
     - 7
     - req
     - locator to source bank
     - addr, way, bank, mshr (slot)
     - 1
   * - OP_UNLOCK
     - 8
     - req
     - locator to bank
     - addr, way, bank, mshr (slot)
     - 1
   * - OP_PARITY_EVICT
     - 9
     - req
     - locator to bank
     - addr (from the locator table), way, valid_line
     - 1
   * - OP_MAINT_WAY
     - 10
     - req
     - locator to bank
     - addr, way, maint
     - 1
   * - OP_MEM_READ
     - 11
     - req
     - locator to memory interface, on the miss read sideband and never in the mesh
     - addr, mshr, fill, bank
     - 1
   * - OP_MEM_WRITE
     - 12
     - req
     - bank to memory interface
     - addr, poison, data
     - 2
   * - OP_MAINT_REQ
     - 13
     - req
     - maintenance unit to locator
     - addr, maint, way, bank, valid_line, keep
     - 1
   * - OP_SNP_INVALIDATE
     - 16
     - snp
     - bank to adapter
     - addr, owner
     - 1
   * - OP_SNP_DOWNGRADE
     - 17
     - snp
     - bank to adapter
     - addr, owner
     - 1
   * - OP_FENCE
     - 18
     - snp
     - bank to adapter
     - addr
     - 1
   * - OP_RSP_DATA
     - 24
     - rsp
     - bank to adapter
     - core, txn, state, miss, poison, data
     - 2
   * - OP_RSP_ACK
     - 25
     - rsp
     - bank or locator to adapter
     - core, txn, state
     - 1
   * - OP_RSP_MISS
     - 26
     - rsp
     - bank to adapter
     - core, txn
     - 1
   * - OP_RSP_RETRY
     - 27
     - rsp
     - bank to adapter
     - core, txn
     - 1
   * - OP_RSP_PULL
     - 28
     - rsp
     - bank to adapter
     - addr, core, txn
     - 1
   * - OP_WB_DATA
     - 29
     - rsp
     - adapter to the bank that pulled
     - addr, txn, poison, data
     - 2
   * - OP_SNP_RSP
     - 30
     - rsp
     - adapter to the snooping bank
     - addr, keep, dirty, and poison and data when dirty
     - 1 or 2
   * - OP_FENCE_ACK
     - 31
     - rsp
     - adapter to the fencing bank
     - addr
     - 1
   * - OP_INV_ORDERED
     - 32
     - rsp
     - bank to adapter
     - addr
     - 1
   * - OP_CREDIT
     - 33
     - rsp
     - credit receiver to credit holder
     - credit, addr, fill
     - 1
   * - OP_VICTIM
     - 34
     - rsp
     - bank to locator
     - addr (victim), way, bank, mshr, valid_line, state, dirty, sharers, credit
     - 1
   * - OP_VICTIM_DONE
     - 35
     - rsp
     - bank to locator
     - addr, way, mshr, dirty
     - 1
   * - OP_PARITY_ERR
     - 36
     - rsp
     - bank to locator
     - addr (set bits only), way, bank
     - 1
   * - OP_FILL
     - 37
     - rsp
     - memory interface to bank
     - addr, mshr, fill, poison, data
     - 2
   * - OP_WB_ACK
     - 38
     - rsp
     - memory interface to bank
     - addr
     - 1
   * - OP_LOCK_DATA
     - 39
     - rsp
     - bank to migration engine
     - addr, way, bank, mshr (slot), valid_line, state, sharers, dirty, poison, data
     - 2
   * - OP_NACK
     - 40
     - rsp
     - bank to migration engine
     - addr, way, bank, mshr (slot)
     - 1
   * - OP_CANDIDATE
     - 41
     - rsp
     - bank to migration engine
     - addr, way, bank (destination)
     - 1
   * - OP_CMD_DONE
     - 42
     - rsp
     - bank to locator
     - addr, way, dirty, and bank and mshr (slot) for a migration command
     - 1
   * - OP_MAINT_DONE
     - 43
     - rsp
     - locator to maintenance unit
     - addr
     - 1

OP_MAINT_REQ names one line by ``addr`` when ``valid_line`` and ``keep`` are 0, one way by
``bank``, ``way`` and the set bits of ``addr`` when ``valid_line`` is 1, and every way of the
bankset (a full flush, which the locator walks itself) when ``keep`` is 1.

Snoop answers, Pull data, fence answers and OP_INV_ORDERED answers go to the ``src`` of the
message they answer. The ``dirty`` field of OP_VICTIM_DONE and OP_CMD_DONE is 1 when the bank sent
a write-back for the command.

Request flow
------------

Near probe
~~~~~~~~~~

The adapter sends every request as a near probe to the requester's yard bank and the hub bank of
the line's bankset. A bank that holds the line valid and unlocked serves the probe, and waits in
its transaction table first when the line has an open transaction. A bank that does not hold the
line, or holds it locked, answers OP_RSP_MISS at once and never makes a probe wait behind an open
transaction. The last free transaction-table entry is kept for near probes. A fence can wait for a
near probe's answer, so a near probe must never wait for an entry held by a transaction that waits
for a fence.

The adapter waits for both near answers. When one bank hits, its answer completes the request (for
a WriteBack, an OP_RSP_PULL comes first and OP_RSP_ACK last). When both miss, the adapter sends the
request to the bankset's locator as OP_REQ_FAR. The adapter retires a request only after its final
answer and both near answers have arrived.

Far request
~~~~~~~~~~~

The locator looks the line up in its copy of the tags of all banks of the bankset. The lookup is
pipelined and takes one request per cycle, and in the same stage it checks the line against the
miss-status registers, the migration slots and the requests ahead of it in the pipeline.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lookup result
     - Action
   * - resident, not transient
     - OP_REQ_FWD to the bank and way that hold the line
   * - transient, or requests for the line already queued
     - the request joins the line's conflict queue
   * - migrating
     - the migration is cancelled, and the request joins the conflict queue
   * - not resident, ReadShared, ReadUnique or Upgrade
     - miss (an Upgrade is handled as a ReadUnique)
   * - not resident, WriteBack or Evict
     - stale, OP_RSP_ACK with state I from the locator

A bank that receives a forwarded request serves it when the named way holds the line valid and
unlocked, or is being allocated for it. In the second case the request waits behind the
allocation. Otherwise the bank answers OP_RSP_RETRY, and the adapter sends the request to the
locator again. This happens when the bank locked the line as a victim after the locator forwarded
the request. The victim report reaches the locator before the retried request, which then waits in
the conflict queue.

Requests to one line meet at the bank that holds it, where they are served in the order in which
they reach its arbiter. A request to a line with an open transaction waits in the transaction table
behind it, or at the head of its input queue while the table is full. The arbiter serves the other
queues meanwhile.

Bank transaction table
~~~~~~~~~~~~~~~~~~~~~~

The arbiter of a bank, or of a hub sub-bank, issues one request per cycle into the tag path. A
ready entry of the transaction table goes first. Otherwise the heads of the near-probe queue and
the command queue take turns, and a request pushed in a cycle can issue in that cycle. A request
stays in its queue until the decision stage, two cycles after issue, accepts it, and the request
behind it in the same queue can issue in the next cycle.

Table entries are taken and released only in the decision stage, so the table-full check is made
there on the exact count. A request that opens a transaction, or that waits behind an open
transaction of its line, needs a free entry. A near probe needs one free entry and a command needs
two, so the last entry is kept for near probes. A request that finds too few free entries is
rejected. Its queue rewinds to it and issues nothing until an entry is released. A request of the
same queue that issued in the cycle after the rejected one is dropped in the tag stage and issues
again after the rewind. The other queue and the ready table entries go on.

A request to a line with open entries waits behind the youngest of them, so the requests to one
line are served in the order in which the decision stage accepted them. The decision stage reads
the directory two cycles before the writes of the two requests ahead of it reach the array. It
takes the row of its set from the write of this cycle and from the write of the cycle before, the
younger first. A tag write stops issue for one cycle, so tags need this bypass only from the data
stage.

Directory
---------

The bank keeps the following directory state for every line it holds. Other copies in the table
below means copies held by cores other than the requester r.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - State
     - Meaning
   * - I
     - no L1 holds the line
   * - S
     - the L1s whose sharer bits are set hold clean read-only copies
   * - E
     - one L1 holds the line and may have written it without telling the L2
   * - M
     - one L1 holds the line for writing

The dirty bit says that the L2 copy is newer than memory. The sticky shared bit and the migration
counter serve the migration policy (see the Architecture chapter, section Migration policy).

.. list-table::
   :header-rows: 1
   :widths: 18 20 34 10 18

   * - Request from r
     - Directory before
     - Bank action
     - Grant
     - Directory after
   * - ReadShared
     - I
     - send data
     - E
     - E, r
   * - ReadShared
     - S
     - send data
     - S
     - S, r added
   * - ReadShared
     - E or M at core o
     - OP_SNP_DOWNGRADE to o (owner 1), merge dirty data
     - S
     - S, o kept only if keep = 1, r added
   * - ReadUnique
     - I
     - send data
     - M
     - M, r
   * - ReadUnique
     - S
     - OP_SNP_INVALIDATE to every other sharer (owner 0)
     - M
     - M, r
   * - ReadUnique
     - E or M at core o
     - OP_SNP_INVALIDATE to o (owner 1), merge dirty data
     - M
     - M, r
   * - Upgrade, r bit set
     - S, E or M
     - invalidate other copies, OP_RSP_ACK without data
     - M
     - M, r
   * - Upgrade, r bit clear
     - any
     - served as ReadUnique with data
     - M
     - M, r
   * - WriteBack, r bit set
     - E or M
     - OP_RSP_PULL, write the OP_WB_DATA beats, set dirty, clear r, OP_RSP_ACK
     - I
     - I
   * - WriteBack, r bit clear
     - any
     - stale, OP_RSP_ACK without Pull
     - I
     - unchanged
   * - Evict, r bit set
     - S, E
     - clear r, OP_RSP_ACK
     - I
     - I when no bit remains, otherwise S
   * - Evict, r bit clear
     - any
     - stale, OP_RSP_ACK
     - I
     - unchanged

A request that needs snoops keeps the line open until every snoop answer has arrived. An answer
with ``keep`` = 0 clears the core's sharer bit, and ``keep`` = 1 leaves it set with the core holding
S. An answer with ``dirty`` = 1 brings two beats, which replace the L2 data with their poison bits
and set the dirty bit. The coherence engine sends one snoop flit per target and cycle.

Fill and eviction
-----------------

A miss at the locator takes a free miss-status register, and later lookups go on while it waits
for anything else. Its fill bank is the requester's yard bank under local placement and the
line's static bank under static placement (see the Architecture chapter, section Placement). The
Read needs a fill buffer of the fill bank (of its sub-bank in the hub). The Allocate needs the
Read to have left, a command credit for the fill bank, a write-back credit beyond the one that the
locator keeps for parity evictions, and no other victim choice pending in that bank and set. A
fill then runs as follows.

#. In the cycle that the register is allocated, the locator takes a fill buffer and sends
   OP_MEM_READ to the memory interface of the bankset on the miss read sideband, unless the fill
   bank has no free fill buffer, a Read left in the cycle before or an earlier Read waits, in
   which case the Read leaves later. Once the Allocate's own needs are met the locator takes its
   credits and sends OP_ALLOCATE to the fill bank. Both carry the register number and the fill
   id, and the Read carries the fill bank number. The Read needs no mesh credit because the
   memory interface holds every read that the registers can issue. Fill data and FillSent can
   therefore come before the Allocate.
#. The bank picks a victim way. It takes an invalid way first and otherwise the pseudo-LRU way,
   never a locked way, a way in parity error or one with an open transaction. It locks the way
   and reports it with OP_VICTIM, which also returns the Allocate's command credit
   (``credit`` = CREDIT_BANK_CMD). When no way can be chosen, the Allocate is set aside in the
   transaction table, returns its command credit at once in an OP_CREDIT and chooses again when
   an entry is released or a lock in the set ends. The commands queued behind it go on, because the
   Install, Release, Unlock or parity eviction that frees a way may be among them, and parked
   Allocates to different sets never hold every command credit of the bank. The victim report of
   a parked Allocate carries no credit.
#. The locator clears the pending victim choice of that bank and set and checks the victim against
   its miss-status registers and migration slots. A migration that moves the victim line is
   cancelled. A valid victim becomes transient until VictimDone. A victim with ``valid_line`` = 0
   also counts as VictimDone, and its write-back credit returns at once. A valid victim that the
   report shows clean (``dirty`` = 0) and held by no L1 in E or M (``state`` I or S) can produce
   no write-back, so its credit also returns with the report, and its VictimDone returns none. The
   way is locked from its choice on, so no request can give the line an owner or make it dirty
   before it leaves, and an L1 that holds it in S answers the Invalidate without data. In the
   same cycle the locator writes the new line's tag into the victim's way in its table. The
   new line stays transient behind its miss-status register, so no lookup forwards to it before
   step 7, and a lookup in that cycle treats the victim line as transient.
#. For a valid victim the bank fences, for the victim line, the adapters that near-probe it (the
   core of a yard bank, every core for a hub bank) and waits for every fence answer. It then sends
   OP_SNP_INVALIDATE to every sharer, with owner set for an E or M owner, and collects the answers
   and any dirty data. When the line is dirty in the L2 or an L1 returned data, the bank sends
   OP_MEM_WRITE and waits for OP_WB_ACK, which comes once the write-back buffer holds both beats.
   It then sends OP_VICTIM_DONE, with ``dirty`` = 1 when it sent a write-back.
#. The memory interface reads the line and sends it to the bank as OP_FILL, two flits with the
   fill id. In the cycle after the line leaves the read tracker for its output register, it sends
   FillSent on the sideband. The two flits then wait only for the mesh, which always takes them.
#. The fill data waits in the fill buffer named by its id, also when it arrives before the
   Allocate. Each beat is forwarded to the requester as OP_RSP_DATA (``miss`` = 1, ``state`` from
   the Allocate) once both the beat and the Allocate are present (see Forwarded fill below). Once
   both beats have been forwarded and the victim has left, the bank installs the line with the
   requester as its one sharer in the granted state, and returns the fill buffer with OP_CREDIT
   (CREDIT_FILL).
#. The locator frees the miss-status register when both FillSent and VictimDone have arrived and
   replays the line's conflict queue. The table already holds the new tag.

Because the register is freed at FillSent, a forwarded request can reach the bank before the line
is installed, and the bank holds it behind the allocation. A fill buffer id is reused only after
its line is installed, so data of an earlier fill still in the mesh can never land in a new
allocation. VictimDone follows the write-back acknowledgment, so a later miss to the victim line
finds its data in the write-back buffer or its write tracked until the B response.

Forwarded fill
~~~~~~~~~~~~~~

The requester receives its data from the fill, not from the installed line, so it waits neither
for the victim to leave nor for the install. The locator decides the granted state when it
allocates the miss register and sends it in the Allocate's ``state``: E for a ReadShared, and M
for a ReadUnique or an Upgrade. The line has no other copy while it is transient, so S is never
granted on a miss.

The bank sends the beats of a fill in beat order, one flit at a time, each as soon as it and the
Allocate are present. The flit is OP_RSP_DATA to the requester with its ``txn``, ``req``,
``state`` and ``miss`` = 1, and the poison of the fill beat. A beat that arrived before the
Allocate leaves after it. Other responses of the bank may leave between the two beats, because the
adapter stores a beat by ``txn`` and beat index. An Allocate that is parked forwards its fill all
the same, because the data does not depend on the way.

Until the install the forwarded copy is the only L1 copy, and it is held by the miss. The rules
below keep every other operation away from it.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case before the install
     - Outcome
   * - another core's request to the line
     - waits in the conflict queue while the miss register is held, then at the bank behind the
       allocation. It is served after the install, and any snoop it needs goes to the requester
       then
   * - the requester's own Evict or WriteBack of the line
     - its near probes miss, and it waits as above. After the install its sharer bit is set, so a
       WriteBack is pulled and an Evict clears the bit
   * - a snoop for the line that reaches the adapter before the forwarded beats
     - the adapter holds it until the response is in its reorder buffer (section Snoops and
       responses), which the response class always delivers
   * - a migration, maintenance operation or parity eviction of the line
     - the locator starts none while the line is transient, and a command that reaches the bank
       after the register is freed waits behind the allocation
   * - an uncorrectable error or AXI error on the fill
     - the forwarded beat carries poison, and the installed line keeps it

The bank installs the line only after both beats have been read out of the fill buffer for the
requester, and returns the fill id with the install. The locator therefore never reuses a fill
buffer whose beats have not left, and the later install finds the same data in it.

The following points were decided for the bank and must hold in the message model:

* the granted state is fixed at allocation, and the installed directory entry is the requester
  alone in that state with the dirty bit clear, whatever the requester did with the line meanwhile
  (a silent E to M change comes back by WriteBack after the install);
* forwarding needs only the Allocate and the beat, never the victim or a way;
* the install needs the victim gone and both beats forwarded;
* a request that reaches the bank for the line before the install waits behind the allocation and
  is never served from the fill buffer.

Locator transient states
------------------------

A line is transient at the locator while an operation that changes where it lives or whether it
is valid is in progress. Requests to a transient line wait in the line's conflict queue.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Transient state
     - Begins
     - Ends
   * - miss
     - miss-status register allocated
     - FillSent and VictimDone both arrived
   * - victim
     - OP_VICTIM with ``valid_line`` = 1
     - OP_VICTIM_DONE
   * - parity eviction
     - OP_PARITY_ERR for the way holding the line
     - OP_CMD_DONE
   * - parity repair
     - OP_PARITY_ERR for a way that the table shows empty
     - OP_CMD_DONE
   * - maintenance
     - OP_MAINT_WAY sent
     - OP_CMD_DONE
   * - migrating
     - migration started, or victim reported by a LockVictim
     - commit or cancellation

The conflict queue is a FIFO per line. When a transient state ends, the queued requests of the line
go back through the lookup in arrival order. A request for a line that still has queued requests
joins the queue even after the transient state has ended, so no request overtakes an older one.
When the conflict queue is full, the locator stops taking requests from its input queue, and
replays continue.

At most one victim choice, an Allocate or a LockVictim, is pending per bank and set. A Lock and an
OP_MAINT_WAY for a line wait at the locator while a victim choice is pending in the line's bank and
set, because the victim choice may take the line's way.

Lookup pipeline
~~~~~~~~~~~~~~~

The lookup reads the table RAM for the line's set in its first stage, compares in the second, and
acts in the third, where it allocates a miss-status register, parks the request in the conflict
queue or sends OP_REQ_FWD. A replay from a conflict queue takes the read stage ahead of a new
request. The table is written by a victim report (the new line into the victim's way), by the end
of a parity eviction or an invalidation and by a migration commit. The following rules make every
decision equal to a lookup of the table as it stands after the writes of the compare cycle.

* No lookup reads the table in a cycle with a table write.
* A table write in the compare cycle is bypassed into the compared entries.
* A compare stage held behind a busy command port reads its set again in every cycle without a
  table write, because the RAM output lasts one cycle.
* The compare stage treats a line as transient when a miss-status register names it or its victim,
  when a victim report of the same cycle names it as the victim, and when the act stage is
  allocating a register for it.
* A migration start is refused in the compare stage and again in the act stage when a victim
  report of that cycle names its line, whether the report answers an Allocate or a LockVictim.
  The report makes the line transient or migrating only from the next cycle, and the start is
  taken in the act stage.
* A miss in the act stage that finds no free register parks in the conflict queue, and a lookup of
  the same line behind it joins that queue. A freed register goes to a parked miss before a new
  one.

Core port adapter
-----------------

The adapter accepts a core request once the block is initialized and a reorder-buffer slot is
free, and a WriteBack only when one of its four line buffers is also free. The slot number is the
request's ``txn``. A new request to a line for which the same core has an older request in flight
is held until the older one completes. Responses leave for the core in request order.

The core sends the two beats of a WriteBack after the request. They wait in a line buffer until
the bank sends OP_RSP_PULL, and then go to that bank as OP_WB_DATA. An OP_RSP_ACK without a Pull
drops them.

Snoops and responses
~~~~~~~~~~~~~~~~~~~~

A snoop and a response for the same line can cross on their way to a core. The adapter orders them
by the table below, so that no bank ever waits for a response that depends on another core. The
L1 answers every snoop from the state it holds when the snoop is delivered.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Request of this core to the line
     - Snoop
     - Action
   * - none, not yet sent, WriteBack or Evict
     - any
     - deliver now
   * - Upgrade or ReadUnique, not answered
     - Invalidate as sharer
     - deliver now, because the core asked for M from S and the bank serves the request after
       this snoop (an Upgrade as a ReadUnique)
   * - ReadShared, not answered
     - any
     - hold the snoop until the response is in the reorder buffer, because the bank has already
       answered, then apply one of the two rows for answered requests
   * - Upgrade or ReadUnique, not answered
     - as owner
     - as the row above
   * - answered, every older response present
     - any
     - deliver the snoop right after the response
   * - answered, an older response missing
     - any
     - deliver now, pass the L1's answer on with ``keep`` set from the lowered grant, and lower
       the buffered grant (Downgrade to S, Invalidate to I)
   * - any, not answered
     - OP_INV_ORDERED
     - deliver at once as an Invalidate, because no answer of this bank can be behind it

An OP_INV_ORDERED that finds its request answered follows the two rows for answered requests.
An answer that reaches the adapter in the cycle in which a snoop is ordered counts as answered,
because it can pass straight into the response queue in that cycle.

The adapter takes flits from the mesh and from its own yard banks on two intakes (Architecture
chapter, section Edge node). Each source uses one intake, so the order of one source's flits in a
class holds, and flits of different sources have no order between them. A snoop and an answer to
the same line can therefore arrive in the same cycle. The answer is then in the reorder buffer
before the snoop is ordered, and the rows for answered requests apply. An answer on either intake
in the ordering cycle counts as answered. The snoop and ordered queues of the two intakes take
turns at the one ordering decision per cycle, so a snoop that waits does not stop the snoops of the
other queues. Both near answers
of a probe can arrive in the same cycle, and the request goes far when both are misses.

A snoop that is delivered now is placed in the snoop output register, where it can wait for the
core's ready. While it waits, the first beat of any response to its line that has not yet started
is held back, so the core always takes the snoop in an earlier cycle than that beat. A snoop
delivered right after a response is ordered only once the response's last beat has been taken. A
snoop therefore never reaches the core between the beats of a response to its line, or in the
same cycle as the first beat.
Snoop answers go to the snooping bank as OP_SNP_RSP, followed by two data flits when the L1
returned dirty data.

The last answered row prevents a cycle between two cores whose reorder buffers each hold a response
that the other core's snoop would otherwise wait behind. Lowering the grant keeps the directory in
step with the core, because the bank clears the sharer bit exactly when ``keep`` is 0. The core
retries a ReadUnique or Upgrade that completes below M.

WriteBack data
~~~~~~~~~~~~~~

The data of a WriteBack leaves the core once, either as the OP_WB_DATA of a Pull or in one snoop
answer with ``dirty`` = 1. The bank writes every dirty answer of a job into the job's line buffer,
and cannot tell an old copy from a newer one, so a job must never take more than one dirty answer.
The rule is kept by the L1 and the adapter together.

* The L1 returns the data of a WriteBack in one snoop answer at most. Its WriteBack is in flight
  from the cycle in which it gives up the line, also while the request still waits on the request
  channel, until the WriteBack's response. In that time it answers the first snoop of the line
  with ``dirty`` = 1 and the WriteBack data, and every later snoop of the line with ``dirty`` = 0
  and ``keep`` = 0 (see the Interface chapter, section Obligations of the L1).
* The L1 does not see the Pull, so the adapter covers it. A Pull marks the WriteBack's
  reorder-buffer slot as given. When the adapter delivers a snoop of a line whose WriteBack slot
  is marked, it passes the L1's answer on with ``dirty`` = 0 and drops its data beats. The
  delivery of a snoop also marks the slot. The adapter matches a snoop only to a WriteBack slot
  that is neither held nor delivered at the delivery, so it misses a WriteBack accepted after the
  delivery or held behind an older request of its line, and cannot replace the L1's rule.

A snoop answer and a Pull never both take the data. A snoop answer of the core clears its sharer
bit (``keep`` = 0), and the WriteBack is served after the snoop's job because requests to a line
wait behind its open transaction, so the WriteBack finds its bit clear and is answered without a
Pull. When the snoop belongs to a parity eviction, the line leaves the bank and the WriteBack is
answered as stale by the locator. After a Pull, the directory no longer names the core, and only
the OP_INV_ORDERED of a parity eviction can reach it before the WriteBack's response. That
Invalidate travels in the response class behind the Pull, so the slot is marked when the snoop is
delivered.

Every source of dirty data for a line is therefore given out once, and only one core at a time can
hold such data, because a core can gain E or M only after the bank has taken the data of the
previous owner by a snoop or a Pull. Each job takes at most one dirty answer, and the coherence
engine asserts this (``engine_second_dirty_answer``).

Probe fence
~~~~~~~~~~~

A fence for a line asks the adapter to flush its near probes for that line. The adapter answers
OP_FENCE_ACK once every near probe for the line that it sent before the fence arrived has been
answered by both banks. Near probes to a locked or absent line are answered at once, so a fence
always completes.

A bank fences a valid line before the line leaves it, whether by victim eviction, parity
eviction, maintenance invalidation or migration. It fences the adapters that near-probe it, which
are the yard bank's own core, or every core for a hub bank. Without the fence, a probe held up in
the queue of the line's next bank could hit a second time after the line moved there, and grant
the line twice. A core that was served by a near probe is always a near-prober of the bank that
served it, so fencing the bank a line leaves is enough for every later location of the line.

Migration
---------

A migration swaps line A in source bank X with victim B in destination bank Z of the same
bankset, at the same set index. The migration engine holds the candidates, the four migration
slots and their line buffers. The locator serializes the migration with every other access and
sends all of its commands through its command port, so that a request forwarded after the commit
reaches the bank behind the Install. The engine and its locator sit side by side and exchange
start, commit and cancellation on direct ports.

#. Bank X sends OP_CANDIDATE with A, its way and the destination bank number. The engine accepts
   it when a slot is free (see the Architecture chapter, section Migration policy, for when it is
   dropped), takes the slot and two line buffers, and asks the locator to start.
#. The locator looks A up in order with other requests. It refuses the start when A is not
   resident in the named bank and way, is transient or migrating, is named by a victim report in
   the cycle of the lookup, or has queued requests, when a migration slot, cancelled or not, still
   waits for the answer to an Install, Release or Unlock sent to that bank, set and way, when
   MIGRATION.ENABLE is 0 and while a full flush is in progress, and the engine then frees the
   slot.
   Otherwise it marks A migrating and sends OP_LOCK (A, way) to X and OP_LOCK_VICTIM to Z. A
   LockVictim is a victim choice in Z's set.
#. X waits until A has no open transaction. If the named way holds A valid and unlocked, X locks
   it, fences A and sends OP_LOCK_DATA with A's directory fields and data to the engine. Otherwise
   it answers OP_NACK.
#. Z picks a victim way as for a fill, locks it and reports it to the locator with OP_VICTIM. The
   locator marks B migrating. When the way is valid, Z fences B and sends OP_LOCK_DATA for B.
   An empty way is sent as OP_LOCK_DATA with ``valid_line`` = 0, and the migration becomes a move.
   When no way of the set can be chosen (every way is locked or has an open transaction), Z
   answers OP_NACK instead of waiting, and the locator clears the pending victim choice.
#. When the engine holds both lock answers, it asks the locator to commit. In one step the locator
   sends OP_INSTALL (A) to Z's way and either OP_INSTALL (B) or OP_RELEASE to X's way, rewrites
   both table entries, and ends the migrating state of A and B. Install carries the directory
   fields and data from the engine's buffer.
#. A bank that takes an Install writes the tag, data and directory fields, sets the sticky shared
   bit in a hub bank and clears it in a yard bank, clears the migration counter, unlocks the way
   and sends OP_CMD_DONE. Release invalidates and unlocks the way. The slot is freed when both
   banks have answered.

From Lock until Install, Release or Unlock, the locked slot is not a valid copy. The one copy of
the line is the data in the engine's buffer or on its way there or back, so every line has exactly
one valid L2 copy at every moment. A locked line answers OP_RSP_MISS to near probes and
OP_RSP_RETRY to forwarded requests.

Cancellation and Nack
~~~~~~~~~~~~~~~~~~~~~

A demand request for A or B that reaches the locator before the commit cancels the migration, and
so does a victim report or a maintenance operation that names A or B. The request waits in the
line's conflict queue. Once both lock answers are in, the locator sends OP_UNLOCK to every way that
was answered with OP_LOCK_DATA, ends the migrating state of A and B and replays their queues. The
replayed requests reach each bank behind its Unlock. An Unlock makes the line valid again with the
contents it had when it was locked, and the engine discards its buffered copy. The slot is freed
when the Unlocks have been answered.

A Nack from X cancels the migration in the same way, and only Z then receives an Unlock. A Nack
from Z cancels it too, and only X then receives an Unlock.

The start checks A's bank and way, and every later command to A's set follows the Lock, so X
answers OP_NACK only when A's tag fails parity. This happens when the candidate waited in the
engine's queue while A left its way and was filled into the same way again with a tag fault. A
victim report names A only when its victim choice was already pending in A's set at the start,
because the Lock waits for that choice to end. No victim report names the B of another slot,
because B's way is locked from its LockVictim on.

A LockVictim never waits for a way. Two migrations whose lines sit in each other's destination set
would otherwise each hold the way that the other's LockVictim waits for, and only their own
Install, Release or Unlock could free it.

A LockVictim that finds no way of its set that it may choose is answered with OP_NACK from Z
instead of a victim report. The engine reports the slot locked with the victim way not locked, the
locator ends the pending victim choice of that bank and set, and the migration is cancelled. Only
X, when it answered OP_LOCK_DATA, then receives an Unlock.

Hub spill
~~~~~~~~~

When the destination is the hub and its set holds no invalid way, the victim is the hub set's
pseudo-LRU line. It spills to the yard slot that A leaves and loses its sticky shared bit.

Migration fields
~~~~~~~~~~~~~~~~

Every migration command carries the migration slot number in ``mshr`` and the number of the bank it
is addressed to in ``bank``. Every answer to a migration command (OP_LOCK_DATA, OP_NACK, the OP_VICTIM
that answers a LockVictim and the OP_CMD_DONE that answers an Install, Release or Unlock) copies
``mshr`` from the command and carries the answering bank's own number in ``bank``. The locator tells
these answers from those of fills, parity evictions and maintenance by its own state. At most one
victim choice is pending per bank and set, so an OP_VICTIM belongs to the LockVictim or the Allocate
pending in its bank and set.

Once the locator has sent an Install, Release or Unlock, later commands to the same way (an
OP_MAINT_WAY, an OP_PARITY_EVICT or a forwarded request) may follow it before the bank answers.
The slot's lock keeps every transaction of the bank off that way, so the bank decides the Install,
Release or Unlock when it reaches the decision stage, ahead of every later command to the way. A
bank sends the answers for one set to the locator in the order of its decisions, so the first
OP_CMD_DONE from that bank, set and way after the command belongs to the slot. The locator
therefore offers every OP_CMD_DONE to the migration slots before the maintenance and parity
eviction slots.

This rule holds only while one slot at a time waits on a way. A LockVictim cannot choose the way
before the bank has decided the Install, Release or Unlock that frees it, so its OP_VICTIM follows
that OP_CMD_DONE, and a new slot learns of its destination way only after the old answer. The
answer to a Lock goes to the engine instead, outside that order. A slot that took A from a way
right after an Unlock to it could therefore be cancelled and send its own Unlock before the first
OP_CMD_DONE arrives, and both slots would claim that answer. The start refusal for a way that a
slot still waits on (section Migration, step 2) prevents this.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Message
     - Contents
   * - OP_CANDIDATE
     - ``addr`` and ``way`` of the line in the sending bank, and ``bank`` = the destination (the
       hub bank NUM_CORES for a shared line, the accessing core's yard bank for a private line).
       The source bank is given by ``src``.
   * - OP_LOCK
     - ``addr`` = A and ``way`` = A's way in X.
   * - OP_LOCK_VICTIM
     - ``addr`` = A, whose set index selects the set. ``way`` is 0.
   * - OP_VICTIM (LockVictim)
     - as for an Allocate: ``addr`` = B, or A when the chosen way is empty, ``way``,
       ``valid_line``, ``state``, ``sharers`` and ``dirty`` of B.
   * - OP_LOCK_DATA
     - two flits to ``ep_migration`` of the bankset, beat 0 first. ``addr`` is the locked line (A,
       B, or A for an empty way), ``way`` the locked way, ``valid_line`` = 0 for an empty way.
       ``state``, ``sharers`` and ``dirty`` are the same in both flits, ``poison`` belongs to the
       beat. An empty way sends zero data.
   * - OP_NACK
     - ``addr`` = A and ``way`` from the Lock, or ``way`` 0 when Z answers a LockVictim.
   * - OP_INSTALL
     - two flits from the locator, beat 0 first. ``addr`` is the line installed, ``way`` the locked
       way, ``state``, ``sharers`` and ``dirty`` from the line's lock data, ``poison`` and data of
       the beat. The two flits leave the locator back to back, but near probes and other request
       flits may reach the bank between them. An Install takes one command credit.
   * - OP_RELEASE
     - ``addr`` = A and ``way`` = A's way in X.
   * - OP_UNLOCK
     - ``addr`` and ``way`` of the locked way, as in its OP_LOCK_DATA.
   * - OP_CMD_DONE
     - ``addr`` and ``way`` of the command, ``dirty`` = 0.

The banks and the migration engines read the migration settings from the control registers as
``cm_config_t`` (``config_i``). A bank raises candidates only while MIGRATION.ENABLE is 1, with
YARD_THRESHOLD in a yard bank and HUB_THRESHOLD in a hub bank, where a threshold of 0 acts as 1. A
bank never raises a candidate whose destination is its own bank. One enable covers both directions.

The engine takes a token when it accepts a candidate into its queue, so a start that the locator
refuses has spent its token. The queue holds four candidates. A candidate waits there until a slot
is free, and the engine asks the locator to start in queue order.

The migration engine takes only response-class messages from the mesh and sends none. Its Install
data reaches the banks through the locator. When the locator commits, it reads the directory fields
and both beats of each line from the engine's line buffer on the direct ports below and sends them
in the Install flits. The engine registers the word it reads, so the locator presents each address
one cycle before the flit that carries the word. The address names the beat that the next flit
needs if the current one is taken, and a flit that waits keeps its word in the locator. While a
slot waits to commit, the locator keeps beat 0 of that slot's A in the engine's read register, and a
commit whose beat is there goes ahead of the commands of other slots. A slot that becomes ready to
commit while the register holds another word starts one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Port
     - Direction
     - Meaning
   * - start
     - engine to locator
     - valid and ready, with the slot, A, X, A's way in X and Z
   * - start answer
     - locator to engine
     - one cycle, the slot and whether the start was taken or refused
   * - locked
     - engine to locator
     - one cycle when both lock answers of a slot are in, with whether X and whether Z answered
       OP_LOCK_DATA
   * - cancel
     - locator to engine
     - one cycle when a taken migration is cancelled before its commit
   * - done
     - locator to engine
     - one cycle when every Install, Release or Unlock of the slot is answered, with whether the
       migration committed. The engine frees the slot and its line buffers. The port names one
       slot a cycle, so slots that end in the same cycle are answered one after the other, lowest
       slot first, and each stays migrating until its own answer.
   * - buffer read
     - locator from engine
     - slot, line (moving line or victim) and beat in, lock data fields, beat data and poison out
       of a register in the engine in the next cycle

The locator sends OP_LOCK and OP_LOCK_VICTIM back to back once no victim choice is pending in the
set of X or of Z and command credits for X and Z are available. A slot that is cancelled before
then sends neither and is done at once. The locator commits a slot when the engine has reported it
locked with OP_LOCK_DATA from X, the victim report of its LockVictim has arrived, the slot is not
cancelled, command credits for X and Z are available, and the engine's read register holds beat 0
of A. A slot whose victim report names a line that is transient or migrating in another slot is
cancelled. A cancelled slot waits for its locked report, then sends OP_UNLOCK to Z
when Z answered OP_LOCK_DATA and to X when X answered OP_LOCK_DATA.

Maintenance operations
----------------------

The maintenance unit sends an operation by address to the locator of the line's bankset as
OP_MAINT_REQ. The locator looks it up in order with the requests, so the operation is serialized
with every other access to the line.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lookup result
     - Action
   * - resident, not transient, no victim choice pending in its bank and set
     - OP_MAINT_WAY to the bank and way that hold the line, with a write-back credit. The line is
       transient (maintenance) until OP_CMD_DONE.
   * - resident, not transient, a victim choice pending in its bank and set
     - the operation joins the line's conflict queue until the choice has ended
   * - transient, or requests for the line already queued
     - the operation joins the line's conflict queue
   * - migrating
     - the migration is cancelled, and the operation joins the conflict queue
   * - not resident
     - OP_MAINT_DONE at once, with no effect

The bank serves OP_MAINT_WAY behind an open transaction of the line and behind the allocation of
the line's way, like a forwarded request.

* Clean. When the directory shows an E or M owner, the bank sends it OP_SNP_DOWNGRADE (owner 1)
  and merges any dirty data. A dirty line is then written back with OP_MEM_WRITE, and the dirty bit
  is cleared at OP_WB_ACK. The line stays valid and unlocked, and requests to it wait behind the
  transaction.
* Invalidate, and clean and invalidate. The bank locks the way, so that near probes miss and
  forwarded requests are answered with OP_RSP_RETRY. It fences the adapters that near-probe it,
  sends OP_SNP_INVALIDATE to every sharer (owner set for an E or M owner), merges any dirty data,
  writes a dirty line back, waits for OP_WB_ACK and invalidates the way.

The bank then sends OP_CMD_DONE, with ``dirty`` = 1 when it wrote back. A way whose tag fails
parity answers OP_CMD_DONE at once and is left to its parity eviction. At OP_CMD_DONE the locator
ends the maintenance state, invalidates its entry after an invalidation, returns the write-back
credit when ``dirty`` = 0, answers OP_MAINT_DONE and replays the line's queue.

OP_WB_ACK only says that the write-back buffer holds the line, so OP_MAINT_DONE does not yet mean
that memory holds it. The write-back may also be one that the operation did not send. An operation
that reaches the locator while its line is the victim of a fill waits in the conflict queue until
VictimDone, finds the line resident nowhere and completes with no effect, while the victim's
write-back may still wait for its B response. The maintenance unit therefore completes an
operation in two steps.

#. Every locator that the operation named has answered OP_MAINT_DONE. Each write-back that the
   operation caused, and each that ended a transient state the operation waited for, has had its
   OP_WB_ACK, so its data is in a write-back buffer or its write has been issued on AXI.
#. The maintenance unit raises the write-back drain request to both memory interfaces. Each marks
   the writes it holds at that cycle, in the buffer or issued and waiting for B. A mark moves with
   the data, to the write id when the write is issued and to the newer entry when a later
   write-back of the same line replaces the data before issue. A memory interface answers done
   when every marked write has its B response. The operation completes (MAINT_STATUS.DONE) in the
   cycle in which both answer done, and the request then falls.

Writes that enter a buffer after the request are not marked, so the drain ends within the time
that the marked writes need to reach memory under the AXI backpressure, whatever the traffic.

The locator knows the bank and set of an Allocate's victim choice, but not the bank in which a
LockVictim is still choosing. An OP_MAINT_WAY therefore waits for every migration whose line A has
the same set index, from its start until its commit or cancellation, which covers the LockVictim
of that migration. A migration ends without any maintenance step, so the wait cannot deadlock.

A full flush arrives at each locator as one OP_MAINT_REQ with ``keep`` = 1, and the locator walks
its table set by set, every way of every bank. While the walk is in progress the locator refuses
every migration start, and the walk begins only once no migration is between its start and its
commit or cancellation. Without this rule a migration could swap a line from a way that the walk
has not reached into one that it has passed in the same set, and the line would not be flushed.
The ways of a set are read when the walk reaches them, so a line that a migration committed
before the walk began is found in its new way.

The lock is needed because a near probe would otherwise wait behind the invalidation while the
fence waits for that probe. A maintenance operation on a line whose migration has committed
follows the Install into its new bank, because the locator already shows the new location and
the command queue keeps the order.

Errors
------

Data errors
~~~~~~~~~~~

A correctable data error is corrected on the way out of the bank, and the event is counted with
its address in the error log. An uncorrectable error is sent on with the poison bit of its beat
set, logged and signaled on the interrupt. Poison is stored as the reserved check-bit pattern, so
every later read of the beat sees it. It travels with the beat through fill buffers, the
migration engine's buffers, the write-back buffer, AXI and the L1s. A correctable error on a
migrating line moves the corrected data, and a poisoned line moves with its poison. Poisoned data
is never returned as clean.

Tag parity
~~~~~~~~~~

Forwarded requests and commands name the way, so a tag with a parity error never sends a request
elsewhere. A bank that finds a parity error in a way treats the way as not holding the line. It
answers OP_RSP_MISS to a near probe and OP_RSP_RETRY to a forwarded request, and reports the set,
way and bank to the locator with OP_PARITY_ERR. A victim way whose tag fails parity is evicted in
the same way, with the address from the locator table.

The locator reads the line address of that way from its own table, makes the line transient and
sends OP_PARITY_EVICT with the address, the way and ``valid_line`` = 1. A report whose line is
transient (being filled into that way, still a victim there, or under a maintenance operation) is
held until that transient state ends, and is then looked up again. A report whose line is migrating
cancels the migration, as a demand request does, and is held and looked up again until the line has
left the migrating state. No commit starts while a parity report is in the lookup, because the
report must cancel the migration before the Install rewrites the way. A report for a line whose
parity eviction has already started is dropped. The bank fences the line as for a victim. It cannot
trust the sharer vector, so it then sends OP_INV_ORDERED to every core and collects every answer.
At most one answer carries data (section WriteBack data).

Only the tag has failed. The directory row, the data with its check bits and the address from the
locator table are intact, so the line is then evicted as a victim is.

* When an L1 returned data, the bank writes that data back with its own poison.
* Otherwise, when the directory shows the line dirty, it writes back the data array's copy with
  the poison of its stored check bits. A correctable error is corrected, and a beat stored
  poisoned stays poisoned.
* A clean line is not written back, because memory holds it. This includes a line filled
  poisoned after an AXI read error (Interface chapter, section Memory ports).

After the OP_WB_ACK of its write-back, or at once when it writes nothing, the bank invalidates the
way with correct parity and sends OP_CMD_DONE, with ``dirty`` = 1 when it wrote back. The locator
invalidates its entry and replays the line's queue.

The eviction takes a write-back credit, and one credit of the locator's share is kept for parity
evictions alone, so that misses holding every other credit can never stop one. After a write-back
the memory interface returns the credit on the sideband. At an OP_CMD_DONE with ``dirty`` = 0 the
locator returns it to its own pool, as for a maintenance operation.

A report for a way that the table shows empty starts a parity repair, because no victim choice
takes a way in parity error and the way would otherwise stay out of use until reset. The report
goes through the lookup like any other, under a repair address in the set and bankset of the report
whose tag is made of the reporting bank and way. The repair address is transient from the start of
the repair to its OP_CMD_DONE, so a second report of the same way is dropped, and a request for
that address waits as for any transient line. The locator takes a parity eviction slot and sends
OP_PARITY_EVICT with the repair address, the way and ``valid_line`` = 0. The repair takes no
write-back credit. A bank that takes OP_PARITY_EVICT with ``valid_line`` = 0 rewrites the way as
empty with correct parity and clears its directory fields when the way's tag still fails parity,
and leaves the way alone otherwise. It sends nothing to the cores, answers OP_CMD_DONE with
``dirty`` = 0 and lets every victim choice that it had set aside choose again. The locator leaves
its table entry as it is at the OP_CMD_DONE of a repair, because a repair that finds its way sound
may follow a fill that has since taken the way. A fill victim report for the repaired way is sent
after that OP_CMD_DONE, and both travel in order in the response class, so no lookup or fill of the
set sees the repair half done.

A bank logs a tag parity error when it sends OP_PARITY_ERR, and the eviction or repair logs
nothing. The bank holds one report at a time, from the detection of its way until that way's
parity eviction or repair has ended, and detects no other way in error meanwhile. A report is sent
after every locator message of the bank's earlier actions, so it never passes the OP_CMD_DONE of
an eviction or repair that emptied its way, nor the OP_VICTIM of a fill into it. A victim choice
or near probe that finds several ways of a set in error reports the lowest of them. Each way in
error is therefore reported and logged once. The locator holds one report of every bank and hub
sub-bank, so no report is ever lost, and a request that meets another way in error is answered
with OP_RSP_RETRY until that way is reported in turn. A report taken from the locator's holds
leaves its hold free for itself, so full holds never stop the reports.

The Invalidate of a parity eviction travels in the response class, behind the bank's earlier
answers to that core. The request that found the error waits at the locator behind the eviction,
and its adapter delivers the Invalidate at once because no answer to that request can be behind
it. An ordinary snoop would be held by the adapter until that request is answered, which would
never happen.

A parity error in the locator table is logged as fatal and raises the interrupt. The contents of
that bankset can no longer be trusted, and the block must be reset.

Memory errors
~~~~~~~~~~~~~

A read with an SLVERR or DECERR response on any beat fills the line with both beats poisoned and
is logged. A write with an error response is logged and raises the interrupt. The line's data is
then lost.

Credits
-------

The credit pools, their sizes and their rules are given in the Architecture chapter, section Flow
control and credits. Near-probe credits return with the bank's first answer to the probe, and
write-back credits return inside the locator or on the sideband. An Allocate or LockVictim that
chooses a way returns its command credit in its OP_VICTIM with ``credit`` = CREDIT_BANK_CMD. Every
other credit returns as an OP_CREDIT message whose ``credit`` field names the pool, among them the
command credit of every other command and of an Allocate that parks. The locator counts a command
credit from either message, so every command returns exactly one. CREDIT_BANK_CMD carries an
address of the command's set, which selects the hub sub-bank, and CREDIT_FILL carries the fill id.

.. include:: models.rst
