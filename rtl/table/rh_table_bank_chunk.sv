// Overflow chunk RAM of one bank with its append, chain walk and scrub ports.
module rh_table_bank_chunk
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter  int unsigned OVERFLOW_CHUNKS = 512,
    parameter  int unsigned SCRUB_W         = 9,
    parameter  int unsigned CLEAR_W         = 9,
    localparam int unsigned CHUNK_ADDR_W    = $clog2(OVERFLOW_CHUNKS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic         [BANK_W-1:0] ht_bank_index,
    input  logic                      ht_bank_flush,
    input  logic                      ht_bank_probe,
    input  logic                      ht_bank_clear_valid,
    input  logic        [CLEAR_W-1:0] ht_bank_clear_row,
    input  append_t                   bank_chunk_append_s4,
    input  logic                      bank_chunk_scrub_s4,
    input  logic        [SCRUB_W-1:0] bank_chunk_scrub_address_s4,
    input  logic                      walk_bank_read,
    input  logic        [CHUNK_W-1:0] walk_bank_address,
    output logic                      bank_walk_valid,
    output chunk_t                    bank_walk_chunk,
    output logic                      chunk_ht_writing,
    input  ras_inject_t               ht_chunk_inject,
    output logic                      chunk_ht_inject_taken,
    output table_event_t              chunk_bank_event,
    output logic                      chunk_bank_busy,
    output logic                      chunk_bank_scrub_busy
);

  // ==========================================================================
  // OVERFLOW RAM
  // ==========================================================================
  logic                      chunk_req;
  logic                      chunk_write;
  logic   [CHUNK_ADDR_W-1:0] chunk_address;
  chunk_t                    chunk_write_data;
  logic                      chunk_read_valid;
  chunk_t                    chunk_read_data;
  logic                      chunk_correctable;
  logic                      chunk_uncorrectable;
  ras_event_t                unused_scrub_event;  // scrubbed by the bank pipeline

  rh_ram_1rw #(
      .DATA_W(CHUNK_DATA_W),
      .DEPTH (OVERFLOW_CHUNKS),
      .MEMORY(MEM_OVERFLOW),
      .SCRUB (1'b0)
  ) u_chunk_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .req               (chunk_req),
      .write             (chunk_write),
      .address           (chunk_address),
      .write_data        (chunk_write_data),
      .inject            (ht_chunk_inject),
      .inject_taken      (chunk_ht_inject_taken),
      .scrub             ('0),
      .scrub_event       (unused_scrub_event),
      .read_valid        (chunk_read_valid),
      .read_data         (chunk_read_data),
      .read_correctable  (chunk_correctable),
      .read_uncorrectable(chunk_uncorrectable)
  );

  // ==========================================================================
  // APPEND STAGES
  // ==========================================================================
  append_t                append_s5;
  append_t                append_s6;
  logic                   append_write_s7;
  logic                   append_write_s8;
  logic   [CHUNK_W-1:0]   chunk_address_s7;
  logic   [CHUNK_W-1:0]   chunk_address_s8;
  chunk_t                 chunk_s7;
  chunk_t                 chunk_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_s5       <= '0;
      append_s6       <= '0;
      append_write_s7 <= 1'b0;
      append_write_s8 <= 1'b0;
    end else if (ht_bank_flush) begin
      append_s5       <= '0;
      append_s6       <= '0;
      append_write_s7 <= 1'b0;
      append_write_s8 <= 1'b0;
    end else begin
      append_s5       <= bank_chunk_append_s4;
      append_s6       <= append_s5;
      append_write_s7 <= (append_s6.kind != APPEND_NONE);
      append_write_s8 <= append_write_s7;
    end
  end

  // ==========================================================================
  // PORT
  // ==========================================================================
  // The merge read is issued from stage 4 and its write from stage 8, the
  // same four-cycle spacing as the bucket read and write. Both come from
  // registers so that no stage 3 decision reaches the chunk RAM.
  logic                   chunk_merge_read;
  logic                   walk_now;
  logic                   chunk_write_now;
  logic                   scrub_chunk_read;
  logic                   scrub_chunk_s5;
  logic                   scrub_chunk_s6;
  logic                   scrub_chunk_s7;
  logic                   scrub_chunk_write_s8;
  logic                   scrub_chunk_fix_s6;
  logic   [CHUNK_W-1:0]   scrub_chunk_address_s5;
  logic   [CHUNK_W-1:0]   scrub_chunk_address_s6;
  logic   [CHUNK_W-1:0]   scrub_chunk_address_s7;
  chunk_t                 chunk_merged;

  assign chunk_merge_read = (bank_chunk_append_s4.kind == APPEND_MERGE);
  assign walk_now = ht_bank_probe && walk_bank_read;

  // A scrub write-back gives way to the chain walk and is dropped
  assign chunk_write_now = append_write_s8 || (scrub_chunk_write_s8 && !walk_now);
  assign scrub_chunk_read = bank_chunk_scrub_s4 &&
      ({1'b0, bank_chunk_scrub_address_s4} < (SCRUB_W + 1)'(OVERFLOW_CHUNKS)) &&
      !chunk_write_now && !walk_now;

  // Chunks are cleared with the buckets, so that a scrub never reads a word
  // that was not written since power-up.
  logic chunk_clear;

  assign chunk_clear = ht_bank_clear_valid &&
      ({1'b0, ht_bank_clear_row} < (CLEAR_W + 1)'(OVERFLOW_CHUNKS));

  always_comb begin
    chunk_req        = 1'b0;
    chunk_write      = 1'b0;
    chunk_address    = CHUNK_ADDR_W'(bank_chunk_append_s4.address);
    chunk_write_data = chunk_s8;
    if (chunk_clear) begin
      chunk_req        = 1'b1;
      chunk_write      = 1'b1;
      chunk_address    = CHUNK_ADDR_W'(ht_bank_clear_row);
      chunk_write_data = '0;
    end else if (chunk_write_now) begin
      chunk_req     = 1'b1;
      chunk_write   = 1'b1;
      chunk_address = CHUNK_ADDR_W'(chunk_address_s8);
    end else if (chunk_merge_read) begin
      chunk_req = 1'b1;
    end else if (walk_now) begin
      chunk_req     = 1'b1;
      chunk_address = CHUNK_ADDR_W'(walk_bank_address);
    end else if (scrub_chunk_read) begin
      chunk_req     = 1'b1;
      chunk_address = CHUNK_ADDR_W'(bank_chunk_scrub_address_s4);
    end
  end

  assign chunk_ht_writing = append_write_s8;

  // ==========================================================================
  // MERGE
  // ==========================================================================
  // The tail chunk read returns in stage 6, so the row is merged there.
  always_comb begin
    chunk_merged = chunk_read_data;
    if (append_s6.kind == APPEND_FRESH) begin
      chunk_merged = '0;
    end
    chunk_merged.rowids[append_s6.slot] = append_s6.rowid;
    if (append_s6.link) begin
      chunk_merged.next = append_s6.next;
    end
  end

  always_ff @(posedge clk) begin
    if (append_s6.kind != APPEND_NONE) begin
      chunk_s7         <= chunk_merged;
      chunk_address_s7 <= append_s6.address;
    end else if (scrub_chunk_fix_s6) begin
      chunk_s7         <= chunk_read_data;
      chunk_address_s7 <= scrub_chunk_address_s6;
    end
    if (append_write_s7 || scrub_chunk_s7) begin
      chunk_s8         <= chunk_s7;
      chunk_address_s8 <= chunk_address_s7;
    end
  end

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  // The corrected chunk goes back four cycles after its read, unless a chunk
  // write of an older append reached the same address in between.
  logic [2:0] scrub_chunk_hit;

  assign scrub_chunk_hit[0] = chunk_write_now && (chunk_address_s8 == scrub_chunk_address_s5);
  assign scrub_chunk_hit[1] = chunk_write_now && (chunk_address_s8 == scrub_chunk_address_s6);
  assign scrub_chunk_hit[2] = chunk_write_now && (chunk_address_s8 == scrub_chunk_address_s7);
  assign scrub_chunk_fix_s6 = scrub_chunk_s6 && !scrub_chunk_hit[1] && chunk_correctable &&
      !chunk_uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_chunk_s5       <= 1'b0;
      scrub_chunk_s6       <= 1'b0;
      scrub_chunk_s7       <= 1'b0;
      scrub_chunk_write_s8 <= 1'b0;
    end else if (ht_bank_flush) begin
      scrub_chunk_s5       <= 1'b0;
      scrub_chunk_s6       <= 1'b0;
      scrub_chunk_s7       <= 1'b0;
      scrub_chunk_write_s8 <= 1'b0;
    end else begin
      scrub_chunk_s5       <= scrub_chunk_read;
      scrub_chunk_s6       <= scrub_chunk_s5 && !scrub_chunk_hit[0];
      scrub_chunk_s7       <= scrub_chunk_fix_s6;
      scrub_chunk_write_s8 <= scrub_chunk_s7 && !scrub_chunk_hit[2];
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_chunk_read) begin
      scrub_chunk_address_s5 <= CHUNK_W'(bank_chunk_scrub_address_s4);
    end
    if (scrub_chunk_s5) begin
      scrub_chunk_address_s6 <= scrub_chunk_address_s5;
    end
    if (scrub_chunk_s6) begin
      scrub_chunk_address_s7 <= scrub_chunk_address_s6;
    end
  end

  // ==========================================================================
  // CHAIN WALK
  // ==========================================================================
  logic [1:0] walk_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_read_q <= '0;
    end else if (ht_bank_flush) begin
      walk_read_q <= '0;
    end else begin
      walk_read_q <= {walk_read_q[0], walk_now && !chunk_write_now && !chunk_merge_read};
    end
  end

  assign bank_walk_valid = chunk_read_valid && walk_read_q[1];
  assign bank_walk_chunk = chunk_read_data;

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  logic [1:0][CHUNK_W-1:0] read_address_q;
  logic [1:0]              read_q;
  logic [1:0]              scrub_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= '0;
      scrub_read_q <= '0;
    end else if (ht_bank_flush) begin
      read_q       <= '0;
      scrub_read_q <= '0;
    end else begin
      read_q       <= {read_q[0], chunk_req && !chunk_write};
      scrub_read_q <= {scrub_read_q[0], scrub_chunk_read};
    end
  end

  always_ff @(posedge clk) begin
    read_address_q <= {read_address_q[0], CHUNK_W'(chunk_address)};
  end

  always_comb begin
    chunk_bank_event               = '0;
    chunk_bank_event.background    = scrub_read_q[1];
    chunk_bank_event.memory        = MEM_OVERFLOW;
    chunk_bank_event.address.bank  = ht_bank_index;
    chunk_bank_event.address.index = read_address_q[1];
    if (read_q[1] && chunk_uncorrectable) begin
      chunk_bank_event.valid = 1'b1;
      chunk_bank_event.kind  = RAS_UNCORRECTABLE;
    end else if (read_q[1] && chunk_correctable) begin
      chunk_bank_event.valid = 1'b1;
      chunk_bank_event.kind  = RAS_CORRECTABLE;
    end
  end

  assign chunk_bank_busy = (append_s5.kind != APPEND_NONE) || (append_s6.kind != APPEND_NONE) ||
      append_write_s7 || append_write_s8;
  assign chunk_bank_scrub_busy = scrub_chunk_s5 || scrub_chunk_s6 || scrub_chunk_s7 ||
      scrub_chunk_write_s8;

endmodule
