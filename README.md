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
| Monitor: CRC-32 over a region per frame or field, expected-value check, frozen-frame detection | built, top-level tests |
| Write-back: blender or layer source, scaler with two coefficient copies, RGB to YUV, 4:2:2 and 4:2:0 downsampling, seven formats, 8 KB write FIFO, AXI write master with idle-cycle limiter | built, unit and top-level tests (see Known issues) |
| `make synth` on ASAP7 with the RAM macro tiling | set up, run on the design before the video layers, write-back and monitor were added, and on `mdp_scale` alone |
| `make pnr`, `make coverage`, `make formal` | not set up |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with the file list `rtl/mdp_top.f` and Verilator waivers `rtl/mdp_lint.vlt` |
| `dv/` | testbenches: `dv/unit/` per unit, `dv/tb/model/` the transaction-level reference model, `dv/tb/harness/` and `dv/tests/top/` the top-level harness and tests, `dv/murphi/` the read ownership models, `dv/mutants/` the mutant table and scripts |
| `doc/` | the interface specification, the design guide, the implementation guide, the design review table, the test plan, the read ownership model |
| `sw/include/` | the register header |
| `syn/` | synthesis set-up: flow configuration, constraints, RAM macro tiling, timing script and report reader |

## Running

| Command | What it does |
|---|---|
| `make test` | the whole suite of `dv/tests.txt` (lint, elaboration, unit tests, top-level tests, mutants), in parallel, ending with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the design and checks for latches, loops and undriven or multiply driven nets |
| `make model` | the Murphi models of the read ownership protocol (outside CI; needs the Debian package rumur) |
| `make mutants` | every row of the mutant table against its test |
| `make harness` | builds the top-level testbench on every core (`make test` does this first) |
| `make synth`, `make synth TOP=mdp_scale` | synthesis and slow-corner timing on ASAP7 of the whole design or of one unit (outside CI; needs OpenROAD-flow-scripts, see the implementation guide) |
| `make test TESTS=vp_` | only the tests whose name contains `vp_` |

`bash .ci/run` installs what is missing (Debian packages ffmpeg and rumur), checks the tools and runs
`make ci`. The tools are Verilator 5.052, slang, Yosys with read_slang, Python 3 with NumPy and g++.

## Measured results

| Result | Figure | Measured by |
|---|---|---|
| Use case 1 on the built path (port 0 at 3840 wide with a full-width ARGB8888 layer, port 1 at 1920 wide, 9 GB/s cap, 300 to 1,500 ns latency, 4 us stall every 8 lines) | 0 underflow pixels, 10 frames of port 0 and 5 of port 1 bit-exact to the model | `make test TESTS=top_uc1` |
| Pixel buffer rate at full AXI rate with interleaved IDs | 31.7 bytes per clock in and out (target 32) | `make test TESTS=memory_dr11_rate` |
| Configuration checker verdict latency | ready 256 cycles after the last write | `make test TESTS=top_regs_check_latency` |
| Read ownership models | 122,441 and 1,439,850 states, no violation | `make model` |
| Mutants drawn so far (20 of 30: unpacker, blender, post, video port, register file, fetch, buffer) | 18 killed, 2 proved equivalent, none waived | `make mutants` |
| Test suite | 223 entries, none listed as a known failure | `make test` |

The 450 MHz and 297 MHz clock targets have not been measured: no synthesis has been run on the design
yet.

## Known issues

Each line is a feature, target or check that is missing or weak, with its reason. A test that fails is
kept in the suite and listed in `dv/known_issues.txt`, so it runs in CI without failing it; none is listed
now.

| Item | Reason |
|---|---|
| Video layers, write-back, monitor | Not built. Enabling a video layer on an output stalls that output's blender, which then shows the underflow color. |
| Mutants | 10 of the 30 are not drawn yet: their units (`mdp_csc`, `mdp_scale`, `mdp_wb`, `mdp_mon`) are not built. |
| `make synth`, `make pnr`, `make coverage`, `make formal` | Not set up. No timing figure exists for the 450 MHz core and 297 MHz port clocks. |
| RAM macros | The RAM wrappers are behavioural; the mapping to the ASAP7 fakeram macros is not written. Several RAM shapes (1920x60, 1024x12, 256x24, 256x96) need a composition of the available macro sizes. |
| Pixel buffer staging margin | A version with `RREADY`'s margin cut from three beats to one passes the unit tests, because random traffic never fills the staging queue. The margin rests on a timing argument and an overflow assertion. |
| Port line count with the frame-start event | Ignoring the count carried with the commit-line event passes every test, since in RTL simulation the gray-coded count always lands before the event. It is kept for real synchronizers. |
| Top-level harness | A GO pending at a port's very first commit line is decided after the fact, and APB writes between that event and the first visible sync would be applied in the wrong order; no test does this. The checks that a port's first frame is neither early nor late were read but not shown to fire on an injected fault. |
| RAM wrapper assertion | The address assertion of `mdp_ram_1p` fires at the first clock edge from random initial state, so the top-level harness turns assertions on after two reset edges. |
| Reference model | Write-back of interlaced sources is not modelled, and write-back's two coefficient copies are modelled as one. For write-back's source rule the model judges the output on its active bank, where the specification uses the shadow bank while that output's GO is pending. For an undefined format code the model also applies rules 5, 10 and 11 to plane 0, where the specification applies rule 2 only. Frames built from table entries never written are predicted as if the entries were zero. |
