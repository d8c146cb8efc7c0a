// Selection bitmap gathered into lines and written with byte strobes.
module rh_filter_bitmap
  import rh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Job
    input logic     start,    // one-cycle pulse before the first beat
    input logic     enable,   // output 1 has capacity
    input job_tag_t job,
    // verilator lint_off UNUSEDSIGNAL
    // Output 1 is line aligned.
    input addr_t    base,
    // verilator lint_on UNUSEDSIGNAL

    // One beat of row selections, lanes packed from lane 0
    input  logic                         take_valid,
    output logic                         take_ready,
    input  logic [        ROW_LANES-1:0] take_select,
    input  logic [ $clog2(ROW_LANES+1)-1:0] take_count,

    // End of the job
    input  logic finish,     // held until finished
    output logic finished,

    // Line writes
    output logic     line_valid,
    input  logic     line_ready,
    output wr_line_t line
);

  localparam int unsigned LINE_BITS = AXI_DATA_W;
  localparam int unsigned FILL_W = $clog2(LINE_BITS);
  localparam int unsigned INDEX_W = AXI_ADDR_W - LINE_OFFSET_W;

  logic [  LINE_BITS-1:0] bits_q;
  logic [     FILL_W-1:0] fill_q;
  logic [    INDEX_W-1:0] index_q;  // line address of the line being gathered
  logic                   out_valid_q;
  logic [  LINE_BITS-1:0] out_bits_q;
  strb_t                  out_strobe_q;
  logic [    INDEX_W-1:0] out_index_q;
  logic                   tail_sent_q;
  logic [2*LINE_BITS-1:0] shifted;
  logic [     FILL_W:0]   fill_sum;
  logic                   take;
  logic                   out_free;
  logic                   send_tail;

  assign out_free   = !out_valid_q || line_ready;
  assign take_ready = !enable || out_free;
  assign take       = take_valid && take_ready && enable;
  assign shifted    = {{(2 * LINE_BITS - ROW_LANES) {1'b0}}, take_select} << fill_q;
  assign fill_sum   = {1'b0, fill_q} + (FILL_W + 1)'(take_count);
  assign send_tail  = enable && finish && !tail_sent_q && !take_valid && out_free
                    && (fill_q != '0);
  assign finished   = finish && (!enable || ((tail_sent_q || (fill_q == '0)) && !out_valid_q));

  // Bytes that hold selection bits of the last line
  function automatic strb_t strobe_for(logic [FILL_W-1:0] bits);
    strb_t mask;
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      mask[lane] = (FILL_W + 1)'(lane * 8) < {1'b0, bits};
    end
    return mask;
  endfunction

  // ==========================================================================
  // GATHER
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bits_q      <= '0;
      fill_q      <= '0;
      index_q     <= '0;
      tail_sent_q <= 1'b0;
    end else if (flush || start) begin
      bits_q      <= '0;
      fill_q      <= '0;
      index_q     <= base[AXI_ADDR_W-1:LINE_OFFSET_W];
      tail_sent_q <= 1'b0;
    end else if (take) begin
      if (fill_sum[FILL_W]) begin
        bits_q  <= shifted[2*LINE_BITS-1:LINE_BITS];
        index_q <= index_q + 1'b1;
      end else begin
        bits_q <= bits_q | shifted[LINE_BITS-1:0];
      end
      fill_q <= fill_sum[FILL_W-1:0];
    end else if (send_tail) begin
      tail_sent_q <= 1'b1;
    end
  end

  // ==========================================================================
  // LINE OUT
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (flush || start) begin
      out_valid_q <= 1'b0;
    end else if ((take && fill_sum[FILL_W]) || send_tail) begin
      out_valid_q <= 1'b1;
    end else if (line_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && fill_sum[FILL_W]) begin
      out_bits_q   <= bits_q | shifted[LINE_BITS-1:0];
      out_strobe_q <= '1;
      out_index_q  <= index_q;
    end else if (send_tail) begin
      out_bits_q   <= bits_q;
      out_strobe_q <= strobe_for(fill_q);
      out_index_q  <= index_q;
    end
  end

  always_comb begin
    line         = '0;
    line.kind    = WR_KIND_DATA;
    line.job     = job;
    line.address = {out_index_q, {LINE_OFFSET_W{1'b0}}};
    line.data    = out_bits_q;
    line.strobe  = out_strobe_q;
  end

  assign line_valid = out_valid_q;

endmodule
