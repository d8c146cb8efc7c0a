// Unsigned magnitude comparator split into registered slice compares and a combine stage.
module rh_sort_compare #(
    parameter  int unsigned WIDTH       = 194,
    parameter  int unsigned SLICE_WIDTH = 16,
    localparam int unsigned SLICES      = (WIDTH + SLICE_WIDTH - 1) / SLICE_WIDTH
) (
    input  logic             clk,
    input  logic             enable,
    input  logic [WIDTH-1:0] left,
    input  logic [WIDTH-1:0] right,
    output logic             less,    // left < right, for the operands of the last enabled cycle
    output logic             equal
);

  localparam int unsigned PADDED_WIDTH = SLICES * SLICE_WIDTH;

  logic [PADDED_WIDTH-1:0] left_padded;
  logic [PADDED_WIDTH-1:0] right_padded;
  logic [      SLICES-1:0] slice_less;
  logic [      SLICES-1:0] slice_equal;
  logic [      SLICES-1:0] slice_less_q;
  logic [      SLICES-1:0] slice_equal_q;

  assign left_padded  = PADDED_WIDTH'(left);
  assign right_padded = PADDED_WIDTH'(right);

  // SLICE COMPARE
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_less[slice] = left_padded[slice*SLICE_WIDTH+:SLICE_WIDTH]
          < right_padded[slice*SLICE_WIDTH+:SLICE_WIDTH];
      slice_equal[slice] = left_padded[slice*SLICE_WIDTH+:SLICE_WIDTH]
          == right_padded[slice*SLICE_WIDTH+:SLICE_WIDTH];
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      slice_less_q  <= slice_less;
      slice_equal_q <= slice_equal;
    end
  end

  // COMBINE
  // Slices are merged as a tree, upper slice first
  always_comb begin
    logic [SLICES-1:0] less_tree;
    logic [SLICES-1:0] equal_tree;
    less_tree  = slice_less_q;
    equal_tree = slice_equal_q;
    for (int span = 1; span < SLICES; span = span * 2) begin
      for (int low = 0; low + span < SLICES; low = low + 2 * span) begin
        less_tree[low]  = less_tree[low+span] || (equal_tree[low+span] && less_tree[low]);
        equal_tree[low] = equal_tree[low+span] && equal_tree[low];
      end
    end
    less  = less_tree[0];
    equal = equal_tree[0];
  end

endmodule
