// Layer output stage testbench

module tb_layer_out;
  import mdp_pkg::*;
  import tb_layer_pkg::*;

  localparam int HIT_NONE = 0;
  localparam int HIT_AT_BEAT = 1;
  localparam int HIT_AT_CYCLE = 2;
  localparam int HIT_WITH_START = 3;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         start = 1'b0;
  logic                         hit = 1'b0;
  logic                         show = 1'b0;
  logic        [   COORD_W-1:0] vis_x0 = '0;
  logic        [   COORD_W-1:0] vis_x1 = '0;
  logic        [   COORD_W-1:0] vis_y0 = '0;
  logic        [   COORD_W-1:0] vis_y1 = '0;
  logic        [PORT_PIX_W-1:0] fill_color = '0;
  logic                         src_valid = 1'b0;
  logic                         src_ready;
  beat_t                        src_beat;
  logic                         out_valid;
  logic                         out_ready;
  beat_t                        out_beat;

  int unsigned                  gap_percent = 0;
  beat_t                        source           [$];
  beat_t                        next_source      [$];
  int                           frames = 0;
  bit                           start_now = 1'b0;
  int                           hits = 0;
  longint                       source_beats = 0;

  always #1 clk = ~clk;

  mdp_layer_out u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start     (start),
      .i_show      (show),
      .i_vis_x0    (vis_x0),
      .i_vis_x1    (vis_x1),
      .i_vis_y0    (vis_y0),
      .i_vis_y1    (vis_y1),
      .i_fill_color(fill_color),
      .i_hit       (hit),
      .i_valid     (src_valid),
      .o_ready     (src_ready),
      .i_beat      (src_beat),
      .o_valid     (out_valid),
      .i_ready     (out_ready),
      .o_beat      (out_beat)
  );

  tb_layer_sink u_sink (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start),
      .hit  (hit),
      .valid(out_valid),
      .ready(out_ready),
      .beat (out_beat)
  );

  // Model the pipeline ahead of the stage
  // A start or a reset flushes it, like the unpacker.
  always @(posedge clk) begin
    if (!rst_n || start) begin
      source.delete();
      if (rst_n) source = next_source;
      src_valid <= 1'b0;
    end else begin
      if (src_valid && src_ready) begin
        void'(source.pop_front());
        source_beats++;
      end
      if (!(src_valid && !src_ready)) begin
        if (source.size() > 0 && !chance(gap_percent)) begin
          src_valid <= 1'b1;
          src_beat  <= source[0];
        end else begin
          src_valid <= 1'b0;
        end
      end
    end
  end

  // Apply a reset
  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Run one frame
  // The frame ends when every beat has been checked and the source is
  // drained, or early when stop_beat beats have been taken (a later start or
  // reset then cuts it).
  task automatic run_frame(window_t w, bit owned, int hit_mode, int hit_arg, int stop_beat);
    pix_t   pixels   [];
    beat_t  screen   [$ ];
    bit     premult;
    int     width;
    int     height;
    int     timeout;
    longint cycles;
    bit     hit_done;

    cover_window(w, owned);
    width   = window_width(w);
    height  = window_height(w);
    premult = chance(50);
    pixels  = new[width * height];
    foreach (pixels[i]) pixels[i] = random_pix();
    next_source.delete();
    screen.delete();
    if (owned && w.vis) begin
      window_beats(width, height, pixels, premult, next_source);
      screen_beats(w, pixels, premult, screen);
    end

    // Start the frame
    if (!start_now) @(negedge clk);
    start_now  = 1'b0;
    fill_color = PORT_PIX_W'({random32(), random32()});
    u_sink.prepare_frame(screen, fill_pixel(fill_color));
    show = owned && w.vis;
    vis_x0 = COORD_W'(w.vis_x0);
    vis_x1 = COORD_W'(w.vis_x1);
    vis_y0 = COORD_W'(w.vis_y0);
    vis_y1 = COORD_W'(w.vis_y1);
    start = 1'b1;
    hit = (hit_mode == HIT_WITH_START);
    @(negedge clk);
    start = 1'b0;
    hit   = 1'b0;
    frames++;

    // Wait for the window, pulsing the hit on the way
    timeout  = 200 + 40 * (screen.size() + 1);
    cycles   = 0;
    hit_done = 1'b0;
    while (!(u_sink.frame_done() && source.size() == 0 && !src_valid)) begin
      hit = 1'b0;
      if (stop_beat >= 0 && u_sink.index >= stop_beat) return;
      if (!hit_done && ((hit_mode == HIT_AT_BEAT && u_sink.index >= hit_arg) ||
                        (hit_mode == HIT_AT_CYCLE && cycles >= hit_arg))) begin
        hit = 1'b1;
        hit_done = 1'b1;
        hits++;
      end
      @(negedge clk);
      cycles++;
      if (cycles > timeout) begin
        u_sink.fail($sformatf(
                    "frame timed out with %0d of %0d beats and %0d source beats left",
                    u_sink.index,
                    screen.size(),
                    source.size()
                    ));
        break;
      end
    end
    hit = 1'b0;

    // Hit after the window
    if ((hit_mode == HIT_AT_BEAT || hit_mode == HIT_AT_CYCLE) && !hit_done) begin
      hit = 1'b1;
      hits++;
      @(negedge clk);
      hit = 1'b0;
    end

    // Idle a little
    repeat (between(0, 4)) @(negedge clk);
  endtask

  function automatic window_t random_screen_window(int kind);
    int hact;
    int vact;
    if (chance(3)) begin
      hact = MAX_LINE_PIXELS;
      vact = between(1, 2);
    end else begin
      hact = 2 * between(1, 40);
      vact = between(1, 6);
    end
    return pick_window(kind, hact, vact);
  endfunction

  function automatic void random_rates();
    int choice;
    choice = between(0, 3);
    gap_percent = (choice == 0) ? 0 : (choice == 1) ? 20 : (choice == 2) ? 50 : 80;
    choice = between(0, 3);
    u_sink.ready_percent = (choice == 0) ? 100 : (choice == 1) ? 70 : (choice == 2) ? 40 : 15;
  endfunction

  // Tests
  task automatic test_windows(int count);
    for (int n = 0; n < count; n++) begin
      random_rates();
      run_frame(random_screen_window(n % WINDOW_KINDS), !chance(5), HIT_NONE, 0, -1);
      if (n % 1000 == 999) $display("tb_layer_out: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  task automatic test_full_rate(int count);
    gap_percent = 0;
    u_sink.ready_percent = 100;
    u_sink.strict_rate = 1'b1;
    for (int n = 0; n < count; n++) begin
      run_frame(random_screen_window(n % WINDOW_KINDS), 1'b1, HIT_NONE, 0, -1);
      if (n % 1000 == 999) $display("tb_layer_out: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
    run_frame(derive_window(MAX_LINE_PIXELS, 2, 0, 0, MAX_LINE_PIXELS, 2), 1'b1, HIT_NONE, 0, -1);
    run_frame(derive_window(MAX_LINE_PIXELS, 2, 1, 0, MAX_LINE_PIXELS, 2), 1'b1, HIT_NONE, 0, -1);
    run_frame(derive_window(MAX_LINE_PIXELS, 2, -1, 0, MAX_LINE_PIXELS, 2), 1'b1, HIT_NONE, 0, -1);
    run_frame(derive_window(MAX_LINE_PIXELS, 2, MAX_LINE_PIXELS - 1, 0, 1, 2), 1'b1, HIT_NONE, 0,
              -1);
  endtask

  task automatic test_hit(int count);
    for (int n = 0; n < count; n++) begin
      window_t w;
      int beats;
      int mode;
      bit owned;
      w = random_screen_window(n % WINDOW_KINDS);
      beats = 0;
      if (w.vis) beats = window_height(w) * ((w.vis_x1 - 1) / 2 - w.vis_x0 / 2 + 1);
      random_rates();
      if (n % 8 == 7) begin
        gap_percent = 0;
        u_sink.ready_percent = 100;
      end
      owned = !chance(5);
      mode  = n % 5;
      case (mode)
        0: run_frame(w, owned, HIT_AT_BEAT, between(1, max_int(beats - 1, 1)), -1);
        1: run_frame(w, owned, HIT_AT_BEAT, max_int(beats - 1, 0), -1);
        2: run_frame(w, owned, HIT_AT_BEAT, 0, -1);
        3: run_frame(w, owned, HIT_AT_CYCLE, between(0, 3 * beats + 2), -1);
        default: run_frame(w, owned, HIT_AT_BEAT, beats, -1);
      endcase
      if (n % 1000 == 999) $display("tb_layer_out: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  task automatic test_restart(int count);
    for (int n = 0; n < count; n++) begin
      window_t w;
      int beats;
      w = random_screen_window(n % WINDOW_KINDS);
      beats = 0;
      if (w.vis) beats = window_height(w) * ((w.vis_x1 - 1) / 2 - w.vis_x0 / 2 + 1);
      random_rates();
      if (n % 10 == 3) begin
        run_frame(w, 1'b1, HIT_WITH_START, 0, -1);
      end else if (n % 10 == 6) begin
        run_frame(w, 1'b1, HIT_AT_BEAT, between(0, beats), between(0, beats));
      end else begin
        run_frame(w, 1'b1, HIT_NONE, 0, chance(70) ? between(0, beats) : -1);
      end
      if (n % 1000 == 999) $display("tb_layer_out: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  task automatic test_reset(int count);
    for (int n = 0; n < count; n++) begin
      window_t w;
      int beats;
      w = random_screen_window(n % WINDOW_KINDS);
      beats = 0;
      if (w.vis) beats = window_height(w) * ((w.vis_x1 - 1) / 2 - w.vis_x0 / 2 + 1);
      random_rates();
      run_frame(w, 1'b1, (n % 3 == 0) ? HIT_AT_BEAT : HIT_NONE, between(0, beats), between(0, beats
                ));
      reset_dut(between(1, 3));

      // Start at once or after a pause, with nothing shown before the start
      if (chance(50)) start_now = 1'b1;
      else repeat (between(1, 6)) @(negedge clk);
      if (n % 1000 == 999) $display("tb_layer_out: %0d frames, %0d errors", n + 1, u_sink.errors);
    end
  endtask

  // Cases each test must meet
  function automatic void required_cases(string test, ref string names[$]);
    names.delete();
    case (test)
      "windows":
      names = '{
          "even_x",
          "odd_x",
          "width_1",
          "width_2",
          "width_3",
          "odd_width",
          "clip_left",
          "clip_right",
          "clip_top",
          "clip_bottom",
          "off_screen",
          "unowned"
      };
      "full_rate":
      names = '{
          "even_x",
          "odd_x",
          "width_1",
          "width_2",
          "width_3",
          "odd_width",
          "clip_left",
          "clip_right",
          "clip_top",
          "clip_bottom"
      };
      "hit": names = '{"even_x", "odd_x", "hit_mid_row", "hit_last_beat", "unowned"};
      "restart": names = '{"start_mid_frame", "hit_with_start", "hit_mid_row"};
      "reset": names = '{"reset_mid_frame"};
      default: names = '{};
    endcase
  endfunction

  initial begin
    string test;
    string required[$];
    int missed;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "windows";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_random(longint'(seed));
    $display("tb_layer_out: test %s seed %0d", test, seed);
    reset_dut(3);
    case (test)
      "windows": test_windows(6000);
      "full_rate": test_full_rate(2000);
      "hit": test_hit(5000);
      "restart": test_restart(3000);
      "reset": test_reset(1500);
      default: u_sink.fail($sformatf("unknown test %s", test));
    endcase
    repeat (10) @(negedge clk);
    required_cases(test, required);
    missed = missed_coverage(required);
    $display("tb_layer_out: %0d frames, %0d hits, %0d beats out (%0d fill), %0d beats in", frames,
             hits, u_sink.beats_seen, u_sink.fill_beats, source_beats);
    if (u_sink.errors == 0 && missed == 0 && frames > 0 && u_sink.beats_seen > 0) begin
      $display("PASS tb_layer_out %s seed %0d", test, seed);
      $finish;
    end else begin
      $display("FAIL tb_layer_out %s seed %0d: %0d errors, %0d cases missed", test, seed,
               u_sink.errors, missed);
      $fatal(1);
    end
  end

endmodule
