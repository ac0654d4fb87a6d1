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
dv/tb/tb_selftest.sv
