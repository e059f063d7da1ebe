Helvellyn-FEC interface specification
=====================================

Helvellyn-FEC encodes and decodes a spatially coupled LDPC convolutional code
at one time slot of 144 symbols per clock cycle. The decoder is a pipeline of
twelve identical stages, each running one layered offset min-sum iteration
over a window of slots. Frames are terminated and decoded independently, so
frames of different profiles follow each other through the stages with no
flush. This page gives everything that is visible at the ports and registers,
and the exact arithmetic that the decoded bits depend on. A verification
engineer can build a bit-exact model from it alone.

There is one clock (``clk``) and one synchronous, active-low reset
(``rst_n``). Sizes below are for the full build. The layout build (define
``HV_LAYOUT``) uses 48 symbols per slot in three lane groups of 16, a maximum
memory of 31 and therefore a window of 44 slots. Every formula is written with
the names of the table in `Build parameters`_ so that it holds for both.

Code format
-----------

A slot holds Z symbols (Z = 144) in G lane groups of 24 lanes (G = 6). A
profile has check degree K in {6, 12, 18, 24}. Its slot is split into K
columns of delta = Z/K lanes, so column k is symbols k*delta to
k*delta + delta - 1 and every lane group holds K/G whole columns. There are
three check rows j = 0, 1, 2, and entry (j, k) of the code joins column k to
check row j.

An entry is either present or absent. A present entry (j, k) is a
delta x delta circulant permutation with rotation r(j, k) in [0, delta),
delayed by e(j, k) slots. An absent entry has no edge, so column k has no
edge in check row j. A regular profile has every entry present, which gives
variables of degree 3 and checks of degree K. An irregular profile leaves some
entries out, so a column has degree 2 or 3 and each check row has its own
degree, from 2 up to K. The rate is 1 - 3/K either way. Note that every
column has its own three delays, and that an absent entry still has a delay.
Lane d of check row j at slot t is satisfied when

.. code-block:: text

   XOR over present (j, k) of  v[t - e(j,k)][k][(d + r(j,k)) mod delta]  = 0

where v[t][k][l] is symbol k*delta + l of slot t, and v[t] is all zero for
every slot before the frame's first (t < 0).

Parity column i (i = 0, 1, 2) is the last column of lane group G - 3 + i,
that is column p_i = (K/G) * (G - 2 + i) - 1. Every other column carries
information. The information bits of a slot are its non-parity symbols in
ascending symbol order, k_slot = Z - 3*delta of them.

===  =====  ======  =====  ==================
K    delta  k_slot  rate   parity columns
===  =====  ======  =====  ==================
6    24     72      1/2    3, 4, 5
12   12     108     3/4    7, 9, 11
18   8      120     5/6    11, 14, 17
24   6      126     7/8    15, 19, 23
===  =====  ======  =====  ==================

In the layout build (Z = 48, G = 3) K = 18 is not supported. There delta is 8,
4 and 2 for K = 6, 12 and 24, and the parity columns are 1, 3, 5 (K = 6),
3, 7, 11 (K = 12) and 7, 15, 23 (K = 24).

Example. For K = 12 the information bit 0 of a slot is symbol 0 and the
information bits 72 to 83 are symbols 72 to 83 (column 6). Symbols 84 to 95
are parity column 0 (column 7), so information bit 84 is symbol 96.

Profiles and rules
------------------

A profile is one code. Its table entry holds K, a modulus M, a min-sum offset,
the shift SHIFT of its soft output, 3K mother delays e_M(j, k) of 8 bits and
3K rotation fields of 5 bits. A rotation field holds r(j, k) of a present
entry, or 31 (all ones) for an absent entry. Because delta is at most 24, the
marker is never a rotation. The delay in use is
e(j, k) = e_M(j, k) mod M, and the memory of the profile is m_s = M - 1. The
block reduces the mother delays when a table bank is committed.

A profile must satisfy the following rules. They are checked at commit for
every enabled profile, in this order, and the number of the first rule that
fails is reported.

======  =========  ==============================================================
number  rule       statement
======  =========  ==============================================================
1       supported  K is supported by the build, 2 <= M <= MAX_MEMORY + 1,
                   SHIFT <= 4, and every rotation field (j < 3, k < K) is below
                   delta or is the absent marker 31
2       parity     for i = 0, 1, 2, e(i, p_i) = 0, and e(j, p_i) != 0 for j != i
3       spacing    in every column k < K, every nonzero delay is at least 12, and
                   two nonzero delays of the column differ by at least 12
4       banking    in every column k < K, the three delays fall in different
                   residue classes mod 4, and a delay in class 0 must be 0
5       present    for i = 0, 1, 2, the parity entry (i, p_i) is present
6       column     every column k < K has at least two present entries
7       row        every check row j has at least two present columns k < K
======  =========  ==============================================================

Entries with k >= K are ignored. Rules 2 to 4 apply to the delays of every
entry, present or absent, so an irregular profile has exactly the window
accesses of a regular one. The rules make the decoder's window banks do one
read and one write per advance, give the read-to-write-back loop of a stage
its eight advances, and let the encoder compute each parity column from known
symbols. For example, at K = 18 a rotation field of 8 to 30 fails rule 1,
while 31 passes it and makes the entry absent.

Frames and termination
----------------------

A frame has N slots, 32 <= N <= 4096. Its code is the set of checks at slots 0
to N - 1, with every symbol before slot 0 zero. Checks at slot N or later are
not part of the code and are evaluated by neither side.

The last m_s slots are the termination tail and carry zero information. There
are D = max(N - m_s, 0) data slots. The last S information bits of the data
slots are shortened: they are zero, they are not carried on the 128-bit
streams, and the decoder treats them as known. A frame therefore carries
B = D * k_slot - S user bits. A frame with N <= m_s has D = 0 and carries none.

Information bit b of a frame (0 <= b < D * k_slot) is information bit
b mod k_slot of slot floor(b / k_slot). An information position of a slot is
forced when its frame index b is B or more, which covers both the shortened
bits and every information bit of the tail. Forced positions are zero in the
codeword and known to the decoder.

Encoder
-------

The encoder builds slot t (t = 0 .. N-1) by placing information bits b =
t*k_slot .. t*k_slot + k_slot - 1 into the information positions, with zero at
every forced position, and then setting each parity column from its own row:

.. code-block:: text

   v[t][p_i][(d + r(i,p_i)) mod delta] =
       XOR over present (i, k), k != p_i, of v[t - e(i,k)][k][(d + r(i,k)) mod delta]

for i = 0, 1, 2 and every lane d. Because e(i, p_i) = 0 and the other two
delays of every parity column are nonzero, the right side contains only
information bits of slot t and symbols of earlier slots. Every check at slots
0 to N - 1 is then satisfied.

Decoder arithmetic
------------------

The decoder result depends only on the frame's LLRs, its descriptor and its
profile. It equals the following sequential procedure exactly. Numbers are
integers, and sat(x, a) limits x to [-a, a].

Channel values. Each LLR is a 5-bit two's complement number, positive meaning
that 0 is more likely. It is first limited to [-15, 15] (so -16 becomes -15).
The posterior of symbol s of slot t starts as P[t][s] = sat(L, 15). At a forced
position it starts as P = 127 instead, whatever the LLR.

Messages. A message has a sign and a 5-bit magnitude (0 to 31). The value of a
message is the magnitude, negated when the sign is set.

Stages. The decoder runs 12 stages n = 0 .. 11. Stage n processes the check
slots x = 0, 1, .., N - 1 in this order, and processes all check rows j and
lanes d of one check slot at the same time (their variables are distinct). For
check (j, x, d) and each column k:

* If entry (j, k) is absent, the edge is treated exactly like an edge outside
  the frame. Its v2c message is sign 0, magnitude 31, and nothing is written
  back.
* Otherwise the edge's variable is symbol s = k*delta + l of slot
  y = x - e(j, k), with l = (d + r(j, k)) mod delta.
* If y < 0 the edge is outside the frame. Its v2c message is sign 0,
  magnitude 31, and nothing is written back.
* Otherwise let c_old be the stage's old check-to-variable value for this
  edge (below). Then D = P[y][s] - c_old, and the v2c message has sign
  (D < 0) and magnitude min(|D|, 31).

For each check (j, x, d) the K v2c messages give:

* min1, the smallest magnitude, and position, a column k at which it occurs
  (any of them when several tie, because the result does not depend on it);
* min2, the smallest magnitude among the other K - 1 edges;
* parity, the XOR of the K signs;
* the K v2c signs themselves.

These five fields form the check's record of stage n. The new check-to-variable
value of edge k is the message with sign parity XOR sign_k and magnitude
max(m - offset, 0), where m is min2 at k = position and min1 elsewhere, and
offset is the profile's min-sum offset.

For every present edge inside the frame the posterior is then updated as
P[y][s] = sat(D + c_new, 127), except that a forced position stays at 127.

The old check-to-variable value c_old of stage 0 is zero for every edge. For
stage n > 0 it is the new value computed from the record of the same check
(j, x, d) in stage n - 1, that is with the signs, minima, position and parity
that stage n - 1 stored.

Decisions. After stage 11 the hard decision of each symbol is 1 when its
posterior is negative and 0 otherwise. The decoded information is the hard
decisions at information positions 0 to B - 1, in frame order.

Soft values. The soft value of a symbol is the 4-bit two's complement number
q = sign(P) * min(floor(\|P\| / 2^SHIFT), 7), where P is its posterior after
stage 11, sign(P) is -1 for a negative P and +1 otherwise, and SHIFT is the
frame's profile field. So q lies in -7 .. 7 and is never -8. A positive q means
that 0 is more likely, as for LLRs. A symbol with -2^SHIFT < P < 0 has a hard
decision of 1 and q = 0. For example, with SHIFT = 2 the posteriors -127, -9,
-3, 0, 5 and 40 give q = -7, -2, 0, 0, 1 and 7.

Syndrome. The syndrome weight of a frame is the number of checks (j, x, d)
with x in 0 .. N-1 whose XOR over the hard decisions of their present entries
(with symbols before slot 0 taken as zero) is 1. A frame with a nonzero weight is uncorrectable. Its
decoded bits are still delivered.

Corrected counts. The channel hard decision of a symbol is 1 when its
saturated LLR is negative, and 0 at forced positions. Over the N*Z symbols of
every decoded frame, a symbol whose channel decision is 1 and final decision is
0 adds one to CORRECTED_ONES, and one whose channel decision is 0 and final
decision is 1 adds one to CORRECTED_ZEROS.

Ports
-----

=====================  =====  ==========  ============================================
signal                 dir    width       description
=====================  =====  ==========  ============================================
clk                    in     1           clock, 320 MHz
rst_n                  in     1           synchronous reset, active low
paddr                  in     12          APB4 address
psel                   in     1           APB4 select
penable                in     1           APB4 enable
pwrite                 in     1           APB4 write
pwdata                 in     32          APB4 write data
pstrb                  in     4           APB4 write strobes
pprot                  in     3           APB4 protection, ignored
prdata                 out    32          APB4 read data
pready                 out    1           APB4 ready
pslverr                out    1           APB4 error
irq                    out    1           interrupt, level, active high
dec_desc_tvalid        in     1           decoder descriptor
dec_desc_tready        out    1
dec_desc_tdata         in     64
llr_tvalid             in     1           LLR slots
llr_tready             out    1
llr_tdata              in     Z*5         symbol s at bits 5s+4 .. 5s
llr_tlast              in     1           on slot N - 1
dec_out_tvalid         out    1           decoded information
dec_out_tready         in     1
dec_out_tdata          out    128
dec_out_tlast          out    1           on a frame's last beat
dec_out_tuser          out    48          frame status on the last beat, zero otherwise
soft_out_tvalid        out    1           soft values of the decoded information
soft_out_tready        in     1
soft_out_tdata         out    512         soft value of bit b at bits 4b+3 .. 4b
soft_out_tlast         out    1           on a frame's last beat
enc_desc_tvalid        in     1           encoder descriptor
enc_desc_tready        out    1
enc_desc_tdata         in     64
enc_in_tvalid          in     1           information to encode
enc_in_tready          out    1
enc_in_tdata           in     128
enc_in_tlast           in     1           on a frame's last beat
enc_out_tvalid         out    1           coded slots
enc_out_tready         in     1
enc_out_tdata          out    Z           symbol s at bit s
enc_out_tlast          out    1           on slot N - 1
enc_out_tuser          out    16          the frame's tag, on every slot
=====================  =====  ==========  ============================================

All streams follow AXI4-Stream rules: a transfer happens in a cycle with both
tvalid and tready high, and a source holds tvalid and its data until the
transfer. The block never makes its tvalid wait for tready. Every stream has
backpressure at any time.

Descriptors
~~~~~~~~~~~

Both descriptor streams use one 64-bit format.

=======  ========  ===========================================================
bits     field     meaning
=======  ========  ===========================================================
15:0     TAG       returned with the frame (decoded status, encoder tuser)
18:16    PROFILE   profile index 0..7 in the bank stamped on the descriptor
31:19    -         ignored
44:32    LENGTH    N, slots in the frame
63:45    SHORTEN   S, shortened information bits
=======  ========  ===========================================================

A descriptor is invalid when its profile is not enabled in its stamped bank,
N is outside 32..4096, S > D*k_slot, or S is nonzero in a build without
shortening. A stream takes up to 8 descriptors into its FIFO and prepares up
to 3 (decoder) or 5 (encoder) more, so at most 11 decoder and 13 encoder
descriptors wait for their data.

Decoder streams
~~~~~~~~~~~~~~~

A decoder frame is one descriptor and N LLR slots, the last with
``llr_tlast``. Slots are matched to descriptors in order. LLR slots may arrive
before their descriptor, in which case they wait in the input buffer.

The decoded frame is ceil(B/128) beats, or one beat when B = 0. Information bit
b of the frame is bit b mod 128 of beat floor(b/128). Bits above B in the last
beat are zero. The last beat has ``dec_out_tlast`` and carries the status in
``dec_out_tuser``. Other beats have tuser zero. Frames leave in descriptor
order.

=======  ===============  ===================================================
bits     field            meaning
=======  ===============  ===================================================
15:0     TAG              the descriptor's tag
16       UNCORRECTABLE    syndrome weight is nonzero
17       DESC_INVALID     error frame of an invalid descriptor
18       TLAST_EARLY      llr_tlast came before slot N - 1
19       TLAST_MISSING    slot N - 1 came without llr_tlast
20       ECC_CORRECTED    a read that the frame used corrected a word (see
                          `Window memory ECC`_)
21       ECC_UNCORRECTABLE  a read that the frame used found an uncorrectable
                          word
23:22    -                zero
42:24    SYNDROME_WEIGHT  number of unsatisfied checks at slots 0..N-1
43       -                zero
47:44    STAGES           number of stages that processed the frame (see
                          `Stage gating`_)
=======  ===============  ===================================================

Soft output
~~~~~~~~~~~

``soft_out`` carries exactly the beats of ``dec_out``, in the same order and
with tlast on the same beat. Beat i of a frame on ``soft_out`` holds in bits
4b+3 .. 4b the soft value q (see `Decoder arithmetic`_) of the symbol whose
hard decision beat i of ``dec_out`` holds in bit b. Nibbles above B in the last
beat are zero, a frame with B = 0 is one zero beat, and the error frame of an
invalid descriptor is one zero beat with tlast on both streams. The stream has
no tuser. The SHIFT of a frame is the one committed in its stamped bank, like
every other profile field.

The two streams have their own output FIFOs of 16 beats. Each beat is written
into both in the same cycle, and each stream is read on its own, so each tvalid
depends only on its own FIFO and never on the other stream's tready. One stream
can therefore run ahead of the other, by at most 16 beats. The decoder does not
advance while either FIFO holds more than 14 beats, so while one stream is held
and the decoder has LLR slots to work on, the other stream goes on delivering
until it leads by 15 or 16 beats. A sink that needs beat i + d of one stream
before it takes beat i of the other works for d up to 14. A stall on either
stream stalls the decoder exactly like a ``dec_out`` stall. An integrator who
does not use ``soft_out`` ties ``soft_out_tready`` high.

Encoder streams
~~~~~~~~~~~~~~~

An encoder frame is one descriptor and exactly one packet of information beats
ending with ``enc_in_tlast``. The packet has max(ceil(B/128), 1) beats. A frame
with B = 0 still sends one beat, which is ignored. Information bit b of the
frame is bit b mod 128 of beat floor(b/128), and bits above B in the last beat
are ignored. The encoder emits N coded slots, the last with ``enc_out_tlast``,
each with the frame's tag in ``enc_out_tuser``. Coded frames leave in descriptor
order.

Errors
------

=======================================  =========================================================
case                                     behavior
=======================================  =========================================================
decoder descriptor invalid               LLR slots up to and including the next llr_tlast are
                                         discarded. A one-beat error frame (tdata zero, tlast,
                                         TAG and DESC_INVALID set) is emitted in the frame's place
                                         in order, with one zero beat with tlast on soft_out.
                                         Counted, interrupt.
LLR tlast early (slot x < N - 1)         The frame is padded to N slots with zero LLRs and decoded.
                                         TLAST_EARLY in its status. Counted, interrupt.
LLR tlast missing on slot N - 1          The frame ends at N. Further slots are discarded up to and
                                         including the next llr_tlast. TLAST_MISSING in its status.
                                         Counted, interrupt.
encoder descriptor invalid               Info beats up to and including the next enc_in_tlast are
                                         discarded and nothing is emitted. Counted, interrupt.
encoder info tlast early                 The rest of the frame's information is zero. The frame is
                                         encoded. Counted, interrupt.
encoder info tlast missing               The frame is encoded from its first beats, and further
                                         beats are discarded up to and including the next
                                         enc_in_tlast. Counted, interrupt.
frame with nonzero syndrome              Decoded bits are delivered, UNCORRECTABLE is set. Counted.
commit violating a rule                  Refused, see `Tables and commit`_.
APB access to an unmapped address,       PSLVERR, no effect. Reads return zero.
or a write to a locked table bank
=======================================  =========================================================

A frame with both an early tlast and an invalid descriptor is only an invalid
descriptor. In the example of an encoder descriptor X with N = 40, m_s = 63
(so B = 0) followed by Y and Z, the sender sends one ignored beat with tlast
for X, and the encoder emits Y and Z with their own information.

Registers
---------

Registers are 32 bits wide at word addresses, and address bits 1:0 are
ignored. A transfer completes with at most two wait states. Byte strobes are
honored on every writable register and table word. Writes to read-only
registers have no effect and no error. Counters are present only with the
statistics option, and their addresses are unmapped without it.

=======  ===============  ====  ==========  =================================================
offset   name             type  reset       fields
=======  ===============  ====  ==========  =================================================
0x000    ID               RO    0x48564643  identification
0x004    BUILD            RO    see below   [7:0] Z, [15:8] MAX_MEMORY, [19:16] stages,
                                            [20] encoder, [21] statistics, [22] shortening,
                                            [23] soft output,
                                            [27:24] supported K (bit 0 K=6 .. bit 3 K=24),
                                            [28] absent entries, [29] window memory ECC,
                                            [30] stage gating
0x008    CTRL             RW    0x0         [0] COMMIT (write 1 requests a commit, reads as
                                            pending), [1] CLEAR_COUNTERS (write 1 clears every
                                            counter, reads 0), [2] CLEAR_ECC_CAPTURE (write 1
                                            clears ECC_CAPTURE, reads 0)
0x00C    STATUS           RO    0x0         [0] ACTIVE_BANK, [1] COMMIT_PENDING,
                                            [2] INACTIVE_LOCKED, [3] COMMIT_ERROR,
                                            [4] ECC_FATAL,
                                            [10:8] ERROR_PROFILE, [14:12] ERROR_RULE
0x010    IRQ_STATUS       W1C   0x0         interrupt sources, see below
0x014    IRQ_ENABLE       RW    0xDDE       one enable per source (0x1DE without ECC)
0x020    DEC_FRAMES       RO    0x0         decoded frames with a valid descriptor
0x024    DEC_UNCORRECT    RO    0x0         decoded frames with a nonzero syndrome
0x028    DEC_INVALID      RO    0x0         invalid decoder descriptors
0x02C    DEC_EARLY        RO    0x0         frames with an early llr_tlast
0x030    DEC_MISSING      RO    0x0         frames with a missing llr_tlast
0x034    ENC_FRAMES       RO    0x0         encoded frames
0x038    ENC_INVALID      RO    0x0         invalid encoder descriptors
0x03C    ENC_EARLY        RO    0x0         encoder frames with an early enc_in_tlast
0x040    ENC_MISSING      RO    0x0         encoder frames with a missing enc_in_tlast
0x044    CORRECTED_ONES   RO    0x0         see `Decoder arithmetic`_
0x048    CORRECTED_ZEROS  RO    0x0         see `Decoder arithmetic`_
0x04C    STAGES_SKIPPED   RO    0x0         stages skipped, over all decoded frames
0x060    ECC_CORRECTED    RO    0x0         stage-advances that corrected a word
0x064    ECC_UNCORRECT    RO    0x0         stage-advances that found an uncorrectable word
0x068    ECC_CAPTURE      RO    0x0         [0] VALID, [2:1] MEMORY, [7:4] STAGE,
                                            [15:8] BANK, [22:16] ADDRESS
0x06C    ECC_INJECT       RW    0x0         [0] ARM, [1] DOUBLE, [3:2] MEMORY, [7:4] STAGE,
                                            [15:8] BANK, [21:16] BIT0, [29:24] BIT1
0x800    TABLE_BANK0      RW                8 profiles of 32 words, profile p at 0x800 + 0x80*p
0xC00    TABLE_BANK1      RW                8 profiles of 32 words, profile p at 0xC00 + 0x80*p
=======  ===============  ====  ==========  =================================================

BUILD reads 0x7FFC3F90 in the full build with every option (Z = 144,
MAX_MEMORY = 63, twelve stages) and 0x7BFC1F30 in the layout build. With every
option left out it reads 0x5F0C3F90, or 0x5B0C1F30 at the layout size. Bits 28
and 30 are set in every build and tell software that the table takes absent
entries and the GATE flag. Counters
are 32 bits and saturate at 0xFFFFFFFF. An event in the same cycle as
CLEAR_COUNTERS is not counted.

Interrupt sources, in IRQ_STATUS and IRQ_ENABLE:

===  =================  ===========================================
bit  source             set when
===  =================  ===========================================
0    COMMIT_DONE        a commit succeeded
1    COMMIT_FAIL        a commit was refused
2    DEC_INVALID        an invalid decoder descriptor was handled
3    DEC_EARLY          a decoder frame had an early llr_tlast
4    DEC_MISSING        a decoder frame had a missing llr_tlast
5    DEC_UNCORRECTABLE  a decoded frame had a nonzero syndrome
6    ENC_INVALID        an invalid encoder descriptor was handled
7    ENC_EARLY          an encoder frame had an early enc_in_tlast
8    ENC_MISSING        an encoder frame had a missing enc_in_tlast
9    ECC_CORRECTED      a stage corrected a word (disabled at reset)
10   ECC_UNCORRECTABLE  a stage found an uncorrectable word
11   ECC_FATAL          an uncorrectable control codeword was read
===  =================  ===========================================

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. Writing
1 to a status bit clears it, unless the same source fires in that cycle, in
which case the bit stays set. Decoder frame events are raised no later than
the frame's last beat leaves on ``dec_out``. ENC_FRAMES counts a frame two
cycles after its last slot is transferred on ``enc_out``. ENC_INVALID,
ENC_EARLY and ENC_MISSING are counted and raised no later than two cycles
after the ``enc_in`` transfer that decides them: the first beat of an invalid
descriptor's packet, the early tlast beat, or the frame's last information
beat. A read whose setup phase is that cycle or later sees the event.

Profile table words
~~~~~~~~~~~~~~~~~~~

Each profile takes 32 words. Software writes them into the inactive bank.

==========  ========  ==========================================================
word        field     bits
==========  ========  ==========================================================
0           CFG       [0] ENABLE, [5:4] KSEL (0: K=6, 1: K=12, 2: K=18,
                      3: K=24), [14:8] MODULUS M, [18:16] OFFSET,
                      [22:20] SHIFT of the soft output, [24] GATE (see
                      `Stage gating`_)
1 .. 18     DELAY     byte 4 + (24j + k) of the profile holds e_M(j, k)
19 .. 30    ROTATION  entry i = 24j + k in word 19 + floor(i/6), bits
                      5(i mod 6) + 4 .. 5(i mod 6), 31 for an absent entry
31          -         unused
==========  ========  ==========================================================

Table words read back as written. Their contents are undefined after reset,
and a commit reads the CFG word of all eight profiles, so software writes the
CFG word of every profile of a bank (with ENABLE clear where unused) before its
first commit.

Tables and commit
-----------------

There are two table banks. One is active, and descriptors use it. Software
writes the other one and then writes CTRL.COMMIT. The block then waits until
no queued or prepared descriptor, in either descriptor FIFO, still carries the
inactive bank's stamp, reduces the mother delays modulo M and checks every
enabled profile against the rules. A commit completes within 4,096 cycles once
the bank is free.

* On success the committed bank becomes active, COMMIT_ERROR,
  ERROR_PROFILE and ERROR_RULE are cleared and COMMIT_DONE is raised.
* On failure the active bank is unchanged, COMMIT_ERROR is set,
  ERROR_PROFILE and ERROR_RULE name the lowest failing profile and its first
  failing rule, and COMMIT_FAIL is raised.

Either way COMMIT_PENDING then clears.

A descriptor is stamped with the bank that STATUS.ACTIVE_BANK shows in the
cycle in which it is accepted, and its frame uses that bank's profile as it was
committed, however long it waits. A commit changes ACTIVE_BANK in the cycle
after it completes, so a descriptor accepted while the commit is pending still
uses the old bank. Software that needs a frame to use the new bank sends its
descriptor after COMMIT_PENDING has cleared. Frames in flight keep their
parameters.

A table bank is locked while it is active, while a commit of it is pending,
and while a queued or prepared descriptor carries its stamp
(STATUS.INACTIVE_LOCKED shows the last of these for the inactive bank, and
COMMIT_PENDING the one before). A write to a locked
bank returns PSLVERR and changes nothing. The old bank therefore becomes
writable as soon as the descriptors that name it have been prepared, and at
once when the descriptor FIFOs are empty. A write of CTRL.COMMIT while a
commit is pending has no further effect. After reset bank 0 is active and no
profile is enabled in either bank, so every descriptor is invalid until a
commit succeeds.

Window memory ECC
-----------------

With the ECC option every stage keeps its window banks and its check-record
memory under an extended Hamming code (SECDED). A word with one flipped bit is
corrected in the data that the stage uses. A word with two flipped bits is
detected and used as read, and it is never miscorrected. Every other memory of
the block is unprotected: the syndrome unit's decision history, the channel
decisions kept for the corrected counts, the encoder's history, the table RAM
and the committed profiles, the frame records, the descriptor FIFOs, the input
buffer and the two output FIFOs.

Codewords
~~~~~~~~~

A codeword of D data bits is stored as D + r + 1 bits. Stored bits 0 to D - 1
are the data, bits D to D + r - 1 are the Hamming check bits and bit D + r is
the parity of the whole codeword, which makes it even. Data bit i has the
Hamming position h(i), the i-th number from 3 upwards that is not a power of
two (h(0) = 3, h(1) = 5, h(2) = 6, h(3) = 7, h(4) = 9), and check bit c is the
XOR of the data bits whose h(i) has bit c set. r is the least number with
2^r >= D + r + 1.

===============  ===============================  ======  ==  =======  ==============
memory (MEMORY)  codeword                         D       r   stored   places (BANK)
===============  ===============================  ======  ==  =======  ==============
window (0)       one word of one window bank      16      5   22       4 * P banks
                                                  32      6   39
                                                  48      6   55
record (1)       one part of a check record       57      6   64       R codewords
control (2)      a slot's exit control fields     37      6   44       1
===============  ===============================  ======  ==  =======  ==============

Window. Each lane group is split into parts, the runs of lanes that stay in one
column for every supported K. In the full build a group's parts are lanes 0-5,
6-7, 8-11, 12-15, 16-17 and 18-23, which hold 48, 16, 32, 32, 16 and 48 data
bits of 8-bit posteriors, and P = 36. In the layout build every part is two
lanes (16 bits) and P = 24. Part p of the slot is part p mod (P/G) of lane group
floor(p/(P/G)). Each part has four banks, one per residue of the slot's window
address modulo 4, and BANK = 4p + residue (0 to 143 in the full build, 0 to 95
in the layout build). A bank word holds one slot's part, and ADDRESS in the
capture is the word, 0 to WINDOW/4 - 1.

Record. The check record that a slot leaves with is cut into R codewords of 57
data bits, the last one padded with zeros: R = 28 in the full build and 16 in
the layout build. Control. The slot's tag, its error-frame marker and the frame
flags below form one codeword of their own. For both, ADDRESS is the slot's
window address, 0 to WINDOW - 1.

Which reads count
~~~~~~~~~~~~~~~~~

A read counts when its data is used or written back:

* the window read of every tap with a nonzero delay inside the frame, of a
  present or an absent entry;
* the window read and the control read at the exit of every slot that leaves a
  stage once the stage has taken WINDOW slots since reset, empty slots between
  frames included;
* under the same condition, the record read at the exit of stages 0 to 10. The
  record data of stage 11 has no reader, so its reads never count.

A stage's first WINDOW exits after reset read nothing that was written since
reset, and they never count or raise anything. Each word of a frame is read
by at most three taps and then by the exit, and a tap writes its word back
eight advances after reading it, with fresh check bits. So a flipped bit is
found by the first counted read of its word, and a single flip is then gone
from the stored word (a tap read) or from the stage (the exit).

Reporting
~~~~~~~~~

In each advance each stage reports at most one corrected and at most one
uncorrectable event, whatever the number of words. ECC_CORRECTED adds the
number of stages that corrected a word in that advance, and ECC_UNCORRECT the
number of stages that found an uncorrectable word. Both are 32 bits, saturate,
and are cleared by reset and by CTRL.CLEAR_COUNTERS, with or without the
statistics option. An event is counted, captured and raises its interrupt
sources within eight cycles of the advance that read the word.

ECC_CAPTURE holds the first uncorrectable event after reset or after
CTRL.CLEAR_ECC_CAPTURE, with VALID set, and keeps it until it is
cleared. STAGE, MEMORY, BANK and ADDRESS give the place of the word. When
several uncorrectable words are reported in one advance, the capture takes the
lowest stage, and within it the control codeword first, then the record
codeword with the lowest number, then the window bank with the lowest number.
An event in the cycle of the clear is captured.

A frame's status on ``dec_out_tuser`` has ECC_CORRECTED set when any counted
read of a word that belongs to the frame, in any stage, corrected it, and
ECC_UNCORRECTABLE when any such read found it uncorrectable. A word belongs to
the frame whose slot it holds. The error frame of an invalid descriptor has
both bits clear.

An uncorrectable control codeword is fatal, whatever its data: ECC_FATAL is
set in STATUS and raised as an interrupt source, in addition to the
uncorrectable event. The frames in flight and every later frame are then
undefined until reset. APB keeps working, and only reset clears ECC_FATAL. An
uncorrectable word of window or record data is not fatal. The stage uses it as
read, so only the frame that owns it can differ from the model, and every
other frame is decoded exactly.

Injection
~~~~~~~~~

Software tests the reporting by flipping stored bits. A write to ECC_INJECT
with ARM set arms an injection into STAGE, MEMORY and BANK. It is applied to
the next write into that place that holds a slot of a frame, a slot with a
valid tag. In the window that is the entering slot's own write or a tap's write
back; in the record and control memories it is the record of a check slot. The
write stores the codeword with stored bit BIT0 flipped, and with bit BIT1
flipped as well when DOUBLE is set. A bit at or above the stored width of that
place flips nothing, and BIT1 equal to BIT0 flips one bit. ARM then clears, a
few cycles after the write. The data path is never changed: only the stored
bits are flipped, so a single flip is reported and corrected like a real upset.

ECC_INJECT reads back its fields as last written, with ARM set from the write
until the injection is applied. A write to ECC_INJECT returns PSLVERR and has no
effect while ARM reads 1, or when it names STAGE 12 to 15, MEMORY 3, or a BANK
that does not exist in that memory. An injection stays armed until it is
applied or the block is reset. It waits through stalls, because writes happen
only in advances, and it is independent of commits: it takes the next frame
slot whatever its profile and bank.

For example, with the decoder idle, software writes ECC_INJECT = 0x0005_0A01
(stage 0, window, BANK 10, BIT0 5, ARM) and sends one frame. Part 2 of lane
group 0 (lanes 8 to 11) has BANK 8 to 11, so the first slot of the frame whose
window address is 2 modulo 4 is stored in stage 0 with bit 5 flipped, and the
first counted read of that word corrects it. ECC_CORRECTED then reads 1, IRQ
bit 9 is set, the frame's status has ECC_CORRECTED, and its decoded bits equal
the model's.

Stage gating
------------

Most frames at the working point are codewords after a few stages, and the
stages after that would only confirm it. A profile with GATE set (CFG bit 24)
lets a stage that finds a frame settled make the later stages skip it. A
profile with GATE clear decodes exactly as described in `Decoder arithmetic`_.

Settling
~~~~~~~~

Every stage that processes a frame also judges it, whatever its GATE. Stage n
settles the frame when, over all its check slots x = 0 .. N - 1, both of the
following hold.

* No update changes a hard decision. For every present edge inside the frame
  whose symbol is not at a forced position, the posterior P[y][s] written by
  the update has the same sign (negative or not) as the P[y][s] that the
  update read.
* Every check is satisfied at its update. For every check (j, x, d) the XOR of
  the hard decisions of the posteriors just written, over its present edges
  inside the frame, is 0. A forced position counts as 0.

The hard decisions are then constant through stage n, so the frame is a
codeword. The verdict is taken when the frame's last check slot has been
updated.

Skipping
~~~~~~~~

Let L = WINDOW + 4 be the stage spacing, 80 advances in the full build and 48
in the layout build (the advances between a slot's entry into one stage and
its entry into the next), and V = 11 the mark delay. When stage s settles a
frame of N slots whose profile has GATE set, every stage t > s with

.. code-block:: text

   (t - s) * L >= N - 1 + V

skips the frame. If several stages settle it, the lowest of them decides. The
rule counts advances, so stalls never change it. A stage that skips a frame
leaves every posterior of the frame as it received it and stores all-zero
check records, so a later stage has nothing to add and skips the frame too.
Frames numbered at launch name the settled frame inside the decoder, and an
error frame of an invalid descriptor is never numbered or skipped.

With L = 80 a frame settled in stage s is skipped from stage
s + ceil((N - 1 + 11) / 80) on. The table gives the stages that a frame
settled in stage 0 or 1 leaves out.

=======  ==========================  ====================================
N        first skipping stage        stages skipped, settled in 0 / in 1
=======  ==========================  ====================================
32       s + 1                       11 / 10
64       s + 1                       11 / 10
128      s + 2                       10 / 9
256      s + 4                       8 / 7
512      s + 7                       5 / 4
870      s + 11                      1 / 0
871+     never                       0 / 0
=======  ==========================  ====================================

How many stages a frame settles in depends on the channel. For the 5/6
profile with N = 256 the reference model measured 11.69 stages run per frame
at its FER 1e-2 point (3.26 dB, 2.56% of the stage-slots skipped) and 9.86 at
3.50 dB (17.80% skipped), with the same FER as ungated.

Results
~~~~~~~

Status bits 47:44 (STAGES) give the number of stages that processed the frame,
12 minus the stages that skipped it, and are zero in an error frame. The
decisions, the syndrome weight and UNCORRECTABLE come from the posteriors
after stage 11 as before, so a frame that a processing stage spoiled after
another stage had settled it is still reported. With the statistics option
STAGES_SKIPPED adds the skipped stages of every decoded frame.

The soft values of a frame that at least one stage skipped are q = -7 where
the posterior after stage 11 is negative and q = 7 elsewhere, whatever the
SHIFT. Its posteriors stopped growing in the stage that settled it, and the
outer code would otherwise see smaller soft values than the same frame gives
ungated. A frame that no stage skipped gives q as defined in
`Decoder arithmetic`_.

For example, a noiseless frame of N = 32 with GATE set settles in stage 0, is
skipped by stages 1 to 11, leaves with STAGES = 1 and gives q = 7 on every
symbol of the all-zero codeword.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low, and in the
cycle in which it is first sampled low, every tready and tvalid output of the
block is low, ``pready`` and ``irq`` are low, and no port accepts a transfer.
The ``dec_out_tlast``, ``soft_out_tlast`` and ``enc_out_tlast`` outputs are
low whenever their tvalid is low, so every control output is known from the
first cycle after reset even in a simulation that starts from unknown values.
Reset drops every frame in flight and every queued descriptor, empties all
buffers (both output FIFOs among them), clears the counters and interrupt
status, clears ECC_CAPTURE, ECC_FATAL and an injection not yet applied, makes
bank 0 active and disables every profile. The window and record memories are
not cleared, and reads of words not written since reset never count (see
`Window memory ECC`_). From the first cycle in which ``rst_n`` is high the
block may accept transfers on every port. There is one clock domain, so this
reset is the only one.

A frame cut by reset may have reached ``dec_out`` and ``soft_out`` to
different beats, for example beat 3 on one and beat 2 on the other. Reset
drops the rest of that frame on both streams, and the first beat on either
stream after reset is the first beat of a frame whose descriptor was accepted
after reset. A sink that pairs the beats of the two streams must therefore
restart with the block's reset and discard its partial frames.

Latency and throughput
----------------------

The decoder is one lockstep pipeline that moves forward by one slot per
advance. It advances with a valid slot whenever an LLR slot is available, and
between frames it advances with empty slots so that frames inside drain out.
Inside a frame it waits for the next LLR slot. It does not advance when
either output FIFO lacks room for the beats that could result. Decoding depends only
on the order of slots, so stalls change latency and never results.

The decoder latency is the number of cycles from the cycle in which a frame's
slot N - 1 is accepted on ``llr_*`` to the first cycle in which its tlast beat
is valid on ``dec_out_*``. With the LLR stream continuous within frames and
``dec_out_tready`` and ``soft_out_tready`` high it is, for every profile and every frame (including
frames of one beat),

.. code-block:: text

   L = INGRESS_LATENCY + 12 * (WINDOW + 4) + SYNDROME_LATENCY + EGRESS_LATENCY
     = 4 + 12 * 80 + 6 + 6 = 976 cycles          (layout build: 592)

Each cycle in which the decoder does not advance adds one cycle. The internal
signal ``advance`` of ``hv_fec_top`` is high in every cycle in which the
decoder advances, and a testbench may observe it. With the output FIFO empty
ahead of the tlast beat, L minus the number of cycles between the two events in
which ``advance`` was low equals the formula. The one exception is a slot N - 1
accepted into an empty input buffer after a gap inside its frame: the decoder
then idles for one cycle that does not delay the slot, and the difference is
the formula minus one. For frames with B > 128 the first beat is valid
L + floor(127/k_slot) cycles after slot 0 is accepted, under the same
conditions and with the descriptor accepted at least 20 cycles before slot 0.
The beat is complete with the slot that holds its bit 127. That is slot 1
for every profile of the full build (L + 1), and slots 5, 3 and 3 for K = 6,
12 and 24 in the layout build.

With descriptors queued ahead, frames back to back and the output always
ready, the decoder accepts an LLR slot in at least 98% of cycles. The encoder
emits one coded slot per cycle while its input and output allow. With
``enc_out_tready`` high, coded slot t is valid in cycle
max(A_t + ENCODER_LATENCY, V_(t-1) + 1), with ENCODER_LATENCY = 4. Here V_(t-1)
is the cycle in which slot t - 1 was valid, and A_t is the cycle in which the
info beat holding slot t's last information bit is accepted: the tlast beat
when an early tlast cut that bit off, the single ignored beat for slot 0 of a
frame with B = 0, and no constraint for a slot without information.

Build parameters
----------------

=============  ========  ========  ==============================================
parameter      full      layout    meaning
=============  ========  ========  ==============================================
Z              144       48        symbols per slot
G              6         3         lane groups
MAX_MEMORY     63        31        largest m_s
WINDOW         76        44        slots held per stage, 4*floor((MAX_MEMORY+16)/4)
STAGES         12        12        decoder stages
ENCODER_EN     1         1         encoder present
STATS_EN       1         1         statistics counters present
SHORTENING_EN  1         1         shortening supported
SOFT_EN        1         1         soft output present
ECC_EN         1         1         window memory ECC present
=============  ========  ========  ==============================================

The options are parameters of ``hv_fec_top``, and each can be left out on its
own. The options-off build is the full build with all five left out. Leaving
out an option changes only what the following table lists.

=============  ===============================================================
option absent  behavior at the ports and registers
=============  ===============================================================
encoder        ``enc_desc_tready``, ``enc_in_tready`` and ``enc_out_tvalid``
               stay low, and ``enc_out_tdata``, ``enc_out_tlast`` and
               ``enc_out_tuser`` stay zero, whatever the encoder inputs do. No
               encoder transfer happens, so ENC_FRAMES, ENC_INVALID, ENC_EARLY
               and ENC_MISSING stay zero and the interrupt sources
               ENC_INVALID, ENC_EARLY and ENC_MISSING are never set. Their
               IRQ_ENABLE bits can still be written and read. BUILD bit 20
               reads 0.
statistics     The twelve counters (0x020 to 0x04C) are unmapped. An access
               returns PSLVERR, a read returns zero and a write has no effect.
               CTRL.CLEAR_COUNTERS can be written and does nothing. The frame
               status on ``dec_out_tuser``, including SYNDROME_WEIGHT, and
               every interrupt source are unchanged. BUILD bit 21 reads 0.
shortening     A descriptor with S > 0 is invalid, even where S <= D*k_slot,
               and is handled like any other invalid descriptor (see
               `Errors`_). The decoder emits a one-beat error frame with
               DESC_INVALID, the encoder discards the information up to the
               next ``enc_in_tlast``, and both raise their interrupt. BUILD
               bit 22 reads 0.
soft output    ``soft_out_tvalid``, ``soft_out_tdata`` and ``soft_out_tlast``
               stay zero and ``soft_out_tready`` is ignored. The decoder
               advances on the room in the ``dec_out`` FIFO alone, so latency
               and throughput are those with ``soft_out_tready`` high. The
               SHIFT field is still stored, read back and checked at commit.
               BUILD bit 23 reads 0.
ECC            The window banks and check-record memories keep their data
               widths. ECC_CORRECTED, ECC_UNCORRECT, ECC_CAPTURE and
               ECC_INJECT read zero, and writes to them have no effect and
               no error. CTRL.CLEAR_ECC_CAPTURE does nothing, STATUS.ECC_FATAL
               reads 0, interrupt sources 9 to 11 do not exist (their bits
               read 0 in IRQ_STATUS and IRQ_ENABLE, which resets to 0x1DE),
               and status bits 20 and 21 are zero. BUILD bit 29 reads 0.
=============  ===============================================================

For example, in the options-off build a decoder descriptor with N = 100 and
S = 1 gives a one-beat frame with DESC_INVALID and raises interrupt source 2,
and there is no DEC_INVALID counter to count it.
