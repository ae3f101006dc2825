Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second reading of the plan added rows 13 to 15.
Rows 18 to 25 come from the review of the shared variable-node datapath and
the APP init through the lanes, made on the design chapter and the
requirements alone. Rows 26 to 32 come from a review of the same kind of the
lane that shares its recovery, counters and compaction between the two cycles
of a vector. The chapter now answers all seven. For rows 27 to 30 the RTL
already kept a safe rule, which the chapter states as built, and each of
these rows has assertions in the module that owns the rule and a cover point
that top-level tests hit. Each row gives the failing case, its severity, the
fix now in the design and the test or run that covers it. Rows 33 to 42 come
from a review of the same kind of the copies of the field size in the lanes
and ``nbl_perm``, made after the whole-block synthesis. Their fix column says
what the RTL does where that was read. Rows 36, 38 and 40 were later answered
against the RTL with assertions, and rows 36 and 38 also with the top-level
test ``bubble_field_change``. No test was written for the other rows one by
one. Rows 43 to 51 come from a review of the same kind of sections "Code
slots" (one storage for the slot tables read through two ports) and "DMA
buffers" (client buffers sized to their traffic, bursts of 2 beats) of the
design chapter, made on the chapter before the RTL was changed. Row 48 was
also shown on the RTL by the top-level test ``axi_err_wstrb`` before its fix.
Rows 52 to 55 come from the review of the plan's second decoder pipeline, made
on the plan alone before its design work. Rows 56 to 63 come from a review of
the same kind of sections "Job pipeline" and "Second decoder pipeline" of the
design chapter, made on the chapter and the requirements alone after the RTL
was written. The fix column of these rows says what the RTL does where that
was read. Rows 64 to 70 come from a read of the two-pipeline RTL and its
tests as they landed, which found gaps in the tests and the proof rather than
in the design. Rows 71 to 75 come from the review of the plan's GF(256) build,
made on the plan alone before its design work. Rows 76 to 85 come from a
review of the same kind of section "GF(256) build" of the design chapter,
made on the chapter and the requirements alone while the units were being
widened. Rows 86 to 92 come from a review of the same kind of the count stage
of the output reads. Rows 93 and 94 come from a read of the GF(256) RTL, its
tests and its mutant table as they landed. Rows 95 to 104 come from a
review of the same kind of the two front-end stages, the split search over
the sums and the field symbols of the GF(256) lane, made on the design
chapter and the requirements alone after the RTL was written. The reviewer
also checked the split search and the key rule against a direct minimum on
random vectors of every field, with no mismatch. The fix column says what
the RTL does where that was read. Rows 109 to 113 come from the review of
the plan's majority-logic mode, made on the plan alone before its design
work. Rows 114 to 129 come from a review of the majority-logic sections of
the design chapter (section "Majority-logic build", with section "Cyclic
codes" of the interface chapter), made on that text and the requirements
alone before the RTL was written. Where the rule was already in another
section of the interface chapter, the fix column says so. The tests and runs
that rows 109 to 129 name are planned and not yet written. The README lists
which tests fail today. Rows 130 to 134 come from a review of release 1.2
against the requirements and the interface chapter, with each failing case
run on the design. The tests of rows 130 to 132 and 134 failed on release 1.2
and pass with the fixes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - row
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - The job table holds four jobs on slot 1 and a fifth descriptor on slot
       2 waits unfetched. A commit into slot 2 is accepted and the fifth job
       silently decodes with the new code.
     - high
     - A job is queued from the producer-index update. A commit resolves only
       when fetching has reached the producer index sampled at the commit, and
       is refused if any job in the table then uses the slot. Validation and
       insertion are atomic with the commit.
     - ``commit_behind_full`` in the top-level testbench (load status busy,
       then BAD_CODE, the waiting jobs decode with the old code), and the
       commit cases of ``make test_host``.
   * - 2
     - One layer with Z = LANES and dc = 4 or 12. The next iteration reads the
       check-state word before phase 2 of the previous iteration wrote it and
       rebuilds c2v_old from a stale state.
     - high
     - Pending interlock on every (layer, group) check-state word from its
       phase-1 read to its phase-2 write. Edge reads go only with their
       interlocked APP read.
     - ``make test_core``: one-layer and two-layer codes with Z = LANES and
       small dc, bit-exact over several iterations, and the SVA property that
       no pending check-state word is read.
   * - 3
     - SLVERR in the middle of an LLR fetch with jobs queued leaves the
       staging RAM owned forever. SLVERR on an output-write response stops
       the next init. A write burst whose AW was accepted loses its W beats.
     - high
     - One abort path: no new transfers, read data absorbed, accepted write
       bursts completed with WSTRB = 0, staging RAM released, the job passes
       execute as a bubble and retires in order with AXI_ERR.
     - ``axi_err_llr``, ``axi_err_out`` and ``axi_err_aw`` in the top-level
       testbench, whose AXI checker counts the beats of every burst, and
       ``make test_dma`` for the DMA's side of the contract.
   * - 4
     - Reset of the block alone with reads outstanding and a half-sent write
       burst feeds stale beats into the next transfers.
     - high
     - The block's reset is also the reset of its AXI peers. Transfers
       outstanding at reset are discarded by both sides.
     - ``reset_mid`` in the top-level testbench (block and bus models reset
       together in mid-traffic, a register access in the first cycle after
       reset, then a new job), and the mid-traffic reset of ``make test_dma``.
   * - 5
     - SLVERR on the completion write of job k. If retire continues, job k
       completes zero times or twice.
     - high
     - Retire stops at job k without advancing the ring, the error status and
       interrupt are raised and fetching halts. After the clear, the record
       is written again.
     - ``cpl_err`` in the top-level testbench, and the completion-write error
       case of ``make test_host``.
   * - 6
     - A vector holds zeros at two symbols. "Lowest index holding 0" picks one
       symbol in the variable domain and another after rotation, so OK is
       reported with a failing check.
     - high
     - Every stored vector carries its designated decision, rotated with the
       list. Writers choose it by a tie rule fixed in the variable domain.
     - ``make test_core`` with frames that contain zero bit LLRs, every OK
       compared with the model's galois-checked output. SVA on the stored
       decision.
   * - 7
     - Early termination after a clean iteration leaves pending marks of the
       next iteration set, so the next job stalls, or a write of the next
       iteration lands before the verdict.
     - high
     - The first phase-2 write of iteration i+1 waits for the verdict on
       iteration i. On stop, the started work is abandoned and its marks,
       trellis buffers and lane states are cleared.
     - ``make test_core``: an et = 1 frame that converges early, followed at
       once by another job, and the SVA property on the verdict gate.
   * - 8
     - DECODE, ENCODE, DECODE: the encode holds the stage and the second
       decode cannot stage, so the core idles.
     - medium
     - Execute holds only decodes. An encode runs in the stage slot and waits
       in the job table for retirement.
     - ``dec_enc_dec`` in the top-level testbench.
   * - 9
     - An ENCODE cannot know which symbols a later DECODE with puncturing and
       shortening expects.
     - medium
     - ``punct_cols`` and ``short_syms`` are in every descriptor, ENCODE
       included.
     - ``encode`` in the top-level testbench, against the model's encoder
       with puncturing and shortening.
   * - 10
     - With edges in rank order, a column with shift difference 55 between
       layers stalls nearly every boundary by P1 + P2 + 36 cycles and the
       codeword takes about 32,300 cycles.
     - high
     - Phase-2 order puts the columns that feed the next layer first, phase-1
       order of the next layer puts them last. P1 is at most 16 cycles and P2
       at most 20. The model predicts the stall cycles.
     - ``make test_core`` measures cycles per codeword on the default code and
       compares them with the model's prediction.
   * - 11
     - A saturated competitor (true APP 150 stored as 63) minus an old message
       of 60 becomes 3 and is the check's best basis element.
     - high
     - Saturation-aware subtraction. The fixed-point format is frozen only
       after the model shows the 0.3 dB target.
     - ``make accuracy`` (outside CI). The first own-edge rule of basis
       recovery missed the target for another reason, and the second values
       r_k replaced it (see the model chapter for the figures and the frames
       run per point).
   * - 12
     - Two adds per stage leave nothing for flop overhead and clock
       uncertainty at the slow corner.
     - medium
     - At most about 1.6 ns of logic per stage, within the depth limits.
     - ``make synth`` at 400 MHz at the slow corner, unit by unit. Every
       unit meets the clock with at most 1.504 ns of logic in a stage
       (``nbl_dma``, 1.474 ns in ``nbl_vnu``), and the whole block has not
       been synthesized.
   * - 13
     - A punctured GF(64) symbol keeps indices 0 to 15 at 0 and reads the
       other 48 as saturated. If the true symbol is one of the 48, phase 2
       can never promote it, because its entry stays at the saturation value.
     - high
     - An unstored symbol reads as the largest stored LLR of its vector (the
       fill value) and no old message is subtracted from it, so an erasure
       keeps all q symbols equally likely.
     - Model unit tests of the fill value, ``make test_vnu`` on erased
       vectors, the punctured case of ``make test_core``, and a punctured
       point in ``make accuracy``.
   * - 14
     - A DECODE writes buffer X and a queued ENCODE reads X. The encode is
       staged during the decode and reads old data. Two attempts sharing a
       HARQ buffer race in the same way.
     - medium
     - Staging of a job starts only after the previous stage's HARQ write
       responses, so HARQ reads never pass HARQ writes. Other input reads may
       pass earlier jobs' writes, and firmware must wait for the earlier
       completion before reusing an output buffer as an input.
     - Interface rule (buffer ordering between jobs), and ``harq`` in the
       top-level testbench.
   * - 15
     - Firmware waits inside a code load while the completion ring is full.
       Retire stops, the job table fills, fetching stops short of the sampled
       producer index and the load never resolves.
     - medium
     - Firmware must keep consuming completions and clearing errors while
       the load status reads busy, and the firmware task does so.
     - ``load_cpl_full`` in the top-level testbench, whose load task keeps
       consuming completions.
   * - 16
     - A short decode queued behind a long one finishes while output rows of
       the long job are still unread in the APP, and the output path holds
       one job only.
     - high
     - The APP init of the next job holds its last row until the previous
       output has read every row, so a decode never starts before the
       previous output has left the APP.
     - ``small_codes`` and ``short_after_long`` in the top-level testbench,
       and the chained long and short cases of ``make test_stage``.
   * - 17
     - A converged decoder without early termination stores saturated
       competitors as, for example, 58 after the phase-2 renormalization. The
       next subtraction of an old message of SAT takes them below the
       decision, and the decoder leaves the codeword.
     - high
     - A sum that reaches SAT stays at SAT through the phase-2
       renormalization unless it is the minimum.
     - Model tests of the phase-2 saturation and of ten iterations without
       early termination on converging frames, and the default-code cases
       with early termination off in ``make test_core`` and the top-level
       tests.
   * - 18
     - Job 1's decode is done and its output waits behind job 0's writes.
       Job 2 fails in its LLR fetch and passes execute as a bubble, or is an
       ENCODE. If the init gate waits only on the job just before it, job 3's
       init overwrites the APP and the channel decisions before job 1's
       output reads them.
     - high
     - The gate follows the owner of the APP, the decode whose output has
       not yet read every row. Bubbles and encodes never own the APP. The
       chapter now states the rule that the RTL already kept.
     - ``handover_bubble`` in the top-level testbench, and ``dec_enc_dec``,
       ``axi_err_llr`` and ``short_after_long``.
   * - 19
     - N is not a multiple of LANES (for example odd N at LANES = 2). If a
       row is written only when lane LANES - 1 delivers, a partial last row
       is never written and the init hangs.
     - high
     - Init rows are padded to whole rows, so every lane delivers for every
       row. The chapter now says so.
     - ``init_lengths`` and ``mixed_fields`` (N = 180 and 279) and
       ``small_codes``. No code of the model's family has a last row of one
       symbol.
   * - 20
     - At a layer boundary the next group's new check state is valid before
       the last phase-2 vector of the previous group has entered the lane. A
       lane with one new-state register would subtract with the wrong state.
     - medium
     - The chapter now states how the check state is handed over from the
       check-node unit to the lane, as the RTL does.
     - Every default-code decode of ``make test_core`` and the top-level
       tests, bit-exact with the model.
   * - 21
     - With P1 = 16 the phase-2 lag grows by one slot, so groups before the
       last group of a layer may still write columns that the next layer
       reads first, and the boundary stall is not shown to fit the budget.
     - medium
     - The cycles per codeword are measured on the default code.
     - ``make test_core`` (30,475 cycles per codeword) and the top-level
       ``throughput`` test against 32,000 and the model's prediction.
   * - 22
     - Early termination with phase-2 work of the next iteration in flight.
       The datapath has no back pressure, so a write cannot be held back, and
       a drain that ends when the lanes are empty misses writes still in the
       write path.
     - medium
     - The phase-2 re-read waits for the verdict, and the drain ends when the
       lanes and the write path are empty. The chapter now states both.
     - ``early_stop_next`` in the top-level testbench.
   * - 23
     - The timing and area tables of the chapter described the replaced
       datapath.
     - medium
     - ``make synth`` was run on the new lane and on ``nbl_symllr``, and the
       tables give those figures.
     - ``make synth SYN_TOP=nbl_vnu`` and ``SYN_TOP=nbl_symllr``.
   * - 24
     - The chapter's register accounting of the lane contradicted itself on
       where the old and new check states are held.
     - low
     - The chapter was corrected.
     - None, the text only.
   * - 25
     - The chapter left twelve rules undefined that verification needs,
       among them the tie priority and its modulus below GF(64), the fill
       value, the cycle in which a pending mark clears, the channel-decision
       RAM arbitration between init and output, and the throttle of phase 1
       when 4 x dc is below the basis time.
     - low
     - Most are defined in the chapter "Decoding algorithm" or the interface
       chapter. They have not been checked against the design chapter one by
       one.
     - ``init_slow_output``, ``early_stop_next``, ``layer_hazard`` and
       ``axi_err_out`` in the top-level testbench reach several of them.
   * - 26
     - The chapter gives the select's digit counters both a half vector per
       cycle and a whole 3-bit digit per cycle. With half-vector counting a
       vector back to back with the next would hold the counters four cycles,
       and P1 would become 18.
     - medium
     - The chapter now says that the counters count over the whole vector,
       one digit per cycle, as the RTL does with P1 = 16.
     - ``make test_core`` measures P1 = 16 with every case bit-exact with the
       model.
   * - 27
     - With P2 = 19 a check-state or edge-RAM write that travels with the APP
       write falls in the cycle in which the next phase-2 vector reads those
       one-port RAMs.
     - high
     - The check-state word of a group is written in cycle 2 of the slot, as
       the group's last phase-2 vector enters the lanes, and the edge
       decisions in cycle 0, with the first APP run of their vector. Every
       read of the two RAMs falls in an odd cycle, so no write goes with the
       last APP run in cycle 1. The chapter now gives the slot table and both
       write cycles, as the RTL has them.
     - Assertions of ``nbl_ctrl_issue`` where it merges the requests of each
       RAM (no read and write in one cycle, which would drop the write) and
       that vectors enter in cycles 0 and 2. The cover points
       ``app_write_at_phase2_read`` and ``one_port_write_between_reads`` are
       hit by every top-level test that decodes the default code,
       ``throughput`` and ``back_to_back`` among them. A copy with the edge
       write moved to odd cycles failed ``short_after_long`` on the edge
       assertion.
   * - 28
     - The init writes of job k+1 and the reads of ``nbl_out`` for job k meet
       on the one-port channel-decision RAM, and the chapter gives no
       arbitration.
     - high
     - The init write takes the port, because a row must be written as it
       leaves the lanes. ``nbl_ctrl`` drops ``out_ready`` in that cycle and
       ``nbl_out`` holds its request, which waits one cycle at most. The
       chapter now states the rule as built.
     - The assertion of ``nbl_core`` that an init write and an output read
       never take the port in one cycle, and that of ``nbl_out`` that a held
       request keeps its row. The cover point ``output_read_held_by_init`` is
       hit by ``init_slow_output``, ``back_to_back`` and ``init_lengths``,
       which compare the output and the changed-symbol count with the
       model. A copy without the init's priority in ``out_ready`` failed
       ``short_after_long`` on the assertion of ``nbl_core``.
   * - 29
     - A decode that stops at max_iter with phase 1 of the next iteration
       already running has no drain in the chapter, so an init vector could
       meet decode vectors in the lane.
     - high
     - The walk of ``nbl_code`` ends with iteration max_iter, so no phase 1
       of a further iteration runs when the decode stops there. ``nbl_ctrl``
       stays in its drain state until both in-flight queues are empty and the
       write path has finished its last APP and edge write, offers the done
       handshake only then and accepts the next job after it. ``nbl_symllr``
       starts the init only when the core accepts the job. The chapter now
       states the drain and the hand-over as built.
     - Assertions of ``nbl_ctrl`` that no decode work is in flight outside
       decoding and that no iteration past max_iter is issued, and the
       assumptions of ``nbl_vnu`` that no channel vector enters with decode
       vectors in flight, and the reverse. The cover point
       ``init_after_max_iter_drain`` is hit by ``short_after_long``,
       ``back_to_back`` and ``init_lengths``, whose long jobs run to max_iter
       before shorter ones. A copy whose drain did not wait for the write
       path failed ``short_after_long`` on the first assertion.
   * - 30
     - The chapter does not say when the init ends, and init writes are not
       covered by the pending marks, so phase 1 could read a row before its
       init write.
     - high
     - The init ends with the write of the last row, after every other row,
       because rows are issued in order and every channel vector takes 9
       cycles in the lane. ``nbl_ctrl`` leaves its init state in the next
       cycle, and phase 1 reads the APP 5 cycles after the last init write at
       the earliest, so the marks need not cover the init. The chapter now
       states both.
     - Assertions of ``nbl_core`` that the init ends only with every earlier
       row written and that a decode reads only rows that the init of its job
       has written. The cover point ``decode_read_after_init`` (a decode read
       within 8 cycles of the last init write) is hit by every top-level test
       that decodes, ``init_lengths`` and ``short_after_long`` among them. A
       copy whose init rounded N down to whole rows failed ``init_lengths``
       on the second assertion, at the missing last row of a code of 279
       symbols.
   * - 31
     - The chapter states the one-parity rule for every vector, but init
       vectors enter in either parity.
     - low
     - The chapter now states the rule for decode vectors only, as the RTL
       checks it, and gives the spacing of channel vectors.
     - Every test that runs an init, with the assertion active.
   * - 32
     - Nine rules are left undefined, among them where the parity is counted
       from, the cycle in which a pending mark clears, the field that
       ``nbl_out`` keeps across a field change, and the throttle of phase 1
       when 4 x dc is below the basis time.
     - low
     - The chapter now defines nine rules: where the slot cycle is counted
       from, the cycle in which an APP or check-state mark clears, the field
       that the core and ``nbl_out`` keep for an output across a field
       change, the throttle of phase 1 when 4 x dc is below the basis time,
       the latency of a channel vector in the lane, the cycles in which phase
       1 and phase 2 are decided, which writes the verdict gates, the idle
       lanes of a partial group, and the partial last row of the output. The
       review named the first four, and the other five were taken from what
       the chapter left open about the lane.
     - Assertions of ``nbl_ctrl`` (no vector refused by a check node),
       ``nbl_ctrl_issue`` (entry cycles), ``nbl_ctrl_verdict`` (no write
       before the verdict, lane outputs matching their windows),
       ``nbl_ctrl_lock`` (no read of a pending mark, the window
       unchanged between decision and issue), ``nbl_vnu`` (latency of a
       channel vector) and ``nbl_out`` (no decode ends before the previous
       output has been read). The cover point ``phase1_held_by_check_nodes``
       is hit by ``small_codes``, ``init_lengths`` and ``short_after_long``.
       ``mixed_fields`` changes the field at every job, and ``init_lengths``
       and ``mixed_fields`` end outputs with partial rows, bit-exact with the
       model.
   * - 33
     - If a copy loaded from the field of the staged job rather than from the value the field register takes next, a job staged during a decode would change the lanes' field under the running decode.
     - high
     - The copies load ``field_next`` of ``nbl_ctrl``, which is the job's field in the cycle a decode is accepted in the idle state and the register's own value otherwise, so a copy equals the register in every cycle after the first clock of reset. The chapter states the rule.
     - Every decode of ``make test_core`` and ``make test_top``, bit-exact with the model, with the assertion of each unit at every vector entry. No assertion compares a copy with the register in every cycle.
   * - 34
     - A channel vector entering in the cycle after the accept needs staging reads before the accept, and a done handshake and an accept in one cycle could let init rows overwrite rows that the previous output has not read.
     - high
     - Entry in the cycle after the accept does occur: with copies that followed the register one cycle late, the unit assertion fired in ``make test_core``. The accept cannot fall in the done cycle, because ``nbl_ctrl`` accepts a job only in its idle state. The pending-mark timing of the init gate against the done handshake was not analysed for this review.
     - ``init_slow_output``, ``short_after_long`` and the cover point ``output_read_held_by_init``.
   * - 35
     - Output row reads through ``nbl_perm`` after its copy changed to the next job's field would convert the previous job's symbols in the wrong field.
     - high, if it applied
     - Output reads bypass ``nbl_perm``: ``nbl_ctrl_out`` takes the bank data directly with a field of its own, loaded from the field register while ``nbl_ctrl`` offers the done handshake.
     - ``mixed_fields`` and ``init_slow_output``, bit-exact with the model.
   * - 36
     - A failed job passing execute as a bubble could reload the field of the output while the previous output is still running.
     - high, if it applied
     - It cannot happen. ``nbl_host_jobs`` offers a job to the core only if it is a decode whose status is still OK, and moves a failed job past execute and retirement with its own pointers, so a bubble takes neither the job handshake of ``nbl_ctrl`` nor the retire handshake of ``nbl_out``. The output field of ``nbl_core`` loads only while a decode offers its done handshake, and the next done needs an init that holds its last row until the output has read every row. The field of ``nbl_out`` loads only on a retire handshake in its idle state. The field register of ``nbl_ctrl`` does change when the decode after the bubble is accepted, but output reads bypass the lanes and ``nbl_perm`` (row 35). The RTL of ``nbl_host_jobs``, ``nbl_symllr``, ``nbl_ctrl``, ``nbl_core``, ``nbl_ctrl_out``, ``nbl_out`` and ``nbl_top`` was read for this answer.
     - ``bubble_field_change`` in the top-level testbench passes failed GF(16), GF(32) and GF(64) jobs next to outputs of the other fields, with write responses late and then with W beats taken slowly, and every output and record matches the model. Its cover point ``bubble_during_output`` (a failed job or an encode passing execute while ``nbl_out`` takes or runs an earlier output) is hit 4 times by ``bubble_field_change`` and 12 times over the suite, ``handover_bubble`` among the other tests. The assertion of ``nbl_core`` that every output row is converted with the field of the decode that wrote it, from its read to its response (against a copy of the job's field kept in simulation from the job handshake to the done handshake), those of ``nbl_host_jobs`` that only decodes with status OK reach the core and ``nbl_out``, and those of ``nbl_top`` in row 38, which fail if anything but the decode that ``nbl_out`` retires takes the done handshake while its rows are read. A copy whose output field follows the field register stops on the assertion of ``nbl_core`` in ``bubble_field_change`` at the first row converted in the wrong field. An assertion that compared each row only with the row before it missed that copy, because the field changed before the first row was read, and only the scoreboard found its five wrong outputs.
   * - 37
     - The field of the output could take the next job's field if the accept fell in the done-handshake cycle.
     - medium
     - The output field samples the register's output in the done state, and the register changes only on an accept in the idle state, so the two cannot meet.
     - ``mixed_fields``, bit-exact with the model.
   * - 38
     - ``nbl_out`` masks with the field of the job it retires, which could differ from the job whose rows it reads under AXI backpressure.
     - medium
     - It cannot differ. ``nbl_out`` loads its field from the job at the retire handshake and keeps it until it reports the retire, and every row read and response falls in between. A decode is offered to the core only after every job before it has entered retirement, so ``nbl_out`` always takes the last decode that finished, and the next decode cannot finish before the last row has been read. Backpressure on AW, W or B keeps ``nbl_out`` in its run state and holds back its row reads through the beat credit, and it changes neither field. A decode that finishes while the last output write is still open loads the core's field only after every row of that output has been masked.
     - The assertions of ``nbl_top`` that ``nbl_out`` takes the decode whose rows the APP holds, with that decode's field, and that every output row read and response belongs to it. They count the decodes accepted, finished and retired in simulation only. ``bubble_field_change`` (write responses 3,000 to 4,000 cycles late, then W beats taken 5% of the time) and ``mixed_fields``, bit-exact with the model. The cover point ``field_change_during_output`` (a decode of another field accepted while an output runs) is hit 5 times by ``bubble_field_change``, 13 by ``mixed_fields`` and 68 over the suite.
   * - 39
     - A flow that flattens the core merges identical copies back into one register, which brings back the failing path.
     - medium
     - ``syn/rams.tcl`` keeps every unit a module of its own in ``make synth``, and ``make pnr`` lays out one unit at a time. No check counts the field flops in a netlist.
     - ``make synth`` of ``nbl_top`` (outside CI), whose worst path no longer starts at the field register.
   * - 40
     - The unit assertions compare a copy with its input only when a vector enters, while the field is used for up to 44 cycles after entry.
     - medium
     - Each unit now also asserts that its copy does not change while it holds work that uses it. ``nbl_vnu`` checks it for 12 cycles after a decode vector and 9 after a channel vector enters, from the counts its assumptions already keep. ``nbl_cnu`` checks it while a row is open, in the extractor, counted as pending, in the basis constructor or offered as a state, with a one-bit mark of the open row. ``nbl_perm`` checks it while either valid pipeline holds a request. The counts and the mark sit in the assertion sections, so no logic was added to the design. The field register changes only on an accept, after the drain.
     - ``make test_vnu`` (13,994 checks) and ``make test_cnu`` (13,931), whose runs change the field between groups of GF(16), GF(32) and GF(64) records, ``make test_core`` (454 checks in four builds) and all 25 tests of ``make test_top``, with no failure and the assertions on. No copy with a faulty field register was run against these assertions.
   * - 41
     - The copies have no reset and load every cycle, so they are unknown until the first clock edge in reset.
     - low
     - The register in ``nbl_ctrl`` resets to 6, and the copies take that value at the first clock edge while reset is held.
     - ``make gate_reset`` on the netlist with the copies passes, and a VCD of the run shows all 17 copies (51 flops) at 6 from the first clock edge in reset.
   * - 42
     - The chapter leaves undefined which event loads the field, the reset values, the earliest entry after the accept, the field source of ``nbl_enc``, ``nbl_symllr`` and ``nbl_code``, the handling of stale edge decisions of a larger field, and a synthesis rule that keeps the copies apart.
     - low
     - Partly answered in rows 33 to 41. The others are not yet defined in the chapter.
     - None.
   * - 43
     - Each read port of the slot storage selects one of 384 entries of 20 bits from a registered 9-bit address, so one address bit drives thousands of select inputs, and the chapter gave no timing for the select.
     - medium
     - No change to the plan. The address register feeds only the select, and the entry is registered at its output, so the stage holds the select and the buffering of the address alone. On the netlist of ``make synth SYN_TOP=nbl_host`` OpenSTA reports 0.469 ns of logic and +1.816 ns of slack from the address to the entry register, with five buffer levels on the address (design chapter, section Synthesis results). No whole-block synthesis, which would add the wires between the units, has been run.
     - ``make synth SYN_TOP=nbl_host`` (outside CI).
   * - 44
     - A code of 5 block rows, 24 columns and Z = 63 with 96 entries needs 40 check-state words and 768 edge words, more than the RAMs hold (32 and 720).
     - medium
     - No change: the commit refuses it with CHECK_ROWS (5 x 64 = 320 check rows, above 256) before it reaches EDGES (96 x 64 = 6,144, above 5,760). A build with fewer entries per slot refuses it with ENTRIES first.
     - The code-loading cases of ``make test_host``, which include this code in every build.
   * - 45
     - The copy reads the shadow table after the checks. A shadow write in between would put a table into the slot that the checks never saw.
     - medium
     - No change: every shadow register and ``CODE_COMMIT`` refuse writes while ``LOAD_STATUS`` reads BUSY, which lasts from the commit to the end of the derivation and so covers the copy. The design chapter now says so.
     - ``test_commit_rules`` of ``make test_host`` (``CODE_GEOM`` and ``CODE_COMMIT`` refused while busy) and the assertion of ``nbl_host_slots`` that no shadow register is written during a commit.
   * - 46
     - Statements of the chapter outside section "Code slots" still described the old design: the entry select for ``nbl_enc`` in ``nbl_top``, the 9,600 flops of ``nbl_host`` and the synthesis rows.
     - low
     - The chapter marks the old figures as measured before the change and gives the new ones next to them (sections Synthesis results and Reduced builds).
     - ``make synth`` and ``make pnr_synth`` of ``nbl_host`` and ``nbl_code`` (outside CI).
   * - 47
     - The chapter left undefined which jobs hold a slot against a commit, the order of the reasons when a slot is not built, the table layout that the readers rely on, what a flush does to the credits and buffers of the walk, the depth of the encoder's buffer, whether an entry that no commit wrote can be read, and what a build outside the envelope does.
     - low
     - Section "Code slots" now states each: a job holds its slot from validation to its completion record, also after an AXI error; reason SLOT is checked first; only checked tables are written, so rows are sorted and none is empty; a flush or a new job clears the request stage, the valid lines and the buffers, and with them the credits; the encoder keeps four entries in flight or buffered; a reader asks only below the entry count of a valid slot; ``nbl_host_table`` stops elaboration outside 1 to 4 slots and 1 to 96 entries.
     - The assertions of ``nbl_host`` (reads inside a valid code), ``nbl_code_walk`` and ``nbl_enc_walk`` (credits, every response taken, entries of the requested row), the SLOT cases of ``make test_host`` 8-16-6-2-48 and the lint of that build.
   * - 48
     - A combining decode with HARQ write-back takes SLVERR on an LLR read while the HARQ buffer is full. The LLR client goes on delivering beats until its whole request ends, the rate matcher walks on for thousands of cycles, the HARQ read issues new bursts and the write-back writes the HARQ buffer in host memory with strobes set after the error. A write-back error leaves the LLR and HARQ reads issuing in the same way.
     - high
     - A DMA client shows its error to its unit as a level two cycles after the response and issues no further burst. ``nbl_ratemat`` stops its walk, cancels its other streams in the same cycle and releases the staging RAM in the next. A cancelled write client sends the beats of its claimed bursts with WSTRB = 0. The interface chapter (section Errors) states the bounds at the ports: no new AR or AW of the failed job after cycle 1 of the error response, and at most 2 W beats with a strobe set after it.
     - Top-level test ``axi_err_wstrb`` (failed 3 of 40 checks before the fix, passes at the seed of ``make test_top``), with its cover point ``zero_strobe_beats``, the assertions of ``nbl_dma_rd``, ``nbl_dma_wr``, both clients and ``nbl_ratemat``, and the stage test, which checks the cancels in the cycle the error shows.
   * - 49
     - The chapter said a completion record gets one burst of 2 beats, the smallest that ``nbl_dma_burst`` builds, while a write client claims a burst only with all its beats. A one-beat record could then never be claimed, and 2-beat bursts from an odd beat could cross 4 KB.
     - medium
     - No change to the RTL. ``nbl_dma_burst`` cuts every request into bursts of 1 to ``MAX_BURST`` beats that end at a boundary of ``MAX_BURST`` beats or at the end of the request, so a record is a burst of one beat and no burst crosses 4 KB. The chapter now says so.
     - The edge cases of ``make test_dma`` (length and alignment on every client, 4 KB crossings), the assertions of ``nbl_dma_burst``, and every top-level test, each of which waits for its completion records.
   * - 50
     - The chapter counted the staging window of the next job as 29,600 cycles, which includes the 756-cycle init of the job before it. The window is that job's decode, about 28,830 cycles, so the longest read round trip that keeps staging in time is about 406 cycles, not 417.
     - low
     - The chapter gives the corrected window and round trip.
     - None by test. The top-level test ``back_to_back`` (read latency 100 to 300 cycles) stages each next job well inside the decode.
   * - 51
     - The DMA text leaves undefined whether W follows AW order and may lead its AW, the IDs of the clients, whether BREADY is always high, whether a completion waits for every write response of its job, the status when a read and a write of one job both fail, the order of a HARQ read after an earlier write-back to the same buffer, and the cycle from which the reset count starts.
     - low
     - Partly answered. The interface chapter gives one AXI ID per client, the completion record after the responses of all write bursts of the job, a job that starts staging only after every HARQ write of the previous job has its response, and the release of reset on the second rising edge after ``rst_n`` rises. The W order, the lead of W over AW, BREADY and the status of a double failure are not yet stated.
     - None.
   * - 52
     - Job 4 (GF(64)) finishes on core 0 and starts its output, and job 6 (GF(16)) is given to core 0 under the overlap rule. The output of job 4 is read with the field of job 6, and with the completion ring full the record of job 4 later takes the iterations and status of job 6.
     - high
     - The core's status and iterations go into the job's entry at the done handshake, and the symbols changed and an output error when ``nbl_out`` ends the write. Records are built from the entry alone. ``nbl_out`` latches the field and core of its job when it takes it, and each core converts its rows with the field it latched at its own done handshake.
     - Top-level test ``fields_cpl_full`` at PIPES = 2 (fields alternating on both cores, completion ring full, a failed and retried completion write), and the assertions of ``nbl_top`` that each output row is read with the field of the decode that wrote it, per core.
   * - 53
     - Early termination on. Job B on core 1 converges early and then holds core 1 until job A on core 0 retires, while job C waits staged, so alternating hard and easy frames give about 1.3 times one core.
     - medium
     - Output follows the order in which cores finish, and a core is free once ``nbl_out`` has read its rows. Only records wait for older jobs. The front end starts a decode about every 9,900 cycles (the rate matcher stages one beat in 16 cycles), so two cores reach nearly twice one core only for decodes longer than about 19,800 cycles, and early-terminated frames are paced by the front end. The README lists this.
     - Top-level test ``et_alternate`` at PIPES = 2.
   * - 54
     - Job 6 is staged while core 0 writes the output of job 4 under AXI backpressure and core 1 is empty. The lowest free core is core 0, where the init of job 6 waits on the output read.
     - medium
     - A staged decode goes to an empty core first, and to the core whose output is being read only when no core is empty.
     - Top-level test ``dispatch_beside_output``, whose five rounds each give a staged decode to the empty core while the other core's output is held by backpressure. Its cover point ``dispatch_beside_output`` must count at least 4 in that run, which the test and ``make test_top2`` check (5 at seeds 3 and 5). The assertion of ``nbl_host_jobs`` that no decode goes to a held core while a core is empty also covers it.
   * - 55
     - The select in front of ``nbl_out`` and the channel-vector fan-out span both cores. Their delay is mostly wire, which synthesis before placement does not show, and the two-pipeline block is never laid out whole.
     - medium
     - Each gets one register stage in the PIPES = 2 build.
     - ``make synth SYN_PIPES=2`` (outside CI) and every test of ``make test_top2``, which runs with both stages.
   * - 56
     - Section "Job pipeline" said a finished decode waits until the previous job has "left retirement". Read as its completion record, an early-terminated job 2 on core 1 waits for job 1 on core 0, whose output waits for job 2, and the block deadlocks. Read as the last W beat, a write error of job 2 arriving while ``nbl_out`` works for job 1 fails the wrong job.
     - high
     - Wording only. ``nbl_out`` takes its next output only after the write response of the last burst of the current one, so an error of the write client always belongs to the output being written. The chapter now says so.
     - Top-level tests ``axi_err_out_cores`` and ``et_alternate`` at PIPES = 2, and ``axi_err_out`` at both builds.
   * - 57
     - A combining decode is taken by a core while its HARQ write-back still waits for responses, and a SLVERR then arrives. The staging RAM would be released under ``nbl_symllr``, and the chapter has no way to stop a core.
     - medium
     - No change. ``nbl_ratemat`` reports a decode staged only once every write-back burst has its response, so a staging error never arrives after the init has started. The chapter now says so.
     - Top-level tests ``stage_err_busy`` at PIPES = 2 and ``harq``, ``axi_err_wstrb`` at both builds.
   * - 58
     - The requirements cap the SRAM at 380 kbit, and the two-pipeline build holds 694,752 bits.
     - medium
     - No change to the design. The plan applies the limit to the one-pipeline build, which holds 374,592 bits, and the second core adds exactly its own memories. The README lists the two-pipeline figure against the limit.
     - ``make synth`` and ``make synth SYN_PIPES=2``, whose ``ram_lib`` line sums the RAM wrappers (outside CI).
   * - 59
     - Section "Job pipeline" said at most one job is in execute, which both builds break: two cores decode at once, and an encode passes execute while a decode runs.
     - low
     - The chapter now says at most one decode is in each core, and jobs without a core pass execute and wait for their completion.
     - The assertions of ``nbl_host_jobs`` per core (a decode only to an empty or reading core, done only from a busy core), and the top-level tests ``commit_core1`` and ``dec_enc_dec_dec`` at PIPES = 2, which show from the bus that two decodes run at once.
   * - 60
     - The chapter justified three code ports with a load of 28,800 reads per 30,000 cycles, while a core reads one entry per circulant.
     - low
     - The figure was wrong in the other direction from the review's. Each core reads one entry per window of each stream, 14,400 in a default-code decode, which ``make test_core`` counts, so one port shared by two cores would be busy about 95 % of the time. The chapter gives that figure and keeps three ports.
     - ``make test_core`` (code reads per decode) and ``commit_unused`` at PIPES = 2, which derives edge orders while both cores decode.
   * - 61
     - The chapter said an output error releases the core within the row count, but beats of bursts whose address was accepted still wait for WREADY.
     - low
     - The chapter now bounds the release by the row reads plus the W stall of the claimed bursts.
     - Top-level test ``axi_err_out_cores`` at PIPES = 2 with write backpressure.
   * - 62
     - The chapter said the output register costs one cycle per beat, which reads as a credit count that was not raised.
     - low
     - The credit is kept at one beat of rows, and the chapter now gives the cost, about 95 cycles per default-code output, and why it does not reach the throughput.
     - Top-level test ``throughput2``.
   * - 63
     - The chapter left undefined which core's hold and frontier gate the init in its handshake cycle, whether the row response select follows a tag or ``out_core``, whether the last init row passes the channel register with its data, when an encode frees the stage, whether a commit waits for an empty core, the status precedence of a double failure, and the outcome when two jobs share an output buffer.
     - low
     - Partly answered. The chapter now states the first five as built: ``nbl_symllr`` issues its first read four cycles after the handshake, the select follows ``out_core``, which changes only after the last response, the last row carries its flag through the register, an encode frees the stage when its codeword is written, and a commit derives during decodes. The interface chapter now says the order of writes to the buffers of different jobs is free. The status precedence is as the interface chapter gives it for one pipeline and was not restated.
     - The assertions of ``nbl_symllr`` (no row issued before the output of its core read it) and ``nbl_top`` (output rows only from ``out_core``, channel vectors to one core at a time) in every top-level test at PIPES = 2.
   * - 64
     - A unit of the staging path stops answering (rate matching, encoder, symbol LLR or the output write). The stage testbench waits for its case limit of 2,000,000 cycles, about five minutes a case on the 8-16-6 build, and again in every later case. While the testbench left the retire-core input of ``nbl_out`` unconnected, its runs hung for 15 minutes.
     - low
     - The stage testbench times every wait on a unit and fails the run after 100,000 cycles, naming the case and the stage that stopped. Every other testbench already ended on a cycle bound of its own.
     - ``make test_stage`` (8,879 checks, longest wait 9,798 cycles). Hangs planted in copies of ``nbl_out``, ``nbl_symllr``, ``nbl_ratemat`` and ``nbl_enc`` were each ended by the watchdog with the stopped stage named, and mutant M11 is now killed by it.
   * - 65
     - ``commit_core1`` passed with the two decodes after its commit on one core, so a build that served a new code from one core only, or ran the decodes one after the other, would have passed it.
     - low
     - No change to the design. The test now requires the second decode to stage before the first output starts and its output to follow the first sooner than its iterations take at the lane rate, and both outputs are compared with the model.
     - Top-level test ``commit_core1`` at PIPES = 2 (the second output 1,583 cycles after the first at seed 3, against a bound of 3,840 and about 6,480 on one core).
   * - 66
     - ``dispatch_beside_output`` was hit about twice over the whole of ``make test_top2``, so a change that broke the dispatch beside an output read could pass by missing it.
     - low
     - No change to the design. The directed test runs five rounds, each holding the output of one core by write backpressure while the other core's decode is staged and run.
     - Top-level test ``dispatch_beside_output`` at PIPES = 2, which fails below 4 hits in its own run (5 at seeds 1, 3, 5 and 7).
   * - 67
     - The host unit test at PIPES = 2 checked only the decodes that were taken and counted dispatches beside an output read, so a job table that held a decode back from the core whose output ``nbl_out`` read still passed. Mutant M50 showed it.
     - low
     - No change to the design. The host testbench checks the offer in every cycle in which a decode waits at execute with no offer held: it must be made exactly when a core may take it, to the lowest empty core or else to the core being read.
     - ``make test_host`` at every build (the offer checked in 2,975 to 5,369 cycles a build at seed 1), and mutants M43 and M50.
   * - 68
     - With two pipelines CI ran 25 of the 37 top-level tests, and the other 12 ran only when named.
     - low
     - ``make test_top2`` runs the whole suite and the tests written for two pipelines, and ``EXPECTED_COVER_PIPES2`` requires every cover point of the suite.
     - ``make test_top2`` in ``make test`` and ``.ci/run`` on 2 cores.
   * - 69
     - Task ``progress2`` of the host proof had its bound raised from 32 to 40 cycles after an induction failure that was not traced.
     - low
     - No change to the design. The counterexample started from a state that no run from reset reaches (several jobs waiting for the stage unit, while fair channels leave at least 9 cycles between insertions). Invariants of fair channels are now proved inside the task, and ``progress2`` proves 32 cycles.
     - ``make formal_host`` (task ``progress2``).
   * - 70
     - With every channel answering within 2 cycles the two cores never run decodes at once, so neither the progress proof nor the fair random run of the harness saw a younger decode finish first.
     - medium
     - No change to the design. The harness parameter ``CORE_WAIT`` lets a fair core hold its done report. Task ``progress2slow`` (``CORE_WAIT`` = 10) proves 47 cycles, and its trace at 46 shows the younger decode written out first for 8 cycles.
     - ``make formal_host`` (task ``progress2slow``) and ``make test_host_fv`` runs 2-8-0 and 2-8-1-10-47, which count both finish orders and fail without either.
   * - 71
     - The plan said both that an unstored symbol reads as the largest stored LLR and that it stays saturated in u. Read the first way with the old message subtracted, an unstored x with c2v_old(x) = 45 and fill 20 becomes the best symbol by 25. Read the second way, a fully punctured GF(256) column keeps the 24 lowest indices as its support forever.
     - high
     - The algorithm chapter states one rule: an unstored symbol reads as the fill value, passes the phase-1 subtraction unchanged, and phase 2 adds c2v_new to it, so the support can move. The model and ``nbl_vnu`` implement it at every field.
     - Top-level test ``punct256`` (a fully punctured block column of ``nm24_punct_g256_z21`` on random codewords, bit-exact with the model) and the core replay of the punctured GF(256) case in ``make test_core`` at 8-24-8. ``make accuracy ACC_CODE=g256_r56 ACC_OPTIONS="--punct 1"`` with 5,000 frames per point, in which the fixed point is 0.338 dB from floating point at FER 1e-2 and misses the 0.3 dB target (README, Known issues).
   * - 72
     - A GF(16) code on the NM = 24 build: the select must keep 24 of 16 symbols, the mask cannot have 24 bits set, and 8 list entries carry undefined LLRs and deltas into the trellis, where a 0 becomes a min1 of 0 and enters the basis.
     - high
     - Every unit and the model keep NM_eff = min(NM, q) entries. The unused list entries are written as 0, every reader ignores them, and ``nbl_cnu_extract`` sends no deviation for a slot beyond the list.
     - ``make test_vnu``, ``make test_app`` and ``make test_cnu`` at NM 24 with GF(16) vectors (``test_app`` with noise in the unused entries), ``make test_core`` at 8-24-8 and 4-24-8 (GF(16) and GF(32) cases), and the GF(16) and GF(32) decodes of the top-level test ``fields256``, all with the vector-form assertions on.
   * - 73
     - The plan said only "under 100 minutes on 2 cores" for CI with the GF(256) tests added, where the requirements aim at half an hour.
     - medium
     - CI keeps its aim of half an hour on 8 cores and stays under 100 minutes on 2. It runs lint and elaboration of the GF(256) build, the widened units' tests and short top-level runs on it, and the long runs are make targets outside CI, named in the README.
     - .ci/run timed on a clean clone on 8 cores and on 2 cores (README).
   * - 74
     - PIPES = 2 with GF_PMAX = 8 was offered but never synthesized, with 3,072 bits per cycle on the channel-vector fan-out between two cores of 715,736 bits of SRAM each.
     - medium
     - ``nbl_top`` refuses PIPES = 2 with a GF_PMAX above 6 at elaboration, with its reason.
     - ``make elab``, whose elaboration of that configuration must fail with the check's message.
   * - 75
     - The channel scaling at p = 7 would be frozen on an accuracy run of a GF(256) code, which never uses p = 7.
     - low
     - The 0.3 dB rule is also required on ``g128_r56``, a GF(128) code of the reference shape, before the rule at p = 7 is frozen. The rule chosen (no scaling at any p) came from short fixed-point runs that compared it with a halved sum at both fields.
     - ``make accuracy ACC_CODE=g128_r56`` and ``make accuracy ACC_CODE=g256_r56``, 5,000 frames per point, in which the fixed point is 0.053 dB and 0.060 dB from floating point at FER 1e-2 (README).
   * - 76
     - At GF(256) a basis pass that reads 8 table entries per cycle takes 33 cycles alone, which pushes the basis latency past 60 cycles and the busy time per row above 4 x dc for dc below 16, and if the pass length followed the build, the default code on the GF(256) build would pay it too.
     - high
     - The second-value pass reads 16 entries per cycle at P = 8 and skips the parts of the table that the job's field leaves empty. The basis latency is 60 cycles at GF(256) and 42 at GF(64) on that build.
     - ``make test_cnu`` at 24-8 (every row of dc 16 or more within 4 x dc cycles) and ``make test_core`` at 8-24-8: 31,354 cycles of decode on ``g256_r56`` and 30,598 on ``g64_r56``, against 32,000.
   * - 77
     - The chapter said that the output rows, the slot exponent in ``CODE_DATA`` and the window exponents of ``nbl_ctrl`` keep 6 bits in every build, so a GF(256) decision 0xC1 would leave the core as 0x01.
     - high
     - These paths follow ``nbl_pkg::P_MAX``, 8 bits in the GF(256) build, and the chapter now says so. The output-row signals of ``nbl_top`` had a fixed width of 6 bits in the RTL as well, and were widened before any GF(256) test ran.
     - Top-level tests ``gf256_codes``, ``gf128_codes`` and ``fields256`` (output bytes compared with the model) and ``make test_core`` at 8-24-8.
   * - 78
     - A compile with NBL_GF_PMAX at 8 and a configuration at GF_PMAX 6 elaborated, with package types of 8 bits and core types of 6, and a unit synthesized alone without the define would carry mismatched widths silently.
     - medium
     - ``nbl_top`` and ``nbl_core`` refuse at elaboration any compile whose envelope differs from max(6, GF_PMAX). The host validates fields against ``CFG.GF_PMAX``, and every make target that builds GF_PMAX 8 sets the define from the build. Units synthesized alone below ``nbl_core`` carry no check of their own.
     - ``make lint`` (builds 8-24-8 and 4-24-8) and ``make elab`` (the GF(256) build elaborates). No run elaborates a mismatched compile on purpose.
   * - 79
     - A GF(256) code submitted to the default build: p = 8 cannot be written into a 3-bit field and reads back as 0, and firmware could not tell which fields a build takes.
     - medium
     - The commit refuses the table with BAD_CODE (p below 4 or above GF_PMAX), and a job on the slot completes with BAD_CODE. ``CONFIG`` already gave LANES, NM and GF_PMAX, and the new ``BUILD`` register gives LANES, NM, GF_PMAX and PIPES in one word. The register layout is unchanged: p and the exponent have a byte each.
     - The top-level test ``gf256_refused`` in ``make test_top`` and ``make test_top2``, and ``make test_host`` (p of 7, 8, 9 and 15 and the largest exponents at every build, ``BUILD`` read back).
   * - 80
     - The chapter said that the default build's netlist is the release's by construction, but the NM_eff logic is new in the units and q comes from a 3-bit field that synthesis cannot bound.
     - medium
     - The chapter now says that ``make synth`` measures the default build. The NM_eff logic and the added stages are generated only where NM exceeds 16 or P exceeds 6.
     - ``make synth`` of the default build against release 1.1 (README, section Memory and results).
   * - 81
     - The GF(256) build holds 788,312 bits of SRAM, twice the 380,000 bits of the requirements.
     - medium
     - None in the design. The plan applies the 380,000-bit limit to the default build, and the README lists the GF(256) build's memories beside the default build's, with the excess as a known issue.
     - ``make synth SYN_GF_PMAX=8 SYN_NM=24`` (its RAM line).
   * - 82
     - The envelope in symbols, rows and edges seemed not to bound the RAM depths: 91 circulants at Z = 63 (5,733 edges) and 7 layers at Z = 36 (252 rows).
     - low
     - No change. The commit counts check rows and edges per group of LANES (rows x ceil(Z/LANES) x LANES and circulants x ceil(Z/LANES) x LANES), so both tables are refused (5,824 edges and 280 rows).
     - ``make test_host`` (91 circulants at Z = 63 refused with the edge reason, and five layers of Z = 63 refused).
   * - 83
     - No synthesis or timing result was given for the GF(256) build, whose lane adds stages to a P1 already at its limit.
     - medium
     - The units were synthesized and timed alone at the GF(256) build, and the whole block twice. The first whole-block run showed -0.188 ns from an APP RAM into the output reads of ``nbl_ctrl_out``. A count stage at P > 6 with a prefix tree fixed it, and the second run meets 400 MHz with +0.327 ns of worst slack (design chapter, section "GF(256) build"). P1 and P2 are 19 and 22 at P = 8. Stages of the lane hold up to 1.967 ns of logic at P = 8 in the whole block, over the budget of about 1.6 ns with positive slack, and are listed in the README.
     - ``make synth SYN_TOP=<unit> SYN_GF_PMAX=8 SYN_NM=24`` and ``make synth SYN_GF_PMAX=8 SYN_NM=24``.
   * - 84
     - The define that sets the field envelope is a second source of configuration beside the configuration struct.
     - low
     - None. A package takes no parameter, and type parameters for ``entry_t``, ``geom_t`` and ``job_t`` on every module that carries them would add three type parameters to about twenty modules. The elaboration checks of row 78 tie the define to the struct.
     - As row 78.
   * - 85
     - At p = 8 the LLR and HARQ streams grow from 567 to 756 beats, so the read round trip that staging tolerates within one decode shrinks from about 406 to 305 cycles.
     - low
     - No change. Staging takes 12,108 cycles at the GF(256) build against a decode of about 31,000.
     - ``make test_stage`` at 8-24-8 (staging of ``g256_r56``) and ``make test_core`` (decode cycles).
   * - 86
     - With the count stage of ``nbl_ctrl_out`` at GF(256), the text did not say which cycle the channel decisions of a row are taken in, and an init write to the single-port channel-decision RAM one cycle after an output read could seem to replace them.
     - medium
     - The chapter now says that the stage registers the channel decisions with the APP row, both taken from the RAM outputs in the cycle after the read as before, so the write in the next cycle cannot reach the row.
     - ``make test_top256`` (every decode with an overlapped init checks its symbols-changed count against the model) and ``make test_core`` at 8-24-8, where ``nbl_core`` asserts that init and output never take the port in one cycle.
   * - 87
     - The whole-block timing paragraph put the prefix tree in the glue of ``nbl_top`` while the unit list places ``nbl_ctrl_out`` in ``nbl_core``.
     - low
     - The paragraph now says that the row of the timing report covers the logic outside the listed units, which includes ``nbl_ctrl_out``.
     - ``make synth SYN_GF_PMAX=8 SYN_NM=24`` (its path report names ``u_core/u_out``).
   * - 88
     - The added cycle slows each beat of output at GF(256), which the text stated only for two pipelines, and the figure given there (95 cycles) did not match the 79 output beats of the default code.
     - low
     - Both places now give about 79 cycles for the 79 beats, and the GF(256) bullet says that the output still runs ahead of the init that trails it.
     - ``throughput256`` and ``throughput256_g64`` in ``make test_top256`` (31,381 and 30,626 cycles per codeword with the stage).
   * - 89
     - The init rule said in one place that row r waits until the output has read row r and in another until it has received it, 4 cycles apart at GF(256).
     - low
     - The rule now says received (the response), which is what ``nbl_out`` gives as its frontier.
     - ``make test_top256`` and ``make test_top`` (``nbl_symllr`` asserts that no row is issued before the output has received it).
   * - 90
     - The init text gave 9 cycles for a channel vector through the lane, which is 12 at P = 8.
     - low
     - The text now names INIT_LAT (9, or 12 at P > 6).
     - ``make test_vnu`` at 8-24-8.
   * - 91
     - "P > 6" for the count stage did not say whether the build's GF_PMAX or the compile's envelope decides it, and a compile with envelope 8 and GF_PMAX 6 would change the default latency.
     - low
     - The stage follows CFG.GF_PMAX, and ``nbl_top`` and ``nbl_core`` refuse at elaboration a compile whose envelope differs from max(6, GF_PMAX) (row 78), so that compile does not exist.
     - ``make elab`` and ``make lint`` (builds 8-24-8 and 4-24-8).
   * - 92
     - The default build's figures were measured on 63bd40c, before the count stage, so they are not tied to the changed RTL.
     - low
     - The stage is generated only when GF_PMAX exceeds 6. ``make synth`` of the default build on cf8fda0, with the stage, gave 890,912 cells, 112,302 um2, 91,909 flop bits, 374,592 SRAM bits and +0.661 ns, so the default netlist did not grow (README, section Measured results).
     - ``make synth`` of the default build, ``make test_core_long`` at 8-16-6 (output reads answer after 3 cycles, asserted in ``nbl_ctrl_out``).
   * - 93
     - A default build ignored bit 3 of ``CODE_GEOM.P``, so a table written with p = 12, 13 or 14 committed as GF(16), GF(32) or GF(64) and its jobs decoded with OK. An exponent with bit 14 or 15 set was likewise taken modulo 64.
     - medium
     - Every build holds the four bits of P, and a commit refuses a p outside 4 to GF_PMAX with reason FIELD. Below GF_PMAX 8 a ``CODE_DATA`` write that sets bit 14 or 15 stores the exponent as 63, which the commit refuses with reason RANGE. The slots gain no bit, and ``nbl_host`` alone grows by 1 flop bit.
     - ``make test_host`` (every p from GF_PMAX + 1 to 15 on loaded and empty slots, with jobs on them afterwards, and the saturated exponents) and the top-level tests ``gf256_refused`` (p = 12 to 15 on the default build, then a decode and an encode on the refused slot end BAD_CODE) and ``regs``.
   * - 94
     - Twelve mutant rows proved equivalent (M57, M58, M60, M61, M67, M69, M71, M73, M75 to M78), and M35 before them, had been taken out of the table, although a row may leave it only when it does not build or its line is gone.
     - medium
     - The rows are back with the status ``equivalent`` and the ``dv/mutants/equiv.sh`` command that proves each. ``make mutants`` reruns eleven of the proofs and fails unless each proves. M57 and M60 take 4 to 9 minutes each, so CI reports them as proved outside CI with their last time, and ``MUTANT_PROOFS=all`` runs them.
     - ``make mutants`` (48 killed, 11 proved, M17 waived) and ``make mutants MUTANT_UNITS="vnu app" MUTANT_PROOFS=all``.
   * - 95
     - The chapter said that ``nbl_vnu`` keeps the new state one cycle longer, which read as a register loaded at each phase-2 entry would give the last phase-2 vector of a group the next group's check state in cycle 5, when phase-2 vectors enter four cycles apart across a group boundary.
     - high if built as read
     - The RTL copies the new state and its edge position into a second register one cycle after the entry, which holds them through cycle 5, and the chapter now says so.
     - ``throughput256`` and ``throughput256_g64`` (every group boundary of ``g256_r56`` and ``g64_r56`` over 10 iterations, bit-exact with the model), ``make test_top256_ci`` and the core build 2-24-8 of ``make test_core``.
   * - 96
     - At ``VNU_LAT`` 17 the chapter did not give the cycle of the y_n write to the one-port edge RAM, and its rule of the default build (with the first APP run) would put it on a read cycle.
     - high if built as read
     - The chapter now says the write falls in an even cycle and the port reads in odd cycles only. An assertion in ``nbl_ctrl_issue`` fails any cycle with both a read and a write.
     - The assertion in every GF(256) run of ``make test`` (core build 2-24-8, ``make test_top256_ci``).
   * - 97
     - The depth limits of the chapter (P1 16, P2 20, basis 44) do not hold at P = 8, and the chapter gives no GF(256) limit, no GF(256) cycles per codeword and no depth of the window queues of ``nbl_ctrl`` against the longer P1 and P2.
     - medium
     - The default build keeps those limits. The GF(256) build is bound by the target of 32,000 cycles per codeword, which the README gives with the model's prediction. A queue too short for the longer depths would stall and cost cycles only. The chapter was not extended with queue depths.
     - ``throughput256`` and ``throughput256_g64`` in ``make test_top256`` (31,383 and 30,752 cycles per codeword, within 0.5% and 0.6% of the model at P1 21 and P2 24).
   * - 98
     - The GF(256) section said the slot and schedule are those of the default build, while ``VNU_LAT`` 17 moves the output cycles of both phases and the cycles of the APP writes.
     - medium
     - The chapter now gives the output cycles (1 and 3) and the APP write cycles (1 and 2) at ``VNU_LAT`` 17.
     - The assertions of ``nbl_ctrl`` and ``nbl_vnu`` in the GF(256) runs of ``make test``.
   * - 99
     - One paragraph said that ``nbl_rsel`` takes the field symbols from the lane, another that its counters still decode the field.
     - medium
     - ``nbl_rsel`` takes the symbols on its port ``field_set``, and the synthesis paragraph now says so.
     - ``make test_vnu`` (``tb_rsel`` drives ``field_set`` from its field, and the lane builds at 8-24-8 and 8-16-6) and ``make synth SYN_TOP=nbl_vnu SYN_GF_PMAX=8 SYN_NM=24``.
   * - 100
     - "INIT_LAT does not change" contradicted ``INIT_LAT`` 12 at P = 8.
     - low
     - The chapter now says the two front-end stages add nothing to ``INIT_LAT``, which is 12 from the three stages of the select and the compaction.
     - ``make test_vnu`` at 8-24-8 (``nbl_vnu`` asserts ``INIT_LAT`` and ``VNU_LAT``).
   * - 101
     - The key rule left open whether a sum of exactly SAT is the clipped or the unclipped sum, which give different keys when the minimum is SAT.
     - medium
     - The RTL compares the unclipped sum w with SAT, and the chapter now says so.
     - ``make test_vnu`` at 8-24-8 (select outputs compared with the model, and assertions that compare the split search and the keys with the whole ones).
   * - 102
     - The chapter said the minimum of u_raw takes two cycles at P > 6 (it takes three, cycles 2 to 4), that the collected vector is held two cycles more (it passes one more register stage), and that the recovery takes the old state of the next vector (the vector two cycles later).
     - low
     - The chapter now states each as built.
     - ``make test_vnu`` at 8-24-8.
   * - 103
     - The chapter did not say that a code of a smaller field on the GF(256) build has the same depths.
     - low
     - The chapter now says so.
     - ``fields256`` in ``make test_top256_ci`` (every field on the GF(256) build).
   * - 104
     - The unit row of ``nbl_vnu`` came from RTL older than the lane it describes, and the whole-block path of 1.967 ns predates the registered decision. The reviewer also asked whether the 30,681 cycles of the busy-cycle paragraph and the 30,475 of the latency paragraph are different quantities.
     - low
     - The paragraph below the unit table now gives the RTL of each figure and the lane as described (9e38ade, +0.551 ns). The whole-block paragraph names its RTL (82bd7fc). The two cycle figures were not reconciled in the chapter.
     - ``make synth SYN_TOP=nbl_vnu SYN_GF_PMAX=8 SYN_NM=24``.
   * - 105
     - The reduced layout build of ``nbl_host`` at GF_PMAX 8, two slots of 48 entries, was run by no configuration of ``make test_host``, so its layout would have had no test behind it.
     - medium
     - ``HOST_CONFIGS`` gains 8-24-8-2-48. Its first run failed on a testbench assumption of four slots (the GF(256) commit went to slot 2, which a build of two slots refuses); the testbench now commits into the last slot of the build and restores it.
     - ``make test_host`` (8-24-8-2-48).
   * - 106
     - The fallback layout of ``nbl_app`` at LANES 2 with GF_PMAX 8 had no unit test at that build.
     - medium
     - ``APP_CONFIGS`` of CI gains 2-24-8 (32 s).
     - ``make test_app`` (2-24-8).
   * - 107
     - The digit counters of ``nbl_rsel`` decoded the field register again in their second cycle (1.737 ns of logic at GF_PMAX 8). A register of the symbols must always agree with ``s1_field``, which the keep rule and the stage-3 decode still read.
     - medium
     - At P > 6 ``nbl_rsel`` registers ``field_set`` in the same cycle as ``s1_field`` loads ``field_p``, from the lane's symbol register that loads beside its field register.
     - ``make test_vnu`` (``tb_rsel`` and the lane at 8-24-8, bit-exact with the model), ``make test_top256``, ``make synth SYN_TOP=nbl_vnu SYN_GF_PMAX=8 SYN_NM=24``.
   * - 108
     - Copies of ``s1_valid`` and ``s1_digit`` that feed the counters could differ from the originals (the copies have no reset), and synthesis could merge them back into one flop, which would leave the fanout in place.
     - medium
     - The copies load in every cycle, two assertions compare them with ``s1_valid`` and ``s1_digit`` in every cycle after reset, and each copy's process carries ``keep``, which Yosys honours (a four-copy module kept four flops where ``keep`` on the net alone did not). The flop bits of the lane in ``make synth`` count the copies.
     - ``make test_vnu``, ``make test_top256`` (assertions on), ``make synth SYN_TOP=nbl_vnu SYN_GF_PMAX=8 SYN_NM=24`` (flop bits).
   * - 109
     - The engine's clock is closed after reset. In cycle t the dispatcher hands it a cyclic job, and the same edge sets the registered enable. The integrated clock gate passes its first edge a cycle later, so the engine never captures the job, the job never finishes and every later completion waits. The first commit after reset loses the core's derivation request the same way, and ``LOAD_STATUS`` reads BUSY for good.
     - high
     - The enable register of each gate loads the unit's wake input, which is work pending outside the unit, not a completed transfer. Every request into a gated unit is a level held until the unit takes it on its own clock, and the unit's ready outputs are its registers ANDed with the enable register, so they read 0 while it is gated. The design chapter (section "Clock gating") gives the rule for the core, ``nbl_mlgd``, the slot storage and the shadow table.
     - Top-level tests ``ml_first`` (a cyclic decode and a commit as the first actions after reset and after a long idle gap) and ``ml_back_to_back`` (a cyclic decode dispatched in the cycle the previous one leaves), and the assertion that no transfer into a gated unit completes in a cycle whose closing edge its gate stops.
   * - 110
     - On CFG_GF256_ML, n = 255, rho = 16 and k = 170 need 16 + 85 = 101 entries. The commit accepts the table, and an ENCODE reads coefficients from entries that do not exist and completes OK with wrong parity.
     - high
     - The commit refuses rho + (n - k) above ``SLOT_ENTRIES`` with reason ENTRIES. The LFSR has min(SLOT_ENTRIES - 1, 2^GF_PMAX - 2) stages, 95 at CFG_GF256_ML and 62 at CFG_ML.
     - Top-level test ``ml255_codes`` on CFG_GF256_ML (that table refused with reason ENTRIES and the slot keeping its old code), and the other refusals in ``ml_refused``.
   * - 111
     - One information symbol per cycle puts the feedback multiply inside a one-cycle recurrence. With a log table, an exponent addition modulo 255 and an antilog table it is about 22 gate levels, about 3.4 ns at the slow corner, beyond the 2.5 ns cycle.
     - medium
     - The encoder converts g(x) to polynomial form once per job, when it loads it. Each tap is a polynomial-basis multiplier by the constant in its register, fed by the multiples of the feedback by alpha^b that every stage shares, about 9 gate levels by count.
     - ``make synth SYN_TOP=nbl_enc`` at GF_PMAX 8 with the stage of the LFSR below about 1.6 ns of logic, and the encodes of ``ml_codes`` and ``ml255_codes``, whose codewords galois checks against H.
   * - 112
     - Lists kept as growing scores saturate at the top. With 6-bit scores and rho = 16, a wrong decision at 30 and the right symbol at 0 both reach 63 by iteration 7 and then tie, where the unbounded decoder switches at iteration 8. Such lists would also break the requirement that every stored reliability vector has a zero minimum and no negative entry.
     - medium
     - Each list stores deficits against its decision: the decision at 0 and every other entry 0 or more. The rules for votes, renormalization and saturation are those of "Decoding algorithm" (section "Majority-logic decoding"), under which saturation touches only unlikely symbols.
     - Cases of ``tb_mlgd`` that drive a deficit to saturation and change a decision, against the model, and the assertion of ``nbl_mlgd`` that every stored list holds 0 at its decision and no negative entry.
   * - 113
     - With floor(16/rho) checks a cycle, rho = 12 at n = 63 moves 12 edges a cycle and a pass takes 63 cycles, against a budget of ceil(63 x 12 / 16) + 8 = 56.
     - low
     - A pass is budgeted at ceil(n / F) cycles plus at most 8 of fill. The length-31 reference code takes rho = 4 or 8. The design also holds F at 4 below rho = 4 (F = min(floor(16/rho), 4)), which changes no reference code.
     - ``tb_mlgd`` measures every pass of every reference code and of a rho = 12 code against ceil(n / F) + 8.
   * - 114
     - CFG_GF256_ML, L = 95. An encode of the (255, 175) code leaves its last parity symbols in stages 0 to 14 after the output shifts. The next encode on that slot takes that parity into stage 15 in its first division cycle, and its parity is wrong. An encode of a (255, 215) code after it also keeps the old coefficients in stages 15 to 54.
     - high
     - The encoder clears the state and the coefficient of all L stages in the first cycle of the coefficient load, and the division starts after the last coefficient. An assertion of ``nbl_enc`` checks that every stage below L - (n - k) holds 0 from the clear to the end of the division.
     - ``ml_enc_seq``, and the encodes of ``ml255_codes``.
   * - 115
     - A DECODE on the (255, 175) code with short_syms = 40, punct_cols = 1 and combine = 1: the reviewer found no size, order or packing of its buffers and no refusal. On (15, 7) with short_syms = 8 or 7 the division would take k - short_syms = -1 or 0 cycles.
     - high
     - The rules were in the interface chapter, in sections "Descriptors", "Memory buffers" and "Validation and status", which the reviewer did not have, and the design chapter named the wrong section for them. They give the LLR buffer as the n - short_syms transmitted symbols, parity first, the HARQ buffer as n symbols, the output as the k - short_syms information symbols from position n - k, refuse punct_cols other than 0 and short_syms of k or more with BAD_CODE, and allow ``combine``. The design chapter now names those sections, its ``nbl_ratemat`` and ``nbl_host`` rows cite them, and it states that the division takes at least one cycle. "Cyclic codes" now points to the sections.
     - ``ml_short`` (short_syms = k - 1 and k), ``ml_punct``, ``ml_harq``.
   * - 116
     - A QC and a cyclic decode finish in cycle d. The core goes first, so ``done_rsp`` of ``nbl_mlgd`` waits to d + 1. If the engine cleared busy when it raised ``done_rsp``, its enable is 0 in d + 1, the job table takes the result at d + 1 while the gate stops the engine's edge, and ``done_rsp`` is taken again when the gate opens: a second completion. ``out_rsp`` and ``tap_req`` can be seen twice the same way.
     - high
     - A gated unit keeps busy at 1 until every valid that it sends has been taken, or dropped for a response: the done handshake, the last output response and the last tap request. An assertion of ``nbl_core`` and ``nbl_mlgd`` checks that every valid they send implies the enable register.
     - ``ml_mixed`` (cover point ``ml_finish_with_core``), ``late handshakes`` in ``tb_mlgd``.
   * - 117
     - GF(16) at CFG_ML: zero has no code in power order. A zero decision in a product gives the exponent e instead of 0, a satisfied check (S_i = 0) votes z_j + alpha^(-e) instead of z_j, and a flag taken from stored syndromes can read S_i = alpha^0 as 0 and report OK.
     - medium
     - Zero is the all-ones word of the array in every field (63 at CFG_ML, 255 at CFG_GF256_ML), and every exponent path carries a zero flag. A product with a zero decision is 0, a check with S_i = 0 votes z_j, and the flag is the OR of the sums in polynomial form, taken before the log table. Two assertions check the flag and the zero code of a stored syndrome.
     - ``zeros`` in ``tb_mlgd``.
   * - 118
     - (255, 175) with short_syms = 40: positions 215 to 254 receive 16 votes a pass, and nothing kept their known zero. If one changed while every syndrome was 0, OK would be reported for a word that is not a codeword of the shortened code.
     - medium
     - The vote pass writes the lists of the shortened symbols back as it read them and never writes their decisions, so they stay 0 through the job. An assertion checks it. Section "Majority-logic decoding" must give the model the same rule.
     - ``shortened symbols`` in ``tb_mlgd``, ``ml_short``.
   * - 119
     - (15, 7) at F = 4 has a lane 15 in the fourth cycle, and n = 63 at F = 2 a lane 63. Lane 15 reads a list slot never written (X after reset) and writes it back, firing the list assertion, and with addresses taken modulo n it updates symbol 0 twice.
     - medium
     - A lane past n - 1 is invalid. It writes nothing, feeds neither the flag nor an assertion, and its addresses are not wrapped. The init writes every list word whole, with an empty list in the slots past n - 1.
     - ``last lanes`` in ``tb_mlgd``, and every reference code there.
   * - 120
     - The ML port is busy rho + 2 cycles a decode, and as a third port on the 384 entries it costs about 7,660 2:1 multiplexers. The output read of 8 lanes from 255 entries of 8 bits costs about 16,300 more at CFG_GF256_ML, with 8 antilog tables, while the 16 read ports and 16 antilog tables of the passes idle during an output read.
     - medium
     - The taps load through the encoder port, granted to ``nbl_mlgd`` ahead of ``nbl_enc``, whose request waits as on the code port, so an encode waits at most rho cycles for each cyclic decode that starts. A port of its own, as first planned, would be an idle copy of a 384-entry select. The output reads the decisions through LANES of the syndrome-pass read ports and LANES of the vote-pass antilog tables, and the channel decisions one word of LANES symbols a row.
     - ``ml_enc_port``, ``late handshakes`` in ``tb_mlgd``, ``make synth SYN_TOP=nbl_mlgd``.
   * - 121
     - Min-max on the default code takes about 4 cycles an information bit, and the length-63 code about 3.8 (k = 37). Leakage, the gated core and SRAM included, and the clock of about 11,900 ungated flop bits do not depend on the mode, and the target needs them well under a tenth of the Min-max energy a bit. The LFSR (744 flop bits) and ``nbl_symllr`` were ungated.
     - medium
     - The budget counts leakage. The design chapter gives the arithmetic (4.03 and 3.83 cycles a bit, so at most about 10.5 % of the Min-max power) and lists the target as at risk until ``make power`` has measured the idle block with every gate closed. The LFSR and the vector datapath of ``nbl_symllr`` now run behind gates of their own.
     - ``make power`` on CFG_ML, and the gate assertions of ``nbl_enc`` and ``nbl_symllr`` in the top-level tests of the mode.
   * - 122
     - A read of ``CODE_DATA`` accepted while a ``CODE_DATA`` write waits two or three cycles for the shadow gate, and a write to ``CODE_STEP`` or ``CODE_GEOM`` while a commit waits for its fetch point or folds n x s, had no stated outcome.
     - medium
     - The register file performs one access at a time, so the read returns the entry at the incremented index, and the interface chapter says so in "Requests that meet". The writes were already refused with SLVERR while ``LOAD_STATUS`` reads BUSY (section "Writes that are refused" lists ``CODE_STEP``), so ``CODE_STEP`` follows the rule of the QC geometry. "Requests that meet" now names them.
     - ``ml_shadow_meet``.
   * - 123
     - The engine was given about 4,300 flop bits. Arrays and taps are 4,142, the other tap registers about 400 more, and pointers and about 7 pipeline stages several hundred, about 5,000 to 6,000, so the ungated flops are about twice the engine, not nearly three times.
     - low
     - The chapter now counts about 5,500 flop bits at ML_NM 4 and 5-bit deficits, and about 4,600 at the ML_NM 3 and 4-bit deficits that the algorithm chapter fixed, so the ungated flops are two to three times the engine, and rechecks the 8,000 um2 budget by count against the measured ``nbl_host_table``: about 6,000 to 7,000 um2 expected, a small margin. No synthesis was run.
     - ``make synth SYN_TOP=nbl_mlgd`` on CFG_ML.
   * - 124
     - At CFG_ML (6 exponent bits) a tap with e_t = 64 would be truncated to 0 and decode another code, where saturation to 63 would be refused with RANGE.
     - low
     - No change in the rule. ``CODE_DATA.EXPONENT`` of every entry was already stored as 63 below GF_PMAX 8 when bit 14 or 15 is set, and refused with RANGE (interface chapter, section "Register fields"). "Cyclic codes" now says that taps and coefficients follow it.
     - ``ml_refused`` (a tap and a coefficient with exponent 64).
   * - 125
     - GF(16), s = 7, F = 4: the offsets f x s were 0, 7, 14 and 6, and the advance of the row exponent needs 4 x 7 mod 15 = 13, which none gives.
     - medium
     - The tap load makes the offsets for f = 1 to 4, lane f adds offset f and the advance adds offset F, in both passes.
     - ``steps`` in ``tb_mlgd``.
   * - 126
     - n = 17 over GF(256), rho = 16, s = 0: the tap load takes 18 cycles and the init 12, so the first syndrome pass would start on taps not yet loaded.
     - medium
     - The first syndrome pass starts after both the last tap with its derived values and the last init write, and an assertion checks it.
     - ``short code`` in ``tb_mlgd``.
   * - 127
     - The start and end of a pass were not defined, the fills (5, 7 and 8) were one cycle more than the stages, and the vote pass of CFG_GF256_ML sat exactly at the bound of 263.
     - low
     - A pass is measured from its first read to its last write: ceil(n / F) + 4 cycles for a syndrome pass and + 6 or + 7 for a vote pass, within the bound of + 8. The control starts the next pass one cycle after the last write, and the (255, 175) budget is recomputed with that cycle (5,675 cycles at the bound against 5,890).
     - ``pass bound`` in ``tb_mlgd``, ``ml255_throughput``.
   * - 128
     - The model of the clock-gate latch was written as continuous logic, which Yosys reads as a combinational loop and Verilator -Wall reports as UNOPTFLAT, so the waiver of a latch did not match.
     - low
     - The latch is an ``always_latch`` inside ``nbl_clock_gate``, and ``make elab`` waives that one latch as the latch of a clock gate.
     - ``make lint`` and ``make elab`` of both builds.
   * - 129
     - Jobs Q1, Q2 and C1: Q2 waits in the one staging RAM for the core for about 32,000 cycles, so C1 cannot stage and ``nbl_mlgd`` idles, where the chapter said that both engines run at once.
     - low
     - The dispatch text and the interface chapter ("Jobs" and "Requests that meet") now state the limit and that interleaving the kinds keeps both engines busy. A cyclic decode does not pass a staged one, because that needs a second staging RAM.
     - ``ml_mixed`` (orders Q, Q, C and Q, C, Q).
   * - 130
     - GF(64), Z = 8, a 2 x 5 table whose second block row holds only its diagonal entry, commits with OK. Its DECODE fires "CNU lanes 11111111 have no state for phase 2", and without assertions the output is wrong. A first row of degree 1 does the same, and a 1 x 2 table of one entry hangs its decode and every job behind it.
     - high
     - A phase-2 group start also waits while an earlier one is still on its way to the VNU input, because the check nodes show that group's state until it is handed over there. The check-node count holds the rows that no phase-2 group start has claimed, and an assertion checks that a claim always finds a row.
     - ``degree_one_rows`` at PIPES 1 and 2, the ``nm8_deg1_*`` cases of ``make test_core`` and the ``deg1_*`` cases of ``make test_core_long``.
   * - 131
     - A combining DECODE on a GF(64) slot fails on its first HARQ write-back burst (or late in its LLR or HARQ read), and a DECODE on a GF(32) slot follows. The walk of the rate matcher stays set after the abort and fires "walk out of range" in the next job's first SETUP cycle.
     - medium
     - The rate matcher ends its walk in the cycle of the error. Assertions check that a walk runs only in a running job and that no write-back beat is left at the end of a job.
     - ``axi_err_stage_next`` (twelve rounds), and the error runs of joined cases in ``make test_stage``.
   * - 132
     - With fetching disabled, an ENCODE on slot 0 and ``CONFIG.JOBS`` DECODEs on slot 1 wait in the ring, and a table is committed into slot 0. The ENCODE completes before the fetch point, and the commit reads OK, where the job was queued at the commit.
     - high
     - The commit remembers every job on its slot that is in the job table at the commit or enters it before the fetch point, and refuses with SLOT_IN_USE on any of them.
     - ``commit_after_leave`` at PIPES 1 and 2, and ``test_commit_completed_jobs`` in ``make test_host``.
   * - 133
     - Every unit layout took ``rst_n`` as a false path, where it is the synchronized reset, and ``make synth`` turned recovery and removal off, so no run timed the release of the reset.
     - medium
     - The false path stays only on ``rst_n`` of ``nbl_top``. A unit's ``rst_n`` has a reset-tree budget of 50 to 800 ps, and ``make synth`` builds the reset trees and reports recovery, removal and the arrival at every unit port.
     - ``make synth`` of the default, two-pipeline and LANES 2 GF(256) blocks, and ``make pnr`` of ``nbl_ctrl``, ``nbl_ratemat``, ``nbl_host`` and ``nbl_out``.
   * - 134
     - ``make accuracy`` returned 0 whatever the gap, so a run that missed the 0.3 dB target or did not bracket FER 1e-2 passed.
     - low
     - The command exits with 1 on a judged gap above the target, an unbracketed judged crossing, or no judged pair.
     - ``test_accuracy_command_fails_on_a_miss`` and ``test_frames_and_accuracy_commands`` in ``make test_model``.
