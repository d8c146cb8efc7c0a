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
     - BUILD and PROBE inner, semi and anti against a list of build rows, one and two keys, nulls, long duplicate chains, equal keys in one beat, output backpressure, capacity fill and one more key, fill at the first overflow, double-bit errors, clear time, abort and reset in mid-traffic, and the probe rate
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
     - hash vectors, CRC32C check values, normalization, page layout, a BUILD and PROBE worked by hand, the table rules, random joins against a nested loop, and recovery against a nested loop put in sub-partition order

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
     - CAPABILITIES lists FILTER, PARTITION, BUILD and PROBE, those jobs do not complete with UNSUPPORTED, SORT and SMJ do, and so does a PROBE on a table marked for recovery
   * - ``build_probe_inner``, ``build_probe_semi``, ``build_probe_anti``
     - BUILD then PROBE for each join type, one and two keys, widths 8, 16, 17, 32 and 64, signed and unsigned, nulls on both sides, implicit row identifiers, record input with and without a null array
   * - ``heavy_duplicates``
     - chains of hundreds of duplicates, probe order and build order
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
   * - ``sort_*``, ``smj_*``
     - SORT of 0 to 257 records and of one, two and three merge passes, widths 8 to 64, nulls and all-ones keys at run ends, equal, presorted and reversed keys, the last leaf holding the remaining records, buffers at size and one byte short, bus errors, abort and resets in mid-pass, the NumPy cross-check of sort outputs (``dv/scripts/sort_check.py``), the merge-pass rate, and SMJ inner, semi and anti joins with the all-keys-equal bound. They fail while SORT and SMJ are held back (Known issues)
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
   * - ``recovery_capacity``
     - 65,536 keys that fill every way, probed directly, then the same keys and one more probed through recovery
   * - ``recovery_scratch``, ``recovery_overflow``
     - scratch one byte under 8 x (B + P) x (record size + 1) + 16,384 fails with SCRATCH and DETAIL 9 (record and page probe input), exactly enough passes, output 0 one record short fails with OVERFLOW, and each failure leaves the table invalid
   * - ``recovery_twice``
     - a recovered table stays marked, so the next PROBE recovers again, until RELEASE
   * - ``recovery_bus_error``, ``recovery_abort``, ``recovery_reset_ring``
     - SLVERR on the scratch reads, ABORT and a ring reset in mid-recovery, the table state after each, and a clean job after

Cover points
------------

The cover points of the plan are these scenarios. Each is reached by the run named beside it, which fails when the scenario did not happen. Functional coverage is not collected by a tool in this release.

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
* All keys equal forcing the sort-merge fallback (``recovery_smj_fallback``), and a build one row past capacity probed through recovery (``recovery_capacity``). Both fail until the recovery controller is built in.

Protocol models
---------------

``make model`` runs two Murphi models under rumur, outside CI.

* ``dv/protocol/ring_ownership.m`` models one ring's messages between software and the engine: posting with the ownership bit, one doorbell per posting, two-deep prefetch, descriptor reads that sample memory when issued, the data write, the status write and its response, the MSI, and a ring reset with reads and writes outstanding. It checks that the engine never writes a descriptor it does not own, that no posting runs twice, that no posting is stranded, and that there is no deadlock. It runs with rings of 1, 2 and 3 descriptors, which also stand for chains that loop back after 1 to 3 links. It leaves out the parameter block, more than one ring and the hash table, and a job has one data write.
* ``dv/protocol/reassembly.m`` models the read reassembly at message level with 3 slots, 2 IDs, 2 beats per burst, one credit stream and two decoder columns that share the slots left after the credit stream's evenly: slot allocation with one slot kept for the credit stream, the per-ID order, per-stream drain with consumers that stall at will, and abort with discard. It checks that every line reaches its stream in order exactly once, that no slot leaks, and that there is no deadlock. It leaves out the RAM read latency and the write skid, error beats, which travel like other beats, and the zipper's coupling of the columns' consumers, which stall independently in the model.

Each model also runs with planted faults, and the target fails unless every one of them is found. What the models decided is in the interface specification: a ring reset clears the ring's ENABLE (without it the model ran a job twice), and the reset-busy state waits for descriptor reads in flight.

Mutation testing
----------------

``make mutants`` runs the one-line RTL faults of ``dv/mutants/mutants.tsv``. They are deliberate test bugs: the draw script (``dv/mutants/draw.py``) picks each line with ``shuf`` from a fixed seed across the units and each fault from a fixed list of operators, the table is committed before any run, and ``dv/mutants/run.sh`` applies each row to a copy of the repository under ``build/mutants/`` and runs the test named in the table. A build error or a wall-clock time-out is never a kill.

The table holds 29 rows. One is waived as equivalent (M26, a reset value written as the constant it already equals). The four rows that survived the last full run (M32, M35, M38 and M42) are each killed by a new or stronger test, run on a copy of the tree before the new units were wired in: ``hash_table.queue_parity`` injects a parity fault into a bank queue, ``write_engine.zero_capacity`` opens a stream of capacity 0, ``page_decoder`` checks that every column is read in full and no further, and ``frontend.ring_basic`` counts the interrupt events of each ring. The whole table was not run to completion on this release, so ``make mutants`` is not part of ``.ci/run`` yet.

What is not run
---------------

* Coverage and formal targets are not built. The requirements add them once every unit runs at the top level, and the sort unit is held back and the recovery controller is not built. Cover points are therefore reached by named runs that fail when the scenario does not happen, and no tool measures line or branch coverage.
* ``make pnr`` (the layout flow) and the gate-level simulation of the synthesized netlist from unknown values in Icarus were not run.
* ``make synth`` was run unit by unit with the new flow (each unit synthesized once, buffered and sized before placement by OpenROAD, then timed). The run of the whole design did not finish in this release, so the README gives the units that did.
* The top-level testbench binds none of the units' checker modules, so the concurrent assertions of the units run only in their own benches.
* The new units (filter unit, partitioner and sort unit) have no rows in the mutant table yet.
* The protocol models were written while the RTL was being written, not before it. Their findings went into the specification and the RTL before this release.

Known issues
------------

Each line is a feature not yet built, a failing test, a missed or unmeasured target, or a weakness found by a run or by reading the design.

* SORT and SMJ complete with UNSUPPORTED, and CAPABILITIES leaves them out, because the sort unit failed its top-level runs although it passes its own benches, so this release leaves it out of ``rh_qae`` and builds it on its own (``rtl/rh_sort_unit.f``). With it wired in, the top-level simulation ran at about 600 cycles per CPU second. In the top-level runs a SORT completed with SUCCESS without writing output 0, or with OVERFLOW from the write engine where output 0 and scratch had exactly the specified sizes, and in the mixed runs the engine then stopped issuing AXI transfers. In the ``sort_unit`` bench the SMJ join pass found no match while the unit was being brought up, and only the rewind runs (``smj_rewind``, ``smj_rewind_keys2``) were seen to pass on the released version. The runs ``sort_*``, ``smj_*`` and ``mix_*`` are listed in ``dv/known_failures.txt``.
* The sort merge-pass target (3.6 records per cycle) is not shown at the top level. With behavioral read and write engines, the ``sort_unit`` bench measured 3.13 on presorted keys, below the target, and its random and equal-key rate runs did not finish before this release.
* The merge tree is large. One merge node takes about 44,000 cells before buffering, most of it in its 4-deep record banks, so the 15-node tree is about 660,000 cells. Its banks and queues carry no parity.
* A ring reset in mid-PARTITION never ends: RESET_BUSY and RUNNING stay set with nothing outstanding (``partition_errors``, listed as failing). The partitioner does not return to idle on that path.
* At the top level the scatter pass measured 2.17 and 2.19 records per cycle at fan-out 16 and 256, with almost every output burst a single line (``partition_rate_16`` and ``partition_rate_256``, listed as failing), and the filter took 5.65 rows per cycle against the unit's 8 (``filter_rate``). Neither cause was found before this release.
* The partitioner's scatter pass measured 3.90 records per cycle at fan-out 16 and 3.93 at fan-out 256 in its bench, below the 4 records per cycle of the plan. The write port takes one line per cycle, and each partition's partial first line costs a line of its own. Its RAM is about 54 KB (32 KB of write-combining buffer, 16 KB of null staging and small tables), above the 32 KB of the plan.
* The recovery controller is not built, so a PROBE on a table marked for recovery completes with UNSUPPORTED. The scrubber is not built, so SCRUB_CONTROL has no effect.
* Timing at 600 MHz is shown for some units only. After buffering before placement, the read engine (-488.6 ps), the write engine (-695.9 ps between flops), a table bank (-198.7 ps), the filter unit (-478.8 ps on its 64-bit row counters) and the job front end (-86.9 ps, on the soft reset input) still fail, and the whole design, the page decoder and the partitioner were not timed in this release. No RTL fix for these paths has been made yet.
* ``make pnr`` and the gate-level simulation from unknown values were not run.
* Coverage and formal targets are not built, and no tool measures line, branch or functional coverage.
* The mutant table holds 29 rows, one short of 30, and none of them is in the new units.
* The passing top-level tests access the registers a few cycles after a soft or ring reset ends. The runs that access them in the first cycle after (``mix_reset_soft`` and ``mix_reset_ring``) are among the failing mixed runs. The first cycle after ``rst_n`` is checked at the top, and the unit benches check it for their blocks.
* The top-level check that a flag set wins over a clear in the same cycle depends on hitting that cycle and only notes a miss. The interrupt bench (``irq`` run ``set_wins``) checks it deterministically.
* The probe rate (3.55 per cycle) is measured with no backpressure on the manager port.
* A bank of the hash table holds 2,047 duplicates in its overflow region, one fewer than the 2,048 of the specification, because the row that fills a chunk claims the next one. No top-level run reaches that limit.
* The front end's FIFOs report parity errors only to their checker, because the front end has no RAS event port. The decoder's bitmap buffers and value queues and the table's retirement buffer report under the datapath FIFO memory id, because the memory id list has no entries for them.
* The filter unit writes records of two keys at two per cycle (48 bytes), so a FILTER of two-key records that selects more than a quarter of its rows is limited by its output.
