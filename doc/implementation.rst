===============================
Murree-DPU implementation guide
===============================

The design is implemented on the ASAP7 platform of OpenROAD-flow-scripts. Synthesis uses Yosys with the
slang front end and keeps the hierarchy of the larger units, so that timing and cell counts can be read per
unit. Arrays of more than 4,096 bits are built from the platform's RAM macros by the two RAM wrappers, and
the netlist is timed by OpenSTA at the slow corner (WC, 0.63 V, 100 C) with the core clock at 2,222 ps and
each port clock at 3,367 ps.

Running synthesis
=================

You run synthesis from the repository root::

   make synth                  # whole design, mdp_top
   make synth TOP=mdp_scale    # one unit
   ABC_AREA=1 make synth       # quicker mapping for area

The flow needs ``FLOW_HOME`` to point to OpenROAD-flow-scripts, with ``yosys``, ``openroad`` and ``sta`` on
the path. Every file of ``rtl/mdp_top.f`` is read, so a unit that is not yet instanced in ``mdp_top`` can
be built on its own as long as its file is in the list. Each run goes to ``build/synth/<top>`` (or
``<top>_area``) and takes at most four cores (``NUM_CORES`` overrides this).

The run has three steps, which report their progress as they go:

#. The flow's synthesis step (``syn/config.mk``), logged in ``flow.log``. ``flow.time`` holds its run time
   and peak memory.
#. Slow-corner timing by ``syn/timing.tcl``, logged in ``timing.log``. It writes ``cells.rpt`` (every
   leaf cell and its master), ``endpoints.rpt`` (the worst setup slack of every endpoint, by clock),
   ``paths.rpt`` (the ten worst paths of each clock) and ``summary.rpt`` (WNS, TNS, slew and
   capacitance violators).
#. ``syn/report.py``, which prints cells, macros and the worst slack of each clock per unit. With
   ``--depth 2`` it also lists the units inside each unit. It stops with an error when a report or a
   section of one is missing or a line cannot be read.

Timing constraints
==================

One constraint file, ``syn/mdp_top.sdc``, is written for synthesis, unit builds and the later layout.

.. list-table::
   :header-rows: 1

   * - Clock
     - Port
     - Period
     - Ports timed against it
   * - ``core_clk``
     - ``i_clk``
     - 2,222 ps (450 MHz)
     - APB, AXI, ``i_rst_n``, ``o_urgent``, ``o_irq``
   * - ``vp_clk0``, ``vp_clk1``
     - ``i_vp_clk[k]``
     - 3,367 ps (297 MHz)
     - ``i_vp_rst_n[k]``, the sync pins of port k and its slice of ``o_vp_data``

Every input and output has a maximum delay of 30 % of its clock's period and a minimum delay of zero.
Inputs are driven by a ``BUFx2_ASAP7_75t_R`` and outputs carry 2 fF. In a unit build, every pin that at the
top is in a port's clock domain is timed against ``vp_clk0``, and every other pin against ``core_clk``. The
port-domain pins are named in the constraint file by their base names, in two lists: the chip pins (the
port's reset, and the sync pins and pixel bus of ``mdp_vp``) and the taps between ``mdp_vp`` and
``mdp_mon`` (``mdp_vp``'s settings, frame pulse, active flag, line and pair outputs, and ``mdp_mon``'s
inputs of these and of the field and pixels). Only ``mdp_vp`` and ``mdp_mon`` have a port clock. No clock
has uncertainty added at any step, so every slack in this guide and in the README allows nothing for
jitter. Synthesis slacks are against ideal clocks and layout slacks against the propagated clock tree.

Before placement, the reset inputs are not timed. Each one reaches every register of its domain through a
net that has no buffers until the layout's repair step, so its delay only means something after
placement. A layout run sets ``MDP_TIME_RESETS=1`` to time them with the rest.

Clock domain crossings are excepted only at the synchronizer and FIFO wrappers. Each exception applies
to paths that start in another clock's domain, so a crossing that bypasses the wrappers still fails.

.. list-table::
   :header-rows: 1

   * - Endpoint
     - Exception
     - Reason
   * - First stage of ``mdp_sync`` in ``mdp_reset_sync``, ``mdp_pulse_sync`` and the running flag
     - false path
     - samples an asynchronous level and settles in the second stage
   * - First stage of the Gray-code pointers of ``mdp_afifo`` and the port's line count
     - maximum delay of 2,222 ps
     - the bits must arrive within one period of each other
   * - Paths from the storage of ``mdp_afifo`` to the read clock
     - maximum delay of 2,222 ps
     - a word has at least two read cycles to settle before its pointer arrives, so the path is bounded
       rather than cut, and every layout times it
   * - Paths from the held word of ``mdp_word_sync`` (``src_word_r`` of ``u_cfg_sync``, ``u_evt_sync``,
       ``u_uf_sync`` and ``u_result_sync``) to the other clock
     - maximum delay of 2,222 ps
     - the word is stable while the crossing is busy and is captured only after the request has passed
       the synchronizer, so it has at least two cycles of the capturing clock to settle

No input of ``mdp_fetch`` reaches one of its outputs without a register, so a unit layout of the fetch
times no path through it from pin to pin. The entry ``fetch_io_paths`` of the test list checks this on the
elaborated unit. Two gates are the exceptions. ``o_rready`` follows the buffer's registered staging ready,
because a register there would let one more beat arrive after the staging queue fills than the buffer's
margin allows. ``o_arvalid`` and ``o_rready`` are also gated by ``i_rst_n``, because the interface
specification requires them low in every cycle of a core reset, its first included.

The buffer's free space and request of a plane count the reservation that leaves the fetch's issue
register in the same cycle. The path from that register through the ring's adder and comparators and back
to the fetch's pick is therefore a register-to-register path through both units, and a unit build of
``mdp_pbuf`` times it from the pins ``i_issue_valid``, ``i_issue_plane`` and ``i_issue_beats`` to
``o_plane_free`` and ``o_plane_request``.

RAM macros
==========

``rtl/mdp_ram_1p.sv`` and ``rtl/mdp_ram_1r1w.sv`` keep their array models for simulation and lint. When
``MDP_ASAP7`` is defined, which only the synthesis flow and the ASAP7 lint, elaboration and wrapper tests
do, an array of more than 4,096 bits is built from macros instead. The package ``syn/mdp_ram_macro_pkg.sv``
lists the macro shapes and picks, for each array, the macro that gives the smallest total footprint
(macro area with a 2 um halo, plus a fixed charge per macro). The array is then tiled by depth and width.
The upper address bits enable one row of macros, and in the cycle after an access that row drives the
read data. Arrays of 4,096 bits or fewer stay in flops.

A single-port array uses the ``fakeram`` macros, which are single-port with no write mask, and a
one-read-one-write array uses the ``fakeregfile`` macros with the write mask tied high. A macro's read
data is undefined after every clock on which the macro is not enabled for a read, and the platform's
models drive it unknown. The wrapper therefore registers its read data in every cycle and gives that held
word whenever no row was accessed in the previous cycle, so that it matches the array model cycle for
cycle. This costs one flop and one 2:1 multiplexer per bit of the array's width, plus one flop, and adds
the multiplexer to the read path. A write to a single-port macro returns the old word, as the array model
does. The table gives every array of the design that is built from macros, 263 macros in all. Their held
words add 17,180 flops.

.. list-table::
   :header-rows: 1

   * - Array (words x bits)
     - Where
     - Arrays
     - Macro
     - Tiling (rows x columns)
     - Macros
   * - 256 x 256
     - pixel buffer (``mdp_pbuf_ram``)
     - 12
     - ``fakeram7_256x256``
     - 1 x 1
     - 12
   * - 1920 x 60
     - port line buffers (``mdp_vp_writer``), two per port
     - 4
     - ``fakeram7_2048x39``
     - 1 x 2
     - 8
   * - 1024 x 12
     - gamma tables (``mdp_post_gamma``), one per channel and pixel of each output, and their staging
       (``mdp_regs_table``), one per channel
     - 12 + 6
     - ``fakeram_512x8``
     - 2 x 2
     - 72
   * - 640 x 10
     - scaler coefficient staging (``mdp_regs_scoef``), one per scaler
     - 3
     - ``fakeram_512x8``
     - 2 x 2
     - 12
   * - 256 x 24
     - CLUTs of the graphics layers (``mdp_unpack``), one per pixel, and their staging (``mdp_regs_table``)
     - 4 + 2
     - ``fakeram7_256x32``
     - 1 x 1
     - 6
   * - 256 x 96
     - chroma line store of the video layers (``mdp_csc_upsample``), two lines of two banks each
     - 8
     - ``fakeram_256x128``
     - 1 x 1
     - 8
   * - 480 x 384
     - scaler line store (``mdp_scale_vert``), four per scaler
     - 12
     - ``fakeram_256x128``
     - 2 x 3
     - 72
   * - 240 x 640
     - scaler row buffer (``mdp_scale_horiz``), two banks of two halves per scaler
     - 12
     - ``fakeram_256x128``
     - 1 x 5
     - 60
   * - 1920 x 26
     - write-back chroma sums of an even row (``mdp_wb_down``)
     - 1
     - ``fakeram7_2048x39``
     - 1 x 1
     - 1
   * - 256 x 289, one read and one write
     - write-back FIFO words (``mdp_wb_fifo``)
     - 1
     - ``fakeregfile_128x64``
     - 2 x 5
     - 10
   * - 256 x 29, one read and one write
     - write-back FIFO bursts (``mdp_wb_fifo``)
     - 1
     - ``fakeregfile_128x64``
     - 2 x 1
     - 2
   * - Total
     -
     -
     -
     -
     - 263

The tests ``lib_ram_asap7_*`` build the wrappers with ``MDP_ASAP7`` and behavioural models of the macros
written by ``syn/macro_models.py``, and check them against a reference array for every shape of the
design (256 x 256, 1920 x 60, 1024 x 12, 640 x 10, 256 x 24, 256 x 96, 480 x 384, 240 x 640, 1920 x 26,
256 x 289 and 256 x 29) and for 480 x 448, 480 x 512, 240 x 512, 300 x 100 and 96 x 50 (one row in both
wrappers). Each test builds both wrappers at its shape. The models give read data as the platform's own
do, except that under Verilator, which turns an explicit x into a constant, a macro that is not enabled
drives a new random word on every clock. The access rate steps every 500 cycles through 70, 95, 25 and
5 %, so that the read data must hold over long runs of deselected cycles, and the test requires at least
20,000 checks of a held word. ``make lint`` and ``make elab`` check every top both ways.

Results
=======

The table gives the figures of ``ABC_AREA=1 make synth`` on the whole design, with every unit instanced.
The run used the RTL with the port writer's fix for long stalls but before the scaler's vertical result was
widened from 16 to 20 bits (8 row-buffer macros of 256 x 256 bits per scaler, 227 macros in all) and before
the RAM wrappers held their read word, and took 50 minutes of synthesis with a peak of 10.4 GB and 4
minutes of timing. The netlist is timed at the slow corner (WC) before placement, with ideal clocks and no
wire load, so layout will use up part of this slack on wires and clock skew. Slack is the worst setup slack
of the unit's endpoints, in ps, and a dash means the unit has no endpoint on that clock. The ``(ports)``
row holds the outputs of ``mdp_top``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - ``core_clk``
     - ``vp_clk0``
     - ``vp_clk1``
   * - ``u_regs``
     - 92,870
     - 38
     - 699
     - \-
     - \-
   * - ``u_fetch``
     - 46,462
     - 0
     - 389
     - \-
     - \-
   * - ``u_pbuf``
     - 40,249
     - 12
     - 348
     - \-
     - \-
   * - ``g_gfx[0].u_layer``
     - 22,370
     - 2
     - 1,146
     - \-
     - \-
   * - ``g_gfx[1].u_layer``
     - 22,378
     - 2
     - 1,136
     - \-
     - \-
   * - ``g_video[2].u_layer``
     - 547,852
     - 36
     - 823
     - \-
     - \-
   * - ``g_video[3].u_layer``
     - 548,052
     - 36
     - 799
     - \-
     - \-
   * - ``g_out[0].u_blend``
     - 127,409
     - 0
     - 1,223
     - \-
     - \-
   * - ``g_out[1].u_blend``
     - 127,360
     - 0
     - 1,223
     - \-
     - \-
   * - ``g_out[0].u_post``
     - 62,123
     - 24
     - 1,170
     - \-
     - \-
   * - ``g_out[1].u_post``
     - 62,054
     - 24
     - 1,170
     - \-
     - \-
   * - ``g_out[0].u_vp``
     - 38,023
     - 4
     - 1,469
     - 2,068
     - \-
   * - ``g_out[1].u_vp``
     - 38,104
     - 4
     - 1,535
     - \-
     - 2,068
   * - ``g_mon[0].u_mon``
     - 5,271
     - 0
     - 1,815
     - 2,824
     - \-
   * - ``g_mon[1].u_mon``
     - 4,640
     - 0
     - 1,815
     - \-
     - 2,812
   * - ``u_starve``
     - 930
     - 0
     - 1,487
     - \-
     - \-
   * - ``u_wb``
     - 552,509
     - 45
     - 1,099
     - \-
     - \-
   * - top-level glue
     - 3,477
     - 0
     - \-
     - \-
     - \-
   * - ``(ports)``
     - \-
     - \-
     - 641
     - 2,252
     - 2,252
   * - Total
     - 2,342,133
     - 227
     - 348
     - 2,068
     - 2,068

Every endpoint meets setup on all three clocks. An earlier run, on the RTL before the reset bridge's
counted acknowledgement, write-back's response count and the port writer's fix, gave 2,336,955 cells with
the same worst slacks within 3 ps. The first timing of the whole design failed by 150 ps on the core clock,
from the monitor's result holding register (``hold_r``, port clock) into its core-side copy. The result now
crosses in an ``mdp_word_sync`` like the port's settings, events and underflow counts, and the constraints
bound the wrapper's held word by the core period. The worst core path lies in ``u_pbuf``, and the worst
port-clock paths are the Gray-code pointers of the port FIFO, which are bounded by 2,222 ps. The three
unconstrained endpoints that ``check_setup`` reports are ``o_bready`` and the input-enable flags of the
port writers, whose only inputs are the core reset. The netlist still has slew and capacitance violations
on nets of high fanout in ``mdp_regs`` and the scalers, which are left to the layout's repair step. Hold
and the fast corner were not checked.

The three scalers and their filter lanes make up most of the area. Because read_slang gives every instance
its own module, ABC maps each of the 120 filter lanes and each macro tile separately. An earlier run of the
same flow on the design before the scaler's row buffer was split into halves gave 2,325,939 cells with the
same slacks. The speed mapping of ``make synth`` was started on that design but mapped only 16 of about 490
modules in 50 minutes and was stopped. With 16-bit vertical results,
``ABC_AREA=1 make synth TOP=mdp_scale`` gave 398,315 cells and 32 macros (44 now) with a worst slack of
753 ps, and ``mdp_scale_horiz`` alone 153,775 cells and 8 macros (20 now) with 821 ps.

Gate-level simulation
=====================

The synthesized netlist of ``mdp_vp`` runs the unit tests of the video port, which shows that the synthesis
front end keeps the behaviour of the RTL, including the crossings between the core and port clocks. You
run it from the repository root::

   make gls                    # mdp_vp, the only unit with a gate-level testbench

``dv/gls/run.sh`` synthesizes ``mdp_vp`` with ``syn/synth.sh`` when a source is newer than the netlist
(``build/synth/mdp_vp``), so that the target needs no earlier step. It then takes two steps:

#. The Verilator testbench of ``dv/unit/vp`` is built around the netlist, the unmodified ASAP7 RVT cell
   models of the platform (``verilog/stdcell``, whose UDP flops Verilator 5.052 handles) and the
   behavioural macro models of ``syn/macro_models.py``. Every ``vp_`` test of ``dv/tests.txt`` then runs
   on it, two at a time, each logged in ``build/gls/mdp_vp/<test>.log``.
#. Icarus runs ``dv/gls/tb_vp_reset.sv`` on the same netlist and cell models, in which every flop starts
   unknown. Both resets are held for 40 port cycles with every input known, and after their release every
   control output (``o_ready``, the events, ``o_port_running``, ``o_underflow_valid``, the sync pins,
   ``o_de``, ``o_field``, ``o_frame_pulse``, ``o_active`` and ``o_port_cfg.enable``) must be known in each
   of 200 core cycles. The data outputs are checked once at the end and reported, but do not fail the
   run. The check first makes sure that the outputs start unknown, so that it can fail at all.

On ``mdp_vp`` with the held-word crossing and the port writer's fix for long stalls, before the RAM
wrappers held their read word and the port writer dropped a disabled output's frame, the speed-mapped
netlist had 35,413 cells and 4 macros, and its 6,823 flops were all ``DFFHQx4_ASAP7_75t_R``.
In the run recorded here (``make gls`` with ``GLS_JOBS=3``, on three cores of a machine that also ran a
layout, a synthesis of the whole design and the CI suite), the 32 tests took 90 minutes, an hour of it in
``vp_stall_tall``. Every one of the 32 unit tests of the port passed on the netlist, with both clocks
running from the testbench at the ratios of each test (port clock faster, equal and slower than the core
clock, the slow-port reset tests and the three long stalls). The reset check passed too. It was run with
the same commands as ``make gls`` while the last test was still running. The control outputs start
unknown and are all known in every cycle after reset, and so are the data outputs at the end of the
check. When both resets are left inactive instead, the same check reports every control output as
unknown. An earlier netlist, before the fix (35,141 cells, 6,812 flops), passed the 29 unit tests of that
time and the reset check.

``GLS_NETLIST=layout make gls`` takes the netlist that the synthesis step of ``make pnr TOP=mdp_vp`` wrote
(``build/pnr/mdp_vp``) instead of building its own, and stops if a source is newer than it, so that the
gate-level run and the layout check one netlist. On the netlist of the layout of ``mdp_vp`` in the
section Layout, run with ``GLS_JOBS=2`` on a machine that also ran other layouts and the test suite,
every one of the 35 unit tests of the port passed, in 194 minutes. The reset check did not build: Icarus
13 rejects the loop over the two planes in the package function that gives the sizes of the pixel formats
(``rtl/mdp_pkg.sv``, line 220), which was written after the last reset check that passed, so ``make gls``
ends with an error. On the netlist of the earlier layout (35,554 cells with the 4 macros, 6,823 flops),
before that function, the reset check passed with every control output known in every cycle after reset
and every data output known at the end.

No top-level test has been run on a synthesized netlist, and the whole design has not been started from
an unknown state in Icarus, because of the size of its netlist (about 2.3 million cells). Only ``mdp_vp``
is checked at gate level. The whole-design check has not been started while the latest layouts ran,
because it needs the whole design synthesized first (50 minutes and 10.4 GB) and a layout ran on the
machine throughout.

Layout
======

The whole design, at about 2.3 million cells, is far past what the flow can place and route on this
platform in one run (detailed routing of 57,000 cells takes about 17 GB). ``make pnr`` therefore lays out
the layout plan ``syn/pnr_plan.txt``, from the same ``syn/config.mk`` and ``syn/mdp_top.sdc`` as synthesis.
The plan takes every block of ``mdp_top`` whole where the flow can (the blocks under 40,000 cells, and
``mdp_fetch``), and the others by their units: each module that such a block instances is laid out on its
own, once for all its instances with the same parameters. Two units are laid out at reduced sizes that
only the layout configuration sets: half of the pixel buffer (``WORDS`` 1,536, six of its twelve macros)
and one of the two pixel lanes of each color matrix (``LANES`` 1). The logic that a block holds outside
its units, its own statements, is in no layout, and neither is the glue of ``mdp_top``. The plan names
that logic in lines that begin with ``!``, and ``make pnr`` fails while any such line is left (see the
section Coverage).

You run the plan, or one unit, from the repository root::

   make pnr                                      # every layout of the plan, then the summary
   make pnr TOP=mdp_layer                        # one unit
   MDP_VARIANT=vert make pnr TOP=mdp_scale_fir   # one variant of a unit

``make pnr`` runs ``syn/pnr.sh`` on each layout of the plan in turn, on every core (``NUM_CORES``
overrides this), and carries on past a layout that fails. It ends with
``python3 syn/pnr_report.py --plan syn/pnr_plan.txt``, which prints the figures of every layout of the
plan and fails when a layout missed sign-off or has no report, or when the plan names logic that no
layout holds. The layouts of the plan that have finished took about 29 hours of run time together, on a
shared machine with one to three threads each, and the largest ones that have not finished will add
several hours each, so expect a plain ``make pnr`` to run for more than a day.

``syn/pnr.sh`` runs the stock flow of OpenROAD-flow-scripts in ``build/pnr/<top>`` (``<top>_<variant>``
for a variant) through synthesis with the speed mapping, floorplan, placement, clock tree, routing and
finish, on three cores when you lay out one unit. Each step is logged in ``<step>.log`` with its run time
and peak memory in ``<step>.time``. The run stops with an error at the first failed step, and
``syn/pnr.sh`` shares its set-up with ``syn/synth.sh`` through ``syn/flow_setup.sh``. A unit may set only
its die size, utilization, pin placement, macro placement or hold repair margin, each in its own block
at the end of ``syn/config.mk`` with its reason. Parameters in that block select the variant that
``mdp_top`` instances (``mdp_layer`` is built as graphics layer G0, and ``MDP_VARIANT=video`` gives the
unpacker of a video layer).

Two settings of the constraint file apply only to layout, and ``syn/pnr.sh`` sets both:

* ``MDP_TIME_RESETS=1`` times the reset inputs, which the repair steps buffer.
* ``MDP_LAYOUT=1`` refers the delays of the core-side pins to the clock pin of one of the unit's own core
  registers, and those of the taps between ``mdp_vp`` and ``mdp_mon`` to the clock pin of one of the
  unit's own port registers. Relative to the clock edge at the port, the registers outside the unit would
  have no clock tree, and every input would miss hold by the full insertion delay (about 200 ps at BC),
  although at the top both ends hang on the same clock tree. The chip pins of a port keep the reference
  of the clock port, since the chip's pads are outside every tree.

Setup and hold are both checked at the slow corner (WC) and at the fast corner (BC), and the flow's repair
steps work on both corners. After the finish step, ``syn/pnr_timing.tcl`` reads the final database and its
extracted parasitics and writes ``pnr_timing.rpt``: cells and macros, core and cell area, the signal nets
of two or more pins that have no routed wire, the worst slack, the total negative slack and the failing
endpoints of each clock for setup and hold at each corner, and the slew, capacitance and fanout
violations. ``syn/pnr_report.py`` then prints, per unit, these figures with the remaining detailed-route
DRC violations of the flow's metrics and the run time, and a sign-off line that reads ``met`` only when
no endpoint fails setup or hold at either corner and there is no unrouted net and no DRC, slew,
capacitance or fanout violation. It exits with an error on a missed sign-off, and when a report or a
section of one is missing or a line cannot be read. You can run it on its own::

   python3 syn/pnr_report.py                                # every unit in build/pnr
   python3 syn/pnr_report.py build/pnr/mdp_layer
   python3 syn/pnr_report.py --plan syn/pnr_plan.txt        # the layouts of the plan

Coverage
--------

The table gives, for every block of ``mdp_top``, the layouts of the plan that hold its logic and the logic
that no layout holds. Cell counts are from ``ABC_AREA=1 make synth TOP=<block>`` (the video layer with
``MDP_VARIANT=video``), the count in parentheses being the logic of the block outside its units. A unit
laid out once stands for each of its instances with the same parameters: the 32 vertical and 8
horizontal filter lanes of a scaler, the four sources and stages of a blender, both post units, both
video ports and both monitors, both graphics layers, and the units of the video layers that write-back
instances again (its scaler's lanes and its color converter's matrix).

.. list-table::
   :header-rows: 1
   :widths: 18 12 40 30

   * - Block
     - Cells
     - Layouts
     - In no layout
   * - ``mdp_regs``
     - 115,305
     - ``mdp_regs_apb``, ``mdp_regs_status``, ``mdp_regs_commit``, ``mdp_regs_bank``, ``mdp_regs_check``,
       ``mdp_regs_table`` (gamma and CLUT staging tables), ``mdp_regs_scoef``
     - its own logic (4,322): the read decoder, write strobes and GO and start pulses
   * - ``mdp_fetch``
     - 46,462
     - whole
     - \-
   * - ``mdp_pbuf``
     - 40,249
     - half of it (``WORDS`` 1,536)
     - \-
   * - ``mdp_layer``, graphics (G0, G1)
     - 22,378
     - whole (G0)
     - \-
   * - ``mdp_layer``, video (V0, V1)
     - 623,773
     - ``mdp_unpack`` (video), ``mdp_layer_gearbox``, ``mdp_scale_fir`` (a vertical and a horizontal
       lane), ``mdp_post_matrix`` (one lane, ``MDP_VARIANT=csc``); its FIFOs and output stage as in G0
     - the layer's own logic (5,862), the scaler's (42,842) and that of its sides outside their lanes
       (about 81,000 horizontal and 21,000 vertical, with their RAM macros), the color converter's (8,788)
   * - ``mdp_blend``
     - 128,762
     - ``mdp_blend_source``, ``mdp_blend_stage``, ``mdp_blend_walk``
     - its own logic (10,468), its output FIFO (8,400) and skid buffers
   * - ``mdp_post``
     - 64,618
     - ``mdp_post_matrix`` (one lane, ``MDP_VARIANT=post``), ``mdp_post_gamma``
     - its own logic (6,183: dither and control) and its output FIFO (768)
   * - ``mdp_vp``
     - 38,104
     - whole
     - \-
   * - ``mdp_mon``
     - 5,271
     - whole
     - \-
   * - ``mdp_mon_starve``
     - 930
     - whole
     - \-
   * - ``mdp_wb``
     - 627,424
     - ``mdp_wb_ctrl``, ``mdp_wb_source``, ``mdp_wb_crop``, ``mdp_wb_widen``, ``mdp_wb_down``,
       ``mdp_wb_pack``, ``mdp_wb_fifo``, ``mdp_wb_axi``; the lanes and matrix as in the video layers
     - its own logic (2,229), the own logic of its scaler with two coefficient copies (79,350) and of
       its sides, and that of its color converter (8,838)
   * - top-level glue
     - 3,477
     - \-
     - all of it

About 580,000 of the design's 2.3 million cells are in no layout, most of them in the three scalers outside
their filter lanes. The own logic of a block is not a module, so the flow cannot take it without the block's
units, and each block with its units is past what the flow handles in one run. Their best figures are the
slacks of the synthesis of the whole design (see the section Results that comes before this one).

Unit settings
-------------

A few units need settings of their own, each set in a block at the end of ``syn/config.mk`` with its reason.
Every other unit keeps the configuration's 40 % core utilization, 2 um macro halo, the flow's pin placement
(two tracks apart on M4 and M5) and 40 ps hold margin.
The repair steps of the clock tree and of global routing aim at that margin because the wires of detailed
routing take part of it afterwards and the flow repairs no hold after detailed routing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setting
     - Reason
   * - ``mdp_layer``
     - ``LAYER_INDEX`` 0, ``IS_VIDEO`` 0
     - graphics layer G0, the variant that ``mdp_top`` instances first
   * - ``mdp_pbuf``
     - ``WORDS`` 1,536, 50 % utilization, 4 um macro halo
     - detailed routing of the whole buffer grew past the machine's memory, so half of it (six macros) is
       laid out as the sample; the shipped build keeps 3,072 words. The macros are most of its area, and
       at 30 % utilization on a die of 279 um detailed routing of the half ran out of memory at 16.8 GB
   * - ``mdp_unpack`` (``MDP_VARIANT=video``)
     - ``OUT_PPC`` 8
     - the unpacker of a video layer, with its chroma upsampler
   * - ``mdp_regs_bank``, ``mdp_regs_check``, ``mdp_regs_commit``, ``mdp_wb_ctrl``
     - pins two tracks apart on M4 to M7, dies of 210 x 210 um (banks, checker), 145 x 145 um (commit
       sequencer) and 105 x 105 um (frame control)
     - 14,730, 14,219, 9,807 and 7,142 pins, more than the edge of a die sized for their cells places on M4
       and M5 at the flow's spacing (PPL-0024). A die sized for M4 and M5 alone would be 370 um wide for
       the banks, and detailed routing of write-back's frame control on such a die (180 um) took over 10
       GB, so the pins go on four layers and each die is sized for its pins there. The spacing stays at two
       tracks: one track, on smaller dies, left the clock pin of the commit sequencer and of the frame
       control beside another pin on M4 with two spacing violations that detailed routing could not remove
   * - ``mdp_wb_source``
     - ``DEPTH`` 24
     - the depth with which ``mdp_wb`` instances it
   * - ``mdp_wb_fifo``
     - ``syn/macro_rows.tcl`` places its twelve ``fakeregfile_128x64`` macros in two rows, die of 82 x 106 um
     - with the macros spread along the die's edges their clock reached them up to 53 ps after the register
       that the port delays refer to, and hold into their write pins missed by up to 70 ps
   * - ``mdp_wb_fifo``, ``mdp_wb_crop``, ``mdp_layer_gearbox``
     - hold margin 10 ps
     - they register wide input buses with no logic between pin and register or macro, and hold repair
       reached its limit of buffers (20 % of the unit's instances, RSZ-0060) at +13.1, +14.9 and +18.8 ps,
       after hold was met. Hold is still signed off at zero slack at both corners
   * - ``mdp_mon_starve``
     - die of 124 x 124 um
     - 4,816 pins, more than the edge of a die sized by utilization can place
   * - ``mdp_scale_fir``
     - ``MDP_VARIANT=vert``: ``TAPS`` 4, ``SAMPLE_W`` 12, ``SAMPLE_SIGNED`` 0, ``SHIFT`` 4, ``OUT_W`` 20,
       ``CLAMP`` 0; ``MDP_VARIANT=horiz``: ``TAPS`` 6, ``SAMPLE_W`` 20, ``SAMPLE_SIGNED`` 1, ``SHIFT`` 12,
       ``OUT_W`` 12, ``CLAMP`` 1
     - one filter lane of each side of the scaler, with the parameters that each side instances
   * - ``mdp_post_matrix``
     - ``LANES`` 1; ``MDP_VARIANT=post``: ``IN_FRAC_W`` 0, ``MDP_VARIANT=csc``: ``IN_FRAC_W`` 3
     - one of the two pixel lanes of each user's matrix; the shipped build keeps two lanes
   * - ``mdp_wb_axi``
     - die of 40 x 40 um, hold margin 0
     - 710 pins; its W data and strobes pass from input to output pins without a register, and a 40 ps
       margin on each of those bits needs more hold buffers than the clock-tree repair may insert
       (RSZ-0060). Hold is still checked at both corners, and at the top these paths start at the
       FIFO's registers.
   * - ``mdp_wb_down``
     - die of 60 x 185 um
     - its ``fakeram7_2048x39`` macro (20.3 x 166.6 um) is taller than the square core from utilization
       (IFP-0002)
   * - ``mdp_post_gamma``, ``mdp_regs_table`` (gamma), ``mdp_regs_scoef``
     - ``syn/macro_straps.tcl`` places the macros, on dies of 140 x 110, 140 x 60 and 60 x 60 um
     - a ``fakeram_512x8`` macro is 4.18 um wide, narrower than the 5.4 um pitch of the M5 power straps,
       and the macro placer left some macros between two straps with no via to their power pins
       (PDN-0233), so each macro is placed under a strap
   * - ``mdp_regs_table`` (CLUT)
     - ``ENTRIES`` 256, ``WIDTH`` 24, die of 50 x 60 um
     - its ``fakeram7_256x32`` macro does not fit the square core from utilization (IFP-0002)

Results
-------

The table gives the units laid out on the present RTL and constraints. Each routed and finished with 0 DRC,
slew, capacitance and fanout violations and no failing endpoint for setup or hold at either corner, so
``syn/pnr_report.py`` reports its sign-off as met. Cells are counted on the finished layout, without tap
and filler cells. A unit with both clocks has a slack for each. The runs shared a machine of 8 cores with
other layouts and the test suite (a load of 10 to 20), so their run times are longer than on a quiet
machine. Where a run time gives minutes held, the detailed routing of that unit was stopped for them,
to leave the machine's memory to a larger layout.
The rows from ``mdp_csc_upsample`` on were run with the present scripts, which also count the unrouted
nets (none in any of them). The rows above them are of earlier runs on the same RTL and constraints,
before the timing script counted unrouted nets; each of those finished detailed routing with no DRC
violation, and they have not been run again.

.. list-table::
   :header-rows: 1

   * - Unit (make target)
     - Cells, macros
     - Core, utilization
     - Setup at WC
     - Hold at WC
     - Setup at BC
     - Hold at BC
     - Run time, peak memory
   * - ``mdp_fetch`` (``make pnr TOP=mdp_fetch``)
     - 57,632, none
     - 134.8 x 134.7 um, 42.5 %
     - +72.1 ps
     - +67.1 ps
     - +719.3 ps
     - +29.4 ps
     - 183 min, 16.9 GB
   * - ``mdp_layer``, graphics layer G0 (``make pnr TOP=mdp_layer``)
     - 24,308, 2
     - 99.5 x 99.4 um, 41.4 %
     - +364.5 ps
     - +69.8 ps
     - +795.5 ps
     - +25.4 ps
     - 202 min (54 of them held), 7.9 GB
   * - ``mdp_vp`` (``make pnr TOP=mdp_vp``)
     - 36,593, 4
     - 215.6 x 215.5 um, 40.7 %
     - +455.6 ps (core), +976.6 ps (port)
     - +59.4 ps (core), +85.2 ps (port)
     - +993.3 ps (core), +1,625.3 ps (port)
     - +2.1 ps (core), +40.7 ps (port)
     - 110 min, 15.2 GB
   * - ``mdp_mon`` (``make pnr TOP=mdp_mon``)
     - 4,939, none
     - 40.7 x 40.5 um, 43.8 %
     - +1,006.7 ps (core), +1,769.3 ps (port)
     - +93.7 ps (core), +77.6 ps (port)
     - +1,305.7 ps (core), +2,093.1 ps (port)
     - +45.3 ps (core), +36.0 ps (port)
     - 70 min, 2.1 GB
   * - ``mdp_mon_starve`` (``make pnr TOP=mdp_mon_starve``)
     - 913, none
     - 119.9 x 119.6 um, 0.9 %
     - +1,184.9 ps
     - +74.7 ps
     - +1,386.0 ps
     - +38.6 ps
     - 94 min, 2.5 GB
   * - ``mdp_blend_stage``, one z-order slot of the blender (``make pnr TOP=mdp_blend_stage``)
     - 9,185, none
     - 52.2 x 52.1 um, 42.5 %
     - +133.9 ps
     - +74.2 ps
     - +891.2 ps
     - +33.9 ps
     - 60 min, 3.4 GB
   * - ``mdp_scale_fir``, one vertical filter lane (``MDP_VARIANT=vert make pnr TOP=mdp_scale_fir``)
     - 3,753, none
     - 33.9 x 33.8 um, 43.1 %
     - +1,073.3 ps
     - +96.4 ps
     - +1,482.3 ps
     - +43.1 ps
     - 22 min, 3.1 GB
   * - ``mdp_scale_fir``, one horizontal filter lane (``MDP_VARIANT=horiz make pnr TOP=mdp_scale_fir``)
     - 9,376, none
     - 53.5 x 53.5 um, 42.7 %
     - +820.0 ps
     - +90.1 ps
     - +1,470.1 ps
     - +43.1 ps
     - 49 min, 3.1 GB
   * - ``mdp_post_matrix``, one lane of post's matrix (``MDP_VARIANT=post make pnr TOP=mdp_post_matrix``)
     - 15,365, none
     - 69.0 x 68.8 um, 40.6 %
     - +53.1 ps
     - +78.2 ps
     - +852.3 ps
     - +36.3 ps
     - 118 min, 4.7 GB
   * - ``mdp_post_matrix``, one lane of the video layers' matrix (``MDP_VARIANT=csc make pnr TOP=mdp_post_matrix``)
     - 18,794, none
     - 75.8 x 75.6 um, 40.9 %
     - +34.0 ps
     - +76.3 ps
     - +843.4 ps
     - +36.0 ps
     - 140 min (84 of them held), 5.5 GB
   * - ``mdp_post_gamma`` (``make pnr TOP=mdp_post_gamma``)
     - 1,888, 24
     - 135.9 x 105.8 um, 31.2 %
     - +983.3 ps
     - +74.2 ps
     - +1,262.9 ps
     - +20.2 ps
     - 28 min, 3.5 GB
   * - ``mdp_wb_down`` (``make pnr TOP=mdp_wb_down``)
     - 2,254, 1
     - 55.9 x 180.6 um, 36.6 %
     - +575.6 ps
     - +47.1 ps
     - +724.6 ps
     - +6.2 ps
     - 27 min, 3.2 GB
   * - ``mdp_wb_pack`` (``make pnr TOP=mdp_wb_pack``)
     - 8,654, none
     - 54.1 x 54.0 um, 42.6 %
     - +302.3 ps
     - +80.0 ps
     - +609.4 ps
     - +35.4 ps
     - 42 min, 5.4 GB
   * - ``mdp_wb_axi`` (``make pnr TOP=mdp_wb_axi``)
     - 543, none
     - 35.9 x 35.6 um, 5.4 %
     - +585.7 ps
     - +6.6 ps
     - +754.7 ps
     - +3.1 ps
     - 10 min, 1.5 GB
   * - ``mdp_regs_apb`` (``make pnr TOP=mdp_regs_apb``)
     - 1,516, none
     - 16.5 x 16.5 um, 54.0 %
     - +403.8 ps
     - +79.5 ps
     - +662.5 ps
     - +38.5 ps
     - 8 min, 1.3 GB
   * - ``mdp_regs_status`` (``make pnr TOP=mdp_regs_status``)
     - 3,956, none
     - 33.5 x 33.5 um, 46.5 %
     - +734.0 ps
     - +74.4 ps
     - +837.2 ps
     - +36.1 ps
     - 15 min, 1.8 GB
   * - ``mdp_regs_table``, gamma staging table (``MDP_VARIANT=gamma make pnr TOP=mdp_regs_table``)
     - 971, 12
     - 135.9 x 55.6 um, 29.4 %
     - +969.6 ps
     - +71.7 ps
     - +1,214.1 ps
     - +24.2 ps
     - 38 min, 2.2 GB
   * - ``mdp_regs_scoef`` (``make pnr TOP=mdp_regs_scoef``)
     - 816, 4
     - 55.9 x 55.6 um, 26.3 %
     - +1,145.5 ps
     - +83.1 ps
     - +1,252.0 ps
     - +35.7 ps
     - 26 min, 1.4 GB

   * - ``mdp_csc_upsample`` (``make pnr TOP=mdp_csc_upsample``)
     - 14,613, 4
     - 135.2 x 135.0 um, 40.4 %
     - +69.2 ps
     - +69.3 ps
     - +491.2 ps
     - +29.4 ps
     - 77 min, 6.9 GB
   * - ``mdp_regs_table``, CLUT staging table (``MDP_VARIANT=clut make pnr TOP=mdp_regs_table``)
     - 699, 1
     - 45.9 x 55.6 um, 16.8 %
     - +1,073.2 ps
     - +73.3 ps
     - +1,247.8 ps
     - +28.4 ps
     - 9 min, 1.1 GB
   * - ``mdp_blend_source``, the source terms of one z-order slot (``make pnr TOP=mdp_blend_source``)
     - 8,763, none
     - 52.4 x 52.1 um, 42.0 %
     - +203.6 ps
     - +77.2 ps
     - +925.0 ps
     - +39.1 ps
     - 27 min, 3.0 GB
   * - ``mdp_blend_walk`` (``make pnr TOP=mdp_blend_walk``)
     - 1,924, none
     - 21.6 x 21.6 um, 50.4 %
     - +895.2 ps
     - +75.8 ps
     - +1,252.1 ps
     - +37.0 ps
     - 18 min, 1.1 GB
   * - ``mdp_layer_gearbox`` (``make pnr TOP=mdp_layer_gearbox``)
     - 2,385, none
     - 26.9 x 26.7 um, 45.1 %
     - +671.6 ps
     - +34.2 ps
     - +791.4 ps
     - +15.6 ps
     - 24 min, 1.2 GB
   * - ``mdp_wb_source`` (``make pnr TOP=mdp_wb_source``)
     - 14,357, none
     - 70.8 x 70.7 um, 40.9 %
     - +476.7 ps
     - +84.6 ps
     - +682.0 ps
     - +36.5 ps
     - 100 min, 4.7 GB
   * - ``mdp_wb_crop`` (``make pnr TOP=mdp_wb_crop``)
     - 995, none
     - 17.1 x 17.0 um, 46.6 %
     - +571.2 ps
     - +19.8 ps
     - +835.6 ps
     - +10.1 ps
     - 14 min, 0.9 GB
   * - ``mdp_wb_widen`` (``make pnr TOP=mdp_wb_widen``)
     - 3,752, none
     - 36.1 x 35.9 um, 43.6 %
     - +760.2 ps
     - +78.3 ps
     - +829.1 ps
     - +34.8 ps
     - 39 min, 3.0 GB

``mdp_fetch`` is above the 40,000 cells at which the other units are cut, and it is laid out whole.
``mdp_blend_stage`` is the datapath of one z-order slot of ``mdp_blend`` (two pixels per clock, keys and
alpha), laid out as the sample of the blender. The monitor's inputs from the port's clock domain
(``i_port_cfg``, ``i_frame_pulse``, ``i_active``, ``i_line``, ``i_pair``, ``i_field`` and ``i_data``) are
timed against ``vp_clk0`` and referred to one of its own port registers, and its results leave through
its word crossing on ``core_clk``. The vertical filter lane gives its 20-bit signed result unclamped, and
the horizontal lane takes 20-bit signed samples and clamps its result.

Layouts of the plan that miss
-----------------------------

The layouts below are in the plan but have not met sign-off, so ``make pnr`` fails on them as well as on the
logic that no layout holds (see the section Coverage).

* ``mdp_pbuf``: The plan lays out half of the buffer, six of its twelve macros. At 30% utilization on a die
  of 279 um, its detailed routing ran out of memory at 16.8 GB beside other layouts. At 50% utilization, on
  a die of 216 um, it was placed, given its clock tree and globally routed with no overflow, and its
  detailed routing was stopped at 17.6 GB, 60% into the first pass with 6,207 violations open, to leave
  memory to the register file's layouts. Two earlier layouts of the whole buffer did not route either
  (DPL-0036 in detailed placement, then 22.3 GB in detailed routing). Best figure: no routed figure. After
  global routing of the half, worst setup slack +2.5 ps at WC (``make pnr TOP=mdp_pbuf``).
* ``mdp_regs_bank``: No layout with its settings of the section Unit settings has been run. With its 14,730
  pins one track apart on M4 to M7 on a die of 155 um, it was placed and given its clock tree and global
  routing, and its detailed routing ran out of memory twice beside other layouts (11.8 and 12.8 GB). After
  global routing the worst setup path runs from the input ``i_read_unit`` to the output ``o_read_word``
  through the read multiplexer of every field with no register, a path that the unit's port delays leave
  40% of the period; in the design it runs from the APB decoder's registers. A register on the read word
  would change the APB read timing and has not been added. Best figure: no routed figure. After global
  routing on the die of 155 um, worst setup slack -17.2 ps at WC (``make pnr TOP=mdp_regs_bank``).
* ``mdp_regs_check``: No layout with its settings of the section Unit settings has been run. With its 14,219
  pins one track apart on M4 to M7 on a die of 155 um, it was placed and given its clock tree and global
  routing, and its detailed routing had 5,929 violations open 90% into the first pass when it was stopped.
  Best figure: no routed figure. After global routing on the die of 155 um, worst setup slack +710.6 ps at
  WC (``make pnr TOP=mdp_regs_check``).
* ``mdp_regs_commit``: With its settings of the section Unit settings, detailed routing ended with no
  violation, and the layout was stopped in its finish step, so it has no finished figure. With its 9,807
  pins one track apart on M4 to M7 on a die of 80 um, setup and hold were met at both corners, but its
  clock pin ended beside an unused input pin on M4 with two spacing violations that detailed routing could
  not remove. Best figure: from the die of 80 um, two DRC violations, setup +564.1 ps at WC and hold +29.8 ps
  at BC (``make pnr TOP=mdp_regs_commit``).
* ``mdp_wb_ctrl``: No layout with its settings of the section Unit settings has been run. On a die of 180 um
  sized for its 7,142 pins on M4 and M5, detailed routing grew past 10 GB and was stopped. With the pins
  one track apart on M4 to M7 on a die of 70 um, its clock pin ended beside an input pin on M4, and two
  spacing violations there were still open after 40 iterations of detailed routing, when it was stopped.
  Best figure: no finished figure. From the die of 70 um, two DRC violations after 40 iterations of
  detailed routing, and after global routing worst setup slack +505.5 ps at WC (``make pnr
  TOP=mdp_wb_ctrl``).
* ``mdp_wb_fifo``: Routed and finished with no DRC violation and no unrouted net, but one endpoint misses
  hold at BC by 1.3 ps. Hold repair aims at 10 ps for this unit, since at 40 ps it ran out of buffers
  (RSZ-0060), and detailed routing took the rest. Best figure: hold -1.3 ps at BC on one endpoint, setup
  +964.7 ps at WC (``make pnr TOP=mdp_wb_fifo``).
* the video layers' unpacker: ``mdp_unpack`` with ``MDP_VARIANT=video`` (43,518 cells in synthesis, with the
  chroma upsampler) was placed and globally routed, and its detailed routing was stopped after 80 minutes at
  14.8 GB with 7,581 violations after the first pass, to leave memory to the register file's layouts. The
  chroma upsampler alone is routed with no violation. Best figure: no routed figure. Worst setup slack +337
  ps in synthesis (``MDP_VARIANT=video ABC_AREA=1 make synth TOP=mdp_unpack``); ``mdp_csc_upsample`` +69.2
  ps setup and +29.4 ps hold, the worst of both corners (``make pnr TOP=mdp_csc_upsample``).

The sub-units of the scaler, the color converter, post and write-back were sized one by one with
``ABC_AREA=1 make synth TOP=<module>`` (``MDP_VARIANT=vert`` or ``horiz`` for the filter lane), and a unit
past about 40,000 cells is cut further or left out. The sizes of these units come from the package
(pixels per beat, taps, component widths), so each is cut into the modules it instances. The color
matrix is the one exception: ``mdp_post_matrix`` takes a lane count, ``LANES``, that only the layout
configuration sets, so that one of its two pixel lanes is laid out as the sample of the matrix. The table gives the synthesis figures
(worst setup slack at the slow corner before placement) and the cut.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells, macros
     - Slack
     - Cut
   * - ``mdp_scale_fir``, vertical (``TAPS`` 4, ``SAMPLE_W`` 12, ``SAMPLE_SIGNED`` 0, ``SHIFT`` 4,
       ``OUT_W`` 20, ``CLAMP`` 0)
     - 5,730, none
     - +1,361 ps
     - one filter lane of ``mdp_scale_vert``, laid out as the sample of its 32 lanes; the rest of the
       vertical side (24 line-store macros, the clamps and the control) is not a module of its own
   * - ``mdp_scale_fir``, horizontal (``TAPS`` 6, ``SAMPLE_W`` 20, ``SAMPLE_SIGNED`` 1, ``SHIFT`` 12,
       ``OUT_W`` 12, ``CLAMP`` 1)
     - 11,936, none
     - +1,307 ps
     - one filter lane of ``mdp_scale_horiz`` (153,775 cells and 8 macros with 16-bit vertical results,
       20 macros now), the sample of its 8 lanes
   * - ``mdp_csc``
     - 77,321, none
     - +735 ps
     - its matrix (``mdp_post_matrix`` with ``IN_FRAC_W`` 3, 67,659 cells) laid out at one of its two
       lanes (``MDP_VARIANT=csc``); the rest, 8,836 cells of glue and an 826-cell output stage, is not a
       module of its own
   * - ``mdp_csc_upsample``
     - 14,286, 4 (``fakeram_256x128``)
     - +118 ps
     - whole; its worst path runs from the input ``i_wide`` to the output ``o_word_ready`` without a
       register
   * - ``mdp_post_matrix``
     - 55,548, none
     - +601 ps
     - one of its two lanes of 9 multipliers (``MDP_VARIANT=post``)
   * - ``mdp_post_gamma``
     - 600, 24 (``fakeram_512x8``)
     - +1,269 ps
     - whole, with its macros placed under the power straps on a die of 140 x 110 um
   * - ``mdp_wb_down``
     - 1,873, 1 (``fakeram7_2048x39``)
     - +711 ps
     - whole, on a die of 60 x 185 um: in the first run the macro (20.3 x 166.6 um) did not fit in the
       square core of 95.3 x 95.3 um that utilization gave, and the floorplan stopped (IFP-0002)
   * - ``mdp_wb_pack``
     - 9,362, none
     - +563 ps
     - whole
   * - ``mdp_wb_axi``
     - 807, none
     - +697 ps
     - whole, on a die of 40 x 40 um, since its 710 pins are more than the edge of a die sized by
       utilization places at ease

The synthesis figures of the two filter lanes in this table are those of the 16-bit vertical result.
The layouts in the section Results above are of the present 20-bit lanes.
