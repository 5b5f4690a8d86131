============================
Murree-DPU 1.1 release notes
============================

Murree-DPU 1.1 reads pixel surfaces over a 256-bit AXI4 master, composes two graphics layers and two
video layers into two outputs, and drives two parallel pixel ports of up to 3840x2160 at 60 Hz at two
pixels per clock. You program it over an APB4 slave through shadow banks that commit at a programmed
commit line. The core runs at 450 MHz and each port on its own pixel clock (297 MHz target). The
interface specification defines everything that software and the ports see, and the C register header
``sw/include/mdp_regs.h`` is its software view. In this release ``VERSION`` reads major 1, minor 1 (the
interface specification, section Global registers).

What 1.1 adds
=============

Every layer can now be rotated clockwise by 90 or 270 degrees (``FORMAT.ROTATION``), in every format
but RGB888, UYVY and YUY2. A rotated layer reads a tiled surface of 128-byte tiles, two columns wide,
and shows its crop turned, so scaling, the window, blending, post-processing and write-back see an
ordinary image. Write-back can therefore store a rotated layer. The interface specification, section
Rotation, defines the tiled layout, the rotated image and its chroma, the strip walk of the fetch, the
passes of the pixel buffer and the rules for sizing rings. The checker has two new rules, 12
(rotation code and format) and 13 (two strips per ring), and rules 3 to 8 have rotated forms.

The changes by unit:

- ``mdp_regs``: ``ROTATION`` in every layer bank, the rotated crop and strip walk among the derived
  values, rules 12 and 13 and the rotated rules. Rule 8 now also bounds the doubled rows of a
  ``FIELD_FETCH`` crop. The checker's verdict still comes ``CHECK_LATENCY`` cycles after the last write.
- ``mdp_fetch``: the strip walk, one aligned 128-byte burst per tile. The reservation that the fetch
  sends to the buffer is registered, so that no path crosses the unit without a register.
- ``mdp_pbuf``: passes over the strips of a rotated plane, with the element reversal of 90 degrees, the
  last needed pass releasing each tile, and strips with no needed line released unread.
- ``mdp_unpack``: the first byte of a rotated line from the strip walk, and the crop limits from the
  rotated image. Its frame constants are now in a module of their own (``mdp_unpack_frame``).

This build of 1.1 also corrects the following, each with a row in the design review table:

- A frame start held past a port reset for table copies, which came two to four core cycles before the
  restarted port's first commit-line event reached the core, showed its first line as line 0 of the new
  frame. The port now shows nothing of such a frame, and the interface specification, section Port
  reset, gives the outcome for every cycle of the held start (DR-39).
- A plane no longer stays urgent after its frame is fully delivered, and ``o_urgent`` follows the
  planes' state within 8 core cycles (DR-40).
- The pixel buffer's ring counts a reservation still on its way from the fetch, and the fetch no longer
  keeps a copy of the ring's headroom (DR-43). The sizes of every pixel format come from one package
  function (DR-42).
- The proofs of the buffer's write side cover rotated and unrotated layers together (DR-44).
- A layer whose frame starts come less than 8,192 cycles apart forgets a lost burst of an older epoch
  and reads again, since frame starts no longer restart the read time-out (DR-46).
- A read burst is outstanding from its AR handshake, and each accepted burst starts its layer's read
  time-out again, so memory that holds ``ARREADY`` low for longer than the time-out no longer raises a
  bus error or blanks the layer (DR-47, DR-57).
- One unbroken wait for memory counts one starvation event (DR-48).
- A commit that disables an output with an odd ``HACT`` keeps its layers and blender aligned. The
  blender composes ceil(``HACT`` / 2) pairs a line (DR-49).
- The scaler carries its vertical result signed and unclamped into the horizontal filter, and clamps
  only its result, so filters with negative lobes meet use case 3 on high-contrast content (DR-50).
- The RAM wrappers hold their read data while their macros are not enabled, as the platform's macros
  require (DR-52).
- The checker judges line work (rule 7) only for a layer whose format uses a plane (DR-55).
- ``make pnr`` lays out the layout plan ``syn/pnr_plan.txt``, every block of the design whole or by its
  units, and fails on a layout that misses sign-off, on an unrouted net and on logic that no layout of
  the plan holds, instead of starting the whole design, which the flow cannot lay out in one run
  (DR-58).
- The port writer drops the frame that a disabling commit starts, so a disabled output may carry a
  ``HACT`` above 3840 (DR-56).
- The constraints bound the data paths of the clock crossings instead of cutting them, and every layout
  is checked for setup and hold at both corners (DR-53, DR-54).

Contents
========

Every unit is built and runs in ``mdp_top``, from APB and AXI to the two ports and the AXI write
channels. The table gives each unit as far as it has been built, tested, proved and laid out.

.. list-table::
   :header-rows: 1
   :widths: 16 46 38

   * - Unit
     - Features
     - State
   * - ``mdp_regs``
     - APB register file, shadow and active banks, GO, commit at the commit line, checker with derived
       values and the rotated crop and strip walk, table copies, interrupts and counters
     - Built, with unit and top-level tests. The commit of the shadow banks is proved, not the tables'
       active copies.
   * - ``mdp_fetch``
     - Six planes, 128-byte bursts, one ID per layer, 128 bursts in flight, QoS, error containment per
       layer, the strip walk of rotated planes
     - Built, with unit and top-level tests. The address generator with its strip walk and the read
       return tracker are proved at reduced sizes, and the generator's walk of a luma plane also at full
       widths. It is laid out at 450 MHz, routed and finished, meeting setup and hold at both corners
       with no violation.
   * - ``mdp_pbuf``
     - 96 KB in twelve macros, rings, thresholds, urgency, staging queue, read grants, starvation events
       per layer, passes over the strips of rotated planes
     - Built, with unit and top-level tests. The write side is proved with a staging queue of 4 beats for
       rotated and unrotated layers, and the passes of a rotated plane at a reduced size; the rest of the
       read side is checked in simulation only. Neither of its two layouts routed: the first stopped
       in detailed placement and the second ran out of memory in detailed routing.
   * - ``mdp_unpack``
     - Every format at two (graphics) and eight (video) pixels per beat, CLUT, chroma upsampling, rotated
       lines
     - Built, with unit and top-level tests.
   * - ``mdp_layer``, graphics
     - G0 and G1, with fill on error
     - Built, with unit and top-level tests. G0 is laid out at 450 MHz, routed and finished, meeting
       setup and hold at both corners.
   * - ``mdp_layer``, video
     - V0 and V1, with a 4-tap vertical and 6-tap horizontal polyphase scaler (ratios 1/4 to 16), range
       mapping and matrix after the scaler, fill on error
     - Built, with unit and top-level tests. ``mdp_scale`` is synthesized alone, and one filter lane of
       each of its sides is laid out at 450 MHz, routed and finished, meeting setup and hold at both
       corners, and so is one pixel lane of the color matrix. The chroma upsampler was laid out on an
       earlier RTL.
   * - ``mdp_blend``
     - Z-order, keys, global, per-pixel and combined alpha, straight and premultiplied color
     - Built, with unit and top-level tests. One blender stage (``mdp_blend_stage``) is laid out at
       450 MHz, routed and finished, meeting setup and hold at both corners.
   * - ``mdp_post``
     - Matrix, gamma, dither to 6, 8 or 10 bits
     - Built, with unit and top-level tests. One pixel lane of the matrix and the gamma stage are laid
       out at 450 MHz, routed and finished, meeting setup and hold at both corners.
   * - ``mdp_vp``
     - Progressive and interlaced timing, underflow fill and per-line recovery, settings handshake,
       resets of each domain
     - Built, with unit and top-level tests. The port writer, the held-word crossing and the port
       timing's independence from memory are proved. The unit is laid out at 450 MHz core and 297 MHz
       port, routed and finished, meeting setup and hold at both corners with no violation, and the
       netlist of that layout passes the unit's 35 tests at gate level.
   * - ``mdp_mon``
     - CRC-32 over a region per frame or field, expected-value check, frozen-frame detection
     - Built, with unit and top-level tests. The monitor and the starvation counter are laid out,
       routed and finished with no violation at both corners, the monitor with its port-side inputs timed against the
       port clock.
   * - ``mdp_wb``
     - Blender or layer source, scaler with two coefficient copies, RGB to YUV, 4:2:2 and 4:2:0
       downsampling, seven formats, 8 KB write FIFO, AXI write master with idle-cycle limiter
     - Built, with unit and top-level tests, with the known issues below. The AXI master is proved with
       early B responses. The downsampler, the packer and the AXI master are laid out at 450 MHz, routed
       and finished, meeting setup and hold at both corners.

The whole design has been synthesized on ASAP7 with area mapping only, before placement. ``make formal``
proves the FIFOs, the clock crossings and the held-word crossing, the port writer, the buffer's ring and
staging queue, the buffer's write side as a whole, the fetch address generator and read return tracker,
the write-back AXI master, the commit of the shadow banks and the port timing's independence from
memory. The test plan, section Formal proofs, gives the size and depth of each proof, and every property
of the proofs also runs as a simulation assertion. ``make ci`` runs the test list on
coverage builds and then ``make coverage``. The README, section Measured results, gives every figure of
this release with the target that measured it. Four of them are copied here.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Result
     - Figure
     - Measured by
   * - Use case 1, display (port 0 at 3840 wide with two full-width ARGB8888 layers and NV12 upscaled 2x,
       port 1 at 1920 wide with V1, 9 GB/s cap, 300 to 1,500 ns latency, 4 us stall every 8 lines)
     - 0 underflow pixels, 10 frames of port 0 and 5 of port 1 bit-exact to the model
     - ``make test TESTS=top_uc1_video``
   * - Rotation, acceptance mix (G0 ARGB8888 rotated 90 degrees, 3,840 source rows, and V0 NV12 rotated
       270 degrees and upscaled 2x on port 0 at 3840 wide, G1 RGB565 rotated 270 degrees on port 1, the
       use case 1 memory), also with every direction swapped and with an odd ``CROP_X``
     - 0 underflow pixels, 4 frames of port 0 and 2 of port 1 bit-exact, every read a whole tile of its
       window
     - ``make test TESTS=top_rot_uc1``
   * - RTL coverage over the whole suite of 578 entries, with 11 exclusions of 143 points (target 90% of
       lines and of branches)
     - 100.0% of lines (4,168 of 4,168), 100.0% of branches (1,312 of 1,312), 90 of 90 cover points hit
     - ``make ci`` (coverage builds of ``make test``, then ``make coverage``)
   * - Test suite
     - 578 entries, two listed as known failures (``memory_starve_delivered``, ``uc3_ffmpeg_argb4444``)
     - ``make test``

Rules for driver writers
========================

The checker rejects a set that breaks one of its rules, and the interface specification, section Checker
rules, lists them all. The table gives the rules that the hardware does not check, the checker rules that
depend on the format and the scaling, and the table and reset rules. The last column names the section of
the interface specification that gives each rule.

.. list-table::
   :header-rows: 1
   :widths: 12 40 32 16

   * - Rule
     - What you must do
     - What happens otherwise
     - Section
   * - Lead of the commit line
     - Make the lead, (``VTOTAL0`` - ``COMMIT_LINE``) x ``LINE_BUDGET`` core cycles, or (``VTOTAL0`` +
       ``VTOTAL1`` - ``COMMIT_LINE``) x ``LINE_BUDGET`` when interlaced, at least T_event + T_copy +
       T_mem + max over L of (T_data(L) + T_first(L)) + T_compose, for every frame and field. Use the
       committed values, count a commit line that changes ``HTOTAL`` at the old length, and keep
       ``LINE_BUDGET`` no more than the core cycles of one line (``HTOTAL``/2 port clocks). Take L_mem,
       with any stall that can fall within the lead, and B_mem from your memory system.
     - The checker does not test this rule, because the hardware does not know the memory's latency.
       The frame that the event starts can show underflow pixels, counted in ``UNDERFLOW_COUNTk``. Where
       only T_copy breaks the rule, the frames after the first still meet it.
     - Frame start, subsection Lead of the commit line
   * - Urgent level
     - Set ``URGENT`` so that B_p <= ``URGENT`` x 512 for every used plane p of the output, where B_p is
       32 x the beats of the rows that the output's first line needs from that plane.
     - No lead is sufficient. The plane stops being urgent early and then waits while any plane of any
       owner is urgent.
     - Frame start, subsection Lead of the commit line
   * - Line work
     - Set the output's ``LINE_BUDGET`` to at least ``HACT``/2 and to at least the line work of every
       layer that the output owns: ceil(``src_w`` / 2) for a graphics layer, and max(ceil(``src_w`` / G)
       x R, ceil(``vis_w`` / 2)) for a video layer, with R = ceil(``VSTEP`` / 2^16) with scaling and 1
       without. For a rotated layer, count a line as the pixels of a strip's tiles in place of ``src_w``.
       Write-back's layers are not counted.
     - The checker rejects the commit (``REJECT_CAUSEk`` bit 7, or bit 0 for ``HACT``/2). GO clears,
       ``REJECTk`` is raised and the active banks stay as they were.
     - Checker rules
   * - Read rate per format
     - Count a video layer's input at G = 4 pixels per core cycle for the ARGB8888 orders, RGB888 and
       ARGB2101010, and at G = 8 for the other formats, since the buffer delivers at most 64 bytes per
       four cycles to one plane. Use the same G in the line work and in T_rows of the lead. A graphics
       layer takes two pixels per cycle.
     - The checker counts the line work at these rates, so a set sized for eight pixels per cycle in a
       format of three or four bytes per pixel can be rejected by rule 7.
     - Checker rules, Scaler throughput
   * - Rotated pitch
     - Give a rotated layer's ``PITCH0`` and ``PITCH1`` in units of 128 bytes, the distance between two
       rows of tiles, and its bases on 128-byte boundaries. The pitch must hold the tiles up to the crop's
       last column.
     - The checker rejects the commit (rule 4 or 5).
     - Rotation, subsection Tiled surfaces; Checker rules
   * - Rotated rings
     - Give each ring of a rotated plane at least two strips (rule 13), and for the longest memory stall
       max(2, 1 + ceil(P x t_stall / (2 x t_line))) strips, with P the passes per output line. Set
       ``HIGH`` = 4 x ``SIZE``, ``LOW`` = ``HIGH`` and ``URGENT`` x 512 to at least one strip and to the
       strips of the first output line.
     - Below two strips the checker rejects the commit. Below the stall cover, a stall can show
       underflow pixels. With lower thresholds the fetch asks for space late, because the level counts
       the strip being read.
     - Rotation, subsection Budgets and driver rules
   * - Fetch budget
     - Set ``FETCH_BUDGET`` to at least 32 x (W0 x R0 + W1 x R1) bytes, where Wn is the largest number
       of beats of a row of plane n and Rn its source rows per output line (1 without scaling,
       ceil(``VSTEP`` / 2^16) with it, ceil(R0 / 2) for a 4:2:0 chroma plane). For a rotated layer the
       figure is 64 x (T0 x R0 + T1 x R1), with Tn the tiles of a strip of plane n, or 128 x T0 with
       ``FIELD_FETCH``.
     - The checker rejects the commit (``REJECT_CAUSEk`` bit 6).
     - Fetch, Checker rules
   * - Moving a layer between owners
     - Commit the old owner with the layer's ``OWNER`` set to none (or to the new owner, which releases
       it), then commit the new owner.
     - The checker rejects the new owner's commit (rule 9).
     - Outcome when requests meet
   * - Write-back overflow
     - For a capture of a blender, make sure memory keeps up with the source. An unscaled capture
       overflows only when memory falls behind for longer than the write FIFO of at least 8,192 bytes
       covers, and at most 64 bursts (8 KB) are outstanding, enough for 5.4 GB/s at 1.5 us of write
       latency. A scaled capture of a blender also overflows when the scaler cannot take the source as
       fast as the blender delivers it, which depends on the source and output sizes. A capture of a
       layer never overflows.
     - ``WB_OVERFLOW`` is raised in the cycle of the blender beat that finds write-back's input full,
       and ``WB_STATUS`` bit 2 is set. The frame is abandoned. The bursts already presented on AW are
       completed and answered, the rest of the frame is dropped, and memory holds a prefix of each
       plane's bursts in order.
     - Write-back, subsections Write traffic and Events
   * - Table write strobes
     - Write every table entry with ``PSTRB`` = 4'b1111.
     - The write completes with ``PSLVERR`` and writes nothing.
     - Register map
   * - Table contents
     - Write every table entry that a frame can use before the commit that copies it.
     - An entry is undefined from power-up until it is written. No reset changes table contents.
     - Banks
   * - Table commit
     - Write the staging copy and then GO for the table's owner. The commit copies every table of its
       set written since its last copy started, including a write that completes in the commit's cycle,
       and every table not copied since the end of a core reset. Table writes do not restart the checker.
     - The datapath uses the active copy only. A write after the commit reaches it at the owner's next
       commit.
     - Tables, Table copies, The configuration checker
   * - Access during a copy
     - Allow for a staging table access to be held (``PREADY`` low) while that table's copy runs, which
       takes 256 core cycles for a CLUT, 641 for a scaler table and 1,024 for a gamma table. Commit the
       owner again to copy a held write.
     - A held write completes when the copy ends, is not part of that copy and is copied at the owner's
       next commit.
     - Table copies
   * - Copy time
     - Allow for the copies of a commit. ``COMMITk`` and the output's next frame start wait until the
       owner's copies have ended. Write-back's scaler is copied at every write-back commit, so a capture
       can start only once that copy has ended.
     - The frame start comes when the copies have ended, and the lead must cover that time (T_copy). A
       write-back frame start while its copy runs is not accepted. The copy has ended one cycle before
       ``COMMIT_WB`` is raised, so a frame start in that cycle is accepted.
     - Table copies, Write-back, subsection Sources and frames
   * - Core reset
     - Program every register again and write GO for every owner that you use. A core reset returns every
       register to its reset value, disables every active bank and clears GO. Tables keep their contents
       and are copied again at each owner's first commit.
     - A port that still runs keeps its timing on its kept settings and drives ``UNDERFLOW_COLOR`` on
       every active pixel until its output commits. That commit takes place at the port's kept commit
       line.
     - Core reset, Commit point, Table copies
   * - Port reset
     - Reprogram nothing. When port k leaves reset, the core resends the output's active settings if its
       active bank is enabled, the port starts at ``COMMIT_LINE``, and a pending GO commits at the first
       commit line after the restart at the earliest. Do not rely on a commit-line event sent fewer than
       16 port clocks plus 16 core clocks before the reset, nor on a capture of blender k that runs
       across it.
     - Such an event may or may not reach the core, so it may or may not start a frame or commit a
       pending GO. Such a capture may be cut, raising ``WB_SKIP``. While the port is held it is idle, and
       the core discards the output's pixels.
     - Clocks and resets, Port reset

While an output's active ``ENABLE`` is 0, after a core reset while its port runs on kept settings or after
a disabling commit until the port is idle, its commit point follows the port's running level as the core
sees it (``COMMIT_STATUS`` [13:12]). A GO whose verdict turns ready within 16 port clocks plus 16 core
clocks of a change of that level may meet either kind of commit point (the interface specification,
section Commit point). While the active ``ENABLE`` is 1, a port start or a port reset never moves the
commit point.

Known issues
============

Each row is a feature, target or check that is missing or weak in this release, with its reason and the
best figure that has been measured, named by the make target that measured it. A test that fails stays in
the test list and is listed as a known failure, so it runs in CI without failing it. Two tests are
listed as known failures in this release, ``uc3_ffmpeg_argb4444`` and ``memory_starve_delivered``, and the
rows below give their reasons.

The whole design, at about 2.3 million cells, is laid out by the plan of ``make pnr``, every block whole
or by its units, from one configuration and one set of constraints. On the present RTL and constraints,
the fetch, graphics layer G0, the port unit, the monitor, the starvation counter, one blender stage and a
blender's source terms and walk, one filter lane of each side of the scaler, the chroma upsampler and the
gearbox of the video layers, one lane of each color matrix, post's gamma stage, write-back's input buffer,
crop, widener, downsampler, packer and AXI master, and the register file's APB decoder, status block and
staging tables are routed and finished with no violation and meet setup and hold at both corners. The
layouts of the plan that miss, and the logic that no layout of the plan holds, have rows below, so this
release does not yet meet the layout sign-off.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Item
     - Reason
     - Best figure (make target)
   * - Synthesis of the whole design
     - Only the area mapping has been run, on the RTL before the scaler's 20-bit vertical result and the
       RAM wrappers' held word. The speed mapping was stopped after it had mapped 16 of
       about 490 modules in 50 minutes, and hold and the fast corner were not timed before placement.
     - Worst setup slack +348 ps (core) and +2,068 ps (ports) at the slow corner before placement
       (``ABC_AREA=1 make synth``)
   * - Layout coverage
     - The blocks past 40,000 cells are laid out by their units (``mdp_regs``, the video layers,
       ``mdp_blend``, ``mdp_post``, ``mdp_wb``), and the logic that each holds outside its units is
       not a module, so the flow cannot take it without the whole block. That is about 580,000 of the
       2.3 million cells, most of them in the three scalers outside their filter lanes, with the own
       logic of each of these blocks and the glue of ``mdp_top``. The plan names this logic in its
       lines that begin with ``!``, and ``make pnr`` fails on them. The implementation guide, section
       Layout, gives the table per block.
     - Worst setup slack in synthesis, mapped for area, at the slow corner before placement:
       ``mdp_regs`` +633 ps, video layer +495 ps, ``mdp_scale`` +791 ps, ``mdp_csc`` +735 ps,
       ``mdp_blend`` +686 ps, ``mdp_post`` +745 ps, ``mdp_wb`` +860 ps (``ABC_AREA=1 make synth
       TOP=<block>``, with ``MDP_VARIANT=video`` for the video layer)
   * - Layout of ``mdp_pbuf``
     - The plan lays out half of the buffer, six of its twelve macros. At 30% utilization on a die of
       279 um, its detailed routing ran out of memory at 16.8 GB beside other layouts. At 50%
       utilization, on a die of 216 um, it was placed, given its clock tree and globally routed with
       no overflow, and its detailed routing was stopped at 17.6 GB, 60% into the first pass with
       6,207 violations open, to leave memory to the register file's layouts. Two earlier layouts of
       the whole buffer did not route either (DPL-0036 in detailed placement, then 22.3 GB in detailed
       routing).
     - No routed figure. After global routing of the half, worst setup slack +2.5 ps at WC (``make pnr
       TOP=mdp_pbuf``)
   * - Layout of ``mdp_regs_bank``
     - No layout with its settings of the implementation guide, section Layout, Unit settings, has been
       run. With its 14,730 pins one track apart on M4 to M7 on a die of 155 um, it was placed and given
       its clock tree and global routing, and its detailed routing ran out of memory twice beside other
       layouts (11.8 and 12.8 GB). After global routing the worst setup path runs from the input
       ``i_read_unit`` to the output ``o_read_word`` through the read multiplexer of every field with no
       register, a path that the unit's port delays leave 40% of the period; in the design it runs from
       the APB decoder's registers. A register on the read word would change the APB read timing and has
       not been added.
     - No routed figure. After global routing on the die of 155 um, worst setup slack -17.2 ps at WC
       (``make pnr TOP=mdp_regs_bank``)
   * - Layout of ``mdp_regs_check``
     - No layout with its settings of the implementation guide, section Layout, Unit settings, has been
       run. With its 14,219 pins one track apart on M4 to M7 on a die of 155 um, it was placed and given
       its clock tree and global routing, and its detailed routing had 5,929 violations open 90% into the
       first pass when it was stopped.
     - No routed figure. After global routing on the die of 155 um, worst setup slack +710.6 ps at WC
       (``make pnr TOP=mdp_regs_check``)
   * - Layout of ``mdp_regs_commit``
     - With its settings of the implementation guide, section Layout, Unit settings, detailed routing
       ended with no violation, and the layout was stopped in its finish step, so it has no finished
       figure. With its 9,807 pins one track apart on M4 to M7 on a die of 80 um, setup and hold were met
       at both corners, but its clock pin ended beside an unused input pin on M4 with two spacing
       violations that detailed routing could not remove.
     - From the die of 80 um: two DRC violations, setup +564.1 ps at WC and hold +29.8 ps at BC (``make
       pnr TOP=mdp_regs_commit``)
   * - Layout of ``mdp_wb_ctrl``
     - No layout with its settings of the implementation guide, section Layout, Unit settings, has been
       run. On a die of 180 um sized for its 7,142 pins on M4 and M5, detailed routing grew past 10 GB and
       was stopped. With the pins one track apart on M4 to M7 on a die of 70 um, its clock pin ended
       beside an input pin on M4, and two spacing violations there were still open after 40 iterations of
       detailed routing, when it was stopped.
     - No finished figure. From the die of 70 um: two DRC violations after 40 iterations of detailed
       routing; after global routing, worst setup slack +505.5 ps at WC (``make pnr TOP=mdp_wb_ctrl``)
   * - Layout of ``mdp_wb_fifo``
     - Routed and finished with no DRC violation and no unrouted net, but one endpoint misses hold at
       BC by 1.3 ps. Hold repair aims at 10 ps for this unit, since at 40 ps it ran out of buffers
       (RSZ-0060), and detailed routing took the rest.
     - Hold -1.3 ps at BC on one endpoint, setup +964.7 ps at WC (``make pnr TOP=mdp_wb_fifo``)
   * - Layout of the video layers' unpacker
     - ``mdp_unpack`` with ``MDP_VARIANT=video`` (43,518 cells in synthesis, with the chroma
       upsampler) was placed and globally routed, and its detailed routing was stopped after 80
       minutes at 14.8 GB with 7,581 violations after the first pass, to leave memory to the register
       file's layouts. The chroma upsampler alone is routed with no violation.
     - No routed figure. Worst setup slack +337 ps in synthesis (``MDP_VARIANT=video ABC_AREA=1 make
       synth TOP=mdp_unpack``); ``mdp_csc_upsample`` +69.2 ps setup and +29.4 ps hold, the worst of
       both corners (``make pnr TOP=mdp_csc_upsample``)
   * - Gate-level simulation of the whole design
     - No top-level test runs on the synthesized netlist, and the whole design has not been started from
       an unknown state in Icarus, because of the size of the netlist (about 2.3 million cells). It has
       not been started while the latest layouts ran, since it needs the whole design synthesized first.
     - ``mdp_vp`` alone: 35 of 35 unit tests pass on the netlist of its present layout; the reset check
       from an unknown state does not build in Icarus 13, which rejects the loop of the package function
       of format sizes (``GLS_NETLIST=layout make gls``)
   * - CI time
     - The aim is half an hour for CI with coverage, proofs and mutants, and CI allows 120 minutes. On
       two processors CI misses the aim, and the last run held to two processors of a loaded machine
       went 3.7 minutes past the limit. The builds have since been made lighter (the Verilator runtime
       compiled once, cold model code with less optimization), and CI on two processors has not been
       run again.
     - 123.7 minutes on two shared processors before the build changes (``taskset -c 6,7 bash
       .ci/run``); 25.1 minutes on 8 shared cores after them (``nice -n 10 bash .ci/run``)
   * - Use case 2
     - A few cases are kept out of the error seeds because the harness cannot place them (see the test
       plan, section Cases not reached yet). About half of the first frames after a commit break the lead
       rule through a random ``URGENT`` level, so the zero-underflow check of the first frame covers the
       other half.
     - 200 of 200 seeds pass: 190 in the four ranges and the 10 settled seeds in entries of their own
       (``make test TESTS=top_errors_``)
   * - Use case 3, ARGB4444 against ffmpeg
     - The interface specification widens a 4-bit component by replicating it (15 gives 255), while
       ffmpeg widens ``rgb444le`` by a shift (15 gives 240), so the two differ by up to 15 LSB and the
       2 LSB target cannot be met against ffmpeg for this format. ``uc3_ffmpeg_argb4444`` stays in the
       suite as a listed known failure.
     - 15 LSB on V0 and G0, the port equal to the model (``make test TESTS=uc3_ffmpeg_argb4444``)
   * - Use case 3 margin against ffmpeg
     - The margin is thin, since one NV21 pixel sits exactly at the limit.
     - 2 LSB (one NV21 pixel), the other formats within 1 LSB, target 2 LSB at 8 bits
       (entry ``uc3_ffmpeg``)
   * - Resets of two domains that overlap
     - The top-level reset tests reset one domain at a time, and the error seeds reset the domains in
       turn.
     - Not run at the top level. The crossings are proved with resets of either side at any time
       (``make formal PROOF=afifo:any_reset``, also ``pulse_sync`` and ``word_sync``)
   * - Lead of a commit line
     - The checker does not test the lead rule of the interface specification, section Frame start,
       because the hardware does not know the memory's latency. The rule is sufficient but not tight for
       the testbench's memory.
     - A commit 4 cycles inside the rule shows 0 underflow pixels in its first frame and the three after
       it, and one 1,245 cycles short of it shows 598 underflow pixels in its first frame only
       (``make test TESTS=top_lead_rule_``)
   * - Video line work
     - Video formats of three or four bytes per pixel are read at four pixels per clock, because the
       buffer delivers at most 64 bytes per four cycles to one plane. The checker's rule 7 counts them
       so.
     - Not measured as a rate. Rule 7 at four pixels per cycle for a four-byte format passes
       (``make test TESTS=regs_rules``)
   * - Write-back
     - A scaled capture of a blender at full rate can overflow when the scaler produces more pixels than
       the FIFO drains, as the specification allows. The random and error seeds send no B response before
       a burst's last W beat.
     - Full-size 4K RGB565 captures through 4 us write stalls: 3 captures bit-exact, no overflow
       (``make test TESTS=top_wb_dr17``)
   * - Formal proofs
     - The proofs run at reduced sizes and model no metastability, and the read side of ``mdp_pbuf`` is
       checked in simulation only. The test plan, section Formal proofs, gives each proof's sizes and
       what it leaves out.
     - Every task proved (``make formal``)
   * - Coverage
     - Verilator measures procedural lines and the outcomes of ``if`` and ``?:`` only, so continuous
       assignments, expressions, toggles and state machines are not measured.
     - 100.0% of lines (4,168 of 4,168), 100.0% of branches (1,312 of 1,312), 90 of 90 cover points
       (``make ci``)
   * - Commit point of a disabled output
     - While an output's active bank is disabled, a GO whose verdict turns ready within the crossing span
       of a change of the port's running level may meet either kind of commit point, as the interface
       specification, section Commit point, allows.
     - Every outcome of GO across a port start, a port reset and the end of table copies predicted
       exactly by the model (``make test TESTS=top_start_``, ``make test TESTS=regs_go_windows``)
   * - Starvation after a frame is delivered
     - The interface specification counts a plane as starved only while its frame is not fully
       delivered. The buffer learns of a beat only when the fetch pushes it, two cycles after its R
       handshake, and keeps the plane owed until its reserved words are released, so ``o_starved`` stays
       high a few cycles after the beat that fully delivers the frame. Only the starvation count and flag
       are affected, no pixel. ``memory_starve_delivered`` is a listed known failure.
     - 4 to 5 starved cycles after the delivering beat, linear and rotated planes (``make test
       TESTS=memory_starve_delivered``)
   * - Starvation counts
     - They depend on memory timing, so only ``top_starve`` checks them at the top level, within ranges.
     - No event with ample bandwidth, and on the starved layer only between one event and one per
       returned burst and frame start (``make test TESTS=top_starve``)
   * - Random and error seeds
     - Each random seed runs 4 programs instead of 6 and each error seed 8 rounds instead of 12, to keep
       the run time of the suite.
     - Not run at 6 programs and 12 rounds since the video layers were added
   * - Port line count with the frame-start event
     - Ignoring the count carried with the commit-line event passes every test, since in RTL simulation
       the gray-coded count always lands before the event. It is kept for real synchronizers.
     - Not measurable in RTL simulation
   * - Rotation proofs
     - The strip walk is proved for crops of up to 128 surface columns, 512 rows and pitches below 32
       tiles, and the passes for a buffer of 16 words with walks of at most 3 strips of 3 tiles.
     - Every task proved (``make formal PROOF=fetch_agen_strip``, ``make formal PROOF=pbuf_pass``)
   * - Top-level harness
     - The harness is stricter than the specification in two bounds, and the check that a layer reads its
       first frame only after the port's first commit line has not been shown to fire (see the test plan,
       section Port starts and table contents). The end of a write-back frame captured from a layer is
       allowed the scaler's bound for the rows taken and dropped after the last output row's newest tap,
       which holds while the layer's input keeps up, and 64 cycles more. The top-level probes run outside
       CI, because each builds its own testbench.
     - Probes: 7 of 7 reported by the check each was written for, 25 minutes with two probes at a time
       (``dv/mutants/run.py`` on the probe table with ``-j 2``)
   * - RAM wrapper assertion
     - The address assertion of ``mdp_ram_1p`` fires at the first clock edge from a random initial state,
       so the testbenches turn assertions on after the first reset.
     - Not run before the first reset
   * - Reference model
     - The model reports a frame as using an unwritten table entry even where the pixel is hidden, so
       tests write whole tables.
     - No figure, a rule of the model rather than a target
