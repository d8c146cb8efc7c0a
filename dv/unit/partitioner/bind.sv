// Checker attachment for the partitioner bench.
bind rh_partitioner rh_partitioner_checker u_partitioner_checker (
    .*,
    .state_q(4'(state_q))
);
