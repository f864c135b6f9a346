Decoding algorithm
==================

The engines and the transaction-level model implement the fixed-point CA-SCL decoder
below bit for bit, so both builds give identical results and differ only in timing.

Notation: ``sat(x, m)`` clamps x to the range -m to +m. Integer division ``/`` is
exact (the text says ceil or floor where it rounds). Bit vectors are indexed from 0.

Code parameters
---------------

A DCI of A payload bits (1 to 140) at aggregation level AL (1, 2, 4, 8 or 16) is coded
as follows (TS 38.212 clause 7.3 and clause 5).

* A' = max(A, 12). A payload shorter than 12 bits is followed by 12 - A zeros.
* K = A' + 24 and E = 108 AL.
* n1 = ceil(log2 E) - 1 when E <= (9/8) 2^(ceil(log2 E) - 1) and 16 K < 9 E, otherwise
  n1 = ceil(log2 E). n2 = ceil(log2(8 K)). n = max(min(n1, n2, 9), 5), N = 2^n.
  For every valid K this gives N = 128 at AL1, 256 at AL2 and 512 at AL4 to AL16.
* The mode is repetition when E >= N, puncturing when E < N and 16 K <= 7 E, and
  shortening otherwise.
* A pair with K > E cannot be decoded and is skipped.

Transmit chain
--------------

The transmitter forms c = (a', p) where p are the 24 CRC-24C parity bits computed over
24 ones followed by a', and the last 16 parity bits are XORed with the RNTI, most
significant RNTI bit first. The input bits are interleaved (c'_k = c_Pi(k) with the
pattern of TS 38.212 clause 5.3.1.1 for K_IL_max = 164), placed on the information
set of u, and encoded as d = u G_N with G_N the n-fold Kronecker power of
[[1, 0], [1, 1]]. The sub-block interleaver gives y_m = d_J(m) with
J(m) = P(floor(32 m / N)) (N / 32) + (m mod N / 32) and the 32-entry pattern P of
TS 38.212 clause 5.4.1.1. Bit selection takes e_k = y_(k mod N) (repetition),
y_(k + N - E) (puncturing) or y_k (shortening) for k = 0 to E - 1. There is no channel
interleaver. The E bits are scrambled with the Gold sequence of TS 38.211 clause 5.2.1
initialised with the descriptor's c_init, starting at the candidate's first bit.

Frozen set
----------

Q_tmp is the set of excluded code positions:

* puncturing: J(m) for m = 0 to N - E - 1, and every index below
  ceil(3N/4 - E/2) when 4 E >= 3 N, otherwise every index below ceil(9N/16 - E/4);
* shortening: J(m) for m = E to N - 1;
* repetition: empty.

The information set holds the K most reliable positions of the TS 38.212 reliability
sequence restricted to indices below N that are not in Q_tmp. Every other position is
frozen to 0. There are no parity-check bits.

Rate recovery
-------------

The candidate's E received LLRs r_i are taken in its mapping order (the interface
specification, section LLR order, gives the REG order of the stream and of the
candidate). Inputs of -128 have already been clamped to -127 at the stream port.

* Quality sums over the E received LLRs: ``abs_sum`` (sum of abs(r_i)), ``zero_count``
  (r_i = 0), ``neg_count`` (r_i < 0) and ``sat_count`` (abs(r_i) = 127).
* Descrambling: e_i = -r_i when the scrambling bit c(i) is 1, otherwise r_i.
* Accumulation into y, one entry per circular-buffer position m, 10-bit signed:
  repetition adds e_k into y_(k mod N), puncturing writes e_k into y_(k + N - E) and
  leaves y_m = 0 for m < N - E, shortening writes e_k into y_k and sets y_m = +127
  for m >= E. Sums never exceed 4 x 127, so no saturation occurs at this step.
* Channel LLRs in code order: ch_J(m) = sat(y_m, 127) for m = 0 to N - 1.

Positive LLRs favour bit 0. The hard decision of an LLR x is 1 when x < 0 and 0
otherwise.

Node classes
------------

The decoder walks the binary tree of u. A node of size n = 2^s covers n consecutive u
positions. Its class comes from its frozen pattern and is checked in this order:

=========== ======================================================= ==============
Class       Frozen pattern                                          Sizes
=========== ======================================================= ==============
rate-0      every position frozen                                   1 to 512
repetition  every position frozen except the last                    2 to 512
rate-1      no position frozen                                      2 to 32
SPC         only the first position frozen                          4 to 32
info leaf   a single information position                           1
split       anything else, and rate-1 or SPC outside their sizes    2 to 512
=========== ======================================================= ==============

A split node is descended. Larger rate-1 and SPC subtrees are therefore descended too.

LLR arithmetic
--------------

Internal LLRs are 10-bit signed and saturate symmetrically at +-511. Channel LLRs enter
the root unchanged. For a split node with LLRs alpha_0 to alpha_(n-1) and h = n/2:

* left child: alpha_L,i = sgn(alpha_i) sgn(alpha_(i+h)) min(abs(alpha_i), abs(alpha_(i+h))),
  with sgn(0) = +1;
* right child: alpha_R,i = sat(alpha_(i+h) + alpha_i, 511) when beta_L,i = 0 and
  sat(alpha_(i+h) - alpha_i, 511) when beta_L,i = 1;
* node result: beta_i = beta_L,i XOR beta_R,i and beta_(i+h) = beta_R,i.

beta is the node's codeword (partial sums). u = beta G_n gives the node's u bits.

Paths and metrics
-----------------

There are eight path slots. A decode starts with slot 0 active, metric 0 and offset 0,
and the other slots inactive. Every active path has a 16-bit metric that saturates at
65535, and the decode has a 20-bit offset that saturates at 2^20 - 1. The penalty of
deciding bit value b on an LLR x is abs(x) when b differs from the hard decision of x,
and 0 otherwise. Penalties are summed exactly and added to the parent metric with
saturation.

Rate-0 nodes add sum over i of the penalty of 0 on alpha_i to every active path, with no
selection. beta is all zero.

Nodes with choices make proposals, and a selection keeps eight of them:

* Info leaf: two proposals per active path, rank 0 for u = 0 and rank 1 for u = 1.
* Repetition: two proposals, rank 0 for beta all zero, rank 1 for beta all one, with
  the sum of the penalties of that value over the node. The information bit is the
  chosen value.
* Rate-1 and SPC: let h_i be the hard decisions of the node's LLRs. The least reliable
  positions are the node's positions sorted by abs(alpha_i) ascending, ties by
  position ascending, and position k (k = 1 to 8) below means the k-th of them.
  A flip pattern is a set of such positions. Its penalty is the sum of abs(alpha) over
  them and its beta is h with those positions inverted. The patterns are tried in
  this order:

  * rate-1: {}, {1}, {2}, {3}, {4}, {5}, {6}, {7}, {1,2}, {1,3}, {1,4}, {2,3}, {1,2,3};
  * SPC with even parity of h: {}, {1,2}, {1,3}, {1,4}, {1,5}, {1,6}, {1,7}, {1,8},
    {2,3}, {2,4}, {2,5}, {3,4}, {1,2,3,4};
  * SPC with odd parity of h: {1}, {2}, {3}, {4}, {5}, {6}, {7}, {8}, {1,2,3},
    {1,2,4}, {1,3,4}, {2,3,4}, {1,2,5}.

  Patterns that name a position beyond the node size are dropped. The remaining
  patterns are sorted by (penalty, place in the list above) and the first eight at most
  become the path's proposals, with ranks 0 upwards in that order. The information
  bits are u = beta G_n at the node's information positions.

Each proposal has the key (metric, parent slot, rank), where metric is the saturated
sum of the parent's metric and the penalty. Proposals of inactive paths do not exist.
The selection sorts the proposals by key and keeps the first eight (all of them when
there are fewer). Survivor j goes to slot j, which becomes active, and the slots after
the last survivor become inactive. Let m0 be the metric of survivor 0. Every survivor's
metric is reduced by m0 and the offset is increased by m0 with saturation. A survivor
takes over its parent's partial sums and information bits, and then the node's beta
and information bits.

Information bits are kept per path in the order they are decided, which is ascending
u position and equals the interleaved order c'.

The reported metric of a path is offset + metric, saturated to 20 bits.

CRC and RNTI decision
---------------------

For each active path, c is rebuilt from c' by c_Pi(k) = c'_k. The syndrome s
(s_0 to s_23) is the CRC-24C remainder of 24 ones followed by c_0 to c_(K-1), with s_0
the coefficient of the highest power. An RNTI value r matches when s_0 to s_7 are zero
and s_8 to s_23 equal the 16 bits of r, most significant first. For each RNTI index
set in the decode's mask whose pool entry is valid, the matching path with the
smallest reported metric wins, the lowest slot on a tie. Its payload is a_0 to
a_(A-1) = c_0 to c_(A-1).

Screen
------

Every matching RNTI is screened with its winning path's reported metric M. All tests
scale by E instead of dividing:

============ ================================================ =====================
Test         Passes when                                        Register field
============ ================================================ =====================
metric       16 M <= THRESH x E                                 THRESH, 1/16 per LLR
mean         4 abs_sum >= MIN_MEAN x E                           MIN_MEAN, 1/4
zeros        256 zero_count <= ZERO_MAX x E                      ZERO_MAX, 1/256
balance      256 abs(2 neg_count - E) <= BAL_BAND x E            BAL_BAND, 1/256
============ ================================================ =====================

A matching RNTI that passes all four gives a DCI record. Saturation is never a reason
to reject. The reliability figure is
min(255, floor((THRESH x E - 16 M) / (16 AL))) and the saturated fraction is
min(63, floor(607 sat_count / (1024 AL))). Both divisions are by powers of two.

A decode that gives no DCI record is a DTX verdict. When DTX reporting is enabled, it
writes one DTX record. The DTX record carries the smallest reported metric over the
active paths, and its fail bits are the four tests above evaluated with that metric
(bit 0 metric, bit 1 mean, bit 2 zeros, bit 3 balance). Its CRC-match flag is set when
any RNTI of the mask matched.

=========== ============ ===================================================
Field       Reset value  Effect at reset
=========== ============ ===================================================
THRESH      48           3.0 per received LLR
MIN_MEAN    8            mean abs(LLR) of at least 2.0, so all-zero input fails
ZERO_MAX    64           at most a quarter of the LLRs zero
BAL_BAND    128          a quarter to three quarters of the LLRs negative, so
                         all +127 and all -127 input fails
=========== ============ ===================================================

PBCH code
---------

A PBCH decode (interface specification, section PBCH decoding) uses the code of TS 38.212
clause 7.1 with the decoder above. Only the differences from a DCI are given here.

* A = 32 and K = 56.
* c = (a', p), where p are the 24 CRC-24C parity bits computed over a' alone, with no
  leading ones and no RNTI.
* Input-bit interleaving is on (I_IL = 1, the same pattern as for a DCI), n_max = 9, and
  there are no parity-check bits.
* E = 864, so N = 512 and the mode is repetition, with an empty Q_tmp.
* The E bits are scrambled with the Gold sequence of TS 38.211 clause 5.2.1 initialised
  with c_init = N_ID (the descriptor's CINIT). Bit i is scrambled with c(i + 864 v),
  which takes x1 and x2 of that clause at index 1600 + 864 v + i, where v is the pair's
  hypothesis.

The received LLRs r_0 to r_863 are the candidate's eight CCEs in bank order (interface
specification, section LLR order), and r_i is the LLR of the scrambled bit b~(i) of
TS 38.211 clause 7.3.3.1. Rate recovery, the quality sums, the channel LLRs and the SCL
decoder are as for a DCI of E = 864 and AL = 8, with e_i = -r_i when c(i + 864 v) is 1.

For each active path the syndrome s is the CRC-24C remainder of c_0 to c_55 alone. A path
matches when all 24 bits of s are zero. The winner is the matching path with the smallest
reported metric, the lowest slot on a tie, and the payload is a'_0 to a'_31 = c_0 to
c_31. This is the sequence a' of TS 38.212 clause 7.1.3. Undoing the payload scrambling
of clause 7.1.2 and the payload interleaving of clause 7.1.1 is left to software, because
both depend on bits of the payload itself.

The PBCH record carries a metric M, which is the winner's reported metric when a path
matched and otherwise the smallest reported metric over the active paths. Its failed
screen tests are the four tests of section Screen evaluated with M and E = 864, bit 0
for the metric test up to bit 3 for the balance test. The result is:

=============== ==============================================================
Result          Condition
=============== ==============================================================
0 decoded       a path matched and every screen test passes
1 CRC failed    no active path matched
2 screened out  a path matched and at least one screen test fails
=============== ==============================================================

A decoded PBCH has the reliability figure min(255, floor((THRESH x 864 - 16 M) / 128))
and its payload. Both are 0 for the other results. The saturated fraction is
min(63, floor(607 sat_count / 8192)) for every result.
