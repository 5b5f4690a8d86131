# Murree-DPU on ASAP7, for the OpenROAD flow
# The Makefile's synth target sets MDP_ROOT, MDP_TOP and MDP_FILES.

export PLATFORM    = asap7
export DESIGN_NAME = $(MDP_TOP)
export DESIGN_NICKNAME = $(MDP_TOP)

# Sources
# The macro package and instances come first, and MDP_ASAP7 selects the
# macro tiling in the RAM wrappers.
export VERILOG_FILES = $(MDP_ROOT)/syn/mdp_ram_macro_pkg.sv \
                       $(MDP_ROOT)/syn/mdp_ram_macro_1p.sv \
                       $(MDP_ROOT)/syn/mdp_ram_macro_1r1w.sv \
                       $(MDP_FILES)
export VERILOG_DEFINES = -D MDP_ASAP7
export SDC_FILE = $(MDP_ROOT)/syn/mdp_top.sdc

# Synthesis
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      =
export ABC_CLOCK_PERIOD_IN_PS = 2222

# Slow corner for timing, fast corner for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
MDP_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram_256x128 \
             fakeram_256x64 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
             fakeram_512x8 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeram_64x20 fakeram_64x22 fakeram_32x46 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MDP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MDP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Layout, for a unit or a reduced build
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55

# Hold repair margin of the layout steps, in ps
# The clock-tree and global-route steps repair hold against estimated wires,
# and the wires of detailed routing then take part of that margin (a
# graphics layer met hold after global routing at +1.7 ps and missed it by
# 15.3 ps after detailed routing, into the CLUT macro's data pins). Repair
# therefore aims at 40 ps of hold slack at BC. This asks the repair steps for
# more slack; it eases no constraint.
export HOLD_SLACK_MARGIN ?= 40

# Speed mapping by default, ABC_AREA=1 for a quicker area mapping
export ABC_AREA ?= 0

# Layout of one unit
# A unit may set its own die size, utilization or macro placement here, each
# with its reason. Parameters pick the variant that mdp_top instances.
ifeq ($(MDP_TOP),mdp_layer)
  ifeq ($(MDP_VARIANT),video)
    export VERILOG_TOP_PARAMS = LAYER_INDEX 2 IS_VIDEO 1
  else
    export VERILOG_TOP_PARAMS = LAYER_INDEX 0 IS_VIDEO 0
  endif
endif

# The unpacker of a video layer, at eight pixels per clock and with its chroma
# upsampler; the graphics variant is laid out inside graphics layer G0.
ifeq ($(MDP_TOP)$(MDP_VARIANT),mdp_unpackvideo)
  export VERILOG_TOP_PARAMS = OUT_PPC 8
endif

# Half of the pixel buffer (mdp_pbuf), six of its twelve 256x256 macros, is
# laid out as the sample of the buffer, since detailed routing of the whole
# unit (40,249 cells) grew to the 22 GB of the layout machine. WORDS is set
# only here, and the ring addresses follow it one bit narrower; the shipped
# build keeps the package's 3,072 words. The macros are most of its area. At
# 30% utilization and a 6 um halo, the settings that let the whole buffer
# place its repair buffers beside the macro tiles (DPL-0036 at 40% and 2 um),
# detailed routing of the half took 16.8 GB on a die of 279 um and ran out of
# memory beside other layouts. The half therefore runs at 50% utilization with
# a 4 um halo, on a die of 216 um.
ifeq ($(MDP_TOP),mdp_pbuf)
  export VERILOG_TOP_PARAMS = WORDS 1536
  export CORE_UTILIZATION   = 50
  export MACRO_PLACE_HALO   = 4 4
endif

# The starvation counter has under a thousand cells but 4,816 pins, more than the edge of
# a die sized by utilization can place, so its die is sized for the pins.
ifeq ($(MDP_TOP),mdp_mon_starve)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 124 124
  export CORE_AREA = 2 2 122 122
endif

# One filter lane of each side of the scaler (mdp_scale_fir), as the sample
# of a filter whose whole is past what the flow handles in one run: the
# vertical side (mdp_scale_vert) has 32 lanes of 4 taps and 24 line-store
# macros, the horizontal side (mdp_scale_horiz, over 150,000 cells) 8 lanes of
# 6 taps and 20 row-buffer macros, and their sizes come from the package. The
# variant picks the parameters with which each side instances the lane.
ifeq ($(MDP_TOP),mdp_scale_fir)
  ifeq ($(MDP_VARIANT),vert)
    export VERILOG_TOP_PARAMS = TAPS 4 SAMPLE_W 12 SAMPLE_SIGNED 0 SHIFT 4 OUT_W 20 CLAMP 0
  else ifeq ($(MDP_VARIANT),horiz)
    export VERILOG_TOP_PARAMS = TAPS 6 SAMPLE_W 20 SAMPLE_SIGNED 1 SHIFT 12 OUT_W 12 CLAMP 1
  else
    $(error mdp_scale_fir is laid out with MDP_VARIANT=vert or MDP_VARIANT=horiz)
  endif
endif

# The write-back AXI master has about 800 cells but 710 pins (the W data and
# strobes, the FIFO's words), more than the edge of a die sized by utilization
# places at ease, so its die is sized for the pins, as for the starvation
# counter.
ifeq ($(MDP_TOP),mdp_wb_axi)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 40 40
  export CORE_AREA = 2 2 38 38
endif

# The write-back AXI master passes the W data and strobes from its FIFO
# input to its outputs without a register. With a minimum delay of zero at
# both pins, the 40 ps hold margin asked for 40 ps of buffers on each of
# those feed-through bits, more than the clock-tree repair may insert
# (RSZ-0060 after 176 buffers). Repair therefore aims at zero hold slack here,
# which is still checked at BC; at the top these paths start at the FIFO's
# registers.
ifeq ($(MDP_TOP),mdp_wb_axi)
  export HOLD_SLACK_MARGIN = 0
endif

# Write-back's downsampler has about 1,900 cells but one fakeram7_2048x39 macro
# of 20.3 x 166.6 um, taller than the square die that utilization gives it
# (IFP-0002 in the first run), so its die is sized for the macro.
ifeq ($(MDP_TOP),mdp_wb_down)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 60 185
  export CORE_AREA = 2 2 58 183
endif

# One pixel lane of the color matrix (mdp_post_matrix), as the sample of a
# matrix whose whole is past what the flow handles in one run at its two
# lanes. LANES is set only here; the shipped build keeps its default of two
# lanes. The variant picks the input fraction of each user: none in post, the
# scaler's fraction bits in the video layers' color converter.
ifeq ($(MDP_TOP),mdp_post_matrix)
  ifeq ($(MDP_VARIANT),post)
    export VERILOG_TOP_PARAMS = IN_FRAC_W 0 LANES 1
  else ifeq ($(MDP_VARIANT),csc)
    export VERILOG_TOP_PARAMS = IN_FRAC_W 3 LANES 1
  else
    $(error mdp_post_matrix is laid out with MDP_VARIANT=post or MDP_VARIANT=csc)
  endif
endif

# The staging tables of the register file (mdp_regs_table), laid out one by
# one as parts of mdp_regs, whose whole is past what the flow handles in one
# run. The variant picks the parameters of each instance: the gamma table of
# a post unit (three channels of 1,024 entries) and the CLUT of a graphics
# layer.
ifeq ($(MDP_TOP),mdp_regs_table)
  ifeq ($(MDP_VARIANT),gamma)
    export VERILOG_TOP_PARAMS = ENTRIES 1024 WIDTH 12 LANES 3
  else ifeq ($(MDP_VARIANT),clut)
    export VERILOG_TOP_PARAMS = ENTRIES 256 WIDTH 24 LANES 1
  else
    $(error mdp_regs_table is laid out with MDP_VARIANT=gamma or MDP_VARIANT=clut)
  endif
endif

# Units whose RAM tiles are fakeram_512x8 macros, 4.18 um wide and narrower
# than the pitch of the M5 power straps: the macro placer left some macros
# between two straps, without power (PDN-0233 in the first run of the gamma
# stage). syn/macro_straps.tcl places each macro under a strap, on a die
# sized for the columns and rows it needs.
ifeq ($(MDP_TOP),mdp_post_gamma)
  export MACRO_PLACEMENT_TCL = $(MDP_ROOT)/syn/macro_straps.tcl
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 140 110
  export CORE_AREA = 2 2 138 108
endif
ifeq ($(MDP_TOP)$(MDP_VARIANT),mdp_regs_tablegamma)
  export MACRO_PLACEMENT_TCL = $(MDP_ROOT)/syn/macro_straps.tcl
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 140 60
  export CORE_AREA = 2 2 138 58
endif
# The CLUT staging table has about 40 cells but one fakeram7_256x32 macro of
# 8.4 x 42 um, taller than the square core that utilization gives it
# (IFP-0002 in the first run), so its die is sized for the macro.
ifeq ($(MDP_TOP)$(MDP_VARIANT),mdp_regs_tableclut)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 50 60
  export CORE_AREA = 2 2 48 58
endif
ifeq ($(MDP_TOP),mdp_regs_scoef)
  export MACRO_PLACEMENT_TCL = $(MDP_ROOT)/syn/macro_straps.tcl
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 60 60
  export CORE_AREA = 2 2 58 58
endif

# The register banks (14,730 pins, every shadow and active field), the checker
# (14,219 pins, every shadow field and its verdicts), the commit sequencer
# (about 100 cells but 9,807 pins, the shadow and active settings of every
# layer) and write-back's frame control (about 3,700 cells but 7,142 pins, the
# settings of every output and layer) have more pins than the edge of a die
# sized for their cells places on M4 and M5 (PPL-0024: the banks needed a die
# edge of about 1,414 um). A die sized for M4 and M5 alone would be 370 um wide
# for the banks, and detailed routing of the frame control took over 10 GB on
# such a die of 180 um, with its pins 70 um and more from its cells. Their pins
# therefore go on M4 to M7, at the placer's spacing of two tracks, on dies
# sized for that. Pins one track apart on smaller dies left the clock pin of
# the commit sequencer and of the frame control beside another pin on M4, with
# two spacing violations that detailed routing could not remove.
ifneq ($(filter mdp_regs_bank mdp_regs_check mdp_regs_commit mdp_wb_ctrl,$(MDP_TOP)),)
  export IO_PLACER_H      = M4 M6
  export IO_PLACER_V      = M5 M7
  export CORE_UTILIZATION =
endif
ifneq ($(filter mdp_regs_bank mdp_regs_check,$(MDP_TOP)),)
  export DIE_AREA  = 0 0 210 210
  export CORE_AREA = 2 2 208 208
endif
ifeq ($(MDP_TOP),mdp_regs_commit)
  export DIE_AREA  = 0 0 145 145
  export CORE_AREA = 2 2 143 143
endif
ifeq ($(MDP_TOP),mdp_wb_ctrl)
  export DIE_AREA  = 0 0 105 105
  export CORE_AREA = 2 2 103 103
endif

# Write-back's input buffer, at the depth with which write-back instances it
# (SOURCE_DEPTH).
ifeq ($(MDP_TOP),mdp_wb_source)
  export VERILOG_TOP_PARAMS = DEPTH 24
endif

# The write FIFO's twelve fakeregfile_128x64 macros have a hold time of 50 ps
# at their write pins, which the unit's inputs reach through a single buffer.
# With the placer's macros spread along the die's edges, their clock tree had
# long leaf wires and reached a macro up to 53 ps after the register that the
# port delays refer to, and hold repair ran out of buffers (RSZ-0060).
# syn/macro_rows.tcl places the macros in two rows with their clock pins facing
# the cells between them, on a die sized for those rows.
ifeq ($(MDP_TOP),mdp_wb_fifo)
  export MACRO_PLACEMENT_TCL = $(MDP_ROOT)/syn/macro_rows.tcl
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 82 106
  export CORE_AREA = 2 2 80 104
endif

# Units that register a wide input bus with no logic between pin and
# register or macro need hold buffers on each input bit to reach the 40 ps
# repair margin, and the repair step may insert buffers only up to 20% of the
# unit's instances (RSZ-0060). The write FIFO stopped there at +13.1 ps of hold
# slack at BC, write-back's crop at +14.9 ps and the gearbox of the video
# layers at +18.8 ps, after their hold had already been met. Repair therefore
# aims at 10 ps for these units. Hold is still signed off at zero slack at both
# corners after detailed routing, and at the top these inputs come from
# registers.
ifneq ($(filter mdp_wb_fifo mdp_wb_crop mdp_layer_gearbox,$(MDP_TOP)),)
  export HOLD_SLACK_MARGIN = 10
endif
