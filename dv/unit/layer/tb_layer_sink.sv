// Layer output checker

module tb_layer_sink
  import mdp_pkg::*;
  import tb_layer_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  start,
    input  logic  hit,
    input  logic  valid,
    output logic  ready,
    input  beat_t beat
);

  localparam int MAX_REPORTS = 10;

  int unsigned ready_percent = 100;
  bit strict_rate = 1'b0;
  int errors = 0;
  longint cycle = 0;
  longint beats_seen = 0;
  longint fill_beats = 0;

  beat_t expected[$];
  beat_t next_expected[$];
  pix_t fill_pix;
  pix_t next_fill_pix;
  int index = 0;
  bit hit_seen = 1'b0;
  longint hit_cycle = 0;
  longint first_cycle = 0;
  bit was_reset = 1'b0;
  bit prev_valid = 1'b0;
  bit prev_taken = 1'b0;
  bit prev_start = 1'b0;
  bit fill_started = 1'b0;

  // Report one error
  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d beat %0d: %s", cycle, index, text);
  endfunction

  // Set the beats of the frame that the next start begins
  function automatic void prepare_frame(beat_t beats[$], pix_t fill);
    next_expected = beats;
    next_fill_pix = fill;
  endfunction

  function automatic bit frame_done();
    return index >= expected.size();
  endfunction

  function automatic int frame_beats();
    return expected.size();
  endfunction

  // Compare one output beat
  function automatic void check_beat(beat_t got, beat_t want, bit must_fill);
    if (got.pv != want.pv || got.sol != want.sol || got.eol != want.eol || got.eof != want.eof) begin
      fail($sformatf("flags: got %s want %s", beat_text(got), beat_text(want)));
      return;
    end
    if (must_fill) begin
      if (!fill_started) begin
        fill_started = 1'b1;
        if (!got.sol) note_case("hit_mid_row");
        if (got.eof && index > 0) note_case("hit_last_beat");
      end
      fill_beats++;
      if (got.premult) fail("fill beat marked premultiplied");
      for (int i = 0; i < PPC; i++) begin
        if (got.pv[i] && got.pix[i] != fill_pix) begin
          fail($sformatf("pixel %0d after hit: got %012h want fill %012h", i, got.pix[i], fill_pix
               ));
        end
      end
    end else begin
      if (got.premult != want.premult) fail("premultiplied flag");
      for (int i = 0; i < PPC; i++) begin
        if (got.pv[i] && got.pix[i] != want.pix[i]) begin
          fail($sformatf("pixel %0d: got %s want %s", i, beat_text(got), beat_text(want)));
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (was_reset && valid) fail("valid during reset");
      if (!was_reset && !frame_done()) note_case("reset_mid_frame");
      was_reset = 1'b1;
      expected.delete();
      index = 0;
      hit_seen = 1'b0;
      fill_started = 1'b0;
      prev_valid = 1'b0;
      prev_taken = 1'b0;
      prev_start = 1'b0;
    end else begin
      was_reset = 1'b0;

      // Note when a beat is first shown
      if (valid && (!prev_valid || prev_taken || prev_start)) first_cycle = cycle;

      // Check the rate
      if (hit_seen && cycle > hit_cycle && !frame_done() && !valid) begin
        fail("fill not at full rate");
      end
      if (strict_rate && index > 0 && !frame_done() && !valid) fail("gap in the output");

      // Check a transfer
      if (valid && ready) begin
        beats_seen++;
        if (frame_done()) begin
          fail($sformatf("beat outside the window: %s", beat_text(beat)));
        end else begin
          check_beat(beat, expected[index], hit_seen && first_cycle > hit_cycle);
          index++;
        end
      end

      prev_valid = valid;
      prev_taken = valid && ready;
      prev_start = start;

      // Take the events of this cycle
      if (start) begin
        if (!frame_done()) note_case("start_mid_frame");
        if (hit) note_case("hit_with_start");
        fill_started = 1'b0;
        expected = next_expected;
        fill_pix = next_fill_pix;
        index = 0;
        hit_seen = 1'b0;
      end else if (hit && !hit_seen) begin
        hit_seen  = 1'b1;
        hit_cycle = cycle;
      end
    end
    ready <= chance(ready_percent);
  end

endmodule
