-f rtl/common/rh_common.f
-f rtl/common/rh_common_checkers.f
dv/unit/common_ram/rh_tb_ram_1rw.sv
dv/unit/common_ram/rh_tb_ram_1r1w.sv
dv/unit/common_ram/rh_tb_ram_banked.sv
dv/unit/common_ram/tb.sv
