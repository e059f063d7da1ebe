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
make lint elab test
```

`make lint` runs Verilator `-Wall`, slang and the Verible format check on every
shipped build. `make elab` reads each build into synthesis and refuses latches,
combinational loops, undriven and multiply driven nets. `make test` runs the
self-checking tests and ends with one summary line. Known failing tests are
listed in `dv/known_issues.txt` with their reasons. `.ci/run` installs what it
needs and calls the same command.

## Results

Nothing is measured yet.
