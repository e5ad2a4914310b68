// Command and layout controller: package, check pipeline, layout table, controller, checker
psc_pkg.sv
psc_cmd_check.sv
psc_layout_table.sv
psc_cmd_ctrl.sv
psc_cmd_ctrl_checker.sv
