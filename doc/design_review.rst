Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
worked concrete cases through it. Each fault below was shown with a failing case and
the plan was changed. The last column names the test or run that covers the fix,
or says that it is not written yet.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An image write error of ensemble e arrives about 240 cycles after its last
       band, while e+1 runs. Aborting "the current ensemble" kills e+1 and reports
       e as good. An RF read error on e+1's prefetch while e drains is the mirror
       case.
     - high
     - Every burst carries its ensemble's tag, an error aborts only the tagged
       ensemble, and each record takes its own status.
     - ``top_errors``: an image write error on the last image burst of one
       ensemble while the next runs, and an RF read error on the first read of
       another; only the tagged ensemble is aborted, its neighbours are bit-exact
   * - 2
     - A core reset in mid-burst. AXI cannot abandon a burst, so stale beats and
       responses shift every later transfer.
     - high
     - The core reset is ARESETn of both ports, so the interconnect and memory reset
       with it. Responses with nothing outstanding are dropped and asserted.
     - ``top_reset``: core reset in mid-traffic with the memory model reset
       alongside, then re-arming and a bit-exact ensemble, and an APB access in the
       first cycle after the reset
   * - 3
     - A frame-only reset sets the FIFO write pointer to zero. The Gray code jumps
       several bits and the core sees up to 27 stale rows, possibly with a start.
     - high
     - Each domain's reset is synchronized into the other, and the FIFO pointers and
       synchronizers stay at zero until a handshake completes.
     - ``capture`` unit test (frame reset alone mid-acquisition, concurrent
       assertion that a synchronized Gray pointer moves at most one step) and
       ``top_reset`` (frame reset mid-acquisition, no phantom slot)
   * - 4
     - A frame reset spanning an acquisition start. The start is never seen, so
       every later ensemble compounds RF one angle off with good records.
     - high
     - A frame reset disarms capture and ends the epoch. The ensemble that spans it
       ends with ``EPOCH_END`` and software re-arms at angle 0.
     - ``top_reset``: frame reset in the middle of an ensemble's angles, record
       with ``EPOCH_END``, re-arming, then a bit-exact ensemble
   * - 5
     - A band whose rows span 510 to 512 positions. The 4-row group of its high row
       never fits below released + 512, so the read and the band wait on each other
       for ever.
     - medium
     - The descriptor check bounds the aligned band span to 512 positions, and the
       window controller's progress is proven.
     - ``window_ctrl`` unit test (169 bands at an aligned span of exactly 512 run
       to completion) and its proof (``formal/window_ctrl.sby``, unbounded by
       PDR), and ``top_corners`` (the largest accepted span runs to completion,
       the descriptor just over it is rejected)
   * - 6
     - Unclipped band ranges. The last 13 bands of a 2,560-row angle need rows past
       the acquisition that are never fetched, so the last ensemble of a run never
       completes. A large t0 also breaks the monotonic band low positions.
     - high
     - Band ranges are clipped to the segment's clipped range before they become
       positions.
     - ``sched`` unit test (t0 of +250 rows, delays past the acquisition, the last
       ensemble of a run completing) and ``top_corners`` (delays before time zero
       and past the acquisition, bit-exact)
   * - 7
     - A transport layer that holds valid high. An acquisition runs to 4,096 samples
       and swallows the next start, so every second acquisition vanishes.
     - medium
     - A start always closes the open acquisition, and the configured length caps
       it.
     - ``capture`` unit test (continuous valid, length cap) and ``top_corners``
       (valid held high between starts, every start gets a slot)
   * - 8
     - Two output band buffers held from issue to drain need latency plus drain
       within 64 cycles. With about 30 stages and 70% write-ready each band loses
       about 10 cycles and single-angle ensembles miss the cycle target.
     - medium
     - Four band buffers.
     - ``out`` unit test: at 70% random write-ready the full build never waited
       for a credit; the single-angle cycle target at the top level is not yet
       measured at full size
   * - 9
     - Phase-by-phase 4-tap filter design leaves an error common to every channel
       of about -32 dB, and a joint design only about -38 dB, short of 40 dB.
     - high
     - The reference is ideal band-limited interpolation, capture gains a shared
       5-tap equalizer designed jointly with the phase sets, and the budget is
       computed before the datapath is fixed.
     - ``make accuracy``; the 40 dB target is missed (see the accuracy document)
   * - 10
     - A truncating square root biases every channel by -1/64 sample, a pure time
       shift worth about -32 dB.
     - high
     - Three extra digits and rounding to nearest. Bias at most 1/512 and error at
       most 1/128 sample.
     - ``delay_sqrt`` unit test: every row with every offset for several ``k``,
       plus random operands, exact against the contract; bias and maximum error
       asserted
   * - 11
     - A transmit delay accumulated over 4,095 rows in a 24-bit add keeps 12
       fraction bits and drifts by up to 0.5 sample.
     - high
     - 23 fraction bits, exact integer accumulation re-seeded every band from a
       per-row product, adds split at 24 bits with a registered carry.
     - ``delay_gen`` unit test: every base and ring entry of bands up to row 4,095
       at 20 degrees, ``k`` = 4 and 8, against the reference model
   * - 12
     - An ensemble that writes no image has nothing to trigger its record, so
       records overtake each other or never appear.
     - medium
     - A record follows the last image response, or the end of processing for an
       ensemble without image. Records are written in ensemble order.
     - ``desc`` unit test and ``top_errors`` (an invalid descriptor between two
       good ones, records in order)
   * - 13
     - The read budget assumed 5 bursts in flight where a 20-degree segment needs
       about 7, and 10 after a segment change.
     - low
     - Figure corrected; 32 outstanding reads are provided.
     - ``top_compound`` at full size under 300 ns latency: 20,706 cycles per angle,
       at most 32 reads outstanding (run by hand; CI runs it at the reduced size)
   * - 14
     - Software stops capture after 12 acquisitions of an 8-angle ensemble, queues
       B and C and re-arms. One reading of the plan gives B the new acquisitions and
       leaks the four old slots, another compounds C's angles with B's data.
     - high
     - The specification defines the end of an epoch: queued descriptors use up
       complete old sets, a partial set ends with ``EPOCH_END``, leftover slots are
       freed and counted, and later descriptors start at sequence 0.
     - ``desc`` unit test (the specification's worked example) and ``top_corners``
       (epoch changes with leftover acquisitions discarded)
   * - 15
     - The start of the last acquisition of a burst is lost at a full FIFO. No later
       row carries the report, so the ensemble waits for it for ever.
     - high
     - Lost starts and drop marks are held on the frame side and pushed as entries
       without data as soon as the FIFO has room.
     - ``capture`` unit test (lost starts reported with no later row)
   * - 16
     - A completion ring without a read pointer. Software delayed by 10 ms loses 9
       of 25 records to overwriting.
     - medium
     - Software writes ``CPL_TAIL``. An ensemble starts only with a free record
       entry.
     - ``desc`` unit test (a completion ring filling up, the engine waits for
       ``CPL_TAIL``)
   * - 17
     - Capture settings written at 480 MHz and used at 62.5 MHz with no defined
       crossing or time of effect. An ensemble can be filtered with an equalizer
       that does not match its interpolation coefficients, or a multi-bit offset
       sampled mid-change.
     - medium
     - The capture set crosses as one set by handshake at arming, and the
       interpolation coefficients are bound to the same epoch.
     - ``capture`` unit test (the set crosses by handshake at arming) and
       ``top_corners`` (new masks at an arming)

Noted, not a fault: at k of about 8.9 (7 MHz arrays at lambda pitch) and 20 degrees,
angle and tile changes stall, by about 2,400 cycles per angle in ascending angle
order and about 1,400 with alternating order. The interface specification describes
the stall and the angle-order guidance.

Interpolation redesign
----------------------

The change to 8 taps by 64 phases, the half coefficient table and the two kept
coefficient sets was reviewed the same way before its RTL was written, against the
specification and the change alone.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - Four descriptors queued, arming, re-arming after 12 starts, then a third
       arming after 8 starts of the second epoch. The first epoch's set stays in
       use until the engine passes that epoch's recorded tail, which lies after a
       descriptor that belongs to the waiting third epoch, so the arming waits on
       itself for ever.
     - high
     - A set is free once the engine has moved on to a later epoch (the recorded
       tail or every start of the epoch taken) and every ensemble served from the
       epoch has ended.
     - ``desc`` unit test (an arming held until the older epoch's last record) and
       ``top_epochs`` (three armings in a row); the four-descriptor pattern itself
       is not written yet
   * - 19
     - The record write of the older epoch's last ensemble fails while an arming
       waits. The record is never written, so the set never frees.
     - high
     - An ensemble ends when its record write completes, with or without error.
     - not written yet
   * - 20
     - Coefficients written while an arming waits are taken at the end of the
       wait, mixing two tables in one epoch.
     - high
     - Software must not write the shadowed registers while ``STATUS.ARMING`` is
       set; the specification says so. A copy taken at the ``ARM`` write would cost
       another 3,168 flops.
     - not tested (a rule for software)
   * - 21
     - A frame-domain reset while an arming waits: the outcome is not defined.
     - medium
     - The reset cancels an arming that still waits; one whose wait has ended goes
       ahead.
     - ``desc`` unit test (a frame reset during the wait)
   * - 22
     - A ``DISARM`` during the wait, and a wait that cannot end because the engine
       is disabled or halted or the completion ring is full.
     - medium
     - The ``DISARM`` is held as while arming, and the specification lists the
       conditions for the wait to end.
     - ``desc`` unit test (``DISARM`` during the wait)
   * - 23
     - The band-span example still quoted 221 rows, and the text said that a delay
       before time zero reads zero taps, which is not true within the eight taps'
       reach.
     - low
     - The example gives 225 rows, and the text names the rows that read nothing
       (``n + 4 < 0`` or ``n - 3 >= L``).
     - ``top_corners`` (delays before time zero and past the acquisition)
   * - 24
     - Software written for the old coefficient map cannot tell the new one.
     - low
     - The identifier's version is now 0x0200.
     - ``regs`` unit test (the identifier)

The review also recomputed the eight taps' reach against the 32-sample window at
20 degrees, ``k`` = 4 and 8 and every accepted F-number (at most 15 samples from the
lowest tap, against the 17 that the window always holds), the span rule's margins,
the mirror rule at phases 0, 31 to 33 and 63, and every width of the contract, and
found them correct.

Six-tap filter
--------------

The accuracy budget then showed 6 taps by 64 phases meeting 40 dB in every
configuration, so the filter was cut from 8 to 6 taps. The change was reviewed
against the specification alone before its RTL was kept, with the widest tap span at
the steepest angle, the phases at the table's wrap, a coefficient write between
epochs and the acquisition's edges worked through in numbers.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 25
     - The response to the two unused words of each phase (taps 6 and 7) is not
       stated. Software written for the 8-tap map loads without any error and gives
       wrong images: phases 0 to 32 land one sample late and phases 33 to 63 one
       sample early.
     - medium
     - The unused words are reserved: they read 0, ignore writes and give no
       ``PSLVERR``. The identifier's version is now 0x0300, and software must check
       it before it loads coefficients.
     - ``regs`` unit test (reserved words and the identifier) and the model
       self-test
   * - 26
     - The numeric contract and the register map still gave eight taps, rows
       ``n - 3`` to ``n + 4`` and the mirror ``H[64 - p][7 - j]``, so a model built
       from them would be wrong.
     - medium
     - Rewritten for six taps (rows ``n - 2`` to ``n + 3``, mirror
       ``H[64 - p][5 - j]``, edge rule ``n + 3 < 0`` or ``n - 2 >= L``).
     - the model self-test, ``interp_slice`` and ``datapath`` against the model, and
       ``make accuracy`` (NumPy against C++)
   * - 27
     - The band-span text still counted twelve rows for rounding, eight taps and
       alignment, and its example bound (225 rows) is two rows too high for six
       taps.
     - low
     - The text gives the six taps' share and the example 223 rows. The rule itself
       is kept: the largest span found over every accepted ``k``, F-number and
       steepest angle is 509 rows.
     - ``top_corners`` (the band span bound)
   * - 28
     - With six taps the interpolated sample ``y`` needs only 18 bits, and the
       accuracy document's worked case of ``y`` = 2^17 no longer holds.
     - low
     - ``y`` keeps 19 bits (one spare, said in the contract) and the worked case is
       rewritten.
     - the model self-test (extreme taps)
   * - 29
     - The 6 x 64 filter meets 40 dB with 0.4 dB to spare, measured at F-number 1
       and +-20 degrees only.
     - low
     - Listed in the README's known issues.
     - ``make accuracy``

The review also worked the six taps' reach against the 32-sample window (at most 13
samples from the lowest tap, against the 17 that the window always holds), the
largest band span at ``|sin|`` = 0.5 and ``k`` = 4 over every accepted F-number (359
rows), the mirror rule at phases 0, 31 to 33 and 63 with negative delays, the edge
rule, and every width of the contract, and found them correct.

Sign-off
--------

Before sign-off the top level and the datapath were read line by line for logic of
their own, because layout covers the units alone, and a new top-level test raced a
frame-domain reset against the end of an arming wait.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - The top level gated the discard report and the capture counts before the
       register file, and formed the release of an aborted tag from the done
       handshake. These gates lay outside every laid-out unit.
     - low
     - The register file takes the reports with their strobes and gates them, and
       the output stage takes the done handshake. The top level and the datapath
       now hold instances and wiring only.
     - ``regs``, ``out`` and ``datapath`` unit tests, the layout of ``cbf_regs`` and
       ``cbf_out``, ``make gate-eq``
   * - 31
     - A frame-domain reset loses the counts of ignored frames and saturated samples
       that the frame domain has gathered or is still sending. The specification
       said every sampled frame is counted.
     - low
     - The specification states the loss with its bound (the last 7 frame cycles
       for ignored frames, 24 for saturated samples, 21 in the reduced build) and
       that nothing is counted twice.
     - ``top_arm_wait_race`` (ignored frames; the saturation bound is derived, not
       tested)
   * - 32
     - The outcome of a frame-domain reset near the end of an arming wait, the
       moment a record counts as written for freeing a coefficient set, and which
       starts after a wait enter the new epoch were not stated.
     - low
     - All three are stated: the reset cancels, defers or ends the new epoch
       depending on the core cycle in which the wait ends; a record counts at its
       write response; starts count only once the frame domain is armed.
     - ``top_arm_wait_race``

Distribution stages
-------------------

The per-group copies of the array's, the buffers' and the output stage's
broadcasts, the array's later read done, the frame-reset tree, and the register
file's registered write and increments were reviewed after their RTL was written,
by a reviewer who had no part in them, against the specification, the architecture
and the RTL. The reviewer recounted every changed latency from the stage lists and
worked landing, reading and release of rows, resets in mid-operation and APB
accesses around the new write path through cycle by cycle.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - A drop report pulses in cycle t together with ``IRQ_STATUS.DROP``. A read of
       ``CNT_DROP_RING`` with its access phase in t+2 returns the old count, because
       the register file now registers the increment before the add. The
       specification said a read returns every increment of an earlier cycle. The
       same holds for five other counters.
     - medium
     - The specification names the six counters, states their one-cycle lag and
       that the two interrupt bits can lead them. The two drop counters take
       single-bit increments and need no registered increment, but were left with
       the others.
     - ``regs`` unit test (its checker expects the lag for exactly these six)
   * - 34
     - The architecture said a band reads no sooner than five cycles after its
       issue and issues one cycle after a landing, that an assertion checks the
       landing margin, and that a band releases its rows after its last read
       request. After the change the figures are six and two, the assertion only
       guards the constants, and the release follows the last returned window.
     - low
     - The architecture gives the new figures and says what the assertion checks.
     - documents only

Release review
--------------

Before the release the whole RTL was read once more, in five groups (capture and
the ring; the register file, the descriptor engine and the memory ports; the
scheduler, the window and the channel buffers; the delay generator and the array;
the summing network, the compound accumulator and the output stage), each by a
reviewer who had no part in that group's design, against the specification and the
architecture. The reviewers hunted deadlocks, races between requests on one
resource, resets in mid-operation and paths that cannot meet the clock, and worked
each suspect case through the RTL cycle by cycle. Each fault found in the RTL was
first shown by a test that failed, then fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 35
     - An image write error of tag t reaches the scheduler's abort input in the
       cycle the scheduler hands out t's finished ``done``, two cycles after its last
       credit (the engine has not yet seen the ``done``). The ``done`` is taken
       with status 0 and the abort reaches the output stage a cycle after the
       release, so the output stage keeps its mark and drops every image write of
       the next ensemble with tag t, whose record can still say OK.
     - high
     - A ``done`` waits while an abort or a read error of its tag is being taken.
     - ``sched`` unit test, phase ``late``: image write errors from the last credit
       to a few cycles past the ``done``
   * - 36
     - Two 1-angle descriptors and two back-to-back acquisitions of 2,000 rows, and
       the first ensemble's record write fails. The engine halts, but the second
       ensemble, whose ticket was offered once its starts were seen and waited for
       its acquisition to land, runs and writes its record before ``RESUME``,
       because a ticket on offer could not be withdrawn.
     - medium
     - The engine holds the scheduler's intake from the second cycle after the
       failing response (one cycle before ``STATUS.HALTED``) until ``RESUME``. The
       specification states the cycle and how the held cycles are counted.
     - ``top_cpl_error_waiting`` (new); ``sched`` unit test, phase ``hold``
   * - 37
     - ``CTRL.ARM`` with both coefficient sets in use sends the end of the open
       epoch, and the wait ends while that end command is still crossing to the
       frame domain. A frame-domain reset then arrives before the frame domain takes
       the end command. The ``ARM`` is kept through the reset and capture arms
       again, against the settled case, which says the reset ends the new epoch.
     - medium
     - In the cycle the FIFO link drops, an ``ARM`` whose epoch start was seen but
       not yet sent is cut, and its epoch is counted open and closed.
     - ``capture`` unit test, phase with the coefficient-set hold driven as the
       register file drives it
   * - 38
     - The root level of the summing network adds two 25-bit operands in one
       stage, one bit over the rule of one 24-bit add per stage.
     - low
     - The root add is split over two stages with a registered carry, and the
       network's latency in the package grows by one cycle.
     - ``sum_net`` and ``datapath`` unit tests; synthesis of ``cbf_sum_net``
   * - 39
     - A burst of the RF read port that returns more or fewer beats than its
       length is not checked, and every later beat would carry the wrong tag.
     - low
     - An assertion counts the beats of each burst against its length.
     - not shown firing, because no testbench returns a bad burst
   * - 40
     - ``RREADY`` and ``BREADY`` are low in the first cycle after reset, while the
       specification said they are high whenever the core is out of reset.
     - low
     - The specification gives the first cycle.
     - documents only
   * - 41
     - The engine counts an epoch's starts in 16 bits. Left 65,536 starts behind
       (the engine disabled for about 2.7 s of acquisitions), a descriptor can wait
       for starts it already has and be cut at the epoch's end.
     - low
     - The specification states the bound.
     - documents only
   * - 42
     - An ``ARM`` written after a frame-domain reset has been drained on the core
       side, while the frame domain is still in reset, waits and then arms once the
       frame domain is linked. The specification said a frame-domain reset during
       the wait cancels an arming, without saying which resets count.
     - low
     - The specification states that such an ``ARM`` is not canceled.
     - documents only
   * - 43
     - The counter read of the register file indexes an 18-entry array with a
       5-bit index, which elaboration flags. The address decode guards it, but the
       netlist may give any value past the end.
     - low
     - The counters are read through a view padded to 32 entries, as the other
       register arrays.
     - ``regs`` unit test; ``make elab`` without the warning
   * - 44
     - The architecture said the output stage drains its band buffers with a write
       beat in every cycle. Freeing a drained buffer takes a cycle of its own, so a
       full-size band of 32 beats takes 33 cycles.
     - low
     - The architecture states it. The rate is far above the array's 32 beats in
       64 cycles, so the RTL is unchanged.
     - a measurement on a copy of the ``out`` unit test, not in CI
   * - 45
     - The ``out``, ``sched`` and ``capture`` unit tests never reset their unit in
       mid-operation, and the capture test held the coefficient-set hold low.
     - low
     - Each test gained a phase of resets at random busy cycles, with checks of
       the outputs in the first cycle after reset; the capture test drives the
       hold.
     - ``out``, ``sched`` and ``capture`` unit tests
   * - 46
     - The delay table's assertion loop shared its name with the table's own loop
       (a lint warning), the square root checked its remainders in the middle of
       its logic, and the architecture's port table of the delay generator was
       incomplete.
     - low
     - Renamed, moved to the end of the module, and completed.
     - ``make lint`` with no warning; ``delay_sqrt`` and ``delay_gen`` unit tests
   * - 47
     - ``top_compound`` at full size, second seed: 22,304 cycles per angle and 91.8%
       busy, waiting 13,671 cycles for RF rows. The memory model had drawn the RF
       port's ``RVALID`` at 57% of cycles, while the 6,188 reads of 16 beats need
       60.4% of the channel over the ensemble's band cycles. Seeds 4, 6 and 8 drew
       50%, 51% and 47% and would miss the target whatever the scheduler did.
     - medium
     - The model draws ``RVALID`` and ``WREADY`` from 70% to 95%, the share the
       block may use, at every backpressure level. The scheduler is unchanged.
     - ``top_compound`` at eight full-size seeds, ``top_stream`` and ``top_gsps``
       at three (``make test-full``)
   * - 48
     - ``top_compound`` printed its cycles per angle and busy share at full size
       but asserted neither target, so a slowdown to 30,000 cycles per angle would
       have passed, and no test of ``make test`` asserted a throughput target.
     - high
     - Both targets are asserted at full size.
     - ``top_compound`` at full size (``make test``, seed 1; ``make test-full``,
       seeds 2 to 8)
   * - 49
     - The 32-bit error and performance counters of the register file, the record's
       ensemble number and its cycle field (a 32-bit difference of a free-running
       count) each added in one stage, against the rule of one 24-bit add per stage.
     - low
     - A split counter with a registered carry between 16-bit halves, whose view
       adds the pending carry, so a read is exact and never torn. Each ensemble
       slot counts its own cycles.
     - ``regs`` unit test, reads at every distance around a carry out of the low
       half; the counter's proof in ``make formal``; ``top_counter_reads`` (new)
   * - 50
     - The capture equalizer added its 29-bit sums in one frame-clock stage each.
     - low
     - Added in halves split at bit 24 with registered carries, within the same
       five stages.
     - ``capture`` unit test at both sizes
   * - 51
     - The square-root operands of the delay table builder and the scheduler's
       range were declared as 26-bit sums. Their operands take 24 and 20 bits, so
       the carry chain was 24 bits, but the code did not show it.
     - low
     - Both are written as one 24-bit add with its carry, with an elaboration
       check of the operand widths.
     - ``delay_gen``, ``delay_sqrt`` and ``sched`` unit tests
   * - 52
     - The delay table builder counted the 32 aperture compares in one stage, a
       tree of about five adds, and two row registers did a subtract and an add in
       one stage.
     - low
     - The compares form a thermometer code, because the thresholds never fall as
       m grows, so the half-width is decoded from its edge, with an assertion that
       the code is a thermometer. The row registers became increments.
     - ``delay_gen`` unit test (every half-width from 0 to 32 against the model);
       the assertion fired on a non-monotonic table planted in a copy
   * - 53
     - The descriptor engine added its 40-bit descriptor and record addresses in one
       stage, and its band-span check held two 30-bit adds, a 38-bit add and a
       38-bit running maximum.
     - low
     - Addresses are added as 24 low bits and a registered carry into the high
       bits (the bases are 4 KiB aligned, so a split at the page would leave a 28-bit
       add). The check works on 15-bit halves and rounded row counts, and its verdict
       comes in the same cycle as before.
     - ``desc`` unit test at both sizes; the top-level tests
   * - 54
     - The interpolation slice added the rounding constant of each tap product
       (26 bits) and of the weight product (30 bits) in the product's own stage.
     - low
     - The rounding bit is carried into the next add, and the tap sum's rounding
       is a constant leaf of its tree. The latency stayed 14 cycles (15 since
       the slice registers its window, row 65).
     - ``interp_slice`` and ``datapath`` unit tests at both sizes
   * - 55
     - The interpolation array missed the synthesis tool's layout estimate by 1 ps
       at full size, at a delay bit entering the kept slice.
     - low
     - The slice registers both columns' delays at its input with its column select.
     - ``make synth-unit UNIT=cbf_interp_array`` at full size
   * - 56
     - The capture writer's entry ready drove about 1,850 flop enables of capture
       and the FIFO read through logic, a path timed only in the reduced block.
     - medium
     - The ready comes from a skid register with no added latency.
     - ``capture_writer`` unit test at both sizes (assertion on the held entry);
       ``make synth-unit`` of both units
   * - 57
     - The engine's hold of the scheduler's intake was a few gates behind registers
       of the image port and the engine, timed only in the reduced block.
     - low
     - The hold is a flop in the engine. Since the image port registers the
       record response (row 68), it starts in the second cycle after the
       failing handshake, one cycle before ``STATUS.HALTED``.
     - ``desc`` unit test (the hold in both cycles after the response);
       ``top_cpl_error_waiting``; ``sched`` unit test, phase ``hold``
   * - 58
     - About twenty unit outputs have logic behind their last register. At full
       size the block is synthesized unit by unit, so these paths are never timed
       whole there.
     - medium
     - Budgets at both ends were tried and not adopted, because most units then
       missed their layout estimates and no split served the ring, the scheduler
       and the engine together. One end of every such path is now a register
       (row 68).
     - ``make boundaries``
   * - 59
     - No top-level test streams enough ensembles to fill the 64-slot ring, so a
       beamformer slower than 20 kHz PRF would drop nothing within the runs, and
       the check of no drop could not fail through throughput.
     - medium
     - ``top_stream_long`` streams ten 8-angle ensembles at 20 kHz PRF, 80
       acquisitions past the ring, and ``top_stream``, ``top_gsps`` and it check at
       every record that the acquisitions started but not yet taken by a record
       exceed their count at the first record by at most one (specification,
       Performance). The check fails within three ensembles for a block about 6%
       slower than the acquisitions.
     - ``top_stream_long`` at full size (``make test-full``); ``top_stream``,
       ``top_gsps``
   * - 60
     - ``top_stream`` divides the block's own ``PERF_BUSY`` by a window measured at
       the ports and bounds it only from below, and ``top_gsps`` never compares
       ``PERF_CYCLES`` with the cycles the testbench counted, so an over-counting
       busy counter would pass both.
     - medium
     - ``top_stream``, ``top_gsps`` and ``top_stream_long`` compare
       ``PERF_CYCLES`` exactly with the cycles the testbench counted since its
       enabling write, at every record and over the run, and ``PERF_BUSY`` exactly
       with the angles beamformed times their busy cycles, which the specification
       now states for both builds (Performance).
     - ``top_stream``, ``top_gsps``, ``top_stream_long``; ``top_counter_reads``
   * - 61
     - ``.ci/run`` from a clean clone took 181 minutes of CPU time at release 1.0,
       more than a 2-core machine can give within CI's 120 minutes, and its serial
       path held the full-size build and a 1,234 s single-threaded ``top_compound``
       run.
     - medium
     - Verilator runs before the compiler, full-size testbenches compile file by
       file, and the full-size top-level model runs on two threads.
     - ``.ci/run``, timed (README, Known issues)
   * - 62
     - The drawn mutant M58 changes a one-bit row offset at the reduced size in a way
       that leaves its value unchanged there, so the delay generator test at that
       size cannot catch it, while at full size it is a real fault.
     - low
     - A mutant row can name its test at full size (``delay_gen@full``), and M58 runs
       there.
     - ``make mutants`` (M58 killed at full size)
   * - 63
     - The drawn mutant M53 raises the engine's hold of the scheduler's intake for
       the first cycle after reset, and no test looked at the hold then.
     - low
     - The specification states the hold after reset, and the ``desc`` test checks
       it from the first cycle after every reset.
     - ``desc`` unit test; ``make mutants`` (M53 killed)
   * - 64
     - The drawn mutant M54 is equivalent (a tie in a running maximum writes the same
       value), and its proof over the whole descriptor check costs about 70
       CPU-minutes.
     - low
     - The proof joins each net's bits into one partition (122 partitions against
       4,684) and takes about a minute and a half. The same proof of a
       non-equivalent change of the line fails at the maximum's register.
     - ``make mutants`` (M54 proved equivalent with eqy)
   * - 65
     - The whole block at 64 channels missed the layout estimate by 28 ps, from a
       read word register of the channel buffers into a kept flop RAM's address
       pin. The RAM's own read multiplexer takes nearly the whole period from that
       pin, which leaves about 110 ps for a flop and its inverter, and the whole
       block builds a RAM with 2.3 times the pin load. The channel buffers alone
       missed it too, by 11 ps (row 66).
     - medium
     - The flop RAM registers its read address itself, a cycle ahead of its read
       enable, so its address pin reaches flops only. The read data, which meets
       the same budget at a kept slice's pins, is registered inside each slice,
       and the array's latency grows from 14 to 15 cycles.
     - ``make synth RTL_FULL=rtl/cbf_ch64.f`` and ``rtl/cbf_ch32.f``;
       ``make synth-unit UNIT=cbf_chbuf``; ``chbuf``, ``datapath`` and
       ``interp_slice`` unit tests
   * - 66
     - The synthesis summary took the layout estimate from the tool's note, which
       leaves out paths that end at a kept module's pins. Such paths were listed
       in the estimate report at -11 ps in the channel buffers and at -21 ps in the
       32-channel block while the summary gave +54 and +2 ps, and a missed
       estimate never failed the run.
     - medium
     - The summary takes the worst of the note and the listed paths, and
       ``make synth-unit`` and ``make synth`` fail on a miss in either figure.
     - ``make synth-unit`` of every unit at full size (README)
   * - 67
     - The scheduler's fetch formed a segment's last row as
       ``first_row + row_count - 1``, two chained adds in one stage.
     - low
     - The count less one is registered from the walk queue's head, so the setup
       adds it to the first row in one add.
     - ``sched`` unit test at both sizes (an assertion checks the staged value)
   * - 68
     - Unit-by-unit synthesis times a path between units whole only if its logic
       lies in one unit, and 28 kinds of path held logic in two (for example the
       ring's lookup and discard ready through the scheduler into the engine's
       ticket handshake).
     - medium
     - One end of each is a register: the ring's grant, drop and discard ready,
       the scheduler's ring requests and ticket ready, the band issue and both
       delay generator readies, the image port's readies (skid entries), record
       response and tag idle flags, the compound accumulator's valid, the engine's
       outputs and capture's arming (architecture, Timing between units).
     - ``make boundaries`` (fails on 28 kinds of path on the earlier RTL, none
       now); every unit and top-level test
   * - 69
     - The whole block at 32 channels missed the layout estimate by 16 ps on the
       low 24-bit half of a transmit accumulator, whose slope register feeds every
       accumulator and which synthesis built as a ripple-carry chain.
     - low
     - The accumulators split at bit 19, so both halves' adds are 19 bits.
     - ``make synth RTL_FULL=rtl/cbf_ch32.f``; ``delay_gen`` unit test at both
       sizes
   * - 70
     - The scheduler test's core reset in mid-traffic fell, at seed 3 with the
       registered handshakes, in a cycle with no burst, band or ensemble in
       progress, and the test then failed instead of testing a busy reset.
     - low
     - The reset waits from the drawn cycle for the first busy one.
     - ``sched`` unit test, phase ``reset``
   * - 71
     - The drawn mutant M61 leaves capture's flag of a due end command set once an
       arming has been sent. The flag is read again only after the next arming
       request has set it afresh, so it is equivalent, and no test can kill it.
     - low
     - Not fixed. Its proof needs the flag's relation to the pending arming across
       cycles, which an eqy partition cuts apart. Listed as a known issue.
     - not proved


Half-pitch grid revision
------------------------

The plan for half-pitch grids was reviewed the same way before its design work, by
a reviewer who had no part in it and read the requirements, the plan and the
specification of the earlier release. The last three rows came up in the design
work itself.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 72
     - Half pitch, ``K`` = 4, -20 degrees, tile 8 (row 2,048). The band range takes
       its lowest delay at column 127 (t = 1,986.25, fetch from row 1,984), but
       column 127.5 has ``d`` = -0.5 and a transmit term of ``-|S| / 2``, so its
       first tap reads row 1,983, which was never fetched and still holds the
       previous segment's row. Two rows short at ``K`` = 8.
     - high
     - Band ranges and the descriptor's band-span check take both grid ends
       (column 0 and column 127.5) for either sign of the sine. An assertion checks
       that every tap the array reads lies inside its band's range.
     - ``top_half``: single angles at 0 and +-20 degrees, ``K`` = 4 and 8, tiles 8
       and 9, bit-exact with the tap-range assertion on; ``sched`` unit test
   * - 73
     - An RF read error arrives while band 41's ``h`` = 0 is prepared and its
       ``h`` = 1 is not. ``h`` = 0 issues and takes a band buffer, ``h`` = 1 never
       does, so the buffer and its credit are never freed, the ensemble never
       ends and every later record waits.
     - high
     - The two halves are one unit of issue. Aborts act only between bands, and an
       issued ``h`` = 0 is always followed by its ``h`` = 1, which the output stage
       discards when the ensemble was aborted.
     - ``top_half_abort``: RF read and image write errors with each half prepared,
       then the next ensemble's first image write within the bound; assertion that
       every ``h`` = 0 is followed by its ``h`` = 1
   * - 74
     - Half-pitch 8-angle ensembles of 2,560 rows at 20 kHz PRF need 40,960 array
       cycles per angle against an acquisition every 24,000 cycles. The ring fills
       in about 7.7 ms and 41 to 47% of acquisitions are dropped.
     - medium
     - Not fixed in the array, since doubling it for an optional grid doubles the
       datapath. The specification states that half-pitch grids keep pace with
       20 kHz PRF up to 1,280 rows, and the 2,560-row target is 44,940 cycles per
       angle.
     - ``top_half_stream`` (1,280 rows at 20 kHz, no drop), ``top_half_overload``
       (2,560 rows at 20 kHz, whole acquisitions dropped and counted, the rest
       bit-exact), ``top_half_compound`` (44,940 cycles per angle)
   * - 75
     - A window reciprocal truncated for odd half-widths puts every index whose
       exact value is a whole number one entry low. On the half-pitch grid that
       skews the apodization of every column between two elements, and accuracy
       scenes fell to 33 to 39 dB.
     - medium
     - Odd entries of ``RECIP`` are rounded up. Even entries stay truncated, which
       keeps full-pitch images bit for bit.
     - ``make accuracy`` (half-pitch scenes); ``delay_gen`` unit test
   * - 76
     - The saturated-pixel count of a 4,096-row half-pitch image can reach 2^20,
       which the record's 20-bit count wraps to zero.
     - low
     - The count has 21 bits.
     - ``desc`` unit test
   * - 77
     - The abort rule said that an aborted ensemble issues no further bands, which
       an ``h`` = 1 issued behind its ``h`` = 0 contradicts.
     - low
     - The specification counts a half-pitch band as one band of two halves.
     - ``top_half_abort``
   * - 78
     - Write responses come 495 to 510 cycles after their last beat at the full frame
       rate, so one acquisition holds all 16 of the RF port's bursts. In the cycle
       after a response the port takes the next commit, while the capture writer's
       tracker, which takes the response a cycle later, still counts 16, and
       ``a_commit_owner`` stops a legal run.
     - low
     - The assertion allows for a response to the committing tracker in the same
       cycle. The logic was right and its netlist is unchanged.
     - ``top_slow_writes``; ``capture_writer`` unit test (slow responses, and a W
       stall with shorter responses); cover point ``rf_writes_at_limit_commit``
   * - 79
     - The layout flow stopped at its final report, so no unit was ever streamed
       out, and a cell without a GDS view or a fault of the layer map would first
       show at hand-off.
     - medium
     - Each unit's flow runs through the GDS merge, and the report reader fails a
       unit whose GDS is missing, empty, topped by another cell or holds an empty
       cell the merge was not allowed to leave empty.
     - ``make pnr`` (every unit)
   * - 80
     - The specification gave the write-channel stalls that capture absorbs but no
       response latency up to which it keeps pace. At responses 495 to 510 cycles
       after the last beat, 16 unanswered bursts turn over every 31.7 cycles on
       average against one burst every 30.72 at the full frame rate, and two
       4,096-row acquisitions back to back are dropped.
     - medium
     - The specification states that capture keeps pace at the full frame rate while
       every response arrives within 460 cycles, and that slower responses fill the
       FIFO and drop whole acquisitions, which are counted.
     - ``top_write_pace`` (445 to 460 cycles kept, 540 to 560 dropped and counted)

The reviewers also noted, without a change: the flop form of the single-port RAM
keeps its read data across a write, where the macro's model does not, and the
reduced build's output stage uses it, because its band buffers are two lines deep,
so every reduced-size run has its output stage on that form; the capture writer and
the RF write port drive some registered outputs without an ``_r`` register of their
own; the equal write-sample copies of the channel buffers stay apart only through
the synthesis setting that keeps equal registers; a cycle in which the next band
waits to be handed to the delay generator with no output credit free counts as
``PERF_STALL_DELAY``; and the capture writer's entry ready, now a flop, still
reaches about 1,850 flop enables of capture at full size.
