// Result queue and packing of join results into write stream beats.
module rh_sort_join_pack
  import rh_pkg::*;
  import rh_sort_join_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH = 8,
    localparam int unsigned COUNT_W   = $clog2(OUT_DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  join_e               join_type,
    input  logic                join_pack_valid,
    input  join_result_t        join_pack_result,
    output logic                pack_join_taken,
    input  logic                join_pack_finish,
    output logic                pack_join_closed,
    input  logic                join_pack_stop,          // a join queue failed parity
    output logic                pack_join_parity_error,  // the result taken failed parity
    output logic                out_valid,
    input  logic                out_ready,
    output wr_bytes_t           out_bytes,
    output logic         [63:0] pack_rows_out
);

  localparam int unsigned POINTER_W = $clog2(OUT_DEPTH);
  localparam int unsigned WORDS = LINE_BYTES / 8;
  localparam int unsigned SLOT_W = $clog2(WORDS + 1);
  localparam int unsigned HALF_W = 32;

  if ((OUT_DEPTH & (OUT_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("rh_sort_join_pack: OUT_DEPTH must be a power of two");
  end

  // ==========================================================================
  // RESULT QUEUE
  // ==========================================================================
  // Never full on a push: the core issues a result only against a free entry.
  join_result_t [OUT_DEPTH-1:0] queue_q;
  logic         [OUT_DEPTH-1:0] queue_parity_q;
  logic                         result_parity;
  logic                         head_parity;
  logic         [POINTER_W-1:0] write_pointer_q;
  logic         [POINTER_W-1:0] read_pointer_q;
  logic         [  COUNT_W-1:0] count_q;
  logic                         queue_valid;
  join_result_t                 queue_head;
  logic                         take;

  // Both row identifiers come from flops: the core's result stage and the
  // group buffer's read register.
  assign result_parity = ^join_pack_result;

  for (genvar slot = 0; slot < OUT_DEPTH; slot++) begin : g_queue
    always_ff @(posedge clk) begin
      if (join_pack_valid && (write_pointer_q == POINTER_W'(slot))) begin
        queue_q[slot]        <= join_pack_result;
        queue_parity_q[slot] <= result_parity;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else if (clear) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (join_pack_valid) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (take) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (join_pack_valid != take) begin
        count_q <= join_pack_valid ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign queue_valid     = (count_q != '0);
  assign queue_head      = queue_q[read_pointer_q];
  assign head_parity     = queue_parity_q[read_pointer_q];
  assign pack_join_taken = take;

  // RESULT PARITY
  // Checked on the pop and registered. The damaged result sits in the line
  // being assembled by then, and the stop keeps that line from being sent.
  logic parity_error_q;
  logic stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= !clear && take && (^{head_parity, queue_head});
    end
  end

  assign stop = join_pack_stop || parity_error_q;
  assign pack_join_parity_error = parity_error_q;

  // ==========================================================================
  // LINE ASSEMBLY
  // ==========================================================================
  // A full line waits for the next result or the end of the output, so the
  // last data beat carries last and no empty beat follows it.
  logic                    is_inner;
  logic [SLOT_W-1:0]       capacity;
  logic [SLOT_W-1:0]       slots_q;
  logic [ WORDS-1:0][63:0] line_q;
  logic                    line_full;
  logic                    out_free;
  logic                    send_line;
  logic                    send_final;
  logic                    final_sent_q;
  logic [SLOT_W-1:0]       write_slot;
  logic [SLOT_W-1:0]       sent_slots;

  assign is_inner   = (join_type == JOIN_INNER);
  assign capacity   = is_inner ? SLOT_W'(WORDS / 2) : SLOT_W'(WORDS);
  assign line_full  = (slots_q == capacity);
  assign out_free   = !out_valid || out_ready;
  assign take       = queue_valid && (!line_full || out_free) && !stop;
  assign send_line  = take && line_full;
  assign send_final = join_pack_finish && !queue_valid && !final_sent_q && out_free && !stop;
  assign write_slot = send_line ? '0 : slots_q;

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    logic probe_here;
    logic build_here;

    assign probe_here = is_inner ? (SLOT_W'(word) == {write_slot[SLOT_W-2:0], 1'b0}) :
        (SLOT_W'(word) == write_slot);
    assign build_here = is_inner && (SLOT_W'(word) == {write_slot[SLOT_W-2:0], 1'b1});

    always_ff @(posedge clk) begin
      if (take && probe_here) begin
        line_q[word] <= queue_head.probe_rowid;
      end else if (take && build_here) begin
        line_q[word] <= queue_head.build_rowid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q      <= '0;
      final_sent_q <= 1'b0;
    end else if (clear) begin
      slots_q      <= '0;
      final_sent_q <= 1'b0;
    end else begin
      if (take) begin
        slots_q <= write_slot + 1'b1;
      end else if (send_final) begin
        slots_q <= '0;
      end
      if (send_final) begin
        final_sent_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // OUTPUT REGISTER
  // ==========================================================================
  assign sent_slots = send_final ? slots_q : capacity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (clear) begin
      out_valid <= 1'b0;
    end else if (send_line || send_final) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_line || send_final) begin
      out_bytes.data <= line_q;
      out_bytes.count <= is_inner ? WR_COUNT_W'({sent_slots, 4'b0}) :
          WR_COUNT_W'({sent_slots, 3'b0});
      out_bytes.last <= send_final;
    end
  end

  assign pack_join_closed = out_valid && out_ready && out_bytes.last;

  // ==========================================================================
  // RECORD COUNT
  // ==========================================================================
  // Split in halves with a registered carry. The count is read at done, at
  // least three cycles after the last result was taken.
  logic [HALF_W-1:0] rows_low_q;
  logic [HALF_W-1:0] rows_high_q;
  logic              rows_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_low_q   <= '0;
      rows_high_q  <= '0;
      rows_carry_q <= 1'b0;
    end else if (clear) begin
      rows_low_q   <= '0;
      rows_high_q  <= '0;
      rows_carry_q <= 1'b0;
    end else begin
      if (take) begin
        rows_low_q <= rows_low_q + 1'b1;
      end
      rows_carry_q <= take && (rows_low_q == '1);
      rows_high_q  <= rows_high_q + HALF_W'(rows_carry_q);
    end
  end

  assign pack_rows_out = {rows_high_q, rows_low_q};

endmodule
