Design review
=============

The plan of the cache was reviewed twice before design work, by readers who had only the requirements and the plan. Each row below is a fault that was shown with a concrete failing case, the fix that the design now carries, and the test or run that covers it. Where the covering test is not yet written or the part is not yet built, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A miss picks as victim a way whose line another core is about to receive (awaiting CompAck or pulled data). The victim's back-invalidation reaches that core before the data, and the fill then drops a line that the core holds.
     - data corruption
     - A tracker records line, set and way at S3. A way held by a tracker or by an operation in S4 or S5 is never a victim, and a hit on it sleeps behind the holder.
     - ``test_review.victim_in_use_comp_ack``, ``test_review.victim_in_use_pulled_data``; core unit test ``all_held``
   * - 2
     - A fill writes a way at S4 while a miss to the same set reads the set. The miss reaches S3 after the write has left the pipeline and allocates over the new line.
     - data corruption
     - The write bypass covers every write in the four cycles after an operation drove its read.
     - ``test_review.set_bypass_distances``; core unit test ``same_set`` (distances 1 to 6); pipeline model (``make model``)
   * - 3
     - A core silently writes a line that it owns. Another core's ReadShared hits and receives the stale array copy while SnpShared is still out.
     - data corruption
     - No data leaves for an owned line until the owner's ack. Dirty ack data goes to the requester and is written by a completion pass.
     - ``test_review.stale_data_from_owned_line``, ``test_opcodes.read_shared_hit_owner_dirty``, ``test_opcodes.read_unique_hit_owner_dirty``
   * - 4
     - Two cores share a line under a cluster bit. One upgrades and writes, a third reads so the line falls back to the cluster bit, and the second core's queued CleanUnique gets a dataless completion although it lost its copy.
     - data corruption
     - An upgrade gets a completion only when the directory names the requester exactly. Otherwise it is answered DataUnique.
     - ``test_review.upgrade_under_cluster_vector``; with the pool, ``test_pool.upgrade_race_quota_spent`` and ``test_pool.upgrade_race_quota_free``; an uncorrectable pool vector in the core unit test ``pool_errors``
   * - 5
     - Three writes to one line sleep behind the first and wake in the wrong order.
     - data corruption
     - Requests to one line are chained in admission order and wake in that order.
     - ``test_review.same_line_sleepers``
   * - 6
     - A stream of read hits keeps the data channel busy and a finished miss never sends its line.
     - hang of a partition
     - Hit data and miss lines alternate on the data channel when both wait.
     - ``test_review.miss_not_starved_by_hits``; response unit testbench
   * - 7
     - One partition fills all 64 ingress entries, or a core and an I/O request in one cycle overflow a buffer with 63 entries used.
     - starvation, lost request
     - Reserved and capped entries per partition, and ready bits computed after both channels' transfers.
     - ingress unit testbench; ``test_review.ingress_flood_beside_idle``
   * - 8
     - A partition with no reserved trackers floods denied stashes, fills the writeback buffer, and other partitions' operations replay without end.
     - starvation
     - An operation missing a resource sleeps until one frees. Four writeback entries are reserved for evictions and one for deletions.
     - writeback-class checks in the memory-port testbench; the stash flood test waits for the stash engine (not yet built)
   * - 9
     - A partition at its maximum takes an invalid way and exceeds the maximum, or a partition below its minimum cannot replace its own lines.
     - quota violation, unreplaceable lines
     - At the maximum only own lines are replaced. The minimum protects a partition only against others.
     - ``test_review.occupancy_at_maximum``, ``test_review.minimum_protects_against_others``
   * - 10
     - A deletion written during the initialization sweep is cleared by the sweep, and requests allocate the entry.
     - deleted entry allocated
     - Deletion commands are queued until the sweep ends, and the request ports open only after software sets the enable bit.
     - initialization unit testbench (queueing); ``test_review.deletion_list_during_initialization`` fails until line deletion is built
   * - 11
     - With a 256-bit data channel a read hit takes four cycles, and back-to-back hits miss the 14-cycle latency.
     - target miss
     - The core data channel carries a whole line per transfer.
     - ``test_targets.target_hit_rate_and_latency``
   * - 12
     - Fills and replays of three streaming partitions take every pipeline slot from a fourth partition.
     - target miss
     - Resource sleeps, and S0 alternates between new requests and tracker passes.
     - isolation test (waits for stashing)
   * - 13
     - Writeback entries held until the B response limit a write stream to 40% of the bus.
     - target miss
     - An entry frees after its last W beat, its address stays in a 48-entry pending-write table until B, and clean owned victims write nothing.
     - ``test_targets.target_miss_bandwidth``, ``test_review.write_stream_with_dirty_victims``; memory-port testbench
   * - 14
     - The 48-way pick and 64 address compares at S0 take about 2.8 ns of the 3.125 ns period.
     - timing
     - The compares move to S1 and their results are used at S3.
     - ``make synth`` timing report
   * - 15
     - Arrays over 4,096 bits were held to need single-port macros.
     - none (not adopted)
     - Not adopted. The platform has one-read one-write register-file macros, and the RAM wrapper tiles them with each tag way in its own column.
     - ``make synth`` with the macros as black boxes
   * - 16
     - A second ReadShared of one line waits for the first core's CompAck, so a contended hit takes longer than 14 cycles.
     - latency (not adopted)
     - Not adopted. The 14-cycle figure is for an uncontended hit, and serializing one line's requests until CompAck keeps snoops from overtaking data. The contended latency is measured and reported.
     - ``test_review2.contended_latency``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - No way may be allocated for a core's ReadUnique, so the line is returned with no_alloc. The core holds a modified line that no request can write back, because a WriteBack from a core the directory does not record is dropped.
     - data loss
     - A no_alloc ReadUnique or CleanUnique reserves a writeback entry, and the core returns the line with CompAckData, which the slice writes to memory.
     - ``test_review2.noalloc_unique_store``
   * - R2
     - Under a cluster vector, a core's queued WriteBack runs after two other cores took and downgraded the line. The cluster bit still covers the first core, so its stale data overwrites newer data.
     - data corruption
     - WriteBack data is accepted only when the entry holds an owner pointer that names the sender.
     - ``test_review2.stale_writeback_cluster``; core unit test ``stale_writeback``
   * - R3
     - An I/O write and a core WriteBack to one line both wait for pulled data. Each one's pass finds the other's tracker active and sleeps behind it.
     - hang
     - A tracker records its line at admission, and a request waits only for trackers on its line admitted before it.
     - ``test_review2.writeback_read_pull_order`` (core WriteBack and read); the I/O case waits for the I/O path
   * - R4
     - A request matches a tracker at S1, the tracker retires before S3, and the request links behind a tracker that will never wake it.
     - hang
     - Same-line order is set at admission, and a retirement or B response between S1 and S3 clears the operation's match.
     - ``test_review2.retire_during_lookup``; message and pipeline models (``make model``); assertion in the tracker that no request waits on a free tracker
   * - R5
     - A partition at its maximum whose way mask moved to empty ways can never allocate again, because its old lines outside the mask are protected by its minimum.
     - quota lock-up
     - A miss at the maximum with no own line inside the mask evicts one of the partition's own lines outside the mask in the background. The rule is in the specification.
     - not built yet (partition accounting)

Review of the changes
---------------------

The fixes above, and the ingress changes made while the fairness target was measured, changed the architecture, so they were reviewed again in the same way. The faults found are below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A WriteBack's pull reaches the core before the SnpInvalidate of a miss that chose the WriteBack's line as its victim. The core answers the snoop without data, the eviction writes nothing, and the WriteBack's data is then dropped because the line has left the slice.
     - data loss
     - A WriteBack makes a lookup pass before its pull, so its way is held and is never chosen as a victim, and the pull is sent only after every earlier request to the line has retired.
     - ``test_ordering.snoop_before_write_back``, ``test_review.victim_in_use_pulled_data``, ``test_review2.writeback_victim_race``
   * - C2
     - A request that waits behind a predecessor on its line, or for pulled data, has recorded no way, so its line could be chosen as a victim.
     - data loss
     - As C1: a way counts as held from the lookup pass of the request until its tracker retires.
     - ``test_review.victim_in_use_comp_ack``, ``test_random.random_set_conflicts``
   * - C3
     - The predecessor of a newly admitted request retires in the cycle of the link compare and its tracker is reused at once for the same line, so the two requests wait on each other.
     - hang
     - A tracker that retires in the compare cycle is never taken as a predecessor.
     - assertion in the tracker; hot-line random tests
   * - C4
     - A partition that keeps its ingress entries full with core requests never has two entries free, so its I/O requests never enter.
     - starvation
     - Not fixed yet, because the I/O path is not built. The I/O port of a partition must take turns with its core port when one entry is free.
     - not built yet
   * - C5
     - With one valid and a ready bit per partition, a sender that may not withdraw a request blocks every partition behind one whose ready is low.
     - hang across partitions
     - The specification lets the sender of the request channels replace or withdraw a request while its partition's ready bit is low.
     - ``test_review.ingress_flood_beside_idle``
   * - C6
     - A partition whose reads are all served no_alloc can hold every writeback entry outside the eviction reserve, so other partitions' no_alloc writes wait.
     - starvation
     - The no-allocate unique reads of one partition hold at most four writeback entries of a slice. A further one sleeps until an entry of its partition frees, with no message at the ports.
     - ``test_review2.noalloc_unique_bound`` (``top_review2_wb_bound``), assertion in ``kls_wb_bound``
   * - C7
     - Reads served no_alloc are counted neither as hits nor as misses, so the hit rate reads too high under load.
     - wrong counts
     - A read served without allocation reports an EvNoAlloc with the requester's partition, which counts it in ``MISSES``.
     - ``test_review2.noalloc_read_counted``, and the reference model's check of an EvNoAlloc for every ``no_alloc`` response
   * - C8
     - A core answers a no_alloc unique response with a plain CompAck, and the tracker waits for data for ever.
     - hang on malformed input
     - A CompAck of the wrong kind ends the transaction and is logged.
     - ``test_review2.malformed_compack``; core unit test ``bad_compack``
   * - C9
     - The ingress rules changed for fairness (a dynamic threshold on shared entries, turns carried while a partition has no tracker, and the I/O port opening only when two entries fit) were stated only in the register map.
     - specification gap
     - The rules are now in the interface specification, in one wording.
     - ingress unit testbench; ``test_targets.target_fairness``

Review of the timing and forwarding changes
-------------------------------------------

The pipeline was changed to meet the clock (registered occupancy-limit flags read at S3, compares moved into S2, the writeback reservation registered into S4), and reads now take a line from its writeback entry. Both changes were reviewed in the same way. The reviewer also ran the old and the new partition and writeback-buffer logic in lockstep on random traffic, with way-mask and occupancy-limit changes in mid-traffic, and found no difference in 1.2 million cycles.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A read takes line L from its writeback entry and allocates it. The entry sends its last W beat and frees, and the write waits for its B response. A second core's ReadShared of L hits, but it sleeps on the pending write until B arrives, although it needs no memory.
     - latency
     - Only a miss that reads memory waits for a pending write of its line. A later write of the line is still issued only after that B.
     - ``test_forwarding.hit_on_forwarded_line_waiting_for_b``
   * - T2
     - A dirty line is evicted while AWREADY is held, and a read takes it from the entry. The fill reports the line clean while memory still holds the old value, which contradicts the event port's definition of ``line_dirty``.
     - specification gap
     - ``line_dirty`` is defined against the memory writes that the slice has already queued for the line.
     - interface specification, Event port; ``test_forwarding`` cases

Review of the sharer pool
-------------------------

The sharer pool changed the directory, the admission path and the tag pipeline, so its wiring was reviewed in the same way. No fault in the pool's behaviour was found. The rows below are the gaps between the specification and the design that the review showed, each closed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - An Evict frees the last pool entry of a partition at S3. A ReadShared admitted in the next cycle gets no credit, although the specification counted the freed entry from the cycle after the commit.
     - specification gap
     - The specification counts freed entries and returned credits from the second cycle after the commit, which keeps the credit arithmetic off S3.
     - interface specification, Directory; no test yet checks the cycle
   * - P2
     - Software lowers a partition's pool quota to 0. A ReadShared admitted one or two cycles later still gets a credit and takes an entry, so the partition holds one entry more than its new quota.
     - quota violation (transient)
     - The specification states that a lowered quota stops new credits from the second cycle after the write, and that entries and credits already held stay until freed or returned.
     - interface specification, Registers; ``test_pool.quota_lowered``, ``test_pool.quota_lowered_in_random_traffic``
   * - P3
     - A pool error and an ingress error are reported in the same cycle. The specification listed the queue order for seven sources and left the pool out.
     - specification gap
     - The pool is the eighth and last source of the error queue.
     - interface specification, Errors
   * - P4
     - A tag entry under a pool pointer gets an uncorrectable error. Its pool entry is never freed and counts against the partition's quota until reset.
     - specification gap
     - Stated in the specification and the register map. Freeing the entry needs the deletion of the tag entry, which is not built yet.
     - none yet
