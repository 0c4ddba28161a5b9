# tmg

tmg is a quantum-control signal processor IP in SystemVerilog. Hardware
threads compute timed play, frame and acquire operations ahead of time.
Per-lane timestamp queues release each operation so that it takes effect at
its exact sample, or flag it late and drop it. Output lanes drive eight
16-bit samples per clock (2.56 GS/s at 320 MHz) from NCOs, interpolated
envelopes and a mixer, and readout lanes demodulate eight tones from four
14-bit ADC samples per clock and wake threads with their results at a fixed
latency.

```
 AXI4-Lite ──┐                                          ┌─> tmg_lane x N_OUT ──> dac_data_o
 AXI4 (128) ─┤ tmg_host ── memory load ports            │   (tmg_tq, tmg_frame, 2x tmg_nco,
 sync_i ─────┘    │ registers, timebase                 │    tmg_env, tmg_mix)
                  v                                     │
  tmg_fetch ──> tmg_sched ──> tmg_exec ── timed inserts ┤
     ^  redirect   ^  events     │  ^ M                 └─> tmg_ro x N_RO <── adc_data_i
     └─────────────┼─────────────┘  │                        (tmg_tq, tmg_frame, 8x tmg_nco,
                   └──── tmg_fb <───┴──── results ────────── demodulation, weights, discriminator)
 trig_i ──────────────────┘  └──> m_axis (result records)
```

## Builds

| parameter | large | small |
|---|---|---|
| output lanes | 8 | 2 |
| readout lanes | 2 | 1 |
| threads | 8 | 4 |
| instruction memory | 64 KiB | 16 KiB |

Both are parameter sets of `tmg_top` (file lists `rtl/tmg_large.f` and
`rtl/tmg_small.f`). The ports, registers, memory map, bundle encoding and
every datapath format are specified in `doc/interface.rst`. Software uses
`sw/tmg_regs.h`.

## Features

- Eight event-activated hardware threads with their own registers, issuing
  one 128-bit bundle per cycle, switching threads in zero cycles.
- A priority manager that guarantees each thread its programmed share of
  issue slots in every 64-cycle window and refuses a share table that sums
  past 64.
- 48-bit timestamped play, frame, acquire and timer operations, released by
  32-entry sorted queues per lane and flagged late when they cannot be on
  time.
- 16 phase-coherent frames per output lane with closed-form start phases,
  phase-continuous frequency changes and exact virtual-Z steps.
- Two pulse slots per output lane with per-sample allocation, linear
  envelope interpolation by 1 to 16 and double-buffered waveform banks.
- Readout of eight tones per lane with weighted integration, a linear
  discriminator per tone, result branches and a result stream.

## Running the tests

CI runs `bash .ci/run`, which installs what it needs and runs

    make lint test elab

`make unit UNIT=<name>` runs one unit testbench from `dv/unit/`. The tools
that run each step, and their versions, are listed in `tools/README.rst`.

`make pnr` is not part of CI. It is meant to take the small build whole and
the large build unit by unit (`tmg_lane`, `tmg_ro` and the sequencer core)
from one configuration in `syn/`.

## Measured results

No target has been measured yet. Each figure will name the make target that
measured it.

## Known issues

- The top-level testbench and the comparison against the reference model
  are not complete.
- `make coverage`, `make formal`, `make mutants`, `make feedback`,
  `make purity`, `make power`, `make synth` and `make pnr` are not yet
  filled in and fail when run.
