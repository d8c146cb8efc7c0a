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

  // A burst of full lines from a stream buffer. The last line holds its
  // first last_bytes bytes, from 1 to 64.
  typedef struct packed {
    job_tag_t                 job;
    line_addr_t               line;
    logic [BURST_LEN_W-1:0]   len;          // beats minus 1
    logic [LINE_COUNT_W-1:0]  last_bytes;
    logic [BURST_BYTES_W-1:0] bytes;
  } wr_burst_t;

  // Source of a W burst, in AW order
  typedef enum logic [1:0] {
    W_SOURCE_STREAM0 = 2'd0,
    W_SOURCE_STREAM1 = 2'd1,
    W_SOURCE_LINE    = 2'd2
  } w_source_e;

  // A checked single-line data write. A line outside the job's buffers, or
  // one with no strobe, is dropped at issue.
  typedef struct packed {
    wr_line_t                line;
    logic [LINE_COUNT_W-1:0] bytes;
    logic                    drop;
  } line_entry_t;

  // Job tag protection of a queue entry: a parity bit for the tag in the
  // entry, and a second copy of the tag with its own parity bit
  typedef struct packed {
    logic     head_check;
    job_tag_t job;
    logic     check;
  } job_copy_t;

  function automatic job_copy_t make_job_copy(input job_tag_t job);
    job_copy_t copy;
    copy.head_check = ^job;
    copy.job        = job;
    copy.check      = ^job;
    return copy;
  endfunction

  function automatic logic copy_good(input job_tag_t job, input logic check);
    return check == ^job;
  endfunction

  // Job and length protection of a stream burst, in the same way, so a
  // damaged burst can still free exactly its own lines
  typedef struct packed {
    logic                   head_check;
    job_tag_t               job;
    logic [BURST_LEN_W-1:0] len;
    logic                   check;
  } burst_copy_t;

  function automatic burst_copy_t make_burst_copy(input job_tag_t job,
                                                  input logic [BURST_LEN_W-1:0] len);
    burst_copy_t copy;
    copy.head_check = ^{job, len};
    copy.job        = job;
    copy.len        = len;
    copy.check      = ^{job, len};
    return copy;
  endfunction

  // Owner of a W path entry: a data write's job, or the ring of a status or
  // MSI line. Each W path entry holds it twice, each copy with a parity bit.
  typedef struct packed {
    wr_kind_e kind;
    job_tag_t job;
    ring_t    ring;
    logic     mask;  // every beat goes with no strobe
    logic     last;  // W beat queue only
  } w_owner_t;

  // Damaged W path entries and line buffer reads
  localparam int unsigned W_EVENTS = 4;
  localparam int unsigned W_EVENT_BURST = 0;
  localparam int unsigned W_EVENT_LINE = 1;
  localparam int unsigned W_EVENT_BEAT = 2;
  localparam int unsigned W_EVENT_BUFFER = 3;

  typedef struct packed {
    w_source_e               source;
    logic                    skip;        // free the lines of a dropped burst, send nothing
    logic [BURST_LEN_W-1:0]  len;
    logic [LINE_COUNT_W-1:0] last_bytes;
    w_owner_t                owner;
  } w_burst_t;

  // Owner protection of a status or MSI line, in the same way
  typedef struct packed {
    logic       head_check;
    job_tag_t   job;
    ring_t      ring;
    line_addr_t line;
    logic       check;
  } owner_copy_t;

  function automatic logic owner_parity(input job_tag_t job, input ring_t ring,
                                        input line_addr_t line);
    return ^{job, ring, line};
  endfunction

  function automatic owner_copy_t make_owner_copy(input job_tag_t job, input ring_t ring,
                                                  input line_addr_t line);
    owner_copy_t copy;
    copy.head_check = owner_parity(job, ring, line);
    copy.job        = job;
    copy.ring       = ring;
    copy.line       = line;
    copy.check      = owner_parity(job, ring, line);
    return copy;
  endfunction

  // Ring protection of a status or MSI response tracking entry
  typedef struct packed {
    logic  head_check;
    ring_t ring;
    logic  check;
  } ring_copy_t;

  function automatic ring_copy_t make_ring_copy(input ring_t ring);
    ring_copy_t copy;
    copy.head_check = ^ring;
    copy.ring       = ring;
    copy.check      = ^ring;
    return copy;
  endfunction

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
