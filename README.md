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
- Inline directory with owner pointer and cluster vector, snoops with target vectors, ack collection, CompAck.
- 48 trackers with same-line ordering by admission, line buffers, 16-entry writeback buffer with eviction and deletion reserves, 48-entry pending-write table, AXI4 master.
- Per-partition tree pseudo-LRU, victim choice over the way mask with occupancy bounds.
- Initialization sweep, APB4 registers with per-partition configuration, error log, interrupt and counters.

Not yet built: I/O requests and stashing, the shared sharer pool, line deletion and the suspect table (see Known issues).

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
make model    # protocol models (outside CI)
make synth    # full-build synthesis (outside CI)
```

The test command is `make test`. `.ci/run` installs what the checks need and runs lint, elab and test.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Read hits accepted per cycle, one slice | 1 | not yet measured | `make test` |
| Acceptance to first data beat, read hit | at most 14 cycles | not yet measured | `make test` |
| AXI read bandwidth on streaming misses | at least 90% | not yet measured | `make test` |
| Fairness, weights 4:2:1:1, 20,000 cycles | within 3% | not yet measured | `make test` |
| Idle partition's first grant | within 16 cycles | not yet measured | `make test` |

## Known issues

None recorded yet.
