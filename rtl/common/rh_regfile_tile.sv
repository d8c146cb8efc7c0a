// One read-one write platform macro picked by index.
module rh_regfile_tile
  import rh_ram_pkg::*;
#(
    parameter int unsigned MACRO = REGFILE_128X64,
    localparam int unsigned TILE_ADDR_W = $clog2(REGFILE_DEPTH[MACRO]),
    localparam int unsigned TILE_DATA_W = REGFILE_WIDTH[MACRO]
) (
    input  logic                   clk,
    input  logic                   write_enable,
    input  logic [TILE_ADDR_W-1:0] write_address,
    input  logic [TILE_DATA_W-1:0] write_data,
    input  logic                   read_enable,
    input  logic [TILE_ADDR_W-1:0] read_address,
    output logic [TILE_DATA_W-1:0] read_data
);

  // MACRO
  if (MACRO == REGFILE_128X64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in ('1),
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data)
    );
  end else if (MACRO == REGFILE_64X64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in ('1),
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data)
    );
  end else if (MACRO == REGFILE_32X46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in ('1),
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data)
    );
  end else begin : g_unknown
    $error("rh_regfile_tile: no macro with index %0d", MACRO);
  end

endmodule
