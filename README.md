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

    make lint test elab coverage formal mutants

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint/` |
| `make test` | unit testbenches in `dv/unit/`, top-level cases in `dv/tests/cases/` compared word for word with the reference model in `dv/model/`, and directed host tests on both builds |
| `make elab` | synthesis lint of both builds for latches, loops and undriven or multiply driven nets |
| `make coverage` | line and branch coverage of the same tests under Verilator |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the 30 planted faults of `dv/mutants/table.csv` against their tests |
| `make feedback`, `make purity`, `make share`, `make power` | the measured targets below |
| `make synth`, `make pnr` | synthesis and layout, outside CI (`doc/implementation.rst`) |

`make unit UNIT=<name>` runs one unit testbench. The tools that run each step,
and their versions, are listed in `tools/README.rst`. Tests that are known to
fail are listed with their reason in `dv/known_failing.txt`, run, and
reported without failing the target.

`make pnr` lays out the design unit by unit (`tmg_lane`, `tmg_ro`, the
sequencer core as `tmg_fetch`, `tmg_sched` and `tmg_exec`, then `tmg_host`
and `tmg_fb`) from one configuration and constraint file in `syn/`. Both
builds are far past 40,000 cells, so neither is laid out whole.

## Measured results

| figure | requirement | measured | target |
|---|---|---|---|
| feedback, eighth thread with seven busy | at most 48 cycles | 34 cycles | `make feedback` |
| feedback, last of eight simultaneous wakes | at most 48 cycles | 41 cycles, 42 when each thread runs `wait` before its result branch | `make feedback`, cases `wake_eight` and `wake_eight_wait` |
| SFDR, full-scale tones across the band | at least 90 dBc | 107.8 to 118.9 dBc | `make purity` |
| error against the double-precision model | at most 1.5 LSB rms | 0.23 to 0.31 LSB rms | `make purity` |
| share, 100,000 saturated cycles | k issues in every window | met in every window | `make share` |
| event to first issue | within 4 cycles | at most 3 cycles | `make share` |
| idle to playing lane, flop toggles per cycle | at most 3% | 0.16% (5.25 against 3,331.65) | `make power` |
| line and branch coverage | 90% | 99.1% lines, 97.1% branches, 12 of 12 cover points | `make coverage` |

Every unit laid out alone (`tmg_lane`, `tmg_ro`, `tmg_fetch`, `tmg_sched`,
`tmg_exec`, `tmg_host`, `tmg_fb`) meets 320 MHz at the slow and fast corners
with every net routed, no router DRC violation, and a routed netlist proved
equal to its RTL (`make pnr`). The figures are in `doc/implementation.rst`.

## Known issues

- `make power` records no report_power totals: the timing tool did not
  finish a power report on the flat lane netlist in two attempts (ten and
  twenty minutes), so the target fails after printing the toggle ratio.
- The synthesized netlist has not been run through a top-level test or
  started from X to check that every control output leaves reset known.
- The small build's sequencer core at four threads has not been laid out
  on its own.
- Two of the 30 mutants are waived as equivalent without a proof
  (`dv/mutants/table.csv` gives the reasons).
- An idle lane's queue keeps three registered limits that follow the
  timebase, so an idle lane toggles about 3 flops a cycle more than its
  timebase copy.

- The small and large builds miss 320 MHz in synthesis's layout estimate
  (224 ps and 276 ps short, measured by `make synth-small` and `make synth`
  before the last round of path fixes in the readout accumulator, the slot
  allocator and the mixer, and not measured again since). Every unit laid
  out alone meets it (`make pnr`). NCO stage 3 holds a multiply and two adds
  in one stage, one add over the budget; a fix was tried and reverted
  because it made the lane worse.
- The queue proof is bounded at depth 7. Deeper runs did not finish within
  the time-out.
- For up to two cycles after a timebase load the queues judge release and
  lateness against the timebase they predicted, so a load that moves the
  timebase backwards can release an entry early.
- Time comparisons in the slot and window logic do not handle the wrap of
  the 48-bit timebase (after about 30 hours).
- Fetch weights its arbitration by share only coarsely: among threads with
  equal window levels, those with a nonzero share go first.
- The host memory port takes a waveform beat every two cycles and serves
  read beats one at a time.
