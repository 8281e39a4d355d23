Design review
=============

Each row of the table is a failing case found by a review of the design or
its plan, the fix or the reason for none, and the test, proof or run that
covers the case on the current RTL, or a plain statement that none does.

The rows come from these reviews:

* R1 to R16: the plan, read by reviewers who had only the requirements and
  the plan, with each finding worked through as a concrete case;
* S1 to S6: a second review of the plan;
* D1 to D5: the sixteen-engine decoder and the memory rule;
* C1 to C17 and C21: the inverse DFT hand-off, the CRC start values, the
  decoder input memory on one-port macros, the hold rule of the internal
  handshakes, the decoder below 16 engines, whole-design timing and the
  functional findings;
* C18 to C20: the RTL against the register, concurrency and completion-bound
  sections of the specification;
* C22 to C24: every register, descriptor and completion field of the
  specification against the RTL and the register header;
* C25: a monitor of the kill cases;
* C26: a second field-by-field check;
* C27: the top-level cases written for C26;
* C28: random traffic with every setting drawn from its register range;
* C29: the port-timed kills of the mh_enc unit test that its netlist build
  uses.
* C30: a review of the inverse DFT's input register, slot epochs and arrival
  delay line by a reviewer outside its design.
* C31: the ``PARITY_INJECT`` withdrawal driven from the unit tests of
  mh_rrec and mh_tdec, timed against each memory's injected store.
* C32 to C35: a review of the RTL and the sign-off constraints against the
  assertions, the interface specification and the budgets.
* C36: the encoder period measured at the unit's ports against its budget.
* C37: the layout of mh_enc after C36 against its port budgets.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - R1
     - A staging slot used by K = 6,144, then K = 40, then K = 6,144 at rv 2 combines rows 2 to 192 of the first block, because a one-bit generation tag matches again. After reset half the entries match by chance.
     - serious
     - No tag. A slot's used rows are cleared after its clean combine pass, and both slots are cleared after reset before admission opens.
     - ``make unit T=rrec`` (blocks of different K and rv back to back through one slot, and a first block from random RAM contents); every top-level case starts from random RAM contents
   * - R2
     - A job for a subframe already overwritten, or for a carrier whose stream stops, is never dispatched, so it holds its slot and HARQ lock for ever.
     - serious
     - Every occupied slot's deadline is swept at least every 64 cycles, and a job whose subframe is older than the RE store's oldest is LATE at once.
     - ``make top T=late_waiting``, ``make top T=late_old_subframe``, ``make top T=late_decoding`` (deadline passes during the decode), ``make unit T=ctl`` (deadline across the timer wrap)
   * - R3
     - Reducing ``q*m*(m+1)`` modulo N_ZC loses the factor of two, so about half the reference elements are negated (M = 1, N_ZC = 11, q = 1, m = 3).
     - serious
     - ``p(m) = q*m*(m+1)/2 mod N_ZC`` advanced by modular first and second differences.
     - ``make unit T=chest_zc``: every legal M, several roots and shifts, against the closed form
   * - R4
     - K = 40 at rv 0 pairs column 2 row 1 with column 3 row 0 across a skipped null, both in bank 3.
     - serious
     - A pair in one bank takes two cycles. Each bank of the staging buffer is split by row parity into two one-port macros, so positions one or two apart never share a macro, and only the second lane at ``R = 3`` (K = 64 to 88) waits.
     - ``make unit T=rrec`` (K = 40, 88, 1,056 and 6,080 at every rv, stalls counted per job)
   * - R5
     - A 16-bit TB on M = 100 at 64QAM is admitted and takes its process before rate recovery finds E above 32 times the buffer.
     - serious
     - Segmentation runs in descriptor validation, and its results travel with the job.
     - ``make top T=illegal`` (each ILLEGAL kind completes at once without a slot), ``make unit T=ctl`` (no acquire and no slot for any ILLEGAL kind), ``make unit T=seg``
   * - R6
     - Disable, a DISABLED job, enable, then a job with the old NDI and geometry runs as RETX against the block stored before the disable.
     - serious
     - Disable and every DISABLED release leave the entry EMPTY.
     - ``make model`` (the life-cycle model, and its broken copy ``disable_keeps_valid`` that finds this case); ``make top T=disable_reenable``, ``make unit T=harq``
   * - R7
     - A reset while a slot owns a process leaves the lock set for ever, and random process-table contents at power-up give false PROCESS_BUSY or ILLEGAL.
     - serious
     - The process table is cleared by a sweep after reset while admission and process commands wait, and no bus request is issued before the sweeps end.
     - ``make top T=reset_mid`` (reset with a process owned, an access on each port in the first cycle after it), ``make top T=reset_busy`` (reset with a write-back burst open), ``make unit T=harq``
   * - R8
     - Halting the completion ring on an error response drops that completion and every later one.
     - serious
     - Retry up to four times, advance the producer index only after OKAY, halt with the completion held and resume on command.
     - ``make top T=cpl_write_error`` (one error, RETRIED flag), ``make unit T=ctl`` (five failures halt the ring, resume writes the held completion)
   * - R9
     - With a cap of 8 and no early stop the decoder needs about 102 % at full load, and small blocks cost twice their steps.
     - serious
     - Default cap 6, the next half-iteration starts as the current one ends with per-offset written flags, at most M + 64 cycles per half-iteration.
     - ``make unit T=tdec`` checks the cycles per block at sixteen engines against 6,134 at K = 6,144 and prints them against K; ``make top T=iter_cap`` checks that ``MAX_ITER`` equals the cap at 1 and at 8 without early stop; ``make fullload`` runs four carriers at 64QAM, full band, for eight subframes with early stop on and off (worst completion 0.833 ms after the subframe end without early stop, no queue growth, measured on RTL that has since changed in its kill, parity and output-error paths)
   * - R10
     - After a HARQ fetch error the job must still be decoded, which takes longer than 4,000 cycles at K = 6,144.
     - serious
     - The bound is on the delay the error adds for errors that do not end a job, and from the event to the completion for those that do.
     - ``make top T=fetch_error``, ``T=retx_after_fetch_flush`` and ``T=harq_write_error`` run each case also without its error and check the added delay against 4,000 cycles (``retx_after_fetch_flush`` needs the sixteen-engine decoder for this, because its uncombined block runs all six iterations where the combined one stops after three); ``T=output_error``, ``T=desc_error``, ``T=dec_watchdog``, the three ``parity_*`` cases and the abort and late cases check the time from the event to the completion
   * - R11
     - A kill in the middle of a write-back burst leaves an AW without its W beats and stops the shared W channel.
     - minor
     - A requester issues an AW only when the whole burst is in its own buffer.
     - ``make unit T=harq`` and ``make unit T=crc`` (kills with bursts issued); ``make top T=abort_writeback`` (abort lands inside a write-back burst; the other carrier's job is unchanged)
   * - R12
     - 440-beat code-block areas make code block 1's bursts cross 4 KB.
     - minor
     - 448 beats per code block; HARQ base and stride aligned to 512 bytes.
     - ``mh_bus`` assertions ``a_ar_4k`` and ``a_aw_4k`` in every test that runs the bus, and the testbench's AXI checker in every top-level case
   * - R13
     - K = 528 gives 33 steps per engine at 16 engines, so a four-step word spans two words of one bank.
     - minor
     - Words aligned to each bank's first step, with a realignment register per bank.
     - ``make top T=k528`` decodes K = 528 and K = 1,008 (M = 33 and 63 at sixteen engines) for six full iterations; ``make unit T=tdec`` compares K = 528 (M = 33) and other sizes with M not a multiple of 4 with the fixed-point model
   * - R14
     - The front-end data pass takes ``72*M*Qm`` cycles, not ``72*M*2``, above QPSK.
     - minor
     - Budget corrected; it still fits.
     - none: a budget figure that no run checks
   * - R15
     - Sixteen unrolled CRC steps with a host polynomial give about 32 gate levels.
     - minor
     - The update matrix is computed when the polynomial is written.
     - ``make unit T=crc_engine`` with polynomial changes between blocks
   * - R16
     - K = 40, QPSK, M = 15 exceeds 32 times 132 positions.
     - minor
     - None: rates below about 1/96 are illegal, which keeps the accumulators at 11 bits.
     - ``make top T=illegal`` (K = 40, QPSK, M = 15 completes ILLEGAL)
   * - S1
     - A job killed with half a code block in a staging slot leaves the slot taken for ever, or, if freed at once, leaves partial sums that the next job adds to.
     - serious
     - On a kill or a staging parity error the slot's used rows are cleared with the same sweep before the slot is freed.
     - ``make unit T=rrec`` (kill while accumulating, kill while another block drains, then later blocks exact)
   * - S2
     - A flush of a process owned by a waiting retransmission is undone by the job's release, so the next job combines with flushed data.
     - serious
     - Flush or disable of an owned entry sets an invalidate-at-release mark; the running job keeps its mode.
     - ``make model`` (the broken copy ``flush_ignores_owner`` finds this case); ``make top T=flush_owned``, ``make unit T=harq``
   * - S3
     - The FFT overwrites a symbol while a backlogged job reads it, the tag still matches, and the job ends as CRC_FAIL with its process VALID.
     - serious
     - The slot's tag changes before the first overwriting write, and the tag is checked again after the last RE of each symbol read.
     - ``make unit T=chest`` (overwrite of a data symbol and of reference symbol 3 raise late)
   * - S4
     - A muted carrier gives all-zero LLRs, all-zero decisions pass the zero-initialized CRC, and the job ends OK.
     - serious
     - The decoder records whether any received LLR outside the fillers is non-zero and fails a block without one.
     - ``make unit T=tdec`` (all-zero block); ``make top T=muted`` (CRC_FAIL with ALL_ZERO)
   * - S5
     - A lost subframe marker makes a counting ingress give every later job the wrong subframe.
     - serious
     - The subframe number travels on ``tuser`` with each marker and is loaded from it.
     - ``make unit T=ingress`` (lost marker); ``make top T=lost_marker`` (later subframes decode OK)
   * - S6
     - An abort of 64 waiting jobs writes 64 completions in series at 120 cycles each, so the last ones miss the 4,000-cycle bound.
     - serious
     - Up to four completion writes outstanding, each to its own entry, retried individually; the producer index advances over consecutive OKAY entries.
     - ``make unit T=ctl`` (64 waiting jobs aborted, last completion 2,040 cycles after the abort with a 120-cycle memory)
   * - D1
     - K = 6,144 with ascending window reads: window ``w + 1`` is complete only at ``(w + 2)W - 1``, so training ends at ``(w + 3)W`` and a half-iteration takes ``M + 3W + p``, 6,144 cycles per block against 6,134.
     - serious
     - Every window is read top-down so that training runs on the live read, with the interleaved addresses inside a window on a descending QPP recursion seeded one window ahead.
     - ``make unit T=tdec`` (K = 6,144, six iterations, early stop off, back to back, with the project table and ``(f1, f2) = (263, 480)`` and ``(385, 384)``; fails above 6,134 cycles per block)
   * - D2
     - K = 6,144, ``f1 = 263``, ``f2 = 480``: the interleaved half-iteration's 16th read needs an offset that the natural half-iteration writes in its last window. If the stall holds the units in flight, that write never comes and every block times out.
     - serious
     - Only the next half-iteration's reader stalls; the forward, training and backward units have their own sequencers and always finish.
     - ``make unit T=tdec`` (that table and ten random legal tables with no timeout, decisions compared with the fixed-point model)
   * - D3
     - At P = 16 fifteen forward engine boundaries start from the handed-off metric alone; the fixed-point model loses 49 of 300 blocks against a limit of 45.
     - serious
     - A forward acquisition prologue over the left neighbour's last W steps and a segment-end metric trained over the right neighbour's first window; the model then loses 40.
     - ``make bler-rtl`` (sixteen engines, 300 blocks at the float model's 10 % point, at most 45 errors, every block compared with the fixed-point model)
   * - D4
     - K = 6,144, ``f1 = 385``, ``f2 = 384``: with two decision buffers the CRC verdict of half-iteration ``h`` arrives after ``h + 2`` has started overwriting its buffer, so a passing block is read out mixed.
     - serious
     - Three decision buffers in rotation; a pass cancels the half-iteration in flight and the output is read from the buffer that passed.
     - ``make unit T=tdec`` (that table with early stop, and a block that passes after its first half-iteration, decisions compared with the model)
   * - D5
     - A block costs about ``12*(M + 2W + 32)`` cycles, so K = 736 costs 1,704 and a full band of one-RB 64QAM jobs needs 171 % of the decoder without early stop.
     - minor
     - None in the design: the specification states cycles per block against K, and the rated full load is full-band allocations.
     - ``make unit T=tdec`` (cycles-per-block table, copied into the specification's decoder capacity table)

   * - C1
     - A code block whose decisions are all zero passes the CB and TB CRC, because every CRC register started at zero, so a transmission that decodes to zeros completes OK.
     - serious
     - Start value registers ``CRC_INIT_A`` and ``CRC_INIT_B`` (reset all ones) used by every CRC engine. The decoder's check of a single code block starts from the value that reaches the start value after the leading fillers.
     - ``make unit T=crc`` (all-zero jobs), ``make unit T=crc_engine``, ``make top T=crc_zero_word`` (all-zero codeword with loaded start values completes CRC_FAIL at the iteration cap)
   * - C2
     - M grows between jobs (M = 1 then 100): every stage of mh_idft waits for a whole symbol, so the latency difference of about 7 x 12 x (M1 - M0) cycles leaves up to 8,316 idle output cycles, above the 300 setup cycles of the front end's budget.
     - serious
     - Stage buffers are rings read at a fixed delay of 1,200 cycles after a symbol's first element, so every symbol has about the latency of the largest one and a change of M costs no idle output.
     - ``make unit T=idft`` (size-step phase, M = 1 to 100 and back among 16 jobs, fails above 300 idle cycles; 0 measured)
   * - C3
     - A killed job's symbols stay in mh_idft after its completion. If kills of the reused slot advanced its epoch back to a queued symbol's value, that symbol would leave as data of the job now in the slot.
     - serious as reported
     - None needed: a kill advances the epoch only when a live symbol of the slot was queued since the last advance, so at most 1,028 advances pass while one symbol waits, against 2,048 epoch values. An assertion checks that no advance lands on a queued epoch.
     - ``make unit T=idft`` (a killed job held behind a 12,000-cycle output stall, seven killed jobs in its slot, then a live job); no kept run shows that a copy with a narrower epoch fails
   * - C4
     - The 16-entry write queues of the mh_idft buffers fill at full rate, because every symbol's end marker takes a free bank cycle and a read held by a stall blocks its bank.
     - minor
     - The last word of a symbol carries the end flag and a held read leaves its bank free; the backlog is bounded at 12 by the bank balance of the address orders, the queues hold 13 and an assertion checks the bound.
     - ``make unit T=idft`` (every M back to back at full rate, peak per M checked against the bound)
   * - C5
     - The interface's coding table said that the TB CRC starts from zero, and a write of a polynomial or start value during a CRC had no stated outcome.
     - minor
     - The table names the start value registers, and the specification states the 32-cycle latency of such a write, the undefined result of a CRC in flight and the outcome of a polynomial without its ``D^0`` term.
     - ``make unit T=crc_engine`` (a CRC started 32 cycles after the last register write, row C19), ``make top T=crc_zero_word`` and ``make unit T=crc`` (start values). No test runs a polynomial without its ``D^0`` term, and the undefined result of a CRC in flight is not tested.
   * - C6
     - mh_rrec withdrew a block from its drain on its own staging parity error before the kill arrived, and mh_harq compensated with a header filter. A kill arriving with a block's first beat left mh_harq waiting for beats that never came.
     - serious
     - The drain holds its beat until the job's kill, mh_harq takes beats without a filter and ignores a block killed on arrival, and every internal handshake of ``mh_bdm`` carries a hold assertion.
     - ``make unit T=rrec`` (drain parity error with ready low and high, on the last beat, with a kill of the next job in the same cycle), ``make top T=parity_staging``
   * - C7
     - A drain parity error in the same cycle as an accumulator parity error of another job was dropped, so the held drain waited for a kill that never came and the receive chain stopped.
     - serious
     - The second event is reported one cycle later from a one-entry register; an assertion checks that a held drain sees its kill within ``N_JOB_SLOTS + 8`` cycles.
     - ``make unit T=rrec`` (a job poisoned in its accumulation and one in its drain, the drain released over nine consecutive cycles so that one run brings both reports to the same cycle; both slots are reported once and released), assertion ``a_held_drain_killed`` in every test; the top level cannot time it, because each ``PARITY_INJECT`` arm poisons whichever staging write comes next and neither those writes nor the drain are seen at the ports
   * - C8
     - A HARQ fetch error restarted the combine pass and withdrew the beat on offer to mh_tdec without a kill.
     - minor
     - The rerun waits until the decoder has taken the beat on offer.
     - hold assertion on the decoder input in ``mh_bdm``, ``make top T=fetch_error``
   * - C9
     - A RETX-mode job whose only code block failed its HARQ read, or that was killed before its decode, reported RETX although nothing was combined.
     - minor
     - mh_harq reports per slot whether a block was combined with stored data, and RETX follows it.
     - ``make top T=fetch_error``, ``make top T=late_waiting``, ``make unit T=harq``, ``make unit T=ctl``; ``make top T=abort_retx_partial`` checks RETX clear on a job aborted during the combine pass of its first block; ``make top T=abort_retx_combined`` checks RETX set on a job aborted after a whole code block was combined and its recovery within the 4,000-cycle bound (row C15)
   * - C10
     - The decoder input memory holds 16 x 96 words of four steps, 6,144 steps, so the four tail steps of K = 6,144 (twelve soft values that drive the last engine's segment end) have no stated place or parity.
     - minor
     - The architecture (Turbo decoder) states it. The last beat of a block carries the four tail steps, which are kept per input buffer in a flip-flop register read by the block's setup, not in the memory, and have no parity, so no parity injection reaches them.
     - none for the statement itself; the tail register serves every block of ``make unit T=tdec``, whose decisions are compared with the fixed-point model
   * - C11
     - With the legal table ``f1 = 385``, ``f2 = 384`` the bound ``M + 2W + 32`` per half-iteration holds only if the forward prologue window is read top-down, chasing the backward writes; ascending reads cost ``M + 3W + p``, 6,144 cycles per block.
     - minor
     - The prologue window is read top-down from offset ``M - 1``, as every window is. The architecture's decoder section states that each window is read top-down and that a half-iteration first reads the last window for the prologue. The measured cycles with that table meet the bound.
     - ``make unit T=tdec`` (5,583 cycles per block with that table, limit 6,134)
   * - C12
     - Random traffic, seed 14: a job of 1,665 bytes in three code blocks completes OK with every CRC passing, but its last two output beats differ from the model. mh_crc packs two TB bytes a cycle and writes one beat a cycle; when the first byte fills a beat and the second is the last TB byte, two beats complete together and the first is lost.
     - serious
     - The second beat completed in the same cycle waits in a one-beat tail register and is written in the next cycle; assertions check that the tail never meets another write.
     - ``make unit T=crc`` (two jobs of that geometry, one with its last burst split at a page end); ``make top T=random_14`` runs the seed by hand, outside ``make test`` and ``make seeds``
   * - C13
     - Random traffic, seed 48: a job completes 5,451 cycles after its carrier abort, above the 4,000-cycle bound, in a run where the completion ring halted once after repeated completion write errors.
     - serious
     - A job killed while it is offered to mh_chest and mh_rrec is withdrawn from the offer in the cycle its kill goes out, as an encode offer is. The slot is locked only while its record is read and in a cycle in which a unit takes it, so a unit still sees a kill at least two cycles after taking the job. The ring halt came about 309,000 cycles before the abort and played no part: mh_rrec takes a job only after it has accumulated its current one, and the kill of the offered job waited 5,436 cycles for that hand-over.
     - ``make top T=random_48`` (in ``make seeds``, outside ``make test``), assertion ``a_withdraw_with_kill`` in every test, ``make -C dv/formal ctl_bound`` (kill stage bound proved with the withdrawal), ``make unit T=ctl`` (an offer withdrawn on either side, and a kill swept across the cycle in which a held offer is taken)
   * - C14
     - Random traffic, seed 50: a job expected to end LATE by its deadline completes ABORTED by a carrier abort, 6,464 cycles after its post.
     - minor
     - Not a design fault. The job's deadline lay 20,000 cycles after its post, and the abort of its carrier came about 6,100 cycles after the post, so the job was in its slot with its deadline not yet passed and the abort ended it as ABORTED. The 6,464 cycles were counted from the post. The generator plans no job that waits for its deadline on the aborted carrier when it is posted in the two subframes up to the abort, because the post of a descriptor can wait behind earlier ones, as for encode and busy jobs.
     - ``make top T=random_50`` (in ``make seeds``, outside ``make test``)
   * - C15
     - A RETX job aborted just after its first code block had been combined and written back completes ABORTED with RETX set, but 11,392 cycles after the abort, above the 4,000-cycle bound and about as late as without the abort.
     - serious
     - The kill reached mh_tdec in the cycle in which it started the killed job's next block, and the block was started and decoded to the end. A kill in the start cycle releases the block's buffer, as an earlier kill does, and in the setup state the kill is compared with the header in the block's buffer, because the decoder loads its own header copy only at the end of that state. mh_crc's own part is row C17.
     - ``make top T=abort_retx_combined`` (recovery 698 cycles), assertion ``a_kill_stops_block`` in ``mh_tdec``, ``make unit T=tdec``
   * - C16
     - A build of four engines decoding K = 6,144 has 48 windows per segment, but the window index of the sequencer, the QPP seed store and the boundary memory was five bits wide, so window 32 aliased window 0 in those stores and the offset flags of the half-iteration never completed (assertion ``a_all_offsets_written`` at cycle 19,433). Below 16 engines the one-read-one-write view also refused the systematic copy and the extrinsic memory (768 to 3,072 words).
     - serious
     - The window index is eight bits, enough for the 192 windows of one engine. The view stacks register files as deep as the array needs behind a row multiplexer.
     - ``make unit T=tdec4`` (four engines, every block against the fixed-point model at four engines), ``syn/ram/check/run.sh`` (768, 3,072 and 576 words)
   * - C17
     - A job is killed before its decoded beats reach mh_crc, and its block arrives after the kill with no other job behind it. mh_crc compared the kill only with what it held in the kill cycle, so it took the late block as the start of a new job. A whole job that arrived after its kill was written out and reported, and a later block of a killed job held the slot busy until the next job's beats arrived, so on an idle block the killed job never completed. In a second case a kill in the middle of a job's input, whose remaining beats never came, left a drop mark on the slot, and the next job admitted into that slot was dropped whole when no beat of another slot reached mh_crc first.
     - serious
     - mh_ctl exports its killed state per slot (``o_killed``), set in the cycle of the kill and cleared when a new job is admitted into the slot. mh_crc drops every input beat, staged beat, queued burst and result of a slot whose bit is set, as well as of the slot that the kill names in that cycle, and keeps no drop mark. A kill that meets the next job's first beat in the last cycle of a job clears only the killed job's state.
     - assertions ``a_killed_beat_dropped``, ``a_killed_not_staged``, ``a_killed_job_closed``, ``a_killed_no_burst``, ``a_killed_no_result`` and ``a_killed_stays_free`` in ``mh_crc`` in every test that contains it, ``make top T=abort_retx_combined``, ``make unit T=crc`` (kills before the first beat, in the middle of a block, with the last beat and after it, with every beat of the killed job still sent and then idle input or the next job)
   * - C18
     - ``PARITY_INJECT`` armed for the staging memory while it is idle shows bit 8 set for one cycle only, although no staging write has taken the flipped parity yet. The done signal of memory 0 was the arm pulse to mh_rrec, which still held the injection until its next staging write. Memories 1 and 2 already cleared on the injected write.
     - minor
     - mh_rrec reports the staging write that stores the flipped parity, and bit 8 clears on that report, as for the decoder memories.
     - ``make top T=parity_staging`` (bit 8 read set just after the arm and clear after the poisoned job completes), ``make unit T=rrec`` (one reported write per arm)
   * - C19
     - Two writes to the CRC polynomial or start value registers whose register updates are 2 or 3 cycles apart: the second value reaches the CRC engines 34 or 33 cycles after its register update, above the 32 cycles of the specification. ``mh_crc_matrix`` finished its 16-step pass on the first value before it started the pass for the second.
     - serious
     - A change during the pass starts it again, so every value is in use 18 cycles after the last register update. The specification counts the 32 cycles from the cycle in which the last write's ``BVALID`` is first asserted, which is the cycle of the register update. Assertion ``a_settle_bound`` checks the 18 cycles.
     - ``make unit T=crc_engine`` (53 write bursts with gaps of 1 to 24 cycles, a CRC started 32 cycles after the last write without a wait on the valid flag, against a serial CRC)
   * - C20
     - Assertion ``a_kill_bound`` in ``mh_ctl`` held a kill request to N + 4 own cycles at every size, while the specification allows up to 80 at 64 slots (Completion bound, Order of service at 64 slots), so legal traffic in which later jobs are admitted into lower slots would fire it.
     - minor
     - Above two slots the assertion checks the specification's bound, with the hold-off cycles of the job's own hand-over counted as H. At two slots it keeps N + 4, which the kill-stage proof uses unchanged.
     - ``make -C dv/formal ctl_bound`` (kill stage, two slots), ``make unit T=ctl`` (64 waiting jobs aborted at once while jobs with a stale subframe refill the freed low slots: slot 63 waits 70 cycles with six refill kills ahead). Waits of 71 to 80 cycles are argued, not exercised, because the first refill is admitted 16 cycles after the request and admissions come 9 cycles apart.
   * - C21
     - Whole-design timing before placement: the worst path of the design (+131 ps) and of mh_idft (+83 ps) ran from the ``i_eq`` input through the stage-0 room check into the slot epoch and live registers, 37 cells deep, with no margin left for wire delay.
     - serious
     - mh_idft takes its input into a two-entry register with a registered ready, so the room check starts from flip-flops. A kill drops the held elements of its slot, held elements count as busy, and the input latency grows by one cycle. The area was cut at the same time (per-group stage state, butterfly products by shifts where a stage's coefficients allow, no twiddle unit in the last stage, octant sine tables, arrival times as a one-bit delay line).
     - ``make synth UNIT=mh_idft`` (+521 ps, 338,065 cells), ``make synth-whole`` (+1,249 ps into mh_idft, on RTL whose other units have since changed), ``make unit T=idft`` (including symbols cut short by kills), ``make top T=qpsk_small``, ``make top T=qam256_m75``, ``make top T=qpsk_full_band``
   * - C22
     - An encode job whose completion write is answered with an error and repeated is written with RETRIED set, while the specification gave every ``FLAGS`` bit of an encode completion as 0, so a host that checks the field against the specification sees a fault.
     - minor
     - The specification gives RETRIED as the only flag of an encode completion, as of a rejected descriptor. The completion writer sets RETRIED for every kind of completion.
     - ``make top T=random_enc_1`` (descriptor 14, an encode job, completes OK with RETRIED after an error response to its completion write); the testbench compares RETRIED with the error responses to the completion's own ring entry for every completion in every ``make top`` case
   * - C23
     - ``PARITY_INJECT`` written with bit 8 in the cycle in which an injected write clears it: the write wins, bit 8 reads 1, but no injection is handed over, because a new one starts only when bit 8 rises. A test that waits for bit 8 to clear then waits for ever. A write of bit 8 to 0, or of another memory, after arming neither cancels nor moves the injection that the memory already holds.
     - minor
     - Every write of the register withdraws the injection in all three memories in its own cycle and then arms the memory that it names, so a write of bit 8 to 0 cancels, a write that names another memory moves the injection, and bit 8 reads 1 exactly while a memory holds one. A store in the cycle of the write keeps its flipped parity, and the write applies after it. The specification (Concurrent requests) states the rule.
     - ``make unit T=regs`` (arm, store, cancel, moves to another memory and to memory 3, re-arm, and writes in the exact cycle of a store that move, cancel and re-arm, all against stand-in memories with bit 8 compared in every cycle), ``make top T=parity_cancel`` (bit 8 written back to 0 in each memory and a move to memory 3, then four jobs pass), ``make top T=parity_move`` (moves between memories, a repeated arm that poisons one job, and byte-strobed writes that cancel or move, with the poisoning memory checked for each job), assertions ``a_parity_stored_held``, ``a_parity_one_held`` and ``a_parity_arm_held`` of ``mh_bdm``, which every top-level case runs, and cover points ``c_parity_cancel``, ``c_parity_move``, ``c_parity_rearm`` and ``c_parity_write_with_store``. No top-level case writes the register in the cycle of a store, so that cycle has run against the stand-in memories of the mh_regs unit test only, not against the memories of mh_rrec and mh_tdec.
   * - C24
     - A descriptor that breaks an ILLEGAL rule on a process owned by another job, a carrier abort written while a descriptor of that carrier is being admitted, and a register read taken in the same cycle as a write of that register had no stated outcome. The RTL checks every rule but the stored ``TB_SIZE`` before the process is looked up, and the abort kills only the jobs that hold a slot in the cycle after the write's ``BVALID`` is first asserted.
     - minor
     - The specification (Descriptor, Concurrent requests) states the outcomes: ILLEGAL before PROCESS_BUSY, PROCESS_BUSY before the stored ``TB_SIZE`` rule, a descriptor admitted in that cycle or later is not aborted, and a read taken with or before a write returns the old value.
     - ``make top T=illegal_owned`` (each rule checked before the lookup broken on an owned process, and a legal descriptor with another ``TB_SIZE`` on a VALID owned process), ``make top T=abort_admission`` (a descriptor read before the abort write and returned after the cycle after its ``BVALID`` runs OK, a job in its slot before the write ends ABORTED) and ``make top T=reg_same_cycle`` (ten registers, reads taken before, with and after a write); the cycle of the abort is seen at the ports only from the descriptor read, so the case shows its two sides and not the cycle itself
   * - C25
     - While the decoder loads a block's setup (one cycle), its busy output showed the slot of the previous block instead of the new one, so a slot that had been killed and freed could read busy for one more cycle. Only the finish of a killed job is delayed, and the new block's slot is shown busy by the input buffer that holds it.
     - minor
     - The busy bit is taken from the block's slot that the kill check also uses.
     - none: no test observes the cycle of the setup load. ``make unit T=tdec``, ``make unit T=tdec_seq`` and ``make top T=abort_writeback`` exercise kills around it without checking the busy output in that cycle
   * - C26
     - A decode job of two or more code blocks of K = 6,144 whose first output write of code block 0 is answered with an error. mh_crc holds the error until the write response of the job's last burst and reports the result only then, so the later code blocks are still decoded and written, and the completion comes roughly one block decode (5,703 cycles at six iterations) after the error. The requirements allow 4,000 cycles after an injected bus error, and the specification (Decoded output) ends the job once every write it has already issued has been answered.
     - serious
     - At the first error response of a decode job, ``mh_crc`` raises a kill request with reason OUTPUT_ERROR, a registered kill source of ``mh_ctl`` that ranks after the decoder's report and before LATE. From the cycle of the response it issues no burst of the slot, discards the job's later beats, holds the slot busy until the kill and reports no result, so every decode OUTPUT_ERROR ends as a kill once the writes issued before the error are answered. The result carries no output error field. The specification (Kill path, Decoded output) and the architecture (Control) state this.
     - ``make unit T=crc`` (two code blocks of K = 6,144 with an error on the first burst: one of three bursts written, no burst offered after the response, one request in the next cycle, no result; also C = 3 with an error on the third burst, a one-burst job, and an error response in the cycle in which the job's last burst could be issued); ``make unit T=ctl`` (output error kills, alone, with other sources in one cycle and around a result); ``make top T=output_error`` has one code block
   * - C27
     - A 16QAM decode job of two code blocks of K = 6,144 (TB 12,216 bits, M = 45, early stop off), alone in the block, whose first output burst is answered with SLVERR, then a retransmission to its process posted after its completion, which is admitted into the same slot. The OUTPUT_ERROR completion is written 792 cycles after the error, but the retransmission writes only its last 25 beats, as two bursts at the killed job's ``OUT_ADDR`` + 0x2E0 and + 0x4E0, never writes its own output buffer and completes OK. The same happens with 300 cycles of memory latency and with 30 % backpressure on the memory (run by hand with ``PLUSARGS``), and with a new job on another process in place of the retransmission (a copy of the case with its descriptor changed, run by hand), so the slot carries the fault, not the process.
     - serious
     - The kill reached the decoder while ``mh_harq`` was loading code block 1 of the failed job into ``mh_tdec_input``, and a drop mark of the decoder input then discarded code block 0 of the next job in the slot. ``mh_crc`` took that job's code block 1 as a continuation of the killed job and packed it with the killed job's address, beat count and TB CRC, which passed because the retransmission carries the same transport block. ``mh_crc`` continues a job only with beats of the job open in the same slot and drops a beat that opens no job, and assertions at the end of ``mh_crc`` check that every packed beat and every issued burst lies inside the output of its own job. The decoder input keeps no drop mark. It discards the beats of a slot while ``mh_ctl`` shows the slot killed (``o_killed``), a state that lasts from the kill until a new job is admitted into the slot, so neither a late beat of the killed block is stored nor a beat of the next job dropped, whenever ``mh_harq`` withdraws its block. Assertions at the end of ``mh_tdec_input`` check that the killed state rises only with a kill of the slot and holds while the decoder shows the slot busy.
     - ``make unit T=tdec`` and ``T=tdec4``, blocks ``kill_load_slot`` and ``new_job_slot`` (a block cut short by its kill with no later beat of any slot, then the first block of a new job in the same slot, which the test requires against the model and ends on its cycle watchdog if the block is discarded) and ``kill_tail`` and ``after_kill_tail`` (the rest of a killed block offered after the kill, then a new job in that slot); ``make unit T=crc`` (a job whose code block 0 never arrives, in the slot of a job of two code blocks of K = 6,144 failed on its first burst, killed after its last beat, then a whole job in that slot, checked for bursts into the failed job's output); ``make top T=output_error_first``, ``T=output_error_carriers``, ``T=late_decoding``, ``T=abort_retx_combined``, ``T=abort_retx_partial``, ``T=abort_after_block``, ``T=parity_decoder_input``, ``T=dec_watchdog`` and ``T=abort_writeback``, and ``random_1`` and ``random_2`` of ``make seeds``
   * - C28
     - A retransmission whose HARQ read of the first burst of a code block is answered with SLVERR while later reads of that block still wait for AR ready, the memory holding ready low in 90 % of cycles: the HARQ read engine does not hold a read request that the interconnect has not yet taken, and the assertions ``a_ar_hold`` of ``mh_harq_fetch`` and of bus requester 1 in ``mh_bdm`` fire. Blocks of 15 or more bursts (``K`` 3,136 and 6,144, and code block 1 of a two-block job) were seen to fail. The proof of mh_bus assumes that every requester holds its request. No fault was seen at the master port, and with the run continued past the assertions the completions and output match the model.
     - serious
     - ``mh_harq_fetch`` keeps a read request that was offered and not taken in the previous cycle offered across an abort, with its address and length unchanged, until the interconnect takes it. Its beats are then discarded with the other reads of the abandoned pass, and the engine stays busy until they have returned, so ``mh_harq_comb`` starts no new fetch and the request address is not overwritten while it waits. ``a_ar_hold`` has no exemption for the cycle after an abort. A fetch that is not aborted issues its requests in the same cycles as without the added term, which only repeats a request that is already offered.
     - ``make unit T=harq`` (SLVERR on the first burst of a K = 6,144 retransmission while AR ready is held low, then a retransmission of another process: the testbench requires the waiting request to stay offered until ready returns, its data to be discarded and the next fetch to wait for it, and ``a_ar_hold`` runs throughout); ``make top T=fetch_error_stalled``, ``T=random_wide_5``, ``T=fetch_error``, ``T=fetch_error_slow``, ``T=retx_after_fetch_flush``, ``T=harq_write_error``, ``T=abort_writeback``, ``T=abort_retx_combined`` and ``T=qpsk_retx``, and ``random_wide_16`` and ``random_1`` of ``make seeds``
   * - C29
     - An encode job killed 100 or 200 cycles after it is taken, while the TB beats of the job taken before it (two code blocks of K = 6,144) wait in the reader's beat buffer for the fill stage. The killed job's read bursts are answered soon after the kill or were answered before it, but the reader shows its slot busy until its beats reach the head of the buffer and are discarded, which follows the encoding of the job ahead. The slot is released 2,509 to 6,890 cycles after the kill, while the specification (Kill path) lets a unit wait only for the bus requests that it has already issued and the completion of a killed job is due within 4,000 cycles.
     - serious
     - Each burst record of ``mh_enc_reader`` carries a drop mark, set while its slot is dropped and kept until the record is reused, and an arrival mark, set by its last beat. A record with both marks does not hold its slot busy, and the drop mark discards its beats at the head of the buffer, also after the slot has been given to a new job. An assertion at the end of ``mh_enc_reader`` checks that no job is started in a slot that still has a record without a drop mark. An INPUT_ERROR or OUTPUT_ERROR completion likewise does not wait for the job's beats to be discarded.
     - ``make unit T=enc``, jobs killed 40, 100 and 200 cycles after they are taken behind a job of two code blocks of K = 6,144 (before the killed job's read is issued, while it is under way, and after it has been answered), each required to free its slot within 400 cycles of the kill (18 and 1 cycles for the kills at 100 and 200 cycles). The netlist build of ``make gls`` leaves out ``MH_TB_INTERNAL``; the same testbench built that way on the RTL by hand passes, with its queue cases killed 100 cycles after the take. ``make gls UNIT=mh_enc`` passes on the netlist of the current RTL. ``make top T=random_enc_1``, ``T=encode_errors`` and ``T=encode_roundtrip``
   * - C30
     - Jobs of three symbols at full rate sent into an empty ``mh_idft`` (also right after a reset in traffic), M = 1 then M = 100 and M = 2 then M = 100. An M = 100 symbol has 1,200 elements, as many as the read delay, so each buffer reads it only once its last element is in the banks, 1,201 cycles or more after its first, and the lag builds up along the job and the seven buffers. The output shows gaps of 8 and 6 cycles inside the M = 100 job and 16 and 8 idle cycles at the steps from M = 1 and M = 2, where the architecture stated that symbols leave with the spacing they arrived with. The input never stalls.
     - minor
     - None in the RTL. The gaps stay within the 300-cycle allowance of a job boundary that the specification sets, and behind a backlog (the size-step case) every boundary measures 0. A read delay longer than the longest symbol would need more room in each ring. The architecture (Front end) states the behaviour. The same review found the input register, the epochs and the delay line sound: no arrival from before a reset is taken as live, because the delay line and its warm count both have 1,200 stages and no stage writes in the first cycle after reset; an epoch cannot alias, because each advance needs a live symbol queued after the previous one and the buffers hold about 910 symbols against 2,048 epoch values.
     - ``make unit T=idft_empty`` (fails, listed in ``dv/known_failures.txt``: the gaps against the testbench's bound of 4 cycles inside a job); ``make unit T=idft`` (the same phases against the 300-cycle allowance, a one-cycle reset in traffic with arrivals in every delay line, the read delay of every symbol in each of the seven buffers at least 1,200 cycles, 911 epoch advances while a killed symbol waits, a kill in the cycle an arrival falls due)
   * - C31
     - A ``PARITY_INJECT`` write that withdraws and re-arms the extrinsic memory of ``mh_tdec`` one cycle before the injected store, or in the cycle of that store, with the next extrinsic write one cycle after the store. The interface specification (Concurrent requests) has the re-arm apply to the next write after the register write, so the store one cycle later is flipped in the first case and the store and the write after it in the second. The extrinsic word takes the injection one cycle before it is stored, and the take ignored an arm in its own cycle, so the flipped parity landed one write late: at the write after the store in the first case, and two writes after it in the second. The job is poisoned either way. The staging and decoder input memories, which store in the cycle of the take, followed the rule.
     - minor
     - The take of ``mh_tdec_core`` applies an arm of its own cycle to the word it takes, as a memory that stores in that cycle would, and clears the held injection, while a withdrawal alone in the take cycle still leaves the word clean.
     - ``make unit T=tdec`` and ``T=tdec4``, blocks 99 to 104 (withdrawal two and one cycles before the injected extrinsic store, in its cycle and one after it, re-arm one cycle before it and in its cycle), and the same timings for the decoder input memory; ``make unit T=rrec`` for the staging memory; ``make unit T=regs``
   * - C32
     - A decode job of process 33 (QPSK, M = 6, TB 800) completes OK in slot 0, its RV 2 retransmission completes OK with RETX in slot 0, and then an encode job (QPSK, M = 4, TB 400) is admitted into slot 0. ``mh_harq`` cleared the kill, fetch error, write-back error and combined flags of a slot only on a granted process acquire, which an encode job never makes, so the encode job inherited the combined flag and ``a_combined_retx`` of ``mh_ctl_finish`` stopped the simulation when it completed. With assertions off its completion was right only because the builder forces the flags of an encode job to 0.
     - serious
     - ``mh_ctl`` gives the units its admission event and slot (``o_admit_valid``, ``o_admit_slot``), registered, for every job that takes a slot, and ``mh_harq`` clears the slot's flags on it (``a_admit_clean``). The other units that keep state per job slot were checked and clear it at admission or at the job's own intake.
     - ``make unit T=harq`` (flagged slots taken without an acquire must read clean); ``make unit T=ctl`` (one admission event per admitted job, an encode job in the slot of a combined retransmission); ``make top T=encode_after_retx`` and ``T=encode_after_errors`` (an encode job after a combined retransmission and after each other ending of a decode job in its slot)
   * - C33
     - ``QPP[138]`` (K = 3,008) written with its f1 and f2 + 3,008, which gives the same permutation. The encoder's interleaver recursion and the decoder's g(0) and step subtracted K at most once, so ``a_qpp_range`` of ``mh_enc_turbo`` and ``a_quotient_fits`` of ``mh_tdec_setup`` fired; with assertions off 721 of 1,152 encoded bytes were wrong and the decoder addressed words outside the block.
     - serious
     - Both setups reduce f1 and f2 modulo K over their whole 13-bit range before the recursions and the lane seeds, by restoring subtraction of ``K << s`` for s = 7 down to 0, one step a cycle (``qpp_reduce_step`` of ``mh_pkg``). The decoder setup still overlaps the previous block. An encoder block took eight cycles more, until C36.
     - ``make unit T=tdec``, ``T=tdec4`` and ``T=enc`` (entries raised by one or more multiples of K up to the 13-bit field, K = 40 to 6,144, against the reference model); ``make top T=qpp_unreduced_enc``, ``T=qpp_unreduced_dec`` and ``T=qpp_unreduced_reduced``
   * - C34
     - 24 decode jobs of one resource block (QPSK, TB 40, RB 0 to 23, one process each) posted before their subframe. ``mh_rrec`` held one current and one pending job and took the next only when the current job's last code block was accumulated, while every symbol spends about 8,400 cycles in ``mh_idft``, so at most three jobs were between dispatch and ``mh_rrec`` and the jobs left the front end three at a time, 61,548 cycles from the first job's first output write to the last job's, against 23 x 468 = 10,764 by the front-end budget (architecture, Budgets). 34 small jobs on one subframe then ended LATE.
     - serious
     - ``mh_rrec`` keeps a job queue of one entry per job slot, so it takes every offered job at once. A kill removes its job wherever it stands, and the slots of queued jobs count as busy.
     - ``make unit T=rrec`` (61 small jobs offered while the first one's soft values are held for 8,400 cycles, each taken within 4 cycles, kills at the head, in the middle, at the tail, of the current job and at a pop, and a slot re-admitted after its kill); ``make top T=small_jobs_rate`` (each job's first output write within the budget of the jobs before it) and ``T=small_jobs_late``; ``make -C dv/formal rrec_order`` (queue task at four slots)
   * - C35
     - ``constraints.sdc`` gave every input and output 30% of the cycle, so the driving side of a boundary was allowed 70% before its output and the receiving side 70% after its input, and a register-to-register path across two parts laid out separately (the sub-modules of mh_tdec and mh_chest, the stages of mh_idft, and every pair of units) could take 140% of the cycle and pass both layouts, for example ``o_rd`` of ``mh_tdec_seq`` into the extrinsic read enable of ``mh_tdec_core``.
     - serious
     - Per-bit port budgets from the linked design (``make port-budgets``), with mh_tdec, mh_chest and mh_idft linked with their laid-out sub-modules kept and each stage of mh_idft with budgets of its own, which add up to the cycle at every boundary (synthesis notes, Constraints). A bit that carries no timed path in the linked design (a constant, a net that drives nothing, or the reset alone) is a false path in the part, and a port that the table does not list gets half the cycle on each side.
     - ``make synth UNIT=<unit>`` of every unit and of mh_chest_est, mh_chest_stream and mh_chest_store with the new budgets, and ``make pnr`` with ``pnr-report`` of the parts that the synthesis notes list (Layout). ``make synth`` of the reduced mh_rrec, mh_chest_store, mh_ingress and mh_idft and of the stages of mh_idft with them. The sub-modules of mh_tdec and the reduced builds of mh_fft, mh_ctl and mh_demap have not been timed with them before placement.
   * - C36
     - Two encode jobs back to back, each 64QAM over 100 resource blocks with ``TB_SIZE`` 48,936, so eight K = 6,144 blocks of 10,800 selected bits. From done to done a block took 3,093 cycles against the encoder budget of 3,085 (architecture, Budgets), because the entry reduction of C33 ran in eight cycles between the lookup and the setup of every block and no other work of the block ran in them.
     - minor
     - ``mh_enc_turbo`` looks up and reduces the entry of the next block to start while the current block runs, and takes the head straight into its setup when that entry is ready. A prepared entry is dropped when its buffer empties or its slot is killed, because a block pushed behind a dropped one lands in the same buffer. A block costs ``K/2 + 11`` cycles, 3,083 at K = 6,144. The reduced layout of mh_enc on this RTL missed setup at WC on ``i_qpp``, until C37.
     - ``make unit T=enc`` (the period from done to done of back-to-back K = 6,144 jobs at 10,800 and 28,800 selected bits, at most 3,085, through the ports; the block waiting behind the running one killed at fixed delays and replaced by a block of another K, on the normal and the raised table, and chains of blocks of different K; a small block killed once it has waited 1, 2, 4, 6 and 9 cycles in the encoder queue, while its entry is looked up and reduced, with a block of another K taking the freed buffer); ``a_prep_reduced``, ``a_take_prepared`` and ``a_lookup_index`` of ``mh_enc_turbo`` throughout
   * - C37
     - The reduced layout of mh_enc on the RTL of C36 missed setup at WC by 13.6 ps, on the path from ``i_qpp`` into the prepared entry (``prep_f2_r``), which the preparation loaded from the port and from its reduction step. The port budgets leave about 350 ps of the cycle after ``i_qpp``. Two paths from the turbo encoder's row ring into the data input of a selection macro also ended 23.1 ps short of hold at BC, and with a hold margin of 50 ps and a setup margin of 20 ps the hold buffers on ``i_qpp`` took setup to -81.9 ps.
     - serious
     - ``mh_enc_turbo`` registers the entry at the port (``qpp_q_r``) and takes it in the third lookup cycle, so the paths from ``i_qpp`` end at a flip-flop with no logic before it. The index is held over the two cycles before the capture, so the table may still have one register stage. The lookup runs while the current block runs, so a block still costs ``K/2 + 11`` cycles. The reduced mh_enc is laid out with a hold margin of 50 ps (synthesis notes, Flow settings).
     - ``make pnr UNIT=mh_enc`` (met, +75.6 ps setup at WC and +37.6 ps hold at BC, the paths from ``i_qpp`` at +108.3 and +68.5 ps on its final database); ``make unit T=enc`` (the period at most 3,085 through the ports, 3,083) and ``make gls UNIT=mh_enc``; ``a_lookup_index`` of ``mh_enc_turbo`` and mutant row 173, a copy with the two-cycle lookup, which the unit test catches
