# Mohair-BDM

Mohair-BDM is a four-carrier SC-FDMA return-link burst receiver for the hub
baseband ASIC of a satellite gateway, written in SystemVerilog. It takes four
30.72 Msps carriers, runs the FFT, channel estimation, MMSE equalization, a
mixed-radix inverse DFT and soft demapping, recovers the rate-matched code
blocks, combines them with a 2,048-process HARQ buffer in external memory and
turbo-decodes them, all on one 399.36 MHz clock. The host posts jobs in a
descriptor ring and reads completions from a completion ring.

```
 carrier 0..3 -> mh_ingress -> mh_fft -> mh_chest (RE store) -> mh_eq -> mh_idft -> mh_demap
                                                                                     |
                    memory (output) <- mh_crc <- mh_tdec <- mh_harq <- mh_rrec <-----+
                                                            |    ^
                                                            v    |  memory (HARQ buffers)
 AXI4-Lite -> mh_regs (registers, tables, time, interrupt)
 AXI4 master <- mh_bus <- mh_ctl (rings, jobs), mh_harq, mh_crc
```

The specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, the front-end number formats in
`doc/frontend_formats.rst`, and the review of the plan in
`doc/design_review.rst`. Software uses `sw/mh_bdm_regs.h`.

## What works

- The whole receive chain at the top level, with every unit wired into
  `mh_bdm`: QPSK, 16QAM and 64QAM jobs on one or four carriers, one or several
  code blocks, K = 40 with filler bits, transmissions longer than the circular
  buffer, HARQ retransmission combining, several jobs on one subframe.
- Descriptor validation with each ILLEGAL kind rejected before it takes a slot
  or a process, PROCESS_BUSY, HARQ NEW, RETX and DISABLED modes, host flush,
  disable and enable, also on a process owned by a waiting job.
- 256QAM at M = 75 (radix 5) with saturated soft values, and a full-band
  QPSK job.
- The kill path: carrier abort while jobs wait and while a HARQ write-back is
  in flight, deadlines while waiting and during the decode, a subframe already
  gone from the RE store, a bad subframe after a lost marker, a muted carrier
  reported as CRC_FAIL, a HARQ read error decoded uncombined (also followed by
  a flush), a completion write error retried.
- A reset in the middle of traffic, also with a memory burst open, with an
  access on the register and carrier ports in the first cycle after it, from
  random initial state.
- The reduced build (`ENABLE_256QAM = 0`, `ENABLE_ENC = 0`) passes lint.

The turbo decoder runs one engine, and the encoder is not built; see the known
issues.

## Running

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3 with NumPy
and SciPy, and rumur for the protocol models. `.ci/run` installs SciPy when it
is missing and runs lint, elaboration, the tests, the formal proofs and the
mutants.

| command | what it does |
|---|---|
| `make test` | every unit test, the model's self-test and every top-level case; prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each on a copy, against its test |
| `make formal` | SymbiYosys proofs: bus routing and W order, process-table ownership, descriptor and completion ring order (`dv/formal/README.rst`) |
| `make model` | the two Murphi models of the HARQ protocol, and three broken copies that must fail |
| `make unit T=<name>` | one unit test from `dv/unit/<name>` |
| `make top T=<name>` | one top-level case from `dv/top/tests.txt` |
| `make bler-model` | the floating-point decoder's BLER near its 10 % point |

A top-level case is written by the reference model (`dv/model/mkcase.py`) and
run by the testbench against a behavioral memory with 120 cycles of latency.
Tests listed in `dv/known_failures.txt` fail without failing the run and are
named in its output; the list is empty at present.

## Measured results

| figure | value | measured by |
|---|---|---|
| FFT against the rounded ideal | max error 1 LSB, SNR at least 52.8 dB for QAM at -26 dBFS | `make unit T=fft` |
| Ingress derotation | SNR 67.0 dB | `make unit T=ingress` |
| Reference generation, every legal M | max error 8.7e-4 | `make unit T=chest_zc` |
| MMSE equalizer against NumPy | max error 0.97 LSB | `make unit T=eq` |
| Inverse DFT, all 34 legal M | max error 2.02 LSB, SNR 71.2 dB | `make unit T=idft` |
| Demapper against NumPy max-log | within 1 LSB | `make unit T=demap` |
| Decoder cycles per block, one engine, six iterations | 911 (K = 40), 6,639 (K = 528), 74,258 (K = 6,144) | `make unit T=tdec` |
| Kill of 64 waiting jobs, 120-cycle memory | last completion 2,040 cycles after the abort | `make unit T=ctl` |
| Floating-point model, K = 6,144, rate 1/3, QPSK, eight iterations | 10 % BLER at about 0.43 dB Eb/N0 (1,000 blocks per point) | `make bler-model` |
| RTL decoder BLER at 0.43 dB over 300 fixed-seed blocks (requirement: at most 15 %) | 38.7 %, float model 11.7 % on the same blocks; the RTL reaches 10 % near 0.54 dB | `make bler-rtl` |
| Protocol models | 2,475,024 and 65,267 states, no error | `make model` |
| Deliberate one-line faults | 30 rows: 27 caught by their test, 3 proved equivalent with eqy | `make mutants`, `make mutants-eqy` |
| Unit synthesis, ASAP7 slow corner, before placement, 2.504 ns | 12 of 13 units meet timing; mh_tdec misses by 15 ps on one endpoint | `make synth UNIT=<module>`, table in `syn/README.rst` |

## Known issues

- The turbo decoder runs one engine. At K = 6,144 and six iterations it
  decodes at about 33 Mb/s against the 400 Mb/s target, so the decoder
  throughput, the full-load four-carrier measurement and the 16-bank crossbar
  are not met or built. Decoder word realignment for M not divisible by 4
  (review case R13) cannot arise at one engine and is not tested.
- The forward-link encoder (mh_enc) is not built. Encode descriptors complete
  as ILLEGAL in every build.
- Units are synthesized and timed one at a time before placement only, with
  an ideal clock and no wires. mh_tdec misses 2.504 ns by 15 ps, on an
  unbuffered read address that fans out to 48 register files. The whole
  design has not been synthesized, the fast corner and hold are not timed,
  and no layout has been run. The stock one-read-one-write macros are at most
  128 words deep, so mh_rrec maps to 312 macros and mh_fft to 34; a deeper
  two-port memory or an RTL change is needed before layout.
- The RTL decoder misses the BLER target: 38.7 % at the model's 10 % point
  against at most 15 %, about 0.1 dB worse than the float model and one more
  iteration on average (`make bler-rtl`, which fails). A bit-exact fixed-point
  copy of the decoder places the loss in the backward start metric of each
  32-step window, a guess in the first iteration and handed off afterwards:
  windows of 64 would lose 74 of the 300 blocks instead of 116, a full
  backward pass 43. Longer backward training costs about 32 cycles per
  half-iteration against the M + W + 32 budget, so the fix is open. The
  decoder unit test prints the same loss as a known issue at moderate SNR.
- No coverage run exists yet. The formal proofs cover the bus, the process
  table and the two ring writers; that every accepted job completes, and that
  every exit releases its HARQ lock, are shown by simulation only.
- With an all-zero TB CRC start, all-zero decisions pass the CRC. Only a code
  block without any non-zero soft value is caught (ALL_ZERO); a parity-only
  transmission that decodes to zeros would still report OK.
- The inverse DFT leaves about 6 x (N1 - N0) idle output cycles when the size
  grows from N0 to N1 between jobs.
- Memories above 4,096 bits held in flip-flops: the decoder's written flags
  (2 x 6,144 bits) and the slot age matrix in mh_ctl (4,096 bits).
- mh_rrec's busy bitmap does not cover the staging clear sweep that follows a
  drain or a kill; the slot cannot be reached again until the sweep ends.
- The testbench uses one seed per run and does not check STAT_KILLED,
  STAT_CB, NOISE_VAR or TIMING_OFFSET.
