===========================
Baelo-AE interface
===========================

Baelo-AE takes one calorimeter trigger frame every 8 cycles from the deserializer, compresses it
through a 3x3 stride-2 convolution, ReLU and a dense layer into signed 8-bit latents, and sends
the latents to the link serializer as a framed, CRC-protected word stream. The first output word
of a frame leaves exactly 40 cycles after the frame's last input word. This document specifies
everything that is visible at the ports and in the registers, with enough detail to predict every
output bit in every cycle.

Control and configuration state is triplicated and voted, so any single upset there is masked and
repaired. The datapath (lane words, channel sums, activations, accumulators, latents and the
frame payload) is not triplicated. An upset in the datapath can corrupt the one frame that is
passing through the flop at that moment, and no other frame.

Builds
======

One source serves two builds. The build is selected by the ``BAE_SMALL`` define in the file
list (``rtl/bae_large.f`` or ``rtl/bae_small.f``).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large build
     - Small build
   * - Channel map (``MAP_W`` x ``MAP_H``)
     - 8 x 6
     - 4 x 4
   * - Channels, input lanes
     - 48, 3
     - 16, 1
   * - Conv filters, conv positions, conv outputs
     - 8, 4 x 3, 96
     - 4, 2 x 2, 16
   * - Conv outputs per cycle (``P``)
     - 12
     - 2
   * - Latents
     - 16
     - 8
   * - Items per weight bank
     - 1658
     - 182
   * - Output word width (``LINK_W``)
     - 20
     - 12

Conventions
===========

Everything runs on ``clk_i``. Cycle *n* is the clock period that begins with rising edge *n*.
An input "at the port in cycle *n*" is driven after edge *n* and sampled by the block at edge
*n* + 1. An output "in cycle *n*" changes just after edge *n* and holds for the whole cycle.

Bit strings are written most significant bit first. Numbers prefixed with ``0x`` are hexadecimal.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, 64 MHz.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. Released synchronously inside the block.
   * - ``lane_word_i``
     - in
     - LANES x 32
     - One raw 32-bit word per lane per cycle from the deserializer. Bit 31 is received first.
   * - ``fcmd_i``
     - in
     - 1
     - Fast-command line, one bit per cycle, synchronous to ``clk_i``.
   * - ``scl_i``
     - in
     - 1
     - I2C clock, asynchronous. The block never drives SCL.
   * - ``sda_i``
     - in
     - 1
     - I2C data as seen on the bus, asynchronous.
   * - ``sda_oe_o``
     - out
     - 1
     - I2C data pull-down. 1 pulls SDA low and 0 releases it.
   * - ``i2c_address_i``
     - in
     - 7
     - I2C target address from strap pins. Must be static.
   * - ``link_word_o``
     - out
     - ``LINK_W``
     - Output word to the link serializer, one per cycle.
   * - ``link_sof_o``
     - out
     - 1
     - 1 on the first word of a frame.
   * - ``link_valid_o``
     - out
     - 1
     - 1 on the eight words of a frame, 0 on idle words.

Reset
=====

``rst_ni`` clears the whole block: configuration, both weight banks (every item 0, bank 0 active,
no swap pending), all counters and sticky flags, lane alignment and the sequencer. Assertion is
immediate, and the state of the block is defined only after ``rst_ni`` has been asserted once.
If ``rst_ni`` is high in cycle *R* for the first time after an assertion, the internal resets release so
that the first lane word accepted is the one at the port in cycle *R* + 2, and the first
fast-command bit sampled is the one at the port in cycle *R* + 2. The I2C target ignores the bus
until the cycle *R* + 2, and a transfer begins only with a START seen after that.

While in reset, ``link_word_o`` is the idle word, ``link_sof_o`` and ``link_valid_o`` are 0,
and ``sda_oe_o`` is 0. No port accepts a transfer while its logic is in reset.

The fast RESET command resets only the frame path. It is described with the other fast commands.

Input lanes
===========

Lane word format
----------------

Each lane carries 16 channels. Lane *l* delivers a continuous bit stream, cut into raw 32-bit
words that are not aligned to the frame words. Once aligned, a frame is eight 32-bit words,
*w* = 0 to 7:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:28
     - Header: ``1010`` on word 0, ``0101`` on words 1 to 7
   * - 27:24
     - Reserved, ignored by the block
   * - 23:12
     - Channel 16 *l* + 2 *w* + 1, 12-bit unsigned
   * - 11:0
     - Channel 16 *l* + 2 *w*, 12-bit unsigned

The two header patterns differ in all four bits, so a single bit error never turns one into the
other. Channel *c* sits at column *x* = *c* mod ``MAP_W`` and row *y* = *c* div ``MAP_W`` of the
channel map.

Alignment
---------

The lane registers each raw word (the input register) and keeps the previous one. With a bit
offset *o* from 0 to 31, the aligned word is bits 31 + *o* down to *o* of the 64-bit value
{previous raw word, current raw word}. The aligned word is registered, so a raw word at the port
in cycle *T* is in the input register in cycle *T* + 1 and contributes to the aligned word in cycle
*T* + 2. The aligned word always ends in the newest raw word, which keeps the latency the same at
every offset. The offset is 0 after reset, and the first header checked is that of the first aligned
word built from an accepted raw word (cycle *R* + 4 after ``rst_ni``, *c* + 22 after a fast RESET).

A lane is in one of two states.

HUNT
   The lane checks the header of every aligned word and counts a run of acceptable headers at the
   current offset. A header is acceptable if it is ``1010`` and none of the previous headers of
   the run (at most seven) is ``1010``, or if it is ``0101`` and the run does not already end in
   seven ``0101`` headers. In other words, every eight consecutive headers must hold exactly one
   frame start. An acceptable header extends the run. Any other header slips the lane: the offset
   becomes (*o* + 1) mod 32, the run restarts from zero, and the next aligned word, which was
   still built at the old offset, is not checked. When the run reaches 16 the lane is LOCKED from
   the next cycle on, and its word count continues from the run (the last ``1010`` was word 0).

LOCKED
   The lane's word count advances by one every cycle, modulo 8. The expected header is ``1010``
   at word 0 and ``0101`` otherwise, and a header that differs is bad. The lane returns to HUNT,
   keeping its offset with the run at zero, after four consecutive bad headers or after four
   consecutive frames of its own word count (words 0 to 7) that each held at least one bad header.
   The partial frame right after lock counts as a frame, and a frame ends at word 7. Each return to
   HUNT of an enabled lane is a loss of lock. It sets the lane-loss sticky flag and
   advances the lane's loss counter.

The exactly-one-start rule is what keeps a lane from locking onto steady channel data. With every
channel at ``0xA28``, the top four bits of each channel read ``1010`` at one offset and ``0101``
one bit away, and a plain header check would lock there or never slip.

A lane hunts and locks whether it is enabled or not. Only enabled lanes take part in the frame
timing and in error reporting.

Frame timing
============

Phase and marker
----------------

The block works on a fixed 8-cycle schedule. A 3-bit phase counts the cycles of the frame slot,
and phase 0 of a frame is the cycle in which word 0 of the latest lane is in its aligned register.

A lane takes part in the timing in cycle *t* when it is locked in cycle *t* and its enable bit was 1
in cycle *t* - 1. A *marker* occurs in cycle *t* when at least one such lane holds its word 0 in
cycle *t* and no such lane holds its word 7 in cycle *t*. For lanes that are at most one word apart,
the marker is therefore the frame start of the latest lane.

The sequencer is in ACQUIRE or RUN.

ACQUIRE
   The first marker sets phase 0 in the cycle of the marker and the sequencer enters RUN in that
   same cycle. The frame that starts there is the first frame captured.

RUN
   The phase advances by one every cycle. A marker at phase 0 clears the miss count. A marker at
   any other phase is a miss. The second consecutive miss re-phases: phase 0 is set at that
   marker, frames in flight are dropped, the frame that starts at the marker is captured and
   carries frame counter 0, and the re-phase sticky flag is set. No cycle without a marker counts
   as a miss, so a RUN sequencer whose lanes have all gone keeps its phase.

Every frame slot that starts at phase 0 in RUN is a frame, whatever the state of the lanes. A frame
whose lanes are all bad is sent with zero channels and the lane-error flag set.

With markers every 8 cycles, the sequencer reaches RUN at the correct phase within 16 cycles from
any state. Counting from cycle 0, the first cycle after the arbitrary state, the worst case is RUN
at a wrong phase with the first marker in cycle 7 and the second, which re-phases, in cycle 15. An
illegal encoding of any sequencer register reads as ACQUIRE with no valid frame in the cycle it
appears, and the sequencer is in ACQUIRE, or in RUN at a marker, in the next cycle. As at a
RESYNC, the frames in flight are dropped, and a frame whose first word was due in that cycle or
earlier completes. An upset never creates a marker, because the marker comes from the
locked lanes' word counts, which are triplicated, and not from the data.

Deskew
------

Two lanes a few bits apart can fall on either side of a raw-word boundary, so their aligned words
arrive one cycle apart. Each lane can delay its aligned words by one more cycle, its deskew of 0
or 1. A lane with deskew 1 presents the aligned word of the previous cycle.

At the marker that enters RUN and at a re-phase, every lane that takes part in the timing and holds
word 1 in that cycle gets deskew 1, and every other lane gets deskew 0, effective in that cycle.
The off rule counts from the next phase 0. In RUN, at each phase 0, a locked lane, enabled or not, that holds word 1 with deskew 0 (one word early), or word 0 with deskew 1
(one word late), is off. A lane that is off at two consecutive phase 0s changes its deskew, and the
new deskew takes effect at the second of those phase 0s. A lane further away than one word is
misaligned. It is never good and never moves the phase. A lane keeps its deskew when it loses lock.

Because the marker always follows the latest lane, the latency counts from the true last input
word. When the latest lane is disabled or loses lock, the remaining lanes, at deskew 1, make
markers one cycle before phase 0. The second of those misses re-phases one cycle earlier and
clears their deskews, so the latency returns to 40 cycles.

Good lanes and lane errors
--------------------------

A lane is good for a frame when its enable bit was 1 at the frame's phase 0, it was LOCKED in all
eight cycles of the slot (its own state, at either deskew), and its header after deskew was ``1010`` at phase 0 and ``0101`` at
phases 1 to 7. The 16 channels of a lane that is not good are replaced by zero for that frame. If
the lane was enabled at the frame's phase 0, the frame carries the lane-error flag, the lane's error
counter advances by one and the lane-error sticky flag is set. A disabled lane is zeroed silently.

Changing the lane enables
-------------------------

A write to ``LANE_ENABLE`` committed in cycle *W* reads back from cycle *W* + 1, the cycle in which
the target starts to drive its acknowledge. Each use of the enable bits picks up the new value at its
own point:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Use of the enable bits
     - First use of the new value
   * - Good-lane check, zeroing and lane-error flag of a frame
     - The frame whose phase 0 is in cycle *W* + 1 or later
   * - Taking part in the timing (markers)
     - Cycle *W* + 2
   * - Counting a loss of lock
     - A loss whose event cycle (see Counters) is *W* + 1 or later

A frame keeps the enables of its phase 0 for its whole slot, so the 16 channels of a lane are
either all taken from the lane or all zero. For example, take a write committed at phase 3 of a
frame. A lane that it enables is still zeroed in that frame, and the frame gets no lane-error flag
from it. A lane that it disables is still checked and captured in that frame, and if it is not good
it still sets the frame's lane-error flag and advances its error counter. The next frame uses the
new enables throughout.

A lane enabled while it runs one word behind the others moves the marker one cycle later. As with a
disabled latest lane, the second of those misses re-phases the sequencer and the frames in flight
are dropped.

Latency
-------

Let *T* be the cycle in which the latest lane's last raw word of a frame is at the port, that is
the raw word that holds bit 0 of aligned word 7. Then phase 0 of the frame is cycle *T* - 5,
word 7 is in the aligned register in cycle *T* + 2, and the first output word of the frame is in
cycle *T* + 40. The latency is 40 cycles at every bit offset, with and without deskew, and after a
RESYNC, a re-phase or a RESET.

One case is 41 cycles. When the latest lane is disabled or loses lock while every remaining good
lane sits at deskew 1, the sequencer keeps the old phase 0 until its re-phase (see Deskew). A frame
in which the latest lane is not good and every good lane is at deskew 1 therefore leaves in cycle
*T* + 41, where *T* is the cycle of the last raw word of the lanes that remain. The frame is
otherwise complete and correct. This misses the latency of 40 cycles that the block is meant to
hold at sustained full rate.

Arithmetic
==========

All arithmetic is exact integer arithmetic. There is no bias.

Calibration
   activation(*c*) = min(255, sample(*c*) >> shift(*c*)), with the per-channel shift 0 to 7 from
   the frame's bank. The right shift is a floor.

Convolution
   Filter *f* has nine 6-bit signed weights *w*\ (*f*, *ky*, *kx*). Conv position (*oy*, *ox*) with
   *oy* < ``MAP_H`` / 2 and *ox* < ``MAP_W`` / 2 reads input (*y*, *x*) = (2 *oy* + *ky* - 1,
   2 *ox* + *kx* - 1) and reads zero when *y* or *x* is -1. The sum of the nine products is the
   conv accumulator (at most 18 bits signed).

Conv requantization
   r = max(acc, 0). With *s* = ``CONV_SHIFT``, v = r when *s* = 0 and v = floor((r + 2^(s-1)) / 2^s)
   otherwise. The activation is min(v, 255).

Conv output order
   Conv output *o* = *f* · POSITIONS + *oy* · (``MAP_W`` / 2) + *ox*, filter-major.

Dense layer
   Latent *j* has one 6-bit signed weight *d*\ (*j*, *o*) per conv output, and its accumulator is
   the sum over all *o* of *d*\ (*j*, *o*) times activation(*o*), at most 21 bits signed.

Latent requantization
   With *s* = ``DENSE_SHIFT``, v = acc when *s* = 0 and v = floor((acc + 2^(s-1)) / 2^s)
   otherwise, a floor also for negative values. The latent is v clamped to -128..127, an 8-bit
   two's complement value.

Round half up is computed wide enough that the addition never wraps, for every shift from 0 to 31.

Weight banks
============

Each bank holds the whole numeric configuration of the model. Item *n* of a bank is:

.. list-table::
   :header-rows: 1

   * - Items
     - Content
     - Format
   * - 0 to CHANNELS - 1
     - Calibration shift of channel *n*
     - 3-bit unsigned
   * - CHANNELS + 9 *f* + 3 *ky* + *kx*
     - Conv weight *w*\ (*f*, *ky*, *kx*)
     - 6-bit two's complement
   * - CHANNELS + 9 FILTERS + CONV_OUTPUTS · *j* + *o*
     - Dense weight *d*\ (*j*, *o*)
     - 6-bit two's complement
   * - ITEMS - 2
     - ``CONV_SHIFT``
     - 5-bit unsigned
   * - ITEMS - 1
     - ``DENSE_SHIFT``
     - 5-bit unsigned

ITEMS is 1658 in the large build and 182 in the small one. Two banks exist. One of them is active.

Bank swap
---------

Writing 1 to ``CONTROL.SWAP`` sets swap pending at the end of the write's commit cycle. At the first
phase 0 after that cycle, the active bank changes and swap pending clears. The frame that starts at
that phase 0 is the first to use the new bank in every stage, so a frame never mixes banks. The
phase counts in ACQUIRE as well, so a swap also completes while no frame is captured. A swap
request while one is pending has no further effect, except that a request committed in the cycle of
a swap starts a new pending swap. While the frame path is held in reset by a fast RESET, no swap
takes place and a pending swap waits. The first cycle after a fast RESET has phase 0, so a pending
swap completes then.

Bank in use and refused writes
------------------------------

A bank is in use while it is active and while any frame that uses it is between its phase 0 and
23 cycles later. The check is made in the write's commit cycle, against the active bank after any
swap that happens in that same cycle. A write to an item of a bank in use is refused: the data
byte is not acknowledged, nothing is written, and ``STICKY.WRITE_REFUSED`` is set. After a swap the
old bank becomes writable 16 cycles after the swap's phase 0.

A write stores the low bits of the data byte (3 for a calibration shift, 6 for a weight, 5 for a
shift). A read returns the voted value, with weights sign-extended to 8 bits and the other items
zero-extended.

Protection of the banks
-----------------------

Every item bit is held three times and read through a majority voter. Each bank is cut into 32
segments of ``ceil(ITEMS / 32)`` consecutive items. A background scrubber visits segment *i* of
both banks in the cycles *c* with (*c* - *R* - 2) mod 32 = *i*, counted from the release of
``rst_ni`` in cycle *R*. A visited segment in which any copy disagrees is rewritten with the voted
value, so a flipped copy is repaired within 34 cycles. An item write and a scrub in the same
cycle both take effect: the written item takes the new value and the rest of the segment the voted
value. Each copy of each segment has its own clock gate, so an upset in a gate can at most leave
one copy wrong, which is outvoted and then scrubbed.

Output frame
============

A frame is a string of FRAME_BITS = 32 + 8 · LATENTS bits:

.. list-table::
   :header-rows: 1

   * - Bits from the start
     - Field
   * - 0 to 3
     - Sync ``1010``
   * - 4
     - Bank used by the frame
   * - 5
     - Lane-error flag
   * - 6 to 7
     - Reserved, ``00``
   * - 8 to 23
     - Frame counter, 16-bit unsigned
   * - 24 + 8 *j* to 31 + 8 *j*
     - Latent *j*, 8-bit two's complement, *j* = 0 to LATENTS - 1
   * - FRAME_BITS - 8 to FRAME_BITS - 1
     - CRC-8

The CRC-8 uses the polynomial x^8 + x^2 + x + 1 (``0x07``) with initial value 0, no reflection
and no final inversion, over all bits before it in string order. As a check, a frame whose header,
counter and latents are all zero has CRC ``0x00``, and the single byte ``0x01`` gives ``0x07``.

The string is sent as eight words of ``LINK_W`` = 4 + LATENTS bits. Word *k* carries bits
*k* · LINK_W to *k* · LINK_W + LINK_W - 1 of the string, the first of them in the word's most
significant bit. The eight words are sent in consecutive cycles with ``link_valid_o`` high and
``link_sof_o`` high on word 0.

Between frames the block sends the idle word, ``0101`` followed by LATENTS zero bits, with
``link_valid_o`` and ``link_sof_o`` low. Its top four bits differ from the sync pattern in every
bit.

Frame counter
-------------

A frame that starts at the marker that enters RUN, at a re-phase, or at the first phase 0 at or
after a FRAME_ZERO effect carries counter 0. Every other frame carries the counter of the previous
frame plus 1, modulo 2^16.

Dropped and cut frames
----------------------

A frame is sent unless it is dropped. At a RESYNC effect in cycle *e*, or a re-phase in cycle
*e*, every frame whose first word is due in cycle *e* + 1 or later and whose phase 0 was before
*e* is dropped. A frame whose first word is due in cycle *e* or earlier completes. The fast RESET
cuts the frame being sent.

Fast commands
=============

Line and codes
--------------

The fast-command line carries 8-bit words, one bit per cycle, most significant bit first.

.. list-table::
   :header-rows: 1

   * - Word
     - Code
   * - IDLE
     - ``0x5A`` (``01011010``)
   * - RESET
     - ``0x81`` (``10000001``)
   * - RESYNC
     - ``0x37`` (``00110111``)
   * - FRAME_ZERO
     - ``0xEC`` (``11101100``)

Any two codes differ in at least five bits. The set is comma-free with margin: no 8-bit window
that straddles two consecutive code words at an offset of 1 to 7 bits equals IDLE or lies within
one bit of a command. A decoder that has slipped therefore sees only invalid words and never acts.

Word alignment
--------------

While it hunts, the decoder compares the last eight bits with IDLE in every cycle, so it locks with
the last bit of the fourth consecutive IDLE word at one offset. While locked, IDLE is ignored, RESET, RESYNC and
FRAME_ZERO act, and any other word is invalid: it advances the fast-command error counter and sets
the fast-command sticky flag. Eight consecutive invalid words drop the lock, and the decoder hunts
again. Words seen while not locked never act and are not counted.

``STATUS`` bit 3 shows the lock. Let *c* be the cycle in which the last bit of the fourth IDLE
word (lock) or of the eighth invalid word (loss) is at ``fcmd_i``. The bit reads the new state
from cycle *c* + 3 on, and a byte fetched in *c* + 2 or earlier returns the old one. Note that at
a loss the bit falls one cycle before ``FCMD_ERRORS`` shows the eighth invalid word (*c* + 4).

Effects
-------

Let *c* be the cycle in which the last bit of a command word is at ``fcmd_i``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Command
     - Effect
   * - RESET
     - The frame path (lane alignment, sequencer, MAC array, framer) is in reset in cycles *c* + 4
       to *c* + 19. The output is idle from cycle *c* + 4, which cuts the frame being sent. Lanes
       return to HUNT at offset 0, the sequencer to ACQUIRE, deskews to 0 and the frame counter to
       0. The lane error and loss counters, the fast-command error counter and the sticky flags
       clear. The first lane word accepted afterwards is the one at the port in cycle *c* + 20.
       Configuration, both banks, the active bank, a pending swap, the upset counter, the
       fast-command decoder and the I2C target are kept. A RESET during this time restarts it.
   * - RESYNC
     - In cycle *c* + 4 the sequencer is in ACQUIRE and frames in flight are dropped as described
       above. A marker in cycle *c* + 4 is ignored, and the phase simply advances in that cycle. The first marker after *c* + 4 starts RUN, and
       its frame carries counter 0. Lane alignment and deskews are kept until that marker.
   * - FRAME_ZERO
     - The first frame whose phase 0 is in cycle *c* + 4 or later carries counter 0. No frame is
       lost.

A RESYNC or FRAME_ZERO whose effect cycle falls in a fast RESET has no effect.

I2C target
==========

Bus
---

The target supports standard mode, Fast mode and Fast-mode Plus, with 7-bit addressing from
``i2c_address_i``. It never stretches the clock and does not answer the general call.

SCL and SDA each pass through a two-flop synchronizer and a glitch filter, which takes a new level
only after five consecutive samples that differ from its present one. Both reset to the idle
level 1. A pin level that changes in cycle *x* and then holds appears at the filter output in cycle
*x* + 7.

A pulse on either pin is always suppressed if it lasts 4 cycles (62.5 ns) or less, because it can
span at most four clock edges. This covers the 50 ns spike suppression that the I2C-bus
specification requires of inputs in Fast mode and Fast-mode Plus. A pulse longer than 5 cycles
(78.1 ns) always passes, and one in between passes or not depending on where it falls against the
clock edges.

Data bits are sampled from the filtered SDA at the rising edge of the filtered SCL. START and STOP
are detected on the filtered SDA delayed by a further 8 cycles (125 ns). A falling (START) or rising
(STOP) delayed SDA counts only if the filtered SCL was high at the undelayed SDA edge and is still
high at the delayed edge. This keeps a data change right after SCL falls, or up to the data setup
time before SCL rises, from being taken as START or STOP.

The target drives ``sda_oe_o`` for ACK and read data from the cycle after the filtered SCL falls
until the cycle after the filtered SCL falls again.

Transfers
---------

A write transfer is START, address with R/W = 0, register address high byte, register address
low byte, then any number of data bytes, each written to the register address, which then
increments. A read transfer sets the register address with a write transfer of two address bytes,
then a repeated START (or STOP and START), address with R/W = 1, and data bytes from the register
address, which increments after each byte. The master ends a read with a NACK. The register
address wraps from ``0xFFFF`` to ``0x0000``.

The target acknowledges its address, both register address bytes and every data byte written,
except a refused bank write. A byte for reading is fetched in the cycle of the filtered SCL falling
edge that starts its first bit, and the side effects of the read (the counter snapshot) happen
then. A written data byte commits in the cycle of the filtered SCL falling edge after its eighth
bit, and the acknowledge decision is made in that same cycle.

A few further rules fix the behaviour at the edges. The register address's high byte takes
effect as soon as it is received. The address increments after every data byte, a refused one
included. After a NACK, of a refused write or of another target's address, the target ignores the
bus until the next START or STOP. Window addresses at or above ITEMS are acknowledged and ignored,
even while the bank is in use. If SDA is low while SCL is high when the reset ends, the target takes
it as a START.

Register map
------------

Addresses are 16-bit and registers are 8-bit. Unmapped addresses read as ``0x00``, and writes to
them and to read-only registers are acknowledged and ignored. Bits not listed read as 0.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 12 48

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0xBA``
     - Block identification
   * - ``0x0001``
     - ``VERSION``
     - RO
     - ``0x10``
     - Release, major number in bits 7:4 and minor in bits 3:0 (``0x10`` is release 1.0)
   * - ``0x0002``
     - ``BUILD_LANES``
     - RO
     - 3 or 1
     - Input lanes of this build
   * - ``0x0003``
     - ``BUILD_LATENTS``
     - RO
     - 16 or 8
     - Latents of this build
   * - ``0x0010``
     - ``CONTROL``
     - WO
     - ``0x00``
     - Bit 0 ``SWAP``: request a bank swap. Bit 1 ``CLEAR_COUNTERS``: clear the lane error and
       loss counters and the fast-command error counter. Bit 2 ``CLEAR_UPSETS``: clear the upset
       counter. Writing 0 has no effect. Reads as 0.
   * - ``0x0011``
     - ``STATUS``
     - RO
     - ``0x00``
     - Bit 0 active bank. Bit 1 swap pending. Bit 2 sequencer in RUN. Bit 3 fast-command decoder
       locked. Bits 0 to 2 show the state of the cycle in which the byte is fetched.
   * - ``0x0012``
     - ``STICKY``
     - W1C
     - ``0x00``
     - Bit 0 write refused. Bit 1 lane error. Bit 2 lane loss of lock. Bit 3 invalid fast-command
       word. Bit 4 re-phase. Writing 1 clears a bit. A bit set and cleared in the same cycle stays
       set.
   * - ``0x0013``
     - ``LANE_ENABLE``
     - RW
     - all lanes
     - Bit *l* enables lane *l*.
   * - ``0x0014``
     - ``LANE_LOCK``
     - RO
     - ``0x00``
     - Bit *l*: lane *l* is LOCKED in the next cycle. The bit rises in the cycle of the sixteenth
       accepted header and falls in the last cycle in LOCKED.
   * - ``0x0015``
     - ``LANE_DESKEW``
     - RO
     - ``0x00``
     - Bit *l*: deskew of lane *l*.
   * - ``0x0020`` + 4 *l*
     - ``LANE_ERRORS_LO``
     - RO
     - ``0x00``
     - Lane *l* error counter, low byte. Reading it snapshots the high byte.
   * - ``0x0021`` + 4 *l*
     - ``LANE_ERRORS_HI``
     - RO
     - ``0x00``
     - Snapshot of the lane *l* error counter's high byte.
   * - ``0x0022`` + 4 *l*
     - ``LANE_LOSSES``
     - RO
     - ``0x00``
     - Lane *l* loss-of-lock counter, 8-bit.
   * - ``0x0030``
     - ``FCMD_ERRORS_LO``
     - RO
     - ``0x00``
     - Fast-command error counter, low byte. Reading it snapshots the high byte.
   * - ``0x0031``
     - ``FCMD_ERRORS_HI``
     - RO
     - ``0x00``
     - Snapshot of the fast-command error counter's high byte.
   * - ``0x0032``
     - ``UPSETS_LO``
     - RO
     - ``0x00``
     - Upset counter, low byte. Reading it snapshots the high byte.
   * - ``0x0033``
     - ``UPSETS_HI``
     - RO
     - ``0x00``
     - Snapshot of the upset counter's high byte.
   * - ``0x1000`` + *n*
     - ``BANK0[n]``
     - RW
     - ``0x00``
     - Item *n* of bank 0, *n* < ITEMS.
   * - ``0x2000`` + *n*
     - ``BANK1[n]``
     - RW
     - ``0x00``
     - Item *n* of bank 1, *n* < ITEMS.

The lane registers exist for lanes 0 to LANES - 1 only. The C header ``sw/bae_regs.h`` carries
the same map.

Counters
--------

Every counter saturates at its maximum and never wraps. Each counter and sticky flag is updated
by an event in a fixed cycle, its event cycle *E*:

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Counter and flag
     - Event
     - Event cycle *E*
   * - ``LANE_ERRORS`` of lane *l*, ``STICKY`` bit 1
     - A frame in which lane *l* was enabled at phase 0 and is not good
     - *P* + 8, where *P* is the frame's phase 0 (in steady RUN, the next frame's phase 0)
   * - ``LANE_LOSSES`` of lane *l*, ``STICKY`` bit 2
     - Lane *l* returns to HUNT while its enable bit is 1 in cycle *E*
     - The last cycle in LOCKED, in which the fourth consecutive bad header, or word 7 of the fourth
       consecutive bad frame, is in the aligned register
   * - ``FCMD_ERRORS``, ``STICKY`` bit 3
     - An invalid word while locked, its last bit at ``fcmd_i`` in cycle *c*
     - *c* + 3
   * - ``STICKY`` bit 4
     - A re-phase
     - The cycle of the marker that re-phases (the new phase 0)
   * - ``STICKY`` bit 0
     - A refused bank write
     - The write's commit cycle
   * - ``UPSETS``
     - Voted state corrected: a self-correcting register whose copies disagree, or a weight segment
       clocked by the scrubber or by a write while one of its copies disagrees
     - The cycle that ends with the correcting edge

The update happens at the edge that ends cycle *E*. A byte fetched in cycle *E* returns the old
value and one fetched in *E* + 1 the new value. A low-byte read snapshots the high byte of the same
value it returns, so the two bytes always belong together. ``UPSETS`` advances by one per cycle,
however many registers and segments are corrected in it. A flip in a self-correcting register is
corrected at the first edge after it, and a flip in a weight copy when its segment is next clocked.

A frame dropped by a RESYNC or a re-phase in cycles *P* + 1 to *P* + 8, or by an illegal sequencer
state in cycles *P* + 1 to *P* + 7, makes no lane-error event. A clear or a write-1-to-clear
committed in cycle *W* meets the events of cycle *W* as described under Meeting requests.
``CONTROL.CLEAR_COUNTERS`` also clears the high-byte snapshots.

A fast RESET whose word ends in cycle *c* clears the lane and fast-command counters, their
snapshots and the sticky flags. The counters, their snapshots and ``STICKY`` read 0 from cycle
*c* + 4. Events in cycles *c* + 4 to *c* + 19 are lost (a refused write
included), so the first update that can show is in cycle *c* + 21. ``UPSETS`` is kept.

Meeting requests
================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - Bank swap and a write to the bank that becomes active
     - Refused, because the check sees the state after the swap.
   * - Bank swap and a write to the bank that stops being active
     - Refused while frames using that bank are in flight, which is always the case in RUN.
   * - Item write and scrub of the same segment
     - Both take effect. The item gets the written value, the rest of the segment the voted value.
   * - Item write to a segment with a flipped copy
     - The write takes effect and the upset counter advances.
   * - Counter clear committed in cycle *W* and an event of that counter in cycle *W*
     - The counter is 0 from cycle *W* + 1.
   * - Write-1-to-clear committed in cycle *W* and an event of that flag in cycle *W*
     - The flag stays set.
   * - Swap request while a swap is pending
     - One swap. A request in the cycle of the swap itself is a new request.
   * - RESET and RESYNC or FRAME_ZERO
     - RESET wins. The other command has no effect.
   * - RESET while the frame path is already held by RESET
     - The reset time restarts.
   * - Fast RESET and an I2C transfer
     - The transfer completes. Counter reads during the reset return 0.
   * - ``rst_ni`` and anything
     - Reset wins.

Upsets
======

A single upset in any triplicated flop is masked at the voter and corrected: a self-correcting
register at the next clock edge, a weight copy when the scrubber next visits its segment. The
fast-command sampling flop and shift register, the I2C synchronizer outputs after the filter, the
lane lock state, offset and word count, the sequencer's phase, state, miss count, deskews and
frame records, the active bank and pending swap, the frame counter and the framer's word count are
all triplicated. So are the stage control registers (valid, bank, step selects, strobes and clock
gate enables) that every stage of the frame path reloads in every cycle from the sequencer's view
of the next cycle. They are self-correcting, counted in ``UPSETS`` like the sequencer's registers,
and cleared by the frame path's reset. An upset in the synchronizer's first flops is removed by the glitch filter.

The two reset synchronizers are triplicated as well, each copy a chain of two flops, and voted by a
majority built from fixed cells so that its output cannot glitch. A flip in one of these copies is
outvoted and is gone after at most two cycles. It is not counted in ``UPSETS``.

The datapath is not triplicated: the raw and aligned lane words, the capture and operand
registers, the MAC pipeline, the latents and the frame payload. The MAC pipeline includes the
copies of dense weights and of ``DENSE_SHIFT`` that the MAC array takes from the bank for one frame
and reloads for the next, while the banks themselves stay triplicated and scrubbed. An upset in the
datapath corrupts at most the frame that passes through the flop, and the following frames are
correct.

Targets
=======

The block must meet the figures below in both builds. Each one is measured by a make target that
the README names beside its result.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Figure
   * - Clock
     - 64 MHz, with no negative setup slack at the slow corner and no negative hold slack at the
       fast corner
   * - Throughput
     - One frame every 8 cycles with no gaps, no frame lost
   * - Latency
     - Exactly 40 cycles from a frame's last input word to its first output word, at full rate
       (section Latency gives the one exception)
   * - Accuracy
     - Every output bit bit-exact to the model on every frame
   * - Upset tolerance
     - With one random flip every 200 cycles into the triplicated flops, no corrupted output
       frame, and every flip corrected within 64 cycles. The same holds on the synthesized netlist.
   * - Power
     - Under 25 mW in the large build and 8 mW in the small build, from OpenSTA at the typical
       corner with the activity of 1,000 frames of shower-like input
   * - Layout
     - The stock OpenROAD flow, whole if under 40,000 cells and otherwise at reduced size or unit
       by unit, with every net routed, no router DRC violation and no negative setup or hold
       slack at the slow and fast corners
