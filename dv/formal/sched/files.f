wb_pkg.sv
wb_visit_if.sv
wb_bank_if.sv
wb_ram_1r1w.sv
wb_port_reg.sv
wb_sched_status.sv
wb_sched_select.sv
wb_sched_visit.sv
wb_sched_formal.sv
