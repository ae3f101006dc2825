Interface
=========

Kamsack-LDPC is a decoder and encoder that you drive through descriptors in
host memory. You place a descriptor in the submission ring and advance the
producer index. The block fetches it, checks it against the code slot that it
names, moves its data over the AXI4 master and writes one completion record
per descriptor, in order, to the completion ring. Registers are on AXI4-Lite.
Codes are loaded at run time into one of four code slots through a shadow
table (fewer in a build for layout, see Ports and parameters). The arithmetic of decoding and encoding is defined in "Decoding
algorithm". This chapter covers everything that is seen at the ports.

Ports and parameters
--------------------

The top module is ``nbl_top``. Every port belongs to the clock ``clk``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``clk``
     - input
     - ``logic``
     - the only clock
   * - ``rst_n``
     - input
     - ``logic``
     - active-low asynchronous reset
   * - ``lite_req``
     - input
     - ``lite_req_t``
     - AXI4-Lite slave, request channels (AW, W, AR and the B and R ready)
   * - ``lite_rsp``
     - output
     - ``lite_rsp_t``
     - AXI4-Lite slave, response channels (B, R and the AW, W and AR ready)
   * - ``axi_req``
     - output
     - ``axi_req_t``
     - AXI4 master, request channels (AW, W, AR and the B and R ready)
   * - ``axi_rsp``
     - input
     - ``axi_rsp_t``
     - AXI4 master, response channels (B, R and the AW, W and AR ready)
   * - ``irq``
     - output
     - ``logic``
     - level interrupt, high while an enabled interrupt status bit is set

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - description
   * - ``CFG``
     - ``nbl_pkg::CFG_DEFAULT``
     - configuration struct ``nbl_pkg::cfg_t`` (LANES, NM, GF_PMAX, SLOTS,
       SLOT_ENTRIES, PIPES and the bus widths)
   * - ``lite_req_t``, ``lite_rsp_t``
     - ``nbl_pkg::lite_req_t``, ``nbl_pkg::lite_rsp_t``
     - AXI4-Lite structs, 12-bit address and 32-bit data
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``nbl_pkg::axi_req_t``, ``nbl_pkg::axi_rsp_t``
     - AXI4 structs, 32-bit address, 128-bit data and 4-bit ID

The default build has LANES = 8, NM = 16, GF_PMAX = 6, SLOTS = 4 and
SLOT_ENTRIES = 96. Supported builds have LANES of 2, 4 or 8, NM of 8, 12 or
16 and GF_PMAX of 5 or 6. The GF(256) build has LANES = 8, NM = 24 and
GF_PMAX = 8 with one decode pipeline, and is also built at LANES = 4. It is
compiled with the define ``NBL_GF_PMAX`` set to 8, which sets the field
envelope of the shared package. A build for layout can hold fewer code slots
(SLOTS of 1 to 4) and fewer entries per slot (SLOT_ENTRIES of 1 to 96). The
slot field of descriptors and registers keeps its width in every build, and
what such a build cannot hold is refused as described under Code loading and
Validation and status. The field order of the structs is given in the shared
package ``nbl_pkg``.

The majority-logic mode, which release 1.2 does not build, adds the field
MLGD to the configuration struct. A build with MLGD = 1 also decodes and
encodes cyclic codes (section Cyclic codes). Its builds are ``CFG_ML`` (LANES = 8, NM = 16, GF_PMAX = 6,
PIPES = 1, MLGD = 1) and ``CFG_GF256_ML`` (the GF(256) build with
MLGD = 1). MLGD = 1 is not offered with two decode pipelines, and every other
build has MLGD = 0.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave serves one transaction at a time. It accepts a write only when both
AW and W are valid and accepts them in the same cycle. When a write and a read
are both waiting in the same cycle, the write is performed first, so the read
returns the written value. Address bits [1:0] and AxPROT are ignored. A write
whose WSTRB is not 4'b1111 changes nothing and is answered with SLVERR. An
access to an offset that is not in the register map reads 0 and is answered
with SLVERR. Writes that a register refuses (see the register descriptions)
change nothing and are answered with SLVERR. Every other access is answered
with OKAY.

AXI4 master
~~~~~~~~~~~

The master issues INCR bursts of at most 8 full-width beats (AxSIZE = 4, 16
bytes) that never cross a 4 KB boundary, with at most 8 read bursts
outstanding. Buffers can start at any byte address. A write changes only the
bytes of its buffer (WSTRB is clear for the other bytes of a beat). A read
can cover bytes outside a buffer within the same 16-byte word, and those
bytes are discarded. Each DMA client of the block has its own AXI ID, so the
memory can reorder responses of different IDs. Responses with the same ID
must come back in order, as AXI4 requires. SLVERR and DECERR responses are
handled as described in Errors. EXOKAY is treated as OKAY.

Reset
-----

``rst_n`` resets the block asynchronously. The block releases its internal
reset through a two-stage synchronizer, so its logic leaves reset on the
second rising edge of ``clk`` after ``rst_n`` rises. While ``rst_n`` is low
and until that edge, every ready and valid output is low and ``irq`` is low,
so no port accepts or starts a transfer.

An AXI burst cannot be abandoned by one side. For this reason the reset of
the block is also the reset of its AXI4 and AXI4-Lite peers: you must reset
the AXI4 memory (or interconnect) and the AXI4-Lite master together with the
block, as the AMBA protocol requires. Transfers outstanding at reset are
discarded by both sides. A request presented in the first cycle after
``rst_n`` rises is held by its master under the AXI rules and is served once
the block has left reset.

Reset empties the job table and both rings, invalidates every code slot,
clears the shadow table and returns every register to the reset value given
below.

The block has one clock domain, ``clk``, in every build, so a reset of that
domain alone is the reset described above, with the reset of its AXI4 and
AXI4-Lite peers. In a build with MLGD = 1 the Min-max core, the
majority-logic engine and the code-slot storage each run on a gated branch
of ``clk``. A branch is part of the same domain and has no reset of its own,
so nothing resets one engine alone, and no register does. ``rst_n`` reaches
the flops of every branch asynchronously, whether its clock runs or not. It
closes every gate, and every branch is in its reset state when the block
leaves reset. A decode or encode in progress on any engine is lost with the
job table and produces no completion record. An access in the first cycle
after the block leaves reset, and a first job or commit on any kind of slot,
are served as in a build without the mode. The gate of the unit they need
opens by itself, with no action of yours.

Registers
---------

All registers are 32 bits wide. Bits not listed read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - description
   * - 0x000
     - ``ID``
     - RO
     - 0x4E424C12
     - block identifier and revision
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - build configuration
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - fetch enable
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x1
     - idle flag and job count
   * - 0x010
     - ``INT_STATUS``
     - W1C
     - 0
     - interrupt causes
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - 0
     - interrupt enables
   * - 0x018
     - ``ERR_STATUS``
     - W1C
     - 0
     - descriptor-fetch and completion-write errors
   * - 0x01C
     - ``ERR_POSITION``
     - RO
     - 0
     - ring positions of those errors
   * - 0x020
     - ``SQ_BASE``
     - RW
     - 0
     - submission ring base address
   * - 0x024
     - ``SQ_SIZE``
     - RW
     - 0
     - submission ring size in descriptors
   * - 0x028
     - ``SQ_TAIL``
     - RW
     - 0
     - submission producer index (written by you)
   * - 0x02C
     - ``SQ_HEAD``
     - RO
     - 0
     - submission consumer index (advanced by the block)
   * - 0x030
     - ``CQ_BASE``
     - RW
     - 0
     - completion ring base address
   * - 0x034
     - ``CQ_SIZE``
     - RW
     - 0
     - completion ring size in records
   * - 0x038
     - ``CQ_TAIL``
     - RO
     - 0x10000
     - completion producer index and phase (advanced by the block)
   * - 0x03C
     - ``CQ_HEAD``
     - RW
     - 0
     - completion consumer index (written by you)
   * - 0x040
     - ``CODE_GEOM``
     - RW
     - 0
     - shadow table geometry
   * - 0x044
     - ``CODE_ENTRIES``
     - RW
     - 0
     - number of entries in the shadow table
   * - 0x048
     - ``CODE_INDEX``
     - RW
     - 0
     - shadow table entry index
   * - 0x04C
     - ``CODE_DATA``
     - RW
     - 0
     - shadow table entry at ``CODE_INDEX``
   * - 0x050
     - ``CODE_COMMIT``
     - WO
     - 0
     - commit the shadow table into a slot, reads 0
   * - 0x054
     - ``LOAD_STATUS``
     - RO
     - 0
     - state and result of the last commit
   * - 0x058
     - ``CODE_STEP``
     - RW
     - 0
     - step exponent of a cyclic shadow table (majority-logic mode only,
       not in release 1.2)
   * - 0x05C
     - ``SLOT_ENTRIES``
     - RO
     - build
     - entries that a code slot holds
   * - 0x060 + 4 x s
     - ``SLOT_GEOM[s]``
     - RO
     - 0
     - geometry of the active code in slot s (s = 0 to 3, 0 for a slot that
       is not built)
   * - 0x070
     - ``PIPES``
     - RO
     - build
     - number of decode pipelines
   * - 0x074
     - ``BUILD``
     - RO
     - build
     - lanes, NM, largest field, decode pipelines and majority-logic mode of
       the build

Register fields
~~~~~~~~~~~~~~~

``ID`` gives the block and its revision. The block described here is
release 1.2, so ``ID`` reads 0x4E424C12 (``MAJOR`` 1, ``MINOR`` 2) in
every build, and the ``PIPES`` and ``BUILD`` registers tell the builds apart.
Release 1.1 reads 0x4E424C11, release 1.0 reads 0x4E424C10, and the
pre-releases read 0x4E424C01, revision 0.1. Software should check ``BLOCK``
and ``MAJOR`` and accept any ``MINOR``.

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - description
   * - ``ID``
     - 31:8
     - ``BLOCK``
     - reads 0x4E424C, the ASCII characters "NBL"
   * -
     - 7:4
     - ``MAJOR``
     - major revision of the block
   * -
     - 3:0
     - ``MINOR``
     - minor revision of the block
   * - ``CONFIG``
     - 7:0
     - ``LANES``
     - number of check-node lanes
   * -
     - 15:8
     - ``NM``
     - entries kept in a truncated vector
   * -
     - 19:16
     - ``GF_PMAX``
     - largest field exponent p
   * -
     - 23:20
     - ``SLOTS``
     - number of code slots (4, fewer in a build for layout)
   * -
     - 31:24
     - ``JOBS``
     - depth of the job table (4, or 8 with two decode pipelines or with
       MLGD = 1)
   * - ``CTRL``
     - 0
     - ``ENABLE``
     - 1 lets the block fetch descriptors
   * - ``STATUS``
     - 0
     - ``IDLE``
     - no job in the job table and no descriptor being fetched
   * -
     - 1
     - ``HALTED``
     - fetching is stopped by a bit of ``ERR_STATUS``
   * -
     - 11:8
     - ``JOBS``
     - number of jobs in the job table
   * - ``INT_STATUS``, ``INT_ENABLE``
     - 0
     - ``COMPLETION``
     - a completion record has been written
   * -
     - 1
     - ``ERROR``
     - a bit of ``ERR_STATUS`` has been set
   * -
     - 2
     - ``LOAD``
     - a commit has finished (``LOAD_STATUS`` left BUSY)
   * - ``ERR_STATUS``
     - 0
     - ``FETCH``
     - a descriptor fetch received SLVERR or DECERR
   * -
     - 1
     - ``COMPLETION``
     - a completion record write received SLVERR or DECERR
   * - ``ERR_POSITION``
     - 15:0
     - ``SQ_INDEX``
     - submission ring index of the descriptor whose fetch failed
   * -
     - 31:16
     - ``CQ_INDEX``
     - completion ring index of the record whose write failed
   * - ``SQ_BASE``
     - 31:5
     - ``ADDR``
     - ring base address, 32-byte aligned (bits 4:0 read 0)
   * - ``SQ_SIZE``, ``CQ_SIZE``
     - 15:0
     - ``SIZE``
     - number of ring entries, 2 to 65535
   * - ``SQ_TAIL``, ``SQ_HEAD``, ``CQ_HEAD``
     - 15:0
     - ``INDEX``
     - ring index, 0 to SIZE - 1
   * - ``CQ_BASE``
     - 31:4
     - ``ADDR``
     - ring base address, 16-byte aligned (bits 3:0 read 0)
   * - ``CQ_TAIL``
     - 15:0
     - ``INDEX``
     - index of the next record the block writes
   * -
     - 16
     - ``PHASE``
     - phase bit that the next record will carry
   * - ``CODE_GEOM``, ``SLOT_GEOM[s]``
     - 3:0
     - ``P``
     - field exponent p (q = 2^p). Every build holds all four bits, and a
       commit refuses a p outside 4 to GF_PMAX with reason FIELD
   * -
     - 13:8
     - ``Z``
     - circulant size
   * -
     - 19:16
     - ``ROWS``
     - number of block rows
   * -
     - 29:24
     - ``COLS``
     - number of block columns
   * -
     - 30
     - ``CYCLIC``
     - the table holds a cyclic code, and bits 23:8 hold n and k (section
       Cyclic codes). The bit comes with the majority-logic mode. Release
       1.2 does not hold ``CYCLIC``, which reads 0
   * - ``SLOT_GEOM[s]``
     - 31
     - ``VALID``
     - the slot holds an active code
   * - ``SLOT_ENTRIES``
     - 6:0
     - ``ENTRIES``
     - entries of a code slot and of the shadow table (96, fewer in a build
       for layout)
   * - ``PIPES``
     - 3:0
     - ``COUNT``
     - number of decode pipelines (1, or 2 in a build with a second
       pipeline)
   * - ``BUILD``
     - 7:0
     - ``LANES``
     - number of check-node lanes, as in ``CONFIG``
   * -
     - 15:8
     - ``NM``
     - entries kept in a truncated vector, as in ``CONFIG``
   * -
     - 19:16
     - ``GF_PMAX``
     - largest field exponent p, as in ``CONFIG``. A commit takes every p
       from 4 to this value
   * -
     - 23:20
     - ``PIPES``
     - number of decode pipelines, as in ``PIPES``
   * -
     - 24
     - ``MLGD``
     - 1 when the build takes cyclic codes and decodes them by majority
       logic, 0 otherwise. Release 1.2 does not build the mode, and the bit
       reads 0
   * - ``CODE_ENTRIES``
     - 6:0
     - ``COUNT``
     - number of base-matrix entries (circulants)
   * - ``CODE_INDEX``
     - 6:0
     - ``INDEX``
     - entry that ``CODE_DATA`` reads and writes, 0 to
       ``SLOT_ENTRIES`` - 1
   * - ``CODE_DATA``
     - 5:0
     - ``SHIFT``
     - circulant shift s. In a build with MLGD = 1 the field is bits 7:0,
       so a shift of 64 or more is refused with reason RANGE
   * -
     - 15:8
     - ``EXPONENT``
     - coefficient exponent e (the entry is alpha^e). Bits 15:14 are held
       only in builds with GF_PMAX = 8. In other builds a write that sets
       either of them stores e as 63, which reads back as 63 and which a
       commit refuses with reason RANGE
   * -
     - 20:16
     - ``COLUMN``
     - block column
   * -
     - 26:24
     - ``ROW``
     - block row
   * - ``CODE_STEP``
     - 7:0
     - ``STEP``
     - step exponent s of a cyclic table (section Cyclic codes)
   * - ``CODE_COMMIT``
     - 1:0
     - ``SLOT``
     - slot that receives the shadow table
   * - ``LOAD_STATUS``
     - 1:0
     - ``STATE``
     - 0 IDLE (no commit since reset), 1 BUSY, 2 OK, 3 BAD_CODE
   * -
     - 7:4
     - ``REASON``
     - why the last commit was refused (table below), 0 while BUSY and
       when the commit was not refused
   * -
     - 9:8
     - ``SLOT``
     - slot of the last commit
   * -
     - 22:16
     - ``INDEX``
     - entry (or block row for DIAGONAL) at which a refusal for reasons 9
       to 13 was found, 0 for other reasons, while BUSY and after OK

Writes that are refused
~~~~~~~~~~~~~~~~~~~~~~~

A refused write changes nothing and is answered with SLVERR.

.. list-table::
   :header-rows: 1

   * - register
     - refused when
   * - ``SQ_BASE``, ``SQ_SIZE``, ``CQ_BASE``, ``CQ_SIZE``
     - ``CTRL.ENABLE`` is 1, ``STATUS.IDLE`` is 0 or ``LOAD_STATUS`` is BUSY,
       or a size below 2 is written
   * - ``SQ_TAIL``, ``CQ_HEAD``
     - the value is not below the ring's SIZE
   * - ``CODE_GEOM``, ``CODE_ENTRIES``, ``CODE_INDEX``, ``CODE_DATA``,
       ``CODE_STEP``, ``CODE_COMMIT``
     - ``LOAD_STATUS`` is BUSY
   * - ``CODE_INDEX``
     - the value is above ``SLOT_ENTRIES`` - 1 (95 in the default build)
   * - ``CODE_DATA``
     - ``CODE_INDEX`` is above ``SLOT_ENTRIES`` - 1 (it stays at
       ``SLOT_ENTRIES`` after the last entry is written)
   * - read-only registers
     - always

A write to ``SQ_SIZE`` also sets ``SQ_TAIL`` and ``SQ_HEAD`` to 0. A write to
``CQ_SIZE`` also sets ``CQ_TAIL`` and ``CQ_HEAD`` to 0 and ``CQ_TAIL.PHASE``
to 1. A write to ``CODE_DATA`` stores the entry and then increments
``CODE_INDEX``, so you can load a table with one ``CODE_INDEX`` write
followed by a run of ``CODE_DATA`` writes. A read of ``CODE_DATA`` returns
the shadow entry at ``CODE_INDEX`` (0 when the index is ``SLOT_ENTRIES``) and
does not increment it.

Descriptors
-----------

A descriptor is 32 bytes (``nbl_pkg::desc_t``). Multi-byte fields are
little-endian.

.. list-table::
   :header-rows: 1

   * - byte
     - field
     - description
   * - 0
     - ``op``
     - 0 DECODE, 1 ENCODE
   * - 1
     - flags
     - bits 1:0 ``slot``, bit 2 ``combine``, bit 3 ``et``, bits 7:4 reserved
   * - 2
     - ``max_iter``
     - iteration limit of a DECODE, 1 to 255
   * - 3
     - ``punct_cols``
     - number of punctured block columns (the first ones)
   * - 4 to 5
     - ``tag``
     - returned unchanged in the completion record
   * - 6 to 7
     - ``short_syms``
     - number of shortened information symbols (the last ones)
   * - 8 to 11
     - ``in_addr``
     - DECODE: LLR buffer. ENCODE: information buffer
   * - 12 to 15
     - ``harq_addr``
     - DECODE: HARQ buffer, 0 for none. ENCODE: ignored
   * - 16 to 19
     - ``out_addr``
     - DECODE: output buffer. ENCODE: codeword buffer
   * - 20 to 31
     - reserved
     - write 0, ignored

``combine`` (read the HARQ buffer and add it to the new LLRs) and ``et``
(early termination) apply to DECODE only. ``punct_cols`` and ``short_syms``
apply to both operations, and zero means the full mother codeword. A DECODE
and an ENCODE with the same slot, ``punct_cols`` and ``short_syms`` agree on
which symbols are transmitted.

On a cyclic slot the fields apply with the sizes of the cyclic code:

.. list-table::
   :header-rows: 1

   * - field
     - on a cyclic slot
   * - ``op``
     - a DECODE runs on the majority-logic engine, an ENCODE divides by g(x)
   * - ``max_iter``
     - the largest number of vote passes, 1 to 255
   * - ``et``
     - 1 ends the decode at the first syndrome pass that finds every check
       satisfied
   * - ``combine``, ``harq_addr``
     - as on a QC slot. The HARQ buffer holds n symbols
   * - ``punct_cols``
     - must be 0, otherwise the job completes with BAD_CODE
   * - ``short_syms``
     - the number of shortened information symbols, the last ones
       (positions n - short_syms to n - 1), below k
   * - ``in_addr``, ``out_addr``
     - as on a QC slot, in the layouts of section Memory buffers

Completion records
------------------

A completion record is 16 bytes (``nbl_pkg::cpl_t``).

.. list-table::
   :header-rows: 1

   * - byte
     - field
     - description
   * - 0 to 1
     - ``tag``
     - the descriptor's tag
   * - 2
     - ``status``
     - bits 1:0: 0 OK, 1 MAX_ITER, 2 AXI_ERR, 3 BAD_CODE. Bits 7:2 are 0
   * - 3
     - ``iterations``
     - iterations run by a DECODE
   * - 4 to 5
     - ``changed``
     - symbols changed by a DECODE
   * - 6 to 7
     - reserved
     - 0
   * - 8
     - ``phase``
     - bit 0 is the phase bit, bits 7:1 are 0
   * - 9 to 15
     - reserved
     - 0

For a DECODE that ends OK or MAX_ITER, ``iterations`` and ``changed`` follow
"Decoding algorithm" (section "Syndrome, flips and termination"). For an
ENCODE, and for every job that ends AXI_ERR or BAD_CODE, both are 0.

For a DECODE on a cyclic slot they follow section "Majority-logic decoding"
of the same chapter. ``iterations`` is the number of vote passes run, so it
is 0 when ``et`` is 1 and the channel decisions already satisfy every check.
``changed`` is the number of information symbols that are not shortened
whose output differs from their channel decision, as on a QC slot.

Rings
-----

Both rings are arrays of entries in host memory, each with a producer index
and a consumer index from 0 to SIZE - 1. The producer writes the entry at its
index and then advances the index, wrapping from SIZE - 1 to 0. A ring is
empty when the two indices are equal and full when the producer index is one
entry behind the consumer index, so a ring holds at most SIZE - 1 entries.

Entry i of the submission ring is at ``SQ_BASE + 32 x i`` and entry i of the
completion ring at ``CQ_BASE + 16 x i``.

Submission ring
~~~~~~~~~~~~~~~

You write descriptors and then write ``SQ_TAIL``. The block fetches the
descriptor at ``SQ_HEAD`` while ``CTRL.ENABLE`` is 1, no ``ERR_STATUS`` bit
is set and the job table has a free entry. It advances ``SQ_HEAD`` when it
places the descriptor in the job table. You can reuse a submission entry once
``SQ_HEAD`` has passed it. You must never let ``SQ_TAIL`` catch up with
``SQ_HEAD`` from behind. The block sees (SQ_TAIL - SQ_HEAD) mod SIZE
descriptors waiting, whatever you meant.

A job is *queued* from the moment ``SQ_TAIL`` has been advanced past its
descriptor until its completion record is written. A job is *accepted* when
it enters the job table. The job table holds ``CONFIG.JOBS`` jobs.

Completion ring
~~~~~~~~~~~~~~~

The block writes the record of each job at ``CQ_TAIL`` and advances
``CQ_TAIL`` once the write has received an OKAY response. ``CQ_TAIL``
advances, and the job leaves ``STATUS.JOBS``, 3 cycles after the handshake
of the record's B response. Each record carries the
phase bit of ``CQ_TAIL.PHASE``, which is 1 on the first pass through the ring
after a reset or a ``CQ_SIZE`` write and toggles every time ``CQ_TAIL`` wraps
to 0. If you clear the ring memory before you enable the block, the record at
``CQ_HEAD`` is new exactly when its phase bit equals the phase that you
expect, so you can poll memory instead of ``CQ_TAIL``. After you have read a
record, write ``CQ_HEAD`` to free it. When the ring is full the block waits
and drops nothing.

Jobs
----

A DECODE reads the LLR buffer and, if ``combine`` is 1, the HARQ buffer,
combines them, writes the combined LLRs to the HARQ buffer if ``harq_addr``
is not 0, decodes, and writes the decoded information symbols to the output
buffer. An ENCODE reads the information buffer and writes the transmitted
codeword symbols to the codeword buffer. The decoding and encoding rules,
including how punctured and shortened symbols enter the decoder, are those
of "Decoding algorithm".

Jobs complete strictly in the order of the submission ring, and every
accepted descriptor produces exactly one completion record. A job's record
is written only after every write of that job has received its response, so
when you see a record with status OK or MAX_ITER, the job's output and HARQ
data are in memory. Up to ``CONFIG.JOBS`` jobs are in the block at once. The
block stages the input of the next job while the current one decodes, and an
ENCODE runs while an earlier DECODE is decoding.

A build with two decode pipelines (``PIPES.COUNT`` = 2) decodes two jobs at
once. A later decode can finish before an earlier one, for example when it
stops early, and its output buffer is then written first. The order of the
writes to the buffers of different jobs is free. Completion records keep the
order of the submission ring, so a record still tells you that the job's
buffers are in memory. Results never depend on the number of pipelines.

A build with MLGD = 1 decodes a job on a QC slot and a job on a cyclic slot at
once, on the Min-max core and on the majority-logic engine. Two cyclic decodes
never run at once. Decodes start in job order, and a decode that waits for its
engine also holds back the decodes behind it, so both engines are busy only
when the next decode finds its own engine free. With two QC decodes and then a
cyclic one, the cyclic decode starts only when the second QC decode starts.
Interleave the two kinds to keep both engines busy. Output buffers are written
in the order in which the decodes finish, so a cyclic decode that finishes
before an older QC decode has its output written first, and the order of the
writes to the buffers of different jobs is free as above. Completion records
keep the order of the submission ring, one record per job, and every record
sets ``INT_STATUS.COMPLETION`` as in every build. An ENCODE runs on the
encoder whatever the kind of its slot. Results never depend on which jobs run
at once.

Memory buffers
~~~~~~~~~~~~~~

Let Z, cols and rows be the geometry of the job's slot, p its field
exponent, N = cols x Z and K = (cols - rows) x Z. Symbol k of block column b
has index b x Z + k. The first K symbols carry information. Punctured symbols
are those with index below punct_cols x Z, and shortened symbols those with
index from K - short_syms to K - 1. The *transmitted* symbols are all other
symbols, and there are T = N - punct_cols x Z - short_syms of them. Every
buffer lists its symbols in increasing index order.

On a cyclic slot, N = n and K = k, and the index of a symbol is its position
in the codeword. The information symbols are the last k, index n - k to
n - 1, and the shortened symbols are those with index n - short_syms to
n - 1. No symbol is punctured, so T = n - short_syms. The table below holds
with these values: the LLR buffer holds the n - short_syms transmitted
symbols, parity first, the output and information buffers hold the
k - short_syms information symbols that are not shortened (index n - k to
n - short_syms - 1), and the codeword buffer holds the n - k parity symbols
followed by those information symbols.

.. list-table::
   :header-rows: 1

   * - buffer
     - size in bytes
     - contents
   * - LLR (DECODE ``in_addr``)
     - T x p
     - for each transmitted symbol, p bytes holding the bit LLRs of bits 0
       to p - 1. The low 6 bits of a byte are the LLR in two's complement,
       the high 2 bits are ignored
   * - HARQ (DECODE ``harq_addr``)
     - N x p
     - for every symbol of the mother codeword, p bytes in the LLR layout.
       The block writes each LLR sign-extended to 8 bits
   * - output (DECODE ``out_addr``)
     - K - short_syms
     - the decoded information symbols that are not shortened, one byte
       each, polynomial form in the low p bits and 0 above
   * - information (ENCODE ``in_addr``)
     - K - short_syms
     - the information symbols that are not shortened, polynomial form in
       the low p bits, high bits ignored
   * - codeword (ENCODE ``out_addr``)
     - T
     - the transmitted symbols of the codeword, one byte each, polynomial
       form in the low p bits and 0 above

The combined LLR of a bit is the sum of the new LLR and, when ``combine`` is
1, the HARQ LLR, saturated to -32 to 31. The new LLR of a symbol that is not
transmitted is 0. A DECODE with ``harq_addr`` not 0 writes the combined LLRs
of all N symbols to the HARQ buffer, so a first transmission with
``combine`` = 0 initializes the buffer for the next attempt.

Buffer ordering between jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The input reads of a queued job can pass the writes of earlier jobs. If a job
reads a buffer that an earlier job writes (for example an ENCODE's codeword
used as a DECODE's LLR buffer), you must wait for the earlier job's
completion before you advance ``SQ_TAIL`` past the later descriptor. HARQ
reads are the exception: a job starts staging only after every HARQ write of
the previous job has received its response, so a DECODE that combines reads
the HARQ data written by an earlier DECODE without any wait. The buffers of
one job must not overlap.

Validation and status
~~~~~~~~~~~~~~~~~~~~~

The block checks each descriptor when it enters the job table, against the
code that is active in its slot at that moment. A job that fails moves no
data and completes in order with BAD_CODE. The checks are:

.. list-table::
   :header-rows: 1

   * - applies to
     - refused when
   * - all
     - the slot holds no active code (``SLOT_GEOM[s].VALID`` is 0), which
       includes every slot at or above ``CONFIG.SLOTS``
   * - all
     - ``op`` is neither 0 nor 1
   * - all
     - punct_cols x Z + short_syms is above K, or short_syms equals or
       exceeds K (K is k on a cyclic slot)
   * - all, on a cyclic slot
     - ``punct_cols`` is not 0, because a cyclic code has no block columns
   * - DECODE
     - ``max_iter`` is 0
   * - DECODE
     - ``combine`` is 1 and ``harq_addr`` is 0

The field of a job is that of its slot, which the commit has already checked
against GF_PMAX.

.. list-table::
   :header-rows: 1

   * - status
     - meaning
   * - OK (0)
     - DECODE: decoding succeeded as "Decoding algorithm" defines.
       ENCODE: the codeword was written
   * - MAX_ITER (1)
     - DECODE: no success within ``max_iter`` iterations. The output holds
       the last decisions
   * - AXI_ERR (2)
     - a transfer of the job received SLVERR or DECERR
   * - BAD_CODE (3)
     - the descriptor failed validation

Code loading
------------

A code is a base matrix of rows x cols blocks, each empty or a circulant of
size Z with a shift s and a coefficient alpha^e, as "Decoding algorithm"
defines (section "Encoding"). You load it into the shadow table and then
commit the shadow table into one of the slots (four in the default build,
``CONFIG.SLOTS`` in any build):

1. Write ``CODE_GEOM`` and ``CODE_ENTRIES``.
2. Write 0 to ``CODE_INDEX`` and write each entry to ``CODE_DATA`` in table
   order.
3. Write the slot number to ``CODE_COMMIT``.
4. Read ``LOAD_STATUS`` until its state is OK or BAD_CODE.

The entries must be grouped by block row in increasing row order. Within a
row the order is free. It is the edge order n of "Decoding algorithm" and
does not change any result. The shadow table keeps its contents after a
commit, so you can commit it again into another slot.

The commit samples ``SQ_TAIL`` and ``LOAD_STATUS`` reads BUSY until the
block has fetched every descriptor before the sampled index, which is the
fetch point of the commit. The block then refuses the commit with reason
SLOT_IN_USE if a job that passed validation names the slot and was in the job
table at any time from the commit to the fetch point. This includes a job
that entered the table and completed while the commit waited. A job that
failed validation never holds a slot. Otherwise it checks the whole shadow table
and, if the table passes, copies it into the slot, makes it the active code of
the slot in one step and then prepares its edge orders. ``SLOT_GEOM[s]`` reads
the old geometry until that step. ``LOAD_STATUS`` reads OK once the code can
be used. A refused commit leaves the slot unchanged. Either way
``INT_STATUS.LOAD`` is set.

Descriptors before the sampled index are checked against the old code and
decode with it. Descriptors at or after it are fetched only after the commit
has finished and see the new code if the commit succeeded.

.. list-table::
   :header-rows: 1

   * - reason
     - name
     - refused when
   * - 1
     - SLOT_IN_USE
     - a job that passed validation names the slot and was in the job table
       at the commit or entered it before the fetch point, even if its
       completion record has been written since
   * - 2
     - FIELD
     - p, read from all four bits of ``CODE_GEOM.P``, is below 4 or above
       GF_PMAX (6 in the default build, 8 in the GF(256) build), so a
       default build refuses p = 12 to 15 as well
   * - 3
     - CIRCULANT
     - Z is below LANES (Z is at most 63 by its width)
   * - 4
     - SHAPE
     - rows is 0 or above 8, cols is above 32, or rows is not below cols
   * - 5
     - LENGTH
     - N = cols x Z is above 1512
   * - 6
     - ENTRIES
     - the entry count is 0 or above ``SLOT_ENTRIES`` (96 in the default
       build)
   * - 7
     - CHECK_ROWS
     - rows x ceil(Z / LANES) x LANES is above 256
   * - 8
     - EDGES
     - entries x ceil(Z / LANES) x LANES is above 5760
   * - 9
     - RANGE
     - an entry has row >= rows, column >= cols, shift >= Z or
       exponent >= q - 1
   * - 10
     - ORDER
     - an entry's row is below the row of the entry before it
   * - 11
     - DUPLICATE
     - an entry has the column of an earlier entry of its block row
   * - 12
     - PARITY
     - parity column cols - rows + i has an entry in a row above i, or its
       entry in row i has a shift other than 0
   * - 13
     - DIAGONAL
     - block row i has no entry in parity column cols - rows + i
   * - 14
     - SLOT
     - the slot is not built (it is at or above ``CONFIG.SLOTS``)

Reason 14 is checked first, when the commit has reached its fetch point, and
then the other checks run in the order of the table. A slot that is not built
is never named by a job that passed validation, so reason 1 never hides
reason 14. Reasons 2 to 8 concern the geometry. Reasons 9 to 12 are checked entry by entry in table order, and the
first failing entry is reported in ``LOAD_STATUS.INDEX`` with the first of
its reasons. Reason 13 reports the block row in ``LOAD_STATUS.INDEX``.

Cyclic codes
~~~~~~~~~~~~

Cyclic codes, ``CODE_GEOM.CYCLIC``, ``CODE_STEP``, ``BUILD.MLGD`` and reason
15 come with the majority-logic mode, which release 1.2 does not build.
Release 1.2 does not hold ``CYCLIC``, which reads 0. Every table is taken as
a QC table, and reason 15 is never reported. ``CODE_STEP`` is not in its
register map, so an access to 0x058 reads 0 and is answered with SLVERR.

A build with MLGD = 1 (``BUILD.MLGD`` reads 1) also takes cyclic codes,
which it decodes by majority logic as "Decoding algorithm" defines (section
"Majority-logic decoding"). A cyclic code of length n over GF(2^p) is given
by the first row of its n x n parity-check matrix H. That row holds rho
nonzero entries, the taps, and tap t sits in column c_t with the entry
alpha^(e_t). Row i holds alpha^((e_t + i x s) mod (q - 1)) in column
(c_t + i) mod n for every tap, so each row is the row above, shifted by one
column and multiplied by alpha^s, where s is the step. A step of 0 gives a
circulant, and a step of 1 with e_t = c_t gives the q-ary Euclidean-geometry
codes. H is rank deficient, so you give the dimension k with the taps.

The codeword is systematic, with parity at positions 0 to n - k - 1 and
information at positions n - k to n - 1. The encoder divides by the
generator polynomial g(x) = x^(n-k) + g_(n-k-1) x^(n-k-1) + ... + g_1 x + g_0.
g(x) is monic, so you load only g_0 to g_(n-k-1). The block does not check
that g(x) divides x^n - 1 or that it generates the code of H. That is your
responsibility, and a wrong g(x) encodes words that are not codewords of H.

You load a cyclic code through the registers of a QC code:

1. Write ``CODE_GEOM`` with ``CYCLIC`` = 1, p, n and k. Write rho to
   ``CODE_ENTRIES`` and s to ``CODE_STEP``.
2. Write 0 to ``CODE_INDEX``, then write the rho taps, tap 0 first, and
   after them g_0 to g_(n-k-1) to ``CODE_DATA``.
3. Write the slot number to ``CODE_COMMIT`` and read ``LOAD_STATUS`` until
   its state is OK or BAD_CODE.

Entry t of the table is tap t, and entry rho + i is the coefficient g_i, so a
cyclic table takes rho + (n - k) entries of the slot. The (255, 175) code of
rho = 16 fills the 96 entries exactly (16 taps and 80 coefficients). The
descriptor fields, buffers and validation of a job on a cyclic slot are
given in sections "Descriptors", "Memory buffers" and "Validation and
status".

.. list-table::
   :header-rows: 1

   * - register
     - bits
     - field
     - description
   * - ``CODE_GEOM``
     - 3:0
     - ``P``
     - field exponent p, as for a QC table
   * -
     - 15:8
     - ``N``
     - code length n
   * -
     - 23:16
     - ``K``
     - dimension k
   * -
     - 30
     - ``CYCLIC``
     - 1
   * - ``CODE_ENTRIES``
     - 6:0
     - ``COUNT``
     - rho, the number of taps
   * - ``CODE_STEP``
     - 7:0
     - ``STEP``
     - step s
   * - ``CODE_DATA``, entries 0 to rho - 1 (taps)
     - 7:0
     - ``POSITION``
     - column c_t of tap t in row 0
   * -
     - 15:8
     - ``EXPONENT``
     - exponent e_t of tap t
   * - ``CODE_DATA``, entries rho to rho + n - k - 1 (coefficients)
     - 15:8
     - ``EXPONENT``
     - g_i is alpha^e, where e is this field. Ignored when ``ZERO`` is 1
   * -
     - 16
     - ``ZERO``
     - g_i is 0

The commit of a cyclic table reads no other bit, and you should write the
other bits as 0. The shadow table keeps every entry in the same bits
whatever the kind of table, so ``CODE_DATA`` reads back as it does for a QC
entry. In a build with MLGD = 1, ``CODE_GEOM`` holds all of ``N`` and ``K``,
and the commit of a QC table still reads Z from bits 13:8 and rows from bits
19:16. There ``POSITION`` shares bits 7:0 with ``SHIFT``, and below GF_PMAX
8 a write that sets bit 6 or 7 stores 63 in bits 5:0, which reads back as 63
and which the commit refuses with reason RANGE, because n and Z are at most
63 there. The ``EXPONENT`` of a tap or a coefficient is stored as that of a
QC entry, so below GF_PMAX 8 an exponent of 64 or more is stored as 63,
reads back as 63 and is refused with reason RANGE in every field of the
build. ``ZERO`` is held in the storage bit of ``COLUMN`` bit 0.

In a release with the mode, a build with MLGD = 0 holds
``CODE_GEOM.CYCLIC`` only so that its commit can refuse a cyclic table. ``CODE_STEP`` is not in its register map, so an
access to 0x058 reads 0 and is answered with SLVERR. Such a build keeps the
behaviour of release 1.0 bit for bit on every QC table and on every register
access that writes ``CYCLIC`` as 0, apart from the revision in ``ID`` and
the registers that later releases added.

The commit of a cyclic table samples ``SQ_TAIL``, waits for the fetch point
and refuses a slot that a job holds (SLOT_IN_USE) by the same rule as for a
QC table, whatever kind of code the slot holds. It then checks the
table and, if the table passes, copies it into the slot and makes it the
active code in one step. A cyclic code has no edge orders to prepare, so
``LOAD_STATUS`` reads OK when the copy ends. A refused commit leaves the
slot with its old code, QC or cyclic, and its jobs see no change.
``SLOT_GEOM[s]`` of a cyclic slot reads ``VALID`` = 1, ``CYCLIC`` = 1 and
``P``, ``N`` and ``K`` as committed, in the bits of ``CODE_GEOM``, and 0 in
every other bit. It does not show rho or s.

A cyclic table is checked in the order of the table below, after reasons 14
and 1, which come first as for a QC table. ``REASON`` has four bits and
reasons 1 to 14 are taken, so each check of a cyclic table reports the
reason of the QC check of the same kind, and reason 15 is the one new
reason. The geometry is checked first. Then the entries are checked in table
order, and the first failing entry is reported in ``LOAD_STATUS.INDEX`` with
the first of its reasons. Reasons 7, 8, 10, 12 and 13 never refuse a cyclic
table.

.. list-table::
   :header-rows: 1

   * - reason
     - name
     - a cyclic table is refused when
   * - 15
     - CYCLIC
     - the build has MLGD = 0. No other check runs
   * - 2
     - FIELD
     - p is below 4 or above GF_PMAX, as for a QC table
   * - 5
     - LENGTH
     - n is above 2^GF_PMAX - 1 (63 in ``CFG_ML``, 255 in
       ``CFG_GF256_ML``)
   * - 4
     - SHAPE
     - k is 0, or k is n or more
   * - 6
     - ENTRIES
     - rho is 0 or above 16, or rho + (n - k) is above ``SLOT_ENTRIES`` (96
       in a full build)
   * - 3
     - CIRCULANT
     - s is q - 1 or more, or n x s is not a multiple of q - 1, so row n
       would not be row 0 again
   * - 9
     - RANGE
     - a tap has a position of n or more or an exponent of q - 1 or more,
       or a coefficient with ``ZERO`` = 0 has an exponent of q - 1 or more
   * - 11
     - DUPLICATE
     - a tap has the position of an earlier tap

A step s of q - 1 or more is refused rather than taken modulo q - 1, because
the same code has a step below q - 1 and the row exponent then stays a
single addition with one conditional subtraction. Reason 15 is checked
before the others so that a build with MLGD = 0 carries none of the cyclic
checks.

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - SLVERR or DECERR on any transfer of a job
     - the job completes with AXI_ERR and issues no further transfers.
       Other jobs continue. The job's HARQ, output and codeword buffers are
       undefined
   * - SLVERR or DECERR on a descriptor fetch
     - ``ERR_STATUS.FETCH`` is set with ``ERR_POSITION.SQ_INDEX``, and
       ``INT_STATUS.ERROR`` is set. ``SQ_HEAD`` stays on that descriptor and
       fetching stops. Accepted jobs still complete. Writing 1 to
       ``ERR_STATUS.FETCH`` fetches the same descriptor again
   * - SLVERR or DECERR on a completion record write
     - ``ERR_STATUS.COMPLETION`` is set with ``ERR_POSITION.CQ_INDEX``, and
       ``INT_STATUS.ERROR`` is set. ``CQ_TAIL`` does not advance, no later
       record is written and fetching stops. Writing 1 to
       ``ERR_STATUS.COMPLETION`` writes the same record again at the same
       index, so the job still completes exactly once

A failed job stops its transfers within a few cycles of its first error
response. Take the cycle in which the master takes that response (an R beat
or a B response with SLVERR or DECERR) as cycle 0:

- The block issues no new AR or AW for the failed job after cycle 1. Its
  address queues hold at most 2 beats per channel, so at most 2 AR and 2 AW
  of the failed job are taken after cycle 1, and with ARREADY and AWREADY
  high they are taken by cycle 3.
- Every write burst of the failed job whose AW was issued gets all its W
  beats. Of the beats taken after cycle 0, at most 2 have a strobe bit set
  (the beat on the W channel and the one queued behind it), and all others
  carry WSTRB = 0.
- RREADY stays high, so the R beats of the open read bursts of the failed
  job are still taken, and their data is discarded.

The completion record of the failed job is written after the responses of
all its write bursts, as for every job. A failed job keeps its place in the
job order. While a bit of ``ERR_STATUS`` is set, ``STATUS.HALTED`` reads 1.
At most one descriptor is read after the response that sets an
``ERR_STATUS`` bit, and it is accepted.
Clearing one error bit leaves fetching stopped while the other is set.

Interrupt
---------

``irq`` is high while ``INT_STATUS & INT_ENABLE`` is not 0, one cycle after
the status or enable changes. ``INT_STATUS.COMPLETION`` is set for every
record written, ``ERROR`` for every bit of ``ERR_STATUS`` that is set, and
``LOAD`` for every commit that finishes. You clear a bit by writing 1 to it.
``COMPLETION`` is set one cycle after ``CQ_TAIL`` advances. An
``ERR_STATUS`` bit, its ``ERR_POSITION`` field and ``ERROR`` are set within
8 cycles of the failed response (the last R beat of a descriptor, the B of a
record). When the block sets a bit in the same cycle as you clear it, the bit
stays set. To avoid losing a completion, clear ``INT_STATUS.COMPLETION`` before you
read the completion ring, not after.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - ``SQ_TAIL`` written while a descriptor is being fetched
     - order free. Every descriptor before the written index is fetched
   * - ``CQ_HEAD`` written while the block waits on a full completion
       ring
     - the block writes the waiting record once it sees the new index
   * - commit while jobs on the same slot are queued but not yet fetched
     - ``LOAD_STATUS`` reads BUSY until they are fetched and then BAD_CODE
       (SLOT_IN_USE). The jobs decode with the old code
   * - commit while jobs on other slots are queued
     - the commit waits for the same fetch point and then succeeds. Jobs
       already accepted decode and encode unchanged while the commit copies
       and prepares the code, and ``LOAD_STATUS`` can read BUSY longer while
       a decode runs
   * - commit while ``CTRL.ENABLE`` is 0 or fetching is halted with
       descriptors waiting
     - ``LOAD_STATUS`` stays BUSY until fetching resumes and reaches the
       sampled index
   * - shadow registers or ``CODE_COMMIT`` written while ``LOAD_STATUS`` is
       BUSY
     - refused with SLVERR, the commit in progress is not affected. This
       includes ``CODE_STEP``, ``CODE_GEOM`` and ``CODE_ENTRIES`` while a
       cyclic commit waits for its fetch point or checks its table, which
       checks the values written before ``CODE_COMMIT``
   * - a read of ``CODE_DATA`` or ``CODE_INDEX`` while a ``CODE_DATA`` write
       has not yet been answered
     - the read is performed after the write, so it returns the entry at the
       incremented ``CODE_INDEX``
   * - a descriptor that names the slot being committed
     - if it is before the sampled index it is checked against the old
       code, otherwise against the result of the commit. Checking and
       entering the job table never overlap the switch
   * - ring registers written while the block is enabled or busy
     - refused with SLVERR
   * - ``CTRL.ENABLE`` cleared during a fetch
     - the descriptor being fetched is still accepted, then fetching stops.
       At most one descriptor is read after the ``CTRL`` write is answered,
       and it is accepted
   * - AXI4-Lite write and read in the same cycle
     - the write is performed first
   * - the block sets an ``INT_STATUS`` bit that you clear in the same cycle
     - the bit stays set
   * - job k reads a buffer that an earlier job writes
     - undefined unless you waited for the earlier completion (HARQ
       excepted, see Buffer ordering between jobs)
   * - commit into a cyclic slot while a job on that slot is queued, in
       the job table or not yet fetched
     - as for a QC slot: ``LOAD_STATUS`` reads BUSY until the job is
       fetched and then BAD_CODE (SLOT_IN_USE), and the job decodes or
       encodes with the old code
   * - commit into slot s while a cyclic decode or encode on another slot
       runs
     - the commit succeeds when its checks pass. The running job is not
       affected, because an engine reads the code of its own slot, which
       no commit can change while the job is queued
   * - commit of a QC table into a cyclic slot, or of a cyclic table into a
       QC slot, with no job on the slot
     - the slot changes kind at the switch. Descriptors after the sampled
       index are checked against the new code, with its kind
   * - a cyclic decode and a Min-max decode finish in the same cycle
     - both outputs are written, in an order that is free. The completion
       records keep job order
   * - a cyclic decode is staged while the majority-logic engine holds the
       previous cyclic decode or its output is still being read out, or a QC
       decode while the Min-max core holds the previous QC decode
     - the staged decode waits for its engine. Jobs behind it wait for the
       staging RAM, so a decode of the other kind behind it does not pass it
       even when its own engine is free
   * - a QC decode is staged while only the majority-logic engine is busy,
       or a cyclic decode while only the Min-max core is busy
     - the staged decode starts at once on its own engine
   * - SLVERR or DECERR in the middle of the LLR fetch of a cyclic decode,
       with other jobs queued
     - as on a QC slot: the job completes with AXI_ERR in order and takes
       no engine, and the jobs behind it complete as usual
   * - SLVERR or DECERR on the output write of a cyclic decode while a QC
       decode runs
     - the cyclic job completes with AXI_ERR. The QC decode and the jobs
       queued behind it are not affected
   * - an ENCODE on a cyclic slot while a cyclic decode runs
     - both run at once, on the encoder and on the majority-logic engine
   * - a cyclic decode finishes while the completion ring is full
     - its output is written and the engine takes its next decode. Only
       the record waits until you free an entry

Keeping a commit moving
~~~~~~~~~~~~~~~~~~~~~~~

A commit can wait forever if you stop consuming completions while
``LOAD_STATUS`` reads BUSY. A full completion ring stops retirement, the job
table then fills, and fetching stops short of the sampled index. While
``LOAD_STATUS`` reads BUSY you must keep consuming completion records and
clearing ``ERR_STATUS`` bits, as the firmware tasks of the testbench do.

Firmware sequences
------------------

To start the block after reset:

1. Clear the completion ring memory.
2. Write ``SQ_BASE``, ``SQ_SIZE``, ``CQ_BASE`` and ``CQ_SIZE``.
3. Write ``INT_ENABLE`` as needed and write 1 to ``CTRL.ENABLE``.

To submit a job, write its descriptor at ``SQ_TAIL`` (after checking that the
ring is not full) and then write ``SQ_TAIL`` + 1 (mod SIZE). To poll, read
the record at ``CQ_HEAD``, compare its phase bit with the expected phase,
and if it is new, take it and write ``CQ_HEAD`` + 1 (mod SIZE), toggling the
expected phase when the index wraps to 0. To load a code, follow Code
loading and poll for completions while ``LOAD_STATUS`` reads BUSY. To
recover from an error, read ``ERR_STATUS`` and ``ERR_POSITION``, fix the
cause and write the bits back. After a descriptor-fetch error you can move
the submission ring once the block is idle. The completion ring cannot be
moved while a record waits for it, so after a completion-write error you fix
the memory at that record's address and write the bit back, or reset the
block.
