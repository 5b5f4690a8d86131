=============
Design review
=============

The architecture plan was reviewed before any design work by reviewers who had no part in it and who
had only the requirements and the plan. They worked concrete cases through it by reading. A second
reading of the plan found five more cases (DR-14 to DR-18), and later reviews of the specification, the
RTL and the testbenches found the cases from DR-19 to DR-29. The rotation plan was reviewed in the same way before its design
work, which gave DR-30 to DR-32, and so was the plan of the 3D LUT, which gave DR-33 to DR-38; those rows
join the table with that feature. A reading of the RTL and of the known issues after rotation gave DR-39
to DR-45, a reading of the RTL, the constraints, the layout checks and the accuracy check gave DR-46
to DR-57, and a run of the layout flow from a clean checkout gave DR-58. The table gives each failing case, its severity,
the fix that the specification now carries, and the test or run that covers it. A test named here is an
entry of the project's test list.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The commit-done handler writes gamma staging entries while the copy started by the commit runs,
       so the next frame uses a table that mixes two programs.
     - Serious
     - An APB access to a staging table under copy is held with ``PREADY`` low until the copy ends, and
       ``COMMIT`` is raised only when every copy of the commit has ended.
     - ``regs_tables`` (staging writes held during a copy), ``top_dr1_table_copy``
   * - DR-2
     - A stray ``RID`` beat is counted as a beat of the layer's oldest burst, so the layer stays a beat out
       of step for later frames and another layer stores the beat.
     - Serious
     - Bursts retire on ``RLAST``. A stray ID, an early or late ``RLAST`` and an error response hit the
       layer, and a burst becomes readable only when it completed without error.
     - ``memory_dr2_stray_id``, ``memory_dr2_early_rlast``, ``memory_dr2_late_rlast``, ``memory_dr2_error_last_beat``, ``top_corner_stray``, ``top_corner_rlast``, ``top_corner_last_beat``
   * - DR-3
     - G1 is disabled on output 1 while bursts are in flight, and output 0 then gives its ring to V0.
       G1's late beats, still of the current epoch, land in V0's ring.
     - Serious
     - A commit that disables a layer or changes its owner or rings advances its epoch and empties its
       rings at once. Rings are checked against this commit's planes and the other owners' active and
       pending sets.
     - ``make model`` (read ownership model), ``memory_dr3_two_outputs``, ``regs_rings``, ``top_dr3_ring_reuse``, ``top_video_realloc``, ``top_video_realloc_unscaled``
   * - DR-4
     - A core reset two cycles after a commit makes the port load reset values as timing, and after a port
       reset alone nothing sends the settings again.
     - Serious
     - The port ignores settings while its copy of the core reset is active, crossings realign after either
       reset without a false request, and the core resends the settings when a port leaves reset.
     - ``vp_core_reset``, ``vp_core_reset_slow_port_1``, ``vp_port_reset_1``, ``vp_first_cycle_1``, ``top_reset_core``, ``top_reset_core_commit``, ``top_reset_port0``
   * - DR-5
     - In interlaced output only one start per commit pulse was planned, so field 2 was never started.
     - Serious
     - Every field has a start with its parity. Commits happen only at the commit line counted across the
       frame, in the blanking before field 0.
     - ``vp_interlaced_1125``, ``vp_interlaced_563``, ``regs_interlaced``, ``top_corner_interlaced``
   * - DR-6
     - The port line number crossed in gray code and reset per frame, so line 0 of the next frame was
       taken as already passed and dropped.
     - Serious
     - A free-running count of active lines that steps by one and is never reset. The frame start carries
       its value, and the writer drops line L only when the count has moved past L.
     - ``vp_prog_basic_1``, ``vp_drop_frames_1``, ``vp_drop_tall_1``, ``vp_underflow_short_blank``, ``top_uc1``
   * - DR-7
     - A displayed downscaled layer yields fewer pixels per clock than the port takes and empties the FIFO
       within a line.
     - Serious
     - The scaler is input-bound, the port writer keeps two lines, and the checker rejects a layer whose
       work per output line exceeds ``LINE_BUDGET``.
     - Checker part: ``regs_rules`` (line-work rule at and past its limit). Scaler part: ``top_dr7_downscale_half``, ``top_uc1_video``
   * - DR-8
     - Chroma row c was kept for luma rows 2c and 2c+1, but linear interpolation of row 2c+1 needs row
       c+1.
     - Minor
     - Each chroma row is fetched once, one row ahead, and the upsampler keeps two chroma lines.
     - ``unpack_v_nv12``, ``unpack_v_nv21`` (odd crop origins and widths, both chroma modes), ``top_dr8_nv12_odd``, ``top_dr8_nv21_odd``
   * - DR-9
     - A half-size capture still writes after the last active line, so a commit on the first blank line
       would overwrite write-back's bank mid-frame.
     - Minor
     - Write-back latches its bank at its own frame start and drains the frame after the commit. A frame
       whose start comes before the drain ends is not captured and is reported.
     - ``top_wb_dr9``
   * - DR-10
     - Table copies, first data, a scaler's first lines and a memory stall can take longer than one line
       between the commit and the first active line.
     - Minor
     - The checker requires the commit line at least four lines before the first active line.
     - ``regs_rules`` (commit-line rule at and past its limit), ``vp_late_start``, ``top_uc1``, ``top_uc1_video`` and ``top_wb_uc1`` (use case 1 with the 4 us stall on the commit line)
   * - DR-11
     - Interleaved read data of two IDs can put both beats of a write slot in one buffer column, which
       halves the write rate.
     - Minor
     - A staging queue of at least four beats pairs beats across the columns, and idle write slots go to
       reads.
     - ``memory_dr11_rate``, ``memory_two_beat_rate``, ``top_dr11_interleave``
   * - DR-12
     - Whole 32-byte beats past an unaligned base or pitch read bytes outside the surface.
     - Minor
     - The checker requires 32-byte aligned bases and pitches, and the testbench's memory model checks
       every request against its plane's window.
     - ``regs_rules`` (alignment rule), ``memory_dr12_window``, ``top_dr12_surface_window`` and the window check of every top-level test
   * - DR-13
     - A layer running memory-to-memory for write-back could be committed onto an output mid-capture.
     - Minor
     - Ownership is checked against the other two owners' active and pending sets.
     - ``regs_ownership``, ``regs_wb_rules``, ``top_dr13_wb_owner``
   * - DR-14
     - New port settings were loaded at the frame start after the commit's frame, so the first frame of a
       new program was displayed with the old timing and checked against the old expected CRC.
     - Serious
     - The port loads the settings at the end of the commit line and continues at line ``COMMIT_LINE`` + 1
       of the new settings, so the frame that the commit starts uses them.
     - ``vp_settings_change``, ``top_review_width_change``
   * - DR-15
     - A commit during a write-back frame overwrote the write-back scaler's only active coefficient copy,
       and a memory-to-memory strip could be recommitted while it ran.
     - Serious
     - Write-back has two active coefficient copies, switched when it latches its bank, and its commit
       waits until the running frame has finished or been abandoned.
     - Commit wait: ``regs_wb_commit_wait``, ``top_wb_dr15``. Coefficient copies: ``model_wb``, ``top_wb_dr15``
   * - DR-16
     - A core reset of a few cycles between two edges of a slow port clock was missed by the port, which then
       took a toggle returning to zero as a settings request.
     - Serious
     - Each reset is latched in its own domain and held until the other domain has acknowledged it, and the
       crossing logic on both sides stays in reset until then. The acknowledgement counts toggles that the
       other side makes while it is held, so an echo from before a second close reset is never taken.
     - ``lib_pulse_16to1``, ``lib_afifo_16to1``, ``lib_afifo_double_*``, ``lib_pulse_double_*``, ``vp_core_reset_slow_port_1``, ``vp_core_reset_slow_port_2``, ``top_reset_core_short``, ``formal_reset_sync``, ``formal_reset_sync_hold_shared``, ``formal_afifo_any_reset``, ``formal_pulse_sync_any_reset``
   * - DR-17
     - Write-back had no buffer to carry a capture through a 4 us memory stall, so it would abandon frames
       every eighth line in use case 1.
     - Serious
     - A write FIFO of at least 8 KB after the packer.
     - ``top_wb_dr17``, ``top_wb_uc1``
   * - DR-18
     - A 3840-wide video downscaled by 1/2 or 1/4 on a 4K60 output needed 3,840 or 7,680 cycles per output
       line at two input pixels per clock, against 3,333, so ordinary programs were rejected.
     - Serious
     - The video layers' input side runs at eight pixels per clock (1,920 cycles for 1/4), and the checker's
       line-work rule counts it so.
     - Unpacker at eight pixels: ``unpack_v_nv12`` and the other eight-pixel unpacker tests, ``regs_rules`` (quarter-scale line work at 1,920 cycles). Scaler: ``top_dr18_quarter_budget``
   * - DR-19
     - The specification gave the scaler no throughput, so its testbench bounded each frame by three input
       rows plus 32 cycles ahead of the output. A frame whose first output row needs input row 4 or later,
       or whose first output column lies far into its newest input row, misses that bound with any design
       (189x7 to 400x1 with the newest tap on row 6 needs at least 344 cycles against 304).
     - Minor
     - The specification states the scaler's throughput (see Scaler throughput): the first output row
       within 24 cycles of the starting beat of its newest input row, each later row within the larger of
       its new input rows and its output beats plus 8 cycles, and 32 cycles of setup. The testbench checks
       every frame against these figures.
     - ``scale_full_rate``, ``scale_wide_rate``, ``scale_edges_rate``
   * - DR-20
     - The starvation monitor read ``LOW`` from the active bank in every cycle, so a commit that changed
       only the thresholds of a running layer moved the end of that frame's prefill and could count
       starvation in a frame that, by its own settings, was still in its prefill.
     - Minor
     - ``LOW`` is taken at the layer's frame start with the rest of the frame's settings, as the ring's
       thresholds already were, and the new value applies from the next frame start.
     - ``memory_starve_low_commit`` (monitor flag checked every cycle against the prefill rule in every
       memory test), ``top_starve``
   * - DR-21
     - A slave that sent a B response after AW but before the burst's ``WLAST`` made write-back count it
       as the burst's response with no error, so an incomplete write could end a frame as done, and only a
       simulation assertion noticed.
     - Minor
     - Such an early response still answers its burst in AW order but is a bus error whatever its
       ``BRESP``. Write-back sends the rest of the burst, presents no further AW and abandons the frame,
       so ``WB_STATUS`` and the written bytes follow the bus-error outcome.
     - ``top_wb_early_b``, ``formal_wb_axi``, ``formal_wb_axi_stray_response``
   * - DR-22
     - The words that ``mdp_vp`` and ``mdp_mon`` send with an ``mdp_pulse_sync`` pulse (port settings, line
       events, underflow counts, monitor results) sat in holding registers outside any crossing wrapper,
       and the constraints cut them by register name. A renamed register would lose its exception, and
       a new register whose name matched would be cut without being a crossing.
     - Minor
     - ``mdp_word_sync`` holds the word in its own source register, loaded only while the crossing is
       idle, and captures it in a destination register after the request has crossed. Both units use it,
       and the constraints except only the wrapper's held word.
     - ``formal_word_sync``, ``formal_word_sync_any_reset``, ``lib_word_*``, ``lib_word_double_*``, every
       ``vp_*`` test, ``top_mon_*``, ``top_reset_port0``, ``top_reset_core``, ``top_reset_port0_full``,
       ``make synth TOP=mdp_vp``
   * - DR-23
     - ``mdp_vp_writer`` had a branch for a data push without a new read, which coverage never reached.
       A push with no read left is the line's last, and the end of the line clears the read state first,
       so the branch could not be taken.
     - Minor
     - The branch is removed. Assertions state that an idle reader holds no read state, that the read
       address stays within the line and that every push issues the next read or ends the line.
     - ``formal_vp_writer``, and every ``vp_*`` test and every top-level test that runs a port (assertions
       ``writer_read_idle``, ``writer_read_in_line``, ``writer_push_reads_or_ends``)
   * - DR-24
     - A GO whose verdict turns ready while its port starts (after the settings of an enabling commit, or
       those resent after a port reset, and before the port's first commit-line event) commits either at
       once, sending settings to a running port outside its commit line, or at that event, depending on
       when the port's running level crosses into the core. A GO of an idle owner that meets a table copy
       of its last commit, whose end was only bounded, raises ``COMMIT`` and starts its frame in a cycle
       that no testbench can predict.
     - Serious
     - The commit point of an output is its commit-line event while its active ``ENABLE`` is set, so a GO
       pending during a port start or reset commits at the first commit line, whatever the port's state.
       The port's running level counts only while the bank is disabled (after a core reset and after a
       disabling commit), so that a port still running on kept settings is never cut within a frame. The copies of a commit run side by side for exactly 256 (CLUT), 641 (scaler) or
       1,024 (gamma) cycles, a commit restarts a running copy, and ``COMMIT`` and the frame start come in
       the cycle after the first cycle in which no copy of the owner runs.
     - ``regs_go_windows``, ``regs_tables``, ``regs_latency``, ``regs_commit_race``
   * - DR-25
     - A port reset during the table copies of a commit, which hold back the output's frame start, left
       open whether that frame start still comes and whether the restarted port's first commit-line event
       starts a frame of its own. A harness that counted two frame starts expected write-back to skip the
       second one and checked a capture against the wrong source frame.
     - Minor
     - A frame start that waits for table copies survives the port reset and comes when they end, also
       while the port is held. A first event of the restarted port that reaches the core before then
       shares it, so the output counts one frame start and a capture taken there receives the restarted
       port's frame. A capture whose frame starts while the port is held, or that is still receiving
       pixels when the reset begins, is cut by the next frame start only if it still receives pixels.
     - ``top_reset_port0_copy``, ``top_errors_235``, ``top_errors_265``, ``top_errors_275``,
       ``top_errors_355``
   * - DR-26
     - A capture abandoned for overflow or cut by a frame start still waits for the B responses of the
       bursts it presented. Whether an error response among them raises ``WB_ERROR`` was left open, and
       a harness required it.
     - Minor
     - An abandoned frame keeps the outcome that abandoned it, and a later error response raises
       nothing. A testbench that cannot tell whether a frame ended before such a response accepts either
       outcome and requires one of them in ``WB_STATUS``.
     - ``top_errors_325``
   * - DR-27
     - A commit line close to the active area leaves too little lead for the commit's table copies, the
       fetch of the first line's source rows and the composition of that line, so the first frame after
       the commit shows underflow. The specification gave the lead in words only, so software could not
       check a program against it, and a plane whose ``URGENT`` level is below the bytes of its first
       line waits behind other owners' urgent planes for as long as they stay urgent (port 1's first
       frame in error seed 318).
     - Serious
     - The interface specification, section Frame start, gives the lead as an inequality in core cycles
       with named terms, which applies only where every plane's first line lies within its ``URGENT``
       level. It names the memory's latency and rate as parameters of the system and a bound on the
       design's output latency (64 core cycles plus 8 port clocks). The rule is for software, and the
       checker does not test it.
     - ``top_lead_rule_met``, ``top_lead_rule_short``, ``top_lead_commit_during_copy``,
       ``top_video_commit_lead``, ``top_errors_*`` (the rule computed at every frame start)
   * - DR-28
     - The specification did not say in which cycle write-back's busy falls against its ``WB_DONE``
       event, its commit point and the next frame start of its source. Write-back read busy in the cycle
       of the done event, and its GO waited through that cycle, yet it took a frame start in that cycle,
       although a frame start that meets a busy write-back is skipped with ``WB_SKIP``.
     - Minor
     - Busy falls in the cycle after the ``WB_DONE`` event. That first idle cycle is the first in which a
       frame start is taken and the first commit point of a waiting write-back GO, and a frame start in
       the cycle of the done event is skipped with ``WB_SKIP``.
     - ``wb_start_at_done``, ``wb_start_at_done_blend``
   * - DR-29
     - With one-pair lines (``HACT`` 2), a stall of more than 128 lines made the port lose lines that the
       core had delivered in time. The writer's registered passed check was cleared at every line end, so
       a one-beat line in the next cycle was stored unchecked, and the reader pushed a line's header a
       cycle before that line's own check was ready. Headers of passed lines reached the FIFO, and their
       8-bit tags read as future lines at the port, which waited for each of them and lost the lines in
       between. The writer's 16-bit scale of lines would also have taken a lag of more than 32,767 lines,
       which a frame with that many active lines allows, for a line still to come.
     - Serious
     - The writer forms its check a cycle ahead for the line that the next beat belongs to, also after a
       line end and at a frame start, and checks both stored lines in every cycle, so a line is checked
       before its header can go out. The writer's scale has 18 bits, enough for the lag of a frame of
       65,534 active lines and the lines until the next frame start. Assertions state that a beat is
       stored and a header pushed only for a line that the count of the previous cycle had not passed.
     - ``vp_stall_wrap``, ``vp_stall_field``, ``vp_stall_tall``, and every ``vp_*`` test (assertions
       ``writer_store_live``, ``writer_header_live``)
   * - DR-30
     - In interlaced output with V0 NV12 rotated by 90 degrees, one pass per strip would give each field
       only one chroma column of each chroma strip, although the field's luma lines need both, so lines
       take the wrong chroma and the interpolation loses a neighbour. A layer upscaled 2x needs both
       columns of every strip in each field, and one pass per strip stretches the image and runs out of
       strips halfway through the field.
     - Serious
     - Passes follow the lines that the frame or field needs: without ``FIELD_FETCH`` every line of the
       plane in every field, with it the lines of the field's parity. A strip is released by its last
       needed pass, which is known when the pass starts, and a strip with no needed line is released
       without being read.
     - ``top_rot_interlaced``, ``top_rot_interlaced_scaled``, ``top_rot_field_fetch``
   * - DR-31
     - The fetch budget charged a strip that one pass reads (an odd ``CROP_X`` or an odd right edge) as a
       whole strip per line, so a full-width ARGB8888 layer rotated by 90 degrees with ``CROP_X`` = 1 was
       rejected at its real budget of 15,360 bytes per line.
     - Minor
     - Rule 6 charges every strip over the two lines it serves, edge strips included, and a strip per
       line only with ``FIELD_FETCH``.
     - ``regs_rot_rules``, ``top_rot_rule_fetch_budget_full``, ``top_rot_uc1_odd_crop``
   * - DR-32
     - Two strips do not cover a memory stall when passes are fast. A rotated NV12 source of 1,024 rows
       downscaled by 1/4 vertically on a 4K60 line needs the strip after next 5.6 us after it releases a
       strip, which a 4 us stall and 1.5 us of latency use up.
     - Minor
     - The checker keeps two strips as the minimum (rule 13), and the specification gives the rule for
       the stall cover of a rotated plane's ring and for its thresholds (Rotation, Budgets and driver
       rules).
     - ``top_rot_quarter``, ``top_rot_rule_strips``
   * - DR-39
     - A frame start held past a port reset (it waited for table copies when the reset began) came two to
       four core cycles before the restarted port's first commit-line event reached the core. The port
       writer tagged the held frame's lines from the frame base that the reset had left, which the
       restarted port's own lines also carry, so the event's frame start cut the held frame after its
       first line header and the port showed that line as line 0 of the new frame.
     - Serious
     - The port writer takes a frame base only from events that reached the core two or more cycles
       before the frame start, and stores nothing of a frame start with no such event since the last
       reset. The core still takes the held start (``FRAME_COUNTk``, layers, blender, write-back), and the
       port shows the event's own frame. The interface specification, section Port reset, gives the
       outcome for every cycle of the held start. The branch of ``mdp_vp_output`` that only this case
       reached is removed.
     - ``vp_restart_start``, ``vp_restart_start_b``, ``top_restart_held_start`` (assertions
       ``writer_store_after_restart``, ``writer_header_after_restart``, ``output_armed_data``)
   * - DR-40
     - A plane stayed urgent after the last burst of its frame had returned, for as long as its ring held
       the frame's words below ``URGENT``, for linear and rotated planes alike. ``o_urgent`` then stayed
       high while the layer read those words, although a plane whose frame is fully delivered is not
       urgent.
     - Minor
     - Each ring counts the reserved words whose beats have not yet arrived, and a plane is urgent only
       while its level is below ``URGENT`` and its address generator walks, a reservation is on its way
       or that count is not zero. The interface specification, section Pixel buffer and rings, bounds the
       delay of ``o_urgent`` to 8 core cycles.
     - ``memory_urgent_delivered``, ``top_urgent_delivered_linear``, ``top_urgent_delivered_rotated``,
       ``make formal PROOF=pbuf_ring`` (``urgent_while_owed``)
   * - DR-41
     - Three coverage points read zero after rotation with no known reason, which could hide a feature
       that no longer ran. The case items of ``unit_to_byte`` in ``mdp_fetch_agen`` ended in ``return``,
       which Verilator never counts, and their exclusion had slid onto other lines when the function
       moved. No test gave a layer to write-back in the fetch's testbenches, where the write-back arm of
       the walk start had been reached only by random register values at time zero. The error seeds wrote
       no ``START`` of a write-back layer whose scaled source is empty, so write-back never accepted a
       frame that goes straight to draining.
     - Minor
     - The case items assign and the function returns once, and the stale exclusion is removed. The
       memory-side testbench starts each layer on its owner's start and lends layers to write-back. The
       harness ends an empty capture of a layer as done. Two more exclusions of simulation checks
       (``mdp_reset_sync``, ``mdp_wb_axi``) pointed at lines their blocks had left and now point at them.
     - ``memory_formats``, ``memory_wb_owner``, ``top_wb_empty_layer``, ``top_wb_layer_index8``,
       ``top_wb_layer_rgb565``, ``top_wb_layer_rgb888``, ``top_wb_layer_nv12``
   * - DR-42
     - The bytes per pixel and per chroma sample, the element size of a tile and the tile rows of each
       format were written out in five places (the checker, its rotation stage, the address generator,
       the pass sequencer and the unpacker), which could disagree when a format is added.
     - Minor
     - One package function, ``fmt_size``, gives the sizes of every format, and the five places use it.
       Every output is unchanged for every defined format.
     - ``regs_*``, ``fetch_*``, ``memory_*``, ``unpack_*``, ``layer_*``; ``make formal PROOF=fetch_agen``,
       ``fetch_agen_strip``, ``fetch_agen_facts``, ``fetch_agen_wide``, ``pbuf_pass``; mutants m01, m02,
       m15, m16, m34, m35 and m36
   * - DR-43
     - The fetch kept its own copy of each ring's space above ``HIGH``, latched when the layer started, to
       count a reservation still on its way from its register to the buffer. The copy was right only while
       both units loaded the ring's settings at the same event and computed the space the same way, and it
       made the fetch depend on a threshold of the buffer.
     - Minor
     - The ring takes the reservation off its free space, and counts it in its request, in the cycle it
       leaves the fetch's register. The fetch picks from the ring's figures alone, at one AR per cycle,
       urgent planes first, and its copy is removed.
     - ``memory_dr11_rate`` (31.7 bytes per clock in, as before), every ``memory_`` and ``fetch_`` entry,
       ``fetch_io_paths``, ``make formal PROOF=pbuf_ring``, ``pbuf_stage``, ``pbuf``, ``pbuf_rings``,
       ``pbuf_pass``
   * - DR-44
     - The proofs of the pixel buffer's write side assumed unrotated layers, so a rotated plane's beats
       landing once in their own ring, and its strips being freed only after the last pass that reads
       them, were checked in simulation only. Had a tile been released by the first of two passes, or a
       skipped strip's release and a read's release of one plane been merged in one cycle, the fetch
       could have reserved the space again under a pass still to come.
     - Minor
     - The proofs take rotated and unrotated layers in any mix, with the pass sequencer's releases in the
       per-plane count. A tile is released only by its strip's last needed pass or by a strip with no
       needed line, and a read and a skip of one plane never release in the same cycle.
     - ``make formal PROOF=pbuf``, ``make formal PROOF=pbuf_rings`` (15 tasks by induction, cover tasks
       ``reach`` and ``reach_strip``), ``make formal PROOF=pbuf_pass``, ``memory_rot_*`` (the bound
       checkers of the new lemmas)
   * - DR-45
     - The color matrix of ``mdp_csc`` and that of ``mdp_post`` were left without a layout, on the
       grounds that the package fixes their size. Each is two pixel lanes of the same arithmetic.
     - Minor
     - ``mdp_post_matrix`` takes a lane count that only the layout configuration sets, and each user's
       matrix is laid out at one lane. The shipped build keeps two lanes.
     - ``MDP_VARIANT=csc make pnr TOP=mdp_post_matrix``, ``MDP_VARIANT=post make pnr TOP=mdp_post_matrix``
   * - DR-46
     - A layer whose frame starts come less than 8,192 cycles apart loses the last one-beat burst of a
       frame (it returns with ``RID`` 4). The frame start cleared the read time-out of the layer, so the
       lost burst of the older epoch was never forgotten, and the layer, waiting for it, never read again.
     - Serious
     - The time-out runs across frame starts. The lost burst of an older epoch is forgotten 8,192 cycles
       after the layer's last beat, without count or hit, and the layer reads from its next frame start.
     - ``memory_lost_short_frames``, ``top_lost_old_epoch``, ``make formal PROOF=fetch_ret``
   * - DR-47
     - Memory holds ``ARREADY`` low for 12,000 cycles at a frame start. The read time-out counted from the
       cycle the burst entered the AR register, so about 8,192 cycles later a bus error was raised and
       counted and the layer showed its fill color to the end of the frame. The time-out also emptied the
       layer's records, that of the AR still waiting among them.
     - Serious
     - A burst is outstanding from its AR handshake, as the specification, section Errors and
       containment, now says. Its record waits beside the AR register and joins the layer's records at the
       handshake, so only accepted bursts are timed and forgotten.
     - ``memory_arready_held``, ``memory_arready_held_lost``, ``top_arready_hold``, ``make formal
       PROOF=fetch_ret``
   * - DR-48
     - One unbroken wait for memory counted two starvation events. The words of the plane's last grant were
       still in the buffer's read stages for two cycles, so the plane counted as starved, and their arrival
       filled the layer's input for a few cycles, which ended the run.
     - Minor
     - A plane is not starved while a grant of it is on its way to the layer. The specification, section
       Starvation, says that words read from a ring are the layer's from that read.
     - ``memory_starve_one_stall``, ``top_starve_one_event``, ``make formal PROOF=pbuf``, ``pbuf_rings``
   * - DR-49
     - A commit that disables output 1 with ``HACT`` 39, with V1 still owned and reaching the right edge,
       broke the alignment of the layer and the blender: the blender walked floor(``HACT`` / 2) pairs a
       row while the layer gave the half-filled last pair too.
     - Serious
     - The blender walks ceil(``HACT`` / 2) pairs a row, and the second pixel of a half pair is the
       background (the specification, section Blending).
     - ``blend_odd_hact``, ``blend_odd_hact_out1``, ``top_disable_odd_hact``
   * - DR-50
     - A filter with negative lobes on high-contrast content: the scaler clamped its vertical result to 0
       to 65535 before the horizontal filter, so a quantized Lanczos filter at phase 32 gave 1,391 where a
       double-precision model gives 913.8, and random content missed use case 3 by up to about 290 LSB.
     - Serious
     - The vertical result is carried signed in 20 bits, and only the final result is clamped, in both
       video layers and write-back.
     - ``scale_overshoot``, ``uc3_scale_accuracy``, ``uc3_scale_accuracy_any_filter``,
       ``uc3_scale_accuracy_random``
   * - DR-51
     - The accuracy check of use case 3 clipped the vertical result where the design did, so it could not
       see what that clip cost.
     - Serious
     - The check filters in double precision with the quantized coefficients and clamps once, at the end,
       on random full-range and high-contrast surfaces, with quantized Lanczos and random taps.
     - ``uc3_scale_accuracy``, ``uc3_scale_accuracy_any_filter``, ``uc3_scale_accuracy_random``
   * - DR-52
     - The port writer keeps its read word while the port FIFO is full, so the line buffer is not enabled
       for those cycles. The platform's macros give unknown read data after any clock without enable, and
       the RAM wrappers passed the macro's output through, so the first word after each stall was wrong.
       The project's macro models held the word, so no run saw it.
     - Serious
     - Each wrapper holds its last read word and gives it whenever no row was accessed in the previous
       cycle. The macro models give unknown data while deselected, as the platform's do.
     - ``lib_ram_asap7_*``
   * - DR-53
     - The constraints cut the paths from the async FIFO's storage and from the held word of the word
       crossing to the other clock, although both rely on the word settling within about two cycles of the
       capturing clock, so no layout would have seen a placement that stretched one.
     - Minor
     - Both paths are bounded by the core period with ``set_max_delay``, as the Gray pointer stages are.
     - ``make pnr TOP=mdp_vp``, ``make pnr TOP=mdp_mon``
   * - DR-54
     - The layout check timed setup only at the slow corner and hold only at the fast corner, although the
       requirements ask for no negative setup or hold slack at either.
     - Minor
     - The timing script reports setup and hold at both corners, and the report reader judges a layout
       as met only when both hold at both corners with no violation.
     - ``make pnr`` of every unit laid out in the README, section Measured results
   * - DR-55
     - A visible layer with an undefined format code failed rule 7 when its width passed ``LINE_BUDGET``,
       although such a layer uses no plane and so passes the rules on planes and budgets.
     - Minor
     - Rule 7 is judged only for a layer whose format uses plane 0, as rule 6 already was.
     - ``regs_undefined_fmt``
   * - DR-56
     - Output 0 runs a 4,000-pixel line, and a commit disables it with ``HACT`` 4096 or 8190. The port
       writer opened the frame that the commit starts while the port ran out its last line, and stored
       rows of more than the 1,920 pairs its line store holds (``writer_line_fits``).
     - Serious
     - The writer takes ``ENABLE`` of the settings at the frame start and leaves a frame of a disabled
       output closed, so its beats are taken and dropped.
     - ``vp_disable_long_line``, ``top_disable_timing``, ``make formal PROOF=vp_writer_line``
   * - DR-57
     - Memory holds ``ARREADY`` low with a burst of G0 waiting, while G0's last burst lost its ``RLAST``
       beat. When the handshake came in the last cycle of the time, or so shortly before it that no beat of
       the burst had returned, the waiting burst was forgotten with the lost one, so its beats came back as a stray burst, a second
       counted error and hit that could blank the layer's next frame.
     - Minor
     - Each accepted burst starts its layer's quiet time again, as the specification, section Errors and
       containment, now says, so every forgotten burst has been outstanding for 8,192 cycles and a burst
       that waited for ``ARREADY`` is never forgotten with older ones.
     - ``memory_arready_at_time_out``, ``memory_lost_two_layers``, ``make formal PROOF=fetch_ret``
   * - DR-58
     - ``make pnr`` without ``TOP`` laid out the whole design, which is far past what the flow handles in
       one run: it stopped in the floorplan (PDN-0179) after 85 minutes of synthesis. The layouts of single
       units left the register banks, the checker, the commit sequencer and most units of write-back
       without a layout, and nothing reported which logic of a block no layout held.
     - Minor
     - ``make pnr`` lays out every layout of a plan, judges them all at the end and fails on a missed
       sign-off, a missing report, an unrouted net or logic that no layout of the plan holds. The
       implementation guide, section Layout, gives the plan and its coverage of every block.
     - ``make pnr``, the layouts of the implementation guide, section Layout
