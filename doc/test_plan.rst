=========
Test plan
=========

The block is verified by unit testbenches for the hardest units and by the top-level C++ harness, which
checks every port against the transaction-level reference model. Both are written from the interface
specification. The project's test list names every test that runs today, and the design review table names
the tests that cover each review finding. This plan describes the top-level tests of the video layers, the
harness's rules for port starts and table contents, the mutants that show the tests catching RTL faults,
the probes that show the harness's own checks firing, use case 2 (containment), the resets, the formal
proofs and the coverage that the suite reaches, and lists the cases that no test reaches yet.

The unit testbenches of the scaler, the color converter and write-back take their expected values from
the transaction-level reference model (``dv/tb/model``) itself. The testbenches of the blender, the post
unit, the monitor, the unpacker and the register file use models of their own (``blend_model.h``,
``post_model.h``, ``mon_model.h``, ``unpack_model.py`` and ``tb_regs_ref.sv`` in their folders of
``dv/unit``). These are separate implementations of the same sections of the interface specification.
They share no code with the reference model and are not compared with it. Each of these units also runs
at the top level, where every frame and register read is checked against the reference model.

Running the suite
=================

``make test`` runs every entry of the test list in parallel, and ``make ci`` runs them once on coverage
builds and then ``make coverage``. The README, section Measured results, gives the time of ``make ci``. In
the last run (25.1 minutes of wall time, on 8 cores shared with four layouts), the 147 top-level entries took
52.7 minutes of CPU, the 35 mutant entries 27.6, since each mutant builds its own testbench, the 55 proof
entries 30.7, the other 341 entries 28.9 and the build of the top-level testbench 8.5. The background test writes only
the gamma entries that the background looks up, the random test counts each program's frames on both
ports from the same cycle, and the ten settled error seeds run only in their own entries. To keep the time
down, each random seed runs 4 programs and each error seed 8 rounds, where 6 and 12 ran before the video
layers were added.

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
   * - ``top_video_commit_lead``
     - A program change at the commit line of a 598x4 output with 324-pair lines and five lines of lead,
       where V0 becomes ARGB8888 921x3 scaled to 622x5 and the memory answers at 800 ns
     - zero underflow pixels from the first frame after the commit, bit-exact
   * - ``top_lead_rule_met``
     - The same change with a scaler table copy on six lines of lead, at the largest memory latency (in
       steps of 10 ns) at which the lead meets the rule of the interface specification, section Frame
       start (380 ns, 4 cycles of margin)
     - the rule met at the commit by the harness's own figure, zero underflow pixels in the first frame
       and the three after it, bit-exact
   * - ``top_lead_rule_short``
     - The same change with a gamma copy on five lines of lead at 800 ns, 1,245 cycles short of the rule
     - underflow in the first frame (598 pixels) with exact timing and pixel count and the model's pixels
       before it on every line, then three frames bit-exact without underflow
   * - ``uc3_ffmpeg``
     - NV12, NV21, UYVY, YUY2 and P010 surfaces on V0 converted with the BT.709 limited-range matrix
     - within 2 LSB at 8 bits of ffmpeg's conversion of the same surfaces
   * - ``uc3_ffmpeg_rgb``
     - Surfaces of random bytes in ARGB8888, ABGR8888, RGBA8888, BGRA8888, RGB888, RGB565, ARGB1555 and
       ARGB2101010 on V0 and on G0, and INDEX8 with a random CLUT on G0
     - within 2 LSB at 8 bits of ffmpeg's conversion of the same surfaces
   * - ``uc3_ffmpeg_argb4444``
     - ARGB4444 surfaces of random bytes on V0 and on G0
     - within 2 LSB at 8 bits of ffmpeg's conversion of the same surfaces (fails, see below)

The lead rule is sufficient but not tight for the AXI model. The rule assumes that the memory returns
every other plane's data before the layer's own and that the read limit binds, while the model
interleaves IDs at random. In the scene of ``top_lead_rule_short``, run once at each of four to six lines
of lead and latencies from 100 to 2,000 ns (``+lead=N +latency_ns=L``), no run that fell short of the rule
by less than 1,000 cycles showed underflow, and every run short by more than 1,300 cycles did.

For the ``uc3_ffmpeg`` tests you need the Debian package ffmpeg. For the YUV formats its scale filter is
run with ``in_h_chr_pos=0`` and ``in_v_chr_pos=0`` (chroma on the even luma columns and rows) and
``flags=bilinear`` with ``full_chroma_int`` and ``full_chroma_inp``, which matches linear chroma
interpolation. Because swscale moves a filter that reaches past the bottom edge instead of repeating the
last chroma row, the 4:2:0 surfaces are given to ffmpeg with their last rows repeated, and only the
surface's own rows are compared. The port's 10-bit values are rounded to 8 bits.

Every format of the interface specification is compared with ffmpeg. Each capture runs one layer alone
over the whole output, unscaled, with global alpha 255 and straight color, so the port shows the layer's
color and neither the pixel's alpha nor the background reaches it. The alpha components themselves are
therefore not compared with ffmpeg. The formats are read by ffmpeg's rawvideo demuxer as follows.

.. list-table::
   :header-rows: 1

   * - Format
     - ffmpeg pixel format
     - Layers
   * - NV12, NV21, UYVY, YUY2, P010
     - ``nv12``, ``nv21``, ``uyvy422``, ``yuyv422``, ``p010le``
     - V0
   * - ARGB8888, ABGR8888, RGBA8888, BGRA8888
     - ``bgra``, ``rgba``, ``abgr``, ``argb`` (byte order in memory)
     - V0, G0
   * - RGB888
     - ``bgr24``
     - V0, G0
   * - RGB565
     - ``rgb565le``
     - V0, G0
   * - ARGB1555
     - ``rgb555le``, which ignores bit 15
     - V0, G0
   * - ARGB4444
     - ``rgb444le``, which ignores bits 15 to 12
     - V0, G0
   * - ARGB2101010
     - ``x2rgb10le``, which ignores bits 31 and 30
     - V0, G0
   * - INDEX8
     - ``pal8``, with the layer's CLUT after the indices as 256 words 0xFFRRGGBB
     - G0

For the RGB formats the scale filter only converts to ``rgb24``. Because the port's 10-bit value is
rounded to 8 bits as (v + 2) >> 2, an 8-bit component from 128 to 254 reaches the comparison 1 LSB above
its surface value, so the 8-bit formats show 1 LSB where the unpacking is exact.

``uc3_ffmpeg_argb4444`` does not meet the requirement and is listed as a known failure. The interface
specification widens a 4-bit component by replication (15 gives 255), while ffmpeg widens ``rgb444le`` by
a shift (15 gives 240). The port matches the specification and the model, and is therefore up to 15 LSB
away from ffmpeg.

Rotation
========

Rotation is tested at every level. The unit tests feed each unit what its neighbours would give it under
the interface specification, section Rotation, and take their expected values from references of their
own. The top-level tests check every frame, capture and read request against the reference model, whose
rotated layer reads the tiled surface through a view of the rotated image and then runs the unrotated path.
The model's own tests check that view against the textbook rotation of an unrotated surface.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - Case and target
   * - ``top_rot_uc1``, ``top_rot_uc1_swapped``
     - The acceptance mix: port 0 on the 3840-wide CEA-861 line for 16 active lines with G0 full-width
       ARGB8888 rotated 90 degrees (3,840 source rows) and V0 NV12 rotated 270 degrees and upscaled 2x
       (1,920 source rows), port 1 on a 1920-wide line with G1 RGB565 rotated 270 degrees, under the use
       case 1 memory; then every direction swapped. Zero underflow pixels, 4 frames of port 0 and 2 of
       port 1 bit-exact, every AR a whole tile of its window.
   * - ``top_rot_uc1_odd_crop``
     - The same mix with an odd ``CROP_X`` on G0, accepted at its real fetch budget and run with zero
       underflow pixels (DR-31).
   * - ``top_rot_quarter``
     - NV12 rotated and downscaled 1/4 vertically on a 4K60 line, rings sized by the stall-cover rule
       (three luma and two chroma strips), under the use case 1 memory, zero underflow pixels (DR-32).
   * - ``top_rot_interlaced``, ``top_rot_interlaced_scaled``
     - NV12 rotated in interlaced output with an odd line total, unscaled and upscaled 2x, 6 fields
       bit-exact (DR-30).
   * - ``top_rot_wb_argb``, ``top_rot_wb_nv12``
     - Write-back storing a rotated ARGB8888 or NV12 layer, scaled and unscaled, in both directions, every
       byte equal to the model.
   * - ``top_rot_odd_edges``, ``top_rot_tile_rows``, ``top_rot_nv12_odd``, ``top_rot_nv21_odd``,
       ``top_rot_p010_odd``, ``top_rot_index8``
     - One-pass edge strips from an odd ``CROP_X`` or ``CROP_W``, crop rows off the tile rows at both
       ends, the 4:2:0 formats with an odd crop origin and width, INDEX8 with its CLUT.
   * - ``top_rot_scaled_edge``, ``top_rot_clipped``
     - A rotated scaled layer ending exactly at the screen edge, and rotated layers clipped at each of the
       four edges and wholly off screen (which fetch nothing).
   * - ``top_rot_field_fetch``
     - ``FIELD_FETCH`` on a rotated layer in interlaced output with an odd crop origin, so that each field
       releases a first or last strip unread.
   * - ``top_rot_last_beat``, ``top_rot_commit_in_flight``, ``top_rot_stall_mid_strip``
     - An AXI error on a tile's last beat (fill from no later than the first lost pixel to the end of the
       frame, exact from the next frame), a commit that turns rotation on and moves rings while the old
       epoch's bursts are in flight, and a frame start in the middle of a strip.
   * - ``top_rot_unshown``, ``top_rot_move_beside``, ``top_rot_random_layers``
     - Rotated programs in banks that are not shown, a layer moved between the outputs beside a rotated
       layer, and random rotated graphics and video layers on both outputs.
   * - ``top_rot_rule_*`` (8 entries)
     - Rules 4, 5, 6, 7, 8, 12 and 13 of a rotated layer, each rejected at its boundary with exactly its
       cause bits and committed one step inside, the expected bits computed from the rule text and
       compared with the model's verdict.
   * - ``top_random_*``, ``top_errors_*``
     - The random and error seeds draw rotated layers in some programs, with every rule of use case 2,
       the window rule of tiled planes included. The error seeds also break rules 5, 12 and 13 among
       their rejected programs.
   * - ``regs_rot_rules``, ``regs_rot_derived``, ``regs_rot_random``
     - The checker's rotated rules at their boundaries, and the rotated crop and strip walk of both
       planes against the register file testbench's reference.
   * - ``fetch_agen_strip_*``, ``fetch_io_paths``
     - The address generator's strip walk over 1,000 frames a seed against a reference of the walk, and a
       check that no input of ``mdp_fetch`` reaches an output without a register, except the two gates
       given in the implementation guide.
   * - ``memory_rot_*`` (12 entries)
     - Fetch and buffer together: passes of every element size and both directions, head and tail words
       dropped, ``FIELD_FETCH`` with skipped strips, a ring of exactly two strips, a frame start in mid
       strip, a hit on a tile's last beat, a commit in flight, full rate with interleaved IDs, starvation
       on a tile not yet arrived, and random rotated traffic.
   * - ``unpack_g_rot_*``, ``unpack_v_rot_*``, ``layer_rotated``
     - Every rotatable format on graphics and video unpackers from passes built from tiled surfaces,
       against the rotated image of the specification, and a rotated graphics layer as a whole with hits
       and restarts.
   * - ``model_formats``, ``model_rules``
     - The model's rotation against the textbook rotation, tiled addresses and strip walks computed by
       hand, the rotated rules, and the chroma of the rotated image.

Port starts and table contents
==============================

The specification fixes the commit point of an enabled output by its active ``ENABLE`` alone, counts the
port's running level only while the bank is disabled, and gives the exact
cycles of the table copies, ``COMMIT`` and the frame start (the interface specification, sections Commit
point and Table copies). ``regs_go_windows`` checks these rules cycle by cycle at the register file. Its
reference gives every commit point from the active ``ENABLE`` and the events that the testbench pulses,
and every copy, ``COMMIT`` and frame start from the copy rules. It lands a GO's verdict at every cycle
across these windows:

- an enabling commit (the GO written from the commit's own cycle onward, which covers the settings
  being sent in the next cycle) up to and past the first commit-line event, with the port's running level
  reaching the core one cycle after that event;
- the start of a port reset, its release and the first commit line after it;
- the last cycle of the CLUT and gamma copies of an idle output, of the gamma copy of an enabled output
  (its commit-line event moved across it) and of a video layer's scaler copy under write-back, and an idle
  output that commits while another output's copy runs.

The top-level harness follows the same rules. The model keeps the table copies of every commit (written
state, restarts and owner), so the harness knows the cycle in which an owner's copies end and no longer
defers a commit point for them. A disabled output and write-back commit in the cycle their verdict turns
ready, also while their copies run, unless the port of the disabled output still runs, as after a core
reset, and an enabled output commits only at its commit-line events, also while its port starts or is
held in reset.

The harness places a commit-line event exactly when the test watches the output's frame interrupt
(``FRAMEk`` alone enabled). The frame start follows the event by two cycles, or in the cycle after the
owner's copies end, and ``o_irq`` rises in the cycle after the frame start (the interface specification,
sections Table copies and Interrupts). The harness tries every cycle that the event's crossing allows,
keeps the one whose predicted frame start matches ``o_irq``, and carries out the commit point there.
Accesses that complete while an event is on its way are held and applied on either side of it by their
completion cycle. When a test watches ``COMMITk`` instead, the harness checks that every ``COMMIT`` is
raised in the cycle the copy rules give. Without the frame interrupt the harness places a starting port's
first event from the port's levels, to within the crossing's latency, and reports an error when a GO
would commit at some of those cycles and not at others.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Check
   * - ``top_start_go_window``
     - GO and a shadow write at 27 offsets from two cycles before the commit that starts an idle port to
       past its first commit-line event
     - the first event placed exactly, no commit there, the GO committed at the second commit line, every
       frame against the model
   * - ``top_start_reset_window``
     - GO whose verdict turns ready during a port reset, across its release and from 10 cycles before to
       260 cycles after the first commit-line event after it
     - a verdict ready by that event commits there and a later one at the next commit line, with at least
       one of each within 12 cycles of the event, every frame against the model
   * - ``top_start_copy_window``
     - A second GO ready at every cycle from six before to six after the last cycle of the copies of a
       disabled output (gamma) and of write-back (scaler)
     - the commit in the copy's last cycle or earlier restarts it and shares its ``COMMIT``, a later one
       raises its own, each ``COMMIT`` in the cycle the copy rules give
   * - ``top_start_go_pending``
     - Port 0 started on a 1080p line, whose first sync comes 1,004 pairs into the commit line, with GO
       and two shadow writes after the enabling commit, then GO written in the last cycles of a port reset
     - where every access landed, GO still pending when the first sync shows, every frame against the
       model, the GO and the writes committed together at the next commit line

When a commit-line event comes while the previous event's frame start still waits for the output's
copies, both frame starts come in one cycle (the interface specification, section Table copies), and the
harness takes them as one. The earlier frame is never composed, its start counts once in
``FRAME_COUNT``, and ``COMMIT`` is due only when the restarted copies end.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Check
   * - ``top_lead_commit_during_copy``
     - Two commits of output 0 back to back, twice. The first shortens the frame to 830 cycles and copies
       a gamma table. The second, written 150 cycles after the first commit line, restores the long frame
       and changes the background and 16 CLUT entries, and commits at the next commit line, which comes
       while the gamma copy runs.
     - ``COMMIT0`` still clear 1,301 cycles after the first event and set after the copies, the frame
       between the events shown in the underflow color, the gamma copy restarted from entry 0, the shared
       frame's first read 6 and 7 cycles after the frame start that the model gives, and the frames of
       the second set bit-exact without underflow

Table entries are undefined from power-up until written. The model marks the entries written and
carries the marks into the active copies at each commit. A frame or write-back result that needs an
unwritten entry (a CLUT index in a layer's source rectangle, a scaler phase in use, a gamma entry) is
reported by the harness as an error of the test, so every test writes the tables it uses. The model
counts every CLUT index of a layer's source rectangle and every scaler phase of its window as used, even
where a key, a zero alpha or a fill hides the pixel, so tests write whole tables. As the interface
specification, section Checker rules, gives, a layer with an undefined format code uses no plane in the
model and in the register file testbench's reference, so it passes rules 4 to 7, 10, 11 and 13
(``regs_undefined_fmt``).

The harness is stricter than the specification in two bounds. It expects a commit-line event in the core
within 64 cycles of its estimate, where the specification allows 16 port clocks plus 16 core clocks
(about 102 core cycles at the 12 ns port clocks of the random tests). It also bounds the first frame start
after a port start or restart by the end of the copies, without the one or two cycles that the
specification adds. A design that is slower but within the specification could fail these checks, though
no test shows such a case. ``top_start_reset_window`` places its GO ten cycles apart around the first
commit-line event after the reset, not at every cycle.

Mutants
=======

The mutant table (``dv/mutants/mutants.tsv``) lists 35 deliberate test bugs in the RTL. Each row replaces
one line of one RTL file and names the test that must fail on the changed design. The rows never change
the shipped files. ``make mutants`` applies each row to its own copy of the tree under ``build/mutants/``
and runs the row's test there.

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - name of the row (``m01`` upward), never reused
   * - ``file``, ``line``
     - RTL file and line that the row changes
   * - ``old``, ``new``
     - text of the line in the design and in the mutant
   * - ``kind``
     - ``control`` or ``data``, as the draw classed the line
   * - ``test``
     - test of the test list that must kill the mutant
   * - ``status``
     - outcome of the last full run: ``killed by`` and the test, or ``equivalent:`` or ``waived:`` and
       the reason

Drawing the rows
----------------

``dv/mutants/draw.py`` draws the share of one unit (``dv/mutants/shares.txt``), and each unit is drawn
once. The shares add up to 30 rows over 11 units, 15 of them in control logic. The script lists every logic
line of the unit's files and classes a condition, or an assignment to a control signal (a state, handshake,
count, pointer or address, for example), as control and any other assignment as data. Each line gets the
first mutation operator that applies to it (a swapped comparison, logic operator, constant or sign, or an
inverted condition), and ``shuf`` picks the lines from a random source derived from the seed. A share is
committed to the table before any of its mutants runs. A row leaves the table only when its copy does not
build or its line is gone, and its unit then draws one more line of the same kind with ``--refill``. Later
draws only add rows.

Two rows have left the table. m09 inverted the reset of the port's commit-event register in
``mdp_vp.sv``. That register moved into the held word crossing (``mdp_word_sync``), so the line is gone
from the port, and m31 was drawn in its place with seed 2. m20 changed the grant size of the buffer's read
arbiter, whose line the arbiter's per-plane grants of rotation replaced, and m37 was drawn in its place
with seed 4.

Rotation added five rows, m32 to m36, drawn with ``--changed`` from the lines that rotation added to the
register file (two rows), the fetch, the buffer and the unpacker (one row each), three of them in control
logic. With ``--changed REVISION`` the draw takes only lines added or changed since the revision whose text
the unit did not have at that revision, so code that an edit only moved between files is left out.
m32 to m36 were drawn against the release before rotation with seed 3.

Running the mutants
-------------------

For each row that is neither equivalent nor waived, ``dv/mutants/run.py`` copies the tracked files,
replaces the line (following it when edits above it have moved it and its text stands once), checks that
the copy passes Verilator lint and slang, and runs the row's test with a wall-clock limit of 900 s. The
mutant is killed when the test fails, and a failure of the testbench's cycle watchdog counts as a kill. A
copy that does not build (``NO-BUILD``) and a test stopped by the wall-clock limit (``TIME-OUT``) are never
kills. Each mutant is also an entry of the test list (``mutant-m01`` and so on) that passes only when its
mutant is killed. ``run.py --update`` writes the outcomes into the status column.

Equivalent and waived mutants
-----------------------------

A mutant that no test can kill must be proved equivalent with eqy. The gold design is the original file and
the gate is the mutated copy, both read with read_slang as ``make elab`` reads them. Each proof has its
configuration in ``dv/mutants/proofs/<id>.eqy``. ``dv/mutants/proofs/prove.py`` makes the mutated copy
under ``build/eqy/`` and runs eqy, and the proof counts only when eqy reports PASS. ``make mutants`` runs
these proofs after the mutants, and the test list runs each one as ``mutant-m29-proof`` and so on. A proof
that fails, errs, runs out of time or has no configuration fails both. eqy proves each partition between
matched nets, so a net that carries the changed value only until a mask hides it is left unmatched, and its
partition then reaches back to the mask.

At most two rows may be waived, and each waiver gives its reason in the status column. An x-propagation
proof backs each of the two waivers. It replaces the changed constant with x and shows with SymbiYosys
that no output of the unit ever becomes x. ``prove.py`` runs these proofs as well, and the test list runs
them as ``mutant-m05-proof`` and ``mutant-m07-proof``.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Outcome
   * - m05
     - The default layer of an unused z-order slot in ``mdp_blend`` is 3 instead of 0
     - Waived. The default only chooses which layer's settings and pixels an unused slot carries, and
       the slot's join mask is cleared, so the blend stages keep the composition. The x-propagation
       proof ``m05.sby`` shows this from any state. eqy cannot prove it at ``mdp_blend``, because the
       stage registers that hold these values differ between gold and gate, and eqy lets the unmatched
       registers of gold and gate start from different values, so the partitions of the stage outputs
       fail.
   * - m07
     - The screen-column parity of ``mdp_post`` resets to odd instead of even
     - Waived. The reset value matters only to a stream whose first beat after a reset or frame start
       lacks ``sol``, and the blender never sends one, because its walker restarts at the first pair of
       the active area and its pipeline and output queue are cleared at every reset and frame start.
       At ``mdp_post`` alone such a stream is allowed, so eqy, with the position flags left unmatched,
       leaves 6 of 1,458 partitions (bits of the dithered beat) unproved. ``m07.sby`` shows under the stream rule that the reset value reaches no output.
   * - m29
     - The source height of ``mdp_wb_ctrl`` for the undefined ``SOURCE`` codes 6 and 7 is all ones
       instead of 0
     - Proved equivalent by eqy at ``mdp_wb_ctrl``. Those codes never accept a frame, so nothing latches
       the height. The height, the written height, ``source_ok`` and ``accept`` are left unmatched.
   * - m31
     - ``next_field_r`` of ``mdp_vp_timing`` resets to 1 instead of 0
     - Proved equivalent by eqy at ``mdp_vp``. The register leaves the timing generator only for the
       output stage's header assertion, which synthesis drops. At ``mdp_vp_timing`` alone its output
       shows the reset value until a settings load, so the port is checked as a whole, with its
       unchanged crossings, FIFO and writer as black boxes.
   * - m35
     - The chroma head of ``mdp_unpack_frame`` for a layer without a chroma plane is all ones instead of 0
     - Proved equivalent by eqy at ``mdp_unpack`` with its default ``OUT_PPC`` of 2 (a graphics
       unpacker). Only the video unpacker reads the chroma head, so the graphics unpacker is checked as a
       whole, with its head nets unmatched and its unchanged aligner, decoder, FIFO and RAM wrappers as
       black boxes. The format decode becomes a ROM in ``prep``, which ``memory_map`` turns back into
       logic for the solvers.

Results
-------

The rows up to m31 were measured by ``make mutants`` with ``JOBS=2`` on a fresh checkout, on three
processors that other jobs shared, and the rows from m32 on by ``dv/mutants/run.py`` and
``dv/mutants/proofs/prove.py`` with their ids, on a machine shared with other builds.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
     - Count
   * - Killed by the row's test
     - every row but the five below
     - 30
   * - Proved equivalent by eqy
     - m29, m31, m35
     - 3
   * - Waived
     - m05, m07
     - 2

No mutant survived. The first full run of the rows up to m31 took 22 minutes, its 26 mutant runs from 26
seconds to 4.5 minutes each. The eqy proofs of m29 and m31 took 90 and 170 seconds and split their units
into 650 and 1,968 partitions, and the x-propagation proofs of m05 and m07 took 77 and 6 seconds. Of the
rotation rows, m33 survived its first test, ``regs_rot_random``, and is killed by a case of
``regs_rot_rules`` added for it: a rotated NV12 layer downscaled by 1/4, whose chroma plane reads two
chroma lines per output line, accepted at the largest budget and rejected at the budget of its luma
alone. The eqy proof of m35 took 207 seconds.

Harness checks shown by probes
==============================

A probe is a deliberate test bug: one line of a copy of the tree is replaced, in the RTL, the harness or
a test, and the named test must then fail with the message of the check the probe was written for. The
probes are listed in ``dv/mutants/probes.tsv`` in the format of the mutant table, with the check's message
in the kind column. They never change the shipped files. You run them with ``make probes``, which applies
each one to its own copy under ``build/mutants/`` and reports ``KILLED`` when the message appears,
``MISSED`` when the test fails without it, and ``NO-BUILD`` or ``TIME-OUT`` when the copy does not build
or the test runs past its wall-clock limit (neither counts as a kill).

.. list-table::
   :header-rows: 1

   * - Probe
     - Deliberate bug
     - Test
     - Check that must fire
   * - p01
     - An idle port starts its timing one line before ``COMMIT_LINE``
     - ``top_smoke``
     - the port left idle too early for a start at the commit line
   * - p02
     - The checker's verdict takes 1,024 cycles instead of 256, so an idle port gets its settings and
       starts long after the commit that the model predicts
     - ``top_smoke``
     - the first commit-line event came later than the settings transfer allows
   * - p03
     - The pixel buffer's staging margin cut from 3 to 1
     - ``memory_staging_margin``
     - ``RREADY`` high with 6 beats staged, against the margin of 3 that the memory testbench expects
   * - p04
     - ``o_urgent`` held high
     - ``top_smoke``
     - ``o_urgent`` high with no layer enabled
   * - p05
     - ``AWVALID`` held high out of reset
     - ``top_smoke``
     - the write channel active with write-back never enabled
   * - p06
     - A test writes only the first 128 CLUT entries of an INDEX8 layer
     - ``top_dr1_table_copy``
     - the test used an unwritten table entry
   * - p07
     - The harness commits a starting port's GO as soon as its verdict is ready, as if the port were idle
     - ``top_start_go_pending``
     - a write landed outside the window between the first commit line and the first sync

Every probe is reported by its check. A top-level probe takes 6 to 8 minutes, most of it the build of its
own top-level testbench, and the unit-level probe p03 takes 55 seconds. The seven took 25 minutes with two
at a time (``-j 2``). Only p03 runs in ``make test``.

Use case 2 at the top level
===========================

The error seeds (``top_errors_a`` to ``top_errors_d``, seeds 201 to 400, 50 to a test) check containment
over the whole design. Each seed brings up a random program on both outputs with all four layers, whose
video layers are scaled or not and partly or wholly off screen, and then runs eight rounds. Throughout,
each read burst of any plane is answered with probability 0.1, and at most once per layer and frame, with
SLVERR or DECERR on a random beat, an early RLAST or a late RLAST. At a random point of the frame each round
does one of these:

- random shadow writes with no GO, then the good program written back;
- a program that breaks one checker rule, with its GO;
- a new program for both outputs, committed;
- a beat with a random stray ``RID``;
- nothing more.

Each layer of a seed's programs is rotated by 90 or 270 degrees with a chance of 1 in 4 (``+rotation=``
changes it), on a tiled surface with rings and thresholds by the specification's driver rules, so the
window rule of use case 2 covers tiled planes too: every read of a rotated plane must be a whole tile of
its window. The programs that break a rule also break rule 12 (``ROTATION`` 2 or a format that cannot be
rotated), rule 13 and the base alignment of rule 5 on rotated layers. A rotated draw of the harness breaks
rule 4, 5 or 13 about once in 16 draws, so the error test draws a seed's good programs again, up to eight
times, until none of its rotated layers breaks a rule. Adding rotation changed what each seed draws, so the
seeds of these ranges run other programs than they did before rotation. The ten settled seeds run in their
own entries with ``+rotation=0``, which draws exactly the programs on which each of them was settled, so
each entry keeps the case of its row in the table of settled seeds.

One seed in ten (seeds ending in 5) replaces the actions of rounds 1, 4 and 6 with a reset of each domain in
turn: the core, port 0 and port 1, in an order that changes from seed to seed. The reset lasts one to 600
cycles (one to 400 for the core) and comes at a random point of one of these kinds:

- while a read burst has returned some of its beats and not all;
- while a W burst has transferred some of its beats and not all;
- 1 to 700 cycles after an output commits a changed table (a layer's scaler table or CLUT, or a gamma
  entry), so that the reset meets the table copy;
- while a capture has written some of its bursts.

After a core reset the test checks that nothing is requested and that the ports keep their timing in the
underflow color, and then writes the tables, both output programs and ``QOS`` again and commits them, with
write-back off. After a port reset it checks that the port drives 0 on every output while it is held, and
when write-back captures that port's blender it reads ``WB_STATUS`` until the capture has ended. Every
other check below applies to the frames and captures that the reset does not touch.

The broken programs cover every checker rule: timing, commit line, format, scale ratio and window size,
pitch, alignment, fetch budget, line work, window, ownership, rings and thresholds.

Write-back runs in every seed, with decisions drawn from a second random stream seeded from the seed.
Before each round's action it takes one of these steps:

.. list-table::
   :header-rows: 1

   * - Step
     - What happens
   * - New capture
     - Captures are stopped, then a blender of either output or a single layer is captured in a random
       format (ARGB8888, RGB565, UYVY, YUY2, NV12, NV21 or P010), unscaled or scaled, with or without the
       matrix, at random ``IDLE_CYCLES``. A blender is scaled down, or in half of its scaled captures up
       to twice its size in each direction. A layer is first released by its output and committed to
       write-back. The first scaled capture writes a coefficient table.
   * - Rejected program
     - A write-back program that breaks rule 0 (source), 2 (format), 3 (step or size), 4 (pitch), 5
       (alignment) or 9 (a layer still owned by an output), with its GO
   * - Shadow writes
     - Random values written to write-back's bank with no GO, then the program again
   * - ``START``
     - One frame of the lent layer, and sometimes a second ``START`` while it runs, which cuts or skips
   * - None
     - Captures of a blender go on at every frame start, and in half of these steps read errors are
       planned on two layers of the captured blender in the next frame

About a third of the new captures and ``START`` steps also answer a random write burst of a coming capture
with SLVERR or DECERR. After each step the test reads and clears ``WB_STATUS`` and the write-back bits of
``IRQ_STATUS``. Read errors also hit the layer that write-back captures.

.. list-table::
   :header-rows: 1

   * - Check
     - Applied to
   * - Pixel count and sync timing against the active bank
     - every frame of both ports
   * - Layers not hit are bit-exact, a hit layer shows its fill color from one pixel to the end of the
       frame, no later than its first lost pixel, and the next frame is whole
     - every frame of both ports
   * - Correct output from the first frame after a commit, and unchanged output after a rejection or a
       shadow write with no GO
     - every frame of both ports
   * - Every AR and AW inside its surface window and no burst across a 4 KB boundary
     - every burst
   * - Outcome of the capture (done, bus error, overflow or cut), ``WB_STATUS``, ``IRQ_STATUS``,
       ``REJECT_CAUSEWB``
     - every capture and every read
   * - Every byte of a capture that is done, and every byte of the bursts written by an abandoned one
     - every capture

A capture whose source is hit is compared with the model's capture in which each hit layer shows its fill
from one pixel on. That pixel depends on how far the layer had got when the error came, which the
specification does not fix, so the harness searches for it in the written bytes, within the bound of the
first pixel whose data was lost. Every other byte of the capture is then checked exactly.
``top_wb_harness_selftest`` shows that this search refuses a changed byte, a fill that starts after its
bound, and own pixels after the fill.

A capture that has received its whole source may end just before the next frame start of its blender.
If the harness cannot tell whether write-back was idle by then, it accepts both outcomes: the frame start
is taken, or it is skipped with ``WB_SKIP``. The first AW of either frame, a read of ``WB_STATUS`` that the
harness makes in the background, or the end of the source's next active area without a burst of the new
frame settles which. A frame start that follows a commit at the commit line waits for the commit's table
copies, so a read or an AW settles it only once the start has surely come, and a read that shows
write-back busy after the running capture has surely ended settles it as taken. Read errors that come
before the start is settled are kept with the frame it would capture. In 30% of the outputs the commit
line is ``VACT``, the earliest that the checker allows.

A scaled-up capture of a blender may overflow, because the specification allows overflow wherever the
scaler cannot take the source as fast as the blender delivers it and does not give the scaler's rate. Each
such frame is therefore either done and bit-exact, or ends in overflow with a prefix of its bursts
written, which background reads of ``WB_STATUS`` settle. The overflow bit stays set until it is cleared,
so a read counts it for the running capture only after a clear that follows the end of every earlier
capture that may have overflowed. Scaled-down captures are still required not to overflow. The seed's
summary line counts the captures that overflowed.

At every frame start the harness computes the lead rule of the interface specification, section Frame
start, from the active banks, the copies that run at the event and the AXI model. It takes the model's
longest latency, its R rate and ``ARREADY`` rate with their random gaps counted at twice their
probability, and the bursts still owed at the event. In the frame that a commit starts, and in a port's
first frame, underflow is accepted where the rule fails. The frame's timing and pixel count are still
checked, and every line must show the model's pixels up to its first underflow pixel. Where the rule
holds, that frame must show no underflow pixel, and so must every other frame. Each seed logs the rule at
every commit and counts in its last lines the first frames that met it and those that broke it.
Over seeds 201 to 400 (``dv/tests/top/run.sh errors +seeds=201..300`` and ``+seeds=301..400``), 603
first frames met the rule, the closest by 303 cycles, and every one of them showed no underflow. Another
566 broke it, all but one because a plane's first line passes its ``URGENT`` level, which the seeds draw
at random from 0 to ``LOW``/2. One of these showed underflow (port 1's first frame in seed 318).

The seeds keep these limits, so that every frame stays predictable:

- A blender is captured only when its output's commit line lies below ``VACT``. At a commit line of
  ``VACT`` a capture that keeps up ends just before the next frame start, and a write-back GO waiting for
  that end commits at a point the harness cannot place against the frame start.
- Write-back's GO is written where its commit point cannot meet a frame start of a captured blender,
  and a commit that turns captures on ends its table copy before the next frame start. While a capture
  may overflow, GO also waits until reads of ``WB_STATUS`` show write-back idle with 1,800 cycles before
  the next frame start for a program that turns captures on, or 600 for one that stops them or that the
  checker will reject, since no frame start then waits for its table copy.
- A second ``START`` comes at least 200 cycles after the first, once the first frame's fetch has begun.
- A port reset keeps clear of the first 40 pairs of the port's commit line, where the commit-line event
  may still be crossing to the core.
- A port reset that follows a commit with table copies is placed so that the restarted port's first
  commit-line event reaches the core either well before the copies end, when it shares the frame start
  that waits for them, or after they have surely ended. The harness knows the end of the copies of a
  commit at a commit line only to within 64 cycles either way.

Run one seed with ``dv/tests/top/run.sh errors +seed=N``, and add ``+wb=0`` to run it without write-back or
``+reset_every=1`` to give it the resets. Every failing seed of a range is listed at its end.

A seed that fails is kept in the suite as an entry of its own (``top_errors_<seed>``) and listed as a
known failure, and ``+except=`` leaves it out of its range, so that the range still reports every other
seed. The table below gives the seeds that failed when the domain resets, the commit lines at ``VACT``,
the scaled-up captures and the read errors on two layers were added, with their causes and fixes. Every
one of them now passes. Each runs in its own entry, and ``+except=`` still leaves it out of its range, so
that every seed from 201 to 400 runs exactly once.

.. list-table::
   :header-rows: 1
   :widths: 8 32 30 10 20

   * - Seed
     - What failed
     - Cause
     - Class
     - Fix
   * - 235
     - ``WB_SKIP`` and its interrupt expected at a frame start of the captured blender, not raised
     - Port 0 was reset 180 cycles after a commit whose V0 scaler table copy (641 cycles) held back the
       frame start, on which write-back had taken a capture of blender 0. The restarted port's first
       commit-line event reached the core before the copy ended and shared that frame start, so write-back
       saw one frame start. The harness counted two and expected the second to be skipped.
     - gap in the specification
     - The interface specification, section Port reset, keeps a frame start that waits for table copies
       across the reset and lets the restarted port's first event share it. The harness follows, and the
       error seeds place the reset clear of the span in which sharing cannot be told. Covered by
       ``top_reset_port0_copy``.
   * - 265, 275
     - ``WB_SKIP`` expected and not raised, and a capture that ends done differs from the model
     - The reset of seed 235. The capture taken at the shared frame start received the restarted port's
       frame, whose read errors the harness had recorded against another frame, so its bytes differed.
       With the reset moved past the end of the copy (seed 265), a second fault showed: after the reset the
       test took the running capture for one taken at the restart, from the latest bound of its frame
       start, and never read ``WB_STATUS`` to settle the capture that the restart cut.
     - gap in the specification, harness bug
     - As for seed 235. A capture now counts as taken at the restart only if its frame start surely
       follows the release, so the test reads ``WB_STATUS`` until write-back is idle. That idle read
       settles the capture only after its frame start has surely come, and the harness bounded a frame
       start after a commit by its 1,300-cycle estimate, so the read came too early and the capture stayed
       open. The harness now bounds every frame start after a commit at the commit line by the cycle after
       the output's table copies end, as the interface specification states in section Table copies, for
       write-back and for the fetch and read-error checks alike.
   * - 287, 331
     - write-back still busy after the frame end that the harness predicts, then bursts with no frame of
       the harness running
     - A commit of the captured output at its commit line copied a scaler table, so the frame start
       came when the copy had ended, about 640 cycles after the commit-line event (the interface
       specification, section Table copies). A read showing write-back idle (287) or an AW of the running
       capture (331) came before that start, and the harness took it as the start's outcome. It ended the
       new capture with nothing written (287) or took the start as skipped (331), and write-back then
       took the start.
     - harness bug
     - A read or an AW settles a start only once the start has surely come, and write-back busy after
       the running capture has surely ended settles a pending start as taken
   * - 318
     - 290 underflow pixels in port 1's first frame after the bring-up commit
     - Port 1's only layer, G1, has ``URGENT`` 0, and both ports start in one cycle. The fetch serves the
       urgent planes of output 0's V1 first, and G1's first AR comes 1,425 cycles after the frame start.
       The specification allows this, and the lead rule gives no bound for such a plane.
     - harness bug
     - The harness applies the lead rule and accepts this underflow. The seed passes and runs in
       ``top_errors_c`` again.
   * - 325
     - a frame start of the captured blender while the end of the previous capture is unknown to the
       harness, a bus error that ``WB_STATUS`` does not report
     - A scaled-up capture of blender 0, which may overflow, was receiving pixels when port 0 was reset for
       one cycle. The harness had no outcome for the restart's frame start meeting such a capture. A later
       capture of the same program overflowed before the SLVERR response planned for one of its bursts,
       and write-back raised no ``WB_ERROR`` for the frame it had already abandoned, while the harness
       required one.
     - harness bug, gap in the specification
     - The restart's frame start is taken if write-back is idle by then and skipped otherwise, cutting
       the capture if it still receives pixels. The interface specification, section Events, states that
       an abandoned frame keeps its outcome and that a later error response raises nothing. The harness
       then requires one of the frame's possible outcomes in ``WB_STATUS``.
   * - 355
     - frame starts of the captured blender while the end of the previous capture is unknown to the
       harness, a capture that differs from the model, a write-back GO that never decides, then a cut of
       a capture of the whole source that was written in full
     - The reset of seed 235, 264 cycles after the commit. The other errors followed from the capture that
       the harness then kept running. Once frame starts after a commit were bounded by the end of the
       copies, the faults moved and a second fault showed. Port 0 was reset for one cycle inside the last
       bursts of an unscaled capture of blender 0, and the restarted port's first frame start came by
       cycle 78,545, 43 cycles before the capture's last B response. Write-back was busy, skipped the start
       and ended the capture done (``WB_STATUS`` 0x12). The harness placed that start only when the port's
       commit line reached its pins, about 400 cycles later, found the capture written in full by then
       and took the skip for a cut.
     - gap in the specification, harness bug
     - As for seed 235. The harness compares the cycle of the capture's last B response with the bounds of
       the frame start. A start that surely came by that response meets the capture still being written.
       It is skipped, and the capture is cut or done as the idle read of ``WB_STATUS`` tells. A start
       whose earliest bound is no more than 64 cycles after that response is taken if write-back is idle
       by then, and otherwise skipped with the same two outcomes. Only a start that surely came later and
       was not taken cuts the capture, and such a cut of an unscaled capture of the whole source is an
       error.
   * - 372, 374
     - ``REJECT_CAUSE_WB`` reads 0 where the model expects a broken rule, bursts after an overflow
     - The overflow bit of ``WB_STATUS`` stays set until it is written with 1 (the interface
       specification, section Events). The harness took the bit, still set by the previous capture's
       overflow, as an overflow of the next capture, which write-back was still writing. That capture's
       bursts then came with no frame of the harness running, and the model decided a write-back GO while
       write-back was busy. With that fixed, read errors that came while the harness could not yet tell
       whether a frame start was taken were left out of the captured frame, and a write-back GO behind
       captures that overflow every frame found no room before the next frame start, so it was written
       while a capture ran and never decided in the model.
     - harness bug
     - The overflow bit counts for the running capture only after a clear that follows the end of every
       earlier capture that may have overflowed. A start not yet settled carries the read errors recorded
       meanwhile. The GO of a program that the checker rejects needs 600 cycles of room before the next
       frame start rather than 1,800, since a rejection copies no table (372), and the room is checked in
       the cycle after the read that shows the end rather than 200 cycles later (374).

Starvation settings, urgency and early write responses
======================================================

Five directed tests cover rules that the random seeds do not reach.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Check
   * - ``memory_starve_low_commit``
     - In the memory testbench, which carries the starvation monitor, a commit lowers ``LOW`` from 16 to
       1 while a 192-beat frame is in its prefill, and reads stall for 400 cycles after 32 beats. The
       next frame starts with ``LOW`` 1 and meets the same stall.
     - no starvation event in the first frame and at least one in the second. In every memory test the
       monitor's flag matches the prefill rule in every cycle.
   * - ``memory_starve_one_stall``
     - In the memory testbench, G0 shows 128 x 24 ARGB8888 from a ring of one segment (``LOW`` 1,
       ``HIGH`` 2, ``URGENT`` 1) with a memory latency of 20 cycles, and its layer takes a word in one
       cycle of ten on average, so its buffer is full most of the time. From line 10 the memory accepts
       no AR and returns no beat until 40 cycles after the next frame start, in eight rounds.
     - exactly one starvation event in each stall, the count that the starvation rule gives when it is
       judged at the ports. The ring holds data until the layer's buffer has taken every word of the
       completed bursts, and words on their way to the buffer leave the layer no room. The test fails
       on a buffer that flags the plane while its last read is on its way, which counts a second event
       once those words fill the layer's buffer.
   * - ``memory_urgent_delivered``
     - In the memory testbench, G0 fetches a frame smaller than its ``URGENT`` level, linear and rotated by
       90 or 270 degrees in alternate rounds, while its layer takes nothing, so the ring keeps the whole
       frame below ``URGENT``. After the last burst has returned, G1 (``URGENT`` 0) starts, and then G0
       starts its next frame.
     - every request of G0's frame with ``QOS.URGENT``; ``o_urgent`` high during the frame, low within 8
       cycles of the last RLAST handshake and for the next 200 cycles with the ring still full; G1's
       first request with ``QOS.NORMAL`` and G0's first request of the next frame with ``QOS.URGENT``.
       The 8 cycles cover the fetch's two response registers, the ring's count and the registered flag.
       The test fails on a buffer that keeps a plane urgent until its words are read.
   * - ``memory_starve_delivered``
     - In the memory testbench, G0 fetches a frame of up to 12 KB, linear and rotated by 90 or 270 degrees
       in turn, with ``LOW`` below the frame. The memory holds G0's last burst for 600 to 900 cycles
       from its issue, so the layer empties the ring, or the pass waits for the last tile, after the
       prefill.
     - ``o_starved`` high in every cycle of the hold from 32 cycles without a push on, with room, and in
       the cycle of the last RLAST handshake. From two cycles after that handshake until 100 cycles
       after the layer has taken the frame, ``o_starved`` stays low. The two cycles cover the handshake
       cycle, in which the burst is still outstanding, and the registered flag. The entry is a listed
       known failure on the present RTL, where ``o_starved`` stays high 2 to 6 cycles after the last
       RLAST while the last words cross the fetch's response registers and the buffer.
   * - ``top_wb_early_b``
     - The AXI model answers a write burst with an OKAY B response before its last W beat, once on the
       first burst of an ARGB8888 capture and once after nine bursts of an NV12 capture
     - bus-error outcome, ``WB_STATUS`` with bus error and without done, ``WB_ERROR`` in ``IRQ_STATUS``,
       the bursts presented written in full, the bytes of the others unchanged, and the next capture
       done and bit-exact

Urgency after delivery and layers stored by write-back
=======================================================

These directed tests check urgency at the end of a plane's frame and the fetch of a layer that write-back
owns, in every element size.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Check
   * - ``top_urgent_delivered_linear``, ``top_urgent_delivered_rotated``
     - Port 0 at 128 x 32 shows G0 (64 x 32 ARGB8888, 8 KB, linear or rotated by 90 degrees from a tiled
       surface) beside G1 (64 x 32 ARGB8888). G0's ring of 8 KB has ``LOW``, ``HIGH`` and ``URGENT`` at
       16, so G0 fetches its whole frame in the lead and then drains it a line at a time. G1 has
       ``URGENT`` 0 and is never urgent. The memory has a fixed latency of 200 ns.
     - Every G0 request carries ``QOS.URGENT`` and ``o_urgent`` rises while G0 fetches. From 16 cycles
       after G0's last burst has returned to the next commit-line event, ``o_urgent`` stays low, and the
       next request (G1's) carries ``QOS.NORMAL``. The last burst must return before the frame's first
       active line, so the ring still holds frame data below ``URGENT``. Both entries are listed known
       failures on the present RTL, where ``o_urgent`` stays high for about 6,000 cycles after the last
       burst, until the ring has drained.
   * - ``top_wb_layer_index8``, ``top_wb_layer_rgb565``, ``top_wb_layer_rgb888``, ``top_wb_layer_nv12``
     - A layer owned by write-back (G0, or V0 for NV12) over a 96 x 20 surface whose pitch is one beat
       longer than its row. Write-back stores three crops: 64 x 8 from the origin and 45 x 9 at (13, 3),
       both unscaled in the source's family, and 53 x 11 at (5, 1) scaled to 37 x 7 into the other family.
     - Every written byte equal to the model, every AR the model's next burst inside the surface window,
       and the layer's requests counted against the model's walk. ARGB8888 is covered by
       ``top_wb_formats`` (G0 owned by write-back, stored in all seven formats), and the rotated
       ARGB8888 and NV12 sources by ``top_rot_wb_argb`` and ``top_rot_wb_nv12``.

Read time-out, starvation runs and disabling commits
====================================================

These directed tests cover the time-out of outstanding reads, the count of one unbroken starvation run,
and a disabling commit whose timing the checker does not test. The AXI model can return a burst's last
beat with an RID of 4 to 7 (``Fault::kOtherId``), which the design drops, and can hold ``ARREADY`` low
while R beats flow. The harness follows a burst whose last beat it returned that way: it is forgotten
once its layer has had neither a beat nor an AR handshake for 8,192 cycles, and it hits nothing when a
frame start of its layer came first.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Check
   * - ``top_lost_old_epoch``
     - Port 0 at 64 x 4 in a frame of 128 x 14 (about 1,350 cycles) shows G0 (ARGB8888, 60 x 4 from
       column 8 of a 384-byte pitch), so every row ends in a one-beat burst. The last beat of a frame
       returns with RID 4, and about six frame starts follow before the quiet time runs out.
     - No G0 request until 8,192 cycles after G0's last beat, a G0 request within two frames after that,
       and every frame that starts after it equal to the model. ``BUS_ERROR_COUNT0`` stays 0 and
       ``BUS_ERROR0`` clear, since the burst belongs to an older epoch.
   * - ``top_arready_hold``
     - Port 0 at 1024 x 8 (``HTOTAL`` 1304, ``VTOTAL`` 20) shows G0 (ARGB8888, 1024 x 8) through a ring
       of 8 segments (``LOW`` 16, ``HIGH`` 32, ``URGENT`` 8). One line before a frame start, with every
       earlier burst returned, the memory holds ``ARREADY`` low for 12,000 cycles plus that line, so G0's
       first request waits with ``ARVALID`` high for more than 9,000 cycles.
     - ``BUS_ERROR_COUNT0`` stays 0 and ``BUS_ERROR0`` clear. The held frame shows underflow pixels and
       no fill pixel (each line a prefix of the model's line), and the next three frames equal the model.
   * - ``memory_arready_at_time_out``
     - In the memory testbench, G0 (ARGB8888, 1024 x 8) has a few bursts accepted, and the last beat of the
       last one returns with RID 4 to 7 while G0's next AR waits for ``ARREADY``. ``ARREADY`` returns for
       one cycle, from two cycles before the time-out to two cycles after it, one offset per round.
     - Exactly one bus error event and one hit in every offset, and the next frame whole. A handshake
       before or in the cycle of the time-out starts the quiet time again, so nothing is forgotten
       then. The waiting burst's first beat is taken as the lost burst's last one, a late RLAST, and
       the event and hit come two cycles after its R handshake. The waiting burst, then of an older
       epoch, is forgotten a quiet time later with no event. A handshake after the time-out finds the
       lost burst forgotten with the event and hit a cycle after it, and the waiting burst's beats are
       dropped as an older epoch's.
   * - ``memory_lost_two_layers``
     - In the memory testbench, G0 (ARGB8888, 60 x 4 from one beat into a 128-byte block) ends its frame
       with a one-beat burst whose beat returns with RID 4 to 7, while G1's first AR waits for
       ``ARREADY``. ``ARREADY`` returns for one cycle, 0 to 4 cycles after G0's last beat is presented,
       and the memory never answers that burst of G1. In one of the five offsets both layers run out
       of quiet time in the same cycle.
     - G0's burst forgotten 8,192 to 8,194 cycles after its last beat and G1's after its handshake, one
       bus error event and one hit for each layer, G1's waiting burst dropped with no event, and the
       next frame of both layers whole. When both times run out together, G1's bursts are forgotten a
       cycle after G0's.
   * - ``top_starve_one_event``
     - Port 0 at 128 x 24 shows G0 (ARGB8888, 128 x 24) through a ring of one segment (``LOW`` 1,
       ``HIGH`` 2, ``URGENT`` 1) from a memory of 20 cycles' latency. ``STARVE_COUNT0`` is cleared at
       line 9, and from line 10 the memory accepts no request and returns no beat until one line after
       the next commit line.
     - ``STARVE_COUNT0`` is 0 over two frames without a stall and exactly 1 after the stall, read back
       to back through it, with ``STARVE0`` set. The frames after the stall equal the model.
   * - ``top_disable_odd_hact``
     - Port 1 at 48 x 4 shows V1 (RGB565, 44 x 4 at the origin). A commit disables output 1 with
       ``HACT`` 39 while V1 stays with it, and after three frame times a commit enables it again with the
       first timing.
     - No assertion fails at the frame start after the disabling commit or later, the idle port shows
       no frame, and the frames after the enabling commit equal the model.
   * - ``top_disable_timing``
     - Port 0 at 3840 x 2 on a 4,000-pixel line and port 1 at 640 x 4, each with a graphics and a video
       layer that reaches the right edge. Fifteen cases commit, on one output at a time, a disabling
       program whose timing rules 0 and 1 would reject for an enabled output (``HACT`` 0, 1, odd, 4096
       and 8190, ``VACT`` 0 or above ``VTOTAL0``, syncs and commit line outside the frame), with the
       layers kept, moved past 3840 or released, then enable it again.
     - No assertion fails, the disabled port goes idle, the re-enabled output's frames equal the model,
       and the other output shows every frame equal to the model with no underflow pixel.

Resets at the top level
=======================

Each of the three clock domains is reset alone while the rest of the design carries traffic. In the
full-traffic tests both ports show all four layers. Port 0 runs 320 x 16 with G0 (ARGB8888, per-pixel
alpha) under V0 (NV12 upscaled 1.7 times with chroma interpolation and the BT.709 matrix, cut by the
right edge), and port 1 runs 192 x 12 with G1 (ARGB1555) under V1 (YUY2 downscaled to three quarters).
Both monitors compute the CRC of a region, check it against the value that the model predicts for the
program, and detect frozen frames with ``FREEZE_FRAMES`` 2. Write-back captures a blender in every
frame at half size in NV12 through its scaler and matrix. Reads take 150 to 700 ns and writes 250 to
1,200 ns, and the memory drops ``ARREADY``, ``AWREADY`` and ``WREADY`` at random.

Each of the eight rounds of a test runs to a random line and pair of the port under test (in either field
of an interlaced port), waits until reads and writes are in flight and a capture is being written (in some
rounds until a W burst is half transferred), and asserts the reset. The first round resets for a single cycle, and the later ones draw
their lengths from 2 to 16, 17 to 400 and 1 to 3 cycles in turn (17 to 600 port cycles for a port).

Every fourth round instead resets the core 1 to 700 cycles after output 0 commits its program again, so
that the reset meets the copies of its tables, or resets the port 0 to 12 pairs after pair 0 of its
commit line, while the commit-line event may still be crossing to the core (not with the own-capture
variants below). The specification does not
say whether such an event reaches the core, so the harness accepts either outcome. ``FRAME_COUNT`` may
then miss the event, and the layers may or may not fetch the frame it would have started.

The variants ``top_reset_core_full_slow_ports`` (port clocks of 13,468 and 6,734 ps, four rounds) and
``top_reset_port1_full_slow_port`` (port 1 at 13,468 ps, port 0 at 6,734 ps) repeat the tests with port
clocks two and four times slower than the target. The interlaced variants run the same scenes with
interlaced timing: both ports in ``top_reset_core_full_interlaced`` and ``top_reset_port0_full_interlaced``,
port 1 only in ``top_reset_port1_full_interlaced``, four rounds each. Field 0 has an odd line total and
field 1 one line more, the commit line lies in field 1's blanking, and write-back captures an interlaced
blender as two fields. Because field 1 starts the scaled video layers half a step lower, the CRC region of
an interlaced port leaves the video layer out, so that both fields give the expected CRC. Throughout every test, the harness checks that
``PREADY``, ``RREADY``, ``BREADY``, ``ARVALID``, ``AWVALID`` and ``WVALID`` are low while the core is in
reset and that ``BREADY`` is high outside it.

.. list-table::
   :header-rows: 1

   * - Test
     - Reset
     - Check
   * - ``top_reset_core_full``
     - Core, with write-back capturing blender 0
     - In the first cycle after the reset, an APB read or write starts its setup phase and completes
       without a wait state, and the memory offers a stray R beat (or ``ARREADY``), a B response with no
       write outstanding and ``AWREADY``, while the design drives ``BREADY`` high and no request. The
       capture in progress is abandoned and ``WB_STATUS`` reads 0. Every address of the global, output,
       layer and write-back banks reads the model's reset value, or the value written in the first
       cycle. Both ports keep their timing and show the underflow color, and nothing is requested, until
       software programs again. The first reads and writes of the new program follow the model's burst
       lists, and its frames, CRC results and three captures are bit-exact with no ``CRC_MISMATCH``.
   * - ``top_reset_port0_full``, ``top_reset_port1_full``
     - Port 0 or 1, with write-back capturing the other port's blender
     - The port drives 0 on every output from the first edge of its reset to its first edge after it,
       and an APB read and write start in the core's first cycle after it. The core resends the active
       settings within 48 port clocks plus 48 core clocks, and the port restarts at its commit line with
       bit-exact frames and CRC results and a new freeze run that raises ``FROZEN`` once. The other port
       shows every frame bit-exact without underflow and keeps its freeze run, and every capture of its
       blender is written bit-exact with none skipped. No CRC mismatch is raised in the whole test.
   * - ``top_reset_port0_full_own_capture``, ``top_reset_port1_full_own_capture``
     - Port 0 or 1, with write-back capturing the same port's blender, reset at least two lines before
       the end of its active area
     - As above for the ports. The capture in progress ends as the bursts written so far allow (cut
       by the restart's first frame start with ``WB_SKIP``, or done), which ``WB_STATUS`` is read to
       settle. A capture that receives its last pixel while the port is held ends done, and write-back
       may then capture the restart's first frame. Every later capture is bit-exact.
   * - ``top_reset_port0_full_own_capture_late``, ``top_reset_port1_full_own_capture_late``
     - As above, with every second round reset between two lines before the end of the active area and
       the commit line, so that the blender may have composed the whole captured frame (port 1 interlaced)
     - As above. A capture that has received every pixel ends done and bit-exact, and the restart's first
       frame start is taken if write-back is idle by then and skipped otherwise.

The shorter tests cover one aspect each: ``top_reset_core``, ``top_reset_port0`` and
``top_reset_port1`` reset one domain under two graphics layers, ``top_reset_core_short`` gives a
one-cycle core reset to a port clock 18 times slower, ``top_reset_core_commit`` resets the core while
new port settings are on their way, ``top_reset_port0_copy`` resets port 0 while its frame start waits for
a gamma table copy, with blender 0 captured at every frame start (briefly, so that the restarted port's
first commit-line event shares that frame start, and past the end of the copy, so that the start comes
while the port is held), ``top_mon_reset_*`` follow the monitor's results and freeze runs
across each reset, and ``top_wb_reset`` resets the core inside a W burst.

``top_restart_held_start`` places the restarted port's first event around the end of the copies that a
held frame start waits for. Port 0 runs 128 x 8 through gamma with G0 (ARGB8888) from line 1 on, so that
line 0 is background alone. Each of its 24 rounds commits one gamma entry, so that the frame start waits
for the 1,024-cycle gamma copy, then writes a new G0 surface and background color with GO, which stays
pending through the reset, and resets port 0 so that the restarted port's event comes a cycle later than
in the round before. A first round, which releases the port long after the copy, measures the times from
the commit line to the held frame's first request and from the release to the restarted frame's first
request. The test sorts each round by what the fetch shows: the event came before the end of the copy and
restarted it (the held frame start never came), it came so soon after the held frame start that the held
frame fetched nothing, or both frames fetched. The bench's own frame checks are off in this test, since
they follow only one way of settling the held start. Instead, every frame that the port shows must be the
composition of one committed set from the model, each line a prefix of that set's line of the same index
followed by underflow pixels, and the newest set must be shown whole within three frames of the restart.
With seed 31 the present RTL passes, with 8 rounds in each of the three groups and none of 125 frames
failing. A local variant that compared each line with the next line of the composition failed on the
first frame.

Scaler accuracy
===============

Use case 3 requires the scaler's outputs, over all 64 phases and ratios from 1/4 to 16, to stay within
1 LSB at 12 bits of a double-precision model that uses the same quantized coefficients. The ``uc3_scale``
entries run the scaler's unit testbench, which checks every beat bit for bit against the reference model
as in the other scaler tests and writes each whole frame to a dump. ``dv/unit/scale/accuracy.py`` then
compares every output component in the dump with its own model. You can run them with ``make test
TESTS=uc3_scale``.

The model shares nothing with the design but the quantized coefficients. It finds each output's phase
and its source rows and columns as the interface specification, section Scaler, places them (edge rows and
columns repeated), and filters vertically and then horizontally in double precision with every tap divided
by 256. It rounds nothing and clamps once, to 0 to 4095, after the horizontal filter. A frame is compared
only when every phase's taps sum to 256 in both directions.

.. list-table::
   :header-rows: 1

   * - Test
     - Frames and filters
     - Content
   * - ``uc3_scale_accuracy``
     - 768 frames: 12 steps from 0x40000 (1/4) to 0x1000 (16) in each direction, 64 frames for each so
       that every phase starts a row and a column. Quantized Lanczos filters (three lobes horizontally,
       two vertically, cut off at the output rate when scaling down), linear and Catmull-Rom.
     - random full-range 12-bit surfaces, surfaces between 1,200 and 2,900, and ramps
   * - ``uc3_scale_accuracy_any_filter``
     - The same sweep with random taps from -512 to 511 that sum to 256 in every phase
     - as above
   * - ``uc3_scale_accuracy_random``
     - 500 frames of the scaler's random test at random steps from 1/4 to 16 and random phases. Its tables
       are full-band quantized Lanczos, linear, Catmull-Rom, identity, random taps that sum to 256, and
       random taps that do not (these frames are skipped).
     - as above, and surfaces of only 0 and 4095

At phase 32 the quantized Lanczos taps of a unity ratio are [-16, 144, 144, -16] vertically and [6, -35,
157, 157, -35, 6] horizontally. The sweeps draw no surface of only 0 and 4095, so the random test brings
the high-contrast content.

A test fails when any output component is more than 1 LSB from the model. It also fails when the
testbench fails or writes no frame, when the dump cannot be read, when a sweep's table does not sum to
256, when a step of a sweep misses a phase in its direction, when either direction misses a phase or an end
of the ratio range, and when the random test compares fewer than 20 frames of only 0 and 4095 under
filters with negative taps. Each test prints the worst error for each step of a sweep, the worst error on
surfaces of only 0 and 4095 and on other content, and the worst output component with its settings,
phases, taps, 4 x 6 source patch, model value and seen value.

Monitor unit tests
==================

The monitor has a testbench of its own in ``dv/unit/mon``, which runs ``mdp_mon`` without the port and
the register file. A small timing generator takes the place of ``mdp_vp``. It drives the settings in
force, the frame pulse, the active flag, the line, the pair, the field and the pixel data as the port's
output stage does, with progressive and interlaced timing (field totals that are odd and may differ by
one line), and it loads new settings at the end of the commit line. Settings that arrive late load at the
end of any line and move the port to line ``COMMIT_LINE`` + 1, which cuts a frame when the line is
active. Settings with ``ENABLE`` 0 make the port idle, in blanking or in mid-frame, and enabled settings
start an idle port at its commit line. Pixel data come from a seeded hash of the position. A test can
keep a field's data inside the region and change it outside, or end a line with the underflow color.

The reference model (``dv/unit/mon/mon_model.h``) is written from the Monitor section of the interface
specification. It takes each pair as the monitor samples it and computes the CRC byte by byte over the
region of the frame's own settings. It gives a result at the frame's last active pair, and none for a
frame whose ``CRC_EN`` is 0 or that a frame pulse, an idle port or a port reset cuts. It keeps the last
result of each parity, the run count (saturating at 255) and whether ``FROZEN`` was raised in the run.

Every result on the core side must match the model's next result in value, mismatch flag and frozen
flag. ``CRC_RESULTk`` is taken as written one core clock after ``o_crc_valid``, and that must fall within
16 port clocks plus 8 core clocks of the last pair. A result may be lost, or come up to 64 port clocks
plus 64 core clocks late, only when a reset of either side overlaps the time from its last pair to its
deadline, widened by that margin for the crossing's recovery. ``o_crc_valid`` must stay low during a core
reset. Each test also sets a minimum count of results, frozen and mismatching results, cut frames, resets
and results that a reset may lose, and fails when the run falls short.

You run one test with ``dv/unit/mon/run.sh TEST SEED``, adding ``+core_ps=`` and ``+port_ps=`` for
other clock periods and ``+verbose`` to print every setting, result and delivery. Unless a test says
otherwise, the core clock period is 2,222 ps and the port clock period is 3,367 ps.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``mon_crc_progressive``, ``mon_crc_interlaced``
     - 1,600 progressive frames or 2,000 interlaced fields with new timing, region and monitor settings
       at most commit lines, lines of 2 to 160 pixels and now and then 3,840
   * - ``mon_check``
     - ``CRC_EXPECT`` set to the predicted CRC of the frame that the commit starts, sometimes with one
       wrong bit, and late settings at the end of a frame's last active line with one or two blanking
       pairs after the active pairs, whose check and freeze settings give the opposite outcome
   * - ``mon_frozen``
     - Long runs of repeated frames and fields in both modes, ``FREEZE_FRAMES`` from 0 to 5 with
       ``FREEZE_EN`` switched, data changed only outside the region, frames without ``CRC_EN``, cut
       frames and idle periods
   * - ``mon_frozen_saturate``
     - A scripted sequence: a run past 255 enabled with ``FREEZE_FRAMES`` 255 (raised at once), then 10
       in the same run (not raised again), a new run raised at its tenth repeat, a frame without
       ``CRC_EN``, a run enabled with 200 once saturated, and ``FREEZE_FRAMES`` 0
   * - ``mon_regions``
     - The whole range, exactly the active area, one off each edge, odd bounds, empty regions (reversed,
       equal, below or right of the active area) and any 16-bit bounds, mostly with data repeated inside
       the region and changed outside it
   * - ``mon_reset_port``
     - Port resets of 1 to 600 cycles at random pairs and within three pairs of the last active pair
   * - ``mon_reset_core``
     - Core resets of 1 to 700 cycles at random times and up to 24 core clocks after a last pair
   * - ``mon_ratio_equal``, ``mon_ratio_slow_port``, ``mon_ratio_slow_port_18``,
       ``mon_ratio_fast_port``, ``mon_ratio_slow_core``
     - All of the above mixed, at core and port periods of 3,367 and 3,367 ps, 2,222 and 13,468 ps,
       2,222 and 40,000 ps, 8,888 and 2,222 ps, and 16,000 and 3,367 ps

``dv/unit/mon/faults.py`` shows that the tests catch real monitor faults. It applies each of 16
deliberate faults to its own copy of the RTL under ``build/mon_faults`` and runs every monitor unit test
on it, and it fails when a fault passes them all. The faults cover the region bounds, the last pair, the
pixel order within a pair, the CRC start, the freeze count and its saturation, the raised flag, the
clearing of the run by a cut frame, a frame without ``CRC_EN`` and a port reset, the parity of the stored
result, the check against settings read after the frame, a frozen flag dropped from a mismatching result
and a crossing that drops every other result.
It is not part of the test list, because it builds the testbench once per fault.

These mutants of the mutant table are assigned to the monitor's unit tests:

.. list-table::
   :header-rows: 1

   * - Mutant
     - Change
     - Test
     - How the test fails
   * - m21
     - A frame's parity is ``INTERLACED`` or field instead of both
     - ``mon_frozen``
     - Every field is compared with the field before it, so a field 1 result equal to field 0's raises
       ``FROZEN`` where the model starts a new run
   * - m22
     - ``skip`` is the frame pulse or no ``CRC_EN`` instead of both
     - ``mon_frozen``
     - Every frame start clears the run, so a repeated result misses the ``FROZEN`` that the model raises

Formal proofs
=============

The proofs in ``dv/formal`` cover what random simulation reaches least easily: order and exactly-once
delivery through the FIFOs and the staging queue, exact flags, the clock crossings under every clock ratio
and reset sequence, the limits and handshakes of the write-back AXI master, the commit of the shadow banks
and the independence of port timing from memory. Each proof reads the RTL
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
way, so that induction can relate them to its reference. The proofs model no metastability, so a
synchronizer stage always takes its input at the next edge. The margin of one tick that the reset bridge
keeps for a synchronizer that resolves late is therefore argued, not proved.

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
     - 2 s
     - proved
   * - ``afifo``, task ``first_reset``
     - ``mdp_afifo``, WIDTH 1, DEPTH 4, reset of both sides at the start
     - never more than DEPTH words; ``o_rd_valid`` only with a word and ``o_wr_ready`` only with room; both
       flags and levels exact once the other side's pointer has been still for three edges of the
       receiving clock; the tagged word in order
     - abc pdr
     - full
     - 240 s
     - proved
   * - ``afifo``, task ``any_reset``
     - as above, resets of either side at any time
     - the same except the exact flags, checked once both sides have run since the last hold of either
     - abc pdr
     - full
     - 240 s
     - proved
   * - ``pulse_sync``, task ``first_reset``
     - ``mdp_pulse_sync``, reset of both sides at the start
     - a destination pulse only for a source pulse; every pulse delivered exactly once, by the third
       destination edge after the source edge that took it; a new pulse taken only after delivery
     - abc pdr
     - full
     - 15 s
     - proved
   * - ``pulse_sync``, task ``any_reset``
     - as above, resets of either side at any time
     - no pulse without a pulse that may still arrive; a pulse taken with nothing pending and no hold of
       either side until delivery is delivered once, within the same bound
     - abc pdr
     - full
     - 15 s
     - proved
   * - ``pulse_sync``, task ``timer``
     - ``mdp_pulse_sync`` with its simulation checks, resets of either side at any time
     - the delivery timer of the simulation checks never reaches 3 at a destination edge while the
       request is still unseen, so the branch that holds it at 3 is never taken
     - abc pdr
     - full
     - 17 s
     - proved
   * - ``word_sync``, task ``first_reset``
     - ``mdp_word_sync``, WIDTH 4, reset of both sides at the start
     - a word delivered only for a word sent, at most once; a word taken only with none still able to
       arrive, so words stay in order; the tagged word delivered with its own value; every word delivered
       by the fourth destination edge after the source edge that took it
     - abc pdr
     - full
     - 18 s
     - proved
   * - ``word_sync``, task ``any_reset``
     - as above, resets of either side at any time
     - the same, with the bound for a word taken with nothing pending and no hold of either side until
       delivery, and the tagged word counted as lost at a destination hold unless its source has not been
       held since it was sent
     - abc pdr
     - full
     - 16 s
     - proved
   * - ``vp_writer``
     - ``mdp_vp_writer``, package sizes, line RAMs with free read data
     - an idle reader holds no read state; the read address stays within the line; every data push
       issues the next read or ends the line
     - smtbmc yices, k-induction
     - full
     - 2 s
     - proved
   * - ``vp_writer_line``
     - ``mdp_vp_writer``, package sizes, line RAMs with free read data, lines of at most 1,920 beats
       in frames of enabled settings and of any length in frames of disabled settings
     - the writer opens a frame only for enabled settings, and a beat that does not end its line is
       never stored at the last word of the line store, so the branch that holds the write address is
       never taken
     - smtbmc yices, k-induction
     - full
     - 3 s
     - proved
   * - ``reset_sync``, task ``reset_seen``
     - ``mdp_reset_sync``
     - a reset of either domain holds the other side by its third edge, and its own side is not released
       before that hold
     - abc pdr
     - full
     - 3 s
     - proved
   * - ``reset_sync``, task ``hold_shared``
     - ``mdp_reset_sync``
     - every hold of a side that follows a release is followed by a hold of the other side before the
       first side is released again
     - abc pdr
     - full
     - 3 s
     - proved
   * - ``pbuf_ring``
     - ``mdp_pbuf_ring``, package sizes
     - data level and free space within the ring; beats written at consecutive words of their own ring
       from its base, reads likewise; unread words never more than the ring holds; the free space and
       the request counting the reservation that arrives in the cycle, the request never at or past
       ``HIGH`` and always given below ``LOW``; the plane urgent exactly while its level is below
       ``URGENT`` and its generator is active or a reservation or a reserved beat is on its way
     - smtbmc yices, k-induction
     - full
     - 89 s
     - proved
   * - ``pbuf_stage``, tasks ``depth3`` and ``depth4``
     - ``mdp_pbuf_stage``, DEPTH 3 and 4
     - the count follows pushes and takes; the tagged beat is written exactly once, with its plane,
       address, publish flag and burst, marked dead if its plane was flushed, after every older beat of
       its plane and within DEPTH takes
     - abc pdr
     - full
     - 41 s
     - proved
   * - ``pbuf``, tasks ``queue``, ``tag``, ``write`` and ``publish0`` to ``publish5``, with
       ``pbuf_rings``, tasks ``ring0`` to ``ring5``
     - ``mdp_pbuf`` with its rings, pass sequencers, staging queue and RAM slots, package sizes
       except a staging queue of 4 beats (``STAGE_DEPTH``), RAM macros with free read data, 8 data
       bits; every layer rotated or not, with any strip walk
     - for every plane, rotated or not: every beat that arrives finds room; the tagged accepted
       beat is written to the RAM at most once, and within 2 x 4 + 1 cycles unless its plane is
       flushed; only if its plane was not flushed (its layer neither started nor hit) since it was
       accepted; with its plane, address, data, publish flag and burst size; at the next word of
       its plane's ring as loaded, inside the ring; and with fewer than a ring of its plane's
       earlier words unreleased, so the word it lands on has been read, and for a rotated plane
       released by the last pass of its strip (no overrun)
     - smtbmc bitwuzla (``queue``, ``tag``, ``write``) and yices (the others), k-induction
     - full
     - 337 s (``pbuf``), 285 s (``pbuf_rings``)
     - proved
   * - ``pbuf``, task ``reach``
     - as above, walks by the checker's rules of at most 3 strips of 3 tiles
     - covers the tagged beat written alone and with a partner in the other column, behind unread
       words of its plane, as the last beat of a two-beat burst, dropped by a flush, of a rotated
       plane, and of an unrotated plane after a write of a rotated one; and a strip of a rotated
       plane read by a first pass and released by its last
     - smtbmc bitwuzla, cover
     - 24 steps
     - 74 s
     - all reached
   * - ``pbuf``, task ``reach_strip``
     - as ``reach``
     - covers a whole strip walk of a rotated plane: a strip of 3 tiles read by a first pass and
       released tile by tile by its last
     - smtbmc bitwuzla, cover
     - 40 steps
     - 97 s
     - reached
   * - ``fetch_agen``, tasks ``luma`` and ``chroma``
     - ``mdp_fetch_agen``, CHROMA 0 and 1, pitch below 1 KB and crops within 16 surface rows
     - a frame walks only after a start of a visible, walked and used plane; its rows in order and,
       in each row, the beats that hold the row's needed bytes; every burst inside the plane's surface
       window and inside one 128-byte block
     - smtbmc bitwuzla, k-induction of 3 steps
     - full
     - 192 s (``luma``), 118 s (``chroma``)
     - proved
   * - ``fetch_agen_facts``, task ``arith``
     - the facts of the pitch product that the tasks above give the solver, on free values within
       their bounds
     - a product of a row count and the pitch sums, steps and grows with the rows, and the
       generator's row offset equals the byte product's beats within the address space
     - smtbmc bitwuzla
     - full
     - 67 s
     - proved
   * - ``fetch_agen_wide``
     - ``mdp_fetch_agen``, CHROMA 0, full widths: any 32-bit base and 16-bit pitch, any crop and
       source rectangle the checker accepts
     - as ``luma``, with every pitch product a free value bound by the facts of the tasks below
     - smtbmc bitwuzla, k-induction of 3 steps
     - full
     - 244 s
     - proved
   * - ``fetch_agen_facts``, tasks ``sums``, ``steps``, ``ordered``, ``exact``, ``follows`` and
       ``range``
     - the facts that ``fetch_agen_wide`` gives the solver, one per task, on free values at full
       widths
     - those of ``arith``, that two products of one pitch are equal for equal rows and differ by the
       row step for rows one step apart, and that a product is whole beats and below 2^33 for rows
       below 2^17
     - smtbmc yices (bitwuzla for ``ordered`` and ``range``)
     - full
     - under 1 s each
     - proved
   * - ``fetch_agen_facts``, task ``offset``
     - ``mdp_fetch_agen``, CHROMA 0, full widths
     - the row offset register holds the beats of the byte product of the first row and the pitch
       that the generator held one cycle earlier
     - smtbmc yices, k-induction of 3 steps
     - full
     - under 1 s
     - proved
   * - ``fetch_agen_strip``, tasks ``luma`` and ``chroma``
     - ``mdp_fetch_agen`` with its strip walk, crops of up to 128 surface columns and 512 rows, pitches
       below 32 tiles
     - for a rotated plane, whose walk the harness derives from the crop and the source rectangle by the
       specification's tables, every burst is one whole tile inside the plane's window of tiles, at
       ``BASE`` + (ty x ``PITCH`` + tx) x 128, in walk order (strip by strip, tile by tile in the
       rotation's directions), each tile once a frame, and the walk ends after its last tile; an
       unrotated start leaves the strip walk idle
     - smtbmc bitwuzla (k-induction)
     - full
     - 57 s (``luma``), 32 s (``chroma``)
     - proved
   * - ``pbuf_pass``, tasks ``luma``, ``chroma`` and ``reach``
     - ``mdp_pbuf_pass`` with ``mdp_pbuf_ring``, a buffer of 16 words in segments of one tile, walks of at
       most 3 strips of 3 tiles
     - a pass reads every published tile of its strip once per needed line, never before the tile's
       publication or after its release; words are released only by the last needed pass of their
       strip or by a strip with no needed line; the level stays within the reservation and the ring,
       and the free space counts the tile issued in the cycle;
       ``reach`` covers a pass that is not its strip's last, a read after the ring wrapped, both word
       drops, a skipped strip and a whole frame read and released
     - abc pdr (``reach``: smtbmc cover)
     - full (``reach``: 40)
     - 255 s (all three tasks at once)
     - proved, all covers reached
   * - ``fetch_ret``, tasks ``legal_slave`` and ``any_slave``
     - ``mdp_fetch_ret``, MAX_READS 2, LOST_CYCLES 8, with the AR register and a free ``ARREADY``
     - never more than MAX_READS bursts in flight, counted at the unit and, with a legal slave, at
       the AXI interface, where only accepted bursts are outstanding; every written beat is a good beat of the current epoch, for the plane of
       its ID's oldest burst, with its data, last flag and burst size, and every such beat of a layer
       that is not hit is written; an error on any beat of a current burst, the last one included,
       hits its layer, and a hit or error event lands only on the layer of the beat's ID
     - abc pdr
     - full
     - 128 s (both tasks at once)
     - proved
   * - ``wb_axi``, task ``legal_slave``
     - ``mdp_wb_axi``
     - ``AWVALID``, ``WVALID`` and ``BREADY`` low in reset; at most 64 writes from the AW handshake to the
       response, counting the AW presented; AW and W held while stalled; AW carries the burst taken, one
       at a time, and its words are released at the AW handshake with its ``AWLEN``; fixed AW fields;
       no W during the idle gap; ``o_error`` only for a counted error response; idle exactly when every
       burst has sent its last beat and has its response; the master's counts match the channels
     - abc pdr
     - full
     - 96 s
     - proved
   * - ``wb_axi``, task ``stray_response``
     - ``mdp_wb_axi``, any B response
     - every property of ``legal_slave``, with a B response at any time: one with no write past its AW
       handshake is ignored, and an early one (before the last beat of the burst it answers, or in that
       beat's cycle) counts and is an error whatever its ``BRESP``
     - abc pdr
     - full
     - 181 s
     - proved
   * - ``regs_commit``, task ``banks``
     - ``mdp_regs_bank`` with ``mdp_regs_commit``, package sizes (two outputs, four layers, write-back,
       10,846 bank bits)
     - every active bank keeps its value except in the cycle after a commit of its owner, when it
       equals the shadow bank of the commit cycle (a layer with the checker's derived values), or after
       a reset, when it holds its reset value; a layer is copied by its shadow owner's commit and
       otherwise released by its active owner's commit, with only ``OWNER`` changed; GO stays pending
       from its write to its owner's commit or rejection; a commit only with GO pending and a ready,
       good verdict, a rejection only with a ready, bad one
     - smtbmc bitwuzla, k-induction, k = 4
     - full
     - 15 s
     - proved
   * - ``regs_commit``, task ``points``
     - as above
     - a pending GO is committed or rejected exactly when its verdict is ready at a commit point:
       the commit-line event or a stopped port for an output, a cycle with write-back idle for
       write-back
     - smtbmc bitwuzla, k-induction, k = 4
     - full
     - 3 s
     - proved
   * - ``vp_timing``, task ``any_settings``
     - two copies of ``mdp_vp_timing`` with ``mdp_vp_output``, same settings and resets, each with its
       own FIFO head
     - the two copies drive the same sync, DE, field, frame pulse, position and settings in every
       cycle, report the same running level and send the same commit-line and field-1 events
     - smtbmc bitwuzla, k-induction, k = 3
     - full
     - 11 s
     - proved
   * - ``vp_timing``, task ``checked_settings``
     - as above, enabled settings passing the checker's rules 0 and 1
     - as above, and the line count sent with the events is the same in both copies outside the
       active area
     - smtbmc bitwuzla, k-induction, k = 3
     - full
     - 16 s
     - proved

The harnesses assume what the neighbouring units guarantee, and those guarantees are checked by
assertions in simulation. The ring proof assumes that a ring is loaded only with a flush and with a ring
that the checker accepts, that reservations fit the free space, that beats arrive only for reserved words
and are published after they arrive, that grants stay within the data level and that each grant is
released in the next cycle. The staging queue proof assumes that the buffer takes only a staged beat and
pushes only into room and never into a plane flushed in the same cycle. The line proof of the port writer
assumes that no line has more than 1,920 beats (``HACT`` of 3,840), counted from the frame start or from
the last beat that ended a line. The write-back proof assumes that
a word is held until it is taken, that a last word comes only for a burst past its AW handshake, and, in
``legal_slave``, that the slave responds only to bursts whose last beat has gone.

The commit proof drives shadow writes, GO, the checker's verdicts and derived values, commit-line and
field-1 events, the port running levels, write-back's busy flag and the table signals freely. It assumes
only a reset at the start and that a port never sends both events in one cycle. Since the verdicts are
free, the proof also covers a layer whose shadow owner and active owner commit in the same cycle, which
rule 9 of the checker excludes, and there the copy wins. The task ``banks`` states nothing about when the commit
point falls, so it holds for any rule that decides it. The task ``points`` states the rule of the
interface specification, section Commit point, and must follow it when that rule changes. The harness
connects to the ports of the two modules only. The tables are not covered, since their active copies are
filled by the sequencers over up to 1,024 cycles and the frame start waits for them.

The port proof runs two copies of the port-side timing generator and output stage from the same settings
transfers and the same port resets, and gives each copy its own free FIFO head (valid, header flag, tag
and pixels) in every cycle. Induction needs to know that the copies agree inside, so the proof script
ties the registers of both timing generators (and, in ``checked_settings``, the line mode and taken flag
of both output stages) to harness inputs, and the harness asserts that they match. Registers without a
reset (the arrived settings and the three derivation steps) are asserted equal from one to four cycles
after the first settings arrive. The task ``checked_settings`` also asserts that enabled settings stay
checked through the load and that a taken line lies inside the active area. The event queue and the
event crossing of ``mdp_vp`` are not part of the proof. They read the timing generator's events and
position, the line count and the crossing's busy flag, and no FIFO state.

A two-copy property cannot be written in one module, so simulation checks its parts. The assertion
``output_pins_from_timing`` of ``mdp_vp_output`` checks that each pin and position output is the
registered value of the timing generator's outputs and the polarity bits, whatever the FIFO head.
``mdp_vp_timing`` has no input from the FIFO. ``output_step_once`` and ``output_step_each_line`` check
that the line count steps exactly once per active line, ``output_shown_taken`` that a shown line waits
for its last pair, and ``timing_events_in_blanking`` that both events fall outside the active lines, so
the count an event carries is the number of active lines since the port reset. The commit properties are
written as ``bank_output_at_commit``, ``bank_wb_at_commit`` and ``bank_layer_at_commit`` in
``mdp_regs_bank``, and ``commit_needs_good_verdict``, ``reject_needs_bad_verdict`` and
``commit_at_point`` in ``mdp_regs_commit``.

Every task is proved. The run times above are the wall times of one ``make formal`` run on two cores
while other jobs ran on the machine, with the tasks of a proof run together, and the whole set took 4 minutes.
``pulse_sync:timer`` and ``vp_writer_line`` were added later and timed alone with ``make formal
PROOF=name`` on three shared cores of a machine with a load average of 19. The tasks of
``regs_commit`` and ``vp_timing`` were timed one at a time on the same machine, and the fetch proofs with
one ``make formal PROOF=name`` run each, two of them at once. ``fetch_ret`` took 128 s with its harness's
AR register, on a machine with a load average of about 15. On the present
address generator harness, with a load average of about 15 on the machine's 8 cores, ``fetch_agen`` took
312 s and ``fetch_agen_wide`` 244 s, run together, and ``fetch_agen_facts`` took 91 s. A later run of the
four, all at once with a load average of 10 to 12, took 133 s (``fetch_agen:luma``), 96 s
(``fetch_agen:chroma``), 180 s (``fetch_agen_wide``) and 78 s (``fetch_agen_facts``, all tasks). The tasks of a
proof run one after another, so the table gives the wall time of each ``fetch_agen`` task and the solver
time of each ``fetch_agen_facts`` task. The tasks
``reset_sync:hold_shared``, ``afifo:any_reset``, ``pulse_sync:any_reset`` and ``wb_axi:stray_response``
first failed on the RTL. Resets of one domain a few cycles apart could hold one side of the reset bridge
again after it was released while the other side ran on, which let an async FIFO read a discarded word
and a pulse crossing lose a pulse, and write-back counted a B response that came before its AW handshake.
Both were fixed in the RTL (see the design guide, section Crossings), and the ``lib_afifo_double_*`` and
``lib_pulse_double_*`` tests repeat the double reset in simulation. The ``lib_word_*`` tests send numbered
words of random value through ``mdp_word_sync`` at clock ratios from 1:16 to 16:1, with resets of either
side in idle and in mid-traffic and, in ``lib_word_double_*``, with double resets. Every received word must
be a later word than the last, carry the value it was sent with and lose no more words than there were
resets, and every word sent after the last reset must arrive.

The address generator proof assumes only what the checker guarantees of a visible layer's used plane:
a defined format of the plane's layer, no ``FIELD_FETCH`` with a two-plane format or with scaling, a crop
of at least one pixel, at most 3840 pixels wide and ending by 65535, base and pitch multiples of 32, the
crop's bytes within the pitch, and a source rectangle inside the crop as the interface specification,
section Derived values, gives it (with ``FIELD_FETCH``, ``src_y`` is ``CROP_Y`` plus an even number of
rows and the field's rows end within the crop). The surface window and the needed bytes of each row are
computed in the harness from the interface specification, sections Byte ranges of a row and Fetch. The
size is reduced by bounding the pitch and the surface rows of the crop, and the 32-bit base stays free.
Induction reads the generator's latched settings, setup pipeline and walk registers, which the proof
script ties to harness inputs. Because the solver cannot follow products of the pitch through
induction, the walk tasks are given four facts of the product at the terms where they are needed, and
the task ``arith`` of ``fetch_agen_facts``, which reads the same harness, proves those facts for every
value within the bounds. The tasks are split over three proofs so that each proof runs within the time
limit of ``make formal``.

The proof ``fetch_agen_wide`` walks the same harness at full widths, for a luma plane. There the solver
cannot work through the multipliers at all, so once the state inputs are tied, the proof script merges
the harness's copy of the generator's row offset product into the generator's own and replaces every
multiplier by a free value (``cutpoint``). The free values are bound only by facts that hold for real
products: the four facts above, that a product is whole beats and below 2^33 for rows below 2^17, and
that two products of one pitch are equal for equal rows and differ by the row step for rows one step
apart. The last fact relates each product to the product of equal rows in another term and to its own
value one cycle earlier, which the harness keeps in registers, since a free value has no tie to its own
earlier value. The tasks ``sums``, ``steps``, ``ordered``, ``exact``, ``follows`` and ``range`` of
``fetch_agen_facts`` prove one fact each for free values at full widths with the real multipliers.
``ordered`` takes the sum and the range as given from their own tasks and leaves its products free as
well. Whatever the walk proves for every value the facts allow therefore holds for the real products. A
generator that formed its row offset in another way would not be merged with the copy, so its product
would be left free and the walk would fail. The task ``offset`` checks the generator's own row offset
register at full widths, without the copy, against the byte product of the first row and the pitch that
it held one cycle earlier.

``fetch_agen_wide`` replaces the former task ``wide`` of ``fetch_agen_facts``, which walked the same harness
at full widths with the real multipliers and 10 steps of induction. After the row offset fix described
below, neither its base case nor its induction decided within the 400 s limit of ``make formal``.
``fetch_agen_wide`` decides the same properties at full widths by cutting the pitch products to free
values bound by the facts proved of real products, and the test list runs it as
``formal_fetch_agen_wide``. No chroma plane is proved at full widths.

The walk states each burst's address in bytes from its row's start and ties the generator's state
register, which must hold one of the three states. Three further assertions measure the burst from the
window start without the address wrap: its offset (``burst_offset_follows``), the needed bytes of its row
(``row_in_crop``) and its end (``burst_in_rows``). ``burst_in_window`` follows from them directly.
Without them the full-width induction does not finish within the limit. They hold at reduced size as
well, so ``luma`` and ``chroma`` prove them too.

The read return proof assumes that the fetch issues only below the read limit, for a layer that is
neither hit, draining nor starting, with one to four beats, and a chroma plane only on a video layer,
and that every layer with bursts outstanding returns a beat before its quiet time runs out, so no burst
is forgotten. In ``legal_slave`` the slave also returns beats only for IDs with a burst open at the AXI
interface. Forgetting quiet bursts is therefore not proved. Data are checked on one free bit, since the
unit never looks at the data.

The full-width walk, then a task of ``fetch_agen_facts`` with 10 steps of induction, first failed on the
RTL. The generator formed the row offset of a frame's first row as ``(row_first_r * pitch_r) >> 5`` in a
27-bit context, so the product was cut to 27
bits before the shift, and a first row at 2^27 bytes or more past the base (for example row 14769 of a
52032-byte pitch, 0x2DCDC740 bytes) was fetched from an address a multiple of 2^27 bytes too low (here
0x28000000), outside the surface window. The generator now forms the product at the full address width
before the shift, which is exact within the address space. The memory test
``memory_cex_far_rows`` repeats the case in simulation, where the assertion ``burst_in_window`` of
``mdp_fetch_agen`` checks every burst. With the cut product put back on a copy of the generator, the task
``fetch_agen_facts:offset`` fails in 6 s, a first row of 65536 at a pitch of 32768 bytes (2^31 bytes past
the base) giving a row offset of 0, and ``fetch_agen_wide`` fails its induction in 14 s.

The write side of ``mdp_pbuf`` is proved as a whole, with its rings, staging queue and RAM slots,
and the guarantees that it needs of its neighbours become assumptions of the harness, each stated with
a comment: a reset at the start; a burst of one to four beats issued only for a plane whose ring, as
loaded at its layer's last start, the checker accepted (at least one segment, inside the buffer), only
within the plane's free space and never in a cycle that starts or hits its layer; a beat only two cycles
after a cycle in which the buffer was ready (the R register and the output register of the fetch); a
beat of a plane that is not flushed only for space reserved since the plane's last flush (the fetch
drops the beats of older epochs); and, since a plane's bursts return in order, a last beat that carries
its burst's number of beats, at most four. Starts, hits, the ring settings, each layer's rotation and
strip walk, the plane requests and the layers' room are free, so rotated and unrotated planes are proved
together, in any mix. Disjoint rings are not assumed, since every property concerns the beat's own
plane; that a write never lands in another plane's data follows from the write landing in its own ring
and from the checker's rule that rings do not overlap.

The harness lets the solver tag one accepted beat of free plane and value and follows it through the
staging queue and the RAM command to its write, counting the words of its plane that arrived before it
and are not yet read. Bit 0 of the data marks the tagged beat and bits 1 to 7 carry a free value; the
other bits are zero, since the buffer moves every data bit alike and never looks at them. For each plane it keeps a reference since the plane's
last flush: the ring as loaded, the reserved words not yet arrived, the arrived words not yet published,
the beats of the burst that is arriving and the ring offset of the next beat. The proof script ties
the rings' registers, the pass sequencers' registers, the staging queue's entries and the RAM command
registers to harness inputs, as in the ring proof. The lemmas fall into 15 groups: the staging queue,
the command slots, each ring's settings and write pointer and each pass sequencer (``queue``), the
tagged beat's place (``tag``), the properties (``write``), and for each plane the accounts of its reserved space (``ringN``) and its unpublished words, which equal
the beats of its arriving burst plus the bursts of its staged and commanded last beats (``publishN``). One induction over all of them does not finish, so each task
proves one group and assumes that the other groups held in every earlier cycle; the ring groups are
in a proof of their own, ``pbuf_rings``, so that each proof finishes within the time limit. Together the tasks
prove every group: in the first cycle in which any group fails, all groups held before it, so the task
of that group would have found the failure. The staging queue has 4 beats instead of 8, since the
publish tasks did not finish within 500 s each with 8; the parameter ``STAGE_DEPTH`` of ``mdp_pbuf``
keeps 8 in the design. The read side (grants, the read pipeline and the push ports) is checked in
simulation only.

A rotated plane is written as an unrotated one is, and only its reads differ. The last pass of a strip
retires each tile from the level as it reads it, and the buffer releases the tile's reserved space in
the next cycle with the read. An earlier pass releases nothing, and a strip with no needed line retires
each tile once it has arrived and releases it in the next cycle without a read. The reference counts
these words as being released, as it counts a grant, so for a rotated plane the words that are not yet
released include every published tile of a strip that a later pass still reads. The group ``queue``
holds, for each plane, the lemmas of its pass sequencer that the accounts need:

- it is idle unless its layer is rotated;
- it needs one tile outside a pass and at least one tile in a pass;
- a skip counts as its strip's last pass, so it retires every tile that it releases;
- a tile judged ready stays published until the pass acts on it, so a retire never exceeds the level;
- a skip releases one tile, never in a cycle in which a read of the same plane releases, since the
  buffer ORs the two.

For a rotated plane, ``tag_not_overrun`` therefore states that the word the tagged beat lands on has
been released. The proof ``pbuf_pass`` shows that a pass releases a tile only in the last needed pass
of its strip or in a skipped strip, in tile order, and the two together show that a write never lands
on a word of a strip that a later pass still reads. Which tiles a pass reads, and when, are left to
``pbuf_pass``. Here the walk is free at every start, at package widths, so the write side holds for any
walk, including walks that the checker rejects.

The cover tasks take walks by the checker's rules at the size of ``pbuf_pass``: at most 3 strips of 3
tiles, lines within the strips and ``ROTATION`` 2 rejected. Each covered frame is therefore one that the
checker accepts. ``reach`` reaches its last point, a strip released by its last pass, in step 18 of 24.
``reach_strip`` reaches a whole strip walk at that size, a strip of 3 tiles read by a first pass and
released by its last, in step 36 of 40. The two cover tasks write their traces by simulating the
solver's witness (``vcd_sim``), since the solver's own trace of 36 steps of this design took longer than
the time limit.

The run times are the wall times of each task, with the tasks run one after another while the same
tasks without rotated layers ran beside them, on a machine with a load average of 10 to 17 on its 8
cores. Without rotated layers the tasks took 298 s (``pbuf``), 225 s (``pbuf_rings``) and 90 s
(``reach``), so admitting rotated layers and the task ``reach_strip`` add 3 minutes of wall time (613 s
to 793 s) and 2.4 minutes of solver process time (357 s to 501 s).

The same properties are written in ``mdp_pbuf`` for simulation, where one accepted beat at a time is
followed by its plane and address: ``tracked_written_once``, ``tracked_written_in_time``,
``tracked_write_fields`` and ``tracked_not_overrun``, with ``beat_at_next_word`` for the ring offset,
``write_in_own_ring`` for the ring, ``flushed_plane_quiet`` for the beats of a flushed plane, which are
never written, and ``stage_push_accepted`` for the room. Two one-line faults on a copy of the RTL were
found by a bounded check of the same harness: writing each beat one word past its ring pointer failed
``tag_in_own_ring`` at step 7, and leaving a RAM command column valid after its write, so that a beat is
written again, failed ``tag_epoch_current`` and, checked alone, ``tag_written_once`` at step 9. These
checks ran the properties of ``write`` without the lemmas, for 10 and 12 steps from reset.

These simulation assertions count releases as the buffer makes them, so they follow rotated planes as
well, and the ``memory_rot_*`` tests run them on rotated layers. The memory testbench
binds two checkers for what rotation added. ``tb_pbuf_check``, bound into ``mdp_pbuf``, asserts
``ring_accounts`` (each plane's reserved words are the words not yet arrived, not yet published,
readable or being released, a pass's releases included) and ``read_apart_from_skip``. ``tb_pass_check``,
bound into ``mdp_pbuf_pass``, asserts the pass sequencer lemmas above as ``pass_known_state``,
``pass_idle_unrotated``, ``pass_needs_tile``, ``pass_skip_last``, ``pass_ready_published`` and
``pass_release_tile``.

Three one-line faults of rotated reads were put on a copy of the RTL. A read of a rotated plane that
releases its words in every pass, as a grant does, fails the induction of ``pbuf_rings:ring0`` (and
``ring_accounts`` in ``memory_rot_formats``). A skipped strip that releases its tiles without retiring
them from the level fails the same induction. A sequencer that retires and releases tiles in every pass,
not only in the last, keeps the accounts whole, so ``pbuf_rings:ring0`` still holds, and
``pbuf_pass:luma`` fails ``release_in_last_pass`` at step 14.

``WLAST`` is passed through from the write FIFO, so it is checked by the simulation assertion of
``mdp_wb_axi`` and not by the proof.

Coverage
========

Line and branch coverage are measured on the RTL of the shipped file list with Verilator's own
instrumentation, over every unit and top-level simulation of the test list. The coverage build of the
top-level testbench counts the lines and branches of six files only: ``mdp_top``, ``mdp_layer`` and
``mdp_layer_gearbox``, which no other testbench builds, ``mdp_wb_ctrl`` and ``mdp_fetch_ret``, whose last
points only the top-level tests reach, and ``mdp_pulse_sync``, which the other tests leave one branch
short of. In the suite of 451 entries, the data of every test but the top-level ones reached every line
and branch of the other files that the whole suite reached. In the suite of 459 entries the unit tests
alone reach every point of those files but the two of ``mdp_vp_output`` that a later fix removed (see
below). Counting every file made the top-level tests
about 1.7 times slower than on the plain build. The cover points of this plan are SVA ``cover property``
statements in the testbench module ``tb_cover_plan``, which is bound into ``mdp_top`` in the coverage
build of the top-level testbench. The points of write-back's checker rules are also in ``tb_regs_cover``,
bound into ``mdp_regs_commit`` in the coverage build of the register file's testbench. A point counts as
hit when it is hit at either level.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``MDP_COVERAGE=1 make test``
     - builds every testbench with ``--coverage-line --coverage-user`` in a folder of its own (name
       ending in ``_coverage``), the top-level one with the lines of all but the six files above
       switched off by a ``coverage_off`` configuration, and writes each run's points to
       ``build/coverage/TEST.PID_N.dat``
   * - ``make coverage``
     - merges the data with ``verilator_coverage``, prints the figures of each file and of the whole RTL,
       then the lines and branches hit in each file with the builds that count it (top level, unit tests
       or both), as the results below give them, and the hits of every cover point, writes annotated
       sources to ``build/coverage_report/annotated``, and fails when a rule below is broken
   * - ``make coverage HOLES=1``
     - also lists every line and branch that no run reached
   * - ``make ci``
     - runs the whole suite on coverage builds and then ``make coverage``

A line counts when ``verilator_coverage --write-info`` lists it, and it is hit when any point on it was
hit in any run of any build. A branch is one of Verilator's branch points: each outcome of an ``if``
(with or without ``else``) and of a conditional operator in procedural code. Branch points are merged over
instances and builds by file, line, column and kind. Case items count as lines. Continuous assignments
carry no points, so logic written as ``assign`` statements is not measured, and neither are expression,
toggle or state-machine coverage.

``make coverage`` fails when any of these holds:

- there is no data, or a data file is older than a file of ``rtl/``;
- a line of the merged data or of the info file cannot be parsed;
- a module of the file list has no data;
- line or branch coverage of the whole RTL, after exclusions, is below 90%;
- a cover point has no data or was never hit;
- an exclusion matches no point.

Exclusions
----------

Each line of ``dv/coverage/exclusions.txt`` gives a file, a line or an inclusive line range, the points
excluded (``line``, ``branch``, ``branch:KIND`` with a kind such as ``else`` or ``cond_then``, or
``all``) and a reason. These reasons are accepted:

- code compiled only for simulation checks (inside ``ifndef SYNTHESIS``), which drives no output;
- the ``default`` item of a case that lists every value of its selector;
- a case item of a function that ends in ``return``, whose line counter Verilator places after the
  return so that it never counts (the branch points inside such an item still count);
- a constant function that is only evaluated at elaboration to build a ``localparam`` table;
- a branch that a proof of this plan shows is never taken while the unit's inputs keep their rules, with
  the proof named in the reason.

Reachable code that no test reaches is never excluded. It stays in the figures and is listed below.
The proof of an excluded branch runs in the test list, so the exclusion holds only while that proof
passes.

Cover points
------------

Each point is sampled on the core clock outside reset. A layer counts when its frame starts on an output
with the layer visible.

.. list-table::
   :header-rows: 1

   * - Points
     - Case
   * - ``nv12_odd_x_odd_w``, ``nv12_odd_y_odd_h``
     - an NV12 video layer with an odd crop origin and an odd crop width (or height)
   * - ``go_on_commit_line``
     - a GO write for an output in the cycle of its commit-line event while its port runs
   * - ``error_on_last_beat``
     - a read response with ``SLVERR`` or ``DECERR`` on the last beat of a burst
   * - ``interlaced_odd_total``
     - a frame start of an interlaced output whose two field totals add up to an odd number of lines
   * - ``scaled_at_right_edge``, ``scaled_at_bottom_edge``
     - a scaled video layer whose window ends exactly at the right (bottom) edge of the active area
   * - ``gfx_FORMAT`` (10 points), ``video_FORMAT`` (14 points)
     - every format a graphics or a video layer accepts
   * - ``scale_h_up``, ``scale_h_down``, ``scale_v_up``, ``scale_v_down``
     - a scaled video layer with a step below or above 1 in each direction
   * - ``alpha_global``, ``alpha_pixel``, ``alpha_combined``, ``alpha_straight``, ``alpha_premult``
     - every alpha mode, and straight and premultiplied color
   * - ``wb_FORMAT`` (7 points), ``wb_scale_down``, ``wb_scale_up``
     - a write-back frame in each write-back format, and scaled down and up
   * - ``reject_RULE`` (14 points), ``wb_reject_RULE`` (5 points)
     - a rejection of an output with each checker rule in its cause, and of write-back with each of its
       own rules
   * - ``rot_90``, ``rot_270``, ``rot_FORMAT`` (12 points)
     - a rotated layer in each direction, and in every format that can be rotated
   * - ``rot_one_pass_first``, ``rot_one_pass_last``
     - a rotated layer whose first (last) strip is read by one pass only
   * - ``rot_skip_first``, ``rot_skip_last``
     - a rotated layer with ``FIELD_FETCH`` whose first (last) strip has no line of the field
   * - ``rot_head_trim``, ``rot_tail_trim``, ``rot_head_word``, ``rot_tail_word``
     - a rotated plane whose passes skip bytes before the first (after the last) sample, and one that skips
       a whole word there

Results
-------

The figures below were measured by ``make coverage`` after ``make test`` on coverage builds (``make ci``)
of the suite of 578 entries, with the eleven exclusions of the list (143 points), and are the per-file
table of that report summed by unit. The mutants run on mutated copies of the design and write no
coverage. Every counted line and every branch is reached. The ``else`` of the quiet counter of
``mdp_fetch_ret``, taken when two layers run out of their read time in the same cycle and the second
waits a cycle, is reached only by ``memory_lost_two_layers``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit
     - Branches hit
   * - Register file
     - 908 of 908
     - 306 of 306
   * - Fetch and pixel buffer
     - 818 of 818
     - 278 of 278
   * - Unpacker and chroma upsampling
     - 409 of 409
     - 84 of 84
   * - Layers, scaler and layer matrix
     - 523 of 523
     - 148 of 148
   * - Blenders
     - 188 of 188
     - 26 of 26
   * - Post-processing
     - 111 of 111
     - 20 of 20
   * - Video ports
     - 342 of 342
     - 105 of 105
   * - Write-back
     - 513 of 513
     - 194 of 194
   * - Monitor and starvation counter
     - 143 of 143
     - 58 of 58
   * - Synchronizers, FIFOs, RAM wrappers and top level
     - 213 of 213
     - 93 of 93
   * - Total
     - 4,168 of 4,168 (100.0%)
     - 1,312 of 1,312 (100.0%)

The run of the suite of 545 entries before these figures left eight points unreached. The line and the
branch of ``mdp_vp_output`` at line 134 were removed with the fix of the port restart after a held frame
start (below). The other six were reachable, and each is now reached by a test of the list:

.. list-table::
   :header-rows: 1

   * - Place
     - Why it read zero
     - Change and test
   * - ``mdp_fetch_agen``, the four case items of ``unit_to_byte``
     - Each item ended in ``return``, so Verilator never counted it. An exclusion of lines 119 to 122
       covered these items until rotation moved the function 30 lines down. The exclusion then matched
       other lines of the same file, so the report took no note of it.
     - The items assign the product and the function returns once at its end. The exclusion is removed.
       ``memory_formats`` reaches the items of 1, 2, 3 and 4 bytes.
   * - ``mdp_fetch``, the write-back arm of the walk start
     - No test gave a layer to write-back. The memory-side testbench starts from random register values,
       and before rotation the owner field of a layer held the write-back code at time zero, ahead of the
       reset and the clearing of the banks. Rotation widened the layer bank, so the random values changed.
     - The testbench pulses the frame start of the starting layer's owner, and ``memory_wb_owner`` starts
       linear and rotated layers lent to write-back on write-back's start alone, with every word checked.
   * - ``mdp_wb_ctrl``, line 172, the ``else`` outcome of the conditional operator
     - The branch is taken when write-back accepts a ``START`` of a layer whose scaled source is empty, so
       that the layer is not visible and the frame goes straight to draining. The error seeds, the only
       random tests that capture a layer, write no ``START`` for such a layer, because the harness could
       not tell when a frame that writes nothing ends. Which run reached the branch before rotation has
       not been traced.
     - The harness ends a frame of a layer source without pixels as done from its start.
       ``top_wb_empty_layer`` captures such a layer (done raised, no AW) and then the same layer
       unscaled, bit-exact.

These six points were checked with coverage builds of the new and changed tests only (``MDP_COVERAGE=1
make test`` on ``memory_formats`` and ``memory_wb_owner``, then on ``top_wb_empty_layer``). On such a
subset ``make coverage`` stops at the files without data, so the points were read from the
``verilator_coverage --write-info`` listing of each test's data. ``memory_formats`` hits each of the four
items and leaves the write-back arm at zero, ``memory_wb_owner`` hits the write-back arm and the four
items, and ``top_wb_empty_layer`` takes each outcome of line 172 once. On a copy of the design whose
write-back arm gives no walk, or the walk of output 0's frame start, ``memory_wb_owner`` fails, and on a
copy that runs an empty capture as a full one, ``top_wb_empty_layer`` fails.

Every one of the 90 cover points is hit. The write-back rule points are hit only in the register
file's unit testbench (``regs_wb_rules`` hits all five, ``regs_random`` four), because no top-level test
yet commits a write-back program that breaks a rule. ``go_on_commit_line`` is hit by
``top_corner_go_commit_line``, which places every commit-line event of output 0 by its frame interrupt and
steps a GO one cycle at a time from ten cycles before to ten cycles after the event, repeating any offset
from -8 to +8 that the clock crossing skipped. A line of its log names the step whose GO completed in the
event's cycle. ``top_corner_write_commit_line`` does the same with a shadow write.

Before the two exclusions below, the whole suite left four points unreached. Two of them are excluded,
because a proof shows that their branch is never taken:

.. list-table::
   :header-rows: 1

   * - Place
     - Point
     - Proof
   * - ``mdp_pulse_sync``, line 91
     - the delivery timer of the simulation checks held at 3 with the request still unseen, which only a
       delivery later than the pulse crossing's bound would reach
     - ``pulse_sync``, task ``timer``
   * - ``mdp_vp_writer``, line 204
     - the write address held at the last word of the line store, which only a line longer than
       1,920 beats in a frame of enabled settings would reach
     - ``vp_writer_line``

The other two, the line and the branch of ``mdp_vp_output`` at line 134, dropped an armed line when a
header came to the head of the FIFO before the line's first pair. Before the fix of DR-29 only
``vp_stall_wrap`` reached them, through headers of lines that the port had already passed. After that fix
only the scenario ``restart_start`` of the port's unit testbench reached them, on a defect of the port
writer: a frame start held past a port reset (see the interface specification, section Port reset) that
came after the core saw the restarted port running but before the restarted port's first commit-line
event reached the core took the writer's frame base as the crossing reset had left it. Its first line
then carried the tag of the restarted port's line 0, and the writer passed its header to the FIFO, and
its data too unless the cut fell between them, before the event's own frame start two cycles later cut
the frame. The port showed that line as line 0 of the new frame.

The writer now takes a frame base only from an event that reached the core two or more cycles before the
frame start, which are the events that the start serves, and a frame start with no such event since the
last crossing reset stores nothing. No header of a line that the port may still take is then followed by
a header of another line before its data, so the branch was removed, and the assertion
``output_armed_data`` of ``mdp_vp_output`` checks in every test that runs a port that an armed port never
meets a header. The assertions ``writer_store_after_restart`` and ``writer_header_after_restart`` of
``mdp_vp_writer`` check that no beat is stored and no header is pushed for a frame whose start serves no
event since the last crossing reset. On the writer from before the fix, ``writer_store_after_restart``
fires in seed 31 of ``restart_start`` at the held frame start of 54.963 us.

The scenario resets the port after every third commit-line event, and that event's frame start comes 30
core cycles after it at the first reset and one cycle later at each further reset (54 resets, up to 83
cycles), across the arrival of the restarted port's first event about 45 cycles after it. A held start
that comes two or more cycles after that event shares its frame start. One that comes earlier shows
nothing at the port, and the port shows the frame of the event's own start, as the specification gives
it. The testbench's stand-in for the register file used to share a held start also with an event seen at
the same clock edge, one cycle short of the specification's boundary, and now shares it only with events
seen at an earlier edge. The test list runs seeds 31 (``vp_restart_start``) and 34
(``vp_restart_start_b``). On the writer from before the fix, 47 of seeds 1 to 60 failed, each with a
pixel of the held frame shown as line 0 (seed 31: pixel 0 is ``2e082e4c``, the held frame's, where the
testbench expects ``33b91528`` or the underflow color). With the fix, seeds 1 to 60 pass. A coverage run
of the port's unit tests alone (``MDP_COVERAGE=1 JOBS=2 make test TESTS=vp_``) reaches every line and
branch of ``mdp_vp``, ``mdp_vp_timing``, ``mdp_vp_output`` and ``mdp_vp_writer`` outside the exclusions.

The port's stall tests stall the core for more lines than the port's 8-bit tag can tell apart.
``vp_stall_wrap`` stalls one-pair lines (``HACT`` 2) in frames of 600 lines for 200 lines,
``vp_stall_field`` stalls two-pair lines of interlaced fields for 300 lines across the field-1 start, and
``vp_stall_tall`` stalls one-pair lines in frames of 40,000 lines for 34,000 lines, more than a signed
16-bit scale holds. The testbench allows lost lines only from the line before the stall until its own
estimate of when the core has caught up, plus three lines, and it checks every pixel shown against the
composed pixels of its line. ``vp_stall_tall`` is the longest of the port's tests and took 70 s of CPU
in ``make test TESTS=vp_stall`` on three shared cores.

``mdp_vp_writer`` no longer has a branch for a data push without a new read. A push with no read left is
the line's last, and the end of the line clears the read state first, so that branch could never be taken.
The assertion ``writer_push_reads_or_ends`` checks this in every test that runs the port, and the
``vp_writer`` proof shows it for every input sequence.

Cases not reached yet
=====================

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - A layer reading its first frame before the port's first commit-line event
     - the harness's early-read check fires (no probe reaches it, because the frame start waits for the
       commit's table copies, which end long after that event)
   * - Resets of two domains that overlap, at the top level
     - as for the resets of one domain above (the crossings alone are proved with resets of either side
       at any time, in the ``any_reset`` tasks of ``afifo``, ``pulse_sync`` and ``word_sync``)
   * - In the error seeds, a port restart whose first commit-line event may reach the core within a few
       cycles of the end of the table copies that a frame start waits for (``top_reset_port0_copy``
       covers it alone)
     - the frame start shared or not as the interface specification, section Port reset, gives it
   * - In the error seeds, a capture of a blender whose output's commit line is ``VACT`` (``top_wb_dr9``
       covers it alone)
     - a write-back GO that waits for the capture's end, placed against the blender's next frame start
   * - An early B response in the random and error seeds (``top_wb_early_b`` covers it alone)
     - the bus-error outcome and ``WB_STATUS``
   * - In the error seeds, a ``START`` of a layer lent to write-back whose scaled source is empty
       (``top_wb_empty_layer`` covers it alone)
     - the capture ends done without a write
   * - A capture whose port was reset before its source frame ended, with its last write response
       inside the bounds of the restart's frame start
     - the outcome of the capture and of that frame start
   * - A cropped or scaled capture of a blender cut after its last write
     - the outcome, which the harness's rule of ending an open capture by an idle read of ``WB_STATUS``
       would call done
