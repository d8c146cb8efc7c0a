// Code table and macro choice shared by the RAM wrappers.
package rh_ram_pkg;

  // ==========================================================================
  // SECDED (72,64)
  // ==========================================================================
  localparam int unsigned ECC_DATA_W = 64;
  localparam int unsigned ECC_CHECK_W = 8;
  localparam int unsigned ECC_CODE_W = ECC_DATA_W + ECC_CHECK_W;

  // Hsiao columns: the 56 weight-3 patterns and eight weight-5 rotations, so
  // every check bit covers exactly 26 data bits.
  localparam logic [ECC_CHECK_W-1:0] SECDED_COLUMN[ECC_DATA_W] = '{
      8'h07,
      8'h0B,
      8'h13,
      8'h23,
      8'h43,
      8'h83,
      8'h0D,
      8'h15,
      8'h25,
      8'h45,
      8'h85,
      8'h19,
      8'h29,
      8'h49,
      8'h89,
      8'h31,
      8'h51,
      8'h91,
      8'h61,
      8'hA1,
      8'hC1,
      8'h0E,
      8'h16,
      8'h26,
      8'h46,
      8'h86,
      8'h1A,
      8'h2A,
      8'h4A,
      8'h8A,
      8'h32,
      8'h52,
      8'h92,
      8'h62,
      8'hA2,
      8'hC2,
      8'h1C,
      8'h2C,
      8'h4C,
      8'h8C,
      8'h34,
      8'h54,
      8'h94,
      8'h64,
      8'hA4,
      8'hC4,
      8'h38,
      8'h58,
      8'h98,
      8'h68,
      8'hA8,
      8'hC8,
      8'h70,
      8'hB0,
      8'hD0,
      8'hE0,
      8'h1F,
      8'h3E,
      8'h7C,
      8'hF8,
      8'hF1,
      8'hE3,
      8'hC7,
      8'h8F
  };

  // Row masks: which data bits each check bit covers
  function automatic logic [ECC_CHECK_W-1:0][ECC_DATA_W-1:0] secded_rows();
    logic [ECC_CHECK_W-1:0][ECC_DATA_W-1:0] rows;
    for (int unsigned row = 0; row < ECC_CHECK_W; row++) begin
      for (int unsigned column = 0; column < ECC_DATA_W; column++) begin
        rows[row][column] = SECDED_COLUMN[column][row];
      end
    end
    return rows;
  endfunction

  localparam logic [ECC_CHECK_W-1:0][ECC_DATA_W-1:0] SECDED_ROW = secded_rows();

  // Injected errors flip these bits of the first codeword of a write
  localparam int unsigned INJECT_FIRST_BIT = 0;
  localparam int unsigned INJECT_SECOND_BIT = 1;

  // ==========================================================================
  // STORAGE CHOICE
  // ==========================================================================
  // Arrays up to this many data bits are built from flops
  localparam int unsigned FLOP_RAM_MAX_BITS = 4096;

  // Read mux bits driven by one copy of a macro row select
  localparam int unsigned SELECT_GROUP_W = 64;

  function automatic int unsigned ecc_words(int unsigned data_w);
    return (data_w + ECC_DATA_W - 1) / ECC_DATA_W;
  endfunction

  function automatic int unsigned stored_width(int unsigned data_w);
    return ecc_words(data_w) * ECC_CODE_W;
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned unit);
    return (value + unit - 1) / unit;
  endfunction

  // ==========================================================================
  // SINGLE-PORT MACROS
  // ==========================================================================
  // Cost is the macro area with its 2 um placement halo on each side, in
  // units of 0.01 um2, so many small macros lose to a few large ones.
  localparam int unsigned NUM_SRAM_MACROS = 9;
  localparam int unsigned SRAM_256X256 = 0;
  localparam int unsigned SRAM_64X256 = 1;
  localparam int unsigned SRAM_2048X39 = 2;
  localparam int unsigned SRAM_256X32 = 3;
  localparam int unsigned SRAM_256X34 = 4;
  localparam int unsigned SRAM_128X64 = 5;
  localparam int unsigned SRAM_64X28 = 6;
  localparam int unsigned SRAM_64X25 = 7;
  localparam int unsigned SRAM_64X21 = 8;

  localparam int unsigned SRAM_DEPTH[NUM_SRAM_MACROS] = '{256, 64, 2048, 256, 256, 128, 64, 64, 64};
  localparam int unsigned SRAM_WIDTH[NUM_SRAM_MACROS] = '{256, 256, 39, 32, 34, 64, 28, 25, 21};
  localparam longint unsigned SRAM_COST[NUM_SRAM_MACROS] = '{
      327800,
      189230,
      415070,
      56856,
      59478,
      53043,
      18630,
      17110,
      14455
  };

  function automatic int unsigned sram_select(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    longint unsigned best_cost = '1;
    for (int unsigned macro = 0; macro < NUM_SRAM_MACROS; macro++) begin
      longint unsigned cost = longint'(ceil_div(
          depth, SRAM_DEPTH[macro]
      )) * longint'(ceil_div(
          width, SRAM_WIDTH[macro]
      )) * SRAM_COST[macro];
      if (cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // ==========================================================================
  // ONE-READ ONE-WRITE MACROS
  // ==========================================================================
  localparam int unsigned NUM_REGFILE_MACROS = 3;
  localparam int unsigned REGFILE_128X64 = 0;
  localparam int unsigned REGFILE_64X64 = 1;
  localparam int unsigned REGFILE_32X46 = 2;

  localparam int unsigned REGFILE_DEPTH[NUM_REGFILE_MACROS] = '{128, 64, 32};
  localparam int unsigned REGFILE_WIDTH[NUM_REGFILE_MACROS] = '{64, 64, 46};
  localparam longint unsigned REGFILE_COST[NUM_REGFILE_MACROS] = '{46474, 39552, 20966};

  function automatic int unsigned regfile_select(int unsigned depth, int unsigned width);
    int unsigned best = 0;
    longint unsigned best_cost = '1;
    for (int unsigned macro = 0; macro < NUM_REGFILE_MACROS; macro++) begin
      longint unsigned cost = longint'(ceil_div(
          depth, REGFILE_DEPTH[macro]
      )) * longint'(ceil_div(
          width, REGFILE_WIDTH[macro]
      )) * REGFILE_COST[macro];
      if (cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
