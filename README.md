# Delano-DBF

Delano-DBF is a wideband digital receive beamformer for a 32-element array sampled at
460.8 Msps. Each element is calibrated, split into 32 subbands by a 2x-oversampled
polyphase filter bank, and combined into user and auxiliary beams whose weights switch
per beam at a commanded sample time. Each user beam then passes through a per-subband
interference canceller and a synthesis filter bank, and leaves on its own AXI4-Stream
port with a time tag on every sample. Firmware controls the block through an APB4 port and
loads weight tables through an AXI4 port.

This is release 1.0 of the block. Its `ID` register reads 0x444C4E10 (block code `DLN`,
major version 1, minor version 0).

```
 N_ELEM x AXI4-S                                                          N_USER x AXI4-S
 ---------> ingress --> analysis --> beamformer --> canceller --> synthesis --------->
            (deskew,    bank         (user and      (main -       bank, skid
             cal, mask) (32 subbands) aux beams)     w^H aux)     buffer
               ^                        ^               ^
 APB4, AXI4 -> weight banks, register file, loader, commit controller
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
make lint elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, and `make elab` runs the Yosys
structural check. `make coverage` is `make test` on instrumented builds followed by the
coverage report. It runs every unit and top-level test with the same seeds, assertions and
known issues, fails on any other failing test, and then fails below 90% of the RTL's lines
or branches or on a cover point that is missed and not listed. `make test` runs the same
suite without instrumentation for quick runs and ends with a pass and fail count. CI runs
the command above. `make formal` runs the SymbiYosys proofs of the deskew FIFO, skid buffer,
commit controller, AXI loader and issue schedule (all unbounded). `make mutants` runs the
table of 30 deliberate one-line RTL faults in `dv/mutants/table.tsv`, each on a copy of
`rtl/` against the test that must catch it, and `MUTANT_ROWS=m07,m10` runs only the rows
named. `make proto` regenerates the prototype table,
and `make synth` runs the RAM wrapper check (`make ram-check`) and the unit synthesis and
timing. `make gates` takes the small build's synthesized netlist to gate level in groups of
units, each run with the other units simulated from their RTL (see the synthesis
section). For each group in `GATES_RESET_GROUPS` it starts every flop at X in Icarus with
the ASAP7 cell models, holds `rst_ni` low for 8 cycles and checks every control output of
the reset table in the interface specification for 200 cycles after the release. It also
compares them with the table's values during reset and the clearing sweep. For each group
in `GATES_GROUPS` it runs `dp_smoke` on `tb_top` in Verilator, built with `DLN_GATES` and
without the bound checkers, which need the RTL hierarchy. `make pnr` lays out the small build's blocks with the OpenROAD flow, which must
be in `$FLOW_HOME`. The tests need Verilator 5, slang, Yosys, SymbiYosys with Yices and Bitwuzla, eqy,
Verible, Python 3 with NumPy and SciPy. The documents are in `doc/`: the interface
specification, the microarchitecture, the filter bank design, the design review and the
verification plan. The C register header is `sw/dln_regs.h`.

## Measured results

Each figure is printed by the named test as a `MEASURE` line when `make test` runs it, and
the coverage figures are printed by the report at the end of `make coverage`.

| Figure | Target | Large build | Small build | Measured by |
| --- | --- | --- | --- | --- |
| Pass-through reconstruction error, -12 dBFS wideband noise | -60 dB or better | -72.1 dB | -72.3 dB | `make top TEST=dp_passthru` |
| Element-to-beam latency, modem ready | 512 cycles or less | 337 cycles | 334 cycles | `make top TEST=dp_smoke` |
| Latency change across commits and re-syncs | none | none | none | `make top TEST=dp_passthru`, `dp_resync`, `dp_soak` |
| Commits every 50 us with shadow loads, all beams running: lost or repeated samples | none | none in 34,860 blocks | none in 17,430 blocks | `make top TEST=dp_soak` |
| Commits every 50 us (re-points with the auxiliary set) while every beam adapts: lost or repeated samples | none | none in 4 x 17,726 blocks | none in 2 x 16,892 blocks | `make top TEST=adp_soak` |
| Steered beam against the float model | -60 dB or better | -63.6 dB (worst beam) | -63.4 dB | `make top TEST=ctl_steer` |
| Analysis bank error, wideband | 70 dB below signal | 72.0 dB | 72.1 dB | `make unit-afb`, `make unit-afb_small` |
| Synthesis bank reconstruction, wideband | 60 dB below signal | 75.1 dB | 75.1 dB | `make unit-sfb`, `make unit-sfb_small` |
| Prototype aliasing and distortion | -65 dB or better | -88.7 dB, -92.1 dB | same table | `make proto` |
| Output SINR after 256 updates, two interferers 30 dB above noise, below the optimum for the same auxiliary subspace | within 3 dB | 0.8 to 0.9 dB (full band), 1.5 to 2.0 dB (in band) | 0.3 dB | `make top TEST=adp_converge` |
| Re-convergence after an auxiliary-set switch, below the optimum | within 3 dB after 256 updates | 2.0 to 3.0 dB after 150 to 198 updates | 0.3 dB (full band), 0.6 dB (in band) after 156 to 172 updates | `make top TEST=adp_auxswitch` |
| Output SINR 256 and 640 updates after AUX_SEL is widened without a reset, below the optimum for the first selection, then after a reset onto the new selection | within 3 dB | 0.3 to 0.4 dB and 0.2 to 0.4 dB (full band), 0.6 to 0.9 dB and 0.4 to 0.7 dB (in band), then 0.5 to 0.6 dB, 1.1 to 1.4 dB | 0.1 to 0.2 dB (full band), 0.2 to 0.4 dB (in band) at both, then 0.2 to 0.3 dB, 0.3 to 0.5 dB | `make top TEST=adp_auxsel_hold` |
| Output SINR after 256 updates, two CW interferers 1.8 MHz apart in one subband, below the optimum | within 3 dB | 0.8 to 1.0 dB (full band), 1.7 to 2.3 dB (in band) | 0.2 to 0.3 dB | `make top TEST=adp_twotone` |
| Dip before the first post after a calibration commit that changes every phase, and SINR after it, below the optimum | within 3 dB after 256 updates | dip 16.6 to 20.5 dB, then 0.7 to 0.9 dB (full band), 1.5 to 1.9 dB (in band) | dip 17.8 to 19.4 dB, then 0.2 to 0.4 dB | `make top TEST=adp_calrestart` |
| Dip before the first post after an element mask with the auxiliary weights unchanged, and SINR after it, below the optimum for the masked array | within 3 dB after 256 updates | dip 17.0 to 21.9 dB, then 3.3 to 4.1 dB (in band), missed | dip 24.9 to 27.5 dB, then 4.8 to 5.0 dB (in band), missed | `make top TEST=adp_mask` |
| Solver overflow from a burst below full scale on an auxiliary beam's direction (no skip) | fault, frozen weights, recovery after a reset | fault after 78 rounds, weights frozen, recovered within 0.4 dB of a float RLS | fault after 79 rounds, same | `make top TEST=adp_fault` |
| `SOLVER_STATUS.FAULT` cleared, read back to back on the APB port: adapt reset, auxiliary switch, calibration restart | within 2 cycles of the write, when the switching frame leaves the beamformer, 1 to 3 rounds after the restart frame | first read after the write, 63 cycles after frame T entered (bounds 15 and 110), 2.3 to 2.4 rounds after the restart frame entered | first read after the write, 53 cycles (bounds 15 and 107), 2.5 rounds | `make top TEST=adp_fault_clear` |
| `COMMIT` or `CANCEL` write waiting through reset and the clearing sweep | completes 1 cycle after `INIT_DONE`, refused as the reference model decides | every request set up before `INIT_DONE` completes in the cycle after the first with `INIT_DONE` high, refused with `NO_TIME` or `CANCEL_NONE` | same | `make top TEST=ctl_reset_commit` |
| RTL lines and branches reached by the whole suite, both builds merged, after the listed exclusions | 90% or more of each | 596 of 596 line points (100.0%), 500 of 501 branch points (99.8%) | merged into the same figure | `make coverage` |
| Cover points of the test plan hit | every one, or listed with a reason | 56 of 56, none listed | merged into the same figure | `make coverage` |
| Back-substitution rounding bias against the documented rounding of the float solution | within 1/32 LSB | -0.002 and +0.003 LSB (real, imaginary) | -0.006 and -0.003 LSB | `make unit-qrd_bsub` |
| Back-substitution solutions past the formats not saturated as specified | none | none of 2,401 weight parts | none of 1,205 | `make unit-qrd_bsub` |
| Clock, worst setup slack at 2170 ps (460.8 MHz), ASAP7 slow corner, before placement | zero or positive | +198 ps (worst unit, ingress) | +222 ps (whole block, before the overlap-add split) | `make synth` |
| Formal proofs of the deskew FIFO, skid buffer, commit controller, AXI loader and issue schedule | every property proved | 5 proofs, all unbounded, and their 5 cover tasks reached | the same proofs, at their own small sizes | `make formal` |
| One-line RTL mutants caught | each killed, proved equivalent, or waived (at most two) | 25 killed, 3 proved equivalent, 2 waived, none survive | the same table, whose tests are unit tests | `make mutants` |

Synthesis with Yosys and timing with OpenSTA at 2170 ps on the ASAP7 slow corner
(`make synth`, no wire parasitics). Before timing, every input port is buffered and
high-fanout nets are repaired, as placement would do. Cell counts leave out the macros.
The large build is synthesized per channel: each repeated unit is mapped once, flat, with
one element, beam or lane. The weight bank is synthesized flat and whole in both builds,
and its macros are mostly the beam weight tables in register-file macros (552 in the large
build and 72 in the small build).

| Unit | Cells | Macros | Worst setup slack |
| --- | --- | --- | --- |
| ingress (one lane) | 12,188 | 0 | 198 ps |
| afb (one element) | 101,531 | 0 | 577 ps |
| afb history RAM (16 x 1024) | 1 | 23 | 1518 ps |
| comb control (one element, one user and one auxiliary beam) | 20,950 | 0 | 583 ps |
| cmac_sum (one 32-term beam sum) | 164,767 | 0 | 211 ps |
| canc (one beam) | 88,598 | 12 | 589 ps |
| power (four beams) | 48,658 | 0 | 592 ps |
| sfb (one beam) | 59,315 | 16 | 275 ps |
| wbank, large build | 60,208 | 553 | 206 ps |
| wbank, small build | 22,201 | 73 | 321 ps |
| snap | 13,597 | 56 | 825 ps |
| qrd (without its cell array) | 46,940 | 82 | 475 ps |
| qrd boundary cell | 66,215 | 0 | 785 ps |
| qrd internal cell | 108,997 | 0 | 789 ps |

The whole small build (`make synth SYNTH_UNITS=top_small_hier`) is synthesized in one run
with its hierarchy kept where it repeats. Each repeated part in the table below the whole
block is mapped once in its own run, and the rest of the block is mapped flat around the
parts, which it holds as black boxes. The assembled netlist is then timed whole, so paths
that cross the part boundaries are included. Its worst path is the same inverse FFT
twiddle product as in the sfb unit. A flat run of the whole small build was tried first and
stopped after 33 minutes, because Yosys already held 8.6 GB in coarse optimization, before
technology mapping multiplies the netlist, and the machine has 23 GB for several runs.

The sfb unit and the synthesis channel were synthesized again after the overlap-add was
split. Their worst path is still the inverse FFT twiddle product, which the split does not
touch, and its slack moved from 125 ps to 275 ps in the sfb unit and from 222 ps to 66 ps in
the channel, because ABC maps each flattened unit as one netlist. The whole block and the
gate-level runs below have not been repeated since, so their figures are from the channel
before the split.

| Small build | Instances | Cells | Macros | Worst setup slack |
| --- | --- | --- | --- | --- |
| whole block, timed whole | 1 | 2,231,329 | 141 | 222 ps |
| analysis branch (afb_branch) | 8 | 39,001 | 0 | 238 ps |
| analysis FFT (afb_fft) | 8 | 20,928 | 0 | 175 ps |
| comb control, timed with its 12 beam sums (comb_small) | 1 | 9,611 | 0 | 532 ps |
| beam sum of 8 terms (cmac_small) | 12 | 40,905 | 0 | 224 ps |
| qrd internal cell (qrd_icell) | 4 | 108,997 | 0 | 789 ps |
| synthesis channel (sfb_chan) | 2 | 58,135 | 16 | 66 ps |

For the gate-level runs the small build is synthesized a second time with every unit of
`dln_top` in a netlist of its own (`make synth SYNTH_UNITS=top_small_units`), so that only
the top level's glue is mapped flat. Each unit is synthesized with the parameters that the
small build gives it, and its repeated parts are mapped once each as above. With Yosys and
OpenROAD capped at 6 GB (`SYNTH_MEM_GB=6`), every unit was synthesized and timed, but the
timing of the whole block ran out of memory, so the block is timed whole only as
`top_small_hier` above.

| Unit (netlist) | Instances | Cells each |
| --- | --- | --- |
| top-level glue (top_small_units) | 1 | 12 |
| reset synchronizer (rst_sync) | 1 | 5 |
| ingress (ingress_small) | 1 | 86,832 |
| analysis bank control and history (afb_small) | 1 | 292,560 |
| analysis branch (afb_branch) | 8 | 39,001 |
| analysis FFT (afb_fft) | 8 | 20,928 |
| beamformer control (comb_small) | 1 | 9,611 |
| beam sum of 8 terms (cmac_small) | 12 | 40,905 |
| snapshot unit (snap_small) | 1 | 7,106 |
| solver control, boundary cell and back-substitution (qrd_small) | 1 | 117,790 |
| solver internal cell (qrd_icell) | 4 | 108,997 |
| canceller (canc_small) | 1 | 174,049 |
| synthesis bank control (sfb_small) | 1 | 1,323 |
| synthesis channel (sfb_chan) | 2 | 58,272 |
| power meter (power_small) | 1 | 24,866 |
| weight bank (wbank_small) | 1 | 22,296 |

The netlist holds 2,259,274 cells in all. Taken whole it fits neither simulator in the
6 GB that each tool may use (`GATES_MEM_GB`), so `make gates` runs it in groups of units.
In each run the top-level glue and the group's units are simulated at gate level and every
other unit from its RTL, and the groups together put every cell at gate level at least
once in the reset runs and once in the `dp_smoke` runs. A group can name a unit
(`canc_small`), a unit without some of its parts (`qrd_small-qrd_icell`), or a repeated part
alone inside its parent's RTL (`qrd_icell`). Icarus needs memory for every instance and
Verilator mostly for every distinct module, so the reset runs (`GATES_RESET_GROUPS`) and the
test runs (`GATES_GROUPS`) have their own groups. At most two runs go at once
(`GATES_PARALLEL`), each step waits until the machine has the memory it may need, and the
large steps (Icarus, the cell flattening and Verilator) start one at a time.
`make gates` passes only if every run passes and the groups cover every unit.

| Group | Cells at gate level | Run | Result | Icarus or Verilator | C++ build | Simulation |
| --- | --- | --- | --- | --- | --- | --- |
| `afb_small-afb_branch-afb_fft` | 292,572 | dp_smoke, Verilator | passed | 235 s, 3.1 GB | 557 s, 1.9 GB | 1 s, 17 MB |
| `canc_small` | 174,061 | dp_smoke, Verilator | passed | 189 s, 2.5 GB | 549 s, 1.5 GB | 1 s, 16 MB |
| `qrd_small-qrd_icell` | 117,802 | dp_smoke, Verilator | passed | 129 s, 1.8 GB | 492 s, 1.3 GB | 1 s, 14 MB |
| `qrd_icell` | 436,000 | dp_smoke, Verilator | passed | 310 s, 4.8 GB | 1494 s, 2.4 GB | 6 s, 25 MB |
| `sfb_small` | 117,879 | dp_smoke, Verilator | passed | 125 s, 1.7 GB | 487 s, 1.3 GB | 1 s, 14 MB |
| `comb_small,afb_branch,afb_fft` | 979,915 | dp_smoke, Verilator | not built, Verilator failed | 122 s, 6.0 GB | - | - |
| `ingress_small,power_small,snap_small,rst_sync,wbank_small` | 141,117 | dp_smoke, Verilator | passed | 182 s, 2.4 GB | 512 s, 1.5 GB | 1 s, 16 MB |
| `afb_small-afb_branch-afb_fft,sfb_small` | 410,439 | reset from X, Icarus | passed, 3933 checks, 0 errors | 307 s, 4.4 GB | - | 149 s, 1.7 GB |
| `afb_branch,afb_fft` | 479,444 | reset from X, Icarus | not built | 5 s, 957 MB | - | - |
| `qrd_small` | 553,790 | reset from X, Icarus | passed, 3933 checks, 0 errors | 174 s, 5.1 GB | - | 102 s, 2.1 GB |
| `comb_small` | 500,483 | reset from X, Icarus | passed, 3933 checks, 0 errors | 170 s, 5.0 GB | - | 99 s, 2.1 GB |
| `canc_small,ingress_small,power_small,snap_small,rst_sync,wbank_small` | 315,166 | reset from X, Icarus | passed, 3933 checks, 0 errors | 193 s, 3.7 GB | - | 88 s, 1.4 GB |

The table lists every run of one `make gates JOBS=2`, started at 22:00 on a machine shared
with three layout runs, whose memory held most steps back until enough was free. That run
was made before the large steps were made to start one at a time. The glue's 12 cells are
at gate level in every run. `dp_smoke` passed in every group that Verilator could build,
with the same figures as on the RTL (-73.6 dB error and 334 cycles of latency), and every
reset run that Icarus could build passed. The group of the beamformer control with its
twelve beam sums and the analysis branches and FFTs alone stopped at the 6 GB cap in
Verilator, so those parts (979,903 cells) have not run `dp_smoke` at gate level, and
`make gates` fails (see the known issues). The reset run of the analysis branches and FFTs
alone was not built, because Yosys wrote the RTL of the analysis bank with parameters on
their instances, which their netlists do not have. A second `make gates JOBS=2 GATES_GROUPS=none GATES_RESET_GROUPS=afb_branch,afb_fft`, with
the parameters dropped from those instances, then passed that run (479,444 cells at gate
level, 3,933 checks and no error, built in 147 s and 4.8 GB, run in 354 s and 2.0 GB), so
every cell of the netlist has passed the reset from X at gate level in one of the runs.
An earlier run of the whole analysis bank in one group (771,992 cells) stopped at the 6 GB
cap in Icarus after 303 s.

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
utilization of 40%, a placement density of 0.60 and a hold repair margin of 35 ps, except
sfb_ola_sum, whose margin is 15 ps (see below).

| Block | Top and parameters | Cells | Macros | Die area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| snap | dln_snap (N_USER=2, N_AUX=4) | 7,247 | 16 | 7,787 | 573.9 | 67.8 | 1192.9 | 20.1 | 0 | 0 |
| qrd_forget | dln_qrd_forget | 1,386 | 0 | 657 | 1016.5 | 66.9 | 1383.5 | 29.0 | 0 | 0 |
| qrd_gain | dln_qrd_gain (WIDTH=32, INVERSE=1) | 2,084 | 0 | 1,092 | 645.7 | 68.5 | 1204.6 | 29.9 | 0 | 0 |
| sfb_weight_lo | dln_sfb_ola_weight (FIRST_GROUP=0, N_GROUP=8) | 22,222 | 0 | 7,366 | 161.2 | 29.0 | 1223.2 | 4.1 | 0 | 0 |

These four blocks meet every check at both corners. The snapshot unit, which missed hold
at the fast corner by 21.7 ps on its output ports under the earlier SDC, meets it with
20.1 ps to spare. The other blocks have not been laid out to the end, for the reasons in
the next table. Detailed routing took 30 to 70 minutes a block and 5 to 8.5 GB, so only
two blocks can route at once on the 23 GB machine beside other work, and two runs were
stopped by the machine's memory limit when more ran at once.

| Block | Top and parameters | Cells after synthesis | Status |
| --- | --- | --- | --- |
| ingress_lane | dln_ingress (N_ELEM=1) | 16,380 | stopped in detailed routing twice (once by the machine's memory limit, once from outside), not finished |
| afb_half | dln_afb_branch_half | 30,029 | stopped in detailed routing twice, as for ingress_lane, not finished |
| sfb_ola_sum | dln_sfb_ola_sum | 4,354 | first run stopped in clock tree synthesis, where the hold repair reached its buffer limit with 757 macro input pins under the 35 ps margin (the RAM macros ask for 50 ps of hold); the second and third, with a 15 ps margin, passed clock tree synthesis and were stopped in detailed routing, not finished |
| cordic_rot | dln_cordic_rot (WIDTH=32, ITER=27, PREROT=1) | 29,990 | stopped in detailed routing with 7,464 violations after its second pass, to free memory, not finished |
| sfb_weight_hi | dln_sfb_ola_weight (FIRST_GROUP=8, N_GROUP=8) | 22,913 | not run |
| sfb_skid | dln_sfb_skid | 13,209 | not run |
| wbank | dln_wbank (N_ELEM=8, N_USER=2, N_AUX=4) | 22,733 | not run |
| afb_fft | dln_afb_fft | 27,335 | not run |
| sfb_ifft | dln_ifft32 | 25,100 | not run |
| comb_ctrl | dln_comb (N_ELEM=1, N_USER=1, N_AUX=1) | 31,477 | not run |
| power | dln_power (N_USER=2) | 35,626 | not run |
| cordic_vec, qrd_bsub, canc_beam, cmac_sum | see `syn/pnr/blocks.list` | not synthesized in the flow | not run |

The cell counts of wbank, afb_fft, sfb_ifft, comb_ctrl, power and sfb_skid come from the
flow's synthesis of an earlier state of the RTL. The weight bank has since lost one unused
input.

The synthesis overlap-add (`dln_sfb_ola`, 45,560 cells whole) is laid out as its three
sub-blocks, which together hold all of its logic: two tap-group weighting blocks of eight
groups each, which differ only in their coefficients, and the partial-sum block with the
RAM, the adders and the output rounding. Each weighting block rounds the inverse FFT
outputs for itself, so that it can be laid out alone. The analysis polyphase branch
(`dln_afb_branch`, 59,538 cells whole) is laid out as its two halves, one per frame
parity, which are the same module. The solver's boundary and internal cells and its
control, with the cell array, are not in the list, because only their parts fit under
40,000 cells.

## Known issues

- Masking an element while a beam's canceller is converged lowers that beam's SINR by 17 to
  22 dB (large build) and 25 to 28 dB (small build) until the first post after the solver's
  restart (up to 114 rounds), because the canceller keeps the weights solved for the old
  array until then (`make top TEST=adp_mask`). A calibration commit behaves the same way.
- The 3 dB SINR target is met with users at about 11 dB in-band SNR. With a user at about
  27 dB the block, like a float RLS, ends about 15 dB below the optimum after 256 updates.
- Each beam stream runs at the port's full rate, so the skid buffer can absorb modem stalls
  but cannot drain the backlog while the stream runs; stalls totalling more than 48 cycles
  lose a block (counted and flagged).
- An element masked with the auxiliary (blocking) weights left unchanged ends 3.3 to 4.1 dB
  (large build, in band) and 4.8 to 5.0 dB (small build, in band) below the optimum for
  the masked array at the last post within 256 updates, because the auxiliary beams no
  longer null the users and the restarted solver cancels part of them. A float RLS and the
  Wiener solution with the user present end as far below, so `adp_mask` fails in both
  builds.
- Two mutants (m22, m23) are waived: each changes the reset value of a register that is
  reloaded on the first edge after reset, which eqy cannot compare.
- A restart every 50 us (faster than the 114-round spacing) keeps a re-pointed beam from
  ever posting, so it runs without cancellation until the re-points slow down
  (`make top TEST=adp_soak`, `adp_fastrestart`).
- `make gates` fails on the small build, because the beamformer control with its twelve
  beam sums and the analysis branches and FFTs (979,903 cells) have not run `dp_smoke` at
  gate level. Their group stopped at the 6 GB cap in Verilator after 122 s, before the C++
  build. The solver's four internal cells alone needed 5.1 GB in Verilator and the solver
  control (117,790 cells) only 1.9 GB, so Verilator seems to expand the repeated
  instances of a module, which has not been checked. The beam sums cannot run alone
  inside the beamformer's RTL, because the canceller's RTL uses the same module with
  other parameters. Every other unit passed `dp_smoke` at gate level, and every cell of
  the netlist passed the reset from X at gate level in one of the reset runs.
- Layout (`make pnr`, see Layout) is complete for four of the small build's blocks
  (snap, qrd_forget, qrd_gain and sfb_weight_lo), which meet every check at both corners.
  Four more (ingress_lane, afb_half, sfb_ola_sum and cordic_rot) were stopped in detailed
  routing before they finished, and the other eleven have not been run. `make pnr`
  therefore fails.
- Coverage misses one reachable branch, the saturation of the ingress gap-run counter,
  because no test holds a lane in gaps for more than 65,535 cycles. Verilator gives package
  functions no points and never counts an `if` arm that ends in `return`, so the saturation
  arms of those functions (in the solver's back-substitution among them) are not measured.
- Writes of `AUX_SEL` or `INPUT_SHIFT` without `RESET` are not clean. The canceller follows
  a new `AUX_SEL` at the next frame while the solver keeps the selection of its last
  restart, and a new `INPUT_SHIFT` applies to every solver pass after the write, so one
  update can mix two scalings. The interface specification tells firmware to write both
  with `RESET`.
- The Newton-Raphson reciprocal of the back-substitution is biased low, by up to about 2.3
  units in the last place of its 16-bit mantissa, so weights come out about 2.5e-5 small on
  average. This is inside the 2^-13 the specification allows.
