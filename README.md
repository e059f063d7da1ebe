# Helvellyn-FEC

Spatially coupled LDPC convolutional encoder and twelve-stage pipelined window
decoder for a D-band backhaul modem: 144 LLRs per cycle, 46.08 Gb/s coded at
320 MHz, four run-time rates from 1/2 to 7/8, code memory up to 63, terminated
frames of 32 to 4,096 slots.

```
 APB4 ──► hv_regs (two table banks, commit, counters, irq)
            │ profiles, bank stamps
 enc_desc, enc_in ──► hv_encoder ─────────────────────────────────► enc_out
 dec_desc ──► hv_frame_sched ── advance, tags, frame records
 llr_in ──► hv_llr_ingress ─► hv_stage x 12 ─► hv_syndrome ─► hv_egress ─┬─► dec_out
                                                                          └─► soft_out
```

A companion top level, `hv_fec_bond`, holds two of these decoders and encoders
in lockstep for an 80 Gb/s-class link (specification in `doc/bond.rst`):

```
 APB4 (14 bits) ──► hv_bond_apb ─┬─► u_lane0, u_lane1 (broadcast, lane 0, lane 1 windows)
                                 └─► hv_bond_regs ◄── hv_bond_lockstep
 dec_desc, enc_desc ──► hv_bond_fork ──► u_lane0, u_lane1
 llr0 ──► hv_bond_llr_lane ─┐
 llr1 ──► hv_bond_llr_lane ─┴─► hv_bond_join ──► u_lane0, u_lane1 ──► dec_out, soft_out (256, 1024 bits)
 enc_in (256 bits) ──► u_lane0 (127:0), u_lane1 (255:128)
 u_lane0 ──► hv_bond_enc_out ──► enc_out0        u_lane1 ──► hv_bond_enc_out ──► enc_out1
```

A third top level, `hv_bch_top`, is a BCH outer codec that goes ahead of the
FEC's `enc_in` and after its `dec_out` and corrects up to eight wrong bits per
codeword (specification in `doc/bch.rst`):

```
 APB4 ──► hv_bch_regs (counters, irq)
 msg_in ──► hv_bch_enc ──────────────────────────────────────────────────────► cw_out
 cw_in ──► hv_bch_syndrome ─► hv_bch_keq ─► locator queue ─┐
                 └──────────► hv_bch_buffer (D = 288) ─────┴─► hv_bch_chien (4 lanes)
                                                              ─► hv_bch_dec_out ─► msg_out
```

## Features

- Eight profiles per table bank, loaded over APB4 and double-buffered; a
  descriptor uses the bank that was active when it was accepted.
- Check degree K = 6, 12, 18 or 24, every column with its own three delays,
  memory set per profile by reducing mother delays modulo M.
- Terminated frames with a zero-information tail, shortening, and
  resynchronization on tlast after invalid descriptors or a wrong frame length.
- Offset min-sum with 5-bit LLRs, 6-bit messages and 8-bit posteriors; per-frame
  syndrome weight, uncorrectable flag and corrected-bit counters.
- Soft output for an outer code: a second AXI4-Stream, `soft_out`, carries a
  4-bit soft value for every decoded bit, beat for beat with `dec_out`. The
  value is the final posterior shifted down by a per-profile SHIFT (0 to 4)
  and limited to 7 in magnitude. The two streams have their own output FIFOs
  and can be read apart, one up to 16 beats ahead of the other.
- Irregular degree profiles: a profile can leave table entries out (rotation
  field 31), so columns have degree 2 or 3 and each check row its own degree,
  at the same rate 1 − 3/K. Three more commit rules keep the parity entries,
  two entries per column and two columns per row, and frames of irregular and
  regular profiles follow each other with no flush.
- Window memory ECC: every stage keeps its window banks, its check records
  and each slot's control fields as SECDED codewords. A single flipped bit is
  corrected in the data the stage uses, and a double flip is detected and
  never miscorrected. Two counters, a capture of the first uncorrectable word,
  three interrupt sources, two bits in each frame's status and a fatal status
  for a broken control word report them, and software can inject one or two
  flipped bits into any stored word to test the reporting.
- Stage gating: with GATE set in its profile, a frame that one stage finds
  settled (no hard decision changed, every check satisfied) is skipped by the
  stages that have not started it yet. Skipping stages hold their datapath
  registers, the frame status gives the number of stages that ran, a counter
  adds the stages skipped, and a skipped frame's soft values are ±7. A profile
  with GATE clear decodes exactly as before.
- Bonded block: `hv_fec_bond` carries pairs of frames, one per lane, on two
  unchanged instances in cycle-exact lockstep, 92.16 Gb/s coded. One descriptor
  and one 256-bit information stream per direction serve both lanes, and each
  lane keeps its own LLR and coded-slot streams. Each LLR lane is framed to the
  pair's N in the shell (an early tlast is padded, a late or missing one
  dropped), so one lane's framing error never costs the other a frame. Deskew
  and coded-output FIFOs let one lane run up to 64 slots ahead or one mapper
  stall 64 cycles alone. An APB bridge reaches both instances in the same cycle
  through a broadcast window and two lane windows, shell registers report a
  lockstep fault and each lane's framing errors, and the shell compares the
  two instances' handshakes in every cycle.
- BCH outer codec: `hv_bch_top`, a binary BCH code with t = 8 over GF(2^16),
  shortened to 1 to 255 information words of 128 bits and one 128-bit parity
  word. The encoder divides 128 bits per cycle and holds `msg_in` one cycle per
  message. The decoder takes a word per cycle through its syndromes, an
  inversionless Berlekamp-Massey unit and a 128-position Chien search, behind a
  fixed delay of 288 cycles, so its latency is one constant for every length
  and error count. The status on each codeword's last word gives the bits
  flipped, FAIL and FRAMING. Over-long messages and packets, and one-word
  packets, are cut or dropped and counted, and the APB4 registers hold five
  counters and two interrupt sources (`sw/hv_bch_regs.h`).
- Build options: encoder, statistics counters, shortening, soft output, window
  memory ECC (all present by default). A layout build (`+define+HV_LAYOUT`)
  uses 48 symbols per slot and a maximum memory of 31.

## Layout

```
rtl/        design, file lists (hv_fec.f full build, hv_fec_layout.f layout build,
            hv_fec_bond.f and hv_fec_bond_layout.f the bonded block, hv_bch.f the
            BCH codec)
rtl/bch/    BCH outer codec
rtl/prim/   RAM wrapper, FIFO, skid buffer, macro simulation models
rtl/check/  bound assertion checkers
dv/         reference model, profile builder, testbenches, test inputs
doc/        interface specification, bonded block, BCH codec, architecture, design review
sw/         register headers of the block, the bonded block's shell and the BCH codec
tools/      everything specific to the team's synthesis, simulation, layout and
            equivalence tools, and which tool runs each step
```

## Build and test

```
make -j "$(nproc)" JOBS="$(nproc)" ci
```

`make ci` is what `.ci/run` calls, after it has installed the packages and
the Python environment that the tests use. It runs every piece below at once
under one make, each with its log in `build/ci/<piece>.log`, and closes with
one line per failed piece, `ci: N passed, M failed` and the test summary.
Coverage starts once the tests have ended, because it reads their data.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall`, slang and the Verible format check on every shipped build, and on the bonded block's shell and lane units through their own wrappers |
| `make elab` | each build, and the shell and lane wrappers, read into synthesis, refusing latches, combinational loops, undriven and multiply driven nets |
| `make test` | every self-checking test, in parallel |
| `make coverage` | line and branch coverage merged from the data that `make test` wrote, and the test plan's cover points from the top-level run logs |
| `make formal` | the formal proofs |
| `make mutants` | the mutant table of `dv/mutants/` |

`make test` runs each test as its own make target under `-j`, with its log in
`build/test/<name>.log`, and ends with `test: N passed, M failed`. A
simulation model is built once and serves every run of it. The Verilator
models of the units count line, branch and user coverage, except the stage
test's full-size model, the top-level models of the layout and options-off
builds count line and branch coverage, and each run writes its data to
`build/coverage/<test>-<run>.dat`. `dv/coverage/README.rst` explains why the
full-size top-level model and the full-size stage model count none, because
their runs hit no point that the layout-size runs miss. The top-level runs count the test plan's cover points themselves and
print them in their logs. Known
failing tests are listed in `dv/known_issues.txt` with their reasons and do
not fail the suite. A single
test runs with `make test-<name>`, for example `make test-tb_loopback`.

The top-level testbench runs the full build, the layout build and the
options-off build against the reference model, the last one at the layout
size, and `dv/tb/README.rst` lists the tests of each. It has one Verilator
model per shipped build, in `build/tb/<build>`, in which `hv_stage` is
verilated once as a hierarchical block and instantiated twelve times. A model
with hierarchical blocks has its own main, `dv/coverage/hier_main.cpp`, which
saves the coverage before the final processes delete the blocks' counters. The
top-level runs are listed as `test:seed` in
`TB_RUNS` (full build), `TB_RUNS_layout` and `TB_RUNS_options_off` in
`dv/tb/tests.mk`. Verilator's line coverage counts both outcomes of every `if`
and of every conditional operator as branches.

The bonded block's testbench (`dv/bond/README.rst`) has twenty runs, listed
in `dv/bond/tests.mk`: sixteen on the layout build, three on the options-off
build at the layout size and one at full size. The sixteen layout runs share a
Verilator model in which each `hv_fec_top` is a hierarchical block holding its
stages as blocks, and they count line and branch coverage. The four others run
in the simulator, where a model of their own would cost more than the runs. The
shell's units also have unit tests of their own (`dv/bond_shell`,
`dv/bond_lane`, `dv/bond_top`), which run in Verilator with coverage and in the
simulator.

The BCH codec has a top-level testbench (`dv/bch/README.rst`) of twelve
Verilator runs with line and branch coverage and three simulator runs, one from
random initial state and one from unknown values, all checked against the C++
model of `dv/bch_model`. That model is in turn checked against galois's own BCH
code, which also builds g(x) and writes `rtl/bch/hv_bch_code_pkg.sv`
(`make test-bch_model`). Chien search, the key-equation unit, the decoder input
with the buffer, and the encoder with the output and registers have unit tests
of their own (`dv/bch_chien`, `dv/bch_keq`, `dv/bch_front`, `dv/bch_encout`).
One chained run (`make test-chain`, `dv/chain/README.rst`) takes the BCH
encoder's codewords through the FEC's layout build and an AWGN channel into the
BCH decoder and checks every stage against the two models.

The unit tests' Verilator models are compiled without optimization, because
their runs take seconds. Verilator copies a module's task or function into
every call of it, and this had made most of the C++ of these models the
testbench's own (38.6 MB of 40.4 MB for the lanes' full build). The unit
testbenches therefore hold their tasks and functions as static methods of a
class, which Verilator compiles once. Two kinds stay in the module: those that
a clocked `always` block without waits calls, because Verilator orders their
reads against the units' registers only there, and the register file's tests
that force a counter, because Verilator takes no `force` of a register from a
class. The runs check the same cases and reach the same line and branch
coverage. A Verilator run draws other random values for the same seed in the
lanes', shell and back-end tests, though, because the copied tasks' variables,
which took random initial values at start-up, are gone. The encoder's model
had compiled all of its code at `-O1` through a flag of its own, which is gone
too. The C++ of each model (`make build/<unit>/<build>/V<top>`):

| model | C++ before | C++ after |
|---|---|---|
| regs, full and layout | 33.2 and 32.3 MB | 6.3 MB each |
| back, full and layout | 22.6 and 28.7 MB | 13.1 and 8.4 MB |
| sched, full and layout | 9.8 and 8.1 MB | 2.0 and 2.3 MB |
| bond_lane, full and layout | 40.4 and 10.4 MB | 1.7 and 1.1 MB |
| bond_shell, with and without statistics | 22.8 and 21.2 MB | 0.7 and 0.6 MB |
| arith, enc, bond_top, prim_fifo | unchanged, design code | |

Every Verilator model compiles the same run-time library of Verilator, so
the C++ compiler runs through ccache, with its cache in `build/ccache`, and
compiles each of those files once per set of flags.

The Verilator lint of a shipped build needs several gigabytes and most of its
time goes into the twelve stages, which it flattens, so at most two such lints
run at once (`HEAVY_SLOTS`). A lint builds no model, so it runs with
Verilator's optimizations off except gate optimization, which keeps its memory
near that of an optimized run. On the layout build that took the lint from
302 to 182 CPU-seconds, for 4.5 GB against 4.2 GB, and it reported nothing in
either form. Verilator carries even a lint through scheduling to C++, which it
builds in memory and drops, so the lint also leaves loops rolled
(`--unroll-count 0`) and has the C++ written without comments
(`--no-decoration`). The checks that run after unrolling (latches,
combinational loops, mixed blocking and non-blocking assignments) look at whole
variables, and a warning of each of these kinds planted inside a loop was still
reported. That took `make lint-verilator-layout` from 229 to 153
CPU-seconds and from 4.3 to 3.0 GB, one run of each on a loaded machine, and
it reported nothing in either form. A bonded build flattens both instances, 24
stages, and costs twice as much: `make lint-verilator-bond_layout` took 544 s
with a peak of 7.8 GB on eight shared cores with optimizations on. `make lint`
runs Verilator on the layout bonded build only, and slang and the design rules
on all three bonded builds, because the other two bonded lints need the
machine to themselves. Each was run once alone, with `-O0 -fgate` and loops
unrolled, and passed with no warning:

| lint | CPU | wall | peak memory |
|---|---|---|---|
| `make lint-verilator-bond` (full size) | 903 s | 15 min 46 s | 17.8 GiB |
| `make lint-verilator-bond_options_off` | 725 s | 12 min 24 s | 13.0 GiB |

The top-level models compile their one-time code (construction, random
initial values, the registration of coverage points) without optimization and
the code that runs every cycle at `-O1`. At `-O1` the function that registers
a stage's coverage points alone took the C++ compiler 18 minutes. The unit
models, whose runs take seconds, are compiled without optimization. `make
test` starts the full-size bonded run in the simulator first, which needs no
model and is the longest single run, then the single instance's top-level
tests, the stage test and the other bonded runs, so that a two-core machine
does not end on one long chain.
`JOBS` sets the number of parallel jobs and defaults to the number of cores.

## Results

Each figure names the make target that measured it. Synthesis slack is the
synthesis tool's estimate with wires, clock tree and port buffers, at the ASAP7
slow corner and 3.125 ns.

| figure | result | target |
|---|---|---|
| input utilization, back-to-back 256-slot frames, random profiles, output ready (requirement: at least 98%) | 99.81% to 99.93% (scheduler and ingress) | `make test-sched` |
| input utilization with `soft_out` taken only after `dec_out` through a delay line of 1, 4 and 12 cycles, back-to-back 256-slot frames, random profiles (requirement: at least 98%) | 100.00% at each delay, full and layout builds | `make test-tb_soft_delay`, `make test-tb_layout_soft_delay` |
| lead of one decoder output over the other while the other is held (specification: at most 16 beats, and at least 15 before the decoder stops) | 16 beats in the full build and 15 in the layout build, each way | `make test-tb_soft_hold`, `make test-tb_layout_soft_hold` |
| decoder latency, LLR stream continuous within frames, both outputs ready | 976 cycles on every frame checked, equal to the formula | `make test-tb_latency` |
| encoder throughput | one slot per cycle, back to back | `make test-enc` |
| fixed-point model against floating-point BP, 5/6 profile, FER 1e-2 (requirement: within 0.3 dB) | 0.078 dB | `make model-accuracy` |
| the same for the irregular 5/6 profile `k18_m64_irr`, three entries absent (requirement: within 0.3 dB) | model 2.912 dB, BP 3.021 dB, the model 0.109 dB ahead | `make model-accuracy` |
| FER 1e-2 of the irregular 5/6 profile against the regular one it was cut from (no target) | 0.21 dB worse on the model (2.912 against 2.700 dB), 0.40 dB worse on BP | `make model-accuracy` |
| `hv_stage` at full size, with stage gating | 747,002 cells, 128,171 um2, slack +161 ps with window memory ECC; 696,740 cells, 107,050 um2, slack +123 ps without; the least path is the advance's fan-out into the window banks' write enables, as before gating (728,569 cells, 125,801 um2, +208 ps with ECC before gating) | `make synth-hv_stage`, `make synth-no_ecc` |
| top at full size, stages apart, with the mark channels and the shared APB completer and interrupt unit | 317,340 cells, 53,228 um2, slack +170 ps with ECC, on the last stage's record into the syndrome unit's reliabilities (+315 ps before the register file took the shared units); 316,565 cells, 53,036 um2, slack +316 ps without, on the encoder gearbox's slot walk into a parity history read; the channel registers have +2,434 ps | `make synth`, `make synth-no_ecc` |
| stage gating, 5/6 profile `k18_m64`, N = 256, 5,000 frames per point (requirement: loss at FER 1e-2 within 0.05 dB) | FER 1e-2 at 3.262 dB with gating on and off, loss 0.000 dB, no frame decoded differently | `make gating-figures` |
| stages run per frame and stage-slots skipped with gating, the same profile and N, 2,000 frames per point (no target) | 11.69 stages and 2.56% skipped at 3.26 dB (the FER 1e-2 point); 9.86 stages and 17.80% skipped at 3.50 dB | `make gating-figures` |
| stage datapath switching, 16 noisy frames of N = 256 sent once with GATE set and once with it clear, toggled bits of the rows' input, v2c and update registers, the restored posteriors and the new check records of all twelve stages (no target) | full build, `k18_m64` at 3.26 dB: 288,653,438 gated against 291,121,706 ungated (-0.85%), 11.88 stages per gated frame; layout build, `layout_k12_m32` at 3.00 dB: 93,150,158 against 102,701,166 (-9.3%), 10.75 stages | `make test-tb_gate_switching`, `make test-tb_layout_gate_switching` (the "gate switching" lines of the log; the test fails unless the gated frames toggle fewer bits and skip the stage-slots that the model gives them) |
| bonded block: input utilization at full size, cycles in which a slot pair passes to the instances, back-to-back pairs of 256 slots, random profile per pair, outputs ready, no lane skew (requirement: at least 98%) | 100.00%, 3,072 slot pairs in 3,072 cycles | `make test-tb_bond_throughput` |
| bonded block: latency from the pair's last slot on the later lane to its tlast beat (specification: L + 2) | 978 cycles on every pair at full size, 594 at the layout size | `make test-tb_bond_throughput`, `make test-tb_bond_layout_latency` |
| bonded block: shell at full size, instances as black boxes | 27,720 cells, 12,419 um2, slack +141 ps, on lane 1's `llr_tready` through the join and the framer into lane 0's deskew FIFO; each LLR lane 10,640 cells and 4,927 um2 with 12 register-file macros | `make synth-bond`, `make synth-bond_lane` |
| bonded block: shell units alone at full size | `hv_bond_apb` 403 cells with the 34 registers that keep lane 1's early answer, +1,130 ps; `hv_bond_regs` 951 cells, +1,836 ps; `hv_bond_fork` 4 cells, +1,716 ps; `hv_bond_enc_out` 1,788 cells, 1,100 um2, +1,368 ps | `make synth-UNIT` |
| bonded block: payload at 320 MHz, rate 7/8 (k_slot = 126), no shortening, every cycle used (specification's formula, no target) | 80.13 Gb/s at N = 4,096 and m_s = 26, 79.40 Gb/s at m_s = 63, at most 71.0 Gb/s with 256-slot frames | `doc/bond.rst` |
| BCH codec: decoder input utilization, back-to-back codewords of W = 120 with 0 to 12 random errors, `msg_out` ready (requirement: at least 98%) | 100.00%, 4,840 words in 4,840 cycles | `make test-bch_top` (run utilization-9) |
| BCH codec: codewords shorter than 16 words (requirement: one per 16 cycles at least) | one per 16.00 cycles, 40 codewords of 1 to 15 information words | `make test-bch_top` (run short-10) |
| BCH codec: encoder, messages of W = 2 to 255 back to back, `cw_out` ready (requirement: `msg_in` held exactly one cycle per message) | `msg_in_tready` low in 254 cycles for 254 messages; each word out 1 cycle after it came in and the parity word 2 cycles after the last | `make test-bch_top` (run encoder-11) |
| BCH codec: decoder latency from the parity word in to the last information word out, `msg_out` ready (specification: D + 4 = 292 cycles for every W and error count) | 292 cycles on every codeword of every run with `msg_out` always ready, W from 1 to 255, 0 to 12 errors, mixed lengths and the framing cases | `make test-bch_top` |
| BCH codec: every codeword bit-exact against the model, with random stalls on every stream, `msg_out` held for 200 to 4,000 cycles behind back-to-back short codewords, errors past t, the t = 7 subcode word, the framing cases, resets in traffic and from random and unknown start states | 15 runs pass; the model matches galois's BCH on 18 encoded and 39 decoded codewords | `make test-bch_top`, `make test-bch_model` |
| BCH codec behind the FEC: 100 frames of the layout build's 7/8 profile at N = 128 and Eb/N0 4.0 dB carrying 104 codewords of W = 30, every stage checked against the two models (no target) | 54 frames left wrong by the inner decoder (208 wrong bits), 53 codewords corrected, 3 failed, no codeword wrong without FAIL | `make test-chain` |
| `hv_bch_top` at full size | 99,960 cells, 15,589 um2, slack +384 ps, on Chien search's first-word flag into a lane's mask register. Per unit (cells, worst setup slack with an ideal clock): four Chien lanes 10,559 to 11,480 each, `hv_bch_chien` 2,629 and +574 ps with its lanes, on the locator queue's head into a lane's mask register; `hv_bch_keq` 14,757, +1,156 ps; `hv_bch_enc` 8,432, +1,474 ps, on `msg_in_tdata` into the registered M·w, and +1,799 ps on the feedback from the remainder to itself; `hv_bch_syndrome` 7,121, +1,450 ps; `hv_bch_buffer` 3,648 cells and six register-file macros, 2,215 um2, +1,377 ps; `hv_bch_dec_out` 5,353, +1,815 ps; `hv_bch_regs` 1,065, +1,360 ps; queues and top 13,033 | `make synth-bch` |
| `hv_egress` at full size, with the soft output | 56,406 cells, 8,258 um2, slack +1,082 ps | `make synth-hv_egress` |
| `hv_syndrome` at full size | 76,084 cells, 10,443 um2, slack +730 ps | `make synth-hv_syndrome` |
| `hv_encoder` at full size | 92,652 cells, slack +334 ps | `make synth-hv_encoder` |
| `hv_regs` at full size, with the ECC registers, STAGES_SKIPPED and the shared APB completer and interrupt unit | 64,426 cells, 10,633 um2, slack +947 ps | `make synth-hv_regs` |
| `hv_frame_sched` at full size, with the frame numbers | 13,233 cells, 1,934 um2, slack +1,001 ps | `make synth-hv_frame_sched` |
| other units at full size | every unit meets 3.125 ns (least slack +30 ps, `hv_shift_net` alone) | `make synth-UNIT` |
| window memory ECC, per stage at full size | memory from 210.6 to 245.3 kbit (window 87.6 to 105.8 kbit in flops, record 26 to 28 register-file macros, 3.3 kbit of control flops), area +21,121 um2 with stage gating (the `hv_stage` row above), +21,093 um2 before gating, of which 8,141 um2 flops | `make synth-hv_stage`, `make synth-no_ecc` |
| soft FIFO, 16 beats of 513 bits | 4,348 um2 as three flop slices (built), 1,807 um2 as twelve register-file macros | `make synth-soft_fifo` |
| layout of `hv_stage`, `hv_regs`, `hv_frame_sched`, `hv_llr_ingress`, `hv_syndrome`, `hv_egress`, `hv_encoder`, `hv_cn_array` at 48 symbols and memory 31 | every net routed, no router DRC violation, setup and hold slack positive at both corners, every routed netlist proved equal to its RTL. With stage gating, `hv_stage`, `hv_regs`, `hv_syndrome`, `hv_egress` and `hv_frame_sched` were laid out again (WC setup/hold, BC setup/hold in ps: `hv_stage` +980.8/+59.2, +1,853.9/+5.9 with 316,835 cells and 16 macros; `hv_regs` +589.8/+61.8, +1,497.5/+33.8; `hv_syndrome` +1,915.0/+34.5, +2,232.7/+28.3; `hv_egress` +1,578.9/+58.1, +1,729.7/+24.9; `hv_frame_sched` +1,641.2/+40.4, +1,763.4/+26.7). `hv_llr_ingress` keeps its layout with window memory ECC (+1,699.6/+45.0, +1,791.1/+20.1), and `hv_encoder` and `hv_cn_array` theirs with irregular profiles (`hv_encoder` WC setup +1,185.6 ps, `hv_cn_array` +1,634.1 ps) | `make pnr-UNIT equiv-UNIT`, `make pnr-hv_cn_array equiv-hv_cn_array` |
| layout of the bonded block's shell at 48 symbols, in three flat-port wrappers: the two LLR lanes with the join and the status merge (`bond_lane_top`), a coded-output FIFO (`hv_bond_enc_out_alone`), and the bridge, shell registers, lockstep check and forks (`hv_bond_control_alone`) | every net routed with no router DRC violation, setup and hold slack positive at both corners, and every routed netlist proved equal to its RTL. WC setup/hold, BC setup/hold in ps: `bond_lane_top` +1,431.0/+50.0, +1,655.4/+28.2 (23,374 cells, 8 macros) with the framer's start rule, with a second hold repair behind its clock tree that may add buffers up to half its cells and put in 6,749 (`syn/hold_repair.tcl`); `hv_bond_enc_out_alone` +1,731.9/+41.5, +1,803.3/+26.1 (2,106 cells, 2 macros); `hv_bond_control_alone` +1,193.4/+30.1, +1,543.2/+34.6 (1,633 cells, with the shared APB completer and interrupt unit and the bridge's 34 new registers, `make pnr-hv_bond_control_alone equiv-hv_bond_control_alone`). `hv_regs` and `hv_llr_ingress` were laid out again with the moved right-hand macro column and still pass (`hv_llr_ingress` +1,802.7/+47.8, +1,839.7/+17.7), and `hv_regs` once more with the shared APB completer and interrupt unit (+670.3/+49.2, +1,615.5/+23.0, 80,862 cells, 4 macros) | `make pnr-bond`, `make pnr-UNIT equiv-UNIT` |
| `hv_stage` before and after its record memories and ECC logic moved into `hv_record_store` and `hv_stage_ecc` | the same 747,002 cells, 128,171 um2 and +161 ps at full size, and the two synthesized netlists proved equal register by register at full size and at the layout size | `make synth-hv_stage`, `make equiv-earlier-hv_stage`, `make equiv-earlier-layout-hv_stage` |
| `hv_regs` and `hv_bond_regs` before and after they took the shared APB completer and interrupt unit | the same registers (16,461 in `hv_regs` at full size, 16,448 at the layout size, 190 in `hv_bond_regs`), and each pair of synthesized netlists proved equal register by register: `hv_regs` at both sizes and with every option off, `hv_bond_regs` with and without statistics, `hv_bond_control_alone`, and the shell of `make synth-bond` (see `syn/README.rst`) | `make equiv-earlier-hv_regs`, `make equiv-earlier-layout-hv_regs`, `make equiv-earlier-hv_bond_regs`, `make equiv-earlier-layout-hv_bond_control_alone` |
| formal proofs | 43 of 43 pass (39 unbounded, 2 bounded, 2 cover runs), the bonded block's lane framer among them (N slots per pair, tlast on the last alone, zero padding, drops exactly through tlast, one flag push per pair, progress), among them the SECDED code at each of its five codeword widths (every single flip corrected, every double flip detected and never miscorrected) and, in thirteen window proofs at the layout size, that an empty or skipped slot's word is written exactly once, eight advances after its exit read, into its own residue's banks from the entry line and unchanged, with no other bank of its parts written in that advance | `make formal` |
| top-level test on the synthesized netlist of the layout build, a regular and an irregular profile and a commit | passes, every frame of `dec_out`, `soft_out` and `enc_out` as the model predicts | `make gate-test-netlist` |
| start from X in the simulator, control outputs after reset | every control output known from the first cycle after reset, `soft_out_tvalid` and `soft_out_tlast` among them, and with ECC present no ECC event after frames through every stage | `make gate-xstart-netlist` |
| bonded block: top-level random test on the synthesized shell netlist of the layout build, instances as RTL, random pairs with a framing error on one lane and one coded lane stalling alone | passes in 5,505 cycles, every pair exact on both lanes as the model predicts (8 decoded, 2 error and 10 encoder pairs), with a framing error on lane 0 alone and one on lane 1 alone and `enc_out0` stalled alone for 64 cycles | `make gate-bond-test-netlist` |
| bonded block: start from X in the simulator, shell netlist with the instances as RTL, control outputs after reset | every control output known from the first cycle after reset, every tready, tvalid and tlast output with `pready`, `pslverr` and `irq`, then ID and STATUS through the broadcast window, lane 1's ID and SHELL_STATUS, and four pairs as predicted | `make gate-bond-xstart-netlist` |
| mutants, 80 one-line faults | 78 killed, 2 waived as equivalent, none surviving (the twelve rows of the bonded block's shell were run on their own: 11 killed, 1 waived) | `make mutants` |
| line and branch coverage of the shipped RTL (target: at least 90% of each, every cover point hit) | 99.57% of lines (1,157 of 1,162) and 99.59% of branches (725 of 728) from the unit tests, the shell's unit tests, the top-level runs of the layout and options-off builds and the bonded block's layout runs, 10 exclusions; 205 of 205 cover points hit, the lane test's owed-pair points and the top-level last-slot ECC points among them | `make coverage` |
| CI on eight cores, clean clone, empty HOME (limit 120 minutes) | with the BCH codec: 1,648 s (27.5 minutes) and 11,634 CPU-seconds, 93 tests, every piece passed, with other work on the machine. Release 2.0 had taken 1,063 s and 7,483 CPU-seconds when it was named, and its commit took 1,740 s and 13,155 CPU-seconds on the same machine on the day the codec was measured, so the machine then gave about 1.7 times the CPU time per job | `bash .ci/run` |
| CI on two cores (`taskset -c 0,1`), clean clone, empty HOME (aim: 75 minutes, limit 120 minutes) | with the BCH codec and its hold run: 3,024 s (50.4 minutes): lint 459 s, elab 20 s, test 2,931 s (94 tests), formal 331 s, mutants 491 s (96 rows, 94 killed, 2 waived) and coverage 1 s (lines 99.47%, branches 99.54%, 231 of 231 cover points), every piece passed, on an otherwise idle machine. The tree before the hold run and the bonded APB read run had taken 6,171 s (102.8 minutes) and 12,235 CPU-seconds on an earlier day, when the machine gave more CPU time per job (see the row above). Release 2.0 had taken 3,434 s (57.2 minutes) and 6,759 CPU-seconds when it was named | `taskset -c 0,1 bash .ci/run` |

Layout runs at 48 symbols per slot and a maximum memory of 31, unit by unit
(one `hv_stage` alone, the other units separately), from one config and SDC in
`syn/`, because even the reduced twelve-stage block is far past the size of one
layout run. The full size goes through `make synth` only.

## Releases

Release 1.0 contains the encoder, the twelve-stage decoder with every unit of
the architecture, the APB4 register file with its two table banks and
statistics counters, the three build options and the layout build, and the
register header in `sw/`. It also contains the verification behind the results
above: the C++ reference model, the unit testbenches, the top-level testbench
on the full, layout and options-off builds, the formal proofs, the mutant table
and the coverage target.

The soft output followed as a fourth build option, with its port, the SHIFT
field of the profile table, BUILD bit 23, the two output FIFOs of the egress,
the reliabilities of the syndrome unit, the model's soft values, four new
top-level tests on the full and layout builds and one on the options-off
build, eleven cover points, the two-stream egress proofs and nine mutants. With
it, the encoder gearbox's slot walk was retimed, because its path inside the
top had lost its margin (-165 ps with an ideal clock), and the top-level models
of the layout and options-off builds now count line and branch coverage.

Irregular degree profiles followed. An entry is absent when its rotation field
holds 31, the commit checks rules 5 to 7 after the old four, and BUILD bit 28
tells software that the table takes absent entries. The stage, the encoder and
the syndrome unit mask absent entries while keeping every memory access of a
regular profile. The shared package now holds the code-format helpers that
several units had copied. The model, the profile builder (five irregular test
profiles), the belief propagation decoder, the unit tests, the top-level tests
on every build, nine cover points and seven mutants came with it.

Window memory ECC followed as a fifth build option, `ECC_EN`. Every stage
stores its window banks, check records and slot control fields as extended
Hamming codewords, corrects single flips in the data it uses and reports
double flips without miscorrecting them. The register map gained two counters,
a capture, an injection register, three interrupt sources, a fatal status and
BUILD bit 29, and the frame status gained two bits. The SECDED proofs at every
codeword width, the stage's injection runs, the register and back-end tests,
the top-level injection tests, twelve cover points and ten mutants came with
it. With `ECC_EN` clear the stage synthesizes to the same figures as before.

Stage gating followed, with no build option: the GATE flag of the profile
table, BUILD bit 30, the STAGES field of the frame status and the
STAGES_SKIPPED counter. Every stage judges each frame it processes and names a
settled frame on a mark channel of its own, every record place takes the
marks, and a stage skips a gated frame whose record arrives marked, with its
taps idle and its datapath held. The model's settle verdict and skip rule, the
gating figures, the stage unit test's gating runs, a proof of the window's
single write of a skipped slot, nine top-level gating tests on the layout
build (three also on the full build, one on the options-off build), the
register, back-end and scheduler tests, the cover points and twelve mutants
came with it.

The stage was then split: its check-record and control memories with their
codewords moved into `hv_record_store` and its ECC injection latch and event
logic into `hv_stage_ecc`, joined to it by `hv_inject_if` and
`hv_record_found_if`, with no change of function, and the synthesized stage
before and after was proved equal. The SECDED encoder and decoder now take
each Hamming position from one function of the primitive package, the
switching test checks its gated and ungated totals and the skipped stage-slots
before its verdict, and the full-size single-flip ECC run keeps only the
injections that the full size alone reaches, the sweep over every stage having
moved to the layout build.

The bonded block followed: `hv_fec_bond` with its package, five interfaces and
nine shell units, `doc/bond.rst`, the shell's register header
`sw/hv_fec_bond_regs.h`, the bonded model (`dv/model/hv_bond.cpp`), seventeen
top-level runs in the simulator, three unit tests, a proof of the lane framer,
the design review's findings 25 to 29, twelve mutants, the shell's synthesis
and its layout in three wrappers. The register file checker's rule that the
active bank changes only with a commit now also allows the return to bank 0
after a reset of one cycle, which a bonded reset test reached.

The shell registers then took the APB completer and the interrupt unit of the
register file, `hv_apb_completer` and `hv_irq_unit`, which both register files
now share through `hv_reg_access_if` and `hv_irq_if`, with no change of
function. The synthesized register file and shell before and after were proved
equal register by register.

The bonded block's sign-off followed. The lane wrapper's layout meets hold at
both corners with a second hold repair behind its clock tree. After a lockstep
fault the bridge ends a broadcast or lane 1 window transfer that lane 1 has not
answered with PSLVERR and keeps an early answer of lane 1 for its own transfer
(`doc/bond.rst`). Both register files share one APB completer and one
interrupt unit, proved equal to their earlier netlists register by register.
`make gate` runs a bonded test and a start from X on the shell's synthesized
netlist. The lane test holds a lane behind three error frames, once with the
other lane sending, and counts owed pairs of two or more as cover points, and
the top-level ECC test places an injection on a frame's last check record. A
lane framer now starts a pair only while its flag FIFO has room for the pair's
flags: a framer that waited at a pair's last slot stopped the instances inside
that frame while 64 error frames ahead of it held the FIFO, and the block hung
(design review row 30, `make test-tb_bond_layout_flags_full`). The full-size
and options-off bonded lints were run alone and passed. The bonded layout runs
moved to a Verilator model with line and branch coverage, and the lints, model
builds and window proofs were made cheaper, so that CI fits two cores.

Release 2.0 contains every feature of the block: the five build options
(encoder, statistics counters, shortening, soft output and window memory ECC),
irregular degree profiles, stage gating and the bonded block `hv_fec_bond`
with its register header, together with the verification behind the results
above. It has no known data corruption or hang.

The BCH outer codec `hv_bch_top` followed as a third top level, with its
specification (`doc/bch.rst`), the C++ model and galois checks, the top-level
testbench, four unit tests, the chained run through the FEC, sixteen mutants,
its lint, design-rule and synthesis builds, and rows 31 to 34 of the design
review. `hv_fec_top` and `hv_fec_bond` are unchanged, except that the shared
FIFO now reads zero past the last entry of a flop FIFO whose depth is not a
power of two, which none of theirs has. The codec's coverage points, proofs,
layouts and gate-level runs have not been done yet.

The results table was filled from the targets it names. The bonded block's
rows, the full-size top, the other units' line, the gate-level runs, the
coverage and the CI times were measured on the release RTL, and the test
figures were read from the logs of a CI run on it. The full-size synthesis of
`hv_stage`, `hv_egress`, `hv_syndrome`, `hv_regs` and `hv_frame_sched` and the
layouts of the single instance's units come from the RTL with stage gating,
with the register file's units already shared in the `hv_regs` rows. The stage
split and the shared APB completer and interrupt unit that followed were proved
to leave the logic as it was. The full-size synthesis of `hv_encoder`, the
layouts of `hv_encoder` and `hv_cn_array` and the fixed-point model against BP
are from earlier RTL with the same logic in those units.
The register file's register-file macros stand in columns at the core's sides,
as the ingress's do, because its layout with the SHIFT fields had touching nets
where the placer left them.

Known issues, none of which corrupts data or hangs the block (details in
`dv/known_issues.txt`):

- The BCH codec's closure is not done: `make coverage` counts its lines and
  branches (98.8% of its lines from its own tests) but does not yet require
  its cover points, no formal proof covers its buffer and record queues, and
  its units have not been laid out, proved equal after layout or simulated as
  a netlist.
- The BCH key-equation unit takes two cycles per Berlekamp-Massey iteration,
  16 cycles for a codeword with errors, which is exactly the spacing of
  codeword ends at `cw_in`.
- The BCH testbench checks the decoder latency of a codeword's last
  information word only, and only in runs whose `msg_out` is always ready. The
  rule that each earlier word of a codeword without gaps leaves D + 4 cycles
  after its own transfer is not checked, and no test saturates a BCH counter.
- The chained run reads the primitives and the shared checkers through both
  the FEC's and the codec's file lists, which the simulator accepts.
- The layout-build K = 24 test profile keeps 4-cycles, because no 4-cycle-free
  table with δ = 2 and M ≤ 32 was found. It affects that profile's error rate
  only, and it decodes as the model predicts.
- `hv_fec_top.sv`, the packages and the interfaces have
  no line or branch points, because Verilator counts none for instances and
  continuous assignments, which is all they hold. They are listed in
  `dv/coverage/no_points.txt`, and the option tie-offs of the top are checked
  at the ports by the options-off runs instead.
- The delayed soft sink of `tb_soft_delay` never lets `soft_out` fall far
  enough behind to reach the credit limit (13 beats at most). The stop on the
  credit is reached by `tb_soft_hold` and `tb_soft_backpressure`.
- The retimed encoder gearbox merges every offered beat into its accumulator,
  taken or not, which costs switching power but no function.
- Two review notes: the formal harnesses repeat their bank and descriptor
  set-up, and the old encoder RTL was not proved equal to the encoder with the
  shared descriptor queue (its old and new netlists were).
- The top's synthesis margin at full size moves with unrelated logic: +115 ps
  before window memory ECC on the encoder's K select into its rotators, +362 ps
  with ECC and +380 ps without it, with the encoder unchanged. Synthesis merges
  copies of that register. With the shared APB completer and interrupt unit in
  the register file, the same last-stage path fell from +315 to +170 ps.
- The layout build cannot have a frame with N ≤ m_s (memory at most 31, frames
  of 32 slots or more), so irregular frames of that kind run in the full build
  only.
- Four of the five irregular test profiles are corner cases rather than good
  codes (thinned rows, frame-end weight down to 4, and 38 4-cycles per slot in
  the layout one). The irregular 5/6 profile's BP curve flattens near FER
  1e-2, so its crossing moves by 0.02 to 0.05 dB with one frame error.
- Absent entries still read and write their window, history and bank words,
  which costs power but keeps every access pattern of a regular profile.
- Stage gating saves little for the 5/6 profile at N = 256 near its FER 1e-2
  point: frames there settle mostly in stages 6 to 10, and a frame of 256
  slots must settle by stage 7 to be skipped at all, so 2.56% of the
  stage-slots are skipped at 3.26 dB (17.80% at 3.50 dB). Short frames save
  most (see the table in the interface specification).
- A skipped stage zeroes its rotators' inputs rather than holding their last
  value, which costs one toggle at the frame boundary.
- The top-level and stage test models pass Verilator an empty hierarchical
  parameters file, a workaround for a defect of Verilator 5.052 that otherwise
  builds the parameterized stage into the top model a second time. It should go once Verilator links such blocks by itself.
- The full-size and options-off runs of the bonded block use the simulator and
  count no line coverage. The layout runs use a Verilator model, which starts
  from random values, so only the four simulator runs see X at the bonded
  block's ports.
- CI runs the Verilator lint on the layout bonded build only. The full-size
  and options-off bonded lints peak at 17.8 and 13.0 GiB, too much to share a
  24 GB machine with the rest of CI, so they were run alone, outside CI, and
  passed. slang and the design rules read every bonded build in CI.
- While the other lane has no slot in the shell, a lane takes up to 67 slots
  before its tready falls.
- The mutant table holds its two waived rows, and two more lines of the shell
  registers would give equivalent faults, so a later draw must leave them out.
- The simulator can report an internal fault under heavy load and start a run
  anew in a slower mode, which then outlasts the run's 900 s. It was seen only on
  a heavily loaded machine, and `tools/sim_run.sh` starts such a
  run once more.
- After a lockstep fault the bridge takes lane 1's pready in a transfer's
  access phase as lane 1's answer to that transfer, because an APB answer
  carries nothing else to tell it by. A lane 1 whose APB state was upset could
  answer a later transfer that way with data meant for another. The fault is
  flagged first, and lane 1's data should be taken as suspect from then on.
- The status merge counts the pairs whose error frame leaves before a lagging
  lane has framed them. In the block a lane owes at most one pair, because the
  instances start a pair only after the previous pair's last slot, so counts
  of two and three are reached by the lane test alone, whose instance model
  lets error frames run ahead.

Not run:

- Layout, equivalence after layout, formal proofs and gate-level simulation of
  the BCH codec.
- Layout at full size. The full-size design is synthesized with the stage built
  once and the top around it (`make synth`), see `syn/README.rst`.
- Gate-level simulation of the routed netlists, of the full-size build, and
  with timing. `make gate` simulates the synthesized layout-build netlist.
- Line and branch coverage of the full-size top-level model, which would double
  its build. A full-size coverage build run by hand hit the same points as the
  layout and options-off builds.
- A gate-level run of the bonded block with its two instances as netlists.
  `make gate` simulates the bonded shell's synthesized netlist around RTL
  instances.
