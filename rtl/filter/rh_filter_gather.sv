// Circular item buffer that takes a packed group of items and gives out full beats.
module rh_filter_gather #(
    parameter int unsigned ITEM_W = 64,
    parameter int unsigned IN_ITEMS = 24,
    parameter int unsigned OUT_ITEMS = 8,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned FILL_W = $clog2(DEPTH + 1),
    localparam int unsigned IN_COUNT_W = $clog2(IN_ITEMS + 1),
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_ITEMS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Items packed from item 0
    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic [ IN_ITEMS-1:0][   ITEM_W-1:0] in_items,
    input  logic [IN_COUNT_W-1:0]               in_count,

    // End of input, lets a short last beat go
    input logic drain,

    output logic                                 out_valid,
    input  logic                                 out_ready,
    output logic [OUT_ITEMS-1:0][    ITEM_W-1:0] out_items,
    output logic [OUT_COUNT_W-1:0]               out_count,
    output logic                                 empty,
    output logic                                 parity_error_q  // a beat taken a cycle ago failed
);

  localparam int unsigned ROWS = DEPTH / OUT_ITEMS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COLUMN_W = $clog2(OUT_ITEMS);

  // ==========================================================================
  // POINTERS
  // ==========================================================================
  logic [ INDEX_W-1:0] tail_q;
  logic [   ROW_W-1:0] head_row_q;
  logic [  FILL_W-1:0] fill_q;
  logic [  FILL_W-1:0] room;
  logic                in_take;
  logic                out_take;
  logic                out_full;

  assign room      = FILL_W'(DEPTH) - fill_q;
  assign in_ready  = !drain && (room >= FILL_W'(in_count));
  assign in_take   = in_valid && in_ready;
  assign out_full  = fill_q >= FILL_W'(OUT_ITEMS);
  assign out_valid = out_full || (drain && (fill_q != '0));
  assign out_take  = out_valid && out_ready;
  assign out_count = out_full ? OUT_COUNT_W'(OUT_ITEMS) : OUT_COUNT_W'(fill_q);
  assign empty     = fill_q == '0;

  // A short last beat moves the tail to the start of the next row, so the
  // head stays row aligned.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q     <= '0;
      head_row_q <= '0;
      fill_q     <= '0;
    end else if (clear) begin
      tail_q     <= '0;
      head_row_q <= '0;
      fill_q     <= '0;
    end else begin
      if (out_take && !out_full) begin
        tail_q <= {head_row_q + 1'b1, {COLUMN_W{1'b0}}};
      end else if (in_take) begin
        tail_q <= tail_q + INDEX_W'(in_count);
      end

      if (out_take) begin
        head_row_q <= head_row_q + 1'b1;
      end

      if (in_take || out_take) begin
        fill_q <= fill_q + (in_take ? FILL_W'(in_count) : '0)
                - (out_take ? FILL_W'(out_count) : '0);
      end
    end
  end

  // ==========================================================================
  // WRITE
  // ==========================================================================
  // Each item is stored with a parity bit of its own, rotated along with it.
  logic [IN_ITEMS-1:0]             in_parity;
  logic [   DEPTH-1:0][ITEM_W-1:0] padded;
  logic [   DEPTH-1:0]             padded_parity;
  logic [   DEPTH-1:0][ITEM_W-1:0] rotated;
  logic [   DEPTH-1:0]             rotated_parity;
  logic [   DEPTH-1:0]             write_enable;
  logic [   DEPTH-1:0][  ITEM_W:0] stored;  // parity in the top bit

  always_comb begin
    padded        = '0;
    padded_parity = '0;
    for (int item = 0; item < IN_ITEMS; item++) begin
      in_parity[item]     = ^in_items[item];
      padded[item]        = in_items[item];
      padded_parity[item] = in_parity[item];
    end
  end

  // Barrel rotation by the tail
  logic [INDEX_W:0][DEPTH-1:0][ITEM_W-1:0] level;
  logic [INDEX_W:0][DEPTH-1:0]             parity_level;

  assign level[0]        = padded;
  assign parity_level[0] = padded_parity;

  for (genvar stage = 0; stage < INDEX_W; stage++) begin : g_rotate
    localparam int unsigned SHIFT = 1 << stage;
    assign level[stage+1] = tail_q[stage] ?
        {level[stage][DEPTH-1-SHIFT:0], level[stage][DEPTH-1-:SHIFT]} : level[stage];
    assign parity_level[stage+1] = tail_q[stage] ?
        {parity_level[stage][DEPTH-1-SHIFT:0], parity_level[stage][DEPTH-1-:SHIFT]}
        : parity_level[stage];
  end

  assign rotated        = level[INDEX_W];
  assign rotated_parity = parity_level[INDEX_W];

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      logic [INDEX_W-1:0] offset;
      offset = INDEX_W'(slot) - tail_q;
      write_enable[slot] = in_take && ({1'b0, offset} < (INDEX_W + 1)'(in_count));
    end
  end

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic [ITEM_W:0] item_q;

    always_ff @(posedge clk) begin
      if (write_enable[slot]) begin
        item_q <= {rotated_parity[slot], rotated[slot]};
      end
    end

    assign stored[slot] = item_q;
  end

  // ==========================================================================
  // READ
  // ==========================================================================
  logic [OUT_ITEMS-1:0] out_parity;

  always_comb begin
    for (int item = 0; item < OUT_ITEMS; item++) begin
      {out_parity[item], out_items[item]} = stored[{head_row_q, COLUMN_W'(item)}];
    end
  end

  // PARITY CHECK
  // Only the items that leave are checked, because the rest of a short last
  // row was never written.
  logic [OUT_ITEMS-1:0] item_bad;

  always_comb begin
    for (int item = 0; item < OUT_ITEMS; item++) begin
      item_bad[item] = (^{out_items[item], out_parity[item]})
                     && (OUT_COUNT_W'(item) < out_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= out_take && (|item_bad);
    end
  end

endmodule
