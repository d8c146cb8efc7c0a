Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and the plan. Each finding was worked as a concrete failing case, the plan was fixed, and each fix is covered by a test or run named below. Findings R12 and later came from our own measurements, the protocol model and a second reading of the plan. A row whose covering test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - R1
     - A not-owned descriptor read suspended the whole ring, so a prefetched PROBE never ran. A doorbell written while the not-owned read was in flight was lost.
     - hang
     - A not-owned read stops prefetch only, and jobs already prefetched still run. A not-owned copy whose read predates a doorbell is read again at once.
     - top runs doorbell_race and last_job_other_busy; frontend runs doorbell_race and batch_busy; make model (ring_fault_doorbell_race)
   * - R2
     - Plain 4-way buckets overflow near a tenth of capacity on uniform keys, so every probe went through recovery.
     - target missed
     - Two candidate buckets per key in the two halves of one bank, read in one access, insert into the less loaded one.
     - top runs half_fill_1 to half_fill_3; hash_table runs fill_seed1 to fill_seed3 and rate_half_fill; top run probe_rate
   * - R3
     - A ring of two descriptors, or a chain looping back, read a running descriptor again as owned and ran the job twice.
     - duplicate rows, write to a descriptor not owned
     - The front end never reads a descriptor that is running or whose status write has no response.
     - top run small_rings with the ownership monitor; frontend runs ring_basic and chain; make model (rings of 1 to 3 descriptors)
   * - R4
     - PARTITION of narrow keys writes many times its input bytes, so buffer checks sized on input bytes failed or overflowed.
     - writes past a buffer
     - Every size is rows times record size. PARTITION checks its exact output size before writing. Recovery checks 8 x (B + P) x (record size + 1) + 16,384 bytes of scratch before it writes anything outside its copies.
     - partitioner run capacity; top runs partition_capacity (outputs 0, 1 and 2 at capacity and one byte short, out-of-buffer monitor on) and partition_capacity_narrow (8-bit and 32-bit key pages with implicit row identifiers, output 0 at rows times 16 bytes and one record short, nothing written, not yet run); sort_unit runs scratch_short and scratch_short_pages; top run recovery_scratch (scratch exactly at the bound and one byte short, record and page probe input)
   * - R5
     - SMJ on unsorted inputs emits in key order, not probe order.
     - every SMJ mismatches
     - SMJ output order is key, then probe row identifier, then build row identifier.
     - sort_join runs inner_random, semi_random and anti_random; sort_unit runs smj_inner, smj_semi and smj_anti; top runs smj_inner, smj_semi and smj_anti
   * - R6
     - A BUILD failed mid-way left a valid table, and the next PROBE succeeded with rows missing.
     - silent wrong join
     - A BUILD that does not succeed, and a PROBE failing after recovery cleared the table, mark the table invalid. A PROBE on an invalid table fails with TABLE_ERROR.
     - top run build_fail_then_probe (a BUILD failed by a CRC error and one by SLVERR, each followed by a PROBE that fails with TABLE_ERROR); sequencer run directed_s1; top runs recovery_bus_error, recovery_abort, recovery_scratch and recovery_overflow (table invalid after a failed recovery); top run scrub_leaves_uncorrectable (a PROBE failed by an uncorrectable bucket word leaves the table invalid and the next PROBE fails with TABLE_ERROR, listed as a known failure for its ERROR_ADDRESS)
   * - R7
     - Sixteen merge leaves sharing the read slots under a per-stream cap either deadlock or run at about 1.1 records per cycle.
     - deadlock or target missed
     - Credit streams (front end and leaves) get a burst only when their destination has room for all of it. Decoder columns share slots under a cap, and one slot is kept for the front end.
     - read_engine runs stall and leaf_slots; make model (reassembly, reassembly_fault_last_slot); sort_unit runs rate_random, rate_presorted and rate_equal with a behavioral read engine (rate_presorted fails, Known issues); the top runs sort_rate_random, sort_rate_presorted and sort_rate_equal
   * - R8
     - A per-ring reset in mid-job let the aborted job write status into a descriptor that software had already reposted.
     - write to a descriptor not owned
     - A job aborted by a ring or soft reset writes no status, flag or MSI, and the ring is reset-busy until its traffic has drained.
     - top run reset_ring with the ownership monitor; frontend runs ring_reset and ring_reset_s2
   * - R9
     - The reassembly buffer and run-buffer leaves take a read and a write every cycle on single-port macros.
     - targets missed
     - Run-buffer leaves are banked by line. The drain lanes never read the bank that the write stage uses in the same cycle, so the run buffer's banks need no write skid, and the banked wrapper keeps one for its other users. The reassembly buffer is built from one-read one-write register-file macros (72 of fakeregfile_128x64), which take a read and a write in one cycle.
     - read_engine run rate; common_ram banked runs; the RAM checker asserts that no single-port bank sees two accesses in a cycle, and the sort unit's checker asserts the run buffer's write ready on every write
   * - R10
     - The partition write-combining buffer with eight banks conflicts in most cycles.
     - rate missed
     - Bank by record slot and partition, 16 banks or more, with a conflict queue per lane.
     - partitioner runs rate_16 and rate_256; top runs partition_rate_16 and partition_rate_256 (the first is a known failure at 3.58 records per cycle against 3.6)
   * - R11
     - A semi or anti SMJ with all keys equal re-reads the build group for every probe row.
     - unbounded cost
     - Semi and anti joins decide per key group without re-reading.
     - sort_join runs all_equal_semi and all_equal_anti (8,192 rows a side, no rewind, cycle count checked); top runs smj_equal_semi and smj_equal_anti
   * - R12
     - Two-choice insertion into 4-way buckets, 512 per half, reached its first overflow at 0.50 to 0.59 of capacity on uniform random keys with the specified hash (six seeds), so a half-fill build overflowed on some seeds.
     - target missed
     - Buckets hold 8 ways, 256 per half, so a probe compares 16 ways. The same experiment gives 0.75 to 0.80.
     - hash_table runs fill_seed1 to fill_seed3; top runs half_fill_1 to half_fill_3
   * - R13
     - The protocol model found that a ring reset ending while the ring stays enabled fetches the descriptors that software has not yet reclaimed and runs a job a second time.
     - duplicate job
     - A ring reset clears the ring's ENABLE.
     - make model (ring_fault_reset_keeps_enable); top runs reset_ring and reset_ring_prefetch
   * - R14
     - A 64-bit key and a 64-bit row identifier fill a 16-byte record, so a null key read back from a record stream becomes an ordinary key.
     - wrong join or sort
     - Record streams carry a null array of one byte per record beside them, counted in every output and scratch size.
     - top runs build_probe_inner, build_probe_semi and build_probe_anti with record input and a null array; page_decoder record runs; partitioner runs nulls and nulls_stall; sort_unit runs keys2_nulls and nulls_output; top runs partition_inputs and filter_outputs with OUTPUT_NULLS
   * - R15
     - Recovery needs the build input of every BUILD since NEW, which nothing kept, and software may reuse completed buffers.
     - silent wrong join
     - The parameters of up to eight BUILDs since NEW are kept, a ninth BUILD fails, and software must keep those buffers until the table is released.
     - sequencer run directed_s1 (eight BUILDs recorded, the ninth fails); top run recovery_eight_builds (eight BUILDs of pages and records read again by two recovering PROBEs, then a ninth BUILD that fails with TABLE_ERROR and leaves the table invalid, not yet run); top runs recovery_inner, recovery_semi and recovery_anti (two BUILDs read again by recovery)
   * - R16
     - A ring stopped by a bus error keeps the hash table, and BUILDs with NEW on every other ring wait for ever.
     - hang of other rings
     - A ring that stops while it holds the table invalidates and releases it once its started jobs have ended. A PROBE with RELEASE releases the table even when it fails.
     - top run desc_read_error (the stopped ring held the table, and other rings' BUILDs with NEW then run)
   * - R17
     - A completion MSI is followed by an error flag before software clears the completion flag, so the OR of the flags never falls and no further MSI is sent.
     - lost interrupt
     - A set wins over a clear in the same cycle, and an IRQ_STATUS write that leaves an unmasked flag set sends another MSI.
     - irq runs set_wins and msi; top run interrupts
   * - R18
     - A ring reset with only a descriptor read outstanding ended at once, and the late read was taken as the new ring's first descriptor.
     - write to a descriptor not owned
     - Reset-busy lasts until every descriptor, parameter, data, status and MSI transaction of the ring has its response, and read data returned meanwhile is dropped.
     - make model (ring_fault_reset_reads); top run reset_ring_prefetch
   * - R19
     - A one-descriptor ring or a self-linked chain prefetched the same owned descriptor into both slots and ran it twice.
     - duplicate job, write to a descriptor not owned
     - A prefetch address is also compared with the ring's descriptors already prefetched or being read.
     - make model (ring_fault_prefetch_compare); top run small_rings (a one-descriptor ring and a self-linked chain)
   * - R20
     - A SORT of page input learns its row count only when run formation has read every page, so it cannot choose where run formation writes from the parity of the merge passes, and an even number of passes ends in scratch.
     - wrong output buffer
     - Run formation of page input writes to scratch, and when an even number of merge passes follows, the first of them copies each run unchanged, so the last pass lands in output 0. Record input chooses from its known row count.
     - sort_unit runs pages_256, pages_257 and pages_4097
   * - R21
     - A null byte read and written beside every 16-byte record in the merge passes takes a sixteenth of the port, which leaves no room above 3.6 records per cycle.
     - target missed
     - Scratch holds blocks of 256 records with one line of 2-bit null flags per block, 1.6% of the bandwidth. Scratch needs rows times (record size plus 1) plus 128 bytes.
     - sort_unit runs keys2_nulls, pages_4097 and rate_random
   * - R22
     - Sixteen write-combining banks by 8-byte word and partition must all be busy in every cycle to take four 16-byte records a cycle, so any conflict stalls the scatter pass.
     - rate missed
     - The buffer has 32 banks (word slot and partition bit 0), each with a 3-entry conflict queue per lane.
     - partitioner runs rate_16 and rate_256
   * - F1
     - The first forecasting rule put a leaf that had received nothing first until its region filled, so in the last pass of a 65,536-record sort leaf 0 took 16 bursts before leaf 15 got its first line (about 2.7 records per cycle on every key order), and pass 1 stalled the same way at every group start.
     - target missed
     - First place goes once per run and is counted on requests. The output group ranks ahead of the key, so a leaf fetching a later group waits behind the present one, and a leaf whose first records are in flight ranks after leaves with records.
     - sort_unit runs rate_random, rate_presorted, rate_reverse, rate_equal and rate_few16 (two passes, 16 runs per leaf in pass 1), rate_three_pass_random and rate_three_pass_presorted (rate_presorted at 3.56 and rate_reverse at 3.49 fail, Known issues); top runs sort_rate_random, sort_rate_presorted and sort_rate_equal
   * - F2
     - Merge-pass scratch keeps a null line per 256 records, so scratch or output sized at rows times record size is 16 KB short for 65,536 records.
     - writes past a buffer, or false failures
     - The specification already sizes scratch at rows times (record size + 1) + 128 bytes and packs output 0 with the nulls in output 2, and recovery's bound counts the null flags.
     - sort_unit runs scratch_short and scratch_short_pages; top runs sort_overflow and recovery_scratch
   * - F3
     - An inner SMJ re-reads a build group of 2,100 rows (34 KB) per probe row of its key, and the leaf reads a full region past the group each time, about 66 KB and 1,230 cycles per probe row.
     - rate missed, wasted bandwidth
     - On re-reads the leaf starts at the group's first line and stops reading ahead at the line of the first record past the group, which the join stage notes on the group's first pass. While the join stage streams the group and the next probe row has the same key, the other side-B leaf requests the group's head again as soon as the first leaf has issued the tail, and the join stage switches to it at the rewind.
     - sort_unit run smj_reread (a 2,600-row group with 3,400 build rows after it, lines per re-read and pairs per cycle); top run smj_group_reread
   * - F4
     - A leaf could hold only its 32 KB region in flight, so at 900 cycles of latency a presorted merge gets about 2.2 records per cycle, and a one-pass sort of 4,096 records cannot pass 3.3 on latency alone.
     - target missed
     - The run buffer is a pool of 256 chunks of 2 KB, two owned by each leaf and the rest shared, so one leaf can keep 31 bursts in flight. The 3.6 target is stated for passes of 16K records or more.
     - sort_unit runs rate_presorted and rate_random at 200 cycles and rate_presorted_900 and rate_random_900 at 900 cycles of latency (both at about 2.0, Known issues)
   * - G1
     - In the last pass of a two-pass sort of 16,384 records no leaf has a key yet, so the rank and the waited-on grant both tie to leaf 0, which takes 27 read slots before the leaf needed first gets its second burst, a stall of about 900 cycles (about 3.27 records per cycle).
     - target missed
     - In the plan: each leaf's lines in flight capped at the measured read latency plus one burst, no second burst for a leaf that has received nothing of its run, and the waited-on grant only for a leaf with no read in flight. Not in this release, because the direct leaf landing it belongs to measured slower at the top and was not merged (Known issues).
     - top runs sort_merge_two_random, _presorted, _reverse, _equal and _few and sort_merge_three_random, _presorted, _reverse, _equal and _few (listed while under 3.6)
   * - G2
     - The first merge pass reads runs of one 65-line block, so its bursts average about 22 lines and 31 read slots hold about 43 KB, against 57.6 KB for 1.5 us.
     - target missed at 1.5 us only
     - Not fixed. The targets are measured at 200 cycles of latency, and the 900-cycle runs print their figure.
     - top runs sort_merge_far_random and sort_merge_far_presorted; sort_unit runs rate_random_900 and rate_presorted_900 (all listed)
   * - G3
     - Timed from the first record out of the tree, a pass leaves out the time to fill its leaves, so it can report up to 4.0 records per cycle while its whole time allows about 3.52.
     - target missed, hidden by the measurement
     - A pass is timed at the ports from its first scratch read to its last output beat, with the job's cycles beside it. The first request of a run as its null line and three record lines, and later bursts ending on 2 KB boundaries, belong to the leaf landing that was not merged.
     - top runs sort_rate_*, sort_merge_two_*, sort_merge_three_* and sort_merge_far_*, each printing the pass rate, the job's cycles and the output-line figure
   * - G4
     - An inner SMJ re-reads a build group whose head sits mid-block, and the re-read stream does not carry that block's null line, so rows are dropped or kept by the wrong flags.
     - join rows lost, or a hang
     - On the present re-read path a group past the run buffer with null keys in its head block matches the model. The alternating side-B leaves with discard of chunks past the group belong to the leaf landing that was not merged.
     - top run smj_group_large (a 33,000-record group past the run buffer with null keys in its head block, against the model); top run smj_group_reread
   * - G5
     - A scrub read finds a corrected error, a fill beat writes the same line a cycle later, and the scrub write-back then overwrites the new line with the old one.
     - silent corruption
     - Every RAM wrapper drops a write-back when a write reached the word since the scrub read, the run buffer's included.
     - common_ram runs; ``a_writeback_after_read`` and the write-back assertions of ``rh_ram_scrub_checker``; sort_unit runs with scrubbing on (a run with a flip injected exactly where fill beats meet the scrub was written with the leaf landing and did not reach its case)
