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

.. list-table::
   :header-rows: 1

   * - Cover point
     - Queue or buffer
     - Tests
   * - ``full_ingress``
     - the 64-entry request buffer of the ingress
     - none, known miss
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
     - none, known miss
   * - ``full_wb_write_queue``
     - the write queue of the writeback buffer
     - none, known miss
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
     - none, known miss
   * - ``full_pull_queue``
     - the pull queue of the response unit
     - ``top_random_backpressure``
   * - ``full_delete_queue``
     - the command queue of the deletion unit
     - ``top_review_deletion``
   * - ``full_maint_queue``
     - the queue of suspect and uncorrectable-entry deletions in the maintenance unit
     - ``top_full_maint_queue``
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

The points below are still missed.
Each is listed with its reason in ``dv/cover/known_misses.txt``, which the report reads, so it prints them as known misses and does not fail on them.
Any other missed point still fails ``make coverage``, and so does a known miss that a run hits, until it leaves the list.

* ``full_ingress``: ``writebacks_with_responses_held`` (``top_full_queues``) sends 192 WriteBacks from two partitions while the core response channel is held for 1,500 cycles. Request ready falls for both partitions, but the 64-entry buffer never fills, and the cause was not found.
* ``full_rsp_queue``: the same test holds the core response channel while the WriteBacks wait for their responses, but the dataless response queue never fills, and the cause was not found.
* ``full_mem_write_queue``: ``memory_writes_held`` (``top_full_queues``) holds AXI W ready low for 1,500 cycles under a stream of misses with dirty victims, but the write queue of the memory port never fills. Holding B in the same test fills the pending-write table.
* ``full_wb_write_queue``: the same test holds AXI AW ready low for 1,500 cycles, but the write queue of the writeback buffer never fills.
* ``reset_in_io_traffic``: ``reset_with_io_in_flight`` (``top_io_reset``) hit it on the tree where the coverage flow was built, before the review fixes and the back-to-back I/O response unit were merged. On the merged tree the test still passes, but it no longer resets the slice with an I/O transfer in the cover point's window, and the cause was not traced.
* ``io_access_first_cycle_after_reset``: the same test, on the merged tree, no longer sends an I/O request in the first open cycle after a reset in I/O traffic, and the cause was not traced.

Long tests
----------

The tests below run longest.
Their sizes are those of ``dv/tests``, and none of them changes a figure of the product: the fairness window stays 20,000 cycles and the suspect table's window stays 2^20 cycles.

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
     - 2^20 + 2^16 idle cycles with the port monitors stopped
   * - ``top_suspect_late_third``
     - a third corrected error about 200 cycles before 2^20 cycles from the first, while the maintenance tracker is busy and six other deletions fill its queue, which must still delete the entry once
     - about 2^20 + 2^16 idle cycles with the port monitors stopped, in two stretches
   * - ``top_targets``
     - the throughput, latency, bandwidth and fairness targets of the README
     - fairness over 20,000 cycles
   * - ``top_isolation``
     - the isolation target, a replayed trace alone and beside three streaming partitions
     - one trace, replayed twice

Coverage runs and run time
--------------------------

``make coverage`` runs every unit testbench that ``make test`` runs under Verilator, and the top-level tests listed in ``dv/coverage.list``.
They were chosen from coverage runs of 33 of the small build's top-level tests, for the cover points and lines that each one hits alone, against its run time.
The runs that were left out of the list added one branch and no line or cover point to it.
These top-level tests have not been run under coverage: ``top_random_hot_lines``, ``top_random_set_conflicts``, ``top_random_no_write_back``, ``top_random_no_write_back_conflicts``, ``top_pool_random``, ``top_io_random``, ``top_reset_mid_traffic``, ``top_review2``, every case of ``top_review`` but two, ``top_targets``, ``top_isolation``, ``top_suspect_window`` and the five ``top_dbuf_review`` tests.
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
A later CI run on a clean clone of the merged tree, on an otherwise idle eight-core machine, took 918 s for the 49 runs of the list, and the coverage figures of the README come from that run.

The runs are independent and each uses one core, so on two cores ``make coverage`` takes about half its processor time, 42 minutes by this measurement, and less on an idle machine.
On eight idle cores it is bound by the shared build and the longest run rather than by the processor time.
``.ci/run`` runs ``make coverage`` after ``make test``.
``make test`` took 724 s on eight jobs in a CI run, so it needs at most 97 minutes of processor time, and at most about 48 minutes on two cores.
The time of ``make mutants`` was not measured with this list, so the two-hour limit on two cores is an estimate without it.
