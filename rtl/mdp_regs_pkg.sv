// Register map of mdp_regs

package mdp_regs_pkg;

  import mdp_pkg::*;

  // Register indices (byte offset / 4)
  localparam int unsigned REG_IDX_W = 6;

  localparam logic [REG_IDX_W-1:0] GLB_ID = 6'd0;
  localparam logic [REG_IDX_W-1:0] GLB_VERSION = 6'd1;
  localparam logic [REG_IDX_W-1:0] GLB_GO = 6'd2;
  localparam logic [REG_IDX_W-1:0] GLB_COMMIT_STATUS = 6'd3;
  localparam logic [REG_IDX_W-1:0] GLB_REJECT_CAUSE0 = 6'd4;
  localparam logic [REG_IDX_W-1:0] GLB_REJECT_CAUSE1 = 6'd5;
  localparam logic [REG_IDX_W-1:0] GLB_REJECT_CAUSE_WB = 6'd6;
  localparam logic [REG_IDX_W-1:0] GLB_ACTIVE_OWNERS = 6'd7;
  localparam logic [REG_IDX_W-1:0] GLB_IRQ_STATUS = 6'd8;
  localparam logic [REG_IDX_W-1:0] GLB_IRQ_ENABLE = 6'd9;
  localparam logic [REG_IDX_W-1:0] GLB_QOS = 6'd10;
  localparam logic [REG_IDX_W-1:0] GLB_UNDERFLOW0 = 6'd12;
  localparam logic [REG_IDX_W-1:0] GLB_UNDERFLOW1 = 6'd13;
  localparam logic [REG_IDX_W-1:0] GLB_BUS_ERROR0 = 6'd16;
  localparam logic [REG_IDX_W-1:0] GLB_BUS_ERROR3 = 6'd19;
  localparam logic [REG_IDX_W-1:0] GLB_CRC_RESULT0 = 6'd20;
  localparam logic [REG_IDX_W-1:0] GLB_CRC_RESULT1 = 6'd21;
  localparam logic [REG_IDX_W-1:0] GLB_FRAME_COUNT0 = 6'd22;
  localparam logic [REG_IDX_W-1:0] GLB_FRAME_COUNT1 = 6'd23;
  localparam logic [REG_IDX_W-1:0] GLB_WB_STATUS = 6'd24;
  localparam logic [REG_IDX_W-1:0] GLB_STARVE0 = 6'd28;
  localparam logic [REG_IDX_W-1:0] GLB_STARVE3 = 6'd31;

  localparam logic [REG_IDX_W-1:0] OUT_LAST = 6'd22;
  localparam logic [REG_IDX_W-1:0] GFX_LAST = 6'd16;
  localparam logic [REG_IDX_W-1:0] VID_LAST = 6'd29;
  localparam logic [REG_IDX_W-1:0] WB_START = 6'd19;

  localparam logic [31:0] ID_VALUE = 32'h4D44_5055;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic [31:0] QOS_RESET = 32'h0000_0F00;

  // Interrupt sources
  localparam int unsigned IRQ_W = 26;
  localparam int unsigned IRQ_COMMIT = 0;
  localparam int unsigned IRQ_REJECT = 3;
  localparam int unsigned IRQ_FRAME = 6;
  localparam int unsigned IRQ_UNDERFLOW = 8;
  localparam int unsigned IRQ_BUS_ERROR = 10;
  localparam int unsigned IRQ_WB_DONE = 14;
  localparam int unsigned IRQ_WB_OVERFLOW = 15;
  localparam int unsigned IRQ_WB_ERROR = 16;
  localparam int unsigned IRQ_WB_SKIP = 17;
  localparam int unsigned IRQ_CRC_MISMATCH = 18;
  localparam int unsigned IRQ_FROZEN = 20;
  localparam int unsigned IRQ_STARVE = 22;

  // Checker rules
  localparam int unsigned RULE_W = 14;
  localparam int unsigned RULE_TIMING = 0;
  localparam int unsigned RULE_COMMIT_LINE = 1;
  localparam int unsigned RULE_FORMAT = 2;
  localparam int unsigned RULE_SCALE = 3;
  localparam int unsigned RULE_PITCH = 4;
  localparam int unsigned RULE_ALIGN = 5;
  localparam int unsigned RULE_FETCH = 6;
  localparam int unsigned RULE_WORK = 7;
  localparam int unsigned RULE_WINDOW = 8;
  localparam int unsigned RULE_OWNERSHIP = 9;
  localparam int unsigned RULE_RINGS = 10;
  localparam int unsigned RULE_THRESH = 11;
  localparam int unsigned RULE_ROTATION = 12;
  localparam int unsigned RULE_STRIPS = 13;
  localparam int unsigned OWNER_WB_INDEX = 2;

  // Steps of the layer checker
  localparam int unsigned CHK_STEP_W = 6;
  localparam logic [CHK_STEP_W-1:0] CHK_WINDOW = 6'd1;
  localparam logic [CHK_STEP_W-1:0] CHK_CLIP = 6'd2;
  localparam logic [CHK_STEP_W-1:0] CHK_OFFSET = 6'd3;
  localparam logic [CHK_STEP_W-1:0] CHK_MUL = 6'd4;
  localparam logic [CHK_STEP_W-1:0] CHK_PITCH = 6'd5;
  localparam logic [CHK_STEP_W-1:0] CHK_POS = 6'd13;
  localparam logic [CHK_STEP_W-1:0] CHK_FLOOR = 6'd14;
  localparam logic [CHK_STEP_W-1:0] CHK_LIMIT = 6'd15;
  localparam logic [CHK_STEP_W-1:0] CHK_SRC = 6'd16;
  localparam logic [CHK_STEP_W-1:0] CHK_SIZE = 6'd17;
  // The strip walk of a rotated layer takes the four steps from CHK_WALK.
  localparam logic [CHK_STEP_W-1:0] CHK_WALK = 6'd18;
  localparam logic [CHK_STEP_W-1:0] CHK_END = 6'd22;
  localparam logic [CHK_STEP_W-1:0] CHK_CHROMA = 6'd23;
  localparam logic [CHK_STEP_W-1:0] CHK_WORK = 6'd24;
  localparam logic [CHK_STEP_W-1:0] CHK_RANGE = 6'd25;
  localparam logic [CHK_STEP_W-1:0] CHK_BEAT0 = 6'd26;
  localparam logic [CHK_STEP_W-1:0] CHK_BEAT1 = 6'd27;
  localparam logic [CHK_STEP_W-1:0] CHK_BEAT2 = 6'd28;
  localparam logic [CHK_STEP_W-1:0] CHK_FETCH0 = 6'd29;
  localparam logic [CHK_STEP_W-1:0] CHK_FETCH1 = 6'd30;
  localparam logic [CHK_STEP_W-1:0] CHK_FETCH2 = 6'd31;
  localparam logic [CHK_STEP_W-1:0] CHK_BUDGET = 6'd32;
  localparam logic [CHK_STEP_W-1:0] CHK_DONE = 6'd33;

  // Format classes of the layer checker
  typedef enum logic [1:0] {
    CLASS_PACKED = 2'd0,
    CLASS_PAIRS  = 2'd1,
    CLASS_PLANAR = 2'd2,
    CLASS_NONE   = 2'd3
  } fmt_class_e;

  // Staging tables
  localparam int unsigned NUM_TABLES = 7;
  localparam int unsigned TABLE_ID_W = 3;
  localparam int unsigned TABLE_ADDR_W = 12;
  localparam logic [TABLE_ID_W-1:0] TBL_CLUT0 = 3'd0;
  localparam logic [TABLE_ID_W-1:0] TBL_SCOEF0 = 3'd2;
  localparam logic [TABLE_ID_W-1:0] TBL_SCOEF_WB = 3'd4;
  localparam logic [TABLE_ID_W-1:0] TBL_GAMMA0 = 3'd5;
  localparam int unsigned SCOEF_WORDS_PER_PHASE = SCALE_HTAPS + SCALE_VTAPS;
  localparam int unsigned SCOEF_WORDS = SCALE_PHASES * SCOEF_WORDS_PER_PHASE;

  // Decoded access
  typedef enum logic [2:0] {
    DEC_NONE   = 3'd0,
    DEC_GLOBAL = 3'd1,
    DEC_OUT    = 3'd2,
    DEC_LAYER  = 3'd3,
    DEC_WB     = 3'd4,
    DEC_TABLE  = 3'd5
  } dec_kind_e;

  typedef struct packed {
    dec_kind_e               kind;
    logic [1:0]              unit;
    logic [REG_IDX_W-1:0]    index;
    logic [TABLE_ID_W-1:0]   table_id;
    logic [TABLE_ADDR_W-1:0] table_addr;
    logic                    error;
    logic                    shadow;
  } dec_t;

  // Derived values of one layer
  typedef struct packed {
    logic                      vis;
    logic [COORD_W-1:0]        vis_x0;
    logic [COORD_W-1:0]        vis_x1;
    logic [COORD_W-1:0]        vis_y0;
    logic [COORD_W-1:0]        vis_y1;
    logic [COORD_W-1:0]        src_x;
    logic [COORD_W-1:0]        src_y;
    logic [COORD_W-1:0]        src_w;
    logic [COORD_W-1:0]        src_h;
    logic signed [PHASE_W-1:0] src_hphase;
    logic signed [PHASE_W-1:0] src_vphase;
    logic [COORD_W-1:0]        vcrop_x;
    logic [COORD_W-1:0]        vcrop_y;
    logic [COORD_W-1:0]        vcrop_w;
    logic [COORD_W-1:0]        vcrop_h;
    tile_walk_t [1:0]          walk;
  } derived_t;

  // Identity matrix
  function automatic csc_cfg_t csc_reset();
    csc_cfg_t csc;
    csc = '0;
    for (int i = 0; i < 3; i++) begin
      csc.coef[i][i] = CSC_COEF_W'(1 << CSC_COEF_FRAC_W);
    end
    return csc;
  endfunction

  function automatic out_cfg_t out_reset();
    out_cfg_t cfg;
    cfg = '0;
    cfg.bg_alpha = '1;
    cfg.csc = csc_reset();
    return cfg;
  endfunction

  function automatic layer_cfg_t layer_reset();
    layer_cfg_t cfg;
    cfg = '0;
    cfg.owner = OWNER_NONE;
    cfg.global_alpha = '1;
    cfg.hstep = STEP_W'(1 << STEP_FRAC_W);
    cfg.vstep = STEP_W'(1 << STEP_FRAC_W);
    cfg.csc = csc_reset();
    return cfg;
  endfunction

  function automatic wb_cfg_t wb_reset();
    wb_cfg_t cfg;
    cfg = '0;
    cfg.hstep = STEP_W'(1 << STEP_FRAC_W);
    cfg.vstep = STEP_W'(1 << STEP_FRAC_W);
    cfg.csc = csc_reset();
    return cfg;
  endfunction

  // Matrix registers, C0 to C4 then OFF0 to OFF2
  function automatic logic [31:0] csc_read(input csc_cfg_t csc, input logic [2:0] index);
    logic [31:0] word;
    word = '0;
    case (index)
      3'd0: word = {csc.coef[0][1], csc.coef[0][0]};
      3'd1: word = {csc.coef[1][0], csc.coef[0][2]};
      3'd2: word = {csc.coef[1][2], csc.coef[1][1]};
      3'd3: word = {csc.coef[2][1], csc.coef[2][0]};
      3'd4: word = {16'h0, csc.coef[2][2]};
      3'd5: word = {3'h0, csc.in_off[1], 3'h0, csc.in_off[0]};
      3'd6: word = {3'h0, csc.out_off[0], 3'h0, csc.in_off[2]};
      3'd7: word = {3'h0, csc.out_off[2], 3'h0, csc.out_off[1]};
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic csc_cfg_t csc_write(input csc_cfg_t csc_in, input logic [2:0] index,
                                         input logic [31:0] word);
    csc_cfg_t csc;
    csc = csc_in;
    case (index)
      3'd0: {csc.coef[0][1], csc.coef[0][0]} = word;
      3'd1: {csc.coef[1][0], csc.coef[0][2]} = word;
      3'd2: {csc.coef[1][2], csc.coef[1][1]} = word;
      3'd3: {csc.coef[2][1], csc.coef[2][0]} = word;
      3'd4: csc.coef[2][2] = word[15:0];
      3'd5: begin
        csc.in_off[0] = word[12:0];
        csc.in_off[1] = word[28:16];
      end
      3'd6: begin
        csc.in_off[2]  = word[12:0];
        csc.out_off[0] = word[28:16];
      end
      3'd7: begin
        csc.out_off[1] = word[12:0];
        csc.out_off[2] = word[28:16];
      end
      default: ;
    endcase
    return csc;
  endfunction

  // Output bank
  function automatic logic [31:0] out_read(input out_cfg_t cfg, input logic [REG_IDX_W-1:0] index);
    logic [31:0] word;
    word = '0;
    case (index)
      6'd0: begin
        word[0]   = cfg.port.enable;
        word[1]   = cfg.port.interlaced;
        word[2]   = cfg.port.hsync_pol;
        word[3]   = cfg.port.vsync_pol;
        word[4]   = cfg.port.de_pol;
        word[5]   = cfg.csc_en;
        word[6]   = cfg.gamma_en;
        word[9:8] = cfg.dither;
      end
      6'd1: word = {cfg.port.htotal, cfg.port.hact};
      6'd2: word = {cfg.port.hsync_end, cfg.port.hsync_start};
      6'd3: word = {cfg.port.vtotal0, cfg.port.vact};
      6'd4: word = {cfg.port.vsync_end, cfg.port.vsync_start};
      6'd5: word[15:0] = cfg.port.vtotal1;
      6'd6: word[15:0] = cfg.port.commit_line;
      6'd7: word[15:0] = cfg.line_budget;
      6'd8: word[29:0] = cfg.bg_color;
      6'd9: word[7:0] = cfg.bg_alpha;
      6'd10: word[29:0] = cfg.port.underflow_color;
      6'd11, 6'd12, 6'd13, 6'd14, 6'd15, 6'd16, 6'd17, 6'd18:
      word = csc_read(cfg.csc, 3'(index - 6'd11));
      6'd19: begin
        word[0]    = cfg.port.crc_en;
        word[1]    = cfg.port.crc_check_en;
        word[2]    = cfg.port.freeze_en;
        word[15:8] = cfg.port.freeze_frames;
      end
      6'd20: word = {cfg.port.crc_x1, cfg.port.crc_x0};
      6'd21: word = {cfg.port.crc_y1, cfg.port.crc_y0};
      6'd22: word = cfg.port.crc_expect;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic out_cfg_t out_write(input out_cfg_t cfg_in, input logic [REG_IDX_W-1:0] index,
                                         input logic [31:0] word);
    out_cfg_t cfg;
    cfg = cfg_in;
    case (index)
      6'd0: begin
        cfg.port.enable     = word[0];
        cfg.port.interlaced = word[1];
        cfg.port.hsync_pol  = word[2];
        cfg.port.vsync_pol  = word[3];
        cfg.port.de_pol     = word[4];
        cfg.csc_en          = word[5];
        cfg.gamma_en        = word[6];
        cfg.dither          = dither_e'(word[9:8]);
      end
      6'd1: {cfg.port.htotal, cfg.port.hact} = word;
      6'd2: {cfg.port.hsync_end, cfg.port.hsync_start} = word;
      6'd3: {cfg.port.vtotal0, cfg.port.vact} = word;
      6'd4: {cfg.port.vsync_end, cfg.port.vsync_start} = word;
      6'd5: cfg.port.vtotal1 = word[15:0];
      6'd6: cfg.port.commit_line = word[15:0];
      6'd7: cfg.line_budget = word[15:0];
      6'd8: cfg.bg_color = word[29:0];
      6'd9: cfg.bg_alpha = word[7:0];
      6'd10: cfg.port.underflow_color = word[29:0];
      6'd11, 6'd12, 6'd13, 6'd14, 6'd15, 6'd16, 6'd17, 6'd18:
      cfg.csc = csc_write(cfg.csc, 3'(index - 6'd11), word);
      6'd19: begin
        cfg.port.crc_en        = word[0];
        cfg.port.crc_check_en  = word[1];
        cfg.port.freeze_en     = word[2];
        cfg.port.freeze_frames = word[15:8];
      end
      6'd20: {cfg.port.crc_x1, cfg.port.crc_x0} = word;
      6'd21: {cfg.port.crc_y1, cfg.port.crc_y0} = word;
      6'd22: cfg.port.crc_expect = word;
      default: ;
    endcase
    return cfg;
  endfunction

  // Ring and threshold words
  function automatic logic [31:0] ring_read(input logic [PBUF_SEG_W-1:0] base,
                                            input logic [PBUF_SEG_W-1:0] size);
    return {18'h0, size, 2'h0, base};
  endfunction

  function automatic logic [31:0] thresh_read(input logic [PBUF_THRESH_W-1:0] low,
                                              input logic [PBUF_THRESH_W-1:0] high,
                                              input logic [PBUF_THRESH_W-1:0] urgent);
    return {8'h0, urgent, high, low};
  endfunction

  // Layer bank
  // The derived fields of a layer bank have no register.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [31:0] layer_read(input layer_cfg_t cfg,
                                             input logic [REG_IDX_W-1:0] index);
    logic [31:0] word;
    word = '0;
    case (index)
      6'd0: begin
        word[1:0]   = cfg.owner;
        word[3:2]   = cfg.zorder;
        word[4]     = cfg.field_fetch;
        word[6:5]   = cfg.alpha_mode;
        word[7]     = cfg.premult;
        word[8]     = cfg.src_key_en;
        word[9]     = cfg.dst_key_en;
        word[23:16] = cfg.global_alpha;
      end
      6'd1: begin
        word[4:0] = cfg.fmt;
        word[8] = cfg.csc_en;
        word[9] = cfg.chroma_interp;
        word[10] = cfg.scale_en;
        word[13:12] = cfg.rotation;
      end
      6'd2: word = cfg.base0;
      6'd3: word = cfg.base1;
      6'd4: word = {cfg.pitch1, cfg.pitch0};
      6'd5: word = {cfg.crop_y, cfg.crop_x};
      6'd6: word = {cfg.crop_h, cfg.crop_w};
      6'd7: word = {cfg.win_y, cfg.win_x};
      6'd8: word = {cfg.win_h, cfg.win_w};
      6'd9: word[23:0] = cfg.src_key;
      6'd10: word[23:0] = cfg.dst_key;
      6'd11: word[29:0] = cfg.fill_color;
      6'd12: word = ring_read(cfg.ring[0].base, cfg.ring[0].size);
      6'd13: word = ring_read(cfg.ring[1].base, cfg.ring[1].size);
      6'd14: word = thresh_read(cfg.ring[0].low, cfg.ring[0].high, cfg.ring[0].urgent);
      6'd15: word = thresh_read(cfg.ring[1].low, cfg.ring[1].high, cfg.ring[1].urgent);
      6'd16: word[19:0] = cfg.fetch_budget;
      6'd17: word[18:0] = cfg.hstep;
      6'd18: word[18:0] = cfg.vstep;
      6'd19: word = cfg.hphase;
      6'd20: word = cfg.vphase;
      6'd21, 6'd22, 6'd23, 6'd24, 6'd25, 6'd26, 6'd27, 6'd28:
      word = csc_read(cfg.csc, 3'(index - 6'd21));
      6'd29: begin
        word[0]   = cfg.range_map.y_en;
        word[3:1] = cfg.range_map.y_range;
        word[4]   = cfg.range_map.uv_en;
        word[7:5] = cfg.range_map.uv_range;
      end
      default: word = '0;
    endcase
    return word;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // FORMAT bits 10:8 stay zero on graphics layers
  function automatic layer_cfg_t layer_write(input layer_cfg_t cfg_in,
                                             input logic [REG_IDX_W-1:0] index,
                                             input logic [31:0] word, input logic video);
    layer_cfg_t cfg;
    cfg = cfg_in;
    case (index)
      6'd0: begin
        cfg.owner        = owner_e'(word[1:0]);
        cfg.zorder       = word[3:2];
        cfg.field_fetch  = word[4];
        cfg.alpha_mode   = alpha_mode_e'(word[6:5]);
        cfg.premult      = word[7];
        cfg.src_key_en   = word[8];
        cfg.dst_key_en   = word[9];
        cfg.global_alpha = word[23:16];
      end
      6'd1: begin
        cfg.fmt           = fmt_e'(word[4:0]);
        cfg.csc_en        = video & word[8];
        cfg.chroma_interp = video & word[9];
        cfg.scale_en      = video & word[10];
        cfg.rotation      = rot_e'(word[13:12]);
      end
      6'd2: cfg.base0 = word;
      6'd3: cfg.base1 = word;
      6'd4: {cfg.pitch1, cfg.pitch0} = word;
      6'd5: {cfg.crop_y, cfg.crop_x} = word;
      6'd6: {cfg.crop_h, cfg.crop_w} = word;
      6'd7: {cfg.win_y, cfg.win_x} = word;
      6'd8: {cfg.win_h, cfg.win_w} = word;
      6'd9: cfg.src_key = word[23:0];
      6'd10: cfg.dst_key = word[23:0];
      6'd11: cfg.fill_color = word[29:0];
      6'd12: begin
        cfg.ring[0].base = word[5:0];
        cfg.ring[0].size = word[13:8];
      end
      6'd13: begin
        cfg.ring[1].base = word[5:0];
        cfg.ring[1].size = word[13:8];
      end
      6'd14: {cfg.ring[0].urgent, cfg.ring[0].high, cfg.ring[0].low} = word[23:0];
      6'd15: {cfg.ring[1].urgent, cfg.ring[1].high, cfg.ring[1].low} = word[23:0];
      6'd16: cfg.fetch_budget = word[19:0];
      6'd17: cfg.hstep = word[18:0];
      6'd18: cfg.vstep = word[18:0];
      6'd19: cfg.hphase = word;
      6'd20: cfg.vphase = word;
      6'd21, 6'd22, 6'd23, 6'd24, 6'd25, 6'd26, 6'd27, 6'd28:
      cfg.csc = csc_write(cfg.csc, 3'(index - 6'd21), word);
      6'd29: begin
        cfg.range_map.y_en     = word[0];
        cfg.range_map.y_range  = word[3:1];
        cfg.range_map.uv_en    = word[4];
        cfg.range_map.uv_range = word[7:5];
      end
      default: ;
    endcase
    return cfg;
  endfunction

  // Write-back bank, START excluded
  function automatic logic [31:0] wb_read(input wb_cfg_t cfg, input logic [REG_IDX_W-1:0] index);
    logic [31:0] word;
    word = '0;
    case (index)
      6'd0: word[5:0] = {cfg.scale_en, cfg.csc_en, cfg.src, cfg.enable};
      6'd1: word[4:0] = cfg.fmt;
      6'd2: word = cfg.base0;
      6'd3: word = cfg.base1;
      6'd4: word = {cfg.pitch1, cfg.pitch0};
      6'd5: word = {cfg.out_h, cfg.out_w};
      6'd6: word[18:0] = cfg.hstep;
      6'd7: word[18:0] = cfg.vstep;
      6'd8: word = cfg.hphase;
      6'd9: word = cfg.vphase;
      6'd10, 6'd11, 6'd12, 6'd13, 6'd14, 6'd15, 6'd16, 6'd17:
      word = csc_read(cfg.csc, 3'(index - 6'd10));
      6'd18: word[15:0] = cfg.idle_cycles;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic wb_cfg_t wb_write(input wb_cfg_t cfg_in, input logic [REG_IDX_W-1:0] index,
                                       input logic [31:0] word);
    wb_cfg_t cfg;
    cfg = cfg_in;
    case (index)
      6'd0: begin
        cfg.enable   = word[0];
        cfg.src      = wb_src_e'(word[3:1]);
        cfg.csc_en   = word[4];
        cfg.scale_en = word[5];
      end
      6'd1: cfg.fmt = fmt_e'(word[4:0]);
      6'd2: cfg.base0 = word;
      6'd3: cfg.base1 = word;
      6'd4: {cfg.pitch1, cfg.pitch0} = word;
      6'd5: {cfg.out_h, cfg.out_w} = word;
      6'd6: cfg.hstep = word[18:0];
      6'd7: cfg.vstep = word[18:0];
      6'd8: cfg.hphase = word;
      6'd9: cfg.vphase = word;
      6'd10, 6'd11, 6'd12, 6'd13, 6'd14, 6'd15, 6'd16, 6'd17:
      cfg.csc = csc_write(cfg.csc, 3'(index - 6'd10), word);
      6'd18: cfg.idle_cycles = word[15:0];
      default: ;
    endcase
    return cfg;
  endfunction

  // Global registers
  function automatic logic global_mapped(input logic [REG_IDX_W-1:0] index);
    return (index <= GLB_QOS) || (index == GLB_UNDERFLOW0) || (index == GLB_UNDERFLOW1) ||
        ((index >= GLB_BUS_ERROR0) && (index <= GLB_WB_STATUS)) ||
        ((index >= GLB_STARVE0) && (index <= GLB_STARVE3));
  endfunction

  function automatic logic global_read_only(input logic [REG_IDX_W-1:0] index);
    return (index == GLB_ID) || (index == GLB_VERSION) || (index == GLB_COMMIT_STATUS) ||
        ((index >= GLB_REJECT_CAUSE0) && (index <= GLB_ACTIVE_OWNERS)) ||
        ((index >= GLB_CRC_RESULT0) && (index <= GLB_FRAME_COUNT1));
  endfunction

  // Scaler words of one phase: taps H0 to H5 at slots 0 to 5, V0 to V3 at 8 to 11
  function automatic logic scoef_slot_mapped(input logic [3:0] slot);
    return (slot <= 4'd5) || ((slot >= 4'd8) && (slot <= 4'd11));
  endfunction

  function automatic logic [TABLE_ADDR_W-1:0] scoef_addr(input logic [5:0] phase,
                                                         input logic [3:0] slot);
    logic [3:0] packed_slot;
    packed_slot = (slot <= 4'd5) ? slot : slot - 4'd2;
    return ({6'h0, phase} << 3) + ({6'h0, phase} << 1) + {8'h0, packed_slot};
  endfunction

  // Address decode
  function automatic dec_t decode(input logic [APB_ADDR_W-1:2] addr, input logic write,
                                  input logic [APB_STRB_W-1:0] strb);
    dec_t dec;
    logic [3:0] page;
    dec = '0;
    dec.kind = DEC_NONE;
    page = addr[15:12];
    if (page == 4'h0) begin
      dec.index = addr[7:2];
      case (addr[11:8])
        4'h0: begin
          if (global_mapped(addr[7:2])) begin
            dec.kind = DEC_GLOBAL;
          end
        end
        4'h1: begin
          dec.unit  = {1'b0, addr[7]};
          dec.index = {1'b0, addr[6:2]};
          if ({1'b0, addr[6:2]} <= OUT_LAST) begin
            dec.kind = DEC_OUT;
          end
        end
        4'h2, 4'h3: begin
          dec.unit  = addr[8:7];
          dec.index = {1'b0, addr[6:2]};
          if ({1'b0, addr[6:2]} <= (addr[8] ? VID_LAST : GFX_LAST)) begin
            dec.kind = DEC_LAYER;
          end
        end
        4'h4: begin
          dec.index = {1'b0, addr[6:2]};
          if (!addr[7] && ({1'b0, addr[6:2]} <= WB_START)) begin
            dec.kind = DEC_WB;
          end
        end
        default: ;
      endcase
    end else if (page == 4'h1) begin
      if (!addr[11]) begin
        dec.kind = DEC_TABLE;
        dec.table_id = TBL_CLUT0 + TABLE_ID_W'(addr[10]);
        dec.table_addr = TABLE_ADDR_W'(addr[9:2]);
      end
    end else if ((page >= 4'h2) && (page <= 4'h4)) begin
      if (scoef_slot_mapped(addr[5:2])) begin
        dec.kind = DEC_TABLE;
        dec.table_id = TBL_SCOEF0 + TABLE_ID_W'(page - 4'h2);
        dec.table_addr = scoef_addr(addr[11:6], addr[5:2]);
      end
    end else if (page[3]) begin
      if (page[1:0] != 2'b11) begin
        dec.kind = DEC_TABLE;
        dec.table_id = TBL_GAMMA0 + TABLE_ID_W'(page[2]);
        dec.table_addr = {page[1:0], addr[11:2]};
      end
    end

    // Errors and shadow writes
    case (dec.kind)
      DEC_NONE: dec.error = 1'b1;
      DEC_GLOBAL: dec.error = write && global_read_only(dec.index);
      DEC_TABLE: dec.error = write && (strb != '1);
      default: dec.error = 1'b0;
    endcase
    dec.shadow = (dec.kind == DEC_OUT) || (dec.kind == DEC_LAYER) ||
        ((dec.kind == DEC_WB) && (dec.index != WB_START));
    return dec;
  endfunction

  // Planes of a format
  function automatic logic fmt_defined(input fmt_e fmt);
    return 5'(fmt) <= 5'(FMT_P010);
  endfunction

  function automatic logic fmt_two_plane(input fmt_e fmt);
    return (fmt == FMT_NV12) || (fmt == FMT_NV21) || (fmt == FMT_P010);
  endfunction

endpackage
