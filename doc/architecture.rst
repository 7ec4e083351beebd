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
                    with kls_tracker_order (age order, pass deficits, pass and retirement pickers),
                    kls_tracker_wb (writeback commits) and kls_tracker_send (pulls, pulled
                    data, miss lines)
kls_tag_pipe        the six-stage pipeline over the tag, replacement and deletion-map arrays
kls_tag_decide      the S3 decision of the tag pipeline
kls_pool_port       sharer pool vectors and free list, read at S1 and written at S4
kls_wb_bound        writeback entries that each partition's no-allocate unique reads hold
kls_partition       way masks, occupancy bounds, per-partition tree pseudo-LRU, victim choice
kls_stash           stash permission and per-set stash count of an I/O write, at S2
kls_data_array      four single-port banks of 288 bits, SECDED per 64-bit word
kls_line_buf        one line buffer per tracker, written by memory, pulled data, acks,
                    writeback entries, I/O write beats and array lines for I/O reads
kls_io_wdata        I/O write beats into the line buffers, beat count per tracker
kls_io_rsp          I/O pulls, completions and read data beats
kls_mem_port        writeback buffer, pending-write table, AXI4 master
kls_directory       snoop issue, ack collection, CompAck intake
kls_rsp_out         response buffer and the core data and response channels
kls_delete          initialization sweep and the queue of maintenance commands
kls_maint           maintenance sequencer: map passes, deletions, restores, entry reads and
                    background evictions on the maintenance tracker
kls_suspect         suspect table of ways with repeated correctable errors
kls_err_queue       error reports of every unit, queued for the event port, drop count
kls_regs            APB4 registers, error logs, interrupt, counters
==================  ===========================================================================

Every array over 4,096 bits is placed through the RAM wrappers in ``rtl/lib``, which tile the platform's memory macros. The mapping is described in the RAM mapping document.

Request flow
------------

A request enters the ingress buffer and waits in the virtual queue of its partition. The arbiter grants one request per cycle among the partitions whose oldest request has a tracker credit. The granted request is admitted: it takes a free tracker, which holds it until it retires, so nothing is ever sent back to the ingress.

The registered ready bits of the ingress are computed one cycle ahead for every outcome of the cycle that can follow: no arrival, or one or two arrivals into each partition, and none, one or two shared entries taken. The arrivals of the cycle only select among these outcomes, and the alternate opening of the core and I/O ports when one request fits is applied after that select, so the request port's payload never reaches the adders of the ready path. This was checked against the previous ingress, which added up the arrivals first, by running both in lockstep on random traffic with limit changes in mid-traffic and resets, for 16 million cycles on the small build with two seeds and on the full build with one, without a difference. That comparison bench is not kept in the repository, because it held a copy of the previous design.

In the cycle after admission, the tracker compares the new line address with every active tracker. If an earlier tracker holds the same line, the new one links behind the youngest of them and waits until it retires. This puts all requests to one line in admission order, whatever their source, and it avoids the loop in which two requests that wait for pulled data would each wait for the other. A WriteBack first makes a lookup pass, which holds its way so that no miss can choose the line as a victim, and only then sends its pull. When the line has arrived in its line buffer, a second pass writes it if the sender still owns the line.

The tag pipeline takes one operation per cycle, and the partitions share it by their ``PART_WEIGHT``, as they share the admissions. Each partition has a deficit of passes. A new round adds the partition's weight to it (zero counts as one), up to twice the weight, and every pass lowers it by one. The tracker first offers the passes of partitions whose deficit is above one round's weight, then those of partitions with any deficit left, and then any ready pass. A new round begins when a pass goes while no ready pass has a deficit behind it. A partition that leaves part of its share unused therefore goes ahead of the others until it has caught up, so a light partition keeps its latency beside partitions that keep the pipeline busy, and no partition is ever held back while the pipeline has a free slot. A pass is charged to its partition in the cycle after it is picked, so a partition can take one pass beyond its deficit.

Within the chosen group the tracker offers newly admitted core requests and other passes (I/O requests, fills, completions and wake-ups, oldest first) in turn, so streaming traffic cannot take every slot from new requests. An I/O request counts with the other passes because a stash becomes ready only when its write data has arrived, long after its admission, and in the age order of new requests it would go ahead of every core request admitted meanwhile. The age order of the trackers is a full order from reset on, so the oldest ready tracker is always a single one, and its one-hot pick selects the pass record without a priority encoder. During the initialization sweep only sweep operations run.

============  ================================================================================
Stage         Work
============  ================================================================================
S0            pick an operation and drive the array read addresses
S1            arrays return tag, replacement and deletion-map rows; the line address is compared
              with the trackers' victims, the writeback entries and the pending memory writes;
              pool vector read
S2            SECDED check and correction of tags and map, tag compare, compares for S3
S3            hit way, victim choice, directory decision, resource and hazard checks, then
              commit or sleep
S4            write tag with directory, replacement and map rows; one data-array access; memory
              read and snoop issue
S5            data out with SECDED correction; response and victim data
============  ================================================================================

S3 is the longest stage, so S2 makes every compare whose inputs it already has. It compares the tag with the bypassed row and also with the row that the operation now in S3 will write, including that operation's fill or initialization, so S3 only chooses between two hit vectors. S2 also compares the set with that of S3, adds the ways and victims that S5 and the stage after it will hold, and decodes the way of a fill or completion pass. The victim choice reads registered flags instead of the occupancy counters. For each partition there is an "at maximum" and an "at or below minimum" flag for each change that the operation in S4 can make to its count (an allocation, a release or none), computed from the next count and the next limits, and S3 picks one by the registered S4 decision. A write to the limit registers therefore reaches the flags in the same cycle as the limits. The writeback buffer likewise counts its free entries without the reservation that S3 makes in the same cycle, and its availability flags leave out the entry reserved in the cycle before.

The pipeline never stalls. An operation that lacks a resource at S3 (a response slot, a writeback entry, a snoop slot) commits nothing and sleeps in its tracker until a unit of that resource frees, which wakes the oldest sleeper. Each array is written only at S4. An operation that read its set up to four cycles before a write to that set receives the write through a bypass, so operations to one set can follow each other on consecutive cycles.

A read hit takes one pass. Its data goes from S5 into the response buffer and out on the core data channel as a whole line. A miss chooses a victim at S3, and S4 sends the memory read at once. Read beats collect in the tracker's line buffer. When the line is complete and the victim's eviction is done, a fill pass writes data, tag and directory, and the line is sent to the requester. When both hit data and miss lines wait, the data channel alternates between them.

Every data response and upgrade completion is followed by the core's CompAck, and the tracker keeps the line locked until then. A later snoop can therefore never overtake the data on the ring.

Directory
---------

Each tag entry holds the directory state of its line: none, an owner pointer, an 8-bit vector over four-core clusters, or (with the sharer pool) a pointer to a 32-bit sharer vector. The first reader of a line that no core holds becomes its owner. A read of a line owned by another core first snoops the owner (SnpShared for ReadShared, SnpInvalidate for ReadUnique), and no data leaves until the ack arrives. Dirty ack data is sent to the requester and written to the array by a completion pass before the tracker retires. ReadUnique and upgrades invalidate every other holder and collect all acks before the owner pointer is set.

An upgrade is answered without data only when the directory names the requester exactly, by its owner pointer or its bit in a pool vector, because a cluster bit cannot show that the core still holds the line. A WriteBack is accepted only when the entry's owner pointer names the sender. A WriteBack in any other state is completed and its data dropped, because the sender lost the line to a snoop and newer data may already be in the slice.

Sharer pool
-----------

The pool is built as two units. ``kls_pool`` holds the vectors and the free list inside the tag pipeline, behind ``kls_pool_port``, and ``kls_pool_credit`` keeps the credits in ``kls_core``.

``kls_pool`` holds the sharer vectors of one slice, 1,024 in the full build and 256 in the small build. Each entry is a vector with one bit per core of the build and its SECDED check bits, stored in a ``kls_ram_1r1w`` array. A read returns the corrected vector in the second cycle after the index is given, together with a corrected and an uncorrectable flag. An uncorrectable vector is returned as every core. The pipeline should then leave the entry unwritten, so that it keeps counting as every core (Protocol models, Rules the specification must state, rule 12). A write replaces a whole entry at S4. A read in the same cycle as a write of the same entry returns the old vector, so the pipeline bypass must carry pool writes as it carries tag writes.

The free list hands out an index without searching the array. Indices that were never used since reset come from a counter, so the pool needs no initialization sweep. A freed index enters a four-entry ready queue in the next cycle when the queue has room. Otherwise it is written to a spill array, which holds one index per entry, and is fetched back as the queue drains. The spill array is 1,024 x 10 bits in the full build (eight ``fakeregfile_128x64`` macros per slice) and flip-flops in the small build. An index is taken at the S3 commit. It is freed when the pass that frees it reaches S4, one cycle after that pass commits, and the free count changes in the cycle after the take or the free. From the second cycle after reset, the ready queue is never empty while an index is free that was never used or was freed two or more cycles earlier.

``kls_pool_credit`` keeps, for each partition, its quota from ``PART_QUOTAS.POOL``, the entries it holds and the credits it has outstanding, and for the slice a spare count of free entries that no credit claims. A credit is granted at admission only while the partition's held entries and credits are below its quota and the spare count is above zero, so every credit finds an entry at S3. The grant is a registered bit per partition (``available_o``), which already counts the events of the cycle before, and the grant only selects one of these bits. Quotas that add up to more than the pool are therefore served in admission order. The quota inputs are registered, and a change affects grants from the second cycle after it. A quota lowered below what a partition already uses stops its grants, and its held entries and credits stay until they are freed or returned.

The two units are kept in step by their wiring. Each index taken from ``kls_pool`` must be a credit conversion of ``kls_pool_credit`` in the same cycle, and each index freed must be an entry-freed event in the same cycle. A credit must be converted no earlier than the second cycle after its grant, which the path from admission to S3 always meets. The held counts feed the ``POOL_USED`` counters.

In the pipeline, a take and its conversion happen at the S3 commit, because S3 writes the taken index into the tag entry. Frees and credit returns are registered and reach both units at S4, one cycle after the commit, which keeps the credit arithmetic off the S3 path. A late free only delays a grant, so every credit still finds an entry. The tag pipeline keeps one credit bit per tracker, set by the grant at admission and cleared when the pass that returns or converts the credit reaches S4. Pool entries are counted against the partition of their line, so a ReadShared draws an entry only for a line of its own partition.

The vector must be at S3 for the decision, so it is read at S1. ``kls_pool_port`` compares the line with the raw tag entries that leave the tag array at S1 and reads the pool index of the matching way. At S2 it checks that index against the corrected and bypassed entry, and takes the vector from the pool write of S4 or of the two cycles before when one matches, because the RAM read did not see them. The write of the operation in S4 during S3 never touches the entry of a line in S3, since both would be passes on the same line. If the index read at S1 was stale or carried a bit error, S2 finds no vector and the pass is retried, after its corrected tag entry has been written back.

A victim under a pool pointer is chosen at S3, too late for that read. Its vector is read at S4 on the same port, which then wins over the read of S1, and its SnpInvalidate leaves two cycles after S4 with exactly the recorded cores. The snoop slot is reserved at S3 as for any snoop, and the directory counts such held slots when it offers new ones. A pass whose own snoop would leave in that cycle is retried. The victim's entry stays taken until the fill pass that replaces the victim frees it, so the event port never shows two lines under one entry.

Pool errors are reported two cycles after S4 for both the line and the victim. A corrected vector is written back by the pass that reads it. An uncorrectable vector reads as every core and is never written, so it is reported at every use until its entry is freed. A pool pointer in a tag entry with an uncorrectable error is lost with the entry, so its pool entry stays taken, and counted against its partition, until reset.

====================  ===  =======================================================
``kls_pool`` port     Dir  Description
====================  ===  =======================================================
read_i                in   read the entry at ``read_index_i``
read_valid_o          out  vector valid, two cycles after ``read_i``
read_vector_o         out  vector over every core, all ones when uncorrectable
read_corrected_o      out  a single-bit error was corrected (``ErrPoolCorrected``)
read_uncorrectable_o  out  uncorrectable error (``ErrPoolFatal``)
write_i               in   write ``write_vector_i`` to ``write_index_i``, at S4
take_valid_o          out  an index is ready in ``take_index_o``
take_i                in   take the ready index, at the S3 commit
free_i                in   free ``free_index_i``, at S4
free_count_o          out  free entries, registered
====================  ===  =======================================================

========================  ===  ===================================================
``kls_pool_credit`` port  Dir  Description
========================  ===  ===================================================
quota_i                   in   quota of each partition, 11 bits
available_o               out  registered credit bit of each partition
request_i                 in   credit request at admission, for ``request_part_i``
grant_o                   out  credit granted
return_i                  in   credit of ``return_part_i`` returned unused
convert_i                 in   credit of ``convert_part_i`` converted to an entry
free_i                    in   entry of ``free_part_i`` freed
held_o                    out  entries held by each partition, 11 bits
========================  ===  ===================================================

The core testbench ``dv/unit/core/tb_core.sv`` (``core_tb`` and ``core_tb_verilator``) runs the pool in the slice core. Its cases ``pool_draw``, ``pool_upgrade``, ``pool_evict``, ``pool_errors`` and ``pool_victim`` follow the pool rules of the interface specification one by one, and ``random_pool`` and ``random_pool_wide`` run random traffic with pool quotas. At the end of every case it checks each pool vector against the private caches of its own core model, and each partition's ``POOL_USED`` count against the lines under pool pointers.

The testbench ``dv/unit/dir/tb_pool.sv`` drives both units together as the pipeline would and compares every output in every cycle with its own model of the free list, the vectors and the credits. It runs as ``dir_pool`` and ``dir_pool_verilator`` on the small build and as ``dir_pool_full`` on the full build (``python3 dv/run_tests.py --filter 'dir_pool*'``).

Victims and writebacks
----------------------

A victim with private holders is invalidated in them with SnpInvalidate. A dirty or owned victim reserves a writeback entry at S3, the S5 read of the victim goes into it, and dirty ack data overwrites it. An owned victim whose copy in the slice is clean and whose acks bring no data frees its entry without a memory write. Of the 16 writeback entries, four are kept for evictions and one for deletion flushes.

A writeback entry frees after its last W beat. The line address stays in a 48-entry pending-write table, indexed by AWID, until the B response, and a read of that line waits until then. Writes leave in commit order, and a write waits while an earlier write of its line is in the table, so writes to one line never overlap on AXI.

A read that misses and finds its line still in a writeback entry takes the data from there. The entry compare runs at S1 and gives the newest entry of the line. S2 reads that entry's slot of the data buffer, S3 corrects the line into a register, and at S4 the miss sends it to the memory port instead of a memory read. The port registers the line with its poison bits, the line buffer takes it as a fourth source, and the port reports the line readable three cycles after S4, as for a memory read. The copy needs no lock on the entry. The entry was committed when S1 compared it, and a new line reaches its slot only after the entry frees, is reserved again at S3 and takes victim data at S5, which is never before the S2 read. A write still on its way to the slot at S2 makes S3 retry the read. An entry that an eviction still fills belongs to an active tracker, so the read sleeps behind that tracker instead. A read that hits in the slice ignores the entries, because a copy in the slice is never older than an entry of its line. S2 marks the reads that may forward, so the S3 decision only masks the waits on the entry and on a pending write with that flag.

A read that finds no way that its partition may allocate is served from memory without allocation. If it is a ReadUnique or an upgrade, the core returns the written line with its CompAckData into a writeback entry reserved beforehand, and the slice writes it to memory. The lookup pass reports the read as an EvNoAlloc at S4.

``kls_wb_bound`` keeps the limits of four such entries per partition and seven in all. It marks each entry that a no-allocate unique read reserves at S3, with the partition, and releases the mark when the writeback buffer shows the entry free again. It keeps the count of marked entries of each partition, and the total, in registers that the one reservation and the releases of each cycle step, and compares the registered counts with the limits. The flags therefore include the reservation of the cycle before, so two passes in consecutive cycles never both take the last entry, and no sum over the entries lies on the path from the S3 decision. A pass that meets a limit sleeps as if no entry were free, but with its own sleep reason. The trackers that sleep for that reason wake when an entry of their partition frees, or when any marked entry frees while all seven were taken. They do not take the wake-ups of the shared entries, so a flooding partition does not keep the other partitions' passes out of S0.

Data buffer
-----------

The line buffers of the trackers and the data of the writeback entries are to share one data buffer per slice, ``kls_data_buf``. The slice keeps the writeback entries' data there. The trackers' slots are not connected yet, so the line buffers are still the flip-flops of ``kls_line_buf``. The buffer holds 64 line slots: slot t belongs to tracker t (0 to 47) and slot 48 + e to writeback entry e. The slots are stored in four banks, and bank b holds beat b of every slot, so beats of different index move in parallel and a whole line can be read in one cycle. Each bank is a 64 x 289-bit ``kls_ram_1r1w``, which the RAM wrapper builds from ``fakeregfile_64x64`` macros. A bank word is one beat as four 72-bit SECDED code words (64 data bits and 8 check bits each, the code of the data array) with a poison bit beside them. The buffer encodes a beat at its bank's write port and corrects it at every reader, so an upset in the buffer is corrected or poisoned on the way out like an array error. Its reports go to the error queue as ``ErrBufCorrected`` or ``ErrBufPoisoned``, with the slot in the set field and the reader in the way field. Only the staging registers and small queues around the banks are flip-flops.

Each bank takes one write and one read per cycle. A line write has no fixed cycle: it completes bank by bank, each beat when its bank's write port is free, so a line never takes all four write ports at once and never stops a beat stream. The writes come from four places:

* Memory read beats and I/O write beats, each in a two-entry queue per bank. The ready of the AXI R channel and of the I/O write-data channel is to follow the queue of the bank that the beat goes to, once the trackers' slots are connected.
* Pulled core lines, in a skid register of one line, for the trackers' slots.
* The line queue, four lines deep. It takes the victim lines of the S5 read, the lines that the writeback commit unit copies from a tracker's line buffer into an entry (an I/O write or a no-allocate line that becomes a memory write), and the snoop-ack data for the entries. When an S5 line, a copied line and an ack line arrive in one cycle, they enter in that order. Each bank writes the queue's lines in queue order, so a slot receives its lines in the order in which they were produced.

The line queue must never refuse a line. A victim's space is reserved at S3 with the operation's other resources, and S3 reserves only while two entries are free. A pass that finds too little room retries at once, because the queue drains one line in every cycle in which it holds one. The commit unit reserves for a copy only while three entries are free, so a copy and a victim can reserve in one cycle, and it writes the copy in the next cycle. A victim line that comes after the entry's ack data is dropped, and its reservation is given back. Ack lines take no reservation, because an ack can arrive at any time after its snoop has left. Instead, the line queue writes ahead of every other source in every bank, so it drains one line in every cycle in which it holds one. With at most one ack line a cycle, the entry that S3 leaves free is therefore always there for it.

A slot counts as complete only when every write into it has reached its bank. No reader of the buffer starts on a slot before that.

The pipeline read takes all four banks in one cycle. A read that forwards from a writeback entry reads the entry's slot at S2, from the entry that its own S1 compare found, and the bank words are corrected at S3 into a register that S4 sends to the memory port. A retried pass compares again, so it never reads a slot that was freed and reused in between. No buffer output reaches the data-array write port or an encoder in the cycle in which it is read. The errors of the pipeline read are reported only when the pass goes ahead. The AXI W channel reads bank by bank behind the pipeline read. The memory port requests an entry's line when the entry commits its write, in commit order, and a line's beats wait for its write address, so an entry never frees before its write is issued. Two lines wait in the reader's output positions, so a lost arbitration cycle leaves no gap on the channel.

These parts of the buffer's design are not built yet:

* the trackers' slots, with their memory, pulled, I/O and ack writes, and the core data and I/O response readers,
* fill and completion passes that read their own slot at S2,
* copies between slots made by pipeline passes instead of the commit unit,
* the staging of every corrected hit line in its tracker's slot.

Unit behaviour at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

This section gives what a testbench needs to model ``kls_data_buf`` from its ports. Slot numbers run from 0 to 63 in the small and full builds, banks and beat indices from 0 to 3. All ready and status outputs are driven from flip-flops, except ``slot_busy_o`` and the data outputs of the pipeline read, which are decoded from flip-flops and RAM outputs without any input of the same cycle.

=====================  ===  ====================================================================
Port group             Dir  Description
=====================  ===  ====================================================================
``rbeat_*``            in   memory read beat: slot, beat index, data, poison
``rbeat_ready_o[b]``   out  the memory beat queue of bank b has a free entry
``iobeat_*``           in   I/O write beat: slot, beat index, data, poison
``iobeat_ready_o[b]``  out  the I/O beat queue of bank b has a free entry
``cline_*``            in   pulled core line: slot, four beats, four poison bits
``cline_ready_o``      out  the skid register is empty
``line_avail_o``       out  at least two line-queue entries are neither filled nor reserved
``line_avail2_o``      out  at least three line-queue entries are neither filled nor reserved
``line_reserve_i``     in   line-queue entries reserved in this cycle for S5 lines, 0 to 2
``line_release_i``     in   one reservation given back unused
``pline_*``            in   S5 line into the line queue: slot, four beats, four poison bits
``fline_*``            in   second S5 line of the cycle (a forwarded line), behind ``pline``
``aline_*``            in   snoop-ack line into the line queue, last of the cycle, no reservation
``slot_busy_o``        out  per slot, a write is still on its way to the banks
``pipe_rd_valid_i``    in   pipeline read of the whole slot ``pipe_rd_slot_i``
``pipe_rd_stored_o``   out  poison bits stored with the four beats of ``pipe_rd_slot_i``
``pipe_rd_data_o``     out  corrected line of the pipeline read, in the next cycle only
``pipe_rd_poison_o``   out  stored poison bits or uncorrectable beats of that read
``pipe_rd_used_i``     in   in the cycle after a pipeline read, report that read's errors
``core_rd_*``          in   request of a whole line for the core data channel
``core_out_*``         out  whole line with four poison bits, valid-ready
``w_rd_*``             in   request of a line for the AXI W channel
``w_out_*``            out  beats 0 to 3 with poison and last, valid-ready
``io_rd_*``            in   request of a line for the I/O response
``io_out_*``           out  beats 0 to 3 with beat index, poison and last, valid-ready
``error_*``            out  ECC error report: uncorrectable flag, slot and reader
=====================  ===  ====================================================================

A memory beat transfers in a cycle in which ``rbeat_valid_i`` and ``rbeat_ready_o[rbeat_index_i]`` are both high, and an I/O beat in the same way on the ``iobeat`` ports. A ready bit is high when its bank's queue held fewer than two beats at the start of the cycle, so a beat that leaves the queue in a cycle frees its entry for the next cycle. A pulled line transfers when ``cline_valid_i`` and ``cline_ready_o`` are high. ``cline_ready_o`` falls in the cycle after a transfer and rises in the cycle after the last of the line's four beats is written.

The line queue is never refused. ``line_reserve_i`` may be 1 only in a cycle in which ``line_avail_o`` is high, and 2 only in a cycle in which ``line_avail2_o`` is high. Each line written on ``pline`` or ``fline`` uses one reservation made in an earlier cycle, and ``line_release_i`` returns a reservation that will not be used. A line on ``aline`` uses no reservation, and at most one arrives per cycle. The lines of one cycle enter the queue in the order ``pline``, ``fline``, ``aline``. An entry counts as free from the cycle after its fourth beat is written, and the two availability flags count the entries that are neither filled nor reserved, from flip-flops.

Each bank writes at most one beat per cycle. When several wait for one bank, the line queue goes first, then the memory beat queue, then the I/O beat queue, then the skid register. In every cycle, each bank writes the next line-queue beat that it has not written, so the line queue drains one line per cycle. Beats of one source reach a bank in the order in which they transferred, and the line queue writes its lines in queue order in every bank, so lines written through it land in each slot in the order in which they entered. Writes of two different sources to one slot are not ordered against each other, and a user must not have such writes outstanding at the same time.

``slot_busy_o[s]`` is high from the cycle after a write to slot s transfers until the cycle in which the last such write is written to its bank, that cycle included. A read of a slot in a cycle in which its busy bit is low returns every write that transferred before that cycle. A line-queue reservation does not make a slot busy.

The pipeline read (``pipe_rd_valid_i``) reads all four banks of ``pipe_rd_slot_i`` in its cycle, and ``pipe_rd_stored_o`` gives the poison bits stored with that slot's beats in the same cycle, from flip-flops. ``pipe_rd_data_o`` and ``pipe_rd_poison_o`` are valid in the next cycle only. A read of a busy slot returns the beats that have reached their banks, so the user must read only slots that are not busy when it uses the line. The S3 read always takes the read ports of all four banks, and the bank readers lose that cycle.

The three bank readers (core data, AXI W and I/O read data) each take requests for a whole slot on a valid-ready port whose ready is high while the reader's two-entry request queue has room. A reader serves its requests in order. For the oldest request, it may read any beat that it has not read yet, in any bank, several in one cycle. It reads beat b in a cycle in which the slot is not busy, no S3 read takes the banks, it wins bank b's round robin among the readers that want that bank, and its output keeps fewer than two beats at position b, counting a beat on its way. A reader therefore catches up after a cycle lost to an S3 read. The core reader offers a whole line once all four positions hold a beat. The W and I/O readers send beats 0 to 3 of each line in order on their ``out`` ports, one per transfer, with ``last`` on beat 3. Without conflicts, the first output of a request is offered three cycles after the request transfers. A request's data is the slot's content at the time of each beat's read, so a user must not write a slot between requesting its read and taking the last beat.

Every read is checked and corrected per 64-bit word. A beat with a single-bit error in any word is returned corrected. A beat with an uncorrectable word is returned with its poison bit set, and its data is then undefined. A beat keeps the poison bit that was written with it. A read with an error is reported on ``error_valid_o`` two cycles after the read, with ``error_uncorrectable_o``, the slot and the reader (0 S3 read, 1 core data, 2 AXI W, 3 I/O read data). An S3 read is reported only when ``pipe_rd_used_i`` is high in the cycle after it. The buffer makes one report per cycle. When several reads of one cycle have errors, it reports the first uncorrectable one in bank order, else the first corrected one, and the others of that cycle are not reported. The slice logs the reports as ``ErrBufCorrected`` and ``ErrBufPoisoned``.

Reset empties every queue, the skid register, the reservations, the request queues and the output queues, so after reset every ready bit and ``line_avail_o`` are high and every busy bit is low. The banks are not reset, and a slot holds undefined data until it is written.

Hazards
-------

A tracker records its line, its way and its victim when its pass commits at S3, and the S1 compares of later operations see the record from the next cycle. An operation that read its set before such a commit is covered at S3 by the checks against the operations in S4 and S5, and by the held-way check. The same-line compare at S1 ignores the operation's own tracker and the trackers linked behind it, because an older tracker on the same line has retired by the time a linked tracker makes its first pass.

The bypass covers the writes of the cycle in which an operation drove its read and of the three cycles after. A shorter bypass lets a miss allocate a way whose deletion bit was set in the cycle before its S3.

A retirement at S5 counts for the S3 decision of the same cycle, and it clears the matches of the operations in S1 to S3 against the retired tracker. A writeback entry that frees without a memory write (an owned victim whose acks bring no dirty data) ends the write hazard of its line, as a B response does. A no-allocate response leaves from the line buffer when the memory data has arrived, without another pass.

I/O path and stashing
---------------------

I/O requests share the ingress with core requests. Each ingress entry keeps one core field, which holds the requesting core of a core request and the target core of an I/O request, so the entry stays within flip-flop size. A partition's I/O port opens with its core port when two requests fit. When only one fits, one bit that flips every cycle opens either the core ports or the I/O ports, so a single arrival always fits and I/O is not shut out by cores that keep a partition's entries full. An admitted I/O request takes a tracker like any other request and links behind earlier trackers of its line, so it takes effect in admission order.

An IoWrite tracker offers its IoRspPull at admission and holds its lookup until all four beats are in its line buffer. ``kls_io_wdata`` keeps a two-bit beat count per tracker and writes each beat of a waiting tracker at the place that the count gives, through a staged per-beat port of its own, so the beats never refuse memory, pulled or ack data. A beat whose index or last bit disagrees with the count is written poisoned, and a beat for any other tracker is dropped. Both are reported as ``ErrBadWriteData`` on the write-data error source, which the core write-data check shares. Note that a bad core line and a bad I/O beat in one cycle give one report.

The lookup of an IoWrite decides among three outcomes. The stash decision is prepared in S2: the tracker compare of S1 reports the ways that trackers hold for stash fills of the target partition in that set, S2 adds those of S4 and S5, and ``kls_stash`` counts the stashed lines of the target partition other than the line itself against its quota, reads the permission matrix and marks the ways that an in-place update may use. S3 only combines these flags with the hit way. A pass whose set was written by the pass one stage ahead, or whose set holds a stash fill of that pass, is retried, because the S2 count cannot have seen it.

* In-place update: the entry takes the pulled line in the pass that finds no private copy, after a SnpInvalidate and a completion pass if there are holders.
* Allocation: the victim is chosen by ``kls_partition`` for the target partition, which S2 sets as the allocating partition of an IoWrite. No memory read is made, and the fill pass writes the line from the line buffer with the stash bit, dirty and no holders.
* Memory write: the pass takes a writeback entry outside the reserves, the tracker copies its line buffer into it as for a no-allocate CompAckData, and S4 reports an EvNoAlloc.

A line found in the slice that cannot be updated in place is dropped first. The drop clears the valid bit and keeps the tag, so the commit record names the dropped line, and it returns the line's occupancy and pool entry. The tracker then looks up again and takes the line as a miss. After a stash with ``target_core_valid``, the tracker runs one more completion pass, which sends the StashHint through the snoop channel and waits for its ack, so the hint always follows the EvCommit of the stashed entry.

An IoRead never allocates. A miss reads memory or a writeback entry into the tracker's line buffer. A hit copies the array line into the line buffer at S5, through a second staged port, and a line under an owner pointer is first snooped with SnpShared, whose dirty data is written to the array by the completion pass and sent from the line buffer. ``kls_io_rsp`` holds one message at a time and loads the next one in the cycle of the last transfer of the one before, so messages leave back to back. It picks the next tracker in rotating order, starting after the tracker of the last message, with two priority encoders from ``rtl/lib`` (``kls_first_set``), one over the trackers above that point and one over all of them. The tracker whose message is leaving still offers it in that cycle, so it is left out of the pick. The four beats of a line go out on consecutive transfers, read from the line buffer. A tracker retires only after its I/O messages have left.

Partitions and replacement
--------------------------

Each partition has a way mask, a minimum and a maximum occupancy per slice, reserved and maximum trackers, reserved and maximum ingress entries, a weight, a pool quota, a stash quota and a row of the stash permission matrix. The owner partition is stored in every tag entry, and occupancy counts the valid lines of each partition.

The victim for partition p is chosen from the ways in p's mask that are neither deleted nor held. At its maximum, p may replace only its own lines. Otherwise invalid ways come first, then any line except those of other partitions at or below their minimum. p's own tree pseudo-LRU picks among what is left. The replacement array holds one tree per partition in every set and has no check bits, because a flipped bit only changes a victim choice. Occupancy is updated at the allocation decision, so lines in flight are counted.

Errors
------

The fault model separates transient upsets in flops and arrays from permanent defects, and the deletion path follows the order detect, isolate, then reconfigure. Both are taken from the Ph.D. thesis on fault-tolerant system state synchronization and recovery (section 2.2.3 on single event effects, section 2.6.2 on repair of permanent faults and section 2.7 on recovery of the system state). Its FPGA reconfiguration and triplication schemes do not apply to this block. Tags, data, pool vectors and deletion-map rows carry SECDED codes. A correctable error is corrected on the fly and reported. Uncorrectable data is returned poisoned and stays poisoned. An uncorrectable tag error is fatal for its entry.

A corrected tag entry, map row or pool vector is written back by the pass that read it. A hit whose data read needed correction keeps the corrected line in a scrub register of the tag pipeline, and a scrub pass (``PassScrub``) writes it back to the data array at S4. The pass carries the beats that could not be corrected in the ``scrub_poison`` field of its pass record and sets their poison bits in the tag entry, so that beat stays poisoned in later responses and writebacks even though its rewritten code word is now clean. The read's tracker cannot retire until the scrub pass reaches S4, so no later request to the line can read the old word. The register holds one line. An error found while it is busy is reported but not written back, so the next read reports it again. Reads of a victim or of a deleted line are not scrubbed, because the line leaves the way.

An uncorrectable tag entry reads as invalid and is excluded from allocation from its first read. The pass that reads it first isolates it, and no pass ever waits for the maintenance sequencer. S2 marks the undeleted uncorrectable ways of the bypassed row (``fatal_open``) and the ways that trackers hold, less the way of a tracker that retired since the S1 compare (``held_live``). S3 takes the row of S4 when S4 writes the set, drops the way of a tracker that retires in this cycle, and picks the lowest open way. The pass reports ``ErrTagFatal`` for that way and sets its map bit at S4, so every later pass sees the way deleted and reports nothing. When no tracker holds the way, the pass also zeroes the entry and reports EvDeleted, without a writeback or a snoop. The event port carries one tag change per cycle, so such a pass gives up its own work and is retried, as is a pass that finds a second open way. A lookup, fill or completion is retried like any other (the S2 compare of the next pass then leaves out the retried fill's way), a scrub pass is issued again, and a map pass is offered again by ``kls_maint``. A map pass is retried after any isolation, so its own map write never meets the isolation's.

A tracker that holds the way keeps the state that its last pass left in the entry (dirty, stash and poison bits, partition and directory), which every lookup, fill and completion reports to it. Its next completion pass rebuilds the entry from that record and its line address instead of the zeroed read, and writes it back with good check bits even when the pass changes nothing. At S4 the isolating pass names the set and way to the trackers, and the tracker that holds it, or the one that retires in that cycle, sets its pending bit and notes the way. A retired tracker keeps its line, way and record, and while its pending bit is set it is not offered to the ingress. ``kls_maint`` takes the lowest retired tracker with a pending bit, clears the bit and keeps the slot (``keep_valid_o``) until that deletion ends. The deletion's map pass (marked ``isolated``) finds the way unheld and uncorrectable, and the holder compare names the retired tracker. The maintenance tracker takes its record at admission, and its lookup rebuilds the entry from it, writes it with good check bits and an EvCommit, and evicts it as usual. A deletion that finds the entry already written back by the holder's completion deletes that line as any other, and one that finds it invalid reports EvDeleted at once. When no record matches, a last map pass (marked ``discard``) zeroes the entry and reports EvDeleted. A deletion of any source that waits for a holder with a pending bit takes the record as the holder retires, as before, and clears the bit. A pool vector is not read for a rebuilt entry, so the pass treats it as naming every core and reports no pool error. When no tracker holds the way, the occupancy count and any pool entry of the lost line are left as they are. An uncorrectable map row counts every way of its set as deleted until a delete or restore command writes the row again.

Twelve sources report errors: the tag and data checks of the pipeline, the core write-data check of the trackers, the I/O write-data check of ``kls_io_wdata``, the ack check of the trackers, the directory, the memory port, the ingress, the sharer pool, the suspect table, which reports its drops, the maintenance sequencer, which reports the deletions of the suspect table, and the data buffer. Their order is that of ``err_source_e`` in ``kls_pkg``, whose last member sizes the queue, and ``kls_slice`` places each report at its source's index, so you add a source by naming it in the enumeration and driving its index. Their reports meet in ``kls_err_queue``, a flip-flop queue of eight entries with one write port per source. The reports are first registered, because the data error comes late from the data array's decoders. In the next cycle the free slots are handed out in rotating order. Each held report is ranked by the held reports ahead of it in the rotation, which starts at the source held in ``first_q``, and it is taken when its rank is below the free slots. The taken reports are then written at the write pointer plus the number of taken reports of lower sources, so they keep the source order inside the queue. The head leaves in every cycle, so its slot counts as free. In a cycle with drops, ``first_q`` moves to the source after the last one taken, so under a flood every source has its reports queued in turn. Reports that find no slot are counted, and the count of each cycle goes to ``kls_regs``, which adds it to the slice's saturating ``SLICE_ERR_DROPPED`` count. Because there are more sources than slots, an empty queue that receives a report from every source in one cycle takes eight and drops four.

``ErrSuspectFull`` comes straight from the registered ``overflow_o`` of ``kls_suspect``, which is high for one cycle after each cycle with drops, so the table offers one report per such cycle and holds none back. A report that finds no slot is counted in ``SLICE_ERR_DROPPED`` as any other. ``ErrSuspectDelete`` comes from the sequencer. A deletion that ``kls_maint`` took from the suspect table reports its set and way in the cycle after the deletion completes, which is after its EvDeleted. The report then takes the usual two cycles through the queue.

Suspect table
-------------

The suspect table (``kls_suspect``) finds ways that keep showing correctable errors, so that their lines can be deleted. It holds 16 flip-flop entries per slice. The slice feeds it ahead of the error queue, from the corrected tag, data and pool reports (codes 1, 3 and 5) with their set and way, so a report that the full queue drops is still counted. The three reports are registered first, as the queue registers them, and the table takes up to three in one cycle on its ports, in the queue's order. Each port sees the entries that the ports before it counted or allocated, so three reports of one cycle on one way request its deletion. A report that matches a live entry counts on it, and the third report on an entry requests the deletion of its set and way (``del_valid_o``, ``del_ready_i``). The entry is freed once the request is taken, and an offered request stays unchanged until then. A report that matches nothing takes the lowest free entry. When all 16 entries are live, the report is dropped and counted by the saturating 16-bit ``overflow_count_o``, and the slice logs ``ErrSuspectFull`` with the set and way of the first report dropped in that cycle (``overflow_set_o``, ``overflow_way_o``). The table holds its request until the maintenance sequencer takes it, and an entry with a request pending never expires. A read port returns any entry to ``SLICE_SUSPECT``, addressed by bits 5:2 of the APB address, and the count goes to ``SLICE_SUSPECT_OVERFLOW``.

Expiry needs no divider. A free-running 21-bit cycle counter gives the time in ticks of 2^16 cycles (its upper five bits), and each entry keeps the tick of its first report. The entry expires when the current tick is more than 16 ticks past its own, unless its deletion waits. A report therefore counts when it comes at most W cycles after the first report on its entry, where W lies between 2^20 and 2^20 + 2^16 - 1 cycles, depending on where in its tick the first report fell. The unit testbench (``front_suspect`` in ``make test``) checks both ends of that range.

Maintenance tracker and line deletion
-------------------------------------

The last tracker of each slice (47) is never given to the ingress. ``kls_maint`` uses it to delete lines and to evict lines in the background, one operation at a time. Every source holds its requests until ``kls_maint`` takes them, so none is dropped. It takes the deletions of isolated entries whose holder has retired first, then the suspect table's requests, then register commands from the queue in ``kls_delete``, then background evictions. A command runs only after the initialization sweep. A command whose way lies past the build's ways is answered with ``NOT_SERVED``.

Every command starts with a map pass (``PassMaint``), which enters S0 ahead of the trackers and behind the sweep and a scrub pass. It carries the set, the way and the command, the last in a field of its own (``maint_op``) of the pass record. At S3 a delete sets the way's map bit and a restore clears it. A restore also writes an entry that holds no good line (invalid or uncorrectable) as invalid, with new check bits, in the S4 tag write, unless a tracker holds the way or, retired, keeps its record for a deletion. When the row is uncorrectable, both write the whole row, with every way deleted except a restored way. The bypass passes the new row to the operations behind, so from the next S3 no allocation can choose the way. At S4 the pass shows ``kls_maint`` the corrected entry, the map row and whether a tracker holds the way. Reads and restores are answered from that view.

A deletion then goes on as follows.

#. An invalid entry that no tracker holds is deleted by the map pass itself: it zeroes the entry and reports EvDeleted. So is an uncorrectable one, which the map pass isolates as any pass does before it is offered again. At the command's first map pass (marked ``first``), an invalid or uncorrectable entry whose way is already deleted, in a good map row, is left as it is, unless the pass deletes an isolated entry. The pass writes neither the row nor the entry and reports nothing, and ``kls_maint`` answers ``DONE``. A later map pass of the command finds the bit that its first pass set, so it deletes an invalid entry with EvDeleted as above.
#. A valid line is handed to the maintenance tracker as a ``ReqDelete`` of its address. It links behind the trackers of the same line, so it waits until every earlier request to the line has retired, and later requests wait behind it.
#. A way that a tracker holds, such as a fill in progress, is handed over in the same way, with the line of the holder (the line that the way will hold) and its partition. ``kls_maint`` finds the holder through a compare of every tracker's set and held way, which it reads in the cycle of the S4 result. The deletion thus links behind the holder, the fill completes before its line is flushed, and a request to that line admitted after the deletion waits for it and then misses. When the holder has retired by S4, the deletion starts again with a map pass.
#. Its lookup treats the line as a victim in its own way: SnpInvalidate to the private holders, a writeback entry of the eviction class (which can take the entry kept for deletions) for dirty or owned data, and no memory read. While another tracker holds the way, the lookup sleeps until that tracker retires, as a lookup whose line is another miss's victim does, so it takes no pipeline slot while it waits. The holder is the tracker whose set and held way match the maintenance command's in the cycle of S3, or the pass in S4. A holder that retired between S1 and S3 leaves no tracker to wait for, and the lookup is then retried once.
#. Its fill pass writes the entry invalid, releases the line's occupancy and pool entry and reports EvDeleted. The tracker retires once its writeback entry is committed, and the command is answered with ``DONE``.
#. When the lookup no longer finds the line in its way, the tracker retires without a change and the deletion starts again with a map pass, which then sees the entry as it is. An entry that the line left invalid is then deleted by that pass, which reports EvDeleted.

A background eviction follows the same path without the map write. A lookup of a partition at its maximum that finds no allowed victim, but own valid lines outside its way mask that no tracker holds, is served with ``no_alloc`` and offers those ways at S4. ``kls_maint`` takes the lowest-numbered one only when it is idle, reads the entry with a map pass and hands a valid line to the maintenance tracker, marked as an eviction in a field of its own (``background_evict``) of the pass record. An entry that the map pass finds invalid or uncorrectable ends the eviction, and a later miss offers the set again. The tracker links behind the requests to the line, and its lookup sleeps on a tracker that holds the way, as a deletion's does. Its fill pass then reports an EvCommit with ``line_valid`` clear that names the evicted line, instead of EvDeleted. When its lookup finds that the line has left the way or now belongs to another partition, that the way is back in the partition's mask, or that the partition is below its maximum, the tracker retires without a change. ``kls_maint`` then reads the set again with a map pass that names the eviction's partition, whose S4 result offers that partition's own lines outside its mask as a miss would, and evicts the lowest of them, if any. An offer that finds the sequencer busy is dropped, and a later miss offers the way again.

Budgets
-------

=====================================  =========================================================
Budget                                 Figure
=====================================  =========================================================
Clock                                  320 MHz (3.125 ns), one clock, ASAP7 slow corner
Read hit, acceptance to data           at most 14 cycles
Pipeline issue                         one operation per cycle
Passes per operation                   hit 1, WriteBack 2, miss 2, owned or snooped line 2,
                                       I/O write 1 to 5 (snoop, drop, lookup, fill, StashHint)
Memory reads in flight                 38 at 150 cycles of latency and one line per 4 cycles
Writeback entries, pending writes      16, 48
=====================================  =========================================================
