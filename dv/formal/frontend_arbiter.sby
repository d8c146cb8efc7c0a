[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang rh_pkg.sv rh_frontend_arbiter.sv rh_frontend_arbiter_formal.sv --top rh_frontend_arbiter_formal
prep -top rh_frontend_arbiter_formal

[files]
rh_frontend_arbiter_formal.sv
../../rtl/common/rh_pkg.sv
../../rtl/frontend/rh_frontend_arbiter.sv
