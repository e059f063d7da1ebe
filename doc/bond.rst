Helvellyn-FEC bonded block
==========================

``hv_fec_bond`` carries an 80 Gb/s-class link on two ``hv_fec_top`` instances,
lane 0 and lane 1, that run in cycle-exact lockstep behind a thin shell. One
descriptor describes a pair of frames, one per lane, with the same tag,
profile, N and S. The information of a pair travels as one 256-bit stream on
each side, lane 0 in the low half, while the coded slots and the LLRs of each
lane have streams of their own, because each lane has its own mapper and
demapper. The instances are unchanged, so every rule of the interface
specification holds for each lane, and this chapter gives only what the shell
adds.

There is one clock (``clk``) and one synchronous, active-low reset
(``rst_n``) for the shell and both instances. The build options and the layout
build apply to both instances alike.

Ports
-----

=================  =====  ==========  ============================================
signal             dir    width       description
=================  =====  ==========  ============================================
clk                in     1           clock, 320 MHz
rst_n              in     1           synchronous reset, active low
paddr              in     14          APB4 address, see `Address windows`_
psel               in     1           APB4 select
penable            in     1           APB4 enable
pwrite             in     1           APB4 write
pwdata             in     32          APB4 write data
pstrb              in     4           APB4 write strobes
pprot              in     3           APB4 protection, ignored
prdata             out    32          APB4 read data
pready             out    1           APB4 ready
pslverr            out    1           APB4 error
irq                out    1           interrupt, level, active high
dec_desc_tvalid    in     1           decoder descriptor of a pair
dec_desc_tready    out    1
dec_desc_tdata     in     64
llr0_tvalid        in     1           LLR slots of lane 0
llr0_tready        out    1
llr0_tdata         in     Z*5         symbol s at bits 5s+4 .. 5s
llr0_tlast         in     1           on slot N - 1
llr1_*             -      -           LLR slots of lane 1, as ``llr0_*``
dec_out_tvalid     out    1           decoded information of a pair
dec_out_tready     in     1
dec_out_tdata      out    256         lane 0 in 127:0, lane 1 in 255:128
dec_out_tlast      out    1           on a pair's last beat
dec_out_tuser      out    96          lane 0 status in 47:0, lane 1 in 95:48
soft_out_tvalid    out    1           soft values of the decoded information
soft_out_tready    in     1
soft_out_tdata     out    1024        lane 0 in 511:0, lane 1 in 1023:512
soft_out_tlast     out    1           on a pair's last beat
enc_desc_tvalid    in     1           encoder descriptor of a pair
enc_desc_tready    out    1
enc_desc_tdata     in     64
enc_in_tvalid      in     1           information to encode
enc_in_tready      out    1
enc_in_tdata       in     256         lane 0 in 127:0, lane 1 in 255:128
enc_in_tlast       in     1           on a pair's last beat
enc_out0_tvalid    out    1           coded slots of lane 0
enc_out0_tready    in     1
enc_out0_tdata     out    Z           symbol s at bit s
enc_out0_tlast     out    1           on slot N - 1
enc_out0_tuser     out    16          the pair's tag, on every slot
enc_out1_*         -      -           coded slots of lane 1, as ``enc_out0_*``
=================  =====  ==========  ============================================

Every stream follows the AXI4-Stream rules of the interface specification.
Descriptors use its 64-bit format. The two instances are ``u_lane0`` and
``u_lane1``, and a testbench may observe their ports and internal ``advance``
signals. Every input pin of an instance has a net of its own, so a testbench
can also force one instance's input alone.

Pairs and beats
---------------

A pair is one descriptor, one LLR packet on each lane and one decoded frame on
each lane. Both frames of a pair have the same B, so they take the same number
of beats, ceil(B/128) or one beat when B = 0. Beat j of a pair on
``dec_out`` holds beat j of lane 0 in bits 127:0 and beat j of lane 1 in bits
255:128. ``soft_out`` carries the matching soft beats, lane 0 in bits 511:0.
Both lanes' tlast fall on the same beat, and ``dec_out_tuser`` holds each
lane's 48-bit frame status on that beat and zero on other beats.

On the encoder side a pair takes one packet of max(ceil(B/128), 1) beats on
``enc_in``. Bits 127:0 of beat j are beat j of lane 0's information and bits
255:128 that of lane 1, and ``enc_in_tlast`` ends both. Each lane emits its N
coded slots on its own ``enc_out`` stream, with the pair's tag in tuser.

For example, a pair with K = 12 (k_slot = 96), N = 64, m_s = 20 and S = 0 has
B = 44 * 96 = 4,224 bits per lane. It takes 33 beats on ``enc_in``, 64 slots on
each ``enc_out`` and each ``llr`` lane, and 33 beats on ``dec_out`` and
``soft_out``, the last with tlast and both statuses.

Lockstep
--------

Both instances see the same value on every input pin in every cycle. A
descriptor, an information beat and a slot pair reach both in the same cycle,
every APB access reaches both in the same cycle, and the output treadys go to
both. Every control decision of ``hv_fec_top`` depends only on these inputs
and on state that reset clears, never on data, so the two instances run cycle
for cycle alike. Tables, commits and the cycle in which they complete, bank
stamps, frame numbers, error frames, stalls and latency are then equal in both,
and a pair's beats are ready on both lanes in the same cycle. The shell needs
no reorder buffer and passes no state between the instances.

The shell compares, in every cycle, the control outputs of the two instances
in eight groups:

=====  ==========  ==============================================
bit    group       signals
=====  ==========  ==============================================
0      DEC_DESC    ``dec_desc_tready``
1      LLR         ``llr_tready``
2      DEC_OUT     ``dec_out_tvalid``, ``dec_out_tlast``
3      SOFT_OUT    ``soft_out_tvalid``, ``soft_out_tlast``
4      ENC_DESC    ``enc_desc_tready``
5      ENC_IN      ``enc_in_tready``
6      ENC_OUT     ``enc_out_tvalid``, ``enc_out_tlast``
7      APB         ``pready``
=====  ==========  ==============================================

The first difference after reset, in cycle c, sets the sticky LOCKSTEP_FAULT
in SHELL_STATUS and source 0 of SHELL_IRQ_STATUS in cycle c + 1. Later
differences set neither again, so source 0 stays clear once software has
cleared it. The first such cycle after reset
is captured in SHELL_FAULT, one bit for each group that differed in it. Only
reset clears LOCKSTEP_FAULT and SHELL_FAULT.

Only an unrecoverable fault in one lane breaks lockstep: an ECC_FATAL, an upset
in control state that ECC does not cover, or a testbench force on one
instance's input. Such a fault need not cause a difference. ECC corrections,
uncorrectable data words, stage gating and soft output change data and flags
only, so they never cause one. After a fault the forks and the join follow lane 0's
handshakes alone, the coded-output FIFOs still wait for room in both, and the
outputs are undefined until reset, as after ECC_FATAL. APB keeps working, and
no transfer waits for lane 1. A transfer that needs lane 1's answer and has not
had it by the time lane 0 answers ends with PSLVERR, as described in
`Address windows`_.

Descriptor and information streams
----------------------------------

``dec_desc`` and ``enc_desc`` are forked to both instances. A descriptor is
transferred to both in the cycle in which both are ready, and on ``dec_desc``
only when both lanes' length FIFOs also have room. The shell keeps the N of
every decoder descriptor in a length FIFO of 16 entries per lane for the lane
framers. Each instance takes at most 11 decoder descriptors ahead of their
data, so the length FIFOs never hold back a descriptor that the instances
would take.

``enc_in`` is forked the same way. A beat is transferred to both instances in
the cycle in which both are ready, lane 0 receiving bits 127:0 and lane 1 bits
255:128, and ``enc_in_tlast`` goes to both.

After LOCKSTEP_FAULT each fork transfers whenever lane 0 is ready.

LLR lanes
---------

Each lane has a deskew FIFO, a framer and a share of the join. Its tready is
high while its deskew FIFO has room and never depends on the other lane. The
framer takes the pair's N from the lane's length FIFO, so the lane's slots wait
in the deskew FIFO until the descriptor has been taken. The framer then
delivers exactly N slots, the last with tlast, by applying the single
instance's rules to its own lane:

====================================  ==================================================
lane input                            framer output
====================================  ==================================================
N slots, tlast on slot N - 1          the N slots as they came
tlast on slot x < N - 1 (early)       slots 0 to x, then N - 1 - x zero slots, tlast on
                                      the last. The lane's flag is TLAST_EARLY.
no tlast on slot N - 1 (missing)      slots 0 to N - 1 with tlast on slot N - 1. The
                                      lane's later slots are dropped up to and including
                                      its next tlast. The lane's flag is TLAST_MISSING.
any, with N outside 32 to 4,096       the lane's slots are dropped up to and including
                                      its next tlast, and one zero slot with tlast is
                                      delivered. No flag.
====================================  ==================================================

A zero slot holds zero LLRs. The instances discard the single slot of an N out
of range, as they discard the packet of any invalid descriptor, and emit the
one-beat error frame with DESC_INVALID. A descriptor with a disabled profile
and N in range is framed like a valid one.

The join passes a slot pair, lane 0's slot to ``u_lane0`` and lane 1's to
``u_lane1``, in a cycle in which both framers hold a slot and both instances
are ready. Both framers deliver tlast on slot N - 1 of the same pair, so the
instances always see equal packets, whatever the lanes did. One lane's framing
error never costs the other lane a frame, and every pair after the lane's next
tlast is exact on both lanes. A lane whose tlast never comes drops its later
slots as the tail of the missing one, as the single instance does.

A lane that runs ahead of the other, or a gap on one lane alone, fills the
deskew FIFO of the lane ahead. With both instances ready, a lane is never held
back while it is at most 64 slots ahead of the other, counting slots accepted
on ``llr0`` and ``llr1``. Its tready is low only while its deskew FIFO is full.
With the other lane delivering a slot in every cycle, that happens when it is
65 slots ahead, and only until it is 64 ahead again. While the other lane has
no slot in the shell, the lane ahead takes up to 67 slots before its tready
falls, 66 in the deskew FIFO and one in the framer's output register. The
deskew FIFO holds 66 slots, the 64 of skew and two that cover the slot in
flight and the registered room.

The two LLR lanes must be driven as separate streams, so a source offers a
lane's slots whatever the other lane's tready is. While a lane's framer pads
an early packet it takes nothing from that lane, whose deskew FIFO then fills
with the next packet and drops its tready, and the pair goes on only with the
other lane's slots. A source that held one lane back until the other was ready
would stop both instances inside the frame.

Each lane's framing flags wait in a flag FIFO of 64 pairs. They are written
into that lane's half of ``dec_out_tuser`` (TLAST_EARLY is bit 18, TLAST_MISSING
bit 19) on the pair's last beat, unless the lane's frame is the error frame of
an invalid descriptor (DESC_INVALID, bit 17, set). In that beat they also set
the lane's interrupt sources in SHELL_IRQ_STATUS and, with the statistics
option, add one to the lane's counters. A flag that is dropped with an error
frame is neither counted nor raised. The error frame of an invalid descriptor
can leave on ``dec_out`` before a lane has delivered that pair's slots, and the
pair's flags are then discarded when they arrive. The instances see no framing error, so
their own TLAST_EARLY, TLAST_MISSING, DEC_EARLY and DEC_MISSING stay zero.

A framer starts a pair only while its flag FIFO has room for the pair's
flags, and it waits before the pair's first slot while the FIFO holds 64
pairs, which only a long run of short or error frames in flight reaches.
Nothing else pushes into that FIFO, so the flags always fit when the last slot
comes. A wait at the last slot would stop the instances inside that frame,
and the frames ahead of it, whose last beats pop the FIFOs, would then never
leave.

Output streams
--------------

``dec_out`` and ``soft_out`` are joined by wiring. Their tvalid and tlast
come from lane 0 and their treadys go to both instances.

Each lane's coded slots pass through an output FIFO of its own before
``enc_out0`` or ``enc_out1``. Both instances see ``enc_out_tready`` high only
while both FIFOs have room. Paired frames have equal slot counts, so the two
mappers take slots at the same average rate and only the timing of their
stalls differs. With the encoders running back to back, one mapper can hold its
tready low for up to 64 cycles while the other mapper's tvalid stays high in
every cycle. A stall of 65 cycles or more fills that FIFO, stops both encoders
and reaches the other mapper. The 64 cycles hold from FIFOs that are being
drained as fast as they fill. A stall leaves its lane's FIFO holding the slots
it took, and the slack comes back only as the encoders pause. Each FIFO holds 66 slots for the same reasons as
the deskew FIFO.

Address windows
---------------

``paddr[13:12]`` selects a window and ``paddr[11:0]`` is the offset within it.
Every access to an instance window reaches both instances in the same cycle,
so that a commit, a table read and every register side effect happen in both
alike. A write that one lane must not take reaches that lane as a read of the
same address.

=======  ==========  ===========================================================
base     window      behavior
=======  ==========  ===========================================================
0x0000   broadcast   A write is taken by both instances. pslverr is the OR of
                     the instances' for a read or a write. A read returns lane
                     0's value, except STATUS (0x00C) and IRQ_STATUS (0x010),
                     which return the OR of both lanes. A write to ECC_INJECT
                     (0x06C) returns PSLVERR and has
                     no effect, and both instances see a read, so that an
                     injection always names its lane.
0x1000   lane 0      A read returns lane 0's value and pslverr. A write to
                     ECC_INJECT or IRQ_STATUS is taken by lane 0 alone, lane 1
                     sees a read, and pslverr is lane 0's. Any other write
                     returns PSLVERR and has no effect, both instances seeing a
                     read.
0x2000   lane 1      the same for lane 1
0x3000   shell       the shell registers below. The instances see no access.
=======  ==========  ===========================================================

Registers are decoded on ``paddr[11:2]``. An instance-window transfer completes
when lane 0 answers, with the wait states of the instance (none for registers
and table writes, one for table reads), so lane 1 never holds up the port. A
shell register transfer completes with no wait state. A transfer that returns
PSLVERR returns zero read data.

For example, to inject a single flip into lane 1, software writes 0x0005_0A01
to 0x206C. Lane 1 takes the injection and lane 0 sees a read of ECC_INJECT.
Lane 1's ECC_CORRECTED, read at 0x2060, then counts the correction, while a
read at 0x0060 returns lane 0's count.

Every transfer of the broadcast window and of lane 1's window needs lane 1's
answer, because lane 1 takes its write or lane 1's response is part of the
result. Lane 1 answers a transfer with its pready high in the transfer's access
phase, and its read data and pslverr are used only from that answer. If lane 1
answers in an earlier cycle than lane 0, the bridge keeps the answer and
deselects lane 1 for the rest of the transfer, in every instance window, so
that lane 1 never sees an access twice. If lane 1 has not answered by the cycle
in which the transfer completes, the transfer ends with PSLVERR and zero read
data, and an answer that lane 1 gives later is dropped. A transfer of lane 0's
window does not need lane 1, which sees a read whose answer is dropped, and it
completes as if lane 1 were not there.

=======================  ========================================================
lane 1 answers           broadcast or lane 1 window transfer
=======================  ========================================================
with lane 0              as in the window table
before lane 0            as in the window table, with lane 1's kept answer
after lane 0, or never   PSLVERR, zero read data
=======================  ========================================================

Before a fault both lanes answer in the same cycle, so these cases change
nothing that software sees. After a fault a broadcast write that ends with
PSLVERR for want of lane 1's answer has still been taken by lane 0, and a
CLEAR_COUNTERS in it still clears the shell counters.

Shell registers
---------------

Offsets are from 0x3000. Byte strobes are honored on SHELL_IRQ_STATUS and
SHELL_IRQ_ENABLE. Writes to read-only registers have no effect and no error.
Any other offset in the shell window is unmapped and returns PSLVERR with no
effect. The four counters are present only with the statistics option, and
their offsets are unmapped without it.

=======  ===================  ====  ======  ===========================================
offset   name                 type  reset   fields
=======  ===================  ====  ======  ===========================================
0x000    SHELL_STATUS         RO    0x0     [0] LOCKSTEP_FAULT, [1] LANE0_IRQ (lane 0's
                                            ``irq``), [2] LANE1_IRQ (lane 1's ``irq``)
0x004    SHELL_FAULT          RO    0x0     [7:0] groups that differed in the first
                                            cycle of difference, see `Lockstep`_
0x008    SHELL_IRQ_STATUS     W1C   0x0     shell interrupt sources, see below
0x00C    SHELL_IRQ_ENABLE     RW    0x1F    one enable per source
0x010    LANE0_EARLY          RO    0x0     lane 0 framing flags TLAST_EARLY written
0x014    LANE0_MISSING        RO    0x0     lane 0 framing flags TLAST_MISSING written
0x018    LANE1_EARLY          RO    0x0     lane 1 framing flags TLAST_EARLY written
0x01C    LANE1_MISSING        RO    0x0     lane 1 framing flags TLAST_MISSING written
=======  ===================  ====  ======  ===========================================

===  ==============  ================================================
bit  source          set when
===  ==============  ================================================
0    LOCKSTEP        LOCKSTEP_FAULT rises
1    LANE0_EARLY     TLAST_EARLY is written into lane 0's status
2    LANE0_MISSING   TLAST_MISSING is written into lane 0's status
3    LANE1_EARLY     TLAST_EARLY is written into lane 1's status
4    LANE1_MISSING   TLAST_MISSING is written into lane 1's status
===  ==============  ================================================

Writing 1 to a SHELL_IRQ_STATUS bit clears it, unless its source fires in the
same cycle, in which case it stays set. The counters are 32 bits and saturate
at 0xFFFFFFFF. They are cleared by reset and by a broadcast write of CTRL with
CLEAR_COUNTERS set, in the cycle in which the instances clear theirs, and an
event in that cycle is not counted.

``irq`` is high while either instance's ``irq`` is high or any bit is set in
both SHELL_IRQ_STATUS and SHELL_IRQ_ENABLE. A handler reads STATUS and
IRQ_STATUS through the broadcast window, which ORs the lanes, or SHELL_STATUS,
whose LANE0_IRQ and LANE1_IRQ name the lane, and then reads that lane's window.
For example, when lane 1 alone decodes an uncorrectable frame, a broadcast read
of IRQ_STATUS shows DEC_UNCORRECTABLE (bit 5), SHELL_STATUS shows LANE1_IRQ,
and a write of 0x20 to 0x2010 clears the source in lane 1.

Errors
------

=======================================  ==================================================
case                                     behavior
=======================================  ==================================================
lane tlast early or missing              framed as in `LLR lanes`_, flag in the lane's
                                         status, shell counter and interrupt
decoder descriptor with N outside        each lane's slots dropped up to its tlast, one
32 to 4,096                              zero slot delivered, error frame on both lanes
other invalid decoder descriptor         both lanes framed to N, error frame on both
                                         lanes, framing flags dropped
lanes out of lockstep                    LOCKSTEP_FAULT, SHELL_FAULT, interrupt source 0,
                                         outputs undefined until reset
refused lane-window write, broadcast     PSLVERR, no effect, read data zero
ECC_INJECT write, unmapped shell offset
broadcast or lane 1 window transfer      PSLVERR, read data zero, a broadcast write still
without lane 1's answer                  taken by lane 0
=======================================  ==================================================

Every error of an instance (invalid descriptors, commits, ECC) is handled by
both instances alike and reported in both lanes' registers, except an ECC event,
which is reported by the lane in which it happens.

Reset
-----

While ``rst_n`` is low, and in the cycle in which it is first sampled low,
every tready and tvalid output of the block is low, ``pready`` and ``irq`` are
low, and no port accepts a transfer. The tlast outputs are low whenever their
tvalid is low. Reset drops every pair in flight, empties the deskew, length,
flag and output FIFOs, and clears LOCKSTEP_FAULT, SHELL_FAULT, the shell
counters and interrupt status, besides everything that it clears in the
instances. From the first cycle in which ``rst_n`` is high the block may accept
transfers on every port. Partial frames on ``dec_out`` and ``soft_out`` are
dropped as in the single instance, and the first beat after reset on either is
the first beat of a pair whose descriptor was accepted after reset.

Latency and throughput
----------------------

A slot accepted on an empty lane is offered to the instances two cycles later
(SHELL_LLR_LATENCY). The latency of a pair is the number of cycles from the
cycle in which its slot N - 1 is accepted on the later of the two lanes to the
first cycle in which its tlast beat is valid on ``dec_out``. With both lanes
continuous within the pair, the later lane's deskew FIFO empty ahead of that
slot, no framing error and both outputs ready it is

.. code-block:: text

   L_bond = L + SHELL_LLR_LATENCY = 976 + 2 = 978 cycles    (layout build: 594)

where L is the decoder latency of the interface specification, with its
exceptions. Input utilization counts the cycles in which the join passes a slot
pair, 288 LLRs at full size. With descriptors queued ahead, back-to-back pairs
of 256 slots, a random profile per pair, both outputs always ready and no lane
skew, it is at least 98%.

The pair carries 2 * 320 MHz * 144 = 92.16 Gb/s coded. Its information rate is

.. code-block:: text

   R = 2 * 320 MHz * k_slot * (N - m_s - S / k_slot) / N * U

with U the input utilization. At rate 7/8 (k_slot = 126) with N = 4,096, no
shortening and U = 1 it is 80.13 Gb/s at m_s = 26 and 79.40 Gb/s at m_s = 63.
With the 256-slot frames of the utilization target it is at most 71.0 Gb/s.
The block is therefore an 80 Gb/s-class block at 320 MHz, not an 80 Gb/s one.

Build parameters
----------------

``hv_fec_bond`` has the five option parameters of ``hv_fec_top`` (ENCODER_EN,
STATS_EN, SHORTENING_EN, SOFT_EN, ECC_EN) and passes them to both instances.
Without the encoder, ``enc_desc_tready``, ``enc_in_tready`` and both
``enc_out*_tvalid`` stay low and the ``enc_out*`` data, tlast and tuser stay
zero. Without the statistics option the shell counters are unmapped. Without
the soft output ``soft_out`` stays zero. The layout build (``+define+HV_LAYOUT``)
has Z = 48 on every lane.
