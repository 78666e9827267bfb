nat_pkg.sv
if/nat_stream_cmd_if.sv
if/nat_tables_if.sv
if/nat_status_if.sv
if/nat_power_if.sv
if/nat_sweep_if.sv
if/nat_group_if.sv
if/nat_enqueue_if.sv
if/nat_head_if.sv
if/nat_watch_if.sv
lib/nat_clock_gate.sv
lib/nat_ram_sp.sv
lib/nat_ram_1r1w.sv
nat_regs_counter.sv
nat_regs_e2f.sv
nat_regs_mrt.sv
nat_regs_qmap.sv
nat_regs.sv
nat_sched_ingress.sv
nat_sched_issue.sv
nat_sched_multiply.sv
nat_sched_prepare.sv
nat_sched_update.sv
nat_sched_writeback.sv
nat_sched_release.sv
nat_sched.sv
nat_group.sv
nat_desc_free.sv
nat_desc_arbiter.sv
nat_desc.sv
nat_watch.sv
nat_egress_lane.sv
nat_egress_port.sv
nat_egress.sv
nat_power.sv
nat_ats.sv
