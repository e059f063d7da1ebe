Helvellyn-FEC BCH outer codec
=============================

``hv_bch_top`` is a companion block of the FEC that cleans up the rare frames
the window decoder leaves with a few wrong bits. Its encoder sits ahead of the
FEC's ``enc_in`` and appends one 128-bit parity word to every message, and its
decoder sits after the FEC's ``dec_out``, corrects up to eight wrong bits in
each codeword and drops the parity word again. The outer codewords form a
stream of their own and need not line up with the inner frames. The integrator
packs one into the other.

The block has one clock (``clk``, 320 MHz) and one synchronous, active-low
reset (``rst_n``). Every stream is AXI4-Stream with ``tvalid``, ``tready`` and
``tlast``, and transfers one 128-bit word per cycle. Software sees the block
through its own APB4 port and interrupt, described in `Registers`_, and the
register header ``sw/hv_bch_regs.h``.

Ports
-----

=================  =====  =====  ==============================================
signal             dir    width  description
=================  =====  =====  ==============================================
clk                in     1      clock, 320 MHz
rst_n              in     1      synchronous reset, active low
msg_in_tvalid      in     1      information to encode
msg_in_tready      out    1
msg_in_tdata       in     128
msg_in_tlast       in     1      on a message's last word
cw_out_tvalid      out    1      encoded codewords
cw_out_tready      in     1
cw_out_tdata       out    128
cw_out_tlast       out    1      on the parity word
cw_in_tvalid       in     1      received codewords
cw_in_tready       out    1
cw_in_tdata        in     128
cw_in_tlast        in     1      on the parity word
msg_out_tvalid     out    1      corrected information
msg_out_tready     in     1
msg_out_tdata      out    128
msg_out_tlast      out    1      on a codeword's last information word
msg_out_tuser      out    6      outcome on the ``tlast`` word, zero on others
paddr              in     12     APB4 address
psel               in     1      APB4 select
penable            in     1      APB4 enable
pwrite             in     1      APB4 write
pwdata             in     32     APB4 write data
pstrb              in     4      APB4 write strobes
pprot              in     3      APB4 protection, ignored
prdata             out    32     APB4 read data
pready             out    1      APB4 ready
pslverr            out    1      APB4 error
irq                out    1      interrupt, level, active high
=================  =====  =====  ==============================================

``msg_out_tuser`` on the last information word of a codeword:

======  ========  ===========================================================
bits    name      meaning
======  ========  ===========================================================
3:0     COUNT     bits flipped in the codeword, 0 to 8
4       FAIL      the codeword could not be corrected, see `Decoding`_
5       FRAMING   the codeword was cut from a packet without ``tlast`` in time
======  ========  ===========================================================

Code
----

The code is a binary BCH code with t = 8 over GF(2^16), where α is a root of
p(x) = x^16 + x^5 + x^3 + x^2 + 1. Field elements are held in the polynomial
basis of α, bit i the coefficient of α^i. The generator g(x) is the product of
the minimal polynomials of α, α^3, ..., α^15. It has degree 128, so the parity
is one 128-bit word:

.. code-block:: none

   g(x) = 0x1_1c07_255f_7127_97bd_19fc_6d75_04f9_662b   (bit i the coefficient of x^i)

The mother code has length 65,535. It is shortened to W information words of
128 bits, W from 1 to 255, so a codeword has n = 128(W + 1) bits, at most
32,768. The codeword is sent as its W information words followed by the parity
word, and ``tlast`` marks the parity word.

Bits keep the order of the FEC's information streams: bit b of a word is sent
before bit b + 1, and words go in order. The first bit sent is the coefficient
of x^(n−1), so bit b of information word k (k from 0) is the coefficient of
x^(n−1−128k−b). The parity word holds the remainder of x^128·m(x) modulo g(x),
where m(x) is the information, and its bit b is the coefficient of x^(127−b).
For W = 1, for example, n = 256, bit 0 of the information word is the
coefficient of x^255 and bit 127 of the parity word the coefficient of x^0.

The generator and its checks come from ``dv/bch_model/bch_code.py``, which also
writes the constant ``rtl/bch/hv_bch_code_pkg.sv``.

Encoder
-------

The encoder passes each information word of a message to ``cw_out`` unchanged
and then sends the parity word with ``tlast``. It divides by g(x) 128 bits per
cycle, so it takes one word per cycle and holds ``msg_in_tready`` low for
exactly one cycle per message, while the parity word goes out.

A word transferred on ``msg_in`` in cycle c is offered on ``cw_out`` in cycle
c + 1, and the parity word in cycle c + 2 after the message's last word. With
``cw_out_tready`` high, ``msg_in_tready`` is low only in the cycle after each
message's last word. While ``cw_out_tready`` is low, ``msg_in`` takes at most
two more words of a message, and nothing is lost.

A message longer than 255 words is cut. The 255th word is taken as the last,
and the parity word follows with ``tlast``. The encoder holds at most two words
for ``cw_out``, and once the parity word is among them, the rest of the
message, through its ``tlast``, is taken at one word per cycle and dropped,
whatever ``cw_out`` does. One framing event is counted when the 255th word is
transferred without ``tlast``.

Decoder
-------

The decoder reads a codeword's words from ``cw_in`` into a buffer and at the
same time takes the syndromes S1, S3, ..., S15. Once the parity word is in, it
solves the key equation with a Berlekamp–Massey algorithm and gets the error
locator Λ(x) of degree L. The buffer is a fixed delay of D = 288 cycles. When a
codeword's words leave it, Chien search evaluates Λ at the 128 bit positions of
each word in step, and the bits at the roots are flipped. The parity word is
searched too, one cycle after the last information word, so that the number of
roots is known when that word leaves, and then dropped.

Decoding
~~~~~~~~

L is the linear complexity of the syndrome sequence S1, ..., S16 (the length of
the shortest linear feedback shift register that generates it), which is the L
of any Berlekamp–Massey algorithm. For L ≤ 8 the locator Λ(x) is unique up to a
constant factor. A root at position e means Λ(α^(−e)) = 0, and only the n
positions of the codeword are searched.

==========================================  ===========================================  =====  ====
case                                        bits flipped                                 COUNT  FAIL
==========================================  ===========================================  =====  ====
all syndromes zero                          none                                         0      0
L ≤ 8 and L roots among the n positions     every root                                   L      0
L ≤ 8 and fewer than L roots there          the roots found                              found  1
L > 8                                       none                                         0      1
==========================================  ===========================================  =====  ====

Every pattern of up to eight wrong bits, parity included, is corrected. With
more, the decoder may fail, or it may land on another codeword and report it
as corrected, which is inherent to the code. A root outside a shortened
codeword counts as not found. The roots that were found are still flipped on a
failed codeword, because holding them back would take another codeword of
buffer, and the count gives the roots found. Downstream should discard a
codeword with FAIL set.

Packets
~~~~~~~

A ``cw_in`` packet of 2 to 256 words is a codeword of W = words − 1. Each of
them gives exactly one codeword on ``msg_out``, in order, of W words with
``tlast`` and the outcome on the last. Two packets break that rule:

* A packet of one word has no information. Nothing goes out, and a framing
  event is counted.
* A packet with no ``tlast`` by its 256th word is cut there. Words 1 to 256 are
  decoded as a codeword of W = 255 like any other, and its outcome has FAIL and
  FRAMING set. The rest of the packet, through its ``tlast``, is taken and
  dropped, and a framing event is counted when the 256th word is transferred.

Flow control and latency
~~~~~~~~~~~~~~~~~~~~~~~~

``cw_in_tready`` falls when the buffer or a record queue is full, which only
happens under backpressure on ``msg_out``. It also spaces codewords: the
transfers of the last words of two codewords (the parity word, or the 256th
word of a cut packet) are at least 16 cycles apart. Only codewords shorter than
16 words feel this, and they are taken at one per 16 cycles. With
``msg_out_tready`` high, back-to-back codewords of 121 words take a word in
every cycle.

With ``msg_out_tready`` high, the decoder latency is one constant for every W,
error count and mix of lengths. If the parity word of a codeword is transferred
on ``cw_in`` in cycle c, its last information word is offered on ``msg_out``,
with ``tlast`` and the outcome, in cycle

.. code-block:: none

   c + D + 4 = c + 292

Within a codeword that arrives without gaps, every other information word is
offered D + 4 cycles after its own transfer on ``cw_in``, so the last
information word follows the one before it after one idle cycle. A gap inside
a codeword can hold its first words back until the locator is known, but never
the last information word. Backpressure on ``msg_out`` stops the read of the
buffer and Chien search, and each word held by it leaves as soon as it can.

Reset
-----

A reset drops every message and codeword in flight on both sides, clears the
counters, the interrupt status and enables, and starts both directions at the
first word of a packet. While ``rst_n`` is low, and in the cycle it is first
sampled low, every ``tready``, every ``tvalid``, ``pready`` and ``irq`` are
low, so no port takes or offers a transfer. In the first cycle after reset,
``msg_in`` and ``cw_in`` take words and an APB transfer can start.

Registers
---------

Registers are 32 bits wide at word addresses, and address bits 1:0 are
ignored. A transfer completes with no wait state. Byte strobes are honored on
every writable register. Writes to read-only registers have no effect and no
error. An address outside the table answers with PSLVERR and reads zero.

=======  ================  ====  ==========  =================================================
offset   name              type  reset       fields
=======  ================  ====  ==========  =================================================
0x000    ID                RO    0x48564243  identification
0x004    BUILD             RO    0x012008FF  [7:0] largest W (255), [11:8] t (8),
                                             [24:16] buffer delay D (288)
0x008    STATUS            RO    0x0         [0] ENC_ACTIVE, [1] DEC_ACTIVE
0x00C    CONTROL           WO    0x0         [0] CLEAR_COUNTERS, reads 0
0x010    IRQ_STATUS        W1C   0x0         [0] FAIL, [1] FRAMING
0x014    IRQ_ENABLE        RW    0x0         [0] FAIL, [1] FRAMING
0x020    MESSAGES          RO    0x0         codewords sent on ``cw_out``
0x024    CODEWORDS         RO    0x0         codewords sent on ``msg_out``
0x028    CORRECTED         RO    0x0         sum of COUNT over the codewords sent on ``msg_out``
0x02C    FAILED            RO    0x0         codewords sent on ``msg_out`` with FAIL
0x030    FRAMING           RO    0x0         framing events of both directions
=======  ================  ====  ==========  =================================================

A read returns STATUS as it was in the read's setup phase. ENC_ACTIVE reads 1
from the cycle after a message's first ``msg_in`` transfer through the cycle of
its parity word's transfer on ``cw_out``, and while the rest of a cut message
is dropped, through the cycle of its ``tlast`` transfer. DEC_ACTIVE reads 1
from the cycle after a packet's first ``cw_in`` transfer through the cycle of
its codeword's last ``msg_out`` transfer, and while the rest of a cut packet is
dropped, through the cycle of its ``tlast`` transfer. A one-word packet does
not set DEC_ACTIVE. Both read 0 in every other cycle.

MESSAGES counts a codeword when its parity word is transferred on ``cw_out``.
CODEWORDS, CORRECTED and FAILED count when a codeword's ``tlast`` word is
transferred on ``msg_out``. FRAMING counts each framing event at the transfer
named in `Encoder`_ and `Packets`_, and counts two when both directions have
one in the same cycle. The counters saturate at 2^32 − 1. A counter adds a
transfer two cycles after it, so a read whose setup phase is two or more cycles
after the transfer returns it. A write of 1 to CLEAR_COUNTERS clears every
counter in the write's access phase, and a transfer in the cycle before that is
lost.

The interrupt status bits are set by the same events: FAIL by a codeword with
FAIL transferred on ``msg_out``, FRAMING by each framing event. A status bit
is set in the cycle after the transfer that raises it. A write of 1 clears a
status bit in the write's access phase, and an event in that cycle leaves it
set.
``irq`` is high while any status bit is set with its enable. It is registered
with them and changes in the same cycle as they do.
