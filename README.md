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
        mrw_trim_store  (shadow bank per channel, SECDED)   mrw_lockstep
             ▲  │ bulk load                                 │  engine A ──► command port
             │  ▼ mirror                                    │  engine B (two cycles late)
        mrw_trim_driver (active bank, decoders, gating) ◄───┤  registered comparator
             │  trim bus (decoded, registered)              ▼
             ▼                                         mrw_safe_state ──► fault, irq
     PHY delay lines, Vref DACs
 DFI ◄──► mrw_dfi_ctrl (init and frequency change, phyupd, ctrlupd, windows)
```

Each engine (`mrw_train_engine`) holds the micro-programmed sequencer
(`mrw_train_seq`), the eye search (`mrw_eye_search`), the pattern checker
(`mrw_pattern`) and the drift tracker (`mrw_drift_track`).

## Parameters

| Parameter | Range | Default |
|---|---|---|
| `NUM_CH` | 1 to 4 | 2 |
| `LANES_PER_CH` | 1 to 4 | 2 |
| `TAPS_PER_UI` | 32 to 256 | 64 |
| `NUM_FSP` | 2 to 8 | 4 |

## What works

- APB4 register file with one wait state, PSLVERR on every refused access, per-set-point
  configuration, interrupts, and the MR and default tables stored with SECDED. A single-bit
  error is corrected and counted; a double-bit error enters the safe state, and a bad
  default word is repaired. `sw/mrw_regs.h` is the C register header.
- Shadow trim store with one RAM bank per channel behind the RAM wrapper (SRAM macros in the
  macro build), an init sweep after reset, a per-bank arbiter (sweep, repair, bulk load,
  mirror writes, APB), parallel bulk loads and repair of an uncorrectable word.
- Trim driver with the active bank of defined words, a decoder per word with in-place
  correction, a registered trim bus, training writes only during training, whole-lane
  gate steps with UI carry and borrow only inside a granted window, one-cycle default
  loads, and mirror writes that are drained before a bulk load or a set-point change.
- DFI unit: first init and frequency change with `dfi_init_complete` dropped and the job
  held until `dfi_init_start` falls, job selection (out of range, latched fault, restore of
  a trained set point, training of an untrained one), restore MRWs of the CA and write
  Vref, ctrlupd acknowledge with a pending step and its time limit.
- Two training engines in lockstep, engine B two cycles late on reset and every input,
  and a two-stage registered comparator over every output and a 64-bit state signature.
- Safe state: freeze, engine abort, one-cycle load of the active set point's defaults,
  latched fault with cause and location, valid bits cleared for every set point active
  within the detection latency, training-mode exits and default Vref MRWs before the
  handshake completes, and a held command port.
- Training: the micro-programmed sequencer with a per-step cycle limit and the read gate
  step (coarse by UI, fine edge scans, P-pass majority vote, centre with UI carry), run
  per channel through both engines; the pattern unit's read DQ calibration check.
- Read-gate tracking from the PHY's early and late samples, one pending step per lane.

## Running

```
make lint      # Verilator -Wall and slang: default build, macro build, parameter corners
make test      # every line of dv/tests/tests.txt in the simulator, `vlt` lines also in Verilator
make elab      # synthesis lint: no latch, loop, undriven or multiply driven net
make all       # the three above
make formal    # SymbiYosys proofs of the invariants (dv/formal)
make mutants   # the deliberate test bugs of dv/mutants/mutants.tsv, each on a copy of rtl/
make coverage  # line and branch coverage of the RTL under Verilator, 90% each
make synth     # synthesis and timing of the default build at the ASAP7 slow corner
```

CI runs `.ci/run`, which calls `make all formal mutants coverage` and ends with the
test summary line.

The tools that run each step, their versions and their command lines are
described in `tools/README.rst`.

## Results

Figures from the make target named in each row, on this repository's default build
unless stated.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Mismatch or failing decode to defaults on the whole trim bus | at most 64 cycles | 7 cycles worst over 57 injections (engine upsets 7, store flips 3) | `make test` (`fault_*` lines) |
| Setup slack at the ASAP7 slow corner, 1.875 ns | no negative slack | +45.5 ps worst, 0 failing endpoints (the tool's layout estimate: +33.3 ps) | `make synth` |
| Cells and area of the default build | | 55,544 cells (9,348 registers), 9,196 um2, 2 SRAM macros (fakeram7_256x32) | `make synth` |
| RTL line and branch coverage | 90% each | 94.32% of lines, 95.47% of branches (exclusions in `dv/coverage/exclusions`) | `make coverage` |
| Invariants proved | four invariants | lockstep (bounded, depth 24), window (k-induction), decode (bounded, depth 10), drift step (unbounded), delta size (bounded, depth 7), SECDED (exhaustive); see `doc/formal.rst` | `make formal` |
| Mutants | every one killed, proved equivalent or waived (at most two) | 25 of 30 killed, 2 proved equivalent, 2 waived, 1 open (M28) | `make mutants` |
| Test suite | all pass | 101 of 103 runs pass; the other 2 are listed expected failures (`phyupd_window`) | `make test` |
| Training time of one set point | at most 600,000 cycles | not measured: only the read gate step is built | |
| Trained centres within 2 taps of the true centre | 95% of 200 channels | not measured: the per-bit steps are not built | |
| Drift residual at 1 tap per 20,000 cycles | within 3 taps | not measured: oscillator tracking is not built | |

## Known issues

Each line is a feature not yet built, a missed or unmeasured target, or a weakness.

- Training steps other than the read gate (CA training, write leveling, read DQ deskew,
  read 2D, write DQ eye, write 2D, oscillator baseline and the closing pass) are not
  built; their `STEP_EN` bits have no effect yet.
- The eye search has no rescans at half the coarse step for a bit without a qualifying
  run, and no 2D Vref selection. The pattern unit has no PRBS7, PRBS15, aggressor-victim
  or FIFO data yet.
- Oscillator drift tracking is not built: `dfi_phyupd_req` never rises, so the phyupd
  time-out path is untested, and the drift residual target is not measured.
- The closing pass on restore (gate re-centre and oscillator correction after a set
  point's absence) is specified but not built.
- The background scrubber is not built.
- The parameter range is linted at its minimum and maximum corners and tested at several
  builds, but not swept in full, and no build has run set points at 533 and 4266 MT/s.
- Responses still outstanding when a step hits its cycle limit are not drained; a later
  job on the same channel could take them as its own.
- A whole-lane delta applied to a word that holds an uncorrectable codeword re-encodes
  the uncorrected data, so the trim bus can show a wrong value for up to two cycles before
  the safe-state default load replaces it.
- A two-beat FIFO write cut between its beats by an abort is not completed; the engines
  issue only single-beat commands today.
- Several single-bit errors corrected in one cycle count once in `SBE_COUNT`.
- The fault-injection tests are not built under Verilator, and the `boot_random` lines
  stop at time zero on a checker under Verilator, so neither adds to the coverage figure.
- The lockstep, decode and delta proofs are bounded (depths in `doc/formal.rst`).
- The SRAM macro's timing model is characterised at 0.7 V and 25 C, not at the slow corner.
- `make pnr`, equivalence of a routed netlist and the gate-level test are not run yet.
- Mutant M28 (the phyupd wait counter) is not killed: its test `phyupd_window` fails,
  and is listed as an expected failure, until oscillator tracking raises `dfi_phyupd_req`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers, trim words, handshakes, ordering rules |
| `doc/units.rst` | unit boundaries and internal buses |
| `doc/*.rst` | one design note per unit |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/test_plan.rst` | tests and planned cases |
| `sw/mrw_regs.h` | C register header |
