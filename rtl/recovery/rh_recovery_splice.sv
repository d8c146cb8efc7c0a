// Joins the write streams of consecutive recovery jobs into one byte stream.
module rh_recovery_splice
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Recovery controller
    input logic                      rcv_splice_track,  // recovery running
    input logic                      rcv_splice_clear,
    input logic [NUM_WR_STREAMS-1:0] rcv_splice_arm,

    // Execution units
    input  logic      [NUM_WR_STREAMS-1:0] unit_splice_valid,
    output logic      [NUM_WR_STREAMS-1:0] splice_unit_ready,
    input  wr_bytes_t [NUM_WR_STREAMS-1:0] unit_splice_bytes,

    // Write engine
    output logic      [NUM_WR_STREAMS-1:0] splice_wr_valid,
    input  logic      [NUM_WR_STREAMS-1:0] wr_splice_ready,
    output wr_bytes_t [NUM_WR_STREAMS-1:0] splice_wr_bytes
);

  localparam int unsigned COUNT_W = $bits(unit_splice_bytes[0].count);

  // A stream opens on a line boundary, so a job that appends where the last
  // one ended reopens at the line that holds the end. That line's bytes are
  // kept here and sent again first, which rewrites them with the same values
  // and puts the new bytes right after them.
  for (genvar stream = 0; stream < NUM_WR_STREAMS; stream++) begin : g_stream
    line_t                     tail_q;
    logic  [LINE_OFFSET_W-1:0] fill_q;
    logic                      armed_q;
    logic                      held_q;  // fill_q is not zero
    logic                      prefix;
    logic                      take;
    line_t                     masked;
    logic  [ 2*AXI_DATA_W-1:0] shifted;
    logic  [LINE_OFFSET_W+1:0] fill_sum;

    assign prefix = armed_q && rcv_splice_track && held_q;
    assign take   = splice_wr_valid[stream] && wr_splice_ready[stream];

    // Output mux
    always_comb begin
      splice_wr_valid[stream]   = prefix || unit_splice_valid[stream];
      splice_wr_bytes[stream]   = unit_splice_bytes[stream];
      splice_unit_ready[stream] = !prefix && wr_splice_ready[stream];
      if (prefix) begin
        splice_wr_bytes[stream].data  = tail_q;
        splice_wr_bytes[stream].count = COUNT_W'(fill_q);
        splice_wr_bytes[stream].last  = 1'b0;
      end
    end

    // Line tail of the bytes written so far
    always_comb begin
      for (int lane = 0; lane < LINE_BYTES; lane++) begin
        masked[lane*8+:8] = (COUNT_W'(lane) < unit_splice_bytes[stream].count)
                          ? unit_splice_bytes[stream].data[lane*8+:8] : 8'd0;
      end
      shifted = {{AXI_DATA_W{1'b0}}, masked} << {fill_q, 3'b000};
      fill_sum = (LINE_OFFSET_W + 2)'(fill_q) + (LINE_OFFSET_W + 2)'(unit_splice_bytes[stream].count);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q  <= '0;
        fill_q  <= '0;
        held_q  <= 1'b0;
        armed_q <= 1'b0;
      end else if (rcv_splice_clear) begin
        tail_q  <= '0;
        fill_q  <= '0;
        held_q  <= 1'b0;
        armed_q <= 1'b0;
      end else if (rcv_splice_arm[stream]) begin
        armed_q <= 1'b1;
      end else if (!rcv_splice_track) begin
        armed_q <= 1'b0;
      end else if (take) begin
        armed_q <= 1'b0;
        if (!prefix) begin
          fill_q <= fill_sum[LINE_OFFSET_W-1:0];
          held_q <= fill_sum[LINE_OFFSET_W-1:0] != '0;
          if (fill_sum[LINE_OFFSET_W]) begin
            tail_q <= shifted[2*AXI_DATA_W-1:AXI_DATA_W];
          end else begin
            tail_q <= tail_q | shifted[AXI_DATA_W-1:0];
          end
        end
      end
    end
  end

endmodule
