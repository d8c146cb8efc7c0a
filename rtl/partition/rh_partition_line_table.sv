// Output line and first byte of every partition, looked up and advanced up to once a cycle.
module rh_partition_line_table
  import rh_pkg::*;
  import rh_partition_pkg::*;
#(
    parameter  int unsigned PARTITIONS = 256,
    localparam int unsigned INDEX_W    = $clog2(PARTITIONS)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic init_valid,
    input logic [INDEX_W-1:0] init_index,
    input line_addr_t init_line,
    input logic [LINE_OFFSET_W-1:0] init_first,  // first byte of the partition's first line
    input logic lookup_valid,
    input logic [INDEX_W-1:0] lookup_index,
    input logic lookup_advance,
    output logic result_valid,  // two cycles after the lookup
    output line_addr_t result_line,
    output logic [LINE_OFFSET_W-1:0] result_first,
    output logic result_correctable,
    output logic result_uncorrectable,
    input ras_scrub_t scrub,
    output ras_event_t scrub_event
);

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] index;
    logic               advance;
  } stage_t;

  // An advance starts the next line at byte 0
  typedef struct packed {
    logic [LINE_OFFSET_W-1:0] first;
    line_addr_t               line;
  } entry_t;

  typedef struct packed {
    logic               valid;
    logic [INDEX_W-1:0] index;
    entry_t             next;
  } recent_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // ==========================================================================
  // TABLE
  // ==========================================================================
  logic                  write_enable;
  logic    [INDEX_W-1:0] write_index;
  entry_t                write_entry;
  logic                  ram_read_valid;
  logic    [ WORD_W-1:0] ram_read_data;
  logic                  ram_correctable;
  logic                  ram_uncorrectable;
  logic                  unused_inject_taken;
  stage_t                stage_1_q;
  stage_t                stage_2_q;
  stage_t                stage_3_q;
  entry_t                entry_3_q;
  recent_t               recent_4_q;
  recent_t               recent_5_q;
  entry_t                next_3;
  entry_t                result;

  always_comb begin
    next_3 = entry_3_q;
    if (stage_3_q.advance) begin
      next_3.line  = entry_3_q.line + 1'b1;
      next_3.first = '0;
    end
  end

  // The prefix fills the table before the first lookup, so the two writers never meet.
  assign write_enable = init_valid || (stage_3_q.valid && stage_3_q.advance);
  assign write_index  = init_valid ? init_index : stage_3_q.index;
  assign write_entry  = init_valid ? {init_first, init_line} : next_3;

  rh_ram_1r1w #(
      .DATA_W(WORD_W),
      .DEPTH (PARTITIONS),
      .MEMORY(MEM_PARTITION)
  ) u_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_enable      (write_enable),
      .write_address     (write_index),
      .write_data        (WORD_W'(write_entry)),
      .inject            ('0),
      .inject_taken      (unused_inject_taken),
      .scrub             (scrub),
      .scrub_event       (scrub_event),
      .read_enable       (lookup_valid),
      .read_address      (lookup_index),
      .read_valid        (ram_read_valid),
      .read_data         (ram_read_data),
      .read_correctable  (ram_correctable),
      .read_uncorrectable(ram_uncorrectable)
  );

  // ==========================================================================
  // PIPELINE
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_1_q  <= '0;
      stage_2_q  <= '0;
      stage_3_q  <= '0;
      recent_4_q <= '0;
      recent_5_q <= '0;
    end else if (flush) begin
      stage_1_q  <= '0;
      stage_2_q  <= '0;
      stage_3_q  <= '0;
      recent_4_q <= '0;
      recent_5_q <= '0;
    end else begin
      stage_1_q.valid   <= lookup_valid;
      stage_1_q.index   <= lookup_index;
      stage_1_q.advance <= lookup_advance;
      stage_2_q         <= stage_1_q;
      stage_3_q         <= stage_2_q;
      recent_4_q.valid  <= stage_3_q.valid;
      recent_4_q.index  <= stage_3_q.index;
      recent_4_q.next   <= next_3;
      recent_5_q        <= recent_4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_2_q.valid) begin
      entry_3_q <= result;
    end
  end

  // ==========================================================================
  // FORWARDING
  // ==========================================================================
  // A lookup reads the table before the write-back of the three lookups
  // ahead of it lands, so the youngest of those for the same partition wins.
  logic forward_3;
  logic forward_4;
  logic forward_5;

  assign forward_3 = stage_3_q.valid && (stage_3_q.index == stage_2_q.index);
  assign forward_4 = recent_4_q.valid && (recent_4_q.index == stage_2_q.index);
  assign forward_5 = recent_5_q.valid && (recent_5_q.index == stage_2_q.index);

  always_comb begin
    if (forward_3) begin
      result = next_3;
    end else if (forward_4) begin
      result = recent_4_q.next;
    end else if (forward_5) begin
      result = recent_5_q.next;
    end else begin
      result = ram_read_data[ENTRY_W-1:0];
    end
  end

  assign result_line  = result.line;
  assign result_first = result.first;

  logic forwarded;
  assign forwarded = forward_3 || forward_4 || forward_5;
  assign result_valid = stage_2_q.valid;
  assign result_correctable = stage_2_q.valid && !forwarded && ram_correctable;
  assign result_uncorrectable = stage_2_q.valid && !forwarded && ram_uncorrectable;

  logic unused_ram;
  assign unused_ram = ram_read_valid ^ (^ram_read_data[WORD_W-1:ENTRY_W]);

endmodule
