// Scaler types

// The file list is linted from tops that do not instance the scaler, and
// there none of these constants is in use.
// verilator lint_off UNUSEDPARAM
package mdp_scale_pkg;

  import mdp_pkg::*;

  // Line words of eight pixels
  localparam int unsigned LINE_WORDS = MAX_LINE_PIXELS / VIDEO_PPC;
  localparam int unsigned WORD_AW = $clog2(LINE_WORDS);
  localparam int unsigned COMPS = 4;

  // Positions carry PHASE_W bits plus index times step
  localparam int unsigned POS_W = PHASE_W + 5;
  localparam int unsigned INDEX_W = POS_W - STEP_FRAC_W;
  localparam int unsigned PHASE_LSB = STEP_FRAC_W - SCALE_PHASE_W;

  // Vertical results keep two fraction bits
  localparam int unsigned VALUE_W = COMP_W + 2;
  localparam int unsigned VSHIFT = 6;
  localparam int unsigned HSHIFT = 10;

  typedef logic [VIDEO_PPC-1:0][COMPS-1:0][COMP_W-1:0] line_word_t;
  typedef logic [VIDEO_PPC-1:0][COMPS-1:0][VALUE_W-1:0] value_word_t;
  typedef logic signed [SCALE_VTAPS-1:0][SCALE_COEF_W-1:0] vcoef_t;
  typedef logic signed [SCALE_HTAPS-1:0][SCALE_COEF_W-1:0] hcoef_t;

  // Integer part of a position
  function automatic logic signed [INDEX_W-1:0] pos_index(input logic signed [POS_W-1:0] pos);
    return INDEX_W'(pos >>> STEP_FRAC_W);
  endfunction

  // Index clamped to 0..last
  function automatic logic [COORD_W-1:0] clamp_index(input logic signed [INDEX_W-1:0] index,
                                                     input logic [COORD_W-1:0] last);
    if (index < 0) begin
      return '0;
    end else if (index > $signed(INDEX_W'(last))) begin
      return last;
    end else begin
      return COORD_W'(index);
    end
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
