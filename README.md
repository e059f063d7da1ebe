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
 llr_in ──► hv_llr_ingress ─► hv_stage x 12 ─► hv_syndrome ─► hv_egress ─► dec_out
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
- Build options: encoder, statistics counters, shortening (all present by
  default). A layout build (`+define+HV_LAYOUT`) uses 48 symbols per slot and a
  maximum memory of 31.

## Layout

```
rtl/        design, file lists (hv_fec.f full build, hv_fec_layout.f layout build)
rtl/prim/   RAM wrapper, FIFO, skid buffer, macro simulation models
rtl/check/  bound assertion checkers
dv/         reference model, profile builder, testbenches, test inputs
doc/        interface specification, architecture, design review
sw/         register header
tools/      everything specific to the team's synthesis, simulation, layout and
            equivalence tools, and which tool runs each step
```

## Build and test

```
make lint elab test coverage
```

`make lint` runs Verilator `-Wall`, slang and the Verible format check on every
shipped build. `make elab` reads each build into synthesis and refuses latches,
combinational loops, undriven and multiply driven nets. `make test` runs the
self-checking tests and ends with one summary line. Known failing tests are
listed in `dv/known_issues.txt` with their reasons. `make coverage` merges the
line and branch coverage that every Verilator test run writes, measures it over
the shipped RTL, reports the test plan's cover points and fails below 90% of
lines or branches or on a missed cover point (see `dv/coverage/README.rst`).
`.ci/run` installs what it needs and calls the same command.

## Results

Each figure names the make target that measured it. Synthesis slack is the
synthesis tool's estimate with wires, clock tree and port buffers, at the ASAP7
slow corner and 3.125 ns.

| figure | result | target |
|---|---|---|
| input utilization, back-to-back 256-slot frames, random profiles, output ready (requirement: at least 98%) | 99.81% to 99.93% (scheduler and ingress) | `make test-sched` |
| decoder latency, LLR stream continuous within frames, output ready | 976 cycles on every frame checked, equal to the formula | `make test-tb_latency` |
| encoder throughput | one slot per cycle, back to back | `make test-enc` |
| fixed-point model against floating-point BP, 5/6 profile, FER 1e-2 (requirement: within 0.3 dB) | 0.078 dB | `make model-accuracy` |
| `hv_stage` at full size | 676,420 cells, 104,346 um2, slack +255 ps | `make synth-hv_stage` |
| `hv_encoder` at full size | 91,045 cells, slack +96 ps | `make synth-hv_encoder` |
| other units at full size | every unit meets 3.125 ns (least slack +30 ps, `hv_shift_net` alone) | `make synth-UNIT` |
| layout of `hv_stage`, `hv_regs`, `hv_frame_sched`, `hv_syndrome`, `hv_egress`, `hv_encoder`, `hv_cn_array` at 48 symbols and memory 31 | every net routed, no router DRC violation, setup and hold slack positive at both corners, routed netlist proved equal to its RTL | `make pnr-UNIT`, `make equiv-UNIT` |
| layout of `hv_llr_ingress` | fails: 1,151 router DRC violations at the pins of its register-file macros | `make pnr-hv_llr_ingress` |
| formal proofs | 11 of 11 pass (9 unbounded, 2 bounded) | `make formal` |
| mutants | 25 killed, 2 waived as equivalent, 1 survivor | `make mutants` |
| line and branch coverage of the shipped RTL (target: at least 90% of each, every cover point hit) | not yet measured in full: with the unit tests' data alone 99.63% of lines (802 of 805) and 99.63% of branches (532 of 534) after 20 exclusions; the top-level tests' data and cover points are missing | `make coverage` |

Layout runs at 48 symbols per slot and a maximum memory of 31, unit by unit
(one `hv_stage` alone, the other units separately), from one config and SDC in
`syn/`, because even the reduced twelve-stage block is far past the size of one
layout run. The full size goes through `make synth` only.

## Not yet done

- `make coverage` fails until every Verilator test run writes its coverage
  data, and the top-level tests have not yet run with coverage.
- `make pnr` fails on `hv_llr_ingress`, whose macros do not route clean.
  The gate-level test and the start-from-X check are not run yet. The
  full-size design is synthesized with the stage built once and the top
  around it (`make synth`); see `syn/README.rst`.
- The mutant run is not part of CI while one mutant survives.
- Known failing tests and weaknesses are listed in `dv/known_issues.txt`.
