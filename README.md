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
| `make synth` on ASAP7 with the RAM macro tiling | set up and run on the whole design (area mapping) and on `mdp_scale` alone |
| `make formal`: SymbiYosys proofs of the FIFOs, the clock crossings and the held-word crossing, the port writer, the buffer's ring and staging queue, the buffer's write side as a whole, the fetch address generator and read return tracker, the write-back AXI master, the commit of the shadow banks and the port timing's independence from memory, each also as simulation assertions | set up, 49 tasks (see Measured results) |
| `make coverage`: line, branch and cover-point figures of the RTL over the whole suite, in `make ci` | set up (see Measured results) |
| `make pnr TOP=<unit>`, `make gls` | set up: layout of one unit on ASAP7 at both corners, and the synthesized `mdp_vp` on its unit tests; `mdp_layer`, `mdp_vp` and `mdp_blend_stage` have been taken through routing (see Known issues) |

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
| `make pnr TOP=mdp_layer` | placement, clock tree, routing and finish of one unit from the same configuration and constraints, then setup at WC and hold at BC per clock (outside CI, see the implementation guide, section Layout) |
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
than the plain build (112 against 67 minutes of CPU for the 103 top-level entries). The mutants run on
plain builds of mutated copies and write no coverage. `make test` builds the top-level testbench as its
first job, with each generated file compiled on its own, so that the other tests use the processors that
the compile leaves idle. It prints each test's CPU time and the total.

## Measured results

| Result | Figure | Measured by |
|---|---|---|
| Use case 1, display (port 0 at 3840 wide with two full-width ARGB8888 layers and NV12 upscaled 2x, port 1 at 1920 wide with V1, 9 GB/s cap, 300 to 1,500 ns latency, 4 us stall every 8 lines) | 0 underflow pixels, 10 frames of port 0 and 5 of port 1 bit-exact to the model | `make test TESTS=top_uc1_video` |
| Use case 1 with write-back storing port 0 as half-size NV12 | 0 underflow pixels on both ports (5 frames of port 0, 2 of port 1, bit-exact), 3 captures written completely and bit-exact, no overflow, at most 22 writes outstanding | `make test TESTS=top_wb_uc1` |
| Use case 4: a 7680-wide surface downscaled to 3840 through write-back in four strips | the assembled 3840x8 result equals the model's whole-frame result (0 of 122,880 bytes differ) | `make test TESTS=top_wb_uc4` |
| DR-7: 3840-wide NV12 downscaled by 1/2 on a 4K60 line | 0 underflow pixels, 6 frames bit-exact, 960 of 3,333 cycles of line work | `make test TESTS=top_dr7_downscale_half` |
| First frame after a commit on a short line (598x4 output, 324-pair lines, five lines of lead, V0 becoming ARGB8888 921x3 scaled to 622x5, 800 ns memory latency) | 0 underflow pixels in the first frame and the three after it; underflow first appears at 1,600 ns latency | `make test TESTS=top_video_commit_lead` |
| Lead rule of the commit line (the interface specification, section Frame start) | a commit 4 cycles inside the rule shows 0 underflow pixels in its first frame and the three after it; one 1,245 cycles short of it shows 598 underflow pixels in its first frame only, then exact frames | `make test TESTS=top_lead_rule_` |
| DR-18: 3840-wide NV12 downscaled by 1/4 | runs at `LINE_BUDGET` 1,920 with 0 underflow pixels (8 frames bit-exact), rejected at 1,919 | `make test TESTS=top_dr18_quarter_budget` |
| DR-17: full-size 4K RGB565 captures through 4 us write stalls | 3 captures bit-exact, no overflow | `make test TESTS=top_wb_dr17` |
| Use case 3, scaler against a double-precision model, all 64 phases, ratios 1/4 to 16 (target 1 LSB at 12 bits) | 0.535 LSB with scaling filters, 0.619 LSB with random normalized taps | `make test TESTS=uc3_scale` |
| Use case 3, matrix against a double-precision model (target 1 LSB at 12 bits) | 0.500 LSB, and 0.500 LSB after range mapping | `make test TESTS=uc3_csc` |
| Use case 3, unpacking and BT.709 conversion of NV12, NV21, UYVY, YUY2 and P010 against ffmpeg (target 2 LSB at 8 bits) | 2 LSB (one NV21 pixel), the other formats within 1 LSB | `make test TESTS=uc3_ffmpeg` |
| Monitor CRC against an independent CRC-32 of the captured port data | 99 frame results of port 0 and 121 field results of port 1 equal, over 11 regions each | `make test TESTS=top_mon_crc` |
| Pixel buffer rate at full AXI rate with interleaved IDs | 31.7 bytes per clock in and out (target 32) | `make test TESTS=memory_dr11_rate` |
| Pixel buffer staging queue with beats arriving every cycle in the worst column order | never more than 7 of 8 beats staged, `RREADY` dropped 22,841 times, no beat lost | `make test TESTS=memory_staging_margin` |
| Configuration checker verdict latency | ready 256 cycles after the last write | `make test TESTS=top_regs_check_latency` |
| Read ownership models | 122,441 and 1,439,850 states, no violation | `make model` |
| Scaler against its throughput promise (the interface specification, section Scaler throughput), 300 random, 10 full-width and 44 edge frames | first output beat at most 18 cycles after its starting beat (promise 24), later rows at most 7 cycles over the larger of their input and output beats (promise 8), no row over | `make test TESTS=scale_full_rate` (also `scale_wide_rate`, `scale_edges_rate`) |
| GO and shadow writes stepped one cycle at a time across the commit-line event | offsets -10 to +10 reached, offset 0 confirmed from the frame interrupt, every frame composed from one committed set | `make test TESTS=top_corner_` |
| GO across a port start, a port reset and the end of table copies | every outcome predicted exactly by the model from the specification | `make test TESTS=top_start_`, `make test TESTS=regs_go_windows` |
| Monitor unit tests against the testbench's own model | 13 tests pass; 16 of 16 deliberate faults on copies caught | `make test TESTS=mon_` (with the top-level monitor tests), `python3 dv/unit/mon/faults.py` |
| Proofs of the commit of the shadow banks and of the port timing against memory (two copies, different FIFO contents) | proved by induction, 13 to 30 s per task | `make formal PROOF=regs_commit`, `make formal PROOF=vp_timing` |
| Proofs of the fetch address generator (bursts inside the surface window and one 128-byte block) and read return tracker (read limit, beat crediting, error containment) at reduced sizes, and of the generator's luma walk at full widths | proved by induction, 118 to 192 s per reduced generator task, 103 s for the tracker, 244 s for the full-width walk and 91 s for the facts it rests on | `make formal PROOF=fetch_agen`, `make formal PROOF=fetch_ret`, `make formal PROOF=fetch_agen_wide`, `make formal PROOF=fetch_agen_facts` |
| Proofs of the held-word crossing and the port writer | proved, 16 to 18 s per task, 2 s | `make formal PROOF=word_sync`, `make formal PROOF=vp_writer` |
| Write-back AXI master proofs with early B responses | both tasks proved, 96 s and 181 s | `make formal PROOF=wb_axi` |
| Proof of the pixel buffer's write side (every accepted beat written once, in its own ring, only in its epoch, never over unread words) with a 4-beat staging queue | 15 tasks proved by induction and 5 cover points reached, 238 s and 220 s on a loaded machine | `make formal PROOF=pbuf`, `make formal PROOF=pbuf_rings` |
| Synthesis of `mdp_vp` alone with the held-word crossing, mapped for area, slow corner, before placement | 37,549 cells and 4 macros, worst setup slack +1,176 ps (core) and +2,066 ps (port), every held word cut by its wrapper | `ABC_AREA=1 make synth TOP=mdp_vp` |
| Gate-level simulation of `mdp_vp` (speed-mapped netlist with the held-word crossing, 35,141 cells, ASAP7 cell models) | 29 of 29 unit tests of the port pass on both clocks; from an unknown state every control output is known in every cycle after reset | `make gls` |
| Layout of the graphics layer `mdp_layer` (G0) at 450 MHz, routed and finished, with the hold repair asked for 40 ps of slack | 24,256 cells and 2 macros in 9,739 um2 at 41.7% utilization; setup at WC +239.3 ps; hold at BC +18.8 ps, no failing endpoint; 0 DRC, slew, capacitance and fanout violations; 272 minutes on a machine shared with other layout and simulation work, 8.5 GB | `make pnr TOP=mdp_layer` |
| Layout of the port unit `mdp_vp` (both clocks, async FIFO, four line-buffer macros, held-word crossings) at 450 MHz core and 297 MHz port, routed and finished | 35,223 cells and 4 macros in 46,133 um2 at 40.6% utilization; setup at WC +505.5 ps (core) and +1,472.8 ps (port); hold at BC +32.1 ps (core) and +41.3 ps (port), no failing endpoint; 0 DRC, slew, capacitance and fanout violations; 181 minutes on a machine shared with two other layouts and the tests, 14.7 GB | `make pnr TOP=mdp_vp` |
| Layout of one blender stage `mdp_blend_stage` (one z-order slot of `mdp_blend`, 2 pixels per clock) at 450 MHz, routed and finished | 9,185 cells, no macro, in 2,721 um2 at 42.5% utilization; setup at WC +133.9 ps; hold at BC +33.9 ps, no failing endpoint; 0 DRC, slew, capacitance and fanout violations; 45 minutes on a machine shared with two other layouts and the tests, 3.4 GB | `make pnr TOP=mdp_blend_stage` |
| Synthesis of the whole design mapped for area, slow corner, before placement (RTL before the reset bridge and write-back response fixes) | 2,336,955 cells and 227 macros, worst setup slack +348 ps on the core clock and +2,065 ps on the port clocks | `ABC_AREA=1 make synth` |
| Synthesis of `mdp_scale` alone, slow corner, before placement, before its row buffer was split into halves | 277,711 cells and 32 macros, worst setup slack +744 ps at 450 MHz | `make synth TOP=mdp_scale` |
| The same with the split row buffer, mapped for area | 398,315 cells and 32 macros, worst setup slack +753 ps at 450 MHz (+1,054 ps inside `u_horiz`) | `ABC_AREA=1 make synth TOP=mdp_scale` |
| Mutants (30 rows: 29 of the first draw and one drawn again for a row whose line left the design) | 26 killed, 3 proved equivalent, 1 waived (m31, which changes a register that feeds only a simulation assertion) | `make mutants` |
| Probes: deliberate test bugs aimed at the harness's own checks | 7 of 7 reported by the check each was written for, 60 minutes on two cores | `make probes` |
| RTL coverage over the whole suite of 451 entries, with 10 exclusions of 153 points (target 90% of lines and of branches), the top-level build counting six files | 100.0% of lines (3,688 of 3,689), 99.7% of branches (1,159 of 1,162), 66 of 66 cover points hit | `make ci` (coverage builds of `make test`, then `make coverage`) |
| CI on coverage builds, in a clean clone with an empty HOME, held to 2 processors of an 8-core machine (`taskset -c 6,7`) that carried layout runs, on the suite of 451 entries, with the top-level testbench counting lines in three files and built alongside the tests | 451 passed, 0 failed, 88.2 minutes (5,293 s) of wall time, 170.7 minutes of test CPU; its coverage check failed, since `mdp_top`, `mdp_layer` and `mdp_layer_gearbox` had no data once the top-level build stopped counting them, and these three small files are counted since | `bash .ci/run` |
| The same on the same suite before these two changes (every file counted in the top-level build, which was built before the tests) | 451 passed, 0 failed, coverage check passed, 133.8 minutes (8,030 s) of wall time, 218.1 minutes of test CPU, beyond the 120 minutes that CI allows | `bash .ci/run` |
| CI on coverage builds, in a clean clone with an empty HOME, on all 8 processors of the same machine with nothing else running, on the suite of 451 entries with the top-level build counting six files | 451 passed, 0 failed, coverage check passed, 29.8 minutes of wall time | `bash .ci/run` |
| Test suite | 454 entries, one listed as a known failure (`vp_stall_wrap`) | `make test` |

Per unit, from the same `ABC_AREA=1 make synth` run (slack in ps at the slow corner, before placement; the
implementation guide has every instance):

| Unit (instances) | Cells each | Macros each | `core_clk` | `vp_clk` |
|---|---|---|---|---|
| `mdp_regs` (1) | 93,050 | 38 | +741 | - |
| `mdp_fetch` (1) | 46,369 | 0 | +358 | - |
| `mdp_pbuf` (1) | 40,249 | 12 | +348 | - |
| `mdp_layer`, graphics (2) | 22,378 | 2 | +1,137 | - |
| `mdp_layer`, video (2) | 548,060 | 36 | +799 | - |
| `mdp_blend` (2) | 127,409 | 0 | +1,223 | - |
| `mdp_post` (2) | 62,123 | 24 | +1,170 | - |
| `mdp_vp` (2) | 35,497 | 4 | +1,492 | +2,065 |
| `mdp_mon` (2) | 5,094 | 0 | +1,858 | +2,820 |
| `mdp_wb` (1) | 552,404 | 45 | +1,095 | - |
| `mdp_top`, whole | 2,336,955 | 227 | +348 | +2,065 |

The per-unit synthesis figures, the constraints and the plan for layout (unit by unit, from one
configuration and one set of constraints) are in the implementation guide, with the layouts run so far.

## Known issues

Each line is a feature, target or check that is missing or weak, with its reason. A test that fails is
kept in the suite and listed in `dv/known_issues.txt`, so it runs in CI without failing it.

| Item | Reason |
|---|---|
| Lead of a commit line | The interface specification, section Frame start, gives the lead that a commit line needs as an exact inequality in core cycles, with the memory's latency and rate as parameters of the system. It is a rule for software, and the checker does not test it, since the hardware does not know the memory's latency. The harness computes it at every frame start and accepts underflow only in the first frame after a commit that breaks it. It is sufficient but not tight for the testbench's memory: in `top_lead_rule_short`'s scene no run less than 1,000 cycles short of it showed underflow. |
| Video line work | The buffer delivers at most 64 bytes per four cycles to one plane, so video formats of three or four bytes per pixel are read at four pixels per clock. The checker's line-work rule counts them so. |
| Timing | The whole design was synthesized with area mapping only, on the RTL before the reset bridge and write-back response fixes. The speed mapping of the whole design did not finish within a few hours. Hold and the fast corner were not timed. High-fanout nets in `mdp_regs` and the scaler have slew violations that only layout's repair step would fix. `mdp_layer`, `mdp_vp` and `mdp_blend_stage` have been laid out to the end (see the implementation guide, section Layout). With the hold repair asked for 40 ps of slack, `mdp_layer` meets setup at WC (+239.3 ps) and hold at BC (+18.8 ps) with no DRC, slew, capacitance or fanout violation; `mdp_vp` meets setup at WC (+505.5 ps core, +1,472.8 ps port) and hold at BC (+32.1 ps core, +41.3 ps port) with no violation; `mdp_blend_stage` meets setup at WC (+133.9 ps) and hold at BC (+33.9 ps) with no violation; `mdp_pbuf` (40,249 cells, 12 macros) failed its first layout in global routing: the router removed its overflow in 26 extra iterations, the repair that follows found 704 slew violations and inserted 1,359 buffers, and detailed placement could not place 6 of them, on nets of a RAM macro tile (DPL-0036), so the unit has no routed figures and the next attempt needs more room around the macros; `mdp_fetch` (46,369 cells) was placed, given its clock tree and globally routed, and stopped in detailed routing at the end of the machine time, so it has no routed figures either. Unit layout refers the core-side port delays to the unit's own clock tree, since at the top both ends of those paths hang on the same tree; the synthesized netlist of the present `mdp_vp` passes all 29 of its unit tests and the reset check from an unknown state (`make gls`). |
| Coverage | Verilator measures procedural lines and the outcomes of `if` and `?:` only, so continuous assignments, expressions, toggles and state machines are not measured. Four points are not reached: a branch of `mdp_pulse_sync` (line 91), a line and a branch of `mdp_vp_output` (lines 134 and 135) and a branch of `mdp_vp_writer` (line 163); the test plan, section Coverage, describes those of the port. The coverage build of the top-level testbench counts lines and branches in six files only, so the figures of every other file come from the unit tests (see the test plan, section Coverage). |
| CI time | CI runs every test on coverage builds. On two processors of a machine that carried layout runs, the suite of 451 entries took 88.2 minutes (`bash .ci/run`, 170.7 minutes of test CPU), inside the 120 minutes that CI allows and 1.8 minutes under the 90 minutes it is meant to stay under; that run's coverage check failed on three files that the top-level build no longer counted, which are counted since, and the whole run was not repeated on two processors after that change. Before the top-level build counted six files only and ran alongside the tests, the same suite took 133.8 minutes. In that run the top-level tests took 69.9 minutes of CPU (30.7 of them in the seven long seed ranges `top_errors_a` to `_d`, `top_random_a`, `_b` and `top_background`), the other tests 38.3, the mutants 28.6 (each building its own testbench), the proofs 23.6 and the build of the top-level testbench 10.2. In seed 31 of `top_background` about a quarter of the cycles go to writing gamma tables over APB, which is the next place to make leaner. |
| Write-back | A scaled capture of a blender at full rate can overflow when the scaler produces more pixels than the FIFO drains, as the specification allows. Under a read error the harness does not know the pixel from which the hit layer shows its fill, since the specification leaves it to how far the layer had got, so it finds that pixel from the written bytes and checks the rest of the capture exactly. A B response before its burst's last W beat is a bus error, and the outcome and `WB_STATUS` follow that rule (`top_wb_early_b`). The AXI model sends one only when a test asks for it, so the random and error seeds do not. |
| Formal proofs | The write side of `mdp_pbuf` as a whole (rings, staging queue and RAM slots) is proved with a staging queue of 4 beats instead of 8; its read side (grants, read pipeline and push ports) is checked in simulation only. The fetch address generator is proved with pitches below 1 KB and crops within 16 surface rows, with four facts about the pitch product proved separately, and the read return tracker with 2 reads in flight and an 8-cycle quiet time, assuming no burst is forgotten. The port timing proof ties the timing generator's and output stage's registers to its harness by name and width, and it does not cover `mdp_vp`'s event queue or crossing. The commit proof covers the banks, not the tables' active copies. The proofs run at small sizes (FIFO depths 3 and 4, one data bit for the tagged word) and model no metastability, so the reset bridge's margin of one tick for a late-resolving synchronizer is argued, not proved. A luma plane is also proved at full widths (`fetch_agen_wide`), with every pitch product left free and bound by facts proved of real products. That proof binds the generator's product through a copy in the harness, which must follow any change to how the generator forms its row offset, and it covers no chroma plane. |
| Commit point of a disabled output | While an output's active bank is disabled, its commit point follows the port's running level as the core sees it through a synchronizer (after a core reset and after a disabling commit), so a GO whose verdict turns ready within the crossing span of a change of that level may meet either kind of commit point, as the interface specification, section Commit point, allows. |
| Starvation counts | They depend on memory timing, so only `top_starve` checks them at the top level, within ranges. The memory testbench checks the monitor's flag in every cycle against the prefill rule, and `memory_starve_low_commit` shows that a commit changing `LOW` takes effect at the next frame start. |
| Use case 2 over the whole design | The 200 error seeds mix in domain resets (core, port 0 and port 1 in turn, in one seed in ten, mid-burst on R and on W, during table copies and during a capture), commit lines at `VACT` in 30% of the outputs with blender captures at any commit line, scaled-up blender captures that may overflow, and read errors on two layers of a captured frame. Every seed passes. Ten seeds failed when this stimulus was added; the test plan gives each one's cause (two gaps of the specification, now closed, and faults of the harness), and each still runs as an entry of its own. Write-back took a frame start in the cycle of its done event, in which it still reads busy; that one-cycle departure, found on the way, is fixed in the RTL (`wb_start_at_done`). Some cases are kept out of the random stimulus because the harness cannot place them: a port restart whose first commit-line event may reach the core within a few cycles of the end of the table copies that a frame start waits for (the directed test `top_reset_port0_copy` covers the sharing of that frame start), and about half of the first frames after a commit break the lead rule through a random `URGENT` level, so the zero-underflow check of the first frame covers the other half. The interlaced and late own-capture full-traffic reset tests run as well. |
| Random and error seeds | With the video layers added, each random seed runs 4 programs instead of 6 and each error seed 8 rounds instead of 12, to keep the run time of the suite. |
| Use case 3 against ffmpeg | The margin is thin: one NV21 pixel sits exactly at the 2 LSB limit. |
| Port line count with the frame-start event | Ignoring the count carried with the commit-line event passes every test, since in RTL simulation the gray-coded count always lands before the event. It is kept for real synchronizers. |
| Top-level harness | The harness places a commit-line event in the core exactly only when a test enables the frame interrupt alone; otherwise it places it within the crossing latency and reports a GO whose outcome would differ inside that range. The port-reset window is stepped ten cycles at a time. The check that a layer reads its first frame only after the port's first commit line has not been shown to fire, since no one-line fault reaches it. Each top-level probe of `make probes` builds its own top-level testbench (6 to 13 minutes on two cores), so these probes run outside CI, and only the unit-level probe runs in `make test`. The harness expects a commit-line event in the core within 64 cycles of its estimate, narrower than the 16 port clocks plus 16 core clocks that the specification allows (about 102 core cycles at the 12 ns port clocks of the random tests), and it bounds the first frame start after a port start or restart by the end of the copies without the one or two cycles that the specification adds, so a design slower within the specification could fail it; no test shows a case. For a capture whose port was reset before its source frame ended, the case in which the last write response falls inside the frame start's bounds has not been reached by any test, and the rule that ends an open capture by an idle read of `WB_STATUS` calls a capture written in full done, which a cropped or scaled capture of a blender cut after its last write could contradict; no test reaches that case either. |
| RAM wrapper assertion | The address assertion of `mdp_ram_1p` fires at the first clock edge from random initial state, so the testbenches turn assertions on after the first reset. |
| Reference model | A frame is reported as using an unwritten table entry when any CLUT index of a layer's source rectangle, or any scaler phase of its window, was never written, even where a key, a zero alpha or a fill hides the pixel, so tests write whole tables. A layer with an undefined format code is given no plane, so it passes rules 6 and 7 as well as the plane rules. |
