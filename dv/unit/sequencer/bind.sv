// Checker attachment for the sequencer bench.
bind rh_job_sequencer rh_sequencer_checker u_sequencer_checker (.*);
