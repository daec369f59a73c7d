Colonia-BF architecture
=======================

Colonia-BF is a delay-and-sum beamformer built around one wide array: 128 channel
slices by 8 depths of 6-tap interpolators, forming 16 pixels every core cycle. RF
is captured into DRAM first and read back tile by tile into on-chip channel
buffers, so the array never waits for the converter and several angles can be
beamformed out of one buffer fill. The method follows the row-by-row delay-and-sum
with cyclic per-channel buffers of "A New Architecture for Fast Ultrasound Imaging"
(sections 2 and 3), with receive delays shared over columns and fractional-delay
filters chosen by the fractional delay.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - capture
     - ``cbf_capture*``
     - frame domain: offset, mask, equalizer, saturation, framing; 32-row FIFO to the
       core; slot allocation and four-row write bursts
   * - acquisition ring
     - ``cbf_acq_ring``
     - ownership and status of the 64 slots, and the count of free slots
   * - descriptor engine
     - ``cbf_desc*``
     - descriptor fetch, checks, the two configuration banks, completion records
   * - registers
     - ``cbf_regs``, ``cbf_counter_split``
     - APB4 register file, shadows, counters, interrupt, the ring's low-water mark
   * - memory ports
     - ``cbf_axi_*``
     - the RF port and the image port, with an ensemble tag on every burst
   * - tile scheduler
     - ``cbf_sched*``, ``cbf_window_ctrl``
     - loop order, row ranges, RF reads, the buffer window, band issue, aborts
   * - delay generator
     - ``cbf_delay*``
     - transmit delays, receive square roots, aperture and apodization tables
   * - channel buffers
     - ``cbf_chbuf*``
     - 128 cyclic buffers of 512 samples, a 32-sample window per channel per cycle
   * - interpolation array
     - ``cbf_interp*``
     - 128 slices by 8 depths of 6-tap, 64-phase filters with apodization
   * - summing network
     - ``cbf_sum*``
     - two masked 128-input adder trees per depth
   * - compound accumulator
     - ``cbf_compound*``
     - 512 x 128 x 32-bit tile, read-modify-write per cycle
   * - output stage
     - ``cbf_out*``
     - rounding, shift, saturation, transpose to raster rows, image bursts

Loop order
----------

The scheduler walks every ensemble as follows::

    for each tile of 512 image rows (the last one may be shorter)
      for each angle of the ensemble that was not dropped
        for each band of 8 rows in the tile
          for p = 0 .. 63: columns p and p + 64, 16 pixels per cycle

A half-pitch ensemble has tiles of 256 rows and runs each band as two half-bands
(see Half-pitch grids below).

One (tile, angle) pass is a segment. The angles of a tile meet in the compound
accumulator, which holds the tile's running sum. The first pass writes it, middle
passes add to it, and the last pass adds and sends the sum to the output stage
without writing it back. A single surviving angle goes straight to the output.

A default angle of 2,560 rows is 320 bands of 64 cycles, 20,480 cycles in all.

The column pair and the offset ring
-----------------------------------

In cycle ``p`` of a band, slice ``e`` looks at its offset to column ``p``,
``d = e - p``. If ``d`` lies in -32 to 31 it serves column ``p``. Otherwise, if
``d - 64`` does, it serves column ``p + 64``. Otherwise it is idle, because both
columns are more than half an aperture away. For example, at ``p`` = 10 slice 5
serves column 10 with ``d = -5``, and slice 50 serves column 74 with ``d = -24``.
At ``p`` = 60 slice 5 is idle: column 60 is 55 elements away and column 124 even
further.
Every channel serves at most one of the two columns, so the two adder trees of a
depth take disjoint sets of slices.

Receive delay and apodization depend only on the offset and the row, so a band
needs one table of 64 offsets per row. The table is loaded into a ring of 64
positions that turns one place per cycle, and slice ``e`` reads position
``e mod 64``. Slices ``e`` and ``e + 64`` always see the same offset, and no slice
needs a wide multiplexer.

Half-pitch grids
----------------

A half-pitch ensemble asks for 256 columns at half the element pitch. We keep the
array at 16 pixels per cycle and run each band of 8 rows twice, as two half-bands
``h`` = 0 and ``h`` = 1 of 64 cycles each. Half-band ``h`` is a full-pitch band
shifted by half a pitch: in cycle ``p`` it forms grid columns ``2p + h`` and
``2p + 128 + h``, and slice ``e`` sees the offset ``D = 2 (e - p) - h`` in half
pitches. At ``h`` = 0 a slice serves the low column for ``e - p`` in -32 to 31 as
before, and at ``h`` = 1 for ``e - p`` in -31 to 32, which is symmetric about a
column between two elements. The two ranges never overlap the high column's, so the
ring of 64 positions, the rotation and the trees keep their structure, and only the
column decode and the table's offsets take ``h``. For example, at ``p`` = 10 and
``h`` = 1 slice 42 serves grid column 21 (10.5 pitches) with ``D`` = 63, where at
``h`` = 0 it served column 74.

Every lateral distance is counted in half pitches, whatever the pitch, so the
threshold, square and reciprocal tables have one entry per half pitch and a
full-pitch ensemble simply uses the even entries. This keeps one datapath and makes
the full-pitch images of the earlier release come out bit for bit. The transmit
step of the incremental sum is the step per grid column, rounded for its pitch, so
the half step is exact in the sum rather than the rounded half of a rounded step.

The two halves are one unit of issue. The scheduler prepares both tables before it
issues ``h`` = 0, issues ``h`` = 1 right behind it, and lets an abort act only
between bands. An ``h`` = 1 issued for an ensemble that was aborted meanwhile runs
through the array and is dropped by the output stage like any band of that
ensemble. This way an output band buffer is never left holding half a band. A
half-pitch band takes one credit and one of the four band buffers, which hold
8 x 256 pixels each in RAM macros, from its ``h`` = 0 until its rows have drained
as eight raster rows of eight beats.

The compound tile keeps its 65,536 pixels, so a half-pitch tile has 256 rows of 256
columns and 32 bands, addressed by band, half and pair. A 2,560-row half-pitch
angle is 10 tiles, 40,960 cycles. Each tile re-reads its dependent range, which
now spans both grid ends: at a negative sine column 127.5 lies half a pitch past
the element where the wave leaves the probe, so its transmit term is ``-|S| / 2``
and it holds the band's lowest tap. The band ranges and the descriptor's span check
take both ends for either sign, and an assertion checks that every tap the array
reads lies inside its band's range.

Stream positions and the window
-------------------------------

Each channel buffer holds 512 positions. Positions form a stream rather than row
numbers: each segment takes the next free run of positions, so the rows of the next
angle land behind the current angle's rows and can be fetched while the current
angle drains. Row ``R`` of a segment that starts at row ``lo`` and position ``pos``
sits at ``(R - lo + pos) mod 512``.

The window controller keeps three pointers in position space: released (the oldest
position still needed), reserved (the next to fetch into) and landed (the next whose
data has not arrived). A 4-row read is issued only if it fits below released + 512,
a band is issued only when its highest needed position is below landed, and a band
releases its low position when its last window comes back from the buffers. Released then moves to the low
of the oldest band still in flight, or, with none in flight, to the low of the band
presented next, never beyond landed. It must not jump to reserved, because the next
band of the same segment may already need rows that have landed. The scheduler
therefore presents each band to the window controller as soon as its positions are
known, before it has a credit or a delay table. Reads return in order on one
AXI ID, so the buffer itself is the landing space and no read data buffer is needed.

A returned beat passes ``LAND_STAGES`` registers (one) in the fetch before it
reaches the buffers' write port, and the window counts a row as landed only when its
last beat leaves them. The landed pointer is therefore also the write position of
the beat at the port. A read block given ``CHBUF_WR_LAT`` cycle after a write returns
the new sample, and a band that needs the row is chosen for issue two cycles after
the landing at the earliest (the landed pointer and the band's go-ahead are both
registered), reaches the delay generator a cycle later, and reads no sooner than six
cycles after that (``DELAY_ISSUE_LAT`` plus the array's four stages to its read
request), so no band reads a row before it is written. An assertion in the datapath
checks, on every band, only that its first read comes at least ``CHBUF_WR_LAT`` - 1
cycles after its issue. It guards the constants against a longer write path and
never looks at a landing time.

A band's range comes from the same arithmetic as the delay generator. The minimum
delay is at its first row, offset 0 and the grid end with the lower transmit term,
the maximum at its last row, the other end and the widest aperture offset. Both grid
ends are evaluated for either sign of the sine, because at half pitch with a
negative sine the last column lies past the element where the wave leaves the probe.
The lower end's extra add costs the range unit one more cycle. Both are clipped
to the acquisition, so a band near the end of the acquisition never waits for a row
that will not come.

Flow control and budgets
------------------------

The converter never waits. One row per frame crosses into a 32-row FIFO, which
covers about 240 core cycles of write-channel stall. RF reads are limited by the
window and by 32 outstanding bursts. At 300 ns (144 cycles) of DRAM latency a
20-degree segment at ``k`` = 4 fetches about 0.68 beats per cycle, so about 7 bursts
are in flight, and 10 while refilling after a segment change.

Once issued, a band takes 64 cycles and nothing after issue stalls. The output
stage has four band buffers, because a buffer is held from issue through the
pipeline, the 64 cycles of the band and the drain of its 32 beats under write
backpressure. The scheduler holds one credit per free buffer.

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - RF port write (capture)
     - 128 Gb/s peak, 52% of 245.8 Gb/s
   * - RF port read, 8 angles over 20 degrees at ``k`` = 4
     - about 150 Gb/s, 61%
   * - image port write, single-angle ensembles
     - 112 Gb/s, 46%
   * - channel buffers
     - 917,504 flop bits
   * - compound accumulator
     - 2 Mbit in 32 macros of 256 x 256
   * - capture FIFO, delay tables
     - 57 kbit, about 32 kbit
   * - output band buffers
     - 128 kbit in 8 macros of 256 x 256 (a quarter of each used), and 8 kbit of
       staging flops

Internal interfaces
-------------------

Every unit runs on the core clock with the core reset unless stated. Types come from
``cbf_pkg``, and the AXI channel payloads that the memory ports pass to their users
from ``cbf_axi_pkg``. A "beat" below is one band cycle: a band occupies ``NUM_PAIRS``
consecutive beats (pair 0 to ``NUM_PAIRS - 1``) and never stalls once issued. Units
downstream of issue have a fixed latency and no backpressure, and every unit passes
its ``beat_ctx_t`` along with its data so the context arrives with the pixels it
describes. Beats of two bands may follow back to back, or with any gap between them.

Delay generator (``cbf_delay_gen``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_cfg``
     - ``cfg_bank_t [1:0]``
     - both configuration banks, static while a bank is in use
   * - ``i_cfg_load``
     - ``logic [1:0]``
     - pulse: bank ``b`` was written, derive its tables (``THR``, ``DSQ`` and the
       ``S`` of every angle)
   * - ``o_cfg_ready``
     - ``logic [1:0]``
     - bank's derived tables are valid; cleared in the cycle after ``i_cfg_load``
   * - ``o_thr``, ``o_dsq``, ``o_slope``
     - per bank, ``THR[1..64]``, ``DSQ[0..64]`` (in half pitches), and per angle
       the ``S`` of the bank's pitch
     - the derived tables, also read by the scheduler for band ranges; valid
       while ``o_cfg_ready`` is set
   * - ``i_prep_valid``, ``o_prep_ready``, ``i_prep_band``
     - valid/ready, ``band_t``
     - the next band whose table is to be built, in issue order (the ready is
       a register)
   * - ``o_issue_ready``
     - ``logic``, registered
     - the oldest prepared table is complete and a band may start in the next
       cycle, if none starts in this one (set from the penultimate beat of the
       running band)
   * - ``i_issue``
     - ``logic``
     - start the oldest prepared band; only in the cycle after ``o_issue_ready``,
       and never in two cycles in a row
   * - ``o_valid``, ``o_ctx``
     - ``logic``, ``beat_ctx_t``
     - one beat per band cycle, a fixed latency after ``i_issue``
   * - ``o_base``
     - ``base_t [NUM_DEPTHS-1:0][1:0]``
     - ``tx8 - T0 + 2`` of depth ``j`` for the low column (index 0) and the high
       column (index 1): grid columns ``p`` and ``p + NUM_PAIRS``, or ``2p + h``
       and ``2p + 2 NUM_PAIRS + h`` at half pitch
   * - ``o_ring``
     - ``dly_entry_t [APERTURE-1:0][NUM_DEPTHS-1:0]``
     - ring position ``i`` holds the entry of ``D = 2 d - h``, with
       ``d = ((i - p + 32 - h) mod 64) - 32 + h`` the element offset of the low
       column, for each depth

The table of a band is its 8 rows by 64 offsets of ``{rx8, w}``. Tables are built
one band ahead into two buffers, so a band can be prepared while the previous one
runs. Slice ``e`` reads ring position ``e mod 64``. The ring's rotate enables and its
buffer select each come from one register per group of ``GROUP_CHANNELS`` positions,
so no flop loads the whole ring. The ring leaves through the buffer select, and the
array takes it straight into its root registers.

Both readies toward the scheduler leave from registers, and the scheduler's issue
does too. A band offered while its build cannot start (the builder is busy, its
buffer is not free, or its bank's tables are being derived) is taken into a
one-entry hold, and the ready falls until the held band starts. When the build can
start at once, the band goes straight to the builder, in the same cycle as without
the hold.

The issue ready runs one cycle ahead. Set in cycle ``t``, it allows an issue in
cycle ``t + 1`` as long as none arrives in cycle ``t``. It rises on the penultimate
beat of the running band, and the scheduler registers the issue, so the next band's
first beat still follows the running band's last one with no gap. The ready also
counts the builder's last write a cycle before it lands, so a band that waits for
its table reaches the array in the same cycle as with an unregistered handshake.
Because the ready cannot see an issue still in the scheduler's register, the
scheduler never issues in two cycles in a row. The issue register does cost a cycle
for a band that waited for its rows or for a credit while the array was empty.

The set-up derives ``THR`` and ``DSQ`` in two lanes, one for even and one for odd
``D``, so a bank's 65 entries take no longer than the 33 of the earlier release.
The square ``(D k)^2`` is formed from byte products of kept operand copies, so that
each stage holds one add of at most 24 bits.

The aperture count ``W`` of a row is decoded rather than counted. ``THR[D]`` never
falls as ``D`` grows, because it is a ceiling and a clamp of ``D * FK``, so the
thresholds a row meets are always ``1`` to ``W``. The builder takes ``W`` as the
position of the last threshold met, with one OR per result bit, and derives the
half-width ``V`` for the band's pitch. Because the setup derives ``THR`` without
truncating ``D * FK``, this holds for any ``K`` and ``FNUM``, even codes the
descriptor check refuses. It also relies on a bank's tables staying unchanged while
the bank is in use. An assertion checks on every row that the compares form such a
code. For example, a row that meets ``THR[1]`` to ``THR[5]`` gives the compare bits
``0...011111`` and ``W`` = 5, so ``V`` = 4 at full pitch and 5 at half pitch.

Channel buffers (``cbf_chbuf``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_wr_valid``, ``i_wr_pos``, ``i_wr_beat``
     - ``logic``, ``pos_t``, ``logic [ROW_BEAT_W-1:0]``
     - one landed RF beat: the samples of position ``i_wr_pos`` for channels
       ``BEAT_CHANNELS * i_wr_beat`` upward
   * - ``i_wr_data``
     - ``sample_t [BEAT_CHANNELS-1:0]``
     - low 14 bits of each 16-bit sample of the beat
   * - ``i_rd_valid``, ``i_rd_block``
     - ``logic``, ``block_t [NUM_CHANNELS-1:0]``
     - per channel, the block holding the window start
   * - ``o_rd_data``
     - ``sample_t [NUM_CHANNELS-1:0][BUF_WINDOW-1:0]``
     - ``CHBUF_RD_LAT`` cycles later, positions ``16 b`` to ``16 b + 31`` (mod 512),
       index 0 first

A read and a write of one position in the same cycle may return either value,
because the window rules never let a band use a position that is being written.

Every input that reaches more than one channel is registered once per group of
``GROUP_CHANNELS`` channels, in channel order, so that no flop drives the banks of
more than one group and a floorplan can put each copy beside its banks. The copies
are taken straight from the ports and are the only write stage, so a sample written
in cycle ``t`` is returned by a read block given in cycle ``t + 1``
(``CHBUF_WR_LAT`` = 1). They are:

.. list-table::
   :header-rows: 1

   * - Copy
     - Width per group
     - Drives
   * - write select
     - one bit per bank
     - the lane enables of the group's banks, for the beat that holds the group
   * - write word and lane
     - 4 word bits and a 16-bit one-hot lane
     - the address decoders of the group's banks
   * - write samples
     - ``GROUP_CHANNELS`` samples of the beat
     - the data inputs of the group's banks
   * - read valid
     - one bit
     - the read enables of the group's banks and the window order flags

The read blocks and window order flags are per channel and need no copies. Word,
lane, samples and read addresses load in every cycle, since only the selects and
valids carry meaning, so the write and read valids drive no wide enables.

A read takes two cycles (``CHBUF_RD_LAT``). In the first, each bank registers its
word address itself (the flop RAM's ``READ_ADDRESS_REG``), so the bank's address
port reaches only flops. We need this at full size, where the flop RAM is
synthesized once and kept as a module. Its read mux then takes nearly the whole
period from the address port, which leaves less time than a read word register in
front of it and the inverter behind that flop take, and more so at 64 channels and
up, where the bank's address pins load twice as much. In the second cycle the
banks read into their read registers. The two halves are then put in window order
by a mux per channel that drives ``o_rd_data``, so every reader must take the
window straight into registers, as the slices do.

Interpolation array (``cbf_interp_array``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inputs are the delay generator's beat (``i_valid``, ``i_ctx``, ``i_base``,
``i_ring``), the two kept coefficient sets (``coef_table_t [1:0] i_coef_set``, 33
stored phases of 6 taps each) and the set each bank uses (``i_bank_set``). It
picks the set of the beat's bank once, a cycle before the slices take it. It drives
the channel buffers' read port (``o_rd_valid``, ``o_rd_block``) and takes
``i_rd_data``. For each beat it produces ``o_valid``, ``o_ctx``,
``contrib_t [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] o_contrib`` and
``col_sel_e [NUM_DEPTHS-1:0][NUM_CHANNELS-1:0] o_sel`` (one copy per depth), and
``o_read_done`` pulses once per band or half-band in
the cycle its last window comes back from the buffers, ``CHBUF_RD_LAT`` cycles after
its last read request. Taking it from the returning data means the scheduler can
never free a row that a read in flight still fetches, whatever the buffers' read
latency.

Slice ``e`` in beat ``p`` serves the low column when ``e - p`` lies in -32 to 31,
the high column when ``e - p - 64`` does, and is idle otherwise. At ``h`` = 1 of a
half-pitch band both ranges are -31 to 32. Its window starts
at the block holding position ``(n_0 - 2 + pos_off) mod 512``, where ``n_0``
is its depth-0 row. Idle slices output zero.

The beat is registered once at the array's input (the root) and every field the
slices use is then copied once per group of ``GROUP_CHANNELS`` slices (8), in
channel order, so that a floorplan can place each copy beside its slices. Past the
copies no flop drives loads in two groups. A root flop drives one copy per group and
its own next stage, 17 loads at 128 channels, and the receive delay and weight of
ring position ``e`` go to two groups only, those of channels ``e`` and ``e + 64``.
Each group adds its own receive delays to both bases, so those two channels no
longer share an adder. Inside a group a base bit drives 8 adders and a coefficient
bit one pick gate per depth of each of the 8 slices, whatever the channel count.
Each copy is taken in the last cycle before its slices need it, counted from the
beat's entry:

.. list-table::
   :header-rows: 1

   * - Copies per group
     - Stage
     - Source
   * - beat valid, bases of both columns, receive delays of the group's 8 ring
       positions, pair, half-band, position offset and length
     - 2
     - input registers
   * - coefficient set of the bank
     - 6, with the window
     - set picked at the root in stage 5
   * - weights of the group's ring positions, pair for the weight and output stages
     - 11
     - the root's weight delay line and context

Only the first row adds a cycle. Assertions check every copy against its source,
delayed by the copy's stage.

The slice is synthesized once and kept as a module, so the paths that enter it from
the array must end early in its first cycle. Each slice therefore registers its
column select and the total delays of both columns at its input, and the array
drives them straight from its group's delay adders and from the column decode of its
group's pair copy. In the cycle of the window request the slice only picks its
column's delays, forms the window's block and offset and subtracts the depth-0 row
from the tap lead and from the band's length. The two differences are clamped to the
span in the first cycle of the buffer read. An assertion checks each slice's
registered column against the root's pair.

The slice also takes the window from the buffers straight into a register of its
own, the cycle after the banks' read registers. The buffers drive it through their
bank order mux, and the window pick behind the port takes most of the cycle. A
window register on the buffers' side would not do at full size, because the slice is
synthesized once as a kept module and leaves its window port less time than a flop
and the inverter behind it take. The band's read done pulses when its last window
reaches the slices, because their window registers hold only data already read.

The slice's pipeline takes 15 cycles (``INTERP_LATENCY``, ``CHBUF_RD_LAT + 13``):
the delay base and the receive delays registered at the array's input, their group
copies, the delay add (registered in the slice), the column pick and window request,
two cycles of buffer read, the window register, the taps and coefficients picked and
registered, two partial products per tap (the coefficient split at bit 6), a tap sum
of three levels per half and one add where the halves meet, and the weight in two
halves (split at bit 5). Each depth decodes its phase into one-hot lines for the 33
stored sets, phase ``p`` and ``64 - p`` on the same line, which all six taps share,
and reverses the picked taps' coefficients for phases above 32.

No stage of the slice adds after a multiply. A rounding ``(p + 2^(k-1)) >>> k``
equals ``(p >>> k) + p[k-1]``, so each product is registered shifted, together with
the bit below its shift, and that bit enters a later add as its carry. The six
product roundings are the carries of the tap sum's first level, those of even taps
in the low tree and those of odd taps in the high tree. The ``2^3`` rounding of the
tap sum is a seventh leaf of the high tree, which still takes three levels. The
weight is split at bit 5, so that both products are short:
``a = (y w[9:5] + ((y w[4:0]) >>> 5) + 8) >>> 4``. This equals
``(y w + 2^8) >>> 9``, because ``y w + 2^8 = 2^5 (y w[9:5] + 2^3) + y w[4:0]`` and
flooring in two steps equals flooring once. The slice's testbench checks it for
every 19-bit ``y`` and every weight. For example, ``y = -3`` and ``w = 171``
(``w[9:5]`` = 5, ``w[4:0]`` = 11) give ``-15 + ((-33) >>> 5) + 8 = -9`` and
``-9 >>> 4 = -1``, as ``(-513 + 2^8) >>> 9`` gives. Against the earlier split at
bit 9, the slice's layout estimate at full size rose from +1 to +8 ps and its
report slack fell from +108.4 to +77.0 ps (``make synth-unit``).

Filter size
^^^^^^^^^^^

The requirements ask for 4 taps and 16 phases. That filter reached only 29.9 to
33.4 dB image-wide against the required 40 dB, because in plane-wave images the
per-channel errors of the filter and of the 1/16-sample delay do not average over
the aperture (``doc/accuracy.rst``, How the errors add up). We therefore depart from
it, and take the smallest filter that meets 40 dB in every configuration of the
accuracy results. The accuracy budget (``make accuracy``) measures, with every
integer term:

.. list-table::
   :header-rows: 1

   * - Filter
     - Worst configuration (dB)
     - Best (dB)
     - One slice, 8 depths: cells
     - Slack (ps)
   * - 4 x 16 (requirements)
     - 29.9
     - 33.4
     -
     -
   * - 6 x 64 (shipped)
     - 40.4
     - 43.2
     - 41,620
     - +107.1
   * - 8 x 64
     - 41.8
     - 44.3
     - 53,821
     - +81.9
   * - 6 x 128
     - 42.4
     - 44.9
     - 50,720
     - +101.7

The cells and slacks come from one synthesis of one slice each at the slow corner
(``make synth-unit UNIT=cbf_interp_slice SIZE=full``). The 8 x 64 figure is from the
slice that shipped before this one, and the 6 x 128 figure from a scratch copy of
the RTL that was never simulated. 6 x 64 is the smallest of the three by a fifth and
meets 40 dB in every configuration of the comparison, so we ship it. Its coefficient selection (the one-hot pick
of a stored set shared by the six taps, and the reversal for mirrored phases) takes
about 8,700 of its cells: a copy of the slice with the pick replaced by a fixed set
synthesizes to 32,911. The same selection took 14,068 of the 8 x 64 slice's cells
and 18,192 of the 6 x 128 one's. Its margin is thin. It is 0.4 dB on the
comparison scenes (speckle at ``k`` = 8 with one angle) and 0.01 dB over the
operating range (the same with the angle at +10 degrees), and the last rows of an
image that reaches the end of its record miss 40 dB (``doc/accuracy.rst``,
Operating range).
Smaller filters (6 x 32, 4 x 64, 8 x 32) were ruled out by the budget's float
designs alone, at 36.0 to 36.6 dB per channel.

Summing network (``cbf_sum_net``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Takes ``i_valid``, ``i_ctx``, ``i_contrib`` and ``i_sel`` and gives ``o_valid``,
``o_ctx`` and ``tree_t [NUM_DEPTHS-1:0][1:0] o_sum``: per depth the sum over the
slices tagged ``COL_LOW`` (index 0) and ``COL_HIGH`` (index 1).

Each tree level adds pairs in one registered stage. A level whose operands are
wider than 24 bits (``STAGE_ADD_W``) is split over two stages: the first adds the
low 24 bits and registers the carry together with the operands' high bits, and the
second adds the high bits and the carry. At full size only the root level is split,
because its operands reach 25 bits, so the network takes 8 cycles
(``SUM_LATENCY``). The reduced build adds at most 22-bit operands and takes 4.
Every flop of a level feeds exactly one adder of the next, and the valid and context
pipelines drive only their own next stage, so no flop of the network drives loads in
more than one group. The column tags come from the array as one copy per depth,
because a single copy driving the masks of all eight depths' trees missed timing by
103 ps.

Compound accumulator (``cbf_compound``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Takes ``i_valid``, ``i_ctx`` and ``i_sum`` and gives ``o_valid``, ``o_ctx`` and
``acc_t [NUM_DEPTHS-1:0][1:0] o_pix`` for the beats of ``ROLE_LAST`` and
``ROLE_ONLY`` bands only. The tile is addressed by ``tile_band`` and the column. A
pass's write of a pixel always lands before the next pass reads it, also when a
tile has one band and the next band follows back to back. ``o_valid`` has a flop of
its own, set from the band's role in stage 4, so the output stage takes it straight
from a register.

Output stage (``cbf_out``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Takes ``i_valid``, ``i_ctx`` and ``i_pix``, the output shifts and image bases of both
banks, and an abort (``i_abort_valid``, ``i_abort_tag``) after which no further
burst of that tag is issued. It rounds, shifts and saturates, transposes each band
into raster order in one of four band buffers, and writes 16-beat bursts on a write
request interface toward the image port (``o_aw_valid``, ``i_aw_ready``,
``o_aw_addr``, ``o_aw_len``, ``o_aw_tag``, ``o_aw_final`` for the last burst of an
ensemble; ``o_w_valid``, ``i_w_ready``, ``o_w_data``, ``o_w_last``). It returns a
credit (``o_credit``) each time a band buffer is free again, and reports
``o_sat_valid``, ``o_sat_tag`` and ``o_sat_count`` for the saturated pixels of each
beat.

The beat's bank picks its output shift and image base in a stage of its own, which
registers one copy of the shift per depth, before the shift, and the rounding and
saturation take one stage each. Without that stage the bank bit of every beat drove
the shifters of all depths.

Each band buffer holds 8 x 256 pixels in two RAM macros, its two sides, through the
single-port wrapper. A line of a side is 16 pixels, and one beat is a line of each
side. The array delivers two columns of every row per cycle, which no raster line
holds, so the beats are first collected in one of two staging blocks of 16 cycles
(flops) and each full block is written out one line per cycle while the other fills.
At full pitch a line holds 16 neighbouring pixels and the two sides take alternate
lines of the raster. At half pitch ``h`` = 0 fills side 0 with the even columns of
each 32-column span and ``h`` = 1 fills side 1 with the odd ones, so a raster beat
reads the same line of both sides and interleaves them. A buffer cannot share a
macro with another, because any buffer may be read while another fills.

A half-pitch band takes its buffer and its credit at the first beat of ``h`` = 0
and is marked ready once the last line of ``h`` = 1 is written. Its eight rows of
512 bytes leave as four 16-beat bursts. A buffer turns ready when its last staged
line is written, 16 cycles after the band's last beat at full size. A beat read
from a buffer arrives a cycle after its address, so W beats leave through the W
register and one skid entry, and a read starts only while one of the two is sure
to be free when it arrives. With ``i_w_ready`` held high the output drains a band
well inside the 64 cycles in which the array forms the next.

An abort holds until the ensemble's ``done`` is taken, before the tag is handed out
again. The output stage watches the ``done`` handshake itself (``i_done_valid``,
``i_done_ready``, ``i_done_tag``) and releases the tag in the cycle that valid and
ready are both high. A ``done`` that waits for ready releases nothing.
Prepared bands of an aborted ensemble are still issued, sometimes long after the
abort, and they are dropped here but still return their credits. This includes the
``h`` = 1 that always follows an issued ``h`` = 0, so an abort between the halves
frees the band's buffer once the second half has passed. An abort and a
release never name the same tag in one cycle, and no abort follows the release of
its ensemble, since the mark would then fall on the next ensemble of that tag.

Datapath (``cbf_datapath``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The datapath wires the delay generator, channel buffers, interpolation array,
summing network, compound accumulator and output stage together. The scheduler
drives it, and the image port takes its write requests. Like the top level
(``cbf_top``), the datapath is wiring only. It holds instances, port connections,
struct field selections and zero extensions, and no gate of its own, so all of the
block's logic sits in units that are synthesized and laid out. For the same reason
the registers take the acquisition ring's discard report and capture's frame counts
with their strobes and gate them there, and the output stage forms the release from
the ``done`` handshake.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_cfg``, ``i_cfg_load``, ``o_cfg_ready``
     - as the delay generator
     - configuration banks (the output settings and each bank's coefficient set
       are read from them too)
   * - ``i_coef_set``
     - ``coef_table_t [1:0]``
     - the two epoch coefficient sets of the descriptor engine
   * - ``i_prep_valid``, ``o_prep_ready``, ``i_prep_band``
     - as the delay generator
     - bands to prepare, in issue order
   * - ``o_issue_ready``, ``i_issue``
     - as the delay generator
     - band issue
   * - ``i_wr_valid``, ``i_wr_pos``, ``i_wr_beat``, ``i_wr_data``
     - as the channel buffers
     - landed RF beats
   * - ``o_read_done``
     - ``logic``
     - a band's last buffer read has returned its window, in issue order
   * - ``i_abort_valid``, ``i_abort_tag``
     - ``logic``, ``tag_t``
     - drop the image writes of an ensemble
   * - ``i_done_valid``, ``i_done_ready``, ``i_done_tag``
     - ``logic``, ``logic``, ``tag_t``
     - the ``done`` handshake from the scheduler to the descriptor engine, whose
       taken ``done`` ends any abort of its tag
   * - ``o_credit``
     - ``logic``
     - an output band buffer became free
   * - ``o_sat_valid``, ``o_sat_tag``, ``o_sat_count``
     - as the output stage
     - saturated pixels per beat
   * - ``o_aw_*``, ``i_aw_ready``, ``o_w_*``, ``i_w_ready``
     - as the output stage
     - image write requests
   * - ``o_busy``
     - ``logic``
     - a band is in the array this cycle

The output stage has four band buffers, so the scheduler starts with four credits
and issues a band that produces output only while it holds one.

Capture (``cbf_capture``)
~~~~~~~~~~~~~~~~~~~~~~~~~

Capture is the only unit with logic in both clock domains. The frame side frames each
acquisition, filters it and writes one FIFO entry per row, and the core side hands
the entries on to the capture writer as a valid/ready stream.

On the frame side a frame is framed as it arrives, then passes the input register,
a five-tap line that waits for ``x[n+2]``, and five equalizer stages, so a row is
ready to enter the FIFO eight frame cycles after its frame. The line shifts on every
frame clock, valid or not, and taps outside the row's own acquisition read zero. A
row goes into the FIFO when it starts an acquisition or continues one whose rows
have all gone in. A first row that finds the FIFO full becomes a lost start, and any
later row that finds it full stops the acquisition with a drop mark. Lost starts,
drop marks and epoch ends are held in registers and pushed on their own as soon as
there is room, so they never wait for a later row.

The equalizer forms the two pair sums in its first stage and the three products in
its second. The 29-bit sum of the products and the rounding constant is added in
halves split at bit 24 (``STAGE_ADD_W``), as two partial sums (the center and inner
products, and the outer product with the rounding constant). The third stage adds
their low halves, the fourth adds the two low results and forms the partial sums'
high parts, and the fifth adds those high parts, every add taking the carry
registered below it. The fifth stage also saturates. That needs only the sum's bits
23 to 28, which all agree when the result fits a sample, so it takes no compare.

Each entry carries, in this order, a drop mark for the open acquisition, a count of
lost starts, at most one row, and an epoch end. The capture writer works them off in
that order, and the core side numbers the starts of each epoch from the same fields.

.. list-table::
   :header-rows: 1

   * - Entry field
     - Meaning
   * - ``drop``
     - the open acquisition ends here and its slot is marked dropped
   * - ``lost``
     - starts whose first row never entered the FIFO, each taking a sequence number
   * - ``row``, ``first``, ``last``, ``index``, ``data``
     - one row of the open acquisition, or the first row of a new one
   * - ``epoch_end``
     - the epoch closes after every start above
   * - ``seq``
     - sequence number of the next start in the epoch (core side only)

The FIFO holds 32 entries in flops written on the frame clock and read
asynchronously on the core clock. Its Gray pointers cross in three flops. A link
handshake (write request, read acknowledge and read up, two flops each) holds both
pointers and their synchronizers at zero until both sides are out of reset and have
seen each other. Because the link state crosses in one flop fewer than the pointers,
a side always sees its peer drop the link before the peer's cleared pointer can
arrive. When the frame domain resets, the core side first serves every entry whose
pointer it had already seen, then pulses a loss (``rd_lost``) and clears its own
pointer.

Commands travel to the frame domain one at a time through a two-phase handshake
(``cbf_sync_bus``) whose data is held stable until the acknowledge returns. An
``ARM`` carries the capture set, and any other command only ends the epoch. A
command that finds capture armed disarms it at once, and the frame domain takes the
command only when the epoch's last row and its end mark are in the FIFO, so a new
set never reaches rows of the old epoch. The frame side's ignored-frame and
saturation counts go the other way through a second handshake, one transfer about
every six frame cycles.

The register file starts an epoch with ``i_arm_go``, a cycle after it takes an
``ARM``, or later when both coefficient sets are in use. While it waits it holds
``i_arm_hold``. During the wait capture sends an end command for the epoch that the
``ARM`` closed, and the ``ARM`` itself goes out at ``i_arm_go``, or as soon as a
command that is still crossing has completed. A ``DISARM`` while
arming is held until the ``ARM`` has completed and then sent. At most two epochs are
open at the core side (launched, end mark not yet passed on). A third arming waits
with ``i_arm_hold``, because the descriptor engine frees the oldest epoch's
coefficient set only after the writer has reported that epoch's end. ``o_arming``
is a flop loaded with the next state of the command registers, so it shows the
arming in the same cycles as they do.

A frame-domain reset loses what was in the frame pipeline and whatever command was
crossing. The core side repairs the stream with entries of its own once the drain is
done: a drop mark if an acquisition is still open, one lost start for every start the
frame side counted but never delivered, and an epoch end for every epoch still open.
The frame side keeps a Gray-coded count of its starts beside the FIFO for this, and
the core compares it with the starts the drained entries carried. No ``ARM`` is sent
before these marks are out, so they never follow an entry of the next epoch.

Whether an arming survives a frame-domain reset depends on its epoch start. An
arming whose epoch started while the link was up is ended by the reset. If its
``ARM`` was lost while crossing, or was still waiting behind another command when
the link dropped, its epoch is counted open and the marks close it, with the starts
the frame domain took in it before the reset (none if the ``ARM`` never arrived).
An arming whose epoch starts while the link is down goes ahead once the link is
back. An arming that is still held for a coefficient set in the cycle the core side
sees the loss is dropped, and the register file starts no epoch for it.

Capture writer (``cbf_capture_writer``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The writer takes the entry stream, one step of an entry per cycle. A start sends its
allocation request from a register, and the ring's answer comes back from a register
in the next cycle, so the writer pauses its steps for two cycles before the rows of
the acquisition are handled. The first row of an acquisition therefore takes seven
cycles at full size (the start, the two cycles of waiting and four beats), which is
still within the 7.68 core cycles of a frame, and every later row takes four. A
granted start gets one of 16 trackers, which counts the bursts of the acquisition that are not yet
answered. A lost start that gets a slot has a tracker that is born ended and
dropped. Trackers complete their slots in start order, once their acquisition has
ended and their count is zero, with status ok, dropped or write error (a write
error outranks a drop). The writer also numbers the epochs, reports each epoch end
with its ``T`` to the descriptor engine, and closes epoch 0 with ``T`` = 0 at the
first arming after reset. Its ready toward capture comes from a skid register
(see Timing between units), because capture fans it out to the whole entry register.
The ready is a flop of its own, loaded with the inverse of the skid register's next
state, so no inverter sits between the register and the port.

Rows go to the RF port's write channels (``cbf_axi_rf_wr``) one beat per cycle into
a buffer of two bursts. A burst of up to four rows is committed with its last beat,
which queues its address and its tracker, and only committed beats are offered on
W. A drop mark takes back the beats of the burst still being collected. At most 16
bursts are unanswered, and a response is taken only once the address and the last
beat of the oldest unanswered burst have both been accepted.

Acquisition ring (``cbf_acq_ring``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ring keeps one owner per slot (free, capture, ready or scheduler) and the
epoch, sequence number, length and status of the acquisition in it. Every owner
change comes from the owner's own request, and a request that finds the slot in
another state is refused and flagged.

.. list-table::
   :header-rows: 1

   * - Request
     - From
     - Effect
   * - allocate (epoch, sequence)
     - capture writer
     - taken in the cycle of the request if the slot at the allocation pointer is
       free, else dropped, and the pointer moves one slot on either way. The grant
       or drop, with the slot, is reported in the next cycle.
   * - complete (slot, length, status)
     - capture writer
     - capture to ready
   * - move (sequence, next epoch)
     - scheduler
     - moves the cursor, from which sequence numbers of its epoch map to slots
   * - look up (sequence)
     - scheduler
     - the request is registered on arrival, and the next cycle gives the slot,
       whether capture has seen that start, whether the slot holds it, and whether
       it is ready, which the scheduler registers before it decides
   * - claim, free (slot)
     - scheduler
     - ready to scheduler, scheduler to free
   * - discard (epoch)
     - scheduler
     - every ready slot of the epoch to free, once no slot of the epoch is in
       capture and no allocation of it is made in that cycle. The ready follows in
       the next cycle, while the request is still held, and is not served again.

Because the pointer moves on every start, sequence number ``s`` of an epoch always
sits ``s`` slots after the epoch's first, and the scheduler finds a slot by
arithmetic from its cursor. A claim wins over a discard of the same slot in one
cycle.

Every output of the ring toward the capture writer and the scheduler's intake is
driven from a register, except the lookup answer, which the scheduler takes
straight into registers. The scheduler drives its move, claim, free and discard
requests from registers as well, and the ring registers the lookup request, so
every path between the two units ends at a register at the boundary. The move,
claim and free reach the ring a cycle after the scheduler decides on them. This
keeps their order, because the cursor is moved before the first lookup of the
ticket is answered and a claimed slot is never looked up again. A discard made in
cycle ``t`` is seen by the scheduler through the ready in ``t + 1``, and the ticket
ready follows in ``t + 2``. The registers thus add two cycles to an epoch ticket and
one to an ensemble ticket, and nothing to the lookup of an angle.

Counters (``cbf_counter_split``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every counter wider than 24 bits (``STAGE_ADD_W``) is a ``cbf_counter_split``: the
18 counters of the register file, and the ensemble number and the four cycle counts
of the completion records. The low 16 bits (``COUNTER_LOW_W``) take the increment,
which may be as wide as the low half, and register the carry. The high half adds that
carry one cycle later. The view ``o_value`` adds the pending carry to the high half
with the incrementer that updates it, so it is the exact count in every cycle and a
read sees no lag from the split. A clear loads the increment of its own cycle.
``make formal`` proves the view equal to a plain 32-bit counter with a 16-bit
increment and a clear.

We avoid a 32-bit subtraction for the record's cycle field. Instead of taking the
difference of a free-running count and its value at the ticket, each of the four
ensemble slots has its own counter, which the ticket loads with 1 and which counts
every cycle. The record takes the count of its slot as it stands.

Control interfaces
~~~~~~~~~~~~~~~~~~

The control side splits into the ensemble side (descriptor engine, records and the
image port) and the RF side (capture writer, acquisition ring, scheduler and the RF
port). They meet at three handshakes and a hold.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``ticket`` (valid/ready, ``ticket_t``)
     - descriptor engine to scheduler
     - the next ensemble in descriptor order, its bank written and loaded
   * - ``ticket_hold`` (level)
     - descriptor engine to scheduler
     - accept no ticket other than ``ENS_EPOCH``
   * - ``done`` (valid/ready, ``done_t``)
     - scheduler to descriptor engine
     - the ensemble has left the array: its last band's output buffer was freed,
       or it had no bands; its slots are freed
   * - ``abort`` (valid, ``tag_t``)
     - descriptor engine to scheduler
     - an image write error hit this ensemble
   * - ``epoch_end`` (valid, epoch, ``T``)
     - capture writer to descriptor engine
     - the frame side closed an epoch after ``T`` starts

Epoch changes travel in the same ticket stream, so every action on the acquisition
ring happens in descriptor order. Once the descriptor engine has handed out every
ticket of an ended epoch, it sends an ``ENS_EPOCH`` ticket carrying that epoch and
its ``T``. The scheduler then discards the epoch's leftover ready slots (counted in
``CNT_DISCARDED``) and moves the ring's cursor to sequence 0 of the next epoch,
``T`` slots on. An ``ENS_EPOCH`` ticket gets no ``done`` and no record. After core
reset the block is in epoch 0, disarmed, and the first arming ends it with ``T`` = 0.

The ring counts its free slots in a register that moves with the events rather than
by counting the flags. It steps down by one for a granted start, up by one for a
freed slot and up by the number of slots an epoch-end discard frees, and all three can
meet in one cycle. The count goes to the register file, which keeps the low-water
mark of ``ACQ_FREE`` beside it. A read samples both in its setup phase, like every
other status register, so the value it returns in the access phase is one cycle old.

The scheduler takes a ticket only when it can start it. For ``ENS_RUN`` it waits
until every acquisition of the ensemble is ready or known dropped, claims the
ready slots, and derives the compound roles from the angles that remain. A
``CAP_WRITE_ERR`` slot ends the ensemble before its first band. For ``ENS_SKIP`` and
``ENS_CUT`` it only claims and frees the slots (those numbered below ``seq_limit``
for a cut). On an RF read error, or an abort request, the scheduler stops reading
and issuing the ensemble, drops its image writes in the output stage, waits for its
outstanding reads, frees its slots and reports ``done`` with the cause.

A ticket that has been looked up still waits for acceptance while the descriptor
engine holds tickets. The engine holds them while it is halted, and already from
the second cycle after a failed record response's handshake on the image port, one
cycle before its halted state is set, so no ensemble starts once the engine has
taken the failure. Without the hold, a ticket offered before the halt would be
accepted as soon as its last acquisition landed, because the valid/ready rule does
not let the engine withdraw it. ``ENS_EPOCH`` tickets pass the hold. The scheduler
decides on the hold in the cycle it sees it, so the hold leaves the engine straight
from a flop. The ticket ready leaves the scheduler from a flop too, in the cycle
after the decision, and the scheduler does not start on the ticket still offered in
that cycle. The image port registers the record response, and the engine's record
logic and the hold take it from the port in the cycle after the handshake. A ticket
accepted in that cycle was offered before the failure and runs on like any ensemble
that started before the halt.

The image port takes each of its four request streams (image AW and W from the
output stage, the record and the descriptor read) through a skid entry, so every
ready it returns is a flop. While the entry is empty a request passes straight
through to the arbitration. One that is not taken in its cycle is copied into the
entry, and the ready stays low until the entry has drained. No stream loses a
cycle, so the output stage's bursts stay back to back. A W beat may wait in its
entry until its burst's address has been queued. The image bursts of each tag are
counted from the handshake at the skid, so a burst still in its entry keeps the tag
busy and the ensemble's record behind it. A tag's idle flag is a flop that reads
set in a cycle when the tag's count is zero in that cycle and was zero in the one
before.

The engine's own outputs toward the image port, the register file and capture
(``o_rec_valid``, ``o_busy``, ``o_arm_hold``) are flops loaded with the next value
of the state they show, so they change in the same cycles as that state.

The descriptor engine owns both configuration banks. It rewrites a bank only after
the ``done`` of the last ensemble that used it. It writes the record of an ensemble
once its ``done`` has arrived and every image write response of its tag is back,
in ensemble order, and it sends the saturation counts of each tag into the record.
Tags are handed out in order modulo ``2^TAG_W``, and at most four ensembles are
between ticket and record.

The engine keeps to one add of at most 24 bits (``STAGE_ADD_W``) per stage, as the
datapath does. A descriptor or record address is the 40-bit ring base plus the
entry's offset, and we add it in two halves: the low 24 bits with their carry in
one cycle and the high 16 bits in the next. A descriptor read therefore goes to the
image port two cycles after the engine decides to fetch, and a record waits one
cycle in ``REC_ADDR`` before it is offered. The band-span check works on each angle
in eight stages. The rounded ``|S|`` comes from one increment
(``|S| = ~A + !R`` for a negative ``S``, where ``A`` is the floored product and
``R`` its round bit), split into 15-bit halves. The cosine span takes ``2^23 - 1``
on its way through the same two stages, so that the sum of the two spans, added as
23 low bits and a carry into the high bits, gives each angle's rows already rounded
up. ``TX_ROWS`` is then the largest of these, because rounding up keeps the order of
the sums.

Timing between units
--------------------

At full size the block is synthesized unit by unit (``make synth-unit``), each unit
against the same port budgets of 30% of the period outside it. A path from a
register in one unit to a register in another is therefore timed whole only if its
logic lies in one unit, so that the other end holds nothing but the launching or the
capturing register (with its own enable and synchronous reset). Every path between
units keeps to that rule. Where a unit's output had logic behind its last register
and its receiver had logic before its first, one end was registered:

.. list-table:: Boundaries registered for unit-by-unit timing
   :header-rows: 1

   * - Boundary
     - Register
     - Cycles added
   * - ring grant and drop to the capture writer
     - at the ring
     - one, in the writer's wait for the answer
   * - ring discard ready, scheduler ring requests and ticket ready
     - at the scheduler and the ring
     - one per handshake, none on the lookups, which both ends already registered
   * - band issue, prepare ready and issue ready between the scheduler and the
       delay generator
     - at both ends, the issue ready computed a cycle ahead
     - none on back-to-back bands
   * - channel buffer read address and read data
     - in the flop RAM (address) and in each slice (window)
     - one in the array's latency
   * - compound accumulator valid, image port readies, record response and tag
       idle flags, engine outputs, capture's arming
     - at the driver, skid entries for the image port's readies
     - one on the ticket hold after a failed record write, none elsewhere
   * - capture writer entry ready
     - skid register, below
     - none

``make boundaries`` runs ``syn/unit_boundaries.py``, which elaborates the reduced
block with its hierarchy, follows every register-to-register path bit by bit, and
fails if one holds logic in two units. Before these registers it listed 28 kinds of
such path, the longest chain running from the ring through the scheduler into the
descriptor engine. Budgets at both ends were tried first and not adopted, because
most units then missed the synthesis tool's layout estimate on the budgeted ports and
no split of the period served the ring, the scheduler and the engine together.

The skid register keeps full throughput and adds no latency. While it is empty the
writer works on capture's entry directly, and the ready is high. An entry that is
offered but not finished in that cycle is copied into the register, the ready drops
for as long as the register is full, and the writer goes on with the copy. Entries
therefore reach the writer's steps in exactly the cycles they did before, and
capture only frees its entry register, and reads the FIFO, one entry earlier.
