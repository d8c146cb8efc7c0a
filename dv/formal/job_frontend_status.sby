[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -f rtl/common/rh_common.f rtl/frontend/rh_frontend_pkg.sv rtl/frontend/rh_frontend_ring.sv rtl/frontend/rh_frontend_arbiter.sv rtl/frontend/rh_frontend_soft_reset.sv rtl/frontend/rh_frontend_fetch.sv rtl/frontend/rh_frontend_status.sv rtl/frontend/rh_frontend_tag_table.sv rtl/frontend/rh_job_frontend.sv rh_job_frontend_formal.sv --top rh_job_frontend_formal -G CHECK_STATUS=1
prep -top rh_job_frontend_formal

[files]
rh_job_frontend_formal.sv
rtl ../../rtl
