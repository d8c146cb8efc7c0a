// CRC32C of page lines at one line per cycle, checked against the trailer.
module rh_page_crc32c
  import rh_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  flush,
    input  logic  line_valid,
    input  logic  line_first,          // header line, restarts the CRC
    input  logic  line_check,          // trailer line, compare bytes 0..3
    input  line_t line_data,
    input  addr_t line_page_address,
    output logic  check_valid,
    output logic  check_fail,
    output addr_t check_page_address,
    output logic  busy
);

  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // ==========================================================================
  // MATRICES
  // ==========================================================================
  function automatic logic [CRC_W-1:0] zero_step(input logic [CRC_W-1:0] state);
    zero_step = (state >> 1) ^ (state[0] ? POLY_REFLECTED : '0);
  endfunction

  // Row i masks the line bits that feed CRC bit i, starting from a zero state.
  function automatic logic [CRC_W-1:0][AXI_DATA_W-1:0] data_masks();
    logic [CRC_W-1:0] column;
    column = POLY_REFLECTED;
    for (int bit_index = AXI_DATA_W - 1; bit_index >= 0; bit_index--) begin
      for (int row = 0; row < CRC_W; row++) begin
        data_masks[row][bit_index] = column[row];
      end
      column = zero_step(column);
    end
  endfunction

  // Row i masks the state bits that feed CRC bit i across one zero line.
  function automatic logic [CRC_W-1:0][CRC_W-1:0] state_masks();
    logic [CRC_W-1:0] column;
    for (int state_bit = 0; state_bit < CRC_W; state_bit++) begin
      column = '0;
      column[state_bit] = 1'b1;
      for (int step = 0; step < AXI_DATA_W; step++) begin
        column = zero_step(column);
      end
      for (int row = 0; row < CRC_W; row++) begin
        state_masks[row][state_bit] = column[row];
      end
    end
  endfunction

  localparam logic [CRC_W-1:0][AXI_DATA_W-1:0] DATA_MASK = data_masks();
  localparam logic [CRC_W-1:0][CRC_W-1:0] STATE_MASK = state_masks();

  function automatic logic [CRC_W-1:0] advance_state(input logic [CRC_W-1:0] state);
    for (int row = 0; row < CRC_W; row++) begin
      advance_state[row] = ^(state & STATE_MASK[row]);
    end
  endfunction

  localparam logic [CRC_W-1:0] INIT_ADVANCED = advance_state(CRC_INIT);

  // ==========================================================================
  // STAGE 1: DATA TERM
  // ==========================================================================
  logic  [CRC_W-1:0] data_term;
  logic              term_valid_q;
  logic              term_first_q;
  logic              term_check_q;
  logic  [CRC_W-1:0] term_q;
  addr_t             term_address_q;

  always_comb begin
    for (int row = 0; row < CRC_W; row++) begin
      data_term[row] = ^(line_data & DATA_MASK[row]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid_q <= 1'b0;
    end else if (flush) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= line_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid) begin
      term_first_q   <= line_first;
      term_check_q   <= line_check;
      term_q         <= line_check ? line_data[CRC_W-1:0] : data_term;
      term_address_q <= line_page_address;
    end
  end

  // ==========================================================================
  // STAGE 2: STATE UPDATE AND CHECK
  // ==========================================================================
  logic [CRC_W-1:0] state_q;

  always_ff @(posedge clk) begin
    if (term_valid_q && !term_check_q) begin
      state_q <= (term_first_q ? INIT_ADVANCED : advance_state(state_q)) ^ term_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_fail  <= 1'b0;
    end else if (flush) begin
      check_valid <= 1'b0;
      check_fail  <= 1'b0;
    end else begin
      check_valid <= term_valid_q && term_check_q;
      check_fail  <= term_valid_q && term_check_q && ((~state_q) != term_q);
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid_q && term_check_q) begin
      check_page_address <= term_address_q;
    end
  end

  assign busy = term_valid_q || check_valid;

endmodule
