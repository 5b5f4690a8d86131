=========
Test plan
=========

The block is verified by unit testbenches for the hardest units and by the top-level C++ harness, which
checks every port against the transaction-level reference model. Both are written from the interface
specification. The project's test list names every test that runs today, and the design review table names
the tests that cover each review finding. This plan describes the top-level tests of the video layers and
the coverage that the suite reaches, and lists the cases that no test reaches yet.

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
   * - ``top_video_abgr8888_odd``, ``top_video_rgba8888_odd``, ``top_video_bgra8888_odd``,
       ``top_video_argb1555_odd``, ``top_video_argb4444_odd``
     - The DR-8 rounds with the RGB formats that the random seeds do not place on video layers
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

Coverage
========

Line and branch coverage are measured on the RTL of the shipped file list with Verilator's own
instrumentation, over every unit and top-level simulation of the test list. The cover points of this plan
are SVA ``cover property`` statements in the testbench module ``tb_cover_plan``, which is bound into
``mdp_top`` in the coverage build of the top-level testbench. The points of write-back's checker rules are
also in ``tb_regs_cover``, bound into ``mdp_regs_commit`` in the coverage build of the register file's
testbench. A point counts as hit when it is hit at either level.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
   * - ``MDP_COVERAGE=1 make test``
     - builds every testbench with ``--coverage-line --coverage-user`` in a folder of its own (name
       ending in ``_coverage``) and writes each run's points to ``build/coverage/TEST.PID_N.dat``
   * - ``make coverage``
     - merges the data with ``verilator_coverage``, prints the figures of each file and of the whole RTL
       and the hits of every cover point, writes annotated sources to ``build/coverage_report/annotated``,
       and fails when a rule below is broken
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
- a constant function that is only evaluated at elaboration to build a ``localparam`` table.

Reachable code that no test reaches is never excluded. It stays in the figures and is listed below.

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
   * - ``reject_RULE`` (12 points), ``wb_reject_RULE`` (5 points)
     - a rejection of an output with each checker rule in its cause, and of write-back with each of its
       own rules

Results
-------

The figures below were measured by ``make coverage`` after every test of the list had run on coverage
builds, with the ten exclusions of the list (112 points). The mutants run on mutated copies of the
design and write no coverage.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit
     - Branches hit
   * - Register file
     - 765 of 765
     - 250 of 250
   * - Fetch and pixel buffer
     - 425 of 425
     - 156 of 156
   * - Unpacker and chroma upsampling
     - 400 of 400
     - 88 of 88
   * - Layers, scaler and layer matrix
     - 490 of 490
     - 140 of 140
   * - Blenders
     - 188 of 188
     - 26 of 26
   * - Post-processing
     - 111 of 111
     - 20 of 20
   * - Video ports
     - 354 of 356
     - 113 of 116
   * - Write-back
     - 508 of 508
     - 193 of 194
   * - Monitor and starvation counter
     - 150 of 150
     - 60 of 60
   * - Synchronizers, FIFOs, RAM wrappers and top level
     - 102 of 102
     - 46 of 46
   * - Total
     - 3,493 of 3,495 (99.9%)
     - 1,092 of 1,096 (99.6%)

Every one of the 66 cover points is hit. The write-back rule points are hit only in the register
file's unit testbench (``regs_wb_rules`` hits all five, ``regs_random`` four), because no top-level test
yet commits a write-back program that breaks a rule. ``go_on_commit_line`` is hit once, by a seed of
``top_random_b``. ``top_corner_go_commit_line`` steps its GO writes three cycles apart around the
predicted commit point and never lands one in the cycle of the commit-line event.

No test reaches these points, and they stay in the figures:

.. list-table::
   :header-rows: 1

   * - Place
     - Point
   * - ``mdp_vp_output``, line 134
     - a line tag that arrives on time while the output skips and the pair is not the line's first
   * - ``mdp_vp_writer``, line 163
     - a beat that is not a line's last arriving when the line store is full
   * - ``mdp_vp_writer``, lines 216 and 217
     - a data push without a new read (the line's last push also ends the line, and that reset
       takes priority, so this branch looks unreachable)
   * - ``mdp_wb_ctrl``, line 178
     - a capture accepted while its source is inside a frame (start to drain)

Cases not reached yet
=====================

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - An early read and a late start injected into the top-level harness
     - the harness's checks on a port's first frame fire
