# kalsilite-llc

kalsilite-llc is an inclusive, sliced last-level cache in SystemVerilog for a mainframe-class processor. Each slice is a 16-way set-associative cache of 128-byte lines with its own tag pipeline, data array, directory, trackers and AXI4 master. The cache serves its cores in isolated partitions, each with its own way mask, occupancy bounds, trackers, ingress entries and arbitration weight.

```
   core req   I/O req                                 APB4
      |          |                                      |
 +----v----------v----+    admission    +-------------+ |  +-----------+
 |    kls_ingress     |---------------->| kls_tracker |<+--| kls_regs  |
 | 64 entries, WDRR   |                 | 48 trackers |    +-----------+
 +--------------------+                 +------+------+
                          passes, results      |      snoops, acks
 +--------------------+                 +------v------+    +---------------+
 | kls_data_array     |<--------------->| kls_tag_pipe|--->| kls_directory |<-> snoop, ack
 | 4 banks, SECDED    |                 | S0 .. S5    |    +---------------+
 +--------------------+                 +------+------+    +---------------+
                                               +---------->| kls_rsp_out   |--> core data, rsp
 +--------------------+                 +-------------+    +---------------+
 | kls_line_buf       |<--------------->| kls_mem_port|<-> AXI4
 +--------------------+                 +-------------+
```

## Builds

| Build | Top | Slices | Slice | Cores | Partitions | Sharer pool |
|---|---|---|---|---|---|---|
| full | `kls_llc_full` | 8 | 2 MiB, 16-way | 32 | 16 | 1024 |
| small | `kls_llc_small` | 2 | 1 MiB, 8-way | 8 | 4 | 256 |

Both builds target one 320 MHz clock in ASAP7. The build differences live in one configuration struct, `kls_pkg::kls_cfg_t`.

## Features

Working now:

- Ingress with per-partition virtual queues, reserved and capped entries, registered per-partition ready bits, tracker and pool credits, and weighted deficit round robin.
- Six-stage tag pipeline with SECDED tags, four-cycle write bypass and resource sleeps, with the S3 decision reading flags and compares prepared in S2. Data array of four banks with SECDED per 64-bit word.
- Hierarchical directory: owner pointer, cluster vector and pointers into a shared sharer pool (256 or 1,024 vectors per slice with SECDED) under per-partition quotas and credits, snoops with target vectors, ack collection and CompAck. Dirty snoop data is taken only from the core that the owner pointer names.
- 48 trackers with same-line ordering by admission, line buffers, 16-entry writeback buffer with eviction and deletion reserves, 48-entry pending-write table and AXI4 master. A read that finds its line in a writeback entry takes the data from the entry.
- Per-partition tree pseudo-LRU, victim choice over the way mask with occupancy bounds.
- Initialization sweep, APB4 registers with per-partition configuration, error log, interrupt and counters. The error reports of every unit pass through one queue per slice, which counts what it drops.
- I/O channels beside the core requests: whole-line I/O writes pulled at admission, I/O reads that never allocate, and a stash engine with a source-by-target permission matrix, a per-set stash quota in the target partition, allocation in the target's ways, StashHint to a target core, and a memory write through the writeback buffer when a stash is denied or finds no room.
- Line deletion, restore and entry reads on the maintenance tracker, with back-invalidation and writeback of the deleted line. Corrected hit data is written back, uncorrectable beats are poisoned in the tag entry, and uncorrectable tag entries are deleted at once. The suspect table deletes ways with repeated correctable errors. A miss at its partition's maximum evicts the partition's lines outside a changed way mask in the background.

Every feature of the block is built.

The verification has a transaction-level reference model (`dv/model`), a cocotb testbench with private-cache, memory and register models for both builds (`dv/env`, `dv/tests`), unit testbenches (`dv/unit`) run by `make test`, and a table of deliberate test bugs (`dv/mutants`) run by `make mutants` in CI.

## Documents

- `doc/interface.rst`: ports, channels, transactions and ordering, reset and errors. This is the specification.
- `doc/architecture.rst`: how a slice works inside.
- `doc/registers.rst` and `sw/include/kls_regs.h`: the register map.
- `doc/design_review.rst`: faults found in the plan, their fixes and the tests that cover them.
- `doc/models.rst`: the protocol models.
- `doc/ram_mapping.rst`: how the arrays map to the platform's memory macros.
- `tools/README.rst`: the tools that run each step, with their versions.

## Running

```
make lint     # Verilator -Wall and slang on both builds
make elab     # synthesis front end: no latch, loop, undriven or multiply driven net
make test     # unit and top-level tests; ends with "N passed, N failed"
make mutants  # deliberate test bugs on copies of the tree (CI)
make model    # protocol models (outside CI)
make synth    # full-build synthesis (outside CI)
```

The test command is `make test`. `.ci/run` installs what the checks need and runs lint, elab and test.

## Measured results

The top-level figures come from `test_targets.py` in `make test` (small build, one slice loaded, memory with 150 cycles of read latency and one line per four cycles).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Read hits accepted per cycle, one slice | 1 | 1.000 (2000 in 2000 cycles) | `make test` |
| Acceptance to first data beat, read hit | at most 14 cycles | 11 cycles, worst and mean | `make test` |
| AXI read bandwidth on streaming misses | at least 90% | 100% | `make test` |
| Fairness, weights 4:2:1:1, 20,000 cycles | each within 3% | 49.99%, 25.01%, 12.50%, 12.50% | `make test` |
| Idle partition's first grant | within 16 cycles | 1 cycle more than on an idle slice | `make test` |
| Second ReadShared of one line, back to back (contended) | reported only | 26 cycles | `make test` |
| Isolation beside streaming partitions | hit rate within 1 point, latency within 20% | hit rate 96.80% alone and beside, mean slice latency 16.77 and 18.14 cycles (+8.2%), met with the contract below | `make test` (`top_isolation`) |
| Full build at 320 MHz, slow corner, before placement | no negative slack | with the data buffer merged: worst setup slack −858 ps, total negative slack −2,343 ns, 2.58 M cells (501,214 registers), missed. Before the data buffer: +176 ps, 0 ps, 5.67 M cells, met | `make synth` |

The isolation figure is measured with the same partition contract in both runs. Partition 0 replays the trace from two cores with four reads in flight each, and the other three partitions stream misses and stashes.

| Partition | `PART_TRACKERS.RESERVED` | `PART_TRACKERS.MAX` | `PART_ENTRIES.RESERVED` | `PART_ENTRIES.MAX` | `PART_WEIGHT` |
|---|---|---|---|---|---|
| 0 (replay) | 8 | 40 | 8 | 32 | 4 |
| 1 to 3 (streaming) | 2 | 13 | 2 | 18 | 1 |

Beside the streaming partitions the mean time from acceptance to the first data beat splits as follows (alone in parentheses): 1.13 (1.00) cycles in the ingress queue, 1.00 (1.00) in the admission stage, 3.46 (2.46) from admission to the first pipeline pass and 12.54 (12.31) from the first pass to the data. These figures come from the tree before the data buffer. The same test on this tree merged with the data buffer (`dbuf` at 3a85065) gave a hit rate of 96.80% in both runs and a mean slice latency of 16.93 and 19.22 cycles (+13.5%), with 3.91 (2.56) cycles from admission to the first pass and 13.21 (12.37) from the first pass to the data.

The full-build figures come from two trees, both with the registered writeback-entry counts of `kls_wb_bound`. The slices are kept as modules and built once, and the timing report covers the whole netlist. The first tree is this branch before the data buffer, whose run took 44 minutes and 4.9 GB of memory with four threads. The second is this branch merged with the data buffer (`dbuf` at 3a85065), whose run took 7.5 minutes and 2.7 GB. The ten worst endpoint groups of each run are listed below, each with its worst path. The groups are named in slice 0, and the worst endpoint of the first group of the first run shows the same slack in all eight slices.

With the data buffer merged:

| Endpoint group | Worst slack | Worst path starts at |
|---|---|---|
| `u_core.u_pipe.u_arrays` tag way macros (`wdata_in`) | −858 ps | `u_data_buf` bank macro read (`rclk`) |
| `u_data_array` bank macros (`wd_in`) | −480 ps | `u_data_buf` bank macro read (`rclk`) |
| `u_core.u_pipe.s4_q` | −161 ps | `u_core.u_pipe.u_decide.u_partition.alloc_part_q` |
| `u_core.u_pipe.s3_q` | −135 ps | `u_core.u_pipe.u_arrays.tag_raw_q` |
| `u_core.u_pool_credit.held_q` | −67 ps | `u_core.u_pipe.u_decide.u_partition.alloc_part_q` |
| `u_core.u_pool_credit.outstanding_q` | −65 ps | `u_core.u_pipe.u_decide.u_partition.alloc_part_q` |
| `u_mem_port.u_wb_buffer.addr_q` | −2 ps | `u_core.u_pipe.u_decide.u_partition.alloc_part_q` |
| `u_mem_port.u_wb_buffer.newer_q` | +10 ps | `u_core.u_pipe.u_decide.u_partition.alloc_part_q` |
| `u_core.u_tracker.trk_q` | +60 ps | `u_data_buf.line_left_q` |
| `u_core.u_pipe.u_wb_bound.count_q` | +106 ps | `u_core.u_pipe.u_decide.u_partition.alloc_part_q` |

Before the data buffer:

| Endpoint group | Worst slack | Worst path starts at |
|---|---|---|
| `u_core.u_pipe.s3_q` | +176 ps | `u_core.u_pipe.u_arrays.tag_raw_q` |
| `u_core.u_pool_credit.held_q` | +190 ps | `u_core.u_pipe.s4_q` |
| `u_core.u_pool_credit.outstanding_q` | +195 ps | `u_core.u_pipe.s4_q` |
| `u_mem_port.u_wb_buffer.state_q` | +200 ps | `u_core.u_pipe.s4_q` |
| `u_mem_port.u_wb_buffer.newer_q` | +252 ps | `u_core.u_pipe.s4_q` |
| `u_mem_port.u_wb_buffer.addr_q` | +290 ps | `u_core.u_pipe.s4_q` |
| `u_mem_port.u_wb_buffer.ack_seen_q` | +298 ps | `u_core.u_pipe.s4_q` |
| `u_ingress.out_q` | +313 ps | `u_ingress.u_wdrr.balance_q` |
| `u_core.u_pipe.s4_q` | +316 ps | `u_core.u_pipe.s4_q` |
| `u_data_array` bank macros (`wd_in`) | +326 ps | `u_core.u_pipe.s4_q` |

## Known issues

Each line is a missing feature, a failing test kept in the suite, a missed target or a weakness found in review, with its reason.

- The directed cases of `top_io_smoke` drive the I/O pins with their own sender and replace the reference model's calls with a recorder, so they check only against values they wrote.
- A stash whose set count S2 takes while a stash fill of the same set leaves its tracker can count that line twice for one cycle, so the stash goes to memory although the set had room. A pass whose set the pass ahead wrote is retried.
- A bad core write-data line and a bad I/O write beat in the same cycle give one `ErrBadWriteData` report.
- The I/O response unit sends one message at a time and picks the lowest-numbered tracker of a kind, so under a steady flood of I/O reads a high-numbered tracker can wait long for its beats.
- The line-buffer unit testbench ties off the two I/O write ports, which only the top-level I/O tests reach.
- The full build misses 320 MHz before placement by 858 ps at the slow corner once the data buffer is merged (`make synth`, table above). The two worst groups run from the read of the data buffer's bank macros into the write data of the tag and data array macros. The tag pipeline records and the pool credit counts follow, from the partition's allocation register and the raw tag entries. This tree was measured once, after the buffer landed, and no path of it was mended. Before the data buffer the same build met the clock with 176 ps to spare.
- The flat build of eight slices was stopped by the machine's out-of-memory handler at 13 GB after 39 minutes, beside other jobs, so `make synth` keeps the slice as a module and builds it once. Optimization then stops at the slice ports. The layout estimate that synthesis prints beside the report cannot time paths across those ports. On the tree before the data buffer it put the worst path 27 ps short of the clock, from `u_pool_credit.held_q` to the slice's `pool_used_o` port, which only the register read mux reads.
- Only one corrected hit line waits for its write-back at a time. A data error found while one waits is reported but not written back, so the next read of that line reports it again. Data errors found on victim reads are not written back, because the line leaves.
- An uncorrectable tag entry is reported on every pass over its set until the maintenance tracker has deleted it, a few cycles later. As specified, it still counts in its partition's occupancy, and a pool entry it pointed to stays taken until reset.
- The suspect table sees the corrected errors that leave the error queue, so a report that the queue drops is not counted there. `ErrSuspectFull` shares the ingress slot of the error queue and waits while an ingress error is reported.
- A deletion whose way a fill holds looks again every eight cycles, and a deletion lookup whose way another tracker holds is retried at once, so both take pipeline slots while they wait.
- Sharing between partitions uses the cluster vector: a line takes a pool entry only when the reader belongs to the line's partition.
- Cluster-vector cases of `top_opcodes` and `top_review2` run with a pool quota of 0, because with the pool their lines go under pool pointers. The pool tests (`top_pool`, `top_pool_random`, `top_model_pool_credit`) and every other top-level test run with the reset quotas.
- When the error queue is full, lower-numbered sources get the free slots first, so under a flood of errors the dropped reports fall on the ingress, the memory port and the directory. The drop count is exact.
- The reference model cannot see admission or credit grants, so it accepts either a pool pointer or the cluster vector wherever the rules allow both. A fallback that should have had a credit is found only by the directed pool tests.
- The line buffers, the writeback buffer data and the response buffer are flops although each holds more than 4,096 bits, because they need several write sources or read ports that no platform macro offers.
- Several files are past the guideline of about 600 lines per file after the sharer pool, the I/O path and line deletion were added: `kls_tag_pipe` (about 1,030 lines), `kls_slice` (1,010), `kls_tracker` (950), `kls_tag_decide` (790), `kls_mem_port` (750), `kls_regs` (640) and `kls_core` (610). They are not split yet.
- The combinational units `kls_stash`, `kls_dir_decide` and `kls_tag_hazard` carry no assertions of their own.
- The full build runs its top-level tests on the simulator only, because Verilator did not compile it in a usable time. Its line and branch coverage is not measured.
- Every unit now runs at the top level, but the `coverage`, `formal` and `pnr` targets are not written yet, so line and branch coverage, the formal proofs and the layout are not measured.
- A request that holds an entry whose tag becomes uncorrectable is not shown to complete from its tracker's record before the entry is deleted (design review S4); no test covers that case. A read of a line during its background eviction (design review S2) and the suppressed reports of deleted ways and bypassed rows (S5, S6) have no directed test either.
- The suspect table is fed from the error queue's output, so it does not see a corrected report that the full queue drops, although the specification says every corrected report reaches it (design review S7).
- `make test` took 12 minutes (724 s for 101 tests on eight jobs, in a CI run on a clean clone), over the ten-minute aim. The slowest are `top_suspect_window` (399 s, which waits out the suspect table's window of 2^20 cycles), `top_targets`, `core_tb_verilator`, `top_review` and the isolation and random tests. The unit testbenches `tb_maint` and `tb_maint_queue` repeat about 45 lines of setup.
