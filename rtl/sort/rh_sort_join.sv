// Merge-join stage of the sort unit for SMJ passes.
module rh_sort_join
  import rh_pkg::*;
  import rh_sort_join_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 2048  // build rows replayed on chip
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // one-cycle pulse: abort, drop everything
    input logic start,  // one-cycle pulse: a join pass begins
    input join_e join_type,  // held from start to done
    input logic key1_enable,
    input logic a_valid,  // side A, the probe side, sorted
    output logic a_ready,
    input sort_rec_t [SORT_LANES-1:0] a_records,
    input logic [SORT_LANES-1:0] a_lane_valid,  // packed from lane 0
    input logic a_end,  // final beat of side A, may carry no record
    input logic b_valid,  // side B, the build side, sorted
    output logic b_ready,
    input sort_rec_t [SORT_LANES-1:0] b_records,
    input logic [SORT_LANES-1:0] b_lane_valid,
    input logic b_end,
    output logic b_rewind_valid,  // deliver side B again from b_rewind_index
    input logic b_rewind_ready,
    output logic [39:0] b_rewind_index,
    output logic [39:0] b_rewind_end,  // first record past the group
    output logic b_release,  // side B may read past the group
    output logic b_again,  // the group read now will be asked for again
    output logic out_valid,  // join output as write stream bytes
    input logic out_ready,
    output wr_bytes_t out_bytes,
    output logic done_valid,  // one-cycle pulse after the last out beat is taken
    output logic [63:0] done_rows_out,  // records written
    output logic done_poison,  // a consumed record carried poison, or a queue failed parity
    output logic order_error,  // a side is out of order or a queue failed parity, held to clear
    output logic corrected,  // a replayed build row was corrected
    output ras_event_t join_ras_event,
    input ras_scrub_t ras_join_scrub,
    output ras_event_t join_ras_scrub_event,
    input ras_inject_t ras_join_inject,
    output logic join_ras_inject_taken
);

  localparam int unsigned OUT_DEPTH = 8;

  logic clear;

  assign clear = start || flush;

  // ==========================================================================
  // SIDES
  // ==========================================================================
  logic      join_side_enable;
  logic      join_a_pop;
  logic      join_b_pop;
  logic      join_b_rewind;
  logic      join_b_drain;
  logic      a_join_head_valid;
  join_rec_t a_join_head;
  logic      a_join_next_valid;
  join_rec_t a_join_next;
  logic      a_join_after_valid;
  join_rec_t a_join_after;
  logic      a_join_drained;
  logic      b_join_head_valid;
  join_rec_t b_join_head;
  logic      b_join_next_valid;
  join_rec_t b_join_next;
  logic      b_join_after_valid;
  join_rec_t b_join_after;
  logic      b_join_drained;
  logic      a_order_error;
  logic      b_order_error;
  logic      a_beat_parity_error;
  logic      b_beat_parity_error;
  logic      a_window_parity_error;
  logic      b_window_parity_error;

  rh_sort_join_side u_side_a (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .join_side_clear              (clear),
      .join_side_enable             (join_side_enable),
      .key1_enable                  (key1_enable),
      .join_side_hold               (1'b0),
      .join_side_rewind             (1'b0),
      .join_side_drain              (1'b0),
      .in_valid                     (a_valid),
      .in_ready                     (a_ready),
      .in_records                   (a_records),
      .in_lane_valid                (a_lane_valid),
      .in_end                       (a_end),
      .join_side_pop                (join_a_pop),
      .side_join_head_valid         (a_join_head_valid),
      .side_join_head               (a_join_head),
      .side_join_next_valid         (a_join_next_valid),
      .side_join_next               (a_join_next),
      .side_join_after_valid        (a_join_after_valid),
      .side_join_after              (a_join_after),
      .side_join_drained            (a_join_drained),
      .side_join_order_error        (a_order_error),
      .side_join_beat_parity_error  (a_beat_parity_error),
      .side_join_window_parity_error(a_window_parity_error)
  );

  rh_sort_join_side u_side_b (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .join_side_clear              (clear),
      .join_side_enable             (join_side_enable),
      .key1_enable                  (key1_enable),
      .join_side_hold               (b_rewind_valid),
      .join_side_rewind             (join_b_rewind),
      .join_side_drain              (join_b_drain),
      .in_valid                     (b_valid),
      .in_ready                     (b_ready),
      .in_records                   (b_records),
      .in_lane_valid                (b_lane_valid),
      .in_end                       (b_end),
      .join_side_pop                (join_b_pop),
      .side_join_head_valid         (b_join_head_valid),
      .side_join_head               (b_join_head),
      .side_join_next_valid         (b_join_next_valid),
      .side_join_next               (b_join_next),
      .side_join_after_valid        (b_join_after_valid),
      .side_join_after              (b_join_after),
      .side_join_drained            (b_join_drained),
      .side_join_order_error        (b_order_error),
      .side_join_beat_parity_error  (b_beat_parity_error),
      .side_join_window_parity_error(b_window_parity_error)
  );

  // ==========================================================================
  // CORE
  // ==========================================================================
  logic         join_pack_valid;
  join_result_t join_pack_result;
  logic         pack_join_taken;
  logic         join_pack_finish;
  logic         pack_join_closed;
  logic         join_buffer_uncorrectable;
  ras_event_t   core_ras_event;

  rh_sort_join_core #(
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .OUT_DEPTH   (OUT_DEPTH)
  ) u_core (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .start                    (start),
      .join_type                (join_type),
      .a_join_head_valid        (a_join_head_valid),
      .a_join_head              (a_join_head),
      .a_join_next_valid        (a_join_next_valid),
      .a_join_next              (a_join_next),
      .a_join_after_valid       (a_join_after_valid),
      .a_join_after             (a_join_after),
      .b_join_head_valid        (b_join_head_valid),
      .b_join_head              (b_join_head),
      .b_join_next_valid        (b_join_next_valid),
      .b_join_next              (b_join_next),
      .b_join_after_valid       (b_join_after_valid),
      .b_join_after             (b_join_after),
      .join_side_enable         (join_side_enable),
      .join_a_pop               (join_a_pop),
      .join_b_pop               (join_b_pop),
      .join_b_rewind            (join_b_rewind),
      .join_b_drain             (join_b_drain),
      .b_join_drained           (b_join_drained),
      .b_rewind_valid           (b_rewind_valid),
      .b_rewind_ready           (b_rewind_ready),
      .b_rewind_index           (b_rewind_index),
      .b_rewind_end             (b_rewind_end),
      .b_release                (b_release),
      .b_again                  (b_again),
      .join_pack_valid          (join_pack_valid),
      .join_pack_result         (join_pack_result),
      .pack_join_taken          (pack_join_taken),
      .join_pack_finish         (join_pack_finish),
      .pack_join_closed         (pack_join_closed),
      .join_buffer_uncorrectable(join_buffer_uncorrectable),
      .join_ras_event           (core_ras_event),
      .ras_join_scrub           (ras_join_scrub),
      .join_ras_scrub_event     (join_ras_scrub_event),
      .ras_join_inject          (ras_join_inject),
      .join_ras_inject_taken    (join_ras_inject_taken),
      .done_valid               (done_valid)
  );

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  logic join_pack_stop;
  logic pack_join_parity_error;

  rh_sort_join_pack #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_pack (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .clear                 (clear),
      .join_type             (join_type),
      .join_pack_valid       (join_pack_valid),
      .join_pack_result      (join_pack_result),
      .pack_join_taken       (pack_join_taken),
      .join_pack_finish      (join_pack_finish),
      .pack_join_closed      (pack_join_closed),
      .join_pack_stop        (join_pack_stop),
      .pack_join_parity_error(pack_join_parity_error),
      .out_valid             (out_valid),
      .out_ready             (out_ready),
      .out_bytes             (out_bytes),
      .pack_rows_out         (done_rows_out)
  );

  // ==========================================================================
  // QUEUE PARITY
  // ==========================================================================
  // A parity error fails the pass: the sort unit sees an order error with
  // poison, and the packer sends nothing more, so a result of a damaged entry
  // never leaves. Each queue reports its first error of a pass.
  logic [JOIN_FIFOS-1:0] parity_found;
  logic [JOIN_FIFOS-1:0] parity_new;
  logic [JOIN_FIFOS-1:0] parity_seen_q;
  logic [JOIN_FIFOS-1:0] parity_pending_q;
  logic [JOIN_FIFOS-1:0] parity_sent;
  logic                  parity_failed_q;

  always_comb begin
    parity_found = '0;
    parity_found[JOIN_FIFO_A_BEATS] = a_beat_parity_error;
    parity_found[JOIN_FIFO_B_BEATS] = b_beat_parity_error;
    parity_found[JOIN_FIFO_A_WINDOW] = a_window_parity_error;
    parity_found[JOIN_FIFO_B_WINDOW] = b_window_parity_error;
    parity_found[JOIN_FIFO_RESULTS] = pack_join_parity_error;
  end

  assign parity_new = parity_found & ~parity_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_seen_q   <= '0;
      parity_failed_q <= 1'b0;
    end else if (clear) begin
      parity_seen_q   <= '0;
      parity_failed_q <= 1'b0;
    end else begin
      parity_seen_q   <= parity_seen_q | parity_found;
      parity_failed_q <= parity_failed_q || (|parity_found);
    end
  end

  assign join_pack_stop = parity_failed_q;

  // RAS EVENTS
  // Found errors wait while the group buffer reports, and leave lowest FIFO
  // number first, one a cycle. A flush does not drop them.
  ras_event_t parity_event;

  always_comb begin
    parity_sent = '0;
    parity_event = '0;
    parity_event.kind = RAS_PARITY;
    parity_event.unit = UNIT_SORT;
    parity_event.memory = MEM_FIFO;
    for (int fifo = JOIN_FIFOS - 1; fifo >= 0; fifo--) begin
      if (parity_pending_q[fifo]) begin
        parity_event.valid = 1'b1;
        parity_event.address = 24'(JOIN_FIFO_BASE + fifo);
        parity_sent = JOIN_FIFOS'(1) << fifo;
      end
    end
    if (core_ras_event.valid) begin
      parity_sent = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_pending_q <= '0;
    end else begin
      parity_pending_q <= (parity_pending_q & ~parity_sent) | parity_new;
    end
  end

  assign join_ras_event = core_ras_event.valid ? core_ras_event : parity_event;

  // ==========================================================================
  // POISON
  // ==========================================================================
  // Taken at the input, so a record dropped by a rewind and delivered again
  // counts once in effect.
  logic a_poison_taken;
  logic b_poison_taken;
  logic poison_q;

  always_comb begin
    a_poison_taken = 1'b0;
    b_poison_taken = 1'b0;
    for (int unsigned lane = 0; lane < SORT_LANES; lane++) begin
      a_poison_taken |= a_lane_valid[lane] && a_records[lane].poison;
      b_poison_taken |= b_lane_valid[lane] && b_records[lane].poison;
    end
    a_poison_taken &= a_valid && a_ready;
    b_poison_taken &= b_valid && b_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= 1'b0;
    end else if (clear) begin
      poison_q <= 1'b0;
    end else if (a_poison_taken || b_poison_taken || join_buffer_uncorrectable ||
                 (|parity_found)) begin
      poison_q <= 1'b1;
    end
  end

  assign done_poison = poison_q;
  assign order_error = a_order_error || b_order_error || parity_failed_q;

  // Corrected replay reads, for FLAGS
  assign corrected   = core_ras_event.valid && (core_ras_event.kind == RAS_CORRECTABLE);

  // Side A never drains, its end always reaches the core
  logic unused_side_a;
  assign unused_side_a = a_join_drained;

endmodule
