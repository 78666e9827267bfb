-F ../../../rtl/nat_ats.f
-F ../../../rtl/nat_checkers.f
nat_desc_tb.sv
