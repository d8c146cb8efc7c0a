// Picks the waiting leaf whose head record is smallest, so that it reads ahead of the others.
module rh_sort_forecast
  import rh_pkg::*;
  import rh_sort_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic      [NUM_LEAVES-1:0] candidate,   // leaves that may read ahead
    input logic      [NUM_LEAVES-1:0] head_valid,
    input sort_rec_t [NUM_LEAVES-1:0] head,

    output logic                  forecast_valid,
    output logic [NUM_LEAVES-1:0] forecast  // one-hot
);

  localparam int unsigned KEY_W = 1 + $bits(key_t);  // present bit and key 0

  typedef enum logic [1:0] {
    PHASE_SELECT  = 2'd0,
    PHASE_COMPARE = 2'd1,
    PHASE_DECIDE  = 2'd2,
    PHASE_NEXT    = 2'd3
  } phase_e;

  phase_e           phase_q;
  leaf_t            index_q;
  logic             candidate_q;
  logic [KEY_W-1:0] candidate_key_q;
  logic             best_found_q;
  leaf_t            best_leaf_q;
  logic [KEY_W-1:0] best_key_q;
  logic             less;
  logic             equal;

  // SCAN
  // One leaf every four cycles. A leaf with no head yet has nothing
  // buffered, so it is taken as the most urgent.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= PHASE_SELECT;
      index_q        <= '0;
      candidate_q    <= 1'b0;
      best_found_q   <= 1'b0;
      forecast_valid <= 1'b0;
    end else if (clear) begin
      phase_q        <= PHASE_SELECT;
      index_q        <= '0;
      candidate_q    <= 1'b0;
      best_found_q   <= 1'b0;
      forecast_valid <= 1'b0;
    end else begin
      phase_q <= phase_e'(phase_q + 1'b1);
      unique case (phase_q)
        PHASE_SELECT: candidate_q <= candidate[index_q];
        PHASE_DECIDE: begin
          if (candidate_q && (!best_found_q || less)) begin
            best_found_q <= 1'b1;
          end
        end
        PHASE_NEXT: begin
          index_q <= index_q + 1'b1;
          if (index_q == leaf_t'(NUM_LEAVES - 1)) begin
            forecast_valid <= best_found_q;
            best_found_q   <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_SELECT) begin
      candidate_key_q <= head_valid[index_q] ?
          {head[index_q].key.key0_present, head[index_q].key.key0} : '0;
    end
    if ((phase_q == PHASE_DECIDE) && candidate_q && (!best_found_q || less)) begin
      best_leaf_q <= index_q;
      best_key_q  <= candidate_key_q;
    end
    if ((phase_q == PHASE_NEXT) && (index_q == leaf_t'(NUM_LEAVES - 1))) begin
      forecast <= NUM_LEAVES'(1) << best_leaf_q;
    end
  end

  rh_sort_compare #(
      .WIDTH(KEY_W)
  ) u_compare (
      .clk   (clk),
      .enable(phase_q == PHASE_COMPARE),
      .left  (candidate_key_q),
      .right (best_key_q),
      .less  (less),
      .equal (equal)
  );

  logic unused_equal;
  assign unused_equal = equal;

endmodule
