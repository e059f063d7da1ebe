Helvellyn-FEC architecture
==========================

Helvellyn-FEC is the inner FEC of a D-band backhaul modem. It encodes and
decodes a spatially coupled LDPC convolutional code at one slot of 144 symbols
per cycle, 46.08 Gb/s coded at 320 MHz. The decoder is the pipeline decoder of
"LDPC convolutional codes from permutation polynomials" (section IV-B): twelve
identical stages, each holding a window of slots and running one layered
min-sum iteration over it. Frames are terminated and decoded on their own, so
frames of different profiles follow each other through the stages with no
flush. This page explains how the block is built. What is visible at the
ports, and the exact arithmetic, are in the interface specification.

Block diagram
-------------

.. code-block:: text

   APB4 ──► hv_regs ◄──────── counter events ─────────────────────────────┐
              │  two table banks, commit, compiled profiles              │
              │ table ports, bank stamps                                 │
   enc_desc ─►├──────────────┐                                           │
   enc_in ───►│          hv_encoder ─────────────────────────────► enc_out
              │                                                          │
   dec_desc ─►hv_frame_sched ── advance, tags, frame records             │
              │        ▲ credit                                          │
   llr_in ───►hv_llr_ingress ─► hv_stage x 12 ─► hv_syndrome ─► hv_egress ─► dec_out, soft_out
                 │  channel hard decisions ───────────▲
                 └─────────────────────────────────────┘

Every unit boundary is a SystemVerilog interface with modports
(``rtl/hv_*_if.sv``), and every unit shares the formats of ``rtl/hv_pkg.sv``.
The top level ``hv_fec_top`` has flat ports only.

Code format in short
--------------------

A profile with check degree K splits a slot into K columns of delta = 144/K
lanes. In a regular profile each column has one edge into each of three check
rows, with its own rotation and its own delay per row. Sharing one delay among the columns of a
lane group would have been cheaper in the window, but it caps the distance of
the K = 24 code at 8 (one group's 24 symbols in one slot then meet only 18
checks), so every column has three delays. Parity column i is the last column
of lane group 3 + i, and its row-i delay is 0, so the encoder computes each
parity column from known symbols without solving equations.

The commit rules (spacing of 12 between a column's delays, three different
residues modulo 4, and only 0 in residue 0) exist for the decoder's window
banks and its eight-advance read-to-write-back loop, as explained below.

An irregular profile leaves entries out by writing 31 into their rotation
fields. No rotation reaches 31, because delta is at most 24, so the table keeps
its 32 words and the marker travels in the frame record with the rest of the
profile. An absent entry keeps its delay, and the spacing and banking rules
still apply to it. Every unit therefore makes exactly the memory accesses of a
regular profile and only masks the absent entry's contribution, which is why
irregular and regular frames of different memories follow each other with no
flush. The parity entry of each row must be present (rule 5), every column
keeps two entries (rule 6) and every row two columns (rule 7).

Decoder pipeline and advance
----------------------------

The decoder from ingress to egress is one lockstep pipeline. One signal,
advance, moves every stage forward by one slot. ``hv_frame_sched`` computes it
one cycle ahead from registered state only (the ingress buffer, its own frame
state and the egress credit), and every unit registers its own copy, so the
copies are equal and the fan-out is spread over many flops. Every pipeline
register and RAM access in the chain is qualified by the local copy.

Inside a frame the chain advances only with an LLR slot or a pad slot, because
the window taps count slots. Between frames it always advances, with the next
frame's first slot if one is waiting and its record is ready, or with an empty
slot otherwise. That way a finished frame always drains out, even while the
next descriptor is late or an invalid frame's slots are being discarded. An
invalid descriptor's error frame rides in an empty slot as a marker, so it
leaves in order without a side path.

The egress grants credit while both of its output FIFOs can take every beat
that can still arrive, so a stalled framer stops the chain cleanly in any
position.
Decoding depends only on the sequence of slots, never on timing.

Frame records and tags
----------------------

``hv_frame_sched`` prepares each descriptor before launch: it looks the profile
up in the bank stamped on the descriptor, validates it, and computes D, B and
the first forced information position with a restoring division. The finished
frame record is a copy, so a commit never affects frames already prepared. The
record rides with the frame's first slot through every stage to the syndrome
unit and the egress. Every slot carries a small tag (frame slot or empty,
first, last, slot index, error marker and the tlast flags).

Stage
-----

A stage advances one slot at a time. When slot x of a frame enters, the stage
writes it into its window and processes check slot x of that frame. For each
row j and column k it reads the column's lanes at slot x - e(j, k), rotates
them into check order, forms v2c from the posterior and the previous stage's
check-to-variable message, runs offset min-sum per check, and writes back the
updated posterior eight advances after the read. A tap that falls before the
frame's first slot reads as zero with full confidence and is not written back.
The slot at age WINDOW leaves for the next stage, together with the stage's
check record of check slot x, which the next stage needs when it processes the
same check.

Posteriors are kept in natural order in the window. Every tap therefore
rotates after its read and rotates back before its write-back. This costs a
second rotator per row, and in exchange no slot ever carries the rotation of
its last tap, which near a frame's end would depend on which taps ran.

Three rows of one check slot never touch the same variable, because a column's
three delays differ, and the spacing rule puts two touches of a variable at
least 12 slots apart while the loop from read to write-back takes 8 advances.
So every read sees the previous update, and the stage equals a sequential
decoder that runs check slots 0 to N - 1 in order.

An absent entry of an irregular profile changes the arithmetic only, never the
window's accesses. Each check slot carries an in-use mask per row and column,
the frame mask with the absent entries cleared. The present entries of a frame
are decoded once, as its record enters the stage. An edge out of use sends the
neutral v2c message (sign 0, magnitude 31), and the old and new
check-to-variable values of its lanes get magnitude 0, so the update returns
the posterior that was read. The tap still reads and writes back its words, and
the absent column's lanes go back unchanged. Both rotators of a row see the
same rotation field, so the marker 31 moves the column's lanes out and back to
their own places. The mask joins the position compare of the record expansion,
which keeps it off the path from the check nodes' degree select to the update.

A frame's profile record arrives with its first slot. The stage keeps at most
four records. The entering slot's frame always uses the newest, the record is
copied out with the frame's first slot when that slot leaves, and the entry is
freed once that has happened and the frame's last write-back is done. A record
thus lives max(N + 8, W) advances, and four entries are enough for frames of
32 slots or more.

Units of the stage
~~~~~~~~~~~~~~~~~~

``hv_stage`` holds the step pipeline of slot control, the rows' registers and
the exit, and instantiates these units.

======================  =========================================================
Unit                    Contents
======================  =========================================================
``hv_record_queue``     the frame records and their gating marks
``hv_window_mem``       the posterior window, with ``hv_window_taps`` for the
                        bank addresses of the read and write taps
``hv_shift_net``        the rotation of one row into check order and back,
                        two per row
``hv_check_expand``     the old check-to-variable messages of one row
``hv_vn_update``        the v2c messages and the posterior update of one row
``hv_cn_array``         the check nodes of one row
``hv_forced_mask``      the forced positions of the tap slots
``hv_settle``           the verdict on each processed frame
``hv_record_store``     the check records and control fields until the slot
                        exits, with their codewords under ECC
``hv_stage_ecc``        the injection latch, the ECC event of each advance and
                        the flags of the leaving slot
======================  =========================================================

The record store and ``hv_stage_ecc`` meet through two interfaces, because the
stage only passes their signals on. ``hv_inject_if`` carries the latched
injection to the window and the record store and brings back when each took
and wrote it. ``hv_record_found_if`` carries what the record and control reads
found, both the flags of the leaving slot and the counted reads of the report
cycle. The window keeps its flat ports, and the stage wires them to the
injection interface. Splitting these two units out of the stage left its
netlist as it was but for register names. ``make synth-hv_stage`` gives the
same 747,002 cells, 128,171.2 um2 and +161 ps before and after, and
``make equiv-earlier-hv_stage`` proves the two netlists equal.

Window memory
-------------

The window holds W = 76 slots of 8-bit posteriors (44 in the layout build).
It is split by slot address modulo 4 into four banks, and each bank by lane
into parts whose lanes belong to one column for every K (boundaries at lanes
0, 6, 8, 12, 16, 18 and 24 of each lane group). Every part of every residue is
its own 1R1W memory with its own address.

At advance g the tap of row j and column k reads slot g - e in residue
(g - e) mod 4, the exit reads slot g - W in residue g mod 4, and each write-back
lands eight advances after its read, in the residue of its slot. The entering
slot is written exactly once, eight advances after it enters, through the
delay-0 pipeline: updated if its column has a delay-0 tap, unchanged if not.
A column's three delays fall in three different residues, and only delay 0 may
be in residue 0, which the exit read and the entry write use. So every part
does at most one read and one write per advance. All reads of one advance
belong to the entering slot's profile and all writes to the profile of the
slot eight advances earlier, so this also holds across a profile change.

The exit read of a slot at age W = 76 comes after its last write-back, which
is at most 63 + 8 advances after entry.

Window memory ECC
-----------------

With ``ECC_EN`` set, which is the default, a stage keeps its window banks, its
check records and the control fields of each slot as extended Hamming
codewords. Every word is encoded on its way into the write register of its
memory and decoded on its way into a read register, so the data path, the bank
accesses, the eight-advance loop and STAGE_LATENCY stay as they are. With
``ECC_EN`` clear the stage synthesizes to the same cell count, area and slack as
before.

=========  ==========================  ======  ======  ================================
memory     word                        data    stored  built as (full build)
=========  ==========================  ======  ======  ================================
window     one part of one slot        16-48   22-55   144 flop banks of 19 words
record     57 bits of a check record   57      64      28 macros of 128 x 64
control    tag, marker, marker tag     37      44      76 x 44 flops
           and the slot's ECC flags
=========  ==========================  ======  ======  ================================

Each window bank is an ``hv_ram_1r1w_secded``, a flop RAM with the decoder
between its row select and its read register. The check bits are formed after
the write-source select, so the write register holds the codeword, and the
corrected data and its two flags are registered together at the read step, as
the plain data was.

The check record of 1,584 bits is cut into 28 codewords, the last padded with
zeros. Each is stored as 64 bits and so fills exactly one column of the
128 x 64 register file that the RAM wrapper picks, which the record store
checks when it is elaborated. That is 28 macros per stage instead of 26 (16 of
64 x 64 instead of 15 in the layout build). The control fields moved out of that memory
into a flop memory of their own, because with them the record would need a
29th macro. Both memories are encoded at STEP_CHECK and written one advance
later. They are read one advance earlier than before, with the exit slot's
address at step 0, and the corrected words are registered so that they are
ready at STEP_READ.

A tap's read flags belong to the check slot x that is processed. They are ORed
into x's flags in the step pipeline, next to the flags x brought from the
stages before it, and stored in x's control word. When a slot leaves,
``out_ecc`` is its stored flags ORed with what its own exit reads found. A read
counts when a tap inside the frame with a nonzero delay made it, or when the
exit made it after the stage has taken WINDOW slots since reset (the record
read only while ``record_has_reader`` is high). We take this from the tap
claims, which travel to the read step next to the data, and from the fill
count, never from the word, so memories that start unknown after reset raise
nothing. Exit reads of empty slots count too, so an empty slot enters an ECC
stage as zeros and takes a marker tag only from a record. Otherwise the junk
it carries, unknown in a four-state simulation, would give unknown flags.

The event of an advance is formed from the read registers in the cycle after
it. The window finds the first uncorrectable bank of each part in that cycle
and the first part in the next, where ``hv_stage_ecc`` adds the control and
record reads with their priority and registers ``ecc_event``, three cycles after
the advance.

An injection is latched on ``inject_arm``. The window looks for the first write
of the chosen bank that holds a frame slot when it selects its write sources,
and flips the stored bits two advances later as the word is written. The record
and control memories take the next check record of a valid slot and flip bits
in their write register. The injection stays latched until that write is done,
so its flip mask cannot change under it, and ``inject_applied`` then pulses
once. For example, an injection into window bank 10 (part 2, residue 2) is
taken by the entry write of the first frame slot with a window address of 2
modulo 4, and the first tap of that part's column to read the slot corrects
the word and writes it back clean.

ECC raises a stage's memory from 210.6 to 245.3 kbit: the window from 87.6 to
105.8 kbit, the record from 123.0 kbit in 26 macros to 136.2 kbit in 28, and
3.3 kbit of control flops. At full size ``make synth-hv_stage`` gives 728,569
cells and 125,801 um2 with ECC, against 679,372 cells and 104,708 um2 without
(``make synth-no_ecc``, the same figures as the stage before ECC), and the
stage still meets 3.125 ns with 208 ps to spare, on the advance's fan-out into
the window banks' write enables. Of the 21,093 um2 that ECC adds, 8,141 um2
are flops, most of them the 18,240 check bits of the window banks, and 550 um2
the two extra macros. The rest is the wider row selects of the banks, 173
encoders and 173 decoders, and the flip logic. The top with its stages apart
grows by 232 um2 (``make synth`` against ``make synth-no_ecc``), for the ECC
registers and the wiring of the flags.

Registers and frame flags
~~~~~~~~~~~~~~~~~~~~~~~~~

The ECC registers sit in ``hv_ecc_regs``, a unit inside ``hv_regs``, and talk
to the stages through ``hv_ecc_if``. Each stage drives one event per advance
(corrected, uncorrectable, fatal, and the place of the uncorrectable word it
picked). The register file drives the armed injection. The chain only wires
this up: every stage sees the injection's fields, only the stage named by STAGE
sees the arm pulse, and the stages' applied pulses are ORed into one. The last
stage is told that its record data has no reader.

We register the twelve event pulses as they arrive, and in the next cycle each
counter adds the number of stages that reported, so a counter can step by up
to 12 at once. The capture takes the lowest reporting stage in the same cycle,
and the interrupt sources are set from the registered pulses. The registers
thus add two cycles to the stage's own delay and leave the stage six of the
eight cycles that the specification allows. A counter clear also drops the
pulses registered in the cycle of the clear, so an event in that cycle is not
counted, as for the other counters. A capture clear keeps them, so such an
event is captured.

A write to ECC_INJECT is checked in the APB setup phase, on the write data
merged with the stored fields under the byte strobes. The fields change only
on an accepted write, so the word checked there is the one written in the
access phase, and a refused write returns PSLVERR with no effect. An accepted
write with ARM set sends one arm pulse, and the fields then stay on the
interface until a stage reports the injection applied.

The frame flags travel with the slots. The chain input carries zero flags,
and each stage adds what its reads of the slot's words found. The syndrome
unit ORs the flags of a frame's slots beside the syndrome weight, restarting
on the first slot and skipping empty slots, and the egress copies the result
into status bits 20 and 21 of the last beat. An error frame has no slots of its
own, so both bits stay clear. Without the option ``hv_ecc_regs`` is not built,
the four registers read zero, and the three interrupt enables are held at
zero.

Stage gating
------------

Many frames are codewords well before the last stage. With GATE set in its
profile a frame that one stage finds settled is skipped by the stages that
have not started it yet, and those stages then hold their datapath registers
instead of repeating work that cannot change the result. How much that saves
depends on the frame length and the channel. A frame of 256 slots must settle
by stage 7 to be skipped at all, and for the 5/6 profile at its FER 1e-2 point
(3.26 dB) frames settle mostly in stages 6 to 10: the model measured 11.69
stages run per frame there and 9.86 at 3.50 dB (``make gating-figures``), and
the full-size switching run counted 0.85% fewer toggled datapath register bits
at 3.26 dB (``make test-tb_gate_switching``). Short frames save far more, up
to eleven stages for a frame of 32 slots settled in stage 0.

Settling
~~~~~~~~

``hv_settle`` in every stage judges each processed check slot from signals the
rows already have. The sign of each rotated posterior (the value the update
read) is delayed four advances to the update step and compared there with the
sign of the updated posterior, and the updated signs also feed one parity per
check. The forced mask is in natural order, so a one-bit copy of the rotator
turns it into check order with the rotations of the restore step. The lanes
that count (present, inside the frame, not forced) are registered one advance
after the update, and the next advance reduces them to one failed bit per slot
and ORs it into the frame's verdict, which restarts at the first slot. When the
last slot of a processed frame passes, the stage drives its mark channel for
one advance with the frame's number, nine advances after that slot entered.
None of this is on the eight-advance loop, and a stage judges every frame
whatever its GATE.

Marks
~~~~~

``hv_frame_sched`` numbers every frame that carries a record into the chain
with a 6-bit count. An error marker takes one slot and no number, so any
number of invalid descriptors between two frames leaves their numbers one
apart. At most 31 frames of 32 slots fit in the chain, so a number is never
shared by two frames in flight.

``hv_stage_chain`` gives stages 0 to 10 a channel each, registered once per
advance, so a mark reaches the record places V = 11 advances after the frame's
last slot entered the settling stage. A shared channel would have delayed one
of two marks raised in the same advance, which happens whenever back-to-back
frames of N = L finish together. Stage t compares the channels of stages 0 to
t with the number of every held record in its queue and of the record
arriving from stage t - 1, and a match sets the record's marked bit. The copy
that leaves with a frame's first slot carries the mark, including one that
arrives in the advance it leaves, so the record is marked in every place it
can be (the settling stage's own queue, a later stage's queue, or between two
stages).

Skipping
~~~~~~~~

A stage decides when a frame's record is pushed: it skips the frame if GATE is
set and the record came in marked or is marked in that advance. The decision
holds for all the frame's slots and travels in the step pipeline as one bit.
A skipped check slot has every tap outside the frame, so the window reads and
writes nothing for it except the slot's own word, which it writes once, eight
advances after entry, from the entry line. That is the same write a column
without a delay-0 tap gets today, so the banking rule holds across every
boundary between processed and skipped frames. The slot leaves at age W
unchanged, and its record codewords are written as zeros.

The rows' input registers (rotated posteriors and old check-to-variable
messages) load only for a processed slot. Their enable is a register of its
own, set one cycle ahead from the skip bit that will be in the read step, so
the advance's fan-out does not grow. With these held, the v2c, check node and
update registers reload the values they hold and do not toggle, and the
rotator's input is forced to zero. A skipping stage increments the record's
skipped count, which reaches the syndrome unit with the frame. A stage that
started a frame before its mark arrived finishes it, so the rule in the
specification is exact in advances and does not depend on stalls.

At full size ``make synth-hv_stage`` gives 747,002 cells and 128,171 um2 per
stage, against 728,569 cells and 125,801 um2 before gating. The settle
detector, the mark compares and the hold enables thus cost 2,370 um2 (1.9%),
and the stage meets 3.125 ns with 161 ps to spare, on the advance's fan-out
into the window banks as before. The mark channels add 78 flops to the top
(eleven channels of 7 bits and an advance copy),
which ``make synth`` times with more than 2.4 ns to spare.

The syndrome unit gives every symbol of a frame with a nonzero skipped count
the largest reliability, so its soft values are +7 or -7. It raises them one
step after entry, because the record select on entry already drives the shift
of every symbol. The egress puts
12 minus the skipped count into status bits 47:44 and passes the count to the
STAGES_SKIPPED counter.

Syndrome and egress
-------------------

``hv_syndrome`` takes each slot as it leaves the last stage. It keeps the hard
decisions of the running frame in banks split by slot residue and lane part,
as in the window, rotates the taps of each check slot into check order and adds
the unsatisfied checks to the weight of the frame. An absent entry keeps its
delay, so its tap still reads its bank, and then reads as zero like a tap
before the frame. The presence of every entry is registered with the frame
record, so the mask is one gate in front of the tap-code register and stays
off the read path. With the soft output it
also forms the reliability min(\|P\| >> SHIFT, 7) of every symbol from its
posterior and the SHIFT of the frame record, and delays it with the hard
decision. The sign is not carried, because the hard decision is the sign.
Without the soft output the reliability is zero and takes no registers.

``hv_egress`` picks the information bits of each slot in frame order, drops
the tail and the shortened bits, and packs the rest into 128-bit beats in a
gearbox. With the soft output every gearbox element is four bits wide, the hard
decision and its reliability, so the soft values take exactly the path of the
hard bits. The shifters are four times as wide, and the five pipeline steps and
EGRESS_LATENCY stay as they were. Each finished beat is split into a hard beat
and a soft beat of 4-bit values (q = -m for a hard one, m otherwise). The two
are written into two output FIFOs of 16 beats in the same cycle, and
``dec_out`` and ``soft_out`` each read their own. The credit to the scheduler
follows the fuller FIFO with a reserve of two beats, so neither can overflow.
When one stream is held, the decoder stops once that stream's FIFO holds more
than 14 beats, while the other stream goes on until its FIFO is empty.

The soft FIFO holds 16 entries of 513 bits. That is more than the RAM
wrapper builds from flops, so a single ``hv_fifo`` would be made of
register-file macros, and the released floorplan only routed those clean when
they were placed in columns at the core's edges. We therefore build the soft
FIFO from three ``hv_fifo`` slices of 171 bits, pushed and popped together,
and each slice stays in flops.

Measured at full size with ``make synth-soft_fifo``, the FIFO takes twelve
``fakeregfile_32x46`` macros, 5,277 cells and 1,807 um2 as one ``hv_fifo``, and
29,619 cells and 4,348 um2 as three flop slices. The flops cost 2,541 um2 more,
which is 0.2% of the decoder at full size (about 1.30 mm2).

Memories
--------

=========================  =========  ============================================
memory                     per        organization
=========================  =========  ============================================
window                     stage      4 residues x 36 parts, 19 slots deep, 87.6 kbit, or
                                      105.8 kbit as SECDED codewords
check records              stage      1R1W, one record of 1,584 bits per slot, W deep, with the
                                      slot's control fields in 26 macros, or with ECC 28
                                      codewords of 64 bits in 28 macros and the control
                                      fields in a flop memory of W x 44 bits
channel hard decisions     decoder    1R1W delay line beside the chain, 144 bits wide
tables                     hv_regs    two banks of eight 32-word profiles
compiled profiles          hv_regs    flops, read by the two table ports
encoder history            encoder    last 63 slots of the frame being encoded
output FIFOs               egress     flops, 16 beats of 177 bits and, with the soft output, 16 of 513
=========================  =========  ============================================

All memories sit behind ``hv_ram_1r1w``, which builds arrays of more than
4,096 bits from the PDK's 1R1W register-file macros and smaller ones from
flops.

The requirements ask for the window as banked SRAM. It is banked that way, but
each bank holds only 19 words of 16 to 48 bits (304 to 912 bits), so the
wrapper builds it from flops. We measured one bank both ways at full size with
``make synth-window_bank``, which synthesizes ``hv_ram_1r1w`` at each part
width once as flops and once forced onto the ``fakeregfile_32x46`` macro that
its tiling picks:

=====  ==============================  ============================================
width  flops                           macros
=====  ==============================  ============================================
16     1,191 cells, 170.9 um2          one macro, 54 cells, 90.2 um2
32     2,294 cells, 335.3 um2          one macro, 102 cells, 97.4 um2
48     3,419 cells, 501.1 um2          two macros, 151 cells, 187.2 um2
=====  ==============================  ============================================

A stage has 48 banks of each width, so its window takes about 48,400 um2 as
flops against 18,000 um2 as macros, of a stage of 104,338 um2 (``make
synth-hv_stage``). Every bank met 3.125 ns with more than 1.8 ns to spare. The
macros are smaller, but a stage would carry 192 of them (2,304 in the decoder),
each 32 words deep for 19 words of data. The only unit laid out with these
macros (``make pnr-hv_llr_ingress``) routes clean only with its five macros
stacked at the core's edges, pins toward the core, because a via on a pin
next to the macro's supply rail breaks spacing. A stage's 192 macros cannot
all sit at the core's edges. We therefore keep flops until a stage with macro
banks has been laid out.

Encoder
-------

The encoder takes a descriptor and exactly one packet of information beats,
including a single ignored beat for a frame without information, so an
invalid descriptor can always be skipped by discarding through the next tlast.
For each slot it places k_slot information bits from a 128-bit gearbox, with
zeros at forced positions, and computes parity column i from row i as the XOR
of the rotated symbols of every other present column at their delays. Nonzero
delays are at least 12, so the recursion has slack and the datapath is
pipelined at one slot per cycle. The tap of an absent entry reads its history
as usual and is cleared where the tap flags are registered, so the column adds
zero to its row whatever its rotation field holds. The encoder relies on
rule 5, because it rotates each row's sum into place by the rotation of the
row's parity entry.

Register file
-------------

``hv_regs`` decodes the register map in the APB setup phase and holds the
table RAM, the commit engine (``hv_commit``), the compiled profiles
(``hv_profile_store``), the counters and, with ECC, ``hv_ecc_regs``. The APB
completer ``hv_apb_completer`` and the interrupt unit ``hv_irq_unit`` are
shared with the bonded block's shell registers (``hv_bond_regs``), so both
register files answer transfers and raise ``irq`` in the same way.

The completer registers each request together with the register file's answer
to it: whether it is refused, the read value, and whether the read is late. It
completes the transfer in the next cycle, and a write takes effect in that
access phase from the registered request. A table read is late, because the
RAM word that the setup phase reads arrives a cycle later, so the completer
takes it in one wait state. The shell has no late read. The two join through
``hv_reg_access_if``, and the interrupt unit watches the same access phase
through its ``target`` modport for writes to its two registers.

The interrupt unit holds the W1C status, the enables and the registered
``irq``. It takes the sources and returns the status and enables through
``hv_irq_if``, and its parameters are the number of sources, the word
addresses of its two registers, the sources present and the enables' reset
value. ``hv_regs`` has twelve sources, three of which are absent without ECC
and keep their enables at zero. The shell has five.

Tables and commit
-----------------

Software writes the inactive bank over APB and sets commit. Once no queued or
prepared descriptor still carries that bank's stamp, the commit engine walks
the bank, reduces every mother delay modulo M with a restoring remainder,
checks the rules and, on success, swaps the bank in. Each descriptor is
stamped with the active bank as it is accepted, so which table a frame uses
depends only on the order of the commit and the descriptor, never on stalls.

The rules of one profile are checked as its words pass. The rotation bound of
rule 1 skips the absent marker. Rules 5 to 7 need every rotation of the
profile, so they are evaluated from the staging register when the profile's
last word arrives, which comes after the last rotation word. "At least two
present" is a small tree of gates per row and per column rather than a count.

Bonded block
------------

``hv_fec_bond`` puts two unchanged ``hv_fec_top`` instances, ``u_lane0`` and
``u_lane1``, behind a thin shell for an 80 Gb/s-class link. The specification
is ``doc/bond.rst``. The instances run in lockstep, so the shell never moves
state between them. It only forks what both must see, frames each lane's LLRs,
buffers each lane's coded slots and checks that the two instances still agree.

.. code-block:: text

   APB ──► hv_bond_apb ─┬─► u_lane0, u_lane1 (same cycle, read where a lane must not write)
                        └─► hv_bond_regs ◄── hv_bond_lockstep ◄── control outputs of both
   dec_desc ──► hv_bond_fork ──► both instances, N into each lane's length FIFO
   llr0 ──► hv_bond_llr_lane (deskew FIFO, framer) ─┐
   llr1 ──► hv_bond_llr_lane (deskew FIFO, framer) ─┴─► hv_bond_join ──► both instances
   enc_desc, enc_in ──► hv_bond_fork ──► both instances
   both instances ──► dec_out, soft_out (wired), tuser through hv_bond_status
   u_lane0 ──► hv_bond_enc_out ──► enc_out0      u_lane1 ──► hv_bond_enc_out ──► enc_out1

Each fork is combinational. An instance's tvalid is the input tvalid gated by
the other instance's tready and the fork's room, so in lockstep both instances
see the same tvalid and take the transfer in the same cycle. No tready of
``hv_fec_top`` depends on an input other than ``rst_n``, so the gating makes
no loop.

A lane's framer takes slots from the head of its deskew FIFO and N from the
head of its length FIFO, and writes one slot per cycle into its output
register, a lane slot or a zero slot. A pair starts in the cycle after the
previous pair's last slot, with no bubble, as long as its N has arrived and
the lane's flag FIFO has room. The join is an AND of the two output registers'
valid bits and the instances' treadys. The flags of a pair are pushed into the
lane's flag FIFO with the pair's last slot, which never waits for that FIFO,
because the pair started only with room for its flags. ``hv_bond_status`` pops
both flag FIFOs on every tlast beat of ``dec_out`` and ORs the flags into the
lanes' halves of tuser. An error frame can leave before a lane has framed its
pair, because the instances emit it without waiting for the slots. The status
merge then counts the missing entry and drops that lane's next push, whose
flags belong to the error frame anyway.

The deskew FIFOs hold 66 slots of 721 bits (241 in the layout build), so the
RAM wrapper builds them from register-file macros behind ``hv_fifo``'s
two-entry output buffer. The coded-output FIFOs hold 66 slots of 161 bits
(65 in the layout build). The length FIFOs (16 x 14 bits) and flag FIFOs
(64 x 2 bits) are flops. Every tready of the shell comes from a registered
count, and the lockstep compare is registered once. Two kinds of path lead
from an input port to an output port. ``rst_n`` gates every tready and tvalid
output, ``pready`` and ``irq``, and the APB bridge decodes ``paddr`` and
``pwrite`` into ``prdata`` and ``pslverr``, which is stable for the whole
transfer.

At full size ``make synth-bond`` synthesizes the shell with both instances as
black boxes to 27,665 cells and 12,415 um2, of which each LLR lane takes 4,927
um2 with 12 ``fakeregfile_128x64`` macros (``make synth-bond_lane``). That is
about 1% of the two instances. The least slack, +198 ps, is on lane 1's
``llr_tready`` through the join and the framer into the deskew FIFO's count,
and starts at the time that synthesis assumes for a black-box output, later
than the instance's own register.
