// Subarray of a table bank's oldest queued result in the next cycle, for the retirement grant.
module rh_table_bank_next_head
  import rh_pkg::*;
  import rh_table_pkg::*;
#(
    parameter  int unsigned RESULT_DEPTH  = 8,
    localparam int unsigned QUEUE_COUNT_W = $clog2(RESULT_DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ht_bank_flush,
    input  logic                          result_push,
    input  logic                          result_pop,
    input  logic      [QUEUE_COUNT_W-1:0] result_count,
    input  subarray_t                     push_subarray,
    output logic                          bank_retire_next_valid,
    output subarray_t                     bank_retire_next_subarray
);

  // The retirement buffer registers its grant from the head of the next
  // cycle. The subarrays of the queued results are kept again here, under
  // one-hot pointers, because the queue's own read index fans out to every
  // entry bit and came out too late for the grant.
  subarray_t [RESULT_DEPTH-1:0] queued_subarray_q;
  logic      [RESULT_DEPTH-1:0] subarray_write_q;
  logic      [RESULT_DEPTH-1:0] subarray_read_q;
  subarray_t                    head_subarray;
  subarray_t                    peek_subarray;  // the entry behind the head
  logic                         result_stays;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subarray_write_q <= RESULT_DEPTH'(1);
      subarray_read_q  <= RESULT_DEPTH'(1);
    end else if (ht_bank_flush) begin
      subarray_write_q <= RESULT_DEPTH'(1);
      subarray_read_q  <= RESULT_DEPTH'(1);
    end else begin
      if (result_push) begin
        subarray_write_q <= {subarray_write_q[RESULT_DEPTH-2:0], subarray_write_q[RESULT_DEPTH-1]};
      end
      if (result_pop) begin
        subarray_read_q <= {subarray_read_q[RESULT_DEPTH-2:0], subarray_read_q[RESULT_DEPTH-1]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < RESULT_DEPTH; entry++) begin
      if (result_push && subarray_write_q[entry]) begin
        queued_subarray_q[entry] <= push_subarray;
      end
    end
  end

  always_comb begin
    head_subarray = '0;
    peek_subarray = '0;
    for (int entry = 0; entry < RESULT_DEPTH; entry++) begin
      if (subarray_read_q[entry]) begin
        head_subarray = head_subarray | queued_subarray_q[entry];
      end
      if (subarray_read_q[(entry+RESULT_DEPTH-1)%RESULT_DEPTH]) begin
        peek_subarray = peek_subarray | queued_subarray_q[entry];
      end
    end
  end

  assign result_stays = result_count > $bits(result_count)'(result_pop);
  assign bank_retire_next_valid = result_stays || result_push;

  always_comb begin
    if (!result_stays) begin
      bank_retire_next_subarray = push_subarray;
    end else if (result_pop) begin
      bank_retire_next_subarray = peek_subarray;
    end else begin
      bank_retire_next_subarray = head_subarray;
    end
  end

endmodule
