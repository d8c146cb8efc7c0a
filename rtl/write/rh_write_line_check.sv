// Checks single-line data writes against their job buffers and queues them.
module rh_write_line_check
  import rh_pkg::*;
  import rh_write_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 6
) (
    input logic clk,
    input logic rst_n,
    input logic port_open,

    input addr_t     [NUM_JOB_TAGS-1:0][NUM_JOB_BUFFERS-1:0] job_buffer_base,
    input end_addr_t [NUM_JOB_TAGS-1:0][NUM_JOB_BUFFERS-1:0] job_buffer_end,

    input  logic     line_valid,
    output logic     line_ready,
    input  wr_line_t line_in,

    // Checked lines
    output logic        queue_valid,
    input  logic        queue_ready,
    output line_entry_t queue_entry,
    output logic        queue_push,  // a line was queued this cycle
    output job_tag_t    queue_push_job,

    output logic                    refused_valid,
    output job_tag_t                refused_job,
    output addr_t                   refused_address,
    output logic [NUM_JOB_TAGS-1:0] check_busy,  // jobs with a line in the check stages
    output logic                    parity_error,
    output logic                    queue_job_lost  // both copies of the popped job tag are bad
);

  localparam int unsigned HALF_W = 24;
  localparam int unsigned STAGES = 3;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic                     queue_push_ready;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [       STAGES-1:0] stage_valid;
  logic [ QUEUE_COUNT_W:0]  committed;

  // Lines in flight in the stages hold a queue slot, so the stages never stall.
  assign committed  = {1'b0, queue_count} + (QUEUE_COUNT_W + 1)'(stage_valid[0]) +
      (QUEUE_COUNT_W + 1)'(stage_valid[1]) + (QUEUE_COUNT_W + 1)'(stage_valid[2]);
  assign line_ready = port_open && committed < (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH);

  // ==========================================================================
  // STAGE 1: STROBE EDGES AND BYTE COUNT
  // ==========================================================================
  wr_line_t                 line_s1_q;
  logic [LINE_OFFSET_W-1:0] first_s1_q;
  logic [LINE_OFFSET_W-1:0] last_s1_q;
  logic [ LINE_COUNT_W-1:0] bytes_s1_q;
  logic [LINE_OFFSET_W-1:0] first_lane;
  logic [LINE_OFFSET_W-1:0] last_lane;
  logic [ LINE_COUNT_W-1:0] strobe_count;

  always_comb begin
    first_lane   = '0;
    last_lane    = '0;
    strobe_count = '0;
    for (int lane = AXI_STRB_W - 1; lane >= 0; lane--) begin
      if (line_in.strobe[lane]) begin
        first_lane = LINE_OFFSET_W'(lane);
      end
    end
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      if (line_in.strobe[lane]) begin
        last_lane = LINE_OFFSET_W'(lane);
      end
      strobe_count = strobe_count + LINE_COUNT_W'(line_in.strobe[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-2:0], line_valid && line_ready};
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid && line_ready) begin
      line_s1_q  <= line_in;
      first_s1_q <= first_lane;
      last_s1_q  <= last_lane;
      bytes_s1_q <= strobe_count;
    end
  end

  // ==========================================================================
  // STAGE 2: HALF COMPARES AGAINST EACH BUFFER
  // ==========================================================================
  wr_line_t                   line_s2_q;
  logic [ LINE_COUNT_W-1:0]   bytes_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] base_below_low_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] base_below_high_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] base_equal_high_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] end_above_low_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] end_above_high_s2_q;
  logic [NUM_JOB_BUFFERS-1:0] end_equal_high_s2_q;
  addr_t                      first_byte;
  addr_t                      last_byte;

  assign first_byte = {line_s1_q.address[AXI_ADDR_W-1:LINE_OFFSET_W], first_s1_q};
  assign last_byte  = {line_s1_q.address[AXI_ADDR_W-1:LINE_OFFSET_W], last_s1_q};

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      line_s2_q  <= line_s1_q;
      bytes_s2_q <= bytes_s1_q;
      for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
        base_below_low_s2_q[buffer] <=
            job_buffer_base[line_s1_q.job][buffer][HALF_W-1:0] <= first_byte[HALF_W-1:0];
        base_below_high_s2_q[buffer] <=
            job_buffer_base[line_s1_q.job][buffer][AXI_ADDR_W-1:HALF_W] <
            first_byte[AXI_ADDR_W-1:HALF_W];
        base_equal_high_s2_q[buffer] <=
            job_buffer_base[line_s1_q.job][buffer][AXI_ADDR_W-1:HALF_W] ==
            first_byte[AXI_ADDR_W-1:HALF_W];
        end_above_low_s2_q[buffer] <=
            job_buffer_end[line_s1_q.job][buffer][HALF_W-1:0] > last_byte[HALF_W-1:0];
        end_above_high_s2_q[buffer] <=
            job_buffer_end[line_s1_q.job][buffer][END_W-1:HALF_W] >
            {1'b0, last_byte[AXI_ADDR_W-1:HALF_W]};
        end_equal_high_s2_q[buffer] <=
            job_buffer_end[line_s1_q.job][buffer][END_W-1:HALF_W] ==
            {1'b0, last_byte[AXI_ADDR_W-1:HALF_W]};
      end
    end
  end

  // ==========================================================================
  // STAGE 3: DECISION
  // ==========================================================================
  wr_line_t                  line_s3_q;
  logic [LINE_COUNT_W-1:0]   bytes_s3_q;
  logic                      inside_s3_q;
  logic [NUM_JOB_BUFFERS-1:0] buffer_inside;

  always_comb begin
    for (int buffer = 0; buffer < NUM_JOB_BUFFERS; buffer++) begin
      buffer_inside[buffer] = (base_below_high_s2_q[buffer] ||
                        (base_equal_high_s2_q[buffer] && base_below_low_s2_q[buffer])) &&
          (end_above_high_s2_q[buffer] ||
           (end_equal_high_s2_q[buffer] && end_above_low_s2_q[buffer]));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      line_s3_q   <= line_s2_q;
      bytes_s3_q  <= bytes_s2_q;
      inside_s3_q <= |buffer_inside;
    end
  end

  // A line with no strobe writes nothing and is dropped quietly
  assign queue_push      = stage_valid[2] && inside_s3_q && bytes_s3_q != '0;
  assign queue_push_job  = line_s3_q.job;
  assign refused_valid   = stage_valid[2] && !inside_s3_q && bytes_s3_q != '0;
  assign refused_job     = line_s3_q.job;
  assign refused_address = line_s3_q.address;

  always_comb begin
    check_busy = '0;
    if (stage_valid[0]) begin
      check_busy[line_s1_q.job] = 1'b1;
    end
    if (stage_valid[1]) begin
      check_busy[line_s2_q.job] = 1'b1;
    end
    if (stage_valid[2]) begin
      check_busy[line_s3_q.job] = 1'b1;
    end
  end

  // ==========================================================================
  // QUEUE
  // ==========================================================================
  line_entry_t push_entry;
  logic        unused_push_ready;
  job_copy_t   push_copy;
  job_copy_t   pop_copy;
  line_entry_t queue_head;
  logic        head_good;

  assign push_entry.line  = line_s3_q;
  assign push_entry.bytes = bytes_s3_q;
  assign push_copy        = make_job_copy(line_s3_q.job);

  // The credit count above keeps the queue from overflowing.
  assign unused_push_ready = queue_push_ready;

  rh_fifo #(
      .WIDTH ($bits(job_copy_t) + $bits(line_entry_t)),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (queue_push),
      .push_ready   (queue_push_ready),
      .push_data    ({push_copy, push_entry}),
      .inject_single (1'b0),
      .inject_double (1'b0),
      .pop_valid    (queue_valid),
      .pop_ready    (queue_ready),
      .pop_data     ({pop_copy, queue_head}),
      .count        (queue_count),
      .parity_error (parity_error)
  );

  // A line whose own job field fails its parity takes the job from the copy
  assign head_good = pop_copy.head_check == ^queue_head.line.job;

  always_comb begin
    queue_entry = queue_head;
    if (!head_good && copy_good(pop_copy.job, pop_copy.check)) begin
      queue_entry.line.job = pop_copy.job;
    end
  end

  assign queue_job_lost = !head_good && !copy_good(pop_copy.job, pop_copy.check);

endmodule
