dv/tb/rsd_tb_pkg.sv
dv/cmodel/rsd_model_pkg.sv
dv/tb/rsd_dev_model.sv
dv/tb/rsd_phy_model.sv
dv/tb/rsd_apb_master.sv
dv/tb/rsd_axi_master.sv
dv/tb/rsd_scoreboard.sv
dv/tests/rsd_tests.sv
dv/tests/rsd_ctrl_tests.sv
dv/tests/rsd_case_runner.sv
dv/tb/tb_top.sv
