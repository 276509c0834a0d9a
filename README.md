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
 responses ──► mrw_rsp_filter (owed and stale responses) ──► both engines
```

Each engine (`mrw_train_engine`) holds the micro-programmed sequencer
(`mrw_train_seq` with `mrw_seq_issue`, `mrw_seq_units` and `mrw_seq_osc_fix`),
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
  and MR tables with an atomic read-correct-write.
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
- Drift tracking: DQS oscillator reads in phyupd windows with a restoring divider,
  plausibility window and baseline flag, lane steps clamped to 4 taps, phyupd time-out,
  retry and counter, ctrlupd acknowledge with a pending step, and read-gate tracking
  with one pending step per lane.
- DFI unit, lockstep, safe state and recovery commands as before: first init and
  frequency change, job selection, restore, two engines two cycles apart, defaults on
  the whole trim bus within the latency limit, training-mode exits and default Vref MRWs
  after an abort.

## Running

```
make lint       # Verilator -Wall and slang: default build, macro build, four parameter corners
make test       # every line of dv/tests/tests.txt (and the lists it includes) in the simulator,
                # `vlt` lines also in Verilator
make elab       # synthesis lint: no latch, loop, undriven or multiply driven net
make all        # the three above
make formal     # SymbiYosys proofs of the invariants (dv/formal)
make mutants    # the deliberate test bugs of dv/mutants/mutants.tsv, each on a copy of rtl/
make coverage   # line and branch coverage of the RTL under Verilator, 90% each, over every
                # list but the training-step list
make centering  # trained centres of 200 seeded channels against the true eye centres
make synth      # synthesis and timing of the default build at the ASAP7 slow corner
```

CI runs `.ci/run`, which calls `make all formal mutants coverage centering` and ends
with the test summary line. The centring statistic has a target of its own because its
100 runs take about 25 minutes of processor time, too long for `make test`.

The tools that run each step, their versions and their command lines are
described in `tools/README.rst`.

## Results

Figures from the make target named in each row, on this repository's default build
unless stated.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Initial training of one set point | at most 600,000 cycles | 210,280 cycles (`train_time`, P = 1); 178,300 to 385,448 over the 100 centring runs, median 263,328 | `make test`, `make centering` |
| Trained centres within 2 taps of the true centre | 95% of 200 channels | 199 of 200 (99.5%); the miss is channel seed 100009 (write leveling, see known issues) | `make centering` |
| Drift residual at 1 tap per 20,000 cycles | within 3 taps | write DQ worst 1 tap, gate worst 2 taps at the default build, NUM_CH 4 and TAPS_PER_UI 256 at 4266 MT/s; gate 3 taps at TAPS_PER_UI 256 and 533 MT/s (measured from the end of training, see known issues) | `make test` (`drift_residual`) |
| Mismatch or failing decode to defaults on the whole trim bus | at most 64 cycles | 7 cycles worst for engine upsets, 3 for store flips | `make test` (`fault_*` lines) |
| Setup slack at the ASAP7 slow corner, 1.875 ns | no negative slack | -39.7 ps worst, 104 failing endpoints (missed, see known issues) | `make synth` |
| Cells and area of the default build | | 110,987 cells (16,930 registers), 17,264 um2, 2 SRAM macros (fakeram7_256x32) | `make synth` |
| RTL line and branch coverage | 90% each | 95.69% of lines, 96.87% of branches over every list but the training-step list, 120 runs (exclusions in `dv/coverage/exclusions`) | `make coverage` |
| Invariants proved | four invariants | lockstep (bounded, depth 14), window (k-induction), decode and poisoned words (bounded, depth 10), drift step (unbounded), delta size (bounded, depth 7), SECDED (exhaustive); see `doc/formal.rst` | `make formal` |
| Mutants | every one killed, proved equivalent or waived (at most two) | 28 of 31 killed, 1 waived (M44), 2 open (M41, M43) | `make mutants` |
| Test suite | all pass | 213 lines, 269 runs with the Verilator ones, no expected failure | `make test` |

## Known issues

Each line is a feature not yet built, a missed or unmeasured target, or a weakness.

- Setup timing is not met: `make synth` reports -39.7 ps worst slack and 104 failing
  endpoints, in the eye-search units and the drift tracker, after two rounds of RTL
  fixes. The failing set moved between runs of the same RTL on a loaded machine.
- The drift residual is measured from the end of training against the trained word plus
  the drift. Drift running through training, measured against the true centre from init
  complete on, is not measured.
- Oscillator reads of different channels do not overlap: the sequencer takes one
  measurement at a time.
- Write leveling can lock onto the next clock period's transition when jitter gives that
  high run more coarse points (1 of 200 channels in `make centering`); the reference
  model picks the same word, so this is the specified largest-run rule applied to
  periodic feedback.
- The lockstep proof is bounded at 14 steps; at 24 steps it no longer finishes within
  the task limit.
- The coverage figure leaves out the training-step list (`dv/tests/train.txt`), and full
  trainings do not run under Verilator (about 8 minutes each), so training reaches
  coverage only through the single-step lines.
- Mutants M41 (tracker state after an abort) and M43 (table scrubber position) survive
  and need new tests.
- The reference model does not model step-limit stops or safe-state aborts inside a
  training job, and covers drift tracking only through its conversion and delta
  helpers, so the drift and gate steps are checked against the specification's bounds
  and the device model, not predicted step by step.
- The response filter sits outside the lockstep, so an upset in its counters is not
  seen by the comparator. After the stale-response give-up, a late stale response is
  taken as the response of the next command on that channel.
- `dfi_ctrlupd_ack` is the acknowledge flop ANDed with `dfi_ctrlupd_req`, a
  combinational path from an input port to an output port.
- Gate steps never raise a phyupd request; without oscillator tracking they wait for a
  ctrlupd window.
- In the device model only the oscillator delay follows the data rate. The two rates
  are run in one build, but no single run switches between set points at 533 and
  4266 MT/s.
- The fault, drift and scrub lines at non-default parameters run in the simulator only.
- `mrw_train_seq.sv` is about 940 lines, above the 600-line guide for one module.
- The test target runs far beyond its ten-minute aim, mostly in the Verilator runs of
  the top-level testbench.
- The SRAM macro's timing model is characterised at 0.7 V and 25 C, not at the slow corner.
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
