[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang rh_pkg.sv rh_write_pkg.sv rh_write_job_account.sv rh_write_job_account_formal.sv --top rh_write_job_account_formal
prep -top rh_write_job_account_formal

[files]
rh_write_job_account_formal.sv
../../rtl/common/rh_pkg.sv
../../rtl/write/rh_write_pkg.sv
../../rtl/write/rh_write_job_account.sv
