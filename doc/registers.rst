Registers
=========

The cache has one APB4 slave port for all its slices. You reach global control and status,
the configuration of every partition, and the status, error log, maintenance results and
counters of every slice through it. The C header ``sw/include/kls_regs.h`` gives the same map
as offsets, field masks and shifts.

Access rules
------------

The port takes a 16-bit byte address and 32-bit data. ``PREADY`` is low while the logic is in
reset and high from the third rising edge of ``clk_i`` after ``rst_ni`` rises, one cycle after
the logic leaves reset. The registers are served from the first cycle after the logic leaves
reset, so a transfer whose setup phase falls in that cycle or later completes with zero wait
states, and an access begun earlier waits. Every register is 32 bits wide at a four-byte aligned
address. Read data and the error response are decided in the setup phase of a transfer, so a
read returns the value that the register held in that cycle.

* An access to an address that is not in the map, or whose bits 1:0 are not zero, completes
  with ``PSLVERR``. A read then returns zero and a write changes nothing.
* ``PSTRB`` selects the bytes that a write changes. A byte whose strobe is low keeps its value,
  and a write-one-to-clear bit in it is not cleared.
* Bits that the tables below do not list read as zero, and writes to them are ignored.
* A write to a read-only field is ignored without an error.
* ``PPROT`` is ignored.

Address map
-----------

.. list-table::
   :header-rows: 1

   * - Block
     - Base
     - Stride
     - Count
   * - Global registers
     - ``0x0000``
     - none
     - 1
   * - Partition configuration
     - ``0x0100``
     - ``0x20``
     - one block per partition (16 in the full build, 4 in the small build)
   * - Slice status
     - ``0x1000``
     - ``0x1000``
     - one block per slice (8 in the full build, 2 in the small build)
   * - Slice counters of one partition
     - slice base + ``0x100``
     - ``0x20``
     - one block per partition in every slice block

So the block of partition *p* starts at ``0x0100 + 0x20*p``, the block of slice *s* at
``0x1000 + 0x1000*s``, and the counters of partition *p* in slice *s* at
``0x1100 + 0x1000*s + 0x20*p``.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 16 8 14 32

   * - Offset
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``0x000``
     - ``ID``
     - 31:16
     - ``BLOCK``
     - RO
     - ``0x4B4C``
     - Block identifier.
   * -
     -
     - 15:0
     - ``VERSION``
     - RO
     - ``0x0001``
     - Version of this register map.
   * - ``0x004``
     - ``GEOMETRY``
     - 7:0
     - ``SLICES``
     - RO
     - build
     - Number of slices.
   * -
     -
     - 15:8
     - ``WAYS``
     - RO
     - build
     - Ways of every set.
   * -
     -
     - 31:16
     - ``SETS``
     - RO
     - build
     - Sets of every slice.
   * - ``0x008``
     - ``AGENTS``
     - 7:0
     - ``CORES``
     - RO
     - build
     - Number of cores.
   * -
     -
     - 15:8
     - ``CLUSTER_CORES``
     - RO
     - build
     - Cores of one cluster.
   * -
     -
     - 23:16
     - ``PARTITIONS``
     - RO
     - build
     - Number of partitions.
   * -
     -
     - 31:24
     - ``TRACKERS``
     - RO
     - build
     - Trackers of every slice, the maintenance tracker included.
   * - ``0x00C``
     - ``BUFFERS``
     - 15:0
     - ``POOL_ENTRIES``
     - RO
     - build
     - Sharer pool entries of every slice.
   * -
     -
     - 23:16
     - ``INGRESS_ENTRIES``
     - RO
     - build
     - Request buffer entries of every slice.
   * -
     -
     - 31:24
     - ``WB_ENTRIES``
     - RO
     - build
     - Writeback buffer entries of every slice.
   * - ``0x010``
     - ``CTRL``
     - 0
     - ``ENABLE``
     - RW
     - 0
     - Opens the request ports of every slice that has finished its initialization.
   * -
     -
     - 1
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Lets any bit of ``IRQ_STATUS`` raise the interrupt.
   * - ``0x014``
     - ``STATUS``
     - slices-1:0
     - ``INIT_DONE``
     - RO
     - 0
     - One bit per slice, set when the slice has cleared its tags after reset.
   * - ``0x018``
     - ``IRQ_STATUS``
     - slices-1:0
     - ``ERROR``
     - W1C
     - 0
     - One bit per slice, set by every error that the slice reports.
   * - ``0x020``
     - ``MAINT_CMD``
     - 9:0
     - ``SET``
     - RW
     - 0
     - Set of the maintenance command.
   * -
     -
     - 19:16
     - ``WAY``
     - RW
     - 0
     - Way of the maintenance command.
   * -
     -
     - 25:24
     - ``OP``
     - RW
     - 0
     - Operation: 0 delete the entry, 1 read the tag entry, 2 read the deletion-map row of
       the set, 3 restore the entry.
   * -
     -
     - 30:28
     - ``SLICE``
     - RW
     - 0
     - Slice that runs the command.
   * -
     -
     - 31
     - ``GO``
     - RW
     - 0
     - Writing 1 sends the command. Reads 1 until the slice has taken it.

Partition configuration
-----------------------

Each partition has the block below. The reset values make every partition equal, with the whole
cache open to it. A change takes effect in the cycle after the write, including under traffic.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 18 8 12 30

   * - Offset
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``0x00``
     - ``PART_WAY_MASK``
     - ways-1:0
     - ``WAYS``
     - RW
     - all ones
     - Ways in which the partition may allocate.
   * - ``0x04``
     - ``PART_LINES``
     - 15:0
     - ``MIN``
     - RW
     - 0
     - Lines per slice that other partitions may not evict.
   * -
     -
     - 31:16
     - ``MAX``
     - RW
     - sets × ways
     - Most lines that the partition may own in one slice.
   * - ``0x08``
     - ``PART_TRACKERS``
     - 5:0
     - ``RESERVED``
     - RW
     - 2
     - Trackers kept for the partition in every slice.
   * -
     -
     - 13:8
     - ``MAX``
     - RW
     - 40
     - Most trackers that the partition may hold in one slice.
   * - ``0x0C``
     - ``PART_ENTRIES``
     - 6:0
     - ``RESERVED``
     - RW
     - 2
     - Request buffer entries kept for the partition in every slice.
   * -
     -
     - 14:8
     - ``MAX``
     - RW
     - 32
     - Most request buffer entries that the partition may hold in one slice.
   * - ``0x10``
     - ``PART_WEIGHT``
     - 3:0
     - ``WEIGHT``
     - RW
     - 1
     - Share of admissions and of tag-pipeline passes when partitions compete. Zero counts as one.
   * - ``0x14``
     - ``PART_QUOTAS``
     - 10:0
     - ``POOL``
     - RW
     - pool entries / partitions
     - Sharer pool entries that the partition's lines may use in one slice.
   * -
     -
     - 20:16
     - ``STASH``
     - RW
     - 0
     - Stashed lines of the partition allowed in one set.
   * - ``0x18``
     - ``PART_STASH_PERMIT``
     - partitions-1:0
     - ``TARGETS``
     - RW
     - own bit only
     - Bit *t* lets I/O writes of this partition stash into partition *t*.

Request buffer entries, trackers and admission order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules by which these fields share the request buffer and the trackers, and the admission
order, are given in the interface specification (section Ingress limits and arbitration).

Slice status
------------

Each slice has the block below.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 12 8 8 38

   * - Offset
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``0x000``
     - ``SLICE_ERR``
     - 4:0
     - ``CODE``
     - RO
     - 0
     - Code of the first error logged.
   * -
     -
     - 11:8
     - ``WAY``
     - RO
     - 0
     - Way of the first error, where the code names one.
   * -
     -
     - 25:16
     - ``SET``
     - RO
     - 0
     - Set of the first error, where the code names one.
   * -
     -
     - 31
     - ``VALID``
     - W1C
     - 0
     - An error has been logged. Writing 1 clears the whole log, ``SLICE_ERR_COUNT`` and
       ``SLICE_ERR_DROPPED`` included.
   * - ``0x004``
     - ``SLICE_ERR_COUNT``
     - 15:0
     - ``COUNT``
     - RO
     - 0
     - Errors since the log was cleared. Stops at ``0xFFFF``.
   * - ``0x008``
     - ``SLICE_STATUS``
     - 0
     - ``INIT_DONE``
     - RO
     - 0
     - Same as the slice's bit of ``STATUS``.
   * - ``0x00C``
     - ``SLICE_ERR_DROPPED``
     - 15:0
     - ``COUNT``
     - RO
     - 0
     - Error reports that the slice dropped because its error queue was full, since the log was
       cleared. Stops at ``0xFFFF``.
   * - ``0x010``
     - ``SLICE_MAINT_RSP_LO``
     - 31:0
     - ``DATA``
     - RO
     - 0
     - Bits 31:0 of the oldest maintenance response, or zero when none waits.
   * - ``0x014``
     - ``SLICE_MAINT_RSP_HI``
     - 31:0
     - ``DATA``
     - RO
     - 0
     - Bits 63:32 of the oldest maintenance response, or zero when none waits.
   * - ``0x018``
     - ``SLICE_MAINT_STATUS``
     - 0
     - ``VALID``
     - W1C
     - 0
     - A response waits. Writing 1 removes the oldest response.
   * -
     -
     - 6:4
     - ``COUNT``
     - RO
     - 0
     - Responses waiting, 0 to 4.
   * - ``0x01C``
     - ``SLICE_SUSPECT_OVERFLOW``
     - 15:0
     - ``COUNT``
     - RO
     - 0
     - Correctable errors that found the suspect table full and were dropped, since reset.
       Stops at ``0xFFFF``.
   * - ``0x040 + 4*i``
     - ``SLICE_SUSPECT``
     - 9:0
     - ``SET``
     - RO
     - 0
     - Set of suspect table entry *i* (0 to 15).
   * -
     -
     - 19:16
     - ``WAY``
     - RO
     - 0
     - Way of the entry.
   * -
     -
     - 25:24
     - ``COUNT``
     - RO
     - 0
     - Correctable errors counted on the entry in its window, 1 or 2.
   * -
     -
     - 31
     - ``VALID``
     - RO
     - 0
     - The entry is live.

The counters of partition *p* in the slice follow at ``0x100 + 0x20*p``.

.. list-table::
   :header-rows: 1
   :widths: 8 14 8 10 8 8 44

   * - Offset
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - ``0x00``
     - ``OCCUPANCY``
     - 15:0
     - ``LINES``
     - RO
     - 0
     - Valid lines of the partition in the slice, as the slice counts them now.
   * - ``0x04``
     - ``POOL_USED``
     - 10:0
     - ``ENTRIES``
     - RO
     - 0
     - Sharer pool entries that lines of the partition use now.
   * - ``0x08``
     - ``HITS``
     - 31:0
     - ``COUNT``
     - RW
     - 0
     - Core reads of the partition that found their line.
   * - ``0x0C``
     - ``MISSES``
     - 31:0
     - ``COUNT``
     - RW
     - 0
     - Core reads of the partition that allocated a way.
   * - ``0x10``
     - ``STASHES``
     - 31:0
     - ``COUNT``
     - RW
     - 0
     - I/O writes that left a stashed line owned by the partition.
   * - ``0x14``
     - ``STASH_MEMORY``
     - 31:0
     - ``COUNT``
     - RW
     - 0
     - I/O writes that named the partition as their target and went to memory.

Error log and interrupt
-----------------------

Every unit of a slice reports its errors on the slice's event port. An event is an error when
its ``err`` field is not ``ErrNone``, whatever its kind. The log of the slice keeps the code,
set and way of the first error after it was cleared and counts every error. Writing 1 to
``SLICE_ERR.VALID`` clears the log. An error that arrives in the cycle of the clear is logged
as the new first error with a count of 1.

A slice queues its error reports before they reach the event port (interface specification,
section Errors). A report that finds the queue full is neither sent nor logged, and it is counted
in ``SLICE_ERR_DROPPED`` instead of ``SLICE_ERR_COUNT``. While ``SLICE_ERR_DROPPED`` reads zero,
no report since the last clear has been lost. Reading either count leaves it unchanged. Both are
cleared with the log, and drops in the cycle of the clear are counted after it, as errors are.

Every error also sets the slice's bit of ``IRQ_STATUS``. The interrupt output is high while
``CTRL.IRQ_ENABLE`` is set and any bit of ``IRQ_STATUS`` is set, one cycle after either. An error
that arrives in the cycle in which its bit is cleared leaves the bit set. A dropped report sets no
bit itself, but the reports that filled the queue do.

.. list-table::
   :header-rows: 1

   * - Code
     - Error
   * - 0
     - none
   * - 1
     - tag entry corrected
   * - 2
     - tag entry uncorrectable
   * - 3
     - data word corrected
   * - 4
     - data beat uncorrectable, returned poisoned
   * - 5
     - sharer pool vector corrected
   * - 6
     - sharer pool vector uncorrectable
   * - 7
     - deletion-map row corrected
   * - 8
     - deletion-map row uncorrectable
   * - 9
     - memory read error response
   * - 10
     - memory write error response
   * - 11
     - request with an unknown opcode, dropped
   * - 12
     - snoop ack or CompAck that nothing expected
   * - 13
     - write data for a tracker that awaits none, or an I/O write beat out of its place
   * - 14
     - suspect table full
   * - 15
     - entry deleted by the suspect table

The ingress of a slice reports one unknown opcode per cycle, so two malformed requests in the
same cycle, one on each request port, count once.

Counters
--------

Each slice counts the commit and no-allocate events on its event port (kinds ``EvCommit`` and
``EvNoAlloc``) as follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Counter
   * - ``opcode`` is ReadShared, ReadUnique or CleanUnique and ``hit`` is set
     - ``HITS`` of ``req_part``
   * - ``opcode`` is ReadShared, ReadUnique or CleanUnique, ``hit`` is clear and ``alloc`` is set
     - ``MISSES`` of ``req_part``
   * - ``EvNoAlloc`` with ``opcode`` ReadShared, ReadUnique or CleanUnique
     - ``MISSES`` of ``req_part``
   * - ``opcode`` is an I/O write, ``alloc`` is clear, and the new tag entry is valid and stashed
     - ``STASHES`` of the entry's partition (``line_part``)
   * - ``EvNoAlloc`` with ``opcode`` IoWrite
     - ``STASH_MEMORY`` of ``line_part``

Every other event, and every event of another kind, leaves the counters alone. A core miss
reports one ``EvCommit`` for its new line, from its fill pass, with ``alloc`` set, and the fill
of a stash has ``alloc`` clear, so a miss is counted once. A read that misses and is served
without allocation reports an ``EvNoAlloc`` and is counted as a miss. The counters wrap at
2\ :sup:`32`. The slice counts an event in the cycle after it shows on the event port. A write
loads a counter with the written value, and a write whose access phase falls in the cycle in
which an event is counted wins over that event.

``OCCUPANCY`` and ``POOL_USED`` are read from the slice as they stand. The occupancy of a
partition counts lines from the allocation decision on, so lines still being filled are
included. ``POOL_USED`` also counts a pool entry whose tag entry has an uncorrectable error,
which stays taken until reset.

Initialization
--------------

After reset every slice clears the tag, directory, replacement and deletion-map entries of one
set per cycle. It takes set 0 two cycles after the logic leaves reset and set 1023 at the
1025th, and ``STATUS.INIT_DONE`` reads 1 from the 1033rd rising edge of ``clk_i`` after
``rst_ni`` rises. The request ports stay closed until both ``INIT_DONE`` and ``CTRL.ENABLE`` are
set. APB transfers are served during the sweep.

A typical start is therefore: write the partition configuration, write the deletion list as
maintenance commands (at most four outstanding per slice, so read and remove responses as you
go), wait for ``STATUS.INIT_DONE``, read the ``DONE`` response of every deletion, and only then
set ``CTRL.ENABLE``. A request admitted before a deletion has run can allocate the entry.

Maintenance commands
--------------------

A maintenance command names a set and a way of one slice and an operation. You send it by
writing ``MAINT_CMD`` with ``GO`` set. The slice takes it from the register and queues it, up to
four commands, and every command gets one 64-bit response, in order. Commands written during the
initialization sweep wait in that queue and run after the sweep, so a deletion list loaded then
is kept.

A write to ``MAINT_CMD`` completes with ``PSLVERR`` and changes nothing when:

* a command still waits to be taken by its slice (``GO`` reads 1),
* ``GO`` is set and ``SLICE`` names no slice, or
* ``GO`` is set and the slice already holds four commands or responses, counting the responses
  that wait in its result queue and the commands that it has not yet answered.

The last rule makes sure that no response is ever lost. A command is taken and answered with
``NOT_SERVED`` when its ``WAY`` is not below the ways of the build (8 in the small build, 16 in
the full build). Read the oldest response from
``SLICE_MAINT_RSP_LO`` and ``SLICE_MAINT_RSP_HI``, then write 1 to ``SLICE_MAINT_STATUS.VALID``
to remove it.

.. list-table::
   :header-rows: 1

   * - Bits
     - Response field
   * - 63
     - ``NOT_SERVED``: the slice did not run the command. Bits 25:0 then hold the command in the
       layout of ``MAINT_CMD`` (set, way, op).
   * - 62
     - ``DONE``: the command ran. The other bits depend on the operation, as below.

A deletion or restore answers with ``DONE`` and the command in bits 25:0 when the entry is
deleted (after its EvDeleted) or restored. A tag entry read answers with the entry as it is in
the array, corrected where it can be:

.. list-table::
   :header-rows: 1

   * - Bits
     - Tag read field
   * - 0
     - ``VALID``
   * - 1
     - ``DIRTY``
   * - 2
     - ``STASH``
   * - 6:3
     - ``POISON``, one bit per beat
   * - 10:7
     - ``PART``
   * - 12:11
     - ``DIR_MODE``
   * - 22:13
     - ``DIR``
   * - 53:23
     - ``TAG`` (address bits 47:17)
   * - 54
     - ``UNCORRECTABLE``: the entry has an uncorrectable error and the other fields are not valid
   * - 55
     - ``DELETED``: the entry's deletion-map bit

A deletion-map row read answers with one bit per way in bits 15:0 (bit *w* set when way *w* is
deleted) and, in bit 16, ``UNCORRECTABLE`` when the row has an uncorrectable error, in which
case every way counts as deleted. The way bits of such a row read as all ones.

A command whose ``WAY`` is not below the number of ways of the build names no entry and is
answered with ``NOT_SERVED``.
