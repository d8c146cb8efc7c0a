// Datapath errors that end a sort job, and the sort unit's RAS report.
module rh_sort_errors
  import rh_pkg::*;
#(
    parameter int unsigned QUEUES = 32,  // FIFO numbers of MEMORY 5
    parameter int unsigned EVENTS = 34   // memory events, run buffer first
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Held until the datapath is cleared
    input logic tree_order_error,
    input logic tree_order_poison,
    input logic tree_parity_error,
    input logic join_order_error,
    input logic join_poison,

    input logic [QUEUES-1:0] queue_found,  // one cycle per damaged entry popped

    output logic       fail,
    output logic [7:0] fail_code,

    input  ras_event_t  [EVENTS-1:0] events,
    output ras_report_t              report
);

  // ==========================================================================
  // QUEUE PARITY
  // ==========================================================================
  logic       queue_error_q;
  ras_event_t queue_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_error_q <= 1'b0;
    end else if (clear) begin
      queue_error_q <= 1'b0;
    end else if (|queue_found) begin
      queue_error_q <= 1'b1;
    end
  end

  // Lowest number first
  always_comb begin
    queue_event = '0;
    queue_event.kind = RAS_PARITY;
    queue_event.unit = UNIT_SORT;
    queue_event.memory = MEM_FIFO;
    for (int number = QUEUES - 1; number >= 0; number--) begin
      if (queue_found[number]) begin
        queue_event.valid = 1'b1;
        queue_event.address = 24'(number);
      end
    end
  end

  // ==========================================================================
  // JOB FAILURE
  // ==========================================================================
  // An order error on poisoned records is taken as the poison's error
  assign fail = tree_order_error || tree_parity_error || join_order_error || queue_error_q;
  assign fail_code = (tree_parity_error || queue_error_q || (tree_order_error && tree_order_poison)
      || (join_order_error && join_poison)) ? CC_ECC_ERROR : CC_SORT_ORDER;

  // ==========================================================================
  // RAS REPORT
  // ==========================================================================
  rh_ras_collect #(
      .SOURCES(EVENTS + 1)
  ) u_ras_collect (
      .clk   (clk),
      .rst_n (rst_n),
      .events({queue_event, events}),
      .report(report)
  );

endmodule
