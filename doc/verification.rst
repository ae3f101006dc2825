Verification
============

The top-level testbench drives ``nbl_top`` the way firmware does. It writes
descriptors into a submission ring in a simulated host memory, rings the
doorbell over AXI4-Lite, and reads completion records back from the
completion ring. Every expected value comes from the Python reference model
in ``dv/model``: the testbench replays the model's case files and compares
status, iteration count, symbols changed, output bytes, codewords and HARQ
buffers with them. Nothing is compared against the design itself.

Testbench structure
-------------------

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``dv/bfm/nbl_bfm_pkg.sv``
     - host memory store with planted errors and a transfer log, and the
       request queue of the AXI4-Lite master
   * - ``dv/bfm/nbl_axi_mem_bfm.sv``
     - AXI4 slave memory with random latency, random ready and valid on every
       channel, reordering and interleaving across IDs, planted SLVERR and
       DECERR responses, and a reset input
   * - ``dv/bfm/nbl_axil_master_bfm.sv``
     - AXI4-Lite master with ``read`` and ``write`` tasks, random start delay,
       skew between AW and W and random response ready
   * - ``dv/bfm/nbl_axi_checker.sv``
     - AXI4 protocol checker (concurrent assertions, listed below)
   * - ``dv/tb/top/tb_top.sv``
     - the testbench module, interrupt monitor and cycle watchdog
   * - ``dv/tb/top/tb_top_fw.svh``
     - firmware tasks ``nbl_init``, ``nbl_load_code``, ``nbl_submit``,
       ``nbl_poll`` and ``nbl_drain``
   * - ``dv/tb/top/tb_top_pkg.sv``
     - case store and scoreboard
   * - ``dv/tb/top/tb_top_tests.svh``
     - the tests
   * - ``dv/tb/top/top_cases.py``
     - extra job streams written by the model at test time (encoder
       loopback, HARQ pairs)
   * - ``dv/tb/top/tb_bfm.sv``
     - self-test of the bus models against each other

The firmware tasks follow the sequences of the interface chapter. The
``nbl_load_code`` task keeps consuming completions and clearing error bits
while ``LOAD_STATUS`` reads BUSY. The ``nbl_poll`` task clears
``INT_STATUS.COMPLETION`` before it reads the ring and hands every record to
the scoreboard, which checks that tags arrive exactly once and in submission
order.

Buffers start at random byte offsets and are surrounded by 16 guard bytes
that must not change. The high bits of every LLR and information byte that
the block must ignore are set at random. The memory answers with random
latency and backpressure in every test except ``throughput``.

Running the tests
-----------------

Each test is selected with the plusarg ``TEST`` and ends with the line
``N passed, M failed``. You run them all with::

   make test_top_wip

which builds ``tb_top`` once, writes the model streams with ``make
top_cases``, and runs every test as its own simulation. The bus model
self-test runs with ``make test_bfm``. You replay frames that the model makes
with::

   make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7

The plusargs are ``TEST``, ``SEED``, ``FRAMES`` (limit on the frames per
case), ``CASE`` (a case folder to replay), ``CASES`` (the committed cases,
``dv/tests/cases`` by default), ``WORK`` (the streams of ``make top_cases``),
``WATCHDOG`` (the cycle limit of a run) and ``NO_STALLS``.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 16 60 12

   * - test
     - what it checks
     - review row
   * - ``regs``
     - reset values, refused writes (read-only registers, partial WSTRB,
       sizes below 2, ring registers while enabled, ``CODE_INDEX`` above 95),
       unmapped offsets, address bits that read 0, ``CODE_DATA``
       auto-increment and read-back
     -
   * - ``awgn_decode``
     - model frames on the default code at 3.0, 3.5 and 4.0 dB, bit-exact
       status, iterations, symbols changed and output, the HARQ write-back of
       every other frame, and the interrupt line with ``INT_ENABLE`` clear and
       set. With ``CASE`` it replays the frames of ``make sim``
     - 6
   * - ``back_to_back``
     - four jobs behind one doorbell. The last LLR read of job k+1 must
       finish before the first output write of job k, so staging overlapped
       the decode
     -
   * - ``small_codes``
     - GF(16), GF(32) and GF(64) codes in all four slots at once, jobs
       interleaved across slots: one and two layers with Z = LANES, Z of 15,
       21 and 31, eight layers, 32 columns, ties from zero bit LLRs, early
       termination, a punctured column and shortening
     - 2, 6, 7
   * - ``encode``
     - ENCODE jobs against the model, with and without ``punct_cols`` and
       ``short_syms``, then each codeword as written by the block turned into
       noise-free LLRs and decoded with the same fields
     - 9
   * - ``dec_enc_dec``
     - DECODE, ENCODE, DECODE, ENCODE, DECODE behind one doorbell. Records
       keep job order, the first encode writes its codeword during the first
       decode, and the second decode stages during the first decode
     - 8
   * - ``harq``
     - pairs of attempts on one HARQ buffer submitted back to back, the second
       with ``combine`` set. The second decodes from the combined LLRs and
       leaves them in the buffer
     - 14
   * - ``commit_behind_full``
     - four long jobs fill the job table and two jobs on slot 2 wait in the
       ring. A commit into slot 2 reads BUSY, then BAD_CODE with SLOT_IN_USE,
       the slot keeps its geometry and the two jobs decode with the old code.
       The same commit then succeeds and a job decodes with the new code
     - 1
   * - ``axi_err_llr``
     - SLVERR at beat 300 of an LLR fetch and DECERR at beat 2 of another,
       with jobs queued. Both jobs end AXI_ERR without an output write, the
       others complete as the model says
     - 3
   * - ``axi_err_out``
     - SLVERR on an output write response and DECERR on a HARQ write-back
       response. The failed jobs end AXI_ERR and the next jobs complete
     - 3
   * - ``axi_err_aw``
     - errors while several write bursts are open (slow W channel, late
       responses): on the first HARQ burst, late in an LLR fetch with the HARQ
       write-back running, and on the first output burst. The checker
       verifies that every accepted AW receives all its W beats
     - 3
   * - ``reset_mid``
     - reset of the block and both bus models together while job 0 decodes
       and job 1 stages. Open transfers are discarded, a read presented in
       the first cycle after reset returns ``ID``, a write right after reset
       takes effect, every register reads its reset value, and a new job
       completes correctly
     - 4
   * - ``cpl_err``
     - one-shot SLVERR on completion record 2 and DECERR on record 5. Retire
       stops with ``ERR_STATUS.COMPLETION``, ``ERR_POSITION.CQ_INDEX``,
       ``STATUS.HALTED`` and ``CQ_TAIL`` held, until firmware clears the bit.
       Every tag completes exactly once and in order
     - 5
   * - ``load_cpl_full``
     - a four-entry completion ring fills, the job table fills behind it, and
       a load into another slot resolves OK only because the load task keeps
       consuming completions
     - 15
   * - ``bad_code``
     - jobs on an empty slot, with ``punct_cols`` and ``short_syms`` outside
       the code, ``short_syms`` equal to K, ``max_iter`` of 0, ``combine``
       without a HARQ buffer and an op of 2 end BAD_CODE without moving data,
       between good jobs. Commits are refused with each reason from FIELD to
       DIAGONAL, with the reported index, and leave the slot unchanged
     -
   * - ``throughput``
     - five default-code jobs, 10 iterations, no early termination and no
       AXI stalls. The steady-state cycles per codeword are printed and
       compared with the requirement of 32,000 and with the model's
       prediction
     - 10

Checks in every test
--------------------

.. list-table::
   :header-rows: 1

   * - check
     - where
   * - AR, AW, W, R and B hold valid and payload until ready
     - ``nbl_axi_checker``
   * - bursts are INCR of full 16-byte beats and never cross 4 KB
     - ``nbl_axi_checker``
   * - at most 8 read bursts are outstanding
     - ``nbl_axi_checker``
   * - WLAST and RLAST sit on the last beat, every burst gets all its beats,
       every response belongs to a request
     - ``nbl_axi_checker``
   * - no AXI4 valid, and no AXI4-Lite ready or valid, from reset until the
       block has left it
     - ``nbl_axi_checker``, ``nbl_axil_master_bfm``
   * - AXI4-Lite AW and W are accepted in the same cycle
     - ``nbl_axil_master_bfm``
   * - ``irq`` low while the block is in reset
     - ``tb_top``
   * - records arrive in order, once each, with reserved fields at 0
     - scoreboard
   * - output, codeword and HARQ bytes match the model, guard bytes unchanged
     - scoreboard
   * - a job refused with BAD_CODE reads and writes nothing
     - scoreboard
   * - at the end, ``STATUS`` is idle, no record follows the last job and no
       transfer is open
     - ``end_checks``
   * - a cycle watchdog ends a run with no completion progress for 400,000
       cycles
     - ``tb_top``

The design's own assertions are compiled in, so a failing one ends the run.

Cover points
------------

Every run prints the peak of outstanding reads, the number of read beats
that interleave IDs, write beats sent ahead of their address, error responses
and write beats with WSTRB clear. The test plan expects these cover points:

.. list-table::
   :header-rows: 1

   * - cover point
     - test
   * - 8 read bursts outstanding
     - ``throughput``, ``awgn_decode``
   * - read beats of different IDs interleaved
     - every test with stalls
   * - SLVERR and DECERR on reads, on data writes and on completion writes
     - ``axi_err_llr``, ``axi_err_out``, ``axi_err_aw``, ``cpl_err``
   * - write bursts open when an error arrives
     - ``axi_err_aw``
   * - ``LOAD_STATUS`` read BUSY while jobs are fetched
     - ``commit_behind_full``, ``load_cpl_full``
   * - completion ring full and wrapping
     - ``load_cpl_full``
   * - job table full
     - ``commit_behind_full``, ``load_cpl_full``
   * - all four slots in use
     - ``small_codes``
   * - a punctured block column, shortening, ties among all q symbols,
       Z = LANES, eight layers
     - ``small_codes``
