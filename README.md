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
- Six-stage tag pipeline, whose passes the partitions share by weight, with SECDED tags, four-cycle write bypass and resource sleeps, with the S3 decision reading flags and compares prepared in S2. Data array of four banks with SECDED per 64-bit word.
- Hierarchical directory: owner pointer, cluster vector and pointers into a shared sharer pool (256 or 1,024 vectors per slice with SECDED) under per-partition quotas and credits, snoops with target vectors, ack collection and CompAck. Dirty snoop data is taken only from the core that the owner pointer names.
- 48 trackers with same-line ordering by admission, line buffers, 16-entry writeback buffer with eviction and deletion reserves, 48-entry pending-write table and AXI4 master. A read that finds its line in a writeback entry takes the data from the entry.
- Per-partition tree pseudo-LRU, victim choice over the way mask with occupancy bounds.
- Initialization sweep, APB4 registers with per-partition configuration, error log, interrupt and counters. The error reports of every unit pass through one queue per slice, which counts what it drops.
- I/O channels beside the core requests: whole-line I/O writes pulled at admission, I/O reads that never allocate, and a stash engine with a source-by-target permission matrix, a per-set stash quota in the target partition, allocation in the target's ways, StashHint to a target core, and a memory write through the writeback buffer when a stash is denied or finds no room.
- Line deletion, restore and entry reads on the maintenance tracker, with back-invalidation and writeback of the deleted line. Corrected hit data is written back, uncorrectable beats are poisoned in the tag entry, and uncorrectable tag entries are deleted at once. The suspect table deletes ways with repeated correctable errors. A miss at its partition's maximum evicts the partition's lines outside a changed way mask in the background.

Every feature of the block is built. The data buffer `kls_data_buf` (four banks of register-file macros for the trackers' lines and the writeback data) holds the writeback entries' data, but the slice still keeps the trackers' lines in flops (see Known issues).

The verification has a transaction-level reference model (`dv/model`), a cocotb testbench with private-cache, memory and register models for both builds (`dv/env`, `dv/tests`), unit testbenches (`dv/unit`) run by `make test`, and a table of deliberate test bugs (`dv/mutants`) run by `make mutants` in CI.

## Documents

- `doc/interface.rst`: ports, channels, transactions and ordering, reset and errors. This is the specification.
- `doc/architecture.rst`: how a slice works inside.
- `doc/registers.rst` and `sw/include/kls_regs.h`: the register map.
- `doc/design_review.rst`: faults found in the plan, their fixes and the tests that cover them.
- `doc/testplan.rst`: the cover points, the tests that hit each, the coverage target and the long tests.
- `doc/models.rst`: the protocol models.
- `doc/formal.rst`: the formal proofs, their sizes and what they leave out.
- `doc/ram_mapping.rst`: how the arrays map to the platform's memory macros.
- `tools/README.rst`: the tools that run each step, with their versions.

## Running

```
make lint     # Verilator -Wall and slang on both builds
make elab     # synthesis front end: no latch, loop, undriven or multiply driven net
make test     # unit and top-level tests; ends with "N passed, N failed"
make mutants  # deliberate test bugs on copies of the tree (CI)
make formal   # formal proofs at small sizes; ends with "formal: N passed, N failed"
make coverage # line, branch and cover-point coverage of the small build under Verilator (CI)
make model    # protocol models (outside CI)
make synth    # full-build synthesis (outside CI)
make pnr      # layout of the listed units, with an equivalence proof of each (outside CI)
make gatesim  # synthesized error queue in the simulator from unknown registers (outside CI)
```

The test command is `make test`. `.ci/run` installs what the checks need and runs lint, elab, mutants, coverage, test and the formal proofs. It runs `make test TEST_REUSE=build/coverage`, which counts the passing coverage runs of the unit testbenches that `make test` would run the same way on the same sources instead of running them again (`doc/testplan.rst`, Run time in CI).

## Measured results

The top-level figures come from `test_targets.py` in `make test`, or from the test that the row names (small build, one slice loaded, memory with 150 cycles of read latency and one line per four cycles).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Read hits accepted per cycle, one slice | 1 | 1.000 (2000 in 2000 cycles) | `make test` |
| Acceptance to first data beat, read hit | at most 14 cycles | 11 cycles, worst and mean | `make test` |
| AXI read bandwidth on streaming misses | at least 90% | 100% | `make test` |
| AXI read bandwidth on streaming misses, every victim dirty | at least 90% | 100% | `make test` (`top_targets_victims`) |
| AXI read bandwidth on streaming misses, victims modified in a core that acks with data | at least 90% | 100% | `make test` (`top_targets_victims`) |
| AXI read bandwidth on streaming misses beside a WriteBack flood (43 trackers for the misses, 4 for the flood) | at least 90% | 92.6% (92.8% with the same limits and no flood) | `make test` (`top_targets_flood`) |
| Fairness, weights 4:2:1:1, 20,000 cycles | each within 3% of its share | 50.00%, 25.00%, 12.50%, 12.50% | `make test` |
| Idle partition's first grant | within 16 cycles | no cycle more than on an idle slice, also for probes sent 16 cycles after the EvCommit of a boosted probe | `make test` (`top_targets`) |
| Shares with partition 0 backlogged at weight 8 and fifteen partitions at weight 1 each sending a request every 17 cycles (full build, ingress unit testbench) | each within 3% of its weighted max-min share (34.78% and 4.35%) | 34.78% for partition 0, 4.35% for each of the others (6,956 and 869 or 870 of 20,000 admissions in 20,000 cycles) | `make test` (`front_wdrr_share`) |
| Second ReadShared of one line, back to back (contended) | reported only | 26 cycles | `make test` |
| I/O read bandwidth, back-to-back IoReads that hit, one slice | reported only; the specification's limit is one `IoRspData` beat every cycle | 1.000 (2000 beats in 2000 cycles) | `make test` (`top_review3_io_flood`) |
| Wait of an I/O message in a flood of every source, from the point it falls due | the specification's limit of 189 cycles | 111 cycles from the last R beat of a missed IoRead, 102 from the commit of a stash to its IoRspComp | `make test` (`top_review3_io_flood`) |
| I/O response beats per cycle, flood of lines on every tracker (unit testbench) | reported only | 1.000 (4000 in 4000 cycles), longest wait 189 cycles | `make test` (`chan_io_rsp`) |
| Isolation of a warm trace beside three partitions streaming misses and stashes at full rate on its slice | hit rate within 1 point, mean slice latency within 20% | hit rate 100.00% alone and beside, mean slice latency 12.26 and 12.88 cycles (+5.1%), met with the contract below | `make test` (`top_isolation_full_rate`) |
| Line coverage of `rtl/`, small build | at least 90% | 98.9% (3,738 of 3,780) | `make coverage` |
| Branch coverage of `rtl/`, small build | at least 90% | 97.8% (1,304 of 1,334) | `make coverage` |
| Cover points of `doc/testplan.rst` | every one hit | 86 of 88, missed: 2 listed known misses, unreachable by reasoning (see Known issues) | `make coverage` |
| Mutant rows of `dv/mutants/mutants.tsv` (deliberate test bugs) | every row killed, at most two waived | 47 of 49 killed, the two waived rows (M24 and M33, proved equivalent) survive | `make mutants` |
| Full build at 320 MHz, slow corner, before placement | no negative slack | met: worst setup slack +42 ps, total negative slack 0, worst recovery slack +3042 ps with ideal reset nets, 5.56 M cells (887,350 registers) | `make synth` |
| Unit layouts at 320 MHz, slow and fast corners (24 units at full size and the whole cache at reduced sizes, see Layout) | every net routed, no router DRC violation, no negative setup or hold slack, every routed netlist proved equal to its RTL | missed by 3 units: the data array misses setup by 10,867 ps, the data buffer's proof gives no answer within its budget, and the reduced-size top misses the clock in synthesis by 142.7 ps (see Known issues). The other 22 units met: 0 unrouted, 0 DRC, worst setup slack +89.0 ps, worst hold slack +19.2 ps, each proved equal | `make pnr` |

The isolation figure is measured on slice 0 with the same partition contract in both runs. Partition 0 replays 2,000 ReadShareds in a fixed order over 512 lines, two in each of 256 sets, from cores 0 and 4. Each core holds at most four reads (a read until its CompAck has left) and four Evicts, and it evicts every line it receives. The trace is run once to warm its lines and is then measured alone and beside the streams. Partitions 1 to 3 keep ReadShareds of fresh lines at the core port, which takes one in every cycle that partition 0 leaves free, and IoWrites of fresh lines that stash into their own partition at the I/O port, which takes one whenever their ready bits allow. The latency is counted from the acceptance of each read of the trace to its data response. `top_isolation` runs a lighter load (streams over both slices held to eight reads per core, and means that include the first reads of each line) and checks the same limits.

| Partition | `PART_WAY_MASK` | `PART_TRACKERS.RESERVED` | `PART_TRACKERS.MAX` | `PART_ENTRIES.RESERVED` | `PART_ENTRIES.MAX` | `PART_WEIGHT` | `PART_QUOTAS.STASH` |
|---|---|---|---|---|---|---|---|
| 0 (replay) | 0x0F | 20 | 40 | 16 | 32 | 8 | 0 |
| 1 to 3 (streaming) | 0xF0 | 2 | 9 | 2 | 16 | 1 | 2 |

Partition 0 reserves a buffer entry and a tracker for each of the 16 requests that its cores can hold, and four more trackers for the cycles between a CompAck and the retirement. The maxima of the streaming partitions add up to what is left beside that reserve.

The mean slice latency of the trace's reads splits as follows, alone and beside the streams (`top_isolation_full_rate`).

| Stage | Alone (cycles) | Beside (cycles) |
|---|---|---|
| Ingress queue, acceptance to grant | 1.00 | 1.94 |
| Admission stage | 1.00 | 1.00 |
| Admission to the first pipeline pass | 3.26 | 2.90 |
| First pass to EvCommit | 5.00 | 5.00 |
| EvCommit to the data response | 2.00 | 2.04 |
| Total | 12.26 | 12.88 |

A streaming miss holds its tracker for 187.7 cycles on average in `top_targets_flood` (the stream alone, 563 misses), against the architecture's budget of about 170. The memory's own latency of 150 cycles is most of it, and 43 trackers then carry 91.6% of the read rate.

| Phase of a miss | Mean cycles |
|---|---|
| Admission to lookup pass | 3.3 |
| Lookup pass to AR | 7.0 |
| AR to first R beat | 155.1 |
| First to last R beat | 3.0 |
| Last R beat to fill pass | 4.3 |
| Fill pass to data sent | 6.0 |
| Data sent to CompAck (ring delay of one cycle each way) | 7.0 |
| CompAck to retirement | 2.0 |

The full-build figures come from one `make synth JOBS=2` run on commit 3ddbc59, whose RTL is that of this tree, which took about 10 minutes with two threads on a machine that also ran layouts and CI. The slices are kept as modules and built once, and the timing report covers the whole netlist. The block constraints (`syn/kls_llc.sdc`) leave untimed only the paths from `rst_ni` into the reset synchronizer. Recovery is timed from the synchronizer to every asynchronous pin, with the reset nets ideal until placement builds their tree, so the recovery figure holds no tree delay. Removal is a hold check, which synthesis does not time, so removal is checked in the unit layouts alone (see Layout). The ten worst endpoint groups are listed below, each with its worst path. The groups are named in slice 0.

| Endpoint group | Worst slack | Worst path starts at |
|---|---|---|
| `u_err_queue.slots_q` | +42 ps | `u_err_queue.first_q` |
| `u_ingress.out_q` | +43 ps | `u_ingress.u_account.nonempty_q` |
| `u_ingress.core_slot_q` | +91 ps | `io_req_i` |
| `u_data_array` macro write data | +192 ps | `u_core.u_pipe.s4_q` |
| `u_ingress.io_slot_q` | +209 ps | `io_req_i` |
| `u_core.u_pipe.s4_q` | +213 ps | `u_core.u_pipe.s4_q` |
| `u_core.u_pipe.s3_q` | +253 ps | `u_core.u_pipe.u_arrays.tag_raw_q` |
| `u_core.u_pipe.u_wb_bound.count_q` | +258 ps | `u_core.u_pipe.s4_q` |
| `u_core.u_pipe.u_wb_bound.total_q` | +279 ps | `u_core.u_pipe.s4_q` |
| `u_regs.rdata_q` | +320 ps | `apb_paddr_i` |

The margin is small and moves by up to a few hundred picoseconds with changes of the RTL text elsewhere, so the build is run again after every RTL change. The layout estimate that synthesis prints cannot time paths across the kept slice ports, and its own figure (17 ps short, on the port path from `u_suspect.overflow_count_q` to `suspect_drops_o` of the slice) is not a check.

## Layout

The block is laid out unit by unit, because both builds are far past 40,000 cells (5.56 M cells in the full build from `make synth`). `make pnr` takes each unit in `PNR_UNITS` through a thin wrapper in `syn/pnr/`, synthesizes it, places and routes it with the stock OpenROAD-flow-scripts flow on ASAP7 from one config (`syn/pnr/config.mk`) and one SDC (`syn/pnr/kls_unit.sdc`), and has the equivalence checker prove the routed netlist equal to the unit's RTL. It lays out `PNR_JOBS` units at a time (three unless you set it), each on `PNR_CORES` cores (two unless you set it). The flow runs with the router as its OpenROAD (see `tools/README.rst`), and its work folders are under `build/pnr/<unit>`. The corner slacks, the recovery and removal slacks and the net and cell counts come from `syn/pnr/unit_report.tcl`, which the flow runs after its final report, and the DRC count from the router's log and DRC report. Finally `syn/pnr/report.py` reads these reports of every unit and prints one table. It fails on a missing report or section, an unparsed line, an unrouted net, a DRC violation left by the router (including those it reports apart from its own count, such as a supply wire across a blockage), a negative setup, hold, recovery or removal slack at either corner, a unit with asynchronous pins but no recovery or removal figure, or a proof that did not end with exit 0. `make pnr` also fails when a unit's synthesis misses the clock.

Every wrapper but one sets the full-build configuration. Together these units hold every module of the design at full size, except the modules that join them: `kls_llc`, `kls_slice`, `kls_core`, `kls_tag_pipe` and the reset synchronizer. Those are covered by `kls_llc_reduced`, the whole cache at the reduced sizes below, so that every module is placed, routed and proved at least once. Each size is the smallest that the RTL accepts while every unit keeps logic of its own. Two slices and two clusters keep the slice and cluster steering, the 16 buffer slots and 64 data rows keep the data buffer and data array in macros, and the sets cover the buffer slots, because an error report gives the slot in its set field.

| Slices | Ways | Sets | Cores | Partitions | Pool entries | Trackers | Writeback entries | Pending writes | Ingress entries | Suspect entries |
|---|---|---|---|---|---|---|---|---|---|---|
| 2 | 4 | 16 | 8 | 2 | 2 | 8 | 8 | 2 | 4 | 2 |

The clock is 320 MHz (3,125 ps). Every input has a maximum delay of a fifth of the period and a minimum of 60 ps, and every output a maximum of a fifth of the period and a minimum of -20 ps. The reset input `rst_ni` takes the same delays as the other inputs, because in the block it is driven by the reset synchronizer, which is a register. Recovery and removal are therefore checked from it at every asynchronous pin of the unit. In `kls_llc_reduced` the port reaches only the synchronizer, which is stricter than the block constraints. These checks are part of the setup and hold slacks, and the table also gives them apart. Units with no asynchronous pin have no such check (none in the table). The SDC holds no timing exception. Slack is read at the slow corner (WC, SS libraries) and the fast corner (BC, FF libraries) from the parasitics extracted from the routed layout.

| Unit (wrapper) | Cells after synthesis | Cells after layout | Macros | Signal nets | Unrouted | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Recovery WC | Removal WC | Recovery BC | Removal BC | Flow time | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `kls_line_buf_full` | 354,140 | 556,241 | 0 | 560,945 | 0 | 0 | +289.3 ps | +103.9 ps | +1055.2 ps | +35.5 ps | +1833.4 ps | +230.5 ps | +2213.1 ps | +98.9 ps | 3007 s | proved |
| `kls_llc_reduced` | 396,337 | not placed | 96 | - | - | - | - | - | - | - | - | - | - | - | - | synthesis misses the clock by 142.7 ps |
| `kls_data_array_full` | 11,218 | 261,102 | 256 | 272,129 | 0 | 32 | -10867.3 ps | -49.3 ps | -5100.7 ps | -156.3 ps | +1354.5 ps | +1058.1 ps | +2047.4 ps | +425.5 ps | 1043 s | proved |
| `kls_regs_full` | 91,752 | 125,213 | 0 | 132,836 | 0 | 0 | +994.2 ps | +63.7 ps | +1773.1 ps | +28.9 ps | +1333.7 ps | +204.5 ps | +1920.0 ps | +101.4 ps | 2946 s | proved, x as don't care |
| `kls_tracker_full` | 84,878 | 119,050 | 0 | 122,490 | 0 | 0 | +694.5 ps | +85.9 ps | +1301.9 ps | +39.9 ps | +985.9 ps | +167.5 ps | +1809.0 ps | +76.9 ps | 2219 s | proved, x as don't care |
| `kls_data_buf_full` | 69,445 | 150,099 | 20 | 157,458 | 0 | 0 | +835.5 ps | +78.2 ps | +1381.7 ps | +29.1 ps | +1614.9 ps | +192.8 ps | +2091.3 ps | +97.3 ps | 497 s | exit 2 |
| `kls_tag_arrays_full` | 14,687 | 66,785 | 168 | 89,451 | 0 | 0 | +137.3 ps | +32.3 ps | +1388.6 ps | +55.5 ps | none | none | none | none | 477 s | proved |
| `kls_tag_decide_full` | 13,212 | 23,798 | 0 | 28,156 | 0 | 0 | +89.0 ps | +46.6 ps | +973.2 ps | +43.1 ps | +1643.4 ps | +218.2 ps | +2108.7 ps | +109.0 ps | 178 s | proved |
| `kls_ingress_full` | 35,526 | 43,187 | 0 | 46,368 | 0 | 0 | +1106.8 ps | +46.6 ps | +1740.4 ps | +36.5 ps | +1997.9 ps | +82.4 ps | +2281.9 ps | +53.8 ps | 213 s | proved |
| `kls_mem_port_full` | 30,463 | 44,773 | 0 | 46,690 | 0 | 0 | +1031.5 ps | +52.7 ps | +1467.3 ps | +27.9 ps | +2290.8 ps | +76.1 ps | +2419.6 ps | +52.9 ps | 532 s | proved, x as don't care |
| `kls_directory_full` | 12,625 | 22,756 | 0 | 24,238 | 0 | 0 | +1392.1 ps | +72.0 ps | +1646.0 ps | +33.1 ps | +2282.9 ps | +102.2 ps | +2409.4 ps | +57.5 ps | 90 s | proved, x as don't care |
| `kls_rsp_out_full` | 17,528 | 34,389 | 0 | 36,554 | 0 | 0 | +1721.0 ps | +84.6 ps | +1801.0 ps | +40.2 ps | +2384.4 ps | +101.0 ps | +2464.8 ps | +56.4 ps | 106 s | proved, x as don't care |
| `kls_partition_full` | 4,177 | 6,772 | 0 | 8,446 | 0 | 0 | +853.5 ps | +45.2 ps | +1385.6 ps | +36.7 ps | +2218.1 ps | +55.5 ps | +2378.4 ps | +43.7 ps | 359 s | proved |
| `kls_err_queue_full` | 2,289 | 3,118 | 0 | 3,479 | 0 | 0 | +1084.8 ps | +40.5 ps | +2142.9 ps | +41.6 ps | +2382.2 ps | +63.4 ps | +2449.2 ps | +58.4 ps | 274 s | proved |
| `kls_suspect_full` | 3,753 | 4,089 | 0 | 4,298 | 0 | 0 | +1035.2 ps | +33.7 ps | +1605.9 ps | +33.9 ps | +2388.1 ps | +33.7 ps | +2453.5 ps | +39.2 ps | 56 s | proved, x as don't care |
| `kls_pool_credit_full` | 3,996 | 4,953 | 0 | 5,735 | 0 | 0 | +1430.1 ps | +38.8 ps | +1712.9 ps | +35.9 ps | +2278.1 ps | +71.1 ps | +2404.0 ps | +57.6 ps | 229 s | proved |
| `kls_pool_port_full` | 2,199 | 4,210 | 16 | 7,120 | 0 | 0 | +1060.0 ps | +61.9 ps | +1484.2 ps | +19.2 ps | +2175.0 ps | +148.8 ps | +2346.7 ps | +95.8 ps | 285 s | proved |
| `kls_io_rsp_full` | 1,813 | 3,861 | 0 | 5,431 | 0 | 0 | +1424.4 ps | +40.2 ps | +1692.1 ps | +45.3 ps | +2415.6 ps | +40.2 ps | +2461.1 ps | +47.2 ps | 48 s | proved |
| `kls_wb_bound_full` | 1,528 | 1,616 | 0 | 1,928 | 0 | 0 | +1733.5 ps | +36.1 ps | +2141.3 ps | +41.6 ps | +2435.3 ps | +74.6 ps | +2473.9 ps | +61.4 ps | 44 s | proved |
| `kls_tag_hazard_full` | 274 | 499 | 0 | 707 | 0 | 0 | +1105.2 ps | +114.8 ps | +1506.5 ps | +76.9 ps | none | none | none | none | 38 s | proved |
| `kls_delete_full` | 527 | 728 | 0 | 830 | 0 | 0 | +2011.4 ps | +25.6 ps | +2272.7 ps | +36.8 ps | +2408.9 ps | +40.2 ps | +2458.5 ps | +50.7 ps | 45 s | proved, x as don't care |
| `kls_stash_full` | 492 | 1,255 | 0 | 1,982 | 0 | 0 | +969.2 ps | +167.0 ps | +1440.6 ps | +102.2 ps | none | none | none | none | 44 s | proved |
| `kls_dir_decide_full` | 1,996 | 2,392 | 0 | 2,716 | 0 | 0 | +1079.5 ps | +46.6 ps | +1493.1 ps | +43.1 ps | none | none | none | none | 45 s | proved |
| `kls_maint_full` | 696 | 999 | 0 | 1,325 | 0 | 0 | +1675.2 ps | +27.0 ps | +1778.8 ps | +38.0 ps | +2356.5 ps | +50.1 ps | +2427.3 ps | +54.3 ps | 201 s | proved, x as don't care |
| `kls_io_wdata_full` | 768 | 633 | 0 | 968 | 0 | 0 | +1056.8 ps | +44.2 ps | +1484.9 ps | +39.3 ps | +2438.1 ps | +61.8 ps | +2478.2 ps | +60.8 ps | 205 s | proved |

The settings that differ between units are in `syn/pnr/config.mk` and the Makefile, each with its reason:

- Units with far more port bits than cell area take a lower utilization (`UTILIZATION_<unit>`), because their pins do not fit on the edge of a die sized at 40% utilization.
- A unit with memory macros names them in `UNIT_MACROS_<unit>`. Synthesis keeps them as black boxes from their Liberty files, the config adds their LEF and Liberty files to the flow and to both corners, and the equivalence check compares them at their pins alone, so the contents of a macro are not checked. The macros stand in a 6 um halo. After the power grid, `syn/pnr/pin_edges.tcl` keeps M5 off each macro's pin column and 0.1 um in front of it, except where a supply stripe already covers it, so the router enters every pin along M4. Without it the sharer pool's register files left 594 router DRC violations at their pin edges.
- The data array's 256 macros are placed by `syn/pnr/kls_data_array_full.macros.tcl` in strips of facing pairs, in a core 1.4 times as tall as wide.
- After the clock tree, hold is repaired once more with a cap of 60% of the cells as buffers (`syn/pnr/hold_repair.tcl`), for units whose registers take wide ports with no logic in between. The data buffer passes a cap of its own (100%) to every repair of the clock tree and global routing steps (`syn/pnr/hold_buffers.tcl`), and bounds the skew of its clock tree to 50 ps (`UNIT_CLOCK_SKEW_<unit>`).
- The data buffer's synthesis keeps every register of the source (`UNIT_KEEP_REGISTERS_<unit>`), so that the proof pairs them by name.

Each row comes from `make pnr` or `make pnr-unit-<unit>` with `PNR_CORES=2`, on a commit whose sources for that unit are those of this tree, on a machine that ran other layouts and CI at a load average of about 15 to 25 on eight cores, so the flow times are wall times on that load. The rows of `kls_regs_full`, `kls_tracker_full` and `kls_tag_decide_full` come from a `make pnr` of 22 units on commit 0fb3205, which laid out only these before the disk filled and stopped the rest, and `kls_llc_reduced` stopped at its synthesis in the same run. The rows of `kls_mem_port_full`, `kls_partition_full`, `kls_err_queue_full`, `kls_pool_credit_full`, `kls_pool_port_full`, `kls_maint_full` and `kls_io_wdata_full` come from one `make pnr` of those units on commit 7c1f8fd, which passed. `kls_data_buf_full` was run on commit bace3eb and `kls_tag_arrays_full` on 558ce00, with the settings of this tree. `kls_io_rsp_full` was run alone with `make pnr-unit-kls_io_rsp_full` on commit d194d40, on a machine that ran only `make gatesim` beside it. The other nine rows come from one `make pnr` of the then 17 units on commit aaec19b, which passed. Since then the config has changed only for units with macros or with settings of their own, so it is the same for these nine. Their DRC column was read before `syn/pnr/report.py` added the violations that the router reports apart from its own count, and those logs no longer exist. `kls_line_buf_full` and `kls_data_array_full` were run on commits f53ef12 and 26cbf75, before later changes to the config. A run of the line buffer with this tree's settings (commit 8372d7b) gave the same slacks and counts, but its proof stopped when the disk filled. The data array has not been run with the pin-edge hook that leaves the supply stripes out, and its 32 DRC violations are the ones that `syn/pnr/report.py` now adds from the router's separate report. No plain `make pnr` of all 25 units has run to its end on this tree. The cells after layout leave out fill and tap cells, and the cells after synthesis come from each unit's synthesis log.

### Gate-level simulation from X

`make gatesim` synthesizes the error queue (`kls_err_queue_full`) as for its layout and runs the netlist in the simulator with the platform's cell models. Every register starts unknown. The testbench `dv/gate/kls_err_queue_gate_tb.sv` takes its source count and report width from `kls_pkg`. It holds reset for 10 cycles with idle inputs, and checks after every rising edge from the release onward that `valid_o` and `dropped_o` are known. It waits 400 idle cycles, then offers one report from each of the 12 sources in turn and three cycles of several reports. Each report that leaves must be known and one of the oldest cycle's reports, every report must leave, and `dropped_o` must stay 0. The run on commit d194d40 passed, with 478 cycles checked and 21 reports. The report data `report_o` is unknown while `valid_o` is low until a slot has been written (409 of the idle cycles), because the slots have no reset. A copy of the testbench that never asserts reset, run by hand on the netlist of that run, finds `valid_o` or `dropped_o` unknown on all 478 cycles.

## Known issues

Each line is a missing feature, a failing test kept in the suite, a missed target or a weakness found in review, with its reason.

- The line-buffer unit testbench ties off the two I/O write ports, which only the top-level I/O tests reach.
- The formal proof of the tracker age order leaves the partitions and weights of the pass picker at zero, so the sharing of the tag pipeline by partition weight is checked by its assertions in simulation alone.
- The isolation target is met only with a contract that gives the replaying partition room beyond its own load. Run as `top_isolation_full_rate` in a copy of this tree with `REPLAY_WEIGHT` set to 4, the mean slice latency rose by 27.0% (5.53 cycles from admission to the first pass, against 3.26 alone), because 4 of 7 passes at weights 4:1:1:1 is, by reasoning, close to the share that the trace takes alone (4,000 requests in 7,252 cycles). With 8 reserved trackers and entries at weight 4 (and streaming maxima of 13 trackers and 18 entries) it rose by 94.0%, most of it from acceptance to grant (10.54 cycles against 1.00 alone).
- Only one corrected hit line waits for its write-back at a time. A data error found while one waits is reported but not written back, so the next read of that line reports it again. Data errors found on victim reads are not written back, because the line leaves.
- A tracker keeps one pending deletion of an isolated entry. An I/O write whose held entry is found uncorrectable, dropped and allocated again, and whose new entry is also found uncorrectable before it retires, keeps only the second, so the first entry (invalid and deleted) gets no EvDeleted. This was found by reasoning, and no test reaches it.
- A restore of a way in an uncorrectable map row leaves the entry as it is when it holds a good valid line, although the interface specification says that a restore writes the entry invalid, because invalidating it would drop the line with no writeback and no back-invalidation. A restore of a way that is not deleted changes nothing, as specified. No test restores a way in an uncorrectable map row over a valid line.
- The offer of a background eviction names its ways but not its partition, and `kls_maint` takes the partition from the entry that its map pass reads. When a line of another partition takes the offered way in the few cycles between the offer and that read, the eviction runs for that partition, and it takes the line when that partition is at its maximum and the way lies outside that partition's mask, although that partition did not miss. Lines are placed only inside their partition's mask, so only a way-mask change in the same few cycles can leave such a line there. This was found by reasoning, and no test reaches it.
- A background eviction whose tag read finds its entry uncorrectable takes no other way. The lost line still counts in the partition's occupancy, so the partition stays at its maximum until a later miss in that set offers the set again. This was found by reasoning, and no test reaches it.
- While a background eviction reads the set again after its line left its way or came back into it for another partition, after its way came back into the mask, or after its partition fell below its maximum, the maintenance sequencer stays busy, so deletions and register commands wait and new eviction offers are dropped. By reasoning, while the mask stays as it is and the partition stays at its maximum, this repeats at most once for each line of the partition outside its mask, because the partition allocates only inside its mask. Each time the partition falls below its maximum and reaches it again, one more read of the set can follow. No test measures how long the sequencer stays busy.
- Three sentences of the interface specification and the register map were found to be looser than the RTL and are not yet reworded: "Configuration changes take effect immediately" (Registers) beside the register map's "in the cycle after the write", "Each operation reads the configuration once", which does not hold for an I/O write that is decided by its completion pass after an earlier pass read the stash configuration, and the register map's `HITS`, which counts a CleanUnique upgrade under a pool pointer (reported with `hit` set) but not one under an owner pointer (reported with no event).
- As specified, a line lost with an uncorrectable tag entry still counts in its partition's occupancy, and a pool entry it pointed to stays taken until reset, because the entry's partition and pointer cannot be trusted.
- A deletion lookup that finds its way held now sleeps until the holder retires. `top_review3_delete_sleeps` measures no pipeline slot taken by a deletion that waits for a fill (1,000 hits accepted in 1,000 cycles with and without it). `top_delete_held_way` deletes the way of a line that a ReadUnique waiting for its CompAck or a WriteBack waiting for its pulled data holds, and measures the same for hits to other sets. The ports do not show whether such a deletion looked the way up before it slept, because a deletion's lookup reports no EvCommit.
- When the suspect table drops two or three reports in one cycle, only the first is logged as `ErrSuspectFull`, as specified, and the others are counted in `SLICE_SUSPECT_OVERFLOW` alone, so neither the error log nor `SLICE_ERR_DROPPED` accounts for them. In the flood of `top_review3_errors` two of twelve `ErrSuspectFull` reach the event port, and the test cannot tell whether the other ten are counted in `SLICE_ERR_DROPPED`, because the other units' offered counts are not exact there. The unit testbench `chan_err_queue` checks the queue's drop count of every cycle against its model with all twelve sources.
- Sharing between partitions uses the cluster vector: a line takes a pool entry only when the reader belongs to the line's partition.
- Cluster-vector cases of `top_opcodes` and `top_review2` run with a pool quota of 0, because with the pool their lines go under pool pointers. The pool tests (`top_pool`, `top_pool_random`, `top_model_pool_credit`) and every other top-level test run with the reset quotas.
- The reference model cannot see admission or credit grants, so it accepts either a pool pointer or the cluster vector wherever the rules allow both. A fallback that should have had a credit is found only by the directed pool tests.
- The reference model takes every EvCommit with `line_valid` clear that no request explains as a removal, and checks only that no request still uses the line, that its holders were invalidated and the data. It does not check that a background eviction takes a line of a partition at its maximum, outside its mask, in the lowest way that no request uses. It does not compare `line_part` of an invalidating EvCommit with the line's partition either. The background-eviction tests check the evicted way among the partition's own lines outside its mask. `top_background_evict_stash`, `top_background_evict_stash_at_max` and `top_background_evict_refill` check that no line of partition 1 is invalidated without a request of partition 1, and `top_background_evict_below_max` that an eviction that waited takes no line once its partition is below its maximum.
- The unit testbench of the data buffer checks `slot_busy_o`, the ready bits and `line_avail_o` in every cycle against a model in which a transferred write can reach its bank in the next cycle at the earliest. The behaviour paragraph of the unit does not state that latency, so a buffer that is one cycle slower everywhere would be reported although it meets the paragraph.
- The unit testbench of the data buffer flips code words through the macro models of the `fakeregfile_64x64` mapping of each bank, and both it and the top-level hooks take a bank word as four 72-bit code words from bit 0 with the poison bit above them. Another mapping or layout stops the testbench from compiling or flips the wrong bits.
- `top_dbuf_inject` fails (a listed known issue). The trackers' slots are not connected to the data buffer, so the miss-line and I/O read cases flip slots that were never written and stop there. The W cases flip a word in every writeback slot, and those that no line has reached hold no code word, so they stop as well. With the flip limited to slots that hold a code word, both W cases passed in a run by hand before commit 0007448 (corrected and poisoned victim in memory, `ErrBufCorrected` and `ErrBufPoisoned` logged), but the test itself was not changed. The writeback path has changed since, and that run was not repeated on this tree. Its hooks find the banks under the slice's `u_data_buf` and assume the poison bit above the four code words of a bank word.
- In `top_dbuf_forward` the read of a line in a writeback entry looks the line up only after the miss that evicted it has retired, about 117 cycles after the read's acceptance, because that miss's tracker holds the line as its victim. The test finds that boundary by bisection and then alternates the two delays one cycle apart, so the last W beat meets the read's lookup only in the cycles around it.
- The trackers' line buffers and the response buffer are flops although each holds more than 4,096 bits, because they need several write sources or read ports that no platform macro offers.
- The slice keeps only the writeback entries' data in the data buffer `kls_data_buf` (architecture, Data buffer). The trackers' slots are not connected, so the trackers' lines stay in the flops of `kls_line_buf` (about 49,000 flops per slice with 48-to-1 line muxes), the buffer's core data and I/O readers are unused, copies from a tracker into a writeback entry are made by the commit unit and not by a pipeline pass, and only one corrected hit line waits for its write-back at a time. A read that forwards from a writeback entry reads the entry at S2 and corrects the line at S3 into a register, as planned. The new copy and victim paths were run with the top-level suite on the small build, and the full build was not synthesized with the buffer.
- Several files are past the guideline of about 600 lines per file after the sharer pool, the I/O path and line deletion were added: `kls_tag_pipe` (about 1,030 lines), `kls_slice` (1,180), `kls_tracker` (950), `kls_tag_decide` (790), `kls_mem_port` (750) and `kls_core` (610). They are not split yet. `kls_regs` keeps the state of each slice (error log, drop count, counters and maintenance responses) in `kls_regs_slice`.
- The full build runs its top-level tests on the simulator only, because Verilator did not compile it in a usable time. Its line and branch coverage is not measured, but the small build's is, on the same modules.
- Every unit is laid out with ideal neighbours at its ports (see Layout). The paths between units and across the slice are placed and routed only at the reduced sizes of `kls_llc_reduced`, and that unit does not pass yet (see the next item).
- `kls_llc_reduced` (396,337 cells after synthesis) misses the clock in its synthesis on this tree by 142.7 ps (total negative slack -1.42 ns), from S4's register through the S3 decision into `s4_q` (-142.7 ps) and into the data buffer's error reader and slot registers (-100.3 and -67.0 ps), so it is not placed. The same paths meet in the full build, whose synthesis meets the clock. Two earlier attempts on other RTL missed by 26 ps in the same S3 group, and met by 19 ps with the S4 row choice registered, with another form of the error queue and pool credit repairs, which this tree does not hold. That last layout was stopped unfinished, so the modules that join the units (`kls_llc`, `kls_slice`, `kls_core`, `kls_tag_pipe` and the reset synchronizer) have not been laid out.
- `kls_data_array_full` (11,218 cells and 256 `fakeram7_2048x39` macros) routes with no unrouted net and is proved equal, but misses setup by 10,867 ps at WC and 5,101 ps at BC and hold by 49 and 156 ps, with 32 router violations (shorts on M5 between the pin-edge blockages and supply stripes, before the blockage left the stripes out). The logic between the ports and the macros can only sit in narrow channels between the strips of macros, so its paths cross a core of about 1.4 mm, and the clock tree takes 0.9 to 1.6 ns of latency with up to 0.68 ns of skew, which the input delay of a fifth of the period does not leave. Synthesis also joins the four banks' row registers into one, which drives every bank across the die. A run without timing-driven placement gave -11,059 ps, and one at 50% utilization was stopped at placement with a worse estimate. The array needs a floorplan of its own, bank by bank beside its ports, or register stages near the banks, and neither is built.
- `kls_data_buf_full` meets every layout figure, but its proof gives no answer within the 900 s budget (exit 2 after 891 s, 19,505 compare points open), with its registers kept and the synthesis stages as hints. In a run without kept registers the checker also named `io_out_poison_o` as a point that may differ, and that was not resolved, so the routed data buffer is not shown equal to its RTL.
- Only the error queue runs as a synthesized netlist in the simulator (`make gatesim`), and no synthesized netlist has passed a top-level test.
- The reference of `kls_suspect_full` for the equivalence checker names one x (at `Index`), so that unit is proved with an x of the RTL allowed to take any value. The source of the x was not traced.
- The equivalence proofs of `make pnr` let the RTL's registers power up in any state that serves and do not pair the registers one to one, except in the data buffer, whose registers are kept. They give no clock-crossing or glitch check. The synthesis stages given to the checker guide its search and are not taken as proof (`tools/README.rst`).
- An entry whose tag becomes uncorrectable while a request holds it is rebuilt from a tracker's record. `top_review3_held_fatal` covers a ReadUnique that completes after the upset and `top_review3_held_compack` one that only waits for its CompAck. `top_ecc_held_busy` covers four such ReadUniques that retire while the maintenance tracker waits for a snoop, so their trackers keep the records until it is free. No test reaches a rebuilt entry under a pool pointer, the completion of a WriteBack, IoRead or IoWrite, or a request to the line admitted between the holder and the deletion. Such a request misses on the unreadable entry and allocates the line in a second way, and the deletion then rebuilds the old entry from the holder's record and writes its data to memory after that request's memory read, which follows from the design and is not tested.
- The formal proofs cover the FIFO, the error queue, the victim choice, the tracker age order, the directory decision and the idle partition's first grant in the small build, and only to a bounded depth the ingress buffer (9 cycles) and the pool credits (10 cycles), as `doc/formal.rst` describes. The writeback buffer, the wake of a sleeping tracker and the tracker's same-line linking have no proof.
- No upper bound is proved on the wait of a request whose queue was empty for fewer than 16 cycles. In the small build at weights 4:2:1:1 such a request can go 16 cycles without a grant (`wdrr_short_reach`). PDR gave no answer within 600 s for a bound of 40 cycles, and BMC from reset stalls after about 24 cycles.
- In the full build an idle partition's first request is picked within 24 cycles, which exceeds the 16 of the requirement when more than seven other partitions are boosted in the same cycles. That bound is checked by an assertion in simulation and is not proved.
- The boost after 8 cycles of an idle partition in debt is reached by the formal jobs only. In `front_wdrr_share` the paced partitions are backlogged after their first request, and the chained probes of `top_targets` cannot show at the ports whether partition 3 was in debt.
- One cover point of `doc/testplan.rst`, `full_wb_write_queue`, is missed and listed with its reason in `dv/cover/known_misses.txt`, which `make coverage` prints as a known miss without failing. The write queue of the writeback buffer cannot fill: it has one place per buffer entry, and whenever it holds an entry the write-address candidate register of the memory port holds another, so at most 15 of its 16 places are used.
- The cover point `full_mem_write_queue` is missed since the writeback entries' data moved into the data buffer, and is listed in `dv/cover/known_misses.txt`. `top_full_w_queue` hit it before that change and still passes. The memory port's write queue now holds committed entries that wait for the buffer's W reader, and by reasoning it holds at most 15 of its 16 places, because the reader always keeps an earlier entry while it refuses a request. This was not traced in simulation.
- The 64-entry ingress buffer cannot fill under the reset values of the partition registers (two reserved entries per partition, 56 shared). A partition takes a shared entry only while it holds fewer shared entries than remain free, so four partitions can take at most 53 of the 56 shared entries, or 54 when a core and an I/O request of one partition arrive in the same cycle. `top_full_ingress` fills the buffer with every entry reserved.
- A `.ci/run` on a clean clone of commit 97a038d took about 25 minutes on eight cores with no other job on the machine: `make coverage` 677 s for 51 runs, `make test` 487 s for the 134 tests it ran (with 23 unit testbench runs counted from `make coverage`), and the package install, lint, elaboration, mutants and `make formal` together about 5.5 minutes. One on commit 3ddbc59, whose RTL and tests are those of this tree, passed in about 55 minutes on eight cores that also ran layouts and synthesis. The two-hour limit on a two-core machine is not measured. It rests on an estimate of 70 to 105 minutes from run times recorded on a loaded machine (`doc/testplan.rst`, Run time in CI), to which the tests added since add about 19 minutes of one core's time.
- `make test` alone, without the runs shared with `make coverage`, took 1,041 s on eight jobs in an earlier CI run, over the ten-minute aim. The slowest tests are now `top_targets`, `core_tb_verilator`, `mem_data_buf_verilator`, `top_review`, `top_isolation` and the random tests, and the run times recorded before commit 742521e on a loaded machine, started longest first on eight jobs, added up to 867 s of wall time. They were not measured again on this tree. `top_isolation_full_rate` was added after that measurement and took 206 s alone on a loaded machine. The random tests keep their lengths, because their coverage was not measured at shorter lengths. The unit testbenches `tb_maint` and `tb_maint_queue` repeat about 45 lines of setup.
