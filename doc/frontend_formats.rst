Front-end formats
=================

RE store
--------

The RE store in mh_chest keeps 28 symbol slots of 1,200 elements per carrier,
two subframes, in one single-port RAM per carrier of 8,400 words of four
elements. Subframe ``f`` and symbol ``l`` use slot ``14*(f mod 2) + l``. FFT
bins are collected into words, so a write takes one cycle in four. The write
has priority over the two readers, and the data pass has priority over the
estimation of the next job.

Each slot carries a tag with its subframe number, which is changed by the
first bin of a symbol, at least three cycles before the first write into the
slot. A job checks the tag of every symbol it reads, reference symbols
included, when the read of the symbol's last word is granted. On a mismatch
the last word is dropped, the job's stream ends and ``o_late_valid`` is
asserted with the job's slot for one cycle. ``o_sf_valid`` is asserted when the
fourteenth symbol of a carrier's subframe has been written, with ``bad`` set
when any bin of the subframe carried ``bad``.

Jobs are taken one at a time. The estimation of a job writes one bank of the
channel buffer while the data pass of the previous job reads the other, and
``o_fe_job_ready`` is low while the estimator is busy or both banks are in
use. ``o_est_valid`` is asserted for one cycle when a job's estimation ends.
A kill drops the job's requests, its pipeline entries and its queued output
elements at once.

Channel estimate and noise variance
-----------------------------------

mh_chest hands every data resource element to mh_eq with its channel estimate
``h`` and the job's noise variance in ``chest_re_t``. Both are on the scale of
the RE store. A store unit is one LSB of the 12-bit FFT output, which is 2^-9
of the unnormalized 2,048-point DFT of the symbol's derotated input samples.
With the nominal carrier level and a unit channel, a unit-power constellation
point arrives as about 256 store units, so ``h`` is then about 4096.

.. list-table::
   :header-rows: 1

   * - field
     - format
     - meaning
   * - ``h_re``, ``h_im``
     - signed 16 bits, 16 LSB per store unit
     - interpolated channel estimate, saturated
   * - ``noise_var``
     - unsigned 16 bits, 4 store units squared per LSB
     - complex noise variance per element, rounded and saturated
   * - ``y_re``, ``y_im``
     - signed 12 bits, store units
     - the stored element, unchanged

The noise field saturates at 262,140 store units squared, four times the
nominal signal power. The completion's ``NOISE_VAR`` (``est_t.noise_var``) is the
same estimate with one store unit squared per LSB, and ``TIMING_OFFSET`` is the
delay of the received signal in 1/16 sample, positive when the signal is late.

Estimation
----------

For each job the two reference symbols of the allocation are multiplied by the
conjugate of the generated reference signal. The least-squares estimates are
smoothed in frequency by a five-element moving average that stays inside the
allocation and the symbol, so the window ``L(n)`` shrinks to three and four
elements at the two edges. The noise variance is

.. math::

   \sigma^2 = \frac{\sum |h_{LS}(n) - h_S(n)|^2}{2 \sum_n (1 - 1/L(n))}

The numerator sums over both reference symbols, and ``n`` in the denominator
runs over the ``12M`` elements of one. The factor ``1 - 1/L(n)`` removes the
part of the noise that the average keeps. Channel variation inside the window
adds to the estimate. The timing offset is ``-arg(C) * 2048/(2*pi)`` samples,
with ``C`` the sum of ``h_LS(n+1) * conj(h_LS(n))`` over both symbols. Data
symbol ``l`` uses ``H(l) = H(3) + (l - 3)/7 * (H(10) - H(3))``, with the weight
rounded to 1/4096, which extrapolates linearly outside the reference symbols.

Equalizer arithmetic
--------------------

mh_eq forms ``D = |h|^2 + 1024*noise_var``, the denominator on the scale of
``h`` squared, and computes ``2^16 * conj(h) * y / D`` for the Q3.12 output and
``|h|^2/D`` for the bias term. ``1/D`` comes from a leading-zero normalization,
a 128-entry seed table and one Newton-Raphson step, which gives about 15
correct bits. The symbol's ``mu`` is the sum of the bias terms times a
tabulated ``1/(12M)``, rounded to Q0.16 and delivered with the symbol's last
element. An element with ``D = 0`` gives zero output and zero bias.

Measured accuracy
-----------------

.. list-table::
   :header-rows: 1

   * - quantity
     - test bound
     - largest error seen
     - make target
   * - reference signal against the closed form, every legal ``M``
     - 1.0e-3
     - 8.7e-4
     - ``make unit T=chest_zc``
   * - mh_eq output against the NumPy MMSE reference
     - 1.5 LSB + 2^-14 of the value, exactly 0 where D = 0
     - 0.97 LSB
     - ``make unit T=eq``
   * - ``h`` against the NumPy model of the estimator
     - 4 + 0.002 of the element magnitude, in ``h`` LSB
     - 6.3
     - ``make unit T=chest``
   * - symbol ``mu`` against the NumPy reference
     - 3 LSB
     - 2 LSB
     - ``make unit T=eq``
