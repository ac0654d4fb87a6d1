-f rtl/macros.f
rtl/imc_pkg.sv
dv/tb/tb_pkg.sv
dv/tb/tb_bounds.sv
dv/tb/tb_ctl_if.sv
dv/tb/tb_host_if.sv
dv/tb/tb_mem_if.sv
dv/tb/tb_apb_if.sv
dv/tb/tb_axi_master.sv
dv/tb/tb_apb.sv
dv/tb/tb_dram.sv
dv/tb/tb_env.sv
dv/tests/tb_tests_churn_updates.sv
dv/tests/tb_tests_cold.sv
dv/tests/tb_tests_isolation.sv
dv/tests/tb_tests_release.sv
dv/tests/tb_tests_props.sv
dv/tests/tb_tests_jobs.sv
dv/tests/tb_tests_scan.sv
dv/tests/tb_tests_faults.sv
dv/tests/tb_tests_weights.sv
dv/tests/tb_tests_held.sv
dv/tests/tb_tests_held_stress.sv
dv/tests/tb_tests.sv
dv/tb/tb_top.sv
