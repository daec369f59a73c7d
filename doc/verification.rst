Colonia-BF verification plan
============================

The block counts as verified when every test below passes at its sizes and seeds,
the coverage run reaches 90% of the RTL's lines and 90% of its branches (each
exclusion carries its reason in the exclusion list), and every cover point of this
plan has been hit at least once. The tests check results against the reference
model bit for bit, and the RTL's own concurrent assertions run in every simulation.

Cover points
------------

A cover point is a concurrent ``cover property`` in a checker that is bound to the
RTL module it observes, so the RTL itself carries none of them. Every build of every
test elaborates the checkers of the modules it contains, which means a point can be
hit by a unit test as well as by a top-level test. The coverage report sums each
point over its instances and builds, lists it with its count, and fails when a point
of this table is missing from the coverage data or was never hit.

The last column names the tests that hit the point in the coverage run. A point
marked "none yet" is kept and reported as missed.

Use cases
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Observes
     - Hit by
   * - ``compound_8_angles_backpressure``
     - the last angle of an 8-angle ensemble is added in while the image write
       channel is held
     - ``top_compound``
   * - ``single_angle``
     - a band of a single surviving angle goes straight to the output stage
     - ``compound``, ``datapath``, ``top_corners``, ``top_errors``, ``top_single``
   * - ``descriptor_change``
     - the next ensemble's first band comes from a descriptor with another ``K``,
       ``FNUM``, ``T0``, grid, shift or angle 0
     - ``datapath``, ``top_corners``, ``top_errors``, ``top_reset``, ``top_single``
   * - ``ensembles_back_to_back``
     - bands of two ensembles in different banks follow each other with no gap
     - ``datapath``
   * - ``pitch_change_back_to_back``
     - bands of two ensembles of different pitch follow each other with no gap
     - ``datapath``
   * - ``pitch_change``
     - the compound accumulator's passes change pitch from one tile to the next
     - ``compound``
   * - ``pitch_full_to_half``
     - the scheduler walks a half-pitch ensemble right after a full-pitch one
     - ``sched``
   * - ``pitch_half_to_full``
     - the scheduler walks a full-pitch ensemble right after a half-pitch one
     - ``sched``
   * - ``full_pitch_positive_sine``
     - a full-pitch band is prepared for an angle with a non-negative sine
     - ``delay_gen``
   * - ``full_pitch_negative_sine``
     - a full-pitch band is prepared for an angle with a negative sine
     - ``delay_gen``
   * - ``half_pitch_even_positive_sine``
     - the first half of a half-pitch band, non-negative sine
     - ``delay_gen``
   * - ``half_pitch_even_negative_sine``
     - the first half of a half-pitch band, negative sine
     - ``delay_gen``
   * - ``half_pitch_odd_positive_sine``
     - the second half of a half-pitch band, non-negative sine
     - ``delay_gen``
   * - ``half_pitch_odd_negative_sine``
     - the second half of a half-pitch band, negative sine
     - ``delay_gen``
   * - ``half_pitch_halves_back_to_back``
     - the second half of a half-pitch band starts right behind the first half's last beat
     - ``delay_gen``
   * - ``half_pitch_row_zero_single``
     - row 0 of an even half-pitch column is built with the single element under it
     - ``delay_gen``
   * - ``half_pitch_row_zero_pair``
     - row 0 of an odd half-pitch column is built with the two elements either side
     - ``delay_gen``
   * - ``half_waits_for_second``
     - a prepared first half waits for its second half before it issues
     - ``sched``
   * - ``half_second_after_abort``
     - an abort arrives while a first half is issued and its second half is offered
     - ``sched``
   * - ``half_second_issued_aborted``
     - the second half of an aborted ensemble's band is issued
     - ``sched``
   * - ``half_pitch_middle``
     - a middle angle of a half-pitch tile is added into the compound tile
     - ``compound``
   * - ``half_pitch_last``
     - the last angle of a half-pitch tile goes to the output
     - ``compound``
   * - ``desc_half_pitch_accepted``
     - a half-pitch descriptor passes every check
     - ``desc``
   * - ``desc_half_span_rejected``
     - a half-pitch descriptor fails the band-span check alone
     - ``desc``
   * - ``desc_pitch_rejected``
     - a descriptor with pitch code 2 or 3 fails that check alone
     - ``desc``
   * - ``cpl_sat_beyond_full_pitch``
     - a record counts more saturated pixels than a full-pitch image holds
     - ``desc``

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Observes
     - Hit by
   * - ``delay_before_time_zero``
     - a serving slice's depth-0 delay is negative
     - ``datapath``, ``interp_slice``, ``top_corners``
   * - ``delay_past_acquisition``
     - a serving slice's last-depth delay lies at or past the acquisition's length
     - ``datapath``, ``interp_slice``, ``top_corners``, ``top_errors``
   * - ``masked_element``
     - a captured row with at least one channel masked
     - ``capture``, ``top_corners``
   * - ``one_element_row_zero``
     - row 0 is built with a half-width of 0, so only offset 0 is weighted
     - ``datapath``, ``delay_gen``, ``top_compound``, ``top_corners``, ``top_errors``,
       ``top_reset``, ``top_single``, ``top_stream``
   * - ``angle_change_buffer_full``
     - the first band of a pass is prepared while the next pass's reads wait on a
       full channel buffer
     - ``sched``, ``top_compound``, ``top_corners``, ``top_errors``, ``top_reset``,
       ``top_stream``
   * - ``full_length_steep_angle``
     - the last band of a 4,096-row image of a 4,096-sample acquisition is prepared
       at an angle of 20 degrees or more either way
     - ``top_corners``

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Observes
     - Hit by
   * - ``ring_full_drop``
     - an acquisition start finds its slot still in use
     - ``capture_writer``, ``top_errors``
   * - ``fifo_overflow_in_acquisition``
     - a full capture FIFO refuses a row after the first
     - ``capture``, ``top_errors``
   * - ``fifo_overflow_at_start``
     - a full capture FIFO refuses the first row of an acquisition
     - ``capture``
   * - ``rf_write_error``
     - an error response on the RF port's B channel
     - ``capture_writer``, ``top_errors``
   * - ``rf_read_error``
     - an error response on the RF port's R channel
     - ``sched``, ``top_errors``
   * - ``img_write_error``
     - an error response on the image port's B channel
     - ``desc``, ``top_errors``
   * - ``img_read_error``
     - an error response on the image port's R channel (a descriptor read)
     - ``desc``, ``top_errors``
   * - ``desc_bad_count``
     - a descriptor with ``NUM_ANGLES`` outside 1 to 32
     - ``desc``
   * - ``desc_invalid``
     - a descriptor that fails one of the checks that lead to an ``INVALID`` record
     - ``desc``, ``top_corners``, ``top_errors``
   * - ``desc_span_rejected``
     - a descriptor that fails the band span bound and no other check
     - ``desc``, ``top_corners``
   * - ``cpl_ring_full``
     - no completion entry is free once the reserved records are counted
     - ``desc``

Resets
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Observes
     - Hit by
   * - ``core_reset_reads_outstanding``
     - the core reset is asserted with RF read bursts outstanding
     - ``top_reset``
   * - ``core_reset_writes_outstanding``
     - the core reset is asserted with RF write bursts outstanding
     - ``capture_writer``
   * - ``frame_reset_in_acquisition``
     - the frame reset is asserted while an acquisition is open
     - ``capture``, ``top_reset``
   * - ``apb_after_core_reset``
     - an APB access in the first core cycle after the core reset
     - ``top_compound``, ``top_corners``, ``top_errors``, ``top_reset``,
       ``top_single``, ``top_stream``
   * - ``arm_held_for_coef_set``
     - a ``CTRL.ARM`` taken while both coefficient sets are in use
     - ``regs``, ``top_epochs``
   * - ``arm_hold_released``
     - a waiting arming proceeds once a set is free
     - ``regs``, ``top_epochs``
   * - ``disarm_while_arm_held``
     - a ``CTRL.DISARM`` while an arming waits for a set
     - ``regs``
   * - ``apb_after_frame_reset``
     - an APB access in the first core cycle after the frame reset
     - ``top_reset``
   * - ``start_after_frame_reset``
     - a frame with a start in the first frame cycle after the frame reset, which
       the frame domain refuses as it leaves reset
     - ``top_reset``
   * - ``start_after_frame_domain_reset``
     - a frame with a start in the first frame cycle that the frame domain takes
       after the frame reset
     - ``top_reset``

Flow control
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Observes
     - Hit by
   * - ``window_read_waits``
     - an RF read waits because it would pass released + 512
     - ``sched``, ``window_ctrl``, ``top_compound``, ``top_corners``, ``top_errors``,
       ``top_reset``, ``top_stream``
   * - ``window_band_waits_rows``
     - the next band waits because its highest position has not landed
     - ``sched``, ``window_ctrl``, ``top_compound``, ``top_corners``, ``top_errors``,
       ``top_reset``, ``top_single``, ``top_stream``
   * - ``window_band_waits_queue``
     - a landed band waits because four bands are in flight
     - ``window_ctrl``
   * - ``window_release_held``
     - with no band in flight, released stops at landed below the next band's low
     - ``sched``, ``window_ctrl``, ``top_corners``, ``top_single``
   * - ``out_credits_exhausted``
     - a band with its table ready waits because all four output band buffers are held
     - ``sched``
   * - ``rf_reads_at_limit``
     - 32 RF read bursts are held
     - ``sched``, ``top_compound``, ``top_corners``, ``top_errors``, ``top_reset``,
       ``top_single``, ``top_stream``
   * - ``rf_writes_at_limit_commit``
     - a burst is committed while its acquisition's tracker still counts 16 RF write
       bursts and a response for that tracker is taken
     - ``capture_writer``
   * - ``rf_aw_backpressure``
     - ``AWVALID`` without ``AWREADY`` on the RF port
     - ``capture_writer``, ``top_compound``, ``top_corners``, ``top_errors``,
       ``top_reset``, ``top_single``, ``top_stream``
   * - ``rf_w_backpressure``
     - ``WVALID`` without ``WREADY`` on the RF port
     - ``capture_writer``, ``top_compound``, ``top_corners``, ``top_errors``,
       ``top_reset``, ``top_single``, ``top_stream``
   * - ``rf_ar_backpressure``
     - ``ARVALID`` without ``ARREADY`` on the RF port
     - ``sched``, ``top_compound``, ``top_corners``, ``top_errors``, ``top_reset``,
       ``top_single``, ``top_stream``
   * - ``img_aw_backpressure``
     - ``AWVALID`` without ``AWREADY`` on the image port
     - ``desc``, ``top_compound``, ``top_corners``, ``top_errors``, ``top_reset``,
       ``top_single``, ``top_stream``
   * - ``img_w_backpressure``
     - ``WVALID`` without ``WREADY`` on the image port
     - ``desc``, ``top_compound``, ``top_corners``, ``top_errors``, ``top_reset``,
       ``top_single``, ``top_stream``
   * - ``img_ar_backpressure``
     - ``ARVALID`` without ``ARREADY`` on the image port
     - ``desc``, ``top_compound``, ``top_corners``, ``top_errors``, ``top_reset``,
       ``top_single``

``RREADY`` and ``BREADY`` are held high while the core is out of reset, so the R and
B channels cannot be held by the block and have no backpressure point.

Tests
-----

Every test is self-checking and fails on the first mismatch or assertion. "Both"
sizes means the reduced build (16 channels, 2 depths) and the full build. ``make
test`` runs every test at the reduced size and the first seed of ``top_single`` and
``top_compound`` at full size. ``make test-full`` runs every other full-size seed.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Test
     - Sizes
     - Checks
   * - ``acq_ring``
     - both
     - slot ownership and status against a reference ring under random capture and
       scheduler traffic, the free count in every cycle, and a core reset with slots
       in use followed by directed takes, frees and a discard, alone and together
   * - ``capture``
     - both
     - frame-domain capture against the model: framing, offset, mask, equalizer,
       saturation, lost starts, the set crossing at arming, a frame reset alone while
       armed or disarmed with the frames it refuses and does not count (from the edge
       that samples the pin low through the first that samples it high), and that
       every ``DISARM`` reaching the frame domain finds capture armed there
   * - ``capture_writer``
     - both
     - the entry stream into slots through an AXI write memory with stalls and error
       responses, with the real acquisition ring
   * - ``chbuf``
     - both
     - landed beats and window reads against an array model
   * - ``compound``
     - both
     - random role sequences against a behavioural accumulator
   * - ``datapath``
     - both
     - the whole datapath bit-exact against the model, with the testbench as
       scheduler, RF landing and image memory
   * - ``delay_gen``
     - both
     - every base and ring entry of bands up to row 4,095, both banks, bands back
       to back and with gaps
   * - ``delay_sqrt``
     - both
     - every row with every offset for several ``K`` and random operands, with bias
       and maximum error
   * - ``desc``
     - both
     - descriptor engine and image port: checks, banks, epochs, record order, a
       completion ring that fills up, and the ticket hold from the cycle after a
       failed record response's handshake until ``HALTED``, with no hold outside a
       halt from the first cycle after every reset until a record response fails
   * - ``interp_slice``
     - both
     - every slice and depth against the model's delay, filter and apodization
   * - ``out``
     - both
     - pixels, image writes, credits, aborts and throughput under write backpressure,
       and core resets at a random cycle, with an AW request or a W beat waiting and
       as a band arrives, each followed by both cut tags written again with no stale
       burst, beat, credit or abort mark
   * - ``regs``
     - both
     - directed and random APB traffic, events and resets against a register model,
       the reserved coefficient words, the performance counters summing to
       ``PERF_CYCLES`` when stopped, ``ACQ_FREE`` against a free count that moves
       every cycle, with reads back to back and core resets, and counter reads set up
       from 2 cycles before to 3 cycles after a carry out of the low half, for event
       counters and for counters that take a count, among them the carry from
       0x0000_FFFF to 0x0001_0000
   * - ``sched``
     - both
     - the scheduler and acquisition ring with the testbench as descriptor engine,
       capture, datapath and RF memory, exactly one performance cause in every
       cycle, a directed phase for each idle cause, a phase that runs an ensemble
       to its ``done`` and then offers no ticket for a while (counted idle), a
       phase in which the descriptor engine's hold keeps a ready ticket
       unaccepted (counted idle) and then holds random tickets through their
       lookup, image write errors timed around the cycle in which a finished
       ensemble's ``done`` is handed out, and a core reset in mid-traffic followed by a full phase, with every request
       output checked low in the first cycle out of reset
   * - ``sum_net``
     - both
     - random contributions and column tags against a direct sum
   * - ``window_ctrl``
     - both
     - a random scheduler against unwrapped stream positions, including bands of the
       largest span
   * - ``top_compound``
     - both
     - 8-angle compounding at 20 kHz PRF under random backpressure, and ensembles
       captured ahead, whose cycles per angle (at most 22,470) and busy share (at
       least 90%) are asserted at full size
   * - ``top_stream``
     - both
     - back-to-back 8-angle ensembles at 20 kHz PRF under backpressure with no
       acquisition dropped, the sustained figures and the use of every AXI channel.
       After each record ``ACQ_FREE`` is read once the ring is still: ``FREE`` counts
       the acquisitions not yet beamformed, and ``FREE_MIN`` never reaches 0. The
       acquisitions waiting at each record's data beat must not exceed those at the
       first record by more than one. ``PERF_CYCLES`` must equal the enabled cycles
       at every record and over the run, and ``PERF_BUSY`` must equal 8 ``R`` cycles
       per angle (4 ``R`` in the reduced build) over the run, and at every record lie
       between the angles recorded so far and those of later ensembles whose rows
       have all been sent.
   * - ``top_stream_long``
     - both
     - ten 8-angle ensembles streamed without a break, 80 acquisitions against the
       ring's 64 slots, at 20 kHz PRF (every 3,500 frames in the reduced build).
       No acquisition may be dropped, every image is compared, ``FREE_MIN`` never
       reaches 0, and the backlog and counters are checked as in ``top_stream`` at
       every record. At full size it runs only in ``make test-full``.
   * - ``top_single``
     - both
     - single-angle ensembles back to back, each with its own descriptor, and the
       record interrupt
   * - ``top_gsps``
     - both
     - 2,560-sample acquisitions at 7.0 GSPS (one every 22,470 cycles) through four
       8-angle ensembles under backpressure, no acquisition dropped, and over the
       three after the first the cycles per angle, the array busy fraction and the
       use of every AXI channel. The reduced build gets its acquisitions every 3,500
       frames and checks no speed figure. The backlog at every record and the
       counters are checked as in ``top_stream``.
   * - ``top_overload``
     - both
     - acquisitions back to back with every frame valid until the ring overflows,
       whole acquisitions dropped and counted, each dropped angle in its record's
       mask, then a 20 kHz stream with no drop after its first ensemble, and 64 free
       slots once the queue has drained. ``ACQ_FREE`` is read throughout: ``FREE_MIN``
       is 0 around the first ring drop and ``FREE`` is 64 once drained. With the
       engine off the drained ring then takes exactly 64 acquisitions, while ``FREE``
       never rises, passes through at least 32 values and reads with ``FREE_MIN``
       equal to it, and a read at the full ring and the read after it return 0 in
       both fields.
   * - ``top_slow_writes``
     - both
     - two acquisitions back to back at the full frame rate (160 rows in the reduced
       build, 100 at full size) with each capture write response 495 to 510 cycles
       after its burst's last beat, so that one acquisition holds the 16 unanswered
       bursts that the capture writer allows. The harness must see 16 bursts of one
       slot unanswered and never more, no acquisition may be dropped, and the 2-angle
       image and the captured rows are compared.
   * - ``top_write_pace``
     - both
     - two 4,096-row acquisitions back to back at the full frame rate with each
       capture write response 445 to 460 cycles after its burst's last beat, which
       capture must keep pace with. The harness must see 16 bursts unanswered and
       never more, no acquisition may be dropped, and the image and the captured rows
       are compared. A third acquisition at 540 to 560 cycles must then be dropped in
       capture, counted in ``CNT_DROP_FIFO`` and set ``IRQ_STATUS.DROP``, and a fourth
       at the memory's own latency is captured and beamformed. The dropped acquisition
       is angle 0 of a 2-angle ensemble (record ``DROPPED``, mask 0x1), because the
       model ends an acquisition only at its last frame and would not yet expect the
       record of an ensemble whose only angle was dropped. Each run prints, for every
       acquisition, the response times, the most bursts unanswered and the most rows
       not yet written behind the frame input. ``+pace_min=N`` moves the first window
       to N to N + 15 cycles.
   * - ``top_counter_reads``
     - small
     - the 32-bit counters read over APB at random phases and back to back while they
       count through the wrap of their low 16 bits, several times each. Every read must
       be a value the counter held: never lower than the read before, never more ahead
       than it could have counted since. ``PERF_CYCLES`` must equal the enabled cycles
       exactly in every read, with ``CTRL.ENABLE`` cleared on both sides of a wrap and
       set again, ``PERF_IDLE`` (no descriptor) and ``PERF_STARVED`` (a descriptor
       waiting for its starts) must keep pace with it, and the six causes must add up
       to it, exactly while stopped and between its values at the first and last cause
       read while counting. ``CNT_CAPTURE_SAT`` takes a full row of saturated samples
       per frame and must stay within the frame-domain reset's loss window of the rows
       sent. Writes to the counters are ignored, and a core reset in the cycle
       ``PERF_CYCLES`` wraps clears every counter. A record of more than 2^16 cycles
       and 2^16 saturated pixels is written, and every record's cycle count must lie
       between its last image write response less its first RF read and its data beat
       less its descriptor read.
   * - ``top_reconfig``
     - both
     - a streamed run in which every ensemble has other angles, ``K``, F-number,
       grid and output shift than the one before
   * - ``top_corners``
     - small
     - delays before time zero and past the acquisition, masked elements, a
       one-element aperture, the band span bound, valid held high, epoch changes and
       4,096-sample acquisitions at +-20 degrees
   * - ``top_errors``
     - small
     - error responses on the RF and image ports, invalid descriptors, a capture FIFO
       overflow, a full ring and a descriptor read error
   * - ``top_abort``
     - both
     - the time from an RF read error or an image write error to the aborted record
       and to the next ensemble's first band
   * - ``top_image``
     - full, under ``make accuracy-rtl`` only
     - one accuracy scene through the block, its image written out for the ratio,
       the widths and the bit-exact comparison with the NumPy and C++ models
   * - ``top_cpl_error``
     - small
     - an error response on a completion record write, the halt and the resumed record
   * - ``top_cpl_error_queue``
     - small
     - a record write error with two ensembles started behind the failed one and two
       more queued. The halt, ``CPL_HEAD`` and ``CNT_ENSEMBLES`` are checked, no
       ensemble may start while halted, and every ensemble behind is bit-exact after
       ``CTRL.RESUME``.
   * - ``top_cpl_error_waiting``
     - small
     - a record write error while the next descriptor's ticket waits for an
       acquisition still being captured. That ensemble must not start (no RF read,
       no record) until ``CTRL.RESUME``, after which its record goes into the failed
       entry.
   * - ``top_disarm``
     - small
     - ``CTRL.DISARM`` while arming, in mid-acquisition and between acquisitions
   * - ``top_disarm_arming``
     - small
     - ``CTRL.DISARM`` while arming with no start in between: an empty epoch, starts
       right after ``STATUS`` shows the arming over taken by no epoch, and the next
       descriptor starting the epoch after at number 0
   * - ``top_epochs``
     - small
     - three armings in a row while the first epoch's ensembles wait, each epoch with
       its own interpolation table, so that the third arming waits for a coefficient
       set. Frames and an ``ARM`` during the wait are ignored, and ``STATUS`` keeps
       the old epoch until the arming is sent. A later arming waits while the engine
       runs.
   * - ``top_epoch_pattern``
     - small
     - four 8-angle descriptors queued, re-armed after 12 starts and again after 8
       starts of the second epoch, once with the engine held off and once with it
       running. Every arming completes and every image and record is compared.
   * - ``top_arm_cpl_error``
     - small
     - the record write of the older epoch's last ensemble fails while an arming waits
       for a coefficient set. The arming completes on the halted engine, nothing
       starts before ``CTRL.RESUME``, and both later epochs beamform with their own
       tables.
   * - ``top_arm_wait_reset``
     - small
     - a frame-domain reset while an arming waits for a coefficient set cancels the
       arming. No epoch starts when the set frees, starts are ignored, and the next
       ``ARM`` takes the registers as they are.
   * - ``top_arm_wait_disarm``
     - small
     - a ``CTRL.DISARM`` while an arming waits for a coefficient set is held until the
       wait ends, and the epoch then starts and ends with no start in it.
       ``STATUS.ARMING`` stays set until then.
   * - ``top_arm_wait_race``
     - small
     - a frame-domain reset swept across the end of an arming wait with the engine
       running, in 96 trials from 2,500 cycles before to 400 cycles after the write
       response of the record that frees the older set, at two image write latencies
       and half of them with valid frames through the race. A reset that the frame
       domain takes before that record's data beat cancels the arming or arms it
       after the reset, one long before it cancels, one after ``STATUS.ARMED`` ends
       the new epoch, and ``STATUS`` never goes back to the old epoch. Every record,
       image and counter is compared, ``CNT_IGNORED_FRAMES`` after a reset against
       the loss that the specification allows for the frames just before it, an
       ensemble follows each reset, and the drained ring then takes 64 acquisitions.
   * - ``top_reset``
     - small
     - each reset alone in mid-traffic, re-arming, a bit-exact ensemble after each,
       and accesses in the first cycle after each reset. ``ACQ_FREE`` reads 0x4040
       right after each core reset, and a frame-domain reset with the engine off
       frees none of the three slots that a queued ensemble holds.

The top-level harness checks every read of ``ACQ_FREE`` against the model. The
block takes a slot a few cycles after the model sees the start frame, and frees an
ensemble's slots before its record, which is where the model learns of it. So the
model predicts the two fields only when the ring has been still, with no start
frame, register write, record or reset in the last 1,000 core cycles. Such a read
is exact unless an ensemble has all its acquisitions but no record yet, whose slots
widen the range. Other reads are checked against ``FREE_MIN <= FREE <= 64``, and
``FREE_MIN`` is left open until the next still read.

Memory model
~~~~~~~~~~~~

Each port of the top-level harness is a DRAM model that answers in order after 300
ns (144 cycles). A test can give the write responses a latency of their own, as
``top_slow_writes`` and ``top_write_pace`` do on the RF port. Under random
backpressure the model draws, from the test's seed, the share of cycles in which
each channel is ready or valid, and keeps it for the run. The heavy level (``top_compound`` and the reset and epoch
tests) draws the address and response channels from 40% to 95% and adds up to 96
cycles of latency to each burst.

The data channels (``RVALID`` and ``WREADY``) are drawn from 70% to 95% at every
level, because the block may use up to 70% of each channel. A memory that serves
fewer beats starves the array whatever the scheduler does, and the throughput
figures would then measure the memory. For example, an ``RVALID`` share of 57% on
the RF port caps the reads at 57% of the channel, while eight angles over 20 degrees
need about 61% at full rate (Colonia-BF architecture, Flow control and budgets).

The throughput targets must hold for every draw, so ``make test-full`` runs
``top_compound`` at eight seeds at full size and ``top_stream`` and ``top_gsps`` at
three.

The coverage run leaves out every full-size build except that of ``delay_gen`` to
save time, and runs every test at the reduced size with all its seeds.
