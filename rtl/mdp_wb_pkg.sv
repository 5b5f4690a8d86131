// Write-back types

// The file list is linted from tops that do not instance write-back, and
// there none of these constants is in use.
// verilator lint_off UNUSEDPARAM
package mdp_wb_pkg;
  import mdp_pkg::*;

  // Write traffic
  localparam int unsigned WB_MAX_WRITES = 64;
  localparam int unsigned WB_OUTSTANDING_W = $clog2(WB_MAX_WRITES + 1);
  localparam int unsigned WB_FIFO_WORDS = 256;
  localparam int unsigned WB_FIFO_AW = $clog2(WB_FIFO_WORDS);
  localparam int unsigned WB_FIFO_LEVEL_W = $clog2(WB_FIFO_WORDS + 1);
  localparam int unsigned WB_WORD_ADDR_W = AXI_ADDR_W - $clog2(AXI_BEAT_BYTES);
  localparam int unsigned WB_BEAT_INDEX_W = $clog2(AXI_MAX_BEATS);

  // Surface rows
  localparam int unsigned WB_ROW_BYTES_W = COORD_W + 2;
  localparam int unsigned WB_ROW_WORDS_W = WB_ROW_BYTES_W - $clog2(AXI_BEAT_BYTES) + 1;
  localparam int unsigned WB_MAX_WIDTH = MAX_LINE_PIXELS;

  // Chroma sums of a pixel pair
  localparam int unsigned WB_SUM_W = COMP_W + 1;

  // Downsampling of the selected format
  typedef enum logic [1:0] {
    WB_CHROMA_444 = 2'd0,
    WB_CHROMA_422 = 2'd1,
    WB_CHROMA_420 = 2'd2
  } wb_chroma_e;

  // Pixel pair after downsampling, with the chroma sample of a chroma row
  typedef struct packed {
    pix_t [PPC-1:0]    pix;
    logic [PPC-1:0]    pv;
    logic              chroma;
    logic [COMP_W-1:0] cb;
    logic [COMP_W-1:0] cr;
    logic              sol;
    logic              eol;
    logic              eof;
  } wb_pair_t;

  // Word of the write FIFO
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wb_word_t;

  localparam int unsigned WB_WORD_W = $bits(wb_word_t);

  // Burst of the write FIFO
  typedef struct packed {
    logic [WB_WORD_ADDR_W-1:0]  addr;
    logic [WB_BEAT_INDEX_W-1:0] len;
  } wb_burst_t;

  localparam int unsigned WB_BURST_W = $bits(wb_burst_t);

  // Chroma layout of a write-back format
  function automatic wb_chroma_e wb_chroma(input fmt_e fmt);
    case (fmt)
      FMT_UYVY, FMT_YUY2: return WB_CHROMA_422;
      FMT_NV12, FMT_NV21, FMT_P010: return WB_CHROMA_420;
      default: return WB_CHROMA_444;
    endcase
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
