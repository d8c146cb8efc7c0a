// Plain one read-one write RAM that stands in for rh_ram_1r1w in formal runs, with its read timing.
module rh_ram_1r1w
  import rh_ram_pkg::*;
#(
    parameter  int unsigned  DATA_W = 64,
    parameter  int unsigned  DEPTH  = 64,
    // verilator lint_off UNUSEDPARAM
    parameter  rh_pkg::mem_e MEMORY = rh_pkg::MEM_NONE,
    parameter  bit           SCRUB  = 1'b1,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned  ADDR_W = $clog2(DEPTH)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             write_enable,
    input  logic                [ADDR_W-1:0] write_address,
    input  logic                [DATA_W-1:0] write_data,
    // verilator lint_off UNUSEDSIGNAL
    input  rh_pkg::ras_inject_t              inject,
    input  rh_pkg::ras_scrub_t               scrub,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             inject_taken,
    output rh_pkg::ras_event_t               scrub_event,
    input  logic                             read_enable,
    input  logic                [ADDR_W-1:0] read_address,
    output logic                             read_valid,
    output logic                [DATA_W-1:0] read_data,
    output logic                             read_correctable,
    output logic                             read_uncorrectable
);

  logic [ DEPTH-1:0][DATA_W-1:0] entries_q;
  logic [DATA_W-1:0]             stored_read_q;
  logic                          read_pending_q;

  assign inject_taken = 1'b0;
  assign scrub_event = '0;
  assign read_correctable = 1'b0;
  assign read_uncorrectable = 1'b0;

  always_ff @(posedge clk) begin
    if (write_enable) begin
      entries_q[write_address] <= write_data;
    end
    if (read_enable) begin
      stored_read_q <= entries_q[read_address];
    end
    if (read_pending_q) begin
      read_data <= stored_read_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_valid     <= 1'b0;
    end else begin
      read_pending_q <= read_enable;
      read_valid     <= read_pending_q;
    end
  end

endmodule
