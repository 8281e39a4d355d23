Mohair-BDM interface specification
==================================

Mohair-BDM (top module ``mh_bdm``) receives four SC-FDMA carriers, decodes the
jobs that the host posts in a descriptor ring and writes decoded transport
blocks, HARQ soft buffers and completions to memory through one AXI4 master.
Everything runs on one clock ``i_clk`` of 399.36 MHz with one synchronous
active-low reset ``i_rst_n``. This document gives everything that is seen at
the ports and registers. Types and constants named here are in ``mh_pkg``.

Ports
-----

Packed arrays are indexed by carrier ``c`` (0 to 3).

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``i_clk``
     - 1
     - in
     - clock, 399.36 MHz
   * - ``i_rst_n``
     - 1
     - in
     - synchronous reset, active low
   * - ``i_car_tvalid``
     - 4
     - in
     - carrier sample valid
   * - ``o_car_tready``
     - 4
     - out
     - carrier ready, low only in reset
   * - ``i_car_tdata``
     - 4 x 32
     - in
     - bits 15:0 I, bits 31:16 Q, two's complement
   * - ``i_car_tuser``
     - 4 x 11
     - in
     - bit 0 subframe marker, bits 10:1 subframe number (valid with the marker)
   * - ``i_axil_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     -
     - in/out
     - AXI4-Lite slave, 16-bit address, 32-bit data, no ``prot``
   * - ``o_axi_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     -
     - in/out
     - AXI4 master, 40-bit address, 256-bit data, 6-bit ID, INCR bursts only
   * - ``o_irq``
     - 1
     - out
     - level interrupt, high while any enabled cause is pending

The AXI4-Lite signals are ``i_axil_awaddr``, ``i_axil_awvalid``,
``o_axil_awready``, ``i_axil_wdata``, ``i_axil_wstrb``, ``i_axil_wvalid``,
``o_axil_wready``, ``o_axil_bresp``, ``o_axil_bvalid``, ``i_axil_bready``,
``i_axil_araddr``, ``i_axil_arvalid``, ``o_axil_arready``, ``o_axil_rdata``,
``o_axil_rresp``, ``o_axil_rvalid`` and ``i_axil_rready``. The AXI4 master
signals are ``o_axi_awid``, ``o_axi_awaddr``, ``o_axi_awlen``,
``o_axi_awsize``, ``o_axi_awburst``, ``o_axi_awvalid``, ``i_axi_awready``,
``o_axi_wdata``, ``o_axi_wstrb``, ``o_axi_wlast``, ``o_axi_wvalid``,
``i_axi_wready``, ``i_axi_bid``, ``i_axi_bresp``, ``i_axi_bvalid``,
``o_axi_bready``, ``o_axi_arid``, ``o_axi_araddr``, ``o_axi_arlen``,
``o_axi_arsize``, ``o_axi_arburst``, ``o_axi_arvalid``, ``i_axi_arready``,
``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp``, ``i_axi_rlast``,
``i_axi_rvalid`` and ``o_axi_rready``.

Every master burst has ``awsize``/``arsize`` of 5 (32 bytes), INCR type, at
most 16 beats and never crosses a 4 KB boundary. Every address is 32-byte
aligned. The two upper ID bits name the requester (0 control, 1 HARQ, 2
output, 3 encoder), so responses may return in any order between requesters.
Within one requester, responses to one ID return in order. The requests of
different requesters leave the master in the arbitration order below. The
reads of one requester leave in the order in which it issued them, as do its
writes, and write data follows the order of the write addresses.

Master port arbitration
~~~~~~~~~~~~~~~~~~~~~~~

The four requesters are ``mh_ctl`` (0), ``mh_harq`` (1), ``mh_crc`` (2) and
``mh_enc`` (3). ``mh_crc`` only writes, and ``mh_enc`` issues nothing in a
build without the encoder. The read address and write address channels each
have their own arbiter with its own state. An arbiter takes at most one burst
request per cycle, and it takes one in every cycle in which a requester asks
and the channel's address output is free (its ``VALID`` low or its ``READY``
high). The write address arbiter also takes none while eight accepted write
bursts still wait for their last data beat from their requesters.

Each arbiter serves round-robin. It takes the first asking requester in the
order that starts after the requester it took last and wraps from 3 to 0. A
request that is offered and not taken leaves the order unchanged. After reset
the order starts at requester 0, as if requester 3 had been taken last. A
requester that holds its request is therefore taken before any other requester
is taken twice on that channel, so it waits for at most three grants to
others. Its wait in cycles also depends on how long the memory holds
``READY`` low, which has no bound in this block.

A request taken in one cycle is offered on the master port from the next, with
the requester's number in the upper two ID bits, and the port carries the
requests in the order they were taken. Once ``o_axi_arvalid``,
``o_axi_awvalid`` or ``o_axi_wvalid`` is asserted, it stays asserted and its
payload (ID, address, length, size and burst type, or data, strobes and last)
stays unchanged up to and including the cycle in which the matching ready is
high. Write data is taken from the requesters one burst at a time in the order
of the accepted write addresses. As AXI4 allows, a data beat can reach the port
before its burst's address has been accepted there.

``make unit T=bus`` checks these rules at the ports of ``mh_bus`` against its
own round-robin model, with every requester holding its requests, random
backpressure on the master port and a reset under that traffic, after which
every requester asks in the first cycle.

Build parameters and sizes
--------------------------

``mh_bdm`` has two parameters, one for each part that a build can leave out.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``ENABLE_256QAM``
     - 1
     - 0 removes the 256QAM demapper; such descriptors are ILLEGAL
   * - ``ENABLE_ENC``
     - 1
     - 0 removes the encoder; encode descriptors are ILLEGAL

The sizes below are constants of ``mh_pkg`` and are the same in every build.

.. list-table::
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - ``N_ENGINES``
     - 16
     - turbo decoder engines (``mh_tdec`` also builds with 1, 2, 4 or 8)
   * - ``N_PROCESSES``
     - 2048
     - HARQ processes
   * - ``N_JOB_SLOTS``
     - 64
     - job slots

The ``BUILD`` register reports both parameters and the three sizes.

Carrier streams
---------------

A carrier delivers complex samples at nominally 30.72 Msps on the block clock.
The stream has no back-pressure in operation: ``o_car_tready`` is low only while
``i_rst_n`` is low, and faster delivery is allowed while the carrier's ring has
space. The sample with ``tuser[0]`` set is the subframe marker. It carries the
air subframe number in ``tuser[10:1]``, which counts modulo 1,024. The ingress
lane loads the carrier's subframe number from each marker, so a lost marker
affects only the subframes around it.

A subframe has 30,720 samples and 14 symbols. Symbol ``l`` consists of a cyclic
prefix of ``CP_LONG`` samples for ``l`` = 0 and 7 and ``CP_SHORT`` samples
otherwise, followed by 2,048 samples that go to the FFT. The defaults are 160
and 144, and the lengths must satisfy ``2*CP_LONG + 12*CP_SHORT = 2048``. The
subframe window starts ``TOFF`` samples after its marker sample, with ``TOFF``
a signed register value from -1,024 to 1,023. Ingress counts accepted samples
from the window start, so the window of a negative ``TOFF`` starts before the
marker that names it. The first window after a carrier is enabled, or after a
lost marker, is dropped when it would have started before the enable, and with
a negative ``TOFF`` it is kept only when ``-TOFF`` is at most ``CP_LONG``.

Each accepted sample is multiplied by ``exp(-j*2*pi*phi/2^32)`` where ``phi``
is the carrier's 32-bit NCO phase. The phase advances by ``NCO_FREQ`` on every
accepted sample, cyclic prefix included, and is zero for the first sample
after the carrier is enabled. A carrier frequency offset of ``df`` Hz is
removed with ``NCO_FREQ = round(df / 30.72e6 * 2^32) mod 2^32``.

Ingress errors:

* overrun: an FFT sample of a subframe window arrives while the carrier's
  ring is full, or more than 30,720 samples arrive between two markers;
* underrun: a marker arrives after fewer than 30,720 samples since the last
  marker, or no sample arrives for more than ``GAP`` cycles while the carrier
  is enabled.

Either sets its sticky bit in ``CAR_STATUS``, raises the interrupt cause and
marks bad the subframe whose window is in progress, or, when none is, the
window that the same sample starts. An error outside every window marks none.
Every job of a bad subframe ends as FRONT_END_ERROR.

Air format
----------

The format follows the structure of the LTE uplink shared channel. Where this
section is silent, the usual LTE rule applies.

.. list-table::
   :header-rows: 1

   * - item
     - definition
   * - subcarriers
     - 1,200 used; subcarrier ``k`` is FFT bin ``(k - 600) mod 2048``; no DC null
   * - allocation
     - subcarriers ``12*RB_START`` to ``12*(RB_START + M) - 1``, with ``M = 2^a*3^b*5^c``, 1 <= M <= 100, ``RB_START + M <= 100``
   * - reference symbols
     - symbols 3 and 10
   * - data symbols
     - 0 to 2, 4 to 9 and 11 to 13, in that order; ``G = 144*M*Qm`` coded bits
   * - modulation
     - Gray-mapped LTE constellations, unit mean power: QPSK ``(1-2b0, 1-2b1)/sqrt(2)``, 16QAM ``I = (1-2b0)(1+2b2)``, ``Q = (1-2b1)(1+2b3)`` over ``sqrt(10)``, 64QAM ``I = (1-2b0)(4-(1-2b2)(2-(1-2b4)))`` over ``sqrt(42)``, 256QAM ``I = (1-2b0)(8-(1-2b2)(4-(1-2b4)(2-(1-2b6))))`` over ``sqrt(170)``, Q likewise from the odd bits
   * - transform precoding
     - ``Z(k) = N^-1/2 * sum_i x(i) exp(-j*2*pi*i*k/N)``, ``N = 12M``, per data symbol, ``Z(k)`` on the ``k``-th allocated subcarrier
   * - reference signal
     - ``r(n) = exp(j*2*pi*N_CS*n/12) * exp(-j*2*pi*p(n mod N_ZC)/N_ZC)``, ``p(m) = q*m*(m+1)/2 mod N_ZC``, ``N_ZC`` the largest prime below ``12M``, ``q`` = ``ZC_ROOT`` from 1 to ``N_ZC - 1``, ``N_CS`` from 0 to 11, ``n`` from 0 to ``12M - 1``
   * - scrambling
     - ``c(n)`` the length-31 Gold sequence with ``Nc = 1600``; ``c_init = SEED[SEED_IDX] xor (SUBFRAME << 9)`` on 31 bits; bit ``i`` of the job's ``G`` coded bits is inverted where ``c(i) = 1``
   * - TB CRC
     - 24 bits from polynomial A over the TB bits, register at ``CRC_INIT_A`` at start, no final inversion, first TB bit first
   * - segmentation
     - LTE rule with ``Z = 6144``; code block CRC from polynomial B when ``C > 1``, register at ``CRC_INIT_B`` at start, computed over the code block's filler and data bits; ``F`` filler bits of value 0 at the start of code block 0
   * - turbo code
     - two 8-state RSC encoders, feedback ``1+D^2+D^3``, feedforward ``1+D+D^3``, QPP interleaver ``pi(i) = (f1*i + f2*i^2) mod K`` from the ``QPP`` table, each encoder terminated separately; streams ``d0``, ``d1``, ``d2`` of ``K+4`` bits with the LTE tail arrangement
   * - rate matching
     - LTE sub-block interleavers with the ``COLPERM`` table, ``R = ceil((K+4)/32)``, ``ND = 32R - K - 4`` leading nulls, ``d2`` offset by one position; circular buffer of ``Kw = 96R``, systematic first, then ``v1`` and ``v2`` interlaced; ``Ncb = Kw``; ``k0 = R*RV_COL[RV]``; only the ``ND`` dummy positions are nulls and are skipped, so filler bits are sent like other bits (their ``d0`` and ``d1`` values are 0)
   * - E per code block
     - ``G' = 144M``, ``gamma = G' mod C``; ``E_r = Qm*floor(G'/C)`` for ``r < C - gamma``, else ``Qm*ceil(G'/C)``
   * - bit order
     - the ``E_r`` bits of code block 0, then code block 1, and so on; ``Qm`` consecutive bits form one symbol, ``b0`` first
   * - soft values
     - 6-bit two's complement from -31 to +31, positive means bit 0; one unit is 0.25 of the max-log LLR in nats

Descriptor
----------

A descriptor is one 32-byte beat, eight little-endian 32-bit words, word 0 at
the lowest address. Reserved fields are ignored.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 3:0
     - ``OPCODE``
     - 1 decode, 2 encode, anything else ILLEGAL
   * - 0
     - 5:4
     - ``CARRIER``
     - carrier 0 to 3
   * - 0
     - 7:6
     - ``MODULATION``
     - 0 QPSK, 1 16QAM, 2 64QAM, 3 256QAM (``Qm`` = 2, 4, 6, 8)
   * - 0
     - 9:8
     - ``RV``
     - redundancy version
   * - 0
     - 10
     - ``NDI``
     - new-data indicator
   * - 0
     - 31:16
     - ``TAG``
     - for the host, ignored by the block
   * - 1
     - 10:0
     - ``HARQ_PROC``
     - HARQ process
   * - 1
     - 25:16
     - ``SUBFRAME``
     - air subframe number
   * - 1
     - 29:26
     - ``SEED_IDX``
     - scrambling seed table entry
   * - 2
     - 6:0
     - ``RB_START``
     - first resource block
   * - 2
     - 14:8
     - ``NUM_RB``
     - M
   * - 2
     - 26:16
     - ``ZC_ROOT``
     - q
   * - 2
     - 31:28
     - ``N_CS``
     - cyclic shift
   * - 3
     - 17:0
     - ``TB_SIZE``
     - transport block bits without CRC
   * - 4
     - 31:0
     - ``DEADLINE``
     - value of ``TIME`` after which the job is LATE
   * - 5
     - 31:0
     - ``OUT_ADDR_LO``
     - output address, bits 31:0
   * - 6
     - 7:0
     - ``OUT_ADDR_HI``
     - output address, bits 39:32
   * - 6
     - 15:8
     - ``IN_ADDR_HI``
     - encode input address, bits 39:32
   * - 7
     - 31:0
     - ``IN_ADDR_LO``
     - encode input address, bits 31:0

A descriptor is ILLEGAL, and is completed at once without taking a job slot,
touching its HARQ process or issuing any other bus request, when any of these
holds:

* ``OPCODE`` is neither decode nor encode, or is encode in a build without the
  encoder;
* ``MODULATION`` is 256QAM in a build without 256QAM;
* the carrier is not enabled in ``CAR_CTRL``;
* ``NUM_RB`` is not of the form ``2^a*3^b*5^c`` from 1 to 100, or
  ``RB_START + NUM_RB > 100``;
* ``ZC_ROOT`` is 0 or not below ``N_ZC``, or ``N_CS > 11``;
* ``TB_SIZE`` is below 8 or not a multiple of 8, or segmentation gives
  ``C > 32``;
* any code block has ``E_r > 96*(K_r + 4)``;
* ``OUT_ADDR`` (or ``IN_ADDR`` of an encode job) is not 32-byte aligned;
* the HARQ region of the process does not fit: ``C * 14336 > HARQ_STRIDE`` or
  ``(HARQ_PROC + 1) * HARQ_STRIDE > HARQ_SIZE``;
* the process is VALID with the same ``NDI`` and another ``TB_SIZE``.

A descriptor whose process is owned by another job completes at once with
PROCESS_BUSY and touches nothing. Every rule above except the last is checked
before the process is looked up, so a descriptor that breaks one of them
completes ILLEGAL even when its process is owned. The last rule is checked
only on a process that no job owns, so PROCESS_BUSY takes precedence over it.

An encode descriptor is checked by the same rules except those on
``RB_START``, ``ZC_ROOT``, ``N_CS`` and the HARQ process, because an encode job
does not use them. It never completes with PROCESS_BUSY.

Completion
----------

A completion is one 32-byte beat.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
     - meaning
   * - 0
     - 3:0
     - ``STATUS``
     - status code
   * - 0
     - 13:8
     - ``SLOT``
     - job slot used (0 for a job rejected before admission)
   * - 0
     - 31:16
     - ``DESC_INDEX``
     - descriptor ring index (with wrap bit) of the job
   * - 1
     - 6:0
     - ``FLAGS``
     - flags below
   * - 2
     - 10:0
     - ``HARQ_PROC``
     - from the descriptor
   * - 2
     - 25:16
     - ``SUBFRAME``
     - from the descriptor
   * - 3
     - 31:0
     - ``CB_CRC_OK``
     - bit ``r`` set when code block ``r`` passed its CRC
   * - 4
     - 7:0
     - ``NUM_CB``
     - C
   * - 4
     - 23:16
     - ``MAX_ITER``
     - largest iteration count of any code block, where an early stop after
       the first half of an iteration counts that iteration
   * - 5
     - 15:0
     - ``NOISE_VAR``
     - noise variance estimate, RE-store units squared, saturated
   * - 5
     - 31:16
     - ``TIMING_OFFSET``
     - timing-offset estimate, signed, 1/16 sample
   * - 6
     - 31:0
     - ``FINISH_TIME``
     - ``TIME`` when the completion was queued

The ``TAG`` of the descriptor is not repeated; the host matches completions by
``DESC_INDEX``. The host posts a descriptor only after it has read the
completion of the descriptor posted ``2^(n+1)`` before it, with ``2^n``
entries in the descriptor ring, so that a ``DESC_INDEX`` names one job.
``DESC_INDEX`` holds the 13-bit ring
index (see Rings), so its bits 31:29 are 0. Bits not listed in the table, and
all of word 7, are written as 0.

The fields that carry a value depend on how the job ended. A field marked 0 is
written as 0.

.. list-table::
   :header-rows: 1

   * - field
     - descriptor rejected (ILLEGAL, PROCESS_BUSY, DESC_ERROR)
     - decode job killed, OUTPUT_ERROR included
     - decode job ended by its result (OK, CRC_FAIL)
   * - ``STATUS``, ``DESC_INDEX``, ``FINISH_TIME``
     - set
     - set
     - set
   * - ``SLOT``
     - 0
     - job slot
     - job slot
   * - ``HARQ_PROC``, ``SUBFRAME``
     - from the descriptor, 0 for DESC_ERROR
     - from the descriptor
     - from the descriptor
   * - ``NUM_CB``
     - 0
     - C
     - C
   * - ``FLAGS``
     - RETRIED only
     - as they occurred, ALL_ZERO 0
     - as they occurred
   * - ``CB_CRC_OK``, ``MAX_ITER``
     - 0
     - 0
     - from the decode
   * - ``NOISE_VAR``, ``TIMING_OFFSET``
     - 0
     - the estimates if the front end made them before the kill, else 0
     - the estimates

The fields of an encode job are given in section Encode jobs.

``NOISE_VAR`` and ``TIMING_OFFSET`` are the estimates defined in "Front-end
formats", section Estimation. Against that definition evaluated in double
precision on the received elements, ``NOISE_VAR`` lies within 3 units or 4 % of
the value, whichever is larger. At carrier levels from 6 dB below to 6 dB above
the nominal level, ``TIMING_OFFSET`` lies within 2 steps (1/8 sample) for ``M``
of 6 and more and within 6 steps (3/8 sample) for ``M`` of 5 and less, where
``C`` sums only ``24M - 2`` products. The margin covers the rounding of the FFT
output to whole RE-store units, the FFT's own arithmetic and the fixed-point
arithmetic of the estimator.

Without early stop every decoded code block runs the full iteration cap, so
``MAX_ITER`` of a decoded job equals the cap that was set in ``DEC_CTRL`` when
its code blocks were decoded.

.. list-table::
   :header-rows: 1

   * - code
     - status
     - meaning
   * - 0
     - OK
     - TB CRC passed
   * - 1
     - CRC_FAIL
     - TB CRC failed, or a code block had no non-zero soft value
   * - 2
     - ILLEGAL
     - rejected by validation
   * - 3
     - PROCESS_BUSY
     - process owned by another job
   * - 4
     - DESC_ERROR
     - bus error on the descriptor read
   * - 5
     - FRONT_END_ERROR
     - the subframe was marked bad by ingress
   * - 6
     - LATE
     - deadline passed, or the subframe was no longer in the RE store
   * - 7
     - DECODER_TIMEOUT
     - watchdog
   * - 8
     - PARITY_ERROR
     - parity error in a soft-value memory
   * - 9
     - OUTPUT_ERROR
     - bus error on an output write
   * - 10
     - ABORTED
     - carrier abort
   * - 11
     - INPUT_ERROR
     - bus error on the transport-block read of an encode job

.. list-table::
   :header-rows: 1

   * - flag bit
     - name
     - meaning
   * - 0
     - FETCH_ERROR
     - a HARQ read returned an error; the block was decoded uncombined
   * - 1
     - WRITE_ERROR
     - a HARQ write-back returned an error; the process was invalidated
   * - 2
     - NO_STORED_DATA
     - NEW mode on an EMPTY process whose stored NDI equals the descriptor's
   * - 3
     - RETX
     - at least one code block of the job was combined with the stored buffer;
       a code block counts as combined once its combine pass has ended, so a job
       killed during the combine pass of its first block reports RETX clear
   * - 4
     - DISABLED
     - the process was disabled; nothing was read or written
   * - 5
     - RETRIED
     - this completion needed more than one write
   * - 6
     - ALL_ZERO
     - a code block had no non-zero soft value and was reported failed

A job gets one status. A descriptor whose read returned an error completes
DESC_ERROR, and any other rejected descriptor takes ILLEGAL or PROCESS_BUSY in
the order of the checks given in section Descriptor. An admitted job takes the
status of the first kill request registered for it, or of its result when that
is reported first, and a later event does not change it. A passed deadline
counts once the deadline sweep has registered its kill request (Completion
bound). Kill requests for one job that are registered at the same clock edge
rank in this order: ABORTED, FRONT_END_ERROR, PARITY_ERROR of the staging
memory, the decoder's own report (DECODER_TIMEOUT before PARITY_ERROR),
OUTPUT_ERROR, then LATE. A kill request registered at the clock edge at which
the job's result is reported decides the status over that result. A decode job
whose output write is answered with an error is ended by a kill request with
status OUTPUT_ERROR (see Decoded output), so a decode job ended by its result
is CRC_FAIL when its TB CRC failed or ALL_ZERO is set, else OK. An encode job ended
by the encoder is INPUT_ERROR or OUTPUT_ERROR after its first bus error on a
read or on a write, INPUT_ERROR when both come in one cycle, and OK otherwise.

Rings
-----

The descriptor ring and the completion ring each have ``2^n`` entries of 32
bytes (``n`` from 1 to 12 in ``*_SIZE``) at a 32-byte aligned base. Indices
run from 0 to ``2^(n+1) - 1``; bit ``n`` is the wrap bit. A ring is empty when
producer equals consumer and full when they differ only in the wrap bit.

The host writes ``DESC_PROD`` and ``CPL_CONS``; the block writes ``DESC_CONS``
and ``CPL_PROD``. While ``CTRL.ENABLE`` is set and a job slot is free, the block
reads descriptors in ring order, one 32-byte read each, and advances
``DESC_CONS`` after each read returns. A read that returns an error consumes
the entry and completes it as DESC_ERROR with ``SLOT`` 0, and the job takes no
slot and touches no process. Clearing ``CTRL.ENABLE`` stops new reads. The
reads already issued, at most four, still return, advance ``DESC_CONS`` and
are admitted or rejected as usual.

Completions take ring entries in the order in which they are queued, each the
entry after the previous one. A rejected descriptor is queued as it is
rejected. A job is queued by the completion builder, which takes one job at a
time once the job has ended and no unit holds its slot, round-robin by slot
number from the slot it took last (Order of service at 64 slots). A rejection
and a job that wait together are queued alternately. Jobs that end close
together can therefore take entries in another order than the one in which
they ended. A completion is written only while its entry does not hold a
completion that the host has not consumed. The writer holds up to four
completions and their writes can be outstanding together, so an entry past
``CPL_PROD`` may already hold its completion, or be written again after an
error. ``CPL_PROD`` advances in ring order, over an entry only after the
write of that entry was answered OKAY, and the host reads only the entries
from ``CPL_CONS`` up to ``CPL_PROD``. A write answered with an error is
repeated up to four times, five writes in all. When the fifth fails, the
completion ring halts with every held completion kept, ``STATUS.CPL_HALTED``
and ``IRQ_STATUS.CPL_HALT`` are set, and ``CTRL.RESUME`` restarts the writes
of the held completions. A completion whose fifth write failed then starts a
new count of five, and the other held completions keep their counts. ``RESUME``
written while the ring is not halted has no effect. A ``RESUME`` write whose
``BVALID`` is first asserted in the cycle in which a fifth write of a held
completion fails has no effect either, and the ring stays halted until the
next ``RESUME``. A write fails in the cycle in which its error response is
taken at the master port.

The base and size registers of both rings must be written before
``CTRL.ENABLE`` is first set after reset, with ``n`` from 1 to 12. The indices
``DESC_CONS`` and ``CPL_PROD`` are cleared only by reset, so a later change of
a size is not supported. A base may also be changed later, while
``CTRL.ENABLE`` is clear and every posted descriptor has its completion
published, and the next entry then uses the new base.

A completion is written only after every output write and HARQ write-back of
the job has been acknowledged.

Job flow and ordering
---------------------

An admitted decode job takes a job slot and acquires its HARQ process. It
waits until the RE store holds its whole subframe, then jobs enter the front
end one at a time, oldest subframe end first and in ring order among jobs of
one subframe. From the front end on, code blocks stay in order. Completions
are written in the order in which they are queued (see Rings).

The RE store keeps the two newest subframes of each carrier. A job whose
subframe is older than both is LATE at once. ``SUBFRAME`` is compared modulo
1,024: a job whose subframe is 2 to 511 behind the carrier's newest is LATE,
and one that is ahead, or 512 away, waits. A job waits until the front end
picks it for its pass, oldest subframe end first. For a job that is waiting,
the event that makes it LATE is the store of the first symbol of a newer
subframe into the slots its subframe would use, which follows the arrival of
that symbol by the FFT latency. From the pick on, the RE store ends the job LATE
only when a symbol that it reads has been overwritten.

``DEADLINE`` is compared with ``TIME`` every 64 cycles or less: the job is LATE
once ``(TIME - DEADLINE) mod 2^32`` is from 1 to ``2^31 - 1``. A late job is
killed wherever it is. A killed job's work is discarded, its HARQ process is
invalidated and released, and its completion is written within 4,000 cycles of
the event that ended it. A HARQ fetch or write-back error does not end the job;
its completion is written at most 4,000 cycles later than without the error.
No other job's output changes in any of these cases.

A parity error is found when a job reads a soft-value memory entry whose parity
does not match. That job completes PARITY_ERROR, its process is invalidated and
released and ``IRQ_STATUS.PARITY`` is set. Other jobs, including one whose code
blocks are in the front end or decoder at the time, are not affected. An entry
written under ``PARITY_INJECT`` therefore poisons the job that wrote it, which
is the next job to reach that memory when the injection is armed while the
memory is idle.

Decoder capacity
~~~~~~~~~~~~~~~~

The decoder runs ``P`` engines on a code block, the largest power of two up
to ``N_ENGINES`` that divides ``K`` and leaves ``M = K/P`` of at least 32
steps per engine. A ``QPP`` entry is contention-free at ``P`` when, for every
``t`` from 0 to ``M - 1``, the values ``floor(pi(jM + t) / M)`` for ``j`` from
0 to ``P - 1`` are all different.

A code block holds the turbo decoder for the number of cycles below when
blocks of one size follow each other at six iterations without early stop.
The figures are the steady-state spacing of block completions at the decoder,
measured by ``make unit T=tdec``. The 400 Mb/s rating allows at most 6,134
cycles at K = 6,144.

.. list-table::
   :header-rows: 1

   * - K
     - engines
     - cycles per block
   * - 40
     - 1
     - 1,335
   * - 64
     - 2
     - 1,623
   * - 136
     - 4
     - 1,661
   * - 256
     - 8
     - 1,623
   * - 528
     - 16
     - 1,626
   * - 1,024
     - 16
     - 2,007
   * - 2,048
     - 16
     - 2,779
   * - 4,096
     - 16
     - 4,223
   * - 6,144
     - 16
     - 5,703

Kill path
~~~~~~~~~

Inside the block a job is ended by the kill path of ``mh_ctl``. In the cycle
in which ``o_kill_valid`` names a slot, the slot's bit of ``o_killed`` is set,
and it stays set until a new job is admitted into the slot. A slot is admitted
again only after every unit has released it. Every unit discards the killed
job's work in the cycle of the kill and waits only for the bus requests that it
has already issued.

The kill and the killed job's decoded beats may reach ``mh_crc`` in either
order, and ``mh_crc`` does not rely on the decoder to stop them. A beat of a
killed slot that arrives after the kill is discarded as if it had
been there at the kill. ``mh_crc`` receives ``o_killed`` as ``i_killed`` and
counts a slot as killed in a cycle in which its ``i_killed`` bit is set or
``i_kill_valid`` names it. Its rules are these.

.. list-table::
   :header-rows: 1

   * - case
     - ``mh_crc``
   * - a decoded beat of a killed slot at the input
     - taken (``o_bits_ready`` high) and discarded, whatever came before it
   * - beats of the slot inside the unit at the kill
     - discarded in that cycle, and no burst is issued for them
   * - a burst of the slot issued before the kill
     - completed and answered, with no result
   * - the job result
     - ``o_res_valid`` never names a slot that was killed in the cycle before
   * - the busy bit
     - never set again while the slot is killed. It clears once the bursts
       issued before the kill have been answered and the discarded bursts have
       left the four-entry burst queue.

The beats, bursts and results of other jobs do not change, also when their
beats directly follow the killed job's.

An output write error is the one kill that starts in ``mh_crc``. When a write
response other than OKAY arrives for a burst of a slot that is not killed,
``mh_crc`` raises ``o_err_valid`` with the slot in ``o_err_slot`` for one
cycle, in the cycle after the response. It raises it once for the job, and
``mh_ctl`` registers it at ``i_out_err_valid`` and ``i_out_err_slot`` like its
other kill sources, with reason OUTPUT_ERROR. No burst of the slot is issued
in the cycle of the error response. From the next cycle until the kill
arrives, ``mh_crc`` treats the slot as killed by the rules above and holds the
slot's busy bit.

.. list-table::
   :header-rows: 1

   * - case
     - ``mh_crc`` after an error response
   * - a burst of the slot not yet issued in the cycle of the response
     - never issued, its beats are discarded
   * - a burst of the slot issued before the response
     - completed and answered
   * - a later error response of the same job
     - no second request
   * - the job result
     - never reported, also when the error answers the job's last burst
   * - the busy bit
     - set until the kill arrives, and then as for any killed slot

Completion bound
~~~~~~~~~~~~~~~~

A job ends at the first of these events: its deadline passes, a newer
subframe is stored over the subframe that it waits for, a kill request for it
is registered in ``mh_ctl`` (two cycles after a carrier abort, a bad subframe,
a parity error, or an error, output error or late report at the ports), or
``mh_crc`` or ``mh_enc`` reports its result. From then on the job passes
through the stages below, in this order, and each stage ends within the cycles
given. The table counts only the cycles that ``mh_ctl`` spends itself. The
cycles in which it waits on another unit, on the process table, on the bus or
on the host are listed beside each stage and added to it.

.. list-table::
   :header-rows: 1

   * - stage
     - from
     - to
     - own cycles
     - waits added
   * - deadline sweep
     - deadline passed, or subframe overwritten
     - kill request
     - N + 1
     - none
   * - kill
     - kill request
     - kill sent on the kill path
     - N + 4
     - the job's own hand-over to ``mh_chest`` and ``mh_rrec``, at most H
   * - unit release
     - kill sent, or result reported
     - taken by the completion builder
     - 3 + (N - 1) x 8
     - the job's busy bit, at most K; one release wait of at most R per job
       taken ahead of it; a full completion queue
   * - completion builder
     - taken
     - completion queued
     - 7
     - one release wait of at most R; a full completion queue
   * - completion writer
     - queued
     - written (``CPL_PROD`` passes it)
     - (j + 1 + e) x 8
     - bus waits; a ring held full by the host; a halted ring

N is the number of job slots. H, K and R are the bounds that the other units
must keep. H is the number of cycles by which a job's hand-over to
``mh_chest`` and ``mh_rrec`` can delay its kill. A job killed while it is
offered to either unit is withdrawn from that offer in the cycle its kill goes
out, whether or not the other unit has taken it, so a unit that holds off an
offer never delays a kill. A unit that takes a job sees the job's kill no
earlier than two cycles after the take, because the slot is locked in the take
cycle, so H is at most 2. K is the number of cycles after the kill
or the result in which a unit may still show the job's slot busy. R is the
number of cycles the process table may hold off a release. The completion
queue is full only while the completion writer holds four completions.

In the writer stage, j is the number of completions queued or held ahead of
the completion (at most 7, four in the queue and four in the writer), and e is
the number of write responses other than OKAY that arrive while it waits. The
writer publishes an entry or receives an error response within 8 own cycles of
the last one while it holds or is offered a completion, so the completion is
written after at most j + 1 publishes and e error responses. A write answered
with an error is repeated. A bus wait is a cycle in which the completion
address or data beat is offered and not taken, or a write waits for its
response. With A, W and B the bus bounds on these three waits per write, the
writer stage adds at most (j + 4 + e) x (A + W + B) bus-wait cycles, because
at most three completions behind it can have writes under way at the same
time. A ring held full by the host is the one wait without a bound. The writer
counts its bound only in cycles in which the ring has room for the oldest held
completion and the ring is not halted, and a halted ring waits for ``RESUME``.

A completion is therefore written within

  (N + 1) + (N + 4) + (3 + (N - 1) x 8) + 7 + 64 = 10 N + 71

own cycles of the end of its job when no write is answered with an error, plus
H + K + N x R, the cycles with a full completion queue, the bus waits and the
cycles in which the host holds the ring full. For N = 2 this gives 91 cycles.
For N = 64 it gives 711 cycles (647 to the queue), subject to the order of
service below, which raises the kill stage to 80 cycles and the total to 723.

Order of service at 64 slots
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The kill path serves the lowest-numbered slot first, the completion builder
takes finished slots round-robin from the slot it served last, and admission
fills the lowest free slot. The N + 4 and 3 + (N - 1) x 8 figures count every
other job once. With two slots that holds, because a slot
freed by the builder is not refilled before the builder is idle again, and the
proofs show it. With more slots, a job can be passed a second time by a job
admitted after it into a lower slot. ``mh_ctl_admit`` admits at most one job
in every 7 cycles (states ADMIT, IDLE, CHECK, SEG, SEG_WAIT, GEOM and
GEOM_CHECK), which bounds the extra jobs as follows.

Kill stage. The kill path sends one kill in every cycle in which a request is
waiting and not held by a hand-over, so a request waits N + 4 own cycles plus
one cycle for each job admitted into a lower slot during its wait. A wait of T
cycles contains at most ceil((T + H) / 7) admissions, so T <= N + 4 +
ceil((T + H) / 7). For N = 64 and H = 0 this gives T <= 80 cycles, 12 more
than N + 4.

Unit-release stage. The builder searches the finished slots from the one
after the slot it served last and wraps around, so every other finished slot
is served at most once ahead of a waiting job, whatever is admitted meanwhile,
and 3 + (N - 1) x 8 holds, 507 own cycles for N = 64. The proof at two slots
cannot tell the round-robin order from a lowest-first order, so the order is
checked at 64 slots in simulation only (``a_release_bound`` in ``mh_ctl``).

Evidence
^^^^^^^^

The deadline sweep, kill, unit-release and builder figures are proved for
N = 2 (Formal proofs, section Results). The sweep figure holds for both of its
events. For an overwritten subframe it is counted from the cycle in which the
newest subframe that ``mh_chest`` reports for the carrier is 2 to 511 ahead of
the job's, which comes before the first store of the newer subframe, and it
applies to a job that has not been dispatched. The sweep proof
(``make -C dv/formal ctl_bound``) proves the figure for both events, and its
cover task reaches a wait of the full N + 1 cycles for an overwritten
subframe. Both events are asserted in every simulation (``a_sweep_bound`` and
``a_overwrite_bound`` in ``mh_ctl``). The writer's 8-cycle step is proved on
``mh_ctl_cpl`` alone for rings of 2 and 4,096 entries with no bound on the
bus, and it is asserted in every simulation (``a_write_step`` in
``mh_ctl_cpl``). The total is the sum of the stages. No proof counts the whole
path of one job. The bounds that the proofs assume of the other units are
shown as follows.

.. list-table::
   :header-rows: 1

   * - bound
     - assumed in the proofs
     - shown by
   * - H, hand-over to ``mh_chest`` and ``mh_rrec``
     - 1 cycle
     - ``make unit T=ctl`` (offer withdrawal case) sweeps a kill across the
       cycle in which a held offer is taken: the offer is withdrawn in the
       kill cycle, or the job is taken and its kill follows two cycles later.
   * - K, busy bit after the kill or result
     - 1 cycle
     - ``make unit T=crc`` requires the slot of a killed job to clear within
       200 cycles of its last write response. The other units have no figure.
   * - R, process table release
     - 1 cycle
     - no test or proof. ``mh_harq_table`` holds off a release only while its
       write stage holds an access or an error mark waits in its four-entry
       queue. Once a release is accepted, the lock proof shows the entry
       unlocked within 3 cycles.
   * - A, W and B, bus
     - none in the writer-step proof, which does not count bus waits
     - ``mh_bus`` is proved to return responses in the next cycle. Its
       arbitration is bounded in grants (Master port arbitration), not in
       cycles, and the memory latency has no bound of its own.

The recovery figures of the top-level error cases (``make top``) show the whole
chain, from each injected event to the completion, within the 4,000 cycles
that the specification allows.

Encode jobs
-----------

An encode job reads its transport block from ``IN_ADDR`` and writes the
rate-matched bits to ``OUT_ADDR`` (see Decoded output). It uses ``CARRIER``,
``MODULATION``, ``RV``, ``NUM_RB``, ``TB_SIZE``, ``DEADLINE``, ``OUT_ADDR`` and
``IN_ADDR``, and ``G``, the segmentation and ``E_r`` follow from them as for a
decode job. ``NDI``, ``SEED_IDX``, ``RB_START``, ``ZC_ROOT`` and ``N_CS`` are
ignored, and ``HARQ_PROC`` and ``SUBFRAME`` are only returned in the
completion.

An admitted encode job takes a job slot but no HARQ process, and it does not
wait for a subframe. Encode jobs reach the encoder in ring order, and a decode
job never waits for an encode job. A bad or stale subframe never ends an
encode job. The deadline and ``ABORT`` of its carrier end it as they end a
decode job, with LATE or ABORTED and the same 4,000-cycle bound. A waiting
encode job is handed to the encoder within 4 cycles while the encoder and the
job record memory in ``mh_ctl`` are free, unless a kill comes first. This is
proved at four job slots (Formal proofs, section Results).

.. list-table::
   :header-rows: 1

   * - completion field
     - encode job
   * - ``STATUS``
     - OK, INPUT_ERROR, OUTPUT_ERROR, LATE or ABORTED
   * - ``NUM_CB``
     - C
   * - ``HARQ_PROC``, ``SUBFRAME``
     - from the descriptor
   * - ``FLAGS``
     - RETRIED only
   * - ``CB_CRC_OK``, ``MAX_ITER``, ``NOISE_VAR``, ``TIMING_OFFSET``
     - 0

The completion is written after every output write of the job has been
acknowledged, and after every read of it has returned.

HARQ processes
--------------

Each process entry holds its state (EMPTY or VALID), owner, ``NDI``,
``TB_SIZE``, a disabled flag and an error mark. After reset every entry is
EMPTY, not owned, not disabled and with ``NDI`` 0. A decode job acquires its
process at admission:

.. list-table::
   :header-rows: 1

   * - entry at acquire
     - outcome
     - fetch
     - write-back
   * - owned by another job
     - PROCESS_BUSY
     -
     -
   * - disabled
     - DISABLED mode
     - no
     - no; EMPTY at release
   * - EMPTY, or VALID with another ``NDI``
     - NEW mode
     - no
     - yes
   * - VALID, same ``NDI``, same ``TB_SIZE``
     - RETX mode
     - yes
     - yes
   * - VALID, same ``NDI``, other ``TB_SIZE``
     - ILLEGAL
     -
     -

At release, a NEW or RETX job leaves the entry VALID with its ``NDI`` and
``TB_SIZE``, unless the job was killed, a write-back failed or the entry was
marked for invalidation, in which case it is EMPTY with the job's ``NDI``. A
DISABLED job leaves it EMPTY with its ``NDI`` and ``TB_SIZE`` unchanged. The
process is released only after all its write-back responses have returned. A
NEW acquire stores the job's ``NDI`` and ``TB_SIZE`` in the entry. While a NEW
job owns an entry, the entry is EMPTY, so ``PROC_STATUS.VALID`` reads 0 from
the acquire until the release. An EMPTY entry keeps the ``TB_SIZE`` stored
last, 0 after reset.

Host commands in ``PROC_CMD`` act on one entry:

.. list-table::
   :header-rows: 1

   * - command
     - entry not owned
     - entry owned by a job
   * - read (0)
     - returns the entry in ``PROC_STATUS``
     - the same
   * - flush (1)
     - EMPTY
     - marked for invalidation; EMPTY at release; the job keeps its mode
   * - disable (2)
     - disabled and EMPTY
     - disabled and marked for invalidation; the job keeps its mode
   * - enable (3)
     - not disabled
     - not disabled; the mark stays

A flush or disable followed by enable while a job owns the entry therefore
still leaves the entry EMPTY, so the next job with the same ``NDI`` runs as
NEW with NO_STORED_DATA.

When a command has been carried out, ``PROC_STATUS.BUSY`` clears,
``IRQ_STATUS.PROC_DONE`` is set and ``PROC_STATUS`` and ``PROC_TB_SIZE`` show
the entry as the command left it. A read therefore shows the entry unchanged,
and flush, disable and enable show their result.

Acquires reach the process table in descriptor ring order. A host command is
ordered against them where it reaches the table, so a flush written after a
retransmission was admitted marks the entry for invalidation and does not
change that job's mode. Requests that reach the table in the same cycle are
taken in this order: an error mark from a HARQ fetch, a release, an acquire,
then a host command. A job releases its process before its completion is
queued, so a descriptor or command that the host writes after reading the
completion finds the entry released. NDI must be toggled for a new transport
block against the last job of the process that was granted; a job rejected with
PROCESS_BUSY or ILLEGAL does not count, because the process never saw it. A
host that toggles NDI twice while one of the two jobs is rejected makes a new
block look like a retransmission of the stored one, and the block cannot tell.

A HARQ fetch error marks the entry (``error mark``), abandons the combine pass
of that code block, decodes the block from the new transmission alone and
runs the rest of the job as NEW. A write-back error lets the decode finish and
invalidates the entry at release. The error mark is cleared by the next NEW
acquire.

HARQ buffer layout
------------------

Code block ``r`` of process ``p`` is stored at ``HARQ_BASE + p*HARQ_STRIDE +
r*14336``. ``HARQ_BASE`` and ``HARQ_STRIDE`` are multiples of 512 bytes. The
area holds ``ceil((K+4)/14)`` beats. Beat ``n`` holds trellis steps ``14n`` to
``14n+13``: step ``14n+j`` takes bits ``18j+17:18j``, with its ``d0`` soft
value in the low 6 bits, then ``d1``, then ``d2``. Bits 255:252 are 0, as are
steps past ``K+3``. A stored value is the saturated sum of every transmission
combined since the process became VALID.

Decoded output
--------------

Decoded TB bits are written from ``OUT_ADDR`` as ``TB_SIZE/8`` bytes, TB bit
``8j`` in bit 7 of byte ``j``. Byte ``j`` sits in byte lane ``j mod 32`` of
beat ``j/32``; the last beat has write strobes for the bytes written only. The
TB CRC, code block CRCs and fillers are not written. The bytes are written
whatever the CRC outcome. A job killed before its decode writes none, and a
job killed later may leave written the bytes of the bursts issued before its
kill. An error response to an output write of a decode job kills the job with
status OUTPUT_ERROR. No burst of the job is issued from the cycle of that
response on, so the bytes of its later bursts are not written, and its
completion is written once every write it issued before the response has been
answered. Its process is invalidated as for any killed job, so a retransmission
to it runs NEW.

Encode jobs write the ``G`` rate-matched bits (before scrambling) from
``OUT_ADDR`` in the same bit order, reading the TB bytes from ``IN_ADDR`` in
the layout of decoded output.

Registers
---------

All registers are 32 bits at 32-bit aligned byte addresses. Access types are
RW, RO, W (write only, reads 0), W1C (write one to clear) and W1S (write one
to start, reads 0). Unused bits read 0, address bits 1:0 are ignored and no
read has a side effect. A read of an unmapped address returns 0 with OKAY, and
a write to it or to an RO register is ignored.

The slave serves one write and one read at a time, and takes a write when its
address and data are both valid. Every response is OKAY. Write strobes select
the bytes that a write changes, and a W1C or W1S bit acts only when its byte
is strobed. A write to ``PROC_CMD`` starts a command whatever its strobes,
with the bits of unstrobed bytes taken as 0. In the table, ``c`` is the
carrier (0 to 3).

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D484244
     - identification
   * - 0x0004
     - ``BUILD``
     - RO
     - 0x400B1003 in the default build
     - bit 0 ``ENABLE_256QAM``, bit 1 ``ENABLE_ENC``, bits 12:8 ``N_ENGINES``, bits 23:16 log2 of ``N_PROCESSES``, bits 31:24 ``N_JOB_SLOTS``
   * - 0x0008
     - ``CTRL``
     - RW, W1S
     - 0
     - bit 0 ``ENABLE`` (RW, admission), bit 1 ``RESUME`` (W1S)
   * - 0x000C
     - ``STATUS``
     - RO
     - 0x00000004
     - bit 0 ``INIT_DONE``, bit 1 ``CPL_HALTED``, bit 2 ``IDLE`` (no job in a slot; descriptors in fetch or admission and completions not yet written do not count)
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 ``CPL``, bit 1 ``CPL_HALT``, bit 2 ``OVERRUN``, bit 3 ``UNDERRUN``, bit 4 ``PARITY``, bit 5 ``PROC_DONE``, bit 6 ``DESC_ERROR``
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one bit per cause
   * - 0x0018
     - ``TIME``
     - RO
     - 0
     - free-running cycle counter, wraps at 2^32
   * - 0x001C
     - ``QUEUE_LEVEL``
     - RO
     - 0
     - bits 6:0 job slots occupied (0 to 64), bits 9:8 staging slots in use (0 to 2), bits 13:12 decoder input buffers in use (0 to 2), bits 18:16 completions queued ahead of the completion writer (0 to 4)
   * - 0x0020
     - ``DESC_BASE_LO``
     - RW
     - 0
     - descriptor ring base, bits 31:5 (bits 4:0 read 0)
   * - 0x0024
     - ``DESC_BASE_HI``
     - RW
     - 0
     - bits 7:0, base bits 39:32
   * - 0x0028
     - ``DESC_SIZE``
     - RW
     - 1
     - bits 3:0, ``n`` for ``2^n`` entries
   * - 0x002C
     - ``DESC_PROD``
     - RW
     - 0
     - bits 12:0, producer index with wrap bit
   * - 0x0030
     - ``DESC_CONS``
     - RO
     - 0
     - bits 12:0, consumer index with wrap bit
   * - 0x0034
     - ``CPL_BASE_LO``
     - RW
     - 0
     - completion ring base, bits 31:5
   * - 0x0038
     - ``CPL_BASE_HI``
     - RW
     - 0
     - bits 7:0
   * - 0x003C
     - ``CPL_SIZE``
     - RW
     - 1
     - bits 3:0
   * - 0x0040
     - ``CPL_PROD``
     - RO
     - 0
     - bits 12:0, producer index with wrap bit
   * - 0x0044
     - ``CPL_CONS``
     - RW
     - 0
     - bits 12:0, consumer index with wrap bit
   * - 0x0050
     - ``HARQ_BASE_LO``
     - RW
     - 0
     - bits 31:9
   * - 0x0054
     - ``HARQ_BASE_HI``
     - RW
     - 0
     - bits 7:0
   * - 0x0058
     - ``HARQ_STRIDE``
     - RW
     - 0
     - bytes per process, bits 23:9
   * - 0x005C
     - ``HARQ_SIZE``
     - RW
     - 0
     - bytes in the HARQ window, bits 31:9 (window from ``HARQ_BASE``)
   * - 0x0060
     - ``PROC_CMD``
     - W
     - 0
     - bits 10:0 process, bits 13:12 command; a write starts the command
   * - 0x0064
     - ``PROC_STATUS``
     - RO
     - 0
     - bit 0 ``BUSY``, bit 1 ``VALID``, bit 2 ``OWNED``, bits 8:3 owner slot, bit 9 ``NDI``, bit 10 ``DISABLED``, bit 11 ``ERROR_MARK``, bit 12 ``INVALIDATE``
   * - 0x0068
     - ``PROC_TB_SIZE``
     - RO
     - 0
     - bits 17:0, ``TB_SIZE`` of the entry of the last process command
   * - 0x0070
     - ``DEC_CTRL``
     - RW
     - 0x00010606
     - bits 3:0 iteration cap (1 to 15, 0 reads back as 1), bits 11:8 extrinsic scale in eighths, bit 16 early stop; reset value: cap 6, scale 6, early stop on
   * - 0x0074
     - ``DEC_WATCHDOG``
     - RW
     - 0x000FFFFF
     - bits 19:0, cycles allowed for one code block in the decoder
   * - 0x0078
     - ``PARITY_INJECT``
     - RW
     - 0
     - bits 1:0 memory (0 staging, 1 decoder input, 2 extrinsic, 3 none), bit 8 armed. A write with bit 8 set arms one injection in memory 0, 1 or 2, and the next write of that memory stores flipped parity and clears bit 8. Memory 3 arms nothing (Concurrent requests).
   * - 0x0080 + 0x20*c
     - ``CAR_CTRL``
     - RW, W1S
     - 0
     - bit 0 ``ENABLE``, bit 1 ``ABORT`` (W1S)
   * - 0x0084 + 0x20*c
     - ``CAR_CP``
     - RW
     - 0x009000A0
     - bits 8:0 ``CP_LONG``, bits 24:16 ``CP_SHORT``
   * - 0x0088 + 0x20*c
     - ``CAR_TOFF``
     - RW
     - 0
     - bits 10:0, signed ``TOFF``
   * - 0x008C + 0x20*c
     - ``CAR_NCO``
     - RW
     - 0
     - ``NCO_FREQ``
   * - 0x0090 + 0x20*c
     - ``CAR_GAP``
     - RW
     - 0x0100
     - bits 15:0, underrun gap in cycles
   * - 0x0094 + 0x20*c
     - ``CAR_STATUS``
     - W1C
     - 0
     - bit 0 ``OVERRUN``, bit 1 ``UNDERRUN``
   * - 0x0098 + 0x20*c
     - ``CAR_SUBFRAME``
     - RO
     - 0
     - bits 9:0 last subframe number loaded from a marker, bit 16 set by the first marker received while the carrier is enabled, cleared only by reset
   * - 0x0100
     - ``STAT_JOBS``
     - RO
     - 0
     - completions written
   * - 0x0104
     - ``STAT_CRC_FAIL``
     - RO
     - 0
     - completions with CRC_FAIL
   * - 0x0108
     - ``STAT_KILLED``
     - RO
     - 0
     - completions with status FRONT_END_ERROR, LATE, DECODER_TIMEOUT, PARITY_ERROR, OUTPUT_ERROR, ABORTED or INPUT_ERROR
   * - 0x010C
     - ``STAT_CB``
     - RO
     - 0
     - code blocks whose last decoded beat left the decoder, including those of a job killed later; a code block whose decode or output was cut short by a kill, the watchdog or a parity error is not counted
   * - 0x0200
     - ``CRC_POLY_A``
     - RW
     - 0x864CFB
     - bits 23:0, coefficients of ``D^23`` to ``D^0``; ``D^24`` implied
   * - 0x0204
     - ``CRC_POLY_B``
     - RW
     - 0x800063
     - the same for polynomial B
   * - 0x0208
     - ``CRC_INIT_A``
     - RW
     - 0xFFFFFF
     - bits 23:0, register contents before the first message bit for polynomial A, coefficients of ``D^23`` to ``D^0``
   * - 0x020C
     - ``CRC_INIT_B``
     - RW
     - 0xFFFFFF
     - the same for polynomial B
   * - 0x0210 + 4v
     - ``RV_COL[v]``
     - RW
     - not reset
     - bits 6:0, start column of redundancy version ``v``, below 96
   * - 0x0280 + 4i
     - ``COLPERM[i]``
     - RW
     - not reset
     - bits 4:0, column permutation, 32 entries that hold 0 to 31 once each
   * - 0x0300 + 4i
     - ``SEED[i]``
     - RW
     - not reset
     - bits 30:0, scrambling seed, 16 entries
   * - 0x0400 + 4i
     - ``QPP[i]``
     - RW
     - not reset
     - bits 12:0 ``f1``, bits 28:16 ``f2`` for block size index ``i`` (0 to 187)

The block size of index ``i`` is ``40 + 8i`` for ``i < 60``, ``528 + 16(i - 60)``
for ``i < 92``, ``1056 + 32(i - 92)`` for ``i < 124`` and ``2112 + 64(i - 124)``
otherwise. The CRC polynomial registers reset to the LTE polynomials and the
start values to all ones. The other tables hold unknown values after
power-up, keep their contents through a reset and must be written before
``CTRL.ENABLE`` is first set. Each ``QPP`` entry must make
``pi`` a permutation of 0 to ``K - 1`` that is contention-free at the number of
engines used for that ``K`` (Decoder capacity). The outputs of a job that uses
a table entry outside these rules are undefined.

The statistics counters count up by one per event, wrap at 2^32 and are
cleared only by reset.

Every CRC, computed or checked, starts from the start value of its
polynomial: the TB CRC over the TB bits and the code block CRC over the
filler and data bits. A check over message and CRC bits leaves zero, and a
non-zero start value makes a block of all-zero decisions fail it. A
polynomial must have its ``D^0`` coefficient set, because the decoder checks a
single code block from the value that reaches the start value after the
leading filler bits.

Concurrent requests
-------------------

* A table written while jobs are in flight: a job or code block that has
  already started may use old or new entries, and nothing else is affected.
  The host writes the tables while no job is in a slot. Polynomial and start
  values reach the CRC engines 32 cycles after the last write to
  ``CRC_POLY_A``, ``CRC_POLY_B``, ``CRC_INIT_A`` or ``CRC_INIT_B``, counted
  from the cycle in which the response of that write is first offered
  (``BVALID`` asserted) as cycle 0. A CRC computed or checked from cycle 32 on
  uses the written values, and one computed or checked in part before then
  has an undefined result. A polynomial with ``D^0`` clear makes every single
  code block with fillers fail the decoder's early-stop check, so such a block
  runs to the iteration cap and its status follows the TB CRC of mh_crc.
* A carrier's CP lengths and ``TOFF`` take effect at its next marker.
  Every symbol is derotated at the ``NCO_FREQ`` value of its first FFT
  sample, so a write takes effect at the next symbol whose first FFT sample
  arrives after it. The symbol in progress and the symbols waiting in the
  ring keep their frequency, and the phase accumulates the new value from the
  next sample on. Clearing ``ENABLE`` stops the
  lane at once and drops the partial symbol; symbols already complete in the
  ring still go to the FFT.
* ``ABORT`` kills every job of the carrier that holds a slot in the cycle
  after the write's ``BVALID`` is first asserted, each with ABORTED. A
  descriptor admitted in that cycle or later is not affected, even when it was
  fetched before the write. A job that has already ended, by its result or by
  an earlier kill request, keeps its status. A job whose deadline passed less
  than one sweep of the slot table (N + 1 = 65 cycles, see Completion bound)
  before the write may complete LATE or ABORTED, because the deadline sweep
  registers a passed deadline up to that late. A job whose deadline passed
  earlier completes LATE.
* A written value is in the register from the second cycle after the cycle
  in which the write is taken, so ``o_irq`` follows a write of
  ``IRQ_STATUS`` or ``IRQ_ENABLE`` from the third cycle after it.
* A read and a write of one register: a read whose address is taken in the
  same cycle as the write's address and data, or earlier, returns the value
  before the write, and a read taken in a later cycle returns the value after
  it.
* A write of one to an ``IRQ_STATUS`` or ``CAR_STATUS`` bit in the cycle in
  which its event sets it again leaves the bit set.
* ``DEC_CTRL`` and ``DEC_WATCHDOG`` are read by the decoder when it starts a
  code block, so a write applies to the code blocks started after it.
* ``HARQ_STRIDE`` and ``HARQ_SIZE`` are read by admission, and
  ``HARQ_BASE_LO``, ``HARQ_BASE_HI`` and ``HARQ_STRIDE`` again by ``mh_harq``
  at the start of every code block, so these registers are changed only while
  no decode job is in a slot. The stored
  buffers do not move with them, and a retransmission after a change combines
  with what the new address holds, so the host flushes every VALID process
  when it moves the window.
* Every write of ``PARITY_INJECT`` withdraws the injection that any memory
  holds. If bit 8 of the written value is 1 and bits 1:0 name memory 0, 1 or
  2, the write then arms exactly one injection in that memory, which holds it
  until its next write. Where byte 0 or byte 1 is not strobed, the field keeps
  the value that it reads before the write. A write of bit 8 to 0 therefore
  cancels the injection, a write that names another memory moves it, and a
  second write that names the same memory leaves one injection. A write that
  names memory 3 arms nothing and leaves bit 8 at 0. Bit 8 reads 1 exactly
  while a memory holds an injection.
* A write of ``PARITY_INJECT`` in the cycle in which a memory stores its
  injection leaves that store with flipped parity, and the register write
  then applies as above, so a written 1 arms a new injection.
* ``DESC_PROD`` may be written at any time; the block reads it before each
  fetch. It must stay below ``2^(n+1)`` and at most the ring size ahead of
  ``DESC_CONS``, and it moves over a descriptor only as the posting rule of
  Completion allows. Other values are not checked and make the block read
  entries that were not posted.
* ``CPL_CONS`` may be written at any time and frees entries at once. It must
  stay below ``2^(n+1)`` and move forward only over entries up to
  ``CPL_PROD``. Other values are not checked, and the block may then write
  over entries that the host has not read, or stop writing completions.
* Host process commands and job accesses to one entry are taken in the order
  they reach the process table, with the outcomes given above. A command
  written while ``PROC_STATUS.BUSY`` is set is dropped.
* Two jobs never access one HARQ buffer at once, because a process has one
  owner. A job's fetch starts after the previous owner's release, which
  follows all its write responses.
* The block reads descriptor entries, HARQ buffers and the input areas of
  encode jobs, and writes completion entries, HARQ buffers and output areas.
  The host writes a descriptor entry before it moves ``DESC_PROD`` over it and
  changes it again only after ``DESC_CONS`` has passed it. Where the output or
  input area of a job in flight overlaps another job's area, a ring or the
  HARQ window, the accesses reach memory in no defined order and the contents
  of the overlap are undefined.

Reset
-----

``i_rst_n`` resets the whole block, the AXI4-Lite slave included. While it is
low, every ready output is low, and from the first clock edge of the reset on
every valid output is low as well, because the master's valid outputs are
registers. After it rises, registers hold
their reset values and every job, slot and HARQ lock is gone. The block then
clears the process table and the staging buffers, which takes about 2,100
cycles, and sets ``STATUS.INIT_DONE``. Until then no descriptor is fetched and
no master request is issued, and a ``PROC_CMD`` write is dropped without
setting ``PROC_STATUS.BUSY``, although register accesses are served from the
first cycle after reset. Responses to master
requests issued before the reset must not be returned by the memory after it.
The ``RV_COL``, ``COLPERM``, ``SEED`` and ``QPP`` tables are not reset and keep
their contents.

Interrupts
----------

``o_irq`` is a register. It is high from the cycle after ``IRQ_STATUS &
IRQ_ENABLE`` becomes non-zero until the cycle after it becomes zero again. The
causes are set as follows and stay set until the host clears them.

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - set when
   * - 0
     - ``CPL``
     - ``CPL_PROD`` passes a completion
   * - 1
     - ``CPL_HALT``
     - the completion ring halts after the fifth failed write of a completion
   * - 2
     - ``OVERRUN``
     - a carrier sets ``CAR_STATUS.OVERRUN``
   * - 3
     - ``UNDERRUN``
     - a carrier sets ``CAR_STATUS.UNDERRUN``
   * - 4
     - ``PARITY``
     - a parity error is found in a soft-value memory
   * - 5
     - ``PROC_DONE``
     - a process command has been carried out
   * - 6
     - ``DESC_ERROR``
     - a descriptor whose read returned an error reaches admission, before its
       completion is written
