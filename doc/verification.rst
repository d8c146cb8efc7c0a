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
     - random traffic against a reference array on flops, macros and register files, exact read latency, single and double injection, banked collisions with skid forwarding and write stalls, reset in mid-traffic and an access in the first cycle after
   * - ``common_fifo``
     - FIFO with parity
     - random push and pop with backpressure against a reference queue, damaged entries flagged on their pop, reset in mid-traffic
   * - ``ras``
     - RAS unit
     - first-error log, overrun, counters and saturation, interrupt status and enables, injection arming and hand-off
   * - ``read_engine``
     - read engine
     - per-stream order and exactly-once delivery under out-of-order, interleaved responses, 4 KB splitting, a stalled decoder stream not blocking others, a lone leaf using 31 slots, SLVERR on the last beat of one burst with 31 others outstanding, aborts in mid-traffic with another job reading, ECC injection, reset in mid-traffic, no slot leaked, and the rate at 200-cycle latency
   * - ``page_decoder``
     - page decoder
     - every width from 1 to 64, signed and unsigned, null bitmaps, two key columns and a row identifier column, implicit row identifiers, record input with and without a null array, multi-page columns, every page error, bus errors and poisoned lines
   * - ``hash_unit``
     - hash unit
     - the hash against a testbench implementation written from the specification, and uniformity of the table fields within one partition
   * - ``hash_table``
     - hash table
     - BUILD and PROBE inner, semi and anti against a list of build rows, one and two keys, nulls, long duplicate chains, equal keys in one beat, output backpressure, capacity fill and one more key, fill at the first overflow, double-bit errors, clear time, abort and reset in mid-traffic, the probe rate, exactly 2,048 duplicates of one key in a bank and one more, scrub passes over single-bit and double-bit errors in buckets and chunks, and joins and the probe rate with scrub requests running
   * - ``frontend``, ``sequencer``
     - job front end and sequencer
     - ring and chain modes, weighted round-robin, rings of 1 to 3 descriptors and looped chains, wrap onto a descriptor software owns, doorbell races, bus errors on descriptor reads and status writes, ring reset with traffic outstanding, soft reset, quiesce, table ownership, and the sequencer's checks, table states, error paths and hand-off of unit jobs
   * - ``registers``, ``irq``
     - registers and interrupts
     - reset values and access types, SLVERR on unmapped addresses, strobes, no ready in reset and the first cycle after, writes ignored while a ring is reset-busy, coalescing count and watchdog, set winning over clear, the MSI sent again after a clear that leaves a flag set
   * - ``write_engine``
     - write engine
     - stream packing against an expected memory image, 4 KB splitting, capacity overflow writing nothing outside the buffer, line writes with strobes, abort with bursts issued, settle after every response, status not blocked behind data, and the rate
   * - ``sort_core``
     - bitonic network and merge tree of the sort unit
     - groups of 1 to 16 records, random, presorted, reversed and all-equal runs, null keys and all-ones keys at run ends, one leaf holding every record, empty runs, flush in mid-merge, every record out exactly once against a queue sort, and the rate of the network and the tree (one leaf, 16 random leaves, all equal)
   * - ``sort_unit``
     - sort unit, with behavioral decoder, read and write engines
     - SORT of 0 to 65,537 rows, one and two keys, record and page input, nulls with the null array, equal, presorted and reverse keys, scratch one byte short, abort in a merge pass, run buffer injections, decoder poison, SMJ inner, semi and anti with rewinds of large build groups, and the merge-pass rate at 200-cycle latency
   * - ``sort_join``
     - merge-join stage
     - inner, semi and anti joins against nested loops, duplicates, empty sides, nulls, two keys, all keys equal with 8,192 rows a side and no rewind, build groups larger than the buffer, poison and flush
   * - ``partitioner``
     - partitioner, with behavioral decoder and write engine
     - every fan-out, radix shifts, empty partitions, one partition holding every row, nulls, outputs exactly at capacity and one byte short, zero rows, poison, ECC injection, abort in mid-scatter, random jobs with stalls, and the scatter rate at fan-out 16 and 256
   * - ``model_selftest``
     - reference model
     - hash vectors, CRC32C check values, normalization, page layout, a BUILD and PROBE worked by hand, the table rules, three keys sharing one bank's overflow chunks up to the last one worked by hand, random joins against a nested loop, recovery against a nested loop put in sub-partition order, and the sort-merge fallback against an answer written out from the specification

Top-level testbench
-------------------

The top-level testbench (``dv/top``) drives ``rh_qae`` through its AXI4-Lite port and serves the manager port from an AXI4 memory model with a 200-cycle default latency, random backpressure on every channel, out-of-order responses across IDs, and SLVERR or DECERR injected on chosen beats. The host memory lives in the C reference model, which both the memory model and the executor use. Monitors fail a run when a status write is issued while a data write of that job has no response, when the engine writes a descriptor it did not read as owned after its last posting, or once more per posting, when any write falls outside the job's buffers, its status area or an MSI address, and when an MSI comes before its status write's response. Each completed job is predicted by the model and compared byte for byte.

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
     - SORT of 0 to 257 records and of one, two and three merge passes, widths 8 to 64, nulls and all-ones keys at run ends, equal, presorted and reversed keys, the last leaf holding the remaining records, buffers at size and one byte short, bus errors, abort and resets in mid-pass, the NumPy cross-check of sort outputs (``dv/scripts/sort_check.py``), the merge-pass rate, and SMJ inner, semi and anti joins with the all-keys-equal bound. The presorted and equal-key rate runs fail (Known issues)
   * - ``mix_random_1`` to ``mix_random_3``, ``mix_fault_isolation``
     - every opcode on all eight rings with backpressure, reordering, bus errors, injections, aborts, ring resets, a soft reset and quiesce against the model and the monitors, and a faulted ring reporting within 2,000 cycles while the others complete
   * - ``mix_reset_rst_n``, ``mix_reset_soft``, ``mix_reset_ring``
     - each reset alone in mid-traffic followed by a register access in the first cycle after it ends
   * - ``reset_first_cycle_rst_n``, ``reset_first_cycle_soft``, ``reset_first_cycle_ring``
     - the same resets under FILTER, PARTITION, BUILD and PROBE traffic only (``+kinds=b``), with the ring reset taken in a long FILTER. After ``rst_n`` a read and a write are presented in the first cycle after release. After a soft or ring reset the busy bit is read back to back, and stamped register writes run beside the polls, so the first access lands in the cycle after the read that saw the bit clear
   * - ``mix_fault_isolation_no_sort``
     - the fault isolation run with PARTITION, joins and FILTER in place of SORT and SMJ on the seven other rings
   * - ``recovery_inner``, ``recovery_semi``, ``recovery_anti``
     - a PROBE on a table marked for recovery after a bucket overflow spread over two BUILDs, from pages and from records with null arrays, and after duplicates of three key pairs overflowing one bank; FLAGS, ROWS_IN, ROWS_OUT and every output byte in the specified order against the model, and the table still marked afterwards
   * - ``recovery_depth2``, ``recovery_depth3``
     - two keys of one bank with 1,100 and 1,000 copies that share their sub-partition path down to depth 1 or 2 and part at the next depth, so one sub-partition per level splits again; the model confirms the depth reached
   * - ``recovery_smj_fallback``
     - 2,100 build rows of one all-ones key overflow at every depth and fall back to sort-merge at depth 3, with SMJ_FALLBACK, descending row identifiers on both sides and null probe keys, for the three joins
   * - ``recovery_smj_fallback_semi``, ``recovery_smj_fallback_anti``
     - one random key 2,100 times among other keys and nulls, probed from records with a null array and descending row identifiers, one join type per run
   * - ``recovery_smj_fallback_partial``
     - four keys of one bank that part at depths 1, 2 and 3, so only one of two depth-3 sub-partitions with probe rows falls back to sort-merge and the other is joined through the table, for inner and anti joins
   * - ``recovery_eight_builds``
     - eight BUILDs since NEW with pages, records, null bitmaps and null arrays, the eighth overflowing, read again by two recovering PROBEs; then eight BUILDs that fit and a ninth that fails with TABLE_ERROR and leaves the table invalid until RELEASE
   * - ``recovery_capacity``
     - 65,536 keys that fill every way, probed directly, then the same keys and one more probed through recovery
   * - ``recovery_scratch``, ``recovery_overflow``
     - scratch one byte under 8 x (B + P) x (record size + 1) + 16,384 fails with SCRATCH and DETAIL 9 (record and page probe input), exactly enough passes, output 0 one record short fails with OVERFLOW, and each failure leaves the table invalid
   * - ``recovery_twice``
     - a recovered table stays marked, so the next PROBE recovers again, until RELEASE
   * - ``recovery_bus_error``, ``recovery_abort``, ``recovery_reset_ring``
     - SLVERR on the scratch reads, ABORT and a ring reset in mid-recovery, the table state after each, and a clean job after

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
     - passes at 64.00 bytes per cycle in
   * - ``scrub_corrects_bucket``, ``scrub_control_register``, ``scrub_under_traffic``, ``scrub_leaves_uncorrectable``, ``descriptor_poison``, ``descriptor_line_poison``
     - not dispatched by the bench in the rehearsal after a merge slip, then run again on their own with ``ecc_double_bit`` and ``build_probe_inner``: ``scrub_corrects_bucket``, ``scrub_control_register``, ``scrub_under_traffic`` (3.52 probes per cycle while scrubbing) and ``descriptor_line_poison`` pass, and ``scrub_leaves_uncorrectable`` and ``descriptor_poison`` fail on ERROR_ADDRESS only (Known issues)

The reset runs (``reset_first_cycle_*`` and ``mix_reset_*``) and the monitors of the mixed runs were read again against the specification: each reset is taken alone with reads and writes in flight, the first access after ``rst_n`` is presented in the first cycle after release and after a soft or ring reset in the cycle after the poll that reads the busy bit clear, and the monitors fail a run on a status write before its data writes' responses, a write to a descriptor not read as owned after its last posting, a data write outside the job's buffers, and a SORT or PARTITION row lost or repeated. No test defect was found in them. Their failures are the engine hangs listed below.

Cover points
------------

The cover points of the plan are these scenarios. Each is reached by the run named beside it, which fails when the scenario did not happen. ``make coverage`` also collects line, branch and user coverage from every run (see Coverage below).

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

Coverage
--------

Every bench is built once with Verilator's ``--coverage-line`` and ``--coverage-user``, and the same build runs the tests. Each run writes ``build/sim/<bench>/coverage/<bench>.<run>.dat``, and ``make coverage`` (``dv/scripts/coverage_report.py``) merges them by source point over every instance and every bench. Line coverage gives the branch points: each arm of an ``if`` (also an ``if`` with no ``else``, whose not-taken arm Verilator counts on its own), each ``case`` item and each arm of a ``?:``. A line counts as covered when a block holding it ran. ``verilator_coverage --write-info`` writes the same points as lcov ``BRDA`` branch records, but it writes covergroup bins as branches too, so the report reads the ``.dat`` files itself. The checkers (``rh_*_checker.sv``) and the macro models (``rtl/macros/``) are left out. Exclusions are in ``dv/coverage_exclusions.txt``, each with its reason; the report fails on one without a reason or with no coverage point under it, on a missing or unreadable coverage file, and on a bench with no data. It lists every covergroup bin and cover property of the top-level bench. A target missed fails the report unless ``dv/known_failures.txt`` lists it as ``coverage.lines``, ``coverage.branches`` or ``coverage.bins``.

Over every run of ``make test`` on this release (365 coverage files; a run that ends on an assertion writes none, which only listed failing runs may do):

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 227 of 227 (100.0%)
     - 117 of 117 (100.0%)
   * - decoder
     - 895 of 926 (96.7%)
     - 412 of 419 (98.3%)
   * - filter
     - 340 of 349 (97.4%)
     - 113 of 121 (93.4%)
   * - frontend
     - 892 of 904 (98.7%)
     - 403 of 412 (97.8%)
   * - hash
     - 130 of 130 (100.0%)
     - 45 of 45 (100.0%)
   * - partition
     - 968 of 974 (99.4%)
     - 310 of 316 (98.1%)
   * - ras
     - 145 of 145 (100.0%)
     - 51 of 51 (100.0%)
   * - read
     - 373 of 375 (99.5%)
     - 134 of 134 (100.0%)
   * - recovery
     - 673 of 733 (91.8%)
     - 302 of 346 (87.3%)
   * - regs
     - 355 of 358 (99.2%)
     - 154 of 159 (96.9%)
   * - sort
     - 2,130 of 2,145 (99.3%)
     - 1,068 of 1,090 (98.0%)
   * - table
     - 871 of 884 (98.5%)
     - 280 of 284 (98.6%)
   * - top
     - 88 of 88 (100.0%)
     - 18 of 18 (100.0%)
   * - write
     - 586 of 595 (98.5%)
     - 221 of 224 (98.7%)
   * - all RTL
     - 8,673 of 8,833 (98.2%)
     - 3,628 of 3,736 (97.1%)

Both targets of 90% are met over the whole RTL. One range is excluded: ``memory_unit()`` of ``rh_ram_scrub.sv``, which is only called on the wrapper's ``MEMORY`` parameter, so it is evaluated at elaboration and none of its case items runs in simulation. The top-level bench has no covergroup in this release. Of its 6 cover properties (in the recovery checkers) 5 are hit; ``c_issue_stalled``, the controller in ISSUE while the sequencer is not ready, never is, and it is listed as ``coverage.bins``.

The uncovered code worth a test, from ``build/coverage/uncovered.txt``:

* The recovery controller (26 lines, 14 branches): a recovering PROBE with no saved BUILD, an uncorrectable word of the saved BUILD list, ABORT while visiting or advancing between sub-partitions, and an internal job issued while the sequencer is busy (``c_issue_stalled``).
* The job sequencer (10 lines, 7 branches): a fault arriving while a job waits in START, for the table clear, for the write engine's open, or for a unit to take it.
* The page decoder (12 lines, 3 branches), the sort pass control (6 lines, 7 branches), the filter's predicate evaluation (6 case items of ``rh_filter_eval.sv``) and the register file (3 lines, 5 branches, including three writes that take the ``else`` of an access check).
* The write engine's check of a buffer address above the AXI address range (``rh_write_engine.sv`` lines 133 to 138), and a bucket's uncorrectable word in the right half of a table bank (``rh_table_bank.sv`` lines 717 to 721).

Two places show as uncovered although the runs that pass need them, so we read them as counting gaps of the tool rather than test gaps, and did not exclude them: the step tables of the recovery controller's arithmetic (``rh_recovery_arith.sv``, 34 lines and 30 case items of functions called from other functions or twice in one block) and the CRC32C table function (``rh_page_crc32c.sv``, 11 lines).

Protocol models
---------------

``make model`` runs two Murphi models under rumur, outside CI.

* ``dv/protocol/ring_ownership.m`` models one ring's messages between software and the engine: posting with the ownership bit, one doorbell per posting, two-deep prefetch, descriptor reads that sample memory when issued, the data write, the status write and its response, the MSI, and a ring reset with reads and writes outstanding. It checks that the engine never writes a descriptor it does not own, that no posting runs twice, that no posting is stranded, and that there is no deadlock. It runs with rings of 1, 2 and 3 descriptors, which also stand for chains that loop back after 1 to 3 links. It leaves out the parameter block, more than one ring and the hash table, and a job has one data write.
* ``dv/protocol/reassembly.m`` models the read reassembly at message level with 3 slots, 2 IDs, 2 beats per burst, one credit stream and two decoder columns that share the slots left after the credit stream's evenly: slot allocation with one slot kept for the credit stream, the per-ID order, per-stream drain with consumers that stall at will, and abort with discard. It checks that every line reaches its stream in order exactly once, that no slot leaks, and that there is no deadlock. It leaves out the RAM read latency and the write skid, error beats, which travel like other beats, and the zipper's coupling of the columns' consumers, which stall independently in the model.

Each model also runs with planted faults, and the target fails unless every one of them is found. What the models decided is in the interface specification: a ring reset clears the ring's ENABLE (without it the model ran a job twice), and the reset-busy state waits for descriptor reads in flight.

Mutation testing
----------------

``make mutants`` runs the one-line RTL faults of ``dv/mutants/mutants.tsv``. They are deliberate test bugs: the draw script (``dv/mutants/draw.py``) picks each line with ``shuf`` from a fixed seed across the units and each fault from a fixed list of operators, and the table is committed before any run. ``dv/mutants/run.py`` (through ``run.sh``) makes one copy of ``rtl/`` and ``dv/`` under ``build/mutants/tree/`` in which the line of every row is rewritten so that the row's new text applies only while that row is selected: the smallest bracketed group of the statement holding the change, else the right-hand side of its assignment, becomes ``((rh_mutant_pkg::selected == N) ? <new> : <old>)``, where ``selected`` is the plusarg ``+mutant=N``. Each bench that a row names is then built once in the copy, without coverage, for all of its rows, and each row's test runs twice: as a control with no row selected, which must pass, and with the row selected. A row is killed only when its own run fails through the test and its control passed. A build error or a wall-clock time-out is never a kill. A row that is not killed and is listed in ``dv/known_failures.txt`` as ``mutant.<id>`` is reported without failing the target, as a listed run does not fail ``make test``.

The table holds 30 rows drawn over every unit, 15 in control logic and 15 in the datapath, and two rows added for the recovery controller, which had no share when the table was drawn: ``draw.py --unit recovery`` drew its share of the 30 (1.68 of 30 by its lines of RTL, so 2 rows) from the same seed, M49 (control) and M50 (datapath). Each row names the smallest bench that compiles its line: M48 moved from ``top.filter_predicates`` to ``filter_unit.basic``, and the recovery rows run in the top-level bench, since the controller has no bench of its own. M47 is in CI now that a listed run of the sort unit's bench no longer keeps a row out.

In the run of this release all 31 rows marked for CI were built once per bench (12 unit benches and the top-level bench) and their controls passed. 30 were killed by the run named in the table and M50 survived.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed
     - M03, M04, M06, M08, M10, M11, M12, M13, M17, M19, M20, M23, M27, M28, M31, M32, M35, M37, M38, M39, M40, M41, M42, M43, M44, M45, M46, M47, M48, M49
   * - survived
     - M50: the recovery controller's copy of the PROBE side with ``key0_signed`` stuck at 0. No top-level run recovers a PROBE whose key 0 is a narrow signed page column, so the sign extension of the copy is never checked; it needs a recovery run with signed 8-, 16- or 32-bit keys and negative values, and is listed in ``dv/known_failures.txt`` until then
   * - waived as equivalent
     - M26 (a reset value written as the constant it already equals, ``AXI_RESP_OKAY`` being ``2'b00``)

The rows of the page decoder and the write engine were killed in a second run after a testbench fix (their benches had not built or passed in the first). The mutant builds cost 783 CPU-s for all benches, the top-level bench 290 of it, against one build per row before; the two recovery rows and their control run ``top.recovery_inner`` (about 100 CPU-s each) cost most of the 435 CPU-s of runs.

What is not run
---------------

* The top-level bench has no covergroup, so functional coverage is the cover properties of the recovery checkers and the named runs of the cover points above.
* ``make pnr`` (the layout flow) and the gate-level simulation of the synthesized netlist from unknown values in Icarus were not run.
* ``make synth`` was run unit by unit. The run of the whole design did not reach the link step. The page decoder's ``repair_timing`` was stopped after about 20 minutes, the partitioner's synthesis was stopped after about 60 minutes in technology mapping, and the sort unit and the recovery controller were not synthesized. The write engine was synthesized before its tracked writes per job went from 32 to 64.
* The top-level testbench binds none of the units' checker modules, so their concurrent assertions run only in their own benches. The recovery controller has no bench of its own, so its checker (``rh_recovery_checker``) ran only in a top-level build made while it was written, and it runs in no committed bench.
* The scrubber is run at the top on the hash table buckets only (the ``scrub_*`` runs). Its chunk reads and write-backs, and their races with inserts and chain walks, are checked in the ``hash_table`` bench alone.
* The protocol models were written while the RTL was being written, not before it.

Known issues
------------

Each line is a feature not yet built, a failing test, a missed or unmeasured target, or a weakness found by a run or by reading the design.

* ``mix_random_3`` fails: its write monitor saw a write of a job aborted by the soft reset reach memory after the reset (cycle 35,129). The cause was not found. The reset hangs of the previous release (``partition_errors``, ``reset_first_cycle_soft``, ``reset_first_cycle_ring``, ``mix_reset_soft``, ``mix_reset_ring``, ``mix_random_1`` and ``mix_random_2``) came from the write engine losing a pending-write count when a B response and a dropped line of one job arrived in the same cycle after an abort, and those runs pass on this release (``write_engine.abort_lines`` reproduces the fault in the unit).
* The recovery controller reads every input twice (a counting pass, then the copy). Dropping the counting pass needs the BUILDs' ROWS_IN saved by the sequencer, so the scratch check before any write would otherwise weaken. The sort-merge fallback copies each depth-3 pair once more through the row filter before the sort unit reads it, and its rate was not measured. No recovery unit bench exists, so the recovery checkers are bound in the top-level bench only, and of the recovery controller's two mutants, M50 survives (no run recovers a signed narrow key).
* The last merge pass at the top level measured 3.83 records per cycle on random keys but 2.82 on presorted and on equal keys (``sort_rate_presorted``, ``sort_rate_equal``), against 3.6. In the sort unit's bench the merge passes measured 3.40 on presorted keys (``sort_unit.rate_presorted``), 3.74 on random and 3.75 on equal keys. When one leaf runs dry the tree waits for the next leaf's first lines. This was the second attempt at the rate (3.13 before the leaf read-ahead forecast).
* The merge tree is large: one merge node is 50,599 cells before buffering with 8,272 flip-flops, most of it in its 4-deep record banks, so the 15-node tree is 758,985 cells (``make synth SYNTH_TOP=rh_sort_merge_node``). Its banks and queues carry no parity. The top-level simulation runs at about 1,300 cycles per CPU second with the sort unit in.
* The top-level scatter pass measured 3.69 and 3.60 records per cycle at fan-out 16 and 256 (``partition_rate_16``, ``partition_rate_256``; the runs require 3.6, the plan 4). Every partition line leaves as a one-line burst, so the write engine's tracked writes per job bound the rate at the write latency. The partitioner alone measured 3.90 and 3.93, and its RAM is about 54 KB against the 32 KB of the plan.
* FILTER measured 7.13 rows per cycle at the top level (``filter_rate``, half selected on one 64-bit key) and 7.90 in its own bench (``filter_unit.rate_half``, listed), against 8. At half selection the 16-byte records alone fill the 64-byte write stream on average, and at the top the bitmap adds a byte per cycle, so that run needs 65 bytes per cycle of the 64-byte write channel. At a quarter selected the filter takes 64.00 bytes per cycle in at the top (``filter_rate_quarter``) and 8.00 rows per cycle in its bench (``filter_unit.rate_quarter``, ``rate_two_keys``). The filter unit checker fires in the first cycle of the top-level bench, whose registers start random before reset, so it is bound in the filter unit's bench only.
* Timing at 600 MHz is not shown for the whole design. After buffering before placement, the page decoder fails by 592.6 ps after ``repair_timing`` (the worst endpoint is a value queue entry's parity bit, after the last lane split level, the normalize, the parity tree and the bank rotation in one cycle; 2,290.9 ps after ``repair_design`` before this release's cuts), the hash table outside its banks and bank queues by 754.3 ps (input handshake into the row counters, the take decision into the queues, output queue parity; measured before its last timing changes, which were not synthesized again), and the partitioner's scatter stage by 553.0 ps from its inputs and 177.5 ps between flops (a one-cycle read-modify-write of the partition state across four lanes; one attempt). The partitioner's combine and null stages and its own netlist, the sort unit without its merge nodes and ``rh_qae`` were not timed, and ``make synth`` did not run end to end. The front end (+0.2 ps), the RAS unit (+663.5 ps), the filter unit (+312.4 ps), the recovery controller (+192.4 ps), the read engine (+0.5 ps), the write engine (+2.7 ps, before it tracked 64 writes per job) and a table bank (+0.3 ps) meet it. The RAM wrappers' scrubbers were merged after every figure was taken. Each figure is from ``make synth SYNTH_TOP=`` with the unit named in the README.
* The page decoder is 306,798 cells before buffering (431,567 before the cuts), with 35,449 flip-flops (50,650) and 74 macros (63). The line FIFOs are now one SECDED register-file RAM shared by the four columns with three prefetch lines per column, the bitmap buffers decode only the word the unpacker uses and hold no copy in the unpacker, and the window shift and the lane split are built largest step first. The unpackers' shifters remain the largest part of the logic. Sharing them between columns would lower the rate of narrow multi-column jobs, and a register between the normalize and the value queue would need a deeper queue to keep 8 rows per cycle.
* The page decoder's null bitmap buffers hold codewords that only their reader decodes, so the RAM wrapper cannot scrub them, and they are not scrubbed. The other SECDED memories scrub in their RAM wrappers, whose written-word flags add about 18,000 flip-flops across the design.
* The front end's FIFOs report parity errors to the RAS unit but fail no job, because a corrupted entry no longer names its ring or job. A write engine status or MSI queue parity error fails the jobs with writes in the engine at that moment rather than the job that owns the entry, and a corrected error of its line buffer is not counted. No bench shows the saved BUILD list's event.
* The page decoder fails a job on a poisoned line itself and never sends poisoned rows, so the poison paths of the filter unit, hash unit, partitioner and hash table are exercised only in their own benches.
* A job failed by a poisoned parameter block line writes ERROR_ADDRESS 0 instead of the line's address (``descriptor_poison``), and a PROBE failed by an uncorrectable bucket word writes ERROR_ADDRESS 0, where the poison rules give MEMORY in bits 27:24 and the log address below it (``scrub_leaves_uncorrectable``). Their codes, DETAIL and RAS logs are as specified. ``ecc_double_bit`` passes because it expects the model's ERROR_ADDRESS of 0 for a forced ECC_ERROR, so it does not check this field.
* The scrub runs of the retirement buffer (``hash_table.scrub_retire``) and of the merge-join group buffer (``sort_join.scrub``) fail: a flip forced on the wrapper's inject port never shows as a corrected read and the scrub finds no corrected word. Whether the bench's forced flip reaches the RAM was not analysed.
* CI (``bash .ci/run``: lint, elab, test, mutants, coverage and formal) needs about 8,500 CPU-seconds, 142 core-minutes, against the budget of 200: about 75 minutes on 2 cores and 20 on 8. The clean-clone measurement with 4 job slots, on this 8-core machine under a load of 15 to 25 from other sessions, took 8,576 CPU-s (``/usr/bin/time``: 8,341 s user, 235 s system) and 4,576 s of wall clock; two hash table runs that hung on a testbench change since undone took 778 CPU-s of it, the page decoder, write engine and interrupt benches and their mutant rows were measured again on their own after their fixes, and the formal checks, whose script joins from another branch, are counted at 600 CPU-s. Per step: test builds 1,631 CPU-s, test runs 4,615, mutants 1,284, lint 86, elab 259 and the coverage report 9. The previous release took 2,549 s on 8 cores for lint, elab, test and mutants, 9,992 CPU-s of it in the benches' builds and runs.

  What made the builds smaller, measured on the hash table bench first (CPU-s of the C++ compile, one bench, under load): 435 as before (every function at -O1, 107 MB of C++); 268 with DFG off (``-fno-dfg``: its temporaries are numbered per instance, so Verilator could not share one function among the 16 banks); 173 with the testbench tasks out of line (``no_inline_task``: the test coroutine had 102,000 lines; the filter unit, front end, hash unit, page decoder, RAS, read engine, register and merge-join benches got the same, while the write engine and interrupt benches keep their tasks inline because their runs failed with them out of line, as do the hash table's tests that end with ``disable fork`` and the page decoder's test that forces a port from a task argument, where Verilator referenced the task's local out of its scope); 148 with the banks kept as a class of their own whose ports are public (``dv/scripts/sim.vlt``), so that no instance's port connections are folded into the shared code (34 MB of C++); 129 with the start-up (settle) code at -O0 and the run-time code at -O1 (``OPT_SLOW``/``OPT_FAST``); and 151 to 163 once line and user coverage are built in. Clang 14 took 171 on the same coverage build, so GCC stays. Public ports also made the runs faster (4.5 s against 5.5 s for the rate run). The top-level bench took 747 CPU-s to compile fully inlined with coverage and 451 with the table bank, merge node, banked RAM and leaf drain kept as shared classes (145 MB of C++ against 194 MB), 423 in CI. Coverage roughly doubles the hash table bench's run time (the banks' combinational code is evaluated in more regions), and the top-level runs took 4,187 CPU-s with it against 3,992 without it before; no run was shortened, since the total fits. Leaving the testbench and the checkers out of the coverage did not change either figure.
* ``make pnr`` and the gate-level simulation from unknown values were not run.
* The top-level check that a flag set wins over a clear in the same cycle depends on hitting that cycle and only notes a miss. The interrupt bench (``irq`` run ``set_wins``) checks it deterministically.
* The probe rate (3.52 per cycle) is measured with no backpressure on the manager port.
