// RAM port assertions, bound to every RAM wrapper.
// The disable iff terms sample the asynchronous reset, which is fine in checkers that are never
// synthesized.
/* verilator lint_off SYNCASYNCNET */
// Line coverage leaves the checkers out, so they carry no line points. Cover properties stay.
/* verilator coverage_off */
module rh_ram_checker #(
    parameter int unsigned BANKS  = 1,
    parameter int unsigned DEPTH  = 2,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ BANKS-1:0] bank_read,
    input logic [ BANKS-1:0] bank_write,
    input logic              read_enable,
    input logic [ADDR_W-1:0] read_address,
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address
);

  // Flops hold random values until the first reset, so nothing is checked before it
  bit reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // SINGLE PORT
  a_one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (bank_read & bank_write) == '0)
  else $error("ram: bank read and written in one cycle (%b)", bank_read & bank_write);

  // ADDRESS RANGE
  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_enable |-> {1'b0, read_address} < (ADDR_W + 1)'(DEPTH))
  else $error("ram: read address %0d past depth %0d", read_address, DEPTH);

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_enable |-> {1'b0, write_address} < (ADDR_W + 1)'(DEPTH))
  else $error("ram: write address %0d past depth %0d", write_address, DEPTH);

endmodule

bind rh_ram_1rw rh_ram_checker #(
    .BANKS(1),
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank_read    (req && !write),
    .bank_write   (req && write),
    .read_enable  (req && !write),
    .read_address (address),
    .write_enable (req && write),
    .write_address(address)
);

bind rh_ram_1r1w rh_ram_checker #(
    .BANKS(1),
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank_read    (1'b0),
    .bank_write   (1'b0),
    .read_enable  (read_enable),
    .read_address (read_address),
    .write_enable (write_enable),
    .write_address(write_address)
);

bind rh_ram_banked rh_ram_checker #(
    .BANKS(BANKS),
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank_read    (bank_read),
    .bank_write   (bank_write),
    .read_enable  (read_enable),
    .read_address (read_address),
    .write_enable (write_enable),
    .write_address(write_address)
);

/* verilator coverage_on */
