Colonia-BF interface specification
==================================

Colonia-BF takes 128 channels of 14-bit RF from a converter transport layer, stores
every acquisition in a ring in DRAM, and beamforms it into an image of up to 4,096
rows of 128 columns, or of 256 columns at half the element pitch, compounding up to
32 plane-wave steering angles per image. Software describes each image (an ensemble)
with a descriptor in a ring in DRAM, and the block answers each descriptor with one
completion record in a second ring. This document gives everything that can be seen
at the ports and registers, in enough detail to build a reference model from it. The
block's internals are described in the architecture document.

Sizes quoted here are those of the full build (``NUM_CHANNELS`` = 128,
``NUM_DEPTHS`` = 8). The reduced build (16 channels, 2 depths) differs only where
a table says so.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - frame
     - ``i_frame_clk``, the converter frame clock, 62.5 MHz
     - ``i_frame_rst_n``, synchronous, active low
     - frame input, offset, mask, equalizer, capture saturation, FIFO write side
   * - core
     - ``i_clk``, 480 MHz
     - ``i_rst_n``, synchronous, active low
     - everything else, including the APB subordinate and both AXI managers

The core reset is also ARESETn of both AXI ports and PRESETn of the APB port, so the
interconnect and the memory behind the AXI ports must be reset with it. Each reset
must be held for at least four cycles of its own clock. The two clocks are
asynchronous.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_frame_clk``
     - in
     - 1
     - frame clock
   * - ``i_frame_rst_n``
     - in
     - 1
     - frame-domain reset
   * - ``i_frame_valid``
     - in
     - 1
     - the frame carries one sample per channel
   * - ``i_frame_start``
     - in
     - 1
     - the frame is the first of an acquisition (ignored without ``i_frame_valid``)
   * - ``i_frame_data``
     - in
     - 128 x 14
     - channel ``c`` in bits ``[14c+13:14c]``, two's complement
   * - ``i_clk``
     - in
     - 1
     - core clock
   * - ``i_rst_n``
     - in
     - 1
     - core reset, ARESETn and PRESETn
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address, bits ``[1:0]`` ignored
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - APB4 data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes; a register is written only where all four are set, and a
       write with fewer is ignored without error
   * - ``i_pprot``
     - in
     - 3
     - ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB4 response
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set
   * - ``o_rf_aw*``, ``o_rf_w*``, ``i_rf_b*``
     - mgr
     - AXI4
     - RF port write channels (capture)
   * - ``o_rf_ar*``, ``i_rf_r*``
     - mgr
     - AXI4
     - RF port read channels (RF row reads)
   * - ``o_img_aw*``, ``o_img_w*``, ``i_img_b*``
     - mgr
     - AXI4
     - image port write channels (image and completion records)
   * - ``o_img_ar*``, ``i_img_r*``
     - mgr
     - AXI4
     - image port read channels (descriptors)

Each AXI4 port has the full signal set with these widths: address 40 bits, data 512
bits, ID 4 bits, ``LEN`` 8 bits. The signal names are the AXI names in lower case
behind the port prefix (``o_rf_awaddr``, ``i_rf_rvalid``, ``o_img_wstrb``). The block
drives ``ID`` = 0 on every request, ``SIZE`` = 6 (64 bytes), ``BURST`` = INCR,
``LOCK`` = 0, ``CACHE`` = 4'b0011, ``PROT`` = 3'b000, ``QOS`` = 0 and full write
strobes. Every burst is at most 16 beats and aligned to its size rounded up to a power
of two, so no burst crosses a 4 KiB boundary. ``RREADY`` and ``BREADY`` are low while
the core is in reset and in the first cycle after it, and high from then on. An
``RRESP`` or ``BRESP`` of SLVERR or DECERR is an error response.

Operation
---------

Software writes the ring bases and sizes, the capture settings and the interpolation
coefficients, enables the descriptor engine, and arms capture. The transmit sequence
then fires one plane wave per acquisition, cycling through the angles of each
ensemble in descriptor order. Every acquisition is written to the next free slot of
the acquisition ring. Once all acquisitions of an ensemble are in the ring, the
block beamforms them, writes the compounded image, frees their slots and writes the
ensemble's completion record. Capture and beamforming overlap: while one ensemble is
beamformed the next is being captured.

Acquisitions and framing
~~~~~~~~~~~~~~~~~~~~~~~~

An acquisition is the run of valid frames that begins with a frame carrying both
``i_frame_valid`` and ``i_frame_start``. It ends at whichever comes first:

- the next frame with ``i_frame_start`` (which begins the next acquisition),
- the first frame without ``i_frame_valid``,
- the configured length ``ACQ_LENGTH`` (1 to 4,096 samples).

Valid frames past the length and valid frames that belong to no acquisition are
ignored and counted in ``CNT_IGNORED_FRAMES``. A transport layer that holds
``i_frame_valid`` high all the time is therefore legal. Sample ``n`` of an
acquisition (``n`` = 0 for the start frame) is row ``n`` of its slot. The number of
rows received, ``L``, is recorded with the slot and can be less than ``ACQ_LENGTH``.

Arming, epochs and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Nothing is captured while capture is disarmed. Writing ``CTRL.ARM`` starts a new
epoch: the capture settings and the interpolation coefficients in the registers are
taken as one set for the epoch, sent to the frame domain by handshake, and capture
arms once the frame domain has the set (``STATUS.ARMED``). Writing ``CTRL.DISARM``,
writing ``CTRL.ARM`` while armed, a frame-domain reset and a core reset each end the
current epoch. A ``DISARM`` written while armed clears ``STATUS.ARMED`` for a read set
up two cycles after the write's access phase, and a start is still numbered in
the ending epoch if the frame clock edge that samples it is no later than the fourth
after the core clock edge that ends the third cycle after the write's access phase
(the fifth when a synchronizer resolves late). Later starts are ignored.

Every acquisition start seen while armed takes the next sequence number of the
epoch, starting at 0, whether the acquisition is captured or lost. Ensembles take
sequence numbers in descriptor order: an ensemble of ``N`` angles owns the ``N``
numbers that follow the previous ensemble's in the same epoch, and its angle ``a``
is the acquisition with number ``s + a``. A number whose acquisition was lost is a
dropped angle. An ensemble never spans two epochs.

When an epoch ends, the frame domain reports how many starts it saw (``T``), and
the descriptor engine records the descriptor ring tail at that moment. Descriptors
before that tail are served from the ended epoch as long as complete sets remain:

- an ensemble whose numbers all lie below ``T`` runs normally;
- an ensemble with some numbers below ``T`` and some at or above it is aborted
  with status ``EPOCH_END``, its acquisitions are freed, and the next descriptor
  starts the following epoch at number 0;
- a descriptor whose first number is ``T`` starts the following epoch at number 0.

The engine counts the starts of an epoch in 16 bits, so it must never fall 65,536
or more starts behind capture within one epoch (about 2.7 s of back-to-back
2,560-row acquisitions with the engine disabled). Past that its count wraps, and a
descriptor can wait for starts already seen and be cut with ``EPOCH_END`` when the
epoch ends.

Once the engine reaches the recorded tail, every slot of the ended epoch that no
ensemble took is freed and counted in ``CNT_DISCARDED``, and ``IRQ_STATUS.DISCARD``
is set. Descriptors from the recorded tail on belong to the following epoch. The
interpolation coefficients applied to an ensemble are those of the epoch that
captured its acquisitions, so they always match the equalizer that filtered them.

The block keeps the coefficients of two epochs. An epoch's set is in use from its
arming until no ensemble can use it any more. That is the case once the engine has
moved on to a later epoch, which it does at the epoch's recorded tail or as soon as
every start of the epoch has been taken, and every ensemble served from the epoch
has ended, with its record written or its record write failed. A record counts as
written when its write response arrives, not when its data beat is accepted. A
``CTRL.ARM`` written while both sets are in use ends the current epoch as usual, but
the arming waits, with ``STATUS.ARMING`` set, until one of the sets is free, and
only then takes the capture settings and coefficients from the registers and sends
them to the frame domain. This is usually the older set, but the set of the epoch
that the ``ARM`` ended can be free first when that epoch served no ensemble. The
epoch number in ``STATUS`` advances when the wait ends. Valid frames during the
wait, starts included, are ignored and counted in ``CNT_IGNORED_FRAMES``. Software
must not write the shadowed registers while ``STATUS.ARMING`` is set. The wait ends
once the older epoch's queued ensembles have been processed, which needs the engine
enabled and not halted and a free entry in the completion ring for each of them.
When the engine has already moved past the epoch, the wait ends four core cycles
after the write response of its last record. A ``CTRL.DISARM`` during the wait is
held like any ``DISARM`` while arming, so the new epoch starts and ends right after
the wait. A frame-domain reset during the wait cancels the arming: ``STATUS.ARMING``
clears, no epoch starts, and software arms again. A reset near the end of the wait
can instead let the arming go ahead (see Settled cases). A ``CTRL.ARM`` during the
wait is ignored.

After a wait, as after any arming, a start enters the new epoch only if the frame
domain samples it with capture armed. That is from the frame after the frame domain
has taken the set, about four frame cycles after the wait ends, until a ``DISARM``
or a frame-domain reset reaches it. Starts before that are ignored. A ``DISARM``
held during the wait reaches the frame domain four frame cycles after it took the
set (five when a synchronizer resolves late), so only starts in those four frames
are numbered in the epoch. Starts between the end of the wait and a frame-domain
reset are numbered in the new epoch only if the frame domain took the set before
the reset, which then ends the epoch with them. Otherwise they are ignored.

Example: descriptor A has 8 angles and the transmit sequence stops after 12
acquisitions. Software queues B and C (8 angles each) and then re-arms, which ends
the epoch with ``T`` = 12. A takes numbers 0 to 7. B takes 8 to
11, finds the epoch ended at 12, and is aborted with ``EPOCH_END``. C takes numbers
0 to 7 of the new epoch.

Capture
~~~~~~~

Each channel is processed in the frame domain as follows, with ``o`` the channel's
offset and ``x[n]`` = 0 for ``n`` outside the acquisition:

1. ``x[n] = in[n] - o`` (15 bits), or 0 when the channel is masked.
2. ``v[n] = c0 x[n] + c1 (x[n-1] + x[n+1]) + c2 (x[n-2] + x[n+2])``.
3. ``y[n] = sat14((v[n] + 512) >>> 10)``, each saturated sample counted in
   ``CNT_CAPTURE_SAT``.

The equalizer is centered, so it adds no delay, and ``c0`` = 1024 with
``c1`` = ``c2`` = 0 passes ``x`` unchanged (the reset value). The coefficients are
shared by every channel. Row ``n`` of the slot holds ``y[n]`` of every channel.

Each 128-sample row crosses to the core through a FIFO of 32 rows and is written to
DRAM in bursts of four rows, of which at most 16 are left without their write
response. The FIFO absorbs write-channel stalls of about 240 core cycles at the full
frame rate. At the full frame rate capture keeps pace while every write response
arrives within 460 core cycles (about 0.96 µs) of its burst's last beat. Slower
responses fill the FIFO, and acquisitions are then dropped and counted. Three things
can keep an acquisition out of the ring:

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - no free slot at the acquisition start
     - acquisition dropped whole, ``CNT_DROP_RING`` counted
   * - FIFO full during the acquisition, or at its start, or a frame-domain reset
       during it
     - rest of the acquisition discarded, slot marked dropped, ``CNT_DROP_FIFO``
       counted
   * - write error response on any of its bursts
     - slot marked write error, ``CNT_WRITE_ERR`` counted

A dropped acquisition still takes its sequence number, so its ensemble sees the
angle as dropped. A start or an end that could not enter the FIFO is held in the
frame domain and sent as soon as the FIFO has room, without waiting for a later
row, so the core always learns of every start. ``IRQ_STATUS.DROP`` is set with every
dropped acquisition. A slot becomes ready for beamforming only when every write
response of its acquisition has returned.

Beamforming
~~~~~~~~~~~

The image of an ensemble has ``R`` rows (``ROW_COUNT``) of 128 columns, from row
``r0`` (``FIRST_ROW``): image row ``i`` is absolute row ``r = r0 + i``. Column ``c``
lies under element ``c``. For each pixel and each angle, element ``e`` contributes
when its offset ``d = e - c`` lies in -32 to 31 and inside the aperture of row
``r``. The contribution is the acquisition sampled at the delay of the numeric
contract below, interpolated by the phase's 6-tap filter and weighted by the
stretched window. The pixel is the sum over elements and over the angles not
dropped, rounded, shifted and saturated to 16 bits.

An ensemble can instead ask for a half-pitch grid (``PITCH`` = 1). Its rows have 256
columns, and column ``j`` lies at ``j / 2`` element pitches, so even columns sit under
elements and odd columns midway between two. The pixel of column ``j`` takes element
``e`` when ``e - floor(j / 2)`` lies in -32 to 31 for even ``j``, and in -31 to 32 for
odd ``j``, and the element is inside the row's aperture. A column between two
elements always keeps those two, at row 0 too. Everything else is as at full pitch,
with lateral distances counted in half pitches (see the numeric contract). A
half-pitch angle takes twice the array time of a full-pitch angle of the same rows.

RF reads fetch whole groups of four rows, so the last group of an acquisition can
read up to three rows past ``L`` inside its slot; those rows are never used.

Image rows are laid out in raster order. The order in which bursts are issued
within an ensemble is free, but every pixel of the ensemble is written exactly once.

Memory layout
-------------

.. list-table::
   :header-rows: 1

   * - Region
     - Layout
   * - acquisition ring
     - 64 slots from ``ACQ_BASE`` (1 MiB aligned), slot ``s`` at
       ``ACQ_BASE + s * 1 MiB``. Row ``n`` at ``+ n * 256``: four 64-byte beats,
       channels 32b to 32b+31 in beat b, one 16-bit little-endian sample per
       channel, sign-extended from 14 bits.
   * - image
     - row ``i`` at ``IMAGE_BASE + i * 256`` (4 KiB aligned base), 128 little-endian
       int16 pixels in column order; at half pitch row ``i`` at
       ``IMAGE_BASE + i * 512``, 256 pixels
   * - descriptor ring
     - ``DESC_SIZE`` entries of 512 bytes from ``DESC_BASE`` (4 KiB aligned)
   * - completion ring
     - ``CPL_SIZE`` entries of 64 bytes from ``CPL_BASE`` (4 KiB aligned)

In the reduced build a row of the acquisition ring is one beat with channels 0 to 15
in its low 32 bytes and zero above, rows are 64 bytes apart, and an image row is 32
bytes (16 pixels), or 64 bytes (32 pixels) at half pitch. Slots stay 1 MiB apart.

Slots are used in ring order. Every start seen while armed moves the slot pointer on
by one, whether its acquisition is captured or dropped, so the slot of a sequence
number follows from the slot of the epoch's first one. An acquisition that finds its
slot still in use is dropped.
For example, with every slot full, acquisition 64 is dropped at slot 0 and
acquisition 65 tries slot 1.

A slot is taken by the start that finds it free, and it stays in use until the ring
frees it again, even when its acquisition is then dropped in capture or hits a write
error. The ring frees an ensemble's slots once the ensemble's RF reads have all
returned and its last band has been issued to the array, a few hundred cycles before
its record is written, so a start in between finds its slot free. It also frees a slot
that is discarded at an epoch end with no ensemble, and every slot at a core reset. A
start that finds its slot in use changes nothing. ``ACQ_FREE`` shows how many of the
64 slots are free and the lowest that number has been since software last read it, so
``FREE_MIN`` = 0 warns that a start may have been dropped for want of a slot. The
converse does not hold: because slots are used in ring order, a start can find its own
slot in use while others are free, so ``CNT_DROP_RING`` is the count of drops.

Descriptor
----------

A descriptor is 512 bytes (eight beats) of little-endian 32-bit words.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Format
   * - 0
     - [5:0]
     - ``NUM_ANGLES``
     - 1 to 32
   * - 1
     - [15:0]
     - ``K``, sound-speed scale ``pitch * fs / c``
     - unsigned Q4.12, nonzero
   * - 1
     - [23:16]
     - ``FNUM``, F-number
     - unsigned Q4.4, nonzero
   * - 1
     - [27:24]
     - ``OUT_SHIFT``
     - 0 to 15
   * - 2
     - [20:0]
     - ``T0``, time-zero offset in samples
     - signed Q12.8, bits [31:21] copies of bit 20
   * - 3
     - [11:0]
     - ``FIRST_ROW``
     - 0 to 4,095
   * - 3
     - [28:16]
     - ``ROW_COUNT``
     - multiple of 8, 8 to 4,096, ``FIRST_ROW + ROW_COUNT`` at most 4,096
   * - 3
     - [31:30]
     - ``PITCH``
     - 0 for columns under the elements, 1 for the half-pitch grid
   * - 4, 5
     - [31:0], [7:0]
     - ``IMAGE_BASE``
     - byte address, 4 KiB aligned
   * - 6
     - [0]
     - ``IRQ``
     - set ``IRQ_STATUS.RECORD`` when this ensemble's record is written
   * - 7
     - [31:0]
     - ``USER``
     - copied into the record
   * - 16 + 2a
     - [23:0]
     - sine of angle ``a``
     - signed Q2.22 in bits [23:0], bits [31:24] ignored
   * - 17 + 2a
     - [23:0]
     - cosine of angle ``a``
     - signed Q2.22 in bits [23:0], bits [31:24] ignored
   * - 80 to 111
     - halfword ``j``
     - window entry ``j`` (0 to 63), at byte ``320 + 2j``
     - bits [9:0], unsigned

All other bits are reserved and ignored. The engine checks every descriptor it
applies:

.. list-table::
   :header-rows: 1

   * - Check
     - Outcome when it fails
   * - ``NUM_ANGLES`` in 1 to 32
     - engine halts, ``IRQ_STATUS.HALT``, ``STATUS.HALT_CAUSE`` = 1
   * - ``ROW_COUNT``, ``FIRST_ROW``, ``PITCH`` 0 or 1, ``IMAGE_BASE`` alignment,
       ``K`` and ``FNUM`` nonzero, ``T0`` sign bits, each used angle with ``cos`` in 0.5 to 1 and
       ``|sin|`` <= 0.5, and the band span below
     - record with status ``INVALID``; its ``NUM_ANGLES`` acquisitions are taken
       and freed

Band span. For angle ``a`` let ``TXS_a = 7 C + (G - 1) |S|`` in Q.23, with ``C``
and ``S`` of the ensemble's pitch as in the numeric contract and ``G`` its number of
grid columns (128 or 256; 16 or 32 with ``NUM_DEPTHS - 1`` in place of 7 in the
reduced build) and ``TX_ROWS = ceil(max_a TXS_a / 2^23)``. The descriptor is
accepted when ``TX_ROWS + 16 <= 512`` and
``K <= (496 - TX_ROWS) * FNUM * 32`` (codes as integers). This bounds every band's
span, from its lowest needed row to the end of the 4-row group holding its highest,
to 512 rows (``8 K / F`` rows for the receive spread, ``(NUM_DEPTHS - 1) / 2`` for
the rows, and 12 more). Of those 12 rows, rounding takes 2, the reach of the six
taps 5 and the alignment to a 4-row group 3, so 2 rows are spare. At ``K`` = 4,
``FNUM`` = 1 and 20 degrees a band spans at most 223 rows.

Completion record
-----------------

One 64-byte record per descriptor, written to ``CPL_BASE + CPL_HEAD * 64`` in
descriptor order.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - ensemble number, counted from 0 after core reset
   * - 1
     - [15:0]
     - descriptor ring index
   * - 1
     - [23:16]
     - epoch (low 8 bits)
   * - 1
     - [29:24]
     - ``NUM_ANGLES``
   * - 2
     - [15:0]
     - sequence number of angle 0
   * - 2
     - [19:16]
     - status
   * - 3
     - [31:0]
     - dropped-angle mask, bit ``a`` for angle ``a``
   * - 4
     - [31:0]
     - output pixels saturated
   * - 5
     - [31:0]
     - core cycles from the ensemble's start to the forming of its record
   * - 6
     - [31:0]
     - ``USER`` of the descriptor

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - ``OK``
     - 0
     - image written, no angle dropped
   * - ``DROPPED``
     - 1
     - image written from the angles not dropped
   * - ``ALL_DROPPED``
     - 2
     - every angle dropped, no image written
   * - ``RF_READ_ERR``
     - 3
     - aborted by an RF read error response
   * - ``IMG_WRITE_ERR``
     - 4
     - aborted by an image write error response; part of the image may be written
   * - ``CAP_WRITE_ERR``
     - 5
     - an acquisition had a write error; aborted before any band
   * - ``INVALID``
     - 6
     - descriptor rejected
   * - ``EPOCH_END``
     - 7
     - its epoch ended before all its acquisitions arrived

Word 5 counts the cycles from the first in which ``STATUS.BUSY`` counts the ensemble,
the one after it starts, up to and including the cycle in which its record is formed,
so it includes any wait behind the ensemble ahead. The record is formed three cycles
before its ``AWVALID`` rises, or earlier when the image write address channel is busy.

A record is written after the last image write response of its ensemble, or, for an
ensemble that writes no image, once its processing has ended. An ensemble starts
only when a completion entry is free, so an unread record is never overwritten. The
ring holds at most ``CPL_SIZE - 1`` unread records: counting the records reserved by
running ensembles, an ensemble starts only while
``(CPL_HEAD + reserved - CPL_TAIL) mod CPL_SIZE < CPL_SIZE - 1``. ``CPL_SIZE`` must
therefore be at least 2, and the same rule applies to the descriptor ring, which is
empty when ``DESC_HEAD`` equals ``DESC_TAIL``. A ring index at or above its ring
size counts as an empty descriptor ring or a full completion ring.

Counted from the handshake of a record's write response, the record is seen in
``CPL_HEAD`` by a read set up two cycles later, and in ``CNT_ENSEMBLES``,
``CNT_ABORTED`` and, when the descriptor asks, ``IRQ_STATUS.RECORD`` by a read set up
three cycles later.

Registers
---------

The register file is a 4 KiB APB4 region. Every access completes with ``o_pready``
in the cycle after the setup phase (one wait state is never inserted). An access to
an address not listed returns ``o_pslverr`` and reads 0; a write to a read-only
register is ignored without error. Reserved bits read 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0xCBF0_0311
     - [31:16] block, [15:8] coefficient map, [7:0] release
   * - 0x004
     - ``PARAM``
     - RO
     - build
     - [7:0] ``NUM_CHANNELS``, [15:8] ``NUM_DEPTHS``, [23:16] slots, [30:24] angles,
       [31] half-pitch grids supported
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE`` descriptor engine (when cleared, no further descriptor is read,
       and the ensembles of descriptors already read run on to their records);
       [1] ``ARM`` (write 1, reads 0);
       [2] ``DISARM`` (write 1, reads 0); [3] ``RESUME`` (write 1, clears a halt)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] ``ARMED``; [1] ``ARMING`` (an arming waits for a coefficient set or is
       not yet in effect); [2] ``HALTED``; [5:3] ``HALT_CAUSE`` (1 bad count,
       2 descriptor read error); [6] ``BUSY`` (an ensemble is running); [15:8] epoch
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``RECORD``; [1] ``HALT``; [2] ``DROP``; [3] ``DISCARD``; [4] ``ERROR``
       (an ensemble ended with status 3 to 7)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enables of the bits of ``IRQ_STATUS``
   * - 0x018
     - ``ACQ_LENGTH``
     - RW
     - 2560
     - [12:0] samples per acquisition, 1 to 4,096 (0 reads back as written and is
       taken as 4,096)
   * - 0x020, 0x024
     - ``ACQ_BASE``
     - RW
     - 0
     - acquisition ring base, low word [31:20] and high word [7:0]
   * - 0x028, 0x02C
     - ``DESC_BASE``
     - RW
     - 0
     - descriptor ring base, [31:12] and [7:0]
   * - 0x030
     - ``DESC_SIZE``
     - RW
     - 0
     - [15:0] entries
   * - 0x034
     - ``DESC_HEAD``
     - RO
     - 0
     - [15:0] next descriptor the engine will read
   * - 0x038
     - ``DESC_TAIL``
     - RW
     - 0
     - [15:0] one past the last descriptor written by software
   * - 0x040, 0x044
     - ``CPL_BASE``
     - RW
     - 0
     - completion ring base, [31:12] and [7:0]
   * - 0x048
     - ``CPL_SIZE``
     - RW
     - 0
     - [15:0] entries
   * - 0x04C
     - ``CPL_HEAD``
     - RO
     - 0
     - [15:0] next record the block will write
   * - 0x050
     - ``CPL_TAIL``
     - RW
     - 0
     - [15:0] next record software will read
   * - 0x058
     - ``ACQ_FREE``
     - RO
     - 0x0000_4040
     - [6:0] ``FREE``, slots of the acquisition ring free now; [14:8] ``FREE_MIN``,
       lowest ``FREE`` since the last read of ``ACQ_FREE`` or the core reset
   * - 0x060
     - ``CNT_CAPTURED``
     - RO
     - 0
     - acquisitions written to the ring
   * - 0x064
     - ``CNT_DROP_RING``
     - RO
     - 0
     - acquisitions dropped for want of a slot
   * - 0x068
     - ``CNT_DROP_FIFO``
     - RO
     - 0
     - acquisitions dropped in capture (FIFO overflow or frame-domain reset)
   * - 0x06C
     - ``CNT_WRITE_ERR``
     - RO
     - 0
     - acquisitions with a write error
   * - 0x070
     - ``CNT_DISCARDED``
     - RO
     - 0
     - acquisitions freed at an epoch end with no ensemble
   * - 0x074
     - ``CNT_IGNORED_FRAMES``
     - RO
     - 0
     - valid frames outside any acquisition (a frame-domain reset can lose the last
       few, see Resets)
   * - 0x078
     - ``CNT_CAPTURE_SAT``
     - RO
     - 0
     - samples saturated by capture (a frame-domain reset can lose the last few, see
       Resets)
   * - 0x07C
     - ``CNT_OUT_SAT``
     - RO
     - 0
     - output pixels saturated
   * - 0x080
     - ``CNT_ENSEMBLES``
     - RO
     - 0
     - records written
   * - 0x084
     - ``CNT_ABORTED``
     - RO
     - 0
     - records with status 3 to 7
   * - 0x090
     - ``PERF_CYCLES``
     - RO
     - 0
     - core cycles while ``CTRL.ENABLE``
   * - 0x094
     - ``PERF_BUSY``
     - RO
     - 0
     - cycles in which a band was in the array
   * - 0x098
     - ``PERF_STARVED``
     - RO
     - 0
     - idle cycles waiting for an acquisition still arriving
   * - 0x09C
     - ``PERF_ANGLES``
     - RO
     - 0
     - angles beamformed
   * - 0x0A0
     - ``PERF_STALL_ROWS``
     - RO
     - 0
     - idle cycles waiting for RF rows
   * - 0x0A4
     - ``PERF_STALL_OUT``
     - RO
     - 0
     - idle cycles waiting for an output band buffer
   * - 0x0A8
     - ``PERF_STALL_DELAY``
     - RO
     - 0
     - idle cycles waiting for a delay table
   * - 0x0AC
     - ``PERF_IDLE``
     - RO
     - 0
     - idle cycles with nothing to do
   * - 0x100 + 4c
     - ``OFFSET[c]``
     - RW
     - 0
     - [13:0] offset of channel ``c``, two's complement
   * - 0x300 + 4w
     - ``MASK[w]``
     - RW
     - 0
     - bit ``b`` masks channel ``32w + b`` (w = 0 to 3)
   * - 0x310, 0x314, 0x318
     - ``EQ_COEF0..2``
     - RW
     - 1024, 0, 0
     - [11:0] equalizer ``c0``, ``c1``, ``c2``, signed Q1.10
   * - 0x400 + 32p + 4j
     - ``INTERP_COEF[p][j]``
     - RW
     - 0
     - [11:0] ``H[p][j]``, tap ``j`` = 0 to 5 (row ``n - 2 + j``) of phase ``p`` = 0
       to 32, signed Q1.10
   * - 0x418 + 32p, 0x41C + 32p
     - reserved
     - RO
     - 0
     - words ``j`` = 6 and 7 of set ``p``, which hold no tap

Counters are 32 bits and wrap. A read returns the value before any increment in the
same cycle. ``CNT_DROP_RING``, ``CNT_DROP_FIFO``, ``CNT_DISCARDED``,
``CNT_IGNORED_FRAMES``, ``CNT_CAPTURE_SAT`` and ``CNT_OUT_SAT`` take an event one
cycle later than the other counters, because their increments are registered
before the add, so a read set up in the cycle after the event still returns the count
before it. ``IRQ_STATUS.DROP`` and ``IRQ_STATUS.DISCARD`` can
therefore lead their counters by one cycle.

Each counter is kept as two 16-bit halves with the carry between them registered,
but a read never sees the halves apart, so these rules hold in every cycle around a
carry. For example, if ``CNT_CAPTURED`` holds 0x0000_FFFF and takes an acquisition in
cycle ``w``, a read with its setup phase in cycle ``w`` returns 0x0000_FFFF and one
set up in cycle ``w + 1`` or later returns 0x0001_0000.

``ACQ_FREE`` follows the ring two cycles late. Let ``N(t)`` be the number of free
slots at the start of core cycle ``t``, so that a slot taken or freed in cycle ``t``
counts first in ``N(t + 1)``. A read with its setup phase in cycle ``s`` (and so its
access phase in ``s + 1``) returns ``FREE`` = ``N(s)``, and a take or free in cycle
``e`` is therefore first seen by a read whose access phase is in cycle ``e + 2``. The
same read returns as ``FREE_MIN`` the lowest ``N(u)`` for ``r <= u <= s``, where
``r`` is the access phase of the last earlier read of ``ACQ_FREE``, or the first
cycle after the core reset if there was none. Every read of ``ACQ_FREE`` completes
without ``PSLVERR`` and restarts the minimum in this way, and writes to it do not.
For example, a read set up right after the access phase of another returns
``FREE_MIN`` = ``FREE``, unless a slot was freed in that access phase, in which case
it returns the count before the free.

``ACQ_LENGTH``, ``OFFSET``, ``MASK``, ``EQ_COEF`` and ``INTERP_COEF`` are
shadowed: a write changes only the register and takes effect at the next
``CTRL.ARM``. The ring bases and sizes must be written only while ``CTRL.ENABLE`` is
0 and capture is disarmed. In the reduced build ``OFFSET`` has 16 entries and
``MASK`` one word, whose bits [31:16] are reserved, and the other ``OFFSET`` and
``MASK`` offsets are not listed there, so an access to them returns ``PSLVERR``.

The reserved coefficient words read 0, ignore writes and give no ``PSLVERR``, so a
table written for another coefficient map loads without any error and gives wrong
images. ``ID`` [31:16] is 0xCBF0 and names the block. ``ID`` [15:8] is the
coefficient map (3 for six taps and 64 phases), and software must check it before it
writes ``INTERP_COEF``. ``ID`` [7:0] is the release in two BCD digits (0x11 for
release 1.1, which adds the half-pitch grid).

Cycle accounting
~~~~~~~~~~~~~~~~

Every cycle counted by ``PERF_CYCLES`` is also counted by exactly one of six
counters. It is busy (``PERF_BUSY``) when a band is in the array. Otherwise it goes
to the first idle cause in the table below that holds. The order runs from the
array's output back to capture, because a wait nearer the array holds the next band
whatever arrives behind it. For example, a band whose rows have not landed and for
which no output buffer is free counts under ``PERF_STALL_OUT``.

.. list-table::
   :header-rows: 1

   * - Priority
     - Counter
     - The array is empty and
   * - 1
     - ``PERF_STALL_OUT``
     - the next band produces output and no output band buffer is free
   * - 2
     - ``PERF_STALL_DELAY``
     - the next band's delay table is not complete, or the next band is still being
       set up, which covers the walk of its ensemble, its row range and its
       hand-over to the delay generator
   * - 3
     - ``PERF_STALL_ROWS``
     - the next band's RF rows have not all landed
   * - 4
     - ``PERF_STARVED``
     - no band is pending, and the next ensemble waits for one of its acquisitions
       to complete, or the next descriptor waits for its acquisitions to start
   * - 5
     - ``PERF_IDLE``
     - none of the above, for example with no descriptor queued, while the
       acquisitions of the next ensemble are looked up and all are complete, or
       while the last bands drain to the image port

For an aborted ensemble ``PERF_BUSY`` counts every band that runs through the array,
including the prepared bands issued after the abort, and ``PERF_ANGLES`` counts the
angles whose last band was issued before the abort. ``PERF_ANGLES`` does not follow
``CTRL.ENABLE``, so an angle completed after ``ENABLE`` is cleared is counted there but
not in ``PERF_BUSY``.

A halt adds no cause of its own. While the engine is halted and the array is empty,
a cycle counts under ``PERF_STARVED`` as long as the next ensemble waits for an
acquisition or the next descriptor for its starts, and under ``PERF_IDLE`` once the
next ensemble's acquisitions are all complete and only the halt keeps it from
starting.

The causes are taken where the scheduler chooses a band for issue and delayed by the
three cycles from that choice to the array. ``PERF_CYCLES`` and the six counters follow ``CTRL.ENABLE`` one cycle
late and together, so a read set up two or more cycles after the access phase of the
write that clears ``CTRL.ENABLE`` returns final counts. ``PERF_BUSY``,
``PERF_STARVED``, ``PERF_STALL_ROWS``, ``PERF_STALL_DELAY``, ``PERF_STALL_OUT`` and
``PERF_IDLE`` then add up to ``PERF_CYCLES`` modulo 2^32. While the block is enabled
the seven reads are taken in different cycles and the sum is only approximate.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a write of 1 to an ``IRQ_STATUS`` bit in the cycle the block sets it
     - the bit stays set
   * - ``CTRL.ARM`` while ``STATUS.ARMING``
     - ignored
   * - ``CTRL.ARM`` or ``CTRL.DISARM`` near the end of an arming
     - judged by the arming's state in the cycle after the write's access phase,
       while a read of ``STATUS`` shows the state of its own setup cycle
   * - ``CTRL.ARM`` and ``CTRL.DISARM`` in one write
     - ``DISARM`` is ignored, the write arms
   * - ``DESC_TAIL`` written while the engine reads the descriptor at the old tail
     - the engine reads a descriptor only below the tail it has sampled, so the
       order is free and no partial descriptor is used
   * - an image burst and a completion record on the image write channel
     - arbitrated per burst, order free; a record never precedes the last image
       write response of its own ensemble
   * - capture writes and RF reads on the RF port
     - independent; a slot is read only after all its write responses returned
   * - a read response or write response with nothing outstanding
     - dropped (an assertion fires in simulation)

Numeric contract
----------------

Every width, rounding and saturation point of the datapath is fixed here, so a
reference model can be bit-exact. Shifts ``>>>`` are arithmetic (floor), ``>>`` on
non-negative values. Delays are in samples; one sample is one row.

Lateral distances are counted in half element pitches at either pitch, so one
set of tables serves both grids. Per ensemble, from the descriptor codes (``k`` =
``K``, ``F`` = ``FNUM``):

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Format
   * - ``FK``
     - ``4 * F * k``
     - unsigned Q10.16
   * - ``THR[D]``, D = 1..64
     - ``min(ceil(D * FK / 2^17), 4096)``
     - integer row
   * - ``DSQ[D]``, D = 0..64
     - ``((D * k)^2 + 2^9) >> 10``
     - unsigned Q.16
   * - ``RECIP[V]``, V = 0..64
     - ``floor(2^21 / (V + 1))`` for even ``V``, ``ceil(2^21 / (V + 1))`` for odd
       ``V``, a constant table
     - unsigned Q.16

Per angle, from the sine and cosine codes. ``S`` is the transmit step from one grid
column to the next, so at half pitch it is half the step between elements and is
rounded as such:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
     - Format
   * - ``C``
     - the cosine code, read as ``cos / 2``
     - Q.23
   * - ``S``
     - ``(k * sin + 2^10) >>> 11`` at full pitch, ``(k * sin + 2^11) >>> 12`` at
       half pitch
     - signed Q.23
   * - ``c_ref``
     - 0 when the sine code is non-negative, else 127
     - element
   * - ``j_ref``
     - ``c_ref`` at full pitch, ``2 c_ref`` at half pitch
     - grid column

Per pixel (grid column ``j``, absolute row ``r``) and element ``e``, the offset in
half pitches is ``D = 2 e - 2 j`` at full pitch and ``D = 2 e - j`` at half pitch.
The pixel's elements are those with ``D`` in -64 to 62 at full pitch (``e - j`` in
-32 to 31) and for even columns at half pitch, and with ``D`` in -63 to 63 for odd
columns at half pitch (``D`` is odd exactly when ``j`` is).

.. list-table::
   :header-rows: 1

   * - Step
     - Definition
     - Format
   * - transmit
     - ``tx = r * C + (j - j_ref) * S``, exact
     - signed 36 bits, Q.23
   * - transmit, rounded
     - ``tx8 = (tx + 2^14) >>> 15``
     - Q.8
   * - receive operand
     - ``X = (r^2 << 14) + DSQ[|D|]``
     - unsigned Q.16, 40 bits
   * - receive
     - ``rx8 = (isqrt(4 X) + 1) >> 1``, the square root rounded half up
     - unsigned Q12.8, 20 bits
   * - total
     - ``t64 = (tx8 - T0 + 2 + rx8) >>> 2``
     - signed Q.6, 21 bits
   * - address and phase
     - ``n = t64 >>> 6``, ``phase = t64 & 63``
     - signed row, 6 bits
   * - coefficients
     - ``h[phase][j] = H[phase][j]`` for ``phase`` up to 32, else
       ``H[64 - phase][5 - j]``
     - signed Q1.10
   * - aperture count
     - ``W`` = number of ``D`` in 1..64 with ``THR[D] <= r``
     - 0 to 64
   * - half-width
     - ``V = 2 floor(W / 2)`` at full pitch, ``V = max(W, 1)`` at half pitch
     - half pitches
   * - window index
     - ``idx = ((D + V + 1) * RECIP[V]) >> 16``, except ``idx = 32`` at half pitch
       when ``V`` = 1
     - 0 to 63
   * - weight
     - ``w = window[idx]`` when ``|D| <= V``, else 0
     - unsigned 10 bits
   * - taps
     - ``s_j`` = sample of row ``n - 2 + j`` (j = 0..5), or 0 when that row is
       outside ``[0, L)``
     - signed 14 bits
   * - products
     - ``q_j = (s_j * h[phase][j] + 2^5) >>> 6``
     - signed 20 bits, Q.4
   * - interpolated sample
     - ``y = (q_0 + q_1 + ... + q_5 + 2^3) >>> 4``
     - signed 19 bits
   * - contribution
     - ``a = (y * w + 2^8) >>> 9``
     - signed 19 bits
   * - column sum
     - ``A = sum of a`` over the elements of the pixel
     - signed 25 bits
   * - compound sum
     - ``P = sum of A`` over the angles not dropped
     - signed 32 bits
   * - output
     - ``sat16((P + R) >>> OUT_SHIFT)``, ``R = 2^(OUT_SHIFT - 1)`` or 0 when the
       shift is 0; each saturated pixel counted
     - signed 16 bits

The filter has 64 phases of 6 taps, and only phases 0 to 32 are stored. Phase
``p`` above 32 is phase ``64 - p`` mirrored in time: the same taps in reverse order.
A fractional-delay filter designed for a symmetric pulse has that symmetry, so
nothing is lost. The taps of phase 0 (``j`` = 2 is row ``n``) and of phase 32 are
used as written.

In the reduced build the aperture is ``NUM_CHANNELS / 2`` = 8 elements: ``D`` runs
from -8 to 6 at full pitch and for even half-pitch columns, and from -7 to 7 for odd
ones, ``THR``, ``DSQ`` and the
aperture count use ``D`` = 1 to 8, ``c_ref`` is 15 for a negative sine, and every
other step is unchanged (the window still has 64 entries and ``RECIP`` is the same
table).

At full pitch these definitions give exactly the images of release 1.0, whose
contract counted offsets in whole pitches: ``D`` and ``V`` are even there, and
``THR[2m]``, ``DSQ[2m]`` and ``RECIP[2m]`` are that release's entries for ``m``. At
half pitch the odd entries of ``RECIP`` are rounded up because ``(D + V + 1) / (V + 1)``
is then often a whole number of 32nds, which a truncated reciprocal would put one
index low. With ``V`` = 1 the two elements either side of the column take the
window's centre, as the single element of a row-0 column does at full pitch.

``L`` is the length recorded with the angle's acquisition. The checks on the
descriptor keep every intermediate inside its format: ``tx`` stays below 3,064
samples, ``|T0|`` below 4,096, and the column and compound sums cannot overflow
(64 contributions of at most 2^18, 32 angles). Row 0 has ``W`` = 0, so only the
element under a full-pitch column contributes (a one-element aperture), and the
two elements either side of a half-pitch column between elements. A delay before time
zero or past the acquisition reads zero taps and contributes nothing: that is a
delay with ``n + 3 < 0`` or ``n - 2 >= L``. Nearer the edges, the taps inside the
acquisition still count. Masked
channels read zero from capture on.

Settled cases
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - epoch numbering
     - ``STATUS`` shows epoch 0 after core reset, the first arming makes epoch 1, and
       a record carries the epoch of its ensemble's acquisitions
   * - ``CTRL.DISARM`` or re-arming in mid-acquisition
     - the acquisition ends at the last frame received and is kept
   * - ``CTRL.DISARM`` while arming
     - is held until the arming completes, then disarms capture and ends the
       epoch. ``STATUS.ARMING`` stays set until the frame domain has disarmed
       again, so an ``ARM`` or ``DISARM`` in between is ignored. With no start
       while ``STATUS.ARMING`` is set, the epoch is empty (``T`` = 0)
   * - frame-domain reset while an arming waits for a coefficient set
     - depends on the core cycle in which the wait ends (the epoch number in
       ``STATUS`` advances). A wait that ends by the first core clock edge after the
       frame clock edge at which the frame domain takes the reset (the edge after the
       one that samples ``i_frame_rst_n`` low, see Resets) sends the arming, and the
       reset ends
       the new epoch as it ends any other (``STATUS`` shows the new epoch disarmed).
       A wait that ends later, up to the cycle in which the core side has taken the
       last row from before the reset, goes ahead, and capture arms once the frame
       domain is out of reset and linked again. A wait that ends later still is
       canceled: ``STATUS.ARMING`` clears and the epoch number stays. A synchronizer
       that resolves late can move the first of these edges one core cycle later.
       An ``ARM`` written after the core side has taken that last row is not
       affected by the reset, even while the frame domain is still in it: the
       arming waits as usual and capture arms once the frame domain is linked again
   * - saturation count of an aborted ensemble
     - pixels of bands dropped after the abort may or may not be counted, in the
       record and in ``CNT_OUT_SAT``
   * - valid frames while disarmed or arming, starts included
     - counted in ``CNT_IGNORED_FRAMES``
   * - ``ACQ_LENGTH`` of 0 or above 4,096
     - taken as 4,096
   * - several causes in one ensemble
     - the record status is the first that applies in the order ``INVALID``,
       ``EPOCH_END``, ``CAP_WRITE_ERR``, ``ALL_DROPPED``, ``RF_READ_ERR``,
       ``IMG_WRITE_ERR``, ``DROPPED``, ``OK``
   * - dropped-angle mask
     - a bit is set for each lost acquisition numbered below ``T``; an angle with a
       write error is not marked dropped
   * - ensemble numbers
     - every descriptor with a valid count takes one, invalid ones included. A
       descriptor that halts the engine takes none, takes no sequence numbers and
       writes no record, so the next descriptor takes its numbers, after a bad count
       as after a descriptor read error
   * - record write error
     - the engine halts with ``HALT_CAUSE`` = 2. The failed record is not written
       again and takes no entry: ``CPL_HEAD`` stays, so the next record goes into
       the same entry, and ``CNT_ENSEMBLES`` is not counted for it. Ensembles that
       started before the halt run on and write their records. No ensemble starts
       from the second core cycle after the failing response's handshake on the
       image port, one cycle before ``STATUS.HALTED`` is set. The descriptor waiting to
       start and every later one wait for ``CTRL.RESUME``, even when all their
       acquisitions have arrived and even when the failed record handed its entry
       back. A core reset ends this hold, and from the first cycle after the reset
       nothing holds an ensemble back until the next failing record response or halt
   * - ``CNT_DISCARDED``
     - counts only acquisitions that hold a slot; ``IRQ_STATUS.DISCARD`` is set when
       at least one is counted
   * - ``CNT_CAPTURED``
     - acquisitions written to the ring without error
   * - ``CNT_CAPTURE_SAT``
     - counts the saturated samples of every acquisition, including one dropped for
       want of a slot or in capture
   * - an acquisition dropped for want of a slot and also overflowing the FIFO
     - counted once, in ``CNT_DROP_RING``; every dropped acquisition is counted in
       exactly one drop counter
   * - a write error and a FIFO drop in one acquisition
     - the slot is marked write error, and both ``CNT_WRITE_ERR`` and
       ``CNT_DROP_FIFO`` count it
   * - record words 7 to 15
     - written as 0
   * - a second halt while halted
     - ``HALT_CAUSE`` shows the latest cause
   * - ``CNT_OUT_SAT``
     - counted as pixels leave the array, including those of an ensemble whose
       record write fails
   * - ``STATUS.BUSY``
     - set while any ensemble is between its ticket and its record
   * - ``DESC_TAIL`` at an epoch end
     - sampled when the frame domain's epoch-end report reaches the engine, a few
       cycles after the register write that ends the epoch. Software queues the
       descriptors of the ending epoch before that write, and those of the next one
       only once ``STATUS`` shows the arming complete

Errors and aborts
-----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - RF read error response
     - the ensemble whose read it was is aborted (``RF_READ_ERR``)
   * - image write error response
     - the ensemble whose burst it was is aborted (``IMG_WRITE_ERR``)
   * - capture write error response
     - the slot is marked; its ensemble is aborted when it is due to start
       (``CAP_WRITE_ERR``)
   * - descriptor read error response
     - engine halts, ``IRQ_STATUS.HALT``, ``STATUS.HALT_CAUSE`` = 2; capture runs on
   * - record write error response
     - engine halts as above
   * - invalid descriptor
     - see Descriptor

An aborted ensemble issues no further reads and prepares no further bands. Bands it
had prepared before the abort are still issued and run through the array, and a
half-pitch band counts as one band of two halves, so the second half of a band whose
first half was issued still runs through the array. Its outstanding read and write responses are awaited
and discarded, its bands in flight produce no image writes, its slots are freed and its record carries the cause. Other ensembles,
including the one being prefetched or drained beside it, are untouched. Records stay
in ensemble order, so an aborted ensemble that was prefetched behind an older one
ends after that one. When every response arrives within 1 µs, the aborted
ensemble's record is written, and the next ensemble (if its acquisitions are ready)
issues its first band, within 4,096 core cycles of the later of the error response
and the end of the ensemble ahead of it. A band is issued three cycles before it
reaches the array. At the ports the bound shows in the first image write of a next
ensemble of one angle at full pitch, whose first band is an output band. That write's
``AWVALID`` rises 117 core cycles after the band is issued (43 in the reduced build)
while no earlier burst or record waits on the image write address channel, so within
4,213 cycles of the same reference (4,139 in the reduced build). A halted engine
starts nothing new until ``CTRL.RESUME``, and the descriptor that caused the halt is
skipped (``DESC_HEAD`` moves past it).

Resets
------

A core reset alone clears every core register, ring pointer and counter, loses the
ring contents and any ensemble in progress (no record is written for it), and
disarms capture. The interconnect and the memory must be reset with it. The frame
domain sees the core reset through its synchronizer, discards rows until the next
arming, and holds its FIFO side in reset until both sides are out of reset.

A frame-domain reset alone aborts the acquisition in progress (its slot is marked
dropped once its writes have completed) and disarms capture, because starts that
arrive during the reset cannot be counted. An acquisition whose last rows are still in
the frame pipeline when the reset is taken is either kept whole or dropped and counted.
Which of the two is free, but such an acquisition is never kept short. The epoch ends
with the starts seen before the reset, so an ensemble that still needed acquisitions
ends with ``EPOCH_END``. Software re-arms capture with the transmit sequence at
angle 0. The capture settings are sent again with the arming.

The frame domain gathers its counts of ignored frames and saturated samples and sends
them to the core in one handshake every six frame cycles, so a frame-domain reset loses
what has been gathered and what is still crossing. After the reset each of these
counters lies between its exact value and the exact value less the contribution of the
frames sampled in the last ``N`` frame cycles before the one that samples the reset.
Nothing is counted twice.

.. list-table::
   :header-rows: 1

   * - Counter
     - What can be lost
     - ``N``
   * - ``CNT_IGNORED_FRAMES``
     - the ignored frames among them
     - 7
   * - ``CNT_CAPTURE_SAT``
     - the saturated samples of their rows
     - 24 (reduced build 21)

The saturation window is longer because a row reaches the count 17 frame cycles after
its frame (14 in the reduced build). The bounds hold when the core side took the last
row from before the previous frame-domain reset at least seven frame cycles before
this one is sampled. Until then the counts wait in the frame domain for the two sides
to link again, so a reset that comes sooner can also lose every count since the
previous reset ended.

The FIFO's pointers and their synchronizers on both sides are held at zero until
both domains are out of reset and a handshake across the FIFO completes, so a
pointer seen across the crossing never jumps. No port accepts a transfer while the
logic behind it is in reset: the APB port drives ``o_pready`` low and the AXI ports
drive every ``VALID`` and ``READY`` low while ``i_rst_n`` is low, and frames are
refused around a frame-domain reset as given below.

The frame domain takes ``i_frame_rst_n`` through one register stage, so its logic
enters and leaves reset one frame cycle after the pin. Frames are refused, and not
counted, from the first frame clock edge that samples ``i_frame_rst_n`` low up to and
including the first edge that samples it high again. For example, a reset held low for
four frame clock edges refuses the frames of five edges. Rows of earlier frames,
counts and commands still move between the domains at the edge that samples the pin
low, and stop at the next one, where the frame domain takes the reset.

Performance
-----------

The array forms 16 pixels per core cycle, so one angle of a 2,560-row image takes
20,480 busy cycles. In the reduced build it forms 4 pixels per core cycle, and the
same angle takes 10,240 busy cycles. Every angle beamformed wholly while ``CTRL.ENABLE``
is set adds exactly its pixels divided by that rate to ``PERF_BUSY``, which is 8 ``R``
cycles for an image of ``R`` rows (4 ``R`` in the reduced build), and no other cycle
is counted there. In the full build bands are issued back to back across tile, angle
and ensemble boundaries whenever the rows they need have landed. The reduced build's
band (8 cycles) is shorter than the build of its delay table, so its bands are not
issued back to back, and a 2,560-row angle there takes about 24,400 cycles against its
10,240 busy (``make test``, ``top_stream`` at the reduced size). An angle change
stalls only when the dependent ranges of the last band of one segment and the first
band of the next add up to more than about 496 rows (above ``K`` = 4 at 20 degrees),
for the excess rows plus the read latency. Alternating large and small angles in the
descriptor shortens such stalls.

A half-pitch grid keeps the array's 16 pixels per cycle, so its angle of ``R`` rows
takes 16 ``R`` busy cycles (8 ``R`` in the reduced build), 40,960 for 2,560 rows.
With 2,560-sample acquisitions at 20 kHz PRF (one every 24,000 core cycles) the block
therefore keeps pace with half-pitch grids of up to 1,280 rows. A deeper half-pitch
grid at that rate falls behind, and the ring then drops whole acquisitions as in any
overload. A 2,560-row half-pitch grid keeps pace with one 2,560-sample acquisition
every 44,940 cycles. Full- and half-pitch ensembles can follow each other in any
order with no more stall at the boundary than between two full-pitch ensembles.

While acquisitions arrive no faster than the block beamforms them, the backlog stays
level. Counted at each record's data beat, the acquisitions started but not yet taken
by a record then exceed their count at the first record by at most one, which covers
a record falling just before or just after a start. A backlog that keeps growing means
that the block falls behind, and the ring will then overflow.
