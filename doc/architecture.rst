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
   AXI4 master <- mh_bus <- mh_ctl (rings, jobs), mh_harq, mh_crc, mh_enc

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
     - segmentation for validation, job queue, inverse bit selection into the staging buffer, drain in trellis order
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
   * - mh_enc
     - encode jobs: TB read, CRCs, segmentation, turbo encoding, sub-block interleaving, bit selection, output writes
     - about 2 information bits/cycle at K = 6,144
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
cycle is computed by ``mh_crc_matrix`` when a polynomial or start value
register changes and held in flip-flops, so the per-cycle path of
``mh_crc_engine`` is a short XOR tree. A change during the 16-step pass starts
the pass again, so every value is in use 18 cycles after the last register
update (``a_settle_bound``). Types, descriptor and completion layouts and
status codes live in ``mh_pkg``.

Front end
---------

Each ingress lane counts accepted samples from the window start set by the
subframe marker and ``TOFF``, loads the subframe number carried on the marker,
drops the cyclic prefix and writes the symbol's 2,048 samples into its ring
(4,096 samples, two per word, so one single-port RAM serves writes and reads).
The NCO advances on every sample, prefix included, so its phase is continuous.
The lanes share one complex multiplier in turn. Whole symbols leave the rings
oldest first, tagged with carrier, subframe, symbol and the bad flag.

The FFT output is scaled by 2^-9, so a unit-power constellation point at the
nominal input level arrives at about 256 LSB. The FFT load is given under
Budgets.

The delay lines of 1,024 and 512 samples are split into two single-port banks,
even slots in one and odd slots in the other. Each butterfly writes the slot
before the one it reads, so the two accesses of a cycle always fall into
different banks. The only exception is a read of a pending difference during an
input gap, which is held back one cycle when it meets a write to its bank.
Shorter delay lines stay on one-read-one-write memories. The reorder buffer has
one single-port bank per symbol, written in bit-reversed order while the other
bank is read in subcarrier order.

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

Elements enter mh_idft through a two-entry input register with a registered
ready, so that the room check of stage 0 and the slot epochs below start from
flip-flops. The register adds one cycle of latency and takes an element in
every cycle while stage 0 does. A kill removes the elements of its slot from
the register in the cycle of the kill, which has the same outcome as if
stage 0 had already taken them, and the slots of the held elements count as
busy.

A stage has the same butterfly, twiddle unit and multiplier whatever its
position, with two exceptions taken from the plan table when the design is
elaborated. Stage 0 only ever has radix 4 and stage 1 radix 2, 3 or 4, so the
butterfly products whose coefficient is 0, +-1 or +-1/2 for every radix of the
stage are formed by shifts. Stage 5 has a stride of one for every size, so its
twiddle is always one, and the constant takes the place of its twiddle unit.
Both give the same bits as the general stage.

Every mh_idft stage, and the output stage that reads the result in natural
order, keeps its symbols in a ring of two single-port banks of 2,048 words.
A symbol takes the next free words of the ring, half of its elements in each
bank. The bank of an element is the parity of address bits 0, 5 and 6, so
that the digit-reversed reads of the output stage, like the reads and writes of
the other stages, change bank every few elements. A stage reads a symbol once
all of its elements are in the banks and no earlier than 1,200 cycles after its
first element arrived. Every symbol therefore spends at least 8,400 cycles in
the unit whatever its size. A shorter symbol that comes in at full rate is read
when its delay runs out, so such symbols leave with the spacing they arrived
with. A symbol of 1,200 elements (M = 100) is read only when its last element
reaches the banks, a few cycles after its delay, and from an empty unit this lag
builds up along a job and over the seven buffers. The ring holds the symbol
being read, 1,200 cycles of later symbols and a 1,200-element symbol being
written. A symbol waits at the input of a stage only while the words it needs
are still taken, 128 symbols already wait there or its arrival time finds no
room (see below).

The read delay is the same for every M. A stage can read a symbol only once its
last element is in, so a symbol of N elements is read no earlier than N cycles
after its first element. If the delay followed the symbol's own size, a step
from N1 to a larger N2 between jobs back to back would leave N2 - N1 idle cycles
in each of the seven buffers, up to 8,316 cycles from M = 1 to M = 100 against
the 300-cycle allowance. The delay of a symbol would have to cover the largest
symbol still to come behind it, which the unit does not know when the symbol
is read, so a small-M job keeps the latency of the largest size.

Each buffer keeps the M of its symbols in a 128-entry queue. The arrival of
every first element enters a one-bit delay line of 1,200 stages, which marks
the cycle in which the symbol has waited 1,200 cycles, and a count of due
symbols then lets the oldest symbol be read. A count of the arrivals still in
the line stands for a queue of 101 arrival times. A symbol of full length is
written over at least 12 cycles, so at most 100 arrivals are pending in any
cycle before the oldest falls due, and the 101st place lets a new arrival be
taken in the cycle in which the oldest falls due. Only a symbol cut short by a
kill at the input can reach 101, and the next symbol then waits at the input
of stage 0. The line has no reset, and its output is ignored until it has
shifted for 1,200 cycles after reset. The seven buffers hold 6,272 bits of
sizes in flip-flops, below the 16 kbit above which a set of small arrays of
one purpose goes onto macros. An assertion (``a_stamp_room``) fails if an
arrival finds the count at 101 more than 1,200 cycles after the last symbol
cut short, and ``make unit T=idft`` reaches 100 in every buffer.

Writes wait in a 13-entry queue per bank and enter the bank in a cycle in which
no read uses it. A read that is held by a stall further down does not block its
bank. The last word of a symbol in each bank carries the end flag that makes the
symbol readable. Only a symbol cut short by a kill at the input closes its
other bank with a separate end marker, because a marker in every symbol would
take one free bank cycle per symbol from a queue that is fully loaded at full
rate. A queue takes at most one write per cycle and drains in every cycle in
which its bank is free. Its backlog is therefore at most one more than the
largest imbalance (words in its bank less half the run length) of a run of
written addresses, plus that of a run of read addresses. Every symbol is
balanced over the two banks, so a run over several symbols is no worse than the
end of one symbol followed by the start of another, whatever the mix of sizes,
gaps and stalls. The radix orders of the 34 sizes give the bounds below. The
queues hold 13 entries and are asserted never to exceed 12.

.. list-table:: Write queue depth (``make unit T=idft``)
   :header-rows: 1

   * - Buffer
     - Stage 0
     - Stage 1
     - Stage 2
     - Stage 3
     - Stage 4
     - Stage 5
     - Output
   * - Bound
     - 6
     - 10
     - 10
     - 8
     - 7
     - 5
     - 12
   * - Peak in the unit test
     - 6
     - 7
     - 8
     - 7
     - 5
     - 4
     - 11

The unit test prints the peak per M while a buffer writes and reads symbols of
one size. The largest is 11 entries, in the output buffer at M = 40.

The settings of each symbol wait in a 1,024-entry RAM from its last input
element to its last output element. The RAM is written in the cycle after the
last input element, so that its address pins do not wait for the input
handshake. A kill advances an 11-bit epoch counter of
the slot when the slot has live symbols queued, and a symbol whose stored epoch
no longer matches is dropped at the output, so the queue is never searched.
Each advance needs a live symbol queued after the previous one, and symbols
queued after a symbol leave after it. At most 1,028 advances therefore pass
while one symbol is queued, which is fewer than the 2,048 epoch values, so a
killed symbol can never match again. A count of live symbols per slot drives
the busy bitmap.

The size-step case of ``make unit T=idft`` drives jobs of three symbols back to
back at full rate with M = 1, 1, 100, 100, 1, 2, 50, 4, 75, 96, 96, 3, 60, 100,
5 and 1. At every job boundary it counts the cycles without output between the
last element of one job and the first element of the next, and subtracts the
largest such count at a boundary between jobs of equal size. The result must
not exceed 300 cycles, the setup allowance of the front end per job. The case
starts its jobs behind a backlog of earlier symbols, and every boundary
measures 0.

The reset case of the same test drives jobs at full rate into an empty unit,
before and after a reset of one cycle, with M = 100 following M = 1 and M = 2.
Its M = 100 jobs leave with output gaps of up to 8 cycles inside a job and 16
idle cycles at the step from M = 1 to M = 100 (``make unit T=idft_empty``).
This is within the 300-cycle allowance but above the 4-cycle bound that the
test holds the other full-rate jobs to inside a job. ``make unit T=idft``
checks these gaps against 300 cycles, and ``make unit T=idft_empty`` against 4
cycles, which it fails as a known issue.

Rate recovery and HARQ
----------------------

The segmentation unit in mh_rrec serves mh_ctl's validation. It derives C,
K+, K-, C-, F and E_r from the TB size, Qm and M with shift-and-subtract steps
in under 200 cycles, before the job takes any resource. Descriptors that need
``C > 32`` or an E_r above 32 times the code block's ``3(K + 4)`` positions are
illegal, which keeps the staging accumulators at 11 bits.

mh_rrec takes a job from mh_ctl when the job enters the front end. Its soft
values follow at least 8,400 cycles later, the time every symbol spends in
mh_idft, and until then the job waits in a queue, oldest first. The queue has
one entry per job slot. mh_ctl admits a job into a slot only after every unit
has let the slot go, so no slot is queued twice, the queue is never full and an
offer is taken in the cycle it is made. The budget alone needs about 50
entries, the 8,400 cycles divided by the 168-cycle front-end pass of a QPSK job
of one resource block. The slot numbers of the queue are held in flip-flops and
the job records in a one-read-one-write RAM addressed by slot. The oldest job
is read in the cycle after the current job has accumulated its last code block
and becomes current with the read data. A kill takes its job out of the queue
at the end of the kill cycle, wherever the job stands, and the entries behind
it move up. The slot of a queued job counts as busy until the job becomes
current or is killed, and from then on the current job and its staging slots
hold it.

The circular buffer that mh_rrec inverts is the one of "Analysis of Circular
Buffer Rate Matching for LTE Turbo Code", section II: three streams of
``K + 4`` positions, each through its own sub-block interleaver, systematic
positions first, then the two parity streams interlaced.

The LLRs of a code block map to circular-buffer positions ``k0, k0 + 1, ...``
modulo ``Kw``, skipping the ``ND`` dummy positions. Because ``k0`` is a
multiple of ``R``, counters for region, column and row advance incrementally.
Each LLR is added into the staging entry of its column, row and stream. The
staging buffer has two slots in separate memories, each a full code block of
11-bit accumulators with parity, banked by ``(column + row) mod 4``. One word
holds the three streams of a position, and every bank is split by the row
parity into two one-port macros, eight per slot. Row-order drain reads one
word from each bank per cycle, four trellis steps, and is conflict-free.
Column-order accumulation takes two LLRs per cycle and writes each sum back in
the cycle after its read. Two positions one apart in buffer order are in
different macros, or in one word when they are the v1 and v2 of one position,
which are then updated together, so the two lanes never meet in a macro.
Positions two apart never share a macro either, and three apart only at
``R = 3`` (K = 64 to 88). A read waits for a cycle when its macro is being
written. A v1 whose v2 follows is never taken alone, which keeps the parity
region aligned to whole words. A slot's used rows are cleared after its clean
combine pass and after a kill or parity error, before the slot is freed, and
both slots are cleared after reset before admission opens. The job keeps its
busy bit until that sweep has ended. Sums inside one transmission are exact and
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
stalls the R channel. A read request that is waiting for the interconnect when the pass is
abandoned stays offered until it is taken, and its beats are discarded with
the other reads of the pass.

Turbo decoder
-------------

mh_tdec runs ``P`` engines, the largest power of two up to the engine count
(16 in the default build) that divides K and leaves ``M = K/P >= 32`` steps per
engine, so ``P = 1`` at K = 40, ``P = 8`` at K = 256 and ``P = 16`` from K =
512 up (``M = 33`` at K = 528, ``M = 384`` at K = 6,144). Bank ``b`` holds
trellis indices ``bM`` to ``bM + M - 1``. In the natural half-iteration engine
``j`` handles index ``jM + t`` in bank ``j`` at offset ``t``. In the
interleaved half-iteration engine ``j`` handles interleaved step ``i = jM + t``,
whose natural index ``pi(i)`` lies in bank ``floor(pi(i)/M)`` at offset
``pi(i) mod M``. For a QPP interleaver ``pi(jM + t)`` and ``pi(t)`` are
congruent modulo M, so every engine uses one offset in every cycle, and
contention-freedom makes the sixteen banks distinct, so the crossbar carries a
permutation. This is the contention-free banking with variable parallelism of
"Design and Implementation of Turbo Decoder for 4G standards IEEE 802.16e and
LTE".

Addresses come from the multiplier-free recursion of the same document:
``pi(i + 1) = pi(i) + g(i)`` and ``g(i + 1) = g(i) + 2*f2``, both modulo K,
with ``g(i) = f1 + f2 + 2*f2*i mod K``. Inside a window the reads run
downwards, on ``pi(i - 1) = pi(i) - g(i - 1)`` and ``g(i - 1) = g(i) - 2*f2``,
seeded at the top of each window by the ascending recursion running one window
ahead. The seeds at ``i = jM`` need only few-bit products, and the setup of a
block overlaps the previous block. Before the recursion, the setup reduces
``f1`` and ``f2`` modulo K by restoring subtraction, one multiple ``K << s`` a
cycle for s = 7 down to 0, so an entry raised by a multiple of K gives the same
addresses.

The input memory has two buffers, one loading from mh_harq at four steps per
cycle while the other is decoded. Each buffer has one single-port memory per
bank of ``1,536/N`` words for a build of ``N`` engines (96 words at 16
engines), and a word holds the systematic and both parity values of
four steps with one parity bit (73 bits). Words are aligned to the bank's first
step, and a realignment register per bank takes the group of four that
straddles two banks when M is not a multiple of 4. In both half-iterations
every engine reads its own bank at offset ``t``, so each memory sees at most
one address per cycle, and the load never writes the buffer being decoded.
The last beat of a block carries its four tail steps (``K`` to ``K + 3``). They
are not written to the memory but kept per buffer in a register of twelve soft
values, which the setup of the block reads for the tail metric. The register is
built from flip-flops and has no parity, so ``PARITY_INJECT`` of the decoder
input memory never reaches the tail.

The input discards every beat of a slot that mh_ctl shows killed
(``o_killed``). That state is set in the cycle the kill goes out and lasts
until a new job is admitted into the slot, which happens only after every
unit has stopped showing the slot busy. Any beat of the killed job that
mh_harq still offers is therefore discarded, and no beat of the next job in
the slot is, whenever mh_harq withdraws the block it was loading. The kill
itself restarts the load in progress and marks a full buffer of the slot
killed, so the decoder releases that buffer without decoding it.

The interleaved half-iteration also needs ``ys(pi(i))``, at another offset in
the same cycle, which a single-port memory cannot give. The first
half-iteration of a block therefore copies the systematic values it reads into
the systematic memory, which holds one word per offset with a lane per engine
(``6,144/N`` words of ``N`` lanes, each a 6-bit value and a parity bit, so 384
words of sixteen lanes at 16 engines). Every later half-iteration takes ``ys``
from that copy, through the crossbar, at the offset of the extrinsic read. The
extrinsic memory has the same layout with 8-bit values. Both are read and written at full rate on
register-file macros. The decoder reads a memory only for a step that it
issues and only in the banks of the block's engines, so no word is read
before it has been written.

Each engine computes one trellis step per cycle. All engines of a block run in
lockstep, so the decoder is one sequencer with one datapath lane per engine. Each
lane has three recursions: a forward unit, a training backward unit and a
backward unit that also forms the LLRs. Windows are ``W = 32`` steps from the
start of the engine's segment, the last window of a segment being shorter when
M is not a multiple of 32. Each window is read from memory top-down, so the
training unit runs on the live read. While window ``w + 1`` is read and
trained, the forward unit runs up over window ``w`` from a buffer, and the
backward unit runs down over window ``w - 1`` with the stored forward metrics.
The buffer holds three windows of inputs and forward metrics, and the first
LLR of a half-iteration leaves about ``2W`` cycles after its first read.

A half-iteration first reads the last window's offsets for the forward
prologue of every engine but engine 0 (see the table below), and then each
offset once in window order. The next half-iteration's reads start as soon as
the current half-iteration's reads end. A flag per offset and per
half-iteration records that the offset has been written, and the next
half-iteration's reader stalls, for all lanes together, until the offset it
needs has been written. Only the reader stalls. The forward, training and
backward units of the half-iteration in flight each have their own window
sequencer and always run to completion, because the value the reader waits
for comes from them. A half-iteration costs ``M + W`` read cycles plus these
stalls, which hide most of the window latency. At K = 6,144 a block of six
iterations takes 5,703 cycles back to back with the project's QPP table and
5,577 to 5,643 with six other legal tables (``make unit T=tdec``), against
6,134 for 400 Mb/s.

Sequencer and datapath
~~~~~~~~~~~~~~~~~~~~~~

mh_tdec_seq drives the datapath, mh_tdec_core, with one reader, forward,
backward and write step per cycle. The datapath holds no block state of its
own. A flush, which ends or cancels a block, clears only its pipeline valids,
so the window buffer, the forward metric buffer, the forward recursion and the
hand-off registers keep what the last steps left in them. The sequencer keeps
the following order from every reset or flush on, and a block's results
therefore never depend on that state:

- Every valid step names window slot 0, 1 or 2, and the trained slot of the
  backward step is always one of them.
- A backward step reads a slot and position of the forward metric buffer that
  a forward step has written since the last reset or flush, at least one cycle
  earlier. That forward step comes after a forward step from the known state
  (the first step of window 0) in the same period and, when the block has more
  than one engine, after the first step of the prologue.
- A prologue that starts from a hand-off, outside the first iteration, comes
  after a hand-off capture of the same half-iteration kind in the same period,
  made under the condition of the previous rule.
- The backward unit is idle in the cycle after a reset cycle.

mh_tdec checks these rules at the boundary of the two units in every decoder
test (``a_order_slots``, ``a_order_forward_first``, ``a_order_handoff_first``
and ``a_order_idle_in_reset``), with the forward step delayed by one cycle to
the metric write. The assertions are disabled during reset, so the first cycle
of a reset asserted during a block falls under the rules but is not checked.

Engine count
~~~~~~~~~~~~

The engine count ``N`` is the parameter ``N_ENGINES`` of mh_tdec, a power of
two from 1 to 16. mh_bdm builds 16 engines, and ``make lint`` also checks
2, 4 and 8. The parallelism rule above applies with ``N`` in place of 16,
so at four engines ``P = 1`` at K = 40, ``P = 2`` from K = 64 to 120 and
``P = 4`` from K = 128 up (``M = 1,536`` at K = 6,144). An engine's segment
holds up to ``6,144/N`` steps in up to ``192/N`` windows, and every memory and
flag array of the decoder is sized from that segment (see the memory table at
the end of this document). The systematic copy and the extrinsic memory thus
hold all 6,144 values at every count, in deeper and narrower words, down to
3,072 words of two lanes at two engines. The arithmetic below holds at every
count with the segment boundaries of ``P`` engines, and the fixed-point model
takes the engine count as an option (``max_engines``, ``--engines`` of its
``bler`` command).

At four engines a block of K = 6,144 takes 19,431 cycles at six iterations back
to back (``make unit T=tdec4``), about 126 Mb/s, so only the 16-engine build
meets the 400 Mb/s of the requirements.

Arithmetic
~~~~~~~~~~

The decoder is specified bit for bit by the rules below, and the fixed-point
model in ``dv/model/tdec_fixed.py`` follows them. The results do not depend on
stalls or on the cycle schedule.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - quantity
     - definition
   * - inputs
     - ``ys(i)``, ``yp1(i)``, ``yp2(i)`` for ``i < K``, 6-bit LLRs, positive for bit 0; the ``F`` filler positions of code block 0 have ``ys`` forced to +31 and arrive with ``yp1 = 0``
   * - extrinsic
     - ``E(i)``, 8-bit, limited to +-127, one value per natural index; every half-iteration reads and replaces all ``K`` values, and the first half-iteration of a block reads 0
   * - a-priori sum
     - natural half-iteration, step ``t``: ``s(t) = ys(t) + E(t)`` with parity ``yp1(t)``; interleaved half-iteration, step ``t``: ``s(t) = ys(pi(t)) + E(pi(t))`` with parity ``yp2(t)``
   * - branch metric
     - ``gamma(u, c) = (u = 0 ? s : 0) + (c = 0 ? p : 0)`` for input bit ``u`` and parity bit ``c``
   * - state metrics
     - 12-bit two's complement, every add modulo 2^12; ``max(a, b)`` is ``a`` when the 12-bit difference ``a - b`` is non-negative, else ``b``
   * - forward
     - ``alpha(t+1)[n] = max over the two branches into n of alpha(t)[m] + gamma``
   * - backward
     - ``beta(t)[m] = max over u of beta(t+1)[next(m, u)] + gamma(u, c(m, u))``
   * - known state
     - state 0 at 0, the seven other states at -512
   * - equiprobable
     - all eight states at 0
   * - LLR
     - ``L(t)`` is the 12-bit difference of the maxima over ``u = 0`` and over ``u = 1`` of ``alpha(t)[m] + gamma + beta(t+1)[next(m, u)]``, read as a signed value
   * - extrinsic out
     - ``x = (L(t) - s(t)) * SCALE`` with the 4-bit ``DEC_CTRL`` scale in eighths; ``E = (x + 4 - (x < 0 ? 1 : 0)) >> 3`` with an arithmetic shift, which rounds to nearest with ties away from zero; limited to +-127; written to natural index ``t`` or ``pi(t)``
   * - decision
     - bit 1 when ``L(t) < 0``, written to natural index ``t`` or ``pi(t)``
   * - tail
     - the encoder's three termination steps, run backwards from the known state at ``K + 3``; in a termination step state ``m`` has one branch, with input bit equal to its feedback and a single next state, and ``gamma`` uses the tail's systematic and parity LLRs of that encoder
   * - forward start
     - engine 0: the known state at step 0; engine ``j > 0``: a prologue over steps ``jM - W`` to ``jM - 1`` with the inputs of the current half-iteration (in the interleaved half-iteration ``s = ys(pi(t)) + E(pi(t))`` and ``yp2(t)``, as in the a-priori sum), starting from engine ``j - 1``'s ``alpha`` at ``jM - W`` in the previous half-iteration of the same kind (equiprobable in the first iteration); at ``M = W`` that is the metric engine ``j - 1`` started its own segment from, and the prologue ends with the engine's ``alpha(jM)``
   * - forward inside an engine
     - continuous over the engine's windows
   * - window boundary store
     - the backward unit leaves ``beta`` at the bottom of every window; that value serves the same boundary in the next half-iteration of the same kind; equiprobable in the first iteration
   * - segment end
     - the metric at the top of the engine's last window in the current half-iteration; engine ``P - 1``: the tail's ``beta(K)``; engine ``j < P - 1``: the ``beta`` of a training run down over engine ``j + 1``'s window 0 (steps ``(j + 1)M + W - 1`` to ``(j + 1)M``) with the inputs of the current half-iteration, started from the metric at the top of that window in the previous half-iteration of the same kind, which is engine ``j + 1``'s stored boundary at the bottom of its window 1, or its segment-end metric when it has a single window (``M = W``); the start is equiprobable in the first iteration, and the run is made in every half-iteration
   * - training
     - for window ``w`` that is not the last of its segment, the training unit starts at the top of window ``w + 1`` from the stored metric of that boundary (the segment-end metric when window ``w + 1`` is the last), runs down over window ``w + 1`` and hands its ``beta`` to the backward unit at the top of window ``w``
   * - last window
     - the backward unit starts from the segment-end metric directly

A stored or handed-off metric is kept as computed, modulo 2^12. Half-iterations
are numbered from 1; odd ones are natural and even ones interleaved.

Stopping and results
~~~~~~~~~~~~~~~~~~~~

Hard decisions are written every half-iteration in natural order, through the
same crossbar, into one of three decision buffers in rotation. The CRC engine
reads a finished half-iteration's buffer 16 bits per cycle in natural order and
checks the CB CRC with polynomial B (C > 1, over the whole block) or the TB CRC
with polynomial A (C = 1, over the block after its fillers). At M = 384 that
read takes as long as a half-iteration, so its verdict arrives while the
half-iteration after next is already writing, and that is why two buffers are
not enough.

The three buffers (18,432 bits) share one one-read-one-write array of
``1,152/N`` words of ``16N`` bits with a bit write mask (``u_hard.u_dec``), 72
words of 256 bits at 16 engines. A word holds 16 consecutive offsets of every
bank, bank ``b`` in bits ``16b`` to ``16b + 15``, and buffer ``n`` starts at
word ``n * 384/N``. A write places one bit in each bank at one offset, in QPP
order during the interleaved half-iteration, and the mask limits it to those
``N`` bits. The write of offset ``M - 1``
also clears the rest of its word in every bank, so every word that is read has
been written in full. The buffer being read is never written until it is free
again, so a read never meets a write of the same word.

A check or output read takes one word per cycle and keeps the 16 bits of one
bank. When M is not a multiple of 16, the last word of a bank holds fewer bits,
and a packing register carries the remainder into the next 16-bit word in
natural order. The last word of a block can leave two output words, the second
one cycle later. A read therefore takes ``P * ceil(M / 16)`` cycles instead of
``ceil(K / 16)``. Both are 384 at K = 6,144, and the read stays shorter than the
``M + W`` read cycles of a half-iteration.

The RAM view places the array on four fakeregfile_128x64. With the array
the decoder synthesized to 284,477 cells, 26,928 flip-flops and 66,000 square
micrometres and met 2.504 ns at the slow corner before placement (``make
synth UNIT=mh_tdec``). The same buffers held in flip-flops, as sixteen lane
arrays of 384 bits, gave 371,638 cells, 45,326 flip-flops and 77,600 square
micrometres, of which the buffers with their read multiplexers and the CRC
check took 106,327 cells, 18,770 flip-flops and about 15,000 square
micrometres. The synthesis notes (Results) give the figures of
the current RTL.

With early stop on, the first half-iteration ``h`` whose decisions pass ends
the block. The half-iteration in flight is cancelled, the output is read from
the buffer that passed, the block reports ``ceil(h/2)`` iterations and a
passing CRC. Otherwise the block runs ``2N`` half-iterations for the cap ``N``,
the output is the decisions of half-iteration ``2N``, the CRC result is that
of those decisions, and the block reports ``N`` iterations. A block whose
received LLRs outside the fillers are all zero is never stopped early and
reports a failing CRC and the all-zero flag.

The watchdog counts the cycles of a code block from its first read and ends
the block when it reaches ``DEC_WATCHDOG``. A parity error in the input,
systematic or extrinsic memory, or the watchdog, ends the code block at once
and makes mh_ctl kill the job. A kill of the job in decode, or a HARQ rerun of the block being
loaded, discards the block.

The prologue, the trained segment-end metric, the rounding of the extrinsic
scaling and the metric width are set by the fixed-point model at P = 16 on the
300 blocks of the BLER measurement (K = 6,144, 0.43 dB, cap 8, scale 6/8,
early stop on), where the floating-point decoder loses 35 blocks. The figures
below were measured by ``python3 dv/model/tdec_fixed.py bler``, with
``--prologue off``, ``--handoff-training off``, ``--rounding floor`` and
``--metric-bits`` for the variants.

.. list-table::
   :header-rows: 1

   * - fixed-point variant
     - blocks lost of 300
   * - prologue and trained segment end, rounding, 12-bit metrics (the design)
     - 40
   * - prologue alone
     - 44
   * - trained segment end alone
     - 45
   * - neither
     - 49
   * - floor in place of rounding in the extrinsic scaling
     - 41
   * - 11-bit or unbounded metrics
     - 40
   * - 10-bit metrics
     - 281

Encoder
-------

mh_enc serves encode jobs, which take no HARQ process, RE-store subframe,
front-end or decoder resource. Four stages work on consecutive code blocks,
joined by double buffers: the reader and fill stage, the turbo encoder, the bit
selection and the packer with its output writes. The next code block is
therefore filled and encoded while the current one is selected and written, and
jobs follow each other without a gap. A new job is taken once the fill stage
has started the previous one and the reader has requested all of its TB.

The reader requests the transport block from ``IN_ADDR`` in bursts of at most
16 beats that end at 512-byte boundaries. Each request first reserves its beats
in a 32-beat buffer, so R data is never stalled. The fill stage builds one code
block at a time, one byte per cycle: the fillers of code block 0, TB bytes, the
three TB CRC bytes and, when C > 1, the three CB CRC bytes. Two instances of the
shared CRC engine run in their 8-bit mode with polynomials A and B. Every block
is written three times into its bit buffer: as 16-bit words in natural order
and as the bits at even and at odd positions.

The turbo encoder runs both constituent encoders two trellis steps per cycle.
The natural input comes from the word copy and the interleaved input from the
two bit banks. A QPP permutation of an even K has an odd ``f1`` and an even
``f2``, so ``pi(i)`` has the parity of ``i`` and the two interleaved reads of a
cycle never meet in one bank. Each of the two lanes advances its address by
``pi(i+2) = pi(i) + g(i)`` and ``g(i+2) = g(i) + 8*f2 mod K`` with modular adds,
seeded by modular doublings of ``f1`` and ``f2`` reduced modulo K. While the
current block runs, the QPP entry of the next block is looked up and reduced
by restoring subtraction of ``K << s`` for s = 7 down to 0, one step a cycle.
A prepared entry is dropped when its buffer empties or its slot is killed. The
entry is registered at the port and taken three cycles after its index is set,
so the table port may be combinational or have one register stage. The
termination steps and their arrangement over the three streams follow the
encoder trellis, and a block costs ``K/2 + 11`` cycles back to back.

The three streams are written into the interleaver matrix row by row, with
``d2`` stored one position earlier so that the three bits of one matrix
position share a word. The matrix buffer holds two blocks in eight
one-read-one-write banks, row ``8g + b`` in bank ``b``. Selection reads eight
rows of one column per cycle, which gives up to 8 bits of a systematic column
or 16 bits of an interlaced parity column. It starts at column ``RV_COL[rv]``
(an odd parity column starts halfway down its interleaver column), wraps
after column 95 and stops after ``E_r`` bits. Because ``K + 4`` is never a
multiple of 32, the nulls lie in row 0 and, for ``d2``, at the last position,
so they are dropped by a shift. The packer gathers the bits into beats in the
order of decoded output. A burst is queued only when all its beats are in the
32-beat output buffer, and then its AW is issued.

A job that ends normally is completed with OK, or OUTPUT_ERROR, when the write
response of its last burst returns. A kill drops the job in every stage in the
cycle it arrives, and only issued bursts complete. A bus error response on a
TB read or an output write drops the job the same way. Its completion,
INPUT_ERROR or OUTPUT_ERROR, is given once every read and write of the job
already issued has returned. Each read burst record of the reader carries a
drop mark and an arrival mark, and a record with both marks does not hold its
slot busy, so the killed job does not wait for the beats of an earlier job
ahead of its own in the read buffer. Its beats are still discarded when they
reach the front, also after the slot has taken a new job.

Control
-------

Descriptors are fetched in ring order while a job slot is free. Each is
validated, segmentation included, before it takes any resource, and a
rejected one is completed at once. An admitted job takes a slot and acquires
its process. A job is dispatched to mh_chest and, in the same order, to
mh_rrec when its subframe is complete in the RE store, oldest subframe end
first. Behind mh_chest code blocks stay in order. Completions are written in
the order in which they are queued, rejections and ended jobs alternately, and
the ended jobs round-robin by slot.

An encode job takes a slot but no process and waits for no subframe. A second
dispatcher beside the front-end one hands encode jobs to mh_enc in admission
order, picking the oldest waiting one through the same age matrix, so a decode
job never queues behind an encode job. A job killed while it is offered to
mh_enc is withdrawn from the offer in the cycle its kill goes out, because
mh_enc may hold two long jobs and the kill must not wait for it to take a
third. mh_enc ends the job with a done event (OK, INPUT_ERROR or
OUTPUT_ERROR), and its busy bitmap joins the others on the kill path.

mh_ctl sweeps every occupied slot at least every 64 cycles. It compares the
slot's deadline with a wrap-safe comparison and, for a job not yet dispatched,
its subframe with the carrier's newest. All early exits use one kill path: mh_ctl raises kill
for a slot with a reason, every unit discards that job's work at once and
waits only for bus transactions already issued. A requester issues an AW only
when the whole burst is in its own buffer, so an issued burst always
completes. Each unit exports a bitmap of the slots it holds, and when no unit
holds a killed job mh_ctl releases its process (invalidated) and queues the
completion. Up to four completion writes are outstanding, each to its own
ring entry, so a carrier abort with 64 waiting jobs still completes each
within 4,000 cycles at 120 cycles of memory latency.

Kill requests come from the deadline sweep, a carrier abort, a bad or stale
subframe, a late report of mh_chest, a staging parity error of mh_rrec, the
decoder's report (watchdog or parity) and an output write error of mh_crc. The
event ports are registered, and a request is taken for an occupied slot that
has no result, no earlier request and no kill, so the first request decides
the status. Requests for one slot registered at the same edge take the first
reason of this list: ABORTED, FRONT_END_ERROR, PARITY_ERROR of the staging
memory, the decoder's report, OUTPUT_ERROR, LATE. The kill path then sends one
kill per cycle, lowest slot first.

``PARITY_INJECT`` is decoded in mh_regs. In the cycle of a register write,
mh_regs raises a withdrawal to the staging memory of mh_rrec and to the decoder
input and extrinsic memories of mh_tdec, and hands the new injection, if any,
to the memory named. Each memory keeps the injection in one flip-flop until its
next write, which stores the flipped parity bit and reports the store to
mh_regs, where bit 8 clears. Because the withdrawal and the hand-over reach
every memory in the cycle of the register write, bit 8 and the held injection
agree in every cycle. The extrinsic memory takes the injection into its write
register one cycle before the word is written, and an injection handed over
in that cycle goes into the word it takes. A withdrawal alone in that cycle
leaves the word clean, and one in the cycle of the write leaves the write with
its flipped parity, as in the other two memories.

Besides the kill event, mh_ctl gives every unit the killed state of each slot
(``o_killed``). A slot is shown killed from the cycle its kill goes out until
a new job is admitted into it, and mh_ctl admits a new job only after the
slot's busy bits have cleared. A unit that never starts to show a killed slot
busy, as mh_crc does, therefore sees the killed state held for as long as it
holds work of the killed job, and can read that state in place of a mark on
its queued work. mh_crc reads it for the write bursts it has issued and
withholds the result of a killed slot when the last write response returns.

mh_ctl also gives every unit the admission event (``o_admit_valid``,
``o_admit_slot``), registered, in the cycle after a job is admitted into a
slot. A unit that keeps state per slot clears it at this event or at the job's
own intake, because every job that holds a slot passes admission while an
encode job takes its slot without a process acquire. mh_harq clears the kill,
fetch error, write-back error and combined flags of the slot there. mh_rrec
clears its kill mark of a slot when it takes the job, before any soft value of
the job can arrive.

An output write error of a decode job is the one kill that mh_crc starts
itself. At the first error response of a live job, mh_crc marks the slot and
raises a kill request to mh_ctl in the next cycle. From the response on, it
treats the marked slot as killed: the job's later beats are discarded, no
further burst is issued, and the result is never reported. The mark holds the
slot busy until the kill arrives and then gives way to the killed state, so
the completion follows both the kill and the responses of the writes issued
before the error. The job's later code blocks stop at the kill instead of being
decoded and written.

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
     - at most 6,134 cycles for 400 Mb/s; 5,703 measured by ``make unit T=tdec``
   * - decoder load, 64QAM full band, code rate 0.93, six iterations
     - 56 blocks per ms, about 306,000 cycles/ms (77 %), from ``12*(M + 91)`` cycles per block, the overhead measured at K = 6,144
   * - decoder load, 256QAM full band, code rate 0.93, six iterations
     - 72 blocks per ms, about 404,000 cycles/ms (101 %) on the same basis, so this load relies on early stop
   * - HARQ read capacity
     - 256 beats in flight, over 2 beats/cycle at 120 cycles of latency
   * - encoder period, back-to-back K = 6,144 blocks
     - at most 3,085 cycles per block, with 10,800 and with 28,800 selected bits per block; 3,083 measured by ``make unit T=enc``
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
     - 2,047 samples and 2 x 1,200 bins
     - single-port (even and odd banks, one bank per symbol), one-read-one-write up to 256 samples
   * - RE store
     - 4 x 28 x 1,200 x 24 bits
     - single-port, four REs per word
   * - channel buffer
     - 2 x 2 x 1,200 x 32 bits
     - single-port
   * - rate recovery job queue
     - 64 x 195 bits
     - one-read-one-write, one job record per slot
   * - staging buffer
     - 2 x 6,176 x 3 x 12 bits
     - single-port, four banks of two halves per slot, three streams per word
   * - HARQ return buffer
     - 256 x 256 bits
     - one-read-one-write
   * - process table
     - 2,048 entries
     - single-port
   * - decoder input
     - 2 x 16 x 96 x 73 bits (four steps of three 6-bit planes and a parity bit)
     - single-port per bank and buffer
   * - decoder systematic copy
     - 384 x 16 x 7 bits
     - one-read-one-write, one 16-lane word per offset
   * - decoder decisions
     - 72 x 256 bits (three buffers)
     - one-read-one-write with bit write mask, 16 offsets of every bank per word
   * - encoder bit buffers
     - 2 x 6,144 bits, held as 16-bit words and as two 8-bit banks
     - single-port per copy and buffer
   * - encoder matrix buffer
     - 8 banks of 50 x 96 bits
     - one-read-one-write
   * - encoder TB and output beat buffers
     - 2 x 32 x 256 bits
     - one-read-one-write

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

The models rest on three rules of the specification: acquires are ordered by
the descriptor ring, host commands are ordered where they reach the table, and
NDI toggles against the last granted job of the process.
