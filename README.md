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

- Ingress with per-partition virtual queues, reserved and capped entries, registered per-partition ready bits, tracker credits and weighted deficit round robin.
- Six-stage tag pipeline with SECDED tags, four-cycle write bypass and resource sleeps; data array of four banks with SECDED per 64-bit word.
- Inline directory with owner pointer, cluster vector and pointers into a shared sharer pool with per-partition quotas and credits, snoops with target vectors, ack collection, CompAck.
- 48 trackers with same-line ordering by admission, line buffers, 16-entry writeback buffer with eviction and deletion reserves, 48-entry pending-write table, AXI4 master.
- Per-partition tree pseudo-LRU, victim choice over the way mask with occupancy bounds.
- Initialization sweep, APB4 registers with per-partition configuration, error log, interrupt and counters.

Not yet built: I/O requests and stashing, line deletion and the suspect table (see Known issues).

The verification has a transaction-level reference model (`dv/model`), a cocotb testbench with private-cache, memory and register models (`dv/env`, `dv/tests`), unit testbenches of every unit (`dv/unit`) run by `make test`, and a table of 30 deliberate test bugs (`dv/mutants`) run by `make mutants` in CI, of which 29 are caught and one is waived as equivalent.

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
| Isolation beside streaming partitions | hit rate within 1 point, latency within 20% | not measured (needs stashing) | |
| Full build at 320 MHz, slow corner, before placement | no negative slack | worst setup slack −0.41 ps (4.66 M cells, with the sharer pool, see Known issues) | `make synth` |

## Known issues

Each line is a missing feature, a failing test kept in the suite, a missed target or a weakness found in review, with its reason.

- I/O requests, stashing and the permission matrix are not built, so `io_req_ready_o` stays low. The isolation target needs stashing and is not measured.
- The reference model does not predict pool pointers yet, so every top-level test in which a line becomes shared inside its partition stops at the first pool pointer, among them `top_model_pool_credit`.
- A pool pointer in a tag entry with an uncorrectable error is lost with the entry, so its pool entry stays taken, and counted against its partition, until reset.
- AckData from pool holders that answer the back-invalidation of a victim is taken, not dropped, as it is for cluster vectors (the issue behind `top_model_cases`). Acks to an upgrade or ReadUnique under a pool pointer have their data dropped.
- Line deletion, the suspect table and the maintenance tracker are not built. A deletion command is answered as not served, so `top_review_deletion` fails.
- The background eviction that moves a partition at its maximum into a changed way mask (design review R5) is not built.
- `top_reset_mid_traffic` fails: the reference model flags a no_alloc answer while another miss in flight had taken the last invalid way, which the specification allows. The model must learn that rule.
- `top_random_backpressure` fails: the reference model expects a WriteBack to retire when its RspWbComp reaches the port, while the specification lets it retire when the response is queued. The model must follow the specification.
- The full build misses 320 MHz before placement by 0.41 ps at the slow corner (`make synth`, one run with the sharer pool). The failing path runs from the core request port through the ingress accounting into the registered ready bits (`core_ready_q`). The next four reported endpoints are other bits of the same ready flags and meet with 27 ps or more.
- Reads served no_alloc write no tag entry and report no event, so they are counted neither as hits nor as misses (design review C7).
- No_alloc unique reads of one partition can hold every writeback entry outside the eviction reserve, because there is no per-partition bound (design review C6).
- A correctable data error is corrected on every read, but the corrected data is not written back, and an uncorrectable data read does not set the tag's poison bits. The data array's check bits keep such a line poisoned.
- An uncorrectable tag entry stays in the array, is reported on every pass over its set and still counts in its partition's occupancy.
- Error reports beyond the core's four-entry error queue are dropped without a count, and error reports from several units in the same cycle keep only one on the event port. The slice asserts that the second case does not happen, and it has not fired in the tests.
- The protocol models' list of rules (see the protocol model notes) is not yet folded into the specification. One rule differs: the models hold a way in use from the admission of a request to its line, while the design and the specification hold it from the request's lookup pass.
- The line buffers, the writeback buffer data and the response buffer are flops although each holds more than 4,096 bits, because they need several write sources or read ports that no platform macro offers.
- The ports of `kls_ingress` and `kls_regs` are declared in the module body, and the core takes the partition configuration and the admission record as plain vectors, because the slice types come from a macro that cannot be used in an ANSI port list.
- `kls_ingress`, `kls_regs` and `kls_tag_pipe` are at or past the guideline of about 600 lines of logic per file.
- The `coverage`, `formal` and `pnr` targets are not written yet.
- `make test` takes about 10 minutes on 8 cores, mostly Verilator builds and the random top-level tests, so on a 2-core machine it will take well over the 10-minute aim.
