rtl/partition/rh_partition_pkg.sv
rtl/partition/rh_partition_queue.sv
rtl/partition/rh_partition_counter.sv
rtl/partition/rh_partition_line_table.sv
rtl/partition/rh_partition_ras.sv
rtl/partition/rh_partition_histogram.sv
rtl/partition/rh_partition_scatter.sv
rtl/partition/rh_partition_combine.sv
rtl/partition/rh_partition_nulls.sv
rtl/partition/rh_partition_size_check.sv
rtl/partition/rh_partition_output.sv
rtl/partition/rh_partitioner.sv
