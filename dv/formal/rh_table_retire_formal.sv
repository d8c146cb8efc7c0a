// Formal harness of the retirement buffer's order, with the subarray RAMs cut out.
module rh_table_retire_formal
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter  int unsigned BANKS        = 4,
    parameter  int unsigned RETIRE_DEPTH = 16,
    localparam int unsigned INDEX_W      = $clog2(RETIRE_DEPTH)
) (
    input logic                   clk,
    input logic                   reset_request,
    input logic                   ht_retire_flush,
    input logic                   ht_retire_inner,
    input logic       [BANKS-1:0] bank_retire_valid,
    input result_t    [BANKS-1:0] bank_retire_result,
    input logic       [BANKS-1:0] bank_retire_next_valid,
    input subarray_t  [BANKS-1:0] bank_retire_next_subarray,
    input logic                   emit_retire_ready,
    input ras_scrub_t             ras_retire_scrub
);

  localparam int unsigned TOTAL_W = 8;

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // UNIT
  logic          [    BANKS-1:0] retire_bank_ready;
  logic          [    INDEX_W:0] retire_ht_head;
  logic                          retire_ht_busy;
  logic                          retire_emit_valid;
  retire_group_t                 retire_emit_group;
  table_event_t  [SUBARRAYS-1:0] retire_ht_event;
  ras_event_t    [SUBARRAYS-1:0] retire_ras_scrub_event;
  logic                          retire_ht_parity_error;

  rh_table_retire #(
      .BANKS       (BANKS),
      .RETIRE_DEPTH(RETIRE_DEPTH)
  ) u_retire (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ht_retire_flush       (ht_retire_flush),
      .ht_retire_inner       (ht_retire_inner),
      .bank_retire_valid     (bank_retire_valid),
      .retire_bank_ready     (retire_bank_ready),
      .bank_retire_result    (bank_retire_result),
      .bank_retire_next_valid(bank_retire_next_valid),
      .bank_retire_next_subarray(bank_retire_next_subarray),
      .retire_ht_head        (retire_ht_head),
      .retire_ht_busy        (retire_ht_busy),
      .retire_emit_valid     (retire_emit_valid),
      .emit_retire_ready     (emit_retire_ready),
      .retire_emit_group     (retire_emit_group),
      .retire_ht_event       (retire_ht_event),
      .ras_retire_scrub      (ras_retire_scrub),
      .retire_ras_scrub_event(retire_ras_scrub_event),
      .ras_retire_inject     ('0),
      .retire_ras_inject_taken(),
      .retire_ht_parity_error(retire_ht_parity_error)
  );

  // RESULTS
  // A bank holds its result until it is taken, and a retirement index has one result at a time,
  // as the hash table's own accounting keeps it.
  logic [RETIRE_DEPTH-1:0]              written_q;  // result taken and not yet retired
  logic [RETIRE_DEPTH-1:0]              written_set;
  logic [RETIRE_DEPTH-1:0]              retired;
  logic [       BANKS-1:0][INDEX_W-1:0] offered_index;

  always_comb begin
    written_set = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      offered_index[bank] = bank_retire_result[bank].seq[INDEX_W-1:0];
      if (bank_retire_valid[bank] && retire_bank_ready[bank]) begin
        written_set[offered_index[bank]] = 1'b1;
      end
    end
  end

  // A bank tells a cycle ahead whether it will present a result and in which subarray, unless
  // the unit is flushed in between.
  logic announced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced_q <= 1'b0;
    end else begin
      announced_q <= !ht_retire_flush;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic      stalled_q;
    result_t   result_q;
    logic      next_valid_q;
    subarray_t next_subarray_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= bank_retire_valid[bank] && !retire_bank_ready[bank] && !ht_retire_flush;
      end
    end

    always_ff @(posedge clk) begin
      result_q        <= bank_retire_result[bank];
      next_valid_q    <= bank_retire_next_valid[bank];
      next_subarray_q <= bank_retire_next_subarray[bank];
    end

    assume property (@(posedge clk) !rst_n || !announced_q
        || (bank_retire_valid[bank] == next_valid_q));

    assume property (@(posedge clk) !rst_n || !announced_q || !next_valid_q
        || (bank_retire_result[bank].seq[SUBARRAY_W-1:0] == next_subarray_q));

    assume property (@(posedge clk) !stalled_q || ht_retire_flush
        || (bank_retire_valid[bank] && bank_retire_result[bank] == result_q));

    assume property (@(posedge clk) !bank_retire_valid[bank] || !written_q[offered_index[bank]]);

    assume property (@(posedge clk) !ht_retire_flush || !bank_retire_valid[bank]);

    for (genvar other = bank + 1; other < BANKS; other++) begin : g_other
      assume property (@(posedge clk) !bank_retire_valid[bank] || !bank_retire_valid[other]
          || offered_index[bank] != offered_index[other]);
    end
  end

  // RETIREMENT
  logic [TOTAL_W-1:0] retired_q;  // entries retired since reset or flush
  logic [TOTAL_W-1:0] retired_count;
  logic [TOTAL_W-1:0] emitted_q;
  logic [TOTAL_W-1:0] emitted_count;

  always_comb begin
    retired = '0;
    retired_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (u_retire.take[lane]) begin
        retired[INDEX_W'(u_retire.head_q[INDEX_W-1:0]+INDEX_W'(lane))] = 1'b1;
        retired_count = retired_count + 1'b1;
      end
    end
    emitted_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      emitted_count = emitted_count + TOTAL_W'(retire_emit_group.lane_valid[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      retired_q <= '0;
      emitted_q <= '0;
    end else if (ht_retire_flush) begin
      written_q <= '0;
      retired_q <= '0;
      emitted_q <= '0;
    end else begin
      written_q <= (written_q & ~retired) | written_set;
      retired_q <= retired_q + retired_count;
      emitted_q <= emitted_q + ((retire_emit_valid && emit_retire_ready) ? emitted_count : '0);
    end
  end

  // PROPERTIES
  // Lane l of a retire takes entry head + l, where head counts every entry retired before, so
  // entries leave in probe order and only once their result is in.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [INDEX_W-1:0] index;

    assign index = INDEX_W'(retired_q) + INDEX_W'(lane);

    a_take_in_order :
    assert property (@(posedge clk) !rst_n || !u_retire.take[lane]
        || (u_retire.head_q[INDEX_W-1:0] + INDEX_W'(lane) == index && written_q[index]
            && u_retire.done_q[index]));

    if (lane > 0) begin : g_prefix
      a_take_prefix :
      assert property (@(posedge clk) !rst_n || !u_retire.take[lane] || u_retire.take[lane-1]);

      a_emit_prefix :
      assert property (@(posedge clk) !rst_n || !retire_emit_valid
          || !retire_emit_group.lane_valid[lane] || retire_emit_group.lane_valid[lane-1]);
    end
  end

  a_skid_room :
  assert property (@(posedge clk) !rst_n || !u_retire.issue_s2 || u_retire.skid_push_ready);

  // Invariants for the induction
  a_head_count :
  assert property (@(posedge clk) !rst_n || u_retire.head_q[INDEX_W-1:0] == INDEX_W'(retired_q));

  localparam int unsigned GROUP_W = $bits(retire_group_t);
  localparam int unsigned SKID_DEPTH = 4;

  function automatic logic prefix(input logic [LANES-1:0] lane_valid);
    return (lane_valid & (lane_valid + 1'b1)) == '0;
  endfunction

  function automatic logic [TOTAL_W-1:0] lanes_of(input logic [LANES-1:0] lane_valid);
    lanes_of = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes_of = lanes_of + TOTAL_W'(lane_valid[lane]);
    end
  endfunction

  logic [TOTAL_W-1:0] in_flight;
  logic               flight_prefix;

  always_comb begin
    logic [LANES-1:0] lane_valid;
    in_flight = (u_retire.issue_s1 ? lanes_of(u_retire.lanes_s1) : '0) +
        (u_retire.issue_s2 ? lanes_of(u_retire.lanes_s2) : '0);
    flight_prefix = (!u_retire.issue_s1 || prefix(u_retire.lanes_s1)) &&
        (!u_retire.issue_s2 || prefix(u_retire.lanes_s2));
    for (int slot = 0; slot < SKID_DEPTH; slot++) begin
      lane_valid = u_retire.u_skid.entries_q[slot][GROUP_W-1-:LANES];
      if (2'(slot - u_retire.u_skid.read_index_q) < u_retire.u_skid.count_q) begin
        in_flight = in_flight + lanes_of(lane_valid);
        flight_prefix = flight_prefix && prefix(lane_valid);
      end
    end
  end

  // Every retired entry leaves in exactly one emitted lane
  a_lanes_counted :
  assert property (@(posedge clk) !rst_n || emitted_q + in_flight == retired_q);

  a_lanes_prefix :
  assert property (@(posedge clk) !rst_n || flight_prefix);

  a_skid_pointers :
  assert property (@(posedge clk) !rst_n || (u_retire.u_skid.count_q <= 3'(SKID_DEPTH)
      && 3'(u_retire.issue_s1) + 3'(u_retire.issue_s2) + u_retire.u_skid.count_q
         <= 3'(SKID_DEPTH)
      && 2'(u_retire.u_skid.write_index_q - u_retire.u_skid.read_index_q)
         == 2'(u_retire.u_skid.count_q)));

  a_done_written :
  assert property (@(posedge clk) !rst_n || (u_retire.done_q & ~written_q) == '0);

endmodule
