// Tests of rotated layers

// Rings and thresholds of a layer
task set_rings(int l, int base0, int size0, int base1 = 0, int size1 = 0);
  wr(a_layer(l, L_RING0), {18'h0, 6'(size0), 2'h0, 6'(base0)});
  wr(a_layer(l, L_THRESH0), {8'h0, 8'(size0), 8'(4 * size0), 8'(4 * size0)});
  if (l >= 2) begin
    wr(a_layer(l, L_RING1), {18'h0, 6'(size1), 2'h0, 6'(base1)});
    wr(a_layer(l, L_THRESH1), {8'h0, 8'(size1), 8'(4 * size1), 8'(4 * size1)});
  end
endtask

task release_layer(int l);
  wr(a_layer(l, L_CTRL), 32'h00FF_0003 | 32'(l << 2));
endtask

// Rule cases of rotated layers, each at its limit and one step past
task test_rot_rules();
  bit all_owners[3] = '{1, 1, 1};
  logic [31:0] base0;
  logic [31:0] base1;

  $display("rot_rules: G0 ARGB8888 rotated 90, 1024 rows in 64 tiles a strip");
  set_1080p(0);
  release_layer(2);
  set_layer(0, 0, 0, 0, 0, 0, 64, 1024, 0, 0, 1024, 64, 32, 0, 8, 0, 'h10000, 'h10000, 0, 0, 1);
  set_rings(0, 0, 8);
  wr(A_GO, 1);
  settle_and_check("rot_rules: rotated G0 committed", all_owners);
  vif.port_running[0] = 1;
  base0 = sh.layer_r[0][L_BASE0];

  // Strips
  rule_case("G0 90, ring of exactly two strips", -1);
  set_rings(0, 0, 7);
  rule_case("G0 90, ring one segment short of two strips", R_STRIPS);
  wr(a_layer(0, L_FORMAT), 32'h3000);
  rule_case("G0 270, ring one segment short of two strips", R_STRIPS);
  set_rings(0, 0, 8);
  rule_case("G0 270, ring of exactly two strips", -1);
  wr(a_layer(0, L_FORMAT), 32'h1000);

  // Pitch of plane 0, in tiles
  rule_case("G0 pitch of exactly 32 tiles", -1);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd31});
  rule_case("G0 pitch one tile short of 32 tiles", R_PITCH);
  wr(a_layer(0, L_CROP_POS), {16'd0, 16'd1});
  wr(a_layer(0, L_PITCH), {16'd0, 16'd32});
  rule_case("G0 crop at 1, pitch one tile short of 33 tiles", R_PITCH);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd33});
  rule_case("G0 crop at 1, pitch of 33 tiles", -1);
  wr(a_layer(0, L_CROP_POS), 0);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd32});

  // Alignment of plane 0
  wr(a_layer(0, L_BASE0), base0 + 64);
  rule_case("G0 base 64 off 128", R_ALIGN);
  wr(a_layer(0, L_BASE0), base0 + 96);
  rule_case("G0 base 96 off 128", R_ALIGN);
  wr(a_layer(0, L_BASE0), base0 + 128);
  rule_case("G0 base a multiple of 128", -1);
  wr(a_layer(0, L_BASE0), base0);

  // A pitch in tiles has no alignment
  wr(a_layer(0, L_PITCH), {16'd0, 16'd33});
  rule_case("G0 pitch of 33 tiles, an odd count", -1);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd96});
  rule_case("G0 pitch of 96 tiles, a multiple of 32 only", -1);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd65535});
  rule_case("G0 pitch of 65535 tiles", -1);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd32});

  // Rotation codes and formats
  wr(a_layer(0, L_FORMAT), 32'h2000);
  rule_case("G0 ROTATION 2", R_ROTATION);
  wr(a_layer(0, L_FORMAT), 32'h3000);
  rule_case("G0 ROTATION 3", -1);
  wr(a_layer(0, L_FORMAT), 32'h1004);
  rule_case("G0 RGB888 rotated 90", R_ROTATION);
  wr(a_layer(0, L_FORMAT), 32'h3004);
  rule_case("G0 RGB888 rotated 270", R_ROTATION);
  wr(a_layer(0, L_FORMAT), 32'h1005);
  rule_case("G0 RGB565 rotated 90", -1);
  wr(a_layer(0, L_FORMAT), 32'h1000);
  rule_case("G0 ROTATION 1", -1);

  // Invisible rotated layer: no strips, no fetch, no line work
  wr(a_layer(0, L_WIN_POS), {16'd0, 16'd1920});
  set_rings(0, 0, 1);
  wr(a_layer(0, L_BUDGET), 0);
  rule_case("G0 wholly off screen, ring of one segment, budget 0", -1);
  wr(a_layer(0, L_WIN_POS), {16'd0, 16'd1919});
  rule_case("G0 one column on screen, budget 0", R_FETCH);
  wr(a_layer(0, L_WIN_POS), 0);
  wr(a_layer(0, L_BUDGET), 32'hF_FFFF);
  rule_case("G0 on screen, ring of one segment", R_STRIPS);
  set_rings(0, 0, 8);

  $display("rot_rules: window of a rotated layer");
  set_layer(0, 0, 0, 0, 0, 0, 64, 3840, 0, 0, 3840, 64, 32, 0, 31, 0, 'h10000, 'h10000, 0, 0, 1);
  set_rings(0, 0, 31);
  rule_case("G0 90, CROP_H 3840", -1);
  wr(a_layer(0, L_CROP_SIZE), {16'd3841, 16'd64});
  wr(a_layer(0, L_WIN_SIZE), {16'd64, 16'd3841});
  rule_case("G0 90, CROP_H 3841", R_WINDOW);
  wr(a_layer(0, L_CROP_SIZE), {16'd64, 16'd0});
  wr(a_layer(0, L_WIN_SIZE), {16'd0, 16'd64});
  rule_case("G0 90, CROP_W 0 at CROP_X 0", R_WINDOW);
  set_layer(0, 0, 0, 0, 0, 0, 3841, 64, 0, 0, 3841, 64, 15392, 0, 8);
  rule_case("G0 unrotated, CROP_W 3841", R_WINDOW);
  set_layer(0, 0, 0, 0, 65407, 0, 64, 64, 0, 0, 64, 64, 32768, 0, 8, 0, 'h10000, 'h10000, 0, 0,
            3);
  wr(a_layer(0, L_CTRL), 32'h00FF_0010);
  rule_case("G0 270 FIELD_FETCH, CROP_X + 2 CROP_W = 65535", -1);
  wr(a_layer(0, L_CROP_POS), {16'd0, 16'd65408});
  rule_case("G0 270 FIELD_FETCH, CROP_X + 2 CROP_W = 65536", R_WINDOW);
  wr(a_layer(0, L_CROP_POS), {16'd65407, 16'd0});
  wr(a_layer(0, L_PITCH), {16'd0, 16'd64});
  rule_case("G0 270 FIELD_FETCH, CROP_Y + 2 CROP_H = 65535", -1);
  wr(a_layer(0, L_CROP_POS), {16'd65408, 16'd0});
  rule_case("G0 270 FIELD_FETCH, CROP_Y + 2 CROP_H = 65536", R_WINDOW);
  wr(a_layer(0, L_CTRL), 32'h00FF_0000);

  // Fetch budget of a full-width layer rotated 90 with an odd crop: 240 tiles
  // of 128 bytes a strip, half a strip per line
  $display("rot_rules: fetch budget on a 3840-wide output");
  set_timing(0, 3840, 4400, 4016, 4104, 1080, 1125, 1084, 1089, 0, 1100, 3333, 0);
  set_layer(0, 0, 0, 0, 1, 0, 16, 3840, 0, 0, 3840, 16, 9, 0, 30, 0, 'h10000, 'h10000, 0, 0, 1);
  set_rings(0, 0, 30);
  wr(a_layer(0, L_BUDGET), 15360);
  rule_case("G0 90, CROP_X 1, 3840 rows, budget 15360", -1);
  wr(a_layer(0, L_BUDGET), 15359);
  rule_case("G0 90, CROP_X 1, 3840 rows, budget 15359", R_FETCH);
  wr(a_layer(0, L_CTRL), 32'h00FF_0010);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd17});
  wr(a_layer(0, L_BUDGET), 30720);
  rule_case("G0 90 FIELD_FETCH, budget 30720", -1);
  wr(a_layer(0, L_BUDGET), 30719);
  rule_case("G0 90 FIELD_FETCH, budget 30719", R_FETCH);
  wr(a_layer(0, L_PITCH), {16'd0, 16'd16});
  wr(a_layer(0, L_BUDGET), 30720);
  rule_case("G0 90 FIELD_FETCH, pitch one tile short of 17 tiles", R_PITCH);
  wr(a_layer(0, L_CTRL), 32'h00FF_0000);
  set_1080p(0);

  $display("rot_rules: V0 NV12 rotated 270, 1024 rows");
  release_layer(0);
  set_layer(2, 0, 1, 12, 0, 0, 64, 1024, 0, 0, 1024, 64, 32, 16, 2, 0, 'h10000, 'h10000, 0, 0, 3);
  wr(a_layer(2, L_PITCH), {16'd16, 16'd32});
  set_rings(2, 16, 2, 18, 2);
  base1 = sh.layer_r[2][L_BASE1];
  rule_case("V0 NV12 270, rings of exactly two strips", -1);
  set_rings(2, 16, 1, 18, 2);
  rule_case("V0 luma ring one segment short", R_STRIPS);
  set_rings(2, 16, 2, 18, 1);
  rule_case("V0 chroma ring one segment short", R_STRIPS);
  set_rings(2, 16, 2, 18, 2);
  wr(a_layer(2, L_PITCH), {16'd15, 16'd32});
  rule_case("V0 chroma pitch one tile short of 16 tiles", R_PITCH);
  wr(a_layer(2, L_PITCH), {16'd16, 16'd31});
  rule_case("V0 luma pitch one tile short of 32 tiles", R_PITCH);
  wr(a_layer(2, L_PITCH), {16'd17, 16'd32});
  rule_case("V0 chroma pitch of 17 tiles, an odd count", -1);
  wr(a_layer(2, L_PITCH), {16'd16, 16'd33});
  rule_case("V0 luma pitch of 33 tiles, an odd count", -1);
  wr(a_layer(2, L_PITCH), {16'd16, 16'd32});
  wr(a_layer(2, L_BASE1), base1 + 64);
  rule_case("V0 chroma base 64 off 128", R_ALIGN);
  wr(a_layer(2, L_BASE1), base1 + 96);
  rule_case("V0 chroma base 96 off 128", R_ALIGN);
  wr(a_layer(2, L_BASE1), base1 + 256);
  rule_case("V0 chroma base a multiple of 128", -1);
  wr(a_layer(2, L_BASE1), base1);

  // A window wider and taller than the rotated crop, clipped so that the
  // chroma range starts past the crop's end and walks nothing
  wr(a_layer(2, L_WIN_POS), {-16'sd100, -16'sd1100});
  wr(a_layer(2, L_WIN_SIZE), {16'd200, 16'd2048});
  rule_case("V0 unscaled window past the rotated crop", R_SCALE);
  wr(a_layer(2, L_WIN_POS), 0);
  wr(a_layer(2, L_WIN_SIZE), {16'd64, 16'd1024});

  // Fetch budget of both planes: 16 luma and 16 chroma tiles
  wr(a_layer(2, L_BUDGET), 2048);
  rule_case("V0 NV12 270, budget 2048", -1);
  wr(a_layer(2, L_BUDGET), 2047);
  rule_case("V0 NV12 270, budget 2047", R_FETCH);
  wr(a_layer(2, L_FORMAT), 32'h100C);
  rule_case("V0 NV12 90, budget 2047", R_FETCH);
  wr(a_layer(2, L_BUDGET), 32'hF_FFFF);
  rule_case("V0 NV12 90", -1);

  // Formats that cannot be rotated
  wr(a_layer(2, L_FORMAT), 32'h100A);
  rule_case("V0 UYVY rotated 90", R_ROTATION);
  wr(a_layer(2, L_FORMAT), 32'h300B);
  rule_case("V0 YUY2 rotated 270", R_ROTATION);
  wr(a_layer(2, L_FORMAT), 32'h300E);
  wr(a_layer(2, L_PITCH), {16'd32, 16'd64});
  set_rings(2, 16, 4, 20, 4);
  rule_case("V0 P010 rotated 270", -1);
  wr(a_layer(2, L_FORMAT), 32'h200E);
  rule_case("V0 P010 ROTATION 2", R_ROTATION);

  // Line work: 2048 rows of RGB565 scaled 1/4 vertically, a pass reading 61
  // tiles of 32 pixels, so 244 groups of 8 pixels four times a line
  $display("rot_rules: line work of a rotated video layer");
  for (int rotation = 1; rotation <= 3; rotation += 2) begin
    set_layer(2, 0, 1, 5, 0, 0, 256, 2048, 0, 0, 1920, 64, 128, 0, 8, 1, 'h10000, 'h40000, 0, 0,
              rotation);
    set_rings(2, 0, 8);
    wr(a_out(0, 7), 976);
    rule_case($sformatf("V0 RGB565 %0d, budget 976", 90 * rotation), -1);
    wr(a_out(0, 7), 975);
    rule_case($sformatf("V0 RGB565 %0d, budget 975", 90 * rotation), R_WORK);
  end

  // FIELD_FETCH charges 128 bytes a tile of plane 0 whatever the scaling,
  // here 32 tiles of a 512-row ARGB8888 source
  set_1080p(0);
  set_layer(2, 0, 1, 0, 0, 0, 64, 512, 0, 0, 512, 64, 64, 0, 8, 1, 'h10000, 'h40000, 0, 0, 1);
  set_rings(2, 0, 8);
  wr(a_layer(2, L_CTRL), 32'h00FF_0014);
  wr(a_layer(2, L_BUDGET), 4096);
  rule_case("V0 90 FIELD_FETCH with SCALE_EN, budget 4096", R_SCALE);
  wr(a_layer(2, L_BUDGET), 4095);
  rule_case("V0 90 FIELD_FETCH with SCALE_EN, budget 4095", R_FETCH);
  release_layer(2);
  set_gfx_full(0, 0, 0, 0);
  rule_case("G0 unrotated again", -1);
  vif.port_running[0] = 0;
endtask

// One derived-value case of a rotated layer on output 0
task rot_case(string name, int l, int fmt, int rotation, bit ffetch, int crop_x, int crop_y,
              int crop_w, int crop_h, int win_x, int win_y, int win_w, int win_h, bit scale = 0,
              int hstep = 'h10000, int vstep = 'h10000, int hphase = 0, int vphase = 0);
  bit all_owners[3] = '{1, 1, 1};
  verdict_t v;
  for (int m = 0; m < 4; m++) if (m != l) release_layer(m);
  set_layer(l, 0, l, fmt, crop_x, crop_y, crop_w, crop_h, win_x, win_y, win_w, win_h, 256, 0, 24,
            scale, hstep, vstep, hphase, vphase, rotation);
  set_rings(l, 0, 24, 24, 24);
  if (ffetch) wr(a_layer(l, L_CTRL), 32'h00FF_0010 | 32'(l << 2));
  wr(A_GO, 1);
  v = ref_check();
  $display(
      "rot_derived: %-36s vis %0d src %0d,%0d %0dx%0d vcrop %0d,%0d walk0 %0d+%0d %0d+%0d %0d %0d %0d,%0d walk1 %0d+%0d %0d+%0d %0d",
      name, v.derived[l].vis, v.derived[l].src_x, v.derived[l].src_y, v.derived[l].src_w,
      v.derived[l].src_h, v.derived[l].vcrop_x, v.derived[l].vcrop_y,
      v.derived[l].walk[0].strip_first, v.derived[l].walk[0].strips,
      v.derived[l].walk[0].tile_first, v.derived[l].walk[0].tiles,
      v.derived[l].walk[0].line_first, v.derived[l].walk[0].lines, v.derived[l].walk[0].head,
      v.derived[l].walk[0].tail, v.derived[l].walk[1].strip_first, v.derived[l].walk[1].strips,
      v.derived[l].walk[1].tile_first, v.derived[l].walk[1].tiles, v.derived[l].walk[1].lines);
  expect_eq({name, ": reference verdict good"}, v.cause[0], 0);
  settle_and_check({"rot_derived: ", name}, all_owners);
endtask

// Derived values of rotated layers on and off screen
task test_rot_derived();
  set_1080p(0);
  wr(A_IRQ_ENABLE, 0);
  for (int rotation = 1; rotation <= 3; rotation += 2) begin
    string r;
    r = (rotation == 1) ? "90" : "270";
    rot_case({"G0 ", r, " inside"}, 0, 0, rotation, 0, 0, 0, 300, 400, 100, 100, 400, 300);
    rot_case({"G0 ", r, " odd origin and size"}, 0, 0, rotation, 0, 3, 5, 301, 401, 100, 100, 401,
             301);
    rot_case({"G0 ", r, " odd x, even y"}, 0, 0, rotation, 0, 7, 16, 64, 33, 10, 20, 33, 64);
    rot_case({"G0 ", r, " off the left"}, 0, 0, rotation, 0, 3, 5, 301, 401, -100, 100, 401, 301);
    rot_case({"G0 ", r, " off the right"}, 0, 0, rotation, 0, 3, 5, 301, 401, 1800, 100, 401, 301);
    rot_case({"G0 ", r, " off the top"}, 0, 0, rotation, 0, 3, 5, 301, 401, 100, -100, 401, 301);
    rot_case({"G0 ", r, " off the bottom"}, 0, 0, rotation, 0, 3, 5, 301, 401, 100, 1000, 401, 301);
    rot_case({"G0 ", r, " off the top left corner"}, 0, 0, rotation, 0, 2, 6, 300, 400, -37, -41,
             400, 300);
    rot_case({"G0 ", r, " wholly off the right"}, 0, 0, rotation, 0, 3, 5, 301, 401, 1920, 100,
             401, 301);
    rot_case({"G0 ", r, " wholly off the top"}, 0, 0, rotation, 0, 3, 5, 301, 401, 100, -301, 401,
             301);
    rot_case({"G0 ", r, " FIELD_FETCH"}, 0, 0, rotation, 1, 1, 2, 151, 400, 100, 100, 400, 151);
    rot_case({"G0 ", r, " FIELD_FETCH off the top"}, 0, 0, rotation, 1, 4, 3, 150, 401, 100, -7,
             401, 150);
    rot_case({"G1 RGB565 ", r, " odd"}, 1, 5, rotation, 0, 9, 11, 201, 333, 50, 60, 333, 201);
    rot_case({"G1 INDEX8 ", r, " odd"}, 1, 9, rotation, 0, 9, 11, 201, 333, 50, 60, 333, 201);
    rot_case({"V0 ARGB2101010 ", r}, 2, 8, rotation, 0, 1, 1, 99, 123, 0, 0, 123, 99);
    rot_case({"V0 NV12 ", r, " inside"}, 2, 12, rotation, 0, 0, 0, 300, 400, 100, 100, 400, 300);
    rot_case({"V0 NV12 ", r, " odd origin and size"}, 2, 12, rotation, 0, 3, 5, 301, 401, 100, 100,
             401, 301);
    rot_case({"V0 NV21 ", r, " odd x, even y"}, 2, 13, rotation, 0, 5, 8, 64, 129, 0, 0, 129, 64);
    rot_case({"V0 NV12 ", r, " off the left"}, 2, 12, rotation, 0, 3, 5, 301, 401, -101, 10, 401,
             301);
    rot_case({"V0 NV12 ", r, " off the bottom right"}, 2, 12, rotation, 0, 3, 5, 301, 401, 1601, 901,
             401, 301);
    rot_case({"V1 P010 ", r, " odd origin and size"}, 3, 14, rotation, 0, 3, 5, 301, 401, 100, 100,
             401, 301);
    rot_case({"V1 P010 ", r, " off the top"}, 3, 14, rotation, 0, 2, 7, 300, 255, 100, -33, 255,
             300);
    rot_case({"V0 NV12 ", r, " scaled 2x"}, 2, 12, rotation, 0, 2, 3, 200, 300, 100, 100, 600, 400, 1,
             'h8000, 'h8000, 0, 0);
    rot_case({"V0 NV12 ", r, " scaled 2x at the right edge"}, 2, 12, rotation, 0, 3, 3, 201, 301,
             1500, 100, 603, 403, 1, 'h8000, 'h8000, 'h4000, 'h2000);
    rot_case({"V0 NV12 ", r, " scaled 2x at the bottom edge"}, 2, 12, rotation, 0, 3, 3, 201, 301,
             100, 900, 603, 403, 1, 'h8000, 'h8000, 0, 0);
    rot_case({"V0 P010 ", r, " scaled 1/2 off the top left"}, 2, 14, rotation, 0, 1, 1, 400, 401,
             -50, -30, 200, 201, 1, 'h20000, 'h20000, -'h8000, 'h10000);
    rot_case({"V1 NV12 ", r, " scaled 3/4 with negative phases"}, 3, 12, rotation, 0, 2, 2, 300,
             333, -33, -21, 444, 400, 1, 'hC000, 'hC000, -'h18000, -'h6000);
    rot_case({"V0 NV12 ", r, " scaled, wholly off the left"}, 2, 12, rotation, 0, 0, 0, 200, 300,
             -600, 0, 600, 400, 1, 'h8000, 'h8000, 0, 0);
    rot_case({"V0 NV12 ", r, " scaled, phase past the crop"}, 2, 12, rotation, 0, 0, 0, 100, 100, 0,
             0, 200, 200, 1, 'h8000, 'h8000, 'h700000, 0);
  end
  for (int m = 0; m < 4; m++) release_layer(m);
  wr(A_GO, 1);
  settle_and_check("rot_derived: layers released");
endtask

// Random rotated and unrotated programs of one layer on output 0
task test_rot_random();
  set_1080p(0);
  wr(A_IRQ_ENABLE, 0);
  for (int n = 0; n < 250; n++) begin
    int l, fmt, rotation, cw, ch, ww, wh, pitch, ring0, ring1;
    bit scale, ffetch;
    l = $urandom_range(0, 3);
    fmt = (l < 2) ? $urandom_range(0, 9) : $urandom_range(0, 14);
    if (l >= 2 && $urandom_range(0, 1)) fmt = $urandom_range(12, 14);
    if ($urandom_range(0, 19) == 0) fmt = $urandom_range(15, 31);
    rotation = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 3) : 1 + 2 * $urandom_range(0, 1);
    scale = (l >= 2) && $urandom_range(0, 1);
    ffetch = $urandom_range(0, scale ? 9 : 4) == 0;
    cw = $urandom_range(1, 400);
    ch = $urandom_range(1, 1400);
    ww = scale ? $urandom_range(1, 2500) : ch;
    wh = scale ? $urandom_range(1, 1500) : cw;
    // Pitch in tiles when rotated, in bytes otherwise
    if (rotation % 2) pitch = ($urandom_range(0, 7) == 0) ? $urandom_range(0, 511) : 511;
    else pitch = ($urandom_range(0, 7) == 0) ? 32 * $urandom_range(0, 2047) : 65408;
    ring0 = $urandom_range(1, 24);
    ring1 = $urandom_range(1, 24);
    for (int m = 0; m < 4; m++) if (m != l) release_layer(m);
    set_layer(l, 0, l, fmt, $urandom_range(0, 80), $urandom_range(0, 80), cw, ch,
              $urandom_range(0, 2400) - 400, $urandom_range(0, 1400) - 200, ww, wh, pitch, 0,
              ring0, scale, $urandom_range('hF00, 'h40100), $urandom_range('hF00, 'h40100),
              $urandom_range(0, 'h40000) - 'h20000, $urandom_range(0, 'h40000) - 'h20000, rotation);
    set_rings(l, 0, ring0, 24, ring1);
    if (ffetch) wr(a_layer(l, L_CTRL), 32'h00FF_0010 | 32'(l << 2));
    if ($urandom_range(0, 2) == 0) wr(a_layer(l, L_BUDGET), $urandom_range(0, 40000));
    if ($urandom_range(0, 5) == 0) wr(a_out(0, 7), $urandom_range(960, 2000));
    else wr(a_out(0, 7), 3333);
    wr(A_GO, 1);
    settle_and_check($sformatf("rot_random: round %0d", n));
  end
  $display("rot_random: %0d programs committed, %0d rejected", good_count, bad_count);
  expect_true("random rotated programs both commit and reject", good_count >= 60 && bad_count >= 60);
endtask
