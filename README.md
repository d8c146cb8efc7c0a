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
- Error containment per job for bus errors, page errors, descriptor errors, ECC errors and table errors, ring abort, per-ring reset, global soft reset and quiesce.
- A RAS unit with a first-error log, corrected and uncorrected counters, an interrupt, one-shot error injection into the memories, and background scrubbing under SCRUB_CONTROL: the hash table banks scrub as low-priority bank operations, and every other SECDED RAM wrapper skips the words not written since reset, reads idle words and writes a corrected word back when no write reached it in between. A parity error in a write engine or front end queue fails the job or ring that owns the entry, because each entry keeps a second copy of its tag.

The sort unit is part of `rh_qae`: a folded bitonic network for groups of 16, a 16-way merge tree of 15 nodes at 4 records per cycle, a 512 KB run buffer shared by the 16 leaves as 256 chunks of 2 KB with ranked leaf reads, merge passes through memory and a merge-join stage, for SORT and for SMJ (inner, semi and anti join). It is also linted and elaborated as its own build (`rtl/rh_sort_unit.f`).

The recovery controller sits between the front end and the sequencer. A PROBE on a table marked for recovery runs as a series of internal jobs: copies of the saved BUILD inputs and the probe input into scratch, 16-way splits on the next hash bits down to depth 3, and a BUILD and PROBE per sub-partition, appended to output 0 in the specified order. A depth-3 sub-partition that overflows again is copied into scratch through the row filter and joined by the sort unit as a sort-merge join, with FLAGS SMJ_FALLBACK. A row filter after the hash unit keeps a sub-partition read from a line boundary to its own rows, and a write splice joins each internal job's output to the last one.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one module per file, with `rtl/rh_qae.f` as the file list of the shipped build |
| `rtl/macros/` | simulation models of the ASAP7 platform's fakeram and fakeregfile macros (synthesis keeps them as black boxes) |
| `dv/` | unit benches, the top-level testbench, the C reference model, protocol models and mutants |
| `doc/` | the interface specification, the design review table and the verification plan |
| `syn/` | the synthesis driver, the Yosys script for one unit, the OpenROAD and OpenSTA timing scripts, the layout driver with its flow configuration, SDC and sign-off report, and the gate-level reset check |
| `include/` | the C register header |

## Building and testing

The checks need Verilator 5.052 (with `verilator_coverage`), slang, Yosys with `read_slang`, sby with the solvers its checks name (Yices by default, from the machine image; `.ci/run` installs Z3 and Boolector from Debian where they are missing), Python 3 with NumPy, make and a C++ compiler. `make model` also needs the Debian package `rumur`, and `make synth`, `make pnr` and `make gatesim` need OpenROAD (`make gatesim` also Icarus Verilog) and the OpenROAD flow scripts with the ASAP7 platform in `FLOW_HOME`.

The test command is:

```
make lint elab test mutants coverage formal
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build in `rtl/` (`rh_qae.f` and `rh_sort_unit.f`), with the waivers and their reasons in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | every bench under `dv/` that has a `files.f`, each run in its `runs` file, with assertions on and random initial state, builds and runs sharing one job slot per core, every build ahead of every run and the longest of each first (by the times recorded in `build/sim/times.txt`, else by size and cycle limit); each bench is built once with line and user coverage, and each run writes `build/sim/<bench>/coverage/<run>.dat`; `make test BENCH=top.filter_rate` runs one bench or run; runs listed in `dv/known_failures.txt` are reported but do not fail |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs) against the runs that must catch them: one copy of the repository under `build/mutants/tree/` holds every row, each selected at run time by `+mutant=<n>`, so each bench is built once for all its rows, and each row's test first runs with no row selected as a control that must pass (`dv/mutants/README.md`) |
| `make coverage` | after `make test`, merges the coverage of every run and reports lines and branches per unit (folder of `rtl/`) and for the whole RTL, checkers and macro models left out, with the exclusions and their reasons in `dv/coverage_exclusions.txt`, and lists every covergroup bin of the top-level bench; it fails below 90% of lines or branches or on a missed bin unless `dv/known_failures.txt` lists the shortfall (`coverage.lines`, `coverage.branches`, `coverage.bins`), and on missing or unreadable data; report in `build/coverage/report.txt`, uncovered lines and branches in `build/coverage/uncovered.txt` |
| `make formal` | the formal checks of `dv/formal/` under sby (`dv/formal/run.sh`) |
| `make model` | the Murphi models in `dv/protocol/` under rumur, plus planted model faults that each must be found (outside CI) |
| `make synth` | full-size synthesis for ASAP7 at 600 MHz, one netlist per unit with the RAM macros as black boxes, buffered and sized before placement by OpenROAD, then timed unit by unit and linked up to the top (outside CI) |
| `make pnr PNR_TOP=unit` | one unit through the stock OpenROAD flow in `build/pnr/unit/`, from `syn/pnr_config.mk` and `syn/pnr.sdc` (`PARAMS` as for `make synth`), then fails unless every net is routed, the router reports no DRC violation and setup and hold slack are not negative at the slow (WC) and fast (BC) corners (outside CI) |
| `make gatesim GATE_TOP=unit` | the unit's routed netlist, else its synthesized one, in Icarus from unknown state through reset, failing on any control output bit that is not 0 or 1 in reset or four cycles after it (outside CI) |

## Measured results

Every figure below was measured in this release by the make target named beside it. The targets are the requirements'. The memory model's latency is 200 cycles.

| Figure | Target | Measured | Make target (run) |
| --- | --- | --- | --- |
| Probes per cycle, uniform random 64-bit keys, table half full, row identifier column | at least 3.2 | 3.52 | `make test` (top.probe_rate) |
| Probes per cycle in the hash table alone, half full | | 3.95 | `make test` (hash_table.rate_half_fill) |
| Inserts per cycle in the hash table alone, empty to half full | | 3.99 | `make test` (hash_table.rate_half_fill) |
| Cycles from a faulted job's last read response to its status write | at most 2,000 | 14 | `make test` (top.slverr_last_beat_8) |
| Same, with SORT, SMJ, PARTITION, FILTER and join jobs on the other seven rings, which complete with every row | at most 2,000 | 1,758 (worst of three faulted jobs) | `make test` (top.mix_fault_isolation) |
| Same, SLVERR on a last beat with 31 other reads outstanding | at most 2,000 | 15 | `make test` (top.slverr_last_beat) |
| Table fill at the first overflow, uniform random keys | well past half | 0.779 | `make test` (top.half_fill_1) |
| Table fill at the first overflow, three seeds | well past half | 0.783, 0.800, 0.800 | `make test` (hash_table.fill_seed1 to fill_seed3) |
| Table clear, buckets and overflow chunks | at most 1,024 cycles | 525 cycles | `make test` (hash_table.clear) |
| Probes per cycle in the hash table alone, half full, a scrub request every 16 cycles | | 3.95 | `make test` (hash_table.rate_half_fill_scrub) |
| Read engine lines per cycle, all consumers ready | 1.0 (64 B) | 1.000 | `make test` (read_engine.rate) |
| Write engine bytes per cycle on one long stream | 64 | 63.41 | `make test` (write_engine.rate) |
| Decoder rows per cycle, one 64-bit key column | 8 | 7.93 | `make test` (page_decoder.rate) |
| Sort merge records per cycle, two passes, random, equal and 16 distinct keys, behavioral read and write engines | at least 3.6 | 3.73, 3.71, 3.74 | `make test` (sort_unit.rate_random, rate_equal, rate_few16) |
| Same, presorted and reverse-sorted keys | at least 3.6 | 3.56, 3.49 | `make test` (sort_unit.rate_presorted, rate_reverse) |
| Same, three passes, random and presorted keys | at least 3.6 | 3.83, 3.70 | `make test` (sort_unit.rate_three_pass_random, rate_three_pass_presorted) |
| Same, two passes at 900 cycles of latency, random and presorted keys | at least 3.6 | 2.02, 2.05 | `make test` (sort_unit.rate_random_900, rate_presorted_900) |
| Last merge pass records per cycle at the top level, random, presorted and equal keys | at least 3.6 | 3.84, 3.52, 3.52 | `make test` (top.sort_rate_random, sort_rate_presorted, sort_rate_equal) |
| Same, two-pass SORT of 16,384 records with a null array: random, presorted, reverse-sorted, equal and 16 distinct keys | at least 3.6 | 3.40, 3.49, 3.08, 3.13, 3.38 | `make test` (top.sort_merge_two_random, _presorted, _reverse, _equal, _few) |
| Same, three-pass SORT of 69,632 records, the same key orders | at least 3.6 | 3.59, 3.73, 3.61, 3.67, 3.69 | `make test` (top.sort_merge_three_random, _presorted, _reverse, _equal, _few) |
| Same, two-pass SORT at 900 cycles of latency, random and presorted keys | at least 3.6 | 2.13, 2.22 | `make test` (top.sort_merge_far_random, sort_merge_far_presorted) |
| SMJ join pass of two presorted sides of 16,384 rows, records and pairs per cycle | | 1.93, 0.72 | `make test` (top.smj_rate_presorted) |
| Cycles of a semi and an anti SMJ of equal keys | | 30,766 and 30,556, against the specification's bound of 282,144 | `make test` (top.smj_equal_semi, smj_equal_anti) |
| Merge tree and bitonic network records per cycle (one leaf, 16 leaves, equal keys) | 4 | 4.000 | `make test` (sort_core.tree_rate_one_leaf, tree_rate_random, tree_rate_equal, bitonic_rate) |
| Partition scatter records per cycle in the partitioner alone, fan-out 16 and 256 | 4 | 3.90, 3.93 | `make test` (partitioner.rate_16, rate_256) |
| Partition scatter records per cycle at the top level, fan-out 16 and 256 | 4 | 3.63, 3.61 | `make test` (top.partition_rate_16, partition_rate_256) |
| Filter rows per cycle in, one 64-bit key column, about half selected (the 16-byte records and the bitmap need 65 bytes per cycle of the 64-byte write channel at 8 rows per cycle) | 8 | 7.12 | `make test` (top.filter_rate) |
| Filter input bytes per cycle, a quarter selected, so that the output fits the write channel | 64 | 63.65 | `make test` (top.filter_rate_quarter) |
| Filter unit rows per cycle in, write streams always ready, one 64-bit key column, half selected | 8 | 7.90 | `make test` (filter_unit.rate_half) |
| Same, a quarter selected, one and two key columns | 8 | 8.00, 8.00 | `make test` (filter_unit.rate_quarter, rate_two_keys) |
| Formal proofs passing and planted faults found (Verification plan, Formal proofs) | every one | 9 of 9 proofs and 9 of 9 faults, 416 CPU seconds | `make formal` |
| RTL lines and branches covered over every run of `make test` | 90% each | 98.3% (9,218 of 9,374) and 97.4% (3,843 of 3,946) | `make coverage` |
| Covergroup bins of the top-level bench hit, and cover properties of the checkers | every one | 112 of 112 bins, 5 of 6 cover properties | `make coverage` |
| Mutant rows in CI killed (deliberate test bugs) | every row, at most two waived | 31 of 31 killed, 1 waived | `make mutants` |
| `bash .ci/run` on a clean clone with an empty HOME, 8 cores: wall clock and CPU (user plus system) | CPU under 200 core-minutes | 1,559 s of make targets (26 minutes in all), 11,381 CPU-s (190 core-minutes) | `.ci/run` (all targets) |

Synthesis for ASAP7 at the slow corner with a 1,667 ps clock (600 MHz), at full size with the RAM macros as black boxes. Each unit is synthesized once on its own, and the units below it stay cells, so the hierarchy is kept at unit boundaries. The table's bank queues, the partitioner's scatter, combine and null stages and the sort unit's merge node are units of their own, which keeps every abc run to a few hundred thousand cells. Every netlist then gets the buffering and gate sizing that the OpenROAD flow does before placement (`repair_design` and `repair_timing`) and is timed with input and output delays of 333 ps maximum and 166 ps minimum on every port. A parent is repaired and timed with the timing models of its buffered units, so its figures include the paths between them. Data pins only are timed, because resets are unbuffered before placement. Cells and flip-flops count one instance of the unit without the units below it. `make synth` with no top runs every unit bottom up, finishing each unit before the next one is synthesized, and then times `rh_qae` in the same way. That run was started for this release but had not finished the partitioner's combine and null stages, and had not reached the partitioner's own netlist, the sort unit, the write engine, the RAS unit or `rh_qae`, at the release, so the whole design is not timed. The rows with `make synth` as their target come from that run, and the units changed after it started were run again on their own.

| Unit | Cells before buffering | Cells after | Flip-flops | Macros | Worst setup slack (ps) | Worst hold slack (ps) | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `rh_registers` | 12,003 | 13,265 | 1,663 | 0 | +737.3 | +83.5 | `make synth` |
| `rh_irq_ctrl` | 6,151 | 6,734 | 958 | 0 | +333.6 | +80.4 | `make synth` |
| `rh_job_frontend`, before the queue tag copies and the soft reset hold | 54,147 | 59,924 | 10,337 | 0 | +0.2 (+102.3 from inputs) | +67.2 | `make synth` |
| `rh_job_sequencer` | 31,576 | 35,037 | 6,184 | 19 | +189.8 | +72.8 | `make synth` |
| `rh_read_engine` | 107,320 | 122,394 | 18,065 | 72 | -129.2 (the drain buffer's scrubber, from the read data through the SECDED correction to the write-back register) | +73.7 | `make synth` |
| `rh_page_decoder` | 317,092 | 360,599 | 38,219 | 74 | -413.7 (value queue counts through the zipper's end and mismatch checks and the column flush to the line buffer RAM's write data) | +76.3 | `make synth SYNTH_TOP=rh_page_decoder` |
| `rh_hash_unit` | 86,910 | 93,830 | 21,540 | 0 | +31.8 | +99.7 | `make synth` |
| `rh_table_bank`, one of 16 | 118,133 | 132,113 | 13,841 | 42 | +37.6 | +71.5 | `make synth` |
| `rh_hash_table` without its banks and bank queues | 111,004 | 126,973 | 12,755 | 40 | -1,640.1 (the RAS event counters over 22 sources), -118.0 from the retirement buffer's ready into the banks | +73.8 | `make synth SYNTH_TOP=rh_hash_table` |
| `rh_table_bank_queue`, one of 16 | 11,344 | 12,768 | 1,754 | 0 | +334.2 | +103.9 | `make synth` |
| `rh_filter_unit` | 143,482 | 163,084 | 15,170 | 0 | +312.4 | +79.3 | `make synth` |
| `rh_write_engine`, with 32 tracked writes per job (not run again with 64, the queue tag copies or the soft reset hold) | 171,862 | 189,395 | 28,869 | 18 | +2.7 | +69.7 | `make synth SYNTH_TOP=rh_write_engine` |
| `rh_ras`, at the top's parameters | 2,360 | 2,525 | 582 | 0 | +663.5 | +82.8 | `make synth SYNTH_TOP=rh_ras PARAMS="NUM_SOURCES=6 NUM_REPORTS=4 NUM_MEMORIES=6"` |
| `rh_partition_scatter` | 30,180 | 33,340 | 2,357 | 0 | +5.1 (+88.2 between flops) | +76.9 | `make synth SYNTH_TOP=rh_partition_scatter` |
| `rh_partition_combine` | 273,870 | not finished | 40,671 | 196 | not finished | not measured | `make synth` |
| `rh_partition_nulls` | 117,157 | not finished | 10,788 | 0 | not finished | not measured | `make synth SYNTH_TOP=rh_partitioner` |
| `rh_partitioner` without the three above | 70,199 | not reached | 12,886 | 4 | not reached | not measured | `make synth` |
| `rh_sort_merge_node`, one of 15 | 50,599 | 54,633 | 8,272 | 0 | +64.0 | +84.4 | `make synth SYNTH_TOP=rh_sort_merge_node` |
| `rh_recovery_controller` | 60,704 | 67,809 | 10,516 | 0 | +178.1 | +78.2 | `make synth` |
| `rh_sort_unit` without its merge nodes, and `rh_qae` | | | | | not reached by the run | | `make synth` |

The rows of the write engine, the RAS unit, the partitioner's null stage and the merge node were measured before the scrubbers in the RAM wrappers were merged, so they do not include them, and `make synth` had not reached them again. Every other row includes the scrubbers, whose written-word flags take 18,824 flip-flops across the design. The partitioner's combine stage and own netlist were synthesized again by `make synth`, but their buffering and timing had not run at the release. Every synthesis, buffering and timing step above peaked under 2 GB of memory. The page decoder's synthesis took 21 minutes and its buffering and timing 27 minutes on the shared machine.

The hash table outside its banks was cut as follows. The bank queues wrote every entry from a four-way lane mux, and now steer lanes to four columns, so each entry loads from one column, and they take each lane's parity from the table instead of each computing it. The retirement buffer's eight subarrays were flip-flop arrays of 3,072 bits, under the threshold at which the RAM wrapper uses macros, and are now declared 32 deep so that each maps to five 32x46 register files. The take decision into the bank queues failed by 210.0 ps in the whole-design run, because the input FIFO's read index fanned out over the whole beat before the bank needs were counted. Each beat's bank needs are now counted as it is pushed and kept beside the FIFO, both entries are checked at once, and the retirement room is kept a cycle ahead for two beats, so the take decision now meets timing.

| Hash table outside its banks | Cells before buffering | Flip-flops | Macros | Worst setup slack (ps) | Make target |
| --- | --- | --- | --- | --- | --- |
| Previous release, one flat netlist | 502,009 | 61,921 | 0 | -809.6 | `make synth SYNTH_TOP=rh_hash_table` |
| This release, its own netlist and 16 bank queues, before the last timing changes | 285,207 | 37,721 | 40 | -754.3 | `make synth SYNTH_TOP=rh_hash_table` |
| This release, with the RAM wrappers' scrubbers, the bank queues written ahead of the take decision and the take decision off the input FIFO's read mux | 292,508 | 40,819 | 40 | -1,640.1 (RAS event counters) | `make synth SYNTH_TOP=rh_hash_table` |

The partitioner's scatter stage read each lane's partition state through a mux over all 256 partitions in the same cycle as the lane placement and the state update, and failed by 553.0 ps from its inputs and by 177.5 ps between flops. Each lane now reads its partition's state as its beat loads and then follows every change to that partition, each lane is worked out for every rank it can take so that only the rank picks late, the beat's shared partitions are noted as it loads, and the key 1 enable is registered. The stage now meets timing and is 491 cells smaller before buffering (30,671 before), with 44 more flip-flops.

The page decoder is the largest unit. Its lines wait in one SECDED register-file RAM shared by the four columns, with three prefetch lines per column, its null bitmaps are checked one 64-bit word at a time as the unpacker uses them, and its window shift and lane split are built largest step first. Before these changes it was 431,567 cells before buffering with 50,650 flip-flops and failed by 2,290.9 ps after `repair_design`. In this release each column's unpacked group is registered before the value queue, whose parity tree and bank rotation had shared a cycle with the normalize (-592.6 ps before), which adds 2,100 flip-flops across the four columns. The line crossing of the next group is worked out a cycle ahead and the page description parity error is registered, which took the unpacker's offset fan-out off the emit (-540.4 ps before).

### Layout

`make pnr` takes one unit from RTL through the stock OpenROAD flow for ASAP7: the flow's own synthesis, floorplan, placement, clock tree, global and detailed routing and the final report. Every unit uses the same configuration (`syn/pnr_config.mk`) and SDC (`syn/pnr.sdc`), with a 1,667 ps clock (600 MHz) and input and output delays of 333 ps maximum and 166 ps minimum on every port, as in synthesis. The flow repairs and times both corners, WC (slow, 0.63 V, 100 C) and BC (fast, 0.77 V, 25 C). Slack after routing is computed from parasitics estimated on the global routes, because the platform has no extraction rules. The whole block is far past 40,000 cells, so it is laid out unit by unit, smallest first. Cells count the standard cells of the routed netlist, with buffers and clock tree but without taps and fillers. The worst hold paths run from input ports, where the clock tree's insertion delay of about 140 ps takes most of the 166 ps minimum input delay.

| Unit | Cells | Macros | Routed | DRC | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Wall time, peak memory | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `rh_ras`, at the top's parameters, before pins were set one track apart | 3,352 | 0 | every net | 0 | +857.8 | +30.1 | +951.9 | +38.0 | 26 min, 3.1 GB | `make pnr PNR_TOP=rh_ras PARAMS="NUM_SOURCES=6 NUM_REPORTS=4 NUM_MEMORIES=6"` |
| `rh_irq_ctrl` | 7,493 | 0 | every net | 0 | +400.8 | +53.4 | +928.5 | +37.3 | 34 min, 4.4 GB | `make pnr PNR_TOP=rh_irq_ctrl` |
| `rh_job_sequencer`, to the floorplan only | 36,478 after the flow's synthesis | 19, placed with their power grid | not run | | | | | | 6 min, 0.5 GB | `python3 syn/pnr.py --top rh_job_sequencer --stage floorplan` |
| `rh_registers` and every larger unit | | | | | | | | | not run in this release | `make pnr PNR_TOP=unit` |

`make gatesim` simulates a unit's netlist in Icarus Verilog with the platform's cell models and the macro models in `rtl/macros`. Every register starts unknown, the inputs are held at 0, and reset is asserted for eight cycles. Every output bit must be 0 or 1 in reset and four cycles after it, except the valid-qualified payloads listed in `syn/gatesim.py`.

| Unit | Netlist | Outputs checked | Unknown | Make target |
| --- | --- | --- | --- | --- |
| `rh_ras`, at the top's parameters | routed | 4 | 0 | `make gatesim GATE_TOP=rh_ras` after `make pnr` |
| `rh_irq_ctrl` | routed | 3 (the status and MSI line payload is exempt) | 0 | `make gatesim GATE_TOP=rh_irq_ctrl` after `make pnr` |
| `rh_registers` | synthesized | 21 | 0 | `make gatesim GATE_TOP=rh_registers` after `make synth SYNTH_TOP=rh_registers` |
| `rh_job_sequencer`, with its 19 macro models | synthesized | 24 (11 payloads and the address and kind of its two RAS events are exempt) | 0 | `make gatesim GATE_TOP=rh_job_sequencer` after `make synth SYNTH_TOP=rh_job_sequencer` |

## Known issues

The full list, with reasons, is in `doc/verification.rst` (Known issues), and each failing run is in `dv/known_failures.txt`. In short:

- Missed merge rates. At the top level the last merge pass of a two-pass SORT of 16,384 records reaches 3.08 to 3.49 records per cycle by key order, a three-pass SORT 3.59 on random keys, and 2.13 and 2.22 at 900 cycles of latency, against 3.6. `top.sort_rate_presorted` and `sort_rate_equal` measured 3.64 on the sort unit's own branch and 3.52 once this release's branches were merged, and the cause was not found. In the sort unit's bench presorted and reverse-sorted keys reach 3.56 and 3.49, and about 2.0 at 900 cycles.
- The SMJ build group re-read stops at the end of side B rather than at the group's end (`top.smj_group_reread`), and `sort_unit.smj_reread` stops on the merge-join handshake assertion `a_b_held` (a side B beat changed before it was taken), cause not found.
- Other missed rates: partition scatter at the top 3.63 and 3.61 records per cycle against 4; FILTER 7.12 rows per cycle at half selection (the output needs 65 bytes per cycle of the 64-byte channel) and 63.65 input bytes per cycle at a quarter selected, where the write engine's own branch measured 64.00 and the cause of the drop at the merge was not found; the filter unit alone 7.90 at half selection.
- 600 MHz is not shown for the whole design. After buffering, the hash table outside its banks fails by 1,640.1 ps in its RAS event counters and by 118.0 ps from its retirement buffer into the banks, the page decoder by 413.7 ps after two attempts, and the read engine by 129.2 ps in its reassembly buffer's scrubber. `make synth` did not reach the partitioner's null stage and own netlist, the sort unit, the write engine, the RAS unit or `rh_qae`, and the front end and write engine were not synthesized again after this release's containment changes.
- `top.parity_write_status` fails: the armed MEMORY 5 flip is taken by the other ring's status entry, which fails alone as specified, and the run's expected order of the two entries is not settled.
- A table FIFO parity error is logged and reported as FIFO 0 whatever FIFO it was found in. MEMORY 5 injection reaches the write engine's status queue only. The page decoder's null bitmap buffers are scrubbed only while their column's unpacker is idle.
- The scrubbers keep a written-word flag per word (18,824 flip-flops across the design). A walk after reset in their place was built and left out, because an armed flip had to wait for the walk and a job's word with an uncorrectable upset before the walk reached it would have been rewritten without a report.
- The recovery controller reads every input twice (a counting pass), and its cover property `c_issue_stalled` (an internal job held back by a busy sequencer) is never hit (`coverage.bins`).
- Formal: the partitioner's write-combining slots have no proof (an attempt bounded at depth 4 missed its planted fault and was left out), and the read engine, merge node and front-end proofs are bounded at small depths.
- CI takes 190 core-minutes of CPU, against 200, so it needs about 95 minutes of wall clock on a two-core machine.
- Layout was run on `rh_ras` and `rh_irq_ctrl` only, so `make pnr` is not shown for the block, and the synthesized netlist has not passed a top-level test, because `make synth` has not produced the netlist of the whole `rh_qae`. The gate-level reset check was run on four units, with their inputs held at 0.
