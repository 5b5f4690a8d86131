# Murree-DPU

Murree-DPU is a two-output, four-layer display processing unit in synthesizable SystemVerilog. It reads
pixel surfaces over a 256-bit AXI4 master, composes two graphics layers and two video layers into two
outputs, and drives two parallel pixel ports of up to 3840x2160 at 60 Hz at two pixels per clock.
Software programs it over an APB4 slave through shadow banks that commit atomically at a programmed
vertical-blank line. The core runs at 450 MHz and each port on its own pixel clock (297 MHz target).

```
 APB ──► mdp_regs ──► active banks, frame starts, table copies ──► every unit
                                                                
 AXI R ──► mdp_fetch ──► mdp_pbuf ──► layers ──► mdp_blend x2 ──► mdp_post x2 ──► mdp_vp x2 ──► ports
           (AR, R)       (96 KB)      G0, G1: unpack, output stage              │
                                      V0, V1: unpack, upsample, scale, csc     mdp_mon
                                           │                        │
                                           └────── mdp_wb ◄─────────┘ ──► AXI AW, W, B
```

The Murree-DPU interface specification, in `doc/`, defines the ports, the clock domains and resets, the
register map, the commit rules and the arithmetic of every pixel stage. The C register header
`sw/include/mdp_regs.h` is the software view of the register map, and the testbench uses it for every
register access.

## Status

Every unit is built and runs in `mdp_top`, from APB and AXI to the two ports and the AXI write channel:
the register file, fetch, pixel buffer, both graphics layers, both video layers with their scalers and
color converters, both blenders, both post units, both video ports, write-back and the two monitors.

| Feature | State |
|---|---|
| APB register file, shadow and active banks, GO, commit at the commit line, checker with derived values, table copies, interrupts, counters | built, unit and top-level tests |
| Fetch: six planes, 128-byte bursts, one ID per layer, 128 in flight, QoS, error containment per layer | built, unit and top-level tests |
| Pixel buffer: 96 KB in twelve macros, rings, thresholds, urgency, staging queue, read grants, starvation events per layer | built, unit and top-level tests |
| Unpacker: every format at two (graphics) and eight (video) pixels per beat, CLUT, chroma upsampling | built, unit and top-level tests |
| Graphics layers with fill on error | built, unit and top-level tests |
| Video layers: 4-tap vertical and 6-tap horizontal polyphase scaler (ratios 1/4 to 16), range mapping and matrix after the scaler, fill on error | built, unit and top-level tests |
| Blenders: z-order, keys, global, per-pixel and combined alpha, straight and premultiplied | built, unit and top-level tests |
| Post: matrix, gamma, dither to 6, 8 or 10 bits | built, unit and top-level tests |
| Video ports: progressive and interlaced timing, underflow fill and per-line recovery, settings handshake, resets of each domain | built, unit and top-level tests |
| Monitor: CRC-32 over a region per frame or field, expected-value check, frozen-frame detection | built, unit and top-level tests |
| Write-back: blender or layer source, scaler with two coefficient copies, RGB to YUV, 4:2:2 and 4:2:0 downsampling, seven formats, 8 KB write FIFO, AXI write master with idle-cycle limiter | built, unit and top-level tests (see Known issues) |
| Rotation by 90 and 270 degrees of every layer, in every format but RGB888, UYVY and YUY2: tiled surfaces of 128-byte tiles, the strip walk of the fetch, passes of the pixel buffer, checker rules 12 and 13 and the rotated rules, write-back of a rotated layer | built, unit and top-level tests, in the random and error seeds; strip walk and passes proved at reduced sizes (see Measured results and Known issues) |
| `make synth` on ASAP7 with the RAM macro tiling | set up and run on the whole design (area mapping), on `mdp_scale` alone and on `mdp_vp` alone |
| `make formal`: SymbiYosys proofs of the FIFOs, the clock crossings and the held-word crossing, the port writer, the buffer's ring and staging queue, the buffer's write side as a whole, the passes of a rotated plane, the fetch address generator with its strip walk and the read return tracker, the write-back AXI master, the commit of the shadow banks and the port timing's independence from memory, each also as simulation assertions | set up, 55 tasks (see Measured results) |
| `make coverage`: line, branch and cover-point figures of the RTL over the whole suite, in `make ci` | set up (see Measured results) |
| `make pnr`, `make gls` | set up: layouts of the plan `syn/pnr_plan.txt` on ASAP7, every block whole or by its units, with setup and hold checked at both corners, and the synthesized `mdp_vp` on its unit tests; `mdp_fetch`, `mdp_layer` (G0), `mdp_vp`, `mdp_mon`, `mdp_mon_starve`, `mdp_blend_stage`, `mdp_scale_fir` vertical lane, `mdp_scale_fir` horizontal lane, `mdp_post_matrix` lane of post, `mdp_post_matrix` lane of the video layers' matrix, `mdp_post_gamma`, `mdp_wb_down`, `mdp_wb_pack`, `mdp_wb_axi`, `mdp_regs_apb`, `mdp_regs_status`, `mdp_regs_table` gamma staging table, `mdp_regs_scoef`, `mdp_csc_upsample`, `mdp_regs_table` CLUT staging table, `mdp_blend_source`, `mdp_blend_walk`, `mdp_layer_gearbox`, `mdp_wb_source`, `mdp_wb_crop` and `mdp_wb_widen` have been taken through routing on the present RTL with no violation. `make pnr` fails: 7 layouts of the plan miss, and the own logic of the blocks laid out by their units is in no layout (see Known issues) |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with the file list `rtl/mdp_top.f` and Verilator waivers `rtl/mdp_lint.vlt` |
| `dv/` | testbenches: `dv/unit/` per unit, `dv/tb/model/` the transaction-level reference model, `dv/tb/harness/` and `dv/tests/top/` the top-level harness and tests, `dv/murphi/` the read ownership models, `dv/mutants/` the mutant table, the probe table of deliberate test bugs and their scripts, `dv/formal/` the SymbiYosys proofs and their harnesses |
| `doc/` | the interface specification, the design guide, the implementation guide, the design review table, the test plan, the read ownership model |
| `sw/include/` | the register header |
| `syn/` | synthesis set-up: flow configuration, constraints, RAM macro tiling, timing script and report reader |

## Running

| Command | What it does |
|---|---|
| `make test` | the whole suite of `dv/tests.txt` (lint, elaboration, formal proofs, unit tests, top-level tests, mutants), in parallel, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the design and checks for latches, loops and undriven or multiply driven nets |
| `make model` | the Murphi models of the read ownership protocol (outside CI; needs the Debian package rumur) |
| `make mutants` | every row of the mutant table against its test |
| `make formal`, `make formal PROOF=afifo:first_reset` | every SymbiYosys proof of `dv/formal`, or one proof or task, two at a time (see the test plan, section Formal proofs) |
| `make probes` | every deliberate test bug of the probe table against its test, which must fail with the message of the check the probe was written for (outside CI, see Known issues) |
| `make harness` | builds the top-level testbench on every core (`make test` starts this build as its first job when it runs a top-level test) |
| `make synth`, `make synth TOP=mdp_scale` | synthesis and slow-corner timing on ASAP7 of the whole design or of one unit (outside CI; needs OpenROAD-flow-scripts, see the implementation guide) |
| `make pnr` | every layout of the plan `syn/pnr_plan.txt` in turn, each from the same configuration and constraints through placement, clock tree, routing and finish, then setup and hold at both corners (WC and BC) per clock; it fails on a missed sign-off, a missing report, an unrouted net or logic of the plan that no layout holds (outside CI, see the implementation guide, section Layout) |
| `make pnr TOP=mdp_layer` | the same for one unit (`MDP_VARIANT=vert make pnr TOP=mdp_scale_fir` for a variant) |
| `make gls` | the synthesized netlist of `mdp_vp` on its unit tests with the ASAP7 cell models, and a reset check from unknown state in Icarus (outside CI) |
| `make test TESTS=vp_` | only the tests whose name contains `vp_` |
| `make coverage` | line, branch and cover-point figures of the RTL from the last run on coverage builds (`MDP_COVERAGE=1 make test`), failing below 90% of lines or branches or when a cover point of the test plan was never hit; `HOLES=1` lists the points not reached |
| `make ci` | `make test` on coverage builds, then `make coverage` |

`bash .ci/run` installs what is missing (Debian packages ffmpeg and rumur), checks the tools and runs
`make ci`. The tools are Verilator 5.052, slang, Yosys with read_slang, Python 3 with NumPy and g++.

CI runs every test once, on coverage builds, rather than running the suite and then a coverage subset
again. The unit tests count the lines and branches of every file they build. The coverage build of the
top-level testbench counts them only in six files (see the test plan, section Coverage) and counts the
cover points of the test plan, since counting every file made the top-level tests about 1.7 times slower
than the plain build (112 against 67 minutes of CPU for the 103 top-level entries of an earlier suite). The mutants run on
plain builds of mutated copies and write no coverage. `make test` builds the top-level testbench as its
first job, with each generated file compiled on its own, so that the other tests use the processors that
the compile leaves idle. It prints each test's CPU time and the total.

## Measured results

| Result | Figure | Measured by |
|---|---|---|
| Rotation, acceptance mix: port 0 on the 3840-wide CEA-861 line for 16 active lines with G0 full-width ARGB8888 rotated 90 degrees (3,840 source rows) and V0 NV12 rotated 270 degrees and upscaled 2x (1,920 source rows), port 1 at 1920 wide with G1 RGB565 rotated 270 degrees, use case 1 memory | 0 underflow pixels, 4 frames of port 0 and 2 of port 1 bit-exact, every read request a whole tile of its window; the same with every direction swapped, and with an odd `CROP_X` on G0 accepted at its real fetch budget of 15,360 bytes per line | `make test TESTS=top_rot_uc1` (also `top_rot_uc1_swapped`, `top_rot_uc1_odd_crop`) |
| Rotation, stall cover (DR-32): NV12 rotated and downscaled 1/4 vertically on a 4K60 line, rings of three luma and two chroma strips by the stall-cover rule, use case 1 memory | 0 underflow pixels, 4 frames bit-exact | `make test TESTS=top_rot_quarter` |
| Rotation in interlaced output (DR-30): NV12 rotated, odd line total, unscaled and upscaled 2x | 6 fields bit-exact each, 0 underflow pixels | `make test TESTS=top_rot_interlaced` |
| Write-back of a rotated layer (ARGB8888 and NV12 sources, both directions, scaled and unscaled) | 4 captures each, every byte equal to the model | `make test TESTS=top_rot_wb_` |
| Use case 1, display (port 0 at 3840 wide with two full-width ARGB8888 layers and NV12 upscaled 2x, port 1 at 1920 wide with V1, 9 GB/s cap, 300 to 1,500 ns latency, 4 us stall every 8 lines) | 0 underflow pixels, 10 frames of port 0 and 5 of port 1 bit-exact to the model | `make test TESTS=top_uc1_video` |
| Use case 1 with write-back storing port 0 as half-size NV12 | 0 underflow pixels on both ports (5 frames of port 0, 2 of port 1, bit-exact), 3 captures written completely and bit-exact, no overflow, at most 22 writes outstanding | `make test TESTS=top_wb_uc1` |
| Use case 2: 200 error seeds (201 to 400) with read errors on random beats, random shadow writes, rejected programs, layers partly or wholly off screen, domain resets in one seed in ten and write-back captures throughout | 200 of 200 seeds pass, 190 in the four ranges and the 10 settled seeds in entries of their own. In each, every frame of both ports keeps its pixel count and sync timing, layers not hit stay bit-exact, a hit layer shows its fill color from no later than its first lost pixel to the end of the frame, output is correct from the first frame after a commit and unchanged after a rejection, every AR and AW lies inside its surface window without crossing 4 KB, and every capture's outcome and written bytes match the model | `make test TESTS=top_errors_` |
| Use case 4: a 7680-wide surface downscaled to 3840 through write-back in four strips | the assembled 3840x8 result equals the model's whole-frame result (0 of 122,880 bytes differ) | `make test TESTS=top_wb_uc4` |
| DR-7: 3840-wide NV12 downscaled by 1/2 on a 4K60 line | 0 underflow pixels, 6 frames bit-exact, 960 of 3,333 cycles of line work | `make test TESTS=top_dr7_downscale_half` |
| First frame after a commit on a short line (598x4 output, 324-pair lines, five lines of lead, V0 becoming ARGB8888 921x3 scaled to 622x5, 800 ns memory latency) | 0 underflow pixels in the first frame and the three after it; underflow first appears at 1,600 ns latency | `make test TESTS=top_video_commit_lead` |
| Lead rule of the commit line (the interface specification, section Frame start) | a commit 4 cycles inside the rule shows 0 underflow pixels in its first frame and the three after it; one 1,245 cycles short of it shows 598 underflow pixels in its first frame only, then exact frames | `make test TESTS=top_lead_rule_` |
| DR-18: 3840-wide NV12 downscaled by 1/4 | runs at `LINE_BUDGET` 1,920 with 0 underflow pixels (8 frames bit-exact), rejected at 1,919 | `make test TESTS=top_dr18_quarter_budget` |
| DR-17: full-size 4K RGB565 captures through 4 us write stalls | 3 captures bit-exact, no overflow | `make test TESTS=top_wb_dr17` |
| Use case 3, scaler against a double-precision model that shares only the quantized coefficients and clamps once, at the end, all 64 phases, ratios 1/4 to 16 (target 1 LSB at 12 bits) | 0.535 LSB with scaling filters, 0.615 LSB with random normalized taps, 0.602 LSB on random full-range and high-contrast surfaces with quantized Lanczos, Catmull-Rom, linear and random taps (0.588 LSB on surfaces of 0 and 4095 alone) | `make test TESTS=uc3_scale` |
| Use case 3, matrix against a double-precision model (target 1 LSB at 12 bits) | 0.500 LSB, and 0.500 LSB after range mapping | `make test TESTS=uc3_csc` |
| Use case 3, unpacking and BT.709 conversion of NV12, NV21, UYVY, YUY2 and P010 against ffmpeg (target 2 LSB at 8 bits) | 2 LSB (one NV21 pixel), the other formats within 1 LSB | entry `uc3_ffmpeg` (`make test TESTS=uc3_ffmpeg` also runs `uc3_ffmpeg_rgb` and `uc3_ffmpeg_argb4444`) |
| Use case 3, unpacking of the four ARGB8888 orders, RGB888, RGB565, ARGB1555, ARGB2101010 and the indexed format against ffmpeg, on V0 and on G0 (target 2 LSB at 8 bits) | 1 LSB for every format; ARGB4444 misses (see Known issues) | `make test TESTS=uc3_ffmpeg_rgb` |
| Monitor CRC against an independent CRC-32 of the captured port data | 99 frame results of port 0 and 121 field results of port 1 equal, over 11 regions each | `make test TESTS=top_mon_crc` |
| Pixel buffer rate at full AXI rate with interleaved IDs (four ARGB8888 layers 1920 wide on rings of 12 segments, 20 cycles of latency, each beat's ID drawn at random from the IDs that have a burst ready), with the reservation in flight counted by the ring | 31.7 bytes per clock in and 31.6 out (target 32, see Known issues). The rate depends on the mix of formats and on the memory's latency, and other mixes can give less | `make test TESTS=memory_dr11_rate` |
| Urgency after a plane's frame is fully delivered (DR-40), linear and rotated planes, the ring still holding the frame's words below `URGENT` | `o_urgent` falls 4 core cycles after the beat that completes the frame (the interface specification allows 8) and stays low while the layer reads the rest, and the next request, of a plane that is not urgent, carries `QOS.NORMAL` | `make test TESTS=memory_urgent_delivered` (also `top_urgent_delivered_`) |
| Port restart after a frame start held for table copies (DR-39), the restarted port's first commit-line event placed from before the held start to well after it | 60 of 60 seeds of the port's scenario show no line of one frame as a line of another; at the top level, 125 frames over 24 restarts are each composed from one committed set from line 0 | `dv/unit/vp/run.sh restart_start --seed N` for N from 1 to 60 (the test list runs seeds 31 and 34), `make test TESTS=top_restart_held_start` |
| Write-back storing a layer that it owns, in INDEX8, RGB565, RGB888 and NV12 (ARGB8888 in `top_wb_formats`), from the origin, at an odd crop and scaled | every byte equal to the model, every read request inside the surface window and on the model's walk | `make test TESTS=top_wb_layer_` |
| Pixel buffer staging queue with beats arriving every cycle in the worst column order | never more than 7 of 8 beats staged, `RREADY` dropped 22,841 times, no beat lost | `make test TESTS=memory_staging_margin` |
| Configuration checker verdict latency | ready 256 cycles after the last write | `make test TESTS=top_regs_check_latency` |
| Read ownership models | 122,441 and 1,439,850 states, no violation | `make model` |
| Scaler against its throughput promise (the interface specification, section Scaler throughput), 300 random, 10 full-width and 44 edge frames | first output beat at most 18 cycles after its starting beat (promise 24), later rows at most 7 cycles over the larger of their input and output beats (promise 8), no row over | `make test TESTS=scale_full_rate` (also `scale_wide_rate`, `scale_edges_rate`) |
| GO and shadow writes stepped one cycle at a time across the commit-line event | offsets -10 to +10 reached, offset 0 confirmed from the frame interrupt, every frame composed from one committed set | `make test TESTS=top_corner_` |
| GO across a port start, a port reset and the end of table copies | every outcome predicted exactly by the model from the specification | `make test TESTS=top_start_`, `make test TESTS=regs_go_windows` |
| Monitor unit tests against the testbench's own model | 13 tests pass; 16 of 16 deliberate faults on copies caught | `make test TESTS=mon_` (with the top-level monitor tests); the faults by `python3 dv/unit/mon/faults.py`, a script run outside make and not part of the mutant table |
| Proofs of the commit of the shadow banks and of the port timing against memory (two copies, different FIFO contents) | proved by induction, 13 to 30 s per task | `make formal PROOF=regs_commit`, `make formal PROOF=vp_timing` |
| Proofs of the fetch address generator (bursts inside the surface window and one 128-byte block) and read return tracker (read limit, beat crediting, error containment) at reduced sizes, and of the generator's luma walk at full widths | proved by induction, 118 to 192 s per reduced generator task, 128 s for the tracker's two tasks together, 244 s for the full-width walk and 91 s for the facts it rests on | `make formal PROOF=fetch_agen`, `make formal PROOF=fetch_ret`, `make formal PROOF=fetch_agen_wide`, `make formal PROOF=fetch_agen_facts` |
| Proofs of the held-word crossing and the port writer | proved, 16 to 18 s per task, 2 s | `make formal PROOF=word_sync`, `make formal PROOF=vp_writer` |
| Write-back AXI master proofs with early B responses | both tasks proved, 96 s and 181 s | `make formal PROOF=wb_axi` |
| Proof of the pixel buffer's write side (every accepted beat written once, in its own ring, only in its epoch, never over unread words, and a rotated plane's tiles released only by their strip's last pass) with a 4-beat staging queue, for rotated and unrotated layers in any mix | 15 tasks proved by induction and 9 cover points reached in two cover tasks (24 and 40 steps) | `make formal PROOF=pbuf`, `make formal PROOF=pbuf_rings` |
| Synthesis of `mdp_vp` alone with the held-word crossing, mapped for area, slow corner, before placement, on the RTL before the RAM wrappers held their read word and the port writer dropped a disabled output's frame | 37,549 cells and 4 macros, worst setup slack +1,176 ps (core) and +2,066 ps (port), every held word cut by its wrapper | `ABC_AREA=1 make synth TOP=mdp_vp` |
| Gate-level simulation of `mdp_vp` on the netlist that the synthesis step of its layout on the present RTL wrote (speed-mapped, ASAP7 cell models, macro models that give unknown read data while not enabled) | 35 of 35 unit tests of the port pass on both clocks, 194 minutes with two tests at a time on a shared machine; the reset check from an unknown state did not build (see Known issues) | `GLS_NETLIST=layout make gls` |
| Layouts on ASAP7 at 450 MHz core and 297 MHz port, on the present RTL and constraints, routed and finished, setup and hold checked at WC and BC: `mdp_fetch`, `mdp_layer` (G0), `mdp_vp`, `mdp_mon`, `mdp_mon_starve`, `mdp_blend_stage`, `mdp_scale_fir` vertical lane, `mdp_scale_fir` horizontal lane, `mdp_post_matrix` lane of post, `mdp_post_matrix` lane of the video layers' matrix, `mdp_post_gamma`, `mdp_wb_down`, `mdp_wb_pack`, `mdp_wb_axi`, `mdp_regs_apb`, `mdp_regs_status`, `mdp_regs_table` gamma staging table, `mdp_regs_scoef`, `mdp_csc_upsample`, `mdp_regs_table` CLUT staging table, `mdp_blend_source`, `mdp_blend_walk`, `mdp_layer_gearbox`, `mdp_wb_source`, `mdp_wb_crop` and `mdp_wb_widen` | every endpoint meets setup and hold at both corners, with 0 DRC, slew, capacitance and fanout violations; worst setup slack +34.0 ps at WC (`mdp_post_matrix` lane of the video layers' matrix), worst hold slack +2.1 ps at BC (`mdp_vp`) and +6.6 ps at WC (`mdp_wb_axi`); the implementation guide, section Layout, gives each unit's figures | `make pnr TOP=<unit>`, with `MDP_VARIANT` for the lanes and the staging tables; of these, `mdp_csc_upsample`, `mdp_regs_table` CLUT staging table, `mdp_blend_source`, `mdp_blend_walk`, `mdp_layer_gearbox`, `mdp_wb_source`, `mdp_wb_crop` and `mdp_wb_widen` and a second run of `mdp_blend_stage` (the same figures) were run with the present scripts, and the others are of earlier runs on the same RTL and constraints that have not been run again |
| Synthesis of the whole design mapped for area, slow corner, before placement, on the RTL before the scaler's vertical result was widened to 20 bits (227 macros then, 263 now) and before the RAM wrappers held their read word (17,180 flops more now) | 2,342,133 cells and 227 macros, worst setup slack +348 ps on the core clock (in `mdp_pbuf`) and +2,068 ps on both port clocks; 50 minutes and 10.4 GB | `ABC_AREA=1 make synth` |
| Synthesis of `mdp_scale` alone, slow corner, before placement, before its row buffer was split into halves | 277,711 cells and 32 macros, worst setup slack +744 ps at 450 MHz | `make synth TOP=mdp_scale` |
| The same with the split row buffer, mapped for area, before the vertical result was widened to 20 bits | 398,315 cells and 32 macros, worst setup slack +753 ps at 450 MHz (+1,054 ps inside `u_horiz`) | `ABC_AREA=1 make synth TOP=mdp_scale` |
| Mutants (35 rows: 28 of the first draw, two drawn again for rows whose lines left the design, and five drawn on the lines that rotation added) | 30 killed by their tests, 3 proved equivalent by eqy (m29, m31, and m35 at the graphics unpacker), 2 waived with their reasons (m05 and m07, each shown equivalent only by a SymbiYosys proof that eqy could not repeat); every mutant entry of the test list passed in the last CI run, the rotation rows run one by one on a shared machine | `make mutants` (rows up to m31), `python3 dv/mutants/run.py m32 m33 m34 m36 m37` and `python3 dv/mutants/proofs/prove.py m35` |
| Probes: deliberate test bugs aimed at the harness's own checks | 7 of 7 reported by the check each was written for, 25 minutes with two probes at a time on a shared machine | `python3 dv/mutants/run.py --table dv/mutants/probes.tsv --message -j 2` (`make probes` runs them one at a time) |
| RTL coverage over the whole suite of 578 entries, with 11 exclusions of 143 points (target 90% of lines and of branches), the top-level build counting six files | 100.0% of lines (4,168 of 4,168), 100.0% of branches (1,312 of 1,312), 90 of 90 cover points hit | `make ci` (coverage builds of `make test`, then `make coverage`) |
| CI on coverage builds, in a clean clone with an empty HOME (`bash .ci/run`, which runs `make ci`), on the 8 cores of a machine that also ran four layouts (CI at `nice -n 10`) | 576 passed, 0 failed, 2 known failures (`memory_starve_delivered` and `uc3_ffmpeg_argb4444`), coverage as above, 25.1 minutes of wall time and 148.4 minutes of test CPU: 52.7 for the 147 top-level entries, 27.6 for the 35 mutant entries, 30.7 for the 55 proof entries, 28.9 for the other 341, and 8.5 for the build of the top-level testbench | `nice -n 10 bash .ci/run` |
| Proofs of `make formal`, as entries of the test list | 55 of 55 entries proved (every task of the proofs above, with the strip walk, the passes of rotation and the write side of rotated planes), 39.0 minutes of CPU in the CI run above | `make formal` |
| Test suite | 578 entries, two listed as known failures (`memory_starve_delivered` and `uc3_ffmpeg_argb4444`, see Known issues) | `make test` |

Per unit, from the same `ABC_AREA=1 make synth` run (slack in ps at the slow corner, before placement; the
implementation guide has every instance):

| Unit (instances) | Cells each | Macros each | `core_clk` | `vp_clk` |
|---|---|---|---|---|
| `mdp_regs` (1) | 92,870 | 38 | +699 | - |
| `mdp_fetch` (1) | 46,462 | 0 | +389 | - |
| `mdp_pbuf` (1) | 40,249 | 12 | +348 | - |
| `mdp_layer`, graphics (2) | 22,378 | 2 | +1,136 | - |
| `mdp_layer`, video (2) | 548,052 | 36 | +799 | - |
| `mdp_blend` (2) | 127,409 | 0 | +1,223 | - |
| `mdp_post` (2) | 62,123 | 24 | +1,170 | - |
| `mdp_vp` (2) | 38,104 | 4 | +1,469 | +2,068 |
| `mdp_mon` (2) | 5,271 | 0 | +1,815 | +2,812 |
| `mdp_wb` (1) | 552,509 | 45 | +1,099 | - |
| `mdp_mon_starve` (1) | 930 | 0 | +1,487 | - |
| top-level glue | 3,477 | 0 | - | - |
| `mdp_top`, whole | 2,342,133 | 227 | +348 | +2,068 |

The per-unit synthesis figures, the constraints and the plan for layout (unit by unit, from one
configuration and one set of constraints) are in the implementation guide, with the layouts run so far.

## Known issues

Each row is a feature, target or check that is missing or weak, with its reason and the best figure
that has been measured, named by the make target that measured it. A test that fails is kept in the
suite and listed in `dv/known_issues.txt`, so it runs in CI without failing it, with its reason.

The whole design, at about 2.3 million cells, is laid out by the plan of `make pnr` (`syn/pnr_plan.txt`): every block whole
or, past what the flow handles in one run, by its units, from one configuration and one set of constraints. On the present RTL and constraints, `mdp_fetch`, `mdp_layer` (G0), `mdp_vp`, `mdp_mon`, `mdp_mon_starve`, `mdp_blend_stage`, `mdp_scale_fir` vertical lane, `mdp_scale_fir` horizontal lane, `mdp_post_matrix` lane of post, `mdp_post_matrix` lane of the video layers' matrix, `mdp_post_gamma`, `mdp_wb_down`, `mdp_wb_pack`, `mdp_wb_axi`, `mdp_regs_apb`, `mdp_regs_status`, `mdp_regs_table` gamma staging table, `mdp_regs_scoef`, `mdp_csc_upsample`, `mdp_regs_table` CLUT staging table, `mdp_blend_source`, `mdp_blend_walk`, `mdp_layer_gearbox`, `mdp_wb_source`, `mdp_wb_crop` and `mdp_wb_widen` are routed and finished with no violation and meet setup and hold at both corners (see Measured results). The layouts of the plan that miss, and the logic that no layout holds, have rows below, and `make pnr` fails on them. The implementation guide, section Layout, gives the details.

| Item | Reason | Best figure (make target) |
|---|---|---|
| Synthesis of the whole design | Only the area mapping has been run, and only on the RTL before the scaler's 20-bit vertical result and the RAM wrappers' held word; it has not been run again, since it needs 10.4 GB beside the layouts. The speed mapping was stopped after it had mapped 16 of about 490 modules in 50 minutes, and hold and the fast corner were not timed before placement. | Worst setup slack +348 ps (core) and +2,068 ps (ports) at the slow corner before placement (`ABC_AREA=1 make synth`) |
| Layout coverage | The blocks past 40,000 cells are laid out by their units (`mdp_regs`, the video layers, `mdp_blend`, `mdp_post`, `mdp_wb`), and the logic that each holds outside its units is not a module, so the flow cannot take it without the whole block. That is about 580,000 of the 2.3 million cells, most of them in the three scalers outside their filter lanes, with the own logic of each of these blocks and the glue of `mdp_top`. The plan names this logic in its lines that begin with `!`, and `make pnr` fails on them. The implementation guide, section Layout, gives the table per block. | Worst setup slack in synthesis, mapped for area, at the slow corner before placement: `mdp_regs` +633 ps, video layer +495 ps, `mdp_scale` +791 ps, `mdp_csc` +735 ps, `mdp_blend` +686 ps, `mdp_post` +745 ps, `mdp_wb` +860 ps (`ABC_AREA=1 make synth TOP=<block>`, with `MDP_VARIANT=video` for the video layer) |
| Layout of `mdp_pbuf` | The plan lays out half of the buffer, six of its twelve macros. At 30% utilization on a die of 279 um, its detailed routing ran out of memory at 16.8 GB beside other layouts. At 50% utilization, on a die of 216 um, it was placed, given its clock tree and globally routed with no overflow, and its detailed routing was stopped at 17.6 GB, 60% into the first pass with 6,207 violations open, to leave memory to the register file's layouts. Two earlier layouts of the whole buffer did not route either (DPL-0036 in detailed placement, then 22.3 GB in detailed routing). | No routed figure. After global routing of the half, worst setup slack +2.5 ps at WC (`make pnr TOP=mdp_pbuf`) |
| Layout of `mdp_regs_bank` | No layout with its settings of the implementation guide, section Layout, Unit settings, has been run. With its 14,730 pins one track apart on M4 to M7 on a die of 155 um, it was placed and given its clock tree and global routing, and its detailed routing ran out of memory twice beside other layouts (11.8 and 12.8 GB). After global routing the worst setup path runs from the input `i_read_unit` to the output `o_read_word` through the read multiplexer of every field with no register, a path that the unit's port delays leave 40% of the period; in the design it runs from the APB decoder's registers. A register on the read word would change the APB read timing and has not been added. | No routed figure. After global routing on the die of 155 um, worst setup slack -17.2 ps at WC (`make pnr TOP=mdp_regs_bank`) |
| Layout of `mdp_regs_check` | No layout with its settings of the implementation guide, section Layout, Unit settings, has been run. With its 14,219 pins one track apart on M4 to M7 on a die of 155 um, it was placed and given its clock tree and global routing, and its detailed routing had 5,929 violations open 90% into the first pass when it was stopped. | No routed figure. After global routing on the die of 155 um, worst setup slack +710.6 ps at WC (`make pnr TOP=mdp_regs_check`) |
| Layout of `mdp_regs_commit` | With its settings of the implementation guide, section Layout, Unit settings, detailed routing ended with no violation, and the layout was stopped in its finish step, so it has no finished figure. With its 9,807 pins one track apart on M4 to M7 on a die of 80 um, setup and hold were met at both corners, but its clock pin ended beside an unused input pin on M4 with two spacing violations that detailed routing could not remove. | From the die of 80 um: two DRC violations, setup +564.1 ps at WC and hold +29.8 ps at BC (`make pnr TOP=mdp_regs_commit`) |
| Layout of `mdp_wb_ctrl` | No layout with its settings of the implementation guide, section Layout, Unit settings, has been run. On a die of 180 um sized for its 7,142 pins on M4 and M5, detailed routing grew past 10 GB and was stopped. With the pins one track apart on M4 to M7 on a die of 70 um, its clock pin ended beside an input pin on M4, and two spacing violations there were still open after 40 iterations of detailed routing, when it was stopped. | No finished figure. From the die of 70 um: two DRC violations after 40 iterations of detailed routing; after global routing, worst setup slack +505.5 ps at WC (`make pnr TOP=mdp_wb_ctrl`) |
| Layout of `mdp_wb_fifo` | Routed and finished with no DRC violation and no unrouted net, but one endpoint misses hold at BC by 1.3 ps. Hold repair aims at 10 ps for this unit, since at 40 ps it ran out of buffers (RSZ-0060), and detailed routing took the rest. | Hold -1.3 ps at BC on one endpoint, setup +964.7 ps at WC (`make pnr TOP=mdp_wb_fifo`) |
| Layout of the video layers' unpacker | `mdp_unpack` with `MDP_VARIANT=video` (43,518 cells in synthesis, with the chroma upsampler) was placed and globally routed, and its detailed routing was stopped after 80 minutes at 14.8 GB with 7,581 violations after the first pass, to leave memory to the register file's layouts. The chroma upsampler alone is routed with no violation. | No routed figure. Worst setup slack +337 ps in synthesis (`MDP_VARIANT=video ABC_AREA=1 make synth TOP=mdp_unpack`); `mdp_csc_upsample` +69.2 ps setup and +29.4 ps hold, the worst of both corners (`make pnr TOP=mdp_csc_upsample`) |
| Gate-level simulation of the whole design | No top-level test runs on the synthesized netlist, and the whole design has not been started from an unknown state in Icarus, because of the size of the netlist (about 2.3 million cells). It has not been started while the latest layouts ran, since it needs the whole design synthesized first (50 minutes, 10.4 GB). | `mdp_vp` alone, on the netlist of its present layout: 35 of 35 unit tests pass (`GLS_NETLIST=layout make gls`) |
| Gate-level reset check of `mdp_vp` | `make gls` ends with an error, because Icarus 13 does not build the reset check: it rejects the loop over the two planes in the package function that gives the sizes of the pixel formats (`rtl/mdp_pkg.sv`, line 220, "A reference to a net or variable (`p') is not allowed in a constant expression"). The function was written after the last reset check that passed. Writing out the loop's two iterations would let Icarus build it; that RTL change has not been made, so the present netlist has not been started from an unknown state. | Every control output known in every cycle after reset from an unknown state, on the netlist of the earlier layout of `mdp_vp` (`GLS_NETLIST=layout make gls`) |
| CI time | The aim is half an hour for CI with coverage, proofs and mutants, and CI allows 120 minutes. On two processors CI misses the aim, and the last run held to two processors went past the limit: 123.7 minutes, with 237.8 minutes of test CPU, while layouts, builds and tests of other work loaded the other six cores (a load of about 11). Since that run every build compiles the Verilator runtime once per set of flags and the model's cold code with less optimization; the last full run, on 8 cores beside four layouts, took 148.4 minutes of test CPU. CI on two idle processors has not been measured, and the suite has not been run on two processors since. | 123.7 minutes on two shared processors before the build changes (`taskset -c 6,7 bash .ci/run`); 25.1 minutes on 8 shared cores after them (`nice -n 10 bash .ci/run`) |
| Use case 2 | A few cases are kept out of the error seeds because the harness cannot place them (see the test plan, section Cases not reached yet). About half of the first frames after a commit break the lead rule through a random `URGENT` level, so the zero-underflow check of the first frame covers the other half. | 200 of 200 seeds pass: 190 in the four ranges and the 10 settled seeds in entries of their own (`make test TESTS=top_errors_`) |
| Use case 3, ARGB4444 against ffmpeg | The interface specification widens a 4-bit component by replicating it (15 gives 255), while ffmpeg widens `rgb444le` by a shift (15 gives 240), so the two differ by up to 15 LSB and the 2 LSB target cannot be met against ffmpeg for this format. `uc3_ffmpeg_argb4444` stays in the suite as a listed known failure. | 15 LSB on V0 and G0, the port equal to the model (`make test TESTS=uc3_ffmpeg_argb4444`) |
| Use case 3 margin against ffmpeg | The margin is thin, since one NV21 pixel sits exactly at the limit. | 2 LSB (one NV21 pixel), the other formats within 1 LSB, target 2 LSB at 8 bits (entry `uc3_ffmpeg`) |
| Resets of two domains that overlap | The top-level reset tests reset one domain at a time, and the error seeds reset the domains in turn. | Not run at the top level. The crossings are proved with resets of either side at any time (`make formal PROOF=afifo:any_reset`, also `pulse_sync` and `word_sync`) |
| Lead of a commit line | The checker does not test the lead rule of the interface specification, section Frame start, because the hardware does not know the memory's latency. The rule is sufficient but not tight for the testbench's memory. | A commit 4 cycles inside the rule shows 0 underflow pixels in its first frame and the three after it, and one 1,245 cycles short of it shows 598 underflow pixels in its first frame only (`make test TESTS=top_lead_rule_`) |
| Video line work | Video formats of three or four bytes per pixel are read at four pixels per clock, because the buffer delivers at most 64 bytes per four cycles to one plane. The checker's rule 7 counts them so. | Not measured as a rate. Rule 7 at four pixels per cycle for a four-byte format passes (`make test TESTS=regs_rules`) |
| Pixel buffer rate with interleaved IDs | The target is 32 bytes per clock of read data. The buffer writes at most two beats every two cycles, one in each column (DR-11), which is exactly the full AXI rate. With the R beats of several IDs interleaved, a write slot sometimes finds no partner beat in the other column and stores one beat, so the staging queue fills and `RREADY` falls in some cycles. | 31.7 bytes per clock in and 31.6 out with four ARGB8888 layers at 20 cycles of latency (`make test TESTS=memory_dr11_rate`) |
| Write-back | A scaled capture of a blender at full rate can overflow when the scaler produces more pixels than the FIFO drains, as the specification allows. The random and error seeds send no B response before a burst's last W beat. | Full-size 4K RGB565 captures through 4 us write stalls: 3 captures bit-exact, no overflow (`make test TESTS=top_wb_dr17`) |
| Rotation proofs | The strip walk is proved for crops of up to 128 surface columns, 512 rows and pitches below 32 tiles, and the passes for a buffer of 16 words with walks of at most 3 strips of 3 tiles. | Every task proved (`make formal PROOF=fetch_agen_strip`, `make formal PROOF=pbuf_pass`) |
| Formal proofs | The proofs run at reduced sizes and model no metastability, and the read side of `mdp_pbuf` is checked in simulation only. The test plan, section Formal proofs, gives each proof's sizes and what it leaves out. | Every task proved (`make formal`) |
| Coverage | Verilator measures procedural lines and the outcomes of `if` and `?:` only, so continuous assignments, expressions, toggles and state machines are not measured. Every counted line and branch is reached. The 11 exclusions and their reasons are in the test plan, section Coverage. | 100.0% of lines (4,168 of 4,168), 100.0% of branches (1,312 of 1,312), 90 of 90 cover points (`make ci`) |
| Commit point of a disabled output | While an output's active bank is disabled, a GO whose verdict turns ready within the crossing span of a change of the port's running level may meet either kind of commit point, as the interface specification, section Commit point, allows. | Every outcome of GO across a port start, a port reset and the end of table copies predicted exactly by the model (`make test TESTS=top_start_`, `make test TESTS=regs_go_windows`) |
| Starvation counts | They depend on memory timing, so only `top_starve` checks them at the top level, within ranges. | No event with ample bandwidth, and on the starved layer only between one event and one per returned burst and frame start (`make test TESTS=top_starve`) |
| Starvation after a frame is delivered | The interface specification counts a plane as starved only while its frame is not fully delivered. The buffer learns of a beat only when the fetch pushes it, two cycles after its R handshake, and keeps a plane owed until its reserved words are released, so `o_starved` stays high 2 to 6 cycles after the beat that fully delivers the frame, and a ring that runs dry in that window counts an event the specification does not allow. Only the starvation count and flag are affected, no pixel. An exact fix (the fetch announcing each beat in its R register to the buffer) was tried on a copy, where the test passed, but it changes the interface between the fetch and the buffer and their proofs and was not made. `memory_starve_delivered` is a listed known failure. | 4 to 5 starved cycles after the delivering beat, linear and rotated planes (`make test TESTS=memory_starve_delivered`) |
| Random and error seeds | Each random seed runs 4 programs instead of 6 and each error seed 8 rounds instead of 12, to keep the run time of the suite. | Not run at 6 programs and 12 rounds since the video layers were added |
| Port line count with the frame-start event | Ignoring the count carried with the commit-line event passes every test, since in RTL simulation the gray-coded count always lands before the event. It is kept for real synchronizers. | Not measurable in RTL simulation |
| Top-level harness | The harness is stricter than the specification in two bounds, and the check that a layer reads its first frame only after the port's first commit line has not been shown to fire (see the test plan, section Port starts and table contents). The end of a write-back frame captured from a layer is allowed the scaler's bound for the rows taken and dropped after the last output row's newest tap, which holds while the layer's input keeps up, and 64 cycles more; a layer slowed by memory at that point is given no more, since the specification states no latency from read data to write-back's input. The top-level probes run outside CI, because each builds its own testbench. | Probes: 7 of 7 reported by the check each was written for, 25 minutes with two probes at a time (`dv/mutants/run.py` on the probe table with `-j 2`) |
| RAM wrapper assertion | The address assertion of `mdp_ram_1p` fires at the first clock edge from a random initial state, so the testbenches turn assertions on after the first reset. | Not run before the first reset |
| Reference model | The model reports a frame as using an unwritten table entry even where the pixel is hidden, so tests write whole tables. | No figure, a rule of the model rather than a target |
