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

.. code-block:: none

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
The report names each point hit or missed, and the tests in the last column are those that aim at it.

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
     - ``top_opcodes``, ``top_smoke``
   * - ``read_shared_owner``
     - ReadShared, owner
     - ``top_opcodes``
   * - ``read_shared_cluster``
     - ReadShared, cluster vector
     - ``top_opcodes``
   * - ``read_shared_pool``
     - ReadShared, pool pointer
     - ``top_pool``, ``top_pool_random``
   * - ``read_unique_invalid``
     - ReadUnique, invalid
     - ``top_opcodes``
   * - ``read_unique_owner``
     - ReadUnique, owner
     - ``top_opcodes``
   * - ``read_unique_cluster``
     - ReadUnique, cluster vector
     - ``top_opcodes``
   * - ``read_unique_pool``
     - ReadUnique, pool pointer
     - ``top_pool_random``, ``top_random``
   * - ``clean_unique_invalid``
     - CleanUnique, invalid
     - ``top_review``, ``top_random``
   * - ``clean_unique_owner``
     - CleanUnique, owner
     - ``top_opcodes``
   * - ``clean_unique_cluster``
     - CleanUnique, cluster vector
     - ``top_opcodes``, ``top_review``
   * - ``clean_unique_pool``
     - CleanUnique, pool pointer
     - ``top_pool``
   * - ``write_back_invalid``
     - WriteBack, invalid
     - ``top_review2``, ``top_random``
   * - ``write_back_owner``
     - WriteBack, owner
     - ``top_opcodes``
   * - ``write_back_cluster``
     - WriteBack, cluster vector
     - ``top_review2``
   * - ``write_back_pool``
     - WriteBack, pool pointer
     - ``top_pool_random``, ``top_random``
   * - ``evict_invalid``
     - Evict, invalid
     - ``top_random``
   * - ``evict_owner``
     - Evict, owner
     - ``top_opcodes``
   * - ``evict_cluster``
     - Evict, cluster vector
     - ``top_opcodes``
   * - ``evict_pool``
     - Evict, pool pointer
     - ``top_pool``
   * - ``io_write_invalid``
     - I/O write, invalid
     - ``top_io_stash``
   * - ``io_write_owner``
     - I/O write, owner
     - ``top_io_stash``
   * - ``io_write_cluster``
     - I/O write, cluster vector
     - ``top_io_random``
   * - ``io_write_pool``
     - I/O write, pool pointer
     - ``top_io_random``
   * - ``io_read_invalid``
     - I/O read, invalid
     - ``top_io_read``
   * - ``io_read_owner``
     - I/O read, owner
     - ``top_io_read``
   * - ``io_read_cluster``
     - I/O read, cluster vector
     - ``top_io_random``
   * - ``io_read_pool``
     - I/O read, pool pointer
     - ``top_io_random``
   * - ``delete_invalid``
     - deletion, invalid
     - ``top_delete_states``
   * - ``delete_owner``
     - deletion, owner
     - ``top_delete_states``
   * - ``delete_cluster``
     - deletion, cluster vector
     - ``top_delete_states`` (``delete_cluster_line``)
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
     - ``top_random_backpressure``
   * - ``sleep_data``
     - a data response slot
     - ``top_random_backpressure``, ``top_targets``
   * - ``sleep_wb_evict``
     - a writeback entry for a dirty victim
     - ``top_review``
   * - ``sleep_wb_other``
     - a writeback entry for a memory write that is no eviction
     - ``top_io_stash_flood``, ``top_review2_wb_bound``
   * - ``sleep_snoop``
     - a snoop slot
     - ``top_random_backpressure``
   * - ``sleep_tracker``
     - an older tracker of the same line
     - ``top_review``, ``top_ordering``
   * - ``sleep_pending``
     - a pending memory write of the line
     - ``top_forwarding``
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
     - ``top_inject``, ``top_ecc``
   * - ``error_data_corrected``
     - ErrDataCorrected
     - ``top_inject``, ``top_ecc``
   * - ``error_data_poisoned``
     - ErrDataPoisoned
     - ``top_inject``, ``top_ecc``, ``top_errors``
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
     - ``top_inject``, ``top_ecc``
   * - ``error_axi_read``
     - ErrAxiRead
     - ``top_errors``
   * - ``error_axi_write``
     - ErrAxiWrite
     - ``top_errors``
   * - ``error_bad_opcode``
     - ErrBadOpcode
     - ``top_opcodes``, ``top_error_queue``, ``top_io_read``
   * - ``error_bad_ack``
     - ErrBadAck
     - ``top_opcodes``, ``top_error_queue``, ``top_review2``
   * - ``error_bad_write_data``
     - ErrBadWriteData
     - ``top_opcodes``, ``top_error_queue``
   * - ``error_suspect_full``
     - ErrSuspectFull
     - ``top_suspect``, ``top_maint``
   * - ``error_suspect_delete``
     - ErrSuspectDelete
     - ``top_suspect``, ``top_maint``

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
     - ``top_review`` (``ingress_flood_beside_idle``)
   * - ``full_trackers``
     - every tracker taken
     - ``top_targets``, ``top_random``
   * - ``full_wb_buffer``
     - the writeback buffer
     - ``top_review``, ``top_forwarding``
   * - ``full_pending_writes``
     - the pending-write table of the memory port
     - ``top_review`` (``write_stream_with_dirty_victims``)
   * - ``full_mem_write_queue``
     - the write queue of the memory port
     - ``top_forwarding``
   * - ``full_wb_write_queue``
     - the write queue of the writeback buffer
     - ``top_review``, ``top_forwarding``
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
     - ``top_random_backpressure``
   * - ``full_pull_queue``
     - the pull queue of the response unit
     - ``top_random_backpressure``
   * - ``full_delete_queue``
     - the command queue of the deletion unit
     - ``top_review_deletion`` (``deletion_queue_full_during_initialization``)
   * - ``full_maint_queue``
     - the queue of suspect and uncorrectable-entry deletions in the maintenance unit
     - ``top_maint``, ``top_ecc``
   * - ``full_suspect_table``
     - the 16-entry suspect table
     - ``top_suspect`` (``suspect_table_overflow``)
   * - ``full_error_queue``
     - the error queue, seen as a dropped report
     - ``top_error_queue`` (``overflow_counted``)
   * - ``full_pool``
     - the sharer pool of a slice
     - ``top_pool`` (``pool_spent_during_upgrade``)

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
     - ``top_pool``, ``top_pool_random``
   * - ``pool_full_during_upgrade``
     - the slice's pool has no free entry while an upgrade waits for its acks
     - ``top_pool`` (``pool_spent_during_upgrade``)
   * - ``quota_spent_during_upgrade``
     - a partition with a nonzero quota has no pool credit while an upgrade waits for its acks
     - ``top_pool`` (``quota_spent_during_upgrade``)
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
     - ``top_delete_mission``, ``top_delete_protocol``
   * - ``delete_held_way_snoops_pending``
     - the same, while snoop acks are outstanding
     - ``top_delete_mission``
   * - ``dirty_hit_outside_mask``
     - a hit on a dirty line outside its partition's way mask
     - ``top_way_mask_shrink``
   * - ``dirty_victim_outside_mask``
     - a dirty victim taken outside its partition's way mask
     - ``top_way_mask_shrink``
   * - ``writeback_flood_no_reserve``
     - a WriteBack of a partition without reserved trackers is accepted while every tracker is taken
     - ``top_io_stash_flood``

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
     - ``top_reset_mid_traffic``, ``top_reset``
   * - ``reset_in_io_traffic``
     - reset during I/O traffic
     - ``top_io_reset``
   * - ``reset_in_memory_traffic``
     - reset with AXI bursts open
     - ``top_reset_mid_traffic``, ``top_reset``
   * - ``reset_during_init``
     - reset during the initialization sweep
     - ``top_reset`` (``reset_during_initialization``)
   * - ``core_access_first_cycle_after_reset``
     - a core request in the first open cycle after a reset in traffic
     - ``top_reset``, ``top_reset_mid_traffic``
   * - ``io_access_first_cycle_after_reset``
     - an I/O request in the first open cycle after a reset in traffic
     - ``top_io_reset``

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
   * - ``top_pool_random``
     - random sharing in four partitions with pool quotas of 1 to 4 entries and two-way masks, so lines fall back and pool entries are reused
     - 48 lines
   * - ``top_io_random``
     - random core traffic beside random I/O writes and reads with small stash quotas, a partial permission matrix and backpressure
     - 48 lines, 5,000 cycles
   * - ``top_suspect_window``
     - two corrected errors of one entry, then a third after the suspect table's window, which must not delete it
     - 2^20 + 2^16 idle cycles with the port monitors stopped
   * - ``top_targets``
     - the throughput, latency, bandwidth and fairness targets of the README
     - fairness over 20,000 cycles
   * - ``top_isolation``
     - the isolation target, a replayed trace alone and beside three streaming partitions
     - one trace, replayed twice
