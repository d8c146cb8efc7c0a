// Checker attachment for the front-end bench.
bind rh_job_frontend rh_frontend_checker u_frontend_checker (.*);
