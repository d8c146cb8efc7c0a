// Plain single-port RAM that stands in for rh_ram_1rw in formal runs, with its read timing.
module rh_ram_1rw
  import rh_ram_pkg::*;
#(
    parameter  int unsigned  DATA_W = 512,
    parameter  int unsigned  DEPTH  = 256,
    // verilator lint_off UNUSEDPARAM
    parameter  rh_pkg::mem_e MEMORY = rh_pkg::MEM_NONE,
    parameter  bit           ECC    = 1'b1,
    parameter  bit           SCRUB  = 1'b1,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned  ADDR_W = $clog2(DEPTH)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             req,
    input  logic                             write,
    input  logic                [ADDR_W-1:0] address,
    input  logic                [DATA_W-1:0] write_data,
    // verilator lint_off UNUSEDSIGNAL
    input  rh_pkg::ras_inject_t              inject,
    input  rh_pkg::ras_scrub_t               scrub,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             inject_taken,
    output rh_pkg::ras_event_t               scrub_event,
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
    if (req && write) begin
      entries_q[address] <= write_data;
    end
    if (req && !write) begin
      stored_read_q <= entries_q[address];
    end
    if (read_pending_q) begin
      read_data <= stored_read_q;
    end
  end

  // Data two cycles after the request, as from the wrapper's macro and decode registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_valid     <= 1'b0;
    end else begin
      read_pending_q <= req && !write;
      read_valid     <= read_pending_q;
    end
  end

endmodule
