RAM mapping
===========

Every array of the cache sits behind one of two wrappers in ``rtl/lib``.
``kls_ram_1rw`` has one port that reads or writes, and ``kls_ram_1r1w`` has one read port and one write port.
Both register the read data inside the memory, so the data of a read appears on ``rdata_o`` one cycle after the request and holds until the next read.
Storage is never reset. The cache clears its arrays with the initialization sweep.

When you read and write one address of ``kls_ram_1r1w`` in the same cycle, the read returns the old data.

Macros and flip-flops
---------------------

An array of up to 4,096 bits is built from flip-flops.
A larger array is tiled from the ASAP7 platform macros, in rows of macros that split the address and columns that split the word.
The row of a read is registered beside the macros and selects the row outputs one cycle later.
Unused columns of the last macro are written with zeros.

Single-port arrays use the ``fakeram7`` macros, which have no write mask.
One-read one-write arrays use the ``fakeregfile`` macros, whose bit mask is tied high because the cache writes whole rows.
The wrapper picks the macro whose tiles take the least area when a 2 um placement halo is added around each macro.
``kls_lib_pkg`` holds the candidates with their outlines from the LEF files, and the file names in ``rtl/lib/macros`` list the same macros for synthesis and layout.

.. list-table:: Candidate macros
   :header-rows: 1

   * - Macro
     - Ports
     - Words x bits
     - Outline (um)
   * - ``fakeram7_2048x39``
     - 1RW
     - 2048 x 39
     - 20.33 x 166.60
   * - ``fakeram7_256x256``
     - 1RW
     - 256 x 256
     - 33.25 x 84.00
   * - ``fakeram7_256x32``
     - 1RW
     - 256 x 32
     - 8.36 x 42.00
   * - ``fakeram7_128x64``
     - 1RW
     - 128 x 64
     - 16.72 x 21.60
   * - ``fakeregfile_128x64``
     - 1R1W
     - 128 x 64
     - 8.36 x 33.60
   * - ``fakeregfile_64x64``
     - 1R1W
     - 64 x 64
     - 8.36 x 28.00
   * - ``fakeregfile_32x46``
     - 1R1W
     - 32 x 46
     - 6.08 x 16.80

Arrays of one slice
-------------------

The tables give the mapping of the arrays of one slice.
Each tag way is its own array. The tag width depends on the build and stays within one 64-bit column.

.. list-table:: Full build, per slice
   :header-rows: 1

   * - Array
     - Words x bits
     - Instances
     - Mapping
     - Macros
   * - Data bank
     - 16384 x 288
     - 4
     - ``fakeram7_2048x39``, 8 rows x 8 columns
     - 256
   * - Tag way
     - 1024 x up to 64
     - 16
     - ``fakeregfile_128x64``, 8 rows x 1 column
     - 128
   * - Replacement
     - 1024 x 240
     - 1
     - ``fakeregfile_128x64``, 8 rows x 4 columns
     - 32
   * - Deletion map
     - 1024 x 22
     - 1
     - ``fakeregfile_128x64``, 8 rows x 1 column
     - 8
   * - Sharer pool
     - 1024 x 39
     - 1
     - ``fakeregfile_128x64``, 8 rows x 1 column
     - 8
   * - Sharer pool spill
     - 1024 x 10
     - 1
     - ``fakeregfile_128x64``, 8 rows x 1 column
     - 8
   * - Data buffer bank
     - 64 x 289
     - 4
     - ``fakeregfile_64x64``, 1 row x 5 columns
     - 20

A full slice holds 460 macros, and the eight slices hold 3,680.

.. list-table:: Small build, per slice
   :header-rows: 1

   * - Array
     - Words x bits
     - Instances
     - Mapping
     - Macros
   * - Data bank
     - 8192 x 288
     - 4
     - ``fakeram7_2048x39``, 4 rows x 8 columns
     - 128
   * - Tag way
     - 1024 x up to 64
     - 8
     - ``fakeregfile_128x64``, 8 rows x 1 column
     - 64
   * - Replacement
     - 1024 x 28
     - 1
     - ``fakeregfile_128x64``, 8 rows x 1 column
     - 8
   * - Deletion map
     - 1024 x 13
     - 1
     - ``fakeregfile_128x64``, 8 rows x 1 column
     - 8
   * - Sharer pool
     - 256 x 13
     - 1
     - flip-flops (3,328 bits)
     - 0
   * - Sharer pool spill
     - 256 x 8
     - 1
     - flip-flops (2,048 bits)
     - 0
   * - Data buffer bank
     - 64 x 289
     - 4
     - ``fakeregfile_64x64``, 1 row x 5 columns
     - 20

A small slice holds 228 macros, and the two slices hold 456.

Simulation models
-----------------

Synthesis reads the macros as black boxes from their Liberty files.
For simulation, ``rtl/lib/macros`` holds a behavioral model of each macro, with the module and pin names of its Liberty file.
The Makefile adds ``rtl/lib/macros/kls_macros.f`` to every simulation and lint run, so the tiling is exercised in every test.
Keep these models out of the build file lists, which synthesis reads.

The Liberty files give the read data as clocked by the rising edge (218 ps after the clock) and the writes as clocked on the same edge.
They say nothing about the output between reads or about a read and a write of one address on one edge.
The models hold the output until the next read, through writes and idle cycles, and return the old data when a register file reads and writes one address on one edge.
The wrappers promise the same, so a macro that behaved otherwise would break both promises.

The unit testbenches ``dv/unit/lib/tb_ram_1rw.sv`` and ``dv/unit/lib/tb_ram_1r1w.sv`` check every size above against an associative-array model, including reads that meet a write to the same address and outputs held across idle cycles and writes.
