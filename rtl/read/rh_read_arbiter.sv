// Round-robin arbiter that grants one request per cycle.
module rh_read_arbiter #(
    parameter int unsigned REQUESTS = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [REQUESTS-1:0] request,
    input  logic                advance,  // the grant was used
    output logic [REQUESTS-1:0] grant
);

  // Requests above the last grant win first
  logic [REQUESTS-1:0] priority_mask_q;
  logic [REQUESTS-1:0] masked_request;
  logic [REQUESTS-1:0] masked_grant;
  logic [REQUESTS-1:0] plain_grant;

  assign masked_request = request & priority_mask_q;

  // FIRST REQUEST SEARCH
  // The lowest set bit is isolated with an add, which maps to a prefix carry
  // tree instead of a chain through every request.
  assign masked_grant = masked_request & (~masked_request + REQUESTS'(1));
  assign plain_grant = request & (~request + REQUESTS'(1));

  assign grant = (masked_request != '0) ? masked_grant : plain_grant;

  // PRIORITY UPDATE
  // Every request above the grant, and none for an empty grant
  logic [REQUESTS-1:0] priority_mask_d;

  assign priority_mask_d = ~(grant | (grant - REQUESTS'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '0;
    end else if (advance && (grant != '0)) begin
      priority_mask_q <= priority_mask_d;
    end
  end

endmodule
