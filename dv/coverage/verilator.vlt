`verilator_config

// Count coverage of the design and the cover points only
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/model/*"
coverage_off -file "dv/models/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/formal/*"

// Keep each PE in a class of its own, which shortens the top-level model's C++
no_inline -module "chw_pe"
