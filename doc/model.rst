Reference model
===============

The reference model is a Python package, ``nblmodel``, in ``dv/model``. It
implements the fixed-point decoder of the Decoding algorithm chapter bit for
bit, together with the encoder, the code family, the channel and a
floating-point Min-max decoder that serves as the accuracy reference. The
testbenches take every expected value from it. It needs Python 3.11 with
NumPy, numba and galois, and pytest for its own tests.

Run it from the repository root with ``dv/model`` on the Python path::

   PYTHONPATH=dv/model python3 -m nblmodel <command> [options]

Package
-------

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``gf``
     - GF(2^p) in power order for p = 3 to 8, with the primitive polynomials of the specification
   * - ``codes``
     - the code family, its generator and the table file format
   * - ``encoder``
     - the systematic encoder and the galois check of H c = 0
   * - ``channel``
     - BPSK over AWGN and the 6-bit demapper
   * - ``fixed``
     - the fixed-point layered relaxed Min-max decoder and its per-function interface
   * - ``harq``
     - HARQ combining, the write-back and a DECODE with a HARQ buffer
   * - ``floatmm``
     - the floating-point layered Min-max decoder on full vectors
   * - ``schedule``
     - the phase-1 and phase-2 edge orders and the cycle predictions of one
       core and of two cores
   * - ``cases``
     - the writer of ``dv/tests/cases``
   * - ``accuracy``
     - the frame error rate comparison of the two decoders, and of the
       majority-logic decoders on a cyclic code
   * - ``cyclic``
     - the cyclic reference codes, made and checked with galois, their slot
       words and their encoder
   * - ``mlgd``
     - the majority-logic decoder of cyclic codes, its reference variants
       and floating-point Min-max on a cyclic code

Commands
--------

.. list-table::
   :header-rows: 1

   * - command
     - result
   * - ``cases --out dv/tests/cases``
     - regenerates the committed code tables and test cases
   * - ``frames --code g64_r56 --ebn0 3.5 --frames 200 --seed 7 --out DIR``
     - writes replay frames in the case format, with the information symbols of each frame in ``tx_info.hex`` (``--et``, ``--max-iter``, ``--punct``, ``--short``, ``--nm`` and ``--trace`` are optional)
   * - ``schedule [--code g64_r56] [--p1 16 --p2 20 --basis 44 --lanes 8 --orders] [--pipes 2] [--read-latency 40]``
     - prints the edge orders and the predicted cycles of a code, on one core
       and on two cores that share the front end (``--pipes 1`` leaves the
       two-core line out)
   * - ``accuracy [--ebn0 ...] [--frames 5000] [--models float fixed] [--punct 1] [--short 40] [--max-errors N] [--processes N]``
     - runs the accuracy comparison, on one process per core unless ``--processes`` is given
   * - ``cyclic``
     - prints the table of the cyclic reference codes that the Decoding
       algorithm chapter gives
   * - ``python3 -m pytest dv/model/tests -q``
     - runs the tests of the model itself

Every command is deterministic for a given seed. The file formats of the cases
are described in ``dv/tests/cases/README.rst``. The cases of the GF(256)
build have names that begin with ``nm24_``, and ``frames`` writes frames for
that build when the code is over GF(128) or GF(256) or ``--nm`` is 24.

Code family
-----------

The generator in ``codes`` draws every code from one fixed seed. Shifts are
picked greedily so that no lifted 4-cycle forms where one can be avoided, and
coefficients are random nonzero powers. Table order within a row is column
order, except in the two codes marked as shuffled.

.. list-table::
   :header-rows: 1

   * - code
     - field
     - Z
     - rows x cols
     - circulants
     - purpose
   * - g64_r56
     - GF(64)
     - 63
     - 4 x 24
     - 90
     - default code, rate 5/6, N = 1,512, no 4-cycle
   * - g16_z8_r1
     - GF(16)
     - 8
     - 1 x 4
     - 4
     - one layer, Z = LANES, dc = 4
   * - g64_z8_r1
     - GF(64)
     - 8
     - 1 x 12
     - 12
     - one layer, Z = LANES, dc = 12
   * - g32_z8_r2
     - GF(32)
     - 8
     - 2 x 5
     - 9
     - two layers, dc 4 and 5
   * - g64_z8_r2
     - GF(64)
     - 8
     - 2 x 12
     - 23
     - two layers, dc 11 and 12, shuffled table order
   * - g16_z15
     - GF(16)
     - 15
     - 3 x 12
     - 33
     - partial last group
   * - g32_z31
     - GF(32)
     - 31
     - 3 x 9
     - 24
     - partial last group, shuffled table order
   * - g64_z21
     - GF(64)
     - 21
     - 2 x 8
     - 15
     - small GF(64) code
   * - g32_r8
     - GF(32)
     - 32
     - 8 x 16
     - 63
     - eight layers and 256 check rows, staircase parity
   * - g16_c32
     - GF(16)
     - 47
     - 3 x 32
     - 93
     - 32 block columns, N = 1,504
   * - g256_r56
     - GF(256)
     - 63
     - 4 x 24
     - 90
     - GF(256) reference code, the default code's shape, no 4-cycle
   * - g128_r56
     - GF(128)
     - 63
     - 4 x 24
     - 90
     - GF(128) code of the reference shape, no 4-cycle
   * - g256_z8_r1
     - GF(256)
     - 8
     - 1 x 12
     - 12
     - one layer, Z = LANES, dc = 12
   * - g256_z21
     - GF(256)
     - 21
     - 2 x 8
     - 15
     - small GF(256) code
   * - g128_z8_r1
     - GF(128)
     - 8
     - 1 x 8
     - 8
     - one layer, Z = LANES, dc = 8
   * - g128_z21
     - GF(128)
     - 21
     - 2 x 8
     - 15
     - small GF(128) code
   * - g64_z8_deg1_last
     - GF(64)
     - 8
     - 2 x 5
     - 5
     - second block row of degree 1
   * - g64_z8_deg1_first
     - GF(64)
     - 8
     - 2 x 5
     - 6
     - first block row of degree 1
   * - g64_z8_deg1_only
     - GF(64)
     - 8
     - 1 x 2
     - 1
     - one block row, of degree 1, and an information column in no check
   * - g64_z9_r1
     - GF(64)
     - 9
     - 1 x 4
     - 4
     - one layer, Z = 9, dc = 4
   * - g32_z10_r1
     - GF(32)
     - 10
     - 1 x 7
     - 7
     - one layer, Z = 10, dc = 7

The last five codes are not drawn. Their entries are given in the ``table``
field of their ``Spec`` in ``codes``. The generator places an information
column in every block row, so none of its rows has degree 1, and the two
one-layer codes are the tables of a staging failure that a top-level test
repeats (``axi_err_stage_next``). The commit takes such a row like any other, and the check node of a row
with one edge recovers 0 for the zero symbol and SAT for every other symbol,
so the decoder drives the symbols of that row to zero. The information column
of ``g64_z8_deg1_only`` is in no check, so its output is the channel
decisions.

The GF(128) and GF(256) codes come from the same generator as the default
code, each with its own draw of shifts and coefficients. Their table words
carry the exponent in bits [15:8] and the geometry word carries p in bits
[3:0]. Both fields are wider than those of the GF(64) codes, whose files are
unchanged because the added bits are 0.

Channel
-------

The channel sends bit b of the polynomial form of every symbol as +1 for 0
and -1 for 1 and adds white Gaussian noise with variance 1 / (2 R Eb/N0),
where R is K divided by the number of transmitted symbols. The demapper, which
sits outside the block, delivers the stored bit LLR round(1.5 x 2y / sigma^2),
clipped to -32 to 31. The scale of 1.5 gave the lowest fixed-point FER among
the scales tried (0.5 to 2.0, see below). It belongs to the demapper, so you
can change it without touching the stored 6-bit format.

The channel vectors of GF(128) and GF(256) follow the rule of the lower
fields, so the bit-LLR sum saturates at SAT without scaling. Short runs of
the fixed-point model at NM = 24 compared it with the sum shifted right by
one at p >= 7 (the option ``VARIANT_CHANNEL_HALF``, model name
``fixed:CHANNEL_HALF``), and the shift raised the frame error rate at every
point. Each point below ran 200 frames with early termination, for example::

   make accuracy ACC_EBN0=4.0 ACC_FRAMES=200 ACC_MODELS="fixed fixed:CHANNEL_HALF" \
       ACC_PROCESSES=2 ACC_OPTIONS="--code g256_r56 --nm 24"

.. list-table::
   :header-rows: 1

   * - code
     - Eb/N0 (dB)
     - ``fixed`` errors
     - ``fixed:CHANNEL_HALF`` errors
   * - g256_r56
     - 4.0
     - 1 of 200 (4.30 iterations)
     - 12 of 200 (5.55 iterations)
   * - g128_r56
     - 3.75
     - 20 of 200 (6.33 iterations)
     - 121 of 200 (8.85 iterations)
   * - g128_r56
     - 4.0
     - 0 of 200 (3.90 iterations)
     - 1 of 200 (4.59 iterations)

The rule at p = 7 and 8 is frozen, because the 5,000-frame comparison with
the floating-point decoder met the 0.3 dB of the requirement on both codes
(section Accuracy, ``make accuracy ACC_CODE=g256_r56`` and ``make accuracy
ACC_CODE=g128_r56``).

The fixed-point model decodes g256_r56 at NM = 24 and 4.0 dB, with early
termination and 4.2 iterations on average, at about 3.4 frames per second on
one process (``make accuracy ACC_EBN0=4.0 ACC_FRAMES=60 ACC_MODELS=fixed
ACC_PROCESSES=1 ACC_OPTIONS="--code g256_r56 --nm 24"``), about 0.07 s per
iteration.

HARQ
----

``harq.decode`` runs one DECODE with a HARQ buffer as the interface chapter
(section Memory buffers) defines it. The LLR buffer holds the transmitted
symbols only, and every symbol that is not transmitted gets a new LLR of 0.
With ``combine`` set, each bit LLR is the sum of the new LLR and the low 6
bits of the HARQ byte, saturated to -32 to 31. With ``combine`` clear the
HARQ buffer is not read, which is how a first attempt starts. The combined
LLRs of all N symbols are written back sign-extended to 8 bits, and they are
also the staged LLRs that the decoder reads. Punctured and shortened symbols
therefore keep the value of the HARQ buffer in the write-back, while the
decoder gives them their fixed channel vectors whatever that value is.

The generators of the staging cases (``dv/tb/stage/stage_cases.py``) and of
the top-level ``harq`` stream (``dv/tb/top/top_cases.py``) call
``harq.decode`` for every job and write the buffer after each DECODE to
``harq_out.hex``, one byte per line in buffer order. Both testbenches compare
the write-back with that file when a case has it. For the committed cases,
whose jobs never combine, they compare it with the staged LLRs sign-extended,
which is the same value.

Per-function interface
----------------------

The unit testbench generators call these functions of ``nblmodel.fixed``. A
truncated vector is a ``TVec`` with the fields of the specification (mask,
decision position, NM-1 LLRs). A check state is a ``State`` with syndrome,
rank, coord[i] (the p-bit coordinates of unit vector e_i), and min1, min2 and
edge per basis element, where min2 holds the second value r_k of the
specification.

.. list-table::
   :header-rows: 1

   * - function
     - result
   * - ``TVec.read()``, ``TVec.fill()``
     - the full vector, the unstored flags and the fill value
   * - ``TVec.multiply(e)``, ``TVec.divide(e)``
     - the vector multiplied or divided by alpha^e
   * - ``TVec.pack(q_build)``, ``TVec.unpack(word, q, nm)``
     - the bits of ``vec_t`` of a build whose largest field has q_build elements (64, or 256 at GF_PMAX 8) and back
   * - ``select(values, e, nm)``
     - the radix select of a full check-domain vector of an edge with coefficient alpha^e
   * - ``channel_vector(bits, p, kind)``
     - the channel vector of one symbol (kind 0 sent, 1 punctured, 2 shortened)
   * - ``check_node(vectors, p, order, variant)``
     - the trellis, basis and state of one row, edges arriving in the given order (``variant`` selects an own-edge option below and is 0 for the specification)
   * - ``State.pack(pmax)``
     - the bits of ``state_t``
   * - ``recover(state, y, n)``
     - the full c2v vector of edge n whose decision was y
   * - ``vnu_phase1(app, e, old_state, y_old, n)``
     - u in the check domain, the truncated u and its decision
   * - ``vnu_phase2(app, e, old_state, y_old, n, new_state, y_new)``
     - the new APP vector, the full vector before selection and the flip flag
   * - ``decode(code, staged, max_iter, et, punct_cols, short_syms, nm)``
     - status, iterations, symbols changed, output and the decisions after every iteration

The edge field of a state depends on the arrival order when min1 ties, so pass
the order in which the hardware presents the edges when you compare states.
The outputs of ``recover`` do not depend on it.

Every function keeps NM_eff = min(NM, q) entries. A GF(16) vector made with
NM = 24 has 16 mask bits set, a decision position below 16 and 15 listed
LLRs. ``pack`` writes its 8 unused list entries as 0, and ``unpack`` reads
them as 0 whatever the word holds there, as the specification requires of
every reader. At NM = 24 and q_build = 256 a ``vec_t`` has 399 bits, and
``State.pack(8)`` gives 212 bits.

Checks
------

The model checks every encoded word and every decoder success (OK status)
with an H c^T computed by galois, independently of its own field tables. The
tests compare the decoder with a second, plain implementation written from the
same chapter in the check domain, which agrees bit for bit on every frame
tried, and they recompute six committed cases. Hand-checked cases cover a
check row of rank below p, ties on min1, own-edge exclusion, an edge that owns
two basis elements, ties at 0 in the variable domain, the fill value and the
saturation-aware subtraction. The HARQ tests check saturation, the high bits
that the block ignores, a first attempt with a buffer full of other data,
punctured and shortened symbols in the buffer, and four pairs of attempts on
g64_z21 at 1.0 dB (two with punct_cols = 1 and short_syms = 10) in which each
attempt fails alone and the combined second attempt ends OK on the
transmitted word, checked with galois. One more test compares the second values on
random rows at GF(16), GF(32) and GF(64) with the plain search over every
delta that the model ran for this rule while it was an option.

The tests of the three codes with a block row of degree 1
(``dv/model/tests/test_degree_one.py``) check by hand the state and recovery
of a check row with one edge, compare the decoder with the plain
implementation at NM = 16 and NM = 8, with and without early termination,
and check every OK with galois. On ``g64_z8_deg1_only`` they also check that
the information symbols keep their channel decisions and that the parity
symbols decode to zero. The committed cases of the two two-row codes must
hold both OK and MAX_ITER decodes.

The galois check of H c^T runs at p = 7 and 8 wherever it runs at p <= 6:
on every word that ``encoder.encode`` returns to a case writer, on every OK
decode of ``cases.make_frame`` and ``harq.decode``, and in the tests. The
tests also check that galois's own default polynomials of GF(128) and
GF(256) are those of the specification, compare the decoder with the plain
implementation on g128_z8_r1 and g256_z8_r1 at NM = 24, and decode GF(16)
frames at NM = 16 and NM = 24 to the same decisions in every iteration. They
recompute three committed cases of the GF(256) build and check that each
HARQ pair of nm24_harq_g256_z21 fails alone and ends OK when combined. On
the jobs of nm24_rank_g256_z8_r1 they run the plain implementation, which
must agree bit for bit and reach check rows of rank 1 to 7 in every job
(ranks 3 to 7 occur). The first decodes of nm24_punct_g256_z21 and
nm24_tie_g256_z21 are compared with it over their ten iterations as well.

Accuracy
--------

The comparison decodes the same frames with both decoders on one code,
BPSK over AWGN, at most 10 iterations with early termination. A frame is
in error when any information symbol is wrong. The Eb/N0 at FER 1e-2 is found
by linear interpolation of log10(FER) between the two points around it.

The floating-point decoder takes the symbols of the two input vectors in
increasing order and stops the Min-max step once every output has its value,
which gives exactly the result of the direct step over all q^2 pairs at a
fraction of the cost. At GF(256) it runs about 7 times faster than the
compiled direct step. ``dv/model/tests/test_floatmm.py`` compares the two
steps on random vectors at GF(16), GF(64), GF(128) and GF(256) and whole decodes at
GF(16).

``make accuracy`` runs the comparison with 5,000 frames per point and no stop
at an error count, and prints the code, the points, the frames per point and
its wall time. It splits each point into chunks of 25 frames with fixed
seeds and spreads every chunk of every point over one process per core.
``ACC_CODE`` names the code and is the default code unless you set it.
``ACC_NM`` is 24 for the GF(128) and GF(256) codes and 16 for the others.
Set ``ACC_PROCESSES`` to use fewer, ``ACC_EBN0`` and ``ACC_MODELS`` to choose the
points and decoders, and ``ACC_OPTIONS`` for any other option of the
``accuracy`` command (``--punct 1``, ``--short 40``, ``--out FILE``). The
result of a chunk does not depend on the number of processes.

The command judges the gap of every fixed-point model to float at FER 1e-2
(on a cyclic code, of ``mlgd`` to ``mlgd_full``) and exits with 1 when a gap
exceeds 0.3 dB, when the points run do not bracket FER 1e-2 for a judged
model or its reference, or when no pair is judged, as in a run of one model
alone. Such a run still prints its points, so the split runs below give
their figures and fail.

The points were planned from the time per frame measured on a free core
(0.74 s for float and 0.29 s for the fixed point at 3.75 dB), with the fixed
point at 3.75 and 3.875 dB and float at 3.6875 and 3.8125 dB. Both runs were
made on a machine shared with other work, the fixed point on three processes
and float on four::

   make accuracy ACC_MODELS=fixed ACC_EBN0="3.75 3.875" ACC_PROCESSES=3
   make accuracy ACC_MODELS=float ACC_EBN0="3.6875 3.8125" ACC_PROCESSES=4

.. list-table::
   :header-rows: 1

   * - model
     - Eb/N0 (dB)
     - frames
     - frame errors
     - FER
     - mean iterations
   * - ``float``
     - 3.6875
     - 5,000
     - 146
     - 0.0292
     - 4.17
   * - ``float``
     - 3.8125
     - 5,000
     - 9
     - 0.0018
     - 3.17
   * - ``fixed``
     - 3.75
     - 5,000
     - 117
     - 0.0234
     - 5.10
   * - ``fixed``
     - 3.875
     - 5,000
     - 3
     - 0.0006
     - 4.17

Floating-point Min-max reaches FER 1e-2 at 3.736 dB and the fixed point at
3.779 dB, a gap of 0.043 dB against the 0.3 dB of the requirement.

The own-edge rule that the specification first gave, in which an element
found on edge n gives edge n the min2 of its own delta, made the fixed-point
decoder fail every frame of the default code between 3.25 and 4.25 dB that
was run. That rule is kept as the option ``fixed:1024``. With it the APP
decisions improve in the first iteration and then break away from the
codeword in later ones, even on frames whose channel decisions are already a
codeword (seen on g64_z21 at 7 dB). With et = 1 at high Eb/N0 the decoder
still stops with OK when an early iteration is clean (6.5 dB on the default
code). The cause is the rule itself. When a basis element was found on edge
n, edge n gets min2 of the same delta, which is often far above what the row
can offer through other deltas, so the true symbol of edge n is penalized.
Replacing the rule by a basis rebuilt without edge n removes the failure, with
truncation to NM = 16, the fill value and 6-bit saturation left as specified.

Two other rules were measured as options before the second value of the
specification was found. The committed cases follow the specification
(``fixed``).

.. list-table::
   :header-rows: 1

   * - model name
     - own-edge rule
   * - ``fixed``
     - the second value r_k of the specification (see Own-edge rule options)
   * - ``fixed:1024``
     - min2 of the same delta, the rule first specified
   * - ``fixed:16``
     - the minimum basis rebuilt from the trellis with edge n excluded
   * - ``fixed:32``
     - each basis element k keeps a replacement (coordinates and value) that is the cheapest delta with bit k set in its coordinates, read with edge_k excluded; edge n uses it in place of element k

The replacement of ``fixed:32`` is exact when edge n owns one basis element.
Its value takes the place of min2, but its coordinates are new, so it adds
p x p bits to each check state (36 at GF(64), about 9.2 kbit of check-state
SRAM at 256 rows).

The figures below were produced at the demapper scale of 1.5 with fewer
frames than the 5,000 per point that the requirement names, because a point
was stopped once it had 50 frame errors and each point was capped at 2,000
frames. The frames column gives exactly what was run. The command was::

   PYTHONPATH=dv/model python3 -m nblmodel accuracy --ebn0 3.625 3.75 3.875 4.0 \
       --frames 2000 --max-errors 50 --models float fixed:32

.. list-table::
   :header-rows: 1

   * - Eb/N0 (dB)
     - float frames
     - float FER
     - ``fixed:32`` frames
     - ``fixed:32`` FER
   * - 3.625
     - 800
     - 0.081
     - 400
     - 0.18
   * - 3.75
     - 2,000
     - 0.0085
     - 1,800
     - 0.030
   * - 3.875
     - 2,000
     - 0 (no error)
     - 2,000
     - 0.004
   * - 4.0
     - 2,000
     - 0 (no error)
     - 2,000
     - 0.001

The floating-point decoder reaches FER 1e-2 at 3.741 dB and ``fixed:32`` at
3.818 dB, a gap of 0.077 dB against the target of 0.3 dB. The decoder with
the rule first specified (``fixed:1024``) failed 200 of 200 frames at
3.75 dB and at 4.0 dB, so it has no crossing and misses the target. The full
run that the requirement asks for is::

   PYTHONPATH=dv/model python3 -m nblmodel accuracy --ebn0 3.625 3.75 3.875 4.0 \
       --frames 5000 --models float fixed fixed:32

One punctured block column raises the rate to 0.87 and costs far more in the
fixed-point decoder, even with the own-edge rule replaced. At 4.25 dB with
``--punct 1`` the results were:

.. list-table::
   :header-rows: 1

   * - model
     - NM
     - frames
     - FER
   * - float
     - full vector
     - 400
     - 0.065
   * - ``fixed:1024``
     - 16
     - 200
     - 1.0
   * - ``fixed:32``
     - 16
     - 200
     - 0.685
   * - ``fixed:32``
     - 64
     - 200
     - 0.305
   * - ``fixed:16``
     - 16
     - 200
     - 0.55
   * - ``fixed:16``
     - 64
     - 200
     - 0.18

An erased symbol makes every basis element of its rows come from its own edge,
so ``fixed:32`` falls back to sequential replacement there, and truncation to
NM = 16 with the fill value loses the most at that single point. Measured
around FER 1e-2, the specification reaches the punctured target by a small
margin (section Punctured and shortened decoding).

The demapper scale was chosen with ``fixed:32`` at 3.75 dB, 400 frames per
scale and seed 21:

.. list-table::
   :header-rows: 1

   * - scale
     - 0.5
     - 0.75
     - 1.0
     - 1.25
     - 1.5
     - 1.75
     - 2.0
   * - frame errors of 400
     - 310
     - 50
     - 16
     - 10
     - 6
     - 10
     - 13

Other options that keep the stored 6-bit LLR were tried on 32 frames at
4.0 dB, at a demapper scale of 1.0 and with the own-edge rule first
specified: keeping entries at SAT through the phase-2 renormalization,
skipping the subtraction where the APP entry is below the old message
(``fixed:2``) and reading unstored symbols as SAT (``fixed:4``). Every one of
the 32 frames failed with each of them and with their combinations.

Keeping entries at SAT through the phase-2 renormalization later became the
specification, because without it the decoder leaves the codeword when early
termination is off. With the second values r_k and the phase-2 renormalization
of saturated sums (the option ``fixed:1``), 40 of 40 default-code frames at
4.0 dB reached the codeword within 3 iterations and ended wrong after 10
iterations without early termination, and 0 of 40 ended wrong with early
termination. With the specification, 0 of 40 ended wrong either way. On the
same 600 frames at 3.75 dB with early termination, the specification had 12
frame errors and ``fixed:1`` had 14.

GF(128) and GF(256) codes
~~~~~~~~~~~~~~~~~~~~~~~~~

The GF(256) reference code ``g256_r56`` and the GF(128) code ``g128_r56`` of
the same shape were compared at NM = 24 with 5,000 frames per point and no
stop at an error count. Runs of 200 and 400 frames placed two or three
points for each decoder around FER 1e-2. Every run used four processes on a machine
shared with a whole-block synthesis and other tests, so the wall times are
those of a loaded machine::

   make accuracy ACC_CODE=g256_r56 ACC_MODELS=float ACC_EBN0="3.8125 3.9375" ACC_PROCESSES=4
   make accuracy ACC_CODE=g256_r56 ACC_MODELS=fixed ACC_EBN0="3.875 4.0" ACC_PROCESSES=4
   make accuracy ACC_CODE=g128_r56 ACC_MODELS=float ACC_EBN0="3.75 3.8125 3.875" ACC_PROCESSES=4
   make accuracy ACC_CODE=g128_r56 ACC_MODELS=fixed ACC_EBN0="3.8125 3.875 3.9375" ACC_PROCESSES=4

.. list-table::
   :header-rows: 1

   * - code
     - model
     - Eb/N0 (dB)
     - frames
     - frame errors
     - FER
     - mean iterations
   * - g256_r56
     - ``float``
     - 3.8125
     - 5,000
     - 213
     - 0.0426
     - 4.45
   * - g256_r56
     - ``float``
     - 3.9375
     - 5,000
     - 11
     - 0.0022
     - 3.20
   * - g256_r56
     - ``fixed``
     - 3.875
     - 5,000
     - 210
     - 0.042
     - 5.52
   * - g256_r56
     - ``fixed``
     - 4.0
     - 5,000
     - 10
     - 0.002
     - 4.26
   * - g128_r56
     - ``float``
     - 3.75
     - 5,000
     - 189
     - 0.0378
     - 4.38
   * - g128_r56
     - ``float``
     - 3.8125
     - 5,000
     - 42
     - 0.0084
     - 3.64
   * - g128_r56
     - ``float``
     - 3.875
     - 5,000
     - 4
     - 0.0008
     - 3.17
   * - g128_r56
     - ``fixed``
     - 3.8125
     - 5,000
     - 156
     - 0.0312
     - 5.32
   * - g128_r56
     - ``fixed``
     - 3.875
     - 5,000
     - 33
     - 0.0066
     - 4.63
   * - g128_r56
     - ``fixed``
     - 3.9375
     - 5,000
     - 1
     - 0.0002
     - 4.17

.. list-table::
   :header-rows: 1

   * - code
     - ``float`` at FER 1e-2 (dB)
     - ``fixed`` at FER 1e-2 (dB)
     - gap (dB)
     - wall time, ``float`` and ``fixed``
   * - g256_r56
     - 3.874
     - 3.934
     - 0.060
     - 1,022 s and 1,205 s
   * - g128_r56
     - 3.805
     - 3.858
     - 0.053
     - 520 s and 802 s

The fixed point as specified meets the 0.3 dB of the requirement on both
codes, so the fixed point at p = 7 and 8 is frozen. A first float run of
``g128_r56`` at 3.75 and 3.875 dB alone (495 s) put FER 1e-2 at 3.782 dB from
1 frame error at 3.875 dB, and the run above added 3.8125 dB to bring the
upper point close to 1e-2. Its point at 3.75 dB has the seed of the first run
and gave the same 189 errors.

With the first block column of ``g256_r56`` punctured (``--punct 1``), the
63 symbols of that column start with bit LLRs of 0 in both decoders, so all
256 symbols tie and the fixed point keeps indices 0 to 23. The runs were
placed as above, with 200 and 400 frames at 4.25 to 4.75 dB::

   make accuracy ACC_CODE=g256_r56 ACC_MODELS=float ACC_EBN0="4.4375 4.5625" ACC_PROCESSES=4 \
       ACC_OPTIONS="--punct 1"
   make accuracy ACC_CODE=g256_r56 ACC_MODELS=fixed ACC_EBN0="4.8125 4.9375" ACC_PROCESSES=4 \
       ACC_OPTIONS="--punct 1"

.. list-table::
   :header-rows: 1

   * - model
     - Eb/N0 (dB)
     - frames
     - frame errors
     - FER
     - mean iterations
   * - ``float``
     - 4.4375
     - 5,000
     - 173
     - 0.0346
     - 4.43
   * - ``float``
     - 4.5625
     - 5,000
     - 12
     - 0.0024
     - 3.34
   * - ``fixed``
     - 4.8125
     - 5,000
     - 85
     - 0.017
     - 5.70
   * - ``fixed``
     - 4.9375
     - 5,000
     - 4
     - 0.0008
     - 4.69

Floating-point Min-max reaches FER 1e-2 at 4.496 dB and the fixed point at
4.834 dB, a gap of 0.338 dB, which misses the 0.3 dB of the requirement by
0.038 dB. The runs took 926 s and 1,056 s. The puncture costs floating point
0.62 dB and the fixed point 0.90 dB on this code, against 0.63 dB and 0.85 dB
on the default code.

The halved channel sum (``fixed:CHANNEL_HALF``), the one other channel rule
that was tried, did worse on the same frames. With 400 frames at 4.75 dB and
seed 5 it had 185 frame errors (8.62 iterations on average) where the
specification had 28 (6.58)::

   make accuracy ACC_CODE=g256_r56 ACC_MODELS=fixed ACC_EBN0=4.75 ACC_FRAMES=400 \
       ACC_PROCESSES=4 ACC_OPTIONS="--punct 1 --seed 5"
   make accuracy ACC_CODE=g256_r56 ACC_MODELS=fixed:CHANNEL_HALF ACC_EBN0=4.75 \
       ACC_FRAMES=400 ACC_PROCESSES=4 ACC_OPTIONS="--punct 1 --seed 5"

The options that narrowed the punctured gap of the default code
(``ERASED_BASIS`` with ``PUNCT_REGEN``, section Punctured and shortened
decoding) were not run on ``g256_r56``.

Own-edge rule options
~~~~~~~~~~~~~~~~~~~~~

The options in this subsection keep the check state at 147 bits at GF(64).
Each one changes only the second value that the state stores for a basis
element in place of min2. Recovery stays as specified, so an element found on
edge n contributes its second value to edge n and its min1 to every other
edge. The check-node unit computes the second value once the basis and the
coordinate matrix are known, and neither the recovery logic nor the
check-state RAM changes. The first rule of the table below reached the
target and is now the specification (``fixed``). It was measured as the
option ``fixed:64``, which the model no longer has, and the figures below
give it its present name.

.. list-table::
   :header-rows: 1

   * - model name
     - second value r_k of basis element k
   * - ``fixed``
     - the smallest value over the table entries whose coordinates have bit k
       set, where an entry whose edge is edge_k gives its min2 and any other
       entry gives its min1
   * - ``fixed:128``
     - as ``fixed``, searched only over the entries whose highest
       coordinate bit is k (the entries that element k brings into the span)
   * - ``fixed:256``
     - as ``fixed``, but only the delta of element k itself gives its min2
       and every other entry gives its min1, even when its edge is edge_k
   * - ``fixed:512``
     - the smaller of min2_k and the largest min1 of the basis
   * - ``fixed:1024``
     - min2_k, the min2 of the delta of element k, as first specified

Every table entry with bit k set in its coordinates comes at or after element
k in the (min1, delta) order of the basis selection. A search restricted to
the entries at or above k in that order is therefore the same as
``fixed``, and ``fixed:128`` is the narrower search that was measured
instead. For the same reason, the coordinates of the entry that gives r_k
involve only elements whose min1 is at most r_k. When edge n owns exactly one
basis element, ``fixed`` thus gives the same vector as the exact
replacement of ``fixed:32``, which the tests check on random rows at GF(16),
GF(32) and GF(64). The two differ only for an edge that owns two or more
elements.

The curve of ``fixed:1`` was measured before saturated sums were kept at SAT
through the phase-2 renormalization, and the second value was then the only
difference from the specification. The specification (``fixed``) was run
again afterwards with the same frames, 50 frame errors or 2,000 frames per
point::

   PYTHONPATH=dv/model python3 -m nblmodel accuracy --ebn0 3.625 3.75 3.875 4.0 \
       --frames 2000 --max-errors 50 --models fixed

It reaches FER 1e-2 at 3.792 dB, 0.051 dB from the floating-point decoder,
against the target of 0.3 dB. Every other option of this subsection and of
the section above was also measured before that change, so to repeat one of
its runs you add 1 to the option number (``fixed:513`` for ``fixed:512``).

Each option was first run on 200 frames at 3.75 and 4.0 dB. An option with an
FER above 0.1 at 4.0 dB was dropped. ``fixed`` and ``fixed:512`` then ran
the curve at the points of the table above, with the same frames as the
floating-point run, and the float points around its crossing were run again.
The conditions are those of the table above (default code, 10 iterations with
early termination, demapper scale 1.5, seed 11). The FER at 3.75 and 4.0 dB of
those two options comes from the curve. In the screening run they had 3 and 0
(``fixed``) and 17 and 0 (``fixed:512``) frame errors of 200.

.. list-table::
   :header-rows: 1

   * - model
     - state bits
     - check-state SRAM
     - FER at 3.75 dB
     - FER at 4.0 dB
     - Eb/N0 at FER 1e-2
     - gap to float
     - frames run per point
   * - ``fixed``
     - 147
     - no change
     - 0.026
     - 0 (no error)
     - 3.792 dB
     - 0.051 dB
     - 300, 1,900, 2,000, 2,000
   * - ``fixed:1``
     - 147
     - no change
     - 0.031
     - 0.001
     - 3.819 dB
     - 0.078 dB
     - 300, 1,650, 2,000, 2,000
   * - ``fixed:1024``
     - 147
     - as budgeted
     - 1.0
     - 1.0
     - not reached
     - misses
     - 200 at 3.75 and 4.0 dB
   * - ``fixed:32``
     - 183
     - plus 9.2 kbit
     - 0.030
     - 0.001
     - 3.818 dB
     - 0.077 dB
     - 400, 1,800, 2,000, 2,000
   * - ``fixed:128``
     - 147
     - no change
     - 1.0
     - 0.995
     - not reached
     - dropped
     - 200 at 3.75 and 4.0 dB
   * - ``fixed:256``
     - 147
     - no change
     - 0.82
     - 0.74
     - not reached
     - dropped
     - 200 at 3.75 and 4.0 dB
   * - ``fixed:512``
     - 147
     - no change
     - 0.127
     - 0.016
     - above 4.0 dB
     - more than 0.26 dB
     - 150, 450, 1,950, 2,000

The curve points were:

.. list-table::
   :header-rows: 1

   * - Eb/N0 (dB)
     - ``fixed:1`` errors / frames
     - ``fixed:512`` errors / frames
   * - 3.625
     - 56 / 300
     - 55 / 150
   * - 3.75
     - 51 / 1,650
     - 57 / 450
   * - 3.875
     - 8 / 2,000
     - 51 / 1,950
   * - 4.0
     - 2 / 2,000
     - 32 / 2,000

The float run gave 56 frame errors of 700 at 3.625 dB and 17 of 2,000 at
3.75 dB, so the floating-point decoder again reaches FER 1e-2 at 3.741 dB. It
was not run again at 3.875 and 4.0 dB, which had no error in 2,000 frames in
the earlier run and do not bear on its crossing. ``fixed:1`` matches
``fixed:32`` within the frames run (0.078 dB against 0.077 dB) with 36 fewer
bits per check state.

The commands were::

   PYTHONPATH=dv/model python3 -m nblmodel accuracy --ebn0 3.75 4.0 --frames 200 \
       --models fixed:1 fixed:512 fixed:128 fixed:256 --processes 4
   PYTHONPATH=dv/model python3 -m nblmodel accuracy --ebn0 3.625 3.75 3.875 4.0 \
       --frames 2000 --max-errors 50 --models fixed:1 fixed:512 --processes 3
   PYTHONPATH=dv/model python3 -m nblmodel accuracy --ebn0 3.625 3.75 \
       --frames 2000 --max-errors 50 --models float --processes 4
   PYTHONPATH=dv/model python3 -m nblmodel accuracy --ebn0 4.25 --punct 1 \
       --frames 200 --models fixed:1 --processes 1

The frame seeds depend on the seed, the position of a point in the
``--ebn0`` list and the chunk, so the float run with the first two points
decodes the same frames as the first two points of the curve. The number of
processes only changes where a point that reaches ``--max-errors`` stops.

At the punctured point (``--punct 1``, 4.25 dB, 200 frames) ``fixed:1``
failed 137 frames (FER 0.685), the same count as ``fixed:32``, and
``fixed:512`` failed all 200. That single point overstated the punctured
loss, because the curves are steep there. The curves measured around FER 1e-2
are in the section Punctured and shortened decoding.

``fixed:512`` costs almost nothing in hardware. It needs the largest of up to
p min1 values and one minimum per element, a few hundred cells per lane, and
fits in the stage that writes the state. It has not reached FER 1e-2
at 4.0 dB, at least 0.18 dB later than ``fixed:1``, and it fails every
punctured frame, because an edge that owns the largest element reads its own
min1 back.

A fully parallel search for ``fixed`` needs, for each basis element k and
each of the q - 1 table entries, a 5-bit comparison of the entry's edge with
edge_k, a 6-bit choice between the entry's min1 and min2, and a mask that
forces SAT where bit k of the entry's coordinates is clear. At GF(64) that is
378 edge comparisons and choices and six trees of 62 two-input 6-bit minimum
cells, roughly 13,000 cells per lane by a count of gates (not synthesized).
The check-node unit folds the search instead. It reads eight table entries a
cycle (four at GF_PMAX = 5, two at GF(8)), forms their coordinates from the
coord_i of their set bits, and keeps one running minimum per element. In a
generic Yosys synthesis (not mapped to ASAP7) this grows ``nbl_basis`` from
9,266 to 13,310 cells per lane, of which about 220 are flops. The pass adds 9
cycles at GF_PMAX = 6, so the basis latency that the specification allows is
44 cycles instead of 40 (Design chapter, section Pipeline depths).

Punctured and shortened decoding
--------------------------------

With one punctured block column (``--punct 1``) the specification as it
stands failed 127 of 200 frames of the default code at 4.25 dB (FER 0.635),
against 26 of 400 (0.065) for the floating-point decoder in the earlier run
above. The causes were separated on g64_z21, whose frames decode about ten
times faster, at 4.0 dB with ``--punct 1``, 200 frames, seed 5 and the same
frames for every row::

   PYTHONPATH=dv/model python3 -c "from nblmodel import accuracy; \
       print(accuracy.run_chunk(('g64_z21', 'fixed', 4.0, [5, 0, 0], 200, 10, 1, 1.5, 16, 0)))"

.. list-table::
   :header-rows: 1

   * - model
     - change from the specification
     - frame errors of 200
   * - float
     - full-vector Min-max
     - 7
   * - ``fixed``
     - none
     - 89
   * - ``fixed`` at NM = 64
     - no truncation anywhere
     - 17
   * - ``fixed:131072`` (``VARIANT_DIAG_PUNCT_FULL``)
     - the APP vectors of punctured symbols kept whole, every other vector at NM = 16
     - 19
   * - ``fixed:1048576`` (``VARIANT_PUNCT_NM32``)
     - the APP vectors of punctured symbols kept at 32 entries
     - 63
   * - ``fixed:524288`` (``VARIANT_PUNCT_NM24``)
     - the APP vectors of punctured symbols kept at 24 entries
     - 75
   * - ``fixed:16384`` at NM = 64 (``VARIANT_DIAG_CNU16``)
     - APP vectors whole, the check node fed NM = 16 entries per edge
     - 20
   * - ``fixed:32768`` (``VARIANT_DIAG_CNU_FULL``)
     - APP vectors at NM = 16, the check node fed all q entries per edge
     - 87
   * - ``fixed:16`` at NM = 64
     - no truncation, basis rebuilt without the own edge
     - 12
   * - ``fixed:16``
     - basis rebuilt without the own edge
     - 47
   * - ``fixed:1``
     - saturated sums renormalized (the rule before the present one)
     - 89
   * - ``fixed`` at demapper scale 1.0, 1.25 and 2.0
     - channel scaling
     - 107, 97 and 86
   * - ``fixed:4096`` (``VARIANT_FILL_PLUS``)
     - unstored symbols read as F + 1
     - 98
   * - ``fixed:8192`` (``VARIANT_FILL_DOUBLE``)
     - unstored symbols read as 2F
     - 137
   * - ``fixed:4`` (``VARIANT_UNSTORED_SAT``)
     - unstored symbols read as SAT
     - 199
   * - ``fixed:262144`` (``VARIANT_PUNCT_FILL_SAT``)
     - unstored symbols of punctured symbols only read as SAT
     - 199
   * - ``fixed:2048`` (``VARIANT_UNSTORED_SUB``)
     - the old message subtracted from unstored symbols too
     - 200
   * - ``fixed:65536`` (``VARIANT_UNSTORED_FLOOR``)
     - as ``fixed:2048``, but never below the largest stored u
     - 164

The loss comes from truncating the APP vectors of the punctured symbols to NM
entries. A punctured symbol has no channel vector, so its APP is the sum of
the relaxed check messages alone. Those messages take few distinct values
with many ties, and each layer's truncation drops information that the next
layer cannot recover. Keeping only those 21 vectors whole removes almost all
of the loss (19 errors against 17 with no truncation at all), while the
truncation of the check-node input costs little (20). The fill value is not
the cause, because every change to it, up or down, made the decoder worse.
Keeping 24 or 32 entries for the punctured symbols recovers only part of the
loss (75 and 63 errors). The
saturated-sum rule and the demapper scale do not matter here. The own-edge
rule costs the rest, because an erased edge owns every basis element of its
rows in the first iteration (12 errors with the rebuilt basis and no
truncation, against 7 for float).

On the default code at 4.25 dB (200 frames, seed 5) the same two changes
were checked together and apart. Keeping the punctured APP vectors whole
(``fixed:131072``) gave 57 frame errors (FER 0.285), and adding the rebuilt
basis (``fixed:131088``) gave 25 (0.125), against 127 for the specification
and 0.065 for float. With 24 block columns the rows are longer, so the own-edge
rule costs more here than on g64_z21, and neither change alone comes close.

The first attempt changed no rule of the specification, because none of its
options that keep the stored format came close. Whole vectors of the one
punctured column of the default code (63 symbols of 384 bits instead of 158)
add 14,238 bits, which takes the SRAM total to 388,830 bits, over the
380,000-bit limit of the specification.

Second attempt
~~~~~~~~~~~~~~

The second attempt looked for rules that keep the 158-bit APP word and the
SRAM total of the design chapter (section Memories). The options are
``VARIANT_*`` bits of ``nblmodel.fixed``, and you can give them by name
without the prefix, joined by ``+`` (``fixed:ERASED_BASIS+PUNCT_REGEN``), to
the ``accuracy`` command and to ``run_chunk``. An option that changes an APP
vector or a u changes only those of punctured symbols. The options marked as
diagnostic do not fit the memory and only locate the loss.

.. list-table::
   :header-rows: 1

   * - option
     - rule
     - punctured APP word
   * - ``ERASED_BASIS``
     - An edge whose v-to-c vector is uniform (every listed LLR 0) is left
       out of the trellis. The state then holds the basis of the other edges
       with rank p, min1 0 and that edge as owner of every element, and each
       element's value as its second value (SAT for the unit vectors that
       complete the basis). That edge reads the exact message of the other
       edges, and every other edge reads 0. With two uniform edges in a row
       every edge reads 0.
     - as specified
   * - ``PUNCT_FIRST_WHOLE``
     - In iteration 0 the first layer that holds the column writes the APP
       vector whole.
     - one check message, which fits in 84 bits as a basis form (coordinate
       matrix turned into the variable domain, offset, six values, decision)
   * - ``PUNCT_SECOND_WHOLE``
     - as ``PUNCT_FIRST_WHOLE`` for the second layer that holds the column
     - two messages in basis form, 162 bits
   * - ``PUNCT_FIRST_SKIP``
     - In iteration 0 the first layer that holds the column does not write
       the APP vector, and in iteration 1 that layer does not subtract its
       old message.
     - as specified
   * - ``PUNCT_LLR2``, ``PUNCT_LLR3``, ``PUNCT_LLR4``
     - 45, 30 or 23 entries with 2-, 3- or 4-bit LLRs in steps of 1, or of 2
       or 4 with ``PUNCT_STEP2`` or ``PUNCT_STEP4``, rounded and clipped
     - 158, 156 or 157 bits
   * - ``PUNCT_LEVELS``
     - every entry as a 2-bit code for 0 or one of three levels of the
       vector, the levels chosen for the least squared error (a bound for
       such formats rather than a hardware rule)
     - 64 x 2 + 3 x 6 = 146 bits
   * - ``DIAG_PUNCT_LEVELS8``
     - as ``PUNCT_LEVELS`` with seven levels (diagnostic)
     - 234 bits
   * - ``DIAG_PUNCT_FULL_FIRST``
     - APP vectors kept whole in iteration 0 only (diagnostic)
     - 384 bits
   * - ``PUNCT_REGEN``
     - The u of a punctured edge is the renormalized sum of the latest
       messages of the other layers that hold its column, each recovered from
       that layer's check state, in place of the APP vector minus the old
       message.
     - only its decision is read
   * - ``DIAG_PUNCT_EXACT``
     - A punctured edge reads the message of the basis rebuilt without it,
       as ``fixed:16`` does for every edge (diagnostic).
     - as specified, with a second basis per row
   * - ``DIAG_PUNCT_ERASED``
     - Every punctured edge is treated as uniform by the rule of
       ``ERASED_BASIS`` (diagnostic).
     - as specified

The options were first run on g64_z21 under the conditions of the first
table (4.0 dB, 200 frames, seed 5, the same frames for every row), and the
more promising ones on the default code at 4.25 dB (200 frames, seed 5).
The command is that of the first table with the option in place of
``fixed``, and with ``g64_r56`` and 4.25 for the default code.

.. list-table::
   :header-rows: 1

   * - model
     - g64_z21 frame errors of 200
     - default code frame errors of 200
   * - float
     - 7
     - not run on these frames (0.065 in the earlier run)
   * - ``fixed`` (specification)
     - 89
     - 127
   * - ``fixed:ERASED_BASIS``
     - 85
     - 134
   * - ``fixed:PUNCT_FIRST_WHOLE``
     - 51
     - not run
   * - ``fixed:ERASED_BASIS+PUNCT_FIRST_WHOLE``
     - 35
     - 113
   * - ``fixed:ERASED_BASIS+PUNCT_FIRST_WHOLE+PUNCT_SECOND_WHOLE``
     - not run (column of weight 2)
     - 76
   * - ``fixed:PUNCT_FIRST_SKIP``
     - 100
     - not run
   * - ``fixed:ERASED_BASIS+PUNCT_FIRST_SKIP``
     - 84
     - not run
   * - ``fixed:PUNCT_LLR2+PUNCT_STEP2``
     - 200
     - not run
   * - ``fixed:PUNCT_LLR2+PUNCT_STEP4``
     - 198
     - not run
   * - ``fixed:PUNCT_LLR3``
     - 200
     - not run
   * - ``fixed:PUNCT_LLR3+PUNCT_STEP2``
     - 135
     - not run
   * - ``fixed:PUNCT_LLR4``
     - 137
     - not run
   * - ``fixed:PUNCT_LLR4+PUNCT_STEP2``
     - 63
     - not run
   * - ``fixed:PUNCT_LLR4+PUNCT_STEP4``
     - 120
     - not run
   * - ``fixed:ERASED_BASIS+PUNCT_LLR4+PUNCT_STEP2``
     - 43
     - 141
   * - ``fixed:PUNCT_LEVELS``
     - 158
     - not run
   * - ``fixed:DIAG_PUNCT_LEVELS8``
     - 38
     - not run
   * - ``fixed:DIAG_PUNCT_FULL_FIRST``
     - 32
     - 49
   * - ``fixed:ERASED_BASIS+DIAG_PUNCT_FULL_FIRST``
     - not run
     - 46
   * - ``fixed:PUNCT_REGEN``
     - 19
     - 57
   * - ``fixed:ERASED_BASIS+PUNCT_REGEN``
     - 21
     - 50
   * - ``fixed:PUNCT_REGEN+DIAG_PUNCT_EXACT``
     - 18
     - 26
   * - ``fixed:PUNCT_REGEN+DIAG_PUNCT_ERASED``
     - 200
     - not run

The precision of the values matters as much as the number of entries.
Every entry kept as one of four values fails almost every frame, and even
seven levels chosen for each vector lose 19 frames against whole vectors (38
against 19 errors). The relaxed messages to a punctured symbol differ by one
or two units between many symbols, so a step of 2 or a few levels removes
much of what the next layer needs. Of the formats that fit the APP word, only
23 entries of 4 bits in steps of 2 (63 errors, 157 bits) did better than the
specification on g64_z21, about as well as 32 entries at 6 bits. With
``ERASED_BASIS`` on the default code it was worse than the specification (141
against 127 errors).

The loss happens in iteration 0. Keeping the punctured vectors whole in
iteration 0 alone does as well as keeping them whole throughout (49 against
57 errors on the default code). In iteration 0 a punctured APP vector is the
sum of the messages of the layers that have run, so a layer reads the sum
truncated after the previous one, and each truncation puts the fill value in
place of entries that the next sum needs. The first message alone fits the
APP word as a basis form, and ``PUNCT_FIRST_WHOLE`` with ``ERASED_BASIS``
removes most of the loss on g64_z21, whose punctured column is in both layers.
The punctured column of the default code is in all four layers, so the later
sums still lose, and two messages in basis form already need 162 bits.
Skipping the first write only delays the loss by one layer.

``PUNCT_REGEN`` avoids the truncated sum without storing it. The other
layers' check states already hold every message that a punctured symbol has
received, so a punctured edge can recover them and add them. It gave the same
decisions as whole vectors on every frame compared (six frames in its test,
and the same errors and iterations in both 200-frame runs), because a whole
APP vector minus the old message is that sum. The own-edge rule then costs the
rest. ``ERASED_BASIS`` repairs it for an erased edge, which gives the first
layer the exact message, while a punctured edge later owns most basis
elements of its rows with a weak but non-uniform u. Treating that edge as
erased in every iteration (``DIAG_PUNCT_ERASED``) cuts the only path between
the other edges of its rows and fails every frame, and the exact message
(``DIAG_PUNCT_EXACT``) needs a second basis of about 75 bits per row, about
18.9 kbit for the 252 rows that hold the punctured column of the default
code.

Measured curves
~~~~~~~~~~~~~~~

Because the curves with one punctured column are steep, the FER at one
point says little about the distance in Eb/N0. The specification, the
floating-point decoder and ``ERASED_BASIS`` with ``PUNCT_REGEN`` were
therefore run at points around FER 1e-2, with 3,000 frames per point, no
stop at an error count, and 2 processes::

   make accuracy ACC_PROCESSES=2 ACC_FRAMES=3000 ACC_MODELS=float \
       ACC_EBN0="4.375 4.5" ACC_OPTIONS="--punct 1"
   make accuracy ACC_PROCESSES=2 ACC_FRAMES=3000 ACC_MODELS=float \
       ACC_EBN0=4.25 ACC_OPTIONS="--punct 1"
   make accuracy ACC_PROCESSES=2 ACC_FRAMES=3000 ACC_MODELS=fixed \
       ACC_EBN0="4.5 4.625" ACC_OPTIONS="--punct 1"
   make accuracy ACC_PROCESSES=2 ACC_FRAMES=3000 ACC_MODELS=fixed \
       ACC_EBN0=4.75 ACC_OPTIONS="--punct 1"
   make accuracy ACC_PROCESSES=2 ACC_FRAMES=3000 \
       ACC_MODELS=fixed:ERASED_BASIS+PUNCT_REGEN ACC_EBN0="4.375 4.5" \
       ACC_OPTIONS="--punct 1"

A point that was the only one of its command has the seeds of the first
point of a two-point command, so 4.25 dB shares its noise with 4.375 dB for
float, and 4.75 dB with 4.5 dB for ``fixed``.

.. list-table::
   :header-rows: 1

   * - model
     - Eb/N0 (dB)
     - frames
     - frame errors
     - FER
     - mean iterations
   * - ``float``
     - 4.25
     - 3,000
     - 222
     - 0.074
     - 5.00
   * - ``float``
     - 4.375
     - 3,000
     - 24
     - 0.0080
     - 3.68
   * - ``float``
     - 4.5
     - 3,000
     - 0
     - 0
     - 3.04
   * - ``fixed``
     - 4.5
     - 3,000
     - 282
     - 0.094
     - 6.47
   * - ``fixed``
     - 4.625
     - 3,000
     - 44
     - 0.0147
     - 5.15
   * - ``fixed``
     - 4.75
     - 3,000
     - 2
     - 0.00067
     - 4.37
   * - ``fixed:ERASED_BASIS+PUNCT_REGEN``
     - 4.375
     - 3,000
     - 202
     - 0.067
     - 6.05
   * - ``fixed:ERASED_BASIS+PUNCT_REGEN``
     - 4.5
     - 3,000
     - 22
     - 0.0073
     - 4.80

With 3,000 frames per point the floating-point decoder reached FER 1e-2 at
4.362 dB, the specification at 4.640 dB and ``ERASED_BASIS`` with
``PUNCT_REGEN`` at 4.483 dB. The first attempt took the gap at 4.25 dB (FER
0.635 against 0.065) as a miss, which these curves do not confirm.

Float and the specification were then run with 5,000 frames per point, the
number of the requirement, with no stop at an error count. The point at
4.5625 dB was run alone and so shares its noise with 4.625 dB::

   make accuracy ACC_MODELS=float ACC_EBN0="4.3125 4.375 4.4375" ACC_PROCESSES=2 \
       ACC_OPTIONS="--punct 1"
   make accuracy ACC_MODELS=fixed ACC_EBN0="4.625 4.6875 4.75" ACC_PROCESSES=1 \
       ACC_OPTIONS="--punct 1"
   make accuracy ACC_MODELS=fixed ACC_EBN0=4.5625 ACC_PROCESSES=1 ACC_OPTIONS="--punct 1"

.. list-table::
   :header-rows: 1

   * - model
     - Eb/N0 (dB)
     - frames
     - frame errors
     - FER
     - mean iterations
   * - ``float``
     - 4.3125
     - 5,000
     - 135
     - 0.0270
     - 4.21
   * - ``float``
     - 4.375
     - 5,000
     - 46
     - 0.0092
     - 3.70
   * - ``float``
     - 4.4375
     - 5,000
     - 8
     - 0.0016
     - 3.27
   * - ``fixed``
     - 4.5625
     - 5,000
     - 176
     - 0.0352
     - 5.71
   * - ``fixed``
     - 4.625
     - 5,000
     - 56
     - 0.0112
     - 5.14
   * - ``fixed``
     - 4.6875
     - 5,000
     - 14
     - 0.0028
     - 4.71
   * - ``fixed``
     - 4.75
     - 5,000
     - 2
     - 0.0004
     - 4.36

Interpolated on the logarithm of the FER, float reaches FER 1e-2 at
4.370 dB and the specification at 4.630 dB, a gap of 0.260 dB against the
0.3 dB of the requirement. ``ERASED_BASIS`` with ``PUNCT_REGEN`` was not run
with 5,000 frames.

Option for the design
~~~~~~~~~~~~~~~~~~~~~

``ERASED_BASIS`` with ``PUNCT_REGEN`` more than halves the gap and adds no
SRAM bit. The check state keeps its 147 bits and the APP word its format. The
RTL would need these changes, which have not been made:

- ``nbl_cnu`` flags an edge whose u arrives with every listed LLR at 0, keeps
  its deviations out of the trellis, and writes the state of such a row by the
  rule of ``ERASED_BASIS``, without the second-value pass.
- ``nbl_code`` marks the edges of punctured columns and gives, for each group,
  the check-state and edge-RAM addresses of the rows that hold the same
  symbols in every other layer of the column. Those rows span at most two
  groups of each layer, so a group reads two words of each RAM per other
  layer and rotates them across the lanes by the difference of the shifts.
- ``nbl_vnu`` forms u of a punctured edge from those states. It recovers one
  message per other layer (three at the default code), rotates each into the
  domain of the edge, adds them with saturation and renormalizes. The other
  layers' states do not change between phase 1 and phase 2 of a layer, so the
  lane can keep the sum of phase 1 for phase 2 (384 flop bits for each of the
  two groups in flight).
- ``nbl_ctrl`` extends the pending marks of the check-state words to these
  reads, because a punctured edge must not read another layer's state before
  its write.

The extra recoveries must not take slots of their own. Three more slots per
group would add about 13% to the 30,352 predicted cycles per codeword, past
the 32,000 of the requirement. One more recovery circuit per lane can do them
in the slots before the punctured edge's own. By the breakdown of the lane in
the design chapter (section Synthesis results) that is about 1,073 um2 a lane, or
8,600 um2 for eight lanes, which is an estimate and has not been
synthesized. The check-state and edge RAMs each get six more reads per group
at the default code, which fit in the free cycles of their single ports, but
the timing of those reads has not been worked out.

The options of this section are experiments of the model only. The
specification and the committed cases are unchanged.

With 40 shortened symbols (``--short 40``) on the default code, each point
was run with 5,000 frames and no stop at an error count, float on two
processes and the fixed point on one::

   make accuracy ACC_MODELS=float ACC_EBN0="3.6875 3.75 3.8125" ACC_PROCESSES=2 \
       ACC_OPTIONS="--short 40"
   make accuracy ACC_MODELS=fixed ACC_EBN0="3.625 3.75 3.875" ACC_PROCESSES=1 \
       ACC_OPTIONS="--short 40"

.. list-table::
   :header-rows: 1

   * - model
     - Eb/N0 dB
     - frames
     - frame errors
     - FER
     - mean iterations
   * - float
     - 3.6875
     - 5,000
     - 73
     - 0.0146
     - 3.83
   * - float
     - 3.75
     - 5,000
     - 20
     - 0.0040
     - 3.35
   * - float
     - 3.8125
     - 5,000
     - 6
     - 0.0012
     - 2.98
   * - ``fixed``
     - 3.625
     - 5,000
     - 606
     - 0.1212
     - 6.40
   * - ``fixed``
     - 3.75
     - 5,000
     - 62
     - 0.0124
     - 4.82
   * - ``fixed``
     - 3.875
     - 5,000
     - 7
     - 0.0014
     - 3.99

Interpolated on the logarithm of the FER, float reaches FER 1e-2 at
3.706 dB and the fixed point at 3.762 dB, a gap of 0.056 dB against the
target of 0.3 dB. An earlier run with 1,000 frames per point gave 3.713 and
3.750 dB.

Stall prediction
----------------

``schedule`` orders the edges as the architecture describes. A column of
layer L feeds layer L+1 when the symbols that the last group of layer L writes
for it meet the symbols that group 0 of layer L+1 reads for it. The phase-2
order of layer L puts the feeding columns first and the phase-1 order of layer
L+1 puts them last, each part in table order.

The cycle model gives each lane one vector per 4-cycle slot in each of the
two streams. A phase-1 read waits until the last write of each symbol it reads
has completed, and until the check state of its (layer, group) was written.
The state of a group is ready P1 + basis cycles after its last phase-1 read,
its phase-2 re-reads then issue one per slot, and each write completes P2
cycles after its re-read. Phase 1 of a group also waits for the basis of the
group two before it (two trellis buffers). The APP init is counted apart at
LANES/4 symbols per cycle.

.. list-table::
   :header-rows: 1

   * - g64_r56, 10 iterations, no early termination
     - ordering rule
     - table order
   * - decode cycles (first read to last write)
     - 29,596
     - 31,932
   * - cycles per iteration after the first
     - 2,944
     - 3,184
   * - stall at a layer boundary, mean and max
     - 15.7 and 40
     - 74.1 and 76
   * - APP init
     - 756
     - 756
   * - cycles per codeword
     - 30,352
     - 32,688

These figures are for LANES = 8 and the limits of the specification, P1 = 16,
P2 = 20 and a basis latency of 44, against the ideal of 28,800 cycles without
stalls and the requirement of at most 32,000 per codeword. Run ``schedule``
with other depths to see their effect. With P1 = 8 and P2 = 10 the ordering
rule gives 29,914 per codeword, with a basis latency of 40 it gives 30,228,
and with 60 it gives 30,848.

GF(256) build
~~~~~~~~~~~~~

The GF(256) build keeps the slot of four cycles per vector, since its
trellis takes the NM/4 = 6 deviations of a vector per cycle, and it keeps
the lanes, the two trellis buffers and the APP init at LANES/4 symbols per
cycle. Its wider units change only P1, P2 and the basis latency, so the same
predictor serves it: run ``schedule`` with the depths of that build and
``--pipes 1``, since the build has one core. NM and GF_PMAX enter only
through those three depths. For example::

   PYTHONPATH=dv/model python3 -m nblmodel schedule --code g256_r56 --p1 24 --p2 28 --basis 60 --pipes 1

prints the same lines as for the default build, and the ordering-rule line
gives the cycles per codeword that a throughput test compares with. Run it
for g256_r56 and for g64_r56, each with the depths that the build has at its
field. The ordering rule applies to g256_r56 as to the default code (its
layers feed the next through 4 to 7 columns).

.. list-table::
   :header-rows: 1

   * - P1, P2, basis
     - g256_r56 per codeword
     - g64_r56 per codeword
   * - 16, 20, 44
     - 30,272
     - 30,352
   * - 20, 24, 60
     - 31,196
     - 31,168
   * - 24, 28, 80
     - 33,516
     - 33,488

Phase 1 of a group waits for the basis of the group two before it, so the
basis latency weighs most. With P1 = 16 and P2 = 20, a basis latency of 80
already gives 32,036 cycles per codeword on g256_r56, above the target of
32,000. The predictor does not model the rate of the basis unit, so a code
whose rows have dc below 16 at GF(128) and GF(256), or below 12 at lower
fields, may take longer than predicted on that build.

Two decode cores
~~~~~~~~~~~~~~~~

``schedule`` also prints a line for the build with two decode cores
(``--pipes``, 2 by default), and ``predict_pipes`` in ``schedule`` computes
it. It runs twelve equal decodes through one shared front end and the cores
and averages the cycles between finishes over the last six. Each core
decodes for the cycles of the one-core prediction above. The front end
handles one job at a time. Staging streams the LLRs at the pace of the rate
matcher, one bit LLR and so one 16-byte beat in 16 cycles, after a read round
trip of ``--read-latency`` cycles (40 by default), and it starts once the init
of the job before has emptied the staging RAM. The init goes through the one
``nbl_symllr`` at LANES/4 symbols per cycle plus a pipeline latency of 17
cycles, 773 cycles at the default code, which is 17 more than the APP init in
the one-core table above. A staged decode goes to the lowest empty core.
When no core is empty, it goes to the core whose output ``nbl_out`` is
reading, and its init holds its last row until that read ends. ``nbl_out``
reads the finished cores in the order they finish, one APP row per cycle, and
a core is empty once its rows are read. Completions are in job order and wait
for nothing else, so the model leaves them out.

.. list-table::
   :header-rows: 1

   * - g64_r56, 10 iterations, no early termination, two cores
     - cycles
   * - decode on one core
     - 29,596
   * - init on one core
     - 773
   * - between two decodes on one core
     - 30,369
   * - front end per decode (staging 9,112, init 773)
     - 9,885
   * - per codeword in steady state
     - 15,185

The front end needs 9,885 cycles per decode, about a third of a core's
30,369, so the cores alternate and each codeword takes half a core's period.
A decode shorter than about twice the front end's time is paced by the front
end instead, as with one iteration.

``make top_cases`` writes the figure per codeword for the tests and fails
when the two-core line is missing. The test ``throughput2`` of ``make
test_top2`` requires the measured steady state within 2 % of it, and the
design chapter (section "Second decoder pipeline") gives the measured figure.

``dv/model/tests/test_schedule_pipes.py`` checks that the one-core line is
unchanged and that the two-core line is printed once, and not at all with
``--pipes 1``. It checks the decode of 29,596 cycles, the init of 773 and the
staging of 9,112, a core period of decode plus init, and a figure per
codeword of half that period within 16,000. The decodes must alternate
between the cores, the second core finishing one staging and one init after
the first. One core must give the one-core period, and a one-iteration decode
must be paced by the front end.

Majority-logic mode
-------------------

``cyclic`` makes the cyclic reference codes of the Decoding algorithm
chapter (section "Majority-logic decoding"), and ``mlgd`` decodes them by
the rules of that section. The codes are named ``eg15``, ``cy31``,
``eg63``, ``cy63`` (the rho = 12 code of the engine's pass bound) and
``eg255``, and ``frames`` and ``accuracy`` take these names with
``--code``.

.. list-table::
   :header-rows: 1

   * - command
     - result
   * - ``cyclic``
     - prints the table of the codes that the algorithm chapter gives
   * - ``codes --out DIR``
     - also writes ``<name>.hex`` (the ``CODE_DATA`` words) and ``<name>.geom``
       (``CODE_GEOM``, ``CODE_ENTRIES`` and ``CODE_STEP``) of each cyclic code
   * - ``cases --out dv/tests/cases``
     - also writes the ``ml_`` cases (section "Cases of the majority-logic
       builds" of ``dv/tests/cases/README.rst``)
   * - ``frames --code eg63 --ebn0 4.25 --frames 200 --out DIR``
     - replay frames of a cyclic code, decoded by the majority-logic model
   * - ``accuracy --code eg63 --models mlgd mlgd_full``
     - the accuracy comparison on a cyclic code

Codes and checks
~~~~~~~~~~~~~~~~

``cyclic.by_name`` builds H from the taps with galois and takes k from its
rank and g(x) from the greatest common divisor of x^n - 1 and a basis of its
null space. It raises an error when the degree of g(x) is not n - k or g(x)
does not divide x^n - 1. The encoder divides x^(n-k) m(x) by g(x) in
power order with the model's own tables, and every word that a case writer
or an accuracy run encodes passes an H c^T computed by galois. Every OK
decode of a case writer and of an accuracy run passes the same check. Making
the five codes takes about 30 s, most of it galois compiling its
arithmetic for each field.

Models of the accuracy command
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On a cyclic code ``accuracy`` takes these models:

.. list-table::
   :header-rows: 1

   * - model
     - decoder
   * - ``mlgd``
     - the specification
   * - ``mlgd_full``
     - the same algorithm with every symbol listed (ML_NM = q) and unbounded
       deficits, from the same integer init. This is the reference of the
       accuracy target
   * - ``mlgd_real``
     - as ``mlgd_full``, with deficits taken from the unquantized bit LLRs
       with the same scale (1.5 x 3/8 = 0.5625 per unit of LLR), so it also
       shows what the 6-bit demapper and the init rounding cost
   * - ``float``
     - floating-point full-vector Min-max on the same H, one layer per check
       row, reported beside the others
   * - any of the first three, then ``:`` and options
     - ``nm=``, ``width=`` (0 for unbounded), ``mul=``, ``shift=``,
       ``round=1``, ``unlisted=`` (U_OFF), ``displace=0`` and ``ties=``
       change one choice, for example ``mlgd:nm=4,width=3``. ``ties`` takes
       the sum of 1 (displace on an equal deficit), 2 (victim in the lowest
       slot of a tie), 4 (the largest of tied candidates) and 8 (the new
       decision in the highest slot of a tie)

A frame is in error when any information symbol is wrong. The summary
judges ``mlgd`` and its variants against ``mlgd_full`` with the 0.3 dB
target, and reports the other gaps without a verdict. ``make accuracy``
takes a cyclic code in ``ACC_CODE``. Its default models there are ``mlgd
mlgd_full``, and its default points are 4.125 to 4.5 dB on eg63 and 4.5 to
4.75 dB on eg255, and those of the section Accuracy on the other codes.

Choice of the constants
~~~~~~~~~~~~~~~~~~~~~~~

The constants were chosen by runs of ``make accuracy`` with 5,000 frames
per point, 10 iterations at most and early termination, on two processes of
a machine that was also running a whole-block synthesis and a layout. The
seeds of a chunk depend on the point's position in ``ACC_EBN0`` and not on
the model, so the models of one run decode the same frames. Earlier
screening runs with a script outside the repository, on the same decoder (2,000 to 6,000
frames at 4.0 to 4.5 dB) narrowed the choices and are not recorded.

The list length was compared at the points of the accuracy runs below::

   make accuracy ACC_CODE=eg63 ACC_MODELS="mlgd:nm=2 mlgd:nm=3 mlgd_full" ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_MODELS="mlgd:nm=2 mlgd:nm=3 mlgd_full" ACC_PROCESSES=2
   make accuracy ACC_CODE=eg63 ACC_MODELS="mlgd:nm=4 mlgd:nm=4,width=3 mlgd:width=3 mlgd:width=2" ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_MODELS="mlgd:nm=4 mlgd:nm=4,width=3 mlgd:width=3 mlgd:width=2" ACC_PROCESSES=2

.. list-table::
   :header-rows: 1

   * - ML_NM, deficit width
     - eg63 at FER 1e-2 (dB), gap to ``mlgd_full``
     - eg255 at FER 1e-2 (dB), gap to ``mlgd_full``
   * - 2, 4
     - not reached at 4.5 dB (FER 0.021 there), more than 0.195
     - 4.734, 0.164
   * - 3, 4 (the specification)
     - 4.422, 0.117
     - 4.591, 0.021
   * - 3, 3
     - 4.413, 0.108
     - 4.588, 0.018
   * - 3, 2
     - not reached at 4.5 dB (FER 0.0108 there), more than 0.195
     - 4.747, 0.177
   * - 4, 4
     - 4.341, 0.036
     - 4.579, 0.009
   * - 4, 3
     - 4.341, 0.036
     - 4.574, 0.004

``mlgd_full`` reaches FER 1e-2 at 4.305 dB on eg63 and 4.570 dB on eg255.
ML_NM = 3 is the shortest list that meets the target on both codes, with
0.18 dB to spare on eg63, and it saves a quarter of the list array against
ML_NM = 4. With ML_NM = 2, eg63 is still at FER 0.021 at 4.5 dB. A width of 3
bits costs nothing measurable at 10 iterations, and 2 bits costs 0.15 dB or
more. The width is 4 bits all the same, because with DMAX = 15 an entry at
saturation can take the decision in one vote pass only when all 16 votes of
a rho = 16 code go to it, while with DMAX = 7 eight votes at rho = 8 are
enough. Width 3 would save 192 flop bits at CFG_ML.

The init scale, the offset of a new candidate and the displacement were
compared on eg63 at 4.25 and 4.375 dB and on eg255 at 4.5 dB::

   make accuracy ACC_CODE=eg63 ACC_EBN0="4.25 4.375" ACC_MODELS="mlgd:nm=3,unlisted=0 mlgd:nm=3,unlisted=1 mlgd:nm=3 mlgd:nm=3,unlisted=3 mlgd:nm=3,unlisted=4 mlgd:nm=3,width=3 mlgd:nm=3,displace=0 mlgd:nm=3,mul=1,shift=2 mlgd:nm=3,mul=1,shift=1 mlgd:nm=3,round=1" ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_EBN0=4.5 ACC_MODELS="mlgd mlgd:unlisted=1 mlgd:unlisted=3 mlgd:displace=0 mlgd:mul=1,shift=1 mlgd:mul=1,shift=2" ACC_PROCESSES=2

.. list-table::
   :header-rows: 1

   * - choice (the others as specified)
     - eg63 4.25 dB, errors of 5,000
     - eg63 4.375 dB, errors of 5,000
     - eg255 4.5 dB, errors of 5,000
   * - the specification (ML_NM 3, U_OFF 2, init x 3 >> 3)
     - 109
     - 58
     - 140
   * - U_OFF 0
     - 1,036
     - 705
     -
   * - U_OFF 1
     - 277
     - 158
     - 589
   * - U_OFF 3
     - 109
     - 53
     - 127
   * - U_OFF 4
     - 178
     - 94
     -
   * - no displacement
     - 3,679
     - 3,502
     - 4,968
   * - init x 1 >> 1
     - 116
     - 56
     - 161
   * - init x 1 >> 2
     - 134
     - 60
     - 172
   * - init x 3 >> 3, rounded
     - 119
     - 62
     -

A list that never takes a new candidate fails almost every frame, because
the sent symbol is often not among the three most likely ones at init. A
new candidate that starts at the list's largest deficit (U_OFF = 0) churns
the lists. U_OFF = 3 gives the same errors as 2 within the noise of these
runs, with 3 to 10 % more iterations, and 2 was kept. The scale 3/8 is the
best of those tried on eg255 and as good as 1/2 on eg63. The deficit of one
bit is then 12 at most, so only the deficits of masks of two or more bits
saturate at init.

The tie rules were compared in the same way::

   make accuracy ACC_CODE=eg63 ACC_EBN0="4.25 4.375" ACC_MODELS="mlgd mlgd:ties=1 mlgd:ties=2 mlgd:ties=4 mlgd:ties=8" ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_EBN0="4.5 4.625" ACC_MODELS="mlgd mlgd:ties=1 mlgd:ties=2 mlgd:ties=4 mlgd:ties=8" ACC_PROCESSES=2

.. list-table::
   :header-rows: 1

   * - tie rule (the others as specified)
     - eg63 4.25 dB
     - eg63 4.375 dB
     - eg255 4.5 dB
     - eg255 4.625 dB
   * - the specification
     - 109
     - 58
     - 140
     - 34
   * - displace when the candidate equals the victim
     - 166
     - 91
     - 275
     - 97
   * - victim in the lowest slot of a tie
     - 109
     - 58
     - 140
     - 34
   * - the largest of tied candidates
     - 111
     - 57
     - 140
     - 34
   * - new decision in the highest slot of a tie
     - 113
     - 60
     - 143
     - 35

The errors are of 5,000 frames per point, and the runs took 61 s and 242 s.
A candidate must beat the victim strictly, because displacing on an equal
deficit doubles the errors. The other tie rules make no difference that
these runs can see. They were chosen so that the hardware takes the victim
and the decision with priority encoders over the slots and the candidate by
its count and value, independent of the order of the votes. The decision
never changes on a tie at 0, so that a symbol whose votes balance keeps its
decision.

Accuracy
~~~~~~~~

The runs of the target, 5,000 frames per point::

   make accuracy ACC_CODE=eg63 ACC_MODELS="mlgd mlgd_full mlgd_real" ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_MODELS="mlgd mlgd_full mlgd_real" ACC_PROCESSES=2

.. list-table::
   :header-rows: 1

   * - code
     - Eb/N0 (dB)
     - ``mlgd`` errors
     - ``mlgd_full`` errors
     - ``mlgd_real`` errors
     - mean iterations of ``mlgd``
   * - eg63
     - 4.125
     - 192
     - 138
     - 107
     - 3.10
   * - eg63
     - 4.25
     - 101
     - 66
     - 59
     - 2.79
   * - eg63
     - 4.375
     - 63
     - 35
     - 36
     - 2.53
   * - eg63
     - 4.5
     - 34
     - 30
     - 18
     - 2.35
   * - eg255
     - 4.5
     - 140
     - 101
     - 71
     - 3.82
   * - eg255
     - 4.625
     - 34
     - 29
     - 11
     - 3.25
   * - eg255
     - 4.75
     - 13
     - 8
     - 6
     - 2.85

.. list-table::
   :header-rows: 1

   * - code
     - ``mlgd`` at FER 1e-2 (dB)
     - gap to ``mlgd_full`` (target 0.3 dB)
     - gap to ``mlgd_real``
     - wall time
   * - eg63
     - 4.422
     - 0.117
     - 0.130
     - 148 s
   * - eg255
     - 4.591
     - 0.021
     - 0.067
     - 223 s

Floating-point Min-max on the same codes, beside them::

   make accuracy ACC_CODE=eg63 ACC_MODELS=float ACC_EBN0="2.75 3.0 3.25" ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_MODELS=float ACC_EBN0="3.625 3.75 3.875" ACC_FRAMES=1000 ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_MODELS=float ACC_EBN0="4.0 4.125" ACC_FRAMES=1000 ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_MODELS=float ACC_EBN0="3.875 4.0" ACC_FRAMES=3000 ACC_PROCESSES=2
   make accuracy ACC_CODE=eg255 ACC_MODELS=float ACC_EBN0="4.0 4.125" ACC_FRAMES=3000 ACC_PROCESSES=2 ACC_OPTIONS="--seed 12"

.. list-table::
   :header-rows: 1

   * - code
     - Eb/N0 (dB)
     - frames
     - frame errors
     - FER
     - mean iterations
   * - eg63
     - 2.75
     - 5,000
     - 254
     - 0.0508
     - 2.04
   * - eg63
     - 3.0
     - 5,000
     - 75
     - 0.015
     - 1.47
   * - eg63
     - 3.25
     - 5,000
     - 18
     - 0.0036
     - 1.18
   * - eg255
     - 3.625
     - 1,000
     - 267
     - 0.267
     - 3.81
   * - eg255
     - 3.75
     - 1,000
     - 128
     - 0.128
     - 2.49
   * - eg255
     - 3.875
     - 4,000
     - 191
     - 0.0478
     - 1.66
   * - eg255
     - 4.0
     - 7,000
     - 73
     - 0.0104
     - 1.19
   * - eg255
     - 4.125
     - 4,000
     - 11
     - 0.0028
     - 1.06

Floating-point Min-max reaches FER 1e-2 at 3.071 dB on eg63 (39 s) and at
about 4.01 dB on eg255, where the last run alone gives 4.007 dB and the
four runs together 4.006 dB (1,168 s of wall time in all). The
majority-logic decoder is therefore 1.35 dB behind Min-max on eg63 and
0.58 dB on eg255, for a decoder with no reliability vectors and no check
node. These gaps are reported and have no target.

The fixed point meets the 0.3 dB target on both codes, 0.117 dB on eg63 and
0.021 dB on eg255. A second pair of runs on other frames
(``ACC_MODELS="mlgd mlgd_full" ACC_OPTIONS="--seed 12"``, 67 s and 142 s)
gave gaps of 0.074 dB (4.394 against 4.319 dB) and 0.040 dB (4.633 against
4.593 dB), so the gaps move by about 0.04 dB from one set of 5,000 frames to
the next. The closure repeats the two runs of the target with
5,000 frames per point, and the RTL must match the model bit for bit on every
test frame.

Tests
~~~~~

``dv/model/tests/test_mlgd.py`` checks, for every reference code, the
dimension, the rank of H, that g(x) is monic of degree n - k and divides
x^n - 1, and that H times every shift x^i g(x) is zero, so that every
codeword satisfies H c = 0. The encoder's words are systematic, pass galois
with and without shortening, and fail it with one symbol changed. The table
files read back. On the decoder, the tests compare the init list with the
selection by the least reliable bits, check hand-worked updates
(displacement, saturation, a decision change, ties at and below 0, tied
candidates and tied victims), and check on random lists that the update does
not depend on the order of the votes and keeps every deficit from 0 to DMAX.
Whole decodes check that a noiseless frame ends OK in zero iterations, and
saturates every other entry with ``et`` = 0, that two wrong symbols are
corrected on four codes, that every list of every pass holds its decision in
slot 0 at deficit 0 with no negative deficit on noisy frames of every code,
with shortening, and that deficits reach saturation and decisions change.
A plain implementation of the algorithm section, with galois arithmetic,
agrees with the model on the lists, status and iterations of eight frames
of four codes. ``harq.decode`` combines and writes back on a cyclic code
as on a QC code and decodes with ``mlgd``, and a test checks that each pair
of ``ml_harq_eg63`` fails alone and ends OK on the transmitted word when
combined. One test rebuilds the committed case ``ml_eg15``, and one runs the
``frames`` and ``accuracy`` commands on eg15.
