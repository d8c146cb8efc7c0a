// Stage 3 of a table bank: the matching way, and the insert or chain append of a build.
module rh_table_bank_decide
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter  int unsigned WAYS            = 8,
    parameter  int unsigned OVERFLOW_CHUNKS = 512,
    localparam int unsigned CANDIDATES      = 2 * WAYS,
    localparam int unsigned WAY_W           = $clog2(CANDIDATES),
    localparam int unsigned EQ_W            = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               ht_bank_allocator_reset,
    input  logic                               read_s3,
    input  logic                               build_s3,
    input  logic    [CANDIDATES-1:0]           stored_s3,
    input  logic    [CANDIDATES-1:0][EQ_W-1:0] equal_s3,
    input  entry_t  [      WAYS-1:0]           half_s3,
    // verilator lint_off UNUSEDSIGNAL
    // The bucket addresses and sequence number are not needed here.
    input  op_t                                op_s3,
    // verilator lint_on UNUSEDSIGNAL
    output logic                               any_match,
    output logic    [     WAY_W-1:0]           match_way,
    output meta_t                              match_meta,
    output rowid_t                             match_rowid,
    output logic                               choose_right,
    output logic                               overflow_s3,
    output logic                               insert_s3,
    output logic                               append_s3,
    output append_t                            append_next,
    output entry_t  [      WAYS-1:0]           write_bucket
);

  localparam int unsigned USED_W = $clog2(WAYS + 1);
  localparam int unsigned CHUNK_ADDR_W = $clog2(OVERFLOW_CHUNKS);
  localparam int unsigned ALLOC_W = CHUNK_ADDR_W + 1;

  logic   [CANDIDATES-1:0] way_valid;
  logic   [CANDIDATES-1:0] way_match;
  logic   [    USED_W-1:0] used_left;
  logic   [    USED_W-1:0] used_right;
  logic   [     WAY_W-2:0] free_way;
  logic                    bucket_full;
  logic                    has_chain;
  logic                    last_slot;
  logic                    exhausted;
  logic                    need_alloc;
  logic                    alloc_fail;
  logic   [   ALLOC_W-1:0] allocated_q;
  entry_t                  new_entry;

  always_comb begin
    any_match  = 1'b0;
    match_way  = '0;
    used_left  = '0;
    used_right = '0;
    for (int way = CANDIDATES - 1; way >= 0; way--) begin
      way_valid[way] = read_s3 && stored_s3[way];
      way_match[way] = way_valid[way] && (&equal_s3[way]);
      if (way_match[way]) begin
        any_match = 1'b1;
        match_way = WAY_W'(way);
      end
    end
    for (int way = 0; way < WAYS; way++) begin
      used_left  = used_left + USED_W'(way_valid[way]);
      used_right = used_right + USED_W'(way_valid[WAYS+way]);
    end
  end

  assign match_meta   = half_s3[match_way[WAY_W-2:0]].meta;
  assign match_rowid  = half_s3[match_way[WAY_W-2:0]].rowid;
  assign choose_right = (used_right < used_left);
  assign bucket_full  = choose_right ? (used_right == USED_W'(WAYS)) : (used_left == USED_W'(WAYS));

  // First free way of the chosen half
  always_comb begin
    free_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (!way_valid[choose_right?(WAYS+way) : way]) begin
        free_way = (WAY_W - 1)'(way);
      end
    end
  end

  // A chain is linked one chunk ahead: the row that fills a chunk also takes
  // the next one, so the tail always has room and an append never needs two
  // chunk writes. When the region is used up, the row that fills a chunk
  // closes the chain instead, so the last chunk of the region holds four rows.
  assign has_chain   = (match_meta.count != COUNT_W'(1));
  assign last_slot   = has_chain && (match_meta.fill == FILL_W'(CHUNK_ROWS - 1));
  assign exhausted   = (allocated_q == ALLOC_W'(OVERFLOW_CHUNKS));
  assign need_alloc  = !has_chain || last_slot;
  assign alloc_fail  = match_meta.closed || (!has_chain && exhausted);
  assign overflow_s3 = build_s3 && (any_match ? alloc_fail : bucket_full);
  assign append_s3   = build_s3 && any_match && !alloc_fail;
  assign insert_s3   = build_s3 && !any_match && !bucket_full;

  always_comb begin
    append_next         = '0;
    append_next.rowid   = op_s3.rowid;
    append_next.slot    = match_meta.fill;
    append_next.address = match_meta.tail;
    append_next.next    = CHUNK_W'(allocated_q);
    if (append_s3) begin
      if (!has_chain) begin
        append_next.kind    = APPEND_FRESH;
        append_next.address = CHUNK_W'(allocated_q);
      end else if (match_meta.fill == '0) begin
        append_next.kind = APPEND_FRESH;
      end else begin
        append_next.kind = APPEND_MERGE;
        append_next.link = last_slot && !exhausted;
      end
    end
  end

  always_comb begin
    new_entry            = '0;
    new_entry.key0       = op_s3.key0;
    new_entry.key1       = op_s3.key1;
    new_entry.rowid      = op_s3.rowid;
    new_entry.meta.valid = 1'b1;
    new_entry.meta.count = COUNT_W'(1);
  end

  // Updated half
  always_comb begin
    write_bucket = half_s3;
    for (int way = 0; way < WAYS; way++) begin
      if (any_match && (match_way[WAY_W-2:0] == (WAY_W - 1)'(way))) begin
        write_bucket[way].meta.count = match_meta.count + 1'b1;
        if (!has_chain) begin
          write_bucket[way].meta.head = CHUNK_W'(allocated_q);
          write_bucket[way].meta.tail = CHUNK_W'(allocated_q);
          write_bucket[way].meta.fill = FILL_W'(1);
        end else if (last_slot && exhausted) begin
          write_bucket[way].meta.fill   = '0;
          write_bucket[way].meta.closed = 1'b1;
        end else if (last_slot) begin
          write_bucket[way].meta.tail = CHUNK_W'(allocated_q);
          write_bucket[way].meta.fill = '0;
        end else begin
          write_bucket[way].meta.fill = match_meta.fill + 1'b1;
        end
      end else if (!any_match && (free_way == (WAY_W - 1)'(way))) begin
        write_bucket[way] = new_entry;
      end
    end
  end

  // Chunk allocator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else if (ht_bank_allocator_reset) begin
      allocated_q <= '0;
    end else if (append_s3 && need_alloc && !exhausted) begin
      allocated_q <= allocated_q + 1'b1;
    end
  end

endmodule
