# Mohair-BDM

Mohair-BDM is a four-carrier SC-FDMA return-link burst receiver for the hub
baseband ASIC of a satellite gateway, written in SystemVerilog. It takes four
30.72 Msps carriers, runs the FFT, channel estimation, MMSE equalization, a
mixed-radix inverse DFT and soft demapping, recovers the rate-matched code
blocks, combines them with a 2,048-process HARQ buffer in external memory and
decodes them with a sixteen-engine turbo decoder, all on one 399.36 MHz clock.
A forward-link encoder serves encode jobs from the same rings. The host posts jobs in a
descriptor ring and reads completions from a completion ring.

```
 carrier 0..3 -> mh_ingress -> mh_fft -> mh_chest (RE store) -> mh_eq -> mh_idft -> mh_demap
                                                                                     |
                    memory (output) <- mh_crc <- mh_tdec <- mh_harq <- mh_rrec <-----+
                                                            |    ^
                                                            v    |  memory (HARQ buffers)
 AXI4-Lite -> mh_regs (registers, tables, time, interrupt)
 AXI4 master <- mh_bus <- mh_ctl (rings, jobs), mh_harq, mh_crc, mh_enc (encode jobs)
```

The specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, the front-end number formats in
`doc/frontend_formats.rst`, and the review of the plan in
`doc/design_review.rst`. Software uses `sw/mh_bdm_regs.h`.

## What works

- The whole receive chain at the top level, with every unit wired into
  `mh_bdm`: QPSK to 256QAM jobs on one or four carriers, every legal M (radix 5
  included), one or several code blocks, K = 40 with filler bits, K = 528 and
  1,008 (33 and 63 steps per engine), transmissions longer than the circular
  buffer, HARQ retransmission combining, several jobs on one subframe.
- The turbo decoder at sixteen engines: run-time parallelism from K, QPP
  banking with a crossbar, forward prologue and trained segment ends, early
  stop on the code block or TB CRC, iteration cap, watchdog, parity on the
  input and extrinsic memories. It equals the bit-exact fixed-point model
  (`dv/model/tdec_fixed.py`) in every decision, iteration count and CRC result
  of its unit test and of the BLER run.
- Descriptor validation with each ILLEGAL kind rejected before it takes a slot
  or a process, PROCESS_BUSY, HARQ NEW, RETX and DISABLED modes, host flush,
  disable and enable, also on a process owned by a waiting job.
- Every error path at the top level, each with its recovery figure and, where
  a fault-free run exists, a comparison of every other job with that run:
  carrier abort (also with a HARQ write-back in flight), deadlines while
  waiting and during the decode, a subframe already gone from the RE store, a
  bad subframe after a lost marker, a muted carrier, HARQ read and write-back
  errors, parity errors in the staging buffer, the decoder input memory and
  the extrinsic memory, the decoder watchdog, the iteration cap at 1 and 8,
  output write, descriptor read and completion write errors.
- The statistics counters (`STAT_JOBS`, `STAT_CRC_FAIL`, `STAT_KILLED`,
  `STAT_CB`), the `CAR_STATUS` overrun bit, the interrupt causes and the
  completion's noise and timing estimates checked against the model.
- Random traffic on four carriers from fixed seeds: QPSK to 256QAM, every
  legal M, one to four code blocks, RV 0 to 3, NEW, RETX and DISABLED
  processes, host flush, disable and enable, busy and illegal descriptors,
  injected bus errors, late jobs and carrier aborts, at random memory latency
  and backpressure, all against the model.
- Encode jobs through the forward-link encoder (`mh_enc`): every block size and
  redundancy version in its unit test, repetition past the circular buffer,
  bus errors on the TB read (INPUT_ERROR) and on an output write, kills in
  every stage; at the top level mixed with decode jobs, and a round trip in
  which the encoder's own output, modulated by the model, decodes back to its
  TB.
- A reset in the middle of traffic, also with a memory burst open, with an
  access on the register and carrier ports in the first cycle after it, from
  random initial state.
- The reduced build (`ENABLE_256QAM = 0`, `ENABLE_ENC = 0`) passes lint and runs
  a top-level case in which 256QAM and encode descriptors complete ILLEGAL and
  the other jobs decode.
- Every array above 4,096 bits sits behind a RAM wrapper whose simulation model
  behaves like its macro (data held between reads, unknown data on a read of a
  word never written).

## Running

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys and eqy,
Python 3 with NumPy and SciPy, and rumur for the protocol models. `.ci/run`
installs SciPy when it is missing and runs lint, elaboration, the tests, the
formal proofs and the mutants.

| command | what it does |
|---|---|
| `make test` | every unit test, the model's self-test and every top-level case; prints `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv`, each on a copy, against its test |
| `make formal` | SymbiYosys proofs: bus routing and W order, process-table ownership, descriptor and completion ring order, encode hand-over (`dv/formal/README.rst`) |
| `make model` | the two Murphi models of the HARQ protocol, and three broken copies that must fail |
| `make unit T=<name>` | one unit test from `dv/unit/<name>` |
| `make top T=<name>` | one top-level case from `dv/top/tests.txt` |
| `make bler-model` | the floating-point decoder's BLER near its 10 % point |
| `make bler-rtl` | the RTL decoder at sixteen engines over 300 fixed-seed blocks at 0.43 dB, compared block by block with the fixed-point model (about four minutes, outside `make test`) |
| `make fullload` | four carriers at 64QAM, full band, eight subframes of air time, with early stop on and off; worst completion latency and queue levels at each subframe boundary (about 12 minutes, outside `make test`) |
| `make synth UNIT=<module>` | synthesis and slow-corner timing before placement with the OpenROAD flow scripts (`syn/README.rst`) |

A top-level case is written by the reference model (`dv/model/mkcase.py`) and
run by the testbench against a behavioral memory with 120 cycles of latency.
Four random-traffic seeds (`random_1` to `random_4`) and one with encode jobs
(`random_enc_1`) run in `make test`; another seed runs with
`make top T=random_<seed> NAME=random_<seed>`, and `random_enc_<seed>` mixes
encode jobs in. Tests listed in `dv/known_failures.txt` fail without failing
the run and are named in its output; the list is empty at present.

## Measured results

| figure | value | measured by |
|---|---|---|
| FFT against the rounded ideal | max error 1 LSB, SNR at least 52.8 dB for QAM at -26 dBFS | `make unit T=fft` |
| Ingress derotation | SNR 67.0 dB | `make unit T=ingress` |
| Reference generation, every legal M | max error 8.7e-4 | `make unit T=chest_zc` |
| MMSE equalizer against NumPy | max error 0.97 LSB | `make unit T=eq` |
| Inverse DFT, all 34 legal M | max error 2.02 LSB, SNR 71.2 dB | `make unit T=idft` |
| Demapper against NumPy max-log | within 1 LSB | `make unit T=demap` |
| Decoder cycles per block, 16 engines, six iterations, no early stop, back to back (limit 6,134 at K = 6,144) | 1,335 (K = 40), 1,626 (K = 528), 5,703 (K = 6,144, project table), 5,577 to 5,643 (five other legal tables) | `make unit T=tdec` |
| RTL decoder BLER at 0.43 dB over 300 fixed-seed blocks, 16 engines (limit 15 %, 45 blocks) | 13.3 % (40 blocks), equal to the fixed-point model in every block; float model 11.7 % | `make bler-rtl` |
| Floating-point model, K = 6,144, rate 1/3, QPSK, eight iterations | 10 % BLER at about 0.43 dB Eb/N0 (1,000 blocks per point) | `make bler-model` |
| Encoder cycles per block, K = 6,144 back to back, 10,800 and 28,800 selected bits (limit 6,144) | 3,085 | `make unit T=enc` |
| Full load, four carriers at 64QAM, M = 100, eight subframes (limit 2 ms after the subframe end, no queue growth) | worst completion 193,249 cycles (0.484 ms) with early stop, 332,767 cycles (0.833 ms) without; job slots 12 at every loaded boundary, staging, decoder input and completion queues 0 | `make fullload` |
| Recovery after an error that ends a job (limit 4,000 cycles) | worst 832 cycles (abort with a write-back in flight); parity and watchdog at most 696 cycles, counted from the job's first HARQ request | `make top T=<case>` for each error case, figure printed by the testbench |
| Delay added by a HARQ read or write-back error (limit 4,000 cycles) | at most 1,018 cycles (`retx_after_fetch_flush`) | `make top T=<case>` |
| Kill of 64 waiting jobs, 120-cycle memory | last completion 2,040 cycles after the abort | `make unit T=ctl` |
| Protocol models | 2,475,024 and 65,267 states, no error | `make model` |
| Deliberate one-line faults | 33 rows: 30 caught by their test, 3 proved equivalent with eqy | `make mutants`, `make mutants-eqy` |
| Unit synthesis, ASAP7 slow corner, before placement, 2.504 ns | every unit synthesized this round meets timing; mh_tdec +305 ps with 711k cells and 107 macros, measured before its last pipeline change (its core alone on the final RTL: +565 ps); table in `syn/README.rst` | `make synth UNIT=<module>` |

## Known issues

- The whole design has not been timed. Two synthesis runs of `mh_bdm` were
  ended by the out-of-memory killer in technology mapping (after 27 and 43
  minutes, at 4.9 and 6.7 GB) while simulations ran beside them, and a third,
  on an otherwise idle machine, had not finished technology mapping after 75
  minutes. Units are synthesized and timed one at a time before
  placement only, with an ideal clock and no wires. The fast corner and hold
  are not timed, no layout has been run (`make pnr` does not exist yet) and the
  synthesized netlist has not been simulated.
- No coverage run exists yet. The formal proofs cover the bus, the process
  table, the two ring writers and the encode hand-over; that every accepted
  job completes, and that every exit releases its HARQ lock, are shown by
  simulation only.
- With an all-zero TB CRC start, all-zero decisions pass the CRC. Only a code
  block without any non-zero soft value is caught (ALL_ZERO); a transmission
  that decodes to zeros still reports OK. The random-traffic generator keeps
  at least half of the systematic bits in a transmission meant to fail, so
  that its expected status does not depend on this.
- The inverse DFT leaves idle output cycles when the size grows from N0 to N1
  between jobs, because every stage starts on a symbol only when the whole
  symbol is in its buffer. The gap reaches about 72 x (M1 - M0) cycles per job,
  above the 300 setup cycles of the front-end budget.
- The parity and watchdog recovery figures start at the job's first HARQ
  request, because the events cannot be seen at the ports. Cases without a
  fault-free run (abort while waiting, the late cases, the lost marker, the
  completion write error) compare the other jobs with the model only.
- The random traffic does not compare RETRIED, RETX after a HARQ fetch error or
  the mode flags of killed jobs, aborts only jobs that still wait for their
  subframe, and keeps the memory latency fixed for a run.
- The synthesis views assume that a macro holds its read data while idle or
  writing; the platform's own macro models drive X then, so a gate-level run on
  them would differ.
- The encoder selects about 11.6 bits per cycle, so a K = 6,144 block with more
  than about 70,000 selected bits would take longer than 6,144 cycles (worked
  out from the design, not measured). No legal job has E_r exactly equal to the
  circular buffer, so that case is not tested.
- The decoder holds 124k flip-flops: the systematic input planes (32 arrays
  of 2,400 bits) and the three decision buffers stay in flip-flops under the
  4,096-bit rule. Only `N_ENGINES = 16` has been simulated; at eight engines or
  fewer the extrinsic memory is deeper than the synthesis view allows.
- `make test` takes longer than the ten minutes aimed at when CI has two cores.
