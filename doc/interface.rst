==================================
Murree-DPU interface specification
==================================

Murree-DPU reads pixel surfaces from memory over one AXI4 master, composes four layers into two
outputs and drives two parallel pixel ports. Software programs it over an APB4 slave. Everything
between the AXI port and the two output FIFOs runs on the core clock. Each port runs on its own pixel
clock, and nothing on the port side waits for memory.

This document is what you need to program the block and to verify it without reading its RTL. It
defines the ports, the clock domains and resets, the register map, the commit rules, the pixel
formats, the memory traffic and the arithmetic of every pixel stage bit for bit. Names in
``mdp_pkg`` (for example ``COMP_W``) are the widths used throughout.

Ports
=====

All ports of the core domain are sampled on the rising edge of ``i_clk``. Port-side outputs change on
the rising edge of their own ``i_vp_clk[k]``.

.. list-table:: Clocks, resets and miscellaneous
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Core clock, 450 MHz target. APB and AXI are synchronous to it.
   * - ``i_rst_n``
     - in
     - 1
     - Core reset, synchronous, active low.
   * - ``i_vp_clk[k]``
     - in
     - 2
     - Pixel clock of port k (297 MHz target), asynchronous to ``i_clk`` and to the other port.
   * - ``i_vp_rst_n[k]``
     - in
     - 2
     - Reset of port k, synchronous to ``i_vp_clk[k]``, active low.
   * - ``o_urgent``
     - out
     - 1
     - Core domain. High while a plane of an enabled layer is below its urgency threshold.
   * - ``o_irq``
     - out
     - 1
     - Core domain, level. OR of ``IRQ_STATUS & IRQ_ENABLE``.

.. list-table:: APB4 slave (32-bit data, ``APB_ADDR_W`` = 16)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``i_paddr``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored.
   * - ``i_pwdata``, ``i_pstrb``, ``i_pprot``
     - in
     - 32, 4, 3
     - Write data, byte strobes, protection (ignored).
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - out
     - 32, 1, 1
     - Read data, ready, error.

.. list-table:: AXI4 master, read channels (``AXI_DATA_W`` = 256, ``AXI_ID_W`` = 3, ``AXI_ADDR_W`` = 32)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_arid``
     - out
     - 3
     - The layer index (0 G0, 1 G1, 2 V0, 3 V1).
   * - ``o_araddr``
     - out
     - 32
     - Byte address, always a multiple of 32.
   * - ``o_arlen``
     - out
     - 8
     - Beats minus one, 0 to 3.
   * - ``o_arsize``, ``o_arburst``
     - out
     - 3, 2
     - Always 5 (32 bytes) and INCR.
   * - ``o_arlock``, ``o_arcache``, ``o_arprot``
     - out
     - 1, 4, 3
     - Always 0, 4'b0011, 3'b000.
   * - ``o_arqos``
     - out
     - 4
     - ``QOS.URGENT`` while the requesting plane is urgent, ``QOS.NORMAL`` otherwise.
   * - ``o_arvalid``, ``i_arready``
     - out, in
     - 1, 1
     - Handshake.
   * - ``i_rid``, ``i_rdata``, ``i_rresp``, ``i_rlast``
     - in
     - 3, 256, 2, 1
     - Read data channel.
   * - ``i_rvalid``, ``o_rready``
     - in, out
     - 1, 1
     - Handshake.

.. list-table:: AXI4 master, write channels (write-back only)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_awid``
     - out
     - 3
     - Always ``AXI_WB_ID`` (4).
   * - ``o_awaddr``, ``o_awlen``, ``o_awsize``, ``o_awburst``
     - out
     - 32, 8, 3, 2
     - As for reads: at most four 32-byte beats, INCR, never across a 128-byte boundary.
   * - ``o_awlock``, ``o_awcache``, ``o_awprot``, ``o_awqos``
     - out
     - 1, 4, 3, 4
     - 0, 4'b0011, 3'b000, ``QOS.WRITE``.
   * - ``o_awvalid``, ``i_awready``
     - out, in
     - 1, 1
     - Handshake.
   * - ``o_wdata``, ``o_wstrb``, ``o_wlast``
     - out
     - 256, 32, 1
     - Write data. Strobes mark the bytes of the surface.
   * - ``o_wvalid``, ``i_wready``
     - out, in
     - 1, 1
     - Handshake.
   * - ``i_bid``, ``i_bresp``
     - in
     - 3, 2
     - Write response.
   * - ``i_bvalid``, ``o_bready``
     - in, out
     - 1, 1
     - Handshake.

.. list-table:: Video port k (k = 0, 1), in the ``i_vp_clk[k]`` domain
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_vp_hsync[k]``, ``o_vp_vsync[k]``
     - out
     - 1 each
     - Syncs, polarity from ``OUTk_CTRL``.
   * - ``o_vp_de[k]``
     - out
     - 1
     - Data enable, polarity from ``OUTk_CTRL``.
   * - ``o_vp_field[k]``
     - out
     - 1
     - 0 in progressive mode and in field 0, 1 in field 1.
   * - ``o_vp_data[k][p]``
     - out
     - 2 x 30
     - Pixel p (0 left, 1 right) of the clock, ``{c0, c1, c2}`` of 10 bits each (R, G, B, or Cr, Y, Cb
       when the output matrix produces YUV).

While the logic behind a port is in reset, that port accepts no transfer: ``o_pready``, ``o_rready``,
``o_bready``, ``o_arvalid``, ``o_awvalid`` and ``o_wvalid`` are low during a core reset.

Clocks and resets
=================

There are three clock domains: the core (``i_clk``, ``i_rst_n``) and the two ports. Every domain can be
reset alone, for any number of cycles, including a single cycle. The clock of a port whose output is never
enabled may stand still.

A reset that crosses into another domain is latched in its own domain and held there until the other
domain has acknowledged it. The crossing logic on both sides (handshakes, FIFO pointers) is held in
reset until that acknowledgement has completed. Therefore a reset of one domain is never missed by the
other, however short it is and whatever the clock ratio, and no toggle returning to its reset value is
taken as a request.

An event or settings transfer still inside a crossing when a reset of either of its domains begins may
be delivered or dropped, depending on where the crossing was. For example, a commit-line event sent fewer
than 16 port clocks plus 16 core clocks before a port reset may or may not reach the core, so it may or
may not start a frame or commit a pending GO. An event sent earlier always arrives. Nothing else is lost,
because the port sends a new commit line after it restarts, and the core resends the settings.

Core reset
----------

Every register returns to its reset value, every active bank becomes disabled, the AXI and APB
interfaces go idle, and all transfers in flight are abandoned. The testbench resets its bus models on the
same reset. Each port keeps its own copy of its timing settings, which a core reset does not touch. It
keeps its timing running and drives the underflow color on every active pixel. It ignores any settings
transfer while its synchronized copy of the core reset, or the acknowledgement described above, is
active. After the reset it still runs on its kept settings until software commits a new program for
that output. While the port runs, that commit takes place at its kept commit line (see Commit point),
so the port's timing never changes within a frame.

Port reset
----------

During a reset of port k and until it has received settings, the port is idle: ``o_vp_hsync``,
``o_vp_vsync``, ``o_vp_de``, ``o_vp_field`` and ``o_vp_data`` are all 0, and no commit line or field
start is sent to the core. The core discards every pixel composed for output k while the port is
held. When the port leaves reset, the core sends the output's active settings again, provided the
active bank of output k is enabled. An idle port that receives enabled settings starts its timing at the
start of frame line ``COMMIT_LINE`` of those settings, so the first event it sends is a commit line. A GO
of an enabled output stays pending through a reset of its port, however long, and commits at the first
commit line after the restart at the earliest (see Commit point).

A port reset does not cancel a frame start of output k that is still to come when the reset begins. It
comes as usual (see Frame start), also while the port is still held, and one that is waiting for table
copies comes when the copies have ended (see Table copies). The core takes it like any other frame start:
``FRAME_COUNTk`` counts it, the layers of output k and blender k start its frame, and write-back accepts
it under the usual rules (see Write-back). Whether the restarted port shows its frame depends only on the
cycle in which it comes, counted from cycle e, in which the restarted port's first commit-line event
reaches the core.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - The frame start comes
     - Outcome
   * - In cycle e + 2 or later
     - The copies still run in cycle e, so the event shares this frame start (see Table copies).
       ``FRAME_COUNTk`` counts it once, and the restarted port shows its frame.
   * - In cycle e + 1 or earlier, including while the port is held
     - The event has a frame start of its own, in cycle e + 2 or later. The port writer discards every
       pixel of the frame that this frame start begins, so the restarted port shows none of it.
       ``FRAME_COUNTk`` counts both frame starts, and the restarted port shows the frame of the event's
       own frame start, or the underflow color where that frame's data has not arrived (see Output data
       and underflow).

A write-back capture of blender k that is still receiving pixels when the reset begins, or that is taken
at a frame start in cycle e + 1 or earlier, receives blender k's pixels until the next frame start of
output k. If it is still receiving pixels then, that frame start cuts it (``WB_SKIP``) and it is not
captured. Otherwise the capture ends as usual, and write-back captures that frame start if it is idle by
then.

Register map
============

Registers are 32 bits wide and word aligned. Reserved bits read as 0 and ignore writes. An access to an
address not listed here completes with ``PSLVERR`` high, has no effect and returns 0. A write to a
read-only register also completes with ``PSLVERR`` and has no effect. ``PSTRB`` is honoured on registers:
only strobed bytes are written. A write to a table entry with ``PSTRB`` other than 4'b1111 completes with
``PSLVERR`` and writes nothing.

Register accesses complete in the first access cycle (``PREADY`` high). A register read returns the
value of its setup cycle. A table read takes one wait state. Any access to a staging table whose copy is
running is held with ``PREADY`` low until the copy ends, and then completes normally. ``PREADY`` is low
while the core is in reset.

Banks
-----

Every output, every layer and write-back has a shadow bank and an active bank. APB reads and writes go to
the shadow bank. The datapath reads only the active bank. A commit copies a shadow bank to its active
bank in one cycle. Registers marked *immediate* act at once, *status* registers are read-only, and
*counter* registers are read-only except that a write of any value, whatever its strobes, clears them
(the write completes without error). ``START`` reads as 0. Scaler coefficients read back in [9:0] with
the upper bits 0. A table entry is undefined from power-up until it is written, and a reset does not change
table contents.

Global registers
----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - status
     - 0x4D445055
     - Block identifier.
   * - 0x004
     - ``VERSION``
     - status
     - 0x00010001
     - Major [31:16], minor [15:0].
   * - 0x008
     - ``GO``
     - immediate
     - 0
     - [0] ``OUT0``, [1] ``OUT1``, [2] ``WB``. Writing 1 sets the owner's GO, writing 0 has no effect.
       Reads return the pending GO bits.
   * - 0x00C
     - ``COMMIT_STATUS``
     - status
     - 0
     - [2:0] verdict ready per owner, [6:4] last verdict good per owner, [10:8] table copy running per
       owner, [13:12] port running (outputs 0 and 1, as the core sees it, used by the commit point while the
       active ``ENABLE`` is 0), [14]
       write-back busy.
   * - 0x010, 0x014, 0x018
     - ``REJECT_CAUSE0``, ``1``, ``WB``
     - status
     - 0
     - Causes of the owner's last rejection: [13:0] one bit per checker rule (see Checker rules),
       [19:16] layers that failed a layer rule.
   * - 0x01C
     - ``ACTIVE_OWNERS``
     - status
     - 0xFF
     - Active owner of each layer, two bits each, layer 0 in [1:0].
   * - 0x020
     - ``IRQ_STATUS``
     - write 1 to clear
     - 0
     - One bit per source (see Interrupts).
   * - 0x024
     - ``IRQ_ENABLE``
     - immediate
     - 0
     - Enable per source.
   * - 0x028
     - ``QOS``
     - immediate
     - 0x00000F00
     - [3:0] ``NORMAL`` ARQOS, [7:4] ``URGENT`` ARQOS, [11:8] ``WRITE`` AWQOS.
   * - 0x030, 0x034
     - ``UNDERFLOW_COUNT0``, ``1``
     - counter
     - 0
     - Port pixels driven with the underflow color, saturating.
   * - 0x040 to 0x04C
     - ``BUS_ERROR_COUNT0`` to ``3``
     - counter
     - 0
     - Read error events of layer 0 to 3, saturating.
   * - 0x050, 0x054
     - ``CRC_RESULT0``, ``1``
     - status
     - 0
     - Result of the latest frame or field of output k that gave one (see Monitor).
   * - 0x058, 0x05C
     - ``FRAME_COUNT0``, ``1``
     - status
     - 0
     - Frame and field starts of output k, wrapping.
   * - 0x060
     - ``WB_STATUS``
     - write 1 to clear
     - 0
     - [0] busy (read-only), [1] done, [2] overflow, [3] bus error, [4] skipped (see Write-back).
   * - 0x070 to 0x07C
     - ``STARVE_COUNT0`` to ``3``
     - counter
     - 0
     - Starvation events of layer 0 to 3 (see Starvation), saturating.

Output registers
----------------

Output k has its bank at 0x100 + k * 0x80. All are shadow registers.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - 0
     - [0] ``ENABLE``, [1] ``INTERLACED``, [2] ``HSYNC_POL``, [3] ``VSYNC_POL``, [4] ``DE_POL``
       (1 means active high), [5] ``CSC_EN``, [6] ``GAMMA_EN``, [9:8] ``DITHER`` (0 none, 1 to 6 bits,
       2 to 8 bits, 3 to 10 bits).
   * - 0x04
     - ``HTIMING0``
     - 0
     - [15:0] ``HACT``, [31:16] ``HTOTAL``, in pixels.
   * - 0x08
     - ``HTIMING1``
     - 0
     - [15:0] ``HSYNC_START``, [31:16] ``HSYNC_END``, in pixels from the start of the active area.
   * - 0x0C
     - ``VTIMING0``
     - 0
     - [15:0] ``VACT`` (active lines per frame, or per field), [31:16] ``VTOTAL0`` (lines of the frame,
       or of field 0).
   * - 0x10
     - ``VTIMING1``
     - 0
     - [15:0] ``VSYNC_START``, [31:16] ``VSYNC_END``, lines within the frame or field.
   * - 0x14
     - ``VTIMING2``
     - 0
     - [15:0] ``VTOTAL1``, lines of field 1 (interlaced only).
   * - 0x18
     - ``COMMIT_LINE``
     - 0
     - [15:0] frame line of the commit-line event.
   * - 0x1C
     - ``LINE_BUDGET``
     - 0
     - [15:0] core cycles per output line available to a layer.
   * - 0x20
     - ``BG_COLOR``
     - 0
     - [29:20] c0, [19:10] c1, [9:0] c2.
   * - 0x24
     - ``BG_ALPHA``
     - 0xFF
     - [7:0] background alpha.
   * - 0x28
     - ``UNDERFLOW_COLOR``
     - 0
     - [29:0] port value driven on missing pixels, same layout as ``BG_COLOR``.
   * - 0x2C to 0x3C
     - ``CSC_C0`` to ``CSC_C4``
     - identity
     - Output matrix coefficients, two per register, low half first, in the order C00, C01, C02, C10,
       C11, C12, C20, C21, C22 (``CSC_C4`` holds C22 in [15:0]). Reset is the identity (0x1000 on the
       diagonal).
   * - 0x40 to 0x48
     - ``CSC_OFF0`` to ``CSC_OFF2``
     - 0
     - 13-bit signed offsets in [12:0] and [28:16], in the order IN0, IN1, IN2, OUT0, OUT1, OUT2.
   * - 0x4C
     - ``MON_CTRL``
     - 0
     - [0] ``CRC_EN``, [1] ``CRC_CHECK_EN``, [2] ``FREEZE_EN``, [15:8] ``FREEZE_FRAMES``.
   * - 0x50
     - ``CRC_X``
     - 0
     - [15:0] first column, [31:16] column after the last.
   * - 0x54
     - ``CRC_Y``
     - 0
     - [15:0] first line, [31:16] line after the last.
   * - 0x58
     - ``CRC_EXPECT``
     - 0
     - Expected CRC.

Layer registers
---------------

Layer L (0 G0, 1 G1, 2 V0, 3 V1) has its bank at 0x200 + L * 0x80. All are shadow registers. The
graphics layers have offsets 0x00 to 0x40 only, and their ``FORMAT`` bits 10:8 are read-only zero.
``ROTATION`` is writable on every layer.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - 0x00FF0003
     - [1:0] ``OWNER`` (0 output 0, 1 output 1, 2 write-back, 3 none), [3:2] ``ZORDER`` (0 bottom),
       [4] ``FIELD_FETCH``, [6:5] ``ALPHA_MODE`` (0 global, 1 per pixel, 2 combined), [7] ``PREMULT``,
       [8] ``SRC_KEY_EN``, [9] ``DST_KEY_EN``, [23:16] ``GLOBAL_ALPHA``.
   * - 0x04
     - ``FORMAT``
     - 0
     - [4:0] ``FMT`` (see Pixel formats), [8] ``CSC_EN``, [9] ``CHROMA_INTERP`` (0 replicate,
       1 linear), [10] ``SCALE_EN``, [13:12] ``ROTATION`` (0 none, 1 90 degrees, 2 180 degrees, which
       is rejected, 3 270 degrees; see Rotation).
   * - 0x08, 0x0C
     - ``BASE0``, ``BASE1``
     - 0
     - Byte address of the packed or luma plane and of the chroma plane.
   * - 0x10
     - ``PITCH``
     - 0
     - [15:0] ``PITCH0``, [31:16] ``PITCH1``, bytes between rows, or for a rotated layer the distance
       between rows of tiles in units of 128 bytes (see Tiled surfaces).
   * - 0x14
     - ``CROP_POS``
     - 0
     - [15:0] ``CROP_X``, [31:16] ``CROP_Y``, in surface pixels.
   * - 0x18
     - ``CROP_SIZE``
     - 0
     - [15:0] ``CROP_W``, [31:16] ``CROP_H``.
   * - 0x1C
     - ``WIN_POS``
     - 0
     - [15:0] ``WIN_X``, [31:16] ``WIN_Y``, signed screen position of the window's top-left pixel.
   * - 0x20
     - ``WIN_SIZE``
     - 0
     - [15:0] ``WIN_W``, [31:16] ``WIN_H``, window size on screen.
   * - 0x24
     - ``SRC_KEY``
     - 0
     - [23:16] c0, [15:8] c1, [7:0] c2.
   * - 0x28
     - ``DST_KEY``
     - 0
     - Same layout.
   * - 0x2C
     - ``FILL_COLOR``
     - 0
     - [29:0], same layout as ``BG_COLOR``.
   * - 0x30, 0x34
     - ``RING0``, ``RING1``
     - 0
     - [5:0] ``BASE``, [13:8] ``SIZE``, in 2 KB segments of the pixel buffer. ``RING1`` is used by
       two-plane formats only.
   * - 0x38, 0x3C
     - ``THRESH0``, ``THRESH1``
     - 0
     - [7:0] ``LOW``, [15:8] ``HIGH``, [23:16] ``URGENT``, in units of 512 bytes, for ring 0 and 1.
   * - 0x40
     - ``FETCH_BUDGET``
     - 0
     - [19:0] bytes the layer may fetch per output line.
   * - 0x44, 0x48
     - ``HSTEP``, ``VSTEP``
     - 0x10000
     - [18:0] input pixels per output pixel, unsigned with 16 fraction bits.
   * - 0x4C, 0x50
     - ``HPHASE``, ``VPHASE``
     - 0
     - Signed initial position, 16 fraction bits (see Scaler).
   * - 0x54 to 0x64
     - ``CSC_C0`` to ``CSC_C4``
     - identity
     - Layer matrix, same layout as the output's.
   * - 0x68 to 0x70
     - ``CSC_OFF0`` to ``CSC_OFF2``
     - 0
     - Layer offsets, same layout as the output's.
   * - 0x74
     - ``RANGE_MAP``
     - 0
     - [0] ``Y_EN``, [3:1] ``Y_RANGE``, [4] ``UV_EN``, [7:5] ``UV_RANGE``.

Write-back registers
--------------------

Write-back has its bank at 0x400. All are shadow registers except ``START``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - 0
     - [0] ``ENABLE``, [3:1] ``SOURCE`` (0 blender 0, 1 blender 1, 2 to 5 layer 0 to 3), [4] ``CSC_EN``,
       [5] ``SCALE_EN``.
   * - 0x04
     - ``FORMAT``
     - 0
     - [4:0] output format: ARGB8888 (0), RGB565 (5), UYVY (10), YUY2 (11), NV12 (12), NV21 (13) or
       P010 (14).
   * - 0x08, 0x0C, 0x10
     - ``BASE0``, ``BASE1``, ``PITCH``
     - 0
     - As for layers.
   * - 0x14
     - ``OUT_SIZE``
     - 0
     - [15:0] ``OUT_W``, [31:16] ``OUT_H``, pixels written per row and rows per frame or field.
   * - 0x18 to 0x24
     - ``HSTEP``, ``VSTEP``, ``HPHASE``, ``VPHASE``
     - as layers
     - Write-back scaler.
   * - 0x28 to 0x44
     - ``CSC_C0`` to ``CSC_C4``, ``CSC_OFF0`` to ``CSC_OFF2``
     - identity, 0
     - Write-back matrix (RGB to YUV).
   * - 0x48
     - ``IDLE_CYCLES``
     - 0
     - [15:0] core cycles with ``WVALID`` low after the last beat of every write burst.
   * - 0x4C
     - ``START``
     - immediate
     - Writing 1 to [0] starts one frame of every layer owned by write-back, which write-back captures
       when its source is one of them.

Tables
------

Every table has a staging copy, written and read by APB, and an active copy used by the datapath. The
active copy is filled from the staging copy by a sequencer at a commit of the table's owner (see Table
copies).

.. list-table::
   :header-rows: 1

   * - Address
     - Table
     - Entry layout
     - Copied at
   * - 0x1000 + 4i
     - CLUT of G0, i = 0 to 255
     - [23:16] c0, [15:8] c1, [7:0] c2
     - the commit that commits G0's bank
   * - 0x1400 + 4i
     - CLUT of G1
     - as above
     - the commit that commits G1's bank
   * - 0x2000 + 0x40p + 4t
     - V0 scaler, phase p = 0 to 63, horizontal tap t = 0 to 5
     - [9:0] signed coefficient
     - the commit that commits V0's bank
   * - 0x2020 + 0x40p + 4t
     - V0 scaler, vertical tap t = 0 to 3
     - as above
     - as above
   * - 0x3000 ..., 0x4000 ...
     - V1 scaler, write-back scaler
     - as for V0
     - V1's commit, write-back's commit
   * - 0x8000 + 4i, 0x9000 + 4i, 0xA000 + 4i
     - Output 0 gamma, c0, c1, c2, i = 0 to 1023
     - [11:0]
     - output 0's commit
   * - 0xC000 + 4i, 0xD000 + 4i, 0xE000 + 4i
     - Output 1 gamma
     - [11:0]
     - output 1's commit

The other words of a scaler phase block (offsets 0x18, 0x1C and 0x30 to 0x3C) are unmapped. Write-back's
scaler has two active copies: a commit fills the one that the running write-back frame does not use, and
write-back switches copies when it latches its bank at its next frame start.

Commit
======

Owners and GO
-------------

There are three owners: output 0, output 1 and write-back. A layer's ``OWNER`` field names the owner
whose commit copies its bank. Software programs the shadow banks and then writes GO for the owner. The
commit of owner k copies the bank of output k (or of write-back), the bank of every layer whose shadow
``OWNER`` is k, and releases every layer whose active owner is k but whose shadow owner is not k (its
active ``OWNER`` becomes none and its other active fields are unchanged).

The configuration checker
-------------------------

The checker evaluates the shadow set of every owner with GO pending. Its verdict on owner k is ready
``CHECK_LATENCY`` (256) core cycles after the latest of these events: an APB write to any shadow
register of any bank (whatever its strobes, but not a write that completes with ``PSLVERR``), a GO write,
a commit or rejection of any owner, and the end of a core reset. Table writes and ``START`` do not
restart it. A
verdict is good when every rule below holds for owner k's set.

Commit point
------------

The commit point of output k is its commit-line event as it reaches the core (see Events sent to the
core), and no other cycle, while its active ``ENABLE`` is 1 or its port is running. Otherwise every cycle
is a commit point. Every cycle is also a commit point of write-back, once write-back has finished or
abandoned its running frame. At a commit point of owner k with GO pending:

- if the verdict is ready and good, the banks are copied in that cycle, GO clears, the owner's table
  copies start, and ``COMMIT`` is raised when they have ended (see Table copies);
- if the verdict is ready and bad, GO clears, the active banks stay as they were, ``REJECT_CAUSEk`` is
  updated and ``REJECT`` is raised;
- if the verdict is not ready, nothing happens, and GO stays pending for the next commit point.

While the active ``ENABLE`` is 1, the port's state plays no part, so a port start or a port reset never
moves the commit point. The active ``ENABLE`` changes only at a commit of the output and at a core reset,
so you can tell from your own writes and the commits you have seen when this holds. The port's running
level matters only while the active ``ENABLE`` is 0, that is after a core reset while the port still runs
on its kept settings, and after a disabling commit until the port has become idle. The core sees a change
of the level within 16 port clocks plus 16 core clocks (``COMMIT_STATUS`` [13:12]), and a GO whose verdict
turns ready within that span of a change may meet either kind of commit point. The cases in which a port
starts or stops work out as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Enabling commit (active ``ENABLE`` 0, shadow 1)
     - Takes place in the cycle the verdict turns ready. From the next cycle only commit-line events are
       commit points. The first is the one the port sends when it starts at its commit line, so a GO
       pending after the enabling commit commits there at the earliest, and the first frame start follows
       that event.
   * - Reset of port k while its active bank is enabled
     - No commit-line event comes while the port is held, so GO stays pending, however long the reset
       lasts. After the reset the core resends the active settings, the port starts at its commit line,
       and a GO whose verdict is ready by then commits at that first event. A core reset clears GO.
   * - Disabling commit (active ``ENABLE`` 1, shadow 0)
     - Takes place at a commit-line event, and the port becomes idle at the end of that line. From the
       cycle in which the core sees the port idle, every cycle is a commit point, so a later GO commits as
       soon as its verdict is ready and the core has seen the port idle.
   * - Core reset
     - Every active bank becomes disabled and GO clears. A port that still runs on its kept settings
       keeps the commit point at its commit-line events, so the first commit of its output comes at the
       kept commit line and the port loads the new settings at the end of that line. The output of an
       idle port commits as soon as its verdict is ready.
   * - Write-back
     - Commits in the cycle its verdict turns ready, or in the first cycle after that in which write-back
       has finished or abandoned its running frame.

Outcome when requests meet
--------------------------

- A shadow write or a GO write in the cycle of a commit point is not part of that commit. The commit
  copies the values from before the write. A GO written in that cycle stays pending, and the write
  restarts the checker, so it commits at the next commit point at the earliest.
- A shadow write after GO restarts the checker. The commit then takes the new value if the verdict is
  ready by the commit point.
- A layer moved between owners: the checker rejects a commit of owner k that includes a layer whose
  active owner is another owner. Software first commits the old owner with the layer's ``OWNER`` set
  to none (or to k, which releases it), then commits k.
- Two owners programming overlapping buffer ranges: the rule on rings below rejects the second one.
  If both are pending, each is checked against the other's pending set, so both are rejected.
- Commits of two owners in the same cycle are both carried out. Each was checked against the other's
  pending set.
- An interrupt event in the cycle of a write 1 to clear its bit leaves the bit set. A counter event in the
  cycle of a clearing write is counted after the clear.
- The start of field 1 in interlaced mode never commits.

Table copies
------------

A commit of owner k covers the gamma table of output k (for an output), write-back's scaler (for
write-back), and the CLUT or scaler table of every layer whose shadow ``OWNER`` is k. Of these it copies:

- every table whose staging copy has been written since its last copy started, including a write that
  completes in the cycle of the commit;
- every table that has not been copied since the end of a core reset;
- every table whose copy is still running in the cycle of the commit, which restarts from entry 0;
- write-back's scaler at every write-back commit.

Any other table's active copy already equals its staging copy, so the commit leaves it alone.

All copies of a commit in cycle c start together and run side by side, each in cycles c + 1 to c + L with
L given below. A copy belongs to the owner whose commit started it last, so a restarted copy belongs to
the new commit's owner from then on. A commit of one owner never waits for or changes the copies of
another, except that it restarts the copy of a table that has just moved into its set.

.. list-table::
   :header-rows: 1

   * - Table
     - L (core cycles)
   * - CLUT
     - 256
   * - Scaler table (V0, V1 and write-back)
     - 641
   * - Gamma table
     - 1,024 (``TABLE_COPY_MAX``, the longest)

``COMMIT`` of owner k is raised in cycle d + 1, where d is the first cycle after the commit in which no
copy belonging to owner k runs. A commit that starts no copy while none of its owner's copies runs
therefore raises it in cycle c + 2. A second commit of the same owner that comes while copies belonging to
the owner still run shares its ``COMMIT`` with the first. The frame start that follows an event of output
k in cycle e (see Frame start) comes in cycle d + 1, where d is the first cycle after e in which no copy
belonging to output k runs, so it comes in cycle e + 2 when none runs. Events whose frame starts would
come in the same cycle share one frame start, with the parity of the later event.

An APB access to a staging table whose copy is running is held (``PREADY`` low) until the copy has ended
and then completes normally. A held write is not part of the copy that was running. It sets the table's
written state, so the next commit of the owner copies the table again.

Checker rules
-------------

Rule numbers are the bit positions in ``REJECT_CAUSEk``. Rules 0 and 1 apply to an output owner whose
shadow ``ENABLE`` is 1. The layer rules apply to every layer whose shadow ``OWNER`` is k. A layer is
*enabled* when its ``OWNER`` is not none, and a plane is *used* when its layer is enabled and the layer's
format has that plane. An invisible layer fetches no bytes and has no line work, so it always passes rules
6 and 7.

.. list-table::
   :header-rows: 1

   * - Bit
     - Rule
     - Holds when
   * - 0
     - Timing
     - ``HACT``, ``HTOTAL``, ``HSYNC_START`` and ``HSYNC_END`` are even; 2 <= ``HACT`` <= 3840;
       ``HTOTAL`` >= max(``HACT`` + 2, 128); ``HACT`` <= ``HSYNC_START`` < ``HSYNC_END`` <= ``HTOTAL``;
       1 <= ``VACT`` < ``VTOTAL0``; ``VSYNC_START`` < ``VSYNC_END`` <= ``VTOTAL0``; when interlaced,
       ``VACT`` < ``VTOTAL1`` and ``HTOTAL`` is a multiple of 4; ``HACT``/2 <= ``LINE_BUDGET``.
   * - 1
     - Commit line
     - Progressive: ``VACT`` <= C <= ``VTOTAL0`` - 4. Interlaced: ``VTOTAL0`` + ``VACT`` <= C <=
       ``VTOTAL0`` + ``VTOTAL1`` - 4 and C - ``VTOTAL1`` >= ``VACT``.
   * - 2
     - Format
     - ``FMT`` is a defined code; graphics layers take the RGB formats and INDEX8; video layers take
       every format except INDEX8; ``FIELD_FETCH`` is not combined with NV12, NV21 or P010.
   * - 3
     - Scale
     - Scaling only on video layers; with ``SCALE_EN``, ``HSTEP`` and ``VSTEP`` lie in [0x1000,
       0x40000] (scale ratios 1/4 to 16); without it, ``WIN_W`` = ``CROP_W`` and ``WIN_H`` =
       ``CROP_H`` (for a rotated layer ``WIN_W`` = ``CROP_H`` and ``WIN_H`` = ``CROP_W``, the size of the
       rotated image); ``FIELD_FETCH`` is not combined with ``SCALE_EN``.
   * - 4
     - Pitch
     - For each used plane, the plane's bytes from the row start to the end of the crop fit in the
       pitch (see Pixel formats for the byte ranges). For a rotated layer, the pitch holds the tiles up
       to the crop's last column: ``PITCHp`` >= floor(x_max / 2) + 1, where x_max is ``CROP_X`` + n_c - 1
       for plane 0 and floor((``CROP_X`` + n_c - 1) / 2) for plane 1 (n_c as in Rotated image).
   * - 5
     - Alignment
     - Each used plane's base and pitch are multiples of 32. For a rotated layer, each used plane's
       base is a multiple of 128, and its pitch, which counts 128-byte units, has no alignment rule.
   * - 6
     - Fetch budget
     - The bytes fetched per output line (see Fetch) do not exceed ``FETCH_BUDGET``. For a rotated
       layer these are 64 x (``tiles`` of plane 0 x R0 + ``tiles`` of plane 1 x R1), half a strip per
       line read, with Rn as in Fetch, and 128 x ``tiles`` of plane 0 with ``FIELD_FETCH``.
   * - 7
     - Line work
     - The layer's core cycles per output line do not exceed the owner output's ``LINE_BUDGET``.
       Graphics: ceil(src_w / 2). Video: max(ceil(src_w / G) * R, ceil(vis_w / 2)) where
       R = ceil(``VSTEP`` / 2^16) with scaling and 1 without, and G = 4 for the formats of three or
       four bytes per pixel (the ARGB8888 orders, RGB888, ARGB2101010) and 8 for the others, since
       the buffer delivers at most 64 bytes per four cycles to one plane. For a rotated layer, src_w
       is replaced by ``tiles`` x T of plane 0, the pixels that a pass reads. Not applied to
       write-back's layers.
   * - 8
     - Window
     - ``CROP_W``, ``CROP_H``, ``WIN_W``, ``WIN_H`` >= 1; ``CROP_W`` <= 3840; ``CROP_X`` + ``CROP_W``
       and ``CROP_Y`` + ``CROP_H`` (``CROP_Y`` + 2 x ``CROP_H`` with ``FIELD_FETCH``, also on a rotated
       layer) <= 65535; ``WIN_X`` + ``WIN_W`` and ``WIN_Y`` + ``WIN_H`` <= 32767.
       For a rotated layer, ``CROP_H`` <= 3840 in place of ``CROP_W`` <= 3840, and ``CROP_X`` + n_c
       <= 65535 in place of ``CROP_X`` + ``CROP_W`` <= 65535.
   * - 9
     - Ownership
     - The layer's active owner is k or none, and no two layers of the set have the same ``ZORDER``.
   * - 10
     - Rings
     - Each used ring has ``SIZE`` >= 1 and ``BASE`` + ``SIZE`` <= 48; the used rings of the set are
       disjoint; each is disjoint from every used ring of the layers in the other owners' active sets
       (active owner j) and pending sets (shadow owner j with GO j pending).
   * - 11
     - Thresholds
     - For each used ring, ``LOW`` <= ``HIGH`` and ``HIGH`` <= 4 * ``SIZE``; ``URGENT`` <= ``LOW``.
   * - 12
     - Rotation
     - ``ROTATION`` is not 2, and a rotated layer's ``FMT`` is not RGB888, UYVY or YUY2.
   * - 13
     - Strips
     - Each used ring of a rotated layer holds two strips: ``SIZE`` x 2048 >= 2 x 128 x ``tiles`` of
       its plane (see Strip walk).

A layer whose shadow ``OWNER`` is none is not checked. A layer with an undefined ``FMT`` uses no plane, so it
passes the rules on planes and budgets (4 to 7, 10, 11 and 13) and fails rule 2. The other rules apply as
usual. A layer with ``ROTATION`` 2 fails rule 12 and is otherwise checked as an unrotated
layer. A rotated layer that is not visible, or whose format cannot be rotated, has no strips, so it passes
rules 6, 7 and 13.
Write-back's own rules (source, format, size,
alignment) use bits 0 to 5 with the meanings given under Write-back.

Derived values
--------------

With each verdict the checker computes, for every layer of the set, the values that its active bank
carries in addition to the registers. All positions are in screen pixels of the owner's active area
(width ``HACT``, height ``VACT``), or of write-back's input for write-back's layers, where the area is
the window itself.

- Crop of the image: for a rotated layer, the values below use the crop of the rotated image
  (``VCROP_X``, ``VCROP_Y``, ``VCROP_W``, ``VCROP_H``, see Rotated image) wherever they name ``CROP_X``,
  ``CROP_Y``, ``CROP_W`` and ``CROP_H``. For other layers the two crops are equal. The checker also
  derives the strip walk of each used plane of a rotated layer (see Strip walk).
- Visible window: ``vis_x0`` = max(``WIN_X``, 0), ``vis_x1`` = min(``WIN_X`` + ``WIN_W``, ``HACT``),
  and the same vertically. The layer is visible (``vis``) when ``vis_x0`` < ``vis_x1`` and ``vis_y0``
  < ``vis_y1``. An invisible layer fetches nothing and contributes nothing.
- First visible window column j0 = ``vis_x0`` - ``WIN_X`` and last j1 = ``vis_x1`` - ``WIN_X`` - 1, and
  rows i0, i1 likewise.
- Without scaling: ``src_x`` = ``CROP_X`` + j0, ``src_w`` = j1 - j0 + 1, and the same vertically,
  except that with ``FIELD_FETCH`` ``src_y`` = ``CROP_Y`` + 2 i0.
- With scaling: the horizontal position of window column j is P(j) = ``HPHASE`` + j * ``HSTEP``. The
  first source column needed is a = max(0, floor(P(j0)) - 2) and the last is b = min(``CROP_W`` - 1,
  floor(P(j1)) + 3), relative to the crop. Then ``src_x`` = ``CROP_X`` + a, ``src_w`` = b - a + 1 and
  ``src_hphase`` = P(j0) - a * 2^16. Vertically with taps from floor - 1 to floor + 2, which gives
  ``src_y``, ``src_h`` and ``src_vphase``. If a > b the layer is not visible.

The layer's pipeline then works on the source rectangle (``src_x``, ``src_y``, ``src_w``, ``src_h``)
and produces exactly (``vis_x1`` - ``vis_x0``) x (``vis_y1`` - ``vis_y0``) pixels per frame or field.

Frame start
-----------

The frame start of output k follows every commit-line event of that output, whether or not a commit
happened, once no table copy of output k is running (see Table copies for the cycle). In interlaced mode
the field-1 start is a second frame start with parity 1. At a frame start every layer whose active owner
is k, the blender, post and the port writer of output k abandon whatever remains of the previous frame
and start the new frame or field from the active banks. Each such layer's epoch advances and its rings are emptied.
A commit that disables a layer, changes its owner or changes its rings also advances its epoch and empties
its rings in the cycle of the commit. Therefore a frame is always composed from one active set.

Lead of the commit line
~~~~~~~~~~~~~~~~~~~~~~~

The first line of a frame is shown only if its data has arrived by its first active pair (see Output data
and underflow), and the port writer sends a line to the port only once the whole line is composed. The
time from the commit line to the first active line, the lead, must therefore cover the crossing of the
event, the table copies of the commit, the fetch of the source rows that the first line needs and the
composition of that line. The rule below is sufficient for this, and where it holds the frame that follows
the event shows no underflow pixel. It is a rule for software. The checker does not test it, because the
rule depends on the memory's latency, which the hardware does not know, and a commit that breaks it can
show underflow pixels in the frame that it starts.

In a progressive frame the lead is (``VTOTAL0`` - ``COMMIT_LINE``) x ``LINE_BUDGET`` core cycles, which
requires ``LINE_BUDGET`` to be no more than the core cycles of one line (``HTOTAL``/2 port clocks). In
interlaced mode the commit line lies in field 1's blanking and field 0 follows it, so the lead is
(``VTOTAL0`` + ``VTOTAL1`` - ``COMMIT_LINE``) x ``LINE_BUDGET``. The field-1 start, at frame line
``COMMIT_LINE`` - ``VTOTAL1`` of field 0, has the same number of lines before field 1's first active line.
Use the committed values. When a commit changes ``HTOTAL``, the commit line itself still runs at the old
length (see Loading new settings), so count that line at the old length.

The rule is

  lead >= T_event + T_copy + T_mem + max over L of (T_data(L) + T_first(L)) + T_compose

in core cycles, where L runs over the visible layers whose active owner is the output. Every frame start
follows an event, so the rule applies to every frame and field, with T_copy = 2 where no copy runs.

The first output line of a layer needs row 0 of its source rectangle, or rows 0 to m_0 of a scaled layer,
with m_0 as under Scaler throughput and floor(``VSTEP`` / 2) added to the position in field 1 (up to four
rows, six in field 1). A 4:2:0 chroma plane needs chroma rows floor(``src_y`` / 2) to floor((``src_y`` +
m + 1) / 2), at most rmax, where m is the last luma row needed (m_0, or 0 without scaling). For each used
plane p of the output's layers, n_p is the number of bursts of these rows (see Fetch) and B_p = 32 x their
beats. For a rotated plane these rows are lines, and n_p counts the tiles of the strips that hold them. B_L is the sum of B_p over the planes of layer L, and n is the largest n_p of the output.

The rule needs B_p <= ``URGENT`` x 512 for every used plane p of the output. The fetch serves urgent
planes first, and such a plane stays urgent until its first line's bytes have arrived. A plane with
a lower ``URGENT`` level stops being urgent earlier and then waits while any plane of any owner is urgent,
for as long as that lasts, so no lead is sufficient for it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Term
     - Value
   * - T_event
     - 16 port clocks plus 16 core clocks, the longest crossing of the event to the core
   * - T_copy
     - L_c + 2, where L_c is the number of cycles from the event to the last cycle of the copies belonging
       to the output (L from Table copies for a copy that the commit starts or restarts), or 2 when no
       such copy runs
   * - T_mem
     - r x (T_issue + L_mem), plus L_mem when a layer of the output still has bursts of an older epoch
       outstanding at the frame start (after a hit, after a commit that moved or re-ringed it, or for a
       scaled layer that still takes rows after its last tap row), since such a layer issues nothing
       until they have returned, and plus L_mem when the turns of T_issue and the bursts outstanding at
       the frame start add up to more than ``AXI_MAX_READS``, since the last turns then wait for bursts
       to retire
   * - r
     - the largest ceil(B_p / (``HIGH`` x 512)) over the output's planes. A plane requests up to ``HIGH``
       x 512 bytes and asks for the rest only once its layer has drained the ring below ``LOW``, so each further
       ``HIGH`` x 512 bytes of the first line costs another round trip.
   * - T_issue
     - the turns, that is the sum over every used plane of every enabled layer, of any owner, of min(n, 4
       x ``HIGH`` + 1). The fetch issues at most one AR per cycle, in turn among the urgent planes, and a
       plane has at most 4 x ``HIGH`` + 1 bursts reserved. Cycles in which the memory holds ``ARREADY``
       low add to it.
   * - T_data(L)
     - ceil(B_ahead(L) / B_mem) + max(ceil(B_L / B_mem), T_rows(L)), where B_ahead(L) is 128 bytes for
       each turn of the planes of every other layer. This is the time in which the layer has taken its
       rows if the memory returns its bytes after those of every other turn.
   * - T_rows(L)
     - (m_0 + 1) x ceil(``src_w`` / G) for a scaled layer (G as in rule 7, and ``src_w`` replaced by
       ``tiles`` x T of plane 0 for a rotated layer, as in rule 7), which takes these rows before it ends
       its first output row; 0 for other layers, which take their row as they emit it
   * - T_first(L)
     - 32 for a scaled layer: its first output beat within 24 cycles of the starting beat and 8 for the
       row (see Scaler throughput); 0 for other layers
   * - T_compose
     - ceil(``HACT`` / 2) + P_out, the blender's two pixels per cycle over the whole line
   * - P_out
     - 64 core cycles plus 8 port clocks, which the design guarantees from a layer's buffer read
       through the layer, the blender, post and the port writer to the line's header at the head of the
       port's FIFO

Two terms belong to the system and not to the design, so you must take them from the memory system that
the block is built into:

- L_mem, the longest time from the cycle in which the fetch offers a burst's AR to the burst's last beat,
  with the bursts outstanding at the frame start ahead of it;
- B_mem, the bytes per core cycle, at most 32, at which the memory returns read data to the block once the
  first burst has arrived.

A stall of the memory that can fall within the lead adds its length to L_mem. Where the rule fails only
because of T_copy, the frames after the one that the commit starts have no copy to wait for and meet it,
except that the first of them adds L_mem to T_mem when the frame start that waited for the copies came
less than L_mem before the next commit-line event, since that frame's first bursts are then still
outstanding.

Timing
======

Horizontal values are in pixels and the port runs two pixels per clock, so the timing generator counts
pixel pairs h = 0 to ``HTOTAL``/2 - 1 and lines v. A line starts with its active area. Pair h of line v
is active when h < ``HACT``/2 and v < ``VACT``. ``HSYNC`` is asserted while ``HSYNC_START``/2 <= h <
``HSYNC_END``/2. ``DE`` is asserted on active pairs. Polarity bits set the asserted level; an inactive
sync or data enable drives the other level. On inactive pairs ``o_vp_data`` is 0.

``VSYNC`` is asserted over a range of positions counted in pairs from the start of the frame or field,
q = v * ``HTOTAL``/2 + h. It is asserted while ``VSYNC_START`` * ``HTOTAL``/2 + s <= q < ``VSYNC_END``
* ``HTOTAL``/2 + s, where s = ``HSYNC_START``/2 in a progressive frame and in field 0, and s =
``HSYNC_START``/2 + ``HTOTAL``/4 in field 1 (the half-line offset). Positions at or past the end of the
field wrap into the next field's count.

Progressive mode
----------------

Frame lines run from 0 to ``VTOTAL0`` - 1. Lines 0 to ``VACT`` - 1 are active.

Interlaced mode
---------------

A frame is field 0 (lines 0 to ``VTOTAL0`` - 1) then field 1 (lines 0 to ``VTOTAL1`` - 1), each with
``VACT`` active lines at its start. The frame line of field 1's line v is ``VTOTAL0`` + v. Totals may be
odd and may differ (for example 562 and 563). ``o_vp_field`` is 1 during field 1.

Events sent to the core
-----------------------

At pair 0 of frame line ``COMMIT_LINE`` the port sends a commit-line event. In interlaced mode it also
sends a field-1 start at pair 0 of frame line ``COMMIT_LINE`` - ``VTOTAL1``, which lies in field 0's
blanking.

Loading new settings
--------------------

A commit of output k sends the committed port settings (timing, polarities, ``UNDERFLOW_COLOR`` and the
monitor settings) to port k. The port loads them at the end of the commit line, and the next line is
frame line ``COMMIT_LINE`` + 1 of the new settings. Therefore the frame that the commit starts uses the
new settings on the port too. The transfer takes fewer than 16 port clocks plus 16 core clocks, which
the minimum ``HTOTAL`` covers. If settings reach a running port later than the end of the commit line,
the port loads them at the end of the line in which they arrive, with the same rule. That can happen only
when a commit meets the change of the port's running level as the core sees it (see Commit point).
Settings that arrive before earlier ones have been loaded replace them.

A commit-line or field-1 event reaches the core within 16 port clocks plus 16 core clocks. After a port
reset, the resent settings arrive within 48 port clocks plus 48 core clocks of the end of the reset. An
event that cannot be sent within 8 pairs of pair 0 of its line (possible only around a reset) is dropped,
so late settings never repeat a line.

Settings with ``ENABLE`` 0 make the port idle at the end of the commit line. A port is running from the
time it loads enabled settings until it is reset or loads disabled settings. None of the frame that a
disabling commit starts is shown, whatever its ``HACT``.

Output data and underflow
-------------------------

The core composes each active line of a frame or field and sends it to the port through an output
buffer of two lines and a FIFO. The port never waits for data. A line is displayed from the FIFO only if
its data has arrived by its first active pair. If the data of a line runs out during the line, the rest of
the line is driven with ``UNDERFLOW_COLOR``, and late data of that line is discarded. An active line
therefore shows a prefix of its composed pixels followed by underflow pixels, and either part may be
empty. Every underflow pixel is counted in ``UNDERFLOW_COUNTk``. A core that falls behind loses only the
lines it could not deliver and resumes with the next whole line.

Pixel formats
=============

Every component is expanded to ``COMP_W`` (12) bits by replicating its most significant bits: an n-bit
value v becomes the 12-bit value whose top n bits are v, followed by the top bits of v repeated as needed
(8 bits: {v, v[7:4]}; 10 bits: {v, v[9:8]}; 5 bits: {v, v, v[4:3]}; 6 bits: {v, v}; 4 bits: {v, v, v};
2 bits: v repeated six times; 1 bit: v repeated twelve times). A format without alpha gives alpha 4095.
Multi-byte values are little-endian.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Bytes per pixel
     - Layout
   * - 0
     - ARGB8888
     - 4
     - 32-bit word, A [31:24], R [23:16], G [15:8], B [7:0].
   * - 1
     - ABGR8888
     - 4
     - A [31:24], B [23:16], G [15:8], R [7:0].
   * - 2
     - RGBA8888
     - 4
     - R [31:24], G [23:16], B [15:8], A [7:0].
   * - 3
     - BGRA8888
     - 4
     - B [31:24], G [23:16], R [15:8], A [7:0].
   * - 4
     - RGB888
     - 3
     - 24-bit value, R [23:16], G [15:8], B [7:0] (bytes B, G, R in memory).
   * - 5
     - RGB565
     - 2
     - R [15:11], G [10:5], B [4:0].
   * - 6
     - ARGB1555
     - 2
     - A [15], R [14:10], G [9:5], B [4:0].
   * - 7
     - ARGB4444
     - 2
     - A [15:12], R [11:8], G [7:4], B [3:0].
   * - 8
     - ARGB2101010
     - 4
     - A [31:30], R [29:20], G [19:10], B [9:0].
   * - 9
     - INDEX8
     - 1
     - Index into the layer's CLUT, whose entry gives R, G and B of 8 bits; alpha 4095.
   * - 10
     - UYVY
     - 2
     - Pixel pair in 4 bytes: Cb, Y0, Cr, Y1.
   * - 11
     - YUY2
     - 2
     - Pixel pair in 4 bytes: Y0, Cb, Y1, Cr.
   * - 12
     - NV12
     - 1 + chroma
     - Luma plane of bytes; chroma plane of byte pairs Cb, Cr, one pair per 2x2 pixels.
   * - 13
     - NV21
     - 1 + chroma
     - As NV12 with the pair Cr, Cb.
   * - 14
     - P010
     - 2 + chroma
     - As NV12 with 16-bit samples whose value is in [15:6]; chroma pairs of two 16-bit samples.

Components map to the pixel as c0 = R or Cr, c1 = G or Y, c2 = B or Cb. ``PREMULT`` marks the layer's
color as premultiplied by its alpha and is carried with the pixels.

Byte ranges of a row
--------------------

For a surface row y of plane 0, the row starts at ``BASE0`` + y * ``PITCH0``. The bytes that a layer
needs from it, for source columns ``src_x`` to ``src_x`` + ``src_w`` - 1, are:

- packed RGB and INDEX8: from ``src_x`` * bpp, ``src_w`` * bpp bytes;
- UYVY and YUY2: the pixel pairs that hold chroma samples cs0 to cs1 (below), 4 bytes each;
- NV12, NV21, P010 luma: from ``src_x`` * s, ``src_w`` * s bytes (s = 1, or 2 for P010);
- NV12, NV21, P010 chroma, in plane 1 row c (starting at ``BASE1`` + c * ``PITCH1``): chroma samples cs0
  to cs1, 2 s bytes each.

The chroma samples are cs0 = floor(``src_x``/2) and cs1 = min(floor((``src_x`` + ``src_w``)/2),
floor((``CROP_X`` + ``CROP_W`` - 1)/2)), so the sample after the last pixel is included when it lies in
the crop. The 4:2:0 chroma rows are cr0 = floor(``src_y``/2) to cr1 = min(floor((``src_y`` +
``src_h``)/2), floor((``CROP_Y`` + ``CROP_H`` - 1)/2)). With ``FIELD_FETCH`` the layer reads row
``src_y`` + 2r + parity for its row r (parity of the field being composed, 0 on a progressive output), and
its crop spans 2 ``CROP_H`` surface rows from ``CROP_Y`` for the pitch rule and the surface window.

The pitch rule of the checker requires the end of these ranges, computed for the whole crop, to lie within
the pitch. For odd crop origins and odd widths nothing else changes: the layer fetches the beats that hold
the bytes above and drops the leading and trailing bytes.

Chroma upsampling
-----------------

YUV formats are upsampled to 4:4:4 on 12-bit expanded samples, before scaling. Chroma is co-sited with
the even luma columns and, for 4:2:0, with the even luma rows. Let C[r][s] be the chroma sample of chroma
row r and sample s, smax = floor((``CROP_X`` + ``CROP_W`` - 1)/2) and rmax = floor((``CROP_Y`` +
``CROP_H`` - 1)/2). For a rotated layer these and every other position of this section are those of the
rotated image, with ``VCROP_X`` to ``VCROP_H`` in place of ``CROP_X`` to ``CROP_H`` (see Rotated image). For pixel (x, y) of the surface:

- replication (``CHROMA_INTERP`` 0): C[floor(y/2)][floor(x/2)] (4:2:2 formats: row y);
- linear (``CHROMA_INTERP`` 1): first vertically, V[s] = C[y/2][s] for even y and (C[(y-1)/2][s] +
  C[min((y+1)/2, rmax)][s] + 1) >> 1 for odd y (4:2:2 formats skip this step); then horizontally,
  V[x/2] for even x and (V[(x-1)/2] + V[min((x+1)/2, smax)] + 1) >> 1 for odd x.

Rotation
========

Every layer can be rotated clockwise by 90 or by 270 degrees (``ROTATION`` 1 or 3). A rotated layer
reads a tiled surface, and an unrotated layer reads a linear one: a linear surface cannot be rotated,
and a tiled surface cannot be shown unrotated. ``ROTATION`` 2 (180 degrees) is rejected. Rotation
belongs to the layer's source, so scaling, the window, blending, post-processing, the ports and
write-back see an ordinary image, and write-back can store a rotated layer.

RGB888, UYVY and YUY2 cannot be rotated. Every other format can, INDEX8 through its CLUT and NV12, NV21
and P010 with their chroma plane.

Tiled surfaces
--------------

A plane of a tiled surface is stored in tiles of 128 bytes. A tile covers two columns of the plane and
T rows, and holds its left column in its first 64 bytes and its right column in its last 64 bytes,
each as T consecutive elements from the top row down. An element is e bytes:

.. list-table::
   :header-rows: 1

   * - Plane
     - Element
     - e
     - T
   * - ARGB8888 orders, ARGB2101010
     - pixel
     - 4
     - 16
   * - RGB565, ARGB1555, ARGB4444, P010 luma
     - pixel
     - 2
     - 32
   * - INDEX8, NV12 and NV21 luma
     - pixel
     - 1
     - 64
   * - NV12 and NV21 chroma
     - Cb, Cr pair (Cr, Cb for NV21)
     - 2
     - 32
   * - P010 chroma
     - pair of two 16-bit samples
     - 4
     - 16

Tiles are stored row of tiles by row of tiles. Element (x, y) of plane p, in column x and row y of the
plane (for a chroma plane, chroma sample x of chroma row y), is at byte

  ``BASEp`` + floor(y / T) x 128 x ``PITCHp`` + floor(x / 2) x 128 + (x mod 2) x 64 + (y mod T) x e

where each element keeps the byte layout of its format (see Pixel formats). Tile (tx, ty) therefore
starts at ``BASEp`` + (ty x ``PITCHp`` + tx) x 128. The base is a multiple of 128 (rule 5), and the pitch
of a tiled plane counts 128-byte units, so a row of tiles can be up to 65,535 tiles (8 MB) long.

Rotated image
-------------

A rotated layer shows a *rotated image* R, which is an ordinary linear surface as far as every later step
is concerned. R has the crop (``VCROP_X``, ``VCROP_Y``, ``VCROP_W``, ``VCROP_H``) given below, and every
other field of the layer (window, scaling, phases, ``FIELD_FETCH``, keys) applies to R exactly as it
applies to the surface of an unrotated layer. The derived values, the chroma upsampling, the scaler and
the output stage therefore work on R's rows and columns. A row of R is called a *line*, and a column of
R a *sample position*.

Let n_c = ``CROP_W``, or 2 x ``CROP_W`` with ``FIELD_FETCH``, be the number of surface columns the crop
spans. ``VCROP_W`` = ``CROP_H`` and ``VCROP_H`` = ``CROP_W``. The other values, and the surface pixel (x,
y) that gives pixel (X, Y) of R, are:

.. list-table::
   :header-rows: 1

   * - Value
     - 90 degrees
     - 270 degrees
   * - Constant
     - C = y_b rounded up to an odd number, y_b = ``CROP_Y`` + ``CROP_H`` - 1
     - C' = x_r rounded up to an odd number, x_r = ``CROP_X`` + n_c - 1
   * - ``VCROP_X``
     - C - y_b
     - ``CROP_Y`` mod 2
   * - ``VCROP_Y``
     - ``CROP_X`` mod 2
     - C' - x_r
   * - Surface column x
     - Y + ``CROP_X`` - ``VCROP_Y``
     - C' - Y
   * - Surface row y
     - C - X
     - X + ``CROP_Y`` - ``VCROP_X``

For 90 degrees, line j of the crop is surface column ``CROP_X`` + j read from the crop's bottom row to
its top row. For 270 degrees, line j is surface column x_r - j read from the top row to the bottom row.
The offsets ``VCROP_X`` and ``VCROP_Y`` (0 or 1) keep every pair of surface columns or rows that shares
a chroma sample on an even and odd coordinate of R.

For the 4:2:0 formats, chroma sample s of chroma row q of R covers the pixels of R with X in {2s, 2s +
1} and Y in {2q, 2q + 1}. It is the chroma element of the surface at:

.. list-table::
   :header-rows: 1

   * - Rotation
     - Chroma sample (column of the chroma plane)
     - Chroma row
   * - 90 degrees
     - floor(``CROP_X`` / 2) + q
     - (C - 1) / 2 - s
   * - 270 degrees
     - (C' - 1) / 2 - q
     - floor(``CROP_Y`` / 2) + s

Chroma upsampling (see Chroma upsampling) then runs on R's samples, vertically across lines and then
horizontally along each line. Note that this places the chroma of a rotated layer on the first pixel of
each pair in R's own order. For 270 degrees that is the surface's even rows and odd columns, and for 90
degrees the surface's odd rows and even columns, so with ``CHROMA_INTERP`` 1 a rotated image can differ
from a rotation of the unrotated image by up to half a pixel of chroma position.

Strip walk
----------

The lines that plane p of a rotated layer needs, and the sample positions along them, come from the
derived values of R (see Derived values and Byte ranges of a row, computed on R):

- plane 0: lines ``src_y`` to ``src_y`` + N - 1, with N = ``src_h``, or 2 x ``src_h`` with
  ``FIELD_FETCH``; sample positions ``src_x`` to ``src_x`` + ``src_w`` - 1;
- plane 1 (chroma): chroma lines cr0 to cr1, N = cr1 - cr0 + 1; chroma samples cs0 to cs1.

Each line of plane p is a column of the plane: line l is column l + F (90 degrees) or G - l (270
degrees), and sample position k is row H - k (90 degrees) or k + E (270 degrees), with

.. list-table::
   :header-rows: 1

   * - Plane
     - F
     - G
     - H
     - E
   * - 0
     - ``CROP_X`` - ``VCROP_Y``
     - C'
     - C
     - ``CROP_Y`` - ``VCROP_X``
   * - 1
     - floor(``CROP_X`` / 2)
     - (C' - 1) / 2
     - (C - 1) / 2
     - floor(``CROP_Y`` / 2)

A *strip* is one column of tiles (two columns of the plane). The fetch walks the strips that hold the
plane's lines in line order, left to right for 90 degrees and right to left for 270 degrees. Within each
strip it walks the tiles that hold the sample positions in sample order, bottom to top for 90 degrees
and top to bottom for 270 degrees, and reads each tile as one burst of four beats. Every strip of a
frame has the same tile rows. With first and last line l0 and l1 and first and last sample position k0
and k1, the checker derives for each used plane:

.. list-table::
   :header-rows: 1

   * - Value
     - Meaning
   * - ``strip_first``, ``strips``
     - tile column of the first strip walked (the strip of line l0), and the number of strips from it to
       the strip of line l1
   * - ``tile_first``, ``tiles``
     - tile row of the first tile walked in each strip (the tile of sample position k0), and the number of
       tiles from it to the tile of k1
   * - ``line_first``
     - 0 when line l0 is the first column of its strip in walk order, 1 when it is the second
   * - ``lines``
     - N
   * - ``head``
     - bytes of the first tile's column that come before sample position k0 in sample order:
       (T - 1 - (y0 mod T)) x e for 90 degrees and (y0 mod T) x e for 270 degrees, where y0 is the row of
       k0
   * - ``tail``
     - bytes of the last tile's column that come after sample position k1 in sample order:
       (y1 mod T) x e for 90 degrees and (T - 1 - (y1 mod T)) x e for 270 degrees, where y1 is the row of k1

A strip therefore takes ``tiles`` x 128 bytes. The fetch issues the tiles of the first strip before
those of the second, and so on. The rules of Fetch and Errors and containment hold for every burst (one
``ARID`` per layer, ``AXI_MAX_READS``, reservation at issue, errors), and a tile is fetched whole even
where only part of it is needed.

Passes
------

The tiles of a strip arrive in the plane's ring in walk order. The buffer hands the layer one line at a
time, as a *pass* over the line's strip: the pass of a line reads, from each tile of the strip in walk
order, the 64 bytes of the line's column. For 90 degrees it reverses the order of the e-byte elements
within those 64 bytes, so that in both directions the elements follow sample order. The ``head`` bytes
before the first sample and the ``tail`` bytes after the last one are skipped, and the layer unpacks the
line as it unpacks a row of a linear surface.

A line is *needed* in a frame or field when it lies in the plane's range and, with ``FIELD_FETCH``, its
index from l0 has the parity of the field being composed (0 on a progressive output). Without
``FIELD_FETCH`` every line is needed in every frame and field. The layer reads the needed lines in line
order. A strip stays in the ring until the last pass that needs it, which releases the strip's space
tile by tile as it reads it, and a strip with no needed line (possible only with ``FIELD_FETCH`` at the
first and last strip) is released without being read, as soon as its tiles have arrived.

A tile has arrived when all four beats of its burst have returned without error. The data level of a
rotated plane's ring (see Pixel buffer and rings) counts every byte that has arrived and has not been
released, including the strip that passes are reading. A pass that waits for a tile that has not arrived
is starved (see Starvation), as a linear plane is when its ring is empty, and so is a plane that waits
for the tiles of a first strip that it releases without reading. A last strip released without reading
starves nothing, since no line follows it.

Budgets and driver rules
------------------------

The checker's rules 4 to 8 and 12 to 13 (see Checker rules) count a rotated plane by strips. The fetch
budget charges each strip's bytes over the two lines it serves, which is right also for a strip of an
odd crop that is read by one pass only: the first strip is fetched during the lead, and the last one is
not needed until three line times after the space of the strip before it has been released. With
``FIELD_FETCH`` each strip serves one line of a field and is charged to that line alone.

A ring must hold two strips, so that one strip can be read while the next one arrives. Two strips cover
a memory stall only when passes are slow, and you must size the ring of a rotated plane for the longest
stall of the memory system. A tile's space is released by the last pass of its strip, and the same place
of the strip n strips later is read 2 x (n - 1) passes after that, so a ring of n strips covers a memory
that is late by up to 2 x (n - 1) x t_line / P. With P passes per output line (R0 of rule 6 for plane 0
and R1 for plane 1, or 1 with ``FIELD_FETCH``), a line time of t_line, and a stall plus memory latency of
t_stall, give the ring

  max(2, 1 + ceil(P x t_stall / (2 x t_line)))

strips, rounded up to whole 2 KB segments. For example a full-width ARGB8888 layer (P = 1) on a
3840-wide 60 Hz output (t_line = 7.41 us) with a 4 us stall and 1.5 us latency needs two strips, and a
1/4 vertical downscale (P = 4) of a 1,024-row NV12 source on the same output needs three luma strips
(6 KB) and two chroma strips (4 KB).

Because the level counts the strip being read, set the thresholds of a rotated plane so that the fetch
asks for space as soon as a strip is released: ``HIGH`` = 4 x ``SIZE`` and ``LOW`` = ``HIGH``. Set
``URGENT`` x 512 to at least the bytes of one strip, so that the plane is urgent while the strip after
the one being read is incomplete. The lead rule (see Lead of the commit line) holds for a rotated plane
with B_p taken as the bytes of the strips that hold the first output line's lines, so ``URGENT`` x 512
must also cover those strips.

Interlaced output follows from R: without ``FIELD_FETCH`` each field reads every line of the plane (a
scaled layer places field 1 half a step lower, as it does without rotation), and with ``FIELD_FETCH``
each field reads one line of every strip.

Fetch
=====

Each plane has its own address generator. At a frame start of its layer, a visible layer's generators
walk its source rows in order, and for each row issue the 32-byte beats that hold the row's needed bytes
(Byte ranges of a row), from floor(start / 32) to floor((end - 1) / 32). They split each row's beats into
bursts of up to four beats that never cross a 128-byte boundary, so no burst crosses 4 KB, and no beat
lies outside the plane's surface window. The window of a plane runs from the start of the crop's first row
(``BASE`` + ``CROP_Y`` x ``PITCH``) to the end of the needed bytes of the crop's last row, rounded up to 32
bytes. The luma and chroma generators of a layer run independently, each in its own ring.

A rotated layer's generators walk strips instead of rows (see Strip walk). The window of a tiled plane
is the set of tiles (tx, ty) whose columns and rows hold the crop: tx from floor(x_min / 2) to
floor(x_max / 2) and ty from floor(y_min / T) to floor(y_max / T). For plane 0, x_min = ``CROP_X``,
x_max = ``CROP_X`` + n_c - 1, y_min = ``CROP_Y`` and y_max = ``CROP_Y`` + ``CROP_H`` - 1. For plane
1 each is the chroma sample or chroma row of these (floor of half). Every burst of a tiled plane is one
whole tile of its window.

All bursts of a layer carry ``ARID`` = layer index, so the interconnect returns them in order. At most
``AXI_MAX_READS`` (128) bursts are in flight in total. The fetch arbitrates round robin among planes that
request, urgent planes first, and issues at most one AR per cycle.

The fetched bytes per output line used by the fetch-budget rule are 32 x (W0 x R0 + W1 x R1), where Wn
is the number of beats of a row of plane n, counted from the byte offsets within the row (Byte ranges of a
row) whatever the base and pitch, and Rn is the number of source rows per output line: 1 without scaling,
ceil(``VSTEP`` / 2^16) with it, and for a 4:2:0 chroma plane ceil(R0 / 2).

Pixel buffer and rings
----------------------

The 96 KB pixel buffer holds one ring per used plane, at ``RING.BASE`` x 2 KB with ``RING.SIZE`` x 2 KB
bytes. Space for a burst is reserved when it is issued. A plane requests bursts when its data level plus
its reserved space falls below ``LOW`` x 512 bytes and keeps requesting until it reaches ``HIGH`` x 512
bytes or its frame has been fetched. A plane is urgent while its data level is below ``URGENT`` x 512
bytes and its frame has not been fully delivered; ``o_urgent`` is the OR over planes of enabled layers.
It follows the planes' state at most 8 core cycles later, counted from the cycle in which the beat
that fully delivers a frame is accepted on the R channel.

Starvation
----------

A plane is *starved* in a core cycle when its ring holds no data (for a rotated plane, when the tile that
its pass reads next has not arrived), its layer has room to take data, the plane's frame is not fully
delivered, and the plane has left its prefill. Words read from the ring for a layer are the layer's from
that read, and the layer has no room to take data until they have reached its buffer. The frame is fully
delivered when the fetch has issued every burst of the plane's frame or field and none of them is
outstanding. A plane is in its prefill from its layer's frame start until the layer has taken at least
``LOW`` x 512 bytes of the frame's data from the ring, and at least one beat. ``LOW`` is the value of the
active bank at that frame start, as for the rest of the frame's settings, so a commit that changes only
the thresholds of a running layer takes effect at the layer's next frame start. During the prefill the
layer drains the ring as fast as the first bursts arrive, and gaps between them are normal. A layer
waiting for the first data of a frame, however long the memory takes, is therefore never starved.

A starvation event of layer L is the first cycle of an unbroken run of cycles in which any plane of L
is starved. Each event raises ``STARVEL`` and counts once in ``STARVE_COUNTL``. A frame start or a hit
of the layer ends a run and restarts its prefill. A plane that runs dry during a memory stall after its
prefill counts at least one event. When the memory resumes, the returning bursts can leave the ring
empty again between them, so one stall may count more than one event. A starvation event does not
imply an underflow at the port, since the layer's buffer and the output buffer may cover the stall.
While the output buffer has room, a layer takes a line at up to two pixels per core clock, faster than
the port shows it. A ring whose ``HIGH`` level cannot cover the memory latency at that rate therefore
starves during these bursts even when the port never underflows.

Errors and containment
----------------------

A response hits its layer when any of these holds:

- ``RRESP`` is SLVERR or DECERR on any beat, including a burst's last;
- ``RID`` names a layer with no burst outstanding;
- ``RLAST`` arrives before the burst's last beat (early RLAST);
- the burst's last beat arrives without ``RLAST`` (late RLAST).

Bursts retire on ``RLAST``. A beat of an ID with nothing outstanding is dropped. After a late RLAST the
following beats up to ``RLAST`` belong to the same bad burst. When a layer is hit, it stops issuing for
the rest of the frame, its bursts of the current epoch are dropped when they return, the event is
counted in ``BUS_ERROR_COUNTL``, ``BUS_ERRORL`` is raised, and the layer shows its fill color until the
end of the frame. The beats of a burst become readable only when the whole burst has completed without
error, so no data of a bad burst is ever shown. The layer fetches normally at the next frame start.

A response to a burst of an older epoch is dropped whatever it carries. Its error, if any, is counted but
does not hit the layer. An error is counted once per bad burst, at its first bad beat. Beats of an ID with
nothing outstanding, up to and including ``RLAST``, form one stray burst, counted once. ``RID`` values 4 to
7 name no layer; their beats are dropped and neither hit nor count.

If a layer has bursts outstanding and for 8,192 core cycles neither a beat with its ID arrives nor a burst
of it is accepted, those bursts are forgotten. If any of them belongs to the current epoch, that is a
counted error and a hit. This recovers a last beat that came back with another layer's ID. A read burst is
outstanding from its AR handshake to its ``RLAST``, so a burst whose AR still waits for ``ARREADY`` does not
count toward the time, and its handshake starts the time again. Every forgotten burst has therefore been
outstanding for 8,192 cycles. Frame starts do not restart the time.

Because AXI returns no address, two faults cannot be told from good traffic: a stray beat with ``RLAST`` for
an ID whose oldest burst has one beat, and a lost last beat followed in the same frame by a one-beat burst
of the same ID. In both the extra beat is taken as the missing one. A hit detected in the cycle of the layer's frame start belongs to the frame that
ends, so the new frame starts clean.

Read ownership
--------------

Every layer has an epoch. It advances at each frame start of the layer, at a hit and at a commit that
disables the layer, changes its owner or changes its rings. Each burst carries the epoch at which it was
issued. When the epoch advances, the layer's rings are emptied at once, and beats of bursts of an older
epoch are dropped when they return and never write the buffer. A ring can therefore pass to another plane
as soon as the commit that takes it from its holder has advanced the holder's epoch. After its epoch
advances, a layer issues no burst until all its bursts of older epochs have returned. The protocol is
model-checked (see the read ownership model document); its decisions are recorded there.

Layer pipelines
===============

Graphics layers
---------------

A graphics layer unpacks its source rectangle to 12-bit pixels (INDEX8 through its CLUT, whose 8-bit
entries are expanded) and emits its visible window in raster order, two pixels per core clock.

Video layers
------------

A video layer unpacks eight pixels per core clock, upsamples chroma, scales (when ``SCALE_EN``), applies
range mapping and the matrix (when ``CSC_EN``), and emits its visible window at two pixels per core clock.
Without ``CSC_EN`` the components pass unchanged. The matrix follows the scaler.

Range mapping (VC-1) is applied to YUV formats only, before the matrix, when ``CSC_EN`` and the
mapping's enable are set. It works on 12-bit values and hands the matrix a result in eighths, so no
rounding happens between the two steps:

  Y8 = clamp((Y - 2048) x (``Y_RANGE`` + 9) + 16384, 0, 32760)

and the same for Cb and Cr with ``UV_RANGE``. A component that is not mapped enters the matrix as 8 x Y.
The layer matrix then computes, for the inputs in eighths x8_j,

  y_i = clamp(((sum over j of C_ij * (x8_j + 8 x IN_j)) + 16384) >>> 15) + OUT_i, 0, 4095)

which equals the common definition below whenever no component is mapped.

Color matrix
------------

The layer, output and write-back matrices use one definition. For input components x0, x1, x2 (c0, c1,
c2):

  y_i = clamp(((sum over j of C_ij * (x_j + IN_j)) + 2048) >>> 12) + OUT_i, 0, 4095)

with 16-bit signed coefficients (12 fraction bits), 13-bit signed offsets, an arithmetic shift and
alpha unchanged.

Scaler
------

The scaler filters vertically, then horizontally, on all four components. Coefficients are 10-bit
signed with 8 fraction bits (256 is unity); the taps of each phase are applied as given, without
normalization. Output row j of the visible window has position P = ``src_vphase`` + (j - 0) x ``VSTEP``
counted from the visible window's first row, n = floor(P / 2^16) and phase = (P >> 10) & 63. Its taps
are source rows n - 1 to n + 2 with vertical coefficients 0 to 3 of that phase, each row index clamped to
0 to ``src_h`` - 1. The vertical result keeps four fraction bits and is not clamped:

  V = floor((sum_t c_t x row_t + 8) / 16)

V is signed. With 12-bit rows and any four 10-bit coefficients it lies in -524,160 to 523,136, so it
fits 20 bits, and the overshoot of a filter with negative lobes reaches the horizontal filter intact.

Output column i has position P = ``src_hphase`` + i x ``HSTEP``, n and phase as above, taps at source
columns n - 2 to n + 3 (clamped to 0 to ``src_w`` - 1) with horizontal coefficients 0 to 5:

  H = clamp(floor((sum_t c_t x V_t + 2048) / 4096), 0, 4095)

In interlaced output, field 1 adds floor(``VSTEP`` / 2) to the vertical start position. A frame can be
processed in strips: software fetches each strip with the overlap that its taps need and programs
``HPHASE`` so that the strip's first output column lands where it would in the whole frame.

Scaler throughput
~~~~~~~~~~~~~~~~~

The scaler takes an input row in beats of eight pixels and emits an output row in beats of two pixels, one
beat per core cycle on each side. It starts an output row while the newest input row of its taps is still
arriving, and it emits two pixels per cycle for as long as its input keeps up and its output is ready. A row
that scales down therefore runs at the rate of its input. In a video layer the input arrives at G pixels per
cycle (G as in rule 7) and in write-back at two pixels per cycle.

The figures below hold whenever the input offers a beat at that rate and the output is ready in every cycle.
For a frame, W_in is the number of cycles in which one input row arrives (ceil(``src_w`` / 8) at one beat
per cycle, ceil(``src_w`` / G) in a video layer and ceil(``src_w`` / 2) in write-back), and W_out =
ceil(w / 2) for output rows of w pixels (the visible window's width). Output row j has its newest tap on
input row m_j = clamp(n + 2, 0, ``src_h`` - 1) with n as above, and it needs R_j = m_j - m_(j-1) input
rows that no earlier row has needed (m_(-1) = -1). Input rows after m_last, the newest tap row of the last
output row, are still taken and dropped.

The first output row starts from one beat of input row m_0, the *starting beat*. The horizontal filter works
on a window of three input beats, so the starting beat is the second beat after the one that holds the
first tap column of output column 0, clamp(floor(``src_hphase`` / 2^16) - 2, 0, ``src_w`` - 1). It is the
row's last beat when the row has no such beat or when the output row is a single beat. The last beat of
every output row also waits for the last beat of its newest input row, since that beat completes the row
the filter reads.

.. list-table::
   :header-rows: 1

   * - Event
     - No later than
   * - First beat of output row 0
     - 24 cycles after the starting beat is taken
   * - Last beat of output row 0
     - W_out + 7 cycles after the first beat of row 0, or 24 cycles after the last beat of input row m_0
       is taken, whichever is later
   * - Last beat of output row j > 0
     - max(R_j x W_in, W_out) + 8 cycles after the last beat of row j - 1, or after the 32nd cycle from
       the start, whichever is later
   * - Last input beat of the frame
     - (``src_h`` - 1 - m_last) x W_in + 8 cycles after the last beat of the last output row

Each row after the first therefore costs the larger of its new input rows and its output beats plus at most
eight cycles. The 32 cycles after the start cover the setup of the frame, before which a row that needs no
new input row cannot start.

Output stage and fill
---------------------

Each layer ends in an output stage that counts the visible window. When the layer is hit, every pixel of
the window that remains in the frame is replaced by the fill pixel: alpha 4095, c0, c1, c2 expanded from
``FILL_COLOR``, not premultiplied. Fill pixels blend like other pixels of the layer, with its alpha mode,
global alpha and keys. The blender and write-back therefore always receive exactly the
visible window's pixel count.

Blending
========

Blender k composes the active area of output k in raster order, two pixels per core clock. It starts
from the background pixel (alpha expanded from ``BG_ALPHA``, color expanded from ``BG_COLOR``) and applies
the visible layers whose active owner is k from the lowest ``ZORDER`` to the highest. For a layer pixel s
at a position inside the layer's visible window and the composition d below it:

1. If ``SRC_KEY_EN`` and s.c0[11:4], s.c1[11:4], s.c2[11:4] equal ``SRC_KEY``, the layer is
   transparent at this pixel.
2. If ``DST_KEY_EN`` and d.c0[11:4], d.c1[11:4], d.c2[11:4] differ from ``DST_KEY``, the layer is
   transparent at this pixel.
3. Otherwise, with g the 12-bit expansion of ``GLOBAL_ALPHA`` and mul(x, y) = round(x y / 4095) computed
   as t = x y + 2048, (t + (t >> 12)) >> 12:

   - effective alpha a = g (global, and the undefined ``ALPHA_MODE`` 3), s.a (per pixel), mul(s.a, g)
     (combined);
   - source term for each color component: straight color: mul(s.c, a); premultiplied color: s.c in
     per-pixel mode and mul(s.c, g) otherwise;
   - d.c becomes min(4095, source term + mul(d.c, 4095 - a)), and d.a becomes min(4095, a + mul(d.a,
     4095 - a)).

The result keeps its alpha for write-back. In interlaced mode each field is composed like a frame of
``VACT`` lines.

An odd ``HACT``, which only a disabled output can have, ends each line on a half pair. The blender then
composes ceil(``HACT`` / 2) pairs per line, as its layers deliver them, and the second pixel of each
line's last pair is the background pixel.

Post-processing
===============

Post k takes the blender's color (alpha dropped) and applies, in order, the output matrix (when
``CSC_EN``), the gamma tables (when ``GAMMA_EN``: each component v becomes entry v >> 2 of its
channel's active table) and the dither. With x the screen column, y the line within the frame or field,
and the 4x4 matrix B = [[0, 8, 2, 10], [12, 4, 14, 6], [3, 11, 1, 9], [15, 7, 13, 5]] indexed
B[y & 3][x & 3]:

- ``DITHER`` none: the port value is v >> 2;
- to N bits (6, 8 or 10), with D = 12 - N and t = B[y & 3][x & 3]: add = t << (D - 4) if D >= 4, else
  t >> (4 - D); q = min((v + add) >> D, 2^N - 1); the port value is q << (10 - N).

Write-back
==========

Write-back captures frames from one source, converts them and writes them to a surface in memory over
the AXI write channels. Each pixel passes the scaler (when ``SCALE_EN``), the write-back matrix (when
``CSC_EN``), chroma downsampling (for the YUV formats) and the packer, and the packed bytes wait in a
write FIFO of at least 8,192 bytes until they are written.

Sources and frames
------------------

.. list-table::
   :header-rows: 1

   * - ``SOURCE``
     - Source
     - Frame start
     - Source size
   * - 0, 1
     - Blender 0 or 1
     - Frame start of that output with parity 0
     - ``HACT`` x ``VACT`` of the output's active bank
   * - 2 to 5
     - Layer 0 to 3, owned by write-back
     - ``START``
     - The layer's window, ``WIN_W`` x ``WIN_H``

A blender is observed, never stalled: write-back sees every beat that the blender hands to post, with
the blended alpha. A layer owned by write-back has write-back as its only consumer and runs at
write-back's pace. Its area is its own window, so it is either visible as a whole or, when its scaled
source is empty (see Derived values), gives no pixels at all.

Write-back is either idle or busy (``WB_STATUS.BUSY``, ``COMMIT_STATUS`` bit 14). An idle write-back
accepts a frame start of its source when its active ``ENABLE`` is 1, the source is valid (the output's
active ``ENABLE`` is 1, or the layer's active ``OWNER`` is write-back) and no write-back table copy is
running. It then latches its active bank and the source size, switches to the scaler coefficient copy
filled by the latest write-back commit, and becomes busy until the frame ends (see Events). A frame
start that write-back does not accept has no effect, unless it comes while write-back is busy. A
``START`` has no effect on write-back when its source is a blender.

Write-back commits only while it is idle (see Commit). A frame start in the cycle of a write-back commit
uses the bank from before the commit. A frame start after a write-back commit and before its table
copy has ended is not accepted. The copy has ended from cycle d of section Table copies, one cycle before
``COMMIT_WB`` is raised, so a frame start in that cycle is accepted.

The written size W x H is ``OUT_W`` x ``OUT_H`` with ``SCALE_EN``. Without it, W = min(``OUT_W``,
source width) and H = min(``OUT_H``, source height): source columns and rows beyond are dropped. The
checker makes the two sizes equal at the commit, and they differ only when the source output is later
committed with another size. The checker limits ``OUT_W`` to 3840, and with ``SCALE_EN`` the source width
too, since the scaler and the packer hold one row of at most 3840 pixels. A frame with W or H of 0, or a
source with no pixels, writes nothing.

Interlaced sources
------------------

When the source output's active bank is interlaced at the accepted frame start, a write-back frame is
two fields. The bank and coefficient copy latched at the field-0 start are kept through field 1, the
field-1 start of the same frame continues the capture, and the frame ends after field 1. Each field of
``VACT`` rows is scaled, converted and downsampled as a frame of height H, and row r of field f is
written to surface row 2r + f, so the surface has 2H rows. The 4:2:0 chroma of a field is taken from
that field's rows alone, and chroma row c of field f is written to chroma row 2c + f.

Scaler
------

Write-back has its own scaler, with the arithmetic of the layers' scaler (see Scaler) and the
coefficient copy latched at its frame start. Output column i and row j of a frame or field have the
positions P = ``HPHASE`` + i x ``HSTEP`` and P = V + j x ``VSTEP``, counted from the source's first
column and row, and every tap index is clamped to the source. V is ``VPHASE``, and in field 1 it is
``VPHASE`` + floor(``VSTEP`` / 2) - 2^15. This keeps the geometry of the woven frame, and at a step of
2^16 both fields start at ``VPHASE``.

Matrix and downsampling
-----------------------

With ``CSC_EN`` each pixel passes the write-back matrix (see Color matrix), with alpha unchanged.
Without it the components pass unchanged. There is no range mapping. The YUV formats take c0 as Cr, c1
as Y and c2 as Cb.

Chroma is downsampled on the 12-bit components, co-sited with the even columns and rows. Let x0 be an
even column, x1 = min(x0 + 1, W - 1), and for 4:2:0 let y0 be an even row of the frame or field and y1
= min(y0 + 1, H - 1), so a missing neighbour repeats the last column or row.

- 4:2:2 (UYVY, YUY2): Cb of pair x0 / 2 in row y is (c2(x0, y) + c2(x1, y) + 1) >> 1, and Cr the same
  with c0.
- 4:2:0 (NV12, NV21, P010): Cb of sample x0 / 2 in chroma row y0 / 2 is (c2(x0, y0) + c2(x1, y0) +
  c2(x0, y1) + c2(x1, y1) + 2) >> 2, and Cr the same with c0.

Formats and surface
-------------------

A 12-bit value v is written with n bits as v >> (12 - n). Truncation undoes the MSB replication of the
Pixel formats section, so a surface copied through write-back at the same depth is unchanged. Multi-byte
values are little-endian, and s is the index of a pixel pair or chroma sample (columns 2s and 2s + 1).

.. list-table::
   :header-rows: 1

   * - Code
     - Format
     - Plane 0 row (bytes, layout)
     - Plane 1 row (bytes, layout)
   * - 0
     - ARGB8888
     - 4 W. Pixel x at 4x: B, G, R, A of 8 bits.
     - none
   * - 5
     - RGB565
     - 2 W. Pixel x at 2x: R [15:11], G [10:5], B [4:0].
     - none
   * - 10
     - UYVY
     - 4 ceil(W / 2). Pair s at 4s: Cb, Y0, Cr, Y1 of 8 bits.
     - none
   * - 11
     - YUY2
     - 4 ceil(W / 2). Pair s at 4s: Y0, Cb, Y1, Cr.
     - none
   * - 12
     - NV12
     - W. Y of pixel x at x, 8 bits.
     - 2 ceil(W / 2). Sample s at 2s: Cb, Cr of 8 bits.
   * - 13
     - NV21
     - As NV12.
     - 2 ceil(W / 2). Sample s at 2s: Cr, Cb.
   * - 14
     - P010
     - 2 W. Y of pixel x at 2x, 16 bits with the 10-bit value in [15:6] and [5:0] zero.
     - 4 ceil(W / 2). Sample s at 4s: Cb, Cr, 16 bits each as for Y.

Y0 and Y1 are the luma of columns 2s and 2s + 1, and at an odd W the last pair's Y1 repeats the last
pixel's Y. Row y of plane 0 starts at ``BASE0`` + y x ``PITCH0``, and chroma row c of plane 1 at
``BASE1`` + c x ``PITCH1`` (``PITCH`` holds ``PITCH0`` in [15:0] and ``PITCH1`` in [31:16]). A
progressive frame has H rows in plane 0 and ceil(H / 2) chroma rows, an interlaced frame twice as many.
Exactly the row bytes of the table are written in each row, and nothing between rows.

Write traffic
-------------

Each row of a plane is written as the 32-byte beats from its start, a multiple of 32 (rule 5), up to its
last byte. The beats of a row that lie in one 128-byte aligned block form one burst, so a burst has one
to four beats and never crosses a 128-byte boundary. ``WSTRB`` is all ones except on the last beat of a
row, where it marks the row's bytes only. The bursts of a plane are issued in the order of its rows
(field 0's rows before field 1's) and left to right within a row. Bursts of plane 0 and plane 1
interleave in an order that depends on timing.

.. list-table::
   :header-rows: 1

   * - Signal
     - Value
   * - ``AWID``, ``AWSIZE``, ``AWBURST``
     - ``AXI_WB_ID`` (4), 5 (32 bytes), INCR
   * - ``AWLEN``
     - Beats of the burst minus one, 0 to 3
   * - ``AWLOCK``, ``AWCACHE``, ``AWPROT``
     - 0, 4'b0011, 3'b000
   * - ``AWQOS``
     - ``QOS.WRITE`` when ``AWVALID`` rises, held until the handshake
   * - ``BREADY``
     - 1 outside a core reset

Write-back presents an AW only when every beat of its burst is in the write FIFO, so a burst that has
started always completes with its data. W beats follow the order of the AWs, and the first beat of a
burst is never presented before the burst's AW handshake. At most ``WB_MAX_WRITES`` (64) bursts are
outstanding (from the AW handshake to the B response). That is 8 KB, enough for 5.4 GB/s at 1.5 us of
write latency, more than the 3.6 GB/s of ARGB8888 at two pixels per core clock. ``BID`` is not checked,
and a B response with no write outstanding is ignored.

B responses answer the outstanding bursts in AW order. A B response is *early* when it answers a burst
whose last W beat has not been transferred in an earlier cycle (a response in the same cycle as that
beat is early too). An early response still answers its burst, so the burst is no longer outstanding and
the next response answers the next burst. It is a bus error whatever its ``BRESP``, as a stray ``RID``
is on the read side (see Errors and containment). Write-back still sends the burst's data and presents
no further AW until the last beat of that burst has gone.

After each cycle in which the last beat of a burst is transferred (``WVALID``, ``WREADY`` and
``WLAST`` high), ``WVALID`` stays low for the next ``IDLE_CYCLES`` core cycles. At 0 bursts can follow
each other without a gap. During a core reset ``AWVALID``, ``WVALID`` and ``BREADY`` are low, and a reset
abandons all writes in flight.

Events
------

A frame ends with exactly one of the outcomes below. Every outcome but the first abandons the frame:
write-back presents no further AW, completes the bursts whose AW it has presented with all their data,
waits for their B responses and drops everything else of the frame. It takes no further pixels from a
layer source, which waits until the next ``START`` restarts it, and ignores the rest of a blender's
frame.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Cause
     - Raised
   * - Done
     - Every byte of the frame written, every B response OKAY
     - ``WB_DONE`` once the frame has received all its source pixels and the B responses of all its
       bursts have arrived
   * - Bus error
     - A B response other than OKAY, or an early B response (see Write traffic)
     - ``WB_ERROR`` at that response
   * - Overflow
     - A blender beat arrives while write-back's input is full, because the write FIFO and the
       pipeline in front of it are full
     - ``WB_OVERFLOW`` in that cycle
   * - Cut
     - A frame start of the source while the frame is still receiving its source pixels
     - ``WB_SKIP`` at that frame start

A frame that has been abandoned keeps the outcome that abandoned it. A B response that would be a bus
error, arriving later for a burst that the frame presented, raises no ``WB_ERROR``.

Write-back stays busy until its frame has ended, the B responses of all the frame's bursts have
arrived and every burst presented has sent its last beat. For a frame that is done, busy falls in the
cycle after the ``WB_DONE`` event, so a read that shows write-back idle also shows the bit of the frame's
outcome. The first idle cycle is the first in which write-back takes a frame start of its source and the
first commit point of a write-back GO that waited for the frame, and a frame start in the cycle of the
``WB_DONE`` event meets a busy write-back. While it is busy, a frame start of the source
with parity 0, or a ``START`` of a layer source, is not captured and raises ``WB_SKIP`` (that ``START``
still restarts the layer). If the running frame is still receiving its source pixels, the same frame
start cuts it, with a single ``WB_SKIP``. A field-1 start continues an interlaced frame whose field 0
has been received, cuts the frame (raising ``WB_SKIP``) if field 0 is still being received, and has no
effect otherwise. A frame that has received all its pixels and is still being written is never cut.

``WB_STATUS`` bits 1 to 4 (done, overflow, bus error, skipped) are set with their event and cleared by
writing 1. After an abandoned frame, memory holds for each plane a prefix of that plane's bursts in
order, each written with all its strobed bytes (a burst answered with an error holds whatever the slave
wrote).

An unscaled capture takes two pixels per core clock whenever the write FIFO has room, so it overflows
only when memory falls behind for longer than the FIFO covers. A scaled capture of a blender also
overflows when the scaler cannot take the source as fast as the blender delivers it, which depends on
the source and output sizes. A capture of a layer never overflows.

Write-back's checker rules apply when its shadow ``ENABLE`` is 1: bit 0, ``SOURCE`` names a blender of an
enabled output (judged on that output's shadow bank while its GO is pending, otherwise on its active
bank) or a layer owned by write-back; bit 2, ``FORMAT`` is one of the write-back formats; bit 3, ``OUT_W``
<= 3840, with ``SCALE_EN`` steps in [0x1000, 0x40000] and a source width of at most 3840, and without it
``OUT_SIZE`` equals the source size; bit 4, the pitch holds a row of ``OUT_SIZE`` width; bit 5, bases and
pitches are multiples of 32.

Monitor
=======

Each output has a monitor on its port clock. It computes a CRC over the port data inside the region
``CRC_X`` x ``CRC_Y`` of every frame or field and checks the result. The CRC is CRC-32 of IEEE 802.3
(reflected, initial value 0xFFFFFFFF, final complement) over 4 bytes per pixel in raster order. Each
pixel contributes the 30-bit value {c0, c1, c2} of ``o_vp_data``, zero-extended to 32 bits, least
significant byte first. Underflow pixels are included as driven.

Region and settings
-------------------

Pixel x of line y of a frame or field is in the region when ``CRC_X`` [15:0] <= x < ``CRC_X`` [31:16]
and ``CRC_Y`` [15:0] <= y < ``CRC_Y`` [31:16], where y is the line within the frame or field. Only
active pixels are covered, so the region is clipped to the active area. Either bound may be odd. An
empty region gives the CRC of no bytes, 0x00000000.

The monitor takes ``MON_CTRL``, ``CRC_X``, ``CRC_Y`` and ``CRC_EXPECT`` from the port settings in
force at the frame's first pair (line 0, pair 0), and uses them for the whole frame. Because the port
loads new settings at the end of the commit line, the frame that a commit starts is computed and
checked with the settings of that commit. A commit of new content together with a new ``CRC_EXPECT``
therefore never raises a false mismatch on its first frame.

Results
-------

A frame or field gives a result when ``CRC_EN`` is 1 in its settings and the port displays its whole
active area, from its first pair to the last pair of line ``VACT`` - 1. The result is written to
``CRC_RESULTk`` no earlier than that last pair and at most 16 port clocks plus 8 core clocks after
it. The mismatch and freeze checks of the same result raise their interrupt bits in the same core
cycle. ``CRC_RESULTk`` always holds the result of the latest frame or field that gave one, and it is 0
after a core reset until the next result.

Note that the commit-line event of the next frame follows the last active line. When every event
line lies at least one line after the last active line of its field, and the core clock is faster
than a fifth of the port clock, the result is written before the frame start that the event causes.
At a ``FRAMEk`` interrupt, ``CRC_RESULTk`` then holds the result of the frame or field that the
previous frame start began (when it gave one).

A frame or field gives no result when ``CRC_EN`` is 0 at its first pair, or when the port is reset or
becomes idle before its last active pair. A commit never cuts a frame, because the port loads new settings at
the end of the commit line, which lies after the active area. ``CRC_RESULTk`` then keeps its value and nothing is checked.
A port starts running in blanking, so the first result after a start is that of its first whole
frame. A result that reaches the core while the core is in reset, or while the crossing recovers from
a reset of either side, is lost together with its interrupts. The port's freeze state still counts it.

Mismatch
--------

With ``CRC_CHECK_EN`` 1 in the frame's settings, a result different from the frame's ``CRC_EXPECT``
raises ``CRC_MISMATCHk``. Every mismatching result raises it again.

Freeze
------

The monitor keeps the last result of each parity and a run count on the port side. A result is *repeated* when it
equals the previous result of the same parity: the previous frame's in progressive mode, and the
previous field of the same parity (field 0 or field 1) in interlaced mode. At each result the run count
becomes run + 1 (saturating at 255) when the result is repeated and 0 when it is not.

``FROZENk`` is raised at a result when ``FREEZE_EN`` is 1 in the frame's settings, ``FREEZE_FRAMES``
is not 0, the run count after this result is at least ``FREEZE_FRAMES``, and ``FROZENk`` has not yet
been raised in this run. It is therefore raised once per run, at the ``FREEZE_FRAMES``-th consecutive
repeated result, or at the first result of a longer run whose settings enable it. A new run starts when
a result is not repeated.

The run count and the stored results are cleared (there is then no previous result) by a reset of the
port and by every frame or field that gives no result. A core reset does not clear them.

Interlaced mode
---------------

Field 0 and field 1 are computed and checked independently, each over the region in lines of its own
field (y from 0 to ``VACT`` - 1). Each field gives its own result, and ``FRAME_COUNTk`` counts both.

Interrupts
==========

``IRQ_STATUS`` bits are set by their event and cleared by writing 1. ``o_irq`` is high while any bit is
set whose enable is set. An event in cycle x sets its bit at the end of that cycle, so the bit reads as 1
and drives ``o_irq`` from cycle x + 1. ``COMMITk`` is therefore high from cycle d + 1 and ``FRAMEk``
from the cycle after the frame start (see Table copies), which is cycle e + 3 for a commit-line event in
cycle e while no copy of output k runs. You can place the event from ``o_irq`` in this way.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0, 1, 2
     - ``COMMIT0``, ``COMMIT1``, ``COMMIT_WB``
     - a commit of the owner has copied its banks and all its table copies have ended
   * - 3, 4, 5
     - ``REJECT0``, ``REJECT1``, ``REJECT_WB``
     - a commit point found a bad verdict
   * - 6, 7
     - ``FRAME0``, ``FRAME1``
     - a frame or field start of the output
   * - 8, 9
     - ``UNDERFLOW0``, ``UNDERFLOW1``
     - a pixel of the port was driven with the underflow color
   * - 10 to 13
     - ``BUS_ERROR0`` to ``3``
     - a read error event of layer 0 to 3
   * - 14, 15, 16, 17
     - ``WB_DONE``, ``WB_OVERFLOW``, ``WB_ERROR``, ``WB_SKIP``
     - write-back events
   * - 18, 19
     - ``CRC_MISMATCH0``, ``1``
     - see Monitor
   * - 20, 21
     - ``FROZEN0``, ``1``
     - see Monitor
   * - 22 to 25
     - ``STARVE0`` to ``3``
     - a starvation event of layer 0 to 3 (see Starvation)

Decisions
=========

These choices were left open by the requirements and are fixed here.

- Addresses are 32 bits. ``ARID`` is the layer index and ``AWID`` is 4.
- The checker's latency is fixed at 256 core cycles after the last write or commit that could change
  its inputs, for all owners at once. A write to any shadow bank restarts it.
- An output whose active bank is disabled commits as soon as its verdict is ready, since its port may
  have no commit line. An enabled output commits only at its commit line, also while its port starts or
  is held in reset, so the commit never depends on when the core sees the port start or stop.
- New port settings load at the end of the commit line, so the frame that a commit starts uses the new
  timing and monitor settings.
- The video layers' input side runs at eight pixels per core clock, so a 4K surface downscaled by 1/4 on a
  4K60 output needs 1,920 cycles per output line.
- The video layers' matrix follows the scaler, so it runs at two pixels per clock.
- Chroma is co-sited with even luma columns and rows.
- A hit layer's fill pixels are opaque and blend like layer pixels.
- Write-back has two active copies of its scaler coefficients.
