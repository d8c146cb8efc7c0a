Verification plan
=================

We verify Railhead-QAE at two levels. The hardest units have benches of their own, and the whole engine runs in one top-level testbench against a C reference model that predicts every output row, status word and output order from the interface specification. The model and the top-level tests were written from the specification without reading the RTL. Where the specification and the RTL disagreed, the specification decided which was fixed, and the specification was settled where it was silent.

Everything below runs under Verilator with assertions on, random initial values for every uninitialized flop (``--x-initial unique`` with ``+verilator+rand+reset+2``) and fixed seeds. Every bench has a cycle watchdog that fails the run.

Unit benches
------------

.. list-table::
   :header-rows: 1

   * - Bench
     - Unit
     - What it checks
   * - ``common_secded``
     - SECDED encoder and decoder
     - every single-bit flip corrected and every double-bit pair flagged, on random and corner words
   * - ``common_ram``
     - RAM wrappers
     - random traffic against a reference array on flops, macros and register files, exact read latency, single and double injection, banked collisions with skid forwarding and write stalls, reset in mid-traffic and an access in the first cycle after, and the scrubber's walk after reset (every word read once in order whatever ENABLE holds, nothing reported, no word of the user rewritten, a flip waiting only during the walk)
   * - ``common_fifo``
     - FIFO with parity
     - random push and pop with backpressure against a reference queue, damaged entries flagged on their pop, single and double flips armed on pushed entries (a double flip leaves with bits 0 and 1 changed and no parity error), reset in mid-traffic
   * - ``ras``
     - RAS unit
     - first-error log, overrun, counters and saturation, interrupt status and enables, injection arming and hand-off through the stage that holds each memory's armed flip (flips taken against arms sent, INJECT reads while a take and a new arm cross)
   * - ``read_engine``
     - read engine
     - per-stream order and exactly-once delivery under out-of-order, interleaved responses, 4 KB splitting, a stalled decoder stream not blocking others, a lone leaf using 31 slots, SLVERR on the last beat of one burst with 31 others outstanding, aborts in mid-traffic with another job reading, ECC injection, a corrected line reported to the sequencer with its job (a front end line with the same tag not), a corrected front end line marked for the front end alone and a poisoned one not marked (``frontend_corrected``), reset in mid-traffic, no slot leaked, the rate at 200-cycle latency, a flipped bit in the data, the bus error flag or either ID copy of a beat entry, which poisons exactly the line of that beat with one parity event and no bus fault (``beat_parity_*``), and the soft reset hold with commands part issued and waiting on several streams and ARREADY high or low: no command taken and no read address first presented after ARREADY has been high in four cycles since the hold, the lines not yet picked given up as a suffix of each stream, the rest delivered, every burst on the bus keeping its job busy, the aborted jobs reported drained, the front end's drained report rising no earlier than its last line, and reads again after the reset (``hold*``)
   * - ``page_decoder``
     - page decoder
     - every width from 1 to 64, signed and unsigned, null bitmaps, two key columns and a row identifier column, implicit row identifiers, record input with and without a null array, multi-page columns, every page error, bus errors and poisoned lines, a bit flipped in mid-job in a line buffer prefetch slot, an unpacker line window and the zipper's key store (ECC_ERROR with the line, the page or 0, one parity event with the store's FIFO number, no damaged row out, and a clean job after it), and bitmap buffer scrubbing (every flipped bitmap line found once, written back and not found again, then jobs with a scrub request every cycle)
   * - ``hash_unit``
     - hash unit
     - the hash against a testbench implementation written from the specification, uniformity of the table fields within one partition, and a flipped row bit or parity bit of a waiting skid entry, which leaves poisoned with one parity event while the beats around it and the next jobs are clean (``parity_*``)
   * - ``filter_unit``
     - filter unit
     - FILTER against a model of its rules, with and without key 1, nulls and the bitmap, stalls, empty inputs, poisoned rows, aborts and page errors, the rates at a half and a quarter selected, and a flipped data or parity bit of an item in the record or null buffer, which fails the job with ECC_ERROR and one parity event of that buffer before clean jobs (``parity_*``)
   * - ``hash_table``
     - hash table
     - BUILD and PROBE inner, semi and anti against a list of build rows, one and two keys, nulls, long duplicate chains, equal keys in one beat, output backpressure, capacity fill and one more key, fill at the first overflow, double-bit errors, clear time, abort and reset in mid-traffic, the probe rate, exactly 2,048 duplicates of one key in a bank and one more, scrub passes over single-bit and double-bit errors in buckets and chunks, a flipped retirement word corrected by the probe and then once by the scrubber, eight flipped retirement words and several corrected retirement reads in one cycle, both bucket halves and a chunk of one bank read with corrected errors in one cycle, every one of which is counted with the lowest bank's left half logged, joins and the probe rate with scrub requests running, a decoder error beat that leaves the report to the decoder, and a poisoned beat in the middle of a BUILD or PROBE, which fails it with ECC_ERROR and ERROR_ADDRESS 0 with no event of the table's own and no row of that beat or behind it in the output, followed by a clean job (``input_poison*``)
   * - ``frontend``, ``sequencer``
     - job front end and sequencer
     - ring and chain modes, weighted round-robin, rings of 1 to 3 descriptors and looped chains, wrap onto a descriptor software owns, doorbell races, bus errors on descriptor reads and status writes, ring reset with traffic outstanding, soft reset, quiesce, table ownership, flipped bits in the read and status queues charged to their own job or ring, a flipped corrected mark in a prefetch slot stopping its ring with the other rings going on and the ring running again after its reset (``slot_parity``), a flipped parameter block line failing its own job with the line's address (``param_parity``) and a flipped running job's status word written as its failure (``status_word_parity``), each with one event naming its FIFO, a flip armed through the injection port landing on the first descriptor read, double flips armed through the port finding nothing and every job of the ring completing (``inject_double``), JOBS_DONE counting a status write that lands after its ring reset, and the sequencer's checks, table states, error paths (with the ERROR_ADDRESS of each) and hand-off of unit jobs, and FLAGS bit 2 from a unit job's decoder report, a corrected reassembly buffer line of the job and a corrected saved BUILD record (the next internal job alone). A corrected descriptor line or parameter block line sets FLAGS bit 2 of its own job alone, in the dispatched job and its written status, through a two-deep prefetch and in chain mode, and a corrected line of a descriptor that is not owned or is dropped by a ring reset marks no job (``frontend.corrected``, and ``corrected_random_s1`` and ``_s2`` with lines corrected at random among aborts, ring resets and quiesce). The sequencer reports the flag that the front end dispatched with the job, and not for the job after it (``sequencer.front_corrected``). An MSI line held by the interrupt controller keeps its ring's RESET_BUSY set after the ring's reset until the line is gone, and holds no other ring (``frontend.reset_irq_busy``). Under the read engine's soft reset hold, with a command offered at the pulse never taken and the newest read losing some or all of its lines to come, the front end reaches its pulse once the other lines are in, dispatches nothing read before it and runs every ring from BASE again (``frontend.soft_reset_hold``)
   * - ``registers``, ``irq``
     - registers and interrupts
     - reset values and access types, SLVERR on unmapped addresses, strobes, no ready in reset and the first cycle after, ring writes ignored while the ring's RESET_BUSY is set and accepted during a soft reset, which leaves RESET_BUSY clear (``soft_ring_writes``), one IRQ_STATUS write pulse for every committed write of the register whatever its data and strobes (``irq_write``), SOFT_ANSWERED rising in the cycle after the SOFT_RESET write's handshake with BREADY 0, 1 and 5 cycles late and falling a cycle after the hold (``soft_answered``), coalescing count and watchdog, set winning over clear, an MSI after every IRQ_STATUS write that leaves an unmasked flag set, writes of 0 and of a clear flag included, and none after one that leaves none (``irq_write_msi``, with every MSI of every run checked against a model of the requests), events from three cycles before to two cycles after a ring reset leaving no flag, interrupt or MSI after it, the count, watchdog, MSI in flight and MSI line cleared by a soft reset that keeps the flags, events and unmarked MSI error responses in its hold setting flags and sending no MSI in the hold or after it while a marked response sets none (``soft_hold_events``, ``soft_hold_msi_ack``), no watchdog expiry in the hold (``soft_hold_watchdog``), an MSI line held for the write engine dropped when its ring's reset lands 0 to 10 cycles into the hold, with ready rising in the reset cycle or later, another ring's MSI sent in its place and a later MSI of the ring sent again (``ring_reset_held``, and ``random_held_1`` and ``random_held_2`` with 15% ready and random resets), the error response of an MSI taken before its ring's reset, 0 to 20 cycles after it, raising no flag and no MSI while the same response without a reset, or with another ring's reset, does (``ring_reset_bad_ack``), and each interrupt output following its flags a cycle later
   * - ``write_engine``
     - write engine
     - stream packing against an expected memory image, 4 KB splitting, capacity overflow writing nothing outside the buffer, line writes with strobes, abort with bursts issued, settle after every response, status not blocked behind data, flipped bits in each queue failing exactly the owning job or ring (and every job for a tag whose copies are both damaged), bursts and lines with a damaged address or length dropped with nothing written outside the buffers and the stream buffers still in step for a clean job after them, W path entries of status and MSI lines, an uncorrectable line buffer word failing its burst's job alone, a poisoned beat at a stream port failing its job alone with none of its bytes written and the FIFO number of its stream logged, a corrected line buffer read setting the job's corrected flag, a flip armed through the injection port taken by the next status queue entry, the soft reset hold in mid-traffic, status and MSI lines taken during the hold answered as failed and never issued while those taken before it are issued with every strobe off (``soft_hold_lines``), the late mark on the ack of every status and MSI B taken from the cycle in which the soft reset's answer reaches the engine and of every line dropped in the hold, checked on every ack of every run and around that cycle (``soft_late``), and the rate
   * - ``sort_core``
     - bitonic network and merge tree of the sort unit
     - groups of 1 to 16 records, random, presorted, reversed and all-equal runs, null keys and all-ones keys at run ends, one leaf holding every record, empty runs, flush in mid-merge, every record out exactly once against a queue sort, the rate of the network and the tree (one leaf, 16 random leaves, all equal), a reversed run or a lowered record at one leaf raising the order error and a clean merge after the flush, no order or parity error on any other run, and single and double flips injected into the node banks (a single flip found once by the node that took it, a double flip not found)
   * - ``sort_unit``
     - sort unit, with behavioral decoder, read and write engines
     - SORT of 0 to 65,537 rows, one and two keys, record and page input, nulls with the null array, equal, presorted and reverse keys, scratch one byte short, abort in a merge pass, run buffer injections, decoder poison, SMJ inner, semi and anti with rewinds of large build groups, the re-reads of a build group larger than 32 KB with build rows after it (lines per re-read and pairs per cycle), re-reads of groups of 2,144 to 2,530 records among keys within 500 of their own, which start and end part-way through a line, with reads answered 2 to 8 cycles after their command, an SMJ whose sorted side A or side B is damaged before its join pass ending with SORT_ORDER and a clean SMJ after it, a flip injected into the join's group buffer setting CORRECTED, one bit flipped in the middle of a SORT in a leaf drain's run queue, in the bitonic network's group size queue (its stored parity) and output queue, and in the record input hold (the stored parity of a record) each failing the job with ECC_ERROR, ERROR_ADDRESS 0 and one MEMORY 5 parity event with the queue's FIFO number, followed by a clean SORT, and the merge-pass rate over two and three passes on random, presorted, reverse-sorted, equal and 16-value keys at 200-cycle latency and on random and presorted keys at 900 cycles, with the read scheduler and chunk pool assertions of the unit's checker on
   * - ``sort_join``
     - merge-join stage
     - inner, semi and anti joins against nested loops, duplicates, empty sides, nulls, two keys, all keys equal with 8,192 rows a side and no rewind, build groups larger than the buffer, poison, flush, a flipped group buffer word corrected by each replay, each correction reported for FLAGS, and then once by the scrubber, a record out of order on either side raising the order error (and no order error on sorted sides, re-reads included), and a flip forced on an entry of either side's beat queue or record window or of the result queue in the middle of an inner, semi or anti pass, which must fail the pass with poison and one parity event of that queue (MEMORY 5, FIFO 32 to 36), let out only correct bytes and leave a clean pass after the flush
   * - ``partitioner``
     - partitioner, with behavioral decoder and write engine
     - every fan-out, radix shifts, empty partitions, one partition holding every row, nulls, outputs exactly at capacity and one byte short, zero rows, poison, ECC injection, a flipped bit in the null staging, the output line and its skid (the job fails with ECC_ERROR and the FIFO number logged, no damaged byte is written, and the next job is right), abort in mid-scatter, random jobs with stalls, and the scatter rate at fan-out 16 and 256
   * - ``model_selftest``
     - reference model
     - hash vectors, CRC32C check values, normalization, page layout, a BUILD and PROBE worked by hand, the table rules, three keys sharing one bank's overflow chunks up to the last one worked by hand, random joins against a nested loop, recovery against a nested loop put in sub-partition order, and the sort-merge fallback against an answer written out from the specification

Top-level testbench
-------------------

The top-level testbench (``dv/top``) drives ``rh_qae`` through its AXI4-Lite port and serves the manager port from an AXI4 memory model with a 200-cycle default latency, random backpressure on every channel, out-of-order responses across IDs, SLVERR or DECERR injected on chosen beats, and a chosen write response held back until the test releases it. The host memory lives in the C reference model, which both the memory model and the executor use. Monitors fail a run when a status write is issued while a data write of that job has no response, when the engine writes a descriptor it did not read as owned after its last posting, or once more per posting, when any write falls outside the job's buffers, its status area or an MSI address, and when an MSI comes before its status write's response. After a soft reset they follow the Reset section: from the cycle after the CONTROL write is answered, a data write address is accepted only if it was presented in that cycle, a status or MSI line may still be issued, and every W beat must have all strobes off except one that was presented in that cycle. Such a late status line counts as no completion, and a status response after the answer raises no flag. A ring may have one MSI address after the answer, and none if its MSI was outstanding at the port in that cycle. While anything is outstanding, a read address first presented after ARREADY has been high in four cycles since the answer fails. A second instance of the write monitor on bench-driven channels (``monitor_soft_reset``) shows that these rules pass what was presented in the answer cycle and strobe-free lines, and fail a new data address, a beat with one strobe on and a late status line with its strobes on. Each completed job is predicted by the model and compared byte for byte.

When a run ends, the testbench also checks the output of every SORT and PARTITION that completed with SUCCESS and had not been checked yet: every input row must leave exactly once, and a SORT's records must be in the specified order. This covers the SORTs of the RAS runs, whose tests complete their jobs without the per-opcode checks.

.. list-table:: Top-level runs
   :header-rows: 1

   * - Run
     - What it checks
   * - ``registers``
     - reset values, access types and SLVERR on unmapped addresses at the top
   * - ``unsupported_opcodes``
     - CAPABILITIES lists every opcode of the release and none of them completes with UNSUPPORTED, while a BUILD without NEW on a table marked for recovery does
   * - ``build_probe_inner``, ``build_probe_semi``, ``build_probe_anti``
     - BUILD then PROBE for each join type, one and two keys, widths 8, 16, 17, 32 and 64, signed and unsigned, nulls on both sides, implicit row identifiers, record input with and without a null array
   * - ``heavy_duplicates``
     - chains of hundreds of duplicates, probe order and build order
   * - ``duplicates_several_keys``
     - three keys of one bank take every overflow chunk with 2,041 duplicates stored (one key with 4 duplicates holds an empty chunk), two of them then fill their open chunks and close their chains, a new key still takes a way, the three joins over every key of the bank, then a duplicate past a closed chain and a first duplicate with no chunk left each overflow
   * - ``multi_ring``
     - eight rings with BUILD and PROBE pairs, unequal weights, ring and chain modes, 70% backpressure
   * - ``wrr_weights``
     - job counts per round from the completion order
   * - ``small_rings``
     - rings of 1, 2 and 3 descriptors, a looped chain and a self-linked chain, no job run twice
   * - ``wrap_not_owned``
     - a ring wraps onto a descriptor that software still owns, stalls with FETCH_STALLED, and runs it after posting and a doorbell
   * - ``doorbell_race``
     - a doorbell written while a not-owned descriptor read is in flight
   * - ``last_job_other_busy``
     - the last job of a batch on one ring while another ring is busy
   * - ``slverr_last_beat``
     - SLVERR on the last beat of a BUILD input burst while 31 other reads are outstanding; the job fails with BUS_ERROR and the line's address, the seven other rings complete with every row checked, and the cycles from the last read response to the status write are measured
   * - ``slverr_last_beat_8``
     - the same with the fault at 8 reads outstanding
   * - ``decerr_read``, ``bresp_error``, ``param_read_error``
     - DECERR on a data read, SLVERR on a data write response, SLVERR on a parameter block read
   * - ``desc_read_error``, ``status_write_error``
     - a bus error on a descriptor read or a status write stops that ring only; a stopped ring that held the table releases it
   * - ``page_errors``
     - CRC mismatch, bad magic, bad length and columns of one side with different row counts
   * - ``build_fail_then_probe``
     - a BUILD failed mid-way by a CRC error and one by SLVERR, each followed by a PROBE that must fail with TABLE_ERROR
   * - ``ecc_double_bit``
     - a double-bit error injected into the buckets fails the PROBE with ECC_ERROR, and a single-bit error is corrected with FLAGS bit 2, with the RAS log, counters and interrupt checked
   * - ``scrub_corrects_bucket``
     - a single-bit flip in a bucket half found by the scrubber at INTERVAL 0: RAS_CORRECTED 1, the log (KIND, UNIT, MEMORY and the bank, half and row address), the interrupt, no new finding on three more passes, and PROBEs that return the right rows with FLAGS bit 2 clear
   * - ``scrub_leaves_uncorrectable``
     - a double-bit flip in a bucket half counted again on every pass with LOG_OVERRUN, a PROBE of the other banks running meanwhile succeeds, the table stays valid until the PROBE that reads the word fails with ECC_ERROR (DETAIL 5, ERROR_ADDRESS of MEMORY and log address), after which the table is invalid
   * - ``scrub_under_traffic``
     - the probe-rate run with the scrubber at INTERVAL 0 through the BUILD and the PROBE: the rate against 3.2, the results and no RAS finding, then joins of long duplicate chains for the three join types with the scrubber still on
   * - ``scrub_control_register``
     - SCRUB_CONTROL reset value, fields, byte strobes, no finding with ENABLE clear, the pass time at INTERVAL 0, 3 and 12 from two findings of one uncorrectable word (512 x (INTERVAL + 1) cycles, within 32), findings stop when ENABLE clears, the value kept over a soft reset and cleared by rst_n
   * - ``descriptor_poison``
     - a double-bit flip armed on the reassembly buffer while only a parameter block read is in flight: the job fails with ECC_ERROR, DETAIL 0 and ERROR_ADDRESS of the poisoned line, the ring does not stop and runs its next job, RAS_UNCORRECTED is 1 with KIND 2, UNIT 1 and MEMORY 0 logged, and joins, SORTs and an SMJ on three other rings complete
   * - ``descriptor_line_poison``
     - a double-bit flip on the one descriptor line of a ring stops that ring as a descriptor read error would (STOPPED, ERROR flag, ERROR_ADDR, no status written), another ring completes a join, and a ring reset lets the ring run again
   * - ``table_capacity``
     - a BUILD of 65,536 keys chosen to fill every way of every bucket, probed back, then one more key overflowing, then a PROBE on the marked table
   * - ``half_fill_1`` to ``half_fill_3``
     - uniform random builds to half fill on three seeds with no overflow, and the fill at the first overflow of one long build
   * - ``probe_rate``
     - probes per cycle on uniform random 64-bit keys at half fill, with a row identifier column and 200-cycle latency
   * - ``reset_rst_n``, ``reset_soft``, ``reset_ring``, ``reset_ring_prefetch``
     - each reset in mid-traffic: no status or MSI for aborted jobs, the busy bits, register writes ignored while a ring is reset-busy, ENABLE cleared by a ring reset, a reset with only a descriptor read in flight, and restart
   * - ``interrupts``
     - IOC, coalescing count and watchdog, masks, the MSI after its status write, the MSI sent again after a clear that leaves a flag set, and a set meeting a clear in the same cycle
   * - ``partition_fanouts``, ``partition_inputs``, ``partition_capacity``, ``partition_rules``
     - PARTITION at every fan-out and several radix shifts, empty partitions, one partition holding every row, pages and records, one and two keys, nulls with OUTPUT_NULLS, outputs 0, 1 and 2 at capacity and one byte short, and the DESC_ERROR rules, each row checked out exactly once on output 0
   * - ``partition_capacity_narrow``
     - 8-bit and 32-bit key pages with implicit row identifiers, which write 16 and 4 times their input bytes, at exact output size and with output 0 one record short or outputs 1 and 2 one byte short, nothing written then
   * - ``partition_numpy``
     - PARTITION outputs dumped and cross-checked by ``dv/scripts/partition_check.py`` with NumPy (stable argsort on the partition index from the script's own hash, offsets from bincount and cumsum)
   * - ``partition_rate_16``, ``partition_rate_256``
     - scatter records per cycle from the AXI write traffic at fan-out 16 and 256
   * - ``partition_errors``, ``filter_errors``
     - bus errors, abort and ring reset in mid-PARTITION and mid-FILTER, each followed by a clean job on the same ring
   * - ``filter_predicates``, ``filter_outputs``
     - every predicate OP on key 0, key 1 and the filter column, signed and unsigned, set predicates of 0, 1 and 16 values, up to four predicates, nulls, the bitmap on and off, OUTPUT_NULLS, pages and records, DESC_ERROR rules and OVERFLOW
   * - ``filter_rate``
     - rows per cycle in on one 64-bit key page column selecting about half
   * - ``filter_rate_quarter``
     - the same column selecting about a quarter, so the output (two 16-byte records and one bitmap byte per 64-byte beat in) stays under the write port's 64 bytes per cycle; the input bytes per cycle over the column's own read beats against 64
   * - ``filter_nulls``
     - predicates that would hold on the value 0 (a range from 0, EQUAL 0, UNEQUAL 2 and a set holding 0) on key 0, key 1 and the filter column, with zeros and nulls in every column, from pages and from records with null arrays
   * - ``sort_*``, ``smj_*``
     - SORT of 0 to 257 records and of one, two and three merge passes, widths 8 to 64, nulls and all-ones keys at run ends, equal, presorted and reversed keys, the last leaf holding the remaining records, buffers at size and one byte short, bus errors, abort and resets in mid-pass, the NumPy cross-check of sort outputs (``dv/scripts/sort_check.py``), the merge-pass rate, and SMJ inner, semi and anti joins with the all-keys-equal bound (the inner join on half the rows of the semi and anti joins, because its output grows with their product)
   * - ``sort_merge_two_random``, ``sort_merge_two_presorted``, ``sort_merge_two_reverse``, ``sort_merge_two_equal``, ``sort_merge_two_few``
     - the last merge pass of a two-pass SORT of 16,384 records (64 runs of 256, so each leaf of the first pass takes four runs) with one 64-bit key, a null array with about one row in 64 null, and OUTPUT_NULLS, on random, presorted, reverse-sorted, all-equal and 16-value keys, at 200-cycle latency with no backpressure. The rate is the pass's records over the cycles from its first read of scratch (the first read burst into scratch accepted at or after the last write burst into scratch) to the last write beat into output 0 or output 2, and it is checked against 3.6 records per cycle. Every record line of scratch must be read inside that window, or the window cannot be taken and the run fails. The job's cycles (from the first read of its parameter block to its status write) and the rate over the output 0 lines alone are printed beside it. The output is checked against the model, by the testbench's exactly-once and order check and by the NumPy cross-check
   * - ``sort_merge_three_random``, ``sort_merge_three_presorted``, ``sort_merge_three_reverse``, ``sort_merge_three_equal``, ``sort_merge_three_few``
     - the same for a three-pass SORT of 69,632 records, whose first pass gives each leaf 17 runs and whose last pass merges a run of 65,536 records with one of 4,096
   * - ``sort_merge_far_random``, ``sort_merge_far_presorted``
     - the two-pass random and presorted runs at 900 cycles of read latency (1.5 us at 600 MHz)
   * - ``smj_group_reread``
     - an inner SMJ whose build group of one key holds 2,600 records (41,600 bytes, above the 32 KB on-chip buffer) between smaller and larger keys, with four probe rows of that key. Besides the model's check of the output, the memory model's burst log is read: the group is found in the part of scratch that holds the sorted build side, each re-read must read every line of the group and at most one 2 KB burst (32 lines) outside it before it jumps back, and there may be no more re-reads than probe rows of the key. Pairs per cycle over the join pass are printed
   * - ``smj_rate_presorted``
     - an inner SMJ of two presorted sides of 16,384 records with 12,288 pairs. Records and pairs per cycle over the join pass (from the first scratch read after the last scratch write to the last output burst) are printed and not checked, because the specification sets no target for them
   * - ``smj_group_large``
     - an inner SMJ whose build group of key 0 holds 33,000 records (528,000 bytes, above the 512 KB run buffer), with 120 null keys (also stored as 0) in the block that holds the group's head and 400 rows of larger keys after it. Three probe rows have key 0, two have a null key and 200 have the larger keys. The output is checked against the model in SMJ order, and the burst log is read as in ``smj_group_reread``: each re-read that jumps back must read every line of the group and at most four lines outside the group's records besides one null flag line per block of 256 records that it touches, and there may be no more re-reads than probe rows of the key
   * - ``sort_order_runs``, ``sort_order_merge``, ``smj_order``, ``sort_order_runs_high``, ``sort_order_merge_high``
     - the memory model damages one line of a run after the engine wrote it and before a later pass reads it back (at the read burst's acceptance, so before its data return): two records of a run formation line of a SORT of 5,000 records swapped before the first of its two merge passes, the key of a record of the first merge pass's output set to 0 before the second, and the key of a record of an SMJ's merged build side set to 0 before its join pass. The two ``_high`` runs set the key of a record of the same lines as ``sort_order_runs`` and ``sort_order_merge`` to all ones instead, so that the record is above those after it. The line is the first one after a count of lines holding four records of the side in strictly ascending key order. The job must complete with SORT_ORDER, DETAIL 7 and ERROR_ADDRESS 0 with ring 0's ERROR flag raised, and a FILTER, a BUILD and PROBE and a PARTITION on rings 1 to 3 must complete against the model with their ERROR flags clear. A job that locks up ends the run at the cycle watchdog
   * - ``merge_tree_parity_single``, ``merge_tree_parity_double``
     - INJECT with MEMORY 12 (merge tree record banks and queues) armed while the engine is idle and read back armed, then taken by a SORT of 5,000 records while a FILTER runs on ring 1. With SINGLE the SORT fails with ECC_ERROR, DETAIL 7 and ERROR_ADDRESS 0, RAS_STATUS logs KIND 3, UNIT 7 and MEMORY 12 with a merge node (0 to 14) as the log address, RAS_UNCORRECTED is 1 and ring 0's ERROR flag is raised. With DOUBLE the SORT succeeds, nothing is logged or counted, and output 0 may differ from the model only in one record by at most the two flipped bits. INJECT must read disarmed after both, and the FILTER completes against the model
   * - ``merge_jitter``
     - two-pass SORTs on two rings with a read latency that moves from burst to burst, responses reordered and interleaved across IDs, and the write channel stalling at random, each job checked against the model (records, null array, status word and code) and by the order and completeness check
   * - ``merge_leaf_ends``
     - SORTs whose last leaf holds 1, 16, 17, 144 or 145 records, 16 leaves ending together, and a two-pass SORT of the same shape, checked as above
   * - ``merge_abort_sweep``, ``merge_reset_sweep``
     - an ABORT, or a ring RESET, at 7 points of a merge pass from the first leaf request to the output tail, each followed by a clean SORT on the same ring that must match the model, while a FILTER on ring 1 completes against it
   * - ``merge_smj_groups``
     - inner SMJs whose build groups exceed the 2,048-row group buffer, two of them with adjacent keys, re-read for two or three probe rows each under a moving read latency, checked against the model
   * - ``mix_random_1`` to ``mix_random_3``, ``mix_fault_isolation``
     - every opcode on all eight rings with backpressure, reordering, bus errors, injections, aborts, ring resets, a soft reset and quiesce against the model and the monitors, and a faulted ring reporting within 2,000 cycles while the others complete. Each phase of a random run posts one job or join on about half of the rings, and the kinds that a ring has not run by the end are posted to it then
   * - ``mix_reset_rst_n``, ``mix_reset_soft``, ``mix_reset_ring``
     - each reset alone in mid-traffic followed by a register access in the first cycle after it ends
   * - ``reset_first_cycle_rst_n``, ``reset_first_cycle_soft``, ``reset_first_cycle_ring``
     - the same resets under FILTER, PARTITION, BUILD and PROBE traffic only (``+kinds=b``), with the ring reset taken in a long FILTER. After ``rst_n`` a read and a write are presented in the first cycle after release. After a soft or ring reset the busy bit is read back to back, and stamped register writes run beside the polls, so the first access lands in the cycle after the read that saw the bit clear
   * - ``mix_fault_isolation_no_sort``
     - the fault isolation run with PARTITION, joins and FILTER in place of SORT and SMJ on the seven other rings
   * - ``recovery_inner``, ``recovery_semi``, ``recovery_anti``
     - a PROBE on a table marked for recovery after a bucket overflow spread over two BUILDs, from pages and from records with null arrays, and after duplicates of three key pairs overflowing one bank; FLAGS, ROWS_IN, ROWS_OUT and every output byte in the specified order against the model, and the table still marked afterwards
   * - ``recovery_depth2``, ``recovery_depth3``
     - 530 keys of one bank with two copies each that share their sub-partition path down to depth 1 or 2 and spread at the next depth. Each key's first duplicate takes an overflow chunk of its own, so together they need more than the bank's 512 chunks and one sub-partition per level splits again; the model confirms the depth reached. Two keys of 1,100 and 1,000 copies, used before, reached the same depths with about 100,000 cycles per recovering PROBE. Every sub-partition with probe rows is built and probed, so the other probe keys are kept near the heavy keys' path: each either follows it or leaves it for a sub-partition whose index is one above or below, and each level joins two or three sub-partitions besides the one that splits again
   * - ``recovery_smj_fallback``
     - 2,100 build rows of one all-ones key overflow at every depth and fall back to sort-merge at depth 3, with SMJ_FALLBACK, descending row identifiers on both sides and null probe keys, for the three joins
   * - ``recovery_smj_fallback_semi``, ``recovery_smj_fallback_anti``
     - one random key 2,100 times among other keys and nulls, probed from records with a null array and descending row identifiers, one join type per run
   * - ``recovery_smj_fallback_partial``
     - four keys of one bank that part at depths 1, 2 and 3, so only one of two depth-3 sub-partitions with probe rows falls back to sort-merge and the other is joined through the table, for inner and anti joins
   * - ``recovery_eight_builds``
     - eight BUILDs since NEW with pages, records, null bitmaps and null arrays, the eighth overflowing, read again by two recovering PROBEs whose keys are near one depth-1 sub-partition (as in ``recovery_depth2``); then eight BUILDs that fit and a ninth that fails with TABLE_ERROR and leaves the table invalid until RELEASE
   * - ``recovery_capacity``
     - 65,536 keys that fill every way, probed directly, then the same keys and one more probed through recovery
   * - ``recovery_scratch``, ``recovery_overflow``
     - scratch one byte under 8 x (B + P) x (record size + 1) + 16,384 fails with SCRATCH and DETAIL 9 (record and page probe input), exactly enough passes, output 0 one record short fails with OVERFLOW, and each failure leaves the table invalid. The scratch runs' probe keys are near one depth-1 sub-partition (as in ``recovery_depth2``)
   * - ``recovery_twice``
     - a recovered table stays marked, so the next PROBE recovers again, until RELEASE, with probe keys near one depth-1 sub-partition (as in ``recovery_depth2``)
   * - ``recovery_bus_error``, ``recovery_abort``, ``recovery_reset_ring``
     - SLVERR on the scratch reads, ABORT and a ring reset in mid-recovery, the table state after each, and a clean job after
   * - ``contain3_corrected_descriptor``, ``contain3_corrected_parameter_block``
     - a single flip on the reassembly buffer (MEMORY 0) taken by a job's descriptor line (INJECT written while the engine is idle, then the doorbell) or by the first line of its parameter block (INJECT written once the block's read is the only read outstanding, its response held until the INJECT answer), with reads answered in order after 80 cycles, write responses after 20 and ring 0 of two descriptors. The first line returned after the INJECT answer must be the aimed line. Six jobs per run, FILTERs from pages, SORTs from records with a null array and BUILDs with NEW of 20 to 200 rows in turn, must each match the model and succeed with FLAGS 0x04 alone, with INJECT disarmed, RAS_CORRECTED 1, RAS_UNCORRECTED 0 and KIND 1, UNIT 1 and MEMORY 0 logged without LOG_OVERRUN. The FILTER posted behind each must have FLAGS 0 and leave RAS_CORRECTED at 1
   * - ``contain3_abort_first_read``
     - ABORT of ring 1 answered at every cycle from 24 before to 4 after the first data read address of a FILTER of 100 rows from a record stream, found from a trial without ABORT, with reads answered in order after 12 cycles, write responses after 10 and rings 1 and 2 of four descriptors, so that the slots wrap. Each FILTER reports exactly one status and raises its own flag. It must report ABORTED when the ABORT was answered after the cycle in which its first data read address was presented, and may report SUCCESS otherwise. A FILTER of 20 rows on ring 2 after each trial must match the model
   * - ``contain3_abort_reset_stress_1``, ``contain3_abort_reset_stress_2``
     - 40 events 50 to 900 cycles apart on four rings, each an ABORT of a ring with jobs pending or a ring reset, while ring 0 runs joins and FILTERs and rings 1 to 3 (ring 3 in chain mode) run FILTERs, SORTs and PARTITIONs of a few hundred rows, with reads after 30 to 60 cycles and writes after 10 to 30, reordered, at 90% readiness. A job may report ABORTED only if it was one of its ring's first two jobs without a status response when an ABORT was answered, and must report it if it had issued a data read before the answer and had a data write response after it. After a ring reset, a status may come only from a job whose data writes all had their responses at the answer, and the ring's other jobs are taken back once RESET_BUSY clears, before the ring is set up again. Every other job must match the model, the engine must not hang, and every ring must then run a FILTER that succeeds
   * - ``recovery_signed_bucket``
     - one BUILD with KEY0_SIGNED from 32-bit pages with null bitmaps marks the table through seventeen keys of one bucket pair, among 120 values from -48 to 47 and the 16-bit extremes. One inner PROBE of 16-bit signed pages with nulls, values on both sides of zero, then recovers with no job on another ring. FLAGS, depth 1, every output record and the table state are checked against the model, and the run refuses a probe side that would join the same read as unsigned. With mutant M50 selected, the PROBE writes no record where the model gives 119 (ROWS_OUT 0x77), so the run kills M50 in about 12 CPU-s (25,000 cycles) where ``recovery_signed_keys`` takes about 240
   * - ``reset_msi_held``
     - every ring with MSI_ENABLE, IRQ_MASK 0x1, its own MSI address and data and a completed FILTER with IOC. With AWREADY held low, an IRQ_STATUS write to each ring in turn asks for one more MSI, and rings 7 to 3 and then 2 are reset, each once the ring before has read RESET_BUSY clear, before AWREADY rises. No write of a ring may be presented after its RESET_BUSY reads clear until it is enabled again, a ring that was not reset sends its MSI once with its data and one word's strobes, every RESET_BUSY clears, and a reset ring's next job with IOC sends its MSI again
   * - ``reset_msi_held_sweep``
     - 32 trials of the same checks, each ring reset once in every timing (before the requests, while they wait behind AWREADY low for 200, 500 or 1,200 cycles, 0 to 3 cycles after AWREADY rises and 5 to 64 cycles later), with none, one or two IRQ_STATUS writes per ring in random order. MSIs are counted against requests with merging, one in flight per ring, and a reset ring may send at most the MSI the engine had taken. The run gives back the monitor's count of MSI causes after each MSI (Known issues)
   * - ``reset_hold_status``, ``reset_hold_data``, ``reset_hold_mixed``, ``reset_hold_msi``
     - ring resets around a status line held on the port (16 cycles before to 3 after) and behind another ring's held line, in the middle of a FILTER or PARTITION output under AWREADY low, WREADY low, B held, their mixes and 15% readiness, 30 random resets on four rings with MSIs and coalescing, and four status responses released together with AWREADY low followed by a reset 0 to 5 cycles later. A ring's writes must all have their responses before its RESET_BUSY reads clear, none may be presented after that until ENABLE, a status presented meanwhile must come from a job with no data write accepted or answered after the answer, RESET_BUSY must clear within 4,000 cycles of the port's release (20,000 in the mixed run), and the other rings' jobs must match the model
   * - ``splice_reset_prepare``, ``splice_reset_issue``, ``splice_reset_check``, ``splice_abort_prepare``, ``splice_abort_issue``, ``splice_abort_check``, ``splice_copy_reset_prepare``, ``splice_copy_abort_issue``, ``splice_copy_reset_check``
     - a ring RESET or ABORT reaching the recovery controller in the cycle it prepares an internal job, the cycle it hands it over or the cycle after, for a sub-partition PROBE and for the copy of a saved BUILD, timed from the controller's state by hierarchical reference. The abort must land in the aimed cycle with a splice tail held, both write stream skids must be empty once the recovery is idle, and a FILTER on ring 1 writing both streams must match the model
   * - ``soft_reset_lines``
     - four rings' MSIs and four rings' status lines (DESC_ERROR) held behind AWREADY low, then SOFT_RESET and AWREADY released, in both orders. After the answer each kind may have at most the lines of the write engine's queue and its stage plus the one presented in the answer cycle, every W beat has its strobes off, no byte of memory changes, SOFT_RESET_BUSY clears, and jobs after it match the model
   * - ``soft_reset_lines_sweep``
     - the soft reset swept across a FILTER's status response and its MSI and across IRQ_STATUS writes that ask for an MSI, with AWREADY low for varying spans, the same checks, and IRQ_STATUS read against the flags the specification keeps
   * - ``soft_reset_flag_edge``
     - a FILTER with IOC on ring 0 and one on ring 1, reads answered after 12 cycles and write responses after 10. Ring 0's status response is held in the memory model and released to be taken at each cycle from 8 before the SOFT_RESET write's BVALID to 6 after its answer, with BREADY held low for 0, 1, 3 and 8 cycles after BVALID, and then as SLVERR with BREADY low for 1 and 3. Each trial is classed by the measured cycles of both handshakes. Once SOFT_RESET_BUSY reads clear, IRQ_STATUS must hold the flag of a response taken before the answer (COMPLETION, or ERROR for SLVERR) and no flag of one taken after it, and may hold either for one taken in the answer cycle. The run fails unless some OKAY response came before BVALID, some between BVALID and the answer and some after the answer. Ring 0 then runs a FILTER that must match the model and raise COMPLETION
   * - ``soft_reset_reads``
     - 30 trials of a soft reset with descriptor and parameter block reads pending or about to be requested and ARREADY throttled: no read may be first presented after ARREADY has been high in four cycles since the answer
   * - ``soft_reset_ring_writes``
     - a W1C of ERROR on a ring that holds ERROR from a FILTER failing with DESC_ERROR, and writes of IRQ_MASK and COALESCE on another ring, each answered at every offset from 2 to 14 cycles after the SOFT_RESET answer, with the engine idle and with a descriptor read held across the window (104 trials). The register port takes a write address at the earliest in the cycle in which the write before it is answered and answers two cycles later, so no write can be answered 1 cycle after the answer, and the two writes overlap on the port for the small offsets. Once SOFT_RESET_BUSY reads clear, ERROR must read clear and the written values must read back. As a control, the same IRQ_MASK and COALESCE writes answered 2 to 14 cycles after a ring's own RESET, with RESET_BUSY read set after them, must leave the old values
   * - ``soft_reset_read_sweep``
     - the reads of ``soft_reset_reads`` with ARREADY always high and SOFT_RESET answered at every offset from 2 to 60 cycles after the last doorbell answer (59 trials). No read may be first presented once ARREADY has been high in four cycles after the answer. Each trial records whether the front end's read command was valid and not taken in the answer cycle, read by hierarchical reference for coverage only, and the run fails if no trial reached it. Two rings run a clean FILTER after each trial
   * - ``irq_status_write_msi``
     - an IRQ_STATUS write of 0 and one that clears ERROR alone, each with COMPLETION set under the mask, must each send one MSI

Runs of the RAS, overflow chunk, fallback and filter additions
--------------------------------------------------------------

These runs were added for scrubbing and poison at the top, the rules of the overflow region, the sort-merge fallback and the filter. The results below are from the whole test command on a clean clone of this release (the CI rehearsal), except where a line says otherwise.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``model_selftest.selftest``, ``duplicates_several_keys``, ``filter_nulls``, ``partition_capacity_narrow``, ``recovery_eight_builds``
     - pass
   * - ``recovery_smj_fallback``, ``recovery_smj_fallback_semi``, ``recovery_smj_fallback_anti``, ``recovery_smj_fallback_partial``
     - pass
   * - ``filter_rate_quarter``
     - passed at 64.00 bytes per cycle in when it was added, and measures 63.65 in this release (Known issues)
   * - ``scrub_corrects_bucket``, ``scrub_control_register``, ``scrub_under_traffic``, ``scrub_leaves_uncorrectable``, ``descriptor_poison``, ``descriptor_line_poison``
     - not dispatched by the bench in the rehearsal after a merge slip, then run again on their own with ``ecc_double_bit`` and ``build_probe_inner``: ``scrub_corrects_bucket``, ``scrub_control_register``, ``scrub_under_traffic`` (3.52 probes per cycle while scrubbing) and ``descriptor_line_poison`` pass. ``scrub_leaves_uncorrectable`` and ``descriptor_poison`` failed on ERROR_ADDRESS only and pass since the sequencer reports the address of an ECC_ERROR, run on their own with ``ecc_double_bit``, which now checks that ERROR_ADDRESS names the bucket of its key

After the scrubbing and error address changes of the previous release (the scrub runs' forced flips, the ERROR_ADDRESS of ECC_ERROR jobs, scrubbing of the null bitmap buffers), the benches with a scrubbed memory were run again in full on their own, outside a CI rehearsal: ``common_ram``, ``ras``, ``sequencer``, ``page_decoder``, ``sort_join``, ``hash_table``, ``partitioner``, ``read_engine``, ``write_engine`` and ``sort_unit`` (179 runs pass, and ``sort_unit.rate_presorted`` fails as listed, at 3.40 records per cycle), and all 105 top-level runs (102 pass, and ``mix_random_3``, ``sort_rate_presorted`` and ``sort_rate_equal`` fail as listed, the last two at 2.87 records per cycle). The other unit benches have no scrubbed memory and were not run again.

The reset runs (``reset_first_cycle_*`` and ``mix_reset_*``) and the monitors of the mixed runs were read again against the specification: each reset is taken alone with reads and writes in flight, the first access after ``rst_n`` is presented in the first cycle after release and after a soft or ring reset in the cycle after the poll that reads the busy bit clear, and the monitors fail a run on a status write before its data writes' responses, a write to a descriptor not read as owned after its last posting, a data write outside the job's buffers, and a SORT or PARTITION row lost or repeated. No test defect was found in them. Their failures are the engine hangs listed below.

Merge-pass rate and SMJ runs
----------------------------

The rate of a SORT is that of its last merge pass, its records over the cycles from its first read of scratch to its last write beat into output 0 or output 2 (the window of the ``sort_merge_two_*`` row above), so the leaves' first latency and the tree's fill count. The job's cycles, from the first read of its parameter block to its status write, and the rate over the output 0 lines alone, as earlier releases measured it, are printed beside it. The SORT figures below are those of each run's own seed in the run of ``make rates`` on the final tree, with no backpressure, and every run is checked against 3.6 records per cycle. In every run the output matched the model, and every SORT output also passed the testbench's exactly-once and order check (and the NumPy cross-check in the ``sort_merge_*`` runs), so where a run fails, it fails on the figure alone. The SMJ figures are those of the CI rehearsal of the final tree.

.. list-table::
   :header-rows: 1

   * - Run
     - Latency
     - Last pass, records per cycle (cycles)
     - Over output lines
     - Job cycles
     - Result
   * - ``sort_merge_two_random``
     - 200
     - 3.201 (5,119)
     - 3.50
     - 16,922
     - fails
   * - ``sort_merge_two_presorted``
     - 200
     - 2.885 (5,679)
     - 3.34
     - 17,302
     - fails
   * - ``sort_merge_two_reverse``
     - 200
     - 2.767 (5,921)
     - 3.06
     - 17,829
     - fails
   * - ``sort_merge_two_equal``
     - 200
     - 2.897 (5,655)
     - 3.14
     - 17,468
     - fails
   * - ``sort_merge_two_few``
     - 200
     - 2.930 (5,592)
     - 3.22
     - 17,382
     - fails
   * - ``sort_merge_three_random``
     - 200
     - 3.542 (19,659)
     - 3.59
     - 79,898
     - fails
   * - ``sort_merge_three_presorted``
     - 200
     - 3.615 (19,260)
     - 3.74
     - 80,141
     - passes
   * - ``sort_merge_three_reverse``
     - 200
     - 3.535 (19,699)
     - 3.61
     - 82,329
     - fails
   * - ``sort_merge_three_equal``
     - 200
     - 3.632 (19,174)
     - 3.70
     - 79,736
     - passes
   * - ``sort_merge_three_few``
     - 200
     - 3.604 (19,319)
     - 3.66
     - 81,372
     - passes
   * - ``sort_merge_far_random``
     - 900
     - 1.867 (8,776)
     - 2.21
     - 32,562
     - fails
   * - ``sort_merge_far_presorted``
     - 900
     - 1.885 (8,690)
     - 2.22
     - 32,592
     - fails
   * - ``sort_rate_random``
     - 200
     - 3.226 (5,079)
     - 3.75
     - 16,582
     - fails
   * - ``sort_rate_presorted``
     - 200
     - 3.092 (5,299)
     - 3.57
     - 16,883
     - fails
   * - ``sort_rate_equal``
     - 200
     - 3.092 (5,299)
     - 3.57
     - 16,883
     - fails
   * - ``smj_group_reread``
     - 200
     - re-reads of 663 lines for a group of 661 lines (one line before it and two after), 0.84 pairs per cycle
     -
     -
     - passes (at most 32 lines outside the group)
   * - ``smj_group_large``
     - 200
     - two re-reads for three probe rows, the first of 8,381 lines with 2 outside the group's records, 0.99 pairs per cycle over the join pass (100,872 cycles)
     -
     -
     - passes
   * - ``smj_rate_presorted``
     - 200
     - 1.93 records and 0.72 pairs per cycle
     -
     -
     - passes (figures printed only)

``smj_rate_presorted`` writes the burst log of the job beside its run log (``.bursts.txt``), and so does ``smj_group_reread``. In the latter the sorted build side is stored in blocks of 64 record lines followed by one line of null flags, and the join reads a block's null line before its records. Each re-read starts at most two lines before the group's first record and stops after the line of the first record past the group.

Containment and coverage runs
-----------------------------

These runs check the containment rules of the Errors, Poison, Reset and Recovery sections of the interface specification, and reach the covergroup bins that no earlier run reached. Every job is checked against the model and the monitors. A forced failure (ABORTED or ECC_ERROR) is predicted through the model's poison rules, which give DETAIL and ERROR_ADDRESS from the memory, the finding unit and the line, page or log address. The model follows a double flip armed on the buckets to the bucket word that the next new key takes, so a PROBE or BUILD that reads the word is predicted with ECC_ERROR, DETAIL 5 and MEMORY 1 above the word's log address, and ``ecc_double_bit`` now uses that prediction. ``model_selftest.selftest`` checks the new rules by hand: a flip lost to the clear of NEW or to a duplicate, the word of a key's left bucket, the PROBE that reads it, the page of a value queue error, the line of a reassembly error, and a write engine FIFO error with ERROR_ADDRESS 0. The tagged queue entries of the write engine and the front end have hand-worked cases of their own: a status entry of either gives ECC_ERROR, FLAGS 0, ROWS_IN 0, ROWS_OUT 0 and ERROR_ADDRESS 0 with DETAIL 8 or 0, and a non-zero count, a set flag or the wrong DETAIL is caught. A data queue entry gives DETAIL 8 and ERROR_ADDRESS 0 with the counts open, and a parameter block read entry names the block's last line.

Each run was run once on this release's design, and ``model_selftest.selftest`` passes.

.. list-table::
   :header-rows: 1

   * - Run
     - What it checks
     - Result
   * - ``recovery_soft_reset``
     - a soft reset while a PROBE recovers, with SORT, SMJ, FILTER and PARTITION jobs on three other rings (one in chain mode): no status from any aborted job, the table neither held nor invalid, JOBS_DONE 0, and every ring running again from BASE
     - pass
   * - ``recovery_abort_rings``
     - ABORT of a recovering PROBE with the other rings busy: ABORTED, the table invalid, the PROBE behind it TABLE_ERROR and releasing it, the other rings' jobs and a new table on ring 1
     - pass
   * - ``recovery_reset_ring_rings``
     - a ring reset of a recovering PROBE while ring 1 waits with a BUILD with NEW: no status, HOLDS_TABLE and ENABLE clear, ring 1 takes the released table, the other rings complete, and ring 0 runs again from BASE
     - pass
   * - ``recovery_table_ecc``
     - a double flip armed on the buckets when the recovery first reads back a scratch line that its split wrote, which is the build of the one sub-partition with probe rows: the PROBE fails with ECC_ERROR, DETAIL 5 and MEMORY 1 above the logged word, the word is a candidate bucket of a key of that sub-partition, the table is invalid until the next PROBE releases it, and the other rings complete
     - fails on ERROR_ADDRESS (Known issues)
   * - ``ecc_error_address``
     - a double flip on the first returned line of a BUILD's page input and of its record input in the reassembly buffer (ERROR_ADDRESS the line), a double flip on the null bitmap buffers and a single flip on the value queues before a BUILD (ERROR_ADDRESS the first page), each with ECC_ERROR, DETAIL 2 and its RAS log
     - pass
   * - ``ecc_double_bit``
     - changed to take the PROBE's ERROR_ADDRESS from the model
     - fails on ERROR_ADDRESS (Known issues)
   * - ``parity_write_status``
     - a single flip armed on MEMORY 5 with both write channels held and no job in the engine, then a ring 0 job that fails with DESC_ERROR, whose status entry is the only one that can be pushed next. The specification leaves free the order of two rings' status entries that meet in the queue, so the ring 1 SORT is posted only once the ring 0 status line is presented, and it runs behind that line with its writes held. The ring 0 job alone fails with ECC_ERROR, FLAGS 0, DETAIL 8, ROWS_IN 0, ROWS_OUT 0 and ERROR_ADDRESS 0 and counts in JOBS_DONE, INJECT reads disarmed as soon as the line is presented, ring 0's ERROR flag is raised, the SORT completes as the model predicts, the error is logged with KIND 3 and UNIT 8 and counted, and the rings run jobs before and after
     - pass
   * - ``parity_front_end``
     - a single flip armed on MEMORY 9 once a ring 0 SORT of 6,000 rows has read its parameter block and while no other ring has a job, so that its front end status entry is the next write: the SORT alone fails with ECC_ERROR, FLAGS 0, DETAIL 0, ROWS_IN 0, ROWS_OUT 0 and ERROR_ADDRESS 0, ring 0's ERROR flag is raised, the error is logged with KIND 3, UNIT 0 and log address 1 and counted, and every ring then runs its jobs against the model
     - fails (Known issues)
   * - ``monitor_soft_reset``
     - the write monitor's soft reset rules on a second monitor instance driven by the bench: an address and a W beat presented in the answer cycle and taken after it pass, as do beats with every strobe off and a late status line with every strobe off. A beat with one strobe on, a new data address and a late status line with its strobes on are each counted as one monitor failure, and no late line counts as a completion
     - pass
   * - ``job_kinds``
     - every operation from pages and from records, with and without nulls, PARTITION at every fan-out, and SORTs of one and two merge passes
     - pass
   * - ``bus_error_channels``
     - SLVERR and DECERR on a data read, a data write and a parameter read (BUS_ERROR), and on a descriptor read and a status write (the ring stops with ERROR_ADDR and the ERROR flag)
     - pass
   * - ``reset_phases``
     - ``rst_n``, a soft reset and a ring reset each taken when a SORT's descriptor read, first input read, first scratch write or status write is accepted on the bus, each followed by a join against the model
     - pass
   * - ``recovery_signed_keys``
     - two BUILDs with KEY0_SIGNED (16-bit pages with null bitmaps, then 32-bit pages) mark the table through the duplicates of -2 and of a positive key of the same bank, among values on both sides of zero. An inner PROBE of 16-bit signed keys recovers from pages, then from records with KEY0_SIGNED set while SORT, FILTER, PARTITION and SMJ jobs wait on three other rings. FLAGS, depth 1, every output record and the table state are checked against the model, and the run refuses a probe side that would join the same read as unsigned. With mutant M50 selected, the page PROBE writes no record where the model gives 143,223 (ROWS_OUT 0x22f77), so the run kills M50. The waiting rings do not reach ``c_issue_stalled``, also not with 40% write readiness or 900 cycles of latency, because jobs run one at a time and the other rings' jobs all completed after the PROBE
     - pass
   * - ``recovery_issue_stalled``
     - a recovering PROBE on ring 0 while rings 1 to 7 have long FILTERs and SORTs and jobs that fail with DESC_ERROR posted again twice during the recovery, with B responses 300 cycles late, then a second recovering PROBE that meets QUIESCE: it runs to its end, QUIESCED is set only after its status write, no job completes for 1,000 cycles while quiesced, and every job of every ring is checked against the model. Aimed at ``c_issue_stalled``
     - passes. ``c_issue_stalled`` was not hit, neither with the other rings busy and B responses late nor under QUIESCE, and it was then found unreachable and made an assertion (Coverage). The run takes about 188,000 cycles (89 CPU-s on the loaded machine), over the 40 CPU-s aimed at
   * - ``recovery_build_list_ecc``
     - a double flip armed on the saved BUILD list is taken by the one overflowing BUILD since NEW (INJECT reads disarmed after it, RAS_UNCORRECTED still 0). The recovering PROBE fails with ECC_ERROR, DETAIL 9 and ERROR_ADDRESS 0, the error is counted and logged with KIND 2, MEMORY 10 and an entry below 8, the table is held and invalid, the next PROBE fails with TABLE_ERROR and releases it, and ring 1 then runs a join
     - pass (UNIT 10 is logged)
   * - ``recovery_abort_between``
     - probe rows in two depth-1 sub-partitions only, the first of 128 rows that each match one build row, so its output is one 2 KB burst at the start of a 4 KB-aligned output 0. Ring 0 is aborted once those 2 KB are accepted: the PROBE fails with ABORTED, the table is invalid, the PROBE behind it fails with TABLE_ERROR and releases it, and ring 1 then runs a join. The run prints how much of the second sub-partition's output was accepted before the PROBE ended
     - pass: the abort came after the first sub-partition's 2 KB and before any output of the second, and the PROBE ended 216 cycles later
   * - ``sequencer_abort_waits``
     - ABORT written as soon as ring 0 reads RUNNING, for a BUILD with NEW (the job then fails with ABORTED and its ring holds an invalid table), a BUILD without NEW (ABORTED, the table invalid), a PROBE (ABORTED, the table still valid for the PROBE behind it) and a FILTER started while the previous job's B responses are withheld (ABORTED). Then a BUILD with NEW that waits while ring 1 holds the table: ring 0 does not read RUNNING, an ABORT of ring 0 leaves the BUILD waiting, and it runs and succeeds once ring 1 releases the table
     - pass
   * - ``edge_read_fault_end``
     - FILTERs whose first page fills one 2 KB burst of output 0 and whose later pages select nothing, with SLVERR on one of the last three lines of the column, moved each trial so that it arrives from 7 cycles before to 4 cycles after the output's write response, on a different ring each trial while three other rings run FILTERs. Each faulted job must report BUS_ERROR with the faulted line exactly once, write nothing after its status, report within 2,000 cycles and raise ERROR alone
     - pass. The fault arrived within one cycle of the write response in 7 of 15 trials. Whether the write engine's settle report met the fault in the same cycle is not visible at the ports
   * - ``edge_abort_completion``
     - ABORT of ring 0 answered one cycle apart around the last output write response and the status write, and at the status response and the MSI, with and without a job behind: one status per job, SUCCESS or ABORTED, at most one job aborted, flags and one MSI per trial
     - pass. ABORT answered up to 2 cycles after the last output write response aborts the job, and from 3 cycles after it the job succeeds, although its status write follows 9 cycles after that response
   * - ``edge_address_top``
     - outputs, an input column, descriptors, a parameter block, an MSI and a descriptor read fault at the top of the 48-bit space, and two outputs whose capacity runs past it
     - pass. The job that would write past the top reports OVERFLOW and writes nothing outside, and the one whose output fits succeeds
   * - ``sort_bus_errors_6000``
     - the four faults of ``sort_bus_errors`` (SLVERR on a key column line, DECERR on a scratch read of a merge pass, SLVERR on an output 0 write in the last pass, DECERR on a scratch write) on a SORT of 6,000 rows instead of 12,000, each followed by a clean SORT of 1,000 rows and jobs on two other rings, with the faulted lines scaled to the size. It was written as a cheaper ``sort_bus_errors`` and is kept for the hang it found
     - pass. At this size the DECERR falls on a run formation write. Before the fix the merge pass that read the unwritten lines back stopped with every leaf valid and no beat taken, because the stale lines were not in ascending order. A bad data write response now aborts its job at once, as a read fault does
   * - ``bucket_right_half``
     - one key takes the left bucket of a victim key in an otherwise empty bank, so the victim takes its right bucket and the flip armed on the buckets. A double flip fails the PROBE that reads the word with ECC_ERROR, DETAIL 5 and ERROR_ADDRESS of MEMORY 1 above the right half's log address (bit 9 set), logged with KIND 2, and the table is invalid until RELEASE. A single flip is corrected with FLAGS bit 2 and logged with KIND 1 at the same address
     - pass

The write engine and front end rows follow the second table of the Poison section, in which the job named by a damaged entry's intact tag takes the error. The model predicts that job through ``rh_job_expect_queue_poison``. Only the status queues are reached at the top, because INJECT offers no way to aim a flip at one queue of MEMORY 5 or 9. The data queues, the MSI queue, response tracking and the read queue are left to the unit benches. Both runs fail on arming (Known issues).

The changed runs were run once on this branch: ``parity_write_status`` and ``parity_front_end`` fail as listed, and ``monitor_soft_reset``, ``mix_random_3``, ``reset_soft``, ``mix_reset_soft``, ``reset_first_cycle_soft``, ``descriptor_poison`` and ``model_selftest.selftest`` pass. The self-test was also run with the model's status queue rule missing its zero counts, and three of its new cases failed.

Cover points
------------

The cover points of the plan are these scenarios. Each is reached by the run named beside it, which fails when the scenario did not happen. ``make coverage`` also collects line, branch and user coverage from every run (see Coverage below). The covergroups below add bins that are counted in every run.

* A descriptor read returns not owned while a doorbell arrives (``doorbell_race``).
* A prefetch address equals a running, prefetched or status-pending descriptor (``small_rings``).
* A ring wraps onto a descriptor software owns (``wrap_not_owned``).
* A BUILD with NEW waits while another ring holds the table (``multi_ring``).
* SLVERR on the last beat of a burst with 31 other reads outstanding (``slverr_last_beat``).
* SLVERR and DECERR on data reads, data write responses, parameter reads, descriptor reads and status writes (the runs of group 10).
* Every page error kind (``page_errors``).
* A double-bit error in a hash bucket during a probe (``ecc_double_bit``), and in an overflow chunk (``hash_table`` run ``ecc_chunk``).
* A build side exactly at table capacity, and one key more (``table_capacity``).
* Two rows with equal keys in one beat and in adjacent beats (``hash_table`` runs ``adjacent`` and ``adjacent_key1``).
* Each reset in mid-traffic and an access soon after it ends (the reset runs and the unit benches' reset runs).
* A flag set in the cycle software clears it (``irq`` run ``set_wins``), and a clear that leaves another flag set (``irq`` run ``msi``).
* A stalled decoder column while other streams drain, and one stream holding 31 slots (``read_engine`` runs ``stall`` and ``leaf_slots``).

* Null keys and all-ones keys at the end of a run in the merge tree (``sort_core`` run ``tree_extremes``, ``sort_unit`` run ``edge_keys``).
* One leaf holding every remaining record (``sort_core`` runs ``tree_one_leaf`` and ``tree_rate_one_leaf``).
* A build key group larger than the merge join's buffer (``sort_join`` runs ``big_group`` and ``big_group_key1``, ``sort_unit`` run ``smj_rewind``).
* All keys equal forcing the sort-merge fallback (``recovery_smj_fallback``, ``recovery_smj_fallback_semi``, ``recovery_smj_fallback_anti`` and ``recovery_smj_fallback_partial``), and a build one row past capacity probed through recovery (``recovery_capacity``).
* A bank's overflow chunks all taken by several keys, with chains closed (``duplicates_several_keys``).
* A scrub read finding a corrected and an uncorrectable bucket word (``scrub_corrects_bucket``, ``scrub_leaves_uncorrectable``).
* One bank finding errors in both bucket halves and an overflow chunk in one cycle (``hash_table`` run ``bank_count_cycle``, which fails when no cycle reads all three).

Covergroups
~~~~~~~~~~~

The top-level bench also carries covergroups (``dv/top/rh_top_coverage.sv``), built with ``--coverage-user`` so that Verilator writes their bins to the coverage data file of each run. They are sampled from what the bench itself sees: the descriptors it posts, the status areas it reads back after the model has predicted the job, the register writes that start a soft or ring reset, the ``rst_n`` it applies, and the error beats that its memory model returns. A small bus monitor in the same module keeps the reads and writes in flight by ID, so that each error beat and each reset can be given its channel or phase. Every cross is a plain cross of two or three coverpoints, and no bin is excluded, so the coverpoints were chosen to hold only reachable values.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled at
     - Bins
   * - ``job_kind_cg``
     - every completion with a valid opcode and join, except DESC_ERROR
     - the operation (FILTER, PARTITION, SORT, BUILD, PROBE and SMJ with each join kind, 10 values) crossed with side A as pages or records and with nulls present or not (the null array flag of a record side, the null bitmap flag of the first page of key column 0 otherwise), 40 crosses
   * - ``completion_cg``
     - every completion
     - the ten completion codes
   * - ``fanout_cg``
     - every successful PARTITION
     - fan-outs 16, 32, 64, 128 and 256
   * - ``merge_passes_cg``
     - every successful SORT of more than 256 rows
     - one, two and three merge passes, worked out from ROWS_IN with runs of 256 records merged 16 at a time
   * - ``recovery_cg``
     - every successful PROBE with RECOVERED set
     - split depth 1, 2 and 3 as the model predicted it for the job, and SMJ_FALLBACK
   * - ``reset_cg``
     - every ``rst_n`` the bench applies and every soft or ring reset it writes
     - the reset kind crossed with the phase on the bus at that moment: a descriptor read of the ring (any ring for a global reset), a data or parameter read, a data write, or a status write of the ring without its response. Data traffic is not owned by a ring on the bus, so a ring reset counts the data phase of whichever job runs, 12 crosses
   * - ``bus_error_cg``
     - every SLVERR or DECERR beat the memory model returns
     - data read, data write, parameter read, descriptor read and status write, crossed with SLVERR and DECERR, 10 crosses

The bins are reached by these runs. ``job_kinds`` hits all 40 operation crosses, every fan-out and one and two merge passes, ``reset_phases`` all 12 reset crosses, and ``bus_error_channels`` all 10 error crosses. The rest come from existing runs: three merge passes from ``sort_three_pass``, the recovery depths from ``recovery_inner``, ``recovery_depth2`` and ``recovery_depth3``, SMJ_FALLBACK from ``recovery_smj_fallback``, PAGE_ERROR from ``page_errors``, DESC_ERROR from ``interrupts``, and SCRATCH and UNSUPPORTED from ``unsupported_opcodes``.

We ran the new and changed runs and those eight existing runs once with the covergroups built in, and every one of the 112 coverpoint and cross bins was hit at least once. The eight existing runs pass with the new bench. Every run writes ``coverage.dat`` into the directory it runs in, so runs started side by side overwrite each other's file. We read each file as its run ended. No other run was measured.

Coverage
--------

Every bench is built once with Verilator's ``--coverage-line`` and ``--coverage-user``, and the same build runs the tests. Each run writes ``build/sim/<bench>/coverage/<bench>.<run>.dat``, and ``make coverage`` (``dv/scripts/coverage_report.py``) merges them by source point over every instance and every bench. Line coverage gives the branch points: each arm of an ``if`` (also an ``if`` with no ``else``, whose not-taken arm Verilator counts on its own), each ``case`` item and each arm of a ``?:``. A line counts as covered when a block holding it ran. ``verilator_coverage --write-info`` writes the same points as lcov ``BRDA`` branch records, but it writes covergroup bins as branches too, so the report reads the ``.dat`` files itself. The checkers (``rh_*_checker.sv``) and the macro models (``rtl/macros/``) are left out. Exclusions are in ``dv/coverage_exclusions.txt``, each with its reason; the report fails on one without a reason or with no coverage point under it, on a missing or unreadable coverage file, and on a bench with no data. It lists every covergroup bin and cover property of the top-level bench. A target missed fails the report unless ``dv/known_failures.txt`` lists it as ``coverage.lines``, ``coverage.branches`` or ``coverage.bins``.

Over every run of ``make test`` in the final CI rehearsal of this release (558 coverage files). The 112 covergroup bins of the top-level bench are all hit, and 8 of the 10 cover properties of the checkers bound there.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 270 of 270 (100.0%)
     - 134 of 135 (99.3%)
   * - decoder
     - 1,057 of 1,095 (96.5%)
     - 469 of 475 (98.7%)
   * - filter
     - 378 of 387 (97.7%)
     - 127 of 135 (94.1%)
   * - frontend
     - 1,048 of 1,052 (99.6%)
     - 472 of 474 (99.6%)
   * - hash
     - 145 of 145 (100.0%)
     - 47 of 47 (100.0%)
   * - partition
     - 1,330 of 1,335 (99.6%)
     - 436 of 442 (98.6%)
   * - ras
     - 205 of 205 (100.0%)
     - 68 of 68 (100.0%)
   * - read
     - 426 of 431 (98.8%)
     - 151 of 153 (98.7%)
   * - recovery
     - 687 of 742 (92.6%)
     - 308 of 350 (88.0%)
   * - regs
     - 395 of 398 (99.2%)
     - 171 of 176 (97.2%)
   * - sort
     - 2,859 of 2,880 (99.3%)
     - 1,321 of 1,345 (98.2%)
   * - table
     - 1,028 of 1,036 (99.2%)
     - 324 of 327 (99.1%)
   * - top
     - 152 of 152 (100.0%)
     - 47 of 47 (100.0%)
   * - write
     - 932 of 935 (99.7%)
     - 369 of 370 (99.7%)
   * - all RTL
     - 10,912 of 11,063 (98.6%)
     - 4,444 of 4,544 (97.8%)

Both targets of 90% are met over the whole RTL. One range is excluded: ``memory_unit()`` of ``rh_ram_scrub.sv``, which is only called on the wrapper's ``MEMORY`` parameter, so it is evaluated at elaboration and none of its case items runs in simulation. The top-level covergroups are listed under Covergroups. Of the 10 cover properties of the checkers, 8 are hit, and the sequencer checker's ``c_job_stalled`` and ``c_unit_done_abort`` are not (Known issues). The sixth of the previous release, ``c_issue_stalled``, asked for the recovery controller in ISSUE with the sequencer not ready, which cannot happen: the controller takes a PROBE only while the sequencer is idle and issues each internal job after the sequencer reported the one before. It is now the assertion ``a_issue_ready``.

The uncovered code worth a test, from ``build/coverage/uncovered.txt``:

* The recovery controller and its arithmetic (55 lines, 42 branches): a recovering PROBE with no saved BUILD, which the specification leaves unreachable from the ports, because only a saved BUILD's overflow marks a table for recovery, and the not-taken arm of the controller's wait for a ready sequencer, which ``a_issue_ready`` shows is never needed. ``recovery_build_list_ecc`` and ``recovery_abort_between`` were added for the saved BUILD list's uncorrectable word and an ABORT between sub-partitions.
* The job sequencer (2 lines, 1 branch), the sort pass control (4 lines, 5 branches), the filter's predicate evaluation (6 case items of ``rh_filter_eval.sv``), the page decoder's CRC and zipper (18 lines, 2 branches) and the register file (3 lines, 5 branches).
* The write engine's check of a buffer address above the AXI address range, whose outcome the specification does not give, so no run was added.

Two places show as uncovered although the runs that pass need them, so we read them as counting gaps of the tool rather than test gaps, and did not exclude them: the step tables of the recovery controller's arithmetic (``rh_recovery_arith.sv``, 34 lines and 30 case items of functions called from other functions or twice in one block) and the CRC32C table function (``rh_page_crc32c.sv``, 11 lines).

Protocol models
---------------

``make model`` runs two Murphi models under rumur, outside CI.

* ``dv/protocol/ring_ownership.m`` models one ring's messages between software and the engine: posting with the ownership bit, one doorbell per posting, two-deep prefetch, descriptor reads that sample memory when issued, the data write, the status write and its response, the MSI, and a ring reset with reads and writes outstanding. It checks that the engine never writes a descriptor it does not own, that no posting runs twice, that no posting is stranded, and that there is no deadlock. It runs with rings of 1, 2 and 3 descriptors, which also stand for chains that loop back after 1 to 3 links. It leaves out the parameter block, more than one ring and the hash table, and a job has one data write.
* ``dv/protocol/reassembly.m`` models the read reassembly at message level with 3 slots, 2 IDs, 2 beats per burst, one credit stream and two decoder columns that share the slots left after the credit stream's evenly: slot allocation with one slot kept for the credit stream, the per-ID order, per-stream drain with consumers that stall at will, and abort with discard. It checks that every line reaches its stream in order exactly once, that no slot leaks, and that there is no deadlock. It leaves out the RAM read latency, error beats, which travel like other beats, and the zipper's coupling of the columns' consumers, which stall independently in the model.

Each model also runs with planted faults, and the target fails unless every one of them is found. What the models decided is in the interface specification: a ring reset clears the ring's ENABLE (without it the model ran a job twice), and the reset-busy state waits for descriptor reads in flight.

Formal proofs
-------------

``make formal`` runs ``dv/formal/run.sh``, which runs every SymbiYosys proof in ``dv/formal/`` on the unit as built, at the small parameters below, and then the proof's planted fault. A fault is one line of ``dv/formal/faults.tsv`` (proof, file, old text, new text), applied to a copy of the repository under ``build/formal/fault/``, and it counts as found only when the proof returns a counterexample. A time-out, an undecided induction or a tool error counts as a failure for both. The script prints one line per proof and per fault with the kind of proof, the CPU seconds of all tool runs, and ``N passed, N failed``, and exits non-zero unless every proof passes and every fault is found.

Each proof is a harness module (``rh_*_formal.sv``) that instantiates the unit, drives its inputs under assumptions, and holds the properties as immediate or single-expression assertions, because the ``read_slang`` frontend reads no SVA implication or sequence. The induction invariants read the unit's own registers by hierarchical name. Each property also has a concurrent SVA twin in a bound checker module, which runs in the unit's bench and in the top-level bench in Verilator. Most assumptions about a unit's neighbours are assertions in its checker too (``a_answer_expected``, ``a_request_held``, ``a_single_result``, ``a_done_running`` and ``a_ack_expected``, and the input checks of ``rh_sort_core_checker``), so the benches check what the proofs assumed.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Kind and depth
     - Result
     - Planted fault
   * - ``fifo`` (``rh_fifo``, 4 bits wide, 3 deep)
     - Every pop returns the oldest entry pushed and not yet popped, against a reference queue. Valid, ready and count agree with the entries held, and no undamaged entry fails parity.
     - induction, depth 20
     - pass
     - the full flag set one entry late, so a push overwrites
   * - ``frontend_arbiter`` (``rh_frontend_arbiter``, 8 rings, any weights held from reset)
     - A pick goes only to an eligible ring and is made whenever a ring is eligible. While a ring stays eligible, every other ring takes at most twice its effective weight, so a ring waits at most twice the sum of the other weights, counted in jobs.
     - induction, depth 8
     - pass
     - the credit of the picked ring never decremented
   * - ``write_job_account`` (``rh_write_job_account``)
     - A job's settle report leaves only when every burst and data line queued for the job has had its response or was dropped, and the job is busy while any is outstanding.
     - induction, depth 6
     - pass
     - busy no longer includes the pending-write count
   * - ``read_engine`` (``rh_read_engine``, 4 slots of 4 lines, commands of 1 to 3 lines on streams 0 and 1)
     - Each stream gets the lines of its commands in command order, each line once, the last line of each command marked, while the memory model returns every AXI ID's bursts in order and interleaves the IDs at will. Each beat carries its own line address as data.
     - bounded, depth 16
     - pass
     - the drain reads line 0 of a slot for every line
   * - ``read_drain`` (``rh_read_drain``, 4 slots of 4 lines, reassembly RAM cut out)
     - A discarded slot whose responses are all in is freed within 4 cycles (one turn of the round robin), and its grant always frees it. A line of a job aborted in the 3 cycles after its pick never reaches its stream. At most one grant, and only to a requesting slot.
     - induction, depth 10
     - pass
     - the abort check of the second drain stage removed
   * - ``table_retire`` (``rh_table_retire``, 4 banks, 16 entries, subarray RAMs cut out)
     - Lane l of a retire takes entry head + l, where head counts the entries retired since reset or flush, so entries leave in probe order, and only once their result is in. Taken and emitted lanes are packed, every retired entry leaves in exactly one emitted lane, and the skid never overfills.
     - induction, depth 8
     - pass
     - a retire skips an entry whose result is not in
   * - ``job_frontend_table`` (``rh_job_frontend``, every input free under the assumptions below)
     - A BUILD with NEW is dispatched only while no other ring holds the table, and its ring holds the table from the next cycle on unless an abort, a ring reset or a soft reset takes it back, so one ring at most holds the table.
     - bounded, depth 60
     - pass
     - the eligibility check of a BUILD with NEW against the table holder removed
   * - ``job_frontend_status`` (``rh_job_frontend``, one watched descriptor address)
     - Every status write to the watched descriptor answers an earlier read of it that returned OWN set without an error.
     - bounded, depth 20, because the head check of the prefetch slots' parity puts the planted fault's first status write past depth 16
     - pass
     - a descriptor read without OWN is queued as a job
   * - ``sort_chunk_list`` (``rh_sort_chunk_list``, 2 leaves, 4 chunks, 1 owned per leaf, one line per chunk, run formation not driven)
     - A chunk is taken only from a non-empty free list and only when no list holds it, returns only from a list that holds it and never twice in one cycle, every chunk is free or counted by the one leaf that holds it, and the chunks that each leaf owns and has not taken are always free. Discards of a leaf meet its discard walk, its reads and its line writes in any cycle.
     - bounded, depth 9
     - pass
     - a discard counts a chunk that its walk returns in the same cycle (the fault the proof found in this release)
   * - ``sort_merge_node`` (``rh_sort_merge_node``, 2 free key bits)
     - The output is ascending within a run. An output run end comes only after both inputs ended that run, and when the node holds nothing every run ended on both sides has left.
     - bounded, depth 10
     - pass
     - the cleaner swaps on less instead of on greater
   * - ``partition_combine`` (``rh_partition_scatter`` with ``rh_partition_combine``, 4 partitions, rows to partitions 0 and 2 on lanes 0 and 1, two-deep conflict queues, bank RAMs replaced by plain models)
     - Each word of one marked record stays at the head of its lane queue until its bank write, is not overwritten before its half of the buffer is flushed, is flushed only after it is written and by a flush that covers it, and is not read by a second flush before it is written again. The window's registered oldest flush and its flags for a flush behind one of its own partition match those that its valid flags and ages name.
     - bounded, depth 8
     - pass
     - a bank write granted in the cycle its bank is read for a flush

The twins are ``a_pop_order`` and ``a_count_exact`` in ``rh_fifo_checker`` (every bench that binds the common checkers), ``rh_frontend_arbiter_checker`` (``frontend``), ``rh_write_job_account_checker`` (``write_engine``), ``rh_read_drain_checker`` (``read_engine``), ``a_take_in_order``, ``a_emit_packed`` and ``a_lanes_counted`` in ``rh_table_retire_checker`` (``hash_table``), ``a_out_ascending`` in ``rh_sort_core_checker`` with ``rh_sort_merge_node_checker`` (``sort_core``), ``a_table_exclusive``, ``a_take_kept`` and ``a_status_owned`` in ``rh_frontend_checker`` (``frontend``), ``a_stream_order`` and ``a_stream_data`` in ``rh_read_engine_checker`` (``read_engine``), ``a_slot_free``, ``a_flush_placed``, ``a_flush_whole``, ``a_line_words``, ``a_buffer_empty``, ``a_window_waits``, ``a_oldest_registered`` and ``a_behind_registered`` in ``rh_partitioner_checker`` (``partitioner``), and ``a_alloc_free_chunk``, ``a_release_held_chunk``, ``a_chunks_counted`` and ``a_own_chunks_free`` in ``rh_sort_unit_checker`` (``sort_unit``) for the chunk list proof. The FIFO twin's reference queue applies the flip armed through a FIFO's injection inputs to the entry pushed with it, and accepts any other difference only in an entry flagged by parity, because the FIFO bench damages entries on purpose.

In the final CI rehearsal of this release ``make formal`` printed ``22 passed, 0 failed`` (eleven proofs and their eleven faults) and took 387 CPU seconds.

The proofs make these assumptions, each stated in its harness:

* The arbiter's weights and the watched ring are held from reset on, so the wait bound says nothing across a weight change. The bench twin starts its counts afresh on a change.
* The write accounting sees a stream active while it queues a burst, a data line in the check stages of its job when it is queued, and no response or drop for a job with nothing outstanding.
* The read drain's slot table keeps a discarded, complete slot at its stream head until it is freed. The proof covers one slot at a time, so the drain of a stream of k slots is bounded by k turns only through the slot table, which is not in the proof.
* The retirement buffer gets one result per entry until it retires, a bank holds its result until it is taken, and no result comes in the flush cycle. The subarray RAMs are cut out, so the proof shows the order of retirement indices and emitted lanes, and the data read for each index is covered by the RAM wrapper's own checks and the hash table bench.
* The read engine gets no abort, no soft reset hold, no bus error and no RAM error, its commands stay within the first 4 KB page and two bursts per ID are outstanding at most. Flops without reset start at zero and the upper data bits are zero. The first line reaches its stream at depth 10 and a command's second line at depth 12, so depth 16 covers the first few lines of each stream only, and it reaches no two bursts of one ID out at once (a planted fault in the ID head match was not found at depth 16, and depth 24 did not finish in 600 s). Its twins check the same order and data in every read engine bench run.
* The front end sees stream 0 lines return in command order with the last line of each command marked, at most 4 commands out, no drained report from the read engine, a sequencer that runs one job at a time and reports a done only for the job it runs, and write responses only for status and MSI lines still out. The descriptor data, the registers and every other input are free. A descriptor read twice with OWN set may have its status written twice, which the protocol model rules out for a single ring, and a parameter block line at the watched address counts as a read of it. The status proof stops at depth 16 because depth 17 alone took 350 s, and a job's status write is first reached at depth 14.
* The merge node is fed packed beats of ascending keys, full until the run end, held until taken. Flush is held low, the flops without reset start at zero, every key field but two bits of key 0 is zero, and at most 3 runs are followed on each side. Depth 10 reaches the first few output beats only. With a third free key bit, step 8 alone took 60 s, so the proof keeps two.

* The retirement proof assumes that a bank presents a result exactly in the cycle after it announced one, in the subarray it announced, unless the buffer is flushed in between (``a_next_head_valid`` and ``a_next_head_subarray`` in ``rh_table_bank_checker`` assert it in the hash table bench).
* The write-combining proof uses two lanes, two used partitions and RAM models with the wrappers' two-cycle read timing and no ECC, scrub or injection. One record, picked by a free input, carries 1, 2 and 3 in its words and every other record carries zeros. At depth 8 no marked word reaches line assembly, so its line checks (word position, partition by line address, each word once) cannot fire, and no 128-byte buffer is filled and flushed. With four lanes a full buffer is reached at step 7, but step 6 alone took over 70 CPU seconds, and depth 9 with two lanes was still undecided at step 8 after 5 CPU minutes.

Not proven: the partitioner's line assembly and whole-buffer flush, and the read engine's order beyond depth 16, where two bursts of one ID are out at once. The protocol model of the reassembly covers the latter at message level.

Mutation testing
----------------

``make mutants`` runs the one-line RTL faults of ``dv/mutants/mutants.tsv``. They are deliberate test bugs: the draw script (``dv/mutants/draw.py``) picks each line with ``shuf`` from a fixed seed across the units and each fault from a fixed list of operators, and the table is committed before any run. ``dv/mutants/run.py`` (through ``run.sh``) makes one copy of ``rtl/`` and ``dv/`` under ``build/mutants/tree/`` in which the line of every row is rewritten so that the row's new text applies only while that row is selected: the smallest bracketed group of the statement holding the change, else the right-hand side of its assignment, becomes ``((rh_mutant_pkg::selected == N) ? <new> : <old>)``, where ``selected`` is the plusarg ``+mutant=N``. Each bench that a row names is then built once in the copy, without coverage, for all of its rows, and each row's test runs twice: first as a control with no row selected, which must pass, and then with the row selected. The copy binds a watchdog module into every bench's ``tb`` that counts the bench's clock and prints the count at the end of a run. A row's run is stopped, and fails, at three times its control's cycles plus 10,000 (``+mutant_cycles``), so a fault that stalls a unit costs a few times its control rather than the bench's own watchdog, which is sized for the bench's slowest run. The limit and the control's cycles are printed for every row and beside every kill by this watchdog. A row is killed only when its own run fails through the test (a check, an assertion, the bench's watchdog or this one) and its control passed. A build error or a wall-clock time-out is never a kill. A row that is not killed and is listed in ``dv/known_failures.txt`` as ``mutant.<id>`` is reported without failing the target, as a listed run does not fail ``make test``.

The table holds 30 rows drawn over every unit, 15 in control logic and 15 in the datapath, and two rows added for the recovery controller, which had no share when the table was drawn: ``draw.py --unit recovery`` drew its share of the 30 (1.68 of 30 by its lines of RTL, so 2 rows) from the same seed, M49 (control) and M50 (datapath). Each row names the smallest bench that compiles its line: M48 moved from ``top.filter_predicates`` to ``filter_unit.basic``, and the recovery rows run in the top-level bench, since the controller has no bench of its own. M47 is in CI now that a listed run of the sort unit's bench no longer keeps a row out.

Rows whose test was changed keep the reason in their note. M50 (the recovery controller's copy of the PROBE side with ``key0_signed`` stuck at 0) survived ``top.recovery_inner``, which recovers no PROBE on a narrow signed page column, and was killed by ``top.recovery_signed_keys``, then pointed at ``top.recovery_signed_bucket``, which recovers one such PROBE at far less CPU: with the row selected the recovered PROBE writes no record where the model gives 119. M26 (a reset value written as the constant it already equals, ``AXI_RESP_OKAY`` being ``2'b00``) and M53 are waived as equivalent.

``make mutants`` on every row marked for CI (37 rows, M26 and M53 waived) built 12 unit benches and the top-level bench in the copy, passed every control run and killed all 37 rows, 9 of them through the watchdog (M10, M17, M19, M27, M45, M47, M51, M54 and M55), each at its printed limit. It took 1,416 CPU-s on a machine shared with other builds (``RH_JOBS=5``, from ``build/sim/times.txt``): 1,262 for verilating and compiling the benches, 28 for the Verilator runtime and 127 for the controls and the rows.

FIFO and queue protection
-------------------------

The requirements ask for parity on every datapath FIFO. The table lists every FIFO, queue, buffer, window and RAM of the design by unit, with its entries and bits and its protection. Where an entry has no protection, the reason is given, for example a queue that holds control only, or a one-entry register. An entry marked none without a reason is a gap of this release and is listed among the known issues.

.. list-table::
   :header-rows: 1

   * - Unit
     - FIFO or queue
     - Entries x bits
     - Protection
   * - front end
     - descriptor read queue (``rh_frontend_fetch`` ``u_read_queue``, ``rh_fifo``)
     - 16 x 10
     - parity, and two copies of the tag, each with its own parity (MEMORY 9)
   * - front end
     - status queue (``rh_frontend_status`` ``u_status_queue``, ``rh_fifo``)
     - 4 x 6
     - parity, and two copies of the tag, each with its own parity (MEMORY 9)
   * - front end
     - descriptor prefetch slots (``rh_frontend_ring`` ``slot_q``)
     - 8 rings x 2 x 163
     - parity, checked at the head before the job is offered for selection (MEMORY 9)
   * - front end
     - parameter block buffer (``rh_frontend_fetch`` ``pb_data_q``)
     - 8 x 512
     - parity per line, checked before the job is offered to the sequencer (MEMORY 9)
   * - front end
     - status words of running jobs (``rh_frontend_tag_table`` ``tag_data_q``)
     - 4 x 266
     - parity on the dispatch fields and on the completion fields, checked when the status is issued (MEMORY 9)
   * - sequencer
     - saved BUILD list (``rh_job_sequencer`` ``u_build_records``, ``rh_ram_1r1w``)
     - 8 x 768
     - SECDED (MEMORY 10)
   * - read engine
     - reassembly buffer (``rh_read_drain`` ``u_buffer``, ``rh_ram_1r1w``)
     - 1,024 x 512
     - SECDED (MEMORY 0)
   * - read engine
     - drain line stages (``rh_read_drain`` ``line_d1_q`` to ``line_d3_q``)
     - one entry each
     - none, one-entry registers
   * - read engine
     - receive beat entries (``rh_read_receive`` ``beat_entry_q``)
     - 2 x 516
     - parity, and two copies of the ID, each with its own parity (MEMORY 5, FIFO number 0)
   * - read engine
     - slot, stream and ID tables, stream commands (``rh_read_engine``, ``rh_read_receive``, ``rh_read_drain`` ``slot_*_q``, ``rh_read_issue`` ``command_*_q``)
     - 32 slots, 25 streams
     - none, control only (addresses, counts and links)
   * - page decoder
     - line buffer (``rh_page_line_buffer`` ``u_ram``, ``rh_ram_1r1w``)
     - 64 x 512
     - SECDED (MEMORY 5)
   * - page decoder
     - line buffer prefetch slots (``rh_page_line_buffer`` ``g_prefetch`` ``slot_q``)
     - 4 columns x 2 x 546
     - parity (MEMORY 5)
   * - page decoder
     - page description FIFOs (``rh_page_parser`` ``u_info_fifo``, ``rh_fifo``)
     - 4 columns x 2 x 120
     - parity (MEMORY 5)
   * - page decoder
     - unpacker line windows (``rh_page_unpacker`` ``slot_data_q``, ``slot_last_q``)
     - 4 columns x 3 x 514
     - parity (MEMORY 5)
   * - page decoder
     - value queues (``rh_page_value_queue``)
     - 4 columns x 32 x 66
     - parity (MEMORY 8)
   * - page decoder
     - null bitmap buffers (``rh_page_column`` ``u_bitmap``, ``rh_ram_codeword``)
     - 64 x 512 per bitmap column
     - SECDED (MEMORY 7)
   * - page decoder
     - key values of earlier row groups (``rh_page_zipper`` ``saved_q``)
     - 2 x 520
     - parity per word (MEMORY 5)
   * - page decoder
     - spare row beat (``rh_page_zipper`` ``spare_beat_q``), the last decoded line and the unpacker's aligned line (``rh_page_decoder`` ``line_data_q``, ``rh_page_unpacker`` ``aligned_q``, ``split_q``)
     - one entry each
     - none, one-entry registers
   * - filter unit
     - gather stores of records and null bytes (``rh_filter_gather`` in ``rh_filter_compact``)
     - 64 x 64, 128 x 8
     - parity on every item (MEMORY 5, FIFO numbers 0 and 1)
   * - filter unit
     - compaction buffers (``rh_filter_compact`` ``lanes_s1_q``, ``words_s2_q``, ``null_s2_q``)
     - one beat each
     - none, one-entry registers
   * - filter unit
     - selection bitmap line and output line (``rh_filter_bitmap`` ``bits_q``, ``out_bits_q``)
     - 2 x 512
     - none, not a FIFO: the bitmap line is assembled in place and sent whole from the output register, so each holds one line, as the merge join's line assembly and output register do
   * - filter unit
     - input skid and predicate stages (``rh_filter_unit`` ``skid_beat_q``, ``rh_filter_eval`` ``beat_s1_q``, ``beat_s2_q``)
     - 1 x 2,083 each
     - none, one-entry registers
   * - hash unit
     - output skid (``rh_hash_unit`` ``skid_entry_q``)
     - 2 x 1,039
     - parity (MEMORY 5, FIFO number 0)
   * - hash unit
     - hash pipeline beats (``rh_hash_unit`` ``upper_beat_q``, ``entry_beat_q``, ``low_beat_q``, ``high_beat_q``)
     - one beat a stage
     - none, pipeline registers
   * - hash table
     - input queue (``rh_hash_table`` ``u_in_fifo``, ``rh_table_fifo``)
     - 2 x 1,039
     - parity (MEMORY 5, FIFO 0)
   * - hash table
     - input take flags (``rh_hash_table`` ``control_q``)
     - 2 x 49
     - none, control only (each entry's bank needs and halt flag)
   * - hash table
     - bank operation queues (``rh_table_bank_queue``)
     - 16 x 8 x 217
     - parity (MEMORY 5, FIFOs 1 to 16)
   * - hash table
     - bank result queues (``rh_table_bank`` ``u_result_fifo``, ``rh_table_fifo``)
     - 16 x 8 x 162
     - parity (MEMORY 5, FIFOs 17 to 32)
   * - hash table
     - result subarray queues (``rh_table_bank_next_head`` ``queued_subarray_q``)
     - 16 x 8 x 3
     - none, control only (a copy of the low sequence bits of each queued result)
   * - hash table
     - bucket halves (``rh_table_bucket_ram``, ``rh_ram_1rw``)
     - 16 banks x 2 x 256 x 2,304
     - SECDED (MEMORY 1)
   * - hash table
     - overflow chunks (``rh_table_bank_chunk`` ``u_chunk_ram``, ``rh_ram_1rw``)
     - 16 banks x 512 x 320
     - SECDED (MEMORY 2)
   * - hash table
     - retirement buffer (``rh_table_retire`` ``u_ram``, ``rh_ram_1r1w``)
     - 8 subarrays x 32 x 192
     - SECDED (MEMORY 6)
   * - hash table
     - retirement write registers (``rh_table_retire`` ``write_entry_q``)
     - 8 x 154
     - none, one-entry register per subarray ahead of its RAM write
   * - hash table
     - retirement output (``rh_table_retire`` ``u_skid``, ``rh_table_fifo``)
     - 4 x 620
     - parity (MEMORY 5, FIFO 33)
   * - hash table
     - output queue to the write engine (``rh_table_emit`` ``u_out_fifo``, ``rh_table_fifo``)
     - 3 x 520
     - parity (MEMORY 5, FIFO 34)
   * - hash table
     - emit stage beat and walked chunk (``rh_table_emit`` ``stage_beat_q``, ``walk_chunk_q``)
     - 1 x 520, 1 x 320
     - none, one-entry registers
   * - partitioner
     - input queue (``rh_partitioner`` ``u_input_queue``, ``rh_partition_queue``)
     - 2 x 1,039
     - parity
   * - partitioner
     - offset queue (``rh_partition_histogram`` ``u_offset_queue``, ``rh_partition_queue``)
     - 2 x 618
     - parity
   * - partitioner
     - histogram counts (``rh_partition_histogram`` ``u_high_ram``, ``rh_ram_1r1w``)
     - 256 x 64
     - SECDED (MEMORY 4)
   * - partitioner
     - low count bits of each partition (``rh_partition_histogram`` ``low_q``)
     - 256 x 8
     - none, counters beside the SECDED high bits
   * - partitioner
     - offset line (``rh_partition_histogram`` ``offset_data_q``)
     - 1 x 512
     - none, one-entry register
   * - partitioner
     - write-combining slot entries (``rh_partition_combine`` ``entry_q``)
     - 32 banks x 4 lanes x 3
     - parity
   * - partitioner
     - write-combining banks (``rh_partition_combine`` ``u_ram``, ``rh_ram_1rw``)
     - 32 x 128 x 64
     - SECDED (MEMORY 4)
   * - partitioner
     - line tables of the combine and null stages (``rh_partition_line_table``, ``rh_ram_1r1w``)
     - 2 x 256 x 64
     - SECDED (MEMORY 4)
   * - partitioner
     - flush queue (``rh_partition_combine`` ``u_flush_queue``, ``rh_partition_queue``)
     - 32 x 16
     - parity
   * - partitioner
     - flush window (``rh_partition_combine`` ``window_q``, ``line_entry_q``)
     - 4 x 16
     - none, control only (partition numbers of flushes in flight)
   * - partitioner
     - output queue (``rh_partition_combine`` ``u_out_queue``, ``rh_partition_queue``)
     - 8 x 560
     - parity
   * - partitioner
     - null operation queue (``rh_partition_nulls`` ``u_op_queue``, ``rh_partition_queue``)
     - 16 x 36
     - parity
   * - partitioner
     - null bytes of each partition's open word (``rh_partition_nulls`` ``staging_q``)
     - 256 x 17
     - parity (MEMORY 5, FIFO 7)
   * - partitioner
     - null array banks (``rh_partition_nulls`` ``u_ram``, ``rh_ram_1rw``)
     - 8 x 256 x 64
     - SECDED (MEMORY 4)
   * - partitioner
     - null output queue (``rh_partition_nulls`` ``u_out_queue``, ``rh_partition_queue``)
     - 4 x 182
     - parity
   * - partitioner
     - scatter slot and line tables (``rh_partition_scatter`` ``slot_q``, ``line_first_q``)
     - 256 x 4, 256 x 3
     - none, control only (buffer positions)
   * - partitioner
     - output line and its skid (``rh_partition_output`` ``out_line_q``, ``skid_line_q``)
     - 2 x 619
     - parity (MEMORY 5, FIFO 8)
   * - sort unit
     - run buffer (``rh_sort_run_buffer`` ``u_ram``, ``rh_ram_banked``)
     - 16 x 512 x 576
     - SECDED (MEMORY 3)
   * - sort unit
     - run buffer write skids (``rh_ram_banked`` ``skid_q``)
     - 2 per bank
     - SECDED, the entries hold the encoded word
   * - sort unit
     - run buffer write data (``rh_sort_run_buffer`` ``write_data_q``)
     - 1 x 576
     - none, one-entry register
   * - sort unit
     - record input hold (``rh_sort_record_in`` ``hold_q``)
     - 11 x 197
     - parity (MEMORY 5, FIFO number 18)
   * - sort unit
     - bitonic output queue (``rh_sort_bitonic`` ``out_beat_q``)
     - 2 beats
     - parity (MEMORY 5, FIFO number 17)
   * - sort unit
     - bitonic group sizes (``rh_sort_bitonic`` ``group_size_q``)
     - 8 x 5
     - parity (MEMORY 5, FIFO number 16)
   * - sort unit
     - bitonic pair holds of the layers (``rh_sort_bitonic`` ``hold_q``)
     - 1, 2 and 1 beats in the three layers whose partners are a beat or more apart
     - parity of each slot, carried through the layers (MEMORY 5, FIFO number 21)
   * - sort unit
     - bitonic upper-beat queue (``rh_sort_bitonic`` ``queue_beat_q``, ``queue_slots_q``)
     - 1 beat
     - parity of each slot and of the beat number (MEMORY 5, FIFO number 22)
   * - sort unit
     - run write packer (``rh_sort_group_fill`` ``u_packer``, ``rh_sort_word_packer`` ``hold_q``)
     - 19 x 64
     - parity of each word (MEMORY 5, FIFO number 25)
   * - sort unit
     - leaf drain line copies (``rh_sort_leaf_drain`` ``lines_q``)
     - 16 leaves x 4 x 578
     - parity, which poisons the line
   * - sort unit
     - leaf drain run queues (``rh_sort_leaf_drain`` ``runs_q``)
     - 16 leaves x 8 x 107
     - parity (MEMORY 5, FIFO numbers 0 to 15)
   * - sort unit
     - leaf drain record hold (``rh_sort_leaf_drain`` ``hold_q``)
     - 16 leaves x 3 x 197
     - parity (MEMORY 5, FIFO number 20 for every leaf, because the numbers left do not give each leaf its own)
   * - sort unit
     - merge node record banks (``rh_sort_merge_node`` ``record_q``)
     - 15 nodes x 2 sides x 4 lanes x 4 x 197
     - parity (MEMORY 12)
   * - sort unit
     - merge tree output queue (``rh_sort_merge_tree`` ``out_beat_q``)
     - 2 beats
     - parity (MEMORY 12)
   * - sort unit
     - writer hold (``rh_sort_writer`` ``hold_q``)
     - 3 x 197
     - parity (MEMORY 5, FIFO number 19)
   * - sort unit
     - writer beat records (``rh_sort_writer`` ``beat_records_q``)
     - 4 x 197
     - parity (MEMORY 5, FIFO number 23)
   * - sort unit
     - writer word packer (``rh_sort_writer`` ``u_packer``, ``rh_sort_word_packer`` ``hold_q``)
     - 19 x 64
     - parity of each word (MEMORY 5, FIFO number 24)
   * - sort unit
     - writer flag line, null line and side beat (``rh_sort_writer`` ``flag_line_q``, ``null_line_q``, ``side_q``), leaf drain carried words (``rh_sort_leaf_drain`` ``carry_q``), bitonic last upper beat of a block (``rh_sort_bitonic`` ``second_q``), run buffer read line (``rh_sort_run_buffer`` ``bus_data_q``)
     - one entry each
     - none, one-entry registers
   * - sort unit
     - join side beat queues and windows (``rh_sort_join_side`` ``beat_q``, ``window_q``, sides A and B)
     - 2 beats, 6 x 197 a side
     - parity (MEMORY 5, FIFO numbers 32 to 35)
   * - sort unit
     - join result queue (``rh_sort_join_pack`` ``queue_q``)
     - 8 x 128
     - parity (MEMORY 5, FIFO number 36)
   * - sort unit
     - join output line (``rh_sort_join_pack`` ``line_q``)
     - 1 x 512
     - none, one-entry register
   * - sort unit
     - merge-join build group buffer (``rh_sort_join_core`` ``u_group_buffer``, ``rh_ram_1rw``)
     - 2,048 x 64
     - SECDED (MEMORY 11)
   * - sort unit
     - join key compares (``rh_sort_join_core`` ``partial_q``)
     - 3 x 3
     - none, compare results of records held in the windows
   * - sort unit
     - chunk list, read rank, read schedule and pass control tables
     - per leaf or chunk
     - none, control only (chunk links, line counts, ranks and addresses)
   * - write engine
     - stream burst queues (``rh_write_packer`` ``u_burst_queue``, ``rh_fifo``)
     - 2 streams x 8 x 77
     - parity, and two copies of the tag, each with its own parity (MEMORY 5)
   * - write engine
     - stream line buffers (``rh_write_packer``, ``rh_ram_1r1w``)
     - 2 streams x 64 x 512
     - SECDED (MEMORY 5)
   * - write engine
     - poison flags of the stream line buffers (``rh_write_packer`` ``line_poison_q``, ``line_poison_copy_q``)
     - 2 streams x 64 x 2
     - two copies of the flag, either of which poisons its line
   * - write engine
     - data line queue (``rh_write_line_check`` ``u_queue``, ``rh_fifo``)
     - 6 x 635
     - parity, and two copies of the tag, each with its own parity (MEMORY 5)
   * - write engine
     - line check results (``rh_write_line_check`` ``u_result_queue``, ``rh_fifo``)
     - 6 x 8
     - parity (MEMORY 5)
   * - write engine
     - status and MSI queues (``rh_write_ring_queue``, ``rh_fifo``)
     - 2 x 1 x 680
     - parity, and two copies of the tag, each with its own parity (MEMORY 5)
   * - write engine
     - status and MSI tracking (``rh_write_response`` ``u_status_track``, ``u_msi_track``, ``rh_fifo``)
     - 2 x 8 x 9
     - parity, and two copies of the tag, each with its own parity (MEMORY 5)
   * - write engine
     - W burst, W line and W beat queues (``rh_write_issue`` ``u_w_burst_queue``, ``u_w_line_queue``, ``u_w_out``, ``rh_fifo``)
     - 8 x 50, 4 x 576, 4 x 597
     - parity, with no tag (MEMORY 5)
   * - write engine
     - response tracking memory (``rh_write_response`` ``u_track``, ``rh_ram_1r1w``)
     - 256 x 64
     - SECDED (MEMORY 5)
   * - write engine
     - job buffer bounds (``rh_write_engine`` ``job_buffer_base_q``, ``job_buffer_end_q``)
     - 4 tags x 4 buffers
     - none, control only
   * - write engine
     - line check stages, ring queue stage line and packer token line (``rh_write_line_check`` ``line_s1_q`` to ``line_s3_q``, ``rh_write_ring_queue`` ``stage_line_q``, ``rh_write_packer`` ``token_data_q``)
     - one entry each
     - none, one-entry registers
   * - recovery controller
     - row filter output beat (``rh_recovery_row_filter`` ``out_beat_q``) and splice tail line (``rh_recovery_splice`` ``tail_q``)
     - 1 x 1,039, 1 x 512
     - none, one-entry registers
   * - recovery controller
     - saved job fields (``rh_recovery_arith`` ``store_q``)
     - 43 x 64
     - none, control only
   * - top
     - write stream skid stages (``rh_qae`` ``g_wr_skid`` ``u_wr_skid``, ``rh_skid_stage``)
     - 2 streams x 2 x 521
     - parity, a failing beat reaches the write engine poisoned (MEMORY 5, the stream's FIFO number)
   * - top
     - register stages between units (``rh_stage_register``, ``rh_handoff_stage``, ``rh_job_stage``)
     - one entry each
     - none, one-entry registers
   * - interrupt controller
     - MSI line (``rh_irq_ctrl``)
     - 1 line
     - none, one-entry register

What is not run
---------------

* ``make pnr`` was not run as a whole. One unit at a time, ``rh_ras``, ``rh_irq_ctrl``, ``rh_registers``, ``rh_table_bank_queue`` and ``rh_sort_leaf_fill_leaf0`` to ``_leaf14`` passed (``rh_irq_ctrl`` and ``rh_registers`` again after the soft reset mends, with the final configuration), ``rh_sort_read_rank``, ``rh_sort_writer``, ``rh_partition_scatter``, ``rh_ram_banked`` and ``rh_job_sequencer`` failed, and the other 22 cell types were not run, with the figures and the configuration of each run in the README (Layout). ``make gatesim`` ran on every unit up to the page decoder. The top-level test on gate-level netlists (``make gatetop``) passed with four small units and failed with the front end and the read engine (Known issues).
* ``make synth`` was run for the whole ``rh_qae`` from a clean cache on the tree before the page decoder's mend, and on the page decoder alone after it. Its figures are in the README's synthesis table.
* Every unit checker module is bound in the top-level testbench as well as in its unit's bench. ``dv/top/files.f`` takes the checker file list of every folder of ``rtl/`` (``rh_*_checkers.f``), so the assertions of the common FIFO, handshake, RAM and scrubber checkers, the register, interrupt and RAS checkers, the front end, arbiter, sequencer and recovery checkers, the read engine and drain, decoder, hash unit, table, filter, partitioner, sort, write engine and register stage checkers run in every top-level run. The recovery checkers have no unit bench and run at the top only. Each checker holds its assertions off until it has seen its own reset input low at a clock edge, because the registers start random and the units' resets come from synchronizers that start random too. The checkers carry no line coverage points (the coverage report leaves them out), and their cover properties are kept. With the binding, 35 top-level runs of every kind (build and probe, filter, partition, sort, SMJ, recovery, reset, ABORT, containment, RAS and mix) passed, and the other top-level runs were not run with it.
* The scrubber is run at the top on the hash table buckets only (the ``scrub_*`` runs). Its chunk reads and write-backs, and their races with inserts and chain walks, are checked in the ``hash_table`` bench alone.
* A corrected descriptor or parameter block line is shown to reach FLAGS bit 2 in the ``read_engine``, ``frontend`` and ``sequencer`` benches only. No run corrects such a line of a PROBE that the recovery controller takes, whose report starts its CORRECTED flag from the mark the PROBE was dispatched with, because no unit bench holds the controller.
* The protocol models were written while the RTL was being written, not before it.
* Parity errors of the merge join's queues are injected in the ``sort_join`` bench only. In the sort unit they take the ports that a disorder with poison takes. A probe run of ``sort_unit``, not kept, forced a flip on a result queue entry in the middle of an inner SMJ and saw the job end four cycles later with ECC_ERROR and ERROR_ADDRESS 0, one parity event (KIND 3, UNIT 7, MEMORY 5, FIFO 36) counted as uncorrected, and a clean SMJ after it. No top-level run injects them, because MEMORY 5 injection reaches only the write engine's status queue.

Known issues
------------

Each line is a feature not yet built, a failing test, a missed or unmeasured target, or a weakness found by a run or by reading the design.

* ``mix_random_3`` failed in the previous release because the write engine learned of a soft reset only from the sequencer's abort, three cycles after the CONTROL write was answered, and issued one more burst of the running job meanwhile. The engine now drops data writes from the cycle of the answer and sends later beats with no strobe, the run passes, and ``write_engine.soft_hold`` reproduces the fault in the unit. The top-level write monitor now follows the Reset section, so an address presented in the answer cycle and a late status or MSI line with every strobe off pass, and every other write after the answer still fails. We did not count how often the soft reset runs meet that cycle. The reset hangs of the previous release (``partition_errors``, ``reset_first_cycle_soft``, ``reset_first_cycle_ring``, ``mix_reset_soft``, ``mix_reset_ring``, ``mix_random_1`` and ``mix_random_2``) came from the write engine losing a pending-write count when a B response and a dropped line of one job arrived in the same cycle after an abort, and those runs pass on this release (``write_engine.abort_lines`` reproduces the fault in the unit).
* The recovery controller reads every input twice (a counting pass, then the copy). Dropping the counting pass needs the BUILDs' ROWS_IN saved by the sequencer, so the scratch check before any write would otherwise weaken. The sort-merge fallback copies each depth-3 pair once more through the row filter before the sort unit reads it, and its rate was not measured. No recovery unit bench exists, so the recovery checkers are bound in the top-level bench only, and the recovery controller's share of mutants was not drawn, because the table's control and datapath halves were full and a larger draw adds rows of the larger units first.
* Merge rates under 3.6 records per cycle. The last pass is timed from its first scratch read to its last output beat (Merge-pass rate and SMJ runs), which counts the leaves' first latency and the tree's fill that the output lines alone left out. With reads and write responses at 200 cycles, the worst of four seeds (``make rates``) of the last pass of a two-pass SORT of 16,384 records with a null array is 3.070 (random), 2.885 (presorted), 2.767 (reverse-sorted), 2.869 (equal) and 2.930 (16 distinct keys), and at 900 cycles 1.826 and 1.864 (random and presorted, ``sort_merge_far_*``), from one run of ``make rates`` on the final tree. The three-pass SORTs of 69,632 records reach 3.523 on random keys and 3.494 on reverse-sorted keys, both listed, and 3.615, 3.623 and 3.604 on presorted, equal and 16 distinct keys, which pass on all four seeds. Without a null array ``sort_rate_random`` reaches 3.209 and ``sort_rate_presorted`` and ``sort_rate_equal`` 2.991, all three listed. The read engine picks a burst only while its AR register is empty, so it issues at most one burst every two cycles (``read_engine.leaf_issue``), and late bursts of the stream being drained hold finished read slots.
  The direct leaf landing of the plan was built and measured in this release and left out of the design. Leaf bursts went from the R channel straight into their run-buffer chunks, each chunk counted its arrived lines, the read engine picked and issued a burst every cycle and measured its own read latency, and each leaf's lines in flight were capped at that latency plus one burst, with a leaf the tree waited on granted first. At the top it measured 2.632 (random), 2.997 (presorted), 2.846 (reverse-sorted), 3.044 (equal) and 2.534 (16 distinct keys) on the two-pass SORTs, ``sort_rate_random`` 2.655, 1.641 and 1.752 at 900 cycles, and 3.497 to 3.566 on the three-pass SORTs, so it lowered random and 16-value keys by about 0.5 and took the passing three-pass presorted, equal and 16-value runs under 3.6. In the last pass all 32 leaf commands were in flight almost all the time, taken by the top-ranked leaves up to their cap, so a leaf needed next waited for a latency. Two changes to the grant (a stand-in grant for the lowest leaf with few chunks, and a cap from each leaf's recent drain) were tried and lowered other key orders. The read engine's earlier failure to pick every cycle was found: a free slot was counted taken only at its allocation, a cycle after the pick, so two picks in a row could take the front end's reserved slot. The scratch layout with each block's null line ahead of its records, and a run's first request of its null line and three record lines, were not built.
* An inner SMJ re-read of a build group starts at most two lines before the group and stops after the line of the first record past it (``sort_unit.smj_reread``, 662 lines for a 661-line group, and ``smj_group_reread``, one line before and two after). The other side-B leaf requests the group's head as soon as the tail has been issued, and the re-read run makes 0.792 pairs per cycle (``sort_unit.smj_reread``).
* A merge leaf or join side that takes a record below the one before it fails the job with SORT_ORDER (``sort_core.tree_disorder``, ``sort_join.disorder``), and the sort unit ends the job without waiting for the tree. The tree itself still stops on such a run, because the banks of one node side drift apart until a full bank holds back the side's input while another has too few entries to pop. On the previous design ``tree_disorder`` hung the tree on every reversed run, and ``disorder`` found that a join with one displaced record ran to its end and reported SUCCESS. The top-level ``sort_order_*``, ``smj_order`` and ``contain2_smj_order_join`` runs and the ``sort_unit`` runs ``smj_damage_*`` damage a sorted run before it is read back, and the top-level ``merge_tree_parity_*`` runs inject MEMORY 12. A probe that forced the tree's order error in the middle of a merge pass of ``sort_unit.rows_4097`` saw the job end one cycle later with SORT_ORDER, and was not kept. A read fault or front-end abort that met a settled report used to give a second settled report of the job, which the sequencer ignored. The write engine now drops a settle or abort for a job that is not open or whose report is being picked (``write_engine.double_settle``), and the top-level runs ``edge_read_fault_end`` and ``edge_abort_completion`` sweep faults and ABORTs across a job's end. The sequencer and write engine checkers, with the new ABORT and write-fault rules, are now bound at the top as well.
* The merge tree is large: one merge node is 50,599 cells before buffering with 8,272 flip-flops, most of it in its 4-deep record banks, so the 15-node tree is 758,985 cells. With 3-deep banks the tree reaches only 3.64 records per cycle on random keys (``sort_core.tree_rate_random``, tried and not kept), so the banks stay at four. The parity of the banks and output queue and the order check at the leaves (64 two-stage compares and a held record per leaf) came after that synthesis, and their area was not measured. The top-level simulation runs at about 1,300 cycles per CPU second with the sort unit in. The sort unit outside its merge nodes is 1,258,421 cells before buffering with 177,459 flip-flops and 98 macros (1,411,739 cells and 227,325 flip-flops as one netlist before this release's cuts). The 16 leaf drains (629,584 cells) hold most of it, then the run buffer with its 16 banked RAMs (298,718) and the bitonic network (91,129). The leaf drains' line copies, the run buffer's 16 scrubbers (a write-back register and a written flag per word in each slice), the read rank and the chunk list tables hold most of the remaining flip-flops (``make synth``).
* ``syn/synth.py`` is 376 lines, with 131 more in ``syn/flow_files.py``, against the few short scripts the project aims at. The mutant, bench and coverage scripts were cut from 1,202 to 1,004 lines.
* The top-level scatter pass measured 1.22 and 1.18 records per cycle at fan-out 16 and 256, the worst of four seeds with reads and write responses at 200 cycles (``make rates``; ``partition_rate_16`` and ``partition_rate_256`` are listed, as the runs require 3.6 and the plan 4). Every partition line leaves as a one-line burst and the write engine tracks 64 writes per job, so a job writes about 64 lines per write latency: ``partition_rate_256`` measured 2.28, 1.21 and 0.62 at write latencies of 100, 200 and 400 cycles. The partitioner alone measured 3.90 and 3.93, and its RAM is about 54 KB against the 32 KB of the plan.
* FILTER measured 7.01 rows per cycle at the top level (``filter_rate``, half selected on one 64-bit key, worst of four seeds) and 7.90 in its own bench (``filter_unit.rate_half``, listed), against 8, because at half selection the records and the bitmap need 65 bytes per cycle of the 64-byte write channel. At a quarter selected it took 63.90 bytes per cycle in (``filter_rate_quarter``, worst of four seeds, listed). Probes of that run, made while writes were answered after a quarter of the read latency, found that the read engine issued no reads for 416 cycles while its reassembly buffer waited for a burst that the memory model returned late, which left the port idle for 45 cycles, and that the write engine and filter unit never held the decoder back. With the model's response reordering off the run measures 64.00.
* Timing at 600 MHz fails after two attempts, so ``make synth`` fails, which it now does whenever the worst setup or hold slack is negative. ``make synth`` on the whole ``rh_qae`` (before the page decoder's mend) gives a worst setup slack of -1,291.3 ps and a worst hold slack of +64.7 ps (README, synthesis table), and every failing path lies in the sort unit or at its boundary. The abort and the join reach the run buffer's read requests combinationally (-1,291.3 ps), the pass geometry's arithmetic fails by 1,089.7 ps from register to register, the paths to the run buffer's allocation pins and the drains' grants and clears by up to 618.3 ps, the top's paths into the sort unit's abort and job start by 1,044.9 and 1,026.2 ps and those from its inject-taken outputs into the top's inject stages by 945.9 ps. The run buffer arbitrates its 16 read requests and updates its chunk list in the cycle they arrive (-732.0 ps), and a leaf drain takes the job's ``wide`` flag straight into a carry chain of record offsets (-667.8 ps). A registered leaf read handshake (wants and grants from flops, with requests in flight) passed every ``sort_*`` and ``smj_*`` top-level run and the merge stress runs, and register stages for the sort unit's abort, job start, clears, geometry and inject-taken outputs were begun, but neither was synthesized, checked against its unit benches and mutants, and finished in time, so both were left out. The page decoder now meets it (+121.8 ps, from -32.8): its failing path came from a column's ``buffer_ready``, late through zero tests on the parser's wide counters, which the parser now keeps as flags updated with their counters. The sort writer (0.0 ps), the write engine (+1.0 ps), the read engine (+1.8 ps) and the partition scatter (+2.1 ps) meet it with no margin for wires (the write and read engine figures from ``make synth SYNTH_TOP`` of each on the final tree). Yosys merges flops with the same input, so the per-destination copies of a broadcast register become one flop before placement.
* The page decoder is 335,639 cells before buffering with its four columns, with 41,794 flip-flops and 72 macros (``make synth``; 322,639 cells and 37,210 flip-flops before this release's timing changes, which added a spare row register of 2,083 flip-flops and an aligned group register in each unpacker). The unpackers, value queues and line buffer prefetch hold most of its flip-flops, and the shifters and SECDED logic most of its gates. Sharing the shifters between columns would lower the rate of narrow multi-column jobs. Each null bitmap buffer decodes and re-encodes all 8 words of a line for its scrubber alone. The write engine went from 210,573 to 140,353 cells and from 36,940 to 21,197 flip-flops (``make synth``).
* The page decoder's null bitmap buffers are scrubbed only while their column's unpacker is idle, because the unpacker keeps its bitmap line in the buffer output, which a scrub read would replace. The other SECDED memories scrub in their RAM wrappers, whose written-word flags take 18,824 flip-flops across the design (counted in the elaborated ``rh_qae``). A walk after reset that makes every word a valid codeword would need 936, and was tried and left out: an armed flip had to wait for the walk to pass its word, which broke ``sort_unit.inject_single``, and a word written by a job and hit by an uncorrectable upset before the walk reached it would have been rewritten without a report.
* An MSI line that the interrupt controller holds for the write engine is dropped when its ring's reset begins, and counted in the ring's RESET_BUSY while it is held. Because the drop comes in the cycle of the RESET answer, no top-level run can show RESET_BUSY held by that line. Only ``frontend.reset_irq_busy`` shows it. The top-level port checks of ``reset_msi_held`` and ``reset_hold_*`` cannot see when the engine took an MSI, so they allow one MSI of a reset ring after the answer and none after its RESET_BUSY reads clear. They tell a ring's writes by address, and a reset ring's MSI address stays the same when it is set up again, so an MSI that came only after ENABLE was written again would not be caught.
* The top monitor counts one cause (a status response or an IRQ_STATUS write) for each MSI. Requests made while an MSI is in flight are merged into one more MSI, and in ``reset_msi_held_sweep`` the monitor counted 66 MSIs without a cause that the merging allows. That run gives the count back after each MSI and checks MSIs against requests itself. Other runs keep the monitor's check.
* The soft reset begins in the cycle in which the CONTROL write's response is first presented, ahead of its answer when BREADY is low, because the write engine's hold must come from a flop in the answer cycle. Status and MSI responses are marked late only from the cycle after the answer, so those taken before it set their flags (``soft_reset_flag_edge``). A ring stopped by a descriptor read error raises no event once the front end's soft reset has begun, so an error response taken a few cycles before the answer can leave ERROR clear. No run reaches that case.
* A status or MSI line that the write engine takes during the soft reset hold is never issued. Its answer is marked as late, so the front end takes it as no status write and it raises no flag.
* A recovery that fails empties both write stream skids in its report cycle, and no splice prefix is armed while an abort is pending. The splice runs reach the sub-partition PROBE and the copy of a saved BUILD. The sort-merge fallback's join pass arm is covered by the same gate on reasoning only, because no run aborts it in that window. The splice runs find their cycle by reading the recovery controller's and sequencer's state encodings by hierarchical reference, so a change to those fails them with the cycle reached rather than passing them. The write packer drops an aborted stream's bytes only until a beat marked last, so a unit stopped by an abort before it sends its last beat relies on the skid flush. That was not looked into further.
* Parity errors of the write engine and front end queues are injected in the ``write_engine`` and ``frontend`` benches (``parity_jobs``, ``parity_rings``, ``parity_drop``, ``parity_w_owner``, ``parity_w_rings``, ``parity``, ``slot_parity``, ``param_parity``, ``status_word_parity``), and at the top only on the two status queues. Only the ``sequencer`` bench shows the saved BUILD list's event, for a corrected read. A W beat is checked by check bits of its own before it is presented, so a flip of only the FIFO's stored parity bit of a W beat queue entry fails the beat's owner while the beat is sent as it stands. A status or MSI line whose two owner copies are both damaged (three flipped bits or more) is not written, and its ring, taken from the last line its queue took, is answered as for a failed write (``write_engine.parity_lost_owner``); no top-level run reaches it. The corrected flag of a line buffer read is checked in the settle report of the ``write_engine`` bench (``corrected``), and no top-level run checks that it reaches FLAGS bit 2.
* The write engine now drops a burst or line that fails parity and charges W path errors to their owner. The runs ``write_engine.parity_drop``, ``parity_w_owner``, ``parity_w_rings`` and ``corrected`` and ``hash_table.retire_count_cycle`` were run on the RTL before these changes and fail there, and pass on this release, as do the other ``write_engine`` and ``hash_table`` runs and the top-level recovery, ``parity_write_status``, ``parity_front_end``, ``ecc_double_bit``, ``ecc_error_address`` and ``mix_fault_isolation`` runs (31 runs). The drop decision follows the grant in the cycle of the pop, and the W beat is checked by an XOR over its 577 data and strobe bits before it is presented. Neither the write engine nor the split table bank and recovery controller were synthesized again, so their figures in the README's synthesis table are from before these changes.
* The page decoder fails a job on a poisoned line itself and never sends poisoned rows, so the poison paths of the filter unit, hash unit, partitioner and hash table are exercised only in their own benches.
* A table FIFO parity error is logged, and fails its job, with the number of the FIFO it was found in (``hash_table`` runs ``queue_parity`` and ``result_parity``). Every retirement subarray reports its own ECC events, so several read errors in one cycle are all counted (``hash_table.retire_count`` with eight flips armed through the injection port, and ``retire_count_cycle``, which forces the corrected flags of every subarray in one cycle of several reads, because the armed flips of ``retire_count`` were never read in one cycle and that run also passes on the previous RTL). Every table bank reports its left bucket half, right bucket half and overflow chunk RAM as events of their own, so the two or three errors one bank finds in one cycle are all counted (``hash_table.bank_count_cycle`` forces the corrected flags of every bucket half and chunk RAM in a cycle in which one bank reads both halves and a chunk, and counted 5 of 11 reads on the previous RTL). The table sums two collectors' reports and carries a count above the report's 63 into the next cycle, and no run finds more than 63 errors in one cycle, so that carry is not exercised. The ERROR_ADDRESS of the other ECC_ERROR cases follows the poison rules: the line for a parameter block line (``descriptor_poison``) and for a page or record line, the page for a bitmap word (``page_decoder`` runs ``errors_*`` and ``ecc``), MEMORY and the log address for a bucket or chunk word (``ecc_double_bit``, ``scrub_leaves_uncorrectable``, ``hash_table`` runs ``scrub_*_double``), and 0 for the partitioner, the sort unit and the saved BUILD list, for which the rules give no address. A retirement buffer word and a value queue entry are not checked for it by any run.
* CI (``bash .ci/run``: lint, elab, test, mutants, coverage and formal) must stay within 120 core-minutes (7,200 CPU-s), so that it finishes on a two-core machine within the 120-minute wall-clock limit, and after two attempts it does not. The rehearsal of this release's final tree, with two layouts of 2 cores each running beside it for most of its time, passed in 2,727 s and took 13,497 CPU-seconds (225 core-minutes): test runs 7,031 CPU-s, bench builds 3,048, mutants 2,129, formal 660, elaboration 389, lint 129 and the coverage report 31. The soft reset runs added in this release take about 110 CPU-s and the five merge stress runs of the release before about 340 on a quiet machine, so most of the rise is the load beside it, which was not measured apart. The rehearsal of an earlier tree, ``bash .ci/run`` on a clean clone with an empty HOME on an 8-core machine with nothing else running, passed in 1,272 s and took 9,768 CPU-seconds (9,324 user and 444 system, by ``/usr/bin/time``), 163 core-minutes: test runs 5,700 CPU-s, bench builds 1,936 (167 verilating, 1,769 compiling), mutants 1,314 (1,158 of them building), formal 387, elaboration 252, lint 96, the Verilator runtime 56 and the coverage report 31. The 29 runs added for the MSI and write lines across resets took 388 CPU-s. The previous rehearsal took 8,495 CPU-s. On a quiet machine ``build_probe_inner``, ``sort_one_pass`` and ``filter_rate`` took 41 CPU-s together on this release's bench and 44 on the bench before the mends, and up to a fifth more inside the rehearsal, so the rest of the rise does not come from the design. The single-port RAM wrapper ``rh_ram_1rw`` is now built as one shared class with public ports (``dv/scripts/sim.vlt``), which took the top-level bench's C++ from 196 to 158 MB and its compile from about 617 to 445 CPU-s, and made ``mix_random_1`` about 6% faster, through smaller code rather than fewer instructions. Mutant M50 now names ``top.recovery_signed_bucket``, whose control and mutant runs cost 23 CPU-s against about 390 for ``recovery_signed_keys``. Sampling ``top.mix_random_1`` and ``top.recovery_smj_fallback`` with ``perf`` put at least 97% of their time in the RTL's evaluation and about 0.1% in the monitors, memory model, covergroups and C model, and about 2 s of every top-level run goes to Verilator's registration and write-out of the coverage points. A faster C++ optimization level (``-O2``, ``-Os``), ``-O0`` for the unit benches and more shared classes were tried and saved nothing in all. Every unit checker is now bound in the top-level bench (What is not run), which adds CPU to every top-level run. Five sample runs were each run twice on the build without the binding and on the build with it, in turn, on a machine shared with other builds, and the lower CPU seconds of each pair were 22.5 and 21.5 (``build_probe_inner``), 4.7 and 5.6 (``sort_one_pass``), 6.9 and 7.8 (``filter_rate``), 21.2 and 23.8 (``partition_rate_16``) and 49.5 and 61.3 (``mix_random_1``), 105 and 120 in all, or 14% more, against the 10% aimed at. Two runs of one build differed by up to 30% with the load, so the figures per run are not firm. The cost is spread over the checkers rather than held by one. Each concurrent assertion is evaluated in every cycle, idle units included, and a profile of ``partition_rate_16`` put about 2% of the run each in the checkers of the 16 table banks, the order checks of the 15 merge nodes and the copies of the values that the assertions sample. The bench builds took 101 CPU-s to verilate and 696 to compile with the binding, against 92 and 643 without it.
* ``make pnr`` fails. It lays out the 46 cell types of the hierarchy unit by unit, each parent with its units as blocks whose LEF views have placeholder pin positions and whose timing models are of the slow corner at both corners. 19 passed one at a time, none with the final configuration, 5 failed and 22 were not run (README, Layout). The minimum input delay of 166 ps is measured from the ideal clock edge, and the clock insertion delay inside a unit is about 350 ps at WC, so every input bit that reaches a flop or macro needs a chain of hold buffers. The flow's default cap on buffers stopped hold repair on ``rh_ram_banked`` (-189.5 ps at a macro's write data) and ``rh_sort_read_rank`` (-136.5 ps). The configuration now lets the repair insert as many buffers as the unit has cells, repairs after global routing, where the clock nets' resistance is priced as routed, and holds the clock pin to the middle of an edge, and this was not shown to route. ``rh_sort_read_rank`` and ``rh_sort_writer`` reached detailed routing with 14,421 and 16,509 violations and ``rh_partition_scatter`` ended global routing congested, at 40% utilization. Two detailed routes were ended by the kernel for memory (12 to 16 GB each with other layouts running). ``rh_job_sequencer`` could not place a clock buffer between two register files (DPL-0036), and narrower row halos round its macros made its power grid fail instead (PDN-0179). ``rh_ram_banked`` at the run buffer's parameters also misses setup once placed: its read path runs from the macro through the SECDED decoder to the ``read_correctable`` and ``read_uncorrectable`` ports, about 1,230 ps of logic and wire after placement plus the macro's 218 ps access, against the 1,334 ps that the 333 ps output delay leaves, so it misses by about 113 ps even before the clock tree (WNS -423 ps after repair at global routing). Mending it needs an output register, which adds a cycle the run buffer would have to take, or a faster decoder, and neither was done. The units of 60,000 cells and more were not laid out, because at the flow's pace on this machine they take hours and more memory than it has, and no reduced size was set for them. Slack after routing is computed from parasitics estimated on the global routes, because the platform has no extraction rules, so it is not sign-off extraction.
* The gate-level reset check (``make gatesim``) ran on the buffered netlists of every unit up to the page decoder with its columns (42 netlists) from a ``make synth`` of the tree before this release's RTL changes, and again after the last RTL change on ten of them (``rh_ras``, ``rh_registers``, ``rh_ram_banked``, ``rh_job_sequencer``, ``rh_partition_scatter``, ``rh_sort_merge_node``, ``rh_job_frontend``, ``rh_table_bank``, ``rh_recovery_controller`` and ``rh_write_engine``), and on ``rh_job_frontend``, ``rh_recovery_controller`` and ``rh_write_engine`` once more after the mends of the write lines across resets (``make gatesim GATE_TOP=<unit>`` on their ``make synth`` netlists) and on the routed ``rh_irq_ctrl``, and after the soft reset mends on the routed ``rh_irq_ctrl`` and ``rh_registers`` and the ``make synth`` netlists of ``rh_read_engine``, ``rh_write_engine`` and ``rh_job_frontend``, with every input held at 0 during and after reset, and found no unknown output outside payloads whose valid was 0 (README, Layout). ``rh_partitioner`` with its three stages was stopped at 3.8 GB in Icarus, and ``rh_hash_table``, ``rh_sort_unit`` and ``rh_qae`` were not run.
* The top-level test on synthesized netlists (``make gatetop``) passed ``build_probe_inner`` and ``sort_one_pass`` with ``rh_registers``, ``rh_irq_ctrl``, ``rh_ras`` and ``rh_job_sequencer`` as netlists and with ``rh_job_frontend`` alone as a netlist, and again after the soft reset mends with ``rh_registers`` and ``rh_irq_ctrl`` and with ``rh_job_frontend`` alone. It takes whatever netlists ``make synth`` left in ``build/synth`` and does not check that they match the RTL, and it leaves out the checker binds whose module is no longer built from RTL only when they are written as ``bind <module>``, not as a bind to an instance path. It models the two flip-flop cells that the netlists use with clocked processes (``syn/gate_cells.v``), because with the platform's own models Verilator returned every AXI-Lite read of ``rh_registers`` one read late, while Icarus read the same netlist correctly, and the cause was not found. Before the soft reset mends, and not run again since, with ``rh_job_frontend`` and ``rh_read_engine`` as netlists both runs failed, because the decoder found page errors (PAGE_ERROR, DETAIL unit 2) in the lines it was given, and with ``rh_read_engine`` alone no job completed after its first 16 read bursts were answered. It was not found whether the netlists, the read engine's 72 register-file macro models or the simulation causes it. The larger units were not run as netlists in the top-level bench, so the sort unit, the hash table, the partitioner, the page decoder, the filter unit and the write engine have no top-level gate-level test.
* The top-level check that a flag set wins over a clear in the same cycle depends on hitting that cycle and only notes a miss. The interrupt bench (``irq`` run ``set_wins``) checks it deterministically.
* The front end checks its parameter block buffer until the job is offered to the sequencer, because an offer must not change, so a line damaged while the offer waits is passed on as good. The selected job's descriptor copy next to the buffer (one entry) has no parity. A damaged status word is written to the descriptor address as stored, and its release flag is used at completion before the word is checked.
* In the front end's read and status queues two flipped bits in one copy of an entry's tag keep its parity good, so the entry is routed by a wrong tag: a descriptor read sent to another ring leaves its own ring waiting for ever, and a parameter block read leaves its ring's outstanding flag set. An injected DOUBLE flip lands on the second copy, which is not used for routing, so ``contain2_parity_double_front_end`` and ``frontend.inject_double`` pass, but an upset of two bits in the first copy is not covered. A cross-check of the two copies would find it and was not built, because the Poison section says a DOUBLE flip in a parity memory is not found. Found by reading the design while mending that run's hang.
* The parity bits of a job tag's status word that was never written start unknown after reset, so a status sent to such a tag could read as damaged. No legal sequence sends one, and no run shows it.
* The read engine sends a beat entry's parity event on the same port as the reassembly buffer's events, after them, and counts the events that wait up to 15. More than 15 in a row behind buffer events would lose counts. Found by reading the design, no run shows it.
* A merge node reports a damaged bank head once, when it reaches the head of its bank, and the output queue of the tree checks an entry when it is popped. Injection into the output queue needs a cycle in which the tree's output is written and no node is, which ``sort_core.tree_inject`` does not reach, so that path is not run.
* The probe rate (3.44 per cycle, worst of four seeds) is measured with no backpressure on the manager port.
* The partitioner's write-combining proof is bounded at depth 8 with two lanes, two used partitions and plain RAM models, and reaches neither an assembled line nor a whole buffer filled and flushed, so its line checks are not exercised. The read engine's order proof stops at depth 16, before two bursts of one ID are out at once. The merge node proof is bounded at depth 10 with flush held low, and the front end's status ownership at depth 20 (Formal proofs).

* The sort unit's record queues, holds and packers outside the join carry parity (MEMORY 5, FIFO numbers 0 to 25), and the runs ``sort_unit.parity_*`` flip one bit in each of them. The writer's hold is never filled by a SORT, because a merge tree beat is short only at the end of a run, every run but the last of a pass is a whole number of 256-record blocks, and the last run's short beat closes the pass. So ``parity_writer`` finds no held record to damage and is listed, and the writer's parity check is reached by no run. The new checks were not synthesized, so their effect on the leaf drain's and the bitonic network's timing is not known. Each check is registered and reads stored data, and each parity is taken from registered data, except in the leaf drain, where a record's parity is taken from the parities of its queued words and then takes its poison bit, one gate after the poison that the line's own parity check sets.
* The sort unit's side B rewind, read grant and error report are modules of their own (``rh_sort_side_b``, ``rh_sort_read_schedule``, ``rh_sort_errors``), which leaves ``rh_sort_unit`` at 605 lines of logic, about the 600 of the house style, so a further port or stage in it needs another cut. ``rh_sort_pass_control`` is at 587 after its store selection and row division became ``rh_sort_pass_stores`` and ``rh_sort_row_divide``. Six more files are past about 600 lines of logic and were not split: ``rh_partitioner`` (753), ``rh_partition_combine`` (665), ``rh_hash_table`` (662), ``rh_write_engine`` (651), ``rh_job_sequencer`` (650) and ``rh_page_decoder`` (644), counted without comment and blank lines.
* A DOUBLE flip on MEMORY 5 lands on the status line's strobes of bytes 0 and 1, as the Poison section now places it, so the status of that job is written without its CODE and FLAGS bytes and nothing is logged (``contain2_parity_double_write``). That is what parity allows, and it leaves the software's status word in those two bytes.
