`verilator_config

// Coverage counts RTL only. Cover points of the bound checkers stay, because coverage_off
// leaves cover property alone.
coverage_off -file "dv/*"
