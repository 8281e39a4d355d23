# Mohair-BDM

Mohair-BDM is a four-carrier SC-FDMA return-link burst receiver for the hub baseband ASIC of a
satellite gateway, written in SystemVerilog (top `mh_bdm`). It takes four 30.72 Msps carriers,
runs the FFT, channel estimation, MMSE equalization, a mixed-radix inverse DFT and soft demapping,
recovers the rate-matched code blocks, combines them with a 2,048-process HARQ buffer in external
memory and decodes them with a sixteen-engine turbo decoder, all on one 399.36 MHz clock. A
forward-link encoder serves encode jobs from the same rings. The host posts jobs in a descriptor
ring and reads completions from a completion ring.

```
 carrier 0..3 -> mh_ingress -> mh_fft -> mh_chest (RE store) -> mh_eq -> mh_idft -> mh_demap
                                                                                     |
                    memory (output) <- mh_crc <- mh_tdec <- mh_harq <- mh_rrec <-----+
                                                            |    ^
                                                            v    |  memory (HARQ buffers)
 AXI4-Lite -> mh_regs (registers, tables, time, interrupt)
 AXI4 master <- mh_bus <- mh_ctl (rings, jobs), mh_harq, mh_crc, mh_enc (encode jobs)
```

The interface specification (`doc/interface.rst`), the architecture, the front-end formats and the
design review are in `doc/`, the synthesis notes in `syn/`, and the coverage notes, formal proofs,
reference model and decoder performance notes in `dv/`. Software uses `sw/mh_bdm_regs.h`.

## Features

- **Receive chain.** QPSK to 256QAM on one or four carriers, every legal M (radix 5 included), one
  or several code blocks from K = 40 with filler bits to 6,144, transmissions longer than the
  circular buffer, HARQ combining and several jobs on one subframe. The inverse DFT changes size
  between jobs behind a backlog without idle output, because every symbol leaves at the latency of
  the largest.
- **Turbo decoder.** Sixteen engines by default (`N_ENGINES` 1, 2, 4, 8 or 16, of which 4 and 16
  are simulated in `make test` and 2, 4 and 16 synthesized), parallelism from K (K = 528 and 1,008
  run 33 and 63 steps an engine), QPP banking with a crossbar, forward prologue, trained segment
  ends, early stop on the code block or TB CRC, iteration cap, watchdog and memory parity. It equals
  the bit-exact fixed-point model (`dv/model/tdec_fixed.py`) in every decision, iteration count and
  CRC result of its unit test and the BLER run.
- **CRC and encoder.** `CRC_INIT_A` and `CRC_INIT_B` (all ones at reset) make an all-zero block fail
  its CRC. The encoder (`mh_enc`) covers every block size and redundancy version and repetition past
  the circular buffer.
- **Control and registers.** 64 job slots, ILLEGAL descriptors rejected before they take a slot or a
  process, PROCESS_BUSY, HARQ NEW, RETX and DISABLED modes, host flush, disable and enable, statistics
  counters, the `CAR_STATUS` overrun bit, interrupts, noise and timing estimates in each completion,
  and `RV_COL`, `COLPERM`, `SEED` and `QPP` tables kept across a reset under traffic. The reduced
  build (`ENABLE_256QAM = 0`, `ENABLE_ENC = 0`) completes 256QAM and encode descriptors ILLEGAL.
- **Errors end only their own job.** Carrier abort, deadlines, a subframe gone from the RE store,
  lost markers, muting, HARQ, descriptor, TB, output and completion bus errors, parity errors, the
  watchdog and the iteration cap. A kill during a decoder block load leaves the next job in the slot
  whole, the HARQ read engine holds its request across an abort (design review C28), and
  `PARITY_INJECT` holds at most one injection, which every write withdraws first.
- **Interfaces.** The master port serves four requesters round-robin on each address channel. Every
  payload and internal valid/ready handshake is held until ready or the job's kill, with an
  assertion on each handshake in `mh_bdm`. Arrays above 4,096 bits sit behind RAM wrappers whose
  models behave like their macros.
- **Verification.** 21 unit tests and 75 top-level cases, the latter written by the reference model
  (`dv/model/mkcase.py`) and run against a memory with 120 cycles of latency, random traffic on fixed
  seeds among them, with proofs, protocol models, 160 mutants and gate-level runs on 14 netlists.

## Running

The tools are named in the table. `.ci/run` installs NumPy, SciPy, rumur and ccache when they are
missing. Elsewhere `python3 -m pip install numpy scipy` and `apt-get install rumur ccache` do. `FLOW_HOME`
names the flow folder of the OpenROAD flow scripts (ASAP7, with OpenSTA).

`.ci/run` starts its test step, `make coverage JOBS="$JOBS"`, beside `make lint`, `make elab`,
`make model`, `bash syn/ram/check/run.sh` and `make formal JOBS="$JOBS"`, and starts
`make mutants JOBS="$JOBS"` when the static checks and `make formal` end. It fails at the end, naming every failed
step. `JOBS` is all cores by default. Tests and mutant rows listed in `dv/known_failures.txt` fail
without failing the run. Times are from a shared eight-core machine unless marked idle.

| target | what it does | how long | needs |
|---|---|---|---|
| `.ci/run` | the CI run above | 27 minutes (`JOBS=4`, eight cores) | Verilator 5, slang, Yosys, SymbiYosys with Bitwuzla and Yices, eqy, rumur, ccache, cc, Python |
| `make` | `make lint`, `make test`, `make elab` | as its parts | as its parts |
| `make test` | every unit test, the model's self-test, `make top_selftest` and every top-level case | not timed alone | Verilator, Python with NumPy and SciPy |
| `make lint`, `make elab` | Verilator `-Wall` and slang on both builds and on `mh_tdec` at 2, 4 and 8 engines; Yosys checks for latches, loops, undriven and multiply driven nets | 2.7 minutes with the next two | Verilator 5, slang, Yosys with `read_slang` |
| `make model` | the two HARQ protocol models and three broken copies that must fail | 5 minutes at most a checker | rumur, cc |
| `bash syn/ram/check/run.sh` | the RAM synthesis views against a reference memory | about 30 s | Verilator |
| `make unit T=<name>` | one unit test of `dv/unit`, with `PLUSARGS=` if given | 6 s to 2 minutes (`tdec`) | Verilator, Python |
| `make top T=<name>` | one case of `dv/top/tests.txt` or `T=random_<seed>`; `T=<case> NAME=<test> PLUSARGS=...` for other arguments | 10 s to 3 minutes a directed case | top-level simulator |
| `make top-build` | both top-level simulators (`top_build_default`, `top_build_reduced` build one) | about 7 minutes | Verilator |
| `make top_selftest`, `make top_all` | the testbench against its stand-in (three clean runs, eleven planted faults); every case in turn without the runner | not timed | top-level simulator |
| `make seeds` | the random seeds outside `make test` (`SEEDS`, `ENC_SEEDS`, `WIDE_SEEDS`, `WIDE_MID_SEEDS`, `FULL_SEEDS`) under `make -j` | not timed | top-level simulator |
| `make coverage` | every check of `make test` on instrumented builds, then each RTL folder against the targets; `make coverage-report` prints the report again with the uncovered lines | 76 minutes (`JOBS=2`, two cores, the test step of `.ci/run`) | Verilator, Python |
| `make formal` | every proof and the broken copies that must fail | 10.2 minutes (`JOBS=8`), 14.6 (`JOBS=2`) | SymbiYosys, Bitwuzla, Yices, ABC |
| `make -C dv/formal <proof>` | one proof or broken copy; `sim` and `lint` run and build the concurrent forms | 1 s to 4.6 minutes | as `make formal` |
| `make mutants` | every row of `dv/mutants.tsv` against its test, in copies of the design | 11.6 minutes (`JOBS=8`), 16.4 (`JOBS=2`) | Verilator, Python |
| `make mutants-eqy` | every proof of `dv/mutants_equivalent.txt` (`python3 scripts/mutants.py prove <id>` runs one) | 24 minutes for the 18 proofs of rows 1 to 162 (14 for row 107 at two engines), under a minute for row 167, 24 minutes and 5.2 GB for row 171 | Yosys, eqy, SymbiYosys |
| `make bler-model` | the float decoder's BLER at 0.40, 0.42 and 0.44 dB, 1,000 blocks each | about 10 minutes | Python |
| `make bler-rtl` | the RTL decoder over 300 blocks at 0.43 dB; fails above 45 block errors | 4 minutes idle, 14 loaded | Verilator, Python |
| `make fullload` | four carriers at 64QAM for eight subframes, early stop on and off | 12 minutes (`FULL_WORKERS=4`), 61 loaded | top-level simulator |
| `make toff-sweep` | clean jobs of every M on four carriers at levels within 6 dB of nominal, `TIMING_OFFSET` against its definition, per M (`TOFF_SEED`, `TOFF_CASES`) | 21 minutes loaded | top-level simulator, Python |
| `make synth UNIT=<module>` | unit synthesis and slow-corner timing (`MH_REDUCED=1` for the layout's reduction; `make -f syn/synth.mk synth-netlist`, `synth-libs` or `synth-timing` runs one step); flat `mh_bdm` without `UNIT`, which does not finish | 2 minutes (`mh_bus`) to 18 (`mh_idft`, `mh_tdec`) | `FLOW_HOME` |
| `make synth-whole` | the glue of `mh_bdm` (`synth-glue`) linked with the unit netlists and timed | 11 to 25 minutes and up to 4.8 GB in OpenSTA, after the unit syntheses | `FLOW_HOME` |
| `make port-budgets` | the per-bit port budgets of every laid-out part from the linked design (`syn/port_budgets.txt`), with mh_tdec and mh_chest synthesized with their sub-modules kept | 4 minutes and 4.5 GB in OpenSTA after the unit syntheses | `FLOW_HOME` |
| `make pnr UNIT=<module>` | the stock flow to the routed design, reduced where `syn/config.mk` says, then both corners | 19 minutes to 2 h 20 min and up to 19.8 GB with four to eight threads (`NUM_CORES`) | `FLOW_HOME` |
| `make -f syn/pnr.mk pnr-report` or `pnr-clean`, `make -f syn/synth.mk synth-clean` (with `UNIT=`) | the layout summary again, or removal of a work folder | not timed | `FLOW_HOME` |
| `make gls UNIT=<module>` | the unit test on the netlist in Verilator, then `make gls-reset`, the reset check from unknown state in Icarus | build 2 to 87 minutes (mh_idft and mh_tdec the longest), reset check 1 s to 5.4 minutes | `FLOW_HOME`, Icarus Verilog |
| `make gls-top UNIT=<module> T=<test>` | one case with the unit's netlist in place of its RTL (`gls-top-build`, `gls-top-run`) | build up to an hour and 6.5 GB | `FLOW_HOME` |
| `make clean` | removes `build/` | not timed | |

## Measured results

Each target is the requirement's figure, and each value was measured by the target in the last column.

| figure | target | value | measured by |
|---|---|---|---|
| Front-end accuracy: FFT against the rounded ideal, ingress derotation, reference generation (every legal M), MMSE equalizer and demapper against NumPy | | FFT max error 1 LSB and SNR at least 52.8 dB for QAM at -26 dBFS; derotation SNR 67.1 dB; reference max error 8.7e-4; equalizer max error 0.97 LSB; demapper within 1 LSB of max-log | `make unit T=fft`, `ingress`, `chest_zc`, `eq`, `demap` |
| Inverse DFT, all 34 legal M | | max error 2.02 LSB, SNR 71.2 dB, mean signed error within the rounding bias of every M | `make unit T=idft` |
| Inverse DFT idle output at a change of M, jobs back to back | at most 300 cycles | 0 at every step behind a backlog, M = 1 to 100 and back; from an empty unit 16 at M = 1 to 100 and gaps of up to 8 inside an M = 100 job | `make unit T=idft`, `make unit T=idft_empty` |
| Inverse DFT input hold, arrival count full after 120 symbols cut short by kills | at most 1,200 cycles (the architecture's arrival wait) | 961 cycles | `make unit T=idft` |
| CRC polynomial or start value in use after its last register write | at most 32 cycles | 18, over 53 write bursts with gaps of 1 to 24 cycles | `make unit T=crc_engine` |
| Killed slot free in mh_crc after its kill, last beat and last response, ten orders | at most 200 cycles | at most 3, at most 1,141 from the kill | `make unit T=crc` |
| Front-end pace, 24 QPSK jobs of one resource block on one subframe, one sample every two cycles | last job's first output write within 23 x 468 = 10,764 cycles of the first job's (architecture, Budgets) | 3,611 | `make top T=small_jobs_rate` |
| `TIMING_OFFSET` against its definition, clean jobs at levels within 6 dB of nominal | 2 steps for M of 6 and more, 6 steps below (interface specification, Completion) | largest 1.91 steps from M = 6 up, 5.12 at M = 1, over 2,848 jobs | `make toff-sweep` (seeds 1 and 2) |
| Decoder throughput, 16 engines, six iterations, no early stop, back to back | at most 6,134 cycles a block at K = 6,144 (400 Mb/s) | 1,335 (K = 40), 1,626 (K = 528), 5,703 (K = 6,144, project table), 5,577 to 5,643 (six other legal tables) | `make unit T=tdec` |
| Decoder at 4 engines, K = 6,144, same conditions | none (the rating is for 16 engines) | 19,431, equal to the fixed-point model in all 50 compared blocks | `make unit T=tdec4` |
| RTL BLER at 0.43 dB, 300 fixed-seed blocks, 16 engines | at most 15 % (45 blocks) | 12.3 % (37), equal to the fixed-point model in every block; float model 9.7 % (29) | `make bler-rtl` |
| Float model, K = 6,144, rate 1/3, QPSK, eight iterations | | 14.0, 8.7 and 7.1 % at 0.40, 0.42 and 0.44 dB (1,000 blocks a point, seed 1), so 10 % at about 0.42 dB; the 0.43 dB of `make bler-rtl` comes from the fit (seeds 201 to 203) in the decoder performance notes, Operating point | `make bler-model` |
| Encoder, K = 6,144 back to back, 10,800 and 28,800 selected bits | at most 6,144 cycles a block | 3,083 from done to done of back-to-back jobs and between block ends of the selection stage (the architecture's budget is 3,085) | `make unit T=enc` |
| Full load, four carriers at 64QAM, M = 100, eight subframes | every job within 2 ms of its subframe's end, no queue growth | worst 193,273 cycles (0.484 ms) with early stop, 332,787 (0.833 ms) without; 12 job slots at every loaded boundary, other queues 0 | `make fullload` |
| Recovery after an event that ends a job, from the event (parity, watchdog and cap from the unit's own flag) | at most 4,000 cycles | worst 1,067 (in-flight aborts of `random_14`); 767 for an abort during the HARQ write-back; parity 199, 65 and 12 (staging, decoder input, extrinsic); watchdog 31; output write error 16, and 16 to 792 with two or three code blocks; cap at most 162; late 28 to 669; RETX aborted after its first combined block 698 | `make top T=<case>` (the top-level cases of `make test`, and `T=random_14`) |
| Output write error on the first of three bursts, K = 6,144, two code blocks | completion within 4,000 cycles | kill request 1 cycle after the error response, no burst issued from that cycle, slot free 40 cycles after the error (kill 37 cycles after the request) | `make unit T=crc` |
| Delay added by a HARQ read or write-back error | at most 4,000 cycles | at most 1,018 (`retx_after_fetch_flush`) | `make top T=<case>` |
| Kill wait at 64 slots, 64 jobs aborted while stale jobs refill the low slots | at most 80 cycles | 70 (slot 63, six refill kills ahead); with a 120-cycle memory the last of 64 completions 2,040 cycles after the abort | `make unit T=ctl` |
| Master port, longest wait under saturation, random backpressure and a reset | | 3 grants | `make unit T=bus` |
| Protocol models | no error | 2,475,024 and 65,267 states, no error; three broken copies fail | `make model` |
| Formal proofs | every proof decided | every target proved, every broken copy fails; writer's 8-cycle step for rings of 2 and 4,096 entries | `make formal` |
| Mutants | at least 8 rows a unit, 12 for mh_tdec, mh_ctl, mh_harq and mh_rrec; each survivor killed or proved equivalent, at most two waived | 160 rows (126 drawn, 24 chosen, 10 restored): 141 caught, 19 proved equivalent (5 eqy, 7 Yosys induction, 7 SymbiYosys miters), none surviving or waived | `make mutants`, `make mutants-eqy` |
| Coverage | 90 % of lines and branches a unit, every cover point | 100 % of lines and branches in every RTL folder; 86 of 86 cover points; 97 tests passed, `idft_empty` failed as listed | `make coverage` |
| Unit timing, ASAP7 slow corner, before placement, port budgets of `syn/port_budgets.txt` | 2.504 ns | met in every unit: mh_harq +115, mh_bus +118, mh_enc +169 (105,088 cells), mh_rrec +182, mh_regs +193, mh_ctl +196, mh_tdec with its sub-modules kept +196 (287,314 cells, 277 macros), mh_demap +200, mh_chest with its sub-modules kept +235, mh_idft +250 (335,917 cells), mh_crc +277, mh_eq +312, mh_fft +420, mh_ingress +502 | `make synth UNIT=<module>`, with `MH_PARTS=1 MH_SYNTH_TAG=_parts` where the sub-modules are kept |
| Whole-design timing, unit netlists linked, before placement | 2.504 ns | met, worst +539 ps (in mh_rrec), into mh_ctl +655, into mh_rrec +843, no failing endpoint; 1,357,184 cells, 155,095 flip-flops, 483 macros, 626,579 µm²; unbuffered reset +207 ps; mh_tdec, mh_chest and mh_idft with their sub-modules kept | `make synth-whole MH_PARTS=1` |
| Layout | routed, no DRC violation, no negative setup slack at WC or hold slack at BC | per unit below | `make pnr UNIT=<module>` |
| Gate level | unit test passes on the netlist, every control output known after reset from X | unit tests pass on all fourteen netlists, mh_chest and mh_rrec printing the RTL run's lines, mh_harq's up to a stall 6 cycles shorter; a top-level case equals the RTL run on all fourteen (among them `qpsk_small` on mh_idft and mh_tdec, `qpsk_4car` and `qpsk_small` on mh_chest, both halves of `encode_roundtrip` on mh_enc, `output_error` on mh_crc and mh_ctl); reset from X passes on all fourteen, mh_idft watched 1,300 cycles | `make gls`, `gls-reset`, `gls-top` |
| `.ci/run`, two cores (`taskset`, `JOBS=2`, clean clone, empty HOME) | at most 75 minutes, half an hour aimed at | 76 minutes (4,585 s, 152 processor minutes), with no layout or synthesis beside it: every step passed, 97 passed, 0 failed, `idft_empty` failed as listed, every coverage target met, mutants 141 caught and 19 proved | `.ci/run` |
| `.ci/run`, four jobs on eight cores (`JOBS=4`, clean clone, empty HOME) | at most 120 minutes, half an hour aimed at | 27 minutes (1,647 s, 165 processor minutes): every step passed, 97 passed, 0 failed, `idft_empty` failed as listed, mutants 141 caught and 19 proved | `.ci/run` |

Every layout was made by `make pnr` with the stock flow and signed off by `pnr-report` against the
port budgets of `syn/port_budgets.txt`. mh_demap, mh_chest_stream and the parts whose budgets moved
by 1 ps or less when the table gained the lines of the mh_idft stages are signed off against it by a
bound on how far their slack can fall (synthesis notes, Layout). "Met" means every net routed, no DRC violation and no negative slack at
either corner (synthesis notes, Layout).

| unit | laid out as | result (setup at WC, hold at BC) |
|---|---|---|
| mh_tdec | five sub-modules one by one, memories of the 16-engine build | mh_tdec_setup (sixteen lanes) met, +311.5 and +23.9 ps, 4,062 cells; mh_tdec_input (one lane) met, +109.5 and +20.2 ps, 5,952 cells, 12 macros; mh_tdec_seq (four lanes) met, +112.6 and +21.5 ps, 26,694 cells; mh_tdec_hard (one lane) met, +294.7 and +30.8 ps, 23,189 cells; mh_tdec_core (two lanes) met, +103.6 and +20.9 ps, 47,520 cells, 15 macros |
| mh_chest | three parts one by one | mh_chest_stream met, +21.5 and +20.4 ps, 17,371 cells; mh_chest_est met, +68.0 and +23.5 ps, 37,138 cells; mh_chest_store (reduced) met, +213.4 and +20.4 ps, 15,477 cells, 24 macros |
| mh_bus | whole | met, +63.3 and +22.5 ps, 7,945 cells |
| mh_crc | whole | met, +134.3 and +22.0 ps, 23,843 cells, 7 macros |
| mh_harq | whole, 35% | met, +40.9 and +23.6 ps, 43,931 cells, 13 macros |
| mh_eq | whole | met, +148.8 and +24.6 ps, 44,311 cells |
| mh_rrec | reduced (synthesis notes, Reduced builds and sub-modules) | met, +28.7 and +25.1 ps, 53,788 cells, 20 macros |
| mh_ingress | reduced (synthesis notes, Reduced builds and sub-modules) | met, +365.6 and +14.2 ps, 32,574 cells, 4 macros |
| mh_regs | reduced (synthesis notes, Reduced builds and sub-modules) | met, +147.1 and +22.6 ps, 39,986 cells |
| mh_fft | reduced (synthesis notes, Reduced builds and sub-modules) | met, +346.8 and +13.6 ps, 33,411 cells, 17 macros |
| mh_demap | reduced (synthesis notes, Reduced builds and sub-modules) | met, +122.1 and +25.2 ps, 33,585 cells |
| mh_ctl | reduced (synthesis notes, Reduced builds and sub-modules) | met, +134.7 and +17.9 ps, 44,093 cells, 7 macros |
| mh_enc | reduced (synthesis notes, Reduced builds and sub-modules) | met, +75.6 and +37.6 ps, 54,224 cells, 28 macros |
| mh_idft | reduced, and its six stages one by one, buffer banks at 128 words (synthesis notes, Reduced builds and sub-modules) | reduced mh_idft met, +18.6 and +18.4 ps, 39,022 cells, 14 macros; stage 0 met, +18.0 and +7.2 ps, 39,296 cells; stage 1 met, +114.8 and +12.4 ps, 46,163 cells; stage 2 met, +51.1 and +15.7 ps, 63,211 cells; stage 3 met, +109.4 and +24.7 ps, 59,858 cells; stage 4 met, +109.3 and +19.5 ps, 59,617 cells; stage 5 met, +120.0 and +4.1 ps, 42,789 cells |

## Known issues

Release 1.0 is not claimed, because the whole design is timed before placement only and the units
are laid out by parts. One unit test, `idft_empty`, is listed in `dv/known_failures.txt` (see below).

- The whole design is timed before placement only, because a flat synthesis of `mh_bdm` does not
  finish.
- Every unit is laid out by parts, the large ones at reduced sizes or by sub-module (table above),
  and every part is met against the port budgets of `syn/port_budgets.txt`, mh_idft stage 5 by
  +4.1 ps hold at BC and mh_chest_stream by +21.5 ps setup at WC (at least +15.5 ps against the
  current table) the closest. Six of the parts were placed and routed with an earlier table, and
  mh_demap, mh_chest_stream and the parts whose budgets moved by 1 ps or less when the table gained
  the lines of the mh_idft stages are signed off by a bound, not a new run (synthesis notes, Layout). Stage 2 of mh_idft met hold only with a margin of 50 ps, at 25 ps it
  ended 2.3 ps short at BC on one path into a buffer macro, and mh_enc is laid out with the same
  margin. Detailed routing holds memory in
  proportion to the cells and the core area (up to 19.8 GB here), so at most two routes run side
  by side, and with four to eight threads it took 19 minutes to 2 h 20 min for 15,000 to 63,000
  cells.
- `syn/port_budgets.txt` was made from the netlists before design review C36. `make port-budgets`
  on the current netlists would move the budgets of mh_enc and mh_regs by up to 181 ps, giving
  mh_regs more of the QPP lookup between them and mh_enc less, and those of the other parts by up
  to 133 ps. It was kept, because its budgets still add up to the cycle at every boundary and every
  layout is signed off against it (synthesis notes, Constraints).
- No assertion of mh_enc_turbo ties the captured QPP entry to the table. A copy that loads the
  port register only while the preparation is idle, and so takes the previous block's entry, is
  caught by the unit test through `a_pi_range`, not by the lookup assertions. mh_tdec_setup loads
  its entry from `i_qpp` into the registers that its reduction writes, as mh_enc did before design
  review C37; its budget leaves about 490 ps after the port and its layout meets it by +311.5 ps.
- The logic of a unit between its laid-out sub-modules and the glue of mh_bdm are timed before
  placement only. A port budget is split from the worst path through its net, so a path from an
  input of a part to an output gets less than its share of the linked path when the worst path
  through one of the two ports is another one. Stage 0 of mh_idft synthesized alone misses its
  budgets by 25 ps (reduced) and 63 ps (full) from `i_wr` to `o_wr_ready` before placement, and
  its reduced layout meets them by +18.0 ps (synthesis notes, Paths of the reduced builds). A port bit that carries no timed path in
  the linked design (a constant, a net that drives nothing, or the reset alone) is a false path in
  the part that owns it (synthesis notes, Constraints).
- No top-level test runs on the whole netlist, because its 1.36 million cells would need about 23 GB
  in Verilator. The unit-test cases of design review C30 and those of C31 in mh_tdec have not run on netlists,
  and the netlist run of mh_idft differs from its RTL run in the cycles of one size step, because its
  testbench draws backpressure from the shared generator in several processes. The netlist runs of
  mh_tdec (before C31, and so before the QPP reduction of C33) are on RTL since changed.
  In the netlist run of `abort_writeback` with mh_crc, `CAR_STATUS[1]` reads 0 where the RTL run
  reads `UNDERRUN`. The case does not check that bit, and the cause is not traced. Other seeds read
  `UNDERRUN` on both builds, and the start-up of that run is 83 cycles longer on the netlist.
- Netlist runs leave out the checks of internal signals (`MH_TB_INTERNAL`), among them the fetch
  checks of mh_harq, the drain order of mh_rrec, the throughput count and the kill points inside
  mh_enc, the write queue check of mh_idft and the systematic-copy fault of mh_tdec. They run in
  Verilator at `-O0`, slowly, because Icarus Verilog 13 rejects the testbenches and `-O1` needs too
  much memory. mh_crc and mh_ctl differ from their RTL runs in cycle numbers, because their
  testbenches share one random generator between processes.
- The reset check from X, in Icarus, skips `o_kill_slot` of mh_ctl and `o_done` of mh_enc, because
  it takes an output beside its own valid output for data.
- The completion bound is not proved as a whole, because the writer's step is proved on `mh_ctl_cpl`
  alone and the bound is the sum of steps. No proof covers one job's whole path, and the `mh_ctl`
  proofs run at two slots, where round-robin and lowest-first service look alike (interface
  specification, Completion bound). The concurrent forms (`make -C dv/formal sim lint`) are outside
  CI and leave out the kill rule.
- At 64 slots a kill can wait 80 cycles rather than N + 4 = 68, because the kill path serves the
  lowest slot first (interface specification, Order of service at 64 slots). `make unit T=ctl`
  reaches 70, because the first refill is admitted 16 cycles after the kill and admissions come 9
  cycles apart, so waits of 71 to 80 are argued only.
- `reject_many` holds at most six slots, so a design that lost a slot at each PROCESS_BUSY
  rejection would pass it. `reject_fill_slots` and `make unit T=ctl` fill every slot after such
  rejections. Both cases see the fetches through `DESC_CONS` and `QUEUE_LEVEL` only, and
  no check looks at the descriptor reads on the master port while every slot is held.
- The deadline sweep's N + 1 bound for a waiting job whose subframe has been overwritten is proved
  at two job slots only (`make -C dv/formal ctl_bound`). At 64 slots it rests on `a_overwrite_bound`
  in `mh_ctl`, which `make unit T=ctl` and `make top T=lost_marker` reach.
- Two coverage exclusions rest on formal proofs (`tdec_input`, `rrec_order`), and the killed-slot case
  of `mh_harq_comb` is driven only by its testbench (coverage notes, Exclusions).
- 7 mutant equivalences rest on Yosys `equiv_induct` and 7 on SymbiYosys miters, because eqy frees
  every matched register and misses differences through reset or invalid data. Rows 96 (at most 100
  resource blocks) and 155 hold from the first reset. Row 147 assumes the seeded-window rule and row
  17 what the kill rule (architecture, Control) needs of mh_crc, both asserted in simulation only.
  Row 107 holds at one and two engines with small segments under the order that `mh_tdec` asserts
  except in the first cycle of a reset during a block (architecture, Sequencer and datapath). Row
  171 is proved only with memories as flip-flops, because its fault renames the registers merged
  into a read port, and eqy stops on an unrelated match (`push_entry`).
- Mutant rows 2, 10, 13 to 15, 28, 43, 98, 119, 127, 131, 146, 149 and 151 are unused. Row 43 (the
  power-of-two check of `mh_bus_arb` inverted) stops every copy at elaboration. Row 98 names the
  acquire-done output of `mh_harq_table` and the others name lines that the RTL does not have, and
  their faults are planted in rows 159, 161 and 163 to 172. `scripts/mutants.py` has 1,660 lines
  with its own expression parser.
- The seeds of `make seeds`, `random_13` to `_16` and `random_enc_5` to `_9` each passed once, on RTL
  since changed. The coverage data of `random_1` to `_5`, `_48`, `_50`, `random_enc_2` and
  `random_wide_16` add nothing to the tests in CI.
- Random traffic does not compare RETX of jobs aborted in flight, because the model cannot tell how
  far they got. `random_full_<seed>` draws caps of 1 and 2, negative `TOFF`, rings of 2 to 16
  entries, jobs of 9 to 32 code blocks and carrier SNR from 14 to 30 dB; random_full_1 to _14, _30
  and _45 passed once. Below 30 dB a job is kept only when the fixed-point decoder gives the model's
  result at 0.7 and 1.4 times its soft values, so the exact comparison there rests on an estimated
  margin. MAX_ITER is compared only without early stop, negative `TOFF` reaches a passing job in 7
  of those 16 seeds and a passing job of more than eight code blocks only in random_full_12. No
  random family draws parity injection, the watchdog, overrun, underrun, lost markers, muting,
  resets or DECERR (reference model, Random traffic).
- Coincidences the ports cannot time are checked elsewhere: `abort_admission` checks the jobs either
  side of the abort cycle, a `PARITY_INJECT` write in a store cycle runs in the unit tests of
  mh_regs, mh_rrec and mh_tdec, which find the store cycle from the memory's own report of the
  store, and a drain parity error meeting
  another job's accumulator error only in an assertion. Only the decoder test uses `+ram_check_init`.
- The job queue of mh_rrec is proved at four job slots only (`make -C dv/formal rrec_order`, task
  `queue`), because the 64-slot proof made no progress in 30 minutes. At 64 slots it rests on its
  assertions and `make unit T=rrec`, where a kill meets a pop once.
- The `TIMING_OFFSET` bound of the interface specification (Completion) rests on `make toff-sweep`:
  2,848 clean QPSK jobs at levels within 6 dB of nominal, a single-tap channel without frequency
  offset and delays of 0 to 8 samples, with only 14 to 16 jobs of each M from 9 up. The margin at
  M = 8 is thin (1.91 of 2 steps). Multipath, frequency offset, fractional or negative delays and
  levels further from nominal were not measured.
- `small_jobs_rate` and `small_jobs_late` deliver the carrier at one sample every two cycles, as
  the other top-level cases do. One sample per cycle runs since the carrier driver keeps valid high
  between samples (`qpsk_small` at `+sample_period=1`), but no case in `make test` uses it.
- The inverse DFT holds every symbol about 8,400 cycles, adding about 8,000 to a small-M job,
  because a shorter delay would idle the output at a step to a larger M (architecture, Front end).
  Symbols cut short by kills can hold its input (961 cycles), which the specification does not bound.
- Jobs of M = 100 sent into an empty mh_idft leave with output gaps of up to 8 cycles inside a job
  and 16 idle cycles at a step from M = 1, because a symbol of 1,200 elements is read only once its
  last element is in. This is within the 300-cycle job allowance but fails the 4-cycle bound of
  `make unit T=idft_empty` (listed in `dv/known_failures.txt`), and `make unit T=idft` holds those
  two phases to the allowance only, so a fault that widens such gaps below 300 cycles would pass it.
- The arrival delay lines of the inverse DFT have no reset and are ignored for exactly their length,
  1,200 cycles, after reset. `make unit T=idft` checks a one-cycle reset in traffic and the read
  delay of every buffer on the RTL, and `make gls-reset UNIT=mh_idft` checks the netlist from
  unknown state only. Its twiddles hit the
  nearest 2^-14 value in 57 % of phases (largest error 1.01 LSB, mean +0.24 LSB), because of the
  quarter-wave table at 2^-15 and double rounding.
- `STAT_CB` is compared as a range where a kill races the end of a block (`abort_writeback`,
  `abort_retx_combined`, `late_decoding`, random traffic), because the specification does not say.
- `mh_seg` takes at most 100 resource blocks, because above 113 one 256QAM block's E overflows 17
  bits. `a_num_rb_range` fires only in `make unit T=seg PLUSARGS=+over_range`, outside `make test`.
- The master port's valid outputs fall at the first clock edge of reset, not with `i_rst_n`, because
  they are registers with the synchronous reset (interface specification, Reset).
- The decoder has 277 macros, because the RAM view picks small macros for its 73-bit input words. No
  engine count gives a layout of 25,000 to 40,000 cells (2 and 4 engines give about 124,000), because
  the written flags (2 x 6,144 / N) and QPP seeds grow as engines fall, and below 16 engines
  register-file columns up to 24 high use at most 36 of 64 bits.
- The synthesis RAM views assume a macro holds its read data while idle or writing, where the
  platform's models drive X, and they are checked on macro models written here, not proved.
- The encoder selects about 11.6 bits a cycle, so a K = 6,144 block of more than about 70,000 bits
  takes over 6,144 cycles (worked out, not measured). No legal job has E_r equal to the circular
  buffer, so that case is untested.
- On two cores `.ci/run` took 76 minutes, within the 120 minutes of a CI run but above the 75 set for
  a two-core machine and the half hour aimed at. Its test step (`make coverage`, 76 minutes) takes
  nearly all of it, and the other steps run beside it.
  `make bler-rtl`, `make fullload` and `make toff-sweep` stay outside CI for their run time.
- `make mutants` prints beside a caught row the first line of its test log that mentions a
  difference, which for rows 11, 164 and 170 is a line that reports none. The verdict comes from the
  test's exit status, so the counts stand.
- The variant table of the decoder in the architecture (fixed-point model, 300 blocks at 0.43 dB)
  gives 40 blocks lost for the design and 35 for the floating-point decoder, where `make bler-rtl`
  on blocks of the same generator and seed gives 37 and 29. The table was not measured again.
