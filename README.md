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
- The turbo decoder at sixteen engines in the default build (`N_ENGINES` of
  `mh_tdec` may be 1, 2, 4, 8 or 16; 4 and 16 are simulated in `make test`,
  and 2, 4 and 16 synthesized): run-time parallelism from K, QPP
  banking with a crossbar, forward prologue and trained segment ends, early
  stop on the code block or TB CRC, iteration cap, watchdog, parity on the
  input and extrinsic memories, its input memory on one-port macros (one
  array per bank and buffer holding all three planes) and its decision
  buffers on one-read-one-write register files with a bit write mask. It equals the bit-exact
  fixed-point model (`dv/model/tdec_fixed.py`) in every decision, iteration
  count and CRC result of its unit test and of the BLER run.
- CRC start values (`CRC_INIT_A`, `CRC_INIT_B`, all ones at reset) in every CRC
  engine, so a code block that decodes to all zeros fails its CRC.
- The inverse DFT changes its size between jobs without idle output: every
  symbol leaves its stage buffers at the latency of the largest size.
- Every internal valid/ready handshake holds valid and data until ready or
  until the job's kill, checked by an assertion on each one in `mh_bdm`.
- The master port serves its four requesters round-robin on each address
  channel, so a waiting requester is passed by at most three other grants,
  and holds every payload until its ready (`make unit T=bus`, longest wait 3
  under saturation with random backpressure and a reset under traffic).
- Descriptor validation with each ILLEGAL kind rejected before it takes a slot
  or a process, PROCESS_BUSY, HARQ NEW, RETX and DISABLED modes, host flush,
  disable and enable, also on a process owned by a waiting job.
- Every error path at the top level, each with its recovery figure counted
  from the event (for parity errors, the watchdog and the iteration cap, from
  the unit's own flag, probed by the testbench) and a comparison of every
  other job with a run without the fault: carrier abort (also with a HARQ
  write-back in flight), deadlines while waiting and during the decode, a
  subframe already gone from the RE store, a bad subframe after a lost marker,
  a muted carrier, HARQ read and write-back errors, parity errors in the
  staging buffer, the decoder input memory and the extrinsic memory, the
  decoder watchdog, the iteration cap at 1 and 8, output write, descriptor
  read and completion write errors, and output write errors of jobs with two
  and three code blocks on the first, a middle and the last burst, also
  beside a job on another carrier (`output_error_*`).
- `PARITY_INJECT` holds at most one injection, and every write withdraws it
  before it arms the memory named. `parity_cancel` writes bit 8 back to 0 in
  each memory and moves an arm to memory 3, and the jobs that follow pass.
  `make unit T=regs` also moves injections between memories and writes the
  register in the cycle of a store.
- The statistics counters (`STAT_JOBS`, `STAT_CRC_FAIL`, `STAT_KILLED`,
  `STAT_CB`), the `CAR_STATUS` overrun bit, the interrupt causes and the
  completion's noise and timing estimates checked against the model.
- Random traffic on four carriers from fixed seeds: QPSK to 256QAM,
  every legal M, one to four code blocks, RV 0 to 3, NEW, RETX and DISABLED
  processes, host flush, disable and enable, busy and illegal descriptors,
  injected bus errors, late jobs, carrier aborts that hit jobs in flight,
  memory latency drawn per burst and backpressure, with RETRIED and the mode
  flags of killed jobs compared, all against the model. Each bus-error
  recovery is measured from an error response on the job's own addresses.
  `random_wide_<seed>` and `random_wide_mid_<seed>` also draw carrier subsets,
  the whole process table, the HARQ window, `DEC_CTRL`, CP, `TOFF`, ring sizes
  and backpressure up to 90 %, with errors on any beat (`dv/model/README.rst`).
- Encode jobs through the forward-link encoder (`mh_enc`): every block size and
  redundancy version in its unit test, repetition past the circular buffer,
  bus errors on the TB read (INPUT_ERROR) and on an output write, kills in
  every stage; at the top level mixed with decode jobs, and a round trip in
  which the encoder's own output, modulated by the model, decodes back to its
  TB.
- The HARQ read engine holds a read request across the abort of its combine
  pass until the interconnect takes it (`make unit T=harq`, `make top
  T=fetch_error_stalled`, design review row C28).
- A job killed while one of its code blocks is loaded into the decoder no
  longer costs the next job in the same slot its first block: the decoder
  input drops beats only while mh_ctl shows the slot killed (`make unit
  T=tdec`, `T=tdec4`, `make top T=output_error_first`).
- A reset in the middle of traffic, also with a memory burst open, with an
  access on the register and carrier ports in the first cycle after it, from
  random initial state, after which every `RV_COL`, `COLPERM`, `SEED` and
  `QPP` entry reads back the value written before it, also across a second
  reset with no traffic (`make top T=reg_reset`).
- ILLEGAL descriptors on processes owned by other jobs (`illegal_owned`), a
  carrier abort written while a descriptor read is outstanding
  (`abort_admission`), and register reads taken before, with and after a
  write of the same register (`reg_same_cycle`). The cycle in which an abort
  applies is not seen at the ports, so `abort_admission` checks the jobs on
  either side of it.
- The reduced build (`ENABLE_256QAM = 0`, `ENABLE_ENC = 0`) passes lint and runs
  a top-level case in which 256QAM and encode descriptors complete ILLEGAL and
  the other jobs decode.
- Every array above 4,096 bits sits behind a RAM wrapper whose simulation model
  behaves like its macro (data held between reads, unknown data on a read of a
  word never written, checked by one shared checker module).
- SymbiYosys proofs of the bus, the process table, the ring writers, the
  encode hand-over, the release of every HARQ lock on every exit of a job, and
  the five stages of the completion bound: deadline sweep, kill, unit release
  and completion builder at two job slots, and the completion writer's 8-cycle
  step on `mh_ctl_cpl` alone for rings of 2 and 4,096 entries with no bound on
  the bus (`dv/formal/README.rst`). The HARQ
  protocol models run in rumur.
- 159 deliberate one-line faults across every unit, run as a mutant schema
  (each row behind its own run-time select in a copy of the design).
- Layouts with the stock flow to routed designs that meet timing at both
  corners: `mh_bus`, `mh_crc`, `mh_harq` and `mh_eq` whole, `mh_fft` and
  `mh_idft` reduced, the five decoder sub-modules and `mh_chest_stream`
  laid out alone (the other units are listed under known issues).
- Gate-level runs on the unit netlists: the unit tests of mh_regs, mh_ctl,
  mh_ingress, mh_fft, mh_chest, mh_eq, mh_demap, mh_rrec, mh_harq, mh_crc and
  mh_bus pass on their netlists; a top-level test with the netlist of one
  unit in place of its RTL (`make gls-top`) equals its RTL run for mh_crc,
  mh_ctl, mh_harq, mh_bus, mh_rrec, mh_eq, mh_ingress, mh_regs, mh_demap,
  mh_fft, mh_chest, mh_idft, mh_tdec and mh_enc; and every control output is known after reset from X on all
  fourteen netlists (`syn/README.rst`).

## Running

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys and eqy,
Python 3 with NumPy and SciPy, rumur for the protocol models, Icarus Verilog
for the reset check of a netlist, and the OpenROAD flow scripts with ASAP7 for
synthesis and layout. `.ci/run` installs SciPy, rumur and ccache when they
are missing. Outside CI they are installed by `python3 -m pip install numpy scipy`
and `apt-get install rumur ccache`. The synthesis, layout and gate-level
targets need `FLOW_HOME` set to the flow folder of the OpenROAD flow scripts. It starts `make coverage`, which runs every check of `make test`
on instrumented builds and then checks the coverage targets, beside lint,
elaboration, the protocol models, the check of the RAM synthesis views and the
formal proofs, and starts `make mutants` when the static checks end. A failed
step does not stop the others, and the run fails at the end naming every
failed step. `JOBS` sets how many jobs run at once (all cores by default), and
each step and each test prints its wall and processor seconds.

| command | what it does |
|---|---|
| `make test` | every unit test, the model's self-test and every top-level case; prints `N passed, N failed` |
| `make` | `make lint`, `make test` and `make elab` in turn |
| `make lint` | Verilator `-Wall` and slang on both builds, and on `mh_tdec` at 2, 4 and 8 engines |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs and the broken copies that must fail (`dv/formal/README.rst`) |
| `make model` | the two Murphi models of the HARQ protocol, and three broken copies that must fail |
| `make mutants` | the deliberate one-line faults of `dv/mutants.tsv` against their tests |
| `make mutants-eqy` | the equivalence proofs of the rows listed in `dv/mutants_equivalent.txt` |
| `make coverage` | every check of `make test` on builds with line, branch and cover-point coverage, then a report per RTL folder checked against the targets; the test step of `.ci/run` (`dv/cover/README.rst`); prints `N passed, N failed` |
| `make seeds` | the random-traffic seeds outside the `make test` list (`SEEDS`, `ENC_SEEDS`, `WIDE_SEEDS`, `WIDE_MID_SEEDS`), side by side with `make -j` |
| `make unit T=<name>` | one unit test from `dv/unit/<name>` |
| `make top T=<name>` | one top-level case from `dv/top/tests.txt` |
| `make bler-model` | the floating-point decoder's BLER at 0.40, 0.42 and 0.44 dB, 1,000 blocks each (about 10 minutes, outside CI) |
| `make bler-rtl` | the RTL decoder at sixteen engines over 300 fixed-seed blocks at 0.43 dB, compared block by block with the fixed-point model; fails above 45 block errors (outside CI) |
| `make fullload` | four carriers at 64QAM, full band, eight subframes of air time, with early stop on and off; fails when a job completes later than 2 ms after its subframe's end or a queue grows (outside CI) |
| `make synth UNIT=<module>` | synthesis and slow-corner timing before placement (`syn/README.rst`); without `UNIT` it synthesizes `mh_bdm` flat, which does not finish |
| `make synth-whole` | the glue of `mh_bdm` with the units as black boxes, linked with the unit netlists in OpenSTA |
| `make pnr UNIT=<module>` | the stock flow from the RTL to the routed design, then the layout summary of both corners |
| `make gls UNIT=<module>` | the unit's test on its synthesized netlist, and the reset check of the netlist from unknown state in Icarus |
| `make gls-reset UNIT=<module>` | the reset check of the netlist from unknown state alone |
| `make gls-top UNIT=<module> T=<test>` | one top-level case with the unit's netlist in place of its RTL, checked against the model as the RTL run is |
| `bash syn/ram/check/run.sh` | the RAM synthesis views against a reference memory |
| `make top-build` | both top-level simulators, which `make top` otherwise builds on first use |
| `make top_selftest` | the testbench against its stand-in block, clean runs and eleven planted faults (part of `make test`) |
| `make coverage-report` | the report of the last `make coverage` again, with the uncovered lines |
| `make -C dv/formal <target>` | one proof of `dv/formal/README.rst` |
| `make clean` | removes `build/` |

On the shared eight-core machine a unit test took 6 s to 2 minutes (`make
unit T=tdec` the longest), the top-level simulators about 7 minutes to build
(`make top-build`), a directed case 10 s to 3 minutes (`make top T=<case>`),
and `make synth UNIT=mh_bus` 2 minutes.

A top-level case is written by the reference model (`dv/model/mkcase.py`) and
run by the testbench against a behavioral memory with 120 cycles of latency.
Three random-traffic seeds run in `make test`, one of each family:
`random_6`, `random_enc_1` (with encode jobs) and `random_wide_5` (with drawn
settings). `random_1` to `random_5`, `random_48`, `random_50`, `random_enc_2`
and `random_wide_16` add no line, branch or cover point to the list
(`dv/cover/README.rst`). `make seeds` runs
`random_1` to `random_5`, `random_7` to `random_12`, `random_48`, `random_50`,
`random_enc_2` to `random_enc_4`, `random_wide_1`, `random_wide_2`,
`random_wide_16`, `random_wide_mid_1` and `random_wide_mid_2`, and any other
seed runs with `make top T=random_<seed>`. Tests and mutant rows listed in
`dv/known_failures.txt` fail without failing the run and are named in its
output, each with its reason.

## Measured results

Each target below is the requirement's figure, and each value was measured by
the make target in the last column. Figures marked "on a loaded machine" were
taken while other builds shared the cores, so their run times say little.

| figure | target | value | measured by |
|---|---|---|---|
| FFT against the rounded ideal | | max error 1 LSB, SNR at least 52.8 dB for QAM at -26 dBFS | `make unit T=fft` |
| Ingress derotation | | SNR 67.1 dB | `make unit T=ingress` |
| Reference generation, every legal M | | max error 8.7e-4 | `make unit T=chest_zc` |
| MMSE equalizer against NumPy | | max error 0.97 LSB | `make unit T=eq` |
| Inverse DFT, all 34 legal M | | max error 2.02 LSB, SNR 71.2 dB, mean signed error within the rounding bias of every M | `make unit T=idft` |
| Inverse DFT, idle output at a change of M, jobs back to back | at most 300 cycles | 0 cycles at every step, M = 1 to 100 and back among them | `make unit T=idft` |
| Inverse DFT, longest input hold with its arrival count full after 120 symbols cut short by kills | at most 1,200 cycles (the arrival wait of the architecture) | 961 cycles | `make unit T=idft` |
| Demapper against NumPy max-log | | within 1 LSB | `make unit T=demap` |
| CRC polynomial or start value in use after its last register write | at most 32 cycles | 18 cycles, over 53 write bursts with gaps of 1 to 24 cycles | `make unit T=crc_engine` |
| Killed slot free in mh_crc after the last of its kill, last beat and last write response, ten orders of kill and data | at most 200 cycles | at most 3 cycles, at most 1,141 cycles from the kill | `make unit T=crc` |
| Decoder cycles per block, 16 engines, six iterations, no early stop, back to back | at most 6,134 at K = 6,144 (400 Mb/s) | 1,335 (K = 40), 1,626 (K = 528), 5,703 (K = 6,144, project table), 5,577 to 5,643 (five other legal tables) | `make unit T=tdec` |
| Decoder cycles per block, 4 engines, K = 6,144, six iterations, back to back | none (the 400 Mb/s rating is for 16 engines) | 19,431, equal to the fixed-point model at 4 engines in all 50 compared blocks | `make unit T=tdec4` |
| RTL decoder BLER at 0.43 dB over 300 fixed-seed blocks, 16 engines | at most 15 % (45 blocks) | 12.3 % (37 blocks), equal to the fixed-point model in every block; float model 9.7 % (29 blocks) | `make bler-rtl` |
| Floating-point model, K = 6,144, rate 1/3, QPSK, eight iterations | | 14.0 %, 8.7 % and 7.1 % at 0.40, 0.42 and 0.44 dB Eb/N0 (1,000 blocks per point, seed 1), so 10 % at about 0.42 dB; the 0.43 dB point of `make bler-rtl` comes from the fit in `dv/perf/README.rst` (seeds 201 to 203) | `make bler-model` |
| Encoder cycles per block, K = 6,144 back to back, 10,800 and 28,800 selected bits | at most 6,144 | 3,085 | `make unit T=enc` |
| Full load, four carriers at 64QAM, M = 100, eight subframes | every job within 2 ms of its subframe's end, no queue growth | worst completion 193,249 cycles (0.484 ms) with early stop, 332,767 cycles (0.833 ms) without; job slots 12 at every loaded boundary, staging, decoder input and completion queues 0 | `make fullload` |
| Recovery after an event that ends a job, from the event | at most 4,000 cycles | worst 923 in the directed cases (abort during the output write); staging, decoder input and extrinsic parity 199, 73 and 12; watchdog 39; output write error 16 (`output_error`, one code block), 16 to 792 for jobs of two and three code blocks (`output_error_*`); iteration cap at most 162; late 12 to 701; in-flight aborts of the random traffic 16 to 1,118 (`random_14`, outside `make test`); a RETX job aborted after its first block was combined 698 (`abort_retx_combined`) | `make top T=<case>`, figure printed by the testbench |
| Output write error of a decode job of several code blocks | completion within 4,000 cycles of the error | kill request 1 cycle after the error response, no burst issued from that cycle; K = 6,144, C = 2, error on the first burst: 1 of 3 bursts written, slot free 40 cycles after the error (kill 37 cycles after the request) | `make unit T=crc` |
| Delay added by a HARQ read or write-back error | at most 4,000 cycles | at most 1,018 (`retx_after_fetch_flush`) | `make top T=<case>` |
| Kill wait at 64 slots, 64 jobs aborted while stale jobs refill the freed low slots | at most 80 cycles | 70 cycles (slot 63, six refill kills ahead) | `make unit T=ctl` |
| Kill of 64 waiting jobs, 120-cycle memory | | last completion 2,040 cycles after the abort | `make unit T=ctl` |
| Protocol models | no error | 2,475,024 and 65,267 states, no error; three broken copies fail | `make model` |
| Formal proofs | every proof decided | every target proved, every broken copy fails (`dv/formal/README.rst`) | `make formal` |
| Deliberate one-line faults | at least 8 rows per unit, 12 for mh_tdec, mh_ctl, mh_harq and mh_rrec; each survivor killed or proved equivalent, at most two waived | 159 rows (127 drawn, 22 chosen, 10 restored): 139 caught by their test, 20 proved equivalent (5 with eqy, 8 with Yosys induction, 7 with SymbiYosys miters), none surviving and none waived | `make mutants` and `make mutants-eqy` for rows 1 to 162, `scripts/mutants.py run` and `prove` with the ids of rows 163 to 172 for those rows |
| Coverage | 90 % of lines and branches per unit, every cover point hit | every RTL folder at 100 % of lines and branches except mh_rrec at 99.8 % of lines (586 of 587), all 86 cover points hit, as the test step of `.ci/run` (87 tests passed, none failed) | `make coverage` |
| Unit synthesis, ASAP7 slow corner, before placement | 2.504 ns | every unit meets timing; mh_enc +255 ps with 104,233 cells (worst paths from `i_kill_slot` into its selection stage), mh_ingress +368 ps, mh_ctl +378 ps with 108,389 cells, mh_tdec +395 ps with 284,104 cells, 26,943 flip-flops and 277 macros, mh_rrec +452 ps, mh_regs +461 ps, mh_idft +521 ps with 338,065 cells, 40,501 flip-flops and 40 macros, mh_crc +607 ps with 20,227 cells; table in `syn/README.rst` | `make synth UNIT=<module>` |
| Whole design, unit netlists linked, ASAP7 slow corner, before placement | 2.504 ns | met: worst slack +456 ps (inside mh_rrec), worst path into mh_ctl +565 ps, into mh_idft +1,249 ps, no failing endpoint; 1,338,014 cells, 154,245 flip-flops, 479 macros, 623,622 µm²; 16 minutes and 4.5 GB in OpenSTA; unbuffered reset path +189 ps into mh_ctl; linked with the mh_crc netlist from before the C27 change of mh_crc | `make synth-whole` |
| Layout, ASAP7 | routed, no DRC violation, no negative setup slack at WC or hold slack at BC | met, every net routed and no DRC violation: mh_bus (setup +718.5 ps at WC, hold +7.9 ps at BC, 7,526 cells), mh_crc (+199.6 and +15.5 ps, 23,049 cells, 7 macros, on the RTL before output write errors became kills), mh_harq (+309.5 and +9.8 ps, 42,872 cells, 13 macros), mh_eq (+629.5 and +1.6 ps, 43,636 cells), and the decoder's sub-modules mh_tdec_input (+273.8 and +20.9 ps, 5,970 cells, 12 macros, on the RTL before its `PARITY_INJECT` withdrawal input) mh_tdec_setup (+1,002.9 and +12.7 ps, 3,561 cells) mh_tdec_seq (+363.7 and +12.1 ps, 26,676 cells, four lanes) mh_tdec_hard (+448.9 and +27.9 ps, 22,682 cells, one lane) and mh_tdec_core (+174.9 and +25.3 ps, 48,691 cells, 15 macros, two lanes); the mh_chest part mh_chest_stream (+653.5 and +22.2 ps, 17,383 cells); the reduced mh_fft (+360.8 and +16.0 ps, 33,552 cells, 17 macros, two of five stage pairs); and the reduced mh_idft (+194.7 and +9.9 ps, 41,752 cells, 16 macros, 19.0 GB, second run, after a 9.2 ps hold miss in the first); the other units and sub-modules not finished (known issues) | `make pnr UNIT=<module>` |
| Gate-level runs | the unit test passes on the netlist, every control output known after reset from X | unit tests pass on twelve netlists, mh_enc's among them, with the reads inside the unit that a netlist lacks left out (`MH_TB_INTERNAL`); those of mh_chest and mh_rrec print the same lines as the RTL run, every cycle number included, and that of mh_harq the same lines up to a read stall that ends 3 cycles earlier; a top-level test equal to the RTL run on the netlists of all fourteen units (`qpsk_small` on mh_idft and mh_tdec, `qpsk_4car` and `qpsk_small` on mh_chest, `encode_roundtrip` on mh_enc), `output_error` on those of mh_crc and mh_ctl after output write errors became kills (mh_crc before its C27 change); the unit tests of mh_crc and mh_ctl on their netlists differ from the RTL run in cycle numbers only, because their testbenches share the simulator's random generator; reset from X passes on all 14 netlists, mh_idft watched for 1,300 cycles | `make gls UNIT=<module>`, `make gls-reset UNIT=<module>`, `make gls-top UNIT=<module> T=<test>` |
| `.ci/run` on two cores (`taskset -c 0,1`, `JOBS=2`, clean clone, empty HOME) | at most 75 minutes (within the 120 minutes of a CI run), half an hour aimed at | 61 minutes (3,642 s, 140 processor minutes): lint, elaboration, protocol models and RAM check 2.7 minutes, formal 14.6 beside them, `make coverage` 60.7 (87 passed, 0 failed, every coverage target met), `make mutants` 16.4 beside it (139 caught, 20 proved, none surviving); other work (gate-level builds, a mutant proof and, for its first nine minutes, a layout) ran on the other six cores of the machine and was kept off cores 0 and 1 | `.ci/run` |
| `.ci/run` on eight cores (`JOBS=8`, clean clone, empty HOME) | at most 120 minutes, half an hour aimed at | 42 minutes (2,500 s, 155 processor minutes) beside gate-level builds of mh_enc and mh_regs for its first half: formal 10.2 beside the static checks, `make coverage` 41.6 (87 passed, 0 failed, every coverage target met), `make mutants` 11.6 beside it (139 caught, 20 proved, none surviving) | `.ci/run` |
| `make bler-rtl` and `make fullload` run times | | 14 and 61 minutes on a loaded machine, so both stay outside CI | |

## Known issues

Release 1.0 is not claimed: the whole design is timed only before placement,
and not every unit has a routed layout.

- The whole design is timed before placement only, from the fourteen unit
  netlists linked under the glue in OpenSTA, because a flat synthesis of
  `mh_bdm` does not finish.
- Layout is not finished. Every unit has its way to a layout in
  `syn/config.mk` (`syn/README.rst`, Layout): mh_harq, mh_ingress, mh_eq,
  mh_rrec and mh_regs whole; mh_fft (two of five stage pairs), mh_ctl (16 of
  64 job slots), mh_demap (two of eight LLR lanes), mh_enc (16-word turbo
  buffers) and mh_idft (no transform stage) at reduced sizes; the six mh_idft
  stages, the three parts of mh_chest and five sub-modules of mh_tdec (with
  one, two, four or sixteen lanes and the memory depths of the 16-engine
  build) one by one. Routed and met: mh_bus, mh_harq and mh_eq whole, the
  reduced mh_idft (second run, with the hold margin), the reduced mh_fft,
  mh_tdec_input, mh_tdec_setup, mh_tdec_seq, mh_tdec_hard and mh_tdec_core,
  and mh_chest_stream. mh_crc met on the RTL before output write errors
  became kills, mh_harq on the RTL before its held read request, and
  mh_tdec_input on the RTL before its `PARITY_INJECT` withdrawal input; none
  has been laid out again since. mh_ctl (reduced) and mh_crc were stopped
  unfinished, to leave the machine to the gate-level runs. mh_enc, mh_regs, mh_ingress, mh_rrec,
  mh_demap, mh_chest_est, mh_chest_store and the mh_idft stages have no
  finished layout. Detailed routing holds memory in proportion to the die
  area, up to about 19 GB for the 57,000 µm² core of the reduced mh_idft,
  and takes half an hour to three and a half hours for a unit of 5,000 to
  45,000 cells here, so at most two routes run side by side on this machine.
- The synthesized netlist does not run a top-level test: the linked design of
  about 1.2 million cells would need about 23 GB to build in Verilator
  (`syn/README.rst`). `make gls-top` has run on the netlists of mh_chest,
  mh_idft and mh_tdec (equal to the RTL run in every line, builds of up to
  one hour and 6.5 GB); and on mh_enc (`encode_roundtrip`, both halves). The unit tests of mh_idft and mh_tdec
  have not run on their netlists. The
  unit test of mh_enc passes on the netlist of its current RTL. The unit testbenches of mh_crc and mh_ctl draw from the simulator's
  shared random generator in several processes, so their netlist runs differ
  from the RTL runs in cycle numbers. A unit testbench reads signals inside
  the unit only in its RTL build (`MH_TB_INTERNAL`), so its netlist run leaves
  out those checks and counts, among them the fetch-engine checks of mh_harq,
  the drain-order assertions of mh_rrec, the throughput count and five kill
  points of mh_enc, the write queue check of mh_idft and the systematic-copy
  fault of mh_tdec (`syn/README.rst`, Gate-level runs). The layout and
  `make gls-top` rows of mh_harq are from the RTL before the read-request
  change (one flip-flop and one OR term on `o_ar_valid`), and the netlist rows
  of mh_regs from the RTL before the `PARITY_INJECT` withdrawal. Netlist builds use `-O0` to stay within
  memory, so netlist runs are slow. The unit testbenches use constructs that
  Icarus Verilog 13 rejects, so the unit test runs on the netlist in
  Verilator, and only the reset check from unknown state runs in Icarus. The
  reset check treats an output beside its own valid output as data, so
  `o_kill_slot` of mh_ctl and `o_done` of mh_enc are not checked.
- The completion writer's step is proved on `mh_ctl_cpl` alone
  (`make -C dv/formal ctl_cpl_step`), not inside `mh_ctl`, and the writer's
  bound per completion is the sum of these steps, not proved as a whole. No
  proof counts the whole path of one job, and the `mh_ctl` proofs run at two
  job slots. The kill path serves the lowest slot first, so at 64 slots a
  kill request can wait 80 cycles rather than N + 4 = 68; the completion
  builder serves round-robin, which the two-slot proofs cannot tell from
  the old lowest-first order (`doc/interface.rst`, Completion bound).
- The default arm of the state decode of `mh_seg` (line 174) was not reached
  in the last `make coverage`, so mh_rrec shows 99.8 % of lines. The arm is
  defensive, as are the excluded default arms of `mh_rrec`, but it is not
  excluded, and why the merged data of the coverage round reached it and this
  run did not was not traced.
- Two coverage exclusions rest on proofs of unreachability (a partial word
  of `mh_tdec_input` away from a bank end, `make -C dv/formal tdec_input`, and
  two queued blocks in the drain of `mh_rrec`, `make -C dv/formal
  rrec_order`); the `mh_harq_comb` case of a killed slot's block at its input
  drives the unit from its testbench, and whether `mh_rrec` can produce it at
  the top level is not shown (`dv/cover/README.rst`).
- Rows 2, 10, 13 to 15, 28, 43, 119, 127, 131, 146, 149 and 151 are not in
  the mutant table. Row 43 (the power-of-two check of `mh_bus_arb` inverted)
  has no place there because every copy with its fault stops at elaboration,
  and the others left when their lines were rewritten. New draws for the same
  units (rows 31 to 35, 154 to 157 and 160) and chosen rows on the same paths
  (rows 158, 159, 161 and 162) were added in their place. Rows 163 to 172
  restore the faults of rows 2, 10, 13, 14, 15, 28, 119, 127, 131 and 149, each
  on the line that now does its job, and rows 159 and 161 hold those of rows
  151 and 146 in the same way. Where the job moved to other logic, the fault
  follows it: row 164 stops a queued `mh_idft` symbol from counting as live
  where row 10 stopped its entry from being marked valid, and row 169 tests the
  killed flags of the other slots where row 119 compared the one slot of the
  drop mark.
- No mutant row survives, but eight equivalences rest on Yosys
  `equiv_induct` and seven on SymbiYosys k-induction miters
  (`scripts/mutants.py sby`) rather than eqy or mcy, because eqy treats every
  matched register as a free input and cannot express a difference that
  exists only through reset or only while data is invalid. Several are proved
  under stated assumptions: row 96 for requests of at most 100 resource
  blocks, rows 96 and 155 from the first reset on, row 147 for every legal QPP
  table with the sequencer's seeded-window rule assumed (asserted in
  simulation, not proved), row 17 under the kill rule of mh_ctl
  (`doc/architecture.rst`, Control), which is asserted in `mh_bdm` and proved
  on mh_ctl at two slots while what it assumes of mh_crc is asserted in
  simulation only, and row 107 at one and two engines with small segments
  under the order between the decoder's sequencer and datapath
  (`doc/architecture.rst`, Turbo decoder), which `mh_tdec` asserts in every decoder
  test except in the first cycle of a reset during a block. `make
  mutants-eqy` reruns all 20 proofs outside CI (24 minutes on a shared
  machine for the 18 proofs of rows 1 to 162, 14 of them for row 107 at two
  engines, and under a minute for row 167). Row 171 is proved with its
  memories mapped to flip-flops before any register is merged into a read
  port (`scripts/mutants.py prove 171`, 24 minutes and 5.2 GB on a shared
  machine). With the usual mapping `equiv_induct` leaves it unproved, because its
  write past the last job slot changes that merge and with it the names of the
  registers to be paired, and eqy stops on a conflicting match of an unrelated
  signal (`push_entry`). `scripts/mutants.py` has grown
  to about 1,600 lines, with its own expression parser for the mutant schema.
- Random seeds outside the `make test` list ran once each. On this
  revision's RTL random_1 to random_5, random_48, random_50, random_enc_2 and
  random_wide_16 passed in `make coverage`, and random_7 to random_16 and
  random_enc_3 to random_enc_9 passed (each by `make top T=<seed> NAME=<seed>`,
  as `make seeds` runs them).
  Earlier, random_17 ran on the design with the seed 48 fix,
  and random_18 to random_47, random_49 and random_51 to random_55 on the
  design before it; all passed. On the RTL with the output error kill (before
  the C27 and C28 changes) random_56 to random_103 and random_enc_10 to
  random_enc_57 passed, and random_wide_1 to random_wide_40 and
  random_wide_mid_1, _2 and _4 to _28 passed except random_wide_5 and
  random_wide_16 (design review C28, fixed since; both pass on this RTL). Random traffic does not compare RETX for
  jobs aborted in flight, because the model does not know how far such a job
  got, and never draws iteration caps of 1 or 2, negative `TOFF`, rings under
  32 entries, 9 to 32 code blocks, SNR below 30 dB, parity injection, the
  watchdog, overrun, underrun, lost markers, muting, resets or DECERR
  (`dv/model/README.rst`).
- The inverse DFT holds every symbol for about 8,400 cycles whatever its size,
  so a small-M job's latency grows by about 8,000 cycles. The delay cannot
  follow M without idle output at a step to a larger M, because the delay of a
  symbol would have to cover the largest symbol still to come behind it
  (`doc/architecture.rst`, inverse DFT). Symbols cut short by kills can fill
  its arrival count and hold its input. `make unit T=idft` measures 961
  cycles after 120 symbols cut short, against the 1,200-cycle wait of an
  arrival that the architecture gives; the specification states no bound of
  its own for this hold.
- The input register and the arrival delay line of the inverse DFT (design
  review row C21) have had no review by anyone outside their design. The
  delay line has no reset and its output is ignored for 1,200 cycles after
  reset; no reset check from X has run on an mh_idft netlist.
- A `PARITY_INJECT` write in the cycle in which a memory stores its
  injection has run only against the stand-in memories of `make unit T=regs`.
  No top-level case can time that cycle, and the unit tests of mh_rrec and
  mh_tdec tie the withdrawal input to 0.
- `make synth-whole` has not run since the changes of mh_tdec_input,
  mh_harq_fetch, mh_regs, mh_rrec, mh_tdec and mh_enc_reader (design review
  C27 to C29 and the `PARITY_INJECT` withdrawal), and the layouts of mh_harq,
  mh_crc and mh_tdec_input are from RTL before those changes. The unit
  synthesis of every changed unit has run on the current RTL
  (`syn/README.rst`).
- A waiting job whose subframe has been overwritten is killed by the
  deadline sweep, so its kill request can take up to N + 1 cycles. The
  sweep's proof and `a_sweep_bound` cover deadlines only, so this path is
  neither proved nor asserted (`doc/interface.rst`, Completion bound).
- The concurrent forms of the formal wrappers (`make -C dv/formal sim lint`)
  are not part of CI, and the kill rule's concurrent form is not built by
  them.
- The master port's valid outputs are registers with the synchronous reset,
  so they go low at the first clock edge of reset rather than when `i_rst_n`
  falls (`doc/interface.rst`, Reset).
- `make unit T=ctl` produces a kill wait of 70 cycles at 64 slots against the
  specification's 80. Waits of 71 to 80 cycles are argued, not exercised,
  because the first refill is admitted 16 cycles after the kill request and
  admissions come 9 cycles apart.
- `STAT_CB` is compared exactly where a kill precedes the decode or follows
  the decoded result, and as a range elsewhere (`abort_writeback`,
  `abort_retx_combined`, `late_decoding`, random traffic). `abort_after_block`
  shows that a block decoded before an abort is counted. The specification
  does not say how a kill that races the end of a block is counted.
- `mh_seg` accepts at most 100 resource blocks, the most that `mh_ctl_admit`
  sends, because above 113 the E of a single 256QAM code block would not fit
  its 17-bit field. Its assertion `a_num_rb_range` is seen to fire only in
  `make unit T=seg PLUSARGS=+over_range`, a run that must end in that
  assertion and is not part of `make test`.
- The inverse DFT's twiddle unit gives the nearest value of the 2^-14 grid in
  57 % of phases (largest error 1.01 LSB, mean +0.24 LSB) because of its
  quarter-wave table at 2^-15 and the double rounding; the unit test bounds it.
- The decoder's macro count grew from 107 to 277 because the RAM view picks
  small macros for the 73-bit input words. No engine count gives the decoder
  a reduced layout of 25,000 to 40,000 cells: 2 and 4 engines synthesize to
  about 124,000 cells, because the sequencer's written flags (2 x 6,144 / N
  flip-flops) and the QPP seed of every window grow as the engine count falls.
  Below 16 engines the systematic copy and the extrinsic memory sit in
  register-file columns up to 24 high with at most 36 of 64 bits used.
- The synthesis views assume that a macro holds its read data while idle or
  writing; the platform's own macro models drive X then.
- The encoder selects about 11.6 bits per cycle, so a K = 6,144 block with more
  than about 70,000 selected bits would take longer than 6,144 cycles (worked
  out from the design, not measured). No legal job has E_r exactly equal to the
  circular buffer, so that case is not tested.
- A drain parity error that meets an accumulator parity error of another job
  in the same cycle is covered by an assertion only. The top level cannot time
  the coincidence, because each `PARITY_INJECT` arm poisons the next staging
  write and neither those writes nor the drain show at the ports. Only the
  decoder unit test runs with `+ram_check_init`.
- `.ci/run` takes 61 minutes on two cores, within the 75 minutes set for a
  two-core machine but twice the half hour aimed at, and 42 minutes on eight
  cores shared with gate-level builds. The test step runs three
  random-traffic seeds (`random_6`, `random_enc_1`, `random_wide_5`); the nine
  others of the former list (`random_1` to `random_5`, `random_48`,
  `random_50`, `random_enc_2`, `random_wide_16`) run in `make seeds`. Their
  per-test coverage data hit no line, branch or cover point that the tests
  kept in CI miss.
