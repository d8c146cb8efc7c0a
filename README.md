# Railhead-QAE

Railhead-QAE is a relational query offload engine in SystemVerilog. Software posts job descriptors on eight rings in host memory, and the engine runs each job over one 512-bit AXI4 manager port at 64 bytes per cycle, writing its results and a status word back to memory. The target is ASAP7 at 600 MHz on one clock.

```
            AXI4-Lite                                   irq_ring[7:0], irq_ras
                |                                               ^
          +-----v------+    +------------------+                |
          | registers  |<-->| job front end    |--- status, MSI +
          | interrupts |    | rings, WRR,      |
          +------------+    | sequencer        |
                            +--+------------+--+
        descriptors, params    |            |
   AXI R  +--------------+     |            |
  ------->| read engine  |-----+            |
          | 32 bursts,   |                  |
          | 64 KB reorder|                  |
          +------+-------+                  |
                 | lines                    |
          +------v-------+   rows   +-------v------+  results  +-----------+  AXI AW/W/B
          | page decoder |--------->| hash unit    |---------->| write     |------------>
          | unpack, CRC  |          | hash table   |           | engine    |
          +--------------+          +--------------+           +-----------+
          RAS unit: SECDED on every SRAM, parity on FIFOs, error log, counters, injection
```

## Features

Built and tested in this release:

- Eight descriptor rings in ring or chain mode, weighted round-robin at job granularity (weights 1 to 16), two-deep descriptor prefetch and parameter-block prefetch, ownership checks with doorbell races handled, status write-back after every data write response, and per-ring level interrupts with coalescing, a watchdog and MSI writes.
- BUILD and PROBE (inner, semi and anti join) end to end, from descriptor to status write-back.
- A read engine with 32 outstanding bursts of up to 2 KB over 8 AXI IDs, a 64 KB SECDED reassembly buffer that restores order, per-stream drain, and a drain of all outstanding responses on abort.
- A page decoder for bit widths 1 to 64 with null bitmaps and a CRC32C check per page, and record-stream input with a null array.
- A seeded, multiplier-free 64-bit hash whose partition and table fields are independent.
- A hash table of 16 SECDED banks holding 64K entries in two-choice 8-way buckets, an overflow region for duplicates, 4 probe lanes, and a retirement buffer that keeps matches in probe order and duplicates in build order.
- A write engine with write combining, 4 KB splitting, per-job B-response tracking, buffer bounds checks and overflow errors.
- Error containment per job for bus errors, page errors, descriptor errors, ECC errors and table errors, ring abort, per-ring reset, global soft reset and quiesce.
- A RAS unit with a first-error log, corrected and uncorrected counters, an interrupt and one-shot error injection into the memories.

Not built yet: FILTER, PARTITION, SORT and SMJ complete with UNSUPPORTED, and so does a PROBE on a table that overflowed, because the filter unit, partitioner, sort unit and recovery controller are not in this release. The scrubber is not built, so SCRUB_CONTROL has no effect.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one module per file, with `rtl/rh_qae.f` as the file list of the shipped build |
| `rtl/macros/` | simulation models of the ASAP7 platform's fakeram and fakeregfile macros (synthesis keeps them as black boxes) |
| `dv/` | unit benches, the top-level testbench, the C reference model, protocol models and mutants |
| `doc/` | the interface specification, the design review table and the verification plan |
| `syn/` | Yosys synthesis and OpenSTA timing scripts |
| `include/` | the C register header |

## Building and testing

The checks need Verilator 5.052, slang, Yosys with `read_slang`, Python 3, make and a C++ compiler. `make model` also needs the Debian package `rumur`, and `make synth` needs the OpenROAD flow scripts with the ASAP7 platform in `FLOW_HOME`.

The test command is:

```
make lint elab test
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/rh_qae.f`, with the waivers and their reasons in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | every bench under `dv/` that has a `files.f`, each run in its `runs` file, with assertions on and random initial state; runs listed in `dv/known_failures.txt` are reported but do not fail |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the repository under `build/`) against the runs that must catch them; not in CI yet (Known issues) |
| `make model` | the Murphi models in `dv/protocol/` under rumur, plus planted model faults that each must be found (outside CI) |
| `make synth` | full-size synthesis for ASAP7 at 600 MHz with the RAM macros as black boxes, reporting cells and worst slack (outside CI) |

## Measured results

Every figure below was measured in this release by the make target named beside it. The targets are the requirements'. The memory model's latency is 200 cycles.

| Figure | Target | Measured | Make target (run) |
| --- | --- | --- | --- |
| Probes per cycle, uniform random 64-bit keys, table half full, row identifier column | at least 3.2 | 3.55 | `make test` (top.probe_rate) |
| Probes per cycle in the hash table alone, half full | | 3.95 | `make test` (hash_table.rate_half_fill) |
| Inserts per cycle in the hash table alone, empty to half full | | 3.99 | `make test` (hash_table.rate_half_fill) |
| Cycles from a faulted job's last read response to its status write | at most 2,000 | 13 | `make test` (top.slverr_last_beat_8) |
| Same, SLVERR on a last beat with 31 other reads outstanding | at most 2,000 | not measured, the run fails (Known issues) | `make test` (top.slverr_last_beat) |
| Table fill at the first overflow, uniform random keys | well past half | 0.779 | `make test` (top.half_fill_1) |
| Table fill at the first overflow, three seeds | well past half | 0.783, 0.800, 0.800 | `make test` (hash_table.fill_seed1 to fill_seed3) |
| Table clear | at most 1,024 cycles | 260 cycles | `make test` (hash_table.clear) |
| Read engine lines per cycle, all consumers ready | 1.0 (64 B) | 1.000 | `make test` (read_engine.rate) |
| Write engine bytes per cycle on one long stream | 64 | 63.41 | `make test` (write_engine.rate) |
| Decoder rows per cycle, one 64-bit key column | 8 | 7.93 | `make test` (page_decoder.rate) |
| Sort merge records per cycle | at least 3.6 | not measured, the sort unit is not built | |

Synthesis for ASAP7 at the slow corner with a 1,667 ps clock (600 MHz), before placement, with the RAM macros as black boxes and the recovery checks of the unbuffered resets left to layout. Each unit was synthesized on its own, at full size unless the table says otherwise. The read engine changed after its figure was taken (the decoder columns' slot share).

| Unit | Cells | Macros | Worst setup slack (ps) | Make target |
| --- | --- | --- | --- | --- |
| `rh_registers` | 11,809 | 0 | +791.6 | `make synth SYNTH_TOP=rh_registers` |
| `rh_irq_ctrl` | 4,920 | 0 | +405.7 | `make synth SYNTH_TOP=rh_irq_ctrl` |
| `rh_ras` | 2,170 | 0 | +492.4 | `make synth SYNTH_TOP=rh_ras` |
| `rh_hash_unit` | 97,587 | 0 | +383.3 | `make synth SYNTH_TOP=rh_hash_unit` |
| `rh_job_frontend` | 50,337 | 0 | -42.9 | `make synth SYNTH_TOP=rh_job_frontend` |
| `rh_job_sequencer` | 17,985 | 19 | -818.6 | `make synth SYNTH_TOP=rh_job_sequencer` |
| `rh_write_engine` | 175,618 | 18 | -1,256.4 | `make synth SYNTH_TOP=rh_write_engine` |
| `rh_read_engine` | 116,514 | 72 | -1,574.5 | `make synth SYNTH_TOP=rh_read_engine` |
| `rh_page_decoder` | 468,652 | 63 | -1,697.6 | `make synth SYNTH_TOP=rh_page_decoder` |
| `rh_hash_table`, 4 of 16 banks | 700,885 | 168 | -1,601.7 | `make synth SYNTH_TOP=rh_hash_table PARAMS="BANKS=4"` |
| `rh_qae` and the full-size `rh_hash_table` | | | did not finish, stopped by memory | `make synth` |

The negative slacks come from single small gates driving unbuffered high-fanout enables. Placement and buffering were not run, so 600 MHz is not shown.

## Known issues

The full list, with reasons, is in `doc/verification.rst` (Known issues). In short:

- The filter unit, partitioner, sort unit, recovery controller and scrubber are not built, so FILTER, PARTITION, SORT, SMJ and PROBE after a table overflow complete with UNSUPPORTED.
- 600 MHz is not shown: synthesis before placement has negative slack in six units, the whole design did not finish synthesis, and no layout was run.
- The top-level run `slverr_last_beat` fails because its memory model never injects the fault (a testbench fault), and mutation testing has four survivors without a test, so `make mutants` is not in CI.
- Coverage, formal proofs, layout and gate-level simulation are not run yet.
