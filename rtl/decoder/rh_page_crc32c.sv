// CRC32C of page lines at one line per cycle, checked against the trailer.
module rh_page_crc32c
  import rh_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         flush,
    input  logic         line_valid,
    input  logic         line_first,          // header line, restarts the CRC
    input  logic         line_check,          // trailer line, compare bytes 0..3
    input  logic  [31:0] line_term,           // data term of the whole line
    input  logic  [31:0] line_trailer,
    input  addr_t        line_page_address,
    output logic         check_valid,
    output logic         check_fail,
    output addr_t        check_page_address,
    output logic         busy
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
  // The term of a line starting from a zero state is computed once for all
  // columns as the line arrives, and comes here with it.
  logic              term_valid_q;
  logic              term_first_q;
  logic              term_check_q;
  logic  [CRC_W-1:0] term_q;
  addr_t             term_address_q;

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
      term_q         <= line_check ? line_trailer : line_term;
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
