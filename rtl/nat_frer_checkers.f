lib/checkers/nat_apb_checker.sv
lib/checkers/nat_fifo_checker.sv
frer/checkers/nat_frer_regs_checker.sv
frer/checkers/nat_frer_ingress_checker.sv
frer/checkers/nat_frer_recover_checker.sv
frer/checkers/nat_frer_sweep_checker.sv
frer/checkers/nat_frer_output_checker.sv
frer/checkers/nat_frer_checker.sv
