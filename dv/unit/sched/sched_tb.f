-F ../../../rtl/nat_ats.f
-F ../../../rtl/nat_checkers.f
nat_sched_ref_pkg.sv
nat_sched_tb.sv
