// One read-one write RAM with SECDED per 64-bit word, built from register-file macros or flops.
module rh_ram_1r1w
  import rh_ram_pkg::*;
#(
    parameter  int unsigned  DATA_W = 64,
    parameter  int unsigned  DEPTH  = 64,
    // verilator lint_off UNUSEDPARAM
    // The memory id names the instance in scrub events and scripts
    parameter  rh_pkg::mem_e MEMORY = rh_pkg::MEM_NONE,
    // verilator lint_on UNUSEDPARAM
    parameter  bit           SCRUB  = 1'b1,
    localparam int unsigned  ADDR_W = $clog2(DEPTH)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             write_enable,
    input  logic                [ADDR_W-1:0] write_address,
    input  logic                [DATA_W-1:0] write_data,
    input  rh_pkg::ras_inject_t              inject,
    output logic                             inject_taken,
    input  rh_pkg::ras_scrub_t               scrub,
    output rh_pkg::ras_event_t               scrub_event,
    input  logic                             read_enable,
    input  logic                [ADDR_W-1:0] read_address,
    output logic                             read_valid,
    output logic                [DATA_W-1:0] read_data,
    output logic                             read_correctable,
    output logic                             read_uncorrectable
);

  localparam int unsigned WORDS = ecc_words(DATA_W);
  localparam int unsigned STORED_W = stored_width(DATA_W);
  localparam bit USE_FLOPS = (DATA_W * DEPTH) <= FLOP_RAM_MAX_BITS;

  if ((DATA_W % ECC_DATA_W) != 0) begin : g_bad_width
    $error("rh_ram_1r1w: DATA_W must be a multiple of 64");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("rh_ram_1r1w: DEPTH must be at least 2");
  end

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  logic              scrub_read;
  logic [ADDR_W-1:0] scrub_address;
  logic              scrub_read_s1;
  logic              writeback;
  logic [ADDR_W-1:0] writeback_address;
  logic [DATA_W-1:0] writeback_data;
  logic [DATA_W-1:0] decoded_s1;
  logic              corrected_s1;
  logic              uncorrectable_s1;

  if (SCRUB) begin : g_scrub
    logic unused_busy;

    rh_ram_scrub #(
        .DATA_W(DATA_W),
        .DEPTH (DEPTH),
        .MEMORY(MEMORY)
    ) u_scrub (
        .clk               (clk),
        .rst_n             (rst_n),
        .scrub             (scrub),
        .read_idle         (!read_enable),
        .write_idle        (!write_enable),
        .user_write        (write_enable),
        .user_write_address(write_address),
        .decoded_s1        (decoded_s1),
        .corrected_s1      (corrected_s1),
        .uncorrectable_s1  (uncorrectable_s1),
        .scrub_read        (scrub_read),
        .scrub_address     (scrub_address),
        .scrub_read_s1     (scrub_read_s1),
        .writeback         (writeback),
        .writeback_address (writeback_address),
        .writeback_data    (writeback_data),
        .busy              (unused_busy),
        .scrub_event       (scrub_event)
    );

  end else begin : g_no_scrub
    logic unused_scrub;

    assign scrub_read        = 1'b0;
    assign scrub_address     = '0;
    assign scrub_read_s1     = 1'b0;
    assign writeback         = 1'b0;
    assign writeback_address = '0;
    assign writeback_data    = '0;
    assign scrub_event       = '0;
    assign unused_scrub      = ^{scrub, decoded_s1, corrected_s1, uncorrectable_s1};
  end

  // The scrubber takes each port only in cycles the user leaves it idle
  logic              ram_write_enable;
  logic [ADDR_W-1:0] ram_write_address;
  logic              ram_read_enable;
  logic [ADDR_W-1:0] ram_read_address;

  assign ram_write_enable  = write_enable || writeback;
  assign ram_write_address = write_enable ? write_address : writeback_address;
  assign ram_read_enable   = read_enable || scrub_read;
  assign ram_read_address  = read_enable ? read_address : scrub_address;

  // ==========================================================================
  // ENCODE AND INJECT
  // ==========================================================================
  logic [  DATA_W-1:0] encode_data;
  logic [STORED_W-1:0] encoded;
  logic [STORED_W-1:0] inject_mask;
  logic [STORED_W-1:0] stored_write;

  assign encode_data = write_enable ? write_data : writeback_data;

  for (genvar word = 0; word < WORDS; word++) begin : g_encode
    rh_secded_enc u_enc (
        .data    (encode_data[word*ECC_DATA_W+:ECC_DATA_W]),
        .codeword(encoded[word*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  always_comb begin
    inject_mask = '0;
    inject_mask[INJECT_FIRST_BIT] = write_enable && (inject.single_bit || inject.double_bit);
    inject_mask[INJECT_SECOND_BIT] = write_enable && inject.double_bit;
  end

  assign stored_write = encoded ^ inject_mask;
  assign inject_taken = write_enable && (inject.single_bit || inject.double_bit);

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  logic                read_pending_s1;
  logic [STORED_W-1:0] stored_read_s1;

  if (USE_FLOPS) begin : g_flops
    logic [DEPTH-1:0][STORED_W-1:0] entries_q;
    logic [STORED_W-1:0] stored_read_q;

    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
      always_ff @(posedge clk) begin
        if (ram_write_enable && (ram_write_address == ADDR_W'(entry))) begin
          entries_q[entry] <= stored_write;
        end
      end
    end

    // Reads the array before this cycle's write lands, as the macro does
    always_ff @(posedge clk) begin
      if (ram_read_enable) begin
        stored_read_q <= entries_q[ram_read_address];
      end
    end

    assign stored_read_s1 = stored_read_q;

  end else begin : g_macros
    localparam int unsigned MACRO = regfile_select(DEPTH, STORED_W);
    localparam int unsigned TILE_DEPTH = REGFILE_DEPTH[MACRO];
    localparam int unsigned TILE_W = REGFILE_WIDTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = ceil_div(DEPTH, TILE_DEPTH);
    localparam int unsigned COLUMNS = ceil_div(STORED_W, TILE_W);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * TILE_W;

    logic [ROW_W+TILE_ADDR_W-1:0] write_address_full;
    logic [ROW_W+TILE_ADDR_W-1:0] read_address_full;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_s0;
    logic [PADDED_W-1:0] padded_write;
    logic [ROWS-1:0][PADDED_W-1:0] tile_read;
    logic [PADDED_W-1:0] padded_read;

    assign write_address_full = (ROW_W + TILE_ADDR_W)'(ram_write_address);
    assign read_address_full = (ROW_W + TILE_ADDR_W)'(ram_read_address);
    assign write_row = write_address_full[ROW_W+TILE_ADDR_W-1:TILE_ADDR_W];
    assign read_row_s0 = read_address_full[ROW_W+TILE_ADDR_W-1:TILE_ADDR_W];
    assign padded_write = PADDED_W'(stored_write);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        rh_regfile_tile #(
            .MACRO(MACRO)
        ) u_tile (
            .clk          (clk),
            .write_enable (ram_write_enable && (write_row == ROW_W'(row))),
            .write_address(write_address_full[TILE_ADDR_W-1:0]),
            .write_data   (padded_write[column*TILE_W+:TILE_W]),
            .read_enable  (ram_read_enable && (read_row_s0 == ROW_W'(row))),
            .read_address (read_address_full[TILE_ADDR_W-1:0]),
            .read_data    (tile_read[row][column*TILE_W+:TILE_W])
        );
      end
    end

    // The row is held one-hot, so each select bit drives one AND-OR level of
    // the wide output mux rather than every level of a binary mux tree. A
    // single row needs no select, which would only load the read data.
    if (ROWS == 1) begin : g_one_row
      assign padded_read = tile_read[0];
    end else begin : g_rows
      // Every 64 bits of the mux have their own copy of the row, so no select
      // flop drives more than one group. The copies are kept apart in
      // synthesis, which would otherwise merge them into one flop.
      localparam int unsigned GROUPS = ceil_div(PADDED_W, SELECT_GROUP_W);

      logic [GROUPS-1:0][ROWS-1:0] read_row_onehot_q;
      logic [GROUPS*SELECT_GROUP_W-1:0] grouped_read;

      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        (* keep *)
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            read_row_onehot_q[group] <= '0;
          end else if (ram_read_enable) begin
            read_row_onehot_q[group] <= ROWS'(1) << read_row_s0;
          end
        end

        always_comb begin
          grouped_read[group*SELECT_GROUP_W+:SELECT_GROUP_W] = '0;
          for (int row = 0; row < ROWS; row++) begin
            grouped_read[group*SELECT_GROUP_W+:SELECT_GROUP_W] |=
                {SELECT_GROUP_W{read_row_onehot_q[group][row]}} &
                SELECT_GROUP_W'(tile_read[row] >> (group * SELECT_GROUP_W));
          end
        end
      end

      assign padded_read = grouped_read[PADDED_W-1:0];

      if (GROUPS * SELECT_GROUP_W > PADDED_W) begin : g_group_padding
        logic unused_group_padding;
        assign unused_group_padding = ^grouped_read[GROUPS*SELECT_GROUP_W-1:PADDED_W];
      end
    end

    assign stored_read_s1 = padded_read[STORED_W-1:0];

    if (PADDED_W > STORED_W) begin : g_padding
      logic unused_padding;
      assign unused_padding = ^padded_read[PADDED_W-1:STORED_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_s1 <= 1'b0;
    end else begin
      read_pending_s1 <= ram_read_enable;
    end
  end

  // ==========================================================================
  // DECODE
  // ==========================================================================
  logic             user_read_s1;
  logic [WORDS-1:0] word_corrected_s1;
  logic [WORDS-1:0] word_uncorrectable_s1;

  for (genvar word = 0; word < WORDS; word++) begin : g_decode
    rh_secded_dec u_dec (
        .codeword     (stored_read_s1[word*ECC_CODE_W+:ECC_CODE_W]),
        .data         (decoded_s1[word*ECC_DATA_W+:ECC_DATA_W]),
        .corrected    (word_corrected_s1[word]),
        .uncorrectable(word_uncorrectable_s1[word])
    );
  end

  assign corrected_s1 = |word_corrected_s1;
  assign uncorrectable_s1 = |word_uncorrectable_s1;

  // Scrub reads stay inside the wrapper and leave read_data as it was
  assign user_read_s1 = read_pending_s1 && !scrub_read_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid         <= 1'b0;
      read_correctable   <= 1'b0;
      read_uncorrectable <= 1'b0;
    end else begin
      read_valid         <= user_read_s1;
      read_correctable   <= user_read_s1 && corrected_s1;
      read_uncorrectable <= user_read_s1 && uncorrectable_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (user_read_s1) begin
      read_data <= decoded_s1;
    end
  end

endmodule
