// RGB pixel decoder

module mdp_unpack_rgb
  import mdp_pkg::*;
#(
    parameter  int unsigned PIXELS  = 2,
    localparam int unsigned BYTES_W = 8 * 4 * PIXELS
) (
    input  fmt_e               i_fmt,
    input  logic [        2:0] i_pixel_bytes,
    input  logic [BYTES_W-1:0] i_bytes,
    output pix_t [ PIXELS-1:0] o_pix
);

  localparam logic [COMP_W-1:0] OPAQUE = COMP_W'(COMP_MAX);

  // Expand narrow components by replicating their top bits
  function automatic logic [COMP_W-1:0] expand1(input logic value);
    return {COMP_W{value}};
  endfunction

  function automatic logic [COMP_W-1:0] expand2(input logic [1:0] value);
    return {6{value}};
  endfunction

  function automatic logic [COMP_W-1:0] expand4(input logic [3:0] value);
    return {3{value}};
  endfunction

  function automatic logic [COMP_W-1:0] expand5(input logic [4:0] value);
    return {value, value, value[4:3]};
  endfunction

  function automatic logic [COMP_W-1:0] expand6(input logic [5:0] value);
    return {2{value}};
  endfunction

  // Decode one RGB pixel from its little-endian bytes
  function automatic pix_t decode_rgb(input fmt_e fmt, input logic [31:0] value);
    pix_t pix;
    pix = '{a: OPAQUE, c0: '0, c1: '0, c2: '0};
    case (fmt)
      FMT_ARGB8888: begin
        pix = '{
            expand8(value[31:24]),
            expand8(value[23:16]),
            expand8(value[15:8]),
            expand8(value[7:0])
        };
      end
      FMT_ABGR8888: begin
        pix = '{
            expand8(value[31:24]),
            expand8(value[7:0]),
            expand8(value[15:8]),
            expand8(value[23:16])
        };
      end
      FMT_RGBA8888: begin
        pix = '{
            expand8(value[7:0]),
            expand8(value[31:24]),
            expand8(value[23:16]),
            expand8(value[15:8])
        };
      end
      FMT_BGRA8888: begin
        pix = '{
            expand8(value[7:0]),
            expand8(value[15:8]),
            expand8(value[23:16]),
            expand8(value[31:24])
        };
      end
      FMT_RGB888: begin
        pix = '{OPAQUE, expand8(value[23:16]), expand8(value[15:8]), expand8(value[7:0])};
      end
      FMT_RGB565: begin
        pix = '{OPAQUE, expand5(value[15:11]), expand6(value[10:5]), expand5(value[4:0])};
      end
      FMT_ARGB1555: begin
        pix = '{
            expand1(value[15]),
            expand5(value[14:10]),
            expand5(value[9:5]),
            expand5(value[4:0])
        };
      end
      FMT_ARGB4444: begin
        pix = '{
            expand4(value[15:12]),
            expand4(value[11:8]),
            expand4(value[7:4]),
            expand4(value[3:0])
        };
      end
      FMT_ARGB2101010: begin
        pix = '{
            expand2(value[31:30]),
            expand10(value[29:20]),
            expand10(value[19:10]),
            expand10(value[9:0])
        };
      end
      default: begin
      end
    endcase
    return pix;
  endfunction

  // Pick each pixel's bytes and decode them
  always_comb begin
    for (int i = 0; i < PIXELS; i++) begin
      logic [31:0] value;
      case (i_pixel_bytes)
        3'd4: value = i_bytes[32*i+:32];
        3'd3: value = {8'h00, i_bytes[24*i+:24]};
        3'd2: value = {16'h0000, i_bytes[16*i+:16]};
        default: value = {24'h000000, i_bytes[8*i+:8]};
      endcase
      o_pix[i] = decode_rgb(i_fmt, value);
    end
  end

endmodule
