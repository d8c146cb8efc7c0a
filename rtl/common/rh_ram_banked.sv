// Banked single-port RAM taking one read and one write per cycle, with optional bank write skids.
module rh_ram_banked
  import rh_ram_pkg::*;
#(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned BANKS = 4,
    // With no skid a write is refused in a cycle its bank is read
    parameter int unsigned SKID_DEPTH = 2,
    parameter rh_pkg::mem_e MEMORY = rh_pkg::MEM_NONE,
    parameter bit SCRUB = 1'b1,
    // Without the output register the decoded word is read out in stage 1
    parameter bit OUTPUT_REGISTER = 1'b1,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             read_enable,
    input  logic                [ADDR_W-1:0] read_address,
    input  logic                             write_enable,
    output logic                             write_ready,
    input  logic                [ADDR_W-1:0] write_address,
    input  logic                [DATA_W-1:0] write_data,
    input  rh_pkg::ras_inject_t              inject,
    output logic                             inject_taken,
    input  rh_pkg::ras_scrub_t               scrub,
    output rh_pkg::ras_event_t               scrub_event,
    output logic                             read_valid,
    output logic                [DATA_W-1:0] read_data,
    output logic                             read_correctable,
    output logic                             read_uncorrectable
);

  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = DEPTH / BANKS;
  localparam int unsigned BANK_ADDR_W = ADDR_W - BANK_W;
  localparam int unsigned WORDS = ecc_words(DATA_W);
  localparam int unsigned STORED_W = stored_width(DATA_W);
  localparam int unsigned SKID_SLOTS = (SKID_DEPTH > 0) ? SKID_DEPTH : 1;

  if ((BANKS < 2) || ((BANKS & (BANKS - 1)) != 0)) begin : g_bad_banks
    $error("rh_ram_banked: BANKS must be a power of two, at least 2");
  end
  if ((DEPTH % BANKS) != 0) begin : g_bad_depth
    $error("rh_ram_banked: DEPTH must be a multiple of BANKS");
  end
  if ((DATA_W % ECC_DATA_W) != 0) begin : g_bad_width
    $error("rh_ram_banked: DATA_W must be a multiple of 64");
  end

  // Skid entries hold the codeword, and the injected bits are flipped when
  // the entry reaches its bank, so a forwarded read returns the clean word.
  typedef struct packed {
    logic [BANK_ADDR_W-1:0] address;
    logic [STORED_W-1:0]    codeword;
    rh_pkg::ras_inject_t    inject;
  } skid_entry_t;

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  // A write-back takes the write port like a user write, through the bank's
  // skid when there is one, so it stays in order with the user writes
  // accepted before and after it.
  logic              scrub_read;
  logic [ADDR_W-1:0] scrub_address;
  logic              scrub_read_s1;
  logic              writeback;
  logic [ADDR_W-1:0] writeback_address;
  logic [DATA_W-1:0] writeback_data;
  logic [DATA_W-1:0] decoded_s1;
  logic              corrected_s1;
  logic              uncorrectable_s1;
  logic              forward_s1;
  logic [ BANKS-1:0] bank_blocked;  // a write to the bank is refused this cycle
  logic              user_write_accept;
  logic              scrub_read_idle;

  assign user_write_accept = write_enable && !bank_blocked[write_address[BANK_W-1:0]];

  // Without a skid a scrub read would refuse a user write to its bank, so it
  // waits for a cycle with no user access at all.
  assign scrub_read_idle   = !read_enable && ((SKID_DEPTH > 0) || !write_enable);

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
        .read_idle         (scrub_read_idle),
        .write_idle        (!write_enable && !bank_blocked[writeback_address[BANK_W-1:0]]),
        .user_write        (user_write_accept),
        .user_write_address(write_address),
        .decoded_s1        (decoded_s1),
        .corrected_s1      (corrected_s1 && !forward_s1),
        .uncorrectable_s1  (uncorrectable_s1 && !forward_s1),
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
    assign unused_scrub      = ^{scrub, decoded_s1};
  end

  // ==========================================================================
  // REQUEST DECODE AND ENCODE
  // ==========================================================================
  // The banks share one encoder and one decoder, as at most one write is
  // accepted and one read issued a cycle.
  logic                          port_read;
  logic        [     ADDR_W-1:0] port_read_address;
  logic                          port_write;
  logic        [     ADDR_W-1:0] port_write_address;
  logic        [     DATA_W-1:0] port_write_data;
  logic        [     BANK_W-1:0] read_bank_s0;
  logic        [BANK_ADDR_W-1:0] read_row_s0;
  logic        [     BANK_W-1:0] write_bank_s0;
  logic                          write_accept_s0;
  skid_entry_t                   write_entry_s0;
  logic        [   STORED_W-1:0] encoded_s0;

  assign port_read          = read_enable || scrub_read;
  assign port_read_address  = read_enable ? read_address : scrub_address;
  assign port_write         = write_enable || writeback;
  assign port_write_address = write_enable ? write_address : writeback_address;
  assign port_write_data    = write_enable ? write_data : writeback_data;

  assign read_bank_s0       = port_read_address[BANK_W-1:0];
  assign read_row_s0        = port_read_address[ADDR_W-1:BANK_W];
  assign write_bank_s0      = port_write_address[BANK_W-1:0];

  assign write_ready        = !bank_blocked[write_address[BANK_W-1:0]];
  assign write_accept_s0    = port_write && !bank_blocked[write_bank_s0];
  assign inject_taken       = user_write_accept && (inject.single_bit || inject.double_bit);

  for (genvar word = 0; word < WORDS; word++) begin : g_encode
    rh_secded_enc u_enc (
        .data    (port_write_data[word*ECC_DATA_W+:ECC_DATA_W]),
        .codeword(encoded_s0[word*ECC_CODE_W+:ECC_CODE_W])
    );
  end

  assign write_entry_s0.address  = port_write_address[ADDR_W-1:BANK_W];
  assign write_entry_s0.codeword = encoded_s0;
  assign write_entry_s0.inject   = write_enable ? inject : '0;

  // ==========================================================================
  // BANKS
  // ==========================================================================
  // Read only by the bound RAM checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0] bank_read;  // read port uses the bank
  logic [BANKS-1:0] bank_write;  // skid head or bypassed write uses the bank
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BANKS-1:0][SKID_SLOTS-1:0] forward_match_s0;
  logic [BANKS-1:0][SKID_SLOTS-1:0] forward_select_s1;
  logic [BANKS-1:0][SKID_SLOTS-1:0][STORED_W-1:0] skid_codeword;
  logic [BANKS-1:0] bank_read_s1;
  logic [BANKS-1:0][STORED_W-1:0] bank_codeword_s1;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                                 read_hit;
    logic                                 write_hit;
    logic                                 ram_req;
    logic                                 ram_write;
    logic               [BANK_ADDR_W-1:0] ram_address;
    skid_entry_t                          ram_entry;
    logic               [   STORED_W-1:0] ram_codeword;
    logic                                 unused_inject_taken;
    rh_pkg::ras_event_t                   unused_scrub_event;
    logic                                 unused_correctable;
    logic                                 unused_uncorrectable;

    assign read_hit = port_read && (read_bank_s0 == BANK_W'(bank));
    assign write_hit = write_accept_s0 && (write_bank_s0 == BANK_W'(bank));
    assign bank_read[bank] = read_hit;

    if (SKID_DEPTH > 0) begin : g_skid
      logic                         drain;
      logic                         bypass;
      logic                         push;
      skid_entry_t [SKID_DEPTH-1:0] skid_q;
      logic        [SKID_DEPTH-1:0] skid_valid_q;
      skid_entry_t [SKID_DEPTH-1:0] shifted;
      logic        [SKID_DEPTH-1:0] shifted_valid;
      logic        [SKID_DEPTH-1:0] occupied_below;
      logic        [SKID_DEPTH-1:0] load;

      // Reads win the bank; a write waits behind older skid entries to keep order
      assign drain = !read_hit && skid_valid_q[0];
      assign bypass = write_hit && !read_hit && !skid_valid_q[0];
      assign push = write_hit && !bypass;

      assign bank_write[bank] = drain || bypass;
      assign bank_blocked[bank] = skid_valid_q[SKID_DEPTH-1];

      // SKID QUEUE
      always_comb begin
        shifted       = skid_q;
        shifted_valid = skid_valid_q;
        if (drain) begin
          shifted       = skid_q >> $bits(skid_entry_t);
          shifted_valid = skid_valid_q >> 1;
        end
        occupied_below = (shifted_valid << 1) | SKID_DEPTH'(1);
        for (int slot = 0; slot < SKID_DEPTH; slot++) begin
          load[slot] = drain;
          if (push && !shifted_valid[slot] && occupied_below[slot]) begin
            load[slot]    = 1'b1;
            shifted[slot] = write_entry_s0;
            shifted_valid[slot] = 1'b1;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          skid_valid_q <= '0;
        end else if (drain || push) begin
          skid_valid_q <= shifted_valid;
        end
      end

      for (genvar slot = 0; slot < SKID_DEPTH; slot++) begin : g_slot
        always_ff @(posedge clk) begin
          if (load[slot]) begin
            skid_q[slot] <= shifted[slot];
          end
        end

        assign forward_match_s0[bank][slot] = read_hit && skid_valid_q[slot] &&
            (skid_q[slot].address == read_row_s0);
        assign skid_codeword[bank][slot] = skid_q[slot].codeword;
      end

      // BANK PORT
      assign ram_req   = read_hit || skid_valid_q[0] || write_hit;
      assign ram_entry = skid_valid_q[0] ? skid_q[0] : write_entry_s0;

    end else begin : g_no_skid
      assign bank_write[bank] = write_hit;
      assign bank_blocked[bank] = read_hit;
      assign forward_match_s0[bank] = '0;
      assign skid_codeword[bank] = '0;
      assign ram_req = read_hit || write_hit;
      assign ram_entry = write_entry_s0;
    end

    assign ram_write   = !read_hit;
    assign ram_address = read_hit ? read_row_s0 : ram_entry.address;

    always_comb begin
      ram_codeword = ram_entry.codeword;
      ram_codeword[INJECT_FIRST_BIT] ^= ram_entry.inject.single_bit || ram_entry.inject.double_bit;
      ram_codeword[INJECT_SECOND_BIT] ^= ram_entry.inject.double_bit;
    end

    rh_ram_1rw #(
        .DATA_W(STORED_W),
        .DEPTH (BANK_DEPTH),
        .MEMORY(MEMORY),
        .ECC   (1'b0),
        .SCRUB (1'b0)
    ) u_ram (
        .clk               (clk),
        .rst_n             (rst_n),
        .req               (ram_req),
        .write             (ram_write),
        .address           (ram_address),
        .write_data        (ram_codeword),
        .inject            ('0),
        .inject_taken      (unused_inject_taken),
        .scrub             ('0),
        .scrub_event       (unused_scrub_event),
        .read_valid        (bank_read_s1[bank]),
        .read_data         (bank_codeword_s1[bank]),
        .read_correctable  (unused_correctable),
        .read_uncorrectable(unused_uncorrectable)
    );
  end

  // ==========================================================================
  // SKID FORWARDING
  // ==========================================================================
  // The youngest matching entry wins. The read holds its bank, so that skid
  // cannot drain and the selected slot keeps its data through stage 1.
  logic [BANKS-1:0][SKID_SLOTS-1:0] forward_youngest_s0;

  always_comb begin
    forward_youngest_s0 = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int slot = SKID_SLOTS - 1; slot >= 0; slot--) begin
        if (forward_match_s0[bank][slot] && (forward_youngest_s0[bank] == '0)) begin
          forward_youngest_s0[bank][slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_select_s1 <= '0;
    end else begin
      forward_select_s1 <= forward_youngest_s0;
    end
  end

  // READ SELECTS
  // The bank and skid selects of the read mux are registered once per
  // codeword, so no select flop drives more than 72 bits of the mux. The
  // copies are kept apart in synthesis, which would otherwise merge them.
  logic [WORDS-1:0][BANKS-1:0]                 bank_pick_s1;
  logic [WORDS-1:0][BANKS-1:0][SKID_SLOTS-1:0] forward_pick_s1;
  logic [BANKS-1:0]                            bank_pick_s0;

  assign bank_pick_s0 = (forward_youngest_s0 == '0) ? bank_read : '0;

  for (genvar word = 0; word < WORDS; word++) begin : g_pick
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_pick_s1[word]    <= '0;
        forward_pick_s1[word] <= '0;
      end else begin
        bank_pick_s1[word]    <= bank_pick_s0;
        forward_pick_s1[word] <= forward_youngest_s0;
      end
    end
  end

  // ==========================================================================
  // READ RESULT
  // ==========================================================================
  // A forwarded read hides the stale array word and any error on it
  logic                read_s1;
  logic                user_read_s1;
  logic [STORED_W-1:0] codeword_s1;
  logic [   WORDS-1:0] word_corrected_s1;
  logic [   WORDS-1:0] word_uncorrectable_s1;

  assign read_s1 = |bank_read_s1;
  assign forward_s1 = |forward_select_s1;
  assign user_read_s1 = read_s1 && !scrub_read_s1;

  always_comb begin
    codeword_s1 = '0;
    for (int word = 0; word < WORDS; word++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        codeword_s1[word*ECC_CODE_W+:ECC_CODE_W] |= {ECC_CODE_W{bank_pick_s1[word][bank]}} &
            bank_codeword_s1[bank][word*ECC_CODE_W+:ECC_CODE_W];
        for (int slot = 0; slot < SKID_SLOTS; slot++) begin
          codeword_s1[word*ECC_CODE_W+:ECC_CODE_W] |=
              {ECC_CODE_W{forward_pick_s1[word][bank][slot]}} &
              skid_codeword[bank][slot][word*ECC_CODE_W+:ECC_CODE_W];
        end
      end
    end
  end

  for (genvar word = 0; word < WORDS; word++) begin : g_decode
    rh_secded_dec u_dec (
        .codeword     (codeword_s1[word*ECC_CODE_W+:ECC_CODE_W]),
        .data         (decoded_s1[word*ECC_DATA_W+:ECC_DATA_W]),
        .corrected    (word_corrected_s1[word]),
        .uncorrectable(word_uncorrectable_s1[word])
    );
  end

  assign corrected_s1 = |word_corrected_s1;
  assign uncorrectable_s1 = |word_uncorrectable_s1;

  // The forward flag is kept in both modes, as benches count forwarded reads by it
  logic forward_hit_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit_s2 <= 1'b0;
    end else begin
      forward_hit_s2 <= forward_s1;
    end
  end

  if (OUTPUT_REGISTER) begin : g_output_register
    logic corrected_s2;
    logic uncorrectable_s2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid       <= 1'b0;
        corrected_s2     <= 1'b0;
        uncorrectable_s2 <= 1'b0;
      end else begin
        read_valid       <= user_read_s1;
        corrected_s2     <= user_read_s1 && corrected_s1;
        uncorrectable_s2 <= user_read_s1 && uncorrectable_s1;
      end
    end

    assign read_correctable   = corrected_s2 && !forward_hit_s2;
    assign read_uncorrectable = uncorrectable_s2 && !forward_hit_s2;

    always_ff @(posedge clk) begin
      if (user_read_s1) begin
        read_data <= decoded_s1;
      end
    end

  end else begin : g_output_direct
    logic unused_forward_hit;

    assign read_valid         = user_read_s1;
    assign read_data          = decoded_s1;
    assign read_correctable   = user_read_s1 && corrected_s1 && !forward_s1;
    assign read_uncorrectable = user_read_s1 && uncorrectable_s1 && !forward_s1;
    assign unused_forward_hit = forward_hit_s2;
  end

endmodule
