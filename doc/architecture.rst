Architecture
============

kalsilite-llc is an inclusive last-level cache made of independent slices. A slice holds the lines that the slice hash outside the cache sends to it, with its own tag pipeline, data array, directory, trackers and AXI4 master. The top level adds the register block, which serves all slices through one APB4 port, and a reset synchronizer. The interface specification gives everything that is visible at the ports. This document describes how a slice works inside.

Block diagram
-------------

::

                 core req   I/O req                      APB4
                    |          |                          |
               +----v----------v----+               +-----v-----+
               |      kls_ingress   |  config       |  kls_regs |
               |  64-entry buffer,  |<--------------|  control, |
               |  WDRR arbiter      |               |  counters |
               +---------+----------+               +-----^-----+
                         | admission                      | events
               +---------v----------+   snoops   +--------+-------+
               |    kls_tracker     |----------->| kls_directory  |--> snoop
               | 48 trackers, order |<-----------| acks, CompAck  |<-- snoop ack
               +---------+----------+   acks     +----------------+
                 passes  |   ^ results
               +---------v---+-------+           +----------------+
               |    kls_tag_pipe     |---------->|  kls_rsp_out   |--> core data
               | S0..S5, tags, dir,  |           |  hit buffer,   |--> core rsp
               | replacement, map    |           |  miss lines    |
               +---+-------------+---+           +----------------+
                   |             |
           +-------v------+  +---v-----------+   +----------------+
           |kls_data_array|  | kls_mem_port  |<->| kls_line_buf   |
           | 4 banks,     |  | writeback buf,|   | 48 lines       |
           | SECDED       |  | AXI4 master   |   +----------------+
           +--------------+  +-------+-------+
                                     | AXI4
                                     v

Units of a slice
----------------

==================  ===========================================================================
Unit                Job
==================  ===========================================================================
kls_ingress         shared request buffer with per-partition virtual queues, ready bits,
                    tracker credits, weighted deficit round robin, admission
kls_tracker         48 trackers, same-line order, issue of passes, pulls, waits, retirement,
                    with kls_tracker_order (age order, pass and retirement pickers),
                    kls_tracker_wb (writeback commits) and kls_tracker_send (pulls, pulled
                    data, miss lines)
kls_tag_pipe        the six-stage pipeline over the tag, replacement and deletion-map arrays
kls_partition       way masks, occupancy bounds, per-partition tree pseudo-LRU, victim choice
kls_data_array      four single-port banks of 288 bits, SECDED per 64-bit word
kls_line_buf        one line buffer per tracker, written by memory, pulled data, acks and
                    writeback entries
kls_mem_port        writeback buffer, pending-write table, AXI4 master
kls_directory       snoop issue, ack collection, CompAck intake (and the sharer pool)
kls_rsp_out         response buffer and the core data and response channels
kls_delete          initialization sweep (and line deletion)
kls_regs            APB4 registers, error logs, interrupt, counters
==================  ===========================================================================

Every array over 4,096 bits is placed through the RAM wrappers in ``rtl/lib``, which tile the platform's memory macros. The mapping is described in the RAM mapping document.

Request flow
------------

A request enters the ingress buffer and waits in the virtual queue of its partition. The arbiter grants one request per cycle among the partitions whose oldest request has a tracker credit. The granted request is admitted: it takes a free tracker, which holds it until it retires, so nothing is ever sent back to the ingress.

In the cycle after admission, the tracker compares the new line address with every active tracker. If an earlier tracker holds the same line, the new one links behind the youngest of them and waits until it retires. This puts all requests to one line in admission order, whatever their source, and it avoids the loop in which two requests that wait for pulled data would each wait for the other. A WriteBack first makes a lookup pass, which holds its way so that no miss can choose the line as a victim, and only then sends its pull. When the line has arrived in its line buffer, a second pass writes it if the sender still owns the line.

The tag pipeline takes one operation per cycle. The tracker offers newly admitted requests and other passes (fills, completions and wake-ups, oldest first) in turn, so streaming partitions cannot take every slot from new requests. During the initialization sweep only sweep operations run.

============  ================================================================================
Stage         Work
============  ================================================================================
S0            pick an operation and drive the array read addresses
S1            arrays return tag, replacement and deletion-map rows; the line address is compared
              with the trackers' victims, the writeback entries and the pending memory writes
S2            SECDED check and correction of tags and map, tag compare
S3            hit way, victim choice, directory decision, resource and hazard checks, then
              commit or sleep
S4            write tag with directory, replacement and map rows; one data-array access; memory
              read and snoop issue
S5            data out with SECDED correction; response and victim data
============  ================================================================================

The pipeline never stalls. An operation that lacks a resource at S3 (a response slot, a writeback entry, a snoop slot) commits nothing and sleeps in its tracker until a unit of that resource frees, which wakes the oldest sleeper. Each array is written only at S4. An operation that read its set up to four cycles before a write to that set receives the write through a bypass, so operations to one set can follow each other on consecutive cycles.

A read hit takes one pass. Its data goes from S5 into the response buffer and out on the core data channel as a whole line. A miss chooses a victim at S3, and S4 sends the memory read at once. Read beats collect in the tracker's line buffer. When the line is complete and the victim's eviction is done, a fill pass writes data, tag and directory, and the line is sent to the requester. When both hit data and miss lines wait, the data channel alternates between them.

Every data response and upgrade completion is followed by the core's CompAck, and the tracker keeps the line locked until then. A later snoop can therefore never overtake the data on the ring.

Directory
---------

Each tag entry holds the directory state of its line: none, an owner pointer, an 8-bit vector over four-core clusters, or (with the sharer pool) a pointer to a 32-bit sharer vector. The first reader of a line that no core holds becomes its owner. A read of a line owned by another core first snoops the owner (SnpShared for ReadShared, SnpInvalidate for ReadUnique), and no data leaves until the ack arrives. Dirty ack data is sent to the requester and written to the array by a completion pass before the tracker retires. ReadUnique and upgrades invalidate every other holder and collect all acks before the owner pointer is set.

An upgrade is answered without data only when the directory names the requester exactly, because a cluster bit cannot show that the core still holds the line. A WriteBack is accepted only when the entry's owner pointer names the sender. A WriteBack in any other state is completed and its data dropped, because the sender lost the line to a snoop and newer data may already be in the slice.

Victims and writebacks
----------------------

A victim with private holders is invalidated in them with SnpInvalidate. A dirty or owned victim reserves a writeback entry at S3, the S5 read of the victim goes into it, and dirty ack data overwrites it. An owned victim whose copy in the slice is clean and whose acks bring no data frees its entry without a memory write. Of the 16 writeback entries, four are kept for evictions and one for deletion flushes.

A writeback entry frees after its last W beat. The line address stays in a 48-entry pending-write table, indexed by AWID, until the B response, and a read of that line waits until then. Writes leave in commit order, and a write waits while an earlier write of its line is in the table, so writes to one line never overlap on AXI.

A read that misses and finds its line still in a writeback entry takes the data from there. The entry compare runs at S1 and gives the newest entry of the line. At S4 the miss sends the entry index to the memory port instead of a memory read. The port copies the whole line with its poison bits from the entry into a register, the line buffer takes it as a fourth source, and the port reports the line readable three cycles after S4, as for a memory read. The copy needs no lock on the entry. The entry was committed when S1 compared it, and its data changes only after it frees, is reserved again at S3 and takes victim data at S5, which is never before the copy. An entry that an eviction still fills belongs to an active tracker, so the read sleeps behind that tracker instead. A read that hits in the slice ignores the entries, because a copy in the slice is never older than an entry of its line. S2 marks the reads that may forward, so the S3 decision only masks the waits on the entry and on a pending write with that flag.

A read that finds no way that its partition may allocate is served from memory without allocation. If it is a ReadUnique or an upgrade, the core returns the written line with its CompAckData into a writeback entry reserved beforehand, and the slice writes it to memory.

Partitions and replacement
--------------------------

Each partition has a way mask, a minimum and a maximum occupancy per slice, reserved and maximum trackers, reserved and maximum ingress entries, a weight, a pool quota, a stash quota and a row of the stash permission matrix. The owner partition is stored in every tag entry, and occupancy counts the valid lines of each partition.

The victim for partition p is chosen from the ways in p's mask that are neither deleted nor held. At its maximum, p may replace only its own lines. Otherwise invalid ways come first, then any line except those of other partitions at or below their minimum. p's own tree pseudo-LRU picks among what is left. The replacement array holds one tree per partition in every set and has no check bits, because a flipped bit only changes a victim choice. Occupancy is updated at the allocation decision, so lines in flight are counted.

Errors
------

The fault model separates transient upsets in flops and arrays from permanent defects, and the deletion path follows the order detect, isolate, then reconfigure. Both are taken from the Ph.D. thesis on fault-tolerant system state synchronization and recovery (section 2.2.3 on single event effects, section 2.6.2 on repair of permanent faults and section 2.7 on recovery of the system state). Its FPGA reconfiguration and triplication schemes do not apply to this block. Tags, data, pool vectors and deletion-map rows carry SECDED codes. A correctable error is corrected on the fly and reported. Uncorrectable data is returned poisoned and stays poisoned. An uncorrectable tag error is fatal for its entry.

Budgets
-------

=====================================  =========================================================
Budget                                 Figure
=====================================  =========================================================
Clock                                  320 MHz (3.125 ns), one clock, ASAP7 slow corner
Read hit, acceptance to data           at most 14 cycles
Pipeline issue                         one operation per cycle
Passes per operation                   hit 1, WriteBack 2, miss 2, owned or snooped line 2
Memory reads in flight                 38 at 150 cycles of latency and one line per 4 cycles
Writeback entries, pending writes      16, 48
=====================================  =========================================================
