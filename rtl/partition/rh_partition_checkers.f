rtl/partition/rh_partitioner_checker.sv
