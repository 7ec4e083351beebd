Formal proofs
=============

The formal proofs take one unit at a time at a small size and check, for every input sequence that the environment allows, what random simulation reaches least easily: entries lost, duplicated or reordered in the queues, an age order that differs from the admission order, a directory entry that forgets a holder, credits beyond the free pool entries, and a victim chosen among deleted ways. Each proof is a SymbiYosys job in ``dv/formal``. Its wrapper instantiates the unit, leaves every input free, describes the legal environment (the cores' requests and acks, the release of credits and pool entries) with assumptions, and states the properties as immediate assertions, which is the form that the proof front end (Yosys with ``read_slang``) accepts. Models that the wrapper keeps, such as the copies that the private caches hold, are plain registers in the wrapper.

Every proved property is also written as a concurrent assertion at the end of the unit (or of the unit that instantiates it, for the directory decision), so that the simulator checks it in every test that instantiates the unit, at the full sizes of both builds. The simulation form keeps its own model in a queue or a table where the proof follows one chosen item, as listed in the table of assertions below.

Running the proofs
------------------

``make formal`` runs every ``dv/formal/*.sby`` job, as many at a time as ``JOBS`` allows (the number of cores by default). Each job runs in its own folder under ``build/formal/``, and its output is in ``build/formal/<job>.log``. When a job ends, a line such as the following is printed:

.. code-block:: text

   formal: fifo proved (pdr, unbounded), 2 s

A proof by PDR holds for every reachable state. A proof by k-induction names its k and also holds for every reachable state. A bounded proof names its depth, and it holds only for the cycles from reset up to that depth. The target ends with ``formal: N passed, N failed`` and exits non-zero when a job found a counterexample, ended in an error, gave no answer within its time limit (600 s by default) or left no result. A counterexample trace (``trace.vcd``) is left in the job's ``engine_0`` folder.

A job whose ``.sby`` file has a ``# known-issue: reason`` line is a failing proof kept in the suite, as in ``dv/tests.list``. Its failure is counted on a line of its own and does not fail the target. When it is proved, the target asks for the line to be removed.

``make formal-<job>`` runs one job, for example ``make formal-dir_decide``.

``make formal JOBS=2`` took 1 min 14 s of wall time and 99 s of processor time on the eight-core machine while other builds loaded it. ``wdrr_reach`` (61 s) and ``wdrr`` (43 s) are the longest jobs.

The jobs use SymbiYosys 0.68 and Yosys 0.69 with its built-in ``read_slang`` front end, with ABC's PDR and BMC engines and Yices 2.7 for k-induction. They are installed on the project's machines and are not installed by ``.ci/run``.

Proofs
------

Sizes are those of the wrapper. A wrapper that needs fewer entries than the small build has declares its own configuration with the ``kls_pkg::kls_cfg_t`` fields, and the product RTL has no formal-only switch.

.. list-table::
   :header-rows: 1
   :widths: 14 18 22 14 32

   * - Job
     - Unit
     - Size
     - Method
     - What is proved
   * - ``fifo``
     - ``kls_fifo``
     - 3 entries of 8 bits
     - PDR
     - The count equals pushes minus pops and stays within the depth. Any one pushed entry, chosen freely, stays in the FIFO with exactly as many entries ahead of it as when it entered, less the pops since, and leaves with its own data at the head. So no entry is lost, duplicated or reordered.
   * - ``err_queue``
     - ``kls_err_queue``
     - 3 sources, 4 slots, 2-bit reports
     - PDR
     - Each cycle, the queue takes as many of the registered reports as it has free slots (the head leaves in the same cycle) and counts the rest in ``dropped_o`` one cycle later. ``valid_o`` is high exactly while a taken report waits. A report with any value, offered once, leaves at most once, never before it was offered, after every report taken in an earlier cycle and before every report taken in a later cycle. Which reports of one cycle are taken is not fixed, so the proof holds for any order among the sources.
   * - ``partition``
     - ``kls_partition``
     - small build (8 ways, 4 partitions)
     - k-induction, k = 2
     - A valid victim is one way (``victim_onehot_o`` is one-hot and matches ``victim_way_o``), inside the requesting partition's registered way mask, and neither deleted, fatal nor held, whatever the tags, occupancies, limits and replacement state.
   * - ``tracker_order``
     - ``kls_tracker_order``
     - 4 trackers, 2 pickers
     - PDR
     - For any two trackers, the age matrix says that the one admitted later is younger, and before either is admitted it keeps the index order of reset. Each picker returns exactly one candidate when it has any, and never one that has an older candidate beside it.
   * - ``dir_decide``
     - ``kls_dir_decide``
     - 4 cores in 2 clusters, one line present in the slice
     - PDR
     - One line is followed through any sequence of ReadShared, ReadUnique, CleanUnique, Evict and WriteBack requests from cores whose own copies allow them, one request at a time, with the snoop acks and their data arriving after any delay and cores dropping shared copies silently. The directory entry, with its pool vector, always names every core that holds a copy. A core with a unique copy is the only holder, and the entry is an owner pointer that names it.
   * - ``pool``
     - ``kls_pool_credit`` with ``kls_pool``
     - 2 partitions, 4 pool entries
     - bounded, depth 10
     - With any quotas and any requests, and with credits returned, converted and entries freed only by the partitions that hold them, the credits outstanding never exceed the pool's free count, a conversion always finds an index ready to take and that index is not in use, and the entries held by each partition match the conversions less the frees. This holds for the first 10 cycles after reset only. PDR gave no answer within 600 s with eight entries.
   * - ``ingress``
     - ``kls_ingress`` with ``kls_ingress_account`` and ``kls_wdrr``
     - 2 partitions, 4 entries, 3-bit line addresses
     - bounded, depth 9
     - With any requests on both ports, any held partition limits, and any free trackers and retirements, at most one entry more than the buffer holds is in flight. A request with any line, offered once, is admitted once, with its partition, transaction and kind, after exactly the requests of its partition taken before it (a core request before an I/O request of the same cycle), and never before it was taken. This holds for the first 9 cycles after reset only. PDR gave no answer within 600 s.
   * - ``wdrr``
     - ``kls_wdrr``
     - small build (4 partitions), any weights
     - PDR
     - A request that finds its partition idle (the queue empty for 16 cycles, its arrival cycle included, reset counting as empty) and stays eligible is granted within 11 cycles of its arrival, while the other partitions request, arrive and change weights at will. Queues fill only after an arrival and empty only after a grant. The requirement is 16 cycles.
   * - ``wdrr_reach``
     - ``kls_wdrr``
     - as ``wdrr``
     - cover, depth 40
     - Such a request can go 10 cycles after its arrival without a grant, so 11 cycles is the exact worst case.
   * - ``wdrr_short_reach``
     - ``kls_wdrr``
     - small build, weights 4:2:1:1
     - cover, depth 26
     - A request that finds its queue empty after fewer than 16 empty cycles can go 16 cycles without a grant, so the idle partition's bound does not extend to it. No upper bound is proved for it (see below).

Assertions in simulation
------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Concurrent assertions
   * - ``kls_fifo``
     - A queue of the pushed entries: the count equals its size and the head equals its oldest entry.
   * - ``kls_err_queue``
     - A queue of the reports of every cycle that found slots: ``valid_o`` is high while a taken report waits, the leaving report is one of the oldest cycle's reports, and ``dropped_o`` counts the reports beyond the free slots.
   * - ``kls_ingress``
     - A queue per partition of the buffered requests: every grant takes its partition's oldest request with all its fields, and each partition's count equals its queue's size.
   * - ``kls_partition``
     - A valid victim is one-hot, outside ``blocked_i`` and inside the registered way mask.
   * - ``kls_tracker_order``
     - A stamp per admission: the age matrix matches the stamps, and each picker names the candidate with the oldest stamp.
   * - ``kls_pool_credit``
     - The credits outstanding never exceed the entries that no partition holds. The check in ``kls_tag_decide`` that a ReadShared completing with a credit finds a pool entry ready was already there.
   * - ``kls_wdrr``
     - A counter per partition of the cycles in which its queue was empty: a request that finds the queue idle and stays eligible, with the grant enabled, is granted within 8 cycles plus the number of partitions (12 in the small build, 24 in the full build). This is the bound that the late boost gives for any size, one cycle looser than the small build's proof.
   * - ``kls_tag_decide``
     - The directory steps of each committed core request on a present line: a shared data response leaves every core named before and the requester named, a unique copy (unique or exclusive data, or Comp to CleanUnique) leaves an owner pointer that names the requester, and a lookup writes an owner pointer only when no other core is named.

The directory decision has no clock, so its assertions stand in ``kls_tag_decide``, which instantiates it. They check each step of the directory rather than the state of the private caches, which only the testbench holds.

What the proofs do not cover
----------------------------

- The proofs hold at the sizes above. The units are written for any size, but a fault that shows only with more entries, sources or ways is not excluded by them.
- ``dir_decide`` follows a line that stays in the slice, with one request at a time. Misses, fills and victims, I/O requests, line deletion and a pool vector with an uncorrectable error are not modelled. That requests to one line arrive one at a time is the tracker chain's job, and ``tracker_order`` proves only the age order that the chain is built on. The linking of a new tracker behind the youngest tracker of its line is in ``kls_tracker`` and is not proved.
- The writeback buffer (``kls_wb_buffer``), the data buffer's staging and the wake of a sleeper after its resource frees (``kls_tracker``) have no proof. Their simulation assertions are those the units had before.
- ``ingress`` is bounded, and it runs with the unit enabled and initialized, with known opcodes only and with limits that do not change. The error report of a bad opcode is not checked.
- ``pool`` is bounded, so a loss of credits or entries that needs more than 10 cycles after reset is not excluded. In the proof a conversion takes the pool entry in the same cycle, and the pool's vector reads and writes are tied off.
- ``wdrr`` holds the grant enabled and the followed request eligible. In the ingress a request without a tracker credit, or a busy admission stage, adds cycles that the bound does not count.
- The full build's bound of 24 cycles on an idle partition's first grant is not proved. It is checked in simulation only.
- No upper bound is proved on the wait of a request that finds its queue empty after fewer than 16 empty cycles. PDR gave no answer within 600 s for a bound of 40 cycles at weights 4:2:1:1, nor for 128 cycles at any weights, and BMC from reset stalls after about 24 cycles.
- The proof front end cannot read ``$onehot``, so the SECDED decoder is replaced by ``dv/formal/kls_formal_secded_dec.sv`` in jobs that load it. Those jobs tie off every read through the decoder.
