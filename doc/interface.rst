Railhead-QAE interface specification
====================================

Railhead-QAE takes relational jobs from eight descriptor rings in host memory and runs them one at a time through one streaming datapath. Software writes descriptors and parameter blocks into memory, hands them to the engine with an ownership bit and a doorbell, and reads the status that the engine writes back into each descriptor. Everything the engine reads or writes in memory goes through one AXI4 manager port. Registers sit behind an AXI4-Lite subordinate port.

This document is the reference for software and for verification. What is seen at the ports, in memory and in the registers is specified here, and the reference model is written from it.

Ports
-----

The top module is ``rh_qae``. It has one clock.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 600 MHz
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset, released through a synchronizer
   * - ``m_axi_aw*``
     - out/in
     - see below
     - AXI4 write address: ``awvalid``, ``awready``, ``awid`` (3), ``awaddr`` (48), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2)
   * - ``m_axi_w*``
     - out/in
     -
     - AXI4 write data: ``wvalid``, ``wready``, ``wdata`` (512), ``wstrb`` (64), ``wlast``
   * - ``m_axi_b*``
     - in/out
     -
     - AXI4 write response: ``bvalid``, ``bready``, ``bid`` (3), ``bresp`` (2)
   * - ``m_axi_ar*``
     - out/in
     -
     - AXI4 read address: ``arvalid``, ``arready``, ``arid`` (3), ``araddr`` (48), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2)
   * - ``m_axi_r*``
     - in/out
     -
     - AXI4 read data: ``rvalid``, ``rready``, ``rid`` (3), ``rdata`` (512), ``rresp`` (2), ``rlast``
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - in/out
     - 16-bit address, 32-bit data
     - AXI4-Lite subordinate with ``awprot`` and ``arprot`` (ignored) and ``wstrb`` (4)
   * - ``irq_ring``
     - out
     - 8
     - per-ring level interrupt
   * - ``irq_ras``
     - out
     - 1
     - RAS level interrupt

Every burst on the manager port is INCR with ``awsize``/``arsize`` of 6 (64 bytes), 1 to 32 beats long, 64-byte aligned, and never crosses a 4 KB boundary. The engine uses any of the eight IDs on each channel and does not rely on the order of responses across IDs. Write data follows write-address order. At most 32 read bursts are outstanding. The engine accepts every R and B beat that it has an outstanding request for, although it may hold ``rready`` or ``bready`` low for a while.

Reset
-----

Three resets are specified.

* ``rst_n`` resets everything, registers included. While it is asserted and in the first cycle after it is released, ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, and the manager port issues nothing. After reset every ring is disabled and every register holds its reset value.
* The global soft reset (``CONTROL.SOFT_RESET``) aborts every job, issues nothing new, waits until every outstanding AXI transaction has its response, and then returns all state but the registers to reset. It writes no status and sends no MSI. This takes effect in the cycle in which the CONTROL write is answered. A read that the engine had already requested may still be presented up to four cycles after the answer while ARREADY is high, and its data is discarded. From that cycle no new data write address is issued, and every W beat first presented after it has all byte strobes off. A write address already presented in that cycle may still be accepted, and every accepted write address still gets all its data beats, so the only bytes that can reach memory after the answer are those of a W beat already presented in that cycle. A status or MSI line that the write engine had already taken may still be issued, with every strobe off. ``STATUS.SOFT_RESET_BUSY`` is set until it ends. Register writes are accepted meanwhile. Prefetched descriptors are dropped, and an enabled ring starts again from ``BASE`` when the soft reset ends. The read-only ring state (STATUS, HEAD, ERROR_ADDR, JOBS_DONE and NEXT_ADDR) returns to its reset value, except that NEXT_ADDR of an enabled ring may already read BASE when SOFT_RESET_BUSY clears. The read-write registers and IRQ_STATUS keep theirs.
* The per-ring reset (ring ``CONTROL.RESET``) aborts that ring's running job, drops its prefetched descriptors and parameter block, clears its interrupt flags, coalescing count and pending MSI, and releases the hash table if the ring holds it. The aborted job writes no status and raises no flag or MSI, because software has taken its descriptors back. Ring ``STATUS.RESET_BUSY`` is set until every descriptor read, parameter read, data read, data write, status write and MSI write of that ring has its response. Read data returned meanwhile is discarded. Writes to the ring's registers are ignored while ``RESET_BUSY`` is set. The status of a job whose data writes have all had their responses when the ring reset is answered may still be written, and an MSI that the write engine has already taken is still written. If such a status write's response is good, it is counted in the ring's JOBS_DONE, but it raises no flag or MSI. A status or MSI response taken in or after the cycle in which the RESET write is answered raises no flag or MSI, and no MSI of the ring is issued from that cycle. The ring reset clears ERROR_ADDR and keeps JOBS_DONE. Software reclaims the ring's descriptors once RESET_BUSY is clear. Other rings are not affected. The ring reset also clears the ring's ``ENABLE``, so the ring fetches nothing until software has reclaimed and reposted its descriptors and set ``ENABLE`` again. The fetch pointer is then loaded from ``BASE``.

Registers
---------

Registers are 32 bits wide at byte addresses. A write takes effect on the bytes whose strobe is set. Reserved bits read 0. Any access to an address that is not listed answers SLVERR, and such a read returns 0.

.. list-table:: Access types
   :header-rows: 1

   * - Type
     - Meaning
   * - RW
     - read and write
   * - RO
     - read only, writes are ignored and answered OKAY
   * - WO
     - write only, reads return 0
   * - W1C
     - writing 1 to a bit clears it
   * - W1S
     - writing 1 to a bit starts a one-cycle action, reads return 0

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x52480100
   * - 0x0004
     - CAPABILITIES
     - RO
     - [3:0] rings minus 1 (7), [15:8] bitmap of supported opcodes (bit n for opcode n, 0x7E for FILTER, PARTITION, SORT, BUILD, PROBE and SMJ), [23:16] log2 of table entries (16), [31:24] log2 of read slots (5)
   * - 0x0008
     - CONTROL
     - RW
     - [0] ENABLE (no job starts while clear), [1] QUIESCE, [8] SOFT_RESET (W1S)
   * - 0x000C
     - STATUS
     - RO
     - [0] SOFT_RESET_BUSY, [1] QUIESCED, [2] IDLE (no job running, prefetched or waiting for its status write, no descriptor or parameter block read pending, and nothing outstanding on the manager port), [3] TABLE_HELD, [6:4] TABLE_OWNER, [7] TABLE_INVALID, [8] TABLE_RECOVERY
   * - 0x0010
     - IRQ_SUMMARY
     - RO
     - [7:0] ``irq_ring``, [8] ``irq_ras``

RAS registers
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x0100
     - RAS_STATUS
     - RO
     - [0] LOG_VALID, [1] LOG_OVERRUN, [3:2] KIND, [7:4] UNIT, [11:8] MEMORY
   * - 0x0104
     - RAS_LOG_ADDRESS
     - RO
     - [23:0] address inside the memory of the first logged error
   * - 0x0108
     - RAS_CORRECTED
     - RO
     - saturating count of corrected errors
   * - 0x010C
     - RAS_UNCORRECTED
     - RO
     - saturating count of uncorrectable and parity errors
   * - 0x0110
     - RAS_CLEAR
     - W1S
     - [0] clears LOG_VALID, LOG_OVERRUN and both counters. The other log fields keep their values.
   * - 0x0114
     - RAS_IRQ_STATUS
     - W1C
     - [0] CORRECTED, [1] UNCORRECTED
   * - 0x0118
     - RAS_IRQ_MASK
     - RW
     - [1:0] enables, ``irq_ras`` is the OR of RAS_IRQ_STATUS under this mask, driven from a flip-flop one cycle later
   * - 0x011C
     - SCRUB_CONTROL
     - RW
     - [0] ENABLE, [31:16] INTERVAL. A scrub request goes to every scrubbed memory once every INTERVAL + 1 cycles while ENABLE is set (section Scrubbing)
   * - 0x0120
     - INJECT
     - RW
     - [0] SINGLE (W1S), [1] DOUBLE (W1S), [7:4] MEMORY (RW). A set SINGLE or DOUBLE arms a one-shot flip of one or two data bits on the next write to the selected memory. Reads return the armed state of the selected memory in [1:0].

KIND is 1 for corrected, 2 for uncorrectable and 3 for parity. UNIT is the completion detail unit number below, and MEMORY names the memory as in the table below. The first error is logged and held until RAS_CLEAR. A later error while the log is valid sets LOG_OVERRUN. Errors found by the scrubber are logged and counted like those that a job finds, and UNIT then names the unit that holds the memory.

.. list-table:: Memory identifiers
   :header-rows: 1

   * - MEMORY
     - Memory
     - Protection
     - RAS_LOG_ADDRESS
   * - 0
     - read engine reassembly buffer
     - SECDED
     - line
   * - 1
     - hash table buckets
     - SECDED
     - [13:10] bank, [9] half (1 right), [8:0] bucket row
   * - 2
     - hash table overflow chunks
     - SECDED
     - [13:10] bank, [8:0] chunk
   * - 3
     - sort run buffer
     - SECDED
     - line
   * - 4
     - partition buffers
     - SECDED
     - word
   * - 5
     - other datapath FIFOs (read engine beat entries, filter record and null buffers, hash unit output skid, table input, bank and result queues, page decoder line buffer with its prefetch slots, page description FIFOs, unpacker line windows and zipper key store, partitioner queues, null staging and output registers, sort unit record queues, holds and packers, merge-join beat queues, windows and result queue, write engine FIFOs and line buffer, write stream skid stages)
     - parity, SECDED in the page decoder and write engine line buffers and the write engine's response tracking
     - FIFO number inside its unit
   * - 6
     - hash table retirement buffer
     - SECDED
     - retirement index
   * - 7
     - page decoder null bitmap buffers
     - SECDED
     - column slot
   * - 8
     - page decoder value queues
     - parity
     - column slot
   * - 9
     - front end stream 0 read queue, status queue, descriptor prefetch slots, parameter block buffer and status words of running jobs
     - parity
     - 0 read queue, 1 status queue, 2 descriptor prefetch slots, 3 parameter block buffer, 4 status words; the lowest number is logged when several find an error in one cycle
   * - 10
     - sequencer list of saved BUILDs
     - SECDED
     - entry
   * - 11
     - merge-join build group buffer
     - SECDED
     - entry
   * - 12
     - merge tree record banks and queues
     - parity
     - merge node (0 to 14)

Values 13 to 15 are not used.

The merge nodes are numbered from the leaves up. Node n (0 to 7) merges leaves 2n and 2n + 1, and node 8 + n (n from 0 to 6) merges nodes 2n and 2n + 1, so node 14 is the root. The merge tree's output queue is logged as node 14. When several nodes find a parity error in the same cycle, the lowest node number is logged.

The hash table numbers its FIFOs for MEMORY 5 as follows. When several of them find a parity error in the same cycle, the lowest number is logged, and a failed job gives the same number in ERROR_ADDRESS.

.. list-table:: Hash table FIFO numbers
   :header-rows: 1

   * - FIFO
     - Queue
   * - 0
     - input queue
   * - 1 to 16
     - operation queues of banks 0 to 15
   * - 17 to 32
     - result queues of banks 0 to 15
   * - 33
     - retirement buffer output
   * - 34
     - output queue to the write engine

The hash table counts every error it finds, also several in one cycle, and offers the first of a cycle to the log in this order: banks 0 to 15, and within a bank the left bucket half, the right bucket half and the overflow chunk, then retirement subarrays 0 to 7, then a table FIFO's parity error, then the retirement buffer's scrub findings. When a job meets several uncorrectable or parity errors in one cycle, its ERROR_ADDRESS names the first of them in the same order.

The partitioner numbers its FIFOs for MEMORY 5 as follows. When several of them find a parity error in the same cycle, the lowest number is logged. A failed PARTITION gives ERROR_ADDRESS 0.

.. list-table:: Partitioner FIFO numbers
   :header-rows: 1

   * - FIFO
     - Queue
   * - 0
     - input queue
   * - 1
     - offset queue
   * - 2
     - flush queue
   * - 3
     - write-combining slot entries
   * - 4
     - output queue of the write-combining buffer
   * - 5
     - null operation queue
   * - 6
     - null output queue
   * - 7
     - null bytes of each partition's open word
   * - 8
     - output line and its skid

The sort unit numbers its FIFOs for MEMORY 5 as follows. When several of them find a parity error in the same cycle, the lowest number is logged. Each merge-join queue reports only its first parity error of a join pass, and later ones in that pass are neither logged nor counted. The bitonic network's pair holds and upper-beat queue together report only their first parity error of a job, because a damaged record keeps its parity through the later layers of the network.

.. list-table:: Sort unit FIFO numbers
   :header-rows: 1

   * - FIFO
     - Queue
   * - 0 to 15
     - run queues of leaf drains 0 to 15
   * - 16
     - group size queue of the bitonic network
   * - 17
     - output queue of the bitonic network
   * - 18
     - record input hold, where decoder rows wait to fill beats of four records
   * - 19
     - writer hold, where merged records wait to fill beats of four records
   * - 20
     - record holds of leaf drains 0 to 15, which share the number, so one event is logged when several leaves find an error in one cycle
   * - 21
     - pair holds of the bitonic network's layers, where the first beat of each pair waits for the second
   * - 22
     - upper-beat queue of the bitonic network
   * - 23
     - writer beat records, a beat of four records on its way to the word packer
   * - 24
     - writer word packer hold, where output words wait to fill a line
   * - 25
     - run write packer hold, where the words of run formation wait to fill a run buffer line
   * - 26 to 31
     - not used
   * - 32
     - merge-join side A beat queue
   * - 33
     - merge-join side B beat queue
   * - 34
     - merge-join side A record window
   * - 35
     - merge-join side B record window
   * - 36
     - merge-join result queue

The read engine, the filter unit and the hash unit number their FIFOs for MEMORY 5 as follows. Each event of the filter's two buffers is counted, and when both find an error in one cycle, FIFO 0 is logged.

.. list-table:: Read engine FIFO numbers
   :header-rows: 1

   * - FIFO
     - Queue
   * - 0
     - R channel beat entries

.. list-table:: Filter unit FIFO numbers
   :header-rows: 1

   * - FIFO
     - Queue
   * - 0
     - record buffer
   * - 1
     - null byte buffer

.. list-table:: Hash unit FIFO numbers
   :header-rows: 1

   * - FIFO
     - Queue
   * - 0
     - output skid

The page decoder numbers its FIFOs for MEMORY 5 as follows. The line buffer RAM of a column and that column's page description FIFO share one number, and the KIND of the event tells them apart (1 or 2 for the RAM, 3 for the FIFO). When several of them find an error in the same cycle, the lowest number is logged.

.. list-table:: Page decoder FIFO numbers
   :header-rows: 1

   * - FIFO
     - Queue
   * - 0 to 3
     - line buffer RAM and page description FIFO of columns 0 to 3
   * - 4 to 7
     - line buffer prefetch slots of columns 0 to 3
   * - 8 to 11
     - unpacker line windows of columns 0 to 3
   * - 12
     - zipper key store (the key words of earlier row groups of a record beat)

Every memory in the table can be selected in INJECT. An armed flip is taken by the next write to the selected memory and is then disarmed, so INJECT reads 0 in [1:0] again. The flip reaches its memory two cycles after the cycle in which the INJECT write is answered, and a write to the memory before then does not take it. A read of INJECT that follows the answer returns the armed flip, and INJECT reads 0 from the second cycle after the write that took the flip. Where a memory has several instances (the bitmap buffers and value queues of the decoder columns, the retirement subarrays, the two front end queues), the first instance written takes it, and the lowest column, subarray or FIFO number wins when several are written in the same cycle. For MEMORY 9 the flip is taken by the stream 0 read queue or the status queue and lands on the low one or two bits of the second copy of the entry's tag, so the entry is routed by its first copy and a DOUBLE flip is not found. The descriptor prefetch slots, the parameter block buffer and the status words of MEMORY 9 cannot be injected. For MEMORY 12 the flip is taken by the next write into the record banks of a merge node or into the merge tree's output queue, which counts as node 14, and the lowest node number wins when several nodes are written in the same cycle. There the flip lands on the low one or two bits of the row identifier of the first record of the entry. For MEMORY 5 the flip is taken by the next entry pushed into the write engine status queue, and the other FIFOs of MEMORY 5 cannot be injected. When the status entries of two jobs of different rings can both be pushed next, for example that of a job whose data writes still wait for their responses and that of a job started after it, their order is free, and so is which of them takes the flip. Until that write comes, the flip stays armed.

In a SECDED memory the flip lands on one or two bits of the stored codeword. In a parity memory it lands on the low one or two data bits of the stored entry, after its parity is taken. SINGLE is then found as a parity error when the entry is popped, while DOUBLE leaves the parity good and is not found. In the write engine (MEMORY 5) the entry is a status or MSI line, whose low data bits are the byte strobes of bytes 0 and 1 of its line, so DOUBLE leaves those two bytes unwritten.

Ring registers
~~~~~~~~~~~~~~

Ring r (0 to 7) has its block at 0x1000 + 0x80 * r.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields
   * - +0x00
     - BASE_LO
     - RW
     - [31:6] bits 31:6 of the first descriptor's address
   * - +0x04
     - BASE_HI
     - RW
     - [15:0] address bits 47:32
   * - +0x08
     - COUNT
     - RW
     - [15:0] descriptors in ring mode, 0 behaves as 1
   * - +0x0C
     - MODE
     - RW
     - [0] CHAIN, [12:8] WEIGHT (0 behaves as 1, above 16 as 16)
   * - +0x10
     - CONTROL
     - RW
     - [0] ENABLE, [1] ABORT (W1S), [2] RESET (W1S). A write that sets RESET clears ENABLE, whatever its bit 0, and ENABLE is still clear when RESET_BUSY clears.
   * - +0x14
     - DOORBELL
     - WO
     - any write rings the doorbell
   * - +0x18
     - STATUS
     - RO
     - [0] RESET_BUSY, [1] FETCH_STALLED, [2] STOPPED, [3] RUNNING, [4] HOLDS_TABLE
   * - +0x1C
     - HEAD
     - RO
     - [15:0] index of the next descriptor to fetch in ring mode
   * - +0x20
     - ERROR_ADDR_LO
     - RO
     - bits 31:0 of the descriptor address whose read or status write stopped the ring
   * - +0x24
     - ERROR_ADDR_HI
     - RO
     - [15:0] bits 47:32
   * - +0x28
     - JOBS_DONE
     - RO
     - status writes with a good response, wrapping
   * - +0x2C
     - IRQ_STATUS
     - W1C
     - [0] COMPLETION, [1] ERROR
   * - +0x30
     - IRQ_MASK
     - RW
     - [0] COMPLETION, [1] ERROR, 1 enables
   * - +0x34
     - COALESCE
     - RW
     - [7:0] completion count threshold, 0 and 1 flag every completion
   * - +0x38
     - WATCHDOG
     - RW
     - cycles from the first unsignalled completion, 0 disables
   * - +0x3C
     - MSI_ADDR_LO
     - RW
     - [31:2] MSI address bits 31:2
   * - +0x40
     - MSI_ADDR_HI
     - RW
     - [15:0] MSI address bits 47:32
   * - +0x44
     - MSI_DATA
     - RW
     - 32-bit MSI data
   * - +0x48
     - MSI_CONTROL
     - RW
     - [0] MSI_ENABLE
   * - +0x4C
     - NEXT_ADDR_LO
     - RO
     - bits 31:0 of the next descriptor address to fetch
   * - +0x50
     - NEXT_ADDR_HI
     - RO
     - [15:0] bits 47:32

All registers reset to 0. BASE, COUNT and MODE may be changed only while the ring is disabled and idle. The fetch pointer is loaded from BASE when ENABLE goes from 0 to 1 and when a ring reset ends.

Descriptors
-----------

A descriptor is 64 bytes, 64-byte aligned, little-endian. Software fills it, sets OWN, and writes the ring's DOORBELL. The engine writes back bytes 0 to 31 only.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Written by
   * - 0 to 3
     - status word: [7:0] CODE, [15:8] FLAGS, [23:16] DETAIL, [30:24] reserved (written 0), [31] OWN
     - software sets OWN to 1, the engine writes the rest with OWN 0
   * - 4 to 7
     - reserved, written 0
     - engine
   * - 8 to 15
     - ROWS_IN, rows read by the job
     - engine
   * - 16 to 23
     - ROWS_OUT, rows or records written
     - engine
   * - 24 to 31
     - ERROR_ADDRESS of a failing bus access, line or page, or of an ECC error as section Poison gives it, else 0
     - engine
   * - 32 to 39
     - control: [3:0] OPCODE, [5:4] JOIN, [8] IOC, [9] CHAIN, [10] NEW, [11] RELEASE, others reserved
     - software
   * - 40 to 47
     - BUFFER1, the parameter block address (64-byte aligned)
     - software
   * - 48 to 55
     - BUFFER2, output 0 in ring mode, the next descriptor in chain mode
     - software
   * - 56 to 63
     - user tag, never read or written by the engine
     - software

OPCODE is 1 FILTER, 2 PARTITION, 3 SORT, 4 BUILD, 5 PROBE, 6 SMJ. Opcodes 0 and 7 to 15 fail with DESC_ERROR. JOIN is 0 inner, 1 semi, 2 anti (PROBE and SMJ). IOC asks for the completion flag at once. NEW (BUILD) takes a new, cleared hash table. RELEASE (PROBE) releases the table when the job ends, whatever its outcome.

The status write is one 64-byte beat to the descriptor's address with byte strobes set on bytes 0 to 31 only.

Ring and chain modes
~~~~~~~~~~~~~~~~~~~~

In ring mode the descriptors sit at BASE + 64 * i for i = 0 to COUNT - 1, and the index wraps to 0 after the last. In chain mode the first descriptor is at BASE and the next one is always at the current descriptor's BUFFER2. In a chain-mode ring every descriptor must have CHAIN set. One without it fails with DESC_ERROR (status written) and the ring stops with that descriptor's address in ERROR_ADDR, because it has no next address. In a ring-mode ring a descriptor with CHAIN set fails with DESC_ERROR and the ring goes on.

Ownership and prefetch
~~~~~~~~~~~~~~~~~~~~~~

* The engine prefetches up to two descriptors per ring and the parameter block of the job it will run next.
* A descriptor read with OWN clear stops that ring's fetching only. The copy is dropped and FETCH_STALLED is set. Jobs already prefetched as owned still run. A doorbell makes the engine read the same descriptor again. A not-owned copy whose read was issued before a doorbell arrived is read again at once, so a doorbell that races a read in flight is never lost.
* The engine never reads a descriptor that is running, that is already prefetched or being read for its ring, or whose status write has no response yet. Prefetch waits instead. A ring of one descriptor, or a chain that links back to a descriptor in use, therefore runs each posted job exactly once.
* The engine writes only the status area of a descriptor that it read with OWN set and then ran. The status write is issued after every data write of that job has its response. The MSI, if any, is issued after the status write's response.

Scheduling
~~~~~~~~~~

Rings are served by weighted round-robin at job granularity. A ring with weight w runs up to w jobs per round. A ring is eligible when the engine and the ring are enabled, the ring is not in reset, not stopped and not quiesced, its next job's descriptor and parameter block are prefetched, and its job can get its resources. A BUILD with NEW waits while another ring holds the hash table, and other rings go on meanwhile. Within a ring, jobs run and complete in order. Jobs run one at a time. The next job's first data read is issued only after every data write of the previous job has its response, so a job can read what the previous job wrote.

Parameter blocks
----------------

A parameter block is 512 bytes (64 words of 64 bits, little-endian), 64-byte aligned, at BUFFER1. Every address whose length or capacity is not 0 must be 64-byte aligned, whether or not the opcode uses it, or the job fails with DESC_ERROR before it reads any data. Other fields that an opcode does not use are ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
   * - 0
     - job configuration, below
   * - 1
     - hash seed
   * - 2
     - side A row identifier base
   * - 3
     - side B row identifier base
   * - 4 to 11
     - side A columns 0 to 3, each an address word then a length word in bytes
   * - 12 to 19
     - side B columns 0 to 3, same layout
   * - 20, 21
     - output 0 address (chain mode only) and capacity in bytes
   * - 22, 23
     - output 1 address and capacity (FILTER selection bitmap, PARTITION offset table)
   * - 24, 25
     - output 2 address and capacity (null arrays of record outputs)
   * - 26, 27
     - scratch address and capacity
   * - 28 to 31
     - reserved
   * - 32 to 47
     - four filter predicates of four words: configuration, LO, HI, reserved
   * - 48 to 63
     - sixteen set values for set predicates

.. list-table:: Job configuration word
   :header-rows: 1

   * - Bits
     - Field
   * - 0
     - KEY1_ENABLE, the job has two key columns
   * - 1, 2, 3
     - KEY0_SIGNED, KEY1_SIGNED, FILTER_SIGNED
   * - 4, 5
     - SIDE_A_RECORDS, SIDE_B_RECORDS: the side is a record stream rather than pages
   * - 6, 7
     - SIDE_A_ROWID_COL, SIDE_B_ROWID_COL: the side has a row identifier column
   * - 8, 9
     - SIDE_A_NULLS, SIDE_B_NULLS: the record stream has a null array
   * - 10
     - OUTPUT_NULLS: record outputs are written with a null array in output 2
   * - 15:12
     - FANOUT_LOG2, 4 to 8
   * - 21:16
     - RADIX_SHIFT, the partition field starts at hash bit 32 + RADIX_SHIFT
   * - 31:24
     - sort options, reserved

Output 0 is at BUFFER2 in ring mode and at word 20 in chain mode. Its capacity is always word 21. For a join, side A is the probe side and the build input of a BUILD. Side B is the build side of an SMJ.

An output or scratch region whose capacity reaches past the top of the 48-bit address space is taken to end at the top, so a job that would write past it fails with OVERFLOW and writes nothing outside its buffer.

A predicate's configuration word holds [0] ENABLE, [2:1] COLUMN (0 key 0, 1 key 1, 2 filter column), [4:3] OP (0 range LO <= v <= HI, 1 v = LO, 2 v != LO, 3 v is one of the first HI[4:0] set values). Values are compared in normalized form, so LO, HI and the set values are given normalized, as the column's values would be (a signed filter column with FILTER_SIGNED, for example). Enabled predicates are ANDed.

Column slots
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Slot
     - Page input
     - Record input
   * - 0
     - key 0, always present
     - the record stream
   * - 1
     - key 1, when KEY1_ENABLE
     - the null array, when SIDE_x_NULLS
   * - 2
     - row identifier, when SIDE_x_ROWID_COL
     - unused
   * - 3
     - filter column, FILTER only, when its length is not 0
     - unused

Without a row identifier column, a row's identifier is the side's base plus the row's index, counted from 0 over the whole side.

Data formats
------------

Pages
~~~~~

A column is a sequence of pages that fills the column's length exactly. A page is a whole number of 64-byte lines.

.. list-table::
   :header-rows: 1

   * - Part
     - Lines
     - Contents
   * - header
     - 1
     - bytes 0 to 3 magic 0x47504852 (the bytes "RHPG"), byte 4 bit width w (1 to 64), byte 5 flags ([0] null bitmap present), bytes 6 and 7 zero, bytes 8 to 11 row count n, bytes 12 to 15 length in lines from header to trailer
   * - null bitmap
     - ceil(n / 512) when present, else 0
     - bit i (LSB first across the lines) set when row i is null
   * - values
     - ceil(n * w / 512)
     - value i in bits i*w to i*w+w-1 of the value area, LSB first, crossing lines where it falls
   * - trailer
     - 1
     - bytes 0 to 3 the CRC32C of every byte of the page before the trailer

The CRC32C is the Castagnoli CRC (polynomial 0x1EDC6F41, reflected, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF), stored little-endian. A page with 0 rows is two lines long. A page with a null bitmap holds at most 32,768 rows (64 bitmap lines), and a larger one fails with PAGE_ERROR. Padding bits and bytes are ignored. Rows of a page can reach the join before the page's CRC is checked, so a job that fails with PAGE_ERROR may already have written part of its output, which is undefined like that of every failed job.

A key or filter value of width w is normalized to 64 bits: a signed value is sign-extended and bit 63 is then inverted, and an unsigned value is zero-extended. An unsigned compare of normalized values orders the original values. A row identifier column is zero-extended and its null bitmap is ignored. The widths of the pages of one column may differ.

Records
~~~~~~~

The engine writes records for its outputs and scratch, and reads them as input. All fields are 8 bytes, little-endian, and keys are in normalized form.

.. list-table::
   :header-rows: 1

   * - Record
     - Bytes
     - Fields
   * - one key
     - 16
     - key 0, row identifier
   * - two keys
     - 24
     - key 0, key 1, row identifier
   * - inner join result
     - 16
     - probe row identifier, build row identifier
   * - semi or anti join result
     - 8
     - probe row identifier

A record stream's null array holds one byte per record, [0] key 0 null, [1] key 1 null, in record order. A record has no room for a null flag, so a null key survives a record stream only through its null array. A record input length must be a multiple of its record size, and a null array's length must equal the record count. Every output and scratch size is rows times record size (plus rows bytes for a null array), never a multiple of the input bytes.

Hash function
-------------

The hash is seeded per job and computed on normalized keys. All arithmetic is modulo 2^64 and rotl is a left rotation.

.. code-block:: text

   mix(v):
     for i in 0..3:
       v = v + (rotl(v, A[i]) ^ C[i])
       v = v ^ rotl(v, B[i])
     return v
   A = 11, 23, 37, 47
   B = 29, 13, 41, 19
   C = 0x9E3779B97F4A7C15, 0xC2B2AE3D27D4EB4F, 0x165667B19E3779F9, 0xD6E8FEB86659FD93

   one key column:  h = mix(seed ^ key0)
   two key columns: h = mix(mix(seed ^ key0) ^ key1)

The table uses the low 32 bits: bank h[3:0], left bucket h[11:4], right bucket h[19:12]. Partitioning uses the high 32 bits: a PARTITION job's field is h[32 + RADIX_SHIFT +: FANOUT_LOG2], and recovery at depth d (1 to 3) splits on h[32 + 4(d - 1) +: 4].

Jobs
----

BUILD
~~~~~

BUILD reads side A and inserts every row whose keys are not null into the hash table, in input order. With NEW, the ring takes the table and the table is cleared first. Without NEW, the rows are added to the table that the ring holds. ROWS_IN counts the rows read and ROWS_OUT the rows inserted. A BUILD ends in one of these ways:

* success, with every row inserted;
* success with FLAGS bit 0 (TABLE_OVERFLOW) set, when a key found both of its candidate buckets full or its bank's overflow region full. The rest of the input is not inserted and the table is marked for recovery;
* an error code, after which the table is invalid.

A key already stored in either of its candidate buckets adds its row identifier to that entry's duplicates and takes no way. A new key takes a free way in whichever candidate bucket has fewer valid ways, the left one on a tie, and overflows when both are full. ROWS_IN of a BUILD that overflowed still counts every row read, because the engine reads the whole input. Its ROWS_OUT is not defined, because the banks insert in parallel and rows after the first overflowing one may already be in the table.

PROBE must use the seed and key configuration of the BUILDs that filled the table. Otherwise its output is undefined.

The input parameters of every BUILD since the last NEW are kept for recovery, up to eight. A ninth BUILD without NEW fails with TABLE_ERROR and invalidates the table. Software must leave those input buffers unchanged until the table is released.

The table holds 65,536 distinct keys (16 banks, two halves of 256 buckets, 8 ways). A key can go only to its two candidate buckets, so the fill at the first overflow depends on the keys. Duplicates of a stored key take no way. They go to their bank's overflow region of 512 chunks, each holding four row identifiers, in build order:

* a key's first duplicate takes a free chunk, and overflows if none is left;
* the duplicate that fills a chunk (the 4th, 8th, and so on of its key) also takes the key's next chunk, or closes the key's chain when no chunk is left;
* a duplicate of a key whose chain is closed overflows.

One key alone can therefore store 2,048 duplicates in its bank, and its 2,049th overflows. Keys that share a bank share its chunks.

PROBE
~~~~~

PROBE reads side A, looks each row up in the table that its ring holds, and writes results to output 0.

* Inner: one 16-byte record per match, in probe order, and for one probe row its matches in build order.
* Semi: the probe row identifier once for a probe row with at least one match, in probe order.
* Anti: the probe row identifier of every probe row with no match, including every row whose key is null, in probe order.

Rows match when key 0 (and key 1 with KEY1_ENABLE) are equal and neither is null. ROWS_IN counts the probe rows and ROWS_OUT the records written. A PROBE fails with TABLE_ERROR when its ring does not hold the table or the table is invalid. A PROBE on a table that its ring holds but that holds no rows finds no matches. A PROBE on a table marked for recovery goes through recovery (section Recovery). A PROBE that fails on a table not marked for recovery does not make it invalid, unless the hash table failed it with ECC_ERROR.

Null keys
~~~~~~~~~

A null key or filter value is taken as 0 wherever the engine uses its value: in the hash, in the sort order and in the key fields of the records that it writes. Its null flag travels beside it, in a record stream's null array. In the sort order a null key comes before every key of the same column that is not null, so records are ordered by the tuple (key 0 not null, key 0, key 1 not null, key 1, row identifier), compared as unsigned numbers. Without KEY1_ENABLE, key 1 is absent from the tuple.

FILTER
~~~~~~

FILTER reads side A and evaluates the enabled predicates on every row. A row is selected when every enabled predicate holds, so a job with no enabled predicate selects every row. A predicate on a null value never holds, whatever its OP, UNEQUAL included.

* Output 0 receives the record of every selected row (key 0, key 1 with KEY1_ENABLE, row identifier), in input order.
* Output 1 receives the selection bitmap when its capacity is not 0: bit i of byte i / 8 (LSB first) is set when row i is selected. It is ceil(rows / 8) bytes long, and the unused bits of its last byte are 0.
* Output 2 receives the null array of the records in output 0 when OUTPUT_NULLS is set.

A predicate with COLUMN 3, with COLUMN 1 without KEY1_ENABLE, with COLUMN 2 when the filter column's length is 0, or a set predicate whose count HI[4:0] is above 16, fails the job with DESC_ERROR before it reads any data. A set predicate with a count of 0 never holds. ROWS_IN counts the rows read and ROWS_OUT the rows selected. An output too small for what the job writes fails the job with OVERFLOW, and nothing is written outside it.

FILTER takes eight rows per cycle while the bytes that those rows write fit the 64 bytes per cycle of the AXI write channel. Every selected row writes its record and, with OUTPUT_NULLS, one null byte, and every row writes one bit of the bitmap when output 1 has capacity. For a selected fraction s of the rows, eight rows per cycle write the following bytes per cycle:

.. list-table::
   :header-rows: 1

   * - Keys
     - Bitmap
     - Bitmap and null array
     - s at which 64 bytes per cycle are reached
   * - one
     - 128 s + 1
     - 136 s + 1
     - 0.49, or 0.46 with the null array
   * - two
     - 192 s + 1
     - 200 s + 1
     - 0.33, or 0.31 with the null array

At a higher s the write channel sets the rate and the rows are held back, none lost. The read side sets its own bound, because a page's header and trailer lines take read cycles without rows.

PARTITION
~~~~~~~~~

PARTITION reads side A twice. The first pass counts the rows of every partition and the second writes them. A row's partition is the field h[32 + RADIX_SHIFT +: FANOUT_LOG2] of the hash of its keys under the job's seed, so the fan-out is 2^FANOUT_LOG2.

* Output 0 receives every row's record in partition order, and within a partition in input order.
* Output 1 receives the offset table, FANOUT + 1 entries of 8 bytes. Entry i is the byte offset in output 0 of partition i's first record, and the last entry is the total bytes of output 0. An empty partition's entry equals the next one.
* Output 2 receives the null array in the same order as output 0 when OUTPUT_NULLS is set.

FANOUT_LOG2 outside 4 to 8, or RADIX_SHIFT + FANOUT_LOG2 above 32, fails the job with DESC_ERROR. The sizes are checked when the first pass ends, so a job whose output 0 holds fewer than rows times record size bytes, whose output 1 holds fewer than (FANOUT + 1) x 8 bytes, or, with OUTPUT_NULLS, whose output 2 holds fewer than rows bytes, fails with OVERFLOW and writes nothing. ROWS_IN and ROWS_OUT both count the rows.

SORT
~~~~

SORT reads side A and writes its records to output 0 in the sort order of the section on null keys, with the null array in output 2 when OUTPUT_NULLS is set. Records that are equal in every field may leave in either order, because they cannot be told apart. ROWS_IN and ROWS_OUT both count the rows.

The engine sorts runs of 256 records on chip and merges up to 16 runs at a time through memory, so a SORT of more than 256 rows, and every SORT of page input, uses the scratch region. Such a job needs a scratch capacity of at least rows x (record size + 1) + 128 bytes. The scratch contents after the job are undefined.

A merge pass reads back runs that the job itself wrote, so every run it reads is in the sort order unless the buffer was changed between passes. A merge leaf that takes a record below the record before it in the same run fails the job with SORT_ORDER, and the job then ends as any failed job does.

Output 0 must hold rows times record size bytes, output 2 rows bytes with OUTPUT_NULLS, and scratch the size above. A job that fails one of these rules fails with OVERFLOW. With record input the row count is known from the length, and the check comes before any write. With page input it is known only when the input has been read, so the check comes then, before the first write to output 0 or output 2. Until then the job writes inside its scratch region only, and a scratch region too small for those writes also fails the job with OVERFLOW.

Merge-pass reads
^^^^^^^^^^^^^^^^

In a merge pass each of the 16 merge leaves reads its runs from memory into the run buffer. The run buffer is a pool of 256 chunks of 2 KB (32 lines). Every leaf read is one command of at most 32 lines, and it takes one chunk when it is granted. A leaf drains its chunks in the order it requested them, and a chunk goes back to the pool when its last line has been read. The first record command of each run is 4 lines long, so the merge tree, which needs a record from every leaf before it can start, starts about one latency after a pass begins. Two chunks of every leaf are its own and no other leaf can take them. The other 224 are shared, and any leaf can take them, so a leaf drained alone can keep the read engine's 31 bursts in flight and hold most of the buffer. The chunks of a leaf are linked in a table indexed by chunk, and free chunks wait in a ring, so no table is searched.

A leaf asks for a read when its present run has lines left to request, its command port is free, and a chunk is free to it (one of its own or a shared one). At most one leaf is granted per cycle, and while 32 leaf commands are granted and not yet fully returned no leaf is granted. The grant goes to the first asking leaf in this order:

1. The output group of the leaf's next lines, earlier first. A leaf that has requested all of its present run asks for its next run, which belongs to a later group, so it waits behind every leaf still feeding the present group.
2. A leaf that has requested none of the records of its present run. This is counted on requests, so it places a leaf first once per run, for its first flag line and its first record lines.
3. A leaf that the tree has taken records from in the last complete window of 64 cycles, while its commands in flight are fewer than its share. The share is 2 plus a quarter of the beats (up to 4 records each) that the tree took from the leaf in that window. The leaf drained alone so keeps enough bursts in flight to cover the latency, while on random keys the leaf with the smallest last key, which stays the smallest until its bursts return, cannot take every grant.
4. The last record received of the leaf's present run, compared as (key 0, key 1, row identifier) in their stored form, smaller first. A null key is stored as 0 and compares as 0 here.
5. A leaf whose first records of the present run are still in flight.
6. The lower leaf number, which is also the merge tree's order for equal records.

The order is a pipelined minimum over the 16 leaves and is up to 10 cycles old at the grant, where room and the asking conditions are checked again. While the ranked leaf still has lines to request and a chunk free to it, a grant waits for its command port. Otherwise the lowest-numbered asking leaf is granted, so the command port is not left idle while the rank moves on. In the join pass of an SMJ, leaf 0 (side A) and leaf 1 (side B) are ranked by the same rule.

No leaf can starve. The tree waits on a leaf only when the leaf has no record buffered. If it also has no read in flight, it holds no chunk, so its own two chunks are free and it asks. Every leaf of the present group that has records buffered received them at or above the last record the tree took from the waiting leaf, because the tree emits in order. So only leaves of the present group that have requested none of their records (once each per run), leaves within their share (which the tree drains while it waits only by what their drains have buffered), and leaves with a smaller or equal last key can rank ahead of it. These can take no more than the 224 shared chunks and their own two each, and they release few while the tree waits, so the waiting leaf is granted before 512 grants go to other leaves.

With 16-byte records and a 200-cycle memory latency, a merge pass of 16K records or more holds at least 3.6 records per cycle, on random, presorted, reverse-sorted and equal keys and on keys with few distinct values. The read port bounds a pass at about 3.94 records per cycle, because every block of 256 records carries a null line. Shorter passes spend a larger share of their time filling the leaves at the start, so a one-pass SORT of 4,096 records is bound by the latency near 3.3 records per cycle.

When an inner SMJ reads a build key group again (see SMJ), side B is read by leaf 1 or leaf 2. A re-read starts at the line that holds the group's first record, rounded down to a whole group of 8 records (2 lines of 16-byte records or 3 lines of 24-byte records), and stops after the line that holds the first record past the group, whose index the join stage takes when that record first closes the group. While a leaf re-reads the group and the next probe row has the same key, the other leaf starts the next re-read once the first has issued its last burst, so the group's head is in flight before the join stage asks for it again. The join stage then takes side B from the other leaf, and the first leaf drops what it holds. When the next probe row has another key, nothing is read ahead, and the leaf reads on past the group. Each re-read therefore reads the group's record and flag lines and at most two lines on either side of them, once per probe row of the key.

SMJ
~~~

SMJ sorts side A (the probe side) and side B (the build side) and joins them in one pass. Both sides use the job's key configuration, and each side may be pages or records.

* Inner: one 16-byte record (probe row identifier, build row identifier) per pair of rows whose keys are equal and not null.
* Semi: the probe row identifier of every probe row with at least one match.
* Anti: the probe row identifier of every probe row with no match, including every probe row with a null key.

Output 0 is in the sort order of the probe rows, and the matches of one probe row are in the sort order of the build rows. So records leave in key order, then probe row identifier, then build row identifier.

SMJ always uses scratch. The region is cut into four equal parts of capacity / 4 bytes rounded down to a multiple of 64. Parts 0 and 1 hold side A and parts 2 and 3 side B, and each part must hold rows x (record size + 1) + 128 bytes of its side, or the job fails with OVERFLOW when that side's row count is known. Output 0 too small for the join output fails the job with OVERFLOW, and nothing is written outside it. ROWS_IN counts the rows of both sides and ROWS_OUT the records written.

The join pass takes each side in the sort order. A side whose record is below the record before it fails the SMJ with SORT_ORDER. Once side A has ended, the rest of side B is read and dropped without this check. The first record of a re-read build group is not compared with the record before it.

A semi or anti SMJ reads each build key group once in its join pass, so its time grows with its input and not with the square of a key group. With the 200-cycle memory latency it finishes within 16 x (rows of side A + rows of side B) + 20,000 cycles of its dispatch. An inner join reads a build key group again from memory for each probe row of that key when the group is larger than the 2,048 build row identifiers of the engine's group buffer, which costs no more than the output that it makes.

Recovery
~~~~~~~~

A PROBE whose ring holds a table marked for recovery joins its probe input with the rows of every BUILD since the last NEW through recovery, and its status has FLAGS bit 1 (RECOVERED) set. The engine works in the PROBE's scratch region, with the PROBE's seed and key configuration:

1. It copies the inputs of the saved BUILDs, in BUILD order and each decoded with its own BUILD's configuration word, into one build record stream with a null array, and then the probe input into one probe record stream with a null array.
2. It clears the table and splits both streams 16 ways at depth 1, as a PARTITION with FANOUT_LOG2 4 and RADIX_SHIFT 0 would (field h[32 +: 4]).
3. It takes the sub-partitions in ascending index order. For each one it builds the table from the sub-partition's build rows and probes it with the sub-partition's probe rows, appending the results to output 0.
4. A sub-partition whose build overflows the table is split again 16 ways on the next four hash bits (depth 2 on h[36 +: 4], depth 3 on h[40 +: 4]), and its sub-partitions are taken in the same way before the next sub-partition of the level above.
5. A depth-3 sub-partition whose build overflows is joined by sort-merge, as an SMJ of its probe rows (side A) and its build rows (side B) with the PROBE's join type, and the PROBE's FLAGS bit 3 (SMJ_FALLBACK) is set.

Output 0 is the concatenation of the sub-partitions' outputs in that order, depth first. The copies and the splits keep the order of their input, so within a sub-partition joined through the table the output is in probe order and the matches of one probe row are in build order. A sub-partition joined by sort-merge is in SMJ order. A probe row with a null key goes to the sub-partition of its normalized key (0), and only an anti join emits it. A sub-partition with no probe rows is skipped, so it is neither built nor split and adds nothing.

Let B be the sum of the saved BUILDs' ROWS_IN, P the number of probe rows and s the record size plus 1. Recovery needs a scratch capacity of at least 8 x (B + P) x s + 16,384 bytes. The engine checks it before it writes anything when the probe input is a record stream, and after the copies when the probe input is pages. Until then it writes inside its scratch region only. A PROBE with too little scratch fails with SCRATCH, and DETAIL names the recovery controller. An output 0 too small for the join output fails the PROBE with OVERFLOW, and nothing is written outside it.

ROWS_IN counts the probe rows and ROWS_OUT the records written. A recovered PROBE leaves the table marked for recovery, so the next PROBE on it goes through recovery again. A PROBE on a table marked for recovery that fails, for any reason and at any point (a descriptor error or a parameter block bus error included), leaves the table invalid. Its scratch address must be 64-byte aligned like every other address, or the PROBE fails with DESC_ERROR. The FLAGS of a PROBE that fails are undefined. An error in any step fails the PROBE with the code of that step (bus, page, ECC, overflow or table error) and DETAIL naming the unit that found it. Abort, ring reset and soft reset in mid-recovery act as in any other job.

Completion
----------

.. list-table:: Completion codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x01
     - SUCCESS
     - the job ran to its end
   * - 0x02
     - BUS_ERROR
     - SLVERR or DECERR on a data read, a data write or the parameter block read; ERROR_ADDRESS is the failing address
   * - 0x03
     - PAGE_ERROR
     - bad magic, bad width, bad length, a page past the end of its column, a CRC mismatch, or columns of one side with different row counts; ERROR_ADDRESS is the page or line
   * - 0x04
     - DESC_ERROR
     - bad opcode or join, a misaligned address, a bad record length or null array length, or a bad chain bit
   * - 0x05
     - ECC_ERROR
     - an uncorrectable ECC or parity error reached the job
   * - 0x06
     - TABLE_ERROR
     - PROBE without the table or on an invalid table, BUILD without NEW from a ring that does not hold the table, a BUILD without NEW on an invalid table, or a ninth BUILD
   * - 0x07
     - OVERFLOW
     - an output or scratch buffer is too small; nothing is written outside it
   * - 0x08
     - ABORTED
     - software aborted the ring
   * - 0x09
     - SCRATCH
     - the scratch region is too small for recovery
   * - 0x0A
     - UNSUPPORTED
     - the opcode is not built, or a BUILD without NEW on a table marked for recovery
   * - 0x0B
     - SORT_ORDER
     - a SORT or SMJ read back a run from its scratch or output buffer whose records are not in sort order, for example because the buffer was written by another agent between passes; DETAIL 7, ERROR_ADDRESS 0

ERROR_ADDRESS is the address of the failing line for a read error, the address of the page's header line for a page error, and the address of the first line of the failing burst for a write error. When one job meets more than one fault, which of them is reported, and which code, is free, but such a job never reports SUCCESS. ROWS_IN and ROWS_OUT of a job that failed after it started reading are undefined.

A BUILD with NEW that fails for any reason leaves its ring holding an invalid table. A released table is free and not invalid. A BUILD without NEW on a table marked for recovery completes with UNSUPPORTED, also when it is the ninth, and the table stays marked.

DETAIL holds the unit that failed the job in [3:0]: 0 front end, 1 read engine, 2 page decoder, 3 filter, 4 hash unit, 5 hash table, 6 partitioner, 7 sort unit, 8 write engine, 9 recovery controller, 10 sequencer. FLAGS are [0] TABLE_OVERFLOW, [1] RECOVERED, [2] CORRECTED (a correctable ECC error was corrected during the job, or in its descriptor or parameter block), [3] SMJ_FALLBACK.

The contents of a failed job's output buffers are undefined. A failed job never writes outside the buffers named in its parameters.

Errors
------

Every error is contained to its job. The job stops, its reads drain and its writes complete, its status is written with the code, its ring's ERROR flag is raised, and the ring goes on with its next descriptor.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - SLVERR or DECERR on a data read or write, or on a parameter block read
     - the job fails with BUS_ERROR and the address
   * - SLVERR or DECERR on a descriptor read or a status write
     - the ring stops (STOPPED, ERROR flag, ERROR_ADDR) until a ring reset; a ring stopped by a status write error keeps the descriptors it has prefetched until that reset, and they start no job, so STATUS.IDLE stays clear meanwhile; other rings go on; a ring that stops while it holds the table invalidates and releases the table once the jobs it had already started have ended
   * - SLVERR or DECERR on an MSI write
     - the ring's ERROR flag is set
   * - an uncorrectable error in the hash table
     - the job fails with ECC_ERROR and the table is invalid
   * - an uncorrectable error or a parity error in other data of a job
     - the job that consumes the data fails with ECC_ERROR (section Poison)
   * - a correctable error
     - corrected, counted, logged, and FLAGS bit 2 set
   * - ring ABORT
     - the running job of the ring fails with ABORTED; jobs behind it run
   * - QUIESCE
     - no new job starts, the running job finishes, STATUS.QUIESCED is set once nothing is outstanding

A corrected reassembly buffer line of a descriptor read or a parameter block read sets FLAGS bit 2 of the job that the descriptor starts, although the line is read before that job runs. A descriptor that starts no job, because the engine does not own it, because a ring reset, a disable or a soft reset drops it from the prefetch or the parameter buffer, or because it is held by a ring that a status write error has stopped, sets no job's FLAGS bit 2. The line is counted and logged either way.

A faulted job reports within 2,000 cycles of its last outstanding response.

A ring ABORT answered before the running job's last data write has its response fails the job with ABORTED. Answered later, it may find the job complete, and the job then reports the status it would have had. Either way the job reports exactly one status. An ABORT answered before the ring's next job has read any data may fail that job with ABORTED or leave it to run.

Poison
~~~~~~

Data read with an uncorrectable error, or popped from a FIFO with a parity error, is poisoned. The error is counted in RAS_UNCORRECTED and logged when it is found. The log names the unit that found it, which for the reassembly buffer is always the read engine (UNIT 1), whatever the line holds, while DETAIL names the unit that fails the job. Poison travels with the data only as far as the first unit that acts on it, and that unit fails the job with ECC_ERROR and DETAIL naming itself. No unit passes poisoned data on as good data, and the failed job's output buffers are undefined like those of every failed job.

.. list-table::
   :header-rows: 1

   * - Where the error is found
     - What happens
   * - reassembly buffer, a descriptor line
     - handled as a bus error on a descriptor read: the ring stops, because no job has started yet
   * - reassembly buffer, a parameter block line
     - the job fails with ECC_ERROR, DETAIL the front end, ERROR_ADDRESS the line
   * - reassembly buffer, a page or record line
     - the page decoder drops the line and fails the job with ECC_ERROR, ERROR_ADDRESS the line
   * - reassembly buffer, a merge leaf line
     - the line's records carry the poison through the merge tree, and the sort unit fails the job when one of them reaches its writer
   * - read engine beat entry
     - the line that the beat is written to is poisoned, and its consumer acts on it as on a reassembly buffer line of its kind in the rows above. The beat's ID is held twice, each copy with its own parity, so the beat reaches its own line through a good copy, and the bus error flag of a beat whose data fails parity is not used
   * - filter unit record or null buffer
     - the filter unit fails the job with ECC_ERROR, DETAIL 3 and ERROR_ADDRESS 0 when the job ends. The damaged beat may reach the job's output buffer
   * - hash unit output skid
     - the beat leaves poisoned, and the partitioner or the hash table that takes it fails the job with ECC_ERROR, DETAIL naming itself (6 or 5) and ERROR_ADDRESS 0. The hash table takes no row of the poisoned beat or behind it and logs nothing of its own, and the BUILD or PROBE that it fails leaves the table invalid, as every ECC_ERROR of the hash table does
   * - page decoder line buffer or its prefetch slots
     - the page decoder fails the job with ECC_ERROR, ERROR_ADDRESS the line
   * - null bitmap buffer, value queue or unpacker line window
     - the page decoder fails the job with ECC_ERROR, ERROR_ADDRESS the page
   * - zipper key store
     - the page decoder fails the job with ECC_ERROR and ERROR_ADDRESS 0, without sending the record beat that would read the damaged word
   * - hash table bucket, overflow chunk, retirement buffer, or a table FIFO
     - the hash table fails the job with ECC_ERROR. ERROR_ADDRESS holds MEMORY in [27:24] and the log address below it. Every such error also makes the table invalid
   * - partition buffers, partitioner queues, null staging or output registers
     - the partitioner fails the job with ECC_ERROR. A damaged output line is dropped and not written
   * - run buffer
     - the records read carry the poison as for a merge leaf line
   * - write engine and front end queues
     - the job or ring that owns the damaged entry takes the error, as described below the table
   * - saved BUILD list
     - the recovery controller fails the PROBE with ECC_ERROR
   * - merge-join build group buffer
     - the sort unit fails the SMJ job with ECC_ERROR
   * - merge-join beat queues, record windows and result queue
     - the sort unit fails the SMJ job with ECC_ERROR and ERROR_ADDRESS 0 when the damaged entry is read, without waiting for the pass to end, and writes no join result after it
   * - merge tree record banks and queues
     - the sort unit fails the job with ECC_ERROR and ERROR_ADDRESS 0 when the damaged entry reaches the head of its bank, without waiting for the pass to end
   * - sort unit record queues (MEMORY 5)
     - the sort unit fails the job with ECC_ERROR and ERROR_ADDRESS 0 when the damaged entry leaves its queue, hold or packer, without waiting for the pass to end. The records of a damaged leaf drain run are poisoned

Each entry of a write engine or front end queue holds its tag twice, and each copy has a parity bit of its own. The tag is the job tag and burst length of a data burst, the job tag of a data line, the job, ring and line address of a status or MSI line, the ring of a status or MSI response, and the kind and ring of a front end read. In the write engine's W burst and W beat queues the tag names the owner of the beat (a data write's job, or the ring of a status or MSI line) and holds the burst control that the AXI channel needs (the source and length of a burst, WLAST of a beat). A W line entry is charged to the owner of its W burst entry, which is popped before it. One flipped bit always leaves a good copy, so the error is charged to the owner that the good copy names, and no address is taken from a damaged field. What the user sees is listed below.

.. list-table::
   :header-rows: 1

   * - Damaged entry
     - Outcome
   * - write engine stream burst queue or data line queue
     - that job fails with ECC_ERROR, DETAIL 8 (write engine) and ERROR_ADDRESS 0. Other jobs with writes in the engine complete normally. The damaged burst or line is dropped: no address and no data beat is issued for it, and the lines of a dropped burst leave their stream buffer by the good copy of its length. The job's writes still settle, so its status is written
   * - a job's write response tracking
     - that job fails as above. The write was already issued and its response is taken as usual
   * - write engine W burst, W line or W beat queue, an uncorrectable word of a stream line buffer, or a stream line that holds a byte of a poisoned beat
     - the address of the beat was already issued, so every beat it is owed is still sent, with the length and WLAST of the good copy. A beat of a damaged entry, and every beat of a damaged W burst entry, is sent with every byte strobe off. For a data write its job fails as above and other jobs complete normally. The beat of a status line is sent as the failed status of the status queue row below, and the ring's ERROR flag is raised when the write has its response. The beat of an MSI line writes nothing, and the ring's ERROR flag is set as for an MSI write that failed
   * - write engine status queue
     - the status is written to its own descriptor as a failure of its job: code ECC_ERROR, FLAGS 0, DETAIL 8, ROWS_IN 0, ROWS_OUT 0 and ERROR_ADDRESS 0, with the usual strobes on bytes 0 to 31. The ring's ERROR flag is raised when the write has its response, and the job counts in JOBS_DONE
   * - write engine MSI queue
     - the MSI write is issued with every byte strobe off, so it writes nothing, and the ring's ERROR flag is set as for an MSI write that failed
   * - write engine status or MSI response tracking
     - the status or MSI as written stands, and the ring's ERROR flag is set
   * - front end stream 0 read queue
     - the last line of that read is poisoned. A descriptor read stops its ring as a poisoned descriptor line does, and a parameter block read fails its job with ECC_ERROR, DETAIL 0 and ERROR_ADDRESS the block's last line
   * - front end status queue
     - the status of the job that the good copy names is written as a failure: code ECC_ERROR, FLAGS 0, DETAIL 0, ROWS_IN 0, ROWS_OUT 0 and ERROR_ADDRESS 0. The ring's ERROR flag is raised when the write has its response
   * - front end descriptor prefetch slot
     - handled as a poisoned descriptor line, because no job has started: the damaged job and the job prefetched behind it are dropped, fetching ends and the ring stops (STOPPED, ERROR flag), with ERROR_ADDR the descriptor address that the slot holds. The check covers the corrected mark of the slot (FLAGS bit 2). Other rings go on
   * - front end parameter block buffer
     - the job fails with ECC_ERROR, DETAIL 0 and ERROR_ADDRESS the damaged line (the lowest one when several are damaged), as for a poisoned parameter block line. A line damaged once the job is offered to the sequencer is not found
   * - front end status word of a running job
     - the status is written to the descriptor address as stored, as a failure of its job: code ECC_ERROR, FLAGS 0, DETAIL 0, ROWS_IN 0, ROWS_OUT 0 and ERROR_ADDRESS 0. The ring's ERROR flag is raised when the write has its response

An entry whose two copies both fail their parity has at least three flipped bits. In the write engine every job with writes in the engine then fails, a data burst or line is dropped, and a W beat is sent with every strobe off. A status or MSI line is not written. Its ring is that of the last line its queue took, which is the damaged line because each of the two queues holds one line, and the ring is answered as for a write that failed: a status stops the ring (STOPPED, ERROR flag, ERROR_ADDR) and is not counted in JOBS_DONE, and an MSI sets the ring's ERROR flag. The tag as stored is then used for the rest, so the lines freed by a dropped burst and the beats of a W burst can be wrong. In the front end the tag as stored is used. Every such error is logged and counted like any other parity error (KIND 3, MEMORY 5 in the write engine and 9 in the front end).

In the write engine, an uncorrectable error in a stream line buffer is logged with KIND 3. A corrected one is counted in RAS_CORRECTED and logged with KIND 1, MEMORY 5 and the FIFO number of that stream, the same number that its parity errors log. When a parity error comes in the same cycle, only the parity error is logged. A corrected line buffer read sets FLAGS bit 2 of the job whose burst read the line, and an uncorrectable one fails that job alone, as a damaged W beat does.

Each write stream skid stage between the units and the write engine keeps a parity bit with each beat. A beat that fails it reaches the write engine's stream port poisoned. Every line of the stream that takes a byte of a poisoned beat is read out of the stream line buffer as an uncorrectable word, so it is logged with KIND 3, MEMORY 5 and the FIFO number of that stream (9 for stream 0, 10 for stream 1), its beat is sent with every byte strobe off, and its job fails alone.

The write engine keeps the tracking word of each outstanding data write in a SECDED memory. An error found in a tracking word, corrected or not, fails that word's job as a parity error of a write engine queue does. This memory is not scrubbed, because a word lives only from its write address to its response.

The filter unit, the hash unit, the partitioner and the hash table also accept a poison flag on the row beats that the page decoder sends. The hash unit passes it on with the beat, and the filter unit, the partitioner and the hash table fail the job on it as on a beat that the hash unit poisons. The page decoder in this release fails the job itself instead of sending poisoned rows. A beat that carries the decoder's error flag ends the input, and the hash table then takes no more rows and leaves the report to the page decoder.

Scrubbing
~~~~~~~~~

While SCRUB_CONTROL.ENABLE is set, the RAS unit sends a scrub request every INTERVAL + 1 cycles to every SECDED memory. Each memory holds one request and serves it with one scrub read in a cycle in which its own read port is idle. A request that arrives while the previous one is still waiting is merged with it. A scrub read that finds a corrected error writes the corrected word back, counts it in RAS_CORRECTED and logs it. One that finds an uncorrectable error counts and logs it and leaves the word as it is, so the job that next reads the word fails. Scrub findings belong to no job: they never fail a job, set FLAGS bit 2 or end a job early.

From the cycle after ENABLE is cleared, no memory issues a scrub read and every held request is dropped. A write-back of a word read before that may still be written. Changing INTERVAL takes effect at the next request.

Every finding is counted, also when many memories or banks find errors in the same cycle. The log keeps the first error as for any other error. When several errors reach the log in one cycle, one of them is logged, the choice among them is free, and LOG_OVERRUN is not set by the others.

Hash table
^^^^^^^^^^

Each bank walks 512 scrub addresses in order and wraps. Scrub address a reads bucket row a[7:0] of half a[8] (1 right) and overflow chunk a, and only errors of that half and that chunk are reported. A bank issues a scrub read only in a cycle in which its operation queue is empty, as an operation of its own pipeline, so a correction never races an insert or a probe:

* the corrected bucket half is written back four cycles after its read, a build operation on that bucket waits for it, and the scrub read waits for older build writes to that bucket;
* the corrected chunk is written back four cycles after its read, unless an insert wrote that chunk in between, in which case the newer data stands;
* a chunk scrub read or write-back that meets a probe's chain walk in its cycle is dropped, and that chunk is scrubbed again on the next pass;
* no scrub read is issued while the table is being cleared, nor before its first clear after a reset, because until then the table holds words that were never written. A request that arrives then is dropped.

The clear writes every bucket and every overflow chunk, so that a scrub never finds an error in a word that the engine did not write. On an idle table with INTERVAL 0, one pass over every bank takes 512 cycles.

Other memories
^^^^^^^^^^^^^^

Every other SECDED memory is scrubbed inside its RAM wrapper. The memory walks its words from address 0 in order and wraps, one word per request, and has at most one scrub operation open at a time:

* a word that was not written since reset is skipped, and its request is used up without a read, because it holds no valid codeword;
* the scrub read is issued in a cycle in which the read port is idle, and its result is checked one cycle later;
* a corrected word is written back in the first cycle, from two cycles after the check on, in which the write port is idle;
* if a write of the engine reaches the word after the scrub read and before the write-back, the write-back is dropped and the newer data stands;
* a read of the engine is never delayed by a scrub. The run buffer's banks have no write skid, so there a scrub read waits for a cycle in which its slice is neither read nor written, and a write-back waits for one in which its bank is free, so the engine's writes are never held back either.

An idle memory of N words with INTERVAL 0 is scrubbed once in about 2N cycles.

The null bitmap buffers of the page decoder hold the codewords that the unpacker decodes, and the unpacker keeps its bitmap line in the buffer output. Their scrub reads and write-backs therefore wait while the column's unpacker is busy, and these buffers are scrubbed while their column is idle.

The scrubbed memories and the log address of a scrub finding are listed below. Job reads log the addresses given in the memory identifier table.

.. list-table::
   :header-rows: 1

   * - MEMORY
     - Memory
     - RAS_LOG_ADDRESS of a scrub finding
   * - 0
     - read engine reassembly buffer
     - line
   * - 3
     - sort run buffer
     - chunk (8 bits) above the chunk's line (5 bits)
   * - 4
     - partition write-combining banks
     - bank (5 bits) above the bank row
   * - 4
     - partition null array banks
     - word slot (3 bits) above the partition
   * - 4
     - partition line tables and histogram counts
     - partition
   * - 5
     - write engine line buffers
     - stream above the buffer line
   * - 6
     - hash table retirement buffer
     - retirement index
   * - 7
     - page decoder null bitmap buffers
     - column slot (2 bits) above the bitmap line
   * - 10
     - sequencer list of saved BUILDs
     - entry
   * - 11
     - merge-join build group buffer
     - entry

The page decoder value queues and the front end queues carry parity only and are not scrubbed.

Interrupts
----------

Each ring has two flags in IRQ_STATUS. A failed job, a stopped ring, or a failed MSI write sets ERROR at once. A successful job with IOC sets COMPLETION at once. Other successful jobs are counted, and COMPLETION is set when the count reaches COALESCE or when WATCHDOG cycles have passed since the first uncounted completion. Setting COMPLETION clears the count and stops the watchdog. A flag is set when its job's status write has its response. A status write whose response comes after a soft reset is answered sets no flag. A set wins over a clear of the same flag in the same cycle.

``irq_ring[r]`` is the OR of the ring's flags under IRQ_MASK, driven from a flip-flop, so it follows a change of a flag or of IRQ_MASK one cycle later. With MSI_ENABLE, a 32-bit write of MSI_DATA to the MSI address is sent on each rising edge of that condition, and again after each IRQ_STATUS write that leaves any unmasked flag set. A ring has at most one MSI in flight, and requests made meanwhile are merged into one MSI, sent after it. An MSI is in flight from when the engine takes it, which can be some cycles before its address is presented, until its write response.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a status write and a prefetch of the same descriptor
     - the prefetch waits for the status write's response
   * - a doorbell and a descriptor read in flight
     - a not-owned copy whose read predates the doorbell is read again at once
   * - a BUILD with NEW while another ring holds the table
     - the BUILD's ring waits and other rings go on
   * - data writes and the status write of one job
     - the status write is issued after every data write's response
   * - the status write of a job and the MSI it causes
     - the MSI is issued after the status write's response
   * - a job's output and the next job's input in the same memory
     - the next job reads what the previous job wrote
   * - two partitions writing disjoint bytes of one line
     - both writes land, in either order, each with its own strobes
   * - a job's input and output buffers overlapping
     - not allowed; the outputs are undefined
   * - a W1C of a flag in the cycle the flag is set
     - the flag stays set
   * - register writes to a ring while RESET_BUSY is set
     - ignored
