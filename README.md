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

The top-level figures come from `test_targets.py` in `make test`, or from the test that the row names (small build, one slice loaded, memory with 150 cycles of read latency and one line per four cycles).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Read hits accepted per cycle, one slice | 1 | 1.000 (2000 in 2000 cycles) | `make test` |
| Acceptance to first data beat, read hit | at most 14 cycles | 11 cycles, worst and mean | `make test` |
| AXI read bandwidth on streaming misses | at least 90% | 100% | `make test` |
| Fairness, weights 4:2:1:1, 20,000 cycles | each within 3% | 49.99%, 25.01%, 12.50%, 12.50% | `make test` |
| Idle partition's first grant | within 16 cycles | 1 cycle more than on an idle slice | `make test` |
| Second ReadShared of one line, back to back (contended) | reported only | 26 cycles | `make test` |
| I/O read bandwidth, back-to-back IoReads that hit, one slice | reported only; the specification's limit is one `IoRspData` beat every cycle | 1.000 (2000 beats in 2000 cycles) | `make test` (`top_review3_io_flood`) |
| Wait of an I/O message in a flood of every source, from the point it falls due | the specification's limit of 189 cycles | 111 cycles from the last R beat of a missed IoRead, 102 from the commit of a stash to its IoRspComp | `make test` (`top_review3_io_flood`) |
| I/O response beats per cycle, flood of lines on every tracker (unit testbench) | reported only | 1.000 (4000 in 4000 cycles), longest wait 189 cycles | `make test` (`chan_io_rsp`) |
| Isolation beside streaming partitions | hit rate within 1 point, latency within 20% | hit rate 96.80% alone and beside, mean slice latency 16.83 and 24.52 cycles (+45.7%), missed | `make test` (`top_isolation`) |
| Full build at 320 MHz, slow corner, before placement | no negative slack | worst setup slack −111 ps (5.70 M cells, see Known issues) | `make synth` |

## Known issues

Each line is a missing feature, a failing test kept in the suite, a missed target or a weakness found in review, with its reason.

- `top_isolation` misses the latency target after two attempts (design review row 12). The better attempt moved the first pass of an I/O request among the tracker passes. Beside the streaming partitions the wait from acceptance to admission rises from 2.0 to 9.0 cycles a read, and admission to the first pipeline pass from 3.5 to 4.1. The replaying partition keeps four reads in flight in each slice, but `PART_TRACKERS.RESERVED` is 2 at reset, and the other partitions hold every shared tracker, as the tracker rules allow. Its third and fourth reads therefore wait for one of its own trackers to retire or for a freed shared tracker that it wins in the round robin. The specification does not say whether the shared trackers are offered under the same threshold as the shared buffer entries, which would change this figure. The test was not rerun with a larger tracker reserve for the replaying partition.
- The line-buffer unit testbench ties off the two I/O write ports, which only the top-level I/O tests reach.
- The full build misses 320 MHz before placement by 111 ps at the slow corner (`make synth` on the tree with the I/O path, line deletion and the precomputed ingress ready bits, 5.70 M cells, total negative slack −2.8 ns). The five worst paths run from the S4 record of the tag pipeline into the `full_q` flags of `kls_wb_bound`, the bound on no-allocate writeback entries, through its adder chain. The tracker pass picker and the ingress ready bits, the worst paths of earlier runs, are no longer among them: a one-hot oldest pick gave −142 ps and a later tree −274 ps (worst paths in the ingress ready bits), before the ready bits were precomputed for every arrival outcome. Only the five worst paths are reported, so the slack of the next group is not known.
- Only one corrected hit line waits for its write-back at a time. A data error found while one waits is reported but not written back, so the next read of that line reports it again. Data errors found on victim reads are not written back, because the line leaves.
- An uncorrectable tag entry is reported on every pass over its set until the maintenance tracker has deleted it, a few cycles later. As specified, it still counts in its partition's occupancy, and a pool entry it pointed to stays taken until reset.
- A deletion lookup that finds its way held now sleeps until the holder retires. `top_review3_delete_sleeps` measures no pipeline slot taken by a deletion that waits for a fill (1,000 hits accepted in 1,000 cycles with and without it), but no test reaches a deletion lookup whose way another tracker holds.
- The suspect table takes up to three reports a cycle in one chain of updates, which has not been through synthesis since, so its slack at 320 MHz is not known.
- When the suspect table drops two or three reports in one cycle, only the first is logged as `ErrSuspectFull`, as specified, and the others are counted in `SLICE_SUSPECT_OVERFLOW` alone, so neither the error log nor `SLICE_ERR_DROPPED` accounts for them. In the flood of `top_review3_errors` two of twelve `ErrSuspectFull` reach the event port, and the test cannot tell whether the other ten are counted in `SLICE_ERR_DROPPED`, because the other units' offered counts are not exact there. The unit testbench `chan_err_queue` checks the queue's drop count of every cycle against its model with all eleven sources.
- Sharing between partitions uses the cluster vector: a line takes a pool entry only when the reader belongs to the line's partition.
- Cluster-vector cases of `top_opcodes` and `top_review2` run with a pool quota of 0, because with the pool their lines go under pool pointers. The pool tests (`top_pool`, `top_pool_random`, `top_model_pool_credit`) and every other top-level test run with the reset quotas.
- The reference model cannot see admission or credit grants, so it accepts either a pool pointer or the cluster vector wherever the rules allow both. A fallback that should have had a credit is found only by the directed pool tests.
- The line buffers, the writeback buffer data and the response buffer are flops although each holds more than 4,096 bits, because they need several write sources or read ports that no platform macro offers.
- Several files are past the guideline of about 600 lines per file after the sharer pool, the I/O path and line deletion were added: `kls_tag_pipe` (about 1,030 lines), `kls_slice` (1,010), `kls_tracker` (950), `kls_tag_decide` (790), `kls_mem_port` (750), `kls_regs` (640) and `kls_core` (610). They are not split yet.
- The assertions of the combinational units `kls_stash`, `kls_dir_decide` and `kls_tag_hazard` check only rules that hold for every input, because their inputs come from unreset state that Verilator starts at random values. Rules about their inputs, such as at most one hit way or at most one pending write of a line, are not checked there.
- `kls_tracker_order` and `kls_tracker_wb` still write out their own lowest-set-bit function instead of using the library encoder `kls_first_set`.
- The full build runs its top-level tests on the simulator only, because Verilator did not compile it in a usable time. Its line and branch coverage is not measured.
- Every unit now runs at the top level, but the `coverage`, `formal` and `pnr` targets are not written yet, so line and branch coverage, the formal proofs and the layout are not measured.
- A ReadUnique that holds an entry whose tag becomes uncorrectable does not complete from its tracker's record (design review S4, `top_review3_held_fatal` fails). Its completion pass writes the entry invalid with the tag lost and sends DataUnique, and the deletion then runs without back-invalidation, so the core keeps a modified line that the slice no longer holds and its data never reaches memory.
- `make test` took 12 minutes (724 s for 101 tests on eight jobs, in a CI run on a clean clone), over the ten-minute aim. The slowest are `top_suspect_window` (399 s, which waits out the suspect table's window of 2^20 cycles), `top_targets`, `core_tb_verilator`, `top_review` and the isolation and random tests. The unit testbenches `tb_maint` and `tb_maint_queue` repeat about 45 lines of setup.
