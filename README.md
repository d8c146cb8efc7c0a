# Railhead-QAE

Railhead-QAE is a relational query offload engine in SystemVerilog. Software posts job descriptors on eight rings in host memory, and the engine runs each job over one 512-bit AXI4 manager port at 64 bytes per cycle, writing its results and a status word back to memory. The target is ASAP7 at 600 MHz on one clock.

```
            AXI4-Lite                                   irq_ring[7:0], irq_ras
                |                                               ^
          +-----v------+    +------------------+                |
          | registers  |<-->| job front end    |--- status, MSI +
          | interrupts |    | rings, WRR,      |
          +------------+    | recovery ctrl,   |
                            | sequencer        |
                            +--+------------+--+
        descriptors, params    |            |
   AXI R  +--------------+     |            |
  ------->| read engine  |-----+            |
          | 32 bursts,   |                  |
          | 64 KB reorder|                  |
          +------+-------+                  |
                 | lines                    |
          +------v-------+   rows   +-------v------+  results  +-----------+  AXI AW/W/B
          | page decoder |--------->| filter unit  |---------->| write     |------------>
          | unpack, CRC  |          | hash unit    |           | engine    |
          +--------------+          | hash table   |           +-----------+
                                    | partitioner  |
                                    | sort unit    |<--- leaf lines from the read engine
                                    +--------------+
          RAS unit: SECDED on every SRAM, parity on FIFOs, error log, counters, injection, table scrubber
```

## Features

Built and tested in this release:

- Eight descriptor rings in ring or chain mode, weighted round-robin at job granularity (weights 1 to 16), two-deep descriptor prefetch and parameter-block prefetch, ownership checks with doorbell races handled, status write-back after every data write response, and per-ring level interrupts with coalescing, a watchdog and MSI writes.
- BUILD and PROBE (inner, semi and anti join) end to end, from descriptor to status write-back.
- FILTER end to end: 8 lanes of range, equality, inequality and set predicates on key 0, key 1 or a filter column, ANDed, with the compacted records in output 0, the selection bitmap in output 1 and the null array in output 2.
- PARTITION end to end: a histogram pass, a prefix sum and a size check before any write, then a scatter pass at a fan-out of 16 to 256 through write-combining buffers in 32 SECDED banks, with byte strobes at unaligned partition edges, the offset table in output 1 and the null array in output 2.
- SORT and SMJ end to end: runs of 256 records formed on chip, 16-way merge passes through the scratch region, the sorted records in output 0 with the null array in output 2, and the merge join of two sorted sides in key, probe row and build row order.
- A read engine with 32 outstanding bursts of up to 2 KB over 8 AXI IDs, a 64 KB SECDED reassembly buffer that restores order, per-stream drain, and a drain of all outstanding responses on abort.
- A page decoder for bit widths 1 to 64 with null bitmaps and a CRC32C check per page, and record-stream input with a null array.
- A seeded, multiplier-free 64-bit hash whose partition and table fields are independent.
- A hash table of 16 SECDED banks holding 64K entries in two-choice 8-way buckets, an overflow region for duplicates, 4 probe lanes, and a retirement buffer that keeps matches in probe order and duplicates in build order.
- A write engine with write combining, 4 KB splitting, per-job B-response tracking, buffer bounds checks and overflow errors.
- Error containment per job for bus errors, page errors, descriptor errors, ECC errors and table errors, ring abort, per-ring reset, global soft reset and quiesce. A merge leaf or join side that takes a record below the one before it ends its SORT or SMJ with SORT_ORDER, so damaged scratch cannot hang the engine, and a write engine burst or line whose address or length fails parity is dropped and fails its job.
- A RAS unit with a first-error log, corrected and uncorrected counters, an interrupt, one-shot error injection into the memories, and background scrubbing under SCRUB_CONTROL: the hash table banks scrub as low-priority bank operations, and every other SECDED RAM wrapper skips the words not written since reset, reads idle words and writes a corrected word back when no write reached it in between. Every datapath FIFO, queue and window carries parity or SECDED, and every one-entry register and control table that does not is listed with its reason in the verification plan (FIFO and queue protection). A parity error poisons what the entry carries or fails the job that owns it, and is logged with the FIFO number of its unit (MEMORY 5, 9 or 12). In the write engine and front end queues, the W data path included, each entry keeps a second copy of its owner, so a parity error fails the job or ring that owns the entry. A merge leaf or join side that reads back a run out of sort order fails the job with SORT_ORDER. Every corrected error sets FLAGS bit 2 of its job, a corrected descriptor or parameter block line included, and every ECC event a hash table bank finds in a cycle is counted.

The sort unit is part of `rh_qae`: a folded bitonic network for groups of 16, a 16-way merge tree of 15 nodes at 4 records per cycle, a 512 KB run buffer shared by the 16 leaves as 256 chunks of 2 KB with ranked leaf reads, merge passes through memory and a merge-join stage, for SORT and for SMJ (inner, semi and anti join). It is also linted and elaborated as its own build (`rtl/rh_sort_unit.f`).

The recovery controller sits between the front end and the sequencer. A PROBE on a table marked for recovery runs as a series of internal jobs: copies of the saved BUILD inputs and the probe input into scratch, 16-way splits on the next hash bits down to depth 3, and a BUILD and PROBE per sub-partition, appended to output 0 in the specified order. A depth-3 sub-partition that overflows again is copied into scratch through the row filter and joined by the sort unit as a sort-merge join, with FLAGS SMJ_FALLBACK. A row filter after the hash unit keeps a sub-partition read from a line boundary to its own rows, and a write splice joins each internal job's output to the last one.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one module per file, with `rtl/rh_qae.f` as the file list of the shipped build |
| `rtl/macros/` | simulation models of the ASAP7 platform's fakeram and fakeregfile macros (synthesis keeps them as black boxes) |
| `dv/` | unit benches, the top-level testbench, the C reference model, protocol models and mutants |
| `doc/` | the interface specification, the design review table and the verification plan |
| `syn/` | the synthesis driver, the Yosys script for one unit, the OpenROAD and OpenSTA timing scripts, the layout driver with its flow configuration, SDC and sign-off report, the gate-level reset check, and the gate-level top-level runs with their flip-flop models |
| `include/` | the C register header |

## Building and testing

The checks need Verilator 5.052 (with `verilator_coverage`), slang, Yosys with `read_slang`, sby with the solvers its checks name (Yices by default, from the machine image; `.ci/run` installs Z3 and Boolector from Debian where they are missing), Python 3 with NumPy, make and a C++ compiler. `make model` also needs the Debian package `rumur`, and `make synth`, `make pnr` and `make gatesim` need OpenROAD (`make gatesim` also Icarus Verilog) and the OpenROAD flow scripts with the ASAP7 platform in `FLOW_HOME`.

The test command is:

```
make lint elab test mutants coverage formal
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build in `rtl/` (`rh_qae.f` and `rh_sort_unit.f`), with the waivers and their reasons in `rtl/lint_waivers.vlt` (and, for the sort unit's own build, `rtl/rh_sort_unit.vlt`) |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net, and on a bit of `irq_ring` or `irq_ras` that does not come straight from a flip-flop |
| `make test` | every bench under `dv/` that has a `files.f`, each run in its `runs` file, with assertions on and random initial state, builds and runs sharing one job slot per core, every build ahead of every run and the longest of each first (by the times recorded in `build/sim/times.txt`, else by size and cycle limit); each bench is built once with line and user coverage, and each run writes `build/sim/<bench>/coverage/<run>.dat`; `make test BENCH=top.filter_rate` runs one bench or run; a run listed in `dv/known_failures.txt` is reported as known and does not fail only when it fails with exactly the failure its entry expects, and fails otherwise |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs) against the runs that must catch them: one copy of the repository under `build/mutants/tree/` holds every row, each selected at run time by `+mutant=<n>`, so each bench is built once for all its rows, and each row's test first runs with no row selected as a control that must pass (`dv/mutants/README.md`) |
| `make coverage` | after `make test`, merges the coverage of every run and reports lines and branches per unit (folder of `rtl/`) and for the whole RTL, checkers and macro models left out, with the exclusions and their reasons in `dv/coverage_exclusions.txt`, and lists every covergroup bin of the top-level bench; it fails below 90% of lines or branches or on a missed bin unless `dv/known_failures.txt` lists the shortfall (`coverage.lines`, `coverage.branches`, `coverage.bins`) with the report line it expects, and on missing or unreadable data; report in `build/coverage/report.txt`, uncovered lines and branches in `build/coverage/uncovered.txt` |
| `make rates` | the top-level runs that measure a figure, each over four seeds (its own and the three after it), printing the lowest and highest of each figure (outside CI) |
| `make formal` | the formal checks of `dv/formal/` under sby (`dv/formal/run.sh`) |
| `make model` | the Murphi models in `dv/protocol/` under rumur, plus planted model faults that each must be found (outside CI) |
| `make synth` | full-size synthesis for ASAP7 at 600 MHz, one netlist per unit and parameter set with the RAM macros as black boxes, buffered and sized before placement by OpenROAD, then timed unit by unit and linked up to the top; fails when a unit fails or the worst setup or hold slack is negative (outside CI) |
| `make pnr` | after `make synth` of the same sources, every unit of the hierarchy through the stock OpenROAD flow in `build/pnr/<cell>/`, each with the units below it as blocks, from `syn/pnr_config.mk` and `syn/pnr.sdc`, with a summary in `build/pnr/summary.txt`; fails unless every unit has every net routed, no router DRC violation and setup and hold slack not negative at the slow (WC) and fast (BC) corners; `make pnr PNR_TOP=<cell>` runs one unit (outside CI) |
| `make gatesim GATE_TOP=unit` | the unit's routed netlist, else its synthesized one with those of the units below it, in Icarus from unknown state through reset, failing on any output bit that is not 0 or 1 in reset or four cycles after it, unless it is a payload whose valid is 0 (outside CI) |
| `make gatetop GATE_UNITS="unit ..."` | the top-level bench under Verilator, without coverage, with the synthesized netlists of the units named (and of the units below them) in place of their RTL, the platform's combinational cells and the flip-flop models of `syn/gate_cells.v`, running `build_probe_inner` and `sort_one_pass` (outside CI) |

## Measured results

Every figure below was measured by the make target named beside it. The targets are the requirements'. In every run that measures a figure the memory model answers reads and write responses after 200 cycles (900 where the row says so). Runs that measure nothing answer writes after a quarter of the read latency. Where the make target is `make rates`, the figure is the worst over four seeds (the lowest rate, the most cycles), from one run of `make rates` on the final tree.

| Figure | Target | Measured | Make target (run) |
| --- | --- | --- | --- |
| Probes per cycle, uniform random 64-bit keys, table half full, row identifier column | at least 3.2 | 3.44 | `make rates` (top.probe_rate) |
| Probes per cycle in the hash table alone, half full | | 3.95 | `make test` (hash_table.rate_half_fill) |
| Inserts per cycle in the hash table alone, empty to half full | | 3.99 | `make test` (hash_table.rate_half_fill) |
| Cycles from a faulted job's last outstanding response, read or write, to its status write, SLVERR with 8 reads outstanding | at most 2,000 | 17 | `make rates` (top.slverr_last_beat_8) |
| Same, with SORT, SMJ, PARTITION, FILTER and join jobs on the other seven rings, which complete with every row | at most 2,000 | 19 (worst of three faulted jobs) | `make rates` (top.mix_fault_isolation) |
| Same, SLVERR on a last beat with 31 other reads outstanding | at most 2,000 | 20 | `make rates` (top.slverr_last_beat) |
| Table fill at the first overflow, uniform random keys | well past half | 0.779 | `make test` (top.half_fill_1) |
| Table fill at the first overflow, three seeds | well past half | 0.783, 0.800, 0.800 | `make test` (hash_table.fill_seed1 to fill_seed3) |
| Table clear, buckets and overflow chunks | at most 1,024 cycles | 525 cycles | `make test` (hash_table.clear) |
| Probes per cycle in the hash table alone, half full, a scrub request every 16 cycles | | 3.95 | `make test` (hash_table.rate_half_fill_scrub) |
| Read engine lines per cycle, all consumers ready | 1.0 (64 B) | 1.000 | `make test` (read_engine.rate) |
| Write engine bytes per cycle on one long stream | 64 | 63.40 | `make test` (write_engine.rate) |
| Decoder rows per cycle, one 64-bit key column | 8 | 7.93 | `make test` (page_decoder.rate) |
| Sort merge records per cycle, two passes, random, equal and 16 distinct keys, behavioral read and write engines | at least 3.6 | 3.72, 3.73, 3.72 | `make test` (sort_unit.rate_random, rate_equal, rate_few16) |
| Same, presorted and reverse-sorted keys | at least 3.6 | 3.56, 3.49 | `make test` (sort_unit.rate_presorted, rate_reverse) |
| Same, three passes, random and presorted keys | at least 3.6 | 3.83, 3.70 | `make test` (sort_unit.rate_three_pass_random, rate_three_pass_presorted) |
| Same, two passes at 900 cycles of latency, random and presorted keys | at least 3.6 | 2.00, 2.04 | `make test` (sort_unit.rate_random_900, rate_presorted_900) |
| Last merge pass records per cycle at the top level, from its first scratch read to its last output beat, random, presorted and equal keys | at least 3.6 | 3.209, 2.991, 2.991 | `make rates` (top.sort_rate_random, sort_rate_presorted, sort_rate_equal) |
| Same, two-pass SORT of 16,384 records with a null array: random, presorted, reverse-sorted, equal and 16 distinct keys | at least 3.6 | 3.070, 2.885, 2.767, 2.869, 2.930 | `make rates` (top.sort_merge_two_random, _presorted, _reverse, _equal, _few) |
| Same, three-pass SORT of 69,632 records, random keys | at least 3.6 | 3.523 | `make rates` (top.sort_merge_three_random) |
| Same, three-pass, presorted, reverse-sorted, equal and 16 distinct keys | at least 3.6 | 3.615, 3.494, 3.623, 3.604 | `make rates` (top.sort_merge_three_presorted, _reverse, _equal, _few) |
| Same, two-pass SORT at 900 cycles of latency, random and presorted keys | at least 3.6 | 1.826, 1.864 (reads and write responses at 900 cycles) | `make rates` (top.sort_merge_far_random, sort_merge_far_presorted) |
| SMJ join pass of two presorted sides of 16,384 rows, records and pairs per cycle | | 1.93, 0.72 | `make test` (top.smj_rate_presorted) |
| Lines read by each re-read of a 661-line inner SMJ build group, and pairs per cycle | at most one 2 KB burst (32 lines) outside the group | 663 (one line before the group and two after), 0.84 pairs per cycle | `make test` (top.smj_group_reread) |
| Cycles of a semi and an anti SMJ of equal keys | | 31,896 and 31,635, against the specification's bound of 282,144 | `make test` (top.smj_equal_semi, smj_equal_anti) |
| Inner SMJ whose build group of 33,000 records is larger than the run buffer, null keys in its head block: pairs per cycle, lines outside the group in a re-read | | 0.99, 2 | `make test` (top.smj_group_large) |
| SORT or SMJ whose scratch was damaged between passes: completion code, with a FILTER, a BUILD and PROBE and a PARTITION on other rings completing against the model | SORT_ORDER | SORT_ORDER, others complete | `make test` (top.sort_order_runs, sort_order_merge, sort_order_runs_high, sort_order_merge_high, smj_order) |
| Merge tree parity: a single flip injected with MEMORY 12 fails the SORT, a double flip is not found | ECC_ERROR, SUCCESS | ECC_ERROR with KIND 3 and MEMORY 12 logged, SUCCESS | `make test` (top.merge_tree_parity_single, merge_tree_parity_double) |
| Merge tree and bitonic network records per cycle (one leaf, 16 leaves, equal keys) | 4 | 4.000 | `make test` (sort_core.tree_rate_one_leaf, tree_rate_random, tree_rate_equal, bitonic_rate) |
| Partition scatter records per cycle in the partitioner alone, fan-out 16 and 256 | 4 | 3.89, 3.93 | `make test` (partitioner.rate_16, rate_256) |
| Same, with the null array written (a 17-byte row fills the 64-byte write port at 3.76 records per cycle) | 4 | 3.76, 3.72 | `make test` (partitioner.rate_16_nulls, rate_256_nulls) |
| Partition scatter records per cycle at the top level, fan-out 16 and 256 | 4 | 1.22, 1.18 | `make rates` (top.partition_rate_16, partition_rate_256) |
| Filter rows per cycle in, one 64-bit key column, about half selected (the 16-byte records and the bitmap need 65 bytes per cycle of the 64-byte write channel at 8 rows per cycle) | 8 | 7.01 | `make rates` (top.filter_rate) |
| Filter input bytes per cycle, a quarter selected, so that the output fits the write channel | 64 | 63.90 | `make rates` (top.filter_rate_quarter) |
| Filter unit rows per cycle in, write streams always ready, one 64-bit key column, half selected | 8 | 7.90 | `make test` (filter_unit.rate_half) |
| Same, a quarter selected, one and two key columns | 8 | 8.00, 8.00 | `make test` (filter_unit.rate_quarter, rate_two_keys) |
| Formal proofs passing and planted faults found (Verification plan, Formal proofs) | every one | 11 of 11 proofs and 11 of 11 faults (bounded: read engine depth 16, front-end table ownership 60 and status ownership 20, merge node 10, partition write combining 8, chunk list 9; the other five by induction) | `make formal` |
| RTL lines and branches covered over every run of `make test` | 90% each | 98.6% (10,912 of 11,063) and 97.8% (4,444 of 4,544) | `make coverage` |
| Covergroup bins of the top-level bench hit, and cover properties of the checkers bound there | every one | 112 of 112 bins, 8 of 10 cover properties (two of the sequencer checker missed, listed) | `make coverage` |
| Mutant rows in CI killed (deliberate test bugs) | every row, at most two waived | 37 of 37 killed, 2 waived as equivalent | `make mutants` |
| `bash .ci/run` on a clean clone with an empty HOME, 8 cores: wall clock and CPU (user plus system) | CPU at most 120 core-minutes | 2,727 s, 13,497 CPU-s (225 core-minutes) with two layouts of 2 cores each running beside it for most of its time. An earlier tree with nothing else running: 1,272 s, 9,768 CPU-s (163 core-minutes) | `.ci/run` (all targets) |

Synthesis for ASAP7 at the slow corner with a 1,667 ps clock (600 MHz), at full size with the RAM macros as black boxes. Each unit is synthesized on its own and the units below it stay cells, so the hierarchy is kept at unit boundaries. A unit used with one parameter set is synthesized once for all its instances, and a unit used with several gets a netlist for each set, named after the parameters that differ (`rh_sort_leaf_fill_leaf0` to `rh_sort_leaf_fill_leaf15`, `rh_page_column_nullbitmap0` and `rh_page_column_nullbitmap1`). Besides the top's units, the table's banks and bank queues, the partitioner's scatter, combine and null stages, the page decoder's columns, and the sort unit's merge nodes, leaf fills, leaf drains, run buffer, bitonic sorter, read rank, join and writer are units, as are the run buffer's 16 banked RAMs (`rh_ram_banked`). Every netlist then gets the buffering and gate sizing that the OpenROAD flow does before placement (`repair_design` and `repair_timing`) and is timed with input and output delays of 333 ps maximum and 166 ps minimum on every port. A parent is buffered and timed with the timing models and pin views of its buffered units, so its figures include the paths between them, and the step fails if a unit links fewer pins than its model has. Data pins only are timed, because resets are unbuffered before placement. Cells and flip-flops count one instance of a unit without the units below it.

`make synth` runs independent steps in parallel within a memory budget (`SYNTH_MEMORY_GB`, 20 by default, and `SYNTH_JOBS`, the core count by default), starts a parent only when its units are done, and keeps every result in `build/synth/cache` (or `RH_SYNTH_CACHE`), keyed by the files each unit reads, its parameters and the scripts, so a later run from this tree or another repeats only what changed. A step past `SYNTH_TIMEOUT_MIN` (360 by default) is stopped. A unit that fails or is stopped is named in the summary (`build/synth/rh_qae/summary.txt`) and makes the target fail. The target also fails when the whole design's worst setup or hold slack is negative, and it names the units whose figures are negative.

The whole `rh_qae` was synthesized, buffered and timed from a clean cache on the tree before the page decoder's mend below (`make synth`, 8 cores, 19 minutes of wall time, 145 minutes of steps, none over 1.5 GB): 5,419,541 cells before buffering and 6,095,935 after, 762,517 flip-flops and 1,223 macros. The worst setup slack is -1,291.3 ps and the worst hold slack +64.7 ps, so 600 MHz is not met and `make synth` fails (Known issues).

| Unit | Instances | Cells before buffering | Cells after | Flip-flops | Macros | Worst setup slack (ps) | Worst hold slack (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `rh_qae` without its units | 1 | 48,655 | 56,493 | 4,885 | 0 | -1044.9 | +64.7 |
| `rh_sort_unit` without the units below | 1 | 166,673 | 180,997 | 16,190 | 0 | -1291.3 | +73.1 |
| `rh_partitioner` without its three stages | 1 | 74,533 | 82,988 | 13,899 | 4 | +44.4 | +72.4 |
| `rh_page_decoder` without its columns | 1 | 78,122 | 88,539 | 12,855 | 9 | -32.8 | +76.4 |
| `rh_hash_table` without its banks and bank queues | 1 | 118,340 | 135,522 | 14,656 | 40 | +34.3 | +67.2 |
| `rh_write_engine` | 1 | 143,385 | 158,247 | 22,883 | 22 | +25.2 | +73.4 |
| `rh_filter_unit` | 1 | 161,475 | 184,626 | 17,448 | 0 | +224.9 | +79.3 |
| `rh_read_engine` | 1 | 58,676 | 68,410 | 9,763 | 72 | +80.9 | +73.8 |
| `rh_hash_unit` | 1 | 90,030 | 98,013 | 21,543 | 0 | +32.3 | +99.7 |
| `rh_recovery_controller` | 1 | 60,668 | 67,646 | 10,519 | 0 | +178.8 | +78.2 |
| `rh_job_frontend` | 1 | 62,480 | 69,061 | 10,588 | 0 | +0.9 | +67.2 |
| `rh_job_sequencer` | 1 | 30,984 | 33,892 | 6,189 | 19 | +429.4 | +72.8 |
| `rh_registers` | 1 | 11,884 | 13,076 | 1,664 | 0 | +751.2 | +83.9 |
| `rh_irq_ctrl` | 1 | 6,213 | 6,779 | 974 | 0 | +200.9 | +83.1 |
| `rh_ras`, at the top's parameters | 1 | 2,567 | 2,747 | 638 | 0 | +616.0 | +75.4 |
| `rh_sort_run_buffer` | 1 | 102,798 | 118,719 | 13,358 | 0 | -732.0 | +73.8 |
| `rh_sort_leaf_drain` | 16 | 41,499 | 46,787 | 5,325 | 0 | -667.8 | +75.9 |
| `rh_sort_bitonic` | 1 | 99,978 | 113,064 | 14,289 | 0 | +386.9 | +79.1 |
| `rh_sort_writer` | 1 | 36,001 | 40,633 | 4,989 | 0 | 0.0 | +79.0 |
| `rh_sort_join` | 1 | 60,746 | 67,060 | 11,685 | 2 | +131.3 | +71.6 |
| `rh_sort_read_rank` | 1 | 32,209 | 33,505 | 11,840 | 0 | +1007.3 | +71.5 |
| `rh_sort_leaf_fill_leaf0` to `_leaf15`, one netlist each | 16 | 2,766 | 3,126 | 456 | 0 | +205.0 | +100.0 |
| `rh_sort_merge_node` | 15 | 51,893 | 56,530 | 8,360 | 0 | +58.4 | +84.5 |
| `rh_partition_combine` | 1 | 244,045 | 275,149 | 44,768 | 196 | +89.3 | +71.5 |
| `rh_partition_nulls` | 1 | 117,381 | 135,640 | 11,090 | 28 | +59.8 | +71.5 |
| `rh_partition_scatter` | 1 | 30,292 | 33,715 | 2,357 | 0 | +2.1 | +79.0 |
| `rh_page_column_nullbitmap1` | 3 | 71,502 | 82,147 | 7,527 | 21 | +42.6 | +77.0 |
| `rh_page_column_nullbitmap0` | 1 | 61,177 | 70,079 | 6,874 | 0 | +207.2 | +80.7 |
| `rh_table_bank_queue` | 16 | 11,344 | 12,768 | 1,754 | 0 | +334.2 | +103.9 |
| `rh_table_bank` | 16 | 89,994 | 102,161 | 11,855 | 42 | +115.9 | +71.5 |
| `rh_ram_banked` | 16 | 12,355 | 14,342 | 1,147 | 6 | +75.5 | +75.1 |
| whole `rh_qae`, every instance | | 5,419,541 | 6,095,935 | 762,517 | 1,223 | -1291.3 | +64.7 |

Every failing path of the whole design lies in the sort unit or at its boundary. The top fails only on paths into the sort unit's `seq_sort_abort` and `seq_sort_job_valid` (-1,044.9 and -1,026.2 ps), which the sort unit needs almost at once, and on its inject stages 3 and 12, fed from the sort unit's inject-taken outputs (-945.9 and -69.9 ps). Inside the sort unit the abort and the join reach the run buffer's read requests combinationally (-1,291.3 ps), the pass geometry's arithmetic fails by 1,089.7 ps from register to register, and the paths to the run buffer's allocation pins and to the drains' grants and clears fail by up to 618.3 ps. The run buffer arbitrates its 16 read requests and updates its chunk list in the cycle they arrive (-732.0 ps), and a leaf drain takes the job's `wide` flag straight into a carry chain of record offsets (-667.8 ps).

The page decoder's failing path started at a column's `buffer_ready`, which came late from zero tests on the parser's wide counters, and ran through the line buffer's read pick. The parser now keeps each zero and trailer test in a flag updated with its counter, the unpacker takes a page's empty bit from its description entry, and the decoder rounds the column line counts up a cycle before the start. `make synth SYNTH_TOP=rh_page_decoder` on the final tree gives +121.8 ps for the decoder without its columns (was -32.8), +155.5 ps for `rh_page_column_nullbitmap1` (was +42.6) and +184.0 ps for `rh_page_column_nullbitmap0` (was +207.2), with hold at +76.4, +76.1 and +80.7 ps. The whole `rh_qae` was not synthesized again after that change.

The soft reset mends of this release changed the register block, the interrupt controller, the front end, the read engine, the write engine and the package. The five units were synthesized again on their own on the final tree (`make synth SYNTH_TOP=<unit>`), and their figures below replace their rows above. The whole `rh_qae` was not synthesized again.

| Unit | Cells before buffering | Cells after | Flip-flops | Macros | Worst setup slack (ps) | Worst hold slack (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| `rh_write_engine` | 144,390 | 159,162 | 22,886 | 22 | +1.0 | +73.4 |
| `rh_read_engine` | 58,973 | 68,830 | 9,770 | 72 | +1.8 | +73.8 |
| `rh_job_frontend` | 62,439 | 68,981 | 10,600 | 0 | +81.2 | +67.2 |
| `rh_registers` | 11,893 | 13,089 | 1,674 | 0 | +770.5 | +83.4 |
| `rh_irq_ctrl` | 6,233 | 6,836 | 974 | 0 | +220.9 | +83.5 |

The write engine's worst path now runs from the soft reset hold input to a data write tracking counter (+25.2 ps before), and the read engine's from its free slot count through the burst pick to the AR register (+80.9 ps before). Both meet 600 MHz with no margin for wires.

### Layout

`make pnr` lays out every unit of the hierarchy that `make synth` found, each cell type once with the parameters of its instances, through the stock OpenROAD flow for ASAP7: the flow's own synthesis, floorplan, placement, clock tree, global and detailed routing and the final report. It takes the units, parameters, netlists and timing models from the finished `make synth` of the same sources, and it fails at once when there is none. `make pnr PNR_TOP=<cell>` lays out one unit. The whole block is far past 40,000 cells, so it is laid out unit by unit. A unit with units below it (`rh_qae`, `rh_sort_unit`, `rh_partitioner`, `rh_page_decoder`, `rh_hash_table` and `rh_sort_run_buffer`) is laid out with its own logic only, its units entering as blocks: black boxes in the flow's synthesis, with the timing model that `make synth` wrote for each and a LEF view made by `syn/pnr.py`, square and sized for the unit's cells at the configured utilization, with its pins spread over its edges. These views leave out the unit's real pin positions and wires, and both corners use the slow-corner model, the only one `make synth` writes. Units run in parallel within `PNR_JOBS` (2) and `PNR_MEMORY_GB` (20), smallest first, each up to `PNR_TIMEOUT_MIN` if set, and a unit whose inputs have not changed since its last finished run reports that run. The summary in `build/pnr/summary.txt` has a row per unit, and the target fails unless every unit passes.

Every unit uses the same configuration (`syn/pnr_config.mk`, with `syn/pnr_io.tcl` and `syn/pnr_repair.tcl`) and SDC (`syn/pnr.sdc`), with a 1,667 ps clock (600 MHz) and input and output delays of 333 ps maximum and 166 ps minimum on every port, as in synthesis. The flow repairs and times both corners, WC (slow, 0.63 V, 100 C) and BC (fast, 0.77 V, 25 C). A unit passes when every net is routed, the router reports no DRC violation and setup and hold slack are not negative at either corner. Slack after routing is computed from parasitics estimated on the global routes, because the platform has no extraction rules. Cells count the standard cells of the routed netlist, with buffers and clock tree but without taps and fillers.

The minimum input delay is measured from the ideal clock edge, while a unit's own flops see the clock after its tree's insertion delay, about 350 ps at WC on a unit of 12,000 flops. Every input bit that reaches a flop or a macro pin straight from a port must therefore be delayed by the difference, which on units with thousands of such bits takes more hold buffers than the flow allows by default. The configuration places pins on M6 and M7 as well as M4 and M5, holds the clock pin to the middle of the left edge, repairs timing after global routing instead of right after the clock tree (where the flow prices the unrouted clock nets at about twice their routed resistance), and lets that repair insert as many buffers as the unit has cells.

`make pnr` was not run as a whole on the final tree. The soft reset mends changed `rh_irq_ctrl` and `rh_registers`, the two changed units that had been laid out, and both were laid out again with the final configuration (`make pnr PNR_TOP=<unit>`, 2 cores, with other runs beside them). `rh_registers` was laid out from the final tree. `rh_irq_ctrl` was laid out from the first commit of the mends, whose `make synth` netlists of that unit are byte for byte those of the final tree, because the later changes touch no file it reads except a package struct it does not use. The other runs below were made one unit at a time on the tree before the page decoder's mend, with the configuration named in the last column, and were not run again after this release's changes, none of which touches their own RTL files.

| Unit | Cells | Routed | DRC | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Result | Wall time, peak memory | Configuration |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `rh_ras`, at the top's parameters | 3,637 | every net | 0 | +831.7 | +29.5 | +1,153.6 | +34.2 | pass | 37 min, 3.2 GB | an earlier release's, pins on M4 and M5 |
| `rh_irq_ctrl`, after the soft reset mends | 7,649 | every net | 0 | +334.7 | +33.7 | +830.2 | +37.9 | pass | 47 min on 2 cores, 2.8 GB | the final one |
| `rh_registers`, after the soft reset mends | 16,641 | every net | 0 | +559.7 | +11.0 | +1,030.3 | +38.5 | pass | 71 min on 2 cores, 4.9 GB | the final one |
| `rh_table_bank_queue` | 12,650 | every net | 0 | +58.1 | +39.9 | +677.4 | +51.5 | pass | 81 min on 2 cores, 4.6 GB | an earlier release's, pins on M4 and M5 |
| `rh_sort_leaf_fill_leaf0` to `_leaf14`, each | 3,026 to 3,032 | every net | 0 | +263.7 to +280.4 | +27.8 to +35.0 | +786.5 to +838.1 | +42.8 to +48.1 | pass | 19 to 27 min on 1 core, up to 3.1 GB | pins also on M6 and M7 (leaf 5 to 14 with the larger buffer cap at the clock tree step as well) |
| `rh_sort_read_rank` | | | | | | | | fails | stopped after 2 h | pins also on M6 and M7. The clock tree step stopped at the default buffer cap (RSZ-0060) with hold at -136.5 ps at WC. With the larger cap it passed the clock tree and global routing, and detailed routing still had 14,421 violations halfway through its first pass at 16 GB, when it was stopped |
| `rh_sort_writer` | | | | | | | | fails | 111 min | pins also on M6 and M7, larger buffer cap: detailed routing had 16,509 violations in its second pass at 13 GB when the kernel ended it for memory, with other layouts running |
| `rh_partition_scatter` | | | | | | | | fails | 131 min | the same: global routing ended with congestion (GRT-0116) |
| `rh_ram_banked`, at the run buffer's parameters | | | | | | | | fails | 42 min | pins on M4 and M5: the clock tree step stopped at the buffer cap with hold at -189.5 ps at a macro's write data pins. With the clock pin held to the middle and repair after global routing, detailed routing had 2,732 violations halfway through its first pass at 12 GB when the kernel ended it for memory |
| `rh_job_sequencer` | | | | | | | | fails | 33 min | pin placement needed 12,162 places against 11,344 on M4 and M5. With M6 and M7 too it passed pin placement, and detailed placement in the clock tree step could not place a clock buffer between two register files (DPL-0036) |
| `rh_sort_leaf_fill_leaf15`, `rh_sort_leaf_drain`, `rh_sort_merge_node`, `rh_read_engine`, `rh_qae` and every other unit | | | | | | | | not run | | |

`make gatesim` simulates a unit's netlist in Icarus Verilog with the platform's cell models and the macro models in `rtl/macros`. It takes the routed netlist where `make pnr` made one, else the buffered netlist of `make synth` (`GATE_SYNTH` names another synthesis folder), with the netlists of the units below it. Every register starts unknown, the inputs are held at 0, and reset is asserted for eight cycles. Every output bit must be 0 or 1 in reset and four cycles after it, except a payload while its valid is 0. A payload is paired with its valid by name (`out_records` with `out_valid`, an AXI channel's payload with the channel's valid, the fields of a RAS event with its own valid bit), and `syn/gatesim.py` lists the pairs that do not follow the names: the merge node's, bitonic sorter's and leaf drain's lane flags, the leaf fill's drain run and chunk request (taken only with `drain_push` and `wants`), and a decoder column's queue heads (with `count`) and last page address (read only once the column has `ended`). A payload must be known whenever its valid is not 0.

The netlists below are the buffered ones of a `make synth` of the whole `rh_qae` made before this release's RTL changes, each run with `make gatesim GATE_TOP=unit GATE_SYNTH=<folder>`. Every unit passed, and the last column names the payloads that were unknown while their valid was 0. After the last RTL change ten of them were run again on the netlists of the final `make synth` (`make gatesim GATE_TOP=unit` in that tree), and each passed with no unknown output: `rh_ras` (5 outputs), `rh_registers` (22), `rh_ram_banked` (7), `rh_job_sequencer` (36), `rh_partition_scatter` (8), `rh_sort_merge_node` (9, before the change to the bit positions of its injected flip), `rh_job_frontend` (20), `rh_table_bank` (17), `rh_recovery_controller` (15) and `rh_write_engine` (29). The others were not run again. After the soft reset mends, the routed netlists of `rh_irq_ctrl` (5 outputs, `irq_wr_line` unknown while its valid is 0) and `rh_registers` (24 outputs, none unknown) and the buffered netlists of `make synth SYNTH_TOP=<unit>` of `rh_read_engine` (22 outputs), `rh_write_engine` (29) and `rh_job_frontend` (21) passed `make gatesim GATE_TOP=<unit>` on the final tree, each with no unknown output but the payloads the table names (and `rd_seq_corrected_job` of the read engine).

| Unit | Outputs checked | Unknown | Payloads unknown while their valid is 0 |
| --- | --- | --- | --- |
| `rh_ras`, at the top's parameters | 4 | 0 | none |
| `rh_sort_leaf_fill_leaf0` to `_leaf15`, each | 12 | 0 | `cmd`, `drain_run`, `request` |
| `rh_irq_ctrl`, routed after the soft reset mends | 5 | 0 | `irq_wr_line` |
| `rh_table_bank_queue` | 4 | 0 | `queue_bank_op` |
| `rh_ram_banked` | 7 | 0 | `scrub_event` |
| `rh_registers` | 21 | 0 | none |
| `rh_job_sequencer`, with its macro models | 36 | 0 | 13 (the commands, job tags, open requests and done word, and its two RAS events) |
| `rh_partition_scatter` | 8 | 0 | `wanted_partition` |
| `rh_sort_read_rank` | 2 | 0 | `winner` |
| `rh_sort_writer` | 9 | 0 | `bytes` |
| `rh_sort_leaf_drain` | 8 | 0 | `out_lane_valid`, `out_records`, `out_run_end` |
| `rh_sort_merge_node` | 6 | 0 | `out_lane_valid`, `out_records` |
| `rh_read_engine` | 18 | 0 | `m_axi_araddr`, `m_axi_arid`, `m_axi_arlen`, `rd_ras_scrub_event`, `rd_unit_data` |
| `rh_sort_join` | 15 | 0 | `join_ras_event`, `join_ras_scrub_event`, `out_bytes` |
| `rh_job_frontend` | 21 | 0 | `fe_rd_cmd`, `fe_seq_job`, `fe_wr_line` |
| `rh_page_column_nullbitmap0` | 19 | 0 | `error_address`, `error_code`, `last_page_address`, `pop_nulls`, `pop_values` |
| `rh_recovery_controller` | 15 | 0 | none |
| `rh_page_column_nullbitmap1` | 19 | 0 | the same and `scrub_event` |
| `rh_hash_unit` | 3 | 0 | `hash_ht_beat` |
| `rh_sort_bitonic` | 5 | 0 | `out_group_end`, `out_lane_valid`, `out_records` |
| `rh_table_bank` | 17 | 0 | `bank_retire_next_subarray`, `bank_retire_result`, `bank_walk_chunk` |
| `rh_partition_nulls` | 7 | 0 | `line`, `null_event`, `scrub_events` |
| `rh_write_engine` | 29 | 0 | the AW and W payloads, `wr_fe_ack`, `wr_irq_ack`, `wr_ras_scrub_event` |
| `rh_filter_unit` | 12 | 0 | `filter_dec_cmd`, `filter_wr_line`, `filter_wr_open` |
| `rh_partition_combine` | 12 | 0 | `line`, `scrub_events` |
| `rh_sort_run_buffer`, with its 16 `rh_ram_banked` | 15 | 0 | `leaf_key`, `ras_event`, `read_data`, `read_poison`, `scrub_events` |
| `rh_page_decoder`, with its four columns | 12 | 0 | `dec_ras_scrub_event`, `dec_rd_cmd`, `dec_row_beat`, `dec_seq_done` |

`make gatetop` builds the top-level bench with the synthesized netlists of the named units in place of their RTL. It follows the instances down from the bench to the netlists, leaves out every RTL file whose modules are no longer reached, and takes each checker file as a copy without the binds to modules that are no longer built from RTL. It takes the platform's combinational cell models and, for the flip-flops, the clocked models in `syn/gate_cells.v`, and it fails when a netlist uses a flip-flop cell that file does not model (every netlist of this release uses only `DFFASRHQNx1` and `DFFHQx4`). Verilator 5.052 compiles the platform's own flip-flop models, but evaluates them wrongly in a unit's netlist: with them the bench ran `rh_registers` with every AXI-Lite read returning the data of the read before it. A short bench that reads the JOBS_DONE registers of rings 0 to 2 from that netlist gets 0x100, 0x101 and 0x102 in Icarus with the platform's models and under Verilator with `syn/gate_cells.v`, but 0x0, 0x100 and 0x101 under Verilator with the platform's models, although a chain of two flip-flops of either cell shifts correctly there. The cause was not found. The reset check from unknown state stays in Icarus with the platform's models, because the clocked models are 2-state under Verilator.

| Units as netlists | Cells | Build CPU-s (verilate, compile) | `build_probe_inner` | `sort_one_pass` | Make target |
| --- | --- | --- | --- | --- | --- |
| `rh_registers` with the platform's flip-flop models | 13,265 | 89, 346 | fails (ring 1's JOBS_DONE reads ring 0's count) | fails (JOBS_DONE of rings 0 and 1 swapped by the lag) | `make gatetop GATE_UNITS=rh_registers`, run before `syn/gate_cells.v` was added |
| `rh_registers`, `rh_irq_ctrl`, `rh_ras` and `rh_job_sequencer` (with its macro models), before the soft reset mends | 56,494 | 115, 378 | passes, 32 jobs checked, 17 CPU-s | passes, 4 CPU-s | `make gatetop GATE_UNITS="rh_registers rh_irq_ctrl rh_ras rh_job_sequencer"` |
| `rh_registers` and `rh_irq_ctrl` after the soft reset mends | 19,925 | not recorded | passes, 26 CPU-s | passes, 6 CPU-s | `make gatetop GATE_UNITS="rh_registers rh_irq_ctrl"` |
| `rh_job_frontend` after the soft reset mends | 68,981 | not recorded | passes, 25 CPU-s | passes, 6 CPU-s | `make gatetop GATE_UNITS=rh_job_frontend` |
| `rh_job_frontend` and `rh_read_engine` (with its 72 macro models), before the soft reset mends, not run again | 120,904 | 205, 344 | fails: the first job ends with PAGE_ERROR from the decoder, the next with TABLE_ERROR | fails: the SORT ends with PAGE_ERROR and writes no record | `make gatetop GATE_UNITS="rh_job_frontend rh_read_engine"` |
| `rh_read_engine` alone, before the soft reset mends, not run again | 60,114 | 118, 306 | fails: no job completes in 300,000 cycles, 140 CPU-s | fails: the bench's watchdog at 400,000 cycles, after 16 reads with none outstanding, 192 CPU-s | `make gatetop GATE_UNITS=rh_read_engine` |

The run buffer and the page decoder took 3.4 GB each in Icarus. `rh_partitioner` with its three stages passed 3.8 GB while Icarus was still compiling and was stopped, and `rh_hash_table`, `rh_sort_unit` and `rh_qae`, which hold 0.5 to 5.9 million cells with their units, were not run.

## Known issues

The full list, with reasons, is in `doc/verification.rst` (Known issues), and each failing run is in `dv/known_failures.txt`. In short:

- Missed merge rates. At the top level the last merge pass, timed from its first scratch read to its last output beat, of a two-pass SORT of 16,384 records reaches 2.767 to 3.070 records per cycle by key order (2.885 presorted), `sort_rate_random` 3.209, `sort_rate_presorted` and `sort_rate_equal` 2.991, the three-pass SORTs of 69,632 records 3.523 (random) and 3.494 (reverse-sorted), and 1.826 and 1.864 at 900 cycles of latency, each the worst of four seeds (`make rates`), against 3.6. The three-pass presorted, equal and 16-value SORTs reach 3.615, 3.623 and 3.604. In the sort unit's bench presorted and reverse-sorted keys reach 3.56 and 3.49, and about 2.0 at 900 cycles. The read engine issues at most one burst every two cycles (`read_engine.leaf_issue`).
- The direct leaf landing of the plan (leaf bursts written straight into their run-buffer chunks, a burst issued every cycle, lines in flight capped at the measured latency) was built and measured in an earlier release and left out, because at the top it lowered two-pass random keys to 2.632 and 16 distinct keys to 2.534 and took the three-pass presorted, equal and 16-value runs under 3.6.
- Other missed rates: partition scatter at the top 1.22 and 1.18 records per cycle at fan-out 16 and 256 against 4, because every partition line leaves as a one-line burst and the write engine tracks 64 writes per job, so a job writes about 64 lines per 200-cycle write latency; FILTER 7.01 rows per cycle at half selection (the output needs 65 bytes per cycle of the 64-byte channel) and 63.90 input bytes per cycle at a quarter selected; the filter unit alone 7.90 at half selection.
- 600 MHz is not met after two attempts, and `make synth` fails. The whole `rh_qae` fails by 1,291.3 ps (`make synth` on the tree before the page decoder's mend), every failing path lying in the sort unit or at its boundary: the abort and the join reach the run buffer's read requests combinationally, the pass geometry fails by 1,089.7 ps from register to register, the top's paths into the sort unit's abort and job start fail by 1,044.9 and 1,026.2 ps and those from its inject-taken outputs by 945.9 ps, the run buffer fails by 732.0 ps and a leaf drain by 667.8 ps. Registered leaf reads between the drains and the run buffer, and register stages for the sort unit's abort, job start, clears and inject-taken outputs, were started and left out of this release because they were not finished and checked in time. The sort writer is at 0.0 ps, the write engine at +1.0 ps, the read engine at +1.8 ps and the partition scatter at +2.1 ps, which leaves no margin for wires. The page decoder now passes (+121.8 ps).
- A run read back out of order ends its SORT or SMJ with SORT_ORDER, but the merge tree itself still stops on such a run until the job's abort flushes it. The one-entry registers between stages carry no parity, and the front end checks a parameter block line only until its job is offered to the sequencer (`doc/verification.rst`, FIFO and queue protection and Known issues). The sort unit's writer hold is never filled by a SORT, so its parity check is reached by no run (`sort_unit.parity_writer`, listed). `rh_sort_unit` holds 605 lines of logic and `rh_hash_table`, `rh_partitioner`, `rh_partition_combine`, `rh_job_sequencer`, `rh_write_engine` and `rh_page_decoder` are past 600 too, against the house style's split at about 600.
- The page decoder is 353,805 cells with its columns after this release's parity (335,639 before), and the merge tree about 756,000, and neither was cut.
- The scrubbers keep a written-word flag per word. The page decoder's null bitmap buffers are scrubbed only while their column's unpacker is idle. MEMORY 5 injection reaches the write engine's status queue only.
- The recovery controller reads every input twice (a counting pass).
- Formal: the partitioner's write-combining proof is bounded at depth 8 and reaches no assembled line, the chunk list proof at depth 9 without run formation, and the read engine, merge node and front-end proofs are bounded at small depths.
- CI is over its budget of 120 core-minutes after two attempts. The rehearsal of this release's final tree passed in 2,727 s and took 13,497 CPU-s (225 core-minutes) on 8 cores, with two layouts of 2 cores each running beside it for most of its time: test runs 7,031, bench builds 3,048, mutants 2,129, formal 660, elaboration 389, lint 129 and the coverage report 31. The soft reset runs added in this release take about 110 CPU-s and the merge stress runs of the release before about 340, and how much of the rest the load added was not measured. The last rehearsal with nothing else running, on an earlier tree, took 9,768 CPU-s (163 core-minutes) on a clean clone with an empty HOME on 8 cores: test runs 5,700, bench builds 1,936, mutants 1,314, formal 387, elaboration 252 and lint 96. On two cores that is about 81 minutes. The 29 runs added for the MSI and write lines across resets took 388 CPU-s of it. On a quiet machine `build_probe_inner`, `sort_one_pass` and `filter_rate` took 41 CPU-s together on this release's bench and 44 on the one before the mends, so the rest of the rise from the previous rehearsal's 8,495 CPU-s does not come from the design. Those three runs took up to a fifth more CPU inside the rehearsal than on the quiet machine. The single-port RAM wrapper is now one shared class in the benches, which cut the top-level bench's compile by about a quarter and its runs by about 6%, and mutant M50 is caught by a run of 16 CPU-s instead of one of about 240. Every unit checker is now bound in the top-level bench as well as in its own, which raised the CPU of five sample runs by 14% in all. At least 97% of a top-level run's time is the RTL's own evaluation, so what is left to cut lies in fewer or shorter runs, which this release does not make.
- The soft reset starts when the CONTROL write's response is first presented, so with BREADY held low it takes effect before the answer: reads and writes stop and a ring stopped by a descriptor read error raises no ERROR flag from then on. Status responses taken before the answer still set their flags. No run holds BREADY low around a descriptor read error.
- `syn/pnr.py` is 507 lines, `syn/synth.py` 387 and `syn/flow_files.py` 217, more than the few short scripts the project aims at.
- `make pnr` fails. Of the 46 cell types it lays out, 19 passed when laid out one at a time (`rh_ras`, `rh_irq_ctrl`, `rh_registers`, `rh_table_bank_queue` and `rh_sort_leaf_fill_leaf0` to `_leaf14`), and of them only `rh_irq_ctrl` and `rh_registers` with the final configuration after the last change to their RTL. `rh_sort_read_rank`, `rh_sort_writer`, `rh_partition_scatter`, `rh_ram_banked` and `rh_job_sequencer` failed (Layout), and the other 22 were not run. The failures have three causes that were found and one that was not. The 166 ps minimum input delay against a clock insertion delay of about 350 ps at WC needs a hold buffer chain on every input bit that reaches a flop or macro, beyond the flow's default buffer cap (mended in the configuration, not yet shown to route). Units with thousands of port bits or wide crossbars (`rh_sort_read_rank`, `rh_sort_writer`, `rh_partition_scatter`) congest at 40% utilization, with 14,000 to 16,000 detailed routing violations or a congested global route, and no mend was tried. Detailed routing of the 30,000-cell units took 12 to 16 GB, so two such runs at once exceed the machine's 24 GB, and the kernel ended two of them. The sequencer's register files leave no row for a clock buffer between them (DPL-0036), and narrowing the rows' halo round macros made its power grid fail instead (PDN-0179), so that change was left out. `rh_ram_banked` at the run buffer's parameters also misses setup once placed: its read path runs from the macro through the SECDED decoder to the `read_correctable` and `read_uncorrectable` ports, about 1,230 ps of logic and wire after placement plus the macro's 218 ps access, against the 1,334 ps that the 333 ps output delay leaves, so it misses by about 113 ps even before the clock tree (WNS -423 ps after repair at global routing). Mending it needs an output register, which adds a cycle the run buffer would have to take, or a faster decoder, and neither was done. At the flow's pace here (30,000 cells in one to two hours, 60,000 in about 18 GB), the units of 60,000 cells and more, which hold most of the design's 2.1 million distinct cells, cannot be laid out whole on this machine, and no reduced size was set for them. Parents are laid out with their units as blocks of placeholder pin positions and slow-corner models only. The routed netlists of `rh_ras`, `rh_irq_ctrl` and `rh_registers` passed `make gatesim`, the last two after the soft reset mends. No ECO or metal change was made, so no such script is in the tree. The gate-level reset check passed on every unit up to the page decoder (42 netlists) synthesized before this release's RTL changes, on ten units after the parity changes, on the recovery controller (16 outputs) after the last change to it, and on the front end (21), the read engine (22) and the write engine (29) after the soft reset mends. It was not run on the page decoder after its mend. The partitioner was stopped at 3.8 GB in Icarus, and the hash table, the sort unit and the whole `rh_qae` were not run. The top-level test on synthesized netlists (`make gatetop`) passed with the register block, the interrupt controller, the RAS unit and the sequencer as netlists, and with the front end alone, with clocked models of the two flip-flop cells because Verilator evaluates the platform's own models wrongly. It failed with the read engine as a netlist, alone (no job completes) and with the front end (the decoder finds page errors), and the cause was not found. It was not run on the larger units.
