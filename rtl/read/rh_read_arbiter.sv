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
  always_comb begin
    masked_grant = '0;
    plain_grant  = '0;
    for (int unsigned index = 0; index < REQUESTS; index++) begin
      if (masked_request[index] && (masked_grant == '0)) begin
        masked_grant[index] = 1'b1;
      end
      if (request[index] && (plain_grant == '0)) begin
        plain_grant[index] = 1'b1;
      end
    end
  end

  assign grant = (masked_request != '0) ? masked_grant : plain_grant;

  // PRIORITY UPDATE
  logic [REQUESTS-1:0] priority_mask_d;

  always_comb begin
    priority_mask_d = '0;
    for (int unsigned index = 1; index < REQUESTS; index++) begin
      priority_mask_d[index] = priority_mask_d[index-1] | grant[index-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '0;
    end else if (advance && (grant != '0)) begin
      priority_mask_q <= priority_mask_d;
    end
  end

endmodule
