Verification
============

The top-level testbench drives ``nbl_top`` the way firmware does. It writes
descriptors into a submission ring in a simulated host memory, rings the
doorbell over AXI4-Lite, and reads completion records back from the
completion ring. Every expected value comes from the Python reference model
in ``dv/model``: the testbench replays the model's case files and compares
status, iteration count, symbols changed, output bytes, codewords and HARQ
buffers with them. Register values and the refusal reasons of code loads
follow the interface chapter. Nothing is compared against the design itself.

Testbench structure
-------------------

.. list-table::
   :header-rows: 1

   * - file
     - content
   * - ``dv/bfm/nbl_bfm_pkg.sv``
     - host memory store with planted errors, a transfer log, a record of
       every write burst and beat with its strobe and a snapshot of the
       contents, and the request queue of the AXI4-Lite master
   * - ``dv/bfm/nbl_axi_mem_bfm.sv``
     - AXI4 slave memory with random latency, random ready and valid on every
       channel, reordering and interleaving across IDs, planted SLVERR and
       DECERR responses, and a reset input
   * - ``dv/bfm/nbl_axil_master_bfm.sv``
     - AXI4-Lite master with ``read`` and ``write`` tasks, random start delay,
       skew between AW and W and random response ready
   * - ``dv/bfm/nbl_axi_checker.sv``
     - AXI4 protocol checker (concurrent assertions, listed below) and the
       count of reads outstanding
   * - ``dv/tb/top/tb_top.sv``
     - the testbench module, interrupt monitor and cycle watchdog
   * - ``dv/tb/top/tb_top_fw.svh``
     - firmware state, and the firmware object ``fw`` with the tasks
       ``nbl_init``, ``nbl_load_code``, ``nbl_submit``, ``nbl_poll``,
       ``nbl_drain``, ``launch`` and ``end_checks``
   * - ``dv/tb/top/tb_top_pkg.sv``
     - case store and scoreboard
   * - ``dv/tb/top/tb_top_tests.svh``
     - the tests
   * - ``dv/tb/top/tb_top_pipes.svh``, ``dv/tb/top/tb_top_pipes_err.svh``
     - the tests of the build with two decode pipelines
   * - ``dv/tb/top/tb_top_gf256.svh``
     - the tests of the GF(256) build, and the refusal of a GF(256) code by
       the other builds
   * - ``dv/tb/top/top_cases.py``
     - extra job streams written by the model at test time (encoder
       loopback, HARQ pairs)
   * - ``dv/tb/top/top_summary.py``
     - summary of the runs: results, wall times, cycles and cover points
   * - ``dv/tb/top/sim_summary.py``
     - summary of the runs of a ``make sim`` replay: frames, frame errors,
       undetected errors and cover points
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
latency and backpressure in every test except ``throughput``. The AXI4-Lite
master presents AW and W at different times only in ``regs``, which checks
that the slave accepts them in the same cycle, and presents them together in
the other tests.

Every testbench ends on a cycle bound of its own, so a unit that stops
fails its run with a message instead of waiting for a wall-clock time-out.
The staging testbench times each wait on a unit and names the case and the
stage that stopped (rate matching, encoder, symbol LLR or output write).
Where a unit that stops also holds the units ahead of it, it names the
furthest downstream wait that has lasted at least half the bound.

.. list-table::
   :header-rows: 1

   * - testbench
     - bound
   * - ``tb_top`` (top level and gate level)
     - 100,000 cycles without completion progress, 20,000,000 in all
   * - ``tb_stage``
     - 100,000 cycles on any wait for a unit (longest wait 12,113 cycles in
       ``make test_stage`` and 12,787 in ``make test_stage_nm24``), 2,000,000
       a case
   * - ``tb_core``
     - 400,000 cycles a wait, 10,000 for the end of a commit
   * - ``tb_dma``
     - 100,000 cycles without progress, 4,000,000 in all
   * - ``tb_host``, ``tb_vnu``, ``tb_app``
     - 400,000, 400,000 and 2,000,000 cycles in all
   * - ``tb_rsel``
     - 100,000 cycles in all
   * - ``tb_cnu``
     - 4,000 cycles with no input or output taken out of reset
   * - ``tb_bfm``
     - 2 ms of simulated time (800,000 cycles)
   * - ``tb_host_fv``, ``tb_dma_fv``, ``tb_gate_reset``, RAM macro checks
     - fixed cycle counts that never wait on the design

``tb_core`` reads internal signals of ``nbl_ctrl`` and ``nbl_code`` by
hierarchical name for its stall and depth figures, and ``tb_host`` reads
``exec_runs`` of ``nbl_host_jobs`` (section "Unit tests of the code slots").
At GF_PMAX 5, ``tb_vnu`` and ``tb_rsel`` connect 6-bit signals to ports that
are 5 bits wide. Their builds suppress the lint warnings, and they pass.

Running the tests
-----------------

Each test is selected with the plusarg ``TEST`` and ends with the line
``N passed, M failed``. You run them all with::

   make -j8 test_top

which builds ``tb_top`` once, writes the model streams with ``make
top_cases``, and runs every test as its own simulation, as many at once as
``make -j`` allows. The build collects line and branch coverage and counts
the cover properties of the design. Its design files are compiled at ``-O1``
with Verilator's functions split at 1,000 statements and the runtime
library at ``-O2``, while the files that hold only test coroutines are
compiled at ``-O0`` (``dv/tb/top/tb_compile.sh``). The firmware tasks of
the testbench (register access, submission, polling, code loads and the
end-of-test checks) are the methods of one object, ``fw``, because Verilator
inlines a module task at every call: as module tasks, nested in the calls of
the tests, they made a test coroutine of 445,496 lines and 33 MB, and as
methods the coroutine is 48,526 lines. Each run prints its wall time when it ends. The summary
then lists every test with its result, wall time and simulated cycles, sums
the cover points over the runs that passed, and ends with ``N passed, M
failed``, where M counts failed tests and cover points never hit. The
old name ``test_top_wip`` runs the same target.

Tests named in ``TOPTB_KNOWN`` are known issues. They run and are reported
with the line ``test_top: known issue <name> failed``, and their failure
does not fail ``test_top``. A cover point that only a failed known issue
would hit is reported the same way. The variable is empty once every test
passes. A run that stops advancing simulated time is ended after
``TOPTB_TIMEOUT`` seconds (3,600 by default) and counts as failed.

The bus model self-test runs with ``make test_bfm``. You replay frames that
the model makes with::

   make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7

The model writes the frames into a folder of ``build/sim``, together with the
information symbols that each frame carried (``tx_info.hex``). The replay
runs on a build of ``tb_top`` of its own, compiled at ``-O2`` without line
coverage. Nearly all of its time goes into evaluating the design on one core,
so the frames are split into runs of ``SIM_RUN_FRAMES`` frames (by default
``FRAMES`` divided by ``SIM_JOBS`` and rounded up), which run as separate
simulations, ``SIM_JOBS`` at once (by default the core count).
Run k replays the frames from k x ``SIM_RUN_FRAMES`` on, with seed ``SEED`` +
k, and checks every frame as ``awgn_decode`` does. The split changes the bus timing
of a frame but not its decode, so you give ``SIM_RUN_FRAMES`` to repeat a
replay exactly on a machine with another core count.

The replay compares the output of every frame with the model (bit-exact) and
with the information sent. A frame counts as a frame error when it does not
end with OK or its output differs from the information sent. An OK with a
wrong word also counts as an undetected error. The same rules apply to the
model's status and output. ``dv/tb/top/sim_summary.py`` adds up the runs and
prints the three result lines::

   sim: N frames run, E bit-exact with the model
   sim: FER ... RTL (a of N), ... model (b of N), counting every frame not OK or not the word sent
   sim: undetected errors, OK with a word other than the one sent: u RTL, v model

A run that fails a check, stops without these lines or finds a frame folder
without ``tx_info.hex`` fails ``make sim``.

.. list-table:: Replay results
   :header-rows: 1
   :widths: 34 36 30

   * - command
     - result
     - wall time
   * - ``make sim TEST=awgn_decode CODE=g64_r56 EBN0=3.5 FRAMES=200 SEED=7``
     - 200 frames bit-exact with the model, FER 0.68 for the RTL and the
       model (136 of 200), no undetected error in either
     - 619 s on a clean build folder, 8 cores shared at a load average of
       10 to 13: 40 s for the frames, 176 s for the build and 403 s for
       8 runs of 25 frames at once, 1,397 s of CPU
   * - ``make sim FRAMES=20`` (the other variables at their defaults, as above)
     -
     - 290 s on the same machine: 18 s for the frames, 177 s for the build
       and 95 s for 7 runs of up to 3 frames
   * - ``make sim TEST=awgn_decode CODE=g256_r56 EBN0=3.75 FRAMES=200
       SEED=7 SIM_JOBS=4 TOPTB_TIMEOUT=10800``
     - 200 frames bit-exact with the model, FER 0.41 for the RTL and the
       model (82 of 200), no undetected error in either, 256 checks passed
     - 67 minutes on a loaded machine: 273 s for the build and runs of 59 to
       62 minutes, past the default ``TOPTB_TIMEOUT`` of 3,600 s, so the
       command raises it

Splitting a replay shortens only its wall time, as far as free cores allow.
Its runs use about as much CPU as one run, about 7 s per frame of the
default code, because the evaluation of the design takes about 85% of it
(``perf record`` of the replay build). A build with Verilator's
``--threads 4`` ran more than ten times slower on the shared machine.
Verilator's ``-O3``, alone or with a finer ``--output-split``, saved about
4% of CPU in runs side by side with the build of that time, which is within
the noise of the machine, so it is not used. The evaluation loop and the
sequential blocks of the testbench module share files with the test
coroutines, so ``dv/tb/top/tb_compile.sh`` compiles those files at ``-O1``
and keeps ``-O0`` for files that hold only test coroutines. The
assertion-control queries that every assertion makes on every clock
(``VerilatedContext::assertCtlGet`` and ``assertOnMask``) took 9.8% of a
``perf record`` of ``throughput``, and the script compiles the runtime
library that holds them at ``-O2`` rather than Verilator's ``-Os``. Run side
by side on two cores of the same machine, ``throughput`` took 43.5 s of CPU
on the present build against 48.9 s on the build before these changes, and
the ``-O2`` runtime library alone took 44.7 s against 45.1 s.

The plusargs are ``TEST``, ``SEED``, ``FRAMES`` (limit on the frames per
case), ``CASE`` (a case folder to replay), ``FIRST`` (the first frame of
``CASE`` to replay), ``CASES`` (the committed cases, ``dv/tests/cases`` by
default), ``WORK`` (the streams of ``make top_cases``), ``WATCHDOG`` (the
cycle limit of a run) and ``NO_STALLS``.

Tests
-----

The top-level tests run on two builds of ``tb_top``. ``make test_top`` runs
every test of the first table below on the release build (PIPES = 1).
``make test_top2`` compiles a second build with ``-GPIPES=2`` in
``build/top2`` and runs on it every test of both tables below but
``axi_err_stage_next``, the 30 of the first and the ten of the second, written for two pipelines
(``TOPTB2_TESTS`` in ``dv/mk/top.mk``). It uses the streams of
``make top_cases``, which fails when the model's schedule output holds no
two-core figure. Known issues of this build go in ``TOPTB2_KNOWN`` and are
reported as those of ``make test_top``, and its summary lines begin with
``test_top2``. CI runs 20 of the 40 on this build with ``make test_top2_ci``
and leaves the other 20 to ``make test_top2_long`` (section Continuous
integration). The build of CI collects no line coverage, because line
coverage more than doubled the run time of each test of this build (168 s
against 57 s of CPU for ``small_codes``), and ``make coverage_top2`` runs all
40 on a build with line coverage in ``build/top2_cov``.

Tests that depend on the depth of the job table take it from the build.
``commit_behind_full`` fills the table with as many jobs as it holds (4, or 8
at PIPES = 2), ``load_cpl_full`` submits that many and four more, and
``nbl_init`` checks ``CONFIG.JOBS`` against the depth of the build.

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
       auto-increment and read-back, ``BUILD``, all four bits of
       ``CODE_GEOM.P``, and ``CODE_DATA.EXPONENT`` bits 15:14, which a build
       with GF_PMAX below 8 stores as 63
     -
   * - ``awgn_decode``
     - one model frame on the default code at each of 3.0, 3.5 and 4.0 dB
       (more with ``FRAMES``), bit-exact status, iterations, symbols changed
       and output, the HARQ write-back of every other frame, and the
       interrupt line with ``INT_ENABLE`` clear and set. With ``CASE`` it
       replays the frames of ``make sim`` from frame ``FIRST`` on and also
       compares each output with the information sent
     - 6
   * - ``back_to_back``
     - three jobs behind one doorbell, with a read latency of 100 to 300
       cycles. The last LLR read of job k+1 must finish before the first
       output write of job k, so staging overlapped the decode
     - 8
   * - ``small_codes``
     - GF(16), GF(32) and GF(64) codes in all four slots at once, jobs
       interleaved across slots: one and two layers with Z = LANES, Z of 15,
       21 and 31, eight layers, 32 columns, ties from zero bit LLRs, early
       termination, a punctured column and shortening. The first and the
       last job of each case run (all of them with ``FRAMES``), which
       differ in ``max_iter``, puncturing or shortening
     - 2, 6, 7
   * - ``short_after_long``
     - a ten-iteration default-code decode followed at once by decodes of a
       one-layer GF(16) code and a GF(64) code with Z = 21, then a
       default-code frame that ends early and the one-layer code again.
       Every record and output matches the model
     -
   * - ``encode``
     - ENCODE jobs against the model, with and without ``punct_cols`` and
       ``short_syms``, then each codeword as written by the block turned into
       noise-free LLRs and decoded with the same fields
     - 9
   * - ``dec_enc_dec``
     - DECODE, ENCODE, DECODE, ENCODE, DECODE behind one doorbell, the
       first decode with ten iterations and the others ending early. Records
       keep job order, the first encode writes its codeword during the first
       decode, and the second decode stages during the first decode
     - 8
   * - ``harq``
     - pairs of attempts on one HARQ buffer submitted back to back, the second
       with ``combine`` set. The second decodes from the combined LLRs and
       leaves them in the buffer
     - 14
   * - ``commit_behind_full``
     - default-code jobs fill the job table and two jobs on slot 2
       wait in the ring. A commit of a GF(32) code into slot 2 reads BUSY,
       then BAD_CODE with SLOT_IN_USE, the slot keeps its geometry and the
       two jobs decode with the old code. The jobs end OK after two
       iterations, which a decode with the GF(32) code could not match.
       The same commit then succeeds and a job decodes with the new code
     - 1
   * - ``commit_after_leave``
     - with ``CTRL.ENABLE`` at 0, one ENCODE on slot 0 and ``CONFIG.JOBS``
       DECODEs on slot 1 (12 iterations, ``et`` 0) wait in the ring, and a
       valid table is committed into slot 0 before fetching is enabled. The
       ENCODE writes its record and leaves the job table before the last
       DECODE is fetched, and the commit must still end BAD_CODE with
       SLOT_IN_USE (``LOAD_STATUS`` 0x00000013). Slot 0 keeps its geometry,
       and a later ENCODE on it matches the model on the old code
     -
   * - ``axi_err_llr``
     - SLVERR at beat 300 of the LLR fetch of job 1 while job 0 decodes
       ten iterations, and DECERR at beat 2 of job 3, with jobs queued. The
       error must arrive before job 0 writes its output. Both jobs end
       AXI_ERR without an output write, the others complete as the model
       says
     - 3
   * - ``axi_err_stage_next``
     - twelve rounds on two one-layer codes with fixed tables (GF(64) with
       Z = 9 in slot 0, GF(32) with Z = 10 in slot 1). In each, a combining
       DECODE on slot 0 fails on beat 1, 5, 9 or 13 of its LLR read or of its
       HARQ read, or on the write-back burst that holds beat 0, 5, 9 or 13,
       and a DECODE on slot 1 follows. The failed job ends AXI_ERR, the next
       job matches the model, and no assertion of the design fires
     -
   * - ``axi_err_out``
     - SLVERR on an output write response and DECERR on a HARQ write-back
       response. The failed jobs end AXI_ERR and the next jobs complete
     - 3
   * - ``axi_err_aw``
     - errors while write bursts are open, with every AW taken at once, W
       beats taken slowly and late responses: on the first HARQ burst, late
       in an LLR fetch with the HARQ write-back running, and on the first
       output burst. At least one error must be answered while a write
       burst waits for W beats, and the checker verifies that every
       accepted AW receives all its W beats
     - 3
   * - ``axi_err_wstrb``
     - three failing jobs, each followed by a job that must match the model:
       SLVERR on the B of the output burst at byte 256 of a default-code
       decode, DECERR on the B of the HARQ write-back burst at byte 256, and
       SLVERR on an LLR read 100 bytes before the end while the HARQ
       write-back trails it. AR and AW are taken at once and W beats 5% of
       the time. The memory holds WREADY low from the AR of the failing read,
       or from the last beat of the failing write, until 4 cycles after the
       error is taken, and it answers reads 100 to 120 cycles after AR and
       writes 100 to 140 cycles after the last beat. In that time every write
       client fills the two-beat W queue and claims the burst behind it, so
       at least one beat of the failed job follows the two in the W queue
       and must carry WSTRB = 0. Without
       the hold, the HARQ write-back, which makes one beat in 16 cycles at
       about the rate of W, could have all of its one claimed burst in the W
       queue at the error, and seeds 1, 5 and 11 then saw no clear beat.
       In each case a write burst of the failed job must wait for W beats
       when the error is taken, and at least one of its beats after the
       error must have WSTRB clear. After the error at most two beats of the
       failed job may set a strobe (the beat on the W channel and one behind
       it), and the failed job issues no AR or AW more than 16 cycles after
       it. The interface chapter (section Errors) now gives 2 strobed beats
       and cycle 3 as the bounds, so the test holds the block to the first
       exactly and to the second with room. Every
       burst gets all its beats, and the memory, compared with a snapshot
       taken before the doorbell, is unchanged outside the output and HARQ
       buffers of the two jobs and their two completion records. No byte
       outside those has its strobe set. The test was run at seeds 1 to 20
       and passed at each
     - 3
   * - ``read_limit``
     - the six HARQ pairs of ``harq`` behind one doorbell, with a read
       latency of 200 to 400 cycles and AR and R without stalls, so that the
       combined decodes read the LLR and HARQ streams while descriptors are
       fetched. The reads outstanding must reach 8 (``reads_at_limit``) and
       never exceed it, and every record, output and HARQ buffer matches the
       model
     -
   * - ``fetch_err``
     - one-shot SLVERR on the fetch of descriptor 3 and DECERR on
       descriptor 5. Each time ``ERR_STATUS.FETCH``,
       ``ERR_POSITION.SQ_INDEX``, ``INT_STATUS.ERROR`` and ``STATUS.HALTED``
       are set, ``SQ_HEAD`` stays on the descriptor and no later job
       completes. After the clear the descriptor is fetched again, and all
       six jobs complete in order
     -
   * - ``reset_mid``
     - reset of the block and both bus models together while job 0 decodes
       and job 1 stages, with reads and writes open where the traffic allows
       (the log names the open transfers). Open transfers are discarded, a read presented in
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
   * - ``gf256_refused``
     - the model's GF(256) reference code ``g256_r56`` on a build whose
       GF_PMAX is below 8. Its load with ``nbl_load_code(slot=2, gf=256,
       z=63, rows=4, cols=24)`` into an empty slot ends BAD_CODE with reason
       FIELD and sets ``INT_STATUS.LOAD``, ``SLOT_GEOM[2]`` stays 0, and a
       DECODE and an ENCODE on slot 2 end BAD_CODE without moving data. The
       same table committed over the GF(64) code of slot 1 is refused with
       FIELD, and the slot keeps its code and decodes with it. A good GF(16)
       table with p of 12 to 15 is refused with FIELD on both slots, and jobs
       after it end BAD_CODE on slot 2 and decode with the GF(64) code on
       slot 1. The g256_r56 words committed at p = GF_PMAX are refused with
       RANGE at the first entry whose exponent, with bit 14 or 15 stored as
       63, is q - 1 or above. ``CODE_DATA`` must read the first eight
       entries back under the same rule, and slot 1 still decodes
     -
   * - ``layer_hazard``
     - every job of the one-layer codes with Z = LANES (GF(16) with dc = 4
       and GF(64) with dc = 12) and of the two-layer GF(32) and GF(64) codes,
       with the tie and early-termination cases of the same codes. Each code
       runs alone first, with its jobs back to back, and then all four are
       interleaved. A layer of these codes reads variables that the previous
       layer is still writing, so under the interlock rule its phase 1 waits
       at every layer boundary
     - 2
   * - ``degree_one_rows``
     - the three codes of the model with a block row of degree 1 (the
       second row, the first row, and the one row of a 1 x 2 code whose
       information column is in no check) committed into slots 0 to 2
       through the registers, and the one-layer GF(64) code with dc = 12
       into slot 3. Every commit must read OK. The jobs of each code (five
       decodes with ``max_iter`` 4, ending OK or MAX_ITER, and one encode)
       run behind one doorbell, with two decodes of slot 3 queued behind
       those of the one-row code, and then the first decode of every slot
       runs in a random order. Every record, output and codeword matches
       the model
     -
   * - ``early_stop_next``
     - 32 jobs, 24 of them with ``et`` set and ending OK after 1 to 13
       iterations, on the default code, the one-layer GF(64) code and the
       GF(64) code with Z = 21, each followed at once by a job on another
       slot and at the end by jobs on the same code. The memory has no
       stalls, and at least one early stop must find the next job's LLRs
       read before its own output is written
     - 7
   * - ``init_lengths``
     - codes of 1,512, 1,504, 279 and 32 symbols alternating behind one
       doorbell without AXI stalls, so that every APP init follows a decode
       of another length and often another field at once, with puncturing,
       shortening, ties and an early stop among the jobs
     -
   * - ``mixed_fields``
     - GF(16) and GF(32) jobs between GF(64) jobs, the field changing at
       every job and the default code at every other job. Slots 1 to 3 are
       reloaded between two rounds, which cover Z of 15, 31, 21, 47, 32
       and 8
     -
   * - ``handover_bubble``
     - with write responses 3,000 to 4,000 cycles late, a decode finishes
       while the job before it is still in retirement, and then a decode
       that fails at beat 2 of its LLR fetch, or an encode, passes before
       the next decode. The finished decode must still write its own output
     -
   * - ``bubble_field_change``
     - GF(64), GF(32) and GF(16) decodes in turn, two of every six failing
       at beat 2 of their LLR fetch, first with write responses 3,000 to
       4,000 cycles late and then with W beats taken 5% of the time. A
       failed job must pass execute while an output runs, and a decode of
       another field must be accepted while an output runs. Every output
       and record matches the model
     - 36, 38
   * - ``init_slow_output``
     - default-code decodes whose output write beats are taken 5% of the
       time, each followed by a job with a punctured block column, a
       shortened GF(32) job or a small GF(16) job, so that the next init
       runs while the output still reads the APP
     -
   * - ``throughput``
     - three default-code jobs, 10 iterations, no early termination and no
       AXI stalls. The cycles between the second and the third completion
       are the steady-state cycles per codeword, printed and compared with
       the requirement of 32,000 and with the model's prediction
     - 10

The tests written for two pipelines run only in ``make test_top2``, and each
fails on a build with PIPES = 1.

.. list-table::
   :header-rows: 1
   :widths: 16 60 12

   * - test
     - what it checks
     - review row
   * - ``throughput2``
     - six default-code jobs (more with ``FRAMES``, always an even number)
       behind one doorbell, 10 iterations, no early termination, no AXI
       stalls and no AXI4-Lite delays. The cycles from the record of job 1 to
       the record of the last job, divided by the number of jobs after job 1,
       are the steady-state cycles per codeword. They are printed and must be at most
       16,000 and within 2 % of the model's two-core prediction, which leaves
       out the handshakes around each decode and the two register stages
     - 62
   * - ``et_alternate``
     - eight default-code jobs behind one doorbell, hard and easy in turn. A
       hard frame runs 10 iterations in the model and an easy one ends OK
       after at most 3 with early termination. When an easy job must finish
       before the hard job ahead of it, because its latest finish comes before
       the hard job could end at 2,880 cycles an iteration, its output must be
       written before the output of the hard job starts. No core may hold a
       finished job while a staged decode waits (see below)
     - 53, 56
   * - ``dec_enc_dec_dec``
     - DECODE, ENCODE, DECODE, DECODE behind one doorbell on the default
       code, the first two decodes with 10 iterations and the last one ending
       early. The encode writes its codeword before the first decode starts
       its output, the second decode stages before that output and the third
       before the output of the second. The second output starts less than
       773 cycles plus 2,880 cycles an iteration after the first, so the second
       decode ran beside the first and not behind it on one core. No core
       holds a finished job while a staged decode waits
     -
   * - ``fields_cpl_full``
     - twelve jobs of a GF(64) code with Z = 21, a GF(16) code with Z = 15
       and a GF(32) code with Z = 31 in turn, behind one doorbell, with a
       completion ring of four entries. Once three records fill the ring, the
       next eight jobs, a full job table, must still decode and write their
       outputs while ``CQ_TAIL`` stays at 3. A one-shot SLVERR on ring entry
       1, the record of the sixth job, sets ``ERR_STATUS.COMPLETION``,
       ``ERR_POSITION.CQ_INDEX`` = 1 and ``STATUS.HALTED``, and no record is
       written for 2,000 cycles. After the clear the record is written again
       and all twelve jobs complete in order, every output and record as the
       model says
     - 52
   * - ``dispatch_beside_output``
     - five rounds of early-stopping default-code jobs, one job submitted in
       each, no AXI stalls. WREADY is held low, so the output of the job
       before stops once it has started and holds its core. The next job is
       given the time to stage and decode, and the held output must still
       lack its last write response. WREADY is then released until that
       response arrives and held low again, so the next output stops after a
       few beats and the cores take turns. Each next output must start less
       than 773 cycles after the held output is written, so each job decoded
       on the empty core, and the cover point ``dispatch_beside_output`` must
       count at least 4 in this run
     - 54
   * - ``axi_err_out_cores``
     - two rounds, each with a default-code decode on each core (the second
       staged during the first) and two decodes of a one-layer GF(16) code
       with Z = 8 behind them. In the first round both decodes run ten
       iterations and the output write of job 0 on core 0 takes SLVERR. In
       the second the decode on core 1 stops early and its output write
       takes DECERR. The failed output
       starts while the other core still decodes, both small decodes write
       their outputs on the core of the failed job before the other core's
       output starts, and the failed job issues no output AW more than 16
       cycles after its error response
     - 56, 61
   * - ``stage_err_busy``
     - two ten-iteration default-code decodes fill both cores. Job 2 then
       takes SLVERR at LLR beat 300 and job 3, a combining decode, DECERR at
       HARQ beat 100, and two GF(64) decodes with Z = 21 follow. Both errors
       are taken before either core starts an output, the failed jobs end
       AXI_ERR without an output write, and job 4 stages before either core
       finishes, so the failed jobs took no core. That a failed job takes no
       core is seen at the ports only through these signs (no output write,
       the next job staged at once, records in order). No top-level test reads
       ``PIPES`` in the one-pipeline build, which ``make test_host`` checks
     - 57
   * - ``reset_busy``
     - reset of the block and both bus models together while four
       ten-iteration default-code decodes with HARQ write-back run, jobs 0
       and 1 on the two cores and job 2 staging, with transfers open (reads
       and writes where the traffic allows). Open transfers are discarded,
       a read of ``PIPES`` presented in the first cycle after reset returns 2,
       a write right after reset takes effect, ``CONFIG.JOBS`` reads 8, and
       ``STATUS``, ``CQ_TAIL``, ``SQ_HEAD``, ``LOAD_STATUS`` and ``SLOT_GEOM``
       read their reset values. An early-stopping decode and a GF(32) decode
       then run one on each core, and no job from before the reset writes
       its output
     -
   * - ``commit_core1``
     - ten-iteration default-code decodes on slots 0 and 2, the second
       staged during the first and so on core 1. Once job 0 has completed
       and ``STATUS.JOBS`` reads 1, core 0 is idle, and a commit of a GF(32)
       code into slot 2 is refused with BAD_CODE and SLOT_IN_USE while job 1
       still decodes. Slot 2 keeps its code. After job 1 completes the same
       commit succeeds, and two ten-iteration decodes of the new code follow
       behind one doorbell. The second must stage before the first output
       starts, and its output must start sooner after the first output than
       its iterations take at the fewest cycles an iteration of the code can
       take, every circulant passing the lanes at one vector every four
       cycles (384 cycles for this code). Both decodes therefore ran at once,
       one on each core, and both outputs and records match the model
     -
   * - ``commit_unused``
     - two ten-iteration default-code decodes on slot 0 take both cores and
       a GF(64) decode with Z = 21 on slot 1 stages behind them. A commit of
       a GF(32) code into slot 3, which no queued job uses, succeeds before
       either core writes its output, and ``SLOT_GEOM[3]`` reads the new
       geometry. Two decodes of the new code then queue behind the running
       ones, and two more start from empty cores
     - 60

``et_alternate`` and ``dec_enc_dec_dec`` check from the bus that no core
holds a finished job while a staged decode waits. A core counts as free for a
decode once at most one older decode has not started its output. The output
of each decode must then start within its init (773 cycles), its iterations
at the model's one-core cycles per iteration and 2,000 cycles for bus stalls
and handshakes, counted from the later of its staging and the free core.
``commit_core1`` and ``dec_enc_dec_dec`` show from the bus that two decodes
ran at once. A decode whose output starts sooner after the output of the
decode ahead of it than its own iterations take at the lane rate cannot have
waited for the core of that decode.

Tests of the GF(256) build
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test_top256`` compiles the GF(256) build (LANES = 8, NM = 24,
GF_PMAX = 8, PIPES = 1) with ``+define+NBL_GF_PMAX=8 -GNM=24 -GPMAX=8`` in
``build/top256``, with line coverage as ``make test_top``, and runs the
tests of the table below and ``regs``. Every case that these tests read is
one of the ``nm24_`` cases that the model writes for this build, and
``nbl_init`` checks that ``CONFIG`` reads NM 24 and GF_PMAX 8. ``make
top256_cases`` writes the loopback streams of ``gf256_codes`` and
``gf128_codes``. ``make top256_predicted`` runs ``python -m nblmodel
schedule --pipes 1`` for ``g256_r56`` and ``g64_r56`` at the depths (P1, P2
and basis latency) of this build, which ``TOPTB256_DEPTHS_G256`` and
``TOPTB256_DEPTHS_G64`` give as the schedule options from the design chapter
(P1 21, P2 24, basis 60 at GF(256) and 42 at GF(64)). Without them there is
no prediction, and ``throughput256`` fails its comparison with the model. Known issues of this build go in
``TOPTB256_KNOWN``, and its summary lines begin with ``test_top256``.

CI runs the short tests of this build through ``make test_top256_ci``
(``TOPTB256_CI_TESTS``), which ``make test`` includes. The long tests
(``TOPTB256_LONG_TESTS``) run only in ``make test_top256``, outside CI,
because they decode the 1,512-symbol reference codes at 10 iterations, or
many jobs, on the widest build, whose simulation is the slowest of the
suite, and CI aims at half an hour on 8 cores. ``axi_err_llr256`` is the one
test in CI that decodes ``g256_r56``, because its error must fall in the
middle of a long LLR fetch while another job decodes.

.. list-table::
   :header-rows: 1
   :widths: 16 60 12

   * - test
     - what it checks
     - review row
   * - ``fields256`` (CI)
     - ``small_codes`` on this build: small GF(16), GF(32), GF(64), GF(128)
       and GF(256) codes four slots at a time, jobs interleaved across
       slots. GF(16) runs with NM_eff = 16, its vectors stored whole
     -
   * - ``punct256`` (CI)
     - every job of a GF(256) case with one fully punctured block column on
       random codewords, so every punctured vector starts with all 256
       symbols tied. At least one decode must match the model from such
       ties
     -
   * - ``short256`` (CI)
     - every job of a GF(256) case with 40 shortened symbols, alone and with
       a punctured column
     -
   * - ``axi_err_llr256`` (CI)
     - ``axi_err_llr`` on ``g256_r56``: SLVERR at beat 300 of the LLR fetch
       of job 1 while job 0 decodes ten iterations, DECERR at beat 2 of job
       3, with jobs queued
     - 3
   * - ``gf256_codes``
     - every job of ``nm24_g256_r56``: decodes at 10 iterations, with early
       termination and with 40 shortened symbols, every other one with HARQ
       write-back, and two encodes (one punctured and shortened) against the
       model, whose codewords as the block wrote them are then decoded in
       loopback
     -
   * - ``gf128_codes``
     - the same on the GF(128) code ``g128_r56`` (``nm24_g128_r56``)
     -
   * - ``throughput256``
     - ``throughput`` on ``g256_r56``: three jobs at 10 iterations without
       early termination or AXI stalls, the case's two such frames taken in
       turn. The steady-state cycles per codeword must be at most 32,000 and
       within 2 % of the model's prediction
     -
   * - ``throughput256_g64``
     - ``throughput`` on the default code ``g64_r56`` at NM = 24, at most
       32,000 cycles per codeword
     -
   * - ``rank256`` (CI)
     - every job of ``nm24_rank_g256_z8_r1``, whose strong high bits and
       weak low bits give check rows of rank 3 to 7 in every job
     -
   * - ``harq256`` (CI)
     - ``harq`` on the three attempt pairs of ``nm24_harq_g256_z21``, the
       second of each combining the write-back of the first
     -
   * - ``mixed256``
     - two rounds of eight jobs behind one doorbell, four codes of different
       fields in the four slots taken in turn, so that every job changes the
       field: the one-layer codes with Z = 8 of GF(256), GF(16), GF(128) and
       GF(64), then GF(256) and GF(128) codes with Z = 21, GF(32) with Z = 31
       and GF(16) with Z = 15
     -
   * - ``reset_mid256``
     - ``reset_mid`` while a ``g256_r56`` decode runs and the next stages
     -

The rank of a check row is not seen at the ports, and the model does not
report it. ``rank256`` runs GF(256) jobs only, so the design's own
``rank_below_p`` count in that run (``nbl_basis``) shows a GF(256) row of
rank below 8, and its summary requires at least one such hit in that run.

Replays of ``make sim`` pick the build from the field of ``CODE`` in the
model's code table. A GF(128) or GF(256) code replays on a build of the
GF(256) configuration of its own (``build/top256/obj_sim``) with frames
that the model writes for NM = 24, for example::

   make sim TEST=awgn_decode CODE=g256_r56 EBN0=3.0 FRAMES=200 SEED=7

Every other code replays on the default build as before.

The accuracy runs of the GF(256) build go outside CI as well, each with
5,000 frames per point on at most four processes. Each compares the fixed
point as specified with floating-point Min-max and passes when the fixed
point reaches FER 1e-2 within 0.3 dB of floating point, each Eb/N0 at
FER 1e-2 interpolated between two points that bracket it. The reference
model chapter (section Accuracy) gives the points and the results.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - command
   * - GF(256) reference code
     - ``make accuracy ACC_CODE=g256_r56``
   * - GF(128) code of the same shape
     - ``make accuracy ACC_CODE=g128_r56``
   * - GF(256) reference code, first block column punctured
     - ``make accuracy ACC_CODE=g256_r56 ACC_OPTIONS="--punct 1"``

Tests of the majority-logic mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below are planned and not yet written, and neither are their make
targets. They follow the interface chapter (sections "Cyclic codes" and
"Requests that meet") and the design chapter (section "Majority-logic
build"), and every expected value comes from the model. The review rows are
those of the design review chapter.

The engine testbench ``tb_mlgd`` (``make test_mlgd``) runs ``nbl_mlgd``
alone at GF_PMAX 6 and 8 against the model, with a model of the slot port
and of the staging words.

.. list-table::
   :header-rows: 1
   :widths: 16 60 12

   * - case
     - what it checks
     - review row
   * - every reference code
     - the length-15, 31 and 63 codes at both builds and the (255, 175) code
       at GF_PMAX 8, decisions, lists, iterations and status after every job
       equal to the model
     - 113
   * - rho = 12
     - a code of length 63 with rho = 12, so F = 1 and 12 edges a cycle
     - 113
   * - saturation
     - a case that drives a deficit to the top of its width, and one in which
       the decision of a symbol changes, both equal to the model
     - 112
   * - pass bound
     - every syndrome pass and vote pass of every case lasts at most
       ceil(n / F) + 8 cycles from its first read to its last write
     - 113, 127
   * - zeros
     - the all-zero codeword, decisions that are 0, and checks whose sum is 0
       or alpha^0 in every field, so the zero code meets the product, the
       vote, the log and the flag
     - 117
   * - shortened symbols
     - shortened decodes with noise that makes checks vote against the
       shortened symbols, their decisions 0 through every pass
     - 118
   * - last lanes
     - the engine started from random array contents after reset, so that
       the lanes past n - 1 of the length-15, 31 and 63 codes read data that
       no job wrote
     - 119
   * - steps
     - a GF(16) code of length 15 with s = 7 at F = 4, where the advance F x s
       wraps modulo q - 1, and steps that wrap at F = 2 and 3
     - 125
   * - short code
     - n = 17, rho = 16 and s = 0 at GF_PMAX 6 and 8, where the tap load
       ends after the init
     - 126
   * - late handshakes
     - ``done_ready`` held low for a random number of cycles while ``wake``
       is low, tap grants withheld at random, output reads with gaps, and
       exactly one done response and one response per read in every job
     - 116, 120

The top-level tests of the mode run on CFG_ML (``make test_top_ml``) with
the random latency, backpressure and error injection of the AXI4 memory
model in every test, and two run on CFG_GF256_ML (``make test_top256_ml``).

.. list-table::
   :header-rows: 1
   :widths: 16 60 12

   * - test
     - what it checks
     - review row
   * - ``ml_codes``
     - decode and encode of every reference code that CFG_ML takes (lengths
       15, 31 and 63), the codewords that the block wrote decoded in
       loopback and checked by galois against H
     - 111
   * - ``ml_short``
     - shortened decodes and encodes of those codes, with short_syms = k - 1
       (one information symbol) accepted and short_syms = k refused with
       BAD_CODE, and the buffer sizes of section "Memory buffers" checked by
       the guard bytes
     - 115
   * - ``ml_enc_seq``
     - encodes of one cyclic code back to back on one slot, then of codes
       with decreasing n - k, with QC encodes between some of them, every
       codeword checked by galois against H
     - 114
   * - ``ml_enc_port``
     - cyclic decodes that start while QC and cyclic encodes read the
       encoder port, every codeword and output equal to the model
     - 120
   * - ``ml_harq``
     - HARQ combining on a cyclic slot, the second attempt of each pair
       combining the write-back of the first
     - 115
   * - ``ml_mixed``
     - QC and cyclic jobs interleaved behind one doorbell, both engines
       decoding at once, completions in job order with one record each. It
       includes a QC and a cyclic decode that finish in the same cycle (cover
       point ``ml_finish_with_core``), and the orders Q, Q, C and Q, C, Q,
       in which the cyclic decode starts after the second QC decode and at
       once
     - 116, 129
   * - ``ml_first``
     - a cyclic decode and a commit as the first actions after reset, and
       again after an idle gap long enough for every gate to close
     - 109
   * - ``ml_back_to_back``
     - a cyclic decode dispatched in the cycle in which the previous one
       leaves ``nbl_mlgd``
     - 109
   * - ``ml_refused``
     - every refusal of a cyclic table that CFG_ML can meet, each followed
       by jobs that show the slot kept its old code, then reason CYCLIC on
       the default build and an access to ``CODE_STEP`` answered with
       SLVERR there. rho + (n - k) above 96 cannot occur at n of 63 or less,
       so that case runs on CFG_GF256_ML. The refusals include a tap and
       a coefficient written with an exponent of 64 (reason RANGE)
     - 110, 124
   * - ``ml_shadow_meet``
     - a read of ``CODE_DATA`` issued while the write before it waits for the
       shadow table, and writes to ``CODE_STEP`` and ``CODE_GEOM`` while a
       cyclic commit waits for its fetch point, refused with SLVERR and the
       commit unchanged
     - 122
   * - ``ml_punct``
     - a DECODE and an ENCODE with ``punct_cols`` = 1 on a cyclic slot, both
       BAD_CODE, with the jobs around them unaffected
     - 115
   * - ``ml_axi_err_llr``
     - SLVERR in the middle of the LLR fetch of a cyclic decode while other
       jobs are queued
     -
   * - ``ml_reset_mid``
     - a reset in the middle of a cyclic decode, once with the core busy and
       once with it gated, then an access in the first cycle after the
       reset ends and new jobs that complete. The block has one clock
       domain, so this is the reset of each domain alone
     -
   * - ``ml255_codes`` (CFG_GF256_ML)
     - the (255, 175) code decoded and encoded against the model, and the
       table with rho = 16 and k = 170 refused with reason ENTRIES, the slot
       keeping its old code
     - 110, 111
   * - ``ml255_throughput`` (CFG_GF256_ML)
     - cycles per codeword of the (255, 175) code at 10 iterations without
       early termination or AXI stalls, staging overlapped, at most 5,890
     -

The assertions of section "Assertions" of the design chapter run in every
one of these tests. ``make synth SYN_TOP=nbl_enc`` at GF_PMAX 8 is the run
of review row 111 for the stage of the LFSR. These runs cover the other
rows:

.. list-table::
   :header-rows: 1
   :widths: 30 46 12

   * - run
     - what it checks
     - review row
   * - ``make power`` on CFG_ML
     - the idle block with every gate closed as a share of the power of the
       Min-max mode, then energy per information bit of both modes with
       leakage, against a tenth
     - 121
   * - ``make synth SYN_TOP=nbl_mlgd`` on CFG_ML
     - flop bits against the count of about 4,600, area against 8,000 um2
     - 123
   * - ``make lint`` and ``make elab`` of both builds
     - no UNOPTFLAT or combinational loop in ``nbl_clock_gate``, and one
       latch there, waived with its reason
     - 128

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
   * - a cycle watchdog ends a run with no completion progress for 100,000
       cycles
     - ``tb_top``

The design's own assertions are compiled in, so a failing one ends the run.

Cover points
------------

Every run prints its cover points as lines ``cover: <name> <count>``, and
``make test_top`` sums them over the runs that passed. It fails when a cover
point of the following table is never hit. The corner cases of the
requirements are ``punctured_decodes`` (a fully punctured block column),
``tied_decodes`` and the five rows from ``rank_below_p`` to
``llr_error_mid_fetch``. Those five and the eight rows after them are ``cover
property`` statements in the assertion sections of the modules named in the
table, and the testbench prints their counts. The six rows from
``app_write_at_phase2_read`` show that the tests reach the cases of the
shared lane's rules on the one-port RAMs, the drain and the end of the init,
and the last two the cases of the output's field, whose assertions are named
in the design review. A ``cover property`` counts only in a build
with ``--coverage-user``, which every top-level build has, so a build
without it reports 0 and fails the run. The runs also print the peak
number of outstanding reads and the write beats sent ahead of their
address, which no test is required to reach. A read is outstanding from the
clock edge at which its AR is taken to the edge at which its last R beat is
taken, and the peak and ``reads_at_limit`` count the reads outstanding
between two edges. The summary gives the peak over the runs that passed
and over all runs.

.. list-table::
   :header-rows: 1

   * - cover point
     - meaning
     - test
   * - ``multiple_reads_open``
     - a read burst issued while another is outstanding (the limit is 8)
     - ``back_to_back``, ``harq``
   * - ``reads_at_limit``
     - the reads outstanding reaching 8, counted at the AXI4 ports by
       ``nbl_axi_checker`` and printed by ``read_limit``, which fails when
       it is 0
     - ``read_limit``
   * - ``zero_strobe_beats``
     - a write beat with WSTRB clear. ``axi_err_aw`` prints its count and
       writes none at the seed of the suites
     - ``axi_err_wstrb``
   * - ``interleaved_read_beats``
     - a read beat of one ID inside a burst of another
     - every test with stalls
   * - ``read_slverr``, ``read_decerr``
     - SLVERR and DECERR on data reads
     - ``axi_err_llr``, ``axi_err_aw``
   * - ``write_slverr``, ``write_decerr``
     - SLVERR and DECERR on data write responses
     - ``axi_err_out``, ``axi_err_aw``
   * - ``fetch_slverr``, ``fetch_decerr``
     - SLVERR and DECERR on descriptor fetches
     - ``fetch_err``
   * - ``completion_slverr``, ``completion_decerr``
     - SLVERR and DECERR on completion writes
     - ``cpl_err``
   * - ``error_with_writes_open``
     - an error response while a write burst still waits for W beats
     - ``axi_err_aw``
   * - ``load_busy_reads``
     - ``LOAD_STATUS`` read BUSY while jobs are fetched
     - ``commit_behind_full``, ``load_cpl_full``
   * - ``completion_ring_full``, ``completion_ring_wraps``
     - the completion ring full, and wrapping to index 0
     - ``load_cpl_full``
   * - ``job_table_full``
     - ``STATUS.JOBS`` read as the depth of the job table (4, or 8 at
       PIPES = 2)
     - ``commit_behind_full``, ``load_cpl_full``
   * - ``four_slots_in_flight``
     - jobs on all four slots in the block at once
     - ``small_codes``
   * - ``punctured_decodes``, ``shortened_decodes``
     - a decode with a punctured block column, and one with shortening,
       that matched the model
     - ``small_codes``, ``encode``
   * - ``tied_decodes``
     - a decode with a symbol whose bit LLRs are all 0, so all q symbols
       tie, that matched the model
     - ``small_codes``
   * - ``lanes_wide_decodes``, ``eight_layer_decodes``
     - a decode with Z = LANES, and one with eight layers, that matched the
       model
     - ``small_codes``
   * - ``rank_below_p``
     - a check row whose most reliable messages span fewer than p
       dimensions, so the minimum basis ends with a rank below the field's
       p (``nbl_basis``, summed over the lanes)
     - ``small_codes``
   * - ``wrap_z63``
     - a window of Z = 63 across eight banks whose shifted run wraps at the
       end of the circulant (``nbl_code_walk``)
     - ``throughput``, ``awgn_decode``, ``back_to_back``
   * - ``column_in_consecutive_layers``
     - a block column found in two consecutive layers while the layer
       orders of a slot are derived (``nbl_code``)
     - every test that loads a code
   * - ``reload_with_jobs_queued``
     - a code commit that switches a slot while jobs on other slots are in
       the job table (``nbl_host_slots``)
     - ``load_cpl_full``
   * - ``llr_error_mid_fetch``
     - an error that ends an LLR fetch after its first beat while another
       job decodes (``nbl_top``)
     - ``axi_err_llr``
   * - ``app_write_at_phase2_read``
     - an APP write of a phase-2 vector in the cycle in which a later
       phase-2 vector reads the check-state and edge RAMs (``nbl_ctrl_issue``)
     - every test that decodes the default code, ``throughput`` and
       ``back_to_back`` among them
   * - ``one_port_write_between_reads``
     - a check-state or edge write between reads of those RAMs in the
       cycles before and after it (``nbl_ctrl_issue``)
     - every test that decodes the default code
   * - ``output_read_held_by_init``
     - an output read of ``nbl_out`` held back a cycle by an init write on
       the channel-decision RAM (``nbl_core``)
     - ``init_slow_output``, ``back_to_back``, ``init_lengths``
   * - ``init_after_max_iter_drain``
     - a job accepted after a decode that ran to max_iter and whose drain
       waited for its write path (``nbl_ctrl``)
     - ``short_after_long``, ``back_to_back``, ``init_lengths``
   * - ``decode_read_after_init``
     - a decode read of the APP within 8 cycles of the last init write
       (``nbl_core``)
     - every test that decodes
   * - ``phase1_held_by_check_nodes``
     - a phase-1 group start held only because the check nodes hold two
       unclaimed rows (``nbl_ctrl_issue``)
     - ``small_codes``, ``init_lengths``, ``short_after_long``
   * - ``bubble_during_output``
     - a failed job or an encode that passes execute while ``nbl_out``
       takes or runs the output of an earlier decode (``nbl_host_jobs``)
     - ``bubble_field_change``, ``handover_bubble``, ``axi_err_llr``,
       ``dec_enc_dec``, ``bad_code``
   * - ``field_change_during_output``
     - a decode accepted by the core while ``nbl_out`` runs an output of
       another field (``nbl_top``)
     - ``bubble_field_change``, ``mixed_fields``, ``init_slow_output`` and
       most tests that change the field
   * - ``dispatch_beside_output``
     - a decode given to an empty core while ``nbl_out`` reads the output
       rows of the other core (``nbl_host_jobs``), printed by the
       two-pipeline build only
     - ``dispatch_beside_output``, at least 4 times in its own run
   * - ``gf16_decode_jobs``, ``gf32_decode_jobs``, ``gf64_decode_jobs``
     - a decode job of each field taken by the channel-vector stage
       (``nbl_symllr``), one ``cover property`` per field of the build
     - ``mixed_fields``, ``small_codes``

The cover points of the decode core (``rank_below_p``, ``wrap_z63``,
``column_in_consecutive_layers``, the five from ``app_write_at_phase2_read``
to ``decode_read_after_init``, and ``phase1_held_by_check_nodes``) are
counted by each core, and ``tb_top`` prints their sum over the cores of the
build. ``make test_top2`` sums the points over its own runs that passed and
checks them against its own list, ``EXPECTED_COVER_PIPES2`` in
``dv/tb/top/top_summary.py`` (run with ``--pipes 2``). That list holds every
point of the table above and ``dispatch_beside_output``, with the tests of
the suite and those written for two pipelines that are expected to hit them.
``COVER_MINIMUM_PIPES2`` in the same script sets the fewest hits of a point
in the run of one test: at least 4 of ``dispatch_beside_output`` in the test
of that name, which the test also checks itself. At seeds 3 and 5 that run
counts 5. When you run a subset of the tests, a point none of whose tests is
in the subset is printed as not checked and does not fail the summary. ``make
test_top2_ci`` runs its summary with ``--all-cover``, so there such a point
fails, and every point of the list must be hit by the 19 tests of CI alone.
The summary of ``make test_top2`` also fails when ``throughput2`` passes
without printing its figure.

The GF(256) build prints four more kinds of cover point, counted by the
scoreboard over jobs that matched the model, and its summary checks them and
the points below against ``EXPECTED_COVER_GF256`` (run with ``--build
gf256``). The corner cases of the GF(256) build are also ``cover property``
statements in the design (``stored_below_nm``, ``rank_below_8``,
``tied_all_256`` and the decode jobs of each field), so that they count the
cases where the logic sees them, whether or not the job matched the model.
Every build prints ``stored_below_nm``, ``rank_below_8`` and
``tied_all_256``, but only the GF(256) list requires them, because they
cannot be reached at NM 16 and GF_PMAX 6. Likewise each build prints the
decode jobs of its own fields only, so GF(128) and GF(256) are required on
the GF(256) build alone.

.. list-table::
   :header-rows: 1

   * - cover point
     - meaning
     - test
   * - ``nm_eff_below_nm``
     - a decode of a field with q below NM, so NM_eff = q
     - ``fields256``, ``mixed256``
   * - ``ties_all_256``
     - a GF(256) decode with a punctured block column or a symbol whose
       bit LLRs are all 0, so all 256 symbols tie
     - ``punct256``
   * - ``gf16_decodes`` to ``gf256_decodes``
     - a decode of each field
     - ``fields256``, ``mixed256``
   * - ``gf128_encodes``, ``gf256_encodes``
     - an encode of GF(128) and of GF(256)
     - ``gf128_codes``, ``gf256_codes``
   * - ``stored_below_nm``
     - a vector stored whole because q is below NM, so NM_eff = q
       (``nbl_vec_pack`` of each lane's ``nbl_vnu``, summed over the lanes)
     - ``fields256``, ``mixed256``
   * - ``rank_below_8``
     - a GF(256) check row whose basis ends with fewer than 8 elements
       (``nbl_basis``, summed over the lanes)
     - ``rank256``, ``fields256``
   * - ``tied_all_256``
     - a GF(256) channel vector whose 256 entries are all equal, as for a
       punctured symbol (``nbl_symllr``)
     - ``punct256``, ``fields256``
   * - ``gf16_decode_jobs`` to ``gf256_decode_jobs``
     - a decode job of each field taken by ``nbl_symllr``
     - ``fields256``, ``mixed256``
   * - ``rank_below_p``
     - as above, and at least once in ``rank256`` alone
     - ``rank256``, ``fields256``
   * - ``read_slverr``, ``read_decerr``, ``llr_error_mid_fetch``
     - as above
     - ``axi_err_llr256``
   * - ``punctured_decodes``, ``shortened_decodes``, ``wrap_z63``
     - as above
     - ``punct256``, ``short256``, ``gf256_codes``

DMA unit test
-------------

``make test_dma`` runs five benches of ``dv/tb/dma`` in turn, each on a
Verilator build of its own with the assertions on and with
``--coverage-user``, so that the cover properties of the DMA count.

.. list-table::
   :header-rows: 1
   :widths: 12 60 10

   * - bench
     - build
     - seed
   * - ``block``
     - ``tb_dma`` with the bursts and client buffers of ``nbl_top``
       (bursts of 2 beats, read buffers of 2, 8 and 8 beats, write buffers
       of 2), which the bench checks against ``nbl_pkg``
     - 4
   * - ``layout``
     - ``tb_dma`` with the reduced build that ``make pnr`` lays out (section
       "Reduced builds" of the design chapter): bursts of 2 beats and
       2-beat buffers on every client
     - 5
   * - ``default``
     - ``tb_dma`` with bursts of up to 8 beats and 16-beat buffers, 2 beats
       on client 0 of each engine
     - 1
   * - ``small``
     - ``tb_dma`` with two write clients, bursts of up to 4 beats and 8-beat
       buffers
     - 2
   * - ``harness``
     - ``tb_dma_fv``, 400,000 cycles of random stimulus on the proof harness
       with three readers, ``MAX_RD_OUT`` of 8 and 4-beat buffers
     - 3

``tb_dma`` checks every read beat against the memory model and every written
byte, with its guard bytes, against the expected image. It runs these phases:

- edge cases of length and alignment on every client, including 4 KB
  crossings;
- throughput on a bus without stalls. One client reads at 0.95 beats per
  cycle or more when its buffer covers the engine's round trip of 6 cycles,
  and otherwise at 0.95 of its buffer over 6 cycles. It writes at 0.95 or
  more, or at 0.45 or more when its buffer holds one burst, and all clients
  together move 0.95 beats per cycle or more each way. The rates behind a
  memory of fixed latency (8 to 32 cycles) are printed only;
- the limits of 8 reads and 8 writes outstanding on a slow bus. Each read
  client fills its buffer from one beat below a burst boundary, and the
  peak of open reads at the memory model must equal the bursts that the
  buffers allow, capped at 8 (8 in every bench but ``layout``, which
  allows 6);
- a read client whose consumer stops until its buffer is full and no burst
  fits, while another read client takes an error response in its request and
  the other clients finish. The held client must still be full and busy
  afterwards, and its request completes with the right data once it is
  released. Then a write client whose producer stops inside a burst, while
  another write client takes an error response and the others finish, and
  the held burst must still be unclaimed;
- random traffic without errors, then with errors and cancels;
- four resets of the DMA and the memory model together in mid-traffic, each
  taken between two beats of a burst where one comes within 5,000 cycles,
  each followed by a read and a write in the first cycle after reset.

Every bench prints its cover properties as ``cover: <name> <count>``, and
``make test_dma`` sums them over the benches that ran. It fails when a cover
property that those benches report is never hit or is not printed, and adds
each such property to the failed count.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - cover property
     - meaning
     - where
   * - ``reads_at_limit``
     - ``MAX_RD_OUT`` read bursts open
     - ``nbl_dma_rd``
   * - ``read_beside_held_client``
     - a read beat taken while the consumer of another read client holds
       back its data
     - ``nbl_dma_rd``
   * - ``read_error_beside_held_client``
     - the same with an error response
     - ``nbl_dma_rd``
   * - ``writes_at_limit``
     - ``MAX_WR_OUT`` write bursts open
     - ``nbl_dma_wr``
   * - ``write_beside_waiting_client``
     - a W beat queued while the producer of another write client waits
       with a beat that its buffer cannot take
     - ``nbl_dma_wr``
   * - ``write_error_beside_waiting_client``
     - an error response while the producer of another write client waits
     - ``nbl_dma_wr``
   * - ``reset_in_burst``
     - a reset between two beats of a read or write burst, counted by the
       bench
     - ``tb_dma``
   * - ``harness_reads_at_limit``, ``harness_write_burst_end``
     - the two cover properties of the proof harness: ``MAX_RD_OUT`` reads
       open at the memory, and the last beat of a write burst of more than
       one beat
     - ``nbl_dma_fv``

Unit tests of the code slots
----------------------------

``make test_host`` builds ``nbl_host`` at 8-16-6 and 2-8-5 with four slots of
96 entries, at 8-16-6 with two slots of 48 entries, and at 8-16-6 with two
decode cores, once with four slots of 96 entries and once with two slots of
32 entries, the build that is laid out (``HOST_CONFIGS`` gives a build as
LANES-NM-GF_PMAX, LANES-NM-GF_PMAX-SLOTS-SLOT_ENTRIES or
LANES-NM-GF_PMAX-SLOTS-SLOT_ENTRIES-PIPES, here 8-16-6-4-96-2 and
8-16-6-2-32-2). It builds the GF(256) build (8-24-8) with four slots of
96 entries and with two slots of 48 entries (8-24-8-2-48), the build of its
layout at GF_PMAX 8. A code of more than 32 entries is refused with ``ENTRIES``
in the second, and the test expects that. The
parameter ``PIPES`` of ``tb_host`` sets the cores of the build and with them
the depth of the job table, 8 at PIPES = 2, which the test expects in
``CONFIG.JOBS``. It also reads the ``PIPES`` register.
Its expected values come from what the testbench's firmware tasks wrote and
from the interface chapter, never from the design. Readers stand in for
the code port of each core and for the encoder port. While the tests run they
read random entries of every slot that holds a code, on any port or on several
in the same cycle, and check each entry two cycles later against the table
that was loaded. They leave alone only the slot that a commit is writing.
After every commit that succeeds, every port reads the whole slot in the same
cycles. A run prints its reads and fails below 1,000 a port (averaged over
the code ports) or 500 on every port at once. At seed 1 the one-core builds
read 9,877 to 11,052 entries a port and 5,022 to 5,564 on both ports at once.
The two-core builds with two slots and with four slots read 19,365 and 20,397
on their two code ports, 9,497 and 10,160 on the encoder port and 2,426 and
2,555 on all three at once. The reset test asserts reset with reads
in flight, and every request must be answered or ended by the reset.

A model of each decode core and one of ``nbl_out`` take the place of the
datapath. Each core model takes the decodes that ``nbl_host_jobs`` gives its
core and reports done after a random time, but only once ``nbl_out`` has read
the rows of its previous decode. The ``nbl_out`` model holds the rows of a core
(``out_hold``) from its done handshake until it has read them after taking
that core, and it may then wait long for its write before it reports the end.
Every dispatch is checked against the rules of the design chapter (section
"Second decoder pipeline"). A decode goes only to a core that is empty or
whose rows ``nbl_out`` is reading, to the lowest empty core when there is
one, and it stays on the core it was offered until it is taken. ``nbl_out``
must take the cores in the order they finished, each with the job it
finished, and with one core that is job order.

The offer itself is checked in every cycle in which the job table holds a
decode at execute and no offer is held. A decode must be offered when a core
is empty or ``nbl_out`` is reading its rows, and only then, to the lowest
empty core or else to the core being read. The testbench reads
``exec_runs`` of ``nbl_host_jobs`` to know that a decode waits, because it
does not model the stage and bubble timing ahead of execute. At seed 1 the
offer was checked in 3,841 to 6,156 cycles a build. Before this check, the
two-pipeline builds passed with M50, which holds a decode back from the core
being read.

The test ``test_cores`` submits 72 jobs on two slots: decodes that take 5 to
150 cycles, so that cores finish out of job order, with encodes, jobs with
``max_iter`` of 0, two jobs that fail in stage and two whose output write
fails among them. Output writes now and then wait 100 to 300 cycles after the
rows are read, and the completion ring is left to fill after every 16 jobs.
The test fails unless a decode went to a core whose output was being read and
a core finished while ``nbl_out`` still wrote the previous output of that
core. At PIPES = 2 it also fails unless a core finished before a core with an
older decode and a decode went to an empty core while ``nbl_out`` read the
other. At seed 1 the two-core builds with two slots and with four slots saw 20
and 25 decodes finish before an older one and 5 and 6 dispatches to an empty
core beside an output read.

Every build of ``make test_host`` also commits a good GF(16) table with each
p from GF_PMAX + 1 to 15 into slots 0 and 1, which hold codes, and into the
empty slot 2 where it is built. Each commit must end BAD_CODE with reason
FIELD and leave ``SLOT_GEOM`` and the slot geometry seen by the cores as they
were. Jobs on slots 0 and 1 then stage with the Z of their old codes, and a
job on slot 2 ends BAD_CODE without staging. The low three bits of p
name a field that the build takes for p of 12 to 14, so only the upper bit
makes these commits fail. ``CODE_GEOM.P`` must read back
all four bits. Below GF_PMAX 8, exponents 0x40, 0x80, 0xC5 and 0xFE written
to ``CODE_DATA`` must read back as 63 and 0x3E as written, and an entry
written with bit 14 or 15 set must be refused with RANGE at every p from 4
to GF_PMAX. The GF(256) build (8-24-8) must read every exponent back as
written, refuse 0x85 at p = 7 with RANGE and take 0xC5 at p = 8, after which
a job on that slot stages with the new code. The slot is slot 2, or slot 1
in a build of two slots, which then takes its earlier code back for the
commit rules that follow. The first run at 8-24-8-2-48 failed on that
commit into slot 2, which a build of two slots refuses with SLOT: the
testbench, not the design, had assumed four slots.

The build with two slots also checks what a smaller build refuses: a commit
into slot 2 or 3 (reason SLOT), a table of 49 entries (reason ENTRIES, also
for the codes that the other builds refuse with EDGES or CHECK_ROWS),
``CODE_INDEX`` at 48, the registers ``CONFIG.SLOTS`` and ``SLOT_ENTRIES``, and
``SLOT_GEOM`` of the slots that are not built. Descriptors that name slot 2
complete with BAD_CODE in every build. ``make lint`` lints the same build
(8-16-6-2-48) through the wrapper of the top.

Every build of ``make test_host`` also commits into slot 0 while a job on
slot 0 is queued with ``CONFIG.JOBS`` decodes on slot 1 behind it, so that
the job completes before the commit reaches its fetch point. The commit is written while
``CTRL.ENABLE`` is 0, and fetching is then enabled. With an ENCODE that is
still in the ring at the commit, and again with one already in the job table,
``LOAD_STATUS`` must read 0x00000013 (BAD_CODE, SLOT_IN_USE, slot 0) and slot
0 must keep its code. With a descriptor that fails validation in place of the
ENCODE the commit must succeed. The submission ring holds 2 x
``CONFIG.JOBS`` descriptors so that the job and a full table of decodes fit.

``make test_core`` and ``make test_stage`` answer the code port and the
encoder port from a table of the testbench, with the registered address and
the registered entry of ``nbl_host``. The core testbench commits the second
slot while the first job decodes, so the derivation waits for the walk, and
checks that it did when the decode outlasts the commit. It rebuilds both
orders of every layer from the bits that ``nbl_code`` derived and compares
them, and the layer table, with the orders of the model. It also prints the
entries that each job read through the code port.

Staging test
------------

``make test_stage`` runs ``tb_stage`` of ``dv/tb/stage``, which holds the
units between the DMA and the decode core: ``nbl_ratemat``, ``nbl_symllr``,
the channel-vector path of the ``nbl_vnu`` lanes, ``nbl_enc`` and
``nbl_out``. A byte memory with random stalls and planted error responses
takes the place of the DMA, and a model of the core takes the channel
vectors and answers the output reads with the model's decisions. Each job is
compared with the model: the LLRs in the staging RAM, the HARQ write-back,
the channel decision of every symbol, the output or codeword bytes with the
bytes around them, and the count of symbols changed. The channel vector of
every symbol is compared as well when the case gives them (``app0.hex``) for
the NM of the build.

``dv/tb/stage/stage_cases.py`` writes the HARQ chains and the GF(256) job
streams from the model into ``build/stage/cases`` and writes the run list of
each build. A line of a run list names a case folder, the stall percentage,
and the job and kind of an error or reset, if any. Every build runs from a
random initial state at seed 5.

.. list-table::
   :header-rows: 1
   :widths: 12 12 30 46

   * - build
     - run list
     - target
     - cases
   * - 8-16-6
     - ``list6``
     - ``make test_stage`` (CI)
     - every case of GF(64) or below at NM 16 or less, the 1,512-symbol
       cases included
   * - 4-8-6
     - ``list6s``
     - ``make test_stage`` (CI)
     - the same without the 1,512-symbol cases
   * - 2-12-5
     - ``list5``
     - ``make test_stage`` (CI)
     - every case of GF(32) or below at NM 16 or less
   * - 8-24-8
     - ``list8s``
     - ``make test_stage STAGE_CONFIGS=8-24-8``
     - the cases of NM 24 of up to 279 symbols, the attempt pairs of
       ``nm24_harq_g256_z21``, four narrower cases, and the staging and
       encode of ``g256_r56`` without stalls
   * - 8-24-8
     - ``list8``
     - ``make test_stage_nm24`` and ``make test_stage_long``
     - ``list8s`` and the four cases of 1,512 symbols at NM 24
       (``nm24_g64_r56``, ``nm24_g128_r56``, ``nm24_g256_r56`` and
       ``nm24_punct_g256_r56``), with an LLR read error in job 1 of
       ``nm24_g256_r56`` and a HARQ write error in job 1 of
       ``nm24_punct_g256_r56``
   * - 4-24-8
     - ``list8s``
     - ``make test_stage STAGE_CONFIGS=4-24-8`` and ``make test_stage_long``
     - as the first 8-24-8 row

A case with ``harq.hex`` chains all its decodes on one HARQ buffer, which
starts with the contents of that file. A case with ``harq_out.hex`` but no
``harq.hex`` pairs its attempts, as ``nm24_harq_g256_z21`` does. A decode
with ``combine`` = 0 writes a buffer of its own, and the decode with
``combine`` = 1 after it reads that buffer as the block wrote it. The
write-back of every decode of both kinds is compared with the model's
``harq_out.hex``. In the other cases two decodes in three write back to a
buffer of their own, which must hold their staged LLRs.

A line can also join case folders with ``+``. The cases then run back to back
in one run, each on its own slot, and they must share their NM but not their
field. The runs of the HARQ pairs ``pair_g64_z8_r1`` and ``pair_g32_z8_r2``
fail the second attempt on its HARQ read or on its HARQ write-back, and the
pair of ``pair_g16_z8_r1`` follows on the narrower field. Anything that the
failed staging leaves behind then shows in the assertions of ``nbl_ratemat``
or in the staged LLRs and write-backs of the GF(16) pair, which are compared
with the model.

The committed cases of NM 24 that have no ``app0.hex`` (the four of 1,512
symbols and ``nm24_harq_g256_z21``) are copied into ``build/stage/cases``
with the channel vectors of every decode in the layout of the GF(256) build.
The model computes them from the staged LLRs of the case, and the copy fails
if its channel decisions differ from the case's ``chdec.hex``.

No build of GF_PMAX 8 runs the staging test in CI, which keeps its 2-core
time within its limit, because the GF(256) top-level tests of CI stage
through the same units. At seed 5 the four took 162 s of CPU and their two error runs 65 s,
while ``nm24_harq_g256_z21`` took 7 s (the lines of ``list8`` that ``make
test_stage_nm24`` runs, each group run alone on its build). The simulation
of ``make test_stage_nm24`` takes 499 s of CPU in all, and that of the
8-24-8 build in ``make test_stage`` 246 s.

Code coverage
-------------

The top-level testbench is built with Verilator's line coverage, and every
run writes its own coverage file. ``make coverage``
merges them and reports, for the files under ``rtl/``, the share of lines and
of branches (each arm of an ``if`` or ``case``) that the runs executed, and it
fails when either is below the requirement of 90%. The per-file table goes to
``build/coverage/report.txt``. It then reports
the GF(256) build over the runs of ``make test_top256_ci``, into
``build/coverage256/report.txt``, again against 90%. It merges those runs by
name, so the report fails when any of them has left no coverage file, and a
long run of ``make test_top256`` left in the same folder is not counted.
Nothing is excluded. The build with two pipelines of CI has no line
coverage, so ``make coverage_top2``, outside CI, builds it with line coverage
in ``build/top2_cov``, runs all 39 tests there and reports them into
``build/coverage2/report.txt`` against the same 90%.

Each build gets its own report rather than one merged figure. The builds
elaborate different logic from the same files (the stages that exist only at
P above 6, the list of 24 entries, the GF(128) and GF(256) tables), and
``verilator_coverage`` merges points by source line. A merged figure would
let the runs of the default build count lines of the GF(256) build's logic
as executed, so each figure is kept to the RTL that its own runs measure.

.. list-table::
   :header-rows: 1

   * - build and runs
     - lines
     - branches
   * - default build, the 31 runs of ``make test_top``
     - 97.6% (3,480 of 3,565)
     - 96.1% (1,321 of 1,375)
   * - two pipelines, the runs of ``make coverage_top2`` other than
       ``degree_one_rows`` and ``commit_after_leave``
     - 97.7% (3,487 of 3,570)
     - 96.1% (1,323 of 1,376)
   * - GF(256) build, the 7 runs of ``make test_top256_ci``
     - 97.8% (3,520 of 3,600)
     - 96.9% (1,349 of 1,392)

The default and GF(256) figures were measured by ``make coverage`` at seed 3
in a ``.ci/run`` on the present RTL (969230e). The two-pipeline figures were
taken before the register stage of the output reads joined ``nbl_ctrl_out``
and before the present changes of ``nbl_ctrl_issue``, ``nbl_ratemat`` and
``nbl_host_slots``. The two-pipeline row comes from ``make coverage_top2`` on the RTL of d4f859d, which took 5,750 s
of CPU on a loaded machine. The GF(256) report takes
about 1 s, and the three together about 4 s. The counts of the cover properties, which the same files hold, are
left out of the line and branch figures. The unit testbenches are not merged
into the figures, so logic that only they reach counts as not covered, and
each figure holds for its own build.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof of the block and then the random
run of the host proof harness in Verilator. It prints one line for each proof
task with its result, its kind, the engine, the depth and the wall time in
seconds, and ends with ``N passed, M failed``. A task passes only when its own
log ends in PASS and was written by this run, so a failed, undecided
(UNKNOWN), timed-out or missing task fails the target. You run one proof with
``make formal_basis``, ``make formal_dma`` or ``make formal_host``, and the
harness run alone with ``make test_host_fv``.

.. list-table::
   :header-rows: 1
   :widths: 14 40 22 10 7 7

   * - proof
     - property
     - size
     - kind
     - depth
     - time (s)
   * - ``basis``
     - the minimum basis is linearly independent, and its coordinate matrix
       expresses every basis element
     - GF(8)
     - unbounded (abc pdr)
     -
     - 55
   * - ``dma`` ``bmc_read``
     - every read request receives its byte count rounded up to beats, the
       last flag on the last beat and its done report after every response,
       with at most MAX_RD_OUT reads outstanding, bursts inside 4 KB pages and
       requests held until taken
     - two readers, MAX_BURST 2, MAX_RD_OUT 3, two-beat buffers, 13-bit
       addresses
     - bounded
     - 20
     - 892
   * - ``dma`` ``bmc_write``
     - every accepted write burst receives exactly len + 1 beats with WLAST on
       the last, a done report follows every response, at most MAX_WR_OUT
       bursts are open
     - two writers, same sizes
     - bounded
     - 22
     - 838
   * - ``dma`` ``cover``
     - the read limit and a multi-beat write burst are reachable
     - same sizes
     - cover
     - 20
     - 203
   * - ``host`` ``order``
     - the submission ring is read at ``SQ_HEAD``, which advances by one
       entry for each job accepted after a fetch without error. Every
       accepted job completes exactly once and in order, staged and executed
       in order and output in the order its core finished, with the status
       its work earned. Completion records go to ``CQ_TAIL`` with its phase
       bit, never into a full ring
     - one core, job table of 4 as built, rings of 2 to 7 entries
     - unbounded (k-induction)
     - 3
     - 28
   * - ``host`` ``progress``
     - with every bus and unit answering within 2 stall cycles, the oldest
       job completes within 32 cycles and a waiting descriptor is accepted
       within 20 cycles, unless a full completion ring, an error bit, a
       commit, a full job table or ``CTRL.ENABLE`` holds it
     - same sizes
     - unbounded (k-induction)
     - 32
     - 27
   * - ``host`` ``order2``
     - the properties of ``order`` with two cores that finish in any
       order. A decode goes to an empty core first, and to the core whose
       output is being read only when no core is empty
     - two cores, job table of 4 (8 as built), rings of 2 to 7 entries
     - unbounded (k-induction)
     - 3
     - 113
   * - ``host`` ``progress2``
     - the bounds of ``progress`` with two cores
     - same sizes as ``order2``
     - unbounded (k-induction)
     - 32
     - 112
   * - ``host`` ``progress2slow``
     - the bounds of ``progress2``, with a core that may stall its done
       report for 10 cycles and the oldest job completing within 47 cycles
     - same sizes as ``order2``
     - unbounded (k-induction)
     - 47
     - 242

The depth of a k-induction task is the induction length, and a bounded task
holds for every trace of that many cycles from reset. The times of the basis
and DMA rows come from one run of ``make -j3 formal`` on a shared machine,
which took 894 seconds in all, with the proofs running side by side. The two
bounded DMA tasks set that time. In an earlier run on the same machine under
heavier load they took about 39 minutes, so the time depends strongly on the
load.

The host rows come from a separate run of ``make formal_host`` with
``HOST_FV_JOBS=2`` on the same machine at a load average of about 12 to 17,
with ``make test_host_fv`` running beside it for its first minute. It took
243 seconds. SymbiYosys ran two tasks at a time, and the time that it
reports for a task counts from the start of the run, so a figure includes
the wait for earlier tasks. Order2 and progress2 started at 28 seconds, when
order and progress had ended, and took about 85 seconds each. Progress2slow
started at 113 seconds and took about 130.

The DMA proof sets the read limit ``MAX_RD_OUT`` to 3, not the 8 of the
block, to keep each bounded task near 15 minutes. The read engine uses the
limit in two places only: the compare that stops issue while ``outstanding``
equals it, and the widths of the ``outstanding`` and ``bus_open`` counters,
which hold the limit in both builds. Read IDs belong to clients, and no queue
or buffer is sized by the limit, so the logic proved at 3 is the logic built
at 8 with a different constant. The harness counts open bursts with a counter
one bit wider than the engine's, so a burst issued past the limit would be
seen, and the cover task shows that the limit is reached. The limit of 8
itself is checked by simulation only, by the harness run of ``make test_dma``
and by the protocol checker in every top-level test. The bounded depths above
are the task depths in ``formal/dma/dma.sby``. A bounded task that passes says
nothing about traces longer than its depth.

Every proved property also runs in Verilator as a concurrent assertion:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - proof
     - properties
     - Verilator run
   * - ``basis``
     - ``basis_independent`` and ``coordinates_valid``, immediate assertions
       of ``nbl_basis`` under ``FORMAL``
     - the same two as ``assert property`` in the assertion section of
       ``nbl_basis``, in ``make test_cnu``, ``make test_core`` and
       ``make test_top``
   * - ``dma`` ``bmc_read``, ``bmc_write``
     - every ``assert property`` of ``formal/dma/nbl_dma_fv.sv``
     - the same file in the harness run of ``make test_dma``, with three
       readers, ``MAX_RD_OUT`` of 8, four-beat buffers and 32-bit addresses,
       400,000 cycles
   * - ``dma`` ``cover``
     - two ``cover property`` statements
     - the same two in the harness run of ``make test_dma``, which counts
       them (section "DMA unit test")
   * - ``host`` ``order``, ``progress``, ``order2``, ``progress2``
     - every ``NBL_FV_CHECK`` property, the progress bounds and the
       invariants of fair channels of ``formal/host/nbl_host_fv.sv``
     - ``make test_host_fv``, with one core and a table of 4 and with two
       cores and a table of 8, each with fair and with free channels (the
       progress bounds and the invariants of fair channels with fair
       channels only)

The host harness, ``formal/host/nbl_host_fv.sv``, connects the register file,
the descriptor fetch and the job table as ``nbl_host`` connects them. The
code-slot unit is left out. Its place is taken by a free hold input that can
stop fetching only while no descriptor is in flight, and by slot geometries
whose valid bits are free. A small AXI4-Lite master writes the ring, control
and error registers with free values of up to three bits, and it frees only
completion records that the block has written. Descriptor reads, completion
writes and the stage unit are models that answer at free times and return
free errors and statuses.

The parameter ``PIPES`` of the harness sets the number of decode cores, and
each core has a done channel of its own. A core reports done at a free time
with a free status, but only after ``nbl_out`` has read the rows of its
previous decode and dropped its hold for a cycle. The model of ``nbl_out``
sets ``out_hold`` of a core in the cycle of its done handshake, takes the
finished cores as ``nbl_host_jobs`` offers them, and clears the hold when it
has read the rows, a free number of cycles after it took that core. It may
then take any time before it reports the end of the output, with a free
error.

Order is checked with two marked jobs. The harness gives the first job that
it chooses the tag 1 and a later one the tag 2, and every other job the tag
0. Because the block never looks at a tag, a proof for every choice of the
two marked jobs covers every pair of jobs. Reference counters of accepted and
completed jobs, of the consumer index and of the producer index and phase are
compared with the block.

Dispatch and output are checked against the model of the cores. Property
``exec_core_free`` requires that a decode goes only to an empty core or to
the core whose rows ``nbl_out`` is reading, ``exec_core_empty_first`` that a
new offer goes to the lowest empty core whenever one is empty, and
``exec_core_held`` that a decode that waits stays on the core it was offered.
``ret_finished_core`` requires that ``nbl_out`` is offered only a core that
has finished and whose rows are unread, ``ret_job_of_core`` that it takes
the job that the core ran, and ``ret_order`` that it takes the cores in the
order they finished, the lower core first when both finish in one cycle. The
harness of the release build checked that the first marked job leaves
retirement before the second. With two cores a later decode can finish and
be written out first, so that check does not hold, and ``ret_order``
replaced it. The order of the completions is still checked by
``order_second_after_first``.

The order task proves the properties by k-induction of depth 3. The harness
carries invariants (the assertions whose labels begin with ``inv_``) that tie
the block's state to the harness models, so that the induction closes. The
progress task takes every property of the order task as an assumption. This
is sound because every behaviour with fair channels is also a behaviour of
the order task's free channels. Tasks ``order2`` and ``progress2`` do the
same at PIPES = 2, with the same bounds.

With fair channels the two cores never hold running decodes at once. The
descriptor fetch needs at least 9 cycles from one insertion to the next
(request, two beats, the done report, sizing, check and insertion), while the
stage unit takes a job within 2 stall cycles and reports it done within 2
more. A staged decode therefore finds an empty core, or the core whose output
is being read, and finishes before the next decode reaches a core. Task
``progress2`` proves this with invariants of its own, which hold only with
fair channels and so are asserted there and not assumed from ``order2``.
The harness counts the cycles since the last insertion for them:

* ``fair_insert_gap``: a job is inserted at least 9 cycles after the one
  before.
* ``fair_stage_idle``: at most one job waits for the stage unit, the unit is
  then idle, and the job was inserted at most 2 cycles ago.
* ``fair_stage_busy``: the stage unit is busy only up to 5 cycles after the
  last insertion.
* ``fair_head_wait``: while the oldest job waits for the stage unit, its
  wait counter is no larger than the cycles since its insertion.
* ``fair_one_running``: at most one core runs a decode.
* ``fair_finished_older``: every decode that waits for ``nbl_out`` or is
  being output is older than the decode that runs.

Without these invariants the induction fails at a bound of 32, and also at
33, 34, 36 and 38. Each counterexample starts from a state that breaks
``fair_stage_idle``, which no run from reset reaches. At 32 the trace
starts with three jobs that wait for the stage unit, the oldest one a
decode, and with the wait counter of the oldest job at 1:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - event
   * - 0 to 5
     - The oldest job is staged (taken at 0, done at 3 after two stall
       cycles) and given to core 0 at 5. The next decode is staged from
       cycle 4 to 5. With fair channels that job could not enter the table
       before cycle 6, 9 cycles after the oldest job at the earliest.
   * - 6 to 8
     - The younger decode goes to core 1 at 6 and finishes at 7. Core 0
       finishes at 8, after two stall cycles, so the finish queue holds
       core 1 ahead of core 0.
   * - 8 to 14
     - ``nbl_out`` takes core 1 at 8, reads its rows at 11 and reports the
       retire at 14, the last two after two stall cycles. Meanwhile
       ``ret_valid`` stays low for core 0, because ``ret_busy`` is set.
   * - 15 to 21
     - ``nbl_out`` is offered core 0 at 15 and takes it at 17, and reports
       the retire at 21.
   * - 22 to 31
     - The completion record of the oldest job is written, with two stall
       cycles on the request, the data and the response. The response comes
       at cycle 31, when the wait counter reads 32, and the bound fails.

The second core adds cycles 9 to 14 of this trace: with one core the oldest
decode would be offered to ``nbl_out`` at cycle 9 and taken by cycle 11,
not at 17. That happens only when a younger decode finishes first, which the
invariants show to be unreachable with fair channels, and with them
``progress2`` proves the bound of 32. A bounded check from reset of the same
task, 80 cycles deep, also found no wait of 32 cycles before the invariants
were added.

Because ``progress2`` never runs two decodes at once, task ``progress2slow``
proves the bounds with cores that may hold their done reports for up to 10
stall cycles (parameter ``CORE_WAIT`` of the harness), while every other
channel still answers within 2. A younger decode can then finish first, and
the oldest job completes within 47 cycles. The first four invariants above
hold here too, and the last two, which do not, are left out. The induction
fails at 46 with a trace whose start is consistent with a run from reset: an
otherwise idle block into which the oldest job, a decode, was inserted two
cycles before the trace, so that its wait counter reads 1 at cycle 0. No
bounded check from reset was run for it.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - event
   * - 1 to 7
     - The oldest job is taken by the stage unit at 1 and staged at 4, and
       core 0 takes it at 7, each after two stall cycles.
   * - 7 to 17
     - A younger decode, inserted at 7, 9 cycles after the oldest, is staged
       from 8 to 9 and given to core 1 at 10. Core 1 finishes it at 17.
   * - 18
     - Core 0 finishes the oldest decode after 10 stall cycles. The finish
       queue holds core 1 ahead of core 0.
   * - 18 to 26
     - ``nbl_out`` is offered core 1 at 18, takes it at 20, reads its rows at
       23 and reports the retire at 26, each after two stall cycles.
   * - 27 to 35
     - ``nbl_out`` is offered core 0 at 27, takes it at 29, reads its rows at
       32 and reports the retire at 35.
   * - 36 to 45
     - The completion record is written with two stall cycles on the
       request, the data and the response, which comes at cycle 45, when
       the wait counter reads 46.

Here the second core adds cycles 19 to 26: with one core the oldest decode
would be offered to ``nbl_out`` at 19 and taken by 21, not at 29. The slower
core adds 8 more stall cycles to the decode itself (10 against 2).

The two-core tasks prove a job table of 4 entries, not the 8 that the block
builds at PIPES = 2. The harness gives the reason. Table sizes differ only in
their index widths, and 4 entries already hold the most that the cores, the
finish queue and ``nbl_out`` can hold at once (a decode in each core and one
more being output) next to a job in stage. This is an argument, not a proof.
Task ``order2`` with a table of 8 did not finish its induction in 20 minutes
and was stopped, so the table of 8 is checked by simulation only, in the
host unit test 8-16-6-4-96-2 and the two-core runs of ``make test_host_fv``.

``make test_host_fv`` builds the same harness with every property, invariant
and progress bound as a concurrent assertion and drives it with random
stimulus for 200,000 cycles. It runs five builds, given as
PIPES-JOBS-FAIR and for slower cores CORE_WAIT-RETIRE_BOUND: 1-4-1, 1-4-0,
2-8-1, 2-8-0 and 2-8-1-10-47, so the two-core runs have the table of 8 of
the block, and the last one has the cores and the retire bound of
``progress2slow``. The done channel of each core runs at a speed of its
own, which changes every 10,000 cycles. A run fails when it does not
complete a marked pair, wrap the completion ring, fill the job table, or
see a descriptor and a completion error. A two-core run also fails without a decode given to an
empty core while ``nbl_out`` reads the other. The runs with free channels,
and the one-core run with fair channels, fail without a decode given to a
core whose output is being read. A run ends after its cycles, and a cycle
watchdog fails it at 201,000 cycles if it has not ended by then.

The two-core runs with free channels and with slower cores spend about two
in five of their stretches of 10,000 cycles in a mode in which the stage
unit and ``nbl_out`` answer in most cycles, and a core that runs a younger
decode than the other core finishes at once while the other core is held.
Every run counts the done reports of a core while the other core runs a
decode, in the normal order (the older decode first), the other order (the
younger decode first) and in one cycle. These two runs fail unless both
orders occur and the second marked job finishes while the first still runs.
In the two-core run with fair channels and cores as fast as the rest the
counts stay at zero, because ``fair_one_running`` holds. At seed 1, which CI
runs, the free run 2-8-0 counts 9, 58 and 6 done reports in the normal
order, the other order and one cycle, and the slow-core run 2-8-1-10-47
counts 57, 30 and 19. The counts depend on the seed, and the free run fails
at seed 2 for want of a marked overtake, as it did before these counts were
added.

The reset input of the host harness is free after the first cycle, so the
proof includes resets during traffic, with the harness models reset together
with the block. The host proof leaves out the code-slot unit, register reads,
the interrupt, ring sizes above 7, ring bases above a few entries and the job
table of 8 of the two-core build. Its helper invariants name internal signals
of ``nbl_host_jobs``, ``nbl_host_fetch`` and ``nbl_host_regs``.
No proof covers the abort bounds of a failed job (interface chapter,
section Errors). Simulation assertions and the top-level test
``axi_err_wstrb`` check them.
``SQ_TAIL`` may be written with any value that the register accepts, but
``CQ_HEAD`` only with a legal one, because a record overwritten by an illegal
``CQ_HEAD`` is the firmware's fault.

Mutants
-------

The mutant table, ``dv/mutants/mutants.tsv``, holds deliberate test bugs:
one-line faults that the tests must catch. Each row gives the file and line,
the kind (control or data), the old and the new text, and the test that
catches the fault. The lines were drawn once with ``shuf`` from a fixed seed
by ``dv/mutants/draw.sh``, across the units and half of them on control
lines, and each fault is picked from the fixed list of operators in
``dv/mutants/mutate.py``. A row leaves the table only when it does not build
or its line is gone, and it stays behind as a comment with the reason. Later
draws only add rows.

The status column tells how a row is met:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - status
     - meaning
   * - empty
     - the test in the test column kills the row
   * - ``equivalent``
     - the test column holds the ``dv/mutants/equiv.sh`` command that proves
       the mutant equivalent, and the reason column says why it holds
   * - ``waived``
     - the row survives its test and no proof decided it, and the reason
       column gives the argument for equivalence

An equivalent row is not a waiver, because its proof is rerun. At most two
rows may be waived. M17 is the one waived row. Neither eqy nor
``dv/mutants/equiv.sh`` decided it.

Rows M43 to M52 were drawn later, on the lines that the second decode
pipeline changed. With ``DRAW_SINCE=589dfcb`` (release 1.0),
``dv/mutants/draw.sh`` keeps only the lines that ``git diff -U0`` from that
commit lists as added or changed. Two of them (M47 and M51) did not build,
because slang refuses the out-of-range index or select, and stay as
comments. The changed lines of ``nbl_top`` carry no row, because no unit
test reaches them and a top-level build takes about 12 minutes of CPU. A
probe that changed the core compare of the hold release in ``nbl_out`` was
killed by the top-level test ``dispatch_beside_output`` at PIPES = 2.
``nbl_out`` is unit-tested at PIPES = 1 only, so its hold for each core is
checked by the top-level tests of the two-pipeline build alone.

Rows M55 to M78 were drawn on the lines that the GF(256) build changed, with
``DRAW_SINCE=c0cf784`` (release 1.1) and one draw for each unit, seeds 15 to
33, so that every changed unit gets rows. Ten of them stay: M55, M56 and M62
in ``nbl_cnu_extract`` and ``nbl_basis``, M59 and M66 in ``nbl_perm_mul``,
M63, M65 and M68 in ``nbl_rsel``, M70 in ``nbl_symllr`` and M74 in
``nbl_ctrl_out``. Six of the ten are control rows. Twelve more were proved
equivalent with ``dv/mutants/equiv.sh`` (M57, M58, M60, M61, M67, M69, M71,
M73 and M75 to M78) and stay as rows with the status ``equivalent``. Two did
not build (M64 and M72) and stay as comments. For each of these fourteen a
row of the same kind was drawn for its unit, except that the draw after M78
(seed 33) found no data line of the core left. The count stage of
``nbl_ctrl_out`` reached main after the first draws, and seeds 27 to 33 drew
on the core. Every changed data line of ``nbl_ctrl_out`` is a loop bound,
whose extra pass writes outside the array or changes nothing, so the core's
only killed row among them is the control row M74. The changed lines of
``nbl_host_regs`` (the ``BUILD`` register) hold no operator of
``dv/mutants/mutate.py``, so a draw for the host gives no row. ``nbl_core``
changed only its elaboration check of the field envelope, its assertions and
a localparam, and the one line drawn in ``nbl_vec_pack`` (M58) is an
equivalent row. The seeds and the control counts of every draw are listed at
the end of the table.

M35, an earlier draw for the variable-node unit (seed 6), is an equivalent
row of ``nbl_vec_pack`` as well. These thirteen rows had at first been taken
out of the table as comments once proved, and were put back as rows. M35
was drawn on line 191, the loop that renormalizes the listed entries, which
is now line 247. Its line number was set by hand, because the nearest line
with the same text (240) is the loop that merges the lists, and the rule
that follows a moved row to the nearest line with its text would have taken
that one. The text of M71, M73, M76, M77 and M78 also occurs more than once
in its file, so these rows are followed to moved lines by hand as well.

``make mutants`` runs every row that is not waived, ``MUTANT_JOBS`` at a
time, and you run single rows with::

   MUTANT_IDS="M02 M03" dv/mutants/run.sh

A row with a test is run as described below. An equivalent row reruns the
command of its test column, which may set only the ``EQUIV_`` variables of
``dv/mutants/equiv.sh`` and must name the row itself. The row counts as
proved only when the command exits 0 and reports the row proved. A proof
that fails, is undecided or runs past ``MUTANT_PROOF_TIMEOUT`` seconds
(3,600 by default, also given to each step of ``dv/mutants/equiv.sh``)
fails ``make mutants``, as does a row with a status that is not listed
above or a proof command in another form.

The proofs of M57 and M60 are too slow for the mutant step of CI. A comment
line of the table that begins ``# outside CI:`` lists each of them with its
last measured time, and ``make mutants`` does not run them but reports each
as proved outside CI, with its time and its command, and does not count it
as run. You run them with::

   make mutants MUTANT_PROOFS=all

or by naming them in ``MUTANT_IDS``. Their times are given in the
equivalence section below.

Each row is applied to a copy of the tree without ``build`` and ``.git``,
the whole design is elaborated with slang, and the row's test runs in the
copy with ``STOP_FIRST=1`` and one compile job. A row is killed when a run
log of its test shows a failing check, a failed assertion or the cycle
watchdog of the testbench. A row that survives, does not build, runs past
``MUTANT_TIMEOUT`` seconds (1,200 by default) or ends without a result fails
``make mutants``. The summary lists every row with its result and its wall
and CPU seconds. When a row's text has moved, the run applies it at the
nearest line with the same text and says so, and when the text is gone the
row fails.

Row tests
~~~~~~~~~

Each row names the shortest test known to kill it: the build of its unit
with the least generated code and the fewest cases, set on the make command
line for the mutant run alone, so ``make test`` still runs every build and
case. You try another test on a row with ``MUTANT_TEST``::

   MUTANT_IDS=M03 MUTANT_TEST="test_core CORE_CONFIGS=8-16-6 CORE_FRAMES= CORE_CASES_8-16-6=punct_g64_r56:1" dv/mutants/run.sh

The core rows replay the first job of ``nm8_g64_z21`` on the 2-8-6 build,
and with ``STOP_FIRST=1`` the core testbench ends at the first failed check.
M03 is the exception. Its fault truncates the distance between two circulant
shifts to five bits, which matters only when the distance reaches 32, so it
needs the default code (Z = 63) and the 8-16-6 build. The two encoder rows
replay the one encode case of ``dv/mutants/stage_encode.txt`` on the 2-12-5
build. The other rows run every case of one build, except that the DMA row
runs the ``block`` bench alone and the variable-node rows leave out the
select runs. The host rows use 2-8-5, although both host builds generate the
same amount of code.

The builds of the core rows reuse the objects of ``make test_core`` through
ccache. The core test compiles every generated C++ file on its own
(``--output-groups 0``) whatever the job count, a fault changes one to three
of these files, and the mutant build uses the flags of the test, so the other
files are cache hits. ``make ci`` runs ``make test`` first. When you run
``make mutants`` alone on a fresh clone, run ``make test_core`` first, or
every core row compiles the whole model. M21 changes nearly every file even
so, because its fault renumbers the temporary signals of Verilator's DFG
pass, and it compiles the whole 2-8-6 model.

The other unit tests group the generated files by the job count, so their
mutant builds find only the objects that earlier rows of the same unit
compiled. Their rows compile the model without optimization
(``OPT_FAST=-O0``, which the variable-node test sets itself), because their
runs end within seconds. M11 stops the encoder from taking a job, and the
cycle watchdog of the staging testbench kills it after 100,000 cycles. Its
build is compiled at ``-O1``, which was chosen while only the case limit of
2,000,000 cycles ended that run.

The host rows M43 to M52 use the 2-8-5 build too. Every line drawn for the
second pipeline also acts in the one-pipeline build, so none of them needs a
build with two pipelines. The three output rows (M45, M48 and M49) replay the
one decode case of ``dv/mutants/stage_decode.txt`` on the 2-12-5 build. M48
and M49 keep ``out_hold`` asserted, so ``nbl_symllr`` never starts the init
and only the case limit of 2,000,000 cycles kills them. Like M11, their
builds are compiled at ``-O1``.

Four of the GF(256) rows act only when NM exceeds the order of the field or
when P > 6, so their tests run a 24-8 build. M56 and M62 run ``test_cnu`` at
24-8, and M59 and M66 run ``test_app`` at 4-24-8, whose GF(16) vectors are
stored whole. The three select rows fail at the 2-8-5 build of the select
test, M55 at the 12-5 build of the check-node test, and M70 on the decode
case of ``dv/mutants/stage_decode.txt`` at 2-12-5. Every one of them is
compiled at ``-O0``. M74 acts in the prefix chain that the builds of GF_PMAX
6 and below use, so it takes the core rows' replay of ``nm8_g64_z21`` on the
2-8-6 build.

.. list-table::
   :header-rows: 1
   :widths: 7 7 32 38 8 8

   * - row
     - unit
     - test
     - killed by
     - s, 4 jobs
     - s, 2 cores
   * - M00
     - host
     - ``test_host`` 2-8-5
     - check that every expected completion arrived
     - 64
     - 61
   * - M01
     - cnu
     - ``test_cnu`` 12-5
     - check of a check-node state
     - 42
     - 39
   * - M02
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_ctrl_lock``, write to unmarked variables
     - 31
     - 36
   * - M03
     - core
     - ``test_core`` 8-16-6, first job of ``et1_g64_r56``
     - check of the edge orders against the model
     - 117
     - 102
   * - M04
     - host
     - ``test_host`` 2-8-5
     - testbench watchdog
     - 90
     - 78
   * - M05
     - host
     - ``test_host`` 2-8-5
     - check of the load status of a commit
     - 16
     - 14
   * - M06
     - host
     - ``test_host`` 2-8-5
     - check of a completion status
     - 21
     - 16
   * - M07
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_code``, derivation started with entries in flight
     - 41
     - 35
   * - M09
     - host
     - ``test_host`` 2-8-5
     - check of a register read
     - 17
     - 15
   * - M10
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - watchdog, no end of commit within 10,000 cycles
     - 44
     - 37
   * - M11
     - stage
     - ``test_stage`` 2-12-5, ``stage_encode.txt``
     - watchdog, 100,000 cycles waiting for the encoder to take job 0
     - 40
     - 37
   * - M12
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_code``, entry of another row given to a request
     - 42
     - 33
   * - M14
     - dma
     - ``test_dma``, the ``small`` bench alone
     - check of read data
     - 63
     - 53
   * - M16
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_ctrl_lock``, phase-1 read of a pending variable
     - 38
     - 37
   * - M17
     - host
     - waived
     - equivalent by reasoning
     - -
     - -
   * - M18
     - cnu
     - ``test_cnu`` 12-5
     - check of a recovered message
     - 28
     - 27
   * - M20
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_ctrl``, phase 1 issued past max_iter
     - 37
     - 37
   * - M21
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_ctrl``, no check state for phase 2
     - 154
     - 147
   * - M22
     - host
     - ``test_host`` 2-8-5
     - assertion in ``nbl_host_regs``, R response changed while stalled
     - 14
     - 14
   * - M23
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - check of status and iterations against the model
     - 32
     - 36
   * - M24
     - stage
     - ``test_stage`` 2-12-5, ``stage_encode.txt``
     - assertion in ``nbl_enc``, walk out of range
     - 41
     - 45
   * - M25
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_ctrl_issue``, permutation output out of step with the slots
     - 33
     - 32
   * - M26
     - cnu
     - ``test_cnu`` 12-5
     - assertion in ``nbl_basis``, basis deltas are dependent
     - 14
     - 13
   * - M27
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_vnu``, phase 1 and phase 2 in the same cycle
     - 45
     - 36
   * - M28
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - watchdog, no verdict within 400,000 cycles
     - 59
     - 58
   * - M29
     - host
     - ``test_host`` 2-8-5
     - check of the load status of a commit
     - 20
     - 21
   * - M38
     - vnu
     - ``test_vnu`` 2-8-5, without the select runs
     - assertion in ``nbl_vnu_first``, index is not a candidate
     - 32
     - not run
   * - M39
     - dma
     - ``test_dma``, the ``block`` bench alone
     - assertion in ``nbl_dma_rd_client``, burst granted without its buffer
       space
     - 125
     - not run
   * - M41
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - watchdog, no done within 400,000 cycles
     - 119
     - not run
   * - M42
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - assertion in ``nbl_ctrl_lock``, write to unmarked variables
     - 101
     - not run
   * - M43
     - host
     - ``test_host`` 2-8-5
     - check of the offer of a waiting decode
     - not run
     - 35
   * - M44
     - host
     - ``test_host`` 2-8-5
     - check of a completion status
     - not run
     - 28
   * - M45
     - stage
     - ``test_stage`` 2-12-5, ``stage_decode.txt``
     - assertion in ``nbl_out``, retire without a finished decode
     - not run
     - 39
   * - M46
     - host
     - ``test_host`` 2-8-5
     - assertion in ``nbl_host``, command issued with an empty job table
     - not run
     - 33
   * - M48
     - stage
     - ``test_stage`` 2-12-5, ``stage_decode.txt``
     - case limit of 2,000,000 cycles
     - not run
     - 82
   * - M49
     - stage
     - ``test_stage`` 2-12-5, ``stage_decode.txt``
     - case limit of 2,000,000 cycles
     - not run
     - 90
   * - M50
     - host
     - ``test_host`` 2-8-5
     - check of the offer of a waiting decode
     - not run
     - 34
   * - M52
     - host
     - ``test_host`` 2-8-5
     - assertion in ``nbl_host_jobs``, core offered to ``nbl_out`` without a finished decode
     - not run
     - 32
   * - M54
     - vnu
     - ``test_vnu`` 8-16-6, the variable-node and select runs
     - check of a select output against the model
     - not run
     - 20
   * - M55
     - cnu
     - ``test_cnu`` 12-5
     - assertion in ``nbl_cnu_extract``, entry not found
     - not run
     - 7
   * - M56
     - cnu
     - ``test_cnu`` 24-8
     - check of a check-node state
     - not run
     - 32
   * - M59
     - app
     - ``test_app`` 4-24-8
     - check of the GF(16) products in the APP image
     - not run
     - 32
   * - M62
     - cnu
     - ``test_cnu`` 24-8
     - assertion in ``nbl_cnu_extract``, mask does not hold min(NM, q) symbols
     - not run
     - 16
   * - M63
     - vnu
     - ``test_vnu`` 2-8-5, the select run alone
     - assertion in ``nbl_rsel``, output not RSEL_LAT cycles after the input
     - not run
     - 12
   * - M65
     - vnu
     - ``test_vnu`` 2-8-5, the select run alone
     - check of a select output against the model
     - not run
     - 10
   * - M66
     - app
     - ``test_app`` 4-24-8
     - assertion in ``nbl_app``, write of a malformed vector
     - not run
     - 8
   * - M68
     - vnu
     - ``test_vnu`` 2-8-5, the select run alone
     - check of a select output against the model
     - not run
     - 12
   * - M70
     - stage
     - ``test_stage`` 2-12-5, ``stage_decode.txt``
     - check of the channel decisions against the model
     - not run
     - 18
   * - M74
     - core
     - ``test_core`` 2-8-6, first job of ``nm8_g64_z21``
     - check of the job outputs against the model
     - not run
     - 22


The two time columns are the wall seconds of each row in two runs of ``make
mutants`` on a shared 8-core machine, each started with the cache that ``make
test_core`` leaves. M38 replaced M32 after those runs, because the line of
M32 left the lane, and its first column is a run of M38 and of M36, drawn
with it for M19 and since replaced by M54, alone. M39 was drawn when the byte width of the read client got a name and M14 was
first taken for a row whose line had gone. M14 was then followed to its renamed line and stays, and
M39 stays as a later draw. Its first column is a run of that row alone on a machine with a load
average above 20. M08 and M15 left the table when the edge orders of
``nbl_code`` became one bit per entry, and M41 and M42 were drawn in their
place (seed 9, one control and one data row of the core). The rows of the
code-slot units (M00, M02 to M07, M09 to M12, M20, M22, M24, M29, M41 and
M42) were run again after that change, two at a time on a shared machine,
and each was killed by the test of its row and the check listed. The times
of the table are from the earlier runs, except for M39, M41 and M42, whose first
column is that run alone or two at a time. Before these changes, with
``MUTANT_JOBS=4`` the step took 352 seconds (1,184 seconds of CPU), and
under ``taskset -c 6,7 make mutants MUTANT_JOBS=2 VERILATOR_JOBS=1``, which
gives the job counts of a 2-core machine, 636 seconds (1,153 seconds of CPU),
with all 28 rows then in the table killed in both runs. The longest row,
M21, took 147 seconds on 2 cores. With the present table of 30 rows run and
M17 waived, the mutant step of ``.ci/run`` killed all 30 in 346 seconds on
2 cores (``taskset -c 0,1``) and in 126 seconds on 6. ``MUTANT_TIMEOUT`` also leaves
room for a core row that finds nothing in the cache, because M03 with an
empty cache took 623 seconds.

The second column of M54 to M74 comes from one run of the whole table,
``taskset -c 6,7 make mutants MUTANT_JOBS=2 VERILATOR_JOBS=1`` on 0daeb7d,
on a shared 8-core machine at a load average of about 15, after ``make
test_core`` had filled the cache for the 2-8-6 and 8-16-6 builds of the core
rows on the RTL before the count stage of ``nbl_ctrl_out``. It killed all 48
rows run in 581 seconds, with M17 waived. The longest row was M03 at 263
seconds, because the count stage had changed the model of the core since the
cache was filled. The ten GF(256) rows took 169
seconds of row wall time and 128 seconds of CPU in that run, because their
earlier runs had left their objects in the cache. Run first with no objects
of their own, one or two at a time, they took 352 seconds, so on a clean
clone they add about 3 minutes to the mutant step with 2 at a time.

The eight rows M43 to M52 were run alone with ``taskset -c 6,7 env
MUTANT_IDS="M43 M44 M45 M46 M48 M49 M50 M52" MUTANT_JOBS=2 VERILATOR_JOBS=1
dv/mutants/run.sh`` and an empty compiler cache, on a shared 8-core machine
at a load average of 7 to 9. They took 193 seconds and 286 seconds of CPU,
so they add about 3 minutes to the mutant step on 2 cores. The seven earlier
host rows were run again after the offer check was added to the host
testbench, and each was killed by the check listed.

A survivor that no test can kill is checked with::

   dv/mutants/equiv.sh M17

which takes the row's module and its mutant alone. It first asks Yosys
(``equiv_make``, ``equiv_simple`` and ``equiv_induct``) to prove by induction
that every signal of the same name in the two copies stays equal, from any
state in which they are equal, such as reset. When that fails, it builds a
miter, starts both copies from reset with every flop and memory word at zero,
and asks abc pdr to prove equal outputs on every input sequence. A proof
with every input free covers the module as connected to any environment, so
it holds in the block as well. Three variables widen the induction:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - variable
     - use
   * - ``EQUIV_CFG``
     - builds both copies at ``CFG_GF256`` with ``NBL_GF_PMAX=8``, for a line
       that the default build does not elaborate
   * - ``EQUIV_TIE``, ``EQUIV_VALUES``
     - ties the named input to each listed value in turn and proves each case
       by induction, for a mutant that only an illegal value tells apart
   * - ``EQUIV_DEPTH``
     - matches the ports alone and proves each output from the last N cycles
       of inputs, for a pipeline without feedback whose mutant changes
       internal signals that never reach an output

A tied proof holds only for the listed values, so the row's comment in the
table names them. M58 is proved with ``field_p`` tied to 4, 5 and 6, the
fields of the default build, because at NM 16 only a field below GF(16)
tells it apart. M60 is proved at ``CFG_GF256`` with ``field_p`` tied to 4
to 8 and a depth of 3 cycles, because its change fills extended entries that
no GF(16) shift reaches, and so it holds while the field stays the same over
the two cycles of the multiply.

Every proof of an equivalent row is decided by induction, so none needs abc
pdr. The times below are from two runs of ``taskset -c 6,7 env
MUTANT_IDS="..." MUTANT_JOBS=2 dv/mutants/run.sh`` on an otherwise idle
machine, one naming the eleven proofs of CI and one naming M57 and M60. The
eleven proofs of CI took 102 seconds of wall time and 192 seconds of CPU
together, so they add about 100 seconds to ``make mutants`` on 2 cores. M57
and M60 took 443 seconds together, so they run only with
``MUTANT_PROOFS=all``.

.. list-table::
   :header-rows: 1
   :widths: 8 16 40 10 10 16

   * - row
     - module
     - settings
     - s of CPU
     - s, 2 cores
     - in ``make mutants``
   * - M35
     - ``nbl_vec_pack``
     - none
     - 4
     - 6
     - yes
   * - M57
     - ``nbl_rsel``
     - ``EQUIV_CFG=CFG_GF256``
     - 442
     - 443
     - ``MUTANT_PROOFS=all``
   * - M58
     - ``nbl_vec_pack``
     - ``field_p`` tied to 4, 5 and 6
     - 15
     - 17
     - yes
   * - M60
     - ``nbl_perm_mul``
     - ``CFG_GF256``, ``field_p`` tied to 4 to 8, depth 3
     - 240
     - 242
     - ``MUTANT_PROOFS=all``
   * - M61
     - ``nbl_symllr``
     - none
     - 24
     - 25
     - yes
   * - M67
     - ``nbl_symllr``
     - none
     - 23
     - 24
     - yes
   * - M69
     - ``nbl_symllr``
     - none
     - 24
     - 25
     - yes
   * - M71
     - ``nbl_ctrl_out``
     - ``CFG_GF256``
     - 22
     - 23
     - yes
   * - M73
     - ``nbl_ctrl_out``
     - ``CFG_GF256``
     - 22
     - 23
     - yes
   * - M75
     - ``nbl_ctrl_out``
     - ``CFG_GF256``
     - 22
     - 24
     - yes
   * - M76
     - ``nbl_ctrl_out``
     - ``CFG_GF256``
     - 21
     - 23
     - yes
   * - M77
     - ``nbl_ctrl_out``
     - none
     - 2
     - 3
     - yes
   * - M78
     - ``nbl_ctrl_out``
     - none
     - 2
     - 3
     - yes

Under a load average of about 30 on six cores, three proofs at a time, the
same proofs took up to four times their CPU in wall time, M57 1,688 seconds.
The wall time limit of a proof is therefore ``MUTANT_PROOF_TIMEOUT`` and not
the 1,800 seconds that ``dv/mutants/equiv.sh`` gives each step by default
when it is run alone.

With the equivalent rows in the table, ``taskset -c 2-7 make mutants
MUTANT_JOBS=3`` on 709e57e killed all 48 rows with a test and proved the eleven
equivalent rows of CI in 1,286 seconds (1,957 seconds of CPU) at a load
average of about 15, and listed M57 and M60 as proved outside CI. ``taskset
-c 2-7 make mutants MUTANT_UNITS="vnu app" MUTANT_PROOFS=all
MUTANT_JOBS=3`` then killed the seven rows of those units with a test and
proved M35, M57, M58 and M60 in 711 seconds, with M57 at 545 seconds of CPU
and M60 at 291 at a load average of 4 to 15.

After an RTL change you bring the table up to date with one command::

   dv/mutants/redraw.sh SEED

It moves every row whose text moved to its new line, retires every row whose
text is gone, and draws for each unit as many new rows of each kind as the
unit lost, on lines that carry no row and no retired row. A new row names
its unit's whole test. Run the new rows with ``MUTANT_IDS`` and set each
one's test to the shortest test that kills it.

Continuous integration
----------------------

``make ci`` runs the steps of ``CI_STEPS`` (``test coverage mutants``) in
turn and those of ``CI_BACKGROUND`` (``formal lint elab``) alongside them,
and it fails when any step fails. The test step runs every target of ``make
test``, which includes ``make test_top2_ci`` and ``make test_top256_ci``
beside ``make test_top``, so CI runs the 31 tests of the suite on the
release build, 20 tests on the build with two pipelines (the ten written for
it and ten of the suite, on a build without line coverage) and the seven
short tests of the GF(256) build. The
three top-level suites come first in ``make test``, so that their builds,
the longest jobs of the step, start first. Make then starts the unit tests,
and the top-level runs after them, longest first. Every job count follows the number of cores that
``nproc`` reports, so the same command suits a machine of 2 cores and one of
8:

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - use
   * - ``CI_JOBS``
     - ``-j`` and the core count
     - make jobs of each step
   * - ``VERILATOR_JOBS``
     - a quarter of the cores, at least 1
     - Verilator ``-j`` of the unit builds
   * - ``TOPTB_JOBS``
     - the core count
     - Verilator ``-j`` of the top-level builds, which the longest runs
       wait for
   * - ``CORE_PARALLEL``
     - half of the cores, at least 1
     - core test cases run at once in each build
   * - ``CORE_THREADS``
     - 1
     - Verilator ``--threads`` of the core test
   * - ``MUTANT_JOBS``
     - the core count
     - mutant rows run at once, each compiled with one job

You can set any of them on the command line, for example ``make ci
CI_BACKGROUND="formal lint elab mutants"`` to run the mutants alongside the tests.

The unit testbenches of ``make test_host``, ``make test_cnu``, ``make
test_app`` and ``make test_dma`` run for seconds, so they are compiled
without optimization (``UNIT_OPT``, ``OPT_FAST=-O0``), as their mutant rows
are. The rows of the mutant step then take the objects that the test step
left in ccache. The core test makes only the frames of the cases that it
runs and that have no committed folder.

CI times
~~~~~~~~

The CI times of the README were measured by ``.ci/run`` on a clean clone.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - cores
     - commit
     - wall time and conditions
   * - 8 (``taskset -c 0-7``)
     - babb1be
     - 1,180 s with an empty HOME on a clean clone and no other job running.
       The test step took 959 s (the builds of the three top-level suites
       378 s, 572 s and 597 s), coverage 1 s and the mutant step 214 s
       (48 rows killed and 11 proved), with formal (652 s), lint and elab
       alongside. Every step passed. The commits after 39b4ca5 change
       documents only
   * - 2 (``taskset -c 0,1``)
     - 39b4ca5
     - 4,513 s with an empty HOME on a clean clone. The test step took
       3,783 s (the builds of the three top-level suites 1,072 s, 1,417 s and
       1,217 s side by side), coverage 2 s and the mutant step 722 s (48 rows
       killed and 11 proved), with formal, lint and elab alongside until
       about 36 minutes (formal 2,167 s). Every step passed. The other six
       cores ran a top-level build with five runs and ``make gate_rtl`` for
       the first 15 minutes, ``make test_stage_long`` at 8-24-8 for the first
       20 and ``make test_top2_long`` with ``make test_top256_long`` for
       15 minutes after that
   * - 2 (``taskset -c 0,1``)
     - 71cef1a
     - 7,809 s with an empty HOME and no other job running. The test step
       took 6,496 s (the builds of the three top-level suites 1,794 s,
       1,941 s and 1,389 s), coverage 2 s and the mutant step 1,311 s (48
       rows killed and 11 proved), with formal, lint and elab alongside.
       Every step passed. A run of the same tree beside two layouts took
       7,659 s with a test step of 6,510 s
   * - 2 (``taskset -c 0,1``)
     - 97f21df
     - 4,649 s with an empty HOME and no other job running. The test step
       took 3,969 s (the builds of the three top-level suites 1,371 s,
       1,621 s and 999 s side by side), coverage 1 s and the mutant step
       675 s (48 rows killed and 11 proved), with formal, lint and elab
       alongside until 4,645 s. Every step passed. About 22 GB of stopped
       synthesis and layout processes were held in memory and sent about
       9 GB to swap during the first 16 minutes, until the layout was ended,
       so a machine with free memory would be no slower
   * - 8 (``taskset -c 0-7``)
     - 5dda534
     - 2,554 s with an empty HOME on a clean clone. The test step took 2,177 s
       (the builds of the three top-level suites 1,203 s, 1,231 s and
       1,318 s), coverage 3 s and the mutant step 374 s (48 rows killed and
       11 proved), with formal, lint and elab alongside. Every step passed. A
       build of ``make gate_rtl`` ran on two of the cores for the first
       10 minutes
   * - 8
     - e033256
     - 2,940 s, the total that the project's CI recorded for that commit on
       the 8-core machine of its runs, without step times
   * - 8
     - 984255e (the tests of 97f21df)
     - 1,289 s, the total that the project's CI recorded for that commit on
       an 8-core machine, without step times

   * - 2 (``taskset``), each step alone
     - e033256
     - Each step of CI timed alone under ``/usr/bin/time`` on 2 cores of its
       own, on a machine whose other cores ran syntheses, gate-level runs and
       a layout. ``make test``: 6,256 s of wall time, 10,716 s of CPU (4.5 GB
       at most). ``make formal``: 716 s, 1,394 s of CPU. ``make lint``:
       323 s, 639 s of CPU. ``make elab``: 603 s, 670 s of CPU. ``make
       mutants`` on a tree without the test step's objects in ccache:
       1,903 s, 3,552 s of CPU, above its share in CI, whose mutant step takes
       the test step's objects from ccache (1,311 s of wall time in the run of
       71cef1a)

The 2-core time fell from 7,809 s on 71cef1a to 4,513 s on 39b4ca5, and
the 8-core time from 2,554 s on 5dda534 to 1,180 s, with no test taken out
of CI. Two changes to the top-level testbench and its
compile were made between them. The firmware tasks became the methods of one
object (section "Running the tests"), which took the test coroutine of each
top-level build from 445,496 lines to 48,526, and the build of the default
suite from 696 s of CPU and 4.5 GB to 392 s and 1.0 GB on this machine.
``tb_compile.sh`` compiles at ``-O0`` only the files that hold nothing but
test coroutines, so the evaluation loop and the sequential blocks of the
testbench module are compiled at ``-O1``, which took 11% off the CPU of a
pair of ``throughput`` runs side by side. How much of the fall comes from
the machine was not measured: the run of 71cef1a was on another machine,
and ``make test`` at ``-j4`` on this one took about 6,700 s of CPU (the sum
of its recipes), where the test step of e033256, timed alone on a shared
machine, took 10,716 s.

Tests outside CI
~~~~~~~~~~~~~~~~

CI must stay under 90 minutes on 2 cores and aims at 30 on 8, with room for
the tests that later changes add. A run of ``make test`` with every recipe
timed gave about 10,270 s of CPU before the last cuts: the three top-level
builds 778, 1,111 and 1,118 s, the runs of the release build 1,107 s, of the
two-pipeline build 2,344 s and of the GF(256) build 930 s, and the unit
tests the rest. ``make formal`` took 883 s of CPU, ``make lint`` 450 s and
``make elab`` 420 s. On 2 cores the wall time is about half the CPU time of
all steps, so the cuts below aim at CPU time. The tests below therefore run outside
CI. Each still passes, and ``make test_long`` runs them all, each in a build
folder of its own. ``make test_full`` runs ``make test`` and then ``make
test_long``. The CPU seconds are those of one run of ``make ci`` at seed 3
on a shared machine.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - tests
     - target
     - reason
   * - core test of the GF(256) build at 8-24-8, its nine cases
     - ``make test_core_long``
     - 746 s of CPU. The GF(256) top-level tests of CI run the same core at
       that build on every field, and the build 2-24-8 of CI replays
       ``nm24_g256_z8_r1`` through the core at GF_PMAX 8 and NM 24. The
       decode-only cycles and the depths of the GF(256) build are measured
       here
   * - core test at 4-24-8
     - ``make test_core_long``
     - a build at half the lanes that no shipped figure uses, with a decode of
       ``g256_r56``
   * - core test of the default build at 8-16-6, its 29 cases
     - ``make test_core_long``
     - 468 s of CPU for the 26 cases other than ``deg1_last``, ``deg1_first``
       and ``deg1_only``. The 31 top-level tests of CI run the same core at that
       build and compare every decode with the model, and the builds 4-16-5,
       2-8-6, 8-12-5 and 2-24-8 of CI keep the core test's checks of every
       iteration. The decode-only cycles and the depths of the default build
       are measured here
   * - staging test at 8-24-8 and 4-24-8 (``list8s``)
     - ``make test_stage_long``
     - 591 s of CPU at 8-24-8. ``fields256``, ``punct256``, ``short256`` and
       ``harq256`` stage every field, punctured and shortened jobs and HARQ
       pairs through the same units in CI
   * - staging test of the default build at 8-16-6 (``list6``)
     - ``make test_stage_long``
     - 415 s of CPU. Every top-level test of CI stages through the same units
       at that build, and the builds 4-8-6 (``list6s``) and 2-12-5 of CI keep
       the staging test's checks. The staging and encode cycles of the
       default code are measured here
   * - ``test_app`` and ``test_vnu`` at 4-24-8
     - ``make test_units_long``
     - 110 s of CPU, a build at half the lanes that no shipped figure uses
   * - ``mixed_fields``, ``init_slow_output``, ``init_lengths``,
       ``layer_hazard``, ``awgn_decode``, ``back_to_back``,
       ``early_stop_next``, ``throughput``, ``encode``, ``dec_enc_dec``,
       ``bubble_field_change``, ``reset_mid``, ``commit_behind_full``,
       ``short_after_long``, ``axi_err_llr``, ``axi_err_out``,
       ``axi_err_aw``, ``harq``, ``bad_code`` and ``gf256_refused`` on the
       build with two pipelines
     - ``make test_top2_long`` (``make test_top2`` runs all 40)
     - 1,305 s of CPU on a build with line coverage. CI runs each on the
       release build. Each point of ``EXPECTED_COVER_PIPES2`` is hit in CI by
       one of the 20 tests left, which are the ten written for two pipelines
       and ``small_codes``, ``read_limit``, ``degree_one_rows``,
       ``commit_after_leave``,
       ``fetch_err``, ``cpl_err``, ``axi_err_wstrb``, ``handover_bubble``,
       ``load_cpl_full`` and ``regs``
   * - line and branch coverage of the build with two pipelines
     - ``make coverage_top2``
     - line coverage more than doubled the run time of every test of that
       build, and with it the 2-core time of CI. The build of CI checks the
       same RTL without it, with its cover properties
   * - ``throughput256``, ``throughput256_g64``, ``gf256_codes``,
       ``gf128_codes``, ``mixed256`` and ``reset_mid256``
     - ``make test_top256_long`` (``make test_top256`` runs all 13)
     - about 30 minutes of CPU (section Tests of the GF(256) build)

The coverage step merges the runs of CI only, and its two reports and the
cover points of the three summaries pass on them.

Layout and gate-level checks
----------------------------

A release also passes the checks below, which run outside CI because each
takes from one to several hours. The design chapter (sections Layout and
Gate-level simulation) describes the set-up and gives the results.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - check
     - command
     - passes when
   * - layout of one unit
     - ``make pnr PNR_TOP=<unit>``
     - every signal net is routed, the detailed router reports no DRC
       violation, and the worst setup, hold, recovery and removal slack are
       zero or more at both WC and BC
   * - unit netlist unchanged since release 1.1, instead of a new layout
     - ``make eqy_release EQY_TOP=<unit>``
     - eqy proves every partition of the default build equal to that of
       ``EQY_GOLD`` within ``EQY_TIMEOUT`` seconds, and the ports and the
       connections of every RAM wrapper are the same
   * - RAM wrappers on macros
     - ``make pnr_rams``
     - the macro-mapped wrappers read back exactly what plain arrays of the
       same size read back, under random reads and writes
   * - reset from X
     - ``make gate_reset``
     - every valid and ready output and ``irq`` is known from the second
       reset cycle on and for 200 cycles after the release
   * - one decode and one encode
     - ``make gate_test``
     - both jobs of test ``gate`` complete with the status, output bytes and
       completion records of the reference model, and the netlist run prints
       the same events at the same times, the same bus cover counts and the
       same cycle count as the same test on the RTL (``make gate_rtl``)
   * - reset from X, GF(256) build
     - ``make gate_reset GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8``
     - as ``make gate_reset``, on the netlist of ``make synth SYN_LANES=2
       SYN_NM=24 SYN_GF_PMAX=8``
   * - one decode and one encode, GF(256) build
     - ``make gate_test GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8``
     - as ``make gate_test``, with the first decode and the first encode of
       case ``nm24_g256_z8_r1`` (code ``g256_z8_r1``) on the same netlist

``syn/pnr_report.py`` decides the layout check from the flow's reports. It
fails when a report, the log of a flow step, a metric, a corner, a slack of
any of the four checks or the unrouted-net count is missing or when a line
cannot be parsed. A unit without a reset flop would therefore fail for want
of a recovery path, and every unit has one. A run that the flow itself stops (an
unrouted net, a failed step) fails as well. ``make gatesim`` runs the two
gate-level checks in turn on the netlist of ``make synth`` and fails when
the netlist, the RAM list, a cell model or a simulator is missing. The data
outputs of ``gate_reset`` may stay unknown, and the check counts their
unknown bits. ``gate_test`` is bounded by the cycle watchdog of the
testbench and by ``GATE_TIMEOUT`` seconds of wall time, and a run stopped by
either fails. After the netlist run, ``gate_test`` builds the same testbench
on the RTL with ``NBL_GATE`` defined, runs test ``gate`` with the same seed,
and ``dv/tb/gate/gate_compare.py`` compares the two logs. It fails when a log
has no job result or no cycle count.

``GATE_PIPES``, ``GATE_LANES``, ``GATE_NM`` and ``GATE_GF_PMAX`` select the
netlist that ``make synth`` writes with the same ``SYN_`` values (for
example ``build/syn/nbl_top_8_24_8`` for ``GATE_GF_PMAX=8 GATE_NM=24``), and
the gate folder beside it. They give the netlist testbench, the RTL run and
the port fields the parameters of that build, and at GF_PMAX 8 the define
``NBL_GF_PMAX=8``. ``GATE_NETLIST`` and ``GATE_RAM_LIST`` name a netlist and
its RAM list in another folder.

The GF(256) checks run on a whole block reduced to two lanes (LANES 2,
NM 24, GF_PMAX 8), because the Icarus elaboration and the Verilator build of
the eight-lane GF(256) netlist need more memory than a 24 GB machine has
(design chapter, section Gate-level simulation).

``make gate_test`` builds the netlist testbench in three steps, and
``test.build.log`` in the gate folder holds the output of all three:

#. A first Verilator run reads the whole netlist, writes the plan of the
   hierarchical blocks (their makefile and argument files) and exits.
#. ``make`` verilates each block once and then the testbench,
   ``GATE_VERILATE_JOBS`` at a time (``GATE_JOBS`` unless you set it).
#. ``make`` compiles the blocks and the testbench with ``GATE_JOBS`` jobs.

Verilator's own hierarchical build is not used. Its first process stays in
memory until the last block is built, and its makefile asks for the wrapper
and the makefile of each block as two targets, which a parallel make
verilates twice. When the late copy rewrites a wrapper, the makefile of the
testbench is out of date, and the testbench run, which leaves an unchanged
makefile as it was, enters make again and again. The first build of the
reduced GF(256) netlist stopped that way at 16 levels of re-entry. Note
that every block verilation reads the whole netlist, so
``GATE_VERILATE_JOBS`` sets the memory that the build needs.

The results below were measured on the netlist of ``make synth SYN_LANES=2
SYN_NM=24 SYN_GF_PMAX=8`` on 709e57e, ``gate_test`` on two cores
(``taskset -c 0,1``). The RTL side
of the comparison is the later RTL, which differs in ``nbl_host_slots``, a
register of ``nbl_ctrl_verdict`` and a mask of ``nbl_perm`` and adds no
cycle. Peak memory is that of the largest process as ``/usr/bin/time``
reports it.

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - command
     - result
     - time and peak memory
   * - ``make gate_reset GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8``
     - passes, 225 data output bits unknown after 200 cycles
     - 3 minutes, 9.3 GB
   * - ``make gate_rtl GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8``
     - passes, 12 checks, 4,730 cycles
     - 3.8 GB
   * - ``make gate_test GATE_LANES=2 GATE_NM=24 GATE_GF_PMAX=8
       GATE_JOBS=2 GATE_VERILATE_JOBS=1``
     - passes, 12 checks, the decode done at cycle 4,358 and the encode at
       cycle 4,382, 4,730 cycles in all, and the 43 compared lines the same
       as on the RTL
     - 34 minutes, 6.7 GB

The ``gate_test`` time is that of a run without the compiler cache
(``CCACHE_DISABLE=1``), and splits as follows: the block plan 1.5 minutes,
the verilation of the 14 blocks and the testbench 25 minutes, the compile
5 minutes, the netlist run 17 seconds, and the build and run of
``gate_rtl`` 2.5 minutes. An earlier run of the same command with the
cache took 38 minutes and gave the same results. The block plan is the
largest process. The blocks took from 34 seconds (``nbl_core``) to 371
seconds (``nbl_vnu``) each, and Verilator reports from 3.8 GB to 5.5 GB
(``nbl_vnu``) allocated for each.

On the netlist of e033256, the present RTL (``make synth SYN_LANES=2
SYN_NM=24 SYN_GF_PMAX=8``), ``make gatesim GATE_LANES=2 GATE_NM=24
GATE_GF_PMAX=8 GATE_JOBS=2 GATE_VERILATE_JOBS=1`` gives the same results as
on 09ab99b below: ``make gate_reset`` passes with 225 data output bits
unknown after 200 cycles, and ``make gate_test`` passes with 12 checks, the
decode done at cycle 4,347 and the encode at cycle 4,373, 4,725 cycles in
all. Its own call of ``make gate_rtl`` was stopped when the machine ran out
of memory beside other runs, so ``make gate_rtl`` and
``dv/tb/gate/gate_compare.py`` were run again by hand on the same folder,
and the 43 compared lines are the same.

On the netlist of 09ab99b, ``make gate_reset GATE_LANES=2
GATE_NM=24 GATE_GF_PMAX=8`` passes with 225 data output bits unknown after
200 cycles, in 3.5 minutes at 9.56 GB. ``make gate_rtl`` at the same build
passes with 12 checks and 4,725 cycles. ``make gate_test`` with the command
of the table passes with 12 checks, the decode done at cycle 4,347 and the
encode at cycle 4,373, 4,725 cycles in all, and the 43 compared lines the
same as on the RTL, in 44 minutes on 2 cores with one block verilation at a
time and 6.8 GB in its largest process.

The netlists of the default and two-pipeline builds pass ``make gate_test``
with the same three build steps (design chapter, Gate-level simulation).

These netlist runs predate the firmware object of the top-level testbench
(39b4ca5), whose test ``gate`` they share. ``make gate_rtl`` of the default
build passes with that testbench, with 12 checks and 1,941 cycles as before;
``make gate_test`` has not been run on a netlist since.
