Accuracy
========

We judge image quality by comparing the bit-exact output of the datapath with a
double-precision delay-and-sum that uses exact delays and ideal band-limited
interpolation of the RF. Both beamform the same 14-bit RF, synthesized from an
analytic plane-wave echo model with a 15.625 MHz Gaussian pulse at 60% bandwidth
(-6 dB) sampled at 62.5 MSPS. The requirement is an image-wide ratio of output
energy to error energy of at least 40 dB, for point targets and for speckle, and
point-target lateral -6 dB widths within 5% of the reference.

``make accuracy`` runs the hand-worked cases of the integer model
(``dv/accuracy/test_fixed.py``) and then ``python3 dv/accuracy/budget.py``, which
prints the tables below. It exits with code 3 when an image misses 40 dB and with 1
when a width moves by more than 5%, a sample or pixel saturates, or the committed
coefficient file differs from what its generator writes. It takes about 70 s on one core.

Models
------

The echo model (``echo.py``) places scatterers at lateral position ``x`` (in
element pitches, so column units) and depth ``z`` (in rows of round-trip depth).
The echo of a scatterer reaches element ``e`` after ``tx + rx`` samples, with
``tx = z cos(theta) / 2 + (x - x_ref) k sin(theta)`` and
``rx = sqrt(z^2 / 4 + (e - x)^2 k^2)``, where ``k = pitch fs / c`` and ``x_ref`` is
column 0 for a non-negative sine and column 127 otherwise, as in the numeric
contract. The pulse is centered on the arrival time and cut at 13 samples, where
its envelope is below -115 dB. Elements have no directivity and there is no
attenuation. The RF of all angles is scaled together to a peak of 6,000 and
rounded to 14 bits. The point scene is a 3 x 3 grid of equal targets at columns
24, 64 and 104. The speckle scene has Gaussian-weighted scatterers at random
positions, about half a scatterer per resolution cell. A denser field (five times
as many) gave the same ratio to within 0.1 dB.

The reference (``reference.py``) uses exact transmit and receive delays in double
precision. It interpolates each channel's record by upsampling it 16 times through
the FFT, with zeros around the record, and reading the fine grid with a 4-point
Lagrange interpolator. This agrees with a direct sinc sum over the record to 95 dB
or better, and the whole reference agrees with beamforming the exact continuous
echo to 69.7 dB (75.9 dB before the RF is rounded to 14 bits). The aperture is the
continuous rule ``|d| 4 F k <= r`` capped at offsets -32 to 31, and the window index
is ``floor(32 (2u + 1) / (2M + 1))`` in floating point. Each contribution is
weighted by ``w / 512`` so that the reference has the scale of the datapath.

The integer model (``fixed.py``) follows the numeric contract step by step in
int64 NumPy, including the capture offset, mask and equalizer. It checks every
intermediate against the width the contract gives it and raises an error when one
leaves it, so a run also checks the widths. It was written from the contract, and
its hand-worked cases come from the contract, not from the model.

The coefficient generator (``coefgen.py``) designs the 16 phase sets and the
equalizer together. For a given equalizer the best phase sets follow from one
weighted least-squares solve against the ideal fractional delay, so only ``c1``
and ``c2`` are searched, and ``c0`` is set for unit gain at 15.625 MHz. The
weight is the pulse power spectrum, and the error minimized is the image error of
the next section at ``G`` = 2, close to what eight angles measure. The result is rounded to Q1.10 and refined by
single-code steps while the error falls. The file starts with a comment line, then
holds 16 lines of four taps (phase 0 first) and one line with ``c0 c1 c2``. It is
regenerated with ``python3 dv/accuracy/coefgen.py -o dv/tests/cases/coef_15m625.txt``.

How the errors add up
---------------------

Each contribution's error has a part shared by every channel (the mean over phases
and delays) and a part that changes from channel to channel and from pixel to
pixel. The shared part acts as one fixed filter on the whole image, so it keeps
its ratio to the signal. The changing part adds in energy. If ``G`` is the image's
coherence gain, that is the image energy divided by the summed energy of all its
individual contributions, the image error relative to the image is::

    common + (channel - common) / G

A focused point seen through 64 equal weights has ``G`` = 64. Plane-wave images
are far from that, because each channel's echo also lands on an arc of pixels away
from the scatterer, where the channels do not add coherently, and in speckle every
pixel collects such arcs. We measure ``G`` between 0.98 and 1.07 for one angle and
between 1.4 and 2.6 for eight angles. The earlier estimate of about 43 dB assumed
that the changing part averages over the 64 channels of the aperture, and it does
not. For example, rounding the delay to 1/16 sample costs 30.8 dB per channel. At
``G`` = 64 that would be 49 dB, but at the measured ``G`` = 2.3 it is 34.5 dB.

The formula predicts the measured ratios to within 0.5 dB in every configuration
(see the results), so the budget below can be read term by term.

Budget
------

Ratios are signal to error in dB, for ``k`` = 4, ``F`` = 1, a Hann window and eight
angles from -20 to +20 degrees. "One channel" and "common" are weighted by the
pulse spectrum, and the image columns apply the formula with the ``G`` of each
scene.

.. list-table::
   :header-rows: 1

   * - Term
     - One channel
     - Common
     - Image, speckle
     - Image, point
   * - 4-tap filter, phase by phase, no equalizer
     - 30.4
     - 31.9
     - 31.2
     - 31.3
   * - 4-tap filter, joint for 64 channels, no equalizer
     - 21.3
     - 44.8
     - 24.9
     - 25.3
   * - 4-tap filter and equalizer, joint for 64 channels
     - 33.9
     - 50.0
     - 37.4
     - 37.8
   * - 4-tap filter and equalizer, joint for ``G`` = 2 (shipped, 12-bit)
     - 36.9
     - 41.6
     - 39.0
     - 39.1
   * - 12-bit coefficients (change from the float design)
     - 65.3
     - 74.2
     - 68.3
     - 68.6
   * - Lagrange cubic, no equalizer (for contrast)
     - 19.1
     - 20.5
     - 19.8
     - 19.9
   * - delay rounded to 1/16 sample
     - 30.8
     - 66.9
     - 34.5
     - 34.9
   * - receive delay as the contract rounds it
     - 55.1
     - 94.1
     - 58.8
     - 59.2
   * - receive delay from a root truncated to 1/256 (for contrast)
     - 48.9
     - 50.3
     - 49.7
     - 49.7
   * - receive delay from a root truncated to 1/32 (for contrast)
     - 31.0
     - 32.4
     - 31.7
     - 31.8
   * - transmit quantization
     - 54.9
     - 95.2
     - 58.6
     - 59.0
   * - total delay of the contract (all delay terms)
     - 30.7
     - 50.4
     - 34.3
     - 34.7
   * - 14-bit samples after the equalizer
     -
     -
     - 77.2
     - 70.6
   * - integer rounding in the sums and the output shift
     -
     -
     - 70.2
     - 59.0

The delay errors behind these rows, in samples:

.. list-table::
   :header-rows: 1

   * - Delay
     - Mean
     - Largest
   * - receive, as the contract rounds it
     - below 1/25,000
     - 1/512
   * - receive, root truncated to 1/256
     - -1/512
     - 1/256
   * - receive, root truncated to 1/32
     - -1/64
     - 1/32
   * - transmit (``tx8`` against the exact angle)
     - below 1/25,000
     - 1/490
   * - total (``t16 / 16`` against the exact delay)
     - +1/530
     - 1/29

The total delay is late by 1/512 on average because ``t16`` rounds a Q.8 value half
up. That is a shared time shift of about 50 dB and does not matter. A root that
truncates at 1/32 would shift every channel by -1/64 sample, a common error of 32
dB, so the extra digits and the rounding in the contract are needed.

Results
-------

Every configuration uses 128 columns by 512 rows from row 0, ``F`` = 1, ``T0`` = 0
and an output shift chosen so that the reference peaks below 30,000. ``L`` is the
acquisition length. Widths are in element pitches, for the target that differs
most, and nothing saturated in any run.

.. list-table::
   :header-rows: 1

   * - Scene
     - ``k``
     - Angles
     - ``L``
     - ``G`` (dB)
     - Predicted (dB)
     - Measured (dB)
     - Width, reference / fixed
     - Width change
   * - point
     - 4
     - 8
     - 1,088
     - 4.1
     - 33.5
     - 33.4
     - 1.231 / 1.235
     - 0.38%
   * - speckle
     - 4
     - 8
     - 1,088
     - 3.7
     - 33.2
     - 33.2
     -
     -
   * - point
     - 4
     - 1
     - 1,088
     - 0.2
     - 30.0
     - 29.9
     - 1.929 / 1.944
     - 0.82%
   * - speckle
     - 4
     - 1
     - 1,088
     - 0.3
     - 30.2
     - 30.3
     -
     -
   * - point
     - 8
     - 8
     - 1,728
     - 3.5
     - 33.0
     - 32.8
     - 1.010 / 1.013
     - 0.37%
   * - speckle
     - 8
     - 8
     - 1,728
     - 1.6
     - 31.3
     - 31.2
     -
     -
   * - point
     - 8
     - 1
     - 1,728
     - 0.2
     - 30.1
     - 30.3
     - 1.089 / 1.091
     - 0.17%
   * - speckle
     - 8
     - 1
     - 1,728
     - -0.1
     - 29.8
     - 30.3
     -
     -

For ``k`` = 4 with eight angles the script also measures the steps one at a time,
with float models of the datapath at the contract's delays. The delays alone give
34.4 dB (speckle) and 34.7 dB (point), the filter alone 39.3 and 39.2 dB, both
together 33.2 and 33.4 dB, and the integer rounding on top of them 67.0 and 59.7
dB. Point targets show the rounding more, because most of their image is near zero
and the output shift of 6 adds its rounding everywhere.

Conclusion
----------

The datapath as specified reaches 29.9 to 33.4 dB image-wide against the
reference, not 40 dB. The widths pass with at most 0.82% change. The missed ratio
is a listed known failure: the budget script exits with code 3 when the ratio is
the only miss, ``make accuracy`` reports it as such, and any other failure still
fails the target.

The dominant term is the rounding of the delay to 1/16 sample, 34.5 dB image-wide
on its own with eight angles and about 31 dB with one. The second is the 4-tap
filter's own error, 39.0 dB with eight angles. Both are errors of each channel
that the image does not average, and the equalizer cannot remove them because it
only corrects what all channels share. Every other term (receive and transmit
delays, 12-bit coefficients, 14-bit samples, integer rounding) is at 58 dB or
better.

Meeting 40 dB needs about 40 dB per channel. ``python3 dv/accuracy/coefgen.py
--sizes`` designs other filter sizes with the same method:

.. list-table::
   :header-rows: 1

   * - Taps
     - Phases
     - One channel (dB)
     - Image, ``G`` = 1 (dB)
     - Image, ``G`` = 2.3 (dB)
   * - 4
     - 16
     - 29.9
     - 29.9
     - 33.1
   * - 4
     - 64
     - 36.0
     - 36.0
     - 38.3
   * - 6
     - 64
     - 39.9
     - 39.9
     - 42.8
   * - 8
     - 32
     - 36.6
     - 36.6
     - 40.2
   * - 8
     - 64
     - 42.1
     - 42.1
     - 45.5

Six taps with 64 phases would meet 40 dB with eight angles and come within 0.1 dB
of it with one. Eight taps with 64 phases meet it in both. These figures are float
designs and leave out the other terms, which cost a few tenths of a dB together.

The shipped equalizer (1159, -155, 68) has a gain of 0.92 to 1.19 across the -6 dB
band, 1.38 at the -20 dB edge and 1.57 at the Nyquist frequency. Input near full
scale can therefore saturate in capture, where it is counted.
