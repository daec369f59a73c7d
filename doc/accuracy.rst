Accuracy
========

We judge image quality by comparing the bit-exact output of the datapath with a
double-precision delay-and-sum that uses exact delays and ideal band-limited
interpolation of the RF. Both beamform the same 14-bit RF, synthesized from an
analytic plane-wave echo model with a 15.625 MHz Gaussian pulse at 60% bandwidth
(-6 dB) sampled at 62.5 MSPS. The requirement is an image-wide ratio of output
energy to error energy of at least 40 dB, for point targets and for speckle, and
point-target lateral -6 dB widths within 5% of the reference.

The datapath interpolates with 6 taps and 64 phases, which departs from the 4-tap,
16-phase filter of the requirements. With the 4-tap, 16-phase filter the image
reaches only 29.9 to 33.4 dB, and with 6 taps and 64 phases it reaches 40.4 to
43.2 dB in the eight configurations of the comparison (see the tables under Results
and Choice of the filter). Over the operating range it reaches 40.0 to 46.2 dB, and
the worst configuration (speckle at ``k`` = 8 with one angle at +10 degrees) keeps
0.01 dB. On the half-pitch grid it reaches 40.1 to 43.1 dB (see Half-pitch grids).
Images whose last rows need echoes cut off by the end of the record miss 40 dB (see
Operating range).

``make accuracy`` runs the test cases in ``dv/accuracy`` (among them the hand-worked
cases of the integer model, ``test_fixed.py``) and then
``python3 dv/accuracy/budget.py``, which prints every figure below except those of
the largest configurations (32 angles and 4,096 rows). ``make accuracy-large`` runs
those with ``budget.py --set large``, and it is not in CI. The budget exits with
code 3 when an image of the 6 x 64 filter misses 40 dB, and with 1 when a width
moves by more than 5% or cannot be measured, a sample or pixel saturates, an
intermediate leaves its format, the descriptor check would refuse a configuration,
or the committed coefficient file differs from what its generator writes. The other
filters are measured for comparison, and their ratios never fail the run. With
Debian's NumPy 2.2 and SciPy 1.15 on the shared build machine and
``ACCURACY_JOBS=2``, ``make accuracy`` took 150 and 154 s of CPU time in two runs
(the budget 133 and 134 s of it), and ``make accuracy-large`` 203 s. The budget
prints its CPU and elapsed time at the end of its run.
``make accuracy ACCURACY_JOBS=N`` (``budget.py --jobs N``) spreads the
configurations of the range over N processes.

Models
------

The echo model (``echo.py``) places scatterers at lateral position ``x`` (in element
pitches, so full-pitch column units) and depth ``z`` (in rows of round-trip depth).
The echo of a scatterer reaches element ``e`` after ``tx + rx`` samples, with
``tx = z cos(theta) / 2 + (x - x_ref) k sin(theta)`` and
``rx = sqrt(z^2 / 4 + (e - x)^2 k^2)``, where ``k = pitch fs / c`` and ``x_ref`` is
column 0 for a non-negative sine and column 127 otherwise, as in the numeric
contract. The pulse is centered on the arrival time and cut at 13 samples, where its
envelope is below -115 dB. Elements have no directivity and there is no attenuation.
The RF of all angles is scaled together to a peak of 6,000 and rounded to 14 bits.
The point scene is a 3 x 3 grid of equal targets at columns 24, 64 and 104. On the
half-pitch grid its middle column moves to 64.5, midway between two elements, so
that those targets peak on odd columns. The speckle scene has Gaussian-weighted
scatterers at random positions, about half a scatterer per resolution cell. In a
one-off run outside ``make accuracy``, a field five times as dense gave the same
ratio with eight angles and 0.3 dB more with one.

The reference (``reference.py``) uses exact transmit and receive delays in double
precision. It interpolates each channel's record by upsampling it 16 times through
the FFT, with zeros around the record, and reading the fine grid with a 4-point
Lagrange interpolator. In the same one-off run this agreed with a direct sinc sum
over the record to about 95 dB. The budget prints how well the whole reference
agrees with beamforming the exact continuous echo, 69.7 dB. A half-pitch column
``j`` lies exactly at ``j / 2`` pitches for both delays. Offsets ``D`` are counted in
half pitches, as in the numeric contract. The aperture is the continuous rule
``|D| 2 F k <= r``, capped at ``D`` = -64 to 62 for a column under an element and
-63 to 63 for a column between two, and its half-width ``V`` is rounded as the
datapath rounds it (down to an even count at full pitch, up to at least 1 at half
pitch). The window index is ``floor(32 (D + V + 1) / (V + 1))`` in floating point,
and 32 when ``V`` = 1 at half pitch. Each contribution is weighted by ``w / 512``
so that the reference has the scale of the datapath.

The operating range adds scenes of the same two kinds. An image at the largest
F-number starts at row 3,072, because from row 0 its aperture has at most two
elements a side at ``k`` = 4 and one at ``k`` = 8, too few for a lateral width. Its
speckle field starts 48 rows above the image, whose top rows receive those echoes
through the outer elements. The 4,096-row scenes use the longest acquisition,
4,096 samples. In those named with ``_end`` the scatterers reach down to the
deepest row whose echo still ends inside the record on every element (row 4,008 at
``k`` = 4 and 3,794 at ``k`` = 8 for speckle), and a fourth row of point targets
sits at the deepest such row for columns 24 to 104 (4,037 and 3,910). In the other
one the speckle goes on 24 rows below the image, as tissue goes on below a real
record, so the record ends in the middle of echoes. The eight-angle point scene
named with ``_aperture_end`` places its fourth row of targets by the aperture
alone, at the deepest row at which every echo the image uses, over the aperture
and at every angle, ends inside the record (row 4,036 at ``k`` = 4).

The integer model (``fixed.py``) follows the numeric contract step by step in int64
NumPy, including the capture offset, mask and equalizer. It checks every
intermediate against the width the contract gives it and raises an error when one
leaves it, so a run also checks the widths. The filter size is a parameter, so the
same model runs the other filters of the comparison with the widths that follow from
their size. It forms either grid with the contract's tables in half pitches, and it
reads taps only where the weight is not zero, because the other contributions are
zero. Its hand-worked cases come from the contract, not from the model. They cover
phase 0, phases 31 to 33 at the wrap of the stored table, mirrored phases, the
largest products and sums, taps that reach before row 0 or past ``L``, the
half-pitch steps (``S``, ``j_ref``, the odd entries of the tables, ``V`` and the
window index) and the elements a column takes at either edge of the aperture. At
full pitch the model gives exactly the compound sums of release 1.0's model: its
test cases hold the hashes of three images that model made, which reach ``V`` = 64
and the largest F-number, with both signs of the sine and a nonzero ``T0``. Six taps
of -8192 times -2048 give ``y`` = 98,304, which fits in 18 bits, so the 19 bits that
the contract keeps for ``y`` leave one bit spare.

The coefficient generator (``coefgen.py``) designs the stored phase sets and the
equalizer together. Only phases 0 to 32 are free. Phase ``64 - p`` is phase ``p``
with its taps reversed, and phase 32 is its own mirror, so its taps are designed in
pairs. The mirror rule therefore holds exactly after rounding. For a given
equalizer the best phase sets follow from one weighted least-squares solve against
the ideal fractional delay, so only ``c1`` and ``c2`` are searched, and ``c0`` is
set for unit gain at 15.625 MHz. That search has several local optima, up to 1.7 dB
apart for the 6-tap filters, so it starts from the best four points of a coarse
grid. Its optimum is so flat that NumPy and SciPy releases end the search a few
1e-7 apart, which was enough to move single codes of the 6-tap file, so the result
is snapped to steps of 2^-16 before the sets are solved. NumPy 2.2 with SciPy 1.15
and NumPy 2.4 with SciPy 1.17 then write the same file. The weight is the pulse
power spectrum, and the error minimized is the image error of the next section at
``G`` = 2, close to what eight angles measure. The result is rounded to Q1.10 and
refined by single-code steps while the error falls.
The file starts with a comment line, then holds 33 lines of six taps (``H[0]``
first) and one line with ``c0 c1 c2``. It is regenerated with
``python3 dv/accuracy/coefgen.py -o dv/tests/cases/coef_15m625.txt``.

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
between 1.4 and 2.6 for eight angles at ``F`` = 1. Over the operating range it
reaches 3.5 with one angle deep in the image at ``k`` = 4 and 8.5 with 32 angles,
and eight angles at the largest F-number at ``k`` = 8 give only 1.05. So the
per-channel error does not average over the 64 channels of the aperture, and a
one-angle image needs about 40 dB per channel. For example, rounding the delay to
1/16 sample costs 30.8 dB per channel. At ``G`` = 64 that would be 49 dB, but at
the measured ``G`` = 2.3 it is 34.5 dB, and this term alone kept the 4-tap,
16-phase datapath below 35 dB.

The budget predicts every image from this formula, with the filter read at the
phases and delay errors that the contract produces for sampled pixels of the image,
plus the integer rounding. The prediction is within 0.4 dB of the measurement in
every configuration of the comparison and for every filter, so the budget below can
be read term by term. Over the operating range it is less close. The measurement
falls up to 1.9 dB short of it at the largest F-number at ``k`` = 4 and 0.9 dB in
the 4,096-row scenes at ``k`` = 4, and beats it by up to 0.7 dB with one angle at
``k`` = 8 and F-numbers of 1.5 and above. The scenes whose record is cut off fall
2.7 and 4.5 dB short.

Budget
------

Ratios are signal to error in dB, for ``k`` = 4, ``F`` = 1, a Hann window and eight
angles from -20 to +20 degrees. "One channel" and "common" are weighted by the
pulse spectrum, and the image columns apply the formula with the ``G`` of each
scene. The filter rows leave out the delay rounding, which has rows of its own.

.. list-table::
   :header-rows: 1

   * - Term
     - One channel
     - Common
     - Image, speckle
     - Image, point
   * - 6 x 64 filter, phase by phase, no equalizer
     - 38.2
     - 39.9
     - 39.1
     - 39.2
   * - 6 x 64 filter, joint for 64 channels, no equalizer
     - 30.2
     - 53.7
     - 33.8
     - 34.2
   * - 6 x 64 filter and equalizer, joint for 64 channels
     - 41.4
     - 56.6
     - 44.9
     - 45.2
   * - 6 x 64 filter and equalizer, joint for ``G`` = 2 (shipped, 12-bit)
     - 44.8
     - 53.9
     - 47.8
     - 48.1
   * - 12-bit coefficients (change from the float design)
     - 64.5
     - 78.7
     - 68.0
     - 68.3
   * - 6 x 128 filter and equalizer, 12-bit
     - 44.8
     - 53.9
     - 47.8
     - 48.1
   * - 8 x 64 filter and equalizer, 12-bit
     - 49.8
     - 57.5
     - 52.6
     - 52.9
   * - 4 x 16 filter and equalizer, 12-bit (former)
     - 36.9
     - 41.6
     - 39.0
     - 39.1
   * - delay rounded to 1/64 sample
     - 42.9
     - 89.7
     - 46.6
     - 47.0
   * - delay rounded to 1/128 sample
     - 48.9
     - 92.8
     - 52.6
     - 53.0
   * - delay rounded to 1/16 sample (former)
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
   * - total delay ``t64`` of the contract (all delay terms)
     - 41.9
     - 50.2
     - 44.8
     - 45.1
   * - total delay ``t128`` of the 6 x 128 filter
     - 45.9
     - 50.2
     - 47.8
     - 48.0
   * - 14-bit samples after the equalizer
     -
     -
     - 72.6
     - 66.0
   * - integer rounding in the sums and the output shift
     -
     -
     - 70.2
     - 59.0

With 6 taps the filter's own error (47.8 dB image-wide) and the delay rounding to
1/64 sample (46.6 dB) are of the same size, and with the other delay terms they
leave about 43 dB. With 8 taps the filter's error is smaller (52.6 dB) and the
delay rounding dominates. The 6 x 128 filter row equals the 6 x 64 row to the digit
shown. The error of the designed sets varies smoothly with the fraction, so 64 and
128 phases give the same average, and 6 x 128 gains only through the finer delay
rounding. The equalizer acts on every phase set, so it lengthens the effective
filter. The shipped design is 6.6 dB better per channel than the same filter
designed phase by phase without one (44.8 against 38.2 dB).

The delay errors behind these rows, in samples:

.. list-table::
   :header-rows: 1

   * - Delay
     - Mean
     - Largest
   * - receive, as the contract rounds it
     - below 1/30,000
     - 1/512
   * - receive, root truncated to 1/256
     - -1/512
     - 1/256
   * - receive, root truncated to 1/32
     - -1/66
     - 1/32
   * - transmit (``tx8`` against the exact angle)
     - below 1/30,000
     - 1/490
   * - total (``t64 / 64`` against the exact delay)
     - +1/512
     - 1/85
   * - total (``t128 / 128`` against the exact delay)
     - +1/512
     - 1/128

The total delay is late by 1/512 on average because ``t64`` rounds a Q.8 value half
up. That is a shared time shift, a common error of 50 dB, and it does not matter. A
root that truncates at 1/32 would shift every channel by about -1/64 sample, a
common error of 32 dB, so the extra digits and the rounding in the contract are
needed.

Results
-------

Every configuration uses 128 columns by 512 rows from row 0, ``F`` = 1, ``T0`` = 0
and an output shift chosen so that the reference peaks below 30,000. ``L`` is the
acquisition length. Widths are in element pitches, for the target that differs
most. Nothing saturated in any run. The figures are those of the shipped 6 x 64
filter and its coefficient file.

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
     - 43.2
     - 43.2
     - 1.231 / 1.232
     - 0.09%
   * - speckle
     - 4
     - 8
     - 1,088
     - 3.7
     - 43.0
     - 43.0
     -
     -
   * - point
     - 4
     - 1
     - 1,088
     - 0.2
     - 40.4
     - 40.5
     - 2.017 / 2.022
     - 0.25%
   * - speckle
     - 4
     - 1
     - 1,088
     - 0.3
     - 40.6
     - 40.6
     -
     -
   * - point
     - 8
     - 8
     - 1,728
     - 3.5
     - 42.8
     - 42.7
     - 1.010 / 1.010
     - 0.07%
   * - speckle
     - 8
     - 8
     - 1,728
     - 1.6
     - 41.4
     - 41.4
     -
     -
   * - point
     - 8
     - 1
     - 1,728
     - 0.2
     - 40.4
     - 40.6
     - 1.089 / 1.087
     - 0.16%
   * - speckle
     - 8
     - 1
     - 1,728
     - -0.1
     - 40.2
     - 40.4
     -
     -

For ``k`` = 4 with eight angles the script also measures the steps one at a time,
with float models of the datapath at the contract's delays. The delays alone give
44.7 dB (speckle) and 45.1 dB (point), the filter alone 48.0 and 48.1 dB, both
together 43.1 and 43.3 dB, and the integer rounding on top of them 65.7 and 59.4
dB. Point targets show the rounding more, because most of their image is near zero
and the output shift of 6 adds its rounding everywhere.

The same scenes run through the full-size RTL with ``make accuracy-rtl``: the RF
of each scene is fed to the block through the top-level harness (``top_image``),
the image it writes to memory is read back, and its ratio and widths are computed
against the reference as above. The six configurations the RTL run takes (point
and speckle, eight angles and one at ``k`` = 4, eight angles at ``k`` = 8) gave the
same images as the NumPy and C++ models bit for bit, so the same figures: 40.5 to
43.2 dB, with widths within 0.25% of the reference.

The RTL run also takes two point scenes at ``k`` = 4 from the ends of the range.
One compounds 32 angles spaced evenly over +-20 degrees on the usual 512 rows. The
other images all 4,096 rows of a 4,096-sample acquisition with the eight angles,
and adds a fourth depth of targets (at the same three columns) at row 4,036. That
is the deepest row at which every echo the image uses, over the whole aperture and
at every angle, ends inside the acquisition. The 3 x 3 grid sits at rows 901, 2,130
and 3,359. Both scenes are built by the budget, as ``point_k4_a32`` and
``point_k4_a8_r4096_aperture_end``, which ``make accuracy-large`` also measures.
Both images were equal to the NumPy and C++ models bit for bit.

.. list-table::
   :header-rows: 1

   * - Angles
     - Rows
     - ``L``
     - Shift
     - Measured (dB)
     - Width, reference / RTL
     - Width change
   * - 32
     - 512
     - 1,088
     - 8
     - 46.1
     - 1.274 / 1.275
     - 0.10%
   * - 8
     - 4,096
     - 4,096
     - 6
     - 43.4
     - 1.359 / 1.361
     - 0.17%

Operating range
---------------

The requirement holds for every use of the block within its range, so the budget
also measures the shipped filter over it. Every image below is measured against
the reference as under Results, with an output shift chosen as there. The lowest
F-number is the smallest that the descriptor's band-span check accepts for that
``k`` and angle set (2/16 at ``k`` = 4, 3/16 at ``k`` = 8 with one angle and 8/16
at ``k`` = 8 with angles up to 20 degrees), and the largest is the field's 255/16.
A single angle is taken at 0, +10 and -20 degrees, because the sine's sign moves
the transmit reference column. The configuration name gives the scene, ``k``, the
angle set and any F-number, row count or first row that differs from 1, 512 and 0.
``G`` is the coherence gain, and the width change is that of the target that
differs most. Nothing saturated in any run.

``make accuracy`` measures these 44 configurations:

===============================  ================  =======  ============  ======  =============  ===========  ============
Configuration                    Angles (degrees)  F        Rows          G (dB)  Measured (dB)  Margin (dB)  Width change
===============================  ================  =======  ============  ======  =============  ===========  ============
point_k4_a8                      8, -20 to +20     1        0 to 511      4.1     43.2           3.19         0.09%
point_k4_a1                      0                 1        0 to 511      0.2     40.5           0.51         0.25%
point_k4_a1p10                   +10               1        0 to 511      0.2     40.2           0.21         0.25%
point_k4_a1m20                   -20               1        0 to 511      0.3     40.3           0.28         0.29%
point_k4_a8n                     8, -10 to +10     1        0 to 511      4.7     43.6           3.61         0.12%
point_k4_a1_f0.125               0                 0.125    0 to 511      0.4     40.5           0.53         0.19%
point_k4_a1_f15.9375_from3072    0                 15.9375  3072 to 3583  5.4     42.9           2.86         0.48%
point_k4_a8_f0.125               8, -20 to +20     0.125    0 to 511      6.0     44.3           4.29         0.06%
point_k4_a8_f15.9375_from3072    8, -20 to +20     15.9375  3072 to 3583  5.6     42.5           2.46         0.20%
point_k4_a1_f1.5                 0                 1.5      0 to 511      0.3     40.8           0.82         0.16%
point_k4_a1_f2                   0                 2        0 to 511      0.4     41.0           0.99         0.23%
speckle_k4_a8                    8, -20 to +20     1        0 to 511      3.7     43.0           3.05         -
speckle_k4_a1                    0                 1        0 to 511      0.3     40.6           0.64         -
speckle_k4_a1p10                 +10               1        0 to 511      0.4     40.4           0.38         -
speckle_k4_a1m20                 -20               1        0 to 511      0.3     40.4           0.37         -
speckle_k4_a8n                   8, -10 to +10     1        0 to 511      4.8     43.8           3.83         -
speckle_k4_a1_f0.125             0                 0.125    0 to 511      -0.0    40.3           0.28         -
speckle_k4_a1_f15.9375_from3072  0                 15.9375  3072 to 3583  4.7     42.2           2.18         -
speckle_k4_a8_f0.125             8, -20 to +20     0.125    0 to 511      4.1     43.4           3.35         -
speckle_k4_a8_f15.9375_from3072  8, -20 to +20     15.9375  3072 to 3583  4.8     42.4           2.36         -
speckle_k4_a1_f1.5               0                 1.5      0 to 511      0.5     40.9           0.92         -
speckle_k4_a1_f2                 0                 2        0 to 511      0.6     41.1           1.12         -
point_k8_a8                      8, -20 to +20     1        0 to 511      3.5     42.7           2.74         0.07%
point_k8_a1                      0                 1        0 to 511      0.2     40.6           0.60         0.16%
point_k8_a1p10                   +10               1        0 to 511      0.1     40.1           0.07         0.24%
point_k8_a1m20                   -20               1        0 to 511      0.1     40.1           0.13         0.22%
point_k8_a8n                     8, -10 to +10     1        0 to 511      3.2     42.6           2.63         0.04%
point_k8_a1_f0.1875              0                 0.1875   0 to 511      1.3     41.3           1.31         0.13%
point_k8_a1_f15.9375_from3072    0                 15.9375  3072 to 3583  0.1     40.7           0.68         0.18%
point_k8_a8_f0.5                 8, -20 to +20     0.5      0 to 511      5.2     43.8           3.81         0.05%
point_k8_a8_f15.9375_from3072    8, -20 to +20     15.9375  3072 to 3583  1.2     40.6           0.57         0.19%
point_k8_a1_f1.5                 0                 1.5      0 to 511      0.1     40.7           0.70         0.42%
point_k8_a1_f2                   0                 2        0 to 511      0.1     41.0           0.95         0.37%
speckle_k8_a8                    8, -20 to +20     1        0 to 511      1.6     41.4           1.37         -
speckle_k8_a1                    0                 1        0 to 511      -0.1    40.4           0.40         -
speckle_k8_a1p10                 +10               1        0 to 511      -0.0    40.0           0.01         -
speckle_k8_a1m20                 -20               1        0 to 511      -0.1    40.1           0.08         -
speckle_k8_a8n                   8, -10 to +10     1        0 to 511      2.1     41.8           1.83         -
speckle_k8_a1_f0.1875            0                 0.1875   0 to 511      -0.1    40.1           0.14         -
speckle_k8_a1_f15.9375_from3072  0                 15.9375  3072 to 3583  0.0     41.0           1.00         -
speckle_k8_a8_f0.5               8, -20 to +20     0.5      0 to 511      2.3     42.0           1.95         -
speckle_k8_a8_f15.9375_from3072  8, -20 to +20     15.9375  3072 to 3583  0.2     40.1           0.08         -
speckle_k8_a1_f1.5               0                 1.5      0 to 511      -0.1    40.6           0.55         -
speckle_k8_a1_f2                 0                 2        0 to 511      -0.1    40.7           0.72         -
===============================  ================  =======  ============  ======  =============  ===========  ============

The worst of them is speckle at ``k`` = 8 with one angle at +10 degrees, at
40.01 dB, so the margin over the range is 0.01 dB. Every image of one angle from
row 0 keeps less than 1.4 dB, and so do those at the largest F-number at ``k`` = 8,
whose aperture is at most 15 elements wide. Compounding raises the ratio through
``G``, as the budget predicts. Widths stay within 0.48% of the reference.

``make accuracy-large`` measures these eleven:

==============================  ================  =  =========  ======  =============  ===========  ============
Configuration                   Angles (degrees)  F  Rows       G (dB)  Measured (dB)  Margin (dB)  Width change
==============================  ================  =  =========  ======  =============  ===========  ============
point_k4_a32                    32, -20 to +20    1  0 to 511   9.3     46.1           6.14         0.10%
speckle_k4_a32                  32, -20 to +20    1  0 to 511   8.7     46.2           6.19         -
point_k4_a1_r4096_end           0                 1  0 to 4095  4.6     43.0           2.97         0.42%
speckle_k4_a1_r4096_end         0                 1  0 to 4095  3.0     41.8           1.82         -
speckle_k4_a1_r4096             0                 1  0 to 4095  3.0     38.2           -1.78        -
point_k8_a32                    32, -20 to +20    1  0 to 511   7.4     45.2           5.22         0.03%
speckle_k8_a32                  32, -20 to +20    1  0 to 511   4.9     43.9           3.88         -
point_k8_a1_r4096_end           0                 1  0 to 4095  0.2     40.5           0.46         0.17%
speckle_k8_a1_r4096_end         0                 1  0 to 4095  -0.0    40.3           0.26         -
speckle_k8_a1_r4096             0                 1  0 to 4095  0.1     37.6           -2.38        -
point_k4_a8_r4096_aperture_end  8, -20 to +20     1  0 to 4095  6.0     43.4           3.43         0.17%
==============================  ================  =  =========  ======  =============  ===========  ============

With 32 angles the images reach 43.9 to 46.2 dB. The 4,096-row scenes whose
echoes end inside the record reach 40.3 to 43.4 dB, down to targets at row 4,037.

The two speckle scenes whose record is cut off miss 40 dB, at 38.2 dB (``k`` = 4)
and 37.6 dB (``k`` = 8). Their error sits in the last rows of the image, and the
budget prints where. Their worst 32-row band is rows 4,064 to 4,095, at 21.5 and
20.0 dB. Row by row the ratio is 34 and 25 dB at row 4,088 and falls to 3.4 and
4.3 dB at row 4,095. Left out of the image-wide sum, the last 3 rows raise the
ratio to 41.6 dB at ``k`` = 4, and the last 8 rows to 40.3 dB at ``k`` = 8. Near the
end of the record the equalizer and the filter read zeros for the samples past
``L``, as the contract says, and their product is no longer the flat response they
were designed for together. We expect any image as deep as its record (for example
2,560 rows of a 2,560-sample acquisition) to lose its last rows in the same way,
although only the 4,096-row case was run. No coefficient set can fill the missing
samples. We tried coefficients designed for ``G`` = 1, the lowest coherence gain
of the range (``coefgen.py --channels 1``, equalizer 1222, -519, 99), whose
one-channel error is 0.01 dB below that of the shipped set. Over all 54
configurations (``budget.py --set all --coef`` with that file) they moved the ratio
by -0.09 to +0.35 dB, raised the worst margin within the range from 0.01 to 0.03 dB
and gave 38.5 and 37.8 dB on the two cut-off scenes. That is too little to change
the shipped file, so it stays the design for ``G`` = 2. The two misses stand, and
``make accuracy-large`` exits with code 3.

Half-pitch grids
----------------

A half-pitch image has 256 columns, and column ``j`` lies at ``j / 2`` element
pitches. The datapath forms it with the filter, delays and window of a full-pitch
image, with lateral distances counted in half pitches, so we hold it to the same
two criteria. ``make accuracy`` measures 24 configurations on this grid: point
targets and speckle at ``k`` = 4 and 8, with one angle at 0 and at -20 degrees and
with eight angles over +-20 degrees, each at ``F`` = 1 and 2. Each has 512 rows
from row 0 and the scatterers of the full-pitch scenes, except that the middle
column of point targets sits midway between two elements. Widths are in
element pitches. Nothing saturated.

========================  ================  =  ======  =============  ===========  ============
Configuration             Angles (degrees)  F  G (dB)  Measured (dB)  Margin (dB)  Width change
========================  ================  =  ======  =============  ===========  ============
point_k4_a8_half          8, -20 to +20     1  3.8     43.0           3.01         0.22%
point_k4_a8_half_f2       8, -20 to +20     2  2.5     42.2           2.16         0.27%
point_k4_a1_half          0                 1  0.2     40.4           0.42         0.25%
point_k4_a1_half_f2       0                 2  0.4     40.8           0.80         0.16%
point_k4_a1m20_half       -20               1  0.2     40.3           0.28         0.18%
point_k4_a1m20_half_f2    -20               2  0.5     40.6           0.62         0.21%
speckle_k4_a8_half        8, -20 to +20     1  3.7     43.1           3.07         -
speckle_k4_a8_half_f2     8, -20 to +20     2  2.5     42.3           2.29         -
speckle_k4_a1_half        0                 1  0.3     40.5           0.54         -
speckle_k4_a1_half_f2     0                 2  0.6     40.9           0.92         -
speckle_k4_a1m20_half     -20               1  0.3     40.3           0.35         -
speckle_k4_a1m20_half_f2  -20               2  0.6     40.7           0.73         -
point_k8_a8_half          8, -20 to +20     1  2.1     41.8           1.75         0.12%
point_k8_a8_half_f2       8, -20 to +20     2  1.5     41.4           1.36         0.21%
point_k8_a1_half          0                 1  -0.0    40.3           0.30         0.41%
point_k8_a1_half_f2       0                 2  0.1     40.5           0.53         0.42%
point_k8_a1m20_half       -20               1  -0.0    40.1           0.06         0.28%
point_k8_a1m20_half_f2    -20               2  0.1     40.2           0.18         0.20%
speckle_k8_a8_half        8, -20 to +20     1  1.7     41.5           1.48         -
speckle_k8_a8_half_f2     8, -20 to +20     2  1.0     40.9           0.85         -
speckle_k8_a1_half        0                 1  -0.1    40.2           0.21         -
speckle_k8_a1_half_f2     0                 2  -0.1    40.4           0.37         -
speckle_k8_a1m20_half     -20               1  -0.1    40.1           0.07         -
speckle_k8_a1m20_half_f2  -20               2  -0.0    40.1           0.10         -
========================  ================  =  ======  =============  ===========  ============

Every half-pitch image meets 40 dB, from 40.06 dB (point targets at ``k`` = 8 with
one angle at -20 degrees) to 43.07 dB, and every width stays within 0.42% of the
reference. Against the same configuration at full pitch the ratio moves by -0.42
to +0.11 dB, except for the eight-angle point scene at ``k`` = 8, which measures
41.8 dB on the half-pitch grid and 42.7 dB on the full one. Its coherence gain is
lower on the finer grid (2.1 against 3.5 dB), and the budget's prediction falls
with it to 41.7 dB, so the error per channel is the same as at full pitch. The 24
configurations take about 43 s of the budget's CPU time.

Widths on the two grids should not be compared with each other. The eight-angle
point target at ``k`` = 8 is 0.60 pitches wide at -6 dB on the half-pitch grid and
1.01 on the full one, because the full grid samples the peak a whole pitch apart
and the width is interpolated linearly between columns.

The contract rounds the odd entries of ``RECIP`` up. In a one-off run with them
truncated, the integer model gave 35.4 dB on ``speckle_k8_a1_half`` and 39.9 dB on
``point_k4_a8_half``, because the window index then falls one step low wherever
``(D + V + 1) / (V + 1)`` is a whole number of 32nds. Full-pitch images use only
the even entries and did not change.

``make accuracy-large`` measures eight more half-pitch configurations, at ``F`` = 1:
32 angles on 512 rows, and one angle over all 4,096 rows of the longest acquisition
with the scatterers down to the deepest row whose echo the record holds whole (as
in the ``_end`` scenes of Operating range), each at ``k`` = 4 and 8 with point
targets and with speckle. They reach 40.1 to 46.2 dB, with widths within 0.30% of
the reference.

============================  ================  =========  ======  =============  ===========  ============
Configuration                 Angles (degrees)  Rows       G (dB)  Measured (dB)  Margin (dB)  Width change
============================  ================  =========  ======  =============  ===========  ============
point_k4_a32_half             32, -20 to +20    0 to 511   8.9     46.1           6.10         0.12%
speckle_k4_a32_half           32, -20 to +20    0 to 511   8.8     46.2           6.24         -
point_k4_a1_half_r4096_end    0                 0 to 4095  4.6     43.2           3.25         0.30%
speckle_k4_a1_half_r4096_end  0                 0 to 4095  3.0     41.9           1.91         -
point_k8_a32_half             32, -20 to +20    0 to 511   5.2     43.9           3.89         0.08%
speckle_k8_a32_half           32, -20 to +20    0 to 511   5.0     44.0           3.98         -
point_k8_a1_half_r4096_end    0                 0 to 4095  0.2     40.3           0.30         0.13%
speckle_k8_a1_half_r4096_end  0                 0 to 4095  -0.0    40.1           0.13         -
============================  ================  =========  ======  =============  ===========  ============

The test cases of ``make accuracy`` compare the integer model with the C++ model of
the block on two half-pitch scenes, and the images are equal bit for bit. One is
``point_k4_a8_half``. The other has speckle with one angle at -20 degrees, a nonzero
``T0`` and ``F`` = 0.125, so ``V`` reaches 64 by row 64 and the even columns take
the element at ``D`` = -64 with ``window[0]``. ``make accuracy-rtl`` also runs
``point_k4_a8_half`` through the full-size RTL and checks its image bit for bit
against both models.

Choice of the filter
--------------------

The budget runs the same scenes through the integer model with three other
filters, each designed by the same generator. The 8-tap filter reads rows ``n - 3``
to ``n + 4`` from 33 stored sets, and 6 x 128 takes
``t128 = (tx8 - T0 + 1 + rx8) >>> 1`` with a 7-bit phase and 65 stored sets. Every
other step is the one of the contract.

.. list-table::
   :header-rows: 1

   * - Scene
     - ``k``
     - Angles
     - 4 x 16 (dB)
     - 6 x 64 (dB)
     - 8 x 64 (dB)
     - 6 x 128 (dB)
   * - point
     - 4
     - 8
     - 33.4
     - 43.2
     - 44.3
     - 44.8
   * - speckle
     - 4
     - 8
     - 33.2
     - 43.0
     - 44.1
     - 44.9
   * - point
     - 4
     - 1
     - 29.9
     - 40.5
     - 41.8
     - 42.6
   * - speckle
     - 4
     - 1
     - 30.3
     - 40.6
     - 41.9
     - 42.9
   * - point
     - 8
     - 8
     - 32.8
     - 42.7
     - 43.9
     - 44.4
   * - speckle
     - 8
     - 8
     - 31.2
     - 41.4
     - 42.5
     - 43.4
   * - point
     - 8
     - 1
     - 30.2
     - 40.6
     - 41.9
     - 42.7
   * - speckle
     - 8
     - 1
     - 30.2
     - 40.4
     - 41.8
     - 42.4

The 4-tap, 16-phase filter of the requirements misses 40 dB by 6.6 to 10.1 dB. Its
two largest terms are the delay rounding to 1/16 sample (34.5 dB image-wide) and
the filter's own error (39.0 dB), and both are per-channel errors that the image
does not average. No design of four taps helps, because even 64 phases leave the
float design at 36.0 dB per channel (table below). Nothing saturated with any
filter, and the widths changed by at most 0.81% (4 x 16), 0.16% (8 x 64) and 0.24%
(6 x 128).

All three larger filters meet 40 dB in every configuration of the comparison, and
we ship the smallest of them. On these scenes 6 x 64 keeps 0.4 dB in the worst case
(speckle at ``k`` = 8 with one angle), 8 x 64 keeps 1.8 dB and 6 x 128 keeps 2.4 dB.
Over the operating range 6 x 64 keeps 0.01 dB, and the larger filters were not run
there. Against 8 x 64 it needs six multiplies per contribution instead of eight and
stores 198 coefficients instead of 264. Against 6 x 128 it stores 33 sets instead
of 65 and has one phase bit fewer. The smaller sizes fall short already in the
float design of the next table, which leaves out most delay terms. 6 x 32, 4 x 64
and 8 x 32 reach only 36.2, 36.0 and 36.6 dB per channel, and a one-angle image
(``G`` near 1) gets about the per-channel figure. These smaller sizes were not run
through the integer model.

``python3 dv/accuracy/coefgen.py --sizes`` designs other filter sizes with the same
method and gives their float figures, which leave out the delay terms other than
the phase rounding and the integer rounding:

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
     - 32
     - 36.2
     - 36.2
     - 39.7
   * - 6
     - 64
     - 40.7
     - 40.7
     - 44.1
   * - 6
     - 128
     - 43.4
     - 43.4
     - 46.5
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

Equalizer and capture
---------------------

The shipped equalizer (1231, -531, 104) has a gain of 0.61 to 1.55 across the -6 dB
band, 2.02 at the upper -20 dB edge and 2.44 at the Nyquist frequency. The joint
design gives it that shape because the filter makes up the rest, so the product
stays flat across the band. Input near full scale, or strong noise near the
Nyquist frequency, can therefore saturate in capture, where it is counted. The
accuracy scenes peak at 6,000 and never saturate.
