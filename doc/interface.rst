Kalmia-SCL interface specification
==================================

Kalmia-SCL is a polar codec for 5G NR control channels. It decodes PDCCH and
PBCH with a CRC-aided successive-cancellation list (SCL) decoder of list size 2,
4 or 8 over 4-bit leaves, and it encodes uplink UCI. The block is one
synchronous design on a single clock (``clk``, 96 MHz) with one synchronous
active-low reset (``rst_n``).

Software posts jobs as 64-byte descriptors into two rings in system memory.
The block fetches them over its AXI4 manager port, takes each slot's LLRs from
an AXI4-Stream port into one of two banks, runs one job at a time and writes
exactly one result record per job back to memory. UCI jobs produce a coded bit
stream on a second AXI4-Stream port. Registers, the interrupt and the slot tick
sit on the AXI4-Lite port.

This document is the contract for the reference model and the tests. Every
field, code and rule that is visible at the ports or in memory is given here.
Cycle counts in records and registers are measurements, and a model is not
expected to reproduce them.

Ports
-----

.. list-table:: kal_top ports
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axil_awaddr``
     - in
     - 12
     - Register write address, byte address (bits 1:0 ignored)
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_awvalid`` / ``s_axil_awready``
     - in / out
     - 1 / 1
     - Write address handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Byte strobes, honoured per byte
   * - ``s_axil_wvalid`` / ``s_axil_wready``
     - in / out
     - 1 / 1
     - Write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - Always OKAY (0)
   * - ``s_axil_bvalid`` / ``s_axil_bready``
     - out / in
     - 1 / 1
     - Write response handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - Register read address (bits 1:0 ignored)
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_arvalid`` / ``s_axil_arready``
     - in / out
     - 1 / 1
     - Read address handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - Always OKAY (0)
   * - ``s_axil_rvalid`` / ``s_axil_rready``
     - out / in
     - 1 / 1
     - Read data handshake
   * - ``m_axi_*``
     - 
     - 
     - AXI4 manager, table below
   * - ``s_axis_llr_tdata``
     - in
     - 64
     - Eight LLRs, LLR i in bits 8i+7:8i, 8-bit two's complement, positive means bit 0
   * - ``s_axis_llr_tkeep``
     - in
     - 8
     - Byte i low: LLR i is stored as 0
   * - ``s_axis_llr_tuser``
     - in
     - 16
     - Slot number, sampled on the first beat of a packet only
   * - ``s_axis_llr_tlast``
     - in
     - 1
     - Last beat of the slot's packet
   * - ``s_axis_llr_tvalid`` / ``s_axis_llr_tready``
     - in / out
     - 1 / 1
     - LLR handshake
   * - ``m_axis_uci_tdata``
     - out
     - 32
     - Coded bits, bit j of beat b is coded bit 32b + j
   * - ``m_axis_uci_tkeep``
     - out
     - 4
     - All ones except on the last beat (see UCI output)
   * - ``m_axis_uci_tlast``
     - out
     - 1
     - Last beat of one UCI job's packet
   * - ``m_axis_uci_tvalid`` / ``m_axis_uci_tready``
     - out / in
     - 1 / 1
     - UCI handshake
   * - ``i_slot_tick``
     - in
     - 1
     - One-cycle pulse per slot, synchronous to ``clk``, ticks at least two cycles apart
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

The AXI4 manager uses INCR bursts of 64-bit beats only. Every burst is 8-byte
aligned, carries at most 16 beats and never crosses a 4 KB boundary. All reads
use one ID and all writes use one ID, so responses return in order.

.. list-table:: ``m_axi_*`` signals
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Value or function
   * - ``awid`` / ``arid``
     - out
     - 4 / 4
     - Always 0
   * - ``awaddr`` / ``araddr``
     - out
     - 40 / 40
     - Byte address, bits 2:0 always 0
   * - ``awlen`` / ``arlen``
     - out
     - 8 / 8
     - Beats minus one, 0 to 15
   * - ``awsize`` / ``arsize``
     - out
     - 3 / 3
     - Always 3 (8 bytes)
   * - ``awburst`` / ``arburst``
     - out
     - 2 / 2
     - Always 1 (INCR)
   * - ``awlock`` / ``arlock``
     - out
     - 1 / 1
     - Always 0
   * - ``awcache`` / ``arcache``
     - out
     - 4 / 4
     - Always 4'b0011 (normal, non-cacheable, bufferable)
   * - ``awprot`` / ``arprot``
     - out
     - 3 / 3
     - Always 3'b010 (unprivileged, non-secure, data)
   * - ``awqos`` / ``arqos``
     - out
     - 4 / 4
     - Always 0
   * - ``awvalid``, ``awready``, ``arvalid``, ``arready``
     - out, in
     - 1
     - Address handshakes
   * - ``wdata``
     - out
     - 64
     - Write data, little-endian
   * - ``wstrb``
     - out
     - 8
     - Always 8'hFF
   * - ``wlast``
     - out
     - 1
     - Last beat of a write burst
   * - ``wvalid``, ``wready``
     - out, in
     - 1
     - Write data handshake
   * - ``bid``
     - in
     - 4
     - Ignored
   * - ``bresp``
     - in
     - 2
     - OKAY or EXOKAY is success, SLVERR or DECERR is an error
   * - ``bvalid``, ``bready``
     - in, out
     - 1
     - Write response handshake
   * - ``rid``
     - in
     - 4
     - Ignored
   * - ``rdata``
     - in
     - 64
     - Read data, little-endian
   * - ``rresp``
     - in
     - 2
     - OKAY or EXOKAY is success, SLVERR or DECERR is an error
   * - ``rlast``
     - in
     - 1
     - Ignored, the manager counts beats
   * - ``rvalid``, ``rready``
     - in, out
     - 1
     - Read data handshake

Reset
~~~~~

There is one reset, and it resets the whole block. While ``rst_n`` is low,
every ready and valid output (``s_axil_awready``, ``s_axil_wready``,
``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``,
``s_axis_llr_tready``, ``m_axis_uci_tvalid``) and ``o_irq`` are low, so no port
accepts or offers a transfer. A reset clears every job, bank, ring index,
counter and register to the reset values given below. One clock edge with
``rst_n`` low resets the block.

- The first clock edge with ``rst_n`` high may already complete an AXI4-Lite
  address handshake. ``s_axil_awready``, ``s_axil_wready`` and
  ``s_axil_arready`` are high in the first cycle after reset.
- A reset in the middle of an AXI4 burst abandons it. The interconnect and the
  memory must be reset with the block, as AXI requires.
- A reset in the middle of an LLR packet drops the rest of it. The next beat
  accepted after reset is taken as the first beat of a new packet, and its
  ``tuser`` is its slot number. ``s_axis_llr_tready`` is high in the first
  cycle after reset, so the first clock edge with ``rst_n`` high may already
  take that beat.
- A reset in the middle of a UCI packet ends it without ``tlast``. The stream's
  consumer must be reset with the block.

Operation
---------

Rings and jobs
~~~~~~~~~~~~~~

Each ring has a base address, a size of 2^SIZE descriptors, a producer index
written by software and a consumer index written by hardware. Indices wrap at
2^SIZE. The ring is empty when PRODUCER equals CONSUMER, so it holds at most
2^SIZE - 1 jobs. Descriptor i sits at BASE + 64 i and is read as one burst of 8
beats.

- The high ring carries PDCCH and PBCH jobs. The low ring carries UCI jobs.
- Jobs of one ring run and retire in ring order.
- The candidate list of a PDCCH job is read right after its descriptor.
- A job retires in the cycle after the write response of the last burst of its
  result. In that cycle CONSUMER steps by one and IRQ_STATUS.DONE_HIGH or
  DONE_LOW is set.
- Fetching stops while CTRL.ENABLE is 0. Jobs already fetched still run and
  retire.

We run one job at a time on the engine. A decode job needs the bank that holds
its slot. A high-ring job whose bank is not READY waits at the head of its ring
without holding the engine, and at most one job waits. At every job boundary
the engine takes work in this order:

1. a fetched high-ring job whose bank is READY;
2. the next high-ring descriptor, if no high-ring job is fetched and the high
   ring is not empty, which runs at once if its bank is READY and waits
   otherwise;
3. the next low-ring descriptor, if no low-ring job is fetched, the low ring is
   not empty and the previous UCI packet has left ``m_axis_uci``.

A job, or a descriptor read error, counts as fetched until the result writer
takes it. Item 3 also waits while a high-ring job or descriptor read error
that waits for the writer holds back a further high-ring descriptor.

A waiting job takes its place under item 1 from the second cycle after the
``tlast`` handshake of its bank's packet. A low-ring descriptor whose read
address is sent by that cycle goes ahead of it.

A PDCCH job with a candidate count of 0 and a job that is malformed do not wait
for a bank. They end at once and write their header.

Results are written one job at a time. A descriptor read error takes its turn
at the result writer in the same way, although it writes nothing, and its
CONSUMER step is made in that turn. When a high-ring entry and a low-ring entry
both wait for the writer, the high-ring entry goes first, unless the writer's
previous turn was for the high ring, a descriptor read error included. A
low-ring job with a final status therefore waits for at most one high-ring
turn, including one already in progress.

PDCCH and PBCH jobs
~~~~~~~~~~~~~~~~~~~

A PDCCH job runs its candidate list in list order, one decode attempt per
entry. Each entry names its CCEs, the payload size A, the rate-matched length
E, an optional explicit code length N and one of four scrambling identities.
Each attempt is checked against up to eight RNTIs at once. A PBCH job is a
single attempt over eight consecutive CCE slots with A = 32, E = 864 and
N = 512.

An attempt goes through read-out (normalization), descrambling, rate recovery,
construction and SCL decoding, as given in section Decode arithmetic. It ends
with one attempt status. When the last attempt has ended, hits that repeat
another hit are marked DUPLICATE, and only then is the result written, so every
status in a result is final.

Configuration registers METRIC_THR, ERASE_THR, NORM_TARGET and SHADOW_MARGIN
are sampled when a decode job's first attempt starts, which is after its
descriptor has been read and its bank has been locked, and they hold for the
whole job. A write while the job's descriptor is read or while the job waits
for its bank therefore applies to that job.

UCI jobs
~~~~~~~~

A UCI job reads A payload bits from memory, encodes them with E and N as given
in section UCI encoding and buffers the E coded bits. The job's status is OK
once the whole packet is buffered. The packet is then offered on
``m_axis_uci`` in one AXI4-Stream packet, while the result header is written.
A UCI job that ends with any other status sends no beat. A packet that has
started always runs to its ``tlast``. The next UCI job starts once the previous
packet has left the port and the result writer has taken the previous job, so
a stalled UCI consumer never blocks decode jobs.

Registers
---------

All registers are 32 bits wide at word-aligned offsets of the 12-bit
AXI4-Lite space. Unused bits read 0 and ignore writes. Unmapped offsets read 0
and ignore writes. Every response is OKAY. A write changes only the bytes whose
``wstrb`` bit is set, and a field with a range check is checked on its new
value after the byte merge. A write with no ``wstrb`` bit set changes nothing
and has no side effect.

Access types:

- RO: read only, writes ignored.
- RW: read and write.
- W1C: a 1 written to a bit clears it.
- WC: any write clears the whole register.
- W1P: a 1 written starts an action, the bit reads 0.

A write of an out-of-range value to a ranged RW field leaves the field
unchanged. The other fields of the same register still take their new value.

.. list-table:: Register map
   :header-rows: 1
   :widths: 9 22 7 13 49

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4B414C4D
     - Block identifier ("KALM")
   * - 0x004
     - VERSION
     - RO
     - 0x00010001
     - [31:16] MAJOR = 1, [15:0] MINOR = 1
   * - 0x008
     - CTRL
     - RW, W1P
     - 0
     - [0] ENABLE (RW), [1] ABORT (W1P)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] ABORTING, [2] RUNNING, [3] WAITING, [4] UCI_ACTIVE, [5] LLR_ACTIVE
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [11:0] one bit per cause, table below
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - [11:0] one bit per cause
   * - 0x018
     - SLOT_TICK_COUNT
     - RO
     - 0
     - [31:0] slot ticks since reset, wraps
   * - 0x020
     - DEADLINE_TICKS
     - RW
     - 1
     - [3:0] 1 to 15
   * - 0x024
     - WAIT_TICKS
     - RW
     - 2
     - [3:0] 1 to 15
   * - 0x028
     - METRIC_THR
     - RW
     - 512
     - [15:0] metric gate per 256 LLRs
   * - 0x02C
     - ERASE_THR
     - RW
     - 1
     - [13:0] CCE erasure threshold
   * - 0x030
     - NORM_TARGET
     - RW
     - 8
     - [4:0] 1 to 31, target mean magnitude
   * - 0x034
     - SHADOW_MARGIN
     - RW
     - 16
     - [11:0] path metric margin of the shadow rule
   * - 0x040
     - HIGH_BASE_LO
     - RW
     - 0
     - [31:6] base address bits 31:6, bits 5:0 read 0
   * - 0x044
     - HIGH_BASE_HI
     - RW
     - 0
     - [7:0] base address bits 39:32
   * - 0x048
     - HIGH_SIZE
     - RW
     - 4
     - [3:0] log2 of the descriptor count, 1 to 12
   * - 0x04C
     - HIGH_PRODUCER
     - RW
     - 0
     - [11:0] 0 to 2^SIZE - 1
   * - 0x050
     - HIGH_CONSUMER
     - RO
     - 0
     - [11:0] next descriptor to retire
   * - 0x060 to 0x070
     - LOW_BASE_LO to LOW_CONSUMER
     - 
     - 
     - Same as 0x040 to 0x050, for the low ring
   * - 0x080
     - BANK0_STATUS
     - RO
     - 0
     - [15:0] SLOT, [17:16] STATE, [18] IN_USE, [23:20] TICKS_LEFT, [31:24] CCES
   * - 0x084
     - BANK1_STATUS
     - RO
     - 0
     - Same for bank 1
   * - 0x090
     - FETCH_ERR_INFO
     - RO
     - 0
     - [11:0] INDEX, [16] RING (0 high, 1 low)
   * - 0x094
     - FETCH_ERR_ADDR_LO
     - RO
     - 0
     - [31:0] descriptor address bits 31:0
   * - 0x098
     - FETCH_ERR_ADDR_HI
     - RO
     - 0
     - [7:0] descriptor address bits 39:32
   * - 0x09C
     - RESULT_ERR_ADDR_LO
     - RO
     - 0
     - [31:0] burst address bits 31:0
   * - 0x0A0
     - RESULT_ERR_ADDR_HI
     - RO
     - 0
     - [7:0] burst address bits 39:32
   * - 0x0B0
     - ATTEMPT_CYCLES_LAST
     - RO
     - 0
     - [15:0] cycles of the last decoded attempt
   * - 0x0B4
     - ATTEMPT_CYCLES_MAX
     - WC
     - 0
     - [15:0] largest attempt cycle count since the last clear
   * - 0x0B8
     - JOB_CYCLES_LAST
     - RO
     - 0
     - [31:0] cycles of the last retired job
   * - 0x0BC
     - DROPPED_BEATS
     - WC
     - 0
     - [31:0] LLR beats dropped, saturating
   * - 0x0C0 to 0x0DC
     - ERR_COUNT_*
     - WC
     - 0
     - [15:0] per-cause counters, saturating at 65,535, table below

CTRL and STATUS
~~~~~~~~~~~~~~~

ENABLE lets the block fetch descriptors. Writing 1 to ABORT starts an abort
(section Abort) and sets STATUS.ABORTING. The abort is complete in the cycle
after every job the block held has retired, or two cycles after it takes
effect when the block holds no job. Then ENABLE and ABORTING clear and
IRQ_STATUS.ABORT_DONE is set. While ABORTING is 1, writes to ENABLE and ABORT
are ignored, so ENABLE reads 1 until the abort is complete if it was 1 before.
A single write of ENABLE = 1 and ABORT = 1 starts the abort and leaves ENABLE
as it was.

.. list-table:: STATUS fields
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Set while
   * - BUSY
     - a job is fetched, waiting, running or has a result write outstanding, or a descriptor read is in flight
   * - ABORTING
     - an abort has been written and is not complete
   * - RUNNING
     - a job holds the engine
   * - WAITING
     - a fetched decode job waits for its bank
   * - UCI_ACTIVE
     - a UCI packet is buffered and not yet fully sent
   * - LLR_ACTIVE
     - an LLR packet has started and its ``tlast`` beat has not been accepted

Interrupt causes and error counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cause sets its IRQ_STATUS bit in the cycle of its event and, where it has a
counter, increments the counter in the same cycle. Counters saturate at 65,535
and are cleared by any write.

.. list-table:: Interrupt causes
   :header-rows: 1
   :widths: 6 16 12 66

   * - Bit
     - Name
     - Counter
     - Event
   * - 0
     - DONE_HIGH
     - 
     - a high-ring job retired, any status
   * - 1
     - DONE_LOW
     - 
     - a low-ring job retired, any status
   * - 2
     - FETCH_ERROR
     - 0x0C0
     - a descriptor read error took its turn at the result writer
   * - 3
     - AXI_ERROR
     - 0x0C4
     - a job retired with status AXI_ERROR
   * - 4
     - RESULT_ERROR
     - 0x0C8
     - a job retired with an error response on its result write
   * - 5
     - OVERFLOW
     - 0x0CC
     - an LLR packet dropped its first beat beyond 1,728
   * - 6
     - WATCHDOG
     - 0x0D0
     - an attempt ended with status WATCHDOG
   * - 7
     - MALFORMED
     - 0x0D4
     - a job retired with job status MALFORMED
   * - 8
     - STALE_SLOT
     - 0x0D8
     - a job retired with status STALE_SLOT
   * - 9
     - DEADLINE
     - 0x0DC
     - a job retired in which the deadline aborted or skipped at least one attempt
   * - 10
     - 
     - 
     - Reserved, reads 0
   * - 11
     - ABORT_DONE
     - 
     - an abort completed

``o_irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``, a level that follows the
registers in the same cycle. The counter of cause bit b is at offset
0x0C0 + 4 (b - 2). Attempt-level MALFORMED entries are not counted, because
the result shows them. Bit 10 and offset 0x0E0 belonged to the former job
status UNSUPPORTED. They read 0 and ignore writes, also in IRQ_ENABLE.

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

- DEADLINE_TICKS is sampled when a bank completes. WAIT_TICKS is sampled when
  a job starts to wait. A later write does not change a running count.
- METRIC_THR sets the gate G = (METRIC_THR x E) >> 8 of each attempt. The
  reset value 512 places the gate at 2 per LLR of normalized magnitude 8.
- ERASE_THR marks a CCE erased when its magnitude sum is below it. The reset
  value 1 erases only CCEs whose 108 LLRs are all zero. A value of 0 erases
  nothing.
- NORM_TARGET is the mean magnitude that read-out normalizes to.
- SHADOW_MARGIN is the path metric gap that the shadow rule needs (section
  Winner). Every value is allowed, and 0 leaves only the rank condition.

Rings
~~~~~

- BASE_LO and BASE_HI give the 64-byte aligned ring base. Writes to BASE_LO,
  BASE_HI and SIZE are ignored while CTRL.ENABLE or STATUS.BUSY is 1.
- A write to SIZE with any ``wstrb`` bit set that is in range after the byte
  merge also clears PRODUCER and CONSUMER of that ring to 0, even if SIZE keeps
  its value.
- PRODUCER is always writable. A value of 2^SIZE or more is out of range and
  leaves it unchanged.
- The block fetches descriptors from CONSUMER plus the jobs it holds up to
  PRODUCER. Software must only advance PRODUCER over free entries. If it moves
  PRODUCER back over descriptors that are already fetched, the block has no way
  to tell, and it goes on fetching around the ring until its fetch index meets
  PRODUCER.

Banks and logs
~~~~~~~~~~~~~~

BANKn_STATUS shows bank n. STATE is 0 EMPTY (not filled since reset),
1 FILLING, 2 READY or 3 EXPIRED. SLOT is the slot number of the last packet
that started on the bank. IN_USE is 1 while a decode job holds the bank
(section Matching and stale slots).
TICKS_LEFT is the number of slot ticks until the bank expires while it is
READY, and 0 otherwise. CCES is the number of complete CCEs of the last packet
that ended on the bank, 0 to 128. It reads 0 from the first beat of a packet
until its last beat.

FETCH_ERR_* holds the ring, index and address of the last descriptor read that
failed. RESULT_ERR_ADDR_* holds the address of the first failing burst of the
last job whose result write failed. Both hold their value until the next such
event or reset.

Performance counters
~~~~~~~~~~~~~~~~~~~~

ATTEMPT_CYCLES_LAST and ATTEMPT_CYCLES_MAX are updated when an attempt whose
decode started ends, with the cycles from its decode start to its outcome,
saturating at 65,535. JOB_CYCLES_LAST is written when a job retires, with the
job's cycle count from its result header. DROPPED_BEATS counts every LLR beat
dropped beyond a bank's 1,728, saturating at 2^32 - 1.

Memory formats
--------------

Every structure in memory is little-endian. A field of n bytes at byte offset o
holds its least significant byte at o. Reserved bytes and bits are ignored on
read and written as 0. Addresses in descriptors are 64-bit fields of which
bits 39:3 are used. Bits 2:0 and 63:40 are ignored, so every address is taken
as 8-byte aligned.

Payload bits are packed the same way everywhere: bit i of a payload (a_i, with
a_0 the first bit of 3GPP TS 38.212) is bit i mod 8 of byte i div 8. Bits past
A in the last byte are 0 in results and ignored in inputs.

Descriptors
~~~~~~~~~~~

Every descriptor starts with the same 16 bytes.

.. list-table:: Common descriptor header
   :header-rows: 1
   :widths: 10 8 18 64

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0
     - 4
     - TAG
     - Copied into the result header
   * - 4
     - 1
     - MODE
     - Bits 3:0 hold 1 (PDCCH), 2 (PBCH) or 3 (UCI), bits 7:4 are reserved
   * - 5
     - 1
     - LIST
     - Bits 1:0 hold the list size code of a decode job, 1 for L = 2, 2 for L = 4, 3 for L = 8
   * - 6
     - 2
     - (mode specific)
     - See below
   * - 8
     - 8
     - RESULT_ADDR
     - Result record address

.. list-table:: PDCCH descriptor (MODE 1)
   :header-rows: 1
   :widths: 10 8 18 64

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 6
     - 1
     - RNTI_COUNT
     - Number of RNTIs, 1 to 8
   * - 7
     - 1
     - CAND_COUNT
     - Number of candidate entries, 0 to 48
   * - 16
     - 8
     - CAND_ADDR
     - Candidate list address
   * - 24
     - 2
     - SLOT
     - Slot number of the LLR packet to decode
   * - 26
     - 6
     - 
     - Reserved
   * - 32
     - 16
     - RNTI[0..7]
     - RNTI r as 16 bits at 32 + 2r, entries at or past RNTI_COUNT are ignored
   * - 48
     - 16
     - SCRAMBLE[0..3]
     - Identity s at 48 + 4s: n_ID at 48 + 4s (2 bytes), n_RNTI at 50 + 4s (2 bytes)

.. list-table:: PBCH descriptor (MODE 2)
   :header-rows: 1
   :widths: 10 8 18 64

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 6
     - 1
     - FIRST_CCE
     - First of the eight CCE slots, 0 to 120
   * - 7
     - 1
     - L_MAX
     - 4, 8 or 64
   * - 16
     - 2
     - SLOT
     - Slot number of the LLR packet to decode
   * - 18
     - 2
     - N_ID_CELL
     - Physical cell identity, 0 to 1007
   * - 20
     - 1
     - SSB_INDEX
     - SSB index, of which bits 1:0 are used for L_MAX = 4 and bits 2:0 otherwise
   * - 21
     - 43
     - 
     - Reserved

.. list-table:: UCI descriptor (MODE 3)
   :header-rows: 1
   :widths: 10 8 18 64

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 6
     - 2
     - 
     - Reserved
   * - 16
     - 8
     - PAYLOAD_ADDR
     - Address of the A payload bits
   * - 24
     - 2
     - A
     - Payload bits, 12 to 1,706
   * - 26
     - 2
     - E
     - Coded bits, up to 8,192 (section Malformed jobs and candidates gives the lower bound)
   * - 28
     - 2
     - N
     - 0 for the rule of section N selection, otherwise the code length of each code block, a power of two from
       32 to 1,024
   * - 30
     - 34
     - 
     - Reserved

The payload is read as ceil(A / 64) beats from PAYLOAD_ADDR.

Candidate list
~~~~~~~~~~~~~~

A PDCCH job's candidate list holds CAND_COUNT entries of 8 bytes each, entry c
at CAND_ADDR + 8c, read in bursts of up to 16 beats.

.. list-table:: Candidate entry
   :header-rows: 1
   :widths: 10 8 18 64

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0
     - 1
     - FIRST_CCE
     - First CCE, 0 to 127
   * - 1
     - 1
     - AL_CODE
     - Bits 2:0 give the aggregation level 2^AL_CODE, codes 0 to 4 (AL 1 to 16)
   * - 2
     - 1
     - A
     - DCI payload bits, 1 to 140
   * - 3
     - 1
     - SCRAMBLE
     - Bits 1:0 give the scrambling identity index, 0 to 3
   * - 4
     - 2
     - E
     - 0 for 108 x AL, otherwise K to 108 x AL
   * - 6
     - 2
     - N
     - 0 for the rule of section N selection, otherwise a power of two from 32 to 512 and at least K

The candidate's CCEs are FIRST_CCE to FIRST_CCE + AL - 1. Here and below
K = A + 24 for PDCCH and PBCH, and E means the resolved value (108 x AL when
the field is 0).

Result record
~~~~~~~~~~~~~

A result record is a 32-byte header, then one 16-byte record per attempt, then
one 32-byte entry per hit. With ATTEMPTS and HITS from the header, attempt
record i starts at byte 32 + 16 i and hit entry h at byte
32 + 16 ATTEMPTS + 32 h. The record is 32 + 16 ATTEMPTS + 32 HITS bytes long,
at most 2,336 bytes, and it is written as consecutive bursts from RESULT_ADDR.

.. list-table:: Result header
   :header-rows: 1
   :widths: 10 8 18 64

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0
     - 4
     - TAG
     - The descriptor's TAG
   * - 4
     - 1
     - STATUS
     - Job status (bits 2:0)
   * - 5
     - 1
     - MODE
     - The descriptor's MODE bits 3:0
   * - 6
     - 1
     - ATTEMPTS
     - Number of attempt records
   * - 7
     - 1
     - HITS
     - Number of hit entries
   * - 8
     - 11
     - COUNT[0..10]
     - COUNT[s] at byte 8 + s is the number of attempt records with attempt status s
   * - 19
     - 1
     - 
     - Reserved
   * - 20
     - 4
     - CYCLES
     - Cycles from the job's start to its final status, saturating (see below)
   * - 24
     - 2
     - E
     - E of one code block of a UCI job with status OK (E_r for two blocks), otherwise 0
   * - 26
     - 2
     - N
     - Code length N of one code block of a UCI job with status OK, otherwise 0
   * - 28
     - 1
     - BLOCKS
     - Number of code blocks C (1 or 2) of a UCI job with status OK, otherwise 0
   * - 29
     - 1
     - 
     - Reserved
   * - 30
     - 2
     - K
     - K of one code block of a UCI job with status OK (A plus the CRC length, or K_r for two blocks), otherwise 0

A decode job starts with its first attempt, after its bank is locked, and a
UCI job starts with its payload read. A job that ends before it starts has
CYCLES 0. These are a MALFORMED job, a PDCCH job with no
candidates, a job aborted or stale before its start, and a PDCCH job whose
candidate-list read fails. The candidate list or payload of a job that ends at
its descriptor check is never read.

ATTEMPTS is CAND_COUNT for a PDCCH job and 1 for a PBCH job, whatever the job
status, except that it is 0 for a job with job status MALFORMED. A UCI job has
ATTEMPTS = 0 and HITS = 0.

.. list-table:: Attempt record (16 bytes)
   :header-rows: 1
   :widths: 10 8 18 64

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0
     - 1
     - STATUS, flags
     - Bits 3:0 attempt status, bit 4 MULTI, bit 5 SHADOWED
   * - 1
     - 1
     - PATH, RNTI
     - Bits 2:0 reported path, bits 5:3 RNTI index
   * - 2
     - 1
     - DUP_OF
     - The attempt index of the HIT that a DUPLICATE repeats, otherwise 0
   * - 3
     - 1
     - LEAVES
     - Leaves decoded, 0 to 128
   * - 4
     - 4
     - METRIC
     - Absolute metric of the reported path, bits 19:0
   * - 8
     - 2
     - E
     - Resolved E
   * - 10
     - 2
     - N
     - Code length N
   * - 12
     - 2
     - CYCLES
     - Cycles from decode start to outcome, saturating, and 0 if not decoded
   * - 14
     - 2
     - 
     - Reserved

.. list-table:: Hit entry (32 bytes)
   :header-rows: 1
   :widths: 10 8 18 64

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0
     - 1
     - ATTEMPT
     - Attempt index of the HIT, 0 to 47
   * - 1
     - 1
     - RNTI
     - RNTI index, 0 to 7 (0 for PBCH)
   * - 2
     - 2
     - A
     - Payload bits
   * - 4
     - 4
     - METRIC
     - Absolute metric, bits 19:0
   * - 8
     - 24
     - PAYLOAD
     - Payload bits a_0 to a_(A-1), packed as above

Hit entries appear in increasing attempt index. Only HIT attempts have an
entry, so HITS equals COUNT[0].

Which fields an attempt record carries depends on its status:

- HIT, DUPLICATE, GATED, NO_HIT and EARLY_STOP carry every field, as given in
  sections Stopping and Winner.
- ALL_ZERO and ERASED carry E and N. PATH, RNTI, LEAVES, METRIC and CYCLES
  are 0.
- ABORTED and WATCHDOG carry E, N and CYCLES. PATH, RNTI and METRIC are 0.
  LEAVES holds the leaves completed, which depends on timing.
- MALFORMED and SKIPPED carry only their status. Every other field is 0.

Codes
-----

.. list-table:: Job status
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Produced when
   * - 0
     - OK
     - The job ran to its end, including jobs whose attempts were skipped at the deadline
   * - 1
     - MALFORMED
     - The descriptor fails a job-level check
   * - 2
     - STALE_SLOT
     - No READY bank matched the job's slot before WAIT_TICKS ticks or before a later slot arrived
   * - 3
     - AXI_ERROR
     - A candidate-list or UCI payload read returned an error
   * - 4
     - ABORTED
     - CTRL.ABORT ended the job
   * - 5
     - 
     - Reserved, never produced (the former UNSUPPORTED)

.. list-table:: Attempt status
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Produced when
   * - 0
     - HIT
     - The winner passes the CRC and the gate, its metric has not saturated, and no better equal hit exists in the
       job
   * - 1
     - DUPLICATE
     - A HIT repeats another HIT of the job that is better (section Deduplication)
   * - 2
     - NO_HIT
     - No path passes the CRC at the last leaf, or the winner is shadowed
   * - 3
     - EARLY_STOP
     - Every path failed the CRC before the last leaf
   * - 4
     - GATED
     - The best unfailed metric exceeds the gate, before or at the last leaf, or the winner's metric has saturated
   * - 5
     - ALL_ZERO
     - Every CCE sum of the candidate is 0
   * - 6
     - ERASED
     - Every CCE of the candidate is erased, or fewer than K recovered LLRs are nonzero
   * - 7
     - MALFORMED
     - The candidate entry fails an attempt-level check
   * - 8
     - SKIPPED
     - The job ended before the attempt's decode started
   * - 9
     - ABORTED
     - The deadline or CTRL.ABORT stopped the attempt's decode
   * - 10
     - WATCHDOG
     - The decode exceeded its cycle bound (never expected)

Malformed jobs and candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job-level check fails the whole job. Its result is the header alone, with
status MALFORMED and ATTEMPTS = 0, and the queue continues with the next job.

- MODE is not 1, 2 or 3, or it does not belong to the ring (UCI in the high
  ring, PDCCH or PBCH in the low ring).
- PDCCH or PBCH: LIST is 0.
- PDCCH: RNTI_COUNT is 0 or above 8, or CAND_COUNT is above 48.
- PBCH: FIRST_CCE is above 120, L_MAX is not 4, 8 or 64, or N_ID_CELL is above
  1007.
- UCI: A is below 12 or above 1,706.
- UCI with one code block, when A passes: E is below K + n_PC or above 8,192,
  or N is not 0 and is not a power of two from 32 to 1,024, or is below
  K + n_PC. Here K = A + 6 and n_PC = 3 for A up to 19, and K = A + 11 and
  n_PC = 0 otherwise.
- UCI with two code blocks, when A passes: E is below 2 K_r or above 8,192, or
  N is not 0 and is not a power of two from 32 to 1,024, or is below K_r.

Whether a UCI job has one or two code blocks is decided from A and the E field
before the E and N checks, as given in section Two code blocks.

An attempt-level check fails one attempt. It gets a MALFORMED record and the
job continues with the next entry. The checks are made when the attempt is
issued, against the job's bank.

- AL_CODE is above 4.
- A is 0 or above 140.
- E is above 108 x AL, or the resolved E (108 x AL for an E field of 0) is below K.
- N is not 0 and is not a power of two from 32 to 512, or is below K.
- FIRST_CCE + AL is above 128, or above the number of complete CCEs received
  in the bank (a short packet).
- PBCH: FIRST_CCE + 8 is above the number of complete CCEs received.

LLR packets and banks
---------------------

Each slot's LLRs arrive as one AXI4-Stream packet. ``tuser`` on the first beat
carries the 16-bit slot number. Beat b of the packet carries bank LLRs 8b to
8b + 7, and CCE c is bank LLRs 108c to 108c + 107. A bank holds 128 CCEs, that
is 13,824 LLRs in 1,728 beats.

- A port LLR of -128 is taken as -127. The value is stored as sign and
  magnitude, with 0 stored as +0. A byte whose ``tkeep`` bit is 0 is stored as
  +0.
- Each CCE's magnitude sum (14 bits, at most 13,716) is formed from the 108
  stored magnitudes.
- Beats past 1,728 are accepted and dropped until ``tlast``. Each is counted
  in DROPPED_BEATS, and the first of a packet raises OVERFLOW.
- The packet ends at its ``tlast`` beat, and the bank is then READY with the
  slot number. A packet of B beats has min(128, floor(8B / 108)) complete
  CCEs. The LLRs past them are never read, because a candidate that reaches
  them is MALFORMED.

The packet's first beat picks its bank:

1. if both banks are EMPTY or EXPIRED and neither is in use, the bank that was
   not filled last (bank 0 after reset);
2. otherwise, a bank that is EMPTY or EXPIRED and not in use;
3. otherwise, the bank that did not complete last, if it is READY and no decode
   job holds it.

``s_axis_llr_tready`` is low on a first beat while no bank can be taken. Within
a packet it is high on every beat.

Deadline
~~~~~~~~

A READY bank expires at the DEADLINE_TICKS-th slot tick after its ``tlast``
beat. A tick in the cycle of the ``tlast`` handshake does not count. Expiry is
tied to the data, not to the time a job was posted. When the bank that a job
holds expires, the job has reached its deadline, also if it has not started
yet:

- the attempt in decode stops within 16 cycles and is ABORTED;
- attempts that have a status keep it (MALFORMED, ALL_ZERO and ERASED are final
  as soon as they are found);
- every other attempt is SKIPPED, including an attempt in preparation and an
  entry not yet reached, malformed or not;
- the job ends with job status OK, deduplicates its hits and writes its result.

An attempt whose decode ends in the cycle of the expiring tick or earlier keeps
its outcome. One that is still decoding after that cycle is ABORTED, even if it
reaches its last leaf before it stops.

Matching and stale slots
~~~~~~~~~~~~~~~~~~~~~~~~

A decode job matches a READY bank whose slot number equals the job's SLOT. If
both banks match, the job takes the one completed last. From then on the job
holds the bank until its decode has finished, also while it waits for the
engine behind another job, and no packet can take the bank. The decode has
finished when the last attempt has ended and the hits have been deduplicated,
before the result record is written. A job that does not
match waits and starts counting slot ticks. It ends with STALE_SLOT, with every
attempt SKIPPED, at the first of:

- the WAIT_TICKS-th slot tick while it waits;
- a bank that is FILLING or READY with a slot number s later than the job's
  SLOT, meaning (s - SLOT) mod 2^16 lies in 1 to 32,767.

The second rule also covers a later packet that started before the job was
fetched. EXPIRED and EMPTY banks take no part in matching or in the later-slot
rule. A job that reaches the head after its bank expired therefore ends
STALE_SLOT at the next later packet or after WAIT_TICKS ticks.

A waiting job can match its bank from the cycle after the bank's ``tlast``
handshake. A slot tick that expires a bank takes it out of matching and out of
the later-slot rule in the tick's own cycle. A job that would match the bank in
that cycle does not match it and goes on waiting, while a job that matched it
in an earlier cycle holds it and reaches its deadline. When other events meet
in one cycle, the WAIT_TICKS-th tick wins over a match, and a match wins over a
later slot.

Decode arithmetic
-----------------

Every value below is exact integer arithmetic. LLRs are sign and magnitude,
with sign 1 meaning negative, that is a hard decision of bit 1. Every producer
writes zero as +0, and a consumer treats -0 as 0. "Saturating at m" means the
result is clamped to m.

Read-out and normalization
~~~~~~~~~~~~~~~~~~~~~~~~~~

For a PDCCH attempt the candidate's CCEs are its AL CCEs. For PBCH they are the
eight CCE slots from FIRST_CCE. Let sum_c be the magnitude sum of CCE c. A CCE is
erased when sum_c < ERASE_THR.

1. If sum_c is 0 for every CCE of the candidate, the attempt is ALL_ZERO.
2. Otherwise, if every CCE is erased, the attempt is ERASED.
3. Otherwise let S be the sum of sum_c over the non-erased CCEs (18 bits) and
   c their number (1 to 16). Then T = NORM_TARGET x 108 x c.
4. Let e be the bit index of the leading one of S (0 to 17) and
   f = ((S x 64) >> e) - 64 (0 to 63), computed with shifts.
5. RECIP[f] = floor(2^21 / (129 + 2f) + 1/2), a 15-bit table with RECIP[0] =
   16,257 and RECIP[63] = 8,224.
6. M = (T x RECIP[f]) >> 12 (18 bits) and sh = e + 2.
7. Each LLR with magnitude mag (7 bits) becomes
   min(31, (mag x M + 2^(sh - 1)) >> sh) with its sign kept, and +0 when the
   result is 0. Every LLR of an erased CCE becomes +0.

Only the first E LLRs of the candidate are read out, LLR i being bank LLR
108 FIRST_CCE + i. The normalization still uses all of the candidate's CCEs.

Descrambling
~~~~~~~~~~~~

Read-out LLR i (0 to E - 1) has its sign flipped when c(i) = 1, and a zero
stays +0. The sequence c is the length-31 Gold sequence of 3GPP TS 38.211
clause 5.2.1.

- PDCCH (clause 7.3.2.3): c_init = (n_RNTI x 2^16 + n_ID) mod 2^31 with the
  pair SCRAMBLE[s] named by the candidate entry.
- PBCH (clause 7.3.3.1): c_init = N_ID_CELL, and LLR i uses c(i + 864 v). v is
  SSB_INDEX bits 1:0 for L_MAX = 4 and bits 2:0 for L_MAX = 8 or 64.

N selection
~~~~~~~~~~~

An explicit N is used as given. Otherwise N = 2^n by 3GPP TS 38.212 clause
5.3.1.2 with R_min = 1/8, n_min = 5 and n_max = 9 for decode or 10 for UCI:

- n1 = ceil(log2 E) - 1 if 8E <= 9 x 2^(ceil(log2 E) - 1) and 16K < 9E,
  otherwise n1 = ceil(log2 E);
- n2 = ceil(log2 (8K));
- n = max(n_min, min(n1, n2, n_max)).

For UCI, K in this rule and in the rate matching class is A plus the CRC
length, without n_PC.

Rate recovery
~~~~~~~~~~~~~

The E descrambled LLRs e_0 to e_(E-1) become N channel LLRs by 3GPP TS 38.212
clause 5.4.1 with I_BIL = 0, run backwards. First the buffer y_0 to y_(N-1) is
filled:

- Repetition, E >= N: y_m is the sum of every e_k with k mod N = m, added in
  increasing k. Each addition is the exact signed sum clamped to -127 to +127,
  so the order matters.
- Puncturing, E < N and 16K <= 7E: y_m = e_(m - (N - E)) for m >= N - E and
  y_m = +0 for m < N - E.
- Shortening, E < N and 16K > 7E: y_m = e_m for m < E and y_m = +127 for
  m >= E.

Then the sub-block interleaver of clause 5.4.1.1 is undone: channel LLR
d_J(n) = y_n, with J the interleaver pattern for N.

Let NZ be the number of positions m < N that are not shortened and whose y_m
is nonzero. If NZ < K the attempt is ERASED and is not decoded.

Construction
~~~~~~~~~~~~

The frozen set follows 3GPP TS 38.212 clause 5.3.1.2. The pre-frozen set
q_F,tmp of clause 5.4.1.1 is formed for E, K and N (punctured or shortened
positions, plus the extra low indices frozen under puncturing). The K most
reliable indices of the reliability sequence for N that are not pre-frozen
form the information set. Every other u_i is frozen to 0. Downlink codes carry
no PC bits.

The information bits, taken in increasing index (decoding order), carry the
CRC-interleaved sequence of clause 5.3.1.1 with I_IL = 1: the j-th information
bit in decoding order is c_pi(j), where c_0 to c_(A-1) is the payload and
c_(A+k) is CRC bit k (k = 0 is the first and highest-order CRC bit).

SC tree
~~~~~~~

The channel LLRs d_0 to d_(N-1) form the root at stage n = log2 N. A node of
2^s LLRs alpha at stage s has a left child at stage s - 1,
alpha_L[i] = f(alpha[i], alpha[i + 2^(s-1)]), and a right child,
alpha_R[i] = g(alpha[i], alpha[i + 2^(s-1)], beta_L[i]), where beta_L is the
codeword of the left child. The node's codeword is
[beta_L xor beta_R, beta_R]. This is x = u G_N of clause 5.3.1.2 without bit
reversal.

- f(a, b) has sign sa xor sb and magnitude min(mag a, mag b).
- g(a, b, beta) is b + a for beta = 0 and b - a for beta = 1, as an exact
  signed sum clamped to -127 to +127, and +0 when the result is 0.

Leaves
~~~~~~

Leaf q (q = 0 to N/4 - 1) is the stage-2 node of u_4q to u_4q+3, decoded in
order of q. A leaf decision is a pattern (u0, u1, u2, u3) with codeword
x0 = u0 xor u1 xor u2 xor u3, x1 = u1 xor u3, x2 = u2 xor u3, x3 = u3. Its
pattern index is p = 8 u0 + 4 u1 + 2 u2 + u3. Given the leaf's four LLRs
lambda_0 to lambda_3, the pattern metric is the sum of the magnitudes of lambda_i over the i
where x_i differs from the sign of lambda_i (9 bits, at most 508). A pattern is
valid when every frozen bit of the leaf is 0 in it.

Path list
~~~~~~~~~

An attempt starts with one active path, logical path 0, with path metric PM 0,
OFFSET 0 and its CRC state seeded (section CRC and RNTIs). L is the
descriptor's list size.

- Non-frozen leaf: every valid pattern p of every active path l is an
  extension with metric min(4095, PM_l + pattern metric). Extensions are
  sorted ascending on the key {metric[11:0], l[2:0], p[3:0]}, so ties go to the
  lower parent and then to the lower pattern. The first min(L, number of valid
  extensions) survive, and the survivor of rank r becomes logical path r with
  its parent's decided bits, CRC state and flags plus the new pattern.
- Frozen leaf (every bit frozen): every active path takes pattern 0, with
  PM = min(4095, PM + metric of pattern 0). Path order and count are
  unchanged.
- After every leaf, frozen or not: m is the smallest PM of the active paths,
  every PM is reduced by m and OFFSET = min(2^20 - 1, OFFSET + m).

The absolute metric of a path is min(2^20 - 1, PM + OFFSET), and it never
decreases along a path. Logical path order is absolute-metric order after a
non-frozen leaf. A frozen leaf adds each path's own pattern-0 metric and keeps
the order, so after one the lower-index path can have the larger metric.

CRC and RNTIs
~~~~~~~~~~~~~

The CRC is CRC-24C of 3GPP TS 38.212 clause 5.1, generator 0x1B2B117. Each
path keeps a 24-bit syndrome S, an 8-bit RNTI alive mask, a failed flag and an
unmasked-ok flag. Polynomials over GF(2) are held as 24-bit values whose
bit i is the coefficient of x^i. ROW(d) is x^(d + 24) mod g_CRC24C, and bit
23 - k of a syndrome is the expected value of CRC bit k.

- Seed, PDCCH: S is the XOR of ROW(d) for d = A to A + 23, the contribution of
  the 24 ones that clause 7.3.2 places before the payload. For A = 40 the seed
  is 0x2F11FD. The mask has bit r set for r < RNTI_COUNT.
- Seed, PBCH: S = 0 and the mask has the single entry 0.
- Failed starts at 0 and unmasked-ok at 1.

The bits of a leaf are applied in decoding order. For the j-th information
bit, with value v and k = pi(j) - A:

- pi(j) < A and v = 1: S = S xor ROW(A - 1 - pi(j)).
- 0 <= k < 8: if v differs from bit 23 - k of S, the path fails, unmasked-ok
  clears and the mask clears.
- 8 <= k < 24, PDCCH: RNTI r stays in the mask only if v equals
  (bit 23 - k of S) xor rnti_r[15 - (k - 8)], so the RNTI's most significant
  bit lands on CRC bit 8. When the mask becomes empty the path fails.
- 8 <= k < 24, PBCH: these bits are unmasked as well and are checked like
  CRC bits 0 to 7. No masked bit clears the PBCH mask, so unmasked-ok is set
  only on paths that have not failed, and a PBCH path never shadows.

Children inherit S, the mask, both flags and the decided bits of their parent.
By the construction of clause 5.3.1.1, every payload bit that CRC bit k
depends on is decided before it.

Stopping
~~~~~~~~

The gate of an attempt is G = (METRIC_THR x E) >> 8. After each leaf that is
not the last:

1. if every active path has failed, the attempt ends EARLY_STOP;
2. otherwise, if the smallest absolute metric of the unfailed active paths
   exceeds G, the attempt ends GATED.

After the last leaf, if every active path has failed the attempt is NO_HIT.
Otherwise the winner rule below applies. LEAVES is the number of leaves
completed, frozen ones included, and N/4 for an attempt that reached the end.

Winner
~~~~~~

The winner w is the active path that has not failed, has a non-empty mask and
has the smallest PM, the lower index winning a tie. Its RNTI index is the
lowest set bit of its mask. The PMs are the 12-bit values after the last
leaf's normalization. Path order is metric order only after a leaf with
information bits, because every frozen leaf after it adds each path's own
penalty, so the winner is never taken from the path order.

- Shadow rule: if an active path q that ranks ahead of w (a smaller PM, or an
  equal PM and a lower index) has unmasked-ok set, has failed (its mask became
  empty), has the same decided bits as w at every information position except
  those with pi(j) >= A + 8, and has PM_q + SHADOW_MARGIN <= PM_w, the attempt
  is NO_HIT with SHADOWED set. The sum is compared in 13 bits. A SHADOW_MARGIN
  of 0 drops the metric condition and leaves the rank condition.
- Otherwise, if PM_w is 4,095, the attempt is GATED. Every unfailed path has
  then saturated, so their order is lost and the absolute metric of w is
  understated.
- Otherwise the attempt is HIT if the absolute metric of w is at most G, and
  GATED if not.
- MULTI is set when more than one active path is unfailed, or more than one
  RNTI is left in the mask of w.

A noise error on a masked CRC bit leaves a small gap between PM_q and PM_w,
while a DCI for a terminal whose RNTI is near one of ours mostly leaves a large
one. The margin lets the first through as a hit and still rejects most of the
second.

The record's PATH, RNTI and METRIC report w. A GATED stop before the last leaf
reports the unfailed active path with the smallest PM after the stopping leaf,
the lower index winning a tie, which is the path whose absolute metric
exceeded G, and its MULTI follows the rule above for that path. For
EARLY_STOP and for NO_HIT without a winner they report path 0, RNTI 0 and the
absolute metric of path 0. A hit's payload is the winner's decided bits c_0 to
c_(A-1), put back into natural order through pi. For PBCH the payload then
passes through section PBCH payload.

Deduplication
~~~~~~~~~~~~~

When the last attempt of a PDCCH job has ended, HIT attempts with equal A,
equal payload and equal RNTI value (not index) form a group. Within a group,
attempt a is better than attempt b when M_a x E_b < M_b x E_a, with M the
absolute metric and E the resolved E, and the earlier attempt wins a tie. The
best member stays HIT. Each other member becomes DUPLICATE with DUP_OF naming
the best member and keeps its own PATH, RNTI and METRIC. SKIPPED, ABORTED and
every other status take no part.

PBCH payload
~~~~~~~~~~~~

The decoded 32 bits are the scrambled and interleaved sequence of 3GPP TS
38.212 clauses 7.1.1 and 7.1.2. The block undoes the scrambling of clause 7.1.2
with c_init = N_ID_CELL, M = 29 for L_MAX = 4 or 8 and M = 26 for L_MAX = 64,
and v taken from the decoded bits that carry the third and second least
significant bits of the SFN, which are not scrambled. It then undoes the
interleaver G(j) of clause 7.1.1. The hit payload is the 32-bit sequence before
interleaving, ā_0 to ā_31 of clause 7.1.1 (Ā = 24): the BCH transport
block, then the fourth to first least significant SFN bits, the half-frame bit
and the three bits ā_29 to ā_31. The SFN bits of the transport block are ā_1
to ā_6, the six most significant SFN bits of the MIB of 3GPP TS 38.331.

UCI encoding
------------

UCI encoding follows 3GPP TS 38.212 clauses 6.3.1.2 to 6.3.1.5. A payload of
A bits is one code block, except that it is split into two code blocks when
A >= 1,013, or when A >= 360 and E >= 1,088 (section Two code blocks). One
code block is encoded as follows:

1. CRC: CRC-6 (g = x^6 + x^5 + 1) for A from 12 to 19, CRC-11
   (g = x^11 + x^10 + x^9 + x^5 + 1) otherwise, with a zero start state and no
   interleaving (I_IL = 0). K = A + 6 or A + 11.
2. PC bits: n_PC = 3 for A up to 19, and n_PC^wm = 1 when also E - K + 3 > 192.
   The PC positions and values follow clause 5.3.1.2.
3. N by section N selection with n_max = 10, frozen set with pre-freezing as in
   section Construction with K + n_PC information and PC positions.
4. Polar encoding x = u G_N.
5. Sub-block interleaving of clause 5.4.1.1 and bit selection of clause 5.4.1.2
   (repetition, puncturing for 16K <= 7E, shortening otherwise).
6. Channel interleaving of clause 5.4.1.3 with I_BIL = 1, giving f_0 to
   f_(E-1).

Two code blocks
~~~~~~~~~~~~~~~

A job with two code blocks (C = 2) is encoded as two code blocks of the same
size, and their coded bits are concatenated as in clauses 5.2.1, 6.3.1.2.1 and
6.3.1.5:

1. A' = 2 ceil(A / 2). When A is odd, a filler 0 is placed ahead of the
   payload, so the padded payload is a'_0 = 0 and a'_(i+1) = a_i. When A is
   even, a'_i = a_i.
2. Code block r (0 or 1) carries a'_(r A'/2) to a'_((r+1) A'/2 - 1), and gets
   its own CRC-11 over these A' / 2 bits, the filler included. Each block has
   K_r = A' / 2 + 11 and n_PC = 0.
3. Each block has E_r = floor(E / 2). N follows section N selection with
   K = K_r and E = E_r, or is the explicit N, and it is the same for both
   blocks, as is the frozen set.
4. Each block is polar encoded, rate matched with E_r and K_r, and channel
   interleaved with E_r as in steps 4 to 6 above, giving f^r_0 to
   f^r_(E_r - 1).
5. The packet bits are f_j = f^0_j and f_(E_r + j) = f^1_j for j below E_r.
   When E is odd, the last bit f_(E-1) is 0.

For example, A = 361 and E = 1,091 give A' = 362, a filler 0 ahead of a_0,
block 0 carrying the filler and a_0 to a_179, block 1 carrying a_180 to
a_360, K_r = 192, E_r = 545, N = 512 with repetition, and a packet of 1,091
bits whose last bit is 0. Beat 17 of the packet carries f^0_544 in bit 0 and
f^1_0 to f^1_30 in bits 1 to 31.

UCI output
~~~~~~~~~~

One packet per UCI job with status OK, in low-ring order. It has ceil(E / 32)
beats, and bit j of beat b is f_(32b + j). Every beat but the last has
``tkeep`` = 4'hF. The last beat has ``tkeep`` bit i set for each byte that
holds at least one coded bit, and its bits past f_(E-1) are 0.

Errors and abort
----------------

Descriptor read error
~~~~~~~~~~~~~~~~~~~~~

If any beat of a descriptor read carries SLVERR or DECERR, the descriptor is
discarded and nothing is written, because its result address cannot be
trusted. Its candidate list or payload is never read. When the error takes its
turn at the result writer, the ring, index and address go to FETCH_ERR_*,
FETCH_ERROR is raised and counted once for the descriptor however many beats
fail, and CONSUMER steps. No DONE bit is set.

Job read error
~~~~~~~~~~~~~~

An error response on any beat of a candidate-list or UCI payload read ends the
job with AXI_ERROR once the read has completed, without waiting for a bank. A
PDCCH job's result has ATTEMPTS = CAND_COUNT with every attempt SKIPPED. A UCI
job's result is the header. A candidate-list or payload read always runs to its
last burst, also after an abort, and a read error makes the job AXI_ERROR even
when an abort is pending.

Result write error
~~~~~~~~~~~~~~~~~~

An error response on a result burst does not stop the result. The remaining
bursts are written, the job retires as usual and CONSUMER steps. The address of
the first failing burst goes to RESULT_ERR_ADDR_*, and RESULT_ERROR is raised
and counted once for the job. When results of both rings fail, RESULT_ERR_ADDR_*
follows the job that retires last. A result write error changes neither the job
status nor the UCI packet of the job.

Abort
~~~~~

Writing CTRL.ABORT ends every job the block holds, that is the running job and
a job waiting for its bank, each with job status ABORTED and its result
written. Bursts in flight always complete. By the phase of each job:

- Descriptor read in flight: the read completes. A read error is handled as a
  descriptor read error. A malformed descriptor still ends MALFORMED. Any other
  job ends ABORTED without reading its candidate list, every attempt SKIPPED.
- Candidate list read in flight: the read completes and the job ends ABORTED
  with every attempt SKIPPED.
- Waiting for its bank: ABORTED, every attempt SKIPPED.
- Running a decode: the attempt in decode stops within 16 cycles and is
  ABORTED, attempts not decoded are SKIPPED, ended attempts keep their status,
  and hits are deduplicated as usual.
- Running a UCI job (payload read or encoding): ABORTED, header only, no
  packet.
- Status already final (last attempt ended, or UCI packet buffered), including
  a result write in flight: the job keeps its status.

A UCI packet already on ``m_axis_uci`` runs to ``tlast``. A descriptor counts
as fetched once its read address has been sent, and a read address can still be
sent in the cycle after the abort takes effect. Such a descriptor is handled as
one whose read was in flight. Descriptors not yet fetched stay in their rings,
and CONSUMER points at the first of them. Fetching resumes when software sets
ENABLE again.

Watchdog
~~~~~~~~

Each decode has a cycle bound of 1,200 cycles at N = 512, and smaller bounds
for smaller codes. An attempt that reaches it stops and is WATCHDOG, raising and
counting the WATCHDOG cause. A correct design never reaches the bound, and an
assertion checks this.

Concurrency
-----------

Where two requests meet on one register, index or resource, the outcome is as
follows.

.. list-table:: Same-cycle and overlapping events
   :header-rows: 1
   :widths: 40 60

   * - Events
     - Outcome
   * - IRQ_STATUS W1C of a bit and its cause in the same cycle
     - The set wins and the bit reads 1
   * - Write to an error counter, DROPPED_BEATS or ATTEMPT_CYCLES_MAX and its hardware update in the same cycle
     - The clear applies first, then the update, so a counter reads 1 and ATTEMPT_CYCLES_MAX the new attempt's cycles
   * - Counter at its saturation value and a further event
     - The counter stays at its maximum, the IRQ bit is still set
   * - PRODUCER write while that ring is fetched
     - The fetch decision of that cycle uses the old value, the new value counts from the next cycle
   * - DEADLINE_TICKS or WAIT_TICKS write in the cycle a bank completes or a job starts to wait
     - The count starts from the value before the write
   * - SIZE or BASE write while ENABLE or BUSY is 1
     - Ignored, so CONSUMER never changes under software
   * - CTRL write in the cycle the abort completes
     - ENABLE and ABORTING clear, and the write's ENABLE and ABORT bits are ignored
   * - Abort in each job phase
     - As listed in section Abort
   * - Slot tick in the cycle an attempt's decode ends
     - The attempt keeps its outcome
   * - CTRL.ABORT taking effect in the cycle an attempt's decode ends
     - The order is free. Either the abort comes first and the attempt is ABORTED, or the attempt keeps its outcome and the abort then meets the job's next phase, both as listed in section Abort
   * - Slot tick in the cycle of a ``tlast`` handshake
     - The tick does not count toward that bank's deadline. For a job waiting on that slot the tick counts first, so a WAIT_TICKS-th tick ends the job STALE_SLOT
   * - Slot tick that expires a bank in the cycle a job would match it, WAIT_TICKS-th tick or later slot in the cycle of a match
     - As listed in section Matching and stale slots
   * - Slot tick that expires the bank of a running job in or after the cycle in which CTRL.ABORT takes effect
     - The DEADLINE cause is not raised for the job
   * - Slot tick that expires the bank of a running job one or two cycles before CTRL.ABORT takes effect
     - The job ends ABORTED and the DEADLINE cause is raised. An earlier tick ends it OK with the DEADLINE cause raised
   * - Packet that needs a bank a decode job holds
     - ``tready`` stays low on the first beat until the job's decode has finished
   * - Two jobs with the same slot
     - They run one after the other on the same bank while it is READY
   * - Two packets with the same slot number
     - Both fill banks, and a job takes the one completed last
   * - Reset in mid-transfer
     - As listed in section Reset
   * - First AXI4-Lite access after reset
     - Accepted in the first cycle with ``rst_n`` high, served as any other

Unit interface of kal_regs
--------------------------

kal_regs holds the register map, the interrupt, the counters and the slot-tick
timers. Its AXI4-Lite port is the top-level ``s_axil_*`` port. Event inputs are
one-cycle pulses, one per event, and the values beside a pulse are valid in its
cycle. Ring index widths are 12 bits and addresses 40 bits.

.. list-table:: kal_regs side ports
   :header-rows: 1
   :widths: 30 6 8 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_slot_tick``
     - in
     - 1
     - Top-level slot tick
   * - ``o_enable``
     - out
     - 1
     - CTRL.ENABLE
   * - ``o_abort``
     - out
     - 1
     - Pulse when an abort starts
   * - ``i_abort_done``
     - in
     - 1
     - Pulse when every job the block held has retired
   * - ``o_metric_thr``, ``o_erase_thr``, ``o_norm_target``, ``o_shadow_margin``
     - out
     - 16, 14, 5, 12
     - Configuration registers
   * - ``o_ring_base[2]``
     - out
     - 40
     - Ring base with bits 5:0 zero, index 0 high and 1 low
   * - ``o_ring_size[2]``
     - out
     - 4
     - log2 of the ring size
   * - ``o_ring_producer[2]``, ``o_ring_consumer[2]``
     - out
     - 12
     - Ring indices. kal_jobq restarts its fetch index from the consumer index whenever it holds no job of that ring
   * - ``i_consumer_step[2]``
     - in
     - 1
     - Pulse: the ring's consumer index steps by one
   * - ``i_busy``, ``i_running``, ``i_waiting``, ``i_uci_active``, ``i_llr_active``
     - in
     - 1
     - STATUS levels
   * - ``i_job_retire``
     - in
     - 1
     - Pulse: a job retired
   * - ``i_job_ring``, ``i_job_status``, ``i_job_deadline``, ``i_job_cycles``
     - in
     - 1, 3, 1, 32
     - Ring, job status, deadline flag and cycle count of the retiring job
   * - ``i_job_result_error``, ``i_job_result_error_addr``
     - in
     - 1, 40
     - Result write failed, and the first failing burst's address
   * - ``i_fetch_error``
     - in
     - 1
     - Pulse: a descriptor read error takes its turn at the result writer
   * - ``i_fetch_error_ring``, ``i_fetch_error_index``, ``i_fetch_error_addr``
     - in
     - 1, 12, 40
     - Where it failed
   * - ``i_attempt_end``
     - in
     - 1
     - Pulse: an attempt whose decode started has ended
   * - ``i_attempt_cycles``, ``i_attempt_watchdog``
     - in
     - 16, 1
     - Its cycle count, and whether it ended WATCHDOG
   * - ``i_llr_drop``
     - in
     - 1
     - Pulse per dropped LLR beat
   * - ``i_llr_overflow``
     - in
     - 1
     - Pulse on the first dropped beat of a packet, together with ``i_llr_drop``
   * - ``i_bank_fill[2]``
     - in
     - 1
     - Pulse: a packet started on the bank (stops its deadline count)
   * - ``i_bank_done[2]``
     - in
     - 1
     - Pulse in the cycle of the bank's ``tlast`` handshake
   * - ``o_bank_expire[2]``
     - out
     - 1
     - Pulse in the cycle after the bank's expiring tick
   * - ``i_bank_state[2]``, ``i_bank_slot[2]``, ``i_bank_in_use[2]``, ``i_bank_cces[2]``
     - in
     - 2, 16, 1, 8
     - Bank state for BANKn_STATUS
   * - ``i_wait_start``, ``i_wait_stop``
     - in
     - 1
     - Pulses: a job starts or stops waiting for its bank
   * - ``o_wait_expire``
     - out
     - 1
     - Pulse in the cycle after the WAIT_TICKS-th tick of the wait
   * - ``o_irq``
     - out
     - 1
     - Top-level interrupt

Timers count ticks as they arrive at ``i_slot_tick``.

- A bank timer loads DEADLINE_TICKS on ``i_bank_done`` and ignores a tick in
  the same cycle. ``i_bank_fill`` stops it without a pulse.
- The wait timer loads WAIT_TICKS on ``i_wait_start`` and ignores a tick in
  the same cycle. ``i_wait_stop`` stops it, and a stop in the cycle of its
  last tick suppresses the pulse.
- ``o_bank_expire`` and ``o_wait_expire`` are registered. The units that use
  them let them win over a match or an attempt outcome in the same cycle,
  which gives the port-level order of section Concurrency.
- A register write takes effect at the end of the cycle after both its
  address and its data handshake have completed. That is the cycle in which
  it meets a same-cycle event. ``s_axil_bvalid`` rises in the next cycle.
- A register read returns the values registered at the cycle of the read
  address handshake.

Unit interface of kal_cons
--------------------------

kal_cons builds the tables of section Construction into the spare half of a
double buffer while kal_core or kal_enc reads the current half. It has two
request ports with the same fields, the ``i_srch_*`` port driven by kal_srch and
the ``i_enc_*`` port driven by kal_enc. A decode job can end while kal_cons
still builds for an attempt that a deadline or an abort dropped, so a UCI job
can start beside that build. kal_srch pulses its port only while its job
runs, kal_enc pulses its own only while the UCI job runs, and both pulse only
while ``o_busy`` is low. The UCI build therefore waits for the dropped build to
end, and the two ports never pulse in the same cycle, which assertions check.

A build takes the parameters of the port whose ``build`` pulse is high, and
only in that cycle. The other port's values and later values are ignored. A
swap from either port makes the spare half current. A swap and a build in the
same cycle make the built half current and start the build into the other
half.

.. list-table:: kal_cons ports
   :header-rows: 1
   :widths: 34 6 14 46

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_srch_build``, ``i_enc_build``
     - in
     - 1
     - Pulse: start a build into the spare half. Accepted while ``o_busy`` is low
   * - ``i_srch_k``, ``i_enc_k``
     - in
     - 11
     - K, information bits with CRC and without PC bits
   * - ``i_srch_e``, ``i_enc_e``
     - in
     - 14
     - E
   * - ``i_srch_log2_n``, ``i_enc_log2_n``
     - in
     - 4
     - log2 N, 5 to LOG_N_MAX
   * - ``i_srch_n_pc``, ``i_enc_n_pc``
     - in
     - 2
     - n_PC, 0 or 3
   * - ``i_srch_n_pc_wm``, ``i_enc_n_pc_wm``
     - in
     - 1
     - n_PC^wm
   * - ``i_srch_crc_il``, ``i_enc_crc_il``
     - in
     - 1
     - I_IL, CRC-chain order from the interleaver (K up to 164)
   * - ``i_srch_swap``, ``i_enc_swap``
     - in
     - 1
     - Pulse: the spare half becomes current. Accepted while ``o_busy`` is low
   * - ``o_busy``
     - out
     - 1
     - Build in progress
   * - ``o_built``
     - out
     - 1
     - The spare half holds a complete build. Cleared by a build or a swap from either port
   * - ``o_tables``
     - out
     - cons_tables_t
     - Tables of the current half
