// One single-port platform macro picked by index.
module rh_sram_tile
  import rh_ram_pkg::*;
#(
    parameter int unsigned MACRO = SRAM_256X256,
    localparam int unsigned TILE_ADDR_W = $clog2(SRAM_DEPTH[MACRO]),
    localparam int unsigned TILE_DATA_W = SRAM_WIDTH[MACRO]
) (
    input  logic                   clk,
    input  logic                   chip_enable,
    input  logic                   write_enable,
    input  logic [TILE_ADDR_W-1:0] address,
    input  logic [TILE_DATA_W-1:0] write_data,
    output logic [TILE_DATA_W-1:0] read_data
);

  // MACRO
  if (MACRO == SRAM_256X256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (MACRO == SRAM_64X256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (MACRO == SRAM_2048X39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (MACRO == SRAM_256X32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (MACRO == SRAM_256X34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (MACRO == SRAM_128X64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (MACRO == SRAM_64X28) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (MACRO == SRAM_64X25) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (MACRO == SRAM_64X21) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (chip_enable),
        .we_in  (write_enable),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else begin : g_unknown
    $error("rh_sram_tile: no macro with index %0d", MACRO);
  end

endmodule
