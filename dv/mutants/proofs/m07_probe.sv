// Post-processing invariants for the m07 proof

module m07_probe
  import mdp_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_frame_start,
    input logic              i_valid,
    input logic              i_ready,
    input logic              i_sol,
    input logic              i_pair_odd,
    input logic       [ 7:0] i_pipe_valid,
    input logic       [ 7:0] i_pipe_pair_odd,
    input port_beat_t        i_out_beat,
    input port_beat_t [11:0] i_out_mem,
    input logic       [ 3:0] i_rd_addr,
    input logic       [ 3:0] i_wr_addr,
    input logic              i_o_valid,
    input port_beat_t        i_o_beat
);

  localparam int unsigned LAST_STAGE = 7;
  localparam int unsigned LAST_ENTRY = 11;
  localparam int unsigned CHECK_W = 1024;

  logic       first_r = 1'b0;
  logic       start_r = 1'b1;
  logic [7:0] pipe_pair_odd;

  // Track the first beat after a reset or frame start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      first_r <= 1'b1;
    end else if (i_valid && i_ready) begin
      first_r <= 1'b0;
    end
  end

  // Mark the first cycle
  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  // State the stream protocol
  (* keep *) logic ok_protocol;

  assign ok_protocol = !(first_r && i_valid && i_ready) || i_sol;

  // Start with the queue pointers on entries that exist
  // The mapped queue reads a missing entry as x, an x that does not come
  // from the position flag.
  (* keep *)logic ok_pointers;
  (* keep *)logic ok_start;

  assign ok_pointers = (i_rd_addr <= 4'(LAST_ENTRY)) && (i_wr_addr <= 4'(LAST_ENTRY));
  assign ok_start = !start_r || ok_pointers;

  // Keep the position flags of valid beats
  always_comb begin
    for (int k = 0; k < 8; k++) begin
      pipe_pair_odd[k] = i_pipe_valid[k] ? i_pipe_pair_odd[k] : 1'b0;
    end
  end

  // Flag unknown bits in each group
  function automatic logic known(input logic [CHECK_W-1:0] value);
    return (^value) !== 1'bx;
  endfunction

  (* keep *)logic ok_position;
  (* keep *)logic ok_pipe;
  (* keep *)logic ok_beat;
  (* keep *)logic ok_queue;
  (* keep *)logic ok_ports;

  assign ok_position = known(CHECK_W'(first_r ? 1'b0 : i_pair_odd));
  assign ok_pipe = known(CHECK_W'(pipe_pair_odd));
  assign ok_beat = known(CHECK_W'(i_pipe_valid[LAST_STAGE] ? i_out_beat : '0));
  assign ok_queue = known(CHECK_W'(i_out_mem));
  assign ok_ports = known(CHECK_W'({i_o_valid, i_o_beat}));

endmodule

// Attach the probe to post-processing
bind mdp_post m07_probe u_m07_probe (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_frame_start(i_frame_start),
    .i_valid(i_valid),
    .i_ready(o_ready),
    .i_sol(i_beat.sol),
    .i_pair_odd(pair_odd_r),
    .i_pipe_valid(pipe_valid_r),
    .i_pipe_pair_odd(pipe_pair_odd_r),
    .i_out_beat(out_beat_r),
    .i_out_mem({
      u_out.mem_r[11],
      u_out.mem_r[10],
      u_out.mem_r[9],
      u_out.mem_r[8],
      u_out.mem_r[7],
      u_out.mem_r[6],
      u_out.mem_r[5],
      u_out.mem_r[4],
      u_out.mem_r[3],
      u_out.mem_r[2],
      u_out.mem_r[1],
      u_out.mem_r[0]
    }),
    .i_rd_addr(u_out.rd_addr_r),
    .i_wr_addr(u_out.wr_addr_r),
    .i_o_valid(o_valid),
    .i_o_beat(o_beat)
);
