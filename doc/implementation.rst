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
     - false path
     - a word is stable for at least two read cycles before its pointer arrives
   * - Paths from the held word of ``mdp_word_sync`` (``src_word_r`` of ``u_cfg_sync``, ``u_evt_sync``,
       ``u_uf_sync`` and ``u_result_sync``) to the other clock
     - false path
     - the word is stable while the crossing is busy and is captured only after the request has passed
       the synchronizer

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
drives a new random word on every clock. The access rate changes every 500 cycles between 95 % and 5 %, so
that the read data must hold over long runs of deselected cycles, and the test requires at least 20,000
checks of a held word. ``make lint`` and ``make elab`` check every top both ways.

Results
=======

The table gives the figures of ``ABC_AREA=1 make synth`` on the whole design, with every unit instanced.
The run used the RTL with the port writer's fix for long stalls but before the scaler's vertical result
was widened from 16 to 20 bits (8 row-buffer macros of 256 x 256 bits per scaler, 227 macros in all),
and took 50 minutes of synthesis with a peak of 10.4 GB and 4 minutes of timing. The netlist is timed at
the slow corner (WC) before placement, with ideal clocks and no wire load, so layout will use up
part of this slack on wires and clock skew. Slack is the worst setup slack of the unit's endpoints, in ps,
and a dash means the unit has no endpoint on that clock. The ``(ports)`` row holds the outputs of
``mdp_top``.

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

Every endpoint meets setup on all three clocks. An earlier run, on the RTL before the reset bridge's counted acknowledgement, write-back's response
count and the port writer's fix, gave 2,336,955 cells with the same worst slacks within 3 ps. The first
timing of the whole design failed by 150 ps on
the core clock, from the monitor's result holding register (``hold_r``, port clock) into its core-side
copy. The result now crosses in an ``mdp_word_sync`` like the port's settings, events and underflow
counts, and the constraints cut the wrapper's held word. The worst core path lies in ``u_pbuf``, and the
worst port-clock paths are the Gray-code pointers of the port FIFO, which are bounded by 2,222 ps. The
three unconstrained endpoints that ``check_setup`` reports are ``o_bready`` and the input-enable flags of
the port writers, whose only inputs are the core reset. The netlist still has slew and capacitance violations on nets of high
fanout in ``mdp_regs`` and the scalers, which are left to the layout's repair step. Hold and the fast corner were not checked.

The three scalers and their filter lanes make up most of the area. Because read_slang gives every instance
its own module, ABC maps each of the 120 filter lanes and each macro tile separately. The synthesis step
took 77 minutes of wall time on a shared machine, with a peak of 10.4 GB, and timing took 6 minutes. An
earlier run of the same flow on the design before the scaler's row buffer was split into halves gave
2,325,939 cells with the same slacks. The speed mapping of ``make synth`` was started on that design but
mapped only 16 of about 490 modules in 50 minutes and was stopped. With 16-bit vertical results,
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

On the present ``mdp_vp``, with the held-word crossing and the port writer's fix for long stalls, the
speed-mapped netlist has 35,413 cells and 4 macros, and its 6,823 flops are all ``DFFHQx4_ASAP7_75t_R``.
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
gate-level run and the layout check one netlist. On the netlist of the layout recorded in the section
Layout (35,554 cells with the 4 macros, 6,823 flops), run with ``GLS_JOBS=2`` on a machine that also ran
that layout and other agents' builds and tests, every one of the 32 unit tests of the port passed and so
did the reset check, with every control output known in every cycle after reset and every data output
known at the end. The 32 tests took 164 minutes, 63 of them in ``vp_stall_tall``. The reset check was also
run on its own with the same commands while the tests ran, and passed.

No top-level test has been run on a synthesized netlist, and the whole design has not been started from
an unknown state in Icarus, because of the size of its netlist (about 2.3 million cells). Only ``mdp_vp``
is checked at gate level. The whole-design check has not been started while ``mdp_mon``, ``mdp_vp`` and the
filter lanes were laid out again, because it needs the whole design synthesized first (50 minutes and
10.4 GB) and a layout ran on the machine throughout.

Layout
======

The whole design, at about 2.3 million cells, is far past what the flow can place and route on this
platform within a few hours (about 30,000 cells route in an hour, and 60,000 cells take 18 GB). Layout is
therefore run unit by unit, from the same ``syn/config.mk`` and ``syn/mdp_top.sdc`` as synthesis, and the
whole design stays at synthesis and slow-corner timing. You lay out one unit from the repository root::

   make pnr TOP=mdp_layer

``syn/pnr.sh`` runs the stock flow of OpenROAD-flow-scripts in ``build/pnr/<top>`` through synthesis with
the speed mapping, floorplan, placement, clock tree, routing and finish, on three cores (``NUM_CORES``
overrides this). Each step is logged in ``<step>.log`` with its run time and peak memory in
``<step>.time``. The run stops with an error at the first failed step, and ``syn/pnr.sh`` shares its set-up
with ``syn/synth.sh`` through ``syn/flow_setup.sh``. A unit may set only its die size, utilization or macro
placement, each in its own block at the end of ``syn/config.mk`` with its reason. Parameters in that block
select the variant that ``mdp_top`` instances (``mdp_layer`` is built as graphics layer G0).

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
extracted parasitics and writes ``pnr_timing.rpt``: cells and macros, core and cell area, the worst slack,
the total negative slack and the failing endpoints of each clock for setup and hold at each corner, and the
slew, capacitance and fanout violations. ``syn/pnr_report.py`` then prints, per unit, these figures with
the remaining detailed-route DRC violations of the flow's metrics and the run time, and a sign-off line
that reads ``met`` only when no endpoint fails setup or hold at either corner and there is no DRC, slew,
capacitance or fanout violation. It exits with an error on a missed sign-off, and when a report or a section
of one is missing or a line cannot be read. You can run it on its own::

   python3 syn/pnr_report.py                      # every unit in build/pnr
   python3 syn/pnr_report.py build/pnr/mdp_layer

Results
-------

Six units have been laid out to the end: ``mdp_layer`` (graphics layer G0), with ``make pnr
TOP=mdp_layer``, the port unit, with ``make pnr TOP=mdp_vp``, one blender stage, with ``make pnr
TOP=mdp_blend_stage``, and the fetch unit, with ``make pnr TOP=mdp_fetch`` (its third layout, on the RTL
with rotation), which the table gives, and the
monitor and the starvation counter, described below it. The monitor's figures are those of its second
layout, with its port-side inputs timed against the port clock. In the first two runs of ``mdp_layer`` hold at BC was met after global routing (+1.7 ps) and missed after detailed routing by
15.3 ps on 48 endpoints, into the data pins of the CLUT macro (whose hold time is 50 ps), because the wires
of detailed routing took the little slack that the repair steps had left and the flow repairs no hold after
detailed routing. ``syn/config.mk`` therefore sets ``HOLD_SLACK_MARGIN`` to 40 ps, so that the repair steps
of the clock tree and of global routing aim at 40 ps of hold slack. The clock-tree step then inserted 1,292
hold buffers and the global-routing step 44 more. The figures are those of ``syn/pnr_report.py`` on the
finished layout, with the parasitics extracted from it.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``mdp_layer``
     - ``mdp_vp``
     - ``mdp_blend_stage``
     - ``mdp_fetch``
   * - Cells without tap cells
     - 24,256
     - 35,990
     - 9,185
     - 57,067
   * - Macros
     - 2 (``fakeram7_256x32``, the CLUT)
     - 4 (``fakeram7_2048x39``, the line buffers)
     - none
     - none
   * - Core area and utilization
     - 98.8 x 98.5 um (9,739 um\ :sup:`2`), 41.7 %
     - 215.2 x 214.9 um (46,249 um\ :sup:`2`), 40.7 %
     - 52.2 x 52.1 um (2,721 um\ :sup:`2`), 42.5 %
     - 134.8 x 134.7 um (18,167 um\ :sup:`2`), 42.2 %
   * - Setup at WC, ``core_clk``
     - WNS +239.3 ps, TNS 0, no failing endpoint
     - WNS +505.4 ps, TNS 0, no failing endpoint
     - WNS +133.9 ps, TNS 0, no failing endpoint
     - WNS +73.8 ps, TNS 0, no failing endpoint
   * - Hold at BC, ``core_clk``
     - WNS +18.8 ps, TNS 0, no failing endpoint
     - WNS +35.4 ps, TNS 0, no failing endpoint
     - WNS +33.9 ps, TNS 0, no failing endpoint
     - WNS +34.2 ps, TNS 0, no failing endpoint
   * - Setup at WC, ``vp_clk0``
     - no port clock
     - WNS +1,331.2 ps, TNS 0, no failing endpoint
     - no port clock
     - no port clock
   * - Hold at BC, ``vp_clk0``
     - no port clock
     - WNS +38.9 ps, TNS 0, no failing endpoint
     - no port clock
     - no port clock
   * - Detailed-route DRC violations
     - 0
     - 0
     - 0
     - 0
   * - Slew, capacitance and fanout violations
     - 0, 0, 0
     - 1 (-10.1 ps), 0, 0
     - 0, 0, 0
     - 0, 0, 0
   * - Run time and peak memory
     - synthesis 1.1 min, floorplan 1.6 min, placement 7.5 min, clock tree 2.7 min, routing 252 min, finish
       6.6 min, 272 minutes in all on a machine that also ran a second layout, the gate-level simulation
       and the top-level tests, peak 8.5 GB (routing)
     - synthesis 0.7 min, floorplan 1.1 min, placement 12.0 min, clock tree 3.4 min, routing 104.5 min,
       finish 3.1 min, 125 minutes in all on a machine that also ran the gate-level run of the unit and
       other agents' builds and tests (a load of 11 to 15 on 8 cores), peak 15.0 GB (routing)
     - synthesis 1.7 min, floorplan 1.5 min, placement 3.7 min, clock tree 1.3 min, routing 35 min, finish
       1.7 min, 45 minutes in all on a machine that also ran two other layouts and the tests, peak 3.4 GB
       (routing)
     - synthesis 4.2 min, floorplan 1.7 min, placement 21.2 min, clock tree 7.0 min, routing 68.4 min,
       finish 8.2 min, 111 minutes in all on a machine that also ran the tests on two processors, peak
       16.2 GB
       (routing)

The cell counts of the table are taken from the finished layout, after the finish step, so they are not
the synthesized count plus the hold buffers. The speed-mapped synthesis of ``mdp_layer`` gives 24,087 cells
(22,370 in the area-mapped synthesis of the whole design).

``mdp_blend_stage`` is the datapath of one z-order slot of ``mdp_blend`` (two pixels per clock, keys and
alpha, one clock and no reset), laid out as the blender's sample, since the whole blender is past what the
flow handles in one run. Its speed-mapped synthesis gives 8,549 cells. The clock-tree step found 177
endpoints below the 40 ps hold margin and inserted 516 hold buffers. The finished layout has 9,185 cells.

The port unit ``mdp_vp`` is laid out with both clocks, the async FIFO, the four line-buffer macros and the
held-word crossings, on the present RTL with the port writer's fix for long stalls (DR-29 of the design
review table). It keeps the configuration's 40 % utilization and 2 um macro halo. Its chip pins (the port
reset, the sync pins and the pixel bus) are timed against the clock port of ``vp_clk0``, and its taps to the
monitor (the settings, frame pulse, active flag, line and pair outputs) against the clock pin of one of its
own port registers, since at the top they end in the monitor's registers on the same clock tree. Its
speed-mapped synthesis gives 35,554 cells with the 4 macros, 6,823 of them flops. The clock-tree step found
1,253 endpoints below the 40 ps hold margin and inserted 1,406 hold buffers, and the repair after global
routing found 41 slew violations (79 buffers), no setup violation and 2 hold endpoints below the margin (2
buffers). Detailed routing ended with no violation after four passes (7,456, 808, 367 and 3 violations
left after each) and its final repair. One slew violation is left: the
pixel input ``i_beat[29]`` runs from its input buffer to the write data of both line buffers, and the net
has 330 ps of slew at the buffer in front of the first line buffer's macro, against the limit of 320 ps.
Every endpoint meets setup and hold. The first layout of this unit, on the RTL before the fix and with the
taps timed against the clock port, gave 35,223 cells, setup at WC +505.5 ps (core) and +1,472.8 ps (port)
and hold at BC +32.1 ps and +41.3 ps, with no violation, in 181 minutes at 14.7 GB; an earlier run of that
configuration was stopped in detailed routing. In the run recorded here ``make pnr`` printed every figure
and then stopped with a shell error in ``syn/pnr.sh``, which had been edited while it ran; the script's
function had been read whole, and the error came from the line after it.

The buffer unit ``mdp_pbuf`` (40,249 cells, 12 macros of 256 x 256 bits) was taken through placement and
the clock tree (1,364 hold buffers) with ``make pnr TOP=mdp_pbuf``. Global routing needed 26 extra
iterations, and 2 hours, to remove its overflow. The repair after global routing then found 704 slew
violations and inserted 1,359 buffers. Detailed placement could not place 6 of them, on nets of one RAM
macro tile, so the run stopped in detailed placement (DPL-0036) after global routing. The unit was laid
out with the macro halo (2 um) and core utilization (40 %) that ``syn/config.mk`` gives every unit.

For the second layout of ``mdp_pbuf``, ``syn/config.mk`` gives the unit 30 % utilization and a 6 um macro
halo (126,080 um\ :sup:`2` of core, 31 % used after placement). Placement took 26 minutes and the clock tree
6 minutes (167 hold buffers). Global routing removed its overflow in 12 extra iterations (7 minutes), and
the repair after it found 229 slew violations and placed all of the 317 buffers it inserted. Detailed
routing then grew to 22.3 GB, the memory of the machine, at 80 % of its first pass with 11,050 violations
still open after 30 minutes, and was stopped. That run was paused while another layout routed, stopped,
and taken up again from the saved result of global routing, so its step times are not those of one
``make pnr`` run. The unit therefore has no routed figure. Its twelve 256 x 256 macros need a smaller die
per run, so ``syn/config.mk`` now lays out half of the buffer as its sample. The parameter ``WORDS`` of
``mdp_pbuf`` is 1,536 there (six macros, ring addresses of 11 bits), and the shipped build keeps the
package's 3,072 words. Both settings pass Verilator and slang lint and Yosys elaboration. A run of that
layout (``make pnr TOP=mdp_pbuf``) was started and stopped in placement after about 35 minutes, to keep
the machine's memory for another layout and the test suite, so it has no figure yet.

The first layout of the fetch unit ``mdp_fetch``
was stopped in detailed routing before it finished.

The second layout of ``mdp_fetch`` (37,582 cells in its speed-mapped synthesis, 46,462 in the area-mapped
synthesis of the whole design) routed and finished with no DRC violation and meets hold at BC, but misses
setup at WC by 1.8 ps on one endpoint. The clock-tree step inserted 1,953 hold buffers and the
global-routing step 18 more. The failing path runs through the unit without a register, from the input
``i_layer_start`` through the issue logic to the output ``o_issue_beats``, and the unit's constraints give
each end of such a path 30 % of the core period as external delay, which leaves 889 ps for the logic
between the pins.

The reservation to the buffer has since been moved behind a register, the strip walk of rotation has
been added, and the ring counts the reservation on its way. The third layout of ``mdp_fetch``, on that
RTL, routed and finished with no violation and no failing endpoint: 57,067 cells in 134.8 x 134.7 um
(18,167 um\ :sup:`2`) at 42.2 %, setup at WC +73.8 ps and hold at BC +34.2 ps, and 0 DRC, slew,
capacitance and fanout violations. The clock-tree step found 1,548 endpoints below the 40 ps hold margin
and inserted 3,159 hold buffers, and the repair after global routing 20 more. The run took 111 minutes
(synthesis 4.2 min, floorplan 1.7 min, placement 21.2 min, clock tree 7.0 min, routing 68.4 min, finish
8.2 min) on a machine that also ran the test suite on two processors, at a peak of 16.2 GB (routing). The
unit is above the 40,000 cells at which the others are cut, and it routed whole.

The other units have not been laid out whole, so their best figures are the slacks of the
area-mapped synthesis of the whole design (see Results above). ``mdp_regs`` (92,870 cells), the video
layers (about 548,000 cells each, with ``mdp_scale``), ``mdp_blend`` (127,409), ``mdp_post`` (62,123) and
``mdp_wb`` (552,509) are past what the flow handles in one run and must first be split into sub-units.
The monitor and the starvation counter are small enough for one run each.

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

The figures of the two filter lanes, in the table and below, were taken before the vertical result was
widened to 20 signed bits, when the vertical lane clamped its result to 16 bits (105 pins, 109 now) and
the horizontal lane took 16-bit unsigned samples (169 pins, 193 now). The horizontal lane now multiplies
20 by 10 bits instead of 16 by 10 bits in the same pipeline stages. Neither lane has been synthesized or
laid out again at the present widths.

The vertical filter lane was laid out with ``MDP_VARIANT=vert make pnr TOP=mdp_scale_fir`` at the
configuration's 40 % utilization, since it has no macro and 105 pins. Its speed-mapped synthesis gives
3,405 cells, the clock-tree step found 88 endpoints below the 40 ps hold margin (the inputs, whose minimum
delay is zero) and inserted 352 hold buffers. The finished lane has 3,778 cells in 34.1 x 34.0 um
(1,161 um\ :sup:`2`) at 43.0 %, setup at WC +1,197.2 ps and hold at BC +44.1 ps with no failing endpoint,
and 0 DRC, slew, capacitance and fanout violations, in 4 minutes (synthesis 0.4 min, floorplan 0.3 min,
placement 0.6 min, clock tree 0.2 min, routing 2.6 min, finish 0.4 min) at a peak of 2.2 GB (routing).

The horizontal filter lane (``MDP_VARIANT=horiz make pnr TOP=mdp_scale_fir``, 169 pins, the same
settings) gives 6,424 cells in its speed-mapped synthesis, and the clock-tree step found 185 endpoints
below the hold margin and inserted 676 hold buffers. The finished lane has 7,094 cells in 46.7 x 46.4 um
(2,167 um\ :sup:`2`) at 43.3 %, setup at WC +971.1 ps and hold at BC +41.6 ps with no failing endpoint, and
0 DRC, slew, capacitance and fanout violations, in 12 minutes (synthesis 0.6 min, floorplan 0.4 min,
placement 0.7 min, clock tree 0.3 min, routing 9.3 min, finish 0.5 min) at a peak of 2.7 GB (routing).

The chroma upsampler ``mdp_csc_upsample`` (656 pins, four ``fakeram_256x128`` macros) was laid out whole
with ``make pnr TOP=mdp_csc_upsample`` at the configuration's 40 % utilization and 2 um macro halo. Its
speed-mapped synthesis gives 13,016 cells with the macros. The clock-tree step found 535 endpoints below
the hold margin and inserted 1,224 hold buffers, and the repair after global routing 78 endpoints and 65
buffers. The finished unit has 14,007 cells and 4 macros in 132.8 x 132.6 um (17,611 um\ :sup:`2`) at
40.9 %, setup at WC +9.6 ps and hold at BC +24.9 ps with no failing endpoint, and 0 DRC, slew,
capacitance and fanout violations, in 34 minutes (synthesis 0.8 min, floorplan 2.5 min, placement 4.1
min, clock tree 1.4 min, routing 24.4 min, finish 1.2 min) at a peak of 6.4 GB (routing). The worst
setup path runs through the unit without a register, from the input ``i_odd_x`` to the output ``o_cb``,
which the unit's constraints give 30 % of the period at each end, as for ``mdp_fetch``. Whether the
whole path inside ``mdp_unpack`` fits is not shown by this run.

The sub-units below were laid out with the configuration's 40 % utilization, 2 um macro halo and
40 ps hold margin unless the table says otherwise. Each routed and finished with 0 DRC, slew,
capacitance and fanout violations and no failing endpoint. Cells are counted on the finished layout.

.. list-table::
   :header-rows: 1

   * - Unit (``make pnr``)
     - Cells, macros
     - Core, utilization
     - Setup at WC
     - Hold at BC
     - Run time, peak memory
   * - ``mdp_post_matrix``, one lane with ``IN_FRAC_W`` 3 (``MDP_VARIANT=csc TOP=mdp_post_matrix``)
     - 18,794, none
     - 75.8 x 75.6 um, 40.9 %
     - +34.0 ps
     - +36.0 ps
     - 44 min (routing 38), 5.8 GB
   * - ``mdp_post_matrix``, one lane with ``IN_FRAC_W`` 0 (``MDP_VARIANT=post TOP=mdp_post_matrix``)
     - 15,365, none
     - 69.0 x 68.8 um, 40.6 %
     - +53.1 ps
     - +36.3 ps
     - 28 min (routing 21), 5.0 GB
   * - ``mdp_post_gamma`` (``TOP=mdp_post_gamma``)
     - 1,701, 24 (``fakeram_512x8``)
     - 135.9 x 105.8 um, 30.9 %
     - +1,176.2 ps
     - +5.8 ps
     - 34 min (routing 17, finish 16), 3.3 GB
   * - ``mdp_wb_down`` (``TOP=mdp_wb_down``)
     - 2,154, 1 (``fakeram7_2048x39``)
     - 55.9 x 180.6 um, 36.4 %
     - +683.7 ps
     - +1.7 ps
     - 34 min (routing 29), 3.2 GB
   * - ``mdp_wb_pack`` (``TOP=mdp_wb_pack``)
     - 8,654, none
     - 54.1 x 54.0 um, 42.6 %
     - +302.3 ps
     - +35.4 ps
     - 31 min (routing 26), 5.4 GB
   * - ``mdp_wb_axi`` (``TOP=mdp_wb_axi``), hold margin 0
     - 543, none
     - 35.9 x 35.6 um, 5.4 %
     - +585.7 ps
     - +3.1 ps
     - 4 min, 1.6 GB
   * - ``mdp_regs_apb`` (``TOP=mdp_regs_apb``)
     - 1,516, none
     - 16.5 x 16.5 um, 54.0 %
     - +403.8 ps
     - +38.5 ps
     - 8 min, 1.3 GB
   * - ``mdp_regs_status`` (``TOP=mdp_regs_status``)
     - 3,956, none
     - 33.5 x 33.5 um, 46.5 %
     - +734.0 ps
     - +36.1 ps
     - 13 min (routing 10), 1.9 GB
   * - ``mdp_regs_table``, gamma staging (``MDP_VARIANT=gamma TOP=mdp_regs_table``)
     - 832, 12 (``fakeram_512x8``)
     - 135.9 x 55.6 um, 29.1 %
     - +1,039.8 ps
     - +31.5 ps
     - 9 min, 2.5 GB
   * - ``mdp_regs_scoef`` (``TOP=mdp_regs_scoef``)
     - 798, 4 (``fakeram_512x8``)
     - 55.9 x 55.6 um, 26.1 %
     - +1,145.3 ps
     - +32.9 ps
     - 5 min, 1.4 GB

The gamma stage failed its first run in the floorplan's power grid (PDN-0233). A ``fakeram_512x8`` macro
is 4.18 um wide, narrower than the 5.4 um pitch of the platform's M5 power straps, and the macro placer
left some macros between two straps with no via to their M4 power pins. ``syn/macro_straps.tcl`` therefore
places the macros of the units that use this macro (the gamma stage, the gamma staging table and the
scaler's coefficient table) in columns under a strap, on a die that ``syn/config.mk`` sizes for them.

The write-back AXI master failed its first run in the clock-tree step (RSZ-0060). Its W data and strobes
pass from the FIFO's input pins to its output pins without a register, and with zero minimum delay at
both pins the 40 ps hold margin asked for 40 ps of buffers on each of those bits, more than the repair
step may insert. For this unit alone the repair aims at zero hold slack, which is still checked at BC.
The downsampler, whose first run stopped in the floorplan because its macro did not fit the die from
utilization, was laid out on its own die of 60 x 185 um.

The CLUT staging table (``MDP_VARIANT=clut make pnr TOP=mdp_regs_table``, about 40 cells and one
``fakeram7_256x32``) did not route in two runs. In the first its macro did not fit the die from
utilization (IFP-0002). In the second, on a die of 50 x 60 um, the clock-tree step stopped at the repair
step's buffer limit (RSZ-0060) while it repaired hold into the macro's write-data pins, which the unit's
inputs reach with no register. The hold margin of zero that the write-back master needed was not tried.

The register file (114,687 cells and 38 macros in the area-mapped synthesis of the unit alone) is laid
out by its parts. Of these, the APB decoder, the status block, the gamma and scaler-coefficient staging
tables are routed (above). The banks (``mdp_regs_bank``, 53,207 cells) and the checker (``mdp_regs_check``,
50,961 cells, of which the layer checker ``mdp_regs_check_layer`` has 30,163 and the checker's own logic
16,348) are past the size of one run and have not been laid out. The commit block has 99 cells.

The two filter lanes are one module with two sets of parameters. ``syn/config.mk`` gives each set as a
variant, and ``MDP_VARIANT=vert make pnr TOP=mdp_scale_fir`` lays out the vertical lane in
``build/pnr/mdp_scale_fir_vert`` (and ``horiz`` the horizontal one).

The starvation counter ``mdp_mon_starve`` has 930 cells in the synthesis of the whole design but 3,808
pins, more than the edge of a die sized by utilization can place, so ``syn/config.mk`` gives it a die of
100 x 100 um. It was laid out with ``make pnr TOP=mdp_mon_starve`` in 11 minutes: 898 cells in
9,166 um\ :sup:`2` (1.4 % utilization), setup at WC +1,130.4 ps and hold at BC +41.1 ps with no failing
endpoint, and 0 DRC, slew, capacitance and fanout violations.

The first layout of the monitor ``mdp_mon`` (``make pnr TOP=mdp_mon``, 14 minutes, 4,523 cells) timed its
port-side inputs against ``core_clk``, because the constraints then gave the port clock only to the pins
of ``mdp_vp``. Those inputs were thus timed as core-clock data into port-clock flops, and 235 setup
endpoints (worst -1,068 ps) and 185 hold endpoints (worst -44.3 ps) of ``vp_clk0`` failed, all reached
from them, while every path from a register met both checks.

For the second layout, ``syn/mdp_top.sdc`` times every input of ``mdp_mon`` that at the top comes from the
port's clock domain against ``vp_clk0``: ``i_port_cfg``, ``i_frame_pulse``, ``i_active``, ``i_line`` and
``i_pair`` (registered outputs of ``mdp_vp``), ``i_field`` and ``i_data`` (the port's field and pixel
pins, also registers of ``mdp_vp``), each with a maximum delay of 30 % of the port period and a minimum
delay of zero, referred to the clock pin of one of the monitor's port registers, and ``i_vp_rst_n``, a
chip pin, against the clock port. Its other pins (``i_rst_n`` and the four result outputs, which leave
through the monitor's word crossing) stay on ``core_clk``. The unit keeps the configuration's 40 %
utilization and 2 um macro halo. The layout routed and finished in 7 minutes (synthesis 0.3 min,
floorplan 0.4 min, placement 1.3 min, clock tree 0.2 min, routing 4.6 min, finish 0.4 min) on a machine
that also ran the port's unit tests, peak 2.4 GB (routing): 4,939 cells in 40.7 x 40.5 um
(1,649 um\ :sup:`2`) at 43.8 %, setup at WC +1,006.7 ps on ``core_clk`` and +1,769.3 ps on ``vp_clk0``,
hold at BC +45.3 ps and +36.0 ps, no failing endpoint, and 0 DRC, slew, capacitance and fanout
violations. The clock-tree step found 365 endpoints below the 40 ps hold margin, most of them reached
from the inputs, whose minimum delay of zero leaves no clock-to-output time of the driving register, and
inserted 595 hold buffers; global routing added 1. The speed-mapped synthesis gives 4,282 cells.
