# Morwong-PHY

Morwong-PHY is the training and drift-tracking controller of a two-channel
LPDDR4X-4266 PHY. Two copies of the training engine run in lockstep, two
cycles apart, and a registered comparator checks every command, trim write,
status bit and a state signature of each engine. Every trim is stored with
SECDED in a shadow bank per channel for every frequency set point and in an
active bank that drives a registered trim bus. A mismatch or an uncorrectable
word puts the block into a safe state with the set point's default trims.

```
 APB4 ──► mrw_apb_regs ── config, MR table, default table ──┐
             │  ▲                                           │
             ▼  │ shadow window                             ▼
        mrw_trim_store  (shadow bank per channel, SECDED,   mrw_lockstep
             ▲  │        scrubber)                          │  engine A ──► command port
             │  ▼ bulk load, mirror                         │  engine B (two cycles late)
        mrw_trim_driver (active bank, decoders, gating) ◄───┤  registered comparator
             │  trim bus (decoded, registered)              ▼
             ▼                                         mrw_safe_state ──► fault, irq
     PHY delay lines, Vref DACs
 DFI ◄──► mrw_dfi_ctrl (init and frequency change, phyupd, ctrlupd, windows)
 responses ──► mrw_lockstep: mrw_rsp_filter copy A ──► engine A
                             mrw_rsp_filter copy B ──► engine B (two cycles late)
```

Each engine (`mrw_train_engine`) holds the micro-programmed sequencer
(`mrw_train_seq` with the control unit `mrw_seq_ctrl`, `mrw_seq_issue`, `mrw_seq_units`
and `mrw_seq_osc_fix`),
the eye search (`mrw_eye_search` with `mrw_eye_ctrl` and `mrw_eye_units`), the
Vref grid search (`mrw_vref_search`), the pattern unit (`mrw_pattern`) and the
drift tracker (`mrw_drift_track` with the divider `mrw_osc_div`).

## Parameters

| Parameter | Range | Default |
|---|---|---|
| `NUM_CH` | 1 to 4 | 2 |
| `LANES_PER_CH` | 1 to 4 | 2 |
| `TAPS_PER_UI` | 32 to 256 | 64 |
| `NUM_FSP` | 2 to 8 | 4 |

## What works

- APB4 register file with one wait state, PSLVERR on every refused access, two
  per-set-point register blocks, interrupts, and the MR and default tables stored with
  SECDED. `SBE_COUNT` counts every corrected word. `sw/mrw_regs.h` is the C register
  header.
- Shadow trim store with one RAM bank per channel behind the RAM wrapper (SRAM macros in
  the macro build), an init sweep, a per-bank arbiter, parallel bulk loads, repair of an
  uncorrectable word, and a background scrubber of the shadow banks and of the default
  and MR tables. The table scrubber reads, decodes and writes back in three cycles and
  drops its write-back when another write reached the word in between, and an APB table
  read writes its correction back one cycle after the read under the same rule.
- Trim driver with the active bank, a decoder per word with in-place correction, a
  registered trim bus, and poisoned words: an uncorrectable word is never rewritten by a
  delta, training write or correction, and the bus holds until a load replaces it.
  Whole-lane deltas inside granted windows update the lane's offset word in the same
  cycle and saturate at the ends of the delay range.
- Training of every step, run per channel: CA training, write leveling, read gate, read
  DQ deskew, read 2D (receiver Vref per lane by per-bit delay), write DQ eye through MPC
  FIFO writes and reads, write 2D (DRAM write Vref by per-bit delay), the oscillator
  baseline and the closing pass (gate re-centre and oscillator correction), each with
  its `STEP_EN` bit and a per-step cycle limit. A restore runs the Vref MRWs and the
  closing pass.
- Eye search with P-pass majority votes, coarse runs of at least F taps, fine edge
  scans, centres with UI carry at any taps per UI, and rescans at half the coarse step
  for every unit without a qualifying run. 2D search over a coarse and a fine Vref grid
  with a one-time repeat at half the delay step.
- Pattern unit with PRBS7, PRBS15 and aggressor-victim FIFO data per DQ, and per-unit
  checks of calibration, FIFO, CBT and write-leveling responses.
- Owed-response filter: responses still owed when a job is stopped are consumed before
  the channel's next command, and a FIFO write cut by a stop is finished on the port.
  The port's latency bound is the set point's `STEP_LIMIT`. A channel given up after
  stale responses drains until it has been quiet for that bound (with a cap on how long
  traffic can extend it), every beat in the drain is consumed and flagged, and a command
  left on offer by a stop is stale whenever it is taken, so a late response is never
  taken for a later command. Each engine has its own copy inside the lockstep, so its
  outputs are compared and its state is folded into the signature like any engine
  state. A fault clear that meets a difference between the copies drains every channel
  and resets both copies before the fault falls, with no block reset.
- Drift tracking: DQS oscillator measurements in phyupd windows, overlapped across the
  channels (each channel starts, waits its run time and reads on its own), a restoring
  divider, plausibility window and baseline flag, lane steps clamped to 4 taps, phyupd
  time-out, retry and counter, a registered ctrlupd acknowledge with a pending step,
  and read-gate tracking with one pending step per lane, which asks for a phyupd window
  of its own once a step has waited `OSC_CFG.GATE_WAIT` cycles. The closing pass of a
  job hands each re-centred channel to gate tracking and ends with one overlapped
  oscillator correction of all channels. The reference model predicts
  every oscillator and gate step, and a scoreboard checks each lane operation on the
  trim bus in every drift test.
- The shadow banks run on the SRAM macro's model in the simulator at every bank size
  (test lines with the `macros` flag), and the device model scales a channel's skews,
  eye widths and jitter with each set point's data rate, so one run trains and switches
  set points at 4266, 1600 and 533 MT/s.
- DFI unit, lockstep, safe state and recovery commands as before: first init and
  frequency change, job selection, restore, two engines two cycles apart, defaults on
  the whole trim bus within the latency limit, training-mode exits and default Vref MRWs
  after an abort.

## Running

```
make lint       # Verilator -Wall and slang: default build, macro build, four parameter corners
make test       # every line of dv/tests/tests.txt (and the lists it includes) in the simulator,
                # `vlt` lines also in Verilator, on the shared models in build/vlt
make elab       # synthesis lint: no latch, loop, undriven or multiply driven net
make all        # the three above
make formal     # SymbiYosys proofs of the invariants (dv/formal)
make mutants    # the deliberate test bugs of dv/mutants/mutants.tsv, each on a copy of rtl/
make coverage   # line and branch coverage of the RTL under Verilator, 90% each, over every
                # list, and the checkers' cover points, each hit or waived
make coverage-models  # only the Verilator models of make coverage
make centering  # trained centres of 200 seeded channels against the true eye centres
make synth      # synthesis and timing of the default build at the ASAP7 slow corner
```

The Verilator models are built once, with coverage counting on, into `build/vlt`.
`make test` runs the `vlt` lines on them and keeps their counts, and `make coverage`
reuses both and runs only the remaining lines. Runs start longest first, by the times
of the previous run in the same output folder.

CI runs `.ci/run` on a clean clone. It runs three lanes side by side, `make all
coverage`, `make coverage-models` and `make formal mutants centering`, prints the log
of each once all have ended, and ends with the test summary line. `make
coverage-models` builds the models that only the coverage target uses (the macro build
of the top level) while the test target runs, and the proofs, mutants and centring
runs need no Verilator model, so they start at once. The centring statistic has a
target of its own because its 100 runs take about 25 minutes of processor time, too
long for `make test`.

The tools that run each step, their versions and their command lines are
described in `tools/README.rst`.

## Results

Figures from the make target named in each row, on this repository's default build
unless stated.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Initial training of one set point | at most 600,000 cycles | 241,144 cycles (`train_time`, P = 1); 182,281 to 424,878 over the 100 centring runs, median 282,924 | `make test`, `make centering` |
| Trained centres within 2 taps of the true centre | 95% of 200 channels | 198 of 200 (99.0%); the misses are channel seeds 100015 and 100088 (write leveling on the next clock period, see known issues). TAPS_PER_UI 256 at 4266 MT/s with P = 7: 117 of 200 (58.5%, missed), measured before this round's tracker and filter changes, with the eye search unchanged since | `make centering`; at TAPS_PER_UI 256 with `CENTERING_FLAGS="--plusargs='-GTAPS_PER_UI=256 +PASSES=7'"` |
| Drift residual at 1 tap per 20,000 cycles, drift running through training | within 3 taps of the true centre from `dfi_init_complete` on | write DQ and gate, worst over the run: NUM_CH 4 3.0 and 2.5 taps, TAPS_PER_UI 256 at 533 MT/s 1.0 and 2.5 (met); default build seed 1 4.0 and 2.5, TAPS_PER_UI 256 at 4266 MT/s 4.0 and 2.5 (write DQ missed, see known issues). Tracking alone from the end of training (`drift_follow`): write DQ 1, gate 2 taps in all four builds | `make test` (`drift_residual`, `drift_follow`) |
| Mismatch or failing decode to defaults on the whole trim bus | at most 64 cycles | 7 cycles worst over the engine, response-filter and store upsets | `make test` (`fault_*` lines) |
| Setup slack at the ASAP7 slow corner, 1.875 ns | no negative slack | -11.9 ps worst, 5 failing endpoints (missed, see known issues) | `make synth` |
| Cells and area of the default build | | 114,948 cells (17,758 registers), 17,870 um2, 2 SRAM macros (fakeram7_256x32) | `make synth` |
| RTL line and branch coverage | 90% each, over every list | 97.82% of lines, 97.61% of branches over every list; 214 of 223 runs merged, the 7 macro-build lines and `train_stall` seed 16 fail under Verilator and are left out (see known issues); exclusions in `dv/coverage/exclusions` | `make coverage` |
| Cover points of the test plan | every point hit or waived | 52 of 54 hit, 2 waived with reasons (`dv/coverage/cover_waivers`) | `make coverage` |
| Invariants proved | four invariants | all unbounded: lockstep (k-induction, k = 4, 350 s in CI), window (k-induction, k = 3), decode and poisoned words (k-induction, k = 2), drift step (PDR), delta size (k-induction, k = 2), SECDED (exhaustive); see `doc/formal.rst` | `make formal` |
| Mutants | every one killed, proved equivalent or waived (at most two) | 28 of 30 killed, 2 waived (M41, M44), no open survivor | `make mutants` |
| Test suite | all pass | 306 list lines, 364 runs with the Verilator ones: 361 passed, 0 failed, 3 expected failures (`drift_residual` seeds 1 and 3, `rate_switch` seed 2, see known issues) | `make test` |
| CI time, clean clone on eight cores | under 45 minutes (hard limit 120) | 57 minutes (missed, whole run 3,400 s): lane `make all coverage` 3400 s, lane `make coverage-models` 1,618 s, lane `make formal mutants centering` 1,460 s (lockstep proof 350 s, mutants and centring after it). The top-level Verilator compile, about 27 minutes, sets the floor | `.ci/run` |

## Known issues

Each line is a feature not yet built, a missed or unmeasured target, or a weakness.

- Setup timing is not met: `make synth` reports -11.9 ps worst slack and 5 failing
  endpoints, from the divider of the closing pass's oscillator correction
  (`u_osc_fix.u_div_now`) into its control register in both engines, and from the
  sequencer control register into an active-bank word. Three rounds of RTL fixes took
  the figure from -59.8 ps and 22 endpoints (table scrubber), then -41.7 ps (trim-driver
  deltas and the tracker's divider), then -109.7 ps after integration (APB table
  correction) to this. Results move by tens of picoseconds between small RTL changes.
- The drift residual target (3 taps from `dfi_init_complete` on, with the drift running
  through training) is missed in two `drift_residual` lines, both expected failures:
  TAPS_PER_UI 256 at 4266 MT/s (seed 3), write DQ 4.0 taps over the run and 3.0 at
  `dfi_init_complete`, and the default build at seed 1, write DQ 4.0 taps on one bit of
  channel 0. In both, a bit leaves training up to 3 taps from its centre and the
  lane-wide oscillator step adds a tap; oscillator tracking follows only changes of the
  delay, so it cannot remove a training error. Seed 1 passed at 3.0 taps before
  testbench processes were added, which changed the simulator's random draws of that
  seed. Gate residual is 2.5 taps in every build, and NUM_CH 4 and TAPS_PER_UI 256 at
  533 MT/s meet the target.
- Trained centres at TAPS_PER_UI 256 and 4266 MT/s miss the 2-tap figure: with P = 7,
  117 of 200 channels (58.5%) in `make centering` at that build, misses of 3 to 6 taps,
  worst in write leveling (`rate_switch` seed 2 is an expected failure). The device
  model's jitter reaches 8 taps there, and the edge rule takes the first window of F
  passing votes wherever it falls in the band where votes pass by chance. Taking each
  edge from the passes counted over its fine scan is the proposed fix (design review
  DR-34); it changes the specification, the reference model and the eye search together
  and is not built.
- A training at TAPS_PER_UI 256 and 4266 MT/s took 652,630 to 911,681 cycles with P = 7
  (median 764,090) in that centring run, above the 600,000-cycle budget that the
  requirements set for the default build.
- Write leveling can lock onto the next clock period's transition when jitter gives that
  high run more coarse points (2 of 200 channels in `make centering`); the reference
  model picks the same word, so this is the specified largest-run rule applied to
  periodic feedback.
- A late beat that breaks the port's latency bound after its channel has left the drain,
  while a later command of that channel is owed, is passed on as that command's
  response; `RSP_ERR` is set only when the surplus response arrives. The block cannot
  tell the two apart without a tag. An offer that the port never takes blocks a fault
  clear's filter reset.
- The fault clear's resynchronisation controller is kept once and is not in a
  signature, so an upset of it is not detected.
- The table-scrub hazard lines (`scrub_race` with `+HAZARD`) also pass on the
  one-cycle scrubber, so only `make synth` tells the two apart. No line drives the
  engine MR read into the scrub step or repairs an active-row word with the fault
  latched during a step.
- `rsp_held_clear` holds a gate probe across the fault clear; the CBT pattern of the
  review case is not run.
- A restore job stopped by its step limit gets no `TRAIN_STATUS`, no default load and
  no recovery commands, while the specification's recovery paragraph says every job
  stopped by a step limit is followed by recovery commands and gives no status or
  reload for that case. The difference was found by reading and has no test.
- The lockstep proof holds for a netlist in which every undefined RTL value is zero in
  both copies; with them free, its induction fails. Its whole-state invariant has no
  simulation twin, and the pairing of flops relies on their instance names. The
  drift-step proof runs at one channel, so overlapped measurements are checked in
  simulation only.
- Mutants M41 and M44 are waived (the most allowed), each with its reason in
  `dv/mutants/dispositions.tsv`; no equivalence proof was run for either.
- Four cover points are waived with their reasons in `dv/coverage/cover_waivers`: no
  test trains a channel without a CA or write-leveling eye, puts a double-bit error into
  an MR-table entry, or writes a table entry by APB while its scrub step is in flight.
- The reference model does not model step-limit stops or safe-state aborts inside a
  training job, except the step limit in the closing pass's oscillator wait.
- The device model keeps the gate window in taps at every data rate, where a real
  window follows read latency and preamble in clock periods.
- The tests that reach into the shadow banks by backdoor (scrub, store-fault and
  repair lines) run in the flop build only; in the macro build they stop with an error.
- The fault, drift and scrub lines at non-default parameters run in the simulator only.
- The eye-search unit testbench drives coarse steps of up to 255 taps, so the two-UI
  step of the closing pass at TAPS_PER_UI 256 runs only in top-level trainings.
- `mrw_seq_ctrl.sv`, split out of the sequencer, has about 580 lines of logic in 724,
  near the 600-line guide; its state machine's types depend on parameters.
- The SRAM macro's timing model is characterised at 0.7 V and 25 C, not at the slow corner.
- `.ci/run` takes about 57 minutes on eight cores, against its 45-minute aim, and `make
  all` takes most of that against its ten minutes: the top-level Verilator model
  compiles for about 27 minutes, most of it in the testbench's timed processes, which
  Verilator cannot split. A full training now runs in 25 s to about 2 minutes under
  Verilator.
- The seven macro-build lines stop at time 0 under Verilator (the testbench's shadow
  backdoor is not available there) and `train_stall` seed 16 reads 0x300 from
  `TRAIN_STATUS` after its time-out where 0x100 is expected under Verilator only, so
  coverage leaves these eight runs out. The `train_stall` difference was not traced.
- `make pnr`, equivalence of a routed netlist and the gate-level test are not run yet.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, trim words, handshakes, training, tracking, ordering rules |
| `doc/units.rst` | unit boundaries and internal buses |
| `doc/*.rst` | one design note per unit |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/test_plan.rst` | tests, the device and channel model, planned cases |
| `doc/formal.rst` | proofs, depths and run times |
| `doc/coverage.rst` | coverage runs and exclusions |
| `sw/mrw_regs.h` | C register header |
