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
     - 2
     - range mapping and the color matrix of a video layer at two pixels per beat
   * - ``mdp_unpack``
     - ``mdp_unpack*.sv``, ``mdp_csc_upsample.sv``
     - 2 (4 when the video layers exist)
     - byte alignment, format decoding, CLUT, chroma upsampling for the video layers at eight pixels per beat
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

The video layers' scaler (``mdp_scale``), write-back (``mdp_wb``) and the monitor (``mdp_mon``) are not
built yet. ``mdp_top`` leaves their inputs idle.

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
two stages (a multiply by ``Y_RANGE`` + 9 or ``UV_RANGE`` + 9, then the rounding, shift and clamp) and is
applied only to YUV formats. The matrix is ``mdp_post_matrix``, four stages. The beats enter against
credits of an eight-beat output FIFO, so ``o_ready`` depends only on registers and a beat leaves seven
cycles after it was taken. Alpha, the valid bits, the flags and the premultiplied flag pass beside the
pixels unchanged, and invalid pixels leave as zero.

The output stage (``mdp_layer_out``) then aligns the pairs to the screen and fills after a hit, as in a
graphics layer. A layer start flushes every stage, so nothing of an older frame or epoch passes it.

Pulses and banks
================

``mdp_regs`` updates an active bank in the cycle after its commit. ``o_port_cfg_send`` and the
``o_layer_start`` pulses of layers that a commit released, moved or re-ringed come in that same cycle. The
frame start of an output comes two cycles after the last table write of its commit, or two cycles after
the commit-line event when nothing was copied. The layer starts of the output's layers come in the same
cycle as its frame start, with the field parity.

A layer start advances the layer's epoch and empties its rings. The fetch walks a new frame only when the
start comes with a frame start of the layer's owner (or write-back's start), so a release or a move empties
the rings without fetching.

The blender, post and the port writer latch their banks at the frame start and take no transfer in the
frame-start cycle, so anything still in flight from the previous frame is dropped there.

Memory side
===========

The fetch reserves ring space for a burst when it issues it and passes the returned beats to the buffer
with their plane. A burst is published when its last beat arrives without error. Stale bursts of older
epochs are counted per layer and dropped when they return, and a layer issues nothing after its epoch
advances until they have all returned. ``RREADY`` is high while the staging queue of eight beats has room
for three more.

Read grants go round robin to planes whose consumer has room for two words. A plane is granted again only
after its room signal has seen the previous push, so a single plane gets at most 64 bytes per four cycles,
and all planes together 32 bytes per cycle.

Port
====

The port writer keeps two lines of ``HACT/2`` words in single-port RAMs and sends each complete line into a
64-word async FIFO, preceded by one header word with the line's tag, the start-of-frame bit and the field.
The port takes a line only if its header is at the FIFO head at the line's first active pair. The
free-running active-line count steps once per line, at the first pair of a missed line or the last pair
of a shown line, and crosses to the core in gray code.

Crossings
=========

Every crossing goes through ``mdp_sync``, ``mdp_pulse_sync``, ``mdp_reset_sync`` or ``mdp_afifo``.
``mdp_reset_sync`` latches each domain's reset and holds it until the other domain has echoed it, so both
sides' crossing logic is held in reset together after a reset of either side, whatever its length.
``mdp_pulse_sync`` uses a four-phase request and acknowledge, so a reset only ever lowers a request and never
makes a pulse.
