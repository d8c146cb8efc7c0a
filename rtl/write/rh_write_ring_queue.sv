// Status or MSI line queue whose entries keep a second copy of their owner.
module rh_write_ring_queue
  import rh_pkg::*;
  import rh_write_pkg::*;
#(
    parameter bit STATUS = 1'b1,  // 0 for the MSI queue
    parameter int unsigned DEPTH = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic hold,  // soft reset requested or running

    input  logic     push_valid,
    output logic     push_ready,
    input  wr_line_t push_line,
    input  ras_inject_t inject,
    output logic        inject_taken,

    output logic     pop_valid,
    input  logic     pop_ready,
    output wr_line_t pop_line,
    output logic     pop_poisoned,  // the line failed parity and is replaced
    output logic     pop_lost,      // an entry left the queue with both owner copies bad

    // A line with both owner copies bad, or one taken during the soft reset
    // hold, is not written, only answered
    output logic  drop_valid,
    input  logic  drop_ready,
    output ring_t drop_ring,

    output logic [COUNT_W:0] count,
    output logic             parity_error  // the entry popped this cycle failed parity
);

  // ==========================================================================
  // QUEUE
  // ==========================================================================
  owner_copy_t            push_copy;
  logic                   queue_valid;
  logic                   queue_pop;
  wr_line_t               queue_line;
  owner_copy_t            queue_copy;
  logic                   queue_held;
  logic     [COUNT_W-1:0] queue_count;
  logic                   stage_valid_q;

  assign push_copy = make_owner_copy(push_line.job, push_line.ring,
                                     push_line.address[AXI_ADDR_W-1:LINE_OFFSET_W]);

  // The hold bit sits above the line and its owner copy, so the injected
  // flips still land on the low line bits.
  rh_fifo #(
      .WIDTH (1 + $bits(owner_copy_t) + $bits(wr_line_t)),
      .DEPTH (DEPTH)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (push_valid),
      .push_ready   (push_ready),
      .push_data    ({hold, push_copy, push_line}),
      .inject_single(inject.single_bit),
      .inject_double(inject.double_bit),
      .pop_valid    (queue_valid),
      .pop_ready    (queue_pop),
      .pop_data     ({queue_held, queue_copy, queue_line}),
      .count        (queue_count),
      .parity_error (parity_error)
  );

  assign inject_taken = push_valid && push_ready && (inject.single_bit || inject.double_bit);

  // ==========================================================================
  // OWNER RECOVERY
  // ==========================================================================
  // One flipped bit leaves one good copy of the owner, so a damaged line still
  // goes to its own descriptor or MSI address and its ack to its own ring.
  // With both copies bad the line's ring is still known when it is the last
  // line pushed, that is when it is alone in the queue.
  logic     line_good;
  logic     spare_good;
  logic     queue_lost;
  logic     owner_known;
  ring_t    last_ring_q;
  wr_line_t owned_line;

  assign line_good = queue_copy.head_check == owner_parity(
      queue_line.job, queue_line.ring, queue_line.address[AXI_ADDR_W-1:LINE_OFFSET_W]);
  assign spare_good = queue_copy.check == owner_parity(
      queue_copy.job, queue_copy.ring, queue_copy.line);
  assign queue_lost = parity_error && !line_good && !spare_good;
  assign owner_known = queue_count == COUNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ring_q <= '0;
    end else if (push_valid && push_ready) begin
      last_ring_q <= push_line.ring;
    end
  end

  always_comb begin
    owned_line = queue_line;
    if (!line_good && spare_good) begin
      owned_line.job     = queue_copy.job;
      owned_line.ring    = queue_copy.ring;
      owned_line.address = {queue_copy.line, {LINE_OFFSET_W{1'b0}}};
    end
    if (!line_good && !spare_good) begin
      owned_line.ring = last_ring_q;
    end
  end

  // ==========================================================================
  // OUTPUT STAGE
  // ==========================================================================
  // The parity result of a pop depends on the grant, so the line is replaced
  // on the way out of this register instead of on the way in.
  wr_line_t stage_line_q;
  logic     stage_poisoned_q;
  logic     stage_lost_q;
  logic     stage_known_q;
  logic     stage_held_q;
  logic     stage_leave;
  logic     pop_held;

  // A lost line whose ring is not known leaves the stage unanswered
  assign stage_leave = pop_ready || (drop_valid && drop_ready) || (stage_lost_q && !stage_known_q);
  assign queue_pop   = queue_valid && (!stage_valid_q || stage_leave);

  // An entry that fails parity takes the hold from a flop at the pop, because
  // its stored hold bit cannot be trusted and the hold input arrives late. A
  // line pushed in the hold is popped a cycle later at the earliest, so it is
  // still dropped, and a damaged line taken before the hold may be dropped or
  // issued, as the soft reset allows.
  logic hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold;
    end
  end

  assign pop_held = parity_error ? hold_q : queue_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q    <= 1'b0;
      stage_poisoned_q <= 1'b0;
      stage_lost_q     <= 1'b0;
      stage_known_q    <= 1'b0;
      stage_held_q     <= 1'b0;
    end else if (queue_pop) begin
      stage_valid_q    <= 1'b1;
      stage_poisoned_q <= parity_error;
      stage_lost_q     <= queue_lost;
      stage_known_q    <= owner_known;
      stage_held_q     <= pop_held;
    end else if (stage_leave) begin
      stage_valid_q    <= 1'b0;
      stage_poisoned_q <= 1'b0;
      stage_lost_q     <= 1'b0;
      stage_held_q     <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      stage_line_q <= owned_line;
    end
  end

  // A damaged status line is written as a failed status of its job, and a
  // damaged MSI line writes no byte.
  descriptor_t failed_status;

  always_comb begin
    failed_status               = '0;
    failed_status.status.code   = CC_ECC_ERROR;
    failed_status.status.detail = 8'(UNIT_WRITE);
  end

  always_comb begin
    pop_line = stage_line_q;
    if (stage_poisoned_q) begin
      if (STATUS) begin
        pop_line.data   = line_t'(failed_status);
        pop_line.strobe = DESC_STATUS_STRB;
      end
      if (!STATUS) begin
        pop_line.strobe = '0;
      end
    end
  end

  assign pop_valid    = stage_valid_q && !stage_lost_q && !stage_held_q;
  assign pop_poisoned = stage_poisoned_q;
  assign pop_lost     = queue_lost;
  assign drop_valid   = stage_valid_q && (stage_lost_q || stage_held_q) &&
      (!stage_lost_q || stage_known_q);
  assign drop_ring    = stage_line_q.ring;
  assign count        = (COUNT_W + 1)'(queue_count) + (COUNT_W + 1)'(stage_valid_q);

endmodule
