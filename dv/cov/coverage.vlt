`verilator_config
// Coverage counts the design only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/chk/*"
