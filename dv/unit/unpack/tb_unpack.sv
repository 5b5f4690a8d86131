// Unpacker unit testbench

module tb_unpack
  import mdp_pkg::*;
#(
    parameter int unsigned OUT_PPC = 2
);

  localparam int unsigned MAX_WORDS = 1 << 15;
  localparam int unsigned MAX_BEATS = 1 << 15;
  localparam int unsigned EXPECT_W = (OUT_PPC == PPC) ? $bits(beat_t) : $bits(vbeat_t);
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned HIDDEN_WAIT = 60;
  localparam int unsigned MAX_ROW_GAP = 4;

  typedef enum logic [2:0] {
    TB_RESET,
    TB_TABLE,
    TB_START,
    TB_RUN,
    TB_RESET_PULSE,
    TB_GAP,
    TB_DONE
  } tb_state_e;

  // Settings of one frame as written by the model
  typedef struct {
    int fmt;
    int premult;
    int interp;
    int field_fetch;
    int parity;
    int shown;  // 1 shown, 0 not visible, 2 visible without owner
    int crop_x;
    int crop_y;
    int crop_w;
    int crop_h;
    int src_x;
    int src_y;
    int src_w;
    int src_h;
    int in_pct;
    int ready_pct;
    int abort_kind;
    int abort_after;
    int perf;
    int clut_mid;
    int table_writes;
    int words0;
    int words1;
    int beats;
    int rotation;
    int vcrop_x;
    int vcrop_y;
    int vcrop_w;
    int vcrop_h;
    int head0;
    int head1;
  } frame_t;

  logic                             clk;
  logic                             rst_n;
  layer_cfg_t                       cfg;
  logic                             start;
  logic                             field;
  logic       [1:0]                 word_valid;
  logic       [1:0]                 word_ready;
  logic       [1:0][AXI_DATA_W-1:0] word;
  clut_wr_t                         clut_wr;
  logic                             out_valid;
  logic                             out_ready;
  beat_t                            out_beat;
  vbeat_t                           out_vbeat;

  mdp_unpack #(
      .OUT_PPC(OUT_PPC)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_start     (start),
      .i_field     (field),
      .i_word_valid(word_valid),
      .o_word_ready(word_ready),
      .i_word      (word),
      .i_clut_wr   (clut_wr),
      .o_valid     (out_valid),
      .i_ready     (out_ready),
      .o_beat      (out_beat),
      .o_vbeat     (out_vbeat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stimulus and expected values, double buffered so that beats of a frame
  // cut short are still checked against their own frame
  logic        [AXI_DATA_W-1:0] words0      [         2] [MAX_WORDS];
  logic        [AXI_DATA_W-1:0] words1      [         2] [MAX_WORDS];
  logic        [  EXPECT_W-1:0] expected    [         2] [MAX_BEATS];
  logic        [          31:0] table_writes[       256];
  logic        [    CLUT_W-1:0] table_mirror[CLUT_DEPTH];
  logic        [    CLUT_W-1:0] table_next  [CLUT_DEPTH];
  frame_t                       frames      [        ];
  string                        dir;
  int                           frame_count;
  int                           seed;
  int unsigned                  rand_state;

  function automatic int unsigned next_random();
    rand_state = rand_state ^ (rand_state << 13);
    rand_state = rand_state ^ (rand_state >> 17);
    rand_state = rand_state ^ (rand_state << 5);
    return rand_state;
  endfunction

  function automatic bit chance(int pct);
    return (next_random() % 100) < pct;
  endfunction

  function automatic string frame_text(int k);
    frame_t f;
    f = frames[k];
    return $sformatf(
        "frame %0d: fmt %0d rot %0d crop %0d,%0d %0dx%0d src %0d,%0d %0dx%0d interp %0d field %0d/%0d",
        k,
        f.fmt,
        f.rotation,
        f.crop_x,
        f.crop_y,
        f.crop_w,
        f.crop_h,
        f.src_x,
        f.src_y,
        f.src_w,
        f.src_h,
        f.interp,
        f.field_fetch,
        f.parity
    );
  endfunction

  task automatic fail(string text);
    $display("FAIL: %s", text);
    $fatal(1);
  endtask

  // Read the frame list
  task automatic read_frames();
    int fd;
    int count;
    fd = $fopen({dir, "/frames.txt"}, "r");
    if (fd == 0) fail({"cannot open ", dir, "/frames.txt"});
    count = $fscanf(fd, "%d %d", frame_count, seed);
    if (count != 2) fail("bad frame list header");
    frames = new[frame_count];
    for (int k = 0; k < frame_count; k++) begin
      frame_t f;
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          f.fmt,
          f.premult,
          f.interp,
          f.field_fetch,
          f.parity,
          f.shown,
          f.crop_x,
          f.crop_y,
          f.crop_w,
          f.crop_h,
          f.src_x,
          f.src_y,
          f.src_w,
          f.src_h,
          f.in_pct,
          f.ready_pct,
          f.abort_kind,
          f.abort_after,
          f.perf,
          f.clut_mid,
          f.table_writes,
          f.words0,
          f.words1,
          f.beats,
          f.rotation,
          f.vcrop_x,
          f.vcrop_y,
          f.vcrop_w,
          f.vcrop_h,
          f.head0,
          f.head1
      );
      if (count != 31) fail($sformatf("bad frame list line %0d", k));
      if (f.words0 > MAX_WORDS || f.words1 > MAX_WORDS || f.beats > MAX_BEATS) begin
        fail($sformatf("frame %0d is larger than the testbench arrays", k));
      end
      frames[k] = f;
    end
    $fclose(fd);
  endtask

  // Read a file of hex values, one a line
  task automatic read_hex(string name, int count, output logic [511:0] values[$]);
    int fd;
    logic [511:0] value;
    values.delete();
    if (count == 0) return;
    fd = $fopen(name, "r");
    if (fd == 0) fail({"cannot open ", name});
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) fail($sformatf("%s ends after %0d values", name, i));
      values.push_back(value);
    end
    $fclose(fd);
  endtask

  // Load the words, beats and table writes of frame k into a bank
  task automatic load_frame(int k, int bank);
    frame_t f;
    logic [511:0] values[$];
    f = frames[k];
    read_hex($sformatf("%s/f%0d_w0.hex", dir, k), f.words0, values);
    foreach (values[i]) words0[bank][i] = AXI_DATA_W'(values[i]);
    read_hex($sformatf("%s/f%0d_w1.hex", dir, k), f.words1, values);
    foreach (values[i]) words1[bank][i] = AXI_DATA_W'(values[i]);
    read_hex($sformatf("%s/f%0d_exp.hex", dir, k), f.beats, values);
    foreach (values[i]) expected[bank][i] = EXPECT_W'(values[i]);
    read_hex($sformatf("%s/f%0d_clut.hex", dir, k), f.table_writes, values);
    foreach (values[i]) table_writes[i] = 32'(values[i]);
    read_hex($sformatf("%s/f%0d_table.hex", dir, k), CLUT_DEPTH, values);
    foreach (values[i]) table_next[i] = CLUT_W'(values[i]);
  endtask

  // Layer settings as the derived values of an active bank
  // The crop of a rotated frame is the surface's, and vcrop is the rotated
  // image's, so the two differ and the unpacker must take the latter.
  function automatic layer_cfg_t frame_cfg(frame_t f);
    layer_cfg_t c;
    c = '0;
    c.owner = f.shown == 2 ? OWNER_NONE : OWNER_OUT0;
    c.vis = f.shown != 0;
    c.fmt = fmt_e'(f.fmt);
    c.premult = f.premult[0];
    c.chroma_interp = f.interp[0];
    c.field_fetch = f.field_fetch[0];
    c.crop_x = COORD_W'(f.crop_x);
    c.crop_y = COORD_W'(f.crop_y);
    c.crop_w = COORD_W'(f.crop_w);
    c.crop_h = COORD_W'(f.crop_h);
    c.src_x = COORD_W'(f.src_x);
    c.src_y = COORD_W'(f.src_y);
    c.src_w = COORD_W'(f.src_w);
    c.src_h = COORD_W'(f.src_h);
    c.rotation = rot_e'(f.rotation);
    c.vcrop_x = COORD_W'(f.vcrop_x);
    c.vcrop_y = COORD_W'(f.vcrop_y);
    c.vcrop_w = COORD_W'(f.vcrop_w);
    c.vcrop_h = COORD_W'(f.vcrop_h);
    c.walk[0].head = TILE_OFFSET_W'(f.head0);
    c.walk[1].head = TILE_OFFSET_W'(f.head1);
    return c;
  endfunction

  function automatic layer_cfg_t scrambled_cfg();
    logic [$bits(layer_cfg_t)-1:0] bits;
    for (int i = 0; i < $bits(layer_cfg_t); i += 32) begin
      bits[i+:32] = next_random();
    end
    return layer_cfg_t'(bits);
  endfunction

  function automatic string beat_text(logic [EXPECT_W-1:0] value);
    string text;
    if (OUT_PPC == PPC) begin
      beat_t b;
      b = beat_t'(value);
      text =
          $sformatf("pv %b pm %0d sol %0d eol %0d eof %0d", b.pv, b.premult, b.sol, b.eol, b.eof);
      for (int i = 0; i < PPC; i++) begin
        text = {
          text,
          $sformatf(" [%03x %03x %03x %03x]", b.pix[i].a, b.pix[i].c0, b.pix[i].c1, b.pix[i].c2)
        };
      end
    end else begin
      vbeat_t b;
      b = vbeat_t'(value);
      text = $sformatf("pv %b sol %0d eol %0d eof %0d", b.pv, b.sol, b.eol, b.eof);
      for (int i = 0; i < VIDEO_PPC; i++) begin
        text = {
          text,
          $sformatf(" [%03x %03x %03x %03x]", b.pix[i].a, b.pix[i].c0, b.pix[i].c1, b.pix[i].c2)
        };
      end
    end
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer, streams and checker
  // The running frame (run) is the one whose beats are checked and whose
  // words are offered. It changes only at a start, so a frame cut short keeps
  // running against its own bank while the next one is prepared.

  tb_state_e                state;
  int                       current;
  int                       bank;
  int                       run;
  int                       run_bank;
  bit                       streaming;
  int                       out_count;
  int                       word_count         [2];
  int                       table_index;
  int                       idle_left;
  int                       frame_cycles;
  int                       quiet_cycles;
  int                       last_beat_cycle;
  int                       total_beats;
  int                       total_words;
  int                       total_table_stalls;
  int                       row_gap;
  int                       first_beat_cycle;
  logic      [EXPECT_W-1:0] seen;

  always @(posedge clk) begin
    bit     progress;
    frame_t r;
    frame_t f;
    r = frames[run<0?0 : run];
    f = frames[current];
    progress = 1'b0;

    // Check every beat against the running frame
    seen = (OUT_PPC == PPC) ? EXPECT_W'(out_beat) : EXPECT_W'(out_vbeat);
    if (rst_n && out_valid && out_ready) begin
      if (run < 0) begin
        fail($sformatf("beat outside a frame: %s", beat_text(seen)));
      end
      if (out_count >= r.beats) begin
        fail($sformatf("%s: extra beat %s", frame_text(run), beat_text(seen)));
      end
      if (seen !== expected[run_bank][out_count]) begin
        $display("  expected %s", beat_text(expected[run_bank][out_count]));
        $display("  got      %s", beat_text(seen));
        fail($sformatf("%s: beat %0d differs", frame_text(run), out_count));
      end
      if (r.perf != 0) begin
        // Both beat types end with sol, eol and eof
        if (seen[2]) begin
          if (out_count != 0) begin
            if (frame_cycles - last_beat_cycle - 1 > MAX_ROW_GAP) begin
              fail($sformatf(
                   "%s: %0d idle cycles between rows at beat %0d",
                   frame_text(
                       run
                   ),
                   frame_cycles - last_beat_cycle - 1,
                   out_count
                   ));
            end
            if (frame_cycles - last_beat_cycle - 1 > row_gap) begin
              row_gap = frame_cycles - last_beat_cycle - 1;
            end
          end
        end else if (frame_cycles != last_beat_cycle + 1) begin
          fail($sformatf("%s: idle cycle inside a row at beat %0d", frame_text(run), out_count));
        end
      end
      if (out_count == 0) first_beat_cycle = frame_cycles;
      last_beat_cycle = frame_cycles;
      out_count++;
      total_beats++;
      progress = 1'b1;
    end

    // Count words taken
    for (int p = 0; p < 2; p++) begin
      if (rst_n && word_valid[p] && word_ready[p]) begin
        if (!streaming) fail($sformatf("plane %0d word taken outside a frame", p));
        word_count[p]++;
        total_words++;
        progress = 1'b1;
      end
    end

    frame_cycles++;
    quiet_cycles = progress ? 0 : quiet_cycles + 1;
    if (state == TB_RUN && quiet_cycles > WATCHDOG) begin
      fail($sformatf(
           "%s: no progress for %0d cycles (%0d of %0d beats, words %0d/%0d and %0d/%0d)",
           frame_text(
               run
           ),
           WATCHDOG,
           out_count,
           r.beats,
           word_count[0],
           r.words0,
           word_count[1],
           r.words1
           ));
    end

    // Offer words, holding an offered word until it is taken
    for (int p = 0; p < 2; p++) begin
      int total;
      bit taken;
      total = (p == 0) ? r.words0 : r.words1;
      taken = word_valid[p] && word_ready[p];
      if (streaming && word_count[p] < total && ((word_valid[p] && !taken) || chance(
              r.in_pct
          ))) begin
        word_valid[p] <= 1'b1;
        word[p] <= (p == 0) ? words0[run_bank][word_count[p]] : words1[run_bank][word_count[p]];
      end else if (!(word_valid[p] && !taken && state == TB_START)) begin
        word_valid[p] <= 1'b0;
        word[p] <= {8{next_random()}};
      end
    end
    out_ready <= chance(run < 0 ? 100 : r.ready_pct);

    // Rewrite table entries with their own values while a frame runs
    clut_wr   <= '0;
    if (state == TB_RUN && r.clut_mid != 0 && chance(5)) begin
      automatic logic [7:0] index = 8'(next_random());
      clut_wr <= '{we: 1'b1, addr: index, data: table_mirror[index]};
      total_table_stalls++;
    end

    // Step through the frames
    start <= 1'b0;
    case (state)
      TB_RESET: begin
        if (frame_cycles > 4) begin
          rst_n <= 1'b1;
          table_index = 0;
          state <= TB_TABLE;
        end
      end

      TB_TABLE: begin
        if (table_index < f.table_writes) begin
          clut_wr <= '{
              we: 1'b1,
              addr: table_writes[table_index][31:24],
              data: table_writes[table_index][23:0]
          };
          table_mirror[table_writes[table_index][31:24]] = table_writes[table_index][23:0];
          table_index++;
        end else begin
          state <= TB_START;
        end
      end

      TB_START: begin
        for (int i = 0; i < CLUT_DEPTH; i++) begin
          if (f.fmt == int'(FMT_INDEX8) && table_mirror[i] !== table_next[i]) begin
            fail($sformatf("%s: table differs from the model at entry %0d", frame_text(current), i
                 ));
          end
        end
        start <= 1'b1;
        field <= f.parity[0];
        cfg   <= frame_cfg(f);
        run = current;
        run_bank = bank;
        streaming = 1'b0;
        out_count = 0;
        word_count[0] = 0;
        word_count[1] = 0;
        frame_cycles = 0;
        quiet_cycles = 0;
        last_beat_cycle = 0;
        first_beat_cycle = 0;
        row_gap = 0;
        state <= TB_RUN;
      end

      TB_RUN: begin
        bit done;
        cfg <= scrambled_cfg();
        streaming = 1'b1;
        if (r.abort_kind != 0 && out_count >= r.abort_after) begin
          $display("frame %0d: cut after %0d of %0d beats by %s", run, out_count, r.beats,
                   r.abort_kind == 1 ? "a start" : "a reset");
          idle_left = 0;
          if (r.abort_kind == 2) begin
            rst_n <= 1'b0;
            idle_left = 1 + int'(next_random() % 3);
            state <= TB_RESET_PULSE;
          end else begin
            state <= TB_GAP;
          end
        end else begin
          if (r.shown != 1) begin
            done = frame_cycles > HIDDEN_WAIT;
          end else begin
            done = out_count == r.beats && word_count[0] == r.words0 && word_count[1] == r.words1;
          end
          if (done) begin
            $display("%s: %0d beats, %0d words, %0d cycles", frame_text(run), r.beats,
                     r.words0 + r.words1, frame_cycles);
            if (r.perf != 0) begin
              $display(
                  "  full rate: %0d beats in %0d cycles from the first, at most %0d idle between rows",
                  r.beats, last_beat_cycle - first_beat_cycle + 1, row_gap);
            end
            idle_left = int'(next_random() % 6);
            state <= TB_GAP;
          end
        end
      end

      TB_RESET_PULSE: begin
        run = -1;
        streaming = 1'b0;
        if (idle_left > 0) begin
          idle_left--;
        end else begin
          rst_n <= 1'b1;
          state <= TB_GAP;
        end
      end

      TB_GAP: begin
        if (idle_left > 0) begin
          idle_left--;
        end else if (current + 1 < frame_count) begin
          if (frames[current+1].table_writes > 0 && r.abort_kind == 1) begin
            fail("a frame after a cut-short frame may not rewrite the table");
          end
          current++;
          bank ^= 1;
          load_frame(current, bank);
          table_index = 0;
          state <= TB_TABLE;
        end else begin
          state <= TB_DONE;
        end
      end

      TB_DONE: begin
        if (run >= 0 && out_count != r.beats && r.abort_kind == 0) fail("last frame incomplete");
        $display("PASS: %0d frames, %0d beats, %0d words, %0d table writes during frames",
                 frame_count, total_beats, total_words, total_table_stalls);
        $finish;
      end

      default: begin
      end
    endcase
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) begin
      $display("FAIL: no +dir given");
      $finish;
    end
    read_frames();
    rand_state = 32'(seed) * 32'd2654435761 + 32'd1;
    if (rand_state == 0) rand_state = 1;
    $display("testbench: %0d frames from %s, %0d pixels a beat", frame_count, dir, OUT_PPC);
    current = 0;
    bank = 0;
    run = -1;
    run_bank = 0;
    streaming = 1'b0;
    load_frame(0, 0);
    state = TB_RESET;
    rst_n = 1'b0;
    start = 1'b0;
    field = 1'b0;
    cfg = '0;
    word_valid = '0;
    word = '0;
    clut_wr = '0;
    out_ready = 1'b0;
    frame_cycles = 0;
    quiet_cycles = 0;
    total_beats = 0;
    total_words = 0;
    total_table_stalls = 0;
    out_count = 0;
    word_count[0] = 0;
    word_count[1] = 0;
  end

  // A frame start never lets a beat or a word through in its own cycle
  tb_quiet_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !out_valid && word_ready == '0);

  // The stream to the layer keeps a beat until it is taken
  tb_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ) && $stable(
      out_vbeat
  ));

endmodule
