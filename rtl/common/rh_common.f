rtl/common/rh_pkg.sv
rtl/common/rh_ram_pkg.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/common/rh_secded_enc.sv
rtl/common/rh_secded_dec.sv
rtl/common/rh_ram_scrub.sv
rtl/ras/rh_ras_collect.sv
rtl/common/rh_sram_tile.sv
rtl/common/rh_regfile_tile.sv
rtl/common/rh_ram_1rw.sv
rtl/common/rh_ram_codeword.sv
rtl/common/rh_ram_1r1w.sv
rtl/common/rh_ram_banked.sv
rtl/common/rh_fifo.sv
rtl/common/rh_reset_sync.sv
