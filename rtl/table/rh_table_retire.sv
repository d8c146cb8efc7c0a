// Retirement buffer that returns probe results to probe order, four a cycle.
module rh_table_retire
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter  int unsigned BANKS        = 16,
    parameter  int unsigned RETIRE_DEPTH = 128,
    localparam int unsigned INDEX_W      = $clog2(RETIRE_DEPTH)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ht_retire_flush,
    input  logic                      ht_retire_inner,
    // verilator lint_off UNUSEDSIGNAL
    // The grant comes from the next heads, so the valid is left to the checker.
    input  logic          [BANKS-1:0] bank_retire_valid,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [BANKS-1:0] retire_bank_ready,
    input  result_t       [BANKS-1:0] bank_retire_result,
    input  logic          [BANKS-1:0] bank_retire_next_valid,
    input  subarray_t     [BANKS-1:0] bank_retire_next_subarray,
    output logic          [INDEX_W:0] retire_ht_head,
    output logic                      retire_ht_busy,
    output logic                      retire_emit_valid,
    input  logic                      emit_retire_ready,
    output retire_group_t             retire_emit_group,
    output table_event_t [SUBARRAYS-1:0] retire_ht_event,  // one per subarray, all counted
    input  ras_scrub_t                ras_retire_scrub,
    output ras_event_t [SUBARRAYS-1:0] retire_ras_scrub_event,
    input  ras_inject_t               ras_retire_inject,
    output logic                      retire_ras_inject_taken,
    output logic                      retire_ht_parity_error
);

  localparam int unsigned SUB_DEPTH = RETIRE_DEPTH / SUBARRAYS;
  localparam int unsigned SUB_ADDR_W = $clog2(SUB_DEPTH);
  // The subarrays are declared at least 32 deep, twice what a full buffer
  // uses, so that the wrapper builds them from register files rather than
  // flops. The upper half is never addressed.
  localparam int unsigned RAM_DEPTH = (SUB_DEPTH < 32) ? 32 : SUB_DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned SOURCE_W = $clog2(BANKS);
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned TAKE_W = $clog2(LANES + 1);

  // ==========================================================================
  // WRITE ARBITRATION
  // ==========================================================================
  // Each subarray takes one result a cycle, from the banks whose oldest
  // result falls in it, under a round-robin mask of the banks after the
  // last one taken. The banks tell their head of the next cycle, so the
  // grant is worked out a cycle ahead and the ready into the banks is a flop.
  logic [SUBARRAYS-1:0][   BANKS-1:0] request;
  logic [SUBARRAYS-1:0][   BANKS-1:0] grant;
  logic [SUBARRAYS-1:0]               granted;
  logic [SUBARRAYS-1:0][SOURCE_W-1:0] grant_source;
  logic [SUBARRAYS-1:0][   BANKS-1:0] upper_mask_q;
  logic [SUBARRAYS-1:0][   BANKS-1:0] grant_q;
  logic [SUBARRAYS-1:0]               granted_q;
  logic [SUBARRAYS-1:0][SOURCE_W-1:0] grant_source_q;
  logic [   BANKS-1:0]                taken;
  logic [   BANKS-1:0]                taken_q;

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        request[sub][bank] = bank_retire_next_valid[bank] &&
            (bank_retire_next_subarray[bank] == subarray_t'(sub));
      end
    end
  end

  // Positions above the lowest set bit, through a log-depth prefix OR
  function automatic logic [BANKS-1:0] above_first(input logic [BANKS-1:0] bits);
    logic [BANKS-1:0] seen;
    seen = bits << 1;
    for (int distance = 1; distance < BANKS; distance = distance * 2) begin
      seen = seen | (seen << distance);
    end
    return seen;
  endfunction

  function automatic logic [BANKS-1:0] first_set(input logic [BANKS-1:0] bits);
    return bits & ~above_first(bits);
  endfunction

  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      logic [BANKS-1:0] upper;
      upper = request[sub] & upper_mask_q[sub];
      grant[sub] = (|upper) ? first_set(upper) : first_set(request[sub]);
      granted[sub] = |request[sub];
      grant_source[sub] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (grant[sub][bank]) begin
          grant_source[sub] = grant_source[sub] | SOURCE_W'(bank);
        end
      end
    end
  end

  always_comb begin
    taken = '0;
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      taken = taken | grant[sub];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q   <= '0;
      granted_q <= '0;
      taken_q   <= '0;
    end else if (ht_retire_flush) begin
      grant_q   <= '0;
      granted_q <= '0;
      taken_q   <= '0;
    end else begin
      grant_q   <= grant;
      granted_q <= granted;
      taken_q   <= taken;
    end
  end

  always_ff @(posedge clk) begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (granted[sub]) begin
        grant_source_q[sub] <= grant_source[sub];
      end
    end
  end

  assign retire_bank_ready = taken_q;

  // Banks above the one granted keep priority
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_mask_q <= '1;
    end else begin
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        if (granted[sub]) begin
          upper_mask_q[sub] <= above_first(grant[sub]);
        end
      end
    end
  end

  // ==========================================================================
  // WRITE REGISTERS
  // ==========================================================================
  logic          [SUBARRAYS-1:0]                 write_valid_q;
  logic          [SUBARRAYS-1:0][SUB_ADDR_W-1:0] write_address_q;
  retire_entry_t [SUBARRAYS-1:0]                 write_entry_q;
  logic          [SUBARRAYS-1:0]                 write_chain_q;
  logic          [SUBARRAYS-1:0][   INDEX_W-1:0] write_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= '0;
    end else if (ht_retire_flush) begin
      write_valid_q <= '0;
    end else begin
      write_valid_q <= granted_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (granted_q[sub]) begin
        result_t chosen;
        chosen = '0;
        for (int bank = 0; bank < BANKS; bank++) begin
          chosen = chosen | (grant_q[sub][bank] ? bank_retire_result[bank] : '0);
        end
        write_index_q[sub] <= chosen.seq[INDEX_W-1:0];
        write_address_q[sub] <= chosen.seq[INDEX_W-1:SUBARRAY_W];
        write_entry_q[sub] <= chosen.entry;
        write_entry_q[sub].bank <= BANK_W'(grant_source_q[sub]);
        write_chain_q[sub]   <= ht_retire_inner && chosen.entry.hit &&
            (chosen.entry.count != COUNT_W'(1));
      end
    end
  end

  // ==========================================================================
  // SUBARRAY RAMS
  // ==========================================================================
  logic        [SUBARRAYS-1:0]                    read_enable;
  ras_inject_t [SUBARRAYS-1:0]                    inject;
  logic        [SUBARRAYS-1:0]                    inject_taken;

  // The lowest subarray that writes in the cycle takes an armed flip
  always_comb begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      inject[sub] = ras_retire_inject;
      for (int lower = 0; lower < sub; lower++) begin
        if (write_valid_q[lower]) begin
          inject[sub] = '0;
        end
      end
    end
  end

  assign retire_ras_inject_taken = inject_taken != '0;
  logic [SUBARRAYS-1:0][   SUB_ADDR_W-1:0] read_address;
  logic [SUBARRAYS-1:0]                    read_valid;
  logic [SUBARRAYS-1:0][RETIRE_WORD_W-1:0] read_data;
  logic [SUBARRAYS-1:0]                    read_correctable;
  logic [SUBARRAYS-1:0]                    read_uncorrectable;

  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    ras_event_t scrub_event;

    rh_ram_1r1w #(
        .DATA_W(RETIRE_WORD_W),
        .DEPTH (RAM_DEPTH),
        .MEMORY(MEM_RETIRE)
    ) u_ram (
        .clk               (clk),
        .rst_n             (rst_n),
        .write_enable      (write_valid_q[sub]),
        .write_address     (RAM_ADDR_W'(write_address_q[sub])),
        .write_data        (RETIRE_WORD_W'(write_entry_q[sub])),
        .inject            (inject[sub]),
        .inject_taken      (inject_taken[sub]),
        .scrub             (ras_retire_scrub),
        .scrub_event       (scrub_event),
        .read_enable       (read_enable[sub]),
        .read_address      (RAM_ADDR_W'(read_address[sub])),
        .read_valid        (read_valid[sub]),
        .read_data         (read_data[sub]),
        .read_correctable  (read_correctable[sub]),
        .read_uncorrectable(read_uncorrectable[sub])
    );

    // Log the retirement index, whose low bits pick the subarray
    always_comb begin
      retire_ras_scrub_event[sub] = scrub_event;
      retire_ras_scrub_event[sub].address = 24'({scrub_event.address[SUB_ADDR_W-1:0],
                                                 SUBARRAY_W'(sub)});
    end
  end

  // ==========================================================================
  // READY FLAGS
  // ==========================================================================
  logic [RETIRE_DEPTH-1:0] done_q;
  logic [RETIRE_DEPTH-1:0] chain_q;
  logic [RETIRE_DEPTH-1:0] done_set;
  logic [RETIRE_DEPTH-1:0] done_clear;

  always_comb begin
    done_set = '0;
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (write_valid_q[sub]) begin
        done_set[write_index_q[sub]] = 1'b1;
      end
    end
  end

  // The flag is set as the RAM write lands, so a read of it starts a cycle
  // after the write and sees the new data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (ht_retire_flush) begin
      done_q <= '0;
    end else begin
      done_q <= (done_q & ~done_clear) | done_set;
    end
  end

  always_ff @(posedge clk) begin
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      if (write_valid_q[sub]) begin
        chain_q[write_index_q[sub]] <= write_chain_q[sub];
      end
    end
  end

  // ==========================================================================
  // RETIRE ISSUE
  // ==========================================================================
  // Up to four results leave a cycle in order. A result with a chain ends
  // its group, so the walk follows it before the next probe.
  logic [       INDEX_W:0] head_q;
  logic [       LANES-1:0] take;
  logic [      TAKE_W-1:0] take_count;
  logic                    skid_room;
  logic [SKID_COUNT_W-1:0] skid_count;
  logic                    issue_s1;
  logic                    issue_s2;
  logic [       LANES-1:0] lanes_s1;
  logic [       LANES-1:0] lanes_s2;
  logic [  SUBARRAY_W-1:0] base_s1;
  logic [  SUBARRAY_W-1:0] base_s2;

  assign skid_room = (SKID_COUNT_W'(issue_s1) + SKID_COUNT_W'(issue_s2) + skid_count) <
      SKID_COUNT_W'(SKID_DEPTH);

  // Flags of entry head + lane, read from copies of the flag vectors rotated
  // down by the lane. The head then selects them directly, which keeps the
  // head-plus-lane adder off the read enables.
  logic [LANES-1:0][RETIRE_DEPTH-1:0] done_rotated;
  logic [LANES-1:0][RETIRE_DEPTH-1:0] chain_rotated;
  logic [LANES-1:0]                   lane_done;
  logic [LANES-1:0]                   lane_chain;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int entry = 0; entry < RETIRE_DEPTH; entry++) begin
        done_rotated[lane][entry]  = done_q[(entry+lane)%RETIRE_DEPTH];
        chain_rotated[lane][entry] = chain_q[(entry+lane)%RETIRE_DEPTH];
      end
      lane_done[lane]  = done_rotated[lane][head_q[INDEX_W-1:0]];
      lane_chain[lane] = chain_rotated[lane][head_q[INDEX_W-1:0]];
    end
  end

  always_comb begin
    logic open;
    logic [INDEX_W-1:0] index;
    open = skid_room;
    take = '0;
    take_count = '0;
    done_clear = '0;
    read_enable = '0;
    read_address = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      index = head_q[INDEX_W-1:0] + INDEX_W'(lane);
      if (open && lane_done[lane]) begin
        take[lane] = 1'b1;
        take_count = take_count + 1'b1;
        done_clear[index] = 1'b1;
        read_enable[index[SUBARRAY_W-1:0]] = 1'b1;
        read_address[index[SUBARRAY_W-1:0]] = index[INDEX_W-1:SUBARRAY_W];
        open = !lane_chain[lane];
      end else begin
        open = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      issue_s1 <= 1'b0;
      issue_s2 <= 1'b0;
    end else if (ht_retire_flush) begin
      head_q   <= '0;
      issue_s1 <= 1'b0;
      issue_s2 <= 1'b0;
    end else begin
      head_q   <= head_q + (INDEX_W + 1)'(take_count);
      issue_s1 <= take[0];
      issue_s2 <= issue_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (take[0]) begin
      lanes_s1 <= take;
      base_s1  <= head_q[SUBARRAY_W-1:0];
    end
    if (issue_s1) begin
      lanes_s2 <= lanes_s1;
      base_s2  <= base_s1;
    end
  end

  assign retire_ht_head = head_q;

  // ==========================================================================
  // GROUP ASSEMBLY
  // ==========================================================================
  retire_group_t group_s2;
  logic          skid_parity_error;
  // verilator lint_off UNUSEDSIGNAL
  // Issue counts the groups in flight, so the skid always has room.
  logic          skid_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    logic [SUBARRAY_W-1:0] sub;
    group_s2.lane_valid = lanes_s2;
    for (int lane = 0; lane < LANES; lane++) begin
      sub = base_s2 + SUBARRAY_W'(lane);
      group_s2.lanes[lane] = retire_entry_t'(read_data[sub][RETIRE_ENTRY_W-1:0]);
    end
  end

  rh_table_fifo #(
      .WIDTH($bits(retire_group_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (ht_retire_flush),
      .push_valid  (issue_s2),
      .push_ready  (skid_push_ready),
      .push_data   (group_s2),
      .pop_valid   (retire_emit_valid),
      .pop_ready   (emit_retire_ready),
      .pop_data    (retire_emit_group),
      .count       (skid_count),
      .parity_error(skid_parity_error)
  );

  assign retire_ht_parity_error = skid_parity_error;
  assign retire_ht_busy = issue_s1 || issue_s2 || retire_emit_valid || (|write_valid_q);

  // ==========================================================================
  // ERRORS
  // ==========================================================================
  logic         [SUBARRAYS-1:0][SUB_ADDR_W-1:0] read_address_s1;
  logic         [SUBARRAYS-1:0][SUB_ADDR_W-1:0] read_address_s2;
  table_event_t [SUBARRAYS-1:0]                 event_next;

  always_ff @(posedge clk) begin
    read_address_s1 <= read_address;
    read_address_s2 <= read_address_s1;
  end

  always_comb begin
    event_next = '0;
    for (int sub = 0; sub < SUBARRAYS; sub++) begin
      event_next[sub].valid = read_valid[sub] && (read_correctable[sub] ||
                                                  read_uncorrectable[sub]);
      event_next[sub].kind = read_uncorrectable[sub] ? RAS_UNCORRECTABLE : RAS_CORRECTABLE;
      event_next[sub].memory = MEM_RETIRE;
      event_next[sub].address.index = CHUNK_W'({read_address_s2[sub], SUBARRAY_W'(sub)});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_ht_event <= '0;
    end else if (ht_retire_flush) begin
      retire_ht_event <= '0;
    end else begin
      retire_ht_event <= event_next;
    end
  end

endmodule
