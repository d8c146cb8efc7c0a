// Reset synchronizer: asserts asynchronously, releases after two clocks.
module rh_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic release_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      release_q <= 1'b0;
      rst_n_out <= 1'b0;
    end else begin
      release_q <= 1'b1;
      rst_n_out <= release_q;
    end
  end

endmodule
