Design
======

Kamsack-LDPC decodes and encodes non-binary quasi-cyclic LDPC codes over
GF(16), GF(32) and GF(64) on one clock. Firmware places descriptors in a
submission ring in host memory. The block fetches them, moves data over a
128-bit AXI4 master, decodes or encodes, and writes one completion record per
descriptor, in order, to a completion ring. Registers are on AXI4-Lite. What
you see at the ports is specified in the interface chapter, and the arithmetic
of the decoder in the chapter "Decoding algorithm".

Block diagram
-------------

::

   AXI4-Lite --> nbl_host --- registers, rings, job table, code slots, irq
                   |  ^ descriptors, completions
                   v  |
   AXI4 <------> nbl_dma --- read engine (8 bursts outstanding), write engine
                   |  ^ LLR and HARQ streams        ^ output, HARQ write-back,
                   v  |                             | codewords, completions
               nbl_ratemat --> staging RAM --+--> nbl_symllr --> channel vectors
                                             +--> nbl_enc --> codeword stream
   decode core (nbl_core):
     nbl_code --> nbl_ctrl --> nbl_app (LANES banks) <--> nbl_perm
                                  <--> nbl_vnu x LANES <--> nbl_cnu x LANES
     channel vectors --> nbl_vnu x LANES --> APP init rows
                  check-state RAM, edge RAM, channel-decision RAM

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - function
   * - ``nbl_host``
     - AXI4-Lite registers, submission ring fetch, descriptor validation, the
       in-order job table, code slots with the shadow table and their two read
       ports, completions, error status and interrupt
   * - ``nbl_dma``
     - AXI4 master with read and write clients, unaligned buffers, at most 8
       reads outstanding, bursts that never cross 4 KB, per-request errors
   * - ``nbl_ratemat``
     - staging of a DECODE: depuncturing, deshortening, HARQ combining and
       write-back into the staging RAM
   * - ``nbl_symllr``
     - staged bit LLRs to full channel vectors for the APP init
   * - ``nbl_enc``
     - systematic encoder with forward substitution, reading its code slot one
       entry a cycle through the encoder port of ``nbl_host``
   * - ``nbl_out``
     - output of decoded information symbols and the symbols-changed count
   * - ``nbl_code``
     - walk of the active code through the code port of ``nbl_host``, edge
       orders, addresses
   * - ``nbl_ctrl``
     - slot schedule, interlocks, iterations, syndrome and termination
   * - ``nbl_ctrl_issue``
     - part of ``nbl_ctrl`` that decides both phases in their slot cycles,
       issues the APP reads, starts the permutation and leads each window to
       the lanes and the check-state and edge RAMs
   * - ``nbl_ctrl_verdict``
     - part of ``nbl_ctrl`` that tracks the windows in flight through the
       lanes, feeds the check nodes, accumulates the syndrome and gives the
       verdict on each iteration
   * - ``nbl_app``
     - APP memory in LANES banks
   * - ``nbl_perm``
     - circulant rotator and coefficient multiply
   * - ``nbl_vnu``
     - variable-node unit, one per lane, which also selects and packs the
       channel vectors of the APP init
   * - ``nbl_cnu``
     - check-node unit with trellis, minimum basis and check state, one per
       lane
   * - ``nbl_mlgd``
     - majority-logic engine for cyclic codes, in builds with MLGD = 1
       (section "Majority-logic build")
   * - ``nbl_clock_gate``
     - clock-gate wrapper of the core, ``nbl_mlgd`` and the slot tables in
       builds with MLGD = 1

A scan of ``rtl/`` for repeated code (``duplicates``), run before release
1.0, found 390 pairs, 339 of them alike by shape alone and 279 of those
boilerplate. The largest pairs share port lists and assertion shapes, such
as the handshakes of ``nbl_enc`` and ``nbl_ratemat`` and the window fields
of ``nbl_ctrl`` and ``nbl_ctrl_issue``.

Job pipeline
------------

Jobs flow in order through four stages. At most one job is in stage and at
most one decode is in each core. An encode and a job that failed before
execute pass execute without a core and wait in the job table for their
completion.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - fetch
     - ``nbl_host`` reads descriptors through ``nbl_dma``, validates them and
       places them in the job table (depth 4, or 8 with two pipelines).
   * - stage
     - DECODE: ``nbl_dma`` reads the LLR stream and, when ``combine`` is set,
       the HARQ stream. ``nbl_ratemat`` fills the staging RAM and writes the
       combined stream back to the HARQ buffer. ENCODE: ``nbl_enc`` reads the
       information symbols, encodes and writes the codeword. That frees the
       stage, and the job then waits in the job table for its completion.
   * - execute
     - DECODE only: ``nbl_symllr`` turns the staged LLRs into channel
       vectors, which releases the staging RAM, the variable-node lanes
       truncate them into the APP, and the core decodes.
   * - retire
     - DECODE: ``nbl_out`` writes the information symbols. Then ``nbl_host``
       writes the completion record. Records are written strictly in job
       order, so a finished encode waits for the decode ahead of it.

Staging of job k+1 starts once the staging RAM is free and completes while
job k decodes. The output of job k is read from the APP between decodes and
overlaps the init of job k+1. The APP belongs to the last decode that
finished until ``nbl_out`` has read all its rows. ``nbl_out`` marks it as
pending at the decode's done handshake and clears the mark after the last
row. A job that fails before execute, and an encode, never decode, so they
neither take nor clear the mark, and the next decode still waits for the
output of the last one. The init writes a row only after that output has
read it, and it holds its last row until the output has read every row.
Because the lanes that truncate the init vectors cannot stall, the rule is
applied where ``nbl_symllr`` issues the staging reads of a row (section
"APP init through the lanes"). The decode of job k+1 therefore never starts
while rows of job k wait in the APP. Without that hold, a job with a shorter
code would finish its init early, and its decode could end before the output
of job k had been read.
The output writes of job k can still be in flight over AXI when the decode of
job k+1 ends. The finished decode then waits in the job table until
``nbl_out`` has received the last write response of job k, so either order of
finishing is handled. ``nbl_out`` works on one output at a time from its row
reads to that response, so an error response of the write client always
belongs to the output being written.

In a build with MLGD = 1 a decode on a cyclic slot executes on ``nbl_mlgd``
instead of a core, and its init takes the staged bit LLRs without forming
channel vectors (section "Majority-logic build").

A job that fails takes one abort path wherever it is. The DMA client of the
failed transfer stops two cycles after the error response and shows the error
to its unit, and the rate matcher, the one unit with several streams open,
stops the others in that cycle (section "DMA buffers"). The job issues no new
transfers, its outstanding read data is absorbed, every write burst whose
address was accepted still gets all its data beats (with WSTRB = 0 after the
error, except for the beats already queued for W), and it releases the
staging RAM at once. It then passes execute as a bubble and retires in order
with its status. The rate matcher also ends its walk in the cycle of the
error, so nothing of the failed walk is left when the next job is set up. An
error on the output write of job k never blocks the init of job k+1.

Second decoder pipeline
-----------------------

A build with ``CFG.PIPES = 2`` instantiates the decode core twice
(``gen_core[0].u_core`` and ``gen_core[1].u_core`` in ``nbl_top``). Each core
has its own ``nbl_code``, ``nbl_ctrl``, ``nbl_app``, ``nbl_perm`` and lanes,
and its own APP, check-state, edge and channel-decision memories.
``nbl_host``, ``nbl_dma``, ``nbl_ratemat``, the staging RAM, ``nbl_symllr``,
``nbl_enc`` and ``nbl_out`` are shared. The front end stays one job at a time.
The rate matcher stages one beat in 16 cycles (section "DMA buffers"), so
staging a default-code decode takes about 9,100 cycles and its init 773 more,
and the front end can start a decode about every 9,900 cycles. Two cores of
about 30,400 cycles each stay busy, and the steady state measured by the
top-level test ``throughput2`` (``make test_top2``) is 15,252 cycles per
codeword. Decodes shorter than about
19,800 cycles, such as early-terminated ones, are paced by the front end
rather than by the cores. ``CFG.PIPES = 1`` is the release build, with one core at
``gen_core[0].u_core``.

.. code-block:: text

   nbl_ratemat --> staging RAM --+--> nbl_symllr --> [reg] --+--> core 0 --+
                                 |                           +--> core 1 --+--> [reg] --> nbl_out
                                 +--> nbl_enc

Dispatch
~~~~~~~~

``nbl_host_jobs`` keeps two marks for each core. A core is busy from the
handshake that gives it a decode until its done handshake, and ``nbl_out``
holds it (``out_hold``) from that done handshake until it has read the last
output row of the core. A core that is neither is empty. The next staged
decode in job order is offered to the lowest empty core. When no core is
empty, it is offered to the core whose output ``nbl_out`` is reading, and its
init then trails the output read row by row as in the release (section "APP
init through the lanes"). A core that has finished but whose output has not
started is never offered a decode, because its rows could wait behind the
output of the other core for a long time. Once offered, a decode stays
offered to that core until it is taken, because the core's handshake must not
change under it. A job that failed in fetch or stage, and an encode, takes no
core and passes execute at once.

``nbl_top`` records the core of the decode at the handshake (``init_core``)
and sends the channel vectors to that core only. ``nbl_symllr`` sees the
hold and the output frontier of that core alone, so an output read on the
other core never slows the init.

Output order
~~~~~~~~~~~~

Cores finish in any order, and the output follows the order of finishing.
``nbl_host_jobs`` queues the cores as they finish, the lower one first when
both finish in the same cycle, and offers the head of the queue to
``nbl_out`` with the job of that core's entry. ``nbl_out`` latches the core
(``out_core``), and ``nbl_top`` routes its row reads to that core and the
responses back. The core's status and iterations are written into the job's
entry at the done handshake, and the symbols changed and an output
``AXI_ERR`` when ``nbl_out`` reports the end of the write. From the done
handshake on, nothing of the job is read from the core but its APP rows and
channel decisions, so a core that takes its next job while its output is
still being read cannot change that output or its record.

Completions stay in job order. The record of each job is built from its
entry alone, and the completion writer waits for the job at the head of the
table, so a full completion ring or a failed completion write holds records
but never a core. An early-terminated decode on one core is written out and
releases its core while an older decode still runs on the other.

The job table holds 8 jobs with two pipelines: one job being fetched and
validated, one in stage, one in each core, and finished jobs waiting behind
an older one. The depth is a power of two because the table's pointers wrap
by their extra bit. ``CONFIG.JOBS`` reads the depth.

Code slots with two cores
~~~~~~~~~~~~~~~~~~~~~~~~~

Each core reads the slot storage through a code port of its own, so the
storage has three read ports with the encoder's. A core reads one entry for
every window of each stream, 14,400 entries in a default-code decode of about
30,400 cycles, so one port shared by two cores would be busy for about 95 %
of the cycles before the encoder and the derivations had any. A commit is sent
to both cores, each derives its own edge-order bits through its port in the
cycles its walk leaves free, also while it decodes, and the commit resolves
when both report that they are done. The commit does not wait for a core to
become empty. A commit into a slot that a queued job
uses is refused as in the release, whichever core the job runs on, because
every job in the table marks its slot in use until its completion is
written.

Register stages
~~~~~~~~~~~~~~~

The channel vectors on their way to the two cores and the output rows on
their way from them into ``nbl_out`` each pass one register stage in the
two-pipeline build, because their delay is mostly wire between the two cores,
which synthesis does not see. The channel register delays every init row by
one cycle, and the last row of the init travels through it with its data, so
the core starts its decode only after that row is written. ``nbl_top``
records the core of the init at the handshake, and ``nbl_symllr`` issues its
first staging read at least four cycles later, after its set-up steps, so the
hold and frontier it sees already belong to that core. The output register
adds one cycle to the row read latency. ``nbl_out`` keeps its credit of one
beat of rows in flight, so each beat of output takes one cycle more, about
79 cycles for the 79 output beats of a default-code decode, which only delays the release of a core
whose next decode already trails the read. The response select follows
``out_core``, which changes only when ``nbl_out`` takes its next output, after
the last response of the current one. The one-pipeline build has neither
stage.

Errors, reset and memory
~~~~~~~~~~~~~~~~~~~~~~~~

The abort path belongs to the job and is unchanged. A job that fails in
fetch or stage never reaches a core. A decode is staged only once every HARQ
write-back burst of the job has its response, so no staging error can arrive
after its init has started. An error on the output write of a job does not
stop ``nbl_out`` reading the rows of its core. The write client takes the
beats of bursts not yet claimed without waiting for the bus, and the beats of
bursts whose address was accepted go out with WSTRB = 0 as fast as the bus
takes them, so the core is released after the row reads of the job plus the
W stall of at most those claimed bursts. One reset covers the block and both
cores.

The second core adds its own memories, 320,160 bits, and no other memory
grows, so the two-pipeline build holds 694,752 bits of SRAM. The limit of
380,000 bits applies to the one-pipeline build.

Synthesis of the two-pipeline build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYN_PIPES=2`` synthesizes the whole block with two pipelines.
On the RTL of e033256 it gives 1,675,993 cells, 209,517 um2 of standard
cells, 164,734 flop bits and 23 RAM macros holding 694,752 bits, and a worst
setup slack of +0.690 ns at 400 MHz at the slow corner, in ``nbl_perm``. The
longest stages hold 1.595 ns of logic in ``nbl_perm`` and 1.550 ns in
``nbl_vnu``. With the reset trees built (section "Reset timing") the worst
recovery slack is +2.113 ns (``nbl_cnu``) and the worst removal slack
+0.121 ns (glue), and the reset reaches the unit ports 0.110 to 0.198 ns
after the clock, inside the reset budget. The run took 37 minutes for Yosys
and 24 minutes of OpenROAD timing at 9.4 GB, 63 minutes in all, beside other
runs. The table gives each unit inside the block, both cores and every lane
counted.

.. list-table::
   :header-rows: 1

   * - unit in ``nbl_top``
     - cells
     - area (um2)
     - flop bits
     - logic (ns)
     - slack (ns)
   * - ``nbl_vnu``, 16 lanes
     - 737,216
     - 90,937
     - 55,440
     - 1.550
     - 0.742
   * - ``nbl_cnu``, 16 lanes
     - 454,272
     - 58,722
     - 56,400
     - 0.966
     - 1.318
   * - ``nbl_perm``, 2
     - 166,871
     - 18,921
     - 10,726
     - 1.595
     - 0.690
   * - ``nbl_host``
     - 103,576
     - 12,674
     - 12,188
     - 1.037
     - 1.253
   * - ``nbl_dma``
     - 47,333
     - 6,250
     - 6,632
     - 0.929
     - 1.330
   * - ``nbl_ctrl``, 2
     - 43,527
     - 5,542
     - 5,158
     - 0.966
     - 1.304
   * - ``nbl_code``, 2
     - 37,343
     - 4,795
     - 4,878
     - 1.327
     - 0.963
   * - ``nbl_symllr``
     - 8,630
     - 1,269
     - 1,238
     - 1.027
     - 1.286
   * - ``nbl_enc``
     - 6,115
     - 807
     - 793
     - 0.892
     - 1.282
   * - ``nbl_ratemat``
     - 3,378
     - 439
     - 428
     - 0.989
     - 1.277
   * - ``nbl_out``
     - 1,712
     - 240
     - 268
     - 0.888
     - 1.397
   * - ``nbl_app``, 2
     - 770
     - 91
     - 16
     - 0.668
     - 1.583
   * - glue of both ``nbl_core`` and ``nbl_top``
     - 65,250
     - 8,832
     - 10,569
     - 0.958
     - 1.205
   * - ``nbl_top``
     - 1,675,993
     - 209,517
     - 164,734
     - 1.595
     - 0.690

On release 1.2 RTL (08069df) the same run gave 1,665,746 cells, 208,688 um2,
164,733 flop bits and +0.730 ns, with 1.560 ns of logic in ``nbl_vnu`` and
1.530 ns in ``nbl_perm``; the RTL changes since then touch ``nbl_ctrl``,
``nbl_ratemat`` and ``nbl_host`` only (``nbl_ctrl_issue``, ``nbl_ratemat``,
``nbl_host_slots`` and ``nbl_host_regs``), and not ``nbl_perm``, whose
longer stage is the mapping variance of the known issues. On the RTL of
5fa41d6, before the GF(256) work, the run gave 1,671,556 cells, 208,808 um2,
164,732 flop bits and +0.637 ns, with 1.660 ns of logic in ``nbl_perm``.

The run merges the lanes of both cores into one module before mapping
(``syn/dedup.tcl``). The register stages of the channel vectors and the
output rows are in the glue of ``nbl_top``.

Changes in the one-pipeline build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The job table of the release build is the two-pipeline table at one core,
and it behaves as the release did for decodes: the next decode waits until
``nbl_out`` has taken the previous one, and every figure of the release is
kept. A job that takes no core now passes execute as soon as it is staged,
without waiting for the decode ahead of it to finish, and its record is ready
a cycle earlier. Its completion still waits for every older job.

GF(256) build
-------------

A build with ``CFG.GF_PMAX = 8`` and ``CFG.NM = 24`` decodes and encodes
codes over every field from GF(16) to GF(256), because the fields of a build
are every p from 4 to GF_PMAX, so GF(128) comes with it. The GF(256) build is
``nbl_pkg::CFG_GF256``: LANES = 8, NM = 24, GF_PMAX = 8, PIPES = 1. The slot,
the lanes, the schedule, the hazard interlock and the job pipeline are those
of the default build, and each lane still takes one vector per phase every
four cycles. The default build keeps every figure of release 1.1.

Field envelope of a compile
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The types that cross unit boundaries (``entry_t``, ``geom_t``, ``job_t``) and
the field tables live in ``nbl_pkg``, and a SystemVerilog package takes no
parameter. Their widths follow ``nbl_pkg::P_MAX``, which the define
``NBL_GF_PMAX`` sets for the whole compile (6 when it is not given), and
``FIELD_W``, ``EXP_W`` and ``ORDER_W`` follow from it (3, 6 and 7 bits at 6,
4, 8 and 9 bits at 8). Types inside the decode core follow ``CFG.GF_PMAX``
through ``nbl_types.svh``. You compile the GF(256) build with
``+define+NBL_GF_PMAX=8`` (Verilator) or ``-D NBL_GF_PMAX=8`` (slang and the
synthesis flow), and every make target that builds it does so. The envelope
of a build is max(6, GF_PMAX), so a build with GF_PMAX 5 is compiled at 6, as
in the release, and the default build is compiled without the define. Its
package types are then those of the release. Logic that the GF(256) build
added inside the units (the NM_eff counts, for example) is present in the
default build too, and ``make synth`` measures whether it grew.

The builds are GF_PMAX 5, 6 and 8. NM 24 goes with GF_PMAX 8, at LANES 8 (the
GF(256) build) and LANES 4, which the unit and core tests run. GF(128) is not
a build of its own: its codes run on the GF(256) build.

``nbl_top`` checks the configuration at elaboration and stops with an error
when ``CFG.GF_PMAX`` exceeds ``nbl_pkg::P_MAX``, and when ``CFG.PIPES = 2``
comes with a GF_PMAX above 6. The second pipeline is not offered at GF(128)
or GF(256) because that build has never been synthesized or timed. Its
channel-vector fan-out between the cores would carry 3,072 bits per cycle,
four times what its one register stage was sized for, and each core would
hold 715,736 bits of SRAM.

Widths
~~~~~~

.. list-table::
   :header-rows: 1

   * - item
     - GF(64), NM 16
     - GF(256), NM 24
   * - stored vector (mask, decision position, NM - 1 LLRs)
     - 64 + 4 + 90 = 158 bits
     - 256 + 5 + 138 = 399 bits
   * - check state (syndrome, rank, p x p coordinates, p x (min1, second value, edge))
     - 147 bits
     - 8 + 4 + 64 + 8 x 17 = 212 bits
   * - trellis table
     - 63 entries
     - 255 entries
   * - full vector inside ``nbl_vnu``, ``nbl_recover``, ``nbl_symllr``
     - 64 x 6 bits
     - 256 x 6 bits
   * - deviations into the trellis per cycle (NM/4)
     - 4
     - 6
   * - symbols of the edge and channel-decision RAMs, slot exponents
     - 6 bits
     - 8 bits

A field below NM has fewer symbols than a vector holds. Every unit and the
model then keep NM_eff = min(NM, q) entries: the select, the mask count, the
list length, the range of the decision position, the deviations into the
trellis and the assertions. A GF(16) vector on the GF(256) build is stored
whole, 16 entries with its decision, and its 8 unused list entries are
written as 0 and carry no deviation. A GF(16) code therefore stores the same
vectors on the GF(256) build as on the default build, where NM_eff is 16 as
well, and decodes to the same result.

Targets
~~~~~~~

The GF(256) reference code ``g256_r56`` has the default code's shape (Z = 63,
4 x 24 base, 90 circulants, 5,670 edges, 1,512 symbols, rate 5/6) over
GF(256). On the GF(256) build it must decode at 10 iterations, without early
termination and without AXI stalls, with staging overlapped, in at most
32,000 cycles per codeword, and the default code ``g64_r56`` must meet the
same bound on that build. The fixed point must come within 0.3 dB of
floating-point Min-max at FER 1e-2 on ``g256_r56`` and on ``g128_r56``, the
GF(128) code of the same shape, because the channel rule at p = 7 is only
exercised by a GF(128) code. Both builds must meet 400 MHz at the slow
corner.

Units at GF(256)
~~~~~~~~~~~~~~~~

Every unit keeps its structure, and most of them needed only their widths.
``nbl_enc``, ``nbl_out``, ``nbl_ratemat`` and ``nbl_dma`` were already
written in terms of P: the encoder multiplies by exponent addition modulo
q - 1, a 128-bit beat holds two symbols of 8 LLR bytes, and the staging word
is 96 bits. The changes are these:

- ``nbl_symllr`` sums the bit-LLR magnitudes of a symbol in two groups of 4
  bits at p = 7 and 8 and caps each half just above SAT, so the final adds stay
  8 bits wide even when HARQ-combined LLRs saturate. It keeps its latency and
  its rate of two channel vectors per cycle.
- ``nbl_perm_mul`` counts the wrapped mask bits of its 255-bit rotation in
  eight parts and adds them after its existing register, so the read and
  write latencies stay at 2 cycles. A field below NM rotates its list over
  its own q - 1 entries and clears the unused ones.
- ``nbl_rsel`` registers the tied symbols and their group counts ahead of the
  take at P > 6, and then the upper and lower limit of each group after the
  group prefix, so the prefix and the take each fit one cycle. The take reads
  the tie registers in place, because vectors arrive at least two cycles
  apart. ``nbl_vec_pack`` registers each half of its compaction midway.
  These three stages and the two of the front end below make ``VNU_LAT`` 17
  and ``INIT_LAT`` 12 at P = 8 (12 and 9 at P <= 6), and P1 and P2 21 and 24
  cycles (16 and 19).
- ``nbl_vnu_front`` spends one more cycle on each half of the minimum of
  u_raw at P > 6, so the minimum takes cycles 2 to 4 after the entry instead
  of 2 and 3. Two levels of groups of four reduce the 128 keys of a half to
  8 winners, which are registered, and the next cycle finds the smallest of
  them and of the lower half's winner. The decision of u is then known at
  the end of cycle 4, an even cycle, in which the recovery loads the old
  state of the vector that entered two cycles later. The front end therefore
  registers the decision, and the recovery loads it with the new state in
  cycle 5 and gives the new message in cycle 6. A phase-2 vector loads its
  new state into ``nbl_vnu`` in its entry cycle, and the next phase-2 vector,
  four cycles later, loads over it in cycle 4. ``nbl_vnu`` therefore copies
  the new state and its edge position into a second register one cycle
  later, which holds them through cycle 5. The front end adds one register
  stage to the collected vector and hands it on 6 cycles after the entry
  instead of 4. Channel vectors pass the front end in one cycle as before,
  so the two front-end stages add nothing to ``INIT_LAT`` (12 = 9 + 3, from
  the three stages above).
- At ``VNU_LAT`` 17 the lane gives phase-1 outputs in slot cycle 1 and
  phase-2 outputs in slot cycle 3, where the default build gives cycles 0
  and 2, and the APP runs of a phase-2 vector are written 23 and 24 cycles
  after its issue, in slot cycles 1 and 2. The new y_n of a phase-2 vector
  is written to the one-port edge RAM in an even cycle, because the port
  reads in odd cycles only, and an assertion in ``nbl_ctrl_issue`` checks in
  every run that a read and a write never meet on that port. The slot, the
  schedule rules and the interlocks are otherwise those of the default
  build, and a code of any field on the GF(256) build has these depths.
- The search for the minimum of w in ``nbl_vnu`` decides its lower five bits
  twice at P > 6, among the sums below 32 and among all sums, and the top
  bit chooses between the two. Symbols outside the field take part in
  neither search, and the split needs SAT of at least 32 (SAT is 63). The
  search thus takes one step of 256 bits less and no cycle more. The key
  that the select receives takes bits 5 to 1 straight from the clipped sum.
  Bit 0 is cleared only when the minimum is SAT and the unclipped sum w is
  exactly SAT, which makes that key SAT - 1, and SAT - 1 differs from SAT in
  bit 0 only because SAT is odd. The high-digit counters of the select
  therefore do not wait for the minimum.
- ``nbl_vnu`` registers the symbols of the field beside its field register
  at P > 6 and hands them to ``nbl_rsel`` (port ``field_set``), so neither
  the search over the sums nor the digit counters of the select decode the
  field in the cycle that uses it. The field register and the symbol register
  load from the same input in the same cycle, so the two always agree.
  ``nbl_rsel`` registers those symbols once more for its second digit
  cycle, beside its own field register ``s1_field``, which loads from the
  same field in the same cycle (Q = 256 flop bits at P > 6). At P <= 6 the
  lane decodes its field register as before and hands the result to the
  select, and the select decodes ``s1_field`` for its second digit cycle,
  which costs less than Q flops.
- The counters of ``nbl_rsel`` serve both digit cycles: ``s1_valid``
  chooses their inputs, and in the second cycle every symbol compares its
  high digit with ``s1_digit``. At P > 6 both fan out to 256 symbols ahead
  of the counters, so each group of four symbols takes the digit cycle from
  a copy of ``s1_valid`` of its own (64 flop bits, without reset), and each
  group of sixteen symbols takes the high digit from a copy of ``s1_digit``
  (16 copies of 3 bits). The digit copies are fewer because
  ``chosen_digit`` loads them at the end of its own count: one copy per four
  symbols moved the fanout there and made that path the longer one. The
  copies are kept apart in synthesis (``keep``), load in every cycle, and so
  equal ``s1_valid`` and ``s1_digit`` from the first cycle after reset,
  which two assertions check. At P <= 6 the counters take ``s1_valid`` and
  ``s1_digit`` themselves.
- ``nbl_cnu_extract`` takes three entries from each end of the mask to feed
  NM/4 = 6 deviations per cycle, and a slot beyond the list of a small field
  sends no deviation. ``nbl_basis`` splits its minimum search 256 to 16 to 1
  over its two cycles, and its second-value pass reads 16 table entries per
  cycle at P = 8 and skips the parts of the table that a smaller field leaves
  empty.
- ``nbl_ctrl_out`` registers the APP row, the channel decisions read with
  it and the set bits of each 8-bit chunk of its masks when CFG.GF_PMAX
  exceeds 6, and sums the 32 chunk counts by a tree of 5 adder levels instead
  of a chain, so an output read answers after 4 cycles instead of 3. Both
  words are taken from the RAM outputs in the cycle after the read, as
  before, so an init write to the channel-decision RAM in the next cycle
  cannot reach the row. Without the stage the path from the APP RAM through
  the chunk counts and the chain missed 400 MHz by 0.188 ns in the whole
  block. ``nbl_out`` keeps its credit of one beat of rows, so each beat of
  output takes one cycle more, about 79 cycles for the 79 beats of a
  ``g256_r56`` decode, while the output still runs ahead of the init that
  trails it. The default build elaborates the chain without the stage, and a
  compile whose field envelope differs from max(6, CFG.GF_PMAX) is refused,
  so the stage follows the build's GF_PMAX only.
- ``nbl_ctrl_verdict`` registers the exponent of the oldest phase-2 window
  every cycle when CFG.GF_PMAX exceeds 6, and the write path of
  ``nbl_perm`` takes its exponent from that register instead of from the
  read mux of the window FIFO. A phase-2 vector leaves the lanes at most
  once a slot, so its window has been at the head of the FIFO for at least
  one cycle when it pops, and the register adds no latency. ``nbl_perm``
  forms the inverse exponent by clearing the bits of e from the all-ones
  q - 1 instead of subtracting, which is exact because e < q - 1. Before
  the change the path from the read pointer of the FIFO through the
  subtraction into the wrap counts of a write multiplier was the longest
  stage of ``nbl_perm`` in the whole block, with 1.705 ns of logic and
  +0.589 ns of slack at LANES 2 (``make synth SYN_LANES=2 SYN_GF_PMAX=8
  SYN_NM=24`` on ca86ccd). The default build elaborates neither change,
  and ``make synth SYN_TOP=nbl_perm`` gives 86,957 cells and 5,239 flop
  bits with and without them.

Each added stage exists only at P > 6, and the NM_eff logic only where NM
exceeds 16, so the default build elaborates none of it.

.. list-table:: Depths of the lane units
   :header-rows: 1

   * - figure
     - default build
     - GF(256) build
     - measured by
   * - ``nbl_perm`` read and write latency
     - 2 and 2 cycles
     - 2 and 2 cycles
     - ``make test_app``
   * - ``VNU_LAT``, ``INIT_LAT``
     - 12, 9 cycles
     - 17, 12 cycles
     - ``make test_vnu``
   * - P1, P2
     - 16, 19 cycles
     - 21, 24 cycles
     - ``make test_core``
   * - basis latency at GF(16), GF(32), GF(64)
     - 38, 41, 44 cycles
     - 33, 37, 42 cycles
     - ``make test_cnu``
   * - basis latency at GF(128), GF(256)
     -
     - 49, 60 cycles
     - ``make test_cnu``
   * - output read latency of ``nbl_ctrl_out``
     - 3 cycles
     - 4 cycles
     - ``make test_core``

.. list-table:: Units synthesized alone at the GF(256) build, slow corner
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flop bits
     - worst slack (ns)
     - longest stage logic (ns)
   * - ``nbl_vnu``, one lane
     - 244,726
     - 30,363
     - 18,053
     - +0.409
     - 1.864
   * - ``nbl_cnu``, one lane
     - 131,620
     - 15,733
     - 11,538
     - +1.364
     - 0.924
   * - ``nbl_perm``, 8 lanes
     - 273,187
     - 30,334
     - 13,432
     - +0.819
     - 1.424
   * - ``nbl_symllr``
     - 26,639
     - 3,977
     - 3,791
     - +1.452
     - 0.826

Each row comes from ``make synth SYN_TOP=<unit> SYN_GF_PMAX=8 SYN_NM=24``,
the row of ``nbl_vnu`` on 0c4947e, the first RTL with the front minimum over
two cycles. The lane meets its area goal of 32,000 um2. Before the split it
measured 242,456 cells, 29,686 um2, 15,887 flop bits and +0.519 ns, with
stages of 1.742 ns (the minimum over the 256 sums), 1.708 ns (the front
minimum tree) and 1.694 ns (the high-digit counters of ``nbl_rsel``). The
split added 2,166 flop bits and took the front end to 1.589 ns. The minimum
over the sums measured 1.864 ns in that run, of which 0.63 ns are the decode
of the field register and its fanout to the 256 sums ahead of the search,
and the high-digit counters 1.738 ns, of which 0.46 ns are the same decode
inside ``nbl_rsel``. ``nbl_vnu`` therefore registers the field symbols
beside the field register at P > 6 and hands them to the search and to the
counters of ``nbl_rsel``. On eb79009, before the counters took the
registered symbols, the lane measured 258,138 cells, 31,706 um2, 18,309
flop bits and +0.526 ns, with the counters as its worst stage (1.752 ns).
The lane as described (9e38ade) measures 247,919 cells, 30,722 um2, 18,309
flop bits and +0.551 ns. Its worst stage is still in the counters of
``nbl_rsel``, 1.737 ns from the field register of the second digit cycle,
which is decoded again there, and every other stage is at 1.602 ns or less.
With those symbols registered for the second digit cycle as well (9275340)
the lane measured 258,821 cells, 31,886 um2, 18,565 flop bits and
+0.586 ns, the worst stage now 1.684 ns from ``s1_valid``, whose choice of
the counters' inputs fanned out through five buffer levels (270 ps) to the
256 symbols. With a copy of ``s1_valid`` per four symbols (5fa7c06) the
lane measured 252,749 cells, 31,370 um2, 18,629 flop bits and +0.574 ns,
the worst stage 1.709 ns from ``s1_digit`` through the same kind of fanout
into the high-digit compares. A copy of ``s1_digit`` per four symbols as
well (a4696c7) moved that fanout to the end of the count, where
``chosen_digit`` loads 192 copies: 257,162 cells, 31,785 um2, 18,818 flop
bits and +0.430 ns (1.802 ns into a copy). The lane as built therefore has
one copy of ``s1_digit`` per sixteen symbols (09ab99b), where the lane alone
measures 259,034 cells, 31,914 um2, 18,674 flop bits and +0.619 ns: the
counters 1.672 ns (from a copy of ``s1_valid`` into ``s1_need``), the
update 1.655 ns, the compaction 1.602 ns and the front end 1.597 ns. Inside
the whole block the same stages come out slower (below).

``make synth SYN_GF_PMAX=8 SYN_NM=24`` synthesized the whole block on the
RTL of 82bd7fc, with the count stage of ``nbl_ctrl_out``, to 3,188,000
cells, 395,626 um2 of standard cells, 279,115 flop bits and 12 RAM macros
holding 788,312 bits. Every path meets 400 MHz at the slow corner, with a
worst setup slack of +0.327 ns in ``nbl_vnu`` (1.967 ns of logic from the
front minimum into the shared recovery). ``nbl_perm`` has +0.490 ns (1.820 ns
of logic), and the logic outside the units that the timing report lists,
which includes ``nbl_ctrl_out`` inside ``nbl_core``, has +0.936 ns (1.336 ns,
the prefix tree of the output reads). The eight lanes of ``nbl_vnu`` take
207,321 um2 and those of ``nbl_cnu`` 117,096, and ``nbl_ctrl_out`` grew from
5,050 to 6,699 um2 with its stage. Yosys took 2 hours 6 minutes on a machine
loaded at 11 to 17, and OpenSTA held 11.1 GB when its memory was sampled. The run before the stage
(116491e) had failed by 0.188 ns on the path from an APP RAM through the
chunk counts and their chain into the first prefix register of the output
reads, with 2.350 ns of logic. Synthesized alone with 0.5 ns of input delay,
the unit had shown +0.860 ns, because that delay is shorter than the output
delay of the RAM macro.
``make synth SYN_GF_PMAX=8 SYN_NM=24`` on 09ab99b, the RTL as described,
gives 3,253,569 cells, 406,155 um2 of standard cells, 301,363 flop bits
and the same 12 RAM macros and SRAM bits, in 55 minutes of Yosys at 6.4 GB
and 86 minutes in all, with OpenSTA at about 11 GB. The worst setup slack
is +0.567 ns in ``nbl_vnu``, 1.735 ns of logic from a copy of the high
digit through the second digit count of ``nbl_rsel`` into ``s2_take``, and
the take limits of ``nbl_rsel`` are the only other endpoints below +0.6 ns.
``nbl_perm`` has +0.915 ns (1.402 ns), ``nbl_code`` +0.947 ns and the glue
+0.984 ns. The eight lanes of ``nbl_vnu`` take 219,076 um2, 27,385 um2 a
lane, and those of ``nbl_cnu`` 115,928 um2. The reduced block at LANES 2 on
the same RTL (``make synth SYN_LANES=2 SYN_NM=24 SYN_GF_PMAX=8``) gives
957,064 cells, 120,160 um2, 95,704 flop bits and +0.557 ns, with three
stages of the lane at 1.71 to 1.73 ns of logic: the search over the 256
sums into ``minimum``, the second digit count into ``s2_take`` and the
compaction into ``source_gap``. The block therefore falls 33 ps short of
the +0.6 ns that it must carry while ``nbl_vnu``, ``nbl_cnu`` and
``nbl_perm`` at GF_PMAX 8 are not laid out, and a register in each of those
three stages of the lane has not been built.
On the RTL of e033256 the LANES 2 block gives 952,841 cells, 119,790 um2,
95,705 flop bits and +0.565 ns, 1.724 ns of logic from a copy of the high
digit into ``s2_take``. With its reset trees (section "Reset timing") the
worst recovery slack is +2.114 ns and the worst removal slack +0.093 ns
(glue), and the reset reaches the unit ports 0.114 to 0.166 ns after the
clock. Yosys took 60 minutes and the OpenROAD timing 17 minutes at 5.5 GB,
beside other runs. The whole GF(256) block was not synthesized again on that
RTL, whose changes since 09ab99b are in ``nbl_ctrl_issue``, ``nbl_ratemat``,
``nbl_host_slots`` and ``nbl_host_regs``.
``make synth`` of the default build on cf8fda0, with the count stage, gave
890,912 cells, 112,302 um2, 91,909 flop bits and 374,592 bits of SRAM with
+0.661 ns of slack, against 893,668 cells and 112,595 um2 on 63bd40c and
896,829 cells and 112,850 um2 on the RTL of release 1.1, each with the same
flop and SRAM bits and the same flow. The run on cf8fda0 has 12 RAM macros,
and its longest stage holds 1.628 ns of logic in ``nbl_perm``, as on 63bd40c.

The netlist of ``nbl_vnu`` in the default build changes with the GF(256)
stages although its function does not. ``make synth SYN_TOP=nbl_vnu`` gives
51,436 cells, 6,298.3 um2, 3,360 flop bits and +0.822 ns (longest stage
1.470 ns of logic, in ``nbl_rsel``) on 09ab99b, 52,670 cells, 6,403.0 um2
and +0.875 ns on 5fa7c06, and 52,204 cells, 6,401.5 um2 and +0.849 ns on
9e38ade, against 52,909 cells, 6,450.4 um2, 3,360 flop bits and +0.848 ns
on d4f859d. The generate branches of the GF(256) build rename nets at
P <= 6, which moves the mapping of ABC (``nbl_vec_pack``, which is
unchanged, was mapped to 58 fewer cells in one of these runs). Flop bits and
depths are unchanged, the area is below that of release 1.1, and the longest
stage stays below the 1.474 ns of the release's units alone, but the slack
of the lane alone moved by -26 ps to +27 ps between runs. The default
netlist is compared with release 1.1 by cells, flop bits and SRAM bits only.
No equivalence check of the lane or of the whole default block against the
netlist of release 1.1 was run, and only ``nbl_perm_mul`` was proved
equivalent with Yosys.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - memory
     - organization at the largest code
     - bits
   * - APP
     - 8 banks x 189 words x 399 bits
     - 603,288
   * - check state
     - 32 words x 8 lanes x 212 bits
     - 54,272
   * - edge decisions
     - 720 words x 8 lanes x 8 bits
     - 46,080
   * - staging
     - 756 words x 96 bits
     - 72,576
   * - channel decisions
     - 189 words x 8 x 8 bits
     - 12,096
   * - total
     -
     - 788,312

The code envelope is that of the default build at every field: at most 1,512
symbols, 96 circulants, 256 check rows and 5,760 edges. The 380,000-bit limit
applies to the default build.

Majority-logic build
--------------------

A build with ``CFG.MLGD = 1`` also decodes cyclic codes, by majority logic,
on an engine of its own, ``nbl_mlgd``, beside the Min-max core. A DECODE on a
cyclic slot goes to ``nbl_mlgd`` and a DECODE on a QC slot goes to the core,
and the two run at once. The encoder gains a generator-polynomial mode for
cyclic slots. The core, ``nbl_mlgd``, the slot storage and the shadow table
each run behind a clock gate, so a cyclic decode clocks neither the core nor
the slot tables. The decoding rules are those of "Decoding algorithm"
(section "Majority-logic decoding"). The slot format and the commit checks
of a cyclic code are given in the interface chapter (section "Cyclic
codes"), and the descriptor fields, buffers and validation of a cyclic job
in sections "Descriptors", "Memory buffers" and "Validation and status" of
the same chapter.

.. code-block:: text

   staging RAM --> init read --+--> nbl_symllr --> Min-max core (gated) --+
                               +--> nbl_mlgd (gated) ---------------------+--> nbl_out
   slot storage (gated writes) --> code port, encoder port (nbl_enc, taps of nbl_mlgd)

Configuration
~~~~~~~~~~~~~

``nbl_pkg::cfg_t`` gains the field ``MLGD`` (0 or 1). ``CFG_DEFAULT`` and
``CFG_GF256`` have MLGD = 0, which is the default. Two builds have
MLGD = 1:

.. list-table::
   :header-rows: 1

   * - build
     - LANES
     - NM
     - GF_PMAX
     - PIPES
     - MLGD
     - compile
   * - ``CFG_ML``
     - 8
     - 16
     - 6
     - 1
     - 1
     - without the define, as the default build
   * - ``CFG_GF256_ML``
     - 8
     - 24
     - 8
     - 1
     - 1
     - ``NBL_GF_PMAX`` = 8, as the GF(256) build

``nbl_top`` stops elaboration with an error when MLGD is above 1, and when
MLGD = 1 comes with PIPES = 2, because that build has never been synthesized
or timed. The job table holds at least PIPES + MLGD + 3 jobs (one being
fetched, one in stage, one in each engine, and finished jobs that wait for an
older one), rounded up to a power of two because its pointers wrap by their
extra bit. Both builds therefore hold 8 jobs, and ``CONFIG.JOBS`` reads 8.

A build with MLGD = 0 generates none of the logic of this section except the
``CODE_GEOM.CYCLIC`` bit of the shadow geometry and its compare at the
commit, which the interface needs to refuse a cyclic table. That costs one
flop bit and a compare in ``nbl_host``, so the netlist of the default build
is not exactly that of release 1.0, and ``make synth`` of the default build
must show that its figures hold. The fields that ``geom_t`` and ``job_t``
gain are constant 0 in such a build, and synthesis removes them. Its core
runs on ``clk`` without a gate, as in the release.

Engine
~~~~~~

``nbl_mlgd`` holds the state of one cyclic decode in five arrays. A decode
is an init, then iterations of a syndrome pass and a vote pass, and a last
syndrome pass, as "Majority-logic decoding" defines.

.. list-table::
   :header-rows: 1

   * - array
     - contents
     - form
     - read
     - written
   * - decisions
     - z_j of every symbol
     - power order, p bits
     - by the syndrome pass at up to 16 addresses a cycle, and by the output
       through LANES of the same read ports
     - by the init, and by the vote pass where a decision changes
   * - channel decisions
     - the decision of every symbol after the init
     - polynomial form, words of LANES symbols
     - by the output, one word a row
     - by the init
   * - syndromes
     - S_i of every check
     - power order, p bits
     - by the vote pass at up to 16 addresses a cycle
     - by the syndrome pass
   * - lists
     - ML_NM (symbol, deficit) pairs of every symbol, the decision at
       deficit 0
     - symbols in polynomial form, unsigned deficits, words of four symbols
     - by the vote pass, once per symbol and pass, in address order
     - by the init, and by the vote pass once per symbol and pass
   * - taps
     - c_t, e_t, the first check of the vote pass and its exponent
     - registers
     - in every cycle of a pass
     - by the tap load and the first syndrome pass

The decisions and syndromes hold an exponent of the job's field, below
q - 1, or zero. Zero is the all-ones word of the array (63 at CFG_ML, 255 at
CFG_GF256_ML), which no exponent of any field of the build reaches, so the
code is one constant compare in every field. Every exponent path carries a
zero flag beside its exponent. A product with a zero decision is 0 whatever
its exponent sum, and a check with S_i = 0 votes z_j on every symbol it
meets, because S_i / h is then 0. The log of a zero sum, and of a decision
that changes to 0, gives the zero code.

Both passes take F = min(floor(16/rho), 4) checks or symbols a cycle, from
a table of 16 entries indexed by rho, because the RTL has no divide on
signals. F is 4, 2 and 1 at rho = 4, 8 and 16, so a pass of those codes
handles 16 edges a cycle. F is held at 4 below rho = 4. A symbol of the vote
pass reads and writes its whole list (30 bits at CFG_ML, 36 at
CFG_GF256_ML), and four symbols a cycle is what one word of the list RAM of
CFG_GF256_ML delivers (64 words of 144 bits on three register-file macros).
Sixteen would take nine macros, and at CFG_ML a window of 16 lists over
flops would need a read and write network larger than the whole area budget
of the engine. No reference code has rho below 4, and for every rho of 4 or
more F equals floor(16/rho).

Decisions, channel decisions and syndromes are addressed, not shifted. Each
read selects its entry by address, and a write changes only the entries that
it writes, so a stored value toggles only when it changes. Arrays of 4,096
bits or fewer are flops, larger ones sit behind ``nbl_ram_2p``. At CFG_ML
every array is flops. At CFG_GF256_ML the lists are a RAM and the other
arrays are flops.

The last cycle of a pass can hold lanes past n - 1, for example lane 3 of
the fourth cycle at n = 15 and F = 4. Such a lane is invalid. It writes no
syndrome, decision or list, feeds neither the flag nor any assertion, and its
addresses are not wrapped modulo n, so it never touches symbol 0 or check 0.
The init writes every list word that it touches whole, with an empty list
(every symbol 0, every deficit 0) in the slots past n - 1, and the
vote pass writes those slots back as it read them. No read of the engine
therefore returns a value that the job did not write, even from a random
state after reset.

Row i of tap t has the exponent e_t + i x s modulo q - 1. Each tap has a
row-exponent register that the syndrome pass starts at e_t and advances by
F x s a cycle. The tap load makes the offsets f x s modulo q - 1 for f = 1 to
4, lane f of a cycle adds offset f (lane 0 adds nothing), and the advance
adds offset F, which the three offsets below F do not give (at GF(16) and
s = 7 the advance at F = 4 is 13). A product h x z is then one addition of
exponents modulo q - 1 (an add and a conditional subtraction) and an antilog
table. The rho products of a check are summed by XOR in polynomial form. The
flag of the pass is the OR of those sums, taken before the log table, and
the syndrome is stored in power order after one log table per check.

The vote of check i on symbol j is sigma = z_j + S_i / h. Tap t of symbol j
meets check (j - c_t) mod n, whose exponent is e_t - c_t x s + j x s, because
n x s is a multiple of q - 1 in every committed table. Each tap therefore has
a second register that the vote pass starts at e_t - c_t x s and advances by
s a symbol, by offset F a cycle with lane f adding offset f. Its start needs
a product of two signals, so no multiplier is
built: the syndrome pass reaches check (n - c_t) mod n of every tap, and the
tap captures its row exponent there in the first syndrome pass of the job.
Every vote pass follows a syndrome pass, so the value is always ready. The
vote takes one exponent subtraction and an antilog table, and z_j comes in
polynomial form from the decision entry of the list. The votes are compared
with the listed symbols in polynomial form, so the vote pass needs no log
table per edge. A decision that changes is converted to power order once, on
its way to the decisions array.

The vote stages take the rho votes of a symbol together. They compare every
vote with the listed symbols and count the votes for each entry. A vote that
matches no entry competes for a place in the list, and the candidate is the
value with the most such votes, so the votes are also compared with each
other (120 comparisons at rho = 16). The stages then update the list once,
in two stages at rho = 16. The rules of "Majority-logic decoding" give the
same list for every order of the votes of one symbol, which this depends on.
A rule that depended on that order would make the update a chain of rho
steps, about four stages more at rho = 16, and the fill of a pass would
exceed 8 cycles.

The lists are read and written once per symbol and vote pass, in address
order, a word of four symbols at a time. At F = 3 a word holds symbols of two
cycles, so the read side keeps two words and the write side assembles one.
A list is written back before its next read, which belongs to the next vote
pass, so no read-after-write hazard arises inside a pass. The passes do not
overlap. A vote pass starts after the last syndrome write of its syndrome
pass, and the next syndrome pass starts after the last decision write of the
vote pass.

At the start of each job ``nbl_mlgd`` loads its rho taps through the encoder
port of the slot storage, one entry a cycle with the two cycles of latency of
every port. It has no port of its own, because it would be busy rho + 2
cycles of a decode (18 of about 5,650 on the (255, 175) code) and its select
of 384 entries of 20 bits alone is about 7,660 2:1 multiplexers. An arbiter
in ``nbl_host`` grants the port to ``nbl_mlgd`` ahead of ``nbl_enc``, whose
request then waits with its address unchanged, as the readers of the code
port do. The encoder keeps up to four entries in flight and in its buffer, so
an encode is delayed by at most rho cycles for each cyclic decode that
starts. The load takes rho + 2 cycles and overlaps the init. The tap load
also forms (n - c_t) mod n, which is n - c_t except 0 when c_t is 0, and the
offsets f x s by additions. The first syndrome pass starts only after both
the last tap with its derived values and the last init write, because
either can end last (at n = 17, rho = 16 and s = 0 the tap load takes 18
cycles and the init 12).

The init takes the staging reads that feed ``nbl_symllr`` for the core.
``nbl_symllr`` issues them as for a QC decode, two symbols a cycle, and for a
cyclic job passes the staged words to ``nbl_mlgd`` instead of forming channel
vectors. Its vector datapath stays behind its closed gate (section "Clock
gating"). ``nbl_mlgd`` forms the decision, the channel decision and the list
of each symbol from its p bit LLRs by the rule of "Majority-logic decoding",
and gives the shortened symbols (positions n - short_syms to n - 1) the form
of a known zero that the chapter defines. The vote pass reads those symbols
and writes their lists back as it read them, and it never writes their
decisions, so they stay the zero code through the job and count as 0 in every
syndrome. Section "Majority-logic decoding" must give shortened symbols the
same rule, so that the model and the RTL agree. The init takes ceil(n/2)
cycles and 3 more for the read, and the staging RAM is released when the last
staging read has returned its data, as for a QC decode.

When the flag of a syndrome pass is 0 and ``et`` is 1, the decode ends with
OK. Otherwise a vote pass follows, until ``max_iter`` vote passes have run. A
last syndrome pass then gives the verdict, OK when its flag is 0 and MAX_ITER
otherwise. The iteration count is the number of vote passes run.

Ports of the engine
~~~~~~~~~~~~~~~~~~~

The request and response types are type parameters of ``nbl_mlgd``, with
defaults in ``nbl_pkg``. Every request into the engine is a level that its
sender holds, with its fields stable, until the engine's ready is high in
the same cycle (section "Clock gating").

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk``
     - input
     - ``logic``
     - block clock, gated inside the engine
   * - ``rst_n``
     - input
     - ``logic``
     - block reset from ``nbl_sync_reset``
   * - ``wake``
     - input
     - ``logic``
     - work for the engine outside it: a decode offered to it or its output
       read (``out_hold``)
   * - ``job_req``
     - input
     - ``ml_job_req_t``
     - valid, slot, p, n, k, s, rho, ``short_syms``, ``max_iter`` and ``et``
       of the decode offered to the engine
   * - ``job_ready``
     - output
     - ``logic``
     - the engine takes the decode, 0 while gated
   * - ``tap_req``
     - output
     - ``ml_tap_req_t``
     - valid, slot and entry index on the encoder port, held until
       ``tap_ready``
   * - ``tap_ready``
     - input
     - ``logic``
     - the arbiter of the encoder port grants the request
   * - ``tap_rsp``
     - input
     - ``ml_tap_rsp_t``
     - valid and the entry (``nbl_pkg::entry_t``), two cycles after the
       grant
   * - ``init_req``
     - input
     - ``ml_init_req_t``
     - valid, one staging word (two symbols of p bit LLRs), its first
       symbol index and last
   * - ``init_ready``
     - output
     - ``logic``
     - the engine takes the staging word, 0 while gated
   * - ``done_rsp``
     - output
     - ``ml_done_rsp_t``
     - valid, status (OK or MAX_ITER) and iterations, held until
       ``done_ready``
   * - ``done_ready``
     - input
     - ``logic``
     - the job table takes the result
   * - ``out_req``
     - input
     - ``ml_out_req_t``
     - valid and the information row r that ``nbl_out`` reads
   * - ``out_ready``
     - output
     - ``logic``
     - the engine takes the row read, 0 while gated
   * - ``out_rsp``
     - output
     - ``ml_out_rsp_t``
     - valid, LANES decisions in polynomial form and LANES changed flags,
       three cycles after the read

Every transfer out of the engine completes while its clock runs. The busy
register stays 1 from the job handshake until the done handshake, and while
a tap response or an output response is due, so ``done_rsp``, ``tap_req`` and
``out_rsp`` are never valid in a cycle whose closing edge the gate stops.
Without that rule a ``done_rsp`` that waits behind a core finishing in the
same cycle could see its ``done_ready`` with the gate closed, stay valid and
be taken a second time.

The output read uses LANES of the 16 decision read ports of the syndrome
pass and LANES of the 16 antilog tables of the vote pass, which are idle
because the engine never runs a pass beside an output read. The channel
decisions are read one word of LANES symbols a row, and a register keeps the
word before it, so a row that starts inside a word is rotated out of the two
words. The antilog adds the third cycle of the read. ``nbl_out`` keeps its
credit of one beat of rows, as for the four-cycle reads of the core at
GF_PMAX 8.

Row r of an output read covers positions n - k + LANES x r to
n - k + LANES x r + LANES - 1. Positions past n - 1 read 0 with their changed
flag clear, and ``nbl_out`` drops the lanes past the last information symbol
that is not shortened, as for a QC decode.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - stage
     - syndrome pass
     - vote pass
   * - 0
     - tap pointers give the rho x F decision addresses, decisions read,
       edge exponents formed
     - list word and the rho x F syndromes read
   * - 1
     - product exponents (add modulo q - 1)
     - vote exponents (subtract modulo q - 1)
   * - 2
     - antilog of each product
     - antilog, XOR with z_j
   * - 3
     - XOR of the products of each check
     - votes compared with the list, counts per entry
   * - 4
     - log of each syndrome, syndrome write, flag
     - deficits raised and lowered, new decision
   * - 5
     -
     - renormalization, saturation and displacement
   * - 6
     -
     - list word write, log of a changed decision, decision write

The length of a pass is counted from the cycle of its first read in stage 0
to the cycle of its last write, both included. A syndrome pass takes
ceil(n / F) + 4 cycles and a vote pass ceil(n / F) + 6, or + 7 with the read
cycle of the list RAM at CFG_GF256_ML. The control starts the next pass from
a registered end of the pass, one cycle after its last write. The bound that
the engine testbench checks on every pass is ceil(n / F) + 8 cycles over
that interval. Each stage is planned at about 1.6 ns of logic or
less. The longest are expected in the 255-to-1 decision reads of stage 0 and
the counts of stage 3 at GF_PMAX 8.

The (255, 175) code has rho = 16 and F = 1. At 10 iterations without early
termination a decode takes 128 + 3 cycles of init, 10 syndrome passes of
259 cycles, 10 vote passes of 262 and a last syndrome pass of 259, each with
the cycle that starts the next, then the done handshake and an output read
of 22 rows, about 5,650 cycles in all. With every pass at its bound and that
cycle the init and the passes take 131 + 21 x 264 = 5,675 cycles, about
5,720 with the output, against the target of 5,890. The staging of the
next job (128 beats at one beat in 16 cycles) overlaps the decode. At CFG_ML
the length-63 code (rho = 8, F = 2) takes about 850 cycles and the length-15
code (rho = 4, F = 4) about 230, which the planned throughput tests are to
measure and report.

Dispatch and output
~~~~~~~~~~~~~~~~~~~

``nbl_mlgd`` is an engine of its own kind in the dispatch of section
"Dispatch". The engines are the PIPES cores, numbered from 0, and
``nbl_mlgd`` as engine number PIPES (1 in both builds), and the job table
records the engine of each decode in its entry. The next staged decode in
job order goes by the kind of its slot, which the entry took at validation.
A decode on a QC slot is offered to a core by the rules of section
"Dispatch". A decode on a cyclic slot is offered to ``nbl_mlgd`` once the
engine is empty, neither busy nor held by ``nbl_out``, and stays offered
until it is taken. ``nbl_mlgd`` never takes a decode beside an output read,
because its init rewrites the decisions that the output reads, and its
output is short (at most 32 rows). A job that fails in fetch or stage, and an
encode, take no engine.

The two engines run at once when the next decode in job order finds its
engine empty. There is one staging RAM, and a staged decode waits in it for
its own engine, so the decodes behind it wait as well. With the jobs Q1, Q2
and C1 in that order, Q2 waits in staging for the core for a whole decode of
Q1 (about 32,000 cycles on the default code) and C1 starts only after that,
while ``nbl_mlgd`` idles. With Q1, C1 and Q2 both engines run at once. A
cyclic decode cannot pass a staged one, because that needs a second staging
RAM. You get both engines busy by interleaving the two kinds of decode.

Engines finish in any order, and ``nbl_host_jobs`` queues them as they
finish, the lower engine first when two finish in the same cycle, so a core
goes ahead of ``nbl_mlgd``. ``nbl_out`` latches the engine of the head of the
queue (``out_engine``, which replaces ``out_core``), and ``nbl_top`` routes
its row reads and their responses through the select in front of
``nbl_out``. That select has no register stage in either build, as in the
one-pipeline build. At the done handshake the status and iterations go into
the job's entry, and the symbols changed and an output ``AXI_ERR`` when the
output ends, so the engine belongs to its next job from then on. Completions
stay in job order with one interrupt, and a record is built from its entry
alone.

For a cyclic job ``nbl_out`` takes k as the number of information symbols and
reads rows from 0, and ``nbl_mlgd`` adds n - k to the position. ``nbl_out``
counts the symbols changed from the flags of the response as for a core, and
drops the shortened lanes from the output and from the count.

Other changed units:

.. list-table::
   :header-rows: 1

   * - unit
     - change
   * - ``nbl_host``
     - the cyclic fields of the shadow geometry and ``CODE_STEP``, the
       checks of a cyclic commit, the cyclic fields of the slot geometry and
       of ``job_t``, the validation of a cyclic job (interface chapter,
       section "Validation and status"), the engine field of the job table,
       the arbiter of the encoder port between ``nbl_enc`` and ``nbl_mlgd``
       and the gates of the storage and the shadow table. The shadow array
       moves into a module of its own, ``nbl_host_shadow``, which holds its
       gate
   * - ``nbl_ratemat``
     - the shortened symbols of a cyclic job are positions n - short_syms to
       n - 1, and a cyclic job has no punctured symbols. It stages and
       combines the buffers of section "Memory buffers" of the interface
       chapter with N = n
   * - ``nbl_symllr``
     - passes the staged words of a cyclic job to ``nbl_mlgd``, and gates its
       vector datapath (section "Clock gating")
   * - ``nbl_enc``
     - the generator-polynomial mode below, a gate for its LFSR, and a
       request on the encoder port that waits for its grant
   * - ``nbl_out``
     - the information count and row base of a cyclic job, the engine select
   * - ``nbl_core``
     - its clock gate, and a commit request held until the core acknowledges
       it
   * - ``nbl_top``
     - ``nbl_mlgd``, the engine select and the elaboration checks

The commit checks n x s modulo q - 1 without a divide. It folds the product
into p-bit digits with an end-around carry over a few cycles, because
q - 1 = 2^p - 1. It keeps the positions of the taps checked so far, at most
15, and compares each new tap with them for reason DUPLICATE.

Encoder
~~~~~~~

On a cyclic slot ``nbl_enc`` divides x^(n-k) m(x) by g(x) in a Galois LFSR,
one information symbol a cycle, and the remainder is the parity. The QC mode
is unchanged.

While the information symbols are staged, the encoder reads g_0 to
g_(n-k-1) through the encoder port (entries rho to rho + n - k - 1), one a
cycle. It converts each exponent to polynomial form with the antilog table
of the job's field (``ZERO`` gives 0) and writes it to the coefficient
register of its stage. In the first cycle of that load the encoder clears
the state and the coefficient of all L stages, so the stages below
L - (n - k) hold 0 whatever the job before left in them (the parity of an
earlier encode shifted down in its output mode, or the coefficients of a
longer g(x)). The coefficients are loaded once per job and hold still during
the division, which starts after the last of them.

The feedback multiply sits inside a one-cycle recurrence, where a log table,
an exponent addition and an antilog table would take about 22 gate levels
(design review row 111). Each tap is therefore a polynomial-basis multiplier
by the constant in its register. The feedback f (the input symbol XOR the top
stage) is expanded once a cycle into f x alpha^b for b = 0 to p - 1, a linear
map of the job's field shared by every stage. Stage i then takes the XOR of
those terms selected by the bits of its coefficient, and adds the stage
below. By count the path is about 9 gate levels with its fan-out buffers,
well inside the stage budget at GF_PMAX 8.

The LFSR is aligned to its top stage. g_i goes to stage L - (n - k) + i, the
stages below it hold coefficient 0 and stay 0, and the feedback always comes
from stage L - 1, so a shorter g(x) adds no select to the recurrence.
Information enters from the highest position down, read from the staging
RAM in decreasing address. The shortened symbols are zeros at the top and
are skipped, because zeros fed into an empty register leave it empty, so the
division takes k - short_syms cycles, at least one because validation keeps
short_syms below k. The codeword stream is then the
n - k parity symbols, from stage L - (n - k) up, followed by the information
symbols read again in increasing address, n - short_syms symbols in all. In
its output mode the register shifts down one stage a cycle, and the output
takes stage L - (n - k) through a select fixed for the job, outside the
recurrence.

L is min(SLOT_ENTRIES - 1, 2^GF_PMAX - 2), because k and rho are both at
least 1: 62 stages at CFG_ML and 95 at CFG_GF256_ML. Each stage holds p bits
of state and p bits of coefficient, 744 flop bits at CFG_ML and 1,520 at
CFG_GF256_ML. A build with MLGD = 0 builds no LFSR. The LFSR runs behind a
gate of its own inside ``nbl_enc``, which opens with the job handshake of a
cyclic encode, one cycle ahead of the clear, and closes after the last
parity has left, so a decode does not clock it. An encode of the
(255, 175) code takes 175 cycles of division and 255 symbols of output after
its information load, and the coefficient load overlaps that load.

Clock gating
~~~~~~~~~~~~

``nbl_clock_gate`` is the clock-gate wrapper. Its simulation model in
``rtl/`` is an ``always_latch`` that is transparent while ``clk`` is low and
a continuous AND of ``clk`` with the latch, so the gated edge falls in the
same active region as the edge of ``clk`` and every flop on either side
samples the values from before the edge's nonblocking updates. A latch
written as a continuous assignment that feeds itself would be a
combinational loop for Yosys and UNOPTFLAT for Verilator. ``syn/asap7`` maps
the wrapper to an integrated clock gate of the PDK (``asap7sc7p5t_SEQ``,
ICGx1 to ICGx8DC), which is a latch and an AND as well. ``make elab`` waives
the one latch of the model, in ``nbl_clock_gate``, because it is the latch
of a clock gate, and synthesis and layout time the gated branches through
the gate with its clock-gating checks.

.. list-table::
   :header-rows: 1

   * - gated unit
     - gate in
     - opens on
     - stays open while
   * - Min-max core
     - ``nbl_core``
     - a decode offered to it, a commit that needs its edge-order
       derivation, its output read
     - it holds a job, derives or drains its pipelines
   * - ``nbl_mlgd``
     - ``nbl_mlgd``
     - a decode offered to it, its output read
     - it holds a job or drains its pipelines
   * - slot storage
     - ``nbl_host_table``
     - a commit whose table passed its checks
     - the copy runs
   * - shadow table
     - ``nbl_host_shadow``
     - a write to ``CODE_DATA``
     - the write is pending
   * - encoder LFSR
     - ``nbl_enc``
     - the job handshake of a cyclic encode
     - the encode runs
   * - vector datapath of ``nbl_symllr``
     - ``nbl_symllr``
     - the init handshake of a QC decode, at least three cycles before its
       first staged word
     - vectors are in its pipeline

The gates exist in builds with MLGD = 1 only. Each sits in the top module of
its unit, so the layout of ``nbl_mlgd`` carries its gate. The read issue of
``nbl_symllr``, which also feeds a cyclic init, stays on ``clk``. The host,
DMA, rate matcher, staging, the rest of the encoder and ``nbl_out`` are not
gated.

The enable of a gate is a register of the unit's top module on ``clk``. It
loads the OR of the unit's wake input (work pending outside it) and its busy
register (work inside it), so it opens on work pending, not on a completed
transfer, and closes only when both are clear, after the output read has
ended and the pipelines have drained. The gate passes the edge that ends
cycle t exactly when the enable register is high in cycle t. A request
raised in cycle t is therefore taken at the edge that ends cycle t + 1 at
the earliest.

Every request into a gated unit is a level held until the unit takes it on its
own clock, and the unit's ready outputs, which acknowledge a request, are its
own registers ANDed with the enable register. They read 0 while the unit is
gated, and a transfer never completes in a cycle whose closing edge the gate
stops (design review row 109). This covers the job offers, the commit request
to the core, the storage copy and the shadow writes. Streams that run inside a
job (the init, the tap reads and the output reads) run while the gate is held
open by the busy register.

A transfer out of a gated unit must also complete while its clock runs,
because the unit drops the valid on its own edge. A unit therefore keeps its
busy register at 1 until every valid that it sends has been taken or, for a
valid without a ready (a response), has been dropped: the done handshake of
a core or of ``nbl_mlgd``, its last output response and its last tap
request. Every other signal that leaves a gated unit is one of its
registers or is held stable while it is gated. The slot storage is read
through its ports while its gate is closed, because a read of a stable flop
needs no clock, and the address and data registers of the ports run on
``clk``. An AXI4-Lite write to ``CODE_DATA`` is answered once the shadow table
has taken it, two or three cycles later than in a build without the gates.
The register file performs one access at a time, so a read that arrives
while that write waits is performed after it and sees the entry and
``CODE_INDEX`` that the write left.

``rst_n`` from ``nbl_sync_reset`` resets every gated unit asynchronously,
whether its clock runs or not, and nothing else resets one. The enable
registers reset to 0, and the reset lasts at least two edges of ``clk``, so
the latch of every gate has taken the closed enable before reset ends and no
gated flop sees an edge near the release. While gated, a unit keeps all its
state:

.. list-table::
   :header-rows: 1

   * - gated unit
     - state kept while gated
   * - Min-max core
     - the edge-order bits and layer tables of every slot, which the next
       decode needs, and the memories and control of its last job, which it
       does not
   * - ``nbl_mlgd``
     - the arrays and taps of its last job, which the next init rewrites
       before any read, and its control, idle
   * - slot storage
     - the active code of every slot
   * - shadow table
     - the loaded entries, which you can read back

A cyclic decode clocks ``nbl_mlgd`` and the units that are not gated. By count
the engine holds about 4,600 flop bits at CFG_ML: 3,246 in its arrays and the
c_t and e_t of its taps, about 500 in the other tap registers and offsets,
and about 900 in its pipeline registers, pointers and counters.
``nbl_host`` outside its tables, ``nbl_dma``, ``nbl_symllr``, ``nbl_enc``,
``nbl_ratemat`` and ``nbl_out`` hold about 11,900 flop bits by the synthesis
of section "Whole block", less the vector datapath of ``nbl_symllr``, which
is now gated, and part of the glue of ``nbl_top`` comes on top. The LFSR is
gated as well. The ungated flops are therefore between two and three times
the engine and the main risk to the energy budget (section "Budgets"). The DMA
client buffers, which idle through a decode, are the next to be gated if
``make power`` misses the budget.

Assertions
~~~~~~~~~~

These assertions are to be written with the RTL, as concurrent properties at
the end of the module named, without the sequence operators that Verilator
does not check.

.. list-table::
   :header-rows: 1

   * - property
     - module
   * - no transfer into a gated unit completes in a cycle whose closing edge
       its gate stops: a valid and its ready imply the enable register
     - ``nbl_core``, ``nbl_mlgd``, ``nbl_host_table``, ``nbl_host_shadow``
   * - every valid that a gated unit sends (``done_rsp``, ``out_rsp``,
       ``tap_req`` and those of the core) implies its enable register
     - ``nbl_core``, ``nbl_mlgd``
   * - the LFSR loads only while its enable register is 1, and no staged
       word enters the vector datapath of ``nbl_symllr`` while its enable
       register is 0
     - ``nbl_enc``, ``nbl_symllr``
   * - a ready output is 0 while the enable register is 0
     - the same
   * - the enable register is 1 while the busy register is 1
     - the same
   * - a request level stays high, with its fields stable, until it is
       taken
     - ``nbl_host_jobs`` (decode offers), ``nbl_host_slots`` (commit
       request, copy, shadow writes), ``nbl_mlgd`` and ``nbl_core`` on their
       inputs
   * - every list that is written holds deficit 0 at its decision, the
       decision equals the one written to the decisions array, and no
       deficit is negative before it is stored
     - ``nbl_mlgd``
   * - each list word is read and written once per vote pass, in address
       order
     - ``nbl_mlgd``
   * - a pass lasts at most ceil(n / F) + 8 cycles from its first read to
       its last write
     - ``nbl_mlgd``
   * - the first syndrome pass of a job starts after its last tap response
       and its last init write
     - ``nbl_mlgd``
   * - a lane past n - 1 writes nothing, and the decisions of the shortened
       positions are the zero code from the end of the init to the end of
       the job
     - ``nbl_mlgd``
   * - the flag of a syndrome pass equals the OR of its valid sums in
       polynomial form, and a stored syndrome is the zero code exactly when
       its sum is 0
     - ``nbl_mlgd``
   * - from the clear to the end of the division, the state and coefficient
       of every stage below L - (n - k) are 0
     - ``nbl_enc``

Memories of the majority-logic builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The algorithm chapter fixes ML_NM at 3 and the deficit width at 4 bits
(section "Majority-logic decoding"), and the figures below use them.

.. list-table::
   :header-rows: 1

   * - array
     - CFG_ML (n up to 63, p = 6)
     - CFG_GF256_ML (n up to 255, p = 8)
   * - decisions
     - 63 x 6 = 378 bits, flops
     - 255 x 8 = 2,040 bits, flops
   * - channel decisions
     - 378 bits, flops
     - 2,040 bits, flops
   * - syndromes
     - 378 bits, flops
     - 2,040 bits, flops
   * - lists
     - 16 words x 4 x 3 x (6 + 4) = 1,920 bits, flops
     - 64 words x 4 x 3 x (8 + 4) = 9,216 bits, RAM (1R1W, three
       ``fakeregfile_64x64``)
   * - taps
     - 16 x (6 + 6) = 192 bits, and about 500 in the row-exponent, vote and
       (n - c_t) registers and the offsets, flops
     - 16 x (8 + 8) = 256 bits, and about 660 in the same registers, flops
   * - encoder LFSR
     - 62 x (6 + 6) = 744 bits, flops
     - 95 x (8 + 8) = 1,520 bits, flops
   * - SRAM of the build
     - 374,592 bits, as the default build
     - 788,312 + 9,216 = 797,528 bits

The slot storage keeps its 20-bit entries at CFG_ML, because a tap position
of 64 or more is stored as 63 (interface chapter, section "Cyclic codes").
At CFG_GF256_ML the shift field grows to 8 bits for the tap position, so an
entry is 24 bits and the storage 9,216 bits, 768 more than in the GF(256)
build. The slot geometry gains the cyclic flag, n, k, s and rho for each
slot.

Budgets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - budget
     - figure
     - build, run
   * - throughput at 10 iterations, without early termination or AXI
       stalls, staging overlapped
     - at least 95 Mb/s of information at 400 MHz, at most 5,890 cycles per
       codeword on the (255, 175) code
     - CFG_GF256_ML, whole block, top-level throughput test
   * - one pass
     - ceil(n / F) + 8 cycles from its first read to its last write,
       F = min(floor(16/rho), 4)
     - both builds, engine testbench
   * - cycles per codeword of the length-63 and length-15 codes
     - reported with the pass arithmetic
     - CFG_ML, top-level throughput test
   * - energy per decoded information bit
     - at most a tenth of the Min-max mode's on the default code, measured
       on the length-63 code
     - CFG_ML, ``make power``
   * - ``nbl_mlgd`` standard-cell area
     - at most 8,000 um2
     - CFG_ML, ``make synth SYN_TOP=nbl_mlgd``
   * - SRAM
     - at most 380,000 bits
     - CFG_ML, ``make synth``
   * - accuracy
     - the fixed point within 0.3 dB at FER 1e-2 of the same algorithm with
       full lists (ML_NM = q) and unbounded reliabilities, 5,000 frames per
       point, and the RTL bit-exact with the model on every test frame
     - the length-63 and length-255 codes, the model's accuracy runs
   * - timing
     - 400 MHz at the slow corner, whole block synthesized, ``nbl_mlgd``
       and the changed units laid out
     - CFG_ML and CFG_GF256_ML, ``make synth`` and ``make pnr``

The energy comparison takes the Min-max mode on the default code and the
majority-logic mode on the length-63 reference code, the largest cyclic code
that CFG_ML takes. ``make power`` is still to be written. It runs OpenSTA's
``report_power`` on the synthesized netlist at the TT corner with switching
activity from a simulation of each stream, reports the share of nets that
the activity annotates, and also reports the idle block with both gates
closed. None of these figures has been measured, because the RTL of this
build does not exist yet.

The energy budget counts leakage, because the block leaks in every cycle of
a decode. The default code carries 1,260 x 6 = 7,560 information bits in
30,475 cycles (``make test_core``), 4.03 cycles a bit. The length-63 code
takes about 850 cycles for 37 x 6 = 222 bits, 3.83 cycles a bit, with
k = 37 taken from the binary code of the same geometry until the model lists
the dimension. The cycles a bit are nearly equal, so the majority-logic mode
must draw at most about 10.5 % of the power of the Min-max mode. Part of that
power does not depend on the mode: the leakage of the whole block, gated
units and the 374,592 bits of SRAM included, and the clock of the ungated
flops and of the clock tree up to the gates. That part sets the floor of the
energy per bit, and it must stay well under 10.5 % of the Min-max power to
leave room for the engine. The floor has not been computed, because no power
figure of the block exists, so the energy target is at risk. ``make power``
reports the idle block with every gate closed, which is that floor, as a
share of the Min-max power before it reports the two modes.

The area budget of ``nbl_mlgd`` was rechecked by count, not by synthesis. The
engine holds about 4,600 flop bits. Its 16 decision read ports and 16 syndrome
read ports select among 63 entries of 6 bits, about 11,900 2:1 multiplexers,
beside 32 antilog and log tables of 64 entries and the network of the 16 list
words. ``nbl_host_table`` measured 7,048 um2 for 7,720 flop bits, their hold
multiplexers and two selects of 384 entries (section "Synthesis results"),
about 23,000 2:1 multiplexers in all. The engine is therefore expected at
about 6,000 to 7,000 um2, inside the budget with a small margin. Sharing the
read ports and antilog tables with the output read saves about 5,000 2:1
multiplexers and eight antilog tables of that estimate.

Code slots
----------

Storage and ports
~~~~~~~~~~~~~~~~~

The active codes of all slots are kept in one storage, ``nbl_host_table``
inside ``nbl_host``. It holds ``CFG.SLOTS`` tables of ``CFG.SLOT_ENTRIES``
entries, and each entry keeps its block row, block column, exponent and shift
in 3 + 5 + GF_PMAX + 6 bits. The default build holds 4 x 96 entries of 20
bits, 7,680 bits. The storage is a flop array without reset behind its own
module, because it has one write port and two read ports, and an ASAP7
register file has one read port, so two ports would need two copies of every
table. An entry is read only after the commit that wrote it, so nothing
depends on its contents after reset. The shadow table stays a separate array
of ``CFG.SLOT_ENTRIES`` entries with reset, because you can read it back and
reset clears it. Dropping the block-row field of a stored entry would save
part of the storage, and has not been built.
The shadow geometry holds all four bits of ``CODE_GEOM.P`` in every build,
because the commit must refuse p = 12 to 15 in builds below GF(256), while a
slot keeps only the ``nbl_pkg::FIELD_W`` bits of a p that passed. In those
builds a ``CODE_DATA`` exponent with bit 14 or 15 set is stored as 63 in the
6 bits of the shadow entry, and the range check refuses it in every field up
to GF(64).

The commit writes the storage through the write port, one entry a cycle, and
only a table that passed every check of the commit. The readers rely on
that: entries are grouped by block row in increasing order, every block row
holds at least its diagonal entry, and the entry count is at most
``CFG.SLOT_ENTRIES``. A reader asks only for an entry below the entry count of
a valid slot, which ``nbl_host`` asserts, so an entry left over from a longer
code of an earlier commit is never read. Each read port returns one entry a
cycle from a registered address:

.. list-table::
   :header-rows: 1

   * - cycle
     - read port
   * - t
     - the reader presents ``req_valid`` with a slot and an entry index
   * - end of t
     - the port registers the slot and the index
   * - t + 1
     - the port selects the entry (384 to 1 at the default build) and
       registers it at the end of the cycle
   * - t + 2
     - ``rsp_valid`` and ``rsp_entry`` are at the port output

A port takes a request in every cycle and never stalls, so it has no ready.
The exponent leaves the port zero-extended to the ``nbl_pkg::EXP_W`` bits of
``nbl_pkg::entry_t`` (6, or 8 in the GF(256) build), the format of
``CODE_DATA``. The selection is the only
logic between the address and the data register. With the buffers that the
fan-out of the registered address needs, it measures 0.469 ns of logic
(section "Synthesis results"), well inside the stage budget of 1.6 ns.

.. list-table::
   :header-rows: 1

   * - port
     - reader
     - reads
   * - code port
     - ``nbl_code``
     - the derivation of the edge orders after a commit, and the walk of
       phase 1 (stream 1) and phase 2 (stream 2) during a decode
   * - encoder port
     - ``nbl_enc``, and with MLGD = 1 the tap load of ``nbl_mlgd``
     - the row scan at the start of an encode, then one entry for every check
       row and edge of each block row, and the rho taps at the start of a
       cyclic decode

No unit receives a whole table, and ``nbl_top`` selects nothing. An encode and
a decode read through different ports, so they read in the same cycle without
meeting, even when they read the same entry. In a build with MLGD = 1 the
encoder shares its port with the tap load of a cyclic decode through the
arbiter of section "Majority-logic build".

Arbitration of the code port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``nbl_code`` has three readers of the code port and grants one request a
cycle, by fixed priority: stream 1, then stream 2, then the derivation. A
request that is not granted waits with its address unchanged. The response
two cycles after a grant belongs to the reader that was granted, and every
reader keeps a two-stage valid line of its own grants to pick it up, so a
response is never taken by another reader. A flush or a new job clears the
request stage, the valid lines and the window buffers of both streams, which
returns all their credits, so the responses of a walk that was abandoned are
dropped. The encoder clears its own in the same way when a job starts or
ends.

A stream asks for an entry only while it holds fewer than two windows that
are requested and not yet taken by ``nbl_ctrl`` (two credits, counting the
window that ``nbl_ctrl`` takes in the same cycle). Stream 1 therefore wins at
most two cycles in a row, stream 2 waits at most two cycles and the
derivation at most four. The derivation never delays a window.

In steady state ``nbl_ctrl`` takes a phase-1 window in cycle 0 of the slot
and a phase-2 window in cycle 2. Each stream asks for the replacement in the
cycle in which it gives a window away, so the two streams ask in different
cycles and are granted at once, and the derivation of a commit gets cycles 1
and 3. A window asked for in cycle t is in the stream's window buffer in
cycle t + 3. The buffer then still holds the window that ``nbl_ctrl``
decides on next (in cycle 3 for phase 1, cycle 1 for phase 2), and the
replacement is needed for the decision after that, 7 cycles after the
request, so the walk never makes ``nbl_ctrl`` wait, even when a request
waits two cycles.

Busy cycles
~~~~~~~~~~~

The walk reads one entry per window, not one per cycle, because every
window is one circulant of one group. For the default code (GF(64), Z = 63,
4 x 24, 90 circulants, rows of 21 to 24 entries, 8 groups per layer) each
stream reads 8 x 90 = 720 entries an iteration.

.. list-table::
   :header-rows: 1

   * - reader
     - entries read, default code
     - cycles
   * - stream 1 and stream 2, 10 iterations
     - 2 x 7,200 = 14,400
     - 2 of the 4 cycles of each slot while a decode of about 30,000 cycles
       runs, so the code port is busy for about half of a decode. ``make
       test_core`` counts 14,400 reads in the 30,681 cycles of a job of the
       default code
   * - derivation after a commit
     - 90 (count) + 90 (fill) + 90 (match) = 270
     - about 300 with the code port free, up to about 600 while a decode
       walks. In ``make test_core`` the commit into a second slot during a
       decode of the default code waited 195 cycles for the walk
   * - encoder, one encode
     - 90 (scan) + 63 x 90 = 5,670 (multiply-accumulate) = 5,760
     - one a cycle, except the cycles in which a parity write takes the
       staging RAM

After an early stop at most two windows of each stream have been read and
are dropped. The walk ends with the last window of iteration max_iter, and
the encoder reads nothing past its last block row.

Latency
~~~~~~~

The first window of phase 1 reaches ``nbl_ctrl`` 6 cycles after the job
handshake, against 5 before, because a stream loads the order of layer 0 in
the cycle after the handshake. The first window of phase 2 can come one cycle
later, when its first request waits for phase 1. The init of every code in
the envelope takes longer than that, so the decode does not start later. In
steady state the walk adds no cycle, for the reason given above, and ``make
test_core`` measures the same 30,475 cycles per codeword as before.

``nbl_enc`` keeps the job sequence, the information load, the placement of the
symbols and the codeword output. ``nbl_enc_walk`` holds its side of the
encoder port (the row scan and the stream of entries) and ``nbl_enc_mac`` the
multiply-accumulate pipeline from an entry to the logarithm of a row sum. The
encoder asks for the next entry while fewer than four of its entries are
requested or waiting in its buffer, counting the entry that it takes in the
same cycle. Three would cover the two cycles of the port and the cycle of its
buffer, so it reads one entry a cycle. The fourth keeps the depth of the
shared ``nbl_fifo`` off 2^n - 1, where its range assertion is constant and
``make lint`` refuses it. It scans the table once per job while it loads the
information symbols, and records where each block row starts and the exponent
of its diagonal entry. This replaces the pass over the row before each block
row (one cycle an entry and one more), so an encode of the default code takes
8,616 cycles in ``make test_stage``, 95 fewer than before. The entries of the
next block row are read ahead while the last parities of a row are written, so
no block row waits for the port. The scan takes entries + 3 cycles. An encode
whose information load is shorter than that waits for the scan.

A commit now copies the shadow table into the slot, one entry a cycle, after
its checks and before the switch, which adds entries + 2 cycles. The
derivation reads the storage through the code port at the lowest priority, so
it takes up to twice as long while a decode walks. ``LOAD_STATUS`` reads BUSY
for that time and fetching waits at the sampled index as before.

Edge orders
~~~~~~~~~~~

The orders of section "Walk" put each entry of a layer either in a first part
or in a last part, and keep table order within each part. ``nbl_code``
therefore keeps one bit per entry and stream instead of a position per entry:
``fed`` (stream 1 puts the entry last) and ``feeds`` (stream 2 puts it
first). With the layer table (first entry and degree of each block row) this
is 2 x 4 x 96 + 4 x 8 x 13 = 1,184 flops at the default build, against
3,840 + 416 for two orders of 5-bit positions. When a stream enters a layer
it loads a vector of 2 x 32 bits, the entries of the layer that go first
followed by those that go last, taken from the slot's bits at the layer's
first entry. The next edge is the lowest set bit at or above the stream's
search position, so the stream walks exactly the orders of section "Walk" and
stays bit-exact with the model. The derivation becomes shorter, because the
two passes per layer that wrote the orders are gone: it counts the rows,
then fills and matches each layer, and clears and sets the bits on the way.

Builds with fewer slots
~~~~~~~~~~~~~~~~~~~~~~~

The package constants ``nbl_pkg::SLOTS``, ``SLOT_W``, ``CIRC_MAX`` and
``CIRC_W`` remain the envelope of the interface. They size the slot field of
descriptors and of ``CODE_COMMIT`` and ``LOAD_STATUS``, the register fields of
``CODE_ENTRIES`` and ``CODE_INDEX``, the four ``SLOT_GEOM`` registers, and the
per-slot geometry, in-use and ready vectors between the units, whose entries
for slots that are not built are constant 0. ``CFG.SLOTS`` and
``CFG.SLOT_ENTRIES`` size what holds a code: the storage, the shadow table,
the layer tables and order bits of ``nbl_code``, and the ranges of the two
read ports, which no reader ever exceeds (each port asserts it). Whatever a
build cannot hold is refused with BAD_CODE as the interface chapter states:
a commit into a slot at or above ``CFG.SLOTS`` (reason SLOT), a table of more
than ``CFG.SLOT_ENTRIES`` entries (reason ENTRIES), and a descriptor that names
a slot that is not built, whose ``SLOT_GEOM`` is never valid. Writes to
``CODE_INDEX`` and ``CODE_DATA`` past the last shadow entry are refused, and
firmware reads the built sizes from ``CONFIG.SLOTS`` and ``SLOT_ENTRIES``.
``nbl_host_table`` stops elaboration of a build with ``CFG.SLOTS`` outside 1 to
4 or ``CFG.SLOT_ENTRIES`` outside 1 to 96, which the register fields could not
report. The shadow registers and ``CODE_COMMIT`` refuse writes while
``LOAD_STATUS`` reads BUSY, which covers the copy, so the shadow table never
changes under it.

Commits that meet other work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - what happens
   * - commit into slot s while a decode on slot s' walks
     - The copy writes slot s through the write port while the walk reads
       slot s' through the code port, and the two never touch one entry.
       The derivation then reads slot s at the lowest priority and writes
       only the layer table and bits of slot s. The windows of the decode are
       not delayed, and the commit takes longer.
   * - commit into the slot of a decode that walks
     - Cannot be reached: a job that walks is in the job table, so the commit
       is refused with SLOT_IN_USE before anything is written. ``nbl_host``
       asserts that the write port never writes a slot that a job in the table
       names, and ``nbl_code`` that no commit and no derivation names the slot
       of the job that walks.
   * - encode and decode reading in the same cycle
     - Each reads its own port and gets its entry two cycles later, also when
       both read the same slot and entry.
   * - commit refused while a queued job holds the slot
     - The refusal is decided before the copy, so the storage, the geometry,
       the layer table and the bits of the slot are unchanged, and the queued
       job decodes or encodes with the old code. A job holds its slot from
       its validation until its completion record is written, also after an
       AXI error, while a job that failed validation holds none.
   * - commit while an encode on another slot reads
     - As for a decode: the encoder port and the write port never meet on one
       entry.
   * - reset during a commit
     - Every slot is invalid after reset, and the storage is written again by
       the next commit before any read.

Decode core
-----------

Lanes, groups and the slot
~~~~~~~~~~~~~~~~~~~~~~~~~~

A layer is one block row. Its Z check rows are split into G = ceil(Z/LANES)
groups, and lane l processes check row LANES x g + l of group g. A lane holds
one check node at a time and takes one truncated vector every 4 cycles, which
is the *slot*. A group therefore takes dc slots. When Z is not a multiple of
LANES the last group has idle lanes. Their memory accesses are suppressed, no
vector of either phase enters them, their check nodes take nothing, and they
add nothing to the syndrome. Phase 2 of such a group waits for the check
states of its active lanes only.

Each slot carries two streams. Phase 1 reads the APP vectors of the group
being accumulated and sends the variable-to-check vectors to the check-node
units. Phase 2 re-reads the APP vectors of the group whose new check state has
just been built, computes the updated vectors and writes them back. The
re-read costs one more APP read per edge and removes a variable-to-check
buffer of about 45 kbit, which the memory budget cannot hold. Phase 2
recomputes u bit-exactly because a layer writes each variable once, after its
own re-read.

Phase 1 and phase 2 are independent streams. A phase-1 stall on a hazard
never stops phase 2, because phase 2 is what clears the hazard.

The slot cycle is 0 in the first cycle after the init and counts through the
decode and its drain. It stays at 0 while the core is idle, in its init or
waiting for the done handshake, so every decode starts with cycle 0 and the
parity of a cycle is counted from there. The table gives the work of each
cycle in steady state. A phase-2 vector issued in cycle 2 writes its first
run 18 cycles later, in cycle 0, and its second run in cycle 1, which makes
P2 = 19.

.. list-table::
   :header-rows: 1

   * - slot cycle
     - APP read port
     - APP write port
     - check-state and edge RAMs
     - lanes and control
   * - 0
     - phase-1 run 1 (issue)
     - phase-2 run 1
     - edge write
     - phase-1 vector enters
   * - 1
     - phase-1 run 2
     - phase-2 run 2
     - read for the phase-2 vector
     - phase 2 decided for cycle 2
   * - 2
     - phase-2 run 1 (issue)
     -
     - check-state write
     - phase-2 vector enters
   * - 3
     - phase-2 run 2
     -
     - read for the phase-1 vector
     - phase 1 decided for the next cycle 0

Variable-node datapath
~~~~~~~~~~~~~~~~~~~~~~

Each lane has one variable-node datapath (``nbl_vnu``) that serves both
streams. Phase 1 is phase 2 with no new message: with c2v_new = 0 the sum w is
u itself, its minimum is 0 because u is renormalized, and the phase-2
renormalization keeps every entry (an entry at SAT stays at SAT, every other
entry is w - 0). The select then finds the same NM entries and the same
decision y_n that phase 1 needs. Both phases therefore take the same stages
with the same latency, and a flag that travels with the vector tells the
outputs apart and forces c2v_new to 0 for phase 1.

A phase-1 vector enters the lane in cycle 0 of the slot and a phase-2 vector
in cycle 2, four cycles after their issue in cycles 0 and 2. Every vector
therefore enters in an even cycle, and each stage has two cycles for a
vector. The lane spends the second cycle instead of a second copy of the
logic. The unpack and subtraction of the front end, the minimum of u_raw and
the compaction of the pack each work on half a vector (32 symbols at
GF_PMAX = 6, 16 at GF_PMAX = 5) in two consecutive cycles. The digit counters
of the select count over the whole vector and give one 3-bit digit in each of
the two cycles. One recovery of q symbols gives the old message in the cycle
after a vector enters and the new message four cycles after it. The two uses
fall in cycles of opposite parity, so they never meet as long as decode
vectors enter in cycles of one parity, which the slot schedule guarantees and
an assertion of ``nbl_vnu`` checks. Channel vectors of the init use no
recovery and may enter in either parity, at least two cycles apart and never
with decode vectors in the lane.

.. list-table::
   :header-rows: 1

   * - cycles after entry
     - stage
     - work
   * - 0
     - capture
     - the decision inserted into the stored list, the fill value and the
       count of stored symbols ahead of each group of eight symbols, and the
       old state, y_n and edge position loaded into the recovery's input
       register
   * - 1 and 2
     - front end
     - unpack, c2v_old of all q symbols in cycle 1, saturation-aware
       subtraction and the key of each symbol, one half per cycle
   * - 2 and 3
     - minimum of u_raw
     - smallest key of the lower half, then of the upper half with the lower
       half's winner, which gives m and the decision of u. The new state and
       the decision are loaded into the recovery's input register.
   * - 4
     - update
     - u = min(SAT, u_raw - m), c2v_new from the recovery (0 for phase 1 and
       the init), w = u + c2v_new
   * - 5
     - phase-2 minimum
     - m2 = min over w, one bit per step
   * - 6 and 7
     - select digits
     - one 3-bit digit of the threshold per cycle, from the same counters
   * - 8
     - select ties
     - ties at the threshold in rotated priority order, and the mask
   * - 9 and 10
     - pack
     - compaction of the listed symbols of each half
   * - 11
     - merge
     - the two lists joined and renormalized

The key of a symbol is u_raw with one bit below it that is 0 for index 0 and
for the indices above the rotation point. Ordered by key and then by index,
the symbols follow u_raw and then the rotated variable-domain priority, so the
smallest key gives m and the decision of u together, and the decision goes to
the recovery of the new message without a search of its own. A tie between
the lower half's winner and an upper-half symbol goes to the lower half.

The minimum m2 of w is at most SAT, because the decision of u has u = 0 and a
new message of at most SAT. The search therefore clips every sum to SAT and
decides m2 one bit at a time, the top bit first. The select takes a key of
the same order as the renormalized entry instead of the entry itself, so that
no subtraction stands ahead of its counters. A sum below SAT is its own key
and any other sum keys at SAT, except that a sum of exactly SAT keys at
SAT - 1 when m2 itself is SAT. The key that stands for LLR 0, the floor (m2,
or SAT - 1 in that case), travels with the vector. The decision is the first
symbol at the floor, and the pack renormalizes only the NM - 1 listed
entries, to SAT for a key at SAT and to the key less the floor for any
other.

The output is registered after the merge, so both phases have a latency of 12
cycles at every field size. P1 is 4 + 12 = 16 cycles and P2 is
4 + 12 + 3 = 19 cycles, within the limits of 16 and 20.

The old state and y_n of every vector, phase 1 or phase 2, are read from the
check-state and edge RAMs one cycle before the vector enters the lane, and
the entry cycle loads them into the recovery's input register. The new state
of a phase-2 vector comes from the check node (on the first vector of a group)
or from the core's hold register (on the others), and the lane keeps it in a
register of its own until cycle 3, because the phase-1 vector that enters two
cycles later reuses the input registers. Each other register of the datapath
is loaded by exactly one vector and read within the two cycles after that.
Where a value waits longer, or its register takes the next half in the
following cycle, a second register holds it. These are the two halves of
u_raw for the update and the upper half of the selected vector while the
pack works on the lower half.

The datapath has no stall and no back pressure. A phase-1 stall on a hazard,
or a slot without phase-2 work, leaves the entry cycle of that phase empty,
and the other phase is unaffected because it enters in its own cycle. Note
that the outputs of both phases appear in fixed cycles of the slot (cycle 0
for phase 1, cycle 2 for phase 2), so the phase-1 output and the phase-2
output never meet at the check node or at the APP write port.

Phase-2 vectors leave the lanes in issue order, so the verdict on iteration
i is taken as its last phase-2 vector leaves a lane, before the first
phase-2 vector of iteration i+1 reaches the write path. When decoding stops,
early or at max_iter, ``nbl_ctrl`` waits in its drain state until every
vector in flight has left the lanes and the write path has finished its last
APP and edge write. Phase-1 outputs of the abandoned iteration are not passed
to the check nodes, and phase-2 outputs of the abandoned iteration are not
written. The lanes are therefore empty when the next job starts its init, and
init vectors never share a lane with decode vectors (section "Termination").

A GF(64) build decodes GF(16) and GF(32) codes with the same timing. The
field size is set from the job before its init and changes only while the
lanes are empty. Each lane of ``nbl_vnu`` and ``nbl_cnu``, and ``nbl_perm``,
registers its own copy of the field size, because the one register in
``nbl_ctrl`` would otherwise drive several hundred gates across the core and
fail timing in the whole block. The copies load the value that register
takes next (the job's field in the cycle a decode is accepted, its own value
otherwise), so they change in the same cycle as it. They have no reset and
take the register's reset value at the first clock edge while reset is held.
``syn/rams.tcl`` keeps the units apart in synthesis, so that the copies are
not merged back into one register. A channel vector can enter
the lanes in the cycle after the job is accepted, so a copy that followed the
register would be one cycle late for it. Each unit asserts in simulation
that its copy equals the field whenever a vector enters, and that the copy
stays unchanged while the unit holds a vector, a row or a request that uses
it. Symbols at or above q are outside the field: the front end
still spends its cycle on the second half, but those symbols take no part in
any minimum, decision or selection, the recovery gives them 0, and the pack
leaves their mask bits clear. When q is at most NM (GF(16) at NM = 16) the
select keeps every field symbol.

The output of job k still reads the APP after job k+1 has set the field of
the lanes. The core therefore converts the output rows with a field of its
own, taken while each decode offers its done handshake and kept until the
next one, and ``nbl_out`` masks the symbols with the field of the job that
it retires. The next decode cannot end before the output has read every row
(section "Job pipeline"), so both hold the field of job k for the whole of
its output. Only handshakes load these fields: the core's field while a
decode offers its done handshake, the field of ``nbl_out`` on a retire
handshake and the field register of ``nbl_ctrl`` on a job handshake. A job
that has failed passes execute and retirement as a bubble inside
``nbl_host``, with none of these handshakes, so it loads no field. Because
a decode is offered to the core only after every job before it has entered
retirement, ``nbl_out`` always takes the decode whose rows the APP holds.
AXI backpressure on the output writes holds back its row reads and changes
neither field.

Symbols, decisions and exponents in the lanes, ``nbl_perm`` and ``nbl_ctrl``
are GF_PMAX bits wide, so a GF_PMAX 5 build carries 5-bit symbols and edge
words. Two paths keep the ``nbl_pkg::P_MAX`` bits of the field envelope of
the compile, which are 6 bits in every build up to GF(64) and 8 bits in the
GF(256) build. The exponent of a base-matrix entry keeps those bits in
``CODE_DATA`` from the code slots through ``nbl_code`` up to the inputs of
``nbl_ctrl``, because the slots hold entries as loaded. ``nbl_ctrl`` passes on
the low GF_PMAX bits, which hold every exponent that the commit checks let
through (e < q - 1). The output rows keep those bits of polynomial form from
``nbl_core`` through ``nbl_top`` to ``nbl_out``, which masks them with the
field of its job and writes each as one byte.

APP init through the lanes
~~~~~~~~~~~~~~~~~~~~~~~~~~

``nbl_symllr`` forms the channel vector c(x) of every symbol from the staged
bit LLRs (bit-to-symbol sums, saturation at SAT, reordering into power
indices, and the fixed vectors of punctured and shortened symbols) and hands
full vectors of q values to the core, S symbols per cycle with S = 2 at
LANES = 8 and S = 1 at LANES = 4 and 2, which is LANES/4 or more. Symbol s
goes to lane s mod LANES. Because the symbols arrive in order and in aligned
groups of S, lane l always takes vector l mod S of a group, so the channel
vectors need no switching network.

A channel vector enters the lane at the update stage in place of u_raw, with
m = 0 and c2v_new = 0, and takes the phase-2 renormalization, the select with
variable-domain priority (rotation 0), and the pack. c(x) has a zero at the
symbol whose bits equal the hard decisions, so the renormalization leaves it
unchanged, and the select keeps exactly the NM entries and the decision that
the stand-alone converter kept. The decision of the select is the channel
decision of the symbol. The lanes are idle during the init, and a lane takes
a channel vector at most once every two cycles, so the rate is limited by
``nbl_symllr`` only. A channel vector leaves the lane INIT_LAT cycles after
it enters (9, or 12 at P > 6), because it joins the update stage through the register at the end of
the front end.

The init always covers whole rows. ``nbl_symllr`` rounds N up to a multiple
of LANES and sends an erased vector (every value 0) for each symbol past N,
so every row has a vector in every lane. The core writes an APP row, and the
channel decisions of its LANES symbols, in the cycle in which lane LANES - 1
delivers its vector. A row enters the
lanes over LANES/S consecutive cycles, so the other lanes of the row
delivered at most LANES/S - 1 cycles earlier, and a lane gets its next vector
no earlier than LANES/S cycles after the previous one. Their output registers
therefore still hold the row. A row is never held at the lane
outputs. ``nbl_symllr`` instead issues the staging reads of a row only when
the row may be written: row r of job k+1 only when the output of job k has
received row r (its response, OUT_LAT cycles after the read) or has finished, and the last row only when it has finished. Both
conditions, once true, stay true until the init ends, and ``nbl_ctrl`` is in
its init state from the job hand-over to the last row, so a row that was
issued is written when it leaves the lanes. This keeps the hold of a short
job after a long one that the job pipeline describes. The staging RAM is
released once the last staging read has returned its data. The output also
reads whole rows, and ``nbl_out`` drops the lanes past its last symbol (the
information symbols less the shortened ones) from the output and from the
count of changed symbols.

The channel-decision RAM has one port, which the init writes and the output
reads share. An init row must be written in the cycle in which it leaves the
lanes, so it takes the port: ``nbl_ctrl`` drops ``out_ready`` in that cycle
and ``nbl_out`` holds its request to the next. Rows leave the lanes at most
once every LANES/S cycles (4 at LANES = 8 and 4, 2 at LANES = 2), so an
output read waits one cycle at most. The APP has a read and a write port and
needs no such rule. Because row r is issued only after the output has
received row r, the init never replaces a word that the output has yet to
read. ``nbl_core`` asserts in simulation that the two never take the port in
one cycle.

The init ends with the write of the last row. Rows are issued in order and
every channel vector takes the same INIT_LAT cycles, so by then every row has been
written and every channel vector has left the lanes. ``nbl_ctrl`` leaves its
init state in the next cycle, which is cycle 0 of the first slot. Phase 1 is
first decided in cycle 3 and reads the APP in the next cycle 0, 5 cycles
after the last init write at the earliest, so the pending marks need not
cover the init.
``nbl_core`` asserts in simulation that a decode reads only rows that the
init of its job has written.

APP memory and rotation
~~~~~~~~~~~~~~~~~~~~~~~

Symbol k of block column b has global index b x Z + k and is held in bank
(b x Z + k) mod LANES at address (b x Z + k) div LANES, so N = 1,512 fills 189
words per bank at LANES = 8. The lanes of group g read symbols
(LANES x g + l + s) mod Z of the column, where s is the circulant shift. That
window is at most two runs of consecutive global indices, so one bank sees at
most two accesses per window, for every Z including 63.

The banks are two-port memories with one read and one write port. Within a
slot the read port serves up to two phase-1 reads in cycles 0 and 1 and up to
two phase-2 reads in cycles 2 and 3, and the write port serves up to two
phase-2 writes. The schedule is fixed, so bank conflicts never stall the
core.

``nbl_perm`` routes bank outputs to lanes (the circulant rotator with the
two-run wrap) and multiplies each vector by its coefficient by rotating the
truncated form. It applies the inverse on the write path.

Check state and edge memories
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The check-state RAM holds one word per (layer, group) with the states of all
lanes side by side. It is read for every phase-1 and phase-2 vector, one
cycle before the vector enters the lanes, and written with the last phase-2
vector of the group. The edge RAM holds y_n for every edge, one word per
(layer, group, edge) with all lanes side by side. It is read in phase 1 and
in phase 2 and written in phase 2.

Both RAMs have one port, so a read and a write take different cycles of the
slot. Every read falls in an odd cycle. The check-state word of a group is
written in cycle 2, as the group's last phase-2 vector enters the lanes,
because its new state is known from then (from the check node or the hold
register). The new y_n of a phase-2 vector is registered as the vector
leaves its lane in cycle 2 and written in the next cycle 0, 18 cycles after
its issue, with the first APP run. A write that went with the last APP run,
19 cycles after the issue in cycle 1, would meet the read for a later
phase-2 vector. The edge write is also no later than the APP writes that
clear the marks of its variables, so a phase-1 read that waited for those
marks finds the new y_n.
``nbl_ctrl`` merges the requests of each RAM, where a read would displace a
write of the same cycle, and asserts in simulation that the two never meet.

A check node holds its new state at its output until the first phase-2
vector of its group takes it on entering the lanes. The core then keeps it
in a hold register for the other phase-2 vectors of the group, so the next
group's state waits in the check node. A group starts phase 1 only while
fewer than two rows are held by the check nodes and not yet claimed. A row
is claimed when the first phase-2 vector of its group issues, and it leaves
its check node four cycles later. A group that starts phase 1 after the
claim issues at least two cycles after it, and its first vector reaches the
check node P1 cycles after that. The count bounds the lead of phase 1 over
phase 2, with or without early termination.

The same count throttles phase 1 when a row gives the basis constructor
fewer cycles than it is busy, that is when 4 x dc is below its 37 cycles at
GF(64). The state of group g then comes late, and its first phase-2 vector
waits for it. Phase 1 of group g + 2 waits until that vector has issued,
and the phase-1 entry cycles of the lanes stay empty meanwhile. A
vector therefore reaches a check node only when the node can take it, which
``nbl_ctrl`` asserts, because the lane output cannot wait.

Pipeline depths
~~~~~~~~~~~~~~~

Three depths of the decode core add to the stall at every layer boundary, so
the specification limits each of them.

.. list-table::
   :header-rows: 1

   * - depth
     - from
     - to
     - limit
   * - P1
     - an APP read of phase 1
     - the vector at the ``nbl_cnu`` input
     - 16 cycles
   * - P2
     - an APP re-read of phase 2
     - the APP write
     - 20 cycles
   * - basis latency
     - the last vector of a row accepted by ``nbl_cnu``
     - the row's check state valid at the ``nbl_cnu`` output
     - 44 cycles

The basis latency was first limited to 40 cycles. The own-edge rule that the
specification first gave, in which an element found on edge n gives edge n
the min2 of its own delta, made the fixed-point decoder fail almost every
frame of the default code (reference model chapter, section Accuracy). The
second value r_k that replaced it needs the coordinate matrix, so
``nbl_basis`` forms it in a pass over the trellis table after the matrix is
known, eight entries a cycle with one running minimum per basis element. The
pass adds 9 cycles at GF_PMAX = 6, and the measured latency is 44 cycles
(40 at GF_PMAX = 5). The basis constructor is then busy for 37 cycles per
GF(64) row, within the 48 cycles that a row of degree 12 allows, so one check
node per 4 x dc cycles is still sustained for every dc of 12 or more.
Rows of degree 8 or less give the constructor fewer than its 37 busy cycles,
so a row waits, which the specification allows. ``make test_core`` measures
up to 57 cycles on such codes (``core_g32_z8_r2`` at LANES = 4 and the
Z = 21 cases), up to 65 on the codes with a block row of degree 1
(``nm8_deg1_last`` at LANES = 2), and up to 85 at GF(256) (``g256_z21``).

``nbl_core`` holds the read latency of ``nbl_perm`` in its own
``PERM_RD_LAT`` and hands it to ``nbl_ctrl``, because neither Verilator nor
slang takes a parameter of a submodule by hierarchical name. An assertion in
``nbl_core`` checks that the two agree.

With one variable-node datapath per lane the depths are P1 = 16 and P2 = 19
(section "Variable-node datapath"), against 13 and 18 with the separate
phase-1 and phase-2 datapaths that it replaced. ``make test_core`` measures
the depths and the decode cycles per codeword, and the top-level
``throughput`` test the cycles per codeword with the init.

Schedule
--------

Walk
~~~~

``nbl_code`` walks the active code slot: layers in table order, then groups,
then the edges of the row. For each window it reads the entry of the edge
through the code port of ``nbl_host`` (section "Code slots") and produces the
two runs, the edge-RAM and check-state addresses, the exponent and the edge
position for both streams. The trellis does not depend on the order of edges,
so phase 1 and phase 2 use different orders, derived once per code when it is
committed and held as one bit per entry and stream (section "Edge orders").
The exponent ports of the windows keep the ``nbl_pkg::EXP_W`` bits of the
envelope (6 bits at GF_PMAX 5), because the window ports of ``nbl_ctrl`` are
that wide.

Column c of layer L *feeds* the next layer L' (layer 0 after the last) when
the symbols that the last group of L writes for c intersect the symbols that
group 0 of L' reads for c. The phase-2 order of L puts the feeding columns
first and the others after them. The phase-1 order of L' puts the columns fed
by L last and the others first. Each part keeps table order. With these
orders the first phase-1 reads of a layer touch variables that the previous
layer wrote early, and the boundary stall is near zero for the default code.

Interlocks
~~~~~~~~~~

``nbl_ctrl`` keeps the invariant that a layer never reads an APP vector before
the previous layer has written it. Every variable read in phase 1 is marked
pending until its phase-2 write, and a phase-1 read of a pending variable
stalls the phase-1 stream. The check-state word of each (layer, group) is
pending from its phase-1 read until its phase-2 write, because with one or
two layers and few groups the next iteration reaches the same rows before
their state is written. An edge-RAM read is issued only together with its
interlocked APP read. Correctness never depends on the order that
``nbl_code`` chose.

Phase 1 is decided in cycle 3 of the slot before its issue. It issues if the
marks of its variables are clear at the start of that cycle and its
in-flight queue has room. On the first edge of a group the mark of the
check-state word must be clear as well, and the check nodes must hold fewer
than two unclaimed rows (section "Check state and edge memories"). An APP
mark is cleared at the end of the cycle in which its run is written (cycle 0
or 1), and a check-state mark at the end of cycle 2, in which the word is
written.
A mark cleared in a slot therefore lets phase 1 issue in the next cycle 0 at
the earliest. Phase 2 is decided in cycle 1 for its issue in cycle 2. The
first phase-2 vector of a group issues only when the check node of every
active lane holds its new state and the first phase-2 vector of the previous
group has entered the lanes. A check node hands a state over only as that
vector enters, four cycles after its issue, and until then it still shows
the previous group's state. After a group of one edge, the next group
therefore issues phase 2 two slots later at the earliest.

Termination
~~~~~~~~~~~

Phase 1 of iteration i+1 runs ahead while iteration i finishes. The first
phase-2 write of iteration i+1 therefore waits until the verdict on iteration
i is final. When decoding stops, the work of iteration i+1 that has started is
abandoned: its pending marks, trellis buffers and lane states are cleared,
and the APP holds exactly the result of iteration i.

The verdict gates the APP writes and the edge writes of iteration i+1. The
check-state write is not gated, so the state of an abandoned group can be
written. It is never read, because every job starts with a first iteration,
which subtracts no old message.

The walk of ``nbl_code`` ends with iteration max_iter, so no phase-1 work of
a further iteration exists when the decode stops at max_iter. The vector that
gives the verdict is then the last one issued, and the drain waits only for
its APP and edge writes. After an early stop the drain also waits for the
vectors of iteration i+1 to leave the lanes. ``nbl_ctrl`` offers the done
handshake only after the drain, with the marks, check nodes and walk
cleared, and accepts the next job only after that handshake. ``nbl_symllr``
starts the init only when the core has accepted the job. ``nbl_ctrl``
asserts in simulation that no decode work is in flight outside decoding, and
``nbl_vnu`` that a channel vector never enters a lane with decode vectors in
flight, and the reverse.

Memories
--------

Every SRAM sits behind a wrapper (``nbl_ram_1p`` or ``nbl_ram_2p``) with a
simulation model of the project's own. The sizes below are for the largest
code of the envelope at LANES = 8, NM = 16, GF_PMAX = 6.

.. list-table::
   :header-rows: 1

   * - memory
     - organization
     - ports
     - bits
   * - APP
     - 8 banks x 189 words x 158 bits
     - 1R1W
     - 238,896
   * - check state
     - 32 words x 8 lanes x 147 bits
     - 1RW
     - 37,632
   * - edge decisions
     - 720 words x 8 lanes x 6 bits
     - 1RW
     - 34,560
   * - staging
     - 756 words x 72 bits
     - 1RW
     - 54,432
   * - channel decisions
     - 189 words x 8 x 6 bits
     - 1RW
     - 9,072
   * - total
     -
     -
     - 374,592

The requirement is 380 kbit, which leaves 5,408 bits. A stored vector is 158
bits (64 mask bits, a 4-bit decision position and 15 LLRs of 6 bits) and a
check state 147 bits (6-bit syndrome, 3-bit rank, 36-bit coordinate matrix
and six elements of min1, min2 and edge position). Code slots, trellis
tables, the pending marks and FIFOs are flops.

``make synth`` prints the SRAM total from the arrays of the RAM wrappers in
the netlist (its ``ram_lib`` line). The largest flop arrays are the code-slot
storage (7,680 bits, which has two read ports where an ASAP7 register file
has one), the shadow table (1,920 bits), the pending marks (1,544), the
trellis tables and their snapshots (about 3,300 per lane), the DMA client
buffers (3,328) and the edge-order bits of ``nbl_code`` (768). Flops
dominate the standard-cell area: the default block holds about 92,000 flop
bits (section "Whole block").

DMA buffers
~~~~~~~~~~~

Both DMA engines issue bursts through ``nbl_dma_issue``, which serves the
clients in turn, builds the address beat, queues it and counts the open
bursts. Every client walks its request in bursts that never cross its burst
boundary with ``nbl_dma_burst``. The client buffers are flops.

Two rules keep a client whose buffer is full from holding back the data of
another client:

- A read client reserves buffer space for every beat of a burst before the
  burst is issued. RREADY is therefore high in every cycle from the second
  cycle after reset, and a read beat never waits for its client. The space
  returns when a beat moves from the buffer to the client's two-beat output
  queue.
- A write client claims a burst only once all its beats are in its buffer.
  The burst at the head of the W order therefore always has its beats, and
  W never waits for a client.

A burst also leaves the count of open bursts when its last beat enters the
buffer (reads) or its response arrives (writes), never when a client takes
its data, so a stalled client holds none of the 8 read slots beyond the time
its data is on the bus. ``nbl_dma_rd`` asserts that RREADY stays high and
``nbl_dma_rd_client`` that a burst is granted only against reserved space
and that every beat finds it. ``nbl_dma_wr`` asserts that the burst at the
head of the W order has its beats, and ``nbl_dma_wr_client`` that a burst is
claimed only with all its beats buffered.

The first rule matters most for the two input streams. The R channel
interleaves the LLR and HARQ streams, and ``nbl_ratemat`` consumes the two
together. If a full HARQ buffer could hold RREADY low, the LLR beats behind
the waiting HARQ beat could never arrive, the rate matcher would wait for
them forever, and the staging would hang. Read data that may wait on RREADY
would need the same reservation to avoid that case, and with it, it saves no
buffer, so the block does not use it.

Each buffer holds the beats that its client moves in one round trip of the
bus at the client's peak rate, rounded up to whole bursts, and at least one
burst. The peak rates come from the units behind the clients. The rate
matcher walks one bit LLR a cycle, so the LLR and HARQ streams and the HARQ
write-back each move at most one beat in 16 cycles, and the encoder writes
one codeword symbol a cycle, which is also one beat in 16 cycles. The init of
the next job issues a row every LANES/S = 4 cycles only after ``nbl_out``
has read it, so the output must write one beat (two rows at LANES = 8) every
8 cycles to never hold the init back.

A read client with a buffer of B beats and bursts of b beats issues a burst
when b beats are free. At that moment B - b beats are in flight or buffered
and 2 wait in the output queue, and at one beat in 16 cycles they last
16 x (B - b + 2) cycles. The stream keeps up with the walk while the round
trip from issue to the last beat in the buffer is shorter than that, which
is 128 cycles for B = 8 and b = 2. The staging of the default code moves 567
beats per stream. It starts when the init of the previous job releases the
staging RAM and must end before that job's decode of about 28,830 cycles
(28,800 and the drain) ends, so it stays in time up to a round trip of
28,830 x 8 / 567 = 406 cycles. The descriptor fetch reads one 32-byte
descriptor per job, well ahead of the job table, and needs one burst.

A write burst leaves the buffer on W, which never waits for its response,
so a write buffer covers only the claim and the W channel, and one burst is
enough. A two-beat write buffer refills within 4 cycles of a claim at a free
W channel, against the 16 cycles in which the fastest write client, the
output, makes two beats at the pace that the init needs. The response
latency counts against the open-write limit ``MAX_WR_OUT`` of 8 bursts
instead. Eight bursts of 2 beats cover a
response latency of 256 cycles for the HARQ write-back or the codeword at
one beat in 16 cycles, and 128 cycles for the output at one beat in 8. A
completion record is one beat and goes out as a burst of one beat, because
``nbl_dma_burst`` cuts every request into bursts of 1 to ``MAX_BURST`` beats
that end at a boundary of ``MAX_BURST`` beats or at the end of the request.
For the same reason no burst crosses 4 KB.

Every client of the block therefore uses bursts of 2 beats (``MAX_BURST`` =
2), within the 8 beats that the interface allows. The limit of 8 reads
outstanding follows from the same figures. Each stream keeps 8 / 2 = 4
bursts open, so the two streams of a combining decode reach the limit of 8
together, with the descriptor fetch as a ninth candidate. A decode without
combining, and an encode, read one stream and reach 5 with the fetch. At the
limit, 16 beats in flight at the two streams' joint rate of one beat in 8
cycles cover the round trip of 128 cycles above. The bursts and buffers of
the block are constants of ``nbl_pkg`` (``DMA_BURST_BEATS``,
``DMA_RD_BEATS`` and ``DMA_WR_BEATS``), which ``nbl_top`` passes to
``nbl_dma`` and which are also the defaults of ``nbl_dma``, so ``make synth
SYN_TOP=nbl_dma`` measures the DMA as the block builds it.

In ``make test_top`` the tests ``harq`` and ``read_limit``, whose decodes
combine, reach 8 reads outstanding at the AXI4 port, ``harq`` with a read
latency of 2 to 40 cycles and ``read_limit`` with 200 to 400 cycles, where it
reaches the limit 120 times. No other test goes past 5, the most that one
stream and the descriptor fetch allow. In ``back_to_back``, with a read
latency of 100 to 300 cycles and no combining, the LLRs of each next job were
read within 17,776 cycles, and the last of them arrived 11,962 cycles before
the job ahead began its output.

.. list-table::
   :header-rows: 1

   * - DMA client
     - beats per default-code job
     - peak rate (beats per cycle)
     - burst (beats)
     - buffer (beats)
     - bits
     - latency covered at the peak rate (cycles)
   * - descriptor fetch (read, client 0)
     - 2
     - one descriptor per job
     - 2
     - 2
     - 256
     -
   * - LLR and information stream (read, client 1)
     - 567 (an encode 79)
     - 1/16
     - 2
     - 8
     - 1,024
     - read round trip 128
   * - HARQ stream (read, client 2)
     - 567
     - 1/16
     - 2
     - 8
     - 1,024
     - read round trip 128
   * - completion records (write, client 0)
     - 1
     - one record per job
     - 2
     - 2
     - 256
     -
   * - HARQ write-back (write, client 1)
     - 567
     - 1/16
     - 2
     - 2
     - 256
     - write response 256
   * - decoded output (write, client 2)
     - 79
     - 1/8
     - 2
     - 2
     - 256
     - write response 128
   * - codeword (write, client 3)
     - 95
     - 1/16
     - 2
     - 2
     - 256
     - write response 256
   * - total
     -
     -
     -
     - 26
     - 3,328
     -

The buffers held 68 beats before (16 for each stream and for the HARQ
write-back, 8 for the output and the codeword, 2 for each ring client, in
bursts of up to 8 beats), of which two bursts of 8 per stream gave 2 open
bursts each and 5 in all. Each read client also has its two-beat output
queue and a realignment register, and each write client a realignment
register, which the table does not count.

An error response ends only the job that it belongs to. A client stops at its
first error response, or at a cancel from its unit. It then issues no further
burst, and a write client sends the rest of its claimed bursts with WSTRB
clear and drops its unclaimed beats. The client still takes the beats of its
open read bursts into their reserved space, and it finishes the request
towards its unit without the bus: a read client delivers zero beats for the
rest of the request and a write client takes the rest of its unit's beats
without storing them. ``done_err`` shows the stop from the second cycle after
the error response, long before the request ends, and holds until the next
request.

Take an LLR beat that returns SLVERR in cycle 0 while the HARQ buffer is
full, because the rate matcher waits for LLR data. The beat still enters the
LLR buffer, whose space was reserved. The LLR client stops in cycle 2, and in
the same cycle the rate matcher sees its ``done_err``, stops its walk, frees
the staging RAM and cancels the HARQ read and the write-back. The last bursts
of the job are therefore granted in cycle 1. The rate matcher drains the zero
beats of both read streams at one beat a cycle and offers the write-back
client the rest of its beats, which are not stored, and it reports the job
once every stream has ended. That takes a cycle for every remaining beat of
the longest stream (567 per stream for the default code), plus the wait for
the bursts still open. An error on a write-back response ends the job in the
same way, with the rate matcher cancelling the LLR and HARQ reads. Because
the strobes are cleared from cycle 2 on, only the two beats already in the W
queue can still enable bytes. No beat of one stream waits for the other, and
the descriptor fetch and the other write clients are not involved. A client
whose buffer is full when another client fails is therefore neither stopped
nor blocked, and it continues as soon as its own consumer or producer moves.
The encoder reads its information symbols before it requests the codeword
write, so its two streams are never open together, and ``nbl_out`` has one
stream.

A reset in mid-burst clears every buffer, reservation, open-burst count and
queue of the DMA at once. The DMA is reset with the block, so its AXI peers
are reset with it and discard the bursts in flight (section "Reset"). RREADY,
BREADY and every VALID of the master stay low while the DMA is in reset, and
the engines open their channels on the second cycle after the internal
reset ends. A stale beat of a burst issued before the reset would find no
reservation, and ``nbl_dma_rd_client`` asserts that no beat arrives without
one.

``make synth SYN_TOP=nbl_dma`` measured the DMA of the block before and
after this sizing, at the slow corner (section "Synthesis results"). The
first row was measured on the design with the 68-beat buffers, with the
defaults of ``nbl_dma`` set for that run to the buffers that ``nbl_top``
gave it. In both, the longest stage is the address step of the burst walk
of a write client.

.. list-table::
   :header-rows: 1

   * - ``nbl_dma``
     - cells
     - area (um2)
     - flop bits
     - worst setup slack (ns)
     - longest stage, logic (ns)
   * - 68 beats, bursts of up to 8
     - 78,077
     - 10,448.6
     - 12,121
     - +0.771
     - 1.495
   * - 26 beats, bursts of 2
     - 48,182
     - 6,323.3
     - 6,676
     - +1.048
     - 1.251

The area falls by 4,125 um2 (39 %) and the flops by 5,445 bits, of which
5,376 are the 42 buffer beats. The early error of section "Job pipeline", added after
these runs, measured 48,028 cells, 6,341.9 um2 and 6,669 flop bits, with
+1.024 ns of slack and 1.241 ns in the longest stage. The figures of ``nbl_dma`` in section "Whole
block" were measured before this change. At full size the DMA is still past
40,000 cells in ``make pnr_synth`` (47,981), so section "Reduced builds"
names a smaller build for layout.

Throughput budget
-----------------

For the default code (GF(64), Z = 63, 4 x 24, 90 circulants, 5,670 edges) one
iteration is 4 layers x 8 groups x 22.5 edges on average x 4 cycles = 2,880
cycles, and 10 iterations take 28,800. The requirement of 32,000 cycles per
codeword leaves 3,200 cycles for the APP init (756 cycles at LANES/4 = 2
symbols per cycle), the stalls at 40 layer boundaries and the final drain.
With two pipelines the target is 16,000 cycles per codeword in steady state.
Each core still takes about 30,400 cycles from the start of its init to its
next one, and the cores alternate, so a decode ends about every 15,200
cycles. ``nblmodel schedule`` predicts 15,185 cycles from the one-core
prediction, the front end at one beat in 16 cycles and the output read.
A combining decode with HARQ write-back moves 1,783 beats over AXI (section
"DMA buffers"), and the staging of the next job ends inside one decode while
the read round trip stays within 406 cycles.

Reset
-----

The block has one clock and one active-low asynchronous reset, released
through ``nbl_sync_reset``. Reset empties every queue, invalidates every code
slot and returns the registers to their defaults. No port accepts a transfer
while its logic is in reset, and the AXI4 master issues nothing until reset
has ended. An AXI burst cannot be abandoned by one side, so the reset of the
block must also be the reset of its AXI4 and AXI4-Lite peers, as the AMBA
protocol requires, and transfers outstanding at reset are discarded by both
sides. In a build with MLGD = 1 the same reset reaches the gated branches of
the clock, and nothing resets one of them alone (section "Clock gating").

Synthesis results
-----------------

You run synthesis and static timing with ``make synth``, which needs the
OpenROAD flow with its ASAP7 platform in ``FLOW_HOME`` and ``openroad``.
The flow's own Yosys step reads the design with ``read_slang`` and maps it to
the RVT cells of the slow-corner NLDM libraries (0.63 V, 100 C). OpenROAD
then builds the reset trees and times the netlist with its OpenSTA at the
2.5 ns clock of ``syn/constraint.sdc`` with 100 ps of setup uncertainty.
``SYN_TOP`` selects the top (``nbl_top`` by default), and any unit can be
synthesized alone. The target fails on a missing flow, library, tool, report
or unparsed result, on negative setup, recovery or removal slack, and on a
unit port where the reset arrives outside its budget.

Every RAM wrapper is a black box. Each size is timed as a macro with the
timing of the platform's fakeram7 macros: read data is valid 218 ps after the
clock edge, and every input has 50 ps of setup and hold time. OpenROAD links
only cells with a LEF view, so ``syn/ram_lib.py`` writes an abstract of each
wrapper beside its Liberty model. RAM area is not counted in the figures
below.

The figures below were measured by ``make synth`` unit by unit, with each unit
as the top. Section "Whole block" below gives ``nbl_top``. Unit ports carry 500 ps of input and output delay, so only
register-to-register paths are listed, where a RAM counts as a register. *Logic* is the arrival time less the
clock-to-output delay of the launching register, and the stage budget is
about 1.6 ns of logic.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flop bits
     - worst path, logic (ns)
     - slack (ns)
   * - ``nbl_vnu`` (one lane)
     - 53,184
     - 6,441
     - 3,357
     - 1.474
     - 0.816
   * - ``nbl_cnu`` (one lane)
     - 30,690
     - 3,921
     - 3,522
     - 0.728
     - 1.549
   * - ``nbl_code``
     - 18,700
     - 2,436
     - 2,440
     - 1.000
     - 1.294
   * - ``nbl_ctrl``
     - 21,169
     - 2,748
     - 2,579
     - 0.699
     - 1.591
   * - ``nbl_perm``
     - 87,708
     - 9,898
     - 5,236
     - 0.870
     - 1.422
   * - ``nbl_app``
     - 373
     - 45
     - 8
     - none
     -
   * - ``nbl_host``
     - 82,978
     - 10,539
     - 11,386
     - 0.970
     - 1.325
   * - ``nbl_dma``
     - 48,028
     - 6,342
     - 6,669
     - 1.241
     - 1.024
   * - ``nbl_ratemat``
     - 3,439
     - 437
     - 423
     - 0.764
     - 1.495
   * - ``nbl_symllr``
     - 8,459
     - 1,252
     - 1,238
     - 0.686
     - 1.565
   * - ``nbl_enc``
     - 6,529
     - 857
     - 809
     - 0.938
     - 1.362
   * - ``nbl_out``
     - 1,685
     - 237
     - 266
     - 0.775
     - 1.487
   * - sum, 8 lanes, without the glue of ``nbl_core`` and ``nbl_top``
     - 950,060
     - 117,687
     - 86,086
     -
     -

The ``nbl_symllr`` row is for the converter that hands full channel vectors
to the lanes. Before the lanes took over the select and the pack, the unit
measured 7,992 um2, with the 1.754 ns path of its packer.

The ``nbl_vnu`` row is the lane of section "Variable-node datapath", within
the specification's goal of 7,000 um2 a lane. The table below splits it into
its parts, each with the worst register-to-register path that ends in it.
The rest of the lane holds the update, the keys of the select and their
registers. Before the shared recovery, counters and compaction, the lane
measured 78,587 cells, 9,220 um2 and 3,555 flop bits by the same target, with
2.226 ns of logic in the half-vector step of the front end and 1.717 ns in
the first cycle of the pack.

.. list-table::
   :header-rows: 1

   * - part of ``nbl_vnu``
     - area (um2)
     - flop bits
     - worst path
     - logic (ns)
   * - front end (``u_front``)
     - 1,692
     - 1,162
     - recovery input register, old message, subtraction, key
     - 1.339
   * - recovery (``u_recover``)
     - 846
     - 0
     - in the paths of the front end and the update
     -
   * - phase-2 minimum (``u_sum_minimum``)
     - 143
     - 0
     - in the path of the rest of the lane
     -
   * - select (``u_select``)
     - 1,773
     - 945
     - high digit, counters, pick of the low digit
     - 1.351
   * - pack (``u_pack``)
     - 707
     - 463
     - listed bits of the half, gap count, compaction
     - 1.474
   * - rest of the lane
     - 1,281
     - 787
     - recovery input register, new message, sum ``w_value``
     - 1.391

The lane with separate phase-1 and phase-2 datapaths measured 111,170 cells,
12,891 um2 and 4,219 flop bits in the same flow. Its single-cycle packs had
1.699 and 1.819 ns of logic and its front ends 1.678 ns, over the 1.6 ns
budget.

The rows of ``nbl_host``, ``nbl_code`` and ``nbl_enc`` were measured after the
change of section "Code slots", the row of ``nbl_dma`` after that of section
"DMA buffers" and the early error of section "Job pipeline", and the others
before these changes. The three units
measured as follows by ``make synth SYN_TOP=<unit>``, before the change (on
the tree that the change started from) and after it.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flop bits
     - logic (ns)
     - slack (ns)
   * - ``nbl_host`` before
     - 60,930
     - 8,389.7
     - 11,324
     - 1.144
     - 1.126
   * - ``nbl_host`` after
     - 82,978
     - 10,539.2
     - 11,386
     - 0.970
     - 1.325
   * - ``nbl_code`` before
     - 63,371
     - 7,233.9
     - 5,535
     - 0.921
     - 1.368
   * - ``nbl_code`` after
     - 18,700
     - 2,436.3
     - 2,440
     - 1.000
     - 1.294
   * - ``nbl_enc`` before
     - 4,800
     - 630
     - 574
     - 0.945
     - 1.340
   * - ``nbl_enc`` after
     - 6,529
     - 856.7
     - 809
     - 0.938
     - 1.362

Together the three units lose 20,894 cells, 2,421 um2 and 2,798 flop bits.
``nbl_host`` grows by 2,150 um2, because it now holds the two read ports,
and its ``nbl_host_table`` alone measures 55,522 cells and 7,048 um2: 7,720
flops, the hold multiplexers of the write port and the two selects.
``nbl_code`` loses the whole-table multiplexers and most of its order flops,
and ``nbl_enc`` gains its row scan and entry buffer (235 flop bits) and
is now three modules (``nbl_enc_walk`` and ``nbl_enc_mac`` besides it). The
select that ``nbl_top`` held for ``nbl_enc`` is gone as well, which is part
of the glue and has not been measured, because the whole block was not
synthesized again. The select of a read port has 0.469 ns of logic from the
registered address to the entry register (+1.816 ns of slack), reported by
OpenSTA on the netlist of ``make synth SYN_TOP=nbl_host``. Before the change
the select of one code-slot entry a cycle for ``nbl_enc`` was placed in
``nbl_top``, so its area was part of the glue and not of the ``nbl_enc`` row.
The row of ``nbl_ratemat`` was measured before its geometry and beat packing
moved into shared modules and before the abort change, and the row of
``nbl_ctrl`` before its split into ``nbl_ctrl``, ``nbl_ctrl_issue`` and
``nbl_ctrl_verdict``. Their figures inside the block (section "Whole block")
are current. The sum adds the rows as listed, each measured alone.

Reset timing
~~~~~~~~~~~~

The release of the synchronized reset is timed by the recovery and removal
checks of every reset flop. The one timing exception of
``syn/constraint.sdc`` is a false path from ``rst_n`` of ``nbl_top``, because
that port reaches only the two flops of ``nbl_sync_reset``, which release the
reset on ``clk``. The ``rst_n`` of every unit is the synchronized reset. When
a unit is the top, the constraints give that port a reset-tree budget: the
reset arrives between 50 and 800 ps after the clock at a register of the
unit, counted from the same clock pin as the data ports. The unit layouts
rely on this budget, and ``make synth`` on ``nbl_top`` checks it.

The synthesized netlist has no reset tree. One inverter after
``nbl_sync_reset`` drives the reset pins of all 11,838 flops with a reset, so
the timing step builds the tree that a layout would build, with the OpenROAD
resizer on the unplaced netlist:

* Every unit instance gets a buffer at its ``rst_n``, as the layout of a unit
  places one at each input port. The input of that buffer is the unit port
  whose arrival is checked against the budget.
* ``repair_design -pre_placement`` buffers the reset nets to a fanout of at
  most 16. Every other net is marked don't-touch, so the data paths are timed
  as synthesized.

The tree has no wire load, because nothing is placed, and the fanout limit
stands in for it. Its delays are therefore lower than those of a placed
tree. Clocks are ideal. ``repair_design -pre_placement`` leaves its own delay estimate in
place, so the step restores the default delay calculator of OpenSTA before
it times the design.

The unit figures above were measured before ``make synth`` timed the reset,
and give no recovery or removal slack. The table gives the reset timing of
the whole block, all lanes of a unit together, from ``make synth`` on the
RTL of 0c6d2ce, the present RTL. The
tree has 954 buffers besides the 26 port buffers. The worst recovery slack is
+2.122 ns, in ``nbl_cnu``, and the worst removal slack +0.113 ns, at a flop
of the glue of ``nbl_core`` behind the inverter and two buffers. The reset
reaches the unit ports between 0.103 and 0.188 ns after the clock, which
leaves 0.612 ns of the budget for the wires of a placed tree. The step took 15 minutes on a shared machine (5.1 GB in an
earlier run of the same step), of which 4 minutes built the reset trees. Its worst data paths and their slack are
those of the table in section "Whole block".

.. list-table::
   :header-rows: 1

   * - unit in ``nbl_top``
     - recovery slack (ns)
     - removal slack (ns)
     - reset at the port (ns)
   * - ``nbl_vnu``, 8 lanes
     - 2.168
     - 0.142
     - 0.136 to 0.188
   * - ``nbl_cnu``, 8 lanes
     - 2.122
     - 0.176
     - 0.136 to 0.151
   * - ``nbl_perm``
     - 2.193
     - 0.153
     - 0.169 to 0.188
   * - ``nbl_host``
     - 2.128
     - 0.171
     - 0.103 to 0.112
   * - ``nbl_dma``
     - 2.135
     - 0.166
     - 0.103 to 0.112
   * - ``nbl_ctrl``
     - 2.131
     - 0.169
     - 0.103 to 0.112
   * - ``nbl_code``
     - 2.154
     - 0.146
     - 0.136 to 0.151
   * - ``nbl_symllr``
     - 2.131
     - 0.170
     - 0.136 to 0.151
   * - ``nbl_enc``
     - 2.160
     - 0.143
     - 0.103 to 0.112
   * - ``nbl_ratemat``
     - 2.133
     - 0.167
     - 0.136 to 0.151
   * - ``nbl_out``
     - 2.160
     - 0.143
     - 0.103 to 0.112
   * - ``nbl_app``
     - 2.170
     - 0.174
     - 0.169 to 0.188
   * - glue of ``nbl_core`` and ``nbl_top``
     - 2.220
     - 0.113
     - none

Whole block
~~~~~~~~~~~

``make synth`` with ``nbl_top`` as the top synthesizes the whole block.
``read_slang`` gives every instance a module of its own, so before mapping,
``syn/dedup.tcl`` replaces the modules of lanes 1 to 7 by those of lane 0
where their text is the same up to the lane index (all 385 of them at the
default build), and ``syn/rams.tcl`` keeps each unit a module of its own.
Each lane module is then mapped once. On a shared machine the run took
32 minutes for Yosys at 2.1 GB and 52 minutes in all with OpenSTA, which
reports the worst path that ends in each unit, all lanes together.

The whole block meets 400 MHz at the slow corner. The table gives each unit
inside the block, every lane counted, with the worst path that ends in it,
from ``make synth`` on the RTL of 0c6d2ce, the present RTL. On a shared
machine Yosys took 34 minutes at 2.1 GB and the timing step 15 minutes.
Every register-to-register path has at least 0.721 ns of slack. The longest
stage carries 1.584 ns of logic, in ``nbl_perm``, on a path from a read
pointer of ``nbl_ctrl_verdict`` to a multiplier of the write side, within the
budget of about 1.6 ns. The run on the RTL of 08069df, which is that of
release 1.2 but for the revision in the ``ID`` register, gave 894,034 cells,
112,561 um2, 91,910 flop bits and +0.673 ns, with 1.629 ns of logic on the
same path. Between the two runs only ``nbl_ctrl_issue``, ``nbl_ratemat`` and
``nbl_host_slots`` changed, by one flop and a few gates. ``nbl_vnu`` and
``nbl_perm``, whose RTL did not change, were mapped to other netlists
(+281 um2 and -95 um2), so the figures vary by that much from run to run.
The run on the release 1.0 RTL (13584d7) gave 901,616 cells, 113,219 um2,
91,909 flop bits and +0.669 ns, with 1.617 ns of logic on the same path.

.. list-table::
   :header-rows: 1

   * - unit in ``nbl_top``
     - cells
     - area (um2)
     - flop bits
     - logic (ns)
     - slack (ns)
   * - ``nbl_vnu``, 8 lanes
     - 366,992
     - 45,027
     - 27,720
     - 1.550
     - 0.741
   * - ``nbl_cnu``, 8 lanes
     - 226,512
     - 29,394
     - 28,200
     - 0.961
     - 1.345
   * - ``nbl_perm``
     - 82,633
     - 9,373
     - 5,363
     - 1.584
     - 0.721
   * - ``nbl_host``
     - 82,986
     - 10,513
     - 11,377
     - 1.054
     - 1.232
   * - ``nbl_dma``
     - 47,333
     - 6,250
     - 6,632
     - 0.929
     - 1.330
   * - ``nbl_ctrl``
     - 21,508
     - 2,745
     - 2,579
     - 0.961
     - 1.341
   * - ``nbl_code``
     - 18,593
     - 2,397
     - 2,439
     - 1.295
     - 0.993
   * - ``nbl_symllr``
     - 8,585
     - 1,265
     - 1,238
     - 0.992
     - 1.325
   * - ``nbl_enc``
     - 6,166
     - 811
     - 793
     - 0.825
     - 1.338
   * - ``nbl_ratemat``
     - 3,378
     - 439
     - 428
     - 0.926
     - 1.342
   * - ``nbl_out``
     - 1,648
     - 234
     - 267
     - 0.817
     - 1.439
   * - ``nbl_app``
     - 373
     - 45
     - 8
     - 0.697
     - 1.577
   * - glue of ``nbl_core`` and ``nbl_top``
     - 31,592
     - 4,216
     - 4,867
     - 0.939
     - 1.221
   * - ``nbl_top``
     - 898,299
     - 112,708
     - 91,911
     - 1.584
     - 0.721

The code-slot storage and the DMA buffers changed the block as follows. The
first column is the run of ``make synth`` before both changes, with the same
flow.

.. list-table::
   :header-rows: 1

   * - unit in ``nbl_top``
     - before: cells, area (um2), flop bits
     - after: cells, area (um2), flop bits
   * - ``nbl_host``
     - 59,858, 8,357, 11,315
     - 83,086, 10,536, 11,377
   * - ``nbl_code``
     - 61,043, 6,953, 5,535
     - 18,834, 2,426, 2,439
   * - ``nbl_dma``
     - 77,484, 10,282, 12,085
     - 47,110, 6,209, 6,632
   * - ``nbl_enc``
     - 4,686, 612, 558
     - 6,104, 805, 793
   * - glue of ``nbl_core`` and ``nbl_top``
     - 46,251, 5,509, 4,868
     - 31,200, 4,174, 4,866
   * - ``nbl_top``
     - 959,830, 120,307, 100,163
     - 901,616, 113,239, 91,909

The glue lost the select of one entry for ``nbl_enc`` (1,335 um2). The whole
block is 7,068 um2 (5.9 %) and 8,254 flop bits smaller, and its worst setup
slack went from +0.687 to +0.669 ns.

The block has 12 RAM macros besides these cells. A unit inside the block
measures less than the same unit synthesized alone, most of all a lane
(5,660 um2 against 6,441). The difference has not been analysed.

The first whole-block run found two failing paths, both from the field-size
register of ``nbl_ctrl``. That register drove every lane of ``nbl_vnu`` and
``nbl_cnu`` and ``nbl_perm``, and its inverter alone took 1.14 ns into 263
loads, so a path into ``nbl_vnu`` arrived with 0.745 ns of negative slack and
one into ``nbl_perm`` with 0.261 ns. Each of those units now registers its
own copy (section "Variable-node datapath"). That first run measured
1,056,286 cells, 130,709 um2 and 100,073 flop bits, with ``nbl_host``,
``nbl_dma`` and ``nbl_cnu`` flattened into their parents.

Sharing the multipliers and rotators of ``nbl_perm`` between reads and writes
measured 52,042 cells, 5,653 um2 and 2,628 flop bits, but it needs writes in
the other parity of cycles than reads, so an odd latency of ``nbl_vnu``. The
shared datapath has a latency of 12 cycles, and with it the core test stopped
on the assertion of ``nbl_perm`` that a read and a write never meet. The
design therefore keeps separate read and write paths in ``nbl_perm``.

Layout
------

You lay out one unit at a time with ``make pnr PNR_TOP=<unit>``, which runs
the OpenROAD flow from synthesis to the routed design. It uses the
configuration of ``make synth`` (``syn/config.mk``) and the same constraints
(``syn/constraint.sdc``): a 2.5 ns clock with 100 ps of setup and 20 ps of
hold uncertainty, 500 ps of maximum and 50 ps of minimum delay on every
input and output except the clock and reset, and the reset-tree budget of
section "Reset timing" on ``rst_n``. Hold keeps a smaller margin
because it is checked on one clock edge, where jitter does not count. The
port delays count from the clock pin of the first register of the unit (a
macro in ``nbl_app``), because the registers beyond the ports hang on the
same clock tree. Counted from the
clock root, with 100 ps of hold uncertainty, the first run of ``nbl_ctrl``
asked for up to 285 ps of hold delay on 2,576 endpoints after clock tree
synthesis and stopped at the flow's buffer limit. The design is timed at two
corners, WC (the slow NLDM libraries, 0.63 V, 100 C) and BC (the fast ones),
and hold is repaired at both. A run takes three threads unless
``PNR_THREADS`` gives another number.
The flow resumes from the results it finds in ``build/pnr/<unit>``, so you
remove that folder before you repeat a run after a change to the set-up. A
reduced build gets a folder of its own, named after the unit and its build
(``build/pnr/nbl_vnu_8_16_5_SIDE_W_12``), because the flow does not notice a
change of parameters.

The whole block is far larger than the flow can route in a working day, so
it is laid out unit by unit. A unit that is still too large alone is built
smaller through the configuration struct (``PNR_LANES``, ``PNR_NM``,
``PNR_GF_PMAX``) or through its own integer parameters (``PNR_PARAMS``, as
name and value pairs). The table below gives the build of every run, and
section "Reduced builds" gives the builds chosen for the larger units.

For layout, the RAM wrappers of ``syn/asap7`` replace the behavioural ones
of ``rtl``. A one-port wrapper is tiled from ``fakeram7_64x28`` or
``fakeram7_256x32``, and a two-port wrapper from ``fakeregfile_64x64`` or
``fakeregfile_128x64``, whichever gives the least macro area. The write mask
of the register files is tied high. A registered row select picks the read
data of the tiles. The platform's Verilog models of these macros cannot be
used, so ``dv/tb/gate`` holds models of its own. They assume that a macro
holds its read data until the next read, and that a register file returns the
old word when one address is read and written in the same cycle. ``make
pnr_rams`` checks the tiled wrappers at the sizes of the design against plain
arrays under random traffic, and ``make pnr`` runs it first.

The verification chapter (section Layout and gate-level checks) gives the
rule by which a run passes. ``syn/pnr_report.py`` prints, from the flow's
reports, the standard cells and macros, the area and utilization, the worst
setup, hold, recovery and removal slack and the total negative slack of the
maximum and minimum checks at each corner, the DRC count, the unrouted nets,
and the wall time and peak memory summed and taken over the flow's steps.
OpenSTA puts recovery and removal in path group ``asynchronous``, and
``syn/corners.tcl`` reports that group apart from the clock's setup and hold.
The report fails when a report, a figure, a metric or the log of one of the
flow's steps is missing, or when a line that it reads cannot be parsed. The
``rst_n`` of a unit carries the reset-tree budget of section "Reset timing",
so the flow times the release of the reset at both corners, and its timing
repair treats recovery as setup and removal as hold.

The repair was checked by hand on the result of clock tree synthesis of
``make pnr PNR_TOP=nbl_out``, with the reset budget changed and
``repair_timing`` run with the options of the flow's own step. With a
minimum reset delay of -60 ps instead of 50, removal fell to -79.1 ps at WC,
and the hold repair inserted 3 buffers at the root of the reset tree, which
gave +143.4 ps at WC and +28.6 ps at BC. With a maximum of 2,350 ps instead
of 800, recovery fell to -122.5 ps at WC, and the setup repair sized 51
cells, cloned 17 and inserted a buffer, which left -16.1 ps. The flow
therefore repairs a removal violation and reduces a recovery violation, but
a reset that arrives too late at the port is not closed by the layout.

The table below gives every finished run in which hold is repaired to 20 ps
(see below), and the runs of the GF(256) build that were stopped. These runs
were made while the ``rst_n`` of a unit was a false path, so they time no
recovery or removal. Only ``nbl_out`` has been laid out with the reset
budget, and its run follows the table. Each row of a finished run is the output of
``syn/pnr_report.py`` at the end of ``make pnr PNR_TOP=<unit>``, run with the
build of the second column and the ``PNR_THREADS`` of the fourth, on the RTL
of the commit of the third. That commit was not recorded for the older runs.
A stopped run gives its cells, area and utilization after global routing,
its runtime summed up to the stop and its largest memory, sampled every
5 seconds over the processes of the run, and names the step where it
stopped.
*Instances* counts the standard cells and, after the plus sign, the RAM
macros. Runtime is the wall time summed over the flow's steps and peak memory
is that of the largest step. Both were measured on a shared machine whose
load average stayed between 8 and 24, so runtimes are long.

.. list-table::
   :header-rows: 1

   * - unit
     - build
     - RTL commit
     - threads
     - instances
     - area (um2)
     - utilization
     - setup slack WC / BC (ps)
     - setup TNS WC / BC (ps)
     - hold slack WC / BC (ps)
     - DRC
     - unrouted nets
     - runtime
     - peak memory
     - result
   * - ``nbl_ctrl``
     - LANES 8, NM 16, GF_PMAX 6
     - d0d730f
     - 3
     - 23,781 + 0
     - 2,906.4
     - 42.2 %
     - +917.7 / +1,205.8
     - 0 / 0
     - +24.8 / +19.4
     - 0
     - 0
     - 74.6 min
     - 7.43 GB
     - passed
   * - ``nbl_out``
     - LANES 8, NM 16, GF_PMAX 6
     - 13584d7
     - 6
     - 2,197 + 0
     - 266.3
     - 45.8 %
     - +1,303.7 / +1,356.1
     - 0 / 0
     - +34.1 / +17.7
     - 0
     - 0
     - 7.7 min
     - 2.28 GB
     - passed
   * - ``nbl_enc``
     - LANES 8, NM 16, GF_PMAX 6
     - 13584d7
     - 4
     - 7,686 + 0
     - 929.2
     - 43.4 %
     - +808.6 / +1,173.8
     - 0 / 0
     - +46.1 / +18.4
     - 0
     - 0
     - 9.3 min
     - 4.64 GB
     - passed
   * - ``nbl_ratemat``
     - LANES 8, NM 16, GF_PMAX 6
     - 62b2977
     - 2
     - 6,338 + 9
     - 3,798.8
     - 41.5 %
     - +790.8 / +1,126.8
     - 0 / 0
     - +42.8 / +9.3
     - 0
     - 0
     - 55.6 min
     - 3.48 GB
     - passed
   * - ``nbl_symllr``
     - LANES 8, NM 16, GF_PMAX 6
     - 13584d7
     - 6
     - 9,582 + 0
     - 1,338.3
     - 42.8 %
     - +914.2 / +1,178.1
     - 0 / 0
     - +44.4 / +19.1
     - 0
     - 0
     - 16.5 min
     - 4.58 GB
     - passed
   * - ``nbl_cnu`` (one lane)
     - LANES 8, NM 16, GF_PMAX 6
     - not recorded
     - 6
     - 31,039 + 0
     - 4,008.1
     - 40.5 %
     - +1,107.1 / +1,287.6
     - 0 / 0
     - +40.9 / +22.6
     - 0
     - 0
     - 75.1 min
     - 10.49 GB
     - passed
   * - ``nbl_app``
     - LANES 8, NM 16, GF_PMAX 6
     - 0adefb0
     - 2
     - 22,937 + 48
     - 14,662.3
     - 26.6 %
     - +1,048.7 / +1,477.0
     - 0 / 0
     - +34.9 / +12.5
     - 0
     - 0
     - 48.6 min
     - 14.15 GB
     - passed
   * - ``nbl_vnu`` (one lane)
     - LANES 8, NM 16, GF_PMAX 5, ``SIDE_W`` 12
     - 08069df
     - 6
     - 28,997 + 0
     - 3,556.2
     - 40.9 %
     - +348.6 / +1,306.0
     - 0 / 0
     - +28.2 / +20.5
     - 0
     - 0
     - 54.6 min
     - 9.57 GB
     - passed
   * - ``nbl_perm``
     - LANES 4, NM 16, GF_PMAX 5, ``SIDE_W`` 30
     - 0921bdb
     - 6
     - 33,934 + 0
     - 3,870.9
     - 32.0 %
     - +632.1 / +1,277.3
     - 0 / 0
     - +17.7 / +21.6
     - 0
     - 0
     - 31.1 min
     - 11.73 GB
     - passed
   * - ``nbl_code``
     - LANES 8, NM 16, GF_PMAX 6
     - 0921bdb
     - 6
     - 19,982 + 0
     - 2,552.7
     - 41.2 %
     - +755.7 / +1,172.3
     - 0 / 0
     - +35.8 / +16.2
     - 0
     - 0
     - 15.4 min
     - 7.16 GB
     - passed
   * - ``nbl_dma``
     - LANES 8, NM 16, GF_PMAX 6, ``RD_CLIENT_BEATS`` '{2,2,2}
     - 0921bdb
     - 6
     - 41,871 + 0
     - 5,335.5
     - 42.0 %
     - +508.5 / +1,233.5
     - 0 / 0
     - +43.7 / +17.7
     - 0
     - 0
     - 34.7 min
     - 12.86 GB
     - passed
   * - ``nbl_host``
     - LANES 8, NM 16, GF_PMAX 6, SLOTS 2, SLOT_ENTRIES 48
     - 359c35f
     - 3
     - 37,277 + 0
     - 4,574.6
     - 42.2 %
     - +1,019.1 / +1,302.4
     - 0 / 0
     - +27.7 / +18.6
     - 0
     - 0
     - 136.7 min
     - 10.51 GB
     - passed
   * - ``nbl_out``
     - LANES 8, NM 24, GF_PMAX 8
     - 709e57e
     - 4
     - 2,255 + 0
     - 274.9
     - 46.1 %
     - +1,315.4 / +1,362.3
     - 0 / 0
     - +35.6 / +15.5
     - 0
     - 0
     - 14.4 min
     - 2.55 GB
     - passed
   * - ``nbl_enc``
     - LANES 8, NM 24, GF_PMAX 8
     - 709e57e
     - 3
     - 11,004 + 0
     - 1,284.0
     - 41.8 %
     - +519.0 / +1,129.6
     - 0 / 0
     - +44.3 / +18.2
     - 0
     - 0
     - 32.9 min
     - 3.41 GB
     - passed
   * - ``nbl_code``
     - LANES 8, NM 24, GF_PMAX 8
     - 709e57e
     - 3
     - 19,469 + 0
     - 2,508.0
     - 40.9 %
     - +765.4 / +1,159.8
     - 0 / 0
     - +35.3 / +18.6
     - 0
     - 0
     - 36.6 min
     - 6.26 GB
     - passed
   * - ``nbl_symllr``
     - LANES 8, NM 24, GF_PMAX 8
     - 709e57e
     - 3
     - 29,763 + 0
     - 4,262.5
     - 43.3 %
     - +869.0 / +1,154.6
     - 0 / 0
     - +32.9 / +19.9
     - 0
     - 0
     - 72.5 min
     - 10.10 GB
     - passed
   * - ``nbl_app``
     - LANES 8, NM 24, GF_PMAX 8
     - 709e57e
     - 3
     - 53,302 + 112
     - 34,225.8
     - 26.6 %
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
     - 35.0 min
     - 10.73 GB
     - stopped in detailed routing for memory
   * - ``nbl_ctrl``
     - LANES 8, NM 24, GF_PMAX 8
     - 969230e
     - 3
     - 29,671 + 0
     - 3,538.5
     - 41.6 %
     - +782.0 / +1,240.9
     - 0 / 0
     - +25.0 / +18.2
     - 0
     - 0
     - 83.9 min
     - 9.11 GB
     - passed

The runs of ``nbl_ctrl``, ``nbl_ratemat``, ``nbl_host`` and ``nbl_out``
of the default build, and of ``nbl_ctrl`` and ``nbl_host`` at GF_PMAX 8,
were made with the reset budget of section "Reset
timing", so they also time the recovery and removal of every reset flop.
Each was made on the present RTL of its unit. ``nbl_out`` ran on a640be2
(``make pnr PNR_TOP=nbl_out PNR_THREADS=2``) and passes with 2,138 cells,
260.9 um2 and 46.0 % utilization, no DRC violation and no unrouted net, in
20.2 minutes and 1.58 GB, with setup +1,200.8 / +1,360.8 ps and hold
+31.0 / +18.4 ps. The runs shared the machine with CI, a whole-block
synthesis and the gate-level checks, which lengthened them. Every other run
of the table was made with a false path on ``rst_n`` and times no recovery or
removal.

.. list-table::
   :header-rows: 1

   * - unit
     - recovery slack WC / BC (ps)
     - removal slack WC / BC (ps)
   * - ``nbl_ctrl``
     - +1,024.8 / +1,299.8
     - +32.2 / +31.6
   * - ``nbl_ratemat``
     - +1,227.0 / +1,400.9
     - +71.1 / +46.3
   * - ``nbl_host``
     - +1,018.4 / +1,304.3
     - +25.1 / +24.5
   * - ``nbl_out``
     - +1,410.4 / +1,496.9
     - +24.5 / +28.0
   * - ``nbl_ctrl`` at GF_PMAX 8
     - +1,018.8 / +1,296.0
     - +40.7 / +39.2
   * - ``nbl_host`` at GF_PMAX 8, two slots of 48 entries
     - +937.5 / +1,250.9
     - +44.0 / +40.4

``nbl_vnu`` (one lane) was laid out again on 08069df at the same reduced
build, because its netlist differs from release 1.1 (section "Units
unchanged since release 1.1"). It passes with 28,997 cells against 27,847
on 0921bdb, whose run gave setup +341.0 / +1,324.0 ps and hold
+22.3 / +21.9 ps at WC / BC. The passes of its detailed router ended with
7,735, 963, 679, 48 and 0 violations, and its run of 54.6 minutes shared
the machine with a CI run on two cores and a unit build.

``nbl_host`` of the default build was laid out again on 359c35f, because
``nbl_host_slots`` changed. On 08069df the same build had 37,299 cells,
4,565.3 um2, setup +1,038.4 / +1,304.3 ps and hold +32.9 / +17.9 ps at
WC / BC, and on the release 1.0 RTL (13584d7) 37,150 cells, 4,548.7 um2,
setup +1,038.6 / +1,325.5 ps and hold +24.4 / +18.0 ps. ``nbl_ctrl`` and
``nbl_ratemat`` were laid out again because ``nbl_ctrl_issue`` and
``nbl_ratemat`` changed. On 13584d7 they had 23,763 and 6,519 cells, setup
+928.2 / +1,193.3 and +832.6 / +1,197.6 ps, and hold +26.5 / +17.2 and
+48.6 / +10.0 ps.

``nbl_enc``, ``nbl_ratemat``, ``nbl_out`` and ``nbl_symllr`` were laid out
again on the release 1.0 RTL, with the same set-up, and passed. ``nbl_enc`` has
grown with its entry port and row scan (7,686 cells against 5,879 before),
and ``nbl_ratemat`` with the abort (6,519 against 6,214). ``nbl_out`` and
``nbl_symllr`` gave the same cells, area and slack as their runs before the
width changes, which changed only names in these units. ``nbl_ctrl``,
split into three modules since its run on adb7579, was laid out again on the
release 1.0 RTL as well and passed (23,763 cells against 23,767, and 6,136, 793,
503, 3 and 0 violations in the passes of the detailed router).
``nbl_cnu`` (one lane) was laid out before the code-slot, DMA, width and abort
changes, at a commit that was not recorded, and has not been laid out on the
release RTL. Since 0adefb0 only the names of its widths changed, and its
changes between that run and 0adefb0 are not known.

The first run of ``nbl_ctrl`` was stopped in the first pass of detailed
routing, where the router showed 1,220 violations at 40 %. That count is not
a fault of the set-up. The first pass routes every net once, and the later
passes rip up and reroute the nets around each violation, so a count of that
size is normal there. In the second run, with three threads and no hold
repair margin, the passes of the detailed router ended with 6,277, 711, 394,
3, 1, 1 and 0 violations, and in its run on adb7579 with 6,161, 702, 378,
10, 1, 1 and 0. Global routing had left no overflow on any layer (M2 used
39 % and M3 32 % of their tracks in the second run), and the 787 pins of the
unit fill 23 % of the pin slots. Utilization, density, layer limits and pin
placement were therefore left as they were. Detailed routing takes most of
the run (81 of 106 minutes in the second run, 61 of 77 in the run on
adb7579) and most of the memory (7.55 GB with four threads on adb7579,
8.38 GB with six on the release RTL).

The first run of ``nbl_ratemat`` failed by 5.4 ps of hold at BC, on the
path from a register to the write data of the first macro of its staging RAM
(``u_stage_ram``). The flow repairs hold for the last time on the globally
routed design, and had left that path at zero slack. Detailed routing then
made the clock of the macro later than estimated, with 49 ps of wire delay on
its leaf net. Since then ``syn/config.mk`` sets ``HOLD_SLACK_MARGIN`` to
20 ps, so the flow repairs every hold path to 20 ps and routing can take back
that much. This changes no constraint. The second run of ``nbl_ratemat``,
with the margin, passed. The runs made before the change, with a margin of
0, have left the table: that of ``nbl_ratemat``, and those of ``nbl_ctrl``
and ``nbl_out``, which passed with a hold slack of +6.6 / +4.1 ps and
+34.5 / +14.6 ps at WC / BC. Both units were laid out again with the margin
and passed on adb7579, ``nbl_ctrl`` with +26.8 / +18.6 ps and ``nbl_out``
with +34.1 / +17.7 ps. The rows of the table are their runs on the release
RTL.

``nbl_symllr`` passes at full size. ``nbl_app`` (48
register-file macros at LANES 8 and few cells) passes at full size too. At
40 % utilization the macros and their halos filled 65 % of the core, and
detailed placement found no site for 98 cells, most of them tie cells and
buffers at the macro pins, so ``syn/config.mk`` gives this unit 25 %. In
the larger core the flow's macro placer spread the macros along the core
boundary, up to 230 um apart, and the clock tree reached them with 376 um of
average sink wire. Clock tree synthesis then stopped at the flow's buffer
limit after 3,098 hold buffers, with -237.7 ps of hold at a macro's
``wdata_in``. The cause was the skew of that tree, not the RTL. The write
data of the macros comes straight from the ports, and the input delays count
from the clock pin of one macro (the first register of the unit), so every
macro whose clock came later than that pin needed the difference as hold
delay. In the block, the registers that drive these ports hang on the same
balanced tree, so that delay is not needed there. The flow's clock tree
command, run by hand on the placed design of that run and timed with
placement parasitics before any hold repair, gave the macro clocks 265 to
626 ps of latency at WC and -210.8 ps of hold on 2,355 endpoints.

``syn/app_macros.tcl`` now places the macros of ``nbl_app`` as an array in
the middle of the core: the two macro rows of a bank column one above the
other, half the banks side by side in each half of the array, and pairs of
macro columns mirrored so that their pins face a 12 um channel for the tie
cells and buffers. The array is 192 x 146 um in a core of 235 x 235 um. The
same command on the placed array gave the macro clocks 382 to 450 ps of
latency and a worst hold of +8.6 ps at WC and -10.6 ps at BC on 191
endpoints, and in the run of the table the flow's hold repair inserted 790
buffers after clock tree synthesis and 290 after global routing. The constraints, the reference of
the port delays and the RTL are unchanged. The run of the table passed with
a hold slack of +34.9 / +12.5 ps at WC / BC. Its detailed routing took
14.15 GB with two threads, more than any other unit. Its first attempt at
detailed routing, beside the run of ``nbl_ctrl``, was stopped by the kernel
for lack of memory at 10 GB, and the run of the table resumed from its
globally routed design, so its runtime leaves out those 9 minutes.

``nbl_cnu`` (one lane) passes at full size. Its first run, with 6 threads,
reached the second pass of detailed routing (1,149 violations at 60 %)
after 53 minutes, where the kernel stopped the router for lack of memory at
11 GB while a gate-level build ran on the same machine. The run of the table
resumed that run from its globally routed design with the same set-up, so
its runtime adds the steps of the first run up to global routing to those of
the second from detailed routing on. ``nbl_vnu``, ``nbl_perm``,
``nbl_host`` and ``nbl_dma`` are each past 40,000 cells at full size, and
section "Reduced builds" gives the builds that are laid out.

``nbl_code`` passes at full size, and ``nbl_vnu`` (one lane), ``nbl_perm``,
``nbl_dma`` and ``nbl_host`` pass at the reduced builds of section "Reduced
builds", each with six threads. ``syn/config.mk`` gives ``nbl_perm`` a core
at 30 % utilization, because its 3,179 ports would take 80 % of the pin slots
of a core at 40 %. At 30 % they take 69 % of 4,612 slots. Global routing left
no overflow on any layer in these runs (``nbl_dma`` used 39 % of the tracks
of M2 and 31 % of M3), and the passes of the detailed router ended with
10,877, 1,657, 1,128, 24, 1, 1 and 0 violations in ``nbl_perm``, 10,387,
1,237, 656, 7, 1, 1 and 0 in ``nbl_dma``, 7,206, 987, 609, 15, 1, 1 and 0 in
``nbl_vnu``, 8,411, 844, 380, 14, 1 and 0 in ``nbl_host`` and 4,652, 594,
316, 2 and 0 in ``nbl_code``. The detailed
routing of ``nbl_dma`` took 12.86 GB with six threads. ``nbl_vnu`` and
``nbl_perm`` had passed before at the same builds on the RTL before the
width changes, which at GF_PMAX 5 narrow their symbol and exponent paths
(0adefb0, with +441.9 ps and +626.2 ps of setup slack at WC), and the rows
of the table are the runs on the present RTL. The RTL of 0921bdb differs from
that of the release (the RTL of 13584d7) only in the revision that the ``ID`` register
of ``nbl_host`` reads, and ``nbl_host`` was laid out on 13584d7.

At the GF(256) build (``make pnr PNR_TOP=<unit> PNR_GF_PMAX=8
PNR_NM=24``), ``nbl_out``, ``nbl_enc``, ``nbl_code``, ``nbl_symllr`` and
``nbl_ctrl`` pass at full size. ``nbl_vnu``, ``nbl_cnu`` and ``nbl_perm`` at
GF_PMAX 8 are past what a 24 GB machine routes, so they are not laid out at
this build, and their layouts of the default build stand as their reduced
builds. ``syn/config.mk`` gives ``nbl_symllr`` and ``nbl_ctrl`` a
placement density of 0.45 at this build, because at 0.5 the detailed router
of ``nbl_symllr`` still had 2,140 violations in its third pass. At 0.45 the
passes ended with 9,502, 2,188, 1,628, 238, 40, 2, 2 and 0 violations.
Detailed routing took 57 minutes and 10.10 GB with three threads, the most
memory of any unit that passes at this build. Its first attempt was stopped
during pin access, and the run of the table resumed from the globally routed
design of that attempt, whose set-up is the present one. The RTL of
``nbl_symllr`` and of ``nbl_app`` has not changed since 709e57e.

``nbl_ctrl``, with ``nbl_ctrl_out``, passes at the same density on the
present RTL, whose ``nbl_ctrl_verdict`` changed after 709e57e. The passes of
its detailed router ended with 8,190, 1,022, 648, 13, 4, 4 and 0 violations,
in 30 minutes and 8.75 GB with three threads. Its first attempt at detailed
routing ran beside that of ``nbl_symllr`` and was stopped at the start of its
first pass to keep both within 11 GB, and the run of the table resumed from
its globally routed design, so its runtime leaves out the 4 minutes of that
attempt.

``nbl_app`` at the GF(256) build holds 112 register-file macros in 8 tiers,
with every odd tier flipped (``syn/config.mk``). Its run passed clock tree
synthesis and reached global routing, where the flow inserted 2,516 hold
buffers after clock tree synthesis and 688 after global routing, and
estimated +669.3 ps of setup and +13.2 ps of hold slack. Its core is
128,430 um2, against about 55,000 um2 at GF_PMAX 6. Detailed routing,
resumed from that design with three threads, reached 10.73 GB within
3.5 minutes of its first pass and was still growing by about 3 GB a minute,
so it was stopped to keep the run within 11 GB. At GF_PMAX 6 the same step
had peaked at 14.15 GB with two threads. The layout of ``nbl_app`` at this
build therefore needs more memory than was available for it, and gives no
result.

A second run on d4f859d, with two threads and a limit of 17 GB, repeated
the first up to global routing, with the same 2,516 and 688 hold buffers and
+669.3 ps of estimated setup slack, in 30 minutes. Its first pass of detailed
routing took 46 minutes, peaked at 15.7 GB in the router's own count, and
ended with 4,075 violations. The second pass had done 30 % of its work
with 2,711 violations after 18 minutes, and the run had peaked at 16.2 GB,
sampled every 30 seconds over its processes. The run was stopped 140
minutes after its start, still in detailed routing, to free the memory of
the machine for a timed CI run, so the layout of ``nbl_app`` at this build
still gives no result.

``nbl_app`` is therefore laid out at LANES 2 with GF_PMAX 8 (``make pnr
PNR_TOP=nbl_app PNR_LANES=2 PNR_GF_PMAX=8 PNR_NM=24``), the build that
``make test_app`` runs as 2-24-8. It holds 84 macros in 14 banks of 6, and
the macro array first stacked 7 banks across in 12 tiers, 106.5 x 447.2 um
in a core of 311 x 311 um, so ``syn/app_macros.tcl`` now puts more banks
side by side while the array is taller than the core: 14 across in 6 tiers,
225.0 x 221.6 um. The builds that passed before are not taller than their
cores, so their arrays do not change. The run on 984255e, whose ``nbl_app``
is that of the present RTL, passes with 6,510 cells in synthesis and 37,334
after layout (the rest hold buffers and the cells of the flow), 25,630.9 um2
with the macros, setup +677.8 / +1,273.4 ps and hold +46.1 / +11.2 ps at
WC / BC, no DRC violation and no unrouted net. The passes of its detailed
router ended with 4,959, 745, 614, 89, 11, 1 and 0 violations. It took 118.7
minutes with two threads, of which 11 minutes stopped by hand while a
whole-block timing run needed the memory, and 13.44 GB.

``nbl_host`` at this build is laid out at two slots of 48 entries
(``make pnr PNR_TOP=nbl_host PNR_GF_PMAX=8 PNR_NM=24 PNR_SLOTS=2
PNR_SLOT_ENTRIES=48``), the build that ``make test_host`` runs as
8-24-8-2-48, with the reset budget of section "Reset timing". On the present
RTL (fb1cd00, with ``PNR_THREADS=4``) it has 36,709 cells in synthesis and
40,096 after layout, 4,891.6 um2 at 42.3 % utilization, and passes with
setup +1,009.1 / +1,301.3 ps, hold +33.4 / +18.2 ps, recovery
+937.5 / +1,250.9 ps and removal +44.0 / +40.4 ps at WC / BC, no DRC
violation and no unrouted net. The passes of its detailed router ended with
9,835, 919, 511, 7 and 0 violations. The run took 51.8 minutes and
11.68 GB; a run of ``make test`` shared the machine for its last half hour.
On the release 1.2 RTL (984255e), before the change to ``nbl_host_slots``
and with a false path on its ``rst_n``, the same build had 36,839 cells in
synthesis and 40,155 after layout, 4,905.7 um2, setup +994.8 / +1,306.2 ps
and hold +38.8 / +18.2 ps.

The ports are constrained by the same 500 ps and 50 ps on every unit, which
is not yet a budget split between neighbouring units.

Reduced builds
~~~~~~~~~~~~~~

You choose the build of a unit past 40,000 cells with ``make pnr_synth``,
which takes the variables of ``make pnr`` and runs only the flow's own
synthesis step into the folder of that build. It prints the standard cells,
the macros and the area of each from the flow's synthesis report, and fails
when the report is missing or its totals cannot be read. A following ``make
pnr`` with the same variables uses the same folder, so the flow resumes from
that netlist. The counts differ
from those of ``make synth``, because the flow synthesizes the unit alone,
without ``syn/rams.tcl`` and with the RAM wrappers of ``syn/asap7``.

A reduced build changes parameters only, never the RTL. ``PNR_PARAMS`` also
gives ``nbl_vnu`` and ``nbl_perm`` the ``SIDE_W`` that ``nbl_core`` gives
them, so that the rest of each unit is built as in the block. ``nbl_dma``
takes the bursts and buffers of the block from its defaults. The table gives,
for each unit, the build nearest to full size that measured below 40,000
cells and that a test of ``make test`` runs, next to the unit at full size in
``make pnr_synth`` and inside ``make synth`` of ``nbl_top`` (section "Whole
block"). Every build of the table passes ``make pnr`` (section Layout).
The cells of the third column were measured on the RTL of the release; the
full-size figures of ``nbl_vnu``, ``nbl_perm`` and ``nbl_dma`` in ``make
pnr_synth`` were measured before the width changes, and those inside
``nbl_top`` come from ``make synth`` of the release RTL but for the
``ID`` revision (per lane for ``nbl_vnu``).

.. list-table::
   :header-rows: 1

   * - unit
     - make variables
     - cells
     - area (um2)
     - full size, ``make pnr_synth``
     - full size, in ``nbl_top``
   * - ``nbl_vnu`` (one lane)
     - ``PNR_GF_PMAX=5 PNR_PARAMS="SIDE_W 12"``
     - 27,243
     - 3,402.2
     - 52,266
     - 46,364
   * - ``nbl_perm``
     - ``PNR_LANES=4 PNR_GF_PMAX=5 PNR_PARAMS="SIDE_W 30"``
     - 30,679
     - 3,645.8
     - 88,326
     - 83,184
   * - ``nbl_dma``
     - ``PNR_PARAMS="RD_CLIENT_BEATS '{2,2,2}"``
     - 38,918
     - 5,094.9
     - 47,981
     - 47,110
   * - ``nbl_code``
     - none, full size
     - 19,287
     - 2,489.9
     - 19,287 (63,342 before the change of section "Code slots")
     - 18,834 (61,043 before that change)
   * - ``nbl_host``
     - ``PNR_SLOTS=2 PNR_SLOT_ENTRIES=48``
     - 33,948
     - 4,325.6
     - 83,092 (61,122 before that change)
     - 83,086 (59,858 before that change)

The field size, not NM, sets the size of a lane of ``nbl_vnu``. At
GF_PMAX 6 the lane measured 50,605 cells with NM 12 and 48,624 with NM 8,
so it is laid out at GF_PMAX 5, a build that ``make test_vnu`` runs.

``nbl_perm`` grows with LANES and with the width of a vector. At LANES 4 it
measured 42,474 cells with NM 16 and GF_PMAX 6 and 36,365 with NM 12 and
GF_PMAX 6, but no test runs ``nbl_perm`` at LANES 4 and NM 12. Of the builds
that ``make test_core`` or ``make test_app`` run, the two at LANES 4 are below
40,000 cells: NM 16 with GF_PMAX 5 measured 30,679 cells and NM 8 with GF_PMAX
6 28,012 (``make pnr_synth``). The build chosen is the larger, LANES 4, NM 16
and GF_PMAX 5, which both tests run. It keeps the full vector of 16 symbols
and lays out GF(32) multipliers in place of GF(64) ones. ``SIDE_W`` is the
``2 + 2 * (SYM_W + LANE_W + 1)`` that ``nbl_core`` gives, 30 at LANES 4. This
build still has 3,179 ports (7,753 at full size), against the 787 of
``nbl_ctrl``, which filled 23 % of its pin slots, so it is laid out in a
larger core (section Layout).

Most of ``nbl_dma`` is still its client buffers and the realignment of each
client, each buffer beat 128 flops and their read multiplexer. With the
buffers of the block it measured 47,981 cells. The build chosen gives the
two input streams 2 beats like every other client, so each read client keeps
one burst of 2 beats open (two single beats at a burst boundary) and the
read engine reaches 6 reads, not 8. It keeps ``MAX_RD_OUT`` and
``MAX_WR_OUT`` at 8, so the open-burst counters and the write order queue
are those of the block. ``make test_dma`` runs this build as its ``layout``
bench.

Before the change of section "Code slots", no parameter brought ``nbl_host``
or ``nbl_code`` below 40,000 cells. Both were sized by the code envelope of
``nbl_pkg`` (four slots of 96 entries), which the configuration struct did not
set. ``nbl_host`` held the four slots and the shadow table in 9,600 flops and
handed every table whole to its neighbours, and its ``nbl_host_slots`` alone
measured 49,689 cells. ``nbl_code`` kept two edge orders per slot (3,840
flops) and took all four slot tables at its ports (7,948 port bits in all).
The smallest builds measured 63,406 cells for ``nbl_code`` (LANES 2, NM 8,
GF_PMAX 5) and 56,342 for ``nbl_host`` (the same with one job).

The slot tables are now one storage read through two ports, and
``CFG.SLOTS`` and ``CFG.SLOT_ENTRIES`` size both units. ``nbl_code`` measures
19,287 cells at full size and needs no reduced build. With two slots of 48
entries it measures 12,696 cells and 1,654.2 um2. ``nbl_host`` keeps 83,092
cells at full size, most of them in the storage and its two selects, and
comes below 40,000 cells with two slots of 48 entries (33,948 cells), the
build that ``make lint`` and ``make test_host`` run. That build cannot hold
the default code of 90 entries. With one slot of 96 entries it measures
40,848 cells, and 36,040 cells (4,603.2 um2) with one job as well
(``PNR_PARAMS="JOBS 1"``), a build that no test runs.

``PNR_SLOTS`` and ``PNR_SLOT_ENTRIES`` set ``CFG.SLOTS`` and
``CFG.SLOT_ENTRIES`` of a layout build and name its folder, for example::

   make pnr PNR_TOP=nbl_host PNR_SLOTS=2 PNR_SLOT_ENTRIES=48

With two decode pipelines ``nbl_host`` gains a third read port and a job
table of 8, and two slots of 48 entries measure 44,141 cells. Its layout
build at ``PNR_PIPES=2`` therefore holds two slots of 32 entries (35,873
cells in ``make pnr_synth``), which ``make test_host`` runs as
8-16-6-2-32-2. The one-pipeline build was laid out on 359c35f and the
two-pipeline build on 969230e, both with the reset budget and on the present
RTL of ``nbl_host``:

.. list-table::
   :header-rows: 1

   * - build
     - cells after layout
     - WC setup / hold (ps)
     - BC setup / hold (ps)
   * - ``PNR_SLOTS=2 PNR_SLOT_ENTRIES=48``
     - 37,277
     - +1,019.1 / +27.7
     - +1,302.4 / +18.6
   * - ``PNR_SLOTS=2 PNR_SLOT_ENTRIES=32 PNR_PIPES=2``
     - 39,639
     - +872.0 / +24.1
     - +1,280.6 / +18.0

Both have no DRC violation and no unrouted net. The two-pipeline build has
recovery slack +932.4 / +1,231.3 ps and removal slack +113.3 / +76.2 ps at
WC / BC, and took 94.5 minutes with a peak of 11.19 GB on three threads. On
2097f67, before the second pipeline changed ``nbl_host``, the two builds had
37,220 and 39,569 cells and setup +994.5 and +865.3 ps at WC.

``nbl_out`` passes at both builds at full size. ``make pnr PNR_TOP=nbl_out
PNR_PIPES=2`` on c079144 gave 2,163 cells, setup +1,272.0 / +1,356.6 ps and
hold +33.0 / +17.7 ps at WC / BC, and ``make pnr PNR_TOP=nbl_out`` on
7d645f5 gave 2,142 cells, setup +1,202.4 / +1,360.7 ps and hold
+43.5 / +17.8 ps, each with no DRC violation and no unrouted net.


Units unchanged since release 1.1
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit whose RTL changed after its last layout is laid out again, unless
an equivalence check shows that its netlist in the default build is the
same as in release 1.1 (c0cf784). You run that check with ``make
eqy_release EQY_TOP=<unit>``. It extracts the RTL of the commit
``EQY_GOLD`` (c0cf784 by default) into the build folder, reads both trees
with ``read_slang`` and ``SYNTHESIS`` defined, keeps the RAM wrappers as
black boxes, and runs eqy with an induction strategy (``sat``, depth 5) and
then PDR on every partition that induction leaves open. ``EQY_PARAMS`` gives
the unit's integer parameters as name and value pairs, as ``PNR_PARAMS``
does. The check also compares the ports and the connections of every RAM
wrapper, which eqy does not. It fails unless every partition is proved,
and on a missing tool, commit or report and on the time-out of
``EQY_TIMEOUT`` seconds.

Every unit with a layout was checked in the default build, on the RTL of
08069df, with ``nbl_vnu`` and ``nbl_perm`` given the ``SIDE_W`` that
``nbl_core`` gives them (12 and 32). The units ``nbl_host`` and ``nbl_vnu``
differ and were laid out again (section Layout). ``nbl_host``
differs in its 4-bit field code and the ``BUILD`` register, and
``nbl_vnu`` in partitions of its select and pack stages (``u_select`` and
``u_pack``), which the GF(256) work rebuilt. The other ten units were equal
to release 1.1 in the default build. Since then ``nbl_ctrl_issue``,
``nbl_ratemat`` and ``nbl_host_slots`` have changed, so ``nbl_ctrl``,
``nbl_ratemat`` and ``nbl_host`` were laid out again (section Layout). The
RTL of the other eight units is that of 08069df, so the layouts that stood
for them in release 1.1 still stand. Each
run used four eqy jobs beside a synthesis or layout, and ``nbl_perm`` took
56 minutes, which is why ``EQY_TIMEOUT`` is 5,400 s by default. The reduced
builds of the layouts were not checked, only the default build.

.. list-table::
   :header-rows: 1

   * - unit
     - partitions
     - result
     - run time
   * - ``nbl_app``
     - 33
     - equal
     - 1 s
   * - ``nbl_cnu`` (one lane)
     - 5,534
     - equal
     - 278 s
   * - ``nbl_code``
     - 1,691
     - equal
     - 50 s
   * - ``nbl_ctrl``
     - 1,850
     - equal
     - 136 s
   * - ``nbl_dma``
     - 13,739
     - equal
     - 602 s
   * - ``nbl_enc``
     - 1,179
     - equal
     - 30 s
   * - ``nbl_host``
     - 5,993
     - 103 not proved, laid out again
     - 420 s
   * - ``nbl_out``
     - 238
     - equal
     - 9 s
   * - ``nbl_perm``
     - 40,804
     - equal
     - 3,345 s
   * - ``nbl_ratemat``
     - 748
     - equal
     - 18 s
   * - ``nbl_symllr``
     - 1,425
     - equal
     - 88 s
   * - ``nbl_vnu`` (one lane)
     - 28,862
     - 394 not proved, laid out again
     - 2,551 s

Gate-level simulation
---------------------

``make gatesim`` simulates the netlist that ``make synth`` writes for
``nbl_top`` (``GATE_NETLIST`` names another). It uses the platform's Verilog
models of the ASAP7 cells, without delays, and puts a plain RAM model of
``dv/tb/gate`` under each black-boxed RAM wrapper of the netlist. Two checks
run in turn:

* ``make gate_reset`` starts the netlist from X in Icarus Verilog, with idle
  inputs and an unknown reset for two cycles, then asserts reset for eight
  cycles, releases it and watches the control outputs for 200 cycles.
* ``make gate_test`` builds the top-level testbench on the netlist in
  Verilator (``NBL_GATE`` defined) and runs its test ``gate``: one decode and
  one encode of ``g16_z8_r1`` (of ``g256_z8_r1`` on the GF(256) build),
  checked against the reference model as in the RTL runs. It then runs the same test on the RTL, built with the same
  define (``make gate_rtl``), and fails unless both print the same events at
  the same times, the same bus cover counts and the same cycle count.

The verification chapter (section Layout and gate-level checks) gives the
rules by which they pass.

``make gate_reset`` passes on the netlist of the whole block with the field
copies. Its Icarus build takes 5 to 17 minutes and more than 5 GB, depending
on the load of the machine. Every valid and ready output and ``irq`` is known
from the first checked reset cycle on, and 225 data bits of the two buses are
still unknown after 200 cycles, which the check allows. A VCD of the same run
shows the 17 field copies of the lanes and of ``nbl_perm`` (51 flops) at 6
from the first clock edge in reset.

The first runs of the check failed on every cycle, although the VCD showed
every control bit of the AXI request at 0 in reset. The cause is in Icarus
Verilog 13.0, whose ``$isunknown`` returns 1 for the 248-bit AND of the
request with its control mask even when every bit of the result is 0, while
it returns 0 for the same value held in a variable. A short stand-alone test
shows the same result. The testbench now masks each bus into a variable and
checks it with a reduction XOR against X.

``make gate_test`` passes on the netlist of the whole block. Both jobs
complete with the status, output and completion records of the reference
model (12 checks), in the same cycles as the RTL built with ``NBL_GATE``:
the decode is done at cycle 1,569, the encode at cycle 1,585, and the test
ends after 1,929 cycles. The build took 37 minutes with one build job
(``GATE_JOBS=1``) and 6 GB for its largest process, and the run 11 seconds.

On the netlist of the RTL with the code-slot storage, the DMA buffers and
the early error (section "Whole block"), ``make gate_reset`` passes with the
same result, and ``make gate_test`` completes both jobs as the model does
(12 checks): the decode is done at cycle 1,570 and the encode at cycle
1,605, and the test ends after 1,941 cycles. That run was not compared with
the RTL built with ``NBL_GATE``. Its build took about 7 minutes with three
build jobs while a top-level testbench was built beside it.

On the netlist of the release RTL (13584d7, section "Whole block"), ``make
gate_reset`` passes with the same result (0 control checks failed, 225 data
bits unknown after 200 cycles), and ``make gate_test`` passes with 12 checks,
the decode done at cycle 1,570, the encode at cycle 1,605 and 1,941 cycles
in all. ``make gate_rtl`` on the same RTL printed the same 32 lines, so the
netlist and the RTL agree on every event, its time, the bus cover counts and
the cycle count of the test. The Icarus build and run took 3 minutes, and
``make gate_test`` took 12 minutes in all with four build jobs, beside a
layout of ``nbl_enc``.

On the netlist of the RTL of 08069df (section "Whole block"), which the
GF(256) work had changed, both checks pass again. ``make gate_reset`` gives
0 failed control checks and 225 data bits unknown after 200 cycles, in
4 minutes at 8.7 GB. ``make gate_test`` completes the decode at cycle 1,570
and the encode at cycle 1,605 (12 checks), and ``make gate_rtl`` prints the
same 32 lines. It took 31 minutes in all with three build jobs
(``GATE_JOBS=3``) and 5.0 GB for its largest process, beside a layout of
``nbl_host``.

On the netlist of the build with two pipelines (``make synth SYN_PIPES=2``
on e033256), ``make gate_reset GATE_PIPES=2`` passes with the same result as
the one-pipeline netlist, and ``make gate_test GATE_PIPES=2`` passes with 12
checks: the decode is done at cycle 1,584, the encode at cycle 1,610, and
the test ends after 1,936 cycles. ``make gate_rtl GATE_PIPES=2`` prints the
same 32 lines. Only the netlist build defines ``NBL_GATE_NETLIST``, which
selects the netlist instance, and the RTL side takes the configuration of
the testbench, so that its ``CONFIG`` reads the job table of two pipelines.
``make gatesim GATE_PIPES=2 GATE_JOBS=2`` took 73 minutes beside other runs,
and its largest process held 15.9 GB.

On the GF(256) build, ``make gate_rtl GATE_GF_PMAX=8 GATE_NM=24`` runs test
``gate`` with the first decode (job 0) and the first encode (job 6) of case
``nm24_g256_z8_r1`` on slots 0 and 1. On 2adac9a both match the model (12
checks), the decode is done at cycle 3,347, the encode at cycle 3,380, and
the test ends after 3,727 cycles, with 43 lines to compare. The call took
7 minutes with two compile jobs, and its largest process 3.9 GB.

Neither netlist check fits this machine at the GF(256) build. On the netlist
of the RTL of 82bd7fc (3,188,000 cells), the Icarus elaboration of ``make
gate_reset GATE_GF_PMAX=8 GATE_NM=24`` was killed by the kernel for want of
memory at 24.1 GB, against more than 5 GB for the default build. ``make
gate_test GATE_GF_PMAX=8 GATE_NM=24 GATE_JOBS=2`` held 14.2 GB in its parent
Verilator process while the first two block builds (``nbl_dma`` and
``nbl_enc``, 3.3 GB each) ran, and it was stopped after 16 minutes when the
machine had no memory left, before the blocks of the lanes had started.
Both checks therefore run on a reduced whole block at LANES 2, NM 24 and
GF_PMAX 8, which ``make test`` runs as the core build 2-24-8, and their
results are given in the verification chapter (section Layout and
gate-level checks).

``make gate_test`` verilates each unit module of the netlist as a block of
its own (Verilator's hierarchical mode, with ``dv/tb/gate/gate_blocks.py``
giving the modules plain names). Verilated whole, the netlist had not
written any C++ after 61 minutes. The combinational cells use the
platform's Verilog models, which match their Liberty functions for every
input combination of the 70 cell types in the netlist (checked in Verilator
and Icarus by a throwaway testbench, not part of the repository). The two
flop types use the models of ``dv/tb/gate/nbl_gate_flops.v``, written from
their Liberty functions, because Verilator runs the platform's flop models
out of order. In a chain of three asynchronous-reset flops the input reached
the last flop within one clock edge, where Icarus shifts it by one flop per
edge. With the platform's flop models, the netlist of ``nbl_host`` failed 6
of the 1,452 checks of its unit test (four jobs ended with the wrong status),
and the whole netlist completed both jobs of test ``gate`` with BAD_CODE.
The netlist of ``nbl_host`` with every cell replaced by its Liberty
function (Yosys ``read_liberty`` and ``flatten``), and the RTL of
``nbl_host`` after the synthesis front end, pass all 1,452.

