// Logical right shift that keeps only the output bits, built largest step first.
module rh_page_shift_right #(
    parameter int unsigned IN_W     = 1024,
    parameter int unsigned OUT_W    = 512,
    parameter int unsigned AMOUNT_W = 6,
    parameter int unsigned STEP     = 8      // bits moved by one unit of the amount
) (
    input  logic [   IN_W-1:0] data,
    input  logic [AMOUNT_W-1:0] amount,
    output logic [  OUT_W-1:0] shifted
);

  // Each level is only as wide as the output plus what the later, smaller
  // levels can still bring down, which a generic shifter taken least step
  // first does not allow.
  function automatic int unsigned level_width(int unsigned level);
    longint unsigned reach;
    reach = longint'(STEP) * ((longint'(1) << (AMOUNT_W - level)) - 1);
    return (longint'(OUT_W) + reach < longint'(IN_W)) ? OUT_W + int'(reach) : IN_W;
  endfunction

  for (genvar level = 0; level <= AMOUNT_W; level++) begin : g_level
    localparam int unsigned WIDTH = level_width(level);
    logic [WIDTH-1:0] value;

    if (level == 0) begin : g_input
      assign value = data[WIDTH-1:0];
    end else begin : g_step
      localparam int unsigned PREVIOUS_W = level_width(level - 1);
      localparam int unsigned DISTANCE = STEP << (AMOUNT_W - level);
      logic [PREVIOUS_W-1:0] previous;

      assign previous = g_level[level-1].value;
      assign value = amount[AMOUNT_W-level] ? WIDTH'(previous >> DISTANCE) : previous[WIDTH-1:0];
    end
  end

  assign shifted = g_level[AMOUNT_W].value[OUT_W-1:0];

  // Input bits past the largest shift never reach the output
  if (IN_W > level_width(0)) begin : g_unreached
    logic unused_data;
    assign unused_data = ^data[IN_W-1:level_width(0)];
  end

endmodule
