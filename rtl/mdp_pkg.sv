// Murree-DPU shared types

package mdp_pkg;

  // Block sizes
  localparam int unsigned NUM_OUTPUTS = 2;
  localparam int unsigned NUM_LAYERS = 4;
  localparam int unsigned NUM_PLANES = 6;
  localparam int unsigned NUM_OWNERS = 3;
  localparam int unsigned PPC = 2;

  // Layer and plane indices
  localparam int unsigned LAYER_G0 = 0;
  localparam int unsigned LAYER_G1 = 1;
  localparam int unsigned LAYER_V0 = 2;
  localparam int unsigned LAYER_V1 = 3;
  localparam int unsigned PLANE_G0 = 0;
  localparam int unsigned PLANE_G1 = 1;
  localparam int unsigned PLANE_V0_LUMA = 2;
  localparam int unsigned PLANE_V0_CHROMA = 3;
  localparam int unsigned PLANE_V1_LUMA = 4;
  localparam int unsigned PLANE_V1_CHROMA = 5;

  // Pixel widths
  localparam int unsigned COMP_W = 12;
  localparam int unsigned COMP_MAX = (1 << COMP_W) - 1;
  localparam int unsigned PORT_COMP_W = 10;
  localparam int unsigned PORT_PIX_W = 3 * PORT_COMP_W;
  localparam int unsigned VIDEO_PPC = 8;

  // Geometry
  localparam int unsigned COORD_W = 16;
  localparam int unsigned PITCH_W = 16;
  localparam int unsigned MAX_LINE_PIXELS = 3840;
  localparam int unsigned MAX_LINE_PAIRS = MAX_LINE_PIXELS / PPC;
  localparam int unsigned LINE_PAIR_W = $clog2(MAX_LINE_PAIRS);

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // AXI
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 3;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_QOS_W = 4;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned AXI_BURST_BYTES = 128;
  localparam int unsigned AXI_MAX_BEATS = AXI_BURST_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned AXI_MAX_READS = 128;
  localparam int unsigned AXI_WB_ID = 4;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Pixel buffer
  localparam int unsigned PBUF_BYTES = 96 * 1024;
  localparam int unsigned PBUF_SEG_BYTES = 2048;
  localparam int unsigned PBUF_SEGS = PBUF_BYTES / PBUF_SEG_BYTES;
  localparam int unsigned PBUF_SEG_W = $clog2(PBUF_SEGS + 1);
  localparam int unsigned PBUF_WORDS = PBUF_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned PBUF_WORD_AW = $clog2(PBUF_WORDS);
  localparam int unsigned PBUF_THRESH_UNIT = 512;
  localparam int unsigned PBUF_THRESH_W = 8;
  localparam int unsigned PBUF_GRANT_WORDS = 2;

  // Tables
  localparam int unsigned CLUT_DEPTH = 256;
  localparam int unsigned CLUT_W = 24;
  localparam int unsigned GAMMA_DEPTH = 1024;
  localparam int unsigned GAMMA_W = 12;
  localparam int unsigned SCALE_PHASES = 64;
  localparam int unsigned SCALE_HTAPS = 6;
  localparam int unsigned SCALE_VTAPS = 4;
  localparam int unsigned SCALE_COEF_W = 10;
  localparam int unsigned TABLE_COPY_MAX = 1024;

  // Scaling and colour arithmetic
  localparam int unsigned STEP_FRAC_W = 16;
  localparam int unsigned STEP_W = 19;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned STEP_MIN = 1 << (STEP_FRAC_W - 4);
  localparam int unsigned STEP_MAX = 4 << STEP_FRAC_W;
  localparam int unsigned CSC_COEF_W = 16;
  localparam int unsigned CSC_COEF_FRAC_W = 12;
  localparam int unsigned CSC_OFFSET_W = 13;
  localparam int unsigned ALPHA_REG_W = 8;
  localparam int unsigned KEY_W = 24;

  // Vertical scaler result, signed with four fraction bits
  // After rounding, four 12-bit samples times 10-bit taps lie in -524,160 to
  // 523,136, so the rounding needs no extra bit.
  localparam int unsigned SCALE_VALUE_W = COMP_W + SCALE_COEF_W + $clog2(SCALE_VTAPS) - 4;

  // Commit and checker
  localparam int unsigned CHECK_LATENCY = 256;
  localparam int unsigned COMMIT_LEAD_MIN = 4;
  localparam int unsigned BUDGET_W = 16;
  localparam int unsigned FETCH_BUDGET_W = 20;
  localparam int unsigned EPOCH_W = 3;

  // Port timing
  localparam int unsigned HTOTAL_MIN = 128;
  localparam int unsigned VP_FIFO_DEPTH = 64;
  localparam int unsigned VP_LINE_COUNT_W = 8;

  // Monitor
  localparam int unsigned CRC_W = 32;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned FREEZE_W = 8;

  // Pixel formats
  typedef enum logic [4:0] {
    FMT_ARGB8888    = 5'd0,
    FMT_ABGR8888    = 5'd1,
    FMT_RGBA8888    = 5'd2,
    FMT_BGRA8888    = 5'd3,
    FMT_RGB888      = 5'd4,
    FMT_RGB565      = 5'd5,
    FMT_ARGB1555    = 5'd6,
    FMT_ARGB4444    = 5'd7,
    FMT_ARGB2101010 = 5'd8,
    FMT_INDEX8      = 5'd9,
    FMT_UYVY        = 5'd10,
    FMT_YUY2        = 5'd11,
    FMT_NV12        = 5'd12,
    FMT_NV21        = 5'd13,
    FMT_P010        = 5'd14
  } fmt_e;

  // Layer rotation, clockwise
  typedef enum logic [1:0] {
    ROT_NONE = 2'd0,
    ROT_90   = 2'd1,
    ROT_180  = 2'd2,
    ROT_270  = 2'd3
  } rot_e;

  // Tiled surfaces of rotated layers
  localparam int unsigned TILE_BYTES = AXI_BURST_BYTES;
  localparam int unsigned TILE_COLUMN_BYTES = TILE_BYTES / 2;
  localparam int unsigned TILE_OFFSET_W = $clog2(TILE_COLUMN_BYTES);

  // Walk of one plane of a rotated layer, derived by the checker
  typedef struct packed {
    logic [COORD_W-1:0]       strip_first;
    logic [COORD_W-1:0]       strips;
    logic [COORD_W-1:0]       tile_first;
    logic [COORD_W-1:0]       tiles;
    logic                     line_first;
    logic [COORD_W-1:0]       lines;
    logic [TILE_OFFSET_W-1:0] head;
    logic [TILE_OFFSET_W-1:0] tail;
  } tile_walk_t;

  // Sizes of a format's planes
  // A chroma sample is the pixel pair of UYVY and YUY2 in plane 0, and the Cb, Cr pair of
  // plane 1. Planes without tiles take 4-byte elements in plane 0 and 2-byte elements in
  // plane 1, which no walk reads. Codes past P010 have no pixel size.
  localparam int unsigned ELEMENT_LOG_W = 2;
  localparam int unsigned TILE_ROW_LOG_W = 3;

  typedef struct packed {
    logic [2:0]                     pixel_bytes;
    logic [2:0]                     sample_bytes;
    logic                           tiled;
    logic [1:0][ELEMENT_LOG_W-1:0]  element_log;
    logic [1:0][TILE_ROW_LOG_W-1:0] tile_row_log;
  } fmt_size_t;

  function automatic fmt_size_t fmt_size(input fmt_e fmt);
    fmt_size_t size;
    size.pixel_bytes = 3'd0;
    size.sample_bytes = 3'd0;
    size.tiled = 1'b0;
    size.element_log[0] = ELEMENT_LOG_W'(2);
    size.element_log[1] = ELEMENT_LOG_W'(1);
    case (fmt)
      FMT_ARGB8888, FMT_ABGR8888, FMT_RGBA8888, FMT_BGRA8888, FMT_ARGB2101010: begin
        size.pixel_bytes = 3'd4;
        size.tiled = 1'b1;
      end
      FMT_RGB888: size.pixel_bytes = 3'd3;
      FMT_RGB565, FMT_ARGB1555, FMT_ARGB4444: begin
        size.pixel_bytes = 3'd2;
        size.tiled = 1'b1;
        size.element_log[0] = ELEMENT_LOG_W'(1);
      end
      FMT_INDEX8: begin
        size.pixel_bytes = 3'd1;
        size.tiled = 1'b1;
        size.element_log[0] = ELEMENT_LOG_W'(0);
      end
      FMT_UYVY, FMT_YUY2: begin
        size.pixel_bytes  = 3'd2;
        size.sample_bytes = 3'd4;
      end
      FMT_NV12, FMT_NV21: begin
        size.pixel_bytes = 3'd1;
        size.sample_bytes = 3'd2;
        size.tiled = 1'b1;
        size.element_log[0] = ELEMENT_LOG_W'(0);
      end
      FMT_P010: begin
        size.pixel_bytes = 3'd2;
        size.sample_bytes = 3'd4;
        size.tiled = 1'b1;
        size.element_log[0] = ELEMENT_LOG_W'(1);
        size.element_log[1] = ELEMENT_LOG_W'(2);
      end
      default: ;
    endcase

    // Fill one 64-byte tile column with elements
    for (int p = 0; p < 2; p++) begin
      size.tile_row_log[p] = TILE_ROW_LOG_W'(TILE_OFFSET_W) - TILE_ROW_LOG_W'(size.element_log[p]);
    end
    return size;
  endfunction

  // Layer owners
  typedef enum logic [1:0] {
    OWNER_OUT0 = 2'd0,
    OWNER_OUT1 = 2'd1,
    OWNER_WB   = 2'd2,
    OWNER_NONE = 2'd3
  } owner_e;

  // Alpha modes
  typedef enum logic [1:0] {
    ALPHA_GLOBAL   = 2'd0,
    ALPHA_PIXEL    = 2'd1,
    ALPHA_COMBINED = 2'd2
  } alpha_mode_e;

  // Dither depths
  typedef enum logic [1:0] {
    DITHER_NONE = 2'd0,
    DITHER_6    = 2'd1,
    DITHER_8    = 2'd2,
    DITHER_10   = 2'd3
  } dither_e;

  // Write-back sources
  typedef enum logic [2:0] {
    WB_SRC_BLEND0 = 3'd0,
    WB_SRC_BLEND1 = 3'd1,
    WB_SRC_LAYER0 = 3'd2,
    WB_SRC_LAYER1 = 3'd3,
    WB_SRC_LAYER2 = 3'd4,
    WB_SRC_LAYER3 = 3'd5
  } wb_src_e;

  // Pixel of four 12-bit components (c0 R or Cr, c1 G or Y, c2 B or Cb)
  typedef struct packed {
    logic [COMP_W-1:0] a;
    logic [COMP_W-1:0] c0;
    logic [COMP_W-1:0] c1;
    logic [COMP_W-1:0] c2;
  } pix_t;

  localparam int unsigned PIX_W = $bits(pix_t);

  // Pixel-pair beat, pix[0] is the left pixel
  typedef struct packed {
    pix_t [PPC-1:0]   pix;
    logic [PPC-1:0]   pv;
    logic             premult;
    logic             sol;
    logic             eol;
    logic             eof;
  } beat_t;

  localparam int unsigned BEAT_W = $bits(beat_t);

  // Eight-pixel beat of the video layers' input side
  typedef struct packed {
    pix_t [VIDEO_PPC-1:0] pix;
    logic [VIDEO_PPC-1:0] pv;
    logic                 sol;
    logic                 eol;
    logic                 eof;
  } vbeat_t;

  // Port pixel of three 10-bit components
  typedef struct packed {
    logic [PORT_COMP_W-1:0] c0;
    logic [PORT_COMP_W-1:0] c1;
    logic [PORT_COMP_W-1:0] c2;
  } port_pix_t;

  // Post output beat, always two valid pixels
  typedef struct packed {
    port_pix_t [PPC-1:0] pix;
    logic                sol;
    logic                eol;
    logic                eof;
  } port_beat_t;

  localparam int unsigned PORT_BEAT_W = $bits(port_beat_t);

  // Colour matrix with offsets
  typedef struct packed {
    logic signed [2:0][2:0][CSC_COEF_W-1:0] coef;
    logic signed [2:0][CSC_OFFSET_W-1:0]    in_off;
    logic signed [2:0][CSC_OFFSET_W-1:0]    out_off;
  } csc_cfg_t;

  // VC-1 range mapping
  typedef struct packed {
    logic       y_en;
    logic [2:0] y_range;
    logic       uv_en;
    logic [2:0] uv_range;
  } range_map_t;

  // Pixel buffer ring of one plane
  typedef struct packed {
    logic [PBUF_SEG_W-1:0]    base;
    logic [PBUF_SEG_W-1:0]    size;
    logic [PBUF_THRESH_W-1:0] low;
    logic [PBUF_THRESH_W-1:0] high;
    logic [PBUF_THRESH_W-1:0] urgent;
  } ring_cfg_t;

  // Layer bank, with the values the checker derives
  typedef struct packed {
    owner_e                   owner;
    logic [1:0]               zorder;
    logic                     field_fetch;
    alpha_mode_e              alpha_mode;
    logic                     premult;
    logic                     src_key_en;
    logic                     dst_key_en;
    logic [ALPHA_REG_W-1:0]   global_alpha;
    fmt_e                     fmt;
    logic                     csc_en;
    logic                     chroma_interp;
    logic                     scale_en;
    rot_e                     rotation;
    logic [AXI_ADDR_W-1:0]    base0;
    logic [AXI_ADDR_W-1:0]    base1;
    logic [PITCH_W-1:0]       pitch0;
    logic [PITCH_W-1:0]       pitch1;
    logic [COORD_W-1:0]       crop_x;
    logic [COORD_W-1:0]       crop_y;
    logic [COORD_W-1:0]       crop_w;
    logic [COORD_W-1:0]       crop_h;
    logic signed [COORD_W-1:0] win_x;
    logic signed [COORD_W-1:0] win_y;
    logic [COORD_W-1:0]       win_w;
    logic [COORD_W-1:0]       win_h;
    logic [KEY_W-1:0]         src_key;
    logic [KEY_W-1:0]         dst_key;
    logic [PORT_PIX_W-1:0]    fill_color;
    ring_cfg_t [1:0]          ring;
    logic [FETCH_BUDGET_W-1:0] fetch_budget;
    logic [STEP_W-1:0]        hstep;
    logic [STEP_W-1:0]        vstep;
    logic signed [PHASE_W-1:0] hphase;
    logic signed [PHASE_W-1:0] vphase;
    csc_cfg_t                 csc;
    range_map_t               range_map;
    // Derived: visible window on screen, end exclusive
    logic                     vis;
    logic [COORD_W-1:0]       vis_x0;
    logic [COORD_W-1:0]       vis_x1;
    logic [COORD_W-1:0]       vis_y0;
    logic [COORD_W-1:0]       vis_y1;
    // Derived: source rectangle fetched and phases at its origin
    logic [COORD_W-1:0]       src_x;
    logic [COORD_W-1:0]       src_y;
    logic [COORD_W-1:0]       src_w;
    logic [COORD_W-1:0]       src_h;
    logic signed [PHASE_W-1:0] src_hphase;
    logic signed [PHASE_W-1:0] src_vphase;
    // Derived: crop in the rotated image, equal to the crop without rotation
    logic [COORD_W-1:0]       vcrop_x;
    logic [COORD_W-1:0]       vcrop_y;
    logic [COORD_W-1:0]       vcrop_w;
    logic [COORD_W-1:0]       vcrop_h;
    // Derived: strip walk of each plane of a rotated layer
    tile_walk_t [1:0]         walk;
  } layer_cfg_t;

  // Port timing and port-domain settings of one output
  typedef struct packed {
    logic                  enable;
    logic                  interlaced;
    logic                  hsync_pol;
    logic                  vsync_pol;
    logic                  de_pol;
    logic [COORD_W-1:0]    hact;
    logic [COORD_W-1:0]    htotal;
    logic [COORD_W-1:0]    hsync_start;
    logic [COORD_W-1:0]    hsync_end;
    logic [COORD_W-1:0]    vact;
    logic [COORD_W-1:0]    vtotal0;
    logic [COORD_W-1:0]    vtotal1;
    logic [COORD_W-1:0]    vsync_start;
    logic [COORD_W-1:0]    vsync_end;
    logic [COORD_W-1:0]    commit_line;
    logic [PORT_PIX_W-1:0] underflow_color;
    logic                  crc_en;
    logic                  crc_check_en;
    logic                  freeze_en;
    logic [FREEZE_W-1:0]   freeze_frames;
    logic [COORD_W-1:0]    crc_x0;
    logic [COORD_W-1:0]    crc_x1;
    logic [COORD_W-1:0]    crc_y0;
    logic [COORD_W-1:0]    crc_y1;
    logic [CRC_W-1:0]      crc_expect;
  } port_cfg_t;

  // Output bank
  typedef struct packed {
    port_cfg_t             port;
    logic [BUDGET_W-1:0]   line_budget;
    logic [PORT_PIX_W-1:0] bg_color;
    logic [ALPHA_REG_W-1:0] bg_alpha;
    logic                  csc_en;
    logic                  gamma_en;
    dither_e               dither;
    csc_cfg_t              csc;
  } out_cfg_t;

  // Write-back bank
  typedef struct packed {
    logic                  enable;
    wb_src_e               src;
    fmt_e                  fmt;
    logic                  csc_en;
    logic                  scale_en;
    logic [AXI_ADDR_W-1:0] base0;
    logic [AXI_ADDR_W-1:0] base1;
    logic [PITCH_W-1:0]    pitch0;
    logic [PITCH_W-1:0]    pitch1;
    logic [COORD_W-1:0]    out_w;
    logic [COORD_W-1:0]    out_h;
    logic [STEP_W-1:0]     hstep;
    logic [STEP_W-1:0]     vstep;
    logic signed [PHASE_W-1:0] hphase;
    logic signed [PHASE_W-1:0] vphase;
    csc_cfg_t              csc;
    logic [15:0]           idle_cycles;
  } wb_cfg_t;

  // Active table writes from the copy sequencers
  localparam int unsigned CLUT_AW = $clog2(CLUT_DEPTH);
  localparam int unsigned GAMMA_AW = $clog2(GAMMA_DEPTH);
  localparam int unsigned SCALE_PHASE_W = $clog2(SCALE_PHASES);
  localparam int unsigned NUM_SCALERS = 3;

  typedef struct packed {
    logic                 we;
    logic [CLUT_AW-1:0]   addr;
    logic [CLUT_W-1:0]    data;
  } clut_wr_t;

  typedef struct packed {
    logic                 we;
    logic [GAMMA_AW-1:0]  addr;
    logic [2:0][GAMMA_W-1:0] data;
  } gamma_wr_t;

  typedef struct packed {
    logic                 we;
    logic                 bank;
    logic [SCALE_PHASE_W-1:0] addr;
    logic signed [SCALE_VTAPS-1:0][SCALE_COEF_W-1:0] vcoef;
    logic signed [SCALE_HTAPS-1:0][SCALE_COEF_W-1:0] hcoef;
  } scoef_wr_t;

  // Expand an n-bit component to 12 bits by replicating its MSBs
  function automatic logic [COMP_W-1:0] expand8(input logic [7:0] value);
    return {value, value[7:4]};
  endfunction

  function automatic logic [COMP_W-1:0] expand10(input logic [9:0] value);
    return {value, value[9:8]};
  endfunction

  // Multiply two 12-bit fractions of full scale 4095, rounded
  function automatic logic [COMP_W-1:0] mul12(input logic [COMP_W-1:0] x,
                                              input logic [COMP_W-1:0] y);
    logic [2*COMP_W:0] product;
    product = (2 * COMP_W + 1)'(x) * (2 * COMP_W + 1)'(y) + (2 * COMP_W + 1)'(1 << (COMP_W - 1));
    product = product + (product >> COMP_W);
    return product[2*COMP_W-1:COMP_W];
  endfunction

endpackage
