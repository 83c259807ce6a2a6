# Delano-DBF

Delano-DBF is a wideband digital receive beamformer for a 32-element array sampled at
460.8 Msps. Each element is calibrated, split into 32 subbands by a 2x-oversampled
polyphase filter bank, and combined into user and auxiliary beams whose weights switch
per beam at a commanded sample time. Each user beam then passes through a per-subband
interference canceller and a synthesis filter bank, and leaves on its own AXI4-Stream
port with a time tag on every sample. Firmware controls the block through an APB4 port and
loads weight tables through an AXI4 port.

The `ID` register reads 0x444C4E10 (block code `DLN`, version 1.0). The block is not yet
released, because its layout sign-off (`make pnr`) does not pass yet:

| Sign-off step | Status |
| --- | --- |
| `make check` (CI) | passes |
| `make synth`, every unit of the large build at 2170 ps, and the whole small build timed whole | incomplete on the present RTL: every unit meets timing (worst 45 ps), but the whole small build has not been timed whole since the small canceller's weight RAMs moved to macros, because its timing ran out of memory with OpenROAD capped at 7 GB. With those RAMs in flops it met at 45 ps. The timing of the gate-level netlist as a whole (`top_small_units`) also runs out of memory and is not a sign-off figure (see Measured results) |
| `make pnr`, every block of the small build routed and timed at both corners | fails: 17 blocks met every check, the weight bank missed after two attempts, and the others were not run to the end, or wait on sub-blocks that were not (see Layout and Known issues) |
| `make gates`, the small build's netlist at gate level | every cell of the present netlist passed both runs (see Measured results) |

```
                                                 +--> power meter <------------+
                                                 |                             |
                                                 +--> snapshot --> solver      |
                                                 |    unit         (QRD-RLS)   |
                                                 |                    |        |
                                                 |     weights, posts |        |
 N_ELEM x AXI4-S                                 |                    v        |            N_USER x AXI4-S
 ---------> ingress --> analysis --> beamformer -+--------------> canceller ---+--> synthesis --------->
            (deskew,    bank         (user and                    (main -           bank, skid
             cal, mask) (32 subbands) aux beams)                   w^H aux)         buffer
               ^                        ^                             ^
 APB4, AXI4 -> weight banks, register file, loader, commit controller, statistics
```

## Builds

| Build | Elements | User beams | Auxiliary beams | File list |
| --- | --- | --- | --- | --- |
| large | 32 | 4 | 8 | `rtl/dln_large.f` |
| small | 8 | 2 | 4 | `rtl/dln_small.f` |

Both run one element sample per cycle at 460.8 MHz.

## Features

- Lane deskew with alignment to a 64-bit sample-time counter, gap zero-fill, link-drop
  counters, and slip detection on periodic marked beats (late and early marks, missed marks)
- Per-element complex calibration and element masking, switched at a commanded sample
- 256-tap prototype, 32 subbands decimated by 16, pipelined 32-point FFT and inverse FFT
- 4 user and 8 auxiliary beams in every subband (768 complex multiply-accumulates per
  cycle in the large build), true-time delay by per-subband weights
- Double-banked weight tables in register-file macros, written beat by beat through a
  per-bit write mask, with commits per beam at a sample time, refusal codes, cancels and
  re-sync handling
- Per-subband QRD-RLS interference cancellation with up to eight auxiliary beams per
  user beam: randomized snapshot frames, a folded CORDIC array of one boundary and eight
  internal cells, Newton-Raphson back-substitution, weight posts every 64 rounds, freeze
  on saturation or fault, solver restarts at adapt resets, auxiliary-set switches (only
  for beams that use a changed auxiliary beam) and mask or calibration commits
- Block-based skid buffer per beam with counted drops and discontinuity flags
- Per-beam power meter at the beamformer and canceller outputs over 2^n frames

## Running

```
make check
```

`make check` runs `make lint elab coverage formal mutants`, with `make lint elab` beside
`make coverage` and `make formal` beside `make mutants`, and CI runs it. A clean-clone
`bash .ci/run` with an empty `HOME`, alone on the 8-core machine, passed in 34 minutes
(2,027 s with the package installation, instrumented suite 1,457 s with 115 tests passed
and the two listed known failures, mutants 562 s beside the formal proofs). The run
before it, on the same RTL and tests with one detailed layout route sharing its first 25
minutes, took 2,056 s. `make lint` runs Verilator `-Wall` and slang on both builds, and
`make elab` runs the Yosys structural check. `make coverage` is `make test` on
instrumented builds followed by the coverage report. It runs every unit and top-level
test with the same seeds, assertions and known issues, fails on any other failing test,
and then fails below 90% of the RTL's lines or branches or on a cover point that is
missed and not listed. `make test` runs the same suite without instrumentation for quick
runs and ends with a pass and fail count. To run one top-level test, build its testbench
with `make tb-large` or `make tb-small` and then run `make top CFG=<build> TEST=<test>
SEED=<seed>`, with the seed that `dv/top/tests.list` gives the test. `make formal` runs
the SymbiYosys proofs of the deskew FIFO, skid buffer, commit controller, AXI loader and
the snapshot unit's issue schedule and restart settings (all unbounded). `make mutants`
runs the table of 30 deliberate one-line RTL faults in `dv/mutants/table.tsv`, each on a
copy of `rtl/` against the test that must catch it, and `MUTANT_ROWS=m07,m10` runs only
the rows named. Where the suite that has just run passed a mutant's test on the same
sources, that verdict serves as the test's run on the unmodified RTL. `make proto`
regenerates the prototype table, and `make synth` runs the RAM wrapper check (`make
ram-check`) and the unit synthesis and timing. `make gates` takes the small build's
synthesized netlist to gate level in groups of units, each run with the other units
simulated from their RTL (see Measured results). For each group in `GATES_RESET_GROUPS`
it starts every flop at X in Icarus with the ASAP7 cell models, holds `rst_ni` low for 8
cycles and checks every control output of the reset table in the interface specification
for 200 cycles after the release. It also compares them with the table's values during
reset and the clearing sweep. For each group in `GATES_GROUPS` it runs `dp_smoke` on
`tb_top` in Verilator, built with `DLN_GATES` and without the bound checkers, which need
the RTL hierarchy. `make pnr` lays out the small build's blocks with the OpenROAD flow,
which must be in `$FLOW_HOME`. The tests need Verilator 5, slang, Yosys, SymbiYosys with
Yices and Bitwuzla, eqy, Verible, Python 3 with NumPy and SciPy. The documents in `doc/`
are the Delano-DBF interface specification, the Delano-DBF microarchitecture, Filter
banks, Design review and Verification. The C register header is `sw/dln_regs.h`.

## Measured results

Each figure is printed by the command in the last column. The top-level tests print theirs
as `MEASURE` lines, and the coverage figures come from the report at the end of
`make coverage`.

| Figure | Target | Large build | Small build | Measured by |
| --- | --- | --- | --- | --- |
| Pass-through reconstruction error, -12 dBFS wideband noise | -60 dB or better | -72.1 dB | -72.3 dB | `make top TEST=dp_passthru` |
| Element-to-beam latency, modem ready | 512 cycles or less | 337 cycles | 334 cycles | `make top TEST=dp_smoke` |
| Modem stall absorbed without a lost block | more than 48 cycles in all loses a block, 48 do not | 48 cycles: none lost, latency 337 to 385 cycles; 49 cycles: one block lost and counted | 48 cycles: none lost, latency 334 to 382 cycles; 49 cycles: one block lost and counted | `make top TEST=dp_skid` |
| Latency change across commits and re-syncs | none | none | none | `make top TEST=dp_passthru`, `dp_resync`, `dp_soak` |
| Commits every 50 us with shadow loads, all beams running: lost or repeated samples | none | none in 34,860 blocks | none in 17,430 blocks | `make top TEST=dp_soak` |
| Commits every 50 us (re-points with the auxiliary set) while every beam adapts: lost or repeated samples | none | none in 4 x 17,726 blocks | none in 2 x 16,892 blocks | `make top TEST=adp_soak` |
| Steered beam against the float model | -60 dB or better | -63.6 dB (worst beam) | -63.4 dB | `make top TEST=ctl_steer` |
| Calibration, beamformer and bypassed canceller words against the exact formulas | none differ | none of 488,224, 365,880 and 121,880 | none of 72,440, 108,540 and 36,144 | `make top TEST=dp_exact` |
| Analysis bank error, wideband | 70 dB below signal | 72.0 dB | 72.1 dB | `make unit-afb`, `make unit-afb_small` |
| Synthesis bank reconstruction, wideband | 60 dB below signal | 75.1 dB | 75.1 dB | `make unit-sfb`, `make unit-sfb_small` |
| Prototype aliasing and distortion | -65 dB or better | -88.7 dB, -92.1 dB | same table | `make proto` |
| Output SINR after 256 updates, two interferers 30 dB above noise, below the optimum for the same auxiliary subspace | within 3 dB | 0.8 to 0.9 dB (full band), 1.5 to 2.0 dB (in band) | 0.3 dB | `make top TEST=adp_converge` |
| Re-convergence after an auxiliary-set switch, below the optimum | within 3 dB after 256 updates | 2.0 to 3.0 dB after 150 to 198 updates | 0.3 dB (full band), 0.6 dB (in band) after 156 to 172 updates | `make top TEST=adp_auxswitch` |
| Output SINR 256 and 640 updates after AUX_SEL is widened without a reset, below the optimum for the first selection, then after a reset onto the new selection | within 3 dB | 0.3 to 0.4 dB and 0.2 to 0.4 dB (full band), 0.6 to 0.9 dB and 0.4 to 0.7 dB (in band), then 0.5 to 0.6 dB, 1.1 to 1.4 dB | 0.1 to 0.2 dB (full band), 0.2 to 0.4 dB (in band) at both, then 0.2 to 0.3 dB, 0.3 to 0.5 dB | `make top TEST=adp_auxsel_hold` |
| Output SINR after AUX_SEL is narrowed, then widened, then INPUT_SHIFT raised, each without a reset, below the optimum for the selection of the last restart, then 256 updates after a reset, below the optimum for the written selection | within 3 dB | 0.2 to 0.5 dB (full band), 0.3 to 1.3 dB (in band), then 0.3 to 0.5 dB, 0.7 to 1.1 dB | 0.1 to 0.4 dB (full band), 0.1 to 0.6 dB (in band), then 0.2 to 0.3 dB, 0.3 to 0.6 dB | `make top TEST=adp_sel_latch` |
| Subbands held over 96 rounds of an R_FLOOR set between the solver's diagonals at INPUT_SHIFT 0 and 3, before and after the restart that takes INPUT_SHIFT 3 | as the float model predicts (none, then 31 to 64) | 0, then 32 to 64 | 0, then 38 to 64 | `make top TEST=adp_sel_latch` |
| Output SINR after 256 updates, two CW interferers 1.8 MHz apart in one subband, below the optimum | within 3 dB | 0.8 to 1.0 dB (full band), 1.7 to 2.3 dB (in band) | 0.2 to 0.3 dB | `make top TEST=adp_twotone` |
| Output SINR after 256 updates with users 16 dB stronger (about 27 dB in band), below the optimum, and its difference from a float RLS | within 3 dB of the optimum (missed, see Known issues), within 3 dB of the float RLS | 13.0 to 15.3 dB (full band), 17.7 to 20.0 dB (in band) below the optimum, from 0.4 dB above to 0.6 dB below the float RLS | 4.8 to 6.8 dB (full band), 8.8 to 10.9 dB (in band) below the optimum, 0.3 to 0.6 dB below the float RLS | `make top TEST=adp_strong_user` |
| Dip before the first post after a calibration commit that changes every phase, and SINR after it, below the optimum | within 3 dB after 256 updates | dip 16.6 to 20.5 dB, then 0.7 to 0.9 dB (full band), 1.5 to 1.9 dB (in band) | dip 17.8 to 19.4 dB, then 0.2 to 0.4 dB | `make top TEST=adp_calrestart` |
| Dip before the first post after an element mask with the auxiliary weights unchanged, and SINR after it, below the optimum for the masked array | within 3 dB after 256 updates | dip 17.0 to 21.9 dB, then 3.3 to 4.1 dB (in band), missed | dip 24.9 to 27.5 dB, then 4.8 to 5.0 dB (in band), missed | `make top TEST=adp_mask` |
| Solver overflow from a burst below full scale on an auxiliary beam's direction (no skip) | fault, frozen weights, recovery after a reset | fault after 78 rounds, weights frozen, recovered within 0.4 dB of a float RLS | fault after 79 rounds, same | `make top TEST=adp_fault` |
| `SOLVER_STATUS.FAULT` cleared, read back to back on the APB port: adapt reset, auxiliary switch, calibration restart | within 2 cycles of the write, when the switching frame leaves the beamformer, 1 to 3 rounds after the restart frame | first read after the write, 63 cycles after frame T entered (bounds 15 and 110), 2.3 to 2.4 rounds after the restart frame entered | first read after the write, 53 cycles (bounds 15 and 107), 2.5 rounds | `make top TEST=adp_fault_clear` |
| `COMMIT` or `CANCEL` write waiting through reset and the clearing sweep | completes 1 cycle after `INIT_DONE`, refused as the reference model decides | every request set up before `INIT_DONE` completes in the cycle after the first with `INIT_DONE` high, refused with `NO_TIME` or `CANCEL_NONE` | same | `make top TEST=ctl_reset_commit` |
| RTL lines and branches reached by the whole suite, both builds merged, after the listed exclusions | 90% or more of each | 595 of 595 line points (100.0%), 501 of 501 branch points (100.0%) | merged into the same figure | `make coverage` |
| Cover points of the test plan hit | every one, or listed with a reason | 56 of 56, none listed | merged into the same figure | `make coverage` |
| Back-substitution rounding bias against the documented rounding of the float solution | within 1/32 LSB | -0.002 and +0.003 LSB (real, imaginary) | -0.006 and -0.003 LSB | `make unit-qrd_bsub` |
| Back-substitution reciprocal, worst relative error against 1/r | 2^-13 (1.22e-4) or less | 7.05e-5 (mean -2.04e-5) | 6.35e-5 (mean -2.04e-5) | `make unit-qrd_bsub` |
| Back-substitution solutions past the formats not saturated as specified | none | none of 2,401 weight parts | none of 1,205 | `make unit-qrd_bsub` |
| Clock, worst setup slack at 2170 ps (460.8 MHz), ASAP7 slow corner, before placement | zero or positive | +45 ps (worst unit, synthesis channel) | +45 ps (worst unit, synthesis channel), whole block not yet timed | `make synth` |
| Formal proofs of the deskew FIFO, skid buffer, commit controller, AXI loader, issue schedule and restart settings | every property proved | 5 proofs, all unbounded, and their 5 cover tasks reached | the same proofs, at their own small sizes | `make formal` |
| One-line RTL mutants caught | each killed, proved equivalent, or waived (at most two) | 25 killed, 3 proved equivalent, 2 waived, none survive | the same table, whose tests are unit tests | `make mutants` |

Synthesis with Yosys and timing with OpenSTA at 2170 ps on the ASAP7 slow corner
(`make synth`, no wire parasitics). Before timing, every input port is buffered and
high-fanout nets are repaired, as placement would do. Cell counts leave out the macros.
The large build is synthesized per channel: each repeated unit is mapped once, flat, with
one element, beam or lane. The weight bank is synthesized flat and whole in both builds,
and its macros are mostly the beam weight tables in register-file macros (552 in the large
build and 72 in the small build). The register file, the AXI loader and the commit
controller are parts of the weight bank that are also synthesized alone.

The table comes from one `make synth` on the present RTL, except the sfb unit and the
synthesis channel, which were synthesized again (`make synth SYNTH_UNITS="sfb sfb_small"`)
after the skid buffer's admission moved to the cycle of a block's first write.

| Unit | Cells | Macros | Worst setup slack |
| --- | --- | --- | --- |
| ingress (one lane) | 12,147 | 0 | 262 ps |
| afb (one element) | 107,260 | 0 | 564 ps |
| afb history RAM (16 x 2048) | 1 | 45 | 1518 ps |
| comb control (one element, one user and one auxiliary beam) | 20,950 | 0 | 583 ps |
| cmac_sum (one 32-term beam sum) | 164,767 | 0 | 211 ps |
| canc (one beam) | 88,571 | 12 | 537 ps |
| power (four beams) | 48,116 | 0 | 680 ps |
| sfb (one beam) | 59,518 | 16 | 235 ps |
| synthesis channel (sfb_chan) | 58,256 | 16 | 45 ps |
| wbank, large build | 60,018 | 553 | 291 ps |
| wbank, small build | 22,277 | 73 | 439 ps |
| register file (regfile) | 42,382 | 0 | 409 ps |
| AXI loader (axi_loader) | 623 | 1 | 686 ps |
| commit controller (commit_ctrl) | 8,642 | 0 | 480 ps |
| snap | 13,922 | 56 | 806 ps |
| qrd (without its cell array) | 46,560 | 82 | 456 ps |
| qrd boundary cell | 66,215 | 0 | 785 ps |
| qrd internal cell | 108,997 | 0 | 789 ps |

The worst path of every unit that holds a synthesis channel is the inverse FFT twiddle
product. Its slack moves between about 45 ps and 275 ps from run to run and unit to unit,
because ABC maps each flattened unit as one netlist.

The whole small build (`make synth SYNTH_UNITS=top_small_hier`) is synthesized in one run
with its hierarchy kept where it repeats. Each repeated part in the table below the whole
block is mapped once in its own run, and the rest of the block is mapped flat around the
parts, which it holds as black boxes. The assembled netlist is then timed whole, so paths
that cross the part boundaries are included. A flat run of the whole small build was
tried first and stopped after 33 minutes, because Yosys already held 8.6 GB in coarse
optimization, before technology mapping multiplies the netlist, and the machine has 23 GB
for several runs.

With the small canceller's weight RAMs in flops, the whole block was synthesized and timed
with Yosys and OpenROAD capped at 11 GB (`make synth SYNTH_UNITS=top_small_hier
SYNTH_MEM_GB=11`, 35 minutes beside two layout runs). It met at 45 ps, with its worst path
in the inverse FFT twiddle product of the synthesis channel, as in the unit. On the present
RTL, with those RAMs in macros, it was synthesized with both tools capped at 7 GB (`make
synth SYNTH_UNITS="canc canc_small top_small_hier top_small_units" SYNTH_MEM_GB=7`), which
gave the counts below, but OpenROAD ran out of memory while it repaired the high-fanout
nets, so the block has not been timed whole on the present RTL. Timing needs more than
7 GB. The parts gave the same counts and slacks as before.

| Small build | Instances | Cells | Macros | Worst setup slack |
| --- | --- | --- | --- | --- |
| whole block, timed whole | 1 | 1,886,361 | 249 | not timed, out of memory at 7 GB |
| analysis branch (afb_branch) | 8 | 38,603 | 0 | 218 ps |
| analysis FFT (afb_fft) | 8 | 20,928 | 0 | 175 ps |
| comb control, timed with its 12 beam sums (comb_small) | 1 | 9,611 | 0 | 532 ps |
| beam sum of 8 terms (cmac_small) | 12 | 40,905 | 0 | 224 ps |
| qrd internal cell (qrd_icell) | 4 | 108,997 | 0 | 789 ps |
| synthesis channel (sfb_chan) | 2 | 58,256 | 16 | 45 ps |

For the gate-level runs the small build is synthesized a second time with every unit of
`dln_top` in a netlist of its own (`make synth SYNTH_UNITS=top_small_units`), so that only
the top level's glue is mapped flat. Each unit is synthesized with the parameters that the
small build gives it, and its repeated parts are mapped once each as above. In the run
above, with Yosys and OpenROAD capped at 7 GB, every unit was synthesized and timed, but the
timing of the whole netlist ran out of memory, as it did at 6 GB, so the block is timed
whole only as `top_small_hier`. Every unit but the canceller gave the same counts and
slacks as before. The netlist holds 1,888,447 cells in all.

| Unit (netlist) | Instances | Cells each | Macros each | Worst setup slack |
| --- | --- | --- | --- | --- |
| top-level glue (top_small_units) | 1 | 12 | 0 | - |
| reset synchronizer (rst_sync) | 1 | 5 | 0 | 1623 ps |
| ingress (ingress_small) | 1 | 86,768 | 0 | 211 ps |
| analysis bank control and history (afb_small) | 1 | 12,583 | 96 | 487 ps |
| analysis branch (afb_branch) | 8 | 38,603 | 0 | 218 ps |
| analysis FFT (afb_fft) | 8 | 20,928 | 0 | 175 ps |
| beamformer control (comb_small) | 1 | 9,611 | 0 | 532 ps |
| beam sum of 8 terms (cmac_small) | 12 | 40,905 | 0 | 224 ps |
| snapshot unit (snap_small) | 1 | 7,078 | 16 | 845 ps |
| solver control, boundary cell and back-substitution (qrd_small) | 1 | 117,010 | 20 | 465 ps |
| solver internal cell (qrd_icell) | 4 | 108,997 | 0 | 789 ps |
| canceller (canc_small) | 1 | 87,540 | 12 | 496 ps |
| synthesis bank control (sfb_small) | 1 | 1,323 | 0 | 45 ps |
| synthesis channel (sfb_chan) | 2 | 58,256 | 16 | 45 ps |
| power meter (power_small) | 1 | 24,632 | 0 | 630 ps |
| weight bank (wbank_small) | 1 | 22,277 | 73 | 439 ps |

The slack of a unit with parts is that of the unit timed with its parts' netlists.

Taken whole the netlist fits neither simulator in the 6 GB that each tool may use
(`GATES_MEM_GB`), so `make gates` runs it in groups of units. In each run the top-level
glue and the group's units are simulated at gate level and every other unit from its RTL,
and the groups together put every cell at gate level at least once in the reset runs and
once in the `dp_smoke` runs. A group can name a unit (`canc_small`), a unit without some
of its parts (`qrd_small-qrd_icell`), or a repeated part alone inside its parent's RTL
(`qrd_icell`). Icarus needs memory for every instance and Verilator mostly for every
distinct module, so the reset runs (`GATES_RESET_GROUPS`) and the test runs
(`GATES_GROUPS`) have their own groups. Verilator runs without its DFG optimizer
(`-fno-dfg`), which took most of its memory on a netlist. At most two runs go at once
(`GATES_PARALLEL`), each step waits until the machine has the memory it may need, and the
large steps (Icarus, the cell flattening and Verilator) start one at a time. `make gates`
passes only if every run passes and the groups cover every unit.

Every group passed on the netlist of the present RTL: eight `dp_smoke` groups in
Verilator and five reset groups in Icarus (3,933 checks and no error each), from one
`make gates JOBS=2` and a later `make gates GATES_GROUPS=sfb_small
GATES_RESET_GROUPS=afb_small-afb_branch-afb_fft,sfb_small` after the synthesis channel was
synthesized again. The two groups that hold the canceller ran again after its weight RAMs
moved to macros (`make gates GATES_GROUPS=canc_small
GATES_RESET_GROUPS=canc_small,ingress_small,power_small,snap_small,rst_sync,wbank_small
GATES_PARALLEL=1`), with 87,552 and 228,312 cells at gate level, and both passed. Because
that run covers only those groups, its own verdict is a failure for the other units. Every
`dp_smoke` run gave the same figures as on the RTL (-73.6 dB error and 334 cycles of
latency). The figures of each group, with run times and memory,
are in the verification plan (Gate-level runs).

### Layout

`make pnr` takes the small build's blocks through the stock OpenROAD flow on ASAP7 at
2170 ps, from one flow configuration and one SDC in `syn/pnr/`, with setup and hold
checked at the slow (WC) and fast (BC) corners. The blocks and their parameters are
listed in `syn/pnr/blocks.list`. A unit over 40,000 cells after synthesis is split into
its sub-blocks or laid out at a reduced size. You can pick blocks with
`PNR_BLOCKS="snap power"` and set the build folder with `PNR_BUILD`. `syn/pnr_report.py`
reads the flow's reports and prints the table below. It fails on a block whose reports
are missing, on a line it cannot parse, and on a block with a DRC violation, an unrouted
net or a negative slack.

A unit that is too large to lay out whole can be laid out around its sub-blocks, which
it places as hard macros. A `block:` field in the list names the line of such a
sub-block, which must come earlier in the list. After laying out the sub-block, `make pnr`
writes its abstract (a LEF view and a Liberty model for each corner) from the last stage
it ran, and the unit above reads it. Synthesis keeps the sub-block's module as a black
box, and the 40,000-cell limit counts the unit's own cells. Every instance of the module
must have the parameters of the sub-block's line, and `make pnr` fails the unit where they
differ. The flow matches macros by name only, so a sub-block whose module is also placed
through another line of the list gets a macro of its own, named `<module>_<block>` (for
example `dln_cordic_vec_cordic_vec_real`). `make pnr` copies that sub-block's LEF view,
Liberty models and final GDS under the new name into the unit's `blocks/` folder, and
synthesis of the unit gives each instance the name of the sub-block whose line lists the
same parameters. An instance that matches no such line, or more than one, fails the unit.
A sub-block routes its signals on M2 to M6, and the unit above it runs power straps on M7
across it, one layer higher for each further level of blocks (`syn/pnr/pdn.tcl`). A block
whose line, or the line of a sub-block placed under a macro of its own name, has changed
since its last run is started again from synthesis, because the flow does not notice a
changed parameter or flow variable.

Every port is timed against a virtual clock that stands for a neighbouring block's flops,
with input delays of 434 ps (maximum) and 108.5 ps (minimum) and output delays of 434 ps
and 0 ps. The neighbour's clock tree is taken as 250 ps at the slow corner and 150 ps at
the fast corner, which round up the insertion delays of the blocks laid out here (about
150 to 220 ps and 110 to 180 ps). One SDC serves both corners, so the virtual clock
carries the slow corner's latency, where setup binds, and the minimum delays carry the
100 ps difference, so that the hold checks see the fast corner's latency. The corner
report (`syn/pnr/corner_slack.tcl`) then times each corner again with its own latency and
the unshifted minimum delays, and the table gives those figures. An earlier SDC used one
200 ps latency at both corners, which overstated hold at the fast corner, and the
snapshot unit and the ingress lane missed hold on output ports by about 20 ps with it.

Slacks are in ps and cells exclude the macros. Every block was run with a core
utilization of 40%, a placement density of 0.60 and a hold repair margin of 35 ps, unless
its line in `syn/pnr/blocks.list` sets another value (sfb_ola_sum has a margin of 15 ps, and
wbank and cordic_rot a utilization of 30%, which canc_reduced's line also sets for a run
not yet made). The last column gives the top routing layer.
A block that a unit above places as a macro routes up to M6, and the others up to M7.
sfb_weight_lo was laid out up to M7 before that rule, so it must run again before the
synthesis bank can place it.

| Block | Top and parameters | Cells | Macros | Die area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Layers |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| snap | dln_snap (N_USER=2, N_AUX=4) | 7,802 | 16 | 7,889 | 650.3 | 67.7 | 1204.4 | 22.1 | 0 | 0 | M6 |
| qrd_forget | dln_qrd_forget | 1,386 | 0 | 657 | 1016.5 | 66.9 | 1383.5 | 29.0 | 0 | 0 | M7 |
| qrd_gain | dln_qrd_gain (WIDTH=32, INVERSE=1) | 2,084 | 0 | 1,092 | 645.7 | 68.5 | 1204.6 | 29.9 | 0 | 0 | M7 |
| ingress_lane | dln_ingress (N_ELEM=1) | 16,380 | 0 | 5,979 | 193.2 | 45.5 | 852.4 | 9.5 | 0 | 0 | M7 |
| sfb_weight_lo | dln_sfb_ola_weight (FIRST_GROUP=0, N_GROUP=8) | 22,222 | 0 | 7,366 | 161.2 | 29.0 | 1223.2 | 4.1 | 0 | 0 | M7 |
| sfb_weight_hi | dln_sfb_ola_weight (FIRST_GROUP=8, N_GROUP=8) | 22,913 | 0 | 7,557 | 272.0 | 33.0 | 1259.4 | 8.1 | 0 | 0 | M6 |
| sfb_ola_sum | dln_sfb_ola_sum | 4,338 | 16 | 6,610 | 848.3 | 47.8 | 1306.0 | 7.0 | 0 | 0 | M6 |
| afb_half | dln_afb_branch_half | 30,029 | 0 | 10,227 | 91.6 | 53.8 | 958.7 | 14.8 | 0 | 0 | M6 |
| power | dln_power (N_USER=2) | 34,516 | 0 | 11,831 | 413.5 | 81.0 | 1355.4 | 32.3 | 0 | 0 | M6 |
| cordic_rot | dln_cordic_rot (WIDTH=32, ITER=27, PREROT=1) | 29,990 | 0 | 12,586 | 665.7 | 67.7 | 1248.0 | 24.2 | 0 | 0 | M6 |
| sfb_skid | dln_sfb_skid | 13,034 | 0 | 5,095 | 951.5 | 56.4 | 1173.7 | 12.4 | 0 | 0 | M6 |
| canc_cmac_reduced | dln_cmac_sum (N_TERM=2, CONJ=1) | 15,202 | 0 | 5,285 | 109.7 | 84.9 | 963.3 | 19.5 | 0 | 0 | M6 |
| afb_fft | dln_afb_fft | 27,335 | 0 | 10,307 | 130.4 | 49.7 | 982.8 | 11.4 | 0 | 0 | M6 |
| sfb_ifft | dln_ifft32 | 25,100 | 0 | 9,247 | 297.4 | 49.8 | 1284.3 | 12.8 | 0 | 0 | M6 |
| comb_ctrl | dln_comb (N_ELEM=1, N_USER=1, N_AUX=1) | 31,477 | 0 | 11,027 | 337.9 | 69.6 | 1302.6 | 27.7 | 0 | 0 | M7 |
| qrd_bsub_reduced | dln_qrd_bsub (N_USER=2, N_AUX=2) | 36,660 | 0 | 12,959 | 463.6 | 68.2 | 1290.3 | 33.5 | 0 | 0 | M7 |
| cordic_vec | dln_cordic_vec (WIDTH=32, ITER=27, PREROT=1) | 23,128 | 0 | 7,724 | 693.3 | 50.4 | 1199.1 | 9.0 | 0 | 0 | M6 |

These seventeen blocks meet every check at both corners on the present RTL. comb_ctrl,
qrd_bsub_reduced and cordic_vec were laid out in the last run, each first to global routing (`make pnr
PNR_BLOCKS=<block> PNR_TARGET=grt PNR_CORES=2`) and then to the end (`PNR_CORES=3`), with
at most two detailed routes at a time. The others were laid out in earlier runs on the
same RTL. The other blocks have not been laid out to the end, for the reasons in the next
table. Detailed routing took 30 to 80 minutes a block and up to 12 GB with three threads
(comb_ctrl 64 minutes and 9.7 GB, qrd_bsub_reduced 80 minutes and 11.3 GB, cordic_vec 55
minutes and 7.1 GB), so only two
blocks can route at once beside other work on the 23 GB machine.

| Block | Top and parameters | Cells after synthesis | Status |
| --- | --- | --- | --- |
| wbank | dln_wbank (N_ELEM=8, N_USER=2, N_AUX=4) | 22,561 | missed after two attempts. At 40% utilization detailed placement failed on 64 buffers that found no row between the 73 macros. At 30% global routing ended with congestion (1,608 overflowed edges, most on M5 and M6, with 28% of the routing resources used up to M6) |
| cordic_vec_real | dln_cordic_vec (WIDTH=32, ITER=27, PREROT=0) | 22,545 | floorplanned only |
| cordic_rot_real | dln_cordic_rot (WIDTH=32, ITER=27, PREROT=0) | 28,228 | not run |
| qrd_bsub | dln_qrd_bsub (N_USER=2, N_AUX=4) | 54,492 | over 40,000 cells, not run |
| cmac_sum | dln_cmac_sum (N_TERM=8, CONJ=0) | 60,417 | over 40,000 cells, not run |
| cmac_sum_reduced | dln_cmac_sum (N_TERM=5, CONJ=0) | 38,571 | not run |
| ingress_elem | dln_ingress_lane (FIFO_DEPTH=32, MARK_PHASE_W=15) | 6,582 | placed, not routed |
| ingress_cal | dln_ingress_cal | 8,062 | placed, not routed |
| ingress | dln_ingress (N_ELEM=8) around 8 ingress_elem and 8 ingress_cal | 2,515 | placed around the abstracts of the placed sub-blocks, not routed, with -537 ps of setup slack after placement on the lane flush, which runs unregistered from one lane's overrun output through `dln_ingress` into every lane |
| canc_cmac | dln_cmac_sum (N_TERM=4, CONJ=1) | 30,465 | not run |
| canc | dln_canc (N_USER=2, N_AUX=4) around 4 canc_cmac | 99,916 | over 40,000 cells, because its four weight RAMs of 4,096 bits are flip-flops, not run |
| canc_reduced | dln_canc (N_USER=1, N_AUX=2) around 2 canc_cmac_reduced | 27,195 | placed and globally routed at 40% utilization. Detailed routing ran for over an hour beside the test run and had 4,879 violations left in its second pass when the run ended, so it was stopped. Its line now sets 30% utilization for a second attempt, which has not been run, because it must follow a new route of canc_cmac_reduced and the two did not fit in the last run |
| afb | dln_afb (N_ELEM=8) around 16 afb_half and 8 afb_fft, with 96 RAM macros | 13,747 | floorplanned, then stopped to leave memory for a test run, not placed |
| comb | dln_comb (N_ELEM=8, N_USER=2, N_AUX=4) around 12 cmac_sum | 9,646 | waits for cmac_sum, which is over 40,000 cells |
| comb_reduced | dln_comb (N_ELEM=5, N_USER=2, N_AUX=4) around 12 cmac_sum_reduced | 7,918 | waits for cmac_sum_reduced |
| sfb | dln_sfb (N_USER=2) around 2 each of sfb_ifft, sfb_weight_lo, sfb_weight_hi, sfb_ola_sum and sfb_skid | 2,429 | waits for sfb_weight_lo to run again up to M6 |
| qrd_bcell | dln_qrd_bcell around cordic_vec and cordic_vec_real | 5,104 | floorplanned around floorplan abstracts of its CORDICs, not placed, because cordic_vec_real has not been routed |
| qrd_icell | dln_qrd_icell around cordic_rot and 2 cordic_rot_real | 14,584 | waits for cordic_rot and cordic_rot_real |
| qrd | dln_qrd (N_USER=2, N_AUX=4) around qrd_bcell, 4 qrd_icell and qrd_bsub, with 20 RAM macros | 8,191 | waits for qrd_bcell, qrd_icell and qrd_bsub |
| top | dln_top (N_ELEM=8, N_USER=2, N_AUX=4) around every unit | 17 | waits for the units |

The counts of the units laid out around sub-blocks were taken with synthesis alone
(`PNR_TARGET=synth`).

Every module of the small build is inside at least one block of `syn/pnr/blocks.list`.
The modules in the next table are inside no block that has met every check yet. The
table gives the smallest block that contains each and the reason. The others (the
snapshot unit, the ingress at one element, the solver's forgetting-factor block, its
gain block at INVERSE=1, its rotation and vectoring CORDICs at PREROT=1, the power meter, the
analysis branch half and FFT, the inverse FFT, the skid buffer, the overlap-add weighting
and sum blocks, the beam sum module at the canceller's conjugated form, the beamformer
control at one element, and the back-substitution with its reciprocal at two auxiliary
beams) are inside a block that met every check.

| Modules | Smallest block | Cells | Reason |
| --- | --- | --- | --- |
| `dln_top`, `dln_rst_sync` | top | 17 | waits for every unit |
| `dln_sfb`, `dln_sfb_chan`, `dln_sfb_ola` | sfb | 2,429 | waits for sfb_weight_lo at M6 |
| `dln_qrd_bcell`, `dln_qrd_gain` (INVERSE=0) | qrd_bcell | 5,104 | waits for cordic_vec_real |
| `dln_qrd`, `dln_qrd_array` | qrd | 8,191 | waits for its cells and for qrd_bsub, which is over 40,000 cells |
| `dln_afb`, `dln_afb_branch` | afb | 13,747 | floorplanned only |
| `dln_qrd_icell` | qrd_icell | 14,584 | waits for cordic_rot_real |
| `dln_wbank`, `dln_wbank_tables`, `dln_regfile`, `dln_axi_loader`, `dln_commit_ctrl`, `dln_ram_sp`, `dln_stat_counter` | wbank | 22,561 | missed after two attempts |
| `dln_canc` | canc_reduced | 27,195 | detailed routing stopped unfinished |

The synthesis overlap-add (`dln_sfb_ola`, 45,560 cells whole) is laid out as its three
sub-blocks, which together hold all of its logic: two tap-group weighting blocks of eight
groups each, which differ only in their coefficients, and the partial-sum block with the
RAM, the adders and the output rounding. Each weighting block rounds the inverse FFT
outputs for itself, so that it can be laid out alone. The analysis polyphase branch
(`dln_afb_branch`, 59,538 cells whole) is laid out as its two halves, one per frame
parity, which are the same module.

The cell counts of the units laid out around sub-blocks exclude their macros. Each of
these units holds its own logic and the glue of the modules between it and its
sub-blocks (`dln_afb_branch` in the analysis bank, the channel and overlap-add wiring in
the synthesis bank, the cell array in the solver), and the top level holds the reset
synchronizer. The solver's boundary and internal cells each place CORDICs of one module
with two values of PREROT, and the synthesis bank places two weighting blocks of one
module, so these sub-blocks are placed under macros of their own names.

The canceller, the beam sum and the back-substitution are over 40,000 cells at the small
build's size, so each is laid out at a reduced size under the limit, from a line of its
own next to the full-size line. The table gives the cells of the sizes that were
synthesized.

| Unit | Small build | Cells | Reduced size | Cells |
| --- | --- | --- | --- | --- |
| `dln_cmac_sum` (beam sum) | N_TERM=8 | 60,417 | N_TERM=5 (N_TERM=6 has 45,614) | 38,571 |
| `dln_qrd_bsub` | N_USER=2, N_AUX=4 | 54,492 | N_USER=2, N_AUX=2 | 36,660 |
| `dln_canc` | N_USER=2, N_AUX=4 | 99,916 | N_USER=1, N_AUX=2 | 27,195 |

The beamformer is laid out at five elements (`comb_reduced`) around twelve reduced beam
sums. `dln_qrd` accepts only power-of-two N_AUX from 2, so 2 is the smallest legal
back-substitution. The canceller's size is set by its four weight RAMs of flip-flops, and
it stays over the limit with two user beams and two auxiliary beams (52,477 cells) and
with one user beam and four auxiliary beams (51,262 cells), so every size under the limit
lies outside the solver's range of 2 to 4 user beams and at least two auxiliary beams. One
user beam with two auxiliary beams (27,195 cells) and two user beams with one auxiliary
beam (28,584 cells) were synthesized, and the line takes the first, because with one
auxiliary beam the sum has no adder tree. The top level cannot be laid out until the full-size units are.

## Known issues

- Masking an element while a beam's canceller is converged lowers that beam's SINR by 17 to
  22 dB (large build) and 25 to 28 dB (small build) until the first post after the solver's
  restart (up to 114 rounds), because the canceller keeps the weights solved for the old
  array until then (`make top TEST=adp_mask`). A calibration commit behaves the same way.
- The 3 dB SINR target is met with users at about 11 dB in-band SNR. With users 16 dB
  stronger (about 27 dB) the small build ends 4.8 to 6.8 dB (full band) and 8.8 to 10.9 dB
  (in band) below the optimum after 256 updates, and the large build 13.0 to 15.3 dB and
  17.7 to 20.0 dB, because the users in the snapshots pull the weights away from the
  interference-only solution. A float RLS with the same settings and snapshot count ends
  as far below, and the block stays within 0.6 dB of it in both builds (`make top
  TEST=adp_strong_user`). Whether the users' chance correlation with the auxiliary beams
  or their leakage into them dominates has not been separated.
- Each beam stream runs at the port's full rate, so the skid buffer can absorb modem stalls
  but cannot drain the backlog while the stream runs. Every stall cycle adds a cycle of
  latency, and stalls totalling more than 48 cycles between drops or pauses lose a block
  (counted and flagged), wherever the stall starts in the block (`make top TEST=dp_skid`).
- An element masked with the auxiliary (blocking) weights left unchanged ends 3.3 to 4.1 dB
  (large build, in band) and 4.8 to 5.0 dB (small build, in band) below the optimum for
  the masked array at the last post within 256 updates, because the auxiliary beams no
  longer null the users and the restarted solver cancels part of them. A float RLS and the
  Wiener solution with the user present end as far below, so `adp_mask` fails in both
  builds.
- A clean-clone `.ci/run` takes 34 minutes alone on the machine (2,027 s), over the
  half-hour aim. The instrumented suite takes 1,457 s of it and the mutants 562 s.
- Two mutants (m22, m23) are waived: each changes the reset value of a register that is
  reloaded on the first edge after reset, which eqy cannot compare.
- A restart every 50 us (faster than the 114-round spacing) keeps a re-pointed beam from
  ever posting, so it runs without cancellation until the re-points slow down
  (`make top TEST=adp_soak`, `adp_fastrestart`).
- Layout (`make pnr`, see Layout) is complete for seventeen of the small build's blocks,
  which meet every check at both corners, so `make pnr` fails. The weight bank missed
  after two attempts: at 30% utilization its global routing ends with 1,608 overflowed
  edges between its 73 macros and 5,012 pins. canc_reduced's detailed routing at 40%
  utilization was stopped unfinished and its second attempt has not been run,
  cordic_vec_real was floorplanned only, ingress_elem and ingress_cal were placed but
  not routed, afb was stopped after its floorplan, and cordic_rot_real, cmac_sum_reduced
  and canc_cmac have not been run, because each detailed route takes 30 to 80 minutes
  and only two fit in memory at once. The units laid out around sub-blocks wait on
  those, and the top level also waits on the canceller, the beam sum and the
  back-substitution, which are over 40,000 cells at the small build's size. The modules
  that are in no passing block are listed in Layout.
- The whole small build has not been timed whole since the small canceller's weight RAMs
  moved to macros, because OpenROAD runs out of memory at the 7 GB cap of the last run
  (`make synth SYNTH_UNITS=top_small_hier`). Every unit meets timing on its own.
- The ingress laid out around its lane blocks misses setup by 537 ps after placement,
  because the lane flush runs unregistered from one lane's overrun output through
  `dln_ingress` into every lane, which the blocks' port budgets do not allow for. The
  ingress synthesized whole meets timing.
- Verilator gives package functions no points and never counts an `if` arm that ends in
  `return`, so the saturation arms of those functions (in the solver's back-substitution
  among them) are not measured by `make coverage`.
- The Newton-Raphson reciprocal of the back-substitution is biased low. Over the diagonals
  inverted in `make unit-qrd_bsub` its error runs from -3.39 to +1.57 units in the last
  place of its 16-bit mantissa, with a mean of -0.93 (relative error at most 7.1e-5, mean
  -2.0e-5), so weights come out about 2e-5 small on average (fitted gain -2.0e-5 in the large
  build and -2.1e-5 in the small build). This is inside the relative error of 2^-13 (1.2e-4)
  that the microarchitecture document allows (Solver back-substitution), and the test
  checks every reciprocal against it.
