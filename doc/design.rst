=======================
Murree-DPU design guide
=======================

This guide describes how the block is built inside: the units, the streams and pulses between them, and
the timing facts that one unit relies on from another. What software and the ports see is defined in the
interface specification, which takes precedence over this guide.

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Instances
     - Contents
   * - ``mdp_regs``
     - ``mdp_regs*.sv``
     - 1
     - APB decode, shadow and active banks, GO and commit points, the checker (four per-layer engines with
       sequential radix-4 multipliers), table staging RAMs and copy sequencers, interrupts and counters
   * - ``mdp_fetch``
     - ``mdp_fetch*.sv``
     - 1
     - six plane address generators, AR arbitration, per-layer burst records, response checks
   * - ``mdp_pbuf``
     - ``mdp_pbuf*.sv``
     - 1
     - twelve 256x256 single-port macros in two columns, the write staging queue, one ring per plane,
       thresholds, urgency, read grants to the layers
   * - ``mdp_layer``
     - ``mdp_layer*.sv``
     - 4
     - graphics layer: a consumer FIFO, ``mdp_unpack`` at two pixels per beat and the output stage; video
       layer: a consumer FIFO per plane, ``mdp_unpack`` at eight pixels per beat, the scaler or the
       eight-to-two gearbox, ``mdp_csc`` and the output stage
   * - ``mdp_csc``
     - ``mdp_csc.sv``, with the matrix of ``mdp_post_matrix.sv``
     - 3
     - range mapping and the color matrix of a video layer at two pixels per beat, and write-back's matrix
   * - ``mdp_unpack``
     - ``mdp_unpack*.sv``, ``mdp_csc_upsample.sv``
     - 4
     - byte alignment, format decoding, CLUT, chroma upsampling for the video layers at eight pixels per beat
   * - ``mdp_scale``
     - ``mdp_scale*.sv``
     - 3
     - line store, vertical filter lanes, double-buffered row of vertical results, horizontal filter lanes,
       coefficient copies
   * - ``mdp_blend``
     - ``mdp_blend*.sv``
     - 2
     - raster walk, z-order slots, one blend stage per slot
   * - ``mdp_post``
     - ``mdp_post*.sv``
     - 2
     - output matrix, gamma tables (two copies per channel), dither
   * - ``mdp_vp``
     - ``mdp_vp*.sv``
     - 2
     - line buffer writer, async FIFO, port-side timing generator and output stage, settings handshake
   * - ``mdp_mon``
     - ``mdp_mon*.sv``
     - 2
     - CRC-32 over the region on the port clock, mismatch and freeze checks, result crossing, and the
       starvation prefill of the buffer's flags
   * - ``mdp_wb``
     - ``mdp_wb*.sv``
     - 1
     - source select, its own scaler and matrix, chroma downsampling, packer, write FIFO and AXI write master

The sizes of each pixel format are given once, by the function ``fmt_size`` of ``mdp_pkg``: the bytes per
pixel, the bytes per chroma sample (the pixel pair of UYVY and YUY2, the Cb, Cr pair of a chroma plane),
whether the format can be tiled, and the element size and rows of each plane's tiles. The checker, the
address generators, the pass sequencers and the unpackers take their sizes from it, so a new format is
added to that one table.

Streams
=======

Every stream is a valid and ready handshake. Valid never depends on ready, and a beat holds until it is
taken. A beat (``beat_t``) carries two pixels of four 12-bit components, a valid bit per pixel, the
premultiplied flag and start-of-line, end-of-line and end-of-frame flags. The video input side uses
``vbeat_t`` with eight pixels. The port stream (``port_beat_t``) carries two pixels of three 10-bit
components.

A layer emits its visible window aligned to screen pixel pairs: pixel 0 of a beat is at an even screen
column, and the valid bits mark the window, so an odd window origin starts each row with a beat whose
pixel 0 is not valid. Padded pixels are zero. The blender takes beats only from layers whose active owner
is its output.

Video layers
============

A video layer takes words of its luma plane (plane 2 + 2(L - 2)) and its chroma plane (the next one) into
two consumer FIFOs. ``mdp_unpack`` turns them into eight-pixel beats (``vbeat_t``) of the source
rectangle with chroma upsampled to 4:4:4. Each row starts in ``pix[0]``, and only the last beat of a row
can have invalid pixels, which always follow the valid ones. Without scaling, the gearbox
(``mdp_layer_gearbox``) splits each beat into pixel pairs, one per clock, and takes the next beat in the
cycle that it sends the last pair of the held one, so rows follow each other without a gap. With scaling,
``mdp_scale`` takes the eight-pixel beats instead and emits the visible window's pixel count in pairs. The
layer picks one of the two paths at the layer start from ``SCALE_EN`` and marks the pairs with ``PREMULT``.
For field 1 of an interlaced output it adds floor(``VSTEP`` / 2) to the scaler's vertical start.

``mdp_csc`` samples ``CSC_EN``, the range mapping and the matrix at the layer start. Range mapping takes
two stages (a multiply by ``Y_RANGE`` + 9 or ``UV_RANGE`` + 9, then the offset and clamp) and is applied
only to YUV formats. Its results stay in eighths (15 bits), and a component that is not mapped is
shifted up by three bits. The matrix is ``mdp_post_matrix`` with ``IN_FRAC_W`` = 3, four stages, which
scales the input offsets to match and shifts the sums by 15 bits; post-processing uses it with
``IN_FRAC_W`` = 0. The beats enter against credits of an eight-beat output FIFO, so ``o_ready`` depends
only on registers and a beat leaves seven cycles after it was taken. Alpha, the valid bits, the flags and the premultiplied flag pass beside the
pixels unchanged, and invalid pixels leave as zero.

The output stage (``mdp_layer_out``) then aligns the pairs to the screen and fills after a hit, as in a
graphics layer. A layer start flushes every stage, so nothing of an older frame or epoch passes it.

Rotation
========

A rotated layer reaches the layer pipeline as an ordinary source: the checker computes the derived values
on the rotated image R, so ``src_x``, ``src_y``, ``src_w``, ``src_h``, the phases and the visible window
of the active bank are those of R, and ``vcrop_x`` to ``vcrop_h`` hold R's crop (the crop itself without
rotation). ``walk`` holds the strip walk of each used plane of a visible rotated layer and is zero
otherwise. The scaler, the upsampler, the CSC and the output stage need nothing else.

The address generator of a rotated plane walks ``strips`` strips from ``strip_first`` and ``tiles`` tiles
from ``tile_first`` in each, stepping the tile address by the pitch and the strip address by 128 bytes,
and issues one four-beat burst per tile. The walk is the same in both fields. Each burst reserves four
words, as any burst does, so the ring holds the strips in walk order, 4 x ``tiles`` words each.

The buffer hands out a rotated plane by passes. Its pass sequencer steps through the walk positions
``line_first`` to ``line_first`` + ``lines`` - 1, two per strip, and keeps a position when the layer has
no ``FIELD_FETCH`` or the position's line has the field's parity. A pass of column c reads the words at 4t
+ 2c and 4t + 2c + 1 from the strip's start for each tile t, one read slot a tile, and only once the
tile is published. For 90 degrees it pushes the two words swapped and with their elements reversed, so
the bytes follow sample order. It drops the first pushed word of the first tile when ``head`` is 32 or
more, and the last one of the last tile when ``tail`` is. The ring's read pointer stays at the strip's
start until the last pass that keeps a position in the strip, which releases each tile as it reads it, and
a strip without a kept position is released tile by tile as its tiles are published. The data level
counts the words from the read pointer to the published pointer, so it includes the strip being read.

The unpacker therefore sees each pass as a linear row whose first byte lies at ``head`` mod 32 in its
first word, and takes its crop limits from ``vcrop_x`` to ``vcrop_h``.

Pulses and banks
================

``mdp_regs_commit`` takes an output's commit point from the ``ENABLE`` of its active bank
(``i_out_enable``) and the port's running level (``i_port_running``): the commit-line event while either
is set, every cycle while both are clear. The running level (``o_port_running`` of ``mdp_vp``) reaches
the core through a synchronizer, so it decides a commit only while the active bank is disabled, after a
core reset and after a disabling commit, where waiting for the port's own commit line keeps its frame
whole.

``mdp_regs`` updates an active bank in the cycle after its commit. ``o_port_cfg_send`` and the
``o_layer_start`` pulses of layers that a commit released, moved or re-ringed come in that same cycle.
``mdp_regs_commit`` keeps one flag per table that is set by a completed staging write and by a core reset
and cleared when a copy starts, and a commit starts only the copies whose flag is set or whose sequencer is
still busy, and write-back's scaler always. All copies start in the commit's cycle and are busy from the
next. ``mdp_regs_table`` writes one entry per cycle and keeps entry 0 in flops, so a CLUT or gamma copy is
busy for exactly 256 or 1,024 cycles. ``mdp_regs_scoef`` reads one word per cycle and writes a phase after
its tenth word, so it is busy for 640 reads and one more cycle, 641 in all. A copy start while the
sequencer is busy restarts it from entry 0. Each table remembers the owner that started its copy last, and
an owner's copies are running while any of its tables is busy. ``o_commit_done`` pulses in the first cycle
after the commit with none running, and ``mdp_regs_status`` sets ``COMMIT`` at the end of that cycle. The
frame start of an output is registered from the first cycle after its event with none running, so it
comes two cycles after the last table write, or two cycles after the event when nothing runs. The layer
starts of the output's layers come in the same cycle as its frame start, with the field parity.

A layer start advances the layer's epoch and empties its rings. The fetch walks a new frame only when the
start comes with a frame start of the layer's owner (or write-back's start), so a release or a move empties
the rings without fetching.

The blender, post and the port writer latch their banks at the frame start and take no transfer in the
frame-start cycle, so anything still in flight from the previous frame is dropped there.

Memory side
===========

The fetch reserves ring space for a burst when it issues it and passes the returned beats to the buffer
with their plane. The reservation leaves the fetch's issue register with the burst's AR, one cycle after
the pick, and the ring's free space and request count it in that cycle. The fetch therefore picks from
the ring's own figures alone and can issue for the same plane in consecutive cycles. A burst is published when its last beat arrives without error. Stale bursts of older
epochs are counted per layer and dropped when they return, and a layer issues nothing after its epoch
advances until they have all returned. ``RREADY`` is high while the staging queue of eight beats has room
for three more.

A plane is urgent while its data level is below ``URGENT`` and its frame is still owed, that is while its
generator walks, a reservation is on its way or a reserved beat has not yet reached the staging queue. Each
ring counts the reserved words whose beats have not arrived, so a plane stops being urgent a few cycles
after the last RLAST of its frame even when its layer has not yet taken the words.

Read grants go round robin to planes whose consumer has room for two words. A plane is granted again only
after its room signal has seen the previous push, so a single plane gets at most 64 bytes per four cycles,
and all planes together 32 bytes per cycle.

Scaler
======

``mdp_scale`` filters vertically, then horizontally, and is instanced once per video layer and once in
write-back. It samples its settings at ``i_start``, takes exactly ``src_h`` input rows at eight pixels per
beat and emits exactly ``out_h`` rows at two pixels per beat. ``i_start`` clears every stage, so you can
restart it at any cycle, including in the middle of a row on either side.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``mdp_scale.sv``
     - settings, coefficient copies, setup, the two sides
   * - ``mdp_scale_vert.sv``
     - row sequencer, line store, tap selection, 32 vertical filter lanes
   * - ``mdp_scale_horiz.sv``
     - row buffer banks, pair positions, word window, 8 horizontal filter lanes, output queue
   * - ``mdp_scale_fir.sv``
     - one filter lane: multiply, adder tree, rounding and, on the horizontal side, the clamp
   * - ``mdp_scale_clamp.sv``
     - index clamp to the input rectangle

Vertical side
-------------

The line store has four slots, one ``mdp_ram_1p`` of 480 words of eight pixels (384 bits) each, and input
row r is written to slot r mod 4. For each output row the sequencer computes the newest row it needs,
m = clamp(n + 2, 0, ``src_h`` - 1), and compares it with the count of rows taken so far:

- rows before m are taken and only written to the store;
- row m itself is filtered while it is taken: the three other slots are read at the incoming word's
  address, and taps on row m come straight from the beat;
- when m has already been taken (upscaling, or taps clamped at the bottom), the pass reads all four slots
  without taking input;
- after the last output row, the remaining input rows are taken and dropped.

A pass that reads only the store covers the words from the first tap column of output column 0 to the
last tap column of the last output column, so its length follows the output width and not the source
width. The last column's position is multiplied out by shift and add in the 18 cycles after
``i_start``, and such a pass waits for it. Input rows follow each other without idle cycles, and each
output row adds two cycles of sequencing.

Each lane registers its four tap samples, multiplies them (12 bits by 10-bit signed coefficients), adds
them in two stages and rounds in a fourth, so a word reaches the row buffer six cycles after its read. The
result is not clamped. A filter with negative lobes overshoots on high-contrast content, and the
overshoot must reach the horizontal filter intact. The vertical phase's coefficients are looked up once
per row.

Row buffer
----------

Vertical results (20 bits per component, signed, with four fraction bits) go to one of two banks of 480
words of 640 bits, alternating by output row. Twenty bits hold every result that four 12-bit samples and
10-bit coefficients can give (``SCALE_VALUE_W`` in the package). A bank is full from its last write until
the horizontal side has fetched the last word it needs. The vertical side starts a pass into a bank only
when the bank is neither full nor still waiting for the last word of an earlier pass, so the horizontal
side emits row j while the vertical side takes the input rows of row j + 1.

The horizontal side does not wait for the full bank. It counts the words of each bank already in the RAM
and fetches any word below the count, so an output row overlaps the pass that fills its bank, and the
first output row of a frame overlaps its newest input row. Only the last pair of a row waits for the full
bank, since its fetch releases the bank. Each bank is two ``mdp_ram_1p`` halves of 240 words, one for the
even and one for the odd words. A vertical write to the half that the fetch reads in the same cycle is
held for one cycle in a skid register, and the skid's write goes ahead of any read in the next cycle.
Both sides step through consecutive words, so the skid drains while the next word goes to the other half,
and the fetch stalls only when it reads one half in two successive cycles.

Horizontal side
---------------

Pairs of output columns issue one per cycle. The positions of the even and odd column step by twice
``HSTEP``, and their twelve tap columns are clamped to 0 to ``src_w`` - 1. The fetch stage keeps a
window of the three row buffer words starting at the word of the pair's first tap. Since the first tap
moves at most eight columns per pair, one word per pair keeps the window current, and every tap of the
pair lies at most 16 columns past the window start. The first pair of a row waits at the fetch stage for
its first words, then spends two extra cycles loading the window. Taps are selected from the window by
multiplexers, and each lane multiplies (20-bit signed samples by 10-bit coefficients), adds in three
stages, rounds and clamps to 0 to 4095. No component is clamped before this step.
The two horizontal phases are looked up every cycle.

A pair takes a credit from a 16-entry output queue at issue, so nothing after the fetch stage stalls and
the queue never overflows. A missing last pixel of a row with odd ``out_w`` is sent as zero.

Throughput and latency
----------------------

With both sides always ready, an output row in steady state costs max(ceil(``src_w``/8) x R,
ceil(``out_w``/2)) cycles plus two, where R is the number of new input rows it needs. A short row takes
up to seven cycles over the maximum, because the two banks then turn over faster than the vertical
pipeline can fill them.
The first output row costs the input rows before its newest one plus the same figure for its newest row.
The interface specification (section Scaler throughput) gives the figures that verification checks.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``i_start``
     - first input beat taken
     - 3
   * - first beat of the newest input row of an output row whose first pair needs the row's first three
       words, with both sides always ready
     - first output beat of that row valid
     - 18

Port
====

The port writer keeps two lines of ``HACT/2`` words in single-port RAMs and sends each complete line into a
64-word async FIFO, preceded by one header word with the line's tag, the start-of-frame bit and the field.
The port takes a line only if its header is at the FIFO head at the line's first active pair. The
free-running active-line count steps once per line, at the first pair of a missed line or the last pair
of a shown line, and crosses to the core in gray code.

The writer extends the count to 18 bits and drops a line once the count has passed it. It forms this
check a cycle ahead for the line of its next beat, and in every cycle for both stored lines, so it stores
a beat and pushes a header only for a line that the count of the previous cycle had not passed. When a
header comes to the FIFO head, the count is then at most a few lines past its line, because the core sees
the count less than a line late and the words ahead of the header belong to earlier lines, which the port
takes in their own line or drops at a word per clock. The count is at most 32 lines short of it, because
the port stops at the first header of a later line and the FIFO holds at most 32 lines of two words. The
port therefore reads the 8-bit tag well within half its range. On the writer's scale the lag is at most
the active lines since the event that the last frame start followed, which is one frame of at most 65,534
lines and the few lines until the next frame start, and the scale holds a lag of 131,071 lines.

A frame start serves the events that reached the core two or more cycles before it, so the writer moves
an event's count into the frame base one cycle after the event, and a frame start in the cycle after an
event keeps the older base. The base is invalid from a crossing reset until the first event after it. A
frame start without a valid base stores nothing, because its lines would carry the tags of the restarted
port's own lines. This is how a frame start held past a port reset that does not share the restarted
port's first event is kept off the port (see the interface specification, section Port reset).

A frame start of settings with ``ENABLE`` 0 leaves the writer's frame closed, so the blender's beats of
that frame are taken at full rate and dropped. The port goes idle at the end of the commit line, and the
unchecked timing of a disabled output can give lines longer than the writer's line store.

Write-back
==========

``mdp_top`` connects ``mdp_wb`` to the active banks, the frame starts, both blender streams, the four
layer streams and the AXI write channels. The top ORs ``o_layer_ready`` into ``layer_ready``, which only
a layer owned by write-back receives from it.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Connects to
   * - ``i_cfg``
     - in
     - ``wb_cfg``, write-back's active bank
   * - ``i_out_cfg``, ``i_layer_cfg``
     - in
     - the outputs' and layers' active banks (enable, interlace, size, owner, visible window)
   * - ``i_scoef_wr``
     - in
     - ``scoef_wr[2]``, write-back's coefficient writes with the copy in ``bank``
   * - ``i_copy_busy``
     - in
     - write-back's table copy running (``COMMIT_STATUS`` bit 10), ``o_wb_copy_busy`` of ``mdp_regs``
   * - ``i_frame_start``, ``i_frame_field``
     - in
     - ``frame_start``, ``frame_field`` of both outputs
   * - ``i_start``
     - in
     - ``wb_start``, the ``START`` pulse
   * - ``i_blend_valid``, ``i_blend_ready``, ``i_blend_beat``
     - in
     - both blender streams, observed only
   * - ``i_layer_valid``, ``i_layer_beat``, ``o_layer_ready``
     - in, in, out
     - the four layer streams, with one ready per layer
   * - ``i_qos_write``
     - in
     - ``qos_write``
   * - ``o_aw*``, ``i_awready``, ``o_w*``, ``i_wready``, ``i_b*``, ``o_bready``
     - both
     - the AXI write channels of ``mdp_top``
   * - ``o_busy``, ``o_done``, ``o_overflow``, ``o_error``, ``o_skip``
     - out
     - ``i_wb_busy`` (level) and the event pulses of ``mdp_regs``

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``mdp_wb_ctrl.sv``
     - frame states (idle, receiving, waiting for field 1, draining, abandoning), bank latch, sizes, events
   * - ``mdp_wb_source.sv``
     - source select, beat register, 24-beat input FIFO, overflow and field-end detection
   * - ``mdp_wb_crop.sv``
     - the direct path's crop to W x H
   * - ``mdp_wb_widen.sv``
     - two-pixel beats packed into the scaler's eight-pixel beats
   * - ``mdp_wb_down.sv``
     - 4:2:2 and 4:2:0 chroma downsampling, with the pair sums of an even row in a 1920 x 26 ``mdp_ram_1p``
   * - ``mdp_wb_pack.sv``
     - byte layout of every format, one 32-byte word per plane, row and field addresses, burst lengths
   * - ``mdp_wb_fifo.sv``
     - the write FIFO: 256 x 289 words (data, strobes, last) and 256 x 29 burst records, both ``mdp_ram_1r1w``
   * - ``mdp_wb_axi.sv``
     - AW, W and B, the 64-write limit, the idle gap and the protocol assertions

``i_copy_busy`` rises in the cycle after a write-back commit and falls after the copy's last phase
write, so it alone refuses a frame start during a copy. An assertion in ``mdp_wb_ctrl`` checks that every
phase write comes while it is high. The bank of the latest phase write is the copy that the next frame
latches.

A frame starts in the cycle after the accepted frame start. In that cycle the units are cleared and the
source is already captured, because a blender may hand over a beat there. The scaler's own instance
restarts for field 1 once field 0 has been both read and delivered, and the rest of a field is dropped
when the scaler delivers its last row before reading every source row. The input FIFO covers the
scaler's setup at a frame or field start (about 18 cycles) at the blender's full rate.

The packer builds one word per plane and hands it to the write FIFO through one write port, luma first.
At the first word of a burst it reserves the burst's slots and writes a burst record, so the words of a
burst lie together even when the luma and chroma bursts interleave. A record reaches AW only when none
of its words is still to be written, and its words are released to W at the AW handshake. An abandoned
frame stops both the reservations and AW. Once every burst that reached AW has its data sent and its
response back, the FIFO is emptied.

``mdp_wb_axi`` matches B responses to bursts by count. It keeps the bursts whose last beat has gone and
that wait for a response, and the bursts answered early whose last beat has not gone yet. A response
while no sent burst waits is early: it answers the oldest burst still sending, is reported as an error
and leaves that burst's last beat uncounted. No AW is presented while an early-answered burst still
sends, which keeps both counts within the 64-write limit, and the master is idle only once they are zero.

Monitor
=======

``mdp_mon`` runs on the port clock of its output and reads the port pins (``o_vp_data``, ``o_vp_field``)
together with the taps of ``mdp_vp``: the settings in force (``o_port_cfg``), the frame pulse at line 0
pair 0, the active flag, the line and the pair. All of them are registered in the output stage, so they
line up with the pins in every cycle. The first pair of a frame latches the monitor settings and the last
active line and pair. The frame stays open until that last pair, and a frame pulse or an idle port
while it is open cuts it.

.. list-table::
   :header-rows: 1

   * - Port cycle after the pair
     - Step
   * - 1
     - taps and pins registered, settings latched at the frame pulse
   * - 2
     - region test per pixel, start and last flags
   * - 3
     - data term of the CRC (``mdp_mon_crc``)
   * - 4
     - state update
   * - 5
     - final complement
   * - 6
     - compare with ``CRC_EXPECT`` and with the previous result of the parity
   * - 7
     - run count, frozen decision, result sent on ``mdp_word_sync``

The crossing captures the result on the core side, so ``CRC_RESULTk`` changes about 7 port clocks plus
4 core clocks after the last active pair, well inside the specified bound. A result that finds the
crossing busy is dropped, which happens only while the crossing is held in reset. One result per frame
leaves the crossing idle long before the next one.

The CRC takes zero, four or eight bytes per clock. The bit-serial reflected update is linear, so
eight bytes advance the state as S' = A8 S xor B8 D, with D the 64 bits of the pair, left pixel first.
Constant functions build A4, A8, B4 and B8 at elaboration by running the serial update on unit vectors.
The data term B D has no feedback and takes its own stage. The loop keeps only A S xor the registered
data term, at most 33 inputs per bit, with a multiplexer for the start value and the byte count.

Starvation
==========

``mdp_pbuf`` flags a plane as starved when its ring is empty, its consumer has room, and the plane still
has bursts to issue or reserved words that have not been released. The flag stays low while a read of the
plane is in the command, RAM data or push register, since its words are the consumer's from the grant but
the consumer's room counts them only once they are pushed. The buffer sees a beat only when the fetch
pushes it, two cycles after its R handshake, so the flag stays high for up to five cycles after the RLAST
that fully delivers a frame, while the last burst crosses the response registers, the staging queue and
the RAM write. The interface specification allows no such cycles, and ``memory_starve_delivered`` is a
listed known failure until the buffer is told of each beat in the fetch's R register.

``mdp_mon_starve`` keeps the flag to real shortfalls. It counts the words pushed to each plane's consumer
since the layer's start or hit, and passes the flag only once that count has reached ``LOW`` (and at
least one word). ``LOW`` is latched at the layer's start, like the ring's own thresholds, so a commit
that changes only the thresholds takes effect at the next frame start. The count stops there, so it
never exceeds ``LOW`` plus one grant. It then ORs the planes of each layer, and ``mdp_regs_status``
counts the rising edges.

Crossings
=========

Every crossing goes through ``mdp_sync``, ``mdp_pulse_sync``, ``mdp_word_sync``, ``mdp_reset_sync`` or
``mdp_afifo``.
``mdp_reset_sync`` sets a busy flag in a domain on every reset of that domain and holds the crossing logic
of both sides while either side's flag is seen, whatever the length of the reset. A side that is held
toggles a tick once per round trip through the other side. The reset side clears its flag after it has
counted three changes of the other side's tick, sampled once its own synchronizers have refilled after
the reset. Each counted change was made at a held edge of the other side after the reset, so an echo left
from an earlier reset is never taken as an acknowledgement, and the third change lies after any short
release that the other side shows while its copy of the flag catches up. The reset side is released only
when the other side no longer sees its flag, so the other side always runs first and neither side is held
again without a new reset of either side. A single reset holds the crossing for about 11 clocks of each
domain (19 clocks at equal clocks).

``mdp_pulse_sync`` uses a four-phase request and acknowledge, so a reset only ever lowers a request and never
makes a pulse.

``mdp_word_sync`` carries a word with such a pulse. Its source register is loaded only while the crossing
is idle and has no reset, so a source reset in mid-transfer cannot change a word the other side may be
sampling. The destination captures the word at the pulse and shows it on ``o_dst_word`` with
``o_dst_valid`` from the next cycle, one clock later than the pulse alone. The source sees the crossing
busy until the acknowledge has come back. The port's settings, its line events, its
underflow counts and the monitor's results each cross in their own ``mdp_word_sync``, and no register
outside a wrapper is read by another clock. A word in flight when either side is reset is delivered or
dropped, but never changed or delivered twice.
