Mohair-BDM architecture
=======================

Mohair-BDM is a chain of streaming units on one 399.36 MHz clock with one
synchronous active-low reset. The four carriers arrive at 30.72 Msps on that
clock, one sample every 13 cycles on average, so the block has no clock-domain
crossing. Units pass work over valid/ready handshakes, and every transfer
behind the RE store carries the job slot it belongs to.

::

   carrier 0..3 -> mh_ingress -> mh_fft -> mh_chest (RE store) -> mh_eq -> mh_idft -> mh_demap
                                                                                       |
                      memory (output) <- mh_crc <- mh_tdec <- mh_harq <- mh_rrec <------+
                                                              |    ^
                                                              v    |  memory (HARQ buffers)
   AXI4-Lite -> mh_regs (registers, tables, time, interrupt)
   AXI4 master <- mh_bus <- mh_ctl (rings, jobs), mh_harq, mh_crc, encoder port

Two memories decouple the chain. The RE store holds two subframes of
frequency-domain samples per carrier, and the decoder input memory holds two
code blocks. Ingress and FFT run at the pace of the carriers. Everything from
the RE store to the output writes runs at the pace of the turbo decoder, and
the RE store absorbs the difference.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - function
     - sustained rate
   * - mh_ingress
     - four lanes with cyclic-prefix removal, symbol timing, NCO derotation through one shared complex multiplier, sample rings, overrun and underrun detection
     - 4 x 30.72 Msps
   * - mh_fft
     - 2,048-point radix-2^2 single-delay-feedback FFT shared by the carriers, reorder buffer, 1,200 used bins
     - 1 sample/cycle
   * - mh_chest
     - RE store, resource demapping, Zadoff-Chu generation, least-squares estimates, smoothing, noise and timing estimates, time interpolation
     - 1 RE/cycle
   * - mh_eq
     - MMSE weights through a pipelined reciprocal, per-symbol bias and SINR
     - 1 RE/cycle
   * - mh_idft
     - mixed-radix inverse DFT of 12M points as a cascade of per-symbol configured stages
     - 1 sample/cycle
   * - mh_demap
     - bias removal, max-log LLRs scaled by SINR, Gold descrambling
     - 1 QAM symbol/cycle
   * - mh_rrec
     - segmentation for validation, inverse bit selection into the staging buffer, drain in trellis order
     - 2 LLRs/cycle in, 4 trellis steps/cycle out
   * - mh_harq
     - process table, stored-buffer fetch, saturating combining, write-back, decoder feed
     - 4 trellis steps/cycle
   * - mh_tdec
     - max-log-MAP SISO engines over banked memories, QPP address generation, early stop, iteration cap, watchdog
     - 400 Mb/s at K = 6,144 and six iterations with 16 engines
   * - mh_crc
     - code block and TB CRC, block assembly, output writes
     - 16 bits/cycle
   * - mh_ctl
     - rings, validation, job table, scheduling, deadlines, kill path, completions, interrupt causes
     -
   * - mh_bus
     - AXI4 interconnect from the requesters to the master port
     - 1 beat/cycle each direction
   * - mh_regs
     - AXI4-Lite slave, registers, tables, statistics, interrupt
     -

Shared blocks are the RAM wrappers (``mh_ram_sp``, ``mh_ram_1r1w``), the
FIFO (``mh_fifo``) and the CRC engine. The CRC update matrix for 16 bits per
cycle is computed by ``mh_crc_matrix`` when a polynomial register changes and
held in flip-flops, so the per-cycle path of ``mh_crc_engine`` is a short XOR
tree. Types, descriptor and completion layouts and status codes live in
``mh_pkg``.

Front end
---------

Each ingress lane counts accepted samples from the window start set by the
subframe marker and ``TOFF``, loads the subframe number carried on the marker,
drops the cyclic prefix and writes the symbol's 2,048 samples into its ring
(4,096 samples, two per word, so one single-port RAM serves writes and reads).
The NCO advances on every sample, prefix included, so its phase is continuous.
The lanes share one complex multiplier in turn. Whole symbols leave the rings
oldest first, tagged with carrier, subframe, symbol and the bad flag.

The FFT takes 114,688 cycles per millisecond for four carriers (29 %). Its
output is scaled by 2^-9, so a unit-power constellation point at the nominal
input level arrives at about 256 LSB.

The RE store keeps 28 symbol slots per carrier, 1,200 REs of 12-bit I and Q,
four REs per word in single-port RAMs. FFT output is write-combined into
words, so writes take one cycle in four and reads use the rest. Each slot has
a tag with its subframe number. The tag is changed before the first write
that overwrites a slot, and a job re-reads the tag after the last RE of each
symbol it has read, so a symbol overwritten while it was read ends the job as
LATE. When all 14 symbols of a subframe are stored, mh_ctl is told that the
subframe is ready.

For each job mh_chest reads the reference symbols 3 and 10 of the allocation,
multiplies by the conjugate of the generated reference, smooths in frequency
and estimates the noise variance and the timing offset. The reference phase
``p(m) = q*m*(m+1)/2 mod N_ZC`` is advanced by modular adds of a first and a
second difference, so no multiplier or divider is needed. The two smoothed
estimates sit in a double-buffered channel buffer, so the next job's
estimation overlaps this job's data pass. The data REs of the 12 data symbols
then stream to mh_eq with H interpolated linearly between symbols 3 and 10.

mh_eq forms the MMSE estimate and the per-symbol bias mu. mh_idft transforms
each symbol through up to six stages, each set per symbol to radix 2, 3, 4 or 5
or bypassed. mh_demap removes the bias, forms max-log LLRs from piecewise
linear per-dimension formulas scaled by the SINR ``mu/(1 - mu)``, saturates
them to 6 bits and descrambles with a Gold generator that starts at step
1,600 through a constant jump matrix and then steps Qm bits per cycle.

Rate recovery and HARQ
----------------------

The segmentation unit in mh_rrec serves mh_ctl's validation. It derives C,
K+, K-, C-, F and E_r from the TB size, Qm and M with shift-and-subtract steps
in under 200 cycles, before the job takes any resource. Descriptors that need
``C > 32`` or an E_r above 32 times the code block's ``3(K + 4)`` positions are
illegal, which keeps the staging accumulators at 11 bits.

The circular buffer that mh_rrec inverts is the one of "Analysis of Circular
Buffer Rate Matching for LTE Turbo Code", section II: three streams of
``K + 4`` positions, each through its own sub-block interleaver, systematic
positions first, then the two parity streams interlaced.

The LLRs of a code block map to circular-buffer positions ``k0, k0 + 1, ...``
modulo ``Kw``, skipping the ``ND`` dummy positions. Because ``k0`` is a
multiple of ``R``, counters for region, column and row advance incrementally.
Each LLR is added into the staging entry of its column, row and stream. The
staging buffer has two slots in separate memories, each a full code block of
11-bit accumulators with parity, banked by ``(column + row) mod 4``. Row-order
drain at four entries per cycle is conflict-free. Column-order accumulation
takes two LLRs per cycle, except that a pair falling in one bank takes two
cycles. A slot's used rows are cleared after its clean combine pass and after
a kill or parity error, before the slot is freed, and both slots are cleared
after reset before admission opens. Sums inside one transmission are exact and
saturation happens once in mh_harq, so combining does not depend on the order
of contributions.

mh_harq keeps 2,048 process entries in one single-port RAM behind one
read-modify-write pipeline. An op reads in its first stage, modifies in the
second and writes in the third. A new op enters only in a cycle without a
write, and the modify stage takes its input from the write stage when both
hold the same entry. The pipeline model ``dv/murphi/harq_pipe.m`` checks this
cycle by cycle and finds the stale read when the bypass is removed. The
message model ``dv/murphi/harq_life.m`` checks the life cycle of one process
with two jobs and host commands. What the models leave out is listed at the
end of this document.

The combine pass streams staged sums and stored values, saturates to +-31,
writes back in bursts of up to 16 beats and feeds mh_tdec at four steps per
cycle. The read engine keeps up to 16 reads of 16 beats outstanding on one ID
and reserves space in a 256-beat return buffer before it issues, so it never
stalls the R channel.

Turbo decoder
-------------

mh_tdec runs ``P`` engines, the largest power of two up to the engine count
that divides K and leaves ``M = K/P >= 32`` steps per engine. Bank ``b`` holds
trellis indices ``bM`` to ``bM + M - 1``. For a QPP interleaver ``pi(jM + t)``
and ``pi(t)`` are congruent modulo M, so in both half-iterations every engine
uses one bank offset, and contention-freedom makes the banks distinct. Each
engine generates ``pi(i + 1) = pi(i) + g(i) mod K`` and ``g(i + 1) = g(i) +
2*f2 mod K`` with modular adds. This is the multiplier-free recursion of
"Design and Implementation of Turbo Decoder for 4G standards IEEE 802.16e and
LTE" (interleaver optimization), which also describes the contention-free
banking with variable parallelism used here.

Each engine computes one trellis step per cycle with radix-2 add-compare-select
and modulo-normalized metrics, over sliding windows of 32 with state-metric
hand-off between iterations. Extrinsic values are scaled by the register value
in eighths. Hard decisions are written every half-iteration into a
double-buffered store, which a CRC engine reads 16 bits per cycle during the
next half-iteration, so a passing CRC stops the decode at the end of that
half-iteration. An all-zero check records while loading whether any received
LLR outside the fillers is non-zero, and a block without one is reported as
failed.

Control
-------

Descriptors are fetched in ring order while a job slot is free. Each is
validated, segmentation included, before it takes any resource, and a
rejected one is completed at once. An admitted job takes a slot and acquires
its process. A job is dispatched to mh_chest and, in the same order, to
mh_rrec when its subframe is complete in the RE store, oldest subframe end
first. Behind mh_chest code blocks stay in order. Completions are written in
the order jobs finish.

mh_ctl sweeps every occupied slot's deadline at least every 64 cycles with a
wrap-safe comparison. All early exits use one kill path: mh_ctl raises kill
for a slot with a reason, every unit discards that job's work at once and
waits only for bus transactions already issued. A requester issues an AW only
when the whole burst is in its own buffer, so an issued burst always
completes. Each unit exports a bitmap of the slots it holds, and when no unit
holds a killed job mh_ctl releases its process (invalidated) and queues the
completion. Up to four completion writes are outstanding, each to its own
ring entry, so a carrier abort with 64 waiting jobs still completes each
within 4,000 cycles at 120 cycles of memory latency.

.. list-table::
   :header-rows: 1

   * - event
     - action
     - status
     - process
   * - illegal descriptor, process busy
     - rejected before admission
     - ILLEGAL, PROCESS_BUSY
     - untouched
   * - descriptor read error
     - ring entry consumed
     - DESC_ERROR
     - none
   * - front-end overrun or underrun
     - kill
     - FRONT_END_ERROR
     - invalidated
   * - HARQ fetch error
     - pass rerun uncombined, rest of the job as NEW
     - OK or CRC_FAIL, FETCH_ERROR flag
     - marked
   * - HARQ write-back error
     - job continues
     - WRITE_ERROR flag
     - invalidated
   * - deadline passed, subframe overwritten
     - kill
     - LATE
     - invalidated
   * - watchdog
     - kill
     - DECODER_TIMEOUT
     - invalidated
   * - parity error
     - kill
     - PARITY_ERROR
     - invalidated
   * - output write error
     - kill after responses
     - OUTPUT_ERROR
     - invalidated
   * - carrier abort
     - kill every job of the carrier
     - ABORTED
     - invalidated
   * - completion write error
     - retried up to four times, then the ring halts until resume
     - unchanged
     -

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - cycles per millisecond
     - 399,360
   * - FFT, four carriers
     - 114,688 cycles/ms (29 %)
   * - front end per job
     - 24M cycles of estimation, then ``72*M*max(2, Qm)`` cycles of data pass, plus at most 300 setup cycles
   * - rate recovery, four carriers at 64QAM, full allocation
     - 172,800 cycles/ms (43 %)
   * - decoder period, K = 6,144, six iterations, 16 engines
     - at most 6,134 cycles for 400 Mb/s; planned at most ``12*(384 + 32 + 32) = 5,376``
   * - decoder load, 64QAM full band, code rate 0.93, six iterations
     - 56 blocks per ms, at most 287,616 cycles/ms (72 %)
   * - decoder load, 256QAM full band, code rate 0.93, six iterations
     - 72 blocks per ms, at most 380,160 cycles/ms (95 %)
   * - HARQ read capacity
     - 256 beats in flight, over 2 beats/cycle at 120 cycles of latency
   * - kill to completion
     - at most 4,000 cycles

.. list-table::
   :header-rows: 1

   * - memory
     - size
     - kind
   * - ingress rings
     - 4 x 4,096 x 32 bits
     - single-port
   * - FFT delay lines and reorder buffer
     - about 2,047 + 2 x 2,048 samples
     - single-port and one-read-one-write
   * - RE store
     - 4 x 28 x 1,200 x 24 bits
     - single-port, four REs per word
   * - channel buffer
     - 2 x 2 x 1,200 x 32 bits
     - single-port
   * - staging buffer
     - 2 x 6,176 x 3 x 12 bits
     - banked by four, one memory per slot
   * - HARQ return buffer
     - 256 x 256 bits
     - one-read-one-write
   * - process table
     - 2,048 entries
     - single-port
   * - decoder input
     - 2 x 6,148 x 18 bits plus parity
     - single-port per bank and buffer

Model-checked protocol
----------------------

``make model`` runs two Murphi models with rumur and three deliberately broken
copies of them, which must each produce a counterexample.

The life-cycle model has one process, two jobs and the host. A job posts an
acquire, runs, may see a fetch or write-back error or a kill, writes back and
releases. The host may flush, disable or enable at any time. Acquires reach
the table in ring order, host commands in any order against them. A message
that the entry's state does not expect is an assertion failure, and the model
checks that a retransmission combines only the stored data of its own
transport block that the host has not flushed, and that at most one job owns
the process. It leaves out the staging buffer, the data values, timing and
the host read command.

The pipeline model has two entries, two jobs and host flushes entering the
single-port read-modify-write pipeline, one op per free port cycle. It checks
every modify stage against the table applied in entry order, release by the
owner only and single ownership. It leaves out the error mark, NDI and
geometry fields, which travel with the entry and follow the same path.

Writing the models fixed three rules of the specification: acquires are
ordered by the descriptor ring; host commands are ordered where they reach the
table; NDI toggles against the last granted job of the process.
