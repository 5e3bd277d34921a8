`verilator_config

// One shared model of each vector unit instead of sixteen inlined copies
no_inline -module "tri_vec"
no_inline -module "tri_vlsu"
