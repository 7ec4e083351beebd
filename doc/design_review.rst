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
     - writeback-class checks in the memory-port testbench; ``test_io.stash_flood_beside_hits`` (``top_io_stash_flood``), which bounds the other partitions' waits at 3,000 cycles
   * - 9
     - A partition at its maximum takes an invalid way and exceeds the maximum, or a partition below its minimum cannot replace its own lines.
     - quota violation, unreplaceable lines
     - At the maximum only own lines are replaced. The minimum protects a partition only against others.
     - ``test_review.occupancy_at_maximum``, ``test_review.minimum_protects_against_others``
   * - 10
     - A deletion written during the initialization sweep is cleared by the sweep, and requests allocate the entry.
     - deleted entry allocated
     - Deletion commands are queued until the sweep ends, and the request ports open only after software sets the enable bit.
     - initialization unit testbench (queueing); ``test_review.deletion_list_during_initialization`` (``top_review_deletion``)
   * - 11
     - With a 256-bit data channel a read hit takes four cycles, and back-to-back hits miss the 14-cycle latency.
     - target miss
     - The core data channel carries a whole line per transfer.
     - ``test_targets.target_hit_rate_and_latency``
   * - 12
     - Fills and replays of three streaming partitions take every pipeline slot from a fourth partition.
     - target miss
     - Resource sleeps, and the tracker shares the pipeline among the partitions by their weights, with new core requests and the other passes, I/O requests included, alternating within the group of partitions it picks from. The partition's contract reserves a tracker and a buffer entry for each request it keeps in flight in a slice, and the maxima of the other partitions leave that reserve free.
     - ``test_isolation_full_rate`` (``top_isolation_full_rate``), ``test_isolation`` (``top_isolation``)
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
     - ``test_deletion.background_eviction_at_maximum`` (``top_background_evict``) and ``test_maint.evict_at_maximum``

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
     - unit testbench of the ingress (``front_ingress``); the I/O tests of ``top_io_random`` run beside full core traffic
   * - C5
     - With one valid and a ready bit per partition, a sender that may not withdraw a request blocks every partition behind one whose ready is low.
     - hang across partitions
     - The specification lets the sender of the request channels replace or withdraw a request while its partition's ready bit is low.
     - ``test_review.ingress_flood_beside_idle``
   * - C6
     - A partition whose reads are all served no_alloc can hold every writeback entry outside the eviction reserve, so other partitions' no_alloc writes wait.
     - starvation
     - The no-allocate unique reads of one partition hold at most four writeback entries of a slice, and those of all partitions at most seven. A further one sleeps until such an entry frees, with no message at the ports.
     - ``test_review2.noalloc_unique_bound`` (``top_review2_wb_bound``), unit test ``core_wb_bound``, assertion in ``kls_wb_bound``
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
     - interface specification, Directory; the ``credit timing`` phase of the pool unit testbench (``dir_pool``, ``dir_pool_full``), for a freed entry and a returned credit at the quota and at a full pool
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

Review of stashing and deletion
-------------------------------

The I/O channels, stashing, line deletion and restore, the suspect table, poison and the maintenance responses were specified before their design, so they were reviewed in the same way, from the requirements, the interface specification, the register map and the architecture document alone. The cases were worked by hand, and nothing was simulated. Stash quota 0, a permission row of zero, a target partition without ways, a stash meeting a WriteBack or an upgrade, an I/O read meeting an upgrade, a restore behind a deletion of the same entry and a suspect deletion of an entry that a command deletes too all came out as the specification intends. The rows below are the faults found. Every fix that names the interface specification is now a rule there, as proposed, except S4, where an uncorrectable entry is not deleted in the pass that finds it but by a deletion queued for the maintenance tracker, and S16, where the report is the error code 15 with its set and way in the error log and no separate count. S8 is a change of the suspect table alone.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Partition *t* has stash quota 1, and two permitted IoWrites of different lines in set X are decided one cycle apart. The first chooses the invalid way 2 at S3, but the entry shows no stashed line until its fill pass. The second counts no stashed line of *t* in set X and allocates way 3. Both fills write stashed lines, so the set holds two. An in-place stash that waits for its snoop acks races in the same way.
     - quota violation
     - Add to the interface specification that a stash counts against the quota of its set from its allocation decision, as occupancy does. The trackers record the set and target of a stash at S3, and the S1 compare adds the active stash allocations of that set and target to the count.
     - reference model rule in ``top_io_random`` and ``top_io_stash`` (the model counts a stash from its allocation decision); no directed race test
   * - S2
     - Partition *p* at its maximum misses in set X, and the maintenance tracker starts the background eviction of *p*'s line V in way 5, which core 1 owns. While the SnpInvalidate is out, core 2 sends ReadShared for V. Only the victim of a miss makes a request wait, so the read hits way 5, snoops core 1 and receives DataShared. The eviction then invalidates the entry, and core 2 holds V with no directory state, so a later write of V never snoops it.
     - data corruption
     - Add to the interface specification that a request that finds the line of a background eviction waits until the eviction is done and then misses, as for the victim of a miss. The eviction waits for the requests to its line admitted before it started.
     - ``test_review3.read_during_background_eviction`` (``top_review3_rows``)
   * - S3
     - A deletion of set X, way 3, which holds line L, sets its map bit while core 1's ReadShared of L waits for its CompAck. Core 2's ReadShared of L is admitted next. When it finds L in way 3 it waits for the deletion, and the deletion waits until no request to L is active, so neither moves. If the rule's "after that" is read as the end of the wait instead, requests that arrive meanwhile still take effect, a hot line keeps one active at all times and the deletion never runs. Every later command and suspect deletion queues behind it.
     - hang
     - Add to the interface specification that the deletion takes a place in the admission order of its line. When it reads the entry after setting the bit, it links behind the requests to that line admitted before, and requests admitted later wait behind it and then miss.
     - ``test_deletion.deletion_waits_for_holder`` (``top_delete_protocol``)
   * - S4
     - Core 2's ReadUnique of L, which core 1 holds modified in way W, sends SnpInvalidate. A double-bit upset then hits the tag of W, and a miss of another line in the set finds it uncorrectable, so W is deleted at once. Core 1 acks with its data, and core 2's completion pass finds no entry. If it sends DataUnique, core 2 owns a line that the slice does not hold, and its later WriteBack is dropped as not present. The tracker still held the address and directory state that the rule calls lost. The deletion at once also bypasses the maintenance tracker, although only a command or the suspect table deletes, and adds a second tag change to the miss's own commit.
     - data loss
     - Add to the interface specification that only an uncorrectable entry that no tracker holds is deleted at once. An entry that a tracker holds, as its line or its victim, is rewritten from that tracker's record by its next pass and then deleted by a queued deletion with writeback and back-invalidation. The specification should also say when each of these reports EvDeleted.
     - ``test_deletion.uncorrectable_tag`` (``top_ecc``) for an entry that no request holds; ``test_review3.held_entry_turns_uncorrectable`` (``top_review3_held_fatal``) for a ReadUnique that holds it; ``test_review3.entry_turns_uncorrectable_before_compack`` (``top_review3_held_compack``) for a ReadUnique that only waits for its CompAck
   * - S5
     - Way 3 of a busy set X has a stuck tag bit. Every pass over set X reports ErrTagCorrected for way 3 and writes it back in vain, so the suspect table deletes it after three passes. Nothing exempts the tag of a deleted way, which is still read and checked with its set, so the reports go on. The table takes (X, 3) again and asks for its deletion every three passes, the maintenance tracker stays busy deleting a deleted entry, and the reports fill the error queue, which then drops other units' reports. A stuck double-bit error does the same with ErrTagFatal and an EvDeleted per pass.
     - lost reports, maintenance starvation
     - Add to the interface specification that the check result of a deleted way's tag entry is neither reported nor written back, and it does not reach the suspect table.
     - ``test_review3.deleted_ways_report_nothing`` (``top_review3_rows``)
   * - S6
     - One upset flips a bit of the tag of way 3 in set X, and hits to other lines of set X enter S0 in five consecutive cycles. The first corrects the row and writes it back at S4, but the other four read the array before that write and find the same error at S2. If each reports it, as the rule that every corrected error is reported and recorded says, the suspect table counts three errors within a few cycles and deletes a good entry after one transient upset.
     - spurious deletion
     - Add to the interface specification that an upset is reported once. An operation that receives the row of an earlier operation's write-back through the bypass or the S3 compare drops its own report of that row.
     - ``test_review3.upset_reported_once`` (``top_review3_rows``)
   * - S7
     - A corrected data word leaves S5 in the cycle in which another operation finds a corrected tag error at S2. The suspect table takes one report per cycle, so one error is never counted, although every corrected error must be recorded. ErrSuspectFull has no place in the stated order of the reports of one cycle, and it is not said whether a corrected error whose report the full error queue drops still reaches the table.
     - missed deletion, ambiguity
     - Feed the table from the units ahead of the error queue, with one input per source or a short queue, and count a report that the error queue drops. The interface specification must place the suspect table as the ninth and last source of the error queue, with ErrSuspectFull carrying the set and way of the dropped error.
     - ``test_deletion.suspect_pool_error_names_tag_way`` (``top_suspect``). The table now takes the corrected tag, data and pool reports ahead of the error queue, up to three in a cycle, and the unit testbench (``front_suspect``) checks reports of one cycle on one entry and several drops in one cycle. ``test_review3.suspect_counts_dropped_report`` (``top_review3_errors``) fills the error queue while an entry takes its second and third corrected errors
   * - S8
     - The plan keeps a five-bit tick per suspect entry and expires the entry when the current tick is more than 16 ticks past it. An entry takes one error at cycle 0 and no more. At cycle 2\ :sup:`21` the five-bit difference is 0 again, so unless the entry was freed when it expired it is live again with a count of 1, and two more errors delete the entry.
     - spurious deletion
     - Clear an entry in the cycle in which it expires, from a compare of every entry in every cycle. No change to the interface specification. The suspect table was found to do this already: every entry's age is compared in every cycle, and an entry is freed in the cycle after its age passes 16 ticks.
     - ``front_suspect`` (both ends of the window); past 2\ :sup:`21` cycles to be written
   * - S9
     - An IoWrite on tracker 5 stashes line L for core 1 and sends IoRspComp before its StashHint, which the specification allows. If the tracker retires then, core 1's ReadShared of L can be answered before the StashHint leaves, so core 1 receives a snoop between its data and its CompAck, which the ordering rules exclude. A design that frees the ack state at retirement can also count the StashHint's AckNoData as core 1's ack of a new snoop from the reused tracker 5.
     - ordering violation, ambiguity
     - Add to the interface specification that an IoWrite that sends a StashHint retires only after the ack of the hint. The IoRspComp may still go first.
     - ``test_io.stash_hint_target`` (``top_io_stash``)
   * - S10
     - Partition *p* has ``PART_ENTRIES.MAX`` 32 and its cores always offer requests. Each admission frees one entry, which the core port takes in the cycle in which it becomes available, so *p* never has two entries free and its I/O port never opens. Its I/O requests, stashes on its behalf included, wait for ever. This is row C4, which the new I/O text leaves open.
     - starvation
     - Add to the interface specification that when exactly one entry fits, the slice opens the core port and the I/O port of the partition in alternate cycles.
     - unit testbench of the ingress (``front_ingress``)
   * - S11
     - Of the 16 writeback entries, four are kept for evictions and one for deletions, so I/O memory writes and no-allocate unique reads share 11. A no-allocate unique read holds its entry from its lookup until its CompAckData is written, about 170 cycles. Three partitions with empty way masks hold four each, which is 12, so every I/O memory write and no-allocate unique read of the other partitions waits about 170 cycles for an entry. This holds in both builds, so the bound per partition does not close row C6.
     - starvation across partitions
     - In the interface specification, bound the no-allocate unique reads of all partitions together as well, for example to seven entries, so that four stay for I/O memory writes.
     - ``test_review2.noalloc_unique_bound`` (``top_review2_wb_bound``), unit test ``core_wb_bound``
   * - S12
     - The sender of an IoWrite sends beats 0, 1, 1 and 3, the last with ``last`` set. Nothing states whether the slice decides the write at ``last`` or waits for beat 2. If it waits, the write never completes, its line stays locked, and every later request to the line holds a tracker until none is left, although malformed input must never hang the slice.
     - hang on malformed input
     - Add to the interface specification that the write is decided at the fourth beat received for the tracker. A beat whose index or ``last`` bit does not match its position is written at its position and poisoned, and the mismatch is logged as ``ErrBadWriteData``.
     - ``test_io.malformed_io_input`` (``top_io_read``), unit test ``chan_io_wdata``
   * - S13
     - A denied stash with beat 2 poisoned is written to memory with WUSER set. A later ReadShared misses and reads the line from memory. The R channel has no user bit, so beat 2 returns with RRESP OKAY and reaches the core unpoisoned. The specification does not say what the memory returns for a beat written with WUSER set, so the memory model and the tests will differ.
     - data corruption (poison lost)
     - State in the interface specification what the memory must return, for example RRESP SLVERR for a beat written with WUSER set, or add a user bit to ``axi_r_t``. The testbench memory must follow it.
     - ``test_deletion.poison_in_slice_and_memory`` (``top_ecc``); the testbench memory answers SLVERR for beats written with WUSER set
   * - S14
     - Way 4 of set X is deleted at once after ErrTagFatal, and software then restores (X, 4). The specification says that an uncorrectable entry is not used again until reset, and also that a restored entry, which is invalid, can be allocated from the next request on. Its check bits are still bad, so unless the restore rewrites the entry, the next pass over set X reports ErrTagFatal and deletes it again.
     - ambiguity
     - Choose one rule in the interface specification. Either a restore writes the tag entry invalid with good check bits, while the lost line's occupancy and pool entry stay counted until reset, or a restore of an uncorrectable entry is answered ``NOT_SERVED``.
     - ``test_deletion.restore_deleted_entry`` (``top_delete_restore``)
   * - S15
     - In the small build, software writes ``MAINT_CMD`` with ``WAY`` 9 and ``OP`` 0. The register map gives no case in which a command is answered ``NOT_SERVED``, so one design answers it and another uses the low three bits and deletes way 1.
     - ambiguity, wrong entry deleted
     - List in the register map the cases answered ``NOT_SERVED``, a way at or above the ways of the build among them.
     - unit test ``front_maint``
   * - S16
     - The suspect table deletes (X, 6) after three corrected errors. Its entry is freed at the request, the EvDeleted appears only on the event port, and no register, log or interrupt records it. Software cannot add the entry to its deletion list, so after the next reset the entry is allocated again until it shows three more errors, and a row rebuilt after an ErrMapFatal in set X loses it.
     - lost report
     - Report a suspect deletion to software, in the interface specification and the register map, for example as error code 15, which sets ``IRQ_STATUS`` and the error log, with a per-slice count and the set and way of the last one.
     - ``test_deletion.suspect_three_errors_within_window`` (``top_suspect``), ``test_maint.suspect_deletes_third_error`` (``top_maint``)
   * - S17
     - Software follows the typical start of the register map with six deletions for slice 0. The fifth command written during the sweep gets ``PSLVERR``, because no command is answered before the sweep ends. With four, software can still set ``CTRL.ENABLE`` as soon as ``INIT_DONE`` rises while the queued deletions run, and a miss can allocate a listed entry before its bit is set.
     - defective entry allocated
     - Change the typical start in the register map so that software writes the deletion list, reads the ``DONE`` response of every deletion after the sweep, and only then sets ``CTRL.ENABLE``.
     - register map, Initialization
   * - S18
     - Partition *p* has ways 0 to 3 of every set to itself and ``PART_LINES.MAX`` 512. It fills sets 0 to 127 and then works in sets 512 to 1023. At its maximum it may replace only its own lines, none are in those sets, and no other partition may replace *p*'s lines in ways 0 to 3, so every miss of *p* is served no_alloc until it returns to sets 0 to 127. The background eviction takes only own lines of the same set, so a way-mask change that leaves *p*'s old lines in other sets locks *p* out in the same way.
     - allocation lock-up
     - Either the background eviction also evicts *p*'s lines in other sets, with the maintenance tracker walking the sets one per pass from a pointer per partition, or the interface specification states that a partition at its maximum allocates only in sets that hold its lines, so that ``MAX`` below the capacity of its mask can lock it out.
     - interface specification, Allocation (limit stated); no test
   * - S19
     - A stash into an invalid way needs no snoop and has its data, so a design can write the stashed line in the commit that allocates the way, which the one or two passes per stash of the plan allow. That EvCommit has ``alloc`` set, and ``STASHES`` counts only I/O writes with ``alloc`` clear, so the stash is not counted.
     - wrong count
     - State in the interface specification that an allocating stash always writes its line in a separate fill pass, or ``STASHES`` counts each IoWrite once, in the commit that writes its data, whatever ``alloc`` shows.
     - ``test_io.stash_hit_in_place`` and the stash cases of ``top_io_stash`` (the model requires ``alloc`` clear on the fill)

Review of the data buffer
-------------------------

The move of the line buffers and the writeback data into one data buffer in macros was reviewed by one reader who had only the requirements and the plan. The rows keep the numbers of that review. The unit ``kls_data_buf`` is built to these fixes and tested on its own. The slice keeps the writeback entries' data in it, and the trackers' line buffers are still flip-flops, so the top-level tests named below run on that mix and check the same cases there.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - A miss takes writeback entry E for dirty victim V. V's S5 line waits in one queue while the owner's dirty ack data arrives in another, the ack line lands first and V's stale line lands on top of it, so E writes stale data to memory. A memory write that starts when the last ack is counted can also read the slot in the cycle in which the ack line is written and get the old data.
     - data corruption
     - S5 lines and ack lines share one ordered line queue, with the S5 line first within a cycle, and each bank writes the queue's lines in queue order. A writeback entry is committed, and its slot read, only when no write into its slot is on its way (``slot_busy_o``).
     - ``test_dbuf.dirty_ack_behind_full_line_queue`` (``top_dbuf_dirty_ack``), ``test_dbuf.streams_with_victims_flood_and_acks`` (``top_dbuf_mixed``); unit testbench ``mem_data_buf`` (line queue order, slots complete only when every write has landed)
   * - 18
     - A read forwards from E, E's last W beat leaves and E frees, a miss takes E for victim Y, and the forward read, delayed behind other reads, copies Y's line for address X.
     - data corruption
     - Every copy between slots is made by the pass that owns it: the pass reads the source slot at S3, before the entry can be taken again, and sends the line to the destination through the line queue. A forwarding miss therefore reads the entry at S3 and sends the line at S5.
     - ``test_dbuf.forward_at_last_write_beat`` (``top_dbuf_forward``); ``top_forwarding``, ``top_forwarding_entry`` and core unit test ``forward`` (forwarding in general)
   * - 19
     - With victims writing all four banks in one cycle at top priority and whole-line reads excluding beat reads, streaming misses with dirty victims pass four beats in five or six cycles, 67 to 80% of the AXI read rate.
     - target miss
     - Line writes complete bank by bank, AXI read and I/O write beats queue two deep per bank, only the S3 read takes all four banks at once, and each bank reader reads any unread beat of its line in any free bank, so it catches up after a cycle lost to an S3 read.
     - ``test_review.write_stream_with_dirty_victims`` (``top_review``, streaming misses with dirty victims, at least 90%); ``test_targets.target_dirty_victim_bandwidth`` and ``test_targets.target_owned_victim_bandwidth`` (``top_targets_victims``), ``test_targets.target_write_back_flood_bandwidth`` (``top_targets_flood``)
   * - 20
     - The reader held that the array has no place for the poison bit, so a poisoned memory beat would be filled with good check bits.
     - data corruption (as reported)
     - Not a fault of the design. The line's poison bits are kept in its tag entry, and a fill or completion pass writes the poison bits stored with the buffered beats into the tag at S3, adding at S4 any beat that the buffer found uncorrectable.
     - ``test_dbuf.poisoned_memory_beat_stays_poisoned`` (``top_dbuf_poison_fill``)
   * - 21
     - An I/O write's beats are in tracker T's slot, the stash is denied and takes writeback entry E, and no path copies T's slot into E's, so memory receives E's previous line.
     - data corruption
     - The copy is a pass of its own that reads T's slot at S3 and sends the line to E's slot through the line queue, as for every move between slots. The tracker commits E only after that line has reached the banks.
     - ``test_dbuf.stash_lines_reach_memory`` (``top_dbuf_stash_memory``); ``top_io_stash`` (denied stashes in general)

Buffer read timing, deletion requests and the idle boost
--------------------------------------------------------

The move of the buffer read to S2, deletion requests that are never dropped and the idle partition's boost were reviewed by one reader who had only the requirements and the plan. The rows keep the numbers of that review.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - An earlier plan let a pass that finds an uncorrectable tag sleep on a full maintenance queue. A deletion on the maintenance tracker waits for miss M, which holds way 3 of set 17, and M's fill finds way 6 of the set uncorrectable while the queue is full of requests for that entry, so M waits for the queue that only the deletion drains. Freed queue entries also woke sleepers that no longer needed them, and the others never woke.
     - hang
     - The pass that finds an uncorrectable tag isolates the entry at its own S4: it sets the map bit, and when no tracker holds the way it also invalidates the tag and reports the deletion. A held entry is deleted from its holder's record after the holder retires, from a pending bit per tracker. No pass waits on the maintenance queue, and register commands and suspect-table deletions stay with their source until the queue takes them.
     - ``test_deletion_queue.fill_finds_fatal_way_behind_waiting_deletion`` (``top_delete_fill_fatal``), ``test_full_queues.uncorrectable_entries_behind_busy_deletion`` (``top_full_maint_queue``), ``test_deletion.fatal_tags_in_many_sets`` (``top_ecc_many_sets``)
   * - 23
     - A read finds line X in writeback entry E, and the copy out of E is made by a later pass that recorded E at the lookup. E frees after its last W beat, a miss takes it for victim Z, and the copy reads Z's line as X. A pass that is replayed and keeps the entry it recorded before the replay does the same.
     - data corruption
     - The lookup pass reads the entry that its S1 compare found at S2 and copies the line into its own slot through the line queue. A replayed pass compares again and never reads an entry recorded before the replay.
     - ``test_dbuf_review.forward_replayed_at_last_write_beat`` (``top_dbuf_review_forward``). The test crowds the line queue with victim and I/O read lines around the lookup, but a replay is not visible at the ports, so it cannot show that the lookup was replayed.
   * - 24
     - The reader held that pulled core lines carry no poison, so a WriteBack of a line with a poisoned beat either loses the mark or keeps a stale one.
     - data corruption (as reported)
     - Not a fault of the design. The core write-data channel carries a poison bit per beat, and a write of the whole line replaces the poison bits of the tag entry with those of its data.
     - ``test_dbuf_review.poisoned_line_written_back`` (``top_dbuf_review_poison_wb``)
   * - 25
     - The beats of a stash land in tracker T's slot first. The owner's older dirty ack data arrives later through the line queue and lands on top of them, and the stash writes the owner's stale line.
     - data corruption
     - A request that writes a whole line (an I/O write or a stash, permitted or not) drops the dirty data of its own snoop acks and never writes it into a slot.
     - ``test_dbuf_review.stash_over_late_dirty_ack`` (``top_dbuf_review_stash_ack``); ``test_io.stash_over_dirty_owned_line`` (``top_io_stash``)
   * - 26
     - Partition 0 is backlogged at weight 8 and fifteen partitions at weight 1 each send one request every 17 cycles. Each request finds its queue idle and is boosted, so partition 0 receives 2 grants in 17 against its share of 8 in 23.
     - fairness (full build)
     - Every boosted grant is charged to the deficit, and a partition in debt takes no boost. The first request of an idle partition in debt is boosted only after 8 cycles, so the next paced request finds its queue busy and waits for its turn in the round. The deficit never falls below -1.
     - Unit testbench ``front_wdrr_share`` and ``front_wdrr_share_verilator`` (that traffic on the full build, each share within 3% of its weighted max-min share); formal jobs ``wdrr`` and ``wdrr_reach`` (an idle partition's first grant within 11 cycles at any weights, small build); ``test_targets.target_idle_partition_grant`` (``top_targets``)
   * - 27
     - Back-to-back passes read a set in the four cycles before the first pass's corrected tag write lands, and each reports the error, so one upset can reach the suspect table's count of three.
     - minor
     - A tag error is reported only by a pass whose entry the bypass does not replace.
     - ``test_deletion_queue.upset_read_on_four_consecutive_cycles`` (``top_upset_four_hits``)
   * - 28
     - The third correctable error on an entry comes late in the window while the maintenance queue is busy, and the entry is judged expired and replaced, so its deletion is lost.
     - minor
     - A suspect entry with a deletion pending never expires.
     - ``test_deletion_queue.third_error_late_in_window_behind_busy_tracker`` (``top_suspect_late_third``); unit testbench ``front_suspect`` (a deletion requested in the last cycle of the window)

The slice does not use the data buffer yet, so the tests of rows 23 to 25 run on its flop line buffers and writeback data.
