`verilator_config
// Simulation build settings shared by every bench (dv/scripts/run_tests.py passes this file).
//
// Each module is inlined into its parent, so a module with many instances is compiled
// once per instance. These modules are large and have 15 or 16 instances each, or in the case
// of the single-port RAM wrapper up to 32 in one unit (the partitioner's combine banks), so each
// is kept as a class of its own. Its ports are marked public: otherwise Verilator substitutes each
// instance's port connections (its bank index, its slice of the parent's vectors) into the
// module's code, and every instance again gets C++ of its own. Marking them public changes no
// behaviour; the ports are then copied into the instance each evaluation.
no_inline -module "rh_table_bank"
public_flat_rd -module "rh_table_bank" -var "ht_bank_*"
public_flat_rd -module "rh_table_bank" -var "queue_bank_*"
public_flat_rd -module "rh_table_bank" -var "retire_bank_*"
public_flat_rd -module "rh_table_bank" -var "walk_bank_*"
public_flat_rd -module "rh_table_bank" -var "bank_*"
no_inline -module "rh_sort_merge_node"
public_flat_rd -module "rh_sort_merge_node" -var "flush"
public_flat_rd -module "rh_sort_merge_node" -var "left_*"
public_flat_rd -module "rh_sort_merge_node" -var "right_*"
public_flat_rd -module "rh_sort_merge_node" -var "out_*"
no_inline -module "rh_ram_banked"
public_flat_rd -module "rh_ram_banked" -var "read_*"
public_flat_rd -module "rh_ram_banked" -var "write_*"
public_flat_rd -module "rh_ram_banked" -var "inject*"
public_flat_rd -module "rh_ram_banked" -var "scrub*"
no_inline -module "rh_sort_leaf_drain"
public_flat_rd -module "rh_sort_leaf_drain" -var "clear"
public_flat_rd -module "rh_sort_leaf_drain" -var "wide"
public_flat_rd -module "rh_sort_leaf_drain" -var "side"
public_flat_rd -module "rh_sort_leaf_drain" -var "run_*"
public_flat_rd -module "rh_sort_leaf_drain" -var "region_lines"
public_flat_rd -module "rh_sort_leaf_drain" -var "read_*"
public_flat_rd -module "rh_sort_leaf_drain" -var "out_*"
public_flat_rd -module "rh_sort_leaf_drain" -var "idle"
public_flat_rd -module "rh_sort_leaf_drain" -var "parity_error"
no_inline -module "rh_ram_1rw"
public_flat_rd -module "rh_ram_1rw" -var "req"
public_flat_rd -module "rh_ram_1rw" -var "write"
public_flat_rd -module "rh_ram_1rw" -var "address"
public_flat_rd -module "rh_ram_1rw" -var "write_data"
public_flat_rd -module "rh_ram_1rw" -var "inject"
public_flat_rd -module "rh_ram_1rw" -var "inject_taken"
public_flat_rd -module "rh_ram_1rw" -var "scrub"
public_flat_rd -module "rh_ram_1rw" -var "scrub_event"
public_flat_rd -module "rh_ram_1rw" -var "read_valid"
public_flat_rd -module "rh_ram_1rw" -var "read_data"
public_flat_rd -module "rh_ram_1rw" -var "read_correctable"
public_flat_rd -module "rh_ram_1rw" -var "read_uncorrectable"
