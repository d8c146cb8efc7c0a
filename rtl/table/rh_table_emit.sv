// Join record packing and overflow chain walk in front of the write engine.
module rh_table_emit
  import rh_pkg::*;
  import rh_table_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ht_emit_flush,
    input  join_e                       ht_emit_join,
    input  logic                        retire_emit_valid,
    output logic                        emit_retire_ready,
    input  retire_group_t               retire_emit_group,
    output logic                        emit_walk_read,
    output logic          [ BANK_W-1:0] emit_walk_bank,
    output logic          [CHUNK_W-1:0] emit_walk_address,
    input  logic                        walk_emit_valid,
    input  chunk_t                      walk_emit_chunk,
    input  logic                        ht_emit_finish,
    output logic                        emit_ht_idle,
    output logic                        emit_ht_empty,
    output logic                        emit_ht_last_pushed,
    output logic          [        2:0] emit_ht_records,
    output logic                        emit_ht_parity_error,
    output logic                        ht_wr_valid,
    input  logic                        wr_ht_ready,
    output wr_bytes_t                   ht_wr_bytes
);

  localparam int unsigned OUT_DEPTH = 3;  // two beats and the staged one
  localparam int unsigned RECORD_BITS = 128;
  localparam int unsigned ROWID_BITS = 64;
  localparam int unsigned RANK_W = $clog2(LANES + 1);

  typedef enum logic [1:0] {
    WALK_IDLE  = 2'd0,
    WALK_READ  = 2'd1,  // chunk read in flight
    WALK_HOLD  = 2'd2,  // chunk held until the output takes it
    WALK_START = 2'd3   // first chunk read goes out
  } walk_e;

  // ==========================================================================
  // OUTPUT QUEUE
  // ==========================================================================
  // Beats pass a register before the queue, so that the queue's parity is
  // taken from flops rather than from the end of the group decode. The queue
  // keeps room for the staged beat.
  logic                                out_push;
  logic                                out_ready;
  wr_bytes_t                           out_beat;
  logic                                stage_valid_q;
  wr_bytes_t                           stage_beat_q;
  logic                                unused_push_ready;
  logic      [$clog2(OUT_DEPTH+1)-1:0] out_count;

  assign out_ready = ({1'b0, out_count} + ($bits(out_count) + 1)'(stage_valid_q)) <
      ($bits(out_count) + 1)'(OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (ht_emit_flush) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= out_push;
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      stage_beat_q <= out_beat;
    end
  end

  rh_table_fifo #(
      .WIDTH($bits(wr_bytes_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (ht_emit_flush),
      .push_valid  (stage_valid_q),
      .push_ready  (unused_push_ready),
      .push_data   (stage_beat_q),
      .pop_valid   (ht_wr_valid),
      .pop_ready   (wr_ht_ready),
      .pop_data    (ht_wr_bytes),
      .count       (out_count),
      .parity_error(emit_ht_parity_error)
  );

  assign emit_ht_empty = (out_count == '0) && !stage_valid_q;

  // ==========================================================================
  // GROUP RECORDS
  // ==========================================================================
  logic          [ LANES-1:0]             lane_emit;
  logic          [ LANES-1:0][RANK_W-1:0] lane_rank;
  logic          [RANK_W-1:0]             group_records;
  wr_bytes_t                              group_beat;
  logic                                   group_walk;
  // verilator lint_off UNUSEDSIGNAL
  // The walk needs the bank, head, count and probe row of its lane only.
  retire_entry_t                          walk_lane;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    group_records = '0;
    group_walk = 1'b0;
    walk_lane = retire_emit_group.lanes[0];
    for (int lane = 0; lane < LANES; lane++) begin
      retire_entry_t entry;
      entry = retire_emit_group.lanes[lane];
      if (ht_emit_join == JOIN_ANTI) begin
        lane_emit[lane] = retire_emit_group.lane_valid[lane] && !entry.hit;
      end else begin
        lane_emit[lane] = retire_emit_group.lane_valid[lane] && entry.hit;
      end
      lane_rank[lane] = group_records;
      group_records   = group_records + RANK_W'(lane_emit[lane]);
      if (lane_emit[lane] && (ht_emit_join == JOIN_INNER) && (entry.count != COUNT_W'(1))) begin
        group_walk = 1'b1;
        walk_lane  = entry;
      end
    end
  end

  always_comb begin
    group_beat = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_emit[lane] && (lane_rank[lane] == RANK_W'(slot))) begin
          if (ht_emit_join == JOIN_INNER) begin
            group_beat.data[slot*RECORD_BITS+:RECORD_BITS] = {
              retire_emit_group.lanes[lane].build_rowid, retire_emit_group.lanes[lane].probe_rowid
            };
          end else begin
            group_beat.data[slot*ROWID_BITS+:ROWID_BITS] =
                retire_emit_group.lanes[lane].probe_rowid;
          end
        end
      end
    end
    group_beat.count = (ht_emit_join == JOIN_INNER) ?
        WR_COUNT_W'(group_records) << 4 : WR_COUNT_W'(group_records) << 3;
  end

  // ==========================================================================
  // CHAIN WALK
  // ==========================================================================
  walk_e                   walk_state_q;
  logic      [COUNT_W-1:0] walk_remaining_q;  // chained rows still to emit
  logic      [ BANK_W-1:0] walk_bank_q;
  rowid_t                  walk_probe_q;
  logic      [CHUNK_W-1:0] walk_head_q;
  // verilator lint_off UNUSEDSIGNAL
  // Reserved chunk bits
  chunk_t                  walk_chunk_q;
  // verilator lint_on UNUSEDSIGNAL
  logic      [COUNT_W-1:0] chunk_rows;
  wr_bytes_t               chunk_beat;
  logic                    chunk_push;
  logic                    group_take;

  assign chunk_rows = (walk_remaining_q > COUNT_W'(CHUNK_ROWS)) ?
      COUNT_W'(CHUNK_ROWS) : walk_remaining_q;

  always_comb begin
    chunk_beat = '0;
    for (int slot = 0; slot < CHUNK_ROWS; slot++) begin
      if (COUNT_W'(slot) < chunk_rows) begin
        chunk_beat.data[slot*RECORD_BITS+:RECORD_BITS] = {walk_chunk_q.rowids[slot], walk_probe_q};
      end
    end
    chunk_beat.count = WR_COUNT_W'(chunk_rows) << 4;
  end

  assign chunk_push = (walk_state_q == WALK_HOLD) && out_ready;
  assign group_take = (walk_state_q == WALK_IDLE) && retire_emit_valid && out_ready &&
      !ht_emit_finish;
  assign emit_retire_ready = group_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
    end else if (ht_emit_flush) begin
      walk_state_q <= WALK_IDLE;
    end else begin
      case (walk_state_q)
        WALK_IDLE: begin
          if (group_take && group_walk) begin
            walk_state_q <= WALK_START;
          end
        end
        WALK_START: begin
          walk_state_q <= WALK_READ;
        end
        WALK_READ: begin
          if (walk_emit_valid) begin
            walk_state_q <= WALK_HOLD;
          end
        end
        WALK_HOLD: begin
          if (chunk_push) begin
            walk_state_q <= (walk_remaining_q > COUNT_W'(CHUNK_ROWS)) ? WALK_READ : WALK_IDLE;
          end
        end
        default: walk_state_q <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (group_take && group_walk) begin
      walk_remaining_q <= walk_lane.count - 1'b1;
      walk_bank_q      <= walk_lane.bank;
      walk_head_q      <= walk_lane.head;
      walk_probe_q     <= walk_lane.probe_rowid;
    end else if (chunk_push) begin
      walk_remaining_q <= walk_remaining_q - chunk_rows;
    end
    if ((walk_state_q == WALK_READ) && walk_emit_valid) begin
      walk_chunk_q <= walk_emit_chunk;
    end
  end

  // The first read goes to the entry's head a cycle after the group is taken,
  // which keeps the group decode off the bank's write arbitration. Later reads
  // follow the held chunk.
  assign emit_walk_read = (walk_state_q == WALK_START) ||
      (chunk_push && (walk_remaining_q > COUNT_W'(CHUNK_ROWS)));
  assign emit_walk_bank = walk_bank_q;
  assign emit_walk_address = (walk_state_q == WALK_START) ? walk_head_q : walk_chunk_q.next;

  // ==========================================================================
  // OUTPUT SELECT
  // ==========================================================================
  always_comb begin
    out_push = 1'b0;
    out_beat = group_beat;
    emit_ht_records = '0;
    emit_ht_last_pushed = 1'b0;
    if (chunk_push) begin
      out_push = 1'b1;
      out_beat = chunk_beat;
      emit_ht_records = 3'(chunk_rows);
    end else if (group_take && (group_records != '0)) begin
      out_push = 1'b1;
      emit_ht_records = 3'(group_records);
    end else if (ht_emit_finish && (walk_state_q == WALK_IDLE) && out_ready) begin
      out_push = 1'b1;
      out_beat = '0;
      out_beat.last = 1'b1;
      emit_ht_last_pushed = 1'b1;
    end
  end

  assign emit_ht_idle = (walk_state_q == WALK_IDLE) && !retire_emit_valid;

endmodule
