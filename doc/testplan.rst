Test plan
=========

The cache is checked at two levels.
Unit testbenches in ``dv/unit`` drive one unit each and compare it with expected values of their own.
The cocotb tests in ``dv/tests`` drive the whole cache through its ports against the transaction-level reference model in ``dv/model``, with private-cache, I/O, memory and register models around it, and check the invariants of the specification on every run.
``make test`` runs both, and this plan says what they must reach and how you measure it.

Coverage
--------

``make coverage`` runs the unit testbenches and a chosen set of top-level tests of the small build under Verilator with line and user coverage, merges the runs and judges them.
It fails when fewer than 90% of the lines or fewer than 90% of the branches of the RTL are hit, when a cover point of this plan is missed, when a cover point is found that this plan does not list, and when a run fails or leaves no coverage file.

.. code-block:: text

   make coverage                    # all runs of dv/coverage.list, then the report
   make coverage JOBS=2             # the same on two jobs

The runs are listed in ``dv/coverage.list``, in the format of ``dv/tests.list``.
The report is printed and kept in ``build/coverage/report.txt``, and ``build/coverage/annotated`` holds every source file with the count of each line, so that you can find what was missed.

Only files under ``rtl/`` are measured.
A line counts once, however many instances or parameter sets it has, and it is hit when any of them runs it.
A branch is an arm of an ``if``, a ``case`` item or an arm of a ``?:`` operator, as Verilator marks them (``--coverage-line``).
Every exclusion is listed with its reason in ``dv/cover/exclusions.txt``.
A line or branch that a test can reach gets a test, not an exclusion.

Coverage is measured on the small build.
Its modules are the same as those of the full build, which differs only in the configuration struct (``kls_pkg::kls_cfg_t``).
The full build's top-level tests run on the simulator in ``make test`` only, because Verilator does not compile that size in a usable time.

Cover points
------------

The cover points are SystemVerilog ``cover property`` statements in ``dv/cover``, bound to the cache units by ``dv/cover/kls_cover_bind.sv``, so that the RTL is not edited for them.
They are compiled only into the coverage runs (``dv/cover/kls_cover_small.f``).
Each point counts over both slices.
The report names each point hit or missed. The last column of each table names the tests of ``make coverage`` that hit the point.

Opcodes and directory states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each point is a lookup pass that commits in S3 with the opcode and the directory state it found.
A miss counts as invalid, as does a line whose entry names no private copy.
A deletion counts by the state of the entry in its own way.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Opcode, state
     - Tests
   * - ``read_shared_invalid``
     - ReadShared, invalid
     - ``top_counters``, ``top_delete_mission``, ``top_delete_protocol``, ``top_delete_restore``, ``top_delete_states``, ``top_ecc``, ``top_error_queue``, ``top_errors``, ``top_forwarding_entry``, ``top_inject``, ``top_io_deleted_ways``, ``top_io_read``, ``top_io_reset``, ``top_io_stash``, ``top_io_stash_flood``, ``top_opcodes``, ``top_pool``, ``top_random_backpressure``, ``top_reset``, ``top_review2_wb_bound``, ``top_review_deletion``, ``top_review_flood``, ``top_review_stream``, ``top_suspect``
   * - ``read_shared_owner``
     - ReadShared, owner
     - ``top_counters``, ``top_delete_protocol``, ``top_delete_states``, ``top_ecc``, ``top_error_queue``, ``top_errors``, ``top_forwarding_entry``, ``top_inject``, ``top_io_read``, ``top_io_reset``, ``top_io_stash``, ``top_io_stash_flood``, ``top_opcodes``, ``top_pool``, ``top_random_backpressure``, ``top_reset``, ``top_review2_wb_bound``, ``top_review_deletion``, ``top_suspect``
   * - ``read_shared_cluster``
     - ReadShared, cluster vector
     - ``top_counters``, ``top_delete_states``, ``top_io_reset``, ``top_io_stash_flood``, ``top_pool``
   * - ``read_shared_pool``
     - ReadShared, pool pointer
     - ``top_counters``, ``top_delete_states``, ``top_forwarding_entry``, ``top_inject``, ``top_io_reset``, ``top_opcodes``, ``top_pool``, ``top_random_backpressure``, ``top_reset``, ``top_suspect``
   * - ``read_unique_invalid``
     - ReadUnique, invalid
     - ``top_counters``, ``top_delete_mission``, ``top_delete_protocol``, ``top_delete_states``, ``top_ecc``, ``top_errors``, ``top_forwarding_entry``, ``top_io_read``, ``top_io_reset``, ``top_io_stash``, ``top_io_stash_flood``, ``top_opcodes``, ``top_pool``, ``top_random_backpressure``, ``top_reset``, ``top_review2_wb_bound``, ``top_review_stream``
   * - ``read_unique_owner``
     - ReadUnique, owner
     - ``top_counters``, ``top_io_reset``, ``top_opcodes``, ``top_pool``, ``top_random_backpressure``, ``top_reset``
   * - ``read_unique_cluster``
     - ReadUnique, cluster vector
     - ``top_counters``, ``top_io_reset``, ``top_opcodes``, ``top_pool``
   * - ``read_unique_pool``
     - ReadUnique, pool pointer
     - ``top_counters``, ``top_io_reset``, ``top_pool``, ``top_random_backpressure``, ``top_reset``
   * - ``clean_unique_invalid``
     - CleanUnique, invalid
     - ``top_counters``, ``top_io_reset``, ``top_reset``
   * - ``clean_unique_owner``
     - CleanUnique, owner
     - ``top_counters``, ``top_io_reset``, ``top_opcodes``, ``top_pool``, ``top_random_backpressure``, ``top_reset``
   * - ``clean_unique_cluster``
     - CleanUnique, cluster vector
     - ``top_counters``, ``top_io_reset``, ``top_opcodes``, ``top_pool``
   * - ``clean_unique_pool``
     - CleanUnique, pool pointer
     - ``top_counters``, ``top_inject``, ``top_io_reset``, ``top_pool``, ``top_random_backpressure``, ``top_reset``
   * - ``write_back_invalid``
     - WriteBack, invalid
     - ``top_counters``, ``top_io_reset``
   * - ``write_back_owner``
     - WriteBack, owner
     - ``top_counters``, ``top_delete_states``, ``top_ecc``, ``top_errors``, ``top_forwarding_entry``, ``top_io_reset``, ``top_io_stash_flood``, ``top_opcodes``, ``top_pool``, ``top_random_backpressure``, ``top_review2_wb_bound``, ``top_review_stream``
   * - ``write_back_cluster``
     - WriteBack, cluster vector
     - ``top_counters``, ``top_io_reset``, ``top_pool``
   * - ``write_back_pool``
     - WriteBack, pool pointer
     - ``top_counters``, ``top_io_reset``, ``top_pool``, ``top_random_backpressure``
   * - ``evict_invalid``
     - Evict, invalid
     - ``top_counters``, ``top_io_reset``, ``top_reset``, ``top_suspect``
   * - ``evict_owner``
     - Evict, owner
     - ``top_counters``, ``top_ecc``, ``top_errors``, ``top_inject``, ``top_io_reset``, ``top_opcodes``, ``top_pool``, ``top_random_backpressure``, ``top_reset``, ``top_suspect``
   * - ``evict_cluster``
     - Evict, cluster vector
     - ``top_counters``, ``top_io_reset``, ``top_opcodes``, ``top_pool``
   * - ``evict_pool``
     - Evict, pool pointer
     - ``top_counters``, ``top_io_reset``, ``top_pool``, ``top_random_backpressure``, ``top_reset``
   * - ``io_write_invalid``
     - I/O write, invalid
     - ``top_io_deleted_ways``, ``top_io_read``, ``top_io_reset``, ``top_io_stash``, ``top_io_stash_flood``
   * - ``io_write_owner``
     - I/O write, owner
     - ``top_io_reset``, ``top_io_stash``
   * - ``io_write_cluster``
     - I/O write, cluster vector
     - ``top_io_reset``
   * - ``io_write_pool``
     - I/O write, pool pointer
     - ``top_io_reset``
   * - ``io_read_invalid``
     - I/O read, invalid
     - ``top_io_read``, ``top_io_reset``
   * - ``io_read_owner``
     - I/O read, owner
     - ``top_io_read``, ``top_io_reset``
   * - ``io_read_cluster``
     - I/O read, cluster vector
     - ``top_io_reset``
   * - ``io_read_pool``
     - I/O read, pool pointer
     - ``top_io_reset``
   * - ``delete_invalid``
     - deletion, invalid
     - ``top_delete_states``
   * - ``delete_owner``
     - deletion, owner
     - ``top_delete_mission``, ``top_delete_protocol``, ``top_delete_states``, ``top_suspect``
   * - ``delete_cluster``
     - deletion, cluster vector
     - ``top_delete_states``
   * - ``delete_pool``
     - deletion, pool pointer
     - ``top_delete_states``

Sleep reasons
~~~~~~~~~~~~~

Each point is a pass that goes to sleep in S3 for the reason named (``kls_core_pkg::sleep_e``).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Waits for
     - Tests
   * - ``sleep_rsp``
     - a response slot
     - ``top_review2_wb_bound``, ``top_review_stream``
   * - ``sleep_data``
     - a data response slot
     - ``top_random_backpressure``
   * - ``sleep_wb_evict``
     - a writeback entry for a dirty victim
     - ``top_review_stream``
   * - ``sleep_wb_other``
     - a writeback entry for a memory write that is no eviction
     - ``top_io_stash_flood``, ``top_review2_wb_bound``
   * - ``sleep_snoop``
     - a snoop slot
     - ``top_random_backpressure``
   * - ``sleep_tracker``
     - an older tracker of the same line
     - ``top_counters``, ``top_delete_mission``, ``top_delete_protocol``, ``top_delete_restore``, ``top_delete_states``, ``top_ecc``, ``top_errors``, ``top_forwarding_entry``, ``top_reset``, ``top_review2_wb_bound``, ``top_review_deletion``, ``top_suspect``
   * - ``sleep_pending``
     - a pending memory write of the line
     - ``top_counters``, ``top_delete_mission``, ``top_io_reset``, ``top_io_stash``, ``top_reset``
   * - ``sleep_wb_hit``
     - a writeback entry that holds the line
     - ``top_forwarding_entry``
   * - ``sleep_wb_bound``
     - the partition's bound on no-allocate writeback entries
     - ``top_review2_wb_bound``

Error codes
~~~~~~~~~~~

Each point is an error of that code reported on a slice's event port (``kls_pkg::err_e``).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Error code
     - Tests
   * - ``error_tag_corrected``
     - ErrTagCorrected
     - ``top_inject``, ``top_suspect``
   * - ``error_tag_fatal``
     - ErrTagFatal
     - ``top_ecc``, ``top_inject``
   * - ``error_data_corrected``
     - ErrDataCorrected
     - ``top_ecc``, ``top_inject``
   * - ``error_data_poisoned``
     - ErrDataPoisoned
     - ``top_ecc``, ``top_inject``
   * - ``error_pool_corrected``
     - ErrPoolCorrected
     - ``top_inject``, ``top_suspect``
   * - ``error_pool_fatal``
     - ErrPoolFatal
     - ``top_inject``
   * - ``error_map_corrected``
     - ErrMapCorrected
     - ``top_inject``
   * - ``error_map_fatal``
     - ErrMapFatal
     - ``top_ecc``
   * - ``error_axi_read``
     - ErrAxiRead
     - ``top_ecc``, ``top_errors``
   * - ``error_axi_write``
     - ErrAxiWrite
     - ``top_errors``
   * - ``error_bad_opcode``
     - ErrBadOpcode
     - ``top_error_queue``, ``top_io_read``, ``top_opcodes``
   * - ``error_bad_ack``
     - ErrBadAck
     - ``top_error_queue``, ``top_opcodes``
   * - ``error_bad_write_data``
     - ErrBadWriteData
     - ``top_error_queue``, ``top_io_read``, ``top_opcodes``
   * - ``error_suspect_full``
     - ErrSuspectFull
     - ``top_suspect``
   * - ``error_suspect_delete``
     - ErrSuspectDelete
     - ``top_suspect``

Full queues and buffers
~~~~~~~~~~~~~~~~~~~~~~~

Each point is a cycle in which the queue or buffer has no free place.
The read queue of the memory port has no point, because it has a place for every tracker and the maintenance tracker never reads memory, so at most 47 of its 48 places can be taken.

The ingress buffer fills only when the partition reserves take nearly all of it.
A partition may take a shared entry only while it holds fewer shared entries than remain free, so k partitions that flood the buffer can take every shared entry only when there are at most 2^k - 1 of them, or 2^(k+1) - 2 when a core and an I/O request of one partition can arrive in the same cycle.
With the reset values (two reserved entries per partition, 56 shared) four partitions can take at most 53 of the 56 shared entries, or 54 with such pairs, so the buffer never fills.
``top_full_ingress`` therefore reserves 16 entries for each partition and floods Evicts from all four while the core response channel is held, which also fills the dataless response queue.

The write queue of the memory port fills only when the memory takes write addresses ahead of their data.
The AXI memory model takes two by default, so a held W channel soon holds AW as well.
``top_full_w_queue`` lets the memory take up to 64 addresses while W is held.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Queue or buffer
     - Tests
   * - ``full_ingress``
     - the 64-entry request buffer of the ingress
     - ``top_full_ingress``
   * - ``full_trackers``
     - every tracker taken
     - ``top_counters``, ``top_review2_wb_bound``, ``top_review_stream``
   * - ``full_wb_buffer``
     - the writeback buffer
     - ``top_review_stream``
   * - ``full_pending_writes``
     - the pending-write table of the memory port
     - ``top_full_queues``
   * - ``full_mem_write_queue``
     - the write queue of the memory port
     - none since the writeback data moved into the data buffer, unreachable by reasoning (known miss); ``top_full_w_queue`` hit it before
   * - ``full_wb_write_queue``
     - the write queue of the writeback buffer
     - none, unreachable (known miss)
   * - ``full_snoop_queue``
     - the snoop queue of the directory
     - ``top_random_backpressure``
   * - ``full_hit_line_queue``
     - the hit data queue of the response unit
     - ``top_random_backpressure``
   * - ``full_hit_info_queue``
     - the hit record queue of the response unit
     - ``top_random_backpressure``
   * - ``full_rsp_queue``
     - the dataless response queue
     - ``top_full_ingress``
   * - ``full_pull_queue``
     - the pull queue of the response unit
     - ``top_random_backpressure``
   * - ``full_delete_queue``
     - the command queue of the deletion unit
     - ``top_review_deletion``
   * - ``full_suspect_table``
     - the 16-entry suspect table
     - ``top_suspect``
   * - ``full_error_queue``
     - the error queue, seen as a dropped report
     - ``top_error_queue``
   * - ``full_pool``
     - the sharer pool of a slice
     - ``top_pool``

Sharer pool
~~~~~~~~~~~

An upgrade is a ReadUnique or CleanUnique that hits a line under a pool pointer and sends invalidations.
It is followed from its lookup until its acks are collected.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Tests
   * - ``pool_fallback``
     - a ReadShared of an owned line falls back to the cluster vector in the line's own partition
     - ``top_delete_states``, ``top_opcodes``, ``top_pool``
   * - ``pool_full_during_upgrade``
     - the slice's pool has no free entry while an upgrade waits for its acks
     - ``top_pool``
   * - ``quota_spent_during_upgrade``
     - a partition with a nonzero quota has no pool credit while an upgrade waits for its acks
     - ``top_pool``
   * - ``pool_fallback_during_upgrade``
     - a ReadShared falls back to the cluster vector while an upgrade waits for its acks
     - ``top_pool``

Corner cases
~~~~~~~~~~~~

These are the corner cases of the requirements.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Tests
   * - ``stash_target_ways_deleted``
     - an I/O write misses in a set where every way of its target partition is deleted
     - ``top_io_deleted_ways``
   * - ``pool_full_during_upgrade``, ``quota_spent_during_upgrade``
     - pool exhaustion during an upgrade with invalidations outstanding (above)
     - ``top_pool``
   * - ``delete_held_way``
     - the map pass or the lookup of a deletion finds its way held by another tracker
     - ``top_delete_mission``, ``top_delete_protocol``, ``top_suspect``
   * - ``delete_held_way_snoops_pending``
     - the same, while snoop acks are outstanding
     - ``top_delete_mission``
   * - ``isolate_during_deletion``
     - a pass isolates an uncorrectable entry and reports its EvDeleted while the maintenance tracker runs a deletion
     - ``top_full_maint_queue``
   * - ``dirty_hit_outside_mask``
     - a hit on a dirty line outside its partition's way mask
     - ``top_counters``
   * - ``dirty_victim_outside_mask``
     - a dirty victim taken outside its partition's way mask
     - ``top_counters``
   * - ``writeback_flood_no_reserve``
     - a WriteBack of a partition without reserved trackers is accepted while every tracker is taken
     - ``top_full_queues``

Reset
~~~~~

A reset is in traffic when a request, response or snoop of its kind moved in the 16 cycles before it, or, for memory, when an AXI burst was open.
The first-cycle points are a request accepted in the first cycle the ports open after such a reset.
With eight I/O requests open a port can stay quiet for tens of cycles, so ``top_io_reset`` asserts reset in the cycle after an I/O request is accepted rather than at a fixed cycle.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Tests
   * - ``reset_in_core_traffic``
     - reset during core traffic
     - ``top_io_reset``, ``top_reset``
   * - ``reset_in_io_traffic``
     - reset during I/O traffic
     - ``top_io_reset``
   * - ``reset_in_memory_traffic``
     - reset with AXI bursts open
     - ``top_reset``
   * - ``reset_during_init``
     - reset during the initialization sweep
     - ``top_reset``
   * - ``core_access_first_cycle_after_reset``
     - a core request in the first open cycle after a reset in traffic
     - ``top_reset``
   * - ``io_access_first_cycle_after_reset``
     - an I/O request in the first open cycle after a reset in traffic
     - ``top_io_reset``

Missed cover points
~~~~~~~~~~~~~~~~~~~

The points below are missed.
It is listed with its reason in ``dv/cover/known_misses.txt``, which the report reads, so it prints the point as a known miss and does not fail on it.
Any other missed point still fails ``make coverage``, and so does a known miss that a run hits, until it leaves the list.

* ``full_wb_write_queue``: the point cannot be reached. The write queue of the writeback buffer has 16 places, as many as the buffer has entries, and holds only committed entries that wait for their write address. Whenever the queue is not empty at the start of a cycle, the write-address candidate register of the memory port either takes its head in that cycle or already holds another committed entry that has left the queue. A sixteenth queued entry would then need 17 entries in use, so at most 15 wait in the queue.
* ``full_mem_write_queue``: ``top_full_w_queue`` reached it before the writeback entries' data moved into the data buffer. The queue now holds committed entries that wait for the buffer's W reader. It has 16 places, one per writeback entry, and whenever the reader refuses a request it still holds an earlier entry whose beats have not all left, so by reasoning at most 15 wait in the queue. This was not traced in simulation.

Long tests
----------

The tests below run longest.
Their sizes are those of ``dv/tests``, and none of them changes a figure of the product: the fairness window stays 20,000 cycles, and both builds keep the suspect table's window of 2^20 cycles.
Only ``top_suspect_window`` runs on a harness of its own, ``kls_tb_small_window``, which sets the configuration field ``suspect_tick_shift`` to 8 instead of 16, so the window lasts 16 to 17 ticks of 256 cycles.
The unit testbench ``front_suspect`` checks both ends of the shipped window of 2^20 to 2^20 + 2^16 - 1 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
     - Size
   * - ``top_random``
     - every core reads, upgrades, writes and evicts at random, without backpressure
     - 36 lines in three sets of both slices, 20,000 cycles
   * - ``top_random_backpressure``
     - the same with every outbound channel and the memory ready half the time, so the response, data and snoop slots fill
     - 24 lines, 20,000 cycles
   * - ``top_random_hot_lines``
     - eight cores on four lines with ring delays of up to 30 cycles, so requests of one line meet in every order
     - 4 lines, 20,000 cycles
   * - ``top_random_set_conflicts``
     - sixteen lines per set against eight ways, so a victim is chosen on almost every miss
     - 64 lines, 30,000 cycles
   * - ``top_random_no_write_back``, ``top_random_no_write_back_conflicts``
     - modified lines leave a core only through snoops, so the runs go on where a WriteBack fault would stop the others
     - 48 lines, and 48 lines at twelve per set, 20,000 cycles each
   * - ``top_dbuf_review_pool_evicts``
     - the traffic of ``top_random_backpressure`` with more shared reads, every holder of a line under a pool pointer evicting it back to back and the dataless responses ready a quarter of the time, so a vector often empties while an earlier Evict's RspWbComp is still due
     - 24 lines, 20,000 cycles
   * - ``top_pool_random``
     - random sharing in four partitions with pool quotas of 1 to 4 entries and two-way masks, so lines fall back and pool entries are reused
     - 48 lines
   * - ``top_io_random``
     - random core traffic beside random I/O writes and reads with small stash quotas, a partial permission matrix and backpressure
     - 48 lines, 5,000 cycles
   * - ``top_suspect_window``
     - two corrected errors of one entry, then a third after the suspect table's window, which must not delete it
     - idles with the port monitors stopped until 5,352 cycles after the first error (the longest window of the harness, 4,352 cycles, and 1,000 more)
   * - ``top_suspect_late_third``
     - a third corrected error about 200 cycles before the window of the harness ends, while the maintenance tracker is busy and six other deletions wait for it, which must still delete the entry once
     - idles with the port monitors stopped until 2,000 cycles after the longest window of the harness (4,352 cycles)
   * - ``top_targets``
     - the throughput, latency, bandwidth and fairness targets of the README
     - fairness over 20,000 cycles
   * - ``top_isolation``
     - a lighter-load check of the isolation limits, a replayed trace alone and beside three partitions streaming over both slices with eight reads per core
     - one trace, replayed twice
   * - ``top_isolation_full_rate``
     - the isolation target, a warm trace alone and beside three partitions streaming misses and stashes at full rate on its slice
     - one trace, replayed three times

Coverage runs
-------------

``make coverage`` runs every unit testbench that ``make test`` runs under Verilator, and the top-level tests listed in ``dv/coverage.list``.
They were chosen from coverage runs of 33 of the small build's top-level tests, for the cover points and lines that each one hits alone, against its run time.
The runs that were left out of the list added one branch and no line or cover point to it.
These top-level tests have not been run under coverage: ``top_random_hot_lines``, ``top_random_set_conflicts``, ``top_random_no_write_back``, ``top_random_no_write_back_conflicts``, ``top_pool_random``, ``top_io_random``, ``top_reset_mid_traffic``, ``top_review2``, every case of ``top_review`` but two, ``top_targets``, ``top_isolation``, ``top_isolation_full_rate``, ``top_suspect_window`` and the five ``top_dbuf_review`` tests.
Every test left out still runs in ``make test`` on the simulator.
Of the long tests above, only ``top_random_backpressure`` runs under coverage, because it alone fills the response unit's and the directory's queues.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - Runs
     - 23 unit testbenches and 24 top-level tests
     - ``make coverage``
   * - Wall time, eight jobs
     - 1,933 s for the runs and their shared build, 32 minutes with the merge and report (46 runs)
     - ``make coverage JOBS=8``
   * - Processor time of all runs
     - 83 minutes (user 4,856 s, system 124 s, 46 runs)
     - ``make coverage JOBS=8``
   * - Longest run
     - ``top_random_backpressure``, 1,102 s
     - ``make coverage JOBS=8``

These figures were taken on a shared eight-core machine whose load average stayed between 40 and 60 during the run, so every wall time in the table is several times what the same run takes on an idle machine, and the processor time is inflated too.
They were measured on 46 runs, before ``top_forwarding_entry`` joined the list.
A later CI run on a clean clone of the merged tree, on an otherwise idle eight-core machine, took 918 s for the 49 runs of the list, and the coverage figures of the README come from that run. The run of ``make coverage JOBS=3`` in the table of Run time in CI below, on a later tree without the newest top-level tests, gave 99.5% of lines (3,230 of 3,245), 99.0% of branches (1,137 of 1,149) and 82 of 88 cover points with the six known misses of that tree.

Run time in CI
--------------

``.ci/run`` runs lint and elaboration, then ``make mutants``, ``make coverage``, ``make test`` and ``make formal``, one after another.
It aims at half an hour on eight cores and must finish within two hours on two.
Every stage spreads its runs over ``JOBS`` jobs, the number of cores, and lint and elaboration run their units side by side.

The test runner starts the longest runs first.
It takes the seconds that a test took at its last run into the same output folder (``build/test-times.tsv`` for ``make test``), else the test's ``cost`` option, else a thirtieth of its time-out.
A clean clone has no recorded times, so every test of ``dv/tests.list`` that runs for more than about a minute carries a ``cost``, and so does ``top_random_backpressure`` in ``dv/coverage.list``.
The costs are the seconds of one run on a loaded machine, and only their order matters.

``make coverage`` runs 23 unit testbenches under Verilator that ``make test`` also runs, with the same testbench, seed and checks and only the coverage counters added.
In CI, ``make test TEST_REUSE=build/coverage`` counts a passing run of ``make coverage`` for the test of the same name when it ran the same kind, file list, top, seed, module and test cases on the same sources (a digest of ``Makefile``, ``rtl``, ``dv``, ``syn`` and ``tools``).
Such a test is reported as passed with the output folder that ran it, and the others run as usual, so the count of ``make test`` stays the same.
The top-level tests of ``make coverage`` run on Verilator and those of ``make test`` on the simulator, whose four-state checks Verilator does not make, so those runs are not shared.

``top_suspect_window`` took 503 s in a CI run on a clean clone, nearly all of it spent idling through the window of 2^20 cycles.
On its own harness (see Long tests) it took 20 s.
``top_suspect_late_third`` runs on the same harness and took 9 s, where it took 222 s on the build's harness.
The random tests keep their lengths, because no coverage was measured at any shorter length.

The figures below were measured on this tree on the shared eight-core machine while other jobs held its load average between 25 and 45, so every time is longer than on an idle machine.

.. list-table::
   :header-rows: 1

   * - Stage
     - Measured
     - Command
   * - Lint
     - 323 s with the units one after another, 153 s with three at a time
     - ``make lint``, ``make -j3 --output-sync=target lint``
   * - Elaboration
     - 11 s
     - ``make elab``
   * - Mutants
     - 256 s on three jobs for the 51 rows and their 19 clean runs, 645 s of processor time. 49 rows were killed, and the two waived rows survived.
     - ``python3 dv/mutants/run.py`` with the units of ``MUTANT_UNITS`` and ``--jobs 3``
   * - Tests
     - 126 tests in two runs on two and three jobs. 122 passed and the four known issues failed. The test times add up to 6,775 s and their processor time to 4,190 s.
     - ``python3 dv/run_tests.py``
   * - Formal
     - 99 s on one job, of which ``err_queue`` and ``wdrr`` took 31 s and 37 s
     - ``make formal JOBS=1``
   * - Coverage
     - 1,699 s on three jobs for the 49 runs and their shared build (96 s), 3,802 s of processor time. 48 runs passed and ``top_full_maint_queue`` failed as a known issue. The 23 unit testbenches took 1,112 s of it.
     - ``make coverage JOBS=3``

On two cores the tests would take about 2,860 s if each took as long as in these runs, and about 1,730 s if they took the processor time that they used here, without the 23 unit testbenches that ``make coverage`` runs first.
Coverage would take between half its processor time (1,900 s) and one and a half times its wall time on three jobs (2,550 s), the mutants about six minutes, lint at most 323 s and the proofs at most 99 s.
CI on two cores is therefore estimated at 70 to 105 minutes, within the two-hour limit.
That is an estimate from the recorded times, not a run on a two-core machine, and the time that ``.ci/run`` takes to install its packages was not measured.
On eight cores the tests of these runs would take 867 s if scheduled longest first, and the CI time on eight idle cores was not measured after these changes, so the half-hour aim is not shown to be met.
