# Delano-DBF

Delano-DBF is a wideband digital receive beamformer for a 32-element array sampled at
460.8 Msps. Each element is calibrated, split into 32 subbands by a 2x-oversampled
polyphase filter bank, and combined into user and auxiliary beams whose weights switch
per beam at a commanded sample time. Each user beam then passes through a per-subband
interference canceller and a synthesis filter bank, and leaves on its own AXI4-Stream
port with a time tag on every sample. Firmware controls the block through an APB4 port and
loads weight tables through an AXI4 port.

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
make lint elab test formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` runs the Yosys
structural check, and `make test` runs every unit and top-level test and ends with a pass
and fail count. `make formal` runs the SymbiYosys proofs of the deskew FIFO, skid buffer,
commit controller, AXI loader and issue schedule (all unbounded). `make mutants` runs the
table of 30 deliberate one-line RTL faults in `dv/mutants/table.tsv`, each on a copy of
`rtl/` against the test that must catch it. `make coverage` runs the same tests as
`make test` on instrumented builds and fails below 90% of the RTL's lines or branches or
on a cover point that is missed and not listed. `make proto` regenerates the prototype table,
and `make synth` runs the RAM wrapper check (`make ram-check`) and the unit synthesis and
timing. `make pnr` lays out the small build's blocks with the OpenROAD flow, which must be
in `$FLOW_HOME`. The tests need Verilator 5, slang, Yosys, SymbiYosys with Yices and Bitwuzla, eqy,
Verible, Python 3 with NumPy and SciPy. The documents are in `doc/`: the interface
specification, the microarchitecture, the filter bank design, the design review and the
verification plan. The C register header is `sw/dln_regs.h`.

## Measured results

Each figure is printed by the named test as a `MEASURE` line when `make test` runs it.

| Figure | Target | Large build | Small build | Measured by |
| --- | --- | --- | --- | --- |
| Pass-through reconstruction error, -12 dBFS wideband noise | -60 dB or better | -72.1 dB | -72.3 dB | `make top TEST=dp_passthru` |
| Element-to-beam latency, modem ready | 512 cycles or less | 337 cycles | 334 cycles | `make top TEST=dp_smoke` |
| Latency change across commits and re-syncs | none | none | none | `make top TEST=dp_passthru`, `dp_resync`, `dp_soak` |
| Commits every 50 us with shadow loads, all beams running: lost or repeated samples | none | none in 34,860 blocks | not run | `make top TEST=dp_soak` |
| Commits every 50 us (re-points with the auxiliary set) while every beam adapts: lost or repeated samples | none | none in 4 x 17,726 blocks | none in 2 x 16,892 blocks | `make top TEST=adp_soak` |
| Steered beam against the float model | -60 dB or better | -63.6 dB (worst beam) | -63.4 dB | `make top TEST=ctl_steer` |
| Analysis bank error, wideband | 70 dB below signal | 72.7 dB | not run | `make unit-afb` |
| Synthesis bank reconstruction, wideband | 60 dB below signal | 75.1 dB | not run | `make unit-sfb` |
| Prototype aliasing and distortion | -65 dB or better | -88.7 dB, -92.1 dB | same table | `make proto` |
| Output SINR after 256 updates, two interferers 30 dB above noise, below the optimum for the same auxiliary subspace | within 3 dB | 0.8 to 0.9 dB (full band), 1.5 to 2.0 dB (in band) | 0.3 dB | `make top TEST=adp_converge` |
| Re-convergence after an auxiliary-set switch, below the optimum | within 3 dB after 256 updates | 2.0 to 3.0 dB after 150 to 198 updates | not run | `make top TEST=adp_auxswitch` |
| Output SINR after 256 updates, two CW interferers 1.8 MHz apart in one subband, below the optimum | within 3 dB | 0.8 to 1.0 dB (full band), 1.7 to 2.3 dB (in band) | 0.2 to 0.3 dB | `make top TEST=adp_twotone` |
| Dip before the first post after a calibration commit that changes every phase, and SINR after it, below the optimum | within 3 dB after 256 updates | dip 16.6 to 20.5 dB, then 0.7 to 0.9 dB (full band), 1.5 to 1.9 dB (in band) | dip 17.8 to 19.4 dB, then 0.2 to 0.4 dB | `make top TEST=adp_calrestart` |
| Dip before the first post after an element mask with the auxiliary weights unchanged, and SINR after it, below the optimum for the masked array | within 3 dB after 256 updates | dip 17.0 to 21.9 dB, then 3.3 to 4.1 dB (in band), missed | dip 24.9 to 27.5 dB, then 4.8 to 5.0 dB (in band), missed | `make top TEST=adp_mask` |
| Solver overflow from a burst below full scale on an auxiliary beam's direction (no skip) | fault, frozen weights, recovery after a reset | fault after 78 rounds, weights frozen, recovered within 0.4 dB of a float RLS | fault after 79 rounds, same | `make top TEST=adp_fault` |

Unit synthesis with Yosys and timing with OpenSTA at 2170 ps on the ASAP7 slow corner
(`make synth`, large build, one channel of each repeated unit, no wire parasitics). The
weight bank is synthesized whole in both builds (`make synth SYNTH_UNITS="wbank wbank_small"`),
with its beam weight tables in register-file macros, and its cell count leaves out the
macros. The wbank rows were timed with buffered input ports, and the other rows come from
an earlier run without that step.

| Unit | Cells | Worst setup slack |
| --- | --- | --- |
| ingress (one lane) | 12,200 | 317 ps |
| afb (one element) | 100,817 | 522 ps |
| cmac_sum (one 32-term beam sum) | 164,767 | 216 ps |
| comb control | 20,959 | 597 ps |
| canc (one beam) | 88,718 | 577 ps |
| power (four beams) | 48,658 | 592 ps |
| sfb (one beam) | 59,206 | 162 ps |
| wbank, large build (weight tables: 552 fakeregfile_32x46 macros, 45,492 um2) | 52,019 | 239 ps |
| wbank, small build (weight tables: 72 fakeregfile_32x46 macros, 5,934 um2) | 20,131 | 505 ps |
| snap | 11,998 | 824 ps |
| qrd (without its cell array) | 47,127 | 468 ps |
| qrd boundary and internal cells | 66,215 and 108,997 | 785 ps and 789 ps |

### Layout

`make pnr` takes the small build's blocks through the stock OpenROAD flow on ASAP7 at
2170 ps, from one flow configuration and one SDC in `syn/pnr/`, with setup and hold
checked at the slow (WC) and fast (BC) corners. The blocks and their parameters are
listed in `syn/pnr/blocks.list`. A unit over 40,000 cells after synthesis is split into
its sub-blocks or laid out at a reduced size. Every port is timed against a virtual clock
whose source latency (200 ps) stands for a neighbouring block's clock tree, with input
delays of 434 ps (maximum) and 108.5 ps (minimum) and output delays of 434 ps and 0 ps.
You can pick blocks with `PNR_BLOCKS="snap power"` and set the build folder with
`PNR_BUILD`. `syn/pnr_report.py` reads the flow's reports and prints the table below. It
fails on a block whose reports are missing, on a line it cannot parse, and on a block
with a DRC violation, an unrouted net or a negative slack.

Slacks are in ps and cells exclude the macros. The hold repair margin was 10 ps for
snap, ingress_lane and qrd_forget, and 60 ps for qrd_gain.

| Block | Top and parameters | Cells | Macros | Die area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| snap | dln_snap (N_USER=2, N_AUX=4) | 7,270 | 16 | 7,824 | 700.0 | 55.7 | 1170.0 | -21.7 | 0 | 0 |
| ingress_lane | dln_ingress (N_ELEM=1) | 16,003 | 0 | 5,891 | 176.5 | 48.7 | 785.4 | -18.3 | 0 | 0 |
| qrd_forget | dln_qrd_forget | 1,386 | 0 | 657 | 1061.3 | 64.7 | 1329.4 | 1.6 | 0 | 0 |
| qrd_gain | dln_qrd_gain (WIDTH=32, INVERSE=1) | 2,084 | 0 | 1,092 | 701.1 | 122.4 | 1157.4 | 49.2 | 0 | 0 |

The solver's forgetting-factor stage (qrd_forget) and gain stage (qrd_gain) meet every
check. The snapshot scheduler and the ingress lane miss hold at the fast corner on output
ports (by 21.7 ps on `snap_qrd_issue` and 18.3 ps on `ingress_wbank_time`), because the
hold repair after global routing left only its 10 ps margin and the extracted final
timing lost about 30 ps more. A second attempt at snap with a 60 ps margin stopped in
clock tree synthesis, where the hold repair reached its buffer limit with 2,133 endpoints under
the margin, so the figures above are the best for snap. The margin is now 35 ps. The
second attempt at ingress_lane and a first run of sfb_skid, both with that margin, had
not finished when this table was written.

The other blocks have not been laid out. The synthesized cell counts of those that were
synthesized are as follows.

| Block | Top and parameters | Cells after synthesis | Status |
| --- | --- | --- | --- |
| power | dln_power (N_USER=2) | 35,626 | not run |
| sfb_skid | dln_sfb_skid | 13,209 | running |
| comb_ctrl | dln_comb (N_ELEM=1, N_USER=1, N_AUX=1) | 31,477 | not run |
| wbank | dln_wbank (N_ELEM=8, N_USER=2, N_AUX=4) | 22,733 | not run |
| afb_fft | dln_afb_fft | 27,335 | not run |
| sfb_ifft | dln_ifft32 | 25,100 | not run |
| sfb_ola | dln_sfb_ola | 45,560 | over 40,000 cells |
| afb_branch | dln_afb_branch | 59,538 | over 40,000 cells |

The synthesis overlap-add (`dln_sfb_ola`) and the analysis polyphase branch
(`dln_afb_branch`) have no parameter and no sub-block to split them by, so they cannot be
laid out until their RTL is split. The blocks cordic_rot, cordic_vec, qrd_bsub,
canc_beam and cmac_sum were not synthesized or laid out. The
solver's boundary and internal cells and its control, with the cell array, are not in
the list, because only their parts fit under 40,000 cells.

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
- Mutant m07 survives `make mutants`: rounding the back-substitution solution down instead
  of to nearest moves a weight by 2^-15, which the float RLS reference cannot resolve. It
  needs a bit-exact back-substitution check and is listed in `dv/known_issues.list`.
- Mutant m32 survives `make mutants`: lowering the clip limit of an inverse FFT stage
  product by one bit is not seen, because `unit-sfb` never drives a stage product to its
  clip limit. It needs a full-scale case and is listed in `dv/known_issues.list`.
- Two mutants (m22, m23) are waived: each changes the reset value of a register that is
  reloaded on the first edge after reset, which eqy cannot compare.
- A restart every 50 us (faster than the 114-round spacing) keeps a re-pointed beam from
  ever posting, so it runs without cancellation until the re-points slow down
  (`make top TEST=adp_soak`, `adp_fastrestart`).
- Not built yet: the gate-level run, and the layout of most blocks (`make pnr`, see
  Layout). `make coverage` is not part of
  CI yet. Its last complete run, on an earlier state of the RTL without the latest tests,
  gave 99.7% of Verilator's line points and 99.6% of its branch points with every cover
  point hit, and no complete run has been made since. Verilator gives package functions no
  points, so their saturation arms are not measured. The analysis and synthesis unit tests
  run the large build only.
