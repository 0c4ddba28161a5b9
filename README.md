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
 sync_i ─────┘    │ registers, timebase                 │    tmg_env, tmg_mix, tmg_pd)
                  │                                     │   tmg_xt: mixer words between lanes
                  v                                     │
  tmg_fetch ──> tmg_sched ──> tmg_exec ── timed inserts ┤
     ^  redirect   ^  events     │  ^ M                 └─> tmg_ro x N_RO <── adc_data_i
     └─────────────┼─────────────┘  │                        (tmg_tq, tmg_frame, 8x tmg_nco,
                   └──── tmg_fb <───┴──── results ────────── demodulation, weights, discriminator)
 trig_i ──────────────────┘  └──> m_axis (result records)
```

## Status

Commit 9f55fb3 is release 1.0 of tmg. It holds the large and the small
build with every feature of that release, and every release check passed
on it: `bash .ci/run` on a clean clone, `make pnr` as one command, `make
synth`, `make synth-small`, `make netlist` and `make power`.

Since the release, the register banks that an idle lane still clocked
(queue entries, the frame unit's banks, the envelope slots' control, the
lane's output register and the readout lane's word control) sit behind
clock gates, and `make power` measures the readout lane too. The layout
settings balance the blocks' clock trees across their gates and time their
ports from their own trees. The predistorter of the requirements' later
work (per-lane predistortion for line response and crosstalk) is built
into every output lane with its crossbar and registers. Its products,
sums, rounding and saturation sit in kept modules of one output sample
each (`tmg_pd_sample`). Every signal between the host, a lane and the
crossbar leaves a register, so a `PD_COMMIT` write is taken a cycle after
it is presented, with its effect on the DAC words unchanged. Every memory
answers the host memory port from registers, a cycle later, and every
output of the lane and readout lane blocks comes from a register.
Predistortion is not yet a release (Known issues).

A review of the laid-out design against the interface manual and the
constraints found faults that are mended in the RTL and the constraints
(Design review, Review of the laid-out design). A frame operation on a
readout tone acts at its own sample inside a window's words, any number of
them a word, and a late one reaches only the plays and acquires that leave
the queue after it. The fetch unit serves threads in loops their shares,
with any number of taken branches a pass. The queue checker counts
identical entries. The synchronized reset, the unit ports and the paths
that cross two units are timed in every layout run. Every test of `make
test` passes on this RTL but the one listed in `dv/known_failing.txt`,
and its synthesis and layout runs are those of Measured results. Missed
targets and other limits are listed under Known issues, and each measured
figure names the make target that gave it.

## Builds

| parameter | large | small |
|---|---|---|
| output lanes | 8 | 2 |
| readout lanes | 2 | 1 |
| threads | 8 | 4 |
| instruction memory | 64 KiB | 16 KiB |

Both are parameter sets of `tmg_top` (file lists `rtl/tmg_large.f` and
`rtl/tmg_small.f`). The ports, registers, memory map, bundle encoding and
every datapath format are specified in the interface manual
(`doc/interface.rst`). Software uses
`sw/tmg_regs.h`.

## Features

- Eight event-activated hardware threads with their own registers, issuing
  one 128-bit bundle per cycle, switching threads in zero cycles.
- A priority manager that guarantees each thread its programmed share of
  issue slots in every 64-cycle window and refuses a share table that sums
  past 64.
- 48-bit timestamped play, frame, acquire and timer operations, released by
  32-entry sorted queues per lane and flagged late when they cannot be on
  time. Times compare modulo 2^48, so the block runs through the wrap of
  the timebase, and a timebase load (at once or on `sync_i`) is judged
  exactly from the cycle it takes effect.
- 16 phase-coherent frames per output lane with closed-form start phases,
  phase-continuous frequency changes and exact virtual-Z steps.
- Two pulse slots per output lane with per-sample allocation, linear
  envelope interpolation by 1 to 16 and double-buffered waveform banks.
- Readout of eight tones per lane with weighted integration, a linear
  discriminator per tone, result branches and a result stream.
- Clock gates on the queue entries, frame banks, NCO, envelope, mixer and
  predistorter registers of every output lane, on the queue, frame banks,
  tone datapaths and word control of every readout lane, and on every
  memory. An idle lane clocks only its timebase copies and a few hundred
  flags, and a memory is clocked only in cycles with a read or a write.
- An AXI4 memory port that streams write and read bursts at one beat per
  cycle into the instruction, waveform and weight memories.
- Predistortion in every output lane: a 16-tap FIR with four pre-cursor
  taps over the lane's own samples and two 4-tap crosstalk terms over the
  mixer words of two other lanes, with coefficient sets committed at an
  exact word, a sticky clip flag, and a fixed latency of 5 cycles, so
  output lanes release their entries 21 cycles ahead of their words.

## Running the tests

CI runs `bash .ci/run`, which installs Python and NumPy where they are
missing and then runs the line below, with `-j` set to the number of cores
and `-k`. The simulator, lint, formal and synthesis tools must already be
installed. The Tools manual (`tools/README.rst`) lists them with their
versions.


    make lint test elab coverage formal mutants

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, on both builds with their checkers bound under the top-level testbench, and on every unit testbench, waivers in `rtl/lint/` and `dv/lint/` |
| `make test` | unit testbenches in `dv/unit/`, top-level cases in `dv/tests/cases/`, seeded random programs of both builds (`dv/gen/`, seeds in `dv/tests/random_seeds.txt`), directed host tests on both builds, the model's own checks and the measured targets below, with every top-level run compared word for word with the reference model in `dv/model/` |
| `make elab` | synthesis lint of both builds for latches, loops and undriven or multiply driven nets |
| `make coverage` | line and branch coverage under Verilator of the tests of `make test`, except the model's checks and the measured targets |
| `make formal` | SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the 34 planted faults of `dv/mutants/table.csv`, deliberate test bugs applied to copies of the tree, against their tests |
| `make feedback`, `make purity`, `make share`, `make feedback-spent`, `make pd-worth` | the measured targets, also run by `make test` |
| `make power` | flop toggles and report_power of an idle and a playing lane, of a lane playing through a non-identity predistorter set, and of an idle and an acquiring readout lane, outside CI |
| `make synth`, `make synth-small`, `make pnr`, `make netlist` | synthesis, layout and netlist checks, outside CI (Implementation manual, Flow) |

`make unit UNIT=<name>` runs one unit testbench, and `SEED=<n>` (default
1) gives a bench that draws random stimulus other stimulus.
`make build/test/case/<name>.result` runs one top-level case,
`make build/test/directed/<name>.result` one directed test (`directed-small`
for the small build, names from `python3 dv/run_case.py --list`) and
`make build/test/random/<seed>.result` one random seed, named in full as
in `dv/tests/random_seeds.txt` (for example `large-401-host-abort`). Each
writes `pass` or the reason for its failure into the result file, a
summary into the log beside it, and the simulator's log into the folder of
the same name. Tests that are known to fail are listed with their reasons
in `dv/known_failing.txt`. They still run, and `make test` reports them
without failing. Run alone, `make feedback-spent` exits with an error,
because its second figure (`target/feedback-spent-full`) is one of them.

`make pnr` lays out the large build unit by unit (`tmg_lane`, `tmg_ro`,
`tmg_fetch`, `tmg_sched`, `tmg_exec`, `tmg_host`, `tmg_fb`, `tmg_xt`) and the small
build whole, but hierarchically, because laid out flat its million cells
outgrew the 24 GB of the build machine in two attempts. The lane and readout
lane are hardened as blocks by their own unit runs, which also write each
block's abstract and timing model. The small build's top, with fetch,
scheduler, exec, host, feedback and their memories flat, is synthesized with
the blocks as black boxes and then placed and routed with two lane blocks
and one readout block as macros. All runs take `syn/config.mk` and
`syn/tmg.sdc`, and each routed netlist is proved equal to its RTL, the top's
with the blocks compared at their pins. The large build, about three million
cells, is too large to lay out whole.

## Measured results

| figure | requirement | measured | target |
|---|---|---|---|
| feedback, eighth thread with seven busy | at most 48 cycles | 39 cycles | `make feedback` |
| feedback, last of eight simultaneous wakes | at most 48 cycles | 46 cycles, 47 when each thread runs `wait` before its result branch | `make feedback`, cases `wake_eight`, `wake_eight_wait` and `pd_wake_eight` |
| feedback, woken thread without share beside seven busy threads (shares summing to 56) | at most 48 cycles | 39 cycles, latest of eight window phases | `make feedback-spent` (test `target/feedback-spent`) |
| feedback, woken thread that has spent its share of 1 in a window's first cycle, the other threads holding 63 in loops (shares summing to 64) | at most 48 cycles | 103 cycles with the result's event in the last cycle of the window before, 101 with it in window cycle 1 (missed, see Known issues) | none, measured by cases outside the suite |
| feedback, woken thread that has spent its share of 8 (shares summing to 64) | at most 48 cycles | 88 cycles, latest of eight window phases (missed, see Known issues) | `make feedback-spent` (test `target/feedback-spent-full`) |
| SFDR, full-scale tones across the band | at least 90 dBc | 107.8 to 118.9 dBc with identity coefficients, 93.1 to 118.8 dBc through the line equalizer of `make pd-worth` with a crosstalk term on one lane, on commit 07302f2 (Verification manual, Purity with the predistorter) | `make purity` |
| error against the double-precision model with the same coefficients | at most 1.5 LSB rms | 0.23 to 0.31 LSB rms with identity coefficients, 0.66 to 0.95 LSB rms through the line equalizer, on commit 07302f2 | `make purity` |
| share, 100,000 saturated cycles | k issues in every window | met in every window (0 of 43,764 thread windows short) | `make share` (test `target/share`) |
| share, threads in loops | k issues in every window | met in every window of 42 loop configurations a build (case A 50 of 50 and case B 64 of 64 at either alignment), and in a mix over 100,032 cycles with shares summing to 64 (0 of 12,484 thread windows short in the large build, 0 of 4,650 in the small) | `make share` (tests `target/share-loops`, `target/share-loops-small`) |
| event to first dispatch | within 4 cycles | at most 2 cycles for up to two wakes at once, and 1 to 8 cycles for the first to eighth of eight at once (fifth to eighth missed, see Known issues) | `make share` (test `target/share`) |
| idle to playing lane, flop toggles per cycle | at most 3% | 0.134% (5.25 against 3,923.1), identity coefficients | `make power` |
| report_power, playing and idle lane, typical corner | recorded | 44.74 mW and 4.58 mW (release 1.0: 39.22 mW and 9.21 mW without the bank gates and the predistorter) | `make power` |
| idle to predistorting lane, flop toggles per cycle, and its report_power at the typical corner | at most 3%, and recorded | 0.094% (5.25 against 5,594.7) and 49.84 mW, with a 16-tap line equalizer and one crosstalk source on a playing lane | `make power` |
| idle to acquiring readout lane, flop toggles per cycle | at most 3% | 0.049% (3.25 against 6,598.1) | `make power` |
| report_power, acquiring and idle readout lane, typical corner | recorded | 35.60 mW and 1.55 mW | `make power` |
| host memory port, 256-beat bursts | one beat per cycle | 255 cycles from first to last beat, writes and reads, both builds | `make test` (tests `directed/mem_rate` and `directed-small/mem_rate`) |
| predistortion, modelled line and coupling path (Verification manual, Predistorter) | none given | far-end error 32.3 dB lower with the own taps (1,038.9 to 25.2 LSB rms on DRAG-like pulses, 1,978.1 to 47.9 on 16 tones), aggressor at the victim 14.1 dB lower with the crosstalk term (111.5 to 21.9 and 213.0 to 41.9 LSB rms), in NumPy with the bit-exact model | `make pd-worth` |
| line and branch coverage | 90% | 99.5% lines (4,261 of 4,281), 97.9% branches (1,006 of 1,028), 73 of 73 cover points, every random seed counted | `make coverage` |

The figures of `make test` and `make coverage` in this table were
measured by `bash .ci/run` on commit c92736d, whose RTL is that of the
present main. In that run `make test` passed 344 of its 345 tests, the one
failure being `target/feedback-spent-full` (listed), `make formal` proved
16 of 16, and `make mutants` killed 32 of the 34 planted faults with the
other two waived. The power figures were measured by `make power` on
commit 2e4149c, whose RTL is that of the present main.

`make synth` synthesizes the large build whole, 3,956,908 cells meeting
320 MHz in the layout estimate with 94 ps to spare, in 10 min 50 s with a
peak of 21.0 GB, and `make synth-small` the small build, 1,251,693 cells
with 14 ps to spare, in 2 min 44 s and 6.8 GB. Every unit meets the
estimate, the crossbar by 1 ps. `make netlist` runs the chain case on the
small build's synthesized netlist against the model and leaves reset with
every control output known, and passes.

The present RTL was laid out run by run (`make pnr-<run>`), never two runs
of more than 300,000 cells at once: the lane and readout lane blocks, the
small build's top with two lane blocks and one readout block as macros,
and the six other units of the large build. Every run routes with no DRC
violation and no slew, capacitance or fanout violation, meets setup, hold,
recovery and removal at the slow (WC) and the fast (BC) corner, and ends
every equivalence job equal. Each row names the commit of the run. The
RTL and the settings that each run reads are those of the present main.

| run | commit | setup, WC (ps) | hold, worst corner (ps) | hold buffers | equivalence jobs |
|---|---|---|---|---|---|
| `make pnr-tmg_lane` | 1bebc47 | +185.9 | +33.6 (BC) | 13,882 (3.0%) | 13 of 13 equal |
| `make pnr-tmg_ro` | 56b5626 | +266.7 | +12.9 (BC) | 8,490 (1.6%) | 6 of 6 equal |
| `make pnr-small` | 323c6c2 | +229.7 | +18.3 (BC) | 4,968 (2.7%) | equal |
| `make pnr-tmg_fetch` | 836a1d4 | +99.0 | +32.3 (BC) | 6,094 (12.7%) | equal |
| `make pnr-tmg_sched` | f62317b | +158.1 | +33.0 (BC) | 877 (3.6%) | equal |
| `make pnr-tmg_exec` | 0aefcfb | +239.7 | +36.0 (BC) | 5,769 (19.2%) | equal |
| `make pnr-tmg_host` | 0aefcfb | +296.8 | +35.3 (BC) | 4,487 (10.4%) | equal |
| `make pnr-tmg_fb` | 0aefcfb | +252.3 | +34.1 (BC) | 9,860 (11.5%) | equal |
| `make pnr-tmg_xt` | 0aefcfb | +31.0 | +40.6 (BC) | 2,560 (9.7%) | equal |

The readout lane keeps its frame multipliers as modules of their own
(`tmg_frame_mul`), which the row's commit adds to the synthesis settings.
Without them its frame unit's job ran out of its hour with 864 compare
points open. Every block pin of the small build's top meets the slew
limit, the slowest at 189.0 ps of 320 (`make pins-small`). The lane's two
per-sample predistorter jobs took 3,331 s and 2,872 s of their hour on a
loaded machine. The worst path of
the lane and of the crossbar is one of the shared budgets of the crossbar's
select paths. The figures of each run, the clock trees and the power
breakdown are in the Implementation manual (`doc/implementation.rst`),
sections Results and Power.

## Known issues

- When the shares sum to 64 a window has no spare slot, so a woken thread
  that has already spent its share waits while any thread below its share is
  eligible, which can last to the end of the window. In one such case the
  thread's share is 1, spent by one bundle in a window's first cycle, the
  other threads hold 63 and run loops, and the result's event comes in
  window cycle 1. The thread's first bundle then issues 63 cycles after the
  event, and its conditional pulse comes 101 cycles after the last ADC word
  against the 48-cycle target. With the event in the last cycle of the window
  before, the pulse comes after 103 cycles, the latest of the event phases
  tried. No make target measures that case. Test
  `target/feedback-spent-full` of `make feedback-spent` measures a thread
  that spends a share of 8 after a timer wake, at eight phases of the
  window, and gets 88 cycles at the latest (listed in
  `dv/known_failing.txt`). With shares summing to 56, a woken thread without
  a share takes a spare slot and its pulse comes after 39 cycles (test
  `target/feedback-spent`). A thread with share 0 beside shares that sum to
  64, whose threads stay eligible, is not dispatched at all.
- With one dispatch per cycle, the k-th of k simultaneous wakes issues its
  first bundle k cycles after the event, so the fifth to eighth of eight
  wakes miss the 4-cycle figure of the share target (`make share`). Their
  conditional pulses still meet the 48-cycle feedback target (`make
  feedback`).
- Predistortion is not yet a release. Its closure runs passed on the
  present RTL run by run, on the commits of the layout table under Measured
  results, and not as one `make pnr` on one commit. The lane's two
  per-sample predistorter jobs took 3,331 s and 2,872 s of their 3,600 s
  on a loaded machine, so they can run out of their hour, although each
  variant synthesized alone is proved in about 8 s. `make synth` peaked at
  21.0 GB of the build machine's 24 GB, against 9.8 GB on earlier RTL,
  which leaves no room for another large run beside it.
- The equivalence checks of the small build's top and of the lane's envelope
  slot and interpolator run with their check of clock and reset logic off,
  so glitches on their clocks and resets are not looked for, because the
  reset synchronizer that drives the blocks' resets, and the slot's gated
  clock at the two modules' ports, stopped them without a verdict otherwise.
  Every equivalence pass holds within the settings that the Implementation
  manual lists (Equivalence, What a pass does not claim).
- The report_power figures are of the synthesized lane and readout lane
  with an ideal clock and no wire parasitics, and no routed netlist is
  simulated. `make netlist` runs on the synthesized netlist of the small
  build.
- The report_power figures come from the layout tool's `report_power`,
  because the stand-alone timing tool did not finish one report on the flat
  lane netlist in 40 minutes. The memories are fakeram macros. Their clock
  gates leave an idle lane no memory clock, but the library's leakage of the
  32 macros, 4.12 mW, is 90% of the idle lane's 4.58 mW, and no clock gate
  removes it. In the idle readout lane, the leakage of its eight weight
  macros, 1.03 mW, is 66% of its 1.55 mW (`make power`). A figure per
  qubit needs the real memories' library.
- The elaboration check warns on the registers in each build whose values
  reach a clock-gate enable (195 lines a build), because the gate is
  a black box to it. The check still passes, and simulation with the gates
  is bit-exact.
- Queue order is exact only while the queued times lie within 2^46 samples
  of one another. Times 2^47 or more apart cannot be ordered, and loads of
  about 2^47 samples can leave a late entry behind a head that is not due
  for hours (the interface manual, Known limits).
- The drop of a readout window cut by a timebase load reaches the threads
  within 24 cycles of the load, or later behind earlier drops of the lane.
  The model places the drop in the load cycle, so it takes 24 cycles off the
  margin of every entry that a thread released by such a drop dispatches
  until the thread is next woken. Random programs drop no window by a load,
  and the cases avoid `tnow` after such drops.
- The random generator stays clear of the feedback minimum and the release
  slack, and issues no `tnow`. Its timebase loads keep clear of the cycles
  in which their outcome changes. Host bursts are judged beat by beat at the
  access cycles that their handshakes give. The model knows only a lower
  bound on the cycle in which a thread halts, so the instruction memory
  bursts of the `host` seeds keep clear of the end of a run that no abort
  ends. The read-back after a program whose threads still run at its end is
  judged only after an abort. Only the seeds of the `overflow` and `illegal`
  profiles overflow the result FIFO or issue illegal bundles. The FIFO
  outcome is checked only where it does not depend on the cycles in which a
  record enters the FIFO and reaches the stream, which the model does not
  follow cycle by cycle.
- The model takes a readout lane's entry from the queue in its release
  cycle, and a late one in its insertion cycle, where the lane takes it a
  cycle later. The generator therefore keeps readout entries within the
  release limit, so no test backs up a readout queue, and the late frame
  cases keep 8 cycles or more from a release. A late frame operation in the
  word of an `acquire` that left the queue before it, with a later sample,
  is not tested.
- Random aborts are not aimed at release cycles. An abort in the release
  cycle of a frame operation on a readout tone is tested by case
  `ro_frame_abort_release` alone.
- No cover point marks a chain of 17 single-word windows or a loop pass
  with several taken branches, so the coverage figures do not show that the
  `tones` and `loops` seeds reach them.
- The model stops with an error where a thread reaches a bundle that the
  case does not load, because the interface manual gives instruction memory
  that was never written no content. The model places a timer's event no
  earlier than three cycles after its arm at its lower bound of the dispatch
  cycle, so case `timer_first_fire` shows that the play after such a wake is
  late, not the cycle in which the design fired the timer.
- The frame proofs cover the closed-form multiplier and the phase it gives
  against a running accumulator, not the frame unit's phase pipeline around
  it, which the frame unit testbench and every top-level test check against
  the model.
- Internal signal names follow the house form of source, destination,
  meaning and stage suffix only in part. Ports follow it.
- An idle lane still toggles copies of the timebase, 5.25 flops a cycle in
  the output lane and 3.25 in the readout lane, and clocks its queue limits
  and a few hundred flags on the free clock (`make power`, commit 258c8f2).
  The readout lane's two drop registers (156 flops) load in every cycle on
  the free clock, because the drops that a timebase load cuts are formed
  from the load strobe, which is combinational from `sync_i` and is kept
  out of every gate enable.
- Two of the 34 mutants are waived as equivalent without a formal proof,
  the most the table allows (rows 02 and 03 of `dv/mutants/table.csv` give
  the reasons). Row 03, a wrong reset value of the fetch unit's host error
  flag, survived once the unit answered the host from registers, because
  the flag reaches the port only after it has been loaded again. After rows
  were replaced, 16 of the first 30 rows are on control lines and 14 on
  datapath lines.
- The crossbar's unit synthesis meets the layout estimate by 1 ps, on the
  path from `pd_xt_source_i` to the pre-cursor sample (`make synth`,
  `tmg_xt`), and its layout meets setup by 31.0 ps on that path. `make
  power` measures one non-identity predistorter set, with one of the two
  crosstalk sources enabled.
- Paths that cross two unit boundaries without a register, the crossbar's
  select paths and the scheduler's grant paths into the fetch window, are
  timed on split budgets that add up to the cycle in the unit runs, and
  whole in the small build's top (Implementation manual, Constraints).
- The fetch unit's clock tree has 318.1 ps of skew (`make pnr-tmg_fetch`),
  because the tree clocks its memory macros behind their row gates well
  before its registers. The run meets every check, with 12.7% hold buffers.
  The sequencer units and the lane end at 32.3 to 36.0 ps of hold at the
  fast corner and the readout lane at 12.9 ps, under the 40 ps that the
  repair keeps in hand. The fetch unit's synthesis meets the layout
  estimate by 12 ps, but its slack with ideal clocks is -60.8 ps, on the
  unbuffered address nets of the instruction memory's eight macro rows.
- Every unit and block run times its `rst_n`, which there carries the
  synchronizer's output, as data, and `make corners-<run>` reports recovery
  and removal at both corners and fails the run on a violation.
- The rest of the requirements' later work is not built: baseband flux
  lanes, the link that shares results between chips, full-rate
  matched-filter readout and chirped frames.
