Interface specification
=======================

kalsilite-llc is an inclusive last-level cache built from independent slices. Each slice owns the lines that the external slice hash sends to it, and presents its own set of request, response, snoop and memory channels. One APB4 port serves the registers of the whole cache. This document specifies what you see at the ports of the two build tops, ``kls_llc_small`` and ``kls_llc_full``, completely enough to build a reference model and tests without reading the RTL.

Builds
------

Both builds have one clock, ``clk_i`` (320 MHz), and one active-low asynchronous reset, ``rst_ni``.

======================================  ============  ============
Parameter                               Full build    Small build
======================================  ============  ============
Slices                                  8             2
Ways per set                            16            8
Sets per slice                          1024          1024
Slice capacity                          2 MiB         1 MiB
Cores, four-core clusters               32, 8         8, 2
Partitions                              16            4
Sharer pool entries per slice           1024          256
Trackers per slice                      48            48
Writeback entries per slice             16            16
Ingress entries per slice               64            64
======================================  ============  ============

A line is 128 bytes. The physical address is 48 bits. Within a slice, the set index is address bits [16:7] and the tag is bits [47:17]. The slice hash outside the cache must spread the lines of each slice evenly over the set index bits. Core ``c`` belongs to cluster ``c / 4``.

Ports
-----

Every channel except the interrupt and the APB port exists once per slice. On the build tops, a per-slice signal is a packed array indexed by slice (``core_req_i[s]``), and a payload is a packed struct whose fields are packed in the order listed in the tables below, the first field at the most significant end.

=======================  =====  ==========================================================
Port                     Dir    Description
=======================  =====  ==========================================================
clk_i                    in     clock
rst_ni                   in     asynchronous reset, active low
core_req_valid_i         in     core request valid, per slice
core_req_i               in     core request payload
core_req_ready_o         out    ready, one bit per partition, per slice
core_wdata_valid_i       in     core write data valid
core_wdata_i             in     core write data payload (a whole line)
core_wdata_ready_o       out    core write data ready
core_rsp_valid_o         out    dataless response valid
core_rsp_o               out    dataless response payload
core_rsp_ready_i         in     dataless response ready
core_data_valid_o        out    data response valid
core_data_o              out    data response payload (a whole line)
core_data_ready_i        in     data response ready
snp_valid_o              out    snoop valid
snp_o                    out    snoop payload
snp_ready_i              in     snoop ready
snp_ack_valid_i          in     snoop ack or CompAck valid (no ready, always accepted)
snp_ack_i                in     snoop ack payload
io_req_valid_i           in     I/O request valid
io_req_i                 in     I/O request payload
io_req_ready_o           out    ready, one bit per source partition
io_wdata_valid_i         in     I/O write data valid
io_wdata_i               in     I/O write data payload (one 256-bit beat)
io_wdata_ready_o         out    I/O write data ready
io_rsp_valid_o           out    I/O response valid
io_rsp_o                 out    I/O response payload
io_rsp_ready_i           in     I/O response ready
axi_aw_valid_o ...       \-     AXI4 master, one per slice: AW, W, B, AR and R channels as
                                valid, payload struct and ready
event_valid_o            out    event valid
event_o                  out    event payload
apb_*                    \-     APB4 slave (psel, penable, pwrite, paddr[15:0], pwdata[31:0],
                                pstrb[3:0], pprot[2:0], pready, prdata[31:0], pslverr)
irq_o                    out    interrupt, level, active high
=======================  =====  ==========================================================

Every valid-ready channel follows the AXI rules: a transfer happens in a cycle where valid and ready are both high, a sender never withdraws valid or changes the payload before the transfer, and a sender never waits for ready before raising valid. The request channels, whose ready has one bit per partition, are the one exception (see Ingress limits and arbitration).

Core request channel
~~~~~~~~~~~~~~~~~~~~

===========  ==================  ============================================
Field        Width (full/small)  Meaning
===========  ==================  ============================================
txn_id       8                   transaction id, returned in the responses
part         4 / 2               partition of the requesting core
core         5 / 3               requesting core
addr         48                  byte address; bits [6:0] are ignored
opcode       3                   see below
===========  ==================  ============================================

================  =====  =============================================================
Opcode            Code   Use
================  =====  =============================================================
ReadShared        0      read for a shared copy
ReadUnique        1      read for an exclusive copy, to write
CleanUnique       2      upgrade of a shared copy that the core holds
WriteBack         3      eviction of a modified line; data is pulled
Evict             4      notice that a clean line was dropped
================  =====  =============================================================

Another code is an error: the request is accepted and dropped, and ``ErrBadOpcode`` is logged.

``core_req_ready_o[s]`` has one bit per partition. A request transfers when ``core_req_valid_i[s]`` is high and the ready bit of the request's ``part`` field is high, so a request of one partition never waits behind another partition's flow control. The ready bits are registered. They are low during reset, during the initialization sweep and until software sets the enable bit, and afterwards they follow the ingress limits below.

Core write data channel
~~~~~~~~~~~~~~~~~~~~~~~

===========  ======  =================================================================
Field        Width   Meaning
===========  ======  =================================================================
poison       4       one poison bit per 256-bit beat
data         1024    the whole line; beat ``b`` is bits [256b+255:256b]
tracker      6       the tracker id from the pull that this data answers
===========  ======  =================================================================

``core_wdata_ready_o`` is high whenever the slice is out of reset and initialized, because the buffer for pulled data is reserved before the pull is sent. Write data for a tracker that did not send a pull, or that already received its data, is dropped and logged as ``ErrBadWriteData``.

Core response channel (dataless)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========  ==================  ==================================================
Field        Width (full/small)  Meaning
===========  ==================  ==================================================
tracker      6                   tracker id; a CompAck or write data must carry it
txn_id       8                   transaction id of the request
core         5 / 3               destination core
rsp          2                   0 RspComp, 1 RspPull, 2 RspWbComp
===========  ==================  ==================================================

RspComp grants an upgrade without data, and the core must answer it with a CompAck. RspPull asks for the write data of a WriteBack. RspWbComp completes a WriteBack or an Evict, and needs no CompAck.

Core data channel
~~~~~~~~~~~~~~~~~

===========  ==================  ==================================================
Field        Width (full/small)  Meaning
===========  ==================  ==================================================
poison       4                   one poison bit per beat
data         1024                the whole line
tracker      6                   tracker id; the CompAck must carry it
txn_id       8                   transaction id of the request
core         5 / 3               destination core
no_alloc     1                   the core must not keep the line
resp         2                   0 DataShared, 1 DataExclusive, 2 DataUnique
===========  ==================  ==================================================

A data response carries a whole line in one transfer, because the slice reads a line in one cycle and returns a read hit every cycle. The core answers every data response with a CompAck.

Snoop channel
~~~~~~~~~~~~~

===========  ==================  ==================================================
Field        Width (full/small)  Meaning
===========  ==================  ==================================================
snoop_id     6                   the tracker of the operation that sends the snoop;
                                 every ack of this snoop carries it
targets      32 / 8              one bit per core that must act and ack
addr         48                  byte address of the line, bits [6:0] zero
opcode       2                   0 SnpInvalidate, 1 SnpShared, 2 StashHint
===========  ==================  ==================================================

One snoop message reaches every core in ``targets``. Each targeted core acks exactly once, whether or not it holds the line.

==============  ================================================================================
Snoop           Required action of a targeted core
==============  ================================================================================
SnpInvalidate   drop the line; ack with data (AckData) if the copy was modified, else AckNoData
SnpShared       keep at most a clean shared copy; ack with data if the copy was modified, else
                AckNoData
StashHint       none required; the slice has placed a stashed line for this core, which may
                now read it. The core acks with AckNoData
==============  ================================================================================

A core with a WriteBack of the line outstanding (pull not yet answered) still holds the modified data. It answers the snoop with AckData and drops the line, and later answers the pull with the same data, which the slice then drops. A second snoop of that line before the pull finds the line gone and is answered with AckNoData. A core that has answered the pull no longer holds the line, even while its RspWbComp is still on the way.

A slice sends at most one snoop message per tracker at a time, and the next only after every ack of the previous one has arrived.

Snoop ack channel
~~~~~~~~~~~~~~~~~

===========  ==================  ==================================================
Field        Width (full/small)  Meaning
===========  ==================  ==================================================
poison       4                   one poison bit per beat
data         1024                the line, for AckData and CompAckData
id           6                   the snoop id, or the tracker id for a CompAck
core         5 / 3               the acking core
ack          2                   0 AckNoData, 1 AckData, 2 CompAck, 3 CompAckData
===========  ==================  ==================================================

The channel has no ready. The slice reserves the state for every ack before it sends the snoop or the response that causes it, so the channel always sinks and snoops can never deadlock against requests. An ack that matches no outstanding snoop or response, a duplicate ack, or an ack from a core that was not targeted is dropped and logged as ``ErrBadAck``. Only one transfer per cycle arrives on this channel per slice.

I/O channels
~~~~~~~~~~~~

The I/O channels serve the chip's channel subsystem, which writes whole lines into memory or into a partition's ways (a stash) and reads lines, on behalf of any partition.

==================  ==================  ==================================================
I/O request field   Width (full/small)  Meaning
==================  ==================  ==================================================
txn_id              8                   transaction id, returned in the responses
target_core         5 / 3               core to send a StashHint to
target_core_valid   1                   send a StashHint after a stash
target_part         4 / 2               partition whose ways a write should stash into
source_part         4 / 2               partition on whose behalf the request is made
addr                48                  byte address; bits [6:0] are ignored
opcode              2                   0 IoWrite, 1 IoRead; 2 and 3 are errors
==================  ==================  ==================================================

The ready has one bit per source partition, and the request uses the source partition's request buffer entries, trackers and weight (see Ingress limits and arbitration). The field widths cover exactly the partitions and cores of each build, so no request names a partition or core out of range. A request with opcode 2 or 3 is accepted, dropped and logged as ``ErrBadOpcode``.

=================  ======  ===========================================================
I/O write data     Width   Meaning
=================  ======  ===========================================================
last               1       set on beat 3
poison             1       the beat is poisoned
data               256     the beat
beat               2       position of the beat in the line, 0 to 3
tracker            6       the tracker id from the IoRspPull that this data answers
=================  ======  ===========================================================

=================  ==================  ============================================
I/O response       Width (full/small)  Meaning
=================  ==================  ============================================
last               1                   set on beat 3 of IoRspData, else clear
poison             1                   the beat is poisoned (IoRspData)
data               256                 the beat (IoRspData), else zero
beat               2                   position of the beat (IoRspData), else zero
tracker            6                   tracker of the request
txn_id             8                   transaction id of the request
rsp                2                   0 IoRspPull, 1 IoRspComp, 2 IoRspData
=================  ==================  ============================================

An IoWrite is answered with IoRspPull. The sender then sends the four beats of the line in the order 0 to 3 with the pulled tracker id, and the beats of different writes may interleave. The slice counts the beats of each write. The write is decided by its lookup pass, which comes after the fourth beat and after every earlier request to its line has retired, or, when that pass snoops private holders of the line, by the completion pass after their acks. The stash permission and quota that the deciding pass reads apply. A beat whose ``beat`` field or ``last`` bit does not match its position in the count is written at its position with its poison bit set, and logged as ``ErrBadWriteData``. The slice answers IoRspComp when the write has taken effect, that is when the line is in place in the slice or queued for memory (see I/O requests and stashing). An IoRead is answered with four IoRspData beats, 0 to 3, on consecutive transfers of the response channel. I/O requests send no CompAck. I/O write data for a tracker that has no I/O write waiting for data is dropped and logged as ``ErrBadWriteData``.

The slice sends its I/O messages back to back. When the channel is idle and a message falls due, ``io_rsp_valid_o`` rises in the next cycle. When a message is due in the cycle of the last transfer of the message before it, that next message is offered in the following cycle, so while ``io_rsp_ready_i`` is high there is no idle cycle between messages. A stream of IoReads can therefore fill every cycle of the channel, one line per four cycles.

Messages of different trackers go out in rotating order of tracker id. After a message of tracker *t*, the next message comes from the first tracker after *t*, counting upwards and wrapping from 47 to 0, that has a message due. A message falls due at these points:

==============  ===============================================================================
Message         Due
==============  ===============================================================================
IoRspPull       when the IoWrite is admitted
IoRspComp       when the write has taken effect
IoRspData       when the tracker holds the whole line, after any memory read, array read or snoop
==============  ===============================================================================

Once a message is due, every other tracker sends at most one message ahead of it, so at most 47 messages of other trackers go first. While the channel is ready in every cycle, the first transfer of a message therefore comes at most 189 cycles after the cycle in which it fell due (one cycle to offer the first message and four for each of 47 lines), and the last beat of a line three cycles later. The order of the messages of different trackers is otherwise free.

Memory port
~~~~~~~~~~~

Each slice is an AXI4 master with 48-bit addresses and a 256-bit data bus.

* Reads are four-beat INCR bursts of a whole line (ARLEN 3, ARSIZE 5, line-aligned address). ARID is the tracker that needs the line. RREADY is high whenever the slice is out of reset.
* Writes are four-beat INCR bursts of a whole line. AWID is the index (0 to 47) of a pending-write table entry. WSTRB is all ones. WUSER (one bit) carries the poison bit of the beat. BREADY is high whenever the slice is out of reset.
* At most one write of a line is in flight, and a read of a line is not issued while a write of that line waits for its B response. Beyond that, the order of reads and writes to different lines is free.
* An R beat with an error response (RRESP not OKAY) poisons that beat of the line. A B response with an error is logged as ``ErrAxiWrite``.

The payload structs are ``axi_aw_t``/``axi_ar_t`` (``id`` 6, ``addr`` 48, ``len`` 8, ``size`` 3, ``burst`` 2), ``axi_w_t`` (``data`` 256, ``strb`` 32, ``last``, ``user``), ``axi_b_t`` (``id`` 6, ``resp`` 2) and ``axi_r_t`` (``id`` 6, ``data`` 256, ``resp`` 2, ``last``).

Event port
~~~~~~~~~~

The event port reports, in every cycle, at most one change of a tag entry and at most one error. It has no ready. Counters and the testbench read it, and it is the observation point for the directory: the last ``EvCommit`` for a set and way gives that entry's content.

================  ==================  ===============================================================
Field             Width (full/small)  Meaning
================  ==================  ===============================================================
err               5                   error code (0 none, see Errors)
err_set, err_way  10, 4 / 10, 3       location of the error
kind              3                   0 none, 1 EvCommit, 2 EvDeleted, 3 EvError, 4 EvInitDone,
                                      5 EvNoAlloc
hit               1                   the operation found its line in the slice
alloc             1                   the operation allocated this way to a new line
opcode            4                   request opcode inside the slice (see below)
req_part          4 / 2               partition of the queue that the request came from
tracker           6                   tracker of the operation
set, way          10, 4 / 10, 3       the tag entry written
line_valid        1                   the entry holds a valid line after the write
line_addr         41                  line address (byte address bits [47:7]) of the entry; for an entry
                                      that the write invalidates, the line it held
line_part         4 / 2               partition that owns the line
line_dirty        1                   the slice copy differs from memory once the memory writes that the slice
                                      has already queued for the line are done
line_stash        1                   the line was stashed and not yet read by a core
dir_mode          2                   0 none, 1 owner pointer, 2 cluster vector, 3 pool pointer
dir               10 / 8              owner core, cluster vector or pool index
================  ==================  ===============================================================

The request opcodes inside a slice are 0 ReadShared, 1 ReadUnique, 2 CleanUnique, 3 WriteBack, 4 Evict, 5 IoWrite, 6 IoRead and 7 Delete.

An EvCommit is reported in the cycle after the tag entry is written, and no later than the cycle in which a response that depends on it is transferred at the port. An EvDeleted names the deleted entry in ``set`` and ``way``, and the entry is invalid after it. An EvNoAlloc reports a request that was served without a slice copy and changes no tag entry: a core read answered with ``no_alloc``, or an I/O write that went to memory. It carries ``opcode``, ``req_part``, ``tracker``, ``set`` and ``line_addr``, and ``line_part`` names the partition charged (the requester's partition for a core read, the target partition for an I/O write). An error is reported in the ``err`` fields of the same record and may come with or without a tag change. An AXI read error is reported at least once per failed burst. After reset, the first events are the initialization sweep, which writes no EvCommit, and then one EvInitDone.

Transactions
------------

Every request takes a tracker at admission and holds it until it retires. A request is answered as follows.

=============  ===========================================================================================
Request        Messages
=============  ===========================================================================================
ReadShared     data response (DataShared or DataExclusive), then CompAck from the core
ReadUnique     data response (DataUnique), then CompAck (CompAckData when no_alloc is set)
CleanUnique    RspComp or a DataUnique data response, then CompAck (CompAckData when no_alloc is set)
WriteBack      RspPull, write data from the core, then RspWbComp
Evict          RspWbComp
IoWrite        IoRspPull, four beats of write data from the sender, then IoRspComp (and a StashHint to
               ``target_core`` after a stash when ``target_core_valid`` is set)
IoRead         four IoRspData beats
=============  ===========================================================================================

Directory
~~~~~~~~~

Each line in a slice has a directory state that is a superset of the private caches that hold it:

* none: no core holds the line;
* owner pointer: exactly one core may hold the line, in any state including modified, and no other core holds it;
* cluster vector: every holder's cluster bit is set; a core in a set cluster may or may not hold the line;
* pool pointer: a sharer vector in the slice's pool, with one bit per core; every core whose bit is set may hold the line in the shared state, and no other core holds it.

The sharer pool follows these rules:

* A ReadShared holds a pool credit of its partition from admission while the partition holds fewer pool entries and credits together than its pool quota and the pool has a free entry that no other credit claims. A pool entry is taken when the pass that takes it commits. An entry that a pass frees, and a credit that a pass returns, count for new credits from the second cycle after that pass commits. A credit therefore always finds an entry.
* A line that becomes shared takes a pool entry if its request holds a credit and the line belongs to the request's partition, and otherwise takes the cluster vector. Pool entries are counted against the partition of their line, so no partition holds more entries than its quota. A ReadShared returns its unused credit at its lookup pass, unless that pass snoops an owner, in which case its completion pass uses the credit or returns it.
* An upgrade is answered with RspComp when the requester's bit is set in a good pool vector. The entry is freed when the owner pointer is set, after every ack of that transaction has arrived. A ReadUnique frees the entry in the same way.
* A snoop for a pool vector targets exactly the cores whose bits are set, except the requester. A line under a pool pointer that is chosen as a victim keeps its entry, as it keeps its tag entry, until the fill pass that replaces it frees the entry. Its back-invalidation targets exactly the cores of its vector.
* An Evict clears the core's bit in a good pool vector and frees the entry when the vector empties. A WriteBack that is not accepted does the same, and otherwise leaves the directory as it is.
* A pool vector with an uncorrectable error is logged as ``ErrPoolFatal`` and counts as every core. A ReadShared adds nothing to it, an Evict clears nothing, and an upgrade is answered with DataUnique. The vector is never rewritten, so it is logged again at every use until its entry is freed. A vector with a single-bit error is corrected, logged as ``ErrPoolCorrected`` and written back.

A snoop for a cluster bit targets all four cores of that cluster, except the requester.

Outcomes
~~~~~~~~

The outcome of a request depends on the directory state of its line when the request takes effect.

===============  ==============================  ===========================================================
Request          Directory state                 Outcome
===============  ==============================  ===========================================================
ReadShared       line not in the slice or none   DataExclusive; requester becomes the owner
ReadShared       cluster vector                  DataShared; requester's cluster bit is added
ReadShared       pool pointer                    DataShared; requester's bit is added
ReadShared       owner pointer (other core)      SnpShared to the owner; after its ack, DataShared (with the
                                                 owner's dirty data if it sent any, which the slice also
                                                 keeps); pool pointer or cluster vector of both cores
ReadUnique       line not in the slice or none   DataUnique; requester becomes the owner
ReadUnique       cluster vector, pool pointer    SnpInvalidate to every other possible holder; after all
                 or owner                        acks, DataUnique (with dirty ack data if any, which the
                                                 slice also keeps, so the line is dirty); requester becomes
                                                 the owner
CleanUnique      owner pointer to the requester  RspComp
CleanUnique      pool pointer with the           SnpInvalidate to every other core in the vector (none if
                 requester's bit                 there is none); after all acks, RspComp; requester becomes
                                                 the owner
CleanUnique      any other state                 handled as ReadUnique: DataUnique
WriteBack        owner pointer to the sender     data written to the slice (line dirty); state none;
                                                 RspWbComp
WriteBack        any other state or not present  data dropped; state unchanged except a sender's bit in a
                                                 pool vector, which is cleared as by an Evict; RspWbComp
Evict            owner pointer to the sender     state none; RspWbComp
Evict            pool pointer with the sender's  sender's bit is cleared, and state none when no bit is
                 bit                             left; RspWbComp
Evict            any other state or not present  state unchanged; RspWbComp
===============  ==============================  ===========================================================

A read whose line is not in the slice fetches it from memory and allocates a way (see Allocation). If no way may be allocated, the data response has ``no_alloc`` set, the line is not kept in the slice, and the core must not keep the line either. A ReadShared answered with ``no_alloc`` gets DataShared, and a ReadUnique or CleanUnique gets DataUnique. For a ReadUnique or CleanUnique answered with ``no_alloc``, the core performs its write and returns the whole line with CompAckData, and the slice writes it to memory. A ReadShared answered with ``no_alloc`` is acknowledged with a plain CompAck.

The slice never sends data of a line whose owner pointer names another core until that owner's ack has arrived, so a core always receives the latest data.

Dirty ack data is taken only from the core that the owner pointer names. An AckData from any other snooped core (one covered by a cluster bit or a pool vector) is accepted as an ack, its data is dropped, and the line keeps the slice's copy. Such a core can only send stale data, for example a copy that it kept after answering the pull of its own WriteBack.

A request that snoops writes the new directory state after all of its acks have arrived, in a completion pass, and the EvCommit of that pass comes before the data response or RspComp. A miss writes the new line, its owner partition and its directory state in a fill pass, after the memory data has arrived and the victim's back-invalidation acks are all in. Until that EvCommit the event port still shows the victim in that way. A request that changes no field of the tag entry (a dropped WriteBack, an Evict from a core that is not the owner) may or may not report an EvCommit. Every core read that finds its line (ReadShared, ReadUnique, or CleanUnique served as a read) reports an EvCommit with ``hit`` set, so ``HITS`` counts every such read. The owner partition of a line never changes while the line stays valid.

A core never requests a line that it holds, except CleanUnique for a shared copy, and never has two requests with the same ``txn_id`` outstanding in one slice. A core has at most one request per line outstanding in a slice, except that after an Evict, or after answering the pull of its WriteBack, it may request the line again before the RspWbComp arrives. After a data response with ``no_alloc`` it answers with the kind of CompAck that the table above gives. A CompAck of the other kind still ends the transaction and is logged as ``ErrBadAck``: a plain CompAck where CompAckData was due writes nothing to memory, and the data of a CompAckData where a plain CompAck was due is dropped.

Allocation
~~~~~~~~~~

A line is allocated in a way of the requesting partition's way mask that is not deleted and whose line is not in use by another request. If the partition is at its maximum occupancy, only its own valid lines may be replaced. Otherwise invalid ways are taken first, then any line except lines of other partitions at or below their minimum occupancy. The partition's own pseudo-LRU tree picks among the remaining ways. A replaced line that private caches hold is first invalidated in them with SnpInvalidate, and a dirty replaced line is written to memory. Occupancy is counted per partition and slice from the allocation decision, so no partition exceeds its maximum.

Each partition keeps a binary tree of ways-1 bits per set. A ReadShared, ReadUnique or CleanUnique whose lookup pass finds its line or allocates a way, and a stash that allocates a way, point every node on the path to that way away from it, in the tree of the requesting partition (the target partition for a stash). The victim is found from the root by following each node, except where that side holds no way that may be chosen.

A way that another request is using is never chosen: a way whose line a request found at its lookup pass, from that pass until the request retires, and a way that a miss has chosen for its new line, until the miss retires. Note that such a way can still show as invalid on the event port while its miss waits for memory. When no way is left, because the ways are deleted, in use by other requests, or excluded by the occupancy rules, the request is served with ``no_alloc`` and reports an EvNoAlloc.

A miss of a partition at its maximum that finds no own valid line inside its way mask, but own lines elsewhere in the set (after a way-mask change), is served with ``no_alloc``, and the slice evicts one of those lines in the background: the lowest-numbered way that holds a valid line of the partition outside its mask and that no request is using. The eviction invalidates the private holders, writes dirty data to memory and invalidates the entry (an EvCommit with ``line_valid`` clear), so the partition can allocate again. It runs on the maintenance tracker, and when that tracker is busy no eviction is started and a later miss tries again. The eviction takes a place in the admission order of its line, as a deletion does (see Line deletion): it waits for the requests to the line admitted before it, and a request that finds the line after it started waits until the eviction is done and then misses. When the line leaves its way before the eviction takes it, the eviction may take the next such way instead, and takes none once the partition is below its maximum.

Note that a partition at its maximum allocates only in sets that hold a line it may replace, and the background eviction moves only lines of the same set. A ``PART_LINES.MAX`` below the capacity of the partition's ways can therefore leave its misses in other sets served with ``no_alloc`` until its occupancy falls.

The no-allocate unique reads of one partition hold at most four writeback entries of a slice at a time (for their CompAckData), and those of all partitions together at most seven, so that four of the eleven entries outside the reserves stay for I/O memory writes. A further one waits for an entry without any message at the ports.

I/O requests and stashing
~~~~~~~~~~~~~~~~~~~~~~~~~

An I/O request takes effect on its line in admission order with core requests, as every request does (see Ordering).

An IoRead returns the current data of the line without allocating it and changes no directory state. If the owner pointer names a core, the slice first sends SnpShared to it, keeps any dirty ack data in the slice (the line becomes dirty, and the EvCommit of a completion pass shows it) and returns that data. The owner pointer stays, because the owner still holds the only private copy. A line that is not in the slice is read from a writeback entry that holds it, or else from memory. Poisoned beats are returned with their poison bit set.

An IoWrite carries a whole line. Its data is pulled at admission, and the write is decided when all four beats have arrived. Partition *s* may stash into partition *t* when bit *t* of ``PART_STASH_PERMIT`` of *s* is set. The stash quota ``PART_QUOTAS.STASH`` of *t* is the most lines of *t* with the stash bit that one set may hold. The outcome of an IoWrite with source *s* and target *t* is:

=============================================  ==============================================================
Case                                           Outcome
=============================================  ==============================================================
permitted, the line is in the slice, in a way  updated in place: every private holder is invalidated with
of *t*'s mask, owned by *t*, and the set       SnpInvalidate, then the entry takes the new data, dirty and
holds fewer than the quota of other stashed    stashed, with directory state none
lines of *t*
permitted, the line is not in the slice        allocated in *t*'s ways under *t*'s allocation rules, if the
                                               set holds fewer stashed lines of *t* than the quota and a way
                                               is left; the new entry is valid, dirty and stashed, owned by
                                               *t*, with directory state none
not permitted, or no way left, or over quota   memory write: the line is written to memory through a
                                               writeback entry, and it reports an EvNoAlloc
=============================================  ==============================================================

A permitted IoWrite that finds its line in the slice where it may not update it in place, and every IoWrite that is not permitted and finds its line in the slice, first drops that copy: the private holders are invalidated with SnpInvalidate and the entry is invalidated, which an EvCommit with ``line_valid`` clear reports and which releases the line's occupancy. The write is then handled as if the line had not been in the slice. Dirty ack data of those snoops is dropped, because the I/O write replaces the whole line. The stash count of a set comes from the stash bits of its valid lines owned by *t*, plus the ways that other stashes of *t* have chosen in the set and not yet filled, so a stash counts against the quota from its allocation decision and a set never holds more stashed lines of *t* than the quota.

A stash allocates like a core miss of *t*: a way of *t*'s mask that is not deleted and not in use, under *t*'s occupancy limits, picked by *t*'s pseudo-LRU tree, with the replaced line back-invalidated and written to memory if dirty. The data comes from the pulled beats, so no memory read is made. The line is always written by a separate fill pass, even into an invalid way, and that pass reports the new entry in an EvCommit with ``alloc`` clear. Poisoned beats stay poisoned in the slice and in memory (WUSER).

When ``target_core_valid`` is set and the line was stashed (in place or by allocation), the slice sends a StashHint for the line to ``target_core`` after the EvCommit of the stashed entry. The order of that StashHint and the IoRspComp is free, and the IoWrite retires only after the ack of the StashHint, so no core receives the hint between the data of a later read of the line and its CompAck. A core read of a stashed line (ReadShared, ReadUnique, or CleanUnique served as a read) clears the stash bit in its commit. An IoRead leaves the bit as it is.

A memory write of an IoWrite takes a writeback entry outside the reserves for evictions and deletions. Later reads of the line find the new data in the writeback entry or, after the memory write, in memory.

Ordering
~~~~~~~~

Requests to one line take effect in the order in which the slice admitted them, whatever their source. A request is admitted when it leaves the ingress buffer for a tracker. Within one partition, requests are admitted in the order they arrived. Between partitions, the admission order is set by the arbiter (see Ingress) and is free as seen from the ports. Requests to different lines complete in any order.

A request takes effect against the line only after every earlier request to that line has retired, including the CompAck of an earlier data response. A WriteBack or Evict retires when its RspWbComp is queued for the response channel, so a later request to the line can take effect before that RspWbComp is transferred at the port. A core therefore never receives a snoop for a line between the slice's data response for that line and the core's CompAck.

The following cases arise where requests meet on one line or resource:

* Two cores request one line: the first admitted is served first. The second snoops the first if needed, after the first's CompAck.
* A snoop meets a WriteBack or Evict in flight: if the slice admitted the other request first, the core answers its snoop (with AckData for a modified line), and the WriteBack's data is later dropped because the directory no longer names the core as owner. If the WriteBack was admitted first, its data is written before the other request takes effect. The RspPull of a WriteBack is sent only after every earlier request to the line has retired, and after any miss that chose the line as its victim has retired, because a core that answered the pull no longer holds the data and could not give it to a snoop of that request or of that eviction.
* A request meets the eviction of its line: the victim keeps its tag entry until the fill of the miss that chose it. A request whose line is being evicted waits until that miss retires, and then misses and reads the line again (from the writeback entry or after the memory write, as below).
* An upgrade meets an invalidation: two cores share a line and both send CleanUnique. The first admitted invalidates the second. The second is then no longer named by the directory and is answered DataUnique, after the first's line is invalidated in turn.
* A read (ReadShared, ReadUnique, or CleanUnique served as a read) that misses and finds its line in a writeback entry takes the line from the entry and sends no AR for it. This holds while the entry waits for its AW and while its W beats are sent. The read allocates as any miss does, and the new copy in the slice is clean because the entry still writes the line to memory. Poison bits of the entry travel with the line. Once the entry is freed after its last W beat, a read that misses waits for the B response before it reads memory. A request that hits does not wait for a memory write of its line, because it needs no memory, and a later write of the line is issued only after the B of the earlier one. A read never takes the line from an entry whose eviction still collects its snoop acks, because the read waits until that eviction retires. A WriteBack or Evict that finds its line in a writeback entry waits until the entry is freed. No request reads stale data from memory.
* A full ingress buffer lowers the ready bits of the partitions at their limit only. Trackers, writeback entries, snoop and response slots that are full delay requests without any message at the ports.

Ingress limits and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each partition has its own ready bit on each request channel, so that the sender can offer a request of a partition whose ready bit is high. On the two request channels, and only there, the sender may replace or withdraw a request while the ready bit of its partition is low. A partition whose requests cannot be admitted therefore never blocks the requests of other partitions at the port. The ready bits are computed from the buffer state after this cycle's transfers on both request channels, so the 64 entries are never exceeded. A ready bit can also fall because other partitions took shared entries (see below).

The per-partition fields named here are described in the register map (``PART_ENTRIES``, ``PART_TRACKERS``, ``PART_WEIGHT``).

Request buffer entries
^^^^^^^^^^^^^^^^^^^^^^

The 64 request buffer entries of a slice are split into the reserves of all partitions and a
shared rest. A request of partition *p* takes one of *p*'s reserved entries while any is free,
and a shared entry otherwise. A partition never holds more than ``PART_ENTRIES.MAX`` entries,
and it is offered a shared entry only while it holds fewer shared entries than remain free.
This threshold keeps partitions that are served slowly from filling the shared rest, so every
backlogged partition keeps requests queued. A partition alone can therefore use its reserve and
about half of the shared rest. The threshold is tested once per cycle, before that cycle's
arrivals, so a core and an I/O request arriving together can take a partition one entry past
it. An entry that a request leaves becomes available to new requests two cycles later.

A slice opens the core request port of a partition when one more request fits, and the I/O
request port when two fit, because both can arrive in the same cycle. When exactly one more
request fits, the slice opens the core port and the I/O port of that partition in alternate
cycles, so a partition whose cores keep its entries full still receives I/O requests. Note that a
partition with ``PART_ENTRIES.MAX`` of 0 receives no requests. The reserves of all
partitions should add up to at most 64. When they add up to more, there is no shared rest and
the buffer is still never overrun.

Trackers
^^^^^^^^

One tracker of every slice is kept for maintenance. The rest are split the same way as the
buffer entries: a partition uses its reserved trackers first and then, up to
``PART_TRACKERS.MAX``, trackers of the shared rest. A partition takes a shared tracker only
while it holds fewer trackers than its ``PART_TRACKERS.MAX``, reserved ones included, and a
shared tracker is free, exactly as ``PART_ENTRIES.MAX`` limits the buffer entries. The
threshold on free shared buffer entries has no counterpart for trackers, so a partition below
its maximum can take the last free shared tracker. Trackers are kept free for a partition by
its own reserve and by the maxima of the other partitions. A partition whose
``RESERVED`` field is 0 depends on the shared rest alone, so the reserves of all partitions
together must leave at least one tracker of the shared rest (at most 46 with 48 trackers).
Otherwise such a partition is never admitted.

Admission order
^^^^^^^^^^^^^^^

Every slice admits at most one request per cycle, by weighted deficit round robin over the
partitions whose oldest request has a tracker available. Within one partition, requests are
admitted in the order in which they arrived, and a core request arriving in the same cycle as
an I/O request of the same partition comes first. A backlogged partition receives
``WEIGHT`` admissions per round. A turn that a backlogged partition loses while it has no tracker
available is kept for later, up to two rounds' worth.

Each partition has a deficit, the number of admissions it may still take in the current round.
Every admission lowers it by one. A new round begins when no partition with an eligible request
has a positive deficit, and it adds ``WEIGHT`` to every deficit, up to ``WEIGHT`` for a partition
whose queue is empty and up to twice ``WEIGHT`` for one with requests. A partition whose deficit
is negative is in debt. The deficit never falls below -1, so a partition owes at most one
admission.

A request that finds its partition's queue empty is boosted, that is, picked ahead of the round,
once per round and only while its partition is not in debt. A partition is idle when its queue
has been empty for 16 consecutive cycles, counting the cycle in which the request arrives, and
the queues count as empty from reset. The first request of an idle partition is boosted whatever
the round, again unless its partition is in debt. A first request of an idle partition in debt
waits for its turn in the round, and if it has not been picked 8 cycles after its arrival, it is
boosted then. Every boosted admission is charged to the deficit like any other, so a light
partition that sends paced requests is held to its weight once it is in debt, and its requests
then queue up as those of a backlogged partition.

The wait of a first request is counted in the cycles after its arrival in which its partition has
a tracker available and the admission stage can take a request. A request is admitted in the
cycle after it is picked.

===========================================  ==============================================
First request                                Picked within
===========================================  ==============================================
Idle partition, small build, any weights     11 cycles (the requirement is 16)
Idle partition, full build, any weights      24 cycles
Queue empty for fewer than 16 cycles         no bound; more than 16 cycles is possible
===========================================  ==============================================

The bounds of idle partitions follow from the boost after 8 cycles and from the other
partitions, each of which is boosted at most once while the request waits. The small build's
bound is proved, and it is exact (see ``doc/formal.rst``). The full build's bound is not proved,
and it exceeds 16 cycles only when more than seven other partitions are boosted in the same
cycles. A request that finds its queue empty after a shorter gap waits for its turn in the round
unless its boost of the round is still free. At weights 4:2:1:1 of the small build such a
request can wait 16 cycles without being picked.

Reset and initialization
------------------------

There is one clock domain and one reset. The assertion of ``rst_ni`` is asynchronous. Its release is synchronized inside the cache, so the logic leaves reset two cycles after ``rst_ni`` rises. While reset is asserted, every valid and ready output is low, ``irq_o`` is low and ``apb_pready_o`` is low.

After reset, each slice clears its tag, directory, replacement and deletion-map arrays, one set per cycle, which takes 1024 cycles and a few more to drain. The status register shows initialization done per slice, and each slice reports EvInitDone on its event port. The data array is not cleared, because no invalid way is ever read.

The registers are served from the first cycle after the logic leaves reset. ``apb_pready_o`` rises one cycle later, at the third rising edge of ``clk_i`` after ``rst_ni`` rises, so an APB access begun before the logic leaves reset waits. Deletion commands written during the sweep are queued and run after it. The request ports open when the sweep of the slice is done and software has set the enable bit. Until then, every ready bit of the request channels is low, so no port accepts a transfer while the logic behind it is in reset or initializing. The write-data ready is low until the sweep ends.

A request that arrives in the first cycle after the ports open is accepted. Reset in the middle of traffic discards every request, tracker and buffered line. Memory transactions in flight at that moment are abandoned, so the memory model must be reset with the cache.

Errors
------

Tags, data, pool vectors and deletion-map rows carry SECDED codes. A correctable error is corrected on the fly and reported, and the corrected entry is written back. A corrected data word is written back to the array before the tracker of the read that found it retires, so a later request to the line does not find the same error again. An uncorrectable data error returns the affected beats with their poison bits set and sets those poison bits in the line's tag entry, so the line stays poisoned in the slice, in every later response and in any later memory write (WUSER). A later write of the whole line (a WriteBack, the dirty data of a snoop ack, a stash) replaces the poison bits with those of the new data. An AXI read error poisons the beats that it affects in the same way. Memory keeps poison only through its read response: a memory that stores a beat written with WUSER set must answer a later read of that beat with an error response (RRESP SLVERR), so the beat comes back poisoned and is logged as ``ErrAxiRead``. The testbench memory behaves this way. Every error is reported on the event port and in the slice's error log, and can raise the interrupt.

An uncorrectable tag entry is isolated by the first operation that reads it. That operation reports ``ErrTagFatal`` and sets the entry's deletion-map bit, so no later operation hits the entry, allocates it or reports it again. When no request holds the entry, the same operation also invalidates it and reports its EvDeleted, without writeback and without back-invalidation, because the entry's address and directory state are lost. That EvDeleted carries the opcode and tracker of the operation, and it reaches the event port before the ``ErrTagFatal`` report, which passes through the error queue. The operation itself is then run again. A set with several uncorrectable entries is isolated one entry per operation.

A request that holds the entry, as its line or as the victim of its miss, completes from the state that its tracker recorded and writes the entry again. When the request retires, its tracker keeps that record and is not offered to new requests until the maintenance tracker takes the deletion. The deletion then runs as any deletion does, with back-invalidation and writeback. When the request had no pass left (it waited only for a CompAck or an I/O message), the deletion first writes the entry again from the kept record, with an EvCommit. A request whose recorded entry holds a pool pointer completes as if the vector named every core, because the vector is not read again for it. Its CleanUnique is then answered with DataUnique, and its WriteBack leaves the vector as it is.

Every uncorrectable entry is therefore reported once and deleted once, with one EvDeleted. The line of an entry deleted without writeback stays counted in the occupancy of its partition, because its partition cannot be trusted, and a pool pointer in it is lost, as below. A deletion command or a suspect-table deletion for an isolated entry completes as for a deleted entry.

=================================  ==========================================================
Uncorrectable tag entry            What software sees
=================================  ==========================================================
held by no request                 ``ErrTagFatal`` once in the log and on the event port, one
                                   EvDeleted from the operation that found it, occupancy and
                                   pool entry kept until reset
held by a request                  ``ErrTagFatal`` once, the request's EvCommit, then an
                                   EvDeleted from the maintenance tracker after the request
                                   retires, with writeback and back-invalidation
held by a request with no pass     ``ErrTagFatal`` once, then an EvCommit and an EvDeleted
left                               from the maintenance tracker after the request retires
=================================  ==========================================================

The data of the writeback entries waits in a data buffer whose words carry the same SECDED code as the data array. A word with a single-bit error is corrected where the line is read, and the read is logged as ``ErrBufCorrected``. A word with an uncorrectable error poisons its beat in the line that is read, which then goes on poisoned like any poisoned line, and the read is logged as ``ErrBufPoisoned``. The beats of a line may be read in different cycles. The errors of the beats read in one cycle give one report, an uncorrectable error taking precedence, so a line with errors in several beats can give several reports. The ``set`` field of the report holds the buffer slot (48 to 63 for the writeback entries 0 to 15), and the ``way`` field the reader: 0 for a read that takes a line from a writeback entry into a tracker, 2 for the AXI W channel. The buffer is not written back and its errors do not reach the suspect table, because a slot holds a line only until its write or copy is done.

A deleted way's tag entry is not checked: its errors are neither reported nor written back and never reach the suspect table. An upset is reported once. An operation that receives a row through the bypass, because an earlier operation wrote it back, reports no error of that row. An uncorrectable deletion-map row is reported as ``ErrMapFatal``, and every way of that set counts as deleted until the row is written again by a deletion or restore command for that set.

==================  =====  ===============================================
Error               Code   Cause
==================  =====  ===============================================
ErrTagCorrected     1      single-bit tag error corrected
ErrTagFatal         2      uncorrectable tag error
ErrDataCorrected    3      single-bit data error corrected
ErrDataPoisoned     4      uncorrectable data error, beats poisoned
ErrPoolCorrected    5      single-bit pool error corrected
ErrPoolFatal        6      uncorrectable pool error
ErrMapCorrected     7      single-bit deletion-map error corrected
ErrMapFatal         8      uncorrectable deletion-map error
ErrAxiRead          9      AXI read error, line poisoned
ErrAxiWrite         10     AXI write error
ErrBadOpcode        11     unknown request opcode
ErrBadAck           12     ack or CompAck that nothing waits for, or a CompAck of
                           the other kind than the response asked for
ErrBadWriteData     13     write data that no pull asked for, or an I/O write beat
                           out of its place
ErrSuspectFull      14     suspect table full, error dropped
ErrSuspectDelete    15     entry deleted by the suspect table
ErrBufCorrected     16     single-bit error in the data buffer corrected
ErrBufPoisoned      17     uncorrectable error in the data buffer, beat poisoned
==================  =====  ===============================================

Malformed input never hangs the slice: it is dropped and logged.

Several units of a slice can report errors in the same cycle. The slice queues every report of a
cycle, with its set and way, and sends the queued reports on the event port one per cycle, oldest
first. Reports of the same cycle are queued in the order tag, data, core write data, I/O write data, ack, directory, memory, ingress, pool, suspect table overflow (``ErrSuspectFull``), suspect table deletion (``ErrSuspectDelete``), data buffer, so the reports of one unit keep their order. A bad core write-data line and a bad I/O write beat in the same cycle therefore give two ``ErrBadWriteData`` reports. The queue holds eight reports. A
report that arrives while it is full is dropped and counted in the slice's ``SLICE_ERR_DROPPED``
register, which the register map document describes (section Slice status).

When the reports of a cycle need more slots than are free, the free slots go to the reporting units in rotating order over the list above. The rotation starts at the unit after the last one served in the previous cycle with drops, and at the tag unit after reset. Under a steady flood every unit therefore has its reports queued in turn. The reports that are taken still enter the queue in the order above. Every dropped report is counted exactly.

A tag entry with an uncorrectable error is not used again until reset. If it held a pool pointer, that pool
entry stays taken and counted in ``POOL_USED`` of the line's partition until reset.

Suspect table
~~~~~~~~~~~~~

Each slice keeps a suspect table of 16 entries. Every corrected tag, data or pool error (codes 1, 3 and 5) records its set and way there; a pool error records the way whose tag entry points at the vector. The third correctable error on one entry within a window of at least 2\ :sup:`20` cycles (and less than 2\ :sup:`20` + 2\ :sup:`16`) from its first requests the deletion of that entry. The table holds the request until the maintenance tracker takes it, and then frees the table entry. An entry whose window has passed is free, unless its deletion is still waiting, because such an entry never expires. Every corrected report reaches the table, including one that the full error queue drops, and reports of one cycle reach it in the order of the error queue, so up to three reports of one cycle can count on one entry. When all 16 entries are live, the new error is dropped, counted in ``SLICE_SUSPECT_OVERFLOW`` and logged as ``ErrSuspectFull`` with its set and way. When several reports of one cycle are dropped, each is counted, and the first is logged. The table offers its ``ErrSuspectFull`` to the error queue as a source of its own, and it never waits for a slot, so when the table drops reports in consecutive cycles, each of those cycles offers one report, and a report that the full queue does not take is counted in ``SLICE_ERR_DROPPED``. A deletion that the table requests is reported as ``ErrSuspectDelete`` with the set and way of the entry, after its EvDeleted and through the error queue, so software can add the entry to its deletion list. The entries are readable through the registers.

Line deletion
~~~~~~~~~~~~~

An entry is deleted by a register command, by the suspect table or after it is found uncorrectable (see Errors), and restored only by a register command. A deleted entry is never allocated, by a core miss, a stash or a fill. Deletions run one at a time on the slice's maintenance tracker. Each source holds its requests until the maintenance tracker takes them, so no request is ever dropped, and no operation waits for the maintenance tracker. The tracker takes the deletions of uncorrectable entries whose holder has retired first, then the suspect table's, then register commands in the order in which they were written. A deletion of a set and way follows these rules, which the protocol models check:

#. The deletion-map bit is set first, so from then on no allocation picks the entry.
#. The deletion then takes a place in the admission order of the entry's line. It waits until the requests admitted before it that hold the way or whose line is the entry's line have retired. A request admitted after it that finds its line in the entry waits until the deletion is done, and then misses.
#. The private holders are invalidated with SnpInvalidate, dirty or owned data is written to memory through the writeback entry kept for deletions, and the tag entry is invalidated. An EvDeleted names the set and way.
#. A fill that was already under way when the bit was set completes and is then flushed by the deletion.

A deletion of an invalid entry that is not deleted sets the bit, reports EvDeleted and completes. A deletion of an entry that is already deleted completes with ``DONE``, reports no second EvDeleted and changes nothing else. An entry of a set whose map row is uncorrectable does not count as already deleted here, so its deletion runs as above. A restore clears the bit and writes the tag entry invalid with good check bits, and the entry can be allocated from the next request on. A restore of an entry that is not deleted completes with ``DONE`` and changes nothing. A line lost with an uncorrectable tag entry stays counted in its partition's occupancy, and its pool entry stays taken, until reset, even after a restore. A deletion or restore command for a set whose map row is uncorrectable writes the row with every other way deleted.

Registers
---------

The register map is given in the register map document, and software sees it through the C header ``sw/include/kls_regs.h``. Configuration changes take effect immediately. Each operation reads the configuration once. A lowered pool quota stops new pool credits from the second cycle after the register write. Pool entries and credits that the partition already holds stay until they are freed or returned, so until then the partition can hold more pool entries than its new quota, and a credit granted in those two cycles can still take an entry. A lowered stash quota or a cleared permission bit applies to the I/O writes whose deciding pass comes after the register write, and stashed lines already in the set stay.

Features not yet served
-----------------------

Every feature of the block is built.
