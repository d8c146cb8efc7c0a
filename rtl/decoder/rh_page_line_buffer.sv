// Line buffer of one side's columns: one register-file RAM and a short prefetch per column.
module rh_page_line_buffer
  import rh_pkg::*;
#(
    parameter int unsigned COLUMN_LINES = 16,  // RAM lines held for each column
    localparam int unsigned COLUMN_W = $clog2(NUM_COLUMNS),
    localparam int unsigned COUNT_W = $clog2(COLUMN_LINES + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 flush,
    // Lines in
    input  logic                                 push_valid,
    input  logic  [   COLUMN_W-1:0]              push_column,
    input  line_t                                push_data,
    // Lines out
    output logic  [NUM_COLUMNS-1:0]              pop_valid,
    input  logic  [NUM_COLUMNS-1:0]              pop_ready,
    output line_t [NUM_COLUMNS-1:0]              pop_data,
    output logic  [NUM_COLUMNS-1:0][       31:0] pop_crc_term,
    output logic  [NUM_COLUMNS-1:0]              pop_error,          // head line failed its ECC
    output logic  [NUM_COLUMNS-1:0]              pop_parity_error,   // line popped last cycle failed parity
    output logic  [NUM_COLUMNS-1:0][COUNT_W-1:0] count,
    // RAS
    output logic                                 ras_correctable,
    output logic                                 ras_uncorrectable,
    output logic  [   COLUMN_W-1:0]              ras_column,
    input  ras_scrub_t                           scrub,
    output ras_event_t                           scrub_event
);

  localparam int unsigned PREFETCH_LINES = 2;
  localparam int unsigned PREFETCH_W = 2;  // counts 0 to PREFETCH_LINES
  localparam int unsigned POINTER_W = $clog2(PREFETCH_LINES);
  localparam int unsigned SLOT_W = $clog2(COLUMN_LINES);
  localparam int unsigned RAM_DEPTH = NUM_COLUMNS * COLUMN_LINES;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned CRC_W = 32;
  localparam int unsigned ENTRY_W = AXI_DATA_W + CRC_W;
  localparam int unsigned SLOT_ENTRY_W = ENTRY_W + 2;  // parity, ECC failure, CRC term, line

  if ((1 << SLOT_W) != COLUMN_LINES) begin : g_bad_lines
    $error("rh_page_line_buffer: COLUMN_LINES must be a power of two");
  end

  // ==========================================================================
  // RAM
  // ==========================================================================
  logic                                 ram_read;
  logic  [ RAM_ADDR_W-1:0]              ram_read_address;
  logic  [ RAM_ADDR_W-1:0]              ram_write_address;
  logic                                 ram_read_valid;
  line_t                                ram_line;
  logic                                 ram_correctable;
  logic                                 ram_uncorrectable;
  logic                                 unused_inject_taken;
  logic                                 push;

  logic  [NUM_COLUMNS-1:0][ SLOT_W-1:0] write_slot_q;
  logic  [NUM_COLUMNS-1:0][ SLOT_W-1:0] read_slot_q;
  logic  [NUM_COLUMNS-1:0][COUNT_W-1:0] stored_q;  // lines in the RAM, not yet read
  logic  [   COLUMN_W-1:0]              read_column;

  assign push = push_valid && !flush;
  assign ram_write_address = {push_column, write_slot_q[push_column]};
  assign ram_read_address = {read_column, read_slot_q[read_column]};

  rh_ram_1r1w #(
      .DATA_W(AXI_DATA_W),
      .DEPTH (RAM_DEPTH),
      .MEMORY(MEM_FIFO)
  ) u_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_enable      (push),
      .write_address     (ram_write_address),
      .write_data        (push_data),
      .inject            ('0),
      .inject_taken      (unused_inject_taken),
      .scrub             (scrub),
      .scrub_event       (scrub_event),
      .read_enable       (ram_read),
      .read_address      (ram_read_address),
      .read_valid        (ram_read_valid),
      .read_data         (ram_line),
      .read_correctable  (ram_correctable),
      .read_uncorrectable(ram_uncorrectable)
  );

  // ==========================================================================
  // READ ISSUE
  // ==========================================================================
  // One RAM read a cycle goes to the columns in turn. A column is served while
  // its prefetch slots, counting reads still in flight, have room. The head
  // line leaving this cycle frees its slot at once, which lets two slots
  // cover the RAM's two-cycle read at one line a cycle.
  logic [NUM_COLUMNS-1:0]                 eligible;
  logic [NUM_COLUMNS-1:0]                 head_pop;
  logic [NUM_COLUMNS-1:0][PREFETCH_W-1:0] held;
  logic [NUM_COLUMNS-1:0][PREFETCH_W-1:0] inflight;
  logic [   COLUMN_W-1:0]                 last_column_q;
  logic                                   read_valid_s1;
  logic [   COLUMN_W-1:0]                 read_column_s1;
  logic                                   read_valid_s2;
  logic [   COLUMN_W-1:0]                 read_column_s2;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      inflight[column] = PREFETCH_W'(read_valid_s1 && (read_column_s1 == COLUMN_W'(column)))
          + PREFETCH_W'(read_valid_s2 && (read_column_s2 == COLUMN_W'(column)));
      // The room is compared with and without a pop, and the pop, which
      // comes late from the column, picks one.
      eligible[column] = (stored_q[column] != '0) && (head_pop[column] ?
          ((3'(held[column]) + 3'(inflight[column])) <= 3'(PREFETCH_LINES)) :
          ((3'(held[column]) + 3'(inflight[column])) < 3'(PREFETCH_LINES)));
    end
  end

  // Round robin from the column after the last one served
  always_comb begin
    ram_read = 1'b0;
    read_column = last_column_q;
    for (int step = NUM_COLUMNS; step >= 1; step--) begin
      logic [COLUMN_W-1:0] candidate;
      candidate = last_column_q + COLUMN_W'(step);
      if (eligible[candidate]) begin
        ram_read = !flush;
        read_column = candidate;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_column_q  <= '0;
      read_valid_s1  <= 1'b0;
      read_valid_s2  <= 1'b0;
      read_column_s1 <= '0;
      read_column_s2 <= '0;
    end else begin
      if (ram_read) begin
        last_column_q <= read_column;
      end
      read_valid_s1  <= ram_read;
      read_valid_s2  <= read_valid_s1 && !flush;
      read_column_s1 <= read_column;
      read_column_s2 <= read_column_s1;
    end
  end

  // ==========================================================================
  // RAM POINTERS
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      stored_q     <= '0;
    end else if (flush) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      stored_q     <= '0;
    end else begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        logic               write_here;
        logic               read_here;
        logic [COUNT_W-1:0] stored_up;
        logic [COUNT_W-1:0] stored_down;
        write_here = push && (push_column == COLUMN_W'(column));
        read_here  = ram_read && (read_column == COLUMN_W'(column));
        if (write_here) begin
          write_slot_q[column] <= write_slot_q[column] + 1'b1;
        end
        if (read_here) begin
          read_slot_q[column] <= read_slot_q[column] + 1'b1;
        end
        // Both counts are formed ahead of the read pick, which comes late
        // from the column's pop, and the pick selects one. The decrement is
        // written as a complemented increment, so that synthesis does not
        // merge it with the increment into one adder after the pick.
        stored_up   = stored_q[column] + 1'b1;
        stored_down = ~(~stored_q[column] + 1'b1);
        stored_q[column] <= read_here ? (write_here ? stored_q[column] : stored_down) :
            (write_here ? stored_up : stored_q[column]);
      end
    end
  end

  // ==========================================================================
  // CRC32C TERM
  // ==========================================================================
  // The term of a line from a zero state is taken once at the RAM output,
  // where one line a cycle passes for all columns. Each column's CRC then
  // only advances its own state.
  localparam logic [CRC_W-1:0] CRC_POLY_REFLECTED = 32'h82F6_3B78;

  function automatic logic [CRC_W-1:0][AXI_DATA_W-1:0] crc_term_masks();
    logic [CRC_W-1:0] column;
    column = CRC_POLY_REFLECTED;
    for (int bit_index = AXI_DATA_W - 1; bit_index >= 0; bit_index--) begin
      for (int row = 0; row < CRC_W; row++) begin
        crc_term_masks[row][bit_index] = column[row];
      end
      column = (column >> 1) ^ (column[0] ? CRC_POLY_REFLECTED : '0);
    end
  endfunction

  localparam logic [CRC_W-1:0][AXI_DATA_W-1:0] CRC_TERM_MASK = crc_term_masks();

  // The parity of a line and its CRC term is linear in the line alone, so
  // one tree on the RAM output gives it beside the term instead of after it.
  function automatic logic [AXI_DATA_W-1:0] entry_parity_mask();
    entry_parity_mask = '1;
    for (int row = 0; row < CRC_W; row++) begin
      entry_parity_mask ^= CRC_TERM_MASK[row];
    end
  endfunction

  localparam logic [AXI_DATA_W-1:0] ENTRY_PARITY_MASK = entry_parity_mask();

  logic [CRC_W-1:0] ram_crc_term;
  logic             ram_parity;

  always_comb begin
    for (int row = 0; row < CRC_W; row++) begin
      ram_crc_term[row] = ^(ram_line & CRC_TERM_MASK[row]);
    end
  end

  assign ram_parity = ^{ram_uncorrectable, ram_line & ENTRY_PARITY_MASK};

  // ==========================================================================
  // PREFETCH
  // ==========================================================================
  // The RAM output goes straight to an empty column's head. A slot's parity
  // is checked as it is popped and the result is registered, to keep the
  // tree off the column's take.
  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_prefetch
    logic [SLOT_ENTRY_W-1:0] slot_q[PREFETCH_LINES];
    logic [PREFETCH_LINES-1:0] slot_bad;
    logic [POINTER_W-1:0] head_q;
    logic [POINTER_W-1:0] tail_q;
    logic [PREFETCH_W-1:0] held_q;
    logic [ENTRY_W:0] head_entry;
    logic arriving;
    logic bypass;
    logic pop;
    logic fill;
    logic parity_error_q;

    assign arriving = read_valid_s2 && (read_column_s2 == COLUMN_W'(column));
    assign held[column] = held_q;
    assign bypass = (held_q == '0);
    assign head_entry = bypass ? {ram_uncorrectable, ram_crc_term, ram_line} :
        slot_q[head_q][ENTRY_W:0];
    assign pop_valid[column] = !bypass || arriving;
    assign pop = pop_valid[column] && pop_ready[column];
    assign head_pop[column] = pop;
    assign fill = arriving && !(bypass && pop);

    assign pop_data[column] = head_entry[AXI_DATA_W-1:0];
    assign pop_crc_term[column] = head_entry[AXI_DATA_W+:32];
    assign pop_error[column] = head_entry[ENTRY_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q <= '0;
        tail_q <= '0;
        held_q <= '0;
      end else if (flush) begin
        head_q <= '0;
        tail_q <= '0;
        held_q <= '0;
      end else begin
        if (fill) begin
          tail_q <= (tail_q == POINTER_W'(PREFETCH_LINES - 1)) ? '0 : tail_q + 1'b1;
        end
        if (pop && !bypass) begin
          head_q <= (head_q == POINTER_W'(PREFETCH_LINES - 1)) ? '0 : head_q + 1'b1;
        end
        held_q <= held_q + PREFETCH_W'(fill) - PREFETCH_W'(pop && !bypass);
      end
    end

    always_ff @(posedge clk) begin
      if (fill) begin
        slot_q[tail_q] <= {ram_parity, ram_uncorrectable, ram_crc_term, ram_line};
      end
    end

    // Parity check
    for (genvar slot = 0; slot < PREFETCH_LINES; slot++) begin : g_check
      assign slot_bad[slot] = ^slot_q[slot];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        parity_error_q <= 1'b0;
      end else begin
        parity_error_q <= pop && !bypass && slot_bad[head_q] && !flush;
      end
    end

    assign pop_parity_error[column] = parity_error_q;

    assign count[column] = stored_q[column] + COUNT_W'(inflight[column]) + COUNT_W'(held_q);
  end

  // ==========================================================================
  // RAS
  // ==========================================================================
  assign ras_correctable = read_valid_s2 && ram_correctable;
  assign ras_uncorrectable = read_valid_s2 && ram_uncorrectable;
  assign ras_column = read_column_s2;

  logic unused_signals;
  assign unused_signals = ^{unused_inject_taken, ram_read_valid};

endmodule
