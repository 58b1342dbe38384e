Arithmetic
==========

Every row keeps the FLASH-D state of the FLASH-D overview (section 1): the
last score s, the log-weight ln w and the output o, updated for key i by

- w_i = σ(s_i − s_{i−1} + ln w_{i−1}),
- o_i = o_{i−1} (1 − w_i) + v_i w_i.

λ = s − ln w is the log of the partial sum of exp(s) over the keys seen, so
the same sigmoid merges two states. We keep four such states per row
(substreams), merge them at the end of a pass, and merge the passes of a split
context in a merge job. This note defines every computed value bit-exactly,
so that the RTL and a model written from it agree to the bit. Every value that
verification compares is given here once.

Conventions
-----------

FP32 rounding
  Every FP32 result is formed from the exact value of its operation and
  rounded once, by the rule R32:

  - round to 24 significant bits, to nearest, ties to even, with an
    unbounded exponent
  - a result whose magnitude is then above FP32_MAX (0x7F7FFFFF) becomes
    ±FP32_MAX
  - a result whose magnitude is then below 2^−126 becomes +0
  - an exact zero result is +0

  Note that no operation on finite operands produces an infinity or a NaN.
  A model can take the IEEE binary32 result r of the exact value and
  correct it: an infinite r becomes ±FP32_MAX, and an r with abs(r) ≤ 2^−126
  (subnormal, zero or ±2^−126) becomes ±2^−126 when the exact magnitude is at
  least 2^−126 (1 − 2^−25), and +0 otherwise. The bound includes 2^−126
  itself because IEEE rounds an exact (2^24 − 1) · 2^−150 up to 2^−126 on its
  subnormal grid, while R32 keeps it at 24 bits and flushes it (FP8 0x0F
  times the scale 0x03088888 gives exactly that product).

FP32 operands
  A subnormal FP32 operand is read as zero. An operand that is infinite or
  NaN makes the result 0x7FC00000. Such operands only occur on keys or rows
  that are flagged non-finite, whose results never reach an output (see
  "Non-finite values").

Fixed point
  The weight units work in two's-complement fixed point with 24 fraction
  bits:

  ====== ============ ===================== ====================================
  name   width        range                 use
  ====== ============ ===================== ====================================
  X      34 bits      [−512, 512)           score difference D and argument x
  L      32 bits      [−128, 128)           ln w (state, partial-state header)
  W      24 bits,     [0, 1)                w from the sigmoid unit
         unsigned
  ====== ============ ===================== ====================================

  A value v is held as the integer v · 2^24. Conversions and shifts below are
  written on those integers. ``>>`` is an arithmetic shift (floor), and
  RNE(a / 2^k) rounds to nearest with ties to even.

Thresholds
  ====================== ========= ==============================================
  threshold              value     meaning
  ====================== ========= ==============================================
  TAKE_X                 11        x > 11: the key takes over
  TAIL_X                 −6        −20 ≤ x < −6: exponential tail
  DROP_X                 −20       x < −20: the key is dropped
  ====================== ========= ==============================================

Scores
------

Element decode
  Queries are BF16. Cache elements are decoded exactly, as in ``hh_arith.vh``,
  to a sign, an integer magnitude and an exponent, value = (−1)^sign · mag ·
  2^exp:

  ========== ===================================== ===========================
  format     mag                                   exp
  ========== ===================================== ===========================
  FP8 E4M3   {e ≠ 0, m[2:0]} (4 bits)              max(e, 1) − 10
  INT8       abs(x) (8 bits, 128 for −128)         0
  BF16       {e ≠ 0, m[6:0]} (8 bits)              max(e, 1) − 134
  FP4 E2M1   {e ≠ 0, m[0]} (2 bits)                max(e, 1) − 2
  ========== ===================================== ===========================

  A query element decodes as BF16. Subnormal BF16 and FP8 values keep their
  exact value. A non-finite code (BF16 exponent 255, FP8 S.1111.111) decodes
  by the same formula, and the element is flagged (see "Non-finite values").
  The sixteen FP4 codes give ±{0, 0.5, 1, 1.5, 2, 3, 4, 6} and none is
  non-finite.

Block-scale fold
  An FP4 element leaves ``hh_deq`` with its block scale folded in exactly, in
  the same decoded-element format, so no unit behind it sees a block. With
  the element decoded as (s, mag, exp) by the table above:

  ====== =========================== ==================== ====================
  format sign                        mag                  exp
  ====== =========================== ==================== ====================
  MX     s                           mag                  exp + e_s − 127
  NV     s XOR s_s                   mag · m_s            exp + x_s
  ====== =========================== ==================== ====================

  e_s is the E8M0 scale code (0 to 255). (s_s, m_s, x_s) is the NV scale
  decoded as an FP8 E4M3 element, so m_s has 4 bits and mag · m_s is at
  most 45. A zero NV scale therefore gives a zero element, whatever the
  element's code, and the sign of the scale applies to its whole block. The
  exponent lies from −128 to 129 with MX (e_s = 255 included, which gives
  129 with the elements ±{4, 6}) and from −10 to 6 with NV, so the
  decoded-element format (8-bit magnitude, 9-bit exponent) holds both. The
  value of a folded element is the element times its block scale, exactly.

Key element
  The products take each key element as it leaves ``hh_rope``: sign, a
  magnitude of up to 16 bits and a two's-complement exponent of 10 bits
  (``KEY_*`` in ``hh_arith.vh``). In a RoPE job the first R elements are
  rotated as "Key rotation" defines. Every other element, and every element
  of a job without RoPE, keeps its decoded sign, magnitude and exponent.

Products
  The product of query element q_j and key element k_j has sign
  sq_j XOR sk_j, magnitude pm_j = mag(q_j) · mag(k_j) and exponent
  pe_j = exp(q_j) + exp(k_j). It is exact. pm_j is below 2^24, because the
  query magnitude has 8 bits and the key magnitude up to 16. In a job without
  RoPE the key magnitude has 8 bits and pm_j is below 2^16. Query exponents
  lie from −133 to 121 and key exponents from −147 to 129 (−133 to 129
  without RoPE, where FP4 MX elements reach 129), so pe_j lies from −280
  to 250.

Chunk sum
  A chunk is the first min(d, 128) elements of a key (d = 64 or 128), or
  elements 0 to 127 and 128 to 255 of a key at d = 256. Only products with
  pm_j ≠ 0 take part. With E = max pe_j over those products, each product is
  aligned into a 40-bit window, whose lowest bit is 2^(E − 16), and truncated
  toward zero:

  - A_j = floor(pm_j · 2^16 / 2^(E − pe_j)), below 2^40 and 0 for
    E − pe_j ≥ 40
  - S = Σ (−1)^(sq_j XOR sk_j) · A_j, an exact integer with abs(S) < 2^47
  - chunk value c = R32(S · 2^(E − 16))

  A chunk with no nonzero product, or with S = 0, has c = +0. The window keeps
  its 16 bits below the largest product exponent and is 8 bits wider at the
  top than a 16-bit product needs. With every pm_j below 2^16, A_j is below
  2^32 and 0 for E − pe_j ≥ 32, so a job without RoPE gets the same scores as
  with a 32-bit window.

Dot product
  dot = c_0 for d ≤ 128 and dot = R32(c_0 + c_1) for d = 256.

Score scale
  The combined scale of a key is sc = R32(SM_SCALE · k_scale), where k_scale
  is the K scale of the key's KV head (scale mode 1) or of its token (mode 2),
  and 1.0 in mode 0 (a BF16 cache, or an FP4 cache with block scales alone).
  The block scales of an FP4 key are already in its elements and never enter
  sc. The score is s = R32(dot · sc). Scores of
  finite inputs therefore saturate at ±FP32_MAX and are never infinite. A row
  whose key is masked still gets a score, and the weight unit ignores it.

Key rotation
------------

A RoPE job turns each pair of the first R key elements by the angle
2π φ / 2^48 before the products are formed. The rotation works on the decoded
elements (see "Element decode") and needs no multiplier: the pair is aligned
into a fixed-point window, scaled once by the inverse of the rotator's gain,
turned by 16 micro-rotations (CORDIC) and a quadrant fold, and each element
leaves with a magnitude of up to 16 bits and an exponent of its own. The
steps below define every bit of the result.

Pairs
  ROPE_MODE names the pairing and ROPE_DIM the rotated width R (d, d / 2 or
  d / 4), as the interface specification states. Pair i, for i from 0 to
  R / 2 − 1, is the element pair (x, y) below, counted over the whole key,
  so elements 128 to 255 of a key at d = 256 lie in its second chunk:

  ========================== ============== ==================
  ROPE_MODE                  x              y
  ========================== ============== ==================
  1, interleaved pairs       element 2i     element 2i + 1
  2, half pairs              element i      element i + R / 2
  ========================== ============== ==================

  Half pairs at d = 256 and R = 256 pair element i of the first chunk with
  element i of the second.

Phase
  Pair i of a key at position p has the phase φ_i = (p · F_i) mod 2^48, where
  F_i is bits 47:0 of word i of the job's frequency record and p is the key's
  position as the interface specification defines it (Key rotation). φ_i is
  exact, and only its bits 47:24 are used:

  - q = (φ[47:46] + φ[45]) mod 4, the nearest quarter turn
  - z_1 = φ[45:24] read as a 22-bit two's-complement integer, the rest of
    the angle in units of 2^−24 of a turn, from −2^21 to 2^21 − 1 (one eighth
    of a turn either way)

  The angle is q quarter turns plus z_1 units, and bits 23:0 are dropped,
  which is a truncation toward −∞ of the remainder.

Alignment
  Each element of the pair has a sign s, a magnitude m of up to 8 bits and an
  exponent e. For m ≠ 0 let n(m) be the bit length of m (1 to 8) and
  t = e + n(m) − 1 the exponent of its leading one. T is the larger t of the
  pair's nonzero elements. Each element becomes the integer

  - x_1 = (−1)^s · ((m · C) >> (T − e)), and 0 when m = 0

  and y_1 likewise. T − e is at least n(m) − 1, so the shift is always to
  the right, and an element 27 or more binades below T becomes 0. C is the
  gain constant 450,251 = round(2^19 / K), where
  K = Π (i = 1 to 16) sqrt(1 + 2^−2i) = 1.1644353 is the gain of the
  micro-rotations. x_1 · 2^(T − 19) is the element's value times C / 2^19
  (about 1 / K), truncated toward zero. The larger element of the pair gives
  abs(x_1) from C to 2C − 1, so abs(x_1) and abs(y_1) are below 2^20. A zero
  pair has x_1 = y_1 = 0 and any T.

Micro-rotations
  For i = 1 to 16, with d_i = +1 when z_i ≥ 0 and d_i = −1 otherwise:

  - x_(i+1) = x_i − d_i · (y_i >> i)
  - y_(i+1) = y_i + d_i · (x_i >> i)
  - z_(i+1) = z_i − d_i · A_i

  A_i = round(2^24 · atan(2^−i) / 2π) is the angle table:

  === ========== === ========== === ========== === ==========
  i   A_i        i   A_i        i   A_i        i   A_i
  === ========== === ========== === ========== === ==========
  1   1,238,021  5   83,416     9   5,215      13  326
  2   654,136    6   41,718     10  2,608      14  163
  3   332,050    7   20,860     11  1,304      15  81
  4   166,669    8   10,430     12  652        16  41
  === ========== === ========== === ========== === ==========

  Every value is a 22-bit two's-complement integer and none overflows:
  abs(x_i) and abs(y_i) stay below 2^21 and abs(z_i) at most 2^21. The
  steps start at i = 1, because the quadrant fold leaves at most an eighth of
  a turn, and A_1 to A_16 sum to more than that.

Quadrant fold
  The pair (u, v) = (x_17, y_17) is turned by q quarter turns:

  === =========================
  q   result (u', v')
  === =========================
  0   (u, v)
  1   (−v, u)
  2   (−u, −v)
  3   (v, −u)
  === =========================

Rotated element
  u' becomes the rotated x and v' the rotated y. Each value w leaves as

  - magnitude (abs(w) + 2^4) >> 5, below 2^15.5, so it fits the 16 bits of
    ``KEY_MAG_W``
  - sign 1 when w < 0
  - exponent T − 14

  A magnitude of 0 leaves as sign 0 and exponent 0, so a zero pair stays
  zero. T lies from −133 to 130 (an FP4 MX element at exponent 129 with a
  2-bit magnitude gives 130, and the largest BF16 code 121 + 7), and the
  exponent from −147 to 116, inside the 10 bits of ``KEY_EXP_W``.

Elements past R
  Elements R to d − 1 of a RoPE job, and every element of a job without
  RoPE, leave exactly as they were decoded: the same sign, the magnitude
  zero-extended and the exponent sign-extended, so their value is unchanged.
  The per-key scale is never touched by the rotation.

Non-finite keys
  ``hh_deq`` flags a key from its decoded elements and scales before the
  rotation, as for any job, and the rotation raises no flag of its own. The
  elements of a flagged key are rotated by the same steps (a non-finite code
  decodes to a finite sign, magnitude and exponent), so their rotated values
  are defined. They never reach a result: every row that attends the key is
  poisoned, and a row that does not attend it holds its state (case 2 of the
  key update) whatever the score.

Constants
  ``scripts/gen_rope_table.py`` writes the angle table and C into
  ``hh_rope_rom``, and checks the bounds above: the convergence of the
  micro-rotations, the word widths and the output range. The model reads
  the committed constants back through the same script (``committed_table``).

Soft cap and ALiBi
------------------

A logit job (SOFTCAP or ALIBI set) turns the score u of each row and key, the
s of "Score scale", into the score s' that the weight units take in its place:

========= ============================== ==================
bit       set                            clear
========= ============================== ==================
SOFTCAP   c = R32(CAP · T(u))            c = u
ALIBI     b = R32(m_r · Δp),             s' = c
          s' = R32(c + b)
========= ============================== ==================

CAP is the job's cap and m_r the slope of row r's query head, both FP32
values from the job's logit record. Δp = p_k − p_q is the distance from row
r's query to the key, with the positions that the interface specification
gives (Soft cap and ALiBi). It is an exact integer with abs(Δp) < 2^24, so
it is an FP32 value exactly. The FP32 operand rules apply to CAP, m_r and u. A
subnormal CAP therefore gives c = +0, a subnormal slope gives b = +0, and a
non-finite CAP, slope or u gives 0x7FC00000, which only occurs on flagged
rows or keys (see "Non-finite values"). Every finite CAP is used as given,
zero and negative included. Like a score, s' of finite inputs saturates at
±FP32_MAX and is never infinite.

Tanh
  T is odd, never decreasing, within [−1, 1], and within 2^−18 of tanh(u)
  relative to abs(tanh(u)) for every finite FP32 u, a subnormal u read as
  zero. With E the biased exponent of u:

  ============== ================================================
  u              T(u)
  ============== ================================================
  E = 0          +0 (zero or subnormal u)
  1 ≤ E ≤ 113    u (abs(u) < 2^−13)
  114 ≤ E ≤ 129  the segment value below, with the sign of u
  130 ≤ E ≤ 254  1.0 with the sign of u (abs(u) ≥ 8)
  E = 255        0x7FC00000
  ============== ================================================

  Below 2^−13, u differs from tanh(u) by less than 2^−27.6 of it, and
  1 − tanh(8) is 2^−22.1.

Segments
  From 2^−13 to 8, abs(u) lies in the binade e = E − 127 (−13 to 2). Each
  binade below 1 has 16 segments and each binade from 1 to 8 has 32, 304 in
  all. With f the 23-bit fraction of u, the segment k, the offset x and the
  scale p are:

  ============ ========================== ========= =====
  binade       k                          x         p
  ============ ========================== ========= =====
  −13 to −1    16 (e + 13) + f[22:19]     f[18:0]   e
  0 to 2       208 + 32 e + f[22:18]      f[17:0]   0
  ============ ========================== ========= =====

  With A0, A1 and A2 from entry k of the table, the magnitude of T is

  - q = (x · x) >> 20
  - Y = A0 + ((A1 · x + 4 · A2 · q) >> 18)
  - abs(T) = R32(Y · 2^(p − 26))

  A0 is a 27-bit and A1 a 22-bit unsigned integer, and A2 a 16-bit
  two's-complement integer. A1 · x + 4 · A2 · q is formed exactly, lies from
  0 to 2^40 − 1 for every entry and x, and the shift truncates it. Y lies
  from 51,109,721 to 134,217,717 (above 2^25.6 and below 2^27), so
  Y · 2^(p − 26) is a normal value that R32 only rounds to 24 bits. Y · 2^−26
  stands for tanh(abs(u)) · 2^−e below 1, which lies from 0.92 to 2, and for
  tanh(abs(u)) from 1 on.

Order
  From one x to the next, q grows by 0 or 1, because 2x + 1 < 2^20. Every
  entry has A1 + 4 · A2 ≥ 0, so Y never decreases within a segment. Each
  segment starts at or above the value at which the one before it ends, and
  segment 0 at or above 2^−13 − 2^−37, the largest u below 2^−13. R32 keeps
  the order, so T never decreases.

Table
  ``scripts/gen_tanh_table.py`` fits each segment with the quadratic through
  tanh at both of its ends that has the least relative error between them,
  and searches A0 and A1 near their rounded values, with A0 no lower than
  the end of the segment before. It writes the table into
  ``hh_logit_tanh_rom`` and checks T at every FP32 u from 2^−13 to 8 (2^27
  values) and at the boundaries: T never decreases, is odd, stays within
  [−1, 1], and its worst relative error is 5.1e−7 (2^−20.9, near
  u = 2.0137). The model reads the committed table back through the same
  script (``committed_table``).

Weights
-------

Each row of a pass has, per substream j (0 to 3), a state s_j (FP32), L_j
(format L, the value ln w) and an empty flag, and one poison flag for the row.
START clears every state to s = 0, L = 0, empty, and clears the poison flag.
Key i of the pass (counted from START, over every key item) belongs to
substream i mod S, where S = 4 for d ≤ 128 and S = 2 for d = 256.

Argument
  For a key with score s_i on a non-empty substream with state (s_j, L_j):

  - D = R32(s_i − s_j)
  - X(D) = RNE(D · 2^24), limited to [−128 · 2^24, 128 · 2^24]
  - x = X(D) + L_j, exact in format X

  Because L_j of a key's substream lies in [−21, 0], a limited X(D) always
  gives x > 11 or x < −20, so a clipped difference only ever selects a take or
  a drop. The band from −20 to 11 is held without clipping.

Sigmoid and log-sigmoid
  For −6 ≤ x ≤ 11 both values come from one segment table of 273 entries,
  segment width 1/16, evaluated from x by two units in parallel. Note that ln w
  is read straight from x, never as the log of w. With x the X integer:

  - seg = (x >> 20) + 96 (0 to 272, entry 272 serves x = 11 alone)
  - dx = (x >> 4) mod 2^16
  - W = sig_base[seg] + ((sig_slope[seg] · dx + 2^13) >> 14), format W
  - Y = lns_base[seg] + ((lns_slope[seg] · dx + 2^11) >> 12), format L

  The tables are written by ``scripts/gen_pwl_tables.py`` into
  ``hh_sig_rom`` and ``hh_exp2_rom``, and the model reads those committed
  tables back through the same script (``committed_tables``). The slope of
  each segment is a least-squares fit and its base is set so that the mean
  error over the segment is zero, because a systematic error of ln σ adds up
  over the keys of a substream. The generator checks that
  41,470 ≤ W ≤ 2^24 − 1 and Y < 0 for every x.

Exponential tail
  For −20 ≤ x < −6 the sigmoid is not evaluated. We take σ(x) and ln σ(x)
  from their series in e^x, to the second order:

  - w = e^x − e^(2x)
  - ln w = x − e^x + e^(2x) / 2

  Both exponentials are powers of two of an integer t with 16 fraction bits,
  and one set of steps turns t into the values n, m, e and P:

  - n = t >> 16 and f = t mod 2^16
  - m = exp2_base[f >> 10] + ((exp2_slope[f >> 10] · (f mod 2^10) + 2^7) >> 8),
    with 2^23 ≤ m < 2^24 (64 segments, from the same generator)
  - e = m · 2^(n − 23) stands for 2^(t / 2^16) and is an FP32 value exactly
    (sign 0, biased exponent n + 127, fraction m − 2^23)
  - P = RNE(m · 2^(n + 1)), which is e in format W

  The tail applies these steps to two arguments:

  ============= ================================== ================ ==========
  value         t                                  results          n
  ============= ================================== ================ ==========
  e^x           t1 = ((x >> 8) · 1512775) >> 20    n1, m1, e1, R    −29 to −9
  e^(2x) / 2    t2 = 2 · t1 − 2^16                 n2, m2, e2, Q    −59 to −19
  ============= ================================== ================ ==========

  1512775 is log2 e · 2^20 rounded. R is at most 41,586 (below 2^15.4), Q is
  at most 52, and R ≥ 2Q holds for every x of the band. The results are:

  - w = R32(e1 − 2 · e2), one rounding of the exact difference (2 · e2 is
    the FP32 value with biased exponent n2 + 128 and fraction m2 − 2^23)
  - 1 − w, carried as (2^24 − R + 2Q) · 2^−24, which is exact
  - ln w = x − R + Q, exact in format L

  The table is centred on the mean truncation of t1, so the error of e^x has
  no bias. t2 doubles that truncation, which moves Q by less than 0.001 of its
  last bit.

Key update
  Each row of a key item takes the first case that applies:

  == ====================================== ========= =========================
  #  case                                   op        new state of substream
  == ====================================== ========= =========================
  1  row poisoned, or poisoned by this key  HOLD      none
  2  attend bit clear                       HOLD      none
  3  substream empty                        TAKE      s_i, L = 0, not empty
  4  x > 11                                 TAKE      s_i, L = 0
  5  −6 ≤ x ≤ 11                            UPDATE    s_i, L = Y
  6  −20 ≤ x < −6                           UPDATE    s_i, L = x − R + Q
  7  x < −20                                HOLD      none (dropped)
  == ====================================== ========= =========================

  A dropped key leaves s, ln w and o exactly as they were, like a masked key.
  Storing a clipped x as ln w would move λ and wipe out the keys before it.

Weight item
  For a key the item carries, per row, the op of the table above, the row's
  attend bit as received, and w and 1 − w as FP32 words:

  ======================== ====================== ===============================
  row                      w                      1 − w
  ======================== ====================== ===============================
  HOLD                     +0                     1.0
  TAKE                     1.0                    +0
  UPDATE, sigmoid          W · 2^−24 (exact)      (2^24 − W) · 2^−24 (exact)
  UPDATE, tail             R32(e1 − 2 · e2)       (2^24 − R + 2Q) · 2^−24 (exact)
  ======================== ====================== ===============================

  ``wgt_sub`` is i mod S and ``wgt_sub_b`` is 0. START and JOB_END items carry
  zero in every field but kind and tag.

Output update
-------------

The state o of a row and substream is d FP32 words. V elements are decoded
exactly (v, as for K, with the block scale folded in for FP4), and v_scale is
the V scale of the key (per head or per token), or 1.0 in scale mode 0 (BF16,
or FP4 with block scales alone). For every row, ``hh_out`` forms the FP32
product c = R32(w · v_scale) once per key. Every word of the row's substream
then changes as follows, each with one rounding:

=========== ==================================================================
op          result
=========== ==================================================================
HOLD        unchanged, and V is not read into any arithmetic
UPDATE      o[sub] = R32(o[sub] · (1 − w) + v · c)
TAKE        o[sub] = R32(v · v_scale)
SCALE       o[sub_b] = R32(o[sub_b] · w)
MERGE       o[sub] = R32(o[sub] · (1 − w) + o[sub_b])
COPY        o[sub] = o[sub_b]
=========== ==================================================================

The products inside UPDATE and MERGE are exact and only the sum is rounded.
The V element of a key whose V is not flagged is below 2^128, and at least
2^−133 when it is not zero, so v · c and v · v_scale lie between 2^−259 and
2^256 and are exact before R32, FP4 elements with their block scales
included.

Merging two states
------------------

Two states a and b (s, L, empty, o) merge into one. a is the destination: the
lower substream, or the partitions merged so far. With the merge weight in
hand, the output result is o = R32(o_a · (1 − w) + R32(o_b · w)), the SCALE
and MERGE pair above. The first case that applies decides:

== ====================================== ====================================
#  case                                   result
== ====================================== ====================================
1  b empty                                a
2  a empty                                b
3  x > 11                                 b
4  −6 ≤ x ≤ 11                            s = s_b, L = sat(L_b + Y), o merged
                                          with w = W · 2^−24
5  −20 ≤ x < −6                           s = s_b, L = sat(L_b + x − R + Q),
                                          o merged with the tail w and 1 − w
6  x < −20                                a
== ====================================== ====================================

Here x = X(R32(s_b − s_a)) + L_a − L_b, exact in format X, and sat() limits
to format L. x is λ_b − λ_a, and the result keeps s = s_b with
ln w = ln w_b + ln σ(x), so λ of the result is λ_b − ln σ(x) without an FP32
rounding of λ. ln w of a pass result lies in [−61, 0], and of a merge of
partitions in [−82, 0], so sat() only acts on partial states read from memory
that the engine did not write.

Substream merge
  At the END of a pass ``hh_wgt`` merges substreams 1 into 0 and 3 into 2,
  then 2 into 0. It sends exactly seven items, in this order:

  ====== ========== ======== ========== ==================================
  item   wgt_sub    sub_b    row op     w and 1 − w
  ====== ========== ======== ========== ==================================
  1      0          1        SCALE      of merge (0, 1)
  2      2          3        SCALE      of merge (2, 3)
  3      0          1        MERGE      of merge (0, 1)
  4      2          3        MERGE      of merge (2, 3)
  5      0          2        SCALE      of merge (0, 2)
  6      0          2        MERGE      of merge (0, 2)
  7      END
  ====== ========== ======== ========== ==================================

  A row takes SCALE and MERGE in cases 4 and 5, HOLD then COPY in cases 2 and
  3, and HOLD in both items in cases 1 and 6. A poisoned row takes HOLD. Rows
  whose op is HOLD carry w = +0 and 1 − w = 1.0, COPY carries w = 1.0 and
  1 − w = +0. The attend bits of merge items are clear. At d = 256 substreams
  2 and 3 are empty, so the same items apply.

END item
  Per row, ``wgt_w`` carries the final s, ``wgt_omw`` the final L (the state of
  substream 0), and ``wgt_op`` the flags FIN_EMPTY_BIT (every substream empty)
  and FIN_POISON_BIT. A poisoned row carries s = 0, L = 0 and empty clear. An
  empty row carries s = 0 and L = 0.

Partition merge
  A merge job starts each row from partition PART_FIRST, taken as it is, and
  merges every later partition into it, in partition order, with the rules
  above. A record is poisoned when its poison flag is set, or when its s or any
  output word is infinite or NaN. A poisoned record poisons the row.

Results
-------

Output
  The FP32 result of a row is word o of substream 0 after the substream merge
  (decode and prefill) or after the partition merge (merge job). It is written
  as BF16, rounded to nearest even from the FP32 bits, and a result that
  rounds past the largest finite BF16 value becomes 0x7F7F (0xFF7F when
  negative). An empty row writes 0x0000 in every element. A poisoned row
  writes 0x7FC0 in every element.

Partial state
  A partition job writes, per row, the header and the d FP32 words of
  substream 0:

  ========== ======================================================
  bits       value
  ========== ======================================================
  31:0       s, FP32
  63:32      ln w, format L (Q8.24, two's complement)
  64         empty
  65         poison
  255:66     zero
  ========== ======================================================

  An empty record has s = 0, ln w = 0 and every word +0. A poisoned record has
  s = 0, ln w = 0, the empty bit clear and every word 0x7FC00000.

Non-finite values
-----------------

``hh_deq`` flags a key when one of its K elements, its per-token K scale or its
KV head's K scale is non-finite, and flags a row when one of its query elements
or SM_SCALE is non-finite. An FP4 key is flagged on its K side, and its V side
likewise, when one of these holds for any block of the key:

- the block scale is non-finite, that is an MX code of 255 or an NV code of
  S.1111.111, whatever the elements of the block hold
- a folded element has a magnitude of 2^128 or more, that is mag · 2^exp ≥
  2^128 after the fold (MX codes 253 and 254 with the elements ±{4, 6} and
  ±{2, 3, 4, 6}; NV never reaches it)

A folded element just below 2^128, such as 3 · 2^126 at MX code 253, is finite
and takes part as any other element. In a logit pass ``hh_logit`` also flags
every row when CAP is non-finite (SOFTCAP) and a row when its own slope is
non-finite (ALIBI). The cap and the bias raise no flag of their own, and a
non-finite score u reaches them only on a row or key that is already flagged. A
row is poisoned when its attend bit is set on a key that is flagged, or on any
key while the row itself is flagged. The V side is checked by ``hh_out``: a row
whose attend bit is set on a key whose V element or V scale is non-finite is
poisoned too. A masked key never poisons a row, and HOLD keeps a non-finite V
of a masked key away from the row. Once a row is poisoned, its values are no
longer defined beyond the poison flag, and its output is the canonical NaN row.

Accuracy
--------

The target is an error of at most 2^−9 of the head's largest abs(V) on 99.9 %
of elements and never above 2^−7, for contexts up to 16K and score spreads up
to 40, applied to the FP32 result. We budget it as follows. The figures of
the tables are those that ``scripts/gen_pwl_tables.py`` prints.

- Dot product. Each truncated product loses less than 2^(E − 16), so a chunk
  loses less than 2^(E − 9), which is at most 2^−16 of its largest product
  when the query is normal. R32 adds 2^−24 relative.
- Block scales. The fold of an FP4 block scale is exact, so an FP4 cache adds
  no error of its own. The references take element × block scale × per-head
  scale, which are exactly the values that the products and the output
  update use.
- Rotation. A rotated element differs from the float64 rotation of the same
  decoded pair at the angle 2π φ / 2^48 by less than 2^−13.1 of the larger
  abs element M of its pair. That is the sum of three bounds: the
  truncations of the alignment and of the 16 steps, below 28 units of
  2^(T − 19) after their growth through the later steps (2^−14.2 M), the
  residual angle, at most 45 units of 2^−24 of a turn for every z_1 with the
  table's rounding, plus the dropped phase bits, times abs((x, y)) ≤
  sqrt(2) M (2^−15.3 M), and the output rounding, half of 2^(T − 14)
  (2^−15 M). The gain C / 2^19 · K is 1 + 3.4e−7. Over 10^6 random pairs of
  the three formats, with random phases and quadrant edges, the largest
  error was 2^−14.1 M, the rms error 2^−16.1 M and the mean below 2^−24 M.
  Under the pair bound of the domain below, a rotated element therefore
  moves its product by less than 2^−9.1 of a score unit, 2^−12.1 rms. The
  errors of different pairs have no bias and no common cause, so over a key
  they add as a random walk: with every pair of a key at the bound, the
  score errs by 2^−12.1 · sqrt(R) rms, 2^−9.1 at R = 64 and 2^−8.1 at
  R = 256. The line stays near 2^−12 of a score unit while the squares of
  abs(q_j) · M_j · sc over the rotated elements of a key sum to at most 2^8.
  The accuracy sweep's random data reaches 2^7.6 over 16K contexts and 2^8.1
  in one 4K FP8 run at spread 40, so the margin there is small. These were
  one-off runs outside the make targets, with a float64 rotation of the
  pairs that the steps above produced.
- Soft cap. The references take CAP · tanh(u) in float64. Every error δu
  that u carries from the lines above reaches c multiplied by
  CAP · sech²(u), which is at most CAP, and T adds at most 2^−18 of abs(c)
  (2^−20.9 measured, see "Table" above), so the line is
  CAP · sech²(u) · δu + 2^−18 · abs(c). R32 of c adds at most 2^−24 of
  abs(c), and the rounding of u reaches c as at most 0.45 · CAP · 2^−24,
  because abs(u) · sech²(u) ≤ 0.45. The cap multiplies the window and
  rotation lines by up to CAP, so in a SOFTCAP job the domain's conditions
  on sc apply to sc · CAP, the softmax scale before the fold (SC-1).
- Bias. The references add m · (p_k − p_q) in float64. Δp is exact, and
  b = R32(m · Δp) and s' = R32(c + b) each add at most half an ulp of their
  results, so the line is 2^−24 · (abs(b) + abs(s')), at most 2^−12 of a
  score unit while abs(b) + abs(s') ≤ 2^12. A key whose s' lies more than
  20 below the largest s' of its row weighs less than e^−20 against that key
  (see "Drop"), so the bound is needed only for the keys above it, where
  abs(b) ≤ abs(s') + abs(c).
- Score difference. R32 of D and X(D) add at most 2^−18 to x while
  abs(D) < 128. Sterbenz's lemma makes D exact for nearby scores, which is the
  common case in a long flat context.
- σ. The largest error of W is 3.1e−5 (2^−15.0), or 2^−11.5 relative at
  x = −6. It moves one key's weight once and does not accumulate.
- ln σ. The largest error of Y is 8.2e−5 (2^−13.6). An error of ln w stays in
  λ of its substream for every later key, so it is the figure that adds up,
  and it sets the segment count. The error of a linear segment grows with the
  square of its width. At width 1/16 the segment errors have zero mean and sum
  to 1.0e−4 over the x = −ln i of a flat 4,096-key substream. Width 1/8 would
  give four times both figures, and width 1/32 would double the table for a
  gain that the rest of the budget cannot use.
- Tail. The series leave out e^(3x) of w and e^(3x) / 3 of ln w, so w is low
  by e^(2x) relative and ln w high by e^(3x) / 3, at most 6.1e−6 and 5.1e−9
  at x = −6. The table adds a relative error below 2.3e−5 (2^−15.4) to e^x
  with no bias, and R and Q add half a unit of format W each. We evaluated
  the model's ``exp_tail`` in float64 at every x >> 8 of the band (917,504
  values), with random low bits. Against σ(x), w errs by at most 2.6e−5
  (2^−15.2) relative, and ln w errs by at most 9.8e−8 (2^−23.3) against
  ln σ(x). A first-order tail (w = e^x, ln w = x − R) errs by up to 2.5e−3
  and 3.1e−6, always in the same direction. w and the carried 1 − w add up to
  1 within 1.5 · 2^−24, and their mean departure over the band is
  −0.0025 · 2^−24. This was a one-off run outside the make targets. ``make
  test-model`` checks the same three bounds of the tail on a sample of the
  band, not these figures.
- Tail in a long flat row. An error of ln w stays in λ, and a weight that is
  too large shifts the output toward later keys. We ran the recurrence of one
  substream with equal scores, so that key i sees x = −ln(i − 1) and the
  tail starts at key 405, and with V = −1 before that key and +1 from it on.
  Each key takes x from the previous key's ln w, and o is updated in float64
  without rounding. Over the first 16,384 keys the largest error of o against
  the exact mean is 2^−18.2 with w and ln w from the model's ``weights`` and
  1 − w taken exactly. With the carried 1 − w of that function, which the
  engine uses, it is 2^−13.8. On the x of a flat row the carried word is
  below 1 − w by 0.15 · 2^−24 on average, so each key shrinks o by that
  fraction. With exact σ and ln σ above −6 and the tail series alone the error is
  2^−18.8, where a first-order tail gives 2^−9.9 (near key 730, about 2,900
  keys of a row at S = 4). In that run the error of ln w at key 16,384 is
  4.9e−8, against 1.1e−4 for the first-order tail. These were one-off runs
  outside the make targets, with the model's ``hh_arith`` for the first two.
- Take. A key with x > 11 drops the earlier mass of its substream, at most
  e^−11 (2^−15.9) of it.
- Drop. A dropped key holds at most σ(−20) = 2.1e−9 of its substream's sum,
  so 16K dropped keys lose at most 3.4e−5 (2^−14.8) of the total, inside the
  2^−12 we allow for it.
- Output update. One rounding per key, 2^−24 relative, adds at most
  4,096 · 2^−24 = 2^−12 of the largest abs(V) over a substream, and about
  2^−18 as a random walk. This assumes that c = R32(w · v_scale) never
  flushes. The smallest w is e^−20 (about 2^−28.9), so V scales must be at
  least 2^−97. With a smaller V scale, late keys of a long context get c = +0
  while (1 − w) still scales o, and the result loses those keys.

Added as worst cases, these bounds stay under 2^−9 of the largest abs(V), and
random data lands well below 2^−12, inside the following domain:

- abs(s) ≤ 2^12, so that R32 of a score loses at most 2^−12 of a score unit
- the largest abs(q_j k_j) · sc of a chunk at most 2^4, so that the window
  loses at most 2^−12 of a score unit
- in a RoPE job, abs(q_j) times the larger abs element of k_j's pair times sc
  at most 2^4 for every rotated element j, so that the rotation moves a
  product by less than 2^−9.1 of a score unit (see "Rotation" above)
- in a SOFTCAP job, a positive CAP, and the conditions on sc above applied
  to sc · CAP (see "Soft cap" above)
- in a logit job, the bound on abs(s) applied to c and s', and
  abs(b) + abs(s') ≤ 2^12 for every key whose s' lies within 20 of the
  largest s' of its row (see "Bias" above)
- V scales of at least 2^−97 (see "Output update" above)
- for every cache type, the sum of abs(q_j k_j) over each chunk below 2^127,
  with k_j the key element as the products take it (an FP4 element with its
  block scale), so that no chunk value saturates before sc is applied

The figures do not hold outside it, and the loss there is not bounded by the
target. Two cases show it. In the first (d = 128, BF16, SM_SCALE 1.0),
q = (1024, 1024, 1, ..., 1) and k = (1024, −1024, 255 · 2^−18, ...) cancel the
two large products, the small ones fall out of the window, and the score is
+0 where the exact one is 0.12257. Against a zero key with V = ±1 that is an
error of 2^−4.0. In the second, two scores near 2^17 that differ by 0.00769
round to the same FP32 value, an error of 2^−8.0. Both are limits of the
specification, not faults of the implementation, and the reference model
gives the same two scores (+0, and two equal values of 131,072).

A third case lies outside the chunk condition. At d = 128 with an FP4 MX
cache in scale mode 1, a per-head K scale of 2^−118 and SM_SCALE 2^−4 give
sc = 2^−122. Every query element is 2.0, key A holds +6 and key B +4 in every
element, all block scales are 2^118, and V is +1 for key A and −1 for key B.
The chunk sums 1.5 · 2^128 and 2^128 both saturate to FP32_MAX before sc, so
both scores are R32(FP32_MAX · 2^−122), just below 64, where the exact ones
are 96 and 64, and the output is about 0 where float64 gives +1. A BF16 chunk
whose products reach 2^128 under a small SM_SCALE behaves the same. With
block scales of 2^116 and a per-head K scale of 2^−116 the sums are
1.5 · 2^126 and 2^126, inside the condition, and the scores are exact.

``make accuracy`` runs the reference model's accuracy sweep against these
criteria, and the README lists its figures.

BF16 rounding of the output alone can reach 2^−8 of abs(o), which is why the
criteria apply to the FP32 result and the BF16 output is checked as its exact
rounding.

Worked examples
---------------

Both cases run a decode with S = 4.

Dropped key between equal scores
  Length 9, keys 0 and 8 score 0, keys 1 to 7 score −10^4. On substream 0,
  key 0 is case 3 (TAKE, s = 0, L = 0). Key 4 gives D = −10^4, X(D) = −128,
  x = −128, case 7, so the state stays (0, 0). Key 8 gives D = 0 − 0, x = 0,
  case 5 with W ≈ 0.5 and Y ≈ ln 0.5, so o ≈ (v0 + v8) / 2. Substreams
  1 to 3 hold keys scoring −10^4 and end with s = −10^4. The merge (0, 1)
  gives x = −128 + L_0 − L_1 = −128 (both L are the same Y), case 6, and
  substream 0 is kept. The merge (0, 2) is case 6 again. The result is
  (v0 + v8) / 2, where storing x as ln w would have given v8.

Clipped merge argument
  Length 3, scores 40, −FP32_MAX and 20 on substreams 0, 1 and 2, each a
  TAKE with L = 0. The merge (0, 1) has D = R32(−FP32_MAX − 40) = −FP32_MAX,
  X(D) = −128, x = −128, case 6, so substream 0 is kept. The merge (2, 3)
  is case 1. The merge (0, 2) has D = −20 and x = −20, which is the tail
  (case 5): t1 = −28.854 · 2^16, w = 2.06e−9, R = 0 and Q = 0, so the result
  keeps s = 20 and L = −20 (λ = 40), and o = R32(v0 · (1 − w) + R32(v2 · w)),
  which is v0 to FP32 precision. Storing x as ln w would have given v2.
