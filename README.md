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
| Isolation beside streaming partitions | hit rate within 1 point, latency within 20% | hit rate 96.80% alone and beside, mean slice latency 16.83 and 24.52 cycles (+45.7%), missed | `make test` (`top_isolation`) |
| Full build at 320 MHz, slow corner, before placement | no negative slack | worst setup slack −111 ps (5.70 M cells, see Known issues) | `make synth` |

## Known issues

Each line is a missing feature, a failing test kept in the suite, a missed target or a weakness found in review, with its reason.

- The directed cases of `top_io_smoke` drive the I/O pins with their own sender and replace the reference model's calls with a recorder, so they check only against values they wrote.
- `top_isolation` misses the latency target after two attempts (design review row 12). The better attempt moved the first pass of an I/O request among the tracker passes. Beside the streaming partitions the wait from acceptance to admission rises from 2.0 to 9.0 cycles a read, and admission to the first pipeline pass from 3.5 to 4.1. The replaying partition keeps four reads in flight in each slice, but `PART_TRACKERS.RESERVED` is 2 at reset, and the other partitions hold every shared tracker, as the tracker rules allow. Its third and fourth reads therefore wait for one of its own trackers to retire or for a freed shared tracker that it wins in the round robin. The specification does not say whether the shared trackers are offered under the same threshold as the shared buffer entries, which would change this figure. The test was not rerun with a larger tracker reserve for the replaying partition.
- A stash whose set count S2 takes while a stash fill of the same set leaves its tracker can count that line twice for one cycle, so the stash goes to memory although the set had room. A pass whose set the pass ahead wrote is retried.
- A bad core write-data line and a bad I/O write beat in the same cycle give one `ErrBadWriteData` report.
- The I/O response unit sends one message at a time and picks the lowest-numbered tracker of a kind, so under a steady flood of I/O reads a high-numbered tracker can wait long for its beats.
- The line-buffer unit testbench ties off the two I/O write ports, which only the top-level I/O tests reach.
- The full build misses 320 MHz before placement by 111 ps at the slow corner (`make synth` on the tree with the I/O path, line deletion and the precomputed ingress ready bits, 5.70 M cells, total negative slack −2.8 ns). The five worst paths run from the S4 record of the tag pipeline into the `full_q` flags of `kls_wb_bound`, the bound on no-allocate writeback entries, through its adder chain. The tracker pass picker and the ingress ready bits, the worst paths of earlier runs, are no longer among them: a one-hot oldest pick gave −142 ps and a later tree −274 ps (worst paths in the ingress ready bits), before the ready bits were precomputed for every arrival outcome. Only the five worst paths are reported, so the slack of the next group is not known.
- Only one corrected hit line waits for its write-back at a time. A data error found while one waits is reported but not written back, so the next read of that line reports it again. Data errors found on victim reads are not written back, because the line leaves.
- An uncorrectable tag entry is reported on every pass over its set until the maintenance tracker has deleted it, a few cycles later. As specified, it still counts in its partition's occupancy, and a pool entry it pointed to stays taken until reset.
- The suspect table sees the corrected errors that leave the error queue, so a report that the queue drops is not counted there. `ErrSuspectFull` shares the ingress slot of the error queue and waits while an ingress error is reported.
- A deletion whose way a fill holds looks again every eight cycles, and a deletion lookup whose way another tracker holds is retried at once, so both take pipeline slots while they wait.
- Sharing between partitions uses the cluster vector: a line takes a pool entry only when the reader belongs to the line's partition.
- Cluster-vector cases of `top_opcodes` and `top_review2` run with a pool quota of 0, because with the pool their lines go under pool pointers. The pool tests (`top_pool`, `top_pool_random`, `top_model_pool_credit`) and every other top-level test run with the reset quotas.
- When the error queue is full, lower-numbered sources get the free slots first, so under a flood of errors the dropped reports fall on the ingress, the memory port and the directory. The drop count is exact.
- The reference model cannot see admission or credit grants, so it accepts either a pool pointer or the cluster vector wherever the rules allow both. A fallback that should have had a credit is found only by the directed pool tests.
- The line buffers, the writeback buffer data and the response buffer are flops although each holds more than 4,096 bits, because they need several write sources or read ports that no platform macro offers.
- The data buffer `kls_data_buf` (architecture, Data buffer) is built but not yet used by the slice. With it in place of the line buffers and writeback data, `top_random_backpressure` failed on the reference model's binding of two Evicts of one pooled line, which was not resolved, so that integration is not in this tree.
- Several files are past the guideline of about 600 lines per file after the sharer pool, the I/O path and line deletion were added: `kls_tag_pipe` (about 1,030 lines), `kls_slice` (1,010), `kls_tracker` (950), `kls_tag_decide` (790), `kls_mem_port` (750), `kls_regs` (640) and `kls_core` (610). They are not split yet.
- The combinational units `kls_stash`, `kls_dir_decide` and `kls_tag_hazard` carry no assertions of their own.
- The full build runs its top-level tests on the simulator only, because Verilator did not compile it in a usable time. Its line and branch coverage is not measured.
- Every unit now runs at the top level, but the `coverage`, `formal` and `pnr` targets are not written yet, so line and branch coverage, the formal proofs and the layout are not measured.
- A request that holds an entry whose tag becomes uncorrectable is not shown to complete from its tracker's record before the entry is deleted (design review S4); no test covers that case. A read of a line during its background eviction (design review S2) and the suppressed reports of deleted ways and bypassed rows (S5, S6) have no directed test either.
- The suspect table is fed from the error queue's output, so it does not see a corrected report that the full queue drops, although the specification says every corrected report reaches it (design review S7).
- `make test` took 12 minutes (724 s for 101 tests on eight jobs, in a CI run on a clean clone), over the ten-minute aim. The slowest are `top_suspect_window` (399 s, which waits out the suspect table's window of 2^20 cycles), `top_targets`, `core_tb_verilator`, `top_review` and the isolation and random tests. The unit testbenches `tb_maint` and `tb_maint_queue` repeat about 45 lines of setup.
