Decoding algorithm
==================

The decoder runs a layered, relaxed Min-max algorithm on fixed-point
reliability vectors. This chapter defines that arithmetic exactly. The Python
reference model implements it line for line, and the RTL must match the model
bit for bit on every frame. Where this chapter and the model disagree, this
chapter decides.

The method follows "Low-complexity decoding algorithms and architectures for
non-binary LDPC codes" (F. Cai, Case Western Reserve University, 2013),
Chapter 3 for the relaxed Min-max check node and Chapter 5 for the power
representation. Only the rules below are used.

Symbols and fields
------------------

A field GF(q) has q = 2^p elements with p = 4 to 8 (p = 3 is used only by
the basis proof). A build decodes every field from GF(16) up to
GF(2^GF_PMAX).
The primitive polynomials are:

.. list-table::
   :header-rows: 1

   * - field
     - polynomial
   * - GF(8)
     - x^3 + x + 1
   * - GF(16)
     - x^4 + x + 1
   * - GF(32)
     - x^5 + x^2 + 1
   * - GF(64)
     - x^6 + x + 1
   * - GF(128)
     - x^7 + x + 1
   * - GF(256)
     - x^8 + x^4 + x^3 + x^2 + 1

Inside the block a symbol travels as a power-order index of p bits. Index 0 is
the zero element and index i (1 to q-1) is alpha^(i-1), where alpha is the
root of the primitive polynomial. The polynomial form of a symbol is the p-bit
vector of its coefficients (bit b is the coefficient of x^b). Host memory
always holds symbols in polynomial form, one per byte, in the low p bits.
Addition is XOR of polynomial forms.

Multiplication by a base-matrix coefficient alpha^e (0 <= e < q-1) maps index
0 to 0 and index i to ((i - 1 + e) mod (q - 1)) + 1. Division by alpha^e is
the opposite rotation. The *check domain* of an edge is the variable domain
multiplied by that edge's coefficient.

Constants
---------

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``W``
     - 6
     - width of a stored LLR
   * - ``SAT``
     - 63
     - saturation value, also the LLR of a delta outside the basis span
   * - ``NM``
     - 8, 12, 16 or 24 (16 by default, 24 in the GF(256) build)
     - list length of a truncated vector
   * - ``NM_eff``
     - min(NM, q)
     - entries that a vector over GF(q) stores
   * - ``DC_MAX``
     - 32
     - largest row degree, so an edge position has 5 bits

Truncated vectors
-----------------

A reliability vector L(x) over the q symbols is stored in truncated form:

- ``mask``: q bits, exactly NM_eff set, bit i set when index i is stored
  (for q <= NM every bit below q is set). Mask bits from q up to the build's
  largest q are clear.
- ``dec``: the position, among the set mask bits counted from bit 0, of the
  designated hard decision, 0 to NM_eff-1.
- ``llr[0..NM-2]``: the LLRs of the other stored symbols, in increasing index
  order, skipping the decision. Only the first NM_eff-1 entries are used.

When q < NM (GF(16) in a build with NM = 24) the vector is stored whole, and
list entries NM_eff-1 to NM-2 are unused. They are written as 0 and every
reader ignores them, so they add no deviation to the trellis and do not
enter the fill value.

The decision's LLR is 0 by definition and every stored LLR lies in 0 to SAT.
The smallest stored LLR is therefore 0, and the decision always holds it.

Reading a stored vector as a full vector gives, for every symbol x:

- 0 for the decision,
- its listed LLR for any other stored symbol,
- the *fill value* F for a symbol that is not stored, where F is the largest
  of the NM_eff-1 listed LLRs (0 when all are 0).

Unstored symbols read as F rather than as SAT because a vector whose stored
entries all tie (an erased symbol) would otherwise rule out q - NM symbols
that are as likely as the kept ones. The reader also keeps, per symbol, the
flag *unstored*, which the variable node uses below.

When q <= NM nothing is truncated and F is never read.

Multiplying a truncated vector by alpha^e rotates the q-1 nonzero mask bits
by e positions, keeps bit 0 in place, and reorders the list and the decision
position so that they again follow increasing index order. The values do not
change.

Selecting the stored entries
----------------------------

Every writer of a truncated vector (the channel converter and the variable
node) starts from a full vector v(x) of values in 0 to SAT and a priority
order, and selects:

- the NM_eff symbols that come first when sorted by (v(x), priority of x),
- as decision, the symbol with the highest priority among those with v(x) = 0.

The priority of a symbol is its index *in the variable domain*: index 0 first,
then 1, 2 and so on. A vector processed in the check domain of an edge with
coefficient alpha^e compares check-domain index j by its variable-domain index
(j = 0 stays 0, otherwise ((j - 1 - e) mod (q - 1)) + 1). Fixing the tie rule
in one domain keeps the same symbol designated wherever the vector is read,
even when several symbols tie at 0. The hardware performs this select as a
radix select over the W bit planes.

Channel vectors
---------------

The demapper delivers one 6-bit two's complement LLR l_b per bit, b = 0 to
p-1, for every symbol. A positive LLR favours bit value 0. The byte in memory
carries the LLR in its low 6 bits, and the two high bits are ignored. The bit
hard decision is h_b = 1 when l_b < 0, else 0.

The channel vector of the symbol is

   c(x) = min(SAT, sum of abs(l_b) over the bits b where bit b of x differs from h_b)

where abs(-32) = 32. The rule is the same at every p. At p = 7 and 8 the sum
can reach 224 and 256, and it saturates at SAT like any other sum, without
scaling. The symbol whose bits equal h has c = 0, so no renormalization is
needed. The NM_eff entries and the decision are then selected with priority
in the variable domain.

The fixed point at p = 7 and 8, this channel rule included, is frozen. With
it the decoder reaches FER 1e-2 within 0.3 dB of floating-point Min-max on
the GF(256) reference code and on the GF(128) code of the same shape
(reference model chapter, section Accuracy). With one punctured block column
of the GF(256) code it does not, and the README lists that miss.

Two kinds of symbol get a fixed vector instead:

- a *punctured* symbol (first ``punct_cols`` block columns) is an erasure. Its
  bit LLRs are 0, so every c(x) is 0. Selection keeps indices 0 to
  NM_eff-1, the decision is index 0 and every listed LLR is 0.
- a *shortened* symbol (the last ``short_syms`` information symbols) is a known
  zero. Its vector stores indices 0 to NM_eff-1 with the decision at index 0
  and every listed LLR at SAT, whatever the staged LLRs hold.

The decision of each channel vector is kept as the symbol's *channel
decision* for the symbols-changed count.

Check-node processing
---------------------

All check-node arithmetic is done in the check domain. A check row has edges
n = 0 to dc-1, numbered in base-matrix table order. Edge n delivers a
truncated variable-to-check vector u_n with decision y_n (check domain).

Deviations
   For each stored symbol x of u_n other than y_n the edge contributes a
   deviation with delta = poly(x) XOR poly(y_n) and LLR u_n(x). The
   decision itself contributes nothing.

Trellis table
   For every nonzero delta (1 to q-1, polynomial form) the table keeps
   ``min1``, ``edge`` and ``min2``, initialized to SAT, none and SAT. A
   deviation (delta, L, n) updates its entry by: if L < min1 then
   min2 = min1, min1 = L, edge = n; otherwise if L < min2 then min2 = L. Only
   the edge field can depend on the order in which edges arrive (on a tie of
   min1), and no output depends on it.

Syndrome
   S = XOR of poly(y_n) over all edges.

Minimum basis
   Candidates are the table entries with min1 < SAT. They are sorted by
   (min1, delta) ascending and taken greedily: a candidate is added when its
   delta is linearly independent over GF(2) of the deltas already taken. The
   selection stops at p elements or when the candidates run out. The number
   taken is the rank r (0 to p). An entry at SAT never enters the basis,
   which gives the same LLRs as including it because a delta outside the span
   reads SAT.

Coordinate matrix
   The basis deltas b_0 to b_{r-1}, in selection order, are completed to a
   basis of GF(2)^p by adding the unit vectors e_0, e_1, ... in order,
   skipping any that lie in the span of those already present. For every
   unit vector e_i the coordinate vector coord_i (p bits, bit k the
   coefficient of the k-th basis vector) expresses e_i in that completed
   basis. Any delta D then has coordinates c(D) = XOR of coord_i over the set
   bits i of D. D lies in the span of the minimum basis exactly when c(D) has
   no bit set at k >= r.

Second values
   Element k of the basis is *owned* by edge_k, the edge that gave its min1.
   The owner must not read its own message back, so the state keeps for each
   k < r a second value r_k that recovery gives to the owner in place of
   min1_k. For every nonzero delta d (1 to q-1) let

      v_k(d) = min2 of d if the edge field of d equals edge_k, else min1 of d,

   with the table entry of d as the trellis left it. Then r_k is the smallest
   v_k(d) over the deltas d whose coordinates c(d) have bit k set. An entry
   that no deviation reached has min1 = min2 = SAT and gives SAT, whatever
   its edge field. The delta b_k itself always qualifies, because c(b_k) has
   only bit k set, so the minimum is never empty, and r_k is SAT only when
   every qualifying entry gives SAT. Every other qualifying delta comes after
   b_k in the (min1, delta) order of the selection, so
   min1_k <= r_k <= min2 of b_k. An edge field that depends on the arrival
   order belongs to an entry whose min1 tied, so its min1 and min2 are equal.
   Such an entry gives the same v_k(d) for either edge, and when it is b_k
   itself r_k = min1_k, so no output depends on the order.

Check state
   The compressed state of the row is S, r, coord_0 to coord_{p-1}, and for
   k < r the element values min1_k, r_k and edge_k. Fields for k >= r, and
   for i or k >= p in a build with larger GF_PMAX, are zero. At GF_PMAX = 6
   the state has 6 + 3 + 36 + 6 x (6 + 6 + 5) = 147 bits, and at
   GF_PMAX = 8 it has 8 + 4 + 64 + 8 x 17 = 212 bits. The field that
   holds r_k is named ``min2`` in ``state_t``.

Basis recovery
   The check-to-variable LLR of edge n at check-domain symbol x is computed
   from the state and the y_n that the state was built with:

   1. D = poly(x) XOR S XOR poly(y_n).
   2. D = 0 gives 0.
   3. If c(D) has a bit set at k >= r, the result is SAT.
   4. Otherwise the result is the largest value_k over the set bits k of c(D),
      where value_k is r_k if edge_k = n and min1_k otherwise.

   Recovery of a whole vector gives q values, one per symbol, in 0 to SAT.

Variable-node processing
------------------------

The APP memory holds one truncated vector per symbol in the variable domain.
The variable node works on full vectors of q values in the check domain of
the edge being processed, after the APP vector has been rotated by the edge's
coefficient. Let a(x) be the APP vector read as a full vector, with its
unstored flags, and c2v_old(x) the old check-to-variable vector recovered from
the previous check state of the row and the y_n stored for the edge when that
state was built.

First iteration
   In the first iteration of a job no row has a check state, and c2v_old is 0
   for every symbol, in phase 1 and phase 2.

Phase 1 (variable to check)
   1. Saturation-aware subtraction: u_raw(x) = a(x) when x is unstored or
      a(x) = SAT, and u_raw(x) = a(x) - c2v_old(x) otherwise.
   2. Renormalize and saturate: u(x) = min(SAT, u_raw(x) - m) with
      m = min over all x of u_raw(x).
   3. Select NM_eff entries and the decision with variable-domain priority.
      The truncated u with its decision y_n goes to the check node.

Phase 2 (APP update)
   1. Recompute u(x) as in phase 1 from the same APP vector and old state.
   2. w(x) = u(x) + c2v_new(x), where c2v_new is recovered from the row's new
      check state and the new y_n.
   3. Renormalize and saturate: app(x) = SAT when w(x) >= SAT and
      w(x) > m2, and app(x) = min(SAT, w(x) - m2) otherwise, with
      m2 = min over all x of w(x).
   4. Select NM_eff entries and the decision with variable-domain priority,
      rotate back to the variable domain and write the APP.

   The new y_n (the decision of u) is written to the edge memory for the next
   iteration.

Saturated and unstored entries pass through the subtraction unchanged
because their true value is unknown beyond the stored one. Plain subtraction
would turn a saturated 63 minus an old message of 60 into a reliability of 3,
which the check node would treat as its best alternative.

A sum that reaches SAT stays at SAT through the phase-2 renormalization for
the same reason. Renormalizing it would store a saturated competitor as, for
example, 58, which no longer passes the subtraction unchanged. Once the
decoder has converged, the old messages of competitors are at SAT, so the
next iteration would turn 58 into -5, below the decision, and the decoder
would leave the codeword within a few iterations when early termination is
off.

Schedule as seen by the algorithm
---------------------------------

Layers are the block rows in table order. Within a layer every check row sees
the APP vectors as written by all earlier layers of the same iteration and by
all layers of earlier iterations, and a layer writes every one of its
variables exactly once. Because of this, results do not depend on how the
rows of a layer are grouped onto lanes or on the order of edges within a row.

Syndrome, flips and termination
-------------------------------

Phase 1 evaluates each check row on the APP decisions that it reads: the row
is satisfied when the XOR over its edges of poly(decision of the rotated APP
vector) is 0. Phase 2 marks a *flip* when the decision it writes (variable
domain) differs from the decision of the APP vector that it read.

An iteration is *clean* when every check row of every layer was satisfied and
no write flipped a decision. A clean iteration proves that the APP decisions
form a codeword, because the decisions did not change during the iteration
and every check was evaluated on them.

.. list-table::
   :header-rows: 1

   * - mode
     - stop
     - status
     - iterations reported
   * - ``et`` = 1
     - after the first clean iteration
     - OK
     - the number of that iteration
   * - ``et`` = 1
     - after ``max_iter`` iterations, none clean
     - MAX_ITER
     - ``max_iter``
   * - ``et`` = 0
     - after ``max_iter`` iterations
     - OK if the last was clean, MAX_ITER otherwise
     - ``max_iter``

The output of a job is the decision of every information symbol that is not
shortened, in polynomial form. The symbols-changed count is the number of
those symbols whose output decision differs from their channel decision.

Encoding
--------

The codeword c of a code with rows x cols block entries and circulant size Z
has N = cols x Z symbols. Symbol k of block column b has index b x Z + k.
Check row k of block row i connects to symbol (k + s) mod Z of every block
column that has an entry (s, e) in block row i, with coefficient alpha^e, and
the row equation is the sum of those products equal to 0.

The first K = (cols - rows) x Z symbols are information and the last rows x Z
are parity. Block column cols - rows + i holds the parity of block row i. Its
entry in row i is a scaled identity (shift 0, coefficient alpha^e_i), and
block rows above i have no entry in it. Parity is found by forward
substitution: for i = 0 to rows-1, the parity symbol of check row k is
alpha^(-e_i) times the sum of every other product in that row.

The encoder's input holds the K - short_syms unshortened information symbols
and the shortened ones are 0. Its output is the codeword symbols that are
transmitted: every symbol from index punct_cols x Z to N-1 except the
shortened information symbols, in index order.

Majority-logic decoding
-----------------------

A build with MLGD = 1 decodes cyclic codes (interface chapter, section
"Cyclic codes") by iterative hard-reliability-based majority-logic decoding
(IHRB-MLGD) with channel-initialized reliabilities, after the section on
IHRB-MLGD in the chapter on decoding algorithms of the thesis named above.
Every symbol keeps a hard decision and a short list of other candidates.
Each check votes for the symbol that would satisfy it, and a symbol changes
its decision when another candidate has gathered more votes and channel
reliability than the decision. The rules below are exact, and the reference
model (``nblmodel.mlgd``) follows them. Its accuracy runs, which fixed the
constants, are in the reference model chapter (section "Majority-logic
mode").

Constants
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``ML_NM``
     - 3
     - entries of a list, the decision included
   * - ``WD``
     - 4
     - width of a stored deficit
   * - ``DMAX``
     - 15
     - largest deficit, 2^WD - 1
   * - ``INIT_MUL``, ``INIT_SHIFT``
     - 3, 3
     - the deficit of a bit LLR l is min(DMAX, (3 x abs(l)) >> 3)
   * - ``U_OFF``
     - 2
     - how far behind the list's largest deficit a new candidate starts

Code and checks
~~~~~~~~~~~~~~~

A code of length n over GF(2^p) has n check rows and taps t = 0 to rho - 1,
each with column c_t and exponent e_t, and a step s. Check i (0 to n - 1)
contains symbol (c_t + i) mod n with the coefficient
h(i, t) = alpha^((e_t + i x s) mod (q - 1)) for every tap t. Symbol j is
therefore in check (j - c_t) mod n of every tap t. In this section a symbol
value is a field element, and sums and comparisons are taken in polynomial
form. The RTL may store values in either form.

Lists
~~~~~

Every symbol j has a decision z_j and a list of ML_NM entries in slots 0 to
ML_NM - 1. An entry holds a symbol value x and its deficit d, an integer
from 0 to DMAX that says how far x is behind the decision in reliability.
Slot 0 always holds the decision with deficit 0, the other slots hold
deficits of 0 or more, and the symbol values of one list are distinct. This
is the form that the requirements ask of every stored reliability vector.
Symbols that are not in the list have no stored deficit.

Init
~~~~

The init forms the list of each symbol from its p bit LLRs l_b, as staged
(6-bit two's complement, abs(-32) = 32):

1. The bit decision is h_b = 1 when l_b < 0, else 0, and the decision z_j
   is the symbol whose bit b is h_b.
2. Each bit gets the deficit delta_b = min(DMAX, (3 x abs(l_b)) >> 3).
3. A flip mask f is a p-bit number. Its deficit is D(f) = min(DMAX, sum of
   delta_b over the bits b set in f).
4. The ML_NM masks that come first in increasing order of (D(f), f) fill
   slots 0 to ML_NM - 1 in that order. The slot of mask f holds the symbol
   z_j XOR f with the deficit D(f). Mask 0 comes first, so slot 0 holds the
   decision at deficit 0.

With ML_NM = 3 the list needs only the two least reliable bits. Order the
bits by (delta_b, b) increasing, and let b1 and b2 be the first two. Slot 1
then holds the decision with bit b1 flipped at deficit delta_b1, and slot 2
the decision with bit b2 flipped at deficit delta_b2, because every other
mask has a deficit at least as large and a larger number on a tie. The two
rules give the same list for every input, and the model's tests compare them
on random and tied LLRs.

A shortened symbol (positions n - short_syms to n - 1) is a known zero,
whatever its staged LLRs: z_j = 0, and slot k holds the symbol whose
polynomial form is k, with deficit 0 in slot 0 and DMAX in slots 1 to
ML_NM - 1. No pass ever changes it.

The decision of every symbol after the init is its *channel decision*.

Syndrome pass
~~~~~~~~~~~~~

S_i = sum over the taps t of h(i, t) x z_((c_t + i) mod n), for every check
i, from the decisions as they stand when the pass starts. The pass is
*clean* when every S_i is 0.

Vote pass
~~~~~~~~~

The vote pass updates every symbol that is not shortened, once, from the
syndromes of the syndrome pass before it. Tap t of symbol j meets check
i = (j - c_t) mod n, and its vote is

   sigma_t = z_j + S_i / h(i, t)

which is z_j when S_i = 0, and otherwise the value that would satisfy check
i if the other symbols of the check kept their decisions. The decision z_j
in the vote is the one that S_i was formed with. Only the update of symbol j
writes z_j, so the decisions are updated in place.

The rho votes of a symbol update its list in one step. The result depends on
the multiset of the votes and not on their order. With d_k the deficit in
slot k before the update:

1. Count. v_k is the number of votes equal to the symbol of slot k.
2. Candidate. Among the votes that equal no listed symbol, the candidate y
   is the value with the most votes, c_y of them, and the smallest
   polynomial form among values with as many. There is no candidate when
   every vote equals a listed symbol.
3. Move. t_0 = 0, and t_k = d_k + v_0 - v_k for every slot k from 1.
4. Displace. When there is a candidate, the victim w is the slot from 1 with
   the largest t_k, the highest such slot on a tie. The candidate's value is
   t_y = min(F + U_OFF, DMAX) + v_0 - c_y, where F is the largest d_k of the
   list before the update. If t_y < t_w, slot w takes the candidate with
   t_w = t_y, and its old entry leaves the list.
5. Decide. m is the smallest t_k over all slots, so m <= 0. When m < 0 the
   new decision is the lowest slot k with t_k = m. When m = 0 the decision
   stays in slot 0, so a tie at 0 never changes the decision.
6. Renormalize and saturate. Every slot gets d_k = min(DMAX, t_k - m).
7. Place. When the new decision is in slot k other than 0, slots 0 and k
   exchange their entries. The other slots keep their places. z_j becomes
   the symbol of slot 0.

The votes of one symbol are at most rho <= 16, so t_k and t_y lie from -16
to DMAX + 16 and t_k - m is at most DMAX + 32. Saturation only lowers a
deficit that would exceed DMAX, so it touches symbols that are at least DMAX
behind the decision. Such an entry can take the decision within one vote
pass only when all 16 votes of a rho = 16 code go to it, and never at
rho <= 12.

Iterations and termination
~~~~~~~~~~~~~~~~~~~~~~~~~~

An iteration is a syndrome pass followed by a vote pass, and the iteration
count is the number of vote passes run.

.. list-table::
   :header-rows: 1

   * - mode
     - stop
     - status
     - iterations reported
   * - ``et`` = 1
     - at the first clean syndrome pass, before its vote pass
     - OK
     - the vote passes before it, 0 when the channel decisions form a
       codeword
   * - ``et`` = 1
     - after ``max_iter`` vote passes and a last syndrome pass, none clean
     - MAX_ITER
     - ``max_iter``
   * - ``et`` = 0
     - after ``max_iter`` vote passes and a last syndrome pass
     - OK if the last syndrome pass is clean, MAX_ITER otherwise
     - ``max_iter``

With ``et`` = 0 a clean syndrome pass is followed by its vote pass as any
other. Its votes all equal the decisions, so it raises every other deficit
and changes no decision. OK is reported only after a clean syndrome pass on
the decisions that are output.

The output of a job is the decision of every information symbol that is not
shortened (positions n - k to n - short_syms - 1), in polynomial form. The
symbols-changed count is the number of those symbols whose output differs
from their channel decision.

Encoding of cyclic codes
~~~~~~~~~~~~~~~~~~~~~~~~

The information symbols m_0 to m_(k-1) sit at positions n - k to n - 1, and
the last short_syms of them are 0. With m(x) = sum of m_i x^i, the parity
polynomial is r(x) = x^(n-k) m(x) mod g(x), and the codeword is
c(x) = x^(n-k) m(x) + r(x), with c_i the coefficient of x^i at position i.
The encoder's input holds the k - short_syms information symbols that are
not shortened, and its output holds positions 0 to n - short_syms - 1, parity
first.

Reference codes
~~~~~~~~~~~~~~~

The reference model makes five cyclic codes and checks each with galois: the
rank of H gives k, g(x) is the greatest common divisor of x^n - 1 and a basis
of the null space of H, and every shift x^i g(x) satisfies H c = 0. The
length-15, 63 and 255 codes are the q-ary Euclidean-geometry codes, whose tap
columns are the exponents of the points 1 + t x alpha, for t = 0 and every
power of alpha^((q - 1)/(2^(p/2) - 1)), which is the line of the plane over
GF(2^(p/2)) through 1 in the direction alpha. The length-31 code has no
geometry code and is a circulant (s = 0). The length-63 code with rho = 12
exists for the engine's pass bound. Every tap has e_t = c_t. g(x) is monic
with its n - k roots at alpha^m for the exponents m listed, so
g(x) = product over those m of (x + alpha^m). The table is printed by
``python3 -m nblmodel cyclic``, and the slot words are in
``dv/tests/cases/codes``.

.. list-table::
   :header-rows: 1

   * - code
     - field
     - n
     - k
     - rho
     - s
     - tap columns c_t (e_t = c_t)
     - exponents m of the roots of g(x)
   * - eg15
     - GF(16)
     - 15
     - 7
     - 4
     - 1
     - 0, 4, 12, 13
     - 2-5, 7, 9-10, 13
   * - cy31
     - GF(32)
     - 31
     - 16
     - 8
     - 0
     - 0, 1, 2, 3, 8, 11, 12, 27
     - 2-7, 9-11, 13, 17-19, 21, 25
   * - eg63
     - GF(64)
     - 63
     - 37
     - 8
     - 1
     - 0, 6, 30, 40, 41, 44, 56, 61
     - 2-9, 11, 13, 15, 17-18, 21-22, 25, 29, 33-36, 41, 43, 49-50, 57
   * - cy63
     - GF(64)
     - 63
     - 42
     - 12
     - 5
     - 0, 1, 3, 9, 10, 12, 18, 21, 28, 36, 39, 55
     - 2-3, 5, 9-10, 12, 16-17, 19, 23, 26, 31, 33, 37-38, 40, 45, 51-52, 58, 61
   * - eg255
     - GF(256)
     - 255
     - 175
     - 16
     - 1
     - 0, 9, 25, 32, 46, 74, 129, 130, 141, 149, 201, 207, 211, 237, 240, 242
     - 2-17, 19, 21, 23, 25, 27, 29, 31, 33-34, 37-38, 41-42, 45-46, 49, 53, 57, 61, 65-68, 73-76, 81, 83, 89, 91, 97-98, 105-106, 113, 121, 129-136, 145, 147, 149, 151, 161-162, 165-166, 177, 181, 193-196, 209, 211, 225-226, 241

The length-31 taps are a weight-8 binary word with 16 zeros among the 31st
roots of unity, the most that a word of weight 8 has, and of those words one
with the fewest pairs of repeated column differences (36, the four-cycles of
H). The geometry codes have none.
