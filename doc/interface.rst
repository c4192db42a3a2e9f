Interface
=========

The top level of Comoe-L2 is ``cm_l2_top``. It has one coherent port per core, two AXI4 memory
masters, an APB4 configuration slave, an interrupt and an initialization flag. Types and constants
come from ``cm_pkg``, and every port array of the core port has NUM_CORES entries, one per core.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Legal values
   * - NUM_CORES
     - 8
     - 4 or 8
   * - NUM_BANKSETS
     - 4
     - 2, 3 or 4
   * - BANK_KB
     - 256
     - a power of two, 32 or more
   * - NUM_MSHRS
     - 16
     - 4 to 16

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 22 36

   * - Port
     - Dir
     - Type or width
     - Function
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``core_req_valid_i``, ``core_req_ready_o``
     - in, out
     - 1 each, [NUM_CORES]
     - request channel handshake
   * - ``core_req_i``
     - in
     - ``cm_core_req_t`` [NUM_CORES]
     - request
   * - ``core_snp_valid_o``, ``core_snp_ready_i``
     - out, in
     - 1 each, [NUM_CORES]
     - snoop channel handshake
   * - ``core_snp_o``
     - out
     - ``cm_core_snp_t`` [NUM_CORES]
     - snoop
   * - ``core_snp_rsp_valid_i``, ``core_snp_rsp_ready_o``
     - in, out
     - 1 each, [NUM_CORES]
     - snoop response channel handshake
   * - ``core_snp_rsp_i``
     - in
     - ``cm_core_snp_rsp_t`` [NUM_CORES]
     - snoop response
   * - ``core_rsp_valid_o``, ``core_rsp_ready_i``
     - out, in
     - 1 each, [NUM_CORES]
     - response channel handshake
   * - ``core_rsp_o``
     - out
     - ``cm_core_rsp_t`` [NUM_CORES]
     - response beat
   * - ``core_wdata_valid_i``, ``core_wdata_ready_o``
     - in, out
     - 1 each, [NUM_CORES]
     - upstream data channel handshake
   * - ``core_wdata_i``
     - in
     - ``cm_core_wdata_t`` [NUM_CORES]
     - WriteBack or snoop data beat
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 
     - [MEM_PORTS]
     - two AXI4 masters (see Memory ports)
   * - ``paddr_i``
     - in
     - 12
     - APB address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB control
   * - ``pwdata_i``
     - in
     - 32
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - APB write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB protection type, not used
   * - ``prdata_o``
     - out
     - 32
     - APB read data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - APB ready and error
   * - ``irq_o``
     - out
     - 1
     - interrupt, level sensitive, active high
   * - ``init_done_o``
     - out
     - 1
     - tag sweep after reset has ended

Core port
---------

Each core connects through four channels: request, snoop, snoop response and data. The data channel
runs in both directions. Toward the core it is part of the response channel, which carries read
data and dataless completions. Toward the L2 it carries WriteBack data and snoop data. Every
channel uses a valid and ready handshake. A transfer takes place in a cycle in which both are high.
Once valid is asserted, valid and the payload stay unchanged until the transfer, and valid never
depends on ready of the same channel.

Request channel
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field of ``cm_core_req_t``
     - Bits
     - Meaning
   * - ``op``
     - 3
     - REQ_READ_SHARED (0), REQ_READ_UNIQUE (1), REQ_UPGRADE (2), REQ_WRITEBACK (3),
       REQ_EVICT (4). Values 5 to 7 must not be sent.
   * - ``addr``
     - 34
     - line address, bits [39:6] of the byte address

The L1 sends a ReadShared for a line it does not hold, a ReadUnique for a line it does not hold or
holds in S, and an Upgrade for a line it holds in S. A line in M leaves by WriteBack. A line in S
leaves by Evict, and a line in E by Evict or WriteBack. Once the L1 has sent a WriteBack or an
Evict, it no longer holds the line. An L1 has at most one ReadShared, ReadUnique or Upgrade of a
line in flight. It may send a read of a line right after its own WriteBack or Evict of that line.

``core_req_ready_o`` is low until ``init_done_o`` is high. After that it can be low for a time, for
example while the 32-entry reorder buffer of the core's adapter is full or, for a WriteBack, while
all four WriteBack line buffers of the adapter are in use.

Response channel
~~~~~~~~~~~~~~~~

Every request gets exactly one response, and the responses of a core are delivered in the order in
which its requests were accepted. A response is one beat when it carries no data and two beats
when it does. Beat 0 holds bytes 0 to 31 of the line and beat 1 bytes 32 to 63.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field of ``cm_core_rsp_t``
     - Bits
     - Meaning
   * - ``data``
     - 256
     - one beat of line data, undefined when ``has_data`` is 0
   * - ``poison``
     - 1
     - the data of this beat is poisoned, always 0 when ``has_data`` is 0
   * - ``has_data``
     - 1
     - the response has two data beats
   * - ``last``
     - 1
     - last beat of the response
   * - ``grant``
     - 2
     - state the L1 takes for the line, MESI_I (0), MESI_S (1), MESI_E (2), MESI_M (3)
   * - ``served``
     - 2
     - where the request was served (table below)
   * - ``node``
     - 6
     - endpoint number of the bank or locator that completed the request (see the Architecture
       chapter, section Endpoint numbering)

``grant``, ``served``, ``node`` and ``has_data`` are the same on both beats of a response.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - ``served``
     - Meaning
   * - SERVED_YARD (0)
     - the requester's own yard bank
   * - SERVED_HUB (1)
     - the hub bank of the line's bankset
   * - SERVED_FAR (2)
     - the yard bank of another core, or the locator for a stale WriteBack or Evict
   * - SERVED_MEMORY (3)
     - the line was filled from memory for this request, into the fill bank that ``node`` names:
       the requester's own yard bank, or the line's static bank when PLACEMENT.STATIC is set when
       the locator allocates the miss (see the Registers chapter, section Placement)

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Request
     - Response
     - Grant
   * - ReadShared
     - two beats
     - E when no other L1 holds the line, otherwise S
   * - ReadUnique
     - two beats
     - M
   * - Upgrade
     - one beat, or two beats
     - M, with data when the core's copy was invalidated before the Upgrade was served
   * - WriteBack
     - one beat
     - I
   * - Evict
     - one beat
     - I

A snoop that meets a response on its way to the core can lower the grant of a read or Upgrade
response to S (after a Downgrade) or I (after an Invalidate). The L1 takes the lowered grant as its
new state. A ReadUnique or Upgrade that completes below M has not obtained write permission, and
the L1 must send it again. The data of a ReadShared that completes in I was current when the bank
served the request. The L1 may use it for the access that caused the request but must not keep the
line.

Snoop channel
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field of ``cm_core_snp_t``
     - Bits
     - Meaning
   * - ``op``
     - 1
     - SNP_INVALIDATE (0) or SNP_DOWNGRADE (1)
   * - ``addr``
     - 34
     - line address
   * - ``owner``
     - 1
     - the L2 addresses the core as the E or M owner of the line (1) or as a sharer (0)

A Downgrade asks the L1 to keep at most a clean S copy, and an Invalidate asks it to keep nothing.
A snoop can name a line that the L1 does not hold, and the ``owner`` flag does not change what the
L1 must answer.

Snoop response channel
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field of ``cm_core_snp_rsp_t``
     - Bits
     - Meaning
   * - ``dirty``
     - 1
     - the L1 returns the line, and two WDATA_SNOOP beats follow on the data channel
   * - ``keep``
     - 1
     - the L1 still holds the line in S after the snoop

The L1 answers each snoop with one snoop response, in the order in which the snoops were delivered.

Upstream data channel
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Field of ``cm_core_wdata_t``
     - Bits
     - Meaning
   * - ``kind``
     - 1
     - WDATA_WRITEBACK (0) or WDATA_SNOOP (1)
   * - ``data``
     - 256
     - one beat of line data, beat 0 first
   * - ``poison``
     - 1
     - the data of this beat is poisoned
   * - ``last``
     - 1
     - second beat of the line

Every WriteBack request is followed by two WDATA_WRITEBACK beats, and every snoop response with
``dirty`` = 1 by two WDATA_SNOOP beats. The first beat can be sent in the cycle in which its request
or snoop response is accepted, or later, but never earlier. Beats of one kind come in order, beat 0
and then beat 1 of each line, with WriteBack lines in the order of their requests and snoop lines
in the order of their snoop responses. Beats of the two kinds may be interleaved in any way.
``core_wdata_ready_o`` is high whenever ``init_done_o`` is high, so snoop data never waits behind
WriteBack data.

Obligations of the L1
~~~~~~~~~~~~~~~~~~~~~

The protocol is free of deadlock only if every L1 meets the following rules.

* The L1 answers every snoop at once from the state it holds when the snoop is delivered. Neither
  accepting the snoop nor answering it may wait for a request, a response or a WriteBack of its
  own.
* After an Invalidate it keeps nothing (``keep`` = 0). After a Downgrade it keeps S if it held the
  line (``keep`` = 1), and answers ``keep`` = 0 otherwise.
* It answers ``dirty`` = 1, followed by the line, when it held the line in M, in E after writing
  it, or with a WriteBack in flight whose data it has not yet returned in a snoop answer. It
  answers ``dirty`` = 0 otherwise.
* A WriteBack is in flight from the cycle in which the L1 gives up the line, whether or not the
  request has been accepted, until the WriteBack's response arrives. The L1 keeps the WriteBack's
  data for that time and sends its two beats on the upstream data channel in every case.
* It returns the data of a WriteBack in one snoop answer at most. The first snoop of the line
  while the WriteBack is in flight is answered with that data, and every later one with
  ``dirty`` = 0 and ``keep`` = 0. The bank cannot tell a second copy of the data from a newer line
  (see the Protocol chapter, section WriteBack data).
* It sends again a ReadUnique or Upgrade that completes below M.
* It returns every beat it received poisoned with its poison bit set, in WriteBacks and in snoop
  data.
* It accepts responses without waiting for any other channel of its port.

Memory ports
------------

Port p is an AXI4 master that serves the banksets whose number has bit 0 equal to p. All signals
below are arrays of MEM_PORTS (2) entries.

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

   * - Signal
     - Dir
     - Bits
     - Value or use
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1 each
     - write address handshake
   * - ``m_axi_awid_o``
     - out
     - 5
     - write-back buffer entry, 0 to 15
   * - ``m_axi_awaddr_o``
     - out
     - 40
     - line address followed by six zero bits
   * - ``m_axi_awlen_o``
     - out
     - 8
     - 1 (two beats)
   * - ``m_axi_awsize_o``
     - out
     - 3
     - 5 (32 bytes)
   * - ``m_axi_awburst_o``
     - out
     - 2
     - INCR (1)
   * - ``m_axi_awuser_o``
     - out
     - 1
     - 1 when either beat of the line is poisoned
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1 each
     - write data handshake
   * - ``m_axi_wdata_o``
     - out
     - 256
     - beat data, beat 0 first
   * - ``m_axi_wstrb_o``
     - out
     - 32
     - all ones
   * - ``m_axi_wlast_o``
     - out
     - 1
     - 1 on the second beat
   * - ``m_axi_wuser_o``
     - out
     - 1
     - poison of this beat
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1 each
     - write response handshake
   * - ``m_axi_bid_i``
     - in
     - 5
     - ID of the completed write
   * - ``m_axi_bresp_i``
     - in
     - 2
     - OKAY, or SLVERR or DECERR for a failed write
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1 each
     - read address handshake
   * - ``m_axi_arid_o``
     - out
     - 5
     - read tracker entry, 0 to 31
   * - ``m_axi_araddr_o``
     - out
     - 40
     - line address followed by six zero bits
   * - ``m_axi_arlen_o``, ``m_axi_arsize_o``, ``m_axi_arburst_o``
     - out
     - 8, 3, 2
     - 1, 5 and INCR, as for writes
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1 each
     - read data handshake
   * - ``m_axi_rid_i``
     - in
     - 5
     - ID of the read
   * - ``m_axi_rdata_i``
     - in
     - 256
     - beat data, beat 0 first
   * - ``m_axi_rresp_i``
     - in
     - 2
     - OKAY, or SLVERR or DECERR for a failed read
   * - ``m_axi_rlast_i``
     - in
     - 1
     - last beat of the read
   * - ``m_axi_ruser_i``
     - in
     - 1
     - poison of this beat

The AXI4 signals that are not listed (AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION) are not ports
of the block. The system ties them to the values its memory needs, and AxLOCK must be 0.

Every transaction moves one whole line as a two-beat INCR burst. A port has at most 32 reads and
16 writes outstanding, each with its own ID, so IDs are never shared by two transactions in flight.
Read data of different IDs can return in any order, and beats of different reads may interleave.
Write responses can also return in any order. The memory must store the WUSER bit of each beat and
return it as RUSER when the beat is read.

A read with SLVERR or DECERR on either beat fills the line, and answers the requester, with both
beats poisoned, and is logged. Memory still holds the line, so a clean line filled this way is not
written back when it is evicted, and a later fill reads memory again. Data that a core returns dirty
is written back with its poison bits. A write with SLVERR or DECERR is logged and raises the
interrupt, and the written data is lost. EXOKAY cannot occur, because no exclusive access is issued.

The block never issues any of the following.

* A transaction before ``init_done_o`` is high.
* A read of a line whose write-back is held in the write-back buffer. Such a read is served from
  the buffer.
* A read of a line whose write is waiting for its B response. Such a read is issued after that
  response.
* A second write of a line whose write is waiting for its B response.
* A burst of another length, size or type, a write with partial strobes, or an exclusive access.

Configuration port
------------------

The APB4 slave holds ``pready_o`` low from reset until ``init_done_o`` is high, so a transfer
started during the tag sweep completes after it. The register map, reset values, access types, the
use of ``pstrb_i`` and the addresses that answer ``pslverr_o`` are given in the Registers chapter.

Interrupt and initialization
----------------------------

``irq_o`` is high while any enabled interrupt status bit is set. The sources are data, tag and
memory errors and the completion of maintenance operations, and their status and enable bits are
given in the Registers chapter.

``init_done_o`` is low during reset and rises once every bank and locator has cleared its tags,
which takes one set per cycle. It rises at most BANK_KB + 8 cycles after reset is released and
stays high until the next reset.

Reset
-----

``rst_ni`` is asserted asynchronously and released synchronously inside the block. The reset covers
the whole coherence domain. The L1s of all cores and the AXI memory slave must be reset together
with the block.

* While ``rst_ni`` is low, no ready output is high and no valid output is high.
* From reset until ``init_done_o`` rises, ``core_req_ready_o`` and ``pready_o`` stay low, and no
  snoop, response or AXI transaction is issued.
* Requests accepted before the reset are never answered. AXI transactions outstanding at the reset
  are abandoned, and the slave must not answer them after the reset.
* The reset loses the contents of the cache and of the write-back buffers, including dirty data.
  Memory keeps the writes that completed before the reset.

A reset of the block alone, with the L1s or the AXI slave left running, is not supported. The L1s
would keep lines that no sharer bit records, so a second writer could appear and invalidations
would be lost. A response to an AXI transaction issued before the reset could be matched to a
reused ID and install wrong data, and a write issued before the reset could reach memory after a
later read of the same line.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - two cores, one line
     - served one at a time by the bank that holds the line, in arrival order at that bank, or
       queued at the locator in arrival order while the line is missing or moving
   * - one core, two requests to one line
     - the later request is held in the adapter until the earlier completes
   * - a snoop crossing a response to the same core and line
     - the snoop is delivered right after the response, or before it with the response's grant
       lowered (see the Protocol chapter, section Snoops and responses). The snoop is never
       transferred in the same cycle as either beat of the response, or between them
   * - two Upgrades from sharers in one cycle
     - one is granted M without data. The other core first receives an Invalidate, and its
       Upgrade is then served as a ReadUnique with data and M
   * - a WriteBack racing a snoop to the same line
     - when the snoop comes first, the L1 answers it with the WriteBack data and the WriteBack
       completes as stale with no Pull. Otherwise the bank takes the data, and the snoop is not
       sent to that core
   * - a read of a line whose write-back is in the memory interface
     - served from the write-back buffer, or issued after the write's B response
   * - a request to a line chosen as a victim
     - waits at the locator until the line has left, then misses and refills
   * - a request to a line whose miss has delivered its data but is not yet installed, from the
       requester or another core
     - waits at the locator while the miss is in progress, then at the bank until the line is
       installed with the requester as its owner, and is then served
   * - a request to a line being migrated
     - cancels the migration before its commit, or is served at the new location after it
   * - misses to one set of one bank
     - their victim choices are made one at a time, in arrival order at the locator
   * - a maintenance operation racing traffic to its line
     - serialized at the locator in arrival order
   * - a maintenance operation on a line whose write-back is in flight, its own or that of a
       fill victim
     - MAINT_STATUS.DONE and the done interrupt follow the B response of that write
   * - reads on one AXI port
     - the order of read data is free
   * - all miss-status registers of a locator busy
     - further misses of the bankset wait, hits go on
