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

- Lane deskew with alignment to a 64-bit sample-time counter, gap zero-fill, link-drop,
  underrun and overrun counters
- Per-element complex calibration and element masking, switched at a commanded sample
- 256-tap prototype, 32 subbands decimated by 16, pipelined 32-point FFT and inverse FFT
- 4 user and 8 auxiliary beams in every subband (768 complex multiply-accumulates per
  cycle in the large build), true-time delay by per-subband weights
- Double-banked weight tables with commits per beam at a sample time, refusal codes,
  cancels and re-sync handling
- Canceller datapath with per-subband double-banked weights (the adaptive solver is not
  yet connected, see Known issues)
- Block-based skid buffer per beam with counted drops and discontinuity flags

The specification is in `doc/interface.rst`.

## Running

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` runs the Yosys
structural check, and `make test` runs every unit and top-level test. `make proto`
regenerates the prototype table. The tests need Verilator 5, slang, Yosys, Python 3 with
NumPy and SciPy.

## Measured results

## Known issues
