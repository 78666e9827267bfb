`verilator_config
// Only the RTL and the cover points are measured, so the testbenches carry no counters
coverage_off -file "*dv/common/*"
coverage_off -file "*dv/tb/nat_tb.sv"
coverage_off -file "*dv/tb/nat_tb_pkg.sv"
coverage_off -file "*dv/tb/nat_model_pkg.sv"
coverage_off -file "*dv/tb/nat_*_bfm.sv"
coverage_off -file "*dv/tb/nat_tb_checker.sv"
coverage_off -file "*dv/tb/nat_power_monitor.sv"
coverage_off -file "*dv/tb/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/frer/tb/nat_frer_tb.sv"
coverage_off -file "*dv/frer/tb/nat_frer_tb_pkg.sv"
coverage_off -file "*dv/frer/tb/nat_frer_model_pkg.sv"
coverage_off -file "*dv/frer/tb/nat_frer_*_bfm.sv"
coverage_off -file "*dv/frer/tb/nat_frer_tb_checker.sv"
coverage_off -file "*dv/frer/tb/tests/*"
coverage_off -file "*dv/frer/unit/*"
coverage_off -file "*/common/*"
