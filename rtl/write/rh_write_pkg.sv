// Internal formats of the write engine.
package rh_write_pkg;
  import rh_pkg::*;

  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned BURST_LEN_W = $clog2(MAX_BURST_BEATS);
  localparam int unsigned BURST_BYTES_W = $clog2(MAX_BURST_BEATS * LINE_BYTES + 1);
  localparam int unsigned LINE_COUNT_W = $clog2(LINE_BYTES + 1);
  localparam int unsigned NUM_JOB_BUFFERS = 4;
  localparam int unsigned END_W = AXI_ADDR_W + 1;  // buffer ends saturate at 2^48

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [END_W-1:0] end_addr_t;

  // A burst of full lines from a stream buffer, the last one with its own strobes
  typedef struct packed {
    job_tag_t                 job;
    line_addr_t               line;
    logic [BURST_LEN_W-1:0]   len;          // beats minus 1
    strb_t                    last_strobe;
    logic [BURST_BYTES_W-1:0] bytes;
  } wr_burst_t;

  // Source of a W burst, in AW order
  typedef enum logic [1:0] {
    W_SOURCE_STREAM0 = 2'd0,
    W_SOURCE_STREAM1 = 2'd1,
    W_SOURCE_LINE    = 2'd2
  } w_source_e;

  typedef struct packed {
    w_source_e              source;
    logic                   skip;         // free the lines of a dropped burst, send nothing
    logic [BURST_LEN_W-1:0] len;
    strb_t                  last_strobe;
  } w_burst_t;

  // A checked single-line data write, or a status or MSI line
  typedef struct packed {
    wr_line_t                line;
    logic [LINE_COUNT_W-1:0] bytes;
  } line_entry_t;

  // Byte strobes for the first count bytes of a line.
  function automatic strb_t strobe_below(input logic [LINE_COUNT_W-1:0] count);
    strb_t mask;
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      mask[lane] = LINE_COUNT_W'(lane) < count;
    end
    return mask;
  endfunction

  // Bit mask of the bytes whose strobe is set.
  function automatic line_t strobe_to_bits(input strb_t strobe);
    line_t bits;
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      bits[lane*8+:8] = {8{strobe[lane]}};
    end
    return bits;
  endfunction

endpackage
