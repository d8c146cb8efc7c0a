// Formal harness of rh_fifo against a reference queue.
module rh_fifo_formal #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned SUM_W   = COUNT_W + 2
) (
    input logic             clk,
    input logic             reset_request,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready
);

  // RESET
  // The first cycle is always in reset, later resets come at any time.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // UNIT
  logic               push_ready;
  logic               pop_valid;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               parity_error;

  rh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_data   (push_data),
      .inject_single (1'b0),
      .inject_double (1'b0),
      .pop_valid   (pop_valid),
      .pop_ready   (pop_ready),
      .pop_data    (pop_data),
      .count       (count),
      .parity_error(parity_error)
  );

  // REFERENCE QUEUE
  logic                          push;
  logic                          pop;
  logic [  DEPTH-1:0][WIDTH-1:0] model_entry_q;
  logic [INDEX_W-1:0]            model_head_q;
  logic [INDEX_W-1:0]            model_tail_q;
  logic [COUNT_W-1:0]            model_count_q;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_head_q  <= '0;
      model_tail_q  <= '0;
      model_count_q <= '0;
    end else begin
      if (push) begin
        model_tail_q <= (model_tail_q == INDEX_W'(DEPTH - 1)) ? '0 : model_tail_q + 1'b1;
      end
      if (pop) begin
        model_head_q <= (model_head_q == INDEX_W'(DEPTH - 1)) ? '0 : model_head_q + 1'b1;
      end
      model_count_q <= model_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      model_entry_q[model_tail_q] <= push_data;
    end
  end

  // PROPERTIES
  a_pop_order :
  assert property (@(posedge clk) !rst_n || !pop_valid || pop_data == model_entry_q[model_head_q]);

  a_valid_when_held :
  assert property (@(posedge clk) !rst_n || pop_valid == (model_count_q != '0));

  a_ready_when_room :
  assert property (@(posedge clk) !rst_n || push_ready == (model_count_q != COUNT_W'(DEPTH)));

  a_count_exact :
  assert property (@(posedge clk) !rst_n || count == model_count_q);

  a_no_parity_error :
  assert property (@(posedge clk) !rst_n || !parity_error);

  // INDUCTION INVARIANTS
  a_model_range :
  assert property (@(posedge clk) !rst_n || (model_count_q <= COUNT_W'(DEPTH)
      && model_head_q < INDEX_W'(DEPTH) && model_tail_q < INDEX_W'(DEPTH)));

  a_model_pointers :
  assert property (@(posedge clk) !rst_n || (SUM_W'(model_tail_q) + SUM_W'(DEPTH)
      - SUM_W'(model_head_q)) % SUM_W'(DEPTH) == SUM_W'(model_count_q) % SUM_W'(DEPTH));

  a_read_pointer :
  assert property (@(posedge clk) !rst_n || u_fifo.read_pointer_q == model_head_q);

  a_write_pointer :
  assert property (@(posedge clk) !rst_n || u_fifo.write_pointer_q == model_tail_q);

  a_flags :
  assert property (@(posedge clk) !rst_n || (u_fifo.full_q == (model_count_q == COUNT_W'(DEPTH))
      && u_fifo.empty_q == (model_count_q == '0)));

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic held;
    assign held = (SUM_W'(slot) + SUM_W'(DEPTH) - SUM_W'(model_head_q)) % SUM_W'(DEPTH)
        < SUM_W'(model_count_q);

    a_entry_matches :
    assert property (@(posedge clk) !rst_n || !held
        || u_fifo.entries[slot] == {^model_entry_q[slot], model_entry_q[slot]});
  end

endmodule
