// Monitor CRC of two pixels per clock

module mdp_mon_crc
  import mdp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic      [  PPC-1:0] i_take,
    input  port_pix_t [  PPC-1:0] i_data,
    input  logic                  i_last,
    output logic                  o_done,
    output logic      [CRC_W-1:0] o_crc
);

  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = 32'hFFFF_FFFF;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned PAIR_W = PPC * WORD_W;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef logic [CRC_W-1:0][PAIR_W-1:0] data_matrix_t;

  // Run the reflected bit-serial update over the first bits of data
  function automatic logic [CRC_W-1:0] crc_serial(
      input logic [CRC_W-1:0] state, input logic [PAIR_W-1:0] data, input int unsigned bits);
    logic [CRC_W-1:0] crc;
    logic             feedback;
    crc = state;
    for (int unsigned i = 0; i < bits; i++) begin
      feedback = crc[0] ^ data[i];
      crc = crc >> 1;
      if (feedback) begin
        crc = crc ^ POLY;
      end
    end
    return crc;
  endfunction

  // Row o holds the state bits that feed bit o after the given bits
  function automatic state_matrix_t state_matrix(input int unsigned bits);
    state_matrix_t    matrix;
    logic [CRC_W-1:0] column;
    matrix = '0;
    for (int unsigned j = 0; j < CRC_W; j++) begin
      column = crc_serial(CRC_W'(1) << j, '0, bits);
      for (int unsigned o = 0; o < CRC_W; o++) begin
        matrix[o][j] = column[o];
      end
    end
    return matrix;
  endfunction

  // Row o holds the data bits that feed bit o, from a zero state
  function automatic data_matrix_t data_matrix(input int unsigned bits);
    data_matrix_t             matrix;
    logic         [CRC_W-1:0] column;
    matrix = '0;
    for (int unsigned i = 0; i < bits; i++) begin
      column = crc_serial('0, PAIR_W'(1) << i, bits);
      for (int unsigned o = 0; o < CRC_W; o++) begin
        matrix[o][i] = column[o];
      end
    end
    return matrix;
  endfunction

  localparam state_matrix_t STATE_ONE = state_matrix(WORD_W);
  localparam state_matrix_t STATE_TWO = state_matrix(PAIR_W);
  localparam data_matrix_t DATA_ONE = data_matrix(WORD_W);
  localparam data_matrix_t DATA_TWO = data_matrix(PAIR_W);

  typedef enum logic [1:0] {
    TAKE_NONE,
    TAKE_ONE,
    TAKE_TWO
  } take_e;

  logic  [PAIR_W-1:0] pair_bytes;
  logic  [WORD_W-1:0] one_bytes;
  logic  [ CRC_W-1:0] data_one;
  logic  [ CRC_W-1:0] data_two;
  take_e              take_r;
  logic               start_r;
  logic               last_r;
  logic  [ CRC_W-1:0] data_r;
  logic  [ CRC_W-1:0] base;
  logic  [ CRC_W-1:0] crc_nxt;
  logic  [ CRC_W-1:0] crc_r;
  logic               end_r;
  logic               done_r;
  logic  [ CRC_W-1:0] result_r;

  // Lay out the pixels little-endian, left pixel first
  assign pair_bytes = {WORD_W'(i_data[1]), WORD_W'(i_data[0])};
  assign one_bytes  = i_take[0] ? WORD_W'(i_data[0]) : WORD_W'(i_data[1]);

  // Fold the data into the state's width
  always_comb begin
    for (int o = 0; o < CRC_W; o++) begin
      data_one[o] = ^(DATA_ONE[o][WORD_W-1:0] & one_bytes);
      data_two[o] = ^(DATA_TWO[o] & pair_bytes);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r  <= TAKE_NONE;
      start_r <= 1'b0;
      last_r  <= 1'b0;
    end else begin
      take_r  <= (&i_take) ? TAKE_TWO : ((|i_take) ? TAKE_ONE : TAKE_NONE);
      start_r <= i_start;
      last_r  <= i_last;
    end
    data_r <= (&i_take) ? data_two : data_one;
  end

  // Advance the state by zero, four or eight bytes
  assign base = start_r ? INIT : crc_r;

  always_comb begin
    crc_nxt = base;
    for (int o = 0; o < CRC_W; o++) begin
      if (take_r == TAKE_TWO) begin
        crc_nxt[o] = ^(STATE_TWO[o] & base) ^ data_r[o];
      end else if (take_r == TAKE_ONE) begin
        crc_nxt[o] = ^(STATE_ONE[o] & base) ^ data_r[o];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= INIT;
      end_r <= 1'b0;
    end else begin
      crc_r <= crc_nxt;
      end_r <= last_r;
    end
  end

  // Complement the state after the frame's last pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= end_r;
    end
    if (end_r) begin
      result_r <= ~crc_r;
    end
  end

  assign o_done = done_r;
  assign o_crc  = result_r;

  crc_take_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r inside {TAKE_NONE, TAKE_ONE, TAKE_TWO});

  crc_ends_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_r |-> !last_r);

endmodule
