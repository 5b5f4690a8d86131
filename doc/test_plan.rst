=========
Test plan
=========

The block is verified by unit testbenches for the hardest units and by the top-level C++ harness, which
checks every port against the transaction-level reference model. Both are written from the interface
specification. The project's test list names every test that runs today, and the design review table names
the tests that cover each review finding. This plan describes the top-level tests of the video layers and
lists the cases that no test reaches yet.

Video layers at the top level
=============================

These tests run the video layers through ``mdp_top`` and check every frame of both ports against the
model. The random and error seeds (``top_random_*``, ``top_errors_*``) also place video layers of every
video format and a few RGB formats, scaled and unscaled, with both chroma modes, range mapping, layer
matrices and random coefficient tables, partly or wholly off screen, and the error seeds add rejected
video-layer programs and read errors on video planes.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Check
   * - ``top_uc1_video``
     - Use case 1: port 0 at 3840 wide with two full-width ARGB8888 layers and NV12 upscaled 2x on V0,
       port 1 at 1920 wide with YUY2 scaled from 1440 on V1, 9 GB/s, 300 to 1,500 ns, a 4 us stall every
       8 lines
     - zero underflow pixels, 10 frames of port 0 and both ports bit-exact
   * - ``top_dr7_downscale_half``
     - 3840-wide NV12 downscaled by 1/2 on a 4K60 line (DR-7)
     - zero underflow pixels, bit-exact
   * - ``top_dr18_quarter_budget``
     - 3840-wide NV12 downscaled by 1/4 at ``LINE_BUDGET`` 1,920, then 1,919 (DR-18)
     - the first runs without underflow, the second is rejected with rule 7 and the first stays shown
   * - ``top_dr8_nv12_odd``, ``top_dr8_nv21_odd``
     - Odd crop origins, widths and heights, both chroma modes, unscaled and scaled (DR-8)
     - bit-exact
   * - ``top_video_corner_edges``
     - A scaled layer ending at the right and bottom edges, then across each edge and corner
     - derived source rectangle and phases against the formulas, bit-exact
   * - ``top_video_corner_interlaced``
     - Scaled layers on an interlaced output whose two fields have an odd line total
     - bit-exact fields, field 1 half a step lower
   * - ``top_video_bus_errors``, ``top_video_bus_errors_unscaled``
     - Read errors on the luma and chroma planes, on random beats and on a burst's last beat
     - fill to the end of the frame, the other layers bit-exact, the next frame whole
   * - ``top_video_realloc``, ``top_video_realloc_unscaled``
     - Rings moved between planes at commits while the old holder has failing bursts in flight (DR-3)
     - the receiving layer bit-exact and without underflow from the first frame after the commit
   * - ``top_video_reject``
     - Twelve programs that break a video-layer checker rule, committed over running video layers
     - each rejected with the model's ``REJECT_CAUSE``, the shown frames unchanged
   * - ``uc3_ffmpeg``
     - NV12, NV21, UYVY, YUY2 and P010 surfaces converted with the BT.709 limited-range matrix
     - within 2 LSB at 8 bits of ffmpeg's conversion of the same surfaces

For ``uc3_ffmpeg`` you need the Debian package ffmpeg. Its scale filter is run with ``in_h_chr_pos=0``
and ``in_v_chr_pos=0`` (chroma on the even luma columns and rows) and ``flags=bilinear`` with
``full_chroma_int`` and ``full_chroma_inp``, which matches linear chroma interpolation. Because swscale
moves a filter that reaches past the bottom edge instead of repeating the last chroma row, the 4:2:0
surfaces are given to ffmpeg with their last rows repeated, and only the surface's own rows are compared.
The port's 10-bit values are rounded to 8 bits.

Formal proofs
=============

The proofs in ``dv/formal`` cover what random simulation reaches least easily: order and exactly-once
delivery through the FIFOs and the staging queue, exact flags, the clock crossings under every clock ratio
and reset sequence, and the limits and handshakes of the write-back AXI master. Each proof reads the RTL
with read_slang, as ``make elab`` does, together with a harness (``formal_<name>.sv``) that drives the
unit's inputs freely within the stated assumptions. The harness states each property as an immediate
assertion or as a clocked ``assert property`` of one expression, since Yosys takes no other form. The same
properties are written as concurrent assertions at the end of each module, so every Verilator test checks
them as well.

You run every proof with ``make formal``, one proof with ``make formal PROOF=afifo`` and one task of it
with ``make formal PROOF=afifo:first_reset``. Two proofs run at once, each task on one core. A run goes to
``build/formal/<name>_<task>``, and ``make formal`` fails when a proof fails, ends with an error, is left
undecided or runs past 400 seconds. The test list runs every task, with one entry per task for the
proofs that have a failing task.

Data are checked without a scoreboard. The harness lets the solver tag any one word, counts the words
ahead of it and checks that it leaves in its turn with its own value. Since the units never look at the
data, one tagged word of free value covers every word (the staging queue carries the tag in one data bit).
The two-clock proofs run in the multiclock mode of SymbiYosys, where each clock is a free input, so every
clock ratio and phase is covered. Their harnesses sample each domain at its rising edges on a global clock,
and two of them read the crossing's own hold signals (``wr_xrst_n``, ``src_xrst_n`` and so on), which the
proof script ties to harness inputs after flattening. The ring proof reads the ring's pointers in the same
way, so that induction can relate them to its reference.

.. list-table::
   :header-rows: 1

   * - Proof
     - Module and size
     - Property
     - Engine
     - Depth
     - Run time
     - Result
   * - ``fifo``, tasks ``depth3`` and ``depth4``
     - ``mdp_fifo``, WIDTH 4, DEPTH 3 and 4
     - ``o_valid``, ``o_ready`` and ``o_level`` follow the count of accepted words, so no word is taken
       when full or given when empty; the tagged word stays queued and leaves in its turn with its value
     - abc pdr
     - full
     - 1 s each
     - proved
   * - ``afifo``, task ``first_reset``
     - ``mdp_afifo``, WIDTH 1, DEPTH 4, reset of both sides at the start
     - never more than DEPTH words; ``o_rd_valid`` only with a word and ``o_wr_ready`` only with room; both
       flags and levels exact once the other side's pointer has been still for three edges of the
       receiving clock; the tagged word in order
     - abc pdr
     - full
     - 154 s
     - proved
   * - ``afifo``, task ``any_reset``
     - as above, resets of either side at any time
     - the same except the exact flags, checked once both sides have run since the last hold of either
     - abc pdr
     - counterexample at step 41
     - 3 s
     - fails (known failure)
   * - ``pulse_sync``, task ``first_reset``
     - ``mdp_pulse_sync``, reset of both sides at the start
     - a destination pulse only for a source pulse; every pulse delivered exactly once, by the third
       destination edge after the source edge that took it; a new pulse taken only after delivery
     - abc pdr
     - full
     - 4 s
     - proved
   * - ``pulse_sync``, task ``any_reset``
     - as above, resets of either side at any time
     - no pulse without a pulse that may still arrive; a pulse taken with nothing pending and no hold of
       either side until delivery is delivered once, within the same bound
     - abc pdr
     - counterexample at step 38
     - 1 s
     - fails (known failure)
   * - ``reset_sync``, task ``reset_seen``
     - ``mdp_reset_sync``
     - a reset of either domain holds the other side by its third edge, and its own side is not released
       before that hold
     - abc pdr
     - full
     - 1 s
     - proved
   * - ``reset_sync``, task ``hold_shared``
     - ``mdp_reset_sync``
     - every hold of a side that follows a release is followed by a hold of the other side before the
       first side is released again
     - abc pdr
     - counterexample at step 32
     - 1 s
     - fails (known failure)
   * - ``pbuf_ring``
     - ``mdp_pbuf_ring``, package sizes
     - data level and free space within the ring; beats written at consecutive words of their own ring
       from its base, reads likewise; unread words never more than the ring holds
     - smtbmc yices, k-induction
     - full
     - 65 s
     - proved
   * - ``pbuf_stage``, tasks ``depth3`` and ``depth4``
     - ``mdp_pbuf_stage``, DEPTH 3 and 4
     - the count follows pushes and takes; the tagged beat is written exactly once, with its plane,
       address, publish flag and burst, marked dead if its plane was flushed, after every older beat of
       its plane and within DEPTH takes
     - abc pdr
     - full
     - 12 s and 30 s
     - proved
   * - ``wb_axi``, task ``legal_slave``
     - ``mdp_wb_axi``
     - ``AWVALID``, ``WVALID`` and ``BREADY`` low in reset; at most 64 writes from the AW handshake to the
       response, counting the AW presented; AW and W held while stalled; AW carries the burst taken, one
       at a time, and its words are released at the AW handshake with its ``AWLEN``; fixed AW fields;
       no W during the idle gap; ``o_error`` only for a counted error response
     - abc pdr
     - full
     - 27 s
     - proved
   * - ``wb_axi``, task ``stray_response``
     - ``mdp_wb_axi``, any B response
     - a B response with no write past its AW handshake is ignored
     - abc pdr
     - counterexample at step 4
     - 1 s
     - fails (known failure)

The harnesses assume what the neighbouring units guarantee, and those guarantees are checked by
assertions in simulation. The ring proof assumes that a ring is loaded only with a flush and with a ring
that the checker accepts, that reservations fit the free space, that beats arrive only for reserved words
and are published after they arrive, that grants stay within the data level and that each grant is
released in the next cycle. The staging queue proof assumes that the buffer takes only a staged beat and
pushes only into room and never into a plane flushed in the same cycle. The write-back proof assumes that
a word is held until it is taken and, in ``legal_slave``, that the slave responds only to writes past
their AW handshake.

The failing tasks are kept in the suite and listed as known failures. The whole set takes about 2.7
minutes with ``make formal`` on two cores. In ``reset_sync:hold_shared``, resets
of one domain a few cycles apart can leave one side held again after it was released while the other
side runs on. In ``afifo:any_reset`` this lets the read side take a word that the write side has
discarded, after which the two pointers disagree. In ``pulse_sync:any_reset`` it lets a stale acknowledge
free a later request, so a pulse taken about ten clocks after the last reset is never delivered. In
``wb_axi:stray_response`` a B response that arrives while the first AW waits for ``AWREADY`` is counted.

``mdp_fetch`` and ``mdp_pbuf`` as a whole are not proved: the 4 KB and surface window rules, the
128-read limit and one ID per layer are checked by their simulation assertions and the memory unit tests
only. ``WLAST`` is passed through from the write FIFO, so it is checked by the simulation assertion of
``mdp_wb_axi`` and not by the proof.

Cases not reached yet
=====================

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - An early read and a late start injected into the top-level harness
     - the harness's checks on a port's first frame fire
