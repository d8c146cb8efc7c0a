// First-word fall-through FIFO in flops with even parity per entry.
module rh_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               inject_single,  // flip one bit of the next entry
    input  logic               inject_double,  // flip two bits of the next entry
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count,
    output logic               parity_error    // the entry popped this cycle failed parity
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [POINTER_W-1:0] LAST_SLOT = POINTER_W'(DEPTH - 1);

  if (DEPTH < 1) begin : g_bad_depth
    $error("rh_fifo: DEPTH must be at least 1");
  end

  logic                 push;
  logic                 pop;
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [  COUNT_W-1:0] count_q;
  logic                 full_q;
  logic                 empty_q;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // ==========================================================================
  // STORAGE
  // ==========================================================================
  logic [DEPTH-1:0][WIDTH:0] entries;  // parity in the top bit
  logic [  WIDTH:0]          head;
  logic [  WIDTH:0]          flip_mask;

  // Armed flips land on the low data bits after the parity is taken
  always_comb begin
    flip_mask = '0;
    flip_mask[0] = inject_single || inject_double;
    if (WIDTH > 1) begin
      flip_mask[1] = inject_double;
    end
  end

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic [WIDTH:0] entry_q;

    always_ff @(posedge clk) begin
      if (push && (write_pointer_q == POINTER_W'(slot))) begin
        entry_q <= {^push_data, push_data} ^ flip_mask;
      end
    end

    assign entries[slot] = entry_q;
  end

  assign head         = entries[read_pointer_q];
  assign pop_data     = head[WIDTH-1:0];
  assign parity_error = pop && (^head);

  // ==========================================================================
  // POINTERS AND COUNT
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push) begin
      write_pointer_q <= (write_pointer_q == LAST_SLOT) ? '0 : write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop) begin
      read_pointer_q <= (read_pointer_q == LAST_SLOT) ? '0 : read_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      full_q  <= push && (count_q == COUNT_W'(DEPTH - 1));
      empty_q <= pop && (count_q == COUNT_W'(1));
    end
  end

  assign push_ready = !full_q;
  assign pop_valid  = !empty_q;
  assign count      = count_q;

endmodule
