Design review
=============

The plan was reviewed before design work by working concrete cases through it:
operations that meet on the same state, full queues, errors and resets in
mid-operation, and the budgets. Every fault below was shown with a failing
case, and the plan was fixed before the RTL was written, except row 30, which
a review of the bonded block's RTL found. Rows 31 to 34 come from the review
of the BCH outer codec's plan, and row 35 from a review of its RTL. The last
column names
the test or run that covers each case. A case whose test has not landed yet
says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - An invalid descriptor (S too large) consumed no LLR slots, so the next
       descriptor took the invalid frame's slots and every later frame was
       shifted and mislabelled. An early or missing tlast did the same, and the
       encoder had the same fault on info beats.
     - high
     - Resynchronize on tlast. An invalid descriptor discards slots or info
       beats through the next tlast, an early tlast pads the frame to N, and a
       missing tlast ends the frame at N and discards through the next tlast.
     - Scheduler testbench (``make test-sched``): random invalid descriptors,
       early and missing tlast under random stalls. Top-level error test
       (``make test-tb_errors``) on both directions, with a burst of invalid
       descriptors while the egress is stalled. Formal proofs of the decoder
       scheduler (``make formal-sched_order`` and ``make formal-sched_slots``):
       one frame start or error marker per descriptor, in order, and frame
       slots indexed 0 to N - 1.
   * - 2
     - K = 6, M = 40, N = 256, group delays 0, 13 and 26: slot 250 is touched
       only by row 0, because rows 1 and 2 fall beyond slot 255. A stage that
       assumed the last row's rotation misplaced its lanes, and noiseless
       frames came out uncorrectable.
     - high
     - Posteriors are kept in natural order in the window. Every tap rotates
       after its read and rotates back before its write-back, so no stored
       rotation exists.
     - Stage testbench (``make test-stage``): noiseless frames of every
       profile with N from m_s + 1 upward, zero syndrome after twelve stages.
   * - 3
     - The entry stream wrote word w + 2 in the same advance as the delay-0
       write-back of word w in every parity group. Skipping the entry write
       instead collided across a profile change.
     - high
     - One write stream for the entry: every slot is written once, eight
       advances after entry, through the delay-0 pipeline, updated or not. The
       window is banked by slot residue modulo 4, so a bank sees at most one
       read and one write per advance.
     - Window bank checker in the stage testbench, with back-to-back frames
       whose columns alternate between having and lacking a delay-0 tap.
   * - 4
     - After a commit with the encoder idle the old bank stayed locked for
       ever. A descriptor queued during a commit used a table that depended on
       stalls.
     - high
     - Each descriptor is stamped with the active bank when it is accepted and
       its record is built from that bank. A bank is free once no queued or
       prepared descriptor carries its stamp.
     - Register self-test (``make test-regs``): commit waits for the stamp,
       locked writes refused. Top-level commit test (``make test-tb_commit``)
       with descriptors queued in both FIFOs under random stalls. Formal proofs
       of the bank lock and of the shared stamped descriptor queue
       (``make formal-regs_bank_lock``, ``make formal-desc_queue_stamps``).
   * - 5
     - With the profile record pushed to the next stage when a frame's first
       slot entered a stage, back-to-back 32-slot frames needed six record
       entries against four.
     - medium
     - The record travels with the frame's first slot as it leaves a stage, so
       a stage holds it for max(N + 8, W) advances and four entries suffice.
     - Stage testbench: back-to-back 32-slot frames of alternating profiles
       through twelve stages, record-queue overflow assertion. Formal proof of
       the record queue (``make formal-record_queue``): no overflow with frames
       of at least 32 slots, and no entry reused before its record has
       departed and its frame has finished.
   * - 6
     - A 40-cycle LLR gap inside frame B delayed frame A's output by 40 cycles
       although A's input was continuous.
     - medium
     - Inherent to a pipeline decoder whose chain moves with its input. The
       specification states the latency with the LLR stream continuous within
       frames and the output ready, and each stall cycle adds one cycle.
     - Top-level latency tests (``make test-tb_latency`` with continuous
       input, ``make test-tb_latency_gaps`` with gaps, which is a known issue
       while its expected figure is settled).
   * - 7
     - A frame of one beat (B <= 128) must carry the status and so waits for
       slot N - 1. Its first-beat latency was above the formula.
     - low
     - Latency is defined from the last accepted LLR slot to the tlast beat.
       The first-beat figure applies only to B > 128.
     - Top-level latency test (``make test-tb_latency``) with B = 0,
       B <= 128 and B > 128 of every profile.
   * - 8
     - At 48 symbols and the smallest legal memory the twelve-stage block is
       still far past the 40,000-cell limit of one layout run.
     - medium
     - The layout runs at 48 symbols and reduced memory unit by unit, one
       ``hv_stage`` alone and the other units separately, from one config and
       SDC.
     - ``make pnr-UNIT``: ``hv_stage``, ``hv_frame_sched``, ``hv_syndrome``,
       ``hv_egress``, ``hv_encoder`` and ``hv_cn_array`` routed clean with
       positive slack at both corners. ``hv_regs``, ``hv_llr_ingress`` and the
       equivalence runs are not run yet.
   * - 9
     - Delays shared by the columns of a lane group cap the K = 24 code's
       distance at 8. The 24 symbols of one group in one slot meet only 18
       checks of four symbols each, so a weight-8 information pattern
       satisfies every check with all parity zero, whatever the rotations.
     - high
     - Every column has its own three delays, and every rule applies per
       column. The window banks are split by lane at the column boundaries of
       all four K so each part is addressed by its own column.
     - Profile builder tests (``make test-profiles``) check the rules per
       column and the GF(2) orthogonality.
   * - 10
     - Frames are truncated rather than terminated. With K = 6, M = 64 and
       group delays 37, 50 and 63, one information bit in slot N - 64 flips
       parity at N - 27, N - 14 and N - 1 only, whose other checks lie beyond
       the frame, so two codewords differ in four symbols.
     - high
     - The profile builder measures the weight of codewords started near the
       frame end and rejects tables whose frame-end minimum is below its
       threshold, preferring delays well below M - 1.
     - Profile builder tests (``make test-profiles``).
   * - 11
     - A waiting LLR slot with no frame record ready froze the chain, so a
       frame already inside never left while the next descriptor waited for
       its status. Discarding an invalid frame's slots held the chain too.
     - high
     - Between frames the decoder advances with empty slots whenever no slot
       can enter. An error frame travels as a marker in an empty slot, so it
       keeps its place in order.
     - Scheduler testbench: the chain advances every cycle between frames
       that credit allows, including while slots are discarded. Formal proof
       of the same (``make formal-sched_advance``).
   * - 12
     - An invalid encoder descriptor with B = 0 expected no info beats, so the
       encoder discarded the next frame's packet and shifted every later
       frame by one.
     - high
     - Every encoder descriptor has exactly one info packet ending in tlast.
       A frame with B = 0 sends one ignored beat.
     - Encoder unit test (``make test-enc``) and top-level error test
       (``make test-tb_errors``): an invalid descriptor with B = 0 followed by
       valid frames. Formal proof of the encoder descriptor queue
       (``make formal``).

Soft output
-----------

The soft output was reviewed in the same way before its RTL was written, by
working frames through the two output streams and the credit.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 13
     - With one output FIFO whose entry left only when both streams had taken
       it, an outer code behind a three-cycle framer, which takes soft beat i
       only once hard beat i has left the framer, made each beat wait for the
       other stream. K = 24 frames of 256 slots then gave one beat in four
       cycles and about 30% input utilization, and a framer that needs beat
       i + 1 before it releases beat i deadlocked. One stream's tvalid also
       waited on the other's tready.
     - high
     - Two output FIFOs, written together and read apart. Each tvalid is its
       own FIFO not empty, and the credit comes from the fuller FIFO. The
       specification states how far one stream can run ahead (at most 16
       beats, and at least 15 while the other is held).
     - Top-level test ``make test-tb_soft_delay``: a sink that takes soft
       beat i only after hard beat i has passed a delay line, at several
       delays, with input utilization of at least 98% on back-to-back
       256-slot frames. ``make test-tb_soft_hold`` holds each stream until the
       credit stops the decoder, measures the lead, then releases it, and
       every frame is checked bit-exactly.
   * - 14
     - A reset in the cycle after ``dec_out`` took beat 3 of a frame while
       ``soft_out`` had taken only beat 2 leaves the two sinks one beat apart,
       so a sink that pairs beats in order mispairs every later frame.
     - medium
     - The specification says that reset drops the rest of such a frame on
       both streams at whatever beat each has reached, and that sinks restart
       with the block's reset.
     - Top-level test ``make test-tb_soft_reset``: resets with the two
       streams 4 to 11 beats apart inside a frame, then frames after each
       reset bit-exact on both streams.
   * - 15
     - A soft FIFO of 16 entries of 512 bits is 8,192 bits, past the RAM
       wrapper's flop limit, so the egress would silently have gained
       register-file macros, which the released floorplan routed clean only
       when they stood in columns at the core's edges.
     - medium
     - The soft FIFO is built from flop slices below the limit. The areas of
       both forms are compared in ``doc/architecture.rst``.
     - ``make synth-hv_egress`` and ``make pnr-hv_egress`` with the soft
       output present.

Irregular degree profiles
-------------------------

Irregular profiles were reviewed in the same way before their RTL was written,
by working tables with absent entries through the commit rules and frames
through min-sum, the window and the encoder.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 16
     - With the absent marker (31) in the rotation field and rule 1 applied
       to every entry, every irregular profile failed rule 1 at commit, so no
       irregular frame could run and the new rules could never be reported.
     - medium
     - Rule 1's rotation bound applies to present entries only. The marker
       never fails it, and any other value at or above delta still does.
       Rules 2 to 4 apply to the delays of every entry.
     - Register unit test (``make test-regs``): one table per new rule,
       refused with its number, a rotation field of delta to 30 refused by
       rule 1 next to an absent entry, and an irregular bank that commits.
       Top-level commit test (``make test-tb_commit`` and
       ``make test-tb_layout_commit``): the same refusals, and an irregular
       profile that commits and then decodes bit-exactly.

Window memory ECC
-----------------

The ECC plan was reviewed in the same way before its RTL was written, by
working injections and resets through the window, the record memory and the
exit of a stage.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 17
     - An irregular K = 12 profile whose column 2 has delays 0 (present), 13
       (absent) and 26 (present). Two flipped bits land on slot 40's entry
       write in stage 4. The absent row-1 tap reads the word at +13 and,
       counting only present taps, reports nothing. Its unchanged write-back
       at +21 stores the wrong posteriors with fresh check bits, so the row-2
       tap and the exit read a clean word: no counter, flag or interrupt, and
       the frame differs from the model.
     - high
     - Every read whose data is used or written back counts: every tap inside
       the frame, of a present or an absent entry, the exit of a live slot,
       and the record read at the exit of every stage but the last.
     - Stage unit test (``make test-stage``, runs ``ecc-single`` and
       ``ecc-double``): single and double flips in a word that an absent
       entry's tap reads first, counted and flagged. Top-level tests
       ``make test-tb_ecc_single`` and ``make test-tb_ecc_double``: the same
       injection with the decoder idle, bit-exact after a single flip.
   * - 18
     - The tag and marker bits shared codewords with record data, and
       liveness was taken from the decoded tag. After reset the exit reads
       unwritten tag words, so liveness is unknown. In traffic a double error
       that clears slot 0's valid bit makes the read look dead, nothing is
       raised, and the next stage loses the frame record.
     - high
     - The control fields form a codeword of their own. Whether a word has
       been written since reset comes from the stage's fill count, never from
       the word, and every uncorrectable control read is fatal whatever it
       decodes to. Empty slots enter a stage with zero data, so that no word
       is written from unknown values after a start from them.
     - ``make test-tb_ecc_double``: a double flip in a control codeword sets
       ECC_FATAL and the interrupt, APB answers, and a reset recovers with
       later frames bit-exact. ``make gate-xstart-netlist``: the start from X
       with ECC present leaves every control output known and raises no ECC
       event or status bit. The stage testbench's four-state run
       (``run-stage-sim-3``) checks that no written word reads with unknown
       flags.
   * - 19
     - The plan's record split named no macro, and the cost went unstated:
       window banks grow from 16, 32 and 48 to 22, 39 and 55 bits, about
       10,000 um2 of flops per stage, and the stage memory passes the plan's
       budget of about 200 kbit.
     - low
     - The architecture states the split (57 data bits and 7 check bits in
       one 64-bit macro column), the macro count against today's, and the
       measured area with and without ECC.
     - ``make synth`` and ``make synth-no_ecc``, and the memory table in
       ``doc/architecture.rst``.
   * - 20
     - The last stage's record data has no reader, so an injection there
       would count under one reading of the plan and not under another.
     - low
     - The last stage's record data reads never count, and an injection
       there is silent. Its control codewords are read and count.
     - Stage unit test run ``ecc-silent`` and ``make test-tb_layout_ecc_single``:
       an injection into stage 11's record data counts nothing, flags no
       frame, and every frame is bit-exact.
   * - 21
     - Stage gating: a gated N = 32 frame f after an ungated frame g settles
       in stage 0 and is skipped by stage 1. With the rotators, check nodes
       and VN update held, the delay-0 write path wrote g's held values into
       all 32 slots of f, which left uncorrectable. Writing f's slots at entry
       instead would put two writes into one residue's parts for eight
       advances.
     - high
     - A skipped slot is written once, eight advances after entry in its own
       phase, from the entry's delay line, the source that writes a column
       without a delay-0 tap. A skipped check slot has every tap outside the
       frame, so the window takes that source by itself.
     - The window bank checker, bound into every stage of the top-level runs
       ``make test-tb_layout_gate_random`` and ``make test-tb_layout_gate_noiseless``
       with gated and ungated frames back to back in both orders, every frame
       bit-exact with the model. The stage unit test's gating runs
       (``make test-stage``).
   * - 22
     - Stage gating: a gated frame f followed by 31 invalid descriptors, then
       frame g. With a 5-bit number given at every launch, g gets f's number,
       so f's mark makes stages 1 to 11 skip g, which leaves uncorrectable,
       also when g's profile has GATE clear.
     - medium
     - Only frames that carry a record into the chain are numbered, with 6
       bits, and a stage skips only a marked record whose GATE is set.
     - ``make test-tb_layout_gate_invalid``: 31 and 32 invalid descriptors
       between a gated and an ungated frame, bit-exact. The scheduler test
       (``make test-sched``) checks the numbers across such runs.
   * - 23
     - Stage gating: a noiseless N = 32 frame settled in stage 0 and skipped by
       stages 1 to 11 reaches at most \|P\| = 57, so at SHIFT 4 its soft values
       are +-3, while the same frame ungated gives +-7. ``soft_out`` has no
       tuser, so the outer code cannot tell.
     - medium
     - A frame skipped by at least one stage gives q = +-7 on every bit, with
       the sign of its hard decision. The skipped count travels in the frame
       record to the syndrome unit.
     - ``make test-tb_layout_gate_noiseless`` and the soft output of every
       gated run, bit-exact with the model, with a cover point for each count
       of skipped stages. The back-end test (``make test-back``) drives frames
       with every skipped count.
   * - 24
     - Stage gating: with back-to-back frames of N = L every stage can settle a
       frame in the same advance. Over a shared mark path the second mark came
       one advance late, so a stage that the rule says skips frame A ran it,
       and the output differed from the model.
     - low
     - One mark channel per stage from 0 to 10, each delayed to exactly V, and
       every record place compares against every upstream channel. The
       channels are chain wiring, timed by ``make synth`` at full size.
     - ``make test-tb_layout_gate_together``: back-to-back gated frames of
       N = L settling in several stages in one advance, bit-exact.
       ``make synth``: the channel registers of ``hv_stage_chain`` at full
       size.

Bonded block
------------

The plan of the bonded block was reviewed in the same way before its RTL was
written, by working lost and extra tlasts, accesses during a commit, long
mapper stalls and faults in one lane through the shell and both instances. The
reviewer found no handshake of ``hv_fec_top`` that depends on data: gating
counts advances, ECC data errors only set flags, and soft output changes only
data.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 25
     - Lane 1 loses pair A's tlast and sends A and B as one packet. With the
       pair ended at either lane's tlast and the other lane flushed through its
       own, every later pair uses up one packet per lane, so lane 1 stays a
       frame ahead and lane 0 loses every pair whose lane-1 partner is shorter,
       until reset.
     - high
     - Each lane is framed in the shell against the pair's N from the forked
       descriptor. An early tlast is padded with zero LLRs, slots past N - 1
       are dropped through the lane's own tlast, and an N out of range gives
       one zero slot, so both instances see tlast on slot N - 1. The lane's
       TLAST_EARLY or TLAST_MISSING reaches its status through a flag FIFO.
     - ``make test-tb_bond_layout_framing``: early, late and missing tlast on
       one lane and on both, every later pair exact on both lanes.
       ``make test-tb_bond_layout_invalid``: N out of range and a disabled
       profile between good pairs. The framer proof
       (``make formal-bond_framer``) and the lane test
       (``make test-bond_lane``).
   * - 26
     - A lane-window read of a table word during a commit reaches one
       instance only. If the commit gives way to the read, that lane completes
       one cycle later, and a descriptor accepted in between is stamped with
       different banks in the two lanes, so the pair decodes with two
       profiles.
     - medium
     - Every APB access reaches both instances in the same cycle. A write that
       one lane must not take reaches it as a read of the same address.
     - ``make test-tb_bond_layout_commit``: a lane-window table read during a
       commit with pairs in flight, both lanes switching on the same pair.
       The shell test (``make test-bond_shell``) checks what each lane sees
       for every window and offset.
   * - 27
     - The plan promised 80 Gb/s of payload. At 320 MHz and rate 7/8 the pair
       carries at most 80.13 Gb/s with N = 4,096 and m_s = 26, 79.40 Gb/s at
       m_s = 63, and at most 71.0 Gb/s with 256-slot frames.
     - medium
     - The documents give the payload formula with these figures and call the
       block 80 Gb/s-class. The clock stays at 320 MHz, the target of the
       block.
     - The README states the formula and the input utilization measured at
       full size (``make test-tb_bond_throughput``).
   * - 28
     - With ``enc_out`` tready given to both instances only while both lane
       FIFOs have room, a 64-cycle pilot on mapper 1 stops both encoders once
       lane 1's small FIFO is full, and mapper 0 receives nothing for about 60
       cycles although it is ready.
     - medium
     - A coded-output FIFO per lane and a deskew FIFO per LLR lane, each with
       64 slots of slack, so that one side stalling alone for up to 64 cycles
       does not reach the other.
     - ``make test-tb_bond_layout_enc_stall``: one mapper stalling 64 cycles
       alone with the other never starved, and 65 cycles with the stall
       reaching it, on both lanes. ``make test-tb_bond_layout_skew``: skews of
       0, 1, 64, 65 and 1,000 slots.
   * - 29
     - Lane 1's half of a pair is uncorrectable, or lane 1 alone has
       ECC_FATAL. A broadcast read of IRQ_STATUS or STATUS returns lane 0's
       zero, so a handler finds no source while ``irq`` stays high. ECC_FATAL
       need not cause a handshake difference, so LOCKSTEP_FAULT need not
       follow.
     - medium
     - Broadcast reads of STATUS and IRQ_STATUS return the OR of both lanes,
       the shell status has an interrupt-pending bit per lane, and the
       lockstep check is tested by a testbench force on one instance's input.
     - ``make test-tb_bond_layout_lane_errors``: an uncorrectable frame and an
       ECC_FATAL in lane 1 alone, seen through the broadcast window.
       ``make test-tb_bond_layout_lockstep``: LOCKSTEP_FAULT from a forced
       input, then reset and exact pairs.
   * - 30
     - 64 descriptors with N out of range, back to back, then one good pair.
       Their error frames cost the instances a few cycles each, so all 64
       are in flight within one decoder latency and their flags fill both
       flag FIFOs. The good pair's framers then wait at its last slot for
       room, the instances' schedulers stop inside that frame for want of a
       slot, the error frames ahead never leave to pop the FIFOs, and the
       block hangs with no lockstep fault.
     - high
     - A framer starts a pair only while its flag FIFO has room for the
       pair's flags. It is the FIFO's only source, so the last slot never
       waits, and while a framer waits before a pair the instances advance
       between frames and drain.
     - ``make test-tb_bond_layout_flags_full``: more error pairs than the
       flag FIFO holds, then good pairs, with the outputs ready, with
       ``dec_out`` held and with skewed lanes. The framer proof
       (``make formal-bond_framer``) and the lane test
       (``make test-bond_lane``), which fails if a framer takes a slot while
       its flag FIFO is full.
   * - 31
     - With Chien search started as soon as a codeword's locator was known, the
       latency of a codeword depended on what came before it. A W = 255
       codeword followed by a W = 15 one, ``msg_out`` ready, left the short
       one about 239 cycles later than on an idle decoder. A run of W = 1
       codewords gained 14 cycles each against the 16-cycle key equation, and
       an error-free codeword left earlier than one with an error.
     - high
     - The decoder is a fixed delay. With ``msg_out`` ready every word is read
       from the buffer D = 288 cycles after its write, which covers the
       longest codeword and the syndrome and key-equation time. An error-free
       codeword waits for its slot like any other, and ``cw_in_tready`` spaces
       the last words of codewords at least 16 cycles apart.
     - ``make test-bch_top``: the latency of every codeword of every run with
       ``msg_out`` ready against the specification's constant, in the random
       run, the directed W = 255 then 15 and W = 1 burst cases of the lengths
       run, and an error-free first codeword.
   * - 32
     - A one-word packet X ahead of codeword A (W = 1) left X in the buffer
       with A's record, so Chien search waited for ever or put A's mask on X
       and shifted every later codeword by one word. Words 257 to 300 of a
       packet without ``tlast`` did the same, and word 256 carried no end
       mark.
     - high
     - The syndrome unit writes into the buffer only the words of the
       codewords that it closes, with an end bit of its own on the last one
       rather than the raw ``tlast``. The Chien search checker asserts W + 1
       words read per record.
     - ``make test-bch_top``, framing run: a one-word packet and a 300-word
       packet, each between good codewords, with every later codeword exact.
       The syndrome unit's and Chien search's checkers in every run.
   * - 33
     - With the encoder's map pipelined inside its feedback, r <- M(r + w)
       over two stages, a word could be folded in only every other cycle, so
       ``msg_in`` stalled about half the time and the parity word left late.
     - medium
     - r <- M r + M w, with only M w registered ahead. The feedback term stays
       in one cycle.
     - ``make test-bch_top``, encoder run: ``msg_in_tready`` low exactly one
       cycle per message for W = 2 to 255 with ``cw_out`` ready. The encoder's
       path in ``make synth-bch``.
   * - 34
     - Flipping "the roots found" is undefined when L > 8. Syndromes S1 to S13
       zero and S15 nonzero (a word of the t = 7 subcode) give L = 15. A Chien
       search with nine coefficients finds no root, while a model that keeps
       the whole locator finds up to 15 and reports a count outside 0 to 8.
       Random patterns of 9 to 12 errors never reached the case.
     - low
     - When L > 8 the codeword fails, nothing is flipped and the count is 0.
       For L <= 8 the locator is unique, so any Berlekamp-Massey variant finds
       the same roots.
     - ``make test-bch_top``, subcode run: a t = 7 subcode codeword between
       good codewords. ``make test-bch_keq``: the key-equation unit driven
       with such syndromes.
   * - 35
     - Codewords of W = 1 back to back with ``msg_out_tready`` held low for
       250 cycles: the locator queue fills, and in the cycle in which Chien
       search pops it, the queue takes the key-equation unit's held record
       while that unit sees ready low and offers the record again. The record
       is queued twice, every later codeword gets the wrong locator, and the
       decoder hangs waiting for buffer words.
     - high
     - Both record queues push only on valid and ready. A checker bound to
       each queue asserts that its count follows the transfers on its two
       sides.
     - ``make test-bch_top``, hold run: W = 1, 5 and 15 back to back with
       ``msg_out`` held for 200 to 4,000 cycles, every codeword out once and
       in order, ``cw_in`` stopped in the long hold and taking words after
       each release.
