Protocol models
===============

The directory, back-invalidation and deletion protocol of one slice is checked with two Murphi models before and beside the RTL. The message model, ``model/kls_msg.m``, follows every message between three cores and the slice, with each pass of the tag pipeline taken as one step. The pipeline model, ``model/kls_pipe.m``, steps the six stages S0 to S5 cycle by cycle with the tag, directory, tracker, pool, writeback and pending-write tables, and with only the bypass and the sleeps that the architecture states. Rumur explores every reachable state of each model and checks the properties below in each one.

Running the models
------------------

``make model`` runs the four configurations below. For each one it writes the configured model into ``build/model/``, generates a verifier with rumur (Debian package ``rumur``), compiles it with ``cc -O2 -mcx16``, runs it and prints the state count and the run time. The target fails when rumur reports an error, a violated property, a deadlock or a scenario that was never reached, or when a run has no result after ``MODEL_TIMEOUT`` seconds (1800 by default). ``make model-msg_delete`` and the like run one configuration. The full output of a run is in ``build/model/<run>.log``, with a counterexample trace when there is one.

.. list-table::
   :header-rows: 1
   :widths: 14 14 10 14 12 12 12 12

   * - Run
     - Model
     - Ways
     - Deletion
     - Pool
     - Pool errors
     - In flight
     - Requests
   * - ``msg_delete``
     - message
     - 2
     - way 1, once
     - 1 entry
     - no
     - 2
     - 5
   * - ``msg_evict``
     - message
     - 1
     - no
     - 1 entry
     - yes
     - 3
     - 6
   * - ``msg_cluster``
     - message
     - 1
     - no
     - quota 0
     - no
     - 3
     - 6
   * - ``pipe``
     - pipeline
     - 2
     - way 1, once
     - 1 entry
     - no
     - 2
     - 3

Every run has one set and two line addresses, so with one usable way the two lines evict each other. "In flight" is the number of requests that may be outstanding at once over all cores, and "Requests" is the number of requests that the cores may send in one run. The deletion command arrives at any point of a run. The runs differ only in constants, which ``model/model.mk`` replaces in a copy of the model file.

Properties
----------

Both models check the same properties in every state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - How it is checked
   * - Single owner
     - At most one core may write a line, and no other core may read it meanwhile. An owner pointer means that no other core holds the line.
   * - Superset directory
     - Every core that holds a line is covered by the line's tag entry: the owner pointer, its bit in the pool vector (every core when the vector has an uncorrectable error) or its cluster bit.
   * - Latest data
     - Every data item carries a flag that is true while it holds the latest write of its line. A core's write clears the flag of every other copy: in the other caches, the array, the line and writeback buffers, memory and every message in flight. Every data response must carry a set flag, and so must every private copy, every array line without holders and the memory copy of a line that is in no cache.
   * - Same-line order
     - At admission a request records the requests already active on its line. When it takes effect (its first pass that does not sleep), each of them must have taken effect.
   * - No deleted entry allocated
     - After the deletion, the deleted way is invalid and held by no tracker. The pipeline model also stops with an error when an allocation at S3 picks a way whose deletion bit is set, counting the write of the operation in S4.
   * - Expected messages
     - Every message that the receiving state does not expect stops the run with an error, for example a completion of an upgrade that reaches a core without a copy, or an ack that no snoop asked for.
   * - No deadlock
     - Rumur reports a state in which no rule changes the state. Because the request budget ends every run, a drained slice with the budget spent toggles a flag, and any other state without progress is a deadlock.

Each run also lists scenarios (rumur ``cover`` properties) that it must reach, such as a victim back-invalidation in flight, a deletion that waits for a holder, a line held by a core under ``no_alloc``, a line under the pool vector and under the cluster vector, and, in the pipeline model, a lookup that merges the oldest bypassed write. A scenario that a configuration leaves out (for example a bad pool vector where pool errors are off) is written so that it counts as reached there.

Message model
-------------

Cores 0 and 1 form one cluster and core 2 sits in another, so the cluster vector is a real superset. Each core keeps a state per line (I, S, E, M) and one outstanding request. It sends ReadShared or ReadUnique from I, CleanUnique or Evict from S, Evict from E and WriteBack from M, and it may write an E or M line at any time. The ring is four channels per core: requests, responses (data responses, completions and pulls), snoops, and acks (snoop acks, CompAck, CompAckData and write data). Each channel keeps its order, and channels are served in any order.

The slice has two request trackers, a maintenance tracker for the deletion, a one-entry pool, one writeback entry for evictions and one for the deletion. A request is admitted into a free tracker, records its line and links behind the youngest active tracker on that line, and makes no pass until that tracker retires. A read that hits answers at once, or snoops the owner or the other holders first and answers after all acks. A miss picks a way that is neither deleted, held by a tracker, nor the line of an active request. It snoops the victim's holders, writes a dirty or owned victim back, and fills. A miss without such a way is answered with ``no_alloc``. A WriteBack makes a lookup pass that holds its way, then pulls the data, and writes it only when the owner pointer names the sender. The deletion sets the deletion bit, waits until no tracker holds the way and no request to its line is active, back-invalidates the holders, writes dirty data back and invalidates the tag. A ReadShared holds a pool credit from admission and returns it at its lookup unless it snoops an owner. A line that becomes shared takes the pool entry with the credit, and otherwise falls back to the cluster vector.

The message model leaves out the following:

* I/O requests, stashing and StashHint.
* Partitions, way masks, occupancy limits and the replacement order. Every request belongs to one partition, and a victim is any eligible way.
* Pipeline timing. A pass is one step, and its hazards are checked against the tracker table as it stands.
* The memory port. A memory write takes effect when the writeback entry is filled, so the pending-write table is left to the pipeline model.
* Error injection other than an uncorrectable pool vector, which only ``msg_evict`` injects, at any time while the entry is in use. Poison is not modelled.
* More than one outstanding request per core, more than two or three requests at once, and more than five or six requests per run.

Pipeline model
--------------

Each clock step does the work of one cycle in a fixed order. Everything that a stage reads is taken from the state at the start of the cycle, and every write takes effect at its end.

* S0 picks an operation. Newly admitted requests and other tracker passes alternate when both wait, and each class goes oldest first. The operation takes a copy of the set's tag and directory entries, the deletion-map row and the pool entry as they stand before the S4 write of the same cycle.
* S1 compares the operation's line with every tracker's victim line and with the writeback entries and the pending-write table.
* S3 merges the writes of the operations in S4 and S5 and of the two that just left into its copy, which is the four-cycle bypass. It then sleeps behind a victim, a memory write or the holder of its hit way, or commits. A commit writes the tracker's line, way and victim at once, so that the S1 compares of later operations see them.
* S4 writes whole rows of the tag, deletion-map and pool arrays, accesses the data array once, and issues the memory read.
* S5 sends responses, snoops and pulls, and retires a WriteBack, an Evict or the deletion.

A retirement or a B response clears the match of every operation between S1 and S3 against that tracker or line, and a retirement at S5 also counts for the S3 decision of the same cycle. A sleeper on a tracker wakes when it retires, a sleeper on a memory write wakes on the B response of its line, and a freed writeback entry wakes the oldest sleeper for an entry. Memory returns read data, accepts write data and sends B responses at any time. The deletion makes three passes: one sets the deletion bit, one takes the way (or sleeps behind its holder), and one flushes it after the acks.

The pipeline model has two cores in one cluster, ReadShared, ReadUnique, WriteBack and Evict, two request trackers and the maintenance tracker, one writeback entry for evictions, one for the deletion and two pending writes. It leaves out the following:

* CleanUnique, which the message model checks.
* Ring reordering. Each core has one ordered channel from the slice, and its replies reach the slice in the same step.
* The timing of a core's write. A core that receives an exclusive line decides at once whether it writes it, because no message can observe the line in between.
* Response buffer and snoop slots, and the alternation of hit data and miss lines on the data channel.
* Taking a line's data from a writeback entry. A read of such a line sleeps until the B response instead.
* Pool errors, and runs of more than three requests.

At two addresses no operation ever waits for a writeback entry: the entry can only hold the other line, and that line cannot miss while the entry is full. The resource sleep and its oldest-first wake are therefore modelled but not reached.

Results
-------

The figures below were measured by ``make model`` on the eight-core development machine while other jobs loaded it several times over, so the run times are far longer than on an idle machine and vary from run to run. Every run reached all of its scenarios and found no error.

.. list-table::
   :header-rows: 1
   :widths: 20 25 25 15

   * - Run
     - States
     - Rules fired
     - Time (s)
   * - ``msg_delete``
     - 8,753,815
     - 34,376,514
     - 1,683
   * - ``msg_evict``
     - 4,510,487
     - 16,154,209
     - 776
   * - ``msg_cluster``
     - 2,478,332
     - 8,740,272
     - 259
   * - ``pipe``
     - 4,880,476
     - 15,566,001
     - 298

Before the change to rule 5 (see Rules the models settled), the runs reached almost the same state counts and took 27 to 120 seconds each on a lightly loaded machine, so every run stays within five minutes when the machine is not shared.

Generating and compiling each verifier takes about half a minute more, and the whole target took seven minutes on a lightly loaded machine. ``make model-mutants`` (below) takes about as long.

What the models found
---------------------

Each case below is a failure that a model found in the plan as it stood when the models were written. The model carries the fix, and a plain-text stimulus for a directed top-level test is in ``dv/tests/cases/``.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Case
     - Message sequence
     - Fix
   * - Stale WriteBack copy answers a cluster snoop (``model_stale_writeback_ack.txt``)
     - Core 0 writes L and writes it back, and the slice takes the data. Core 1 reads and writes L, core 2 reads L so it falls back to the cluster vector, and core 1's CleanUnique snoops core 0, whose completion is still on the ring. Core 0 answers with its old line, which the slice returns to core 1.
     - Dirty ack data is taken only from the core that the owner pointer names. A core that follows the interface has dropped the line at the pull, so only a core that keeps it until the completion reaches this case.
   * - WriteBack pull overtakes a victim snoop (``model_writeback_pull_before_victim_snoop.txt``)
     - A miss picks line L as its victim and snoops core 0. Core 0's WriteBack of L is admitted and pulled at once, core 0 hands over its data and answers the snoop without data, so the eviction writes nothing and the WriteBack is then dropped because L has left the slice.
     - A WriteBack first makes a lookup pass, which sleeps behind the eviction and holds the way, and only then pulls. This is fault C1 of the design review, which the model reproduced.
   * - Pool credit granted between S3 and S4 (``model_pool_credit_between_s3_s4.txt``)
     - A ReadShared's completion pass takes the only pool entry at S3. A second ReadShared is admitted before the S4 write, sees the entry free in the array and gets a credit, and its own completion pass then finds no entry.
     - The pool free list changes at the S3 commit of the pass that takes or frees an entry, and credits are counted against it.

The third case needs four requests, so the three-request run of the pipeline model does not reach it any more. It was found in a four-request run, which takes too long for ``make model``.

Rules the models settled
------------------------

Writing the models required the rules below, which the plan did not state or stated less exactly. The rules that can be seen at the ports are part of the interface specification, in the section named for each. The others describe the pipeline and are given in the architecture document, under Hazards.

.. list-table::
   :header-rows: 1
   :widths: 6 64 30

   * - Rule
     - Statement
     - Where it stands
   * - 1
     - Dirty ack data is accepted only from the core that the tag entry's owner pointer names. AckData from any other snooped core is dropped.
     - Interface, Outcomes
   * - 2
     - The pool free list and the credit count change at the S3 commit of a pass that takes or frees a pool entry, not at its S4 write.
     - Interface, Directory
   * - 3
     - A ReadShared returns its pool credit at its lookup pass unless that pass snoops an owner, whose completion pass then uses the credit.
     - Interface, Directory
   * - 4
     - A WriteBack makes a lookup pass that holds its way, after every earlier request to its line has retired and after any tracker that evicts the line has retired, and only then sends its pull. A core that answers a pull no longer holds the line.
     - Interface, Snoop channel and Ordering
   * - 5
     - A way is in use from the lookup pass of a request that found its line there, and from the victim choice of a miss, until that request retires. A way in use is never a victim. The deletion waits, in addition, until no request to the entry's line is active.
     - Interface, Allocation and Line deletion
   * - 6
     - The same-line compare at S1 ignores the operation's own tracker and the trackers linked behind it. An older tracker on the same line can never be active there, and the models check this.
     - Architecture, Hazards
   * - 7
     - Tracker records (line, way, victim) are written at the S3 commit and are seen by S1 compares from the next cycle. The S3 checks against S4 and S5 cover the operations that committed after the S1 compare.
     - Architecture, Hazards
   * - 8
     - The bypass covers the write of the cycle in which an operation drove its read and of the three cycles after. A bypass of three cycles lets a miss allocate a way whose deletion bit was just set.
     - Architecture, Hazards
   * - 9
     - A retirement at S5 counts for the S3 decision of the same cycle, and it clears the matches of the operations in S1 to S3. A writeback entry that frees without a memory write ends the write hazard of its line as a B response does.
     - Architecture, Hazards
   * - 10
     - A victim keeps its tag entry until the fill. A request for the victim line sleeps behind the evicting tracker until that tracker retires.
     - Interface, Ordering
   * - 11
     - A WriteBack that is not accepted leaves the directory as it is, except that the sender's bit in a good pool vector is cleared as an Evict clears it.
     - Interface, Directory
   * - 12
     - A pool vector with an uncorrectable error counts as every core. A ReadShared adds nothing to it, an Evict clears nothing, and an upgrade is answered with DataUnique.
     - Interface, Directory
   * - 13
     - A no-allocate response leaves from the line buffer when the memory data arrives, without another pass.
     - Architecture, Hazards
   * - 14
     - The maintenance tracker is not part of any same-line chain. A request that hits the way it holds sleeps behind it, and the deletion flushes a line whose fill was under way when the deletion bit was set.
     - Interface, Line deletion

Rule 5 first held a way from the admission of any request to its line. The design holds it from the request's lookup pass, so the victim choice of both models now follows the design, and a request whose line was chosen as a victim before its lookup pass waits behind the eviction by rule 10. The deletion keeps the stricter wait, which the specification adopts for it.

Planted faults
--------------

``make model-mutants`` applies each fault below to a copy of a model in ``build/model/`` and requires the run to fail with the message given. These are deliberate test bugs that show that the properties can fail. They are never applied to the model files. The search runs on several threads, so when a fault breaks more than one property, the one reported first can change from run to run.

.. list-table::
   :header-rows: 1
   :widths: 26 14 30 30

   * - Fault
     - Run
     - Change
     - Failure reported
   * - ``ack_from_any_core``
     - ``msg_cluster``
     - AckData taken from any snooped core, and cores keep their line after the pull
     - DataUnique carried stale data, memory without the latest data of an absent line, or a dirty victim without a writeback entry
   * - ``upgrade_on_cluster_bit``
     - ``msg_cluster``
     - CleanUnique answered with a completion when the cluster bit covers the requester
     - upgrade completion reached a core that lost its copy
   * - ``writeback_from_any_holder``
     - ``msg_cluster``
     - WriteBack data accepted from any core that the directory covers
     - the directory covers every holder
   * - ``no_same_line_link``
     - ``msg_cluster``
     - no link behind the tail tracker at admission
     - a request took effect ahead of an older one on its line
   * - ``bypass_three_cycles``
     - ``pipe``
     - bypass of three cycles
     - allocation picked a deleted way, or a directory that misses a holder
   * - ``match_kept_after_retire``
     - ``pipe``
     - a retirement between S1 and S3 leaves the match in place
     - deadlock

Three further faults were tried and are not detected at these sizes. AckData from any core alone is harmless while cores drop their line at the pull, which the interface requires. Counting pool credits from the array needs four requests (see above). Removing the S3 check of a victim chosen by the operation in S4 or S5 changes nothing, because the operation that would miss that check hits the victim's way, which the committed tracker already holds.

Known limits
------------

The runs are bounded by the request budget, by the number of requests in flight and by one outstanding request per core, so a fault that needs more concurrent or longer traffic is not found. Deadlock is checked, but starvation is not: a request that could be overtaken forever by others is only bounded by the budget. Rumur's liveness check (every state can reach a drained slice) was tried on ``msg_delete`` and proved a few hundred states per second, which would take many hours. The pool and the deletion are combined only in ``msg_delete``, and pool errors only meet evictions in ``msg_evict``.
